localparam logic [15:0] DEFECT_MBX_EVT_POP = 16'h020;
localparam logic [15:0] DEFECT_MBX_EVT_COUNT = 16'h024;
localparam logic [15:0] DEFECT_MBX_INTR_TICK = 16'h0B8;
localparam logic [15:0] DEFECT_MBX_SLOT_LIMITS = 16'h0C0;
localparam logic [14:0] STATUS_WRITE_FAULT = 15'h0280;  // SCT 2, Write Fault
localparam int DEFECT_FTL_GRANT_LIMIT = 7;
localparam int DEFECT_FIRST_BAD_QID = MAX_IO_QUEUES + 1;

// PORT MONITORS
bit defect_watch;
int defect_cq;  // CQ whose CQE AWs are recorded
int defect_vector;  // vector whose MSI-X AWs are recorded
longint unsigned defect_cqe_aw[$];
longint unsigned defect_msix_aw[$];
int defect_fetched[int];  // SQE entries fetched per SQ
longint unsigned defect_fetch_done[int];  // cycle the SQ reached defect_fetch_goal entries
int defect_fetch_goal;
int defect_fetch_order[$];  // SQ of every fetched entry, in fetch order
longint unsigned defect_fetch_ar[int][$];  // AR cycle of each fetch per SQ, in order
longint unsigned defect_fetch_trip[int][$];  // AR to last R beat of each returned fetch per SQ
int defect_fetch_sq_of_id[int][$];  // SQ of each outstanding fetch per ARID
longint unsigned defect_error_cpl[int];  // cycle an error completion of the tag was accepted
int defect_late_posts;
longint unsigned defect_last_post[int];
bit defect_post_waiting;  // a Write post was valid and not taken at the last edge

