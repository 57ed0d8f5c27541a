// Cross-unit assertions on the command path.
// Checkers take whole port structs and test some fields, and disable on the async reset.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module okn_top_chk
  import okn_pkg::*;
#(
    parameter int unsigned NUM_QUEUES   = 129,
    parameter int unsigned NUM_CMD_TAGS = 1024
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           ctrl_all_clear,
    input logic                           ctrl_all_qcfg_valid,
    input queue_cfg_t                     ctrl_all_qcfg,
    input logic                           fetch_parse_sqe_valid,
    input fetched_sqe_t                   fetch_parse_sqe,
    input logic                           parse_cpl_ctx_valid,
    input cpl_dispatch_t                  parse_cpl_ctx,
    input logic                           nvme_ftl_cmd_valid,
    input logic                           ftl_nvme_cmd_ready,
    input ftl_cmd_t                       nvme_ftl_cmd,
    input logic                           parse_mbx_fwd_valid,
    input logic                           mbx_parse_fwd_ready,
    input cmd_tag_t                       parse_mbx_fwd,
    input logic                           parse_cpl_err_valid,
    input logic                           cpl_parse_err_ready,
    input tag_status_t                    parse_cpl_err,
    input logic                           dm_wr_req_valid,
    input logic                           wr_dm_req_ready,
    input wr_req_t                        dm_wr_req,
    input logic                           dm_cpl_done_valid,
    input tag_status_t                    dm_cpl_done,
    input logic                           mbx_all_task_valid,
    input logic                           all_mbx_task_ready,
    input fw_task_t                       mbx_all_task,
    input logic                           dm_mbx_task_done_valid,
    input tag_status_t                    dm_mbx_task_done,
    input logic                           cpl_wr_req_valid,
    input logic                           wr_cpl_req_ready,
    input wr_req_t                        cpl_wr_req,
    input logic                           cpl_all_release_valid,
    input tag_release_t                   cpl_all_release,
    input qptr_t         [NUM_QUEUES-1:0] cpl_arb_cq_tail,
    input qptr_t         [NUM_QUEUES-1:0] arb_cpl_cq_head
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || ctrl_all_clear);

  localparam int unsigned TAG_IDX_W = $clog2(NUM_CMD_TAGS);

  typedef logic [TAG_IDX_W-1:0] tag_idx_t;

  // HANDSHAKES
  logic     take;
  logic     dispatch;
  logic     to_ftl;
  logic     to_firmware;
  logic     to_error;
  logic     data_write;
  logic     data_done;
  logic     task_start;
  logic     task_end;
  logic     cqe_write;
  logic     release_tag;
  tag_idx_t take_tag;
  tag_idx_t dispatch_tag;
  tag_idx_t ftl_tag;
  tag_idx_t firmware_tag;
  tag_idx_t error_tag;
  tag_idx_t data_tag;
  tag_idx_t done_tag;
  tag_idx_t task_start_tag;
  tag_idx_t task_end_tag;
  tag_idx_t cqe_tag;
  tag_idx_t released_tag;

  assign take = fetch_parse_sqe_valid && !fetch_parse_sqe.error && !fetch_parse_sqe.discard;
  assign dispatch = parse_cpl_ctx_valid;
  assign to_ftl = nvme_ftl_cmd_valid && ftl_nvme_cmd_ready;
  assign to_firmware = parse_mbx_fwd_valid && mbx_parse_fwd_ready;
  assign to_error = parse_cpl_err_valid && cpl_parse_err_ready;
  assign data_write = dm_wr_req_valid && wr_dm_req_ready;
  assign data_done = dm_cpl_done_valid;
  assign task_start = mbx_all_task_valid && all_mbx_task_ready;
  assign task_end = dm_mbx_task_done_valid;
  assign cqe_write = cpl_wr_req_valid && wr_cpl_req_ready;
  assign release_tag = cpl_all_release_valid;

  assign take_tag = tag_idx_t'(fetch_parse_sqe.tag);
  assign dispatch_tag = tag_idx_t'(parse_cpl_ctx.tag);
  assign ftl_tag = tag_idx_t'(nvme_ftl_cmd.tag);
  assign firmware_tag = tag_idx_t'(parse_mbx_fwd);
  assign error_tag = tag_idx_t'(parse_cpl_err.tag);
  assign data_tag = tag_idx_t'(dm_wr_req.tag);
  assign done_tag = tag_idx_t'(dm_cpl_done.tag);
  assign task_start_tag = tag_idx_t'(mbx_all_task.tag);
  assign task_end_tag = tag_idx_t'(dm_mbx_task_done.tag);
  assign cqe_tag = tag_idx_t'(cpl_wr_req.tag);
  assign released_tag = tag_idx_t'(cpl_all_release.tag);

  // QUEUE MAP
  qid_t [NUM_QUEUES-1:0] cq_of_sq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_of_sq <= '0;
    end else if (ctrl_all_qcfg_valid && !ctrl_all_qcfg.is_cq && ctrl_all_qcfg.op == QOP_CREATE
                 && ctrl_all_qcfg.qid < QID_W'(NUM_QUEUES)) begin
      cq_of_sq[ctrl_all_qcfg.qid] <= ctrl_all_qcfg.cqid;
    end
  end

  // PER-TAG HISTORY
  // Cleared with the controller, because a controller reset drops every command without a CQE.
  logic  [NUM_CMD_TAGS-1:0]       taken;
  logic  [NUM_CMD_TAGS-1:0]       dispatched;
  logic  [NUM_CMD_TAGS-1:0]       routed;  // FTL, firmware or error path taken
  logic  [NUM_CMD_TAGS-1:0]       wrote_data;
  logic  [NUM_CMD_TAGS-1:0]       data_finished;
  logic  [NUM_CMD_TAGS-1:0]       cqe_sent;
  logic  [NUM_CMD_TAGS-1:0]       task_seen;  // a firmware data task of the tag was taken
  logic  [NUM_CMD_TAGS-1:0][ 3:0] tasks_open;  // firmware data tasks taken and not yet done
  qid_t  [NUM_CMD_TAGS-1:0]       tag_sqid;
  logic  [NUM_CMD_TAGS-1:0][15:0] tag_cid;
  awid_t [NUM_CMD_TAGS-1:0]       tag_awid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken         <= '0;
      dispatched    <= '0;
      routed        <= '0;
      wrote_data    <= '0;
      data_finished <= '0;
      cqe_sent      <= '0;
      task_seen     <= '0;
      tasks_open    <= '0;
    end else if (ctrl_all_clear) begin
      taken         <= '0;
      dispatched    <= '0;
      routed        <= '0;
      wrote_data    <= '0;
      data_finished <= '0;
      cqe_sent      <= '0;
      task_seen     <= '0;
      tasks_open    <= '0;
    end else begin
      if (release_tag) begin
        taken[released_tag]         <= 1'b0;
        dispatched[released_tag]    <= 1'b0;
        routed[released_tag]        <= 1'b0;
        wrote_data[released_tag]    <= 1'b0;
        data_finished[released_tag] <= 1'b0;
        cqe_sent[released_tag]      <= 1'b0;
        task_seen[released_tag]     <= 1'b0;
      end
      if (take) taken[take_tag] <= 1'b1;
      if (dispatch) dispatched[dispatch_tag] <= 1'b1;
      if (to_ftl) routed[ftl_tag] <= 1'b1;
      if (to_firmware) routed[firmware_tag] <= 1'b1;
      if (to_error) routed[error_tag] <= 1'b1;
      if (data_write) wrote_data[data_tag] <= 1'b1;
      if (data_done) data_finished[done_tag] <= 1'b1;
      if (cqe_write) cqe_sent[cqe_tag] <= 1'b1;
      if (task_start) task_seen[task_start_tag] <= 1'b1;
      if (task_start && !(task_end && task_end_tag == task_start_tag)) begin
        tasks_open[task_start_tag] <= tasks_open[task_start_tag] + 4'd1;
      end
      if (task_end && !(task_start && task_end_tag == task_start_tag)) begin
        tasks_open[task_end_tag] <= tasks_open[task_end_tag] - 4'd1;
      end
    end
  end

  // Fields are read only while their tag is taken, so they need no reset.
  always_ff @(posedge clk) begin
    if (take) begin
      tag_sqid[take_tag] <= fetch_parse_sqe.qid;
      tag_cid[take_tag]  <= fetch_parse_sqe.sqe.cid;
    end
    if (data_write) tag_awid[data_tag] <= dm_wr_req.awid;
  end

  // EXACTLY ONCE
  // A tag is handed to parse once until it is released.
  a_take_free :
  assert property (take |-> !taken[take_tag]);
  a_release_taken :
  assert property (release_tag |-> taken[released_tag]);
  a_release_sq :
  assert property (release_tag |-> cpl_all_release.sqid == tag_sqid[released_tag]);
  a_take_not_released :
  assert property (take && release_tag |-> take_tag != released_tag);

  // The completion context carries the SQ, CID and CQ of the entry that took the tag.
  a_dispatch_once :
  assert property (dispatch |-> taken[dispatch_tag] && !dispatched[dispatch_tag]);
  a_dispatch_sq :
  assert property (dispatch |-> parse_cpl_ctx.ctx.sqid == tag_sqid[dispatch_tag]);
  a_dispatch_cid :
  assert property (dispatch |-> parse_cpl_ctx.ctx.cid == tag_cid[dispatch_tag]);
  a_dispatch_cq :
  assert property (dispatch |-> parse_cpl_ctx.ctx.cqid == cq_of_sq[tag_sqid[dispatch_tag]]);

  // Every dispatched tag goes to exactly one of the FTL, firmware and the error path.
  a_route_ftl :
  assert property (to_ftl |-> taken[ftl_tag] && !routed[ftl_tag]);
  a_route_firmware :
  assert property (to_firmware |-> taken[firmware_tag] && !routed[firmware_tag]);
  a_route_error :
  assert property (to_error |-> taken[error_tag] && !routed[error_tag]);
  a_route_apart :
  assert property (!(to_ftl && to_firmware && ftl_tag == firmware_tag)
      && !(to_ftl && to_error && ftl_tag == error_tag)
      && !(to_firmware && to_error && firmware_tag == error_tag));

  // One CQE per dispatch, and the tag returns only after it.
  a_cqe_once :
  assert property (cqe_write |-> dispatched[cqe_tag] && routed[cqe_tag] && !cqe_sent[cqe_tag]);
  a_release_after_cqe :
  assert property (release_tag |-> cqe_sent[released_tag] && routed[released_tag]);

  // CQE AFTER DATA
  // Data writes of a tag are requested before its data-done and its CQE, all on one AWID, and
  // the write port keeps requests of one AWID in order on the host port.
  a_data_before_done :
  assert property (data_write |-> taken[data_tag] && !data_finished[data_tag] && !cqe_sent[data_tag]);
  a_data_one_awid :
  assert property (data_write && wrote_data[data_tag] |-> dm_wr_req.awid == tag_awid[data_tag]);
  a_data_done_once :
  assert property (data_done |-> taken[done_tag] && !data_finished[done_tag]);
  // A forwarded command moves its data in firmware data tasks, whose done events reach
  // firmware, so its CQE waits for every task of its tag to be done instead of data-done.
  a_cqe_after_data :
  assert property (cqe_write && wrote_data[cqe_tag] |->
      (data_finished[cqe_tag] || (task_seen[cqe_tag] && tasks_open[cqe_tag] == '0))
      && cpl_wr_req.awid == tag_awid[cqe_tag]);
  a_task_done_taken :
  assert property (task_end |-> tasks_open[task_end_tag] != '0
      || (task_start && task_start_tag == task_end_tag));
  a_task_data_open :
  assert property (data_write && task_seen[data_tag] |-> tasks_open[data_tag] != '0
      || (task_start && task_start_tag == data_tag));
  a_cqe_not_with_data :
  assert property (cqe_write && data_write |-> cqe_tag != data_tag);

  // CQ ROOM
  // A tail that moves onto the head would make a full CQ look empty to the host.
  logic [NUM_QUEUES-1:0] config_seen;
  logic                  clear_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      config_seen <= '0;
      clear_seen  <= 1'b0;
    end else begin
      clear_seen <= ctrl_all_clear;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        config_seen[q] <= ctrl_all_qcfg_valid && ctrl_all_qcfg.is_cq
            && ctrl_all_qcfg.qid == QID_W'(q);
      end
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_cq
    a_tail_not_on_head :
    assert property (!clear_seen && !config_seen[q] && !(ctrl_all_qcfg_valid && ctrl_all_qcfg.qid == QID_W'(q))
        && cpl_arb_cq_tail[q] != $past(
        cpl_arb_cq_tail[q]
    ) |-> cpl_arb_cq_tail[q] != arb_cpl_cq_head[q]);
  end

endmodule

bind okn_top okn_top_chk #(
    .NUM_QUEUES  (NUM_QUEUES),
    .NUM_CMD_TAGS(NUM_CMD_TAGS)
) u_okn_top_chk (
    .clk                   (clk),
    .rst_n                 (rst_sync_n),
    .ctrl_all_clear        (ctrl_all_clear),
    .ctrl_all_qcfg_valid   (ctrl_all_qcfg_valid),
    .ctrl_all_qcfg         (ctrl_all_qcfg),
    .fetch_parse_sqe_valid (fetch_parse_sqe_valid),
    .fetch_parse_sqe       (fetch_parse_sqe),
    .parse_cpl_ctx_valid   (parse_cpl_ctx_valid),
    .parse_cpl_ctx         (parse_cpl_ctx),
    .nvme_ftl_cmd_valid    (nvme_ftl_cmd_valid_unit),
    .ftl_nvme_cmd_ready    (ftl_nvme_cmd_ready_en),
    .nvme_ftl_cmd          (nvme_ftl_cmd),
    .parse_mbx_fwd_valid   (parse_mbx_fwd_valid),
    .mbx_parse_fwd_ready   (mbx_parse_fwd_ready),
    .parse_mbx_fwd         (parse_mbx_fwd),
    .parse_cpl_err_valid   (parse_cpl_err_valid),
    .cpl_parse_err_ready   (cpl_parse_err_ready),
    .parse_cpl_err         (parse_cpl_err),
    .dm_wr_req_valid       (dm_wr_req_valid),
    .wr_dm_req_ready       (wr_dm_req_ready),
    .dm_wr_req             (dm_wr_req),
    .dm_cpl_done_valid     (dm_cpl_done_valid),
    .dm_cpl_done           (dm_cpl_done),
    .mbx_all_task_valid    (mbx_all_task_valid),
    .all_mbx_task_ready    (all_mbx_task_ready),
    .mbx_all_task          (mbx_all_task),
    .dm_mbx_task_done_valid(dm_mbx_task_done_valid),
    .dm_mbx_task_done      (dm_mbx_task_done),
    .cpl_wr_req_valid      (cpl_wr_req_valid),
    .wr_cpl_req_ready      (wr_cpl_req_ready),
    .cpl_wr_req            (cpl_wr_req),
    .cpl_all_release_valid (cpl_all_release_valid),
    .cpl_all_release       (cpl_all_release),
    .cpl_arb_cq_tail       (cpl_arb_cq_tail),
    .arb_cpl_cq_head       (arb_cpl_cq_head)
);
