// Rotating find-first over a request vector, split into two pipeline stages.
module okn_arb_pick #(
    parameter  int unsigned WIDTH      = 129,
    parameter  int unsigned GROUP_SIZE = 17,
    localparam int unsigned IDX_W      = (WIDTH > 1) ? $clog2(WIDTH) : 1,
    localparam int unsigned GROUPS     = (WIDTH + GROUP_SIZE - 1) / GROUP_SIZE
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clear,
    input  logic [WIDTH-1:0] req,            // stage 1 requests
    input  logic             advance_valid,  // the stage 2 winner was taken
    input  logic [IDX_W-1:0] advance_index,
    output logic             found,          // stage 2 result
    output logic [IDX_W-1:0] index
);

  logic [IDX_W-1:0] last_q;  // most recent winner, searched after

  logic [GROUPS-1:0] upper_any;
  logic [IDX_W-1:0] upper_index[GROUPS];
  logic [GROUPS-1:0] lower_any;
  logic [IDX_W-1:0] lower_index[GROUPS];

  logic [GROUPS-1:0] upper_any_s1;
  logic [IDX_W-1:0] upper_index_s1[GROUPS];
  logic [GROUPS-1:0] lower_any_s1;
  logic [IDX_W-1:0] lower_index_s1[GROUPS];

  // STAGE 1 FIRST REQUEST IN EACH GROUP
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      upper_any[g]   = 1'b0;
      upper_index[g] = '0;
      lower_any[g]   = 1'b0;
      lower_index[g] = '0;
      for (int j = GROUP_SIZE - 1; j >= 0; j--) begin
        if (g * GROUP_SIZE + j < WIDTH) begin
          if (req[g*GROUP_SIZE+j]) begin
            lower_any[g]   = 1'b1;
            lower_index[g] = IDX_W'(g * GROUP_SIZE + j);
            if (IDX_W'(g * GROUP_SIZE + j) > last_q) begin
              upper_any[g]   = 1'b1;
              upper_index[g] = IDX_W'(g * GROUP_SIZE + j);
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upper_any_s1 <= '0;
      lower_any_s1 <= '0;
      for (int g = 0; g < GROUPS; g++) begin
        upper_index_s1[g] <= '0;
        lower_index_s1[g] <= '0;
      end
    end else if (clear) begin
      upper_any_s1 <= '0;
      lower_any_s1 <= '0;
    end else begin
      upper_any_s1 <= upper_any;
      lower_any_s1 <= lower_any;
      for (int g = 0; g < GROUPS; g++) begin
        upper_index_s1[g] <= upper_index[g];
        lower_index_s1[g] <= lower_index[g];
      end
    end
  end

  // STAGE 2 FIRST GROUP
  always_comb begin
    found = 1'b0;
    index = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (lower_any_s1[g]) begin
        found = 1'b1;
        index = lower_index_s1[g];
      end
    end
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (upper_any_s1[g]) begin
        index = upper_index_s1[g];
      end
    end
  end

  // POINTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= IDX_W'(WIDTH - 1);
    end else if (clear) begin
      last_q <= IDX_W'(WIDTH - 1);
    end else if (advance_valid) begin
      last_q <= advance_index;
    end
  end

endmodule