function automatic int defect_sq_of(longint unsigned addr);
  for (int q = 1; q <= MAX_IO_QUEUES; q++) begin
    if (u_drv.sq_on[q] && addr >= u_drv.sq_base[q] &&
        addr < u_drv.sq_base[q] + 64 * longint'(u_drv.sq_entries[q]))
      return q;
  end
  return -1;
endfunction

always @(posedge clk) begin
  if (defect_watch) begin
    int q;

    // CQE and MSI-X write addresses
    if (dma_host_awvalid && host_dma_awready) begin
      if (u_drv.cq_on[defect_cq] && dma_host_aw.addr >= u_drv.cq_base[defect_cq] &&
          dma_host_aw.addr < u_drv.cq_base[defect_cq] + 16 * longint'(u_drv.cq_entries[defect_cq]))
        defect_cqe_aw.push_back(cycle);
      if (dma_host_aw.addr == u_mem.MSIX_BASE + 16 * longint'(defect_vector))
        defect_msix_aw.push_back(cycle);
    end

    // SQE fetches
    if (dma_host_arvalid && host_dma_arready && dma_host_ar.id[7:6] == RD_SRC_FETCH) begin
      q = defect_sq_of(dma_host_ar.addr);
      if (q >= 0) begin
        for (int e = 0; e < (int'(dma_host_ar.len) + 1) / 2; e++) defect_fetch_order.push_back(q);
        defect_fetched[q] = (defect_fetched.exists(q) ? defect_fetched[q] : 0) +
            (int'(dma_host_ar.len) + 1) / 2;
        if (defect_fetched[q] >= defect_fetch_goal && !defect_fetch_done.exists(q))
          defect_fetch_done[q] = cycle;
        defect_fetch_ar[q].push_back(cycle);
        defect_fetch_sq_of_id[int'(dma_host_ar.id)].push_back(q);
      end
    end
    if (host_dma_rvalid && dma_host_rready && host_dma_r.last &&
        host_dma_r.id[7:6] == RD_SRC_FETCH && defect_fetch_sq_of_id.exists(int'(host_dma_r.id)) &&
        defect_fetch_sq_of_id[int'(host_dma_r.id)].size() != 0) begin
      q = defect_fetch_sq_of_id[int'(host_dma_r.id)].pop_front();
      defect_fetch_trip[q].push_back(cycle - defect_fetch_ar[q][defect_fetch_trip[q].size()]);
    end

    // Write posts against the error completions already accepted. A post held valid from the
    // cycle of the completion on may still be taken.
    if (ftl_nvme_cpl_valid && nvme_ftl_cpl_ready && ftl_nvme_cpl.status != 0)
      defect_error_cpl[int'(ftl_nvme_cpl.tag)] = cycle;
    if (nvme_ftl_wr_post_valid) begin
      if (!defect_post_waiting && defect_error_cpl.exists(int'(nvme_ftl_wr_post.tag)) &&
          cycle > defect_error_cpl[int'(nvme_ftl_wr_post.tag)]) begin
        defect_late_posts++;
        if (defect_late_posts <= 4)
          tb_error($sformatf(
                   "write post of tag %0d chunk %0d offered in cycle %0d, its error completion accepted in cycle %0d",
                   nvme_ftl_wr_post.tag,
                   nvme_ftl_wr_post.chunk,
                   cycle,
                   defect_error_cpl[int'(nvme_ftl_wr_post.tag)]
                   ));
      end
      if (ftl_nvme_wr_post_ready) defect_last_post[int'(nvme_ftl_wr_post.tag)] = cycle;
    end
    defect_post_waiting = nvme_ftl_wr_post_valid && !ftl_nvme_wr_post_ready;
    if (nvme_ftl_cmd_valid && ftl_nvme_cmd_ready) defect_error_cpl.delete(int'(nvme_ftl_cmd.tag));
  end
end

function automatic void defect_clear();
  defect_cqe_aw.delete();
  defect_msix_aw.delete();
  defect_fetched.delete();
  defect_fetch_done.delete();
  defect_fetch_order.delete();
  defect_fetch_ar.delete();
  defect_fetch_trip.delete();
  defect_fetch_sq_of_id.delete();
  defect_last_post.delete();
endfunction

function automatic int defect_messages_between(longint unsigned from, longint unsigned to);
  int count;
  count = 0;
  foreach (defect_msix_aw[i]) if (defect_msix_aw[i] >= from && defect_msix_aw[i] <= to) count++;
  return count;
endfunction

task automatic defect_wait_cqes(input int count, input int timeout, output bit ok);
  longint unsigned start;
  start = cycle;
  while (defect_cqe_aw.size() < count && cycle - start < longint'(timeout)) @(posedge clk);
  ok = defect_cqe_aw.size() >= count;
endtask

// Held Flush completions leave one at a time, each after the CQE of the one before.
task automatic defect_release_cpl(input int gap);
  bit ok;
  int landed;
  landed = defect_cqe_aw.size();
  u_ftl.cpl_pass = 1;
  defect_wait_cqes(landed + 1, 5000, ok);
  check(ok, "a released Flush completion gave no CQE");
  repeat (gap) @(posedge clk);
endtask

task automatic defect_hold_flushes(input int q, input int count);
  int cid;
  longint unsigned start;
  int held;
  held = u_ftl.cmds.size();
  for (int i = 0; i < count; i++)
    u_drv.submit(.sqid(q), .opcode(OPC_FLUSH), .nsid(NS_SMALL), .ring(1'b0), .cid(cid));
  u_drv.ring_sq(q);
  start = cycle;
  while (u_ftl.cmds.size() < held + count && cycle - start < 5000) @(posedge clk);
  check(u_ftl.cmds.size() == held + count, $sformatf(
        "the FTL holds %0d Flushes, expected %0d", u_ftl.cmds.size(), held + count));
endtask

// WRITE POSTS AFTER AN ERROR COMPLETION
// The host reads of chunk k are held until the later chunks have landed, so the posts after
// chunk k are ready to go when the FTL answers the post of chunk k with an error.
task automatic test_write_error_no_post();
  int cid;
  longint unsigned slba;
  longint unsigned start;
  bring_up();
  u_drv.create_io_queue(1, 64);
  u_mem.fixed_mode = 1'b1;
  u_mem.fixed_latency = 30;
  u_mem.b_lat_min = 2;
  u_mem.b_lat_max = 2;
  defect_watch = 1'b1;
  for (int chunk = 1; chunk <= 4; chunk++) begin
    for (int delay = 0; delay <= 2; delay++) begin
      slba = 64'(10000 + 1000 * (3 * chunk + delay));
      u_ftl.inject_post_error(slba, chunk, delay, STATUS_WRITE_FAULT);
      defect_clear();
      u_drv.submit(.sqid(1), .opcode(OPC_WRITE), .nsid(NS_SMALL), .slba(slba), .nlb(47),
                   .exp_status(STATUS_WRITE_FAULT), .ring(1'b0), .cid(cid));
      u_mem.add_hold(u_drv.cmd_page[longint'(u_drv.cmd_key(1, cid))*512+chunk], PAGE_BYTES);
      u_drv.ring_sq(1);
      start = cycle;
      while (u_mem.held_reads() < PAGE_BYTES / 512 && cycle - start < 5000) @(posedge clk);
      check(u_mem.held_reads() == PAGE_BYTES / 512, $sformatf(
            "chunk %0d delay %0d: %0d host reads of chunk %0d held", chunk, delay,
            u_mem.held_reads(), chunk));
      repeat (1000) @(posedge clk);
      u_mem.release_holds();
      end_idle(50000);
      foreach (defect_last_post[tag])
      $display(
          "write_error_no_post chunk %0d delay %0d: tag %0d error completion in cycle %0d, last post taken in cycle %0d",
          chunk,
          delay,
          tag,
          defect_error_cpl.exists(tag) ? defect_error_cpl[tag] : 0,
          defect_last_post[tag]
      );
    end
  end
  defect_watch = 1'b0;
  check(u_ftl.posts_after_cpl == 0, $sformatf(
        "the FTL took %0d Write posts for tags it had completed", u_ftl.posts_after_cpl));
  for (int i = 0; i < 6; i++) random_io(1, 32768, 1'b0);
  end_idle(100000);
endtask

// FRACTIONAL BYTE INCREMENTS
// Admission of the twelfth entry of each SQ is timed from its doorbell. Each command may wait for
// the byte time of the one before and for its charge, one parse delay after its admission. The
// SQE read shares the host read channel with Write data, so the parse delay of each command is
// its measured fetch round trip plus a margin for parse, charge and admission.
localparam int BYTE_HOST_LATENCY = 100;
localparam int BYTE_PARSE_MARGIN = 60;
localparam int BYTE_COMMANDS = 12;

task automatic test_byte_rate_fraction();
  int t_byte[4] = '{384, 896, 128, 576};
  int units[3] = '{1, 16, 239};
  int cid;
  int total_units;
  longint unsigned rung[4];
  longint unsigned budget;
  longint unsigned start;
  bit all_fetched;
  watchdog_limit = cycle + 600000;
  bring_up();
  u_mem.fixed_mode = 1'b1;
  u_mem.fixed_latency = BYTE_HOST_LATENCY;
  for (int g = 0; g < 4; g++) begin
    u_fw.set_group(g + 1, GP_T_PEAK, 32'h0);
    u_fw.set_group(g + 1, GP_TAU_PEAK, 32'h0);
    u_fw.set_group(g + 1, GP_T_SUST, 32'h0);
    u_fw.set_group(g + 1, GP_TAU_SUST, 32'h0);
    u_fw.set_group(g + 1, GP_T_BYTE, 32'(t_byte[g]));
    u_fw.set_group(g + 1, GP_TAU_BYTE, 32'h0);
    u_drv.create_io_queue(g + 1, 64, 2, g + 1);
  end

  total_units = 0;
  for (int i = 0; i < BYTE_COMMANDS; i++) total_units += units[(i/2)%3];
  for (int g = 0; g < 4; g++) begin
    for (int i = 0; i < BYTE_COMMANDS; i++)
      u_drv.submit(.sqid(g + 1), .opcode(i % 2 == 0 ? OPC_READ : OPC_WRITE), .nsid(NS_SMALL),
                   .slba(64'(100000 * (g + 1) + 256 * i)), .nlb(units[(i/2)%3] - 1), .ring(1'b0),
                   .cid(cid));
  end
  defect_clear();
  defect_fetch_goal = BYTE_COMMANDS;
  defect_watch = 1'b1;
  for (int g = 0; g < 4; g++) begin
    u_drv.ring_sq(g + 1);
    rung[g] = u_drv.last_write_cycle;
  end

  start = cycle;
  do begin
    @(posedge clk);
    all_fetched = defect_fetch_done.size() == 4;
  end while (!all_fetched && cycle - start < 20000);
  for (int g = 0; g < 4; g++) begin
    budget = longint'(BYTE_PARSE_MARGIN);
    for (int i = 0; i < BYTE_COMMANDS - 1; i++) begin
      budget += (longint'(units[(i/2)%3]) * longint'(t_byte[g]) + 255) / 256 +
          longint'(BYTE_PARSE_MARGIN);
      if (defect_fetch_trip.exists(g + 1) && i < defect_fetch_trip[g+1].size())
        budget += defect_fetch_trip[g+1][i];
      else budget += longint'(BYTE_HOST_LATENCY);
    end
    if (defect_fetch_done.exists(g + 1)) begin
      $display("byte_rate_fraction: group %0d T_b %0d/256, %0d units, %0d fetches, 12 entries fetched %0d cycles after the doorbell, bound %0d",
               g + 1, t_byte[g], total_units, defect_fetch_ar[g+1].size(),
               defect_fetch_done[g+1] - rung[g], budget);
      check(defect_fetch_done[g+1] - rung[g] <= budget, $sformatf(
            "group %0d with T_b %0d/256 took %0d cycles to admit %0d commands, bound %0d",
            g + 1,
            t_byte[g],
            defect_fetch_done[g+1] - rung[g],
            BYTE_COMMANDS,
            budget
            ));
    end else begin
      tb_error($sformatf(
               "group %0d with T_b %0d/256 admitted %0d of %0d commands in %0d cycles, bound %0d",
               g + 1,
               t_byte[g],
               defect_fetched.exists(g + 1) ? defect_fetched[g+1] : 0,
               BYTE_COMMANDS,
               cycle - rung[g],
               budget
               ));
    end
  end
  defect_watch = 1'b0;
  if (!all_fetched) return;
  end_idle(400000);
endtask

// COALESCING WITH AGGREGATION TIME 0
task automatic test_coalesce_time_zero();
  int cid;
  bit ok;
  bring_up();
  u_fw.config_write(DEFECT_MBX_INTR_TICK, 32'd100);
  u_fw.set_coalescing(1, 3, 0);
  u_drv.create_io_queue(1, 64);
  defect_clear();
  defect_cq = 1;
  defect_vector = 1;
  defect_watch = 1'b1;
  for (int i = 0; i < 2; i++) begin
    u_drv.submit(.sqid(1), .opcode(OPC_FLUSH), .nsid(NS_SMALL), .cid(cid));
    defect_wait_cqes(i + 1, 5000, ok);
    check(ok, $sformatf("no CQE for Flush %0d", i));
    repeat (500) @(posedge clk);
  end
  end_idle(20000);
  defect_watch = 1'b0;
  foreach (defect_cqe_aw[i]) begin
    int seen;
    seen = defect_messages_between(defect_cqe_aw[i], defect_cqe_aw[i] + 4);
    $display("coalesce_time_zero: CQE %0d AW in cycle %0d, %0d messages within 4 cycles", i,
             defect_cqe_aw[i], seen);
    check(seen == 1, $sformatf(
          "CQE %0d at threshold 3 time 0: %0d MSI-X messages within 4 cycles of its AW", i, seen));
  end
  check(defect_msix_aw.size() == 2, $sformatf(
        "%0d MSI-X messages on vector 1 for two CQEs", defect_msix_aw.size()));
endtask

// SLOT LIMIT LOWERED UNDER LOAD
task automatic defect_limit_round(input int queues, input int low_limit, input int round);
  int cid;
  int bytes;
  int wait_cycles;
  bit ok;
  longint unsigned lowered;
  u_fw.config_write(DEFECT_MBX_SLOT_LIMITS, 32'((DEFECT_FTL_GRANT_LIMIT << 8) | 16));
  for (int q = 1; q <= queues; q++) begin
    bytes = 40960 + 512 * int'($urandom % 41);
    u_drv.submit(.sqid(q), .opcode(OPC_WRITE), .nsid(NS_SMALL),
                 .slba(64'(200000 * q + 1000 * round)), .nlb(bytes / 512 - 1),
                 .prp1_offset(32'h100), .ring(1'b0), .cid(cid));
  end
  for (int q = 1; q <= queues; q++) u_drv.ring_sq(q);
  wait_cycles = 200 + int'($urandom % 1301);
  repeat (wait_cycles) @(posedge clk);
  u_fw.config_write(DEFECT_MBX_SLOT_LIMITS, 32'((DEFECT_FTL_GRANT_LIMIT << 8) | low_limit));
  lowered = cycle;
  u_drv.wait_idle(100000, ok);
  $display("write_limit_lowered: %0d Writes, limit 16 to %0d after %0d cycles, %s %0d cycles later",
           queues, low_limit, wait_cycles, ok ? "all complete" : "not complete", cycle - lowered);
  if (ok) end_idle(20000);
endtask

task automatic test_write_limit_lowered();
  bring_up();
  u_fw.set_slot_limit(1);
  for (int q = 1; q <= 6; q++) u_drv.create_io_queue(q, 64, 2, q);
  for (int round = 0; round < 2 && error_count == 0; round++) defect_limit_round(6, 2, round);
  for (int round = 2; round < 4 && error_count == 0; round++) defect_limit_round(5, 4, round);
  if (error_count != 0) return;
  u_fw.config_write(DEFECT_MBX_SLOT_LIMITS, 32'((DEFECT_FTL_GRANT_LIMIT << 8) | 16));
  for (int i = 0; i < 12; i++) random_io(1 + i % 6, 65536);
  end_idle(200000);
endtask

// COALESCED VECTOR UNMASKED WITH A PENDING MESSAGE
// The vector is masked while threshold + 1 CQEs set the PBA bit, and one more CQE arms the timer.
// The unmask comes at least unmask_after cycles after that CQE, and before its timer runs out.
task automatic defect_pend_and_arm(input int threshold, input int unmask_after,
                                   output longint unsigned unmasked);
  logic [31:0] pba;
  u_drv.mask_msix(1, 1'b1);
  defect_hold_flushes(1, threshold + 2);
  for (int i = 0; i < threshold + 2; i++) defect_release_cpl(i == threshold + 1 ? 0 : 20);
  u_drv.bar_read(BAR_MSIX_PBA, pba);
  check(pba[1], $sformatf("PBA %h without bit 1 after %0d CQEs on the masked vector", pba,
                          threshold + 2));
  while (cycle < defect_cqe_aw[$] + longint'(unmask_after)) @(posedge clk);
  unmasked = cycle;
  u_drv.mask_msix(1, 1'b0);
endtask

task automatic test_unmask_disarm();
  longint unsigned unmasked;
  longint unsigned cqe;
  int seen;
  int offsets[4] = '{0, 20, 40, 60};
  bring_up();
  u_drv.create_io_queue(1, 64);
  u_drv.bar_gap_max = 0;
  u_drv.bready_pct = 100;
  u_ftl.cpl_hold = 1'b1;
  defect_cq = 1;
  defect_vector = 1;

  // threshold 1, time 1 tick of 300 cycles, and no CQE after the unmask
  u_fw.config_write(DEFECT_MBX_INTR_TICK, 32'd300);
  u_fw.set_coalescing(1, 1, 1);
  for (int pass = 0; pass < 3; pass++) begin
    defect_clear();
    defect_watch = 1'b1;
    repeat (97 * pass) @(posedge clk);
    defect_pend_and_arm(1, 0, unmasked);
    repeat (1500) @(posedge clk);
    seen = defect_messages_between(unmasked, unmasked + 60);
    $display("unmask_disarm threshold 1 pass %0d: %0d messages within 60 cycles of the unmask, %0d in all",
             pass, seen, defect_messages_between(unmasked, cycle));
    check(seen == 1, $sformatf("pass %0d: %0d messages within 60 cycles of the unmask", pass, seen));
    check(defect_messages_between(unmasked, cycle) == seen, $sformatf(
          "pass %0d: %0d messages in the 1500 cycles after the unmask with no CQE since",
          pass,
          defect_messages_between(
              unmasked, cycle
          )
          ));
    defect_watch = 1'b0;
  end

  // threshold 3, time 3 ticks of 100 cycles, and one CQE after the unmask
  u_fw.config_write(DEFECT_MBX_INTR_TICK, 32'd100);
  u_fw.set_coalescing(1, 3, 3);
  foreach (offsets[i]) begin
    defect_clear();
    defect_watch = 1'b1;
    defect_hold_flushes(1, 1);
    defect_pend_and_arm(3, 130, unmasked);
    repeat (offsets[i]) @(posedge clk);
    defect_release_cpl(0);
    cqe = defect_cqe_aw[$];
    repeat (600) @(posedge clk);
    seen = defect_messages_between(unmasked, unmasked + 60);
    check(seen == 1, $sformatf(
          "CQE %0d cycles after the unmask: %0d messages within 60 cycles of the unmask",
          offsets[i],
          seen
          ));
    foreach (defect_msix_aw[m]) begin
      if (defect_msix_aw[m] <= unmasked + 60) continue;
      $display("unmask_disarm threshold 3: CQE %0d cycles after the unmask, message %0d cycles after its AW",
               offsets[i], longint'(defect_msix_aw[m]) - longint'(cqe));
      check(defect_msix_aw[m] >= cqe + 190 && defect_msix_aw[m] <= cqe + 400, $sformatf(
            "CQE %0d cycles after the unmask signalled %0d cycles after its AW, time 3 ticks of 100",
            offsets[i],
            longint'(defect_msix_aw[m]) - longint'(cqe)
            ));
    end
    check(defect_messages_between(unmasked + 61, cycle) == 1, $sformatf(
          "CQE %0d cycles after the unmask: %0d messages after the unmask message",
          offsets[i],
          defect_messages_between(
              unmasked + 61, cycle
          )
          ));
    defect_watch = 1'b0;
  end
  u_ftl.cpl_hold = 1'b0;
  end_idle(20000);
endtask

// INVALID DOORBELL EVENTS WITH THE EVENT FIFO FULL
// The doorbell source may stall BAR0 while the FIFO is full, so the host writes run beside the pops.
task automatic test_invalid_doorbell_events();
  logic [31:0] value;
  logic [8:0] expected;
  logic [3:0] seen_kind[$];
  logic [8:0] seen_data[$];
  int written;
  int answered;
  bit host_done;
  longint unsigned start;
  longint unsigned moved;
  bring_up();
  u_drv.create_io_queue(1, 16);
  repeat (500) @(posedge clk);
  u_fw.auto_on = 1'b0;
  while (u_fw.main_busy || u_fw.mbx_busy) @(posedge clk);
  u_fw.mbx_read(DEFECT_MBX_EVT_COUNT, value);
  check(value == 0, $sformatf("EVT_COUNT %0d before the doorbells", value));

  written   = 0;
  host_done = 1'b0;
  fork
    begin
      for (int i = 0; i < 45; i++) begin
        u_drv.bar_write(BAR_DOORBELL + 16'(8 * (DEFECT_FIRST_BAD_QID + i) + 4 * (i % 2)), 32'd1);
        written++;
      end
      host_done = 1'b1;
    end
  join_none

  // firmware pops nothing until the host is done or has made no progress for 2,000 cycles
  answered = 0;
  moved = cycle;
  while (!host_done && cycle - moved < 2000) begin
    @(posedge clk);
    if (written != answered) begin
      answered = written;
      moved = cycle;
    end
  end
  $display("invalid_doorbell_events: %0d doorbell writes answered before the first pop", written);

  start = cycle;
  forever begin
    u_fw.mbx_read(DEFECT_MBX_EVT_POP, value);
    if (!value[31] && host_done) begin
      repeat (100) @(posedge clk);
      u_fw.mbx_read(DEFECT_MBX_EVT_POP, value);
      if (!value[31]) break;
    end
    if (value[31]) begin
      seen_kind.push_back(value[27:24]);
      seen_data.push_back(value[8:0]);
    end
    if (cycle - start > 50000) break;
  end
  check(host_done, $sformatf("only %0d of 45 doorbell writes answered", written));
  check(seen_kind.size() == 45, $sformatf(
        "%0d events popped for 45 invalid doorbells", seen_kind.size()));
  foreach (seen_kind[i]) begin
    expected = {1'(i % 2), 8'(DEFECT_FIRST_BAD_QID + i)};
    if (seen_kind[i] != 4'(EVT_DB_REGISTER) || seen_data[i] != expected) begin
      tb_error($sformatf("event %0d is kind %0d data %h, expected kind %0d data %h", i,
                         seen_kind[i], seen_data[i], EVT_DB_REGISTER, expected));
      break;
    end
  end
  u_fw.auto_on = 1'b1;
  for (int i = 0; i < 4; i++) io(1, OPC_READ, 4096, 0, NS_SMALL, 64'(i * 8));
  end_idle(20000);
endtask

// NINE URGENT CREATES
// The ninth urgent CREATE makes SQ 9 high priority. It shares CQ 2 with urgent SQ 2, and while the
// CQ frees one entry at a time every waiting SQ 2 entry must be admitted ahead of SQ 9.
localparam int NINTH_SQ = MAX_URGENT_QUEUES + 1;
localparam int NINTH_FILL_SQ = NINTH_SQ + 1;
localparam int NINTH_SHARED_TAGS = MAX_CMD_TAGS - 8 * (1 + MAX_URGENT_QUEUES);

task automatic test_urgent_ninth();
  int cid;
  int first_ninth;
  int last_urgent;
  int ninth_done;
  longint unsigned start;
  bit ok;
  bring_up(1'b1);
  u_drv.create_io_queue(.qid(1), .entries(16), .prio(int'(PRIO_URGENT)));
  u_drv.create_io_queue(.qid(2), .entries(16), .prio(int'(PRIO_URGENT)), .cq_size(4));
  for (int q = 3; q <= MAX_URGENT_QUEUES; q++)
    u_drv.create_io_queue(.qid(q), .entries(16), .prio(int'(PRIO_URGENT)));
  u_drv.create_io_queue(.qid(NINTH_SQ), .entries(16), .prio(int'(PRIO_URGENT)), .cqid(2));

  // priority against an urgent SQ on the same CQ
  u_drv.cq_mode[2] = u_drv.CQ_HOLD;
  for (int i = 0; i < 6; i++)
    u_drv.submit(.sqid(NINTH_SQ), .opcode(OPC_FLUSH), .nsid(NS_SMALL), .ring(1'b0), .cid(cid));
  u_drv.ring_sq(NINTH_SQ);
  start = cycle;
  while (u_drv.cq_shadow_tail[2] != 3 && cycle - start < 5000) @(posedge clk);
  check(u_drv.cq_shadow_tail[2] == 3, $sformatf(
        "CQ 2 of 4 entries holds %0d CQEs", u_drv.cq_shadow_tail[2]));
  for (int i = 0; i < 6; i++)
    u_drv.submit(.sqid(2), .opcode(OPC_FLUSH), .nsid(NS_SMALL), .ring(1'b0), .cid(cid));
  u_drv.ring_sq(2);
  repeat (500) @(posedge clk);
  defect_clear();
  defect_fetch_goal = 1000;
  defect_watch = 1'b1;
  u_drv.cq_delay[2] = 200;
  u_drv.cq_mode[2] = u_drv.CQ_ONE;
  start = cycle;
  while ((u_drv.outstanding_on(2) != 0 || u_drv.outstanding_on(NINTH_SQ) != 0) &&
         cycle - start < 20000)
    @(posedge clk);
  defect_watch = 1'b0;
  u_drv.cq_mode[2] = u_drv.CQ_BATCH;
  first_ninth = -1;
  last_urgent = -1;
  foreach (defect_fetch_order[i]) begin
    if (defect_fetch_order[i] == NINTH_SQ && first_ninth < 0) first_ninth = i;
    if (defect_fetch_order[i] == 2) last_urgent = i;
  end
  $display("urgent_ninth: %0d entries fetched as CQ 2 freed, last of SQ 2 at %0d, first of SQ %0d at %0d",
           defect_fetch_order.size(), last_urgent, NINTH_SQ, first_ninth);
  check(defect_fetch_order.size() == 9 && last_urgent >= 0 && first_ninth > last_urgent, $sformatf(
        "SQ %0d entry fetched at position %0d, ahead of the last urgent SQ 2 entry at %0d of %0d",
        NINTH_SQ,
        first_ninth,
        last_urgent,
        defect_fetch_order.size()
        ));

  // own tags: the shared tags are those left by the admin SQ and eight urgent SQs
  u_ftl.cpl_hold = 1'b1;
  u_drv.create_io_queue(.qid(NINTH_FILL_SQ), .entries(2048), .cq_size(2048));
  for (int i = 0; i < NINTH_SHARED_TAGS + 8; i++)
    u_drv.submit(.sqid(NINTH_FILL_SQ), .opcode(OPC_FLUSH), .nsid(NS_SMALL), .ring(1'b0), .cid(cid));
  u_drv.ring_sq(NINTH_FILL_SQ);
  closure_wait_steady(3000, 200000);
  check(u_ftl.cmds.size() == NINTH_SHARED_TAGS, $sformatf(
        "SQ %0d got %0d shared tags, expected %0d", NINTH_FILL_SQ, u_ftl.cmds.size(),
        NINTH_SHARED_TAGS));
  defect_clear();
  defect_fetch_goal = 1;
  defect_watch = 1'b1;
  ninth_done = u_drv.sq_done[NINTH_SQ];
  u_drv.submit(.sqid(NINTH_SQ), .opcode(OPC_FLUSH), .nsid(NS_SMALL), .cid(cid));
  repeat (2000) @(posedge clk);
  check(!defect_fetch_done.exists(NINTH_SQ), $sformatf(
        "SQ %0d was fetched with every shared tag in use", NINTH_SQ));
  u_drv.submit(.sqid(1), .opcode(OPC_FLUSH), .nsid(NS_SMALL), .cid(cid));
  start = cycle;
  while (u_ftl.cmds.size() == NINTH_SHARED_TAGS && cycle - start < 2000) @(posedge clk);
  check(u_ftl.cmds.size() == NINTH_SHARED_TAGS + 1,
        "urgent SQ 1 was not admitted on its own tags with every shared tag in use");
  defect_watch = 1'b0;

  u_ftl.cpl_hold = 1'b0;
  end_idle(300000);
  check(u_drv.sq_done[NINTH_SQ] == ninth_done + 1, $sformatf(
        "the Flush on SQ %0d did not complete", NINTH_SQ));
  u_drv.disable_ctrl(1'b1, 100000, ok);
  check(ok, "controller reset at the end did not finish");
endtask

// TEST TABLE
initial begin
  wait (test_go);
  if (test_name == "write_error_no_post") begin
    test_known = 1'b1;
    test_write_error_no_post();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "byte_rate_fraction") begin
    test_known = 1'b1;
    test_byte_rate_fraction();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "coalesce_time_zero") begin
    test_known = 1'b1;
    test_coalesce_time_zero();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "write_limit_lowered") begin
    test_known = 1'b1;
    test_write_limit_lowered();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "unmask_disarm") begin
    test_known = 1'b1;
    test_unmask_disarm();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "invalid_doorbell_events") begin
    test_known = 1'b1;
    test_invalid_doorbell_events();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "urgent_ninth") begin
    test_known = 1'b1;
    test_urgent_ninth();
    test_done = 1'b1;
  end
end
