// Write data path: chunk turns issue 512-byte host reads into write slots and post full slots.
module okn_dm_to_dev
  import okn_pkg::*;
#(
    parameter int unsigned NUM_CMD_TAGS = 1024,
    parameter int unsigned NUM_DATA_READ_TAGS = 64,
    parameter int unsigned NUM_GROUPS = 64
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_quiesce,
    input logic ctrl_all_clear,

    input logic           parse_all_xfer_valid,
    input xfer_dispatch_t parse_all_xfer,

    input  logic   task_valid,
    input  chunk_t task_chunk,
    input  slot_t  task_slot,
    output logic   task_ready,

    input  logic     parse_dm_write_valid,
    output logic     dm_parse_write_ready,
    input  cmd_tag_t parse_dm_write,

    input  logic     [   NUM_CMD_TAGS-1:0] tag_cancel,
    input  logic     [   NUM_CMD_TAGS-1:0] tag_err_any,
    input  logic     [POST_HOLD_DEPTH-1:0] cpl_hold_valid,
    input  cmd_tag_t [POST_HOLD_DEPTH-1:0] cpl_hold_tag,
    output logic                           dev_err_prp_valid,
    output cmd_tag_t                       dev_err_prp_tag,
    output logic                           dev_err_prp_offs,
    output logic                           dev_err_read_valid,
    output cmd_tag_t                       dev_err_read_tag,

    output logic         nvme_ftl_wr_post_valid,
    input  logic         ftl_nvme_wr_post_ready,
    output ftl_wr_post_t nvme_ftl_wr_post,

    output logic     prp_req_valid,
    input  logic     prp_req_ready,
    output prp_req_t prp_req,
    input  logic     prp_rsp_valid,
    input  prp_rsp_t prp_rsp,

    output logic    dm_rd_req_valid,
    input  logic    rd_dm_req_ready,
    output rd_req_t dm_rd_req,
    input  logic    rd_dm_rsp_valid,
    output logic    dm_rd_rsp_ready,
    input  rd_rsp_t rd_dm_rsp,

    output logic          buf_req_valid,
    input  logic          buf_req_ready,
    output buf_host_req_t buf_req,

    output logic  dm_buf_alloc_valid,
    output logic  dm_buf_alloc_cont,
    input  logic  buf_dm_alloc_ready,
    input  slot_t buf_dm_alloc_slot,

    output logic  free_valid,
    input  logic  free_ready,
    output slot_t free_slot,

    output logic     done_valid,
    input  logic     done_ready,
    output cmd_tag_t done_tag
);

  localparam int unsigned TAG_IDX_W = $clog2(NUM_CMD_TAGS);
  localparam int unsigned RTAG_IDX_W = $clog2(NUM_DATA_READ_TAGS);
  localparam int unsigned OFFSET_W = PAGE_SHIFT;
  localparam int unsigned CURSOR_W = PAGE_SHIFT + 1;
  localparam int unsigned WINDOW_DWORD_W = SLOT_DWORD_W + 2;
  localparam logic [CURSOR_W-1:0] SPLIT_BYTES = CURSOR_W'(HOST_SPLIT_BYTES);
  localparam logic [CURSOR_W-1:0] CHUNK_LIMIT = CURSOR_W'(CHUNK_BYTES);
  localparam logic [CURSOR_W-1:0] CURSOR_MAX = '1;

  typedef logic [CURSOR_W-1:0] cursor_t;

  typedef struct packed {
    logic [OFFSET_W-1:0] offset;       // PRP1 bits 11:0
    xfer_len_t           length;
    logic                fw_task;      // one chunk of a firmware task, in a slot of its own
    chunk_t              first_chunk;
    slot_t               slot;
  } dev_ctx_t;

  // Progress of a Write between its turns
  typedef struct packed {
    chunk_t next_chunk;
    logic   carry_valid;  // next chunk's slot was taken by a read crossing into it
    slot_t  carry_slot;
    slot_t  last_slot;    // slot of the chunk before next_chunk
  } turn_state_t;

  // CONTEXT AND GROUP RAMS
  dev_ctx_t ctx_wdata;
  dev_ctx_t ctx_rdata;
  group_t   group_rdata;
  logic     dispatch_write;

  assign dispatch_write = parse_all_xfer_valid && (parse_all_xfer.xfer.dir == DIR_TO_DEV);
  assign ctx_wdata.offset = parse_all_xfer.xfer.prp1[OFFSET_W-1:0];
  assign ctx_wdata.length = parse_all_xfer.xfer.length;
  assign ctx_wdata.fw_task = task_valid;
  assign ctx_wdata.first_chunk = task_chunk;
  assign ctx_wdata.slot = task_slot;

  logic     pop_fire;
  cmd_tag_t pop_tag;

  okn_ram_1r1w #(
      .WIDTH($bits(dev_ctx_t)),
      .DEPTH(NUM_CMD_TAGS)
  ) u_ctx_ram (
      .clk    (clk),
      .wr_en  (dispatch_write),
      .wr_addr(parse_all_xfer.tag[TAG_IDX_W-1:0]),
      .wr_data(ctx_wdata),
      .rd_en  (pop_fire),
      .rd_addr(pop_tag[TAG_IDX_W-1:0]),
      .rd_data(ctx_rdata)
  );

  // NEW WRITES
  // The group is read from its own RAM on the way into the scheduler. A dispatch in the same
  // cycle as the read is forwarded, because the RAM would return the old group.
  logic     enq_s1;
  cmd_tag_t enq_tag_s1;
  logic     enq_task_s1;
  logic     enq_bypass_s1;
  group_t   enq_bypass_group_s1;
  logic     enq_ready;
  logic     write_accept;
  logic     task_enq_q;
  cmd_tag_t task_enq_tag_q;
  logic     task_accept;

  // A task waits one cycle in its own register and then goes ahead of parse, onto the task list.
  assign task_ready = !task_enq_q && !task_valid;
  assign task_accept = task_enq_q && (!enq_s1 || enq_ready);
  assign dm_parse_write_ready = (!enq_s1 || enq_ready) && !task_enq_q;
  assign write_accept = parse_dm_write_valid && dm_parse_write_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      task_enq_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      task_enq_q <= 1'b0;
    end else if (task_valid || task_accept) begin
      task_enq_q <= task_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (task_valid) task_enq_tag_q <= parse_all_xfer.tag;
  end

  okn_ram_1r1w #(
      .WIDTH(GROUP_W),
      .DEPTH(NUM_CMD_TAGS)
  ) u_group_ram (
      .clk    (clk),
      .wr_en  (dispatch_write),
      .wr_addr(parse_all_xfer.tag[TAG_IDX_W-1:0]),
      .wr_data(parse_all_xfer.xfer.group),
      .rd_en  (write_accept),
      .rd_addr(parse_dm_write[TAG_IDX_W-1:0]),
      .rd_data(group_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_s1 <= 1'b0;
    end else if (ctrl_all_clear) begin
      enq_s1 <= 1'b0;
    end else begin
      if (write_accept || task_accept || (enq_s1 && enq_ready)) begin
        enq_s1 <= write_accept || task_accept;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_accept) begin
      enq_tag_s1 <= parse_dm_write;
      enq_task_s1 <= 1'b0;
      enq_bypass_s1 <= dispatch_write && (parse_all_xfer.tag == parse_dm_write);
      enq_bypass_group_s1 <= parse_all_xfer.xfer.group;
    end
    if (task_accept) begin
      enq_tag_s1 <= task_enq_tag_q;
      enq_task_s1 <= 1'b1;
      enq_bypass_s1 <= 1'b1;
      enq_bypass_group_s1 <= '0;
    end
  end

  // SCHEDULER
  logic     turn_idle;
  logic     sched_any;
  logic     pop_req;
  group_t   pop_group;
  logic     pop_first;
  logic     pop_task;
  logic     requeue_valid;
  logic     requeue_ready;
  logic     requeue_first;
  cmd_tag_t turn_tag_q;
  group_t   turn_group_q;
  logic     turn_task_q;

  okn_dm_write_sched #(
      .NUM_CMD_TAGS(NUM_CMD_TAGS),
      .NUM_GROUPS  (NUM_GROUPS)
  ) u_sched (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctrl_all_clear(ctrl_all_clear),
      .enq_valid     (enq_s1),
      .enq_ready     (enq_ready),
      .enq_tag       (enq_tag_s1),
      .enq_group     (enq_bypass_s1 ? enq_bypass_group_s1 : group_rdata),
      .enq_task      (enq_task_s1),
      .requeue_valid (requeue_valid),
      .requeue_ready (requeue_ready),
      .requeue_tag   (turn_tag_q),
      .requeue_group (turn_group_q),
      .requeue_task  (turn_task_q),
      .requeue_first (requeue_first),
      .sched_any     (sched_any),
      .pop_req       (pop_req),
      .pop_idle      (turn_idle),
      .pop_fire      (pop_fire),
      .pop_tag       (pop_tag),
      .pop_group     (pop_group),
      .pop_task      (pop_task),
      .pop_first     (pop_first)
  );

  // TURN STATE RAM
  turn_state_t state_rdata;
  turn_state_t state_wdata;
  logic        state_wr;

  okn_ram_1r1w #(
      .WIDTH($bits(turn_state_t)),
      .DEPTH(NUM_CMD_TAGS)
  ) u_state_ram (
      .clk    (clk),
      .wr_en  (state_wr),
      .wr_addr(turn_tag_q[TAG_IDX_W-1:0]),
      .wr_data(state_wdata),
      .rd_en  (pop_fire),
      .rd_addr(pop_tag[TAG_IDX_W-1:0]),
      .rd_data(state_rdata)
  );


  // TURN ENGINE
  typedef enum logic [3:0] {
    TURN_IDLE,
    TURN_LOAD,
    TURN_CALC,
    TURN_DECIDE,
    TURN_ALLOC,
    TURN_PRP,
    TURN_WAIT,
    TURN_ISSUE,
    TURN_CONT,
    TURN_END,
    TURN_SKIP,
    TURN_CANCEL
  } turn_state_e;

  turn_state_e        turn_q;
  logic               turn_first_q;
  // The first chunk is used from the RAM output when the turn loads, never from here.
  /* verilator lint_off UNUSEDSIGNAL */
  dev_ctx_t           turn_ctx_q;
  /* verilator lint_on UNUSEDSIGNAL */
  turn_state_t        turn_st_q;
  xfer_len_t          turn_left_q;  // transfer bytes from this chunk on
  logic               turn_last_q;  // this chunk is the transfer's last
  cursor_t            turn_end_q;  // chunk offset where the transfer ends, clipped
  logic               turn_two_pages_q;
  chunk_bytes_t       turn_bytes_q;
  chunk_bytes_t       turn_next_bytes_q;
  logic               turn_error_q;
  slot_t              turn_slot_q;
  logic               turn_cross_valid_q;
  slot_t              turn_cross_slot_q;
  logic         [1:0] turn_prp_sent_q;
  logic         [1:0] turn_prp_recv_q;
  logic               turn_prp_bad_q;
  logic               turn_prp_offs_q;
  page_num_t          turn_page_q                                                             [2];
  cursor_t            turn_cursor_q;  // chunk offset of the next read
  cursor_t            turn_addr_q;  // page offset of the next read, bit 12 is the second page
  cursor_t            turn_to_split_q;
  cursor_t            turn_remain_q;  // bytes from the next read to the transfer end, clipped
  cursor_t            turn_chunk_left_q;  // bytes from the next read to the chunk end

  logic               create_valid;
  slot_t              create_slot;
  chunk_t             create_chunk;
  chunk_bytes_t       create_bytes;
  logic               create_wait;
  slot_t              create_prev;
  logic               mark_valid;
  slot_t              mark_slot;
  logic               mark_final;
  logic               query_retire;
  logic               query_retire_offered;
  logic               cancel_direct;
  logic               cancel_done_ready;
  logic               query_busy;
  cmd_tag_t           query_tag;
  chunk_t             query_chunk;

  assign turn_idle = turn_q == TURN_IDLE;
  assign pop_req   = turn_idle && sched_any && !ctrl_all_quiesce;

  // Read split
  // The next read is planned a cycle ahead into plan_q: in TURN_WAIT for the first read of the
  // turn, and at each issue for the one after it. The plan for the read after an issue is
  // formed from flops and the handshake only picks it, so rd_dm_req_ready stays off the sums.
  localparam int unsigned SHORT_W = 10;

  typedef logic [SHORT_W-1:0] short_t;

  typedef struct packed {
    logic                             crossing;      // runs into the next chunk's slot
    logic                             ends_turn;
    short_t                           bytes;
    logic [AXI_LEN_W-1:0]             len;
    logic [3:0]                       last_dword;
    logic signed [WINDOW_DWORD_W-1:0] window_dword;
  } read_plan_t;

  // Both candidate lengths (to the next 512-byte boundary, or to the end of the transfer) are
  // worked out side by side and one is picked, so no sum waits on a compare. Offsets and
  // lengths are whole dwords, so the two low bits of the tail are never needed. The first
  // window of a transfer can begin before the slot, so the window offset is signed.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic read_plan_t plan_read(input cursor_t remain, input cursor_t to_split,
                                           input cursor_t chunk_left, input cursor_t addr,
                                           input cursor_t cursor);
    logic                     last;
    short_t                   split_tail;
    short_t                   remain_tail;
    short_t                   tail;
    logic signed [CURSOR_W:0] window_byte;
    last = remain <= to_split;
    plan_read.bytes = last ? short_t'(remain) : short_t'(to_split);
    plan_read.crossing = last ? (chunk_left < remain) : (chunk_left < to_split);
    plan_read.ends_turn = last || (chunk_left <= to_split);
    split_tail = short_t'(addr[4:0]) + short_t'(to_split) - 1'b1;
    remain_tail = short_t'(addr[4:0]) + short_t'(remain) - 1'b1;
    tail = last ? remain_tail : split_tail;
    plan_read.len = AXI_LEN_W'(tail[SHORT_W-1:5]);
    plan_read.last_dword = {tail[5] ^ addr[5], tail[4:2]};
    window_byte = $signed({1'b0, cursor}) - $signed({8'd0, addr[5:0]});
    plan_read.window_dword = WINDOW_DWORD_W'(window_byte >>> 2);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  read_plan_t plan_q;
  read_plan_t plan_first;
  read_plan_t plan_after;

  assign plan_first = plan_read(
      turn_end_q - turn_cursor_q,
      turn_to_split_q,
      CHUNK_LIMIT - turn_cursor_q,
      turn_addr_q,
      turn_cursor_q
  );
  assign plan_after = plan_read(
      turn_remain_q - cursor_t'(plan_q.bytes),
      SPLIT_BYTES,
      turn_chunk_left_q - cursor_t'(plan_q.bytes),
      turn_addr_q + cursor_t'(plan_q.bytes),
      turn_cursor_q + cursor_t'(plan_q.bytes)
  );

  // Read tags
  // The first free tag is found both with and without the candidate, and the handshake picks.
  logic    [NUM_DATA_READ_TAGS-1:0] rtag_free_q;
  logic                             rtag_cand_valid_q;
  rd_tag_t                          rtag_cand_q;
  logic                             rtag_release;
  rd_tag_t                          rtag_release_tag;
  logic                             ar_fire;
  logic                             ar_wait;

  assign ar_wait = (turn_q == TURN_ISSUE) && (!plan_q.crossing || turn_cross_valid_q);
  assign dm_rd_req_valid = ar_wait && rtag_cand_valid_q;
  assign dm_rd_req.addr = {turn_page_q[turn_addr_q[PAGE_SHIFT]], turn_addr_q[PAGE_SHIFT-1:0]};
  assign dm_rd_req.len = plan_q.len;
  assign dm_rd_req.tag = rtag_cand_q;
  assign ar_fire = dm_rd_req_valid && rd_dm_req_ready;

  function automatic rd_tag_t first_free(input logic [NUM_DATA_READ_TAGS-1:0] free);
    first_free = '0;
    for (int i = NUM_DATA_READ_TAGS - 1; i >= 0; i--) begin
      if (free[i]) first_free = rd_tag_t'(i);
    end
  endfunction

  logic [NUM_DATA_READ_TAGS-1:0] rtag_free_kept;
  logic [NUM_DATA_READ_TAGS-1:0] rtag_free_issued;

  always_comb begin
    rtag_free_kept = rtag_free_q;
    if (rtag_release) rtag_free_kept[rtag_release_tag[RTAG_IDX_W-1:0]] = 1'b1;
    rtag_free_issued = rtag_free_kept;
    rtag_free_issued[rtag_cand_q[RTAG_IDX_W-1:0]] = 1'b0;
  end

  // The candidate is held while a read waits on it, so the request stays stable.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtag_free_q <= '1;
      rtag_cand_valid_q <= 1'b0;
      rtag_cand_q <= '0;
    end else if (ctrl_all_clear) begin
      rtag_free_q <= '1;
      rtag_cand_valid_q <= 1'b0;
      rtag_cand_q <= '0;
    end else begin
      if (ar_fire) begin
        rtag_free_q <= rtag_free_issued;
        rtag_cand_valid_q <= |rtag_free_issued;
        rtag_cand_q <= first_free(rtag_free_issued);
      end else begin
        if (rtag_release) rtag_free_q <= rtag_free_kept;
        if (!dm_rd_req_valid) begin
          rtag_cand_valid_q <= |rtag_free_kept;
          rtag_cand_q <= first_free(rtag_free_kept);
        end
      end
    end
  end

  // PRP lookups
  assign prp_req_valid = (turn_q == TURN_PRP);
  assign prp_req.tag   = turn_tag_q;
  assign prp_req.index = page_idx_t'(turn_st_q.next_chunk) + page_idx_t'(turn_prp_sent_q[0]);

  logic prp_done;

  assign prp_done = turn_prp_recv_q == (turn_two_pages_q ? 2'd2 : 2'd1);
  assign dev_err_prp_valid = (turn_q == TURN_WAIT) && prp_done && turn_prp_bad_q;
  assign dev_err_prp_tag = turn_tag_q;
  assign dev_err_prp_offs = turn_prp_offs_q;

  // Slot claim
  // A Write that gives up its turn for lack of a slot claims the next new-chunk slot for its
  // group, and other groups give up their turns too until it has one. Without the claim a freed
  // slot goes to whichever turn reaches it first, and a 4 KB Write can lose several rounds.
  logic   claim_q;
  group_t claim_group_q;
  logic   claim_other;
  logic   claim_own;

  assign claim_other = claim_q && !turn_task_q && (claim_group_q != turn_group_q);
  assign claim_own   = claim_q && !turn_task_q && (claim_group_q == turn_group_q);

  // Slot allocation
  // A new chunk is only asked for when the buffer can grant it, and otherwise the Write gives
  // up its turn. Waiting here would hold the turn that other Writes need to fill the slots
  // their crossing reads already took.
  // A task brings its own slot and never asks the pool or touches the claim.
  logic  alloc_new_offer;
  logic  alloc_cont_offer;
  logic  task_slot_take;
  logic  alloc_fire;
  logic  slot_take;
  slot_t slot_taken;

  // The ready only selects between terms made from flops.
  assign alloc_new_offer = (turn_q == TURN_ALLOC) && !turn_ctx_q.fw_task && !claim_other;
  assign alloc_cont_offer = turn_q == TURN_CONT;
  assign task_slot_take = (turn_q == TURN_ALLOC) && turn_ctx_q.fw_task;
  assign dm_buf_alloc_valid = buf_dm_alloc_ready ? (alloc_new_offer || alloc_cont_offer) :
      alloc_cont_offer;
  assign dm_buf_alloc_cont = alloc_cont_offer;
  assign alloc_fire = buf_dm_alloc_ready && (alloc_new_offer || alloc_cont_offer);
  assign slot_take = task_slot_take || (buf_dm_alloc_ready && alloc_new_offer);
  assign slot_taken = turn_ctx_q.fw_task ? turn_ctx_q.slot : buf_dm_alloc_slot;

  // Previous chunk of the same Write, if it has not retired
  logic  last_rec_live;
  slot_t last_slot;

  assign last_slot = turn_st_q.last_slot;
  assign last_rec_live = !turn_first_q && query_busy && (query_tag == turn_tag_q) &&
      (query_chunk == (turn_st_q.next_chunk - 1'b1));

  always_comb begin
    create_valid = task_slot_take || alloc_fire;
    create_slot  = slot_taken;
    create_chunk = turn_st_q.next_chunk;
    create_bytes = turn_bytes_q;
    create_wait  = last_rec_live && !query_retire;
    create_prev  = last_slot;
    if (alloc_cont_offer) begin
      create_chunk = turn_st_q.next_chunk + 1'b1;
      create_bytes = turn_next_bytes_q;
      create_wait  = 1'b1;
      create_prev  = turn_slot_q;
    end
  end

  // A cancelled Write hands its done to the newest chunk still on the way, or gives it now.
  logic cancel_mark;

  // A free offered but not yet taken counts as a retire here, so the cancel turn waits a cycle
  // rather than mark a record that may leave, and free_ready stays off the record marks.
  assign cancel_mark = (turn_q == TURN_CANCEL) && (turn_st_q.carry_valid || (last_rec_live &&
      !query_retire_offered));
  assign cancel_direct = (turn_q == TURN_CANCEL) && !turn_st_q.carry_valid && !last_rec_live &&
      cancel_done_ready;

  always_comb begin
    mark_valid = 1'b0;
    mark_slot  = turn_slot_q;
    mark_final = turn_last_q;
    if (turn_q == TURN_END) begin
      mark_valid = 1'b1;
    end
    if (cancel_mark) begin
      mark_valid = 1'b1;
      mark_slot  = turn_st_q.carry_valid ? turn_st_q.carry_slot : last_slot;
      mark_final = 1'b1;
    end
  end

  assign requeue_valid = ((turn_q == TURN_END) && !turn_last_q) || (turn_q == TURN_SKIP);
  assign requeue_first = turn_first_q && (turn_q == TURN_SKIP);

  always_comb begin
    state_wdata.next_chunk  = turn_st_q.next_chunk + 1'b1;
    state_wdata.carry_valid = turn_cross_valid_q;
    state_wdata.carry_slot  = turn_cross_slot_q;
    state_wdata.last_slot   = turn_slot_q;
  end

  assign state_wr = (turn_q == TURN_END) && (turn_last_q || requeue_ready);

  logic [CHUNK_W+PAGE_SHIFT-1:0] chunk_base;
  assign chunk_base = {turn_st_q.next_chunk, {PAGE_SHIFT{1'b0}}};

  // Only the first chunk starts on PRP1's own offset. Every later chunk starts where the read
  // that crossed into it ended, so its first read begins on a 512-byte host boundary. When that
  // read already reached the end of the transfer, the turn has nothing left to read. A task's
  // chunk has no read crossing into it, and starts on PRP1's offset in its own page.
  cursor_t     chunk_start_skip;
  logic        turn_no_read;
  logic        chunk_fresh;
  turn_state_t first_state;

  always_comb begin
    first_state = '0;
    if (ctx_rdata.fw_task) first_state.next_chunk = ctx_rdata.first_chunk;
  end

  assign chunk_fresh = (turn_st_q.next_chunk == '0) || turn_ctx_q.fw_task;

  assign chunk_start_skip = (turn_ctx_q.offset[8:0] == '0) ? cursor_t'(0) :
      (SPLIT_BYTES - cursor_t'(turn_ctx_q.offset[8:0]));
  assign turn_no_read = !chunk_fresh && (turn_left_q <= xfer_len_t'(chunk_start_skip));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q <= TURN_IDLE;
      turn_prp_sent_q <= '0;
      turn_prp_recv_q <= '0;
      turn_prp_bad_q <= 1'b0;
      turn_prp_offs_q <= 1'b0;
      turn_cross_valid_q <= 1'b0;
      claim_q <= 1'b0;
      claim_group_q <= '0;
    end else if (ctrl_all_clear) begin
      turn_q <= TURN_IDLE;
      turn_prp_sent_q <= '0;
      turn_prp_recv_q <= '0;
      turn_prp_bad_q <= 1'b0;
      turn_prp_offs_q <= 1'b0;
      turn_cross_valid_q <= 1'b0;
      claim_q <= 1'b0;
      claim_group_q <= '0;
    end else begin
      if ((turn_q == TURN_ALLOC) && !slot_take && !claim_q) begin
        claim_q <= 1'b1;
        claim_group_q <= turn_group_q;
      end
      if (claim_own && (((turn_q == TURN_ALLOC) && alloc_fire) || (turn_q == TURN_CANCEL))) begin
        claim_q <= 1'b0;
      end

      case (turn_q)
        TURN_IDLE: begin
          if (pop_fire) turn_q <= TURN_LOAD;
        end
        TURN_LOAD: turn_q <= TURN_CALC;
        TURN_CALC: turn_q <= TURN_DECIDE;
        TURN_DECIDE: begin
          turn_prp_sent_q <= '0;
          turn_prp_recv_q <= '0;
          turn_prp_bad_q <= 1'b0;
          turn_prp_offs_q <= 1'b0;
          turn_cross_valid_q <= 1'b0;
          if (tag_cancel[turn_tag_q[TAG_IDX_W-1:0]]) turn_q <= TURN_CANCEL;
          else if (!turn_st_q.carry_valid) turn_q <= TURN_ALLOC;
          else if (turn_error_q || turn_no_read) turn_q <= TURN_END;
          else turn_q <= TURN_PRP;
        end
        TURN_ALLOC: begin
          if (slot_take) turn_q <= turn_error_q ? TURN_END : TURN_PRP;
          else turn_q <= TURN_SKIP;
        end
        TURN_SKIP: begin
          if (requeue_ready) turn_q <= TURN_IDLE;
        end
        TURN_PRP: begin
          if (prp_req_valid && prp_req_ready) begin
            turn_prp_sent_q <= turn_prp_sent_q + 1'b1;
            if (!turn_two_pages_q || turn_prp_sent_q[0]) turn_q <= TURN_WAIT;
          end
        end
        TURN_WAIT: begin
          if (prp_done) turn_q <= turn_prp_bad_q ? TURN_END : TURN_ISSUE;
        end
        TURN_ISSUE: begin
          if (plan_q.crossing && !turn_cross_valid_q) turn_q <= TURN_CONT;
          else if (ar_fire && plan_q.ends_turn) turn_q <= TURN_END;
        end
        TURN_CONT: begin
          if (alloc_fire) begin
            turn_cross_valid_q <= 1'b1;
            turn_q <= TURN_ISSUE;
          end
        end
        TURN_END: begin
          if (turn_last_q || requeue_ready) turn_q <= TURN_IDLE;
        end
        TURN_CANCEL: begin
          if (cancel_mark || cancel_direct) turn_q <= TURN_IDLE;
        end
        default:   turn_q <= TURN_IDLE;
      endcase

      if (prp_rsp_valid) begin
        turn_prp_recv_q <= turn_prp_recv_q + 1'b1;
        if (prp_rsp.status != PRP_OK) begin
          turn_prp_bad_q  <= 1'b1;
          turn_prp_offs_q <= prp_rsp.status == PRP_INVALID_OFFS;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop_fire) begin
      turn_tag_q   <= pop_tag;
      turn_group_q <= pop_group;
      turn_task_q  <= pop_task;
      turn_first_q <= pop_first;
    end
    if (turn_q == TURN_LOAD) begin
      turn_ctx_q <= ctx_rdata;
      turn_st_q  <= turn_first_q ? first_state : state_rdata;
    end
    if (turn_q == TURN_CALC) begin
      turn_left_q  <= turn_ctx_q.length - xfer_len_t'(chunk_base);
      turn_error_q <= tag_err_any[turn_tag_q[TAG_IDX_W-1:0]];
    end
    if (turn_q == TURN_DECIDE) begin
      turn_last_q <= turn_left_q <= xfer_len_t'(CHUNK_BYTES);
      turn_end_q <= (turn_left_q > xfer_len_t'(CURSOR_MAX)) ? CURSOR_MAX : cursor_t'(turn_left_q);
      turn_bytes_q <= (turn_left_q < xfer_len_t'(CHUNK_BYTES)) ? chunk_bytes_t'(turn_left_q) :
          chunk_bytes_t'(CHUNK_BYTES);
      turn_next_bytes_q <= (turn_left_q >= xfer_len_t'(2 * CHUNK_BYTES)) ?
          chunk_bytes_t'(CHUNK_BYTES) : chunk_bytes_t'(turn_left_q - xfer_len_t'(CHUNK_BYTES));
      turn_two_pages_q <= (turn_ctx_q.offset != '0) &&
          (turn_left_q > xfer_len_t'(PAGE_BYTES - int'(turn_ctx_q.offset)));
      turn_slot_q <= turn_st_q.carry_slot;
      if (chunk_fresh) begin
        turn_cursor_q <= '0;
        turn_addr_q <= cursor_t'(turn_ctx_q.offset);
        turn_to_split_q <= SPLIT_BYTES - cursor_t'(turn_ctx_q.offset[8:0]);
      end else begin
        turn_cursor_q <= chunk_start_skip;
        turn_addr_q <= cursor_t'(turn_ctx_q.offset) + chunk_start_skip;
        turn_to_split_q <= SPLIT_BYTES;
      end
    end
    if (slot_take) turn_slot_q <= slot_taken;
    if (alloc_fire && (turn_q == TURN_CONT)) turn_cross_slot_q <= buf_dm_alloc_slot;
    if (prp_rsp_valid) turn_page_q[turn_prp_recv_q[0]] <= prp_rsp.addr[AXI_ADDR_W-1:PAGE_SHIFT];
    if ((turn_q == TURN_WAIT) && prp_done && turn_prp_bad_q) turn_error_q <= 1'b1;
    if (turn_q == TURN_WAIT) begin
      turn_remain_q <= turn_end_q - turn_cursor_q;
      turn_chunk_left_q <= CHUNK_LIMIT - turn_cursor_q;
      plan_q <= plan_first;
    end
    if (ar_fire) begin
      turn_cursor_q <= turn_cursor_q + cursor_t'(plan_q.bytes);
      turn_addr_q <= turn_addr_q + cursor_t'(plan_q.bytes);
      turn_remain_q <= turn_remain_q - cursor_t'(plan_q.bytes);
      turn_chunk_left_q <= turn_chunk_left_q - cursor_t'(plan_q.bytes);
      turn_to_split_q <= SPLIT_BYTES;
      plan_q <= plan_after;
    end
  end


  // READ RECORDS AND LANDING
  logic  land_valid;
  slot_t land_slot_first;
  slot_t land_slot_next;
  logic  land_cross;

  okn_dm_land #(
      .NUM_DATA_READ_TAGS(NUM_DATA_READ_TAGS)
  ) u_land (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctrl_all_clear     (ctrl_all_clear),
      .rec_wr_offer       (dm_rd_req_valid),
      .rd_dm_req_ready    (rd_dm_req_ready),
      .rec_wr_rtag        (rtag_cand_q),
      .rec_wr_cmd_tag     (turn_tag_q),
      .rec_wr_slot_first  (turn_slot_q),
      .rec_wr_slot_next   (turn_cross_slot_q),
      .rec_wr_cross       (plan_q.crossing),
      .rec_wr_window_dword(plan_q.window_dword),
      .rec_wr_first_dword (turn_addr_q[5:2]),
      .rec_wr_last_dword  (plan_q.last_dword),
      .rec_wr_odd_start   (turn_addr_q[5]),
      .rd_dm_rsp_valid    (rd_dm_rsp_valid),
      .dm_rd_rsp_ready    (dm_rd_rsp_ready),
      .rd_dm_rsp          (rd_dm_rsp),
      .buf_req_valid      (buf_req_valid),
      .buf_req_ready      (buf_req_ready),
      .buf_req            (buf_req),
      .land_valid         (land_valid),
      .land_slot_first    (land_slot_first),
      .land_slot_next     (land_slot_next),
      .land_cross         (land_cross),
      .err_valid          (dev_err_read_valid),
      .err_tag            (dev_err_read_tag),
      .rtag_free_valid    (rtag_release),
      .rtag_free          (rtag_release_tag)
  );

  // CHUNK RECORDS AND POSTS
  okn_dm_write_post #(
      .NUM_CMD_TAGS(NUM_CMD_TAGS)
  ) u_post (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctrl_all_clear        (ctrl_all_clear),
      .tag_cancel            (tag_cancel),
      .tag_err_any           (tag_err_any),
      .cpl_hold_valid        (cpl_hold_valid),
      .cpl_hold_tag          (cpl_hold_tag),
      .create_valid          (create_valid),
      .create_slot           (create_slot),
      .create_tag            (turn_tag_q),
      .create_task           (turn_task_q),
      .create_chunk          (create_chunk),
      .create_bytes          (create_bytes),
      .create_wait           (create_wait),
      .create_prev           (create_prev),
      .mark_valid            (mark_valid),
      .mark_slot             (mark_slot),
      .mark_final            (mark_final),
      .issue_valid           (ar_fire),
      .issue_slot_first      (turn_slot_q),
      .issue_slot_next       (turn_cross_slot_q),
      .issue_cross           (plan_q.crossing),
      .land_valid            (land_valid),
      .land_slot_first       (land_slot_first),
      .land_slot_next        (land_slot_next),
      .land_cross            (land_cross),
      .query_slot            (last_slot),
      .query_busy            (query_busy),
      .query_tag             (query_tag),
      .query_chunk           (query_chunk),
      .query_retire          (query_retire),
      .query_retire_offered  (query_retire_offered),
      .cancel_done_ready     (cancel_done_ready),
      .cancel_done_valid     (cancel_direct),
      .cancel_done_tag       (turn_tag_q),
      .nvme_ftl_wr_post_valid(nvme_ftl_wr_post_valid),
      .ftl_nvme_wr_post_ready(ftl_nvme_wr_post_ready),
      .nvme_ftl_wr_post      (nvme_ftl_wr_post),
      .free_valid            (free_valid),
      .free_ready            (free_ready),
      .free_slot             (free_slot),
      .done_valid            (done_valid),
      .done_ready            (done_ready),
      .done_tag              (done_tag)
  );

endmodule
