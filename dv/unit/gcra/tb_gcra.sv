// Unit testbench of the GCRA primitive against arrivals faster than the contract.
module tb_gcra;
  import okn_pkg::*;

  localparam int unsigned TAT_W = TIME_W + RATE_FRAC_W;
  localparam int unsigned COUNT_W = 24;
  localparam longint TAT_MASK = (64'd1 << TAT_W) - 1;
  localparam longint ONE_CYCLE = 64'd1 << RATE_FRAC_W;
  localparam longint LEAD_BOUND = 64'd1 << 38 + RATE_FRAC_W;  // 2^38 cycles
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;

  logic                          clk;
  logic                          rst_n;
  logic                          in_valid;
  logic            [  TAT_W-1:0] in_tat;
  logic            [  TAT_W-1:0] in_time;
  logic            [ RATE_W-1:0] in_increment;
  logic            [ RATE_W-1:0] in_limit;
  logic            [COUNT_W-1:0] in_count;
  logic                          in_police;
  logic                          out_valid;
  logic                          out_conform;
  logic            [  TAT_W-1:0] out_tat;
  logic            [ TIME_W-1:0] out_release;
  logic                          out_clamped;

  int unsigned                   errors;
  longint unsigned               cycle_count;

  okn_gcra #(
      .COUNT_W(COUNT_W)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_tat      (in_tat),
      .in_time     (in_time),
      .in_increment(in_increment),
      .in_limit    (in_limit),
      .in_count    (in_count),
      .in_police   (in_police),
      .out_valid   (out_valid),
      .out_conform (out_conform),
      .out_tat     (out_tat),
      .out_release (out_release),
      .out_clamped (out_clamped)
  );

  // CLOCK AND WATCHDOG
  // the run's seed also seeds $urandom
  initial begin
    int unsigned seed;
    if ($value$plusargs("verilator+seed+%d", seed)) void'($urandom(seed));
  end

  // reset falls before the first clock edge so that every flop sees it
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
    cycle_count = 0;
    forever begin
      @(posedge clk);
      cycle_count++;
      if (cycle_count > WATCHDOG_CYCLES) begin
        $display("TEST FAIL gcra: watchdog after %0d cycles", cycle_count);
        $finish;
      end
    end
  end

  // REFERENCE MODEL
  function automatic longint model_max(longint tat, longint now);
    longint ahead;
    ahead = (tat - now) & TAT_MASK;
    return (ahead >= (64'd1 << (TAT_W - 1))) ? now : tat;
  endfunction

  function automatic bit model_conform(longint tat, longint now, longint limit);
    longint ahead;
    ahead = (tat - now) & TAT_MASK;
    if (ahead >= (64'd1 << (TAT_W - 1))) return 1'b1;
    return ahead <= limit;
  endfunction

  // TAT - limit rounded up to a whole cycle
  function automatic longint model_release(longint tat, longint limit);
    return ((tat - limit + ONE_CYCLE - 1) & TAT_MASK) & ~(ONE_CYCLE - 1);
  endfunction

  longint last_release;
  bit     last_clamped;

  // BUS-FUNCTIONAL DRIVER
  task automatic gcra_step(input longint tat, input longint now, input longint increment,
                           input longint limit, input int unsigned count, input bit police,
                           output bit conform, output longint tat_next);
    @(negedge clk);
    in_valid     = 1'b1;
    in_tat       = TAT_W'(tat);
    in_time      = TAT_W'(now);
    in_increment = RATE_W'(increment);
    in_limit     = RATE_W'(limit);
    in_count     = COUNT_W'(count);
    in_police    = police;
    @(negedge clk);
    in_valid = 1'b0;
    in_tat   = 'x;
    in_time  = 'x;
    while (!out_valid) @(negedge clk);
    conform      = out_conform;
    tat_next     = longint'(out_tat);
    last_release = longint'(out_release) << RATE_FRAC_W;
    last_clamped = out_clamped;
  endtask

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      if (errors < 10) $display("ERROR %s", what);
    end
  endtask

  // POLICING SWEEP
  // Arrivals every arrival_gap against GCRA(increment, limit). From an arrival that finds TAT
  // behind it, arrival k + d fails exactly when d * Ti < d * Tc - tau, and the one after a
  // failure again finds TAT behind it, so losses repeat every d + 1 arrivals.
  task automatic police_sweep(input longint increment, input longint limit,
                              input longint arrival_gap, input longint start_time,
                              input int unsigned periods);
    longint      tat;
    longint      now;
    longint      model_tat;
    longint      tat_next;
    longint      since;
    int unsigned first_loss;
    int unsigned arrivals;
    int unsigned losses;
    int unsigned anchor;
    bit          conform;
    bit          predicted_loss;
    real         ratio;
    first_loss = int'(limit / (increment - arrival_gap)) + 1;
    if (longint'(first_loss) * (increment - arrival_gap) > arrival_gap) begin
      check(1'b0, $sformatf(
            "sweep point Ti=%0d Tc=%0d tau=%0d outside the periodic regime",
            arrival_gap,
            increment,
            limit
            ));
      return;
    end
    arrivals = periods * (first_loss + 1);
    losses = 0;
    anchor = 0;
    now = start_time & TAT_MASK;
    tat = now;
    model_tat = now;
    for (int unsigned j = 0; j < arrivals; j++) begin
      since = longint'(j - anchor);
      predicted_loss = (since * arrival_gap < since * increment - limit);
      gcra_step(tat, now, increment, limit, 1, 1'b1, conform, tat_next);
      check(conform == model_conform(model_tat, now, limit), $sformatf(
            "Ti=%0d arrival %0d conform %0b against model", arrival_gap, j, conform));
      check(conform == !predicted_loss, $sformatf(
            "Ti=%0d arrival %0d conform %0b, rule says loss %0b",
            arrival_gap,
            j,
            conform,
            predicted_loss
            ));
      if (conform) begin
        model_tat = (model_max(model_tat, now) + increment) & TAT_MASK;
      end
      check(tat_next == model_tat, $sformatf(
            "Ti=%0d arrival %0d TAT %0h, model %0h", arrival_gap, j, tat_next, model_tat));
      if (conform) begin
        check(last_release == model_release(model_tat, limit), $sformatf(
              "Ti=%0d arrival %0d release %0h", arrival_gap, j, last_release));
      end
      if (!conform) begin
        losses++;
      end
      if (predicted_loss) begin
        anchor = j + 1;
      end
      tat = tat_next;
      now = (now + arrival_gap) & TAT_MASK;
    end
    ratio = real'(losses) / real'(arrivals);
    $display("MEASURE gcra_loss_ratio Tc=%0d Ti=%0d tau=%0d d=%0d expected=%f measured=%f",
             increment, arrival_gap, limit, first_loss, 1.0 / real'(first_loss + 1), ratio);
    check(losses * (first_loss + 1) == arrivals, $sformatf(
          "Ti=%0d loss ratio %f, expected 1/%0d", arrival_gap, ratio, first_loss + 1));
  endtask

  // COUNTED UPDATES WITHOUT POLICING
  task automatic counted_updates(input int unsigned updates);
    longint tat;
    longint now;
    longint increment;
    longint limit;
    longint tat_next;
    longint expected;
    int unsigned count;
    bit conform;
    tat = {$urandom(), $urandom()} & TAT_MASK;
    now = tat;
    for (int unsigned i = 0; i < updates; i++) begin
      increment = longint'($urandom());
      limit = longint'($urandom()) & 64'hFFFF_FFFF;
      count = $urandom_range(0, 2048);
      now = (now + longint'($urandom_range(0, 1 << 20)) - longint'(1 << 19)) & TAT_MASK;
      gcra_step(tat, now, increment, limit, count, 1'b0, conform, tat_next);
      expected = (model_max(tat, now) + longint'(count) * increment) & TAT_MASK;
      check(conform == model_conform(tat, now, limit), $sformatf("update %0d conform", i));
      check(tat_next == expected, $sformatf(
            "update %0d TAT %0h, expected %0h (count %0d)", i, tat_next, expected, count));
      check(last_release == model_release(expected, limit), $sformatf(
            "update %0d release %0h, expected %0h", i, last_release, model_release(expected, limit)
            ));
      tat = (i % 16 == 15) ? now : tat_next;
    end
  endtask

  // LEAD BOUND
  // TAT becomes min(max(TAT, t) + n x T, t + 2^38 cycles). The lead before the update and the
  // product are drawn on both sides of the bound, together with the exact cases around it and
  // products past 2^47 and 2^48, which the 48-bit TAT would wrap.
  function automatic longint model_bounded(longint tat, longint now, longint product,
                                           output bit clamped);
    longint lead;
    lead = model_max(tat, now) - now;
    if (lead < 0) lead += 64'd1 << TAT_W;
    clamped = (lead + product >= LEAD_BOUND);
    return clamped ? (now + LEAD_BOUND) & TAT_MASK : (now + lead + product) & TAT_MASK;
  endfunction

  task automatic bounded_update(input longint tat, input longint now, input longint increment,
                                input int unsigned count, input string what);
    longint tat_next;
    longint expected;
    longint limit;
    bit conform;
    bit clamped;
    limit = longint'($urandom());
    gcra_step(tat, now, increment, limit, count, 1'b0, conform, tat_next);
    expected = model_bounded(tat, now, longint'(count) * increment, clamped);
    check(tat_next == expected, $sformatf(
          "%s: TAT %0h, expected %0h (lead %0h, count %0d, T %0h)",
          what,
          tat_next,
          expected,
          (tat - now) & TAT_MASK,
          count,
          increment
          ));
    check(last_clamped == clamped, $sformatf("%s: clamp flag %0b", what, last_clamped));
    check(last_release == model_release(expected, limit), $sformatf(
          "%s: release %0h, expected %0h", what, last_release, model_release(expected, limit)));
  endtask

  task automatic lead_bound_cases(input int unsigned updates);
    longint now;
    longint lead;
    longint increment;
    int unsigned count;
    now = 64'd7000 * ONE_CYCLE;

    // the byte reservation of 19 uncharged 1 MB commands at the largest T_b
    bounded_update(now, now, 64'hFFFF_FFFF, 19 * 2048, "19 x 2048 units at T_b max");
    bounded_update((now + 64'd5 << 43) & TAT_MASK, now, 64'hFFFF_FFFF, 2048,
                   "charge of 2048 units on a lead of 5 x 2^35 cycles");

    // exactly at the bound and one step either side
    increment = 64'd1 << 30;
    foreach (edge_steps[i]) begin
      lead = LEAD_BOUND - 64'd5 * increment + edge_steps[i];
      bounded_update((now + lead) & TAT_MASK, now, increment, 5, $sformatf(
                     "lead bound %0d/256 cycles away", edge_steps[i]));
    end

    // products past 2^47 and 2^48 from a TAT behind the time
    bounded_update((now - ONE_CYCLE) & TAT_MASK, now, 64'hFFFF_FFFF, 1 << 15, "product 2^47");
    bounded_update((now - ONE_CYCLE) & TAT_MASK, now, 64'hFFFF_FFFF, (1 << 16) + 1,
                   "product past 2^48");
    bounded_update(now, now, 64'hFFFF_FFFF, (1 << COUNT_W) - 1, "largest product");

    // across the wrap of the counter
    now = ((64'd1 << TAT_W) - 64'd3000 * ONE_CYCLE) & TAT_MASK;
    bounded_update((now + LEAD_BOUND - ONE_CYCLE) & TAT_MASK, now, 64'h100, 2,
                   "bound over the wrap");

    for (int unsigned i = 0; i < updates; i++) begin
      now  = {$urandom(), $urandom()} & TAT_MASK;
      lead = ({$urandom(), $urandom()} % (LEAD_BOUND + 1));
      if (i % 8 == 7) lead = -longint'($urandom_range(0, 1 << 27));
      increment = longint'($urandom());
      count = $urandom_range(0, (i % 2 == 0) ? 2048 : (1 << COUNT_W) - 1);
      bounded_update((now + lead) & TAT_MASK, now, increment, count, $sformatf(
                     "bounded update %0d", i));
    end
  endtask

  // differences from the bound, in 1/256 cycle
  longint edge_steps[] = '{-1, 0, 1, 255, -256};

  // SEQUENCE
  initial begin
    longint increment;
    errors    = 0;
    in_valid  = 1'b0;
    in_police = 1'b0;
    in_count  = '0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // limit 0: every other arrival fails
    increment = 100 * ONE_CYCLE;
    for (longint gap = increment / 2; gap < increment; gap += 7 * ONE_CYCLE + 64) begin
      police_sweep(increment, 0, gap, 64'd1000 * ONE_CYCLE, 20);
    end

    // limit of ten cycles against a fractional increment
    increment = 100 * ONE_CYCLE + ONE_CYCLE / 2;
    foreach (sweep_gaps[i]) begin
      police_sweep(increment, 10 * ONE_CYCLE, increment - sweep_gaps[i], 64'd5000 * ONE_CYCLE, 6);
    end

    // across the wrap of the 40-bit counter
    police_sweep(increment, 10 * ONE_CYCLE, increment - 3 * ONE_CYCLE,
                 (64'd1 << TAT_W) - 200 * ONE_CYCLE, 20);

    counted_updates(2000);
    lead_bound_cases(4000);

    if (errors == 0) begin
      $display("TEST PASS gcra");
    end else begin
      $display("TEST FAIL gcra: %0d mismatches", errors);
    end
    $finish;
  end

  // gaps below the increment, in 1/256 cycle
  longint sweep_gaps[] = '{64, 128, 256, 512, 768, 1024, 1280, 1792, 2560, 3072, 5120, 10240};

endmodule
