localparam logic [7:0] FW_OPC_GET_LOG_PAGE = 8'h02;
localparam logic [7:0] FW_OPC_IDENTIFY = 8'h06;
localparam logic [7:0] FW_OPC_IMAGE_DOWNLOAD = 8'h11;
localparam logic [7:0] FW_OPC_VENDOR_TO_DEVICE = 8'hC5;
localparam logic [7:0] FW_OPC_VENDOR_TO_HOST = 8'hC6;
localparam logic [15:0] FW_MBX_SLOT_HELD = 16'h188;
localparam logic [15:0] FW_MBX_TASK_BUSY = 16'h1A0;
localparam int FW_SLOTS = 4;
localparam int FW_KEY_BASE = 32'h00FA_0000;  // driver page keys of an SQ id no queue has
localparam bit [31:0] FW_CANARY = 32'hC0FF_EE00;

int fw_key_next;

// PORT MONITORS
bit fw_media_watch;
longint unsigned fw_media_wait;  // cycles with an FTL media request valid
longint unsigned fw_media_taken;  // FTL media requests accepted

always @(posedge clk) begin
  if (fw_media_watch && ftl_buf_req_valid) begin
    fw_media_wait++;
    if (buf_ftl_req_ready) fw_media_taken++;
  end
end

// COMMON STEPS
function automatic bit [31:0] fw_host_dword(int key, longint unsigned offset);
  return (32'(key) * 32'h0001_0193) ^ (32'(offset) * 32'h2C1B_3C6D) ^ 32'h0BAD_0000;
endfunction

function automatic bit fw_to_host(logic [7:0] opcode);
  return opcode == FW_OPC_IDENTIFY || opcode == FW_OPC_GET_LOG_PAGE ||
      opcode == FW_OPC_VENDOR_TO_HOST;
endfunction

