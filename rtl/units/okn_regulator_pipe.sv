// Regulator update pipeline: parameter and state RAMs, TAT updates and state write-back.
module okn_regulator_pipe
  import okn_pkg::*;
#(
    parameter  int unsigned NUM_GROUPS  = 64,
    parameter  int unsigned CHG_COUNT_W = 11,
    parameter  int unsigned CHG_UNITS_W = 22,
    localparam int unsigned GROUP_AW    = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1,
    localparam int unsigned NUM_PARAMS  = 6
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // PARAMETER WRITES
    input  logic                        cfg_valid,
    input  group_cfg_t                  cfg,
    output logic                        cfg_written_valid,  // RAM holds the value from next cycle
    output logic       [  GROUP_AW-1:0] cfg_written_group,
    output logic       [NUM_PARAMS-1:0] cfg_written_param,

    // OPERATION
    input logic                         issue_valid,
    input logic                         issue_admit,
    input logic       [   GROUP_AW-1:0] issue_group,
    input admit_cnt_t                   issue_admit_count,
    input logic       [CHG_COUNT_W-1:0] issue_charge_count,
    input logic       [CHG_UNITS_W-1:0] issue_charge_units,
    input logic                         issue_refresh_cfg,
    input logic                         issue_refresh_sweep,
    input okn_time_t                    issue_time,
    input okn_time_t                    issue_allow_time,     // when the allowance is used
    input logic                         issue_state_valid,
    input logic       [ NUM_PARAMS-1:0] issue_param_valid,
    input okn_time_t                    time_ahead_8,
    input okn_time_t                    time_ahead_6,

    // CANCELLED BACKGROUND OPERATION
    output logic                cancel_valid,
    output logic [GROUP_AW-1:0] cancel_group,
    output logic                cancel_refresh_cfg,
    output logic                cancel_refresh_sweep,

    // STATE WRITE-BACK
    output logic                state_write_valid,
    output logic [GROUP_AW-1:0] state_write_group,

    // VERDICT AND ALLOWANCE
    output logic                      verdict_valid,
    output logic       [GROUP_AW-1:0] verdict_group,
    output okn_time_t                 verdict_release,
    output logic                      verdict_open,
    output logic                      verdict_blocked,
    output logic                      allow_valid,
    output logic       [GROUP_AW-1:0] allow_group,
    output admit_cnt_t                allow,

    // CHECKS
    output logic admit_checked,
    output logic admit_conform,
    output logic admit_cancelled
);

  localparam int unsigned TAT_W = TIME_W + RATE_FRAC_W;
  localparam int unsigned UNCH_W = 12;  // admitted commands not charged yet
  localparam int unsigned MDTS_SHIFT = $clog2(MDTS_UNITS);
  localparam int unsigned RESERVE_W = CHG_UNITS_W > (UNCH_W + MDTS_SHIFT) ?
      CHG_UNITS_W + 1 : UNCH_W + MDTS_SHIFT + 1;
  localparam int unsigned SIDE_STAGES = 4;  // stages 3 to 6
  localparam int unsigned MATCH_STAGES = 6;
  localparam logic [UNCH_W-1:0] UNCH_MAX = '1;

  typedef logic [TAT_W-1:0] tat_t;
  typedef logic [RATE_W-1:0] rate_t;
  typedef logic [NUM_PARAMS-1:0][RATE_W-1:0] param_word_t;

  typedef struct packed {
    tat_t              tat_p;
    tat_t              tat_s;
    tat_t              tat_b;
    logic [UNCH_W-1:0] uncharged;
  } group_state_t;

  typedef struct packed {
    rate_t t_p;
    rate_t tau_p;
    rate_t t_s;
    rate_t tau_s;
    rate_t t_b;
    rate_t tau_b;
  } verdict_param_t;

  // carried alongside the GCRA instances
  typedef struct packed {
    logic [GROUP_AW-1:0]    group;
    logic                   admit;
    logic                   cancel;
    logic [CHG_COUNT_W-1:0] charge_count;
    logic [CHG_UNITS_W-1:0] charge_units;
    logic                   refresh_cfg;
    logic                   refresh_sweep;
    logic [UNCH_W-1:0]      uncharged;
    logic                   on_p;
    logic                   on_s;
    logic                   on_b;
    verdict_param_t         param;
    tat_t                   allow_time;
  } side_t;

  function automatic logic hits(logic [GROUP_AW-1:0] group);
    return issue_valid && (issue_group == group);
  endfunction

  // PARAMETER RAM
  // One word per group, kept twice. A parameter write reads the second copy, merges the new
  // value a cycle later and writes both, so it never takes the pipeline's read port.
  param_word_t                  param_rd;
  param_word_t                  param_copy_rd;
  logic                         cfg_valid_s1;
  logic        [  GROUP_AW-1:0] cfg_group_s1;
  logic        [NUM_PARAMS-1:0] cfg_param_s1;
  rate_t                        cfg_value_s1;
  logic                         written_q;
  logic        [  GROUP_AW-1:0] written_group_q;
  param_word_t                  written_word_q;
  param_word_t                  merged_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_valid_s1 <= 1'b0;
      written_q    <= 1'b0;
    end else begin
      cfg_valid_s1 <= cfg_valid && (32'(cfg.param) < NUM_PARAMS);
      written_q    <= cfg_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (cfg_valid) begin
      cfg_group_s1 <= GROUP_AW'(cfg.group);
      cfg_param_s1 <= NUM_PARAMS'(1) << cfg.param;
      cfg_value_s1 <= cfg.value;
    end
    if (cfg_valid_s1) begin
      written_group_q <= cfg_group_s1;
      written_word_q  <= merged_word;
    end
  end

  // a write to the same group in the previous cycle is not in the RAM data yet
  always_comb begin
    merged_word = (written_q && (written_group_q == cfg_group_s1)) ? written_word_q : param_copy_rd;
    for (int p = 0; p < NUM_PARAMS; p++) begin
      if (cfg_param_s1[p]) merged_word[p] = cfg_value_s1;
    end
  end

  okn_ram_1r1w #(
      .WIDTH(NUM_PARAMS * RATE_W),
      .DEPTH(NUM_GROUPS)
  ) u_param (
      .clk    (clk),
      .wr_en  (cfg_valid_s1),
      .wr_addr(cfg_group_s1),
      .wr_data(merged_word),
      .rd_en  (issue_valid),
      .rd_addr(issue_group),
      .rd_data(param_rd)
  );

  okn_ram_1r1w #(
      .WIDTH(NUM_PARAMS * RATE_W),
      .DEPTH(NUM_GROUPS)
  ) u_param_copy (
      .clk    (clk),
      .wr_en  (cfg_valid_s1),
      .wr_addr(cfg_group_s1),
      .wr_data(merged_word),
      .rd_en  (cfg_valid),
      .rd_addr(GROUP_AW'(cfg.group)),
      .rd_data(param_copy_rd)
  );

  assign cfg_written_valid = cfg_valid_s1;
  assign cfg_written_group = cfg_group_s1;
  assign cfg_written_param = cfg_param_s1;

  // STATE RAM
  logic         state_wr_en;
  group_state_t state_wr_data;
  group_state_t state_rd_data;
  logic         valid_s6;
  // The charge fields of stage 6 are read through the match array.
  /* verilator lint_off UNUSEDSIGNAL */
  side_t        side_s6;
  /* verilator lint_on UNUSEDSIGNAL */

  okn_ram_1r1w #(
      .WIDTH($bits(group_state_t)),
      .DEPTH(NUM_GROUPS)
  ) u_state (
      .clk    (clk),
      .wr_en  (state_wr_en),
      .wr_addr(side_s6.group),
      .wr_data(state_wr_data),
      .rd_en  (issue_valid),
      .rd_addr(issue_group),
      .rd_data(state_rd_data)
  );

  // CANCELLED OPERATION
  // An admission cancels a background operation of its group at stage 6 or earlier and takes
  // over its charges, because it read the state from before them.
  logic                     valid_s1;
  side_t                    side_s1;
  logic                     valid_s2;
  side_t                    side_s2;
  side_t                    side_s3      [ SIDE_STAGES];
  logic  [ SIDE_STAGES-1:0] side_valid_q;
  logic  [MATCH_STAGES-1:0] match;
  side_t                    match_side   [MATCH_STAGES];
  logic  [MATCH_STAGES-1:0] match_valid;
  logic  [ CHG_COUNT_W-1:0] taken_count;
  logic  [ CHG_UNITS_W-1:0] taken_units;
  logic                     taken_cfg;
  logic                     taken_sweep;

  always_comb begin
    match_side[0]  = side_s1;
    match_valid[0] = valid_s1;
    match_side[1]  = side_s2;
    match_valid[1] = valid_s2;
    for (int k = 0; k < SIDE_STAGES; k++) begin
      match_side[2+k]  = side_s3[k];
      match_valid[2+k] = side_valid_q[k];
    end
    taken_count = '0;
    taken_units = '0;
    taken_cfg   = 1'b0;
    taken_sweep = 1'b0;
    for (int k = 0; k < MATCH_STAGES; k++) begin
      match[k] = issue_valid && issue_admit && match_valid[k] && !match_side[k].admit &&
          !match_side[k].cancel && (match_side[k].group == issue_group);
      if (match[k]) begin
        taken_count = taken_count | match_side[k].charge_count;
        taken_units = taken_units | match_side[k].charge_units;
        taken_cfg   = taken_cfg | match_side[k].refresh_cfg;
        taken_sweep = taken_sweep | match_side[k].refresh_sweep;
      end
    end
  end

  assign cancel_valid = (match != '0);
  assign cancel_group = issue_group;
  assign cancel_refresh_cfg = taken_cfg;
  assign cancel_refresh_sweep = taken_sweep;

  // STAGE 1: RAM DATA
  okn_time_t                    time_s1;
  okn_time_t                    allow_time_s1;
  admit_cnt_t                   admit_count_s1;
  logic       [CHG_COUNT_W-1:0] taken_count_s1;
  logic       [CHG_UNITS_W-1:0] taken_units_s1;
  logic                         state_valid_s1;
  logic       [ NUM_PARAMS-1:0] param_valid_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= issue_valid && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      side_s1               <= '0;
      side_s1.group         <= issue_group;
      side_s1.admit         <= issue_admit;
      side_s1.cancel        <= 1'b0;
      side_s1.charge_count  <= issue_charge_count;
      side_s1.charge_units  <= issue_charge_units;
      side_s1.refresh_cfg   <= issue_refresh_cfg;
      side_s1.refresh_sweep <= issue_refresh_sweep;
      time_s1               <= issue_time;
      allow_time_s1         <= issue_allow_time;
      admit_count_s1        <= issue_admit_count;
      taken_count_s1        <= taken_count;
      taken_units_s1        <= taken_units;
      state_valid_s1        <= issue_state_valid;
      param_valid_s1        <= issue_param_valid;
    end
  end

  // Parameters never written since rst_n read as zero, and a group whose state was cleared
  // starts with every TAT at the time of its operation.
  rate_t                          param_s1          [NUM_PARAMS];
  group_state_t                   state_s1;
  tat_t                           now_s1;
  logic         [CHG_COUNT_W-1:0] charge_count_s1;
  logic         [CHG_UNITS_W-1:0] charge_units_s1;
  logic         [     UNCH_W+1:0] uncharged_sum_s1;
  logic         [     UNCH_W-1:0] uncharged_next_s1;

  // The charges held for a group and those taken from its cancelled operation are of
  // different commands that were all uncharged at one time, so their sum fits the same width.
  assign now_s1 = {time_s1, RATE_FRAC_W'(0)};
  assign charge_count_s1 = side_s1.charge_count + taken_count_s1;
  assign charge_units_s1 = side_s1.charge_units + taken_units_s1;

  always_comb begin
    for (int p = 0; p < NUM_PARAMS; p++) begin
      param_s1[p] = param_valid_s1[p] ? param_rd[p] : '0;
    end
    state_s1 = state_rd_data;
    if (!state_valid_s1) begin
      state_s1.tat_p     = now_s1;
      state_s1.tat_s     = now_s1;
      state_s1.tat_b     = now_s1;
      state_s1.uncharged = '0;
    end
    uncharged_sum_s1 = (UNCH_W + 2)'(state_s1.uncharged) + (UNCH_W + 2)'(admit_count_s1) -
                       (UNCH_W + 2)'(charge_count_s1);
    if (uncharged_sum_s1[UNCH_W+1]) begin
      uncharged_next_s1 = '0;
    end else if (uncharged_sum_s1[UNCH_W]) begin
      uncharged_next_s1 = UNCH_MAX;
    end else begin
      uncharged_next_s1 = uncharged_sum_s1[UNCH_W-1:0];
    end
  end

  // GCRA UPDATES
  // Every operation applies TAT = max(TAT, t) + n * T to all three contracts. With n = 0
  // that only lifts a TAT left behind the counter, which changes no verdict.
  // The sideband valid chain, which the flush clears, stands for these.
  /* verilator lint_off UNUSEDSIGNAL */
  logic gcra_valid_p;
  logic gcra_valid_s;
  logic gcra_valid_b;
  logic gcra_valid_r;
  logic conform_b_unused;
  logic conform_r_unused;
  okn_time_t release_b_tat_unused;
  logic clamped_p_unused;
  logic clamped_s_unused;
  logic clamped_b_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  logic conform_p;
  logic conform_s;
  tat_t tat_p_s6;
  tat_t tat_s_s6;
  tat_t tat_b_s6;
  okn_time_t release_p_s6;
  okn_time_t release_s_s6;
  okn_time_t release_b_s8;
  tat_t reserve_tat_s8;
  logic reserve_clamped_s8;

  okn_gcra #(
      .COUNT_W(ADMIT_W)
  ) u_gcra_peak (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (valid_s1),
      .in_tat      (state_s1.tat_p),
      .in_time     (now_s1),
      .in_increment(param_s1[GP_T_PEAK]),
      .in_limit    (param_s1[GP_TAU_PEAK]),
      .in_count    (admit_count_s1),
      .in_police   (1'b0),
      .out_valid   (gcra_valid_p),
      .out_conform (conform_p),
      .out_tat     (tat_p_s6),
      .out_release (release_p_s6),
      .out_clamped (clamped_p_unused)
  );

  okn_gcra #(
      .COUNT_W(ADMIT_W)
  ) u_gcra_sust (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (valid_s1),
      .in_tat      (state_s1.tat_s),
      .in_time     (now_s1),
      .in_increment(param_s1[GP_T_SUST]),
      .in_limit    (param_s1[GP_TAU_SUST]),
      .in_count    (admit_count_s1),
      .in_police   (1'b0),
      .out_valid   (gcra_valid_s),
      .out_conform (conform_s),
      .out_tat     (tat_s_s6),
      .out_release (release_s_s6),
      .out_clamped (clamped_s_unused)
  );

  okn_gcra #(
      .COUNT_W(CHG_UNITS_W)
  ) u_gcra_byte (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (valid_s1),
      .in_tat      (state_s1.tat_b),
      .in_time     (now_s1),
      .in_increment(param_s1[GP_T_BYTE]),
      .in_limit    (param_s1[GP_TAU_BYTE]),
      .in_count    (charge_units_s1),
      .in_police   (1'b0),
      .out_valid   (gcra_valid_b),
      .out_conform (conform_b_unused),
      .out_tat     (tat_b_s6),
      .out_release (release_b_tat_unused),
      .out_clamped (clamped_b_unused)
  );

  // STAGES 2 AND 3: BYTE RELEASE
  // The byte release counts a maximum transfer for every uncharged command on top of the
  // charged units. Its count, units + 2048 u, is added in stage 2, and its GCRA starts in
  // stage 3, because the add and the carry-save rows of 24 partial products do not fit in
  // one cycle.
  tat_t                    tat_b_s2;
  tat_t                    now_s2;
  rate_t                   t_b_s2;
  logic  [CHG_UNITS_W-1:0] charge_units_s2;
  tat_t                    tat_b_s3;
  tat_t                    now_s3;
  rate_t                   t_b_s3;
  rate_t                   tau_b_s3;
  logic  [  RESERVE_W-1:0] reserve_count_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1 && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      side_s2 <= side_s1;
      side_s2.cancel <= side_s1.cancel || hits(side_s1.group);
      side_s2.uncharged <= uncharged_next_s1;
      side_s2.on_p <= (param_s1[GP_T_PEAK] != '0);
      side_s2.on_s <= (param_s1[GP_T_SUST] != '0);
      side_s2.on_b <= (param_s1[GP_T_BYTE] != '0);
      side_s2.param.t_p <= param_s1[GP_T_PEAK];
      side_s2.param.tau_p <= param_s1[GP_TAU_PEAK];
      side_s2.param.t_s <= param_s1[GP_T_SUST];
      side_s2.param.tau_s <= param_s1[GP_TAU_SUST];
      side_s2.param.t_b <= param_s1[GP_T_BYTE];
      side_s2.param.tau_b <= param_s1[GP_TAU_BYTE];
      side_s2.allow_time <= {allow_time_s1, RATE_FRAC_W'(0)};
      tat_b_s2 <= state_s1.tat_b;
      now_s2 <= now_s1;
      t_b_s2 <= param_s1[GP_T_BYTE];
      charge_units_s2 <= charge_units_s1;
    end
    if (valid_s2) begin
      tat_b_s3 <= tat_b_s2;
      now_s3 <= now_s2;
      t_b_s3 <= t_b_s2;
      tau_b_s3 <= side_s2.param.tau_b;
      reserve_count_s3 <= RESERVE_W'(charge_units_s2) +
          (RESERVE_W'(side_s2.uncharged) << MDTS_SHIFT);
    end
  end

  // A reservation clamped at the lead bound blocks the byte contract.
  okn_gcra #(
      .COUNT_W(RESERVE_W)
  ) u_gcra_reserve (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (side_valid_q[0]),
      .in_tat      (tat_b_s3),
      .in_time     (now_s3),
      .in_increment(t_b_s3),
      .in_limit    (tau_b_s3),
      .in_count    (reserve_count_s3),
      .in_police   (1'b0),
      .out_valid   (gcra_valid_r),
      .out_conform (conform_r_unused),
      .out_tat     (reserve_tat_s8),
      .out_release (release_b_s8),
      .out_clamped (reserve_clamped_s8)
  );

  // SIDEBAND, STAGES 3 TO 6
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_valid_q <= '0;
    end else if (flush) begin
      side_valid_q <= '0;
    end else begin
      side_valid_q <= {side_valid_q[SIDE_STAGES-2:0], valid_s2};
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      side_s3[0] <= side_s2;
      side_s3[0].cancel <= side_s2.cancel || hits(side_s2.group);
    end
    for (int k = 1; k < SIDE_STAGES; k++) begin
      if (side_valid_q[k-1]) begin
        side_s3[k] <= side_s3[k-1];
        side_s3[k].cancel <= side_s3[k-1].cancel || hits(side_s3[k-1].group);
      end
    end
  end

  // STAGE 6: STATE WRITE-BACK
  // An issue of the same group in this cycle read the old word, so it cancels the write too.
  logic killed_s6;

  assign valid_s6 = side_valid_q[SIDE_STAGES-1];
  assign side_s6 = side_s3[SIDE_STAGES-1];
  assign killed_s6 = side_s6.cancel || hits(side_s6.group);

  assign state_wr_en = valid_s6 && !killed_s6;
  assign state_wr_data.tat_p = tat_p_s6;
  assign state_wr_data.tat_s = tat_s_s6;
  assign state_wr_data.tat_b = tat_b_s6;
  assign state_wr_data.uncharged = side_s6.uncharged;
  // A cancelled operation still marks its group's state as written. No operation can read the
  // group before the admission that cancelled it writes the word, and the flag then stays off
  // the path from the admission port.
  assign state_write_valid = valid_s6;
  assign state_write_group = side_s6.group;

  assign admit_checked = valid_s6 && side_s6.admit;
  assign admit_conform = (conform_p || !side_s6.on_p) && (conform_s || !side_s6.on_s);
  assign admit_cancelled = valid_s6 && side_s6.admit && killed_s6;

  // STAGES 6 TO 15
  okn_regulator_verdict #(
      .NUM_GROUPS(NUM_GROUPS)
  ) u_verdict (
      .clk               (clk),
      .rst_n             (rst_n),
      .flush             (flush),
      .issue_valid       (issue_valid),
      .issue_admit       (issue_admit),
      .issue_group       (issue_group),
      .time_ahead_8      (time_ahead_8),
      .time_ahead_6      (time_ahead_6),
      .in_valid          (valid_s6),
      .in_cancel         (killed_s6),
      .in_group          (side_s6.group),
      .in_on_p           (side_s6.on_p),
      .in_on_s           (side_s6.on_s),
      .in_on_b           (side_s6.on_b),
      .in_tat_p          (tat_p_s6),
      .in_tat_s          (tat_s_s6),
      .in_tat_b          (tat_b_s6),
      .in_reserve_tat    (reserve_tat_s8),
      .in_reserve_clamped(reserve_clamped_s8),
      .in_release_p      (release_p_s6),
      .in_release_s      (release_s_s6),
      .in_release_b      (release_b_s8),
      .in_allow_time     (side_s6.allow_time),
      .in_t_p            (side_s6.param.t_p),
      .in_tau_p          (side_s6.param.tau_p),
      .in_t_s            (side_s6.param.t_s),
      .in_tau_s          (side_s6.param.tau_s),
      .in_t_b            (side_s6.param.t_b),
      .in_tau_b          (side_s6.param.tau_b),
      .verdict_valid     (verdict_valid),
      .verdict_group     (verdict_group),
      .verdict_release   (verdict_release),
      .verdict_open      (verdict_open),
      .verdict_blocked   (verdict_blocked),
      .allow_valid       (allow_valid),
      .allow_group       (allow_group),
      .allow             (allow)
  );

endmodule
