// Unit testbench of the staging buffer: random host and media traffic against a dword model, then the slot pool.
module tb_stage_buf;
  import okn_pkg::*;

  localparam int unsigned NUM_SLOTS = 32;
  localparam int unsigned SLOT_DWORDS = PAGE_BYTES / 4;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned TRAFFIC_CYCLES = 20000;
  localparam int unsigned POOL_CYCLES = 20000;
  localparam int unsigned HOST_READ_LATENCY = 3;
  localparam int unsigned MEET_CYCLES = 6000;
  localparam int unsigned MEET_SLOT = 9;
  localparam int unsigned MEET_ROW = 63;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic ctrl_all_clear = 1'b0;
  logic [SLOT_W:0] mbx_buf_wr_limit = (SLOT_W + 1)'(16);
  logic [SLOT_W:0] mbx_buf_ftl_limit = (SLOT_W + 1)'(16);
  logic [SLOT_W:0] mbx_buf_fw_limit = '0;

  logic dm_buf_req_valid = 1'b0;
  logic buf_dm_req_ready;
  buf_host_req_t dm_buf_req = '0;
  logic buf_dm_rdata_valid;
  buf_row_t buf_dm_rdata;
  logic dm_buf_alloc_valid = 1'b0;
  logic dm_buf_alloc_cont = 1'b0;
  logic buf_dm_alloc_ready;
  slot_t buf_dm_alloc_slot;
  logic dm_buf_free_valid = 1'b0;
  slot_t dm_buf_free = '0;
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

  okn_stage_buf #(
      .NUM_SLOTS(NUM_SLOTS)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctrl_all_clear        (ctrl_all_clear),
      .mbx_buf_wr_limit      (mbx_buf_wr_limit),
      .mbx_buf_ftl_limit     (mbx_buf_ftl_limit),
      .mbx_buf_fw_limit      (mbx_buf_fw_limit),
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

  always #5 clk = !clk;

  // VERDICT
  int unsigned errors = 0;
  longint unsigned cycle = 0;
  string first_error = "";

  task automatic fail(input string msg);
    if (errors == 0) first_error = msg;
    errors++;
    $display("ERROR @%0d: %s", cycle, msg);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAIL stage_buf: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // DWORD MODEL
  logic [31:0] model_mem[NUM_SLOTS*SLOT_DWORDS];
  bit model_known[NUM_SLOTS*SLOT_DWORDS];

  function automatic int unsigned host_index(buf_host_req_t req, int unsigned i);
    int unsigned dword_abs;
    dword_abs = int'(req.dword) + i;
    if (dword_abs >= SLOT_DWORDS)
      return int'(req.slot_next) * SLOT_DWORDS + dword_abs - SLOT_DWORDS;
    return int'(req.slot_first) * SLOT_DWORDS + dword_abs;
  endfunction

  // Expected read data in acceptance order, with the cycle it is due.
  typedef struct {
    longint unsigned due;
    buf_row_t data;
    logic [BUF_LANES-1:0] known;
  } expect_t;

  expect_t host_expect[$];
  expect_t media_expect[$];
  expect_t win_expect[$];
  int unsigned win_accepts = 0;
  int unsigned win_reads_checked = 0;
  int unsigned host_accepts = 0;
  int unsigned media_accepts = 0;
  int unsigned host_reads_checked = 0;
  int unsigned media_reads_checked = 0;

  // Accesses are applied to the model at the clock edge that accepts them, in acceptance order,
  // since the buffer makes them on the RAMs in that order. The unit's ports are not closed during
  // rst_n (the top closes them), but a write taken then never leaves the request register. A write
  // taken in the cycle before rst_n falls is still in that register when the reset clears it, so
  // its dwords become unknown.
  int unsigned last_write_idx[$];
  int unsigned last_win_write_idx[$];
  int unsigned lost_writes = 0;

  always @(negedge rst_n) begin
    if (last_write_idx.size() != 0 || last_win_write_idx.size() != 0) lost_writes++;
    foreach (last_write_idx[k]) model_known[last_write_idx[k]] = 1'b0;
    foreach (last_win_write_idx[k]) model_known[last_win_write_idx[k]] = 1'b0;
  end

  always @(posedge clk) begin
    last_write_idx.delete();
    if (rst_n && dm_buf_req_valid && buf_dm_req_ready) begin
      expect_t e;
      host_accepts++;
      if (dm_buf_req.write) begin
        for (int i = 0; i < BUF_LANES; i++) begin
          if (dm_buf_req.dword_en[i]) begin
            model_mem[host_index(dm_buf_req, i)]   = dm_buf_req.data[i*32+:32];
            model_known[host_index(dm_buf_req, i)] = 1'b1;
            last_write_idx.push_back(host_index(dm_buf_req, i));
          end
        end
      end else begin
        e.due = cycle + HOST_READ_LATENCY;
        for (int i = 0; i < BUF_LANES; i++) begin
          e.data[i*32+:32] = model_mem[host_index(dm_buf_req, i)];
          e.known[i] = model_known[host_index(dm_buf_req, i)];
        end
        host_expect.push_back(e);
      end
    end
    if (rst_n && ftl_buf_req_valid && buf_ftl_req_ready) begin
      expect_t e;
      int unsigned base;
      media_accepts++;
      base = int'(ftl_buf_req.slot) * SLOT_DWORDS + int'(ftl_buf_req.row) * BUF_LANES;
      if (dm_buf_req_valid && buf_dm_req_ready) fail("host and media accepted in one cycle");
      if (ftl_buf_req.write) begin
        for (int i = 0; i < BUF_LANES; i++) begin
          if (ftl_buf_req.dword_en[i]) begin
            model_mem[base+i]   = ftl_buf_req.data[i*32+:32];
            model_known[base+i] = 1'b1;
            last_write_idx.push_back(base + i);
          end
        end
      end else begin
        e.due = cycle + MEDIA_READ_LATENCY;
        for (int i = 0; i < BUF_LANES; i++) begin
          e.data[i*32+:32] = model_mem[base+i];
          e.known[i] = model_known[base+i];
        end
        media_expect.push_back(e);
      end
    end
  end

  always @(posedge clk) begin
    last_win_write_idx.delete();
    if (rst_n && mbx_buf_win_req_valid && buf_mbx_win_req_ready) begin
      expect_t e;
      int unsigned base;
      win_accepts++;
      base = int'(mbx_buf_win_req.slot) * SLOT_DWORDS + int'(mbx_buf_win_req.row) * BUF_LANES;
      if (dm_buf_req_valid && buf_dm_req_ready) fail("host and window accepted in one cycle");
      if (ftl_buf_req_valid && buf_ftl_req_ready) fail("FTL and window accepted in one cycle");
      if (mbx_buf_win_req.write) begin
        for (int i = 0; i < BUF_LANES; i++) begin
          if (mbx_buf_win_req.dword_en[i]) begin
            model_mem[base+i]   = mbx_buf_win_req.data[i*32+:32];
            model_known[base+i] = 1'b1;
            last_win_write_idx.push_back(base + i);
          end
        end
      end else begin
        e.due = cycle + MEDIA_READ_LATENCY;
        for (int i = 0; i < BUF_LANES; i++) begin
          e.data[i*32+:32] = model_mem[base+i];
          e.known[i] = model_known[base+i];
        end
        win_expect.push_back(e);
      end
    end
  end

  // READ DATA CHECKS
  always @(posedge clk) begin
    if (rst_n && buf_mbx_win_rdata_valid) begin
      if (win_expect.size() == 0) fail("window read data with no read outstanding");
      else begin
        expect_t e;
        e = win_expect.pop_front();
        if (e.due != cycle) fail($sformatf("window read data due %0d", e.due));
        for (int i = 0; i < BUF_LANES; i++) begin
          if (e.known[i] && buf_mbx_win_rdata[i*32+:32] !== e.data[i*32+:32]) begin
            fail($sformatf("window read dword %0d: %h, expected %h", i,
                           buf_mbx_win_rdata[i*32+:32], e.data[i*32+:32]));
          end
        end
        win_reads_checked++;
      end
    end
    if (rst_n && buf_dm_rdata_valid) begin
      if (host_expect.size() == 0) fail("host read data with no read outstanding");
      else begin
        expect_t e;
        e = host_expect.pop_front();
        if (e.due != cycle) fail($sformatf("host read data due %0d", e.due));
        for (int i = 0; i < BUF_LANES; i++) begin
          if (e.known[i] && buf_dm_rdata[i*32+:32] !== e.data[i*32+:32]) begin
            fail($sformatf(
                 "host read dword %0d: %h, expected %h", i, buf_dm_rdata[i*32+:32], e.data[i*32+:32]
                 ));
          end
        end
        host_reads_checked++;
      end
    end
    if (rst_n && buf_ftl_rdata_valid) begin
      if (media_expect.size() == 0) fail("media read data with no read outstanding");
      else begin
        expect_t e;
        e = media_expect.pop_front();
        if (e.due != cycle) fail($sformatf("media read data due %0d", e.due));
        for (int i = 0; i < BUF_LANES; i++) begin
          if (e.known[i] && buf_ftl_rdata[i*32+:32] !== e.data[i*32+:32]) begin
            fail($sformatf(
                 "media read dword %0d: %h, expected %h",
                 i,
                 buf_ftl_rdata[i*32+:32],
                 e.data[i*32+:32]
                 ));
          end
        end
        media_reads_checked++;
      end
    end
  end

  // MEETS ON ONE ROW
  // In the meet phase every port aims at row MEET_ROW of MEET_SLOT, and host windows also wrap
  // into it from the row before or out of it into row 0 of the next slot.
  bit meet_on = 1'b0;
  int unsigned meet_same[3] = '{0, 0, 0};
  int unsigned meet_write_read = 0;
  int unsigned meet_read_write = 0;
  int unsigned meet_wrap = 0;
  int unsigned clear_writes = 0;
  int unsigned prev_port = 3;
  bit prev_write = 1'b0;
  bit prev_wrap = 1'b0;
  int unsigned prev_idx[$];

  function automatic bit overlaps(input int unsigned a[$], input int unsigned b[$]);
    foreach (a[i]) foreach (b[j]) if (a[i] == b[j]) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    int unsigned port;
    bit write;
    bit wrap;
    int unsigned idx[$];
    port = 3;
    write = 1'b0;
    wrap = 1'b0;
    if (rst_n && ctrl_all_clear) begin
      if ((dm_buf_req_valid && buf_dm_req_ready && dm_buf_req.write)
          || (ftl_buf_req_valid && buf_ftl_req_ready && ftl_buf_req.write)
          || (mbx_buf_win_req_valid && buf_mbx_win_req_ready && mbx_buf_win_req.write)) begin
        clear_writes++;
      end
    end
    if (rst_n && meet_on) begin
      if (dm_buf_req_valid && ftl_buf_req_valid) meet_same[0]++;
      if (dm_buf_req_valid && mbx_buf_win_req_valid) meet_same[1]++;
      if (ftl_buf_req_valid && mbx_buf_win_req_valid) meet_same[2]++;
      if (dm_buf_req_valid && buf_dm_req_ready) begin
        port  = 0;
        write = dm_buf_req.write;
        wrap  = dm_buf_req.dword[3:0] != '0;
        for (int i = 0; i < BUF_LANES; i++) begin
          if (!write || dm_buf_req.dword_en[i]) idx.push_back(host_index(dm_buf_req, i));
        end
      end else if (ftl_buf_req_valid && buf_ftl_req_ready) begin
        port  = 1;
        write = ftl_buf_req.write;
        for (int i = 0; i < BUF_LANES; i++) begin
          if (!write || ftl_buf_req.dword_en[i]) begin
            idx.push_back(int'(ftl_buf_req.slot) * SLOT_DWORDS + int'(ftl_buf_req.row) * BUF_LANES + i);
          end
        end
      end else if (mbx_buf_win_req_valid && buf_mbx_win_req_ready) begin
        port  = 2;
        write = mbx_buf_win_req.write;
        for (int i = 0; i < BUF_LANES; i++) begin
          if (!write || mbx_buf_win_req.dword_en[i]) begin
            idx.push_back(int'(mbx_buf_win_req.slot) * SLOT_DWORDS + int'(mbx_buf_win_req.row) *
                          BUF_LANES + i);
          end
        end
      end
      if (port != 3 && prev_port != 3 && port != prev_port && overlaps(idx, prev_idx)) begin
        if (prev_write && !write) meet_write_read++;
        if (!prev_write && write) meet_read_write++;
        if ((port == 0 && wrap) || (prev_port == 0 && prev_wrap)) meet_wrap++;
      end
    end
    prev_port  = port;
    prev_write = write;
    prev_wrap  = wrap;
    prev_idx   = idx;
  end

  // RANDOM PAYLOADS
  function automatic buf_row_t random_row();
    buf_row_t row;
    for (int i = 0; i < BUF_LANES; i++) row[i*32+:32] = $urandom;
    return row;
  endfunction

  function automatic buf_host_req_t random_host_req(input bit allow_write);
    buf_host_req_t req;
    req.write = allow_write && $urandom_range(0, 1);
    req.slot_first = slot_t'($urandom_range(0, NUM_SLOTS - 1));
    req.slot_next = slot_t'($urandom_range(0, NUM_SLOTS - 1));
    req.dword = ($urandom_range(0, 3) == 0) ? slot_dword_t'(SLOT_DWORDS - $urandom_range(1, 15)) :
        slot_dword_t'($urandom_range(0, SLOT_DWORDS - 1));
    req.dword_en = ($urandom_range(0, 1) == 0) ? '1 : lane_mask_t'($urandom);
    req.data = random_row();
    if (meet_on) begin
      req.slot_first = slot_t'(MEET_SLOT);
      req.slot_next = slot_t'(MEET_SLOT + 1);
      case ($urandom_range(0, 2))
        0: req.dword = slot_dword_t'(MEET_ROW * BUF_LANES);
        1: req.dword = slot_dword_t'((MEET_ROW - 1) * BUF_LANES + $urandom_range(1, BUF_LANES - 1));
        default: req.dword = slot_dword_t'(MEET_ROW * BUF_LANES + $urandom_range(1, BUF_LANES - 1));
      endcase
    end
    return req;
  endfunction

  function automatic media_req_t random_media_req(input bit allow_write);
    media_req_t req;
    req.write = allow_write && $urandom_range(0, 1);
    req.slot = slot_t'($urandom_range(0, NUM_SLOTS - 1));
    req.row = row_t'($urandom);
    req.dword_en = ($urandom_range(0, 1) == 0) ? '1 : lane_mask_t'($urandom);
    req.data = random_row();
    if (meet_on) begin
      if ($urandom_range(0, 3) == 0) begin
        req.slot = slot_t'(MEET_SLOT + 1);
        req.row  = '0;
      end else begin
        req.slot = slot_t'(MEET_SLOT);
        req.row  = row_t'(MEET_ROW);
      end
    end
    return req;
  endfunction

  // HOST AND MEDIA DRIVERS
  // Each driver keeps its request stable until it is taken, as the ports require.
  int unsigned host_busy_pct = 50;
  int unsigned media_busy_pct = 50;
  bit traffic_on = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      dm_buf_req_valid <= 1'b0;
    end else if (!dm_buf_req_valid || buf_dm_req_ready) begin
      if (traffic_on && $urandom_range(1, 100) <= host_busy_pct) begin
        dm_buf_req_valid <= 1'b1;
        dm_buf_req <= random_host_req(1'b1);
      end else begin
        dm_buf_req_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ftl_buf_req_valid <= 1'b0;
    end else if (!ftl_buf_req_valid || buf_ftl_req_ready) begin
      if (traffic_on && $urandom_range(1, 100) <= media_busy_pct) begin
        ftl_buf_req_valid <= 1'b1;
        ftl_buf_req <= random_media_req(1'b1);
      end else begin
        ftl_buf_req_valid <= 1'b0;
      end
    end
  end

  // Firmware's window asks for one access at a time, like the mailbox.
  int unsigned win_busy_pct = 0;
  int unsigned media_before_share;
  int unsigned win_before_share;
  bit fw_pool_settle = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      mbx_buf_win_req_valid <= 1'b0;
    end else if (!mbx_buf_win_req_valid || buf_mbx_win_req_ready) begin
      if (traffic_on && $urandom_range(1, 100) <= win_busy_pct) begin
        mbx_buf_win_req_valid <= 1'b1;
        mbx_buf_win_req <= random_media_req(1'b1);
      end else begin
        mbx_buf_win_req_valid <= 1'b0;
      end
    end
  end

  // A waiting window access goes ahead of the FTL once the FTL has had eight accesses.
  int unsigned win_wait_ftl = 0;
  int unsigned win_wait_max = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (mbx_buf_win_req_valid && buf_mbx_win_req_ready) begin
        win_wait_ftl = 0;
      end else if (mbx_buf_win_req_valid && ftl_buf_req_valid && buf_ftl_req_ready) begin
        win_wait_ftl++;
        if (win_wait_ftl > win_wait_max) win_wait_max = win_wait_ftl;
        if (win_wait_ftl > 8) fail("window access waited through more than 8 FTL accesses");
      end
    end else begin
      win_wait_ftl = 0;
    end
  end

  // POOL MODEL
  typedef enum int {
    HELD_NONE,
    HELD_WRITE,
    HELD_FTL_GRANT,
    HELD_FTL,
    HELD_FW
  } held_e;

  held_e held[NUM_SLOTS];
  int unsigned model_wr_count = 0;
  int unsigned model_ftl_count = 0;
  int unsigned model_cont_limit = 2;
  int unsigned fw_asks_excess = 0;
  bit pool_on = 1'b0;
  bit writes_on = 1'b0;
  int unsigned allocs = 0;
  int unsigned grants = 0;
  int unsigned cont_allocs = 0;
  int unsigned fw_allocs = 0;
  int unsigned fw_refusals = 0;
  bit share_saved = 1'b1;
  bit pool_trace = $test$plusargs("pooltrace");
  int unsigned model_fw_count = 0;
  int unsigned ignored_returns = 0;

  // The pool registers returns and limits, so the model applies them a cycle after it sees them.
  int unsigned wr_limit_seen = 2;
  int unsigned ftl_limit_seen = 0;
  int unsigned fw_limit_seen = 0;
  bit returning[NUM_SLOTS];
  bit pend_release_valid = 1'b0;
  int unsigned pend_release_slot;
  bit pend_free_valid = 1'b0;
  int unsigned pend_free_slot;
  bit pend_fw_free_valid = 1'b0;
  int unsigned pend_fw_free_slot;

  function automatic int unsigned free_slots();
    int unsigned n = 0;
    for (int s = 0; s < NUM_SLOTS; s++) if (held[s] == HELD_NONE) n++;
    return n;
  endfunction

  function automatic int unsigned wr_limit_eff();
    return wr_limit_seen;
  endfunction

  // Slots that crossing reads may still take above a lowered write limit
  function automatic int unsigned wr_excess();
    return (model_cont_limit > wr_limit_eff()) ? model_cont_limit - wr_limit_eff() : 0;
  endfunction

  // The crossing limit takes the write limit in every cycle in which fewer slots than it are held.
  always @(posedge clk) begin
    automatic int unsigned count_before = model_wr_count;
    automatic int unsigned limit_before = wr_limit_eff();
    if (!rst_n) begin
      model_cont_limit = 2;
    end else begin
      pool_check();
      if (count_before < limit_before) model_cont_limit = limit_before;
    end
    if (!rst_n || ctrl_all_clear) begin
      pend_release_valid = 1'b0;
      pend_free_valid = 1'b0;
      pend_fw_free_valid = 1'b0;
      for (int s = 0; s < NUM_SLOTS; s++) returning[s] = 1'b0;
    end
    wr_limit_seen = (!rst_n) ? 2 : (mbx_buf_wr_limit < 2) ? 2 : int'(mbx_buf_wr_limit);
    ftl_limit_seen = (!rst_n) ? 0 : int'(mbx_buf_ftl_limit);
    fw_limit_seen = (!rst_n) ? 0 : int'(mbx_buf_fw_limit);
  end

  task automatic pool_check();
    if (pool_on) begin
      bit expect_ready;
      bit share_now;
      int unsigned free_now;
      free_now = free_slots() - (nvme_ftl_grant_valid ? 1 : 0);
      if (pool_trace) begin
        $display("@%0d pool: alloc %0b/%0b slot %0d cont %0b | fw %0b/%0b slot %0d | grant %0b/%0b slot %0d | rel %0b %0d | free %0b %0d | fwfree %0b %0d | free_now %0d",
                 cycle, dm_buf_alloc_valid, buf_dm_alloc_ready, buf_dm_alloc_slot, dm_buf_alloc_cont,
                 mbx_buf_fw_alloc_valid, buf_mbx_fw_alloc_ready, buf_mbx_fw_alloc_slot,
                 nvme_ftl_grant_valid, ftl_nvme_grant_ready, nvme_ftl_grant, ftl_nvme_release_valid,
                 ftl_nvme_release, dm_buf_free_valid, dm_buf_free, mbx_buf_fw_free_valid,
                 mbx_buf_fw_free, free_now);
      end
      // the FTL share test is a flop, so it sees the FTL count of the cycle before
      share_now = share_saved;
      begin
        int unsigned ftl_now;
        ftl_now = (nvme_ftl_grant_valid ? 1 : 0);
        for (int s = 0; s < NUM_SLOTS; s++) if (held[s] == HELD_FTL) ftl_now++;
        share_saved = ftl_now + fw_limit_seen + wr_excess() <= ftl_limit_seen;
      end
      if (dm_buf_alloc_cont) begin
        expect_ready = (free_now >= 1) && (model_wr_count < model_cont_limit);
      end else begin
        expect_ready = (free_now >= 2) && (model_wr_count + 1 < wr_limit_eff());
      end
      if (dm_buf_alloc_valid && buf_dm_alloc_ready !== expect_ready) begin
        fail($sformatf(
             "alloc ready %0b, model %0b (free %0d, writes %0d, cont %0b)",
             buf_dm_alloc_ready,
             expect_ready,
             free_now,
             model_wr_count,
             dm_buf_alloc_cont
             ));
      end
      if (mbx_buf_fw_alloc_valid) begin
        bit fw_expect;
        if (wr_excess() > 0) fw_asks_excess++;
        fw_expect = (model_fw_count < fw_limit_seen) && (free_now >= 1) && share_now &&
            (!(dm_buf_alloc_valid && buf_dm_alloc_ready) || free_now >= 2);
        if (buf_mbx_fw_alloc_ready !== fw_expect) begin
          fail($sformatf("firmware alloc ready %0b, model %0b (free %0d, held %0d)",
                         buf_mbx_fw_alloc_ready, fw_expect, free_now, model_fw_count));
        end
        if (buf_mbx_fw_alloc_ready) begin
          if (held[buf_mbx_fw_alloc_slot] != HELD_NONE) fail("firmware got a held slot");
          if (dm_buf_alloc_valid && buf_dm_alloc_ready && buf_mbx_fw_alloc_slot == buf_dm_alloc_slot)
            fail("firmware and data mover got one slot");
          held[buf_mbx_fw_alloc_slot] = HELD_FW;
          model_fw_count++;
          fw_allocs++;
        end else begin
          fw_refusals++;
        end
      end
      if (dm_buf_alloc_valid && buf_dm_alloc_ready) begin
        if (held[buf_dm_alloc_slot] != HELD_NONE) fail("allocated a held slot");
        held[buf_dm_alloc_slot] = HELD_WRITE;
        model_wr_count++;
        allocs++;
        if (dm_buf_alloc_cont) cont_allocs++;
      end
      if (nvme_ftl_grant_valid && ftl_nvme_grant_ready) begin
        if (held[nvme_ftl_grant] != HELD_FTL_GRANT && held[nvme_ftl_grant] != HELD_NONE) begin
          fail("granted a held slot");
        end
        held[nvme_ftl_grant] = HELD_FTL;
        grants++;
      end
      // Returns of a firmware slot by the data path are ignored, and the slot stays with firmware.
      if (pend_fw_free_valid) begin
        if (held[pend_fw_free_slot] != HELD_FW) fail("firmware free of a slot it does not hold");
        held[pend_fw_free_slot] = HELD_NONE;
        model_fw_count--;
      end
      if (pend_release_valid) begin
        if (held[pend_release_slot] == HELD_FW) begin
          ignored_returns++;
        end else begin
          if (held[pend_release_slot] != HELD_WRITE) fail("release of a slot not held for a write");
          held[pend_release_slot] = HELD_NONE;
          model_wr_count--;
        end
      end
      if (pend_free_valid) begin
        if (held[pend_free_slot] == HELD_FW) begin
          ignored_returns++;
        end else begin
          if (held[pend_free_slot] != HELD_FTL) fail("free of a slot not granted");
          held[pend_free_slot] = HELD_NONE;
          model_ftl_count--;
        end
      end
      for (int s = 0; s < NUM_SLOTS; s++) returning[s] = 1'b0;
      pend_release_valid = ftl_nvme_release_valid;
      pend_release_slot = ftl_nvme_release;
      pend_free_valid = dm_buf_free_valid;
      pend_free_slot = dm_buf_free;
      pend_fw_free_valid = mbx_buf_fw_free_valid;
      pend_fw_free_slot = mbx_buf_fw_free;
      if (ftl_nvme_release_valid) returning[ftl_nvme_release] = 1'b1;
      if (dm_buf_free_valid) returning[dm_buf_free] = 1'b1;
      if (mbx_buf_fw_free_valid) returning[mbx_buf_fw_free] = 1'b1;
    end
  endtask

  // Grants in the grant register count against the FTL limit before they are taken.
  int unsigned ftl_taken = 0;
  bit ftl_within_cap = 1'b1;
  always @(posedge clk) begin
    if (rst_n && pool_on) begin
      int unsigned pending;
      pending = 0;
      for (int s = 0; s < NUM_SLOTS; s++) if (held[s] == HELD_FTL) pending++;
      if (fw_pool_settle) begin
        ftl_within_cap = 1'b0;
        fw_pool_settle = 1'b0;
      end
      if (pending + (nvme_ftl_grant_valid ? 1 : 0) + fw_limit_seen + wr_excess()
          <= ftl_limit_seen) begin
        ftl_within_cap = 1'b1;
      end else if (ftl_within_cap) begin
        fail("FTL grants beyond the limit less the firmware reservation");
      end
    end
  end

  // POOL STIMULUS
  // Drives allocations, grants, releases and frees from the model state; no two returns of
  // one slot in one cycle.
  always @(negedge clk) begin
    if (writes_on) begin
      // driven by the write turn model below
    end else if (rst_n && pool_on) begin
      int unsigned pick;
      int unsigned release_pick;
      int unsigned free_pick;
      dm_buf_alloc_valid <= $urandom_range(0, 2) != 0;
      dm_buf_alloc_cont <= $urandom_range(0, 3) == 0;
      ftl_nvme_grant_ready <= $urandom_range(0, 1);
      ftl_nvme_release_valid <= 1'b0;
      dm_buf_free_valid <= 1'b0;
      mbx_buf_fw_alloc_valid <= $urandom_range(0, 3) == 0;
      mbx_buf_fw_free_valid <= 1'b0;
      release_pick = $urandom_range(0, NUM_SLOTS - 1);
      if (!returning[release_pick] && ((held[release_pick] == HELD_WRITE && $urandom_range(0, 3) == 0)
          || (held[release_pick] == HELD_FW && $urandom_range(0, 15) == 0))) begin
        ftl_nvme_release_valid <= 1'b1;
        ftl_nvme_release <= slot_t'(release_pick);
      end
      free_pick = $urandom_range(0, NUM_SLOTS - 1);
      if (!returning[free_pick] && ((held[free_pick] == HELD_FTL && $urandom_range(0, 3) == 0)
          || (held[free_pick] == HELD_FW && free_pick != release_pick && $urandom_range(0, 15) == 0))) begin
        dm_buf_free_valid <= 1'b1;
        dm_buf_free <= slot_t'(free_pick);
      end
      pick = $urandom_range(0, NUM_SLOTS - 1);
      if (held[pick] == HELD_FW && !returning[pick] && $urandom_range(0, 5) == 0
          && pick != release_pick && pick != free_pick) begin
        mbx_buf_fw_free_valid <= 1'b1;
        mbx_buf_fw_free <= slot_t'(pick);
      end
    end else begin
      dm_buf_alloc_valid <= 1'b0;
      ftl_nvme_release_valid <= 1'b0;
      dm_buf_free_valid <= 1'b0;
      ftl_nvme_grant_ready <= 1'b0;
      mbx_buf_fw_alloc_valid <= 1'b0;
      mbx_buf_fw_free_valid <= 1'b0;
    end
  end

  // WRITE TURN MODEL
  // Writes whose every chunk ends in a read crossing into the next chunk, served like the turn
  // engine: one turn at a time, a new chunk only if the pool grants it at once, and a crossing
  // read that holds the turn until it has the next chunk's slot.
  localparam int unsigned NUM_WRITES = 8;
  localparam int unsigned FILL_CYCLES = 6;

  typedef enum int {
    TURN_PICK,
    TURN_NEW,
    TURN_FILL,
    TURN_CONT
  } turn_e;

  typedef struct {
    slot_t slot;
    longint unsigned due;
  } release_t;

  int unsigned write_chunks_left[NUM_WRITES];
  longint unsigned write_start[NUM_WRITES];
  bit write_carry[NUM_WRITES];
  slot_t write_slot[NUM_WRITES];
  int unsigned writes_done = 0;
  turn_e turn = TURN_PICK;
  int unsigned turn_write = 0;
  int unsigned turn_fill = 0;
  release_t write_releases[$];
  bit alloc_taken_q = 1'b0;
  slot_t alloc_taken_slot_q;

  always @(posedge clk) begin
    alloc_taken_q <= dm_buf_alloc_valid && buf_dm_alloc_ready;
    alloc_taken_slot_q <= buf_dm_alloc_slot;
  end

  function automatic void post_chunk(input slot_t slot);
    release_t r;
    r.slot = slot;
    r.due  = cycle + longint'($urandom_range(10, 40));
    write_releases.push_back(r);
  endfunction

  always @(negedge clk) begin
    if (rst_n && writes_on) begin
      int unsigned free_pick;
      dm_buf_alloc_valid <= 1'b0;
      dm_buf_alloc_cont <= 1'b0;
      ftl_nvme_grant_ready <= $urandom_range(0, 1);
      ftl_nvme_release_valid <= 1'b0;
      dm_buf_free_valid <= 1'b0;
      mbx_buf_fw_alloc_valid <= $urandom_range(0, 7) == 0;
      mbx_buf_fw_free_valid <= 1'b0;

      // the FTL returns its grants and releases posted chunks, firmware frees its slots
      free_pick = $urandom_range(0, NUM_SLOTS - 1);
      if (held[free_pick] == HELD_FTL && !returning[free_pick] && $urandom_range(0, 3) == 0) begin
        dm_buf_free_valid <= 1'b1;
        dm_buf_free <= slot_t'(free_pick);
      end
      free_pick = $urandom_range(0, NUM_SLOTS - 1);
      if (held[free_pick] == HELD_FW && !returning[free_pick] && $urandom_range(0, 15) == 0) begin
        mbx_buf_fw_free_valid <= 1'b1;
        mbx_buf_fw_free <= slot_t'(free_pick);
      end
      if (write_releases.size() > 0 && write_releases[0].due <= cycle) begin
        ftl_nvme_release_valid <= 1'b1;
        ftl_nvme_release <= write_releases.pop_front().slot;
      end

      case (turn)
        TURN_PICK: begin
          for (int k = 1; k <= NUM_WRITES; k++) begin
            automatic int unsigned w = (turn_write + k) % NUM_WRITES;
            if (write_chunks_left[w] > 0 && cycle >= write_start[w]) begin
              turn_write = w;
              if (write_carry[w]) begin
                turn_fill = FILL_CYCLES;
                turn = TURN_FILL;
              end else begin
                dm_buf_alloc_valid <= 1'b1;
                turn = TURN_NEW;
              end
              break;
            end
          end
        end
        TURN_NEW: begin
          if (alloc_taken_q) begin
            write_slot[turn_write] = alloc_taken_slot_q;
            turn_fill = FILL_CYCLES;
            turn = TURN_FILL;
          end else begin
            turn = TURN_PICK;
          end
        end
        TURN_FILL: begin
          if (turn_fill > 0) begin
            turn_fill--;
          end else if (write_chunks_left[turn_write] == 1) begin
            post_chunk(write_slot[turn_write]);
            write_chunks_left[turn_write] = 0;
            write_carry[turn_write] = 1'b0;
            writes_done++;
            turn = TURN_PICK;
          end else begin
            dm_buf_alloc_valid <= 1'b1;
            dm_buf_alloc_cont <= 1'b1;
            turn = TURN_CONT;
          end
        end
        default: begin
          if (alloc_taken_q) begin
            post_chunk(write_slot[turn_write]);
            write_slot[turn_write] = alloc_taken_slot_q;
            write_carry[turn_write] = 1'b1;
            write_chunks_left[turn_write]--;
            turn = TURN_PICK;
          end else begin
            dm_buf_alloc_valid <= 1'b1;
            dm_buf_alloc_cont <= 1'b1;
          end
        end
      endcase
    end
  end

  // Six Writes of 40 to 60 KB are under way at a write limit of 16 when it falls to 2, and two
  // more arrive later. Every Write must complete.
  task automatic writes_limit_lowered();
    int unsigned held_at_lowering;
    longint unsigned lowered_at;
    @(negedge clk) ctrl_all_clear = 1'b1;
    @(negedge clk) ctrl_all_clear = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) held[s] = HELD_NONE;
    model_wr_count = 0;
    model_ftl_count = 0;
    model_fw_count = 0;
    mbx_buf_wr_limit = (SLOT_W + 1)'(16);
    mbx_buf_ftl_limit = (SLOT_W + 1)'(16);
    mbx_buf_fw_limit = (SLOT_W + 1)'(4);
    wait_cycles(2);
    model_cont_limit = wr_limit_eff();
    fw_asks_excess = 0;
    for (int w = 0; w < NUM_WRITES; w++) begin
      write_chunks_left[w] = 10 + w % 6;
      write_carry[w] = 1'b0;
      write_start[w] = (w < 6) ? 0 : cycle + 1000;
    end
    writes_done = 0;
    turn = TURN_PICK;
    write_releases.delete();
    @(negedge clk);
    pool_on = 1'b1;
    writes_on = 1'b1;
    wait_cycles(400);
    @(negedge clk);
    held_at_lowering = model_wr_count;
    mbx_buf_wr_limit = (SLOT_W + 1)'(2);
    // the pool takes the new limit a cycle later
    @(negedge clk);
    fw_pool_settle = 1'b1;
    lowered_at = cycle;
    if (held_at_lowering <= 2) fail("fewer write slots held than the lowered limit");
    while (!(writes_done == NUM_WRITES && model_wr_count == 0) && cycle - lowered_at < 40000)
      @(posedge clk);
    if (writes_done != NUM_WRITES || model_wr_count != 0) begin
      fail($sformatf(
           "write limit lowered from 16 to 2 with %0d slots held: %0d of %0d Writes done, %0d slots held after %0d cycles",
           held_at_lowering, writes_done, NUM_WRITES, model_wr_count, cycle - lowered_at));
    end
    $display("MEASURE stage_buf_writes_limit_lowered %0d slots held at the lowering, %0d Writes done %0d cycles after it",
             held_at_lowering, writes_done, cycle - lowered_at);
    if (fw_asks_excess == 0) fail("no firmware allocation asked while writes were above the limit");
    @(negedge clk);
    writes_on = 1'b0;
    pool_on = 1'b0;
    wait_cycles(2);
    mbx_buf_wr_limit = (SLOT_W + 1)'(16);
    mbx_buf_fw_limit = '0;
  endtask

  // FTL count tracks grants taken and frees
  always @(posedge clk) begin
    if (rst_n && pool_on && nvme_ftl_grant_valid && ftl_nvme_grant_ready) model_ftl_count++;
  end

  // SEQUENCE
  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic run_traffic(input int unsigned host_pct, input int unsigned media_pct,
                             input int unsigned cycles);
    int unsigned host_before;
    int unsigned media_before;
    host_busy_pct = host_pct;
    media_busy_pct = media_pct;
    host_before = host_accepts;
    media_before = media_accepts + win_accepts;
    traffic_on = 1'b1;
    wait_cycles(cycles);
    traffic_on = 1'b0;
    wait_cycles(8);
    if (host_pct == 100 && media_pct == 100) begin
      // With both sides always asking, each side must get every second cycle.
      if (host_accepts - host_before < cycles / 2 - 2 || media_accepts + win_accepts - media_before < cycles / 2 - 2) begin
        fail($sformatf(
             "busy throughput host %0d media %0d in %0d cycles",
             host_accepts - host_before,
             media_accepts + win_accepts - media_before,
             cycles
             ));
      end
      $display("MEASURE stage_buf_busy host %0d media %0d accesses in %0d cycles",
               host_accepts - host_before, media_accepts + win_accepts - media_before, cycles);
    end
  endtask

  initial begin
    for (int i = 0; i < NUM_SLOTS * SLOT_DWORDS; i++) model_known[i] = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) held[s] = HELD_NONE;
    rst_n = 1'b0;
    wait_cycles(5);
    @(negedge clk) rst_n = 1'b1;

    // data path
    run_traffic(50, 50, TRAFFIC_CYCLES);
    run_traffic(100, 0, 2000);
    run_traffic(0, 100, 2000);
    run_traffic(100, 100, 4000);

    // firmware window beside the FTL
    win_busy_pct = 30;
    run_traffic(50, 50, TRAFFIC_CYCLES / 2);
    win_busy_pct = 100;
    media_before_share = media_accepts;
    win_before_share = win_accepts;
    run_traffic(0, 100, 4000);
    $display("MEASURE stage_buf_window_share FTL %0d window %0d media accesses in 4000 cycles",
             media_accepts - media_before_share, win_accepts - win_before_share);
    if ((media_accepts - media_before_share) * 9 + 9 < (win_accepts - win_before_share + media_accepts
        - media_before_share) * 8) begin
      fail("FTL below 8 of 9 media accesses beside a busy window");
    end
    run_traffic(100, 100, 4000);

    // host, FTL and window on one row, in one cycle and in adjacent cycles
    meet_on = 1'b1;
    run_traffic(100, 100, MEET_CYCLES / 2);
    win_busy_pct = 40;
    run_traffic(60, 60, MEET_CYCLES / 2);
    meet_on = 1'b0;
    $display("MEASURE stage_buf_meet same cycle host/FTL %0d host/window %0d FTL/window %0d, adjacent write then read %0d, read then write %0d, wrapping host window %0d",
             meet_same[0], meet_same[1], meet_same[2], meet_write_read, meet_read_write, meet_wrap);
    if (meet_same[0] < 100 || meet_same[1] < 100 || meet_same[2] < 100) begin
      fail("meet phase: a pair of ports never asked in one cycle");
    end
    if (meet_write_read < 100 || meet_read_write < 100 || meet_wrap < 100) begin
      fail("meet phase: adjacent accesses to one row not reached");
    end
    win_busy_pct = 0;

    // slot pool
    pool_on = 1'b1;
    wait_cycles(POOL_CYCLES / 2);
    @(negedge clk);
    mbx_buf_wr_limit  = (SLOT_W + 1)'(1);
    mbx_buf_ftl_limit = (SLOT_W + 1)'(30);
    wait_cycles(POOL_CYCLES / 2);
    pool_on = 1'b0;
    wait_cycles(2);

    // firmware slots reserved out of the FTL limit, from a clear so that the model and the pool
    // start alike
    @(negedge clk) ctrl_all_clear = 1'b1;
    @(negedge clk) ctrl_all_clear = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) held[s] = HELD_NONE;
    model_wr_count = 0;
    model_ftl_count = 0;
    model_fw_count = 0;
    model_cont_limit = wr_limit_eff();
    mbx_buf_wr_limit  = (SLOT_W + 1)'(16);
    mbx_buf_ftl_limit = (SLOT_W + 1)'(16);
    wait_cycles(2);
    pool_on = 1'b1;
    wait_cycles(POOL_CYCLES / 4);
    mbx_buf_fw_limit = (SLOT_W + 1)'(4);
    // the FTL may still hold more grants than its new share until they come back, from the
    // cycle the pool takes the new limit
    @(negedge clk);
    fw_pool_settle = 1'b1;
    pool_on = 1'b1;
    wait_cycles(POOL_CYCLES);
    pool_on = 1'b0;
    wait_cycles(2);
    if (fw_allocs < 20) fail("firmware allocations not exercised");
    if (ignored_returns == 0) fail("returns of firmware slots not exercised");

    // a window read made just before a clear still returns, and a write taken in the clear cycle
    // still lands; host and FTL reads in flight at the clear return nothing
    win_busy_pct = 100;
    traffic_on = 1'b1;
    for (int round = 0; round < 16 && (round < 2 || clear_writes == 0); round++) begin
      wait_cycles($urandom_range(20, 40));
      @(negedge clk) ctrl_all_clear = 1'b1;
      @(negedge clk) ctrl_all_clear = 1'b0;
      media_expect.delete();
      host_expect.delete();
    end
    traffic_on = 1'b0;
    win_busy_pct = 0;
    for (int s = 0; s < NUM_SLOTS; s++) held[s] = HELD_NONE;
    model_wr_count = 0;
    model_ftl_count = 0;
    model_fw_count = 0;
    model_cont_limit = wr_limit_eff();
    wait_cycles(8);
    if (win_expect.size() != 0) fail("window read lost across the clear");
    if (clear_writes == 0) fail("no write accepted in a clear cycle");
    mbx_buf_fw_limit = '0;

    // clear returns every slot
    @(negedge clk) ctrl_all_clear = 1'b1;
    @(negedge clk) ctrl_all_clear = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) held[s] = HELD_NONE;
    model_wr_count = 0;
    model_ftl_count = 0;
    model_fw_count = 0;
    model_cont_limit = wr_limit_eff();
    mbx_buf_wr_limit = (SLOT_W + 1)'(16);
    mbx_buf_ftl_limit = (SLOT_W + 1)'(16);
    pool_on = 1'b1;
    wait_cycles(2000);
    pool_on = 1'b0;
    wait_cycles(4);

    writes_limit_lowered();

    // reset in mid-traffic, then an access in the first cycle after it
    if ($test$plusargs("phases")) $display("reset phase at cycle %0d", cycle);
    // rst_n falls at a falling edge, so no access is half seen by the model at the clock edge
    // and again until a write has been taken in the last cycle before rst_n falls
    for (int round = 0; round < 8 && (round < 1 || lost_writes == 0); round++) begin
      traffic_on = 1'b1;
      wait_cycles($urandom_range(80, 120));
      @(negedge clk);
      rst_n = 1'b0;
      traffic_on = 1'b0;
      host_expect.delete();
      media_expect.delete();
      win_expect.delete();
      wait_cycles(3);
      @(negedge clk) rst_n = 1'b1;
      traffic_on = 1'b1;
      wait_cycles(500);
      traffic_on = 1'b0;
      wait_cycles(8);
    end
    if (lost_writes == 0) fail("no write taken in the cycle before a reset");

    if (host_reads_checked < 100 || media_reads_checked < 100) fail("too few reads checked");
    if (allocs < 100 || grants < 100 || cont_allocs < 10) fail("pool not exercised");
    if (host_expect.size() != 0 || media_expect.size() != 0) fail("read data missing");
    if (win_reads_checked < 100) fail("too few window reads checked");
    $display("stage_buf: %0d host, %0d media and %0d window reads checked, %0d allocations, %0d grants, %0d firmware allocations, %0d writes lost to the reset",
             host_reads_checked, media_reads_checked, win_reads_checked, allocs, grants, fw_allocs,
             lost_writes);
    if (errors == 0) $display("TEST PASS stage_buf");
    else $display("TEST FAIL stage_buf: %s", first_error);
    $finish;
  end

endmodule
