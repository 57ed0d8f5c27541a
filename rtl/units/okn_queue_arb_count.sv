// Admission count of the picked queue, the least of its limits.
module okn_queue_arb_count
  import okn_pkg::*;
#(
    parameter  int unsigned CREDIT_W = 9,
    localparam int unsigned LEVELS   = MAX_FETCH_ENTRIES
) (
    // LIMITS OF THE PICKED QUEUE
    input logic       [  LEVELS-1:0] pick_avail_levels,
    input admit_cnt_t                pick_unfetched,
    input admit_cnt_t                pick_own_used,
    input logic                      pick_own_ok,        // reserved and not owed
    input logic                      pick_io,
    input admit_cnt_t                pick_room,
    input logic                      pick_open,
    input admit_cnt_t                pick_allow,
    input logic                      pick_wrr,
    input logic       [CREDIT_W-1:0] pick_credit,

    // SHARED LIMITS
    input logic [LEVELS-1:0] shared_levels,
    input logic [LEVELS-1:0] burst_levels,

    // RESULT
    output logic                      count_nonzero,
    output admit_cnt_t                count,
    output admit_cnt_t                count_own,
    output admit_cnt_t                count_shared,
    output logic       [CREDIT_W-1:0] credit_next
);

  // Every limit is carried as a level vector, bit k set when the limit allows
  // k + 1 entries. The least of several limits is then a bitwise AND, which
  // keeps a chain of compare-and-select stages out of this path.

  function automatic logic [LEVELS-1:0] levels_of(admit_cnt_t value);
    logic [LEVELS-1:0] result;
    for (int k = 0; k < LEVELS; k++) begin
      result[k] = (value > admit_cnt_t'(k));
    end
    return result;
  endfunction

  function automatic admit_cnt_t count_of(logic [LEVELS-1:0] levels);
    logic       [LEVELS:0] padded;
    admit_cnt_t            result;
    padded = {1'b0, levels};
    result = '0;
    for (int k = 0; k < LEVELS; k++) begin
      if (padded[k] && !padded[k+1]) begin
        result = result | admit_cnt_t'(k + 1);
      end
    end
    return result;
  endfunction

  // QUEUE LIMITS
  logic [LEVELS-1:0] fetch_levels;
  logic [LEVELS-1:0] own_levels;
  logic [LEVELS-1:0] room_levels;
  logic [LEVELS-1:0] allow_levels;
  logic [LEVELS-1:0] credit_levels;

  always_comb begin
    for (int k = 0; k < LEVELS; k++) begin
      fetch_levels[k] = (pick_unfetched < admit_cnt_t'(LEVELS - k));
      own_levels[k] = pick_own_ok && (pick_own_used < admit_cnt_t'(LEVELS - k));
      credit_levels[k] = !pick_wrr || (pick_credit > CREDIT_W'(k));
    end
    room_levels  = pick_io ? levels_of(pick_room) : '1;
    allow_levels = !pick_io ? '1 : pick_open ? levels_of(pick_allow) : '0;
  end

  // TAGS
  // Own tags and shared tags add, so k entries fit when j own and k - j shared do.
  logic [LEVELS:0] own_padded;
  logic [LEVELS:0] shared_padded;
  logic [LEVELS:0] tag_padded;

  always_comb begin
    own_padded    = {own_levels, 1'b1};
    shared_padded = {shared_levels, 1'b1};
    tag_padded    = '0;
    for (int k = 0; k <= LEVELS; k++) begin
      for (int j = 0; j <= k; j++) begin
        tag_padded[k] = tag_padded[k] || (own_padded[j] && shared_padded[k-j]);
      end
    end
  end

  // LEAST LIMIT
  logic [LEVELS-1:0] count_levels;

  assign count_levels = pick_avail_levels & fetch_levels & burst_levels & room_levels &
      allow_levels & tag_padded[LEVELS:1] & credit_levels;
  assign count_nonzero = count_levels[0];
  assign count = count_of(count_levels);
  assign count_own = count_of(count_levels & own_levels);

  // SHARED TAGS TAKEN
  // The shared part of every possible count is formed from the own tags alone, and the count
  // only selects one, so no subtractor follows the limits.
  admit_cnt_t own_count;
  admit_cnt_t shared_of [LEVELS];

  assign own_count = count_of(own_levels);

  always_comb begin
    logic [LEVELS:0] padded;
    for (int k = 0; k < LEVELS; k++) begin
      shared_of[k] = (admit_cnt_t'(k + 1) > own_count) ? admit_cnt_t'(k + 1) - own_count : '0;
    end
    padded = {1'b0, count_levels};
    count_shared = '0;
    for (int k = 0; k < LEVELS; k++) begin
      if (padded[k] && !padded[k+1]) begin
        count_shared = count_shared | shared_of[k];
      end
    end
  end

  // CLASS TURN LEFT
  // Every possible difference is formed from the stage register and the count only selects one.
  always_comb begin
    logic [LEVELS+1:0] padded;
    padded = {1'b0, count_levels, 1'b1};
    credit_next = '0;
    for (int k = 0; k <= LEVELS; k++) begin
      if (padded[k] && !padded[k+1]) begin
        credit_next = credit_next | (pick_credit - CREDIT_W'(k));
      end
    end
  end

endmodule
