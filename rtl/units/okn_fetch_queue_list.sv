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
  typedef logic [COUNT_W-1:0] count_t;

  qidx_t next_q[NUM_QUEUES];
  qidx_t head_q;
  qidx_t tail_q;
  count_t count_q;
  logic first_valid_s1;
  qidx_t first_idx_s1;
  logic pop_fire;
  logic first_taken;
  logic first_join;
  logic list_left;
  qidx_t second_idx;

  // FIRST PUSH
  // The first push arrives late in its cycle, so it is registered and joins the list a cycle
  // later. Meanwhile it shows as the head of an empty list, and a pop then takes it directly.
  // The second push of that cycle therefore enters behind it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_valid_s1 <= 1'b0;
    end else if (clear) begin
      first_valid_s1 <= 1'b0;
    end else begin
      first_valid_s1 <= first_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (first_valid) begin
      first_idx_s1 <= qidx_t'(first_qid);
    end
  end

  assign second_idx  = qidx_t'(second_qid);

  assign head_valid  = (count_q != '0) || first_valid_s1;
  assign head_qid    = qid_t'((count_q != '0) ? head_q : first_idx_s1);
  assign pop_fire    = pop && head_valid;
  assign first_taken = pop_fire && (count_q == '0);
  assign first_join  = first_valid_s1 && !first_taken;
  assign list_left   = (count_q > COUNT_W'(1)) || ((count_q == COUNT_W'(1)) && !pop_fire);

  // LINKS
  // A link is written on any push, even into an empty list, behind a leaving last entry, or
  // from a first push that the pop takes. Such a link belongs to an entry that has no follower,
  // so it is never read before the next follower writes it again.
  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (first_valid_s1 && second_valid && (first_idx_s1 == QIDX_W'(q))) begin
        next_q[q] <= second_idx;
      end else if ((first_valid_s1 || second_valid) && (tail_q == QIDX_W'(q))) begin
        next_q[q] <= first_valid_s1 ? first_idx_s1 : second_idx;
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
      if (list_left) begin
        if (pop_fire) begin
          head_q <= next_q[head_q];
        end
      end else if (first_join) begin
        head_q <= first_idx_s1;
      end else if (second_valid) begin
        head_q <= second_idx;
      end
      if (second_valid) begin
        tail_q <= second_idx;
      end else if (first_join) begin
        tail_q <= first_idx_s1;
      end
      if ((count_q != '0) && pop_fire) begin
        count_q <= count_q - 1'b1 + COUNT_W'(first_join) + COUNT_W'(second_valid);
      end else begin
        count_q <= count_q + COUNT_W'(first_join) + COUNT_W'(second_valid);
      end
    end
  end

endmodule
