// Flop FIFO whose head entry sits in a register of its own, so the pop side is driven from flops.
module okn_fifo_head #(
    parameter  int unsigned WIDTH = 8,
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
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

  localparam int unsigned STORE_DEPTH = DEPTH - 1;
  localparam int unsigned PTR_W = (STORE_DEPTH > 1) ? $clog2(STORE_DEPTH) : 1;

  logic             head_valid_q;
  logic [WIDTH-1:0] head_q;
  logic [WIDTH-1:0] mem_q         [STORE_DEPTH];
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [CNT_W-1:0] store_count_q;
  logic             store_valid;
  logic             head_free;
  logic             push_fire;
  logic             direct;
  logic             store_push;
  logic             store_pop;

  // An entry reaches the head a cycle after its push, as it would through okn_fifo, and the
  // storage behind the head is one entry shorter, so the depth is the same. Every push writes
  // the storage, and the write pointer moves only when the entry stays there, so pop_ready
  // never reaches the storage write enables.
  assign store_valid = store_count_q != '0;
  assign head_free   = !head_valid_q || pop_ready;
  assign push_ready  = !head_valid_q || (store_count_q != CNT_W'(STORE_DEPTH));
  assign push_fire   = push_valid && push_ready;
  assign direct      = push_fire && head_free && !store_valid;
  assign store_push  = push_fire && !direct;
  assign store_pop   = store_valid && head_free;
  assign pop_valid   = head_valid_q;
  assign pop_data    = head_q;
  assign count       = store_count_q + CNT_W'(head_valid_q);

  // STORAGE
  always_ff @(posedge clk) begin
    if (push_fire) mem_q[wr_ptr_q] <= push_data;
  end

  // POINTERS AND HEAD
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q      <= '0;
      rd_ptr_q      <= '0;
      store_count_q <= '0;
      head_valid_q  <= 1'b0;
    end else if (clear) begin
      wr_ptr_q      <= '0;
      rd_ptr_q      <= '0;
      store_count_q <= '0;
      head_valid_q  <= 1'b0;
    end else begin
      if (store_push) begin
        wr_ptr_q <= (wr_ptr_q == PTR_W'(STORE_DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (store_pop) begin
        rd_ptr_q <= (rd_ptr_q == PTR_W'(STORE_DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      if (store_push != store_pop) begin
        store_count_q <= store_push ? store_count_q + 1'b1 : store_count_q - 1'b1;
      end
      if (head_free) head_valid_q <= store_valid || direct;
    end
  end

  always_ff @(posedge clk) begin
    if (head_free && (store_valid || direct)) head_q <= store_valid ? mem_q[rd_ptr_q] : push_data;
  end

endmodule
