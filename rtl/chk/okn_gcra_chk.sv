// Assertions bound into okn_gcra.
module okn_gcra_chk
  import okn_pkg::*;
#(
    parameter  int unsigned COUNT_W = 4,
    localparam int unsigned TAT_W   = TIME_W + RATE_FRAC_W
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic [  TAT_W-1:0] in_tat,
    input logic [  TAT_W-1:0] in_time,
    input logic [ RATE_W-1:0] in_increment,
    input logic [ RATE_W-1:0] in_limit,
    input logic [COUNT_W-1:0] in_count,
    input logic               in_police,
    input logic               out_valid,
    input logic               out_conform,
    input logic [  TAT_W-1:0] out_tat,
    input logic [ TIME_W-1:0] out_release,
    input logic               out_clamped
);

  localparam int unsigned LATENCY = 5;
  localparam int unsigned LEAD_BIT = TAT_W - 2;
  localparam int unsigned WIDE_W = TAT_W + RATE_W + COUNT_W;
  localparam logic [TAT_W-1:0] LEAD_BOUND = TAT_W'(1) << LEAD_BIT;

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

  logic [ TAT_W-1:0] time_delayed;
  logic              police_delayed;
  logic [ TAT_W-1:0] tat_delayed;
  logic [ TAT_W-1:0] lead_of_time;
  logic [ TAT_W-1:0] limit_delayed;
  logic [ TAT_W-1:0] release_expected;  // rounded up by its upper bits
  logic [ TAT_W-1:0] ahead_delayed;
  logic [WIDE_W-1:0] lead_wanted;  // max(TAT, t) + n x T - t without the bound
  logic              bound_reached;
  logic              updated;

  assign time_delayed = $past(in_time, LATENCY);
  assign police_delayed = $past(in_police, LATENCY);
  assign tat_delayed = $past(in_tat, LATENCY);
  assign lead_of_time = out_tat - time_delayed;
  assign limit_delayed = TAT_W'($past(in_limit, LATENCY));
  assign release_expected = out_tat - limit_delayed + TAT_W'((1 << RATE_FRAC_W) - 1);
  assign ahead_delayed = tat_delayed - time_delayed;
  assign lead_wanted = WIDE_W'(ahead_delayed[TAT_W-1] ? '0 : ahead_delayed) + WIDE_W'($past(
      in_count, LATENCY
  )) * WIDE_W'($past(
      in_increment, LATENCY
  ));
  assign bound_reached = (lead_wanted >= WIDE_W'(LEAD_BOUND));
  assign updated = !(police_delayed && !out_conform);

  // LATENCY
  a_latency :
  assert property (@(posedge clk) disable iff (in_reset || !checks_on_q) in_valid |-> ##LATENCY out_valid);

  a_no_stray_result :
  assert property (@(posedge clk) disable iff (in_reset || !checks_on_q) out_valid |-> $past(
      in_valid, LATENCY
  ));

  // INPUTS AND RESULTS KNOWN
  a_inputs_known :
  assert property (@(posedge clk) disable iff (in_reset || !checks_on_q) in_valid |-> !$isunknown(
      {in_tat, in_time, in_increment, in_limit, in_count, in_police}
  ));

  a_result_known :
  assert property (@(posedge clk) disable iff (in_reset || !checks_on_q) out_valid |-> !$isunknown(
      {out_conform, out_tat, out_clamped}
  ));

  // UPDATED TAT NEVER BEHIND THE ARRIVAL
  a_tat_not_behind :
  assert property (@(posedge clk) disable iff (in_reset || !checks_on_q)
    out_valid && (out_conform || !police_delayed) |-> !lead_of_time[TAT_W-1]);

  // LEAD BOUND
  a_lead_bounded :
  assert property (@(posedge clk) disable iff (in_reset || !checks_on_q)
    out_valid && updated |-> lead_of_time <= LEAD_BOUND);

  a_clamped_at_bound :
  assert property (@(posedge clk) disable iff (in_reset || !checks_on_q)
    out_valid && updated |-> (out_clamped == bound_reached) &&
        (out_clamped ? (lead_of_time == LEAD_BOUND) : (lead_of_time == TAT_W'(lead_wanted))));

  a_late_not_clamped :
  assert property (@(posedge clk) disable iff (in_reset || !checks_on_q)
    out_valid && !updated |-> !out_clamped);

  // RELEASE OF THE UPDATED TAT
  a_release :
  assert property (@(posedge clk) disable iff (in_reset || !checks_on_q)
    out_valid && !(police_delayed && !out_conform) |->
        out_release == TIME_W'(release_expected >> RATE_FRAC_W));

  // POLICED ARRIVAL KEEPS TAT
  a_late_keeps_tat :
  assert property (@(posedge clk) disable iff (in_reset || !checks_on_q)
    out_valid && police_delayed && !out_conform |-> out_tat == tat_delayed);

endmodule

bind okn_gcra okn_gcra_chk #(.COUNT_W(COUNT_W)) u_gcra_chk (.*);
