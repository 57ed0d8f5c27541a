// Command tag free list with a model of the tags the rest of the block holds.
// Design outputs that no property reads stay open, and only the low bits of a chosen tag are used.
/* verilator lint_off UNUSEDSIGNAL */
// rst_n also gates the environment's valids, so nothing is offered while the design is in reset.
/* verilator lint_off SYNCASYNCNET */
module okn_formal_tag_free_list
  import okn_pkg::*;
#(
    parameter int unsigned NUM_CMD_TAGS  = 8,
    parameter int unsigned SETTLE_CYCLES = 3   // release to output, from the SQE fetch notes
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 choose_clear,
    input logic                 choose_pop,
    input logic                 choose_release,
    input logic [CMD_TAG_W-1:0] choose_release_tag
);

  localparam int unsigned TAG_IDX_W = $clog2(NUM_CMD_TAGS);
  localparam int unsigned AGE_W = $clog2(SETTLE_CYCLES + 1);

  typedef logic [TAG_IDX_W-1:0] tag_idx_t;
  typedef logic [AGE_W-1:0] age_t;

  logic                        clear;
  logic                        pop;
  cmd_tag_t                    pop_tag;
  logic                        available;
  logic                        release_valid;
  cmd_tag_t                    release_tag;
  logic                        pop_in_range;
  logic                        pop_duplicate;
  logic                        settled_free;
  logic     [NUM_CMD_TAGS-1:0] held_q;
  age_t     [NUM_CMD_TAGS-1:0] age_q;

  // ENVIRONMENT
  // A clear only comes while nothing is popped or released, as in the controller reset.
  assign clear = choose_clear;
  assign pop = choose_pop && available && !clear;
  assign release_tag = cmd_tag_t'(tag_idx_t'(choose_release_tag));
  assign release_valid = choose_release && !clear && held_q[tag_idx_t'(choose_release_tag)];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else if (clear) begin
      held_q <= '0;
    end else begin
      for (int t = 0; t < NUM_CMD_TAGS; t++) begin
        if (pop && pop_tag == cmd_tag_t'(t)) held_q[t] <= 1'b1;
        else if (release_valid && release_tag == cmd_tag_t'(t)) held_q[t] <= 1'b0;
      end
    end
  end

  // Cycles since each tag was last released, saturating. Tags never handed out count as old.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= {NUM_CMD_TAGS{age_t'(SETTLE_CYCLES)}};
    end else if (clear) begin
      age_q <= {NUM_CMD_TAGS{age_t'(SETTLE_CYCLES)}};
    end else begin
      for (int t = 0; t < NUM_CMD_TAGS; t++) begin
        if (release_valid && release_tag == cmd_tag_t'(t)) age_q[t] <= '0;
        else if (age_q[t] != age_t'(SETTLE_CYCLES)) age_q[t] <= age_q[t] + 1'b1;
      end
    end
  end

  // DESIGN
  okn_cmd_tag_free_list #(
      .NUM_CMD_TAGS(NUM_CMD_TAGS)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .release_valid(release_valid),
      .release_tag  (release_tag),
      .pop          (pop),
      .pop_tag      (pop_tag),
      .available    (available)
  );

  // PROPERTY TERMS
  assign pop_in_range  = (pop_tag >> TAG_IDX_W) == '0;
  assign pop_duplicate = held_q[tag_idx_t'(pop_tag)];

  always_comb begin
    settled_free = 1'b0;
    for (int t = 0; t < NUM_CMD_TAGS; t++) begin
      if (!held_q[t] && age_q[t] == age_t'(SETTLE_CYCLES)) settled_free = 1'b1;
    end
  end

`ifdef FORMAL
  // FORMAL PROPERTIES
  logic init_q = 1'b1;

  always @(posedge clk) init_q <= 1'b0;

  always @(*) begin
    if (init_q) assume (!rst_n);
  end

  always @(posedge clk) begin
    if (rst_n && !init_q) begin
      fl_tag_in_range : assert (!pop || pop_in_range);
      fl_no_duplicate : assert (!pop || !pop_duplicate);
      fl_settled_available : assert (!settled_free || available);
    end
  end
`endif

`ifdef VERILATOR
  // SVA TWINS
  int unsigned sva_errors = 0;

  fl_tag_in_range_sva :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> pop_in_range)
  else begin
    sva_errors++;
    $display("%m failed at %0t", $time);
  end

  fl_no_duplicate_sva :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !pop_duplicate)
  else begin
    sva_errors++;
    $display("%m failed at %0t", $time);
  end

  fl_settled_available_sva :
  assert property (@(posedge clk) disable iff (!rst_n) settled_free |-> available)
  else begin
    sva_errors++;
    $display("%m failed at %0t", $time);
  end
`endif

endmodule
