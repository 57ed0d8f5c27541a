// Pipelined GCRA test and update in the virtual scheduling form.
module okn_gcra
  import okn_pkg::*;
#(
    parameter  int unsigned COUNT_W = 4,
    localparam int unsigned TAT_W   = TIME_W + RATE_FRAC_W
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    input  logic [  TAT_W-1:0] in_tat,
    input  logic [  TAT_W-1:0] in_time,
    input  logic [ RATE_W-1:0] in_increment,
    input  logic [ RATE_W-1:0] in_limit,
    input  logic [COUNT_W-1:0] in_count,      // increments added on update
    input  logic               in_police,     // a late arrival leaves TAT unchanged
    output logic               out_valid,
    output logic               out_conform,
    output logic [  TAT_W-1:0] out_tat,
    output logic [ TIME_W-1:0] out_release,   // out_tat - limit, rounded up, in whole cycles
    output logic               out_clamped    // out_tat set to in_time + 2^38 cycles
);

  localparam int unsigned HALF_W = TAT_W / 2;
  localparam int unsigned PROD_W = RATE_W + COUNT_W;
  localparam int unsigned PROD_HI_W = ((PROD_W > TAT_W) ? PROD_W : TAT_W) - HALF_W;
  localparam int unsigned LEAD_BIT = TAT_W - 2;  // lead bound 2^38 cycles
  localparam int unsigned OFFSET_W = RATE_W + 1;
  localparam logic [OFFSET_W-1:0] ROUND_UP = OFFSET_W'((1 << RATE_FRAC_W) - 1);

  logic [          PROD_W-1:0] product_sum;
  logic [          PROD_W-1:0] product_carry;
  logic [HALF_W+PROD_HI_W-1:0] product_sum_wide;
  logic [HALF_W+PROD_HI_W-1:0] product_carry_wide;
  logic [            HALF_W:0] diff_lo;
  logic [          HALF_W-1:0] diff_hi;
  logic [          HALF_W-1:0] diff_hi_borrow;

  logic                        valid_s1;
  logic [           TAT_W-1:0] tat_s1;
  logic [           TAT_W-1:0] time_s1;
  logic [          RATE_W-1:0] limit_s1;
  logic                        police_s1;

  logic                        valid_s2;
  logic [           TAT_W-1:0] tat_s2;
  logic [           TAT_W-1:0] time_s2;
  logic [          RATE_W-1:0] limit_s2;
  logic                        police_s2;
  logic [        OFFSET_W-1:0] offset_s2;
  logic [           TAT_W-1:0] diff_s2;
  logic [       PROD_HI_W-1:0] product_sum_hi_s2;
  logic [       PROD_HI_W-1:0] product_carry_hi_s2;
  logic [          HALF_W-1:0] product_lo_s2;
  logic                        product_cy_s2;

  logic                        valid_s3;
  logic [           TAT_W-1:0] tat_s3;
  logic [           TAT_W-1:0] base_s3;
  logic [           TAT_W-1:0] product_s3;
  logic                        police_s3;
  logic                        conform_s3;
  logic [        OFFSET_W-1:0] offset_s3;
  logic [           TAT_W-1:0] lead_s3;  // max(TAT - t, 0)
  logic [           TAT_W-1:0] bound_s3;  // t + 2^LEAD_BIT
  logic                        product_big_s3;  // full product at or past 2^LEAD_BIT

  logic                        valid_s4;
  logic [           TAT_W-1:0] tat_s4;
  logic [          HALF_W-1:0] base_hi_s4;
  logic [          HALF_W-1:0] product_hi_s4;
  logic [          HALF_W-1:0] sum_lo_s4;
  logic                        sum_cy_s4;
  logic                        police_s4;
  logic                        conform_s4;
  logic [          HALF_W-1:0] release_sum_hi_s4;
  logic [          HALF_W-1:0] release_carry_hi_s4;
  logic [HALF_W-1:RATE_FRAC_W] release_lo_s4;
  logic                        release_cy_s4;
  logic [          HALF_W-1:0] lead_hi_s4;
  logic                        lead_cy_s4;
  logic                        product_big_s4;
  logic [           TAT_W-1:0] bound_s4;
  logic [          HALF_W-1:0] bound_offset_hi_s4;
  logic [HALF_W-1:RATE_FRAC_W] bound_release_lo_s4;
  logic                        bound_release_cy_s4;

  logic                        valid_s5;
  logic                        conform_s5;
  logic                        clamped_s5;
  logic [           TAT_W-1:0] tat_s5;
  logic [          TIME_W-1:0] release_s5;

  // COUNT TIMES INCREMENT
  // Partial products are reduced three rows to two in a tree, so the depth grows with the log
  // of the count width, and only the final add carries.
  function automatic int unsigned rows_after(int unsigned rows, int unsigned levels);
    int unsigned left;
    left = rows;
    for (int unsigned l = 0; l < levels; l++) begin
      if (left > 2) left = 2 * (left / 3) + left % 3;
    end
    return left;
  endfunction

  function automatic int unsigned tree_levels(int unsigned rows);
    int unsigned levels;
    levels = 0;
    while (rows_after(rows, levels) > 2) levels++;
    return levels;
  endfunction

  localparam int unsigned TREE_LEVELS = tree_levels(COUNT_W);
  localparam int unsigned PORT_LEVELS = (TREE_LEVELS > 4) ? TREE_LEVELS - 4 : 0;
  localparam int unsigned PORT_ROWS = rows_after(COUNT_W, PORT_LEVELS);

  // Rows past each level's count are tied to zero and never read. Each level reads only the
  // one before, so the loop Verilator sees through the shared array is not real.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNOPTFLAT */
  logic [PROD_W-1:0] tree[TREE_LEVELS+1][COUNT_W];
  logic [PROD_W-1:0] tree_in[TREE_LEVELS][COUNT_W];
  /* verilator lint_on UNOPTFLAT */
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PROD_W-1:0] rows_s1[PORT_ROWS];

  for (genvar b = 0; b < COUNT_W; b++) begin : g_partial
    assign tree[0][b] = in_count[b] ? (PROD_W'(in_increment) << b) : '0;
  end

  // The first levels are reduced before the stage 1 register and the last four after it, so
  // the count and increment ports see only part of the tree.
  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int r = 0; r < PORT_ROWS; r++) begin
        rows_s1[r] <= tree[PORT_LEVELS][r];
      end
    end
  end

  for (genvar l = 0; l < TREE_LEVELS; l++) begin : g_level
    localparam int unsigned ROWS = rows_after(COUNT_W, l);
    localparam int unsigned TRIPLES = ROWS / 3;
    localparam int unsigned NEXT_ROWS = 2 * TRIPLES + ROWS % 3;

    for (genvar r = 0; r < COUNT_W; r++) begin : g_source
      if ((l == PORT_LEVELS) && (r < PORT_ROWS)) begin : g_held
        assign tree_in[l][r] = rows_s1[r];
      end else begin : g_direct
        assign tree_in[l][r] = tree[l][r];
      end
    end

    for (genvar t = 0; t < TRIPLES; t++) begin : g_compress
      assign tree[l+1][2*t] = tree_in[l][3*t] ^ tree_in[l][3*t+1] ^ tree_in[l][3*t+2];
      assign tree[l+1][2*t+1] = ((tree_in[l][3*t] & tree_in[l][3*t+1]) |
                                 (tree_in[l][3*t] & tree_in[l][3*t+2]) |
                                 (tree_in[l][3*t+1] & tree_in[l][3*t+2])) << 1;
    end
    for (genvar r = 3 * TRIPLES; r < ROWS; r++) begin : g_pass
      assign tree[l+1][r-TRIPLES] = tree_in[l][r];
    end
    for (genvar r = NEXT_ROWS; r < COUNT_W; r++) begin : g_unused
      assign tree[l+1][r] = '0;
    end
  end

  assign product_sum = tree[TREE_LEVELS][0];
  if (rows_after(COUNT_W, TREE_LEVELS) > 1) begin : g_two_rows
    assign product_carry = tree[TREE_LEVELS][1];
  end else begin : g_one_row
    assign product_carry = '0;
  end

  assign product_sum_wide = (HALF_W + PROD_HI_W)'(product_sum);
  assign product_carry_wide = (HALF_W + PROD_HI_W)'(product_carry);

  // TAT - t is formed after the stage 1 register, with the upper half taken both ways and
  // selected by the borrow of the lower.
  assign diff_lo = {1'b0, tat_s1[HALF_W-1:0]} - {1'b0, time_s1[HALF_W-1:0]};
  assign diff_hi = tat_s1[TAT_W-1:HALF_W] - time_s1[TAT_W-1:HALF_W];
  assign diff_hi_borrow = tat_s1[TAT_W-1:HALF_W] + ~time_s1[TAT_W-1:HALF_W];

  // STAGE 1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      tat_s1    <= in_tat;
      time_s1   <= in_time;
      limit_s1  <= in_limit;
      police_s1 <= in_police;
    end
  end

  // STAGE 2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      tat_s2 <= tat_s1;
      time_s2 <= time_s1;
      limit_s2 <= limit_s1;
      police_s2 <= police_s1;
      offset_s2 <= ROUND_UP - OFFSET_W'(limit_s1);
      diff_s2 <= {diff_lo[HALF_W] ? diff_hi_borrow : diff_hi, diff_lo[HALF_W-1:0]};
      product_sum_hi_s2 <= product_sum_wide[HALF_W+PROD_HI_W-1:HALF_W];
      product_carry_hi_s2 <= product_carry_wide[HALF_W+PROD_HI_W-1:HALF_W];
      {product_cy_s2, product_lo_s2} <= {1'b0, product_sum_wide[HALF_W-1:0]} +
                                        {1'b0, product_carry_wide[HALF_W-1:0]};
    end
  end

  // STAGE 3
  // The difference TAT - t is taken modulo 2^48, so its top bit says the arrival is past TAT.
  // The product is added at full width, so one past the bound cannot wrap into range.
  logic [PROD_HI_W-1:0] product_hi;

  assign product_hi = product_sum_hi_s2 + product_carry_hi_s2 + PROD_HI_W'(product_cy_s2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      tat_s3 <= tat_s2;
      police_s3 <= police_s2;
      offset_s3 <= offset_s2;
      base_s3 <= diff_s2[TAT_W-1] ? time_s2 : tat_s2;
      conform_s3 <= diff_s2[TAT_W-1] ||
                    ((diff_s2[TAT_W-1:RATE_W] == '0) && (diff_s2[RATE_W-1:0] <= limit_s2));
      product_s3 <= {product_hi[HALF_W-1:0], product_lo_s2};
      product_big_s3 <= (product_hi[PROD_HI_W-1:LEAD_BIT-HALF_W] != '0);
      lead_s3 <= diff_s2[TAT_W-1] ? '0 : diff_s2;
      bound_s3 <= {time_s2[TAT_W-1:LEAD_BIT] + 2'd1, time_s2[LEAD_BIT-1:0]};
    end
  end

  // STAGE 4
  // The release adds round-up minus limit as a third operand, so a carry-save row and one split
  // add give it in the same two stages as the TAT.
  logic [TAT_W-1:0] release_offset;
  logic [TAT_W-1:0] release_sum;
  logic [TAT_W-1:0] release_carry;
  logic [ HALF_W:0] release_lo;

  assign release_offset = {{(TAT_W - OFFSET_W) {offset_s3[OFFSET_W-1]}}, offset_s3};
  assign release_sum = base_s3 ^ product_s3 ^ release_offset;
  assign release_carry = ((base_s3 & product_s3) | (base_s3 & release_offset) |
                          (product_s3 & release_offset)) << 1;
  assign release_lo = {1'b0, release_sum[HALF_W-1:0]} + {1'b0, release_carry[HALF_W-1:0]};

  // BOUND AND ITS RELEASE
  // The lead plus the product reaches the bound when it carries into bit LEAD_BIT. A product
  // below 2^LEAD_BIT and a lead below 2^47 cannot carry past bit 47.
  // Only the carries of the lead sum are used.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [HALF_W:0] lead_lo;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [HALF_W:0] bound_release_lo;

  assign lead_lo = {1'b0, lead_s3[HALF_W-1:0]} + {1'b0, product_s3[HALF_W-1:0]};
  assign bound_release_lo = {1'b0, bound_s3[HALF_W-1:0]} + {1'b0, release_offset[HALF_W-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      tat_s4 <= tat_s3;
      police_s4 <= police_s3;
      conform_s4 <= conform_s3;
      base_hi_s4 <= base_s3[TAT_W-1:HALF_W];
      product_hi_s4 <= product_s3[TAT_W-1:HALF_W];
      {sum_cy_s4, sum_lo_s4} <= {1'b0, base_s3[HALF_W-1:0]} + {1'b0, product_s3[HALF_W-1:0]};
      release_sum_hi_s4 <= release_sum[TAT_W-1:HALF_W];
      release_carry_hi_s4 <= release_carry[TAT_W-1:HALF_W];
      release_lo_s4 <= release_lo[HALF_W-1:RATE_FRAC_W];
      release_cy_s4 <= release_lo[HALF_W];
      lead_hi_s4 <= lead_s3[TAT_W-1:HALF_W];
      lead_cy_s4 <= lead_lo[HALF_W];
      product_big_s4 <= product_big_s3;
      bound_s4 <= bound_s3;
      bound_offset_hi_s4 <= release_offset[TAT_W-1:HALF_W];
      bound_release_lo_s4 <= bound_release_lo[HALF_W-1:RATE_FRAC_W];
      bound_release_cy_s4 <= bound_release_lo[HALF_W];
    end
  end

  // STAGE 5
  /* verilator lint_off UNUSEDSIGNAL */
  logic [HALF_W-1:0] lead_hi;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              clamp;

  assign lead_hi = lead_hi_s4 + product_hi_s4 + HALF_W'(lead_cy_s4);
  assign clamp   = product_big_s4 || (lead_hi[HALF_W-1:LEAD_BIT-HALF_W] != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      conform_s5 <= conform_s4;
      clamped_s5 <= clamp && !(police_s4 && !conform_s4);
      if (clamp) begin
        release_s5 <= {
          bound_s4[TAT_W-1:HALF_W] + bound_offset_hi_s4 + HALF_W'(bound_release_cy_s4),
          bound_release_lo_s4
        };
      end else begin
        release_s5 <= {
          release_sum_hi_s4 + release_carry_hi_s4 + HALF_W'(release_cy_s4), release_lo_s4
        };
      end
      if (police_s4 && !conform_s4) begin
        tat_s5 <= tat_s4;
      end else if (clamp) begin
        tat_s5 <= bound_s4;
      end else begin
        tat_s5 <= {base_hi_s4 + product_hi_s4 + HALF_W'(sum_cy_s4), sum_lo_s4};
      end
    end
  end

  assign out_valid   = valid_s5;
  assign out_conform = conform_s5;
  assign out_tat     = tat_s5;
  assign out_release = release_s5;
  assign out_clamped = clamped_s5;

endmodule
