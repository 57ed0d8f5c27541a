// Per-group rate regulators: request bookkeeping, issue to the update pipeline, and verdicts.
module okn_regulator
  import okn_pkg::*;
#(
    parameter int unsigned NUM_GROUPS = 64
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           ctrl_all_clear,
    input  logic                           mbx_reg_cfg_valid,
    input  group_cfg_t                     mbx_reg_cfg,
    input  logic                           arb_reg_admit_valid,
    input  group_admit_t                   arb_reg_admit,
    input  logic                           arb_reg_charge_valid,
    input  group_charge_t                  arb_reg_charge,
    output logic          [NUM_GROUPS-1:0] reg_arb_open,
    output admit_cnt_t    [NUM_GROUPS-1:0] reg_arb_allow,
    output okn_time_t                      reg_all_time
);

  localparam int unsigned GROUP_AW = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;
  localparam int unsigned NUM_PARAMS = 6;
  localparam int unsigned CHG_COUNT_W = 8;
  localparam int unsigned CHG_UNITS_W = 16;
  localparam int unsigned TIME_HALF_W = TIME_W / 2;

  // Verdict timing. The open bit reaches the port five cycles after the time-ahead adder
  // input, and an admission lands REG_VERDICT_LEAD cycles after the arbiter saw the port.
  // A new allowance reaches the port 20 cycles after its operation issued.
  localparam int unsigned OPEN_AHEAD = 5 + REG_VERDICT_LEAD;
  localparam int unsigned ALLOW_AHEAD = 22 + REG_VERDICT_LEAD;

  // The sweep visits every group once in 2^19 cycles, half the required bound.
  localparam int unsigned SCRUB_TIMER_W = 19 - GROUP_AW;

  localparam logic [CHG_COUNT_W-1:0] CHG_COUNT_MAX = '1;
  localparam logic [CHG_UNITS_W-1:0] CHG_UNITS_MAX = '1;

  // FREE-RUNNING TIME
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_all_time <= '0;
    end else begin
      reg_all_time <= reg_all_time + 1'b1;
    end
  end

  // Time ahead is added over two stages, low half first.
  logic [TIME_HALF_W:0] open_ahead_lo_s1;
  logic [TIME_HALF_W:0] allow_ahead_lo_s1;
  logic [TIME_HALF_W-1:0] time_hi_s1;
  okn_time_t open_ahead_s2;
  okn_time_t allow_ahead_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_ahead_lo_s1  <= '0;
      allow_ahead_lo_s1 <= '0;
      time_hi_s1        <= '0;
      open_ahead_s2     <= '0;
      allow_ahead_s2    <= '0;
    end else begin
      open_ahead_lo_s1 <= {1'b0, reg_all_time[TIME_HALF_W-1:0]} + (TIME_HALF_W + 1)'(OPEN_AHEAD);
      allow_ahead_lo_s1 <= {1'b0, reg_all_time[TIME_HALF_W-1:0]} + (TIME_HALF_W + 1)'(ALLOW_AHEAD);
      time_hi_s1 <= reg_all_time[TIME_W-1:TIME_HALF_W];
      open_ahead_s2 <= {
        time_hi_s1 + TIME_HALF_W'(open_ahead_lo_s1[TIME_HALF_W]), open_ahead_lo_s1[TIME_HALF_W-1:0]
      };
      allow_ahead_s2 <= {
        time_hi_s1 + TIME_HALF_W'(allow_ahead_lo_s1[TIME_HALF_W]),
        allow_ahead_lo_s1[TIME_HALF_W-1:0]
      };
    end
  end

  // REQUESTS PER GROUP
  logic       [ NUM_GROUPS-1:0] admit_pending_q;
  admit_cnt_t                   admit_count_q                                         [NUM_GROUPS];
  okn_time_t                    admit_time_q                                          [NUM_GROUPS];
  logic       [CHG_COUNT_W-1:0] charge_count_q                                        [NUM_GROUPS];
  logic       [CHG_UNITS_W-1:0] charge_units_q                                        [NUM_GROUPS];
  logic       [ NUM_GROUPS-1:0] cfg_pending_q;
  logic       [ NUM_GROUPS-1:0] scrub_pending_q;
  logic       [ NUM_GROUPS-1:0] in_flight_q;
  logic       [ NUM_GROUPS-1:0] admit_busy_q;  // admission not yet in the verdict
  logic       [ NUM_GROUPS-1:0] cfg_hold_q;  // parameter write not yet in the verdict
  logic       [ NUM_GROUPS-1:0] state_valid_q;
  logic       [ NUM_GROUPS-1:0] param_valid_q                                         [NUM_PARAMS];

  logic       [ NUM_GROUPS-1:0] admit_arrive;
  logic       [ NUM_GROUPS-1:0] charge_arrive;
  logic       [ NUM_GROUPS-1:0] cfg_arrive;

  always_comb begin
    admit_arrive  = '0;
    charge_arrive = '0;
    cfg_arrive    = '0;
    if (arb_reg_admit_valid) admit_arrive[GROUP_AW'(arb_reg_admit.group)] = 1'b1;
    if (arb_reg_charge_valid) charge_arrive[GROUP_AW'(arb_reg_charge.group)] = 1'b1;
    if (mbx_reg_cfg_valid) cfg_arrive[GROUP_AW'(mbx_reg_cfg.group)] = 1'b1;
  end

  units_t charge_units_in;

  assign charge_units_in = arb_reg_charge.length_units;

  // SCRUB SWEEP
  logic [SCRUB_TIMER_W-1:0] scrub_timer_q;
  logic [     GROUP_AW-1:0] scrub_group_q;
  logic                     scrub_tick;

  assign scrub_tick = (scrub_timer_q == '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_timer_q <= '0;
      scrub_group_q <= '0;
    end else begin
      scrub_timer_q <= scrub_timer_q + 1'b1;
      if (scrub_tick) begin
        scrub_group_q <= (32'(scrub_group_q) == NUM_GROUPS - 1) ? '0 : scrub_group_q + 1'b1;
      end
    end
  end

  // ISSUE
  // Groups with work and nothing in the pipeline take turns from a rotating start. One
  // operation carries all of a group's pending admission, charges and refresh at once.
  logic [NUM_GROUPS-1:0] issue_ready;
  logic [NUM_GROUPS-1:0] issue_upper;
  logic                  issue_valid;
  logic [  GROUP_AW-1:0] issue_group;
  logic [  GROUP_AW-1:0] issue_start_q;
  logic [NUM_GROUPS-1:0] issue_onehot;
  logic [NUM_PARAMS-1:0] issue_param_valid;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      issue_ready[g] = !in_flight_q[g] && (admit_pending_q[g] || (charge_count_q[g] != '0) ||
                                           cfg_pending_q[g] || scrub_pending_q[g]);
      issue_upper[g] = issue_ready[g] && (g >= int'(issue_start_q));
    end
    issue_group = '0;
    for (int g = NUM_GROUPS - 1; g >= 0; g--) begin
      if (issue_ready[g]) issue_group = GROUP_AW'(g);
    end
    for (int g = NUM_GROUPS - 1; g >= 0; g--) begin
      if (issue_upper[g]) issue_group = GROUP_AW'(g);
    end
    issue_valid  = (issue_ready != '0) && !ctrl_all_clear;
    issue_onehot = '0;
    if (issue_valid) issue_onehot[issue_group] = 1'b1;
    for (int p = 0; p < NUM_PARAMS; p++) begin
      issue_param_valid[p] = param_valid_q[p][issue_group];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_start_q <= '0;
    end else if (issue_valid) begin
      issue_start_q <= (32'(issue_group) == NUM_GROUPS - 1) ? '0 : issue_group + 1'b1;
    end
  end

  // UPDATE PIPELINE
  logic                      state_write_valid;
  logic       [GROUP_AW-1:0] state_write_group;
  logic                      result_valid;
  logic       [GROUP_AW-1:0] result_group;
  okn_time_t                 result_release;
  logic                      result_release_frac;
  logic                      result_blocked;
  logic                      result_free;
  admit_cnt_t                result_allow;
  logic                      result_admit;
  // The bound checker reads these.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      admit_checked;
  logic                      admit_conform;
  /* verilator lint_on UNUSEDSIGNAL */

  okn_regulator_pipe #(
      .NUM_GROUPS (NUM_GROUPS),
      .CHG_COUNT_W(CHG_COUNT_W),
      .CHG_UNITS_W(CHG_UNITS_W)
  ) u_pipe (
      .clk                (clk),
      .rst_n              (rst_n),
      .flush              (ctrl_all_clear),
      .cfg_valid          (mbx_reg_cfg_valid),
      .cfg                (mbx_reg_cfg),
      .issue_valid        (issue_valid),
      .issue_group        (issue_group),
      .issue_admit_count  (admit_pending_q[issue_group] ? admit_count_q[issue_group] : '0),
      .issue_admit_time   (admit_time_q[issue_group]),
      .issue_charge_count (charge_count_q[issue_group]),
      .issue_charge_units (charge_units_q[issue_group]),
      .issue_time         (reg_all_time),
      .issue_allow_time   (allow_ahead_s2),
      .issue_state_valid  (state_valid_q[issue_group]),
      .issue_param_valid  (issue_param_valid),
      .state_write_valid  (state_write_valid),
      .state_write_group  (state_write_group),
      .result_valid       (result_valid),
      .result_group       (result_group),
      .result_release     (result_release),
      .result_release_frac(result_release_frac),
      .result_blocked     (result_blocked),
      .result_free        (result_free),
      .result_allow       (result_allow),
      .result_admit       (result_admit),
      .admit_checked      (admit_checked),
      .admit_conform      (admit_conform)
  );

  // Completion is taken two cycles after the verdict flops change, when the open bit that
  // the port shows has caught up with the new release time.
  logic                  done_s1;
  logic                  done_s2;
  logic [  GROUP_AW-1:0] done_group_s1;
  logic [  GROUP_AW-1:0] done_group_s2;
  logic                  done_admit_s1;
  logic                  done_admit_s2;
  logic [NUM_GROUPS-1:0] done_onehot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_s1 <= 1'b0;
      done_s2 <= 1'b0;
    end else if (ctrl_all_clear) begin
      done_s1 <= 1'b0;
      done_s2 <= 1'b0;
    end else begin
      done_s1 <= result_valid;
      done_s2 <= done_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (result_valid) begin
      done_group_s1 <= result_group;
      done_admit_s1 <= result_admit;
    end
    if (done_s1) begin
      done_group_s2 <= done_group_s1;
      done_admit_s2 <= done_admit_s1;
    end
  end

  always_comb begin
    done_onehot = '0;
    if (done_s2) done_onehot[done_group_s2] = 1'b1;
  end

  // GROUP REQUEST FLAGS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_pending_q <= '0;
      cfg_pending_q   <= '0;
      scrub_pending_q <= '0;
      in_flight_q     <= '0;
      admit_busy_q    <= '0;
      cfg_hold_q      <= '0;
      state_valid_q   <= '0;
    end else if (ctrl_all_clear) begin
      // every group is refreshed from its kept parameters and a fresh state
      admit_pending_q <= '0;
      cfg_pending_q   <= '1;
      scrub_pending_q <= '0;
      in_flight_q     <= '0;
      admit_busy_q    <= '0;
      cfg_hold_q      <= '1;
      state_valid_q   <= '0;
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (issue_onehot[g]) begin
          admit_pending_q[g] <= 1'b0;
          cfg_pending_q[g]   <= 1'b0;
          scrub_pending_q[g] <= 1'b0;
          in_flight_q[g]     <= 1'b1;
        end
        if (done_onehot[g]) begin
          in_flight_q[g] <= 1'b0;
          if (done_admit_s2) admit_busy_q[g] <= 1'b0;
          if (!cfg_pending_q[g] && !cfg_arrive[g]) cfg_hold_q[g] <= 1'b0;
        end
        if (scrub_tick && (scrub_group_q == GROUP_AW'(g))) begin
          scrub_pending_q[g] <= 1'b1;
        end
        if (admit_arrive[g]) begin
          admit_pending_q[g] <= 1'b1;
          admit_busy_q[g]    <= 1'b1;
        end
        if (cfg_arrive[g]) begin
          cfg_pending_q[g] <= 1'b1;
          cfg_hold_q[g]    <= 1'b1;
        end
        if (state_write_valid && (state_write_group == GROUP_AW'(g))) begin
          state_valid_q[g] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PARAMS; p++) begin
        param_valid_q[p] <= '0;
      end
    end else if (mbx_reg_cfg_valid && (32'(mbx_reg_cfg.param) < NUM_PARAMS)) begin
      param_valid_q[mbx_reg_cfg.param][GROUP_AW'(mbx_reg_cfg.group)] <= 1'b1;
    end
  end

  // admission count and time, and charges summed until their group issues
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        charge_count_q[g] <= '0;
        charge_units_q[g] <= '0;
      end
    end else if (ctrl_all_clear) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        charge_count_q[g] <= '0;
        charge_units_q[g] <= '0;
      end
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (issue_onehot[g] || charge_arrive[g]) begin
          charge_count_q[g] <= charge_sum_count(
              issue_onehot[g] ? '0 : charge_count_q[g], charge_arrive[g]
          );
          charge_units_q[g] <= charge_sum_units(
              issue_onehot[g] ? '0 : charge_units_q[g],
              charge_arrive[g] ? charge_units_in : units_t'(0)
          );
        end
      end
    end
  end

  function automatic logic [CHG_COUNT_W-1:0] charge_sum_count(logic [CHG_COUNT_W-1:0] count,
                                                              logic add);
    if (count == CHG_COUNT_MAX) return count;
    return count + CHG_COUNT_W'(add);
  endfunction

  function automatic logic [CHG_UNITS_W-1:0] charge_sum_units(logic [CHG_UNITS_W-1:0] held,
                                                              units_t add);
    logic [CHG_UNITS_W:0] sum;
    sum = {1'b0, held} + (CHG_UNITS_W + 1)'(add);
    return sum[CHG_UNITS_W] ? CHG_UNITS_MAX : sum[CHG_UNITS_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (admit_arrive[g]) begin
        admit_count_q[g] <= arb_reg_admit.count;
        admit_time_q[g]  <= reg_all_time;
      end
    end
  end

  // VERDICT FLOPS
  okn_time_t                   release_q      [NUM_GROUPS];
  logic       [NUM_GROUPS-1:0] release_frac_q;
  logic       [NUM_GROUPS-1:0] blocked_q;
  logic       [NUM_GROUPS-1:0] free_q;
  admit_cnt_t                  allow_q        [NUM_GROUPS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_frac_q <= '0;
      blocked_q      <= '0;
      free_q         <= '1;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        release_q[g] <= '0;
        allow_q[g]   <= admit_cnt_t'(MAX_FETCH_ENTRIES);
      end
    end else if (result_valid && !ctrl_all_clear) begin
      release_q[result_group]      <= result_release;
      release_frac_q[result_group] <= result_release_frac;
      blocked_q[result_group]      <= result_blocked;
      free_q[result_group]         <= result_free;
      allow_q[result_group]        <= result_allow;
    end
  end

  // OPEN BIT
  // The group is open when time ahead - release - frac >= 0 modulo 2^40. The low half gives
  // a borrow, and the high half is compared both ways so that the borrow only picks one.
  logic [NUM_GROUPS-1:0] cmp_borrow_s1;
  logic [NUM_GROUPS-1:0] cmp_late0_s1;
  logic [NUM_GROUPS-1:0] cmp_late1_s1;
  logic [NUM_GROUPS-1:0] cmp_free_s1;
  logic [NUM_GROUPS-1:0] cmp_blocked_s1;
  logic [NUM_GROUPS-1:0] open_q;
  logic [NUM_GROUPS-1:0] cmp_borrow;
  logic [NUM_GROUPS-1:0] cmp_late0;
  logic [NUM_GROUPS-1:0] cmp_late1;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      logic [  TIME_HALF_W:0] lo_diff;
      logic [TIME_HALF_W-1:0] hi_diff0;
      logic [TIME_HALF_W-1:0] hi_diff1;
      lo_diff = {1'b0, open_ahead_s2[TIME_HALF_W-1:0]} -
                {1'b0, release_q[g][TIME_HALF_W-1:0]} - (TIME_HALF_W + 1)'(release_frac_q[g]);
      hi_diff0 = open_ahead_s2[TIME_W-1:TIME_HALF_W] - release_q[g][TIME_W-1:TIME_HALF_W];
      hi_diff1 = open_ahead_s2[TIME_W-1:TIME_HALF_W] + ~release_q[g][TIME_W-1:TIME_HALF_W];
      cmp_borrow[g] = lo_diff[TIME_HALF_W];
      cmp_late0[g] = hi_diff0[TIME_HALF_W-1];
      cmp_late1[g] = hi_diff1[TIME_HALF_W-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_borrow_s1  <= '0;
      cmp_late0_s1   <= '0;
      cmp_late1_s1   <= '0;
      cmp_free_s1    <= '1;
      cmp_blocked_s1 <= '0;
      open_q         <= '1;
    end else begin
      cmp_borrow_s1  <= cmp_borrow;
      cmp_late0_s1   <= cmp_late0;
      cmp_late1_s1   <= cmp_late1;
      cmp_free_s1    <= free_q;
      cmp_blocked_s1 <= blocked_q;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        open_q[g] <= cmp_free_s1[g] ||
                     (!cmp_blocked_s1[g] && !(cmp_borrow_s1[g] ? cmp_late1_s1[g] : cmp_late0_s1[g]));
      end
    end
  end

  // PORT FLOPS
  // An admission or parameter write closes the group from the next cycle until its
  // operation has come back through the pipeline.
  logic [NUM_GROUPS-1:0] gate;

  assign gate = admit_busy_q | cfg_hold_q | admit_arrive | cfg_arrive;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_arb_open <= '0;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        reg_arb_allow[g] <= '0;
      end
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        reg_arb_open[g] <= open_q[g] && !gate[g];
        if (open_q[g] && !gate[g]) begin
          reg_arb_allow[g] <= (allow_q[g] == '0) ? admit_cnt_t'(1) : allow_q[g];
        end else begin
          reg_arb_allow[g] <= '0;
        end
      end
    end
  end

endmodule
