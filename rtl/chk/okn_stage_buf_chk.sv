// Assertions on the staging buffer ports and slot pool.
module okn_stage_buf_chk
  import okn_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 32
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       ctrl_all_clear,
    input logic                       host_fire,
    input logic                       media_fire,
    input logic                       nvme_ftl_grant_valid,
    input logic                       ftl_nvme_grant_ready,
    input slot_t                      nvme_ftl_grant,
    input logic                       ftl_nvme_release_valid,
    input slot_t                      ftl_nvme_release,
    input logic                       dm_buf_free_valid,
    input slot_t                      dm_buf_free,
    input logic                       alloc_fire,
    input logic                       grant_load,
    input slot_t                      cand_low_q,
    input slot_t                      cand_high_q,
    input logic       [NUM_SLOTS-1:0] free_q,
    input logic       [     SLOT_W:0] wr_count_q,
    input logic       [     SLOT_W:0] cont_limit_q,
    input logic       [     SLOT_W:0] ftl_count_q,
    input logic       [          1:0] wr_returns,
    input logic       [          1:0] ftl_returns,
    input logic                       fw_alloc_fire,
    input logic                       mbx_buf_fw_free_valid,
    input slot_t                      mbx_buf_fw_free,
    input logic       [NUM_SLOTS-1:0] owner_fw_q,
    input logic       [     SLOT_W:0] fw_count_q,
    input logic       [     SLOT_W:0] fw_limit_q,
    input logic                       win_fire,
    input logic                       ftl_fire,
    input logic                       mbx_buf_win_req_valid,
    input logic                       buf_mbx_win_req_ready,
    input media_req_t                 mbx_buf_win_req,
    input logic                       host_write,
    input logic                       ftl_write,
    input logic                       access_fire,
    input logic       [BUF_LANES-1:0] lane_en_s1,
    input logic                       buf_dm_rdata_valid,
    input logic                       buf_ftl_rdata_valid,
    input logic                       buf_mbx_win_rdata_valid
);

  // ACCESS
  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(host_fire && media_fire));

  // REQUEST REGISTER
  a_request_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) |lane_en_s1 |-> $past(access_fire));

  // READ LATENCY
  a_host_read_due :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
      host_fire && !host_write |-> ##3 buf_dm_rdata_valid);

  a_host_read_made :
  assert property (@(posedge clk) disable iff (!rst_n) buf_dm_rdata_valid |-> $past(
      host_fire && !host_write, 3
  ));

  a_ftl_read_due :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
      ftl_fire && !ftl_write |-> ##3 buf_ftl_rdata_valid);

  a_ftl_read_made :
  assert property (@(posedge clk) disable iff (!rst_n) buf_ftl_rdata_valid |-> $past(
      ftl_fire && !ftl_write, 3
  ));

  a_win_read_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_fire && !mbx_buf_win_req.write |-> ##3 buf_mbx_win_rdata_valid);

  a_win_read_made :
  assert property (@(posedge clk) disable iff (!rst_n) buf_mbx_win_rdata_valid |-> $past(
      win_fire && !mbx_buf_win_req.write, 3
  ));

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

  // FIRMWARE SLOTS
  a_fw_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) fw_alloc_fire |-> free_q[cand_high_q]);

  a_fw_alloc_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      fw_alloc_fire |-> !grant_load && !(alloc_fire && (cand_low_q == cand_high_q)));

  a_fw_free_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbx_buf_fw_free_valid |-> owner_fw_q[mbx_buf_fw_free] && !free_q[mbx_buf_fw_free]);

  a_fw_count :
  assert property (@(posedge clk) disable iff (!rst_n) fw_count_q == (SLOT_W + 1)'($countones(
      owner_fw_q
  )));

  a_fw_limit :
  assert property (@(posedge clk) disable iff (!rst_n) fw_alloc_fire |-> fw_count_q < fw_limit_q);

  // SLOT WINDOW
  a_media_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(win_fire && ftl_fire));

  // The mailbox withdraws a waiting window request at the clear.
  a_win_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbx_buf_win_req_valid && !buf_mbx_win_req_ready && !ctrl_all_clear |=>
      mbx_buf_win_req_valid && $stable(
      mbx_buf_win_req
  ));

  // COUNTS NEVER NEGATIVE
  a_wr_count :
  assert property (@(posedge clk) disable iff (!rst_n) wr_count_q >= (SLOT_W + 1)'(wr_returns));

  a_ftl_count :
  assert property (@(posedge clk) disable iff (!rst_n) ftl_count_q >= (SLOT_W + 1)'(ftl_returns));

  // WRITE SLOTS WITHIN THE CROSSING LIMIT
  a_wr_within_cont :
  assert property (@(posedge clk) disable iff (!rst_n) wr_count_q <= cont_limit_q);

endmodule

bind okn_stage_buf okn_stage_buf_chk #(
    .NUM_SLOTS(NUM_SLOTS)
) u_stage_buf_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .ctrl_all_clear         (ctrl_all_clear),
    .host_fire              (host_fire),
    .media_fire             (media_fire),
    .nvme_ftl_grant_valid   (nvme_ftl_grant_valid),
    .ftl_nvme_grant_ready   (ftl_nvme_grant_ready),
    .nvme_ftl_grant         (nvme_ftl_grant),
    .ftl_nvme_release_valid (ftl_nvme_release_valid),
    .ftl_nvme_release       (ftl_nvme_release),
    .dm_buf_free_valid      (dm_buf_free_valid),
    .dm_buf_free            (dm_buf_free),
    .alloc_fire             (u_pool.alloc_fire),
    .grant_load             (u_pool.grant_load),
    .cand_low_q             (u_pool.cand_low_q),
    .cand_high_q            (u_pool.cand_high_q),
    .free_q                 (u_pool.free_q),
    .wr_count_q             (u_pool.wr_count_q),
    .cont_limit_q           (u_pool.cont_limit_q),
    .ftl_count_q            (u_pool.ftl_count_q),
    .wr_returns             (u_pool.wr_returns),
    .ftl_returns            (u_pool.ftl_returns),
    .fw_alloc_fire          (u_pool.fw_alloc_fire),
    .mbx_buf_fw_free_valid  (mbx_buf_fw_free_valid),
    .mbx_buf_fw_free        (mbx_buf_fw_free),
    .owner_fw_q             (u_pool.owner_fw_q),
    .fw_count_q             (u_pool.fw_count_q),
    .fw_limit_q             (u_pool.fw_limit_q),
    .win_fire               (win_fire),
    .ftl_fire               (ftl_fire),
    .mbx_buf_win_req_valid  (mbx_buf_win_req_valid),
    .buf_mbx_win_req_ready  (buf_mbx_win_req_ready),
    .mbx_buf_win_req        (mbx_buf_win_req),
    .host_write             (dm_buf_req.write),
    .ftl_write              (ftl_buf_req.write),
    .access_fire            (access_fire),
    .lane_en_s1             (lane_en_s1),
    .buf_dm_rdata_valid     (buf_dm_rdata_valid),
    .buf_ftl_rdata_valid    (buf_ftl_rdata_valid),
    .buf_mbx_win_rdata_valid(buf_mbx_win_rdata_valid)
);
