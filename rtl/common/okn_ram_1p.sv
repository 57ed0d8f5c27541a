// Single-port RAM wrapper with one cycle of read latency.
module okn_ram_1p #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

`ifdef OKN_ASAP7_MACROS
  // Arrays above 1,024 bits go to macros. In flops a 64 x 32 array maps to 11,358 cells and
  // 1,620 um2, nearly five times one 256 x 32 macro, and an array of 1,024 bits or
  // fewer would leave most of a macro empty.
  localparam int unsigned FLOP_MAX_BITS = 1024;
  localparam bit UseMacro = (WIDTH * DEPTH > FLOP_MAX_BITS);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
`ifdef OKN_ASAP7_MACROS
    okn_ram_1p_asap7 #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_macro (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );
`endif
  end else begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem_q[addr] <= wdata;
      end
      if (en && !we) begin
        rdata_q <= mem_q[addr];
      end
    end

    assign rdata = rdata_q;
  end

endmodule
