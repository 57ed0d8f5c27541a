// Behavioural model of the ASAP7 fakeram7_256x256 macro for gate-level simulation.
module fakeram7_256x256 #(
    localparam int unsigned DEPTH  = 256,
    localparam int unsigned DATA_W = 256,
    localparam int unsigned ADDR_W = 8
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [DATA_W-1:0] wd_in,
    output logic [DATA_W-1:0] rd_out
);

  logic [DATA_W-1:0] mem[DEPTH];

  // Read data holds through a write cycle, as the flop model in okn_ram_1p does.
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
