// Per-queue state RAM with read copies and a written bit for every word.
module okn_queue_state_ram #(
    parameter  int unsigned WIDTH  = 12,
    parameter  int unsigned DEPTH  = 129,
    parameter  int unsigned READS  = 1,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // WRITE AND FORGET
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic [ WIDTH-1:0] wr_data,
    input logic              forget_en,   // the queue was created again
    input logic [ADDR_W-1:0] forget_addr,

    // READ COPIES
    input  logic [READS-1:0]             rd_en,
    input  logic [READS-1:0][ADDR_W-1:0] rd_addr,
    output logic [READS-1:0][ WIDTH-1:0] rd_data
);

  // WRITTEN BITS
  logic [DEPTH-1:0] written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else if (clear) begin
      written_q <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (forget_en && (forget_addr == ADDR_W'(i))) begin
          written_q[i] <= 1'b0;
        end else if (wr_en && (wr_addr == ADDR_W'(i))) begin
          written_q[i] <= 1'b1;
        end
      end
    end
  end

  // COPIES
  // A word counts as zero unless its bit is set both when it is read and when
  // the data is used, so a first write in the read cycle does not expose the
  // old contents to a reader without a bypass.
  for (genvar r = 0; r < READS; r++) begin : g_copy
    logic [ WIDTH-1:0] ram_data;
    logic [ADDR_W-1:0] addr_q;
    logic              written_at_read_q;

    okn_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en[r]),
        .rd_addr(rd_addr[r]),
        .rd_data(ram_data)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        addr_q            <= '0;
        written_at_read_q <= 1'b0;
      end else if (clear) begin
        written_at_read_q <= 1'b0;
      end else if (rd_en[r]) begin
        addr_q            <= rd_addr[r];
        written_at_read_q <= written_q[rd_addr[r]];
      end
    end

    assign rd_data[r] = (written_at_read_q && written_q[addr_q]) ? ram_data : '0;
  end

endmodule
