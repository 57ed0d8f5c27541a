localparam int MIX_TENANTS = 6;  // I/O SQs 1 to 6, group q - 1 each
localparam int MIX_ADMIN_QUEUE = 9;  // created and deleted through admin commands
localparam int MIX_EPOCHS = 4;
localparam int MIX_FW_SLOTS = 3;  // one held as a spare for the window probe
localparam int MIX_FW_WORKERS = 3;
localparam int MIX_FW_ERROR_CASES = 6;
localparam longint unsigned MIX_ERROR_BASE = 64'h0000_0030_0000_0000;  // error pages, never reused
localparam longint unsigned MIX_WATCHDOG = 64'd1_200_000;
localparam int MIX_WAIT = 200000;
localparam logic [7:0] MIX_OPC_DELETE_SQ = 8'h00;
localparam logic [7:0] MIX_OPC_CREATE_SQ = 8'h01;
localparam logic [7:0] MIX_OPC_DELETE_CQ = 8'h04;
localparam logic [7:0] MIX_OPC_CREATE_CQ = 8'h05;

typedef enum int {
  MIX_CC_EN,
  MIX_SHUTDOWN,
  MIX_RST_N
} mix_event_e;

bit mix_run;
bit mix_wrr;
int mix_running;
int mix_spare;
int mix_error_serial;
int mix_fw_error_serial;
int mix_fast_errors;
int mix_fw_errors;
int mix_admin_cycles;
int mix_events[3];
bit mix_admin_busy;  // an admin SQ entry is written and not yet rung
int mix_tasks_lost;  // tasks in flight at rst_n, which never get a done event

// Entries of the admin SQ are rung in order, so an entry written with its ring held back must
// not be rung early by another writer.
task automatic mix_admin_take();
  while (mix_admin_busy) @(posedge clk);
  mix_admin_busy = 1'b1;
endtask

function automatic void mix_note(string text);
  $display("MIX [%0d] %s", cycle, text);
  $fflush;
endfunction

