// Assertions bound into okn_regulator.
module okn_regulator_chk
  import okn_pkg::*;
#(
    parameter  int unsigned NUM_GROUPS  = 64,
    parameter  int unsigned CHG_COUNT_W = 11,
    parameter  int unsigned CHG_UNITS_W = 22,
    localparam int unsigned GROUP_AW    = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           ctrl_all_clear,
    input logic                           arb_reg_admit_valid,
    input group_admit_t                   arb_reg_admit,
    input logic         [ NUM_GROUPS-1:0] reg_arb_open,
    input admit_cnt_t   [ NUM_GROUPS-1:0] reg_arb_allow,
    input logic         [ NUM_GROUPS-1:0] admit_busy_q,
    input logic         [ NUM_GROUPS-1:0] in_flight_q,
    input logic         [   GROUP_AW-1:0] issue_group,
    input logic                           background_issue,
    input logic                           admit_checked,
    input logic                           admit_conform,
    input logic                           admit_cancelled,
    input logic         [CHG_COUNT_W-1:0] charge_count_q     [NUM_GROUPS],
    input logic         [CHG_UNITS_W-1:0] charge_units_q     [NUM_GROUPS]
);

  default clocking cb @(posedge clk);
  endclocking

  // Assertions wait for a flop that leaves reset, because every flop starts random.
  logic checks_on_q;
  logic in_reset;

  assign in_reset = !rst_n;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on_q <= 1'b0;
    end else begin
      checks_on_q <= 1'b1;
    end
  end

  // verdict seen by the arbiter when it decided on this admission
  logic       [NUM_GROUPS-1:0] open_before;
  admit_cnt_t [NUM_GROUPS-1:0] allow_before;
  logic                        seen_open;
  admit_cnt_t                  seen_allow;

  assign open_before  = $past(reg_arb_open, REG_VERDICT_LEAD);
  assign allow_before = $past(reg_arb_allow, REG_VERDICT_LEAD);
  assign seen_open    = open_before[GROUP_AW'(arb_reg_admit.group)];
  assign seen_allow   = allow_before[GROUP_AW'(arb_reg_admit.group)];

  // ADMISSIONS FROM THE ARBITER
  a_admit_count :
  assert property (disable iff (in_reset || !checks_on_q)
    arb_reg_admit_valid |-> (arb_reg_admit.count != '0) &&
                            (arb_reg_admit.count <= admit_cnt_t'(MAX_FETCH_ENTRIES)));

  a_admit_on_verdict :
  assert property (disable iff (in_reset || !checks_on_q || ctrl_all_clear)
    arb_reg_admit_valid |-> seen_open && (arb_reg_admit.count <= seen_allow));

  a_admit_not_twice :
  assert property (disable iff (in_reset || !checks_on_q)
    arb_reg_admit_valid |-> !admit_busy_q[GROUP_AW'(arb_reg_admit.group)]);

  // every admission conformed to both command contracts at its own time
  a_admit_conformed :
  assert property (disable iff (in_reset || !checks_on_q) admit_checked |-> admit_conform);

  // VERDICT PORT
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    a_allow_range :
    assert property (disable iff (in_reset || !checks_on_q)
      (reg_arb_allow[g] <= admit_cnt_t'(MAX_FETCH_ENTRIES)) &&
      ((reg_arb_allow[g] != '0) == reg_arb_open[g]));

    a_charges_fit :
    assert property (disable iff (in_reset || !checks_on_q)
      (32'(charge_count_q[g]) <= MAX_CMD_TAGS) &&
      (32'(charge_units_q[g]) <= MAX_CMD_TAGS * MDTS_UNITS));
  end

  // PIPELINE
  // Only an admission may overtake an operation of its group, and it is never overtaken.
  a_background_alone :
  assert property (disable iff (in_reset || !checks_on_q)
    background_issue |-> !in_flight_q[issue_group]);

  a_admission_not_cancelled :
  assert property (disable iff (in_reset || !checks_on_q) !admit_cancelled);

endmodule

bind okn_regulator okn_regulator_chk #(
    .NUM_GROUPS (NUM_GROUPS),
    .CHG_COUNT_W(CHG_COUNT_W),
    .CHG_UNITS_W(CHG_UNITS_W)
) u_regulator_chk (.*);
