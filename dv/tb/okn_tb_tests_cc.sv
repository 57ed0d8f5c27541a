localparam int CC_WINDOW = 200;  // cycles watched after each CC write, far past an enable
localparam int CC_EVENT_TIMEOUT = 2000;
localparam logic [31:0] CC_STRAY_TAIL = 32'd1;  // SQ 0 tail rung while disabled

// PORT MONITOR
bit cc_watch;
int cc_host_reads;  // cycles with dma_host_arvalid while watched

always @(posedge clk) if (cc_watch && dma_host_arvalid) cc_host_reads++;

// Invalid doorbell register events of the SQ 0 tail doorbell
function automatic int cc_register_events();
  int count;
  count = 0;
  foreach (u_fw.events[i])
  if (u_fw.events[i].kind == EVT_DB_REGISTER && u_fw.events[i].data[8:0] == 9'h000) count++;
  return count;
endfunction

// One CC write while the controller is disabled, then an SQ 0 tail doorbell. CSTS must read
// expected_csts throughout, and firmware gets the register event and nothing that an enable or a
// reset would send.
task automatic cc_write_check(input string label, input logic [31:0] value,
                              input logic [31:0] expected_csts);
  int enabled_before;
  int fatal_before;
  int reset_before;
  int shutdown_before;
  int register_before;
  int shutdowns;
  int shutdowns_seen;
  int registers_seen;
  int polls;
  logic [31:0] csts;
  longint unsigned start;
  bit csts_bad;
  enabled_before = u_fw.event_count(EVT_ENABLED);
  fatal_before = u_fw.event_count(EVT_FATAL);
  reset_before = u_fw.event_count(EVT_CTRL_RESET);
  shutdown_before = u_fw.event_count(EVT_SHUTDOWN);
  register_before = cc_register_events();
  cc_host_reads = 0;
  cc_watch = 1'b1;

  // CC write and CSTS over the window
  u_drv.bar_write(BAR_CC, value);
  start = cycle;
  polls = 0;
  csts_bad = 1'b0;
  while (cycle - start < longint'(CC_WINDOW) && !csts_bad) begin
    read_csts(csts);
    polls++;
    if (csts[3:0] != expected_csts[3:0]) begin
      csts_bad = 1'b1;
      tb_error($sformatf(
               "%s: CSTS %h, expected %h, %0d cycles after the CC write of %h",
               label,
               csts,
               expected_csts,
               cycle - start,
               value
               ));
    end
  end

  // doorbell still ignored
  u_drv.bar_write(BAR_DOORBELL, CC_STRAY_TAIL);
  registers_seen = 0;
  for (int i = 0; i < CC_EVENT_TIMEOUT && registers_seen == 0; i++) begin
    @(posedge clk);
    registers_seen = cc_register_events() - register_before;
  end
  repeat (CC_WINDOW) @(posedge clk);
  cc_watch = 1'b0;

  // nothing started
  registers_seen = cc_register_events() - register_before;
  shutdowns = expected_csts[3:2] != 2'b00 ? 1 : 0;
  shutdowns_seen = u_fw.event_count(EVT_SHUTDOWN) - shutdown_before;
  $display("cc_write_disabled %s: CC %h, %0d CSTS reads, %0d register events, %0d host read cycles",
           label, value, polls, registers_seen, cc_host_reads);
  check(registers_seen == 1, $sformatf(
        "%s: %0d invalid doorbell register events for one SQ 0 tail doorbell", label, registers_seen
        ));
  check(cc_host_reads == 0, $sformatf(
        "%s: dma_host_arvalid high in %0d cycles after the CC write of %h",
        label,
        cc_host_reads,
        value
        ));
  check(u_fw.event_count(EVT_ENABLED) == enabled_before, $sformatf(
        "%s: controller enabled event after the CC write of %h", label, value));
  check(u_fw.event_count(EVT_FATAL) == fatal_before, $sformatf(
        "%s: controller fatal status event after the CC write of %h", label, value));
  check(u_fw.event_count(EVT_CTRL_RESET) == reset_before, $sformatf(
        "%s: controller reset event after the CC write of %h", label, value));
  check(shutdowns_seen == shutdowns, $sformatf(
        "%s: %0d shutdown events after the CC write of %h, expected %0d",
        label,
        shutdowns_seen,
        value,
        shutdowns
        ));
endtask

// Enable without rewriting AQA, ASQ and ACQ, then an admin command and Reads on SQ 1.
task automatic cc_enable_traffic(input string label, input int enabled_expected);
  bit ok;
  int cid;
  int enabled;
  u_drv.enable(32, 1'b0, 1'b0, 0, ok);
  check(ok, $sformatf("%s: CSTS.RDY did not set", label));
  enabled = u_fw.event_count(EVT_ENABLED);
  for (int i = 0; i < CC_EVENT_TIMEOUT && enabled < enabled_expected; i++) begin
    @(posedge clk);
    enabled = u_fw.event_count(EVT_ENABLED);
  end
  check(enabled == enabled_expected, $sformatf(
        "%s: %0d controller enabled events, expected %0d", label, enabled, enabled_expected));
  u_drv.submit(.sqid(0), .opcode(8'h06), .nsid(0), .cid(cid));
  u_drv.create_io_queue(1, 16);
  for (int i = 0; i < 6; i++) random_io(1, 16384);
  end_idle(100000);
endtask

task automatic test_cc_write_disabled();
  bit ok;
  int resets;
  logic [31:0] supported;
  supported = u_drv.cc_value(1'b0, 1'b0, 2'b00);
  u_fw.start();
  u_drv.set_namespace(NS_SMALL, NS_SMALL_BLOCKS, 1'b0);
  u_drv.set_namespace(NS_LARGE, NS_LARGE_BLOCKS, 1'b1);

  // after rst_n, admin pair programmed
  u_drv.bar_write(BAR_AQA, (32'd31 << 16) | 32'd31);
  u_drv.bar_write(BAR_ASQ, u_drv.ASQ_BASE[31:0]);
  u_drv.bar_write(BAR_ASQ + 16'd4, u_drv.ASQ_BASE[63:32]);
  u_drv.bar_write(BAR_ACQ, u_drv.ACQ_BASE[31:0]);
  u_drv.bar_write(BAR_ACQ + 16'd4, u_drv.ACQ_BASE[63:32]);
  cc_write_check("after rst_n, CC 0", 32'h0, 32'h0);
  cc_write_check("after rst_n, supported CC", supported, 32'h0);

  // first enable
  cc_enable_traffic("first enable", 1);

  // after a controller reset
  u_drv.disable_ctrl(1'b0, 100000, ok);
  check(ok, "controller reset did not finish");
  resets = u_fw.event_count(EVT_CTRL_RESET);
  check(resets == 1, $sformatf("%0d controller reset events", resets));
  cc_write_check("after the controller reset, supported CC", supported, 32'h0);
  cc_write_check("after the controller reset, CC 0", 32'h0, 32'h0);
  resets = u_fw.event_count(EVT_CTRL_RESET);
  check(resets == 1, $sformatf("%0d controller reset events after the CC writes", resets));

  // second enable
  cc_enable_traffic("second enable", 2);

  // Shutdown while disabled. The acknowledge is held back so that SHST stays 01b over the window.
  u_drv.disable_ctrl(1'b0, 100000, ok);
  check(ok, "second controller reset did not finish");
  u_fw.auto_ack = 1'b0;
  cc_write_check("shutdown while disabled", u_drv.cc_value(1'b0, 1'b0, 2'b01), 32'h4);
  check(event_with(EVT_SHUTDOWN, 24'h0, 24'h1), "shutdown event not marked normal");
  u_fw.auto_ack = 1'b1;
  u_drv.wait_csts(32'hF, 32'h8, 20000, ok);
  check(ok, "CSTS did not read SHST 10b with RDY and CFS clear after the acknowledge");
  end_idle(20000);
endtask

// TEST TABLE
initial begin
  wait (test_go);
  if (test_name == "cc_write_disabled") begin
    test_known = 1'b1;
    test_cc_write_disabled();
    test_done = 1'b1;
  end
end
