// Assertions for the SQE fetch unit.
module okn_sqe_fetch_chk
  import okn_pkg::*;
#(
    parameter int unsigned NUM_QUEUES     = 129,
    parameter int unsigned NUM_CMD_TAGS   = 1024,
    parameter int unsigned NUM_FETCH_TAGS = 64
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            ctrl_all_clear,
    input logic                            ctrl_all_quiesce,
    input logic                            fetch_rd_req_valid,
    input logic                            rd_fetch_req_ready,
    input rd_req_t                         fetch_rd_req,
    input logic                            rd_fetch_rsp_valid,
    input logic                            fetch_rd_rsp_ready,
    input rd_tag_t                         rd_fetch_rsp_tag,
    input logic                            cpl_all_release_valid,
    input cmd_tag_t                        release_tag,
    input logic                            parse_fetch_done_valid,
    input fetch_tag_t                      parse_fetch_done,
    input logic                            issue,
    input logic                            issue_slot_free,
    input logic       [               4:0] issue_pending,
    input logic       [               3:0] issue_count,
    input logic       [    NUM_QUEUES-1:0] queued_q,
    input logic       [    NUM_QUEUES-1:0] busy_q,
    input logic       [NUM_FETCH_TAGS-1:0] tag_busy_q,
    input logic                            advance_valid_s1,
    input fetch_tag_t                      advance_tag_s1,
    input logic                            pair_good,
    input cmd_tag_t                        tag_pop,
    input logic                            tag_available
);

  // Assertions are gated by a flop rather than by rst_n itself, so rst_n stays a pure async reset.
  logic checking_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking_q <= 1'b0;
    end else begin
      checking_q <= 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!checking_q);

  // HANDSHAKES DRIVEN HERE
  a_req_hold :
  assert property (fetch_rd_req_valid && !rd_fetch_req_ready && !ctrl_all_clear |=>
      fetch_rd_req_valid && $stable(
      fetch_rd_req
  ));
  a_rsp_ready_constant :
  assert property (fetch_rd_rsp_ready);
  a_req_len :
  assert property (fetch_rd_req_valid |-> fetch_rd_req.len[0] && (fetch_rd_req.len < 8'd16));
  a_req_no_page_cross :
  assert property (fetch_rd_req_valid |-> (32'(fetch_rd_req.addr[11:0])
      + 32'(fetch_rd_req.len) * 32 + 32) <= 32'd4096);

  // ISSUE
  a_issue_has_entries :
  assert property (issue |-> issue_pending != '0 && issue_count != '0 && issue_count <= 4'd8);
  a_issue_not_in_quiesce :
  assert property (ctrl_all_quiesce |-> !issue);
  a_issue_slot :
  assert property (issue |-> issue_slot_free);
  a_queued_or_busy :
  assert property ((queued_q & busy_q) == '0);

  // FETCH TAGS
  a_beat_busy_tag :
  assert property (rd_fetch_rsp_valid |-> tag_busy_q[rd_fetch_rsp_tag]);
  a_beat_after_tracker_write :
  assert property (rd_fetch_rsp_valid && advance_valid_s1 |-> advance_tag_s1 != rd_fetch_rsp_tag);
  a_done_busy_tag :
  assert property (parse_fetch_done_valid |-> tag_busy_q[parse_fetch_done]);

  // COMMAND TAG FREE LIST
  logic [NUM_CMD_TAGS-1:0] tag_free_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_free_q <= '1;
    end else if (ctrl_all_clear) begin
      tag_free_q <= '1;
    end else begin
      if (pair_good) begin
        tag_free_q[tag_pop] <= 1'b0;
      end
      if (cpl_all_release_valid) begin
        tag_free_q[release_tag] <= 1'b1;
      end
    end
  end

  a_free_list_no_underflow :
  assert property (pair_good |-> tag_available);
  a_pop_free_tag :
  assert property (pair_good && !ctrl_all_clear |-> tag_free_q[tag_pop]);
  a_release_held_tag :
  assert property (cpl_all_release_valid && !ctrl_all_clear |-> !tag_free_q[release_tag]);
  a_release_in_range :
  assert property (cpl_all_release_valid |-> 32'(release_tag) < NUM_CMD_TAGS);

endmodule

bind okn_sqe_fetch okn_sqe_fetch_chk #(
    .NUM_QUEUES    (NUM_QUEUES),
    .NUM_CMD_TAGS  (NUM_CMD_TAGS),
    .NUM_FETCH_TAGS(NUM_FETCH_TAGS)
) u_okn_sqe_fetch_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ctrl_all_clear        (ctrl_all_clear),
    .ctrl_all_quiesce      (ctrl_all_quiesce),
    .fetch_rd_req_valid    (fetch_rd_req_valid),
    .rd_fetch_req_ready    (rd_fetch_req_ready),
    .fetch_rd_req          (fetch_rd_req),
    .rd_fetch_rsp_valid    (rd_fetch_rsp_valid),
    .fetch_rd_rsp_ready    (fetch_rd_rsp_ready),
    .rd_fetch_rsp_tag      (rd_fetch_rsp.tag),
    .cpl_all_release_valid (cpl_all_release_valid),
    .release_tag           (cpl_all_release.tag),
    .parse_fetch_done_valid(parse_fetch_done_valid),
    .parse_fetch_done      (parse_fetch_done),
    .issue                 (issue),
    .issue_slot_free       (issue_slot_free),
    .issue_pending         (issue_pending),
    .issue_count           (issue_count),
    .queued_q              (queued_q),
    .busy_q                (busy_q),
    .tag_busy_q            (tag_busy_q),
    .advance_valid_s1      (advance_valid_s1),
    .advance_tag_s1        (fetch_tag_t'(advance_tag_s1)),
    .pair_good             (pair_good),
    .tag_pop               (tag_pop),
    .tag_available         (tag_available)
);
