// Behavioural model of the ASAP7 fakeregfile_64x64 macro for gate-level simulation.
module fakeregfile_64x64 #(
    localparam int unsigned DEPTH  = 64,
    localparam int unsigned DATA_W = 64,
    localparam int unsigned ADDR_W = 6
) (
    input  logic              wclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [DATA_W-1:0] wdata_in,
    input  logic [DATA_W-1:0] wmask_in,
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [DATA_W-1:0] rdata_out
);

  logic [DATA_W-1:0] mem[DEPTH];

  // WRITE PORT
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // READ PORT
  // With one clock on both ports, a read of the address being written returns the old data.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
