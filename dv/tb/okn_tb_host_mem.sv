// Host memory and PCIe bridge model on the DMA master port.
module okn_tb_host_mem
  import okn_pkg::*;
(
    input  logic    clk,
    input  logic    rst_n,
    input  logic    dma_host_awvalid,
    output logic    host_dma_awready,
    input  axi_ax_t dma_host_aw,
    input  logic    dma_host_wvalid,
    output logic    host_dma_wready,
    input  axi_w_t  dma_host_w,
    output logic    host_dma_bvalid,
    input  logic    dma_host_bready,
    output axi_b_t  host_dma_b,
    input  logic    dma_host_arvalid,
    output logic    host_dma_arready,
    input  axi_ax_t dma_host_ar,
    output logic    host_dma_rvalid,
    input  logic    dma_host_rready,
    output axi_r_t  host_dma_r
);

  localparam longint unsigned MSIX_BASE = 64'h0000_0000_FEE0_0000;
  localparam int unsigned NUM_IDS = 256;
  localparam int unsigned NUM_CQS = MAX_IO_QUEUES + 1;

  // STORAGE
  bit [255:0] lines[longint unsigned];
  bit [31:0] written[longint unsigned];  // bytes a write has reached
  bit [7:0] written_id[longint unsigned];  // AWID of the last write to a line

  // TIMING KNOBS
  int ar_ready_pct = 100;
  int r_idle_pct = 0;
  int rd_lat_min = 10;
  int rd_lat_max = 60;
  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  int b_lat_min = 2;
  int b_lat_max = 20;
  bit interleave = 1'b1;
  bit fixed_mode = 1'b0;
  int fixed_latency = 1150;

  // ERROR INJECTION
  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    bit is_write;
    logic [1:0] resp;
    int hits;  // remaining hits, negative for no limit
  } err_range_t;
  err_range_t err_ranges[$];

  // HELD READS: reads in a hold range wait until the test releases them
  localparam longint unsigned HOLD_DUE = 64'hFFFF_FFFF_0000_0000;
  longint unsigned hold_lo[$];
  longint unsigned hold_hi[$];

  // PRP LIST READS, logged while list_log_on is set
  bit list_log_on = 1'b0;
  longint unsigned list_log_addr[$];
  longint unsigned list_log_cycle[$];  // cycle of the testbench top

  // REGISTERED COMPLETION QUEUES
  bit cq_valid[NUM_CQS];
  longint unsigned cq_base[NUM_CQS];
  int cq_entries[NUM_CQS];
  int cq_vector[NUM_CQS];

  // ORDERING RECORDS: data ranges of outstanding Reads, keyed by sqid and cid
  int ord_count[int];
  longint unsigned ord_lo[longint];
  int ord_len[longint];

  // STATISTICS
  longint unsigned cycle;
  longint unsigned data_write_bytes;
  longint unsigned data_read_bytes;
  longint unsigned first_data_cycle;
  longint unsigned last_data_cycle;
  longint unsigned first_rdata_cycle;
  longint unsigned last_rdata_cycle;
  int reads_outstanding;
  int data_reads_outstanding;
  int max_data_reads_outstanding;
  longint unsigned data_reads_sum;  // data reads outstanding, summed over cycles
  int writes_outstanding;
  int cqe_count;
  int msix_count;
  int ord_passed;  // CQEs that found every listed data byte written ahead of them

  // MEMORY ACCESS
  function automatic void write_byte(longint unsigned addr, byte unsigned value);
    bit [255:0] line;
    line = lines.exists(addr >> 5) ? lines[addr>>5] : '0;
    line[(addr&31)*8+:8] = value;
    lines[addr>>5] = line;
  endfunction

  function automatic byte unsigned read_byte(longint unsigned addr);
    if (!lines.exists(addr >> 5)) return 8'h00;
    return lines[addr>>5][(addr&31)*8+:8];
  endfunction

  function automatic void write_dword(longint unsigned addr, bit [31:0] value);
    bit [255:0] line;
    line = lines.exists(addr >> 5) ? lines[addr>>5] : '0;
    line[(addr&28)*8+:32] = value;
    lines[addr>>5] = line;
  endfunction

  function automatic bit [31:0] read_dword(longint unsigned addr);
    if (!lines.exists(addr >> 5)) return 32'h0;
    return lines[addr>>5][(addr&28)*8+:32];
  endfunction

  function automatic void write_qword(longint unsigned addr, bit [63:0] value);
    write_dword(addr, value[31:0]);
    write_dword(addr + 4, value[63:32]);
  endfunction

  function automatic bit [63:0] read_qword(longint unsigned addr);
    return {read_dword(addr + 4), read_dword(addr)};
  endfunction

  function automatic void write_line(longint unsigned addr, bit [255:0] value);
    lines[addr>>5] = value;
  endfunction

  function automatic bit [255:0] read_line(longint unsigned addr);
    if (!lines.exists(addr >> 5)) return '0;
    return lines[addr>>5];
  endfunction

  function automatic bit [127:0] read_cqe(longint unsigned addr);
    bit [255:0] line;
    line = read_line(addr);
    return addr[4] ? line[255:128] : line[127:0];
  endfunction

  function automatic void free_range(longint unsigned addr, longint unsigned bytes);
    for (longint unsigned line = addr >> 5; line < (addr + bytes + 31) >> 5; line++) begin
      lines.delete(line);
      written.delete(line);
      written_id.delete(line);
    end
  endfunction

  // TEST CONFIGURATION
  function automatic void add_error(longint unsigned lo, longint unsigned bytes, bit is_write,
                                    logic [1:0] resp, int hits);
    err_range_t range;
    range.lo = lo;
    range.hi = lo + bytes;
    range.is_write = is_write;
    range.resp = resp;
    range.hits = hits;
    err_ranges.push_back(range);
  endfunction

  function automatic void clear_errors();
    err_ranges.delete();
  endfunction

  function automatic void add_hold(longint unsigned lo, longint unsigned bytes);
    hold_lo.push_back(lo);
    hold_hi.push_back(lo + bytes);
  endfunction

  function automatic bit in_hold(longint unsigned addr);
    foreach (hold_lo[i]) if (addr >= hold_lo[i] && addr < hold_hi[i]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int held_reads();
    int count;
    count = 0;
    for (int id = 0; id < NUM_IDS; id++) begin
      foreach (rd_q[id][i]) if (rd_q[id][i].due == HOLD_DUE) count++;
    end
    return count;
  endfunction

  // The ranges go, and every held read becomes due after a normal latency.
  function automatic void release_holds();
    hold_lo.delete();
    hold_hi.delete();
    for (int id = 0; id < NUM_IDS; id++) begin
      foreach (rd_q[id][i]) begin
        if (rd_q[id][i].due == HOLD_DUE)
          rd_q[id][i].due = cycle + longint'(rand_range(rd_lat_min, rd_lat_max));
      end
    end
  endfunction

  function automatic void register_cq(int qid, longint unsigned base, int entries, int vector);
    cq_valid[qid] = 1'b1;
    cq_base[qid] = base;
    cq_entries[qid] = entries;
    cq_vector[qid] = vector;
  endfunction

  function automatic void unregister_cq(int qid);
    cq_valid[qid] = 1'b0;
  endfunction

  function automatic int ord_key(int sqid, int cid);
    return (sqid << 16) | cid;
  endfunction

  // The driver lists the host byte ranges of a Read before it rings the doorbell.
  function automatic void ord_register(int sqid, int cid, longint unsigned lo, int bytes);
    int key;
    int index;
    key = ord_key(sqid, cid);
    if (!ord_count.exists(key)) ord_count[key] = 0;
    index = ord_count[key];
    ord_lo[longint'(key)*4096+index] = lo;
    ord_len[longint'(key)*4096+index] = bytes;
    ord_count[key] = index + 1;
    for (longint unsigned line = lo >> 5; line < (lo + bytes + 31) >> 5; line++) begin
      written.delete(line);
    end
  endfunction

  function automatic void ord_drop(int key);
    if (!ord_count.exists(key)) return;
    for (int i = 0; i < ord_count[key]; i++) begin
      ord_lo.delete(longint'(key) * 4096 + i);
      ord_len.delete(longint'(key) * 4096 + i);
    end
    ord_count.delete(key);
  endfunction

  // Every byte of every range must have been written, on the CQE's own AWID.
  function automatic void ord_check(int sqid, int cid, int awid);
    int key;
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned first;
    longint unsigned last;
    bit [31:0] need;
    key = ord_key(sqid, cid);
    if (!ord_count.exists(key)) return;
    for (int i = 0; i < ord_count[key]; i++) begin
      lo = ord_lo[longint'(key)*4096+i];
      hi = lo + longint'(ord_len[longint'(key)*4096+i]);
      for (longint unsigned line = lo >> 5; line < (hi + 31) >> 5; line++) begin
        first = (line << 5) < lo ? lo : (line << 5);
        last  = ((line << 5) + 32) > hi ? hi : ((line << 5) + 32);
        need  = '0;
        for (longint unsigned a = first; a < last; a++) need[a&31] = 1'b1;
        if (!written.exists(line) || (written[line] & need) != need) begin
          okn_tb_top.tb_error(
              $sformatf(
              "CQE sqid %0d cid %0d reached memory before its data at 0x%0h", sqid, cid, line << 5
              ));
          ord_drop(key);
          return;
        end
        if (written_id[line] != awid[7:0]) begin
          okn_tb_top.tb_error($sformatf(
                              "sqid %0d cid %0d data at 0x%0h on AWID %0d, CQE on AWID %0d",
                              sqid,
                              cid,
                              line << 5,
                              written_id[line],
                              awid
                              ));
          ord_drop(key);
          return;
        end
      end
    end
    ord_passed++;
    ord_drop(key);
  endfunction

  function automatic logic [1:0] range_resp(longint unsigned lo, longint unsigned hi, bit is_write);
    for (int i = 0; i < err_ranges.size(); i++) begin
      if (err_ranges[i].is_write == is_write && err_ranges[i].hits != 0 &&
          lo < err_ranges[i].hi && err_ranges[i].lo < hi) begin
        if (err_ranges[i].hits > 0) err_ranges[i].hits--;
        return err_ranges[i].resp;
      end
    end
    return AXI_RESP_OKAY;
  endfunction

  function automatic int rand_range(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int pct);
    return ($urandom % 100) < pct;
  endfunction

  // READ CHANNELS
  typedef struct {
    logic [7:0] id;
    longint unsigned addr;
    int len;
    int beat;
    longint unsigned due;
    longint unsigned seq;
    logic [1:0] resp;
  } rd_burst_t;

  rd_burst_t rd_q[NUM_IDS][$];
  longint unsigned ar_seq;
  int r_current;  // ID whose burst is being returned, -1 when free

  function automatic void check_ax(axi_ax_t ax, bit is_write);
    longint unsigned start;
    string name;
    name  = is_write ? "AW" : "AR";
    start = ax.addr & ~64'd31;
    if (ax.size != AXI_SIZE_32B || ax.burst != AXI_BURST_INCR)
      okn_tb_top.tb_error($sformatf("%s size %0d burst %0d", name, ax.size, ax.burst));
    if (ax.cache != 4'b0011 || ax.prot != 3'b000)
      okn_tb_top.tb_error($sformatf("%s cache %b prot %b", name, ax.cache, ax.prot));
    if ((start & 64'hFFF) + 32 * (longint'(ax.len) + 1) > 4096)
      okn_tb_top.tb_error(
          $sformatf("%s id %0h addr 0x%0h len %0d crosses 4 KB", name, ax.id, ax.addr, ax.len));
  endfunction

  function automatic void accept_ar(axi_ax_t ar);
    rd_burst_t burst;
    longint unsigned start;
    check_ax(ar, 1'b0);
    start = ar.addr & ~64'd31;
    case (ar.id[7:6])
      RD_SRC_FETCH: begin
        if (ar.len < 1 || ar.len > 15 || ar.addr[5:0] != 0)
          okn_tb_top.tb_error($sformatf("fetch AR addr 0x%0h len %0d", ar.addr, ar.len));
      end
      RD_SRC_PRP: begin
        if (ar.len != 1 || ar.addr[5:0] != 0)
          okn_tb_top.tb_error($sformatf("PRP list AR addr 0x%0h len %0d", ar.addr, ar.len));
        if (list_log_on) begin
          list_log_addr.push_back(ar.addr);
          list_log_cycle.push_back(okn_tb_top.cycle);
        end
      end
      RD_SRC_DATA: begin
        if ((start & 64'h1FF) + 32 * (longint'(ar.len) + 1) > 512)
          okn_tb_top.tb_error($sformatf(
                              "data AR addr 0x%0h len %0d crosses 512 bytes", ar.addr, ar.len));
        data_reads_outstanding++;
        if (data_reads_outstanding > max_data_reads_outstanding)
          max_data_reads_outstanding = data_reads_outstanding;
      end
      default: okn_tb_top.tb_error($sformatf("AR with source 3, id %0h", ar.id));
    endcase
    // A fetch past a page end is two reads on one ID, the second at that page end.
    if (rd_q[ar.id].size() != 0 && !(ar.id[7:6] == RD_SRC_FETCH && rd_q[ar.id].size() == 1
        && start == rd_q[ar.id][0].addr + 32 * (longint'(rd_q[ar.id][0].len) + 1)
        && start[11:0] == 0))
      okn_tb_top.tb_error($sformatf("ARID %0h reused while outstanding", ar.id));
    burst.id   = ar.id;
    burst.addr = ar.addr;
    burst.len  = int'(ar.len);
    burst.beat = 0;
    burst.seq  = ar_seq++;
    burst.due  = cycle + longint'(fixed_mode ? fixed_latency : rand_range(rd_lat_min, rd_lat_max));
    if (rd_q[ar.id].size() != 0 && burst.due < rd_q[ar.id][$].due) burst.due = rd_q[ar.id][$].due;
    if (in_hold(ar.addr)) burst.due = HOLD_DUE;
    burst.resp = range_resp(ar.addr, start + 32 * (longint'(ar.len) + 1), 1'b0);
    rd_q[ar.id].push_back(burst);
    reads_outstanding++;
  endfunction

  function automatic int pick_read();
    int best;
    int count;
    best  = -1;
    count = 0;
    if (r_current >= 0 && (!interleave || fixed_mode)) return r_current;
    for (int id = 0; id < NUM_IDS; id++) begin
      if (rd_q[id].size() != 0 && rd_q[id][0].due <= cycle + 1) begin
        if (fixed_mode) begin
          if (best < 0 || rd_q[id][0].seq < rd_q[best][0].seq) best = id;
        end else begin
          count++;
          if (($urandom % count) == 0) best = id;
        end
      end
    end
    return best;
  endfunction

  function automatic axi_r_t make_beat(int id);
    axi_r_t beat;
    rd_burst_t burst;
    burst = rd_q[id][0];
    beat.id = burst.id;
    beat.data = read_line((burst.addr & ~64'd31) + 32 * longint'(burst.beat));
    beat.resp = burst.resp;
    beat.last = (burst.beat == burst.len);
    if (burst.resp != AXI_RESP_OKAY) beat.data = {8{32'hDEAD_BEEF}};
    return beat;
  endfunction

  // WRITE CHANNELS
  typedef struct {
    logic [7:0] id;
    longint unsigned addr;
    int len;
    int beat;
    logic [1:0] resp;
  } wr_burst_t;

  typedef struct {
    logic [7:0] id;
    logic [1:0] resp;
    longint unsigned due;
  } b_rec_t;

  wr_burst_t aw_q[$];
  int aw_pending;
  b_rec_t b_q[NUM_IDS][$];
  logic w_ready_q;

  assign host_dma_wready = w_ready_q && (aw_pending != 0 || (dma_host_awvalid && host_dma_awready));

  function automatic int cq_of(longint unsigned addr);
    for (int q = 0; q < NUM_CQS; q++) begin
      if (cq_valid[q] && addr >= cq_base[q] && addr < cq_base[q] + 16 * longint'(cq_entries[q]))
        return q;
    end
    return -1;
  endfunction

  task automatic finish_write(input wr_burst_t burst, input bit [255:0] data,
                              input bit [31:0] strb);
    int q;
    int slot;
    bit [127:0] cqe;
    bit [31:0] message;
    q = cq_of(burst.addr);
    if (q >= 0) begin
      slot = int'((burst.addr - cq_base[q]) >> 4);
      if (burst.len != 0 || burst.addr[3:0] != 0 || strb != (32'hFFFF << (burst.addr[4] * 16)))
        okn_tb_top.tb_error($sformatf(
                            "CQE write addr 0x%0h len %0d strb %h", burst.addr, burst.len, strb));
      cqe = burst.addr[4] ? data[255:128] : data[127:0];
      if (burst.id != 8'(cq_vector[q] % 16))
        okn_tb_top.tb_error($sformatf(
                            "CQE on CQ %0d with AWID %0d, vector %0d", q, burst.id, cq_vector[q]));
      if (cqe[127:113] == 0) ord_check(int'(cqe[95:80]), int'(cqe[111:96]), int'(burst.id));
      else ord_drop(ord_key(int'(cqe[95:80]), int'(cqe[111:96])));
      cqe_count++;
      okn_tb_top.u_drv.on_cqe_write(q, slot, cqe, burst.resp);
    end else if (burst.addr >= MSIX_BASE && burst.addr < MSIX_BASE + 16 * NUM_CQS) begin
      if (burst.len != 0 || strb != (32'hF << burst.addr[4:0]))
        okn_tb_top.tb_error($sformatf(
                            "MSI-X write addr 0x%0h len %0d strb %h", burst.addr, burst.len, strb));
      message = data[burst.addr[4:2]*32+:32];
      if (burst.id != 8'(message % 16))
        okn_tb_top.tb_error($sformatf("MSI-X vector %0d on AWID %0d", message, burst.id));
      msix_count++;
      okn_tb_top.u_drv.on_msix(int'(message), burst.addr);
    end
  endtask

  task automatic accept_w(input axi_w_t w);
    wr_burst_t burst;
    longint unsigned beat_addr;
    int bytes;
    if (aw_q.size() == 0) begin
      okn_tb_top.tb_error("W beat with no AW");
      return;
    end
    burst = aw_q[0];
    beat_addr = (burst.addr & ~64'd31) + 32 * longint'(burst.beat);
    if (burst.beat == 0 && (w.strb & ~(32'hFFFF_FFFF << burst.addr[4:0])) != 0)
      okn_tb_top.tb_error($sformatf("WSTRB %h below AW address 0x%0h", w.strb, burst.addr));
    if (w.last != (burst.beat == burst.len))
      okn_tb_top.tb_error($sformatf(
                          "WLAST %0d on beat %0d of AWLEN %0d, addr 0x%0h",
                          w.last,
                          burst.beat,
                          burst.len,
                          burst.addr
                          ));
    bytes = $countones(w.strb);
    if (bytes == 0) okn_tb_top.tb_error($sformatf("W beat with no strobes, addr 0x%0h", beat_addr));
    if (burst.resp == AXI_RESP_OKAY) begin
      bit [255:0] line;
      line = lines.exists(beat_addr >> 5) ? lines[beat_addr>>5] : '0;
      for (int b = 0; b < 32; b++) if (w.strb[b]) line[b*8+:8] = w.data[b*8+:8];
      lines[beat_addr>>5] = line;
    end
    written[beat_addr>>5] = (written.exists(beat_addr >> 5) ? written[beat_addr>>5] : '0) | w.strb;
    written_id[beat_addr>>5] = burst.id;
    if (cq_of(
            burst.addr
        ) < 0 && !(burst.addr >= MSIX_BASE && burst.addr < MSIX_BASE + 16 * NUM_CQS)) begin
      data_write_bytes += longint'(bytes);
      if (first_data_cycle == 0) first_data_cycle = cycle;
      last_data_cycle = cycle;
    end
    if (burst.beat == burst.len || w.last) begin
      b_rec_t b;
      finish_write(burst, w.data, w.strb);
      b.id   = burst.id;
      b.resp = burst.resp;
      b.due  = cycle + longint'(rand_range(b_lat_min, b_lat_max));
      if (b_q[b.id].size() != 0 && b.due < b_q[b.id][$].due) b.due = b_q[b.id][$].due;
      b_q[b.id].push_back(b);
      void'(aw_q.pop_front());
      aw_pending--;
    end else begin
      aw_q[0].beat++;
    end
  endtask

  function automatic void accept_aw(axi_ax_t aw);
    wr_burst_t burst;
    longint unsigned start;
    check_ax(aw, 1'b1);
    if (aw.id[7:4] != 0) okn_tb_top.tb_error($sformatf("AWID %0h has bits 7:4 set", aw.id));
    start = aw.addr & ~64'd31;
    burst.id = aw.id;
    burst.addr = aw.addr;
    burst.len = int'(aw.len);
    burst.beat = 0;
    burst.resp = range_resp(aw.addr, start + 32 * (longint'(aw.len) + 1), 1'b1);
    aw_q.push_back(burst);
    aw_pending++;
    writes_outstanding++;
  endfunction

  function automatic int pick_b();
    int best;
    int count;
    best  = -1;
    count = 0;
    for (int id = 0; id < 16; id++) begin
      if (b_q[id].size() != 0 && b_q[id][0].due <= cycle + 1) begin
        count++;
        if (($urandom % count) == 0) best = id;
      end
    end
    return best;
  endfunction

  function automatic void reset_channels();
    for (int id = 0; id < NUM_IDS; id++) begin
      rd_q[id].delete();
      b_q[id].delete();
    end
    aw_q.delete();
    aw_pending = 0;
    r_current = -1;
    reads_outstanding = 0;
    data_reads_outstanding = 0;
    writes_outstanding = 0;
  endfunction

  function automatic void clear_stats();
    data_write_bytes = 0;
    data_read_bytes = 0;
    first_data_cycle = 0;
    last_data_cycle = 0;
    first_rdata_cycle = 0;
    last_rdata_cycle = 0;
    max_data_reads_outstanding = 0;
    data_reads_sum = 0;
  endfunction

  // CHANNEL PROCESS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_dma_awready <= 1'b0;
      w_ready_q <= 1'b0;
      host_dma_bvalid <= 1'b0;
      host_dma_b <= '0;
      host_dma_arready <= 1'b0;
      host_dma_rvalid <= 1'b0;
      host_dma_r <= '0;
      reset_channels();
      cycle <= cycle + 1;
    end else begin
      int pick;
      cycle <= cycle + 1;

      // write address and data, AW first so a same-cycle W finds its burst
      if (dma_host_awvalid && host_dma_awready) accept_aw(dma_host_aw);
      if (dma_host_wvalid && host_dma_wready) accept_w(dma_host_w);
      host_dma_awready <= fixed_mode ? 1'b1 : chance(aw_ready_pct);
      w_ready_q <= fixed_mode ? 1'b1 : chance(w_ready_pct);

      // write response
      if (host_dma_bvalid && dma_host_bready) begin
        void'(b_q[host_dma_b.id].pop_front());
        writes_outstanding--;
        host_dma_bvalid <= 1'b0;
      end
      if (!host_dma_bvalid || dma_host_bready) begin
        pick = pick_b();
        if (pick >= 0) begin
          host_dma_bvalid <= 1'b1;
          host_dma_b.id   <= b_q[pick][0].id;
          host_dma_b.resp <= b_q[pick][0].resp;
        end else begin
          host_dma_bvalid <= 1'b0;
        end
      end

      // read address
      if (dma_host_arvalid && host_dma_arready) accept_ar(dma_host_ar);
      data_reads_sum += longint'(data_reads_outstanding);
      host_dma_arready <= fixed_mode ? 1'b1 : chance(ar_ready_pct);

      // read data, one beat per cycle from any ID whose head burst is due
      if (host_dma_rvalid && dma_host_rready) begin
        int id;
        id = int'(host_dma_r.id);
        if (host_dma_r.id[7:6] == RD_SRC_DATA) begin
          data_read_bytes += 32;
          if (first_rdata_cycle == 0) first_rdata_cycle = cycle;
          last_rdata_cycle = cycle;
        end
        if (rd_q[id][0].beat == rd_q[id][0].len) begin
          void'(rd_q[id].pop_front());
          reads_outstanding--;
          if (host_dma_r.id[7:6] == RD_SRC_DATA) data_reads_outstanding--;
          r_current = -1;
        end else begin
          rd_q[id][0].beat++;
          r_current = id;
        end
      end
      if (!host_dma_rvalid || dma_host_rready) begin
        pick = (!fixed_mode && chance(r_idle_pct) && r_current < 0) ? -1 : pick_read();
        if (pick >= 0 && rd_q[pick].size() != 0 && rd_q[pick][0].due <= cycle + 1) begin
          host_dma_rvalid <= 1'b1;
          host_dma_r <= make_beat(pick);
        end else begin
          host_dma_rvalid <= 1'b0;
        end
      end
    end
  end

endmodule
