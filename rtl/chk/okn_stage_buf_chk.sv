// Assertions on the staging buffer ports and slot pool.
module okn_stage_buf_chk
  import okn_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 32
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  ctrl_all_clear,
    input logic                  host_fire,
    input logic                  media_fire,
    input logic                  nvme_ftl_grant_valid,
    input logic                  ftl_nvme_grant_ready,
    input slot_t                 nvme_ftl_grant,
    input logic                  ftl_nvme_release_valid,
    input slot_t                 ftl_nvme_release,
    input logic                  dm_buf_free_valid,
    input slot_t                 dm_buf_free,
    input logic                  alloc_fire,
    input logic                  grant_load,
    input slot_t                 cand_low_q,
    input slot_t                 cand_high_q,
    input logic  [NUM_SLOTS-1:0] free_q,
    input logic  [     SLOT_W:0] wr_count_q,
    input logic  [     SLOT_W:0] ftl_count_q,
    input logic  [          1:0] wr_returns,
    input logic  [          1:0] ftl_returns
);

  // ACCESS
  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(host_fire && media_fire));

  // GRANT HANDSHAKE
  a_grant_stable :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
      nvme_ftl_grant_valid && !ftl_nvme_grant_ready |=>
      nvme_ftl_grant_valid && $stable(
      nvme_ftl_grant
  ));

  a_grant_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      nvme_ftl_grant_valid |-> !free_q[nvme_ftl_grant]);

  // NO SLOT HANDED OUT TWICE
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_fire |-> free_q[cand_low_q]);

  a_grant_free :
  assert property (@(posedge clk) disable iff (!rst_n) grant_load |-> free_q[cand_high_q]);

  a_take_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_fire && grant_load |-> cand_low_q != cand_high_q);

  // RETURNS OF HELD SLOTS ONLY
  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftl_nvme_release_valid |-> !free_q[ftl_nvme_release]);

  a_free_held :
  assert property (@(posedge clk) disable iff (!rst_n) dm_buf_free_valid |-> !free_q[dm_buf_free]);

  a_returns_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftl_nvme_release_valid && dm_buf_free_valid |-> ftl_nvme_release != dm_buf_free);

  // COUNTS NEVER NEGATIVE
  a_wr_count :
  assert property (@(posedge clk) disable iff (!rst_n) wr_count_q >= (SLOT_W + 1)'(wr_returns));

  a_ftl_count :
  assert property (@(posedge clk) disable iff (!rst_n) ftl_count_q >= (SLOT_W + 1)'(ftl_returns));

endmodule

bind okn_stage_buf okn_stage_buf_chk #(
    .NUM_SLOTS(NUM_SLOTS)
) u_stage_buf_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ctrl_all_clear        (ctrl_all_clear),
    .host_fire             (host_fire),
    .media_fire            (media_fire),
    .nvme_ftl_grant_valid  (nvme_ftl_grant_valid),
    .ftl_nvme_grant_ready  (ftl_nvme_grant_ready),
    .nvme_ftl_grant        (nvme_ftl_grant),
    .ftl_nvme_release_valid(ftl_nvme_release_valid),
    .ftl_nvme_release      (ftl_nvme_release),
    .dm_buf_free_valid     (dm_buf_free_valid),
    .dm_buf_free           (dm_buf_free),
    .alloc_fire            (u_pool.alloc_fire),
    .grant_load            (u_pool.grant_load),
    .cand_low_q            (u_pool.cand_low_q),
    .cand_high_q           (u_pool.cand_high_q),
    .free_q                (u_pool.free_q),
    .wr_count_q            (u_pool.wr_count_q),
    .ftl_count_q           (u_pool.ftl_count_q),
    .wr_returns            (u_pool.wr_returns),
    .ftl_returns           (u_pool.ftl_returns)
);
