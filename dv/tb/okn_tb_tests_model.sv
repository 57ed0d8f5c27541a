// Top-level tests of the cases found by the protocol models.

// MONITORS
bit model_watch_on;
bit model_sq_watch[int];
int model_fetch_next[int];  // entry the next fetch read of an SQ must start at
int model_fetched[int];  // entries fetched per SQ since it was watched
int model_fetch_reads[int];
int model_cq_room[int];  // CQ size, for CQs whose room is checked
longint unsigned model_cq_freed[int];  // entries released by head doorbells
longint unsigned model_cq_fetched[int];  // entries fetched for SQs of the CQ
int model_cq_head_seen[int];
int model_cq_tail_seen[int];
int model_cqes[int];  // CQEs landed per CQ
logic [14:0] model_cqe_status[int];  // by sqid and cid
int model_cqe_sqhd[int];
longint unsigned model_cpl_cycles[$];  // FTL completion handshakes
longint unsigned model_db_cycles[$];  // W handshakes of a doorbell burst
int model_bar_responses;
longint unsigned model_post_slba;  // Write whose chunk posts are recorded
bit model_post_error[int];  // error flag per chunk of that Write

function automatic int model_key(int sqid, int cid);
  return (sqid << 16) | cid;
endfunction

function automatic void model_watch_sq(int q);
  model_sq_watch[q] = 1'b1;
  model_fetch_next[q] = 0;
  model_fetched[q] = 0;
  model_fetch_reads[q] = 0;
endfunction

function automatic void model_watch_cq(int q, bit room);
  model_cq_head_seen[q] = 0;
  model_cq_tail_seen[q] = 0;
  model_cqes[q] = 0;
  if (room) begin
    model_cq_room[q] = u_drv.cq_entries[q];
    model_cq_freed[q] = 0;
    model_cq_fetched[q] = 0;
  end else if (model_cq_room.exists(q)) begin
    model_cq_room.delete(q);
  end
endfunction

