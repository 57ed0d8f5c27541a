// Directed cases for okn_queue_arb from the protocol model runs, chosen with +TEST=<name>.
module tb_queue_arb_cases;
  import okn_pkg::*;

  localparam int unsigned NUM_QUEUES = 10;
  localparam int unsigned NUM_CMD_TAGS = 128;
  localparam int unsigned NUM_GROUPS = 8;
  localparam longint unsigned WATCHDOG_CYCLES = 20_000;
  localparam longint unsigned TAG_WATCHDOG_CYCLES = 200_000;  // tag accounting sweep
  localparam int unsigned FETCH_DELAY = 3;
  localparam int unsigned CPL_DELAY = 6;
  localparam int unsigned IDLE_ADMIT_CYCLES = 4;  // idle doorbell to admission, unit note
  // B of Q_CMD comes four cycles after the mailbox handshake, and the broadcast
  // reaches the unit one cycle after it, so three cycles after the broadcast.
  localparam int unsigned QCMD_RESPONSE_CYCLES = 3;

  // CLOCK, RESET, WATCHDOG
  logic            clk;
  logic            rst_n;
  longint unsigned cycle;
  longint unsigned watchdog;
  string           test_name;
  int unsigned     error_count;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) begin
      $display("TEST FAIL %s: watchdog expired", test_name);
      $finish;
    end
  end

  function automatic void fail(string message);
    error_count++;
    if (error_count <= 20) $display("[%0d] ERROR %s", cycle, message);
  endfunction

  // DUT
  logic                           ctrl_all_run;
  logic                           ctrl_all_clear;
  logic                           ctrl_arb_wrr;
  logic                           ctrl_all_qcfg_valid;
  queue_cfg_t                     ctrl_all_qcfg;
  arb_cfg_t                       mbx_arb_cfg;
  logic                           bar_arb_db_valid;
  logic                           arb_bar_db_ready;  // always high, the mailbox takes every event
  doorbell_t                      bar_arb_db;
  logic                           arb_mbx_event_valid;
  logic                           mbx_arb_event_ready;
  fw_event_t                      arb_mbx_event;
  qptr_t         [NUM_QUEUES-1:0] cpl_arb_cq_tail;
  qptr_t         [NUM_QUEUES-1:0] arb_cpl_cq_head;
  logic                           arb_fetch_admit_valid;
  admit_t                         arb_fetch_admit;
  logic                           fetch_arb_fetched_valid;
  fetched_t                       fetch_arb_fetched;
  logic                           cpl_all_release_valid;
  tag_release_t                   cpl_all_release;
  logic                           parse_arb_charge_valid;
  charge_t                        parse_arb_charge;
  logic                           arb_reg_admit_valid;
  group_admit_t                   arb_reg_admit;
  logic                           arb_reg_charge_valid;
  group_charge_t                  arb_reg_charge;
  logic          [NUM_GROUPS-1:0] reg_arb_open;
  admit_cnt_t    [NUM_GROUPS-1:0] reg_arb_allow;
  qid_t                           mbx_arb_stat_qid;
  logic          [   CMD_TAG_W:0] arb_mbx_stat_inflight;
  logic          [   CMD_TAG_W:0] arb_ctrl_inflight;
  logic                           arb_ctrl_stat_busy;

  okn_queue_arb #(
      .NUM_QUEUES  (NUM_QUEUES),
      .NUM_CMD_TAGS(NUM_CMD_TAGS),
      .NUM_GROUPS  (NUM_GROUPS)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctrl_all_run           (ctrl_all_run),
      .ctrl_all_clear         (ctrl_all_clear),
      .ctrl_arb_wrr           (ctrl_arb_wrr),
      .ctrl_all_qcfg_valid    (ctrl_all_qcfg_valid),
      .ctrl_all_qcfg          (ctrl_all_qcfg),
      .mbx_arb_cfg            (mbx_arb_cfg),
      .bar_arb_db_valid       (bar_arb_db_valid),
      .arb_bar_db_ready       (arb_bar_db_ready),
      .bar_arb_db             (bar_arb_db),
      .arb_mbx_event_valid    (arb_mbx_event_valid),
      .mbx_arb_event_ready    (mbx_arb_event_ready),
      .arb_mbx_event          (arb_mbx_event),
      .cpl_arb_cq_tail        (cpl_arb_cq_tail),
      .arb_cpl_cq_head        (arb_cpl_cq_head),
      .arb_fetch_admit_valid  (arb_fetch_admit_valid),
      .arb_fetch_admit        (arb_fetch_admit),
      .fetch_arb_fetched_valid(fetch_arb_fetched_valid),
      .fetch_arb_fetched      (fetch_arb_fetched),
      .cpl_all_release_valid  (cpl_all_release_valid),
      .cpl_all_release        (cpl_all_release),
      .parse_arb_charge_valid (parse_arb_charge_valid),
      .parse_arb_charge       (parse_arb_charge),
      .arb_reg_admit_valid    (arb_reg_admit_valid),
      .arb_reg_admit          (arb_reg_admit),
      .arb_reg_charge_valid   (arb_reg_charge_valid),
      .arb_reg_charge         (arb_reg_charge),
      .reg_arb_open           (reg_arb_open),
      .reg_arb_allow          (reg_arb_allow),
      .mbx_arb_stat_qid       (mbx_arb_stat_qid),
      .arb_mbx_stat_inflight  (arb_mbx_stat_inflight),
      .arb_ctrl_inflight      (arb_ctrl_inflight),
      .arb_ctrl_stat_busy     (arb_ctrl_stat_busy)
  );

  // QUEUE MODEL
  // Inputs change and outputs are sampled at the falling edge, so a value
  // driven and an output seen at one falling edge belong to the same cycle.
  int unsigned sq_cq          [NUM_QUEUES];
  int unsigned sq_group       [NUM_QUEUES];
  int unsigned sq_size        [NUM_QUEUES];
  int unsigned sq_tail        [NUM_QUEUES];
  int unsigned sq_admitted    [NUM_QUEUES];  // entries, since the queue was created
  int unsigned sq_released    [NUM_QUEUES];
  longint      sq_last_admit  [NUM_QUEUES];
  int unsigned cq_size        [NUM_QUEUES];  // entries minus one
  int unsigned cq_head        [NUM_QUEUES];
  int unsigned cq_tail        [NUM_QUEUES];
  int unsigned cq_owed        [NUM_QUEUES];  // admitted, CQE not yet written
  bit          release_hold   [NUM_QUEUES];
  int unsigned sq_fetched     [NUM_QUEUES];  // entries reported fetched, never reset
  int unsigned sq_dropped     [NUM_QUEUES];  // admitted entries dropped by a CREATE
  int unsigned sq_refused     [NUM_QUEUES];  // CREATEs refused on the busy bit
  bit          sq_last_urgent [NUM_QUEUES];  // urgent flag of the last admission
  bit          last_refused;
  longint      sq_create_cycle[NUM_QUEUES];
  bit          auto_cqe;

  typedef struct {
    longint      due;
    int unsigned qid;
    int unsigned count;
  } job_t;

  job_t fetch_jobs[$];
  job_t cqe_jobs[$];
  job_t release_jobs[$];
  job_t timed_releases[$];  // released in exactly the cycle named by due
  sq_prio_e create_prio;

  function automatic int unsigned cq_posted(int unsigned c);
    return (cq_tail[c] + cq_size[c] + 1 - cq_head[c]) % (cq_size[c] + 1);
  endfunction

  // free entries less the completions owed, from the interface rules
  function automatic int cq_room(int unsigned c);
    return int'(cq_size[c]) - int'(cq_posted(c)) - int'(cq_owed[c]);
  endfunction

  // ADMISSION MONITOR AND FETCH MODEL
  always @(negedge clk) begin
    if (rst_n) begin
      fetch_arb_fetched_valid = 1'b0;
      // The fetch unit clears the pending entries of an SQ at its CREATE, so an
      // entry admitted up to that cycle and not yet reported is dropped.
      while (fetch_jobs.size() != 0 && fetch_jobs[0].due <= longint'(cycle) &&
             fetch_jobs[0].due - FETCH_DELAY <= sq_create_cycle[fetch_jobs[0].qid] &&
             sq_create_cycle[fetch_jobs[0].qid] < fetch_jobs[0].due) begin
        sq_dropped[fetch_jobs[0].qid] += fetch_jobs[0].count;
        void'(fetch_jobs.pop_front());
      end
      if (fetch_jobs.size() != 0 && fetch_jobs[0].due <= longint'(cycle)) begin
        job_t job;
        job = fetch_jobs.pop_front();
        fetch_arb_fetched_valid = 1'b1;
        fetch_arb_fetched.qid = qid_t'(job.qid);
        fetch_arb_fetched.count = admit_cnt_t'(job.count);
        sq_fetched[job.qid] += job.count;
        job.due = longint'(cycle) + CPL_DELAY;
        if (auto_cqe) cqe_jobs.push_back(job);
      end

      if (arb_fetch_admit_valid) begin
        job_t        job;
        int unsigned q;
        q = arb_fetch_admit.qid;
        job.due = longint'(cycle) + FETCH_DELAY;
        job.qid = q;
        job.count = arb_fetch_admit.count;
        fetch_jobs.push_back(job);
        sq_admitted[q] += arb_fetch_admit.count;
        sq_last_admit[q]  = longint'(cycle);
        sq_last_urgent[q] = arb_fetch_admit.urgent;
        if (q != 0) cq_owed[sq_cq[q]] += arb_fetch_admit.count;
        if (sq_admitted[q] > sq_tail[q]) begin
          fail($sformatf("SQ %0d admitted %0d entries with %0d rung", q, sq_admitted[q], sq_tail[q]
               ));
        end
        if (q != 0 && cq_room(sq_cq[q]) < 0) begin
          fail($sformatf(
               "SQ %0d admitted %0d past the room of CQ %0d", q, arb_fetch_admit.count, sq_cq[q]));
        end
      end
      if (arb_mbx_event_valid) fail($sformatf("unexpected event kind %0d", arb_mbx_event.kind));
    end
  end

  // COMPLETION MODEL
  // Each fetched entry gets its CQE some cycles later and releases its tag a cycle after that.
  always @(negedge clk) begin
    if (rst_n) begin
      cpl_all_release_valid = 1'b0;
      if (cqe_jobs.size() != 0 && cqe_jobs[0].due <= longint'(cycle)) begin
        job_t        job;
        int unsigned c;
        job = cqe_jobs[0];
        c = sq_cq[job.qid];
        cq_tail[c] = (cq_tail[c] + 1) % (cq_size[c] + 1);
        cpl_arb_cq_tail[c] = qptr_t'(cq_tail[c]);
        cq_owed[c]--;
        release_jobs.push_back('{due: longint'(cycle) + 1, qid: job.qid, count: 1});
        if (cqe_jobs[0].count > 1) cqe_jobs[0].count--;
        else void'(cqe_jobs.pop_front());
      end
      foreach (timed_releases[k]) begin
        if (timed_releases[k].due == longint'(cycle)) begin
          cpl_all_release_valid = 1'b1;
          cpl_all_release.sqid  = qid_t'(timed_releases[k].qid);
          cpl_all_release.tag   = '0;
          sq_released[timed_releases[k].qid]++;
          timed_releases.delete(k);
          break;
        end
      end
      for (int k = 0; k < release_jobs.size() && !cpl_all_release_valid; k++) begin
        if (release_jobs[k].due <= longint'(cycle) && !release_hold[release_jobs[k].qid]) begin
          cpl_all_release_valid = 1'b1;
          cpl_all_release.sqid  = qid_t'(release_jobs[k].qid);
          cpl_all_release.tag   = cmd_tag_t'(k);
          sq_released[release_jobs[k].qid]++;
          release_jobs.delete(k);
          break;
        end
      end
    end
  end

  // REGULATOR MODEL
  // A group reads closed from the cycle after an admission is reported and its
  // verdict is written back close_cycles later. Every write-back is a new grant.
  int unsigned group_allow  [NUM_GROUPS];
  int unsigned close_cycles;
  longint      group_reopen [NUM_GROUPS];
  int unsigned group_grant  [NUM_GROUPS];
  int unsigned grant_history[NUM_GROUPS] [$];  // grant read in each cycle, zero when closed
  int unsigned grants_used  [NUM_GROUPS] [$];

  // The verdict behind an admission is the one read REG_VERDICT_LEAD cycles
  // earlier, so each admission is checked against the grant read then.
  function automatic void check_grant(int unsigned g, int unsigned count);
    int unsigned depth;
    int unsigned grant;
    depth = grant_history[g].size();
    grant = (depth >= REG_VERDICT_LEAD) ? grant_history[g][depth-REG_VERDICT_LEAD] : 0;
    if (grant == 0) begin
      fail($sformatf("group %0d admitted on a closed verdict", g));
      return;
    end
    foreach (grants_used[g][k]) begin
      if (grants_used[g][k] == grant) begin
        fail($sformatf("group %0d admitted twice on grant %0d", g, grant));
        return;
      end
    end
    grants_used[g].push_back(grant);
    if (count > group_allow[g]) begin
      fail($sformatf("group %0d admitted %0d past its allowance %0d", g, count, group_allow[g]));
    end
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        bit open;
        if (arb_reg_admit_valid && (int'(arb_reg_admit.group) == g)) begin
          check_grant(g, arb_reg_admit.count);
        end
        if (longint'(cycle) == group_reopen[g]) group_grant[g]++;
        open = longint'(cycle) >= group_reopen[g];
        reg_arb_open[g] = open;
        reg_arb_allow[g] = open ? admit_cnt_t'(group_allow[g]) : '0;
        grant_history[g].push_back(open ? group_grant[g] : 0);
        if (arb_reg_admit_valid && (int'(arb_reg_admit.group) == g)) begin
          group_reopen[g] = longint'(cycle) + 1 + close_cycles;
        end
      end
    end
  end

  // DRIVER TASKS
  // The main thread owns doorbells and queue commands, one cycle per call of next_cycle.
  task automatic next_cycle();
    @(negedge clk);
    bar_arb_db_valid = 1'b0;
    ctrl_all_qcfg_valid = 1'b0;
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) next_cycle();
  endtask

  task automatic ring_sq(int unsigned q, int unsigned entries);
    sq_tail[q] += entries;
    bar_arb_db_valid = 1'b1;
    bar_arb_db = '{is_cq: 1'b0, qid: qid_t'(q), value: 16'((sq_tail[q]) % (sq_size[q] + 1))};
  endtask

  task automatic ring_cq_head(int unsigned c, int unsigned entries);
    cq_head[c] = (cq_head[c] + entries) % (cq_size[c] + 1);
    bar_arb_db_valid = 1'b1;
    bar_arb_db = '{is_cq: 1'b1, qid: qid_t'(c), value: 16'(cq_head[c])};
  endtask

  task automatic post_cqe(int unsigned c);
    cq_tail[c] = (cq_tail[c] + 1) % (cq_size[c] + 1);
    cpl_arb_cq_tail[c] = qptr_t'(cq_tail[c]);
    cq_owed[c]--;
  endtask

  // The controller refuses a CREATE of an SQ whose busy bit is high and
  // broadcasts nothing, so the busy read must already name the SQ.
  task automatic queue_cmd(int unsigned q, bit is_cq, queue_op_e op);
    last_refused = 1'b0;
    if (!is_cq && op == QOP_CREATE) begin
      if (mbx_arb_stat_qid != qid_t'(q))
        fail($sformatf("CREATE of SQ %0d without its busy read", q));
      if (arb_ctrl_stat_busy) begin
        last_refused = 1'b1;
        sq_refused[q]++;
        return;
      end
      sq_create_cycle[q] = longint'(cycle);
    end
    ctrl_all_qcfg_valid = 1'b1;
    ctrl_all_qcfg = '0;
    ctrl_all_qcfg.op = op;
    ctrl_all_qcfg.is_cq = is_cq;
    ctrl_all_qcfg.qid = qid_t'(q);
    if (op == QOP_CREATE) begin
      ctrl_all_qcfg.size  = qptr_t'(is_cq ? cq_size[q] : sq_size[q]);
      ctrl_all_qcfg.prio  = is_cq ? PRIO_HIGH : create_prio;
      ctrl_all_qcfg.cqid  = qid_t'(sq_cq[q]);
      ctrl_all_qcfg.group = group_t'(sq_group[q]);
      ctrl_all_qcfg.ien   = 1'b1;
    end
  endtask

  task automatic create_cq(int unsigned c, int unsigned size);
    cq_size[c] = size;
    cq_head[c] = 0;
    cq_tail[c] = 0;
    cq_owed[c] = 0;
    cpl_arb_cq_tail[c] = '0;
    next_cycle();
    queue_cmd(c, 1'b1, QOP_CREATE);
    next_cycle();
  endtask

  task automatic create_sq(int unsigned q, int unsigned size, int unsigned c, int unsigned g);
    sq_size[q] = size;
    sq_cq[q] = c;
    sq_group[q] = g;
    sq_tail[q] = 0;
    sq_admitted[q] = 0;
    sq_released[q] = 0;
    sq_last_admit[q] = -1;
    mbx_arb_stat_qid = qid_t'(q);
    next_cycle();
    queue_cmd(q, 1'b0, QOP_CREATE);
    if (last_refused) fail($sformatf("CREATE of SQ %0d refused", q));
    wait_cycles(3);
  endtask

  // entries admitted to an SQ within a window of cycles
  task automatic admitted_within(int unsigned q, int unsigned window, output int unsigned entries);
    int unsigned start_count;
    start_count = sq_admitted[q];
    wait_cycles(window);
    entries = sq_admitted[q] - start_count;
  endtask

  // OWED COLLISION
  // One case: an admission of one entry is output in the cycle a CQE of the
  // same CQ is written, with the CQ holding the given posted and owed entries.
  task automatic owed_pair(int unsigned q, string label);
    int unsigned c;
    int unsigned entries;
    int          room_expected;
    int unsigned spins;
    c = sq_cq[q];
    if (cq_owed[c] == 0) fail($sformatf("%s: no CQE owed to pair with", label));

    next_cycle();
    ring_sq(q, 1);
    spins = 0;
    do begin
      next_cycle();
      spins++;
    end while (!arb_fetch_admit_valid && spins < 20);
    if (!arb_fetch_admit_valid || arb_fetch_admit.qid != qid_t'(q) ||
        arb_fetch_admit.count != admit_cnt_t'(1)) begin
      fail($sformatf("%s: the single entry was not admitted alone", label));
      return;
    end

    // the CQE write-back in the same cycle as the admission
    post_cqe(c);

    // two cycles later a doorbell offers more entries than the room
    wait_cycles(2);
    room_expected = cq_room(c);
    $display("[%0d] %s: pair applied, %0d posted, %0d owed, room %0d", cycle, label, cq_posted(c),
             cq_owed[c], room_expected);
    if (room_expected < 0) fail($sformatf("%s: model room below zero", label));
    ring_sq(q, room_expected + 2);
    admitted_within(q, 24, entries);
    if (int'(entries) != room_expected) begin
      fail($sformatf("%s: %0d entries admitted against a room of %0d", label, entries, room_expected
           ));
    end

    // one entry consumed gives exactly one more
    next_cycle();
    ring_cq_head(c, 1);
    admitted_within(q, 24, entries);
    if (entries != 1) begin
      fail($sformatf("%s: %0d entries admitted after one CQ entry was consumed", label, entries));
    end
  endtask

  // write every owed CQE, consume the CQ whole, and let the SQ drain
  task automatic drain_cq(int unsigned q);
    int unsigned c;
    c = sq_cq[q];
    for (
        int round = 0; round < 8 && (sq_admitted[q] != sq_tail[q] || cq_owed[c] != 0); round++
    ) begin
      wait_cycles(FETCH_DELAY + 2);
      while (cq_owed[c] != 0 && cq_posted(
          c
      ) < cq_size[c]) begin
        next_cycle();
        post_cqe(c);
      end
      next_cycle();
      ring_cq_head(c, cq_posted(c));
      wait_cycles(12);
    end
    if (sq_admitted[q] != sq_tail[q] || cq_owed[c] != 0) begin
      fail($sformatf(
           "SQ %0d did not drain: %0d of %0d admitted, %0d owed",
           q,
           sq_admitted[q],
           sq_tail[q],
           cq_owed[c]
           ));
    end
  endtask

  task automatic test_owed_collision();
    int unsigned entries;
    auto_cqe = 1'b0;
    create_cq(1, 3);
    create_sq(1, 31, 1, 1);

    // one free entry: two admitted and owed, then the pair leaves no room
    next_cycle();
    ring_sq(1, 2);
    admitted_within(1, 16, entries);
    if (entries != 2) fail($sformatf("%0d of 2 entries admitted on an empty CQ", entries));
    if (cq_room(1) != 1) fail("model: expected one free entry before the pair");
    owed_pair(1, "one free entry");
    drain_cq(1);

    // CQ empty: one owed entry, and the pair leaves one free entry
    next_cycle();
    ring_sq(1, 1);
    admitted_within(1, 16, entries);
    if (entries != 1) fail($sformatf("%0d of 1 entry admitted on an empty CQ", entries));
    if (cq_posted(1) != 0 || cq_owed[1] != 1) fail("model: expected an empty CQ with one owed");
    owed_pair(1, "empty CQ");
    drain_cq(1);
  endtask

  // STOP RACE
  // Firmware's view: B of the STOP comes QCMD_RESPONSE_CYCLES after the
  // broadcast, the first Q_INFLIGHT read returns a cycle later, and the queue is
  // deleted once a read returns zero.
  int unsigned stop_admitted_cases;

  task automatic stop_case(int unsigned q, int stop_offset);
    longint      stop_cycle;
    longint      response_cycle;
    int unsigned polled;
    int unsigned polls;
    int unsigned admitted_at_response;
    bit          doorbell_done;
    bit          stop_done;
    string       label;
    label = $sformatf("stop %0d cycles after the doorbell", stop_offset);

    create_sq(q, 15, 8, 1);
    release_hold[q]  = 1'b1;
    mbx_arb_stat_qid = qid_t'(q);
    wait_cycles(4);

    doorbell_done = 1'b0;
    stop_done = 1'b0;
    stop_cycle = 0;
    for (int k = 0; !(doorbell_done && stop_done); k++) begin
      next_cycle();
      if (k == ((stop_offset < 0) ? -stop_offset : 0)) begin
        ring_sq(q, 1);
        doorbell_done = 1'b1;
      end
      if (k == ((stop_offset < 0) ? 0 : stop_offset)) begin
        queue_cmd(q, 1'b0, QOP_STOP);
        stop_cycle = longint'(cycle);
        stop_done  = 1'b1;
      end
    end

    // B of the STOP, then the first poll
    while (longint'(cycle) < stop_cycle + QCMD_RESPONSE_CYCLES) next_cycle();
    response_cycle = longint'(cycle);
    admitted_at_response = sq_admitted[q];
    next_cycle();
    polled = 32'(arb_mbx_stat_inflight);
    if (polled != sq_admitted[q] - sq_released[q]) begin
      fail($sformatf(
           "%s: first Q_INFLIGHT poll read %0d with %0d admitted",
           label,
           polled,
           sq_admitted[q] - sq_released[q]
           ));
    end
    if (sq_admitted[q] > 1) fail($sformatf("%s: %0d entries admitted of 1", label, sq_admitted[q]));
    if (stop_offset >= int'(IDLE_ADMIT_CYCLES) && sq_admitted[q] != 1) begin
      fail($sformatf("%s: the entry picked before the stop was not admitted", label));
    end
    if (sq_admitted[q] != 0) stop_admitted_cases++;

    // completions, then polls until zero, then delete
    release_hold[q] = 1'b0;
    polls = 0;
    do begin
      wait_cycles(2);
      polled = 32'(arb_mbx_stat_inflight);
      polls++;
    end while (polled != 0 && polls < 100);
    if (polled != 0) fail($sformatf("%s: Q_INFLIGHT never read zero", label));
    if (sq_released[q] != sq_admitted[q]) begin
      fail($sformatf(
           "%s: delete with %0d of %0d admitted entries complete",
           label,
           sq_released[q],
           sq_admitted[q]
           ));
    end
    next_cycle();
    queue_cmd(q, 1'b0, QOP_DELETE);
    wait_cycles(20);

    if (sq_admitted[q] != admitted_at_response) begin
      fail($sformatf("%s: SQ admitted after the STOP response", label));
    end
    if (sq_last_admit[q] >= response_cycle) begin
      fail($sformatf(
           "%s: admission at cycle %0d, STOP response at %0d",
           label,
           sq_last_admit[q],
           response_cycle
           ));
    end
    $display("[%0d] %s: %0d admitted, response at %0d, deleted after %0d polls", cycle, label,
             sq_admitted[q], response_cycle, polls);
  endtask

  task automatic test_stop_race();
    int offsets[$];
    auto_cqe = 1'b1;
    create_cq(8, 63);
    stop_admitted_cases = 0;
    offsets = '{1, 0, 2, 3, 4, 5, -1};
    foreach (offsets[k]) stop_case(k + 1, offsets[k]);
    if (stop_admitted_cases == 0) fail("no case admitted its entry ahead of the stop");
  endtask

  // GROUP ALLOWANCE
  // Two SQs of one group on their own CQs, allowance one, verdict written back
  // close_cycles after each admission.
  task automatic allowance_case(int unsigned gap, int unsigned writeback, string label);
    int unsigned start_grant;
    int unsigned first_sq;
    int unsigned second_sq;
    longint      first_cycle;
    longint      first_writeback;
    int unsigned admitted_before;

    close_cycles = writeback - 1;
    start_grant = group_grant[3];
    admitted_before = sq_admitted[1] + sq_admitted[2];
    wait_cycles(4);

    // One doorbell port, so both SQs become ready in one cycle by ringing
    // them while the group is closed and writing the verdict back after.
    if (gap == 0) begin
      group_reopen[3] = longint'(watchdog);
      wait_cycles(2);
      next_cycle();
      ring_sq(1, 1);
      next_cycle();
      ring_sq(2, 1);
      wait_cycles(6);
      group_reopen[3] = longint'(cycle) + 1;
    end else begin
      next_cycle();
      ring_sq(1, 1);
      wait_cycles(gap);
      ring_sq(2, 1);
    end

    wait_cycles(60);
    if (sq_admitted[1] + sq_admitted[2] != admitted_before + 2) begin
      fail($sformatf(
           "%s: %0d of 2 entries admitted", label, sq_admitted[1] + sq_admitted[2] - admitted_before
           ));
      return;
    end
    first_sq = (sq_last_admit[1] <= sq_last_admit[2]) ? 1 : 2;
    second_sq = 3 - first_sq;
    first_cycle = sq_last_admit[first_sq];
    first_writeback = first_cycle + writeback;

    // the second admission reads a verdict written back after the first
    if (sq_last_admit[second_sq] < first_writeback + REG_VERDICT_LEAD) begin
      fail($sformatf(
           "%s: SQ %0d admitted at %0d, first admission at %0d, write-back at %0d",
           label,
           second_sq,
           sq_last_admit[second_sq],
           first_cycle,
           first_writeback
           ));
    end
    if (group_grant[3] - start_grant < 2) begin
      fail($sformatf("%s: two admissions on %0d grants", label, group_grant[3] - start_grant));
    end
    $display("[%0d] %s: SQ %0d at %0d, SQ %0d at %0d", cycle, label, first_sq, first_cycle,
             second_sq, sq_last_admit[second_sq]);
  endtask

  task automatic test_group_allowance();
    auto_cqe = 1'b1;
    group_allow[3] = 1;
    close_cycles = 1;
    create_cq(1, 7);
    create_cq(2, 7);
    create_sq(1, 15, 1, 3);
    create_sq(2, 15, 2, 3);
    allowance_case(0, 2, "doorbells in one cycle");
    allowance_case(1, 2, "doorbells one cycle apart");
    allowance_case(0, 5, "write-back after five cycles");
    allowance_case(1, 3, "write-back after three cycles");
  endtask

  // RECREATE
  // A queue deleted with rung entries and its CQ deleted with room left are
  // created again smaller, and the new queue must start from nothing.
  task automatic test_recreate();
    int unsigned entries;
    auto_cqe = 1'b0;

    // first I/O command after reset
    create_cq(1, 15);
    create_sq(1, 31, 1, 1);
    next_cycle();
    ring_sq(1, 1);
    admitted_within(1, 16, entries);
    if (entries != 1)
      fail($sformatf("first command after reset: %0d of 1 entry admitted", entries));
    drain_cq(1);

    // entries rung on a stopped SQ stay unadmitted through DELETE
    next_cycle();
    queue_cmd(1, 1'b0, QOP_STOP);
    wait_cycles(2);
    ring_sq(1, 5);
    admitted_within(1, 16, entries);
    if (entries != 0) fail($sformatf("%0d entries admitted on a stopped SQ", entries));
    next_cycle();
    queue_cmd(1, 1'b0, QOP_DELETE);
    next_cycle();
    queue_cmd(1, 1'b1, QOP_DELETE);
    wait_cycles(2);

    // the first command is still in flight, so the SQ is not idle yet
    mbx_arb_stat_qid = qid_t'(1);
    next_cycle();
    queue_cmd(1, 1'b0, QOP_CREATE);
    if (!last_refused) fail("CREATE of a deleted SQ with a command in flight taken");
    release_fetched(1);

    // created again with a CQ of two entries
    create_cq(1, 2);
    create_sq(1, 31, 1, 1);
    admitted_within(1, 16, entries);
    if (entries != 0) fail($sformatf("%0d entries admitted before any doorbell", entries));
    mbx_arb_stat_qid = qid_t'(1);
    wait_cycles(2);
    if (arb_mbx_stat_inflight != '0) begin
      fail($sformatf("Q_INFLIGHT reads %0d after CREATE", arb_mbx_stat_inflight));
    end
    next_cycle();
    ring_sq(1, 4);
    admitted_within(1, 16, entries);
    if (entries != 2) fail($sformatf("%0d entries admitted against a new CQ of two", entries));
    $display("[%0d] recreate: first command admitted, new SQ admitted %0d on a CQ of three entries",
             cycle, entries);
    drain_cq(1);
  endtask

  // DELETE AND RELEASE
  // The shared pool is measured by ringing a plain SQ with more entries than
  // there are tags and holding every completion, so its admissions stop when
  // the pool is empty. The queue is stopped before its tags are released, so
  // the entries left over are never admitted, and then deleted.
  task automatic pool_size(output int unsigned entries);
    create_cq(3, 255);
    create_sq(3, 255, 3, 1);
    next_cycle();
    ring_sq(3, NUM_CMD_TAGS + 8);
    admitted_within(3, 800, entries);
    next_cycle();
    queue_cmd(3, 1'b0, QOP_STOP);
    wait_cycles(4);
    for (int k = 0; k < int'(entries); k++) begin
      release_jobs.push_back('{due: longint'(cycle), qid: 3, count: 1});
    end
    wait_cycles(entries + 8);
    next_cycle();
    queue_cmd(3, 1'b0, QOP_DELETE);
    next_cycle();
    queue_cmd(3, 1'b1, QOP_DELETE);
    wait_cycles(4);
  endtask

  // A reserved SQ with two commands on its own tags is deleted, and one of its
  // tags is released from three cycles before the DELETE to two cycles after.
  // An offset of -1 meets the DELETE inside the unit, because the release is
  // registered once before it reaches the own count.
  task automatic test_delete_release();
    int unsigned entries;
    longint      delete_cycle;
    auto_cqe = 1'b0;

    pool_size(entries);
    if (entries != NUM_CMD_TAGS) begin
      fail($sformatf("shared pool holds %0d of %0d tags after reset", entries, NUM_CMD_TAGS));
    end
    create_cq(2, 255);

    for (int offset = -3; offset <= 2; offset++) begin
      create_prio = PRIO_URGENT;
      create_sq(2, 15, 2, 2);
      create_prio = PRIO_HIGH;
      next_cycle();
      ring_sq(2, 2);
      admitted_within(2, 16, entries);
      if (entries != 2) fail($sformatf("offset %0d: %0d of 2 entries admitted", offset, entries));
      wait_cycles(4);

      delete_cycle = longint'(cycle) + 6;
      timed_releases.push_back('{due: delete_cycle + offset, qid: 2, count: 1});
      while (longint'(cycle) < delete_cycle) next_cycle();
      queue_cmd(2, 1'b0, QOP_DELETE);
      wait_cycles(4);
      timed_releases.push_back('{due: longint'(cycle) + 2, qid: 2, count: 1});
      wait_cycles(8);

      pool_size(entries);
      if (entries != NUM_CMD_TAGS) begin
        fail($sformatf(
             "offset %0d: shared pool holds %0d of %0d tags", offset, entries, NUM_CMD_TAGS));
      end
      $display("[%0d] delete release: offset %0d, pool %0d of %0d tags", cycle, offset, entries,
               NUM_CMD_TAGS);
    end
  endtask

  // TAG MODEL
  // The shared pool and the own tag count of every SQ, stepped in every cycle
  // from the ports by the tag pool rules of the unit note and compared with
  // the unit's registers. A release reaches the counts one cycle after the
  // port, and an admission takes its own tags by the counts of its pick
  // cycle, the cycle before the admission is output.
  localparam int OWN_TAGS = 8;

  int model_pool;
  int model_own           [NUM_QUEUES];
  int model_own_pick      [NUM_QUEUES];
  bit model_reserved      [NUM_QUEUES];
  bit model_reserved_pick [NUM_QUEUES];
  int model_urgent;
  bit model_return_valid;
  int model_return;
  bit model_release_valid;
  int model_release_qid;
  int model_errors;

  task automatic model_reset();
    model_pool = NUM_CMD_TAGS;
    model_urgent = 0;
    model_return_valid = 1'b0;
    model_return = 0;
    model_release_valid = 1'b0;
    model_release_qid = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      model_own[q] = 0;
      model_own_pick[q] = 0;
      model_reserved[q] = 1'b0;
      model_reserved_pick[q] = 1'b0;
    end
  endtask

  initial begin
    model_errors = 0;
    model_reset();
  end

  always @(posedge clk) begin
    if (!rst_n || ctrl_all_clear) begin
      model_reset();
    end else begin
      int pool_next;
      int own_next          [NUM_QUEUES];
      bit reserved_next     [NUM_QUEUES];
      int urgent_next;
      bit return_valid_next;
      int return_next;
      bit release_own;
      int admit_qid;
      int admit_own;
      int cfg_qid;

      // compare
      if (int'(u_dut.shared_free) != model_pool) begin
        if (model_errors < 10) begin
          fail($sformatf("shared pool %0d, model %0d", int'(u_dut.shared_free), model_pool));
        end
        model_errors++;
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (int'(u_dut.sq_own_used[q]) != model_own[q]) begin
          if (model_errors < 10) begin
            fail($sformatf("SQ %0d own tags %0d, model %0d", q, u_dut.sq_own_used[q], model_own[q]
                 ));
          end
          model_errors++;
        end
      end
      if (int'(arb_ctrl_inflight) > NUM_CMD_TAGS) begin
        fail($sformatf("%0d commands in flight on %0d tags", arb_ctrl_inflight, NUM_CMD_TAGS));
      end

      // step
      pool_next = model_pool;
      own_next = model_own;
      reserved_next = model_reserved;
      urgent_next = model_urgent;
      return_valid_next = 1'b0;
      return_next = 0;
      if (model_return_valid) pool_next += model_return;

      release_own = model_release_valid && model_reserved[model_release_qid] &&
          (model_own[model_release_qid] != 0);
      if (release_own) own_next[model_release_qid]--;
      else if (model_release_valid) pool_next++;

      admit_qid = -1;
      admit_own = 0;
      if (arb_fetch_admit_valid) begin
        admit_qid = int'(arb_fetch_admit.qid);
        if (model_reserved_pick[admit_qid]) begin
          admit_own = OWN_TAGS - model_own_pick[admit_qid];
          if (admit_own > int'(arb_fetch_admit.count)) admit_own = int'(arb_fetch_admit.count);
        end
        own_next[admit_qid] += admit_own;
        pool_next -= int'(arb_fetch_admit.count) - admit_own;
      end

      cfg_qid = int'(ctrl_all_qcfg.qid);
      if (ctrl_all_qcfg_valid && !ctrl_all_qcfg.is_cq && cfg_qid < NUM_QUEUES &&
          (ctrl_all_qcfg.op == QOP_CREATE || ctrl_all_qcfg.op == QOP_DELETE)) begin
        if (model_reserved[cfg_qid]) begin
          return_valid_next = 1'b1;
          return_next = OWN_TAGS - model_own[cfg_qid];
          if (release_own && model_release_qid == cfg_qid) return_next++;
          if (admit_qid == cfg_qid) return_next -= admit_own;
          if (cfg_qid != 0) urgent_next--;
        end
        own_next[cfg_qid] = 0;
        reserved_next[cfg_qid] = 1'b0;
        if (ctrl_all_qcfg.op == QOP_CREATE && (cfg_qid == 0 ||
            (ctrl_all_qcfg.prio == PRIO_URGENT && model_urgent < int'(MAX_URGENT_QUEUES)))) begin
          reserved_next[cfg_qid] = 1'b1;
          pool_next -= OWN_TAGS;
          if (cfg_qid != 0) urgent_next++;
        end
      end

      model_own_pick = model_own;
      model_reserved_pick = model_reserved;
      model_pool = pool_next;
      model_own = own_next;
      model_reserved = reserved_next;
      model_urgent = urgent_next;
      model_return_valid = return_valid_next;
      model_return = return_next;
      model_release_valid = cpl_all_release_valid && (int'(cpl_all_release.sqid) < NUM_QUEUES);
      model_release_qid = int'(cpl_all_release.sqid);
    end
  end

  // BUSY MODEL
  // The enable and stop bits of the SQ on the stat port are sampled at the
  // clock edge, before the broadcast of that cycle applies, and the busy bit
  // shows them a cycle later together with the count read on the same port.
  bit model_sq_enable[NUM_QUEUES];
  bit model_sq_stop[NUM_QUEUES];
  bit busy_running_expected;
  int busy_checks;

  always @(posedge clk) begin
    if (!rst_n || ctrl_all_clear) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        model_sq_enable[q] = 1'b0;
        model_sq_stop[q]   = 1'b0;
      end
      busy_running_expected = 1'b0;
    end else begin
      int q;
      busy_running_expected = (int'(mbx_arb_stat_qid) < NUM_QUEUES) &&
          model_sq_enable[mbx_arb_stat_qid] && !model_sq_stop[mbx_arb_stat_qid];
      q = int'(ctrl_all_qcfg.qid);
      if (ctrl_all_qcfg_valid && !ctrl_all_qcfg.is_cq && q < NUM_QUEUES) begin
        case (ctrl_all_qcfg.op)
          QOP_CREATE: begin
            model_sq_enable[q] = 1'b1;
            model_sq_stop[q]   = 1'b0;
          end
          QOP_DELETE: model_sq_enable[q] = 1'b0;
          QOP_STOP: model_sq_stop[q] = 1'b1;
          default: model_sq_stop[q] = 1'b0;
        endcase
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n && !$isunknown(arb_mbx_stat_inflight)) begin
      bit expected;
      expected = busy_running_expected || (arb_mbx_stat_inflight != '0);
      busy_checks++;
      if (arb_ctrl_stat_busy !== expected) begin
        fail($sformatf(
             "busy bit %0d for SQ %0d, expected %0d (in flight %0d)",
             arb_ctrl_stat_busy,
             mbx_arb_stat_qid,
             expected,
             arb_mbx_stat_inflight
             ));
      end
    end
  end

  // MEETING STAGES
  // Where the last queue command on SQ 2 met its admission and release.
  localparam int MEET_P3 = 1;
  localparam int MEET_P4 = 2;
  localparam int MEET_P5 = 4;
  localparam int MEET_R1 = 8;
  int meet_last;
  int meet_seen;

  always @(posedge clk) begin
    if (rst_n && ctrl_all_qcfg_valid && !ctrl_all_qcfg.is_cq && ctrl_all_qcfg.qid == qid_t'(2)) begin
      meet_last = 0;
      if (u_dut.admit_valid_s3 && u_dut.admit_s3.qid == qid_t'(2)) meet_last |= MEET_P4;
      if (u_dut.level_valid_s4 && u_dut.level_qid_s4 == qid_t'(2)) meet_last |= MEET_P5;
      // a pick of SQ 2 that its own admission in P4 or P5 does not already drop
      if (u_dut.chosen_valid_s2 && u_dut.chosen_index_s2 == 2 && meet_last == 0) begin
        meet_last |= MEET_P3;
      end
      if (u_dut.u_state.release_valid_s1 && u_dut.u_state.release_index_s1 == 2) begin
        meet_last |= MEET_R1;
      end
      meet_seen |= 1 << meet_last;
    end
  end

  function automatic string meet_name(int meet);
    string name;
    name = "";
    if (meet & MEET_P3) name = {name, " P3"};
    if (meet & MEET_P4) name = {name, " P4"};
    if (meet & MEET_P5) name = {name, " P5"};
    if (meet & MEET_R1) name = {name, " R1"};
    return (name == "") ? " none" : name;
  endfunction

  // TAG ACCOUNTING
  // every fetched command of an SQ not yet released is released
  int unsigned sq_release_pushed[NUM_QUEUES];

  task automatic release_fetched(int unsigned q);
    int unsigned count;
    count = sq_fetched[q] - sq_release_pushed[q];
    for (int k = 0; k < int'(count); k++) begin
      release_jobs.push_back('{due: longint'(cycle), qid: q, count: 1});
    end
    sq_release_pushed[q] = sq_fetched[q];
    wait_cycles(count + 4);
  endtask

  // SQ 2 holds two commands when a doorbell of three more is rung and a queue
  // command follows it by the offset. With a release, one held command is
  // released so that it reaches the counts in the command cycle. Offsets below
  // 2 meet the doorbell check instead. A CREATE of the running SQ must be
  // refused, and the second priority is then used by a CREATE of the SQ once
  // it has been deleted and reads idle.
  task automatic meet_case(queue_op_e op, sq_prio_e first_prio, sq_prio_e second_prio, int offset,
                           bit with_release);
    longint command_cycle;
    int     expected_pool;
    int     meet;
    string  label;
    label = $sformatf(
        "%s %s to %s, offset %0d%s",
        (op == QOP_CREATE) ? "CREATE" : "DELETE",
        first_prio.name(),
        second_prio.name(),
        offset,
        with_release ? ", release" : ""
    );

    create_prio = first_prio;
    create_sq(2, 63, 2, 2);
    create_prio = PRIO_HIGH;
    next_cycle();
    ring_sq(2, 2);
    sq_refused[2] = 0;
    wait_cycles(12);
    if (sq_admitted[2] != 2)
      fail($sformatf("%s: %0d of 2 entries admitted", label, sq_admitted[2]));

    next_cycle();
    ring_sq(2, 3);
    command_cycle = longint'(cycle) + offset;
    if (with_release) begin
      timed_releases.push_back('{due: command_cycle - 1, qid: 2, count: 1});
      sq_release_pushed[2]++;
    end
    while (longint'(cycle) < command_cycle) next_cycle();
    create_prio = second_prio;
    queue_cmd(2, 1'b0, op);
    create_prio = PRIO_HIGH;
    wait_cycles(12);
    meet = meet_last;
    if (op == QOP_DELETE && sq_last_admit[2] > command_cycle) begin
      fail($sformatf(
           "%s: admitted at %0d, after the command at %0d", label, sq_last_admit[2], command_cycle
           ));
    end

    if (op == QOP_CREATE && sq_refused[2] != 1)
      fail($sformatf("%s: CREATE of a running SQ taken", label));

    release_fetched(2);
    if (op == QOP_CREATE) begin
      int unsigned polls;
      next_cycle();
      queue_cmd(2, 1'b0, QOP_DELETE);
      polls = 0;
      do begin
        next_cycle();
        polls++;
      end while (arb_ctrl_stat_busy && polls < 40);
      create_prio = second_prio;
      queue_cmd(2, 1'b0, QOP_CREATE);
      create_prio = PRIO_HIGH;
      if (last_refused) fail($sformatf("%s: CREATE of the idle SQ refused", label));
      wait_cycles(3);
      next_cycle();
      queue_cmd(2, 1'b0, QOP_DELETE);
    end

    // DELETE of the deleted SQ changes nothing
    wait_cycles(3);
    queue_cmd(2, 1'b0, QOP_DELETE);
    wait_cycles(4);

    // Every tag is back, because no CREATE reaches a busy SQ.
    if (sq_dropped[2] != 0) fail($sformatf("%s: %0d entries dropped", label, sq_dropped[2]));
    expected_pool = NUM_CMD_TAGS - int'(sq_dropped[2]);
    if (model_pool != expected_pool) begin
      fail($sformatf("%s: model pool %0d, expected %0d", label, model_pool, expected_pool));
    end
    $display(
        "[%0d] tag accounting: %s, met%s, %0d of 5 admitted, %0d refused, %0d dropped, pool %0d",
        cycle, label, meet_name(meet), sq_admitted[2], sq_refused[2], sq_dropped[2],
        int'(u_dut.shared_free));
  endtask

  // The measured pool must hold every tag but the dropped ones.
  task automatic pool_check(string label);
    int unsigned entries;
    pool_size(entries);
    sq_release_pushed[3] = sq_fetched[3];
    if (int'(entries) != NUM_CMD_TAGS - int'(sq_dropped[2])) begin
      fail($sformatf(
           "%s: shared pool admitted %0d, expected %0d",
           label,
           entries,
           NUM_CMD_TAGS - int'(sq_dropped[2])
           ));
    end
    $display("[%0d] tag accounting: %s, pool admitted %0d", cycle, label, entries);
  endtask

  // An urgent SQ created while every shared tag is in use may not take its
  // own tags until releases bring the pool back to zero, while an urgent SQ
  // created before goes on using its own.
  task automatic negative_pool_case();
    int unsigned entries;
    longint      rung_cycle;
    sq_release_pushed[3] = sq_fetched[3];
    create_prio = PRIO_URGENT;
    create_sq(4, 63, 2, 3);
    create_prio = PRIO_HIGH;
    create_cq(3, 255);
    create_sq(3, 255, 3, 1);
    next_cycle();
    ring_sq(3, NUM_CMD_TAGS + 8);
    admitted_within(3, 400, entries);
    next_cycle();
    queue_cmd(3, 1'b0, QOP_STOP);
    wait_cycles(8);
    if (sq_admitted[3] != NUM_CMD_TAGS - OWN_TAGS) begin
      fail($sformatf(
           "negative pool: %0d of %0d shared tags taken", sq_admitted[3], NUM_CMD_TAGS - OWN_TAGS));
    end

    create_prio = PRIO_URGENT;
    create_sq(2, 63, 2, 2);
    create_prio = PRIO_HIGH;
    next_cycle();
    ring_sq(4, 4);
    rung_cycle = longint'(cycle);
    admitted_within(4, 64, entries);
    if (entries != 4) begin
      fail($sformatf("negative pool: older urgent SQ admitted %0d of 4 on its own tags", entries));
    end
    $display("[%0d] negative pool: older urgent SQ admitted %0d cycles after its doorbell", cycle,
             sq_last_admit[4] - rung_cycle);
    next_cycle();
    ring_sq(2, 8);
    admitted_within(2, 40, entries);
    if (entries != 0) begin
      fail($sformatf("negative pool: new SQ admitted %0d with the pool at %0d", entries, model_pool
           ));
    end

    // four releases leave the pool below zero, four more bring it to zero
    for (int k = 0; k < 4; k++)
      release_jobs.push_back('{due: longint'(cycle), qid: 3, count: 1});
    sq_release_pushed[3] += 4;
    admitted_within(2, 40, entries);
    if (entries != 0) begin
      fail($sformatf("negative pool: new SQ admitted %0d with the pool at %0d", entries, model_pool
           ));
    end
    for (int k = 0; k < 4; k++)
      release_jobs.push_back('{due: longint'(cycle), qid: 3, count: 1});
    sq_release_pushed[3] += 4;
    admitted_within(2, 40, entries);
    if (entries != 8) begin
      fail($sformatf("negative pool: new SQ admitted %0d of 8 once the pool reached zero", entries
           ));
    end
    $display("[%0d] negative pool: new SQ admitted 8 once the pool reached zero, %0d in flight",
             cycle, arb_ctrl_inflight);

    release_fetched(3);
    release_fetched(2);
    release_fetched(4);
    next_cycle();
    queue_cmd(3, 1'b0, QOP_DELETE);
    next_cycle();
    queue_cmd(3, 1'b1, QOP_DELETE);
    next_cycle();
    queue_cmd(2, 1'b0, QOP_DELETE);
    next_cycle();
    queue_cmd(4, 1'b0, QOP_DELETE);
    wait_cycles(4);
  endtask

  task automatic test_tag_accounting();
    auto_cqe  = 1'b0;
    meet_seen = 0;
    for (int q = 0; q < NUM_QUEUES; q++) sq_release_pushed[q] = 0;
    create_cq(2, 255);

    for (int offset = 2; offset <= 7; offset++)
      meet_case(QOP_DELETE, PRIO_URGENT, PRIO_URGENT, offset, 1'b0);
    for (int offset = 2; offset <= 6; offset++)
      meet_case(QOP_DELETE, PRIO_URGENT, PRIO_URGENT, offset, 1'b1);
    for (int offset = 2; offset <= 7; offset++)
      meet_case(QOP_DELETE, PRIO_HIGH, PRIO_HIGH, offset, 1'b0);
    pool_check("after DELETE");

    for (int offset = 2; offset <= 7; offset++)
      meet_case(QOP_CREATE, PRIO_URGENT, PRIO_URGENT, offset, 1'b0);
    for (int offset = 2; offset <= 6; offset++)
      meet_case(QOP_CREATE, PRIO_URGENT, PRIO_URGENT, offset, 1'b1);
    for (int offset = 2; offset <= 7; offset++)
      meet_case(QOP_CREATE, PRIO_URGENT, PRIO_HIGH, offset, 1'b0);
    for (int offset = 2; offset <= 7; offset++)
      meet_case(QOP_CREATE, PRIO_HIGH, PRIO_URGENT, offset, 1'b0);
    for (int offset = 2; offset <= 6; offset++)
      meet_case(QOP_CREATE, PRIO_HIGH, PRIO_HIGH, offset, 1'b0);
    pool_check("after CREATE");

    // A controller reset leaves the pool whole.
    next_cycle();
    ctrl_all_clear = 1'b1;
    next_cycle();
    ctrl_all_clear = 1'b0;
    sq_dropped[2]  = 0;
    wait_cycles(2);
    if (model_pool != NUM_CMD_TAGS) fail($sformatf("pool %0d after the clear", model_pool));
    create_cq(2, 255);

    negative_pool_case();
    pool_check("after the negative pool");

    // the sweep must have met the admission in each stage and a release with it
    if (!meet_seen[MEET_P3]) fail("no command met a pick in P3 alone");
    if (!meet_seen[MEET_P4]) fail("no command met an admission in P4 alone");
    if (!meet_seen[MEET_P5]) fail("no command met an admission in P5 alone");
    if (!meet_seen[MEET_P4|MEET_R1]) fail("no command met an admission in P4 and a release");
  endtask

  // CREATE OF A BUSY SQ
  // The busy bit of one SQ through its life, with the CREATE refused wherever
  // the bit is high and taken once it falls. The busy model checks the bit in
  // every cycle.
  task automatic expect_create(int unsigned q, bit refused, string label);
    next_cycle();
    queue_cmd(q, 1'b0, QOP_CREATE);
    if (last_refused != refused) begin
      fail($sformatf("%s: CREATE %s", label, refused ? "taken" : "refused"));
    end
    if (!last_refused) begin
      sq_tail[q] = 0;
      sq_admitted[q] = 0;
      sq_released[q] = 0;
    end
    wait_cycles(3);
  endtask

  task automatic wait_idle(int unsigned q, string label, output int unsigned cycles);
    cycles = 0;
    while (arb_ctrl_stat_busy && cycles < 200) begin
      next_cycle();
      cycles++;
    end
    if (arb_ctrl_stat_busy) fail($sformatf("%s: SQ %0d never read idle", label, q));
  endtask

  task automatic test_create_busy();
    int unsigned entries;
    int unsigned cycles;
    auto_cqe = 1'b0;
    create_cq(5, 63);

    // never created, and out of range
    mbx_arb_stat_qid = qid_t'(NUM_QUEUES + 3);
    wait_cycles(2);
    if (arb_ctrl_stat_busy) fail("busy read for a qid out of range");
    mbx_arb_stat_qid = qid_t'(5);
    wait_cycles(2);
    if (arb_ctrl_stat_busy) fail("busy read for an SQ never created");

    // running with nothing in flight
    sq_size[5] = 31;
    sq_cq[5] = 5;
    sq_group[5] = 4;
    expect_create(5, 1'b0, "first CREATE");
    expect_create(5, 1'b1, "running, empty");

    // stopped with entries admitted and held
    release_hold[5] = 1'b1;
    next_cycle();
    ring_sq(5, 4);
    admitted_within(5, 16, entries);
    if (entries != 4) fail($sformatf("%0d of 4 entries admitted", entries));
    expect_create(5, 1'b1, "running, four in flight");
    next_cycle();
    queue_cmd(5, 1'b0, QOP_STOP);
    wait_cycles(QCMD_RESPONSE_CYCLES);
    expect_create(5, 1'b1, "stopped, four in flight");

    // the bit falls with the count, and the CREATE is then taken
    release_hold[5] = 1'b0;
    release_fetched(5);
    wait_idle(5, "stopped", cycles);
    if (arb_mbx_stat_inflight != '0) fail("idle with commands in flight");
    expect_create(5, 1'b0, "stopped, idle");

    // deleted with commands in flight
    release_hold[5] = 1'b1;
    next_cycle();
    ring_sq(5, 3);
    admitted_within(5, 16, entries);
    if (entries != 3) fail($sformatf("%0d of 3 entries admitted", entries));
    wait_cycles(FETCH_DELAY + 2);
    next_cycle();
    queue_cmd(5, 1'b0, QOP_DELETE);
    wait_cycles(QCMD_RESPONSE_CYCLES);
    expect_create(5, 1'b1, "deleted, three in flight");
    release_hold[5] = 1'b0;
    release_fetched(5);
    wait_idle(5, "deleted", cycles);
    expect_create(5, 1'b0, "deleted, idle");

    // the created SQ starts from nothing and admits as usual
    mbx_arb_stat_qid = qid_t'(5);
    wait_cycles(2);
    if (arb_mbx_stat_inflight != '0) fail("Q_INFLIGHT not zero after CREATE");
    next_cycle();
    ring_sq(5, 2);
    admitted_within(5, 16, entries);
    if (entries != 2) fail($sformatf("%0d of 2 entries admitted after the CREATE", entries));
    wait_cycles(FETCH_DELAY + 2);
    release_fetched(5);

    // a controller reset clears the bit with the counts
    next_cycle();
    ring_sq(5, 1);
    release_hold[5] = 1'b1;
    wait_cycles(12);
    next_cycle();
    ctrl_all_clear = 1'b1;
    next_cycle();
    ctrl_all_clear  = 1'b0;
    release_hold[5] = 1'b0;
    release_jobs.delete();
    wait_cycles(2);
    if (arb_ctrl_stat_busy) fail("busy after a controller reset");
    if (sq_dropped[5] != 0) fail($sformatf("%0d entries dropped", sq_dropped[5]));
    $display("[%0d] create busy: %0d refused, %0d busy checks", cycle, sq_refused[5], busy_checks);
  endtask

  // URGENT LIMIT
  // Nine urgent CREATEs are all taken. The ninth makes a high priority SQ that holds no own
  // tags, and the tag model follows the pool through it.
  task automatic test_urgent_limit();
    int unsigned entries;
    auto_cqe = 1'b1;
    create_prio = PRIO_URGENT;
    for (int unsigned q = 1; q <= 9; q++) begin
      create_cq(q, 63);
      create_sq(q, 31, q, q % NUM_GROUPS);
    end
    for (int unsigned q = 1; q <= 9; q++) begin
      bit urgent;
      urgent = (q <= MAX_URGENT_QUEUES);
      if (u_dut.sq_enable[q] !== 1'b1) fail($sformatf("SQ %0d not enabled", q));
      if ((u_dut.sq_prio[q] == PRIO_URGENT) != urgent) begin
        fail($sformatf("SQ %0d created with priority %0d", q, u_dut.sq_prio[q]));
      end
      if (u_dut.sq_reserved[q] != urgent) begin
        fail($sformatf("SQ %0d reserved bit %0d", q, u_dut.sq_reserved[q]));
      end
    end
    if (u_dut.sq_prio[9] != PRIO_HIGH) fail("ninth urgent SQ is not high priority");

    for (int unsigned q = 1; q <= 9; q++) begin
      next_cycle();
      ring_sq(q, 3);
      admitted_within(q, 16, entries);
      if (entries != 3) fail($sformatf("SQ %0d: %0d of 3 entries admitted", q, entries));
      if (sq_last_urgent[q] != (q <= MAX_URGENT_QUEUES)) begin
        fail($sformatf("SQ %0d admitted with urgent flag %0d", q, sq_last_urgent[q]));
      end
      if (u_dut.sq_own_used[9] != '0) fail("ninth SQ took own tags");
    end
    wait_cycles(FETCH_DELAY + CPL_DELAY + 10);
    $display("[%0d] urgent limit: SQ 9 priority %0d, own tags %0d", cycle, u_dut.sq_prio[9],
             u_dut.sq_own_used[9]);
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "unit_queue_arb_owed_collision";
    error_count = 0;
    busy_checks = 0;
    last_refused = 1'b0;
    cycle = 0;
    watchdog = (test_name == "unit_queue_arb_tag_accounting") ? TAG_WATCHDOG_CYCLES :
        WATCHDOG_CYCLES;
    rst_n = 1'b0;
    ctrl_all_run = 1'b1;
    ctrl_all_clear = 1'b0;
    ctrl_arb_wrr = 1'b0;
    ctrl_all_qcfg_valid = 1'b0;
    ctrl_all_qcfg = '0;
    mbx_arb_cfg = '{hpw: 8'd0, mpw: 8'd0, lpw: 8'd0, burst: 3'd7};
    bar_arb_db_valid = 1'b0;
    bar_arb_db = '0;
    mbx_arb_event_ready = 1'b1;
    cpl_arb_cq_tail = '0;
    fetch_arb_fetched_valid = 1'b0;
    fetch_arb_fetched = '0;
    cpl_all_release_valid = 1'b0;
    cpl_all_release = '0;
    parse_arb_charge_valid = 1'b0;
    parse_arb_charge = '0;
    mbx_arb_stat_qid = '0;
    auto_cqe = 1'b0;
    create_prio = PRIO_HIGH;
    close_cycles = 1;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      sq_cq[q] = q;
      sq_group[q] = 0;
      sq_size[q] = 1;
      sq_tail[q] = 0;
      sq_admitted[q] = 0;
      sq_released[q] = 0;
      sq_last_admit[q] = -1;
      cq_size[q] = 1;
      cq_head[q] = 0;
      cq_tail[q] = 0;
      cq_owed[q] = 0;
      release_hold[q] = 1'b0;
      sq_fetched[q] = 0;
      sq_dropped[q] = 0;
      sq_refused[q] = 0;
      sq_last_urgent[q] = 1'b0;
      sq_create_cycle[q] = -1;
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_allow[g]   = 8;
      group_reopen[g]  = 0;
      group_grant[g]   = 1;
      reg_arb_open[g]  = 1'b1;
      reg_arb_allow[g] = admit_cnt_t'(8);
    end
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    wait_cycles(3);

    case (test_name)
      "unit_queue_arb_owed_collision": test_owed_collision();
      "unit_queue_arb_stop_race": test_stop_race();
      "unit_queue_arb_group_allowance": test_group_allowance();
      "unit_queue_arb_recreate": test_recreate();
      "unit_queue_arb_delete_release": test_delete_release();
      "unit_queue_arb_tag_accounting": test_tag_accounting();
      "unit_queue_arb_create_busy": test_create_busy();
      "unit_queue_arb_urgent_limit": test_urgent_limit();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    wait_cycles(10);

    if (error_count == 0) $display("TEST PASS %s", test_name);
    else $display("TEST FAIL %s: %0d errors", test_name, error_count);
    $finish;
  end

endmodule
