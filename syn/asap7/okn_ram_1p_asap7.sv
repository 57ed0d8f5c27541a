// Single-port RAM built from ASAP7 fakeram macros, tiled in width and depth.
module okn_ram_1p_asap7 #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 2048,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // MACRO CHOICE
  localparam int unsigned KIND_2048X39 = 0;
  localparam int unsigned KIND_256X256 = 1;
  localparam int unsigned KIND_256X32 = 2;
  localparam int unsigned KIND = (DEPTH >= 2048 && WIDTH <= 39) ? KIND_2048X39 :
                                 (WIDTH >= 128) ? KIND_256X256 : KIND_256X32;
  localparam int unsigned MACRO_W = (KIND == KIND_2048X39) ? 39 : (KIND == KIND_256X256) ? 256 : 32;
  localparam int unsigned MACRO_D = (KIND == KIND_2048X39) ? 2048 : 256;
  localparam int unsigned MACRO_A = $clog2(MACRO_D);
  localparam int unsigned COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PAD_W = COLS * MACRO_W;

  logic [  PAD_W-1:0] wdata_pad;
  logic [  PAD_W-1:0] rdata_row  [ROWS];
  logic [  ROW_W-1:0] row_sel;
  logic [  ROW_W-1:0] row_sel_s1;
  logic [MACRO_A-1:0] macro_addr;

  assign wdata_pad  = PAD_W'(wdata);
  assign macro_addr = MACRO_A'(addr);

  if (ROWS > 1) begin : g_rows
    assign row_sel = ROW_W'(addr >> MACRO_A);
  end else begin : g_one_row
    assign row_sel = '0;
  end

  always_ff @(posedge clk) begin
    if (en && !we) begin
      row_sel_s1 <= row_sel;
    end
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic row_en;
    assign row_en = en && (row_sel == ROW_W'(r));
    for (genvar c = 0; c < COLS; c++) begin : g_col
      if (KIND == KIND_2048X39) begin : g_m
        fakeram7_2048x39 u_macro (
            .clk   (clk),
            .ce_in (row_en),
            .we_in (we),
            .addr_in(macro_addr),
            .wd_in (wdata_pad[c*MACRO_W+:MACRO_W]),
            .rd_out(rdata_row[r][c*MACRO_W+:MACRO_W])
        );
      end else if (KIND == KIND_256X256) begin : g_m
        fakeram7_256x256 u_macro (
            .clk   (clk),
            .ce_in (row_en),
            .we_in (we),
            .addr_in(macro_addr),
            .wd_in (wdata_pad[c*MACRO_W+:MACRO_W]),
            .rd_out(rdata_row[r][c*MACRO_W+:MACRO_W])
        );
      end else begin : g_m
        fakeram7_256x32 u_macro (
            .clk   (clk),
            .ce_in (row_en),
            .we_in (we),
            .addr_in(macro_addr),
            .wd_in (wdata_pad[c*MACRO_W+:MACRO_W]),
            .rd_out(rdata_row[r][c*MACRO_W+:MACRO_W])
        );
      end
    end
  end

  assign rdata = WIDTH'(rdata_row[row_sel_s1]);

endmodule
