// Unit testbench of the data mover with the staging buffer and behavioural PRP, host, FTL and completion sides.
module tb_data_mover;
  import okn_pkg::*;

  localparam int unsigned NUM_CMD_TAGS = 1024;
  localparam int unsigned NUM_DATA_READ_TAGS = 64;
  localparam int unsigned NUM_GROUPS = 64;
  localparam int unsigned NUM_SLOTS = 32;
  localparam int unsigned MAX_PAGES = 257;
  localparam longint unsigned WATCHDOG_CYCLES = 3_000_000;

  // CLOCK, RESET, VERDICT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  longint unsigned cycle = 0;
  int unsigned errors = 0;
  string first_error = "";
  string test_name = "data_mover";

  task automatic fail(input string msg);
    if (errors == 0) first_error = msg;
    errors++;
    if (errors < 20) $display("ERROR @%0d: %s", cycle, msg);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAIL %s: watchdog at cycle %0d (%s)", test_name, cycle, first_error);
      $finish;
    end
  end

  // DUT SIGNALS
  logic ctrl_all_quiesce = 1'b0;
  logic ctrl_all_clear = 1'b0;
  logic parse_all_xfer_valid = 1'b0;
  xfer_dispatch_t parse_all_xfer = '0;
  logic parse_dm_write_valid = 1'b0;
  logic dm_parse_write_ready;
  cmd_tag_t parse_dm_write = '0;
  logic ftl_nvme_rd_post_valid = 1'b0;
  logic nvme_ftl_rd_post_ready;
  ftl_rd_post_t ftl_nvme_rd_post = '0;
  logic nvme_ftl_wr_post_valid;
  logic ftl_nvme_wr_post_ready = 1'b0;
  ftl_wr_post_t nvme_ftl_wr_post;
  logic cpl_dm_cancel_valid = 1'b0;
  cmd_tag_t cpl_dm_cancel = '0;
  logic ftl_nvme_cpl_valid = 1'b0;
  logic nvme_ftl_cpl_ready = 1'b1;
  cmd_tag_t ftl_nvme_cpl_tag = '0;
  logic dm_prp_req_valid;
  logic prp_dm_req_ready = 1'b0;
  prp_req_t dm_prp_req;
  logic prp_dm_rsp_valid = 1'b0;
  logic dm_prp_rsp_ready;
  prp_rsp_t prp_dm_rsp = '0;
  logic dm_rd_req_valid;
  logic rd_dm_req_ready = 1'b0;
  rd_req_t dm_rd_req;
  logic rd_dm_rsp_valid = 1'b0;
  logic dm_rd_rsp_ready;
  rd_rsp_t rd_dm_rsp = '0;
  logic dm_wr_req_valid;
  logic wr_dm_req_ready = 1'b0;
  wr_req_t dm_wr_req;
  logic dm_wr_beat_valid;
  logic wr_dm_beat_ready = 1'b0;
  wr_beat_t dm_wr_beat;
  logic dm_buf_req_valid;
  logic buf_dm_req_ready;
  buf_host_req_t dm_buf_req;
  logic buf_dm_rdata_valid;
  buf_row_t buf_dm_rdata;
  logic dm_buf_alloc_valid;
  logic dm_buf_alloc_cont;
  logic buf_dm_alloc_ready;
  slot_t buf_dm_alloc_slot;
  logic dm_buf_free_valid;
  slot_t dm_buf_free;
  logic dm_cpl_done_valid;
  tag_status_t dm_cpl_done;
  logic nvme_ftl_grant_valid;
  logic ftl_nvme_grant_ready = 1'b0;
  slot_t nvme_ftl_grant;
  logic ftl_nvme_release_valid = 1'b0;
  logic nvme_ftl_release_ready;
  slot_t ftl_nvme_release = '0;
  logic ftl_buf_req_valid = 1'b0;
  logic buf_ftl_req_ready;
  media_req_t ftl_buf_req = '0;
  logic buf_ftl_rdata_valid;
  buf_row_t buf_ftl_rdata;
  logic [SLOT_W:0] mbx_buf_wr_limit = (SLOT_W + 1)'(16);
  logic [SLOT_W:0] mbx_buf_ftl_limit = (SLOT_W + 1)'(16);
  logic [SLOT_W:0] mbx_buf_fw_limit = '0;
  logic mbx_dm_task_valid = 1'b0;
  logic dm_mbx_task_ready;
  fw_task_t mbx_dm_task = '0;
  logic dm_mbx_task_done_valid;
  tag_status_t dm_mbx_task_done;
  logic mbx_buf_fw_alloc_valid = 1'b0;
  logic buf_mbx_fw_alloc_ready;
  slot_t buf_mbx_fw_alloc_slot;
  logic mbx_buf_fw_free_valid = 1'b0;
  slot_t mbx_buf_fw_free = '0;
  logic mbx_buf_win_req_valid = 1'b0;
  logic buf_mbx_win_req_ready;
  media_req_t mbx_buf_win_req = '0;
  logic buf_mbx_win_rdata_valid;
  buf_row_t buf_mbx_win_rdata;

  okn_data_mover #(
      .NUM_CMD_TAGS      (NUM_CMD_TAGS),
      .NUM_DATA_READ_TAGS(NUM_DATA_READ_TAGS),
      .NUM_GROUPS        (NUM_GROUPS)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctrl_all_quiesce      (ctrl_all_quiesce),
      .ctrl_all_clear        (ctrl_all_clear),
      .parse_all_xfer_valid  (parse_all_xfer_valid),
      .parse_all_xfer        (parse_all_xfer),
      .parse_dm_write_valid  (parse_dm_write_valid),
      .dm_parse_write_ready  (dm_parse_write_ready),
      .parse_dm_write        (parse_dm_write),
      .ftl_nvme_rd_post_valid(ftl_nvme_rd_post_valid),
      .nvme_ftl_rd_post_ready(nvme_ftl_rd_post_ready),
      .ftl_nvme_rd_post      (ftl_nvme_rd_post),
      .nvme_ftl_wr_post_valid(nvme_ftl_wr_post_valid),
      .ftl_nvme_wr_post_ready(ftl_nvme_wr_post_ready),
      .nvme_ftl_wr_post      (nvme_ftl_wr_post),
      .cpl_dm_cancel_valid   (cpl_dm_cancel_valid),
      .cpl_dm_cancel         (cpl_dm_cancel),
      .ftl_nvme_cpl_valid    (ftl_nvme_cpl_valid),
      .nvme_ftl_cpl_ready    (nvme_ftl_cpl_ready),
      .ftl_nvme_cpl_tag      (ftl_nvme_cpl_tag),
      .dm_prp_req_valid      (dm_prp_req_valid),
      .prp_dm_req_ready      (prp_dm_req_ready),
      .dm_prp_req            (dm_prp_req),
      .prp_dm_rsp_valid      (prp_dm_rsp_valid),
      .dm_prp_rsp_ready      (dm_prp_rsp_ready),
      .prp_dm_rsp            (prp_dm_rsp),
      .dm_rd_req_valid       (dm_rd_req_valid),
      .rd_dm_req_ready       (rd_dm_req_ready),
      .dm_rd_req             (dm_rd_req),
      .rd_dm_rsp_valid       (rd_dm_rsp_valid),
      .dm_rd_rsp_ready       (dm_rd_rsp_ready),
      .rd_dm_rsp             (rd_dm_rsp),
      .dm_wr_req_valid       (dm_wr_req_valid),
      .wr_dm_req_ready       (wr_dm_req_ready),
      .dm_wr_req             (dm_wr_req),
      .dm_wr_beat_valid      (dm_wr_beat_valid),
      .wr_dm_beat_ready      (wr_dm_beat_ready),
      .dm_wr_beat            (dm_wr_beat),
      .dm_buf_req_valid      (dm_buf_req_valid),
      .buf_dm_req_ready      (buf_dm_req_ready),
      .dm_buf_req            (dm_buf_req),
      .buf_dm_rdata_valid    (buf_dm_rdata_valid),
      .buf_dm_rdata          (buf_dm_rdata),
      .dm_buf_alloc_valid    (dm_buf_alloc_valid),
      .dm_buf_alloc_cont     (dm_buf_alloc_cont),
      .buf_dm_alloc_ready    (buf_dm_alloc_ready),
      .buf_dm_alloc_slot     (buf_dm_alloc_slot),
      .dm_buf_free_valid     (dm_buf_free_valid),
      .dm_buf_free           (dm_buf_free),
      .dm_cpl_done_valid     (dm_cpl_done_valid),
      .dm_cpl_done           (dm_cpl_done),
      .mbx_dm_task_valid     (mbx_dm_task_valid),
      .dm_mbx_task_ready     (dm_mbx_task_ready),
      .mbx_dm_task           (mbx_dm_task),
      .dm_mbx_task_done_valid(dm_mbx_task_done_valid),
      .dm_mbx_task_done      (dm_mbx_task_done)
  );

  okn_stage_buf #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_buf (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctrl_all_clear        (ctrl_all_clear),
      .mbx_buf_wr_limit      (mbx_buf_wr_limit),
      .mbx_buf_ftl_limit     (mbx_buf_ftl_limit),
      .dm_buf_req_valid      (dm_buf_req_valid),
      .buf_dm_req_ready      (buf_dm_req_ready),
      .dm_buf_req            (dm_buf_req),
      .buf_dm_rdata_valid    (buf_dm_rdata_valid),
      .buf_dm_rdata          (buf_dm_rdata),
      .dm_buf_alloc_valid    (dm_buf_alloc_valid),
      .dm_buf_alloc_cont     (dm_buf_alloc_cont),
      .buf_dm_alloc_ready    (buf_dm_alloc_ready),
      .buf_dm_alloc_slot     (buf_dm_alloc_slot),
      .dm_buf_free_valid     (dm_buf_free_valid),
      .dm_buf_free           (dm_buf_free),
      .nvme_ftl_grant_valid  (nvme_ftl_grant_valid),
      .ftl_nvme_grant_ready  (ftl_nvme_grant_ready),
      .nvme_ftl_grant        (nvme_ftl_grant),
      .ftl_nvme_release_valid(ftl_nvme_release_valid),
      .nvme_ftl_release_ready(nvme_ftl_release_ready),
      .ftl_nvme_release      (ftl_nvme_release),
      .ftl_buf_req_valid     (ftl_buf_req_valid),
      .buf_ftl_req_ready     (buf_ftl_req_ready),
      .ftl_buf_req           (ftl_buf_req),
      .buf_ftl_rdata_valid   (buf_ftl_rdata_valid),
      .buf_ftl_rdata         (buf_ftl_rdata),
      .mbx_buf_fw_limit       (mbx_buf_fw_limit),
      .mbx_buf_fw_alloc_valid (mbx_buf_fw_alloc_valid),
      .buf_mbx_fw_alloc_ready (buf_mbx_fw_alloc_ready),
      .buf_mbx_fw_alloc_slot  (buf_mbx_fw_alloc_slot),
      .mbx_buf_fw_free_valid  (mbx_buf_fw_free_valid),
      .mbx_buf_fw_free        (mbx_buf_fw_free),
      .mbx_buf_win_req_valid  (mbx_buf_win_req_valid),
      .buf_mbx_win_req_ready  (buf_mbx_win_req_ready),
      .mbx_buf_win_req        (mbx_buf_win_req),
      .buf_mbx_win_rdata_valid(buf_mbx_win_rdata_valid),
      .buf_mbx_win_rdata      (buf_mbx_win_rdata)
  );

  // COMMAND TABLE
  typedef struct {
    bit live;
    bit is_read;
    int unsigned length;
    int unsigned offset;
    awid_t awid;
    group_t group;
    longint unsigned page[MAX_PAGES];
    int unsigned pages;
    int prp_err_index;  // -1 for none
    prp_status_e prp_err_status;
    int read_err_page;  // host page index whose reads fail, -1 for none
    int cancel_after_chunk;  // Read: cancel after this chunk is posted; Write: cancel at dispatch + this many cycles; -1 for none
    bit cancelled;
    bit done;
    longint unsigned done_cycle;
    longint unsigned dispatch_cycle;
    longint unsigned first_post_cycle;
    nvme_status_t done_status;
    int unsigned chunks_posted;
    bit posted_error;
    int unsigned bytes_written;
    longint unsigned last_aw_cycle;
    int unsigned seed;
    bit task_cmd;  // moved by a firmware task rather than by the FTL
    int unsigned task_offset;
    int unsigned task_len;
    slot_t task_slot;
  } cmd_t;

  cmd_t cmds[NUM_CMD_TAGS];
  longint unsigned next_page = 64'h0000_0001_0000_0;
  int unsigned live_count = 0;
  int unsigned pending_done = 0;

  // Reverse map from host page number to tag and page index
  typedef struct {
    int tag;
    int index;
  } page_owner_t;
  page_owner_t page_owner[longint unsigned];

  function automatic int unsigned chunk_count(input int unsigned length);
    return (length + CHUNK_BYTES - 1) / CHUNK_BYTES;
  endfunction

  function automatic longint unsigned host_addr(input int tag, input int unsigned x);
    int unsigned pos;
    pos = cmds[tag].offset + x;
    return (cmds[tag].page[pos/PAGE_BYTES] << PAGE_SHIFT) + (pos % PAGE_BYTES);
  endfunction

  // Host memory content seen by data reads, and the FTL pattern of Read data.
  function automatic logic [7:0] host_pattern(input longint unsigned addr);
    return 8'(addr ^ (addr >> 8) ^ (addr >> 17) ^ 8'h5A);
  endfunction

  function automatic logic [7:0] ftl_pattern(input int tag, input int unsigned x);
    return 8'((x * 7) ^ (x >> 9) ^ (cmds[tag].seed * 29) ^ tag);
  endfunction

  // HOST MEMORY, written by data writes
  logic [7:0] host_mem[longint unsigned];

  // COMMAND DISPATCH
  typedef struct {
    int tag;
    bit is_read;
    int unsigned length;
    int unsigned offset;
    group_t group;
    int prp_err_index;
    prp_status_e prp_err_status;
    int read_err_page;
    int cancel_after_chunk;
  } cmd_spec_t;

  cmd_spec_t write_queue[$];
  int read_queue[$];  // Read tags for the FTL

  // With next_cycle set, a Write is enqueued on parse_dm_write in the cycle after its dispatch,
  // and a one-chunk Read is posted in that cycle from a slot filled beforehand. The FTL model
  // must be idle for the Read.
  task automatic dispatch(input cmd_spec_t spec, input bit next_cycle = 1'b0);
    int tag;
    slot_t post_slot;
    tag = spec.tag;
    if (cmds[tag].live) fail($sformatf("tag %0d dispatched while live", tag));
    cmds[tag].live = 1'b1;
    cmds[tag].is_read = spec.is_read;
    cmds[tag].length = spec.length;
    cmds[tag].offset = spec.offset;
    cmds[tag].awid = awid_t'($urandom);
    cmds[tag].group = spec.group;
    cmds[tag].pages = (spec.offset + spec.length + PAGE_BYTES - 1) / PAGE_BYTES;
    for (int i = 0; i < cmds[tag].pages; i++) begin
      next_page += $urandom_range(1, 3);
      cmds[tag].page[i] = next_page;
      page_owner[next_page] = '{tag, i};
    end
    cmds[tag].prp_err_index = spec.prp_err_index;
    cmds[tag].prp_err_status = spec.prp_err_status;
    cmds[tag].read_err_page = spec.read_err_page;
    cmds[tag].cancel_after_chunk = spec.cancel_after_chunk;
    cmds[tag].cancelled = 1'b0;
    cmds[tag].done = 1'b0;
    cmds[tag].chunks_posted = 0;
    cmds[tag].posted_error = 1'b0;
    cmds[tag].bytes_written = 0;
    cmds[tag].last_aw_cycle = 0;
    cmds[tag].first_post_cycle = 0;
    cmds[tag].seed = $urandom;
    live_count++;
    pending_done++;

    if (next_cycle && spec.is_read) begin
      media_req_t req;
      ftl_want_grant = 1'b1;
      while (grants.size() == 0) @(posedge clk);
      ftl_want_grant = 1'b0;
      post_slot = grants.pop_front();
      @(negedge clk);
      for (int row = 0; row < (spec.length + 63) / 64; row++) begin
        req.write = 1'b1;
        req.slot = post_slot;
        req.row = row_t'(row);
        req.dword_en = '1;
        for (int b = 0; b < 64; b++) req.data[b*8+:8] = ftl_pattern(tag, row * 64 + b);
        media_access(req);
      end
      media_stop();
    end
    if (next_cycle && !spec.is_read) begin
      while (parse_dm_write_valid || write_queue.size() != 0) @(negedge clk);
    end

    @(negedge clk);
    parse_all_xfer_valid = 1'b1;
    parse_all_xfer.tag = cmd_tag_t'(tag);
    parse_all_xfer.xfer.dir = spec.is_read ? DIR_TO_HOST : DIR_TO_DEV;
    parse_all_xfer.xfer.length = xfer_len_t'(spec.length);
    parse_all_xfer.xfer.prp1 = (cmds[tag].page[0] << PAGE_SHIFT) + spec.offset;
    parse_all_xfer.xfer.prp2 = (cmds[tag].pages > 1) ? (cmds[tag].page[1] << PAGE_SHIFT) : '0;
    parse_all_xfer.xfer.awid = cmds[tag].awid;
    parse_all_xfer.xfer.group = spec.group;
    cmds[tag].dispatch_cycle = cycle;
    @(negedge clk);
    parse_all_xfer_valid = 1'b0;
    if (next_cycle && spec.is_read) begin
      ftl_nvme_rd_post_valid = 1'b1;
      ftl_nvme_rd_post.tag   = cmd_tag_t'(tag);
      ftl_nvme_rd_post.chunk = '0;
      ftl_nvme_rd_post.slot  = post_slot;
      ftl_nvme_rd_post.bytes = chunk_bytes_t'(spec.length);
      #1;
      if (!nvme_ftl_rd_post_ready)
        fail($sformatf("Read post of tag %0d refused after dispatch", tag));
      cmds[tag].first_post_cycle = cycle;
      @(negedge clk);
      ftl_nvme_rd_post_valid = 1'b0;
    end else if (next_cycle) begin
      parse_dm_write_valid = 1'b1;
      parse_dm_write = cmd_tag_t'(tag);
    end else if (spec.is_read) begin
      read_queue.push_back(tag);
    end else begin
      write_queue.push_back(spec);
    end
    if (!spec.is_read && spec.cancel_after_chunk >= 0) begin
      fork
        begin
          automatic int t = tag;
          repeat (spec.cancel_after_chunk) @(posedge clk);
          send_cancel(t);
        end
      join_none
    end
  endtask

  // Write tags go to the data mover through parse_dm_write, one at a time.
  always @(posedge clk) begin
    if (parse_dm_write_valid && dm_parse_write_ready) parse_dm_write_valid <= 1'b0;
    if ((!parse_dm_write_valid || dm_parse_write_ready) && write_queue.size() != 0) begin
      cmd_spec_t spec;
      spec = write_queue.pop_front();
      parse_dm_write_valid <= 1'b1;
      parse_dm_write <= cmd_tag_t'(spec.tag);
    end
  end

  // CANCEL, as the completion unit sends it after an FTL error completion
  task automatic send_cancel(input int tag);
    @(negedge clk);
    while (cpl_dm_cancel_valid) @(negedge clk);
    cpl_dm_cancel_valid = 1'b1;
    cpl_dm_cancel = cmd_tag_t'(tag);
    cmds[tag].cancelled = 1'b1;
    @(negedge clk);
    cpl_dm_cancel_valid = 1'b0;
  endtask

  // PRP ENGINE MODEL
  typedef struct {
    prp_rsp_t rsp;
    longint unsigned due;
  } prp_pending_t;

  prp_pending_t prp_queue[$];
  int prp_last_index[NUM_CMD_TAGS];

  always @(posedge clk) begin
    if (rst_n && dm_prp_req_valid && prp_dm_req_ready) begin
      prp_pending_t p;
      int tag;
      int index;
      tag   = int'(dm_prp_req.tag);
      index = int'(dm_prp_req.index);
      if (!cmds[tag].live) fail($sformatf("PRP lookup for idle tag %0d", tag));
      if (index < prp_last_index[tag])
        fail($sformatf("PRP index %0d after %0d", index, prp_last_index[tag]));
      if (index >= int'(cmds[tag].pages))
        fail($sformatf("PRP index %0d beyond %0d pages", index, cmds[tag].pages));
      prp_last_index[tag] = index;
      p.rsp.status = PRP_OK;
      p.rsp.addr = (cmds[tag].page[index] << PAGE_SHIFT) + ((index == 0) ? cmds[tag].offset : 0);
      if (cmds[tag].prp_err_index >= 0 && index >= cmds[tag].prp_err_index) begin
        p.rsp.status = cmds[tag].prp_err_status;
        p.rsp.addr   = '0;
      end
      p.due = cycle + $urandom_range(1, 6);
      if (prp_queue.size() != 0 && prp_queue[$].due > p.due) p.due = prp_queue[$].due;
      prp_queue.push_back(p);
    end
    if (rst_n && prp_dm_rsp_valid && dm_prp_rsp_ready) begin
      void'(prp_queue.pop_front());
    end
  end

  always @(negedge clk) begin
    prp_dm_req_ready <= $urandom_range(0, 3) != 0;
    if (prp_queue.size() != 0 && prp_queue[0].due <= cycle) begin
      prp_dm_rsp_valid <= 1'b1;
      prp_dm_rsp <= prp_queue[0].rsp;
    end else begin
      prp_dm_rsp_valid <= 1'b0;
    end
  end

  // HOST READS
  typedef struct {
    rd_tag_t tag;
    longint unsigned addr;
    int unsigned beats;
    int unsigned next;
    longint unsigned ready_at;
    bit error;
    int cmd;
  } host_read_t;

  host_read_t reads[$];
  bit read_tag_busy[NUM_DATA_READ_TAGS];
  int unsigned read_latency_min = 20;
  int unsigned read_latency_max = 300;
  int unsigned rd_ready_pct = 80;
  int unsigned rsp_idle_pct = 12;
  bit rsp_in_order = 1'b0;  // oldest ready read first, as a host at fixed latency returns them
  longint unsigned first_rbeat_cycle = 0;
  int unsigned outstanding_reads = 0;
  int unsigned max_outstanding_reads = 0;
  int unsigned read_bytes_total = 0;

  always @(posedge clk) begin
    if (rst_n && dm_rd_req_valid && rd_dm_req_ready) begin
      host_read_t r;
      longint unsigned page;
      longint unsigned base;
      page = dm_rd_req.addr >> PAGE_SHIFT;
      r.tag = dm_rd_req.tag;
      r.addr = dm_rd_req.addr;
      r.beats = int'(dm_rd_req.len) + 1;
      r.next = 0;
      r.ready_at = cycle + $urandom_range(read_latency_min, read_latency_max);
      r.cmd = -1;
      r.error = 1'b0;
      base = dm_rd_req.addr & ~64'd31;
      if (read_tag_busy[dm_rd_req.tag])
        fail($sformatf("read tag %0d reused while busy", dm_rd_req.tag));
      read_tag_busy[dm_rd_req.tag] = 1'b1;
      if (((base + 32 * r.beats - 1) >> 9) != (dm_rd_req.addr >> 9)) begin
        fail($sformatf("read %h of %0d beats crosses 512 bytes", dm_rd_req.addr, r.beats));
      end
      if (!page_owner.exists(page)) fail($sformatf("read of unknown page %h", dm_rd_req.addr));
      else begin
        r.cmd = page_owner[page].tag;
        if (cmds[r.cmd].is_read || !cmds[r.cmd].live)
          fail("read for a command that is not a live Write");
        if (cmds[r.cmd].read_err_page == page_owner[page].index) r.error = 1'b1;
      end
      reads.push_back(r);
      outstanding_reads++;
      if (outstanding_reads > max_outstanding_reads) max_outstanding_reads = outstanding_reads;
    end
    if (rst_n && rd_dm_rsp_valid && dm_rd_rsp_ready) begin
      int idx;
      if (first_rbeat_cycle == 0) first_rbeat_cycle = cycle;
      last_rbeat_cycle = cycle;
      idx = -1;
      foreach (reads[i]) if (reads[i].tag == rd_dm_rsp.tag) idx = i;
      if (idx < 0)
        fail($sformatf(
             "beat taken for read tag %0d the host does not hold (shown %0d tag %0d) t=%0t",
             rd_dm_rsp.tag,
             rsp_shown,
             rsp_tag,
             $time
             ));
      else begin
        reads[idx].next++;
        if (reads[idx].next == reads[idx].beats) begin
          read_tag_busy[reads[idx].tag] = 1'b0;
          reads.delete(idx);
          outstanding_reads--;
        end
      end
      rsp_shown = 1'b0;
    end
  end

  // A beat, once shown, stays until it is taken; otherwise any ready read may go next.
  bit rsp_shown = 1'b0;
  rd_tag_t rsp_tag;

  always @(negedge clk) begin
    rd_dm_req_ready <= !ctrl_all_quiesce && ($urandom_range(1, 100) <= rd_ready_pct);
    if (!rsp_shown) begin
      int choices[$];
      choices.delete();
      for (int i = 0; i < reads.size(); i++) if (reads[i].ready_at <= cycle) choices.push_back(i);
      if (choices.size() != 0 && $urandom_range(1, 100) > rsp_idle_pct) begin
        rsp_shown = 1'b1;
        if (rsp_in_order) rsp_tag = reads[choices[0]].tag;
        else rsp_tag = reads[choices[$urandom_range(0, choices.size()-1)]].tag;
      end
    end
    if (rsp_shown) begin
      host_read_t r;
      longint unsigned beat_base;
      foreach (reads[i]) if (reads[i].tag == rsp_tag) r = reads[i];
      beat_base = (r.addr & ~64'd31) + 32 * r.next;
      rd_dm_rsp_valid <= 1'b1;
      rd_dm_rsp.tag   <= r.tag;
      for (int b = 0; b < 32; b++) rd_dm_rsp.data[b*8+:8] <= host_pattern(beat_base + b);
      rd_dm_rsp.resp <= (r.error && r.next == r.beats / 2) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      rd_dm_rsp.last <= r.next == r.beats - 1;
      rd_dm_rsp.discard <= ctrl_all_quiesce;
    end else begin
      rd_dm_rsp_valid <= 1'b0;
    end
  end

  // HOST WRITES
  typedef struct {
    wr_req_t req;
    int unsigned next;
  } host_write_t;

  host_write_t writes[$];
  int unsigned wr_ready_pct = 80;
  int unsigned write_beats_total = 0;
  longint unsigned first_beat_cycle = 0;
  longint unsigned last_beat_cycle = 0;
  longint unsigned last_rbeat_cycle = 0;

  always @(posedge clk) begin
    if (rst_n && dm_wr_req_valid && wr_dm_req_ready) begin
      host_write_t w;
      int tag;
      longint unsigned base;
      w.req = dm_wr_req;
      w.next = 0;
      tag = int'(dm_wr_req.tag);
      base = dm_wr_req.addr & ~64'd31;
      if (!cmds[tag].live || !cmds[tag].is_read)
        fail($sformatf("write for tag %0d that is not a live Read", tag));
      else if (cmds[tag].done) fail($sformatf("write request for tag %0d after its done", tag));
      if (dm_wr_req.awid != cmds[tag].awid) fail("write with the wrong AWID");
      if (((base + 32 * (int'(dm_wr_req.len) + 1) - 1) >> 9) != (dm_wr_req.addr >> 9)) begin
        fail($sformatf("write %h len %0d crosses 512 bytes", dm_wr_req.addr, dm_wr_req.len));
      end
      cmds[tag].last_aw_cycle = cycle;
      writes.push_back(w);
    end
    if (rst_n && dm_wr_beat_valid && wr_dm_beat_ready) begin
      longint unsigned beat_base;
      int tag;
      if (writes.size() == 0) fail("write beat with no request");
      else begin
        tag = int'(writes[0].req.tag);
        beat_base = (writes[0].req.addr & ~64'd31) + 32 * writes[0].next;
        if (first_beat_cycle == 0) first_beat_cycle = cycle;
        last_beat_cycle = cycle;
        write_beats_total++;
        for (int b = 0; b < 32; b++) begin
          if (dm_wr_beat.strb[b]) begin
            longint unsigned a;
            a = beat_base + b;
            if (a < writes[0].req.addr) fail("strobe below the write address");
            if (host_mem.exists(a)) fail($sformatf("byte %h written twice", a));
            if (!page_owner.exists(a >> PAGE_SHIFT) || page_owner[a>>PAGE_SHIFT].tag != tag) begin
              fail($sformatf("byte %h outside tag %0d", a, tag));
            end
            host_mem[a] = dm_wr_beat.data[b*8+:8];
            cmds[tag].bytes_written++;
          end
        end
        if (dm_wr_beat.last != (writes[0].next == int'(writes[0].req.len))) fail("WLAST misplaced");
        writes[0].next++;
        if (writes[0].next == int'(writes[0].req.len) + 1) void'(writes.pop_front());
      end
    end
  end

  bit beat_hold = 1'b0;  // hold W back so that write jobs queue up

  always @(negedge clk) begin
    wr_dm_req_ready <= !ctrl_all_quiesce && ($urandom_range(1, 100) <= wr_ready_pct);
    wr_dm_beat_ready <= !beat_hold && (writes.size() != 0) &&
        ($urandom_range(1, 100) <= wr_ready_pct);
  end

  // FTL MEDIA PORT
  buf_row_t media_rdata_q[$];
  always @(posedge clk) begin
    if (rst_n && buf_ftl_rdata_valid) media_rdata_q.push_back(buf_ftl_rdata);
  end

  // Handshakes are sampled in mid-cycle, after the inputs of the cycle have settled, and the
  // transfer then takes place at the next rising edge.
  // Called at a falling edge; the request stays up for the next access until media_stop.
  task automatic media_access(input media_req_t req);
    ftl_buf_req_valid = 1'b1;
    ftl_buf_req = req;
    #1;
    while (!buf_ftl_req_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
  endtask

  task automatic media_stop();
    ftl_buf_req_valid = 1'b0;
  endtask

  // FTL READ SIDE: take a grant, fill the slot, post the chunk
  slot_t grants[$];
  bit ftl_want_grant = 1'b0;

  always @(negedge clk) ftl_nvme_grant_ready <= ftl_want_grant;
  always @(posedge clk) begin
    if (nvme_ftl_grant_valid && ftl_nvme_grant_ready) grants.push_back(nvme_ftl_grant);
  end

  task automatic ftl_read_chunk(input int tag, input int unsigned chunk);
    slot_t slot;
    int unsigned bytes;
    media_req_t req;
    ftl_want_grant = 1'b1;
    while (grants.size() == 0) @(posedge clk);
    ftl_want_grant = 1'b0;
    slot = grants.pop_front();
    bytes = cmds[tag].length - chunk * CHUNK_BYTES;
    if (bytes > CHUNK_BYTES) bytes = CHUNK_BYTES;
    @(negedge clk);
    for (int row = 0; row < (bytes + 63) / 64; row++) begin
      req.write = 1'b1;
      req.slot = slot;
      req.row = row_t'(row);
      req.dword_en = '1;
      for (int b = 0; b < 64; b++)
      req.data[b*8+:8] = ftl_pattern(tag, chunk * CHUNK_BYTES + row * 64 + b);
      media_access(req);
    end
    media_stop();
    ftl_nvme_rd_post_valid = 1'b1;
    ftl_nvme_rd_post.tag   = cmd_tag_t'(tag);
    ftl_nvme_rd_post.chunk = chunk_t'(chunk);
    ftl_nvme_rd_post.slot  = slot;
    ftl_nvme_rd_post.bytes = chunk_bytes_t'(bytes);
    #1;
    while (!nvme_ftl_rd_post_ready) begin
      @(negedge clk);
      #1;
    end
    if (cmds[tag].first_post_cycle == 0) cmds[tag].first_post_cycle = cycle;
    @(negedge clk);
    ftl_nvme_rd_post_valid = 1'b0;
  endtask

  // FTL WRITE SIDE: take the post, read the slot back, check it, release it
  ftl_wr_post_t wr_posts[$];
  int unsigned wr_post_ready_pct = 70;
  int unsigned posted_chunks_total = 0;
  longint unsigned last_post_cycle = 0;

  bit wr_post_hold = 1'b0;  // keep the post ready low while chunks pile up
  bit post_waiting = 1'b0;  // the post was offered and not taken in the cycle before

  always @(negedge clk) begin
    ftl_nvme_wr_post_ready <= !wr_post_hold && ($urandom_range(1, 100) <= wr_post_ready_pct);
  end

  always @(posedge clk) post_waiting <= rst_n && nvme_ftl_wr_post_valid && !ftl_nvme_wr_post_ready;

  always @(posedge clk) begin
    if (rst_n && nvme_ftl_wr_post_valid && ftl_nvme_wr_post_ready) begin
      int tag;
      tag = int'(nvme_ftl_wr_post.tag);
      posted_chunks_total++;
      last_post_cycle = cycle;
      if (!cmds[tag].live || cmds[tag].is_read)
        fail($sformatf("post for tag %0d that is not a live Write", tag));
      else if (cmds[tag].task_cmd) fail($sformatf("firmware task of tag %0d posted to the FTL", tag));
      else begin
        int unsigned expect_bytes;
        if (cmds[tag].first_post_cycle == 0) cmds[tag].first_post_cycle = cycle;
        if (int'(nvme_ftl_wr_post.chunk) != int'(cmds[tag].chunks_posted)) begin
          fail($sformatf(
               "tag %0d posted chunk %0d, expected %0d",
               tag,
               nvme_ftl_wr_post.chunk,
               cmds[tag].chunks_posted
               ));
        end
        expect_bytes = cmds[tag].length - CHUNK_BYTES * int'(nvme_ftl_wr_post.chunk);
        if (expect_bytes > CHUNK_BYTES) expect_bytes = CHUNK_BYTES;
        if (int'(nvme_ftl_wr_post.bytes) != expect_bytes) fail("post byte count");
        if (cmds[tag].posted_error && !nvme_ftl_wr_post.error)
          fail("chunk after an error posted without it");
        if (cmds[tag].done) fail("post after done");
        if (cmds[tag].cancelled && !post_waiting)
          fail($sformatf("tag %0d chunk %0d posted after its cancel", tag, nvme_ftl_wr_post.chunk));
        cmds[tag].chunks_posted++;
        if (nvme_ftl_wr_post.error) cmds[tag].posted_error = 1'b1;
      end
      wr_posts.push_back(nvme_ftl_wr_post);
    end
  end

  task automatic ftl_check_post(input ftl_wr_post_t post);
    media_req_t req;
    int tag;
    int unsigned rows;
    tag  = int'(post.tag);
    rows = ftl_skip_check ? 0 : (int'(post.bytes) + 63) / 64;
    @(negedge clk);
    for (int row = 0; row < rows; row++) begin
      req = '0;
      req.slot = post.slot;
      req.row = row_t'(row);
      media_access(req);
    end
    media_stop();
    repeat (MEDIA_READ_LATENCY + 1) @(posedge clk);
    for (int row = 0; row < rows; row++) begin
      buf_row_t data;
      data = media_rdata_q.pop_front();
      if (!post.error) begin
        for (int b = 0; b < 64; b++) begin
          int unsigned x;
          x = int'(post.chunk) * CHUNK_BYTES + row * 64 + b;
          if (x < cmds[tag].length && data[b*8+:8] !== host_pattern(host_addr(tag, x))) begin
            fail($sformatf(
                 "tag %0d byte %0d: %h, expected %h",
                 tag,
                 x,
                 data[b*8+:8],
                 host_pattern(
                     host_addr(tag, x)
                 )
                 ));
            break;
          end
        end
      end
    end
    @(negedge clk);
    ftl_nvme_release_valid = 1'b1;
    ftl_nvme_release = post.slot;
    @(negedge clk);
    ftl_nvme_release_valid = 1'b0;
  endtask

  // The FTL works one media job at a time: Read chunks of the commands it holds, round robin,
  // and checks of posted Write chunks, which go first.
  int unsigned ftl_next_chunk[NUM_CMD_TAGS];
  int ftl_active[$];
  bit ftl_on = 1'b0;
  bit ftl_busy = 1'b0;
  bit ftl_skip_check = 1'b0;  // release posted slots unread, to time the data mover alone

  initial begin
    forever begin
      @(posedge clk);
      if (!ftl_on) continue;
      while (read_queue.size() != 0) begin
        int tag;
        tag = read_queue.pop_front();
        ftl_next_chunk[tag] = 0;
        ftl_active.push_back(tag);
      end
      if (wr_posts.size() != 0) begin
        ftl_busy = 1'b1;
        ftl_check_post(wr_posts.pop_front());
        ftl_busy = 1'b0;
      end else if (ftl_active.size() != 0) begin
        int tag;
        tag = ftl_active.pop_front();
        ftl_busy = 1'b1;
        ftl_read_chunk(tag, ftl_next_chunk[tag]);
        ftl_busy = 1'b0;
        ftl_next_chunk[tag]++;
        if (cmds[tag].cancel_after_chunk >= 0 &&
            ftl_next_chunk[tag] == cmds[tag].cancel_after_chunk + 1) begin
          fork
            begin
              automatic int t = tag;
              repeat ($urandom_range(0, 40)) @(posedge clk);
              send_cancel(t);
            end
          join_none
        end else if (ftl_next_chunk[tag] < chunk_count(cmds[tag].length)) begin
          ftl_active.push_back(tag);
        end
      end
    end
  end

  // DEBUG TRACE
  bit trace = 1'b0;
  initial trace = $test$plusargs("trace");
  always @(posedge clk) begin
    if (trace && dm_buf_req_valid && buf_dm_req_ready && dm_buf_req.write) begin
      $display("@%0d BUFW slot %0d/%0d dword %0d en %h data0 %h", cycle, dm_buf_req.slot_first,
               dm_buf_req.slot_next, dm_buf_req.dword, dm_buf_req.dword_en, dm_buf_req.data[31:0]);
    end
    if (trace && rd_dm_rsp_valid && dm_rd_rsp_ready) begin
      $display("@%0d R tag %0d last %0d data0 %h", cycle, rd_dm_rsp.tag, rd_dm_rsp.last,
               rd_dm_rsp.data[31:0]);
    end
    if (trace && dm_rd_req_valid && rd_dm_req_ready) begin
      $display("@%0d AR tag %0d addr %h len %0d", cycle, dm_rd_req.tag, dm_rd_req.addr,
               dm_rd_req.len);
    end
    if (trace && nvme_ftl_wr_post_valid && ftl_nvme_wr_post_ready) begin
      $display("@%0d POST tag %0d chunk %0d slot %0d err %0d", cycle, nvme_ftl_wr_post.tag,
               nvme_ftl_wr_post.chunk, nvme_ftl_wr_post.slot, nvme_ftl_wr_post.error);
    end
    if (trace && ftl_buf_req_valid && buf_ftl_req_ready)
      $display(
          "@%0d MEDIA %s slot %0d row %0d",
          cycle,
          ftl_buf_req.write ? "W" : "R",
          ftl_buf_req.slot,
          ftl_buf_req.row
      );
    if (trace && buf_ftl_rdata_valid) $display("@%0d MEDIA DATA %h", cycle, buf_ftl_rdata[31:0]);
    if (trace && dm_buf_alloc_valid && buf_dm_alloc_ready)
      $display("@%0d ALLOC slot %0d cont %0d", cycle, buf_dm_alloc_slot, dm_buf_alloc_cont);
    if (trace && dm_cpl_done_valid)
      $display("@%0d DONE tag %0d status %h", cycle, dm_cpl_done.tag, dm_cpl_done.status);
  end

  // COMPLETION SIDE
  always @(posedge clk) begin
    if (rst_n && dm_cpl_done_valid) begin
      int tag;
      tag = int'(dm_cpl_done.tag);
      if (!cmds[tag].live) fail($sformatf("done for idle tag %0d", tag));
      else if (cmds[tag].task_cmd) fail($sformatf("task of tag %0d done towards completion", tag));
      else if (cmds[tag].done) fail($sformatf("second done for tag %0d", tag));
      else begin
        cmds[tag].done = 1'b1;
        pending_done--;
        cmds[tag].done_cycle  = cycle;
        cmds[tag].done_status = dm_cpl_done.status;
        if (!cmds[tag].is_read && !cmds[tag].cancelled && cmds[tag].chunks_posted != chunk_count(
                cmds[tag].length
            )) begin
          fail($sformatf(
               "Write tag %0d done after %0d of %0d chunks",
               tag,
               cmds[tag].chunks_posted,
               chunk_count(
                   cmds[tag].length
               )
               ));
        end
      end
    end
  end

  // FIRMWARE TASK SIDE
  int unsigned tasks_checked = 0;
  int unsigned task_bytes_checked = 0;

  always @(posedge clk) begin
    if (rst_n && dm_mbx_task_done_valid) begin
      int tag;
      tag = int'(dm_mbx_task_done.tag);
      if (!cmds[tag].live || !cmds[tag].task_cmd)
        fail($sformatf("task done for tag %0d without a task", tag));
      else if (cmds[tag].done) fail($sformatf("second task done for tag %0d", tag));
      else begin
        cmds[tag].done = 1'b1;
        pending_done--;
        cmds[tag].done_cycle  = cycle;
        cmds[tag].done_status = dm_mbx_task_done.status;
      end
    end
  end

  function automatic logic [7:0] fw_pattern(input int tag, input int unsigned i);
    return 8'((i * 13) ^ (i >> 8) ^ (cmds[tag].seed * 7) ^ 8'hA5);
  endfunction

  buf_row_t win_rdata_q[$];
  always @(posedge clk) begin
    if (rst_n && buf_mbx_win_rdata_valid) win_rdata_q.push_back(buf_mbx_win_rdata);
  end

  // One window access, as the mailbox makes it: the request holds until the buffer takes it.
  task automatic win_access(input media_req_t req);
    mbx_buf_win_req_valid = 1'b1;
    mbx_buf_win_req = req;
    #1;
    while (!buf_mbx_win_req_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    mbx_buf_win_req_valid = 1'b0;
  endtask

  task automatic fw_alloc(output slot_t slot);
    @(negedge clk);
    mbx_buf_fw_alloc_valid = 1'b1;
    #1;
    while (!buf_mbx_fw_alloc_ready) begin
      @(negedge clk);
      #1;
    end
    slot = buf_mbx_fw_alloc_slot;
    @(negedge clk);
    mbx_buf_fw_alloc_valid = 1'b0;
  endtask

  task automatic fw_free(input slot_t slot);
    @(negedge clk);
    mbx_buf_fw_free_valid = 1'b1;
    mbx_buf_fw_free = slot;
    @(negedge clk);
    mbx_buf_fw_free_valid = 1'b0;
  endtask

  // Sets up the command table entry of a forwarded command; the task itself carries the dispatch.
  task automatic task_command(input int tag, input bit to_host, input int unsigned xfer_len,
                              input int unsigned offset);
    if (cmds[tag].live) fail($sformatf("tag %0d set up while live", tag));
    cmds[tag].live = 1'b1;
    cmds[tag].task_cmd = 1'b1;
    cmds[tag].is_read = to_host;
    cmds[tag].length = xfer_len;
    cmds[tag].offset = offset;
    cmds[tag].awid = awid_t'($urandom);
    cmds[tag].pages = (offset + xfer_len + PAGE_BYTES - 1) / PAGE_BYTES;
    for (int i = 0; i < cmds[tag].pages; i++) begin
      next_page += $urandom_range(1, 3);
      cmds[tag].page[i] = next_page;
      page_owner[next_page] = '{tag, i};
    end
    cmds[tag].prp_err_index = -1;
    cmds[tag].prp_err_status = PRP_OK;
    cmds[tag].read_err_page = -1;
    cmds[tag].cancel_after_chunk = -1;
    cmds[tag].cancelled = 1'b0;
    cmds[tag].done = 1'b1;
    cmds[tag].chunks_posted = 0;
    cmds[tag].posted_error = 1'b0;
    cmds[tag].bytes_written = 0;
    cmds[tag].last_aw_cycle = 0;
    cmds[tag].first_post_cycle = 0;
    cmds[tag].seed = $urandom;
    live_count++;
  endtask

  // Fills the slot for a device-to-host task, posts the task and returns at once.
  task automatic post_task(input int tag, input int unsigned task_offset, input int unsigned task_len,
                           input slot_t slot);
    media_req_t req;
    if (!cmds[tag].done) fail($sformatf("task posted on tag %0d with one in flight", tag));
    if (cmds[tag].is_read) begin
      @(negedge clk);
      for (int row = 0; row < (task_len + 63) / 64; row++) begin
        req.write = 1'b1;
        req.slot = slot;
        req.row = row_t'(row);
        req.dword_en = '1;
        for (int b = 0; b < 64; b++) req.data[b*8+:8] = fw_pattern(tag, row * 64 + b);
        win_access(req);
      end
    end
    cmds[tag].task_offset = task_offset;
    cmds[tag].task_len = task_len;
    cmds[tag].task_slot = slot;
    cmds[tag].done = 1'b0;
    cmds[tag].bytes_written = 0;
    prp_last_index[tag] = 0;
    pending_done++;
    @(negedge clk);
    mbx_dm_task_valid = 1'b1;
    mbx_dm_task.tag = cmd_tag_t'(tag);
    mbx_dm_task.dir = cmds[tag].is_read ? DIR_TO_HOST : DIR_TO_DEV;
    mbx_dm_task.xfer_len = xfer_len_t'(cmds[tag].length);
    mbx_dm_task.task_end = xfer_len_t'(task_offset + task_len);
    mbx_dm_task.prp1 = (cmds[tag].page[0] << PAGE_SHIFT) + cmds[tag].offset;
    mbx_dm_task.prp2 = (cmds[tag].pages > 1) ? (cmds[tag].page[1] << PAGE_SHIFT) : '0;
    mbx_dm_task.awid = cmds[tag].awid;
    mbx_dm_task.prp_reload = 1'b1;
    mbx_dm_task.chunk = chunk_t'(task_offset / CHUNK_BYTES);
    mbx_dm_task.slot = slot;
    mbx_dm_task.bytes = chunk_bytes_t'(task_len);
    // a fast-path dispatch in the same cycle goes first, and the task then waits a cycle inside
    #1;
    while (!dm_mbx_task_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    mbx_dm_task_valid = 1'b0;
  endtask

  // Checks one finished task: status, data in host memory or in the slot.
  task automatic check_task(input int tag, input nvme_status_t expect_status, input string scenario);
    int unsigned toff;
    int unsigned tlen;
    toff = cmds[tag].task_offset;
    tlen = cmds[tag].task_len;
    tasks_checked++;
    if (expect_status == STATUS_SUCCESS) task_bytes_checked += tlen;
    if (!cmds[tag].done) begin
      fail($sformatf("%s: task of tag %0d never done", scenario, tag));
      return;
    end
    if (cmds[tag].done_status != expect_status) begin
      fail($sformatf("%s: task of tag %0d status %h, expected %h", scenario, tag,
                     cmds[tag].done_status, expect_status));
    end
    if (cmds[tag].is_read && cmds[tag].last_aw_cycle > cmds[tag].done_cycle) begin
      fail($sformatf("%s: task of tag %0d done before its last write request", scenario, tag));
    end
    if (cmds[tag].chunks_posted != 0) fail($sformatf("%s: task of tag %0d posted", scenario, tag));
    if (expect_status != STATUS_SUCCESS) return;
    if (cmds[tag].is_read) begin
      if (cmds[tag].bytes_written != tlen) begin
        fail($sformatf("%s: task of tag %0d wrote %0d of %0d bytes", scenario, tag,
                       cmds[tag].bytes_written, tlen));
      end
      for (int unsigned i = 0; i < tlen; i++) begin
        longint unsigned a;
        a = host_addr(tag, toff + i);
        if (!host_mem.exists(a) || host_mem[a] !== fw_pattern(tag, i)) begin
          fail($sformatf("%s: task of tag %0d host byte %0d (%h) wrong", scenario, tag, toff + i, a));
          break;
        end
      end
    end else begin
      media_req_t req;
      int unsigned rows;
      rows = (tlen + 63) / 64;
      win_rdata_q.delete();
      @(negedge clk);
      for (int row = 0; row < rows; row++) begin
        req = '0;
        req.slot = cmds[tag].task_slot;
        req.row = row_t'(row);
        win_access(req);
      end
      repeat (MEDIA_READ_LATENCY + 1) @(posedge clk);
      for (int row = 0; row < rows; row++) begin
        buf_row_t data;
        data = win_rdata_q.pop_front();
        for (int b = 0; b < 64; b++) begin
          int unsigned i;
          i = row * 64 + b;
          if (i < tlen && data[b*8+:8] !== host_pattern(host_addr(tag, toff + i))) begin
            fail($sformatf("%s: task of tag %0d slot byte %0d: %h, expected %h", scenario, tag, i,
                           data[b*8+:8], host_pattern(host_addr(tag, toff + i))));
            row = rows;
            break;
          end
        end
      end
    end
  endtask

  task automatic retire_task_command(input int tag);
    for (int i = 0; i < int'(cmds[tag].pages); i++) begin
      for (int unsigned b = 0; b < PAGE_BYTES; b++) begin
        longint unsigned a;
        a = (cmds[tag].page[i] << PAGE_SHIFT) + b;
        if (host_mem.exists(a)) host_mem.delete(a);
      end
      page_owner.delete(cmds[tag].page[i]);
    end
    cmds[tag].live = 1'b0;
    cmds[tag].task_cmd = 1'b0;
    prp_last_index[tag] = 0;
    live_count--;
  endtask

  // SCENARIO HELPERS
  int unsigned next_tag = 0;

  function automatic int alloc_tag();
    int tag;
    tag = int'(next_tag);
    next_tag = (next_tag + 1) % NUM_CMD_TAGS;
    return tag;
  endfunction

  function automatic cmd_spec_t spec_of(input bit is_read, input int unsigned length,
                                        input int unsigned offset, input int group = 0);
    cmd_spec_t s;
    s.tag = alloc_tag();
    s.is_read = is_read;
    s.length = length;
    s.offset = offset;
    s.group = group_t'(group);
    s.prp_err_index = -1;
    s.prp_err_status = PRP_OK;
    s.read_err_page = -1;
    s.cancel_after_chunk = -1;
    return s;
  endfunction

  task automatic wait_all_done(input longint unsigned limit);
    longint unsigned start;
    bit busy;
    start = cycle;
    do begin
      @(posedge clk);
      busy = pending_done != 0;
      if (cycle - start > limit) begin
        fail($sformatf(
             "drain timeout: %0d not done, %0d writes, %0d posts, %0d reads pending",
             pending_done,
             writes.size(),
             wr_posts.size(),
             reads.size()
             ));
        foreach (reads[i])
        $display(
            "  read tag %0d addr %h next %0d of %0d ready %0d",
            reads[i].tag,
            reads[i].addr,
            reads[i].next,
            reads[i].beats,
            reads[i].ready_at
        );
        for (int t = 0; t < NUM_CMD_TAGS; t++) begin
          if (cmds[t].live && !cmds[t].done) begin
            fail($sformatf(
                 "tag %0d (%s, %0d bytes, offset %h) not done",
                 t,
                 cmds[t].is_read ? "Read" : "Write",
                 cmds[t].length,
                 cmds[t].offset
                 ));
            break;
          end
        end
        return;
      end
    end while (busy || writes.size() != 0 || wr_posts.size() != 0 || reads.size() != 0 || ftl_busy);
    repeat (40) @(posedge clk);
  endtask

  // Checks every finished command against the model, then forgets it.
  task automatic check_and_retire(input string scenario);
    for (int t = 0; t < NUM_CMD_TAGS; t++) begin
      if (!cmds[t].live || cmds[t].task_cmd) continue;
      begin
        nvme_status_t expect_status;
        expect_status = STATUS_SUCCESS;
        if (cmds[t].prp_err_index >= 0 && cmds[t].prp_err_index < int'(cmds[t].pages)) begin
          expect_status.sc = (cmds[t].prp_err_status == PRP_INVALID_OFFS) ? SC_INVALID_PRP_OFFSET :
              SC_DATA_XFER_ERROR;
        end else if (!cmds[t].is_read && cmds[t].read_err_page >= 0) begin
          expect_status.sc = SC_DATA_XFER_ERROR;
        end
        if (!cmds[t].done) fail($sformatf("%s: tag %0d never done", scenario, t));
        else if (!cmds[t].cancelled && cmds[t].done_status != expect_status) begin
          fail($sformatf(
               "%s: tag %0d status %h, expected %h", scenario, t, cmds[t].done_status, expect_status
               ));
        end
        if (cmds[t].is_read && cmds[t].done && cmds[t].last_aw_cycle > cmds[t].done_cycle) begin
          fail($sformatf("%s: tag %0d done before its last write request", scenario, t));
        end
        if (cmds[t].is_read && !cmds[t].cancelled && expect_status == STATUS_SUCCESS) begin
          if (cmds[t].bytes_written != cmds[t].length) begin
            fail($sformatf(
                 "%s: tag %0d wrote %0d of %0d bytes",
                 scenario,
                 t,
                 cmds[t].bytes_written,
                 cmds[t].length
                 ));
          end
          for (int unsigned x = 0; x < cmds[t].length; x++) begin
            longint unsigned a;
            a = host_addr(t, x);
            if (!host_mem.exists(a) || host_mem[a] !== ftl_pattern(t, x)) begin
              fail($sformatf("%s: tag %0d host byte %0d (%h) wrong", scenario, t, x, a));
              break;
            end
          end
        end
        if (!cmds[t].is_read && cmds[t].read_err_page >= 0 && !cmds[t].posted_error) begin
          fail($sformatf("%s: tag %0d read error not flagged on its chunks", scenario, t));
        end
      end
      for (int i = 0; i < int'(cmds[t].pages); i++) begin
        for (int unsigned b = 0; b < PAGE_BYTES; b++) begin
          longint unsigned a;
          a = (cmds[t].page[i] << PAGE_SHIFT) + b;
          if (host_mem.exists(a)) host_mem.delete(a);
        end
        page_owner.delete(cmds[t].page[i]);
      end
      cmds[t].live = 1'b0;
      prp_last_index[t] = 0;
      live_count--;
    end
    // Every slot is back: none held for writes, and at most the one waiting in the grant register.
    if (u_buf.u_pool.wr_count_q != 0)
      fail($sformatf("%s: %0d write slots held", scenario, u_buf.u_pool.wr_count_q));
    if (int'(u_buf.u_pool.ftl_count_q) != int'(nvme_ftl_grant_valid) + grants.size()) begin
      fail($sformatf("%s: %0d FTL slots held", scenario, u_buf.u_pool.ftl_count_q));
    end
    $display("%s: done at cycle %0d, %0d errors so far", scenario, cycle, errors);
  endtask

  // SCENARIOS
  task automatic scenario_basic();
    dispatch(spec_of(1'b1, 4096, 0));
    dispatch(spec_of(1'b1, 512, 0));
    dispatch(spec_of(1'b1, 1024, 12'h200));
    wait_all_done(100000);
    check_and_retire("prp1_only_read");
    dispatch(spec_of(1'b1, 8192, 0));
    dispatch(spec_of(1'b0, 8192, 0));
    dispatch(spec_of(1'b1, 4096, 12'h100));
    dispatch(spec_of(1'b0, 4096, 12'h100));
    wait_all_done(100000);
    check_and_retire("two_page");
  endtask

  task automatic scenario_unaligned();
    int unsigned offsets[] = '{
        12'h004,
        12'h010,
        12'h01C,
        12'h100,
        12'h1FC,
        12'h204,
        12'h7E0,
        12'hFFC
    };
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < offsets.size(); i++) begin
        dispatch(spec_of(i % 2 == round % 2, 512 * $urandom_range(1, 40), offsets[i]));
      end
      for (int i = 0; i < 6; i++) begin
        dispatch(spec_of(
                 $urandom_range(
                     0, 1
                 ),
                 512 * $urandom_range(
                     1, 70
                 ),
                 4 * $urandom_range(
                     0, 1023
                 ),
                 $urandom_range(
                     0, 3)
                 ));
      end
      wait_all_done(400000);
    end
    check_and_retire("unaligned");
  endtask

  // Largest transfers: 1 MB spans 256 chunks and, with an offset, 257 pages.
  task automatic scenario_mdts();
    dispatch(spec_of(1'b1, MDTS_BYTES, 12'hFFC));
    dispatch(spec_of(1'b0, MDTS_BYTES, 12'hFFC, 5));
    dispatch(spec_of(1'b0, MDTS_BYTES, 12'h000, 6));
    wait_all_done(600000);
    check_and_retire("mdts");
  endtask

  // A PRP1 offset that is not beat aligned puts every chunk boundary inside a host beat.
  task automatic scenario_chunk_in_beat();
    dispatch(spec_of(1'b1, 16384, 12'h014));
    dispatch(spec_of(1'b1, 12288, 12'hFE4));
    dispatch(spec_of(1'b0, 16384, 12'h014));
    wait_all_done(200000);
    check_and_retire("chunk_in_beat");
  endtask

  task automatic scenario_outstanding();
    read_latency_min = 600;
    read_latency_max = 600;
    rd_ready_pct = 100;
    max_outstanding_reads = 0;
    for (int i = 0; i < 4; i++) dispatch(spec_of(1'b0, 65536, 12'h100 * i));
    wait_all_done(400000);
    check_and_retire("reads_64");
    if (max_outstanding_reads != NUM_DATA_READ_TAGS) begin
      fail($sformatf("at most %0d reads outstanding", max_outstanding_reads));
    end
    $display("MEASURE dm_max_outstanding_reads %0d", max_outstanding_reads);
    read_latency_min = 20;
    read_latency_max = 300;
    rd_ready_pct = 80;
  endtask

  task automatic scenario_errors();
    cmd_spec_t s;
    s = spec_of(1'b0, 20480, 12'h100);
    s.read_err_page = 2;
    dispatch(s);
    s = spec_of(1'b0, 8192, 0);
    s.read_err_page = 0;
    dispatch(s);
    s = spec_of(1'b1, 20480, 12'h040);
    s.prp_err_index = 2;
    s.prp_err_status = PRP_XFER_ERROR;
    dispatch(s);
    s = spec_of(1'b1, 16384, 0);
    s.prp_err_index = 1;
    s.prp_err_status = PRP_INVALID_OFFS;
    dispatch(s);
    s = spec_of(1'b0, 16384, 12'h300);
    s.prp_err_index = 3;
    s.prp_err_status = PRP_XFER_ERROR;
    dispatch(s);
    dispatch(spec_of(1'b1, 8192, 12'h020));
    dispatch(spec_of(1'b0, 8192, 12'h020));
    wait_all_done(300000);
    check_and_retire("errors");
  endtask

  task automatic scenario_cancel();
    cmd_spec_t s;
    s = spec_of(1'b1, 32768, 12'h100);
    s.cancel_after_chunk = 2;
    dispatch(s);
    s = spec_of(1'b1, 16384, 0);
    s.cancel_after_chunk = 0;
    dispatch(s);
    s = spec_of(1'b0, 65536, 12'h080);
    s.cancel_after_chunk = 600;
    dispatch(s);
    s = spec_of(1'b0, 8192, 0);
    s.cancel_after_chunk = 1;
    dispatch(s);
    dispatch(spec_of(1'b1, 8192, 12'h100));
    dispatch(spec_of(1'b0, 8192, 12'h100));
    wait_all_done(300000);
    check_and_retire("cancel");
  endtask

  task automatic scenario_sixteen_writes();
    for (int i = 0; i < 16; i++) dispatch(spec_of(1'b0, 8192, 12'h100, i % 4));
    wait_all_done(300000);
    check_and_retire("sixteen_unaligned_writes");
  endtask

  // Unaligned Writes of 40 to 60 KB in separate groups are under way when the write slot limit
  // falls from 16 to 2 (six groups), or to 4 (five groups). Every Write must still complete.
  task automatic scenario_limit_lowered();
    int unsigned lowered[2] = '{2, 4};
    int unsigned tenants[2] = '{6, 5};
    for (int round = 0; round < 2; round++) begin
      for (int g = 0; g < int'(tenants[round]); g++) begin
        dispatch(spec_of(1'b0, 512 * $urandom_range(80, 120), 12'h100, g));
      end
      repeat ($urandom_range(200, 1500)) @(posedge clk);
      mbx_buf_wr_limit = (SLOT_W + 1)'(lowered[round]);
      wait_all_done(400000);
      check_and_retire($sformatf("write_limit_lowered_to_%0d", lowered[round]));
      mbx_buf_wr_limit = (SLOT_W + 1)'(16);
    end
  endtask

  // DROPPED TASK CHUNK BEHIND QUEUED WRITE JOBS
  // A device-to-host task whose PRP lookup fails is dropped, and its done leaves while the
  // write jobs of a Read ahead of it still wait for W. Firmware frees the slot as soon as it
  // sees the done, so the data path must not return that slot later.
  task automatic scenario_task_drop_free();
    cmd_spec_t s;
    int tag;
    slot_t slot;
    int unsigned jobs_ahead;
    nvme_status_t expect_status;
    mbx_buf_fw_limit = (SLOT_W + 1)'(4);
    for (int round = 0; round < 4; round++) begin
      tag = alloc_tag();
      task_command(tag, 1'b1, 8192, 12'h040 * round);
      fw_alloc(slot);
      cmds[tag].prp_err_index = 0;
      cmds[tag].prp_err_status = (round % 2 == 0) ? PRP_XFER_ERROR : PRP_INVALID_OFFS;
      expect_status = STATUS_SUCCESS;
      expect_status.sc = (round % 2 == 0) ? SC_DATA_XFER_ERROR : SC_INVALID_PRP_OFFSET;

      // Three 512-byte writes leave one job entry for the dropped chunk.
      beat_hold = 1'b1;
      s = spec_of(1'b1, 1536, 12'h000);
      dispatch(s);
      while (writes.size() < 3) @(posedge clk);
      post_task(tag, 0, 4096, slot);
      while (!cmds[tag].done) @(posedge clk);
      jobs_ahead = dut.u_to_host.job_count;
      fw_free(slot);
      repeat (20) @(posedge clk);
      beat_hold = 1'b0;
      wait_all_done(100000);
      check_task(tag, expect_status, "task_drop_free");
      retire_task_command(tag);
      check_and_retire("task_drop_free");
      $display("task_drop_free: round %0d, %0d write jobs queued at the task done", round,
               jobs_ahead);
      if (jobs_ahead < 2) fail("task_drop_free: the dropped task chunk did not queue behind jobs");
    end
    mbx_buf_fw_limit = '0;
  endtask

  // FTL ERROR COMPLETION RIGHT BEHIND A WRITE POST
  // The FTL completes a six-chunk Write with an error 0 to 3 cycles after it takes the post of
  // chunk k, and the cancel follows two cycles after the handshake, as okn_cpl sends it. No post
  // of the tag may be offered after the handshake cycle. A post that was already waiting in that
  // cycle may still be taken.
  int cpl_err_tag = -1;
  int cpl_err_chunk = 0;
  int unsigned cpl_err_delay = 0;
  bit cpl_err_post_waits = 1'b0;
  longint unsigned cpl_err_cycle = 0;
  bit cpl_err_sent = 1'b0;
  int unsigned posts_held_over = 0;

  always @(posedge clk) begin
    if (rst_n && nvme_ftl_wr_post_valid && (int'(nvme_ftl_wr_post.tag) == cpl_err_tag) &&
        cpl_err_sent && (cycle > cpl_err_cycle)) begin
      if (!post_waiting) begin
        fail($sformatf(
             "tag %0d chunk %0d offered %0d cycles after its error completion",
             cpl_err_tag,
             nvme_ftl_wr_post.chunk,
             cycle - cpl_err_cycle
             ));
      end else if (ftl_nvme_wr_post_ready) begin
        posts_held_over++;
      end
    end
  end

  // The post of chunk k is seen at the falling edge before the FTL takes it, so a delay of 0
  // puts both handshakes in one cycle.
  initial begin
    forever begin
      @(negedge clk);
      if (rst_n && cpl_err_tag >= 0 && !cpl_err_sent && !wr_post_hold && nvme_ftl_wr_post_valid &&
          (int'(nvme_ftl_wr_post.tag) == cpl_err_tag) &&
          (int'(nvme_ftl_wr_post.chunk) == cpl_err_chunk)) begin
        if (cpl_err_post_waits) begin
          fork
            begin
              @(posedge clk);
              wr_post_ready_pct = 0;
              repeat (5) @(negedge clk);
              wr_post_ready_pct = 100;
            end
          join_none
        end
        repeat (cpl_err_delay) @(negedge clk);
        ftl_nvme_cpl_valid = 1'b1;
        ftl_nvme_cpl_tag   = cmd_tag_t'(cpl_err_tag);
        do @(posedge clk); while (!nvme_ftl_cpl_ready);
        cpl_err_cycle = cycle;
        cpl_err_sent  = 1'b1;
        @(negedge clk);
        ftl_nvme_cpl_valid = 1'b0;
        @(negedge clk);
        cmds[cpl_err_tag].cancelled = 1'b1;
        cpl_dm_cancel_valid = 1'b1;
        cpl_dm_cancel = cmd_tag_t'(cpl_err_tag);
        @(negedge clk);
        cpl_dm_cancel_valid = 1'b0;
      end
    end
  end

  task automatic scenario_cpl_after_post();
    cmd_spec_t s;
    int unsigned rounds = 0;
    read_latency_min  = 20;
    read_latency_max  = 40;
    wr_post_ready_pct = 100;
    for (int k = 1; k <= 4; k++) begin
      for (int unsigned d = 0; d <= 3; d++) begin
        for (int waits = 0; waits < 2; waits++) begin
          s = spec_of(1'b0, 24576, (waits == 0) ? 12'h000 : 12'h100, k);
          cpl_err_chunk = k;
          cpl_err_delay = d;
          cpl_err_post_waits = waits == 1;
          cpl_err_sent = 1'b0;
          wr_post_hold = 1'b1;
          cpl_err_tag = s.tag;
          dispatch(s);
          repeat (1500) @(posedge clk);
          @(negedge clk);
          wr_post_hold = 1'b0;
          wait_all_done(100000);
          if (!cpl_err_sent) fail($sformatf("no error completion after chunk %0d", k));
          cpl_err_tag = -1;
          check_and_retire("cpl_after_post");
          rounds++;
        end
      end
    end
    $display("cpl_after_post: %0d Writes, %0d posts taken after they waited through the completion",
             rounds, posts_held_over);
    if (posts_held_over == 0) fail("cpl_after_post: no post waited through its completion");
    read_latency_min  = 20;
    read_latency_max  = 300;
    wr_post_ready_pct = 70;
  endtask

  // Tenant 1 queues eight 256 KB Writes, then tenant 2 sends one 4 KB Write. Its chunk must
  // be posted after at most a few chunks of tenant 1.
  task automatic scenario_fairness();
    int small_tag;
    int unsigned big_posted_before;
    int unsigned big_posted_after;
    int big_tags[$];
    cmd_spec_t s;
    for (int i = 0; i < 8; i++) begin
      s = spec_of(1'b0, 262144, 0, 1);
      big_tags.push_back(s.tag);
      dispatch(s);
    end
    repeat (3000) @(posedge clk);
    s = spec_of(1'b0, 4096, 0, 2);
    small_tag = s.tag;
    big_posted_before = 0;
    foreach (big_tags[i]) big_posted_before += cmds[big_tags[i]].chunks_posted;
    turns_watch_tag = small_tag;
    big_turns = 0;
    small_started = 1'b0;
    dispatch(s);
    while (!cmds[small_tag].done && cycle < WATCHDOG_CYCLES) @(posedge clk);
    $display("MEASURE dm_fairness_turns_ahead %0d", big_turns);
    if (big_turns > 2) fail($sformatf("4 KB Write waited %0d turns of another tenant", big_turns));
    big_posted_after = 0;
    foreach (big_tags[i]) big_posted_after += cmds[big_tags[i]].chunks_posted;
    $display("MEASURE dm_fairness_chunks_ahead %0d", big_posted_after - big_posted_before);
    // Chunks already reading when the small Write arrived (up to the write slot limit) may
    // finish first; beyond them, tenant 1 gets one turn per turn of tenant 2.
    if (big_posted_after - big_posted_before > 16 + 2) begin
      fail(
          $sformatf(
          "4 KB Write waited for %0d chunks of another tenant", big_posted_after - big_posted_before
          ));
    end
    wait_all_done(2000000);
    check_and_retire("fairness");
  endtask

  // FIRMWARE TASKS
  bit win_lock = 1'b0;
  bit alloc_lock = 1'b0;
  bit post_lock = 1'b0;

  typedef struct {
    int unsigned offset;
    int unsigned len;
    int prp_err_index;
    prp_status_e prp_err_status;
    int read_err_page;
  } task_spec_t;

  function automatic task_spec_t task_of(input int unsigned offset, input int unsigned len);
    task_spec_t t;
    t.offset = offset;
    t.len = len;
    t.prp_err_index = -1;
    t.prp_err_status = PRP_OK;
    t.read_err_page = -1;
    return t;
  endfunction

  // One forwarded command: a slot of its own, its tasks one after another, then the slot back.
  task automatic run_task_command(input bit to_host, input int unsigned xfer_len,
                                  input int unsigned offset, input task_spec_t tasks[$],
                                  input string scenario);
    int tag;
    slot_t slot;
    tag = alloc_tag();
    task_command(tag, to_host, xfer_len, offset);
    while (alloc_lock) @(negedge clk);
    alloc_lock = 1'b1;
    fw_alloc(slot);
    alloc_lock = 1'b0;
    foreach (tasks[i]) begin
      nvme_status_t expect_status;
      expect_status = STATUS_SUCCESS;
      cmds[tag].prp_err_index = tasks[i].prp_err_index;
      cmds[tag].prp_err_status = tasks[i].prp_err_status;
      cmds[tag].read_err_page = tasks[i].read_err_page;
      if (tasks[i].prp_err_index >= 0) begin
        expect_status.sc = (tasks[i].prp_err_status == PRP_INVALID_OFFS) ? SC_INVALID_PRP_OFFSET :
            SC_DATA_XFER_ERROR;
      end else if (tasks[i].read_err_page >= 0) begin
        expect_status.sc = SC_DATA_XFER_ERROR;
      end
      while (post_lock || win_lock) @(negedge clk);
      post_lock = 1'b1;
      win_lock  = 1'b1;
      post_task(tag, tasks[i].offset, tasks[i].len, slot);
      win_lock  = 1'b0;
      post_lock = 1'b0;
      while (!cmds[tag].done) @(posedge clk);
      // let the last write beats reach the host model
      while (to_host && writes.size() != 0) @(posedge clk);
      while (win_lock) @(negedge clk);
      win_lock = 1'b1;
      check_task(tag, expect_status, scenario);
      win_lock = 1'b0;
    end
    // frees share the firmware port with the allocations of the other commands
    while (alloc_lock) @(negedge clk);
    alloc_lock = 1'b1;
    fw_free(slot);
    alloc_lock = 1'b0;
    retire_task_command(tag);
  endtask

  // Identify, Get Log Page through a list, a host-to-device vendor command, short and late
  // tasks of a 1 MB command, PRP and read errors, all beside fast-path traffic.
  task automatic scenario_tasks();
    task_spec_t t[$];
    task_spec_t e;
    mbx_buf_fw_limit = (SLOT_W + 1)'(4);
    start_mixed_traffic();
    fork
      begin
        t = '{task_of(0, 4096)};
        run_task_command(1'b1, 4096, 12'h100, t, "task_identify");
      end
      begin
        automatic task_spec_t l[$] = '{task_of(0, 4096), task_of(4096, 4096),
                                       task_of(8192, 4096), task_of(12288, 2048)};
        run_task_command(1'b1, 14336, 12'h040, l, "task_log_page");
      end
      begin
        automatic task_spec_t w[$] = '{task_of(0, 4096), task_of(4096, 4096)};
        run_task_command(1'b0, 8192, 12'h1FC, w, "task_to_device");
      end
      begin
        automatic task_spec_t m[$] = '{task_of(3 * 4096, 400), task_of(255 * 4096, 4096),
                                       task_of(7 * 4096, 4)};
        run_task_command(1'b0, MDTS_BYTES, 12'hFFC, m, "task_mdts_to_device");
      end
    join
    fork
      begin
        automatic task_spec_t l[$] = '{task_of(0, 4096), task_of(8192, 4096)};
        l[1].prp_err_index = 2;
        l[1].prp_err_status = PRP_XFER_ERROR;
        run_task_command(1'b1, 16384, 12'h000, l, "task_list_error");
      end
      begin
        automatic task_spec_t l[$] = '{task_of(4096, 1024)};
        l[0].prp_err_index = 1;
        l[0].prp_err_status = PRP_INVALID_OFFS;
        run_task_command(1'b0, 16384, 12'h200, l, "task_bad_entry");
      end
      begin
        automatic task_spec_t w[$] = '{task_of(4096, 4096), task_of(8192, 4096)};
        w[0].read_err_page = 2;
        run_task_command(1'b0, 16384, 12'h100, w, "task_read_error");
      end
      begin
        automatic task_spec_t m[$] = '{task_of(4096, 512), task_of(0, 4096)};
        run_task_command(1'b1, MDTS_BYTES, 12'hFFC, m, "task_mdts_to_host");
      end
    join
    wait_all_done(300000);
    check_and_retire("tasks_beside_traffic");
    $display("MEASURE dm_tasks_checked %0d bytes %0d", tasks_checked, task_bytes_checked);
    if (tasks_checked != 17) fail($sformatf("%0d tasks checked, expected 17", tasks_checked));
    if (u_buf.u_pool.fw_count_q != 0) fail("firmware slots held after the tasks");
    mbx_buf_fw_limit = '0;
  endtask

  // Turns given to other Writes between the watched Write's dispatch and its first chunk
  int turns_watch_tag = -1;
  int unsigned big_turns = 0;
  bit small_started = 1'b0;
  always @(posedge clk) begin
    if (rst_n && turns_watch_tag >= 0 && cmds[turns_watch_tag].live && !small_started &&
        dut.u_to_dev.create_valid && !dut.u_to_dev.dm_buf_alloc_cont) begin
      if (int'(dut.u_to_dev.turn_tag_q) == turns_watch_tag) small_started = 1'b1;
      else big_turns++;
    end
  end

  // TURNS AROUND HOST-TO-DEVICE TASKS
  // For each task taken and not yet served, the turns every group has had since. A task may see
  // one turn per group, and one more for each task that was waiting ahead of it. With
  // share_check set, a group with Writes queued sees at most one task turn between its own.
  int unsigned task_group_turns[int][NUM_GROUPS];
  int unsigned task_tasks_ahead[int];
  int unsigned task_turns_max = 0;
  int unsigned group_task_turns[NUM_GROUPS];
  bit group_served[NUM_GROUPS];
  bit share_check = 1'b0;

  always @(posedge clk) begin
    if (rst_n && dut.u_to_dev.pop_fire) begin
      int tag;
      tag = int'(dut.u_to_dev.pop_tag);
      if (cmds[tag].task_cmd) begin
        if (task_group_turns.exists(tag)) begin
          for (int g = 0; g < NUM_GROUPS; g++) begin
            if (task_group_turns[tag][g] > task_turns_max)
              task_turns_max = task_group_turns[tag][g];
            if (task_group_turns[tag][g] > 1 + task_tasks_ahead[tag]) begin
              fail($sformatf(
                   "task of tag %0d waited %0d turns of group %0d with %0d tasks ahead",
                   tag,
                   task_group_turns[tag][g],
                   g,
                   task_tasks_ahead[tag]
                   ));
            end
          end
          task_group_turns.delete(tag);
          task_tasks_ahead.delete(tag);
        end
        for (int g = 0; g < NUM_GROUPS; g++) group_task_turns[g]++;
      end else begin
        int g;
        g = int'(cmds[tag].group);
        if (int'(dut.u_to_dev.pop_group) != g) begin
          fail($sformatf(
               "turn of tag %0d in group %0d, dispatched in group %0d",
               tag,
               dut.u_to_dev.pop_group,
               g
               ));
        end
        foreach (task_group_turns[t]) task_group_turns[t][g]++;
        if (share_check && group_served[g] && group_task_turns[g] > 1) begin
          fail($sformatf(
               "group %0d gave %0d turns to tasks between two of its own", g, group_task_turns[g]));
        end
        group_served[g] = 1'b1;
        group_task_turns[g] = 0;
      end
    end
    if (rst_n && mbx_dm_task_valid && dm_mbx_task_ready && mbx_dm_task.dir == DIR_TO_DEV) begin
      int tag;
      tag = int'(mbx_dm_task.tag);
      task_tasks_ahead[tag] = task_group_turns.size();
      for (int g = 0; g < NUM_GROUPS; g++) task_group_turns[tag][g] = 0;
    end
  end

  // A task beside a backlog of group 0, then tasks of three commands beside Writes of four
  // groups, group 63 among them.
  task automatic scenario_task_turns();
    task_spec_t t[$];
    mbx_buf_fw_limit = (SLOT_W + 1)'(4);
    for (int g = 0; g < NUM_GROUPS; g++) group_served[g] = 1'b0;
    share_check = 1'b1;
    for (int i = 0; i < 4; i++) dispatch(spec_of(1'b0, 131072, 0, 0));
    repeat (3000) @(posedge clk);
    task_turns_max = 0;
    t = '{task_of(0, 4096)};
    run_task_command(1'b0, 4096, 12'h100, t, "task_beside_group_0");
    $display("MEASURE dm_task_turns_ahead_group_0 %0d", task_turns_max);

    for (int i = 0; i < 2; i++) begin
      dispatch(spec_of(1'b0, 65536, 12'h040, 5));
      dispatch(spec_of(1'b0, 65536, 0, 21));
      dispatch(spec_of(1'b0, 65536, 12'h200, 63));
    end
    repeat (2000) @(posedge clk);
    task_turns_max = 0;
    fork
      begin
        automatic task_spec_t w[$] = '{task_of(0, 4096), task_of(4096, 4096)};
        run_task_command(1'b0, 8192, 12'h000, w, "tasks_beside_groups_a");
      end
      begin
        automatic task_spec_t w[$] = '{task_of(0, 4096), task_of(4096, 2048)};
        run_task_command(1'b0, 6144, 12'h1FC, w, "tasks_beside_groups_b");
      end
      begin
        automatic task_spec_t w[$] = '{task_of(8192, 4096), task_of(0, 512)};
        run_task_command(1'b0, 16384, 12'h880, w, "tasks_beside_groups_c");
      end
    join
    $display("MEASURE dm_task_turns_ahead_groups %0d", task_turns_max);
    wait_all_done(2000000);
    share_check = 1'b0;
    check_and_retire("task_turns");
    if (u_buf.u_pool.fw_count_q != 0) fail("firmware slots held after the task turns");
    mbx_buf_fw_limit = '0;
  endtask

  // DISPATCH AND THE EVENTS RIGHT AFTER IT
  // A tag's state is written a cycle after its dispatch, so each event that reads it is made
  // as early as its port allows.
  task automatic cancel_at(input int tag, input int unsigned cycles);
    repeat (cycles - 1) @(negedge clk);
    while (cpl_dm_cancel_valid) @(negedge clk);
    cpl_dm_cancel_valid = 1'b1;
    cpl_dm_cancel = cmd_tag_t'(tag);
    cmds[tag].cancelled = 1'b1;
    @(negedge clk);
    cpl_dm_cancel_valid = 1'b0;
  endtask

  // Cases of the scenario seen at the ports, counted so that a timing slip cannot hide one
  int unsigned seen_post_next = 0;
  int unsigned seen_enq_next = 0;
  int unsigned seen_task_next = 0;
  int unsigned seen_dispatch_after_task = 0;
  int unsigned seen_cancel_load = 0;
  int unsigned seen_cancel_out = 0;
  bit dispatch_prev = 1'b0;
  bit task_prev = 1'b0;
  cmd_tag_t dispatch_prev_tag = '0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dispatch_prev && ftl_nvme_rd_post_valid && nvme_ftl_rd_post_ready &&
          ftl_nvme_rd_post.tag == dispatch_prev_tag)
        seen_post_next++;
      if (dispatch_prev && parse_dm_write_valid && dm_parse_write_ready &&
          parse_dm_write == dispatch_prev_tag)
        seen_enq_next++;
      if (dispatch_prev && dut.task_go) seen_task_next++;
      if (task_prev && parse_all_xfer_valid) seen_dispatch_after_task++;
      if (cpl_dm_cancel_valid && dut.done_load && dut.done_load_tag == cpl_dm_cancel)
        seen_cancel_load++;
      if (cpl_dm_cancel_valid && dm_cpl_done_valid && dm_cpl_done.tag == cpl_dm_cancel)
        seen_cancel_out++;
      dispatch_prev <= parse_all_xfer_valid;
      dispatch_prev_tag <= parse_all_xfer.tag;
      task_prev <= mbx_dm_task_valid && dm_mbx_task_ready;
    end
  end

  task automatic scenario_dispatch_next();
    cmd_spec_t s;
    int tag;
    slot_t slot;
    task_spec_t t[$];

    // Writes enqueued in the cycle after dispatch, on tags last used in another group
    for (int i = 0; i < 6; i++) begin
      s   = spec_of(1'b0, 8192, 12'h040, 3 + i);
      tag = s.tag;
      dispatch(s);
      wait_all_done(100000);
      check_and_retire("dispatch_next_write_before");
      s.group  = group_t'(40 + i);
      s.offset = 12'h100 * i;
      dispatch(s, 1'b1);
      wait_all_done(100000);
      check_and_retire("dispatch_next_write");
    end

    // One-chunk Reads posted in the cycle after dispatch, some cancelled three cycles after it
    ftl_on = 1'b0;
    while (ftl_busy) @(posedge clk);
    for (int i = 0; i < 6; i++) begin
      s = spec_of(1'b1, 512 + 700 * i, 12'h020 * i, i);
      if (i % 2 == 1) begin
        fork
          dispatch(s, 1'b1);
          begin
            automatic int c = s.tag;
            while (!parse_all_xfer_valid) @(posedge clk);
            @(negedge clk);
            cancel_at(c, 3);
          end
        join
      end else begin
        dispatch(s, 1'b1);
      end
      wait_all_done(100000);
      check_and_retire("dispatch_next_read");
    end
    ftl_on = 1'b1;

    // Writes cancelled three cycles after dispatch
    for (int i = 0; i < 3; i++) begin
      s = spec_of(1'b0, 16384, 12'h100, 7);
      fork
        dispatch(s);
        begin
          automatic int c = s.tag;
          while (!parse_all_xfer_valid) @(posedge clk);
          @(negedge clk);
          cancel_at(c, 3);
        end
      join
      wait_all_done(100000);
      check_and_retire("dispatch_cancel_write");
    end

    // A cancel in the cycle a Read's done is loaded, and in the cycle it is sent
    for (int i = 0; i < 2; i++) begin
      s = spec_of(1'b1, 4096, 12'h000, 2);
      dispatch(s);
      fork
        begin
          automatic int c = s.tag;
          @(negedge clk);
          if (i == 0) while (!(dut.done_load && int'(dut.done_load_tag) == c)) @(negedge clk);
          else while (!(dm_cpl_done_valid && int'(dm_cpl_done.tag) == c)) @(negedge clk);
          cpl_dm_cancel_valid = 1'b1;
          cpl_dm_cancel = cmd_tag_t'(c);
          cmds[c].cancelled = 1'b1;
          @(negedge clk);
          cpl_dm_cancel_valid = 1'b0;
        end
      join
      wait_all_done(100000);
      check_and_retire("cancel_meets_done");
    end

    // A cancel on a reused tag whose earlier done was the last one loaded
    ftl_on = 1'b0;
    while (ftl_busy) @(posedge clk);
    tag = s.tag;
    s = spec_of(1'b1, 8192, 12'h040, 2);
    s.tag = tag;
    fork
      dispatch(s);
      begin
        while (!parse_all_xfer_valid) @(posedge clk);
        @(negedge clk);
        cancel_at(tag, 3);
      end
    join
    read_queue.delete();
    wait_all_done(100000);
    check_and_retire("cancel_reused_tag");
    ftl_on = 1'b1;

    // A task dispatched in the cycle after a fast-path dispatch, and a dispatch in the cycle after a
    // task, in both directions
    mbx_buf_fw_limit = (SLOT_W + 1)'(4);
    for (int i = 0; i < 4; i++) begin
      tag = alloc_tag();
      task_command(tag, i >= 2, 8192, 12'h0C0);
      fw_alloc(slot);
      s = spec_of(i % 2 == 0, 8192, 12'h040, 9);
      if (i < 2) begin
        fork
          dispatch(s);
          post_task(tag, 4096, 4096, slot);
        join
      end else begin
        fork
          post_task(tag, 4096, 4096, slot);
          begin
            do @(posedge clk); while (!(mbx_dm_task_valid && dm_mbx_task_ready));
            dispatch(s);
          end
        join
      end
      while (!cmds[tag].done) @(posedge clk);
      while (writes.size() != 0) @(posedge clk);
      check_task(tag, STATUS_SUCCESS, "task_next_to_dispatch");
      fw_free(slot);
      retire_task_command(tag);
      wait_all_done(100000);
      check_and_retire("dispatch_next_to_task");
    end
    mbx_buf_fw_limit = '0;
    $display("MEASURE dm_dispatch_next_cases post %0d enqueue %0d task %0d dispatch %0d cancel %0d %0d",
             seen_post_next, seen_enq_next, seen_task_next, seen_dispatch_after_task,
             seen_cancel_load, seen_cancel_out);
    if (seen_post_next < 6 || seen_enq_next < 6 || seen_task_next < 2 ||
        seen_dispatch_after_task < 2 || seen_cancel_load < 1 || seen_cancel_out < 1) begin
      fail("dispatch_next: a case was not reached in the cycle it needs");
    end
  endtask

  // ERROR ORDER
  // Two error reports of one Write in consecutive cycles, a read error and then an Invalid PRP
  // Offset, are forced onto the report nets before any real read returns. The first must decide
  // the status. The page named for read errors lies past the transfer, so the host injects none.
  task automatic scenario_error_order();
    cmd_spec_t s;
    for (int i = 0; i < 2; i++) begin
      s = spec_of(1'b0, 8192, 12'h100, 4);
      s.read_err_page = MAX_PAGES;
      dispatch(s);
      repeat (2) @(negedge clk);
      if (i == 0) begin
        force dut.dev_err_read_valid = 1'b1;
        force dut.dev_err_read_tag = cmd_tag_t'(s.tag);
        @(negedge clk);
        release dut.dev_err_read_valid;
        release dut.dev_err_read_tag;
        force dut.dev_err_prp_valid = 1'b1;
        force dut.dev_err_prp_tag = cmd_tag_t'(s.tag);
        force dut.dev_err_prp_offs = 1'b1;
        @(negedge clk);
        release dut.dev_err_prp_valid;
        release dut.dev_err_prp_tag;
        release dut.dev_err_prp_offs;
      end else begin
        force dut.dev_err_prp_valid = 1'b1;
        force dut.dev_err_prp_tag = cmd_tag_t'(s.tag);
        force dut.dev_err_prp_offs = 1'b0;
        @(negedge clk);
        release dut.dev_err_prp_valid;
        release dut.dev_err_prp_tag;
        release dut.dev_err_prp_offs;
        force dut.dev_err_prp_valid = 1'b1;
        force dut.dev_err_prp_tag = cmd_tag_t'(s.tag);
        force dut.dev_err_prp_offs = 1'b1;
        @(negedge clk);
        release dut.dev_err_prp_valid;
        release dut.dev_err_prp_tag;
        release dut.dev_err_prp_offs;
      end
      wait_all_done(100000);
      check_and_retire("error_order");
    end
  endtask

  // Drops every request the host, PRP and FTL models hold, as a controller reset makes them.
  task automatic forget_all();
    reads.delete();
    writes.delete();
    rsp_shown = 1'b0;
    prp_queue.delete();
    media_rdata_q.delete();
    grants.delete();
    wr_posts.delete();
    read_queue.delete();
    write_queue.delete();
    ftl_active.delete();
    outstanding_reads = 0;
    for (int t = 0; t < NUM_DATA_READ_TAGS; t++) read_tag_busy[t] = 1'b0;
    for (int t = 0; t < NUM_CMD_TAGS; t++) begin
      if (cmds[t].live) begin
        for (int i = 0; i < int'(cmds[t].pages); i++) begin
          for (int unsigned b = 0; b < PAGE_BYTES; b++) begin
            longint unsigned a;
            a = (cmds[t].page[i] << PAGE_SHIFT) + b;
            if (host_mem.exists(a)) host_mem.delete(a);
          end
          page_owner.delete(cmds[t].page[i]);
        end
      end
      cmds[t].live = 1'b0;
      cmds[t].task_cmd = 1'b0;
      prp_last_index[t] = 0;
    end
    live_count   = 0;
    pending_done = 0;
  endtask

  task automatic start_mixed_traffic();
    dispatch(spec_of(1'b1, 32768, 12'h100));
    dispatch(spec_of(1'b0, 32768, 12'h140, 1));
    dispatch(spec_of(1'b1, 16384, 12'h000));
    dispatch(spec_of(1'b0, 65536, 12'h000, 2));
  endtask

  // Controller reset drain: the FTL is aborted, the ports stop taking requests, every owed W
  // beat and every R beat (discarded) still moves, then the clear pulse.
  task automatic scenario_quiesce();
    start_mixed_traffic();
    repeat (1500) @(posedge clk);
    ftl_on = 1'b0;
    while (ftl_busy) @(posedge clk);
    @(negedge clk) ctrl_all_quiesce = 1'b1;
    repeat (2000) @(posedge clk);
    if (reads.size() != 0 || writes.size() != 0) begin
      fail($sformatf("drain left %0d reads and %0d writes", reads.size(), writes.size()));
    end
    @(negedge clk);
    ctrl_all_clear = 1'b1;
    forget_all();
    @(negedge clk);
    ctrl_all_clear   = 1'b0;
    ctrl_all_quiesce = 1'b0;
    if (u_buf.u_pool.wr_count_q != 0 || u_buf.u_pool.ftl_count_q != 0)
      fail("slots held after clear");
    ftl_on = 1'b1;
    scenario_basic();
    check_and_retire("quiesce_and_clear");
  endtask

  // rst_n in mid-traffic, and new commands as soon as it ends.
  task automatic scenario_reset();
    start_mixed_traffic();
    repeat (2500) @(posedge clk);
    ftl_on = 1'b0;
    while (ftl_busy) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    forget_all();
    repeat (3) @(negedge clk);
    rst_n  = 1'b1;
    ftl_on = 1'b1;
    dispatch(spec_of(1'b0, 8192, 12'h040));
    dispatch(spec_of(1'b1, 8192, 12'h040));
    wait_all_done(100000);
    check_and_retire("reset_in_traffic");
  endtask

  // Sustained 128 KB streams at a fixed 1,150-cycle read latency.
  task automatic scenario_throughput(input bit is_read, input int unsigned offset);
    longint unsigned start;
    longint unsigned bytes;
    real rate;
    read_latency_min = 1150;
    read_latency_max = 1150;
    rd_ready_pct = 100;
    wr_ready_pct = 100;
    wr_post_ready_pct = 100;
    ftl_skip_check = !is_read;
    rsp_idle_pct = 0;
    rsp_in_order = 1'b1;
    first_rbeat_cycle = 0;
    first_beat_cycle = 0;
    bytes = 0;
    start = cycle;
    for (int i = 0; i < 8; i++) begin
      dispatch(spec_of(is_read, 131072, offset, i % 4));
      bytes += 131072;
    end
    wait_all_done(1000000);
    // Sustained rate, from the first data beat to the last, so the first read's latency is
    // not charged to the stream.
    if (is_read) begin
      rate = real'(bytes) / real'(last_beat_cycle - first_beat_cycle + 1);
    end else begin
      rate = real'(bytes) / real'(last_rbeat_cycle - first_rbeat_cycle + 1);
    end
    $display("MEASURE dm_%0s_bytes_per_cycle_offset_%0h %0.2f", is_read ? "read" : "write", offset,
             rate);
    if (rate < 27.4)
      fail($sformatf(
           "%0s stream at offset %0h moved %0.2f bytes per cycle",
           is_read ? "Read" : "Write",
           offset,
           rate
           ));
    ftl_skip_check = 1'b0;
    rsp_idle_pct   = 12;
    rsp_in_order   = 1'b0;
    check_and_retire(is_read ? "read_stream" : "write_stream");
    read_latency_min = 20;
    read_latency_max = 300;
    rd_ready_pct = 80;
    wr_ready_pct = 80;
    wr_post_ready_pct = 70;
  endtask

  // SEQUENCE
  initial begin
    string only;
    if (!$value$plusargs("scenario=%s", only)) only = "";
    for (int t = 0; t < NUM_CMD_TAGS; t++) begin
      cmds[t].live = 1'b0;
      cmds[t].task_cmd = 1'b0;
      prp_last_index[t] = 0;
    end
    for (int t = 0; t < NUM_DATA_READ_TAGS; t++) read_tag_busy[t] = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    repeat (5) @(posedge clk);
    ftl_on = 1'b1;

    if (only == "" || only == "basic") scenario_basic();
    if (only == "" || only == "unaligned") scenario_unaligned();
    if (only == "" || only == "chunk_in_beat") scenario_chunk_in_beat();
    if (only == "" || only == "errors") scenario_errors();
    if (only == "" || only == "mdts") scenario_mdts();
    if (only == "" || only == "cancel") scenario_cancel();
    if (only == "" || only == "sixteen") scenario_sixteen_writes();
    if (only == "" || only == "outstanding") scenario_outstanding();
    if (only == "" || only == "fairness") scenario_fairness();
    if (only == "" || only == "limit_lowered") scenario_limit_lowered();
    if (only == "" || only == "quiesce") scenario_quiesce();
    if (only == "" || only == "reset") scenario_reset();
    if (only == "" || only == "tasks") scenario_tasks();
    if (only == "" || only == "task_turns") scenario_task_turns();
    if (only == "" || only == "dispatch_next") scenario_dispatch_next();
    if (only == "" || only == "error_order") scenario_error_order();
    if (only == "" || only == "cpl_after_post") scenario_cpl_after_post();
    if (only == "" || only == "task_drop_free") scenario_task_drop_free();
    if (only == "wstream") scenario_throughput(1'b0, 12'h140);
    if (only == "" || only == "throughput") begin
      scenario_throughput(1'b1, 12'h000);
      scenario_throughput(1'b1, 12'h140);
      scenario_throughput(1'b0, 12'h000);
      scenario_throughput(1'b0, 12'h140);
    end

    if (errors == 0) $display("TEST PASS %s", test_name);
    else $display("TEST FAIL %s: %s", test_name, first_error);
    $finish;
  end

endmodule
