// Unit testbench of the staging buffer: random host and media traffic against a dword model, then the slot pool.
module tb_stage_buf;
  import okn_pkg::*;

  localparam int unsigned NUM_SLOTS = 32;
  localparam int unsigned SLOT_DWORDS = PAGE_BYTES / 4;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned TRAFFIC_CYCLES = 20000;
  localparam int unsigned POOL_CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic ctrl_all_clear = 1'b0;
  logic [SLOT_W:0] mbx_buf_wr_limit = (SLOT_W + 1)'(16);
  logic [SLOT_W:0] mbx_buf_ftl_limit = (SLOT_W + 1)'(16);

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

  okn_stage_buf #(
      .NUM_SLOTS(NUM_SLOTS)
  ) dut (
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
      .buf_ftl_rdata         (buf_ftl_rdata)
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
  int unsigned host_accepts = 0;
  int unsigned media_accepts = 0;
  int unsigned host_reads_checked = 0;
  int unsigned media_reads_checked = 0;

  // Accesses are applied to the model at the clock edge that accepts them, host side first is
  // irrelevant because the buffer takes exactly one of them per cycle.
  always @(posedge clk) begin
    if (rst_n && dm_buf_req_valid && buf_dm_req_ready) begin
      expect_t e;
      host_accepts++;
      if (dm_buf_req.write) begin
        for (int i = 0; i < BUF_LANES; i++) begin
          if (dm_buf_req.dword_en[i]) begin
            model_mem[host_index(dm_buf_req, i)]   = dm_buf_req.data[i*32+:32];
            model_known[host_index(dm_buf_req, i)] = 1'b1;
          end
        end
      end else begin
        e.due = cycle + 2;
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

  // READ DATA CHECKS
  always @(posedge clk) begin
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
    return req;
  endfunction

  function automatic media_req_t random_media_req(input bit allow_write);
    media_req_t req;
    req.write = allow_write && $urandom_range(0, 1);
    req.slot = slot_t'($urandom_range(0, NUM_SLOTS - 1));
    req.row = row_t'($urandom);
    req.dword_en = ($urandom_range(0, 1) == 0) ? '1 : lane_mask_t'($urandom);
    req.data = random_row();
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

  // POOL MODEL
  typedef enum int {
    HELD_NONE,
    HELD_WRITE,
    HELD_FTL_GRANT,
    HELD_FTL
  } held_e;

  held_e held[NUM_SLOTS];
  int unsigned model_wr_count = 0;
  int unsigned model_ftl_count = 0;
  bit pool_on = 1'b0;
  int unsigned allocs = 0;
  int unsigned grants = 0;
  int unsigned cont_allocs = 0;

  function automatic int unsigned free_slots();
    int unsigned n = 0;
    for (int s = 0; s < NUM_SLOTS; s++) if (held[s] == HELD_NONE) n++;
    return n;
  endfunction

  function automatic int unsigned wr_limit_eff();
    return (mbx_buf_wr_limit < 2) ? 2 : int'(mbx_buf_wr_limit);
  endfunction

  always @(posedge clk) begin
    if (rst_n && pool_on) begin
      bit expect_ready;
      int unsigned free_now;
      free_now = free_slots() - (nvme_ftl_grant_valid ? 1 : 0);
      if (dm_buf_alloc_cont) begin
        expect_ready = (free_now >= 1) && (model_wr_count < wr_limit_eff());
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
      if (ftl_nvme_release_valid) begin
        if (held[ftl_nvme_release] != HELD_WRITE) fail("release of a slot not held for a write");
        held[ftl_nvme_release] = HELD_NONE;
        model_wr_count--;
      end
      if (dm_buf_free_valid) begin
        if (held[dm_buf_free] != HELD_FTL) fail("free of a slot not granted");
        held[dm_buf_free] = HELD_NONE;
        model_ftl_count--;
      end
    end
  end

  // Grants in the grant register count against the FTL limit before they are taken.
  int unsigned ftl_taken = 0;
  always @(posedge clk) begin
    if (rst_n && pool_on) begin
      int unsigned pending;
      pending = 0;
      for (int s = 0; s < NUM_SLOTS; s++) if (held[s] == HELD_FTL) pending++;
      if (pending + (nvme_ftl_grant_valid ? 1 : 0) > int'(mbx_buf_ftl_limit)) begin
        fail("FTL grants beyond the limit");
      end
    end
  end

  // POOL STIMULUS
  // Drives allocations, grants, releases and frees from the model state; no two returns of
  // one slot in one cycle.
  always @(negedge clk) begin
    if (rst_n && pool_on) begin
      int unsigned pick;
      dm_buf_alloc_valid <= $urandom_range(0, 2) != 0;
      dm_buf_alloc_cont <= $urandom_range(0, 3) == 0;
      ftl_nvme_grant_ready <= $urandom_range(0, 1);
      ftl_nvme_release_valid <= 1'b0;
      dm_buf_free_valid <= 1'b0;
      pick = $urandom_range(0, NUM_SLOTS - 1);
      if (held[pick] == HELD_WRITE && $urandom_range(0, 3) == 0) begin
        ftl_nvme_release_valid <= 1'b1;
        ftl_nvme_release <= slot_t'(pick);
      end
      pick = $urandom_range(0, NUM_SLOTS - 1);
      if (held[pick] == HELD_FTL && $urandom_range(0, 3) == 0) begin
        dm_buf_free_valid <= 1'b1;
        dm_buf_free <= slot_t'(pick);
      end
    end else begin
      dm_buf_alloc_valid <= 1'b0;
      ftl_nvme_release_valid <= 1'b0;
      dm_buf_free_valid <= 1'b0;
      ftl_nvme_grant_ready <= 1'b0;
    end
  end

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
    media_before = media_accepts;
    traffic_on = 1'b1;
    wait_cycles(cycles);
    traffic_on = 1'b0;
    wait_cycles(8);
    if (host_pct == 100 && media_pct == 100) begin
      // With both sides always asking, each side must get every second cycle.
      if (host_accepts - host_before < cycles / 2 - 2 || media_accepts - media_before < cycles / 2 - 2) begin
        fail($sformatf(
             "busy throughput host %0d media %0d in %0d cycles",
             host_accepts - host_before,
             media_accepts - media_before,
             cycles
             ));
      end
      $display("MEASURE stage_buf_busy host %0d media %0d accesses in %0d cycles",
               host_accepts - host_before, media_accepts - media_before, cycles);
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

    // slot pool
    pool_on = 1'b1;
    wait_cycles(POOL_CYCLES / 2);
    mbx_buf_wr_limit  = (SLOT_W + 1)'(1);
    mbx_buf_ftl_limit = (SLOT_W + 1)'(30);
    wait_cycles(POOL_CYCLES / 2);
    pool_on = 1'b0;
    wait_cycles(2);

    // clear returns every slot
    @(negedge clk) ctrl_all_clear = 1'b1;
    @(negedge clk) ctrl_all_clear = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) held[s] = HELD_NONE;
    model_wr_count = 0;
    model_ftl_count = 0;
    mbx_buf_wr_limit = (SLOT_W + 1)'(16);
    mbx_buf_ftl_limit = (SLOT_W + 1)'(16);
    pool_on = 1'b1;
    wait_cycles(2000);
    pool_on = 1'b0;
    wait_cycles(4);

    // reset in mid-traffic, then an access in the first cycle after it
    traffic_on = 1'b1;
    wait_cycles(100);
    rst_n = 1'b0;
    traffic_on = 1'b0;
    host_expect.delete();
    media_expect.delete();
    wait_cycles(3);
    @(negedge clk) rst_n = 1'b1;
    traffic_on = 1'b1;
    wait_cycles(500);
    traffic_on = 1'b0;
    wait_cycles(8);

    if (host_reads_checked < 100 || media_reads_checked < 100) fail("too few reads checked");
    if (allocs < 100 || grants < 100 || cont_allocs < 10) fail("pool not exercised");
    if (host_expect.size() != 0 || media_expect.size() != 0) fail("read data missing");
    $display("stage_buf: %0d host and %0d media reads checked, %0d allocations, %0d grants",
             host_reads_checked, media_reads_checked, allocs, grants);
    if (errors == 0) $display("TEST PASS stage_buf");
    else $display("TEST FAIL stage_buf: %s", first_error);
    $finish;
  end

endmodule
