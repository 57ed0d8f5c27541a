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

    input  logic     parse_dm_write_valid,
    output logic     dm_parse_write_ready,
    input  cmd_tag_t parse_dm_write,

    input  logic     [NUM_CMD_TAGS-1:0] tag_cancel,
    input  logic     [NUM_CMD_TAGS-1:0] tag_err_any,
    output logic                        dev_err_prp_valid,
    output cmd_tag_t                    dev_err_prp_tag,
    output logic                        dev_err_prp_offs,
    output logic                        dev_err_read_valid,
    output cmd_tag_t                    dev_err_read_tag,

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
  localparam int unsigned NUM_RECORDS = MAX_SLOTS;
  localparam int unsigned OFFSET_W = PAGE_SHIFT;
  localparam int unsigned CURSOR_W = PAGE_SHIFT + 1;
  localparam int unsigned PENDING_W = 4;
  localparam int unsigned WINDOW_DWORD_W = SLOT_DWORD_W + 2;
  localparam logic [CURSOR_W-1:0] SPLIT_BYTES = CURSOR_W'(HOST_SPLIT_BYTES);
  localparam logic [CURSOR_W-1:0] CHUNK_LIMIT = CURSOR_W'(CHUNK_BYTES);
  localparam logic [CURSOR_W-1:0] CURSOR_MAX = '1;

  typedef logic [CURSOR_W-1:0] cursor_t;

  typedef struct packed {
    logic [OFFSET_W-1:0] offset;  // PRP1 bits 11:0
    xfer_len_t           length;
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

  assign dispatch_write   = parse_all_xfer_valid && (parse_all_xfer.xfer.dir == DIR_TO_DEV);
  assign ctx_wdata.offset = parse_all_xfer.xfer.prp1[OFFSET_W-1:0];
  assign ctx_wdata.length = parse_all_xfer.xfer.length;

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
  logic     enq_bypass_s1;
  group_t   enq_bypass_group_s1;
  logic     enq_ready;
  logic     write_accept;

  assign dm_parse_write_ready = !enq_s1 || enq_ready;
  assign write_accept = parse_dm_write_valid && dm_parse_write_ready;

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
      if (write_accept || (enq_s1 && enq_ready)) enq_s1 <= write_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (write_accept) begin
      enq_tag_s1 <= parse_dm_write;
      enq_bypass_s1 <= dispatch_write && (parse_all_xfer.tag == parse_dm_write);
      enq_bypass_group_s1 <= parse_all_xfer.xfer.group;
    end
  end

  // SCHEDULER
  logic     sched_any;
  logic     pop_req;
  group_t   pop_group;
  logic     pop_first;
  logic     requeue_valid;
  logic     requeue_ready;
  logic     requeue_first;
  cmd_tag_t turn_tag_q;
  group_t   turn_group_q;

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
      .requeue_valid (requeue_valid),
      .requeue_ready (requeue_ready),
      .requeue_tag   (turn_tag_q),
      .requeue_group (turn_group_q),
      .requeue_first (requeue_first),
      .sched_any     (sched_any),
      .pop_req       (pop_req),
      .pop_fire      (pop_fire),
      .pop_tag       (pop_tag),
      .pop_group     (pop_group),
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

  // CHUNK RECORDS, one per slot
  logic         [NUM_RECORDS-1:0]                rec_busy_q;
  cmd_tag_t     [NUM_RECORDS-1:0]                rec_tag_q;
  chunk_t       [NUM_RECORDS-1:0]                rec_chunk_q;
  chunk_bytes_t [NUM_RECORDS-1:0]                rec_bytes_q;
  logic         [NUM_RECORDS-1:0][PENDING_W-1:0] rec_pending_q;
  logic         [NUM_RECORDS-1:0]                rec_issued_q;  // no more reads will land in it
  logic         [NUM_RECORDS-1:0]                rec_final_q;  // the Write is done when it retires
  logic         [NUM_RECORDS-1:0]                rec_wait_q;  // the previous chunk has not retired
  slot_t        [NUM_RECORDS-1:0]                rec_prev_q;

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
  dev_ctx_t           turn_ctx_q;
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

  logic               create_valid;
  slot_t              create_slot;
  chunk_t             create_chunk;
  chunk_bytes_t       create_bytes;
  logic               create_wait;
  slot_t              create_prev;
  logic               mark_valid;
  slot_t              mark_slot;
  logic               mark_final;
  logic               retire_fire;
  slot_t              retire_slot;
  logic               cancel_direct;
  logic               done_busy;
  logic               retire_free;
  logic               pick_final;

  assign pop_req = (turn_q == TURN_IDLE) && sched_any && !ctrl_all_quiesce;

  // Read split
  cursor_t read_bytes;
  cursor_t read_end;
  logic    read_last;
  logic    read_cross;
  // Only the beat and dword fields of the end offset are used.
  /* verilator lint_off UNUSEDSIGNAL */
  cursor_t read_host_end;
  /* verilator lint_on UNUSEDSIGNAL */

  assign read_last = (turn_end_q - turn_cursor_q) <= turn_to_split_q;
  assign read_bytes = read_last ? (turn_end_q - turn_cursor_q) : turn_to_split_q;
  assign read_end = turn_cursor_q + read_bytes;
  assign read_cross = read_end > CHUNK_LIMIT;
  assign read_host_end = turn_addr_q + read_bytes - 1'b1;

  // Read tags
  logic    [NUM_DATA_READ_TAGS-1:0] rtag_free_q;
  logic                             rtag_cand_valid_q;
  rd_tag_t                          rtag_cand_q;
  logic                             rtag_release;
  rd_tag_t                          rtag_release_tag;
  logic                             ar_fire;
  logic                             ar_wait;

  assign ar_wait = (turn_q == TURN_ISSUE) && (!read_cross || turn_cross_valid_q);
  assign dm_rd_req_valid = ar_wait && rtag_cand_valid_q;
  assign dm_rd_req.addr = {turn_page_q[turn_addr_q[PAGE_SHIFT]], turn_addr_q[PAGE_SHIFT-1:0]};
  assign dm_rd_req.len = AXI_LEN_W'(read_host_end[PAGE_SHIFT-1:5] - turn_addr_q[PAGE_SHIFT-1:5]);
  assign dm_rd_req.tag = rtag_cand_q;
  assign ar_fire = dm_rd_req_valid && rd_dm_req_ready;

  logic    [NUM_DATA_READ_TAGS-1:0] rtag_free_next;
  rd_tag_t                          rtag_first_next;

  always_comb begin
    rtag_free_next = rtag_free_q;
    if (ar_fire) rtag_free_next[rtag_cand_q[RTAG_IDX_W-1:0]] = 1'b0;
    if (rtag_release) rtag_free_next[rtag_release_tag[RTAG_IDX_W-1:0]] = 1'b1;
    rtag_first_next = '0;
    for (int i = NUM_DATA_READ_TAGS - 1; i >= 0; i--) begin
      if (rtag_free_next[i]) rtag_first_next = rd_tag_t'(i);
    end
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
      if (ar_fire || rtag_release) rtag_free_q <= rtag_free_next;
      if (!(dm_rd_req_valid && !rd_dm_req_ready)) begin
        rtag_cand_valid_q <= |rtag_free_next;
        rtag_cand_q <= rtag_first_next;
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

  // Slot allocation
  // A new chunk is only asked for when the buffer can grant it, and otherwise the Write gives
  // up its turn. Waiting here would hold the turn that other Writes need to fill the slots
  // their crossing reads already took.
  assign dm_buf_alloc_valid = ((turn_q == TURN_ALLOC) && buf_dm_alloc_ready) || (turn_q == TURN_CONT);
  assign dm_buf_alloc_cont = turn_q == TURN_CONT;

  logic alloc_fire;
  assign alloc_fire = dm_buf_alloc_valid && buf_dm_alloc_ready;

  // Previous chunk of the same Write, if it has not retired
  logic  last_rec_live;
  slot_t last_slot;

  assign last_slot = turn_st_q.last_slot;
  assign last_rec_live = !turn_first_q && rec_busy_q[last_slot] &&
      (rec_tag_q[last_slot] == turn_tag_q) &&
      (rec_chunk_q[last_slot] == (turn_st_q.next_chunk - 1'b1));

  always_comb begin
    create_valid = 1'b0;
    create_slot  = buf_dm_alloc_slot;
    create_chunk = turn_st_q.next_chunk;
    create_bytes = turn_bytes_q;
    create_wait  = last_rec_live && !(retire_fire && retire_slot == last_slot);
    create_prev  = last_slot;
    if (alloc_fire && (turn_q == TURN_ALLOC)) begin
      create_valid = 1'b1;
    end
    if (alloc_fire && (turn_q == TURN_CONT)) begin
      create_valid = 1'b1;
      create_chunk = turn_st_q.next_chunk + 1'b1;
      create_bytes = turn_next_bytes_q;
      create_wait  = 1'b1;
      create_prev  = turn_slot_q;
    end
  end

  // A cancelled Write hands its done to the newest chunk still on the way, or gives it now.
  logic cancel_mark;

  assign cancel_mark = (turn_q == TURN_CANCEL) && (turn_st_q.carry_valid || (last_rec_live &&
      !(retire_fire && retire_slot == last_slot)));
  assign cancel_direct = (turn_q == TURN_CANCEL) && !turn_st_q.carry_valid && !last_rec_live &&
      !done_busy && !(retire_free && pick_final);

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
  // read already reached the end of the transfer, the turn has nothing left to read.
  cursor_t chunk_start_skip;
  logic    turn_no_read;

  assign chunk_start_skip = (turn_ctx_q.offset[8:0] == '0) ? cursor_t'(0) :
      (SPLIT_BYTES - cursor_t'(turn_ctx_q.offset[8:0]));
  assign turn_no_read = (turn_st_q.next_chunk != '0) &&
      (turn_left_q <= xfer_len_t'(chunk_start_skip));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q <= TURN_IDLE;
      turn_prp_sent_q <= '0;
      turn_prp_recv_q <= '0;
      turn_prp_bad_q <= 1'b0;
      turn_prp_offs_q <= 1'b0;
      turn_cross_valid_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      turn_q <= TURN_IDLE;
      turn_prp_sent_q <= '0;
      turn_prp_recv_q <= '0;
      turn_prp_bad_q <= 1'b0;
      turn_prp_offs_q <= 1'b0;
      turn_cross_valid_q <= 1'b0;
    end else begin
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
          if (alloc_fire) turn_q <= turn_error_q ? TURN_END : TURN_PRP;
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
          if (read_cross && !turn_cross_valid_q) turn_q <= TURN_CONT;
          else if (ar_fire && (read_last || read_end >= CHUNK_LIMIT)) turn_q <= TURN_END;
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
      turn_first_q <= pop_first;
    end
    if (turn_q == TURN_LOAD) begin
      turn_ctx_q <= ctx_rdata;
      turn_st_q  <= turn_first_q ? '0 : state_rdata;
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
      if (turn_st_q.next_chunk == '0) begin
        turn_cursor_q <= '0;
        turn_addr_q <= cursor_t'(turn_ctx_q.offset);
        turn_to_split_q <= SPLIT_BYTES - cursor_t'(turn_ctx_q.offset[8:0]);
      end else begin
        turn_cursor_q <= chunk_start_skip;
        turn_addr_q <= cursor_t'(turn_ctx_q.offset) + chunk_start_skip;
        turn_to_split_q <= SPLIT_BYTES;
      end
    end
    if (alloc_fire && (turn_q == TURN_ALLOC)) turn_slot_q <= buf_dm_alloc_slot;
    if (alloc_fire && (turn_q == TURN_CONT)) turn_cross_slot_q <= buf_dm_alloc_slot;
    if (prp_rsp_valid) turn_page_q[turn_prp_recv_q[0]] <= prp_rsp.addr[AXI_ADDR_W-1:PAGE_SHIFT];
    if ((turn_q == TURN_WAIT) && prp_done && turn_prp_bad_q) turn_error_q <= 1'b1;
    if (ar_fire) begin
      turn_cursor_q <= read_end;
      turn_addr_q <= turn_addr_q + read_bytes;
      turn_to_split_q <= SPLIT_BYTES;
    end
  end


  // READ RECORDS AND LANDING
  logic land_valid;
  slot_t land_slot_first;
  slot_t land_slot_next;
  logic land_cross;
  logic signed [WINDOW_DWORD_W-1:0] issue_window_dword;
  logic signed [CURSOR_W:0] issue_window_byte;

  // The first window of a transfer can begin before the slot, so the offset is signed.
  assign issue_window_byte  = $signed({1'b0, turn_cursor_q}) - $signed({8'd0, turn_addr_q[5:0]});
  assign issue_window_dword = WINDOW_DWORD_W'(issue_window_byte >>> 2);

  okn_dm_land #(
      .NUM_DATA_READ_TAGS(NUM_DATA_READ_TAGS)
  ) u_land (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctrl_all_clear     (ctrl_all_clear),
      .rec_wr_valid       (ar_fire),
      .rec_wr_rtag        (rtag_cand_q),
      .rec_wr_cmd_tag     (turn_tag_q),
      .rec_wr_slot_first  (turn_slot_q),
      .rec_wr_slot_next   (turn_cross_slot_q),
      .rec_wr_cross       (read_cross),
      .rec_wr_window_dword(issue_window_dword),
      .rec_wr_first_dword (turn_addr_q[5:2]),
      .rec_wr_last_dword  (read_host_end[5:2]),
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

  // RECORD UPDATES
  logic [NUM_RECORDS-1:0] postable;

  always_comb begin
    for (int r = 0; r < NUM_RECORDS; r++) begin
      postable[r] = rec_busy_q[r] && rec_issued_q[r] && (rec_pending_q[r] == '0) && !rec_wait_q[r];
    end
  end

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
        logic [1:0] inc;
        logic [1:0] dec;
        inc = '0;
        dec = '0;
        if (ar_fire && (turn_slot_q == slot_t'(r))) inc = inc + 1'b1;
        if (ar_fire && read_cross && (turn_cross_slot_q == slot_t'(r))) inc = inc + 1'b1;
        if (land_valid && (land_slot_first == slot_t'(r))) dec = dec + 1'b1;
        if (land_valid && land_cross && (land_slot_next == slot_t'(r))) dec = dec + 1'b1;
        if (inc != dec) rec_pending_q[r] <= rec_pending_q[r] + PENDING_W'(inc) - PENDING_W'(dec);

        if (retire_fire && (retire_slot == slot_t'(r))) rec_busy_q[r] <= 1'b0;
        if (retire_fire && rec_wait_q[r] && (rec_prev_q[r] == retire_slot)) rec_wait_q[r] <= 1'b0;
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
      rec_tag_q[create_slot]   <= turn_tag_q;
      rec_chunk_q[create_slot] <= create_chunk;
      rec_bytes_q[create_slot] <= create_bytes;
      rec_prev_q[create_slot]  <= create_prev;
    end
  end

  // RETIRE AND POST
  // A postable record is picked a cycle ahead; the pick skips the record it is still acting on.
  logic         pick_s1;
  slot_t        pick_slot_s1;
  logic         pick_found;
  slot_t        pick_next;
  logic         post_valid_q;
  logic         post_final_q;
  ftl_wr_post_t post_q;
  logic         post_fire;
  logic         done_q;
  cmd_tag_t     done_tag_q;
  logic         pick_cancel;
  logic         retire_post;

  always_comb begin
    pick_found = 1'b0;
    pick_next  = '0;
    for (int r = NUM_RECORDS - 1; r >= 0; r--) begin
      if (postable[r] && !(pick_s1 && pick_slot_s1 == slot_t'(r))) begin
        pick_found = 1'b1;
        pick_next  = slot_t'(r);
      end
    end
  end

  assign post_fire = post_valid_q && ftl_nvme_wr_post_ready;
  assign done_busy = done_q || (post_valid_q && post_final_q);
  assign pick_cancel = tag_cancel[rec_tag_q[pick_slot_s1][TAG_IDX_W-1:0]];
  assign pick_final = rec_final_q[pick_slot_s1];
  assign retire_free = pick_s1 && pick_cancel && free_ready && !(pick_final && done_busy);
  assign retire_post = pick_s1 && !pick_cancel && (!post_valid_q || post_fire) &&
      !(pick_final && done_busy);
  assign retire_fire = retire_free || retire_post;
  assign retire_slot = pick_slot_s1;
  assign free_valid = pick_s1 && pick_cancel && !(pick_final && done_busy);
  assign free_slot = pick_slot_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_s1 <= 1'b0;
      pick_slot_s1 <= '0;
      post_valid_q <= 1'b0;
      post_final_q <= 1'b0;
      post_q <= '0;
      done_q <= 1'b0;
      done_tag_q <= '0;
    end else if (ctrl_all_clear) begin
      pick_s1 <= 1'b0;
      pick_slot_s1 <= '0;
      post_valid_q <= 1'b0;
      post_final_q <= 1'b0;
      post_q <= '0;
      done_q <= 1'b0;
      done_tag_q <= '0;
    end else begin
      if (!pick_s1 || retire_fire) begin
        pick_s1 <= pick_found;
        pick_slot_s1 <= pick_next;
      end

      if (retire_post || post_fire) post_valid_q <= retire_post;
      if (retire_post) begin
        post_final_q <= pick_final;
        post_q.tag   <= rec_tag_q[pick_slot_s1];
        post_q.chunk <= rec_chunk_q[pick_slot_s1];
        post_q.slot  <= pick_slot_s1;
        post_q.bytes <= rec_bytes_q[pick_slot_s1];
        post_q.error <= tag_err_any[rec_tag_q[pick_slot_s1][TAG_IDX_W-1:0]];
      end

      if (done_q && done_ready) done_q <= 1'b0;
      if (post_fire && post_final_q) begin
        done_q <= 1'b1;
        done_tag_q <= post_q.tag;
      end
      if (retire_free && pick_final) begin
        done_q <= 1'b1;
        done_tag_q <= rec_tag_q[pick_slot_s1];
      end
      if (cancel_direct) begin
        done_q <= 1'b1;
        done_tag_q <= turn_tag_q;
      end
    end
  end

  assign nvme_ftl_wr_post_valid = post_valid_q;
  assign nvme_ftl_wr_post = post_q;
  assign done_valid = done_q;
  assign done_tag = done_tag_q;

endmodule
