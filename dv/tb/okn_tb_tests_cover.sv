localparam int COVER_CQ = 1;  // CQ and vector of the message checks
localparam int COVER_HOST_LATENCY = 20;
localparam int COVER_TICK = 100;
localparam int COVER_THRESHOLD = 1;
localparam int COVER_TICKS = 20;
localparam int COVER_MAX_SPACING = 6;
localparam int COVER_OFF_BOUND = 4;  // CQE AW to the AW of its message, coalescing off
localparam int LEAD_QUEUES = 4;
localparam int LEAD_READS = 6;  // per SQ
localparam int LEAD_FIRST_RING = 5;  // Reads per SQ rung before the parameter write
localparam int LEAD_MIN_ADMITTED = 17;
localparam int LEAD_WRITE_DELAY = 200;
localparam int LEAD_ADMIT_LIMIT = 800;  // cycles after the first fetch, well before its data
localparam int LEAD_WINDOW = 100000;
localparam longint unsigned LEAD_BOUND = 64'd1 << 38;  // cycles a byte TAT may lead the time base
localparam longint unsigned LEAD_SLBA_STEP = 64'd4096;

// PORT MONITORS
typedef struct {
  longint unsigned cycle;
  bit message;
} cover_aw_t;

bit cover_watch;
cover_aw_t cover_aws[$];  // CQE and MSI-X AWs of COVER_CQ in AW order
longint unsigned cover_cpl[$];  // FTL completions accepted
longint unsigned cover_fetch_ar[$];  // SQE fetch ARs of I/O SQs
int cover_fetched;  // I/O SQ entries in those ARs
int cover_fetched_sq[int];
longint unsigned cover_fetch_r;  // first R beat of an I/O SQ fetch, 0 before it

