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

  localparam int unsigned MACROS = ROWS * COLS;

  // INPUT BUFFERS
  // The flow maps each kept module with its own ABC run, which never buffers a net that leaves
  // the module. Every input therefore enters through one buffer, so the driver in the parent
  // sees one pin of this wrapper however many macros and gates are behind it.
  logic              en_in;
  logic              we_in;
  logic [ADDR_W-1:0] addr_in;
  logic [ WIDTH-1:0] wdata_in;

  okn_buf_asap7 #(
      .WIDTH(2 + ADDR_W + WIDTH)
  ) u_in_buf (
      .in ({en, we, addr, wdata}),
      .out({en_in, we_in, addr_in, wdata_in})
  );

  logic [ROW_W-1:0] row_sel;
  logic [ROW_W-1:0] row_sel_s1;
  logic [PAD_W-1:0] rdata_row  [ROWS];

  if (ROWS > 1) begin : g_rows
    assign row_sel = ROW_W'(addr_in >> MACRO_A);
  end else begin : g_one_row
    assign row_sel = '0;
  end

  always_ff @(posedge clk) begin
    if (en_in && !we_in) begin
      row_sel_s1 <= row_sel;
    end
  end

  // PIN BUFFERS
  logic [MACRO_A-1:0] addr_pin [MACROS];
  logic               we_pin   [MACROS];
  logic [  WIDTH-1:0] wdata_pin[  ROWS];

  okn_fanout_asap7 #(
      .WIDTH(MACRO_A),
      .LOADS(MACROS)
  ) u_addr_fanout (
      .in (MACRO_A'(addr_in)),
      .out(addr_pin)
  );

  okn_fanout_asap7 #(
      .WIDTH(1),
      .LOADS(MACROS)
  ) u_we_fanout (
      .in (we_in),
      .out(we_pin)
  );

  okn_fanout_asap7 #(
      .WIDTH(WIDTH),
      .LOADS(ROWS)
  ) u_wdata_fanout (
      .in (wdata_in),
      .out(wdata_pin)
  );

  // MACRO ARRAY
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic [PAD_W-1:0] wdata_pad;
    logic             row_en;
    logic             ce_pin    [COLS];

    assign wdata_pad = PAD_W'(wdata_pin[r]);
    assign row_en    = en_in && (row_sel == ROW_W'(r));

    okn_fanout_asap7 #(
        .WIDTH(1),
        .LOADS(COLS)
    ) u_ce_fanout (
        .in (row_en),
        .out(ce_pin)
    );

    for (genvar c = 0; c < COLS; c++) begin : g_col
      if (KIND == KIND_2048X39) begin : g_m
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (ce_pin[c]),
            .we_in  (we_pin[r*COLS+c]),
            .addr_in(addr_pin[r*COLS+c]),
            .wd_in  (wdata_pad[c*MACRO_W+:MACRO_W]),
            .rd_out (rdata_row[r][c*MACRO_W+:MACRO_W])
        );
      end else if (KIND == KIND_256X256) begin : g_m
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (ce_pin[c]),
            .we_in  (we_pin[r*COLS+c]),
            .addr_in(addr_pin[r*COLS+c]),
            .wd_in  (wdata_pad[c*MACRO_W+:MACRO_W]),
            .rd_out (rdata_row[r][c*MACRO_W+:MACRO_W])
        );
      end else begin : g_m
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (ce_pin[c]),
            .we_in  (we_pin[r*COLS+c]),
            .addr_in(addr_pin[r*COLS+c]),
            .wd_in  (wdata_pad[c*MACRO_W+:MACRO_W]),
            .rd_out (rdata_row[r][c*MACRO_W+:MACRO_W])
        );
      end
    end
  end

  assign rdata = WIDTH'(rdata_row[row_sel_s1]);

endmodule
