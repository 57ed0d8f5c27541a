// Write chunk records: reads pending per slot, in-order FTL posts, frees after a cancel and the done.
module okn_dm_write_post
  import okn_pkg::*;
#(
    parameter int unsigned NUM_CMD_TAGS = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_clear,

    input logic [NUM_CMD_TAGS-1:0] tag_cancel,
    input logic [NUM_CMD_TAGS-1:0] tag_err_any,

    // FTL completions whose cancel has not landed yet
    input logic     [POST_HOLD_DEPTH-1:0] cpl_hold_valid,
    input cmd_tag_t [POST_HOLD_DEPTH-1:0] cpl_hold_tag,

    // a chunk takes its slot
    input logic         create_valid,
    input slot_t        create_slot,
    input cmd_tag_t     create_tag,
    input logic         create_task,
    input chunk_t       create_chunk,
    input chunk_bytes_t create_bytes,
    input logic         create_wait,
    input slot_t        create_prev,

    // no more reads for the chunk, and whether the Write ends with it
    input logic  mark_valid,
    input slot_t mark_slot,
    input logic  mark_final,

    // a read is issued into one slot or two
    input logic  issue_valid,
    input slot_t issue_slot_first,
    input slot_t issue_slot_next,
    input logic  issue_cross,

    // its last window is in the buffer
    input logic  land_valid,
    input slot_t land_slot_first,
    input slot_t land_slot_next,
    input logic  land_cross,

    // record of one slot for the turn engine
    input  slot_t    query_slot,
    output logic     query_busy,
    output cmd_tag_t query_tag,
    output chunk_t   query_chunk,
    output logic     query_retire,
    output logic     query_retire_offered,

    // a cancelled Write with nothing in flight
    output logic     cancel_done_ready,
    input  logic     cancel_done_valid,
    input  cmd_tag_t cancel_done_tag,

    output logic         nvme_ftl_wr_post_valid,
    input  logic         ftl_nvme_wr_post_ready,
    output ftl_wr_post_t nvme_ftl_wr_post,

    output logic  free_valid,
    input  logic  free_ready,
    output slot_t free_slot,

    output logic     done_valid,
    input  logic     done_ready,
    output cmd_tag_t done_tag
);

  localparam int unsigned TAG_IDX_W = $clog2(NUM_CMD_TAGS);
  localparam int unsigned NUM_RECORDS = MAX_SLOTS;
  localparam int unsigned PENDING_W = 4;

  // CHUNK RECORDS, one per slot
  logic         [NUM_RECORDS-1:0]                rec_busy_q;
  cmd_tag_t     [NUM_RECORDS-1:0]                rec_tag_q;
  logic         [NUM_RECORDS-1:0]                rec_task_q;
  chunk_t       [NUM_RECORDS-1:0]                rec_chunk_q;
  chunk_bytes_t [NUM_RECORDS-1:0]                rec_bytes_q;
  logic         [NUM_RECORDS-1:0][PENDING_W-1:0] rec_pending_q;
  logic         [NUM_RECORDS-1:0]                rec_issued_q;  // no more reads will land in it
  logic         [NUM_RECORDS-1:0]                rec_final_q;  // the Write is done when it retires
  logic         [NUM_RECORDS-1:0]                rec_wait_q;  // the previous chunk has not retired
  slot_t        [NUM_RECORDS-1:0]                rec_prev_q;

  // RECORD UPDATES
  logic         [NUM_RECORDS-1:0]                postable;
  logic         [NUM_RECORDS-1:0][          1:0] issue_count;
  logic         [NUM_RECORDS-1:0][          1:0] land_hit;  // slot_next, slot_first
  logic         [NUM_RECORDS-1:0][PENDING_W-1:0] pending_issued;
  logic         [NUM_RECORDS-1:0][PENDING_W-1:0] pending_next;
  logic         [NUM_RECORDS-1:0]                pending_change;
  logic                                          retire_q;
  slot_t                                         retire_slot_q;

  always_comb begin
    for (int r = 0; r < NUM_RECORDS; r++) begin
      postable[r] = rec_busy_q[r] && rec_issued_q[r] && (rec_pending_q[r] == '0) && !rec_wait_q[r];
    end
  end

  // The issue is counted a cycle after its handshake, which keeps rd_dm_req_ready off the
  // counts. The record's mark for its last read lands in the same cycle, and a read returns
  // several cycles after its issue, so no land or post sees the late count.
  logic  issue_q;
  slot_t issue_slot_first_q;
  slot_t issue_slot_next_q;
  logic  issue_cross_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      issue_q <= 1'b0;
    end else if (issue_valid || issue_q) begin
      issue_q <= issue_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      issue_slot_first_q <= issue_slot_first;
      issue_slot_next_q  <= issue_slot_next;
      issue_cross_q      <= issue_cross;
    end
  end

  // Reads issued into and landed from each slot. The issue side comes from flops, so the count
  // after the issue is formed early and the lands only pick it, less one or less two.
  always_comb begin
    for (int r = 0; r < NUM_RECORDS; r++) begin
      issue_count[r] = 2'(issue_slot_first_q == slot_t'(r)) +
          2'(issue_cross_q && (issue_slot_next_q == slot_t'(r)));
      pending_issued[r] = rec_pending_q[r] + (issue_q ? PENDING_W'(issue_count[r]) : '0);
      land_hit[r] = {
        land_valid && land_cross && (land_slot_next == slot_t'(r)),
        land_valid && (land_slot_first == slot_t'(r))
      };
      case (land_hit[r])
        2'b11:   pending_next[r] = pending_issued[r] - PENDING_W'(2);
        2'b01:   pending_next[r] = pending_issued[r] - PENDING_W'(1);
        2'b10:   pending_next[r] = pending_issued[r] - PENDING_W'(1);
        default: pending_next[r] = pending_issued[r];
      endcase
      pending_change[r] = (issue_q && (issue_count[r] != '0)) || (land_hit[r] != '0);
    end
  end

  // A record is cleared a cycle after its post or free, from retire_q. The create of a new
  // chunk in the same slot comes last, so it wins over that clear.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_busy_q <= '0;
      rec_pending_q <= '0;
      rec_issued_q <= '0;
      rec_final_q <= '0;
      rec_wait_q <= '0;
    end else if (ctrl_all_clear) begin
      rec_busy_q <= '0;
      rec_pending_q <= '0;
      rec_issued_q <= '0;
      rec_final_q <= '0;
      rec_wait_q <= '0;
    end else begin
      for (int r = 0; r < NUM_RECORDS; r++) begin
        if (pending_change[r]) rec_pending_q[r] <= pending_next[r];

        if (retire_q && (retire_slot_q == slot_t'(r))) rec_busy_q[r] <= 1'b0;
        if (retire_q && rec_wait_q[r] && (rec_prev_q[r] == retire_slot_q)) rec_wait_q[r] <= 1'b0;
        if (mark_valid && (mark_slot == slot_t'(r))) begin
          rec_issued_q[r] <= 1'b1;
          if (mark_final) rec_final_q[r] <= 1'b1;
        end
        if (create_valid && (create_slot == slot_t'(r))) begin
          rec_busy_q[r]   <= 1'b1;
          rec_issued_q[r] <= 1'b0;
          rec_final_q[r]  <= 1'b0;
          rec_wait_q[r]   <= create_wait;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (create_valid) begin
      rec_tag_q[create_slot]   <= create_tag;
      rec_task_q[create_slot]  <= create_task;
      rec_chunk_q[create_slot] <= create_chunk;
      rec_bytes_q[create_slot] <= create_bytes;
      rec_prev_q[create_slot]  <= create_prev;
    end
  end

  // RETIRE AND POST
  // A postable record is picked a cycle ahead, with its tag and cancel bit, and the pick skips
  // the record being acted on and the one being cleared.
  logic         pick_s1;
  slot_t        pick_slot_s1;
  cmd_tag_t     pick_tag_s1;
  logic         pick_cancel_s1;
  logic         pick_final_s1;
  logic         pick_found;
  slot_t        pick_next;
  logic         pick_advance;
  logic         post_valid_q;
  logic         post_final_q;
  logic         post_task_q;
  ftl_wr_post_t post_q;
  logic         post_fire;
  logic         done_q;
  cmd_tag_t     done_tag_q;
  logic         pick_hold;
  logic         retire_post;
  logic         done_busy;
  logic         retire_free;
  logic         free_offer;

  always_comb begin
    pick_found = 1'b0;
    pick_next  = '0;
    for (int r = NUM_RECORDS - 1; r >= 0; r--) begin
      if (postable[r] && !(pick_s1 && pick_slot_s1 == slot_t'(r)) &&
          !(retire_q && retire_slot_q == slot_t'(r))) begin
        pick_found = 1'b1;
        pick_next  = slot_t'(r);
      end
    end
  end

  // A record whose tag the FTL has just completed waits until the cancel bit decides it. The
  // hold is one cycle longer than the cancel lead because pick_cancel_s1 is a cycle old.
  always_comb begin
    pick_hold = 1'b0;
    for (int i = 0; i < POST_HOLD_DEPTH; i++) begin
      if (cpl_hold_valid[i] && (cpl_hold_tag[i] == pick_tag_s1)) pick_hold = 1'b1;
    end
  end

  // A task's chunk is never posted to the FTL. Its post is taken here, and its done goes on as
  // for any other Write.
  assign post_fire = post_valid_q && (post_task_q || ftl_nvme_wr_post_ready);
  assign done_busy = done_q || (post_valid_q && post_final_q);
  assign free_offer = pick_s1 && pick_cancel_s1 && !(pick_final_s1 && done_busy);
  assign retire_free = free_offer && free_ready;
  assign retire_post = pick_s1 && !pick_cancel_s1 && !pick_hold && (!post_valid_q || post_fire) &&
      !(pick_final_s1 && done_busy);
  assign pick_advance = !pick_s1 || retire_free || retire_post;

  // The turn engine sees a free in its own cycle and a post a cycle later, when the record is
  // cleared. A record of a cancelled tag is never posted, so a cancel turn misses no retire.
  assign query_retire = (retire_free && (pick_slot_s1 == query_slot)) ||
      (retire_q && (retire_slot_q == query_slot));
  assign query_retire_offered = (free_offer && (pick_slot_s1 == query_slot)) ||
      (retire_q && (retire_slot_q == query_slot));
  assign free_valid = free_offer;
  assign free_slot = pick_slot_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_s1 <= 1'b0;
      pick_slot_s1 <= '0;
      pick_tag_s1 <= '0;
      pick_cancel_s1 <= 1'b0;
      pick_final_s1 <= 1'b0;
      retire_q <= 1'b0;
      retire_slot_q <= '0;
      post_valid_q <= 1'b0;
      post_final_q <= 1'b0;
      post_task_q <= 1'b0;
      post_q <= '0;
      done_q <= 1'b0;
      done_tag_q <= '0;
    end else if (ctrl_all_clear) begin
      pick_s1 <= 1'b0;
      pick_slot_s1 <= '0;
      pick_tag_s1 <= '0;
      pick_cancel_s1 <= 1'b0;
      pick_final_s1 <= 1'b0;
      retire_q <= 1'b0;
      retire_slot_q <= '0;
      post_valid_q <= 1'b0;
      post_final_q <= 1'b0;
      post_task_q <= 1'b0;
      post_q <= '0;
      done_q <= 1'b0;
      done_tag_q <= '0;
    end else begin
      if (pick_advance) begin
        pick_s1 <= pick_found;
        pick_slot_s1 <= pick_next;
        pick_tag_s1 <= rec_tag_q[pick_next];
        pick_cancel_s1 <= tag_cancel[rec_tag_q[pick_next][TAG_IDX_W-1:0]];
        pick_final_s1  <= rec_final_q[pick_next] || (mark_valid && mark_final && (mark_slot == pick_next));
      end else begin
        pick_cancel_s1 <= tag_cancel[pick_tag_s1[TAG_IDX_W-1:0]];
        if (mark_valid && mark_final && (mark_slot == pick_slot_s1)) pick_final_s1 <= 1'b1;
      end

      if (retire_free || retire_post || retire_q) retire_q <= retire_free || retire_post;
      if (retire_free || retire_post) retire_slot_q <= pick_slot_s1;

      if (retire_post || post_fire) post_valid_q <= retire_post;
      if (retire_post) begin
        post_final_q <= pick_final_s1;
        post_task_q  <= rec_task_q[pick_slot_s1];
        post_q.tag   <= pick_tag_s1;
        post_q.chunk <= rec_chunk_q[pick_slot_s1];
        post_q.slot  <= pick_slot_s1;
        post_q.bytes <= rec_bytes_q[pick_slot_s1];
        post_q.error <= tag_err_any[pick_tag_s1[TAG_IDX_W-1:0]];
      end

      if (done_q && done_ready) done_q <= 1'b0;
      if (post_fire && post_final_q) begin
        done_q <= 1'b1;
        done_tag_q <= post_q.tag;
      end
      if (retire_free && pick_final_s1) begin
        done_q <= 1'b1;
        done_tag_q <= pick_tag_s1;
      end
      if (cancel_done_valid) begin
        done_q <= 1'b1;
        done_tag_q <= cancel_done_tag;
      end
    end
  end

  assign nvme_ftl_wr_post_valid = post_valid_q && !post_task_q;
  assign nvme_ftl_wr_post = post_q;
  assign done_valid = done_q;
  assign done_tag = done_tag_q;

  assign query_busy = rec_busy_q[query_slot];
  assign query_tag = rec_tag_q[query_slot];
  assign query_chunk = rec_chunk_q[query_slot];
  assign cancel_done_ready = !done_busy && !(retire_free && pick_final_s1);

endmodule
