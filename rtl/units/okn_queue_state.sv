// Queue configuration, per-queue pointers in RAMs and the levels the pick scans.
module okn_queue_state
  import okn_pkg::*;
#(
    parameter  int unsigned NUM_QUEUES = 129,
    parameter  int unsigned NUM_GROUPS = 8,
    localparam int unsigned GIDX_W     = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1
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
    input  logic                        arb_state_db_early,    // at the unit port
    output logic                        state_arb_db_ready,
    input  logic                        arb_state_db_valid,
    input  doorbell_t                   arb_state_db,
    output logic                        arb_mbx_event_valid,
    input  logic                        mbx_arb_event_ready,
    output fw_event_t                   arb_mbx_event,
    input  qptr_t                       arb_state_db_cq_tail,  // CQ tail when the doorbell came
    output qptr_t      [NUM_QUEUES-1:0] arb_cpl_cq_head,

    // ADMISSION LOOKUP AND COMMIT
    input logic       arb_state_lookup_valid,  // pick in the count stage
    input qid_t       arb_state_lookup_qid,
    input qid_t       arb_state_lookup_cqid,
    input logic       arb_state_commit_valid,
    input qid_t       arb_state_commit_qid,
    input qid_t       arb_state_commit_cqid,
    input logic       arb_state_commit_io,
    input admit_cnt_t arb_state_commit_count,
    input admit_cnt_t arb_state_commit_own,
    input logic       arb_state_pool_ok,       // pool of the count stage a cycle ago not below zero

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
    output logic               arb_ctrl_stat_busy,     // SQ enabled and not stopped, or in flight

    // PER-QUEUE STATE FOR ELIGIBILITY
    output logic [NUM_QUEUES-1:0] state_sq_enable,
    output logic [NUM_QUEUES-1:0] state_sq_stop,
    output logic [NUM_QUEUES-1:0] state_sq_reserved,
    output sq_prio_e [NUM_QUEUES-1:0] state_sq_prio,
    output group_t [NUM_QUEUES-1:0] state_sq_group,
    output logic [NUM_QUEUES-1:0][NUM_GROUPS-1:0] state_sq_group_onehot,
    output qid_t [NUM_QUEUES-1:0] state_sq_cqid,
    output admit_cnt_t [NUM_QUEUES-1:0] state_sq_avail,
    output logic [NUM_QUEUES-1:0] state_sq_pending,  // entries rung and not admitted
    output admit_cnt_t [NUM_QUEUES-1:0] state_sq_unfetched,
    output admit_cnt_t [NUM_QUEUES-1:0] state_sq_own_used,
    output logic [NUM_QUEUES-1:0] state_sq_owed,  // reserved while the pool was short
    output admit_cnt_t [NUM_QUEUES-1:0] state_cq_room,
    output logic [NUM_QUEUES-1:0] state_cq_room_ok,

    // TAG POOL CHANGES
    output logic       state_pool_release,       // a tag returns to the shared pool
    output logic       state_pool_hold,          // a reserved queue was created
    output logic       state_pool_unhold,        // a reserved queue was deleted
    output admit_cnt_t state_pool_unhold_count,
    output logic       state_urgent_refused
);

  localparam int unsigned INFLIGHT_W = CMD_TAG_W + 1;
  localparam int unsigned QIDX_W = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;
  localparam admit_cnt_t OWN_TAGS = admit_cnt_t'(8);
  localparam int unsigned URGENT_CNT_W = $clog2(MAX_URGENT_QUEUES + 1);

  typedef logic [QIDX_W-1:0] qidx_t;
  typedef logic [INFLIGHT_W-1:0] inflight_t;

  // SUBMISSION QUEUE FLOPS
  logic [NUM_QUEUES-1:0] sq_enable_q;
  logic [NUM_QUEUES-1:0] sq_stop_q;
  sq_prio_e [NUM_QUEUES-1:0] sq_prio_q;
  group_t [NUM_QUEUES-1:0] sq_group_q;
  logic [NUM_QUEUES-1:0][NUM_GROUPS-1:0] sq_group_onehot_q;  // group, decoded
  qid_t [NUM_QUEUES-1:0] sq_cqid_q;
  admit_cnt_t [NUM_QUEUES-1:0] sq_level_q;  // rung and not admitted, at most 8
  admit_cnt_t [NUM_QUEUES-1:0] sq_unfetched_q;
  admit_cnt_t [NUM_QUEUES-1:0] sq_own_used_q;
  inflight_t [NUM_QUEUES-1:0] sq_inflight_q;
  logic [NUM_QUEUES-1:0] sq_owed_q;
  logic [NUM_QUEUES-1:0] sq_reserved;

  // COMPLETION QUEUE FLOPS
  logic [NUM_QUEUES-1:0] cq_enable_q;
  qptr_t [NUM_QUEUES-1:0] cq_head_q;
  admit_cnt_t [NUM_QUEUES-1:0] cq_level_q;  // room less owed entries, at most 8

  logic [URGENT_CNT_W-1:0] urgent_count_q;  // without the step of the last cycle
  logic [URGENT_CNT_W-1:0] urgent_now;
  logic urgent_up_q;
  logic urgent_down_q;
  inflight_t inflight_total_q;

  // CONFIGURATION DECODE
  logic cfg_in_range;
  qidx_t cfg_index;
  logic cfg_sq_create;
  logic cfg_sq_delete;
  logic cfg_cq_create;
  logic cfg_urgent_ok;
  sq_prio_e cfg_prio;
  logic cfg_reserved;
  logic [NUM_QUEUES-1:0] cfg_qid_hit;
  logic cfg_sq_create_any;
  logic cfg_sq_retire_any;
  logic cfg_sq_delete_any;
  logic cfg_sq_stop_any;
  logic cfg_sq_start_any;
  logic cfg_cq_create_any;
  logic cfg_cq_delete_any;

  assign cfg_in_range = (ctrl_all_qcfg.qid < QID_W'(NUM_QUEUES));
  assign cfg_index = cfg_in_range ? QIDX_W'(ctrl_all_qcfg.qid) : '0;
  assign cfg_sq_create = ctrl_all_qcfg_valid && cfg_in_range && !ctrl_all_qcfg.is_cq &&
      (ctrl_all_qcfg.op == QOP_CREATE);
  assign cfg_sq_delete = ctrl_all_qcfg_valid && cfg_in_range && !ctrl_all_qcfg.is_cq &&
      (ctrl_all_qcfg.op == QOP_DELETE);
  assign cfg_cq_create = ctrl_all_qcfg_valid && cfg_in_range && ctrl_all_qcfg.is_cq &&
      (ctrl_all_qcfg.op == QOP_CREATE);

  // The per-queue decodes leave out the range check, which the qid compare already makes.
  assign cfg_sq_create_any = ctrl_all_qcfg_valid && !ctrl_all_qcfg.is_cq &&
      (ctrl_all_qcfg.op == QOP_CREATE);
  assign cfg_sq_retire_any = ctrl_all_qcfg_valid && !ctrl_all_qcfg.is_cq &&
      ((ctrl_all_qcfg.op == QOP_CREATE) || (ctrl_all_qcfg.op == QOP_DELETE));
  assign cfg_sq_delete_any = ctrl_all_qcfg_valid && !ctrl_all_qcfg.is_cq &&
      (ctrl_all_qcfg.op == QOP_DELETE);
  assign cfg_sq_stop_any = ctrl_all_qcfg_valid && !ctrl_all_qcfg.is_cq &&
      (ctrl_all_qcfg.op == QOP_STOP);
  assign cfg_sq_start_any = ctrl_all_qcfg_valid && !ctrl_all_qcfg.is_cq &&
      (ctrl_all_qcfg.op == QOP_START);
  assign cfg_cq_create_any = ctrl_all_qcfg_valid && ctrl_all_qcfg.is_cq &&
      (ctrl_all_qcfg.op == QOP_CREATE);
  assign cfg_cq_delete_any = ctrl_all_qcfg_valid && ctrl_all_qcfg.is_cq &&
      (ctrl_all_qcfg.op == QOP_DELETE);

  // A ninth urgent queue is demoted to high priority so the reserved tags stay bounded.
  assign cfg_urgent_ok = (urgent_now < URGENT_CNT_W'(MAX_URGENT_QUEUES));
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
      cfg_qid_hit[i] = (ctrl_all_qcfg.qid == QID_W'(i));
    end
  end

  // STATE RAMS
  // Read port 0 serves the doorbell and port 1 the admission lookup.
  logic        db_read;
  qidx_t       db_read_index;
  logic        lookup_read;
  qidx_t       lookup_sq_index;
  qidx_t       lookup_cq_index;
  logic        stat_in_range;
  qidx_t       stat_index;

  logic        tail_write;
  qidx_t       tail_write_index;
  qptr_t       tail_write_value;
  logic        admit_write;
  qidx_t       admit_write_index;
  qptr_t       admit_write_value;
  logic        reserve_write;
  qidx_t       reserve_write_index;
  qptr_t       reserve_write_value;

  qptr_t [1:0] sq_size_rd;
  qptr_t [1:0] cq_size_rd;
  qptr_t [0:0] sq_tail_rd;
  qptr_t [1:0] admit_rd;
  qptr_t [1:0] reserve_rd;

  okn_queue_state_ram #(
      .WIDTH(QPTR_W),
      .DEPTH(NUM_QUEUES),
      .READS(2)
  ) u_sq_size_ram (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (ctrl_all_clear),
      .wr_en      (cfg_sq_create),
      .wr_addr    (cfg_index),
      .wr_data    (ctrl_all_qcfg.size),
      .forget_en  (1'b0),
      .forget_addr('0),
      .rd_en      ({lookup_read, db_read}),
      .rd_addr    ({lookup_sq_index, db_read_index}),
      .rd_data    (sq_size_rd)
  );

  okn_queue_state_ram #(
      .WIDTH(QPTR_W),
      .DEPTH(NUM_QUEUES),
      .READS(2)
  ) u_cq_size_ram (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (ctrl_all_clear),
      .wr_en      (cfg_cq_create),
      .wr_addr    (cfg_index),
      .wr_data    (ctrl_all_qcfg.size),
      .forget_en  (1'b0),
      .forget_addr('0),
      .rd_en      ({lookup_read, db_read}),
      .rd_addr    ({lookup_cq_index, db_read_index}),
      .rd_data    (cq_size_rd)
  );

  okn_queue_state_ram #(
      .WIDTH(QPTR_W),
      .DEPTH(NUM_QUEUES),
      .READS(1)
  ) u_sq_tail_ram (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (ctrl_all_clear),
      .wr_en      (tail_write),
      .wr_addr    (tail_write_index),
      .wr_data    (tail_write_value),
      .forget_en  (cfg_sq_create),
      .forget_addr(cfg_index),
      .rd_en      (lookup_read),
      .rd_addr    (lookup_sq_index),
      .rd_data    (sq_tail_rd)
  );

  okn_queue_state_ram #(
      .WIDTH(QPTR_W),
      .DEPTH(NUM_QUEUES),
      .READS(2)
  ) u_sq_admit_ram (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (ctrl_all_clear),
      .wr_en      (admit_write),
      .wr_addr    (admit_write_index),
      .wr_data    (admit_write_value),
      .forget_en  (cfg_sq_create),
      .forget_addr(cfg_index),
      .rd_en      ({lookup_read, db_read}),
      .rd_addr    ({lookup_sq_index, db_read_index}),
      .rd_data    (admit_rd)
  );

  okn_queue_state_ram #(
      .WIDTH(QPTR_W),
      .DEPTH(NUM_QUEUES),
      .READS(2)
  ) u_cq_reserve_ram (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (ctrl_all_clear),
      .wr_en      (reserve_write),
      .wr_addr    (reserve_write_index),
      .wr_data    (reserve_write_value),
      .forget_en  (cfg_cq_create),
      .forget_addr(cfg_index),
      .rd_en      ({lookup_read, db_read}),
      .rd_addr    ({lookup_cq_index, db_read_index}),
      .rd_data    (reserve_rd)
  );

  // RELEASE STAGE 1
  logic  release_valid_s1;
  qidx_t release_index_s1;
  logic  release_to_own;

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

  // RELEASE STAGE 2
  // The in-flight count drops a cycle after R1, where the release count used to be written.
  logic  release_valid_s2;
  qidx_t release_index_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_s2 <= 1'b0;
      release_index_s2 <= '0;
    end else if (ctrl_all_clear) begin
      release_valid_s2 <= 1'b0;
    end else begin
      release_valid_s2 <= release_valid_s1;
      if (release_valid_s1) begin
        release_index_s2 <= release_index_s1;
      end
    end
  end

  // DOORBELL
  logic                        db_sq_write;
  logic                        db_cq_write;
  qidx_t                       db_index_s2;
  qptr_t                       db_value;
  admit_cnt_t                  db_level;
  logic       [NUM_QUEUES-1:0] db_sq_early_s2;
  qptr_t                       admitted_next;
  qptr_t                       reserve_next;
  qidx_t                       commit_sq_index;
  qidx_t                       commit_cq_index;

  okn_queue_doorbell #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_doorbell (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl_all_clear      (ctrl_all_clear),
      .arb_state_db_early  (arb_state_db_early),
      .state_arb_db_ready  (state_arb_db_ready),
      .arb_state_db_valid  (arb_state_db_valid),
      .arb_state_db        (arb_state_db),
      .arb_state_db_cq_tail(arb_state_db_cq_tail),
      .cfg_create          (cfg_sq_create || cfg_cq_create),
      .cfg_create_is_cq    (ctrl_all_qcfg.is_cq),
      .cfg_create_index    (cfg_index),
      .cfg_create_size     (ctrl_all_qcfg.size),
      .commit_valid        (arb_state_commit_valid),
      .commit_io           (arb_state_commit_io),
      .commit_sq_index     (commit_sq_index),
      .commit_cq_index     (commit_cq_index),
      .commit_admitted     (admitted_next),
      .commit_reserve      (reserve_next),
      .sq_enable           (sq_enable_q),
      .cq_enable           (cq_enable_q),
      .cq_head             (cq_head_q),
      .ram_read            (db_read),
      .ram_read_index      (db_read_index),
      .ram_sq_size         (sq_size_rd[0]),
      .ram_cq_size         (cq_size_rd[0]),
      .ram_admitted        (admit_rd[0]),
      .ram_reserve         (reserve_rd[0]),
      .db_sq_early_s2      (db_sq_early_s2),
      .db_sq_write         (db_sq_write),
      .db_cq_write         (db_cq_write),
      .db_index_s2         (db_index_s2),
      .db_value            (db_value),
      .db_level            (db_level),
      .arb_mbx_event_valid (arb_mbx_event_valid),
      .mbx_arb_event_ready (mbx_arb_event_ready),
      .arb_mbx_event       (arb_mbx_event)
  );

  assign tail_write = db_sq_write;
  assign tail_write_index = db_index_s2;
  assign tail_write_value = db_value;

  // ADMISSION LOOKUP
  logic  lookup_tail_bypass_s4;  // tail written by a doorbell in the lookup cycle
  qptr_t lookup_tail_value_s4;

  assign lookup_read = arb_state_lookup_valid;
  assign lookup_sq_index = QIDX_W'(arb_state_lookup_qid);
  assign lookup_cq_index = QIDX_W'(arb_state_lookup_cqid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_tail_bypass_s4 <= 1'b0;
      lookup_tail_value_s4  <= '0;
    end else if (ctrl_all_clear) begin
      lookup_tail_bypass_s4 <= 1'b0;
    end else if (arb_state_lookup_valid) begin
      lookup_tail_bypass_s4 <= tail_write && (tail_write_index == lookup_sq_index);
      lookup_tail_value_s4  <= tail_write_value;
    end
  end

  // ADMISSION COMMIT
  // The admission words need no bypass because the count stage drops a pick
  // whose SQ or CQ was admitted in either of the two cycles before.
  qptr_t commit_sq_size;
  qptr_t commit_cq_size;
  qptr_t commit_tail;

  assign commit_sq_index = QIDX_W'(arb_state_commit_qid);
  assign commit_cq_index = QIDX_W'(arb_state_commit_cqid);
  assign commit_sq_size = sq_size_rd[1];
  assign commit_cq_size = cq_size_rd[1];
  assign commit_tail = lookup_tail_bypass_s4 ? lookup_tail_value_s4 : sq_tail_rd[0];
  assign admitted_next = ring_add(admit_rd[1], arb_state_commit_count, commit_sq_size);
  assign reserve_next = ring_add(reserve_rd[1], arb_state_commit_count, commit_cq_size);

  assign admit_write = arb_state_commit_valid;
  assign admit_write_index = commit_sq_index;
  assign admit_write_value = admitted_next;
  assign reserve_write = arb_state_commit_valid && arb_state_commit_io;
  assign reserve_write_index = commit_cq_index;
  assign reserve_write_value = reserve_next;

  // ADMISSION LEVELS
  logic level_valid_s5;
  logic level_sq_valid_s5;  // cleared when a CREATE of the SQ met the admission
  logic level_io_s5;
  qidx_t level_sq_index_s5;
  qidx_t level_cq_index_s5;
  qptr_t level_admitted_s5;
  qptr_t level_reserve_s5;
  qptr_t level_sq_size_s5;
  qptr_t level_cq_size_s5;
  qptr_t level_tail_s5;
  admit_cnt_t level_sq_kept;
  admit_cnt_t level_sq_rung;
  admit_cnt_t level_cq_kept;
  admit_cnt_t level_cq_rung;
  admit_cnt_t level_sq;
  admit_cnt_t level_cq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_valid_s5    <= 1'b0;
      level_sq_valid_s5 <= 1'b0;
      level_io_s5       <= 1'b0;
      level_sq_index_s5 <= '0;
      level_cq_index_s5 <= '0;
      level_admitted_s5 <= '0;
      level_reserve_s5  <= '0;
      level_sq_size_s5  <= '0;
      level_cq_size_s5  <= '0;
      level_tail_s5     <= '0;
    end else if (ctrl_all_clear) begin
      level_valid_s5    <= 1'b0;
      level_sq_valid_s5 <= 1'b0;
    end else begin
      level_valid_s5 <= arb_state_commit_valid;
      level_sq_valid_s5 <= arb_state_commit_valid &&
          !(cfg_sq_create && (cfg_index == commit_sq_index));
      if (arb_state_commit_valid) begin
        level_io_s5 <= arb_state_commit_io;
        level_sq_index_s5 <= commit_sq_index;
        level_cq_index_s5 <= commit_cq_index;
        level_admitted_s5 <= admitted_next;
        level_reserve_s5 <= reserve_next;
        level_sq_size_s5 <= commit_sq_size;
        level_cq_size_s5 <= commit_cq_size;
        level_tail_s5 <= (tail_write && (tail_write_index == commit_sq_index)) ?
            tail_write_value : commit_tail;
      end
    end
  end

  // Both levels are formed with and without the doorbell of this cycle, so the
  // doorbell check only selects and does not sit in front of the subtraction.
  assign level_sq_kept = admit_level(
      ring_distance(level_tail_s5, level_admitted_s5, level_sq_size_s5)
  );
  assign level_sq_rung = admit_level(ring_distance(db_value, level_admitted_s5, level_sq_size_s5));
  assign level_cq_kept = admit_level(
      ring_room(cq_head_q[level_cq_index_s5], level_reserve_s5, level_cq_size_s5)
  );
  assign level_cq_rung = admit_level(ring_room(db_value, level_reserve_s5, level_cq_size_s5));
  assign level_sq = (db_sq_write && (db_index_s2 == level_sq_index_s5)) ? level_sq_rung :
      level_sq_kept;
  assign level_cq = (db_cq_write && (db_index_s2 == level_cq_index_s5)) ? level_cq_rung :
      level_cq_kept;

  // SQ CONFIGURATION AND LEVELS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_enable_q <= '0;
      sq_stop_q   <= '0;
      for (int i = 0; i < NUM_QUEUES; i++) begin
        sq_prio_q[i] <= PRIO_HIGH;
        sq_group_q[i] <= '0;
        sq_group_onehot_q[i] <= NUM_GROUPS'(1);
        sq_cqid_q[i] <= '0;
        sq_level_q[i] <= '0;
      end
    end else if (ctrl_all_clear) begin
      sq_enable_q <= '0;
      sq_stop_q   <= '0;
      for (int i = 0; i < NUM_QUEUES; i++) begin
        sq_level_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NUM_QUEUES; i++) begin
        if (cfg_sq_create_any && cfg_qid_hit[i]) begin
          sq_level_q[i] <= '0;
        end else if (db_sq_write && (db_index_s2 == QIDX_W'(i))) begin
          sq_level_q[i] <= db_level;
        end else if (level_sq_valid_s5 && (level_sq_index_s5 == QIDX_W'(i))) begin
          sq_level_q[i] <= level_sq;
        end
        if (cfg_sq_stop_any && cfg_qid_hit[i]) begin
          sq_stop_q[i] <= 1'b1;
        end
        if (cfg_sq_start_any && cfg_qid_hit[i]) begin
          sq_stop_q[i] <= 1'b0;
        end
        if (cfg_sq_delete_any && cfg_qid_hit[i]) begin
          sq_enable_q[i] <= 1'b0;
        end
        if (cfg_sq_create_any && cfg_qid_hit[i]) begin
          sq_enable_q[i] <= 1'b1;
          sq_stop_q[i] <= 1'b0;
          sq_prio_q[i] <= cfg_prio;
          sq_group_q[i] <= (i == 0) ? '0 : ctrl_all_qcfg.group;
          sq_group_onehot_q[i] <= (i == 0) ? NUM_GROUPS'(1) :
              NUM_GROUPS'(1) << GIDX_W'(ctrl_all_qcfg.group);
          sq_cqid_q[i] <= (i == 0) ? '0 : ctrl_all_qcfg.cqid;
        end
      end
    end
  end

  // URGENT QUEUE COUNT
  // A CREATE of an enabled SQ replaces it, so it counts as a DELETE as well.
  logic cfg_sq_retire;
  logic urgent_create;
  logic urgent_delete;

  // The step of a CREATE or DELETE is registered and added in the next cycle, which keeps the
  // configuration port out of the adder. Every reader takes the count with that step.
  assign urgent_now = urgent_count_q + URGENT_CNT_W'(urgent_up_q) - URGENT_CNT_W'(urgent_down_q);

  assign cfg_sq_retire = cfg_sq_delete || cfg_sq_create;
  assign urgent_create = cfg_sq_create && (ctrl_all_qcfg.qid != '0) && cfg_reserved;
  assign urgent_delete = cfg_sq_retire && (ctrl_all_qcfg.qid != '0)
      && ((cfg_qid_hit & sq_reserved) != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      urgent_count_q <= '0;
      urgent_up_q    <= 1'b0;
      urgent_down_q  <= 1'b0;
    end else if (ctrl_all_clear) begin
      urgent_count_q <= '0;
      urgent_up_q    <= 1'b0;
      urgent_down_q  <= 1'b0;
    end else begin
      urgent_count_q <= urgent_now;
      urgent_up_q    <= urgent_create && !urgent_delete;
      urgent_down_q  <= urgent_delete && !urgent_create;
    end
  end

  // OWN TAG RETURN
  // The own tags of a deleted or replaced queue return to the shared pool a
  // cycle late, which keeps the configuration port out of the pool adder. The
  // clear of the own count wins over a release and an admission in the same
  // cycle, so a release to the own count adds one to the return and the own
  // tags of the admission come off it. The terms are registered as they are
  // and summed in the cycle of the return.
  logic       unhold_q;
  admit_cnt_t unhold_used_q;
  logic       unhold_release_q;
  admit_cnt_t unhold_commit_own_q;
  logic       unhold_release;
  logic       unhold_commit;

  assign unhold_release = release_to_own && (release_index_s1 == cfg_index);
  assign unhold_commit  = arb_state_commit_valid && (commit_sq_index == cfg_index);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unhold_q            <= 1'b0;
      unhold_used_q       <= '0;
      unhold_release_q    <= 1'b0;
      unhold_commit_own_q <= '0;
    end else if (ctrl_all_clear) begin
      unhold_q <= 1'b0;
    end else begin
      unhold_q <= cfg_sq_retire && ((cfg_qid_hit & sq_reserved) != '0);
      if (cfg_sq_retire) begin
        unhold_used_q       <= sq_own_used_q[cfg_index];
        unhold_release_q    <= unhold_release;
        unhold_commit_own_q <= unhold_commit ? arb_state_commit_own : '0;
      end
    end
  end

  assign state_pool_hold = cfg_sq_create && cfg_reserved;
  assign state_pool_unhold = unhold_q;
  assign state_pool_unhold_count = OWN_TAGS - unhold_used_q + admit_cnt_t'(unhold_release_q)
      - unhold_commit_own_q;

  // OWED QUEUES
  // Every reserved CREATE marks its queue owed, and any pool at zero or above
  // clears the marks, so the CREATE needs no look at the pool.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_owed_q <= '0;
    end else if (ctrl_all_clear) begin
      sq_owed_q <= '0;
    end else begin
      for (int i = 0; i < NUM_QUEUES; i++) begin
        if (cfg_sq_retire_any && cfg_qid_hit[i]) begin
          sq_owed_q[i] <= cfg_sq_create && cfg_reserved;
        end else if (arb_state_pool_ok) begin
          sq_owed_q[i] <= 1'b0;
        end
      end
    end
  end

  // PER-SQ COUNTS
  admit_cnt_t [NUM_QUEUES-1:0] unfetched_next;
  admit_cnt_t [NUM_QUEUES-1:0] own_used_next;
  inflight_t  [NUM_QUEUES-1:0] inflight_next;
  logic       [NUM_QUEUES-1:0] unfetched_load;
  logic       [NUM_QUEUES-1:0] own_used_load;
  logic       [NUM_QUEUES-1:0] inflight_load;

  always_comb begin
    for (int i = 0; i < NUM_QUEUES; i++) begin
      logic       commit_here;
      logic       fetched_here;
      logic       own_release_here;
      logic       cfg_here;
      logic       create_here;
      logic       release_here;
      admit_cnt_t add_count;
      admit_cnt_t unfetched_kept;
      admit_cnt_t add_own;

      commit_here = arb_state_commit_valid && (commit_sq_index == QIDX_W'(i));
      fetched_here = fetch_arb_fetched_valid && (fetch_arb_fetched.qid == QID_W'(i));
      own_release_here = release_to_own && (release_index_s1 == QIDX_W'(i));
      cfg_here = cfg_sq_retire_any && cfg_qid_hit[i];
      create_here = cfg_sq_create_any && cfg_qid_hit[i];
      release_here = release_valid_s2 && (release_index_s2 == QIDX_W'(i));
      add_count = commit_here ? arb_state_commit_count : '0;
      add_own = commit_here ? arb_state_commit_own : '0;

      unfetched_load[i] = create_here || commit_here || fetched_here;
      unfetched_kept = sq_unfetched_q[i] + add_count;
      unfetched_next[i] = create_here ? '0 :
          fetched_here ? unfetched_kept - fetch_arb_fetched.count : unfetched_kept;
      own_used_load[i] = cfg_here || commit_here || own_release_here;
      own_used_next[i] = cfg_here ? '0 :
          sq_own_used_q[i] + add_own - admit_cnt_t'(own_release_here);
      inflight_load[i] = create_here || commit_here || release_here;
      inflight_next[i] = create_here ? '0 :
          sq_inflight_q[i] + INFLIGHT_W'(add_count) - INFLIGHT_W'(release_here);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_QUEUES; i++) begin
        sq_unfetched_q[i] <= '0;
        sq_own_used_q[i]  <= '0;
        sq_inflight_q[i]  <= '0;
      end
    end else if (ctrl_all_clear) begin
      for (int i = 0; i < NUM_QUEUES; i++) begin
        sq_unfetched_q[i] <= '0;
        sq_own_used_q[i]  <= '0;
        sq_inflight_q[i]  <= '0;
      end
    end else begin
      for (int i = 0; i < NUM_QUEUES; i++) begin
        if (unfetched_load[i]) sq_unfetched_q[i] <= unfetched_next[i];
        if (own_used_load[i]) sq_own_used_q[i] <= own_used_next[i];
        if (inflight_load[i]) sq_inflight_q[i] <= inflight_next[i];
      end
    end
  end

  // IN FLIGHT
  // The count of the SQ is registered in the cycle of its qid. A CREATE in that cycle reads as
  // zero, as a forgotten RAM word did.
  inflight_t stat_inflight_q;
  logic      stat_running_q;

  assign stat_in_range = (mbx_arb_stat_qid < QID_W'(NUM_QUEUES));
  assign stat_index = stat_in_range ? QIDX_W'(mbx_arb_stat_qid) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_total_q <= '0;
      stat_inflight_q  <= '0;
      stat_running_q   <= 1'b0;
    end else if (ctrl_all_clear) begin
      inflight_total_q <= '0;
      stat_inflight_q  <= '0;
      stat_running_q   <= 1'b0;
    end else begin
      if (arb_state_commit_valid || release_valid_s1) begin
        inflight_total_q <= inflight_total_q +
            INFLIGHT_W'(arb_state_commit_valid ? arb_state_commit_count : '0) -
            INFLIGHT_W'(release_valid_s1);
      end
      stat_inflight_q <= (!stat_in_range || (cfg_sq_create && (cfg_index == stat_index))) ? '0 :
          sq_inflight_q[stat_index];
      stat_running_q <= stat_in_range && sq_enable_q[stat_index] && !sq_stop_q[stat_index];
    end
  end

  assign arb_mbx_stat_inflight = stat_inflight_q;
  assign arb_ctrl_inflight = inflight_total_q;
  assign arb_ctrl_stat_busy = stat_running_q || (stat_inflight_q != '0);

  // CQ CONFIGURATION, HEAD AND LEVEL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_enable_q <= '0;
      for (int i = 0; i < NUM_QUEUES; i++) begin
        cq_head_q[i]  <= '0;
        cq_level_q[i] <= '0;
      end
    end else if (ctrl_all_clear) begin
      cq_enable_q <= '0;
      for (int i = 0; i < NUM_QUEUES; i++) begin
        cq_head_q[i]  <= '0;
        cq_level_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NUM_QUEUES; i++) begin
        if (cfg_cq_create_any && cfg_qid_hit[i]) begin
          cq_head_q[i]  <= '0;
          cq_level_q[i] <= admit_level(ctrl_all_qcfg.size);
        end else begin
          if (db_cq_write && (db_index_s2 == QIDX_W'(i))) begin
            cq_head_q[i]  <= db_value;
            cq_level_q[i] <= db_level;
          end else if (level_valid_s5 && level_io_s5 && (level_cq_index_s5 == QIDX_W'(i))) begin
            cq_level_q[i] <= level_cq;
          end
        end
      end
      for (int i = 0; i < NUM_QUEUES; i++) begin
        if (cfg_cq_delete_any && cfg_qid_hit[i]) begin
          cq_enable_q[i] <= 1'b0;
        end
        if (cfg_cq_create_any && cfg_qid_hit[i]) begin
          cq_enable_q[i] <= 1'b1;
        end
      end
    end
  end

  assign arb_cpl_cq_head = cq_head_q;

  // OUTPUTS
  always_comb begin
    for (int i = 0; i < NUM_QUEUES; i++) begin
      state_sq_pending[i] = (sq_level_q[i] != '0) || db_sq_early_s2[i];
      state_cq_room_ok[i] = cq_enable_q[i] && (cq_level_q[i] != '0);
      state_cq_room[i] = cq_enable_q[i] ? cq_level_q[i] : '0;
    end
  end

  assign state_sq_enable = sq_enable_q;
  assign state_sq_stop = sq_stop_q;
  assign state_sq_reserved = sq_reserved;
  assign state_sq_prio = sq_prio_q;
  assign state_sq_group = sq_group_q;
  assign state_sq_group_onehot = sq_group_onehot_q;
  assign state_sq_cqid = sq_cqid_q;
  assign state_sq_avail = sq_level_q;
  assign state_sq_unfetched = sq_unfetched_q;
  assign state_sq_own_used = sq_own_used_q;
  assign state_sq_owed = sq_owed_q;

endmodule
