// Unit testbench for okn_queue_arb with fetch, completion, host and regulator models.
module tb_okn_queue_arb;
  import okn_pkg::*;

  localparam int unsigned NUM_IO_QUEUES = 128;
  localparam int unsigned NUM_QUEUES = NUM_IO_QUEUES + 1;
  localparam int unsigned NUM_CMD_TAGS = 1024;
  localparam int unsigned NUM_GROUPS = 64;
  localparam int unsigned OWN_TAGS = 8;
  localparam int unsigned HISTORY = 16;
  localparam longint unsigned WATCHDOG_CYCLES = 1_500_000;

  // CLOCK, RESET, WATCHDOG
  logic clk;
  logic rst_n;
  longint unsigned cycle;
  string phase_name;
  int unsigned error_count;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAIL queue_arb: watchdog expired in phase %s", phase_name);
      $finish;
    end
  end

  function automatic void fail(string message);
    error_count++;
    if (error_count <= 20) begin
      $display("[%0d] ERROR %s: %s", cycle, phase_name, message);
    end
  endfunction

  // DUT PORTS
  logic                           ctrl_all_run;
  logic                           ctrl_all_clear;
  logic                           ctrl_arb_wrr;
  logic                           ctrl_all_qcfg_valid;
  queue_cfg_t                     ctrl_all_qcfg;
  arb_cfg_t                       mbx_arb_cfg;
  logic                           bar_arb_db_valid;
  logic                           arb_bar_db_ready;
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
      .arb_ctrl_inflight      (arb_ctrl_inflight)
  );

  // MODEL STATE
  // Queue model, written from what the testbench drives and what the DUT admits.
  bit          sq_enable           [NUM_QUEUES];
  bit          sq_stopped          [NUM_QUEUES];
  longint      sq_stop_cycle       [NUM_QUEUES];
  int unsigned sq_size             [NUM_QUEUES];
  int unsigned sq_cq               [NUM_QUEUES];
  sq_prio_e    sq_prio             [NUM_QUEUES];
  int unsigned sq_group            [NUM_QUEUES];
  int unsigned sq_tail             [NUM_QUEUES];  // as seen by the DUT
  int unsigned sq_admitted         [NUM_QUEUES];
  int unsigned sq_unfetched        [NUM_QUEUES];
  int unsigned sq_inflight         [NUM_QUEUES];
  int unsigned host_tail           [NUM_QUEUES];  // written by the host, maybe not rung yet
  int unsigned host_head           [NUM_QUEUES];  // entries freed once fetched
  int unsigned host_backlog        [NUM_QUEUES];  // commands the host still wants to submit
  bit          host_ring_busy      [NUM_QUEUES];
  int unsigned admitted_total      [NUM_QUEUES];
  longint      admit_last          [NUM_QUEUES];
  bit          cq_enable           [NUM_QUEUES];
  int unsigned cq_size             [NUM_QUEUES];
  int unsigned cq_head             [NUM_QUEUES];  // as seen by the DUT
  int unsigned cq_tail             [NUM_QUEUES];
  int unsigned cq_owed             [NUM_QUEUES];  // posted or owed entries
  bit          cq_consume_busy     [NUM_QUEUES];
  int unsigned urgent_count;
  int unsigned inflight_total;

  // knobs
  int unsigned fetch_delay_min;
  int unsigned fetch_delay_max;
  int unsigned cpl_delay_min;
  int unsigned cpl_delay_max;
  bit          release_hold;
  int unsigned consume_percent;
  int unsigned consume_batch;
  int unsigned event_ready_percent;
  bit          check_strict;
  bit          model_run;
  longint      run_low_cycle;

  function automatic int unsigned ring_distance(int unsigned from_ptr, int unsigned to_ptr,
                                                int unsigned size);
    return (to_ptr + size + 1 - from_ptr) % (size + 1);
  endfunction

  function automatic int unsigned random_range(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit reserved_queue(int unsigned q);
    return sq_enable[q] && ((q == 0) || (sq_prio[q] == PRIO_URGENT));
  endfunction

  // DOORBELL DRIVER
  // As the BAR0 slave does, a doorbell is presented only in the cycle after one with ready high.
  doorbell_t doorbell_queue[$];

  always @(posedge clk) begin
    if (!rst_n || ctrl_all_clear) begin
      bar_arb_db_valid <= 1'b0;
    end else if (doorbell_queue.size() != 0 && arb_bar_db_ready) begin
      doorbell_t db;
      db = doorbell_queue.pop_front();
      bar_arb_db_valid <= 1'b1;
      bar_arb_db <= db;
      apply_doorbell(db);
    end else begin
      bar_arb_db_valid <= 1'b0;
    end
  end

  // expected outcome of a doorbell, from the queue model at the cycle it is presented
  fw_event_t expected_events[$];

  function automatic void apply_doorbell(doorbell_t db);
    int unsigned q;
    fw_event_t   event_expected;
    q = db.qid;
    event_expected = '0;
    event_expected.data[7:0] = db.qid;
    event_expected.data[8] = db.is_cq;
    if (q >= NUM_QUEUES || (db.is_cq ? !cq_enable[q] : !sq_enable[q])) begin
      event_expected.kind = EVT_DB_REGISTER;
      expected_events.push_back(event_expected);
      if (q < NUM_QUEUES) begin
        if (db.is_cq) cq_consume_busy[q] = 1'b0;
        else host_ring_busy[q] = 1'b0;
      end
      return;
    end
    if (!db.is_cq) begin
      host_ring_busy[q] = 1'b0;
      if (db.value > sq_size[q]) begin
        event_expected.kind = EVT_DB_VALUE;
        expected_events.push_back(event_expected);
      end else begin
        sq_tail[q] = db.value;
      end
    end else begin
      cq_consume_busy[q] = 1'b0;
      if (db.value > cq_size[q] || ring_distance(
              cq_head[q], db.value, cq_size[q]
          ) > ring_distance(
              cq_head[q], cq_tail[q], cq_size[q]
          )) begin
        event_expected.kind = EVT_DB_VALUE;
        expected_events.push_back(event_expected);
      end else begin
        if (q != 0) begin
          cq_owed[q] -= ring_distance(cq_head[q], db.value, cq_size[q]);
        end
        cq_head[q] = db.value;
      end
    end
  endfunction

  // EVENT MONITOR
  fw_event_t seen_events[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      mbx_arb_event_ready <= 1'b0;
    end else begin
      if (arb_mbx_event_valid && mbx_arb_event_ready) begin
        seen_events.push_back(arb_mbx_event);
      end
      mbx_arb_event_ready <= (($urandom % 100) < event_ready_percent);
    end
  end

  // REGULATOR STUB
  // Open with an allowance of eight, closed for a few cycles after each admission
  // as the regulator is while it writes back and recomputes.
  int unsigned                  group_closed_cycles[NUM_GROUPS];
  int unsigned                  group_allow_value  [NUM_GROUPS];
  bit                           group_blocked      [NUM_GROUPS];
  logic        [NUM_GROUPS-1:0] open_history       [   HISTORY];
  admit_cnt_t  [NUM_GROUPS-1:0] allow_history      [   HISTORY];

  always @(posedge clk) begin
    if (!rst_n) begin
      reg_arb_open  <= '0;
      reg_arb_allow <= '0;
      for (int g = 0; g < NUM_GROUPS; g++) group_closed_cycles[g] = 0;
    end else begin
      logic [NUM_GROUPS-1:0] open_next;
      admit_cnt_t [NUM_GROUPS-1:0] allow_next;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (group_closed_cycles[g] != 0) group_closed_cycles[g]--;
      end
      if (arb_reg_admit_valid) begin
        group_closed_cycles[arb_reg_admit.group] = random_range(1, 4);
      end
      for (int g = 0; g < NUM_GROUPS; g++) begin
        open_next[g]  = !group_blocked[g] && (group_closed_cycles[g] == 0);
        allow_next[g] = open_next[g] ? admit_cnt_t'(group_allow_value[g]) : '0;
      end
      reg_arb_open <= open_next;
      reg_arb_allow <= allow_next;
      open_history[(cycle+1)%HISTORY] <= open_next;
      allow_history[(cycle+1)%HISTORY] <= allow_next;
    end
  end

  // FETCH MODEL
  typedef struct {
    int unsigned qid;
    int unsigned count;
    longint due;
  } fetch_job_t;

  typedef struct {
    int unsigned sqid;
    longint due;
  } cmd_job_t;

  fetch_job_t fetch_jobs[$];
  cmd_job_t cqe_jobs[$];
  cmd_job_t release_jobs[$];

  always @(posedge clk) begin
    if (!rst_n || ctrl_all_clear) begin
      fetch_arb_fetched_valid <= 1'b0;
    end else begin
      int found;
      found = -1;
      foreach (fetch_jobs[j]) begin
        if (found < 0 && fetch_jobs[j].due <= longint'(cycle)) found = j;
      end
      fetch_arb_fetched_valid <= 1'b0;
      if (found >= 0) begin
        fetch_job_t job;
        job = fetch_jobs[found];
        fetch_jobs.delete(found);
        fetch_arb_fetched_valid <= 1'b1;
        fetch_arb_fetched.qid   <= qid_t'(job.qid);
        fetch_arb_fetched.count <= admit_cnt_t'(job.count);
        sq_unfetched[job.qid] -= job.count;
        host_head[job.qid] = (host_head[job.qid] + job.count) % (sq_size[job.qid] + 1);
        for (int k = 0; k < int'(job.count); k++) begin
          cmd_job_t cmd;
          cmd.sqid = job.qid;
          cmd.due  = longint'(cycle) + longint'(random_range(cpl_delay_min, cpl_delay_max));
          cqe_jobs.push_back(cmd);
        end
      end
    end
  end

  // COMPLETION MODEL
  always @(posedge clk) begin
    if (!rst_n || ctrl_all_clear) begin
      for (int q = 0; q < NUM_QUEUES; q++) cpl_arb_cq_tail[q] <= '0;
    end else begin
      int found;
      found = -1;
      foreach (cqe_jobs[j]) begin
        int unsigned c;
        c = sq_cq[cqe_jobs[j].sqid];
        if (found < 0 && cqe_jobs[j].due <= longint'(cycle)) begin
          if ((cq_tail[c] + 1) % (cq_size[c] + 1) != cq_head[c]) begin
            found = j;
          end else if (c != 0) begin
            fail($sformatf("CQ %0d full with a completion owed to SQ %0d", c, cqe_jobs[j].sqid));
            found = j;
          end
        end
      end
      if (found >= 0) begin
        cmd_job_t cmd;
        int unsigned c;
        cmd = cqe_jobs[found];
        cqe_jobs.delete(found);
        c = sq_cq[cmd.sqid];
        cq_tail[c] = (cq_tail[c] + 1) % (cq_size[c] + 1);
        cpl_arb_cq_tail[c] <= qptr_t'(cq_tail[c]);
        cmd.due = longint'(cycle) + longint'(random_range(1, 12));
        release_jobs.push_back(cmd);
      end
    end
  end

  // TAG RELEASE
  always @(posedge clk) begin
    if (!rst_n || ctrl_all_clear) begin
      cpl_all_release_valid <= 1'b0;
    end else begin
      cpl_all_release_valid <= 1'b0;
      if (!release_hold && release_jobs.size() != 0 && release_jobs[0].due <= longint'(cycle)) begin
        cmd_job_t cmd;
        cmd = release_jobs.pop_front();
        cpl_all_release_valid <= 1'b1;
        cpl_all_release.tag   <= '0;
        cpl_all_release.sqid  <= qid_t'(cmd.sqid);
        sq_inflight[cmd.sqid]--;
        inflight_total--;
      end
    end
  end

  // HOST SUBMISSION AND CONSUMPTION
  int unsigned host_pointer;
  int unsigned consume_pointer;

  always @(posedge clk) begin
    if (rst_n && !ctrl_all_clear && doorbell_queue.size() < 2) begin
      bit rung;
      rung = cycle[0];
      for (int step = 0; step < NUM_QUEUES && !rung; step++) begin
        int unsigned c;
        c = (consume_pointer + step) % NUM_QUEUES;
        if (cq_enable[c] && !cq_consume_busy[c] && cq_tail[c] != cq_head[c] &&
            (($urandom % 100) < consume_percent)) begin
          doorbell_t   db;
          int unsigned posted;
          int unsigned k;
          db.is_cq = 1'b1;
          db.qid = qid_t'(c);
          posted = ring_distance(cq_head[c], cq_tail[c], cq_size[c]);
          k = random_range(1, consume_batch);
          if (k > posted) k = posted;
          db.value = 16'((cq_head[c] + k) % (cq_size[c] + 1));
          cq_consume_busy[c] = 1'b1;
          doorbell_queue.push_back(db);
          consume_pointer = c + 1;
          rung = 1'b1;
        end
      end
      rung = 1'b0;
      for (int step = 0; step < NUM_QUEUES && !rung; step++) begin
        int unsigned q;
        int unsigned room;
        q = (host_pointer + step) % NUM_QUEUES;
        room = sq_size[q] - ring_distance(host_head[q], host_tail[q], sq_size[q]);
        if (sq_enable[q] && !host_ring_busy[q] && host_backlog[q] != 0 && room != 0) begin
          doorbell_t   db;
          int unsigned k;
          k = random_range(1, 8);
          if (k > room) k = room;
          if (k > host_backlog[q]) k = host_backlog[q];
          host_backlog[q] -= k;
          host_tail[q] = (host_tail[q] + k) % (sq_size[q] + 1);
          db.is_cq = 1'b0;
          db.qid = qid_t'(q);
          db.value = 16'(host_tail[q]);
          host_ring_busy[q] = 1'b1;
          doorbell_queue.push_back(db);
          host_pointer = q + 1;
          rung = 1'b1;
        end
      end
    end
  end

  // ADMISSION CHECKS
  // Every admission is checked against the model, which only ever sees newer
  // doorbells, fetches and releases than the DUT did, so it is never stricter.
  int unsigned class_commands    [         4];
  int unsigned admissions_seen;
  longint      last_admit_cycle;
  int unsigned max_count_seen;
  int unsigned strict_violations;
  longint      ready_since       [NUM_QUEUES];
  bit          check_turns;
  int unsigned turn_class;
  int unsigned turn_left;

  function automatic longint unsigned shared_usage();
    longint unsigned used;
    used = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (reserved_queue(q)) begin
        if (sq_inflight[q] > OWN_TAGS) used += sq_inflight[q] - OWN_TAGS;
      end else begin
        used += sq_inflight[q];
      end
    end
    return used;
  endfunction

  function automatic int unsigned reserved_count();
    int unsigned count;
    count = 0;
    for (int q = 0; q < NUM_QUEUES; q++) if (reserved_queue(q)) count++;
    return count;
  endfunction

  always @(posedge clk) begin
    if (rst_n && !ctrl_all_clear && arb_fetch_admit_valid) begin
      int unsigned q;
      int unsigned n;
      int unsigned c;
      int unsigned g;
      int unsigned burst_limit;
      longint unsigned shared_before;
      longint unsigned shared_after;
      longint unsigned shared_limit;
      q = arb_fetch_admit.qid;
      n = arb_fetch_admit.count;
      c = sq_cq[q];
      g = sq_group[q];
      admissions_seen++;
      last_admit_cycle = longint'(cycle);
      if (n > max_count_seen) max_count_seen = n;

      if (!sq_enable[q]) fail($sformatf("admission of disabled SQ %0d", q));
      if (sq_stopped[q] && longint'(cycle) > sq_stop_cycle[q] + 2) begin
        fail($sformatf("admission of SQ %0d after its stop", q));
      end
      if (n == 0 || n > 8) fail($sformatf("admission count %0d", n));
      if (!model_run && longint'(cycle) > run_low_cycle + 3) fail("admission while not running");
      if (n > ring_distance(sq_admitted[q], sq_tail[q], sq_size[q])) begin
        fail($sformatf(
             "SQ %0d admitted %0d with only %0d rung",
             q,
             n,
             ring_distance(
                 sq_admitted[q], sq_tail[q], sq_size[q]
             )
             ));
      end
      if (sq_unfetched[q] + n > 8) begin
        fail($sformatf("SQ %0d unfetched %0d + %0d", q, sq_unfetched[q], n));
      end
      burst_limit = (mbx_arb_cfg.burst >= 3) ? 8 : (1 << mbx_arb_cfg.burst);
      if (n > burst_limit) fail($sformatf("admission %0d beyond burst %0d", n, burst_limit));
      if (arb_fetch_admit.admin != (q == 0)) fail("admin flag");
      if (arb_fetch_admit.urgent != (q != 0 && sq_prio[q] == PRIO_URGENT)) fail("urgent flag");

      if (q != 0) begin
        if (cq_owed[c] + n > cq_size[c]) begin
          fail($sformatf("CQ %0d overbooked: %0d owed + %0d > %0d", c, cq_owed[c], n, cq_size[c]));
        end
        if (!arb_reg_admit_valid || arb_reg_admit.group != group_t'(g) ||
            arb_reg_admit.count != admit_cnt_t'(n)) begin
          fail("regulator admission missing or wrong");
        end
        if (!open_history[(cycle-2)%HISTORY][g] || allow_history[(cycle-2)%HISTORY][g] < n) begin
          fail($sformatf("group %0d admitted %0d against the verdict two cycles earlier", g, n));
        end
      end else if (arb_reg_admit_valid) begin
        fail("admin admission reported to the regulator");
      end

      shared_limit  = NUM_CMD_TAGS - OWN_TAGS * reserved_count();
      shared_before = shared_usage();
      sq_inflight[q] += n;
      shared_after = shared_usage();
      if (shared_after > shared_limit && shared_after > shared_before) begin
        fail($sformatf(
             "shared tags overdrawn: %0d of %0d (SQ %0d count %0d before %0d dut %0d)",
             shared_after,
             shared_limit,
             q,
             n,
             shared_before,
             $signed(
                 u_dut.shared_free
             )
             ));
      end
      inflight_total += n;
      if (inflight_total > NUM_CMD_TAGS) fail("more commands than tags");

      if (check_strict && q != 0 && sq_prio[q] != PRIO_URGENT) begin
        for (int u = 0; u < NUM_QUEUES; u++) begin
          if (reserved_queue(
                  u
              ) && ready_since[u] >= 0 && longint'(cycle) - ready_since[u] > 8) begin
            strict_violations++;
            fail($sformatf("class %0d SQ %0d admitted while SQ %0d waited", sq_prio[q], q, u));
          end
        end
      end

      if (check_turns && ctrl_arb_wrr && q != 0 && sq_prio[q] != PRIO_URGENT) begin
        check_class_turn(int'(sq_prio[q]), n);
      end

      sq_admitted[q] = (sq_admitted[q] + n) % (sq_size[q] + 1);
      sq_unfetched[q] += n;
      admitted_total[q] += n;
      admit_last[q] = longint'(cycle);
      if (q != 0) cq_owed[c] += n;
      class_commands[(q==0)?0 : int'(sq_prio[q])] += n;
      begin
        fetch_job_t job;
        job.qid   = q;
        job.count = n;
        job.due   = longint'(cycle) + longint'(random_range(fetch_delay_min, fetch_delay_max));
        fetch_jobs.push_back(job);
      end
    end else if (rst_n && !ctrl_all_clear && arb_reg_admit_valid) begin
      fail("regulator admission without an admission");
    end
  end

  // SQs that the model finds eligible, for the strictness and class turn checks
  always @(posedge clk) begin
    bit shared_left;
    // margins of a full admission, because the DUT sees doorbells and releases
    // a few cycles after the model does
    shared_left = shared_usage() + 8 < NUM_CMD_TAGS - OWN_TAGS * reserved_count();
    for (int u = 0; u < NUM_QUEUES; u++) begin
      bit ready;
      ready = rst_n && ctrl_arb_wrr && ctrl_all_run && sq_enable[u] && !sq_stopped[u] &&
          ring_distance(sq_admitted[u], sq_tail[u], sq_size[u]) != 0 && sq_unfetched[u] < 8 &&
          (longint'(cycle) - admit_last[u] > 6);
      if (reserved_queue(u)) ready = ready && (shared_left || sq_inflight[u] < OWN_TAGS);
      else ready = ready && shared_left;
      if (u != 0 && ready) begin
        ready = (cq_owed[sq_cq[u]] + 8 < cq_size[sq_cq[u]]) && !group_blocked[sq_group[u]];
      end
      if (!ready) ready_since[u] = -1;
      else if (ready_since[u] < 0) ready_since[u] = longint'(cycle);
    end
  end

  function automatic bit class_waited(int unsigned prio);
    for (int u = 1; u < NUM_QUEUES; u++) begin
      if (sq_enable[u] && int'(sq_prio[u]) == int'(prio) && ready_since[u] >= 0 &&
          longint'(cycle) - ready_since[u] > 8) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Class turn model: a weighted class admits weight + 1 commands, then yields to
  // any other class that has been waiting.
  function automatic void check_class_turn(int unsigned prio, int unsigned n);
    int unsigned weight;
    weight = (prio == 1) ? mbx_arb_cfg.hpw : (prio == 2) ? mbx_arb_cfg.mpw : mbx_arb_cfg.lpw;
    if (prio == turn_class && n <= turn_left) begin
      turn_left -= n;
      return;
    end
    if (prio == turn_class && turn_left != 0) begin
      fail($sformatf("class %0d admitted %0d with %0d left in its turn", prio, n, turn_left));
    end
    if (prio == turn_class) begin
      for (int k = 1; k <= 3; k++) begin
        if (k != int'(prio) && class_waited(k)) begin
          fail($sformatf("class %0d took another turn while class %0d waited", prio, k));
        end
      end
    end else if (turn_left != 0 && class_waited(turn_class)) begin
      fail($sformatf("class %0d took the turn of class %0d early", prio, turn_class));
    end
    if (n > weight + 1)
      fail($sformatf("class %0d admitted %0d in a turn of %0d", prio, n, weight + 1));
    turn_class = prio;
    turn_left  = weight + 1 - n;
  endfunction

  // CONFIGURATION TASKS
  task automatic send_cfg(queue_cfg_t cfg);
    @(posedge clk);
    ctrl_all_qcfg_valid <= 1'b1;
    ctrl_all_qcfg <= cfg;
    @(posedge clk);
    ctrl_all_qcfg_valid <= 1'b0;
  endtask

  task automatic create_cq(int unsigned q, int unsigned size);
    queue_cfg_t cfg;
    cfg = '0;
    cfg.op = QOP_CREATE;
    cfg.is_cq = 1'b1;
    cfg.qid = qid_t'(q);
    cfg.size = qptr_t'(size);
    cfg.ien = 1'b1;
    send_cfg(cfg);
    cq_enable[q] = 1'b1;
    cq_size[q]   = size;
    cq_head[q]   = 0;
    cq_tail[q]   = 0;
    cq_owed[q]   = 0;
  endtask

  task automatic create_sq(int unsigned q, int unsigned size, int unsigned c, sq_prio_e prio,
                           int unsigned g);
    queue_cfg_t cfg;
    cfg = '0;
    cfg.op = QOP_CREATE;
    cfg.qid = qid_t'(q);
    cfg.size = qptr_t'(size);
    cfg.prio = prio;
    cfg.cqid = qid_t'(c);
    cfg.group = group_t'(g);
    send_cfg(cfg);

    // admissions decided before the create are checked against the old model
    repeat (2) @(posedge clk);
    sq_enable[q] = 1'b1;
    sq_stopped[q] = 1'b0;
    sq_size[q] = size;
    sq_cq[q] = (q == 0) ? 0 : c;
    sq_prio[q] = prio;
    if (q != 0 && prio == PRIO_URGENT) begin
      if (urgent_count < MAX_URGENT_QUEUES) urgent_count++;
      else sq_prio[q] = PRIO_HIGH;
    end
    sq_group[q] = (q == 0) ? 0 : g;
    sq_tail[q] = 0;
    sq_admitted[q] = 0;
    sq_unfetched[q] = 0;
    host_tail[q] = 0;
    host_head[q] = 0;
  endtask

  task automatic sq_op(int unsigned q, queue_op_e op);
    queue_cfg_t cfg;
    cfg = '0;
    cfg.op = op;
    cfg.qid = qid_t'(q);
    if (op == QOP_STOP) begin
      sq_stopped[q] = 1'b1;
      sq_stop_cycle[q] = longint'(cycle) + 1;
    end
    if (op == QOP_START) sq_stopped[q] = 1'b0;
    if (op == QOP_DELETE) begin
      if (q != 0 && sq_prio[q] == PRIO_URGENT) urgent_count--;
      sq_enable[q] = 1'b0;
    end
    send_cfg(cfg);
  endtask

  // Controller reset: the DUT clears, and so does every model and job list.
  task automatic clear_all();
    @(posedge clk);
    ctrl_all_clear <= 1'b1;
    set_run(1'b0);
    @(posedge clk);
    ctrl_all_clear <= 1'b0;
    reset_models();
    @(posedge clk);
  endtask

  task automatic set_run(bit value);
    ctrl_all_run <= value;
    model_run = value;
    if (!value) run_low_cycle = longint'(cycle);
  endtask

  task automatic reset_models();
    fetch_jobs.delete();
    cqe_jobs.delete();
    release_jobs.delete();
    doorbell_queue.delete();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      sq_enable[q] = 1'b0;
      sq_stopped[q] = 1'b0;
      sq_tail[q] = 0;
      sq_admitted[q] = 0;
      sq_unfetched[q] = 0;
      sq_inflight[q] = 0;
      host_tail[q] = 0;
      host_head[q] = 0;
      host_backlog[q] = 0;
      host_ring_busy[q] = 1'b0;
      admitted_total[q] = 0;
      admit_last[q] = 0;
      cq_enable[q] = 1'b0;
      cq_head[q] = 0;
      cq_tail[q] = 0;
      cq_owed[q] = 0;
      cq_consume_busy[q] = 1'b0;
      ready_since[q] = -1;
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_allow_value[g] = 8;
      group_blocked[g] = 1'b0;
    end
    for (int k = 0; k < 4; k++) class_commands[k] = 0;
    urgent_count = 0;
    inflight_total = 0;
    admissions_seen = 0;
    max_count_seen = 0;
    release_hold = 1'b0;
    check_strict = 1'b0;
    check_turns = 1'b0;
    turn_class = 1;
    turn_left = 0;
    expected_events.delete();
    seen_events.delete();
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // wait until every submitted command has been admitted, fetched and released
  task automatic wait_drained(int unsigned limit);
    int unsigned waited;
    bit busy;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      busy = (fetch_jobs.size() != 0) || (cqe_jobs.size() != 0) || (release_jobs.size() != 0) ||
          (doorbell_queue.size() != 0) || (inflight_total != 0);
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (host_backlog[q] != 0 || (sq_enable[q] && !sq_stopped[q] && ring_distance(
                sq_admitted[q], host_tail[q], sq_size[q]
            ) != 0))
          busy = 1'b1;
        if (cq_enable[q] && cq_head[q] != cq_tail[q]) busy = 1'b1;
      end
    end while (busy && waited < limit);
    if (busy) fail($sformatf("traffic did not drain in %0d cycles", limit));
  endtask

  task automatic check_events();
    wait_cycles(20);
    if (seen_events.size() != expected_events.size()) begin
      fail($sformatf("%0d events seen, %0d expected", seen_events.size(), expected_events.size()));
    end else begin
      foreach (seen_events[k]) begin
        if (seen_events[k] != expected_events[k]) begin
          fail($sformatf("event %0d is %h, expected %h", k, seen_events[k], expected_events[k]));
        end
      end
    end
    seen_events.delete();
    expected_events.delete();
  endtask

  task automatic check_inflight_zero();
    wait_cycles(4);
    if (arb_ctrl_inflight != '0) fail($sformatf("total in flight %0d", arb_ctrl_inflight));
  endtask

  task automatic read_inflight(int unsigned q, output int unsigned value);
    @(posedge clk);
    mbx_arb_stat_qid <= qid_t'(q);
    wait_cycles(3);
    value = arb_mbx_stat_inflight;
  endtask

  task automatic start_phase(string name, bit wrr, int unsigned burst);
    phase_name = name;
    clear_all();
    ctrl_arb_wrr <= wrr;
    mbx_arb_cfg.burst <= 3'(burst);
    @(posedge clk);
    set_run(1'b1);
  endtask

  // PHASES
  task automatic phase_latency();
    longint rung_at;
    int unsigned latency;
    start_phase("latency", 1'b0, 7);
    create_cq(0, 31);
    create_sq(0, 31, 0, PRIO_URGENT, 0);
    create_cq(1, 63);
    create_sq(1, 63, 1, PRIO_MEDIUM, 3);
    wait_cycles(10);
    for (int q = 0; q < 2; q++) begin
      doorbell_t db;
      host_tail[q] = (host_tail[q] + 1) % (sq_size[q] + 1);
      db.is_cq = 1'b0;
      db.qid = qid_t'(q);
      db.value = 16'(host_tail[q]);
      host_ring_busy[q] = 1'b1;
      doorbell_queue.push_back(db);

      // both ends are sampled at clock edges, so the difference counts whole cycles
      do @(posedge clk); while (!(bar_arb_db_valid && bar_arb_db.qid == qid_t'(q)));
      rung_at = longint'(cycle);
      while (!(arb_fetch_admit_valid && arb_fetch_admit.qid == qid_t'(q))) begin
        @(posedge clk);
        if (longint'(cycle) - rung_at > 50) break;
      end
      latency = int'(longint'(cycle) - rung_at);
      $display("[%0d] doorbell to admission on SQ %0d: %0d cycles", cycle, q, latency);
      if (latency > 4) fail($sformatf("doorbell to admission %0d cycles on SQ %0d", latency, q));
      wait_cycles(20);
    end
    wait_drained(2000);
    check_inflight_zero();
  endtask

  task automatic phase_round_robin();
    int unsigned low;
    int unsigned high;
    int unsigned base [NUM_QUEUES];
    start_phase("round robin", 1'b0, 0);
    consume_percent = 60;
    create_cq(0, 63);
    create_sq(0, 63, 0, PRIO_URGENT, 0);
    for (int q = 1; q < NUM_QUEUES; q++) begin
      create_cq(q, 63);
      create_sq(q, 63, q, sq_prio_e'(1 + (q % 3)), q % NUM_GROUPS);
    end
    for (int q = 0; q < NUM_QUEUES; q++) host_backlog[q] = 100000;
    wait_cycles(3000);
    for (int q = 0; q < NUM_QUEUES; q++) base[q] = admitted_total[q];
    wait_cycles(6000);
    low  = 32'hFFFF_FFFF;
    high = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      int unsigned got;
      got = admitted_total[q] - base[q];
      if (got < low) low = got;
      if (got > high) high = got;
    end
    $display("[%0d] round robin over %0d queues: %0d to %0d commands each", cycle, NUM_QUEUES, low,
             high);
    if (low == 0 || high - low > 2) fail($sformatf("unfair round robin: %0d to %0d", low, high));
    if (max_count_seen != 1) fail($sformatf("burst 0 admitted %0d at once", max_count_seen));
    for (int q = 0; q < NUM_QUEUES; q++) host_backlog[q] = 0;
    wait_drained(20000);
    check_inflight_zero();
  endtask

  task automatic phase_weighted();
    int unsigned base[4];
    real share_high;
    real share_medium;
    real share_low;
    int unsigned total;
    start_phase("weighted round robin", 1'b1, 7);
    mbx_arb_cfg.hpw <= 8'd5;
    mbx_arb_cfg.mpw <= 8'd2;
    mbx_arb_cfg.lpw <= 8'd0;
    consume_percent = 80;
    fetch_delay_min = 1;
    fetch_delay_max = 6;
    create_cq(0, 63);
    create_sq(0, 63, 0, PRIO_URGENT, 0);
    for (int q = 1; q <= 12; q++) begin
      create_cq(q, 255);
      create_sq(q, 255, q, sq_prio_e'(1 + ((q - 1) / 4)), q);
    end
    for (int q = 1; q <= 12; q++) host_backlog[q] = 100000;
    check_turns = 1'b1;
    wait_cycles(2000);
    for (int k = 0; k < 4; k++) base[k] = class_commands[k];
    wait_cycles(8000);
    total = 0;
    for (int k = 1; k < 4; k++) total += class_commands[k] - base[k];
    share_high = real'(class_commands[1] - base[1]) / real'(total);
    share_medium = real'(class_commands[2] - base[2]) / real'(total);
    share_low = real'(class_commands[3] - base[3]) / real'(total);
    $display("[%0d] weights 6:3:1 gave shares %0.3f %0.3f %0.3f of %0d commands", cycle,
             share_high, share_medium, share_low, total);
    if (share_high < 0.57 || share_high > 0.63 || share_medium < 0.27 || share_medium > 0.33 ||
        share_low < 0.07 || share_low > 0.13) begin
      fail("weighted shares off 6:3:1");
    end

    // urgent and admin strictly ahead of the weighted classes
    create_cq(20, 255);
    create_sq(20, 255, 20, PRIO_URGENT, 20);
    create_sq(21, 255, 20, PRIO_URGENT, 21);
    wait_cycles(10);
    check_strict = 1'b1;
    host_backlog[0] = 400;
    host_backlog[20] = 400;
    host_backlog[21] = 400;
    wait_cycles(4000);
    check_strict = 1'b0;
    $display("[%0d] strict classes: %0d admin, %0d urgent commands", cycle, admitted_total[0],
             admitted_total[20] + admitted_total[21]);
    if (admitted_total[0] != 400 || admitted_total[20] + admitted_total[21] != 800) begin
      fail("admin or urgent backlog not admitted");
    end
    for (int q = 0; q < NUM_QUEUES; q++) host_backlog[q] = 0;
    wait_drained(40000);
    check_inflight_zero();
    fetch_delay_min = 2;
    fetch_delay_max = 30;
  endtask

  task automatic phase_burst();
    start_phase("burst", 1'b0, 1);
    consume_percent = 90;
    create_cq(0, 63);
    create_sq(0, 63, 0, PRIO_URGENT, 0);
    create_cq(1, 255);
    for (int q = 1; q <= 4; q++) create_sq(q, 255, 1, PRIO_HIGH, 7);
    for (int q = 1; q <= 4; q++) host_backlog[q] = 500;
    group_allow_value[7] = 8;
    wait_drained(40000);
    $display("[%0d] burst 1: largest admission %0d", cycle, max_count_seen);
    if (max_count_seen != 2) fail($sformatf("burst 1 largest admission %0d", max_count_seen));

    // allowance below the burst caps the admission
    mbx_arb_cfg.burst <= 3'd7;
    group_allow_value[7] = 3;
    max_count_seen = 0;
    for (int q = 1; q <= 4; q++) host_backlog[q] = 500;
    wait_drained(40000);
    $display("[%0d] allowance 3: largest admission %0d", cycle, max_count_seen);
    if (max_count_seen != 3) fail($sformatf("allowance 3 largest admission %0d", max_count_seen));
    check_inflight_zero();
  endtask

  task automatic phase_cq_room();
    start_phase("CQ room", 1'b1, 7);
    consume_percent = 3;
    consume_batch   = 1;
    cpl_delay_min   = 1;
    cpl_delay_max   = 6;
    create_cq(0, 63);
    create_sq(0, 63, 0, PRIO_URGENT, 0);
    create_cq(5, 7);
    for (int q = 1; q <= 4; q++) create_sq(q, 63, 5, PRIO_LOW, 9);
    create_cq(6, 1);
    create_sq(6, 1, 6, PRIO_MEDIUM, 10);
    create_sq(7, 1, 6, PRIO_URGENT, 11);
    for (int q = 1; q <= 4; q++) host_backlog[q] = 300;
    host_backlog[6] = 200;
    host_backlog[7] = 200;
    wait_drained(200000);
    $display("[%0d] CQ room: %0d admissions, all drained", cycle, admissions_seen);
    check_inflight_zero();
    consume_percent = 60;
    consume_batch   = 16;
    cpl_delay_min   = 4;
    cpl_delay_max   = 40;
  endtask

  // The event FIFO is small, so bad doorbells are spaced out to keep the mailbox ahead.
  task automatic ring_spaced(doorbell_t db);
    doorbell_queue.push_back(db);
    wait_cycles(8);
  endtask

  task automatic phase_bad_doorbells();
    doorbell_t db;
    start_phase("bad doorbells", 1'b0, 7);
    event_ready_percent = 30;
    create_cq(0, 15);
    create_sq(0, 15, 0, PRIO_URGENT, 0);
    create_cq(2, 15);
    create_sq(2, 15, 2, PRIO_HIGH, 2);
    wait_cycles(5);

    // tail beyond the size, head beyond the size and beyond the tail
    db = '{is_cq: 1'b0, qid: 8'd2, value: 16'd16};
    ring_spaced(db);
    db = '{is_cq: 1'b0, qid: 8'd2, value: 16'hFFFF};
    ring_spaced(db);
    db = '{is_cq: 1'b1, qid: 8'd2, value: 16'd20};
    ring_spaced(db);
    db = '{is_cq: 1'b1, qid: 8'd2, value: 16'd3};
    ring_spaced(db);

    // queues that do not exist or are not enabled
    db = '{is_cq: 1'b0, qid: 8'd9, value: 16'd1};
    ring_spaced(db);
    db = '{is_cq: 1'b1, qid: 8'd9, value: 16'd0};
    ring_spaced(db);
    db = '{is_cq: 1'b0, qid: 8'd200, value: 16'd1};
    ring_spaced(db);

    // a legal tail, then the same tail again
    db = '{is_cq: 1'b0, qid: 8'd2, value: 16'd2};
    ring_spaced(db);
    db = '{is_cq: 1'b0, qid: 8'd2, value: 16'd2};
    ring_spaced(db);
    host_tail[2] = 2;
    wait_cycles(30);
    if (admitted_total[2] != 2) fail($sformatf("SQ 2 admitted %0d, expected 2", admitted_total[2]));
    check_events();
    wait_drained(2000);

    // head doorbells inside and outside the posted region once entries are posted
    if (cq_tail[2] != 2) fail($sformatf("CQ 2 tail %0d", cq_tail[2]));
    consume_percent = 0;
    db = '{is_cq: 1'b0, qid: 8'd2, value: 16'd6};
    doorbell_queue.push_back(db);
    host_tail[2] = 6;
    wait_cycles(100);
    db = '{is_cq: 1'b1, qid: 8'd2, value: 16'd7};
    doorbell_queue.push_back(db);
    db = '{is_cq: 1'b1, qid: 8'd2, value: 16'd6};
    doorbell_queue.push_back(db);
    wait_cycles(10);
    if (arb_cpl_cq_head[2] != qptr_t'(6)) fail($sformatf("CQ 2 head %0d", arb_cpl_cq_head[2]));
    check_events();
    consume_percent = 60;
    event_ready_percent = 80;
    wait_drained(2000);
    check_inflight_zero();
  endtask

  // Invalid doorbells while the mailbox takes no event. The port holds them off once the event
  // FIFO has no room left, and every event arrives in order once the mailbox takes them again.
  task automatic phase_event_hold();
    localparam int unsigned DOORBELLS = 45;
    doorbell_t   db;
    int unsigned presented;
    int unsigned low_cycles;
    start_phase("event hold", 1'b0, 7);
    event_ready_percent = 0;
    create_cq(3, 15);
    create_sq(3, 15, 3, PRIO_HIGH, 3);
    wait_cycles(5);
    for (int unsigned k = 0; k < DOORBELLS; k++) begin
      db = '{is_cq: k[0], qid: 8'(NUM_QUEUES + k), value: 16'(k)};
      doorbell_queue.push_back(db);
    end
    low_cycles = 0;
    for (int k = 0; k < 300; k++) begin
      @(negedge clk);
      if (!arb_bar_db_ready) low_cycles++;
    end
    presented = DOORBELLS - doorbell_queue.size();
    $display("[%0d] event hold: %0d of %0d doorbells presented with no event taken", cycle,
             presented, DOORBELLS);
    if (presented < 4 || presented > 8) fail($sformatf("%0d doorbells presented", presented));
    if (low_cycles < 290) fail($sformatf("ready low for only %0d of 300 cycles", low_cycles));

    // a valid doorbell behind the held ones waits for them and then applies
    db = '{is_cq: 1'b0, qid: 8'd3, value: 16'd2};
    doorbell_queue.push_back(db);
    host_tail[3] = 2;
    wait_cycles(50);
    if (admitted_total[3] != 0) fail("doorbell admitted ahead of the held ones");
    event_ready_percent = 30;
    wait_cycles(600);
    if (doorbell_queue.size() != 0)
      fail($sformatf("%0d doorbells still held", doorbell_queue.size()));
    if (admitted_total[3] != 2) fail($sformatf("SQ 3 admitted %0d, expected 2", admitted_total[3]));
    if (seen_events.size() != DOORBELLS) fail($sformatf("%0d events seen", seen_events.size()));
    check_events();
    event_ready_percent = 80;
    wait_drained(2000);
    check_inflight_zero();
  endtask

  task automatic phase_same_cycle();
    start_phase("doorbell during admission", 1'b0, 7);
    fetch_delay_min = 1;
    fetch_delay_max = 2;
    create_cq(0, 63);
    create_sq(0, 63, 0, PRIO_URGENT, 0);
    create_cq(3, 255);
    create_sq(3, 1023, 3, PRIO_HIGH, 5);
    wait_cycles(5);

    // one entry per doorbell, every cycle, so doorbells meet admissions of the same SQ
    for (int k = 0; k < 600; k++) begin
      doorbell_t db;
      while (ring_distance(host_head[3], host_tail[3], 1023) >= 1023) @(posedge clk);
      host_tail[3] = (host_tail[3] + 1) % 1024;
      db = '{is_cq: 1'b0, qid: 8'd3, value: 16'(host_tail[3])};
      doorbell_queue.push_back(db);
      @(posedge clk);
    end
    wait_drained(20000);
    $display("[%0d] doorbell every cycle: %0d entries admitted", cycle, admitted_total[3]);
    if (admitted_total[3] != 600) fail($sformatf("SQ 3 admitted %0d of 600", admitted_total[3]));
    check_inflight_zero();
    fetch_delay_min = 2;
    fetch_delay_max = 30;
  endtask

  task automatic phase_stop();
    int unsigned value;
    int unsigned admitted_before;
    start_phase("stop", 1'b1, 7);
    create_cq(0, 63);
    create_sq(0, 63, 0, PRIO_URGENT, 0);
    create_cq(4, 255);
    create_sq(4, 255, 4, PRIO_MEDIUM, 4);
    create_sq(8, 255, 4, PRIO_URGENT, 8);
    host_backlog[4] = 5000;
    host_backlog[8] = 5000;
    wait_cycles(500);
    sq_op(4, QOP_STOP);
    sq_op(8, QOP_STOP);
    wait_cycles(3);
    admitted_before = admitted_total[4];
    wait_cycles(400);
    if (inflight_total != 0) fail($sformatf("model in flight %0d after stop", inflight_total));
    read_inflight(4, value);
    if (value != 0) fail($sformatf("SQ 4 in flight %0d after stop", value));
    read_inflight(8, value);
    if (value != 0) fail($sformatf("SQ 8 in flight %0d after stop", value));
    check_inflight_zero();
    if (admitted_total[4] != admitted_before) fail("SQ 4 admitted while stopped");

    // start again, then stop, wait and delete
    sq_op(4, QOP_START);
    wait_cycles(200);
    if (admitted_total[4] == admitted_before) fail("SQ 4 not admitted after start");
    read_inflight(4, value);
    $display("[%0d] SQ 4 restarted with %0d in flight", cycle, value);
    if (value == 0) fail("SQ 4 in flight count reads zero while busy");
    sq_op(4, QOP_STOP);
    wait_cycles(400);
    read_inflight(4, value);
    if (value != 0) fail($sformatf("SQ 4 in flight %0d before delete", value));
    sq_op(4, QOP_DELETE);
    sq_op(8, QOP_DELETE);
    host_backlog[4] = 0;
    host_backlog[8] = 0;
    wait_cycles(50);
    check_inflight_zero();
  endtask

  task automatic phase_tag_pools();
    longint rung_at;
    longint admitted_at;
    int unsigned latency;
    start_phase("tag pools", 1'b1, 7);
    consume_percent = 90;
    create_cq(0, 63);
    create_sq(0, 63, 0, PRIO_URGENT, 0);
    for (int q = 1; q < NUM_QUEUES; q++) begin
      create_cq(q, 255);
      create_sq(q, 255, q, (q == 77) ? PRIO_URGENT : sq_prio_e'(1 + (q % 3)), q % NUM_GROUPS);
    end
    release_hold = 1'b1;
    for (int q = 1; q < NUM_QUEUES; q++) if (q != 77) host_backlog[q] = 100000;
    wait_cycles(3000);
    $display("[%0d] releases held: %0d in flight, shared use %0d of %0d", cycle, inflight_total,
             shared_usage(), NUM_CMD_TAGS - OWN_TAGS * reserved_count());
    if (shared_usage() != NUM_CMD_TAGS - OWN_TAGS * reserved_count()) begin
      fail("shared pool not used up");
    end

    // the urgent SQ is admitted from its own tags
    host_backlog[77] = 8;
    rung_at = -1;
    admitted_at = -1;
    while (admitted_at < 0 && longint'(cycle) < 400_000) begin
      @(posedge clk);
      if (rung_at < 0 && bar_arb_db_valid && bar_arb_db.qid == 8'd77 && !bar_arb_db.is_cq) begin
        rung_at = longint'(cycle);
      end
      if (rung_at >= 0 && arb_fetch_admit_valid && arb_fetch_admit.qid == 8'd77) begin
        admitted_at = longint'(cycle);
      end
      if (rung_at >= 0 && longint'(cycle) - rung_at > 200) break;
    end
    latency = int'(admitted_at - rung_at);
    $display("[%0d] urgent SQ with the shared pool empty: admitted %0d cycles after its doorbell",
             cycle, latency);
    if (admitted_at < 0 || latency > 64) fail("urgent SQ not admitted within 64 cycles");

    // the admin SQ too
    host_backlog[0] = 8;
    wait_cycles(200);
    if (admitted_total[0] == 0) fail("admin SQ not admitted with the shared pool empty");
    release_hold = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) host_backlog[q] = 0;
    wait_drained(100000);
    check_inflight_zero();
  endtask

  task automatic phase_small_ring();
    start_phase("queue of two entries", 1'b0, 7);
    create_cq(0, 63);
    create_sq(0, 63, 0, PRIO_URGENT, 0);
    create_cq(9, 1);
    create_sq(9, 1, 9, PRIO_LOW, 12);
    create_cq(10, 3);
    create_sq(10, 1, 10, PRIO_HIGH, 13);
    create_sq(11, 1, 10, PRIO_HIGH, 13);
    host_backlog[9]  = 300;
    host_backlog[10] = 300;
    host_backlog[11] = 300;
    wait_drained(200000);
    $display("[%0d] two-entry SQs wrapped: %0d, %0d and %0d commands", cycle, admitted_total[9],
             admitted_total[10], admitted_total[11]);
    if (admitted_total[9] != 300 || admitted_total[10] != 300 || admitted_total[11] != 300) begin
      fail("two-entry queues lost commands");
    end
    check_inflight_zero();
  endtask

  task automatic start_traffic(int unsigned queues);
    create_cq(0, 63);
    create_sq(0, 63, 0, PRIO_URGENT, 0);
    for (int q = 1; q <= int'(queues); q++) begin
      create_cq(q, 31);
      create_sq(q, 63, q, sq_prio_e'(q % 4), q);
    end
    for (int q = 0; q <= int'(queues); q++) host_backlog[q] = 100000;
  endtask

  function automatic int unsigned admitted_sum();
    int unsigned sum;
    sum = 0;
    for (int q = 0; q < NUM_QUEUES; q++) sum += admitted_total[q];
    return sum;
  endfunction

  task automatic phase_run_and_reset();
    int unsigned admitted_before;
    doorbell_t   db;
    start_phase("run, clear and reset", 1'b1, 2);
    start_traffic(8);
    wait_cycles(800);

    // admission stops while run is low and resumes after
    set_run(1'b0);
    wait_cycles(4);
    admitted_before = admitted_sum();
    wait_cycles(300);
    if (admitted_sum() != admitted_before) fail("admitted while run was low");
    set_run(1'b1);
    wait_cycles(300);
    if (admitted_sum() == admitted_before) fail("no admission after run returned");

    // controller reset clear in mid-traffic, then a doorbell to a queue that is gone
    clear_all();
    wait_cycles(2);
    if (arb_ctrl_inflight != '0) fail("in-flight count survived the clear");
    db = '{is_cq: 1'b0, qid: 8'd1, value: 16'd1};
    doorbell_queue.push_back(db);
    wait_cycles(40);
    if (admissions_seen != 0) fail("admission after the clear");
    check_events();

    // traffic again, then rst_n in mid-traffic
    set_run(1'b1);
    start_traffic(8);
    wait_cycles(800);
    @(negedge clk);
    rst_n = 1'b0;
    set_run(1'b0);
    reset_models();
    for (int k = 0; k < 3; k++) begin
      @(negedge clk);
      if (arb_fetch_admit_valid || arb_reg_admit_valid || arb_mbx_event_valid ||
          arb_reg_charge_valid || arb_ctrl_inflight != '0) begin
        fail("outputs active in reset");
      end
    end

    // a doorbell waiting in the first cycle after reset, presented once ready has risen
    db = '{is_cq: 1'b0, qid: 8'd1, value: 16'd1};
    doorbell_queue.push_back(db);
    if (arb_bar_db_ready) fail("doorbell ready in reset");
    rst_n = 1'b1;
    @(posedge clk);
    @(negedge clk);
    if (bar_arb_db_valid) fail("doorbell presented without ready in the first cycle after reset");
    if (!arb_bar_db_ready) fail("doorbell ready low in the second cycle after reset");
    @(posedge clk);
    @(negedge clk);
    if (!bar_arb_db_valid) fail("doorbell not presented once ready rose");
    if (arb_fetch_admit_valid || arb_mbx_event_valid) fail("outputs active after reset");
    wait_cycles(40);
    check_events();
    set_run(1'b1);
    start_traffic(8);
    wait_cycles(800);
    if (admitted_sum() == 0) fail("no admission after reset");
    for (int q = 0; q < NUM_QUEUES; q++) host_backlog[q] = 0;
    wait_drained(20000);
    check_inflight_zero();
  endtask

  // MAIN
  initial begin
    int unsigned seed;
    phase_name = "reset";
    error_count = 0;
    cycle = 0;
    rst_n = 1'b0;
    ctrl_all_run = 1'b0;
    model_run = 1'b0;
    run_low_cycle = 0;
    ctrl_all_clear = 1'b0;
    ctrl_arb_wrr = 1'b0;
    ctrl_all_qcfg_valid = 1'b0;
    ctrl_all_qcfg = '0;
    mbx_arb_cfg = '{hpw: 8'd0, mpw: 8'd0, lpw: 8'd0, burst: 3'd7};
    parse_arb_charge_valid = 1'b0;
    parse_arb_charge = '0;
    mbx_arb_stat_qid = '0;
    fetch_delay_min = 2;
    fetch_delay_max = 30;
    cpl_delay_min = 4;
    cpl_delay_max = 40;
    consume_percent = 60;
    consume_batch = 16;
    event_ready_percent = 80;
    host_pointer = 0;
    consume_pointer = 0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_allow_value[g] = 8;
      group_blocked[g] = 1'b0;
    end
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    $display("queue_arb testbench, seed %0d", seed);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    phase_latency();
    phase_bad_doorbells();
    phase_event_hold();
    phase_same_cycle();
    phase_burst();
    phase_small_ring();
    phase_cq_room();
    phase_stop();
    phase_round_robin();
    phase_weighted();
    phase_tag_pools();
    phase_run_and_reset();

    if (error_count == 0) begin
      $display("TEST PASS queue_arb");
    end else begin
      $display("TEST FAIL queue_arb: %0d errors", error_count);
    end
    $finish;
  end

  // BYTE CHARGE PATH
  // A charge every few cycles to a random enabled SQ must come out registered with its group.
  typedef struct {
    int unsigned group;
    int unsigned length;
  } charge_expect_t;
  charge_expect_t charge_expected[$];

  always @(posedge clk) begin
    if (!rst_n || ctrl_all_clear) begin
      parse_arb_charge_valid <= 1'b0;
      charge_expected.delete();
    end else begin
      int unsigned q;
      q = $urandom % NUM_QUEUES;
      if (arb_reg_charge_valid) begin
        if (charge_expected.size() == 0) begin
          fail("unexpected byte charge");
        end else begin
          charge_expect_t expect_item;
          expect_item = charge_expected.pop_front();
          if (arb_reg_charge.group != group_t'(expect_item.group) ||
              arb_reg_charge.length_units != units_t'(expect_item.length)) begin
            fail("byte charge group or units wrong");
          end
        end
      end
      parse_arb_charge_valid <= 1'b0;
      if (sq_enable[q] && (($urandom % 4) == 0)) begin
        charge_expect_t expect_item;
        parse_arb_charge_valid <= 1'b1;
        parse_arb_charge.qid <= qid_t'(q);
        parse_arb_charge.length_units <= units_t'(q * 7 + 1);
        expect_item.group  = sq_group[q];
        expect_item.length = q * 7 + 1;
        charge_expected.push_back(expect_item);
      end
    end
  end

endmodule
