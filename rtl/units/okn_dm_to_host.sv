// Read data path: staged chunks from the FTL go out as host writes split at 512-byte boundaries.
module okn_dm_to_host
  import okn_pkg::*;
#(
    parameter int unsigned NUM_CMD_TAGS = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_quiesce,
    input logic ctrl_all_clear,

    input logic           parse_all_xfer_valid,
    input xfer_dispatch_t parse_all_xfer,

    input  logic     [NUM_CMD_TAGS-1:0] tag_cancel,
    input  logic     [NUM_CMD_TAGS-1:0] tag_err_any,
    input  logic     [NUM_CMD_TAGS-1:0] tag_task,
    output logic                        host_err_valid,
    output cmd_tag_t                    host_err_tag,
    output logic                        host_err_offs,

    input  logic         ftl_nvme_rd_post_valid,
    output logic         nvme_ftl_rd_post_ready,
    input  ftl_rd_post_t ftl_nvme_rd_post,

    input  logic                        cancel_valid,
    input  cmd_tag_t                    cancel_tag,
    input  logic     [NUM_CMD_TAGS-1:0] tag_read_active,
    output logic                        cancel_done_valid,
    output cmd_tag_t                    cancel_done_tag,

    output logic     prp_req_valid,
    input  logic     prp_req_ready,
    output prp_req_t prp_req,
    input  logic     prp_rsp_valid,
    input  prp_rsp_t prp_rsp,

    output logic     dm_wr_req_valid,
    input  logic     wr_dm_req_ready,
    output wr_req_t  dm_wr_req,
    output logic     dm_wr_beat_valid,
    input  logic     wr_dm_beat_ready,
    output wr_beat_t dm_wr_beat,

    output logic          buf_req_valid,
    input  logic          buf_req_ready,
    output buf_host_req_t buf_req,
    input  logic          buf_rdata_valid,
    input  buf_row_t      buf_rdata,

    output logic  free_valid,
    input  logic  free_ready,
    output slot_t free_slot,

    output logic     done_valid,
    input  logic     done_ready,
    output cmd_tag_t done_tag
);

  localparam int unsigned TAG_IDX_W = $clog2(NUM_CMD_TAGS);
  localparam int unsigned RING_DEPTH = 4;
  localparam int unsigned RING_IDX_W = $clog2(RING_DEPTH);
  localparam int unsigned DESC_DEPTH = 8;
  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned WINDOW_DEPTH = 6;
  localparam int unsigned WINDOW_CNT_W = $clog2(WINDOW_DEPTH + 1);
  localparam int unsigned OFFSET_W = PAGE_SHIFT;
  localparam int unsigned CURSOR_W = PAGE_SHIFT + 1;
  localparam int unsigned BEATS_W = 5;
  localparam int unsigned BYTE_IDX_W = 5;
  localparam logic [CURSOR_W-1:0] SPLIT_BYTES = CURSOR_W'(HOST_SPLIT_BYTES);

  typedef logic [CURSOR_W-1:0] cursor_t;
  typedef logic [RING_IDX_W-1:0] ring_idx_t;

  typedef struct packed {
    logic [OFFSET_W-1:0] offset;  // PRP1 bits 11:0
    xfer_len_t           length;
    awid_t               awid;
  } host_ctx_t;

  // One host write, or a chunk that is dropped without writes.
  typedef struct packed {
    logic                  drop;
    logic                  last_of_chunk;
    logic                  last_of_xfer;
    logic                  fw_slot;        // firmware frees the slot itself
    cmd_tag_t              tag;
    slot_t                 slot;
    logic [AXI_ADDR_W-1:0] addr;
    logic [BEATS_W-1:0]    beats;          // beats minus one
    awid_t                 awid;
    slot_dword_t           window_dword;   // slot dword of the first beat's host beat base
    logic [BYTE_IDX_W-1:0] first_byte;
    logic [BYTE_IDX_W-1:0] last_byte;
  } write_desc_t;

  typedef struct packed {
    logic                  drop;
    logic                  free_after;
    slot_t                 slot;
    logic [BEATS_W-1:0]    beats;
    slot_dword_t           window_dword;
    logic [BYTE_IDX_W-1:0] first_byte;
    logic [BYTE_IDX_W-1:0] last_byte;
  } write_job_t;

  typedef struct packed {
    logic                  two_beats;
    logic                  last0;
    logic                  last1;
    logic [AXI_STRB_W-1:0] strb0;
    logic [AXI_STRB_W-1:0] strb1;
  } window_meta_t;

  // CONTEXT RAM
  host_ctx_t ctx_wdata;
  host_ctx_t ctx_rdata;
  logic      ctx_rd_en;
  cmd_tag_t  ctx_rd_tag;

  assign ctx_wdata.offset = parse_all_xfer.xfer.prp1[OFFSET_W-1:0];
  assign ctx_wdata.length = parse_all_xfer.xfer.length;
  assign ctx_wdata.awid   = parse_all_xfer.xfer.awid;

  okn_ram_1r1w #(
      .WIDTH($bits(host_ctx_t)),
      .DEPTH(NUM_CMD_TAGS)
  ) u_ctx_ram (
      .clk    (clk),
      .wr_en  (parse_all_xfer_valid && (parse_all_xfer.xfer.dir == DIR_TO_HOST)),
      .wr_addr(parse_all_xfer.tag[TAG_IDX_W-1:0]),
      .wr_data(ctx_wdata),
      .rd_en  (ctx_rd_en),
      .rd_addr(ctx_rd_tag[TAG_IDX_W-1:0]),
      .rd_data(ctx_rdata)
  );

  // CHUNK RING
  // Posted chunks stay here from the post until their last write request is taken, so a
  // cancel can see which of its chunks are still on the way.
  ftl_rd_post_t [RING_DEPTH-1:0] ring_q;
  logic         [RING_DEPTH-1:0] ring_valid_q;
  logic         [RING_DEPTH-1:0] ring_planned_q;
  ring_idx_t                     ring_tail_q;
  ring_idx_t                     ring_plan_q;
  ring_idx_t                     ring_retire_q;
  logic                          ring_push;
  logic                          ring_retire;
  logic                          plan_start;

  assign nvme_ftl_rd_post_ready = !ring_valid_q[ring_tail_q];
  assign ring_push = ftl_nvme_rd_post_valid && nvme_ftl_rd_post_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_valid_q <= '0;
      ring_planned_q <= '0;
      ring_tail_q <= '0;
      ring_plan_q <= '0;
      ring_retire_q <= '0;
    end else if (ctrl_all_clear) begin
      ring_valid_q <= '0;
      ring_planned_q <= '0;
      ring_tail_q <= '0;
      ring_plan_q <= '0;
      ring_retire_q <= '0;
    end else begin
      if (ring_push) begin
        ring_valid_q[ring_tail_q] <= 1'b1;
        ring_planned_q[ring_tail_q] <= 1'b0;
        ring_tail_q <= ring_tail_q + 1'b1;
      end
      if (plan_start) begin
        ring_planned_q[ring_plan_q] <= 1'b1;
        ring_plan_q <= ring_plan_q + 1'b1;
      end
      if (ring_retire) begin
        ring_valid_q[ring_retire_q] <= 1'b0;
        ring_retire_q <= ring_retire_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ring_push) ring_q[ring_tail_q] <= ftl_nvme_rd_post;
  end

  // PLANNER
  typedef enum logic [2:0] {
    PLAN_IDLE,
    PLAN_CTX,
    PLAN_CALC,
    PLAN_PRP,
    PLAN_WAIT,
    PLAN_EMIT
  } plan_state_e;

  plan_state_e        plan_state_q;
  ftl_rd_post_t       plan_chunk_q;
  host_ctx_t          plan_ctx_q;
  logic               plan_last_xfer_q;
  logic               plan_two_pages_q;
  logic               plan_drop_q;
  logic               plan_fw_slot_q;
  logic         [1:0] plan_prp_sent_q;
  logic         [1:0] plan_prp_recv_q;
  page_num_t          plan_page_q                                                      [2];
  logic               plan_prp_bad_q;
  logic               plan_prp_offs_q;
  cursor_t            plan_addr_q;  // host page offset, bit 12 selects the second page
  cursor_t            plan_cursor_q;  // chunk byte offset
  cursor_t            plan_left_q;  // chunk bytes not yet planned
  cursor_t            plan_to_split_q;  // bytes to the next 512-byte host boundary

  logic               desc_push;
  logic               desc_ready;
  write_desc_t        desc_in;
  logic               prp_req_fire;
  logic               prp_done;
  logic               plan_bad_status;
  logic               plan_drop_next;

  assign plan_start = (plan_state_q == PLAN_IDLE) && ring_valid_q[ring_plan_q] &&
      !ring_planned_q[ring_plan_q] && !ctrl_all_quiesce;
  assign ctx_rd_en = plan_start;
  assign ctx_rd_tag = ring_q[ring_plan_q].tag;

  assign prp_req_valid = (plan_state_q == PLAN_PRP);
  assign prp_req.tag = plan_chunk_q.tag;
  assign prp_req.index = page_idx_t'(plan_chunk_q.chunk) + page_idx_t'(plan_prp_sent_q[0]);
  assign prp_req_fire = prp_req_valid && prp_req_ready;
  assign plan_bad_status = prp_rsp.status != PRP_OK;
  assign prp_done = (plan_prp_recv_q == (plan_two_pages_q ? 2'd2 : 2'd1));

  // Write split. Both candidate tails are summed side by side and one is picked, so no sum
  // waits on the compare.
  localparam int unsigned SHORT_W = 10;

  typedef logic [SHORT_W-1:0] short_t;

  cursor_t write_bytes;
  logic    write_last;
  short_t  split_tail;  // in-beat offset plus length minus one, cut at the split
  short_t  left_tail;  // the same, cut at the chunk end
  short_t  write_tail;

  assign write_last  = plan_left_q <= plan_to_split_q;
  assign write_bytes = write_last ? plan_left_q : plan_to_split_q;
  assign split_tail  = short_t'(plan_addr_q[BYTE_IDX_W-1:0]) + short_t'(plan_to_split_q) - 1'b1;
  assign left_tail   = short_t'(plan_addr_q[BYTE_IDX_W-1:0]) + short_t'(plan_left_q) - 1'b1;
  assign write_tail  = write_last ? left_tail : split_tail;

  always_comb begin
    desc_in = '0;
    desc_in.tag = plan_chunk_q.tag;
    desc_in.slot = plan_chunk_q.slot;
    desc_in.last_of_xfer = plan_last_xfer_q;
    desc_in.fw_slot = plan_fw_slot_q;
    desc_in.awid = plan_ctx_q.awid;
    if (plan_drop_q) begin
      desc_in.drop = 1'b1;
      desc_in.last_of_chunk = 1'b1;
    end else begin
      desc_in.last_of_chunk = write_last;
      desc_in.addr = {plan_page_q[plan_addr_q[PAGE_SHIFT]], plan_addr_q[PAGE_SHIFT-1:0]};
      desc_in.beats = BEATS_W'(write_tail[SHORT_W-1:BYTE_IDX_W]);
      desc_in.window_dword = slot_dword_t'((plan_cursor_q - cursor_t'(plan_addr_q[BYTE_IDX_W-1:0]))
          >> 2);
      desc_in.first_byte = plan_addr_q[BYTE_IDX_W-1:0];
      desc_in.last_byte = write_tail[BYTE_IDX_W-1:0];
    end
  end

  assign desc_push = (plan_state_q == PLAN_EMIT) && desc_ready;

  logic    [CHUNK_W:0] chunk_end;
  cursor_t             chunk_fit;

  // The chunk is the transfer's last when its end reaches the transfer length.
  assign chunk_end = (CHUNK_W + 1)'(plan_chunk_q.chunk) + 1'b1;
  assign chunk_fit = cursor_t'(plan_ctx_q.offset) + cursor_t'(plan_chunk_q.bytes);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_state_q <= PLAN_IDLE;
      plan_prp_sent_q <= '0;
      plan_prp_recv_q <= '0;
      plan_prp_bad_q <= 1'b0;
      plan_prp_offs_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      plan_state_q <= PLAN_IDLE;
      plan_prp_sent_q <= '0;
      plan_prp_recv_q <= '0;
      plan_prp_bad_q <= 1'b0;
      plan_prp_offs_q <= 1'b0;
    end else begin
      case (plan_state_q)
        PLAN_IDLE: begin
          if (plan_start) plan_state_q <= PLAN_CTX;
        end
        PLAN_CTX: begin
          plan_state_q <= PLAN_CALC;
        end
        PLAN_CALC: begin
          plan_prp_sent_q <= '0;
          plan_prp_recv_q <= '0;
          plan_prp_bad_q  <= 1'b0;
          plan_prp_offs_q <= 1'b0;
          plan_state_q    <= plan_drop_next ? PLAN_EMIT : PLAN_PRP;
        end
        PLAN_PRP: begin
          if (prp_req_fire) begin
            plan_prp_sent_q <= plan_prp_sent_q + 1'b1;
            if (!plan_two_pages_q || plan_prp_sent_q[0]) plan_state_q <= PLAN_WAIT;
          end
        end
        PLAN_WAIT: begin
          if (prp_done) plan_state_q <= PLAN_EMIT;
        end
        PLAN_EMIT: begin
          if (desc_push && desc_in.last_of_chunk) plan_state_q <= PLAN_IDLE;
        end
        default: plan_state_q <= PLAN_IDLE;
      endcase

      if (prp_rsp_valid) begin
        plan_prp_recv_q <= plan_prp_recv_q + 1'b1;
        if (plan_bad_status) begin
          plan_prp_bad_q  <= 1'b1;
          plan_prp_offs_q <= prp_rsp.status == PRP_INVALID_OFFS;
        end
      end
    end
  end

  // A PRP failure turns the chunk into a drop, and the tag error makes every later chunk one.
  assign plan_drop_next = tag_cancel[plan_chunk_q.tag[TAG_IDX_W-1:0]] ||
      tag_err_any[plan_chunk_q.tag[TAG_IDX_W-1:0]];

  always_ff @(posedge clk) begin
    if (plan_start) plan_chunk_q <= ring_q[ring_plan_q];
    if (plan_state_q == PLAN_CTX) plan_ctx_q <= ctx_rdata;
    if (plan_state_q == PLAN_CALC) begin
      plan_last_xfer_q <= {chunk_end, 12'd0} >= (CHUNK_W + 13)'(plan_ctx_q.length);
      plan_two_pages_q <= chunk_fit > cursor_t'(PAGE_BYTES);
      plan_drop_q <= plan_drop_next;
      plan_fw_slot_q <= tag_task[plan_chunk_q.tag[TAG_IDX_W-1:0]];
      plan_addr_q <= cursor_t'(plan_ctx_q.offset);
      plan_cursor_q <= '0;
      plan_left_q <= cursor_t'(plan_chunk_q.bytes);
      plan_to_split_q <= SPLIT_BYTES - cursor_t'(plan_ctx_q.offset[8:0]);
    end
    if (prp_rsp_valid) plan_page_q[plan_prp_recv_q[0]] <= prp_rsp.addr[AXI_ADDR_W-1:PAGE_SHIFT];
    if (plan_state_q == PLAN_WAIT && prp_done && plan_prp_bad_q) plan_drop_q <= 1'b1;
    if (desc_push) begin
      plan_addr_q <= plan_addr_q + write_bytes;
      plan_cursor_q <= plan_cursor_q + write_bytes;
      plan_left_q <= plan_left_q - write_bytes;
      plan_to_split_q <= SPLIT_BYTES;
    end
  end

  assign host_err_valid = (plan_state_q == PLAN_WAIT) && prp_done && plan_prp_bad_q;
  assign host_err_tag   = plan_chunk_q.tag;
  assign host_err_offs  = plan_prp_offs_q;

  // FIFO STATUS
  // Window FIFOs are sized by credits, so their readies and counts only feed the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [$clog2(DESC_DEPTH+1)-1:0] desc_count;
  logic        [ $clog2(JOB_DEPTH+1)-1:0] job_count;
  logic                                   meta_push_ready;
  logic        [        WINDOW_CNT_W-1:0] meta_count;
  logic                                   data_push_ready;
  logic        [        WINDOW_CNT_W-1:0] data_count;
  logic                                   return_push_ready;
  logic                                   return_valid;
  logic        [                     2:0] return_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // WRITE REQUESTS
  logic                                   desc_valid;
  logic                                   desc_pop;
  write_desc_t                            desc_head;
  logic                                   job_push;
  logic                                   job_ready;
  write_job_t                             job_in;
  logic                                   done_pending_q;
  cmd_tag_t                               done_pending_tag_q;
  logic                                   retire_done;
  logic                                   aw_fire;
  logic                                   others_in_ring;

  okn_fifo #(
      .WIDTH($bits(write_desc_t)),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ctrl_all_clear),
      .push_valid(desc_push),
      .push_ready(desc_ready),
      .push_data (desc_in),
      .pop_valid (desc_valid),
      .pop_ready (desc_pop),
      .pop_data  (desc_head),
      .count     (desc_count)
  );

  // Ring entries of the same tag behind the one being retired
  always_comb begin
    others_in_ring = 1'b0;
    for (int i = 0; i < RING_DEPTH; i++) begin
      if (ring_valid_q[i] && (ring_idx_t'(i) != ring_retire_q) &&
          (ring_q[i].tag == desc_head.tag)) begin
        others_in_ring = 1'b1;
      end
    end
  end

  // The head waits until it can also hand on its job and its done, so its request stays
  // valid once raised.
  logic desc_can_go;

  assign desc_can_go = desc_valid && job_ready && !done_pending_q;
  assign dm_wr_req_valid = desc_can_go && !desc_head.drop;
  assign dm_wr_req.addr = desc_head.addr;
  assign dm_wr_req.len = AXI_LEN_W'(desc_head.beats);
  assign dm_wr_req.awid = desc_head.awid;
  assign dm_wr_req.tag = desc_head.tag;
  assign aw_fire = dm_wr_req_valid && wr_dm_req_ready;
  assign desc_pop = aw_fire || (desc_can_go && desc_head.drop);
  assign job_push = desc_pop;
  assign ring_retire = desc_pop && desc_head.last_of_chunk;
  assign retire_done = ring_retire && (desc_head.last_of_xfer ||
      (tag_cancel[desc_head.tag[TAG_IDX_W-1:0]] && !others_in_ring));

  always_comb begin
    job_in.drop = desc_head.drop;
    job_in.free_after = desc_head.last_of_chunk && !desc_head.fw_slot;
    job_in.slot = desc_head.slot;
    job_in.beats = desc_head.beats;
    job_in.window_dword = desc_head.window_dword;
    job_in.first_byte = desc_head.first_byte;
    job_in.last_byte = desc_head.last_byte;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_pending_q <= 1'b0;
      done_pending_tag_q <= '0;
    end else if (ctrl_all_clear) begin
      done_pending_q <= 1'b0;
      done_pending_tag_q <= '0;
    end else begin
      if (retire_done || (done_pending_q && done_ready)) done_pending_q <= retire_done;
      if (retire_done) done_pending_tag_q <= desc_head.tag;
    end
  end

  assign done_valid = done_pending_q;
  assign done_tag   = done_pending_tag_q;

  // CANCEL WITH NOTHING IN FLIGHT
  // The top's active bit of a Read clears two cycles after its done leaves here, so a cancel
  // that meets the done in that cycle or the next is dropped here.
  logic     cancel_take;
  logic     cancel_s1;
  cmd_tag_t cancel_tag_s1;
  logic     cancel_busy;
  logic     done_left_q;
  cmd_tag_t done_left_tag_q;

  assign cancel_take = cancel_valid && tag_read_active[cancel_tag[TAG_IDX_W-1:0]] &&
      !(done_pending_q && done_ready && (done_pending_tag_q == cancel_tag)) &&
      !(done_left_q && (done_left_tag_q == cancel_tag));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_s1 <= 1'b0;
      cancel_tag_s1 <= '0;
      done_left_q <= 1'b0;
      done_left_tag_q <= '0;
    end else if (ctrl_all_clear) begin
      cancel_s1 <= 1'b0;
      cancel_tag_s1 <= '0;
      done_left_q <= 1'b0;
      done_left_tag_q <= '0;
    end else begin
      if (cancel_take || cancel_s1) cancel_s1 <= cancel_take;
      if (cancel_take) cancel_tag_s1 <= cancel_tag;
      if ((done_pending_q && done_ready) || done_left_q)
        done_left_q <= done_pending_q && done_ready;
      if (done_pending_q && done_ready) done_left_tag_q <= done_pending_tag_q;
    end
  end

  always_comb begin
    cancel_busy = done_pending_q && (done_pending_tag_q == cancel_tag_s1);
    for (int i = 0; i < RING_DEPTH; i++) begin
      if (ring_valid_q[i] && (ring_q[i].tag == cancel_tag_s1)) cancel_busy = 1'b1;
    end
  end

  assign cancel_done_valid = cancel_s1 && !cancel_busy;
  assign cancel_done_tag   = cancel_tag_s1;

  // WRITE JOBS
  logic       job_valid;
  logic       job_pop;
  write_job_t job_head;

  okn_fifo_head #(
      .WIDTH($bits(write_job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ctrl_all_clear),
      .push_valid(job_push),
      .push_ready(job_ready),
      .push_data (job_in),
      .pop_valid (job_valid),
      .pop_ready (job_pop),
      .pop_data  (job_head),
      .count     (job_count)
  );

  // WINDOW READS
  // Window w of a write holds its beats 2w and 2w+1. Its dword 0 sits on a host beat boundary,
  // so the buffer rotates and the beats go out unshifted.
  logic         [     BEATS_W-1:0] job_beat_q;  // first beat of the next window
  logic         [WINDOW_CNT_W-1:0] window_credit_q;
  logic                            window_req;
  logic                            window_last;
  logic                            free_pending_q;
  logic                            drop_pop;
  logic                            return_free;
  slot_t                           return_slot;
  window_meta_t                    meta_in;
  logic                            window_out_pop;

  assign window_last = (job_beat_q + BEATS_W'(2)) > job_head.beats;

  // A dropped chunk frees its slot in a cycle the return path leaves alone.
  assign drop_pop = job_valid && job_head.drop && !(buf_rdata_valid && return_free) &&
      (!free_pending_q || free_ready);
  assign buf_req_valid = job_valid && !job_head.drop && (window_credit_q != '0);
  assign buf_req.write = 1'b0;
  assign buf_req.slot_first = job_head.slot;
  assign buf_req.slot_next = job_head.slot;
  assign buf_req.dword = job_head.window_dword + slot_dword_t'({job_beat_q, 3'd0});
  assign buf_req.dword_en = '1;
  assign buf_req.data = '0;
  assign window_req = buf_req_valid && buf_req_ready;
  assign job_pop = (window_req && window_last) || drop_pop;

  function automatic logic [AXI_STRB_W-1:0] beat_strb(
      input logic [BEATS_W-1:0] beat, input logic [BEATS_W-1:0] last_beat,
      input logic [BYTE_IDX_W-1:0] first_byte, input logic [BYTE_IDX_W-1:0] last_byte);
    logic [AXI_STRB_W-1:0] strb;
    strb = '1;
    if (beat == '0) strb = strb & ({AXI_STRB_W{1'b1}} << first_byte);
    if (beat == last_beat) begin
      strb = strb & ({AXI_STRB_W{1'b1}} >> (BYTE_IDX_W'(AXI_STRB_W - 1) - last_byte));
    end
    return strb;
  endfunction

  always_comb begin
    meta_in.two_beats = job_beat_q != job_head.beats;
    meta_in.last0 = job_beat_q == job_head.beats;
    meta_in.last1 = (job_beat_q + 1'b1) == job_head.beats;
    meta_in.strb0 = beat_strb(job_beat_q, job_head.beats, job_head.first_byte, job_head.last_byte);
    meta_in.strb1 =
        beat_strb(job_beat_q + 1'b1, job_head.beats, job_head.first_byte, job_head.last_byte);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_beat_q <= '0;
      window_credit_q <= WINDOW_CNT_W'(WINDOW_DEPTH);
    end else if (ctrl_all_clear) begin
      job_beat_q <= '0;
      window_credit_q <= WINDOW_CNT_W'(WINDOW_DEPTH);
    end else begin
      if (window_req) job_beat_q <= window_last ? '0 : job_beat_q + BEATS_W'(2);
      if (window_req != window_out_pop) begin
        window_credit_q <= window_req ? window_credit_q - 1'b1 : window_credit_q + 1'b1;
      end
    end
  end

  // WINDOW DATA AND BEATS
  logic         meta_valid;
  window_meta_t meta_head;
  logic         data_valid;
  buf_row_t     data_head;
  logic         beat_half_q;
  logic         beat_fire;

  okn_fifo_head #(
      .WIDTH($bits(window_meta_t)),
      .DEPTH(WINDOW_DEPTH)
  ) u_meta_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ctrl_all_clear),
      .push_valid(window_req),
      .push_ready(meta_push_ready),
      .push_data (meta_in),
      .pop_valid (meta_valid),
      .pop_ready (window_out_pop),
      .pop_data  (meta_head),
      .count     (meta_count)
  );

  okn_fifo_head #(
      .WIDTH(BUF_ROW_BITS),
      .DEPTH(WINDOW_DEPTH)
  ) u_data_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ctrl_all_clear),
      .push_valid(buf_rdata_valid),
      .push_ready(data_push_ready),
      .push_data (buf_rdata),
      .pop_valid (data_valid),
      .pop_ready (window_out_pop),
      .pop_data  (data_head),
      .count     (data_count)
  );

  assign dm_wr_beat_valid = data_valid && meta_valid;
  assign dm_wr_beat.data = beat_half_q ? data_head[BUF_ROW_BITS-1:AXI_DATA_W] :
      data_head[AXI_DATA_W-1:0];
  assign dm_wr_beat.strb = beat_half_q ? meta_head.strb1 : meta_head.strb0;
  assign dm_wr_beat.last = beat_half_q ? meta_head.last1 : meta_head.last0;
  assign beat_fire = dm_wr_beat_valid && wr_dm_beat_ready;
  assign window_out_pop = beat_fire && (beat_half_q || !meta_head.two_beats);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_half_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      beat_half_q <= 1'b0;
    end else begin
      if (beat_fire) beat_half_q <= !window_out_pop;
    end
  end

  // SLOT RETURN
  // The slot goes back once the read of its last window has returned, so a media write into
  // the reused slot can never pass that read. A task's slot is never returned here, because the
  // done of a dropped task chunk leaves before its job and firmware may free the slot first.
  okn_fifo #(
      .WIDTH(1 + SLOT_W),
      .DEPTH(4)
  ) u_return_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ctrl_all_clear),
      .push_valid(window_req),
      .push_ready(return_push_ready),
      .push_data ({job_head.free_after && window_last, job_head.slot}),
      .pop_valid (return_valid),
      .pop_ready (buf_rdata_valid),
      .pop_data  ({return_free, return_slot}),
      .count     (return_count)
  );

  logic  free_take;
  slot_t free_take_slot;

  assign free_take = (buf_rdata_valid && return_free) || (drop_pop && job_head.free_after);
  assign free_take_slot = (buf_rdata_valid && return_free) ? return_slot : job_head.slot;

  slot_t free_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_pending_q <= 1'b0;
      free_slot_q <= '0;
    end else if (ctrl_all_clear) begin
      free_pending_q <= 1'b0;
      free_slot_q <= '0;
    end else begin
      if (free_take || (free_pending_q && free_ready)) free_pending_q <= free_take;
      if (free_take) free_slot_q <= free_take_slot;
    end
  end

  assign free_valid = free_pending_q;
  assign free_slot  = free_slot_q;

endmodule
