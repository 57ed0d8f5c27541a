// PRP engine: host page address of page index i of a command, from PRP1, PRP2 or its list.
module okn_prp
  import okn_pkg::*;
#(
    parameter int unsigned NUM_CMD_TAGS = 1024
) (
    input  logic           clk,
    input  logic           rst_n,
    input  logic           ctrl_all_quiesce,
    input  logic           ctrl_all_clear,
    input  logic           parse_all_xfer_valid,
    input  xfer_dispatch_t parse_all_xfer,
    input  logic           mbx_prp_task_valid,
    output logic           prp_mbx_task_ready,
    input  fw_task_t       mbx_prp_task,
    output logic           prp_mbx_window_valid,
    output cmd_tag_t       prp_mbx_window_tag,
    input  logic           dm_prp_task_done_valid,
    input  cmd_tag_t       dm_prp_task_done_tag,
    input  logic           dm_prp_done_valid,       // a fast-path command's done
    input  cmd_tag_t       dm_prp_done_tag,
    input  logic           dm_prp_req_valid,
    output logic           prp_dm_req_ready,
    input  prp_req_t       dm_prp_req,
    output logic           prp_dm_rsp_valid,
    input  logic           dm_prp_rsp_ready,
    output prp_rsp_t       prp_dm_rsp,
    output logic           prp_rd_req_valid,
    input  logic           rd_prp_req_ready,
    output rd_req_t        prp_rd_req,
    input  logic           rd_prp_rsp_valid,
    output logic           prp_rd_rsp_ready,
    input  rd_rsp_t        rd_prp_rsp
);

  localparam int unsigned TAG_AW = $clog2(NUM_CMD_TAGS);
  localparam int unsigned WADDR_W = AXI_ADDR_W - 6;
  localparam int unsigned QIDX_W = 9;  // qword index in a list page
  localparam int unsigned RSP_DEPTH = 4;
  localparam int unsigned PREFETCH_DEPTH = 4;
  localparam int unsigned AHEAD_DEPTH = 32;
  localparam int unsigned NUM_WINDOWS = 16;
  localparam int unsigned WIN_W = $clog2(NUM_WINDOWS);
  localparam int unsigned NUM_TASK_ENTRIES = 2;
  localparam int unsigned ENTRY_W = $clog2(NUM_TASK_ENTRIES);
  localparam logic [QIDX_W-1:0] LAST_QWORD = '1;

  typedef struct packed {
    logic [63:0] prp1;
    logic [63:0] ptr;        // PRP2, or the first entry of the current list page
    page_idx_t   npages;
    page_idx_t   first_idx;  // page index of the entry at ptr
    prp_status_e status;     // holds for every entry from ptr on
    logic        end_twice;  // two chunks ask for the last page
  } cursor_t;

  typedef struct packed {
    cmd_tag_t           tag;
    logic [WADDR_W-1:0] addr;
    logic               follow;  // fetch the window the chain entry of addr points to
    logic               ahead;   // offered at dispatch
  } prefetch_t;

  typedef struct packed {
    logic [63:0] prp1;
    logic [63:0] prp2;
    xfer_len_t   length;
  } dispatch_t;

  logic live_q;

  // DISPATCH
  logic dispatch_load;
  cmd_tag_t parse_tag_q;
  dispatch_t parse_fields_q;
  logic parse_offer_q;
  cmd_tag_t task_tag_q;
  dispatch_t task_fields_q;
  dispatch_t dispatch_fields;
  logic dispatch_valid_q;
  logic dispatch_task_q;  // the dispatch is a task reload
  logic dispatch_moves_data;
  cmd_tag_t dispatch_tag;
  cursor_t dispatch_cursor;
  logic dispatch_list;

  // CURSOR RAM
  logic cursor_wr_en;
  logic [TAG_AW-1:0] cursor_wr_addr;
  cursor_t cursor_wr_data;
  logic [TAG_AW-1:0] cursor_rd_addr;
  cursor_t cursor_rd_data;
  logic cursor_write_q;
  cmd_tag_t cursor_write_tag_q;
  cursor_t cursor_write_data_q;
  cursor_t cursor_from_ram;
  cursor_t cursor_for_a;
  logic hop_write_q;  // b_cursor_q holds a list page hop not yet written

  // TASK ENTRIES
  logic task_reload;
  logic probe_turn;
  cmd_tag_t probe_tag;
  page_idx_t probe_index;
  logic probe_move;
  logic [ENTRY_W-1:0] probe_entry;
  logic probe_taken;
  logic probe_end;
  logic probe_present;
  logic probe_parked;
  logic [NUM_TASK_ENTRIES-1:0] entry_release;
  logic lookup_alloc;
  logic [WIN_W-1:0] lookup_slot;
  logic lookup_hold;
  logic fill_valid;
  logic [WIN_W-1:0] fill_window;

  // REQUEST HOLD
  logic hold_valid_q;
  prp_req_t hold_req_q;
  logic port_fire;
  logic a_take_hold;
  logic a_take_port;

  // STAGE A
  logic a_free;
  logic a_probe_q;
  logic a_move_q;
  logic [ENTRY_W-1:0] a_entry_q;
  logic a_valid_q;
  logic a_fresh_q;  // cursor comes from the RAM read of the accept cycle
  prp_req_t a_req_q;
  cursor_t a_cursor_q;
  logic a_accept;
  logic a_advance;

  // STAGE B
  typedef struct packed {
    logic              direct;         // answered without a list entry
    logic [63:0]       direct_addr;
    prp_status_e       direct_status;
    logic              hop;            // the entry is on a later list page
    logic              chained;        // this list page ends in a chain entry
    logic [QIDX_W-1:0] qword;          // the entry within its list page
    logic [QIDX_W-1:0] last_qword;     // the last entry this command uses on the page
    page_idx_t         pages_after;    // entries on later list pages
    logic              end_twice;      // two chunks ask for the last entry
  } where_t;

  logic                                       b_valid_q;
  logic                                       b_located_q;
  logic                                       b_probe_q;
  logic                                       b_move_q;
  logic        [                 ENTRY_W-1:0] b_entry_q;
  prp_req_t                                   b_req_q;
  cursor_t                                    b_cursor_q;
  where_t                                     b_where_q;
  where_t                                     b_where_next;
  logic                                       b_relocate;
  logic        [                  QIDX_W-1:0] b_first_q;
  logic        [                         5:0] b_window;
  logic                                       b_done;
  logic                                       b_hop_done;
  cursor_t                                    b_hop_cursor;
  logic                                       rsp_room;

  // PREFETCH
  prefetch_t                                  near_offer;
  prefetch_t                                  far_offer;
  logic                                       near_needed;
  logic                                       far_needed;
  logic                                       near_seen;
  logic                                       far_seen;
  logic        [                         1:0] offer_seen_q;
  prefetch_t                                  offer_history_q            [2];
  prefetch_t                                  dispatch_offer;
  prefetch_t                                  dispatch_second;
  logic                                       dispatch_second_needed;
  page_idx_t                                  dispatch_entries;
  logic                                       second_pending_q;
  prefetch_t                                  second_offer_q;
  logic                                       prefetch_push;
  prefetch_t                                  prefetch_push_data;
  logic                                       prefetch_push_ready;
  logic                                       prefetch_pop_valid;
  prefetch_t                                  prefetch_pop_data;
  logic                                       prefetch_pop;
  logic                                       ahead_push;
  prefetch_t                                  ahead_push_data;
  logic                                       ahead_push_ready;
  logic                                       ahead_pop_valid;
  prefetch_t                                  ahead_pop_data;
  logic                                       ahead_pop;
  logic                                       ahead_room;
  logic        [            NUM_CMD_TAGS-1:0] started_q;  // request seen
  logic        [            NUM_CMD_TAGS-1:0] started_set;
  logic        [            NUM_CMD_TAGS-1:0] started_clear;
  logic                                       ahead_stale;

  // CACHE PORT
  logic                                       lookup_valid;
  logic        [                 WADDR_W-1:0] lookup_addr;
  logic                                       lookup_hit;
  logic                                       lookup_ready;
  logic                                       lookup_error;
  logic        [                        63:0] lookup_chain;
  logic                                       read_en;
  logic        [                        63:0] read_data;
  logic                                       fetch_valid;
  logic                                       read_last;
  logic                                       read_twice;

  // STAGE C AND RESPONSES
  logic                                       c_valid_q;
  logic                                       c_hint_q;
  logic                                       c_near_needed_q;
  logic                                       c_far_needed_q;
  prefetch_t                                  c_near_offer_q;
  prefetch_t                                  c_far_offer_q;
  logic                                       c_read_q;
  logic        [                        63:0] c_addr_q;
  prp_status_e                                c_status_q;
  prp_rsp_t                                   c_rsp;
  logic        [     $clog2(RSP_DEPTH+1)-1:0] rsp_count;
  logic        [$clog2(PREFETCH_DEPTH+1)-1:0] prefetch_count;
  logic        [   $clog2(AHEAD_DEPTH+3)-1:0] ahead_count;

  // The room check ahead of stage C keeps the response FIFO from refusing a push.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                       rsp_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // LIVE AFTER RESET
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // DISPATCH
  // The page count is ceil((PRP1 offset + length) / 4096), taken once per dispatch so no
  // request ever divides. It is formed in the dispatch cycle from registered fields, because
  // the port fields arrive too late for any carry chain. The whole pages of the length gain
  // 0, 1 or 2 from the sum within a page.
  function automatic page_idx_t page_count(logic [PAGE_SHIFT-1:0] offset, xfer_len_t length);
    logic      [PAGE_SHIFT-1:0] rest;
    logic      [  PAGE_SHIFT:0] low_sum;
    page_idx_t                  high;
    page_idx_t                  count;
    rest = length[PAGE_SHIFT-1:0];
    low_sum = {1'b0, offset} + {1'b0, rest};
    high = page_idx_t'(length[XFER_W-1:PAGE_SHIFT]);
    if (low_sum == '0) begin
      count = high;
    end else if (low_sum > (PAGE_SHIFT + 1)'(PAGE_BYTES)) begin
      count = high + page_idx_t'(2);
    end else begin
      count = high + page_idx_t'(1);
    end
    return count;
  endfunction

  // With a PRP1 offset whose sum with the tail of the length stays within a page, the last
  // chunk starts on the last page, and the chunk before it asks for that page as well.
  function automatic logic end_asked_twice(logic [PAGE_SHIFT-1:0] offset,
                                           logic [PAGE_SHIFT-1:0] rest);
    logic [PAGE_SHIFT:0] low_sum;
    low_sum = {1'b0, offset} + {1'b0, rest};
    return (offset != '0) && (rest != '0) && (low_sum <= (PAGE_SHIFT + 1)'(PAGE_BYTES));
  endfunction

  // A firmware task that reloads its command's PRP state is dispatched like a parse dispatch.
  // Parse owns the dispatch in its own cycle, and the task port is not ready then.
  assign dispatch_load = parse_all_xfer_valid || task_reload;

  // Dispatch is registered before it writes the cursor or offers windows, so nothing from the
  // port reaches the RAM macros or the cache.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dispatch_valid_q <= 1'b0;
      dispatch_task_q  <= 1'b0;
    end else if (ctrl_all_clear) begin
      dispatch_valid_q <= 1'b0;
      dispatch_task_q  <= 1'b0;
    end else begin
      dispatch_valid_q <= dispatch_load;
      dispatch_task_q  <= task_reload;
    end
  end

  // The parse fields are sampled every cycle and read only in the dispatch cycle after, so
  // the parse valid drives no register enables and the task ready stays short.
  always_ff @(posedge clk) begin
    parse_tag_q <= parse_all_xfer.tag;
    parse_fields_q.prp1 <= parse_all_xfer.xfer.prp1;
    parse_fields_q.prp2 <= parse_all_xfer.xfer.prp2;
    parse_fields_q.length <= parse_all_xfer.xfer.length;
    parse_offer_q <= parse_all_xfer.xfer.dir != DIR_NONE;
  end

  always_ff @(posedge clk) begin
    if (task_reload) begin
      task_tag_q    <= mbx_prp_task.tag;
      task_fields_q.prp1 <= mbx_prp_task.prp1;
      task_fields_q.prp2 <= mbx_prp_task.prp2;
      task_fields_q.length <= mbx_prp_task.xfer_len;
    end
  end

  assign dispatch_tag = dispatch_task_q ? task_tag_q : parse_tag_q;
  assign dispatch_fields = dispatch_task_q ? task_fields_q : parse_fields_q;

  always_comb begin
    dispatch_cursor.prp1 = dispatch_fields.prp1;
    dispatch_cursor.ptr = dispatch_fields.prp2;
    dispatch_cursor.npages =
        page_count(dispatch_fields.prp1[PAGE_SHIFT-1:0], dispatch_fields.length);
    dispatch_cursor.first_idx = page_idx_t'(1);
    dispatch_cursor.status = PRP_OK;
    dispatch_cursor.end_twice = end_asked_twice(dispatch_fields.prp1[PAGE_SHIFT-1:0],
                                                dispatch_fields.length[PAGE_SHIFT-1:0]);
  end

  // A firmware task offers no windows, because its probes fetch the windows it needs.
  assign dispatch_moves_data = !dispatch_task_q && parse_offer_q;
  assign dispatch_list = dispatch_valid_q && dispatch_moves_data &&
      (dispatch_cursor.npages > page_idx_t'(2));

  // CURSOR RAM
  // A list page hop is written from b_cursor_q in the cycle after it, so the write port and
  // the forwarding into stage A start from flops. Dispatch owns the port when both write, and
  // the hop then waits, holding stage B.
  assign cursor_wr_en = dispatch_valid_q || hop_write_q;
  assign cursor_wr_addr = dispatch_valid_q ? TAG_AW'(dispatch_tag) : TAG_AW'(b_req_q.tag);
  assign cursor_wr_data = dispatch_valid_q ? dispatch_cursor : b_cursor_q;

  // The read follows the request port or the hold register, never the stage A handshake,
  // because the macro address would otherwise wait on the cache lookup. Stage A keeps its
  // cursor in a_cursor_q.
  // A probe's turn flop moves the address to the probe's tag a cycle before stage A takes it.
  assign cursor_rd_addr = probe_turn   ? TAG_AW'(probe_tag) :
                          hold_valid_q ? TAG_AW'(hold_req_q.tag) : TAG_AW'(dm_prp_req.tag);

  okn_ram_1r1w #(
      .WIDTH($bits(cursor_t)),
      .DEPTH(NUM_CMD_TAGS)
  ) u_cursor (
      .clk    (clk),
      .wr_en  (cursor_wr_en),
      .wr_addr(cursor_wr_addr),
      .wr_data(cursor_wr_data),
      .rd_en  (1'b1),
      .rd_addr(cursor_rd_addr),
      .rd_data(cursor_rd_data)
  );

  // The RAM returns old data for a read in the cycle of a write, so the last write is kept
  // for one cycle and the write in progress is forwarded as well.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cursor_write_q <= 1'b0;
    end else begin
      cursor_write_q <= cursor_wr_en;
    end
  end

  always_ff @(posedge clk) begin
    if (cursor_wr_en) begin
      cursor_write_tag_q  <= cmd_tag_t'(cursor_wr_addr);
      cursor_write_data_q <= cursor_wr_data;
    end
  end

  always_comb begin
    cursor_from_ram = cursor_rd_data;
    if (cursor_write_q && (cursor_write_tag_q == a_req_q.tag)) begin
      cursor_from_ram = cursor_write_data_q;
    end
    cursor_for_a = a_fresh_q ? cursor_from_ram : a_cursor_q;
    if (hop_write_q && (b_req_q.tag == a_req_q.tag)) begin
      cursor_for_a = b_cursor_q;
    end
    if (dispatch_valid_q && (dispatch_tag == a_req_q.tag)) begin
      cursor_for_a = dispatch_cursor;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hop_write_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      hop_write_q <= 1'b0;
    end else if (b_hop_done || !dispatch_valid_q) begin
      hop_write_q <= b_hop_done && (!b_probe_q || b_move_q);
    end
  end

  // REQUEST HOLD
  // The request ready comes from the hold register alone, so it never waits on the cache
  // lookup. A request that stage A cannot take in its cycle is held, and stage A takes the
  // held request before the port, in the cycle it would have taken it from the port.
  assign prp_dm_req_ready = live_q && !hold_valid_q;
  assign port_fire = dm_prp_req_valid && prp_dm_req_ready;
  assign a_take_hold = a_free && !probe_turn && hold_valid_q;
  assign a_take_port = a_free && !probe_turn && port_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      hold_valid_q <= 1'b0;
    end else if (port_fire || a_take_hold) begin
      hold_valid_q <= port_fire && !a_take_port;
    end
  end

  always_ff @(posedge clk) begin
    if (port_fire) begin
      hold_req_q <= dm_prp_req;
    end
  end

  // STAGE A
  // A probe takes stage A while its turn flop is set, and requests wait for that cycle.
  assign a_free = live_q && (!a_valid_q || a_advance);
  assign probe_taken = a_free && probe_turn;
  assign a_advance = a_valid_q && (!b_valid_q || b_done || probe_end);
  assign a_accept = a_take_hold || a_take_port || probe_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q <= 1'b0;
      a_fresh_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      a_valid_q <= 1'b0;
      a_fresh_q <= 1'b0;
    end else begin
      if (a_free || a_advance) begin
        a_valid_q <= a_accept;
      end
      a_fresh_q <= a_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (a_accept) begin
      a_probe_q <= probe_taken;
      a_move_q  <= probe_move;
      a_entry_q <= probe_entry;
      if (probe_taken) begin
        a_req_q.tag   <= probe_tag;
        a_req_q.index <= probe_index;
      end else if (hold_valid_q) begin
        a_req_q <= hold_req_q;
      end else begin
        a_req_q <= dm_prp_req;
      end
    end
    if (a_valid_q) begin
      a_cursor_q <= cursor_for_a;
    end
  end

  // STAGE B: WHERE THE ENTRY IS
  // The entry's place is worked out as the request enters stage B, so the cache lookup starts
  // from flops. After a list page hop it is worked out again from the new cursor, which
  // costs one cycle per list page.
  function automatic where_t locate(page_idx_t index, cursor_t cursor);
    where_t                 where;
    logic      [QIDX_W-1:0] first_q;
    page_idx_t              rel;
    logic      [  QIDX_W:0] qword;
    page_idx_t              remaining;
    logic      [  QIDX_W:0] capacity;
    first_q = cursor.ptr[PAGE_SHIFT-1:3];
    rel = index - cursor.first_idx;
    qword = {1'b0, first_q} + {1'b0, rel};
    remaining = cursor.npages - cursor.first_idx;
    capacity = (QIDX_W + 1)'(512) - {1'b0, first_q};
    where.chained = {1'b0, remaining} > capacity;
    where.last_qword = where.chained ? LAST_QWORD : first_q + remaining - QIDX_W'(1);
    where.hop = where.chained && (qword >= {1'b0, LAST_QWORD});
    where.qword = qword[QIDX_W-1:0];
    where.pages_after = remaining - (page_idx_t'(LAST_QWORD) - page_idx_t'(first_q));
    where.end_twice = cursor.end_twice;

    // index 0, PRP2 as the second page, and a list page known bad need no list entry
    where.direct = 1'b1;
    where.direct_addr = '0;
    where.direct_status = PRP_OK;
    if (index == '0) begin
      where.direct_addr = cursor.prp1;
    end else if (cursor.npages <= page_idx_t'(2)) begin
      where.direct_addr = cursor.ptr;
      if (cursor.ptr[PAGE_SHIFT-1:0] != '0) begin
        where.direct_status = PRP_INVALID_OFFS;
      end
    end else if (cursor.status != PRP_OK) begin
      where.direct_status = cursor.status;
    end else begin
      where.direct = 1'b0;
    end
    return where;
  endfunction

  assign b_relocate = b_valid_q && !b_located_q;
  assign b_where_next = b_relocate ? locate(
      b_req_q.index, b_cursor_q
  ) : locate(
      a_req_q.index, cursor_for_a
  );
  assign b_window = b_where_q.qword[QIDX_W-1:3];
  assign b_first_q = b_cursor_q.ptr[PAGE_SHIFT-1:3];

  assign lookup_valid = b_valid_q && b_located_q && !b_where_q.direct;
  assign lookup_addr = b_where_q.hop ? {b_cursor_q.ptr[AXI_ADDR_W-1:PAGE_SHIFT], 6'h3F} :
                                       {b_cursor_q.ptr[AXI_ADDR_W-1:PAGE_SHIFT], b_window};
  assign fetch_valid = lookup_valid && !lookup_hit;
  assign rsp_room = (32'(rsp_count) + 32'(c_valid_q)) < RSP_DEPTH;
  assign b_done = b_valid_q && b_located_q && !b_probe_q && rsp_room && !hop_write_q &&
                  (b_where_q.direct || (!b_where_q.hop && lookup_ready));
  assign read_en = b_done && !b_where_q.direct;
  assign b_hop_done = lookup_valid && b_where_q.hop && lookup_ready && !hop_write_q;
  assign read_last = b_where_q.qword == b_where_q.last_qword;

  // With a PRP1 offset, chunk k asks for page k + 1 after page k, and chunk k + 1 asks for it
  // again. Only the last page can be asked for once.
  assign read_twice = (b_cursor_q.prp1[PAGE_SHIFT-1:0] != '0) && (!read_last || b_where_q.end_twice);

  // A probe never waits in stage B. It ends in the cycle of its lookup unless it takes a list
  // page hop, and a window that is not there is fetched while the probe parks.
  assign probe_end = b_valid_q && b_located_q && b_probe_q && !hop_write_q &&
                     !(b_where_q.hop && lookup_valid && lookup_ready);
  assign probe_present = b_where_q.direct || (!b_where_q.hop && lookup_ready);
  assign probe_parked = lookup_hit || lookup_alloc;
  assign lookup_hold = b_probe_q;

  // next list page from the chain entry
  always_comb begin
    b_hop_cursor = b_cursor_q;
    b_hop_cursor.ptr = {lookup_chain[AXI_ADDR_W-1:PAGE_SHIFT], PAGE_SHIFT'(0)};
    b_hop_cursor.first_idx = b_cursor_q.first_idx + page_idx_t'(LAST_QWORD) -
                             page_idx_t'(b_first_q);
    if (lookup_error) begin
      b_hop_cursor.status = PRP_XFER_ERROR;
    end else if (lookup_chain[PAGE_SHIFT-1:0] != '0) begin
      b_hop_cursor.status = PRP_INVALID_OFFS;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q   <= 1'b0;
      b_located_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      b_valid_q   <= 1'b0;
      b_located_q <= 1'b0;
    end else begin
      if (a_advance || b_done || probe_end) begin
        b_valid_q <= a_advance;
      end
      if (a_advance || b_relocate) begin
        b_located_q <= 1'b1;
      end else if (b_hop_done) begin
        b_located_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (a_advance) begin
      b_req_q    <= a_req_q;
      b_cursor_q <= cursor_for_a;
      b_probe_q  <= a_probe_q;
      b_move_q   <= a_move_q;
      b_entry_q  <= a_entry_q;
    end else if (b_hop_done) begin
      b_cursor_q <= b_hop_cursor;
    end
    if (a_advance || b_relocate) begin
      b_where_q <= b_where_next;
    end
  end

  // PREFETCH
  // Each hit offers the next two windows of its list. The first window of the next list page
  // comes from the chain entry, so from the second-last window of a page the offer asks the
  // cache to follow the chain once the last window is present.
  always_comb begin
    near_offer = '0;
    far_offer = '0;
    near_needed = 1'b0;
    far_needed = 1'b0;
    near_offer.tag = b_req_q.tag;
    far_offer.tag = b_req_q.tag;
    near_offer.addr = {b_cursor_q.ptr[AXI_ADDR_W-1:PAGE_SHIFT], b_window + 6'd1};
    far_offer.addr = {b_cursor_q.ptr[AXI_ADDR_W-1:PAGE_SHIFT], b_window + 6'd2};
    if (b_window < 6'd62) begin
      near_needed = b_where_q.last_qword > {b_window, 3'd7};
      far_needed  = b_where_q.last_qword > {b_window + 6'd1, 3'd7};
    end else if (b_window == 6'd62) begin
      near_needed = b_where_q.last_qword > {b_window, 3'd7};
      far_needed = b_where_q.chained;
      far_offer.addr = {b_cursor_q.ptr[AXI_ADDR_W-1:PAGE_SHIFT], 6'h3F};
      far_offer.follow = 1'b1;
    end else if (b_where_q.chained && !lookup_error && (lookup_chain[PAGE_SHIFT-1:0] == '0)) begin
      near_needed = 1'b1;
      near_offer.addr = {lookup_chain[AXI_ADDR_W-1:PAGE_SHIFT], 6'd0};
      far_needed = b_where_q.pages_after > page_idx_t'(8);
      far_offer.addr = {lookup_chain[AXI_ADDR_W-1:PAGE_SHIFT], 6'd1};
    end
  end

  // Offers are compared with the last two pushed in the cycle after the read, so the
  // comparison starts from flops and not from the cache lookup.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_hint_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      c_hint_q <= 1'b0;
    end else begin
      c_hint_q <= read_en && (near_needed || far_needed);
    end
  end

  always_ff @(posedge clk) begin
    if (read_en) begin
      c_near_needed_q <= near_needed;
      c_far_needed_q  <= far_needed;
      c_near_offer_q  <= near_offer;
      c_far_offer_q   <= far_offer;
    end
  end

  assign near_seen = (offer_seen_q[0] && (offer_history_q[0] == c_near_offer_q)) ||
                     (offer_seen_q[1] && (offer_history_q[1] == c_near_offer_q));
  assign far_seen = (offer_seen_q[0] && (offer_history_q[0] == c_far_offer_q)) ||
                    (offer_seen_q[1] && (offer_history_q[1] == c_far_offer_q));

  // Dispatch offers the first two windows of its list, the second one a cycle later. Offers
  // wait in their own queue and go to the cache while it holds few windows ahead, so the
  // windows of the commands in progress are never pushed out by those of queued commands.
  always_comb begin
    dispatch_offer.tag = dispatch_tag;
    dispatch_offer.addr = dispatch_cursor.ptr[AXI_ADDR_W-1:6];
    dispatch_offer.follow = 1'b0;
    dispatch_offer.ahead = 1'b1;
    dispatch_second = dispatch_offer;
    dispatch_entries = dispatch_cursor.npages - page_idx_t'(1);
    dispatch_second_needed = dispatch_list &&
        (dispatch_entries > (page_idx_t'(8) - page_idx_t'(dispatch_cursor.ptr[5:3])));
    if (dispatch_cursor.ptr[11:6] == '1) begin
      dispatch_second.follow = 1'b1;
    end else begin
      dispatch_second.addr = dispatch_offer.addr + WADDR_W'(1);
    end
  end

  // COMMANDS STARTED
  // A request sets its tag's bit a cycle after the accept and a dispatch clears it. A request
  // can arrive in the cycle of its own dispatch, so the set wins.
  always_comb begin
    for (int t = 0; t < NUM_CMD_TAGS; t++) begin
      started_set[t]   = a_fresh_q && (TAG_AW'(a_req_q.tag) == TAG_AW'(t));
      started_clear[t] = dispatch_valid_q && (TAG_AW'(dispatch_tag) == TAG_AW'(t));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= '0;
    end else if (ctrl_all_clear) begin
      started_q <= '0;
    end else begin
      for (int t = 0; t < NUM_CMD_TAGS; t++) begin
        if (started_set[t] || started_clear[t]) started_q[t] <= started_set[t];
      end
    end
  end

  // A queued offer whose command has sent a request is dropped. The command's own lookups and
  // their offers fetch what it still needs, and a window taken for a command that has already
  // passed it, or finished, would stay marked as ahead and close the cache to dispatch offers.
  assign ahead_stale = ahead_pop_valid && started_q[TAG_AW'(ahead_pop_data.tag)];

  // An offer goes straight to the cache when nothing waits ahead of it.
  logic ahead_offer;
  logic ahead_open;
  logic ahead_direct;
  logic hint_wanted;
  logic hint_push;
  logic push_wanted;

  assign ahead_offer = dispatch_list || second_pending_q;
  assign ahead_push_data = dispatch_list ? dispatch_offer : second_offer_q;
  assign ahead_open = ahead_room && (prefetch_count == '0) && !ctrl_all_quiesce && !hint_push;
  assign ahead_direct = ahead_offer && (ahead_count == '0) && ahead_open;
  assign ahead_push = ahead_offer && !ahead_direct;

  okn_fifo_ram #(
      .WIDTH($bits(prefetch_t)),
      .DEPTH(AHEAD_DEPTH)
  ) u_ahead_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ctrl_all_clear),
      .push_valid(ahead_push),
      .push_ready(ahead_push_ready),
      .push_data (ahead_push_data),
      .pop_valid (ahead_pop_valid),
      .pop_ready (ahead_pop),
      .pop_data  (ahead_pop_data),
      .count     (ahead_count)
  );

  assign hint_wanted = c_hint_q &&
      ((c_near_needed_q && !near_seen) || (c_far_needed_q && !far_seen));
  assign hint_push = hint_wanted && !ctrl_all_quiesce;

  // The push and its data are worked out without the drain input, which then only gates the
  // push, because it arrives late and the queue write fans out to every entry.
  assign push_wanted = hint_wanted || (ahead_room && (prefetch_count == '0) &&
      ((ahead_offer && (ahead_count == '0)) || (ahead_pop_valid && !ahead_stale)));
  assign prefetch_push = push_wanted && !ctrl_all_quiesce;

  always_comb begin
    if (hint_wanted) begin
      prefetch_push_data = (c_near_needed_q && !near_seen) ? c_near_offer_q : c_far_offer_q;
    end else if (ahead_offer && (ahead_count == '0)) begin
      prefetch_push_data = ahead_push_data;
    end else begin
      prefetch_push_data = ahead_pop_data;
    end
  end

  assign ahead_pop = !ahead_direct && ahead_pop_valid &&
                     (ahead_stale || (ahead_open && prefetch_push_ready));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_seen_q     <= '0;
      second_pending_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      offer_seen_q     <= '0;
      second_pending_q <= 1'b0;
    end else begin
      if (prefetch_push && prefetch_push_ready) begin
        offer_seen_q <= {offer_seen_q[0], 1'b1};
      end
      if (dispatch_list) begin
        second_pending_q <= dispatch_second_needed;
      end else if (ahead_direct || ahead_push_ready || ctrl_all_quiesce) begin
        second_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (prefetch_push && prefetch_push_ready) begin
      offer_history_q[1] <= offer_history_q[0];
      offer_history_q[0] <= prefetch_push_data;
    end
    if (dispatch_list) begin
      second_offer_q <= dispatch_second;
    end
  end

  // a full queue drops the hint, and a later hit offers it again
  okn_fifo #(
      .WIDTH($bits(prefetch_t)),
      .DEPTH(PREFETCH_DEPTH)
  ) u_prefetch_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ctrl_all_clear),
      .push_valid(prefetch_push),
      .push_ready(prefetch_push_ready),
      .push_data (prefetch_push_data),
      .pop_valid (prefetch_pop_valid),
      .pop_ready (prefetch_pop),
      .pop_data  (prefetch_pop_data),
      .count     (prefetch_count)
  );

  // TASK ENTRIES
  okn_prp_task #(
      .NUM_ENTRIES(NUM_TASK_ENTRIES),
      .NUM_WINDOWS(NUM_WINDOWS)
  ) u_task (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctrl_all_clear        (ctrl_all_clear),
      .mbx_prp_task_valid    (mbx_prp_task_valid),
      .prp_mbx_task_ready    (prp_mbx_task_ready),
      .mbx_prp_task          (mbx_prp_task),
      .parse_all_xfer_valid  (parse_all_xfer_valid),
      .task_reload           (task_reload),
      .prp_mbx_window_valid  (prp_mbx_window_valid),
      .prp_mbx_window_tag    (prp_mbx_window_tag),
      .probe_turn            (probe_turn),
      .probe_tag             (probe_tag),
      .probe_index           (probe_index),
      .probe_move            (probe_move),
      .probe_entry           (probe_entry),
      .probe_taken           (probe_taken),
      .probe_end             (probe_end),
      .probe_end_entry       (b_entry_q),
      .probe_present         (probe_present),
      .probe_parked          (probe_parked),
      .probe_window          (lookup_slot),
      .fill_valid            (fill_valid),
      .fill_window           (fill_window),
      .lookup_done_valid     (b_done),
      .lookup_done_tag       (b_req_q.tag),
      .lookup_done_index     (b_req_q.index),
      .dm_prp_task_done_valid(dm_prp_task_done_valid),
      .dm_prp_task_done_tag  (dm_prp_task_done_tag),
      .entry_release         (entry_release)
  );

  // WINDOW CACHE
  okn_prp_cache #(
      .NUM_WINDOWS(NUM_WINDOWS),
      .NUM_HOLDERS(NUM_TASK_ENTRIES)
  ) u_cache (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctrl_all_quiesce(ctrl_all_quiesce),
      .ctrl_all_clear  (ctrl_all_clear),
      .lookup_valid    (lookup_valid),
      .lookup_tag      (b_req_q.tag),
      .lookup_addr     (lookup_addr),
      .lookup_hit      (lookup_hit),
      .lookup_ready    (lookup_ready),
      .lookup_error    (lookup_error),
      .lookup_chain    (lookup_chain),
      .lookup_hop      (b_hop_done),
      .read_en         (read_en),
      .read_qword      (b_where_q.qword[2:0]),
      .read_last       (read_last),
      .read_twice      (read_twice),
      .read_data       (read_data),
      .fetch_valid     (fetch_valid),
      .lookup_alloc    (lookup_alloc),
      .lookup_slot     (lookup_slot),
      .lookup_hold     (lookup_hold),
      .lookup_holder   (b_entry_q),
      .hold_release    (entry_release),
      .fill_valid      (fill_valid),
      .fill_window     (fill_window),
      .prefetch_valid  (prefetch_pop_valid),
      .prefetch_done   (prefetch_pop),
      .prefetch_tag    (prefetch_pop_data.tag),
      .prefetch_addr   (prefetch_pop_data.addr),
      .prefetch_follow (prefetch_pop_data.follow),
      .prefetch_ahead  (prefetch_pop_data.ahead),
      .ahead_room      (ahead_room),
      .end_valid       (dm_prp_done_valid),
      .end_tag         (dm_prp_done_tag),
      .inval_valid     (dispatch_valid_q),
      .inval_tag       (dispatch_tag),
      .prp_rd_req_valid(prp_rd_req_valid),
      .rd_prp_req_ready(rd_prp_req_ready),
      .prp_rd_req      (prp_rd_req),
      .rd_prp_rsp_valid(rd_prp_rsp_valid),
      .prp_rd_rsp_ready(prp_rd_rsp_ready),
      .rd_prp_rsp      (rd_prp_rsp)
  );

  // STAGE C
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      c_valid_q <= 1'b0;
    end else begin
      c_valid_q <= b_done;
    end
  end

  always_ff @(posedge clk) begin
    if (b_done) begin
      c_read_q <= !b_where_q.direct;
      c_addr_q <= b_where_q.direct_addr;
      c_status_q <= b_where_q.direct ? b_where_q.direct_status :
                    (lookup_error ? PRP_XFER_ERROR : PRP_OK);
    end
  end

  always_comb begin
    c_rsp.addr   = c_read_q ? read_data : c_addr_q;
    c_rsp.status = c_status_q;
    if (c_read_q && (c_status_q == PRP_OK) && (read_data[PAGE_SHIFT-1:0] != '0)) begin
      c_rsp.status = PRP_INVALID_OFFS;
    end
  end

  // RESPONSES IN REQUEST ORDER
  okn_fifo #(
      .WIDTH($bits(prp_rsp_t)),
      .DEPTH(RSP_DEPTH)
  ) u_rsp_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ctrl_all_clear),
      .push_valid(c_valid_q),
      .push_ready(rsp_push_ready),
      .push_data (c_rsp),
      .pop_valid (prp_dm_rsp_valid),
      .pop_ready (dm_prp_rsp_ready),
      .pop_data  (prp_dm_rsp),
      .count     (rsp_count)
  );

endmodule
