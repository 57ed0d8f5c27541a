// Queue configuration, doorbell checks, ring pointers and per-queue counts.
module okn_queue_state
  import okn_pkg::*;
#(
    parameter  int unsigned NUM_QUEUES  = 129,
    localparam int unsigned EVENT_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_clear,

    // CONFIGURATION AND DOORBELLS
    input  logic                        ctrl_all_qcfg_valid,
    // base page and vector belong to fetch and completion
    /* verilator lint_off UNUSEDSIGNAL */
    input  queue_cfg_t                  ctrl_all_qcfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        arb_state_db_valid,
    input  doorbell_t                   arb_state_db,
    output logic                        arb_mbx_event_valid,
    input  logic                        mbx_arb_event_ready,
    output fw_event_t                   arb_mbx_event,
    input  qptr_t                       arb_state_db_cq_tail,  // CQ tail when the doorbell came
    output qptr_t      [NUM_QUEUES-1:0] arb_cpl_cq_head,
    output logic       [          15:0] state_event_drops,

    // ADMISSION COMMIT
    input logic       arb_state_commit_valid,
    input qid_t       arb_state_commit_qid,
    input qid_t       arb_state_commit_cqid,
    input logic       arb_state_commit_io,
    input admit_cnt_t arb_state_commit_count,
    input admit_cnt_t arb_state_commit_own,

    // FETCH AND RELEASE
    input logic         fetch_arb_fetched_valid,
    input fetched_t     fetch_arb_fetched,
    input logic         cpl_all_release_valid,
    // the tag itself is the fetch unit's business
    /* verilator lint_off UNUSEDSIGNAL */
    input tag_release_t cpl_all_release,
    /* verilator lint_on UNUSEDSIGNAL */

    // IN-FLIGHT COUNTS
    input  qid_t               mbx_arb_stat_qid,
    output logic [CMD_TAG_W:0] arb_mbx_stat_inflight,
    output logic [CMD_TAG_W:0] arb_ctrl_inflight,

    // PER-QUEUE STATE FOR ELIGIBILITY
    output logic       [NUM_QUEUES-1:0] state_sq_enable,
    output logic       [NUM_QUEUES-1:0] state_sq_stop,
    output logic       [NUM_QUEUES-1:0] state_sq_reserved,
    output sq_prio_e   [NUM_QUEUES-1:0] state_sq_prio,
    output group_t     [NUM_QUEUES-1:0] state_sq_group,
    output qid_t       [NUM_QUEUES-1:0] state_sq_cqid,
    output admit_cnt_t [NUM_QUEUES-1:0] state_sq_avail,
    output logic       [NUM_QUEUES-1:0] state_sq_pending,    // entries rung and not admitted
    output admit_cnt_t [NUM_QUEUES-1:0] state_sq_unfetched,
    output admit_cnt_t [NUM_QUEUES-1:0] state_sq_own_used,
    output admit_cnt_t [NUM_QUEUES-1:0] state_cq_room,
    output logic       [NUM_QUEUES-1:0] state_cq_room_ok,

    // TAG POOL CHANGES
    output logic       state_pool_release,       // a tag returns to the shared pool
    output logic       state_pool_hold,          // a reserved queue was created
    output logic       state_pool_unhold,        // a reserved queue was deleted
    output admit_cnt_t state_pool_unhold_count,
    output logic       state_urgent_refused
);

  localparam int unsigned PTR_SUM_W = QPTR_W + 2;
  localparam int unsigned INFLIGHT_W = CMD_TAG_W + 1;
  localparam int unsigned QIDX_W = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;
  localparam admit_cnt_t ADMIT_MAX = admit_cnt_t'(MAX_FETCH_ENTRIES);
  localparam admit_cnt_t OWN_TAGS = admit_cnt_t'(8);
  localparam int unsigned URGENT_CNT_W = $clog2(MAX_URGENT_QUEUES + 1);

  // SUBMISSION QUEUES
  logic       [  NUM_QUEUES-1:0] sq_enable_q;
  logic       [  NUM_QUEUES-1:0] sq_stop_q;
  sq_prio_e   [  NUM_QUEUES-1:0] sq_prio_q;
  group_t     [  NUM_QUEUES-1:0] sq_group_q;
  qid_t       [  NUM_QUEUES-1:0] sq_cqid_q;
  qptr_t      [  NUM_QUEUES-1:0] sq_size_q;
  qptr_t      [  NUM_QUEUES-1:0] sq_tail_q;
  qptr_t      [  NUM_QUEUES-1:0] sq_admitted_q;
  qptr_t      [  NUM_QUEUES-1:0] sq_avail_q;  // rung and not yet admitted
  admit_cnt_t [  NUM_QUEUES-1:0] sq_unfetched_q;
  admit_cnt_t [  NUM_QUEUES-1:0] sq_own_used_q;
  logic       [  INFLIGHT_W-1:0] sq_inflight_q                                   [NUM_QUEUES];
  logic       [  NUM_QUEUES-1:0] sq_reserved;

  // COMPLETION QUEUES
  logic       [  NUM_QUEUES-1:0] cq_enable_q;
  qptr_t      [  NUM_QUEUES-1:0] cq_size_q;
  qptr_t      [  NUM_QUEUES-1:0] cq_head_q;
  qptr_t      [  NUM_QUEUES-1:0] cq_room_q;  // size less posted and owed entries

  logic       [URGENT_CNT_W-1:0] urgent_count_q;
  logic       [  INFLIGHT_W-1:0] inflight_total_q;
  logic       [  INFLIGHT_W-1:0] stat_inflight_q;
  logic       [            15:0] event_drops_q;

  // CONFIGURATION DECODE
  logic                          cfg_in_range;
  logic       [      QIDX_W-1:0] cfg_index;
  logic                          cfg_sq_create;
  logic                          cfg_sq_delete;
  logic                          cfg_sq_stop;
  logic                          cfg_sq_start;
  logic                          cfg_cq_create;
  logic                          cfg_cq_delete;
  logic                          cfg_urgent_ok;
  sq_prio_e                      cfg_prio;
  logic                          cfg_reserved;

  assign cfg_in_range = (ctrl_all_qcfg.qid < QID_W'(NUM_QUEUES));
  assign cfg_index = cfg_in_range ? QIDX_W'(ctrl_all_qcfg.qid) : '0;
  assign cfg_sq_create = ctrl_all_qcfg_valid && cfg_in_range && !ctrl_all_qcfg.is_cq &&
      (ctrl_all_qcfg.op == QOP_CREATE);
  assign cfg_sq_delete = ctrl_all_qcfg_valid && cfg_in_range && !ctrl_all_qcfg.is_cq &&
      (ctrl_all_qcfg.op == QOP_DELETE);
  assign cfg_sq_stop = ctrl_all_qcfg_valid && cfg_in_range && !ctrl_all_qcfg.is_cq &&
      (ctrl_all_qcfg.op == QOP_STOP);
  assign cfg_sq_start = ctrl_all_qcfg_valid && cfg_in_range && !ctrl_all_qcfg.is_cq &&
      (ctrl_all_qcfg.op == QOP_START);
  assign cfg_cq_create = ctrl_all_qcfg_valid && cfg_in_range && ctrl_all_qcfg.is_cq &&
      (ctrl_all_qcfg.op == QOP_CREATE);
  assign cfg_cq_delete = ctrl_all_qcfg_valid && cfg_in_range && ctrl_all_qcfg.is_cq &&
      (ctrl_all_qcfg.op == QOP_DELETE);

  // A ninth urgent queue is demoted to high priority so the reserved tags stay bounded.
  assign cfg_urgent_ok = (urgent_count_q < URGENT_CNT_W'(MAX_URGENT_QUEUES));
  always_comb begin
    cfg_prio = ctrl_all_qcfg.prio;
    if (ctrl_all_qcfg.qid == '0) begin
      cfg_prio = PRIO_URGENT;
    end else if ((ctrl_all_qcfg.prio == PRIO_URGENT) && !cfg_urgent_ok) begin
      cfg_prio = PRIO_HIGH;
    end
  end
  assign cfg_reserved = (cfg_prio == PRIO_URGENT);
  assign state_urgent_refused = cfg_sq_create && (ctrl_all_qcfg.qid != '0) &&
      (ctrl_all_qcfg.prio == PRIO_URGENT) && !cfg_urgent_ok;

  // Queue 0 is the admin queue, which holds its own tags like an urgent queue.
  always_comb begin
    for (int i = 0; i < NUM_QUEUES; i++) begin
      sq_reserved[i] = sq_enable_q[i] && (sq_prio_q[i] == PRIO_URGENT);
    end
  end

  // DOORBELL CHECK
  logic               db_in_range;
  logic  [QIDX_W-1:0] db_index;
  logic               db_enabled;
  qptr_t              db_size;
  qptr_t              db_head;
  qptr_t              db_tail;
  qptr_t              db_value;
  logic               db_value_fits;
  logic               db_in_posted;
  logic               db_register_error;
  logic               db_value_error;
  logic               db_sq_write;
  logic               db_cq_write;

  assign db_in_range = (arb_state_db.qid < QID_W'(NUM_QUEUES));
  assign db_index = db_in_range ? QIDX_W'(arb_state_db.qid) : '0;
  assign db_enabled = db_in_range &&
      (arb_state_db.is_cq ? cq_enable_q[db_index] : sq_enable_q[db_index]);
  assign db_size = arb_state_db.is_cq ? cq_size_q[db_index] : sq_size_q[db_index];
  assign db_head = cq_head_q[db_index];
  assign db_tail = arb_state_db_cq_tail;
  assign db_value = arb_state_db.value[QPTR_W-1:0];
  assign db_value_fits = (arb_state_db.value <= DB_VALUE_W'(db_size));

  // the posted region runs from the head forward to the tail, tail included
  always_comb begin
    if (db_head <= db_tail) begin
      db_in_posted = (db_value >= db_head) && (db_value <= db_tail);
    end else begin
      db_in_posted = (db_value >= db_head) || (db_value <= db_tail);
    end
  end

  assign db_register_error = arb_state_db_valid && !db_enabled;
  assign db_value_error = arb_state_db_valid && db_enabled &&
      (!db_value_fits || (arb_state_db.is_cq && !db_in_posted));
  assign db_sq_write = arb_state_db_valid && db_enabled && !arb_state_db.is_cq && db_value_fits;
  assign db_cq_write = arb_state_db_valid && db_enabled && arb_state_db.is_cq && db_value_fits &&
      db_in_posted;

  // EVENTS
  logic                                  event_push;
  logic                                  event_push_ready;
  fw_event_t                             event_data;
  // fill level is not needed, push_ready already tells when the FIFO is full
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [$clog2(EVENT_DEPTH+1)-1:0] event_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // events are pushed a cycle after the check, off the doorbell path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_push <= 1'b0;
      event_data <= '0;
    end else if (ctrl_all_clear) begin
      event_push <= 1'b0;
    end else begin
      event_push <= db_register_error || db_value_error;
      if (db_register_error || db_value_error) begin
        event_data                 <= '0;
        event_data.kind            <= db_register_error ? EVT_DB_REGISTER : EVT_DB_VALUE;
        event_data.data[QID_W-1:0] <= arb_state_db.qid;
        event_data.data[QID_W]     <= arb_state_db.is_cq;
      end
    end
  end

  okn_fifo #(
      .WIDTH($bits(fw_event_t)),
      .DEPTH(EVENT_DEPTH)
  ) u_event_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ctrl_all_clear),
      .push_valid(event_push),
      .push_ready(event_push_ready),
      .push_data (event_data),
      .pop_valid (arb_mbx_event_valid),
      .pop_ready (mbx_arb_event_ready),
      .pop_data  (arb_mbx_event),
      .count     (event_count)
  );

  // Events past the FIFO are dropped and counted because the doorbell path has no stall.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_drops_q <= '0;
    end else if (ctrl_all_clear) begin
      event_drops_q <= '0;
    end else if (event_push && !event_push_ready && (event_drops_q != '1)) begin
      event_drops_q <= event_drops_q + 1'b1;
    end
  end

  assign state_event_drops = event_drops_q;

  // RELEASE
  logic              release_valid_s1;
  logic [QIDX_W-1:0] release_index_s1;
  logic              release_to_own;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_s1 <= 1'b0;
      release_index_s1 <= '0;
    end else if (ctrl_all_clear) begin
      release_valid_s1 <= 1'b0;
    end else begin
      release_valid_s1 <= cpl_all_release_valid && (cpl_all_release.sqid < QID_W'(NUM_QUEUES));
      if (cpl_all_release_valid) begin
        release_index_s1 <= QIDX_W'(cpl_all_release.sqid);
      end
    end
  end

  assign release_to_own = release_valid_s1 && sq_reserved[release_index_s1] &&
      (sq_own_used_q[release_index_s1] != '0);
  assign state_pool_release = release_valid_s1 && !release_to_own;

  // COMMIT AND DOORBELL ARITHMETIC
  // Entries available and CQ room are kept as counts, so each write port needs one
  // shared adder instead of a ring subtraction per queue.
  logic  [QIDX_W-1:0] commit_sq_index;
  logic  [QIDX_W-1:0] commit_cq_index;
  qptr_t              commit_count;
  qptr_t              commit_sq_next;
  qptr_t              db_sq_delta;
  qptr_t              db_cq_delta;
  logic               commit_sq_with_db;
  logic               commit_cq_with_db;
  qptr_t              avail_db_next;
  qptr_t              avail_commit_next;
  qptr_t              room_db_next;
  qptr_t              room_commit_next;

  function automatic qptr_t ring_add(qptr_t base, admit_cnt_t count, qptr_t size);
    qptr_t                 sum;
    logic  [PTR_SUM_W-1:0] wrapped;
    sum = base + QPTR_W'(count);
    wrapped = PTR_SUM_W'(base) + PTR_SUM_W'(count) - PTR_SUM_W'(size) - 1'b1;
    return wrapped[PTR_SUM_W-1] ? sum : wrapped[QPTR_W-1:0];
  endfunction

  function automatic qptr_t ring_sub(qptr_t to_ptr, qptr_t from_ptr, qptr_t size);
    logic  [PTR_SUM_W-1:0] diff;
    qptr_t                 wrapped;
    diff = PTR_SUM_W'(to_ptr) - PTR_SUM_W'(from_ptr);
    wrapped = to_ptr + size + 1'b1 - from_ptr;
    return diff[PTR_SUM_W-1] ? wrapped : diff[QPTR_W-1:0];
  endfunction

  assign commit_sq_index = QIDX_W'(arb_state_commit_qid);
  assign commit_cq_index = QIDX_W'(arb_state_commit_cqid);
  assign commit_count = QPTR_W'(arb_state_commit_count);
  assign commit_sq_next = ring_add(
      sq_admitted_q[commit_sq_index], arb_state_commit_count, sq_size_q[commit_sq_index]
  );

  assign db_sq_delta = ring_sub(db_value, sq_tail_q[db_index], db_size);
  assign db_cq_delta = ring_sub(db_value, db_head, db_size);

  // The distance a doorbell moved its pointer is added one cycle later, so the
  // doorbell check and the count update each hold one adder. The SQ bypass below
  // keeps the new entries visible to eligibility in that cycle.
  logic                   db_sq_apply_s1;
  logic                   db_cq_apply_s1;
  logic  [    QIDX_W-1:0] db_index_s1;
  qptr_t                  db_delta_s1;
  logic  [NUM_QUEUES-1:0] db_sq_onehot_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      db_sq_apply_s1  <= 1'b0;
      db_cq_apply_s1  <= 1'b0;
      db_index_s1     <= '0;
      db_delta_s1     <= '0;
      db_sq_onehot_s1 <= '0;
    end else if (ctrl_all_clear) begin
      db_sq_apply_s1  <= 1'b0;
      db_cq_apply_s1  <= 1'b0;
      db_sq_onehot_s1 <= '0;
    end else begin
      db_sq_apply_s1 <= db_sq_write && (db_sq_delta != '0);
      db_cq_apply_s1 <= db_cq_write && (db_cq_delta != '0);
      for (int i = 0; i < NUM_QUEUES; i++) begin
        db_sq_onehot_s1[i] <= db_sq_write && (db_sq_delta != '0) && (db_index == QIDX_W'(i));
      end
      if (db_sq_write || db_cq_write) begin
        db_index_s1 <= db_index;
        db_delta_s1 <= arb_state_db.is_cq ? db_cq_delta : db_sq_delta;
      end
    end
  end

  assign commit_sq_with_db = arb_state_commit_valid && (commit_sq_index == db_index_s1);
  assign commit_cq_with_db = arb_state_commit_valid && arb_state_commit_io &&
      (commit_cq_index == db_index_s1);
  assign avail_db_next = sq_avail_q[db_index_s1] + db_delta_s1 -
      (commit_sq_with_db ? commit_count : '0);
  assign avail_commit_next = sq_avail_q[commit_sq_index] - commit_count;
  assign room_db_next = cq_room_q[db_index_s1] + db_delta_s1 -
      (commit_cq_with_db ? commit_count : '0);
  assign room_commit_next = cq_room_q[commit_cq_index] - commit_count;

  // SQ CONFIGURATION AND POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_enable_q <= '0;
      sq_stop_q   <= '0;
      for (int i = 0; i < NUM_QUEUES; i++) begin
        sq_prio_q[i]     <= PRIO_HIGH;
        sq_group_q[i]    <= '0;
        sq_cqid_q[i]     <= '0;
        sq_size_q[i]     <= '0;
        sq_tail_q[i]     <= '0;
        sq_admitted_q[i] <= '0;
        sq_avail_q[i]    <= '0;
      end
    end else if (ctrl_all_clear) begin
      sq_enable_q <= '0;
      sq_stop_q   <= '0;
      for (int i = 0; i < NUM_QUEUES; i++) begin
        sq_tail_q[i]     <= '0;
        sq_admitted_q[i] <= '0;
        sq_avail_q[i]    <= '0;
      end
    end else begin
      if (arb_state_commit_valid) begin
        sq_admitted_q[commit_sq_index] <= commit_sq_next;
        sq_avail_q[commit_sq_index]    <= avail_commit_next;
      end
      if (db_sq_write) begin
        sq_tail_q[db_index] <= db_value;
      end
      if (db_sq_apply_s1) begin
        sq_avail_q[db_index_s1] <= avail_db_next;
      end
      if (cfg_sq_stop) begin
        sq_stop_q[cfg_index] <= 1'b1;
      end
      if (cfg_sq_start) begin
        sq_stop_q[cfg_index] <= 1'b0;
      end
      if (cfg_sq_delete) begin
        sq_enable_q[cfg_index] <= 1'b0;
      end
      if (cfg_sq_create) begin
        sq_enable_q[cfg_index]   <= 1'b1;
        sq_stop_q[cfg_index]     <= 1'b0;
        sq_prio_q[cfg_index]     <= cfg_prio;
        sq_group_q[cfg_index]    <= (ctrl_all_qcfg.qid == '0) ? '0 : ctrl_all_qcfg.group;
        sq_cqid_q[cfg_index]     <= (ctrl_all_qcfg.qid == '0) ? '0 : ctrl_all_qcfg.cqid;
        sq_size_q[cfg_index]     <= ctrl_all_qcfg.size;
        sq_tail_q[cfg_index]     <= '0;
        sq_admitted_q[cfg_index] <= '0;
        sq_avail_q[cfg_index]    <= '0;
      end
    end
  end

  // URGENT QUEUE COUNT
  logic urgent_create;
  logic urgent_delete;

  assign urgent_create = cfg_sq_create && (ctrl_all_qcfg.qid != '0) && cfg_reserved;
  assign urgent_delete = cfg_sq_delete && (ctrl_all_qcfg.qid != '0) && sq_reserved[cfg_index];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      urgent_count_q <= '0;
    end else if (ctrl_all_clear) begin
      urgent_count_q <= '0;
    end else if (urgent_create != urgent_delete) begin
      urgent_count_q <= urgent_create ? urgent_count_q + 1'b1 : urgent_count_q - 1'b1;
    end
  end

  assign state_pool_hold = cfg_sq_create && cfg_reserved;
  assign state_pool_unhold = cfg_sq_delete && sq_reserved[cfg_index];
  assign state_pool_unhold_count = OWN_TAGS - sq_own_used_q[cfg_index];

  // PER-SQ COUNTS
  admit_cnt_t [NUM_QUEUES-1:0] unfetched_next;
  admit_cnt_t [NUM_QUEUES-1:0] own_used_next;
  logic       [NUM_QUEUES-1:0] unfetched_load;
  logic       [NUM_QUEUES-1:0] own_used_load;

  always_comb begin
    for (int i = 0; i < NUM_QUEUES; i++) begin
      logic       commit_here;
      logic       fetched_here;
      logic       own_release_here;
      logic       cfg_here;
      admit_cnt_t add_count;
      admit_cnt_t sub_count;
      admit_cnt_t add_own;

      commit_here = arb_state_commit_valid && (commit_sq_index == QIDX_W'(i));
      fetched_here = fetch_arb_fetched_valid && (fetch_arb_fetched.qid == QID_W'(i));
      own_release_here = release_to_own && (release_index_s1 == QIDX_W'(i));
      cfg_here = (cfg_sq_delete || cfg_sq_create) && (cfg_index == QIDX_W'(i));
      add_count = commit_here ? arb_state_commit_count : '0;
      sub_count = fetched_here ? fetch_arb_fetched.count : '0;
      add_own = commit_here ? arb_state_commit_own : '0;

      unfetched_load[i] = commit_here || fetched_here;
      unfetched_next[i] = sq_unfetched_q[i] + add_count - sub_count;
      own_used_load[i] = cfg_here || commit_here || own_release_here;
      own_used_next[i] = cfg_here ? '0 :
          sq_own_used_q[i] + add_own - admit_cnt_t'(own_release_here);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_QUEUES; i++) begin
        sq_unfetched_q[i] <= '0;
        sq_own_used_q[i]  <= '0;
      end
    end else if (ctrl_all_clear) begin
      for (int i = 0; i < NUM_QUEUES; i++) begin
        sq_unfetched_q[i] <= '0;
        sq_own_used_q[i]  <= '0;
      end
    end else begin
      for (int i = 0; i < NUM_QUEUES; i++) begin
        if (unfetched_load[i]) sq_unfetched_q[i] <= unfetched_next[i];
        if (own_used_load[i]) sq_own_used_q[i] <= own_used_next[i];
      end
    end
  end

  // IN FLIGHT
  // One port adds an admission, the other takes off a release, each with its own adder.
  logic                  release_with_commit;
  logic [INFLIGHT_W-1:0] inflight_commit_next;
  logic [INFLIGHT_W-1:0] inflight_release_next;

  assign release_with_commit = release_valid_s1 && arb_state_commit_valid &&
      (release_index_s1 == commit_sq_index);
  assign inflight_commit_next = sq_inflight_q[commit_sq_index] +
      INFLIGHT_W'(arb_state_commit_count) - INFLIGHT_W'(release_with_commit);
  assign inflight_release_next = sq_inflight_q[release_index_s1] - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_QUEUES; i++) begin
        sq_inflight_q[i] <= '0;
      end
    end else if (ctrl_all_clear) begin
      for (int i = 0; i < NUM_QUEUES; i++) begin
        sq_inflight_q[i] <= '0;
      end
    end else begin
      if (release_valid_s1) begin
        sq_inflight_q[release_index_s1] <= inflight_release_next;
      end
      if (arb_state_commit_valid) begin
        sq_inflight_q[commit_sq_index] <= inflight_commit_next;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_total_q <= '0;
      stat_inflight_q  <= '0;
    end else if (ctrl_all_clear) begin
      inflight_total_q <= '0;
      stat_inflight_q  <= '0;
    end else begin
      if (arb_state_commit_valid || release_valid_s1) begin
        inflight_total_q <= inflight_total_q +
            INFLIGHT_W'(arb_state_commit_valid ? arb_state_commit_count : '0) -
            INFLIGHT_W'(release_valid_s1);
      end
      stat_inflight_q <= (mbx_arb_stat_qid < QID_W'(NUM_QUEUES)) ?
          sq_inflight_q[QIDX_W'(mbx_arb_stat_qid)] : '0;
    end
  end

  assign arb_mbx_stat_inflight = stat_inflight_q;
  assign arb_ctrl_inflight = inflight_total_q;

  // CQ CONFIGURATION AND POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_enable_q <= '0;
      for (int i = 0; i < NUM_QUEUES; i++) begin
        cq_size_q[i] <= '0;
        cq_head_q[i] <= '0;
        cq_room_q[i] <= '0;
      end
    end else if (ctrl_all_clear) begin
      cq_enable_q <= '0;
      for (int i = 0; i < NUM_QUEUES; i++) begin
        cq_head_q[i] <= '0;
        cq_room_q[i] <= '0;
      end
    end else begin
      if (arb_state_commit_valid && arb_state_commit_io) begin
        cq_room_q[commit_cq_index] <= room_commit_next;
      end
      if (db_cq_write) begin
        cq_head_q[db_index] <= db_value;
      end
      if (db_cq_apply_s1) begin
        cq_room_q[db_index_s1] <= room_db_next;
      end
      if (cfg_cq_delete) begin
        cq_enable_q[cfg_index] <= 1'b0;
      end
      if (cfg_cq_create) begin
        cq_enable_q[cfg_index] <= 1'b1;
        cq_size_q[cfg_index]   <= ctrl_all_qcfg.size;
        cq_head_q[cfg_index]   <= '0;
        cq_room_q[cfg_index]   <= ctrl_all_qcfg.size;
      end
    end
  end

  assign arb_cpl_cq_head = cq_head_q;

  // CAPPED COUNTS
  always_comb begin
    for (int i = 0; i < NUM_QUEUES; i++) begin
      state_sq_avail[i] = (sq_avail_q[i] >= QPTR_W'(ADMIT_MAX)) ? ADMIT_MAX :
          admit_cnt_t'(sq_avail_q[i]);
      state_sq_pending[i] = (sq_avail_q[i] != '0) || db_sq_onehot_s1[i];
      state_cq_room_ok[i] = cq_enable_q[i] && (cq_room_q[i] != '0);
      if (!cq_enable_q[i]) begin
        state_cq_room[i] = '0;
      end else if (cq_room_q[i] >= QPTR_W'(ADMIT_MAX)) begin
        state_cq_room[i] = ADMIT_MAX;
      end else begin
        state_cq_room[i] = admit_cnt_t'(cq_room_q[i]);
      end
    end
  end

  // OUTPUTS
  assign state_sq_enable = sq_enable_q;
  assign state_sq_stop = sq_stop_q;
  assign state_sq_reserved = sq_reserved;
  assign state_sq_prio = sq_prio_q;
  assign state_sq_group = sq_group_q;
  assign state_sq_cqid = sq_cqid_q;
  assign state_sq_unfetched = sq_unfetched_q;
  assign state_sq_own_used = sq_own_used_q;

endmodule
