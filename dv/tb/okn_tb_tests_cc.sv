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

// SHUTDOWN DURING A CONTROLLER RESET
localparam logic [15:0] FW_MBX_EVT_POP = 16'h020;
localparam logic [15:0] FW_MBX_CTRL_ACK = 16'h040;
localparam int SHD_WAIT = 20000;
localparam int SHD_HOLD = 400;  // cycles CSTS is watched after the shutdown has settled
localparam int SHD_GAP_EARLY = 16;  // with the B response, about 26 cycles between the CC writes
localparam int SHD_GAP_LATE = 300;  // counted from the reset event reaching firmware
localparam int SHD_ONE_WRITE = -1;
localparam int SHD_SWEEP_FIRST = -4;  // cycles from the reset acknowledge to the shutdown write
localparam int SHD_SWEEP_LAST = 24;

// Firmware acknowledges by hand. Before a reset acknowledge it pops every event, or the clear
// would empty the FIFO under it.
task automatic shd_ack(input string label, input logic [1:0] bits);
  logic [31:0] value;
  logic [ 1:0] resp;
  u_fw.mbx_lock();
  if (bits[0]) begin
    forever begin
      u_fw.mbx_read_unlocked(FW_MBX_EVT_POP, 0, value, resp);
      if (!value[31]) break;
      u_fw.take_event(value);
    end
  end
  u_fw.mbx_write_unlocked(FW_MBX_CTRL_ACK, 32'(bits), 0, resp);
  u_fw.mbx_busy = 1'b0;
  u_fw.acks_sent++;
  check(resp == AXI_RESP_OKAY, $sformatf("%s: CTRL_ACK write of %b answered %0d", label, bits, resp
        ));
endtask

task automatic shd_poll(input logic [31:0] mask, input logic [31:0] value, output logic [31:0] csts,
                        output bit ok);
  longint unsigned start;
  start = cycle;
  ok = 1'b0;
  while (cycle - start < longint'(SHD_WAIT)) begin
    read_csts(csts);
    if ((csts & mask) == value) begin
      ok = 1'b1;
      return;
    end
  end
endtask

task automatic shd_wait_events(input event_kind_e kind, input int count, output bit found);
  longint unsigned start;
  start = cycle;
  while (u_fw.event_count(kind) < count && cycle - start < longint'(SHD_WAIT)) @(posedge clk);
  found = u_fw.event_count(kind) >= count;
endtask

// Shutdown events logged from index first on, each of which must be normal
function automatic int shd_shutdown_events(int first, string label);
  int count;
  count = 0;
  for (int i = first; i < u_fw.events.size(); i++) begin
    if (u_fw.events[i].kind != EVT_SHUTDOWN) continue;
    count++;
    check(!u_fw.events[i].data[0], $sformatf("%s: shutdown event marked abrupt", label));
  end
  return count;
endfunction

// The host forgets its queues once the clear has come and nothing is outstanding.
task automatic shd_forget();
  for (int i = 0; i < SHD_WAIT; i++) begin
    if (u_mem.reads_outstanding == 0 && u_mem.writes_outstanding == 0) break;
    @(posedge clk);
  end
  u_ref.ref_ctrl_reset();
  u_drv.forget_all();
endtask

// While disabled, CSTS must read expected over the window, an SQ 0 tail doorbell gets its
// register event, and nothing is fetched or issued.
task automatic shd_hold(input string label, input logic [31:0] expected);
  int taken;
  int register_before;
  int registers_seen;
  logic [31:0] csts;
  longint unsigned start;
  bit csts_bad;
  taken = u_ftl.cmds_taken;
  register_before = cc_register_events();
  cc_host_reads = 0;
  cc_watch = 1'b1;

  u_drv.bar_write(BAR_DOORBELL, CC_STRAY_TAIL);
  start = cycle;
  csts_bad = 1'b0;
  while (cycle - start < longint'(SHD_HOLD) && !csts_bad) begin
    read_csts(csts);
    if (csts[3:0] != expected[3:0]) begin
      csts_bad = 1'b1;
      tb_error($sformatf(
               "%s: CSTS %h, expected %h, %0d cycles into the window after the clear",
               label,
               csts,
               expected,
               cycle - start
               ));
    end
  end
  for (int i = 0; i < CC_EVENT_TIMEOUT && cc_register_events() == register_before; i++)
    @(posedge clk);
  cc_watch = 1'b0;

  registers_seen = cc_register_events() - register_before;
  check(registers_seen == 1, $sformatf(
        "%s: %0d invalid doorbell register events for one SQ 0 tail doorbell while disabled",
        label,
        registers_seen
        ));
  check(cc_host_reads == 0, $sformatf(
        "%s: dma_host_arvalid high in %0d cycles while disabled", label, cc_host_reads));
  check(u_ftl.cmds_taken == taken, $sformatf(
        "%s: %0d FTL commands issued while disabled", label, u_ftl.cmds_taken - taken));
endtask

// Two I/O queue pairs, traffic on both, every command completed
task automatic shd_traffic();
  for (int q = 1; q <= 2; q++) u_drv.create_io_queue(q, 64);
  for (int i = 0; i < 12; i++) random_io(1 + i % 2, 32768);
  end_idle(100000);
endtask

task automatic shd_enable(input string label);
  bit ok;
  logic [31:0] csts;
  u_drv.enable(32, 1'b0, 1'b0, 0, ok);
  check(ok, $sformatf("%s: CSTS.RDY did not set on the enable from disabled", label));
  read_csts(csts);
  check(csts[3:0] == 4'h1, $sformatf(
        "%s: CSTS %h after the enable from disabled, expected RDY 1 and SHST 00b", label, csts));
endtask

task automatic shd_enable_traffic(input string label);
  shd_enable(label);
  shd_traffic();
endtask

// A shutdown started during a controller reset, by a CC write shutdown_gap cycles after the one
// that clears CC.EN, or by that write itself with SHD_ONE_WRITE. With late set, the gap counts
// from the reset event reaching firmware.
task automatic shd_run(input string label, input int shutdown_gap, input bit late,
                       input bit shutdown_ack_first);
  bit ok;
  bit found;
  int first_event;
  int shutdown_before;
  int reset_before;
  int shutdowns;
  int resets;
  longint unsigned reset_write;
  longint unsigned shutdown_write;
  logic [31:0] csts;
  first_event = u_fw.events.size();
  shutdown_before = u_fw.event_count(EVT_SHUTDOWN);
  reset_before = u_fw.event_count(EVT_CTRL_RESET);

  // reset, then the shutdown in its drain
  if (shutdown_gap == SHD_ONE_WRITE) begin
    u_drv.bar_write(BAR_CC, u_drv.cc_value(1'b0, 1'b0, 2'b01));
    reset_write = u_drv.last_write_cycle;
  end else begin
    u_drv.bar_write(BAR_CC, u_drv.cc_value(1'b0, 1'b0, 2'b00));
    reset_write = u_drv.last_write_cycle;
    if (late) begin
      shd_wait_events(EVT_CTRL_RESET, reset_before + 1, found);
      check(found, $sformatf("%s: no controller reset event", label));
    end
    repeat (shutdown_gap) @(posedge clk);
    read_csts(csts);
    check(csts[3:0] == 4'h1, $sformatf(
          "%s: CSTS %h in the drain before the shutdown write, expected RDY 1 and SHST 00b",
          label,
          csts
          ));
    u_drv.bar_write(BAR_CC, u_drv.cc_value(1'b0, 1'b0, 2'b01));
  end
  shutdown_write = u_drv.last_write_cycle;
  read_csts(csts);
  $display("shutdown_in_reset %s: shutdown write %0d cycles after the reset write", label,
           shutdown_write - reset_write);
  check(csts[3:0] == 4'h5, $sformatf(
        "%s: CSTS %h after the shutdown write, expected RDY 1 and SHST 01b", label, csts));

  // both acknowledges, in the order of the run
  if (shutdown_ack_first) begin
    shd_ack(label, 2'b10);
    shd_poll(32'hC, 32'h8, csts, ok);
    check(ok && csts[3:0] == 4'h9, $sformatf(
          "%s: CSTS %h after the shutdown acknowledge in the drain, expected RDY 1 and SHST 10b",
          label,
          csts
          ));
    shd_ack(label, 2'b01);
    check(u_fw.event_count(EVT_SHUTDOWN) == shutdown_before, $sformatf(
          "%s: shutdown event reached firmware before the clear", label));
    shd_poll(32'h3, 32'h0, csts, ok);
    check(ok, $sformatf("%s: CSTS.RDY did not clear after the reset acknowledge", label));
    check(csts[3:0] == 4'h8, $sformatf(
          "%s: CSTS %h at the clear, expected SHST 10b with RDY 0 and CFS 0", label, csts));
    shd_wait_events(EVT_SHUTDOWN, shutdown_before + 1, found);
    check(found, $sformatf("%s: no shutdown event after the clear", label));
  end else begin
    shd_ack(label, 2'b01);
    check(u_fw.event_count(EVT_SHUTDOWN) == shutdown_before, $sformatf(
          "%s: shutdown event reached firmware before the clear", label));
    shd_poll(32'h3, 32'h0, csts, ok);
    check(ok, $sformatf("%s: CSTS.RDY did not clear after the reset acknowledge", label));
    check(csts[3:0] == 4'h4, $sformatf(
          "%s: CSTS %h at the clear, expected SHST 01b with RDY 0 and CFS 0", label, csts));
    shd_wait_events(EVT_SHUTDOWN, shutdown_before + 1, found);
    check(found, $sformatf("%s: no shutdown event after the clear", label));
    shd_ack(label, 2'b10);
    shd_poll(32'hC, 32'h8, csts, ok);
    check(ok && csts[3:0] == 4'h8, $sformatf(
          "%s: CSTS %h after the shutdown acknowledge that followed the clear, expected SHST 10b",
          label,
          csts
          ));
  end
  shd_forget();

  // shutdown kept while disabled
  shd_hold(label, 32'h8);
  shutdowns = shd_shutdown_events(first_event, label);
  resets = u_fw.event_count(EVT_CTRL_RESET) - reset_before;
  check(shutdowns == 1, $sformatf("%s: %0d shutdown events, expected 1", label, shutdowns));
  check(resets == 1, $sformatf("%s: %0d controller reset events, expected 1", label, resets));
  u_fw.reset_ack_owed = 1'b0;
  u_fw.shutdown_ack_owed = 1'b0;
endtask

// FTL abort request fall, logged to place the swept shutdown write against the clear
bit shd_abort_before;
longint unsigned shd_abort_fall;

always @(posedge clk) begin
  if (shd_abort_before && !nvme_ftl_abort_req) shd_abort_fall <= cycle;
  shd_abort_before <= nvme_ftl_abort_req;
end

// The shutdown write is moved across the clear in steps of one cycle against the reset
// acknowledge. Taken before the clear or after it, the shutdown must be in force after it and
// report one event.
task automatic shd_sweep_run(input int offset);
  string label;
  bit ok;
  bit found;
  int first_event;
  int shutdown_before;
  int reset_before;
  int shutdowns;
  int resets;
  longint unsigned shutdown_write;
  logic [31:0] write_csts;
  logic [31:0] csts;
  label = $sformatf("shutdown write at offset %0d to the reset acknowledge", offset);
  first_event = u_fw.events.size();
  shutdown_before = u_fw.event_count(EVT_SHUTDOWN);
  reset_before = u_fw.event_count(EVT_CTRL_RESET);

  // reset, then the acknowledge and the shutdown write together
  u_drv.bar_write(BAR_CC, u_drv.cc_value(1'b0, 1'b0, 2'b00));
  shd_wait_events(EVT_CTRL_RESET, reset_before + 1, found);
  check(found, $sformatf("%s: no controller reset event", label));
  fork
    begin
      repeat (offset < 0 ? -offset : 0) @(posedge clk);
      shd_ack(label, 2'b01);
    end
    begin
      repeat (offset > 0 ? offset : 0) @(posedge clk);
      u_drv.bar_write(BAR_CC, u_drv.cc_value(1'b0, 1'b0, 2'b01));
      shutdown_write = u_drv.last_write_cycle;
      read_csts(write_csts);
    end
  join
  shd_poll(32'h3, 32'h0, csts, ok);
  check(ok, $sformatf("%s: CSTS.RDY did not clear after the reset acknowledge", label));
  $display("shutdown_in_reset %s: write %0d cycles after the FTL abort request fell, CSTS %h",
           label, longint'(shutdown_write) - longint'(shd_abort_fall), write_csts);
  check(write_csts[3:2] == 2'b01, $sformatf(
        "%s: CSTS %h after the shutdown write, expected SHST 01b", label, write_csts));

  // acknowledge once the event is in
  shd_wait_events(EVT_SHUTDOWN, shutdown_before + 1, found);
  check(found, $sformatf("%s: no shutdown event", label));
  read_csts(csts);
  check(csts[3:0] == 4'h4, $sformatf(
        "%s: CSTS %h after the clear, expected SHST 01b with RDY 0 and CFS 0", label, csts));
  shd_ack(label, 2'b10);
  shd_poll(32'hC, 32'h8, csts, ok);
  check(ok && csts[3:0] == 4'h8, $sformatf(
        "%s: CSTS %h after the shutdown acknowledge, expected SHST 10b with RDY 0", label, csts));
  shd_forget();

  shd_hold(label, 32'h8);
  shutdowns = shd_shutdown_events(first_event, label);
  resets = u_fw.event_count(EVT_CTRL_RESET) - reset_before;
  check(shutdowns == 1, $sformatf("%s: %0d shutdown events, expected 1", label, shutdowns));
  check(resets == 1, $sformatf("%s: %0d controller reset events, expected 1", label, resets));
  u_fw.reset_ack_owed = 1'b0;
  u_fw.shutdown_ack_owed = 1'b0;
endtask

// A shutdown written while ready and complete when CC.EN is cleared ends at the clear. CC.SHN
// writes in the drain change nothing, and an acknowledge after the clear is ignored.
task automatic shd_in_force_at_reset(input string label);
  bit ok;
  bit found;
  int first_event;
  int shutdown_before;
  int shutdowns;
  logic [31:0] csts;
  first_event = u_fw.events.size();
  shutdown_before = u_fw.event_count(EVT_SHUTDOWN);

  // shutdown while ready
  u_drv.bar_write(BAR_CC, u_drv.cc_value(1'b1, 1'b0, 2'b01));
  read_csts(csts);
  check(csts[3:0] == 4'h5, $sformatf(
        "%s: CSTS %h after the shutdown write, expected RDY 1 and SHST 01b", label, csts));
  shd_wait_events(EVT_SHUTDOWN, shutdown_before + 1, found);
  check(found, $sformatf("%s: no shutdown event", label));
  shd_ack(label, 2'b10);
  shd_poll(32'hC, 32'h8, csts, ok);
  check(ok && csts[3:0] == 4'h9, $sformatf(
        "%s: CSTS %h after the shutdown acknowledge, expected RDY 1 and SHST 10b", label, csts));

  // reset with CC.SHN kept at 01b, and a second CC.SHN write in the drain
  u_drv.bar_write(BAR_CC, u_drv.cc_value(1'b0, 1'b0, 2'b01));
  repeat (SHD_GAP_EARLY) @(posedge clk);
  u_drv.bar_write(BAR_CC, u_drv.cc_value(1'b0, 1'b0, 2'b01));
  read_csts(csts);
  check(csts[3:0] == 4'h9, $sformatf(
        "%s: CSTS %h in the drain, expected RDY 1 and SHST 10b", label, csts));
  shd_ack(label, 2'b01);
  shd_poll(32'h3, 32'h0, csts, ok);
  check(ok, $sformatf("%s: CSTS.RDY did not clear after the reset acknowledge", label));
  read_csts(csts);
  check(csts[3:0] == 4'h0, $sformatf(
        "%s: CSTS %h after the clear, expected SHST 00b with RDY 0 and CFS 0", label, csts));
  shd_ack(label, 2'b10);
  shd_forget();

  shd_hold(label, 32'h0);
  shutdowns = shd_shutdown_events(first_event, label);
  check(shutdowns == 1, $sformatf("%s: %0d shutdown events, expected 1", label, shutdowns));
  u_fw.reset_ack_owed = 1'b0;
  u_fw.shutdown_ack_owed = 1'b0;
endtask

// An enable written in the drain after a shutdown started there takes effect at the clear with
// the shutdown in force, and the next controller reset ends it.
task automatic shd_enable_in_reset(input string label);
  bit ok;
  bit found;
  int cid;
  int first_event;
  int shutdown_before;
  int reset_before;
  int enabled_before;
  int shutdown_index;
  int enabled_index;
  int forwarded;
  int taken;
  int shutdowns;
  int resets;
  logic [31:0] csts;
  longint unsigned start;
  bit csts_bad;
  first_event = u_fw.events.size();
  shutdown_before = u_fw.event_count(EVT_SHUTDOWN);
  reset_before = u_fw.event_count(EVT_CTRL_RESET);
  enabled_before = u_fw.event_count(EVT_ENABLED);

  // reset, shutdown and enable
  u_drv.bar_write(BAR_CC, u_drv.cc_value(1'b0, 1'b0, 2'b00));
  repeat (SHD_GAP_EARLY) @(posedge clk);
  u_drv.bar_write(BAR_CC, u_drv.cc_value(1'b0, 1'b0, 2'b01));
  u_drv.bar_write(BAR_CC, u_drv.cc_value(1'b1, 1'b0, 2'b00));
  read_csts(csts);
  check(csts[3:0] == 4'h5, $sformatf(
        "%s: CSTS %h after the enable in the drain, expected RDY 1 and SHST 01b", label, csts));
  shd_ack(label, 2'b01);
  check(u_fw.event_count(EVT_SHUTDOWN) == shutdown_before, $sformatf(
        "%s: shutdown event reached firmware before the clear", label));

  // The RDY 0 of the clear lasts a few cycles only, so the shutdown event marks the clear here.
  shd_wait_events(EVT_SHUTDOWN, shutdown_before + 1, found);
  check(found, $sformatf("%s: no shutdown event after the clear", label));
  shd_poll(32'h3, 32'h1, csts, ok);
  check(ok && csts[3:0] == 4'h5, $sformatf(
        "%s: CSTS %h after the clear, expected RDY 1 and SHST 01b", label, csts));

  // shutdown event ahead of the enabled event
  shd_wait_events(EVT_ENABLED, enabled_before + 1, found);
  check(found, $sformatf("%s: no controller enabled event", label));
  shutdown_index = -1;
  enabled_index  = -1;
  for (int i = first_event; i < u_fw.events.size(); i++) begin
    if (u_fw.events[i].kind == EVT_SHUTDOWN && shutdown_index < 0) shutdown_index = i;
    if (u_fw.events[i].kind == EVT_ENABLED && enabled_index < 0) enabled_index = i;
  end
  check(shutdown_index >= 0 && shutdown_index < enabled_index, $sformatf(
        "%s: enabled event at %0d ahead of the shutdown event at %0d in the event log",
        label,
        enabled_index,
        shutdown_index
        ));
  shd_ack(label, 2'b10);
  shd_poll(32'hC, 32'h8, csts, ok);
  check(ok && csts[3:0] == 4'h9, $sformatf(
        "%s: CSTS %h after the shutdown acknowledge, expected RDY 1 and SHST 10b", label, csts));

  // ready, and nothing admitted
  shd_forget();
  u_drv.admin_state(32, 32);
  u_ref.ref_admin_enabled(32, 32);
  forwarded = u_fw.forwarded;
  taken = u_ftl.cmds_taken;
  cc_host_reads = 0;
  cc_watch = 1'b1;
  u_drv.submit(.sqid(0), .opcode(8'h06), .nsid(0), .cid(cid));
  start = cycle;
  csts_bad = 1'b0;
  while (cycle - start < longint'(SHD_HOLD) && !csts_bad) begin
    read_csts(csts);
    if (csts[3:0] != 4'h9) begin
      csts_bad = 1'b1;
      tb_error($sformatf(
               "%s: CSTS %h with the admin SQ rung, expected RDY 1 and SHST 10b", label, csts));
    end
  end
  cc_watch = 1'b0;
  check(cc_host_reads == 0, $sformatf(
        "%s: dma_host_arvalid high in %0d cycles with the shutdown in force", label, cc_host_reads
        ));
  check(u_fw.forwarded == forwarded, $sformatf(
        "%s: admin command forwarded with the shutdown in force", label));
  check(u_ftl.cmds_taken == taken, $sformatf(
        "%s: FTL command issued with the shutdown in force", label));

  // the next controller reset ends the shutdown
  u_drv.bar_write(BAR_CC, u_drv.cc_value(1'b0, 1'b0, 2'b00));
  shd_ack(label, 2'b01);
  shd_poll(32'h3, 32'h0, csts, ok);
  check(ok, $sformatf("%s: CSTS.RDY did not clear after the second reset acknowledge", label));
  read_csts(csts);
  check(csts[3:0] == 4'h0, $sformatf(
        "%s: CSTS %h after the second clear, expected SHST 00b with RDY 0 and CFS 0", label, csts));
  shd_forget();

  shd_hold(label, 32'h0);
  shutdowns = shd_shutdown_events(first_event, label);
  resets = u_fw.event_count(EVT_CTRL_RESET) - reset_before;
  check(shutdowns == 1, $sformatf("%s: %0d shutdown events, expected 1", label, shutdowns));
  check(resets == 2, $sformatf("%s: %0d controller reset events, expected 2", label, resets));
  u_fw.reset_ack_owed = 1'b0;
  u_fw.shutdown_ack_owed = 1'b0;
endtask

task automatic test_shutdown_in_reset();
  string label;
  int gaps[3];
  bit lates[3];
  string names[3];
  string orders[2];
  gaps   = '{SHD_GAP_EARLY, SHD_GAP_LATE, SHD_ONE_WRITE};
  lates  = '{1'b0, 1'b1, 1'b0};
  names  = '{"early shutdown write", "late shutdown write", "one write"};
  orders = '{"shutdown acknowledge first", "reset acknowledge first"};
  bring_up();
  u_fw.auto_ack = 1'b0;
  shd_traffic();

  // three starts, each with both acknowledge orders
  for (int variant = 0; variant < 3; variant++) begin
    for (int order = 0; order < 2; order++) begin
      label = {names[variant], ", ", orders[order]};
      shd_run(label, gaps[variant], lates[variant], order == 0);
      shd_enable_traffic(label);
    end
  end

  // shutdown write across the clear
  for (int offset = SHD_SWEEP_FIRST; offset <= SHD_SWEEP_LAST; offset++) begin
    shd_sweep_run(offset);
    shd_enable("sweep");
  end
  shd_traffic();

  shd_in_force_at_reset("shutdown in force at the reset");
  shd_enable_traffic("shutdown in force at the reset");
  shd_enable_in_reset("enable in the drain");
  shd_enable_traffic("enable in the drain");
  u_fw.auto_ack = 1'b1;
endtask

// TEST TABLE
initial begin
  wait (test_go);
  if (test_name == "cc_write_disabled") begin
    test_known = 1'b1;
    test_cc_write_disabled();
    test_done = 1'b1;
  end
  if (test_name == "shutdown_in_reset") begin
    test_known = 1'b1;
    test_shutdown_in_reset();
    test_done = 1'b1;
  end
end