// The FTL takes its 16 grants right after reset, before firmware can set FW_SLOT_LIMIT, and
// SLOT_ALLOC reads zero until the FTL is back within its share. An idle FTL never returns a
// grant, so 64 KB of Reads on I/O queue 1 use up the old grants first.
task automatic fw_bring_up(input int slots = FW_SLOTS, input int workers = FW_SLOTS,
                           input int vector = 1);
  bit ok;
  bring_up();
  u_fw.set_slot_limit(slots);
  u_fw.data_workers = workers;
  u_fw.data_on = 1'b1;
  u_drv.create_io_queue(1, 64, .vector(vector));
  for (int i = 0; i < 4; i++) io(1, OPC_READ, 16384, 0, NS_SMALL, 64'(900000 + i * 32));
  u_drv.wait_idle(100000, ok);
  check(ok, "Reads before the firmware tests did not finish");
  u_fw.alloc_strict = 1'b1;
endtask

// An admin data command with its buffer in host memory. Device-to-host buffers start as a
// canary and host-to-device buffers hold a pattern. A command expected to succeed lists its
// host ranges, so its CQE is checked to land behind every byte of its data.
task automatic fw_data_cmd(input logic [7:0] opcode, input int bytes, input int prp1_offset,
                           input int list_pad = 0, input int bad_entry = -1,
                           input logic [14:0] exp_status = '0, input bit ring = 1'b1,
                           output int cid, output int key);
  longint unsigned prp1;
  longint unsigned prp2;
  longint unsigned addr;
  longint unsigned piece;
  longint unsigned offset;
  int pages;
  int list_pages;
  bit to_host;
  logic [31:0] cdw10;

  to_host = fw_to_host(opcode);
  fw_key_next++;
  key = FW_KEY_BASE | fw_key_next;
  u_drv.build_prp(key, bytes, prp1_offset, list_pad, bad_entry, prp1, prp2, pages, list_pages);
  for (offset = 0; offset < longint'(bytes); offset += 4) begin
    u_mem.write_dword(u_drv.host_addr(key, prp1_offset, offset),
                      to_host ? FW_CANARY ^ 32'(offset) : fw_host_dword(key, offset));
  end

  case (opcode)
    FW_OPC_IDENTIFY: cdw10 = 32'h1;
    FW_OPC_GET_LOG_PAGE: cdw10 = (32'(bytes / 4 - 1) << 16) | 32'h02;
    FW_OPC_IMAGE_DOWNLOAD: cdw10 = 32'(bytes / 4 - 1);
    default: cdw10 = 32'(bytes / 4);
  endcase
  // Get Log Page shares opcode 02h with Read, and the driver then writes CDW10 from the SLBA.
  u_drv.submit(.sqid(0), .opcode(opcode), .nsid(0), .slba(64'(cdw10)), .raw_prp(1'b1),
               .raw_prp1(prp1), .raw_prp2(prp2), .ring(1'b0), .cdw10(cdw10), .cid(cid));
  if (exp_status != 0) u_drv.cmds[u_drv.cmd_key(0, cid)].exp_status = exp_status;

  if (to_host && exp_status == 0) begin
    offset = 0;
    while (offset < longint'(bytes)) begin
      addr  = u_drv.host_addr(key, prp1_offset, offset);
      piece = PAGE_BYTES - (addr & 64'hFFF);
      if (piece > longint'(bytes) - offset) piece = longint'(bytes) - offset;
      u_mem.ord_register(0, cid, addr, int'(piece));
      offset += piece;
    end
  end
  if (ring) u_drv.ring_sq(0);
endtask

task automatic fw_stats();
  $display(
      "FW STATS data commands %0d, tasks posted %0d done %0d failed %0d discarded %0d, window dwords written %0d checked %0d",
      u_fw.data_cmds_done, u_fw.tasks_posted, u_fw.tasks_done, u_fw.tasks_failed,
      u_fw.tasks_discarded, u_fw.window_dwords_written, u_fw.window_dwords_checked);
  $display("FW STATS SLOT_ALLOC zero %0d (%0d at the limit), CQE order checks passed %0d",
           u_fw.alloc_zero, u_fw.alloc_zero_at_limit, u_mem.ord_passed);
endtask

// Every command done, every task reported and every firmware slot back in the pool.
task automatic fw_end(input int timeout);
  logic [31:0] value;
  end_idle(timeout);
  check(u_fw.workers_busy == 0 && u_fw.data_jobs.size() == 0, $sformatf(
        "firmware still has %0d data commands running and %0d queued",
        u_fw.workers_busy,
        u_fw.data_jobs.size()
        ));
  u_fw.config_read(FW_MBX_TASK_BUSY, value);
  check(value[3:0] == 0, $sformatf("TASK_BUSY reads %0d at the end", value[3:0]));
  u_fw.config_read(FW_MBX_SLOT_HELD, value);
  check(value == 0, $sformatf("SLOT_HELD reads %h at the end", value));
  check(u_fw.window_mismatches == 0, $sformatf(
        "%0d slot dwords differ from the host data", u_fw.window_mismatches));
  u_ref.ref_task_final_check();
  fw_stats();
endtask

task automatic fw_wait_done(input int first_q, input int last_q, input int count,
                            input int timeout, output longint unsigned done_cycle);
  longint unsigned start;
  int done;
  start = cycle;
  forever begin
    done = 0;
    for (int q = first_q; q <= last_q; q++) done += u_drv.sq_done[q];
    if (done >= count || cycle - start > longint'(timeout)) break;
    @(posedge clk);
  end
  done_cycle = cycle;
  check(done >= count, $sformatf("%0d of %0d Reads done within %0d cycles", done, count, timeout));
endtask

// DEVICE TO HOST
task automatic test_fw_identify();
  int cid;
  int key;
  int offsets[5] = '{0, 4, 256, 2048, 4092};
  int checks_before;
  fw_bring_up();
  checks_before = u_mem.ord_passed;
  foreach (offsets[i]) fw_data_cmd(FW_OPC_IDENTIFY, PAGE_BYTES, offsets[i], .cid(cid), .key(key));
  fw_end(400000);
  check(u_fw.tasks_posted == 5, $sformatf("%0d tasks posted for 5 Identify", u_fw.tasks_posted));
  check(u_mem.ord_passed - checks_before == 5, $sformatf(
        "%0d CQE order checks passed for 5 Identify", u_mem.ord_passed - checks_before));
endtask

// Lists that start two or one entries before their page end chain at once.
task automatic test_fw_log_page_list();
  int cid;
  int key;
  int sizes[5] = '{8192, 12288, 20480, 65536, 16384};
  int offsets[5] = '{'h200, 0, 'hFFC, 'h8, 'h100};
  int pads[5] = '{0, 2, 2, 0, 1};
  int checks_before;
  fw_bring_up();
  checks_before = u_mem.ord_passed;
  foreach (sizes[i]) begin
    fw_data_cmd(FW_OPC_GET_LOG_PAGE, sizes[i], offsets[i], pads[i], .cid(cid), .key(key));
  end
  fw_data_cmd(FW_OPC_VENDOR_TO_HOST, 10000, 'h40, 2, .cid(cid), .key(key));
  fw_end(800000);
  check(u_fw.tasks_posted == 33, $sformatf("%0d tasks posted, expected 33", u_fw.tasks_posted));
  check(u_mem.ord_passed - checks_before == 6, $sformatf(
        "%0d CQE order checks passed for 6 commands", u_mem.ord_passed - checks_before));
endtask

// HOST TO DEVICE
task automatic test_fw_to_device();
  int cid;
  int key;
  fw_bring_up();
  fw_data_cmd(FW_OPC_IMAGE_DOWNLOAD, 4096, 0, .cid(cid), .key(key));
  fw_data_cmd(FW_OPC_IMAGE_DOWNLOAD, 8192, 'h100, .cid(cid), .key(key));
  fw_data_cmd(FW_OPC_IMAGE_DOWNLOAD, 16384, 0, 2, .cid(cid), .key(key));
  fw_data_cmd(FW_OPC_VENDOR_TO_DEVICE, 12000, 'h40, .cid(cid), .key(key));
  fw_data_cmd(FW_OPC_VENDOR_TO_DEVICE, 3000, 'hFFC, .cid(cid), .key(key));
  fw_end(600000);
  check(u_fw.tasks_posted == 11, $sformatf("%0d tasks posted, expected 11", u_fw.tasks_posted));
  check(u_fw.window_dwords_checked == 10918, $sformatf(
        "firmware checked %0d slot dwords, expected 10918", u_fw.window_dwords_checked));
endtask

// ERRORS
task automatic test_fw_task_errors();
  int cid;
  int key;
  logic [14:0] xfer_error;
  logic [14:0] prp_error;
  xfer_error = dnr_status(SC_DATA_XFER_ERROR);
  prp_error  = dnr_status(SC_INVALID_PRP_OFFSET);
  fw_bring_up();

  // SLVERR on the data write into the PRP2 page
  fw_data_cmd(FW_OPC_IDENTIFY, PAGE_BYTES, 'h100, .exp_status(xfer_error), .ring(1'b0),
              .cid(cid), .key(key));
  u_mem.add_error(u_drv.cmd_page[longint'(key)*512+1], PAGE_BYTES, 1'b1, AXI_RESP_SLVERR, -1);
  u_ref.ref_task_expect(cid, 0, 1);
  u_drv.ring_sq(0);

  // SLVERR on the list read that the first task needs
  fw_data_cmd(FW_OPC_GET_LOG_PAGE, 12288, 'h200, .exp_status(xfer_error), .ring(1'b0), .cid(cid),
              .key(key));
  u_mem.add_error(u_drv.cmd_list[longint'(key)*512], PAGE_BYTES, 1'b0, AXI_RESP_SLVERR, -1);
  u_ref.ref_task_expect(cid, 0, 1);
  u_drv.ring_sq(0);

  // SLVERR on the data read of the second task
  fw_data_cmd(FW_OPC_IMAGE_DOWNLOAD, 8192, 0, .exp_status(xfer_error), .ring(1'b0), .cid(cid),
              .key(key));
  u_mem.add_error(u_drv.cmd_page[longint'(key)*512+1], PAGE_BYTES, 1'b0, AXI_RESP_SLVERR, -1);
  u_ref.ref_task_expect(cid, 4096, 1);
  u_drv.ring_sq(0);

  // DECERR on the data write of the second task
  fw_data_cmd(FW_OPC_VENDOR_TO_HOST, 8192, 0, .exp_status(xfer_error), .ring(1'b0), .cid(cid),
              .key(key));
  u_mem.add_error(u_drv.cmd_page[longint'(key)*512+1], PAGE_BYTES, 1'b1, AXI_RESP_DECERR, -1);
  u_ref.ref_task_expect(cid, 4096, 1);
  u_drv.ring_sq(0);

  // the third list entry has an offset, and PRP1 is not dword aligned
  fw_data_cmd(FW_OPC_GET_LOG_PAGE, 12288, 0, .bad_entry(2), .exp_status(prp_error), .cid(cid),
              .key(key));
  fw_data_cmd(FW_OPC_IDENTIFY, PAGE_BYTES, 'h102, .exp_status(prp_error), .cid(cid), .key(key));

  // clean commands behind the failures
  fw_data_cmd(FW_OPC_IDENTIFY, PAGE_BYTES, 'h100, .cid(cid), .key(key));
  fw_data_cmd(FW_OPC_IMAGE_DOWNLOAD, 8192, 'h100, .cid(cid), .key(key));
  fw_end(600000);
  u_mem.clear_errors();
  check(u_fw.tasks_failed == 6, $sformatf("%0d tasks failed, expected 6", u_fw.tasks_failed));
endtask

// CONTROLLER RESET
task automatic test_fw_cc_en_tasks();
  bit ok;
  bit found;
  bit armed;
  int cid;
  int key;
  int slot;
  int in_flight;
  logic [1:0] resp;
  logic [1:0] resp_before;
  logic [31:0] data;
  logic [31:0] held_before;
  logic [31:0] value;
  longint unsigned start;
  int spare;
  fw_bring_up(6, 5);
  u_fw.take_spare_slot(spare);
  check(spare >= 0, "no spare slot for the reset probe");

  // slow host reads and write responses keep tasks in flight
  u_mem.rd_lat_min = 2000;
  u_mem.rd_lat_max = 4000;
  u_mem.b_lat_min  = 500;
  u_mem.b_lat_max  = 1500;
  for (int i = 0; i < 4; i++) fw_data_cmd(FW_OPC_IMAGE_DOWNLOAD, 32768, 0, 2, .cid(cid), .key(key));
  for (int i = 0; i < 2; i++) fw_data_cmd(FW_OPC_GET_LOG_PAGE, 65536, 'h100, .cid(cid), .key(key));
  for (int i = 0; i < 8; i++) io(1, OPC_READ, 16384, 0, NS_SMALL, 64'(i * 32));
  start = cycle;
  do begin
    @(posedge clk);
    in_flight = u_fw.tasks_posted - u_fw.tasks_done;
  end while (in_flight < 3 && cycle - start < 200000);
  check(in_flight >= 3, $sformatf("only %0d tasks in flight before CC.EN cleared", in_flight));

  // firmware acknowledges by hand and reads its slot in the first cycle after the clear
  u_fw.auto_ack = 1'b0;
  fork
    u_drv.disable_ctrl(1'b0, 400000, ok);
    begin
      wait_for_event(EVT_CTRL_RESET, 24'h0, 24'h0, 100000, found);
      if (found) u_fw.ack_reset_and_probe(held_before, slot, resp_before, resp, data, armed);
    end
  join
  u_fw.auto_ack = 1'b1;
  check(found, "no controller reset event");
  check(slot >= 0, $sformatf("no held slot without a task, held %h", held_before));
  check(resp_before == AXI_RESP_OKAY, $sformatf(
        "SLOT_DATA of held slot %0d during the reset answered %0d", slot, resp_before));
  check(armed, "the FTL abort request never rose after firmware acknowledged");
  check(resp == AXI_RESP_SLVERR && data == 0, $sformatf(
        "SLOT_DATA of slot %0d right after the clear answered %0d with %h", slot, resp, data));
  u_fw.config_read(FW_MBX_SLOT_HELD, value);
  check(value == 0, $sformatf("SLOT_HELD reads %h after the clear", value));
  start = cycle;
  do u_fw.config_read(FW_MBX_TASK_BUSY, value); while (value[3:0] != 0 && cycle - start < 20000);
  check(value[3:0] == 0, $sformatf("TASK_BUSY reads %0d after the clear", value[3:0]));
  start = cycle;
  while (u_fw.tasks_done != u_fw.tasks_posted && cycle - start < 20000) @(posedge clk);
  check(u_fw.tasks_posted == u_fw.tasks_done, $sformatf(
        "%0d tasks posted and %0d done events", u_fw.tasks_posted, u_fw.tasks_done));
  check(u_fw.tasks_discarded != 0, "no task was discarded by the reset");

  // tasks run again after the enable
  u_mem.rd_lat_min = 10;
  u_mem.rd_lat_max = 60;
  u_mem.b_lat_min  = 2;
  u_mem.b_lat_max  = 20;
  u_drv.enable(32, 1'b0, 1'b0, 0, ok);
  fw_data_cmd(FW_OPC_IDENTIFY, PAGE_BYTES, 'h300, .cid(cid), .key(key));
  fw_data_cmd(FW_OPC_IMAGE_DOWNLOAD, 8192, 'h100, .cid(cid), .key(key));
  u_drv.create_io_queue(1, 64);
  for (int i = 0; i < 4; i++) io(1, OPC_READ, 16384, 0, NS_SMALL, 64'(i * 32));
  fw_end(400000);
endtask

// SLOT LIMIT WITH THE FTL BUSY
bit fw_load_on;
bit fw_load_running;

task automatic fw_load();
  int cid;
  int key;
  int turn;
  fw_load_running = 1'b1;
  turn = 0;
  while (fw_load_on) begin
    if (u_drv.outstanding_on(0) < 8) begin
      if (turn % 2 == 0) fw_data_cmd(FW_OPC_GET_LOG_PAGE, 16384, 0, .cid(cid), .key(key));
      else fw_data_cmd(FW_OPC_IMAGE_DOWNLOAD, 16384, 'h100, .cid(cid), .key(key));
      turn++;
    end else begin
      @(posedge clk);
    end
  end
  fw_load_running = 1'b0;
endtask

// Twelve 128 KB Reads on four SQs, timed from the first doorbell to the last CQE.
task automatic fw_read_phase(input int round, output real bytes_per_cycle,
                             output real media_share);
  longint unsigned start;
  longint unsigned done_cycle;
  int done_before;
  done_before = 0;
  for (int q = 1; q <= 4; q++) done_before += u_drv.sq_done[q];
  fw_media_wait  = 0;
  fw_media_taken = 0;
  fw_media_watch = 1'b1;
  start = cycle;
  for (int i = 0; i < 12; i++) io(1 + i % 4, OPC_READ, 131072, 0, NS_SMALL, 64'(round * 8192 + i * 256));
  fw_wait_done(1, 4, done_before + 12, 400000, done_cycle);
  fw_media_watch = 1'b0;
  bytes_per_cycle = 12.0 * 131072.0 / real'(done_cycle - start);
  media_share = fw_media_wait == 0 ? 0.0 : real'(fw_media_taken) / real'(fw_media_wait);
endtask

task automatic test_fw_slot_limit_ftl();
  real alone_rate;
  real busy_rate;
  real alone_media;
  real busy_media;
  int tasks_before;
  int zeros_before;
  int zeros_during;
  bit ok;
  // five workers against four slots, so one of them always meets the limit
  fw_bring_up(FW_SLOTS, FW_SLOTS + 1);
  for (int q = 2; q <= 4; q++) u_drv.create_io_queue(q, 64);

  fw_read_phase(0, alone_rate, alone_media);
  u_drv.wait_idle(100000, ok);

  fw_load_on = 1'b1;
  fork
    fw_load();
  join_none
  repeat (5000) @(posedge clk);
  tasks_before = u_fw.tasks_posted;
  zeros_before = u_fw.alloc_zero_at_limit;
  fw_read_phase(1, busy_rate, busy_media);
  zeros_during = u_fw.alloc_zero_at_limit - zeros_before;
  fw_load_on = 1'b0;
  while (fw_load_running) @(posedge clk);

  $display(
      "fw_slot_limit_ftl: Reads %0.2f bytes/cycle alone, %0.2f with firmware, %0d tasks and %0d SLOT_ALLOC zeros at the limit meanwhile",
      alone_rate, busy_rate, u_fw.tasks_posted - tasks_before, zeros_during);
  $display("fw_slot_limit_ftl: FTL media requests taken %0.3f alone, %0.3f with firmware",
           alone_media, busy_media);
  measure("fw_ftl_read_rate_share", busy_rate / alone_rate, "of alone", 8.0 / 9.0, 1'b0);
  measure("fw_ftl_media_share", busy_media / alone_media, "of alone", 8.0 / 9.0, 1'b0);
  check(zeros_during != 0, "firmware never met FW_SLOT_LIMIT while the Reads ran");
  check(u_fw.tasks_posted - tasks_before >= 4, $sformatf(
        "only %0d tasks while the Reads ran", u_fw.tasks_posted - tasks_before));
  fw_end(600000);
endtask

// DR-07: THE CQE OF A DATA COMMAND BEHIND ITS DATA
// Firmware posts the completion as soon as it pops the done event. The I/O CQ uses vector 16,
// so its Reads share AWID 0 with the admin CQ.
task automatic test_fw_dr07();
  int cid;
  int key;
  int reads;
  int checks_before;
  fw_bring_up(.vector(16));
  u_fw.event_lat_min = 0;
  u_fw.event_lat_max = 0;
  u_fw.lat_min = 0;
  u_fw.lat_max = 0;
  u_mem.aw_ready_pct = 60;
  u_mem.w_ready_pct = 60;
  u_mem.b_lat_min = 2;
  u_mem.b_lat_max = 200;
  checks_before = u_mem.ord_passed;
  reads = 0;
  for (int i = 0; i < 16; i++) begin
    if (i % 2 == 0) fw_data_cmd(FW_OPC_IDENTIFY, PAGE_BYTES, 4 * int'($urandom % 1024), .cid(cid), .key(key));
    else fw_data_cmd(FW_OPC_GET_LOG_PAGE, 8192, 4 * int'($urandom % 1024), .cid(cid), .key(key));
    io(1, OPC_READ, 8192, 4 * int'($urandom % 1024), NS_SMALL, 64'(i * 16));
    reads++;
  end
  fw_end(600000);
  check(u_mem.ord_passed - checks_before == 16 + reads, $sformatf(
        "%0d CQE order checks passed, expected %0d", u_mem.ord_passed - checks_before, 16 + reads));
endtask

// TEST TABLE
initial begin
  wait (test_go);
  if (test_name == "fw_identify") begin
    test_known = 1'b1;
    test_fw_identify();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "fw_log_page_list") begin
    test_known = 1'b1;
    test_fw_log_page_list();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "fw_to_device") begin
    test_known = 1'b1;
    test_fw_to_device();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "fw_task_errors") begin
    test_known = 1'b1;
    test_fw_task_errors();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "fw_cc_en_tasks") begin
    test_known = 1'b1;
    test_fw_cc_en_tasks();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "fw_slot_limit_ftl") begin
    test_known = 1'b1;
    test_fw_slot_limit_ftl();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "fw_dr07") begin
    test_known = 1'b1;
    test_fw_dr07();
    test_done = 1'b1;
  end
end
