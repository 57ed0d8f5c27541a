// Unit testbench of the PRP engine with a host memory model holding the PRP lists.
module tb_prp;
  import okn_pkg::*;

  localparam int unsigned NUM_CMD_TAGS = 1024;
  localparam longint unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned MAX_PAGES = 257;
  localparam longint unsigned LIST_REGION = 64'h0000_0040_0000_0000;
  localparam longint unsigned DATA_REGION = 64'h0000_0800_0000_0000;

  logic           clk;
  logic           rst_n;
  logic           ctrl_all_quiesce;
  logic           ctrl_all_clear;
  logic           parse_all_xfer_valid;
  xfer_dispatch_t parse_all_xfer;
  logic           dm_prp_req_valid;
  logic           prp_dm_req_ready;
  prp_req_t       dm_prp_req;
  logic           prp_dm_rsp_valid;
  logic           dm_prp_rsp_ready;
  prp_rsp_t       prp_dm_rsp;
  logic           prp_rd_req_valid;
  logic           rd_prp_req_ready;
  rd_req_t        prp_rd_req;
  logic           rd_prp_rsp_valid;
  logic           prp_rd_rsp_ready;
  rd_rsp_t        rd_prp_rsp;
  logic           mbx_prp_task_valid;
  logic           prp_mbx_task_ready;
  fw_task_t       mbx_prp_task;
  logic           prp_mbx_window_valid;
  cmd_tag_t       prp_mbx_window_tag;
  logic           dm_prp_task_done_valid;
  cmd_tag_t       dm_prp_task_done_tag;
  logic           dm_prp_done_valid;
  cmd_tag_t       dm_prp_done_tag;

  okn_prp #(
      .NUM_CMD_TAGS(NUM_CMD_TAGS)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctrl_all_quiesce      (ctrl_all_quiesce),
      .ctrl_all_clear        (ctrl_all_clear),
      .parse_all_xfer_valid  (parse_all_xfer_valid),
      .parse_all_xfer        (parse_all_xfer),
      .mbx_prp_task_valid    (mbx_prp_task_valid),
      .prp_mbx_task_ready    (prp_mbx_task_ready),
      .mbx_prp_task          (mbx_prp_task),
      .prp_mbx_window_valid  (prp_mbx_window_valid),
      .prp_mbx_window_tag    (prp_mbx_window_tag),
      .dm_prp_task_done_valid(dm_prp_task_done_valid),
      .dm_prp_task_done_tag  (dm_prp_task_done_tag),
      .dm_prp_done_valid     (dm_prp_done_valid),
      .dm_prp_done_tag       (dm_prp_done_tag),
      .dm_prp_req_valid      (dm_prp_req_valid),
      .prp_dm_req_ready      (prp_dm_req_ready),
      .dm_prp_req            (dm_prp_req),
      .prp_dm_rsp_valid      (prp_dm_rsp_valid),
      .dm_prp_rsp_ready      (dm_prp_rsp_ready),
      .prp_dm_rsp            (prp_dm_rsp),
      .prp_rd_req_valid      (prp_rd_req_valid),
      .rd_prp_req_ready      (rd_prp_req_ready),
      .prp_rd_req            (prp_rd_req),
      .rd_prp_rsp_valid      (rd_prp_rsp_valid),
      .prp_rd_rsp_ready      (prp_rd_rsp_ready),
      .rd_prp_rsp            (rd_prp_rsp)
  );

  // CLOCK AND WATCHDOG
  longint unsigned cycle;
  int unsigned     errors;
  string           test_name = "prp";

  // the run's seed also seeds $urandom
  initial begin
    int unsigned seed;
    if ($value$plusargs("verilator+seed+%d", seed)) void'($urandom(seed));
  end

  // reset falls before the first clock edge so that every flop sees it
  initial begin
    clk = 1'b0;
    #2;
    forever #1 clk = ~clk;
  end

  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        $display("TEST FAIL %s: watchdog after %0d cycles", test_name, cycle);
        $finish;
      end
    end
  end

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      if (errors < 20) $display("ERROR @%0d %s", cycle, what);
    end
  endtask

  // HOST MEMORY MODEL
  longint unsigned host_qword    [longint unsigned];
  bit              failing_window[longint unsigned];
  int unsigned     latency_min;
  int unsigned     latency_max;
  int unsigned     ar_ready_pct;
  bit              discard_all;
  int unsigned     list_reads;

  typedef struct {
    rd_tag_t         tag;
    longint unsigned addr;
    longint unsigned due;
    int unsigned     beat;
  } host_read_t;

  host_read_t host_reads[$];

  function automatic longint unsigned host_read_qword(longint unsigned addr);
    if (host_qword.exists(addr >> 3)) return host_qword[addr>>3];
    return 64'hBAD0_0000_0000_0000 | addr;
  endfunction

  always @(negedge clk) begin
    rd_prp_req_ready <= ($urandom_range(0, 99) < ar_ready_pct);
  end

  always @(posedge clk) begin
    if (rst_n && prp_rd_req_valid && rd_prp_req_ready) begin
      host_read_t r;
      r.tag  = prp_rd_req.tag;
      r.addr = prp_rd_req.addr;
      r.due  = cycle + longint'($urandom_range(latency_min, latency_max));
      r.beat = 0;
      host_reads.push_back(r);
      list_reads++;
    end
  end

  // R beats of reads that are due, interleaved by a random pick each cycle
  always @(negedge clk) begin
    int ready_idx[$];
    ready_idx.delete();
    rd_prp_rsp_valid <= 1'b0;
    if (rst_n && prp_rd_rsp_ready) begin
      for (int i = 0; i < host_reads.size(); i++) begin
        if (host_reads[i].due <= cycle) ready_idx.push_back(i);
      end
      if (ready_idx.size() > 0 && $urandom_range(0, 3) != 0) begin
        int pick;
        host_read_t r;
        rd_rsp_t beat;
        pick = ready_idx[$urandom_range(0, ready_idx.size()-1)];
        r = host_reads[pick];
        beat.tag = r.tag;
        for (int q = 0; q < 4; q++) begin
          beat.data[q*64+:64] = host_read_qword(r.addr + longint'(r.beat * 32 + q * 8));
        end
        beat.resp = failing_window.exists(r.addr >> 6) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        beat.last = (r.beat == 1);
        beat.discard = discard_all;
        rd_prp_rsp_valid <= 1'b1;
        rd_prp_rsp <= beat;
        if (r.beat == 1) begin
          host_reads.delete(pick);
        end else begin
          host_reads[pick].beat = 1;
        end
      end
    end
  end

  // COMMAND BUILDER
  // Expected page addresses and statuses follow the PRP rules: index 0 is PRP1, index 1 is
  // PRP2 for a two-page transfer, and otherwise the list runs from PRP2 with the last entry
  // of each list page pointing to the next page while more than one entry remains.
  typedef struct {
    cmd_tag_t        tag;
    longint unsigned prp1;
    longint unsigned prp2;
    int unsigned     length;
    int unsigned     npages;
    longint unsigned addr[MAX_PAGES];
    prp_status_e     status[MAX_PAGES];
    longint unsigned entry_window[MAX_PAGES];
  } command_t;

  longint unsigned next_list_page;
  longint unsigned next_data_page;

  function automatic longint unsigned new_list_page();
    next_list_page += 64'h1000 * longint'($urandom_range(1, 3));
    return next_list_page;
  endfunction

  function automatic longint unsigned new_data_page();
    next_data_page += 64'h1000 * longint'($urandom_range(1, 1000));
    return next_data_page;
  endfunction

  // bad_offset_index: a list entry (or PRP2) given a nonzero offset; fail_entry_index: the
  // entry whose 64-byte window answers with SLVERR
  function automatic void build_command(ref command_t cmd, input cmd_tag_t tag,
                                        input longint unsigned prp1_offset,
                                        input int unsigned length, input int unsigned list_qword,
                                        input int bad_offset_index, input int fail_entry_index);
    longint unsigned page;
    int unsigned     q;
    bit              failed_chain;
    cmd.tag    = tag;
    cmd.prp1   = new_data_page() + prp1_offset;
    cmd.length = length;
    cmd.npages = int'((prp1_offset + longint'(length) + 4095) >> 12);
    for (int i = 0; i < MAX_PAGES; i++) begin
      cmd.status[i] = PRP_OK;
      cmd.addr[i] = 0;
      cmd.entry_window[i] = 0;
    end
    cmd.addr[0] = cmd.prp1;
    if (cmd.npages <= 2) begin
      cmd.prp2 = new_data_page();
      if (bad_offset_index == 1) begin
        cmd.prp2 += 64'h800;
        cmd.status[1] = PRP_INVALID_OFFS;
      end
      cmd.addr[1] = cmd.prp2;
      return;
    end

    page = new_list_page();
    q = list_qword;
    cmd.prp2 = page + longint'(q * 8);
    for (int i = 1; i < cmd.npages; i++) begin
      if (q == 511 && (cmd.npages - i) > 1) begin
        longint unsigned next_page;
        next_page = new_list_page();
        host_qword[(page+longint'(q*8))>>3] = next_page;
        page = next_page;
        q = 0;
      end
      cmd.addr[i] = new_data_page();
      if (i == bad_offset_index) begin
        cmd.addr[i] += 64'h200;
        cmd.status[i] = PRP_INVALID_OFFS;
      end
      host_qword[(page+longint'(q*8))>>3] = cmd.addr[i];
      cmd.entry_window[i] = (page + longint'(q * 8)) >> 6;
      q++;
    end

    // a failing window spoils its own entries and, when it holds a chain entry, every
    // entry behind that chain
    if (fail_entry_index > 0) begin
      longint unsigned bad;
      bad = cmd.entry_window[fail_entry_index];
      failing_window[bad] = 1'b1;
      failed_chain = 1'b0;
      for (int i = 1; i < cmd.npages; i++) begin
        if (i > 1 && cmd.entry_window[i] >> 6 != cmd.entry_window[i-1] >> 6 &&
            cmd.entry_window[i-1] == bad && (cmd.entry_window[i-1] & 63) == 63) begin
          failed_chain = 1'b1;
        end
        if (cmd.entry_window[i] == bad || failed_chain) cmd.status[i] = PRP_XFER_ERROR;
      end
    end
  endfunction

  task automatic drive_dispatch(ref command_t cmd);
    parse_all_xfer_valid = 1'b1;
    parse_all_xfer.tag = cmd.tag;
    parse_all_xfer.xfer.dir = DIR_TO_HOST;
    parse_all_xfer.xfer.length = xfer_len_t'(cmd.length);
    parse_all_xfer.xfer.prp1 = cmd.prp1;
    parse_all_xfer.xfer.prp2 = cmd.prp2;
    parse_all_xfer.xfer.awid = '0;
  endtask

  task automatic dispatch(ref command_t cmd);
    @(negedge clk);
    drive_dispatch(cmd);
    @(negedge clk);
    parse_all_xfer_valid = 1'b0;
    parse_all_xfer = 'x;
  endtask

  // DATA MOVER MODEL
  command_t        active        [        $];
  int              next_index    [        $];
  prp_req_t        expected_req  [        $];
  longint unsigned sent_cycle    [        $];
  int unsigned     rsp_ready_pct;
  int unsigned     req_gap_max;
  longint unsigned max_wait;
  longint unsigned tag_wait      [cmd_tag_t];
  command_t        by_tag        [cmd_tag_t];

  always @(negedge clk) begin
    dm_prp_rsp_ready <= ($urandom_range(0, 99) < rsp_ready_pct);
  end

  // responses are checked against the request they answer, in request order
  always @(posedge clk) begin
    if (rst_n && prp_dm_rsp_valid && dm_prp_rsp_ready) begin
      if (expected_req.size() == 0) begin
        check(1'b0, "response without a request");
      end else begin
        prp_req_t r;
        command_t c;
        longint unsigned waited;
        r = expected_req.pop_front();
        waited = cycle - sent_cycle.pop_front();
        if (waited > max_wait) max_wait = waited;
        if (!tag_wait.exists(r.tag) || waited > tag_wait[r.tag]) tag_wait[r.tag] = waited;
        c = by_tag[r.tag];
        check(prp_dm_rsp.status == c.status[r.index], $sformatf(
              "tag %0d index %0d status %s, expected %s",
              r.tag,
              r.index,
              prp_dm_rsp.status.name(),
              c.status[r.index].name()
              ));
        if (c.status[r.index] == PRP_OK) begin
          check(prp_dm_rsp.addr == c.addr[r.index], $sformatf(
                "tag %0d index %0d address %0h, expected %0h",
                r.tag,
                r.index,
                prp_dm_rsp.addr,
                c.addr[r.index]
                ));
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && dm_prp_req_valid && prp_dm_req_ready) begin
      expected_req.push_back(dm_prp_req);
      sent_cycle.push_back(cycle);
    end
  end

  // ready depends only on flops, so its value at the falling edge is what the rising edge takes
  task automatic wait_accept();
    bit accepted;
    do begin
      accepted = prp_dm_req_ready;
      @(negedge clk);
    end while (!accepted);
  endtask

  // Each request comes from a random active command, in non-decreasing page index with
  // an occasional repeat, until every page of every command has been asked for.
  task automatic run_requests(input int unsigned bound);
    while (active.size() > 0) begin
      int pick;
      if (expected_req.size() < bound && $urandom_range(0, req_gap_max) == 0) begin
        pick = $urandom_range(0, active.size() - 1);
        dm_prp_req_valid = 1'b1;
        dm_prp_req.tag = active[pick].tag;
        dm_prp_req.index = page_idx_t'(next_index[pick]);
        wait_accept();
        dm_prp_req_valid = 1'b0;
        if ($urandom_range(0, 9) != 0) next_index[pick]++;
        if (next_index[pick] >= active[pick].npages) begin
          active.delete(pick);
          next_index.delete(pick);
        end
      end else begin
        dm_prp_req_valid = 1'b0;
        @(negedge clk);
      end
    end
    dm_prp_req_valid = 1'b0;
    while (expected_req.size() > 0) @(negedge clk);
  endtask

  task automatic add_command(ref command_t cmd);
    by_tag[cmd.tag] = cmd;
    dispatch(cmd);
    active.push_back(cmd);
    next_index.push_back(0);
  endtask

  // TESTS
  task automatic directed_commands();
    command_t c;
    // PRP1 only, aligned and unaligned
    build_command(c, 10'd1, 0, 4096, 0, -1, -1);
    add_command(c);
    build_command(c, 10'd2, 64'h123, 512, 0, -1, -1);
    add_command(c);
    // PRP1 and PRP2
    build_command(c, 10'd3, 64'h800, 4096, 0, -1, -1);
    add_command(c);
    build_command(c, 10'd4, 0, 8192, 0, -1, -1);
    add_command(c);
    run_requests(6);

    // lists of 3 to 257 pages
    build_command(c, 10'd5, 0, 3 * 4096, 0, -1, -1);
    add_command(c);
    build_command(c, 10'd6, 64'h10, 4096 * 16, 13, -1, -1);
    add_command(c);
    build_command(c, 10'd7, 0, 1 << 20, 0, -1, -1);
    add_command(c);
    build_command(c, 10'd8, 64'hFFC, 1 << 20, 200, -1, -1);
    add_command(c);
    run_requests(8);

    // list two entries before its page ends behind an unaligned PRP1, and other chains
    build_command(c, 10'd9, 64'h204, 1 << 20, 510, -1, -1);
    add_command(c);
    build_command(c, 10'd10, 64'h40, 4096 * 20, 505, -1, -1);
    add_command(c);
    build_command(c, 10'd11, 0, 4096 * 40, 511, -1, -1);
    add_command(c);
    build_command(c, 10'd12, 64'h204, 4096 * 3, 510, -1, -1);
    add_command(c);
    run_requests(8);

    // lists that fill their page exactly end on a data entry, not a chain
    build_command(c, 10'd17, 0, 4096 * 13, 500, -1, -1);
    add_command(c);
    build_command(c, 10'd18, 64'h4, 1 << 20, 256, -1, -1);
    add_command(c);
    build_command(c, 10'd19, 0, 4096 * 14, 500, -1, -1);
    add_command(c);
    run_requests(8);

    // invalid offsets and list read errors
    build_command(c, 10'd13, 0, 8192, 0, 1, -1);
    add_command(c);
    build_command(c, 10'd14, 0, 4096 * 30, 100, 17, -1);
    add_command(c);
    build_command(c, 10'd15, 64'h8, 4096 * 30, 40, -1, 9);
    add_command(c);
    build_command(c, 10'd16, 0, 4096 * 60, 500, -1, 12);
    add_command(c);
    run_requests(8);
  endtask

  task automatic random_commands(input int unsigned rounds, input int unsigned most);
    command_t c;
    for (int r = 0; r < rounds; r++) begin
      int unsigned n;
      n = $urandom_range(1, most);
      for (int k = 0; k < n; k++) begin
        int unsigned length;
        int bad;
        int fail;
        cmd_tag_t tag;
        tag = cmd_tag_t'(100 + (r * 16 + k) % 800);
        length = $urandom_range(1, 1 << 20);
        if ($urandom_range(0, 3) == 0) length = $urandom_range(1, 3) * 4096;
        build_command(c, tag, longint'($urandom_range(0, 1023)) * 4, length, $urandom_range(0, 511),
                      -1, -1);
        bad  = -1;
        fail = -1;
        if ($urandom_range(0, 9) == 0 && c.npages > 3) bad = $urandom_range(2, c.npages - 1);
        if ($urandom_range(0, 9) == 0 && c.npages > 3) fail = $urandom_range(2, c.npages - 1);
        if (bad > 0 || fail > 0) begin
          build_command(c, tag, c.prp1 & 64'hFFF, length, int'((c.prp2 & 64'hFFF) >> 3), bad, fail);
        end
        add_command(c);
      end
      run_requests($urandom_range(1, 12));
    end
  endtask

  // One 1 MB list at line rate, a page every 147 cycles behind a 1,150-cycle host latency.
  // The list starts on the last window of its page, so its second page needs two dependent
  // reads, and the data mover starts after both could have returned.
  task automatic paced_command();
    command_t c;
    build_command(c, 10'd900, 64'h204, 1 << 20, 510, -1, -1);
    by_tag[c.tag] = c;
    latency_min   = 1150;
    latency_max   = 1150;
    dispatch(c);
    repeat (2500) @(negedge clk);
    max_wait = 0;
    for (int i = 0; i < c.npages; i++) begin
      dm_prp_req_valid = 1'b1;
      dm_prp_req.tag   = c.tag;
      dm_prp_req.index = page_idx_t'(i);
      wait_accept();
      dm_prp_req_valid = 1'b0;
      repeat (146) @(negedge clk);
    end
    while (expected_req.size() > 0) @(negedge clk);
    $display("MEASURE prp_paced_max_wait cycles=%0d pages=%0d", max_wait, c.npages);
    // a cached entry answers in four cycles and a list page hop adds two
    check(max_wait <= 6, $sformatf("paced list stalled the data mover for %0d cycles", max_wait));
  endtask

  // Ten 128 KB lists dispatched together, most starting two entries before their page end and
  // one in the second-last window of its page. They then run one after another at the link
  // pace, so every lookup must find a window fetched at dispatch or by the command's own hits.
  task automatic queued_chain_lists();
    localparam int unsigned COMMANDS = 10;
    command_t c;
    longint unsigned worst;
    latency_min = 1150;
    latency_max = 1150;
    for (int k = 0; k < COMMANDS; k++) begin
      build_command(c, cmd_tag_t'(920 + k), 64'h100, 131072, (k == 3) ? 498 : 510, -1, -1);
      by_tag[c.tag] = c;
      dispatch(c);
    end
    repeat (2500) @(negedge clk);

    worst = 0;
    for (int k = 0; k < COMMANDS; k++) begin
      max_wait = 0;
      c = by_tag[cmd_tag_t'(920+k)];
      for (int i = 0; i < c.npages; i++) begin
        dm_prp_req_valid = 1'b1;
        dm_prp_req.tag   = c.tag;
        dm_prp_req.index = page_idx_t'(i);
        wait_accept();
        dm_prp_req_valid = 1'b0;
        repeat (146) @(negedge clk);
      end
      while (expected_req.size() > 0) @(negedge clk);
      if (max_wait > worst) worst = max_wait;
    end
    $display("MEASURE prp_queued_chain_max_wait cycles=%0d commands=%0d", worst, COMMANDS);
    check(worst <= 6, $sformatf("a queued chained list stalled the data mover for %0d cycles", worst
          ));
  endtask

  // Back-to-back requests for entries of the two windows prefetched at dispatch are answered
  // one per cycle.
  task automatic cached_burst();
    command_t c;
    longint unsigned first;
    build_command(c, 10'd901, 0, 4096 * 20, 0, -1, -1);
    by_tag[c.tag] = c;
    dispatch(c);
    repeat (1400) @(negedge clk);
    first = cycle;
    for (int i = 1; i <= 16; i++) begin
      dm_prp_req_valid = 1'b1;
      dm_prp_req.tag   = c.tag;
      dm_prp_req.index = page_idx_t'(i);
      wait_accept();
    end
    dm_prp_req_valid = 1'b0;
    while (expected_req.size() > 0) @(negedge clk);
    $display("MEASURE prp_cached_burst responses=16 cycles=%0d", cycle - first);
    check(cycle - first <= 16 + 5, $sformatf("16 cached entries took %0d cycles", cycle - first));
  endtask

  // controller reset with list reads outstanding: reads are dropped, then a new command runs
  task automatic reset_drain();
    command_t c;
    latency_min = 200;
    latency_max = 400;
    build_command(c, 10'd950, 0, 1 << 20, 0, -1, -1);
    by_tag[c.tag] = c;
    dispatch(c);
    repeat (20) @(negedge clk);
    ctrl_all_quiesce = 1'b1;
    discard_all = 1'b1;
    while (host_reads.size() > 0) @(negedge clk);
    repeat (4) @(negedge clk);
    ctrl_all_clear = 1'b1;
    @(negedge clk);
    ctrl_all_clear   = 1'b0;
    ctrl_all_quiesce = 1'b0;
    discard_all      = 1'b0;
    build_command(c, 10'd950, 64'h100, 4096 * 50, 7, -1, -1);
    add_command(c);
    run_requests(8);
  endtask

  // A tag reused while its list window is still being read: the new command names the same
  // list address, which the host fills with new entries only after the old read has returned.
  // The old entries must not be served to the new command.
  task automatic reused_tag_list();
    command_t first;
    command_t second;
    longint unsigned list_base;
    latency_min = 150;
    latency_max = 200;
    build_command(first, 10'd960, 0, 4096 * 8, 0, -1, -1);
    build_command(second, 10'd960, 0, 4096 * 8, 0, -1, -1);
    list_base = first.prp2;
    second.prp2 = list_base;
    by_tag[second.tag] = second;
    dispatch(first);
    repeat (4) @(negedge clk);
    dispatch(second);
    check(host_reads.size() > 0, "reused tag: no list read outstanding at the second dispatch");
    while (host_reads.size() > 0) @(negedge clk);
    repeat (4) @(negedge clk);

    // the host rewrites the list for the second command
    for (int i = 1; i < second.npages; i++) begin
      host_qword[(list_base>>3)+longint'(i-1)] = second.addr[i];
    end
    latency_min = 20;
    latency_max = 300;
    active.push_back(second);
    next_index.push_back(0);
    run_requests(4);
  endtask

  // Two-page commands are dispatched every other cycle while lists that chain after one or
  // two entries are read, so list page hops meet dispatches on the cursor write port. Then
  // requests arrive in the cycle of their command's dispatch and in the cycle after it.
  task automatic dispatch_during_hops();
    command_t c;
    bit       stop;
    for (int k = 0; k < 24; k++) begin
      build_command(c, cmd_tag_t'(300 + k), longint'(k) * 8, 4096 * $urandom_range(4, 12),
                    $urandom_range(509, 511), -1, -1);
      add_command(c);
    end
    stop = 1'b0;
    fork
      begin
        run_requests(8);
        stop = 1'b1;
      end
      begin
        command_t filler;
        int unsigned n;
        n = 0;
        while (!stop) begin
          build_command(filler, cmd_tag_t'(700 + n % 64), 0, 8192, 0, -1, -1);
          by_tag[filler.tag] = filler;
          dispatch(filler);
          n++;
        end
      end
    join

    for (int k = 0; k < 2; k++) begin
      bit accepted;
      build_command(c, cmd_tag_t'(330 + k), 0, 4096 * 6, 3, -1, -1);
      by_tag[c.tag] = c;
      @(negedge clk);
      drive_dispatch(c);
      dm_prp_req.tag = c.tag;
      dm_prp_req.index = page_idx_t'(2);
      dm_prp_req_valid = (k == 0);
      accepted = prp_dm_req_ready;
      @(negedge clk);
      parse_all_xfer_valid = 1'b0;
      parse_all_xfer = 'x;
      if (k == 0 && accepted) begin
        dm_prp_req_valid = 1'b0;
      end else begin
        dm_prp_req_valid = 1'b1;
        wait_accept();
        dm_prp_req_valid = 1'b0;
      end
      while (expected_req.size() > 0) @(negedge clk);
    end
  endtask

  // Four long lists take the eight places for windows fetched ahead before any of them starts,
  // so the offers of sixteen short lists queue behind them. The short lists run to the end on
  // demand misses, and their offers reach the cache only after the long lists have started.
  task automatic offers_after_finish();
    command_t c;
    for (int k = 0; k < 4; k++) begin
      build_command(c, cmd_tag_t'(400 + k), 0, 4096 * 40, 0, -1, -1);
      by_tag[c.tag] = c;
      dispatch(c);
    end
    repeat (400) @(negedge clk);

    for (int k = 0; k < 16; k++) begin
      build_command(c, cmd_tag_t'(410 + k), 0, 4096 * 3, 0, -1, -1);
      add_command(c);
    end
    run_requests(8);

    for (int k = 0; k < 4; k++) begin
      active.push_back(by_tag[cmd_tag_t'(400+k)]);
      next_index.push_back(0);
    end
    run_requests(8);
  endtask

  // FIRMWARE TASKS
  // A task goes to okn_prp before the data mover and asks for its pages only after its
  // windows are reported present, so every one of its lookups must hit.
  longint unsigned window_cycle      [cmd_tag_t];
  int unsigned     window_answers;
  int unsigned     task_late_lookups;

  always @(posedge clk) begin
    if (rst_n && prp_mbx_window_valid) begin
      check(!window_cycle.exists(prp_mbx_window_tag), $sformatf(
            "tag %0d windows reported twice", prp_mbx_window_tag));
      window_cycle[prp_mbx_window_tag] = cycle;
      window_answers++;
    end
  end

  function automatic bit task_two_pages(ref command_t c, input int unsigned bytes);
    return (c.prp1 & 64'hFFF) + longint'(bytes) > 4096;
  endfunction

  function automatic int unsigned task_bytes(ref command_t c, input int unsigned k);
    int unsigned left;
    left = c.length - 4096 * k;
    return (left > 4096) ? 4096 : left;
  endfunction

  task automatic send_task(ref command_t c, input int unsigned k, input bit reload);
    bit accepted;
    int unsigned bytes;
    bytes = task_bytes(c, k);
    by_tag[c.tag] = c;
    window_cycle.delete(c.tag);
    @(negedge clk);
    mbx_prp_task_valid      = 1'b1;
    mbx_prp_task            = '0;
    mbx_prp_task.tag        = c.tag;
    mbx_prp_task.dir        = DIR_TO_HOST;
    mbx_prp_task.xfer_len   = xfer_len_t'(c.length);
    mbx_prp_task.task_end   = xfer_len_t'(4096 * k + bytes);
    mbx_prp_task.prp1       = c.prp1;
    mbx_prp_task.prp2       = c.prp2;
    mbx_prp_task.prp_reload = reload;
    mbx_prp_task.chunk      = chunk_t'(k);
    mbx_prp_task.bytes      = chunk_bytes_t'(bytes);
    do begin
      accepted = prp_mbx_task_ready;
      @(negedge clk);
    end while (!accepted);
    mbx_prp_task_valid = 1'b0;
    mbx_prp_task = 'x;
  endtask

  task automatic wait_windows(ref command_t c, input int unsigned bound, input string what);
    longint unsigned start;
    start = cycle;
    while (!window_cycle.exists(c.tag) && cycle - start < bound) @(negedge clk);
    check(window_cycle.exists(c.tag), $sformatf(
          "%s: tag %0d windows not reported in %0d cycles", what, c.tag, bound));
  endtask

  // The data mover's lookups of a task: page k, and page k + 1 when the task passes the page end.
  // Each must be answered from the cache within the time of a hit and one list page hop.
  task automatic task_pages(ref command_t c, input int unsigned k, input string what);
    int unsigned bytes;
    bytes = task_bytes(c, k);
    tag_wait.delete(c.tag);
    for (int i = 0; i < 2; i++) begin
      if (i == 0 || task_two_pages(c, bytes)) begin
        dm_prp_req_valid = 1'b1;
        dm_prp_req.tag   = c.tag;
        dm_prp_req.index = page_idx_t'(k + i);
        wait_accept();
        dm_prp_req_valid = 1'b0;
      end
    end
    while (expected_req.size() > 0) @(negedge clk);
    if (tag_wait[c.tag] > 6) task_late_lookups++;
    check(tag_wait[c.tag] <= 6, $sformatf(
          "%s: tag %0d chunk %0d lookup waited %0d cycles", what, c.tag, k, tag_wait[c.tag]));
  endtask

  task automatic task_done(ref command_t c);
    @(negedge clk);
    dm_prp_task_done_valid = 1'b1;
    dm_prp_task_done_tag   = c.tag;
    @(negedge clk);
    dm_prp_task_done_valid = 1'b0;
  endtask

  longint unsigned answer_wait_max;

  task automatic run_task(ref command_t c, input int unsigned k, input bit reload,
                          input string what);
    longint unsigned sent;
    send_task(c, k, reload);
    sent = cycle;
    wait_windows(c, 4000, what);
    if (window_cycle.exists(c.tag) && window_cycle[c.tag] - sent > answer_wait_max) begin
      answer_wait_max = window_cycle[c.tag] - sent;
    end
    task_pages(c, k, what);
    if ($urandom_range(0, 1) == 0) task_done(c);
  endtask

  // First task of list commands, at chunks that land in the first window, past a chain entry,
  // on the entry before a chain, and at the end of 1 MB lists.
  task automatic task_first_of_list();
    command_t c;
    int unsigned ks[6] = '{0, 1, 5, 11, 12, 255};
    int unsigned qw[6] = '{0, 7, 200, 500, 500, 511};
    latency_min = 300;
    latency_max = 300;
    answer_wait_max = 0;
    for (int n = 0; n < 6; n++) begin
      build_command(c, cmd_tag_t'(600 + n), (n % 2) ? 64'h204 : 64'h0, 1 << 20, qw[n], -1, -1);
      run_task(c, ks[n], 1'b1, "first task");
    end
    // the list starts on the last entry of its page, so page 1 is behind the chain
    build_command(c, 10'd606, 64'h800, 4096 * 40, 511, -1, -1);
    run_task(c, 0, 1'b1, "chunk 0 behind a chain-only page");
    // k is the entry before the chain, and k + 1 is on the next list page
    build_command(c, 10'd607, 64'h10, 4096 * 40, 505, -1, -1);
    run_task(c, 6, 1'b1, "pages on both sides of a chain");
    // PRP1 and PRP2 only
    build_command(c, 10'd608, 64'h100, 8192, 0, -1, -1);
    run_task(c, 0, 1'b1, "two-page task");
    run_task(c, 1, 1'b1, "second page task");
    // k at the last entry of a window and k + 1 in the next one, then both behind a chain
    build_command(c, 10'd609, 64'h40, 4096 * 40, 1, -1, -1);
    run_task(c, 7, 1'b1, "pages in two windows");
    build_command(c, 10'd610, 64'h40, 4096 * 40, 500, -1, -1);
    run_task(c, 19, 1'b1, "pages in two windows behind a chain");
    $display("MEASURE prp_task_windows_wait cycles=%0d host_latency=300", answer_wait_max);
    check(answer_wait_max <= 3 * 300 + 100, $sformatf(
          "a task waited %0d cycles for its windows, more than three list reads", answer_wait_max));

    // PRP1 offset plus the task's bytes exactly at the page end, and one dword past it
    latency_min = 20;
    latency_max = 300;
    build_command(c, 10'd611, 64'h200, 4096 * 10 + 32'hE00, 30, -1, -1);
    run_task(c, 10, 1'b1, "task ending on the page end");
    build_command(c, 10'd612, 64'h200, 4096 * 10 + 32'hE04, 30, -1, -1);
    run_task(c, 10, 1'b1, "task one dword past the page end");
  endtask

  // Tasks that go back in the list reload, tasks that go on do not, and tasks that jump far
  // ahead go on from the position past every window fetched ahead.
  task automatic task_back_in_list();
    command_t c;
    build_command(c, 10'd620, 64'h40, 1 << 20, 300, -1, -1);
    run_task(c, 200, 1'b1, "far task");
    run_task(c, 150, 1'b1, "back in the list");
    run_task(c, 151, 1'b0, "next task");
    run_task(c, 240, 1'b0, "jump ahead");
    run_task(c, 3, 1'b1, "back to the start");
    run_task(c, 4, 1'b0, "next after the start");

    // two tasks reported present whose data mover never asks, freed by their done
    build_command(c, 10'd621, 0, 4096 * 30, 0, -1, -1);
    send_task(c, 20, 1'b1);
    wait_windows(c, 4000, "done without lookups");
    task_done(c);
    build_command(c, 10'd622, 0, 4096 * 30, 0, -1, -1);
    send_task(c, 9, 1'b1);
    wait_windows(c, 4000, "done without lookups");
    task_done(c);
    build_command(c, 10'd623, 0, 4096 * 30, 40, -1, -1);
    run_task(c, 25, 1'b1, "after tasks freed by their done");
  endtask

  // A paced list of the fast path keeps asking while tasks of other commands wait a host round
  // trip for their windows. The pace lets the fast path's own prefetch stay ahead of it, so any
  // long wait would be a wait behind a task.
  task automatic task_beside_fast_path();
    command_t fast;
    bit       stop;
    latency_min  = 400;
    latency_max  = 400;
    ar_ready_pct = 100;
    build_command(fast, 10'd640, 0, 1 << 20, 0, -1, -1);
    by_tag[fast.tag] = fast;
    dispatch(fast);
    repeat (1400) @(negedge clk);
    tag_wait.delete(fast.tag);
    stop = 1'b0;
    fork
      begin
        for (int i = 0; i < fast.npages; i++) begin
          dm_prp_req_valid = 1'b1;
          dm_prp_req.tag   = fast.tag;
          dm_prp_req.index = page_idx_t'(i);
          wait_accept();
          dm_prp_req_valid = 1'b0;
          repeat (40) @(negedge clk);
        end
        stop = 1'b1;
      end
      begin
        command_t c;
        int unsigned n;
        n = 0;
        while (!stop) begin
          build_command(c, cmd_tag_t'(650 + n % 32), longint'($urandom_range(0, 1023)) * 4,
                        4096 * $urandom_range(3, 256), $urandom_range(0, 511), -1, -1);
          send_task(c, $urandom_range(0, (c.length - 1) / 4096), 1'b1);
          wait_windows(c, 4000, "task beside the fast path");
          task_done(c);
          n++;
        end
        $display("MEASURE prp_tasks_beside_fast_path tasks=%0d", n);
      end
    join
    while (expected_req.size() > 0) @(negedge clk);
    $display("MEASURE prp_fast_path_wait_beside_tasks cycles=%0d pages=%0d", tag_wait[fast.tag],
             fast.npages);
    check(tag_wait[fast.tag] <= 8, $sformatf(
          "fast-path lookup waited %0d cycles beside waiting tasks", tag_wait[fast.tag]));
    latency_min  = 20;
    latency_max  = 300;
    ar_ready_pct = 70;
  endtask

  // List reads that fail while tasks wait: the entry window itself, and the window holding the
  // chain entry that leads to the task's second page.
  task automatic task_list_error();
    command_t c;
    build_command(c, 10'd660, 0, 4096 * 30, 40, -1, 12);
    run_task(c, 12, 1'b1, "failed entry window");
    build_command(c, 10'd661, 64'h204, 4096 * 40, 500, -1, 11);
    run_task(c, 11, 1'b1, "failed chain window");
    run_task(c, 20, 1'b1, "behind a failed chain");
    build_command(c, 10'd662, 64'h100, 4096 * 40, 500, 12, -1);
    run_task(c, 11, 1'b1, "bad entry offset");
  endtask

  // A controller reset while two tasks wait for their windows: nothing is reported for them,
  // and both entries are free for the tasks sent after the clear.
  task automatic task_clear();
    command_t c;
    command_t d;
    command_t e;
    command_t f;
    latency_min = 800;
    latency_max = 800;
    build_command(c, 10'd670, 0, 4096 * 100, 0, -1, -1);
    build_command(d, 10'd671, 0, 4096 * 100, 100, -1, -1);
    send_task(c, 50, 1'b1);
    send_task(d, 60, 1'b1);
    repeat (100) @(negedge clk);
    check(!prp_mbx_task_ready, "clear: a third task entry is free");
    check(!window_cycle.exists(c.tag) && !window_cycle.exists(d.tag),
          "clear: windows reported before the list reads returned");
    ctrl_all_quiesce = 1'b1;
    discard_all = 1'b1;
    while (host_reads.size() > 0) @(negedge clk);
    repeat (4) @(negedge clk);
    ctrl_all_clear = 1'b1;
    @(negedge clk);
    ctrl_all_clear   = 1'b0;
    ctrl_all_quiesce = 1'b0;
    discard_all      = 1'b0;
    latency_min      = 20;
    latency_max      = 300;
    begin
      build_command(e, 10'd672, 0, 4096 * 100, 9, -1, -1);
      build_command(f, 10'd673, 0, 4096 * 100, 9, -1, -1);
      send_task(e, 30, 1'b1);
      send_task(f, 31, 1'b1);
      wait_windows(e, 4000, "first after the clear");
      wait_windows(f, 4000, "second after the clear");
      task_pages(e, 30, "first after the clear");
      task_pages(f, 31, "second after the clear");
    end
    check(!window_cycle.exists(c.tag) && !window_cycle.exists(d.tag),
          "clear: windows reported for a task waiting at the clear");
    for (int n = 0; n < 3; n++) begin
      build_command(c, cmd_tag_t'(674 + n), 0, 4096 * 100, 9, -1, -1);
      run_task(c, 30 + n, 1'b1, "after the clear");
    end
    build_command(c, 10'd670, 64'h8, 4096 * 100, 0, -1, -1);
    run_task(c, 50, 1'b1, "same tag after the clear");
  endtask

  // Random tasks of long lists, some going on from the previous task and some reloading.
  task automatic task_random(input int unsigned commands);
    command_t c;
    for (int n = 0; n < commands; n++) begin
      int unsigned length;
      int unsigned tasks;
      int last_k;
      cmd_tag_t tag;
      tag = cmd_tag_t'(920 + n % 64);
      length = $urandom_range(1, 1 << 20);
      if (n % 4 == 0) length = 1 << 20;
      build_command(c, tag, longint'($urandom_range(0, 1023)) * 4, length,
                    (n % 3 == 0) ? $urandom_range(505, 511) : $urandom_range(0, 511), -1, -1);
      tasks  = $urandom_range(1, 6);
      last_k = -1;
      for (int t = 0; t < tasks; t++) begin
        int unsigned k;
        bit reload;
        k = $urandom_range(0, (length - 1) / 4096);
        reload = last_k < 0 || int'(k) <= last_k || $urandom_range(0, 3) == 0;
        last_k = int'(k);
        run_task(c, k, reload, "random task");
      end
    end
  endtask

  // WINDOWS READ ONCE
  // Reads at a PRP1 offset whose lists start or end on the last entry of a window, so chunk
  // k + 1 asks again for the page that chunk k asked for last. Commands of another tenant fill
  // the cache meanwhile. No window of a Read may be read from host memory twice, and every
  // window left in the cache at the end must be done.
  typedef struct {
    longint unsigned due;
    cmd_tag_t        tag;
    int unsigned     index;
  } planned_req_t;

  int unsigned     window_reads  [longint unsigned];
  planned_req_t    planned       [        $];
  command_t        planned_cmds  [        $];
  longint unsigned planned_starts[        $];
  bit              dispatched    [cmd_tag_t];

  always @(posedge clk) begin
    if (rst_n && prp_rd_req_valid && rd_prp_req_ready) begin
      window_reads[prp_rd_req.addr>>6] = window_reads.exists(prp_rd_req.addr >> 6) ?
          window_reads[prp_rd_req.addr>>6] + 1 : 1;
    end
  end

  // requests stay in due order, and a later request of the same due time goes behind
  function automatic void plan_request(longint unsigned due, cmd_tag_t tag, int unsigned index);
    planned_req_t r;
    int unsigned  at;
    r.due = due;
    r.tag = tag;
    r.index = index;
    at = planned.size();
    while (at > 0 && planned[at-1].due > due) at--;
    planned.insert(at, r);
  endfunction

  // chunk k asks for page k, and for page k + 1 when it passes the page end
  function automatic void plan_chunks(ref command_t c, input longint unsigned start,
                                      input int unsigned gap_min, input int unsigned gap_max);
    longint unsigned due;
    int unsigned     chunks;
    due = start;
    chunks = (c.length + 4095) / 4096;
    for (int unsigned k = 0; k < chunks; k++) begin
      plan_request(due, c.tag, k);
      if (task_two_pages(c, task_bytes(c, k))) plan_request(due, c.tag, k + 1);
      due += longint'($urandom_range(gap_min, gap_max));
    end
  endfunction

  task automatic plan_command(ref command_t c, input longint unsigned start);
    int unsigned at;
    by_tag[c.tag] = c;
    at = planned_cmds.size();
    while (at > 0 && planned_starts[at-1] > start) at--;
    planned_cmds.insert(at, c);
    planned_starts.insert(at, start);
  endtask

  task automatic window_once();
    localparam int unsigned READS = 32;
    command_t        c;
    longint unsigned base;
    longint unsigned t;
    int unsigned     filler;
    int unsigned     twice;
    int unsigned     read_windows;
    int unsigned     left_open;
    latency_min = 100;
    latency_max = 400;
    base = cycle + 20;

    // Reads every 800 cycles: 16 KB from the last entry of a window, two shapes whose last
    // entry ends a window and is asked for by two chunks, and 128 KB from every place in a window
    for (int n = 0; n < READS; n++) begin
      int unsigned w;
      w = $urandom_range(0, 63);
      case (n % 4)
        0: build_command(c, cmd_tag_t'(10 + n), 64'h100, 16384, w * 8 + 7, -1, -1);
        1: build_command(c, cmd_tag_t'(10 + n), 64'h200, 15872, w * 8 + 5, -1, -1);
        2: build_command(c, cmd_tag_t'(10 + n), 64'h100, 15872, w * 8 + 5, -1, -1);
        default: begin
          build_command(c, cmd_tag_t'(10 + n), 64'h100, 131072, w * 8 + (n / 4) % 8, -1, -1);
        end
      endcase
      t = base + 800 * longint'(n + 1);
      plan_command(c, t);
      plan_chunks(c, t + longint'($urandom_range(40, 400)), 20, (c.length > 16384) ? 200 : 600);
    end

    // the other tenant's lists, anywhere in their pages, until the last Read has run
    filler = 0;
    t = base;
    while (t < base + 800 * longint'(READS + 2)) begin
      int unsigned offsets[3] = '{0, 256, 2048};
      build_command(c, cmd_tag_t'(100 + filler), longint'(offsets[$urandom_range(0, 2)]),
                    4096 * $urandom_range(3, 12), $urandom_range(0, 511), -1, -1);
      plan_command(c, t);
      plan_chunks(c, t + longint'($urandom_range(300, 700)), 5, 60);
      filler++;
      t += longint'($urandom_range(150, 400));
    end

    fork
      begin
        while (planned_cmds.size() > 0) begin
          c = planned_cmds.pop_front();
          t = planned_starts.pop_front();
          while (cycle < t) @(negedge clk);
          dispatch(c);
          dispatched[c.tag] = 1'b1;
        end
      end
      begin
        while (planned.size() > 0) begin
          planned_req_t r;
          r = planned[0];
          if (cycle >= r.due && dispatched.exists(r.tag) && expected_req.size() < 4) begin
            void'(planned.pop_front());
            dm_prp_req_valid = 1'b1;
            dm_prp_req.tag   = r.tag;
            dm_prp_req.index = page_idx_t'(r.index);
            wait_accept();
            dm_prp_req_valid = 1'b0;
          end else begin
            @(negedge clk);
          end
        end
        while (expected_req.size() > 0) @(negedge clk);
      end
    join

    twice = 0;
    read_windows = 0;
    for (int n = 0; n < READS; n++) begin
      bit windows[longint unsigned];
      c = by_tag[cmd_tag_t'(10+n)];
      windows[c.prp2>>6] = 1'b1;
      for (int i = 1; i < c.npages; i++) windows[c.entry_window[i]] = 1'b1;
      foreach (windows[w]) begin
        read_windows++;
        if (window_reads.exists(w) && window_reads[w] > 1) begin
          twice++;
          check(1'b0, $sformatf(
                "tag %0d list window %0h read %0d times", c.tag, w << 6, window_reads[w]));
        end
      end
    end

    // every list has finished, so no window may still wait for its command
    left_open = 0;
    for (int w = 0; w < 16; w++) begin
      if (u_dut.u_cache.valid_q[w] && !u_dut.u_cache.done_q[w]) begin
        left_open++;
        check(1'b0, $sformatf(
              "window %0d of tag %0d at %0h not done after its list finished",
              w,
              u_dut.u_cache.tag_q[w],
              u_dut.u_cache.addr_q[w] << 6
              ));
      end
    end
    $display(
        "MEASURE prp_window_once reads=%0d windows=%0d read_twice=%0d left_open=%0d others=%0d",
        READS, read_windows, twice, left_open, filler);
    check(list_reads > 4 * 16, $sformatf("the other lists made only %0d list reads", list_reads));
  endtask

  // COMMANDS THAT STOP
  // Sixteen Reads stop after chunk 0, as an FTL error ends them, and their done follows. A Read
  // whose first chunk comes 5,000 cycles after its dispatch must find its first window fetched.
  task automatic ask_page(cmd_tag_t tag, int unsigned index);
    dm_prp_req_valid = 1'b1;
    dm_prp_req.tag   = tag;
    dm_prp_req.index = page_idx_t'(index);
    wait_accept();
    dm_prp_req_valid = 1'b0;
  endtask

  task automatic stopped_reads();
    command_t        c;
    longint unsigned worst;
    latency_min = 1150;
    latency_max = 1150;
    worst = 0;
    for (int r = 0; r < 4; r++) begin
      for (int n = 0; n < 16; n++) begin
        build_command(c, cmd_tag_t'(200 + r * 17 + n), 64'h100, 16384, 0, -1, -1);
        by_tag[c.tag] = c;
        dispatch(c);
        repeat (8) @(negedge clk);
        ask_page(c.tag, 0);
        ask_page(c.tag, 1);
        while (expected_req.size() > 0) @(negedge clk);
        dm_prp_done_valid = 1'b1;
        dm_prp_done_tag   = c.tag;
        @(negedge clk);
        dm_prp_done_valid = 1'b0;
      end
      build_command(c, cmd_tag_t'(200 + r * 17 + 16), 64'h100, 16384, 0, -1, -1);
      by_tag[c.tag] = c;
      dispatch(c);
      repeat (5000) @(negedge clk);
      tag_wait.delete(c.tag);
      for (int k = 0; k < 4; k++) begin
        ask_page(c.tag, k);
        ask_page(c.tag, k + 1);
      end
      while (expected_req.size() > 0) @(negedge clk);
      if (tag_wait[c.tag] > worst) worst = tag_wait[c.tag];
    end
    $display("MEASURE prp_stopped_reads_next_wait cycles=%0d", worst);
    check(worst <= 6, $sformatf("a Read after stopped Reads waited %0d cycles", worst));
  endtask

  initial begin
    errors = 0;
    list_reads = 0;
    next_list_page = LIST_REGION;
    next_data_page = DATA_REGION;
    latency_min = 20;
    latency_max = 300;
    ar_ready_pct = 70;
    rsp_ready_pct = 80;
    req_gap_max = 2;
    discard_all = 1'b0;
    ctrl_all_quiesce = 1'b0;
    ctrl_all_clear = 1'b0;
    parse_all_xfer_valid = 1'b0;
    dm_prp_req_valid = 1'b0;
    rd_prp_rsp_valid = 1'b0;
    mbx_prp_task_valid = 1'b0;
    dm_prp_task_done_valid = 1'b0;
    dm_prp_done_valid = 1'b0;
    dm_prp_done_tag = '0;
    window_answers = 0;
    answer_wait_max = 0;
    task_late_lookups = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Commands that finish before their dispatch offers reach the cache, and lists that start
    // on a chain entry, must leave no window marked as fetched ahead. Eight such windows would
    // close the cache to dispatch offers, and the paced list would start without its first
    // windows. The paced list measures latency alone, so the responses are never held.
    if ($test$plusargs("tasks")) begin
      test_name = "prp_tasks";
      rsp_ready_pct = 100;
      task_first_of_list();
      task_back_in_list();
      task_beside_fast_path();
      task_list_error();
      task_clear();
      task_random(40);
      $display("MEASURE prp_tasks answers=%0d late_lookups=%0d", window_answers, task_late_lookups);
    end else if ($test$plusargs("window_once")) begin
      test_name = "prp_window_once";
      ar_ready_pct = 100;
      rsp_ready_pct = 100;
      window_once();
      stopped_reads();
    end else if ($test$plusargs("ahead_after_finish")) begin
      test_name = "prp_ahead_after_finish";
      dispatch_during_hops();
      offers_after_finish();
      ar_ready_pct  = 100;
      rsp_ready_pct = 100;
      paced_command();
      queued_chain_lists();
    end else begin
      directed_commands();
      random_commands(40, 6);
      rsp_ready_pct = 100;
      req_gap_max   = 0;
      random_commands(10, 6);

      // more lists in flight than the cache holds windows for
      rsp_ready_pct = 30;
      random_commands(6, 14);
      rsp_ready_pct = 100;
      reset_drain();
      reused_tag_list();
      ar_ready_pct = 100;
      paced_command();
      cached_burst();

      latency_min  = 20;
      latency_max  = 300;
      ar_ready_pct = 70;
      dispatch_during_hops();
    end

    $display("MEASURE %s_list_reads count=%0d", test_name, list_reads);
    if (errors == 0) begin
      $display("TEST PASS %s", test_name);
    end else begin
      $display("TEST FAIL %s: %0d mismatches", test_name, errors);
    end
    $finish;
  end

endmodule
