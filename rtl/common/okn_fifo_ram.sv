// Deep FIFO in a two-port RAM with a three-entry output buffer.
module okn_fifo_ram #(
    parameter  int unsigned WIDTH = 16,
    parameter  int unsigned DEPTH = 1024,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned CNT_W = $clog2(DEPTH + 3)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clear,
    input  logic             push_valid,
    output logic             push_ready,
    input  logic [WIDTH-1:0] push_data,
    output logic             pop_valid,
    input  logic             pop_ready,
    output logic [WIDTH-1:0] pop_data,
    output logic [CNT_W-1:0] count
);

  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [CNT_W-1:0] ram_count_q;
  logic [CNT_W-1:0] count_q;
  logic             read_s1;
  logic [WIDTH-1:0] ram_rd_data;
  logic             push_fire;
  logic             ram_read;
  logic [      1:0] out_count;
  logic [      1:0] out_pending;
  logic             out_push_ready;
  logic             out_push_ready_unused;

  assign push_ready  = (count_q < CNT_W'(DEPTH));
  assign push_fire   = push_valid && push_ready;
  assign count       = count_q;

  // Three entries let a read start every cycle while the consumer pops every cycle,
  // without a path from pop_ready to the RAM.
  assign out_pending = out_count + {1'b0, read_s1};
  assign ram_read    = (ram_count_q != '0) && (out_pending < 2'd3);

  okn_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push_fire),
      .wr_addr(wr_ptr_q),
      .wr_data(push_data),
      .rd_en  (ram_read),
      .rd_addr(rd_ptr_q),
      .rd_data(ram_rd_data)
  );

  // OUTPUT BUFFER
  okn_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(3)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .push_valid(read_s1),
      .push_ready(out_push_ready),
      .push_data (ram_rd_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (out_count)
  );

  assign out_push_ready_unused = out_push_ready;

  // POINTERS AND COUNTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      ram_count_q <= '0;
      count_q     <= '0;
      read_s1     <= 1'b0;
    end else if (clear) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      ram_count_q <= '0;
      count_q     <= '0;
      read_s1     <= 1'b0;
    end else begin
      read_s1 <= ram_read;
      if (push_fire) begin
        wr_ptr_q <= (wr_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_q <= (rd_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      if (push_fire != ram_read) begin
        ram_count_q <= push_fire ? ram_count_q + 1'b1 : ram_count_q - 1'b1;
      end
      if (push_fire != (pop_valid && pop_ready)) begin
        count_q <= push_fire ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

endmodule
