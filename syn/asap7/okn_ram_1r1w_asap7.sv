// Two-port RAM built from ASAP7 fakeregfile macros, tiled in width and depth.
module okn_ram_1r1w_asap7 #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 128,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  // MACRO CHOICE
  localparam int unsigned MACRO_W = 64;
  localparam int unsigned MACRO_D = (DEPTH <= 64) ? 64 : 128;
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
  logic              wr_en_in;
  logic [ADDR_W-1:0] wr_addr_in;
  logic [ WIDTH-1:0] wr_data_in;
  logic              rd_en_in;
  logic [ADDR_W-1:0] rd_addr_in;

  okn_buf_asap7 #(
      .WIDTH(2 + 2 * ADDR_W + WIDTH)
  ) u_in_buf (
      .in ({wr_en, rd_en, wr_addr, rd_addr, wr_data}),
      .out({wr_en_in, rd_en_in, wr_addr_in, rd_addr_in, wr_data_in})
  );

  logic [ROW_W-1:0] wr_row;
  logic [ROW_W-1:0] rd_row;
  logic [ROW_W-1:0] rd_row_s1;
  logic [PAD_W-1:0] rd_data_row[ROWS];

  if (ROWS > 1) begin : g_rows
    assign wr_row = ROW_W'(wr_addr_in >> MACRO_A);
    assign rd_row = ROW_W'(rd_addr_in >> MACRO_A);
  end else begin : g_one_row
    assign wr_row = '0;
    assign rd_row = '0;
  end

  always_ff @(posedge clk) begin
    if (rd_en_in) begin
      rd_row_s1 <= rd_row;
    end
  end

  // PIN BUFFERS
  logic [MACRO_A-1:0] wr_addr_pin[MACROS];
  logic [MACRO_A-1:0] rd_addr_pin[MACROS];
  logic [  WIDTH-1:0] wr_data_pin[  ROWS];

  okn_fanout_asap7 #(
      .WIDTH(MACRO_A),
      .LOADS(MACROS)
  ) u_wr_addr_fanout (
      .in (MACRO_A'(wr_addr_in)),
      .out(wr_addr_pin)
  );

  okn_fanout_asap7 #(
      .WIDTH(MACRO_A),
      .LOADS(MACROS)
  ) u_rd_addr_fanout (
      .in (MACRO_A'(rd_addr_in)),
      .out(rd_addr_pin)
  );

  okn_fanout_asap7 #(
      .WIDTH(WIDTH),
      .LOADS(ROWS)
  ) u_wr_data_fanout (
      .in (wr_data_in),
      .out(wr_data_pin)
  );

  // MACRO ARRAY
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic [PAD_W-1:0] wr_data_pad;
    logic             wr_row_en;
    logic             rd_row_en;
    logic             wr_en_pin   [COLS];
    logic             rd_en_pin   [COLS];

    assign wr_data_pad = PAD_W'(wr_data_pin[r]);
    assign wr_row_en   = wr_en_in && (wr_row == ROW_W'(r));
    assign rd_row_en   = rd_en_in && (rd_row == ROW_W'(r));

    okn_fanout_asap7 #(
        .WIDTH(1),
        .LOADS(COLS)
    ) u_wr_en_fanout (
        .in (wr_row_en),
        .out(wr_en_pin)
    );

    okn_fanout_asap7 #(
        .WIDTH(1),
        .LOADS(COLS)
    ) u_rd_en_fanout (
        .in (rd_row_en),
        .out(rd_en_pin)
    );

    for (genvar c = 0; c < COLS; c++) begin : g_col
      if (MACRO_D == 64) begin : g_m
        fakeregfile_64x64 u_macro (
            .wclk     (clk),
            .wen_in   (wr_en_pin[c]),
            .waddr_in (wr_addr_pin[r*COLS+c]),
            .wdata_in (wr_data_pad[c*MACRO_W+:MACRO_W]),
            .wmask_in ({MACRO_W{1'b1}}),
            .rclk     (clk),
            .ren_in   (rd_en_pin[c]),
            .raddr_in (rd_addr_pin[r*COLS+c]),
            .rdata_out(rd_data_row[r][c*MACRO_W+:MACRO_W])
        );
      end else begin : g_m
        fakeregfile_128x64 u_macro (
            .wclk     (clk),
            .wen_in   (wr_en_pin[c]),
            .waddr_in (wr_addr_pin[r*COLS+c]),
            .wdata_in (wr_data_pad[c*MACRO_W+:MACRO_W]),
            .wmask_in ({MACRO_W{1'b1}}),
            .rclk     (clk),
            .ren_in   (rd_en_pin[c]),
            .raddr_in (rd_addr_pin[r*COLS+c]),
            .rdata_out(rd_data_row[r][c*MACRO_W+:MACRO_W])
        );
      end
    end
  end

  assign rd_data = WIDTH'(rd_data_row[rd_row_s1]);

endmodule
