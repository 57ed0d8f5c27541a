// Assertions for queue state and admission, bound into okn_queue_arb.
// disable iff reads rst_n as data, which is harmless in a checker
/* verilator lint_off SYNCASYNCNET */
module okn_queue_arb_chk
  import okn_pkg::*;
#(
    parameter int unsigned NUM_QUEUES   = 129,
    parameter int unsigned NUM_CMD_TAGS = 1024,
    parameter int unsigned NUM_GROUPS   = 64
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          ctrl_all_clear,
    input logic                          ctrl_all_qcfg_valid,
    // only the operation, the queue kind and the qid are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input queue_cfg_t                    ctrl_all_qcfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [NUM_QUEUES-1:0] sq_stop,
    input logic                          bar_arb_db_valid,
    input logic                          arb_bar_db_ready,
    input logic                          event_push,
    input logic                          event_push_ready,
    input logic                          arb_mbx_event_valid,
    input logic                          mbx_arb_event_ready,
    input fw_event_t                     arb_mbx_event,
    input logic                          arb_fetch_admit_valid,
    input admit_t                        arb_fetch_admit,
    input logic                          arb_reg_admit_valid,
    input group_admit_t                  arb_reg_admit,
    input logic         [NUM_GROUPS-1:0] reg_arb_open,
    input admit_cnt_t   [NUM_GROUPS-1:0] reg_arb_allow,
    input logic                          fetch_arb_fetched_valid,
    input fetched_t                      fetch_arb_fetched,
    input admit_cnt_t   [NUM_QUEUES-1:0] sq_unfetched,
    input logic         [NUM_QUEUES-1:0] sq_enable,
    input logic                          cpl_all_release_valid,
    input logic         [   CMD_TAG_W:0] arb_ctrl_inflight,
    input logic                          state_urgent_refused,
    input logic signed  [ CMD_TAG_W+2:0] shared_free,
    input logic         [NUM_QUEUES-1:0] sq_reserved,
    input sq_prio_e     [NUM_QUEUES-1:0] sq_prio,
    input logic         [NUM_QUEUES-1:0] sq_owed,
    input admit_cnt_t   [NUM_QUEUES-1:0] sq_own_used,
    input logic                          state_pool_unhold,
    input admit_cnt_t                    state_pool_unhold_count,
    input admit_cnt_t                    take_own_s3
);

  localparam int OWN_TAGS = 8;

  localparam int unsigned GIDX_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;

  // VERDICT HISTORY
  // Entry k holds the port of k + 1 cycles ago. The depth follows REG_VERDICT_LEAD, so the
  // check stays on the verdict the pick stage sampled.
  logic [NUM_GROUPS-1:0] open_history[REG_VERDICT_LEAD];
  admit_cnt_t [NUM_GROUPS-1:0] allow_history[REG_VERDICT_LEAD];
  logic [NUM_GROUPS-1:0] open_lead;
  admit_cnt_t [NUM_GROUPS-1:0] allow_lead;
  logic [NUM_GROUPS-1:0] unclosed_q;  // admitted, regulator not yet seen closed
  logic [NUM_GROUPS-1:0] unclosed_d1;
  logic [NUM_GROUPS-1:0] unclosed_d2;
  logic [NUM_GROUPS-1:0] admitted_now;
  logic [NUM_QUEUES-1:0] enable_d1;
  logic [NUM_QUEUES-1:0] owed_d1;  // owed bits of the count stage cycle

  always_comb begin
    admitted_now = '0;
    if (arb_reg_admit_valid) begin
      admitted_now[GIDX_W'(arb_reg_admit.group)] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < REG_VERDICT_LEAD; k++) begin
        open_history[k]  <= '0;
        allow_history[k] <= '0;
      end
      enable_d1   <= '0;
      owed_d1     <= '0;
      unclosed_q  <= '0;
      unclosed_d1 <= '0;
      unclosed_d2 <= '0;
    end else begin
      open_history[0]  <= reg_arb_open;
      allow_history[0] <= reg_arb_allow;
      for (int k = 1; k < REG_VERDICT_LEAD; k++) begin
        open_history[k]  <= open_history[k-1];
        allow_history[k] <= allow_history[k-1];
      end
      enable_d1   <= sq_enable;
      owed_d1     <= sq_owed;
      unclosed_d1 <= unclosed_q;
      unclosed_d2 <= unclosed_d1;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (ctrl_all_clear) begin
          unclosed_q[g] <= 1'b0;
        end else if (admitted_now[g]) begin
          unclosed_q[g] <= 1'b1;
        end else if (!reg_arb_open[g] || (reg_arb_allow[g] == '0)) begin
          unclosed_q[g] <= 1'b0;
        end
      end
    end
  end

  assign open_lead  = open_history[REG_VERDICT_LEAD-1];
  assign allow_lead = allow_history[REG_VERDICT_LEAD-1];

  // EVENT HANDSHAKE
  a_event_stable :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    arb_mbx_event_valid && !mbx_arb_event_ready |=> arb_mbx_event_valid && $stable(
      arb_mbx_event
  ))
  else $error("event changed before it was taken");

  a_event_no_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !(event_push && !event_push_ready))
  else $error("doorbell event pushed into a full FIFO");

  // The BAR0 slave takes a doorbell W only in a cycle with ready high.
  a_db_after_ready :
  assert property (@(posedge clk) disable iff (!rst_n) bar_arb_db_valid |-> $past(arb_bar_db_ready))
  else $error("doorbell without ready in the cycle before");

  // ADMISSION
  a_admit_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_fetch_admit_valid |-> (arb_fetch_admit.count != '0) &&
        (arb_fetch_admit.count <= admit_cnt_t'(MAX_FETCH_ENTRIES)))
  else $error("admission count out of range");

  a_admit_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_fetch_admit_valid |-> (arb_fetch_admit.qid < QID_W'(NUM_QUEUES)) &&
        (arb_fetch_admit.admin == (arb_fetch_admit.qid == '0)) &&
        !(arb_fetch_admit.admin && arb_fetch_admit.urgent))
  else $error("admission names a bad queue");

  a_regulated_only_io :
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_reg_admit_valid |-> arb_fetch_admit_valid && !arb_fetch_admit.admin &&
        (arb_reg_admit.count == arb_fetch_admit.count))
  else $error("regulator admission without a matching I/O admission");

  a_admin_not_regulated :
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_fetch_admit_valid && !arb_fetch_admit.admin |-> arb_reg_admit_valid)
  else $error("I/O admission not reported to the regulator");

  // VERDICT LEAD AND ONE ADMISSION PER VERDICT
  a_verdict_lead :
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_reg_admit_valid |-> open_lead[GIDX_W'(arb_reg_admit.group)] &&
        (allow_lead[GIDX_W'(arb_reg_admit.group)] >= arb_reg_admit.count))
  else $error("admission exceeds the verdict sampled REG_VERDICT_LEAD cycles earlier");

  a_no_double_admission :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    arb_reg_admit_valid |-> !unclosed_q[GIDX_W'(arb_reg_admit.group)] &&
        !unclosed_d1[GIDX_W'(arb_reg_admit.group)] &&
        !unclosed_d2[GIDX_W'(arb_reg_admit.group)])
  else $error("group admitted again before its verdict was recomputed");

  // COUNTS
  a_fetched_bound :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    fetch_arb_fetched_valid |-> (fetch_arb_fetched.qid < QID_W'(NUM_QUEUES)) &&
        (fetch_arb_fetched.count <= sq_unfetched[fetch_arb_fetched.qid]))
  else $error("fetched more entries than were admitted");

  a_tags_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_ctrl_inflight <= (CMD_TAG_W + 1)'(NUM_CMD_TAGS))
  else $error("more commands in flight than command tags");

  a_release_owed :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    cpl_all_release_valid |-> arb_ctrl_inflight != '0)
  else $error("release with nothing in flight");

  // TAG LEDGER
  // Every tag is in the shared pool, held by a command in flight, held back
  // unused by a reserved SQ, or on its way back from a deleted one.
  int held_back;
  int tags_held;

  always_comb begin
    held_back = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (sq_reserved[q]) held_back += OWN_TAGS - int'(sq_own_used[q]);
    end
    tags_held = int'(shared_free) + int'(arb_ctrl_inflight) + held_back;
  end

  a_tags_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    tags_held <= int'(NUM_CMD_TAGS))
  else $error("shared pool and held tags exceed the command tags");

  a_tag_ledger :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    tags_held + (state_pool_unhold ? int'(state_pool_unhold_count) : 0) == int'(NUM_CMD_TAGS))
  else $error("command tags lost or made up");

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_own
    a_own_bound :
    assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
      (int'(sq_own_used[q]) <= OWN_TAGS) && (sq_reserved[q] || (sq_own_used[q] == '0)))
    else $error("own tags out of range or held by an SQ without a reservation");
  end

  a_owed_no_own :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    arb_fetch_admit_valid && (take_own_s3 != '0) |-> !owed_d1[arb_fetch_admit.qid])
  else $error("owed SQ took own tags");

  // An urgent CREATE past the limit is taken and makes a high priority SQ without own tags.
  qid_t cfg_qid_d1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_qid_d1 <= '0;
    end else begin
      cfg_qid_d1 <= ctrl_all_qcfg.qid;
    end
  end

  a_urgent_limit :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    state_urgent_refused |=> sq_enable[cfg_qid_d1] && (sq_prio[cfg_qid_d1] == PRIO_HIGH) &&
        !sq_reserved[cfg_qid_d1] && (sq_own_used[cfg_qid_d1] == '0))
  else $error("urgent SQ past the limit not made high priority without own tags");

  // The controller refuses a CREATE of an SQ that is running or has entries left to fetch.
  a_create_idle :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    ctrl_all_qcfg_valid && !ctrl_all_qcfg.is_cq && (ctrl_all_qcfg.op == QOP_CREATE) &&
        (ctrl_all_qcfg.qid < QID_W'(NUM_QUEUES)) |->
        !(sq_enable[ctrl_all_qcfg.qid] && !sq_stop[ctrl_all_qcfg.qid]) &&
        (sq_unfetched[ctrl_all_qcfg.qid] == '0))
  else $error("CREATE of an SQ that is not idle");

  a_admin_enabled :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
    arb_fetch_admit_valid |-> enable_d1[arb_fetch_admit.qid])
  else $error("admission of a queue that was not enabled");

endmodule

bind okn_queue_arb okn_queue_arb_chk #(
    .NUM_QUEUES  (NUM_QUEUES),
    .NUM_CMD_TAGS(NUM_CMD_TAGS),
    .NUM_GROUPS  (NUM_GROUPS)
) u_queue_arb_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .ctrl_all_clear         (ctrl_all_clear),
    .ctrl_all_qcfg_valid    (ctrl_all_qcfg_valid),
    .ctrl_all_qcfg          (ctrl_all_qcfg),
    .sq_stop                (sq_stop),
    .bar_arb_db_valid       (bar_arb_db_valid),
    .arb_bar_db_ready       (arb_bar_db_ready),
    .event_push             (u_state.u_doorbell.event_push),
    .event_push_ready       (u_state.u_doorbell.event_push_ready),
    .arb_mbx_event_valid    (arb_mbx_event_valid),
    .mbx_arb_event_ready    (mbx_arb_event_ready),
    .arb_mbx_event          (arb_mbx_event),
    .arb_fetch_admit_valid  (arb_fetch_admit_valid),
    .arb_fetch_admit        (arb_fetch_admit),
    .arb_reg_admit_valid    (arb_reg_admit_valid),
    .arb_reg_admit          (arb_reg_admit),
    .reg_arb_open           (reg_arb_open),
    .reg_arb_allow          (reg_arb_allow),
    .fetch_arb_fetched_valid(fetch_arb_fetched_valid),
    .fetch_arb_fetched      (fetch_arb_fetched),
    .sq_unfetched           (sq_unfetched),
    .sq_enable              (sq_enable),
    .cpl_all_release_valid  (cpl_all_release_valid),
    .arb_ctrl_inflight      (arb_ctrl_inflight),
    .state_urgent_refused   (state_urgent_refused),
    .shared_free            (shared_free),
    .sq_reserved            (sq_reserved),
    .sq_prio                (sq_prio),
    .sq_owed                (sq_owed),
    .sq_own_used            (sq_own_used),
    .state_pool_unhold      (state_pool_unhold),
    .state_pool_unhold_count(state_pool_unhold_count),
    .take_own_s3            (take_own_s3)
);
