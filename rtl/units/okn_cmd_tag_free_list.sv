// Command tag free list: never-used tags from a counter, released tags from a RAM FIFO.
module okn_cmd_tag_free_list
  import okn_pkg::*;
#(
    parameter  int unsigned NUM_CMD_TAGS = 1024,
    localparam int unsigned FRESH_W      = $clog2(NUM_CMD_TAGS + 1),
    localparam int unsigned PTR_W        = $clog2(NUM_CMD_TAGS)
) (
    input  logic     clk,
    input  logic     rst_n,
    input  logic     clear,
    input  logic     release_valid,
    input  cmd_tag_t release_tag,
    input  logic     pop,
    output cmd_tag_t pop_tag,
    output logic     available
);

  localparam int unsigned OUT_DEPTH = 3;

  logic     [FRESH_W-1:0] fresh_q;
  logic                   fresh_left;
  logic     [  PTR_W-1:0] wr_ptr_q;
  logic     [  PTR_W-1:0] rd_ptr_q;
  logic     [FRESH_W-1:0] ram_count_q;
  logic                   read_s1;
  logic                   ram_read;
  cmd_tag_t               ram_rd_data;
  logic                   out_valid;
  cmd_tag_t               out_tag;
  logic                   out_pop;
  logic     [        1:0] out_count;

  // The output FIFO is only ever pushed when it has room, and it never holds more than exist.
  logic                   out_push_ready_unused;

  assign fresh_left = (fresh_q != FRESH_W'(NUM_CMD_TAGS));
  assign available = fresh_left || out_valid;
  assign pop_tag = fresh_left ? cmd_tag_t'(fresh_q) : out_tag;
  assign out_pop = pop && !fresh_left;

  // A read is started while the words already buffered or in flight, less this cycle's pop, leave
  // a free entry, so the list keeps up with one pop every cycle.
  assign ram_read   = (ram_count_q != '0)
      && ((3'(out_count) + 3'(read_s1) - 3'(out_pop && out_valid)) < 3'(OUT_DEPTH));

  // NEVER-USED TAGS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= '0;
    end else if (clear) begin
      fresh_q <= '0;
    end else if (pop && fresh_left) begin
      fresh_q <= fresh_q + 1'b1;
    end
  end

  // RELEASED TAGS
  okn_ram_1r1w #(
      .WIDTH(CMD_TAG_W),
      .DEPTH(NUM_CMD_TAGS)
  ) u_ram (
      .clk    (clk),
      .wr_en  (release_valid),
      .wr_addr(wr_ptr_q),
      .wr_data(release_tag),
      .rd_en  (ram_read),
      .rd_addr(rd_ptr_q),
      .rd_data(ram_rd_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      ram_count_q <= '0;
      read_s1     <= 1'b0;
    end else if (clear) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      ram_count_q <= '0;
      read_s1     <= 1'b0;
    end else begin
      read_s1 <= ram_read;
      if (release_valid) begin
        wr_ptr_q <= (wr_ptr_q == PTR_W'(NUM_CMD_TAGS - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_q <= (rd_ptr_q == PTR_W'(NUM_CMD_TAGS - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      if (release_valid != ram_read) begin
        ram_count_q <= release_valid ? ram_count_q + 1'b1 : ram_count_q - 1'b1;
      end
    end
  end

  // OUTPUT BUFFER
  okn_fifo #(
      .WIDTH(CMD_TAG_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .push_valid(read_s1),
      .push_ready(out_push_ready_unused),
      .push_data (ram_rd_data),
      .pop_valid (out_valid),
      .pop_ready (out_pop),
      .pop_data  (out_tag),
      .count     (out_count)
  );

endmodule
