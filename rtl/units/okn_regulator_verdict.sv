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

    // ISSUE, AN ADMISSION CANCELS OLDER OPERATIONS OF ITS GROUP
    input logic                     issue_valid,
    input logic                     issue_admit,
    input logic      [GROUP_AW-1:0] issue_group,
    input okn_time_t                time_ahead_8,
    input okn_time_t                time_ahead_6,

    // UPDATED GROUP AT STAGE 6
    input logic                     in_valid,
    input logic                     in_cancel,
    input logic      [GROUP_AW-1:0] in_group,
    input logic                     in_on_p,
    input logic                     in_on_s,
    input logic                     in_on_b,
    input logic      [   TAT_W-1:0] in_tat_p,
    input logic      [   TAT_W-1:0] in_tat_s,
    input logic      [   TAT_W-1:0] in_tat_b,
    input logic      [   TAT_W-1:0] in_reserve_tat,      // stage 8, TAT_b with the reservation
    input logic                     in_reserve_clamped,  // stage 8, reservation at the lead bound
    input okn_time_t                in_release_p,
    input okn_time_t                in_release_s,
    input okn_time_t                in_release_b,        // stage 8
    input logic      [   TAT_W-1:0] in_allow_time,       // when the allowance is used
    input logic      [  RATE_W-1:0] in_t_p,
    input logic      [  RATE_W-1:0] in_tau_p,
    input logic      [  RATE_W-1:0] in_t_s,
    input logic      [  RATE_W-1:0] in_tau_s,
    input logic      [  RATE_W-1:0] in_t_b,
    input logic      [  RATE_W-1:0] in_tau_b,

    // VERDICT AT STAGE 9
    output logic                     verdict_valid,
    output logic      [GROUP_AW-1:0] verdict_group,
    output okn_time_t                verdict_release,
    output logic                     verdict_open,
    output logic                     verdict_blocked,

    // ALLOWANCE AT STAGE 15
    output logic                      allow_valid,
    output logic       [GROUP_AW-1:0] allow_group,
    output admit_cnt_t                allow
);

  localparam int unsigned HALF_W = TAT_W / 2;
  localparam int unsigned TIME_HALF_W = TIME_W / 2;
  localparam int unsigned MDTS_SHIFT = $clog2(MDTS_UNITS);
  localparam int unsigned DIV_STEPS = 4;

  typedef logic [TAT_W-1:0] tat_t;
  typedef logic [RATE_W-1:0] rate_t;

  typedef struct packed {
    logic [GROUP_AW-1:0] group;
    logic                cancel;
    logic                on_p;
    logic                on_s;
    logic                on_b;
    rate_t               t_p;
    rate_t               t_s;
    rate_t               t_b;
  } verdict_side_t;

  // a < b modulo 2^40, split at bit 20: the borrow of the lower halves picks one of the two
  // upper differences, which are both taken in the same stage
  typedef struct packed {
    logic borrow;
    logic late0;
    logic late1;
  } split_cmp_t;

  // HALF ADDS
  // Adds and subtracts that start from the ports are built in three blocks, the upper two formed
  // for both carries and selected by AND and OR, which synthesis keeps apart. A half of 20 bits
  // is taken zero-extended to 24.
  localparam int unsigned BLOCK_W = HALF_W / 3;

  function automatic logic [HALF_W:0] add_half(logic [HALF_W-1:0] a, logic [HALF_W-1:0] b,
                                               logic carry_in);
    logic [BLOCK_W:0] low;
    logic [BLOCK_W:0] mid0;
    logic [BLOCK_W:0] mid1;
    logic [BLOCK_W:0] mid;
    logic [BLOCK_W:0] top0;
    logic [BLOCK_W:0] top1;
    logic [BLOCK_W:0] top;
    low  = {1'b0, a[BLOCK_W-1:0]} + {1'b0, b[BLOCK_W-1:0]} + (BLOCK_W + 1)'(carry_in);
    mid0 = {1'b0, a[BLOCK_W+:BLOCK_W]} + {1'b0, b[BLOCK_W+:BLOCK_W]};
    mid1 = {1'b0, a[BLOCK_W+:BLOCK_W]} + {1'b0, b[BLOCK_W+:BLOCK_W]} + (BLOCK_W + 1)'(1);
    top0 = {1'b0, a[2*BLOCK_W+:BLOCK_W]} + {1'b0, b[2*BLOCK_W+:BLOCK_W]};
    top1 = {1'b0, a[2*BLOCK_W+:BLOCK_W]} + {1'b0, b[2*BLOCK_W+:BLOCK_W]} + (BLOCK_W + 1)'(1);
    mid  = ({(BLOCK_W + 1) {low[BLOCK_W]}} & mid1) | ({(BLOCK_W + 1) {!low[BLOCK_W]}} & mid0);
    top  = ({(BLOCK_W + 1) {mid[BLOCK_W]}} & top1) | ({(BLOCK_W + 1) {!mid[BLOCK_W]}} & top0);
    return {top, mid[BLOCK_W-1:0], low[BLOCK_W-1:0]};
  endfunction

  // {borrow, a - b}
  function automatic logic [HALF_W:0] sub_half(logic [HALF_W-1:0] a, logic [HALF_W-1:0] b);
    logic [HALF_W:0] sum;
    sum = add_half(a, ~b, 1'b1);
    return {!sum[HALF_W], sum[HALF_W-1:0]};
  endfunction

  function automatic logic less_half(logic [HALF_W-1:0] a, logic [HALF_W-1:0] b);
    logic [HALF_W:0] diff;
    diff = sub_half(a, b);
    return diff[HALF_W];
  endfunction

  function automatic split_cmp_t compare_split(okn_time_t a, okn_time_t b);
    logic [HALF_W:0] lo;
    logic [HALF_W:0] hi0;
    logic [HALF_W:0] hi1;
    split_cmp_t result;
    lo = sub_half(HALF_W'(a[TIME_HALF_W-1:0]), HALF_W'(b[TIME_HALF_W-1:0]));
    hi0 = sub_half(HALF_W'(a[TIME_W-1:TIME_HALF_W]), HALF_W'(b[TIME_W-1:TIME_HALF_W]));
    hi1 = add_half(HALF_W'(a[TIME_W-1:TIME_HALF_W]), HALF_W'(~b[TIME_W-1:TIME_HALF_W]), 1'b0);
    result.borrow = lo[HALF_W];
    result.late0 = hi0[TIME_HALF_W-1];
    result.late1 = hi1[TIME_HALF_W-1];
    return result;
  endfunction

  // the same split at bit 24 for two values with their fraction bits
  function automatic split_cmp_t compare_split_tat(tat_t a, tat_t b);
    logic [HALF_W:0] lo;
    logic [HALF_W:0] hi0;
    logic [HALF_W:0] hi1;
    split_cmp_t result;
    lo = sub_half(a[HALF_W-1:0], b[HALF_W-1:0]);
    hi0 = sub_half(a[TAT_W-1:HALF_W], b[TAT_W-1:HALF_W]);
    hi1 = add_half(a[TAT_W-1:HALF_W], ~b[TAT_W-1:HALF_W], 1'b0);
    result.borrow = lo[HALF_W];
    result.late0 = hi0[HALF_W-1];
    result.late1 = hi1[HALF_W-1];
    return result;
  endfunction

  function automatic logic earlier_split(split_cmp_t c);
    return c.borrow ? c.late1 : c.late0;
  endfunction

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

  function automatic verdict_side_t advance(verdict_side_t side);
    verdict_side_t result;
    result = side;
    result.cancel = side.cancel || (issue_valid && issue_admit && (issue_group == side.group));
    return result;
  endfunction

  // STAGE 6 INTO 7
  // Releases of the command contracts against each other and against the counter, and the
  // lower halves of the times of use. The TATs and taus are only registered here, because the
  // full-width adds of the allowance path fit in the next stage and not behind the ports.
  okn_time_t     release_p_in;
  okn_time_t     release_s_in;
  verdict_side_t vside_in;

  assign release_p_in = in_release_p;
  assign release_s_in = in_release_s;

  always_comb begin
    vside_in.group = in_group;
    vside_in.cancel = in_cancel;
    vside_in.on_p = in_on_p;
    vside_in.on_s = in_on_s;
    vside_in.on_b = in_on_b;
    vside_in.t_p = in_t_p;
    vside_in.t_s = in_t_s;
    vside_in.t_b = in_t_b;
  end

  logic          valid_s7;
  verdict_side_t vside_s7;
  okn_time_t     release_p_s7;
  okn_time_t     release_s_s7;
  split_cmp_t    cmp_ps_s7;
  split_cmp_t    cmp_ahead_p_s7;
  split_cmp_t    cmp_ahead_s_s7;
  logic          gap_p_cy_s7;
  logic          gap_s_cy_s7;
  logic          gap_b_cy_s7;
  tat_t          tat_p_s7;
  tat_t          tat_s_s7;
  tat_t          tat_b_s7;
  tat_t          allow_time_s7;
  rate_t         tau_p_s7;
  rate_t         tau_s_s7;
  rate_t         tau_b_s7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s7 <= 1'b0;
    end else begin
      valid_s7 <= in_valid && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      vside_s7 <= advance(vside_in);
      release_p_s7 <= release_p_in;
      release_s_s7 <= release_s_in;
      cmp_ps_s7 <= compare_split(release_p_in, release_s_in);
      cmp_ahead_p_s7 <= compare_split(time_ahead_8, release_p_in);
      cmp_ahead_s_s7 <= compare_split(time_ahead_8, release_s_in);
      gap_p_cy_s7 <= less_half(in_tat_p[HALF_W-1:0], in_allow_time[HALF_W-1:0]);
      gap_s_cy_s7 <= less_half(in_tat_s[HALF_W-1:0], in_allow_time[HALF_W-1:0]);
      gap_b_cy_s7 <= less_half(in_tat_b[HALF_W-1:0], in_allow_time[HALF_W-1:0]);
      tat_p_s7 <= in_tat_p;
      tat_s_s7 <= in_tat_s;
      tat_b_s7 <= in_tat_b;
      allow_time_s7 <= in_allow_time;
      tau_p_s7 <= in_tau_p;
      tau_s_s7 <= in_tau_s;
      tau_b_s7 <= in_tau_b;
    end
  end

  // STAGE 7 INTO 8
  // The command releases wait a stage for the byte release, and the allowance path finds the
  // exact releases and the times of use.
  logic          valid_s8;
  verdict_side_t vside_s8;
  okn_time_t     release_p_s8;
  okn_time_t     release_s_s8;
  tat_t          limit_b_s8;  // TAT_b + tau_b
  rate_t         tau_b_s8;
  logic          p_before_s_s8;
  logic          passed_p_s8;
  logic          passed_s_s8;
  tat_t          rel_p_s8;
  tat_t          rel_s_s8;
  tat_t          eval_p_s8;
  tat_t          eval_s_s8;
  tat_t          eval_b_s8;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s8 <= 1'b0;
    end else begin
      valid_s8 <= valid_s7 && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s7) begin
      vside_s8 <= advance(vside_s7);
      release_p_s8 <= release_p_s7;
      release_s_s8 <= release_s_s7;
      limit_b_s8 <= tat_b_s7 + TAT_W'(tau_b_s7);
      tau_b_s8 <= tau_b_s7;
      p_before_s_s8 <= earlier_split(cmp_ps_s7);
      passed_p_s8 <= !earlier_split(cmp_ahead_p_s7);
      passed_s_s8 <= !earlier_split(cmp_ahead_s_s7);
      rel_p_s8 <= tat_p_s7 - TAT_W'(tau_p_s7);
      rel_s_s8 <= tat_s_s7 - TAT_W'(tau_s_s7);
      // the sign of TAT - time of use picks the earlier of the two
      eval_p_s8 <= earlier(
          tat_p_s7[TAT_W-1:HALF_W], allow_time_s7[TAT_W-1:HALF_W], gap_p_cy_s7
      ) ? tat_p_s7 : allow_time_s7;
      eval_s_s8 <= earlier(
          tat_s_s7[TAT_W-1:HALF_W], allow_time_s7[TAT_W-1:HALF_W], gap_s_cy_s7
      ) ? tat_s_s7 : allow_time_s7;
      eval_b_s8 <= earlier(
          tat_b_s7[TAT_W-1:HALF_W], allow_time_s7[TAT_W-1:HALF_W], gap_b_cy_s7
      ) ? tat_b_s7 : allow_time_s7;
    end
  end

  // STAGE 8 INTO 9
  // The byte release arrives and is compared with the other two and with the counter. The
  // blocked test compares the reservation with TAT_b + tau_b at full precision, because the
  // rounded-up release lies after a fractional TAT_b with nothing reserved. A reservation
  // clamped at the lead bound blocks too, because the clamp can bring it within TAT_b + tau_b.
  logic          valid_s9;
  verdict_side_t vside_s9;
  okn_time_t     release_p_s9;
  okn_time_t     release_s_s9;
  okn_time_t     release_b_s9;
  logic          p_before_s_s9;
  logic          passed_p_s9;
  logic          passed_s_s9;
  split_cmp_t    cmp_pb_s9;
  split_cmp_t    cmp_sb_s9;
  split_cmp_t    cmp_limit_b_s9;
  split_cmp_t    cmp_ahead_b_s9;
  tat_t          rel_p_s9;
  tat_t          rel_s_s9;
  tat_t          reserve_s9;
  logic          reserve_clamped_s9;
  tat_t          eval_p_s9;
  tat_t          eval_s_s9;
  tat_t          eval_tau_b_s9;  // time of use + tau_b

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s9 <= 1'b0;
    end else begin
      valid_s9 <= valid_s8 && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s8) begin
      vside_s9 <= advance(vside_s8);
      release_p_s9 <= release_p_s8;
      release_s_s9 <= release_s_s8;
      release_b_s9 <= in_release_b;
      p_before_s_s9 <= p_before_s_s8;
      passed_p_s9 <= passed_p_s8;
      passed_s_s9 <= passed_s_s8;
      cmp_pb_s9 <= compare_split(release_p_s8, in_release_b);
      cmp_sb_s9 <= compare_split(release_s_s8, in_release_b);
      cmp_limit_b_s9 <= compare_split_tat(limit_b_s8, in_reserve_tat);
      cmp_ahead_b_s9 <= compare_split(time_ahead_6, in_release_b);
      rel_p_s9 <= rel_p_s8;
      rel_s_s9 <= rel_s_s8;
      // The byte slack is taken as (time of use + tau_b) - reservation, the same value modulo
      // 2^48, so the reservation port goes straight to a register.
      reserve_s9 <= in_reserve_tat;
      reserve_clamped_s9 <= in_reserve_clamped;
      eval_p_s9 <= eval_p_s8;
      eval_s_s9 <= eval_s_s8;
      eval_tau_b_s9 <= eval_b_s8 + TAT_W'(tau_b_s8);
    end
  end

  // STAGE 9: VERDICT
  // The release is the latest over the contracts that are on. A byte release after the
  // updated TAT_b means the reservation alone exceeds tau_b.
  logic p_before_b;
  logic s_before_b;
  logic passed_b;
  logic peak_latest;
  logic sust_latest;
  logic passed;
  logic blocked;
  logic free;

  assign p_before_b = earlier_split(cmp_pb_s9);
  assign s_before_b = earlier_split(cmp_sb_s9);
  assign passed_b = !earlier_split(cmp_ahead_b_s9);
  assign peak_latest = vside_s9.on_p && !(vside_s9.on_s && p_before_s_s9) &&
      !(vside_s9.on_b && p_before_b);
  assign sust_latest = vside_s9.on_s && !peak_latest && !(vside_s9.on_b && s_before_b);
  assign passed = (!vside_s9.on_p || passed_p_s9) && (!vside_s9.on_s || passed_s_s9) &&
      (!vside_s9.on_b || passed_b);
  assign blocked = vside_s9.on_b && (reserve_clamped_s9 || earlier_split(cmp_limit_b_s9));
  assign free = !vside_s9.on_p && !vside_s9.on_s && !vside_s9.on_b;

  assign verdict_valid = valid_s9 && !vside_s9.cancel;
  assign verdict_group = vside_s9.group;
  assign verdict_release = peak_latest ? release_p_s9 : (sust_latest ? release_s_s9 : release_b_s9);
  assign verdict_open = free || (passed && !blocked);
  assign verdict_blocked = blocked;

  // STAGES 10 AND 11: SLACK PER CONTRACT
  logic                       valid_s10;
  verdict_side_t              vside_s10;
  logic          [HALF_W-1:0] slack_p_lo_s10;
  logic          [HALF_W-1:0] slack_s_lo_s10;
  logic          [HALF_W-1:0] slack_b_lo_s10;
  logic                       slack_p_cy_s10;
  logic                       slack_s_cy_s10;
  logic                       slack_b_cy_s10;
  logic          [HALF_W-1:0] eval_p_hi_s10;
  logic          [HALF_W-1:0] eval_s_hi_s10;
  logic          [HALF_W-1:0] eval_tau_b_hi_s10;
  logic          [HALF_W-1:0] rel_p_hi_s10;
  logic          [HALF_W-1:0] rel_s_hi_s10;
  logic          [HALF_W-1:0] reserve_hi_s10;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s10 <= 1'b0;
    end else begin
      valid_s10 <= valid_s9 && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s9) begin
      vside_s10 <= advance(vside_s9);
      eval_p_hi_s10 <= eval_p_s9[TAT_W-1:HALF_W];
      eval_s_hi_s10 <= eval_s_s9[TAT_W-1:HALF_W];
      eval_tau_b_hi_s10 <= eval_tau_b_s9[TAT_W-1:HALF_W];
      rel_p_hi_s10 <= rel_p_s9[TAT_W-1:HALF_W];
      rel_s_hi_s10 <= rel_s_s9[TAT_W-1:HALF_W];
      reserve_hi_s10 <= reserve_s9[TAT_W-1:HALF_W];
      {slack_p_cy_s10, slack_p_lo_s10} <= {1'b0, eval_p_s9[HALF_W-1:0]} -
                                          {1'b0, rel_p_s9[HALF_W-1:0]};
      {slack_s_cy_s10, slack_s_lo_s10} <= {1'b0, eval_s_s9[HALF_W-1:0]} -
                                          {1'b0, rel_s_s9[HALF_W-1:0]};
      {slack_b_cy_s10, slack_b_lo_s10} <= {1'b0, eval_tau_b_s9[HALF_W-1:0]} -
                                          {1'b0, reserve_s9[HALF_W-1:0]};
    end
  end

  logic          valid_s11;
  verdict_side_t vside_s11;
  tat_t          slack_p_s11;
  tat_t          slack_s_s11;
  tat_t          slack_b_s11;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s11 <= 1'b0;
    end else begin
      valid_s11 <= valid_s10 && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s10) begin
      vside_s11 <= advance(vside_s10);
      slack_p_s11 <= {high_diff(eval_p_hi_s10, rel_p_hi_s10, slack_p_cy_s10), slack_p_lo_s10};
      slack_s_s11 <= {high_diff(eval_s_hi_s10, rel_s_hi_s10, slack_s_cy_s10), slack_s_lo_s10};
      slack_b_s11 <= {high_diff(eval_tau_b_hi_s10, reserve_hi_s10, slack_b_cy_s10), slack_b_lo_s10};
    end
  end

  // STAGES 12 TO 15: ALLOWANCE PER CONTRACT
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

  function automatic division_t divide_step(division_t d, logic [RATE_W-1:0] increment,
                                            int unsigned shift);
    logic [RATE_W:0] r;
    division_t result;
    result = d;
    r = step_compare(d.rest, increment, shift);
    result.quotient[shift] = r[RATE_W];
    if (shift != 3) result.rest = r[RATE_W-1:0];
    return result;
  endfunction

  // element k is stage 12 + k
  division_t                     div_p_s12      [DIV_STEPS];
  division_t                     div_s_s12      [DIV_STEPS];
  division_t                     div_b_s12      [DIV_STEPS];
  verdict_side_t                 vside_div_s12  [DIV_STEPS];
  logic          [DIV_STEPS-1:0] valid_div_q;
  division_t                     div_p_in;
  division_t                     div_s_in;
  division_t                     div_b_in;
  tat_t                          slack_b_scaled;

  always_comb begin
    slack_b_scaled = {MDTS_SHIFT'(0), slack_b_s11[TAT_W-1:MDTS_SHIFT]};
    div_p_in = '{rest: clamp_slack(slack_p_s11), late: slack_p_s11[TAT_W-1], quotient: '0};
    div_s_in = '{rest: clamp_slack(slack_s_s11), late: slack_s_s11[TAT_W-1], quotient: '0};
    div_b_in = '{rest: clamp_slack(slack_b_scaled), late: slack_b_s11[TAT_W-1], quotient: '0};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_div_q <= '0;
    end else if (flush) begin
      valid_div_q <= '0;
    end else begin
      valid_div_q <= {valid_div_q[DIV_STEPS-2:0], valid_s11};
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s11) begin
      div_p_s12[0] <= divide_step(div_p_in, vside_s11.t_p, 3);
      div_s_s12[0] <= divide_step(div_s_in, vside_s11.t_s, 3);
      div_b_s12[0] <= divide_step(div_b_in, vside_s11.t_b, 3);
      vside_div_s12[0] <= advance(vside_s11);
    end
    for (int k = 1; k < DIV_STEPS; k++) begin
      if (valid_div_q[k-1]) begin
        div_p_s12[k] <= divide_step(div_p_s12[k-1], vside_div_s12[k-1].t_p, 3 - k);
        div_s_s12[k] <= divide_step(div_s_s12[k-1], vside_div_s12[k-1].t_s, 3 - k);
        div_b_s12[k] <= divide_step(div_b_s12[k-1], vside_div_s12[k-1].t_b, 3 - k);
        vside_div_s12[k] <= advance(vside_div_s12[k-1]);
      end
    end
  end

  // STAGE 15: ALLOWANCE
  // Each allowance is a level vector, bit k set when k + 1 commands are allowed, so the least of
  // the three is an AND and one encode.
  localparam int unsigned LEVELS = MAX_FETCH_ENTRIES;

  function automatic logic [LEVELS-1:0] allowance(logic [3:0] quotient, logic late, logic on);
    logic [LEVELS-1:0] levels;
    if (!on || (!late && quotient[3])) return '1;
    if (late) return '0;
    for (int k = 0; k < LEVELS; k++) begin
      levels[k] = (3'(k) <= quotient[2:0]);
    end
    return levels;
  endfunction

  logic [LEVELS-1:0] allow_p;
  logic [LEVELS-1:0] allow_s;
  logic [LEVELS-1:0] allow_b;
  logic [LEVELS-1:0] allow_levels;

  // the increments in the sideband were used up by the division steps
  /* verilator lint_off UNUSEDSIGNAL */
  verdict_side_t vside_last;
  /* verilator lint_on UNUSEDSIGNAL */

  assign vside_last = vside_div_s12[DIV_STEPS-1];
  assign allow_p = allowance(
      div_p_s12[DIV_STEPS-1].quotient, div_p_s12[DIV_STEPS-1].late, vside_last.on_p
  );
  assign allow_s = allowance(
      div_s_s12[DIV_STEPS-1].quotient, div_s_s12[DIV_STEPS-1].late, vside_last.on_s
  );
  assign allow_b = allowance(
      div_b_s12[DIV_STEPS-1].quotient, div_b_s12[DIV_STEPS-1].late, vside_last.on_b
  );
  assign allow_levels = allow_p & allow_s & allow_b;

  assign allow_valid = valid_div_q[DIV_STEPS-1] && !vside_last.cancel;
  assign allow_group = vside_last.group;
  always_comb begin
    logic [LEVELS:0] padded;
    padded = {1'b0, allow_levels};
    allow  = '0;
    for (int k = 0; k < LEVELS; k++) begin
      if (padded[k] && !padded[k+1]) begin
        allow = allow | admit_cnt_t'(k + 1);
      end
    end
  end

endmodule
