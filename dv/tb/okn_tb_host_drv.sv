// Host driver: BAR0 master, queues and commands in host memory, CQE checks.
module okn_tb_host_drv
  import okn_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    output logic           host_bar_awvalid,
    input  logic           bar_host_awready,
    output axil_ax_t       host_bar_aw,
    output logic           host_bar_wvalid,
    input  logic           bar_host_wready,
    output axil_w_t        host_bar_w,
    input  logic           bar_host_bvalid,
    output logic           host_bar_bready,
    input  logic     [1:0] bar_host_bresp,
    output logic           host_bar_arvalid,
    input  logic           bar_host_arready,
    output axil_ax_t       host_bar_ar,
    input  logic           bar_host_rvalid,
    output logic           host_bar_rready,
    input  axil_r_t        bar_host_r
);

  localparam int unsigned NUM_Q = MAX_IO_QUEUES + 1;
  localparam longint unsigned ASQ_BASE = 64'h0000_0000_1000_0000;
  localparam longint unsigned ACQ_BASE = 64'h0000_0000_1100_0000;
  localparam longint unsigned IO_SQ_BASE = 64'h0000_0000_2000_0000;
  localparam longint unsigned IO_CQ_BASE = 64'h0000_0000_4000_0000;
  localparam longint unsigned DATA_BASE = 64'h0000_0010_0000_0000;
  localparam longint unsigned MSIX_BASE = 64'h0000_0000_FEE0_0000;
  localparam int unsigned LIST_ENTRIES = PAGE_BYTES / 8;

  localparam int ERR_NONE = 0;
  localparam int ERR_DATA_READ = 1;
  localparam int ERR_DATA_WRITE = 2;
  localparam int ERR_LIST_READ = 3;

  localparam int CQ_BATCH = 0;
  localparam int CQ_ONE = 1;
  localparam int CQ_HOLD = 2;

  // TIMING KNOBS
  int bar_gap_max = 2;
  int bready_pct = 80;

  // QUEUE STATE
  bit sq_on[NUM_Q];
  longint unsigned sq_base[NUM_Q];
  int sq_entries[NUM_Q];
  int sq_tail[NUM_Q];
  int sq_head[NUM_Q];
  int sq_cq[NUM_Q];
  int sq_next_cid[NUM_Q];
  int sq_outstanding[NUM_Q];
  bit sq_reuse[NUM_Q];  // slots refilled once SQHD passes them, commands still in flight
  longint unsigned sq_written[NUM_Q];  // entries written since the SQ was created
  longint unsigned sq_passed[NUM_Q];  // entries SQHD has passed, as seen in consumed CQEs
  longint unsigned sq_landed[NUM_Q];  // CQEs of the SQ written to host memory
  int sq_flight_peak[NUM_Q];  // most commands written and without a CQE in host memory
  bit cq_on[NUM_Q];
  longint unsigned cq_base[NUM_Q];
  int cq_entries[NUM_Q];
  int cq_head[NUM_Q];
  bit cq_phase[NUM_Q];
  int cq_head_db[NUM_Q];
  int cq_shadow_tail[NUM_Q];
  bit cq_shadow_phase[NUM_Q];
  int cq_vector[NUM_Q];
  int cq_mode[NUM_Q];
  int cq_delay[NUM_Q];
  longint unsigned cq_next_cycle[NUM_Q];
  int msix_seen[NUM_Q];
  bit msix_ready[NUM_Q];
  bit consumer_on = 1'b1;

  // NAMESPACES AS THE HOST KNOWS THEM
  bit ns_active[MAX_NAMESPACES+1];
  bit ns_lba_4k[MAX_NAMESPACES+1];
  longint unsigned ns_size[MAX_NAMESPACES+1];

  // OUTSTANDING COMMANDS, keyed by sqid and cid
  typedef struct {
    int sqid;
    int cid;
    int sq_index;
    longint unsigned position;  // entries written to the SQ before this one
    logic [7:0] opcode;
    int nsid;
    longint unsigned slba;
    longint unsigned bytes;
    int prp1_offset;
    int pages;
    int list_pages;
    bit data_check;
    logic [14:0] exp_status;
    logic [14:0] exp_mask;
    longint unsigned submit_cycle;
  } cmd_rec_t;

  cmd_rec_t cmds[int];
  longint unsigned cmd_page[longint];
  longint unsigned cmd_list[longint];

  // STATISTICS
  longint unsigned cycle;
  longint unsigned last_write_cycle;  // both AW and W of the last BAR0 write accepted
  int reset_reads_left;  // host reads outstanding when CSTS.RDY was seen clear
  int reset_writes_left;
  int submitted;
  int completed;
  int sq_done[NUM_Q];
  longint unsigned sq_lat_sum[NUM_Q];
  longint unsigned sq_lat_max[NUM_Q];

  // PAGE POOL
  longint unsigned page_next = DATA_BASE;
  longint unsigned page_free[$];

  function automatic longint unsigned alloc_page();
    longint unsigned page;
    if (page_free.size() != 0) return page_free.pop_back();
    page = page_next;
    page_next += PAGE_BYTES;
    return page;
  endfunction

  function automatic void free_page(longint unsigned page);
    okn_tb_top.u_mem.free_range(page, PAGE_BYTES);
    page_free.push_back(page);
  endfunction

  function automatic int cmd_key(int sqid, int cid);
    return (sqid << 16) | cid;
  endfunction

  function automatic int rand_range(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // BAR0 MASTER
  bit bar_busy;

  task automatic bar_lock();
    while (bar_busy) @(posedge clk);
    bar_busy = 1'b1;
  endtask

  task automatic bar_write_locked(input logic [15:0] addr, input logic [31:0] data);
    int aw_wait;
    int w_wait;
    bit aw_done;
    bit w_done;
    aw_wait = rand_range(0, bar_gap_max);
    w_wait  = rand_range(0, bar_gap_max);
    aw_done = 1'b0;
    w_done  = 1'b0;
    while (!aw_done || !w_done) begin
      if (!aw_done && aw_wait == 0) begin
        host_bar_awvalid <= 1'b1;
        host_bar_aw.addr <= addr;
        host_bar_aw.prot <= 3'b000;
      end
      if (!w_done && w_wait == 0) begin
        host_bar_wvalid <= 1'b1;
        host_bar_w.data <= data;
        host_bar_w.strb <= 4'hF;
      end
      @(posedge clk);
      if (host_bar_awvalid && bar_host_awready) begin
        aw_done = 1'b1;
        host_bar_awvalid <= 1'b0;
      end
      if (host_bar_wvalid && bar_host_wready) begin
        w_done = 1'b1;
        host_bar_wvalid <= 1'b0;
        on_bar_write_accepted(addr, data);
      end
      if (aw_wait > 0) aw_wait--;
      if (w_wait > 0) w_wait--;
    end
    last_write_cycle = cycle;
    host_bar_bready <= ($urandom % 100) < bready_pct;
    forever begin
      @(posedge clk);
      if (bar_host_bvalid && host_bar_bready) break;
      host_bar_bready <= ($urandom % 100) < bready_pct;
    end
    host_bar_bready <= 1'b0;
    if (bar_host_bresp != AXI_RESP_OKAY)
      okn_tb_top.tb_error($sformatf("BAR0 write 0x%0h answered %0d", addr, bar_host_bresp));
  endtask

  task automatic bar_read_locked(input logic [15:0] addr, output logic [31:0] data);
    repeat (rand_range(0, bar_gap_max)) @(posedge clk);
    host_bar_arvalid <= 1'b1;
    host_bar_ar.addr <= addr;
    host_bar_ar.prot <= 3'b000;
    forever begin
      @(posedge clk);
      if (host_bar_arvalid && bar_host_arready) break;
    end
    host_bar_arvalid <= 1'b0;
    host_bar_rready  <= ($urandom % 100) < bready_pct;
    forever begin
      @(posedge clk);
      if (bar_host_rvalid && host_bar_rready) break;
      host_bar_rready <= ($urandom % 100) < bready_pct;
    end
    host_bar_rready <= 1'b0;
    data = bar_host_r.data;
    if (bar_host_r.resp != AXI_RESP_OKAY)
      okn_tb_top.tb_error($sformatf("BAR0 read 0x%0h answered %0d", addr, bar_host_r.resp));
  endtask

  task automatic bar_write_now(input logic [15:0] addr, input logic [31:0] data);
    bar_lock();
    bar_write_locked(addr, data);
    bar_busy = 1'b0;
  endtask

  task automatic bar_read_now(input logic [15:0] addr, output logic [31:0] data);
    bar_lock();
    bar_read_locked(addr, data);
    bar_busy = 1'b0;
  endtask

  task automatic bar_idle();
    host_bar_awvalid <= 1'b0;
    host_bar_wvalid  <= 1'b0;
    host_bar_bready  <= 1'b0;
    host_bar_arvalid <= 1'b0;
    host_bar_rready  <= 1'b0;
    host_bar_aw      <= '0;
    host_bar_w       <= '0;
    host_bar_ar      <= '0;
    bar_busy = 1'b0;
  endtask

  // The CQ head the block knows is the one it has accepted, not the one the host computed.
  task automatic on_bar_write_accepted(input logic [15:0] addr, input logic [31:0] data);
    int q;
    if (addr >= BAR_DOORBELL && addr < BAR_DOORBELL + 16'(8 * NUM_Q) && addr[2]) begin
      q = int'((addr - BAR_DOORBELL) >> 3);
      if (cq_on[q] && int'(data[15:0]) < cq_entries[q]) cq_head_db[q] = int'(data[15:0]);
      okn_tb_top.u_ref.ref_cq_doorbell(q, int'(data[15:0]));
    end else if (addr >= BAR_DOORBELL && addr < BAR_DOORBELL + 16'(8 * NUM_Q)) begin
      okn_tb_top.u_ref.ref_sq_doorbell(int'((addr - BAR_DOORBELL) >> 3), int'(data[15:0]));
    end
  endtask

  // DOORBELLS
  task automatic ring_sq_now(input int q);
    bar_lock();
    bar_write_locked(BAR_DOORBELL + 16'(8 * q), 32'(sq_tail[q]));
    bar_busy = 1'b0;
  endtask

  task automatic ring_cq(input int q);
    bar_lock();
    bar_write_locked(BAR_DOORBELL + 16'(8 * q + 4), 32'(cq_head[q]));
    bar_busy = 1'b0;
  endtask

  // CONTROLLER
  task automatic wait_csts_now(input logic [31:0] mask, input logic [31:0] value, input int timeout,
                               output bit ok);
    logic [31:0] csts;
    longint unsigned start;
    start = cycle;
    ok = 1'b0;
    while (cycle - start < longint'(timeout)) begin
      bar_read_now(BAR_CSTS, csts);
      if ((csts & mask) == value) begin
        ok = 1'b1;
        return;
      end
      repeat (8) @(posedge clk);
    end
  endtask

  function automatic logic [31:0] cc_value(bit enable, bit wrr, logic [1:0] shn);
    return 32'(enable) | (32'(wrr) << 11) | (32'(shn) << 14) | (32'd6 << 16) | (32'd4 << 20);
  endfunction

  function automatic void admin_state(int entries, int cq_size);
    sq_on[0] = 1'b1;
    sq_base[0] = ASQ_BASE;
    sq_entries[0] = entries;
    sq_tail[0] = 0;
    sq_head[0] = 0;
    sq_written[0] = 0;
    sq_passed[0] = 0;
    sq_landed[0] = 0;
    sq_flight_peak[0] = 0;
    sq_cq[0] = 0;
    cq_on[0] = 1'b1;
    cq_base[0] = ACQ_BASE;
    cq_entries[0] = cq_size;
    cq_head[0] = 0;
    cq_phase[0] = 1'b1;
    cq_head_db[0] = 0;
    cq_shadow_tail[0] = 0;
    cq_shadow_phase[0] = 1'b1;
    cq_vector[0] = 0;
    okn_tb_top.u_mem.free_range(ACQ_BASE, 16 * cq_size);
    okn_tb_top.u_mem.register_cq(0, ACQ_BASE, cq_size, 0);
  endfunction

  task automatic enable_now(input int admin_entries = 32, input bit wrr = 1'b0,
                            input bit program_admin = 1'b1, input int admin_cq_entries = 0,
                            output bit ok);
    int cq_size;
    cq_size = admin_cq_entries > 0 ? admin_cq_entries : admin_entries;
    admin_state(admin_entries, cq_size);
    if (program_admin) begin
      bar_write_now(BAR_AQA, (32'(cq_size - 1) << 16) | 32'(admin_entries - 1));
      bar_write_now(BAR_ASQ, ASQ_BASE[31:0]);
      bar_write_now(BAR_ASQ + 4, ASQ_BASE[63:32]);
      bar_write_now(BAR_ACQ, ACQ_BASE[31:0]);
      bar_write_now(BAR_ACQ + 4, ACQ_BASE[63:32]);
    end
    bar_write_now(BAR_CC, cc_value(1'b1, wrr, 2'b00));
    wait_csts_now(32'h3, 32'h1, 20000, ok);
    if (!ok) okn_tb_top.tb_error("CSTS.RDY did not set after CC.EN");
    okn_tb_top.u_ref.ref_admin_enabled(admin_entries, cq_size);
    setup_msix(0);
  endtask

  // Clear CC.EN and forget every queue, as a host does after a controller reset.
  task automatic disable_now(input bit wrr, input int timeout, output bit ok);
    bar_write_now(BAR_CC, cc_value(1'b0, wrr, 2'b00));
    wait_csts_now(32'h1, 32'h0, timeout, ok);
    if (!ok) begin
      okn_tb_top.tb_error("CSTS.RDY did not clear after CC.EN cleared");
      $display("  FTL abort request %0d acknowledge %0d, firmware acknowledges %0d, events %0d",
               okn_tb_top.nvme_ftl_abort_req, okn_tb_top.ftl_nvme_abort_ack,
               okn_tb_top.u_fw.acks_sent, okn_tb_top.u_fw.events.size());
      $display("  host reads %0d writes %0d outstanding, FTL holds %0d tags",
               okn_tb_top.u_mem.reads_outstanding, okn_tb_top.u_mem.writes_outstanding,
               okn_tb_top.u_ftl.cmds.size());
    end
    reset_reads_left  = okn_tb_top.u_mem.reads_outstanding;
    reset_writes_left = okn_tb_top.u_mem.writes_outstanding;

    // Pages are reused only once the block has stopped writing them.
    for (int i = 0; i < 20000; i++) begin
      if (okn_tb_top.u_mem.reads_outstanding == 0 && okn_tb_top.u_mem.writes_outstanding == 0)
        break;
      @(posedge clk);
    end
    okn_tb_top.u_ref.ref_ctrl_reset();
    forget_all();
  endtask

  function automatic void forget_all();
    int key;
    for (int q = 0; q < NUM_Q; q++) begin
      sq_on[q] = 1'b0;
      cq_on[q] = 1'b0;
      okn_tb_top.u_mem.unregister_cq(q);
    end
    if (cmds.first(key)) begin
      do begin
        release_pages(key);
        okn_tb_top.u_mem.ord_drop(key);
      end while (cmds.next(
          key
      ));
    end
    cmds.delete();
    for (int q = 0; q < NUM_Q; q++) sq_outstanding[q] = 0;
  endfunction

  // MSI-X TABLE
  task automatic setup_msix(input int vector);
    if (msix_ready[vector]) return;
    bar_write_now(BAR_MSIX_TABLE + 16'(16 * vector), MSIX_BASE[31:0] + 32'(16 * vector));
    bar_write_now(BAR_MSIX_TABLE + 16'(16 * vector + 4), MSIX_BASE[63:32]);
    bar_write_now(BAR_MSIX_TABLE + 16'(16 * vector + 8), 32'(vector));
    bar_write_now(BAR_MSIX_TABLE + 16'(16 * vector + 12), 32'h0);
    msix_ready[vector] = 1'b1;
  endtask

  task automatic mask_msix_now(input int vector, input bit mask);
    bar_write_now(BAR_MSIX_TABLE + 16'(16 * vector + 12), 32'(mask));
  endtask

  function automatic void on_msix(int vector, longint unsigned addr);
    if (vector < 0 || vector >= NUM_Q || addr != MSIX_BASE + 16 * longint'(vector)) begin
      okn_tb_top.tb_error($sformatf("MSI-X message %0d at 0x%0h", vector, addr));
      return;
    end
    msix_seen[vector]++;
  endfunction

  // I/O QUEUES
  task automatic create_now(input int qid, input int entries, input int prio = 2,
                            input int group = 0, input int vector = -1, input bit ien = 1'b1,
                            input int cqid = -1, input int cq_size = 0);
    int vec;
    int cq;
    vec = vector < 0 ? qid : vector;
    cq  = cqid < 0 ? qid : cqid;
    if (ien) setup_msix(vec);
    if (!cq_on[cq]) begin
      cq_base[cq] = IO_CQ_BASE + 64'h1_0000 * longint'(cq);
      cq_entries[cq] = cq_size > 0 ? cq_size : entries;
      cq_head[cq] = 0;
      cq_phase[cq] = 1'b1;
      cq_head_db[cq] = 0;
      cq_shadow_tail[cq] = 0;
      cq_shadow_phase[cq] = 1'b1;
      cq_vector[cq] = vec;
      cq_mode[cq] = CQ_BATCH;
      okn_tb_top.u_mem.free_range(cq_base[cq], 16 * cq_entries[cq]);
      okn_tb_top.u_mem.register_cq(cq, cq_base[cq], cq_entries[cq], vec);
      okn_tb_top.u_fw.create_cq(cq, cq_base[cq], cq_entries[cq], vec, ien);
      okn_tb_top.u_ref.ref_cq_created(cq, cq_entries[cq]);
      cq_on[cq] = 1'b1;
    end
    sq_base[qid] = IO_SQ_BASE + 64'h4_0000 * longint'(qid);
    sq_entries[qid] = entries;
    sq_tail[qid] = 0;
    sq_head[qid] = 0;
    sq_written[qid] = 0;
    sq_passed[qid] = 0;
    sq_landed[qid] = 0;
    sq_flight_peak[qid] = 0;
    sq_cq[qid] = cq;
    okn_tb_top.u_fw.create_sq(qid, sq_base[qid], entries, prio, cq, group);
    okn_tb_top.u_ref.ref_sq_created(qid, entries, cq);
    sq_on[qid] = 1'b1;
  endtask

  // After firmware has deleted an SQ, its entries that were never admitted are dropped.
  task automatic drop_sq(input int q);
    int gone[$];
    foreach (cmds[key]) if (cmds[key].sqid == q) gone.push_back(key);
    foreach (gone[i]) begin
      release_pages(gone[i]);
      okn_tb_top.u_mem.ord_drop(gone[i]);
      cmds.delete(gone[i]);
    end
    sq_on[q] = 1'b0;
    sq_outstanding[q] = 0;
    okn_tb_top.u_ref.ref_sq_deleted(q);
  endtask

  task automatic drop_cq(input int q);
    cq_on[q] = 1'b0;
    okn_tb_top.u_mem.unregister_cq(q);
    okn_tb_top.u_ref.ref_cq_deleted(q);
  endtask

  // NAMESPACES
  task automatic namespace_now(input int nsid, input longint unsigned blocks, input bit lba_4k,
                               input bit active = 1'b1);
    ns_active[nsid] = active;
    ns_lba_4k[nsid] = lba_4k;
    ns_size[nsid]   = blocks;
    okn_tb_top.u_ftl.set_ns(nsid, lba_4k);
    okn_tb_top.u_fw.set_namespace(nsid, blocks, lba_4k, active);
    okn_tb_top.u_ref.ref_namespace(nsid, active, lba_4k, blocks);
  endtask

  // EXPECTED STATUS OF A FAST-PATH COMMAND, from the check table in order
  function automatic logic [7:0] fast_status(logic [7:0] opcode, int nsid, longint unsigned slba,
                                             int nlb, logic [1:0] psdt, longint unsigned prp1,
                                             longint unsigned prp2, longint unsigned bytes);
    bit data;
    bit known;
    longint unsigned pages;
    data  = (opcode == OPC_READ || opcode == OPC_WRITE);
    known = nsid >= 1 && nsid <= MAX_NAMESPACES && ns_active[nsid];
    if (psdt != 0) return SC_INVALID_FIELD;
    if (!known && !(opcode == OPC_FLUSH && 32'(nsid) == NSID_ALL)) return SC_INVALID_NAMESPACE;
    if (!data) return SC_SUCCESS;
    if (slba + longint'(nlb) + 1 > ns_size[nsid]) return SC_LBA_OUT_OF_RANGE;
    if (bytes > MDTS_BYTES) return SC_INVALID_FIELD;
    pages = ((prp1 & 64'hFFF) + bytes + PAGE_BYTES - 1) / PAGE_BYTES;
    if (prp1[1:0] != 0) return SC_INVALID_PRP_OFFSET;
    if (pages == 2 && prp2[11:0] != 0) return SC_INVALID_PRP_OFFSET;
    if (pages > 2 && prp2[2:0] != 0) return SC_INVALID_PRP_OFFSET;
    return SC_SUCCESS;
  endfunction

  function automatic longint unsigned xfer_bytes(int nsid, int nlb);
    bit lba_4k;
    lba_4k = (nsid >= 1 && nsid <= MAX_NAMESPACES) ? ns_lba_4k[nsid] : 1'b0;
    return longint'(nlb + 1) * (lba_4k ? 4096 : 512);
  endfunction

  // DATA PAGES AND PRP LISTS
  function automatic longint unsigned host_addr(int key, int prp1_offset, longint unsigned offset);
    longint unsigned position;
    position = longint'(prp1_offset) + offset;
    return cmd_page[longint'(key)*512+longint'(position>>12)] + (position & 64'hFFF);
  endfunction

  function automatic void build_prp(int key, longint unsigned bytes, int prp1_offset, int list_pad,
                                    int bad_entry, output longint unsigned prp1,
                                    output longint unsigned prp2, output int pages,
                                    output int list_pages);
    longint unsigned list_page;
    longint unsigned entry;
    int position;
    pages = int'((longint'(prp1_offset) + bytes + PAGE_BYTES - 1) / PAGE_BYTES);
    list_pages = 0;
    for (int i = 0; i < pages; i++) cmd_page[longint'(key)*512+i] = alloc_page();
    prp1 = cmd_page[longint'(key)*512] + longint'(prp1_offset);
    prp2 = 0;
    if (pages == 2) prp2 = cmd_page[longint'(key)*512+1];
    if (pages > 2) begin
      list_page = alloc_page();
      cmd_list[longint'(key)*512] = list_page;
      list_pages = 1;
      position = (list_pad > 0) ? PAGE_BYTES - 8 * list_pad : 0;
      prp2 = list_page + longint'(position);
      for (int e = 1; e < pages; e++) begin
        if (position == PAGE_BYTES - 8 && pages - e > 1) begin
          entry = alloc_page();
          cmd_list[longint'(key)*512+list_pages] = entry;
          list_pages++;
          okn_tb_top.u_mem.write_qword(list_page + longint'(position), entry);
          list_page = entry;
          position  = 0;
        end
        entry = cmd_page[longint'(key)*512+e];
        if (e == bad_entry) entry += 64'h10;
        okn_tb_top.u_mem.write_qword(list_page + longint'(position), entry);
        position += 8;
      end
    end
  endfunction

  function automatic void release_pages(int key);
    for (int i = 0; i < cmds[key].pages; i++) begin
      free_page(cmd_page[longint'(key)*512+i]);
      cmd_page.delete(longint'(key) * 512 + i);
    end
    for (int i = 0; i < cmds[key].list_pages; i++) begin
      free_page(cmd_list[longint'(key)*512+i]);
      cmd_list.delete(longint'(key) * 512 + i);
    end
  endfunction

  function automatic void fill_pattern(int key);
    cmd_rec_t rec;
    int block_bytes;
    rec = cmds[key];
    block_bytes = ns_lba_4k[rec.nsid] ? 4096 : 512;
    for (longint unsigned offset = 0; offset < rec.bytes; offset += 4) begin
      okn_tb_top.u_mem.write_dword(
          host_addr(key, rec.prp1_offset, offset), okn_tb_top.pattern_dword(
          rec.nsid, rec.slba + offset / block_bytes, int'((offset % block_bytes) / 4)));
    end
  endfunction

  function automatic void check_pattern(int key);
    cmd_rec_t rec;
    int block_bytes;
    bit [31:0] expect_dword;
    bit [31:0] seen;
    rec = cmds[key];
    block_bytes = ns_lba_4k[rec.nsid] ? 4096 : 512;
    for (longint unsigned offset = 0; offset < rec.bytes; offset += 4) begin
      expect_dword = okn_tb_top.pattern_dword(rec.nsid, rec.slba + offset / block_bytes,
                                              int'((offset % block_bytes) / 4));
      seen = okn_tb_top.u_mem.read_dword(host_addr(key, rec.prp1_offset, offset));
      if (seen != expect_dword) begin
        okn_tb_top.tb_error($sformatf(
                            "Read sqid %0d cid %0d byte %0d at 0x%0h: expected %h seen %h",
                            rec.sqid,
                            rec.cid,
                            offset,
                            host_addr(
                                key, rec.prp1_offset, offset
                            ),
                            expect_dword,
                            seen
                            ));
        return;
      end
    end
  endfunction

  function automatic void register_read_ranges(int key);
    cmd_rec_t rec;
    longint unsigned offset;
    longint unsigned piece;
    longint unsigned addr;
    rec = cmds[key];
    offset = 0;
    while (offset < rec.bytes) begin
      addr  = host_addr(key, rec.prp1_offset, offset);
      piece = PAGE_BYTES - (addr & 64'hFFF);
      if (piece > rec.bytes - offset) piece = rec.bytes - offset;
      okn_tb_top.u_mem.ord_register(rec.sqid, rec.cid, addr, int'(piece));
      offset += piece;
    end
  endfunction

  // SUBMISSION
  function automatic int alloc_cid(int q);
    int cid;
    for (int tries = 0; tries < 65536; tries++) begin
      cid = sq_next_cid[q];
      sq_next_cid[q] = (sq_next_cid[q] + 1) & 16'hFFFF;
      if (!cmds.exists(cmd_key(q, cid))) return cid;
    end
    return 0;
  endfunction

  // By default keep at most size minus one commands of an SQ outstanding. In reuse mode only the
  // SQHD seen in CQEs limits the host, as NVMe allows.
  function automatic bit sq_full(int q);
    if ((sq_tail[q] + 1) % sq_entries[q] == sq_head[q]) return 1'b1;
    return !sq_reuse[q] && sq_outstanding[q] >= sq_entries[q] - 1;
  endfunction

  // Expected status: exp_sc -1 takes the check table for the fast path and firmware's rule otherwise.
  task automatic submit_now(
      input int sqid, input logic [7:0] opcode, input int nsid = 1, input longint unsigned slba = 0,
      input int nlb = 0, input int prp1_offset = 0, input int list_pad = 0,
      input logic [1:0] fuse = 2'b00, input logic [1:0] psdt = 2'b00, input bit raw_prp = 1'b0,
      input longint unsigned raw_prp1 = 0, input longint unsigned raw_prp2 = 0,
      input int bad_entry = -1, input int exp_sc = -1, input logic [14:0] exp_status = '0,
      input bit ring = 1'b1, input logic [31:0] cdw10 = '0, input logic [31:0] cdw11 = '0,
      input int data_error = ERR_NONE, output int cid);
    cmd_rec_t rec;
    nvme_sqe_t sqe;
    int key;
    bit fast;
    bit data;
    logic [7:0] sc;
    longint unsigned prp1;
    longint unsigned prp2;
    longint unsigned slot_addr;

    while (sq_full(sqid)) @(posedge clk);
    cid = alloc_cid(sqid);
    key = cmd_key(sqid, cid);
    fast = sqid != 0 && fuse == 2'b00 &&
        (opcode == OPC_READ || opcode == OPC_WRITE || opcode == OPC_FLUSH);
    data = fast && (opcode == OPC_READ || opcode == OPC_WRITE);

    rec.sqid = sqid;
    rec.cid = cid;
    rec.sq_index = sq_tail[sqid];
    rec.position = sq_written[sqid];
    rec.opcode = opcode;
    rec.nsid = nsid;
    rec.slba = slba;
    rec.bytes = data ? xfer_bytes(nsid, nlb) : 0;
    rec.prp1_offset = prp1_offset;
    rec.pages = 0;
    rec.list_pages = 0;
    rec.submit_cycle = cycle;
    prp1 = 0;
    prp2 = 0;
    if (raw_prp) begin
      prp1 = raw_prp1;
      prp2 = raw_prp2;
    end else if (data && rec.bytes <= MDTS_BYTES) begin
      build_prp(key, rec.bytes, prp1_offset, list_pad, bad_entry, prp1, prp2, rec.pages,
                rec.list_pages);
    end

    // expected completion
    if (exp_sc >= 0) begin
      rec.exp_status = {7'b0, 8'(exp_sc)};
      rec.exp_mask   = 15'h07FF;
    end else if (fast) begin
      sc = fast_status(opcode, nsid, slba, nlb, psdt, prp1, prp2, rec.bytes);
      rec.exp_status = (sc == SC_SUCCESS) ? 15'h0 : {1'b1, 6'b0, sc};
      rec.exp_mask = 15'h7FFF;
    end else begin
      rec.exp_status = okn_tb_top.u_fw.status_for(opcode);
      rec.exp_mask   = 15'h7FFF;
    end
    if (exp_status != 0) begin
      rec.exp_status = exp_status;
      rec.exp_mask   = 15'h7FFF;
    end
    rec.data_check = opcode == OPC_READ && data && rec.exp_status == 0 && !raw_prp &&
        bad_entry < 0 && data_error == ERR_NONE;
    if (data_error == ERR_DATA_READ || data_error == ERR_DATA_WRITE)
      okn_tb_top.u_mem.add_error(cmd_page[longint'(key)*512+rec.pages-1], PAGE_BYTES,
                                 data_error == ERR_DATA_WRITE, AXI_RESP_SLVERR, -1);
    if (data_error == ERR_LIST_READ && rec.list_pages != 0)
      okn_tb_top.u_mem.add_error(cmd_list[longint'(key)*512], PAGE_BYTES, 1'b0, AXI_RESP_SLVERR,
                                 -1);
    cmds[key] = rec;
    sq_outstanding[sqid]++;

    if (data && !raw_prp && rec.pages != 0) begin
      if (opcode == OPC_WRITE) fill_pattern(key);
      if (rec.data_check) register_read_ranges(key);
    end

    // entry in the ring
    sqe = '0;
    sqe.opcode = opcode;
    sqe.fuse = fuse;
    sqe.psdt = psdt;
    sqe.cid = 16'(cid);
    sqe.nsid = 32'(nsid);
    sqe.prp1 = prp1;
    sqe.prp2 = prp2;
    sqe.cdw10 = (opcode == OPC_READ || opcode == OPC_WRITE) ? slba[31:0] : cdw10;
    sqe.cdw11 = (opcode == OPC_READ || opcode == OPC_WRITE) ? slba[63:32] : cdw11;
    sqe.cdw12 = (opcode == OPC_READ || opcode == OPC_WRITE) ? 32'(nlb & 16'hFFFF) : '0;
    slot_addr = sq_base[sqid] + 64 * longint'(sq_tail[sqid]);
    okn_tb_top.u_mem.write_line(slot_addr, sqe[255:0]);
    okn_tb_top.u_mem.write_line(slot_addr + 32, sqe[511:256]);
    okn_tb_top.u_ref.ref_submit(sqid, rec.sq_index, sqe);
    if (data_error != ERR_NONE) okn_tb_top.u_ref.ref_data_error(sqid, cid, data_error);
    if (exp_sc >= 0 || exp_status != 0)
      okn_tb_top.u_ref.ref_expect_error(sqid, cid, rec.exp_status);
    sq_tail[sqid] = (sq_tail[sqid] + 1) % sq_entries[sqid];
    sq_written[sqid]++;
    if (int'(sq_written[sqid] - sq_landed[sqid]) > sq_flight_peak[sqid])
      sq_flight_peak[sqid] = int'(sq_written[sqid] - sq_landed[sqid]);
    submitted++;
    if (ring) ring_sq_now(sqid);
  endtask

  // REQUEST SERVER
  // Tests reach the driver through this queue, so each step below is compiled once
  // instead of at every call site in the tests.
  typedef enum int {
    REQ_SUBMIT,
    REQ_BAR_WRITE,
    REQ_BAR_READ,
    REQ_RING_SQ,
    REQ_WAIT_CSTS,
    REQ_ENABLE,
    REQ_DISABLE,
    REQ_CREATE,
    REQ_NAMESPACE,
    REQ_MASK_MSIX,
    REQ_WAIT_IDLE
  } req_kind_e;

  typedef struct packed {
    req_kind_e kind;
    int sqid;
    logic [7:0] opcode;
    int nsid;
    longint unsigned slba;
    int nlb;
    int prp1_offset;
    int list_pad;
    logic [1:0] fuse;
    logic [1:0] psdt;
    bit raw_prp;
    longint unsigned raw_prp1;
    longint unsigned raw_prp2;
    int bad_entry;
    int exp_sc;
    logic [14:0] exp_status;
    bit ring;
    logic [31:0] cdw10;
    logic [31:0] cdw11;
    int data_error;
    logic [6:0][31:0] arg;
    logic [31:0] data;
    logic [31:0] mask;
    longint unsigned wide;
  } req_t;

  req_t req_q[$];
  int req_posted;
  int req_taken;
  int req_done;
  int result_int[int];
  logic [31:0] result_data[int];

  function automatic int post(req_t req);
    req_q.push_back(req);
    req_posted++;
    return req_posted;
  endfunction

  function automatic req_t blank_req(req_kind_e kind);
    req_t req;
    req = '0;
    req.kind = kind;
    req.bad_entry = -1;
    req.exp_sc = -1;
    req.ring = 1'b1;
    return req;
  endfunction

  task automatic call(input req_t req, output int value, output logic [31:0] data);
    int serial;
    serial = post(req);
    wait (req_done >= serial);
    value = result_int[serial];
    data  = result_data[serial];
    result_int.delete(serial);
    result_data.delete(serial);
  endtask

  initial begin
    req_t req;
    int value;
    logic [31:0] data;
    bit ok;
    forever begin
      wait (req_taken != req_posted);
      req = req_q.pop_front();
      req_taken++;
      value = 0;
      data  = '0;
      case (req.kind)
        REQ_SUBMIT: begin
          submit_now(req.sqid, req.opcode, req.nsid, req.slba, req.nlb, req.prp1_offset,
                     req.list_pad, req.fuse, req.psdt, req.raw_prp, req.raw_prp1, req.raw_prp2,
                     req.bad_entry, req.exp_sc, req.exp_status, req.ring, req.cdw10, req.cdw11,
                     req.data_error, value);
        end
        REQ_BAR_WRITE: bar_write_now(16'(req.arg[0]), req.data);
        REQ_BAR_READ: bar_read_now(16'(req.arg[0]), data);
        REQ_RING_SQ: ring_sq_now(req.arg[0]);
        REQ_WAIT_CSTS: begin
          wait_csts_now(req.mask, req.data, req.arg[0], ok);
          value = int'(ok);
        end
        REQ_ENABLE: begin
          enable_now(req.arg[0], req.arg[1] != 0, req.arg[2] != 0, req.arg[3], ok);
          value = int'(ok);
        end
        REQ_DISABLE: begin
          disable_now(req.arg[0] != 0, req.arg[1], ok);
          value = int'(ok);
        end
        REQ_CREATE: begin
          create_now(req.arg[0], req.arg[1], req.arg[2], req.arg[3], req.arg[4], req.data[0],
                     req.arg[5], req.arg[6]);
        end
        REQ_NAMESPACE: namespace_now(req.arg[0], req.wide, req.data[0], req.data[1]);
        REQ_MASK_MSIX: mask_msix_now(req.arg[0], req.data[0]);
        REQ_WAIT_IDLE: begin
          wait_idle_now(req.arg[0], ok);
          value = int'(ok);
        end
        default: okn_tb_top.tb_error($sformatf("driver request kind %0d", req.kind));
      endcase
      result_int[req_taken] = value;
      result_data[req_taken] = data;
      req_done = req_taken;
    end
  end

  // TEST INTERFACE
  task automatic submit(
      input int sqid, input logic [7:0] opcode, input int nsid = 1, input longint unsigned slba = 0,
      input int nlb = 0, input int prp1_offset = 0, input int list_pad = 0,
      input logic [1:0] fuse = 2'b00, input logic [1:0] psdt = 2'b00, input bit raw_prp = 1'b0,
      input longint unsigned raw_prp1 = 0, input longint unsigned raw_prp2 = 0,
      input int bad_entry = -1, input int exp_sc = -1, input logic [14:0] exp_status = '0,
      input bit ring = 1'b1, input logic [31:0] cdw10 = '0, input logic [31:0] cdw11 = '0,
      input int data_error = ERR_NONE, output int cid);
    req_t req;
    logic [31:0] data;
    while (sq_full(sqid)) @(posedge clk);
    req = blank_req(REQ_SUBMIT);
    req.sqid = sqid;
    req.opcode = opcode;
    req.nsid = nsid;
    req.slba = slba;
    req.nlb = nlb;
    req.prp1_offset = prp1_offset;
    req.list_pad = list_pad;
    req.fuse = fuse;
    req.psdt = psdt;
    req.raw_prp = raw_prp;
    req.raw_prp1 = raw_prp1;
    req.raw_prp2 = raw_prp2;
    req.bad_entry = bad_entry;
    req.exp_sc = exp_sc;
    req.exp_status = exp_status;
    req.ring = ring;
    req.cdw10 = cdw10;
    req.cdw11 = cdw11;
    req.data_error = data_error;
    call(req, cid, data);
  endtask

  task automatic bar_write(input logic [15:0] addr, input logic [31:0] value);
    req_t req;
    int unused;
    logic [31:0] data;
    req = blank_req(REQ_BAR_WRITE);
    req.arg[0] = int'(addr);
    req.data = value;
    call(req, unused, data);
  endtask

  task automatic bar_read(input logic [15:0] addr, output logic [31:0] value);
    req_t req;
    int   unused;
    req = blank_req(REQ_BAR_READ);
    req.arg[0] = int'(addr);
    call(req, unused, value);
  endtask

  task automatic ring_sq(input int q);
    req_t req;
    int unused;
    logic [31:0] data;
    req = blank_req(REQ_RING_SQ);
    req.arg[0] = q;
    call(req, unused, data);
  endtask

  task automatic wait_csts(input logic [31:0] mask, input logic [31:0] value, input int timeout,
                           output bit ok);
    req_t req;
    int result;
    logic [31:0] data;
    req = blank_req(REQ_WAIT_CSTS);
    req.mask = mask;
    req.data = value;
    req.arg[0] = timeout;
    call(req, result, data);
    ok = result != 0;
  endtask

  task automatic enable(input int admin_entries = 32, input bit wrr = 1'b0,
                        input bit program_admin = 1'b1, input int admin_cq_entries = 0,
                        output bit ok);
    req_t req;
    int result;
    logic [31:0] data;
    req = blank_req(REQ_ENABLE);
    req.arg[0] = admin_entries;
    req.arg[1] = int'(wrr);
    req.arg[2] = int'(program_admin);
    req.arg[3] = admin_cq_entries;
    call(req, result, data);
    ok = result != 0;
  endtask

  task automatic disable_ctrl(input bit wrr, input int timeout, output bit ok);
    req_t req;
    int result;
    logic [31:0] data;
    req = blank_req(REQ_DISABLE);
    req.arg[0] = int'(wrr);
    req.arg[1] = timeout;
    call(req, result, data);
    ok = result != 0;
  endtask

  task automatic create_io_queue(input int qid, input int entries, input int prio = 2,
                                 input int group = 0, input int vector = -1, input bit ien = 1'b1,
                                 input int cqid = -1, input int cq_size = 0);
    req_t req;
    int unused;
    logic [31:0] data;
    req = blank_req(REQ_CREATE);
    req.arg[0] = qid;
    req.arg[1] = entries;
    req.arg[2] = prio;
    req.arg[3] = group;
    req.arg[4] = vector;
    req.arg[5] = cqid;
    req.arg[6] = cq_size;
    req.data = 32'(ien);
    call(req, unused, data);
  endtask

  task automatic set_namespace(input int nsid, input longint unsigned blocks, input bit lba_4k,
                               input bit active = 1'b1);
    req_t req;
    int unused;
    logic [31:0] data;
    req = blank_req(REQ_NAMESPACE);
    req.arg[0] = nsid;
    req.wide = blocks;
    req.data = {30'b0, active, lba_4k};
    call(req, unused, data);
  endtask

  task automatic wait_idle(input int timeout, output bit ok);
    req_t req;
    int result;
    logic [31:0] data;
    req = blank_req(REQ_WAIT_IDLE);
    req.arg[0] = timeout;
    call(req, result, data);
    ok = result != 0;
  endtask

  task automatic mask_msix(input int vector, input bit mask);
    req_t req;
    int unused;
    logic [31:0] data;
    req = blank_req(REQ_MASK_MSIX);
    req.arg[0] = vector;
    req.data = 32'(mask);
    call(req, unused, data);
  endtask

  // COMPLETIONS
  task automatic on_cqe_write(input int q, input int slot, input bit [127:0] cqe,
                              input logic [1:0] resp);
    int used;
    if (!cq_on[q]) begin
      okn_tb_top.tb_error($sformatf("CQE written to CQ %0d that is not created", q));
      return;
    end
    if (resp != AXI_RESP_OKAY) return;
    if (slot != cq_shadow_tail[q])
      okn_tb_top.tb_error(
          $sformatf("CQE on CQ %0d at slot %0d, expected slot %0d", q, slot, cq_shadow_tail[q]));
    if (cqe[112] != cq_shadow_phase[q])
      okn_tb_top.tb_error($sformatf("CQE on CQ %0d slot %0d with phase %0d", q, slot, cqe[112]));
    used = (cq_shadow_tail[q] - cq_head_db[q] + cq_entries[q]) % cq_entries[q];
    if (used >= cq_entries[q] - 1)
      okn_tb_top.tb_error($sformatf(
                          "CQE on full CQ %0d: slot %0d, head %0d, overwrites an unconsumed entry",
                          q,
                          slot,
                          cq_head_db[q]
                          ));
    cq_shadow_tail[q] = (slot + 1) % cq_entries[q];
    if (cq_shadow_tail[q] == 0) cq_shadow_phase[q] = ~cq_shadow_phase[q];
    if (int'(cqe[95:80]) < NUM_Q) sq_landed[int'(cqe[95:80])]++;
    okn_tb_top.u_ref.ref_cqe_seen(q, slot, cqe);
  endtask

  function automatic bit cqe_ready(int q);
    bit [127:0] cqe;
    cqe = okn_tb_top.u_mem.read_cqe(cq_base[q] + 16 * longint'(cq_head[q]));
    return cqe[112] == cq_phase[q];
  endfunction

  function automatic void consume_one(int q);
    bit [127:0] cqe;
    int sqid;
    int cid;
    int sqhd;
    int key;
    logic [14:0] status;
    cmd_rec_t rec;
    longint unsigned passed;

    cqe = okn_tb_top.u_mem.read_cqe(cq_base[q] + 16 * longint'(cq_head[q]));
    sqid = int'(cqe[95:80]);
    cid = int'(cqe[111:96]);
    sqhd = int'(cqe[79:64]);
    status = cqe[127:113];
    cq_head[q] = (cq_head[q] + 1) % cq_entries[q];
    if (cq_head[q] == 0) cq_phase[q] = ~cq_phase[q];

    if (sqid >= NUM_Q || !sq_on[sqid] || sq_cq[sqid] != q) begin
      okn_tb_top.tb_error($sformatf("CQE on CQ %0d names SQ %0d cid %0d", q, sqid, cid));
      return;
    end
    key = cmd_key(sqid, cid);
    if (!cmds.exists(key)) begin
      okn_tb_top.tb_error(
          $sformatf("CQE on CQ %0d for SQ %0d cid %0d that is not outstanding", q, sqid, cid));
      return;
    end
    rec = cmds[key];
    if ((status & rec.exp_mask) != (rec.exp_status & rec.exp_mask))
      okn_tb_top.tb_error($sformatf(
                          "SQ %0d cid %0d opcode %0h: status %h, expected %h (mask %h)",
                          sqid,
                          cid,
                          rec.opcode,
                          status,
                          rec.exp_status,
                          rec.exp_mask
                          ));
    if (rec.opcode != OPC_READ && rec.opcode != OPC_WRITE && rec.opcode != OPC_FLUSH &&
        cqe[31:0] != okn_tb_top.u_fw.dw0_for(
            cid
        ))
      okn_tb_top.tb_error($sformatf("SQ %0d cid %0d DW0 %h", sqid, cid, cqe[31:0]));
    // SQHD lies past the entry itself and not past the tail the host had written. The host never
    // writes more than size minus one entries past the last SQHD it saw, so the ring position
    // names exactly one count of passed entries.
    passed = sq_passed[sqid] + longint'((sqhd - int'(sq_passed[sqid] % longint'(sq_entries[sqid])) +
                                         sq_entries[sqid]) % sq_entries[sqid]);
    if (sqhd >= sq_entries[sqid] || passed > sq_written[sqid] || passed <= rec.position)
      okn_tb_top.tb_error($sformatf(
                          "SQ %0d cid %0d index %0d entry %0d: SQHD %0d outside, %0d written, %0d passed before",
                          sqid,
                          cid,
                          rec.sq_index,
                          rec.position,
                          sqhd,
                          sq_written[sqid],
                          sq_passed[sqid]
                          ));
    else begin
      sq_passed[sqid] = passed;
      sq_head[sqid]   = sqhd;
    end
    if (rec.data_check && status == 0) check_pattern(key);
    release_pages(key);
    okn_tb_top.u_mem.ord_drop(key);
    cmds.delete(key);
    sq_outstanding[sqid]--;
    completed++;
    sq_done[sqid]++;
    sq_lat_sum[sqid] += cycle - rec.submit_cycle;
    if (cycle - rec.submit_cycle > sq_lat_max[sqid]) sq_lat_max[sqid] = cycle - rec.submit_cycle;
  endfunction

  // CQ CONSUMER
  initial begin
    forever begin
      @(posedge clk);
      if (rst_n && consumer_on) begin
        for (int q = 0; q < NUM_Q; q++) begin
          int taken;
          if (!cq_on[q] || cq_mode[q] == CQ_HOLD || cycle < cq_next_cycle[q]) continue;
          taken = 0;
          while (cq_on[q] && cqe_ready(
              q
          ) && (cq_mode[q] != CQ_ONE || taken == 0)) begin
            consume_one(q);
            taken++;
          end
          if (taken != 0) begin
            ring_cq(q);
            if (cq_mode[q] == CQ_ONE) cq_next_cycle[q] = cycle + longint'(cq_delay[q]);
          end
        end
      end
    end
  end

  // WAITS
  task automatic wait_idle_now(input int timeout, output bit ok);
    longint unsigned start;
    start = cycle;
    while (cmds.size() != 0 && cycle - start < longint'(timeout)) @(posedge clk);
    ok = cmds.size() == 0;
    if (!ok) begin
      int key;
      okn_tb_top.tb_error($sformatf(
                          "%0d commands still outstanding after %0d cycles", cmds.size(), timeout));
      if (cmds.first(key)) begin
        for (int i = 0; i < 8; i++) begin
          $display("  outstanding sqid %0d cid %0d opcode %0h index %0d", cmds[key].sqid,
                   cmds[key].cid, cmds[key].opcode, cmds[key].sq_index);
          if (!cmds.next(key)) break;
        end
      end
    end
  endtask

  function automatic int outstanding_on(int q);
    int key;
    int count;
    count = 0;
    if (cmds.first(key)) begin
      do if (cmds[key].sqid == q) count++; while (cmds.next(key));
    end
    return count;
  endfunction

  function automatic void reset_state();
    for (int q = 0; q < NUM_Q; q++) begin
      sq_on[q] = 1'b0;
      cq_on[q] = 1'b0;
      cq_mode[q] = CQ_BATCH;
      cq_delay[q] = 0;
      cq_next_cycle[q] = 0;
      msix_seen[q] = 0;
      msix_ready[q] = 1'b0;
      sq_next_cid[q] = 0;
      sq_reuse[q] = 1'b0;
      sq_done[q] = 0;
      sq_lat_sum[q] = 0;
      sq_lat_max[q] = 0;
    end
  endfunction

  initial begin
    reset_state();
    host_bar_awvalid = 1'b0;
    host_bar_wvalid = 1'b0;
    host_bar_bready = 1'b0;
    host_bar_arvalid = 1'b0;
    host_bar_rready = 1'b0;
    host_bar_aw = '0;
    host_bar_w = '0;
    host_bar_ar = '0;
  end

endmodule
