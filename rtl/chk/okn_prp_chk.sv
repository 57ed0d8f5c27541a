// Assertions bound into okn_prp.
module okn_prp_chk
  import okn_pkg::*;
#(
    parameter int unsigned NUM_WINDOWS  = 16,
    parameter int unsigned NUM_CMD_TAGS = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_quiesce,
    input logic ctrl_all_clear,
    input logic mbx_prp_task_valid,
    input logic prp_mbx_task_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input fw_task_t mbx_prp_task,  // only the tag is checked
    /* verilator lint_on UNUSEDSIGNAL */
    input logic prp_mbx_window_valid,
    input cmd_tag_t prp_mbx_window_tag,
    input logic dm_prp_task_done_valid,
    input cmd_tag_t dm_prp_task_done_tag,
    input logic dm_prp_done_valid,
    input cmd_tag_t dm_prp_done_tag,
    input logic parse_all_xfer_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input xfer_dispatch_t parse_all_xfer,  // only the tag is checked
    /* verilator lint_on UNUSEDSIGNAL */
    input cmd_tag_t dispatch_tag,
    input logic b_probe_q,
    input logic lookup_valid,
    input logic lookup_ready,
    input logic [NUM_WINDOWS-1:0] window_held,
    input logic dm_prp_req_valid,
    input logic prp_dm_req_ready,
    input prp_req_t dm_prp_req,
    input logic prp_dm_rsp_valid,
    input logic dm_prp_rsp_ready,
    input prp_rsp_t prp_dm_rsp,
    input logic prp_rd_req_valid,
    input logic rd_prp_req_ready,
    input rd_req_t prp_rd_req,
    input logic rd_prp_rsp_valid,
    input logic prp_rd_rsp_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input rd_rsp_t rd_prp_rsp,  // only the tag is checked
    /* verilator lint_on UNUSEDSIGNAL */
    input logic c_valid_q,
    input logic rsp_push_ready,
    input logic dispatch_valid_q,
    input logic hop_write_q,
    input logic b_valid_q,
    input cmd_tag_t stage_b_tag,
    input logic [NUM_CMD_TAGS-1:0] started_q,
    input logic [NUM_WINDOWS-1:0] window_pending,
    input logic [NUM_WINDOWS-1:0] window_lookup_match,
    input logic [NUM_WINDOWS-1:0] window_prefetch_match
);

  localparam int unsigned TAG_AW = $clog2(NUM_CMD_TAGS);

  default clocking cb @(posedge clk);
  endclocking

  // Assertions wait for a flop that leaves reset, because every flop starts random.
  logic checks_on_q;
  logic in_reset;

  assign in_reset = !rst_n;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on_q <= 1'b0;
    end else begin
      checks_on_q <= 1'b1;
    end
  end

  // OUTSTANDING REQUESTS
  int outstanding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= 0;
    end else if (ctrl_all_clear) begin
      outstanding_q <= 0;
    end else begin
      outstanding_q <= outstanding_q + int'(dm_prp_req_valid && prp_dm_req_ready) -
                       int'(prp_dm_rsp_valid && dm_prp_rsp_ready);
    end
  end

  // PORTS QUIET IN AND JUST AFTER RESET
  a_quiet_in_reset :
  assert property (!checks_on_q |-> !prp_dm_req_ready && !prp_rd_rsp_ready &&
                                    !prp_dm_rsp_valid && !prp_rd_req_valid);

  // RESPONSE HANDSHAKE
  a_rsp_held :
  assert property (disable iff (in_reset || !checks_on_q)
    prp_dm_rsp_valid && !dm_prp_rsp_ready && !ctrl_all_clear |=>
      prp_dm_rsp_valid && $stable(
      prp_dm_rsp
  ));

  a_rsp_known :
  assert property (disable iff (in_reset || !checks_on_q) prp_dm_rsp_valid |-> !$isunknown(
      prp_dm_rsp
  ));

  a_rsp_after_req :
  assert property (disable iff (in_reset || !checks_on_q) prp_dm_rsp_valid |-> outstanding_q > 0);

  a_rsp_fifo_room :
  assert property (disable iff (in_reset || !checks_on_q) c_valid_q |-> rsp_push_ready);

  // CURSOR WRITES
  // A list page hop waits for the write port only while a dispatch holds it.
  a_hop_write_waits_for_dispatch :
  assert property (disable iff (in_reset || !checks_on_q)
    hop_write_q && !ctrl_all_clear |=> hop_write_q == $past(
      dispatch_valid_q
  ));

  // STARTED BITS
  // A request in stage B has set its tag's bit, which a dispatch in the cycle of the accept
  // must not have cleared.
  a_started_in_stage_b :
  assert property (disable iff (in_reset || !checks_on_q)
    b_valid_q |-> started_q[TAG_AW'(stage_b_tag)]);

  // WINDOW KEYS
  // The cache reads its lookup results as OR reductions, which needs unique keys.
  a_lookup_one_window :
  assert property (disable iff (in_reset || !checks_on_q) $onehot0(window_lookup_match));

  a_prefetch_one_window :
  assert property (disable iff (in_reset || !checks_on_q) $onehot0(window_prefetch_match));

  // REQUEST HANDSHAKE FROM THE DATA MOVER
  a_req_held :
  assert property (disable iff (in_reset || !checks_on_q)
    dm_prp_req_valid && !prp_dm_req_ready && !ctrl_all_clear |=>
      dm_prp_req_valid && $stable(
      dm_prp_req
  ));

  // FIRMWARE TASKS
  // Between the windows report of a task and its done, every lookup of the tag finds its window
  // filled. The checker keeps no page rule of its own, so a data mover that asks for a page
  // okn_prp did not fetch is caught as well.
  logic [NUM_CMD_TAGS-1:0] task_answered_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      task_answered_q <= '0;
    end else if (ctrl_all_clear) begin
      task_answered_q <= '0;
    end else begin
      if (mbx_prp_task_valid && prp_mbx_task_ready) begin
        task_answered_q[TAG_AW'(mbx_prp_task.tag)] <= 1'b0;
      end
      if (dm_prp_task_done_valid) task_answered_q[TAG_AW'(dm_prp_task_done_tag)] <= 1'b0;
      if (prp_mbx_window_valid) task_answered_q[TAG_AW'(prp_mbx_window_tag)] <= 1'b1;
    end
  end

  a_task_lookup_never_misses :
  assert property (disable iff (in_reset || !checks_on_q)
    lookup_valid && !b_probe_q && task_answered_q[TAG_AW'(stage_b_tag)] |-> lookup_ready);

  a_task_ready_after_reset :
  assert property (!checks_on_q |-> !prp_mbx_task_ready && !prp_mbx_window_valid);

  // Two entries hold at most three windows each, a page window each for k and k + 1 and the
  // chain window that leads to them.
  a_held_windows_bounded :
  assert property (disable iff (in_reset || !checks_on_q) $countones(window_held) <= 6);

  // COMMAND DONE
  // The done of a command closes its windows for good, so no request of the tag may follow it
  // before the tag is dispatched again.
  logic [NUM_CMD_TAGS-1:0] ended_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ended_q <= '0;
    end else if (ctrl_all_clear) begin
      ended_q <= '0;
    end else begin
      if (dispatch_valid_q) ended_q[TAG_AW'(dispatch_tag)] <= 1'b0;
      if (dm_prp_done_valid) ended_q[TAG_AW'(dm_prp_done_tag)] <= 1'b1;
    end
  end

  a_no_request_after_done :
  assert property (disable iff (in_reset || !checks_on_q)
    dm_prp_req_valid && prp_dm_req_ready && ended_q[TAG_AW'(dm_prp_req.tag)] |->
      (dispatch_valid_q && (dispatch_tag == dm_prp_req.tag)) ||
      (parse_all_xfer_valid && (parse_all_xfer.tag == dm_prp_req.tag)));

  // LIST READS
  a_no_read_in_drain :
  assert property (disable iff (in_reset || !checks_on_q) prp_rd_req_valid |-> !ctrl_all_quiesce);

  a_read_held :
  assert property (disable iff (in_reset || !checks_on_q)
    prp_rd_req_valid && !rd_prp_req_ready && !ctrl_all_clear |=>
      ctrl_all_quiesce || (prp_rd_req_valid && $stable(
      prp_rd_req
  )));

  a_read_is_window :
  assert property (disable iff (in_reset || !checks_on_q)
    prp_rd_req_valid |-> (prp_rd_req.addr[5:0] == '0) && (prp_rd_req.len == AXI_LEN_W'(1)) &&
                         (32'(prp_rd_req.tag) < NUM_WINDOWS));

  a_r_always_ready :
  assert property (disable iff (in_reset || !checks_on_q) prp_rd_rsp_ready);

  a_r_for_pending_window :
  assert property (disable iff (in_reset || !checks_on_q)
    rd_prp_rsp_valid |-> (32'(rd_prp_rsp.tag) < NUM_WINDOWS) &&
                         window_pending[rd_prp_rsp.tag[$clog2(
      NUM_WINDOWS
  )-1:0]]);

endmodule

bind okn_prp okn_prp_chk #(
    .NUM_CMD_TAGS(NUM_CMD_TAGS)
) u_prp_chk (
    .*,
    .stage_b_tag(b_req_q.tag),
    .window_held(u_cache.held_q),
    .window_pending(u_cache.pending_q),
    .window_lookup_match(u_cache.lookup_match),
    .window_prefetch_match(u_cache.prefetch_match)
);
