// Write scheduler: a Write list per group and a firmware task list, served round robin.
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
    input  logic     enq_task,

    // Writes with chunks left after their turn, back to the head of their group
    input  logic     requeue_valid,
    output logic     requeue_ready,
    input  cmd_tag_t requeue_tag,
    input  group_t   requeue_group,
    input  logic     requeue_task,
    input  logic     requeue_first,

    // next turn, tag and group valid with pop_fire
    output logic     sched_any,
    input  logic     pop_req,
    input  logic     pop_idle,
    output logic     pop_fire,
    output cmd_tag_t pop_tag,
    output group_t   pop_group,
    output logic     pop_task,
    output logic     pop_first
);

  localparam int unsigned TAG_IDX_W = $clog2(NUM_CMD_TAGS);
  localparam int unsigned NUM_MEMBERS = NUM_GROUPS + 1;  // the groups, then firmware tasks
  localparam int unsigned MEMBER_IDX_W = $clog2(NUM_MEMBERS);
  localparam int unsigned TASK_MEMBER = NUM_GROUPS;
  localparam int unsigned BLOCK_SIZE = 8;
  localparam int unsigned NUM_BLOCKS = (NUM_MEMBERS + BLOCK_SIZE - 1) / BLOCK_SIZE;
  localparam int unsigned PADDED_MEMBERS = NUM_BLOCKS * BLOCK_SIZE;
  localparam int unsigned BLOCK_IDX_W = (NUM_BLOCKS > 1) ? $clog2(NUM_BLOCKS) : 1;
  localparam int unsigned IN_BLOCK_W = $clog2(BLOCK_SIZE);

  typedef logic [MEMBER_IDX_W-1:0] member_idx_t;
  typedef logic [NUM_MEMBERS-1:0] member_vec_t;

  typedef struct packed {
    cmd_tag_t tag;
    logic     first;  // the tag has not had a turn yet
  } link_t;

  // LIST STATE
  member_vec_t                   busy_q;
  cmd_tag_t    [NUM_MEMBERS-1:0] head_q;
  member_vec_t                   head_first_q;
  cmd_tag_t    [NUM_MEMBERS-1:0] tail_q;
  member_vec_t                   ahead_q;  // members at or after the round robin pointer
  logic                          pop_s1;
  member_idx_t                   pop_member_s1;

  // PICK
  // Lowest busy member inside each block of eight, then the lowest block. Both searches run
  // twice, once over the members at or after the pointer and once over all of them.
  function automatic logic [IN_BLOCK_W-1:0] first_in_block(input logic [BLOCK_SIZE-1:0] bits);
    first_in_block = '0;
    for (int i = BLOCK_SIZE - 1; i >= 0; i--) begin
      if (bits[i]) first_in_block = IN_BLOCK_W'(i);
    end
  endfunction

  function automatic logic [BLOCK_IDX_W-1:0] first_block(input logic [NUM_BLOCKS-1:0] bits);
    first_block = '0;
    for (int i = NUM_BLOCKS - 1; i >= 0; i--) begin
      if (bits[i]) first_block = BLOCK_IDX_W'(i);
    end
  endfunction

  function automatic member_idx_t first_member(input logic [PADDED_MEMBERS-1:0] bits);
    logic [ NUM_BLOCKS-1:0]                 block_any;
    logic [ NUM_BLOCKS-1:0][IN_BLOCK_W-1:0] block_first;
    logic [BLOCK_IDX_W-1:0]                 block;
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      block_any[b]   = |bits[b*BLOCK_SIZE+:BLOCK_SIZE];
      block_first[b] = first_in_block(bits[b*BLOCK_SIZE+:BLOCK_SIZE]);
    end
    block = first_block(block_any);
    first_member = member_idx_t'({block, block_first[block]});
  endfunction

  logic        [PADDED_MEMBERS-1:0] busy_padded;
  logic        [PADDED_MEMBERS-1:0] ahead_padded;
  logic                             any_ahead;
  member_idx_t                      pick_ahead;
  member_idx_t                      pick_wrap;
  member_idx_t                      pick_next;
  logic                             pick_found_next;

  assign busy_padded  = PADDED_MEMBERS'(busy_q);
  assign ahead_padded = PADDED_MEMBERS'(busy_q & ahead_q);
  assign any_ahead    = |ahead_padded;
  assign pick_ahead   = first_member(ahead_padded);
  assign pick_wrap    = first_member(busy_padded);

  // OPERATIONS
  // A pop reads the next pointer and writes the head a cycle later. Pushes wait through both
  // cycles, so a push never meets a half-updated list.
  logic        push_valid;
  link_t       push_link;
  member_idx_t push_member;
  logic        push_new_member;
  link_t       next_rdata;
  member_idx_t pick_q;
  logic        pick_found_q;
  logic        pick_ok_q;
  cmd_tag_t    pick_tag_q;  // head of the picked member
  logic        pick_first_q;

  function automatic member_idx_t member_of(input group_t group, input logic is_task);
    return is_task ? member_idx_t'(TASK_MEMBER) : member_idx_t'(group);
  endfunction

  // The group of a task turn is zero and is not used.
  assign sched_any = |busy_q;
  assign pop_fire = pop_req && pick_found_q && pick_ok_q && !pop_s1;
  assign pop_tag = pick_tag_q;
  assign pop_task = pick_q == member_idx_t'(TASK_MEMBER);
  assign pop_group = pop_task ? '0 : group_t'(pick_q);
  assign pop_first = pick_first_q;

  // A requeue comes only while no pop can be asked for. An enqueue gives way to any pop that
  // would fire with quiesce low, which keeps ctrl_all_quiesce off enq_ready. Nothing pops
  // during quiesce, so an enqueue then waits for ctrl_all_clear.
  assign requeue_ready = !pop_s1;
  assign enq_ready = !(pop_idle && pick_found_q && pick_ok_q) && !pop_s1 && !requeue_valid;
  assign push_valid = (requeue_valid && requeue_ready) || (enq_valid && enq_ready);
  assign push_link.tag = requeue_valid ? requeue_tag : enq_tag;
  assign push_link.first = requeue_valid ? requeue_first : 1'b1;
  assign push_member = requeue_valid ? member_of(
      requeue_group, requeue_task
  ) : member_of(
      enq_group, enq_task
  );
  assign push_new_member = push_valid && !busy_q[push_member];

  // The pick and the head tag of its member are registered a cycle ahead of their use, so the
  // RAM addresses come straight from flops. A requeued Write belongs to the group served last,
  // which the pointer has just passed, so that group only wins when nothing else waits, and the
  // requeued tag becomes its head. A new member from an enqueue can sit anywhere in the order,
  // so the pick is not used in the cycle after one, nor in the cycle after a pop, whose list
  // update lands late.
  cmd_tag_t pick_tag_next;
  logic     pick_first_next;
  logic     pick_ok_next;
  logic     requeue_push;

  assign requeue_push = requeue_valid && requeue_ready;
  assign pick_ok_next = !pop_fire && !pop_s1 && !(push_new_member && !requeue_valid);

  always_comb begin
    pick_next = any_ahead ? pick_ahead : pick_wrap;
    pick_found_next = |busy_q;
    if (requeue_push && !busy_q[push_member] && !(|busy_q)) begin
      pick_next = push_member;
      pick_found_next = 1'b1;
    end
    pick_tag_next   = head_q[pick_next];
    pick_first_next = head_first_q[pick_next];
    if (requeue_push && (push_member == pick_next)) begin
      pick_tag_next   = requeue_tag;
      pick_first_next = requeue_first;
    end
  end

  // A requeued Write goes in front of its group's head, a new one behind its tail.
  logic     next_wr;
  cmd_tag_t next_wr_addr;
  link_t    next_wr_data;

  assign next_wr = push_valid && busy_q[push_member];
  assign next_wr_addr = requeue_valid ? requeue_tag : tail_q[push_member];
  assign next_wr_data.tag = requeue_valid ? head_q[push_member] : enq_tag;
  assign next_wr_data.first = requeue_valid ? head_first_q[push_member] : 1'b1;

  okn_ram_1r1w #(
      .WIDTH($bits(link_t)),
      .DEPTH(NUM_CMD_TAGS)
  ) u_next_ram (
      .clk    (clk),
      .wr_en  (next_wr),
      .wr_addr(next_wr_addr[TAG_IDX_W-1:0]),
      .wr_data(next_wr_data),
      .rd_en  (pop_fire),
      .rd_addr(pop_tag[TAG_IDX_W-1:0]),
      .rd_data(next_rdata)
  );

  member_vec_t ahead_after_pop;

  always_comb begin
    for (int m = 0; m < NUM_MEMBERS; m++) begin
      ahead_after_pop[m] = member_idx_t'(m) > pick_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q        <= '0;
      head_q        <= '0;
      head_first_q  <= '0;
      tail_q        <= '0;
      ahead_q       <= '1;
      pop_s1        <= 1'b0;
      pop_member_s1 <= '0;
      pick_q        <= '0;
      pick_found_q  <= 1'b0;
      pick_ok_q     <= 1'b0;
      pick_tag_q    <= '0;
      pick_first_q  <= 1'b0;
    end else if (ctrl_all_clear) begin
      busy_q        <= '0;
      head_q        <= '0;
      head_first_q  <= '0;
      tail_q        <= '0;
      ahead_q       <= '1;
      pop_s1        <= 1'b0;
      pop_member_s1 <= '0;
      pick_q        <= '0;
      pick_found_q  <= 1'b0;
      pick_ok_q     <= 1'b0;
      pick_tag_q    <= '0;
      pick_first_q  <= 1'b0;
    end else begin
      if (!pop_fire) begin
        pick_q       <= pick_next;
        pick_found_q <= pick_found_next;
        pick_tag_q   <= pick_tag_next;
        pick_first_q <= pick_first_next;
      end
      if (pick_ok_q != pick_ok_next) pick_ok_q <= pick_ok_next;

      if (pop_fire || pop_s1) pop_s1 <= pop_fire;
      if (pop_fire) begin
        pop_member_s1 <= pick_q;
        ahead_q <= ahead_after_pop;
      end

      if (pop_s1) begin
        if (head_q[pop_member_s1] == tail_q[pop_member_s1]) begin
          busy_q[pop_member_s1] <= 1'b0;
        end else begin
          head_q[pop_member_s1] <= next_rdata.tag;
          head_first_q[pop_member_s1] <= next_rdata.first;
        end
      end

      if (push_valid) begin
        if (!busy_q[push_member] || !requeue_valid) tail_q[push_member] <= push_link.tag;
        if (!busy_q[push_member] || requeue_valid) begin
          head_q[push_member] <= push_link.tag;
          head_first_q[push_member] <= push_link.first;
        end
        if (!busy_q[push_member]) busy_q[push_member] <= 1'b1;
      end
    end
  end

endmodule
