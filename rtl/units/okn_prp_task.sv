// PRP task entries: firmware tasks waiting for their list windows, and the probes that find them.
module okn_prp_task
  import okn_pkg::*;
#(
    parameter  int unsigned NUM_ENTRIES = 2,
    parameter  int unsigned NUM_WINDOWS = 16,
    localparam int unsigned ENTRY_W     = (NUM_ENTRIES > 1) ? $clog2(NUM_ENTRIES) : 1,
    localparam int unsigned WIN_W       = $clog2(NUM_WINDOWS)
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_clear,

    // TASKS FROM THE MAILBOX
    input  logic     mbx_prp_task_valid,
    output logic     prp_mbx_task_ready,
    input  fw_task_t mbx_prp_task,
    input  logic     parse_all_xfer_valid,
    output logic     task_reload,           // accepted, and the cursor is to be reloaded
    output logic     prp_mbx_window_valid,
    output cmd_tag_t prp_mbx_window_tag,

    // PROBES INTO STAGE A
    output logic                    probe_turn,   // stage A is kept for a probe
    output cmd_tag_t                probe_tag,
    output page_idx_t               probe_index,
    output logic                    probe_move,   // a list page hop may be written back
    output logic      [ENTRY_W-1:0] probe_entry,
    input  logic                    probe_taken,

    // PROBE OUTCOMES FROM STAGE B
    input logic               probe_end,
    input logic [ENTRY_W-1:0] probe_end_entry,
    input logic               probe_present,
    input logic               probe_parked,     // on probe_window, else on the retry timer
    input logic [  WIN_W-1:0] probe_window,
    input logic               fill_valid,
    input logic [  WIN_W-1:0] fill_window,

    // RELEASES
    input logic lookup_done_valid,  // a data mover request left stage B
    input cmd_tag_t lookup_done_tag,
    input page_idx_t lookup_done_index,
    input logic dm_prp_task_done_valid,
    input cmd_tag_t dm_prp_task_done_tag,
    output logic [NUM_ENTRIES-1:0] entry_release
);

  localparam int unsigned RETRY_W = 3;
  localparam int unsigned OFFSET_SUM_W = PAGE_SHIFT + 1;

  logic                         live_q;

  // ENTRY STATE
  logic      [ NUM_ENTRIES-1:0] valid_q;
  cmd_tag_t                     tag_q                                              [NUM_ENTRIES];
  page_idx_t                    first_q                                            [NUM_ENTRIES];
  page_idx_t                    next_q                                             [NUM_ENTRIES];
  logic      [ NUM_ENTRIES-1:0] two_pages_q;  // the task ends on page first + 1
  page_idx_t                    last_page                                          [NUM_ENTRIES];
  logic      [ NUM_ENTRIES-1:0] on_last_q;  // the probe asks for the last page
  logic      [ NUM_ENTRIES-1:0] answered_q;
  logic      [ NUM_ENTRIES-1:0] in_flight_q;  // a probe is in stage A or B
  logic      [ NUM_ENTRIES-1:0] parked_q;  // waiting for the fill of park_window_q
  logic      [       WIN_W-1:0] park_window_q                                      [NUM_ENTRIES];
  logic      [     RETRY_W-1:0] retry_q                                            [NUM_ENTRIES];

  // ACCEPT
  logic                         free_found;
  logic      [     ENTRY_W-1:0] free_entry;
  logic                         accept;
  logic      [OFFSET_SUM_W-1:0] task_span;
  logic                         task_two_pages;

  // PROBE TURN
  logic      [ NUM_ENTRIES-1:0] wanting;
  logic                         want_found;
  logic      [     ENTRY_W-1:0] want_entry;
  logic                         turn_q;
  logic      [     ENTRY_W-1:0] turn_entry_q;

  // ANSWER
  logic                         answer_now;
  logic                         window_valid_q;
  cmd_tag_t                     window_tag_q;

  // LIVE AFTER RESET
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // The transfer length, PRP2 and the data path fields matter to okn_prp and the data mover only.
  logic unused_task_bits;

  assign unused_task_bits = ^{mbx_prp_task.dir, mbx_prp_task.xfer_len, mbx_prp_task.task_end,
                              mbx_prp_task.prp1[63:PAGE_SHIFT], mbx_prp_task.prp2,
                              mbx_prp_task.awid, mbx_prp_task.slot};

  // ACCEPT
  // Parse owns the dispatch register in its cycle, so a task waits while parse dispatches.
  always_comb begin
    free_found = 1'b0;
    free_entry = '0;
    for (int e = NUM_ENTRIES - 1; e >= 0; e--) begin
      if (!valid_q[e]) begin
        free_found = 1'b1;
        free_entry = ENTRY_W'(e);
      end
    end
  end

  assign prp_mbx_task_ready = live_q && free_found && !parse_all_xfer_valid;
  assign accept = mbx_prp_task_valid && prp_mbx_task_ready && !ctrl_all_clear;
  assign task_reload = accept && mbx_prp_task.prp_reload;

  // the data mover asks for page k + 1 when PRP1 offset plus the task's bytes passes the page
  assign task_span = OFFSET_SUM_W'(mbx_prp_task.prp1[PAGE_SHIFT-1:0]) +
                     OFFSET_SUM_W'(mbx_prp_task.bytes);
  assign task_two_pages = task_span > OFFSET_SUM_W'(PAGE_BYTES);

  // The task fields arrive late, so first + 1 is stored beside the two-page flag and the last
  // page is selected after the flops.
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      last_page[e] = two_pages_q[e] ? next_q[e] : first_q[e];
    end
  end

  // PROBE TURN
  // The turn flop selects the cursor RAM address, so the entry is chosen a cycle ahead.
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      wanting[e] = valid_q[e] && !answered_q[e] && !in_flight_q[e] && !parked_q[e] &&
                   (retry_q[e] == '0);
    end
    want_found = 1'b0;
    want_entry = '0;
    for (int e = NUM_ENTRIES - 1; e >= 0; e--) begin
      if (wanting[e]) begin
        want_found = 1'b1;
        want_entry = ENTRY_W'(e);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q       <= 1'b0;
      turn_entry_q <= '0;
    end else if (ctrl_all_clear) begin
      turn_q       <= 1'b0;
      turn_entry_q <= '0;
    end else if (turn_q) begin
      if (probe_taken) turn_q <= 1'b0;
    end else if (want_found) begin
      turn_q       <= 1'b1;
      turn_entry_q <= want_entry;
    end
  end

  assign probe_turn  = turn_q;
  assign probe_entry = turn_entry_q;
  assign probe_tag   = tag_q[turn_entry_q];
  assign probe_index = on_last_q[turn_entry_q] ? last_page[turn_entry_q] : first_q[turn_entry_q];
  assign probe_move  = !on_last_q[turn_entry_q] || (first_q[turn_entry_q] == '0);

  // RELEASES
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      entry_release[e] = valid_q[e] && answered_q[e] &&
          ((lookup_done_valid && (lookup_done_tag == tag_q[e]) &&
            (lookup_done_index == last_page[e])) ||
           (dm_prp_task_done_valid && (dm_prp_task_done_tag == tag_q[e])));
    end
  end

  // ENTRY UPDATES
  assign answer_now = probe_end && probe_present &&
      (on_last_q[probe_end_entry] || !two_pages_q[probe_end_entry]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q     <= '0;
      on_last_q   <= '0;
      answered_q  <= '0;
      in_flight_q <= '0;
      parked_q    <= '0;
      for (int e = 0; e < NUM_ENTRIES; e++) retry_q[e] <= '0;
    end else if (ctrl_all_clear) begin
      valid_q     <= '0;
      on_last_q   <= '0;
      answered_q  <= '0;
      in_flight_q <= '0;
      parked_q    <= '0;
      for (int e = 0; e < NUM_ENTRIES; e++) retry_q[e] <= '0;
    end else begin
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (retry_q[e] != '0) retry_q[e] <= retry_q[e] - 1'b1;
        if (fill_valid && parked_q[e] && (park_window_q[e] == fill_window)) parked_q[e] <= 1'b0;
        if (entry_release[e]) valid_q[e] <= 1'b0;
      end

      if (turn_q && probe_taken) in_flight_q[turn_entry_q] <= 1'b1;

      // A fill in the cycle the probe parks on that window counts, so the entry is not parked.
      if (probe_end) begin
        in_flight_q[probe_end_entry] <= 1'b0;
        if (answer_now) begin
          answered_q[probe_end_entry] <= 1'b1;
        end else if (probe_present) begin
          on_last_q[probe_end_entry] <= 1'b1;
        end else if (probe_parked) begin
          parked_q[probe_end_entry] <= !(fill_valid && (fill_window == probe_window));
        end else begin
          retry_q[probe_end_entry] <= '1;
        end
      end

      if (accept) begin
        valid_q[free_entry]     <= 1'b1;
        on_last_q[free_entry]   <= 1'b0;
        answered_q[free_entry]  <= 1'b0;
        in_flight_q[free_entry] <= 1'b0;
        parked_q[free_entry]    <= 1'b0;
        retry_q[free_entry]     <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      tag_q[free_entry] <= mbx_prp_task.tag;
      first_q[free_entry] <= page_idx_t'(mbx_prp_task.chunk);
      two_pages_q[free_entry] <= task_two_pages;
      next_q[free_entry] <= page_idx_t'(mbx_prp_task.chunk) + page_idx_t'(1);
    end
    if (probe_end && !probe_present && probe_parked) begin
      park_window_q[probe_end_entry] <= probe_window;
    end
  end

  // ANSWER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_valid_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      window_valid_q <= 1'b0;
    end else begin
      window_valid_q <= answer_now;
    end
  end

  always_ff @(posedge clk) begin
    if (answer_now) window_tag_q <= tag_q[probe_end_entry];
  end

  assign prp_mbx_window_valid = window_valid_q;
  assign prp_mbx_window_tag   = window_tag_q;

endmodule
