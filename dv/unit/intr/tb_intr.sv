// Unit testbench of the interrupt unit behind the host write port.
module tb_intr;
  import okn_pkg::*;

  localparam int unsigned NUM_VECTORS = 40;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned LATENCY_LIMIT = 4;
  localparam int unsigned TICK = 10;

  logic clk;
  logic rst_n;
  logic ctrl_all_clear;
  logic pcie_intr_msix_enable;
  logic pcie_intr_function_mask;
  logic bar_intr_req_valid;
  logic intr_bar_req_ready;
  msix_access_t bar_intr_req;
  logic intr_bar_rdata_valid;
  logic [31:0] intr_bar_rdata;
  logic cpl_intr_cqe_valid;
  vec_t cpl_intr_cqe_vector;
  logic mbx_intr_vec_cfg_valid;
  vec_cfg_t mbx_intr_vec_cfg;
  logic [31:0] mbx_intr_tick;
  logic intr_wr_req_valid;
  logic wr_intr_req_ready;
  wr_req_t intr_wr_req;
  logic intr_wr_beat_valid;
  logic wr_intr_beat_ready;
  wr_beat_t intr_wr_beat;
  logic wr_intr_rsp_valid;
  wr_rsp_t wr_intr_rsp;
  logic intr_ctrl_fatal;

  logic dma_host_awvalid;
  logic host_dma_awready;
  axi_ax_t dma_host_aw;
  logic dma_host_wvalid;
  logic host_dma_wready;
  axi_w_t dma_host_w;
  logic host_dma_bvalid;
  logic dma_host_bready;
  axi_b_t host_dma_b;
  logic wr_ctrl_idle;
  logic unused_dm_req_ready;
  logic unused_dm_beat_ready;
  logic unused_cpl_req_ready;
  logic unused_cpl_beat_ready;
  logic unused_data_rsp_valid;
  wr_rsp_t unused_data_rsp;
  logic unused_cqe_rsp_valid;
  wr_rsp_t unused_cqe_rsp;

  okn_intr #(
      .NUM_VECTORS(NUM_VECTORS)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctrl_all_clear         (ctrl_all_clear),
      .pcie_intr_msix_enable  (pcie_intr_msix_enable),
      .pcie_intr_function_mask(pcie_intr_function_mask),
      .bar_intr_req_valid     (bar_intr_req_valid),
      .intr_bar_req_ready     (intr_bar_req_ready),
      .bar_intr_req           (bar_intr_req),
      .intr_bar_rdata_valid   (intr_bar_rdata_valid),
      .intr_bar_rdata         (intr_bar_rdata),
      .cpl_intr_cqe_valid     (cpl_intr_cqe_valid),
      .cpl_intr_cqe_vector    (cpl_intr_cqe_vector),
      .mbx_intr_vec_cfg_valid (mbx_intr_vec_cfg_valid),
      .mbx_intr_vec_cfg       (mbx_intr_vec_cfg),
      .mbx_intr_tick          (mbx_intr_tick),
      .intr_wr_req_valid      (intr_wr_req_valid),
      .wr_intr_req_ready      (wr_intr_req_ready),
      .intr_wr_req            (intr_wr_req),
      .intr_wr_beat_valid     (intr_wr_beat_valid),
      .wr_intr_beat_ready     (wr_intr_beat_ready),
      .intr_wr_beat           (intr_wr_beat),
      .wr_intr_rsp_valid      (wr_intr_rsp_valid),
      .wr_intr_rsp            (wr_intr_rsp),
      .intr_ctrl_fatal        (intr_ctrl_fatal)
  );

  okn_axi_wr_mux u_wr_mux (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctrl_all_quiesce     (1'b0),
      .dm_wr_req_valid      (1'b0),
      .wr_dm_req_ready      (unused_dm_req_ready),
      .dm_wr_req            ('0),
      .dm_wr_beat_valid     (1'b0),
      .wr_dm_beat_ready     (unused_dm_beat_ready),
      .dm_wr_beat           ('0),
      .cpl_wr_req_valid     (1'b0),
      .wr_cpl_req_ready     (unused_cpl_req_ready),
      .cpl_wr_req           ('0),
      .cpl_wr_beat_valid    (1'b0),
      .wr_cpl_beat_ready    (unused_cpl_beat_ready),
      .cpl_wr_beat          ('0),
      .intr_wr_req_valid    (intr_wr_req_valid),
      .wr_intr_req_ready    (wr_intr_req_ready),
      .intr_wr_req          (intr_wr_req),
      .intr_wr_beat_valid   (intr_wr_beat_valid),
      .wr_intr_beat_ready   (wr_intr_beat_ready),
      .intr_wr_beat         (intr_wr_beat),
      .wr_cpl_data_rsp_valid(unused_data_rsp_valid),
      .wr_cpl_data_rsp      (unused_data_rsp),
      .wr_cpl_cqe_rsp_valid (unused_cqe_rsp_valid),
      .wr_cpl_cqe_rsp       (unused_cqe_rsp),
      .wr_intr_rsp_valid    (wr_intr_rsp_valid),
      .wr_intr_rsp          (wr_intr_rsp),
      .dma_host_awvalid     (dma_host_awvalid),
      .host_dma_awready     (host_dma_awready),
      .dma_host_aw          (dma_host_aw),
      .dma_host_wvalid      (dma_host_wvalid),
      .host_dma_wready      (host_dma_wready),
      .dma_host_w           (dma_host_w),
      .host_dma_bvalid      (host_dma_bvalid),
      .dma_host_bready      (dma_host_bready),
      .host_dma_b           (host_dma_b),
      .wr_ctrl_idle         (wr_ctrl_idle)
  );

  // CLOCK, WATCHDOG, FAILURES
  string failure;
  int cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog expired");
  end

  function automatic void fail(input string reason);
    if (failure == "") failure = reason;
    $display("cycle %0d: %s", cycle, reason);
  endfunction

  // MODEL OF THE TABLE AND THE HOST'S VIEW
  logic [63:0] vec_addr[NUM_VECTORS];
  logic [31:0] vec_data[NUM_VECTORS];
  bit vec_mask[NUM_VECTORS];
  bit vec_coalesced[NUM_VECTORS];
  int cqe_count[NUM_VECTORS];
  int msg_count[NUM_VECTORS];
  int pending_cqes[NUM_VECTORS];
  int last_cqe_cycle[NUM_VECTORS];  // CQE AW
  int last_msg_cycle[NUM_VECTORS];
  int cqe_log[NUM_VECTORS][$];  // CQE AWs
  int msg_log[NUM_VECTORS][$];
  int first_port_cycle[int];
  int latency_max;
  int latency_samples;
  bit measure_latency;
  int fatal_expected;
  int fatal_seen;
  bit inject_errors;
  bit hold_aw;
  bit steady_port;

  function automatic int vector_of_address(input logic [63:0] addr);
    for (int v = 0; v < NUM_VECTORS; v++) if (vec_addr[v] == addr) return v;
    return -1;
  endfunction

  // BAR ACCESS MODEL
  // One driver process owns the request port; tasks queue requests and wait for them.
  msix_access_t bar_q[$];
  int bar_done;
  int reads_owed;
  logic [31:0] bar_rdata_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      bar_intr_req_valid <= 1'b0;
      bar_done   = 0;
      reads_owed = 0;
    end else begin
      if (bar_intr_req_valid && intr_bar_req_ready) begin
        if (bar_intr_req.write) bar_done++;
        else reads_owed++;
        bar_intr_req_valid <= 1'b0;
      end
      if (intr_bar_rdata_valid) begin
        if (reads_owed == 0) fail("BAR read data with no read outstanding");
        reads_owed--;
        bar_rdata_last = intr_bar_rdata;
        bar_done++;
      end
      if ((!bar_intr_req_valid || intr_bar_req_ready) && bar_q.size() > 0) begin
        bar_intr_req <= bar_q.pop_front();
        bar_intr_req_valid <= 1'b1;
      end
    end
  end

  task automatic bar_access(input bit write, input bit pba, input int offset,
                            input logic [31:0] wdata, input logic [3:0] strb,
                            output logic [31:0] rdata);
    automatic msix_access_t req;
    automatic int target = bar_done + 1;
    automatic int guard = 0;
    req.write = write;
    req.pba = pba;
    req.offset = 12'(offset);
    req.wdata = wdata;
    req.strb = strb;
    bar_q.push_back(req);
    while (bar_done < target && guard < 100) begin
      @(posedge clk);
      guard++;
    end
    if (bar_done < target) fail("BAR access did not complete");
    rdata = bar_rdata_last;
  endtask

  task automatic table_write(input int v, input int dword, input logic [31:0] value,
                             input logic [3:0] strb);
    logic [31:0] unused;
    bar_access(1'b1, 1'b0, v * 16 + dword * 4, value, strb, unused);
  endtask

  task automatic table_read(input int v, input int dword, output logic [31:0] value);
    bar_access(1'b0, 1'b0, v * 16 + dword * 4, '0, '0, value);
  endtask

  task automatic pba_read(input int dword, output logic [31:0] value);
    bar_access(1'b0, 1'b1, dword * 4, '0, '0, value);
  endtask

  task automatic set_mask(input int v, input bit mask);
    table_write(v, 3, {31'd0, mask}, 4'b0001);
    vec_mask[v] = mask;
  endtask

  function automatic bit pba_bit_of(input logic [31:0] dword_value, input int v);
    return dword_value[v%32];
  endfunction

  task automatic expect_pba(input int v, input bit value, input string where);
    logic [31:0] d;
    pba_read(v / 32, d);
    if (pba_bit_of(d, v) != value) fail($sformatf("%s: PBA bit %0d is %0d", where, v, !value));
  endtask

  task automatic set_coalescing(input int v, input int threshold, input int time_ticks);
    mbx_intr_vec_cfg.vector <= vec_t'(v);
    mbx_intr_vec_cfg.threshold <= 8'(threshold);
    mbx_intr_vec_cfg.time_ticks <= 8'(time_ticks);
    mbx_intr_vec_cfg_valid <= 1'b1;
    @(posedge clk);
    mbx_intr_vec_cfg_valid <= 1'b0;
    vec_coalesced[v] = (v != 0) && (threshold != 0) && (time_ticks != 0);
  endtask

  // CQE EVENTS
  task automatic cqe_event(input int v);
    cpl_intr_cqe_valid  <= 1'b1;
    cpl_intr_cqe_vector <= vec_t'(v);
    @(posedge clk);
    cpl_intr_cqe_valid <= 1'b0;
  endtask

  // Events of one vector at a fixed spacing, driven one cycle at a time.
  task automatic cqe_train(input int v, input int count, input int gap);
    for (int i = 0; i < (count - 1) * gap + 1; i++) begin
      cpl_intr_cqe_valid  <= (i % gap == 0);
      cpl_intr_cqe_vector <= vec_t'(v);
      @(posedge clk);
    end
    cpl_intr_cqe_valid <= 1'b0;
  endtask

  // MESSAGE CHECKS AT THE SOURCE HANDSHAKE
  // The completion unit raises the CQE event in the cycle after the CQE AW, so a message accepted
  // in the cycle of an event came after that CQE and covers it. Events are counted first.
  always @(posedge clk) begin
    if (rst_n && cpl_intr_cqe_valid) begin
      automatic int v = int'(cpl_intr_cqe_vector);
      cqe_count[v]++;
      pending_cqes[v]++;
      last_cqe_cycle[v] = cycle - 1;
      cqe_log[v].push_back(cycle - 1);
      if (measure_latency) first_port_cycle[v] = cycle;
    end
    if (rst_n && intr_wr_req_valid && wr_intr_req_ready) begin
      automatic int v = int'(intr_wr_req.tag);
      if (v >= NUM_VECTORS) fail("message tag is not a vector");
      else begin
        if (intr_wr_req.addr != vec_addr[v])
          fail($sformatf("message for vector %0d to the wrong address", v));
        if (int'(intr_wr_req.awid) != v % 16) fail("message AWID is not the vector mod 16");
        if (intr_wr_req.len != 0) fail("message len not zero");
        if (pending_cqes[v] == 0 && !vec_coalesced[v])
          fail($sformatf("message for vector %0d with no CQE since the last one", v));
        pending_cqes[v] = 0;
        msg_count[v]++;
        last_msg_cycle[v] = cycle;
        msg_log[v].push_back(cycle);
      end
    end
  end

  // HOST PORT MODEL
  typedef struct {
    logic [63:0] addr;
    int id;
  } aw_rec_t;

  aw_rec_t aw_q[$];
  axi_w_t w_q[$];
  int b_q[16][$];

  always @(posedge clk) begin
    if (!rst_n) begin
      host_dma_awready <= 1'b0;
      host_dma_wready  <= 1'b0;
      host_dma_bvalid  <= 1'b0;
      aw_q.delete();
      w_q.delete();
      for (int id = 0; id < 16; id++) b_q[id].delete();
    end else begin
      if (dma_host_awvalid) begin
        automatic int v = vector_of_address(dma_host_aw.addr);
        if (v >= 0 && first_port_cycle.exists(v)) begin
          automatic int latency = cycle - first_port_cycle[v];
          first_port_cycle.delete(v);
          latency_samples++;
          if (latency > latency_max) latency_max = latency;
          if (latency > LATENCY_LIMIT)
            fail($sformatf("CQE to MSI-X AW took %0d cycles on vector %0d", latency, v));
        end
      end
      if (dma_host_awvalid && host_dma_awready) begin
        automatic aw_rec_t r;
        r.addr = dma_host_aw.addr;
        r.id   = int'(dma_host_aw.id);
        aw_q.push_back(r);
      end
      host_dma_awready <= !hold_aw && (measure_latency || steady_port || ($urandom % 4 != 0));
      if (dma_host_wvalid && host_dma_wready) w_q.push_back(dma_host_w);
      host_dma_wready <= ($urandom % 4 != 0);
      while (aw_q.size() > 0 && w_q.size() > 0) begin
        automatic aw_rec_t r = aw_q.pop_front();
        automatic axi_w_t w = w_q.pop_front();
        automatic int v = vector_of_address(r.addr);
        automatic int lane = int'(r.addr[4:2]);
        if (v < 0) fail("message to an address no vector holds");
        else begin
          if (w.strb != (32'hF << (lane * 4))) fail("message strobes wrong");
          if (w.data[lane*32+:32] != vec_data[v]) fail("message data wrong");
          if (!w.last) fail("message beat without last");
        end
        b_q[r.id].push_back(v);
      end
      host_dma_bvalid <= 1'b0;
      for (int k = 0; k < 16; k++) begin
        automatic int id = (cycle + k) % 16;
        if (b_q[id].size() > 0 && ($urandom % 3 == 0)) begin
          automatic bit error = inject_errors && ($urandom % 20 == 0);
          void'(b_q[id].pop_front());
          host_dma_bvalid <= 1'b1;
          host_dma_b.id   <= AXI_ID_W'(id);
          host_dma_b.resp <= error ? AXI_RESP_DECERR : AXI_RESP_OKAY;
          if (error) fatal_expected++;
          break;
        end
      end
      if (intr_ctrl_fatal) fatal_seen++;
    end
  end

  // DIRECTED CASES
  task automatic check_reset_state();
    logic [31:0] d;
    for (int v = 0; v < NUM_VECTORS; v += 7) begin
      table_read(v, 0, d);
      if (d != 0) fail("address low not zero after reset");
      table_read(v, 2, d);
      if (d != 0) fail("message data not zero after reset");
      table_read(v, 3, d);
      if (d != 1) fail("vector not masked after reset");
    end
    pba_read(0, d);
    if (d != 0) fail("PBA not zero after reset");
  endtask

  task automatic program_table();
    logic [31:0] d;
    for (int v = 0; v < NUM_VECTORS; v++) begin
      vec_addr[v] = {32'hFEE0_0000 + 32'(v), 32'h0000_1000 + 32'(v * 4)} & 64'hFFFF_FFFF_FFFF_FFFC;
      vec_data[v] = 32'h4000_0000 + 32'(v * 3);
      // address low in two halves to exercise the strobes
      table_write(v, 0, {16'hdead, vec_addr[v][15:0]}, 4'b0011);
      table_write(v, 0, {vec_addr[v][31:16], 16'hbeef}, 4'b1100);
      table_write(v, 1, vec_addr[v][63:32], 4'hF);
      table_write(v, 2, vec_data[v], 4'hF);
    end
    for (int v = 0; v < NUM_VECTORS; v++) begin
      table_read(v, 0, d);
      if (d != vec_addr[v][31:0]) fail($sformatf("address low of vector %0d reads %h", v, d));
      table_read(v, 1, d);
      if (d != vec_addr[v][63:32]) fail("address high reads back wrong");
      table_read(v, 2, d);
      if (d != vec_data[v]) fail("message data reads back wrong");
    end
  endtask

  task automatic directed_latency();
    measure_latency = 1'b1;
    for (int v = 0; v < 8; v++) begin
      set_mask(v, 1'b0);
      cqe_event(v);
      repeat (10) @(posedge clk);
      if (msg_count[v] != 1)
        fail($sformatf("vector %0d sent %0d messages for one CQE", v, msg_count[v]));
    end
    measure_latency = 1'b0;
    if (latency_samples < 8) fail("latency was not measured");
  endtask

  task automatic directed_mask();
    // a CQE on a masked vector sets the pending bit, and unmasking sends and clears it
    automatic int v = 9;
    automatic int sent_before = msg_count[v];
    cqe_event(v);
    repeat (10) @(posedge clk);
    if (msg_count[v] != sent_before) fail("message sent for a masked vector");
    expect_pba(v, 1'b1, "masked CQE");
    set_mask(v, 1'b0);
    repeat (10) @(posedge clk);
    if (msg_count[v] != sent_before + 1) fail("unmasking a pending vector sent no message");
    expect_pba(v, 1'b0, "after unmask");
    // function mask and MSI-X enable
    pcie_intr_function_mask <= 1'b1;
    cqe_event(3);
    cqe_event(5);
    repeat (10) @(posedge clk);
    expect_pba(3, 1'b1, "function mask");
    expect_pba(5, 1'b1, "function mask");
    sent_before = msg_count[3] + msg_count[5];
    pcie_intr_function_mask <= 1'b0;
    repeat (NUM_VECTORS + 20) @(posedge clk);
    if (msg_count[3] + msg_count[5] != sent_before + 2)
      fail("function unmask did not send pending messages");
    expect_pba(3, 1'b0, "function unmask");
    pcie_intr_msix_enable <= 1'b0;
    cqe_event(6);
    repeat (10) @(posedge clk);
    expect_pba(6, 1'b1, "MSI-X disabled");
    sent_before = msg_count[6];
    pcie_intr_msix_enable <= 1'b1;
    repeat (NUM_VECTORS + 20) @(posedge clk);
    if (msg_count[6] != sent_before + 1) fail("enabling MSI-X did not send the pending message");
    // writes to the PBA are ignored
    begin
      logic [31:0] unused;
      set_mask(11, 1'b1);
      cqe_event(11);
      repeat (5) @(posedge clk);
      bar_access(1'b1, 1'b1, 0, 32'h0, 4'hF, unused);
      expect_pba(11, 1'b1, "PBA write");
      set_mask(11, 1'b0);
      repeat (10) @(posedge clk);
    end
  endtask

  task automatic directed_race();
    // The CQE and the unmask write meet in the decision stage at every offset.
    for (int offset = -4; offset <= 4; offset++) begin
      automatic int v = 20 + (offset + 4);
      automatic int sent_before = msg_count[v];
      set_mask(v, 1'b1);
      repeat (5) @(posedge clk);
      fork
        begin
          if (offset > 0) repeat (offset) @(posedge clk);
          cqe_event(v);
        end
        begin
          if (offset < 0) repeat (-offset) @(posedge clk);
          set_mask(v, 1'b0);
        end
      join
      repeat (20) @(posedge clk);
      if (msg_count[v] != sent_before + 1)
        fail($sformatf(
             "unmask race at offset %0d sent %0d messages", offset, msg_count[v] - sent_before));
      expect_pba(v, 1'b0, $sformatf("unmask race at offset %0d", offset));
    end
  endtask

  // A message held behind a full write port still covers a later CQE of its vector, also when
  // the vector was masked and unmasked while it waited.
  task automatic directed_waiting_message();
    automatic int v = 33;
    automatic int sent_before;
    automatic int filler = 0;
    automatic int guard = 0;
    set_mask(v, 1'b0);
    repeat (10) @(posedge clk);
    sent_before = msg_count[v];
    hold_aw = 1'b1;

    // fill the port and the output queue with messages of other vectors
    while (guard < 40 && !(intr_wr_req_valid && !wr_intr_req_ready)) begin
      cqe_event(filler);
      filler = (filler + 1) % 8;
      repeat (3) @(posedge clk);
      guard++;
    end
    if (!(intr_wr_req_valid && !wr_intr_req_ready)) fail("write port never filled");
    cqe_event(v);
    repeat (6) @(posedge clk);
    if (msg_count[v] != sent_before) fail("held message was taken by the port");

    set_mask(v, 1'b1);
    set_mask(v, 1'b0);
    cqe_event(v);
    repeat (6) @(posedge clk);
    hold_aw = 1'b0;
    repeat (60) @(posedge clk);
    if (msg_count[v] != sent_before + 1)
      fail($sformatf(
           "two CQEs behind one held message sent %0d messages", msg_count[v] - sent_before));
    expect_pba(v, 1'b0, "held message");
  endtask

  task automatic directed_threshold();
    automatic int v = 12;
    automatic int sent_before = msg_count[v];
    set_mask(v, 1'b0);
    set_coalescing(v, 3, 200);
    for (int i = 0; i < 3; i++) begin
      cqe_event(v);
      repeat (6) @(posedge clk);
    end
    if (msg_count[v] != sent_before) fail("message ahead of the threshold");
    cqe_event(v);
    repeat (8) @(posedge clk);
    if (msg_count[v] != sent_before + 1) fail("no message when the count reached threshold + 1");
    // vector 0 ignores its aggregation settings
    set_coalescing(0, 5, 5);
    sent_before = msg_count[0];
    cqe_event(0);
    repeat (8) @(posedge clk);
    if (msg_count[0] != sent_before + 1) fail("vector 0 was coalesced");
    set_coalescing(0, 0, 0);
    set_coalescing(v, 0, 0);
  endtask

  task automatic directed_time();
    automatic int v = 13;
    automatic int sent_before = msg_count[v];
    automatic int start;
    automatic int elapsed;
    set_mask(v, 1'b0);
    set_coalescing(v, 200, 4);
    cqe_event(v);
    start = cycle;
    while (msg_count[v] == sent_before && cycle - start < 1000) @(posedge clk);
    elapsed = cycle - start;
    // the first tick falls anywhere in its period, so allow one period of slack
    if (elapsed < 3 * TICK || elapsed > 4 * TICK + 8)
      fail($sformatf("aggregation time of 4 ticks of %0d fired after %0d cycles", TICK, elapsed));
    set_coalescing(v, 0, 0);
  endtask

  // CQEs whose AWs before a message AW are covered by it and must not be signalled again.
  // Two CQEs with their events 1 to 6 cycles apart, aggregation off.
  task automatic directed_covered();
    automatic int v = 35;
    steady_port = 1'b1;
    set_mask(v, 1'b0);
    repeat (10) @(posedge clk);
    for (int gap = 1; gap <= 6; gap++) begin
      automatic int sent_before = msg_count[v];
      automatic int cqes_before = cqe_log[v].size();
      automatic int expected;
      cqe_train(v, 2, gap);
      repeat (30) @(posedge clk);
      if (msg_count[v] == sent_before) begin
        fail($sformatf("covered CQEs %0d cycles apart: no message", gap));
      end else begin
        expected = (cqe_log[v][cqes_before+1] < msg_log[v][sent_before]) ? 1 : 2;
        if (msg_count[v] - sent_before != expected)
          fail($sformatf(
               "gap %0d: %0d messages, %0d expected", gap, msg_count[v] - sent_before, expected));
      end
    end
    steady_port = 1'b0;
  endtask

  // Threshold 1 and time 20. Three CQEs 1 to 4 cycles apart send one message, and a fourth CQE
  // whose AW follows that message waits for a fifth CQE or for the aggregation time.
  task automatic directed_covered_counted();
    automatic int v = 36;
    steady_port = 1'b1;
    set_mask(v, 1'b0);
    set_coalescing(v, 1, 20);
    repeat (10) @(posedge clk);
    for (int gap = 1; gap <= 4; gap++) begin
      automatic int sent_before = msg_count[v];
      automatic int cqes_before = cqe_log[v].size();
      automatic int left;
      automatic int start;
      automatic int waited;
      cqe_train(v, 3, gap);
      repeat (60) @(posedge clk);
      if (msg_count[v] != sent_before + 1)
        fail($sformatf(
             "threshold 1, gap %0d: %0d messages for three CQEs", gap, msg_count[v] - sent_before));
      left = 0;
      for (int i = cqes_before; i < cqe_log[v].size(); i++) begin
        if (cqe_log[v][i] >= last_msg_cycle[v]) left++;
      end
      cqe_event(v);
      start = cycle;
      if (left > 0) begin
        wait_messages(v, sent_before + 2, 10, waited);
        if (msg_count[v] != sent_before + 2)
          fail($sformatf("threshold 1, gap %0d: no message over the threshold", gap));
      end else begin
        repeat (40) @(posedge clk);
        if (msg_count[v] != sent_before + 1)
          fail($sformatf("threshold 1, gap %0d: fourth CQE signalled at once", gap));
        if (gap % 2 == 0) begin
          cqe_event(v);
          wait_messages(v, sent_before + 2, 10, waited);
          if (msg_count[v] != sent_before + 2)
            fail($sformatf("threshold 1, gap %0d: a fifth CQE sent no message", gap));
        end else begin
          wait_messages(v, sent_before + 2, 400, waited);
          if (msg_count[v] != sent_before + 2 || cycle - start < 19 * TICK
              || cycle - start > 20 * TICK + 8)
            fail($sformatf(
                 "time 20, gap %0d: fourth CQE signalled after %0d cycles", gap, cycle - start));
        end
      end
      repeat (20) @(posedge clk);
    end
    set_coalescing(v, 0, 0);
    steady_port = 1'b0;
  endtask

  // Wait up to a bound for the message count of a vector to reach a value.
  task automatic wait_messages(input int v, input int count, input int limit, output int waited);
    waited = 0;
    while (msg_count[v] < count && waited < limit) begin
      @(posedge clk);
      waited++;
    end
  endtask

  // Time 0 means no delay, so every CQE is signalled at once whatever the threshold.
  task automatic directed_time_zero();
    automatic int v = 1;
    automatic int waited;
    mbx_intr_tick = 100;
    set_mask(v, 1'b0);
    set_coalescing(v, 3, 0);
    for (int i = 0; i < 2; i++) begin
      automatic int sent_before = msg_count[v];
      cqe_event(v);
      wait_messages(v, sent_before + 1, 10, waited);
      if (msg_count[v] != sent_before + 1)
        fail($sformatf("threshold 3 time 0: CQE %0d not signalled at once", i + 1));
      repeat (20) @(posedge clk);
    end

    // an armed timer whose time is lowered to 0 has run out
    v = 2;
    set_mask(v, 1'b0);
    set_coalescing(v, 3, 50);
    begin
      automatic int sent_before = msg_count[v];
      cqe_event(v);
      repeat (10) @(posedge clk);
      cqe_event(v);
      repeat (10) @(posedge clk);
      if (msg_count[v] != sent_before) fail("threshold 3 time 50: message ahead of its time");
      set_coalescing(v, 3, 0);
      wait_messages(v, sent_before + 1, 20, waited);
      if (msg_count[v] != sent_before + 1) fail("time lowered to 0 with CQEs counted: no message");
      repeat (200) @(posedge clk);
      if (msg_count[v] != sent_before + 1) fail("time lowered to 0: a second message");
    end
    set_coalescing(1, 0, 0);
    set_coalescing(2, 0, 0);
    mbx_intr_tick = TICK;
    repeat (110) @(posedge clk);
  endtask

  // Block a vector by its mask (0), the function mask (1) or MSI-X Enable (2), and open it.
  task automatic block_vector(input int v, input int how, input bit block);
    case (how)
      0: set_mask(v, block);
      1: pcie_intr_function_mask <= block;
      default: pcie_intr_msix_enable <= !block;
    endcase
    @(posedge clk);
  endtask

  // The message written from the pending bit covers every CQE counted before it, so no timer of
  // those CQEs may fire afterwards, and the next CQE is counted and timed from scratch.
  task automatic directed_pending_rearm();
    automatic int v = 14;
    automatic int waited;
    for (int how = 0; how < 3; how++) begin
      automatic int sent_before;
      mbx_intr_tick = 300;
      set_coalescing(v, 1, 1);
      set_mask(v, 1'b0);
      block_vector(v, how, 1'b1);
      sent_before = msg_count[v];
      for (int i = 0; i < 3; i++) begin
        cqe_event(v);
        repeat (20) @(posedge clk);
      end
      expect_pba(v, 1'b1, $sformatf("threshold 1, opened by %0d", how));
      block_vector(v, how, 1'b0);
      wait_messages(v, sent_before + 1, NUM_VECTORS + 20, waited);
      if (msg_count[v] != sent_before + 1)
        fail($sformatf("opening a pending vector (%0d) wrote no message", how));
      repeat (700) @(posedge clk);
      if (msg_count[v] != sent_before + 1)
        fail($sformatf("threshold 1 time 1: a second message after opening (%0d) with no CQE", how
             ));
    end

    mbx_intr_tick = 100;
    set_coalescing(v, 3, 3);
    for (int how = 0; how < 3; how++) begin
      for (int delay = 0; delay <= 60; delay += 20) begin
        automatic int sent_before;
        automatic int start;
        set_mask(v, 1'b0);
        block_vector(v, how, 1'b1);
        sent_before = msg_count[v];
        for (int i = 0; i < 5; i++) begin
          cqe_event(v);
          repeat (10) @(posedge clk);
        end
        block_vector(v, how, 1'b0);
        wait_messages(v, sent_before + 1, NUM_VECTORS + 20, waited);
        if (msg_count[v] != sent_before + 1)
          fail($sformatf("opening a pending vector (%0d) wrote no message", how));
        repeat (delay) @(posedge clk);
        cqe_event(v);
        start = cycle;
        wait_messages(v, sent_before + 2, 400, waited);
        if (msg_count[v] != sent_before + 2 || cycle - start < 2 * 100
            || cycle - start > 3 * 100 + 8)
          fail($sformatf(
               "threshold 3 time 3: CQE %0d cycles after opening (%0d) signalled after %0d cycles",
               delay,
               how,
               cycle - start
               ));
        repeat (20) @(posedge clk);
      end
    end
    set_coalescing(v, 0, 0);
    mbx_intr_tick = TICK;
    repeat (310) @(posedge clk);
  endtask

  task automatic random_traffic(input int events);
    for (int v = 1; v < NUM_VECTORS; v++) begin
      case ($urandom % 4)
        0: set_coalescing(v, $urandom % 4, 1 + $urandom % 5);
        1: set_coalescing(v, 0, 2 + $urandom % 3);
        default: set_coalescing(v, 0, 0);
      endcase
    end
    inject_errors = 1'b1;
    for (int n = 0; n < events && failure == ""; n++) begin
      automatic int pick = $urandom % 20;
      if (pick == 0) begin
        automatic int v = $urandom % NUM_VECTORS;
        set_mask(v, !vec_mask[v]);
      end else if (pick == 1) begin
        pcie_intr_function_mask <= ($urandom % 4 == 0);
        @(posedge clk);
      end else begin
        cqe_event($urandom % NUM_VECTORS);
        repeat ($urandom % 3) @(posedge clk);
      end
    end
    inject_errors = 1'b0;
    // open everything and let aggregation run out; every CQE must then be signalled
    pcie_intr_function_mask <= 1'b0;
    for (int v = 0; v < NUM_VECTORS; v++) if (vec_mask[v]) set_mask(v, 1'b0);
    repeat (300 * TICK) @(posedge clk);
    for (int v = 0; v < NUM_VECTORS; v++) begin
      if (cqe_count[v] > 0 && last_msg_cycle[v] <= last_cqe_cycle[v])
        fail($sformatf("vector %0d has a CQE that was never signalled", v));
      expect_pba(v, 1'b0, "after opening every vector");
    end
  endtask

  // Reset while CQEs and messages are in flight. Everything returns to its reset value, the
  // table included, and no message from before the reset comes out after it.
  task automatic reset_in_traffic();
    for (int v = 0; v < 8; v++) if (vec_mask[v]) set_mask(v, 1'b0);
    fork
      for (int i = 0; i < 30; i++) cqe_event(i % 8);
      begin
        repeat (12) @(posedge clk);
        rst_n <= 1'b0;
        repeat (4) @(posedge clk);
        rst_n <= 1'b1;
      end
    join
    for (int v = 0; v < NUM_VECTORS; v++) begin
      vec_mask[v] = 1'b1;
      vec_coalesced[v] = 1'b0;
      pending_cqes[v] = 0;
      last_cqe_cycle[v] = -1;
      last_msg_cycle[v] = -1;
      cqe_count[v] = 0;
    end
    repeat (60) @(posedge clk);
    check_reset_state();
    for (int v = 0; v < NUM_VECTORS; v++) begin
      automatic logic [31:0] d;
      table_read(v, 1, d);
      if (d != 0) fail("address high not zero after reset");
    end
    program_table();
    set_mask(2, 1'b0);
    cqe_event(2);
    repeat (20) @(posedge clk);
    if (last_msg_cycle[2] <= last_cqe_cycle[2]) fail("no message for a CQE after reset");
  endtask

  task automatic check_clear_keeps_table();
    logic [31:0] d;
    set_mask(30, 1'b1);
    cqe_event(30);
    repeat (5) @(posedge clk);
    ctrl_all_clear <= 1'b1;
    @(posedge clk);
    ctrl_all_clear <= 1'b0;
    @(posedge clk);
    table_read(30, 2, d);
    if (d != vec_data[30]) fail("clear lost the message data");
    table_read(30, 3, d);
    if (d != 1) fail("clear lost the mask bit");
    expect_pba(30, 1'b1, "after clear");
    // a table read meeting the clear pulse still gets its data
    for (int offset = 0; offset < 4; offset++) begin
      fork
        begin
          table_read(30, 2, d);
          if (d != vec_data[30]) fail($sformatf("read meeting clear at offset %0d", offset));
        end
        begin
          repeat (offset) @(posedge clk);
          ctrl_all_clear <= 1'b1;
          @(posedge clk);
          ctrl_all_clear <= 1'b0;
        end
      join
    end
  endtask

  // STIMULUS
  initial begin
    logic [31:0] unused;
    failure = "";
    cycle = 0;
    latency_max = 0;
    measure_latency = 1'b0;
    inject_errors = 1'b0;
    hold_aw = 1'b0;
    steady_port = 1'b0;
    rst_n = 1'b0;
    ctrl_all_clear = 1'b0;
    pcie_intr_msix_enable = 1'b1;
    pcie_intr_function_mask = 1'b0;
    cpl_intr_cqe_valid = 1'b0;
    mbx_intr_vec_cfg_valid = 1'b0;
    mbx_intr_tick = TICK;
    for (int v = 0; v < NUM_VECTORS; v++) begin
      vec_mask[v] = 1'b1;
      vec_addr[v] = '1;
      last_cqe_cycle[v] = -1;
      last_msg_cycle[v] = -1;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    check_reset_state();
    program_table();
    directed_latency();
    directed_mask();
    directed_race();
    directed_waiting_message();
    directed_covered();
    directed_covered_counted();
    directed_threshold();
    directed_time();
    directed_time_zero();
    directed_pending_rearm();
    random_traffic(4000);
    check_clear_keeps_table();
    reset_in_traffic();
    repeat (50) @(posedge clk);

    if (failure == "" && fatal_seen != fatal_expected)
      fail($sformatf("%0d fatal pulses for %0d message write errors", fatal_seen, fatal_expected));
    if (failure == "" && fatal_expected == 0) fail("no message write error was injected");
    if (failure == "") begin
      $display("MEASURE intr_cqe_to_msix_aw_cycles max=%0d samples=%0d", latency_max,
               latency_samples);
      $display("TEST PASS intr");
    end else begin
      $display("TEST FAIL intr: %s", failure);
    end
    $finish;
  end

endmodule
