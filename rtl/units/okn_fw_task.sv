// Firmware data tasks: slot ownership, task posts, the task table and task done events.
module okn_fw_task
  import okn_pkg::*;
#(
    parameter int unsigned NUM_QUEUES   = 129,
    parameter int unsigned NUM_CMD_TAGS = 1024,
    parameter int unsigned NUM_SLOTS    = 32
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_quiesce,
    input logic ctrl_all_clear,

    // TASK REGISTERS AND POSTS FROM THE MAILBOX
    input  xfer_len_t    reg_task_xfer,
    input  xfer_len_t    reg_task_offset,
    input  chunk_bytes_t reg_task_len,
    input  logic         post_valid,
    input  cmd_tag_t     post_tag,
    input  slot_t        post_slot,
    input  logic         post_to_host,
    output logic         post_answer_valid,
    output logic         post_refused,

    // SLOTS
    input  logic                  alloc_valid,
    output logic                  mbx_buf_fw_alloc_valid,
    input  logic                  buf_mbx_fw_alloc_ready,
    input  slot_t                 buf_mbx_fw_alloc_slot,
    input  logic                  free_valid,
    input  slot_t                 free_slot,
    output logic                  free_allowed,
    output logic                  mbx_buf_fw_free_valid,
    output slot_t                 mbx_buf_fw_free,
    output logic  [NUM_SLOTS-1:0] slot_held,
    output logic  [NUM_SLOTS-1:0] slot_in_task,
    output logic  [          3:0] task_busy_count,

    // COMPLETION POSTS
    input  logic     cpl_check_valid,
    input  cmd_tag_t cpl_check_tag,
    output logic     cpl_tag_in_task,

    // SQE WINDOW PORT, SHARED WITH WIN_DATA READS
    input  logic            sqe_port_free,
    output logic            sqe_req_valid,
    output logic     [ 3:0] sqe_req_dword,
    output cmd_tag_t        sqe_req_tag_next,
    input  logic            sqe_rsp_valid,
    input  logic     [31:0] sqe_rsp_data,

    // AWID OF EACH COMMAND
    input logic          ctrl_all_qcfg_valid,
    input queue_cfg_t    ctrl_all_qcfg,
    input logic          parse_cpl_ctx_valid,
    input cpl_dispatch_t parse_cpl_ctx,

    // LIST WINDOWS, DISPATCH AND DATA PATH REPORTS
    output logic        mbx_prp_task_valid,
    input  logic        prp_mbx_task_ready,
    output fw_task_t    mbx_prp_task,
    input  logic        prp_mbx_window_valid,
    input  cmd_tag_t    prp_mbx_window_tag,
    output logic        mbx_all_task_valid,
    input  logic        all_mbx_task_ready,
    output fw_task_t    mbx_all_task,
    input  logic        dm_mbx_task_done_valid,
    input  tag_status_t dm_mbx_task_done,
    input  logic        dm_mbx_aw_valid,
    input  cmd_tag_t    dm_mbx_aw_tag,
    input  logic        wr_mbx_data_rsp_valid,
    input  wr_rsp_t     wr_mbx_data_rsp,

    // TASK DONE EVENTS
    output logic      task_event_valid,
    input  logic      task_event_ready,
    output fw_event_t task_event
);

  localparam int unsigned NUM_TASKS = 8;
  localparam int unsigned NUM_POSITIONS = 8;
  localparam int unsigned TASK_IDX_W = $clog2(NUM_TASKS);
  localparam int unsigned POS_IDX_W = $clog2(NUM_POSITIONS);
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned SUM_W = XFER_W + 1;
  localparam int unsigned QIDX_W = $clog2(NUM_QUEUES);
  localparam int unsigned TAG_IDX_W = $clog2(NUM_CMD_TAGS);
  localparam logic [SUM_W-1:0] MDTS_LIMIT = SUM_W'(MDTS_BYTES);
  localparam logic [SUM_W-1:0] ONE_PAGE = SUM_W'(PAGE_BYTES);
  localparam logic [SUM_W-1:0] TWO_PAGES = SUM_W'(2 * PAGE_BYTES);
  localparam logic [3:0] SQE_PRP1_LO = 4'd6;
  localparam logic [1:0] SQE_DWORDS = 2'd3;  // four dwords, 6 to 9, count minus one

  typedef enum logic [1:0] {
    RESULT_DONE    = 2'd0,
    RESULT_XFER    = 2'd1,
    RESULT_PRP     = 2'd2,
    RESULT_DISCARD = 2'd3
  } task_result_e;

  // A task waits for okn_prp (PREP), for its list windows (WAIT), for the data mover (READY),
  // then runs there until its done (RUN).
  typedef enum logic [1:0] {
    TASK_PREP  = 2'd0,
    TASK_WAIT  = 2'd1,
    TASK_READY = 2'd2,
    TASK_RUN   = 2'd3
  } task_state_e;

  typedef struct packed {
    cmd_tag_t           tag;
    slot_t              slot;
    logic               to_host;
    task_state_e        state;
    logic               done;
    task_result_e       result;
    logic [COUNT_W-1:0] writes;   // data writes still owed a B response
  } task_entry_t;

  typedef struct packed {
    cmd_tag_t  tag;
    xfer_len_t xfer;
    chunk_t    chunk;
  } position_t;

  typedef enum logic [2:0] {
    POST_IDLE,
    POST_CHECK,
    POST_DECIDE,
    POST_SQE,
    POST_WAIT,
    POST_PRP,
    POST_ALIGN,
    POST_ENTER
  } post_state_e;

  // TASK TABLE
  logic [NUM_TASKS-1:0] busy_q;
  logic [NUM_TASKS-1:0] discard_q;  // reported as discarded once quiesce is low
  task_entry_t [NUM_TASKS-1:0] entry_q;
  fw_task_t task_q[NUM_TASKS];  // what both dispatch registers send
  logic [NUM_TASKS-1:0] live;

  assign live = busy_q & ~discard_q;

  // SLOTS
  logic [NUM_SLOTS-1:0] held_q;
  logic                 alloc_fire;
  logic                 free_ok;

  assign free_allowed = free_ok;

  assign mbx_buf_fw_alloc_valid = alloc_valid;
  assign alloc_fire = alloc_valid && buf_mbx_fw_alloc_ready;

  always_comb begin
    slot_in_task = '0;
    for (int e = 0; e < NUM_TASKS; e++) begin
      if (live[e]) slot_in_task[entry_q[e].slot] = 1'b1;
    end
  end

  assign free_ok   = held_q[free_slot] && !slot_in_task[free_slot];
  assign slot_held = held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else if (ctrl_all_clear) begin
      held_q <= '0;
    end else begin
      if (free_valid && free_ok) held_q[free_slot] <= 1'b0;
      if (alloc_fire) held_q[buf_mbx_fw_alloc_slot] <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbx_buf_fw_free_valid <= 1'b0;
    end else begin
      mbx_buf_fw_free_valid <= free_valid && free_ok && !ctrl_all_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (free_valid) mbx_buf_fw_free <= free_slot;
  end

  always_comb begin
    task_busy_count = '0;
    for (int e = 0; e < NUM_TASKS; e++) task_busy_count = task_busy_count + 4'(busy_q[e]);
  end

  // COMPLETION POSTS
  always_comb begin
    cpl_tag_in_task = 1'b0;
    for (int e = 0; e < NUM_TASKS; e++) begin
      if (live[e] && (entry_q[e].tag == cpl_check_tag)) cpl_tag_in_task = 1'b1;
    end
  end

  logic unused_qcfg_bits;

  assign unused_qcfg_bits = ^{ctrl_all_qcfg.base_page, ctrl_all_qcfg.size, ctrl_all_qcfg.prio,
                              ctrl_all_qcfg.cqid, ctrl_all_qcfg.group, ctrl_all_qcfg.ien,
                              ctrl_all_qcfg.vector[VEC_W-1:AWID_W]};

  // AWID OF EACH COMMAND
  // Each CQ's vector is kept from the queue broadcast, and every dispatch stores the AWID of
  // its CQ at its tag, so a task's writes share the ID of the CQE that follows them.
  awid_t    [NUM_QUEUES-1:0] cq_awid_q;
  logic                      awid_write_q;
  cmd_tag_t                  awid_write_tag_q;
  awid_t                     awid_write_q_value;
  awid_t                     awid_rdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_awid_q <= '0;
    end else if (ctrl_all_qcfg_valid && ctrl_all_qcfg.is_cq && (ctrl_all_qcfg.op == QOP_CREATE)
                 && (int'(ctrl_all_qcfg.qid) < NUM_QUEUES)) begin
      cq_awid_q[QIDX_W'(ctrl_all_qcfg.qid)] <= awid_t'(ctrl_all_qcfg.vector);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awid_write_q <= 1'b0;
    end else begin
      awid_write_q <= parse_cpl_ctx_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (parse_cpl_ctx_valid) begin
      awid_write_tag_q   <= parse_cpl_ctx.tag;
      awid_write_q_value <= cq_awid_q[QIDX_W'(parse_cpl_ctx.ctx.cqid)];
    end
  end

  okn_ram_1r1w #(
      .WIDTH(AWID_W),
      .DEPTH(NUM_CMD_TAGS)
  ) u_awid_ram (
      .clk    (clk),
      .wr_en  (awid_write_q),
      .wr_addr(awid_write_tag_q[TAG_IDX_W-1:0]),
      .wr_data(awid_write_q_value),
      .rd_en  (post_valid),
      .rd_addr(post_tag[TAG_IDX_W-1:0]),
      .rd_data(awid_rdata)
  );

  // POST PIPELINE
  post_state_e                   post_q;
  cmd_tag_t                      p_tag_q;
  slot_t                         p_slot_q;
  logic                          p_to_host_q;
  xfer_len_t                     p_xfer_q;
  xfer_len_t                     p_offset_q;
  chunk_bytes_t                  p_len_q;
  logic                          p_quiesce_q;  // quiesce seen during the post
  logic         [     SUM_W-1:0] p_end_q;
  logic                          p_fields_ok_q;
  logic                          p_owned_q;
  logic                          p_free_found_q;
  logic         [TASK_IDX_W-1:0] p_free_idx_q;
  logic                          p_pos_hit_q;
  awid_t                         p_awid_q;
  logic         [           1:0] p_sent_q;
  logic         [           1:0] p_recv_q;
  logic         [          63:0] p_prp1_q;
  logic         [          63:0] p_prp2_q;
  logic         [     SUM_W-1:0] p_span_q;
  logic                          p_prp1_bad_q;
  logic                          p_prp_bad_q;

  logic                          sqe_owner_s1_q;
  logic                          sqe_owner_s2_q;
  logic                          post_finish;
  logic                          post_skip;
  fw_task_t                      post_task;

  // Lowest free entry and a matching list position, found from flops
  logic                          free_found;
  logic         [TASK_IDX_W-1:0] free_idx;
  logic                          tag_live;

  always_comb begin
    free_found = 1'b0;
    free_idx   = '0;
    for (int e = NUM_TASKS - 1; e >= 0; e--) begin
      if (!busy_q[e]) begin
        free_found = 1'b1;
        free_idx   = TASK_IDX_W'(e);
      end
    end
    tag_live = 1'b0;
    for (int e = 0; e < NUM_TASKS; e++) begin
      if (live[e] && (entry_q[e].tag == p_tag_q)) tag_live = 1'b1;
    end
  end

  // LIST POSITIONS
  logic      [NUM_POSITIONS-1:0] pos_valid_q;
  position_t [NUM_POSITIONS-1:0] pos_q;
  logic      [    POS_IDX_W-1:0] pos_next_q;
  logic                          pos_hit;
  logic                          pos_tag_hit;
  logic      [    POS_IDX_W-1:0] pos_tag_idx;
  logic      [    POS_IDX_W-1:0] p_pos_slot_q;  // entry the position is written to
  chunk_t                        p_chunk;

  assign p_chunk = chunk_t'(p_offset_q >> PAGE_SHIFT);

  // A tag has at most one position, so a reload overwrites the entry of its tag.
  always_comb begin
    pos_tag_hit = 1'b0;
    pos_tag_idx = '0;
    for (int p = 0; p < NUM_POSITIONS; p++) begin
      if (pos_valid_q[p] && (pos_q[p].tag == p_tag_q)) begin
        pos_tag_hit = 1'b1;
        pos_tag_idx = POS_IDX_W'(p);
      end
    end
    pos_hit = pos_tag_hit && (pos_q[pos_tag_idx].xfer == p_xfer_q) &&
        (p_chunk > pos_q[pos_tag_idx].chunk);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_q      <= POST_IDLE;
      p_quiesce_q <= 1'b0;
      p_sent_q    <= '0;
      p_recv_q    <= '0;
    end else begin
      if (post_q == POST_IDLE) begin
        p_quiesce_q <= ctrl_all_quiesce;
      end else if (ctrl_all_quiesce) begin
        p_quiesce_q <= 1'b1;
      end

      case (post_q)
        POST_IDLE: begin
          if (post_valid) post_q <= POST_CHECK;
        end
        POST_CHECK: post_q <= POST_DECIDE;
        POST_DECIDE: begin
          if (post_answer_valid) post_q <= POST_IDLE;
          else post_q <= POST_SQE;
          p_sent_q <= '0;
          p_recv_q <= '0;
        end
        POST_SQE: begin
          if (sqe_req_valid) begin
            p_sent_q <= p_sent_q + 1'b1;
            if (p_sent_q == SQE_DWORDS) post_q <= POST_WAIT;
          end
        end
        POST_WAIT: begin
          if (sqe_rsp_valid && sqe_owner_s2_q && (p_recv_q == SQE_DWORDS)) post_q <= POST_PRP;
        end
        POST_PRP:   post_q <= POST_ALIGN;
        POST_ALIGN: post_q <= POST_ENTER;
        POST_ENTER: post_q <= POST_IDLE;
        default:    post_q <= POST_IDLE;
      endcase

      if (sqe_rsp_valid && sqe_owner_s2_q) p_recv_q <= p_recv_q + 1'b1;
    end
  end

  // Post fields, checks and the SQE's PRPs
  always_ff @(posedge clk) begin
    if ((post_q == POST_IDLE) && post_valid) begin
      p_tag_q     <= post_tag;
      p_slot_q    <= post_slot;
      p_to_host_q <= post_to_host;
      p_xfer_q    <= reg_task_xfer;
      p_offset_q  <= reg_task_offset;
      p_len_q     <= reg_task_len;
    end
    if (post_q == POST_CHECK) begin
      p_end_q <= SUM_W'(p_offset_q) + SUM_W'(p_len_q);
      p_fields_ok_q  <= (p_len_q != '0) && (p_len_q <= chunk_bytes_t'(CHUNK_BYTES)) &&
          (p_len_q[1:0] == 2'b00) && (p_offset_q[PAGE_SHIFT-1:0] == '0) &&
          (SUM_W'(p_xfer_q) <= MDTS_LIMIT) && !tag_live;
      p_owned_q <= held_q[p_slot_q] && !slot_in_task[p_slot_q];
      p_free_found_q <= free_found;
      p_free_idx_q <= free_idx;
      p_pos_hit_q <= pos_hit;
      p_pos_slot_q <= pos_tag_hit ? pos_tag_idx : pos_next_q;
      p_awid_q <= awid_rdata;
    end
    if (sqe_rsp_valid && sqe_owner_s2_q) begin
      case (p_recv_q)
        2'd0: p_prp1_q[31:0] <= sqe_rsp_data;
        2'd1: p_prp1_q[63:32] <= sqe_rsp_data;
        2'd2: p_prp2_q[31:0] <= sqe_rsp_data;
        default: p_prp2_q[63:32] <= sqe_rsp_data;
      endcase
    end
    if (post_q == POST_PRP) begin
      p_span_q     <= SUM_W'(p_prp1_q[PAGE_SHIFT-1:0]) + SUM_W'(p_xfer_q);
      p_prp1_bad_q <= p_prp1_q[1:0] != 2'b00;
    end
    if (post_q == POST_ALIGN) begin
      p_prp_bad_q <= p_prp1_bad_q ||
          ((p_span_q > ONE_PAGE) && (p_span_q <= TWO_PAGES) && (p_prp2_q[PAGE_SHIFT-1:0] != '0)) ||
          ((p_span_q > TWO_PAGES) && (p_prp2_q[2:0] != 3'b000));
    end
  end

  // The refusal is decided from flops, one compare after the checks.
  logic decide_refuse;

  assign decide_refuse = !p_fields_ok_q || !p_owned_q || !p_free_found_q ||
      (p_end_q > SUM_W'(p_xfer_q));

  // SQE requests go out in cycles the WIN_DATA read leaves free, and answers come back two
  // cycles later in order.
  assign sqe_req_valid = (post_q == POST_SQE) && sqe_port_free;
  assign sqe_req_dword = SQE_PRP1_LO + 4'(p_sent_q);
  assign sqe_req_tag_next = ((post_q == POST_IDLE) && post_valid) ? post_tag : p_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sqe_owner_s1_q <= 1'b0;
      sqe_owner_s2_q <= 1'b0;
    end else begin
      sqe_owner_s1_q <= sqe_req_valid;
      sqe_owner_s2_q <= sqe_owner_s1_q;
    end
  end

  // The post ends by writing its entry, which goes on to okn_prp unless the PRPs are bad or a
  // controller reset has started.
  assign post_skip = p_prp_bad_q || p_quiesce_q;
  assign post_finish = (post_q == POST_ENTER);

  assign post_answer_valid = ((post_q == POST_DECIDE) && decide_refuse) || post_finish;
  assign post_refused = (post_q == POST_DECIDE) && decide_refuse;

  always_comb begin
    post_task.tag        = p_tag_q;
    post_task.dir        = p_to_host_q ? DIR_TO_HOST : DIR_TO_DEV;
    post_task.xfer_len   = p_xfer_q;
    post_task.task_end   = xfer_len_t'(p_end_q);
    post_task.prp1       = p_prp1_q;
    post_task.prp2       = p_prp2_q;
    post_task.awid       = p_awid_q;
    post_task.prp_reload = !p_pos_hit_q;
    post_task.chunk      = p_chunk;
    post_task.slot       = p_slot_q;
    post_task.bytes      = p_len_q;
  end

  always_ff @(posedge clk) begin
    if (post_finish) task_q[p_free_idx_q] <= post_task;
  end

  // PREP AND DISPATCH REGISTERS
  // Each register takes the next entry in its state round the table, after the one it loaded
  // last, and holds it until its handshake. Discarded entries are not live, so they are never
  // loaded. The clear drops both registers and wins over a handshake in its own cycle.
  logic                  prep_valid_q;
  logic [TASK_IDX_W-1:0] prep_idx_q;
  logic [TASK_IDX_W-1:0] prep_start_q;
  logic [ NUM_TASKS-1:0] prep_entries;
  logic [TASK_IDX_W-1:0] prep_idx;
  logic                  prep_fire;
  logic                  run_valid_q;
  logic [TASK_IDX_W-1:0] run_idx_q;
  logic [TASK_IDX_W-1:0] run_start_q;
  logic [ NUM_TASKS-1:0] run_entries;
  logic [TASK_IDX_W-1:0] run_idx;
  logic                  run_fire;
  logic [ NUM_TASKS-1:0] window_hit;

  function automatic logic [TASK_IDX_W-1:0] first_from(input logic [NUM_TASKS-1:0] set,
                                                       input logic [TASK_IDX_W-1:0] start);
    logic [TASK_IDX_W-1:0] index;
    index = '0;
    for (int k = NUM_TASKS - 1; k >= 0; k--) begin
      if (set[start+TASK_IDX_W'(k)]) index = start + TASK_IDX_W'(k);
    end
    return index;
  endfunction

  always_comb begin
    for (int e = 0; e < NUM_TASKS; e++) begin
      prep_entries[e] = live[e] && !entry_q[e].done && (entry_q[e].state == TASK_PREP);
      run_entries[e] = live[e] && (entry_q[e].state == TASK_READY);
      window_hit[e]   = prp_mbx_window_valid && live[e] && (entry_q[e].state == TASK_WAIT) &&
          (entry_q[e].tag == prp_mbx_window_tag);
    end
  end

  assign prep_idx  = first_from(prep_entries, prep_start_q);
  assign run_idx   = first_from(run_entries, run_start_q);
  assign prep_fire = mbx_prp_task_valid && prp_mbx_task_ready;
  assign run_fire  = mbx_all_task_valid && all_mbx_task_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_valid_q <= 1'b0;
      prep_idx_q   <= '0;
      prep_start_q <= '0;
      run_valid_q  <= 1'b0;
      run_idx_q    <= '0;
      run_start_q  <= '0;
    end else if (ctrl_all_clear) begin
      prep_valid_q <= 1'b0;
      run_valid_q  <= 1'b0;
    end else begin
      if (prep_fire) begin
        prep_valid_q <= 1'b0;
      end else if (!prep_valid_q && (prep_entries != '0) && !ctrl_all_quiesce) begin
        prep_valid_q <= 1'b1;
        prep_idx_q   <= prep_idx;
        prep_start_q <= prep_idx + 1'b1;
      end
      if (run_fire) begin
        run_valid_q <= 1'b0;
      end else if (!run_valid_q && (run_entries != '0) && !ctrl_all_quiesce) begin
        run_valid_q <= 1'b1;
        run_idx_q   <= run_idx;
        run_start_q <= run_idx + 1'b1;
      end
    end
  end

  // okn_prp ignores a task offered in the clear cycle, so the clear is kept off this output.
  assign mbx_prp_task_valid = prep_valid_q;
  assign mbx_prp_task       = task_q[prep_idx_q];
  assign mbx_all_task_valid = run_valid_q && !ctrl_all_clear;
  assign mbx_all_task       = task_q[run_idx_q];

  // List positions are written when a task's entry is written and forgotten by a completion post
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_valid_q <= '0;
      pos_next_q  <= '0;
    end else if (ctrl_all_clear) begin
      pos_valid_q <= '0;
      pos_next_q  <= '0;
    end else begin
      for (int p = 0; p < NUM_POSITIONS; p++) begin
        if (cpl_check_valid && !cpl_tag_in_task && pos_valid_q[p] &&
            (pos_q[p].tag == cpl_check_tag)) begin
          pos_valid_q[p] <= 1'b0;
        end
      end
      if (post_finish && !post_skip) begin
        pos_valid_q[p_pos_slot_q] <= 1'b1;
        if (!p_pos_hit_q && (p_pos_slot_q == pos_next_q)) pos_next_q <= pos_next_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (post_finish && !post_skip) begin
      pos_q[p_pos_slot_q].tag   <= p_tag_q;
      pos_q[p_pos_slot_q].xfer  <= p_xfer_q;
      pos_q[p_pos_slot_q].chunk <= p_chunk;
    end
  end

  // TASK TABLE UPDATES
  // The done, a data write request and a B response can all reach one entry in one cycle and
  // are applied together.
  task_result_e                  done_result;
  logic                          event_load;
  logic                          event_fire;
  logic                          event_valid_q;
  logic         [TASK_IDX_W-1:0] event_idx_q;
  logic         [ NUM_TASKS-1:0] write_add;
  logic         [ NUM_TASKS-1:0] write_sub;
  logic         [ NUM_TASKS-1:0] done_hit;

  always_comb begin
    for (int e = 0; e < NUM_TASKS; e++) begin
      write_add[e] = dm_mbx_aw_valid && live[e] && (entry_q[e].tag == dm_mbx_aw_tag);
      write_sub[e] = wr_mbx_data_rsp_valid && live[e] && (entry_q[e].tag == wr_mbx_data_rsp.tag)
          && (entry_q[e].writes != '0);
      done_hit[e] = dm_mbx_task_done_valid && live[e] && !entry_q[e].done &&
          (entry_q[e].state == TASK_RUN) && (entry_q[e].tag == dm_mbx_task_done.tag);
    end
  end

  always_comb begin
    done_result = RESULT_DONE;
    if (dm_mbx_task_done.status.sc == SC_DATA_XFER_ERROR) done_result = RESULT_XFER;
    else if (dm_mbx_task_done.status.sc == SC_INVALID_PRP_OFFSET) done_result = RESULT_PRP;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q    <= '0;
      discard_q <= '0;
      entry_q   <= '0;
    end else if (ctrl_all_clear) begin
      discard_q <= busy_q;
      for (int e = 0; e < NUM_TASKS; e++) begin
        entry_q[e].done   <= 1'b1;
        entry_q[e].result <= RESULT_DISCARD;
        entry_q[e].writes <= '0;
      end
      // a post that ends in the clear cycle writes a discarded entry
      if (post_finish) begin
        busy_q[p_free_idx_q]          <= 1'b1;
        discard_q[p_free_idx_q]       <= 1'b1;
        entry_q[p_free_idx_q].tag     <= p_tag_q;
        entry_q[p_free_idx_q].slot    <= p_slot_q;
        entry_q[p_free_idx_q].to_host <= p_to_host_q;
        entry_q[p_free_idx_q].state   <= TASK_PREP;
      end
    end else begin
      for (int e = 0; e < NUM_TASKS; e++) begin
        if (write_add[e] != write_sub[e]) begin
          entry_q[e].writes <= write_add[e] ? entry_q[e].writes + 1'b1 : entry_q[e].writes - 1'b1;
        end
        if (write_sub[e] && wr_mbx_data_rsp.resp[1] && !wr_mbx_data_rsp.discard &&
            (entry_q[e].result == RESULT_DONE)) begin
          entry_q[e].result <= RESULT_XFER;
        end
        // A failed B in the cycle of the done counts as having come first.
        if (done_hit[e]) begin
          entry_q[e].done <= 1'b1;
          if (entry_q[e].result == RESULT_DONE) begin
            entry_q[e].result <= (write_sub[e] && wr_mbx_data_rsp.resp[1] &&
                                  !wr_mbx_data_rsp.discard) ? RESULT_XFER : done_result;
          end
        end
        if (window_hit[e]) entry_q[e].state <= TASK_READY;
      end
      if (prep_fire) entry_q[prep_idx_q].state <= TASK_WAIT;
      if (run_fire) entry_q[run_idx_q].state <= TASK_RUN;
      if (event_fire) begin
        busy_q[event_idx_q]    <= 1'b0;
        discard_q[event_idx_q] <= 1'b0;
      end
      if (post_finish) begin
        busy_q[p_free_idx_q] <= 1'b1;
        discard_q[p_free_idx_q] <= p_quiesce_q;
        entry_q[p_free_idx_q].tag <= p_tag_q;
        entry_q[p_free_idx_q].slot <= p_slot_q;
        entry_q[p_free_idx_q].to_host <= p_to_host_q;
        entry_q[p_free_idx_q].state <= TASK_PREP;
        entry_q[p_free_idx_q].writes <= '0;
        if (p_quiesce_q) begin
          entry_q[p_free_idx_q].done   <= 1'b1;
          entry_q[p_free_idx_q].result <= RESULT_DISCARD;
        end else if (p_prp_bad_q) begin
          entry_q[p_free_idx_q].done   <= 1'b1;
          entry_q[p_free_idx_q].result <= RESULT_PRP;
        end else begin
          entry_q[p_free_idx_q].done   <= 1'b0;
          entry_q[p_free_idx_q].result <= RESULT_DONE;
        end
      end
    end
  end

  // TASK DONE EVENTS
  // The lowest ready entry is picked. The entry already in the event register stays busy until
  // the FIFO takes it, so it is kept out of the pick.
  logic      [ NUM_TASKS-1:0] pick_entries;
  logic      [TASK_IDX_W-1:0] pick_idx;
  fw_event_t                  event_q;

  always_comb begin
    for (int e = 0; e < NUM_TASKS; e++) begin
      pick_entries[e] = busy_q[e] && entry_q[e].done && (entry_q[e].writes == '0);
    end
    if (event_valid_q) pick_entries[event_idx_q] = 1'b0;
    pick_idx = '0;
    for (int e = NUM_TASKS - 1; e >= 0; e--) begin
      if (pick_entries[e]) pick_idx = TASK_IDX_W'(e);
    end
  end

  assign event_fire = event_valid_q && task_event_ready;
  assign event_load = (!event_valid_q || event_fire) && !ctrl_all_quiesce && (pick_entries != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_q <= 1'b0;
      event_idx_q   <= '0;
      event_q       <= '0;
    end else if (ctrl_all_clear) begin
      event_valid_q <= 1'b0;
    end else begin
      if (event_fire || event_load) event_valid_q <= event_load;
      if (event_load) begin
        event_idx_q <= pick_idx;
        event_q.kind <= EVT_TASK_DONE;
        event_q.data <= {
          6'd0,
          entry_q[pick_idx].result,
          entry_q[pick_idx].to_host,
          entry_q[pick_idx].slot,
          entry_q[pick_idx].tag
        };
      end
    end
  end

  assign task_event_valid = event_valid_q;
  assign task_event = event_q;

endmodule
