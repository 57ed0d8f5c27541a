// Top-level tests that sweep the cycle offset between two requests that meet on one queue.

localparam logic [15:0] CLOSURE_Q_QID = 16'h050;
localparam logic [15:0] CLOSURE_Q_CMD = 16'h064;
localparam logic [15:0] CLOSURE_Q_INFLIGHT = 16'h068;
localparam logic [7:0] CLOSURE_AER_OPCODE = 8'h0C;

// PORT AND CHECKER MONITORS
// The admission, tag release, queue command and quiesce cycles come from the ports of the
// bound checkers and are only printed, never used as expected values.
bit closure_watch;
int closure_sq;  // SQ whose fetch reads, admissions and releases are recorded
int closure_cq;  // CQ whose CQE AW is recorded
int closure_bar_b;  // BAR0 write responses
longint unsigned closure_mbx_ar_cycle;
longint unsigned closure_mbx_w_cycle;
longint unsigned closure_admit_cycle[$];
longint unsigned closure_release_cycle[$];
longint unsigned closure_delete_cycle[$];
longint unsigned closure_quiesce_cycle[$];
longint unsigned closure_cqe_aw_cycle[$];
longint unsigned closure_cqe_b_cycle[$];
axi_ax_t closure_fetch_ar[$];
longint unsigned closure_fetch_cycle[$];

logic closure_quiesce_d1;
bit closure_trace;  // +CLOSURE_TRACE prints every BAR0 and fetch handshake of a sweep point

initial closure_trace = $test$plusargs("CLOSURE_TRACE");

