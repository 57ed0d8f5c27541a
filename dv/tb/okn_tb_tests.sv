// COMMON SETTINGS
localparam int NS_SMALL = 1;  // 512-byte blocks
localparam int NS_LARGE = 2;  // 4096-byte blocks
localparam int NS_OFF = 3;  // never active
localparam longint unsigned NS_SMALL_BLOCKS = 64'd2_000_000;
localparam longint unsigned NS_LARGE_BLOCKS = 64'd300_000;
localparam int BW_COMMANDS = 12;  // 128 KB commands per bandwidth run
localparam logic [14:0] STATUS_MEDIA_ERROR = 15'h0281;  // SCT 2, Unrecovered Read Error

// COMMON STEPS
function automatic void check(bit condition, string message);
  if (!condition) tb_error(message);
endfunction

function automatic logic [14:0] dnr_status(logic [7:0] sc);
  return {1'b1, 6'b0, sc};
endfunction

task automatic bring_up(input bit wrr = 1'b0, input int admin_entries = 32,
                        input int admin_cq_entries = 0);
  bit ok;
  u_fw.start();
  u_drv.set_namespace(NS_SMALL, NS_SMALL_BLOCKS, 1'b0);
  u_drv.set_namespace(NS_LARGE, NS_LARGE_BLOCKS, 1'b1);
  u_drv.set_namespace(NS_OFF, 64'd1000, 1'b0, 1'b0);
  u_drv.enable(admin_entries, wrr, 1'b1, admin_cq_entries, ok);
endtask

// Every command done, the FTL holds no tag and no host transfer is outstanding.
task automatic end_idle(input int timeout);
  bit ok;
  u_drv.wait_idle(timeout, ok);
  repeat (200) @(posedge clk);
  for (int i = 0; i < 20000; i++) begin
    if (u_mem.reads_outstanding == 0 && u_mem.writes_outstanding == 0) break;
    @(posedge clk);
  end
  check(u_ftl.cmds.size() == 0, $sformatf("FTL still holds %0d tags", u_ftl.cmds.size()));
  check(u_mem.reads_outstanding == 0 && u_mem.writes_outstanding == 0, $sformatf(
        "host transfers outstanding at the end: %0d reads, %0d writes",
        u_mem.reads_outstanding,
        u_mem.writes_outstanding
        ));
endtask

function automatic int blocks_for(int nsid, int bytes);
  return bytes / (nsid == NS_LARGE ? 4096 : 512) - 1;
endfunction

task automatic random_io(input int sqid, input int max_bytes, input bit allow_flush = 1'b1);
  int cid;
  int nsid;
  int kind;
  int bytes;
  int offset;
  logic [7:0] opcode;
  longint unsigned slba;
  kind   = int'($urandom % (allow_flush ? 10 : 9));
  opcode = kind < 5 ? OPC_READ : (kind < 9 ? OPC_WRITE : OPC_FLUSH);
  nsid   = ($urandom % 3 == 0) ? NS_LARGE : NS_SMALL;
  if (nsid == NS_LARGE) bytes = 4096 * (1 + int'($urandom % (max_bytes / 4096)));
  else bytes = 512 * (1 + int'($urandom % (max_bytes / 512)));
  offset = ($urandom % 2 == 0) ? 0 : 4 * int'($urandom % 1024);
  slba   = longint'($urandom % 100000);
  u_drv.submit(.sqid(sqid), .opcode(opcode), .nsid(nsid), .slba(slba),
               .nlb(blocks_for(nsid, bytes)), .prp1_offset(offset), .cid(cid));
endtask

task automatic io(input int sqid, input logic [7:0] opcode, input int bytes, input int offset = 0,
                  input int nsid = NS_SMALL, input longint unsigned slba = 64'd0,
                  input int list_pad = 0);
  int cid;
  u_drv.submit(.sqid(sqid), .opcode(opcode), .nsid(nsid), .slba(slba),
               .nlb(blocks_for(nsid, bytes)), .prp1_offset(offset), .list_pad(list_pad), .cid(cid));
endtask

function automatic void measure(string name, real value, string unit, real limit, bit at_most);
  $display("MEASURE %s %0.2f %s limit %0.2f", name, value, unit, limit);
  if (at_most ? value > limit : value < limit)
    tb_error($sformatf("%s %0.2f %s misses the limit %0.2f", name, value, unit, limit));
endfunction

function automatic bit event_with(event_kind_e kind, logic [23:0] data, logic [23:0] mask);
  foreach (u_fw.events[i]) begin
    if (u_fw.events[i].kind == kind && (u_fw.events[i].data & mask) == (data & mask)) return 1'b1;
  end
  return 1'b0;
endfunction

task automatic wait_for_event(input event_kind_e kind, input logic [23:0] data,
                              input logic [23:0] mask, input int timeout, output bit found);
  longint unsigned start;
  start = cycle;
  found = 1'b0;
  while (cycle - start < longint'(timeout)) begin
    if (event_with(kind, data, mask)) begin
      found = 1'b1;
      return;
    end
    @(posedge clk);
  end
endtask

task automatic read_csts(output logic [31:0] csts);
  u_drv.bar_read(BAR_CSTS, csts);
endtask

// BASIC PATH
task automatic test_smoke_read();
  int msix_before;
  bring_up();
  u_drv.create_io_queue(1, 64);
  msix_before = u_drv.msix_seen[1];
  io(1, OPC_READ, 4096, 0, NS_SMALL, 64'd100);
  end_idle(20000);
  check(u_ftl.cmds_taken == 1, $sformatf("FTL took %0d commands", u_ftl.cmds_taken));
  check(u_drv.msix_seen[1] > msix_before, "no MSI-X message on vector 1");
endtask

task automatic test_read_write_flush();
  int cid;
  bring_up();
  u_drv.create_io_queue(1, 64);
  u_drv.create_io_queue(2, 64);
  io(1, OPC_WRITE, 16384, 0, NS_SMALL, 64'd2000);
  io(2, OPC_READ, 16384, 0, NS_SMALL, 64'd2000);
  io(1, OPC_WRITE, 8192, 0, NS_LARGE, 64'd70);
  io(2, OPC_READ, 8192, 0, NS_LARGE, 64'd70);
  u_drv.submit(.sqid(1), .opcode(OPC_FLUSH), .nsid(NS_SMALL), .cid(cid));
  u_drv.submit(.sqid(2), .opcode(OPC_FLUSH), .nsid(int'(NSID_ALL)), .cid(cid));
  for (int i = 0; i < 30; i++) random_io(1 + i % 2, 65536);
  end_idle(200000);
  check(u_drv.msix_seen[1] != 0 && u_drv.msix_seen[2] != 0, "no MSI-X message on vector 1 or 2");
endtask

task automatic test_prp2_two_page();
  int cases[6][2] = '{
      '{0, 8192},
      '{32'h800, 4096},
      '{32'h200, 4608},
      '{32'hE00, 1024},
      '{32'h004, 4096},
      '{32'h000, 4608}
  };
  bring_up();
  u_drv.create_io_queue(1, 64);
  for (int i = 0; i < 6; i++) begin
    io(1, OPC_READ, cases[i][1], cases[i][0], NS_SMALL, 64'd400 + 64'(i * 32));
    io(1, OPC_WRITE, cases[i][1], cases[i][0], NS_SMALL, 64'd800 + 64'(i * 32));
  end
  io(1, OPC_READ, 8192, 0, NS_LARGE, 64'd9);
  io(1, OPC_WRITE, 8192, 0, NS_LARGE, 64'd19);
  end_idle(100000);
endtask

task automatic test_unaligned_prp1();
  int offsets[3] = '{32'h4, 32'h100, 32'hFFC};
  int sizes  [3] = '{512, 4096, 12288};
  bring_up();
  u_drv.create_io_queue(1, 64);
  u_drv.create_io_queue(2, 64);
  foreach (offsets[i]) begin
    foreach (sizes[j]) begin
      io(1, OPC_READ, sizes[j], offsets[i], NS_SMALL, 64'(1000 + 100 * (3 * i + j)));
      io(2, OPC_WRITE, sizes[j], offsets[i], NS_SMALL, 64'(5000 + 100 * (3 * i + j)));
    end
  end
  end_idle(200000);
endtask

task automatic test_chunk_in_beat();
  int offsets[4] = '{32'h14, 32'h4, 32'h1C, 32'h104};
  int sizes  [3] = '{8192, 12288, 65536};
  bring_up();
  u_drv.create_io_queue(1, 64);
  foreach (offsets[i]) begin
    foreach (sizes[j]) begin
      io(1, OPC_READ, sizes[j], offsets[i], NS_SMALL, 64'(3000 + 200 * (3 * i + j)));
      io(1, OPC_WRITE, sizes[j], offsets[i], NS_SMALL, 64'(9000 + 200 * (3 * i + j)));
    end
  end
  io(1, OPC_READ, 16384, 32'h10C, NS_LARGE, 64'd500);
  io(1, OPC_WRITE, 16384, 32'h10C, NS_LARGE, 64'd600);
  end_idle(300000);
endtask

task automatic test_prp_list();
  int pages[9] = '{3, 4, 5, 8, 9, 16, 31, 33, 64};
  bring_up();
  u_drv.create_io_queue(1, 64);
  u_drv.create_io_queue(2, 64);
  foreach (pages[i]) begin
    io(1, OPC_READ, 4096 * (pages[i] - 1), 4 * int'($urandom % 1024), NS_SMALL, 64'(20000 * i));
    io(2, OPC_WRITE, 4096 * (pages[i] - 1), 4 * int'($urandom % 1024), NS_SMALL,
       64'(20000 * i + 10000));
  end

  // lists that start two entries before their page ends, with PRP1 off its page start
  io(1, OPC_READ, 16384, 32'h100, NS_SMALL, 64'd300000, 2);
  io(2, OPC_WRITE, 16384, 32'h100, NS_SMALL, 64'd310000, 2);
  io(1, OPC_READ, 65536, 32'h104, NS_LARGE, 64'd1000, 2);
  io(2, OPC_WRITE, 262144, 32'h100, NS_SMALL, 64'd320000, 2);

  // chained lists at the largest transfer
  io(1, OPC_READ, 1 << 20, 0, NS_LARGE, 64'd2000, 100);
  io(2, OPC_WRITE, 1 << 19, 32'h104, NS_SMALL, 64'd400000, 2);
  io(1, OPC_READ, 1 << 20, 32'hFFC, NS_SMALL, 64'd600000, 255);
  end_idle(600000);
endtask

// ERRORS FOUND BY PARSE
task automatic test_parse_errors();
  int cid;
  longint unsigned page;
  longint unsigned list;
  bring_up();
  u_drv.create_io_queue(1, 64);
  page = u_drv.alloc_page();
  list = u_drv.alloc_page();

  // one command per row, in table order
  u_drv.submit(.sqid(1), .opcode(OPC_READ), .nsid(NS_SMALL), .nlb(7), .psdt(2'b01), .raw_prp(1'b1),
               .raw_prp1(page), .exp_status(dnr_status(SC_INVALID_FIELD)), .cid(cid));
  u_drv.submit(.sqid(1), .opcode(OPC_READ), .nsid(0), .nlb(7), .raw_prp(1'b1), .raw_prp1(page),
               .exp_status(dnr_status(SC_INVALID_NAMESPACE)), .cid(cid));
  u_drv.submit(.sqid(1), .opcode(OPC_READ), .nsid(17), .nlb(7), .raw_prp(1'b1), .raw_prp1(page),
               .exp_status(dnr_status(SC_INVALID_NAMESPACE)), .cid(cid));
  u_drv.submit(.sqid(1), .opcode(OPC_WRITE), .nsid(NS_OFF), .nlb(7), .raw_prp(1'b1),
               .raw_prp1(page), .exp_status(dnr_status(SC_INVALID_NAMESPACE)), .cid(cid));
  u_drv.submit(.sqid(1), .opcode(OPC_READ), .nsid(int'(NSID_ALL)), .nlb(7), .raw_prp(1'b1),
               .raw_prp1(page), .exp_status(dnr_status(SC_INVALID_NAMESPACE)), .cid(cid));
  u_drv.submit(.sqid(1), .opcode(OPC_FLUSH), .nsid(NS_OFF),
               .exp_status(dnr_status(SC_INVALID_NAMESPACE)), .cid(cid));
  u_drv.submit(.sqid(1), .opcode(OPC_READ), .nsid(NS_SMALL), .slba(NS_SMALL_BLOCKS - 1), .nlb(1),
               .raw_prp(1'b1), .raw_prp1(page), .exp_status(dnr_status(SC_LBA_OUT_OF_RANGE)),
               .cid(cid));
  u_drv.submit(.sqid(1), .opcode(OPC_WRITE), .nsid(NS_LARGE), .slba(NS_LARGE_BLOCKS), .nlb(0),
               .raw_prp(1'b1), .raw_prp1(page), .exp_status(dnr_status(SC_LBA_OUT_OF_RANGE)),
               .cid(cid));
  u_drv.submit(.sqid(1), .opcode(OPC_READ), .nsid(NS_SMALL), .nlb(2048), .raw_prp(1'b1),
               .raw_prp1(page), .raw_prp2(list), .exp_status(dnr_status(SC_INVALID_FIELD)),
               .cid(cid));
  u_drv.submit(.sqid(1), .opcode(OPC_WRITE), .nsid(NS_LARGE), .nlb(256), .raw_prp(1'b1),
               .raw_prp1(page), .raw_prp2(list), .exp_status(dnr_status(SC_INVALID_FIELD)),
               .cid(cid));
  u_drv.submit(.sqid(1), .opcode(OPC_READ), .nsid(NS_SMALL), .nlb(7), .raw_prp(1'b1),
               .raw_prp1(page + 2), .exp_status(dnr_status(SC_INVALID_PRP_OFFSET)), .cid(cid));
  u_drv.submit(.sqid(1), .opcode(OPC_READ), .nsid(NS_SMALL), .nlb(15), .raw_prp(1'b1),
               .raw_prp1(page), .raw_prp2(list + 64'h200),
               .exp_status(dnr_status(SC_INVALID_PRP_OFFSET)), .cid(cid));
  u_drv.submit(.sqid(1), .opcode(OPC_WRITE), .nsid(NS_SMALL), .nlb(31), .raw_prp(1'b1),
               .raw_prp1(page), .raw_prp2(list + 64'h4),
               .exp_status(dnr_status(SC_INVALID_PRP_OFFSET)), .cid(cid));

  // priority between rows
  u_drv.submit(.sqid(1), .opcode(OPC_READ), .nsid(0), .nlb(7), .psdt(2'b10), .raw_prp(1'b1),
               .raw_prp1(page), .exp_status(dnr_status(SC_INVALID_FIELD)), .cid(cid));
  u_drv.submit(.sqid(1), .opcode(OPC_FLUSH), .nsid(NS_OFF), .psdt(2'b01),
               .exp_status(dnr_status(SC_INVALID_FIELD)), .cid(cid));
  u_drv.submit(.sqid(1), .opcode(OPC_READ), .nsid(NS_OFF), .slba(64'd5000), .nlb(7), .raw_prp(1'b1),
               .raw_prp1(page), .exp_status(dnr_status(SC_INVALID_NAMESPACE)), .cid(cid));
  u_drv.submit(.sqid(1), .opcode(OPC_READ), .nsid(NS_SMALL), .slba(NS_SMALL_BLOCKS - 10),
               .nlb(4000), .raw_prp(1'b1), .raw_prp1(page + 2), .raw_prp2(list),
               .exp_status(dnr_status(SC_LBA_OUT_OF_RANGE)), .cid(cid));
  u_drv.submit(.sqid(1), .opcode(OPC_WRITE), .nsid(NS_SMALL), .nlb(3000), .raw_prp(1'b1),
               .raw_prp1(page + 2), .raw_prp2(list + 1), .exp_status(dnr_status(SC_INVALID_FIELD)),
               .cid(cid));

  // limits that pass
  u_drv.submit(.sqid(1), .opcode(OPC_FLUSH), .nsid(int'(NSID_ALL)), .cid(cid));
  u_drv.submit(.sqid(1), .opcode(OPC_READ), .nsid(NS_SMALL), .slba(NS_SMALL_BLOCKS - 8), .nlb(7),
               .cid(cid));
  u_drv.submit(.sqid(1), .opcode(OPC_READ), .nsid(NS_LARGE), .nlb(255), .cid(cid));

  // a list entry with an offset is found while data moves
  u_drv.submit(.sqid(1), .opcode(OPC_READ), .nsid(NS_SMALL), .nlb(31), .bad_entry(2),
               .exp_sc(SC_INVALID_PRP_OFFSET), .cid(cid));
  u_drv.submit(.sqid(1), .opcode(OPC_WRITE), .nsid(NS_SMALL), .nlb(31), .bad_entry(3),
               .exp_sc(SC_INVALID_PRP_OFFSET), .cid(cid));
  end_idle(100000);
endtask

// FIRMWARE PATH
task automatic test_admin_forward();
  int cid;
  int expected;
  int taken;
  bring_up(1'b0, 16, 4);
  u_drv.create_io_queue(1, 64);
  taken = u_ftl.cmds_taken;
  u_drv.submit(.sqid(0), .opcode(8'h06), .nsid(0), .cid(cid));
  u_drv.submit(.sqid(0), .opcode(8'h0A), .nsid(0), .cid(cid));
  u_drv.submit(.sqid(0), .opcode(8'h09), .nsid(0), .cid(cid));
  u_drv.submit(.sqid(0), .opcode(OPC_READ), .nsid(0), .cid(cid));
  u_drv.submit(.sqid(0), .opcode(8'hC1), .nsid(0), .cid(cid));
  u_drv.submit(.sqid(1), .opcode(8'h09), .nsid(NS_SMALL), .cid(cid));
  u_drv.submit(.sqid(1), .opcode(8'h05), .nsid(NS_SMALL), .cid(cid));
  u_drv.submit(.sqid(1), .opcode(OPC_READ), .nsid(NS_SMALL), .fuse(2'b01), .cid(cid));
  u_drv.submit(.sqid(1), .opcode(OPC_WRITE), .nsid(NS_SMALL), .fuse(2'b10), .cid(cid));
  expected = 9;
  end_idle(50000);

  // the admin CQ fills while the host holds it, so firmware posts are refused and retried
  u_drv.cq_mode[0] = u_drv.CQ_HOLD;
  for (int i = 0; i < 8; i++) u_drv.submit(.sqid(0), .opcode(8'h06), .nsid(0), .cid(cid));
  expected += 8;
  repeat (3000) @(posedge clk);
  check(u_fw.refused != 0, "no admin completion was refused while the admin CQ was full");
  u_drv.cq_mode[0]  = u_drv.CQ_ONE;
  u_drv.cq_delay[0] = 100;
  end_idle(100000);
  check(u_fw.forwarded == expected, $sformatf(
        "firmware saw %0d commands, expected %0d", u_fw.forwarded, expected));
  check(u_ftl.cmds_taken == taken, "a forwarded command reached the FTL");
endtask

// MANY QUEUES
int threads_done;

task automatic queue_worker(input int sqid, input int count, input int max_bytes);
  for (int i = 0; i < count; i++) begin
    random_io(sqid, max_bytes);
    repeat ($urandom % 40) @(posedge clk);
  end
  threads_done++;
endtask

task automatic test_many_queues();
  bring_up(1'b1);
  u_fw.set_arb(3, 2, 1, 3);
  for (int q = 1; q <= MAX_IO_QUEUES; q++) begin
    u_drv.create_io_queue(q, 16 + 16 * int'($urandom % 4), int'($urandom % 3) + 1,
                          int'($urandom % MAX_GROUPS));
    u_drv.cq_mode[q]  = ($urandom % 4 == 0) ? u_drv.CQ_ONE : u_drv.CQ_BATCH;
    u_drv.cq_delay[q] = int'($urandom % 50);
  end
  u_mem.ar_ready_pct = 70;
  u_mem.aw_ready_pct = 70;
  u_mem.w_ready_pct = 80;
  u_mem.r_idle_pct = 20;
  u_mem.rd_lat_min = 20;
  u_mem.rd_lat_max = 400;
  u_ftl.cmd_ready_pct = 70;
  u_ftl.grant_ready_pct = 80;
  u_ftl.wr_post_ready_pct = 70;
  threads_done = 0;
  for (int q = 1; q <= MAX_IO_QUEUES; q++) begin
    automatic int sqid = q;
    fork
      queue_worker(sqid, 3, 16384);
    join_none
  end
  while (threads_done < MAX_IO_QUEUES) @(posedge clk);
  end_idle(400000);
endtask

// DOORBELLS AND QUEUE SIZES
task automatic test_tail_beyond_size();
  bit found;
  int taken;
  bring_up();
  u_drv.create_io_queue(1, 16);
  taken = u_ftl.cmds_taken;
  u_drv.bar_write(BAR_DOORBELL + 16'd8, 32'd16);
  wait_for_event(EVT_DB_VALUE, 24'h000001, 24'h0001FF, 5000, found);
  check(found, "no invalid doorbell value event for SQ 1 tail 16");
  u_drv.bar_write(BAR_DOORBELL + 16'd8, 32'd200);
  u_drv.bar_write(BAR_DOORBELL + 16'd12, 32'd16);
  wait_for_event(EVT_DB_VALUE, 24'h000101, 24'h0001FF, 5000, found);
  check(found, "no invalid doorbell value event for CQ 1 head 16");
  u_fw.events.delete();
  u_drv.bar_write(BAR_DOORBELL + 16'd12, 32'd5);
  wait_for_event(EVT_DB_VALUE, 24'h000101, 24'h0001FF, 5000, found);
  check(found, "no invalid doorbell value event for CQ 1 head past the tail");
  u_drv.bar_write(BAR_DOORBELL + 16'(8 * 7), 32'd1);
  wait_for_event(EVT_DB_REGISTER, 24'h000007, 24'h0001FF, 5000, found);
  check(found, "no invalid doorbell register event for SQ 7");
  u_drv.bar_write(BAR_DOORBELL + 16'd8, 32'd0);
  repeat (500) @(posedge clk);
  check(u_ftl.cmds_taken == taken, "an ignored doorbell started a command");
  check(!u_fw.events.size() || u_fw.event_count(EVT_DB_VALUE) == 1,
        "a tail equal to the current tail raised an event");

  for (int i = 0; i < 40; i++) io(1, OPC_READ, 4096, 0, NS_SMALL, 64'(i * 8));
  end_idle(100000);
  check(u_ftl.cmds_taken == taken + 40, $sformatf(
        "FTL took %0d commands, expected %0d", u_ftl.cmds_taken - taken, 40));
endtask

// Firmware pops no event while the host rings 45 doorbells of queues that do not exist. The
// writes are held once the event path is full, and every event arrives once firmware pops again.
task automatic test_event_hold();
  localparam int DOORBELLS = 45;
  localparam int FIRST_QID = 200;
  int written;
  int seen;
  bring_up();
  u_drv.create_io_queue(1, 16);
  repeat (200) @(posedge clk);
  u_fw.auto_on = 1'b0;
  u_fw.events.delete();
  written = 0;
  fork
    for (int k = 0; k < DOORBELLS; k++) begin
      u_drv.bar_write(BAR_DOORBELL + 16'(8 * (FIRST_QID + k)), 32'd1);
      written++;
    end
  join_none
  repeat (3000) @(posedge clk);
  $display("event hold: %0d of %0d doorbell writes taken with no event popped", written, DOORBELLS);
  check(written < DOORBELLS, "every doorbell write taken while firmware popped no event");

  u_fw.auto_on = 1'b1;
  for (int i = 0; i < 20000 && written < DOORBELLS; i++) @(posedge clk);
  check(written == DOORBELLS, $sformatf("%0d of %0d doorbell writes taken", written, DOORBELLS));
  repeat (2000) @(posedge clk);
  seen = 0;
  foreach (u_fw.events[i]) begin
    if (u_fw.events[i].kind == EVT_DB_REGISTER) begin
      check(u_fw.events[i].data[7:0] == 8'(FIRST_QID + seen), $sformatf(
            "event %0d names qid %0d", seen, u_fw.events[i].data[7:0]));
      seen++;
    end
  end
  check(seen == DOORBELLS, $sformatf("%0d of %0d invalid doorbell events seen", seen, DOORBELLS));

  for (int i = 0; i < 8; i++) io(1, OPC_READ, 4096, 0, NS_SMALL, 64'(i * 8));
  end_idle(100000);
endtask

task automatic test_queue_size_two_wrap();
  bring_up();
  u_drv.create_io_queue(1, 2);
  u_drv.create_io_queue(2, 2);
  u_mem.rd_lat_min = 5;
  u_mem.rd_lat_max = 100;
  fork
    for (int i = 0; i < 30; i++) random_io(1, 8192);
    for (int i = 0; i < 30; i++) random_io(2, 8192);
  join
  end_idle(200000);
  check(u_drv.sq_done[1] == 30 && u_drv.sq_done[2] == 30, "queues of size two did not finish");
endtask

task automatic test_cq_full_one_at_a_time();
  int posted;
  bring_up();
  u_drv.create_io_queue(.qid(1), .entries(64), .cq_size(8));
  u_drv.cq_mode[1] = u_drv.CQ_HOLD;
  for (int i = 0; i < 40; i++)
    io(1, i % 3 == 2 ? OPC_WRITE : OPC_READ, 4096, 0, NS_SMALL, 64'(i * 8));
  repeat (5000) @(posedge clk);
  posted = (u_drv.cq_shadow_tail[1] - u_drv.cq_head_db[1] + 8) % 8;
  check(posted == 7, $sformatf("CQ of 8 entries holds %0d CQEs while the host waits", posted));
  u_drv.cq_mode[1]  = u_drv.CQ_ONE;
  u_drv.cq_delay[1] = 60;
  end_idle(200000);
endtask

// DATA READ TAGS
task automatic test_data_read_tags();
  bring_up();
  u_drv.create_io_queue(1, 64);
  u_drv.create_io_queue(2, 64);
  u_drv.create_io_queue(3, 64);
  u_mem.rd_lat_min = 1200;
  u_mem.rd_lat_max = 1500;
  u_mem.clear_stats();
  for (int i = 0; i < 6; i++) io(1 + i % 3, OPC_WRITE, 131072, 0, NS_SMALL, 64'(i * 256));
  end_idle(300000);
  check(u_mem.max_data_reads_outstanding == MAX_DATA_READ_TAGS, $sformatf(
        "at most %0d data reads were outstanding, expected %0d",
        u_mem.max_data_reads_outstanding,
        MAX_DATA_READ_TAGS
        ));
endtask

// HOST MEMORY ERRORS
task automatic test_axi_errors();
  int cid;
  bit ok;
  bit found;
  logic [31:0] csts;
  bring_up();
  u_drv.create_io_queue(1, 64);
  u_drv.create_io_queue(2, 16);

  // data read error on a Write
  u_drv.submit(.sqid(1), .opcode(OPC_WRITE), .nsid(NS_SMALL), .nlb(31),
               .data_error(u_drv.ERR_DATA_READ), .exp_sc(SC_DATA_XFER_ERROR), .cid(cid));
  end_idle(50000);
  u_mem.clear_errors();

  // data write error on a Read, answered before the CQE is built
  u_mem.b_lat_min   = 2;
  u_mem.b_lat_max   = 4;
  u_ftl.cpl_lat_min = 1500;
  u_ftl.cpl_lat_max = 1500;
  u_drv.submit(.sqid(1), .opcode(OPC_READ), .nsid(NS_SMALL), .nlb(31),
               .data_error(u_drv.ERR_DATA_WRITE), .exp_sc(SC_DATA_XFER_ERROR), .cid(cid));
  end_idle(50000);
  u_mem.clear_errors();

  // data write error answered after the CQE: success, then a late error event
  u_mem.b_lat_min   = 3000;
  u_mem.b_lat_max   = 3000;
  u_ftl.cpl_lat_min = 1;
  u_ftl.cpl_lat_max = 2;
  u_drv.submit(.sqid(1), .opcode(OPC_READ), .nsid(NS_SMALL), .nlb(15),
               .data_error(u_drv.ERR_DATA_WRITE), .exp_sc(SC_SUCCESS), .cid(cid));
  end_idle(50000);
  wait_for_event(EVT_LATE_ERROR, 24'h010000 | 24'(cid), 24'hFFFFFF, 5000, found);
  check(found, $sformatf("no late data write error event for SQ 1 cid %0d", cid));
  u_mem.clear_errors();
  u_mem.b_lat_min = 2;
  u_mem.b_lat_max = 20;

  // PRP list read error
  u_drv.submit(.sqid(1), .opcode(OPC_READ), .nsid(NS_SMALL), .nlb(63),
               .data_error(u_drv.ERR_LIST_READ), .exp_sc(SC_DATA_XFER_ERROR), .cid(cid));
  u_drv.submit(.sqid(1), .opcode(OPC_WRITE), .nsid(NS_SMALL), .nlb(63),
               .data_error(u_drv.ERR_LIST_READ), .exp_sc(SC_DATA_XFER_ERROR), .cid(cid));
  end_idle(50000);
  u_mem.clear_errors();

  // traffic is unharmed
  for (int i = 0; i < 8; i++) random_io(1, 32768);
  end_idle(100000);

  // SQE fetch error: fatal status, the entries are not executed
  u_mem.add_error(u_drv.sq_base[2], 64 * 16, 1'b0, AXI_RESP_SLVERR, -1);
  io(2, OPC_READ, 4096, 0, NS_SMALL, 64'd10);
  u_drv.wait_csts(32'h2, 32'h2, 20000, ok);
  check(ok, "CSTS.CFS did not set after an SQE fetch read error");
  wait_for_event(EVT_FATAL, 24'(FATAL_FETCH_READ), 24'h3, 5000, found);
  check(found, "no fatal event with the fetch read cause");
  repeat (2000) @(posedge clk);
  check(u_drv.sq_done[2] == 0, "an entry of a failed fetch completed");

  // controller reset clears CFS, and the admin pair is reloaded from the kept registers
  u_mem.clear_errors();
  u_drv.disable_ctrl(1'b0, 100000, ok);
  read_csts(csts);
  check(csts[1:0] == 2'b00, $sformatf("CSTS %h after the controller reset", csts));
  u_drv.enable(32, 1'b0, 1'b0, 0, ok);
  u_drv.create_io_queue(1, 64);
  for (int i = 0; i < 8; i++) random_io(1, 16384);
  end_idle(100000);
endtask

// FTL ERRORS
task automatic test_ftl_error_read();
  int cid;
  bring_up();
  u_drv.create_io_queue(1, 64);
  u_ftl.inject(64'd5000, 2, STATUS_MEDIA_ERROR);
  u_ftl.inject(64'd6000, 0, STATUS_MEDIA_ERROR);
  u_ftl.inject(64'd7000, 1, STATUS_MEDIA_ERROR);
  u_ftl.inject(64'd7500, 0, STATUS_MEDIA_ERROR);
  u_drv.submit(.sqid(1), .opcode(OPC_READ), .nsid(NS_SMALL), .slba(64'd5000), .nlb(63),
               .exp_status(STATUS_MEDIA_ERROR), .cid(cid));
  u_drv.submit(.sqid(1), .opcode(OPC_READ), .nsid(NS_SMALL), .slba(64'd6000), .nlb(31),
               .exp_status(STATUS_MEDIA_ERROR), .cid(cid));
  u_drv.submit(.sqid(1), .opcode(OPC_WRITE), .nsid(NS_SMALL), .slba(64'd7000), .nlb(31),
               .exp_status(STATUS_MEDIA_ERROR), .cid(cid));
  u_drv.submit(.sqid(1), .opcode(OPC_WRITE), .nsid(NS_SMALL), .slba(64'd7500), .nlb(31),
               .exp_status(STATUS_MEDIA_ERROR), .cid(cid));
  end_idle(50000);
  for (int i = 0; i < 12; i++) random_io(1, 32768, 1'b0);
  end_idle(100000);
endtask

// RESET
task automatic test_reset_first_cycle();
  longint unsigned release_cycle;
  longint unsigned bar_cycle;
  longint unsigned mbx_cycle;
  logic [31:0] value;
  bit bar_done;
  bit mbx_done;
  bring_up();
  u_drv.create_io_queue(1, 16);
  io(1, OPC_READ, 4096);
  end_idle(20000);

  // reset again, with a BAR0 and a mailbox read waiting when it ends
  u_fw.auto_on = 1'b0;
  rst_n <= 1'b0;
  u_ref.ref_reset();
  @(posedge clk);
  u_drv.bar_idle();
  u_fw.mbx_idle();
  u_drv.reset_state();
  repeat (4) @(posedge clk);
  u_drv.host_bar_arvalid <= 1'b1;
  u_drv.host_bar_ar <= '{addr: BAR_CC, prot: 3'b000};
  u_fw.fw_mbx_arvalid <= 1'b1;
  u_fw.fw_mbx_ar <= '{addr: 16'h0C0, prot: 3'b000};
  @(posedge clk);
  #0.5 rst_n = 1'b1;
  release_cycle = cycle;
  bar_done = 1'b0;
  mbx_done = 1'b0;
  while (!bar_done || !mbx_done) begin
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
      bar_done  = 1'b1;
      bar_cycle = cycle;
      u_drv.host_bar_arvalid <= 1'b0;
    end
    if (!mbx_done && fw_mbx_arvalid && mbx_fw_arready) begin
      mbx_done  = 1'b1;
      mbx_cycle = cycle;
      u_fw.fw_mbx_arvalid <= 1'b0;
    end
    if (cycle - release_cycle > 100) break;
  end
  check(bar_done && mbx_done, "a read waiting at reset release was never accepted");
  check(bar_cycle - release_cycle >= 3 && mbx_cycle - release_cycle >= 3, $sformatf(
        "reads accepted %0d and %0d cycles after rst_n rose",
        bar_cycle - release_cycle,
        mbx_cycle - release_cycle
        ));
  u_drv.host_bar_rready <= 1'b1;
  u_fw.fw_mbx_rready <= 1'b1;
  bar_done = 1'b0;
  mbx_done = 1'b0;
  for (int i = 0; i < 100 && (!bar_done || !mbx_done); i++) begin
    @(posedge clk);
    if (bar_host_rvalid && host_bar_rready && !bar_done) begin
      bar_done = 1'b1;
      check(bar_host_r.data == 32'h0, $sformatf("CC read %h after reset", bar_host_r.data));
      u_drv.host_bar_rready <= 1'b0;
    end
    if (mbx_fw_rvalid && fw_mbx_rready && !mbx_done) begin
      mbx_done = 1'b1;
      check(mbx_fw_r.data == 32'h0000_1010, $sformatf(
            "SLOT_LIMITS read %h after reset", mbx_fw_r.data));
      u_fw.fw_mbx_rready <= 1'b0;
    end
  end
  check(bar_done && mbx_done, "no read data after reset");

  // registers at their reset values
  u_drv.bar_read(BAR_CSTS, value);
  check(value == 32'h0, $sformatf("CSTS %h after reset", value));
  u_drv.bar_read(BAR_AQA, value);
  check(value == 32'h0, $sformatf("AQA %h after reset", value));
  u_drv.bar_read(BAR_MSIX_TABLE + 16'd12, value);
  check(value[0] == 1'b1, "MSI-X entry 0 not masked after reset");
  u_fw.config_read(16'h000, value);
  check(value == 32'h0001_0000, $sformatf("MBX_VERSION %h", value));
  u_fw.config_read(16'h0B8, value);
  check(value == 32'd57500, $sformatf("INTR_TICK %0d after reset", value));
  u_fw.config_read(16'h0AC, value);
  check(value == 32'h0, $sformatf("NS_ATTR %h after reset", value));

  // and the block works again
  bring_up();
  u_drv.create_io_queue(1, 16);
  for (int i = 0; i < 6; i++) random_io(1, 16384);
  end_idle(100000);
endtask

task automatic test_reset_mid_traffic();
  bring_up();
  for (int q = 1; q <= 4; q++) u_drv.create_io_queue(q, 64);
  u_mem.rd_lat_min = 200;
  u_mem.rd_lat_max = 600;
  for (int i = 0; i < 8; i++) io(1 + i % 4, OPC_WRITE, 65536, 0, NS_SMALL, 64'(i * 128));
  for (int i = 0; i < 8; i++) io(1 + i % 4, OPC_READ, 65536, 32'h100, NS_SMALL, 64'(i * 128));
  repeat (1500) @(posedge clk);

  // quiet the BAR0 and mailbox masters, then reset with data moving
  u_fw.auto_on = 1'b0;
  u_drv.consumer_on = 1'b0;
  while (u_drv.bar_busy || u_fw.mbx_busy) @(posedge clk);
  check(u_mem.reads_outstanding != 0 || u_mem.writes_outstanding != 0,
        "no host transfer outstanding when rst_n was asserted");
  rst_n <= 1'b0;
  u_ref.ref_reset();
  @(posedge clk);
  u_drv.bar_idle();
  u_fw.mbx_idle();
  u_drv.forget_all();
  u_drv.reset_state();
  u_drv.consumer_on = 1'b1;
  repeat (10) @(posedge clk);
  #0.5 rst_n = 1'b1;
  repeat (4) @(posedge clk);
  check(!dma_host_arvalid && !dma_host_awvalid && !nvme_ftl_cmd_valid && !nvme_ftl_grant_valid,
        "the block issued a request right after rst_n rose");

  // everything starts again from reset values
  u_mem.rd_lat_min = 10;
  u_mem.rd_lat_max = 60;
  bring_up();
  for (int q = 1; q <= 2; q++) u_drv.create_io_queue(q, 64);
  for (int i = 0; i < 12; i++) random_io(1 + i % 2, 32768);
  end_idle(100000);
endtask

task automatic test_cc_en_toggle();
  bit ok;
  bit found;
  longint unsigned start;
  int cid;
  logic [31:0] csts;
  bring_up();
  for (int q = 1; q <= 4; q++) u_drv.create_io_queue(q, 64);
  for (int i = 0; i < 8; i++) random_io(1 + i % 4, 16384);
  end_idle(100000);

  // traffic with every data read tag out when CC.EN clears
  u_mem.rd_lat_min = 800;
  u_mem.rd_lat_max = 1200;
  for (int i = 0; i < 4; i++) io(1 + i % 4, OPC_WRITE, 131072, 0, NS_SMALL, 64'(i * 256));
  for (int i = 0; i < 8; i++) io(1 + i % 4, OPC_READ, 16384, 0, NS_SMALL, 64'(50000 + i * 32));
  start = cycle;
  while (u_mem.data_reads_outstanding < MAX_DATA_READ_TAGS && cycle - start < 40000) @(posedge clk);
  check(u_mem.data_reads_outstanding == MAX_DATA_READ_TAGS, $sformatf(
        "only %0d data reads outstanding before CC.EN cleared", u_mem.data_reads_outstanding));
  u_drv.disable_ctrl(1'b0, 200000, ok);
  check(u_drv.reset_reads_left == 0 && u_drv.reset_writes_left == 0, $sformatf(
        "CSTS.RDY cleared with %0d reads and %0d writes outstanding",
        u_drv.reset_reads_left,
        u_drv.reset_writes_left
        ));
  check(u_ftl.aborts == 1, $sformatf("FTL saw %0d abort requests", u_ftl.aborts));
  check(u_fw.event_count(EVT_CTRL_RESET) == 1, "no controller reset event");
  read_csts(csts);
  check(csts[1:0] == 2'b00, $sformatf("CSTS %h after the controller reset", csts));

  // enable again without rewriting AQA, ASQ and ACQ
  u_mem.rd_lat_min = 10;
  u_mem.rd_lat_max = 60;
  u_drv.enable(32, 1'b0, 1'b0, 0, ok);
  u_drv.submit(.sqid(0), .opcode(8'h06), .nsid(0), .cid(cid));
  for (int q = 1; q <= 2; q++) u_drv.create_io_queue(q, 64);
  for (int i = 0; i < 16; i++) random_io(1 + i % 2, 32768);
  end_idle(200000);
  wait_for_event(EVT_ENABLED, 24'h0, 24'h0, 10, found);
  check(found, "no controller enabled event");
endtask

task automatic test_shutdown();
  bit ok;
  bit found;
  int taken;
  int fetches;
  logic [31:0] csts;
  bring_up();
  u_drv.create_io_queue(1, 64);
  u_drv.create_io_queue(2, 64);
  for (int i = 0; i < 24; i++) io(1 + i % 2, OPC_READ, 16384, 0, NS_SMALL, 64'(i * 32));
  u_drv.bar_write(BAR_CC, u_drv.cc_value(1'b1, 1'b0, 2'b01));
  read_csts(csts);
  check(csts[3:2] != 2'b00, $sformatf("CSTS.SHST %0d right after CC.SHN", csts[3:2]));
  wait_for_event(EVT_SHUTDOWN, 24'h0, 24'h1, 5000, found);
  check(found, "no normal shutdown event");
  u_drv.wait_csts(32'hC, 32'h8, 200000, ok);
  check(ok, "CSTS.SHST did not reach shutdown complete");
  check(u_ftl.cmds.size() == 0, "fast-path command in the FTL at SHST 10b");
  check(u_mem.writes_outstanding == 0, "write response outstanding at SHST 10b");

  // no admission after shutdown
  taken   = u_ftl.cmds_taken;
  fetches = 0;
  io(1, OPC_READ, 4096, 0, NS_SMALL, 64'd9000);
  repeat (2000) begin
    @(posedge clk);
    if (dma_host_arvalid && host_dma_arready && dma_host_ar.id[7:6] == RD_SRC_FETCH) fetches++;
  end
  check(fetches == 0, "SQE fetched after shutdown");
  check(u_ftl.cmds_taken == taken, "command issued after shutdown");

  // the host resets the controller, which drops the entries never admitted
  u_drv.disable_ctrl(1'b0, 100000, ok);
endtask

task automatic test_two_tenants();
  longint unsigned sum_before;
  int done_before;
  real alone;
  real shared;
  longint unsigned start;
  longint unsigned elapsed;
  int noisy_done;
  int cid;
  localparam int T_SUST = 200;
  bring_up();
  u_fw.set_group(1, GP_T_SUST, 32'(T_SUST << RATE_FRAC_W));
  u_fw.set_group(1, GP_TAU_SUST, 32'h0);
  for (int q = 1; q <= 4; q++) u_drv.create_io_queue(q, 64, 2, 1);
  u_drv.create_io_queue(5, 64, 2, 2);
  u_ftl.lat_min   = 30;
  u_ftl.lat_max   = 30;
  u_ftl.flush_lat = 30;

  // The quiet tenant probes with Flush, one at a time, so the FTL model's own
  // media port adds nothing to its latency.
  for (int i = 0; i < 30; i++) begin
    u_drv.submit(.sqid(5), .opcode(OPC_FLUSH), .nsid(NS_SMALL), .cid(cid));
    while (u_drv.outstanding_on(5) != 0) @(posedge clk);
  end
  alone = real'(u_drv.sq_lat_sum[5]) / real'(u_drv.sq_done[5]);

  // noisy tenant floods its four queues
  start = cycle;
  fork
    for (int i = 0; i < 120; i++) io(1 + i % 4, OPC_READ, 4096, 0, NS_SMALL, 64'(100000 + i * 8));
  join_none
  repeat (500) @(posedge clk);
  sum_before  = u_drv.sq_lat_sum[5];
  done_before = u_drv.sq_done[5];
  for (int i = 0; i < 30; i++) begin
    u_drv.submit(.sqid(5), .opcode(OPC_FLUSH), .nsid(NS_SMALL), .cid(cid));
    while (u_drv.outstanding_on(5) != 0) @(posedge clk);
  end
  shared = real'(u_drv.sq_lat_sum[5] - sum_before) / real'(u_drv.sq_done[5] - done_before);
  elapsed = cycle - start;
  noisy_done = 0;
  for (int q = 1; q <= 4; q++) noisy_done += u_drv.sq_done[q];
  $display("two_tenants: quiet latency %0.1f alone, %0.1f shared; noisy %0d done in %0d cycles",
           alone, shared, noisy_done, elapsed);
  check(shared <= alone * 1.25 + 20.0, $sformatf(
        "quiet latency rose from %0.1f to %0.1f cycles", alone, shared));
  check(
      noisy_done <= 1 + int'(elapsed / T_SUST) + 1, $sformatf(
      "noisy tenant finished %0d commands in %0d cycles at one per %0d", noisy_done, elapsed, T_SUST
      ));
  check(noisy_done < 120, "noisy tenant was not deferred");
  end_idle(200000);
endtask

// INTERRUPTS
task automatic test_msix_mask_coalesce();
  logic [31:0] pba;
  int msix_before;
  int cid;
  int fires;
  int counted;
  bit message_owed;
  bit watching;
  bring_up();
  u_drv.create_io_queue(1, 64);
  u_drv.create_io_queue(2, 64);

  // entry mask holds the message in the PBA until unmasked
  u_drv.mask_msix(1, 1'b1);
  msix_before = u_drv.msix_seen[1];
  io(1, OPC_READ, 4096, 0, NS_SMALL, 64'd0);
  end_idle(20000);
  check(u_drv.msix_seen[1] == msix_before, "MSI-X message written for a masked vector");
  u_drv.bar_read(BAR_MSIX_PBA, pba);
  check(pba[1], $sformatf("PBA %h without bit 1 for a masked vector", pba));
  u_drv.mask_msix(1, 1'b0);
  repeat (200) @(posedge clk);
  check(u_drv.msix_seen[1] == msix_before + 1, $sformatf(
        "%0d MSI-X messages after unmasking, expected one", u_drv.msix_seen[1] - msix_before));
  u_drv.bar_read(BAR_MSIX_PBA, pba);
  check(!pba[1], $sformatf("PBA %h keeps bit 1 after the unmask", pba));

  // function mask does the same for every vector
  pcie_intr_function_mask = 1'b1;
  msix_before = u_drv.msix_seen[1];
  io(1, OPC_READ, 4096, 0, NS_SMALL, 64'd8);
  end_idle(20000);
  check(u_drv.msix_seen[1] == msix_before, "MSI-X message written under the function mask");
  pcie_intr_function_mask = 1'b0;
  repeat (200) @(posedge clk);
  check(u_drv.msix_seen[1] == msix_before + 1, "no MSI-X message after the function mask cleared");

  // Threshold 3 fires on every fourth counted CQE while the aggregation time is long. The
  // expected count follows the host port's AW order, because a message covers every CQE of its
  // vector whose AW came before it, and such a CQE is not counted.
  u_fw.set_coalescing(2, 3, 255);
  msix_before = u_drv.msix_seen[2];
  fires = 0;
  counted = 0;
  message_owed = 1'b0;
  watching = 1'b1;
  fork
    while (watching) begin
      @(posedge clk);
      if (dma_host_awvalid && host_dma_awready) begin
        if (u_mem.cq_of(dma_host_aw.addr) == 2 && !message_owed) begin
          if (counted == 3) begin
            fires++;
            counted = 0;
            message_owed = 1'b1;
          end else begin
            counted++;
          end
        end else if (dma_host_aw.addr == u_drv.MSIX_BASE + 32) begin
          message_owed = 1'b0;
        end
      end
    end
  join_none
  for (int i = 0; i < 8; i++)
    u_drv.submit(.sqid(2), .opcode(OPC_FLUSH), .nsid(NS_SMALL), .ring(1'b0), .cid(cid));
  u_drv.ring_sq(2);
  end_idle(20000);
  watching = 1'b0;
  check(fires > 0 && !message_owed && u_drv.msix_seen[2] - msix_before == fires, $sformatf(
        "%0d MSI-X messages for 8 CQEs at threshold 3, expected %0d",
        u_drv.msix_seen[2] - msix_before,
        fires
        ));
endtask

// LATENCY TARGETS
task automatic latency_setup(input bit wrr = 1'b0);
  u_mem.fixed_mode = 1'b1;
  u_mem.fixed_latency = 100;
  u_mem.b_lat_min = 2;
  u_mem.b_lat_max = 2;
  u_drv.bar_gap_max = 0;
  u_drv.bready_pct = 100;
  bring_up(wrr);
endtask

task automatic test_lat_doorbell_idle();
  int worst;
  int cid;
  longint unsigned ar_cycle;
  latency_setup();
  u_drv.create_io_queue(1, 64);
  worst = 0;
  for (int i = 0; i < 8; i++) begin
    u_drv.submit(.sqid(1), .opcode(OPC_READ), .nsid(NS_SMALL), .slba(64'(i * 8)), .nlb(7),
                 .ring(1'b0), .cid(cid));
    fork
      u_drv.ring_sq(1);
      begin
        do @(posedge clk); while (!(dma_host_arvalid && dma_host_ar.id[7:6] == RD_SRC_FETCH));
        ar_cycle = cycle;
      end
    join
    if (int'(ar_cycle - u_drv.last_write_cycle) > worst)
      worst = int'(ar_cycle - u_drv.last_write_cycle);
    end_idle(20000);
  end
  measure("lat_doorbell_idle", real'(worst), "cycles", 8.0, 1'b1);
endtask

task automatic test_lat_doorbell_urgent();
  int worst;
  int cid;
  longint unsigned ar_cycle;
  latency_setup(1'b1);
  u_ftl.flush_lat = 3000;
  u_drv.create_io_queue(1, 64, 0);
  for (int q = 2; q <= MAX_IO_QUEUES; q++) u_drv.create_io_queue(q, 32, 2);
  for (int q = 2; q <= MAX_IO_QUEUES; q++) begin
    for (int i = 0; i < 12; i++)
    u_drv.submit(.sqid(q), .opcode(OPC_FLUSH), .nsid(NS_SMALL), .ring(1'b0), .cid(cid));
    u_drv.ring_sq(q);
  end
  repeat (2000) @(posedge clk);
  worst = 0;
  for (int i = 0; i < 4; i++) begin
    u_drv.submit(.sqid(1), .opcode(OPC_READ), .nsid(NS_SMALL), .slba(64'(i * 8)), .nlb(7),
                 .ring(1'b0), .cid(cid));
    fork
      u_drv.ring_sq(1);
      begin
        do
        @(posedge clk);
        while (!(dma_host_arvalid && dma_host_ar.id[7:6] == RD_SRC_FETCH && dma_host_ar.addr >=
                 u_drv.sq_base[1] && dma_host_ar.addr < u_drv.sq_base[1] + 64 * 64));
        ar_cycle = cycle;
      end
    join
    if (int'(ar_cycle - u_drv.last_write_cycle) > worst)
      worst = int'(ar_cycle - u_drv.last_write_cycle);
    while (u_drv.outstanding_on(1) != 0) @(posedge clk);
  end
  measure("lat_doorbell_urgent", real'(worst), "cycles", 64.0, 1'b1);
  u_ftl.flush_lat = 50;
  end_idle(400000);
endtask

task automatic test_lat_parse();
  int worst;
  longint unsigned beat_cycle;
  latency_setup();
  u_drv.create_io_queue(1, 64);
  worst = 0;
  for (int i = 0; i < 8; i++) begin
    fork
      io(1, OPC_READ, 4096, 0, NS_SMALL, 64'(i * 8));
      begin
        do
        @(posedge clk);
        while (!(host_dma_rvalid && dma_host_rready && host_dma_r.last &&
                 host_dma_r.id[7:6] == RD_SRC_FETCH));
        beat_cycle = cycle;
        do @(posedge clk); while (!nvme_ftl_cmd_valid);
        if (int'(cycle - beat_cycle) > worst) worst = int'(cycle - beat_cycle);
      end
    join
    end_idle(20000);
  end
  measure("lat_parse", real'(worst), "cycles", 12.0, 1'b1);
endtask

task automatic cq_aw_wait(input int q);
  do
    @(posedge clk);
  while (!(dma_host_awvalid && dma_host_aw.addr >= u_drv.cq_base[q] &&
           dma_host_aw.addr < u_drv.cq_base[q] + 16 * longint'(u_drv.cq_entries[q])));
endtask

task automatic test_lat_cpl();
  int worst;
  int cid;
  longint unsigned cpl_cycle;
  latency_setup();
  u_ftl.cpl_lat_min = 300;
  u_ftl.cpl_lat_max = 300;
  u_drv.create_io_queue(1, 64);
  worst = 0;
  for (int i = 0; i < 8; i++) begin
    fork
      if (i % 2 == 0) io(1, OPC_READ, 4096, 0, NS_SMALL, 64'(i * 8));
      else u_drv.submit(.sqid(1), .opcode(OPC_FLUSH), .nsid(NS_SMALL), .cid(cid));
      begin
        do @(posedge clk); while (!(ftl_nvme_cpl_valid && nvme_ftl_cpl_ready));
        cpl_cycle = cycle;
        cq_aw_wait(1);
        if (int'(cycle - cpl_cycle) > worst) worst = int'(cycle - cpl_cycle);
      end
    join
    end_idle(20000);
  end
  measure("lat_cpl", real'(worst), "cycles", 10.0, 1'b1);
endtask

task automatic test_lat_msix();
  int worst;
  longint unsigned cqe_cycle;
  latency_setup();
  u_drv.create_io_queue(1, 64);
  worst = 0;
  for (int i = 0; i < 8; i++) begin
    fork
      io(1, OPC_READ, 4096, 0, NS_SMALL, 64'(i * 8));
      begin
        cq_aw_wait(1);
        cqe_cycle = cycle;
        do
        @(posedge clk);
        while (!(dma_host_awvalid && dma_host_aw.addr >= u_mem.MSIX_BASE &&
                 dma_host_aw.addr < u_mem.MSIX_BASE + 64'h1000));
        if (int'(cycle - cqe_cycle) > worst) worst = int'(cycle - cqe_cycle);
      end
    join
    end_idle(20000);
  end
  measure("lat_msix", real'(worst), "cycles", 4.0, 1'b1);
endtask

// BANDWIDTH TARGETS
task automatic bandwidth_run(input logic [7:0] opcode, input int offset, output real rate);
  longint unsigned bytes;
  longint unsigned span;
  u_mem.clear_stats();
  for (int i = 0; i < BW_COMMANDS; i++)
    io(1 + i % 4, opcode, 131072, offset, NS_SMALL, 64'(i * 256));
  end_idle(400000);
  if (opcode == OPC_READ) begin
    bytes = u_mem.data_write_bytes;
    span  = u_mem.last_data_cycle - u_mem.first_data_cycle + 1;
  end else begin
    bytes = u_mem.data_read_bytes;
    span  = u_mem.last_rdata_cycle - u_mem.first_rdata_cycle + 1;
  end
  rate = real'(bytes) / real'(span);
  check(bytes == BW_COMMANDS * 131072, $sformatf(
        "moved %0d data bytes, expected %0d", bytes, BW_COMMANDS * 131072));
  $display("bandwidth opcode %0h offset 0x%0h: %0d bytes in %0d cycles", opcode, offset, bytes,
           span);
  $display("bandwidth media rows %0d, FTL waits for a grant %0d times, data reads %0.1f average",
           u_ftl.media_rows, u_ftl.grant_wait_cycles, real'(u_mem.data_reads_sum) / real'(span));
endtask

task automatic test_bandwidth(input string name, input logic [7:0] opcode);
  real aligned;
  real shifted;
  u_mem.fixed_mode = 1'b1;
  u_mem.fixed_latency = 1150;
  u_ftl.lat_min = 2;
  u_ftl.lat_max = 2;
  u_ftl.cpl_lat_min = 1;
  u_ftl.cpl_lat_max = 1;
  u_ftl.release_lat = 0;
  bring_up();
  for (int q = 1; q <= 4; q++) u_drv.create_io_queue(q, 64);
  bandwidth_run(opcode, 0, aligned);
  bandwidth_run(opcode, 32'h100, shifted);
  measure(name, aligned < shifted ? aligned : shifted, "bytes/cycle", 27.4, 1'b0);
endtask

// LIST TWO ENTRIES BEFORE ITS PAGE END
localparam int LIST_END_COMMANDS = 10;

bit list_end_watch;
longint unsigned list_end_bytes;
longint unsigned list_end_cycles[$];  // cycle of each 32-byte step of the data bytes
int list_end_window_reads;
int list_end_rereads;
bit list_end_seen[string];

function automatic int list_owner(longint unsigned page);
  foreach (u_drv.cmd_list[i]) begin
    if (u_drv.cmd_list[i] == page) return int'(i / 512);
  end
  return -1;
endfunction

// A list read is a re-read when the same command has read that window before.
always @(posedge clk) begin
  if (list_end_watch) begin
    longint unsigned bytes;
    bytes = u_mem.data_read_bytes + u_mem.data_write_bytes;
    while (list_end_bytes + 32 <= bytes) begin
      list_end_bytes += 32;
      list_end_cycles.push_back(cycle);
    end
    if (dma_host_arvalid && host_dma_arready && dma_host_ar.id[7:6] == RD_SRC_PRP) begin
      string window;
      window = $sformatf("%0d %0h", list_owner(dma_host_ar.addr & ~64'hFFF), dma_host_ar.addr);
      list_end_window_reads++;
      if (list_end_seen.exists(window)) list_end_rereads++;
      list_end_seen[window] = 1'b1;
    end
  end
end

task automatic list_end_run(input logic [7:0] opcode, output real rate);
  int cid;
  int from;
  int to;
  int pad;
  // +LIST_END_PAD=<n> places the list n entries before its page end (412 starts it at entry 100)
  pad = 2;
  void'($value$plusargs("LIST_END_PAD=%d", pad));
  u_mem.clear_stats();
  list_end_bytes = 0;
  list_end_cycles.delete();
  list_end_window_reads = 0;
  list_end_rereads = 0;
  list_end_seen.delete();
  list_end_watch = 1'b1;
  for (int i = 0; i < LIST_END_COMMANDS; i++) begin
    u_drv.submit(.sqid(1), .opcode(opcode), .nsid(NS_SMALL), .slba(64'(i * 256)),
                 .nlb(blocks_for(NS_SMALL, 131072)), .prp1_offset(32'h100), .list_pad(pad),
                 .ring(1'b0), .cid(cid));
  end
  u_drv.ring_sq(1);
  end_idle(400000);
  list_end_watch = 1'b0;
  check(list_end_bytes == LIST_END_COMMANDS * 131072, $sformatf(
        "moved %0d data bytes, expected %0d", list_end_bytes, LIST_END_COMMANDS * 131072));

  // rate from 20% to 90% of the data
  from = list_end_cycles.size() / 5;
  to   = list_end_cycles.size() * 9 / 10;
  rate = real'(32 * (to - from)) / real'(list_end_cycles[to-1] - list_end_cycles[from-1]);
  $display("list page end opcode %0h: %0.2f bytes/cycle in cycles %0d to %0d", opcode, rate,
           list_end_cycles[from-1], list_end_cycles[to-1]);
  $display("list page end opcode %0h: %0d list window reads, %0d re-read", opcode,
           list_end_window_reads, list_end_rereads);
endtask

task automatic test_bw_list_page_end();
  real write_rate;
  real read_rate;
  u_mem.fixed_mode = 1'b1;
  u_mem.fixed_latency = 1150;
  u_ftl.lat_min = 2;
  u_ftl.lat_max = 2;
  u_ftl.cpl_lat_min = 1;
  u_ftl.cpl_lat_max = 1;
  u_ftl.release_lat = 0;
  bring_up();
  u_drv.create_io_queue(1, 64);
  list_end_run(OPC_WRITE, write_rate);
  list_end_run(OPC_READ, read_rate);
  measure("bw_list_page_end_write", write_rate, "bytes/cycle", 27.4, 1'b0);
  measure("bw_list_page_end_read", read_rate, "bytes/cycle", 27.4, 1'b0);
endtask

// TEST TABLE
// Each test runs in its own process, which keeps every compiled process small.
bit test_go;
bit test_done;
bit test_known;

initial begin
  wait (test_go);
  if (test_name == "smoke_read") begin
    test_known = 1'b1;
    test_smoke_read();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "read_write_flush") begin
    test_known = 1'b1;
    test_read_write_flush();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "prp2_two_page") begin
    test_known = 1'b1;
    test_prp2_two_page();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "unaligned_prp1") begin
    test_known = 1'b1;
    test_unaligned_prp1();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "chunk_in_beat") begin
    test_known = 1'b1;
    test_chunk_in_beat();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "prp_list") begin
    test_known = 1'b1;
    test_prp_list();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "parse_errors") begin
    test_known = 1'b1;
    test_parse_errors();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "admin_forward") begin
    test_known = 1'b1;
    test_admin_forward();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "many_queues") begin
    test_known = 1'b1;
    test_many_queues();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "tail_beyond_size") begin
    test_known = 1'b1;
    test_tail_beyond_size();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "event_hold") begin
    test_known = 1'b1;
    test_event_hold();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "queue_size_two_wrap") begin
    test_known = 1'b1;
    test_queue_size_two_wrap();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "cq_full_one_at_a_time") begin
    test_known = 1'b1;
    test_cq_full_one_at_a_time();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "data_read_tags") begin
    test_known = 1'b1;
    test_data_read_tags();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "axi_errors") begin
    test_known = 1'b1;
    test_axi_errors();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "ftl_error_read") begin
    test_known = 1'b1;
    test_ftl_error_read();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "reset_first_cycle") begin
    test_known = 1'b1;
    test_reset_first_cycle();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "reset_mid_traffic") begin
    test_known = 1'b1;
    test_reset_mid_traffic();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "cc_en_toggle") begin
    test_known = 1'b1;
    test_cc_en_toggle();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "shutdown") begin
    test_known = 1'b1;
    test_shutdown();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "two_tenants") begin
    test_known = 1'b1;
    test_two_tenants();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "msix_mask_coalesce") begin
    test_known = 1'b1;
    test_msix_mask_coalesce();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "lat_doorbell_idle") begin
    test_known = 1'b1;
    test_lat_doorbell_idle();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "lat_doorbell_urgent") begin
    test_known = 1'b1;
    test_lat_doorbell_urgent();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "lat_parse") begin
    test_known = 1'b1;
    test_lat_parse();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "lat_cpl") begin
    test_known = 1'b1;
    test_lat_cpl();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "lat_msix") begin
    test_known = 1'b1;
    test_lat_msix();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "bw_read") begin
    test_known = 1'b1;
    test_bandwidth("bw_read", OPC_READ);
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "bw_write") begin
    test_known = 1'b1;
    test_bandwidth("bw_write", OPC_WRITE);
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "bw_list_page_end") begin
    test_known = 1'b1;
    test_bw_list_page_end();
    test_done = 1'b1;
  end
end

task automatic run_test(input string name);
  test_go = 1'b1;
  #1;
  if (!test_known) tb_error($sformatf("unknown test %s", name));
  else wait (test_done);
endtask
