// PRP list window cache: sixteen aligned 64-byte windows, their list reads and R beats.
module okn_prp_cache
  import okn_pkg::*;
#(
    parameter  int unsigned NUM_WINDOWS = 16,
    parameter  int unsigned NUM_HOLDERS = 2,
    localparam int unsigned WIN_W       = $clog2(NUM_WINDOWS),
    localparam int unsigned HOLDER_W    = (NUM_HOLDERS > 1) ? $clog2(NUM_HOLDERS) : 1,
    localparam int unsigned WADDR_W     = AXI_ADDR_W - 6
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_quiesce,
    input logic ctrl_all_clear,

    // DEMAND LOOKUP AND READ
    input  logic                   lookup_valid,
    input  cmd_tag_t               lookup_tag,
    input  logic     [WADDR_W-1:0] lookup_addr,
    output logic                   lookup_hit,    // window allocated
    output logic                   lookup_ready,  // data present
    output logic                   lookup_error,  // list read failed
    output logic     [       63:0] lookup_chain,  // last qword of the window
    input  logic                   lookup_hop,    // the lookup takes the list page hop
    input  logic                   read_en,
    input  logic     [        2:0] read_qword,
    input  logic                   read_last,     // the entry is the last of its list
    input  logic                   read_twice,    // two chunks ask for the entry
    output logic     [       63:0] read_data,     // cycle after read_en
    input  logic                   fetch_valid,   // allocate the looked-up window on a miss
    output logic                   lookup_alloc,  // the miss allocated lookup_slot
    output logic     [  WIN_W-1:0] lookup_slot,   // window hit or allocated

    // WINDOWS HELD FOR TASKS
    input  logic                   lookup_hold,    // hold the window hit or allocated
    input  logic [   HOLDER_W-1:0] lookup_holder,
    input  logic [NUM_HOLDERS-1:0] hold_release,
    output logic                   fill_valid,     // last R beat, filled or dropped
    output logic [      WIN_W-1:0] fill_window,

    // PREFETCH AND INVALIDATION
    input  logic                   prefetch_valid,
    output logic                   prefetch_done,
    input  cmd_tag_t               prefetch_tag,
    input  logic     [WADDR_W-1:0] prefetch_addr,
    input  logic                   prefetch_follow,  // fetch where the chain entry of addr points
    input  logic                   prefetch_ahead,   // first windows of a command not yet started
    output logic                   ahead_room,
    input  logic                   end_valid,        // the data mover's done of a command
    input  cmd_tag_t               end_tag,
    input  logic                   inval_valid,
    input  cmd_tag_t               inval_tag,

    // LIST READS
    output logic    prp_rd_req_valid,
    input  logic    rd_prp_req_ready,
    output rd_req_t prp_rd_req,
    input  logic    rd_prp_rsp_valid,
    output logic    prp_rd_rsp_ready,
    input  rd_rsp_t rd_prp_rsp
);

  localparam int unsigned ROW_AW = WIN_W + 1;
  localparam int unsigned QWORD_W = 64;
  localparam int unsigned AHEAD_LIMIT = NUM_WINDOWS / 2;
  localparam int unsigned TICK_W = 14;  // timed sweep every 16,384 cycles

  // WINDOW STATE
  logic     [NUM_WINDOWS-1:0] valid_q;  // allocated to a tag and address
  logic     [NUM_WINDOWS-1:0] pending_q;  // read issued or waiting to issue
  logic     [NUM_WINDOWS-1:0] issue_q;  // waiting for the AR, or shown
  logic     [NUM_WINDOWS-1:0] filled_q;
  logic     [NUM_WINDOWS-1:0] error_q;
  logic     [NUM_WINDOWS-1:0] stale_q;  // invalidated while its read is out
  logic     [NUM_WINDOWS-1:0] current_q;  // looked up since the last sweep
  logic     [NUM_WINDOWS-1:0] current_prev_q;  // the period before
  logic     [NUM_WINDOWS-1:0] ahead_q;  // fetched ahead, not looked up yet
  logic     [NUM_WINDOWS-1:0] done_q;  // the command has moved past it
  logic     [NUM_WINDOWS-1:0] open_q;  // read by its command, not passed
  logic     [            2:0] last_read_q                                        [NUM_WINDOWS];
  logic     [NUM_WINDOWS-1:0] held_q;  // held for a task, never a victim
  logic     [   HOLDER_W-1:0] holder_q                                           [NUM_WINDOWS];
  logic                       ahead_room_q;
  cmd_tag_t                   tag_q                                              [NUM_WINDOWS];
  logic     [    WADDR_W-1:0] addr_q                                             [NUM_WINDOWS];
  logic     [    QWORD_W-1:0] chain_q                                            [NUM_WINDOWS];

  logic                       live_q;

  logic     [NUM_WINDOWS-1:0] lookup_tag_match;
  logic     [NUM_WINDOWS-1:0] lookup_page_match;  // same tag and list page
  logic     [NUM_WINDOWS-1:0] lookup_match;
  logic     [NUM_WINDOWS-1:0] behind_match;  // windows before the looked-up one
  logic     [NUM_WINDOWS-1:0] passed_q;
  logic     [NUM_WINDOWS-1:0] left_q;  // other windows of the tag
  logic                       passed_read_q;
  logic     [NUM_WINDOWS-1:0] second_read;
  logic     [     TICK_W-1:0] tick_count_q;
  logic                       tick;
  logic                       end_valid_q;
  cmd_tag_t                   end_tag_q;
  logic     [NUM_WINDOWS-1:0] end_match;
  logic     [NUM_WINDOWS-1:0] prefetch_match;
  logic     [      WIN_W-1:0] prefetch_window;
  logic     [NUM_WINDOWS-1:0] follow_q;
  logic     [NUM_WINDOWS-1:0] follow_ahead_q;  // follow offered at dispatch
  logic                       follow_found;
  logic     [      WIN_W-1:0] follow_window;
  logic     [    QWORD_W-1:0] follow_chain;
  logic                       follow_ok;
  logic     [    WADDR_W-1:0] follow_addr;
  logic     [NUM_WINDOWS-1:0] follow_match;
  logic                       follow_wanted;
  logic                       follow_alloc;
  logic                       follow_done;
  logic                       prefetch_wanted;
  logic                       demand_wanted;
  logic     [      WIN_W-1:0] lookup_window;
  logic     [NUM_WINDOWS-1:0] inval_match;

  logic     [NUM_WINDOWS-1:0] victim_free;
  logic     [NUM_WINDOWS-1:0] victim_keep_q;  // lookup match of the cycle before
  logic     [NUM_WINDOWS-1:0] victim_evictable;
  logic     [NUM_WINDOWS-1:0] victim_done;
  logic     [NUM_WINDOWS-1:0] victim_old;
  logic     [NUM_WINDOWS-1:0] victim_late;
  logic     [NUM_WINDOWS-1:0] victim_last;
  logic     [NUM_WINDOWS-1:0] victim_plain;  // neither fetched ahead nor open
  logic     [NUM_WINDOWS-1:0] victim_early;
  logic                       early_found;
  logic     [      WIN_W-1:0] early_window;
  logic     [      WIN_W-1:0] late_window;
  logic                       late_allowed;
  logic     [      WIN_W-1:0] last_window;
  logic                       last_allowed;
  logic                       victim_clash;
  logic                       victim_found;
  logic     [      WIN_W-1:0] victim_window;
  logic     [      WIN_W-1:0] victim_start_q;
  logic                       ages_sweep;

  logic                       demand_alloc;
  logic                       prefetch_alloc;
  logic                       alloc;
  cmd_tag_t                   alloc_tag;
  logic     [    WADDR_W-1:0] alloc_addr;
  logic                       alloc_ahead;

  logic     [NUM_WINDOWS-1:0] ar_waiting;  // issue_q less the AR register
  logic                       ar_found;
  logic     [      WIN_W-1:0] ar_window;
  logic                       ar_take_alloc;
  logic                       ar_load;
  logic                       ar_valid_q;
  logic     [      WIN_W-1:0] ar_window_q;
  logic     [    WADDR_W-1:0] ar_addr_q;
  logic                       ar_fire;

  logic                       rsp_fire;
  logic     [      WIN_W-1:0] rsp_window;
  logic                       rsp_failed;

  logic                       ram_wr_en;
  logic     [     ROW_AW-1:0] ram_wr_addr;
  logic     [     ROW_AW-1:0] ram_rd_addr;
  logic     [ AXI_DATA_W-1:0] ram_rd_data;
  logic     [            1:0] read_lane_s1;

  // LIVE AFTER RESET
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // LOOKUPS
  always_comb begin
    lookup_tag_match  = '0;
    lookup_page_match = '0;
    lookup_match      = '0;
    behind_match      = '0;
    prefetch_match    = '0;
    inval_match       = '0;
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      lookup_tag_match[w] = valid_q[w] && (tag_q[w] == lookup_tag);
      lookup_page_match[w] = lookup_tag_match[w] &&
                             (addr_q[w][WADDR_W-1:6] == lookup_addr[WADDR_W-1:6]);
      lookup_match[w] = lookup_page_match[w] && (addr_q[w][5:0] == lookup_addr[5:0]);
      behind_match[w] = lookup_page_match[w] && (addr_q[w][5:0] < lookup_addr[5:0]);
      prefetch_match[w] = valid_q[w] && (tag_q[w] == prefetch_tag) && (addr_q[w] == prefetch_addr);
      inval_match[w] = valid_q[w] && (tag_q[w] == inval_tag);
    end
  end

  // A key is allocated only on a miss, so at most one window matches, and the lookup results
  // are OR reductions over the match vector rather than a priority mux.
  always_comb begin
    lookup_window   = '0;
    prefetch_window = '0;
    lookup_chain    = '0;
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      lookup_window   = lookup_window | (lookup_match[w] ? WIN_W'(w) : '0);
      prefetch_window = prefetch_window | (prefetch_match[w] ? WIN_W'(w) : '0);
      lookup_chain    = lookup_chain | (lookup_match[w] ? chain_q[w] : '0);
    end
  end

  assign lookup_hit   = |lookup_match;
  assign lookup_ready = |(lookup_match & filled_q);
  assign lookup_error = |(lookup_match & error_q);

  // CHAIN FOLLOWING
  // A follow offer marks its window, and once that window has arrived its chain entry names
  // the next list page, whose first window is then fetched.
  always_comb begin
    follow_found  = 1'b0;
    follow_window = '0;
    for (int w = NUM_WINDOWS - 1; w >= 0; w--) begin
      if (follow_q[w] && filled_q[w]) begin
        follow_found  = 1'b1;
        follow_window = WIN_W'(w);
      end
    end
  end

  assign follow_chain = chain_q[follow_window];
  assign follow_ok = !error_q[follow_window] && (follow_chain[PAGE_SHIFT-1:0] == '0);
  assign follow_addr = {follow_chain[AXI_ADDR_W-1:PAGE_SHIFT], 6'd0};

  always_comb begin
    follow_match = '0;
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      follow_match[w] = valid_q[w] && (tag_q[w] == tag_q[follow_window]) &&
                        (addr_q[w] == follow_addr);
    end
  end

  // VICTIM CHOICE
  // Free windows go first, then done windows, then windows not looked up in the last two sweep
  // periods, searched from a rotating start so that replacement runs round the cache. Windows
  // fetched ahead for commands that have not started yet are only taken by a data mover miss
  // when nothing else is left, because with many long commands queued their first windows
  // would otherwise push each other out before use. The window a running command is reading
  // goes last, because a sweep would age it out as soon as every window is in use, and with a
  // PRP1 offset the next chunk asks for its last page again.
  //
  // The window a lookup hits is kept, as its request may be waiting for response room. The
  // choice is made from flops, with last cycle's match as the kept set, and an allocation that
  // lands on this cycle's match waits a cycle. This keeps the lookup compare off the search.
  function automatic logic [WIN_W-1:0] first_from(input logic [NUM_WINDOWS-1:0] set,
                                                  input logic [WIN_W-1:0] start);
    logic [WIN_W-1:0] window;
    window = '0;
    for (int k = NUM_WINDOWS - 1; k >= 0; k--) begin
      if (set[start+WIN_W'(k)]) window = start + WIN_W'(k);
    end
    return window;
  endfunction

  always_comb begin
    victim_free = ~valid_q & ~pending_q;
    victim_evictable = valid_q & ~pending_q & ~victim_keep_q & ~held_q;
    victim_done = victim_evictable & done_q;
    victim_plain = victim_evictable & ~ahead_q & ~open_q;
    victim_old = victim_plain & ~current_q & ~current_prev_q;
    victim_late = victim_evictable & ahead_q;
    victim_last = victim_evictable & open_q & ~ahead_q;
    if (victim_free != '0) begin
      victim_early = victim_free;
    end else if (victim_done != '0) begin
      victim_early = victim_done;
    end else begin
      victim_early = victim_old;
    end
  end

  assign early_found = (victim_early != '0);
  assign early_window = first_from(victim_early, victim_start_q);
  assign late_window = first_from(victim_late, victim_start_q);
  assign last_window = first_from(victim_last, victim_start_q);

  // A demand lookup misses, so it never clashes. A probe leaves the windows fetched ahead to
  // the queued commands they were fetched for.
  assign late_allowed = demand_wanted && !lookup_hold && !early_found && (victim_late != '0) &&
                        (victim_plain == '0);
  assign last_allowed = demand_wanted && !early_found && !late_allowed && (victim_last != '0) &&
                        (victim_plain == '0);
  assign victim_clash = lookup_valid && lookup_match[early_window];
  assign victim_found = (early_found && !victim_clash) || late_allowed || last_allowed;
  assign victim_window = early_found ? early_window : (late_allowed ? late_window : last_window);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      victim_keep_q <= '0;
    end else if (ctrl_all_clear) begin
      victim_keep_q <= '0;
    end else begin
      victim_keep_q <= lookup_valid ? lookup_match : '0;
    end
  end

  assign demand_wanted = lookup_valid && fetch_valid && !lookup_hit;
  assign prefetch_wanted = prefetch_valid && !prefetch_follow && !(|prefetch_match);
  assign follow_wanted = follow_found && follow_ok && !(|follow_match);
  assign demand_alloc = demand_wanted && victim_found;
  assign prefetch_alloc = prefetch_wanted && victim_found && !demand_wanted;
  assign follow_alloc = follow_wanted && victim_found && !demand_wanted && !prefetch_wanted;
  assign prefetch_done = prefetch_valid && (!prefetch_wanted || prefetch_alloc);
  assign follow_done = follow_found && (!follow_wanted || follow_alloc);
  assign alloc = demand_alloc || prefetch_alloc || follow_alloc;
  assign lookup_alloc = demand_alloc;
  assign lookup_slot = demand_alloc ? victim_window : lookup_window;
  always_comb begin
    alloc_tag  = tag_q[follow_window];
    alloc_addr = follow_addr;
    if (demand_alloc) begin
      alloc_tag  = lookup_tag;
      alloc_addr = lookup_addr;
    end else if (prefetch_alloc) begin
      alloc_tag  = prefetch_tag;
      alloc_addr = prefetch_addr;
    end
  end
  // The window a dispatch offer reaches through the chain is fetched ahead too. The queued
  // command needs it right after its first hop, and unmarked it is old after the next sweep
  // and is replaced before the command starts.
  assign alloc_ahead = !demand_wanted && (prefetch_wanted ? prefetch_ahead :
                                                            follow_ahead_q[follow_window]);
  // A lookup miss or the timer sweeps, never an offer, so offers do not age out the windows
  // that commands are reading.
  assign ages_sweep = (demand_wanted && !early_found && (victim_plain != '0)) || tick;

  // AR ISSUE
  // The AR leaves from its own register. The register is loaded with the lowest window that
  // waits once it is empty or taken, which gives the read order of a lowest-first pick over
  // issue_q a cycle later. A window allocated in the loading cycle is compared by index
  // alone, so the lookup result only steers the last mux.
  always_comb begin
    ar_waiting = issue_q;
    if (ar_valid_q) begin
      ar_waiting[ar_window_q] = 1'b0;
    end
    ar_found  = 1'b0;
    ar_window = '0;
    for (int w = NUM_WINDOWS - 1; w >= 0; w--) begin
      if (ar_waiting[w]) begin
        ar_found  = 1'b1;
        ar_window = WIN_W'(w);
      end
    end
  end

  assign ar_take_alloc = alloc && (!ar_found || (victim_window < ar_window));
  assign ar_load = !ar_valid_q || (rd_prp_req_ready && !ctrl_all_quiesce);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      ar_valid_q <= 1'b0;
    end else if (ar_load) begin
      ar_valid_q <= ar_found || alloc;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      ar_window_q <= ar_take_alloc ? victim_window : ar_window;
      ar_addr_q   <= ar_take_alloc ? alloc_addr : addr_q[ar_window];
    end
  end

  // the drain withdraws a read shown but not taken
  assign prp_rd_req_valid = ar_valid_q && !ctrl_all_quiesce;
  assign prp_rd_req.addr = {ar_addr_q, 6'd0};
  assign prp_rd_req.len = AXI_LEN_W'(1);
  assign prp_rd_req.tag = rd_tag_t'(ar_window_q);
  assign ar_fire = prp_rd_req_valid && rd_prp_req_ready;

  // R BEATS
  assign prp_rd_rsp_ready = live_q;
  assign rsp_fire = rd_prp_rsp_valid && live_q;
  assign rsp_window = rd_prp_rsp.tag[WIN_W-1:0];
  assign rsp_failed = (rd_prp_rsp.resp == AXI_RESP_SLVERR) || (rd_prp_rsp.resp == AXI_RESP_DECERR);
  assign fill_valid = rsp_fire && rd_prp_rsp.last;
  assign fill_window = rsp_window;

  // PASSED WINDOWS
  // A read marks the windows of its tag below it on the same list page done a cycle later, so
  // the mark stays off the lookup path, and a read anywhere clears the open marks of the tag's
  // other windows. The window allocated in the read's cycle has a new key and is
  // left out.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_read_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      passed_read_q <= 1'b0;
    end else begin
      passed_read_q <= lookup_valid && read_en;
    end
  end

  always_ff @(posedge clk) begin
    passed_q <= behind_match;
    left_q   <= lookup_tag_match & ~lookup_match;
    if (alloc) begin
      passed_q[victim_window] <= 1'b0;
      left_q[victim_window]   <= 1'b0;
    end
  end

  always_comb begin
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      second_read[w] = open_q[w] && (last_read_q[w] == read_qword);
    end
  end

  always_ff @(posedge clk) begin
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      if (lookup_valid && read_en && lookup_match[w]) last_read_q[w] <= read_qword;
    end
  end

  // TIMED SWEEP
  // Windows also age without misses, so the windows of a command that stops part way become
  // old even when nothing misses.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_count_q <= '0;
    end else if (ctrl_all_clear) begin
      tick_count_q <= '0;
    end else begin
      tick_count_q <= tick_count_q + 1'b1;
    end
  end

  assign tick = (tick_count_q == '1);

  // COMMAND ENDS
  // The done of a command marks its windows done and closes them a cycle later. A command that
  // stops part way ends this way too.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      end_valid_q <= 1'b0;
    end else begin
      end_valid_q <= end_valid;
    end
  end

  always_ff @(posedge clk) begin
    end_tag_q <= end_tag;
  end

  always_comb begin
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      end_match[w] = end_valid_q && valid_q[w] && (tag_q[w] == end_tag_q);
    end
  end

  // WINDOW FLAGS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q        <= '0;
      pending_q      <= '0;
      issue_q        <= '0;
      filled_q       <= '0;
      error_q        <= '0;
      stale_q        <= '0;
      current_q      <= '0;
      current_prev_q <= '0;
      follow_q       <= '0;
      follow_ahead_q <= '0;
      ahead_q        <= '0;
      done_q         <= '0;
      open_q         <= '0;
      held_q         <= '0;
      victim_start_q <= '0;
    end else if (ctrl_all_clear) begin
      valid_q        <= '0;
      pending_q      <= '0;
      issue_q        <= '0;
      filled_q       <= '0;
      error_q        <= '0;
      stale_q        <= '0;
      current_q      <= '0;
      current_prev_q <= '0;
      follow_q       <= '0;
      follow_ahead_q <= '0;
      ahead_q        <= '0;
      done_q         <= '0;
      open_q         <= '0;
      held_q         <= '0;
      victim_start_q <= '0;
    end else begin
      // A released entry lets go of its windows, and a window dropped below loses its hold.
      for (int w = 0; w < NUM_WINDOWS; w++) begin
        if (held_q[w] && hold_release[holder_q[w]]) held_q[w] <= 1'b0;
      end
      if (lookup_valid && lookup_hold && lookup_hit) begin
        held_q[lookup_window] <= 1'b1;
      end

      if (follow_done) begin
        follow_q[follow_window] <= 1'b0;
      end
      if (prefetch_valid && prefetch_follow && (|prefetch_match)) begin
        follow_q[prefetch_window]       <= 1'b1;
        follow_ahead_q[prefetch_window] <= prefetch_ahead && ahead_q[prefetch_window];
      end
      if (ages_sweep) begin
        current_q      <= '0;
        current_prev_q <= current_q;
      end

      // Any lookup clears the ahead mark, because a list that starts on the chain entry only
      // looks its first window up for the hop and never reads from it.
      if (lookup_valid) begin
        for (int w = 0; w < NUM_WINDOWS; w++) begin
          if (lookup_match[w]) begin
            current_q[w]      <= 1'b1;
            ahead_q[w]        <= 1'b0;
            follow_ahead_q[w] <= 1'b0;
          end
        end
      end

      // DONE MARKS
      // A window is done once its command has moved past it. Reading its last entry is not
      // enough, because with a PRP1 offset the next chunk asks for that page again.
      if (passed_read_q) begin
        done_q <= done_q | passed_q;
        open_q <= open_q & ~left_q;
      end
      for (int w = 0; w < NUM_WINDOWS; w++) begin
        if (end_match[w]) begin
          done_q[w]  <= 1'b1;
          open_q[w]  <= 1'b0;
          ahead_q[w] <= 1'b0;
        end
      end
      if (lookup_valid && lookup_hop) begin
        for (int w = 0; w < NUM_WINDOWS; w++) begin
          if (lookup_match[w]) done_q[w] <= 1'b1;
        end
      end

      // OPEN MARKS
      // A read opens its window until the command moves past it. With a PRP1 offset, chunk k
      // asks for page k + 1 last and chunk k + 1 asks for it first, so a read of the entry the
      // window read last is the second ask, and only then does the list's last entry end it.
      if (lookup_valid && read_en) begin
        for (int w = 0; w < NUM_WINDOWS; w++) begin
          if (lookup_match[w]) begin
            if (read_last && (!read_twice || second_read[w])) begin
              done_q[w] <= 1'b1;
              open_q[w] <= 1'b0;
            end else begin
              open_q[w] <= 1'b1;
            end
          end
        end
      end

      // The windows of a released entry lose their open and newer current marks, even when its
      // last lookup reads in the release cycle, so that a sweep makes them old before the
      // windows of lists in progress. A task's next lookup marks them again.
      for (int w = 0; w < NUM_WINDOWS; w++) begin
        if (held_q[w] && hold_release[holder_q[w]]) begin
          current_q[w] <= 1'b0;
          open_q[w]    <= 1'b0;
        end
      end

      // invalidation of a reused command tag
      if (inval_valid) begin
        for (int w = 0; w < NUM_WINDOWS; w++) begin
          if (inval_match[w]) begin
            if (pending_q[w]) begin
              stale_q[w] <= 1'b1;
            end else begin
              valid_q[w]  <= 1'b0;
              filled_q[w] <= 1'b0;
              follow_q[w] <= 1'b0;
              held_q[w]   <= 1'b0;
            end
          end
        end
      end

      if (alloc) begin
        valid_q[victim_window]   <= 1'b1;
        pending_q[victim_window] <= 1'b1;
        issue_q[victim_window]   <= 1'b1;
        filled_q[victim_window]  <= 1'b0;
        error_q[victim_window]   <= 1'b0;
        stale_q[victim_window]   <= 1'b0;
        current_q[victim_window] <= 1'b1;
        follow_q[victim_window]  <= 1'b0;
        ahead_q[victim_window]   <= alloc_ahead;
        done_q[victim_window]    <= 1'b0;
        open_q[victim_window]    <= 1'b0;
        held_q[victim_window]    <= demand_alloc && lookup_hold;
        victim_start_q           <= victim_window + 1'b1;
      end

      if (ar_fire) begin
        issue_q[ar_window_q] <= 1'b0;
      end

      // The R beat arrives late, so each window decodes the tag itself instead of indexing
      // its flags with it.
      for (int w = 0; w < NUM_WINDOWS; w++) begin
        if (rsp_fire && (rsp_window == WIN_W'(w))) begin
          if (rsp_failed) begin
            error_q[w] <= 1'b1;
          end
          if (rd_prp_rsp.last) begin
            pending_q[w] <= 1'b0;
            if (rd_prp_rsp.discard || stale_q[w] || (inval_valid && inval_match[w])) begin
              valid_q[w]  <= 1'b0;
              follow_q[w] <= 1'b0;
              held_q[w]   <= 1'b0;
            end else begin
              filled_q[w] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // ROOM AHEAD
  // A window still to follow its chain for a queued command counts for the window it will
  // fetch as well, so the command holds its two places from its offers on.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_room_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      ahead_room_q <= 1'b0;
    end else begin
      ahead_room_q <= ($countones(ahead_q & valid_q) +
                       $countones(follow_ahead_q & follow_q & valid_q)) < AHEAD_LIMIT;
    end
  end

  assign ahead_room = ahead_room_q;

  // WINDOW KEYS AND CHAIN ENTRY
  always_ff @(posedge clk) begin
    if (alloc) begin
      tag_q[victim_window]  <= alloc_tag;
      addr_q[victim_window] <= alloc_addr;
    end
    if (lookup_valid && lookup_hold && (lookup_hit || demand_alloc)) begin
      holder_q[lookup_slot] <= lookup_holder;
    end
    if (rsp_fire && rd_prp_rsp.last) begin
      chain_q[rsp_window] <= rd_prp_rsp.data[AXI_DATA_W-1-:QWORD_W];
    end
  end

  // ENTRY STORAGE
  assign ram_wr_en   = rsp_fire && !rd_prp_rsp.discard;
  // Every list read is a two-beat burst, so the last flag names the beat.
  assign ram_wr_addr = {rsp_window, rd_prp_rsp.last};
  assign ram_rd_addr = {lookup_window, read_qword[2]};

  okn_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(NUM_WINDOWS * 2)
  ) u_entries (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(rd_prp_rsp.data),
      .rd_en  (read_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  always_ff @(posedge clk) begin
    if (read_en) begin
      read_lane_s1 <= read_qword[1:0];
    end
  end

  assign read_data = ram_rd_data[read_lane_s1*QWORD_W+:QWORD_W];

endmodule
