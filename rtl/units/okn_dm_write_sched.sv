// Write scheduler: a list of waiting Write tags per group, groups served round robin one chunk a turn.
module okn_dm_write_sched
  import okn_pkg::*;
#(
    parameter int unsigned NUM_CMD_TAGS = 1024,
    parameter int unsigned NUM_GROUPS   = 64
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_clear,

    // new Writes
    input  logic     enq_valid,
    output logic     enq_ready,
    input  cmd_tag_t enq_tag,
    input  group_t   enq_group,

    // Writes with chunks left after their turn, back to the head of their group
    input  logic     requeue_valid,
    output logic     requeue_ready,
    input  cmd_tag_t requeue_tag,
    input  group_t   requeue_group,
    input  logic     requeue_first,

    // next turn, tag and group valid with pop_fire
    output logic     sched_any,
    input  logic     pop_req,
    output logic     pop_fire,
    output cmd_tag_t pop_tag,
    output group_t   pop_group,
    output logic     pop_first
);

  localparam int unsigned TAG_IDX_W = $clog2(NUM_CMD_TAGS);
  localparam int unsigned GROUP_IDX_W = $clog2(NUM_GROUPS);

  typedef struct packed {
    cmd_tag_t tag;
    logic     first;  // the tag has not had a turn yet
  } link_t;

  // LIST STATE
  logic     [ NUM_GROUPS-1:0] busy_q;
  cmd_tag_t [ NUM_GROUPS-1:0] head_q;
  logic     [ NUM_GROUPS-1:0] head_first_q;
  cmd_tag_t [ NUM_GROUPS-1:0] tail_q;
  logic     [GROUP_IDX_W-1:0] rr_q;
  logic                       pop_s1;
  logic     [GROUP_IDX_W-1:0] pop_group_s1;

  // ROUND ROBIN PICK
  logic     [GROUP_IDX_W-1:0] pick;
  logic                       pick_found;

  always_comb begin
    pick = '0;
    pick_found = 1'b0;
    for (int i = NUM_GROUPS - 1; i >= 0; i--) begin
      logic [GROUP_IDX_W-1:0] group;
      group = rr_q + GROUP_IDX_W'(i);
      if (busy_q[group]) begin
        pick = group;
        pick_found = 1'b1;
      end
    end
  end

  // OPERATIONS
  // A pop reads the next pointer and writes the head a cycle later. Pushes wait through both
  // cycles, so a push never meets a half-updated list.
  logic push_valid;
  link_t push_link;
  logic [GROUP_IDX_W-1:0] push_group;
  link_t next_rdata;

  assign sched_any = |busy_q;
  assign pop_fire = pop_req && pick_found && !pop_s1;
  assign pop_tag = head_q[pick];
  assign pop_group = group_t'(pick);
  assign pop_first = head_first_q[pick];

  assign requeue_ready = !pop_fire && !pop_s1;
  assign enq_ready = !pop_fire && !pop_s1 && !requeue_valid;
  assign push_valid = (requeue_valid && requeue_ready) || (enq_valid && enq_ready);
  assign push_link.tag = requeue_valid ? requeue_tag : enq_tag;
  assign push_link.first = requeue_valid ? requeue_first : 1'b1;
  assign push_group = GROUP_IDX_W'(requeue_valid ? requeue_group : enq_group);

  // A requeued Write goes in front of its group's head, a new one behind its tail.
  logic     next_wr;
  cmd_tag_t next_wr_addr;
  link_t    next_wr_data;

  assign next_wr = push_valid && busy_q[push_group];
  assign next_wr_addr = requeue_valid ? requeue_tag : tail_q[push_group];
  assign next_wr_data.tag = requeue_valid ? head_q[push_group] : enq_tag;
  assign next_wr_data.first = requeue_valid ? head_first_q[push_group] : 1'b1;

  okn_ram_1r1w #(
      .WIDTH($bits(link_t)),
      .DEPTH(NUM_CMD_TAGS)
  ) u_next_ram (
      .clk    (clk),
      .wr_en  (next_wr),
      .wr_addr(next_wr_addr[TAG_IDX_W-1:0]),
      .wr_data(next_wr_data),
      .rd_en  (pop_fire),
      .rd_addr(head_q[pick][TAG_IDX_W-1:0]),
      .rd_data(next_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q       <= '0;
      head_q       <= '0;
      head_first_q <= '0;
      tail_q       <= '0;
      rr_q         <= '0;
      pop_s1       <= 1'b0;
      pop_group_s1 <= '0;
    end else if (ctrl_all_clear) begin
      busy_q       <= '0;
      head_q       <= '0;
      head_first_q <= '0;
      tail_q       <= '0;
      rr_q         <= '0;
      pop_s1       <= 1'b0;
      pop_group_s1 <= '0;
    end else begin
      if (pop_fire || pop_s1) pop_s1 <= pop_fire;
      if (pop_fire) begin
        pop_group_s1 <= pick;
        rr_q <= pick + 1'b1;
      end

      if (pop_s1) begin
        if (head_q[pop_group_s1] == tail_q[pop_group_s1]) begin
          busy_q[pop_group_s1] <= 1'b0;
        end else begin
          head_q[pop_group_s1] <= next_rdata.tag;
          head_first_q[pop_group_s1] <= next_rdata.first;
        end
      end

      if (push_valid) begin
        if (!busy_q[push_group] || !requeue_valid) tail_q[push_group] <= push_link.tag;
        if (!busy_q[push_group] || requeue_valid) begin
          head_q[push_group] <= push_link.tag;
          head_first_q[push_group] <= push_link.first;
        end
        if (!busy_q[push_group]) busy_q[push_group] <= 1'b1;
      end
    end
  end

endmodule
