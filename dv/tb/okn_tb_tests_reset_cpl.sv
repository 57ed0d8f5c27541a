localparam logic [15:0] RCPL_MBX_CPL_DW0 = 16'h030;
localparam logic [15:0] RCPL_MBX_CPL_POST = 16'h034;
localparam logic [7:0] RCPL_HELD_OPCODE = 8'h0A;  // Get Features, held by firmware
localparam int RCPL_SPREAD_OFFSETS = 16;
localparam int RCPL_POST_TIMEOUT = 40000;
localparam int RCPL_FTL_ACK = 20;  // the FTL model's own abort acknowledge delay
localparam int RCPL_FTL_ACK_LATE = 400;  // FTL abort acknowledge delay that ends a late reset
localparam int RCPL_LATE_OFFSETS = 16;  // posts in the last cycles before a late clear

// PORT MONITORS
bit rcpl_watch;
logic [15:0] rcpl_bar_aw[$];
logic [31:0] rcpl_bar_w[$];
logic [15:0] rcpl_mbx_aw[$];
bit rcpl_mbx_w[$];
bit rcpl_abort_q;
bit rcpl_post_armed;  // the next CPL_POST on the bus is the test's own
longint unsigned rcpl_cc_clear;  // cycle the CC write with EN clear was taken
longint unsigned rcpl_abort_rise;
longint unsigned rcpl_abort_fall;
longint unsigned rcpl_post_taken;  // cycle both halves of the last CPL_POST write were taken

