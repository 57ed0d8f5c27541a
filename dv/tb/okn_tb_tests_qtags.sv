localparam int QTAGS_SQ = 2;
localparam int QTAGS_VECTOR = 5;  // AWID 5 carries only the CQEs of CQ 2
localparam int QTAGS_B_LATENCY = 12;
localparam int QTAGS_FIRST = -4;  // DELETE W minus doorbell W, first point of a sweep
localparam int QTAGS_LAST = 14;
localparam int QTAGS_HELD = 2;  // Flushes of SQ 2 in the FTL when the sweep point starts
localparam int QTAGS_RUNG = 3;  // entries of the doorbell that meets the DELETE
localparam longint unsigned QTAGS_NEW_BASE = 64'h0000_0000_2F00_0000;  // ring of a replaced SQ

// Fetch reads of SQ 2 come from the closure monitor, which records them with their cycles.
function automatic int qtags_fetched_after(longint unsigned from);
  int entries;
  entries = 0;
  foreach (closure_fetch_ar[i])
  if (closure_fetch_cycle[i] >= from) entries += (int'(closure_fetch_ar[i].len) + 1) / 2;
  return entries;
endfunction

task automatic qtags_wait_quiet(input int q, input int quiet, input int timeout);
  int done;
  int steady;
  done   = -1;
  steady = 0;
  for (int i = 0; i < timeout && steady < quiet; i++) begin
    @(posedge clk);
    steady = (u_drv.sq_done[q] == done && u_ftl.cmds.size() == 0) ? steady + 1 : 0;
    done   = u_drv.sq_done[q];
  end
endtask

// One point: the DELETE W of SQ 2 lands offset cycles after the W of the doorbell that rings
// QTAGS_RUNG more entries. With release set, the held Flushes complete first and the doorbell
// goes out at the AW of the first of their CQEs, so the tag releases meet the DELETE as well.
task automatic qtags_delete_point(input int offset, input bit release_first,
                                  output int fetched_late, output int rung_fetched,
                                  output int apart);
  int cid;
  int responses;
  int done_before;
  bit ok;
  logic [1:0] resp;
  longint unsigned doorbell_cycle;
  longint unsigned delete_b_cycle;
  longint unsigned start;

  u_drv.create_io_queue(.qid(QTAGS_SQ), .entries(16), .prio(int'(PRIO_URGENT)),
                        .vector(QTAGS_VECTOR), .ien(1'b0));
  u_fw.config_write(CLOSURE_Q_QID, 32'(QTAGS_SQ));
  u_ftl.cpl_hold = 1'b1;
  for (int i = 0; i < QTAGS_HELD; i++)
    u_drv.submit(.sqid(QTAGS_SQ), .opcode(OPC_FLUSH), .nsid(NS_SMALL), .cid(cid));
  closure_wait_ftl(QTAGS_HELD, 5000, ok);
  check(ok, $sformatf("offset %0d: the held Flushes did not reach the FTL", offset));
  for (int i = 0; i < QTAGS_RUNG; i++)
    u_drv.submit(.sqid(QTAGS_SQ), .opcode(OPC_FLUSH), .nsid(NS_SMALL), .ring(1'b0), .cid(cid));
  done_before = u_drv.sq_done[QTAGS_SQ];
  closure_clear_watch();
  closure_watch = 1'b1;

  closure_bar_lock(responses);
  u_fw.mbx_lock();
  if (release_first) begin
    u_ftl.cpl_hold = 1'b0;
    start = cycle;
    while (closure_cqe_aw_cycle.size() == 0 && cycle - start < 5000) @(posedge clk);
    check(closure_cqe_aw_cycle.size() != 0, $sformatf(
          "offset %0d: no CQE AW of the held Flushes", offset));
  end

  // Both writes are offered with no gap, so their W handshakes lie offset cycles apart.
  fork
    begin
      if (offset < 0) repeat (-offset) @(posedge clk);
      closure_bar_write(BAR_DOORBELL + 16'(8 * QTAGS_SQ), 32'(u_drv.sq_tail[QTAGS_SQ]),
                        doorbell_cycle);
    end
    begin
      if (offset > 0) repeat (offset) @(posedge clk);
      u_fw.mbx_write_unlocked(CLOSURE_Q_CMD, 32'(QOP_DELETE), 0, resp);
      delete_b_cycle = cycle;
      check(resp == AXI_RESP_OKAY, $sformatf("offset %0d: SQ DELETE answered %0d", offset, resp));
    end
  join
  u_fw.mbx_busy = 1'b0;
  closure_bar_unlock(responses, 1);
  apart = int'(longint'(closure_mbx_w_cycle) - longint'(doorbell_cycle));

  // An admission made before the DELETE reached the arbiter may still be fetched after the
  // DELETE response, so only an entry rung after that response tells a late admission. Every
  // fetched command completes once the FTL replies.
  u_drv.submit(.sqid(QTAGS_SQ), .opcode(OPC_FLUSH), .nsid(NS_SMALL), .cid(cid));
  u_ftl.cpl_hold = 1'b0;
  qtags_wait_quiet(QTAGS_SQ, 2000, 50000);
  closure_watch = 1'b0;
  fetched_late  = qtags_fetched_after(delete_b_cycle);
  rung_fetched  = qtags_fetched_after(0);
  check(rung_fetched <= QTAGS_RUNG, $sformatf(
        "offset %0d: %0d entries of SQ %0d fetched, one of them rung after the DELETE response",
        offset,
        rung_fetched,
        QTAGS_SQ
        ));
  check(u_drv.sq_done[QTAGS_SQ] - done_before == QTAGS_HELD + qtags_fetched_after(0), $sformatf(
        "offset %0d: %0d commands of SQ %0d completed, %0d held and %0d fetched by the doorbell",
        offset,
        u_drv.sq_done[QTAGS_SQ] - done_before,
        QTAGS_SQ,
        QTAGS_HELD,
        qtags_fetched_after(
            0
        )
        ));
  $display(
      "fw_delete_admit_race %s offset %0d: DELETE W minus doorbell W %0d, %0d of %0d entries fetched, %0d after the DELETE response",
      release_first ? "with release" : "held", offset, apart, qtags_fetched_after(0), QTAGS_RUNG,
      fetched_late);

  u_drv.drop_sq(QTAGS_SQ);
  u_fw.queue_command(QTAGS_SQ, QOP_DELETE, 1'b1);
  u_drv.drop_cq(QTAGS_SQ);
endtask

// Every command tag is in use again, 1,016 Flushes of SQ 1 and 8 AERs on the admin SQ's own tags.
task automatic qtags_tags_whole();
  int in_flight;
  bit ok;
  longint unsigned start;
  closure_tags_whole(in_flight);
  measure("qtags_tags_in_flight", real'(in_flight), "commands", real'(MAX_CMD_TAGS), 1'b0);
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

task automatic qtags_bring_up();
  bring_up(1'b1);
  u_fw.set_arb(0, 0, 0, 7);
  u_mem.b_lat_min = QTAGS_B_LATENCY;
  u_mem.b_lat_max = QTAGS_B_LATENCY;
  u_ftl.flush_lat = 100;
  closure_sq = QTAGS_SQ;
  closure_cq = QTAGS_SQ;
endtask

// DELETE OF AN SQ MEETING AN ADMISSION
task automatic test_fw_delete_admit_race();
  int fetched_late;
  int fetched;
  int apart;
  int none_points;
  int all_points;
  qtags_bring_up();
  for (int pass = 0; pass < 2; pass++) begin
    none_points = 0;
    all_points  = 0;
    for (int offset = QTAGS_FIRST; offset <= QTAGS_LAST; offset++) begin
      qtags_delete_point(offset, pass == 1, fetched_late, fetched, apart);
      if (fetched == 0) none_points++;
      if (fetched == QTAGS_RUNG) all_points++;
    end
    check(none_points != 0 && all_points != 0, $sformatf(
          "the %s sweep did not cover the admission: %0d points with no fetch, %0d with all %0d",
          pass == 1 ? "release" : "held",
          none_points,
          all_points,
          QTAGS_RUNG
          ));
  end

  // a DELETE of an SQ that is not enabled changes nothing
  u_fw.queue_command(QTAGS_SQ, QOP_DELETE, 1'b0);
  qtags_tags_whole();
endtask

// CREATE OF AN ENABLED SQ
// The replaced SQ gets a new ring and size, and the host starts its tail again at zero.
task automatic qtags_replace(input int q, input int entries, input int prio);
  u_drv.sq_base[q] = QTAGS_NEW_BASE + 64'h1_0000 * longint'(prio);
  u_drv.sq_entries[q] = entries;
  u_drv.sq_tail[q] = 0;
  u_drv.sq_head[q] = 0;
  u_drv.sq_written[q] = 0;
  u_drv.sq_passed[q] = 0;
  u_drv.sq_landed[q] = 0;
  u_drv.sq_flight_peak[q] = 0;
  u_fw.create_sq(q, u_drv.sq_base[q], entries, prio, q, 0);
  u_ref.ref_sq_created(q, entries, q);
endtask

task automatic test_fw_create_enabled();
  int count;
  int polls;
  int prios [2] = '{int'(PRIO_URGENT), int'(PRIO_HIGH)};
  qtags_bring_up();
  foreach (prios[i]) begin
    u_drv.create_io_queue(.qid(QTAGS_SQ), .entries(16), .prio(int'(PRIO_URGENT)),
                          .vector(QTAGS_VECTOR), .ien(1'b0));
    for (int k = 0; k < 10; k++) random_io(QTAGS_SQ, 16384);
    end_idle(100000);

    // idle as the specification means it: stopped, with Q_INFLIGHT at zero
    u_fw.queue_command(QTAGS_SQ, QOP_STOP, 1'b0);
    polls = 0;
    do begin
      u_fw.queue_inflight(QTAGS_SQ, count);
      polls++;
    end while (count != 0 && polls < 100);
    check(count == 0, $sformatf("Q_INFLIGHT of the stopped SQ reads %0d", count));
    qtags_replace(QTAGS_SQ, 8, prios[i]);
    for (int k = 0; k < 20; k++) random_io(QTAGS_SQ, 16384);
    end_idle(100000);
    check(u_drv.sq_written[QTAGS_SQ] == 20 && u_drv.sq_passed[QTAGS_SQ] == 20, $sformatf(
          "replaced SQ %0d: %0d entries written and %0d passed by SQHD, expected 20",
          QTAGS_SQ,
          u_drv.sq_written[QTAGS_SQ],
          u_drv.sq_passed[QTAGS_SQ]
          ));

    u_fw.queue_command(QTAGS_SQ, QOP_STOP, 1'b0);
    polls = 0;
    do begin
      u_fw.queue_inflight(QTAGS_SQ, count);
      polls++;
    end while (count != 0 && polls < 100);
    check(count == 0, $sformatf("Q_INFLIGHT of the replaced SQ reads %0d", count));
    u_fw.queue_command(QTAGS_SQ, QOP_DELETE, 1'b0);
    u_drv.drop_sq(QTAGS_SQ);
    u_fw.queue_command(QTAGS_SQ, QOP_DELETE, 1'b1);
    u_drv.drop_cq(QTAGS_SQ);
  end
  qtags_tags_whole();
endtask

// URGENT CREATE WITH THE SHARED TAGS IN USE
// SQ 1 holds every shared tag and firmware the admin SQ's own, so an urgent SQ created now must
// wait for releases before its own eight can go out.
int qtags_in_flight_peak;
bit qtags_count_on;

always @(posedge clk) begin
  if (qtags_count_on && u_ftl.cmds.size() + u_fw.held.size() > qtags_in_flight_peak)
    qtags_in_flight_peak = u_ftl.cmds.size() + u_fw.held.size();
end

task automatic test_fw_create_urgent_full();
  int cid;
  int admin_held;
  longint unsigned start;
  bit ok;
  qtags_bring_up();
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
  while (u_fw.held.size() < MAX_URGENT_QUEUES && cycle - start < 5000) @(posedge clk);
  admin_held = u_fw.held.size();
  check(u_ftl.cmds.size() == MAX_CMD_TAGS - 8 && admin_held == 8, $sformatf(
        "before the CREATE the FTL holds %0d and firmware %0d, expected %0d and 8",
        u_ftl.cmds.size(),
        admin_held,
        MAX_CMD_TAGS - 8
        ));

  qtags_in_flight_peak = 0;
  qtags_count_on = 1'b1;
  closure_clear_watch();
  closure_watch = 1'b1;
  u_drv.create_io_queue(.qid(QTAGS_SQ), .entries(16), .prio(int'(PRIO_URGENT)),
                        .vector(QTAGS_VECTOR), .ien(1'b0));
  for (int i = 0; i < 8; i++)
    u_drv.submit(.sqid(QTAGS_SQ), .opcode(OPC_FLUSH), .nsid(NS_LARGE), .ring(1'b0), .cid(cid));
  u_drv.ring_sq(QTAGS_SQ);
  repeat (3000) @(posedge clk);
  check(closure_fetch_ar.size() == 0, $sformatf(
        "SQ %0d fetched %0d entries with every command tag in use", QTAGS_SQ, qtags_fetched_after(0)
        ));

  // eight Flushes of SQ 1 complete, and the eight of SQ 2 go out in their place
  u_ftl.cpl_pass = 8;
  start = cycle;
  while (qtags_fetched_after(0) < 8 && cycle - start < 20000) @(posedge clk);
  closure_wait_steady(2000, 20000);
  check(qtags_fetched_after(0) == 8, $sformatf(
        "SQ %0d fetched %0d of 8 entries after 8 releases", QTAGS_SQ, qtags_fetched_after(0)));
  check(u_ftl.cmds.size() == MAX_CMD_TAGS - 8, $sformatf(
        "FTL holds %0d commands after 8 releases, expected %0d", u_ftl.cmds.size(), MAX_CMD_TAGS - 8
        ));
  qtags_count_on = 1'b0;
  closure_watch  = 1'b0;
  measure("qtags_in_flight_peak", real'(qtags_in_flight_peak), "commands", real'(MAX_CMD_TAGS),
          1'b1);

  u_ftl.cpl_hold = 1'b0;
  start = cycle;
  while ((u_ftl.cmds.size() != 0 || u_drv.outstanding_on(
      1
  ) != 0 || u_drv.outstanding_on(
      QTAGS_SQ
  ) != 0) && cycle - start < 300000)
    @(posedge clk);
  check(u_drv.outstanding_on(1) == 0 && u_drv.outstanding_on(QTAGS_SQ) == 0,
        "commands of SQ 1 or SQ 2 left");
  u_drv.disable_ctrl(1'b1, 100000, ok);
  check(ok, "controller reset at the end did not finish");
  u_fw.hold_opcode[CLOSURE_AER_OPCODE] = 1'b0;
endtask

// TEST TABLE
initial begin
  wait (test_go);
  if (test_name == "fw_delete_admit_race") begin
    test_known = 1'b1;
    test_fw_delete_admit_race();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "fw_create_enabled") begin
    test_known = 1'b1;
    test_fw_create_enabled();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "fw_create_urgent_full") begin
    test_known = 1'b1;
    test_fw_create_urgent_full();
    test_done = 1'b1;
  end
end
