// SQ SLOT REUSE
localparam int REUSE_HELD = 30;  // Reads the FTL holds on an SQ of three entries

task automatic wait_reuse_held(input int timeout, output bit ok);
  longint unsigned start;
  start = cycle;
  ok = 1'b0;
  while (cycle - start < longint'(timeout)) begin
    if (u_ftl.cmds.size() == REUSE_HELD && u_drv.outstanding_on(1) == REUSE_HELD) begin
      ok = 1'b1;
      return;
    end
    @(posedge clk);
  end
endtask

// The host learns SQHD only from CQEs, and on two entries the only entry it can have rung is the
// one whose CQE it waits for. Reuse therefore never gets past one command in flight here.
task automatic test_sq_reuse_size2();
  bring_up();
  u_drv.create_io_queue(.qid(1), .entries(2), .cq_size(64));
  u_drv.sq_reuse[1] = 1'b1;
  u_ftl.lat_min = 100;
  u_ftl.lat_max = 1500;
  u_mem.rd_lat_min = 5;
  u_mem.rd_lat_max = 200;
  for (int i = 0; i < 60; i++) random_io(1, 8192);
  end_idle(400000);
  check(u_drv.sq_done[1] == 60, $sformatf("%0d of 60 commands done", u_drv.sq_done[1]));
  check(u_drv.sq_flight_peak[1] == 1, $sformatf(
        "%0d commands in flight at once on an SQ of two entries", u_drv.sq_flight_peak[1]));
endtask

// Each round writes a Read that the FTL holds and a Read of an inactive namespace that parse
// completes. The second CQE reports an SQHD past both, so the host writes the next round into
// the slots while the held Reads are still in flight.
task automatic test_sq_reuse_held();
  int cid;
  int inflight;
  bit ok;

  bring_up();
  u_drv.create_io_queue(.qid(1), .entries(3), .cq_size(64));
  u_drv.sq_reuse[1] = 1'b1;
  u_ftl.cpl_hold = 1'b1;

  for (int i = 0; i < REUSE_HELD; i++) begin
    io(1, OPC_READ, 4096, 0, NS_SMALL, 64'(i * 8));
    u_drv.submit(.sqid(1), .opcode(OPC_READ), .nsid(NS_OFF), .cid(cid));
  end

  wait_reuse_held(100000, ok);
  check(ok, $sformatf(
        "FTL holds %0d commands and the host %0d, expected %0d each",
        u_ftl.cmds.size(),
        u_drv.outstanding_on(
            1
        ),
        REUSE_HELD
        ));

  // A tag stays in flight until the B response of its CQE.
  for (int i = 0; i < 20000 && u_mem.writes_outstanding != 0; i++) @(posedge clk);
  u_fw.queue_inflight(1, inflight);
  check(inflight == REUSE_HELD, $sformatf(
        "Q_INFLIGHT of the SQ reads %0d, expected %0d", inflight, REUSE_HELD));
  check(u_drv.sq_written[1] == 2 * REUSE_HELD, $sformatf(
        "%0d entries written to the SQ, expected %0d", u_drv.sq_written[1], 2 * REUSE_HELD));
  $display("SQ 1 of 3 entries: %0d commands in flight at most", u_drv.sq_flight_peak[1]);

  u_ftl.cpl_hold = 1'b0;
  end_idle(200000);
  check(u_drv.sq_done[1] == 2 * REUSE_HELD, $sformatf(
        "%0d of %0d commands done", u_drv.sq_done[1], 2 * REUSE_HELD));
endtask

// The host takes one CQE every 40 cycles and stops taking any for a while now and then, so
// admission waits for CQ room while the SQ turns over behind Reads the FTL keeps for long.
task automatic test_sq_reuse_cq_backpressure();
  int cid;

  bring_up();
  u_drv.create_io_queue(.qid(1), .entries(16), .cq_size(64));
  u_drv.sq_reuse[1] = 1'b1;
  u_drv.cq_mode[1] = u_drv.CQ_ONE;
  u_drv.cq_delay[1] = 40;
  u_ftl.lat_min = 200;
  u_ftl.lat_max = 3000;
  u_mem.rd_lat_min = 5;
  u_mem.rd_lat_max = 300;

  fork
    for (int i = 0; i < 400; i++) begin
      if (i % 4 == 3) u_drv.submit(.sqid(1), .opcode(OPC_FLUSH), .nsid(NS_OFF), .cid(cid));
      else random_io(1, 16384);
    end
    for (int phase = 0; phase < 6; phase++) begin
      repeat (3000) @(posedge clk);
      u_drv.cq_mode[1] = u_drv.CQ_HOLD;
      repeat (2000) @(posedge clk);
      u_drv.cq_mode[1] = u_drv.CQ_ONE;
    end
  join

  end_idle(400000);
  check(u_drv.sq_done[1] == 400, $sformatf("%0d of 400 commands done", u_drv.sq_done[1]));
  check(u_drv.sq_flight_peak[1] > 16, $sformatf(
        "at most %0d commands in flight, so no slot was refilled ahead of its CQE",
        u_drv.sq_flight_peak[1]
        ));
  $display("SQ 1 of 16 entries: %0d commands in flight at most", u_drv.sq_flight_peak[1]);
endtask

// TEST TABLE
initial begin
  wait (test_go);
  if (test_name == "sq_reuse_size2") begin
    test_known = 1'b1;
    test_sq_reuse_size2();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "sq_reuse_held") begin
    test_known = 1'b1;
    test_sq_reuse_held();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "sq_reuse_cq_backpressure") begin
    test_known = 1'b1;
    test_sq_reuse_cq_backpressure();
    test_done = 1'b1;
  end
end
