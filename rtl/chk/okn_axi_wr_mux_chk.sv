// Assertions for the host memory write port.
// Checkers take whole port structs and test some fields, and disable on the async reset.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module okn_axi_wr_mux_chk
  import okn_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            ctrl_all_quiesce,
    input logic            dm_wr_req_valid,
    input logic            wr_dm_req_ready,
    input logic            cpl_wr_req_valid,
    input logic            wr_cpl_req_ready,
    input logic            intr_wr_req_valid,
    input logic            wr_intr_req_ready,
    input logic            wr_cpl_data_rsp_valid,
    input logic            wr_cpl_cqe_rsp_valid,
    input logic            wr_intr_rsp_valid,
    input logic            dma_host_awvalid,
    input logic            host_dma_awready,
    input axi_ax_t         dma_host_aw,
    input logic            dma_host_wvalid,
    input logic            host_dma_wready,
    input axi_w_t          dma_host_w,
    input logic            host_dma_bvalid,
    input axi_b_t          host_dma_b,
    input logic            beat_fire,
    input wr_beat_t        beat_selected,
    input logic            steer_pop,
    input logic            accept,
    input logic     [ 2:0] held,
    input logic     [ 2:0] src_valid,
    input wr_req_t  [ 2:0] held_req,
    input wr_req_t  [ 2:0] src_req,
    input logic            dm_eligible,
    input logic            cpl_eligible,
    input logic            intr_eligible,
    input logic            offer_open,
    input logic            w_fire,
    input logic     [ 6:0] b_record_count,
    input logic     [10:0] outstanding_q,
    input logic     [18:0] owed_q,
    input logic            wr_ctrl_idle
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // HANDSHAKES DRIVEN HERE
  a_aw_hold :
  assert property (dma_host_awvalid && !host_dma_awready |=> dma_host_awvalid && $stable(
      dma_host_aw
  ));
  a_w_hold :
  assert property (dma_host_wvalid && !host_dma_wready |=> dma_host_wvalid && $stable(dma_host_w));

  // ACCEPTANCE
  a_one_grant :
  assert property ($onehot0(
      {
        dm_wr_req_valid && wr_dm_req_ready,
        cpl_wr_req_valid && wr_cpl_req_ready,
        intr_wr_req_valid && wr_intr_req_ready
      }
  ));
  // Only a request shown before quiesce rose can be taken, in its first cycle.
  a_no_accept_after_quiesce :
  assert property ($past(ctrl_all_quiesce) |-> !accept);
  // The pick reads the copy made a cycle earlier, so a source must hold its request until taken.
  for (genvar src = 0; src < 3; src++) begin : g_copy
    a_copy_current :
    assert property (held[src] && src_valid[src] |-> held_req[src] == src_req[src]);
  end
  a_dm_offer_valid :
  assert property (wr_dm_req_ready |-> dm_wr_req_valid && held[0]);
  a_cpl_offer_valid :
  assert property (wr_cpl_req_ready |-> cpl_wr_req_valid && held[1]);
  a_intr_offer_valid :
  assert property (wr_intr_req_ready |-> intr_wr_req_valid && held[2]);
  // The offer made a cycle ahead must still be allowed by the records, owed beats and queues.
  a_dm_offer_allowed :
  assert property (wr_dm_req_ready |-> dm_eligible && offer_open);
  a_cpl_offer_allowed :
  assert property (wr_cpl_req_ready |-> cpl_eligible && offer_open);
  a_intr_offer_allowed :
  assert property (wr_intr_req_ready |-> intr_eligible && offer_open);

  // W STEERING
  a_source_last_matches :
  assert property (beat_fire |-> beat_selected.last == steer_pop);
  a_owed_beat :
  assert property (w_fire |-> owed_q != '0);

  // B ROUTING
  a_b_id_in_range :
  assert property (host_dma_bvalid |-> host_dma_b.id[AXI_ID_W-1:AWID_W] == '0);
  a_b_has_record :
  assert property (host_dma_bvalid |-> b_record_count != '0);
  a_b_outstanding :
  assert property (host_dma_bvalid |-> outstanding_q != '0);
  a_b_one_owner :
  assert property ($onehot0({wr_cpl_data_rsp_valid, wr_cpl_cqe_rsp_valid, wr_intr_rsp_valid}));
  a_b_has_owner :
  assert property ($past(
      host_dma_bvalid, 2
  ) |-> wr_cpl_data_rsp_valid || wr_cpl_cqe_rsp_valid || wr_intr_rsp_valid);

  a_idle_means_empty :
  assert property (wr_ctrl_idle |-> !dma_host_wvalid && outstanding_q == '0);

endmodule

bind okn_axi_wr_mux okn_axi_wr_mux_chk u_okn_axi_wr_mux_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .ctrl_all_quiesce     (ctrl_all_quiesce),
    .dm_wr_req_valid      (dm_wr_req_valid),
    .wr_dm_req_ready      (wr_dm_req_ready),
    .cpl_wr_req_valid     (cpl_wr_req_valid),
    .wr_cpl_req_ready     (wr_cpl_req_ready),
    .intr_wr_req_valid    (intr_wr_req_valid),
    .wr_intr_req_ready    (wr_intr_req_ready),
    .wr_cpl_data_rsp_valid(wr_cpl_data_rsp_valid),
    .wr_cpl_cqe_rsp_valid (wr_cpl_cqe_rsp_valid),
    .wr_intr_rsp_valid    (wr_intr_rsp_valid),
    .dma_host_awvalid     (dma_host_awvalid),
    .host_dma_awready     (host_dma_awready),
    .dma_host_aw          (dma_host_aw),
    .dma_host_wvalid      (dma_host_wvalid),
    .host_dma_wready      (host_dma_wready),
    .dma_host_w           (dma_host_w),
    .host_dma_bvalid      (host_dma_bvalid),
    .host_dma_b           (host_dma_b),
    .beat_fire            (beat_fire),
    .beat_selected        (beat_selected),
    .steer_pop            (steer_pop),
    .accept               (accept),
    .held                 (held_q),
    .dm_eligible          (dm_eligible),
    .cpl_eligible         (cpl_eligible),
    .intr_eligible        (intr_eligible),
    .offer_open           (offer_open),
    .src_valid            (src_valid),
    .held_req             (held_req_q),
    .src_req              (src_req),
    .w_fire               (w_fire),
    .b_record_count       (record_count_q[b_id]),
    .outstanding_q        (outstanding_q),
    .owed_q               (owed_q),
    .wr_ctrl_idle         (wr_ctrl_idle)
);
