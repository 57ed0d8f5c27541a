// SQE fetch: ready lists, fetch reads, fetch tag trackers and half-SQE pairing.
module okn_sqe_fetch
  import okn_pkg::*;
#(
    parameter int unsigned NUM_QUEUES     = 129,
    parameter int unsigned NUM_CMD_TAGS   = 1024,
    parameter int unsigned NUM_FETCH_TAGS = 64
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         ctrl_all_quiesce,
    input  logic         ctrl_all_clear,
    input  logic         ctrl_all_qcfg_valid,
    input  queue_cfg_t   ctrl_all_qcfg,
    input  logic         arb_fetch_admit_valid,
    input  admit_t       arb_fetch_admit,
    output logic         fetch_arb_fetched_valid,
    output fetched_t     fetch_arb_fetched,
    output logic         fetch_rd_req_valid,
    input  logic         rd_fetch_req_ready,
    output rd_req_t      fetch_rd_req,
    input  logic         rd_fetch_rsp_valid,
    output logic         fetch_rd_rsp_ready,
    input  rd_rsp_t      rd_fetch_rsp,
    output logic         fetch_parse_sqe_valid,
    output fetched_sqe_t fetch_parse_sqe,
    input  logic         parse_fetch_done_valid,
    input  fetch_tag_t   parse_fetch_done,
    input  logic         cpl_all_release_valid,
    input  tag_release_t cpl_all_release,
    output logic         fetch_ctrl_fatal
);

  localparam int unsigned QIDX_W = $clog2(NUM_QUEUES);
  localparam int unsigned FIDX_W = $clog2(NUM_FETCH_TAGS);
  localparam int unsigned FCOUNT_W = $clog2(NUM_FETCH_TAGS + 1);
  localparam int unsigned LIMIT_W = 4;
  localparam int unsigned PENDING_W = 5;
  localparam int unsigned BEAT_W = 4;
  localparam int unsigned ENTRY_W = 3;
  localparam int unsigned PAGE_ENTRY_W = 6;  // 64 entries of 64 bytes per page
  localparam int unsigned BASE_HI_W = PAGE_NUM_W - PAGE_ENTRY_W;
  localparam int unsigned BASE_SPLIT_W = BASE_HI_W / 2;
  localparam int unsigned BASE_TOP_W = BASE_HI_W - BASE_SPLIT_W;
  localparam int unsigned BASE_RAM_W = 2 * BASE_HI_W;
  localparam int unsigned ENTRY_SHIFT = 6;

  typedef logic [QIDX_W-1:0] qidx_t;
  typedef logic [FIDX_W-1:0] fidx_t;
  typedef logic [FCOUNT_W-1:0] fcount_t;
  typedef logic [LIMIT_W-1:0] limit_t;
  typedef logic [PENDING_W-1:0] pending_t;
  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [BASE_HI_W-1:0] base_hi_t;
  typedef logic [PAGE_ENTRY_W-1:0] base_low_t;
  typedef logic [PAGE_ENTRY_W:0] page_low_t;

  typedef enum logic [1:0] {
    CLASS_ADMIN  = 2'd0,
    CLASS_URGENT = 2'd1,
    CLASS_NORMAL = 2'd2
  } fetch_class_e;

  // PER-QUEUE STATE
  qptr_t queue_size_q[NUM_QUEUES];
  qptr_t fetch_ptr_q[NUM_QUEUES];
  limit_t fetch_limit_q[NUM_QUEUES];  // min(8, ring end)
  limit_t page_limit_q[NUM_QUEUES];  // min(8, page end)
  pending_t pending_q[NUM_QUEUES];
  base_low_t base_low_q[NUM_QUEUES];  // page number bits below the RAM word
  logic [NUM_QUEUES-1:0] reserved_q;  // enabled admin or urgent SQ
  logic [NUM_QUEUES-1:0] queued_q;
  logic [NUM_QUEUES-1:0] busy_q;
  fcount_t reserved_count_q;
  fcount_t normal_busy_q;
  logic admin_ready_q;

  // FETCH TAG TRACKERS
  logic [NUM_FETCH_TAGS-1:0] tag_busy_q;
  qid_t tracker_qid_q[NUM_FETCH_TAGS];
  qptr_t tracker_start_q[NUM_FETCH_TAGS];
  entry_t tracker_last_q[NUM_FETCH_TAGS];
  fetch_class_e tracker_class_q[NUM_FETCH_TAGS];
  beat_t tracker_beat_q[NUM_FETCH_TAGS];
  logic [NUM_FETCH_TAGS-1:0] tracker_error_q;
  logic [NUM_FETCH_TAGS-1:0] tracker_discard_q;

  // QUEUE CONFIGURATION
  logic cfg_create;
  logic cfg_delete;
  qidx_t cfg_idx;
  logic cfg_reserved;
  limit_t cfg_limit;
  logic cfg_valid_s1;
  qidx_t cfg_idx_s1;
  base_hi_t cfg_base_s1;
  logic cfg_valid_s2;
  qidx_t cfg_idx_s2;
  base_hi_t cfg_base_s2;
  logic [BASE_SPLIT_W:0] cfg_base_low_inc_s2;
  logic [BASE_TOP_W-1:0] cfg_base_high_inc;
  base_hi_t cfg_base_inc;

  assign cfg_create = ctrl_all_qcfg_valid && !ctrl_all_qcfg.is_cq
      && (ctrl_all_qcfg.op == QOP_CREATE);
  assign cfg_delete = ctrl_all_qcfg_valid && !ctrl_all_qcfg.is_cq
      && (ctrl_all_qcfg.op == QOP_DELETE);
  assign cfg_idx = qidx_t'(ctrl_all_qcfg.qid);
  // A ninth urgent I/O queue is demoted to high priority, as admission does, and keeps no tag.
  assign cfg_reserved = (ctrl_all_qcfg.qid == '0) || ((ctrl_all_qcfg.prio == PRIO_URGENT)
      && ((32'(reserved_count_q) - 32'(reserved_q[0])) < MAX_URGENT_QUEUES));
  assign cfg_limit = (ctrl_all_qcfg.size >= qptr_t'(MAX_FETCH_ENTRIES - 1)) ?
      limit_t'(MAX_FETCH_ENTRIES) : limit_t'(ctrl_all_qcfg.size) + 1'b1;

  // The RAM keeps the page number above its low six bits, and the same bits plus one, so the
  // fetch address needs only a select. The increment starts from a register and is split over
  // two cycles, so the base lands three cycles after CREATE, long before a doorbell of the new
  // queue can be admitted.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_valid_s1 <= 1'b0;
      cfg_valid_s2 <= 1'b0;
    end else begin
      cfg_valid_s1 <= cfg_create;
      cfg_valid_s2 <= cfg_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (cfg_create) begin
      cfg_idx_s1  <= cfg_idx;
      cfg_base_s1 <= ctrl_all_qcfg.base_page[PAGE_NUM_W-1:PAGE_ENTRY_W];
    end
    if (cfg_valid_s1) begin
      cfg_idx_s2          <= cfg_idx_s1;
      cfg_base_s2         <= cfg_base_s1;
      cfg_base_low_inc_s2 <= {1'b0, cfg_base_s1[BASE_SPLIT_W-1:0]} + 1'b1;
    end
  end

  assign cfg_base_high_inc = cfg_base_s2[BASE_HI_W-1-:BASE_TOP_W]
      + BASE_TOP_W'(cfg_base_low_inc_s2[BASE_SPLIT_W]);
  assign cfg_base_inc = {cfg_base_high_inc, cfg_base_low_inc_s2[BASE_SPLIT_W-1:0]};

  // Fields that other units keep, and the beat's last flag, which the beat count makes redundant.
  logic [QID_W+GROUP_W+VEC_W:0] cfg_fields_unused;
  logic                         rsp_last_unused;
  qid_t                         release_sqid_unused;

  assign cfg_fields_unused = {
    ctrl_all_qcfg.cqid, ctrl_all_qcfg.group, ctrl_all_qcfg.vector, ctrl_all_qcfg.ien
  };
  assign rsp_last_unused = rd_fetch_rsp.last;
  assign release_sqid_unused = cpl_all_release.sqid;

  // FETCH DONE AND REQUEUE
  // The tag is freed in the first stage, and the queue is released and requeued in the second.
  logic         done_valid_s1;
  fidx_t        done_tag_s1;
  logic         done_valid_s2;
  qid_t         done_qid_s2;
  fetch_class_e done_class_s2;
  qidx_t        done_idx;
  logic         requeue;
  logic         requeue_admin;
  logic         requeue_urgent;
  logic         requeue_normal;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_s1 <= 1'b0;
      done_valid_s2 <= 1'b0;
    end else if (ctrl_all_clear) begin
      done_valid_s1 <= 1'b0;
      done_valid_s2 <= 1'b0;
    end else begin
      done_valid_s1 <= parse_fetch_done_valid;
      done_valid_s2 <= done_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (parse_fetch_done_valid) begin
      done_tag_s1 <= fidx_t'(parse_fetch_done);
    end
    if (done_valid_s1) begin
      done_qid_s2   <= tracker_qid_q[done_tag_s1];
      done_class_s2 <= tracker_class_q[done_tag_s1];
    end
  end

  assign done_idx = qidx_t'(done_qid_s2);
  // A queue whose fetch ends with nothing pending is pushed by an admission in the same cycle
  // instead, so the requeue comes from registers alone.
  assign requeue = done_valid_s2 && (pending_q[done_idx] != '0);
  assign requeue_admin = requeue && (done_class_s2 == CLASS_ADMIN);
  assign requeue_urgent = requeue && (done_class_s2 == CLASS_URGENT);
  assign requeue_normal = requeue && (done_class_s2 == CLASS_NORMAL);

  // ADMISSION
  qidx_t                  admit_idx;
  logic  [NUM_QUEUES-1:0] admit_hit;
  logic  [NUM_QUEUES-1:0] admit_blocked;
  logic  [NUM_QUEUES-1:0] admit_open;
  logic  [NUM_QUEUES-1:0] admit_hit_urgent;
  logic  [NUM_QUEUES-1:0] admit_hit_normal;
  logic                   admit_push;
  logic                   admit_push_admin;
  logic                   admit_push_urgent;
  logic                   admit_push_normal;

  // The queue is decoded once and ANDed with flags from registers, to keep a select off the
  // port path.
  assign admit_idx = qidx_t'(arb_fetch_admit.qid);
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      admit_blocked[q] = queued_q[q] || (busy_q[q]
          && !(done_valid_s2 && (done_idx == QIDX_W'(q)) && (pending_q[q] == '0)));
      admit_hit[q] = arb_fetch_admit_valid && (admit_idx == QIDX_W'(q));
      admit_hit_urgent[q] = admit_hit[q] && !arb_fetch_admit.admin && arb_fetch_admit.urgent;
      admit_hit_normal[q] = admit_hit[q] && !arb_fetch_admit.admin && !arb_fetch_admit.urgent;
      admit_open[q] = (arb_fetch_admit.count != '0) && !admit_blocked[q];
    end
  end
  assign admit_push = ((admit_hit & ~admit_blocked) != '0) && (arb_fetch_admit.count != '0);
  assign admit_push_admin = admit_push && arb_fetch_admit.admin;
  assign admit_push_urgent = ((admit_hit_urgent & ~admit_blocked) != '0)
      && (arb_fetch_admit.count != '0);
  assign admit_push_normal = ((admit_hit_normal & ~admit_blocked) != '0)
      && (arb_fetch_admit.count != '0);

  // READY LISTS
  logic urgent_head_valid;
  qid_t urgent_head_qid;
  logic normal_head_valid;
  qid_t normal_head_qid;
  logic urgent_pop;
  logic normal_pop;

  okn_fetch_queue_list #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_urgent_list (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (ctrl_all_clear),
      .first_valid (admit_push_urgent),
      .first_qid   (arb_fetch_admit.qid),
      .second_valid(requeue_urgent),
      .second_qid  (done_qid_s2),
      .head_valid  (urgent_head_valid),
      .head_qid    (urgent_head_qid),
      .pop         (urgent_pop)
  );

  okn_fetch_queue_list #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_normal_list (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (ctrl_all_clear),
      .first_valid (admit_push_normal),
      .first_qid   (arb_fetch_admit.qid),
      .second_valid(requeue_normal),
      .second_qid  (done_qid_s2),
      .head_valid  (normal_head_valid),
      .head_qid    (normal_head_qid),
      .pop         (normal_pop)
  );

  // ISSUE
  logic         req_valid_s1;
  qid_t         req_qid_s1;
  qptr_t        req_index_s1;
  limit_t       req_count_s1;
  limit_t       req_rest_s1;  // entries of the second read of a split fetch
  fidx_t        req_tag_s1;
  logic         issue_slot_free;
  logic         issue_ready;
  logic         tag_free_found;
  fidx_t        tag_free_idx;
  logic         normal_room;
  logic         issue;
  fetch_class_e issue_class;
  qid_t         issue_qid;
  qidx_t        issue_idx;
  pending_t     issue_pending;
  limit_t       issue_limit;
  limit_t       issue_count;
  limit_t       issue_page_limit;
  limit_t       issue_first;

  always_comb begin
    tag_free_found = 1'b0;
    tag_free_idx   = '0;
    for (int t = NUM_FETCH_TAGS - 1; t >= 0; t--) begin
      if (!tag_busy_q[t]) begin
        tag_free_found = 1'b1;
        tag_free_idx   = fidx_t'(t);
      end
    end
  end

  // Admin and urgent queues each keep one tag back, so normal queues stop short of them.
  assign normal_room = (normal_busy_q + reserved_count_q) < fcount_t'(NUM_FETCH_TAGS);
  assign issue_slot_free = !req_valid_s1 || (rd_fetch_req_ready && (req_rest_s1 == '0));

  // The queue and class are chosen from registered state alone. The read ready and quiesce
  // only gate the issue, so they reach the enables through a few gates.
  always_comb begin
    issue_ready = 1'b0;
    issue_class = CLASS_NORMAL;
    issue_qid   = normal_head_qid;
    if (admin_ready_q) begin
      issue_ready = 1'b1;
      issue_class = CLASS_ADMIN;
      issue_qid   = '0;
    end else if (urgent_head_valid) begin
      issue_ready = 1'b1;
      issue_class = CLASS_URGENT;
      issue_qid   = urgent_head_qid;
    end else if (normal_head_valid && normal_room) begin
      issue_ready = 1'b1;
    end
  end

  assign issue = issue_ready && tag_free_found && issue_slot_free && !ctrl_all_quiesce;

  assign issue_idx = qidx_t'(issue_qid);
  assign issue_pending = pending_q[issue_idx];
  assign issue_limit = fetch_limit_q[issue_idx];
  assign issue_count = (issue_pending < pending_t'(issue_limit)) ?
      limit_t'(issue_pending) : issue_limit;
  assign issue_page_limit = page_limit_q[issue_idx];
  assign issue_first = (issue_count < issue_page_limit) ? issue_count : issue_page_limit;
  assign urgent_pop = issue && (issue_class == CLASS_URGENT);
  assign normal_pop = issue && (issue_class == CLASS_NORMAL);

  // POINTER ADVANCE
  // The pending count, the tracker fields and the new pointer are written one cycle after the
  // issue, and the fetch limit two cycles after. The queue cannot issue again, and no beat of the
  // read can return, that soon.
  logic                          advance_valid_s1;
  qidx_t                         advance_idx_s1;
  fidx_t                         advance_tag_s1;
  fetch_class_e                  advance_class_s1;
  qptr_t                         advance_ptr_s1;
  limit_t                        advance_count_s1;
  logic                          advance_valid_s2;
  qidx_t                         advance_idx_s2;
  qptr_t                         advance_ptr_s2;
  logic         [      QPTR_W:0] advance_sum;
  qptr_t                         advance_next;
  qptr_t                         advance_ring_left;
  limit_t                        advance_ring_cap;
  limit_t                        advance_page_cap;
  logic         [PAGE_ENTRY_W:0] advance_page_left;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      advance_valid_s1 <= 1'b0;
      advance_valid_s2 <= 1'b0;
    end else if (ctrl_all_clear) begin
      advance_valid_s1 <= 1'b0;
      advance_valid_s2 <= 1'b0;
    end else begin
      advance_valid_s1 <= issue;
      advance_valid_s2 <= advance_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      advance_idx_s1   <= issue_idx;
      advance_tag_s1   <= tag_free_idx;
      advance_class_s1 <= issue_class;
      advance_ptr_s1   <= fetch_ptr_q[issue_idx];
      advance_count_s1 <= issue_count;
    end
    if (advance_valid_s1) begin
      advance_idx_s2 <= advance_idx_s1;
      advance_ptr_s2 <= advance_next;
    end
  end

  assign advance_sum = {1'b0, advance_ptr_s1} + (QPTR_W + 1)'(advance_count_s1);
  assign advance_next = (advance_sum > {1'b0, queue_size_q[advance_idx_s1]}) ? '0 : advance_sum[QPTR_W-1:0];

  assign advance_ring_left = queue_size_q[advance_idx_s2] - advance_ptr_s2;
  assign advance_ring_cap = (advance_ring_left >= qptr_t'(MAX_FETCH_ENTRIES - 1)) ?
      limit_t'(MAX_FETCH_ENTRIES) : limit_t'(advance_ring_left) + 1'b1;
  assign advance_page_left = (PAGE_ENTRY_W + 1)'(1 << PAGE_ENTRY_W) - (PAGE_ENTRY_W + 1)'(advance_ptr_s2[PAGE_ENTRY_W-1:0]);
  assign advance_page_cap = (advance_page_left >= (PAGE_ENTRY_W + 1)'(MAX_FETCH_ENTRIES)) ?
      limit_t'(MAX_FETCH_ENTRIES) : limit_t'(advance_page_left);

  // PER-QUEUE UPDATE
  // Decodes and the pending count less this cycle's fetch come from registers, so the admitted
  // count from the port passes one add and one select.
  logic     [NUM_QUEUES-1:0] advance_hit;
  logic     [NUM_QUEUES-1:0] issue_hit;
  logic     [NUM_QUEUES-1:0] done_hit;
  pending_t                  pending_left [NUM_QUEUES];
  pending_t                  pending_admit[NUM_QUEUES];

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      advance_hit[q]   = advance_valid_s1 && (advance_idx_s1 == QIDX_W'(q));
      issue_hit[q]     = (issue_idx == QIDX_W'(q));
      done_hit[q]      = (done_idx == QIDX_W'(q));
      pending_left[q]  = pending_q[q] - (advance_hit[q] ? pending_t'(advance_count_s1) : '0);
      pending_admit[q] = pending_left[q] + pending_t'(arb_fetch_admit.count);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        queue_size_q[q]  <= '0;
        fetch_ptr_q[q]   <= '0;
        fetch_limit_q[q] <= '0;
        page_limit_q[q]  <= '0;
        pending_q[q]     <= '0;
      end
      reserved_q       <= '0;
      queued_q         <= '0;
      busy_q           <= '0;
      reserved_count_q <= '0;
      admin_ready_q    <= 1'b0;
    end else if (ctrl_all_clear) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        queue_size_q[q]  <= '0;
        fetch_ptr_q[q]   <= '0;
        fetch_limit_q[q] <= '0;
        page_limit_q[q]  <= '0;
        pending_q[q]     <= '0;
      end
      reserved_q       <= '0;
      queued_q         <= '0;
      busy_q           <= '0;
      reserved_count_q <= '0;
      admin_ready_q    <= 1'b0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (cfg_create && (cfg_idx == QIDX_W'(q))) begin
          queue_size_q[q]  <= ctrl_all_qcfg.size;
          fetch_ptr_q[q]   <= '0;
          fetch_limit_q[q] <= cfg_limit;
          page_limit_q[q]  <= limit_t'(MAX_FETCH_ENTRIES);
          pending_q[q]     <= '0;
          reserved_q[q]    <= cfg_reserved;
        end else begin
          if (advance_valid_s1 && (advance_idx_s1 == QIDX_W'(q))) begin
            fetch_ptr_q[q] <= advance_next;
          end
          if (advance_valid_s2 && (advance_idx_s2 == QIDX_W'(q))) begin
            fetch_limit_q[q] <= advance_ring_cap;
            page_limit_q[q]  <= advance_page_cap;
          end
          if (admit_hit[q] || advance_hit[q]) begin
            pending_q[q] <= admit_hit[q] ? pending_admit[q] : pending_left[q];
          end
          if (cfg_delete && (cfg_idx == QIDX_W'(q))) begin
            reserved_q[q] <= 1'b0;
          end
        end
        if ((admit_hit[q] && admit_open[q]) || (requeue && done_hit[q])) begin
          queued_q[q] <= 1'b1;
        end else if (issue && issue_hit[q]) begin
          queued_q[q] <= 1'b0;
        end
        if (issue && issue_hit[q]) begin
          busy_q[q] <= 1'b1;
        end else if (done_valid_s2 && done_hit[q]) begin
          busy_q[q] <= 1'b0;
        end
      end

      if ((cfg_create && cfg_reserved && !reserved_q[cfg_idx])) begin
        reserved_count_q <= reserved_count_q + 1'b1;
      end else if ((cfg_create || cfg_delete) && !(cfg_create && cfg_reserved)
          && reserved_q[cfg_idx]) begin
        reserved_count_q <= reserved_count_q - 1'b1;
      end

      if (admit_push_admin || requeue_admin) begin
        admin_ready_q <= 1'b1;
      end else if (issue && (issue_class == CLASS_ADMIN)) begin
        admin_ready_q <= 1'b0;
      end
    end
  end

  // BASE ADDRESS
  logic      [BASE_RAM_W-1:0] base_rd_data;
  base_hi_t                   req_base;
  base_hi_t                   req_base_inc;
  page_low_t                  req_page_low_s1;  // low page bits with their carry
  page_low_t                  issue_page_low;
  page_num_t                  req_page;

  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (cfg_create && (cfg_idx == QIDX_W'(q))) begin
        base_low_q[q] <= ctrl_all_qcfg.base_page[PAGE_ENTRY_W-1:0];
      end
    end
  end

  assign issue_page_low = {1'b0, base_low_q[issue_idx]}
      + {1'b0, fetch_ptr_q[issue_idx][QPTR_W-1-:PAGE_ENTRY_W]};

  okn_ram_1r1w #(
      .WIDTH(BASE_RAM_W),
      .DEPTH(NUM_QUEUES)
  ) u_base_ram (
      .clk    (clk),
      .wr_en  (cfg_valid_s2),
      .wr_addr(cfg_idx_s2),
      .wr_data({cfg_base_s2, cfg_base_inc}),
      .rd_en  (issue),
      .rd_addr(issue_idx),
      .rd_data(base_rd_data)
  );

  // READ REQUEST
  // A fetch past the page end goes out as two reads on one tag, and so on one
  // ARID, because an AXI burst cannot cross 4 KB. The second starts at the page
  // end in the cycle after the first is accepted, and nothing issues between.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_s1 <= 1'b0;
      req_rest_s1  <= '0;
    end else if (ctrl_all_clear) begin
      req_valid_s1 <= 1'b0;
      req_rest_s1  <= '0;
    end else if (issue_slot_free) begin
      req_valid_s1 <= issue;
      req_rest_s1  <= issue ? issue_count - issue_first : '0;
    end else if (rd_fetch_req_ready) begin
      req_rest_s1 <= '0;
    end
  end

  // The second read of a split fetch starts on the next page, which never passes the ring end.
  always_ff @(posedge clk) begin
    if (issue) begin
      req_qid_s1      <= issue_qid;
      req_index_s1    <= fetch_ptr_q[issue_idx];
      req_page_low_s1 <= issue_page_low;
      req_count_s1    <= issue_first;
      req_tag_s1      <= tag_free_idx;
    end else if (req_valid_s1 && rd_fetch_req_ready && (req_rest_s1 != '0)) begin
      req_index_s1    <= req_index_s1 + qptr_t'(req_count_s1);
      req_page_low_s1 <= req_page_low_s1 + 1'b1;
      req_count_s1    <= req_rest_s1;
    end
  end

  assign req_base = base_rd_data[BASE_RAM_W-1-:BASE_HI_W];
  assign req_base_inc = base_rd_data[BASE_HI_W-1:0];
  assign req_page = {
    req_page_low_s1[PAGE_ENTRY_W] ? req_base_inc : req_base, req_page_low_s1[PAGE_ENTRY_W-1:0]
  };

  assign fetch_rd_req_valid = req_valid_s1;
  assign fetch_rd_req.addr = {req_page, req_index_s1[PAGE_ENTRY_W-1:0], ENTRY_SHIFT'(0)};
  assign fetch_rd_req.len = {(AXI_LEN_W - ENTRY_W - 1)'(0), entry_t'(req_count_s1 - 1'b1), 1'b1};
  assign fetch_rd_req.tag = rd_tag_t'(req_tag_s1);

  assign fetch_arb_fetched_valid = req_valid_s1 && rd_fetch_req_ready;
  assign fetch_arb_fetched.qid = req_qid_s1;
  assign fetch_arb_fetched.count = admit_cnt_t'(req_count_s1);

  // READ RETURN
  fidx_t  beat_idx;
  beat_t  beat_num;
  logic   beat_high;
  entry_t beat_entry;
  logic   beat_error;
  logic   beat_discard;

  assign fetch_rd_rsp_ready = 1'b1;
  assign beat_idx = fidx_t'(rd_fetch_rsp.tag);
  assign beat_num = tracker_beat_q[beat_idx];
  assign beat_high = beat_num[0];
  assign beat_entry = beat_num[BEAT_W-1:1];
  assign beat_error = rd_fetch_rsp.resp[1];
  assign beat_discard = rd_fetch_rsp.discard;

  // TRACKER UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_busy_q    <= '0;
      normal_busy_q <= '0;
      for (int t = 0; t < NUM_FETCH_TAGS; t++) begin
        tracker_beat_q[t] <= '0;
      end
      tracker_error_q   <= '0;
      tracker_discard_q <= '0;
    end else if (ctrl_all_clear) begin
      tag_busy_q    <= '0;
      normal_busy_q <= '0;
      for (int t = 0; t < NUM_FETCH_TAGS; t++) begin
        tracker_beat_q[t] <= '0;
      end
      tracker_error_q   <= '0;
      tracker_discard_q <= '0;
    end else begin
      for (int t = 0; t < NUM_FETCH_TAGS; t++) begin
        if (issue && (tag_free_idx == FIDX_W'(t))) begin
          tag_busy_q[t]    <= 1'b1;
          tracker_beat_q[t]    <= '0;
          tracker_error_q[t]   <= 1'b0;
          tracker_discard_q[t] <= 1'b0;
        end else begin
          if (done_valid_s1 && (done_tag_s1 == FIDX_W'(t))) begin
            tag_busy_q[t] <= 1'b0;
          end
          if (rd_fetch_rsp_valid && (beat_idx == FIDX_W'(t))) begin
            tracker_beat_q[t] <= tracker_beat_q[t] + 1'b1;
            if (beat_error) begin
              tracker_error_q[t] <= 1'b1;
            end
            if (beat_discard) begin
              tracker_discard_q[t] <= 1'b1;
            end
          end
        end
      end

      if ((issue && (issue_class == CLASS_NORMAL))
          != (done_valid_s2 && (done_class_s2 == CLASS_NORMAL))) begin
        normal_busy_q <= (issue && (issue_class == CLASS_NORMAL)) ?
            normal_busy_q + 1'b1 : normal_busy_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance_valid_s1) begin
      tracker_qid_q[advance_tag_s1]   <= qid_t'(advance_idx_s1);
      tracker_start_q[advance_tag_s1] <= advance_ptr_s1;
      tracker_last_q[advance_tag_s1]  <= entry_t'(advance_count_s1 - 1'b1);
      tracker_class_q[advance_tag_s1] <= advance_class_s1;
    end
  end

  // HALF-SQE PAIRING
  logic                    pair_valid_s1;
  logic   [AXI_DATA_W-1:0] pair_high_s1;
  entry_t                  pair_entry_s1;
  fidx_t                   pair_tag_s1;
  qid_t                    pair_qid;
  qptr_t                   pair_start;
  logic                    pair_last;
  logic                    pair_error;
  logic                    pair_discard;
  logic   [AXI_DATA_W-1:0] half_rd_data;
  logic                    pair_good;

  okn_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(NUM_FETCH_TAGS)
  ) u_half_ram (
      .clk    (clk),
      .wr_en  (rd_fetch_rsp_valid && !beat_high),
      .wr_addr(beat_idx),
      .wr_data(rd_fetch_rsp.data),
      .rd_en  (rd_fetch_rsp_valid),
      .rd_addr(beat_idx),
      .rd_data(half_rd_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid_s1 <= 1'b0;
    end else if (ctrl_all_clear) begin
      pair_valid_s1 <= 1'b0;
    end else begin
      pair_valid_s1 <= rd_fetch_rsp_valid && beat_high;
    end
  end

  // Every beat is read and held, so the beat count only selects the valid bit and the write.
  // The tracker is looked up a cycle later from the held tag, when its error and discard flags
  // already include the second beat's.
  always_ff @(posedge clk) begin
    if (rd_fetch_rsp_valid) begin
      pair_high_s1  <= rd_fetch_rsp.data;
      pair_entry_s1 <= beat_entry;
      pair_tag_s1   <= beat_idx;
    end
  end

  assign pair_qid     = tracker_qid_q[pair_tag_s1];
  assign pair_start   = tracker_start_q[pair_tag_s1];
  assign pair_last    = (pair_entry_s1 == tracker_last_q[pair_tag_s1]);
  assign pair_error   = tracker_error_q[pair_tag_s1];
  assign pair_discard = tracker_discard_q[pair_tag_s1];

  // COMMAND TAGS
  cmd_tag_t tag_pop;

  // Read only by the bound checker, which asserts the list never runs dry.
  /* verilator lint_off UNUSEDSIGNAL */
  logic     tag_available;
  /* verilator lint_on UNUSEDSIGNAL */

  // Entries that parse will drop take no command tag.
  assign pair_good = pair_valid_s1 && !pair_error && !pair_discard;

  okn_cmd_tag_free_list #(
      .NUM_CMD_TAGS(NUM_CMD_TAGS)
  ) u_free_list (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (ctrl_all_clear),
      .release_valid(cpl_all_release_valid),
      .release_tag  (cpl_all_release.tag),
      .pop          (pair_good),
      .pop_tag      (tag_pop),
      .available    (tag_available)
  );

  // SQE OUTPUT
  logic         sqe_valid_s2;
  fetched_sqe_t sqe_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sqe_valid_s2 <= 1'b0;
    end else if (ctrl_all_clear) begin
      sqe_valid_s2 <= 1'b0;
    end else begin
      sqe_valid_s2 <= pair_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (pair_valid_s1) begin
      sqe_s2.sqe       <= {pair_high_s1, half_rd_data};
      sqe_s2.qid       <= pair_qid;
      sqe_s2.sq_index  <= pair_start + qptr_t'(pair_entry_s1);
      sqe_s2.tag       <= pair_good ? tag_pop : '0;
      sqe_s2.fetch_tag <= fetch_tag_t'(pair_tag_s1);
      sqe_s2.last      <= pair_last;
      sqe_s2.error     <= pair_error;
      sqe_s2.discard   <= pair_discard;
    end
  end

  assign fetch_parse_sqe_valid = sqe_valid_s2;
  assign fetch_parse_sqe = sqe_s2;

  // FATAL
  logic fatal_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fatal_q <= 1'b0;
    end else begin
      fatal_q <= rd_fetch_rsp_valid && beat_error && !beat_discard;
    end
  end

  assign fetch_ctrl_fatal = fatal_q;

endmodule
