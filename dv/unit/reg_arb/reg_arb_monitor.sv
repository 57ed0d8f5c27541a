// Admission monitor: reference GCRAs, window bounds, rate and burst figures per group.
module reg_arb_monitor
  import okn_pkg::*;
  import reg_arb_model_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          arb_fetch_admit_valid,
    input admit_t        arb_fetch_admit,
    input logic          arb_reg_admit_valid,
    input group_admit_t  arb_reg_admit,
    input logic          parse_arb_charge_valid,
    input charge_t       parse_arb_charge,
    input logic          arb_reg_charge_valid,
    input group_charge_t arb_reg_charge,
    input okn_time_t     reg_all_time
);

  // GROUP STATE
  contract_t contracts[NUM_GROUPS];
  gcra_t peak[NUM_GROUPS];
  gcra_t sust[NUM_GROUPS];
  byte_gcra_t bytes[NUM_GROUPS];
  window_t peak_window[NUM_GROUPS];
  window_t sust_window[NUM_GROUPS];
  window_t byte_window[NUM_GROUPS];  // last entry of each window left out
  longint byte_excess[NUM_GROUPS];  // whole window past the byte bound, 1/256 cycle
  int unsigned group_queues[NUM_GROUPS];
  bit strict_bytes[NUM_GROUPS];  // byte bound checked without the queue allowance

  longint entries[NUM_GROUPS];
  longint units_total[NUM_GROUPS];
  longint admissions[NUM_GROUPS];
  int unsigned largest_batch[NUM_GROUPS];
  longint charges[NUM_GROUPS];

  // rate window, from entry rate_from on
  longint rate_from[NUM_GROUPS];
  longint rate_first_time[NUM_GROUPS];
  longint rate_first_count[NUM_GROUPS];
  longint rate_first_units[NUM_GROUPS];
  longint last_time[NUM_GROUPS];
  longint last_count[NUM_GROUPS];  // entries before the last admission
  longint last_units[NUM_GROUPS];

  // least-squares fit of entries against time over the rate window, both taken from its start
  real fit_points[NUM_GROUPS];
  real fit_time[NUM_GROUPS];
  real fit_entries[NUM_GROUPS];
  real fit_time_sq[NUM_GROUPS];
  real fit_cross[NUM_GROUPS];

  // bursts, runs of entries at the peak spacing rounded up to a whole cycle, and runs of entries
  // closer than the midpoint of T_p and T_s with the span of the longest
  longint burst_gap[NUM_GROUPS];
  longint burst_run[NUM_GROUPS];
  longint burst_longest[NUM_GROUPS];
  longint fast_run[NUM_GROUPS];
  longint fast_start[NUM_GROUPS];
  longint fast_longest[NUM_GROUPS];
  longint fast_span[NUM_GROUPS];
  longint previous_time[NUM_GROUPS];

  // first admission after a mark
  bit mark_armed[NUM_GROUPS];
  longint mark_first_time[NUM_GROUPS];
  longint idle_last_time[NUM_GROUPS];  // last admission before the mark
  bit log_times[NUM_GROUPS];
  longint time_log[NUM_GROUPS][$];  // entry times after the mark

  longint queue_sequence[NUM_QUEUES];

  int unsigned errors;
  string first_error;
  longint now;
  int trace_group;  // +TRACE_GROUP=g prints every admission of group g

  logic charge_seen_valid;
  charge_t charge_seen;

  function automatic void fail(string message);
    errors++;
    if (errors == 1) first_error = message;
    if (errors <= 10) $display("[time %0d] ERROR monitor: %s", now / ONE_CYCLE, message);
  endfunction

  initial begin
    errors = 0;
    first_error = "";
    if (!$value$plusargs("TRACE_GROUP=%d", trace_group)) trace_group = -1;
    charge_seen_valid = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) queue_sequence[q] = 0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      set_contract(g, contract(0.0, 0.0, 0.0, 0.0));
      group_queues[g] = 0;
      strict_bytes[g] = 1'b0;
    end
  end

  function automatic void set_contract(int unsigned g, contract_t c);
    contracts[g] = c;
    peak[g] = gcra_new(c.peak_t, c.peak_tau);
    sust[g] = gcra_new(c.sust_t, c.sust_tau);
    bytes[g] = byte_gcra_new(c.byte_t, c.byte_tau);
    peak_window[g] = window_new(c.peak_t, c.peak_tau);
    sust_window[g] = window_new(c.sust_t, c.sust_tau);
    byte_window[g] = window_new(c.byte_t, c.byte_tau);
    byte_excess[g] = 0;
    entries[g] = 0;
    units_total[g] = 0;
    admissions[g] = 0;
    largest_batch[g] = 0;
    charges[g] = 0;
    rate_from[g] = 1000;
    rate_first_time[g] = -1;
    rate_first_count[g] = 0;
    rate_first_units[g] = 0;
    last_time[g] = 0;
    last_count[g] = 0;
    last_units[g] = 0;
    fit_clear(g);
    burst_gap[g] = (c.peak_t + ONE_CYCLE - 1) / ONE_CYCLE * ONE_CYCLE + 1;
    burst_run[g] = 0;
    burst_longest[g] = 0;
    fast_run[g] = 0;
    fast_start[g] = 0;
    fast_longest[g] = 0;
    fast_span[g] = 0;
    previous_time[g] = 0;
    mark_armed[g] = 1'b0;
    mark_first_time[g] = -1;
    idle_last_time[g] = 0;
    log_times[g] = 1'b0;
    time_log[g].delete();
  endfunction

  function automatic void mark(int unsigned g);
    mark_armed[g] = 1'b1;
    mark_first_time[g] = -1;
    idle_last_time[g] = last_time[g];
    burst_run[g] = 0;
    burst_longest[g] = 0;
    fast_run[g] = 0;
    fast_start[g] = 0;
    fast_longest[g] = 0;
    fast_span[g] = 0;
  endfunction

  // admitted commands a cycle, from rate_from to the last admission
  function automatic real rate(int unsigned g);
    if (rate_first_time[g] < 0 || last_time[g] <= rate_first_time[g]) return 0.0;
    return real'(last_count[g] - rate_first_count[g]) * 256.0 /
        real'(last_time[g] - rate_first_time[g]);
  endfunction

  function automatic void fit_clear(int unsigned g);
    fit_points[g]  = 0.0;
    fit_time[g]    = 0.0;
    fit_entries[g] = 0.0;
    fit_time_sq[g] = 0.0;
    fit_cross[g]   = 0.0;
  endfunction

  function automatic void fit_add(int unsigned g);
    real x;
    real y;
    x = real'(last_time[g] - rate_first_time[g]) / 256.0;
    y = real'(last_count[g] - rate_first_count[g]);
    fit_points[g] += 1.0;
    fit_time[g] += x;
    fit_entries[g] += y;
    fit_time_sq[g] += x * x;
    fit_cross[g] += x * y;
  endfunction

  // admitted commands a cycle, slope of the least-squares line over the rate window
  function automatic real fitted_rate(int unsigned g);
    real denominator;
    denominator = fit_points[g] * fit_time_sq[g] - fit_time[g] * fit_time[g];
    if (fit_points[g] < 3.0 || denominator <= 0.0) return 0.0;
    return (fit_points[g] * fit_cross[g] - fit_time[g] * fit_entries[g]) / denominator;
  endfunction

  // 512-byte units a cycle over the same span
  function automatic real unit_rate(int unsigned g);
    if (rate_first_time[g] < 0 || last_time[g] <= rate_first_time[g]) return 0.0;
    return real'(last_units[g] - rate_first_units[g]) * 256.0 /
        real'(last_time[g] - rate_first_time[g]);
  endfunction

  // ONE ENTRY OF AN ADMISSION
  function automatic void admit_entry(int unsigned g, int unsigned q, longint t);
    longint length;
    longint margin;
    length = longint'(entry_units(q, queue_sequence[q]));
    queue_sequence[q]++;

    // reference GCRAs at the admission time
    if (!gcra_conforms(peak[g], t))
      fail($sformatf(
           "group %0d entry %0d at %0d breaks the peak GCRA, TAT %0d limit %0d",
           g,
           entries[g],
           t / ONE_CYCLE,
           peak[g].tat,
           peak[g].limit
           ));
    if (!gcra_conforms(sust[g], t))
      fail($sformatf(
           "group %0d entry %0d at %0d breaks the sustained GCRA, TAT %0d limit %0d",
           g,
           entries[g],
           t / ONE_CYCLE,
           sust[g].tat,
           sust[g].limit
           ));
    if (!byte_conforms(bytes[g], t))
      fail($sformatf(
           "group %0d entry %0d at %0d breaks the byte GCRA, TAT %0d uncharged %0d",
           g,
           entries[g],
           t / ONE_CYCLE,
           bytes[g].tat,
           bytes[g].uncharged
           ));
    gcra_take(peak[g], t);
    gcra_take(sust[g], t);
    byte_admit(bytes[g]);

    // window bounds
    if (peak[g].increment != 0 && window_add(peak_window[g], t, 1) < 0)
      fail($sformatf("group %0d entry %0d breaks the peak window bound", g, entries[g]));
    if (sust[g].increment != 0 && window_add(sust_window[g], t, 1) < 0)
      fail($sformatf("group %0d entry %0d breaks the sustained window bound", g, entries[g]));
    if (bytes[g].increment != 0) begin
      margin = window_add(byte_window[g], t, length) - length * bytes[g].increment;
      if (-margin > byte_excess[g]) byte_excess[g] = -margin;
      if (-margin > longint'(group_queues[g]) * MAX_UNITS * bytes[g].increment)
        fail($sformatf(
             "group %0d entry %0d: bytes past the bound plus one transfer a queue", g, entries[g]));
      if (strict_bytes[g] && byte_window[g].worst < 0)
        fail($sformatf("group %0d entry %0d breaks the byte window bound", g, entries[g]));
    end

    entries[g]++;
    units_total[g] += length;
  endfunction

  // CYCLE MONITOR
  always @(posedge clk) begin
    if (!rst_n) begin
      charge_seen_valid <= 1'b0;
    end else begin
      now = longint'(reg_all_time) * ONE_CYCLE;

      // the regulator sees the same admission as fetch, for I/O queues
      if (arb_reg_admit_valid != (arb_fetch_admit_valid && arb_fetch_admit.qid != '0))
        fail("admission to fetch and to the regulator differ");
      else if (arb_reg_admit_valid &&
               (int'(arb_reg_admit.group) != queue_group[arb_fetch_admit.qid] ||
                arb_reg_admit.count != arb_fetch_admit.count))
        fail($sformatf(
             "queue %0d admitted to group %0d count %0d, fetch count %0d",
             arb_fetch_admit.qid,
             arb_reg_admit.group,
             arb_reg_admit.count,
             arb_fetch_admit.count
             ));

      // charges reach the regulator one cycle after parse, by group
      if (arb_reg_charge_valid != charge_seen_valid)
        fail("a charge was lost or invented on its way to the regulator");
      else if (arb_reg_charge_valid &&
               (int'(arb_reg_charge.group) != queue_group[charge_seen.qid] ||
                arb_reg_charge.length_units != charge_seen.length_units))
        fail($sformatf(
             "charge of queue %0d reached group %0d with %0d units",
             charge_seen.qid,
             arb_reg_charge.group,
             arb_reg_charge.length_units
             ));
      charge_seen_valid <= parse_arb_charge_valid;
      charge_seen <= parse_arb_charge;

      // a charge in the admission cycle is applied first, which is the kinder order
      if (arb_reg_charge_valid) begin
        int unsigned g;
        g = int'(arb_reg_charge.group);
        byte_charge(bytes[g], now, longint'(arb_reg_charge.length_units));
        charges[g]++;
        if (bytes[g].uncharged < 0) fail($sformatf("group %0d charged more than admitted", g));
      end

      if (arb_reg_admit_valid) begin
        int unsigned g;
        int unsigned q;
        int unsigned count;
        g = int'(arb_reg_admit.group);
        q = int'(arb_fetch_admit.qid);
        count = int'(arb_reg_admit.count);
        if (int'(g) == trace_group)
          $display(
              "TRACE group %0d queue %0d count %0d at %0d gap %0d TAT_p %0.2f TAT_s %0.2f",
              g,
              q,
              count,
              now / ONE_CYCLE,
              (now - previous_time[g]) / ONE_CYCLE,
              cycles(
                  peak[g].tat - now
              ),
              cycles(
                  sust[g].tat - now
              )
          );
        if (entries[g] >= rate_from[g] && rate_first_time[g] < 0) begin
          rate_first_time[g]  = now;
          rate_first_count[g] = entries[g];
          rate_first_units[g] = units_total[g];
        end
        last_time[g]  = now;
        last_count[g] = entries[g];
        last_units[g] = units_total[g];
        if (rate_first_time[g] >= 0) fit_add(g);
        if (burst_longest[g] != 0 && now - previous_time[g] < burst_gap[g])
          burst_run[g] += longint'(count);
        else burst_run[g] = longint'(count);
        if (burst_run[g] > burst_longest[g]) burst_longest[g] = burst_run[g];
        if (fast_longest[g] != 0 &&
            2 * (now - previous_time[g]) < contracts[g].peak_t + contracts[g].sust_t)
          fast_run[g] += longint'(count);
        else begin
          fast_run[g]   = longint'(count);
          fast_start[g] = now;
        end
        if (fast_run[g] > fast_longest[g]) begin
          fast_longest[g] = fast_run[g];
          fast_span[g] = now - fast_start[g];
        end
        previous_time[g] = now;
        if (mark_armed[g]) begin
          mark_first_time[g] = now;
          mark_armed[g] = 1'b0;
        end
        if (count > largest_batch[g]) largest_batch[g] = count;
        admissions[g]++;
        for (int unsigned k = 0; k < count; k++) begin
          admit_entry(g, q, now);
          if (log_times[g]) time_log[g].push_back(now);
        end
      end
    end
  end

endmodule
