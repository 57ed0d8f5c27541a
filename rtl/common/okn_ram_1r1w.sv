// Two-port RAM wrapper, one write and one read port, one cycle of read latency.
module okn_ram_1r1w #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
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

  // A read and a write to one address in one cycle return the old data.

`ifdef OKN_ASAP7_MACROS
  // Arrays above 1,024 bits go to macros. In flops a 64 x 32 array maps to 11,358 cells and
  // 1,620 um2, seven times one 64 x 64 register file macro, and an array of 1,024 bits or
  // fewer would leave most of a macro empty.
  localparam int unsigned FLOP_MAX_BITS = 1024;
  localparam bit UseMacro = (WIDTH * DEPTH > FLOP_MAX_BITS);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
`ifdef OKN_ASAP7_MACROS
    okn_ram_1r1w_asap7 #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_macro (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );
`endif
  end else begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem_q[wr_addr] <= wr_data;
      end
      if (rd_en) begin
        rd_data_q <= mem_q[rd_addr];
      end
    end

    assign rd_data = rd_data_q;
  end

endmodule
