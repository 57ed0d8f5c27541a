// Regulator verdict stages: release time and allowance of a group from its updated TATs.
module okn_regulator_verdict
  import okn_pkg::*;
#(
    parameter  int unsigned NUM_GROUPS = 64,
    localparam int unsigned GROUP_AW   = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1,
    localparam int unsigned TAT_W      = TIME_W + RATE_FRAC_W
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // UPDATED GROUP
    input logic                in_valid,
    input logic [GROUP_AW-1:0] in_group,
    input logic [   TAT_W-1:0] in_tat_p,
    input logic [   TAT_W-1:0] in_tat_s,
    input logic [   TAT_W-1:0] in_tat_b,
    input logic [   TAT_W-1:0] in_reserve,     // a maximum transfer per uncharged command
    input logic [   TAT_W-1:0] in_allow_time,  // when the allowance is used
    input logic [  RATE_W-1:0] in_t_p,
    input logic [  RATE_W-1:0] in_tau_p,
    input logic [  RATE_W-1:0] in_t_s,
    input logic [  RATE_W-1:0] in_tau_s,
    input logic [  RATE_W-1:0] in_t_b,
    input logic [  RATE_W-1:0] in_tau_b,
    input logic                in_admit,

    // VERDICT
    output logic                      result_valid,
    output logic       [GROUP_AW-1:0] result_group,
    output okn_time_t                 result_release,
    output logic                      result_release_frac,
    output logic                      result_blocked,
    output logic                      result_free,
    output admit_cnt_t                result_allow,
    output logic                      result_admit
);

  localparam int unsigned HALF_W = TAT_W / 2;
  localparam int unsigned MDTS_SHIFT = $clog2(MDTS_UNITS);
  localparam int unsigned DIV_STEPS = 4;

  typedef logic [TAT_W-1:0] tat_t;
  typedef logic [RATE_W-1:0] rate_t;

  // per-contract view after the TAT update
  typedef struct packed {
    logic [GROUP_AW-1:0] group;
    rate_t               t_p;
    rate_t               t_s;
    rate_t               t_b;
    logic                free_p;
    logic                free_s;
    logic                free_b;
    logic                blocked;
    logic                admit;
  } verdict_side_t;

  // STAGES 8 AND 9: RELEASE TIMES OF THE COMMAND CONTRACTS AND THE BYTE SUM
  // R = TAT - tau for the command contracts. The byte contract adds the reservation first.
  // Allowances are taken at min(allow time, TAT), so time past TAT earns nothing.
  logic                       valid_s8;
  verdict_side_t              vside_s8;
  logic          [HALF_W-1:0] rel_p_lo_s8;
  logic          [HALF_W-1:0] rel_s_lo_s8;
  logic          [HALF_W-1:0] sum_b_lo_s8;
  logic                       rel_p_cy_s8;
  logic                       rel_s_cy_s8;
  logic                       sum_b_cy_s8;
  logic                       gap_p_cy_s8;
  logic                       gap_s_cy_s8;
  logic                       gap_b_cy_s8;
  tat_t                       tat_p_s8;
  tat_t                       tat_s_s8;
  tat_t                       tat_b_s8;
  logic          [HALF_W-1:0] reserve_hi_s8;
  tat_t                       allow_time_s8;
  rate_t                      tau_p_s8;
  rate_t                      tau_s_s8;
  rate_t                      tau_b_s8;

  verdict_side_t              vside_s7;

  always_comb begin
    vside_s7.group = in_group;
    vside_s7.t_p = in_t_p;
    vside_s7.t_s = in_t_s;
    vside_s7.t_b = in_t_b;
    vside_s7.free_p = (in_t_p == '0);
    vside_s7.free_s = (in_t_s == '0);
    vside_s7.free_b = (in_t_b == '0);
    vside_s7.blocked = (in_reserve[TAT_W-1:RATE_W] != '0) || (in_reserve[RATE_W-1:0] > in_tau_b);
    vside_s7.admit = in_admit;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s8 <= 1'b0;
    end else begin
      valid_s8 <= in_valid && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      vside_s8 <= vside_s7;
      {rel_p_cy_s8, rel_p_lo_s8} <= {1'b0, in_tat_p[HALF_W-1:0]} - {1'b0, in_tau_p[HALF_W-1:0]};
      {rel_s_cy_s8, rel_s_lo_s8} <= {1'b0, in_tat_s[HALF_W-1:0]} - {1'b0, in_tau_s[HALF_W-1:0]};
      {sum_b_cy_s8, sum_b_lo_s8} <= {1'b0, in_tat_b[HALF_W-1:0]} + {1'b0, in_reserve[HALF_W-1:0]};
      gap_p_cy_s8 <= in_tat_p[HALF_W-1:0] < in_allow_time[HALF_W-1:0];
      gap_s_cy_s8 <= in_tat_s[HALF_W-1:0] < in_allow_time[HALF_W-1:0];
      gap_b_cy_s8 <= in_tat_b[HALF_W-1:0] < in_allow_time[HALF_W-1:0];
      tat_p_s8 <= in_tat_p;
      tat_s_s8 <= in_tat_s;
      tat_b_s8 <= in_tat_b;
      reserve_hi_s8 <= in_reserve[TAT_W-1:HALF_W];
      allow_time_s8 <= in_allow_time;
      tau_p_s8 <= in_tau_p;
      tau_s_s8 <= in_tau_s;
      tau_b_s8 <= in_tau_b;
    end
  end

  logic          valid_s9;
  verdict_side_t vside_s9;
  tat_t          rel_p_s9;
  tat_t          rel_s_s9;
  tat_t          sum_b_s9;
  tat_t          eval_p_s9;
  tat_t          eval_s_s9;
  tat_t          eval_b_s9;
  rate_t         tau_b_s9;

  function automatic logic [HALF_W-1:0] high_diff(logic [HALF_W-1:0] a, logic [HALF_W-1:0] b,
                                                  logic borrow);
    return a - b - HALF_W'(borrow);
  endfunction

  // a < b modulo 2^48, from the upper halves and the borrow of the lower halves
  function automatic logic earlier(logic [HALF_W-1:0] a, logic [HALF_W-1:0] b, logic borrow);
    logic [HALF_W-1:0] diff;
    diff = high_diff(a, b, borrow);
    return diff[HALF_W-1];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s9 <= 1'b0;
    end else begin
      valid_s9 <= valid_s8 && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s8) begin
      vside_s9 <= vside_s8;
      rel_p_s9 <= {
        high_diff(tat_p_s8[TAT_W-1:HALF_W], HALF_W'(tau_p_s8 >> HALF_W), rel_p_cy_s8), rel_p_lo_s8
      };
      rel_s_s9 <= {
        high_diff(tat_s_s8[TAT_W-1:HALF_W], HALF_W'(tau_s_s8 >> HALF_W), rel_s_cy_s8), rel_s_lo_s8
      };
      sum_b_s9 <= {tat_b_s8[TAT_W-1:HALF_W] + reserve_hi_s8 + HALF_W'(sum_b_cy_s8), sum_b_lo_s8};
      // the sign of TAT - allow time picks the earlier of the two
      eval_p_s9 <= earlier(
          tat_p_s8[TAT_W-1:HALF_W], allow_time_s8[TAT_W-1:HALF_W], gap_p_cy_s8
      ) ? tat_p_s8 : allow_time_s8;
      eval_s_s9 <= earlier(
          tat_s_s8[TAT_W-1:HALF_W], allow_time_s8[TAT_W-1:HALF_W], gap_s_cy_s8
      ) ? tat_s_s8 : allow_time_s8;
      eval_b_s9 <= earlier(
          tat_b_s8[TAT_W-1:HALF_W], allow_time_s8[TAT_W-1:HALF_W], gap_b_cy_s8
      ) ? tat_b_s8 : allow_time_s8;
      tau_b_s9 <= tau_b_s8;
    end
  end

  // STAGES 10 AND 11: BYTE RELEASE AND THE LATER COMMAND RELEASE
  logic                       valid_s10;
  verdict_side_t              vside_s10;
  tat_t                       rel_p_s10;
  tat_t                       rel_s_s10;
  logic          [HALF_W-1:0] sum_b_hi_s10;
  rate_t                      tau_b_s10;
  tat_t                       eval_p_s10;
  tat_t                       eval_s_s10;
  tat_t                       eval_b_s10;
  logic          [HALF_W-1:0] rel_b_lo_s10;
  logic                       rel_b_cy_s10;
  logic                       order_ps_cy_s10;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s10 <= 1'b0;
    end else begin
      valid_s10 <= valid_s9 && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s9) begin
      vside_s10 <= vside_s9;
      rel_p_s10 <= rel_p_s9;
      rel_s_s10 <= rel_s_s9;
      sum_b_hi_s10 <= sum_b_s9[TAT_W-1:HALF_W];
      tau_b_s10 <= tau_b_s9;
      eval_p_s10 <= eval_p_s9;
      eval_s_s10 <= eval_s_s9;
      eval_b_s10 <= eval_b_s9;
      {rel_b_cy_s10, rel_b_lo_s10} <= {1'b0, sum_b_s9[HALF_W-1:0]} - {1'b0, tau_b_s9[HALF_W-1:0]};
      order_ps_cy_s10 <= rel_p_s9[HALF_W-1:0] < rel_s_s9[HALF_W-1:0];
    end
  end

  logic          valid_s11;
  verdict_side_t vside_s11;
  tat_t          rel_p_s11;
  tat_t          rel_s_s11;
  tat_t          rel_b_s11;
  tat_t          rel_ps_s11;
  logic          free_ps_s11;
  tat_t          eval_p_s11;
  tat_t          eval_s_s11;
  tat_t          eval_b_s11;
  logic          peak_earlier;

  assign peak_earlier = earlier(
      rel_p_s10[TAT_W-1:HALF_W], rel_s_s10[TAT_W-1:HALF_W], order_ps_cy_s10
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s11 <= 1'b0;
    end else begin
      valid_s11 <= valid_s10 && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s10) begin
      vside_s11 <= vside_s10;
      rel_p_s11 <= rel_p_s10;
      rel_s_s11 <= rel_s_s10;
      rel_b_s11 <= {
        high_diff(sum_b_hi_s10, HALF_W'(tau_b_s10 >> HALF_W), rel_b_cy_s10), rel_b_lo_s10
      };
      free_ps_s11 <= vside_s10.free_p && vside_s10.free_s;
      if (vside_s10.free_p) begin
        rel_ps_s11 <= rel_s_s10;
      end else if (vside_s10.free_s) begin
        rel_ps_s11 <= rel_p_s10;
      end else begin
        rel_ps_s11 <= peak_earlier ? rel_s_s10 : rel_p_s10;
      end
      eval_p_s11 <= eval_p_s10;
      eval_s_s11 <= eval_s_s10;
      eval_b_s11 <= eval_b_s10;
    end
  end

  // STAGES 12 AND 13: LATEST RELEASE AND SLACK PER CONTRACT
  logic                       valid_s12;
  verdict_side_t              vside_s12;
  tat_t                       rel_ps_s12;
  tat_t                       rel_b_s12;
  logic                       free_ps_s12;
  logic                       order_cy_s12;
  logic          [HALF_W-1:0] slack_p_lo_s12;
  logic          [HALF_W-1:0] slack_s_lo_s12;
  logic          [HALF_W-1:0] slack_b_lo_s12;
  logic                       slack_p_cy_s12;
  logic                       slack_s_cy_s12;
  logic                       slack_b_cy_s12;
  logic          [HALF_W-1:0] eval_p_hi_s12;
  logic          [HALF_W-1:0] eval_s_hi_s12;
  logic          [HALF_W-1:0] eval_b_hi_s12;
  logic          [HALF_W-1:0] rel_p_hi_s12;
  logic          [HALF_W-1:0] rel_s_hi_s12;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s12 <= 1'b0;
    end else begin
      valid_s12 <= valid_s11 && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s11) begin
      vside_s12 <= vside_s11;
      rel_ps_s12 <= rel_ps_s11;
      rel_b_s12 <= rel_b_s11;
      free_ps_s12 <= free_ps_s11;
      rel_p_hi_s12 <= rel_p_s11[TAT_W-1:HALF_W];
      rel_s_hi_s12 <= rel_s_s11[TAT_W-1:HALF_W];
      eval_p_hi_s12 <= eval_p_s11[TAT_W-1:HALF_W];
      eval_s_hi_s12 <= eval_s_s11[TAT_W-1:HALF_W];
      eval_b_hi_s12 <= eval_b_s11[TAT_W-1:HALF_W];
      order_cy_s12 <= rel_ps_s11[HALF_W-1:0] < rel_b_s11[HALF_W-1:0];
      {slack_p_cy_s12, slack_p_lo_s12} <= {1'b0, eval_p_s11[HALF_W-1:0]} -
                                          {1'b0, rel_p_s11[HALF_W-1:0]};
      {slack_s_cy_s12, slack_s_lo_s12} <= {1'b0, eval_s_s11[HALF_W-1:0]} -
                                          {1'b0, rel_s_s11[HALF_W-1:0]};
      {slack_b_cy_s12, slack_b_lo_s12} <= {1'b0, eval_b_s11[HALF_W-1:0]} -
                                          {1'b0, rel_b_s11[HALF_W-1:0]};
    end
  end

  logic          valid_s13;
  verdict_side_t vside_s13;
  tat_t          release_s13;
  logic          free_s13;
  tat_t          slack_p_s13;
  tat_t          slack_s_s13;
  tat_t          slack_b_s13;
  logic          command_earlier;

  assign command_earlier = earlier(
      rel_ps_s12[TAT_W-1:HALF_W], rel_b_s12[TAT_W-1:HALF_W], order_cy_s12
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s13 <= 1'b0;
    end else begin
      valid_s13 <= valid_s12 && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s12) begin
      vside_s13 <= vside_s12;
      free_s13  <= free_ps_s12 && vside_s12.free_b;
      if (free_ps_s12) begin
        release_s13 <= rel_b_s12;
      end else if (vside_s12.free_b) begin
        release_s13 <= rel_ps_s12;
      end else begin
        release_s13 <= command_earlier ? rel_b_s12 : rel_ps_s12;
      end
      slack_p_s13 <= {high_diff(eval_p_hi_s12, rel_p_hi_s12, slack_p_cy_s12), slack_p_lo_s12};
      slack_s_s13 <= {high_diff(eval_s_hi_s12, rel_s_hi_s12, slack_s_cy_s12), slack_s_lo_s12};
      slack_b_s13 <= {
        high_diff(eval_b_hi_s12, rel_b_s12[TAT_W-1:HALF_W], slack_b_cy_s12), slack_b_lo_s12
      };
    end
  end

  // STAGES 14 TO 17: ALLOWANCE PER CONTRACT
  // The allowance is 1 + floor(slack / T), at most eight, found by restoring division with
  // one 32-bit subtract per stage. Slack is clamped to 32 bits, which can only lower it.
  // The byte step is a maximum transfer, T_b * 2048, so its slack is shifted down instead.
  typedef struct packed {
    logic [RATE_W-1:0] rest;
    logic              late;
    logic [3:0]        quotient;
  } division_t;

  function automatic logic [RATE_W-1:0] clamp_slack(tat_t slack);
    if (slack[TAT_W-1:RATE_W] != '0) return '1;
    return slack[RATE_W-1:0];
  endfunction

  // rest >= increment << shift, and the difference
  function automatic logic [RATE_W:0] step_compare(
      logic [RATE_W-1:0] rest, logic [RATE_W-1:0] increment, int unsigned shift);
    logic [RATE_W+3:0] scaled;
    logic [  RATE_W:0] diff;
    scaled = (RATE_W + 4)'(increment) << shift;
    diff   = {1'b0, rest} - {1'b0, scaled[RATE_W-1:0]};
    if (scaled[RATE_W+3:RATE_W] != '0) return {1'b0, rest};
    return {!diff[RATE_W], diff[RATE_W] ? rest : diff[RATE_W-1:0]};
  endfunction

  // element k is stage 14 + k
  division_t                     div_p_s14           [DIV_STEPS];
  division_t                     div_s_s14           [DIV_STEPS];
  division_t                     div_b_s14           [DIV_STEPS];
  verdict_side_t                 vside_div_s14       [DIV_STEPS];
  okn_time_t                     release_div_s14     [DIV_STEPS];
  logic                          release_frac_div_s14[DIV_STEPS];
  logic                          free_div_s14        [DIV_STEPS];
  logic          [DIV_STEPS-1:0] valid_div_q;

  division_t                     div_p_in;
  division_t                     div_s_in;
  division_t                     div_b_in;
  tat_t                          slack_b_scaled;

  always_comb begin
    slack_b_scaled = {MDTS_SHIFT'(0), slack_b_s13[TAT_W-1:MDTS_SHIFT]};
    div_p_in = '{rest: clamp_slack(slack_p_s13), late: slack_p_s13[TAT_W-1], quotient: '0};
    div_s_in = '{rest: clamp_slack(slack_s_s13), late: slack_s_s13[TAT_W-1], quotient: '0};
    div_b_in = '{rest: clamp_slack(slack_b_scaled), late: slack_b_s13[TAT_W-1], quotient: '0};
  end

  function automatic division_t divide_step(division_t d, logic [RATE_W-1:0] increment,
                                            int unsigned shift);
    logic [RATE_W:0] r;
    division_t result;
    result = d;
    r = step_compare(d.rest, increment, shift);
    if (shift == 3) begin
      result.quotient[3] = r[RATE_W];
    end else begin
      result.quotient[shift] = r[RATE_W];
      result.rest = r[RATE_W-1:0];
    end
    return result;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_div_q <= '0;
    end else if (flush) begin
      valid_div_q <= '0;
    end else begin
      valid_div_q <= {valid_div_q[DIV_STEPS-2:0], valid_s13};
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s13) begin
      div_p_s14[0] <= divide_step(div_p_in, vside_s13.t_p, 3);
      div_s_s14[0] <= divide_step(div_s_in, vside_s13.t_s, 3);
      div_b_s14[0] <= divide_step(div_b_in, vside_s13.t_b, 3);
      vside_div_s14[0] <= vside_s13;
      release_div_s14[0] <= release_s13[TAT_W-1:RATE_FRAC_W];
      release_frac_div_s14[0] <= (release_s13[RATE_FRAC_W-1:0] != '0);
      free_div_s14[0] <= free_s13;
    end
    for (int k = 1; k < DIV_STEPS; k++) begin
      if (valid_div_q[k-1]) begin
        div_p_s14[k] <= divide_step(div_p_s14[k-1], vside_div_s14[k-1].t_p, 3 - k);
        div_s_s14[k] <= divide_step(div_s_s14[k-1], vside_div_s14[k-1].t_s, 3 - k);
        div_b_s14[k] <= divide_step(div_b_s14[k-1], vside_div_s14[k-1].t_b, 3 - k);
        vside_div_s14[k] <= vside_div_s14[k-1];
        release_div_s14[k] <= release_div_s14[k-1];
        release_frac_div_s14[k] <= release_frac_div_s14[k-1];
        free_div_s14[k] <= free_div_s14[k-1];
      end
    end
  end

  // STAGE 18: VERDICT
  function automatic admit_cnt_t allowance(logic [3:0] quotient, logic late, logic free);
    if (free) return admit_cnt_t'(MAX_FETCH_ENTRIES);
    if (late) return '0;
    if (quotient[3]) return admit_cnt_t'(MAX_FETCH_ENTRIES);
    return admit_cnt_t'(quotient[2:0]) + admit_cnt_t'(1);
  endfunction

  admit_cnt_t    allow_p;
  admit_cnt_t    allow_s;
  admit_cnt_t    allow_b;
  admit_cnt_t    allow_ps;

  // the increments in the sideband were used up by the division steps
  /* verilator lint_off UNUSEDSIGNAL */
  verdict_side_t vside_last;
  /* verilator lint_on UNUSEDSIGNAL */

  assign vside_last = vside_div_s14[DIV_STEPS-1];
  assign allow_p = allowance(
      div_p_s14[DIV_STEPS-1].quotient, div_p_s14[DIV_STEPS-1].late, vside_last.free_p
  );
  assign allow_s = allowance(
      div_s_s14[DIV_STEPS-1].quotient, div_s_s14[DIV_STEPS-1].late, vside_last.free_s
  );
  assign allow_b = (vside_last.blocked && !vside_last.free_b) ? '0 : allowance(
      div_b_s14[DIV_STEPS-1].quotient, div_b_s14[DIV_STEPS-1].late, vside_last.free_b
  );
  assign allow_ps = (allow_p < allow_s) ? allow_p : allow_s;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
    end else begin
      result_valid <= valid_div_q[DIV_STEPS-1] && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_div_q[DIV_STEPS-1]) begin
      result_group        <= vside_last.group;
      result_release      <= release_div_s14[DIV_STEPS-1];
      result_release_frac <= release_frac_div_s14[DIV_STEPS-1];
      result_blocked      <= vside_last.blocked && !vside_last.free_b;
      result_free         <= free_div_s14[DIV_STEPS-1];
      result_allow        <= (allow_ps < allow_b) ? allow_ps : allow_b;
      result_admit        <= vside_last.admit;
    end
  end

endmodule