// A fetch read starts where the last one of its SQ ended and covers only rung entries.
function automatic void model_fetch_seen(axi_ax_t ar);
  int q;
  int start;
  int count;
  int rung;
  int entries;
  int cq;
  q = -1;
  for (int s = 0; s <= MAX_IO_QUEUES; s++) begin
    if (u_drv.sq_on[s] && ar.addr >= u_drv.sq_base[s] &&
        ar.addr < u_drv.sq_base[s] + 64 * longint'(u_drv.sq_entries[s]))
      q = s;
  end
  if (q < 0 || !model_sq_watch.exists(q)) return;
  entries = u_drv.sq_entries[q];
  start = int'((ar.addr - u_drv.sq_base[q]) >> 6);
  count = (int'(ar.len) + 1) / 2;
  rung = (u_ref.sq_tail[q] - start + entries) % entries;
  if (start != model_fetch_next[q])
    tb_error($sformatf(
             "SQ %0d fetch read starts at entry %0d, expected %0d", q, start, model_fetch_next[q]));
  if (count > rung)
    tb_error($sformatf(
             "SQ %0d fetch read of %0d entries from %0d passes the tail %0d",
             q,
             count,
             start,
             u_ref.sq_tail[q]
             ));
  model_fetch_next[q] = (start + count) % entries;
  model_fetched[q] += count;
  model_fetch_reads[q]++;
  cq = u_drv.sq_cq[q];
  if (model_cq_room.exists(cq)) begin
    model_cq_fetched[cq] += longint'(count);
    if (model_cq_fetched[cq] - model_cq_freed[cq] > longint'(model_cq_room[cq] - 1))
      tb_error($sformatf(
               "CQ %0d of %0d entries: %0d entries fetched for its SQs, %0d released by the host",
               cq,
               model_cq_room[cq],
               model_cq_fetched[cq],
               model_cq_freed[cq]
               ));
  end
endfunction

function automatic void model_cqes_seen(int q);
  nvme_cqe_t cqe;
  int key;
  while (model_cq_tail_seen[q] != u_drv.cq_shadow_tail[q]) begin
    cqe = nvme_cqe_t'(u_mem.read_cqe(u_drv.cq_base[q] + 16 * longint'(model_cq_tail_seen[q])));
    key = model_key(int'(cqe.sqid), int'(cqe.cid));
    model_cqe_status[key] = cqe.status;
    model_cqe_sqhd[key] = int'(cqe.sqhd);
    model_cqes[q]++;
    model_cq_tail_seen[q] = (model_cq_tail_seen[q] + 1) % u_drv.cq_entries[q];
  end
endfunction

always @(posedge clk) begin
  if (model_watch_on && rst_n) begin
    foreach (model_cq_room[q]) begin
      if (u_drv.cq_head_db[q] != model_cq_head_seen[q]) begin
        model_cq_freed[q] += longint'((u_drv.cq_head_db[q] - model_cq_head_seen[q] +
                                       model_cq_room[q]) % model_cq_room[q]);
        model_cq_head_seen[q] = u_drv.cq_head_db[q];
      end
    end
    foreach (model_cq_tail_seen[q]) if (u_drv.cq_on[q]) model_cqes_seen(q);
    if (dma_host_arvalid && host_dma_arready && dma_host_ar.id[7:6] == RD_SRC_FETCH)
      model_fetch_seen(dma_host_ar);
    if (ftl_nvme_cpl_valid && nvme_ftl_cpl_ready) model_cpl_cycles.push_back(cycle);
    if (bar_host_bvalid && host_bar_bready) model_bar_responses++;
    if (nvme_ftl_wr_post_valid && ftl_nvme_wr_post_ready && u_ftl.cmds.exists(
            int'(nvme_ftl_wr_post.tag)
        )) begin
      if (u_ftl.cmds[int'(nvme_ftl_wr_post.tag)].cmd.slba == model_post_slba)
        model_post_error[int'(nvme_ftl_wr_post.chunk)] = nvme_ftl_wr_post.error;
    end
  end
end

// BAR0 WRITES BACK TO BACK
// Each write waits gaps[i] cycles after the one before, so a gap of 0 puts two
// doorbells in consecutive cycles. The driver's own writes are locked out meanwhile.
// Each valid is written once per time step. With two nonblocking writes from this
// task in one step, the simulator kept the first and the next write never started.
task automatic model_bar_burst(input logic [15:0] addrs[$], input logic [31:0] values[$],
                               input int gaps[$]);
  bit aw_open;
  bit w_open;
  bit next_now;
  int responses;
  while (u_drv.bar_busy) @(posedge clk);
  u_drv.bar_busy = 1'b1;
  responses = model_bar_responses;
  model_db_cycles.delete();
  u_drv.host_bar_bready <= 1'b1;
  foreach (addrs[i]) begin
    repeat (gaps[i]) @(posedge clk);
    u_drv.host_bar_aw <= '{addr: addrs[i], prot: 3'b000};
    u_drv.host_bar_w <= '{data: values[i], strb: 4'hF};
    u_drv.host_bar_awvalid <= 1'b1;
    u_drv.host_bar_wvalid <= 1'b1;
    aw_open  = 1'b1;
    w_open   = 1'b1;
    next_now = i + 1 < addrs.size() && gaps[i+1] == 0;
    while (aw_open || w_open) begin
      @(posedge clk);
      if (aw_open && u_drv.host_bar_awvalid && bar_host_awready) aw_open = 1'b0;
      if (w_open && u_drv.host_bar_wvalid && bar_host_wready) begin
        w_open = 1'b0;
        u_drv.on_bar_write_accepted(addrs[i], values[i]);
        model_db_cycles.push_back(cycle);
      end
      if (aw_open || w_open || !next_now) begin
        u_drv.host_bar_awvalid <= aw_open;
        u_drv.host_bar_wvalid  <= w_open;
      end
    end
  end
  for (int i = 0; i < 200 && model_bar_responses - responses < addrs.size(); i++) @(posedge clk);
  check(model_bar_responses - responses == addrs.size(), $sformatf(
        "%0d BAR0 write responses for %0d writes", model_bar_responses - responses, addrs.size()));
  u_drv.host_bar_bready <= 1'b0;
  u_drv.bar_busy = 1'b0;
endtask

// SQ tail doorbells of queue q, one per value, with the given gaps.
task automatic model_ring(input int q, input int values[$], input int gaps[$]);
  logic [15:0] addrs[$];
  logic [31:0] data [$];
  foreach (values[i]) begin
    addrs.push_back(BAR_DOORBELL + 16'(8 * q));
    data.push_back(32'(values[i]));
  end
  model_bar_burst(addrs, data, gaps);
  for (int i = 1; i < model_db_cycles.size(); i++) begin
    if (gaps[i] == 0)
      check(model_db_cycles[i] == model_db_cycles[i-1] + 1, $sformatf(
            "doorbells %0d and %0d accepted in cycles %0d and %0d, not consecutive",
            i - 1,
            i,
            model_db_cycles[i-1],
            model_db_cycles[i]
            ));
  end
endtask

task automatic model_flushes(input int q, input int count, output int cids[$]);
  int cid;
  cids.delete();
  for (int i = 0; i < count; i++) begin
    u_drv.submit(.sqid(q), .opcode(OPC_FLUSH), .nsid(NS_SMALL), .ring(1'b0), .cid(cid));
    cids.push_back(cid);
  end
endtask

// ADMISSION OF SINGLE ENTRIES
task automatic test_admit_single_entry();
  int gaps[8] = '{20, 0, 1, 2, 3, 4, 5, 6};
  int cid;
  int tail;
  int fetched;
  int reads;
  int done;
  int values[$];
  int burst_gaps[$];
  bring_up();
  u_drv.create_io_queue(1, 8);
  model_watch_sq(1);
  model_watch_cq(1, 1'b1);
  model_watch_on = 1'b1;

  foreach (gaps[r]) begin
    fetched = model_fetched[1];
    reads = model_fetch_reads[1];
    done = u_drv.sq_done[1];
    tail = u_drv.sq_tail[1];

    // one entry, then the bus stays idle
    u_drv.submit(.sqid(1), .opcode(OPC_READ), .nsid(NS_SMALL), .slba(64'(r * 64)), .nlb(7),
                 .ring(1'b0), .cid(cid));
    values = '{(tail + 1) % 8};
    burst_gaps = '{0};
    model_ring(1, values, burst_gaps);
    repeat (gaps[r]) @(posedge clk);
    if (gaps[r] >= 20)
      check(model_fetch_reads[1] == reads + 1 && model_fetched[1] == fetched + 1, $sformatf(
            "%0d fetch reads of %0d entries after one doorbell of one entry",
            model_fetch_reads[1] - reads,
            model_fetched[1] - fetched
            ));

    // four more, one doorbell each in consecutive cycles
    for (int i = 0; i < 4; i++) begin
      u_drv.submit(.sqid(1), .opcode(OPC_READ), .nsid(NS_SMALL), .slba(64'(r * 64 + 8 + i * 8)),
                   .nlb(7), .ring(1'b0), .cid(cid));
    end
    values = '{(tail + 2) % 8, (tail + 3) % 8, (tail + 4) % 8, (tail + 5) % 8};
    burst_gaps = '{0, 0, 0, 0};
    model_ring(1, values, burst_gaps);
    end_idle(50000);
    check(model_fetched[1] == fetched + 5, $sformatf(
          "round %0d: %0d entries fetched for 5 rung", r, model_fetched[1] - fetched));
    check(u_drv.sq_done[1] == done + 5, $sformatf(
          "round %0d: %0d commands completed for 5 rung", r, u_drv.sq_done[1] - done));
  end
endtask

// CQ ROOM
task automatic test_cq_room_consecutive_doorbells();
  int cids[$];
  int tail;
  int fetched;
  int landed;
  int values[$];
  int burst_gaps[$];
  bring_up();
  u_ftl.lat_min   = 0;
  u_ftl.lat_max   = 0;
  u_ftl.flush_lat = 0;
  u_drv.create_io_queue(.qid(1), .entries(8), .cq_size(3));
  model_watch_sq(1);
  model_watch_cq(1, 1'b1);
  model_watch_on = 1'b1;

  for (int gap = 0; gap < 10; gap++) begin
    u_drv.cq_mode[1] = u_drv.CQ_HOLD;
    fetched = model_fetched[1];
    landed = model_cqes[1];
    tail = u_drv.sq_tail[1];
    model_flushes(1, 3, cids);

    // one entry, then two more in consecutive cycles
    values = '{(tail + 1) % 8, (tail + 2) % 8, (tail + 3) % 8};
    burst_gaps = '{0, gap, 0};
    model_ring(1, values, burst_gaps);
    repeat (400) @(posedge clk);
    check(model_fetched[1] - fetched == 2, $sformatf(
          "gap %0d: %0d entries fetched with the CQ head held, CQ room is 2",
          gap,
          model_fetched[1] - fetched
          ));
    check(model_cqes[1] - landed == 2, $sformatf(
          "gap %0d: %0d CQEs landed with the CQ head held", gap, model_cqes[1] - landed));

    // the third is admitted once the host rings the head
    u_drv.cq_mode[1]  = (gap % 2 == 0) ? u_drv.CQ_BATCH : u_drv.CQ_ONE;
    u_drv.cq_delay[1] = 30;
    end_idle(20000);
    check(model_fetched[1] - fetched == 3, $sformatf(
          "gap %0d: %0d entries fetched for 3 rung", gap, model_fetched[1] - fetched));
  end
endtask

task automatic test_cq_room_shared_cq();
  int order_gaps[6] = '{0, 1, 2, 3, 5, 8};
  int cids[$];
  int tail1;
  int tail2;
  int fetched;
  int landed;
  logic [15:0] addrs[$];
  logic [31:0] data[$];
  int burst_gaps[$];
  bring_up();
  u_ftl.lat_min   = 0;
  u_ftl.lat_max   = 0;
  u_ftl.flush_lat = 0;
  u_drv.create_io_queue(.qid(1), .entries(8), .cq_size(3));
  u_drv.create_io_queue(.qid(2), .entries(8), .cqid(1));
  model_watch_sq(1);
  model_watch_sq(2);
  model_watch_cq(1, 1'b1);
  model_watch_on = 1'b1;

  // BAR0 takes one write per cycle, so consecutive cycles are the closest the two tails get
  for (int round = 0; round < 2 * $size(order_gaps); round++) begin
    u_drv.cq_mode[1] = u_drv.CQ_HOLD;
    fetched = model_fetched[1] + model_fetched[2];
    landed = model_cqes[1];
    tail1 = u_drv.sq_tail[1];
    tail2 = u_drv.sq_tail[2];
    model_flushes(1, 2, cids);
    model_flushes(2, 2, cids);
    addrs.delete();
    data.delete();
    if (round % 2 == 0) begin
      addrs = '{BAR_DOORBELL + 16'd8, BAR_DOORBELL + 16'd16};
      data  = '{32'((tail1 + 2) % 8), 32'((tail2 + 2) % 8)};
    end else begin
      addrs = '{BAR_DOORBELL + 16'd16, BAR_DOORBELL + 16'd8};
      data  = '{32'((tail2 + 2) % 8), 32'((tail1 + 2) % 8)};
    end
    burst_gaps = '{0, order_gaps[round/2]};
    model_bar_burst(addrs, data, burst_gaps);
    if (order_gaps[round/2] == 0)
      check(model_db_cycles.size() == 2 && model_db_cycles[1] == model_db_cycles[0] + 1,
            "the two tail doorbells were not accepted in consecutive cycles");
    repeat (400) @(posedge clk);
    check(model_fetched[1] + model_fetched[2] - fetched == 2, $sformatf(
          "round %0d: %0d entries fetched with the shared CQ head held, CQ room is 2",
          round,
          model_fetched[1] + model_fetched[2] - fetched
          ));
    check(model_cqes[1] - landed == 2, $sformatf(
          "round %0d: %0d CQEs landed with the CQ head held", round, model_cqes[1] - landed));

    // the host consumes one entry at a time
    u_drv.cq_mode[1]  = u_drv.CQ_ONE;
    u_drv.cq_delay[1] = 40;
    end_idle(20000);
    check(model_fetched[1] + model_fetched[2] - fetched == 4, $sformatf(
          "round %0d: %0d entries fetched for 4 rung",
          round,
          model_fetched[1] + model_fetched[2] - fetched
          ));
    check(model_cqes[1] - landed == 4, $sformatf(
          "round %0d: %0d CQEs for 4 commands", round, model_cqes[1] - landed));
  end
endtask

// COMPLETIONS IN CONSECUTIVE CYCLES
// count Flushes complete in the FTL in consecutive cycles, and their CQEs must
// take the next count slots of the CQ with the right phase.
task automatic model_cqe_round(input int q, input int count);
  int cids[$];
  int taken;
  int slot;
  bit phase;
  bit seen[int];
  bit mine;
  nvme_cqe_t cqe;
  u_drv.cq_mode[q] = u_drv.CQ_HOLD;
  u_ftl.cpl_hold = 1'b1;
  taken = u_ftl.cmds_taken;
  slot = u_drv.cq_shadow_tail[q];
  phase = u_drv.cq_shadow_phase[q];
  model_flushes(q, count, cids);
  u_drv.ring_sq(q);
  for (int i = 0; i < 5000 && u_ftl.cmds_taken < taken + count; i++) @(posedge clk);
  check(u_ftl.cmds_taken == taken + count, $sformatf(
        "FTL took %0d of %0d Flushes", u_ftl.cmds_taken - taken, count));
  repeat (100) @(posedge clk);

  model_cpl_cycles.delete();
  u_ftl.cpl_hold = 1'b0;
  for (int i = 0; i < 200 && model_cpl_cycles.size() < count; i++) @(posedge clk);
  check(model_cpl_cycles.size() == count, $sformatf(
        "%0d FTL completions taken, expected %0d", model_cpl_cycles.size(), count));
  for (int i = 1; i < model_cpl_cycles.size(); i++)
    check(model_cpl_cycles[i] == model_cpl_cycles[i-1] + 1, $sformatf(
          "FTL completions taken in cycles %0d and %0d, not consecutive",
          model_cpl_cycles[i-1],
          model_cpl_cycles[i]
          ));
  repeat (200) @(posedge clk);

  for (int i = 0; i < count; i++) begin
    cqe = nvme_cqe_t'(u_mem.read_cqe(u_drv.cq_base[q] + 16 * longint'(slot)));
    check(cqe.phase == phase && int'(cqe.sqid) == q, $sformatf(
          "CQ %0d slot %0d holds sqid %0d phase %0d, expected sqid %0d phase %0d",
          q,
          slot,
          cqe.sqid,
          cqe.phase,
          q,
          phase
          ));
    mine = 1'b0;
    foreach (cids[k]) if (cids[k] == int'(cqe.cid)) mine = 1'b1;
    check(!seen.exists(int'(cqe.cid)) && mine, $sformatf(
          "CQ %0d slot %0d holds cid %0d, a duplicate or not one of this round", q, slot, cqe.cid));
    seen[int'(cqe.cid)] = 1'b1;
    slot = (slot + 1) % u_drv.cq_entries[q];
    if (slot == 0) phase = ~phase;
  end
  check(u_drv.cq_shadow_tail[q] == slot, $sformatf(
        "CQ %0d tail at slot %0d after the round, expected %0d", q, u_drv.cq_shadow_tail[q], slot));

  u_drv.cq_mode[q] = u_drv.CQ_BATCH;
  end_idle(20000);
endtask

task automatic test_cqe_back_to_back();
  bring_up();
  u_ftl.flush_lat = 2;
  u_drv.create_io_queue(.qid(1), .entries(8), .cq_size(3));
  u_drv.create_io_queue(.qid(2), .entries(8), .cq_size(4));
  model_watch_cq(1, 1'b1);
  model_watch_cq(2, 1'b1);
  model_watch_on = 1'b1;

  // A CQ of three has room for two commands, so pairs are the most that can meet there.
  // Three at once need a CQ of four.
  for (int round = 0; round < 6; round++) model_cqe_round(1, 2);
  for (int round = 0; round < 4; round++) model_cqe_round(2, 3);
  check(model_cqes[1] == 12 && model_cqes[2] == 12, $sformatf(
        "%0d and %0d CQEs on CQs 1 and 2, expected 12 each", model_cqes[1], model_cqes[2]));
endtask

// CONTROLLER RESET WITH ADMITTED ENTRIES NOT FETCHED
task automatic test_reset_admitted_unfetched();
  bit ok;
  bit found;
  bit disabled;
  int taken;
  int cids[$];
  int level;
  int steady;
  int cid;
  logic [31:0] value;
  logic [31:0] csts;
  bring_up();
  u_drv.create_io_queue(1, 16);
  u_drv.create_io_queue(2, 16);
  model_watch_sq(1);
  model_watch_sq(2);
  model_watch_on = 1'b1;
  u_mem.add_hold(u_drv.sq_base[1], 16 * 64);
  u_mem.add_hold(u_drv.sq_base[2], 16 * 64);
  taken = u_ftl.cmds_taken;

  // SQ 1: a fetch read held back, and one entry admitted behind it
  io(1, OPC_READ, 4096, 0, NS_SMALL, 64'd100);
  for (int i = 0; i < 2000 && model_fetch_reads[1] == 0; i++) @(posedge clk);
  check(model_fetch_reads[1] == 1, "no fetch read for SQ 1");
  io(1, OPC_READ, 4096, 0, NS_SMALL, 64'd200);

  // SQ 2: a fetch read held back
  io(2, OPC_READ, 4096, 0, NS_SMALL, 64'd300);
  for (int i = 0; i < 2000 && model_fetch_reads[2] == 0; i++) @(posedge clk);
  check(model_fetch_reads[2] == 1, "no fetch read for SQ 2");
  repeat (100) @(posedge clk);
  check(model_fetch_reads[1] == 1, "SQ 1 fetched again while its first fetch was outstanding");
  u_fw.config_write(16'h050, 32'd1);
  u_fw.config_read(16'h068, value);
  check(value == 32'd2, $sformatf("Q_INFLIGHT of SQ 1 reads %0d, expected 2", value));
  check(u_mem.held_reads() == 2, $sformatf("%0d fetch reads held, expected 2", u_mem.held_reads()));

  // CC.EN cleared; the held reads return only once the drain has started
  disabled = 1'b0;
  fork
    begin
      u_drv.disable_ctrl(1'b0, 100000, ok);
      disabled = 1'b1;
    end
    begin
      wait_for_event(EVT_CTRL_RESET, 24'h0, 24'h0, 5000, found);
      check(found, "no controller reset event");
      repeat (300) @(posedge clk);
      check(!disabled, "CSTS.RDY cleared while two fetch reads were outstanding");
      check(u_mem.held_reads() == 2, $sformatf(
            "%0d fetch reads held when released, expected 2", u_mem.held_reads()));
      u_mem.release_holds();
    end
  join
  check(ok, "CSTS.RDY did not clear");
  check(u_drv.reset_reads_left == 0 && u_drv.reset_writes_left == 0, $sformatf(
        "CSTS.RDY cleared with %0d reads and %0d writes outstanding",
        u_drv.reset_reads_left,
        u_drv.reset_writes_left
        ));
  check(u_ftl.cmds_taken == taken, $sformatf(
        "FTL took %0d commands from discarded or unfetched entries", u_ftl.cmds_taken - taken));
  check(u_drv.sq_done[1] == 0 && u_drv.sq_done[2] == 0, "an entry completed across the reset");
  read_csts(csts);
  check(csts[1:0] == 2'b00, $sformatf("CSTS %h after the controller reset", csts));

  // enable again without rewriting AQA, ASQ and ACQ
  u_drv.enable(32, 1'b0, 1'b0, 0, ok);
  check(ok, "CSTS.RDY did not set after the second CC.EN");

  // the recreated CQ 1 takes its full room
  u_drv.create_io_queue(.qid(1), .entries(16), .cq_size(8));
  model_watch_sq(1);
  model_watch_cq(1, 1'b1);
  u_drv.cq_mode[1] = u_drv.CQ_HOLD;
  model_flushes(1, 10, cids);
  u_drv.ring_sq(1);
  repeat (3000) @(posedge clk);
  check(model_fetched[1] == 7 && model_cqes[1] == 7, $sformatf(
        "CQ of 8 held: %0d entries fetched and %0d CQEs, expected 7 each",
        model_fetched[1],
        model_cqes[1]
        ));
  u_drv.cq_mode[1] = u_drv.CQ_BATCH;
  end_idle(50000);
  check(model_fetched[1] == 10, $sformatf("%0d entries of SQ 1 fetched for 10", model_fetched[1]));

  // the recreated SQ 2 takes every command tag not held back for the admin SQ
  u_ftl.cpl_hold = 1'b1;
  u_drv.create_io_queue(.qid(2), .entries(2048), .cq_size(2048));
  model_watch_sq(2);
  model_flushes(2, MAX_CMD_TAGS + 6, cids);
  u_drv.ring_sq(2);

  // wait until the FTL level has not moved for 3000 cycles
  level  = 0;
  steady = 0;
  for (int i = 0; i < 200000 && steady < 3000; i++) begin
    @(posedge clk);
    steady = (u_ftl.cmds.size() == level) ? steady + 1 : 0;
    level  = u_ftl.cmds.size();
  end
  check(u_ftl.cmds.size() == MAX_CMD_TAGS - 8, $sformatf(
        "FTL holds %0d commands of SQ 2, expected %0d", u_ftl.cmds.size(), MAX_CMD_TAGS - 8));

  // the admin SQ still runs on its own tags
  u_drv.submit(.sqid(0), .opcode(8'h06), .nsid(0), .cid(cid));
  for (int i = 0; i < 5000 && u_drv.outstanding_on(0) != 0; i++) @(posedge clk);
  check(u_drv.outstanding_on(0) == 0, "admin command did not complete while SQ 2 held the tags");
  check(u_ftl.cmds.size() == MAX_CMD_TAGS - 8, "FTL level moved during the admin check");
  u_ftl.cpl_hold = 1'b0;
  end_idle(200000);
  check(model_fetched[2] == MAX_CMD_TAGS + 6, $sformatf(
        "%0d entries of SQ 2 fetched for %0d", model_fetched[2], MAX_CMD_TAGS + 6));
endtask

// SQ AND CQ OF TWO ENTRIES
task automatic test_sq2_cq2_wrap();
  bit ok;
  int cid;
  int index;
  int done;
  int bytes;
  int offset;
  int key;
  int reset_at;
  bring_up();
  u_drv.create_io_queue(1, 2);
  model_watch_sq(1);
  model_watch_cq(1, 1'b1);
  model_watch_on = 1'b1;
  u_mem.rd_lat_min = 5;
  u_mem.rd_lat_max = 300;
  u_mem.b_lat_min = 1;
  u_mem.b_lat_max = 200;
  u_mem.aw_ready_pct = 60;
  u_mem.w_ready_pct = 70;
  u_mem.r_idle_pct = 30;
  u_ftl.lat_min = 1;
  u_ftl.lat_max = 200;
  u_ftl.cpl_lat_min = 1;
  u_ftl.cpl_lat_max = 100;
  reset_at = 90 + int'($urandom % 20);

  for (int i = 0; i < 200; i++) begin
    index  = u_drv.sq_tail[1];
    done   = u_drv.sq_done[1];
    bytes  = 512 * (1 + int'($urandom % 16));
    offset = ($urandom % 2 == 0) ? 0 : 4 * int'($urandom % 1024);
    u_drv.submit(.sqid(1), .opcode(OPC_READ), .nsid(NS_SMALL), .slba(64'($urandom % 100000)),
                 .nlb(bytes / 512 - 1), .prp1_offset(offset), .cid(cid));

    // CC.EN clears once with this command somewhere in flight
    if (i == reset_at) begin
      repeat ($urandom % 400) @(posedge clk);
      u_drv.disable_ctrl(1'b0, 200000, ok);
      check(ok, "CSTS.RDY did not clear");
      u_drv.enable(32, 1'b0, 1'b0, 0, ok);
      check(ok, "CSTS.RDY did not set after the second CC.EN");
      u_drv.create_io_queue(1, 2);
      model_watch_sq(1);
      model_watch_cq(1, 1'b1);
      continue;
    end

    for (int w = 0; w < 100000 && u_drv.sq_done[1] == done; w++) @(posedge clk);
    check(u_drv.sq_done[1] == done + 1, $sformatf("command %0d (cid %0d) did not complete", i, cid
          ));
    key = model_key(1, cid);
    for (int w = 0; w < 10 && !model_cqe_sqhd.exists(key); w++) @(posedge clk);
    if (model_cqe_sqhd.exists(key))
      check(model_cqe_sqhd[key] == (index + 1) % 2, $sformatf(
            "cid %0d at entry %0d: SQHD %0d, expected %0d",
            cid,
            index,
            model_cqe_sqhd[key],
            (index + 1) % 2
            ));
    else tb_error($sformatf("no CQE seen for cid %0d", cid));
  end
  end_idle(100000);
endtask

// DECERR FROM HOST MEMORY
task automatic test_axi_decerr();
  int cid;
  int key;
  int late;
  int failed;
  int cids[$];
  bit ok;
  bit found;
  int reads;
  int taken;
  logic [31:0] csts;
  bring_up();
  u_drv.create_io_queue(1, 64);
  u_drv.create_io_queue(2, 64);
  u_drv.create_io_queue(3, 16);
  model_watch_sq(1);
  model_watch_cq(1, 1'b0);
  model_watch_cq(2, 1'b0);
  model_watch_on = 1'b1;

  // data read error on the fourth page of a 64 KB Write, other traffic beside it
  u_drv.submit(.sqid(1), .opcode(OPC_WRITE), .nsid(NS_SMALL), .slba(64'd900000), .nlb(127),
               .ring(1'b0), .exp_sc(SC_DATA_XFER_ERROR), .cid(cid));
  key = model_key(1, cid);
  u_mem.add_error(u_drv.cmd_page[longint'(key)*512+3], PAGE_BYTES, 1'b0, AXI_RESP_DECERR, -1);
  model_post_slba = 64'd900000;
  model_post_error.delete();
  for (int i = 0; i < 12; i++) random_io(2, 32768);
  u_drv.ring_sq(1);
  end_idle(200000);
  check(model_cqe_status.exists(key) && model_cqe_status[key][10:0] == 11'(SC_DATA_XFER_ERROR),
        "Write with a data read DECERR did not complete with Data Transfer Error");
  check(model_post_error.size() == 16, $sformatf(
        "FTL saw %0d chunk posts of the 16-chunk Write", model_post_error.size()));
  foreach (model_post_error[chunk]) begin
    if (chunk >= 3)
      check(model_post_error[chunk], $sformatf(
            "chunk %0d of the failed Write posted without the error flag", chunk));
  end
  u_mem.clear_errors();

  // data write error on a Read, answered before the CQE is built
  u_mem.b_lat_min   = 2;
  u_mem.b_lat_max   = 4;
  u_ftl.cpl_lat_min = 1500;
  u_ftl.cpl_lat_max = 1500;
  u_drv.submit(.sqid(1), .opcode(OPC_READ), .nsid(NS_SMALL), .slba(64'd910000), .nlb(31),
               .ring(1'b0), .exp_sc(SC_DATA_XFER_ERROR), .cid(cid));
  key = model_key(1, cid);
  u_mem.add_error(u_drv.cmd_page[longint'(key)*512+1], PAGE_BYTES, 1'b1, AXI_RESP_DECERR, -1);
  u_drv.ring_sq(1);
  end_idle(50000);
  check(model_cqe_status.exists(key) && model_cqe_status[key][10:0] == 11'(SC_DATA_XFER_ERROR),
        "Read with a data write DECERR before its CQE did not complete with Data Transfer Error");
  u_mem.clear_errors();

  // data write error answered after the CQE: success, then a late error event
  u_mem.b_lat_min   = 3000;
  u_mem.b_lat_max   = 3000;
  u_ftl.cpl_lat_min = 1;
  u_ftl.cpl_lat_max = 2;
  u_drv.submit(.sqid(1), .opcode(OPC_READ), .nsid(NS_SMALL), .slba(64'd920000), .nlb(15),
               .ring(1'b0), .cid(cid));
  key = model_key(1, cid);
  u_drv.cmds[key].data_check = 1'b0;
  u_mem.add_error(u_drv.cmd_page[longint'(key)*512], PAGE_BYTES, 1'b1, AXI_RESP_DECERR, -1);
  u_drv.ring_sq(1);
  end_idle(50000);
  wait_for_event(EVT_LATE_ERROR, 24'h010000 | 24'(cid), 24'hFFFFFF, 8000, found);
  check(found, $sformatf("no late data write error event for SQ 1 cid %0d", cid));
  check(model_cqe_status.exists(key) && model_cqe_status[key] == 15'h0,
        "Read whose data write DECERR came after the CQE did not complete with success");
  u_mem.clear_errors();

  // random timing: either outcome, and every success has its late event
  u_mem.b_lat_min   = 1;
  u_mem.b_lat_max   = 600;
  u_ftl.cpl_lat_min = 1;
  u_ftl.cpl_lat_max = 600;
  cids.delete();
  for (int i = 0; i < 8; i++) begin
    u_drv.submit(.sqid(2), .opcode(OPC_READ), .nsid(NS_SMALL), .slba(64'(930000 + i * 100)),
                 .nlb(7 + 8 * (i % 4)), .ring(1'b0), .cid(cid));
    key = model_key(2, cid);
    u_drv.cmds[key].exp_mask = 15'h0;
    u_drv.cmds[key].data_check = 1'b0;
    u_ref.ref_data_error(2, cid, 2);
    u_mem.add_error(u_drv.cmd_page[longint'(key)*512], PAGE_BYTES, 1'b1, AXI_RESP_DECERR, -1);
    cids.push_back(cid);
    u_drv.ring_sq(2);
  end
  end_idle(100000);
  repeat (2000) @(posedge clk);
  late   = 0;
  failed = 0;
  foreach (cids[i]) begin
    key = model_key(2, cids[i]);
    if (!model_cqe_status.exists(key)) begin
      tb_error($sformatf("no CQE seen for SQ 2 cid %0d", cids[i]));
    end else if (model_cqe_status[key] == 15'h0) begin
      late++;
      check(event_with(EVT_LATE_ERROR, 24'h020000 | 24'(cids[i]), 24'hFFFFFF), $sformatf(
            "SQ 2 cid %0d succeeded over a DECERR data write with no late event", cids[i]));
    end else begin
      failed++;
      check(model_cqe_status[key][10:0] == 11'(SC_DATA_XFER_ERROR), $sformatf(
            "SQ 2 cid %0d status %h over a DECERR data write", cids[i], model_cqe_status[key]));
    end
  end
  $display("axi_decerr: %0d Reads failed with Data Transfer Error, %0d late events", failed, late);
  u_mem.clear_errors();
  u_mem.b_lat_min = 2;
  u_mem.b_lat_max = 20;
  u_ftl.cpl_lat_min = 1;
  u_ftl.cpl_lat_max = 10;

  // SQE fetch read error: fatal status, the entry is not executed, admission stops
  taken = u_ftl.cmds_taken;
  u_mem.add_error(u_drv.sq_base[3], 16 * 64, 1'b0, AXI_RESP_DECERR, -1);
  io(3, OPC_READ, 4096, 0, NS_SMALL, 64'd940000);
  u_drv.wait_csts(32'h2, 32'h2, 20000, ok);
  check(ok, "CSTS.CFS did not set after an SQE fetch DECERR");
  wait_for_event(EVT_FATAL, 24'(FATAL_FETCH_READ), 24'h3, 5000, found);
  check(found, "no fatal event with the fetch read cause");
  reads = model_fetch_reads[1];
  u_drv.submit(.sqid(1), .opcode(OPC_FLUSH), .nsid(NS_SMALL), .cid(cid));
  repeat (2000) @(posedge clk);
  check(u_drv.sq_done[3] == 0, "an entry of the failed fetch completed");
  check(u_ftl.cmds_taken == taken, $sformatf(
        "FTL took %0d commands after the fetch error", u_ftl.cmds_taken - taken));
  check(model_fetch_reads[1] == reads, "SQ 1 was fetched after CSTS.CFS set");

  // a controller reset clears CFS and the block runs again
  u_mem.clear_errors();
  u_drv.disable_ctrl(1'b0, 100000, ok);
  check(ok, "CSTS.RDY did not clear");
  read_csts(csts);
  check(csts[1:0] == 2'b00, $sformatf("CSTS %h after the controller reset", csts));
  u_drv.enable(32, 1'b0, 1'b0, 0, ok);
  u_drv.create_io_queue(1, 64);
  u_drv.create_io_queue(3, 16);
  model_watch_sq(1);
  model_watch_cq(1, 1'b0);
  for (int i = 0; i < 8; i++) random_io(1 + 2 * (i % 2), 16384);
  end_idle(100000);
endtask

// TEST TABLE
initial begin
  wait (test_go);
  if (test_name == "admit_single_entry") begin
    test_known = 1'b1;
    test_admit_single_entry();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "cq_room_consecutive_doorbells") begin
    test_known = 1'b1;
    test_cq_room_consecutive_doorbells();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "cq_room_shared_cq") begin
    test_known = 1'b1;
    test_cq_room_shared_cq();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "cqe_back_to_back") begin
    test_known = 1'b1;
    test_cqe_back_to_back();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "reset_admitted_unfetched") begin
    test_known = 1'b1;
    test_reset_admitted_unfetched();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "sq2_cq2_wrap") begin
    test_known = 1'b1;
    test_sq2_cq2_wrap();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "axi_decerr") begin
    test_known = 1'b1;
    test_axi_decerr();
    test_done = 1'b1;
  end
end
