// Regulator update pipeline: one group operation per cycle, state read to verdict.
module okn_regulator_pipe
  import okn_pkg::*;
#(
    parameter  int unsigned NUM_GROUPS  = 64,
    parameter  int unsigned CHG_COUNT_W = 8,
    parameter  int unsigned CHG_UNITS_W = 16,
    localparam int unsigned GROUP_AW    = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1,
    localparam int unsigned NUM_PARAMS  = 6
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // PARAMETER WRITES
    input logic       cfg_valid,
    input group_cfg_t cfg,

    // OPERATION
    input logic                         issue_valid,
    input logic       [   GROUP_AW-1:0] issue_group,
    input admit_cnt_t                   issue_admit_count,   // 0 without an admission
    input okn_time_t                    issue_admit_time,
    input logic       [CHG_COUNT_W-1:0] issue_charge_count,
    input logic       [CHG_UNITS_W-1:0] issue_charge_units,
    input okn_time_t                    issue_time,
    input okn_time_t                    issue_allow_time,    // when the allowance is used
    input logic                         issue_state_valid,
    input logic       [ NUM_PARAMS-1:0] issue_param_valid,

    // STATE WRITE-BACK AND VERDICT
    output logic                      state_write_valid,
    output logic       [GROUP_AW-1:0] state_write_group,
    output logic                      result_valid,
    output logic       [GROUP_AW-1:0] result_group,
    output okn_time_t                 result_release,
    output logic                      result_release_frac,
    output logic                      result_blocked,
    output logic                      result_free,
    output admit_cnt_t                result_allow,
    output logic                      result_admit,
    output logic                      admit_checked,
    output logic                      admit_conform
);

  localparam int unsigned TAT_W = TIME_W + RATE_FRAC_W;
  localparam int unsigned UNCH_W = 12;  // admitted commands not charged yet
  localparam int unsigned GCRA_LATENCY = 5;
  localparam int unsigned MDTS_SHIFT = $clog2(MDTS_UNITS);
  localparam int unsigned STATE_W = 3 * TAT_W + UNCH_W;
  localparam logic [UNCH_W-1:0] UNCH_MAX = '1;

  typedef logic [TAT_W-1:0] tat_t;
  typedef logic [RATE_W-1:0] rate_t;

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
  } group_param_t;

  // carried alongside the GCRA instances
  typedef struct packed {
    logic [GROUP_AW-1:0] group;
    logic [UNCH_W-1:0]   uncharged;
    group_param_t        param;
    tat_t                allow_time;
    logic                admit;
  } side_t;


  // PARAMETER AND STATE RAMS
  rate_t        param_rd      [NUM_PARAMS];
  logic         state_wr_en;
  group_state_t state_wr_data;
  group_state_t state_rd_data;

  for (genvar p = 0; p < NUM_PARAMS; p++) begin : g_param_ram
    okn_ram_1r1w #(
        .WIDTH(RATE_W),
        .DEPTH(NUM_GROUPS)
    ) u_param (
        .clk    (clk),
        .wr_en  (cfg_valid && (cfg.param == group_param_e'(p))),
        .wr_addr(GROUP_AW'(cfg.group)),
        .wr_data(cfg.value),
        .rd_en  (issue_valid),
        .rd_addr(issue_group),
        .rd_data(param_rd[p])
    );
  end

  okn_ram_1r1w #(
      .WIDTH(STATE_W),
      .DEPTH(NUM_GROUPS)
  ) u_state (
      .clk    (clk),
      .wr_en  (state_wr_en),
      .wr_addr(state_write_group),
      .wr_data(state_wr_data),
      .rd_en  (issue_valid),
      .rd_addr(issue_group),
      .rd_data(state_rd_data)
  );

  // STAGE 1: RAM DATA
  logic                         valid_s1;
  logic       [   GROUP_AW-1:0] group_s1;
  admit_cnt_t                   admit_count_s1;
  okn_time_t                    admit_time_s1;
  logic       [CHG_COUNT_W-1:0] charge_count_s1;
  logic       [CHG_UNITS_W-1:0] charge_units_s1;
  okn_time_t                    time_s1;
  okn_time_t                    allow_time_s1;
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
      group_s1        <= issue_group;
      admit_count_s1  <= issue_admit_count;
      admit_time_s1   <= issue_admit_time;
      charge_count_s1 <= issue_charge_count;
      charge_units_s1 <= issue_charge_units;
      time_s1         <= issue_time;
      allow_time_s1   <= issue_allow_time;
      state_valid_s1  <= issue_state_valid;
      param_valid_s1  <= issue_param_valid;
    end
  end

  // Parameters never written since rst_n read as zero, and a group whose state was cleared
  // starts with every TAT at the time of its operation.
  group_param_t              param_s1;
  group_state_t              state_s1;
  tat_t                      now_s1;
  tat_t                      command_time_s1;
  logic         [UNCH_W+1:0] uncharged_sum_s1;
  logic         [UNCH_W-1:0] uncharged_next_s1;

  always_comb begin
    rate_t value[NUM_PARAMS];
    for (int p = 0; p < NUM_PARAMS; p++) begin
      value[p] = param_valid_s1[p] ? param_rd[p] : '0;
    end
    param_s1.t_p   = value[GP_T_PEAK];
    param_s1.tau_p = value[GP_TAU_PEAK];
    param_s1.t_s   = value[GP_T_SUST];
    param_s1.tau_s = value[GP_TAU_SUST];
    param_s1.t_b   = value[GP_T_BYTE];
    param_s1.tau_b = value[GP_TAU_BYTE];
  end

  assign now_s1 = {time_s1, RATE_FRAC_W'(0)};
  assign command_time_s1 = (admit_count_s1 != '0) ? {admit_time_s1, RATE_FRAC_W'(0)} : now_s1;

  always_comb begin
    state_s1 = state_rd_data;
    if (!state_valid_s1) begin
      state_s1.tat_p     = command_time_s1;
      state_s1.tat_s     = command_time_s1;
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

  // STAGE 2: GCRA INPUTS
  logic                         valid_s2;
  tat_t                         tat_p_s2;
  tat_t                         tat_s_s2;
  tat_t                         tat_b_s2;
  tat_t                         command_time_s2;
  tat_t                         now_s2;
  admit_cnt_t                   admit_count_s2;
  logic       [CHG_UNITS_W-1:0] charge_units_s2;
  side_t                        side_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1 && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      tat_p_s2           <= state_s1.tat_p;
      tat_s_s2           <= state_s1.tat_s;
      tat_b_s2           <= state_s1.tat_b;
      now_s2             <= now_s1;
      command_time_s2    <= command_time_s1;
      admit_count_s2     <= admit_count_s1;
      charge_units_s2    <= charge_units_s1;
      side_s2.group      <= group_s1;
      side_s2.uncharged  <= uncharged_next_s1;
      side_s2.param      <= param_s1;
      side_s2.allow_time <= {allow_time_s1, RATE_FRAC_W'(0)};
      side_s2.admit      <= (admit_count_s1 != '0);
    end
  end

  // GCRA UPDATES
  // Every operation applies TAT = max(TAT, t) + n * T to all three contracts. With n = 0
  // that only lifts a TAT left behind the counter, which changes no verdict.
  logic conform_p;
  logic conform_s;

  // The sideband valid chain, which the flush clears, stands for these.
  /* verilator lint_off UNUSEDSIGNAL */
  logic gcra_valid_p;
  logic gcra_valid_s;
  logic gcra_valid_b;
  logic gcra_valid_r;
  logic conform_b_unused;
  logic conform_r_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  tat_t tat_p_s7;
  tat_t tat_s_s7;
  tat_t tat_b_s7;
  tat_t reserve_units_s7;

  okn_gcra #(
      .COUNT_W(ADMIT_W)
  ) u_gcra_peak (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (valid_s2),
      .in_tat      (tat_p_s2),
      .in_time     (command_time_s2),
      .in_increment(side_s2.param.t_p),
      .in_limit    (side_s2.param.tau_p),
      .in_count    (admit_count_s2),
      .in_police   (1'b0),
      .out_valid   (gcra_valid_p),
      .out_conform (conform_p),
      .out_tat     (tat_p_s7)
  );

  okn_gcra #(
      .COUNT_W(ADMIT_W)
  ) u_gcra_sust (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (valid_s2),
      .in_tat      (tat_s_s2),
      .in_time     (command_time_s2),
      .in_increment(side_s2.param.t_s),
      .in_limit    (side_s2.param.tau_s),
      .in_count    (admit_count_s2),
      .in_police   (1'b0),
      .out_valid   (gcra_valid_s),
      .out_conform (conform_s),
      .out_tat     (tat_s_s7)
  );

  okn_gcra #(
      .COUNT_W(CHG_UNITS_W)
  ) u_gcra_byte (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (valid_s2),
      .in_tat      (tat_b_s2),
      .in_time     (now_s2),
      .in_increment(side_s2.param.t_b),
      .in_limit    (side_s2.param.tau_b),
      .in_count    (charge_units_s2),
      .in_police   (1'b0),
      .out_valid   (gcra_valid_b),
      .out_conform (conform_b_unused),
      .out_tat     (tat_b_s7)
  );

  // The reservation of one maximum transfer per uncharged command is u * T_b * 2048. The
  // GCRA primitive started from zero state gives u * T_b without a multiplier.
  okn_gcra #(
      .COUNT_W(UNCH_W)
  ) u_gcra_reserve (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (valid_s2),
      .in_tat      ('0),
      .in_time     ('0),
      .in_increment(side_s2.param.t_b),
      .in_limit    ('0),
      .in_count    (side_s2.uncharged),
      .in_police   (1'b0),
      .out_valid   (gcra_valid_r),
      .out_conform (conform_r_unused),
      .out_tat     (reserve_units_s7)
  );

  // sideband delay matched to the GCRA latency, element k is stage 3 + k
  side_t side_s3[GCRA_LATENCY];
  logic [GCRA_LATENCY-1:0] side_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_valid_q <= '0;
    end else if (flush) begin
      side_valid_q <= '0;
    end else begin
      side_valid_q <= {side_valid_q[GCRA_LATENCY-2:0], valid_s2};
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      side_s3[0] <= side_s2;
    end
    for (int k = 1; k < GCRA_LATENCY; k++) begin
      if (side_valid_q[k-1]) begin
        side_s3[k] <= side_s3[k-1];
      end
    end
  end

  // STAGE 7: STATE WRITE-BACK
  logic  valid_s7;
  side_t side_s7;
  tat_t  reserve_s7;

  assign valid_s7 = side_valid_q[GCRA_LATENCY-1];
  assign side_s7 = side_s3[GCRA_LATENCY-1];

  assign state_wr_en = valid_s7;
  assign state_write_valid = valid_s7;
  assign state_write_group = side_s7.group;
  assign state_wr_data.tat_p = tat_p_s7;
  assign state_wr_data.tat_s = tat_s_s7;
  assign state_wr_data.tat_b = tat_b_s7;
  assign state_wr_data.uncharged = side_s7.uncharged;

  assign admit_checked = valid_s7 && side_s7.admit;
  assign admit_conform = (conform_p || (side_s7.param.t_p == '0)) &&
                         (conform_s || (side_s7.param.t_s == '0));

  // a reservation beyond the 48-bit range saturates, which blocks the byte contract
  always_comb begin
    if (reserve_units_s7[TAT_W-1:TAT_W-MDTS_SHIFT] != '0) begin
      reserve_s7 = '1;
    end else begin
      reserve_s7 = reserve_units_s7 << MDTS_SHIFT;
    end
  end

  // STAGES 8 TO 18
  okn_regulator_verdict #(
      .NUM_GROUPS(NUM_GROUPS)
  ) u_verdict (
      .clk                (clk),
      .rst_n              (rst_n),
      .flush              (flush),
      .in_valid           (valid_s7),
      .in_group           (side_s7.group),
      .in_tat_p           (tat_p_s7),
      .in_tat_s           (tat_s_s7),
      .in_tat_b           (tat_b_s7),
      .in_reserve         (reserve_s7),
      .in_allow_time      (side_s7.allow_time),
      .in_t_p             (side_s7.param.t_p),
      .in_tau_p           (side_s7.param.tau_p),
      .in_t_s             (side_s7.param.t_s),
      .in_tau_s           (side_s7.param.tau_s),
      .in_t_b             (side_s7.param.t_b),
      .in_tau_b           (side_s7.param.tau_b),
      .in_admit           (side_s7.admit),
      .result_valid       (result_valid),
      .result_group       (result_group),
      .result_release     (result_release),
      .result_release_frac(result_release_frac),
      .result_blocked     (result_blocked),
      .result_free        (result_free),
      .result_allow       (result_allow),
      .result_admit       (result_admit)
  );

endmodule
