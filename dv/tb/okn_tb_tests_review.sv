// Top-level tests of the design review cases.

localparam logic [7:0] REVIEW_AER_OPCODE = 8'h0C;
localparam logic [15:0] REVIEW_FW_HELD = 16'h018;

// PORT MONITORS
// Counted per queue from the host port alone, so the checks need no design state.
bit review_watch;
int review_fetched[MAX_IO_QUEUES+1];  // SQ entries read by fetch ARs
int review_cqes[MAX_IO_QUEUES+1];  // CQE AWs accepted per CQ
longint unsigned review_ftl_cycle[$];  // cycles of FTL command handshakes

function automatic void review_count_fetch(axi_ax_t ar);
  for (int q = 1; q <= MAX_IO_QUEUES; q++) begin
    if (u_drv.sq_entries[q] != 0 && ar.addr >= u_drv.sq_base[q] &&
        ar.addr < u_drv.sq_base[q] + 64 * longint'(u_drv.sq_entries[q])) begin
      review_fetched[q] += (int'(ar.len) + 1) / 2;
      return;
    end
  end
endfunction

function automatic void review_count_cqe(axi_ax_t aw);
  for (int q = 1; q <= MAX_IO_QUEUES; q++) begin
    if (u_drv.cq_entries[q] != 0 && aw.addr >= u_drv.cq_base[q] &&
        aw.addr < u_drv.cq_base[q] + 16 * longint'(u_drv.cq_entries[q])) begin
      review_cqes[q]++;
      return;
    end
  end
endfunction

always @(posedge clk) begin
  if (review_watch) begin
    if (dma_host_arvalid && host_dma_arready && dma_host_ar.id[7:6] == RD_SRC_FETCH)
      review_count_fetch(dma_host_ar);
    if (dma_host_awvalid && host_dma_awready) review_count_cqe(dma_host_aw);
    if (nvme_ftl_cmd_valid && ftl_nvme_cmd_ready) review_ftl_cycle.push_back(cycle);
  end
end

// COMMON STEPS
function automatic int review_cq_posted(int q);
  return (u_drv.cq_shadow_tail[q] - u_drv.cq_head_db[q] + u_drv.cq_entries[q]) %
      u_drv.cq_entries[q];
endfunction

function automatic int review_outstanding(int first_q, int last_q);
  int count;
  count = 0;
  for (int q = first_q; q <= last_q; q++) count += u_drv.outstanding_on(q);
  return count;
endfunction

// Wait until the host has consumed every CQE that landed on CQ q.
task automatic review_drain_cq(input int q, input int timeout);
  longint unsigned start;
  start = cycle;
  while (u_drv.cq_head[q] != u_drv.cq_shadow_tail[q] && cycle - start < longint'(timeout))
    @(posedge clk);
  check(u_drv.cq_head[q] == u_drv.cq_shadow_tail[q], $sformatf(
        "host did not consume CQ %0d within %0d cycles", q, timeout));
endtask

// Firmware's delete sequence for an SQ and its CQ: stop, in-flight count to zero, delete.
task automatic review_delete_queue(input int q);
  int count;
  longint unsigned start;
  u_fw.queue_command(q, QOP_STOP, 1'b0);
  start = cycle;
  do u_fw.queue_inflight(q, count); while (count != 0 && cycle - start < 200000);
  check(count == 0, $sformatf("Q_INFLIGHT of SQ %0d reads %0d after the stop", q, count));
  review_drain_cq(q, 20000);
  u_fw.queue_command(q, QOP_DELETE, 1'b0);
  u_drv.drop_sq(q);
  u_fw.queue_command(q, QOP_DELETE, 1'b1);
  u_drv.drop_cq(q);
endtask

// Host side that keeps an SQ rung: a new entry while there is room, else the same tail again.
bit review_ringing;
int review_ringers;

// The driver and the reference model check SQHD against the current tail, so the host never
// reuses a slot whose command is still in flight, although SQHD would allow it.
function automatic bit review_slot_free(int q);
  if (u_drv.sq_full(q)) return 1'b0;
  foreach (u_drv.cmds[key]) begin
    if (u_drv.cmds[key].sqid == q && u_drv.cmds[key].sq_index == u_drv.sq_tail[q]) return 1'b0;
  end
  return 1'b1;
endfunction

task automatic review_ringer(input int q, input int gap_max, input longint unsigned slba_base);
  int count;
  count = 0;
  review_ringers++;
  while (review_ringing) begin
    if (review_slot_free(q)) begin
      if (count % 4 == 3) io(q, OPC_WRITE, 4096, 0, NS_SMALL, slba_base + 64'(8 * (count % 4096)));
      else io(q, OPC_READ, 4096, 0, NS_SMALL, slba_base + 64'(8 * (count % 4096)));
      count++;
    end else begin
      u_drv.ring_sq(q);
    end
    repeat (1 + $urandom % gap_max) @(posedge clk);
  end
  review_ringers--;
endtask

task automatic review_stop_ringers();
  longint unsigned start;
  review_ringing = 1'b0;
  start = cycle;
  while (review_ringers != 0 && cycle - start < 100000) @(posedge clk);
  check(review_ringers == 0, "host ringing processes did not stop");
endtask

// One 4 KB command at a time on SQ q; latency from submission to consumption of the CQE.
task automatic review_probe(input int q, input logic [7:0] opcode, input int count,
                            input longint unsigned slba, output real mean, output int worst);
  longint unsigned sum_before;
  longint unsigned start;
  longint unsigned sum;
  int latency;
  sum   = 0;
  worst = 0;
  for (int i = 0; i < count; i++) begin
    sum_before = u_drv.sq_lat_sum[q];
    io(q, opcode, 4096, 0, NS_SMALL, slba + 64'(8 * i));
    start = cycle;
    while (u_drv.outstanding_on(q) != 0 && cycle - start < 700000) @(posedge clk);
    check(u_drv.outstanding_on(q) == 0, $sformatf("probe %0d on SQ %0d did not complete", i, q));
    latency = int'(u_drv.sq_lat_sum[q] - sum_before);
    sum += longint'(latency);
    if (latency > worst) worst = latency;
  end
  mean = real'(sum) / real'(count);
endtask

// SHUTDOWN WITH AN AER HELD BY FIRMWARE
task automatic test_shutdown_aer();
  bit ok;
  bit found;
  bit held_seen;
  bit complete;
  bit processing;
  int aer_cid;
  int in_ftl;
  int taken;
  int fetches;
  longint unsigned start;
  logic [31:0] csts;
  logic [31:0] value;
  logic [1:0] shn;
  review_watch = 1'b1;
  for (int round = 0; round < 2; round++) begin
    shn = round == 0 ? 2'b01 : 2'b10;
    u_ftl.lat_min = 4;
    u_ftl.lat_max = 40;
    if (round == 0) begin
      bring_up();
    end else begin
      u_drv.enable(32, 1'b0, 1'b0, 0, ok);
      check(ok, "controller did not enable again after the shutdown");
    end
    u_fw.hold_opcode[REVIEW_AER_OPCODE] = 1'b1;
    for (int q = 1; q <= 3; q++) u_drv.create_io_queue(q, 64);

    // firmware keeps the AER
    u_drv.submit(.sqid(0), .opcode(REVIEW_AER_OPCODE), .nsid(0), .cid(aer_cid));
    held_seen = 1'b0;
    start = cycle;
    while (!held_seen && cycle - start < 20000) begin
      @(posedge clk);
      held_seen = u_fw.held.size() == 1;
    end
    check(held_seen, "firmware never took the AER");
    u_fw.config_read(REVIEW_FW_HELD, value);
    check(value == 32'd1, $sformatf("FW_HELD reads %0d with the AER held", value));

    // traffic, then the host deletes two of its I/O queues
    for (int i = 0; i < 24; i++) random_io(1 + i % 3, 32768);
    start = cycle;
    while (review_outstanding(2, 3) != 0 && cycle - start < 200000) @(posedge clk);
    review_delete_queue(2);
    review_delete_queue(3);

    // SQ 1 has commands in the FTL when CC.SHN is written
    u_ftl.lat_min = 300;
    u_ftl.lat_max = 900;
    for (int i = 0; i < 16; i++) io(1, OPC_READ, 16384, 0, NS_SMALL, 64'(200000 + 32 * i));
    start = cycle;
    while (u_ftl.cmds.size() < 4 && cycle - start < 20000) @(posedge clk);
    in_ftl = u_ftl.cmds.size();
    check(in_ftl >= 4, $sformatf("only %0d commands in the FTL before CC.SHN", in_ftl));
    u_fw.events.delete();
    u_drv.bar_write(BAR_CC, u_drv.cc_value(1'b1, 1'b0, shn));

    // Every read of SHST 10b must find the fast-path commands done and every write answered.
    complete   = 1'b0;
    processing = 1'b0;
    start      = cycle;
    while (!complete && cycle - start < 300000) begin
      read_csts(csts);
      if (csts[3:2] == 2'b01) processing = 1'b1;
      if (csts[3:2] == 2'b10) begin
        complete = 1'b1;
        check(u_ftl.cmds.size() == 0, $sformatf(
              "SHST 10b with %0d fast-path commands in the FTL", u_ftl.cmds.size()));
        check(u_mem.writes_outstanding == 0, $sformatf(
              "SHST 10b with %0d host writes unanswered", u_mem.writes_outstanding));
        check(u_mem.cqe_count == u_ftl.cmds_taken, $sformatf(
              "SHST 10b with %0d CQEs for %0d fast-path commands", u_mem.cqe_count, u_ftl.cmds_taken
              ));
      end else begin
        repeat (16) @(posedge clk);
      end
    end
    $display("shutdown_aer round %0d: SHN %b, %0d commands in the FTL, SHST 10b after %0d cycles",
             round, shn, in_ftl, cycle - start);
    check(processing, "SHST never read 01b while commands were in flight");
    check(complete, $sformatf("SHST did not reach 10b with an AER held (SHN %b)", shn));
    wait_for_event(EVT_SHUTDOWN, 24'(shn == 2'b10), 24'h1, 10, found);
    check(found, $sformatf("no shutdown event for SHN %b", shn));
    check(u_fw.held.size() == 1, "the AER did not stay with firmware");
    measure($sformatf("shutdown_aer_cycles_shn%0d", shn), real'(cycle - start), "cycles", 300000.0,
            1'b1);

    // no admission after the shutdown
    taken   = u_ftl.cmds_taken;
    fetches = review_fetched[1];
    io(1, OPC_READ, 4096, 0, NS_SMALL, 64'd9000);
    repeat (2000) @(posedge clk);
    check(review_fetched[1] == fetches, "SQ 1 fetched after shutdown complete");
    check(u_ftl.cmds_taken == taken, "command issued after shutdown complete");

    // the host resets the controller, and firmware drops the AER with everything else
    u_drv.disable_ctrl(1'b0, 100000, ok);
    check(ok, "controller reset after the shutdown did not finish");
    check(u_fw.held.size() == 0, "firmware kept the AER through the controller reset");
  end

  // the block runs again
  u_fw.hold_opcode[REVIEW_AER_OPCODE] = 1'b0;
  u_ftl.lat_min = 4;
  u_ftl.lat_max = 40;
  u_drv.enable(32, 1'b0, 1'b0, 0, ok);
  u_drv.create_io_queue(1, 64);
  for (int i = 0; i < 8; i++) random_io(1, 16384);
  end_idle(100000);
endtask

// ONE TENANT STOPS CONSUMING ITS CQ
task automatic test_cq_stall_isolation();
  real alone_mean;
  real stall_mean;
  int alone_worst;
  int stall_worst;
  int admitted;
  longint unsigned start;
  bit full;
  bring_up();
  u_drv.create_io_queue(.qid(1), .entries(64), .prio(2), .group(1), .cq_size(8));
  u_drv.create_io_queue(.qid(2), .entries(64), .prio(2), .group(1), .cqid(1));
  u_drv.create_io_queue(.qid(3), .entries(64), .prio(2), .group(2));
  u_ftl.lat_min = 30;
  u_ftl.lat_max = 30;
  review_watch  = 1'b1;

  // tenant B alone
  review_probe(3, OPC_READ, 40, 64'd500000, alone_mean, alone_worst);

  // tenant A stops consuming CQ 1 and keeps ringing both its SQs
  u_drv.cq_mode[1] = u_drv.CQ_HOLD;
  for (int i = 0; i < 24; i++) io(1 + i % 2, OPC_READ, 4096, 0, NS_SMALL, 64'(8 * i));
  start = cycle;
  full  = 1'b0;
  while (!full && cycle - start < 50000) begin
    @(posedge clk);
    full = review_cq_posted(1) == 7;
  end
  check(full, $sformatf("CQ 1 of 8 entries holds %0d CQEs", review_cq_posted(1)));
  review_ringing = 1'b1;
  fork
    review_ringer(1, 300, 64'd100000);
    review_ringer(2, 300, 64'd200000);
  join_none
  repeat (2000) @(posedge clk);
  admitted = review_fetched[1] + review_fetched[2];
  check(admitted == 7, $sformatf("tenant A fetched %0d entries for 7 free CQ entries", admitted));

  // tenant B with A stalled
  review_probe(3, OPC_READ, 40, 64'd600000, stall_mean, stall_worst);
  review_stop_ringers();
  admitted = review_fetched[1] + review_fetched[2];

  // Q_INFLIGHT counts admitted entries that were never fetched as well
  for (int q = 1; q <= 2; q++) begin
    int count;
    u_fw.queue_inflight(q, count);
    check(count == 0, $sformatf("SQ %0d has %0d commands in flight on a full CQ", q, count));
  end
  $display(
      "cq_stall_isolation: B latency mean %0.1f worst %0d alone, %0.1f worst %0d with A stalled",
      alone_mean, alone_worst, stall_mean, stall_worst);
  measure("cq_stall_admitted", real'(admitted), "entries", 7.0, 1'b1);
  check(review_cq_posted(1) == 7, $sformatf(
        "CQ 1 holds %0d CQEs at the end of the stall", review_cq_posted(1)));

  // A stalled tenant holds no tag or completion slot that B needs, so only random
  // timing separates the two runs.
  measure("cq_stall_b_latency_mean", stall_mean, "cycles", alone_mean * 1.25 + 20.0, 1'b1);
  measure("cq_stall_b_latency_worst", real'(stall_worst), "cycles",
          real'(alone_worst) * 1.25 + 20.0, 1'b1);

  // A consumes again and everything completes
  u_drv.cq_mode[1] = u_drv.CQ_BATCH;
  end_idle(300000);
endtask

// ONE QUEUE AT ITS CONTRACT WITH 2 US HOST LATENCY
localparam int REVIEW_CONTRACT_WARM = 40;
localparam int REVIEW_CONTRACT_COUNT = 400;
localparam int REVIEW_CONTRACT_ENTRIES = 1024;  // sixteen pages, so fetches cross page ends

task automatic review_flush_feed(input int q, input int count);
  int cid;
  for (int i = 0; i < count; i++) begin
    u_drv.submit(.sqid(q), .opcode(OPC_FLUSH), .nsid(NS_SMALL), .cid(cid));
  end
endtask

task automatic review_single_queue(input int q, input int contract_cycles, input string label);
  longint unsigned start;
  real interval;
  real error_pct;
  int total;
  u_fw.set_group(q, GP_T_SUST, 32'(contract_cycles << RATE_FRAC_W));
  u_fw.set_group(q, GP_TAU_SUST, 32'h0);
  u_drv.create_io_queue(q, REVIEW_CONTRACT_ENTRIES, 2, q);
  total = REVIEW_CONTRACT_WARM + REVIEW_CONTRACT_COUNT + 1;
  watchdog_limit = cycle + longint'(total * contract_cycles) + 200000;
  review_ftl_cycle.delete();
  review_watch = 1'b1;
  fork
    review_flush_feed(q, total);
  join_none
  start = cycle;
  while (review_ftl_cycle.size() < total &&
         cycle - start < longint'(total * contract_cycles * 2))
    @(posedge clk);
  check(review_ftl_cycle.size() >= total, $sformatf(
        "%0d of %0d commands issued", review_ftl_cycle.size(), total));
  // The rate is the fitted slope of issue cycle against command number. One fetch carries
  // every entry admitted while the previous fetch was out, so issues come in bunches.
  if (review_ftl_cycle.size() >= total) begin
    real k_mean;
    real t_mean;
    real k_var;
    real kt_cov;
    k_mean = 0.0;
    t_mean = 0.0;
    for (int k = 0; k <= REVIEW_CONTRACT_COUNT; k++) begin
      k_mean += real'(k);
      t_mean += real'(review_ftl_cycle[REVIEW_CONTRACT_WARM+k] - review_ftl_cycle[REVIEW_CONTRACT_WARM]);
    end
    k_mean /= real'(REVIEW_CONTRACT_COUNT + 1);
    t_mean /= real'(REVIEW_CONTRACT_COUNT + 1);
    k_var  = 0.0;
    kt_cov = 0.0;
    for (int k = 0; k <= REVIEW_CONTRACT_COUNT; k++) begin
      k_var += (real'(k) - k_mean) * (real'(k) - k_mean);
      kt_cov += (real'(k) - k_mean) * (real'(review_ftl_cycle[REVIEW_CONTRACT_WARM+k] -
                                                review_ftl_cycle[REVIEW_CONTRACT_WARM]) - t_mean);
    end
    interval  = kt_cov / k_var;
    error_pct = 100.0 * (interval - real'(contract_cycles)) / real'(contract_cycles);
    if (error_pct < 0.0) error_pct = -error_pct;
    $display(
        "%s: %0d commands in %0d cycles, fitted interval %0.2f cycles",
        label,
        REVIEW_CONTRACT_COUNT,
        review_ftl_cycle[REVIEW_CONTRACT_WARM+REVIEW_CONTRACT_COUNT] - review_ftl_cycle[REVIEW_CONTRACT_WARM],
        interval);
    measure({label, "_error"}, error_pct, "percent", 0.5, 1'b1);
  end
  review_watch = 1'b0;
  end_idle(200000);
endtask

task automatic review_contract_bring_up();
  u_mem.fixed_mode = 1'b1;
  u_mem.fixed_latency = 1150;
  u_ftl.flush_lat = 20;
  u_ftl.lat_max = 10;
  bring_up();
endtask

task automatic test_single_queue_contract();
  review_contract_bring_up();
  review_single_queue(1, 575, "single_queue_contract_575");
  review_single_queue(2, 150, "single_queue_contract_150");
endtask

// The slowest contract that eight admitted entries per round trip can carry.
task automatic test_single_queue_contract_144();
  review_contract_bring_up();
  review_single_queue(1, 144, "single_queue_contract_144");
endtask

// SIXTEEN 1 MB WRITES AGAINST ONE 4 KB WRITE
localparam int REVIEW_FAIR_HOST_LATENCY = 1150;
localparam int REVIEW_FAIR_BIG_WRITES = 16;

bit review_big_on;
int review_big_done;

task automatic review_big_feed();
  int count;
  count = 0;
  while (review_big_on) begin
    for (int q = 1; q <= 4; q++) begin
      if (review_big_on && u_drv.outstanding_on(q) < REVIEW_FAIR_BIG_WRITES / 4) begin
        io(q, OPC_WRITE, 1 << 20, 0, NS_SMALL, 64'(2048 * (count % 900)));
        count++;
      end
    end
    @(posedge clk);
  end
  review_big_done = 1;
endtask

task automatic test_write_fairness();
  real alone_mean;
  real loaded_mean;
  int alone_worst;
  int loaded_worst;
  int active;
  int fewest;
  real bound;
  longint unsigned start;
  bit ok;
  u_mem.fixed_mode = 1'b1;
  u_mem.fixed_latency = REVIEW_FAIR_HOST_LATENCY;
  u_ftl.lat_min = 2;
  u_ftl.lat_max = 2;
  u_ftl.cpl_lat_min = 1;
  u_ftl.cpl_lat_max = 1;
  u_ftl.release_lat = 0;
  bring_up();
  for (int q = 1; q <= 4; q++) u_drv.create_io_queue(q, 64, 2, 1);
  u_drv.create_io_queue(5, 64, 2, 2);

  // tenant B alone
  review_probe(5, OPC_WRITE, 10, 64'd1950000, alone_mean, alone_worst);

  // tenant A keeps sixteen 1 MB Writes active
  review_big_on   = 1'b1;
  review_big_done = 0;
  fork
    review_big_feed();
  join_none
  start = cycle;
  while (u_mem.data_reads_outstanding < MAX_DATA_READ_TAGS && cycle - start < 40000) @(posedge clk);
  check(u_mem.data_reads_outstanding == MAX_DATA_READ_TAGS, $sformatf(
        "tenant A holds only %0d data reads", u_mem.data_reads_outstanding));

  // tenant B's 4 KB Writes under load
  fewest       = REVIEW_FAIR_BIG_WRITES;
  loaded_worst = 0;
  begin
    longint unsigned sum;
    real one_mean;
    int one_worst;
    sum = 0;
    for (int i = 0; i < 24; i++) begin
      active = review_outstanding(1, 4);
      if (active < fewest) fewest = active;
      review_probe(5, OPC_WRITE, 1, 64'd1960000 + 64'(8 * i), one_mean, one_worst);
      sum += longint'(one_worst);
      if (one_worst > loaded_worst) loaded_worst = one_worst;
      repeat ($urandom % 500) @(posedge clk);
    end
    loaded_mean = real'(sum) / 24.0;
  end
  $display("write_fairness: B Write latency mean %0.1f worst %0d alone, %0.1f worst %0d loaded",
           alone_mean, alone_worst, loaded_mean, loaded_worst);
  $display("write_fairness: tenant A had at least %0d Writes outstanding, %0d done", fewest,
           u_drv.sq_done[1] + u_drv.sq_done[2] + u_drv.sq_done[3] + u_drv.sq_done[4]);
  check(fewest >= REVIEW_FAIR_BIG_WRITES - 1, $sformatf(
        "tenant A kept only %0d Writes outstanding", fewest));

  // Per-group turns put at most one chunk of A ahead of B's chunk. B can then wait three
  // times for host reads to free up: A's chunk turn, a write slot, and B's own read tags.
  // Each wait is at most one host latency behind 64 outstanding 16-beat reads.
  bound = real'(alone_worst) + 3.0 * real'(REVIEW_FAIR_HOST_LATENCY + MAX_DATA_READ_TAGS * 16);
  measure("write_fairness_b_worst", real'(loaded_worst), "cycles", bound, 1'b1);
  measure("write_fairness_b_worst_1ms", real'(loaded_worst), "cycles", 575000.0, 1'b1);

  // A's backlog would take about 600,000 cycles to drain, so a controller reset ends it.
  review_big_on = 1'b0;
  while (review_big_done == 0) @(posedge clk);
  u_drv.disable_ctrl(1'b0, 200000, ok);
  check(ok, "controller reset under the Write load did not finish");
endtask

// STOP AND DELETE OF AN SQ THE HOST KEEPS RINGING
bit review_other_on;
int review_other_done;

task automatic review_other_feed(input int q);
  while (review_other_on) begin
    if (review_slot_free(q)) random_io(q, 16384);
    repeat ($urandom % 200) @(posedge clk);
  end
  review_other_done = 1;
endtask

task automatic test_stop_delete_race();
  int first_poll;
  int last_poll;
  int count;
  int polls;
  int fetched_at_poll;
  int fetched_at_zero;
  int most_inflight;
  longint unsigned start;
  bring_up();
  u_mem.rd_lat_min = 300;
  u_mem.rd_lat_max = 700;
  u_ftl.lat_min = 100;
  u_ftl.lat_max = 400;
  u_drv.create_io_queue(1, 64);
  u_drv.create_io_queue(2, 64);
  review_watch = 1'b1;
  review_other_on = 1'b1;
  review_other_done = 0;
  fork
    review_other_feed(2);
  join_none
  most_inflight = 0;

  for (int round = 0; round < 4; round++) begin
    review_ringing = 1'b1;
    fork
      review_ringer(1, 1 + 20 * round, 64'(300000 + 40000 * round));
    join_none
    repeat (1000 + $urandom % 3000) @(posedge clk);

    // stop, then the first poll already counts every admitted entry
    u_fw.queue_command(1, QOP_STOP, 1'b0);
    u_fw.queue_inflight(1, count);
    fetched_at_poll = review_fetched[1];
    first_poll = count;
    last_poll = count;
    polls = 1;
    if (count > most_inflight) most_inflight = count;
    start = cycle;
    while (count != 0 && cycle - start < 200000) begin
      u_fw.queue_inflight(1, count);
      polls++;
      check(count <= last_poll, $sformatf(
            "round %0d: Q_INFLIGHT rose from %0d to %0d after the stop", round, last_poll, count));
      last_poll = count;
    end
    check(count == 0, $sformatf("round %0d: Q_INFLIGHT still %0d", round, count));
    fetched_at_zero = review_fetched[1];
    check(fetched_at_zero - fetched_at_poll <= first_poll, $sformatf(
          "round %0d: %0d entries fetched after a poll that counted %0d in flight",
          round,
          fetched_at_zero - fetched_at_poll,
          first_poll
          ));

    // every fetched entry has exactly one CQE, and nothing moves while the host rings on
    review_drain_cq(1, 20000);
    check(review_cqes[1] == fetched_at_zero, $sformatf(
          "round %0d: %0d CQEs for %0d fetched entries", round, review_cqes[1], fetched_at_zero));
    repeat (2000) @(posedge clk);
    check(review_fetched[1] == fetched_at_zero, $sformatf(
          "round %0d: %0d entries fetched after Q_INFLIGHT read zero",
          round,
          review_fetched[1] - fetched_at_zero
          ));
    check(review_cqes[1] == fetched_at_zero, $sformatf(
          "round %0d: CQE after Q_INFLIGHT read zero", round));
    $display("stop_delete_race round %0d: first poll %0d, %0d polls, %0d entries fetched so far",
             round, first_poll, polls, fetched_at_zero);

    // the host stops ringing, firmware deletes the pair and creates it again
    review_stop_ringers();
    u_fw.queue_command(1, QOP_DELETE, 1'b0);
    u_drv.drop_sq(1);
    u_fw.queue_command(1, QOP_DELETE, 1'b1);
    u_drv.drop_cq(1);
    u_drv.create_io_queue(1, 64);
  end
  check(most_inflight != 0, "no stop found a command in flight");

  // the recreated queue works, and the other tenant finishes
  for (int i = 0; i < 8; i++) random_io(1, 16384);
  review_other_on = 1'b0;
  while (review_other_done == 0) @(posedge clk);
  end_idle(200000);
endtask

// TEST TABLE
initial begin
  wait (test_go);
  if (test_name == "shutdown_aer") begin
    test_known = 1'b1;
    test_shutdown_aer();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "cq_stall_isolation") begin
    test_known = 1'b1;
    test_cq_stall_isolation();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "single_queue_contract") begin
    test_known = 1'b1;
    test_single_queue_contract();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "single_queue_contract_144") begin
    test_known = 1'b1;
    test_single_queue_contract_144();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "write_fairness") begin
    test_known = 1'b1;
    test_write_fairness();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "stop_delete_race") begin
    test_known = 1'b1;
    test_stop_delete_race();
    test_done = 1'b1;
  end
end
