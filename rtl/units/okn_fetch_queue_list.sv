// Linked list of queue numbers in arrival order, two pushes and one pop per cycle.
module okn_fetch_queue_list
  import okn_pkg::*;
#(
    parameter  int unsigned NUM_QUEUES = 129,
    localparam int unsigned QIDX_W     = $clog2(NUM_QUEUES),
    localparam int unsigned COUNT_W    = $clog2(NUM_QUEUES + 1)
) (
    input  logic clk,
    input  logic rst_n,
    input  logic clear,
    input  logic first_valid,
    input  qid_t first_qid,
    input  logic second_valid,
    input  qid_t second_qid,
    output logic head_valid,
    output qid_t head_qid,
    input  logic pop
);

  typedef logic [QIDX_W-1:0] qidx_t;

  qidx_t               next_q          [NUM_QUEUES];
  qidx_t               head_q;
  qidx_t               tail_q;
  logic  [COUNT_W-1:0] count_q;
  logic                pop_fire;
  logic                empty_after_pop;
  logic  [        1:0] push_count;
  qidx_t               lead;
  qidx_t               trail;
  logic                link_tail;
  logic                link_pair;
  qidx_t               first_idx;
  qidx_t               second_idx;

  assign first_idx       = qidx_t'(first_qid);
  assign second_idx      = qidx_t'(second_qid);

  assign head_valid      = (count_q != '0);
  assign head_qid        = qid_t'(head_q);
  assign pop_fire        = pop && head_valid;
  assign empty_after_pop = (count_q == '0) || ((count_q == COUNT_W'(1)) && pop_fire);
  assign push_count      = {1'b0, first_valid} + {1'b0, second_valid};
  assign lead            = first_valid ? first_idx : second_idx;
  assign trail           = second_valid ? second_idx : first_idx;

  // A push behind a surviving tail links from it, and a double push links the pair.
  assign link_tail       = (push_count != 2'd0) && !empty_after_pop;
  assign link_pair       = first_valid && second_valid;

  // LINKS
  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (link_pair && (first_idx == QIDX_W'(q))) begin
        next_q[q] <= second_idx;
      end else if (link_tail && (tail_q == QIDX_W'(q))) begin
        next_q[q] <= lead;
      end
    end
  end

  // HEAD, TAIL AND COUNT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else if (clear) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (empty_after_pop && (push_count != 2'd0)) begin
        head_q <= lead;
      end else if (pop_fire) begin
        head_q <= next_q[head_q];
      end
      if (push_count != 2'd0) begin
        tail_q <= trail;
      end
      if (pop_fire || (push_count != 2'd0)) begin
        count_q <= count_q - COUNT_W'(pop_fire) + COUNT_W'(push_count);
      end
    end
  end

endmodule
