// Firmware model on the mailbox slave.
module okn_tb_fw
  import okn_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    output logic           fw_mbx_awvalid,
    input  logic           mbx_fw_awready,
    output axil_ax_t       fw_mbx_aw,
    output logic           fw_mbx_wvalid,
    input  logic           mbx_fw_wready,
    output axil_w_t        fw_mbx_w,
    input  logic           mbx_fw_bvalid,
    output logic           fw_mbx_bready,
    input  logic     [1:0] mbx_fw_bresp,
    output logic           fw_mbx_arvalid,
    input  logic           mbx_fw_arready,
    output axil_ax_t       fw_mbx_ar,
    input  logic           mbx_fw_rvalid,
    output logic           fw_mbx_rready,
    input  axil_r_t        mbx_fw_r,
    input  logic           mbx_fw_irq
);

  // MAILBOX MAP
  localparam logic [15:0] MBX_VERSION = 16'h000;
  localparam logic [15:0] MBX_IRQ_STATUS = 16'h004;
  localparam logic [15:0] MBX_IRQ_ENABLE = 16'h008;
  localparam logic [15:0] MBX_FWD_POP = 16'h010;
  localparam logic [15:0] MBX_FWD_COUNT = 16'h014;
  localparam logic [15:0] MBX_FW_HELD = 16'h018;
  localparam logic [15:0] MBX_EVT_POP = 16'h020;
  localparam logic [15:0] MBX_EVT_COUNT = 16'h024;
  localparam logic [15:0] MBX_CPL_DW0 = 16'h030;
  localparam logic [15:0] MBX_CPL_POST = 16'h034;
  localparam logic [15:0] MBX_CTRL_ACK = 16'h040;
  localparam logic [15:0] MBX_Q_QID = 16'h050;
  localparam logic [15:0] MBX_Q_BASE_LO = 16'h054;
  localparam logic [15:0] MBX_Q_BASE_HI = 16'h058;
  localparam logic [15:0] MBX_Q_SIZE = 16'h05C;
  localparam logic [15:0] MBX_Q_ATTR = 16'h060;
  localparam logic [15:0] MBX_Q_CMD = 16'h064;
  localparam logic [15:0] MBX_Q_INFLIGHT = 16'h068;
  localparam logic [15:0] MBX_ARB_CFG = 16'h070;
  localparam logic [15:0] MBX_GRP_SEL = 16'h080;
  localparam logic [15:0] MBX_GRP_T_PEAK = 16'h084;
  localparam logic [15:0] MBX_NS_SEL = 16'h0A0;
  localparam logic [15:0] MBX_NS_SIZE_LO = 16'h0A4;
  localparam logic [15:0] MBX_NS_SIZE_HI = 16'h0A8;
  localparam logic [15:0] MBX_NS_ATTR = 16'h0AC;
  localparam logic [15:0] MBX_VEC_SEL = 16'h0B0;
  localparam logic [15:0] MBX_VEC_COAL = 16'h0B4;
  localparam logic [15:0] MBX_INTR_TICK = 16'h0B8;
  localparam logic [15:0] MBX_SLOT_LIMITS = 16'h0C0;
  localparam logic [15:0] MBX_WIN_TAG = 16'h100;
  localparam logic [15:0] MBX_WIN_DATA = 16'h140;

  localparam logic [14:0] STATUS_INVALID_OPCODE = {1'b1, 6'b0, SC_INVALID_OPCODE};

  // TIMING KNOBS
  int gap_max = 2;
  int bready_pct = 80;
  int lat_min = 5;
  int lat_max = 80;
  int retry_delay = 40;
  int ack_delay = 30;
  int poll_period = 0;  // 0 waits for the interrupt
  bit auto_on = 1'b0;
  bit auto_ack = 1'b1;

  // FIRMWARE STATE
  typedef struct {
    int tag;
    longint unsigned due;
    logic [14:0] status;
    logic [31:0] dw0;
    logic [7:0] opcode;
    int cid;
  } pending_t;

  pending_t pending[$];
  pending_t held[$];  // taken and never completed, as firmware keeps an AER
  bit hold_opcode[256];
  fw_event_t events[$];
  longint unsigned cycle;
  longint unsigned reset_ack_due;
  longint unsigned shutdown_ack_due;
  bit reset_ack_owed;
  bit shutdown_ack_owed;
  int forwarded;
  int posted;
  int refused;
  int acks_sent;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic int rand_range(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  // Admin commands that complete with no data; every other opcode is refused.
  function automatic logic [14:0] status_for(logic [7:0] opcode);
    case (opcode)
      8'h02, 8'h06, 8'h09, 8'h0A: return '0;
      default: return STATUS_INVALID_OPCODE;
    endcase
  endfunction

  function automatic logic [31:0] dw0_for(int cid);
    return {16'hA5A5, 16'(cid)};
  endfunction

  function automatic int event_count(event_kind_e kind);
    int count;
    count = 0;
    foreach (events[i]) if (events[i].kind == kind) count++;
    return count;
  endfunction

  // MAILBOX MASTER
  bit mbx_busy;

  task automatic mbx_lock();
    while (mbx_busy) @(posedge clk);
    mbx_busy = 1'b1;
  endtask

  task automatic mbx_write(input logic [15:0] addr, input logic [31:0] data,
                           output logic [1:0] resp);
    int aw_wait;
    int w_wait;
    bit aw_done;
    bit w_done;
    mbx_lock();
    aw_wait = rand_range(0, gap_max);
    w_wait  = rand_range(0, gap_max);
    aw_done = 1'b0;
    w_done  = 1'b0;
    while (!aw_done || !w_done) begin
      if (!aw_done && aw_wait == 0) begin
        fw_mbx_awvalid <= 1'b1;
        fw_mbx_aw.addr <= addr;
        fw_mbx_aw.prot <= 3'b000;
      end
      if (!w_done && w_wait == 0) begin
        fw_mbx_wvalid <= 1'b1;
        fw_mbx_w.data <= data;
        fw_mbx_w.strb <= 4'hF;
      end
      @(posedge clk);
      if (fw_mbx_awvalid && mbx_fw_awready) begin
        aw_done = 1'b1;
        fw_mbx_awvalid <= 1'b0;
      end
      if (fw_mbx_wvalid && mbx_fw_wready) begin
        w_done = 1'b1;
        fw_mbx_wvalid <= 1'b0;
      end
      if (aw_wait > 0) aw_wait--;
      if (w_wait > 0) w_wait--;
    end
    fw_mbx_bready <= ($urandom % 100) < bready_pct;
    forever begin
      @(posedge clk);
      if (mbx_fw_bvalid && fw_mbx_bready) break;
      fw_mbx_bready <= ($urandom % 100) < bready_pct;
    end
    fw_mbx_bready <= 1'b0;
    resp = mbx_fw_bresp;
    mbx_busy = 1'b0;
  endtask

  task automatic mbx_read(input logic [15:0] addr, output logic [31:0] data);
    mbx_lock();
    repeat (rand_range(0, gap_max)) @(posedge clk);
    fw_mbx_arvalid <= 1'b1;
    fw_mbx_ar.addr <= addr;
    fw_mbx_ar.prot <= 3'b000;
    forever begin
      @(posedge clk);
      if (fw_mbx_arvalid && mbx_fw_arready) break;
    end
    fw_mbx_arvalid <= 1'b0;
    fw_mbx_rready  <= ($urandom % 100) < bready_pct;
    forever begin
      @(posedge clk);
      if (mbx_fw_rvalid && fw_mbx_rready) break;
      fw_mbx_rready <= ($urandom % 100) < bready_pct;
    end
    fw_mbx_rready <= 1'b0;
    data = mbx_fw_r.data;
    if (mbx_fw_r.resp != AXI_RESP_OKAY)
      okn_tb_top.tb_error($sformatf("mailbox read 0x%0h answered %0d", addr, mbx_fw_r.resp));
    mbx_busy = 1'b0;
  endtask

  task automatic mbx_set(input logic [15:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    mbx_write(addr, data, resp);
    if (resp != AXI_RESP_OKAY)
      okn_tb_top.tb_error($sformatf("mailbox write 0x%0h answered %0d", addr, resp));
  endtask

  task automatic mbx_idle();
    fw_mbx_awvalid <= 1'b0;
    fw_mbx_wvalid  <= 1'b0;
    fw_mbx_bready  <= 1'b0;
    fw_mbx_arvalid <= 1'b0;
    fw_mbx_rready  <= 1'b0;
    fw_mbx_aw      <= '0;
    fw_mbx_w       <= '0;
    fw_mbx_ar      <= '0;
    mbx_busy = 1'b0;
  endtask

  // CONFIGURATION SERVER
  // Tests and the host driver reach the mailbox through this queue, so the bus steps are
  // compiled once instead of at every call site.
  typedef struct {
    bit write;
    logic [15:0] addr;
    logic [31:0] data;
  } config_req_t;

  config_req_t config_q[$];
  int config_posted;
  int config_taken;
  int config_done;
  logic [31:0] config_result[int];

  task automatic config_access(input bit write, input logic [15:0] addr, input logic [31:0] value,
                               output logic [31:0] data);
    config_req_t req;
    int serial;
    req.write = write;
    req.addr  = addr;
    req.data  = value;
    config_q.push_back(req);
    config_posted++;
    serial = config_posted;
    wait (config_done >= serial);
    data = config_result[serial];
    config_result.delete(serial);
  endtask

  task automatic config_write(input logic [15:0] addr, input logic [31:0] value);
    logic [31:0] unused;
    config_access(1'b1, addr, value, unused);
  endtask

  task automatic config_read(input logic [15:0] addr, output logic [31:0] value);
    config_access(1'b0, addr, '0, value);
  endtask

  initial begin
    config_req_t req;
    logic [31:0] data;
    forever begin
      wait (config_taken != config_posted);
      req = config_q.pop_front();
      config_taken++;
      data = '0;
      if (req.write) mbx_set(req.addr, req.data);
      else mbx_read(req.addr, data);
      config_result[config_taken] = data;
      config_done = config_taken;
    end
  end

  // CONFIGURATION
  task automatic start();
    config_write(MBX_IRQ_ENABLE, 32'h3);
    auto_on = 1'b1;
  endtask

  task automatic queue_write(input int qid, input longint unsigned base, input int entries,
                             input logic [31:0] attr, input logic [31:0] command);
    config_write(MBX_Q_QID, 32'(qid));
    config_write(MBX_Q_BASE_LO, base[31:0]);
    config_write(MBX_Q_BASE_HI, base[63:32]);
    config_write(MBX_Q_SIZE, 32'(entries - 1));
    config_write(MBX_Q_ATTR, attr);
    config_write(MBX_Q_CMD, command);
  endtask

  task automatic create_cq(input int qid, input longint unsigned base, input int entries,
                           input int vector, input bit ien);
    queue_write(qid, base, entries, (32'(vector) << 24) | (32'(ien) << 2),
                (32'd1 << 8) | 32'(QOP_CREATE));
  endtask

  task automatic create_sq(input int qid, input longint unsigned base, input int entries,
                           input int prio, input int cqid, input int group);
    queue_write(qid, base, entries, (32'(group) << 16) | (32'(cqid) << 8) | 32'(prio),
                32'(QOP_CREATE));
  endtask

  task automatic set_namespace(input int nsid, input longint unsigned blocks, input bit lba_4k,
                               input bit active);
    config_write(MBX_NS_SEL, 32'(nsid - 1));
    config_write(MBX_NS_SIZE_LO, blocks[31:0]);
    config_write(MBX_NS_SIZE_HI, {16'b0, blocks[47:32]});
    config_write(MBX_NS_ATTR, {30'b0, lba_4k, active});
  endtask

  task automatic set_group(input int group, input group_param_e param, input logic [31:0] value);
    config_write(MBX_GRP_SEL, 32'(group));
    config_write(MBX_GRP_T_PEAK + 16'(4 * int'(param)), value);
  endtask

  task automatic set_arb(input int high_weight, input int medium_weight, input int low_weight,
                         input int burst);
    config_write(MBX_ARB_CFG,
                 (32'(burst) << 24) | (32'(low_weight) << 16) | (32'(medium_weight) << 8) |
            32'(high_weight));
  endtask

  task automatic set_coalescing(input int vector, input int threshold, input int ticks);
    config_write(MBX_VEC_SEL, 32'(vector));
    config_write(MBX_VEC_COAL, (32'(ticks) << 8) | 32'(threshold));
  endtask

  task automatic queue_command(input int qid, input queue_op_e op, input bit is_cq);
    config_write(MBX_Q_QID, 32'(qid));
    config_write(MBX_Q_CMD, (32'(is_cq) << 8) | 32'(op));
  endtask

  task automatic queue_inflight(input int qid, output int count);
    logic [31:0] value;
    config_write(MBX_Q_QID, 32'(qid));
    config_read(MBX_Q_INFLIGHT, value);
    count = int'(value);
  endtask

  // FORWARDED COMMANDS
  task automatic take_tag(input int tag);
    logic [31:0] dword0;
    logic [31:0] value;
    pending_t entry;
    mbx_set(MBX_WIN_TAG, 32'(tag));
    mbx_read(MBX_WIN_DATA, dword0);
    for (int k = 1; k < 16; k++) mbx_read(MBX_WIN_DATA + 16'(4 * k), value);
    entry.tag = tag;
    entry.opcode = dword0[7:0];
    entry.cid = int'(dword0[31:16]);
    entry.status = status_for(dword0[7:0]);
    entry.dw0 = dw0_for(int'(dword0[31:16]));
    entry.due = cycle + longint'(rand_range(lat_min, lat_max));
    if (hold_opcode[entry.opcode]) held.push_back(entry);
    else pending.push_back(entry);
    forwarded++;
  endtask

  task automatic post_due();
    logic [1:0] resp;
    for (int i = 0; i < pending.size(); i++) begin
      if (pending[i].due > cycle) continue;
      mbx_set(MBX_CPL_DW0, pending[i].dw0);
      mbx_write(MBX_CPL_POST, (32'(pending[i].status) << 16) | 32'(pending[i].tag), resp);
      if (resp == AXI_RESP_OKAY) begin
        posted++;
        okn_tb_top.u_ref.ref_fw_cpl(-1, pending[i].cid, pending[i].status, pending[i].dw0);
        pending.delete(i);
      end else begin
        refused++;
        pending[i].due = cycle + longint'(retry_delay);
      end
      return;
    end
  endtask

  task automatic service();
    logic [31:0] status;
    logic [31:0] value;
    fw_event_t event_entry;
    mbx_read(MBX_IRQ_STATUS, status);
    if (status[0]) begin
      forever begin
        mbx_read(MBX_FWD_POP, value);
        if (!value[31]) break;
        take_tag(int'(value[9:0]));
      end
    end
    if (status[1]) begin
      forever begin
        mbx_read(MBX_EVT_POP, value);
        if (!value[31]) break;
        event_entry.kind = event_kind_e'(value[27:24]);
        event_entry.data = value[23:0];
        events.push_back(event_entry);
        if (event_entry.kind == EVT_CTRL_RESET) begin
          // Firmware drops what it holds, as the block clears the tags behind it.
          pending.delete();
          held.delete();
          reset_ack_owed = 1'b1;
          reset_ack_due  = cycle + longint'(ack_delay);
        end
        if (event_entry.kind == EVT_SHUTDOWN) begin
          shutdown_ack_owed = 1'b1;
          shutdown_ack_due  = cycle + longint'(ack_delay);
        end
      end
    end
  endtask

  initial begin
    fw_mbx_awvalid = 1'b0;
    fw_mbx_wvalid = 1'b0;
    fw_mbx_bready = 1'b0;
    fw_mbx_arvalid = 1'b0;
    fw_mbx_rready = 1'b0;
    fw_mbx_aw = '0;
    fw_mbx_w = '0;
    fw_mbx_ar = '0;
    forever begin
      @(posedge clk);
      if (!rst_n || !auto_on) continue;
      if (mbx_fw_irq || (poll_period > 0 && cycle % longint'(poll_period) == 0)) service();
      if (pending.size() != 0) post_due();
      if (auto_ack && reset_ack_owed && cycle >= reset_ack_due) begin
        reset_ack_owed = 1'b0;
        acks_sent++;
        mbx_set(MBX_CTRL_ACK, 32'h1);
      end
      if (auto_ack && shutdown_ack_owed && cycle >= shutdown_ack_due) begin
        shutdown_ack_owed = 1'b0;
        acks_sent++;
        mbx_set(MBX_CTRL_ACK, 32'h2);
      end
    end
  end

endmodule