// FAST PATH TRAFFIC
// Errors sit on pages of their own that no later command uses, so a range never outlives its
// command.
task automatic mix_fast_error(input int q);
  longint unsigned page;
  longint unsigned slba;
  int cid;
  int kind;
  mix_error_serial++;
  page = MIX_ERROR_BASE + 64'h4000 * longint'(mix_error_serial);
  slba = longint'($urandom % 100000);
  kind = int'($urandom % 3);
  if (kind < 2) begin
    u_mem.add_error(page, PAGE_BYTES, 1'b0, kind == 0 ? AXI_RESP_SLVERR : AXI_RESP_DECERR, -1);
    u_drv.submit(.sqid(q), .opcode(OPC_WRITE), .nsid(NS_SMALL), .slba(slba), .nlb(7),
                 .raw_prp(1'b1), .raw_prp1(page), .raw_prp2(64'd0),
                 .exp_sc(int'(SC_DATA_XFER_ERROR)), .cid(cid));
  end else begin
    u_mem.write_qword(page + 64'h1000, page + 64'h2000);
    u_mem.write_qword(page + 64'h1008, page + 64'h3000);
    u_mem.add_error(page + 64'h1000, PAGE_BYTES, 1'b0, AXI_RESP_SLVERR, -1);
    u_drv.submit(.sqid(q), .opcode(OPC_READ), .nsid(NS_SMALL), .slba(slba), .nlb(23),
                 .raw_prp(1'b1), .raw_prp1(page), .raw_prp2(page + 64'h1000),
                 .exp_sc(int'(SC_DATA_XFER_ERROR)), .cid(cid));
  end
  mix_fast_errors++;
endtask

task automatic mix_fast_io(input int q);
  int cid;
  int nsid;
  int shape;
  int block_bytes;
  int room;
  int bytes;
  int offset;
  int pad;
  logic [7:0] opcode;
  longint unsigned slba;
  shape = int'($urandom % 24);
  if (shape == 0) begin
    u_drv.submit(.sqid(q), .opcode(OPC_FLUSH),
                 .nsid(($urandom % 2 == 0) ? NS_SMALL : int'(NSID_ALL)), .cid(cid));
    return;
  end
  if (shape == 1) begin
    mix_fast_error(q);
    return;
  end

  opcode = ($urandom % 2 == 0) ? OPC_READ : OPC_WRITE;
  nsid = ($urandom % 4 == 0) ? NS_LARGE : NS_SMALL;
  block_bytes = nsid == NS_LARGE ? 4096 : 512;
  offset = ($urandom % 3 == 0) ? 0 : 4 * int'($urandom % 1024);
  slba = longint'($urandom % 100000);
  pad = 0;

  // PRP1 alone, PRP1 and PRP2, or a list that may chain
  if (shape < 10) begin
    room = PAGE_BYTES - offset;
    if (room < block_bytes) begin
      offset = 0;
      room   = PAGE_BYTES;
    end
    bytes = block_bytes * (1 + int'($urandom % (room / block_bytes)));
  end else if (shape < 15) begin
    bytes = PAGE_BYTES + block_bytes * int'($urandom % (PAGE_BYTES / block_bytes));
    if (offset + bytes > 2 * PAGE_BYTES) offset = 0;
  end else begin
    bytes = PAGE_BYTES * (2 + int'($urandom % 15));
    pad   = int'($urandom % 3);
  end
  if (shape == 2) slba = nsid == NS_LARGE ? NS_LARGE_BLOCKS : NS_SMALL_BLOCKS;
  u_drv.submit(.sqid(q), .opcode(opcode), .nsid(nsid), .slba(slba), .nlb(bytes / block_bytes - 1),
               .prp1_offset(offset), .list_pad(pad), .cid(cid));
endtask

task automatic mix_tenant(input int q);
  while (mix_run) begin
    if (u_drv.sq_outstanding[q] < 6) mix_fast_io(q);
    repeat (1 + $urandom % 150) @(posedge clk);
  end
  mix_running--;
endtask

// FIRMWARE DATA COMMANDS
task automatic mix_fw_clean();
  logic [7:0] opcode;
  int bytes;
  int cid;
  int key;
  case ($urandom % 5)
    0: opcode = FW_OPC_IDENTIFY;
    1: opcode = FW_OPC_GET_LOG_PAGE;
    2: opcode = FW_OPC_IMAGE_DOWNLOAD;
    3: opcode = FW_OPC_VENDOR_TO_DEVICE;
    default: opcode = FW_OPC_VENDOR_TO_HOST;
  endcase
  bytes = opcode == FW_OPC_IDENTIFY ? PAGE_BYTES : 4 * (1 + int'($urandom % 2560));
  mix_admin_take();
  fw_data_cmd(opcode, bytes, 4 * int'($urandom % 1024), int'($urandom % 3), .cid(cid), .key(key));
  mix_admin_busy = 1'b0;
endtask

// The failing task is the one the injected response or PRP entry meets first.
task automatic mix_fw_error(input int index);
  int cid;
  int key;
  logic [14:0] xfer_error;
  logic [14:0] prp_error;
  xfer_error = dnr_status(SC_DATA_XFER_ERROR);
  prp_error  = dnr_status(SC_INVALID_PRP_OFFSET);
  mix_admin_take();
  case (index)
    0: begin
      fw_data_cmd(FW_OPC_IDENTIFY, PAGE_BYTES, 'h100, .exp_status(xfer_error), .ring(1'b0),
                  .cid(cid), .key(key));
      u_mem.add_error(u_drv.cmd_page[longint'(key)*512+1], PAGE_BYTES, 1'b1, AXI_RESP_SLVERR, -1);
      u_ref.ref_task_expect(cid, 0, 1);
    end
    1: begin
      fw_data_cmd(FW_OPC_GET_LOG_PAGE, 12288, 'h200, .exp_status(xfer_error), .ring(1'b0),
                  .cid(cid), .key(key));
      u_mem.add_error(u_drv.cmd_list[longint'(key)*512], PAGE_BYTES, 1'b0, AXI_RESP_SLVERR, -1);
      u_ref.ref_task_expect(cid, 0, 1);
    end
    2: begin
      fw_data_cmd(FW_OPC_IMAGE_DOWNLOAD, 8192, 0, .exp_status(xfer_error), .ring(1'b0), .cid(cid),
                  .key(key));
      u_mem.add_error(u_drv.cmd_page[longint'(key)*512+1], PAGE_BYTES, 1'b0, AXI_RESP_SLVERR, -1);
      u_ref.ref_task_expect(cid, 4096, 1);
    end
    3: begin
      fw_data_cmd(FW_OPC_VENDOR_TO_HOST, 8192, 0, .exp_status(xfer_error), .ring(1'b0), .cid(cid),
                  .key(key));
      u_mem.add_error(u_drv.cmd_page[longint'(key)*512+1], PAGE_BYTES, 1'b1, AXI_RESP_DECERR, -1);
      u_ref.ref_task_expect(cid, 4096, 1);
    end
    4: begin
      fw_data_cmd(FW_OPC_GET_LOG_PAGE, 12288, 0, .bad_entry(2), .exp_status(prp_error), .ring(1'b0),
                  .cid(cid), .key(key));
    end
    default: begin
      fw_data_cmd(FW_OPC_IDENTIFY, PAGE_BYTES, 'h102, .exp_status(prp_error), .ring(1'b0),
                  .cid(cid), .key(key));
    end
  endcase
  u_drv.ring_sq(0);
  mix_admin_busy = 1'b0;
  mix_fw_errors++;
endtask

task automatic mix_fw_feed();
  int serial;
  serial = 0;
  while (mix_run) begin
    if (u_drv.sq_outstanding[0] < MIX_FW_SLOTS) begin
      if (serial % 4 == 1) begin
        mix_fw_error(mix_fw_error_serial % MIX_FW_ERROR_CASES);
        mix_fw_error_serial++;
      end else begin
        mix_fw_clean();
      end
      serial++;
    end
    repeat (200 + $urandom % 1500) @(posedge clk);
  end
  mix_running--;
endtask

task automatic mix_start();
  mix_run = 1'b1;
  mix_running = MIX_TENANTS + 1;
  for (int q = 1; q <= MIX_TENANTS; q++) begin
    automatic int sqid = q;
    fork
      mix_tenant(sqid);
    join_none
  end
  fork
    mix_fw_feed();
  join_none
endtask

task automatic mix_stop();
  longint unsigned start;
  mix_run = 1'b0;
  start   = cycle;
  while (mix_running != 0 && cycle - start < longint'(MIX_WAIT)) @(posedge clk);
  check(mix_running == 0, $sformatf("%0d traffic processes still submitting", mix_running));
endtask

// QUEUES THROUGH THE ADMIN SQ
task automatic mix_admin_wait(input int cid, input string what);
  longint unsigned start;
  start = cycle;
  while (u_drv.cmds.exists(
      u_drv.cmd_key(0, cid)
  ) && cycle - start < longint'(MIX_WAIT))
    @(posedge clk);
  check(!u_drv.cmds.exists(u_drv.cmd_key(0, cid)), $sformatf(
        "%s got no CQE within %0d cycles", what, MIX_WAIT));
endtask

task automatic mix_admin_cycle(input int q);
  int cid;
  int entries;
  logic [31:0] cdw10;
  logic [31:0] cdw11;
  longint unsigned start;
  entries = 8 << ($urandom % 4);
  cdw10 = {16'(entries - 1), 16'(q)};

  // CQ on vector 0, taken by the host as soon as firmware has created it
  u_drv.cq_base[q] = u_drv.IO_CQ_BASE + 64'h1_0000 * longint'(q);
  u_drv.cq_entries[q] = entries;
  u_drv.cq_head[q] = 0;
  u_drv.cq_phase[q] = 1'b1;
  u_drv.cq_head_db[q] = 0;
  u_drv.cq_shadow_tail[q] = 0;
  u_drv.cq_shadow_phase[q] = 1'b1;
  u_drv.cq_vector[q] = 0;
  u_drv.cq_mode[q] = u_drv.CQ_BATCH;
  u_mem.free_range(u_drv.cq_base[q], 16 * longint'(entries));
  u_mem.register_cq(q, u_drv.cq_base[q], entries, 0);
  u_drv.cq_on[q] = 1'b1;
  cdw11 = 32'h3;
  mix_admin_take();
  u_drv.submit(.sqid(0), .opcode(MIX_OPC_CREATE_CQ), .nsid(0), .raw_prp(1'b1),
               .raw_prp1(u_drv.cq_base[q]), .cdw10(cdw10), .cdw11(cdw11), .cid(cid));
  mix_admin_busy = 1'b0;
  mix_admin_wait(cid, $sformatf("Create I/O CQ %0d", q));

  // SQ, medium priority. Opcode 01h carries CDW10 and CDW11 in the SLBA field of the driver.
  u_drv.sq_base[q] = u_drv.IO_SQ_BASE + 64'h4_0000 * longint'(q);
  u_drv.sq_entries[q] = entries;
  u_drv.sq_tail[q] = 0;
  u_drv.sq_head[q] = 0;
  u_drv.sq_written[q] = 0;
  u_drv.sq_passed[q] = 0;
  u_drv.sq_landed[q] = 0;
  u_drv.sq_flight_peak[q] = 0;
  u_drv.sq_cq[q] = q;
  cdw11 = {16'(q), 13'b0, 2'd2, 1'b1};
  mix_admin_take();
  u_drv.submit(.sqid(0), .opcode(MIX_OPC_CREATE_SQ), .nsid(0), .slba({cdw11, cdw10}),
               .raw_prp(1'b1), .raw_prp1(u_drv.sq_base[q]), .cid(cid));
  mix_admin_busy = 1'b0;
  mix_admin_wait(cid, $sformatf("Create I/O SQ %0d", q));
  u_drv.sq_on[q] = 1'b1;

  for (int i = 0; i < 8; i++) mix_fast_io(q);
  start = cycle;
  while (u_drv.sq_outstanding[q] != 0 && cycle - start < longint'(MIX_WAIT)) @(posedge clk);
  check(u_drv.sq_outstanding[q] == 0, $sformatf(
        "%0d commands of SQ %0d not done before its delete", u_drv.sq_outstanding[q], q));

  // Firmware stops the SQ and polls Q_INFLIGHT, which the last CQE B responses bring to zero.
  mix_admin_take();
  u_drv.submit(.sqid(0), .opcode(MIX_OPC_DELETE_SQ), .nsid(0), .cdw10(32'(q)), .cid(cid));
  mix_admin_busy = 1'b0;
  mix_admin_wait(cid, $sformatf("Delete I/O SQ %0d", q));
  u_drv.sq_on[q] = 1'b0;
  mix_admin_take();
  u_drv.submit(.sqid(0), .opcode(MIX_OPC_DELETE_CQ), .nsid(0), .cdw10(32'(q)), .cid(cid));
  mix_admin_busy = 1'b0;
  mix_admin_wait(cid, $sformatf("Delete I/O CQ %0d", q));
  u_drv.cq_on[q] = 1'b0;
  u_mem.unregister_cq(q);
  mix_admin_cycles++;
endtask

// BRING-UP
// After rst_n the FTL holds all 16 grants, so Reads on SQ 1 bring it back within its share
// before SLOT_ALLOC is held to the strict rule.
task automatic mix_bring_up(input bit power);
  bit ok;
  int sizes[4] = '{16, 64, 256, 1024};
  mix_wrr = 1'($urandom % 2);
  u_fw.alloc_strict = 1'b0;
  if (power) begin
    bring_up(mix_wrr);
    u_fw.set_slot_limit(MIX_FW_SLOTS);
  end else begin
    u_drv.enable(32, mix_wrr, 1'b0, 0, ok);
  end
  u_fw.set_arb(3, 2, 1, int'($urandom % 8));
  u_fw.data_workers = MIX_FW_WORKERS;
  u_fw.check_rows = 2;
  u_fw.data_on = 1'b1;
  u_fw.queue_admin_on = 1'b1;
  for (int q = 1; q <= MIX_TENANTS; q++) begin
    u_drv.create_io_queue(q, sizes[$urandom%4], q == 1 ? 0 : 1 + q % 3, q - 1);
    u_drv.cq_mode[q]  = ($urandom % 3 == 0) ? u_drv.CQ_ONE : u_drv.CQ_BATCH;
    u_drv.cq_delay[q] = int'($urandom % 40);
  end
  if (power) begin
    for (int i = 0; i < 4; i++) io(1, OPC_READ, 16384, 0, NS_SMALL, 64'(900000 + i * 32));
    u_drv.wait_idle(MIX_WAIT, ok);
    check(ok, "Reads before the mixed traffic did not finish");
  end
  u_fw.alloc_strict = 1'b1;
  u_fw.take_spare_slot(mix_spare);
  check(mix_spare >= 0, "no spare firmware slot for the window probe");
  mix_note($sformatf("enabled, CC.AMS %0d, spare slot %0d", mix_wrr, mix_spare));
endtask

function automatic bit mix_event_after(int index, event_kind_e kind, logic [23:0] data,
                                       logic [23:0] mask);
  for (int i = index; i < u_fw.events.size(); i++) begin
    if (u_fw.events[i].kind == kind && (u_fw.events[i].data & mask) == (data & mask)) return 1'b1;
  end
  return 1'b0;
endfunction

task automatic mix_wait_event(input int index, input event_kind_e kind, input logic [23:0] data,
                              input logic [23:0] mask, input int timeout, output bit found);
  longint unsigned start;
  start = cycle;
  found = mix_event_after(index, kind, data, mask);
  while (!found && cycle - start < longint'(timeout)) begin
    @(posedge clk);
    found = mix_event_after(index, kind, data, mask);
  end
endtask

// CONTROLLER RESET
// The host holds BAR0 from its CC write on, so that the SQ 1 tail doorbell goes out on the first
// edge after the FTL abort request falls. It writes the tail the block already has, which the
// reference model takes as no change, and the cleared queue must ignore it with an invalid
// doorbell register event.
task automatic mix_doorbell_probe(output longint unsigned fall_cycle,
                                  output longint unsigned accept_cycle, output bit done);
  longint unsigned start;
  bit aw_done;
  bit w_done;
  done = 1'b0;
  fall_cycle = 0;
  accept_cycle = 0;
  u_drv.bar_lock();
  u_drv.bar_write_locked(BAR_CC, u_drv.cc_value(1'b0, mix_wrr, 2'b00));
  start = cycle;
  while (!nvme_ftl_abort_req && cycle - start < longint'(MIX_WAIT)) @(posedge clk);
  while (nvme_ftl_abort_req && cycle - start < longint'(2 * MIX_WAIT)) @(posedge clk);
  if (nvme_ftl_abort_req || cycle - start >= longint'(2 * MIX_WAIT)) begin
    u_drv.bar_busy = 1'b0;
    return;
  end
  fall_cycle = cycle;

  u_drv.host_bar_awvalid <= 1'b1;
  u_drv.host_bar_aw <= '{addr: BAR_DOORBELL + 16'd8, prot: 3'b000};
  u_drv.host_bar_wvalid <= 1'b1;
  u_drv.host_bar_w <= '{data: 32'(u_drv.sq_tail[1]), strb: 4'hF};
  aw_done = 1'b0;
  w_done  = 1'b0;
  while (!aw_done || !w_done) begin
    @(posedge clk);
    if (host_bar_awvalid && bar_host_awready) begin
      aw_done = 1'b1;
      u_drv.host_bar_awvalid <= 1'b0;
    end
    if (host_bar_wvalid && bar_host_wready) begin
      w_done = 1'b1;
      accept_cycle = cycle;
      u_drv.host_bar_wvalid <= 1'b0;
    end
  end
  u_drv.host_bar_bready <= 1'b1;
  do @(posedge clk); while (!bar_host_bvalid);
  u_drv.host_bar_bready <= 1'b0;
  u_drv.bar_busy = 1'b0;
  done = 1'b1;
endtask

task automatic mix_ctrl_reset();
  bit ok;
  bit found;
  bit armed;
  bit probed;
  int slot;
  int first_event;
  logic [1:0] resp;
  logic [1:0] resp_before;
  logic [31:0] data;
  logic [31:0] held_before;
  logic [31:0] value;
  longint unsigned start;
  longint unsigned fall_cycle;
  longint unsigned accept_cycle;
  u_fw.alloc_strict = 1'b0;
  first_event = u_fw.events.size();
  $display(
      "MIX [%0d] CC.EN cleared with %0d host reads, %0d writes, %0d FTL tags, %0d tasks in flight",
      cycle, u_mem.reads_outstanding, u_mem.writes_outstanding, u_ftl.cmds.size(),
      u_fw.tasks_posted - u_fw.tasks_done);
  $fflush;

  u_fw.auto_ack = 1'b0;
  fork
    mix_doorbell_probe(fall_cycle, accept_cycle, probed);
    begin
      mix_wait_event(first_event, EVT_CTRL_RESET, 24'h0, 24'h0, MIX_WAIT, found);
      if (found) u_fw.ack_reset_and_probe(held_before, slot, resp_before, resp, data, armed);
    end
  join
  u_fw.auto_ack = 1'b1;
  u_drv.disable_ctrl(mix_wrr, 2 * MIX_WAIT, ok);

  check(found, "no controller reset event");
  check(found && armed, "the FTL abort request was low when firmware acknowledged");
  check(found && slot >= 0, $sformatf(
        "no held slot without a task at the reset, held %h", held_before));
  check(!found || slot < 0 || resp_before == AXI_RESP_OKAY, $sformatf(
        "SLOT_DATA of held slot %0d during the reset answered %0d", slot, resp_before));
  check(!found || slot < 0 || (resp == AXI_RESP_SLVERR && data == 0), $sformatf(
        "SLOT_DATA of slot %0d on the first edge after the reset answered %0d with %h",
        slot,
        resp,
        data
        ));
  check(probed, "the FTL abort request did not rise and fall after CC.EN cleared");
  if (probed) begin
    $display("MIX [%0d] SQ 1 doorbell accepted %0d cycles after the abort request fell", cycle,
             accept_cycle - fall_cycle);
    $fflush;
    mix_wait_event(first_event, EVT_DB_REGISTER, 24'h001, 24'h1FF, 20000, found);
    check(
        found,
        "SQ 1 doorbell on the first edge after the reset gave no invalid doorbell register event");
  end

  u_fw.config_read(FW_MBX_SLOT_HELD, value);
  check(value == 0, $sformatf("SLOT_HELD reads %h after the controller reset", value));
  start = cycle;
  while (u_fw.tasks_posted - u_fw.tasks_done != mix_tasks_lost && cycle - start < 20000)
    @(posedge clk);
  check(u_fw.tasks_posted - u_fw.tasks_done == mix_tasks_lost, $sformatf(
        "%0d tasks posted and %0d done events after the controller reset, %0d lost at rst_n",
        u_fw.tasks_posted,
        u_fw.tasks_done,
        mix_tasks_lost
        ));
  start = cycle;
  do u_fw.config_read(FW_MBX_TASK_BUSY, value); while (value[3:0] != 0 && cycle - start < 20000);
  check(value[3:0] == 0, $sformatf("TASK_BUSY reads %0d after the controller reset", value[3:0]));
  mix_events[MIX_CC_EN]++;
endtask

// SHUTDOWN
task automatic mix_shutdown();
  bit ok;
  bit found;
  int first_event;
  logic [31:0] csts;
  first_event = u_fw.events.size();
  $display("MIX [%0d] shutdown with %0d host reads, %0d writes, %0d FTL tags, %0d tasks in flight",
           cycle, u_mem.reads_outstanding, u_mem.writes_outstanding, u_ftl.cmds.size(),
           u_fw.tasks_posted - u_fw.tasks_done);
  $fflush;
  u_drv.bar_write(BAR_CC, u_drv.cc_value(1'b1, mix_wrr, 2'b01));
  read_csts(csts);
  check(csts[3:2] != 2'b00, $sformatf("CSTS.SHST %0d right after CC.SHN", csts[3:2]));
  mix_wait_event(first_event, EVT_SHUTDOWN, 24'h0, 24'h1, 20000, found);
  check(found, "no normal shutdown event");
  u_drv.wait_csts(32'hC, 32'h8, 2 * MIX_WAIT, ok);
  check(ok, "CSTS.SHST did not reach shutdown complete");
  check(u_ftl.cmds.size() == 0, $sformatf(
        "FTL holds %0d fast-path tags at SHST 10b", u_ftl.cmds.size()));
  check(u_mem.writes_outstanding == 0, $sformatf(
        "%0d write responses outstanding at SHST 10b", u_mem.writes_outstanding));
  mix_events[MIX_SHUTDOWN]++;
endtask

// POWER-ON RESET
// Both masters are quiet when rst_n falls, with host transfers, FTL commands and tasks still in
// flight. A BAR0 read of AQA and a mailbox read of FW_SLOT_LIMIT wait across the release, and
// must be taken only once the block is out of reset, with reset values.
task automatic mix_power_reset();
  longint unsigned release_cycle;
  bit bar_done;
  bit mbx_done;
  u_fw.alloc_strict = 1'b0;
  u_fw.auto_on = 1'b0;
  while (u_fw.main_busy) @(posedge clk);
  u_fw.data_lock();
  u_fw.mbx_lock();
  u_drv.consumer_on = 1'b0;
  u_drv.bar_lock();
  $display(
      "MIX [%0d] rst_n asserted with %0d host reads, %0d writes, %0d FTL tags, %0d tasks in flight",
      cycle, u_mem.reads_outstanding, u_mem.writes_outstanding, u_ftl.cmds.size(),
      u_fw.tasks_posted - u_fw.tasks_done);
  $fflush;

  rst_n <= 1'b0;
  u_ref.ref_reset();
  @(posedge clk);
  u_drv.bar_idle();
  u_fw.mbx_idle();
  u_drv.bar_busy = 1'b1;
  u_fw.mbx_busy  = 1'b1;
  u_fw.host_reset();
  mix_tasks_lost = u_fw.tasks_posted - u_fw.tasks_done;
  u_drv.forget_all();
  u_drv.reset_state();
  repeat (4) @(posedge clk);
  u_drv.host_bar_arvalid <= 1'b1;
  u_drv.host_bar_ar <= '{addr: BAR_AQA, prot: 3'b000};
  u_fw.fw_mbx_arvalid <= 1'b1;
  u_fw.fw_mbx_ar <= '{addr: 16'h0C4, prot: 3'b000};
  @(posedge clk);
  #0.5 rst_n = 1'b1;
  release_cycle = cycle;

  bar_done = 1'b0;
  mbx_done = 1'b0;
  while ((!bar_done || !mbx_done) && cycle - release_cycle <= 100) begin
    @(posedge clk);
    if (cycle - release_cycle < 3) begin
      check(
          !bar_host_arready && !mbx_fw_arready && !bar_host_awready && !mbx_fw_awready &&
              !bar_host_wready && !mbx_fw_wready,
          $sformatf("a ready was high %0d cycles after rst_n rose", cycle - release_cycle));
      check(
          !dma_host_arvalid && !dma_host_awvalid && !dma_host_wvalid && !nvme_ftl_cmd_valid &&
              !nvme_ftl_grant_valid && !nvme_ftl_wr_post_valid && !bar_host_rvalid &&
              !mbx_fw_rvalid && !bar_host_bvalid && !mbx_fw_bvalid && !buf_ftl_rdata_valid,
          $sformatf("a valid was high %0d cycles after rst_n rose", cycle - release_cycle));
    end
    if (!bar_done && host_bar_arvalid && bar_host_arready) begin
      bar_done = 1'b1;
      check(cycle - release_cycle >= 3, $sformatf(
            "BAR0 read taken %0d cycles after rst_n rose", cycle - release_cycle));
      u_drv.host_bar_arvalid <= 1'b0;
    end
    if (!mbx_done && fw_mbx_arvalid && mbx_fw_arready) begin
      mbx_done = 1'b1;
      check(cycle - release_cycle >= 3, $sformatf(
            "mailbox read taken %0d cycles after rst_n rose", cycle - release_cycle));
      u_fw.fw_mbx_arvalid <= 1'b0;
    end
  end
  check(bar_done && mbx_done, "a read waiting at the rst_n release was never taken");

  u_drv.host_bar_rready <= 1'b1;
  u_fw.fw_mbx_rready <= 1'b1;
  bar_done = !bar_done;
  mbx_done = !mbx_done;
  for (int i = 0; i < 100 && (!bar_done || !mbx_done); i++) begin
    @(posedge clk);
    if (!bar_done && bar_host_rvalid) begin
      bar_done = 1'b1;
      check(bar_host_r.data == 32'h0, $sformatf("AQA read %h after rst_n", bar_host_r.data));
      u_drv.host_bar_rready <= 1'b0;
    end
    if (!mbx_done && mbx_fw_rvalid) begin
      mbx_done = 1'b1;
      check(mbx_fw_r.data == 32'd4, $sformatf("FW_SLOT_LIMIT read %0d after rst_n", mbx_fw_r.data));
      u_fw.fw_mbx_rready <= 1'b0;
    end
  end
  check(bar_done && mbx_done, "no read data after rst_n");
  @(posedge clk);
  u_drv.host_bar_rready <= 1'b0;
  u_fw.fw_mbx_rready <= 1'b0;
  u_drv.bar_busy = 1'b0;
  u_fw.mbx_busy = 1'b0;
  u_fw.data_busy = 1'b0;
  u_drv.consumer_on = 1'b1;
  mix_events[MIX_RST_N]++;
endtask

// TEST
// Every run clears CC.EN, shuts down and asserts rst_n once each, in a seeded order, between
// epochs of traffic. Each epoch also creates and deletes an I/O queue pair through admin commands.
task automatic test_mix_stress();
  mix_event_e order[$];
  longint unsigned epoch_start;
  if (!$test$plusargs("MAX_CYCLES=")) watchdog_limit = MIX_WATCHDOG;
  order = '{MIX_CC_EN, MIX_SHUTDOWN, MIX_RST_N};
  order.shuffle();
  u_mem.ar_ready_pct = 70;
  u_mem.aw_ready_pct = 70;
  u_mem.w_ready_pct = 75;
  u_mem.r_idle_pct = 10;
  u_mem.rd_lat_min = 20;
  u_mem.rd_lat_max = 800;
  u_mem.b_lat_min = 2;
  u_mem.b_lat_max = 200;
  u_ftl.cmd_ready_pct = 80;
  u_ftl.grant_ready_pct = 80;
  u_ftl.wr_post_ready_pct = 80;
  mix_bring_up(1'b1);

  for (int epoch = 0; epoch < MIX_EPOCHS; epoch++) begin
    epoch_start = cycle;
    mix_start();
    repeat (2000 + $urandom % 2000) @(posedge clk);
    mix_note("queue pair 9 through the admin SQ");
    mix_admin_cycle(MIX_ADMIN_QUEUE);
    repeat (1000 + $urandom % 3000) @(posedge clk);
    mix_stop();
    $display("MIX [%0d] epoch %0d ran %0d cycles, %0d commands done", cycle, epoch,
             cycle - epoch_start, u_drv.completed);
    $fflush;
    if (epoch == MIX_EPOCHS - 1) break;
    case (order[epoch])
      MIX_CC_EN: begin
        mix_ctrl_reset();
        mix_bring_up(1'b0);
      end
      MIX_SHUTDOWN: begin
        mix_shutdown();
        mix_ctrl_reset();
        mix_bring_up(1'b0);
      end
      default: begin
        mix_power_reset();
        mix_bring_up(1'b1);
      end
    endcase
  end

  u_fw.slot_free(mix_spare, u_fw.reset_epoch);
  fw_end(4 * MIX_WAIT);
  $display(
      "MIX SUMMARY resets: CC.EN %0d, shutdown %0d, rst_n %0d; admin queue cycles %0d; fast-path errors %0d, firmware error commands %0d",
      mix_events[MIX_CC_EN], mix_events[MIX_SHUTDOWN], mix_events[MIX_RST_N], mix_admin_cycles,
      mix_fast_errors, mix_fw_errors);
  $fflush;
  check(mix_admin_cycles == MIX_EPOCHS, $sformatf(
        "%0d of %0d admin queue cycles", mix_admin_cycles, MIX_EPOCHS));
  check(mix_fast_errors != 0 && mix_fw_errors != 0, "no injected error reached a command");
  check(u_fw.alloc_zero_at_limit != 0, "firmware never met FW_SLOT_LIMIT");
  check(u_fw.tasks_failed != 0, "no firmware task failed");
endtask

// TEST TABLE
initial begin
  wait (test_go);
  if (test_name == "mix_stress") begin
    test_known = 1'b1;
    test_mix_stress();
    test_done = 1'b1;
  end
end