always @(posedge clk) begin
  if (closure_trace && closure_watch) begin
    if (host_bar_awvalid && bar_host_awready)
      $display("TRACE [%0d] BAR0 AW 0x%0h", cycle, host_bar_aw.addr);
    if (host_bar_wvalid && bar_host_wready)
      $display("TRACE [%0d] BAR0 W 0x%0h", cycle, host_bar_w.data);
    if (bar_host_bvalid && host_bar_bready) $display("TRACE [%0d] BAR0 B", cycle);
    if (dma_host_arvalid && host_dma_arready && dma_host_ar.id[7:6] == RD_SRC_FETCH)
      $display(
          "TRACE [%0d] fetch AR id %0h addr 0x%0h len %0d",
          cycle,
          dma_host_ar.id,
          dma_host_ar.addr,
          dma_host_ar.len
      );
    if (u_dut.u_queue_arb.u_queue_arb_chk.arb_fetch_admit_valid)
      $display(
          "TRACE [%0d] admission of SQ %0d, %0d entries",
          cycle,
          u_dut.u_queue_arb.u_queue_arb_chk.arb_fetch_admit.qid,
          u_dut.u_queue_arb.u_queue_arb_chk.arb_fetch_admit.count
      );
    if (u_dut.u_sqe_fetch.u_okn_sqe_fetch_chk.ctrl_all_quiesce != closure_quiesce_d1)
      $display(
          "TRACE [%0d] quiesce %0d", cycle, u_dut.u_sqe_fetch.u_okn_sqe_fetch_chk.ctrl_all_quiesce
      );
  end
  if (fw_mbx_arvalid && mbx_fw_arready) closure_mbx_ar_cycle = cycle;
  if (fw_mbx_wvalid && mbx_fw_wready) closure_mbx_w_cycle = cycle;
  if (bar_host_bvalid && host_bar_bready) closure_bar_b++;
  closure_quiesce_d1 <= u_dut.u_sqe_fetch.u_okn_sqe_fetch_chk.ctrl_all_quiesce;
  if (closure_watch && rst_n) begin
    if (dma_host_arvalid && host_dma_arready && dma_host_ar.id[7:6] == RD_SRC_FETCH &&
        dma_host_ar.addr >= u_drv.sq_base[closure_sq] &&
        dma_host_ar.addr < u_drv.sq_base[closure_sq] + 64 * longint'(u_drv.sq_entries[closure_sq])) begin
      closure_fetch_ar.push_back(dma_host_ar);
      closure_fetch_cycle.push_back(cycle);
    end
    if (dma_host_awvalid && host_dma_awready && u_drv.cq_on[closure_cq] &&
        dma_host_aw.addr >= u_drv.cq_base[closure_cq] &&
        dma_host_aw.addr < u_drv.cq_base[closure_cq] + 16 * longint'(u_drv.cq_entries[closure_cq]))
      closure_cqe_aw_cycle.push_back(cycle);
    if (host_dma_bvalid && dma_host_bready && u_drv.cq_on[closure_cq] &&
        int'(host_dma_b.id) == u_drv.cq_vector[closure_cq] % 16)
      closure_cqe_b_cycle.push_back(cycle);
    if (u_dut.u_queue_arb.u_queue_arb_chk.arb_fetch_admit_valid &&
        int'(u_dut.u_queue_arb.u_queue_arb_chk.arb_fetch_admit.qid) == closure_sq)
      closure_admit_cycle.push_back(cycle);
    if (u_dut.u_okn_top_chk.cpl_all_release_valid &&
        int'(u_dut.u_okn_top_chk.cpl_all_release.sqid) == closure_sq)
      closure_release_cycle.push_back(cycle);
    if (u_dut.u_okn_top_chk.ctrl_all_qcfg_valid &&
        u_dut.u_okn_top_chk.ctrl_all_qcfg.op == QOP_DELETE &&
        !u_dut.u_okn_top_chk.ctrl_all_qcfg.is_cq &&
        int'(u_dut.u_okn_top_chk.ctrl_all_qcfg.qid) == closure_sq)
      closure_delete_cycle.push_back(cycle);
    if (u_dut.u_sqe_fetch.u_okn_sqe_fetch_chk.ctrl_all_quiesce && !closure_quiesce_d1)
      closure_quiesce_cycle.push_back(cycle);
  end
end

function automatic void closure_clear_watch();
  closure_admit_cycle.delete();
  closure_release_cycle.delete();
  closure_delete_cycle.delete();
  closure_quiesce_cycle.delete();
  closure_cqe_aw_cycle.delete();
  closure_cqe_b_cycle.delete();
  closure_fetch_ar.delete();
  closure_fetch_cycle.delete();
endfunction

// COMMON STEPS
// One BAR0 write with no gap, while the caller holds the BAR0 master. AW and W are offered
// together and the cycle of the W handshake is returned.
task automatic closure_bar_write(input logic [15:0] addr, input logic [31:0] data,
                                 output longint unsigned accepted);
  bit aw_open;
  bit w_open;
  u_drv.host_bar_aw <= '{addr: addr, prot: 3'b000};
  u_drv.host_bar_w <= '{data: data, strb: 4'hF};
  u_drv.host_bar_awvalid <= 1'b1;
  u_drv.host_bar_wvalid <= 1'b1;
  aw_open = 1'b1;
  w_open  = 1'b1;
  while (aw_open || w_open) begin
    @(posedge clk);
    if (aw_open && bar_host_awready) aw_open = 1'b0;
    if (w_open && bar_host_wready) begin
      w_open   = 1'b0;
      accepted = cycle;
      u_drv.on_bar_write_accepted(addr, data);
    end
    u_drv.host_bar_awvalid <= aw_open;
    u_drv.host_bar_wvalid  <= w_open;
  end
endtask

// Wait one cycle after taking the lock. The last owner lowers BREADY in the step it lets go,
// and a second nonblocking write to it in that step was lost, so the B responses never came.
task automatic closure_bar_lock(output int responses);
  while (u_drv.bar_busy) @(posedge clk);
  u_drv.bar_busy = 1'b1;
  @(posedge clk);
  responses = closure_bar_b;
  u_drv.host_bar_bready <= 1'b1;
endtask

task automatic closure_bar_unlock(input int responses, input int writes);
  longint unsigned start;
  start = cycle;
  while (closure_bar_b - responses < writes && cycle - start < 100000) @(posedge clk);
  check(closure_bar_b - responses == writes, $sformatf(
        "%0d BAR0 write responses for %0d writes", closure_bar_b - responses, writes));
  if (cycle - start > 50) $display("BAR0 responses took %0d cycles", cycle - start);
  u_drv.host_bar_bready <= 1'b0;
  u_drv.bar_busy = 1'b0;
endtask

// The host's side of a controller reset that the test started with its own CC write.
task automatic closure_host_reset_done(input int timeout, output bit ok);
  u_drv.wait_csts(32'h1, 32'h0, timeout, ok);
  check(ok, "CSTS.RDY did not clear after CC.EN cleared");
  check(u_mem.reads_outstanding == 0 && u_mem.writes_outstanding == 0, $sformatf(
        "CSTS.RDY cleared with %0d reads and %0d writes outstanding",
        u_mem.reads_outstanding,
        u_mem.writes_outstanding
        ));
  for (int i = 0; i < 20000; i++) begin
    if (u_mem.reads_outstanding == 0 && u_mem.writes_outstanding == 0) break;
    @(posedge clk);
  end
  u_ref.ref_ctrl_reset();
  u_drv.forget_all();
endtask

task automatic closure_wait_ftl(input int level, input int timeout, output bit ok);
  longint unsigned start;
  start = cycle;
  while (u_ftl.cmds.size() != level && cycle - start < longint'(timeout)) @(posedge clk);
  ok = u_ftl.cmds.size() == level;
endtask

// Wait until the FTL level has not moved for quiet cycles.
task automatic closure_wait_steady(input int quiet, input int timeout);
  int level;
  int steady;
  level  = -1;
  steady = 0;
  for (int i = 0; i < timeout && steady < quiet; i++) begin
    @(posedge clk);
    steady = (u_ftl.cmds.size() == level) ? steady + 1 : 0;
    level  = u_ftl.cmds.size();
  end
endtask

// Q_INFLIGHT AGAINST THE FIRST ADMISSION OF AN SQ
localparam int CLOSURE_INFLIGHT_RUNG = 3;  // entries of the swept doorbell
localparam int CLOSURE_INFLIGHT_STALE = 20;  // in flight on SQ 1 when CC.EN clears
localparam int CLOSURE_INFLIGHT_FIRST = -4;  // Q_INFLIGHT AR minus doorbell W, in cycles
localparam int CLOSURE_INFLIGHT_LAST = 16;

// Read Q_INFLIGHT with its AR accepted offset cycles after the W of the SQ tail doorbell.
task automatic closure_inflight_point(input int q, input int offset, output int value,
                                      output longint unsigned doorbell_cycle,
                                      output longint unsigned read_cycle);
  int responses;
  logic [31:0] data;
  logic [1:0] resp;
  closure_bar_lock(responses);
  u_fw.mbx_lock();
  fork
    begin
      repeat (offset < 0 ? -offset : 0) @(posedge clk);
      closure_bar_write(BAR_DOORBELL + 16'(8 * q), 32'(u_drv.sq_tail[q]), doorbell_cycle);
    end
    begin
      repeat (offset > 0 ? offset : 0) @(posedge clk);
      u_fw.mbx_read_unlocked(CLOSURE_Q_INFLIGHT, 0, data, resp);
    end
  join
  read_cycle = closure_mbx_ar_cycle;
  u_fw.mbx_busy = 1'b0;
  closure_bar_unlock(responses, 1);
  check(resp == AXI_RESP_OKAY, $sformatf("Q_INFLIGHT read answered %0d", resp));
  value = int'(data);
endtask

task automatic test_inflight_first_admit();
  int cid;
  int value;
  int count;
  int open;
  int last_zero;
  int first_full;
  longint unsigned doorbell_cycle;
  longint unsigned read_cycle;
  bit ok;
  string admitted;

  bring_up();
  u_fw.set_arb(0, 0, 0, 7);
  u_ftl.cpl_hold = 1'b1;
  closure_sq = 1;
  closure_cq = 1;
  closure_watch = 1'b1;
  last_zero = CLOSURE_INFLIGHT_FIRST - 1;
  first_full = CLOSURE_INFLIGHT_LAST + 1;

  for (int offset = CLOSURE_INFLIGHT_FIRST; offset <= CLOSURE_INFLIGHT_LAST; offset++) begin
    // SQ 1 again, its count word left by the commands that the last reset dropped
    u_drv.create_io_queue(1, 64);
    u_fw.queue_inflight(1, count);
    check(count == 0, $sformatf("offset %0d: Q_INFLIGHT of a new SQ reads %0d", offset, count));

    for (int i = 0; i < CLOSURE_INFLIGHT_RUNG; i++)
    u_drv.submit(.sqid(1), .opcode(OPC_FLUSH), .nsid(NS_SMALL), .ring(1'b0), .cid(cid));
    closure_clear_watch();
    closure_inflight_point(1, offset, value, doorbell_cycle, read_cycle);
    open = u_ref.ref_sq_open(1);
    check(value >= 0 && value <= open, $sformatf(
          "offset %0d: Q_INFLIGHT read %0d with %0d entries rung", offset, value, open));
    if (value == 0) last_zero = offset;
    if (value == CLOSURE_INFLIGHT_RUNG && first_full > offset) first_full = offset;

    closure_wait_ftl(CLOSURE_INFLIGHT_RUNG, 5000, ok);
    check(ok, $sformatf(
          "offset %0d: FTL holds %0d commands, expected %0d",
          offset,
          u_ftl.cmds.size(),
          CLOSURE_INFLIGHT_RUNG
          ));
    if (closure_admit_cycle.size() != 0)
      admitted = $sformatf("%0d", longint'(read_cycle) - longint'(closure_admit_cycle[0]));
    else admitted = "-";
    $display(
        "inflight_first_admit offset %0d: AR %0d cycles after the doorbell W, %s after the first admission, read %0d",
        offset, longint'(read_cycle) - longint'(doorbell_cycle), admitted, value);
    u_fw.queue_inflight(1, count);
    check(count == CLOSURE_INFLIGHT_RUNG, $sformatf(
          "offset %0d: Q_INFLIGHT reads %0d once the FTL holds %0d",
          offset,
          count,
          CLOSURE_INFLIGHT_RUNG
          ));

    // leave a large count in the word, then drop it with a controller reset
    for (int i = CLOSURE_INFLIGHT_RUNG; i < CLOSURE_INFLIGHT_STALE; i++)
    u_drv.submit(.sqid(1), .opcode(OPC_FLUSH), .nsid(NS_SMALL), .cid(cid));
    closure_wait_ftl(CLOSURE_INFLIGHT_STALE, 10000, ok);
    u_fw.queue_inflight(1, count);
    check(count == CLOSURE_INFLIGHT_STALE, $sformatf(
          "offset %0d: Q_INFLIGHT reads %0d with %0d commands in the FTL",
          offset,
          count,
          u_ftl.cmds.size()
          ));
    u_drv.disable_ctrl(1'b0, 100000, ok);
    check(ok, $sformatf("offset %0d: controller reset did not finish", offset));
    u_drv.enable(32, 1'b0, 1'b0, 0, ok);
    check(ok, $sformatf("offset %0d: CSTS.RDY did not set again", offset));
  end

  // Reads step from 0 to the full count as the AR moves past the first count write, one cycle
  // at a time, so one of the two offsets below read the RAM in the cycle of that write.
  $display("inflight_first_admit: last offset read 0 at %0d, first read %0d at %0d", last_zero,
           CLOSURE_INFLIGHT_RUNG, first_full);
  check(last_zero >= CLOSURE_INFLIGHT_FIRST && first_full <= CLOSURE_INFLIGHT_LAST,
        "the sweep did not reach from before the first admission to after it");
  check(first_full > last_zero, $sformatf(
        "Q_INFLIGHT read 0 at offset %0d after the full count at offset %0d", last_zero, first_full
        ));

  u_ftl.cpl_hold = 1'b0;
  u_drv.create_io_queue(1, 64);
  for (int i = 0; i < 8; i++) random_io(1, 16384);
  end_idle(100000);
  closure_watch = 1'b0;
endtask

// CC.EN CLEARED BETWEEN THE TWO READS OF A SPLIT FETCH
localparam int CLOSURE_SPLIT_ENTRIES = 128;  // two pages of SQEs
localparam int CLOSURE_SPLIT_HEAD = 60;  // the batch of eight crosses entry 64
localparam int CLOSURE_SPLIT_FIRST = 2;  // CC write W minus doorbell W, in cycles
localparam int CLOSURE_SPLIT_LAST = 16;

typedef enum int {
  SPLIT_NO_FETCH,
  SPLIT_ONE_ADMITTED,
  SPLIT_FIRST_ONLY,
  SPLIT_BOTH,
  SPLIT_OTHER
} closure_split_e;

function automatic closure_split_e closure_split_kind(int q, output string detail);
  int start;
  int count;
  int page_end;
  detail   = "";
  page_end = PAGE_BYTES / 64;
  foreach (closure_fetch_ar[i]) begin
    start = int'((closure_fetch_ar[i].addr - u_drv.sq_base[q]) >> 6);
    count = (int'(closure_fetch_ar[i].len) + 1) / 2;
    detail = {
      detail,
      $sformatf(
          " [cycle %0d id %0h entries %0d to %0d]",
          closure_fetch_cycle[i],
          closure_fetch_ar[i].id,
          start,
          start + count - 1
      )
    };
  end
  if (closure_fetch_ar.size() == 0) return SPLIT_NO_FETCH;
  start = int'((closure_fetch_ar[0].addr - u_drv.sq_base[q]) >> 6);
  count = (int'(closure_fetch_ar[0].len) + 1) / 2;

  // The doorbell can meet the verdict write of the background operation that applies the last
  // Flush charges. The admission then sees an allowance of 1, and entry 60 is fetched alone.
  if (start == CLOSURE_SPLIT_HEAD && count == 1 && closure_fetch_ar.size() == 1)
    return SPLIT_ONE_ADMITTED;
  if (start != CLOSURE_SPLIT_HEAD || start + count != page_end) return SPLIT_OTHER;
  if (closure_fetch_ar.size() == 1) return SPLIT_FIRST_ONLY;
  if (closure_fetch_ar.size() == 2 && closure_fetch_ar[1].id == closure_fetch_ar[0].id &&
      int'((closure_fetch_ar[1].addr - u_drv.sq_base[q]) >> 6) == page_end)
    return SPLIT_BOTH;
  return SPLIT_OTHER;
endfunction

// Ring the batch and clear CC.EN with the two W handshakes gap cycles apart.
task automatic closure_split_point(input int q, input int gap,
                                   output longint unsigned doorbell_cycle,
                                   output longint unsigned cc_cycle);
  int responses;
  closure_bar_lock(responses);
  closure_bar_write(BAR_DOORBELL + 16'(8 * q), 32'(u_drv.sq_tail[q]), doorbell_cycle);
  repeat (gap - 1) @(posedge clk);
  closure_bar_write(BAR_CC, u_drv.cc_value(1'b0, 1'b0, 2'b00), cc_cycle);
  closure_bar_unlock(responses, 2);
endtask

task automatic closure_fetch_tags_whole();
  int cid;
  int held;
  longint unsigned start;
  for (int q = 1; q <= MAX_FETCH_TAGS; q++) begin
    u_drv.create_io_queue(q, 16);
    u_mem.add_hold(u_drv.sq_base[q], 16 * 64);
  end
  u_mem.add_hold(u_drv.sq_base[0], 64 * longint'(u_drv.sq_entries[0]));
  for (int q = 1; q <= MAX_FETCH_TAGS; q++)
    u_drv.submit(.sqid(q), .opcode(OPC_FLUSH), .nsid(NS_SMALL), .cid(cid));
  u_drv.submit(.sqid(0), .opcode(8'h06), .nsid(0), .cid(cid));
  start = cycle;
  while (u_mem.held_reads() < MAX_FETCH_TAGS && cycle - start < 20000) @(posedge clk);
  repeat (500) @(posedge clk);
  held = u_mem.held_reads();
  $display("split_fetch_cc_en: %0d fetch reads outstanding with %0d SQs rung", held,
           MAX_FETCH_TAGS + 1);
  check(held == MAX_FETCH_TAGS, $sformatf(
        "%0d fetch reads outstanding after the resets, expected %0d", held, MAX_FETCH_TAGS));
  u_mem.release_holds();
  end_idle(200000);
endtask

task automatic test_split_fetch_cc_en();
  int cid;
  int hits;
  int first_hit;
  int last_hit;
  int singles;
  bit ok;
  string detail;
  string quiesce;
  closure_split_e kind;
  longint unsigned doorbell_cycle;
  longint unsigned cc_cycle;
  longint unsigned start;

  bring_up();
  u_fw.set_arb(0, 0, 0, 7);
  u_ftl.flush_lat = 5;
  closure_sq = 1;
  closure_cq = 1;
  hits = 0;
  singles = 0;
  first_hit = -1;
  last_hit = -1;

  for (int gap = CLOSURE_SPLIT_FIRST; gap <= CLOSURE_SPLIT_LAST; gap++) begin
    // SQ head just short of the page end
    u_drv.create_io_queue(1, CLOSURE_SPLIT_ENTRIES);
    for (int i = 0; i < CLOSURE_SPLIT_HEAD; i++)
    u_drv.submit(.sqid(1), .opcode(OPC_FLUSH), .nsid(NS_SMALL), .ring(i % 8 == 7), .cid(cid));
    u_drv.ring_sq(1);
    start = cycle;
    while (u_drv.outstanding_on(1) != 0 && cycle - start < 50000) @(posedge clk);
    check(u_drv.outstanding_on(1) == 0, $sformatf(
          "gap %0d: %0d Flushes left before the batch", gap, u_drv.outstanding_on(1)));

    // eight entries across the page end, then CC.EN cleared
    for (int i = 0; i < MAX_FETCH_ENTRIES; i++)
    u_drv.submit(.sqid(1), .opcode(OPC_FLUSH), .nsid(NS_SMALL), .ring(1'b0), .cid(cid));
    closure_clear_watch();
    closure_watch = 1'b1;
    closure_split_point(1, gap, doorbell_cycle, cc_cycle);
    closure_host_reset_done(100000, ok);
    closure_watch = 1'b0;
    kind = closure_split_kind(1, detail);
    if (closure_quiesce_cycle.size() != 0 && closure_fetch_cycle.size() != 0)
      quiesce = $sformatf(
          "%0d", longint'(closure_quiesce_cycle[0]) - longint'(closure_fetch_cycle[0])
      );
    else quiesce = "-";
    $display("split_fetch_cc_en gap %0d: %s, quiesce minus first fetch AR %s, fetch reads%s", gap,
             kind.name(), quiesce, detail);
    check(kind != SPLIT_OTHER, $sformatf(
          "gap %0d: the batch was not fetched as one split read pair:%s", gap, detail));
    if (kind == SPLIT_ONE_ADMITTED) singles++;
    if (kind == SPLIT_FIRST_ONLY) begin
      hits++;
      if (first_hit < 0) first_hit = gap;
      last_hit = gap;
    end

    u_drv.enable(32, 1'b0, 1'b0, 0, ok);
    check(ok, $sformatf("gap %0d: CSTS.RDY did not set again", gap));
  end

  $display("split_fetch_cc_en: CC.EN cleared between the two reads at %0d gaps, %0d to %0d", hits,
           first_hit, last_hit);
  $display("split_fetch_cc_en: entry %0d admitted alone at %0d gaps", CLOSURE_SPLIT_HEAD, singles);
  check(hits != 0, "no gap cleared CC.EN between the two reads of the split fetch");

  // every fetch tag is back, and the queue fetches across its page end again
  u_drv.create_io_queue(1, CLOSURE_SPLIT_ENTRIES);
  for (int i = 0; i < CLOSURE_SPLIT_HEAD + 2 * MAX_FETCH_ENTRIES; i++) random_io(1, 8192);
  end_idle(100000);
  u_drv.disable_ctrl(1'b0, 100000, ok);
  check(ok, "controller reset before the fetch tag check did not finish");
  u_drv.enable(32, 1'b0, 1'b0, 0, ok);
  closure_fetch_tags_whole();
endtask

// TAG RELEASE AGAINST THE DELETE OF AN URGENT SQ
// Firmware stops the SQ and deletes it without waiting for Q_INFLIGHT to read zero, at a swept
// cycle around the B response of the CQE of its only command.
localparam int CLOSURE_DELETE_SQ = 2;
localparam int CLOSURE_DELETE_VECTOR = 5;  // AWID 5 carries only this CQ's CQE
localparam int CLOSURE_B_LATENCY = 12;
localparam int CLOSURE_DELETE_LAST = 2 * CLOSURE_B_LATENCY + 2;  // DELETE W minus CQE AW
localparam int CLOSURE_DELETE_REACH = 4;  // cycles each side of the release the sweep must cover

task automatic closure_delete_point(input int q, input int delay, output longint unsigned aw_cycle,
                                    output bit seen);
  logic [1:0] resp;
  longint unsigned start;
  u_fw.mbx_lock();
  seen  = 1'b0;
  start = cycle;
  while (!seen && cycle - start < 20000) begin
    @(posedge clk);
    seen = closure_cqe_aw_cycle.size() != 0;
  end
  aw_cycle = seen ? closure_cqe_aw_cycle[0] : cycle;
  if (seen) begin
    repeat (delay - int'(cycle - aw_cycle)) @(posedge clk);
    u_fw.mbx_write_unlocked(CLOSURE_Q_CMD, 32'(QOP_DELETE), 0, resp);
    check(resp == AXI_RESP_OKAY, $sformatf("SQ DELETE answered %0d", resp));
  end
  u_fw.mbx_busy = 1'b0;
endtask

task automatic closure_tags_whole(output int in_flight);
  int cid;
  int admin_held;
  longint unsigned start;
  u_ftl.cpl_hold = 1'b1;
  u_fw.hold_opcode[CLOSURE_AER_OPCODE] = 1'b1;
  u_drv.create_io_queue(.qid(1), .entries(2048), .cq_size(2048));
  for (int i = 0; i < MAX_CMD_TAGS + 6; i++)
    u_drv.submit(.sqid(1), .opcode(OPC_FLUSH), .nsid(NS_SMALL), .ring(1'b0), .cid(cid));
  u_drv.ring_sq(1);
  closure_wait_steady(3000, 200000);
  for (int i = 0; i < MAX_URGENT_QUEUES + 1; i++)
    u_drv.submit(.sqid(0), .opcode(CLOSURE_AER_OPCODE), .nsid(0), .cid(cid));
  start = cycle;
  while (u_fw.held.size() < MAX_URGENT_QUEUES + 1 && cycle - start < 5000) @(posedge clk);
  admin_held = u_fw.held.size();
  in_flight  = u_ftl.cmds.size() + admin_held;
  $display("delete_tag_release: FTL holds %0d Flushes and firmware %0d AERs, %0d of %0d tags",
           u_ftl.cmds.size(), admin_held, in_flight, MAX_CMD_TAGS);
  check(u_ftl.cmds.size() == MAX_CMD_TAGS - 8, $sformatf(
        "FTL holds %0d commands of SQ 1, expected %0d", u_ftl.cmds.size(), MAX_CMD_TAGS - 8));
  check(admin_held == 8, $sformatf("firmware holds %0d admin commands, expected 8", admin_held));
endtask

task automatic test_delete_tag_release();
  int cid;
  int in_flight;
  int apart;
  int earliest;
  int latest;
  int first_delay;
  int last_delay;
  bit seen;
  bit ok;
  string internal;
  longint unsigned aw_cycle;
  longint unsigned start;

  // +DELETE_DELAY=<n> runs one point of the sweep
  first_delay = 0;
  last_delay  = CLOSURE_DELETE_LAST;
  if ($value$plusargs("DELETE_DELAY=%d", first_delay)) last_delay = first_delay;

  bring_up(1'b1);
  u_fw.set_arb(0, 0, 0, 7);
  u_mem.b_lat_min = CLOSURE_B_LATENCY;
  u_mem.b_lat_max = CLOSURE_B_LATENCY;
  u_ftl.flush_lat = 300;
  closure_sq = CLOSURE_DELETE_SQ;
  closure_cq = CLOSURE_DELETE_SQ;
  earliest = CLOSURE_DELETE_LAST;
  latest = -CLOSURE_DELETE_LAST;

  for (int delay = first_delay; delay <= last_delay; delay++) begin
    u_drv.create_io_queue(.qid(CLOSURE_DELETE_SQ), .entries(16), .prio(int'(PRIO_URGENT)),
                          .vector(CLOSURE_DELETE_VECTOR), .ien(1'b0));
    closure_clear_watch();
    closure_watch = 1'b1;
    u_drv.submit(.sqid(CLOSURE_DELETE_SQ), .opcode(OPC_FLUSH), .nsid(NS_SMALL), .cid(cid));
    closure_wait_ftl(1, 5000, ok);
    check(ok, $sformatf("delay %0d: the Flush did not reach the FTL", delay));
    u_fw.queue_command(CLOSURE_DELETE_SQ, QOP_STOP, 1'b0);
    closure_delete_point(CLOSURE_DELETE_SQ, delay, aw_cycle, seen);
    check(seen, $sformatf("delay %0d: no CQE AW on CQ %0d", delay, CLOSURE_DELETE_SQ));

    start = cycle;
    while ((u_drv.outstanding_on(
        CLOSURE_DELETE_SQ
    ) != 0 || closure_release_cycle.size() == 0) && cycle - start < 5000)
    @(posedge clk);
    repeat (20) @(posedge clk);
    closure_watch = 1'b0;
    check(u_drv.outstanding_on(CLOSURE_DELETE_SQ) == 0, $sformatf(
          "delay %0d: the CQE of SQ %0d was not consumed", delay, CLOSURE_DELETE_SQ));
    if (closure_release_cycle.size() != 0 && closure_delete_cycle.size() != 0) begin
      apart = int'(longint'(closure_delete_cycle[0]) - longint'(closure_release_cycle[0]));
      internal = $sformatf("%0d", apart);
      if (apart < earliest) earliest = apart;
      if (apart > latest) latest = apart;
    end else begin
      internal = "-";
    end
    $display(
        "delete_tag_release delay %0d: DELETE W minus CQE B %0d, queue DELETE minus tag release %s",
        delay,
        closure_cqe_b_cycle.size() != 0 ? longint'(closure_mbx_w_cycle) - longint'(closure_cqe_b_cycle[0]) : 0,
        internal);

    u_drv.drop_sq(CLOSURE_DELETE_SQ);
    u_fw.queue_command(CLOSURE_DELETE_SQ, QOP_DELETE, 1'b1);
    u_drv.drop_cq(CLOSURE_DELETE_SQ);
  end
  // The unit ports of the release and the DELETE lie a few cycles ahead of the state they
  // change, so the sweep must reach well past one cycle on either side.
  $display("delete_tag_release: queue DELETE minus tag release from %0d to %0d cycles", earliest,
           latest);
  check(
      first_delay != last_delay || (earliest <= -CLOSURE_DELETE_REACH &&
                                      latest >= CLOSURE_DELETE_REACH),
      $sformatf(
      "the sweep reached only %0d to %0d cycles between DELETE and tag release", earliest, latest));

  closure_tags_whole(in_flight);
  measure("delete_tag_release_in_flight", real'(in_flight), "commands", real'(MAX_CMD_TAGS), 1'b0);

  // everything completes, and the reset drops the AERs firmware keeps
  u_ftl.cpl_hold = 1'b0;
  start = cycle;
  while ((u_ftl.cmds.size() != 0 || u_drv.outstanding_on(
      1
  ) != 0) && cycle - start < 300000)
    @(posedge clk);
  check(u_drv.outstanding_on(1) == 0, $sformatf("%0d commands of SQ 1 left", u_drv.outstanding_on(1)
        ));
  u_drv.disable_ctrl(1'b1, 100000, ok);
  check(ok, "controller reset at the end did not finish");
  u_fw.hold_opcode[CLOSURE_AER_OPCODE] = 1'b0;
endtask

// TEST TABLE
initial begin
  wait (test_go);
  if (test_name == "inflight_first_admit") begin
    test_known = 1'b1;
    test_inflight_first_admit();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "split_fetch_cc_en") begin
    test_known = 1'b1;
    test_split_fetch_cc_en();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "delete_tag_release") begin
    test_known = 1'b1;
    test_delete_tag_release();
    test_done = 1'b1;
  end
end
