// Behavioural admission driver: backlogged groups admitted whenever their verdict allows.
module reg_admit_bfm
  import okn_pkg::*;
#(
    parameter int unsigned NUM_GROUPS = 64
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic         [NUM_GROUPS-1:0] reg_arb_open,
    input  admit_cnt_t   [NUM_GROUPS-1:0] reg_arb_allow,
    input  okn_time_t                     reg_all_time,
    output logic                          arb_reg_admit_valid,
    output group_admit_t                  arb_reg_admit
);

  // Commands waiting per group; a negative backlog never runs out.
  longint      backlog     [NUM_GROUPS];
  int unsigned max_batch   [NUM_GROUPS];
  bit          enabled;

  // admissions made, read by the testbench
  int unsigned made_group  [         $];
  int unsigned made_count  [         $];
  okn_time_t   made_at     [         $];

  // A decision taken on the verdict of cycle n lands in cycle n + REG_VERDICT_LEAD. The group's
  // verdicts of the cycles in between are stale, so the group is skipped until the port has
  // shown the closure that follows the admission.
  int unsigned locked_edges[NUM_GROUPS];
  longint      edge_count;
  int unsigned rotate;

  typedef struct {
    longint      due_edge;
    int unsigned group;
    int unsigned count;
  } decision_t;

  decision_t decisions[$];

  initial begin
    enabled = 1'b0;
    edge_count = 0;
    rotate = 0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      backlog[g] = 0;
      max_batch[g] = MAX_FETCH_ENTRIES;
      locked_edges[g] = 0;
    end
  end

  // decide on the verdict the port showed in the cycle that just ended
  always @(posedge clk) begin
    if (!rst_n) begin
      decisions.delete();
      for (int g = 0; g < NUM_GROUPS; g++) locked_edges[g] = 0;
    end else begin
      int unsigned chosen;
      bit found;
      edge_count++;
      found  = 1'b0;
      chosen = 0;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (locked_edges[g] != 0) locked_edges[g]--;
      end
      if (enabled) begin
        for (int i = 0; i < NUM_GROUPS && !found; i++) begin
          int unsigned g;
          g = (rotate + i) % NUM_GROUPS;
          if (locked_edges[g] == 0 && backlog[g] != 0 && reg_arb_open[g] &&
              reg_arb_allow[g] != '0) begin
            found  = 1'b1;
            chosen = g;
          end
        end
      end
      if (found) begin
        decision_t d;
        longint k;
        k = longint'(reg_arb_allow[chosen]);
        if (k > longint'(max_batch[chosen])) k = longint'(max_batch[chosen]);
        if (backlog[chosen] > 0 && k > backlog[chosen]) k = backlog[chosen];
        if (backlog[chosen] > 0) backlog[chosen] -= k;
        d.due_edge = edge_count + REG_VERDICT_LEAD - 1;
        d.group = chosen;
        d.count = int'(k);
        decisions.push_back(d);
        locked_edges[chosen] = REG_VERDICT_LEAD + 1;
        rotate = (chosen + 1) % NUM_GROUPS;
      end
    end
  end

  // drive the admission for one cycle, after the edge that makes it due
  always @(negedge clk) begin
    arb_reg_admit_valid <= 1'b0;
    if (decisions.size() > 0 && decisions[0].due_edge == edge_count) begin
      decision_t d;
      d = decisions.pop_front();
      arb_reg_admit_valid <= 1'b1;
      arb_reg_admit.group <= group_t'(d.group);
      arb_reg_admit.count <= admit_cnt_t'(d.count);
    end
  end

  // the admission time is the regulator's counter in the admission cycle
  always @(posedge clk) begin
    if (rst_n && arb_reg_admit_valid) begin
      made_group.push_back(int'(arb_reg_admit.group));
      made_count.push_back(int'(arb_reg_admit.count));
      made_at.push_back(reg_all_time);
    end
  end

endmodule
