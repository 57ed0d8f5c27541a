// Testbench of okn_regulator behind the real okn_queue_arb, wired as in okn_top.
module tb_reg_arb;
  import okn_pkg::*;
  import reg_arb_model_pkg::*;

  localparam int unsigned NUM_CMD_TAGS = 1024;
  localparam longint DEFAULT_MAX_CYCLES = 12_000_000;
  localparam real RATE_TOLERANCE = 0.005;
  localparam longint IDLE_JUMP = longint'(1) << 38;
  localparam longint SCRUB_WAIT = 600_000;  // every group swept at least once
  localparam longint IDLE_DOORBELL_LATENCY = 4;  // idle doorbell to admission, queue arbiter
  localparam longint CI_RATE_COMMANDS = 20_000;
  localparam int unsigned MAX_ERRORS_SHOWN = 200;

  // CLOCK, RESET AND WATCHDOG
  logic clk;
  logic rst_n;
  longint cycle;
  longint max_cycles;
  string test_name;
  int unsigned errors;
  string first_error;
  string error_log[$];  // every error up to MAX_ERRORS_SHOWN, repeated in the verdict
  longint rate_commands;  // measured per group, +COMMANDS=n

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    int unsigned seed;
    if ($value$plusargs("verilator+seed+%d", seed)) void'($urandom(seed));
    rst_n = 1'b0;
    cycle = 0;
    errors = 0;
    first_error = "";
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = DEFAULT_MAX_CYCLES;
    if (!$value$plusargs("COMMANDS=%d", rate_commands)) rate_commands = CI_RATE_COMMANDS;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $display("TEST FAIL reg_arb_%s: watchdog expired after %0d cycles", test_name, cycle);
      $finish;
    end
  end

  function automatic void fail(string message);
    errors++;
    if (errors == 1) first_error = message;
    if (errors <= 10) $display("[%0d] ERROR %s: %s", cycle, test_name, message);
    if (errors <= MAX_ERRORS_SHOWN) error_log.push_back(message);
  endfunction

  // UNITS UNDER TEST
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
  logic                           mbx_reg_cfg_valid;
  group_cfg_t                     mbx_reg_cfg;
  okn_time_t                      reg_all_time;

  okn_queue_arb #(
      .NUM_QUEUES  (NUM_QUEUES),
      .NUM_CMD_TAGS(NUM_CMD_TAGS),
      .NUM_GROUPS  (NUM_GROUPS)
  ) u_queue_arb (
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

  okn_regulator #(
      .NUM_GROUPS(NUM_GROUPS)
  ) u_regulator (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl_all_clear      (ctrl_all_clear),
      .mbx_reg_cfg_valid   (mbx_reg_cfg_valid),
      .mbx_reg_cfg         (mbx_reg_cfg),
      .arb_reg_admit_valid (arb_reg_admit_valid),
      .arb_reg_admit       (arb_reg_admit),
      .arb_reg_charge_valid(arb_reg_charge_valid),
      .arb_reg_charge      (arb_reg_charge),
      .reg_arb_open        (reg_arb_open),
      .reg_arb_allow       (reg_arb_allow),
      .reg_all_time        (reg_all_time)
  );

  // MODELS
  reg_arb_env u_env (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctrl_all_run           (ctrl_all_run),
      .ctrl_all_clear         (ctrl_all_clear),
      .ctrl_arb_wrr           (ctrl_arb_wrr),
      .ctrl_all_qcfg_valid    (ctrl_all_qcfg_valid),
      .ctrl_all_qcfg          (ctrl_all_qcfg),
      .mbx_arb_cfg            (mbx_arb_cfg),
      .mbx_reg_cfg_valid      (mbx_reg_cfg_valid),
      .mbx_reg_cfg            (mbx_reg_cfg),
      .bar_arb_db_valid       (bar_arb_db_valid),
      .arb_bar_db_ready       (arb_bar_db_ready),
      .bar_arb_db             (bar_arb_db),
      .arb_mbx_event_valid    (arb_mbx_event_valid),
      .mbx_arb_event_ready    (mbx_arb_event_ready),
      .arb_mbx_event          (arb_mbx_event),
      .cpl_arb_cq_tail        (cpl_arb_cq_tail),
      .arb_fetch_admit_valid  (arb_fetch_admit_valid),
      .arb_fetch_admit        (arb_fetch_admit),
      .fetch_arb_fetched_valid(fetch_arb_fetched_valid),
      .fetch_arb_fetched      (fetch_arb_fetched),
      .parse_arb_charge_valid (parse_arb_charge_valid),
      .parse_arb_charge       (parse_arb_charge),
      .cpl_all_release_valid  (cpl_all_release_valid),
      .cpl_all_release        (cpl_all_release),
      .mbx_arb_stat_qid       (mbx_arb_stat_qid)
  );

  reg_arb_monitor u_mon (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .arb_fetch_admit_valid (arb_fetch_admit_valid),
      .arb_fetch_admit       (arb_fetch_admit),
      .arb_reg_admit_valid   (arb_reg_admit_valid),
      .arb_reg_admit         (arb_reg_admit),
      .parse_arb_charge_valid(parse_arb_charge_valid),
      .parse_arb_charge      (parse_arb_charge),
      .arb_reg_charge_valid  (arb_reg_charge_valid),
      .arb_reg_charge        (arb_reg_charge),
      .reg_all_time          (reg_all_time)
  );

  // ARBITER WAIT
  // Cycles an admission landed after the earliest cycle its open verdict allowed, which is the
  // share of any rate loss that the regulator does not cause.
  longint open_since  [NUM_GROUPS];
  longint arbiter_wait[NUM_GROUPS];
  longint arbiter_late[NUM_GROUPS];

  initial begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      open_since[g]   = -1;
      arbiter_wait[g] = 0;
      arbiter_late[g] = 0;
    end
  end

  // Cycles the port opened after the earliest admission the command contracts allow, which is
  // the share the regulator causes.
  longint reopen_late[NUM_GROUPS];
  longint reopen_wait[NUM_GROUPS];

  initial begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      reopen_late[g] = 0;
      reopen_wait[g] = 0;
    end
  end

  function automatic longint earliest_cycle(int unsigned g);
    longint earliest;
    earliest = 0;
    if (u_mon.peak[g].increment != 0 && u_mon.peak[g].started)
      earliest = u_mon.peak[g].tat - u_mon.peak[g].limit;
    if (u_mon.sust[g].increment != 0 && u_mon.sust[g].started &&
        u_mon.sust[g].tat - u_mon.sust[g].limit > earliest)
      earliest = u_mon.sust[g].tat - u_mon.sust[g].limit;
    return (earliest + ONE_CYCLE - 1) / ONE_CYCLE;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (reg_arb_open[g] && open_since[g] < 0 && u_mon.entries[g] > 0) begin
          longint late;
          late = longint'(reg_all_time) + REG_VERDICT_LEAD - earliest_cycle(g);
          if (late > 0) begin
            reopen_late[g]++;
            reopen_wait[g] += late;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (arb_reg_admit_valid) begin
        int unsigned g;
        g = int'(arb_reg_admit.group);
        if (open_since[g] >= 0 && cycle > open_since[g] + REG_VERDICT_LEAD) begin
          arbiter_wait[g] += cycle - open_since[g] - REG_VERDICT_LEAD;
          arbiter_late[g]++;
        end
      end
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (!reg_arb_open[g]) open_since[g] = -1;
        else if (open_since[g] < 0) open_since[g] = cycle;
      end
    end
  end

  // SETUP HELPERS
  int unsigned used_queues[$];

  task automatic reset_units();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
  endtask

  task automatic add_group(input int unsigned g, input contract_t c);
    u_env.set_contract(g, c);
    u_mon.set_contract(g, c);
  endtask

  task automatic add_queue(input int unsigned q, input int unsigned g, input int unsigned host_min,
                           input int unsigned host_max, input units_mode_e mode = UNITS_FIXED,
                           input int unsigned length = 8);
    queue_units_mode[q]  = mode;
    queue_units_value[q] = length;
    u_env.create_queue(q, g, host_min, host_max);
    u_mon.group_queues[g]++;
    used_queues.push_back(q);
  endtask

  // One delay instead of a wake-up per edge keeps long waits cheap. The delay runs from a
  // falling edge, so it never races the rising edge it ends on.
  task automatic wait_cycles(input longint count);
    @(negedge clk);
    if (count > 1) #(10 * (count - 1));
    @(posedge clk);
  endtask

  task automatic wait_entries(input int unsigned g, input longint count, input longint timeout);
    longint start;
    start = cycle;
    while (u_mon.entries[g] < count && cycle - start < timeout) wait_cycles(100);
    if (u_mon.entries[g] < count)
      fail($sformatf(
           "group %0d reached %0d of %0d entries in %0d cycles", g, u_mon.entries[g], count, timeout
           ));
  endtask

  task automatic wait_queues_drained(input int unsigned queues[$], input longint timeout);
    longint start;
    bit     all_done;
    start = cycle;
    do begin
      wait_cycles(50);
      all_done = 1'b1;
      foreach (queues[i]) if (!u_env.drained(queues[i])) all_done = 1'b0;
    end while (!all_done && cycle - start < timeout);
    foreach (queues[i]) begin
      int unsigned q;
      q = queues[i];
      if (!u_env.drained(q))
        fail($sformatf(
             "queue %0d not drained: rung %0d admitted %0d completed %0d",
             q,
             u_env.rung[q],
             u_env.admitted[q],
             u_env.completed[q]
             ));
    end
  endtask

  // Deferred, never dropped: every rung entry is admitted, fetched, parsed and completed.
  task automatic drain_all(input longint timeout);
    longint rung_total;
    longint entry_total;
    foreach (used_queues[i]) u_env.stop_submitting(used_queues[i]);
    wait_queues_drained(used_queues, timeout);
    wait_cycles(20);
    rung_total  = 0;
    entry_total = 0;
    foreach (used_queues[i]) rung_total += u_env.rung[used_queues[i]];
    for (int g = 0; g < NUM_GROUPS; g++) begin
      entry_total += u_mon.entries[g];
      if (u_mon.charges[g] != u_mon.entries[g])
        fail($sformatf(
             "group %0d admitted %0d commands and was charged %0d times",
             g,
             u_mon.entries[g],
             u_mon.charges[g]
             ));
    end
    if (entry_total != rung_total)
      fail($sformatf("regulator saw %0d entries, host rang %0d", entry_total, rung_total));
    if (arb_ctrl_inflight != '0)
      fail($sformatf("%0d commands in flight after the drain", arb_ctrl_inflight));
    $display("MEASURE %s_drained entries=%0d doorbells=%0d cycles=%0d", test_name, rung_total,
             u_env.doorbells_sent, cycle);
  endtask

  // Rate of the group against the contract and against the reference GCRA of a greedy source,
  // from the least-squares slope of its entries over time.
  function automatic void check_rate(string label, int unsigned g);
    real contract_rate;
    real model_rate;
    real measured;
    real endpoints;
    longint binding;
    contract_t c;
    c = u_mon.contracts[g];
    binding = c.sust_t > c.peak_t ? c.sust_t : c.peak_t;
    contract_rate = 256.0 / real'(binding);
    model_rate = greedy_rate(c, 20000);
    measured = u_mon.fitted_rate(g);
    endpoints = u_mon.rate(g);
    $display(
        "MEASURE %s_%s group=%0d commands=%0d T=%0.4f tau_s=%0.2f measured/contract=%0.5f model/contract=%0.5f measured/model=%0.5f endpoints/model=%0.5f late_admissions=%0d arbiter_wait=%0d late_reopens=%0d regulator_wait=%0d",
        test_name, label, g, u_mon.last_count[g] - u_mon.rate_first_count[g], cycles(binding),
        cycles(c.sust_tau), measured / contract_rate, model_rate / contract_rate,
        measured / model_rate, endpoints / model_rate, arbiter_late[g], arbiter_wait[g],
        reopen_late[g], reopen_wait[g]);
    if (measured < model_rate * (1.0 - RATE_TOLERANCE) ||
        measured > model_rate * (1.0 + RATE_TOLERANCE))
      fail($sformatf(
           "%s: rate %0.5f of the reference GCRA rate, allowed 0.995 to 1.005",
           label,
           measured / model_rate
           ));
  endfunction

  // Bursts at the peak spacing are held to MBS. The longest run faster than the midpoint of T_p
  // and T_s is held to the sustained bound over its own span, 1 + (w + tau_s) / T_s, which is MBS
  // when the run keeps the peak spacing exactly.
  function automatic void check_burst(string label, int unsigned g);
    contract_t c;
    longint    expected;
    longint    span_bound;
    c = u_mon.contracts[g];
    expected = mbs(c);
    span_bound = 1 + (u_mon.fast_span[g] + c.sust_tau) / c.sust_t;
    $display(
        "MEASURE %s_%s group=%0d at_peak_spacing=%0d mbs=%0d longest_run=%0d span=%0.0f bound_for_span=%0d",
        test_name, label, g, u_mon.burst_longest[g], expected, u_mon.fast_longest[g], cycles(
        u_mon.fast_span[g]), span_bound);
    if (u_mon.burst_longest[g] > expected)
      fail($sformatf(
           "%s: burst of %0d at the peak spacing, MBS %0d", label, u_mon.burst_longest[g], expected
           ));
    if (u_mon.fast_longest[g] > span_bound)
      fail($sformatf(
           "%s: run of %0d in %0.0f cycles, bound %0d",
           label,
           u_mon.fast_longest[g],
           cycles(
               u_mon.fast_span[g]
           ),
           span_bound
           ));
  endfunction

  function automatic string margin_text(window_t w);
    if (w.increment == 0) return "off";
    if (w.worst > longint'(64'h3FFF_FFFF_FFFF_0000)) return "none";
    return $sformatf("%0.2f", cycles(w.worst));
  endfunction

  // smallest slack, in cycles, between an entry and the window bound of its group
  function automatic void report_windows(int unsigned g);
    $display(
        "MEASURE %s_window group=%0d entries=%0d admissions=%0d largest=%0d peak_margin=%s sust_margin=%s",
        test_name, g, u_mon.entries[g], u_mon.admissions[g], u_mon.largest_batch[g], margin_text(
        u_mon.peak_window[g]), margin_text(u_mon.sust_window[g]));
  endfunction

  // TESTS
  task automatic test_rate();
    add_group(1, contract(12, 24, 20.5, 400));
    add_group(2, contract(8, 64, 25.75, 2000));
    add_group(3, contract(0, 0, 22.25, 100));
    add_queue(1, 1, 40, 120);
    for (int q = 2; q <= 5; q++) add_queue(q, 2, 40, 120);
    add_queue(6, 3, 40, 120);
    add_queue(7, 3, 40, 120);
    u_env.start_run();
    foreach (used_queues[i]) u_env.keep_backlogged(used_queues[i]);
    for (int g = 1; g <= 3; g++) wait_entries(g, rate_commands + 1000, rate_commands * 80);
    drain_all(100_000);
    check_rate("dual_fraction", 1);
    check_rate("four_queues", 2);
    check_rate("fraction_two_queues", 3);
    for (int g = 1; g <= 3; g++) report_windows(g);
  endtask

  // a zero limit, with a whole and with fractional increments
  task automatic test_rate_tau0();
    add_group(1, contract(0, 0, 47, 0));
    add_group(2, contract(0, 0, 40.5, 0));
    add_group(3, contract(0, 0, 33.3, 0));
    for (int g = 1; g <= 3; g++) add_queue(g, g, 40, 120);
    u_env.start_run();
    foreach (used_queues[i]) u_env.keep_backlogged(used_queues[i]);
    for (int g = 1; g <= 3; g++) wait_entries(g, rate_commands + 1000, rate_commands * 80);
    drain_all(100_000);
    check_rate("T47", 1);
    check_rate("T40_5", 2);
    check_rate("T33_3", 3);
    for (int g = 1; g <= 3; g++) begin
      check_burst("window", g);
      report_windows(g);
    end
  endtask

  task automatic test_burst();
    contract_t c[4];
    c[0] = contract(50, 0, 200, 1500);
    c[1] = contract(60, 0, 150, 900);
    c[2] = contract(48, 0, 120, 1000);
    c[3] = contract(50, 1, 200, 1500);
    for (int g = 1; g <= 4; g++) add_group(g, c[g-1]);
    add_queue(1, 1, 60, 200);
    add_queue(2, 2, 60, 200);
    add_queue(3, 3, 60, 200);
    add_queue(4, 3, 60, 200);
    add_queue(5, 4, 60, 200);
    u_env.start_run();
    for (int round = 0; round < 12; round++) begin
      u_env.submit(1, 3 * mbs(c[0]));
      u_env.submit(2, 3 * mbs(c[1]));
      u_env.submit(3, 2 * mbs(c[2]));
      u_env.submit(4, 2 * mbs(c[2]));
      u_env.submit(5, 3 * mbs(c[3]));
      wait_queues_drained(used_queues, 200_000);
      wait_cycles(longint'(3000 + $urandom % 2000));
    end
    drain_all(100_000);
    check_burst("mbs_11a", 1);
    check_burst("mbs_11b", 2);
    check_burst("mbs_14_two_queues", 3);
    check_burst("mbs_11_peak_tau1", 4);
    for (int g = 1; g <= 4; g++) report_windows(g);
  endtask

  task automatic test_window();
    longint stop_at;
    add_group(1, contract(16, 40, 40, 800));
    add_group(2, contract(30, 0, 64.5, 3000));
    add_group(3, contract(0, 0, 100, 1));
    add_group(4, contract(25, 100, 50, 5000, 0.125, 20000));
    add_queue(1, 1, 50, 1500);
    add_queue(2, 1, 50, 1500);
    add_queue(3, 2, 50, 1500);
    add_queue(4, 2, 50, 1500);
    add_queue(5, 2, 50, 1500);
    add_queue(6, 3, 50, 1500);
    add_queue(7, 4, 50, 1500, UNITS_MIXED);
    add_queue(8, 4, 50, 1500, UNITS_MIXED);
    u_env.start_run();
    stop_at = cycle + 800_000;
    while (cycle < stop_at) begin
      int unsigned q;
      q = 1 + $urandom % 8;
      u_env.submit(q, longint'(1 + $urandom % 200));
      wait_cycles(longint'(200 + $urandom % 2800));
    end
    drain_all(1_500_000);
    for (int g = 1; g <= 4; g++) report_windows(g);
  endtask

  task automatic test_dr13();
    // The fetch unit sends a batch that crosses the page end as two reads on one tag.
    u_env.page_split = 1'b0;
    add_group(1, contract(0, 0, 575, 0));
    add_group(2, contract(150, 50, 200, 400));
    add_group(3, contract(0, 0, 0, 0));
    add_group(4, contract(0, 0, 150, 0));
    add_queue(1, 1, 1150, 1150);
    add_queue(2, 2, 1150, 1150);
    add_queue(3, 3, 1150, 1150);
    add_queue(4, 4, 1150, 1150);
    for (int g = 1; g <= 4; g++) u_mon.rate_from[g] = 20;
    u_env.start_run();
    foreach (used_queues[i]) u_env.keep_backlogged(used_queues[i]);
    wait_entries(1, 1020, 2_000_000);
    wait_entries(2, 2520, 2_000_000);
    wait_entries(4, 3340, 2_000_000);
    drain_all(100_000);
    check_rate("one_queue_575", 1);
    check_rate("one_queue_200", 2);
    check_rate("one_queue_150", 4);
    $display("MEASURE %s_open_queue commands_per_1150_cycles=%0.3f", test_name, u_mon.rate(3
             ) * 1150.0);
    for (int g = 1; g <= 2; g++) report_windows(g);
    report_windows(4);
  endtask

  task automatic test_bytes();
    longint window_count;
    longint most;
    longint times[$];
    add_group(1, contract(0, 0, 0, 0, 0.25, 5000));
    add_group(2, contract(0, 0, 0, 0, 0.5, 300));
    add_group(3, contract(0, 0, 0, 0, 1.0, 1000));
    u_mon.strict_bytes[3] = 1'b1;
    for (int q = 1; q <= 4; q++) add_queue(q, 1, 200, 1500, UNITS_MIXED);
    add_queue(5, 2, 300, 300, UNITS_FIXED, 2048);
    add_queue(6, 3, 100, 400, UNITS_FIXED, 2048);
    add_queue(7, 3, 100, 400, UNITS_FIXED, 2048);
    u_mon.rate_from[1] = 100;
    u_mon.rate_from[2] = 20;
    u_env.start_run();
    for (int q = 1; q <= 5; q++) u_env.keep_backlogged(q);

    // stale TAT: a byte group left idle for a million cycles
    u_env.submit(6, 4);
    wait_queues_drained('{6}, 100_000);
    wait_cycles(1_000_000);
    u_mon.mark(3);
    u_mon.log_times[3] = 1'b1;
    u_env.submit(6, 8);
    u_env.submit(7, 8);
    wait_queues_drained('{6, 7}, 400_000);

    wait_entries(1, 5100, 3_000_000);
    wait_entries(2, 1020, 3_000_000);
    drain_all(400_000);

    // 1 MB admissions in any 2048-cycle window after the idle stretch
    times = u_mon.time_log[3];
    most  = 0;
    foreach (times[i]) begin
      window_count = 0;
      foreach (times[j])
      if (times[j] >= times[i] && times[j] < times[i] + 2048 * ONE_CYCLE) window_count++;
      if (window_count > most) most = window_count;
    end
    $display(
        "MEASURE %s_idle_group commands=%0d most_in_2048_cycles=%0d bound=2 first_gap=%0.1f byte_margin=%s",
        test_name, times.size(), most, times.size() > 1 ? cycles(times[1] - times[0]) : 0.0,
        margin_text(u_mon.byte_window[3]));
    if (most > 2) fail($sformatf("%0d 1 MB transfers within 2048 cycles after idle", most));
    for (int g = 1; g <= 2; g++) begin
      $display(
          "MEASURE %s_group%0d commands=%0d units=%0d use_of_contract=%0.4f byte_margin=%s window_excess_mb=%0.3f allowed_mb=%0d",
          test_name, g, u_mon.entries[g], u_mon.units_total[g], u_mon.unit_rate(g) * cycles(
          u_mon.contracts[g].byte_t), margin_text(u_mon.byte_window[g]),
          real'(u_mon.byte_excess[g]) / real'(MAX_UNITS * u_mon.contracts[g].byte_t),
          u_mon.group_queues[g]);
    end
  endtask

  task automatic test_idle();
    contract_t c[3];
    okn_time_t jump_to;
    c[0] = contract(0, 0, 100, 0);
    c[1] = contract(40, 0, 100, 600);
    c[2] = contract(0, 0, 100, 1);
    for (int g = 1; g <= 3; g++) begin
      add_group(g, c[g-1]);
      add_queue(g, g, 50, 100);
    end
    u_env.start_run();
    for (int q = 1; q <= 3; q++) u_env.submit(q, 300);
    wait_queues_drained(used_queues, 200_000);

    // A second jump right after the first would put the TATs more than 2^39 behind, which no
    // design sees, because the scrub sweeps every group in between.
    for (int jump = 0; jump < 2; jump++) begin
      @(negedge clk);
      jump_to = reg_all_time + okn_time_t'(IDLE_JUMP);
      force u_regulator.reg_all_time = jump_to;
      @(negedge clk);
      release u_regulator.reg_all_time;
      wait_cycles(jump == 0 ? SCRUB_WAIT : 1000);
    end

    for (int g = 1; g <= 3; g++) begin
      u_mon.mark(g);
      u_mon.rate_from[g] = u_mon.entries[g] + 20;
      u_mon.rate_first_time[g] = -1;
      u_mon.fit_clear(g);
      u_env.submit(g, 300);
      wait_cycles(50);
    end
    wait_queues_drained(used_queues, 200_000);
    drain_all(10_000);

    for (int g = 1; g <= 3; g++) begin
      longint idle;
      idle = (u_mon.mark_first_time[g] - u_mon.idle_last_time[g]) / ONE_CYCLE;
      $display("MEASURE %s_group%0d idle_cycles=%0d doorbell_to_admission=%0d", test_name, g, idle,
               u_env.wake_latency[g]);
      if (idle <= (longint'(1) << 39)) fail($sformatf("group %0d idle only %0d cycles", g, idle));
      if (u_env.wake_latency[g] != IDLE_DOORBELL_LATENCY)
        fail($sformatf(
             "group %0d first admission after idle took %0d cycles", g, u_env.wake_latency[g]));
    end
    check_rate("tau0_after_idle", 1);
    check_rate("dual_after_idle", 2);
    check_rate("tau1_after_idle", 3);
    check_burst("dual_after_idle", 2);
  endtask

  task automatic test_deferred();
    contract_t c[6];
    longint budget[NUM_QUEUES];
    longint stop_at;
    c[0] = contract(0, 0, 300, 0);
    c[1] = contract(100, 0, 400, 2000);
    c[2] = contract(0, 0, 150, 1, 2, 4000);
    c[3] = contract(0, 0, 0, 0);
    c[4] = contract(0, 0, 1000, 0);
    c[5] = contract(0, 0, 80, 200);
    for (int g = 1; g <= 6; g++) add_group(g, c[g-1]);
    for (int q = 1; q <= 24; q++) begin
      int unsigned g;
      g = 1 + (q - 1) / 4;
      add_queue(q, g, 50, 1500, g == 3 ? UNITS_MIXED : UNITS_FIXED);

      // a third more than the contract allows over the offer period, shared by four queues
      budget[q] = c[g-1].sust_t == 0 ? 3000 : 400_000 * 256 * 4 / (3 * c[g-1].sust_t * 4);
    end
    u_env.start_run();
    stop_at = cycle + 400_000;
    while (cycle < stop_at) begin
      int unsigned q;
      longint count;
      q = 1 + $urandom % 24;
      count = longint'(1 + $urandom % 64);
      if (count > budget[q]) count = budget[q];
      if (count > 0) u_env.submit(q, count);
      budget[q] -= count;
      wait_cycles(longint'(20 + $urandom % 100));
    end
    drain_all(2_000_000);
    for (int g = 1; g <= 6; g++) report_windows(g);
  endtask

  // A zero limit down to the regulator's 14-cycle loop, one group at a time, so
  // that no other queue takes the arbiter's cycle. The groups at T_s 14, 16 and 20 also have a
  // byte contract that their charges update but that never binds. The queues at T_s 14 and 16
  // have a shorter host latency, so that eight unfetched entries never hold them back.
  task automatic test_rate_tau0_short();
    contract_t c[4];
    int unsigned latency[4];
    string label[4];
    c[0] = contract(0, 0, 16, 0, 0.01, 4000);
    c[1] = contract(0, 0, 20, 0, 0.01, 4000);
    c[2] = contract(0, 0, 24, 0);
    c[3] = contract(0, 0, 14, 0, 0.01, 4000);
    latency = '{20, 40, 40, 20};
    label = '{"T16_bytes", "T20_bytes", "T24", "T14_bytes"};
    u_env.start_run();
    for (int g = 1; g <= 4; g++) begin
      add_group(g, c[g-1]);
      add_queue(g, g, latency[g-1], 3 * latency[g-1], g == 2 ? UNITS_MIXED : UNITS_FIXED);
      u_env.keep_backlogged(g);
      wait_entries(g, rate_commands + 1000, rate_commands * 80);
      u_env.stop_submitting(g);
      wait_queues_drained('{g}, 50_000);
    end
    drain_all(100_000);
    for (int g = 1; g <= 4; g++) begin
      check_rate(label[g-1], g);
      check_burst("window", g);
      report_windows(g);
    end
  endtask

  // Eight backlogged groups at T_s 20 keep the update pipeline busy with admissions. The host
  // model returns one SQE every two cycles, so more groups would be held back by fetch.
  task automatic test_rate_many();
    int unsigned MANY_GROUPS = 8;
    for (int g = 1; g <= MANY_GROUPS; g++) begin
      add_group(g, contract(0, 0, 20, 0, 0.01, 4000));
      add_queue(g, g, 40, 120);
    end
    u_env.start_run();
    foreach (used_queues[i]) u_env.keep_backlogged(used_queues[i]);
    for (int g = 1; g <= MANY_GROUPS; g++)
      wait_entries(g, rate_commands + 1000, rate_commands * 80);
    drain_all(100_000);
    for (int g = 1; g <= MANY_GROUPS; g++) begin
      check_rate($sformatf("T20_group%0d", g), g);
      check_burst("window", g);
      report_windows(g);
    end
  endtask

  // Rate against the increment for a zero limit and a one-cycle limit. The mean gap shows where
  // the regulator turnaround starts to cost rate. Only measured, the contract is checked elsewhere.
  task automatic test_limit_sweep();
    int unsigned g;
    u_env.start_run();
    for (int series = 0; series < 2; series++) begin
      for (int t = 16; t <= 48; t += 4) begin
        real ratio;
        g = 1 + series * 9 + (t - 16) / 4;
        add_group(g, contract(0, 0, t, series));
        add_queue(g, g, 20, 60);
        u_mon.rate_from[g] = 100;
        u_env.keep_backlogged(g);
        wait_entries(g, 1600, 200_000);
        u_env.stop_submitting(g);
        wait_queues_drained('{g}, 50_000);
        ratio = u_mon.rate(g) * real'(t);
        $display("MEASURE %s_T%0d tau=%0d measured/contract=%0.5f mean_gap=%0.2f", test_name, t,
                 series, ratio, real'(t) / ratio);
      end
    end
    drain_all(50_000);
  endtask

  // TEST SELECTION
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "rate";
    reset_units();
    case (test_name)
      "rate": test_rate();
      "rate_tau0": test_rate_tau0();
      "burst": test_burst();
      "window": test_window();
      "dr13": test_dr13();
      "bytes": test_bytes();
      "idle": test_idle();
      "deferred": test_deferred();
      "rate_tau0_short": test_rate_tau0_short();
      "rate_many": test_rate_many();
      "limit_sweep": test_limit_sweep();
      default: fail($sformatf("no test named %s", test_name));
    endcase
    wait_cycles(10);
    if (u_env.errors != 0) fail($sformatf("env: %s (%0d errors)", u_env.first_error, u_env.errors));
    if (u_mon.errors != 0)
      fail($sformatf("monitor: %s (%0d errors)", u_mon.first_error, u_mon.errors));
    if (errors == 0) $display("TEST PASS reg_arb_%s", test_name);
    else $display("TEST FAIL reg_arb_%s: %s", test_name, first_error);
    foreach (error_log[i]) $display("TEST ERROR reg_arb_%s: %s", test_name, error_log[i]);
    if (errors > MAX_ERRORS_SHOWN)
      $display(
          "TEST ERROR reg_arb_%s: %0d more errors not shown", test_name, errors - MAX_ERRORS_SHOWN
      );
    $finish;
  end

endmodule