always @(posedge clk) begin
  if (rcpl_watch) begin
    if (host_bar_awvalid && bar_host_awready) rcpl_bar_aw.push_back(host_bar_aw.addr[15:0]);
    if (host_bar_wvalid && bar_host_wready) rcpl_bar_w.push_back(host_bar_w.data);
    while (rcpl_bar_aw.size() != 0 && rcpl_bar_w.size() != 0) begin
      if (rcpl_bar_aw[0] == BAR_CC && !rcpl_bar_w[0][0]) rcpl_cc_clear = cycle;
      void'(rcpl_bar_aw.pop_front());
      void'(rcpl_bar_w.pop_front());
    end

    if (fw_mbx_awvalid && mbx_fw_awready) rcpl_mbx_aw.push_back(fw_mbx_aw.addr[15:0]);
    if (fw_mbx_wvalid && mbx_fw_wready) rcpl_mbx_w.push_back(1'b1);
    while (rcpl_mbx_aw.size() != 0 && rcpl_mbx_w.size() != 0) begin
      if (rcpl_mbx_aw[0] == RCPL_MBX_CPL_POST && rcpl_post_armed) begin
        rcpl_post_taken = cycle;
        rcpl_post_armed = 1'b0;
      end
      void'(rcpl_mbx_aw.pop_front());
      void'(rcpl_mbx_w.pop_front());
    end

    if (nvme_ftl_abort_req && !rcpl_abort_q) rcpl_abort_rise = cycle;
    if (!nvme_ftl_abort_req && rcpl_abort_q) rcpl_abort_fall = cycle;
    rcpl_abort_q = nvme_ftl_abort_req;
  end
end

// FIRMWARE COMPLETION ACROSS A CONTROLLER RESET
// The post is made as firmware makes it, DW0 then CPL_POST, and holds the mailbox until its
// response. A post answered before the CC write is a completion of the old controller and is
// told to the reference model, which drops it at the reset if its CQE has not landed.
longint unsigned rcpl_answered;
logic [1:0] rcpl_resp;
bit rcpl_post_done;
bit rcpl_post_skipped;

// Firmware has acknowledged the reset before its clear, so a post after the clear is not a case
// of the specification and is skipped.
task automatic rcpl_post(input int tag, input int cid, input longint unsigned at);
  logic [1:0] resp;
  while (cycle < at) @(posedge clk);
  u_fw.mbx_lock();
  u_fw.mbx_write_unlocked(RCPL_MBX_CPL_DW0, u_fw.dw0_for(cid), 0, resp);
  if (rcpl_abort_fall != 0) begin
    u_fw.mbx_busy = 1'b0;
    rcpl_post_skipped = 1'b1;
    rcpl_post_done = 1'b1;
    return;
  end
  rcpl_post_armed = 1'b1;
  u_fw.mbx_write_unlocked(RCPL_MBX_CPL_POST, 32'(tag), 0, resp);
  u_fw.mbx_busy = 1'b0;
  rcpl_answered = cycle;
  rcpl_resp = resp;
  rcpl_post_done = 1'b1;
  if (resp == AXI_RESP_OKAY && rcpl_answered < rcpl_cc_clear)
    u_ref.ref_fw_cpl(-1, cid, '0, u_fw.dw0_for(cid));
endtask

// Entries of CQ 0 that carry a CID firmware was given before a reset.
function automatic int rcpl_stale_entries(int stale_cids[$], output string found);
  bit [127:0] cqe;
  int count;
  count = 0;
  found = "";
  for (int slot = 0; slot < u_drv.cq_entries[0]; slot++) begin
    cqe = u_mem.read_cqe(u_drv.cq_base[0] + 16 * longint'(slot));
    if (cqe[112] == 1'b0 || cqe[95:80] != 0) continue;
    foreach (stale_cids[i]) begin
      if (int'(cqe[111:96]) == stale_cids[i]) begin
        count++;
        if (found == "")
          found = $sformatf("slot %0d cid %0d DW0 %h", slot, stale_cids[i], cqe[31:0]);
      end
    end
  end
  return count;
endfunction

// One epoch: a held admin command, CC.EN cleared and the post at offset cycles from the CC write,
// then a new controller with admin and I/O traffic. With drain, Writes have host reads in flight
// when CC.EN clears, so the reset waits for their responses. Without with_post the epoch only
// measures the reset.
int rcpl_serial;

task automatic rcpl_epoch(input int offset, input bit with_post, input bit drain,
                          input int ftl_ack_latency, ref int stale_cids[$], output int reset_cycles,
                          output bit ok);
  int cid;
  int admin_cid;
  int tag;
  int this_cid[$];
  int count;
  bit taken;
  longint unsigned start;
  longint unsigned schedule;
  string found;
  string outcome;
  string shape;

  ok = 1'b1;
  u_drv.submit(.sqid(0), .opcode(RCPL_HELD_OPCODE), .nsid(0), .cid(cid));
  start = cycle;
  taken = 1'b0;
  tag   = -1;
  while (!taken && cycle - start < 20000) begin
    foreach (u_fw.held[i]) begin
      if (u_fw.held[i].cid == cid) begin
        tag = u_fw.held[i].tag;
        u_fw.held.delete(i);
        taken = 1'b1;
        break;
      end
    end
    @(posedge clk);
  end
  check(taken, $sformatf("offset %0d: firmware never got admin cid %0d", offset, cid));
  if (!taken) begin
    ok = 1'b0;
    return;
  end

  rcpl_serial++;
  if (drain) begin
    u_mem.rd_lat_min = 500;
    u_mem.rd_lat_max = 900;
    for (int i = 0; i < 4; i++) begin
      io(1, OPC_WRITE, 65536, 0, NS_SMALL, 64'(rcpl_serial * 1024 + 128 * i));
    end
    start = cycle;
    while (u_mem.data_reads_outstanding < 16 && cycle - start < 5000) @(posedge clk);
  end

  // CC.EN clear and the post around it
  u_ftl.abort_lat = ftl_ack_latency;
  schedule = cycle + 64;
  rcpl_cc_clear = '1;
  rcpl_abort_rise = 0;
  rcpl_abort_fall = 0;
  rcpl_post_taken = 0;
  rcpl_post_done = 1'b0;
  rcpl_post_skipped = 1'b0;
  if (with_post) begin
    fork
      rcpl_post(tag, cid, longint'(schedule) + longint'(offset));
    join_none
  end
  while (cycle < schedule) @(posedge clk);
  u_drv.disable_ctrl(1'b0, 30000, ok);
  if (!ok) begin
    tb_error($sformatf(
             "offset %0d: the controller reset did not finish, post %s",
             offset,
             rcpl_post_done ? "answered" : "not answered"
             ));
    return;
  end
  reset_cycles = int'(rcpl_abort_fall - rcpl_cc_clear);
  u_ftl.abort_lat = RCPL_FTL_ACK;

  // nothing posted after the reset began lands in the old admin CQ
  this_cid.push_back(cid);
  count = rcpl_stale_entries(this_cid, found);
  if (with_post && rcpl_post_taken > rcpl_abort_rise && count != 0)
    tb_error($sformatf(
             "offset %0d: post taken %0d cycles after the reset event was written to the old admin CQ (%s)",
             offset,
             rcpl_post_taken - rcpl_abort_rise,
             found
             ));
  outcome = count != 0 ? "written before the clear" : "not written before the clear";

  // a new controller with admin and I/O traffic
  stale_cids.push_back(cid);
  u_mem.rd_lat_min = 10;
  u_mem.rd_lat_max = 60;
  u_drv.enable(32, 1'b0, 1'b0, 0, ok);
  if (!ok) begin
    tb_error($sformatf("offset %0d: CSTS.RDY did not set again", offset));
    return;
  end
  u_drv.create_io_queue(1, 64);
  for (int i = 0; i < 2; i++) u_drv.submit(.sqid(0), .opcode(8'h06), .nsid(0), .cid(admin_cid));
  for (int i = 0; i < 6; i++) random_io(1, 16384);
  end_idle(100000);

  // the post is answered, and its CQE never reaches the new controller
  if (with_post) begin
    start = cycle;
    while (!rcpl_post_done && cycle - start < RCPL_POST_TIMEOUT) @(posedge clk);
    if (!rcpl_post_done) begin
      tb_error($sformatf(
               "offset %0d: CPL_POST of tag %0d not answered %0d cycles after the enable",
               offset,
               tag,
               RCPL_POST_TIMEOUT
               ));
      ok = 1'b0;
      return;
    end
  end
  count = rcpl_stale_entries(stale_cids, found);
  if (count != 0)
    tb_error($sformatf(
             "offset %0d: %0d CQEs of commands from before the reset in the new admin CQ, first %s",
             offset,
             count,
             found
             ));
  shape = "";
  if (drain) shape = " with a drain";
  else if (ftl_ack_latency != RCPL_FTL_ACK) shape = " with a late FTL acknowledge";
  if (with_post && rcpl_post_skipped)
    $display(
        "reset_fw_cpl_post: offset %0d%0s, no post, the reset had ended at %0d",
        offset,
        shape,
        reset_cycles
    );
  else if (with_post)
    $display(
        "reset_fw_cpl_post: offset %0d%0s, post taken at %0d, reset event at %0d, clear at %0d, answered %0s at %0d, %0s, %0d stale CQEs after",
        offset,
        shape,
        longint'(rcpl_post_taken) - longint'(rcpl_cc_clear),
        rcpl_abort_rise - rcpl_cc_clear,
        reset_cycles,
        rcpl_resp == AXI_RESP_OKAY ? "OKAY" : "SLVERR",
        longint'(rcpl_answered) - longint'(rcpl_cc_clear),
        outcome,
        count
    );
endtask

// Offsets are taken from the CC write with EN clear. A reset that the FTL acknowledges late ends
// a fixed time after that acknowledge, with firmware's own acknowledge long done and the mailbox
// free, so its last cycles before the clear are posted in turn first. A reset that drains Writes is
// sampled at spread offsets. A reset with no Write in flight ends a few dozen cycles after
// firmware's acknowledge, and then every offset from before the CC write to past the clear is
// posted in turn.
task automatic test_reset_fw_cpl_post();
  int stale_cids[$];
  int offsets[$];
  bit drains[$];
  int ack_latencies[$];
  int reset_cycles;
  int late_reset;
  int short_reset;
  int long_reset;
  bit ok;

  u_fw.hold_opcode[RCPL_HELD_OPCODE] = 1'b1;
  bring_up();
  u_drv.create_io_queue(1, 64);
  rcpl_watch = 1'b1;

  rcpl_epoch(0, 1'b0, 1'b0, RCPL_FTL_ACK_LATE, stale_cids, late_reset, ok);
  if (!ok) return;
  rcpl_epoch(0, 1'b0, 1'b0, RCPL_FTL_ACK, stale_cids, short_reset, ok);
  if (!ok) return;
  rcpl_epoch(0, 1'b0, 1'b1, RCPL_FTL_ACK, stale_cids, long_reset, ok);
  if (!ok) return;
  $display("reset_fw_cpl_post: resets of %0d, %0d and %0d cycles from the CC write to the clear",
           late_reset, short_reset, long_reset);

  for (int k = RCPL_LATE_OFFSETS; k >= -2; k--) begin
    offsets.push_back(late_reset - k);
    drains.push_back(1'b0);
    ack_latencies.push_back(RCPL_FTL_ACK_LATE);
  end
  for (int k = 0; k < RCPL_SPREAD_OFFSETS; k++) begin
    offsets.push_back(k * (long_reset + 16) / RCPL_SPREAD_OFFSETS);
    drains.push_back(1'b1);
  end
  offsets.push_back(-48);
  offsets.push_back(-12);
  for (int offset = -4; offset <= short_reset + 12; offset++) offsets.push_back(offset);
  while (drains.size() < offsets.size()) drains.push_back(1'b0);
  while (ack_latencies.size() < offsets.size()) ack_latencies.push_back(RCPL_FTL_ACK);

  // The sweep stops at the first epoch with an error, because a stale completion can leave the
  // command tags inconsistent for every later epoch.
  foreach (offsets[i]) begin
    rcpl_epoch(offsets[i], 1'b1, drains[i], ack_latencies[i], stale_cids, reset_cycles, ok);
    if (!ok || error_count != 0) return;
  end
  rcpl_watch = 1'b0;
  u_fw.hold_opcode[RCPL_HELD_OPCODE] = 1'b0;
endtask

// TEST TABLE
initial begin
  wait (test_go);
  if (test_name == "reset_fw_cpl_post") begin
    test_known = 1'b1;
    test_reset_fw_cpl_post();
    test_done = 1'b1;
  end
end