always @(posedge clk) begin
  if (cover_watch) begin
    if (dma_host_awvalid && host_dma_awready) begin
      if (u_drv.cq_on[COVER_CQ] && dma_host_aw.addr >= u_drv.cq_base[COVER_CQ] &&
          dma_host_aw.addr < u_drv.cq_base[COVER_CQ] + 16 * longint'(u_drv.cq_entries[COVER_CQ]))
        cover_aws.push_back('{cycle: cycle, message: 1'b0});
      if (dma_host_aw.addr == u_mem.MSIX_BASE + 16 * longint'(COVER_CQ))
        cover_aws.push_back('{cycle: cycle, message: 1'b1});
    end
    if (ftl_nvme_cpl_valid && nvme_ftl_cpl_ready) cover_cpl.push_back(cycle);
    if (dma_host_arvalid && host_dma_arready && dma_host_ar.id[7:6] == RD_SRC_FETCH) begin
      int q;
      q = defect_sq_of(dma_host_ar.addr);
      if (q > 0) begin
        cover_fetch_ar.push_back(cycle);
        cover_fetched += (int'(dma_host_ar.len) + 1) / 2;
        cover_fetched_sq[q] = (cover_fetched_sq.exists(q) ? cover_fetched_sq[q] : 0) +
            (int'(dma_host_ar.len) + 1) / 2;
      end
    end
    if (host_dma_rvalid && dma_host_rready && host_dma_r.id[7:6] == RD_SRC_FETCH &&
        cover_fetch_r == 0 && cover_fetch_ar.size() != 0)
      cover_fetch_r = cycle;
  end
end

function automatic void cover_clear();
  cover_aws.delete();
  cover_cpl.delete();
  cover_fetch_ar.delete();
  cover_fetched = 0;
  cover_fetched_sq.delete();
  cover_fetch_r = 0;
endfunction

// MESSAGE RULE
// Each message must follow a CQE AW of its vector taken after the AW of the message before it.
// Coalesced, the CQEs since the message before it are counted in AW order, and a message with
// fewer than threshold + 1 of them must wait for the aggregation time, which is allowed one tick
// of rounding.
function automatic void cover_check_messages(string label, int threshold, int ticks);
  int counted;
  longint unsigned first;
  longint unsigned late;
  bit coalesced;
  coalesced = threshold != 0 || ticks != 0;
  late = longint'(ticks + 1) * COVER_TICK;
  counted = 0;
  first = 0;
  foreach (cover_aws[i]) begin
    if (!cover_aws[i].message) begin
      if (counted == 0) first = cover_aws[i].cycle;
      counted++;
      if (!coalesced) begin
        int covered;
        covered = 0;
        for (int j = i + 1; j < cover_aws.size(); j++) begin
          if (cover_aws[j].cycle > cover_aws[i].cycle + COVER_OFF_BOUND) break;
          if (cover_aws[j].message) covered = 1;
        end
        check(covered != 0, $sformatf(
              "%s: CQE AW in cycle %0d with no message AW within %0d cycles",
              label,
              cover_aws[i].cycle,
              COVER_OFF_BOUND
              ));
      end
      continue;
    end
    if (counted == 0) begin
      tb_error($sformatf(
               "%s: message in cycle %0d with no CQE AW since the previous one",
               label,
               cover_aws[i].cycle
               ));
      continue;
    end
    if (coalesced && counted < threshold + 1 &&
        cover_aws[i].cycle - first < longint'(ticks - 1) * COVER_TICK)
      tb_error($sformatf(
               "%s: message in cycle %0d after %0d CQEs counted at threshold %0d, %0d cycles after the first of them with time %0d ticks of %0d",
               label,
               cover_aws[i].cycle,
               counted,
               threshold,
               cover_aws[i].cycle - first,
               ticks,
               COVER_TICK
               ));
    if (coalesced && cover_aws[i].cycle - first > late)
      tb_error($sformatf(
               "%s: message in cycle %0d, %0d cycles after the CQE AW it first covers",
               label,
               cover_aws[i].cycle,
               cover_aws[i].cycle - first
               ));
    counted = 0;
  end
  check(counted == 0, $sformatf(
        "%s: %0d CQEs from cycle %0d on were never signalled", label, counted, first));
endfunction

function automatic string cover_trace();
  string text;
  text = " FTL completions";
  foreach (cover_cpl[i]) text = {text, $sformatf(" %0d", cover_cpl[i])};
  text = {text, ", AWs"};
  foreach (cover_aws[i])
  text = {text, $sformatf(" %s %0d", cover_aws[i].message ? "MSI-X" : "CQE", cover_aws[i].cycle)};
  return text;
endfunction

// Held Flush completions are let through at the given cycle distances.
task automatic cover_release(input int count, input int spacing, input int last_gap);
  @(posedge clk);
  u_ftl.cpl_pass = 1;
  for (int i = 1; i < count; i++) begin
    repeat (i == count - 1 && last_gap > 0 ? last_gap : spacing) @(posedge clk);
    u_ftl.cpl_pass = u_ftl.cpl_pass + 1;
  end
endtask

// Flushes held at the FTL until every completion is due.
task automatic cover_hold(input int count);
  defect_hold_flushes(COVER_CQ, count);
  repeat (u_ftl.flush_lat + u_ftl.lat_max + 10) @(posedge clk);
endtask

function automatic void cover_check_spacing(string label, int spacing, int first, int count);
  for (int i = first + 1; i < first + count && i < cover_cpl.size(); i++)
  check(cover_cpl[i] - cover_cpl[i-1] == longint'(spacing), $sformatf(
        "%s: FTL completions accepted in cycles %0d and %0d, intended %0d apart",
        label,
        cover_cpl[i-1],
        cover_cpl[i],
        spacing
        ));
endfunction

// COVERED CQES
task automatic test_msix_covered_cqe();
  string label;
  bring_up();
  u_mem.fixed_mode = 1'b1;
  u_mem.fixed_latency = COVER_HOST_LATENCY;
  u_mem.b_lat_min = 2;
  u_mem.b_lat_max = 2;
  u_drv.create_io_queue(COVER_CQ, 64);
  u_ftl.cpl_hold = 1'b1;

  // coalescing off, two completions
  for (int spacing = 1; spacing <= COVER_MAX_SPACING; spacing++) begin
    label = $sformatf("coalescing off, completions %0d cycles apart", spacing);
    cover_clear();
    cover_hold(2);
    cover_watch = 1'b1;
    cover_release(2, spacing, 0);
    repeat (200) @(posedge clk);
    cover_watch = 1'b0;
    $display("msix_covered_cqe %s:%s", label, cover_trace());
    check(cover_cpl.size() == 2, $sformatf("%s: %0d FTL completions", label, cover_cpl.size()));
    cover_check_spacing(label, spacing, 0, 2);
    cover_check_messages(label, 0, 0);
  end

  // threshold 1 and time 20 ticks, three completions and a fourth 400 cycles later
  u_fw.config_write(u_fw.MBX_INTR_TICK, 32'(COVER_TICK));
  u_fw.set_coalescing(COVER_CQ, COVER_THRESHOLD, COVER_TICKS);
  for (int spacing = 1; spacing <= COVER_MAX_SPACING; spacing++) begin
    label = $sformatf(
        "threshold %0d time %0d, completions %0d cycles apart",
        COVER_THRESHOLD,
        COVER_TICKS,
        spacing
    );
    cover_clear();
    cover_hold(4);
    cover_watch = 1'b1;
    cover_release(4, spacing, 400);
    repeat ((COVER_TICKS + 3) * COVER_TICK) @(posedge clk);
    cover_watch = 1'b0;
    $display("msix_covered_cqe %s:%s", label, cover_trace());
    check(cover_cpl.size() == 4, $sformatf("%s: %0d FTL completions", label, cover_cpl.size()));
    cover_check_spacing(label, spacing, 0, 3);
    cover_check_messages(label, COVER_THRESHOLD, COVER_TICKS);
  end

  u_ftl.cpl_hold = 1'b0;
  end_idle(20000);
endtask

// BYTE TAT LEAD
// Reads are admitted at a byte increment of 1/256 cycle and a limit that covers them all, and the
// increment is raised to its maximum before any of them is charged. Each charge then adds 2048 x
// 2^24 cycles, so the charges of the admitted Reads would take the TAT past 2^39 cycles ahead.
// An SQ fetches again only once its previous fetch has returned, so admissions are counted with
// Q_INFLIGHT.
task automatic lead_admitted(output int admitted[LEAD_QUEUES+1], output int total);
  total = 0;
  for (int q = 1; q <= LEAD_QUEUES; q++) begin
    u_fw.queue_inflight(q, admitted[q]);
    total += admitted[q];
  end
endtask

task automatic test_byte_tat_lead();
  int cid;
  int admitted[LEAD_QUEUES+1];
  int admitted_total;
  int completed_before;
  int deferred;
  longint unsigned slba;
  longint unsigned first_fetch;
  longint unsigned fetch_data;
  longint unsigned written;
  longint unsigned debt;
  longint unsigned start;
  bit ok;
  watchdog_limit = cycle + 600000;
  bring_up();
  u_mem.fixed_mode = 1'b1;
  u_mem.fixed_latency = 1150;
  u_ftl.lat_min = 0;
  u_ftl.lat_max = 0;
  u_fw.set_group(0, GP_T_BYTE, 32'd1);
  u_fw.set_group(0, GP_TAU_BYTE, 32'hFFFF_FFFF);
  for (int q = 1; q <= LEAD_QUEUES; q++) u_drv.create_io_queue(q, 64, 2, 0);
  for (int i = 0; i < LEAD_QUEUES * LEAD_READS; i++)
    u_ftl.inject(LEAD_SLBA_STEP * longint'(i + 1), 0, STATUS_MEDIA_ERROR);
  completed_before = u_drv.completed;

  // Reads rung before the write
  cover_clear();
  cover_watch = 1'b1;
  for (int q = 1; q <= LEAD_QUEUES; q++) begin
    for (int i = 0; i < LEAD_FIRST_RING; i++) begin
      slba = LEAD_SLBA_STEP * longint'((q - 1) * LEAD_READS + i + 1);
      u_drv.submit(.sqid(q), .opcode(OPC_READ), .nsid(NS_SMALL), .slba(slba), .nlb(2047),
                   .exp_status(STATUS_MEDIA_ERROR), .ring(1'b0), .cid(cid));
    end
  end
  for (int q = 1; q <= LEAD_QUEUES; q++) u_drv.ring_sq(q);
  start = cycle;
  while (cover_fetch_ar.size() == 0 && cycle - start < 5000) @(posedge clk);
  check(cover_fetch_ar.size() != 0, "no SQE fetch after the doorbells");
  if (cover_fetch_ar.size() == 0) return;
  first_fetch = cover_fetch_ar[0];
  while (cycle < first_fetch + LEAD_WRITE_DELAY) @(posedge clk);
  do
    lead_admitted(admitted, admitted_total);
  while (admitted_total < LEAD_MIN_ADMITTED && cycle < first_fetch + LEAD_ADMIT_LIMIT);
  check(admitted_total >= LEAD_MIN_ADMITTED, $sformatf(
        "setup: %0d Reads admitted before the write, at least %0d needed",
        admitted_total,
        LEAD_MIN_ADMITTED
        ));

  // increment to its maximum while the admitted Reads are not charged
  u_fw.set_group(0, GP_T_BYTE, 32'hFFFF_FFFF);
  written = cycle;
  fetch_data = cover_fetch_r;
  u_fw.set_group(0, GP_TAU_BYTE, 32'hFFFF_FFFF);
  lead_admitted(admitted, admitted_total);
  $display(
      "byte_tat_lead: first SQE fetch in cycle %0d, GRP_T_BYTE written in cycle %0d, %0d Reads admitted, first fetch data in cycle %0d",
      first_fetch, written, admitted_total, cover_fetch_r);
  check(fetch_data == 0, $sformatf(
        "setup: SQE data returned in cycle %0d, before the write ended in cycle %0d",
        fetch_data,
        written
        ));

  // Reads rung after the write
  for (int q = 1; q <= LEAD_QUEUES; q++) begin
    for (int i = LEAD_FIRST_RING; i < LEAD_READS; i++) begin
      slba = LEAD_SLBA_STEP * longint'((q - 1) * LEAD_READS + i + 1);
      u_drv.submit(.sqid(q), .opcode(OPC_READ), .nsid(NS_SMALL), .slba(slba), .nlb(2047),
                   .exp_status(STATUS_MEDIA_ERROR), .ring(1'b1), .cid(cid));
    end
  end

  // The charges of the admitted Reads alone owe far more than the window, so every Read not
  // admitted by the write stays deferred through it.
  debt = longint'(admitted_total) * 2048 * (64'hFFFF_FFFF >> 8);
  if (debt > LEAD_BOUND) debt = LEAD_BOUND;
  debt -= 64'hFFFF_FFFF >> 8;
  while (cycle < written + LEAD_WINDOW) @(posedge clk);
  cover_watch = 1'b0;
  for (int q = 1; q <= LEAD_QUEUES; q++) begin
    int fetched;
    fetched = cover_fetched_sq.exists(q) ? cover_fetched_sq[q] : 0;
    check(fetched <= admitted[q], $sformatf(
          "SQ %0d: %0d entries fetched within %0d cycles of the byte increment going to its maximum, %0d admitted by then, with %0d cycles of debt",
          q,
          fetched,
          LEAD_WINDOW,
          admitted[q],
          debt
          ));
  end
  deferred = 0;
  for (int q = 1; q <= LEAD_QUEUES; q++) deferred += u_drv.outstanding_on(q);
  $display("byte_tat_lead: %0d Reads fetched, %0d completed, %0d of %0d deferred for %0d cycles",
           cover_fetched, u_drv.completed - completed_before, deferred, LEAD_QUEUES * LEAD_READS,
           LEAD_WINDOW);
  check(u_drv.completed - completed_before == admitted_total, $sformatf(
        "%0d Reads admitted and %0d completed in %0d cycles",
        admitted_total,
        u_drv.completed - completed_before,
        LEAD_WINDOW
        ));
  check(deferred == LEAD_QUEUES * LEAD_READS - admitted_total, $sformatf(
        "%0d Reads without a CQE, %0d never admitted",
        deferred,
        LEAD_QUEUES * LEAD_READS - admitted_total
        ));
  check(u_ftl.cmds.size() == 0, $sformatf("the FTL still holds %0d Reads", u_ftl.cmds.size()));

  // controller reset ends the deferred Reads
  u_drv.disable_ctrl(1'b0, 100000, ok);
  check(ok, "controller reset with the group deferred did not finish");
endtask

// TEST TABLE
initial begin
  wait (test_go);
  if (test_name == "msix_covered_cqe") begin
    test_known = 1'b1;
    test_msix_covered_cqe();
    test_done = 1'b1;
  end
end

initial begin
  wait (test_go);
  if (test_name == "byte_tat_lead") begin
    test_known = 1'b1;
    test_byte_tat_lead();
    test_done = 1'b1;
  end
end
