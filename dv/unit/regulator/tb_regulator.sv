// Unit testbench of the rate regulators with backlogged groups and delayed byte charges.
module tb_regulator;
  import okn_pkg::*;

  localparam int unsigned NUM_GROUPS = 64;
  localparam longint ONE_CYCLE = 256;
  localparam longint WATCHDOG_CYCLES = 12_000_000;
  localparam longint RATE_COMMANDS = 100_000;
  localparam longint LEAD_BOUND = 64'd1 << 38 + 8;  // 2^38 cycles

  logic                           clk;
  logic                           rst_n;
  logic                           ctrl_all_clear;
  logic                           mbx_reg_cfg_valid;
  group_cfg_t                     mbx_reg_cfg;
  logic                           arb_reg_admit_valid;
  group_admit_t                   arb_reg_admit;
  logic                           arb_reg_charge_valid;
  group_charge_t                  arb_reg_charge;
  logic          [NUM_GROUPS-1:0] reg_arb_open;
  admit_cnt_t    [NUM_GROUPS-1:0] reg_arb_allow;
  okn_time_t                      reg_all_time;

  okn_regulator #(
      .NUM_GROUPS(NUM_GROUPS)
  ) u_dut (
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

  reg_admit_bfm #(
      .NUM_GROUPS(NUM_GROUPS)
  ) u_admit (
      .clk                (clk),
      .rst_n              (rst_n),
      .reg_arb_open       (reg_arb_open),
      .reg_arb_allow      (reg_arb_allow),
      .reg_all_time       (reg_all_time),
      .arb_reg_admit_valid(arb_reg_admit_valid),
      .arb_reg_admit      (arb_reg_admit)
  );

  reg_charge_bfm #(
      .NUM_GROUPS(NUM_GROUPS)
  ) u_charge (
      .clk                 (clk),
      .rst_n               (rst_n),
      .arb_reg_charge_valid(arb_reg_charge_valid),
      .arb_reg_charge      (arb_reg_charge)
  );

  // CLOCK, RESET AND WATCHDOG
  // the run's seed also seeds $urandom
  initial begin
    int unsigned seed;
    if ($value$plusargs("verilator+seed+%d", seed)) void'($urandom(seed));
  end

  longint      cycle;
  int unsigned errors;

  initial begin
    clk = 1'b0;
    #2;
    forever #1 clk = ~clk;
  end

  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        $display("TEST FAIL regulator: watchdog after %0d cycles", cycle);
        $finish;
      end
    end
  end

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      if (errors < 20) $display("ERROR @%0d %s", cycle, what);
    end
  endtask

  // CONTRACTS
  // Times are cycles with 8 fraction bits, as written to the regulator.
  typedef struct {
    longint      t_p;
    longint      tau_p;
    longint      t_s;
    longint      tau_s;
    longint      t_b;
    longint      tau_b;
    bit          charge;
    int unsigned delay_min;
    int unsigned delay_max;
    int unsigned units_mix;  // 0 none, 1 mixed lengths, 2 4 KB, 3 1 MB, 4 1, 16, 239 in turn
  } contract_t;

  contract_t contract[NUM_GROUPS];

  task automatic cfg_write(input int unsigned group, input group_param_e param,
                           input longint value);
    @(negedge clk);
    mbx_reg_cfg_valid = 1'b1;
    mbx_reg_cfg.group = group_t'(group);
    mbx_reg_cfg.param = param;
    mbx_reg_cfg.value = RATE_W'(value);
    @(negedge clk);
    mbx_reg_cfg_valid = 1'b0;
  endtask

  task automatic set_contract(input int unsigned group, input contract_t c);
    contract[group] = c;
    cfg_write(group, GP_T_PEAK, c.t_p);
    cfg_write(group, GP_TAU_PEAK, c.tau_p);
    cfg_write(group, GP_T_SUST, c.t_s);
    cfg_write(group, GP_TAU_SUST, c.tau_s);
    cfg_write(group, GP_T_BYTE, c.t_b);
    cfg_write(group, GP_TAU_BYTE, c.tau_b);
  endtask

  // CONFORMANCE CHECKS
  // For GCRA(T, tau) any two admitted commands i < j satisfy (j - i) T <= (a_j - a_i) + tau,
  // which is 1 + (w + tau) / T over a window w. With h(j) = j T - a_j this is
  // h(j) - min over i < j of h(i) <= tau, kept in O(1) per command. The byte contract is
  // the same with T weighted by the units of the commands between i and j.
  longint commands    [NUM_GROUPS];
  longint min_h_peak  [NUM_GROUPS];
  longint min_h_sust  [NUM_GROUPS];
  longint min_h_byte  [NUM_GROUPS];
  longint units_before[NUM_GROUPS];
  longint first_at    [NUM_GROUPS];
  longint last_at     [NUM_GROUPS];
  longint run_length  [NUM_GROUPS];
  longint longest_run [NUM_GROUPS];

  task automatic reset_checks(input int unsigned g);
    commands[g] = 0;
    units_before[g] = 0;
    run_length[g] = 0;
    longest_run[g] = 0;
    first_at[g] = 0;
    last_at[g] = 0;
  endtask

  function automatic int unsigned pick_units(int unsigned mix, longint index);
    int unsigned choice;
    if (mix == 0) return 0;
    if (mix == 2) return 8;
    if (mix == 3) return MDTS_UNITS;
    if (mix == 4) begin
      case (index % 3)
        0: return 1;
        1: return 16;
        default: return 239;
      endcase
    end
    choice = $urandom_range(0, 9);
    case (choice)
      0: return 0;
      1, 2: return 1;
      3, 4: return 8;
      5, 6: return 64;
      7: return 256;
      8: return 1024;
      default: return 2048;
    endcase
  endfunction

  function automatic void admitted(int unsigned g, longint at);
    longint scaled;
    longint h;
    int unsigned length_units;
    contract_t c;
    c = contract[g];
    scaled = at * ONE_CYCLE;
    length_units = pick_units(c.units_mix, commands[g]);

    if (c.t_p != 0) begin
      h = commands[g] * c.t_p - scaled;
      if (commands[g] > 0) begin
        if (h - min_h_peak[g] > c.tau_p) begin
          errors++;
          if (errors < 20)
            $display(
                "ERROR group %0d command %0d at %0d breaks the peak contract by %0d",
                g,
                commands[g],
                at,
                h - min_h_peak[g] - c.tau_p
            );
        end
      end
      if (commands[g] == 0 || h < min_h_peak[g]) min_h_peak[g] = h;
    end

    if (c.t_s != 0) begin
      h = commands[g] * c.t_s - scaled;
      if (commands[g] > 0) begin
        if (h - min_h_sust[g] > c.tau_s) begin
          errors++;
          if (errors < 20)
            $display(
                "ERROR group %0d command %0d at %0d breaks the sustained contract by %0d",
                g,
                commands[g],
                at,
                h - min_h_sust[g] - c.tau_s
            );
        end
      end
      if (commands[g] == 0 || h < min_h_sust[g]) min_h_sust[g] = h;
    end

    // units of command j are not counted against j itself: its charge may come after it
    if (c.t_b != 0) begin
      h = units_before[g] * c.t_b - scaled;
      if (commands[g] > 0) begin
        if (h - min_h_byte[g] > c.tau_b) begin
          errors++;
          if (errors < 20)
            $display(
                "ERROR group %0d command %0d at %0d overshoots the byte contract by %0d",
                g,
                commands[g],
                at,
                h - min_h_byte[g] - c.tau_b
            );
        end
      end
      if (commands[g] == 0 || h < min_h_byte[g]) min_h_byte[g] = h;
    end

    // bursts at the peak rate
    if (commands[g] > 0 && c.t_p != 0 && (at - last_at[g]) * ONE_CYCLE <= c.t_p) begin
      run_length[g]++;
    end else begin
      run_length[g] = 1;
    end
    if (run_length[g] > longest_run[g]) longest_run[g] = run_length[g];

    if (commands[g] == 0) first_at[g] = at;
    last_at[g] = at;
    commands[g]++;
    units_before[g] += longint'(length_units);
    if (c.charge) begin
      u_charge.schedule(g, length_units, $urandom_range(c.delay_min, c.delay_max));
    end
  endfunction

  always @(posedge clk) begin
    while (u_admit.made_group.size() > 0) begin
      int unsigned group;
      int unsigned count;
      okn_time_t   at;
      group = u_admit.made_group.pop_front();
      count = u_admit.made_count.pop_front();
      at = u_admit.made_at.pop_front();
      check(count >= 1 && count <= MAX_FETCH_ENTRIES, $sformatf("admission of %0d", count));
      byte_rule(group, longint'(at), count);
      for (int unsigned k = 0; k < count; k++) begin
        admitted(group, longint'(at));
      end
    end
  end

  // BYTE RULE MODEL
  // The (u+1)-th uncharged command may be admitted when max(TAT_b, t) + u * 2048 * T_b -
  // tau_b <= t. The model applies each charge when it reaches the port, earlier than the
  // regulator can, and so admits at least what the regulator may. TAT_b is kept within the
  // lead bound of the time it is charged at.
  longint byte_tat  [NUM_GROUPS];
  longint uncharged [NUM_GROUPS];
  longint charged_at[NUM_GROUPS];

  task automatic reset_byte_model(input int unsigned g);
    byte_tat[g]  = 0;
    uncharged[g] = 0;
  endtask

  function automatic longint later(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  always @(posedge clk) begin
    if (rst_n && arb_reg_charge_valid) begin
      int unsigned g;
      g = int'(arb_reg_charge.group);
      byte_tat[g] = later(byte_tat[g], longint'(reg_all_time) * ONE_CYCLE) +
          longint'(arb_reg_charge.length_units) * contract[g].t_b;
      byte_tat[g] = (byte_tat[g] < longint'(reg_all_time) * ONE_CYCLE + LEAD_BOUND) ?
          byte_tat[g] : longint'(reg_all_time) * ONE_CYCLE + LEAD_BOUND;
      charged_at[g] = longint'(reg_all_time);
      if (uncharged[g] > 0) uncharged[g]--;
    end
  end

  function automatic void byte_rule(int unsigned g, longint at, int unsigned count);
    contract_t c;
    longint now;
    c   = contract[g];
    now = at * ONE_CYCLE;
    if (c.t_b != 0) begin
      for (int unsigned k = 0; k < count; k++) begin
        if (later(
                byte_tat[g], now
            ) + (uncharged[g] + longint'(k)) * longint'(MDTS_UNITS) * c.t_b - c.tau_b > now) begin
          errors++;
          if (errors < 20)
            $display(
                "ERROR group %0d admitted at %0d with %0d uncharged breaks the byte rule",
                g,
                at,
                uncharged[g] + longint'(k)
            );
        end
      end
    end
    uncharged[g] += longint'(count);
  endfunction

  // rate over the commands since the last reset_checks, against 1 / T
  task automatic check_rate(input int unsigned g, input longint increment, input string what);
    real measured;
    real expected;
    measured = real'(commands[g] - 1) / real'(last_at[g] - first_at[g]);
    expected = real'(ONE_CYCLE) / real'(increment);
    $display("MEASURE regulator_rate %s group=%0d commands=%0d measured=%f expected=%f ratio=%f",
             what, g, commands[g], measured, expected, measured / expected);
    check(measured / expected > 0.995 && measured / expected < 1.005, $sformatf(
          "%s: rate %f against %f", what, measured, expected));
  endtask

  function automatic longint mbs(contract_t c);
    return 1 + c.tau_s / (c.t_s - c.t_p);
  endfunction

  task automatic wait_cycles(input longint n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_charges();
    while (u_charge.waiting.size() > 0) @(negedge clk);
    wait_cycles(100);
  endtask

  // on/off source: a burst of commands whenever the group has gone idle
  bit on_off_enabled;

  initial begin
    on_off_enabled = 1'b0;
    forever begin
      wait_cycles(20_000);
      if (on_off_enabled && u_admit.backlog[2] == 0) u_admit.backlog[2] = 40;
    end
  end

  // SEQUENCE
  initial begin
    contract_t c;
    errors = 0;
    ctrl_all_clear = 1'b0;
    mbx_reg_cfg_valid = 1'b0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      contract[g] = '{default: 0};
      reset_checks(g);
      reset_byte_model(g);
    end
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(3);

    // zero parameters after reset: every group open with an allowance of eight
    check(reg_arb_open == '1, "not every group open after reset");
    for (int g = 0; g < NUM_GROUPS; g++) begin
      check(reg_arb_allow[g] == admit_cnt_t'(8), $sformatf(
            "group %0d allowance %0d", g, reg_arb_allow[g]));
    end

    // dual contract with a fractional sustained increment, for rate and windows
    c = '{
        t_p: 12 * ONE_CYCLE,
        tau_p: 24 * ONE_CYCLE,
        t_s: 20 * ONE_CYCLE + ONE_CYCLE / 2,
        tau_s: 400 * ONE_CYCLE,
        t_b: 0,
        tau_b: 0,
        charge: 1,
        delay_min: 50,
        delay_max: 400,
        units_mix: 1
    };
    set_contract(0, c);
    // sustained only with zero limit
    c = '{
        t_p: 0,
        tau_p: 0,
        t_s: 100 * ONE_CYCLE,
        tau_s: 0,
        t_b: 0,
        tau_b: 0,
        charge: 1,
        delay_min: 50,
        delay_max: 300,
        units_mix: 1
    };
    set_contract(1, c);
    // bursts at the peak rate, MBS = 1 + floor(1000 / 90) = 12
    c = '{
        t_p: 30 * ONE_CYCLE,
        tau_p: 0,
        t_s: 120 * ONE_CYCLE,
        tau_s: 1000 * ONE_CYCLE,
        t_b: 0,
        tau_b: 0,
        charge: 0,
        delay_min: 0,
        delay_max: 0,
        units_mix: 0
    };
    set_contract(2, c);
    // bytes only, mixed lengths
    c = '{
        t_p: 0,
        tau_p: 0,
        t_s: 0,
        tau_s: 0,
        t_b: 4 * ONE_CYCLE,
        tau_b: 20_000 * ONE_CYCLE,
        charge: 1,
        delay_min: 100,
        delay_max: 1500,
        units_mix: 1
    };
    set_contract(3, c);
    // ample byte rate with every charge 1,150 cycles late
    c = '{
        t_p: 0,
        tau_p: 0,
        t_s: 200 * ONE_CYCLE,
        tau_s: 0,
        t_b: 13,
        tau_b: 2000 * ONE_CYCLE,
        charge: 1,
        delay_min: 1150,
        delay_max: 1150,
        units_mix: 2
    };
    set_contract(4, c);
    // whole maximum transfers charged very late, so reservations alone hold the group back
    c = '{
        t_p: 0,
        tau_p: 0,
        t_s: 0,
        tau_s: 0,
        t_b: ONE_CYCLE,
        tau_b: 3000 * ONE_CYCLE,
        charge: 1,
        delay_min: 20_000,
        delay_max: 30_000,
        units_mix: 3
    };
    set_contract(7, c);
    wait_cycles(100);

    u_admit.enabled = 1'b1;
    for (int g = 0; g < 8; g++) reset_checks(g);
    u_admit.backlog[7] = -1;
    u_admit.backlog[0] = -1;
    u_admit.backlog[1] = -1;
    u_admit.backlog[3] = -1;
    u_admit.backlog[4] = -1;
    on_off_enabled = 1'b1;
    while (commands[0] < RATE_COMMANDS) wait_cycles(1000);
    on_off_enabled = 1'b0;
    for (int g = 0; g < 8; g++) u_admit.backlog[g] = 0;
    wait_charges();

    check_rate(0, contract[0].t_s, "dual contract");
    check_rate(1, contract[1].t_s, "zero limit");
    check_rate(4, contract[4].t_s, "late charges");
    $display("MEASURE regulator_burst group=2 longest=%0d mbs=%0d", longest_run[2], mbs(contract[2]
             ));
    check(longest_run[2] == mbs(contract[2]), $sformatf(
          "longest burst %0d, MBS %0d", longest_run[2], mbs(contract[2])));
    $display(
        "MEASURE regulator_bytes group=3 commands=%0d units=%0d span=%0d use=%f", commands[3],
        units_before[3], last_at[3] - first_at[3],
        real'(units_before[3] * contract[3].t_b) / real'((last_at[3] - first_at[3]) * ONE_CYCLE));
    check(commands[3] > 1000, "byte group hardly ran");
    $display("MEASURE regulator_bytes group=7 commands=%0d", commands[7]);
    check(commands[7] > 100, "late-charge byte group hardly ran");

    // idle past 2^39 cycles: two jumps of the counter with a full sweep between them
    c = '{
        t_p: 0,
        tau_p: 0,
        t_s: 100 * ONE_CYCLE,
        tau_s: 0,
        t_b: 0,
        tau_b: 0,
        charge: 0,
        delay_min: 0,
        delay_max: 0,
        units_mix: 0
    };
    set_contract(5, c);
    c = '{
        t_p: 40 * ONE_CYCLE,
        tau_p: 0,
        t_s: 100 * ONE_CYCLE,
        tau_s: 600 * ONE_CYCLE,
        t_b: 0,
        tau_b: 0,
        charge: 0,
        delay_min: 0,
        delay_max: 0,
        units_mix: 0
    };
    set_contract(6, c);
    wait_cycles(100);
    reset_checks(5);
    reset_checks(6);
    u_admit.backlog[5] = 300;
    u_admit.backlog[6] = 300;
    while (u_admit.backlog[5] != 0 || u_admit.backlog[6] != 0) wait_cycles(100);
    wait_cycles(200);
    jump_time(okn_time_t'((64'd1 << 39) - (64'd1 << 24)));
    wait_cycles(1 << 19);
    jump_time(okn_time_t'(64'd1 << 38));
    wait_cycles(50);
    check(reg_all_time >= okn_time_t'(64'd1 << 39), "counter did not pass 2^39");
    idle_restart(5);
    idle_restart(6);
    tightened_limit(5);
    held_pick_admission(20, 21);
    allowance_after_charge(22);
    fractional_bytes(30);
    charge_sums(41, 42);
    lead_bound(40);

    // controller reset: parameters stay, state starts again
    wait_cycles(200);
    ctrl_clear();
    for (int g = 0; g < NUM_GROUPS; g++) reset_byte_model(g);
    reset_checks(2);
    u_admit.backlog[2] = 40;
    while (u_admit.backlog[2] != 0) wait_cycles(100);
    wait_cycles(200);
    check(longest_run[2] == mbs(contract[2]), $sformatf(
          "burst after controller reset %0d, MBS %0d", longest_run[2], mbs(contract[2])));

    if (errors == 0) begin
      $display("TEST PASS regulator");
    end else begin
      $display("TEST FAIL regulator: %0d errors", errors);
    end
    $finish;
  end

  task automatic jump_time(input okn_time_t by);
    okn_time_t target;
    @(negedge clk);
    target = reg_all_time + by;
    force u_dut.reg_all_time = target;
    @(negedge clk);
    release u_dut.reg_all_time;
  endtask

  // After the idle stretch the group must open at once and keep its contract.
  task automatic idle_restart(input int unsigned g);
    longint started;
    reset_checks(g);
    started = longint'(reg_all_time);
    u_admit.backlog[g] = 200;
    while (u_admit.backlog[g] != 0) wait_cycles(100);
    wait_cycles(200);
    check(first_at[g] - started < 40, $sformatf(
          "group %0d took %0d cycles to admit after the idle stretch", g, first_at[g] - started));
    check(commands[g] == 200, $sformatf("group %0d admitted %0d", g, commands[g]));
    if (contract[g].tau_s == 0) begin
      check_rate(g, contract[g].t_s, "after idle");
    end else begin
      check(longest_run[g] == mbs(contract[g]), $sformatf(
            "group %0d burst after idle %0d, MBS %0d", g, longest_run[g], mbs(contract[g])));
    end
  endtask

  // A waiting group whose tau_s is cut to zero must stay closed until its new release, also
  // when the refresh writes its verdict in the cycle the open test reaches the old release.
  // The parameter write is swept over offsets around that cycle.
  task automatic tightened_limit(input int unsigned g);
    contract_t c;
    longint admitted_at;
    longint old_release;
    longint new_release;
    longint opened_at;
    c = '{
        t_p: 0,
        tau_p: 0,
        t_s: 2000 * ONE_CYCLE,
        tau_s: 1000 * ONE_CYCLE,
        t_b: 0,
        tau_b: 0,
        charge: 0,
        delay_min: 0,
        delay_max: 0,
        units_mix: 0
    };
    for (int offset = 978; offset <= 990; offset++) begin
      set_contract(g, c);
      while (!reg_arb_open[g]) @(negedge clk);
      reset_checks(g);
      u_admit.backlog[g] = 1;
      while (commands[g] == 0) @(negedge clk);
      admitted_at = first_at[g];
      old_release = admitted_at + 1000;
      new_release = admitted_at + 2000;
      while (longint'(reg_all_time) < admitted_at + offset - 1) @(negedge clk);
      cfg_write(g, GP_TAU_SUST, 0);
      contract[g].tau_s = 0;
      opened_at = -1;
      while (longint'(reg_all_time) < new_release) begin
        @(negedge clk);
        if (reg_arb_open[g] && opened_at < 0) opened_at = longint'(reg_all_time);
      end
      $display("MEASURE regulator_tightened offset=%0d old_release=%0d new_release=%0d opened=%0d",
               offset, old_release - admitted_at, new_release - admitted_at,
               opened_at < 0 ? -1 : opened_at - admitted_at);
      check(opened_at < 0 || opened_at + REG_VERDICT_LEAD >= new_release, $sformatf(
            "offset %0d: group %0d opened %0d cycles after its admission, new release at %0d",
            offset,
            g,
            opened_at - admitted_at,
            new_release - admitted_at
            ));
    end
  endtask

  // A parameter write to group h is refreshed by a background operation, and the group reopens
  // when that has been through the pipeline. An admission of group g is forced in one cycle from
  // the write to six cycles after it. The admission that meets the held pick must delay the
  // reopening by exactly one cycle, and the others must not delay it.
  task automatic refresh_delay(input int unsigned h, input int unsigned g, input int offset,
                               output longint delay);
    longint written;
    bit     closed;

    // keep the sweep out of the measurement
    wait_cycles(100);
    while (int'(u_dut.scrub_timer_q) > (1 << $bits(u_dut.scrub_timer_q)) - 400) @(negedge clk);

    @(negedge clk);
    mbx_reg_cfg_valid = 1'b1;
    mbx_reg_cfg.group = group_t'(h);
    mbx_reg_cfg.param = GP_TAU_SUST;
    mbx_reg_cfg.value = '0;
    written = longint'(reg_all_time);
    closed = 1'b0;
    delay = -1;
    while (delay < 0 && longint'(reg_all_time) < written + 200) begin
      if (longint'(reg_all_time) == written + offset) begin
        force arb_reg_admit_valid = 1'b1;
        force arb_reg_admit = '{group: group_t'(g), count: admit_cnt_t'(1)};
      end
      @(negedge clk);
      mbx_reg_cfg_valid = 1'b0;
      release arb_reg_admit_valid;
      release arb_reg_admit;
      if (!reg_arb_open[h]) closed = 1'b1;
      if (closed && reg_arb_open[h]) delay = longint'(reg_all_time) - written;
    end
    check(delay > 0, $sformatf("group %0d did not reopen after its parameter write", h));
  endtask

  task automatic held_pick_admission(input int unsigned h, input int unsigned g);
    longint      alone;
    longint      delay;
    int unsigned delayed;

    refresh_delay(h, g, -1, alone);
    delayed = 0;
    for (int offset = 0; offset <= 6; offset++) begin
      refresh_delay(h, g, offset, delay);
      $display("MEASURE regulator_held_pick offset=%0d reopened=%0d alone=%0d", offset, delay,
               alone);
      check(delay == alone || delay == alone + 1, $sformatf(
            "admission %0d cycles after the write moved the reopening from %0d to %0d",
            offset,
            alone,
            delay
            ));
      if (delay == alone + 1) delayed++;
    end
    check(delayed == 1, $sformatf("%0d admissions delayed the background refresh", delayed));
  endtask

  // One admission of group h, and with offset >= 0 a byte charge of h that many cycles after
  // it. Returns the cycles from the admission until the port shows an allowance above 1.
  task automatic allowance_return(input int unsigned h, input int offset, output longint back);
    longint admitted;
    bit     seen_low;

    wait_cycles(300);
    while (int'(u_dut.scrub_timer_q) > (1 << $bits(u_dut.scrub_timer_q)) - 400) @(negedge clk);

    @(negedge clk);
    force arb_reg_admit_valid = 1'b1;
    force arb_reg_admit = '{group: group_t'(h), count: admit_cnt_t'(1)};
    admitted = longint'(reg_all_time);
    seen_low = 1'b0;
    back = -1;
    while (back < 0 && longint'(reg_all_time) < admitted + 100) begin
      if (offset >= 0 && longint'(reg_all_time) == admitted + offset) begin
        force arb_reg_charge_valid = 1'b1;
        force arb_reg_charge = '{group: group_t'(h), length_units: units_t'(1)};
      end
      @(negedge clk);
      release arb_reg_admit_valid;
      release arb_reg_admit;
      if (offset < 0 || longint'(reg_all_time) > admitted + offset) begin
        release arb_reg_charge_valid;
        release arb_reg_charge;
      end
      if (reg_arb_allow[h] <= admit_cnt_t'(1)) seen_low = 1'b1;
      if (seen_low && reg_arb_allow[h] > admit_cnt_t'(1)) back = longint'(reg_all_time) - admitted;
    end
    check(back > 0, $sformatf("group %0d allowance did not return after one admission", h));
  endtask

  // A charge that follows an admission starts a background operation behind it. The
  // admission's own allowance write must still land, so the full allowance returns as soon
  // as with no charge at all.
  task automatic allowance_after_charge(input int unsigned h);
    longint alone;
    longint back;
    contract_t c;

    c = '{
        t_p: 0,
        tau_p: 0,
        t_s: 20 * ONE_CYCLE,
        tau_s: 140 * ONE_CYCLE,
        t_b: 1,
        tau_b: 100_000 * ONE_CYCLE,
        charge: 0,
        delay_min: 0,
        delay_max: 0,
        units_mix: 0
    };
    set_contract(h, c);
    allowance_return(h, -1, alone);
    for (int offset = 0; offset <= 14; offset++) begin
      allowance_return(h, offset, back);
      $display("MEASURE regulator_allowance_after_charge offset=%0d back=%0d alone=%0d", offset,
               back, alone);
      check(back == alone, $sformatf(
            "charge %0d cycles after the admission moved the allowance return from %0d to %0d",
            offset,
            alone,
            back
            ));
    end
  endtask

  // Byte contracts alone with fractional increments and no limit. Each command waits for its
  // charge and then for TAT_b, so twelve commands must be admitted within their byte time plus
  // one charge delay and the pipeline each.
  task automatic fractional_bytes(input int unsigned first);
    localparam longint FRACTIONAL_T_BYTE[4] = '{384, 896, 128, 576};
    localparam int unsigned COMMANDS = 12;
    localparam int unsigned CHARGE_DELAY = 40;
    localparam longint PIPELINE_CYCLES = 30;
    localparam longint TIMEOUT_CYCLES = 60_000;
    contract_t c;
    longint started;
    bit done;

    for (int k = 0; k < 4; k++) begin
      c = '{
          t_p: 0,
          tau_p: 0,
          t_s: 0,
          tau_s: 0,
          t_b: FRACTIONAL_T_BYTE[k],
          tau_b: 0,
          charge: 1,
          delay_min: CHARGE_DELAY,
          delay_max: CHARGE_DELAY,
          units_mix: 4
      };
      set_contract(first + k, c);
    end
    wait_cycles(100);
    for (int k = 0; k < 4; k++) begin
      reset_checks(first + k);
      reset_byte_model(first + k);
      u_admit.backlog[first+k] = COMMANDS;
    end
    started = longint'(reg_all_time);
    done = 1'b0;
    while (!done && longint'(reg_all_time) < started + TIMEOUT_CYCLES) begin
      wait_cycles(100);
      done = 1'b1;
      for (int k = 0; k < 4; k++) begin
        if (commands[first+k] != COMMANDS) done = 1'b0;
      end
    end
    for (int k = 0; k < 4; k++) begin
      int unsigned g;
      longint budget;
      g = first + k;
      u_admit.backlog[g] = 0;
      budget = 0;
      for (int j = 0; j < COMMANDS - 1; j++) begin
        budget += longint'(pick_units(4, j)) * FRACTIONAL_T_BYTE[k];
      end
      budget = (budget + ONE_CYCLE - 1) / ONE_CYCLE +
          longint'(COMMANDS - 1) * (CHARGE_DELAY + PIPELINE_CYCLES);
      $display(
          "MEASURE regulator_fractional_bytes group=%0d t_b=%0d commands=%0d span=%0d budget=%0d",
          g, FRACTIONAL_T_BYTE[k], commands[g], last_at[g] - first_at[g], budget);
      check(commands[g] == COMMANDS, $sformatf(
            "group %0d with T_b %0d admitted %0d of %0d commands",
            g,
            FRACTIONAL_T_BYTE[k],
            commands[g],
            COMMANDS
            ));
      check(commands[g] < COMMANDS || last_at[g] - first_at[g] <= budget, $sformatf(
            "group %0d took %0d cycles for its commands, budget %0d",
            g,
            last_at[g] - first_at[g],
            budget
            ));
    end
    wait_charges();
  endtask

  // Forty 1 MB commands of group g are charged while the groups from filler on take every
  // admission cycle, so no background operation can apply the charges until the fillers stop.
  // The sums must hold all 81,920 units, and the group must then wait for all of them.
  task automatic charge_sums(input int unsigned g, input int unsigned filler);
    localparam int unsigned COMMANDS = 40;
    localparam longint CHARGE_DELAY = 3000;
    contract_t c;
    contract_t idle;
    longint held_most;
    longint stopped;
    longint expected;
    longint opened;

    c = '{
        t_p: 0,
        tau_p: 0,
        t_s: 0,
        tau_s: 0,
        t_b: 0,
        tau_b: 0,
        charge: 1,
        delay_min: CHARGE_DELAY,
        delay_max: CHARGE_DELAY,
        units_mix: 3
    };
    set_contract(g, c);
    wait_cycles(100);
    idle = '{default: 0};
    for (int unsigned h = filler; h < NUM_GROUPS; h++) begin
      contract[h] = idle;
      reset_checks(h);
      u_admit.max_batch[h] = 1;
      u_admit.backlog[h]   = -1;
    end
    reset_checks(g);
    reset_byte_model(g);
    u_admit.backlog[g] = COMMANDS;
    while (commands[g] < COMMANDS) @(negedge clk);

    // one cycle per 512-byte unit from the charges on
    cfg_write(g, GP_T_BYTE, ONE_CYCLE);
    contract[g].t_b = ONE_CYCLE;
    held_most = 0;
    while (u_charge.waiting.size() > 0) begin
      @(negedge clk);
      held_most = later(held_most, longint'(u_dut.charge_units_q[g]));
    end
    wait_cycles(200);
    check(held_most > 65_535, $sformatf("the charge sum reached only %0d units", held_most));
    for (int unsigned h = filler; h < NUM_GROUPS; h++) u_admit.backlog[h] = 0;
    stopped = longint'(reg_all_time);
    wait_cycles(20);
    for (int unsigned h = filler; h < NUM_GROUPS; h++) u_admit.max_batch[h] = MAX_FETCH_ENTRIES;

    reset_checks(g);
    u_admit.backlog[g] = 1;
    expected = stopped + longint'(COMMANDS) * MDTS_UNITS;
    while (commands[g] == 0 && longint'(reg_all_time) < expected + 10_000) @(negedge clk);
    opened = (commands[g] == 0) ? -1 : first_at[g];
    $display("MEASURE regulator_charge_sums group=%0d units=%0d admitted=%0d expected=%0d", g,
             COMMANDS * MDTS_UNITS, opened - stopped, expected - stopped);
    check(opened >= 0 && opened + 100 >= expected && opened <= expected + 100, $sformatf(
          "group %0d admitted %0d cycles after the fillers stopped, expected about %0d",
          g,
          opened - stopped,
          expected - stopped
          ));
    u_admit.backlog[g] = 0;
  endtask

  // The issue's case at unit level: twenty-four 1 MB commands admitted under a tiny T_b, then
  // T_b raised to its maximum before any is charged. The reservation and the charges pass the
  // lead bound. The group must stay closed through the sweeps, and must open when the bound
  // that its last charge set is reached, less tau_b.
  task automatic lead_bound(input int unsigned g);
    localparam int unsigned COMMANDS = 24;
    localparam longint TAU_BYTE = 64'hFFFF_FFFF;
    contract_t c;
    longint expected;
    longint opened;
    bit opened_early;

    c = '{
        t_p: 0,
        tau_p: 0,
        t_s: 0,
        tau_s: 0,
        t_b: 1,
        tau_b: TAU_BYTE,
        charge: 1,
        delay_min: 2000,
        delay_max: 2500,
        units_mix: 3
    };
    set_contract(g, c);
    wait_cycles(100);
    reset_checks(g);
    reset_byte_model(g);
    u_admit.backlog[g] = COMMANDS;
    while (commands[g] < COMMANDS) @(negedge clk);
    cfg_write(g, GP_T_BYTE, 64'hFFFF_FFFF);
    contract[g].t_b = 64'hFFFF_FFFF;
    cfg_write(g, GP_TAU_BYTE, TAU_BYTE);

    // closed while the charges arrive and through two sweeps after them
    opened_early = 1'b0;
    while (u_charge.waiting.size() > 0) begin
      @(negedge clk);
      if (reg_arb_open[g]) opened_early = 1'b1;
    end
    repeat (2 << 19) begin
      @(negedge clk);
      if (reg_arb_open[g]) opened_early = 1'b1;
    end
    check(!opened_early, $sformatf("group %0d opened with its byte debt past the bound", g));

    // the last charge set TAT_b to its time plus the bound
    expected = charged_at[g] + (LEAD_BOUND - TAU_BYTE) / ONE_CYCLE;
    jump_time(okn_time_t'(expected - longint'(reg_all_time) - 600_000));
    reset_checks(g);
    u_admit.backlog[g] = 1;
    while (commands[g] == 0 && longint'(reg_all_time) < expected + 10_000) @(negedge clk);
    opened = (commands[g] == 0) ? -1 : first_at[g];
    $display("MEASURE regulator_lead_bound group=%0d admitted=%0d after the bound less tau_b", g,
             opened - expected);
    check(opened >= expected && opened <= expected + 100, $sformatf(
          "group %0d admitted %0d cycles after the bound less tau_b", g, opened - expected));
    u_admit.backlog[g] = 0;
  endtask

  // every configured group closes, then reopens from its kept parameters
  task automatic ctrl_clear();
    @(negedge clk);
    ctrl_all_clear = 1'b1;
    @(negedge clk);
    ctrl_all_clear = 1'b0;
    wait_cycles(1);
    check(reg_arb_open[2] == 1'b0, "group 2 open right after the controller reset");
    wait_cycles(200);
    check(reg_arb_open[7:0] == 8'hFF, $sformatf(
          "groups not reopened after the controller reset: %b", reg_arb_open[7:0]));
    check(reg_arb_allow[2] == admit_cnt_t'(1), $sformatf(
          "group 2 allowance %0d after reset, peak limit 0 allows one", reg_arb_allow[2]));
  endtask

endmodule
