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

task automatic fw_wait_done(input int first_q, input int last_q, input int count, input int timeout,
                            output longint unsigned done_cycle);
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
  fw_data_cmd(FW_OPC_IDENTIFY, PAGE_BYTES, 'h100, .exp_status(xfer_error), .ring(1'b0), .cid(cid),
              .key(key));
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
  check(armed, "the FTL abort request was low when firmware acknowledged");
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
task automatic fw_read_phase(input int round, output real bytes_per_cycle, output real media_share);
  longint unsigned start;
  longint unsigned done_cycle;
  int done_before;
  done_before = 0;
  for (int q = 1; q <= 4; q++) done_before += u_drv.sq_done[q];
  fw_media_wait = 0;
  fw_media_taken = 0;
  fw_media_watch = 1'b1;
  start = cycle;
  for (int i = 0; i < 12; i++)
    io(1 + i % 4, OPC_READ, 131072, 0, NS_SMALL, 64'(round * 8192 + i * 256));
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
  int  tasks_before;
  int  zeros_before;
  int  zeros_during;
  bit  ok;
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
  fw_load_on   = 1'b0;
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
    if (i % 2 == 0)
      fw_data_cmd(FW_OPC_IDENTIFY, PAGE_BYTES, 4 * int'($urandom % 1024), .cid(cid), .key(key));
    else fw_data_cmd(FW_OPC_GET_LOG_PAGE, 8192, 4 * int'($urandom % 1024), .cid(cid), .key(key));
    io(1, OPC_READ, 8192, 4 * int'($urandom % 1024), NS_SMALL, 64'(i * 16));
    reads++;
  end
  fw_end(600000);
  check(u_mem.ord_passed - checks_before == 16 + reads, $sformatf(
        "%0d CQE order checks passed, expected %0d", u_mem.ord_passed - checks_before, 16 + reads));
endtask

// TIMED COMMANDS AND HOST READ OWNERS
localparam int FW_MEMBER_TASKS = 4;  // host pages of firmware data commands
localparam int FW_MEMBER_LIST = 5;  // PRP list pages of the watched firmware command
localparam int FW_MEMBERS = 6;

typedef struct {
  int sqid;
  int cid;
  int kind;
  longint unsigned start;
  longint unsigned finish;
} fw_timed_t;

fw_timed_t fw_timed[$];
int fw_timed_open[$];  // entries of fw_timed still waiting for their CQE
int fw_page_member[longint unsigned];  // host page to the member that owns its reads
longint unsigned fw_member_bytes[FW_MEMBERS];
longint unsigned fw_list_reads[$];  // cycles of the list reads of the watched command
bit fw_port_watch;
longint unsigned fw_ar_page;
int fw_ar_member;

// A command is timed from its submission, just ahead of its doorbell, to the cycle the host
// driver consumes its CQE.
always @(posedge clk) begin
  for (int i = fw_timed_open.size() - 1; i >= 0; i--) begin
    if (!u_drv.cmds.exists(
            u_drv.cmd_key(fw_timed[fw_timed_open[i]].sqid, fw_timed[fw_timed_open[i]].cid)
        )) begin
      fw_timed[fw_timed_open[i]].finish = cycle;
      fw_timed_open.delete(i);
    end
  end
end

always @(posedge clk) begin
  if (fw_port_watch && dma_host_arvalid && host_dma_arready) begin
    fw_ar_page = dma_host_ar.addr & ~64'hFFF;
    if (fw_page_member.exists(fw_ar_page)) begin
      fw_ar_member = fw_page_member[fw_ar_page];
      fw_member_bytes[fw_ar_member] += 32 * (longint'(dma_host_ar.len) + 1);
      if (fw_ar_member == FW_MEMBER_LIST) fw_list_reads.push_back(cycle);
    end
  end
end

// A kind below zero is not timed. A member of zero or more owns the data pages.
task automatic fw_timed_io(input int sqid, input logic [7:0] opcode, input int bytes,
                           input int offset, input int list_pad, input longint unsigned slba,
                           input int kind, input int member = -1);
  int cid;
  int key;
  fw_timed_t entry;
  u_drv.submit(.sqid(sqid), .opcode(opcode), .nsid(NS_SMALL), .slba(slba),
               .nlb(blocks_for(NS_SMALL, bytes)), .prp1_offset(offset), .list_pad(list_pad),
               .cid(cid));
  key = u_drv.cmd_key(sqid, cid);
  if (member >= 0 && u_drv.cmds.exists(key)) begin
    for (int i = 0; i < u_drv.cmds[key].pages; i++) begin
      fw_page_member[u_drv.cmd_page[longint'(key)*512+i]] = member;
    end
  end
  if (kind < 0) return;
  entry.sqid = sqid;
  entry.cid = cid;
  entry.kind = kind;
  entry.start = u_drv.cmds.exists(key) ? u_drv.cmds[key].submit_cycle : cycle;
  entry.finish = 0;
  fw_timed_open.push_back(fw_timed.size());
  fw_timed.push_back(entry);
endtask

function automatic void fw_own_pages(int key, int bytes, int offset, int member);
  for (int i = 0; i < (offset + bytes + PAGE_BYTES - 1) / PAGE_BYTES; i++) begin
    fw_page_member[u_drv.cmd_page[longint'(key)*512+i]] = member;
  end
endfunction

function automatic void fw_own_list(int key);
  for (int j = 0; u_drv.cmd_list.exists(longint'(key) * 512 + j); j++) begin
    fw_page_member[u_drv.cmd_list[longint'(key)*512+j]] = FW_MEMBER_LIST;
  end
endfunction

function automatic void fw_member_clear();
  foreach (fw_member_bytes[m]) fw_member_bytes[m] = 0;
endfunction

task automatic fw_wait_timed(input int timeout);
  longint unsigned start;
  start = cycle;
  while (fw_timed_open.size() != 0 && cycle - start < longint'(timeout)) @(posedge clk);
  check(fw_timed_open.size() == 0, $sformatf(
        "%0d timed commands still without a CQE", fw_timed_open.size()));
endtask

// FT-01: ANOTHER TENANT'S READS BESIDE A GET LOG PAGE SERVED AS TASKS
// Every Read is compared with the worst time alone of a Read of its size. None may be held one host
// round trip past it, none half of one, and no command may read one of its list windows twice.
localparam int FT01_HOST_LATENCY = 1150;
localparam int FT01_B_LATENCY = 40;
localparam int FT01_READ_GAP = 800;
localparam int FT01_READS = 24;
localparam int FT01_KINDS = 2;  // 4 KB from PRP1 alone, 16 KB from offset 0x100 with a list
localparam int FT01_LOG_BYTES = 131072;
localparam int FT01_LOG_ENTRY_MIN = 480;  // the list starts at entry 480 to 511 of its page
localparam int FT01_LOG_SLOTS = 2;
localparam int FT01_LIST_ENTRIES = PAGE_BYTES / 8;
localparam int FT01_WINDOW_BYTES = 64;  // eight list entries
localparam int FT01_WINDOW_END_EVERY = 2;  // 16 KB Reads per Read whose list starts at a window end

bit fw_stream_running;
int fw_stream_first_kind;  // kind of the first Read of the stream
int ft01_entry[FT01_READS];  // first list entry of each 16 KB Read

// WATCHED COMMANDS
typedef struct {
  int timed;  // entry of fw_timed, or -1 for the Get Log Page
  int entry;  // first list entry
  bit beside;  // sent while the tasks ran
  longint unsigned start;
  longint unsigned finish;  // 0 while open
} ft01_cmd_t;

ft01_cmd_t ft01_cmds[$];
longint unsigned ft01_list_page[$];
int ft01_list_owner[$];  // entry of ft01_cmds that owns each list page
bit ft01_beside;

function automatic int ft01_pad(int entry);
  return entry == 0 ? 0 : FT01_LIST_ENTRIES - entry;
endfunction

function automatic void ft01_watch(int key, int timed, int entry, longint unsigned start);
  ft01_cmd_t watched;
  watched.timed  = timed;
  watched.entry  = entry;
  watched.beside = ft01_beside;
  watched.start  = start;
  watched.finish = 0;
  for (int j = 0; u_drv.cmd_list.exists(longint'(key) * 512 + j); j++) begin
    ft01_list_page.push_back(u_drv.cmd_list[longint'(key)*512+j]);
    ft01_list_owner.push_back(ft01_cmds.size());
  end
  ft01_cmds.push_back(watched);
endfunction

// Pages go back to the driver's pool at the CQE, so a list read belongs to the command that held
// its page at the time of the AR.
function automatic int ft01_owner(longint unsigned addr, longint unsigned at);
  int index;
  longint unsigned finish;
  foreach (ft01_list_page[p]) begin
    if (ft01_list_page[p] != (addr & ~64'hFFF)) continue;
    index = ft01_list_owner[p];
    finish = ft01_cmds[index].timed >= 0 ? fw_timed[ft01_cmds[index].timed].finish :
        ft01_cmds[index].finish;
    if (at >= ft01_cmds[index].start && (finish == 0 || at <= finish)) return index;
  end
  return -1;
endfunction

task automatic fw_read_stream(input int sqid, input longint unsigned slba);
  longint unsigned start;
  fw_stream_running = 1'b1;
  start = cycle;
  for (int i = 0; i < FT01_READS; i++) begin
    while (cycle < start + longint'(i * FT01_READ_GAP)) @(posedge clk);
    if ((i + fw_stream_first_kind) % FT01_KINDS == 0) begin
      fw_timed_io(sqid, OPC_READ, 4096, 0, 0, slba + 64'(64 * i), 0);
    end else begin
      fw_timed_io(sqid, OPC_READ, 16384, 'h100, ft01_pad(ft01_entry[i]), slba + 64'(64 * i), 1);
      ft01_watch(u_drv.cmd_key(sqid, fw_timed[$].cid), fw_timed.size() - 1, ft01_entry[i],
                 fw_timed[$].start);
    end
  end
  fw_stream_running = 1'b0;
endtask

task automatic test_fw_ft01_read_stream();
  int cid;
  int key;
  int first_timed;
  int first_log;
  int reloads;
  int held;
  int over;
  int beside;
  int latency;
  int sixteen;
  int log_watch;
  int log_entry;
  int owner;
  int reread_alone;
  int reread_beside;
  int reread_log;
  int unowned;
  longint unsigned alone_worst[FT01_KINDS];
  longint unsigned busy_worst[FT01_KINDS];
  longint unsigned extra;
  longint unsigned worst_extra;
  longint unsigned start;
  longint unsigned tasks_first;
  longint unsigned tasks_last;
  longint unsigned alone_any;
  longint unsigned extra_any;
  longint unsigned window;
  longint unsigned window_first[string];
  string window_name;
  string phase[2] = '{"alone", "beside the tasks"};
  string fill;
  int done_before;
  int list_pad;
  int log_offset;
  int window_end_every;
  int gap_min;
  int gap_max;
  int b_latency;
  int ftl_latency;
  int refill;

  // Conditions can be changed from the command line to look for the worst case.
  log_entry = FT01_LOG_ENTRY_MIN + int'($urandom % (FT01_LIST_ENTRIES - FT01_LOG_ENTRY_MIN));
  list_pad = ft01_pad(log_entry);
  log_offset = 0;
  window_end_every = FT01_WINDOW_END_EVERY;
  gap_min = 0;
  gap_max = 0;
  b_latency = FT01_B_LATENCY;
  ftl_latency = 0;
  fw_stream_first_kind = 0;
  refill = 1;
  void'($value$plusargs("FT01_LIST_PAD=%d", list_pad));
  void'($value$plusargs("FT01_LOG_OFFSET=%d", log_offset));
  void'($value$plusargs("FT01_WINDOW_END_EVERY=%d", window_end_every));
  void'($value$plusargs("FT01_GAP_MIN=%d", gap_min));
  void'($value$plusargs("FT01_GAP_MAX=%d", gap_max));
  void'($value$plusargs("FT01_B_LATENCY=%d", b_latency));
  void'($value$plusargs("FT01_FTL_LATENCY=%d", ftl_latency));
  void'($value$plusargs("FT01_FIRST_KIND=%d", fw_stream_first_kind));
  void'($value$plusargs("FT01_REFILL=%d", refill));

  // List positions of the 16 KB Reads, the same in both runs. A zero window end count puts every
  // list at the start of its page.
  sixteen = 0;
  foreach (ft01_entry[i]) begin
    ft01_entry[i] = 0;
    if ((i + fw_stream_first_kind) % FT01_KINDS == 0 || window_end_every <= 0) continue;
    if (sixteen % window_end_every == 0)
      ft01_entry[i] = FT01_WINDOW_BYTES / 8 * int'($urandom % (PAGE_BYTES / FT01_WINDOW_BYTES)) +
          FT01_WINDOW_BYTES / 8 - 1;
    else ft01_entry[i] = int'($urandom % FT01_LIST_ENTRIES);
    sixteen++;
  end

  u_mem.fixed_mode = 1'b1;
  u_mem.fixed_latency = FT01_HOST_LATENCY;
  u_mem.b_lat_min = b_latency;
  u_mem.b_lat_max = b_latency;
  u_ftl.lat_min = 0;
  u_ftl.lat_max = ftl_latency;
  u_ftl.cpl_lat_min = 0;
  u_ftl.cpl_lat_max = ftl_latency;
  u_ftl.release_lat = 0;
  fw_bring_up(FT01_LOG_SLOTS, 1);
  u_drv.create_io_queue(2, 64, 2, 1);
  u_mem.list_log_addr.delete();
  u_mem.list_log_cycle.delete();
  u_mem.list_log_on = 1'b1;

  // the other tenant alone
  ft01_beside = 1'b0;
  first_timed = fw_timed.size();
  fw_read_stream(2, 64'd1_200_000);
  fw_wait_timed(100000);
  foreach (alone_worst[k]) alone_worst[k] = 0;
  for (int i = first_timed; i < fw_timed.size(); i++) begin
    latency = int'(fw_timed[i].finish - fw_timed[i].start);
    if (longint'(latency) > alone_worst[fw_timed[i].kind])
      alone_worst[fw_timed[i].kind] = longint'(latency);
  end

  // 128 KB Get Log Page, one task at a time on two slots used in turn. Each slot is filled through
  // the window before its task, unless FT01_REFILL is 0, when both are filled once from chunk 0.
  // The stream starts with the first task, because filling a slot takes longer than a task.
  u_fw.keep_slot = 1'b1;
  u_fw.slot_pair = 1'b1;
  u_fw.pair_refill = refill != 0;
  u_fw.task_gap_min = gap_min;
  u_fw.task_gap_max = gap_max;
  first_log = u_fw.task_log.size();
  done_before = u_fw.data_cmds_done;
  ft01_beside = 1'b1;
  start = cycle;
  fw_data_cmd(FW_OPC_GET_LOG_PAGE, FT01_LOG_BYTES, log_offset, list_pad, .ring(1'b1), .cid(cid),
              .key(key));
  log_watch = ft01_cmds.size();
  log_entry = list_pad == 0 ? 0 : FT01_LIST_ENTRIES - list_pad;
  ft01_watch(key, -1, log_entry, start);
  fw_own_list(key);
  fw_list_reads.delete();
  fw_port_watch = 1'b1;
  first_timed   = fw_timed.size();
  while (u_fw.task_log.size() == first_log && cycle - start < 100000) @(posedge clk);
  fork
    fw_read_stream(2, 64'd1_300_000);
  join_none
  while (u_fw.data_cmds_done == done_before && cycle - start < 1000000) @(posedge clk);
  check(u_fw.data_cmds_done != done_before, "the Get Log Page did not finish its tasks");
  while (u_drv.cmds.exists(u_drv.cmd_key(0, cid)) && cycle - start < 1100000) @(posedge clk);
  ft01_cmds[log_watch].finish = cycle;
  while (fw_stream_running) @(posedge clk);
  fw_wait_timed(100000);
  fw_port_watch = 1'b0;
  u_mem.list_log_on = 1'b0;

  // what the firmware did
  fill = refill != 0 ? "refilled before each task" : "filled once";
  reloads = 0;
  tasks_first = 0;
  tasks_last = 0;
  for (int t = first_log; t < u_fw.task_log.size(); t++) begin
    if (u_fw.task_log[t].reload) reloads++;
    if (t == first_log) tasks_first = u_fw.task_log[t].posted;
    if (u_fw.task_log[t].done > tasks_last) tasks_last = u_fw.task_log[t].done;
  end
  check(u_fw.task_log.size() - first_log == 32, $sformatf(
        "%0d tasks for the 128 KB Get Log Page, expected 32", u_fw.task_log.size() - first_log));
  check(reloads == 1, $sformatf("%0d tasks reload the PRP state, expected 1", reloads));

  // every Read of the tenant against the worst alone of its kind
  foreach (busy_worst[k]) busy_worst[k] = 0;
  held = 0;
  over = 0;
  beside = 0;
  worst_extra = 0;
  alone_any = alone_worst[0] > alone_worst[1] ? alone_worst[0] : alone_worst[1];
  extra_any = 0;
  for (int i = first_timed; i < fw_timed.size(); i++) begin
    latency = int'(fw_timed[i].finish - fw_timed[i].start);
    if (longint'(latency) > alone_any && longint'(latency) - alone_any > extra_any)
      extra_any = longint'(latency) - alone_any;
    if (fw_timed[i].finish >= tasks_first && fw_timed[i].start <= tasks_last) beside++;
    if (longint'(latency) > busy_worst[fw_timed[i].kind])
      busy_worst[fw_timed[i].kind] = longint'(latency);
    extra = longint'(latency) > alone_worst[fw_timed[i].kind] ?
        longint'(latency) - alone_worst[fw_timed[i].kind] : 0;
    if (extra > worst_extra) worst_extra = extra;
    if (extra > longint'(FT01_HOST_LATENCY)) over++;
    if (extra > longint'(FT01_HOST_LATENCY / 2)) begin
      held++;
      $display(
          "fw_ft01_read_stream: Read cid %0d (%0d KB, list from entry %0d) from cycle %0d to %0d, %0d cycles over its worst alone",
          fw_timed[i].cid, fw_timed[i].kind == 0 ? 4 : 16,
          fw_timed[i].kind == 0 ? -1 : ft01_entry[i-first_timed], fw_timed[i].start,
          fw_timed[i].finish, extra);
    end
  end
  check(beside >= FT01_READS / 2, $sformatf(
        "only %0d of %0d Reads ran while the tasks were in flight", beside, FT01_READS));

  // list windows read again by their own command
  reread_alone = 0;
  reread_beside = 0;
  reread_log = 0;
  unowned = 0;
  foreach (u_mem.list_log_addr[a]) begin
    owner = ft01_owner(u_mem.list_log_addr[a], u_mem.list_log_cycle[a]);
    if (owner < 0) begin
      unowned++;
      continue;
    end
    window = u_mem.list_log_addr[a] & ~64'(FT01_WINDOW_BYTES - 1);
    window_name = $sformatf("%0d %0h", owner, window);
    if (!window_first.exists(window_name)) begin
      window_first[window_name] = u_mem.list_log_cycle[a];
      continue;
    end
    if (ft01_cmds[owner].timed < 0) reread_log++;
    else if (ft01_cmds[owner].beside) reread_beside++;
    else reread_alone++;
    if (ft01_cmds[owner].timed < 0)
      $display(
          "fw_ft01_read_stream: the Get Log Page (list from entry %0d) reads its list window at 0x%0h again in cycle %0d, first in cycle %0d",
          ft01_cmds[owner].entry,
          window,
          u_mem.list_log_cycle[a],
          window_first[window_name]
      );
    else
      $display(
          "fw_ft01_read_stream: Read cid %0d %s (list from entry %0d) reads its list window at offset 0x%0h again in cycle %0d, first in cycle %0d",
          fw_timed[ft01_cmds[owner].timed].cid,
          phase[ft01_cmds[owner].beside],
          ft01_cmds[owner].entry,
          window & 64'hFFF,
          u_mem.list_log_cycle[a],
          window_first[window_name]
      );
  end

  $display(
      "fw_ft01_read_stream: Get Log Page from PRP1 offset 0x%0h with its list from entry %0d, slots %s",
      log_offset, log_entry, fill);
  $display(
      "fw_ft01_read_stream: worst alone %0d (4 KB) and %0d (16 KB), beside the tasks %0d and %0d cycles",
      alone_worst[0], alone_worst[1], busy_worst[0], busy_worst[1]);
  $display(
      "fw_ft01_read_stream: worst %0d cycles over the worst alone of its size, %0d over that of any size",
      worst_extra, extra_any);
  $display(
      "fw_ft01_read_stream: %0d Reads, %0d of them beside the tasks, %0d list reads of the Get Log Page",
      fw_timed.size() - first_timed, beside, fw_list_reads.size());
  $display(
      "fw_ft01_read_stream: %0d Reads more than one host round trip and %0d more than half of one (%0d cycles) over their worst alone",
      over, held, FT01_HOST_LATENCY / 2);
  $display(
      "fw_ft01_read_stream: %0d list reads, list windows read again %0d times by Reads alone, %0d by Reads beside the tasks, %0d by the Get Log Page, %0d reads of other lists",
      u_mem.list_log_addr.size(), reread_alone, reread_beside, reread_log, unowned);
  for (int t = first_log; t < u_fw.task_log.size(); t++) begin
    int list_reads;
    string note;
    note = u_fw.task_log[t].reload ? " (reloads)" : "";
    list_reads = 0;
    foreach (fw_list_reads[r]) begin
      if (fw_list_reads[r] >= u_fw.task_log[t].posted && fw_list_reads[r] <= u_fw.task_log[t].done)
        list_reads++;
    end
    $display("fw_ft01_read_stream: task at offset %0d%s from cycle %0d to %0d, %0d list reads",
             u_fw.task_log[t].offset, note, u_fw.task_log[t].posted, u_fw.task_log[t].done,
             list_reads);
  end
  measure("fw_ft01_read_worst_over_alone", real'(worst_extra), "cycles", real'(FT01_HOST_LATENCY),
          1'b1);
  check(held == 0, $sformatf(
        "%0d Reads held more than half a host round trip over their worst alone", held));
  check(reread_alone + reread_beside == 0, $sformatf(
        "Reads read a list window of their own again %0d times", reread_alone + reread_beside));
  check(reread_log == 0, $sformatf(
        "the Get Log Page read a list window of its own again %0d times", reread_log));
  u_fw.keep_slot = 1'b0;
  u_fw.slot_pair = 1'b0;
  u_fw.pair_refill = 1'b0;
  u_fw.task_gap_min = 0;
  u_fw.task_gap_max = 0;
  fw_end(200000);
endtask

// HOST-TO-DEVICE TASKS BEHIND A GROUP 0 WRITE BACKLOG
// Group 0 keeps 128 KB Writes queued on SQ 1, groups 1 and 2 keep 128 KB Writes going on SQs 2
// and 3, and group 3 sends single 4 KB Writes on SQ 4 as a tenant of the round. Firmware runs
// one command at a time, so a task never finds another task waiting, and each command of 8 KB
// from a page start has PRP1 and PRP2 only, so no task waits for list reads. Its turn comes after
// at most one turn of each busy group, as a Write of group 3 does, so no task may take longer
// than that tenant's worst Write. A round has one turn per busy group and one for firmware, so
// group 0's share of the host data reads may drop by at most one member's share.
localparam int H2D_HOST_LATENCY = 1150;
localparam int H2D_GROUP0_WRITES = 4;
localparam int H2D_OTHER_WRITES = 2;
localparam int H2D_ALONE_CYCLES = 40000;
localparam int H2D_BUSY_CYCLES = 60000;
localparam int H2D_MEMBERS = 5;  // groups 0 to 3 and firmware
localparam int H2D_PROBE_KIND = 2;

bit fw_feed_on;
int fw_feeds_running;

task automatic fw_write_feed(input int sqid, input int outstanding, input int member,
                             input longint unsigned slba);
  int issued;
  fw_feeds_running++;
  issued = 0;
  while (fw_feed_on) begin
    if (u_drv.outstanding_on(sqid) < outstanding) begin
      fw_timed_io(sqid, OPC_WRITE, 131072, 0, 0, slba + 64'(256 * (issued % 64)), -1, member);
      issued++;
    end else begin
      @(posedge clk);
    end
  end
  fw_feeds_running--;
endtask

task automatic fw_probe_feed(input int sqid, input int member, input longint unsigned slba);
  int issued;
  fw_feeds_running++;
  issued = 0;
  while (fw_feed_on) begin
    fw_timed_io(sqid, OPC_WRITE, 4096, 0, 0, slba + 64'(8 * (issued % 256)), H2D_PROBE_KIND,
                member);
    issued++;
    while (u_drv.outstanding_on(sqid) != 0) @(posedge clk);
    repeat ($urandom % 500) @(posedge clk);
  end
  fw_feeds_running--;
endtask

bit fw_h2d_on;
bit fw_h2d_running;

task automatic fw_h2d_feed();
  int cid;
  int key;
  fw_h2d_running = 1'b1;
  while (fw_h2d_on) begin
    if (u_drv.outstanding_on(0) == 0) begin
      fw_data_cmd(FW_OPC_IMAGE_DOWNLOAD, 8192, 0, .cid(cid), .key(key));
      fw_own_pages(key, 8192, 0, FW_MEMBER_TASKS);
    end else begin
      @(posedge clk);
    end
  end
  fw_h2d_running = 1'b0;
endtask

function automatic bit fw_admin_idle();
  return u_fw.workers_busy == 0 && u_fw.data_jobs.size() == 0 && u_drv.outstanding_on(0) == 0;
endfunction

function automatic real fw_share(int member);
  longint unsigned total;
  total = 0;
  for (int m = 0; m <= FW_MEMBER_TASKS; m++) total += fw_member_bytes[m];
  return total == 0 ? 0.0 : real'(fw_member_bytes[member]) / real'(total);
endfunction

task automatic test_fw_h2d_write_backlog();
  int first_timed;
  int first_log;
  int tasks;
  longint unsigned probe_worst;
  longint unsigned task_worst;
  longint unsigned wait_cycles;
  longint unsigned alone_bytes[FW_MEMBERS];
  longint unsigned busy_bytes[FW_MEMBERS];
  real alone_share;
  real busy_share;
  real alone_rate;
  real busy_rate;

  u_mem.fixed_mode = 1'b1;
  u_mem.fixed_latency = H2D_HOST_LATENCY;
  u_ftl.lat_min = 2;
  u_ftl.lat_max = 2;
  u_ftl.release_lat = 0;
  fw_bring_up(FW_SLOTS, FW_SLOTS);
  u_fw.check_rows = 8;
  u_drv.create_io_queue(2, 64, 2, 1);
  u_drv.create_io_queue(3, 64, 2, 2);
  u_drv.create_io_queue(4, 64, 2, 3);

  // Writes alone, SQ 1 in group 0 from the bring-up
  fw_member_clear();
  fw_port_watch = 1'b1;
  fw_feed_on = 1'b1;
  fork
    fw_write_feed(1, H2D_GROUP0_WRITES, 0, 64'd100_000);
    fw_write_feed(2, H2D_OTHER_WRITES, 1, 64'd200_000);
    fw_write_feed(3, H2D_OTHER_WRITES, 2, 64'd300_000);
  join_none
  repeat (10000) @(posedge clk);
  fork
    fw_probe_feed(4, 3, 64'd400_000);
  join_none
  fw_member_clear();
  first_timed = fw_timed.size();
  repeat (H2D_ALONE_CYCLES) @(posedge clk);
  foreach (alone_bytes[m]) alone_bytes[m] = fw_member_bytes[m];
  alone_share = fw_share(0);
  alone_rate  = real'(fw_member_bytes[0]) / real'(H2D_ALONE_CYCLES);

  // the same with host-to-device tasks
  first_log   = u_fw.task_log.size();
  fw_h2d_on   = 1'b1;
  fork
    fw_h2d_feed();
  join_none
  fw_member_clear();
  first_timed = fw_timed.size();
  repeat (H2D_BUSY_CYCLES) @(posedge clk);
  foreach (busy_bytes[m]) busy_bytes[m] = fw_member_bytes[m];
  busy_share = fw_share(0);
  busy_rate  = real'(fw_member_bytes[0]) / real'(H2D_BUSY_CYCLES);
  fw_h2d_on  = 1'b0;
  while (fw_h2d_running) @(posedge clk);
  while (!fw_admin_idle()) @(posedge clk);
  fw_feed_on = 1'b0;
  while (fw_feeds_running != 0) @(posedge clk);
  fw_wait_timed(200000);
  fw_port_watch = 1'b0;

  // waits of the probe Writes and the tasks posted in the busy phase
  probe_worst   = 0;
  for (int i = first_timed; i < fw_timed.size(); i++) begin
    if (fw_timed[i].kind == H2D_PROBE_KIND && fw_timed[i].finish - fw_timed[i].start > probe_worst)
      probe_worst = fw_timed[i].finish - fw_timed[i].start;
  end
  task_worst = 0;
  tasks = 0;
  for (int t = first_log; t < u_fw.task_log.size(); t++) begin
    if (u_fw.task_log[t].to_host) continue;
    tasks++;
    wait_cycles = u_fw.task_log[t].done - u_fw.task_log[t].posted;
    if (wait_cycles > task_worst) task_worst = wait_cycles;
  end
  $display(
      "fw_h2d_write_backlog: group 0 share %0.3f alone, %0.3f with tasks (%0.2f and %0.2f bytes/cycle)",
      alone_share, busy_share, alone_rate, busy_rate);
  $display(
      "fw_h2d_write_backlog: bytes read alone %0d %0d %0d %0d, with tasks %0d %0d %0d %0d tasks %0d",
      alone_bytes[0], alone_bytes[1], alone_bytes[2], alone_bytes[3], busy_bytes[0], busy_bytes[1],
      busy_bytes[2], busy_bytes[3], busy_bytes[FW_MEMBER_TASKS]);
  $display(
      "fw_h2d_write_backlog: %0d host-to-device tasks, worst post to done %0d cycles, worst 4 KB Write of group 3 %0d cycles",
      tasks, task_worst, probe_worst);
  measure("fw_h2d_task_worst", real'(task_worst), "cycles", real'(probe_worst), 1'b1);
  measure("fw_h2d_group0_share", busy_share, "of host data reads",
          alone_share - 1.0 / real'(H2D_MEMBERS), 1'b0);
  check(tasks >= 8, $sformatf("only %0d host-to-device tasks in the busy phase", tasks));
  fw_end(400000);
  u_fw.check_rows = 64;
endtask

// EVERY FIRMWARE SLOT BUSY WITH TASKS DURING THE READS
// Four 1 MB commands, two in each direction, each keep one slot for all their tasks, so
// firmware holds FW_SLOT_LIMIT slots and posts the next task as soon as a done event is popped.
localparam int BUSY_XFER = 1048576;
localparam real BUSY_TASK_SHARE = 0.75;  // least mean share of the slots with a task in flight

bit fw_busy_watch;
longint unsigned fw_busy_cycles;
longint unsigned fw_busy_task_sum;
longint unsigned fw_busy_held_short;  // cycles with fewer than FW_SLOT_LIMIT slots held

always @(posedge clk) begin
  if (fw_busy_watch) begin
    fw_busy_cycles++;
    fw_busy_task_sum += longint'($countones(u_fw.task_slots));
    if (u_fw.slots_held < u_fw.slot_limit) fw_busy_held_short++;
  end
end

task automatic test_fw_slot_limit_tasks();
  int cid;
  int key;
  int tasks_before;
  real alone_rate;
  real busy_rate;
  real alone_media;
  real busy_media;
  real task_share;
  longint unsigned start;
  bit ok;
  fw_bring_up(FW_SLOTS, FW_SLOTS);
  for (int q = 2; q <= 4; q++) u_drv.create_io_queue(q, 64);

  // Slower host reads and write responses keep each task in flight several times longer than
  // the post and done handling of the one mailbox master, in both phases.
  u_mem.rd_lat_min = 300;
  u_mem.rd_lat_max = 600;
  u_mem.b_lat_min  = 300;
  u_mem.b_lat_max  = 600;
  fw_read_phase(0, alone_rate, alone_media);
  u_drv.wait_idle(100000, ok);

  u_fw.keep_slot = 1'b1;
  u_fw.check_rows = 1;
  u_fw.post_cache = 1'b1;
  u_fw.event_lat_min = 0;
  u_fw.event_lat_max = 0;
  u_fw.gap_max = 0;
  u_fw.bready_pct = 100;
  fw_data_cmd(FW_OPC_VENDOR_TO_HOST, BUSY_XFER, 0, .cid(cid), .key(key));
  fw_data_cmd(FW_OPC_IMAGE_DOWNLOAD, BUSY_XFER, 'h100, .cid(cid), .key(key));
  fw_data_cmd(FW_OPC_VENDOR_TO_HOST, BUSY_XFER, 'h40, 2, .cid(cid), .key(key));
  fw_data_cmd(FW_OPC_IMAGE_DOWNLOAD, BUSY_XFER, 0, .cid(cid), .key(key));
  start = cycle;
  while ($countones(u_fw.task_slots) != FW_SLOTS && cycle - start < 100000) @(posedge clk);
  check($countones(u_fw.task_slots) == FW_SLOTS, "firmware never had a task on every slot");

  tasks_before = u_fw.tasks_posted;
  fw_busy_cycles = 0;
  fw_busy_task_sum = 0;
  fw_busy_held_short = 0;
  fw_busy_watch = 1'b1;
  fw_read_phase(1, busy_rate, busy_media);
  fw_busy_watch = 1'b0;
  task_share = real'(fw_busy_task_sum) / real'(fw_busy_cycles * FW_SLOTS);

  $display(
      "fw_slot_limit_tasks: Reads %0.2f bytes/cycle alone, %0.2f with firmware, %0d tasks meanwhile, slots with a task %0.3f of the time",
      alone_rate, busy_rate, u_fw.tasks_posted - tasks_before, task_share);
  $display("fw_slot_limit_tasks: FTL media requests taken %0.3f alone, %0.3f with firmware",
           alone_media, busy_media);
  check(
      fw_busy_held_short == 0, $sformatf(
      "firmware held fewer than %0d slots in %0d cycles of the Reads", FW_SLOTS, fw_busy_held_short
      ));
  check(u_fw.workers_busy == FW_SLOTS, $sformatf(
        "only %0d firmware commands still running when the Reads ended", u_fw.workers_busy));
  measure("fw_slot_task_share", task_share, "of slot cycles", BUSY_TASK_SHARE, 1'b0);
  measure("fw_ftl_read_rate_share_tasks", busy_rate / alone_rate, "of alone", 8.0 / 9.0, 1'b0);
  measure("fw_ftl_media_share_tasks", busy_media / alone_media, "of alone", 8.0 / 9.0, 1'b0);
  fw_end(1000000);
  u_fw.keep_slot = 1'b0;
  u_fw.check_rows = 64;
  u_fw.post_cache = 1'b0;
  u_fw.gap_max = 2;
  u_fw.bready_pct = 80;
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

initial begin
  wait (test_go);
  if (test_name == "fw_ft01_read_stream") begin
    test_known = 1'b1;
    test_fw_ft01_read_stream();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "fw_h2d_write_backlog") begin
    test_known = 1'b1;
    test_fw_h2d_write_backlog();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "fw_slot_limit_tasks") begin
    test_known = 1'b1;
    test_fw_slot_limit_tasks();
    test_done = 1'b1;
  end
end
