// Assertions for the host memory read port.
// Checkers take whole port structs and test some fields, and disable on the async reset.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module okn_axi_rd_mux_chk
  import okn_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input logic    ctrl_all_quiesce,
    input logic    fetch_rd_req_valid,
    input logic    rd_fetch_req_ready,
    input logic    prp_rd_req_valid,
    input logic    rd_prp_req_ready,
    input logic    dm_rd_req_valid,
    input logic    rd_dm_req_ready,
    input logic    rd_fetch_rsp_valid,
    input logic    fetch_rd_rsp_ready,
    input rd_rsp_t rd_fetch_rsp,
    input logic    rd_prp_rsp_valid,
    input logic    prp_rd_rsp_ready,
    input rd_rsp_t rd_prp_rsp,
    input logic    rd_dm_rsp_valid,
    input logic    dm_rd_rsp_ready,
    input rd_rsp_t rd_dm_rsp,
    input logic    dma_host_arvalid,
    input logic    host_dma_arready,
    input axi_ax_t dma_host_ar,
    input logic    host_dma_rvalid,
    input axi_r_t  host_dma_r,
    input logic    r_last_fire,
    input logic    rd_ctrl_idle,
    input logic    [RD_TAG_W+2:0] outstanding_q,
    input logic    ar_slot_free,
    input logic    grant_fetch,
    input logic    grant_prp,
    input logic    grant_dm,
    input logic    prp_skid_valid,
    input logic    prp_in_fire,
    input logic    dm_skid_valid,
    input logic    prp_skid_ready,
    input logic    dm_skid_ready
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // HANDSHAKES DRIVEN HERE
  a_ar_hold :
  assert property (dma_host_arvalid && !host_dma_arready |=> dma_host_arvalid && $stable(
      dma_host_ar
  ));

  a_fetch_rsp_hold :
  assert property (rd_fetch_rsp_valid && !fetch_rd_rsp_ready |=> rd_fetch_rsp_valid && $stable(
      rd_fetch_rsp.data
  ) && $stable(
      rd_fetch_rsp.tag
  ));
  a_prp_rsp_hold :
  assert property (rd_prp_rsp_valid && !prp_rd_rsp_ready |=> rd_prp_rsp_valid && $stable(
      rd_prp_rsp.data
  ) && $stable(
      rd_prp_rsp.tag
  ));
  a_dm_rsp_hold :
  assert property (rd_dm_rsp_valid && !dm_rd_rsp_ready |=> rd_dm_rsp_valid && $stable(
      rd_dm_rsp.data
  ) && $stable(
      rd_dm_rsp.tag
  ));

  // SOURCES AND QUIESCE
  a_one_load :
  assert property ($onehot0({grant_fetch, grant_prp, grant_dm}));
  a_fetch_loaded :
  assert property (fetch_rd_req_valid && rd_fetch_req_ready |-> grant_fetch);
  a_prp_before_data :
  assert property (grant_dm |-> !prp_skid_valid && !prp_in_fire);
  a_waiting_loaded :
  assert property (ar_slot_free && (prp_skid_valid || dm_skid_valid) |-> grant_prp || grant_dm
      || grant_fetch);
  a_prp_ready_room :
  assert property (rd_prp_req_ready |-> prp_skid_ready);
  a_dm_ready_room :
  assert property (rd_dm_req_ready |-> dm_skid_ready);
  a_fetch_ready_room :
  assert property (rd_fetch_req_ready |-> ar_slot_free);
  a_no_accept_in_quiesce :
  assert property (ctrl_all_quiesce |-> !rd_fetch_req_ready && !rd_prp_req_ready
      && !rd_dm_req_ready);
  a_no_accept_at_clear :
  assert property ($past(
      ctrl_all_quiesce
  ) |-> !rd_fetch_req_ready && !rd_prp_req_ready && !rd_dm_req_ready);
  // Sources may hold ready low in the first cycle after reset, when nothing can be returned.
  a_fetch_rready_constant :
  assert property ($past(rst_n) |-> fetch_rd_rsp_ready);
  a_prp_rready_constant :
  assert property ($past(rst_n) |-> prp_rd_rsp_ready);

  // R ROUTING AND COUNTS
  a_r_source_known :
  assert property (host_dma_rvalid |-> host_dma_r.id[AXI_ID_W-1-:2] != 2'd3);
  a_r_one_owner :
  assert property ($onehot0({rd_fetch_rsp_valid, rd_prp_rsp_valid, rd_dm_rsp_valid}));
  a_r_only_outstanding :
  assert property (r_last_fire |-> outstanding_q != '0);
  a_idle_means_empty :
  assert property (rd_ctrl_idle |-> !dma_host_arvalid && outstanding_q == '0 && !prp_skid_valid
      && !dm_skid_valid);

endmodule

bind okn_axi_rd_mux okn_axi_rd_mux_chk u_okn_axi_rd_mux_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctrl_all_quiesce  (ctrl_all_quiesce),
    .fetch_rd_req_valid(fetch_rd_req_valid),
    .rd_fetch_req_ready(rd_fetch_req_ready),
    .prp_rd_req_valid  (prp_rd_req_valid),
    .rd_prp_req_ready  (rd_prp_req_ready),
    .dm_rd_req_valid   (dm_rd_req_valid),
    .rd_dm_req_ready   (rd_dm_req_ready),
    .rd_fetch_rsp_valid(rd_fetch_rsp_valid),
    .fetch_rd_rsp_ready(fetch_rd_rsp_ready),
    .rd_fetch_rsp      (rd_fetch_rsp),
    .rd_prp_rsp_valid  (rd_prp_rsp_valid),
    .prp_rd_rsp_ready  (prp_rd_rsp_ready),
    .rd_prp_rsp        (rd_prp_rsp),
    .rd_dm_rsp_valid   (rd_dm_rsp_valid),
    .dm_rd_rsp_ready   (dm_rd_rsp_ready),
    .rd_dm_rsp         (rd_dm_rsp),
    .dma_host_arvalid  (dma_host_arvalid),
    .host_dma_arready  (host_dma_arready),
    .dma_host_ar       (dma_host_ar),
    .host_dma_rvalid   (host_dma_rvalid),
    .host_dma_r        (host_dma_r),
    .r_last_fire       (r_last_fire),
    .rd_ctrl_idle      (rd_ctrl_idle),
    .outstanding_q     (outstanding_q),
    .ar_slot_free      (ar_slot_free),
    .grant_fetch       (grant_fetch),
    .grant_prp         (grant_prp),
    .grant_dm          (grant_dm),
    .prp_skid_valid    (prp_skid_valid),
    .prp_in_fire       (prp_in_fire),
    .dm_skid_valid     (dm_skid_valid),
    .prp_skid_ready    (prp_skid_ready),
    .dm_skid_ready     (dm_skid_ready)
);
