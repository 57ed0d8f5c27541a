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
    input logic         [NUM_VECTORS-1:0] mask_q,
    input vec_t                           decide_vector,
    input logic                           send_pop,
    input vec_t                           send_vector,
    input logic                           aw_fire,
    input vec_t                           out_vector,
    input logic         [NUM_VECTORS-1:0] queued_q,
    input logic         [NUM_VECTORS-1:0] armed_q,
    input logic         [            7:0] count_q                [NUM_VECTORS],
    input logic         [NUM_VECTORS-1:0] pba_q,
    input logic         [NUM_VECTORS-1:0] expired,
    input logic                           expire_any,
    input vec_t                           expire_vector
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

  // WAITING MESSAGES AND QUEUED MARKS
  // A message sits in the send queue or the output queue until its AW is taken, and its vector
  // must stay marked queued all that time, or a later fire would send a second message.
  logic [1:0] waiting_q[NUM_VECTORS];
  logic [NUM_VECTORS-1:0] waiting_any;
  logic [NUM_VECTORS-1:0] waiting_many;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int v = 0; v < NUM_VECTORS; v++) waiting_q[v] <= '0;
    end else if (ctrl_all_clear) begin
      for (int v = 0; v < NUM_VECTORS; v++) waiting_q[v] <= '0;
    end else begin
      for (int v = 0; v < NUM_VECTORS; v++) begin
        waiting_q[v] <= waiting_q[v]
            + 2'(((to_output || send_push) && (int'(decide_vector) == v)))
            - 2'((send_pop && (int'(send_vector) == v)))
            - 2'((aw_fire && (int'(out_vector) == v)));
      end
    end
  end

  always_comb begin
    for (int v = 0; v < NUM_VECTORS; v++) begin
      waiting_any[v]  = (waiting_q[v] != '0);
      waiting_many[v] = (waiting_q[v] > 2'd1);
    end
  end

  a_waiting_is_queued :
  assert property ((waiting_any & ~queued_q) == '0);
  a_one_waiting_message :
  assert property (waiting_many == '0);

  // COVERED CQES
  // A queued vector's message covers every CQE decided until its mark clears, so none of them
  // may be counted, start the timer or leave a pending bit.
  logic [NUM_VECTORS-1:0] counted;

  always_comb begin
    for (int v = 0; v < NUM_VECTORS; v++) counted[v] = (count_q[v] != '0);
  end

  a_queued_not_armed :
  assert property ((queued_q & (armed_q | counted)) == '0);
  a_queued_not_pending :
  assert property ((queued_q & pba_q) == '0);

  // EXPIRY PICK
  vec_t lowest_expired;
  always_comb begin
    lowest_expired = '0;
    for (int v = NUM_VECTORS - 1; v >= 0; v--) begin
      if (expired[v]) lowest_expired = vec_t'(v);
    end
  end

  a_expire_any :
  assert property (expire_any == (expired != '0));
  a_expire_lowest :
  assert property (expire_any |-> expire_vector == lowest_expired);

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
    .mask_q                 (mask_q),
    .decide_vector          (vec_t'(event_vector_s1)),
    .send_pop               (send_pop),
    .send_vector            (send_vector),
    .aw_fire                (aw_fire),
    .out_vector             (out_head.vector),
    .queued_q               (queued_q),
    .armed_q                (armed_q),
    .count_q                (count_q),
    .pba_q                  (pba_q[NUM_VECTORS-1:0]),
    .expired                (expired),
    .expire_any             (expire_any),
    .expire_vector          (vec_t'(expire_vector))
);
