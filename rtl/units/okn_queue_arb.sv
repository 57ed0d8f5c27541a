// Submission queue admission: eligibility, round robin and weighted pick, tag pools.
module okn_queue_arb
  import okn_pkg::*;
#(
    parameter int unsigned NUM_QUEUES   = 129,
    parameter int unsigned NUM_CMD_TAGS = 1024,
    parameter int unsigned NUM_GROUPS   = 64
) (
    input logic clk,
    input logic rst_n,

    // CONTROL AND CONFIGURATION
    input logic       ctrl_all_run,
    input logic       ctrl_all_clear,
    input logic       ctrl_arb_wrr,
    input logic       ctrl_all_qcfg_valid,
    input queue_cfg_t ctrl_all_qcfg,
    input arb_cfg_t   mbx_arb_cfg,

    // DOORBELLS AND EVENTS
    input  logic                       bar_arb_db_valid,
    output logic                       arb_bar_db_ready,
    input  doorbell_t                  bar_arb_db,
    output logic                       arb_mbx_event_valid,
    input  logic                       mbx_arb_event_ready,
    output fw_event_t                  arb_mbx_event,
    input  qptr_t     [NUM_QUEUES-1:0] cpl_arb_cq_tail,
    output qptr_t     [NUM_QUEUES-1:0] arb_cpl_cq_head,

    // ADMISSION, FETCH AND RELEASE
    output logic         arb_fetch_admit_valid,
    output admit_t       arb_fetch_admit,
    input  logic         fetch_arb_fetched_valid,
    input  fetched_t     fetch_arb_fetched,
    input  logic         cpl_all_release_valid,
    input  tag_release_t cpl_all_release,

    // REGULATORS
    input  logic                           parse_arb_charge_valid,
    input  charge_t                        parse_arb_charge,
    output logic                           arb_reg_admit_valid,
    output group_admit_t                   arb_reg_admit,
    output logic                           arb_reg_charge_valid,
    output group_charge_t                  arb_reg_charge,
    input  logic          [NUM_GROUPS-1:0] reg_arb_open,
    input  admit_cnt_t    [NUM_GROUPS-1:0] reg_arb_allow,

    // IN-FLIGHT COUNTS
    input  qid_t               mbx_arb_stat_qid,
    output logic [CMD_TAG_W:0] arb_mbx_stat_inflight,
    output logic [CMD_TAG_W:0] arb_ctrl_inflight,
    output logic               arb_ctrl_stat_busy
);

  localparam int unsigned QIDX_W = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;
  localparam int unsigned GIDX_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;
  localparam int unsigned RINGS = 4;  // urgent (or every queue in round robin), high, medium, low
  localparam int unsigned RING_URGENT = 0;
  localparam int unsigned SHARED_W = CMD_TAG_W + 3;
  localparam int unsigned CREDIT_W = 9;
  localparam int unsigned LEVELS = MAX_FETCH_ENTRIES;
  localparam admit_cnt_t OWN_TAGS = admit_cnt_t'(8);

  typedef enum logic [1:0] {
    GRP_IDLE       = 2'd0,
    GRP_SENT       = 2'd1,  // admission on its way to the regulator
    GRP_WAIT_CLOSE = 2'd2,
    GRP_WAIT_OPEN  = 2'd3
  } group_state_e;

  typedef struct packed {
    logic   valid;
    logic   io;
    logic   wrr;
    qid_t   qid;
    qid_t   cqid;
    group_t group;
  } decision_t;

  typedef logic [NUM_GROUPS-1:0] group_onehot_t;

  // QUEUE STATE
  logic          [NUM_QUEUES-1:0] sq_enable;
  logic          [NUM_QUEUES-1:0] sq_stop;
  logic          [NUM_QUEUES-1:0] sq_reserved;
  sq_prio_e      [NUM_QUEUES-1:0] sq_prio;
  group_t        [NUM_QUEUES-1:0] sq_group;
  group_onehot_t [NUM_QUEUES-1:0] sq_group_onehot;
  qid_t          [NUM_QUEUES-1:0] sq_cqid;
  admit_cnt_t    [NUM_QUEUES-1:0] sq_avail;
  logic          [NUM_QUEUES-1:0] sq_pending;
  admit_cnt_t    [NUM_QUEUES-1:0] sq_unfetched;
  admit_cnt_t    [NUM_QUEUES-1:0] sq_own_used;
  logic          [NUM_QUEUES-1:0] sq_owed;
  admit_cnt_t    [NUM_QUEUES-1:0] cq_room;
  logic          [NUM_QUEUES-1:0] cq_room_ok;

  logic                           pool_ok_q;  // registered pool at zero or above
  logic                           state_pool_release;
  logic                           state_pool_hold;
  logic                           state_pool_unhold;
  admit_cnt_t                     state_pool_unhold_count;
  // read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           state_urgent_refused;
  /* verilator lint_on UNUSEDSIGNAL */

  // DECISION HISTORY
  // The queue state takes an admission one cycle after it is decided, and the
  // regulator closes a group two cycles after, so the count stage looks back.
  logic                           admit_valid_s3;
  admit_t                         admit_s3;
  logic                           reg_admit_valid_s3;
  admit_cnt_t                     take_own_s3;
  admit_cnt_t                     take_shared_s3;
  decision_t                      decision_s3;
  logic                           regulated_s4;  // group of the admission before last
  group_t                         regulated_group_s4;

  // PICK IN THE COUNT STAGE
  // Declared here because the queue state reads its RAMs at the pick.
  logic                           chosen_valid_s2;
  logic          [    QIDX_W-1:0] chosen_index_s2;
  qid_t                           chosen_cqid_s2;

  // ADMISSION LEVELS IN FLIGHT
  // The queue state writes the levels of an admission one cycle after the
  // admission output, so the count stage also looks back at this stage.
  logic                           level_valid_s4;
  logic                           level_io_s4;
  qid_t                           level_qid_s4;
  qid_t                           level_cqid_s4;

  // DOORBELL REGISTER
  // The doorbell port arrives late in the cycle and its check reads the queue
  // state through 129-way muxes, so the doorbell is registered first and checked
  // in the next cycle. A decoded copy marks the SQ pending in that cycle, ahead
  // of the check, so the idle admission latency does not grow. A doorbell the
  // check refuses then only costs a pick that counts zero entries.
  logic                           db_valid_s1;
  doorbell_t                      db_s1;
  qptr_t                          db_cq_tail_s1;  // tail seen in the cycle of the doorbell
  logic          [NUM_QUEUES-1:0] db_sq_early_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      db_valid_s1    <= 1'b0;
      db_s1          <= '0;
      db_cq_tail_s1  <= '0;
      db_sq_early_s1 <= '0;
    end else if (ctrl_all_clear) begin
      db_valid_s1    <= 1'b0;
      db_sq_early_s1 <= '0;
    end else begin
      db_valid_s1 <= bar_arb_db_valid;
      for (int i = 0; i < NUM_QUEUES; i++) begin
        db_sq_early_s1[i] <= bar_arb_db_valid && !bar_arb_db.is_cq && (bar_arb_db.qid == QID_W'(i));
      end
      if (bar_arb_db_valid) begin
        db_s1 <= bar_arb_db;
        db_cq_tail_s1 <= (bar_arb_db.qid < QID_W'(NUM_QUEUES)) ?
            cpl_arb_cq_tail[QIDX_W'(bar_arb_db.qid)] : '0;
      end
    end
  end

  okn_queue_state #(
      .NUM_QUEUES(NUM_QUEUES),
      .NUM_GROUPS(NUM_GROUPS)
  ) u_state (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctrl_all_clear         (ctrl_all_clear),
      .ctrl_all_qcfg_valid    (ctrl_all_qcfg_valid),
      .ctrl_all_qcfg          (ctrl_all_qcfg),
      .arb_state_db_early     (bar_arb_db_valid),
      .state_arb_db_ready     (arb_bar_db_ready),
      .arb_state_db_valid     (db_valid_s1),
      .arb_state_db           (db_s1),
      .arb_mbx_event_valid    (arb_mbx_event_valid),
      .mbx_arb_event_ready    (mbx_arb_event_ready),
      .arb_mbx_event          (arb_mbx_event),
      .arb_state_db_cq_tail   (db_cq_tail_s1),
      .arb_cpl_cq_head        (arb_cpl_cq_head),
      .arb_state_lookup_valid (chosen_valid_s2),
      .arb_state_lookup_qid   (QID_W'(chosen_index_s2)),
      .arb_state_lookup_cqid  (chosen_cqid_s2),
      .arb_state_commit_valid (admit_valid_s3),
      .arb_state_commit_qid   (admit_s3.qid),
      .arb_state_commit_cqid  (decision_s3.cqid),
      .arb_state_commit_io    (decision_s3.io),
      .arb_state_commit_count (admit_s3.count),
      .arb_state_commit_own   (take_own_s3),
      .arb_state_pool_ok      (pool_ok_q),
      .fetch_arb_fetched_valid(fetch_arb_fetched_valid),
      .fetch_arb_fetched      (fetch_arb_fetched),
      .cpl_all_release_valid  (cpl_all_release_valid),
      .cpl_all_release        (cpl_all_release),
      .mbx_arb_stat_qid       (mbx_arb_stat_qid),
      .arb_mbx_stat_inflight  (arb_mbx_stat_inflight),
      .arb_ctrl_inflight      (arb_ctrl_inflight),
      .arb_ctrl_stat_busy     (arb_ctrl_stat_busy),
      .state_sq_enable        (sq_enable),
      .state_sq_stop          (sq_stop),
      .state_sq_reserved      (sq_reserved),
      .state_sq_prio          (sq_prio),
      .state_sq_group         (sq_group),
      .state_sq_group_onehot  (sq_group_onehot),
      .state_sq_cqid          (sq_cqid),
      .state_sq_avail         (sq_avail),
      .state_sq_pending       (sq_pending),
      .state_sq_unfetched     (sq_unfetched),
      .state_sq_own_used      (sq_own_used),
      .state_sq_owed          (sq_owed),
      .state_cq_room          (cq_room),
      .state_cq_room_ok       (cq_room_ok),
      .state_pool_release     (state_pool_release),
      .state_pool_hold        (state_pool_hold),
      .state_pool_unhold      (state_pool_unhold),
      .state_pool_unhold_count(state_pool_unhold_count),
      .state_urgent_refused   (state_urgent_refused)
  );

  // SHARED TAG POOL
  // The pool register takes an admission one cycle late, so the count stage
  // sees it less the admission still in the output stage. The 8 tags of a
  // reserved CREATE come off it one cycle late as well, which keeps the
  // configuration port out of the adder, and the count stage sees them off
  // from the cycle after the CREATE, as before.
  logic signed [SHARED_W-1:0] shared_base_q;  // without the hold of the last cycle
  logic                       hold_q;
  logic signed [SHARED_W-1:0] shared_free;  // below zero while a new reservation is owed
  logic signed [SHARED_W-1:0] shared_now;
  logic        [  LEVELS-1:0] shared_levels;  // bit k set when k + 1 tags are free

  assign shared_free = shared_base_q - (hold_q ? SHARED_W'(OWN_TAGS) : '0);
  assign shared_now  = shared_free - (admit_valid_s3 ? SHARED_W'(take_shared_s3) : '0);

  always_comb begin
    for (int k = 0; k < LEVELS; k++) begin
      shared_levels[k] = (shared_now > SHARED_W'(k));
    end
  end

  // BURST LIMIT
  logic [LEVELS-1:0] burst_levels;

  always_comb begin
    for (int k = 0; k < LEVELS; k++) begin
      burst_levels[k] = (mbx_arb_cfg.burst >= 3'd3) || ((k + 1) <= (1 << mbx_arb_cfg.burst));
    end
  end

  // REGULATOR VERDICTS
  // A group is masked from its admission until the regulator has closed and
  // reopened it, so no pick uses a verdict computed before that admission.
  group_state_e [NUM_GROUPS-1:0] group_state_q;
  logic         [NUM_GROUPS-1:0] group_verdict;
  logic         [NUM_GROUPS-1:0] group_ok;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_verdict[g] = reg_arb_open[g] && (reg_arb_allow[g] != '0);
      group_ok[g] = group_verdict[g] &&
          ((group_state_q[g] == GRP_IDLE) || (group_state_q[g] == GRP_WAIT_OPEN));
    end
  end

  // ELIGIBILITY AND PICK STAGE 1
  // The queue held in stage 2 is left out so a ring does not pick it twice.
  logic [NUM_QUEUES-1:0] chosen_onehot_s2;  // the same queue, to select its state
  logic [NUM_QUEUES-1:0] eligible;
  logic [NUM_QUEUES-1:0] ring_request                                             [RINGS];
  logic                  admin_request;
  logic                  admin_s1;
  logic                  wrr_s1;

  // The verdict ports arrive late, so the group enters last, through an AND-OR
  // with the registered one-hot group of each queue instead of a mux.
  logic [NUM_QUEUES-1:0] queue_ready;
  logic [NUM_QUEUES-1:0] group_open;

  always_comb begin
    for (int i = 0; i < NUM_QUEUES; i++) begin
      logic room_ok;
      logic tags_ok;

      room_ok = (i == 0) || cq_room_ok[QIDX_W'(sq_cqid[i])];
      tags_ok = shared_levels[0] || (sq_reserved[i] && !sq_owed[i] && (sq_own_used[i] < OWN_TAGS));
      queue_ready[i] = sq_enable[i] && !sq_stop[i] && ctrl_all_run &&
          (sq_pending[i] || db_sq_early_s1[i]) &&
          (sq_unfetched[i] < admit_cnt_t'(LEVELS)) && room_ok && tags_ok &&
          !(chosen_valid_s2 && chosen_onehot_s2[i]);
      group_open[i] = (i == 0) || ((sq_group_onehot[i] & group_ok) != '0);
      eligible[i] = queue_ready[i] && group_open[i];
    end

    for (int r = 0; r < RINGS; r++) begin
      ring_request[r] = '0;
    end
    admin_request = 1'b0;
    if (!ctrl_arb_wrr) begin
      ring_request[RING_URGENT] = eligible;
    end else begin
      admin_request = eligible[0];
      for (int i = 1; i < NUM_QUEUES; i++) begin
        ring_request[int'(sq_prio[i])][i] = eligible[i];
      end
    end
  end

  // The verdicts are sampled with the eligibility that used them, REG_VERDICT_LEAD cycles
  // ahead of the admission. A later sample could grant more than the pick was based on.
  logic       [NUM_GROUPS-1:0] open_s1;
  admit_cnt_t [NUM_GROUPS-1:0] allow_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admin_s1 <= 1'b0;
      wrr_s1   <= 1'b0;
      open_s1  <= '0;
      allow_s1 <= '0;
    end else if (ctrl_all_clear) begin
      admin_s1 <= 1'b0;
      wrr_s1   <= 1'b0;
      open_s1  <= '0;
      allow_s1 <= '0;
    end else begin
      admin_s1 <= admin_request;
      wrr_s1   <= ctrl_arb_wrr;
      open_s1  <= reg_arb_open;
      allow_s1 <= reg_arb_allow;
    end
  end

  // RINGS
  logic [ RINGS-1:0] ring_found;
  logic [QIDX_W-1:0] ring_index   [RINGS];
  logic [ RINGS-1:0] ring_advance;

  for (genvar r = 0; r < RINGS; r++) begin : g_ring
    okn_arb_pick #(
        .WIDTH     (NUM_QUEUES),
        .GROUP_SIZE(17)
    ) u_pick (
        .clk          (clk),
        .rst_n        (rst_n),
        .clear        (ctrl_all_clear),
        .req          (ring_request[r]),
        .advance_valid(ring_advance[r]),
        .advance_index(chosen_index_s2),
        .found        (ring_found[r]),
        .index        (ring_index[r])
    );
  end

  // PICK STAGE 2 CLASS
  logic [         1:0] wrr_class_q;  // 0 high, 1 medium, 2 low
  logic [CREDIT_W-1:0] wrr_credit_q;  // commands left in the class turn
  logic [         1:0] class_pick;
  logic                class_found;
  logic [CREDIT_W-1:0] class_credit;
  logic [CREDIT_W-1:0] class_weight                                              [3];
  logic                chosen_found;
  logic [  QIDX_W-1:0] chosen_index;
  logic                chosen_wrr;
  logic [         2:0] chosen_ring;  // RINGS when the admin queue is taken alone

  function automatic int unsigned next_class(logic [1:0] current, int unsigned step);
    int unsigned sum;
    sum = int'(current) + step;
    return (sum >= 3) ? sum - 3 : sum;
  endfunction

  assign class_weight[0] = CREDIT_W'(mbx_arb_cfg.hpw) + 1'b1;
  assign class_weight[1] = CREDIT_W'(mbx_arb_cfg.mpw) + 1'b1;
  assign class_weight[2] = CREDIT_W'(mbx_arb_cfg.lpw) + 1'b1;

  always_comb begin
    class_pick   = wrr_class_q;
    class_found  = 1'b0;
    class_credit = wrr_credit_q;
    if (ring_found[int'(wrr_class_q)+1] && (wrr_credit_q != '0)) begin
      class_found = 1'b1;
    end else begin
      for (int step = 3; step >= 1; step--) begin
        if (ring_found[next_class(wrr_class_q, step)+1]) begin
          class_pick  = 2'(next_class(wrr_class_q, step));
          class_found = 1'b1;
        end
      end
      class_credit = class_weight[class_pick];
    end
  end

  always_comb begin
    chosen_found = 1'b0;
    chosen_index = '0;
    chosen_wrr   = 1'b0;
    chosen_ring  = 3'(RINGS);
    if (!wrr_s1) begin
      chosen_found = ring_found[RING_URGENT];
      chosen_index = ring_index[RING_URGENT];
      chosen_ring  = 3'(RING_URGENT);
    end else if (admin_s1) begin
      chosen_found = 1'b1;
    end else if (ring_found[RING_URGENT]) begin
      chosen_found = 1'b1;
      chosen_index = ring_index[RING_URGENT];
      chosen_ring  = 3'(RING_URGENT);
    end else if (class_found) begin
      chosen_found = 1'b1;
      chosen_index = ring_index[int'(class_pick)+1];
      chosen_ring  = 3'(int'(class_pick) + 1);
      chosen_wrr   = 1'b1;
    end
  end

  // The CQ and group of the pick are looked up here as well, so the count stage
  // selects room and allowance from flops instead of through a second mux.
  logic                        chosen_wrr_s2;
  logic       [           2:0] chosen_ring_s2;
  logic       [           1:0] class_pick_s2;
  logic       [  CREDIT_W-1:0] class_credit_s2;
  group_t                      chosen_group_s2;
  logic       [NUM_QUEUES-1:0] chosen_cq_onehot_s2;
  logic       [NUM_GROUPS-1:0] open_s2;
  admit_cnt_t [NUM_GROUPS-1:0] allow_s2;
  qid_t                        chosen_cqid;
  group_t                      chosen_group;

  assign chosen_cqid  = sq_cqid[chosen_index];
  assign chosen_group = sq_group[chosen_index];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chosen_valid_s2     <= 1'b0;
      chosen_index_s2     <= '0;
      chosen_onehot_s2    <= '0;
      chosen_wrr_s2       <= 1'b0;
      chosen_ring_s2      <= '0;
      class_pick_s2       <= '0;
      class_credit_s2     <= '0;
      chosen_cqid_s2      <= '0;
      chosen_group_s2     <= '0;
      chosen_cq_onehot_s2 <= '0;
      open_s2             <= '0;
      allow_s2            <= '0;
    end else if (ctrl_all_clear) begin
      chosen_valid_s2 <= 1'b0;
      open_s2         <= '0;
      allow_s2        <= '0;
    end else begin
      chosen_valid_s2 <= chosen_found;
      open_s2         <= open_s1;
      allow_s2        <= allow_s1;
      if (chosen_found) begin
        chosen_index_s2 <= chosen_index;
        for (int i = 0; i < NUM_QUEUES; i++) begin
          chosen_onehot_s2[i]    <= (chosen_index == QIDX_W'(i));
          chosen_cq_onehot_s2[i] <= (QIDX_W'(chosen_cqid) == QIDX_W'(i));
        end
        chosen_wrr_s2   <= chosen_wrr;
        chosen_ring_s2  <= chosen_ring;
        class_pick_s2   <= class_pick;
        class_credit_s2 <= class_credit;
        chosen_cqid_s2  <= chosen_cqid;
        chosen_group_s2 <= chosen_group;
      end
    end
  end

  // PICK STAGE 3 COUNT
  // The one-hot copies keep the select fanout low ahead of the count.
  logic                      chosen_io;
  admit_cnt_t                chosen_avail;
  admit_cnt_t                chosen_unfetched;
  admit_cnt_t                chosen_own_used;
  logic                      chosen_reserved;
  logic                      chosen_owed;
  logic                      chosen_own_ok;
  logic                      chosen_enable;
  logic                      chosen_stop;
  admit_cnt_t                chosen_room;
  logic       [  LEVELS-1:0] chosen_avail_levels;
  logic                      admit_nonzero;
  admit_cnt_t                admit_count;
  admit_cnt_t                take_own;
  admit_cnt_t                take_shared;
  logic       [CREDIT_W-1:0] credit_next;
  logic                      chosen_blocked;
  logic                      admit_go;

  always_comb begin
    chosen_avail     = '0;
    chosen_unfetched = '0;
    chosen_own_used  = '0;
    chosen_reserved  = 1'b0;
    chosen_owed      = 1'b0;
    chosen_enable    = 1'b0;
    chosen_stop      = 1'b0;
    chosen_room      = '0;
    for (int i = 0; i < NUM_QUEUES; i++) begin
      if (chosen_onehot_s2[i]) begin
        chosen_avail     = chosen_avail | sq_avail[i];
        chosen_unfetched = chosen_unfetched | sq_unfetched[i];
        chosen_own_used  = chosen_own_used | sq_own_used[i];
        chosen_reserved  = chosen_reserved | sq_reserved[i];
        chosen_owed      = chosen_owed | sq_owed[i];
        chosen_enable    = chosen_enable | sq_enable[i];
        chosen_stop      = chosen_stop | sq_stop[i];
      end
      if (chosen_cq_onehot_s2[i]) begin
        chosen_room = chosen_room | cq_room[i];
      end
    end
    for (int k = 0; k < LEVELS; k++) begin
      chosen_avail_levels[k] = (chosen_avail > admit_cnt_t'(k));
    end
  end

  assign chosen_io = !chosen_onehot_s2[0];
  assign chosen_own_ok = chosen_reserved && !chosen_owed;

  okn_queue_arb_count #(
      .CREDIT_W(CREDIT_W)
  ) u_count (
      .pick_avail_levels(chosen_avail_levels),
      .pick_unfetched   (chosen_unfetched),
      .pick_own_used    (chosen_own_used),
      .pick_own_ok      (chosen_own_ok),
      .pick_io          (chosen_io),
      .pick_room        (chosen_room),
      .pick_open        (open_s2[GIDX_W'(chosen_group_s2)]),
      .pick_allow       (allow_s2[GIDX_W'(chosen_group_s2)]),
      .pick_wrr         (chosen_wrr_s2),
      .pick_credit      (class_credit_s2),
      .shared_levels    (shared_levels),
      .burst_levels     (burst_levels),
      .count_nonzero    (admit_nonzero),
      .count            (admit_count),
      .count_own        (take_own),
      .count_shared     (take_shared),
      .credit_next      (credit_next)
  );

  // A weighted pick made while the class turn was being updated is dropped and
  // picked again from the new turn. A pick whose SQ is deleted or created in
  // this cycle is dropped, because its admission would land on the new state.
  logic cfg_names_pick;

  assign cfg_names_pick = ctrl_all_qcfg_valid && !ctrl_all_qcfg.is_cq &&
      ((ctrl_all_qcfg.op == QOP_CREATE) || (ctrl_all_qcfg.op == QOP_DELETE)) &&
      (ctrl_all_qcfg.qid == QID_W'(chosen_index_s2));

  always_comb begin
    chosen_blocked = !ctrl_all_run || !chosen_enable || chosen_stop || cfg_names_pick;
    if (decision_s3.valid && (decision_s3.qid == QID_W'(chosen_index_s2))) begin
      chosen_blocked = 1'b1;
    end
    if (decision_s3.valid && decision_s3.io && chosen_io &&
        (decision_s3.cqid == chosen_cqid_s2)) begin
      chosen_blocked = 1'b1;
    end
    if (level_valid_s4 && (level_qid_s4 == QID_W'(chosen_index_s2))) begin
      chosen_blocked = 1'b1;
    end
    if (level_valid_s4 && level_io_s4 && chosen_io && (level_cqid_s4 == chosen_cqid_s2)) begin
      chosen_blocked = 1'b1;
    end
    if (decision_s3.valid && decision_s3.wrr && chosen_wrr_s2) begin
      chosen_blocked = 1'b1;
    end
    if (chosen_io && decision_s3.valid && decision_s3.io &&
        (decision_s3.group == chosen_group_s2)) begin
      chosen_blocked = 1'b1;
    end
    if (chosen_io && regulated_s4 && (regulated_group_s4 == chosen_group_s2)) begin
      chosen_blocked = 1'b1;
    end
  end

  assign admit_go = chosen_valid_s2 && !chosen_blocked && admit_nonzero;

  for (genvar r = 0; r < RINGS; r++) begin : g_advance
    assign ring_advance[r] = admit_go && (chosen_ring_s2 == 3'(r));
  end

  // CLASS TURN
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrr_class_q  <= '0;
      wrr_credit_q <= '0;
    end else if (ctrl_all_clear) begin
      wrr_class_q  <= '0;
      wrr_credit_q <= '0;
    end else if (admit_go && chosen_wrr_s2) begin
      wrr_class_q  <= class_pick_s2;
      wrr_credit_q <= credit_next;
    end
  end

  // ADMISSION OUTPUT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_valid_s3     <= 1'b0;
      reg_admit_valid_s3 <= 1'b0;
      admit_s3           <= '0;
      take_own_s3        <= '0;
      take_shared_s3     <= '0;
      decision_s3        <= '0;
      regulated_s4       <= 1'b0;
      regulated_group_s4 <= '0;
    end else if (ctrl_all_clear) begin
      admit_valid_s3     <= 1'b0;
      reg_admit_valid_s3 <= 1'b0;
      decision_s3        <= '0;
      regulated_s4       <= 1'b0;
    end else begin
      admit_valid_s3     <= admit_go;
      reg_admit_valid_s3 <= admit_go && chosen_io;
      decision_s3.valid  <= admit_go;
      regulated_s4       <= decision_s3.valid && decision_s3.io;
      regulated_group_s4 <= decision_s3.group;
      if (admit_go) begin
        admit_s3.qid      <= QID_W'(chosen_index_s2);
        admit_s3.count    <= admit_count;
        admit_s3.admin    <= !chosen_io;
        admit_s3.urgent   <= chosen_io && chosen_reserved;
        take_own_s3       <= take_own;
        take_shared_s3    <= take_shared;
        decision_s3.io    <= chosen_io;
        decision_s3.wrr   <= chosen_wrr_s2;
        decision_s3.qid   <= QID_W'(chosen_index_s2);
        decision_s3.cqid  <= chosen_cqid_s2;
        decision_s3.group <= chosen_group_s2;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_valid_s4 <= 1'b0;
      level_io_s4    <= 1'b0;
      level_qid_s4   <= '0;
      level_cqid_s4  <= '0;
    end else if (ctrl_all_clear) begin
      level_valid_s4 <= 1'b0;
    end else begin
      level_valid_s4 <= decision_s3.valid;
      if (decision_s3.valid) begin
        level_io_s4   <= decision_s3.io;
        level_qid_s4  <= decision_s3.qid;
        level_cqid_s4 <= decision_s3.cqid;
      end
    end
  end

  assign arb_fetch_admit_valid = admit_valid_s3;
  assign arb_fetch_admit = admit_s3;
  assign arb_reg_admit_valid = reg_admit_valid_s3;
  assign arb_reg_admit.group = decision_s3.group;
  assign arb_reg_admit.count = admit_s3.count;

  // OWED RELEASE
  // The pool sign is registered before it clears the owed bits, which keeps
  // their enables off the count path. A reserved CREATE in the sampled cycle
  // has not yet taken its 8, so that sample clears nothing.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_ok_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      pool_ok_q <= 1'b0;
    end else begin
      pool_ok_q <= !shared_now[SHARED_W-1] && !state_pool_hold;
    end
  end

  // SHARED POOL UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shared_base_q <= SHARED_W'(NUM_CMD_TAGS);
      hold_q        <= 1'b0;
    end else if (ctrl_all_clear) begin
      shared_base_q <= SHARED_W'(NUM_CMD_TAGS);
      hold_q        <= 1'b0;
    end else begin
      shared_base_q <= shared_now + SHARED_W'(state_pool_release)
          + (state_pool_unhold ? SHARED_W'(state_pool_unhold_count) : '0);
      hold_q <= state_pool_hold;
    end
  end

  // GROUP ADMISSION IN FLIGHT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        group_state_q[g] <= GRP_IDLE;
      end
    end else if (ctrl_all_clear) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        group_state_q[g] <= GRP_IDLE;
      end
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (admit_go && chosen_io && (GIDX_W'(chosen_group_s2) == GIDX_W'(g))) begin
          group_state_q[g] <= GRP_SENT;
        end else begin
          unique case (group_state_q[g])
            GRP_SENT:       group_state_q[g] <= GRP_WAIT_CLOSE;
            GRP_WAIT_CLOSE: if (!group_verdict[g]) group_state_q[g] <= GRP_WAIT_OPEN;
            GRP_WAIT_OPEN:  if (group_verdict[g]) group_state_q[g] <= GRP_IDLE;
            default:        group_state_q[g] <= GRP_IDLE;
          endcase
        end
      end
    end
  end

  // BYTE CHARGES
  logic          charge_valid_s1;
  group_charge_t charge_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_valid_s1 <= 1'b0;
      charge_s1       <= '0;
    end else if (ctrl_all_clear) begin
      charge_valid_s1 <= 1'b0;
    end else begin
      charge_valid_s1 <= parse_arb_charge_valid;
      if (parse_arb_charge_valid) begin
        charge_s1.group <= (parse_arb_charge.qid < QID_W'(NUM_QUEUES)) ?
            sq_group[QIDX_W'(parse_arb_charge.qid)] : '0;
        charge_s1.length_units <= parse_arb_charge.length_units;
      end
    end
  end

  assign arb_reg_charge_valid = charge_valid_s1;
  assign arb_reg_charge = charge_s1;

endmodule
