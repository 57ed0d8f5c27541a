// Doorbell check against the queue state RAMs, and the invalid doorbell events.
module okn_queue_doorbell
  import okn_pkg::*;
#(
    parameter  int unsigned NUM_QUEUES  = 129,
    localparam int unsigned EVENT_DEPTH = 8,
    localparam int unsigned QIDX_W      = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_clear,

    // DOORBELL
    input  logic      arb_state_db_early,   // at the unit port, a cycle ahead
    output logic      state_arb_db_ready,
    input  logic      arb_state_db_valid,
    input  doorbell_t arb_state_db,
    input  qptr_t     arb_state_db_cq_tail,

    // CREATE AND ADMISSION IN THE READ CYCLE
    input logic               cfg_create,
    input logic               cfg_create_is_cq,
    input logic  [QIDX_W-1:0] cfg_create_index,
    input qptr_t              cfg_create_size,
    input logic               commit_valid,
    input logic               commit_io,
    input logic  [QIDX_W-1:0] commit_sq_index,
    input logic  [QIDX_W-1:0] commit_cq_index,
    input qptr_t              commit_admitted,
    input qptr_t              commit_reserve,

    // QUEUE STATE
    input  logic  [NUM_QUEUES-1:0] sq_enable,
    input  logic  [NUM_QUEUES-1:0] cq_enable,
    input  qptr_t [NUM_QUEUES-1:0] cq_head,
    output logic                   ram_read,
    output logic  [    QIDX_W-1:0] ram_read_index,
    input  qptr_t                  ram_sq_size,
    input  qptr_t                  ram_cq_size,
    input  qptr_t                  ram_admitted,
    input  qptr_t                  ram_reserve,

    // CHECKED DOORBELL
    output logic       [NUM_QUEUES-1:0] db_sq_early_s2,  // rung SQ, ahead of the check
    output logic                        db_sq_write,
    output logic                        db_cq_write,
    output logic       [    QIDX_W-1:0] db_index_s2,
    output qptr_t                       db_value,
    output admit_cnt_t                  db_level,

    // EVENTS
    output logic      arb_mbx_event_valid,
    input  logic      mbx_arb_event_ready,
    output fw_event_t arb_mbx_event
);

  typedef logic [QIDX_W-1:0] qidx_t;

  // DOORBELL STAGE 1
  logic db_in_range_s1;
  logic db_valid_s2;
  qid_t db_qid_s2;
  logic db_in_range_s2;
  logic db_is_cq_s2;
  logic [DB_VALUE_W-1:0] db_value_s2;
  qptr_t db_cq_tail_s2;
  logic db_other_bypass_s2;  // admitted or reserve pointer written by an admission in stage 1
  qptr_t db_other_value_s2;
  logic db_create_bypass_s2;  // the queue was created in stage 1
  qptr_t db_create_size_s2;

  assign db_in_range_s1 = (arb_state_db.qid < QID_W'(NUM_QUEUES));
  assign ram_read = arb_state_db_valid;
  assign ram_read_index = db_in_range_s1 ? QIDX_W'(arb_state_db.qid) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      db_valid_s2         <= 1'b0;
      db_qid_s2           <= '0;
      db_in_range_s2      <= 1'b0;
      db_index_s2         <= '0;
      db_is_cq_s2         <= 1'b0;
      db_value_s2         <= '0;
      db_cq_tail_s2       <= '0;
      db_other_bypass_s2  <= 1'b0;
      db_other_value_s2   <= '0;
      db_create_bypass_s2 <= 1'b0;
      db_create_size_s2   <= '0;
      db_sq_early_s2      <= '0;
    end else if (ctrl_all_clear) begin
      db_valid_s2    <= 1'b0;
      db_sq_early_s2 <= '0;
    end else begin
      db_valid_s2 <= arb_state_db_valid;
      for (int i = 0; i < NUM_QUEUES; i++) begin
        db_sq_early_s2[i] <= arb_state_db_valid && !arb_state_db.is_cq &&
            (arb_state_db.qid == QID_W'(i));
      end
      if (arb_state_db_valid) begin
        db_qid_s2 <= arb_state_db.qid;
        db_in_range_s2 <= db_in_range_s1;
        db_index_s2 <= ram_read_index;
        db_is_cq_s2 <= arb_state_db.is_cq;
        db_value_s2 <= arb_state_db.value;
        db_cq_tail_s2 <= arb_state_db_cq_tail;
        db_other_bypass_s2 <= commit_valid && (arb_state_db.is_cq ?
            (commit_io && (commit_cq_index == ram_read_index)) :
            (commit_sq_index == ram_read_index));
        db_other_value_s2 <= arb_state_db.is_cq ? commit_reserve : commit_admitted;
        db_create_bypass_s2 <= cfg_create && (cfg_create_is_cq == arb_state_db.is_cq) &&
            (cfg_create_index == ram_read_index);
        db_create_size_s2 <= cfg_create_size;
      end
    end
  end

  // DOORBELL STAGE 2 CHECK
  logic  db_enabled;
  qptr_t db_size;
  qptr_t db_head;
  qptr_t db_other;
  logic  db_value_fits;
  logic  db_in_posted;
  logic  db_register_error;
  logic  db_value_error;

  assign db_enabled = db_in_range_s2 &&
      (db_is_cq_s2 ? cq_enable[db_index_s2] : sq_enable[db_index_s2]);
  assign db_size = db_create_bypass_s2 ? db_create_size_s2 :
      db_is_cq_s2 ? ram_cq_size : ram_sq_size;
  assign db_other = db_other_bypass_s2 ? db_other_value_s2 :
      db_is_cq_s2 ? ram_reserve : ram_admitted;
  assign db_head = cq_head[db_index_s2];
  assign db_value = db_value_s2[QPTR_W-1:0];
  assign db_value_fits = (db_value_s2 <= DB_VALUE_W'(db_size));

  // the posted region runs from the head forward to the tail, tail included
  always_comb begin
    if (db_head <= db_cq_tail_s2) begin
      db_in_posted = (db_value >= db_head) && (db_value <= db_cq_tail_s2);
    end else begin
      db_in_posted = (db_value >= db_head) || (db_value <= db_cq_tail_s2);
    end
  end

  assign db_register_error = db_valid_s2 && !db_enabled;
  assign db_value_error = db_valid_s2 && db_enabled &&
      (!db_value_fits || (db_is_cq_s2 && !db_in_posted));
  assign db_sq_write = db_valid_s2 && db_enabled && !db_is_cq_s2 && db_value_fits;
  assign db_cq_write = db_valid_s2 && db_enabled && db_is_cq_s2 && db_value_fits && db_in_posted;
  assign db_level = db_is_cq_s2 ? admit_level(
      ring_room(db_value, db_other, db_size)
  ) : admit_level(
      ring_distance(db_value, db_other, db_size)
  );


  // EVENTS
  logic                                  event_push;
  fw_event_t                             event_data;
  logic      [$clog2(EVENT_DEPTH+1)-1:0] event_count;
  // the FIFO never meets a push while full, which the bound checker asserts
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                  event_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // events are pushed a cycle after the check, off the doorbell path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_push <= 1'b0;
      event_data <= '0;
    end else if (ctrl_all_clear) begin
      event_push <= 1'b0;
    end else begin
      event_push <= db_register_error || db_value_error;
      if (db_register_error || db_value_error) begin
        event_data                 <= '0;
        event_data.kind            <= db_register_error ? EVT_DB_REGISTER : EVT_DB_VALUE;
        event_data.data[QID_W-1:0] <= db_qid_s2;
        event_data.data[QID_W]     <= db_is_cq_s2;
      end
    end
  end

  okn_fifo #(
      .WIDTH($bits(fw_event_t)),
      .DEPTH(EVENT_DEPTH)
  ) u_event_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ctrl_all_clear),
      .push_valid(event_push),
      .push_ready(event_push_ready),
      .push_data (event_data),
      .pop_valid (arb_mbx_event_valid),
      .pop_ready (mbx_arb_event_ready),
      .pop_data  (arb_mbx_event),
      .count     (event_count)
  );

  // DOORBELL READY
  // The BAR0 slave takes a doorbell W on this flop alone, so the flop reserves a FIFO entry
  // for every doorbell that may still raise an event: the stages, the port, and a W that may
  // have been taken in the current cycle whenever the flop is high.
  localparam int unsigned CLAIM_W = $clog2(EVENT_DEPTH + 6);

  logic               db_ready_q;
  logic               event_pop;
  logic [CLAIM_W-1:0] event_claimed;

  assign event_pop = arb_mbx_event_valid && mbx_arb_event_ready;
  assign event_claimed = CLAIM_W'(event_count) + CLAIM_W'(event_push) + CLAIM_W'(db_valid_s2) +
      CLAIM_W'(arb_state_db_valid) + CLAIM_W'(arb_state_db_early) + CLAIM_W'(db_ready_q) -
      CLAIM_W'(event_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      db_ready_q <= 1'b0;
    end else begin
      db_ready_q <= (event_claimed < CLAIM_W'(EVENT_DEPTH));
    end
  end

  assign state_arb_db_ready = db_ready_q;

endmodule
