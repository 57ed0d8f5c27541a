// Assertions for the interrupt unit.
// Checkers take whole port structs and test some fields, and disable on the async reset.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module okn_intr_chk
  import okn_pkg::*;
#(
    parameter int unsigned NUM_VECTORS = 129
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           ctrl_all_clear,
    input logic                           pcie_intr_msix_enable,
    input logic                           pcie_intr_function_mask,
    input logic                           bar_intr_req_valid,
    input logic                           intr_bar_req_ready,
    input msix_access_t                   bar_intr_req,
    input logic                           intr_bar_rdata_valid,
    input logic                           cpl_intr_cqe_valid,
    input logic                           intr_wr_req_valid,
    input logic                           wr_intr_req_ready,
    input wr_req_t                        intr_wr_req,
    input logic                           intr_wr_beat_valid,
    input logic                           wr_intr_beat_ready,
    input wr_beat_t                       intr_wr_beat,
    input logic                           send_push,
    input logic                           send_push_ready,
    input logic                           to_output,
    input logic                           want_send,
    input logic                           queued_here,
    input logic                           mask_now,
    input logic                           event_valid,
    input logic         [NUM_VECTORS-1:0] mask_q
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || ctrl_all_clear);

  // HANDSHAKES DRIVEN HERE
  a_aw_hold :
  assert property (intr_wr_req_valid && !wr_intr_req_ready |=> intr_wr_req_valid && $stable(
      intr_wr_req
  ));
  a_beat_hold :
  assert property (intr_wr_beat_valid && !wr_intr_beat_ready |=> intr_wr_beat_valid && $stable(
      intr_wr_beat
  ));

  // BAR ACCESS
  int reads_owed;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_owed <= 0;
    end else begin
      reads_owed <= reads_owed + int'(bar_intr_req_valid && intr_bar_req_ready
          && !bar_intr_req.write) - int'(intr_bar_rdata_valid);
    end
  end
  a_no_stray_rdata :
  assert property (intr_bar_rdata_valid |-> reads_owed > 0);

  // DECISIONS
  a_cqe_taken :
  assert property (cpl_intr_cqe_valid |-> event_valid);
  a_send_queue_room :
  assert property (send_push |-> send_push_ready);
  a_one_message_per_vector :
  assert property (to_output && !want_send |-> !queued_here);
  a_no_message_when_masked :
  assert property (to_output |-> !mask_now && !pcie_intr_function_mask && pcie_intr_msix_enable);

endmodule

bind okn_intr okn_intr_chk #(
    .NUM_VECTORS(NUM_VECTORS)
) u_okn_intr_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .ctrl_all_clear         (ctrl_all_clear),
    .pcie_intr_msix_enable  (pcie_intr_msix_enable),
    .pcie_intr_function_mask(pcie_intr_function_mask),
    .bar_intr_req_valid     (bar_intr_req_valid),
    .intr_bar_req_ready     (intr_bar_req_ready),
    .bar_intr_req           (bar_intr_req),
    .intr_bar_rdata_valid   (intr_bar_rdata_valid),
    .cpl_intr_cqe_valid     (cpl_intr_cqe_valid),
    .intr_wr_req_valid      (intr_wr_req_valid),
    .wr_intr_req_ready      (wr_intr_req_ready),
    .intr_wr_req            (intr_wr_req),
    .intr_wr_beat_valid     (intr_wr_beat_valid),
    .wr_intr_beat_ready     (wr_intr_beat_ready),
    .intr_wr_beat           (intr_wr_beat),
    .send_push              (send_push),
    .send_push_ready        (send_push_ready),
    .to_output              (to_output),
    .want_send              (want_send),
    .queued_here            (queued_q[event_vector_s1]),
    .mask_now               (mask_now),
    .event_valid            (event_valid),
    .mask_q                 (mask_q)
);
