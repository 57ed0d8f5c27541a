// Unit testbench of the BAR0 registers, doorbell decode and MSI-X forwarding.
module tb_bar_regs;
  import okn_pkg::*;

  localparam int unsigned NUM_QUEUES = 129;
  localparam longint WATCHDOG_CYCLES = 200_000;
  localparam int unsigned RANDOM_OPS = 3000;
  localparam int unsigned BURST_WRITES = 64;

  // Values and masks as the register table gives them
  localparam logic [31:0] EXP_CAP_LO = 32'h1403_0FFF;
  localparam logic [31:0] EXP_CAP_HI = 32'h0000_0020;
  localparam logic [31:0] EXP_VS = 32'h0001_0400;
  localparam logic [31:0] EXP_CC_MASK = 32'h00FF_FFF1;
  localparam logic [31:0] EXP_AQA_MASK = 32'h0FFF_0FFF;

  logic   clk;
  logic   rst_n;
  longint cycle;
  int     errors;

  `include "tb_axil_master.svh"

  logic         [31:0] bar_ctrl_cc;
  logic                bar_ctrl_cc_write;
  logic         [31:0] bar_ctrl_aqa;
  logic         [63:0] bar_ctrl_asq;
  logic         [63:0] bar_ctrl_acq;
  logic         [31:0] ctrl_bar_csts;
  logic                bar_arb_db_valid;
  logic                arb_bar_db_ready;
  doorbell_t           bar_arb_db;
  logic                bar_intr_req_valid;
  logic                intr_bar_req_ready;
  msix_access_t        bar_intr_req;
  logic                intr_bar_rdata_valid;
  logic         [31:0] intr_bar_rdata;

  okn_bar_regs #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .host_bar_awvalid    (m_awvalid),
      .bar_host_awready    (m_awready),
      .host_bar_aw         (m_aw),
      .host_bar_wvalid     (m_wvalid),
      .bar_host_wready     (m_wready),
      .host_bar_w          (m_w),
      .bar_host_bvalid     (m_bvalid),
      .host_bar_bready     (m_bready),
      .bar_host_bresp      (m_bresp),
      .host_bar_arvalid    (m_arvalid),
      .bar_host_arready    (m_arready),
      .host_bar_ar         (m_ar),
      .bar_host_rvalid     (m_rvalid),
      .host_bar_rready     (m_rready),
      .bar_host_r          (m_r),
      .bar_ctrl_cc         (bar_ctrl_cc),
      .bar_ctrl_cc_write   (bar_ctrl_cc_write),
      .bar_ctrl_aqa        (bar_ctrl_aqa),
      .bar_ctrl_asq        (bar_ctrl_asq),
      .bar_ctrl_acq        (bar_ctrl_acq),
      .ctrl_bar_csts       (ctrl_bar_csts),
      .bar_arb_db_valid    (bar_arb_db_valid),
      .arb_bar_db_ready    (arb_bar_db_ready),
      .bar_arb_db          (bar_arb_db),
      .bar_intr_req_valid  (bar_intr_req_valid),
      .intr_bar_req_ready  (intr_bar_req_ready),
      .bar_intr_req        (bar_intr_req),
      .intr_bar_rdata_valid(intr_bar_rdata_valid),
      .intr_bar_rdata      (intr_bar_rdata)
  );

  // CLOCK, CYCLE COUNT, WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        $display("TEST FAIL bar_regs: watchdog after %0d cycles", cycle);
        $finish;
      end
    end
  end

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // MSI-X STUB
  // Table and PBA dwords are kept by offset, and every access is logged for the checks.
  logic [31:0] msix_mem[logic [12:0]];
  msix_access_t msix_log[$];
  int unsigned msix_ready_percent;
  logic msix_read_pending;
  int unsigned msix_read_wait;
  logic [31:0] msix_read_value;

  always @(negedge clk) begin
    intr_bar_rdata_valid = 1'b0;
    if (msix_read_pending) begin
      if (msix_read_wait == 0) begin
        intr_bar_rdata_valid = 1'b1;
        intr_bar_rdata = msix_read_value;
        msix_read_pending = 1'b0;
      end else begin
        msix_read_wait--;
      end
    end
    intr_bar_req_ready = ($urandom_range(0, 99) < msix_ready_percent);
    #1;
    if (bar_intr_req_valid && intr_bar_req_ready) begin
      msix_log.push_back(bar_intr_req);
      if (bar_intr_req.write) begin
        logic [31:0] old_value;
        old_value = msix_mem.exists({bar_intr_req.pba, bar_intr_req.offset}) ?
            msix_mem[{bar_intr_req.pba, bar_intr_req.offset}] : 32'd0;
        for (int b = 0; b < 4; b++) begin
          if (bar_intr_req.strb[b]) old_value[8*b+:8] = bar_intr_req.wdata[8*b+:8];
        end
        msix_mem[{bar_intr_req.pba, bar_intr_req.offset}] = old_value;
      end else begin
        msix_read_pending = 1'b1;
        msix_read_wait = $urandom_range(0, 3);
        msix_read_value = msix_mem.exists({bar_intr_req.pba, bar_intr_req.offset}) ?
            msix_mem[{bar_intr_req.pba, bar_intr_req.offset}] : 32'd0;
      end
    end
  end

  // DOORBELL AND CC MONITORS
  typedef struct {
    longint    cycle;
    doorbell_t db;
  } db_seen_t;

  db_seen_t        db_seen         [$];
  longint          cc_write_seen   [$];
  logic     [31:0] cc_value_seen   [$];

  // A write takes effect in the cycle its later half is accepted, and a doorbell waits on from
  // there for a cycle with the doorbell port ready.
  longint          m_last_aw_cycle;
  bit              db_ready_at     [longint];

  always @(negedge clk) begin
    #1;
    if (m_awvalid && m_awready) m_last_aw_cycle = cycle;
    db_ready_at[cycle] = arb_bar_db_ready;
  end

  function automatic longint write_effect_cycle(input logic doorbell);
    longint effect;
    effect = (m_last_aw_cycle > m_last_w_cycle) ? m_last_aw_cycle : m_last_w_cycle;
    while (doorbell && db_ready_at.exists(effect) && !db_ready_at[effect]) effect++;
    return effect;
  endfunction

  always @(negedge clk) begin
    #1;
    if (rst_n && bar_arb_db_valid) db_seen.push_back('{cycle, bar_arb_db});
    if (rst_n && bar_ctrl_cc_write) begin
      cc_write_seen.push_back(cycle);
      cc_value_seen.push_back(bar_ctrl_cc);
    end
  end

  // REGISTER MODEL
  logic [31:0] model_cc;
  logic [31:0] model_intm;
  logic [31:0] model_aqa;
  logic [63:0] model_asq;
  logic [63:0] model_acq;

  task automatic model_reset();
    model_cc   = '0;
    model_intm = '0;
    model_aqa  = '0;
    model_asq  = '0;
    model_acq  = '0;
  endtask

  function automatic logic [31:0] strobe_bits(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic logic [31:0] merged(logic [31:0] old_value, logic [31:0] data,
                                         logic [3:0] strb);
    return (old_value & ~strobe_bits(strb)) | (data & strobe_bits(strb));
  endfunction

  task automatic model_write(input logic [15:0] addr, input logic [31:0] data,
                             input logic [3:0] strb);
    case ({
      addr[15:2], 2'b00
    })
      16'h000C: model_intm = model_intm | (data & strobe_bits(strb));
      16'h0010: model_intm = model_intm & ~(data & strobe_bits(strb));
      16'h0014: model_cc = merged(model_cc, data, strb) & EXP_CC_MASK;
      16'h0024: model_aqa = merged(model_aqa, data, strb) & EXP_AQA_MASK;
      16'h0028: model_asq[31:0] = merged(model_asq[31:0], data, strb) & 32'hFFFF_F000;
      16'h002C: model_asq[63:32] = merged(model_asq[63:32], data, strb);
      16'h0030: model_acq[31:0] = merged(model_acq[31:0], data, strb) & 32'hFFFF_F000;
      16'h0034: model_acq[63:32] = merged(model_acq[63:32], data, strb);
      default:  ;
    endcase
  endtask

  function automatic logic [31:0] model_read(input logic [15:0] addr);
    case ({
      addr[15:2], 2'b00
    })
      16'h0000: return EXP_CAP_LO;
      16'h0004: return EXP_CAP_HI;
      16'h0008: return EXP_VS;
      16'h000C, 16'h0010: return model_intm;
      16'h0014: return model_cc;
      16'h001C: return ctrl_bar_csts;
      16'h0024: return model_aqa;
      16'h0028: return model_asq[31:0];
      16'h002C: return model_asq[63:32];
      16'h0030: return model_acq[31:0];
      16'h0034: return model_acq[63:32];
      default: return 32'd0;
    endcase
  endfunction

  function automatic logic is_msix(input logic [15:0] addr);
    return (addr >= 16'h2000) && (addr < 16'h4000);
  endfunction

  function automatic logic is_doorbell(input logic [15:0] addr);
    return (addr >= 16'h1000) && (addr < 16'h2000);
  endfunction

  // CHECKED ACCESSES
  task automatic check_read(input logic [15:0] addr);
    logic [31:0] data;
    logic [1:0] resp;
    logic [31:0] expected;
    int unsigned log_before;
    log_before = msix_log.size();
    m_read(addr, data, resp);
    if (is_msix(addr)) begin
      logic [12:0] key;
      key = {addr >= 16'h3000, addr[11:2], 2'b00};
      expected = msix_mem.exists(key) ? msix_mem[key] : 32'd0;
      if (msix_log.size() != log_before + 1) begin
        fail($sformatf("MSI-X read of %h not forwarded exactly once", addr));
      end else if (msix_log[$].write || (msix_log[$].pba != (addr >= 16'h3000))
                   || (msix_log[$].offset != {addr[11:2], 2'b00})) begin
        fail($sformatf("MSI-X read of %h forwarded as %p", addr, msix_log[$]));
      end
    end else begin
      expected = model_read(addr);
      if (msix_log.size() != log_before) fail($sformatf("read of %h reached MSI-X", addr));
    end
    if (resp != AXI_RESP_OKAY) fail($sformatf("read of %h answered %0d", addr, resp));
    if (data !== expected) begin
      fail($sformatf("read of %h gave %h, expected %h", addr, data, expected));
    end
  endtask

  task automatic check_write(input logic [15:0] addr, input logic [31:0] data,
                             input logic [3:0] strb);
    logic [1:0] resp;
    int unsigned log_before;
    int unsigned db_before;
    int unsigned cc_before;
    log_before = msix_log.size();
    db_before  = db_seen.size();
    cc_before  = cc_write_seen.size();
    m_write(addr, data, strb, resp);
    repeat (2) @(negedge clk);

    // table writes are answered once queued, so the stub may take them a little later
    if (is_msix(addr)) begin
      for (
          int wait_cycles = 0; wait_cycles < 50 && msix_log.size() == log_before; wait_cycles++
      ) begin
        @(negedge clk);
      end
    end
    model_write(addr, data, strb);
    if (resp != AXI_RESP_OKAY) fail($sformatf("write of %h answered %0d", addr, resp));

    // doorbell one cycle after its write takes effect
    if (is_doorbell(addr)) begin
      doorbell_t expected;
      expected.is_cq = addr[2];
      expected.qid   = (addr[11:3] > 9'd255) ? 8'hFF : addr[10:3];
      expected.value = data[15:0];
      if (db_seen.size() != db_before + 1) begin
        fail($sformatf("doorbell write %h gave %0d doorbells", addr, db_seen.size() - db_before));
      end else begin
        if (db_seen[$].cycle != write_effect_cycle(1'b1) + 1) begin
          fail($sformatf(
               "doorbell %h valid in cycle %0d, AW in cycle %0d, W in cycle %0d",
               addr,
               db_seen[$].cycle,
               m_last_aw_cycle,
               m_last_w_cycle
               ));
        end
        if (db_seen[$].db != expected) begin
          fail($sformatf("doorbell %h decoded as %p, expected %p", addr, db_seen[$].db, expected));
        end
      end
    end else if (db_seen.size() != db_before) begin
      fail($sformatf("write of %h raised a doorbell", addr));
    end

    // CC write pulse
    if ({addr[15:2], 2'b00} == 16'h0014) begin
      if (cc_write_seen.size() != cc_before + 1) begin
        fail("CC write did not pulse bar_ctrl_cc_write once");
      end else if ((cc_write_seen[$] != write_effect_cycle(
              1'b0
          ) + 1) || (cc_value_seen[$] != model_cc)) begin
        fail($sformatf(
             "CC pulse in cycle %0d with %h, AW in cycle %0d, W in cycle %0d, expected %h",
             cc_write_seen[$],
             cc_value_seen[$],
             m_last_aw_cycle,
             m_last_w_cycle,
             model_cc
             ));
      end
    end else if (cc_write_seen.size() != cc_before) begin
      fail($sformatf("write of %h pulsed bar_ctrl_cc_write", addr));
    end

    // MSI-X forwarding
    if (is_msix(addr)) begin
      if (msix_log.size() != log_before + 1) begin
        fail($sformatf("MSI-X write of %h not forwarded exactly once", addr));
      end else if (!msix_log[$].write || (msix_log[$].pba != (addr >= 16'h3000))
                   || (msix_log[$].offset != {addr[11:2], 2'b00}) || (msix_log[$].wdata != data)
                   || (msix_log[$].strb != strb)) begin
        fail($sformatf("MSI-X write of %h forwarded as %p", addr, msix_log[$]));
      end
    end else if (msix_log.size() != log_before) begin
      fail($sformatf("write of %h reached MSI-X", addr));
    end

    // outputs follow the registers
    if ((bar_ctrl_cc != model_cc) || (bar_ctrl_aqa != model_aqa) || (bar_ctrl_asq != model_asq)
        || (bar_ctrl_acq != model_acq)) begin
      fail($sformatf("controller outputs differ from the registers after a write of %h", addr));
    end
  endtask

  // ADDRESS CHOICE
  localparam logic [15:0] DEFINED_REGS[14] = '{
      16'h0000,
      16'h0004,
      16'h0008,
      16'h000C,
      16'h0010,
      16'h0014,
      16'h001C,
      16'h0020,
      16'h0024,
      16'h0028,
      16'h002C,
      16'h0030,
      16'h0034,
      16'h0018
  };

  function automatic logic [15:0] random_addr();
    int unsigned pick;
    pick = $urandom_range(0, 99);
    if (pick < 40) return DEFINED_REGS[$urandom_range(0, 13)] | 16'($urandom_range(0, 3));
    if (pick < 65) return 16'h1000 + 16'($urandom_range(0, 1023) * 4);
    if (pick < 75) return 16'h2000 + 16'($urandom_range(0, 130) * 4);
    if (pick < 80) return 16'h3000 + 16'($urandom_range(0, 8) * 4);
    if (pick < 90) return 16'h0038 + 16'($urandom_range(0, 1000) * 4);
    return 16'h4000 + 16'($urandom_range(0, 32'h2FFF) * 4);
  endfunction

  function automatic logic [3:0] random_strb();
    return ($urandom_range(0, 3) == 0) ? 4'($urandom) : 4'hF;
  endfunction

  // DIRECTED PARTS
  task automatic check_reset_values();
    foreach (DEFINED_REGS[i]) check_read(DEFINED_REGS[i]);
    check_read(16'h1000);
    check_read(16'h1004);
    check_read(16'h0FFC);
    check_read(16'h4000);
    check_read(16'hFFFC);
    if ((bar_ctrl_cc != '0) || (bar_ctrl_aqa != '0) || (bar_ctrl_asq != '0) || (bar_ctrl_acq != '0))
    begin
      fail("controller outputs not zero after reset");
    end
    if (bar_arb_db_valid || bar_ctrl_cc_write || bar_intr_req_valid || m_bvalid || m_rvalid) begin
      fail("a valid output is high after reset");
    end
  endtask

  task automatic check_doorbell_burst();
    longint w_cycles[$];
    int unsigned first_seen;
    longint start_cycle;
    first_seen = db_seen.size();
    m_bready_percent = 100;
    @(negedge clk);
    start_cycle = cycle;
    for (int i = 0; i < BURST_WRITES; i++) begin
      m_awvalid = 1'b1;
      m_aw.addr = 16'h1000 + 16'(i * 4);
      m_wvalid  = 1'b1;
      m_w.data  = 32'(i);
      m_w.strb  = 4'hF;
      #1;
      while (!(m_awready && m_wready)) begin
        @(negedge clk);
        #1;
      end
      w_cycles.push_back(cycle);
      m_writes_sent++;
      @(negedge clk);
    end
    m_awvalid = 1'b0;
    m_wvalid  = 1'b0;
    repeat (4) @(negedge clk);
    while (m_b_seen < m_writes_sent) @(negedge clk);
    if (w_cycles[$] - start_cycle != longint'(BURST_WRITES) - 1) begin
      fail($sformatf(
           "%0d doorbell writes took %0d cycles", BURST_WRITES, w_cycles[$] - start_cycle + 1));
    end
    if (db_seen.size() != first_seen + BURST_WRITES) begin
      fail($sformatf("doorbell burst gave %0d doorbells", db_seen.size() - first_seen));
    end else begin
      for (int i = 0; i < BURST_WRITES; i++) begin
        db_seen_t seen;
        seen = db_seen[first_seen+i];
        if ((seen.cycle != w_cycles[i] + 1) || (seen.db.qid != qid_t'(i / 2))
            || (seen.db.is_cq != i[0]) || (seen.db.value != 16'(i))) begin
          fail($sformatf(
               "burst doorbell %0d seen as %p in cycle %0d, W in cycle %0d",
               i,
               seen.db,
               seen.cycle,
               w_cycles[i]
               ));
        end
      end
    end
    m_bready_percent = 75;
  endtask

  // DOORBELL HOLD
  // A doorbell write that meets a doorbell port that is not ready is taken and held inside, the
  // readies stay low behind it, and reads are still served. During random traffic the port ready
  // is a random flop.
  bit db_ready_random;

  always @(negedge clk) begin
    if (db_ready_random) arb_bar_db_ready <= ($urandom_range(0, 99) < 70);
  end

  task automatic check_doorbell_hold();
    int unsigned db_before;
    int unsigned writes_before;
    logic [31:0] data;
    logic [1:0] resp;
    longint ready_cycle;
    db_before = db_seen.size();
    writes_before = m_writes_sent;
    @(negedge clk);
    arb_bar_db_ready = 1'b0;
    fork
      m_write(16'h1010, 32'h0000_0007, 4'hF, resp);
    join_none
    while (m_writes_sent == writes_before) @(negedge clk);
    repeat (24) begin
      @(negedge clk);
      #1;
      if (m_awready || m_wready) fail("BAR0 write ready high behind a held doorbell");
    end
    m_read(16'h0008, data, resp);
    if (data != EXP_VS) fail($sformatf("VS read %h beside a held doorbell", data));
    if (db_seen.size() != db_before) fail("doorbell passed while the port was not ready");
    if (m_b_seen != writes_before) fail("held doorbell answered before it took effect");
    @(negedge clk);
    arb_bar_db_ready = 1'b1;
    ready_cycle = cycle;
    wait fork;
    repeat (2) @(negedge clk);
    if (db_seen.size() != db_before + 1) begin
      fail($sformatf("held doorbell gave %0d doorbells", db_seen.size() - db_before));
    end else if (db_seen[$].cycle != ready_cycle + 1 || db_seen[$].db.qid != qid_t'(2) ||
                 db_seen[$].db.value != 16'd7) begin
      fail($sformatf(
           "held doorbell seen as %p in cycle %0d, port ready from cycle %0d",
           db_seen[$].db,
           db_seen[$].cycle,
           ready_cycle
           ));
    end
  endtask

  // AW and W run as separate streams, so several AWs can wait ahead of their Ws and the other way round.
  task automatic decoupled_channels(input int unsigned count);
    int unsigned first_seen;
    int unsigned writes_before;
    first_seen = db_seen.size();
    writes_before = m_writes_sent;
    fork
      begin
        for (int i = 0; i < count; i++) begin
          int unsigned gap;
          gap = $urandom_range(0, 3);
          @(negedge clk);
          if (gap != 0) m_awvalid = 1'b0;
          repeat (gap) @(negedge clk);
          m_awvalid = 1'b1;
          m_aw.addr = 16'h1000 + 16'((i % 256) * 8) + 16'((i / 256) * 4);
          #1;
          while (!m_awready) begin
            @(negedge clk);
            #1;
          end
        end
        @(negedge clk);
        m_awvalid = 1'b0;
      end
      begin
        for (int i = 0; i < count; i++) begin
          int unsigned gap;
          gap = $urandom_range(0, 3);
          @(negedge clk);
          if (gap != 0) m_wvalid = 1'b0;
          repeat (gap) @(negedge clk);
          m_wvalid = 1'b1;
          m_w.data = 32'h5A00_0000 | i;
          m_w.strb = 4'hF;
          #1;
          while (!m_wready) begin
            @(negedge clk);
            #1;
          end
          m_writes_sent++;
        end
        @(negedge clk);
        m_wvalid = 1'b0;
      end
    join
    while (m_b_seen < m_writes_sent) @(negedge clk);
    repeat (2) @(negedge clk);
    if (db_seen.size() != first_seen + count) begin
      fail(
          $sformatf(
          "decoupled channels gave %0d doorbells for %0d writes", db_seen.size() - first_seen, count
          ));
    end else begin
      for (int i = 0; i < count; i++) begin
        doorbell_t seen;
        seen = db_seen[first_seen+i].db;
        if ((seen.qid != qid_t'(i % 256)) || (seen.is_cq != (i >= 256)) || (seen.value != 16'(i))) begin
          fail($sformatf("decoupled write %0d decoded as %p", i, seen));
        end
      end
    end
  endtask

  // Reads and writes overlap. Reads target table entries and constants that the writes never touch.
  task automatic concurrent_traffic();
    logic [31:0] expected_table[logic [12:0]];
    int unsigned doorbells;
    int unsigned db_before;
    for (int v = 64; v < 80; v++) check_write(16'h2000 + 16'(v * 16 + 8), 32'hA500_0000 | v, 4'hF);
    doorbells = 0;
    db_before = db_seen.size();
    fork
      begin
        for (int i = 0; i < 400; i++) begin
          logic [15:0] addr;
          logic [31:0] data;
          logic [1:0] resp;
          int unsigned pick;
          pick = $urandom_range(0, 2);
          data = $urandom;
          if (pick == 0) begin
            addr = 16'h1000 + 16'($urandom_range(0, 255) * 4);
            doorbells++;
          end else if (pick == 1) begin
            addr = 16'h2000 + 16'($urandom_range(0, 255) * 4);
            expected_table[{1'b0, addr[11:0]}] = data;
          end else begin
            addr = 16'h0024;
          end
          m_write(addr, data, 4'hF, resp);
          if (pick == 2) model_write(addr, data, 4'hF);
          if (resp != AXI_RESP_OKAY) fail("overlapped write answered an error");
        end
      end
      begin
        for (int i = 0; i < 400; i++) begin
          logic [15:0] addr;
          logic [31:0] data;
          logic [1:0] resp;
          logic [31:0] expected;
          int unsigned v;
          if ($urandom_range(0, 1) == 0) begin
            v = $urandom_range(64, 79);
            addr = 16'h2000 + 16'(v * 16 + 8);
            expected = 32'hA500_0000 | v;
          end else begin
            addr = 16'h0000;
            expected = EXP_CAP_LO;
          end
          m_read(addr, data, resp);
          if (data != expected) fail($sformatf("overlapped read of %h gave %h", addr, data));
        end
      end
    join
    repeat (20) @(negedge clk);
    if (db_seen.size() != db_before + doorbells) begin
      fail($sformatf(
           "%0d doorbells seen for %0d overlapped writes", db_seen.size() - db_before, doorbells));
    end
    foreach (expected_table[key]) begin
      if (!msix_mem.exists(key) || msix_mem[key] != expected_table[key]) begin
        fail($sformatf(
             "table dword %h holds %h, last written %h",
             key,
             msix_mem.exists(
                 key
             ) ? msix_mem[key] : 32'd0,
             expected_table[key]
             ));
      end
    end
    check_read(16'h0024);
  endtask

  // Outputs that other units see must sit at their reset values while rst_n is low.
  task automatic check_outputs_in_reset();
    if (bar_arb_db_valid || bar_ctrl_cc_write || bar_intr_req_valid || m_bvalid || m_rvalid
        || bar_ctrl_cc != '0 || bar_ctrl_aqa != '0 || bar_ctrl_asq != '0 || bar_ctrl_acq != '0) begin
      fail("outputs not at reset values during rst_n");
    end
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    #1 check_outputs_in_reset();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    @(negedge clk);
  endtask

  // MAIN
  initial begin
    errors = 0;

    // A falling edge at time 1 resets every flop before the first clock edge.
    rst_n  = 1'b1;
    #1 rst_n = 1'b0;
    m_init();
    m_last_aw_cycle = -1;
    msix_ready_percent = 70;
    msix_read_pending = 1'b0;
    intr_bar_rdata_valid = 1'b0;
    intr_bar_rdata = '0;
    intr_bar_req_ready = 1'b0;
    arb_bar_db_ready = 1'b1;
    db_ready_random = 1'b0;
    ctrl_bar_csts = 32'h0000_0009;
    model_reset();
    repeat (2) @(negedge clk);
    #1 check_outputs_in_reset();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    check_reset_values();

    // doorbells past the queue count and past qid 255
    check_write(16'h1000 + 16'(NUM_QUEUES * 8), 32'h0000_0003, 4'hF);
    check_write(16'h1000 + 16'd300 * 8 + 16'd4, 32'h0001_0005, 4'hF);
    check_write(16'h1FFC, 32'hFFFF_FFFF, 4'hF);

    // enable-style sequence
    check_write(16'h0024, 32'h001F_003F, 4'hF);
    check_write(16'h0028, 32'h1234_5ABC, 4'hF);
    check_write(16'h002C, 32'h0000_0001, 4'hF);
    check_write(16'h0030, 32'h8765_4FFF, 4'hF);
    check_write(16'h0034, 32'h0000_0002, 4'hF);
    check_write(16'h0014, 32'hFF46_0001, 4'hF);
    for (int i = 0; i < 14; i++) check_read(DEFINED_REGS[i]);

    check_doorbell_burst();
    check_doorbell_hold();

    // random traffic
    db_ready_random = 1'b1;
    for (int op = 0; op < RANDOM_OPS; op++) begin
      logic [15:0] addr;
      addr = random_addr();
      if ($urandom_range(0, 15) == 0) ctrl_bar_csts = $urandom;
      if ($urandom_range(0, 1) == 0) begin
        check_write(addr, $urandom, random_strb());
      end else begin
        check_read(addr);
      end
    end

    db_ready_random = 1'b0;
    @(negedge clk);
    arb_bar_db_ready = 1'b1;

    concurrent_traffic();
    decoupled_channels(400);

    // reset alone, then reset values again
    apply_reset();
    check_reset_values();
    check_write(16'h0014, 32'h0046_0001, 4'hF);
    check_read(16'h0014);

    repeat (10) @(negedge clk);
    if (m_b_seen != m_writes_sent) fail("B responses missing");
    if (errors == 0) begin
      $display("TEST PASS bar_regs");
    end else begin
      $display("TEST FAIL bar_regs: %0d errors", errors);
    end
    $finish;
  end

endmodule
