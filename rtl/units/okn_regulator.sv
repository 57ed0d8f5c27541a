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
  // Pending charges are of commands that held a command tag at the group's last issue.
  localparam int unsigned CHG_COUNT_W = $clog2(MAX_CMD_TAGS + 1);
  localparam int unsigned CHG_UNITS_W = $clog2(MAX_CMD_TAGS * MDTS_UNITS + 1);
  localparam int unsigned TIME_HALF_W = TIME_W / 2;

  // Verdict timing. A verdict written in cycle y shows at the port in y + 2 and covers an
  // admission at y + 5. The pipeline writes it at stage 9 and compares releases at stages 6
  // and 8, and the allowance written at stage 15 is first used at stage 20.
  localparam int unsigned AHEAD_FROM_WRITE = 2 + REG_VERDICT_LEAD;
  localparam int unsigned AHEAD_8 = 2 + 3 + AHEAD_FROM_WRITE;
  localparam int unsigned ALLOW_AHEAD = 2 + 15 + 2 + REG_VERDICT_LEAD;

  // The sweep visits every group once in 2^19 cycles, half the required bound.
  localparam int unsigned SCRUB_TIMER_W = 19 - GROUP_AW;

  // FREE-RUNNING TIME
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_all_time <= '0;
    end else begin
      reg_all_time <= reg_all_time + 1'b1;
    end
  end

  // Time ahead is added over two stages, low half first, so each register is two cycles
  // behind the counter it adds to. The six- and five-cycle values are the eight-cycle one
  // delayed.
  logic      [  TIME_HALF_W:0] ahead_lo_s1;
  logic      [  TIME_HALF_W:0] allow_ahead_lo_s1;
  logic      [TIME_HALF_W-1:0] time_hi_s1;
  okn_time_t                   time_ahead_8;
  okn_time_t                   time_ahead_7;
  okn_time_t                   time_ahead_6;
  okn_time_t                   time_ahead_5;
  okn_time_t                   allow_ahead_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_lo_s1       <= '0;
      allow_ahead_lo_s1 <= '0;
      time_hi_s1        <= '0;
      time_ahead_8      <= '0;
      time_ahead_7      <= '0;
      time_ahead_6      <= '0;
      time_ahead_5      <= '0;
      allow_ahead_s2    <= '0;
    end else begin
      ahead_lo_s1 <= {1'b0, reg_all_time[TIME_HALF_W-1:0]} + (TIME_HALF_W + 1)'(AHEAD_8);
      allow_ahead_lo_s1 <= {1'b0, reg_all_time[TIME_HALF_W-1:0]} + (TIME_HALF_W + 1)'(ALLOW_AHEAD);
      time_hi_s1 <= reg_all_time[TIME_W-1:TIME_HALF_W];
      time_ahead_8 <= {
        time_hi_s1 + TIME_HALF_W'(ahead_lo_s1[TIME_HALF_W]), ahead_lo_s1[TIME_HALF_W-1:0]
      };
      time_ahead_7 <= time_ahead_8;
      time_ahead_6 <= time_ahead_7;
      time_ahead_5 <= time_ahead_6;
      allow_ahead_s2 <= {
        time_hi_s1 + TIME_HALF_W'(allow_ahead_lo_s1[TIME_HALF_W]),
        allow_ahead_lo_s1[TIME_HALF_W-1:0]
      };
    end
  end

  // REQUESTS PER GROUP
  logic [ NUM_GROUPS-1:0] cfg_pending_q;
  logic [ NUM_GROUPS-1:0] refresh_pending_q;
  logic [ NUM_GROUPS-1:0] in_flight_q;
  logic [ NUM_GROUPS-1:0] admit_busy_q;  // admission not yet in the verdict
  logic [ NUM_GROUPS-1:0] cfg_hold_q;  // parameter write not yet in the verdict
  logic [ NUM_GROUPS-1:0] state_valid_q;
  logic [ NUM_GROUPS-1:0] param_valid_q                                         [NUM_PARAMS];
  logic [CHG_COUNT_W-1:0] charge_count_q                                        [NUM_GROUPS];
  logic [CHG_UNITS_W-1:0] charge_units_q                                        [NUM_GROUPS];

  logic [ NUM_GROUPS-1:0] admit_arrive;
  logic [ NUM_GROUPS-1:0] charge_arrive;
  logic [ NUM_GROUPS-1:0] cfg_arrive;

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
  // An admission issues in its own cycle. Otherwise the background group picked in the cycle
  // before issues if it is still ready.
  logic [NUM_GROUPS-1:0] ready;
  logic                  pick_valid_q;
  logic [  GROUP_AW-1:0] pick_group_q;
  logic [NUM_GROUPS-1:0] pick_onehot_q;
  logic [NUM_GROUPS-1:0] pick_start_mask_q;  // groups at or above the rotating start
  logic                  background_fire;  // the held pick issues unless the clear is on
  logic                  admit_issue;
  logic                  background_issue;
  logic                  issue_valid;
  logic [  GROUP_AW-1:0] issue_group;
  logic [NUM_GROUPS-1:0] issue_onehot;
  logic [NUM_PARAMS-1:0] issue_param_valid;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      ready[g] = !in_flight_q[g] &&
          ((charge_count_q[g] != '0) || cfg_pending_q[g] || refresh_pending_q[g]);
    end
    background_fire = pick_valid_q && ((ready & pick_onehot_q) != '0) && !arb_reg_admit_valid;
    admit_issue = arb_reg_admit_valid && !ctrl_all_clear;
    background_issue = background_fire && !ctrl_all_clear;
    issue_valid = admit_issue || background_issue;
    issue_group = arb_reg_admit_valid ? GROUP_AW'(arb_reg_admit.group) : pick_group_q;
    for (int p = 0; p < NUM_PARAMS; p++) begin
      issue_param_valid[p] = param_valid_q[p][issue_group];
    end
  end

  // The one-hot leaves out the clear, which every user of it puts first, and the reduce of the
  // held pick's ready flag, which the AND with ready replaces bit by bit. This keeps both off the
  // pick path.
  assign issue_onehot = admit_arrive |
      (ready & pick_onehot_q & {NUM_GROUPS{pick_valid_q && !arb_reg_admit_valid}});

  // BACKGROUND PICK
  // Candidates at or above the start come ahead of all candidates, in one search over twice the
  // groups, built as a tree of pairs.
  localparam int unsigned PICK_W = GROUP_AW + 1;
  localparam int unsigned PICK_N = 2 ** PICK_W;

  logic [NUM_GROUPS-1:0] pick_ready;
  logic [    PICK_N-1:0] tree_found       [PICK_W+1];
  logic [    PICK_W-1:0] tree_index       [PICK_W+1] [PICK_N];
  logic                  pick_found;
  logic [  GROUP_AW-1:0] pick_next;
  logic [NUM_GROUPS-1:0] pick_next_onehot;
  logic [NUM_GROUPS-1:0] start_mask_next;

  assign pick_ready = ready & ~issue_onehot;

  always_comb begin
    for (int level = 0; level <= PICK_W; level++) begin
      tree_found[level] = '0;
      for (int node = 0; node < PICK_N; node++) begin
        tree_index[level][node] = '0;
      end
    end
    tree_found[0] = PICK_N'({pick_ready, pick_ready & pick_start_mask_q});

    for (int level = 1; level <= PICK_W; level++) begin
      for (int node = 0; node < (PICK_N >> level); node++) begin
        tree_found[level][node] = tree_found[level-1][2*node] || tree_found[level-1][2*node+1];
        if (tree_found[level-1][2*node]) begin
          tree_index[level][node] = tree_index[level-1][2*node];
        end else begin
          tree_index[level][node] = tree_index[level-1][2*node+1] | (PICK_W'(1) << (level - 1));
        end
      end
    end

    pick_found = (pick_ready != '0);
    pick_next = GROUP_AW'(tree_index[PICK_W][0]);
    pick_next_onehot = '0;
    pick_next_onehot[pick_next] = 1'b1;
  end

  // After group NUM_GROUPS - 1 the mask is empty, and the search takes the lowest candidate.
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      start_mask_next[g] = (GROUP_AW'(g) > pick_group_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q      <= 1'b0;
      pick_group_q      <= '0;
      pick_onehot_q     <= NUM_GROUPS'(1);
      pick_start_mask_q <= '1;
    end else begin
      pick_valid_q  <= pick_found && !ctrl_all_clear;
      pick_group_q  <= pick_next;
      pick_onehot_q <= pick_next_onehot;
      if (background_issue) begin
        pick_start_mask_q <= start_mask_next;
      end
    end
  end

  // The sums are read for the admission's group and for the held pick alike, and the admission
  // valid picks one, which keeps it off the select of the wide read mux.
  logic [CHG_COUNT_W-1:0] issue_charge_count;
  logic [CHG_UNITS_W-1:0] issue_charge_units;

  assign issue_charge_count = arb_reg_admit_valid ? charge_count_q[GROUP_AW'(arb_reg_admit.group)] :
      charge_count_q[pick_group_q];
  assign issue_charge_units = arb_reg_admit_valid ? charge_units_q[GROUP_AW'(arb_reg_admit.group)] :
      charge_units_q[pick_group_q];

  // UPDATE PIPELINE
  logic                        cfg_written_valid;
  logic       [  GROUP_AW-1:0] cfg_written_group;
  logic       [NUM_PARAMS-1:0] cfg_written_param;
  logic                        cancel_valid;
  logic       [  GROUP_AW-1:0] cancel_group;
  logic                        cancel_refresh_cfg;
  logic                        cancel_refresh_sweep;
  logic                        state_write_valid;
  logic       [  GROUP_AW-1:0] state_write_group;
  logic                        verdict_valid;
  logic       [  GROUP_AW-1:0] verdict_group;
  okn_time_t                   verdict_release;
  logic                        verdict_open;
  logic                        verdict_blocked;
  logic                        allow_valid;
  logic       [  GROUP_AW-1:0] allow_group;
  admit_cnt_t                  allow;
  // The bound checker reads these.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        admit_checked;
  logic                        admit_conform;
  logic                        admit_cancelled;
  /* verilator lint_on UNUSEDSIGNAL */

  okn_regulator_pipe #(
      .NUM_GROUPS (NUM_GROUPS),
      .CHG_COUNT_W(CHG_COUNT_W),
      .CHG_UNITS_W(CHG_UNITS_W)
  ) u_pipe (
      .clk                 (clk),
      .rst_n               (rst_n),
      .flush               (ctrl_all_clear),
      .cfg_valid           (mbx_reg_cfg_valid),
      .cfg                 (mbx_reg_cfg),
      .cfg_written_valid   (cfg_written_valid),
      .cfg_written_group   (cfg_written_group),
      .cfg_written_param   (cfg_written_param),
      .issue_valid         (issue_valid),
      .issue_admit         (admit_issue),
      .issue_group         (issue_group),
      .issue_admit_count   (admit_issue ? arb_reg_admit.count : '0),
      .issue_charge_count  (issue_charge_count),
      .issue_charge_units  (issue_charge_units),
      .issue_refresh_cfg   (!admit_issue && cfg_pending_q[issue_group]),
      .issue_refresh_sweep (!admit_issue && refresh_pending_q[issue_group]),
      .issue_time          (reg_all_time),
      .issue_allow_time    (allow_ahead_s2),
      .issue_state_valid   (state_valid_q[issue_group]),
      .issue_param_valid   (issue_param_valid),
      .time_ahead_8        (time_ahead_8),
      .time_ahead_6        (time_ahead_6),
      .cancel_valid        (cancel_valid),
      .cancel_group        (cancel_group),
      .cancel_refresh_cfg  (cancel_refresh_cfg),
      .cancel_refresh_sweep(cancel_refresh_sweep),
      .state_write_valid   (state_write_valid),
      .state_write_group   (state_write_group),
      .verdict_valid       (verdict_valid),
      .verdict_group       (verdict_group),
      .verdict_release     (verdict_release),
      .verdict_open        (verdict_open),
      .verdict_blocked     (verdict_blocked),
      .allow_valid         (allow_valid),
      .allow_group         (allow_group),
      .allow               (allow),
      .admit_checked       (admit_checked),
      .admit_conform       (admit_conform),
      .admit_cancelled     (admit_cancelled)
  );

  // The refresh flags of a cancelled operation are raised a cycle later, which is early
  // enough because the admission that cancelled it keeps the group in flight.
  logic                cancel_q;
  logic [GROUP_AW-1:0] cancel_group_q;
  logic                cancel_refresh_cfg_q;
  logic                cancel_refresh_sweep_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_q <= 1'b0;
    end else begin
      cancel_q <= cancel_valid && !ctrl_all_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (cancel_valid) begin
      cancel_group_q         <= cancel_group;
      cancel_refresh_cfg_q   <= cancel_refresh_cfg;
      cancel_refresh_sweep_q <= cancel_refresh_sweep;
    end
  end

  logic [NUM_GROUPS-1:0] verdict_onehot;
  logic [NUM_GROUPS-1:0] allow_onehot;

  always_comb begin
    verdict_onehot = '0;
    allow_onehot   = '0;
    if (verdict_valid && !ctrl_all_clear) verdict_onehot[verdict_group] = 1'b1;
    if (allow_valid && !ctrl_all_clear) allow_onehot[allow_group] = 1'b1;
  end

  // GROUP REQUEST FLAGS
  // Sets come after clears, so an arrival in the cycle of a verdict write wins.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_pending_q     <= '0;
      refresh_pending_q <= '0;
      in_flight_q       <= '0;
      admit_busy_q      <= '0;
      cfg_hold_q        <= '0;
      state_valid_q     <= '0;
    end else if (ctrl_all_clear) begin
      // every group is refreshed from its kept parameters and a fresh state
      cfg_pending_q     <= '1;
      refresh_pending_q <= '0;
      in_flight_q       <= '0;
      admit_busy_q      <= '0;
      cfg_hold_q        <= '1;
      state_valid_q     <= '0;
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (verdict_onehot[g]) begin
          in_flight_q[g]  <= 1'b0;
          admit_busy_q[g] <= 1'b0;
          if (!cfg_pending_q[g] && !cfg_arrive[g] &&
              !(cfg_written_valid && (cfg_written_group == GROUP_AW'(g)))) begin
            cfg_hold_q[g] <= 1'b0;
          end
        end
        if (issue_onehot[g]) begin
          in_flight_q[g] <= 1'b1;
          if (background_issue) begin
            cfg_pending_q[g]     <= 1'b0;
            refresh_pending_q[g] <= 1'b0;
          end
        end
        if (cancel_q && (cancel_group_q == GROUP_AW'(g))) begin
          if (cancel_refresh_cfg_q) cfg_pending_q[g] <= 1'b1;
          if (cancel_refresh_sweep_q) refresh_pending_q[g] <= 1'b1;
        end
        if (scrub_tick && (scrub_group_q == GROUP_AW'(g))) begin
          refresh_pending_q[g] <= 1'b1;
        end
        if (admit_arrive[g]) begin
          admit_busy_q[g] <= 1'b1;
        end
        if (cfg_arrive[g]) begin
          cfg_hold_q[g] <= 1'b1;
        end
        if (cfg_written_valid && (cfg_written_group == GROUP_AW'(g))) begin
          cfg_pending_q[g] <= 1'b1;
        end
        if (state_write_valid && (state_write_group == GROUP_AW'(g))) begin
          state_valid_q[g] <= 1'b1;
        end
      end
    end
  end

  // A parameter reads as valid once the RAM holds it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PARAMS; p++) begin
        param_valid_q[p] <= '0;
      end
    end else if (cfg_written_valid) begin
      for (int p = 0; p < NUM_PARAMS; p++) begin
        if (cfg_written_param[p]) param_valid_q[p][cfg_written_group] <= 1'b1;
      end
    end
  end

  // charges summed until their group issues, by an admission or in the background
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
          charge_count_q[g] <= (issue_onehot[g] ? '0 : charge_count_q[g]) +
              CHG_COUNT_W'(charge_arrive[g]);
          charge_units_q[g] <= (issue_onehot[g] ? '0 : charge_units_q[g]) +
              (charge_arrive[g] ? CHG_UNITS_W'(charge_units_in) : '0);
        end
      end
    end
  end

  // VERDICT FLOPS
  // The open bit is written with each verdict and afterwards set in the cycle the counter
  // five cycles ahead equals the release. The write has priority, because the equality test
  // still sees the old release in that cycle.
  okn_time_t                   release_q   [NUM_GROUPS];
  logic       [NUM_GROUPS-1:0] blocked_q;
  logic       [NUM_GROUPS-1:0] open_q;
  admit_cnt_t                  allow_q     [NUM_GROUPS];
  logic       [NUM_GROUPS-1:0] release_hit;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      release_hit[g] = (release_q[g] == time_ahead_5) && !blocked_q[g];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocked_q <= '0;
      open_q    <= '1;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        release_q[g] <= '0;
        allow_q[g]   <= admit_cnt_t'(MAX_FETCH_ENTRIES);
      end
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (allow_onehot[g]) begin
          allow_q[g] <= allow;
        end
        if (verdict_onehot[g]) begin
          release_q[g] <= verdict_release;
          blocked_q[g] <= verdict_blocked;
          open_q[g]    <= verdict_open;
          allow_q[g]   <= admit_cnt_t'(1);
        end else if (release_hit[g]) begin
          open_q[g] <= 1'b1;
        end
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
