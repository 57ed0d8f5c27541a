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
  localparam logic [15:0] MBX_FW_SLOT_LIMIT = 16'h0C4;
  localparam logic [15:0] MBX_SLOT_ALLOC = 16'h180;
  localparam logic [15:0] MBX_SLOT_FREE = 16'h184;
  localparam logic [15:0] MBX_SLOT_HELD = 16'h188;
  localparam logic [15:0] MBX_SLOT_ROW = 16'h18C;
  localparam logic [15:0] MBX_TASK_XFER = 16'h190;
  localparam logic [15:0] MBX_TASK_OFFSET = 16'h194;
  localparam logic [15:0] MBX_TASK_LEN = 16'h198;
  localparam logic [15:0] MBX_TASK_POST = 16'h19C;
  localparam logic [15:0] MBX_TASK_BUSY = 16'h1A0;
  localparam logic [15:0] MBX_SLOT_DATA = 16'h1C0;

  localparam logic [14:0] STATUS_INVALID_OPCODE = {1'b1, 6'b0, SC_INVALID_OPCODE};
  localparam logic [14:0] STATUS_DATA_XFER_ERROR = {1'b1, 6'b0, SC_DATA_XFER_ERROR};
  localparam logic [14:0] STATUS_INVALID_PRP_OFFSET = {1'b1, 6'b0, SC_INVALID_PRP_OFFSET};

  // Admin opcodes with data that firmware serves once data_on is set
  localparam logic [7:0] OPC_GET_LOG_PAGE = 8'h02;
  localparam logic [7:0] OPC_IDENTIFY = 8'h06;
  localparam logic [7:0] OPC_IMAGE_DOWNLOAD = 8'h11;
  localparam logic [7:0] OPC_VENDOR_TO_DEVICE = 8'hC5;
  localparam logic [7:0] OPC_VENDOR_TO_HOST = 8'hC6;
  localparam logic [7:0] OPC_DELETE_SQ = 8'h00;
  localparam logic [7:0] OPC_CREATE_SQ = 8'h01;
  localparam logic [7:0] OPC_DELETE_CQ = 8'h04;
  localparam logic [7:0] OPC_CREATE_CQ = 8'h05;
  localparam int QUEUE_POLL_LIMIT = 2000;  // Q_INFLIGHT reads before a delete gives up

  localparam int TASK_RESULT_DONE = 0;
  localparam int TASK_RESULT_XFER_ERROR = 1;
  localparam int TASK_RESULT_PRP_OFFSET = 2;
  localparam int TASK_RESULT_DISCARDED = 3;
  localparam int NUM_DATA_WORKERS = 8;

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

  // DATA KNOBS
  bit data_on = 1'b0;
  int data_workers = 4;  // workers that take jobs, at most NUM_DATA_WORKERS
  int event_lat_min = 0;  // cycles from popping a task done event to acting on it
  int event_lat_max = 40;
  int alloc_retry = 30;
  int task_timeout = 400000;
  int slot_limit;  // FW_SLOT_LIMIT as last written
  bit alloc_strict = 1'b0;  // the FTL is within its share, so a zero below the limit is a fault
  int task_gap_min = 0;  // cycles before each task post
  int task_gap_max = 0;
  int back_step = 0;  // chunks a command takes last, so one task goes back in its list
  bit keep_slot = 1'b0;  // one slot and one fill for the whole command
  bit slot_pair = 1'b0;  // with keep_slot, two slots filled alike and used in turn
  bit pair_refill = 1'b0;  // with slot_pair, each slot filled with its own task's data
  int check_rows = 64;  // rows of a host-to-device slot read back after each task
  bit post_cache = 1'b0;  // TASK_XFER and TASK_LEN written only when they change
  bit queue_admin_on = 1'b0;  // Create and Delete I/O SQ and CQ served through Q_CMD

  // DATA STATE
  typedef struct {
    int serial;
    int tag;
    int cid;
    logic [7:0] opcode;
    bit to_host;
    int xfer;
    logic [63:0] prp1;
    logic [63:0] prp2;
    int epoch;
    int power_epoch;
    int back_step;
    bit keep_slot;
    bit slot_pair;
    bit pair_refill;
  } data_job_t;

  typedef struct {
    int slot;
    bit to_host;
    int result;
    longint unsigned due;
  } task_done_t;

  typedef struct {
    int tag;
    int offset;
    bit to_host;
    bit reload;  // first task of its command, or an offset not above the one before
    longint unsigned posted;
    longint unsigned done;  // cycle the done event was popped, 0 while in flight
  } task_log_t;

  data_job_t data_jobs[$];
  task_done_t done_by_tag[int][$];
  bit [31:0] worker_data[NUM_DATA_WORKERS][$];  // dwords a worker wrote into its slot
  bit data_busy;
  int reset_epoch;  // controller reset events seen
  int power_epoch;  // rst_n resets seen
  bit main_busy;  // the service loop is inside a mailbox sequence
  int job_serial;
  int slots_held;
  int last_slot;
  bit [MAX_SLOTS-1:0] task_slots;  // slots with a task posted and no done event popped yet
  int tasks_posted;
  int tasks_done;
  int tasks_discarded;
  int tasks_failed;
  int data_cmds_done;
  int alloc_zero;
  int alloc_zero_at_limit;
  int window_dwords_written;
  int window_dwords_checked;
  int window_mismatches;
  int workers_busy;
  task_log_t task_log[$];
  int task_log_open[int];  // log entry of the task in flight, by tag
  int task_xfer_written;
  int task_len_written;

  always @(posedge clk) cycle <= cycle + 1;

  // TASK_XFER and TASK_LEN reset under rst_n only
  always @(negedge rst_n) begin
    task_xfer_written = -1;
    task_len_written  = -1;
  end

  function automatic int rand_range(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  // Admin commands that complete with no data; every other opcode is refused.
  // With data_on, the data opcodes succeed and the two vendor opcodes are known.
  function automatic logic [14:0] status_for(logic [7:0] opcode);
    if (data_on && is_data_opcode(opcode)) return '0;
    if (queue_admin_on && is_queue_opcode(opcode)) return '0;
    case (opcode)
      8'h02, 8'h06, 8'h09, 8'h0A: return '0;
      default: return STATUS_INVALID_OPCODE;
    endcase
  endfunction

  function automatic bit is_data_opcode(logic [7:0] opcode);
    return opcode == OPC_GET_LOG_PAGE || opcode == OPC_IDENTIFY || opcode == OPC_IMAGE_DOWNLOAD ||
        opcode == OPC_VENDOR_TO_DEVICE || opcode == OPC_VENDOR_TO_HOST;
  endfunction

  function automatic bit is_queue_opcode(logic [7:0] opcode);
    return opcode == OPC_DELETE_SQ || opcode == OPC_CREATE_SQ || opcode == OPC_DELETE_CQ ||
        opcode == OPC_CREATE_CQ;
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
  // The lock is granted in the order it was asked for. A worker that drops it and asks again in
  // the same time step would otherwise win every time, and hold off the service loop for a
  // whole slot fill with events waiting.
  bit mbx_busy;
  int mbx_tickets;  // lock requests made
  int mbx_turn;  // the request served next

  task automatic mbx_lock();
    int ticket;
    ticket = mbx_tickets;
    mbx_tickets++;
    while (mbx_busy || ticket != mbx_turn) @(posedge clk);
    mbx_turn++;
    mbx_busy = 1'b1;
  endtask

  task automatic mbx_write_unlocked(input logic [15:0] addr, input logic [31:0] data, input int gap,
                                    output logic [1:0] resp);
    int aw_wait;
    int w_wait;
    bit aw_done;
    bit w_done;
    aw_wait = rand_range(0, gap);
    w_wait  = rand_range(0, gap);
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
  endtask

  task automatic mbx_read_unlocked(input logic [15:0] addr, input int gap, output logic [31:0] data,
                                   output logic [1:0] resp);
    repeat (rand_range(0, gap)) @(posedge clk);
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
    resp = mbx_fw_r.resp;
  endtask

  task automatic mbx_write(input logic [15:0] addr, input logic [31:0] data,
                           output logic [1:0] resp);
    mbx_lock();
    mbx_write_unlocked(addr, data, gap_max, resp);
    mbx_busy = 1'b0;
  endtask

  task automatic mbx_read_resp(input logic [15:0] addr, output logic [31:0] data,
                               output logic [1:0] resp);
    mbx_lock();
    mbx_read_unlocked(addr, gap_max, data, resp);
    mbx_busy = 1'b0;
  endtask

  task automatic mbx_read(input logic [15:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    mbx_read_resp(addr, data, resp);
    if (resp != AXI_RESP_OKAY)
      okn_tb_top.tb_error($sformatf("mailbox read 0x%0h answered %0d", addr, resp));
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
  typedef struct {
    pending_t entry;
    logic [31:0] sqe_dwords[16];
    int epoch;
    int power_epoch;
  } queue_job_t;

  queue_job_t queue_jobs[$];

  task automatic take_tag(input int tag);
    logic [31:0] sqe_dwords[16];
    pending_t entry;
    mbx_set(MBX_WIN_TAG, 32'(tag));
    for (int k = 0; k < 16; k++) mbx_read(MBX_WIN_DATA + 16'(4 * k), sqe_dwords[k]);
    entry.tag = tag;
    entry.opcode = sqe_dwords[0][7:0];
    entry.cid = int'(sqe_dwords[0][31:16]);
    entry.status = status_for(sqe_dwords[0][7:0]);
    entry.dw0 = dw0_for(int'(sqe_dwords[0][31:16]));
    entry.due = cycle + longint'(rand_range(lat_min, lat_max));
    forwarded++;
    if (data_on && is_data_opcode(entry.opcode)) queue_data_job(tag, sqe_dwords);
    else if (queue_admin_on && is_queue_opcode(entry.opcode))
      queue_jobs.push_back('{entry, sqe_dwords, reset_epoch, power_epoch});
    else if (hold_opcode[entry.opcode]) held.push_back(entry);
    else pending.push_back(entry);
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

  task automatic take_event(input logic [31:0] value);
    fw_event_t event_entry;
    event_entry.kind = event_kind_e'(value[27:24]);
    event_entry.data = value[23:0];
    events.push_back(event_entry);
    if (event_entry.kind == EVT_TASK_DONE) take_task_done(event_entry.data);
    if (event_entry.kind == EVT_CTRL_RESET) begin
      // Firmware drops what it holds, as the block clears the tags behind it.
      pending.delete();
      held.delete();
      drop_data_jobs();
      reset_ack_owed = 1'b1;
      reset_ack_due  = cycle + longint'(ack_delay);
    end
    if (event_entry.kind == EVT_SHUTDOWN) begin
      shutdown_ack_owed = 1'b1;
      shutdown_ack_due  = cycle + longint'(ack_delay);
    end
  endtask

  task automatic service();
    logic [31:0] status;
    logic [31:0] value;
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
        take_event(value);
      end
    end
  endtask

  // FIRMWARE DATA
  function automatic bit [31:0] data_dword(int serial, int offset);
    bit [31:0] value;
    value = 32'(serial) * 32'h2545_F491;
    value ^= 32'(offset) * 32'h9E37_79B9;
    return value ^ 32'hF00D_0000;
  endfunction

  // Transfer length as firmware decodes it: NUMD is 0-based, the vendor NDT is a plain count.
  function automatic int data_bytes(logic [31:0] sqe_dwords[16]);
    case (sqe_dwords[0][7:0])
      OPC_IDENTIFY: return PAGE_BYTES;
      OPC_GET_LOG_PAGE: return 4 * (int'({sqe_dwords[11][15:0], sqe_dwords[10][31:16]}) + 1);
      OPC_IMAGE_DOWNLOAD: return 4 * (int'(sqe_dwords[10]) + 1);
      default: return 4 * int'(sqe_dwords[10]);
    endcase
  endfunction

  function automatic void queue_data_job(int tag, logic [31:0] sqe_dwords[16]);
    data_job_t job;
    logic [7:0] opcode;
    opcode = sqe_dwords[0][7:0];
    job_serial++;
    job.serial = job_serial;
    job.tag = tag;
    job.cid = int'(sqe_dwords[0][31:16]);
    job.opcode = opcode;
    job.to_host = opcode == OPC_IDENTIFY || opcode == OPC_GET_LOG_PAGE ||
        opcode == OPC_VENDOR_TO_HOST;
    job.xfer = data_bytes(sqe_dwords);
    job.prp1 = {sqe_dwords[7], sqe_dwords[6]};
    job.prp2 = {sqe_dwords[9], sqe_dwords[8]};
    job.epoch = reset_epoch;
    job.power_epoch = power_epoch;
    job.back_step = back_step;
    job.keep_slot = keep_slot;
    job.slot_pair = keep_slot && slot_pair;
    job.pair_refill = job.slot_pair && pair_refill;
    data_jobs.push_back(job);
  endfunction

  task automatic take_task_done(input logic [23:0] data);
    task_done_t done;
    int tag;
    tag = int'(data[9:0]);
    done.slot = int'(data[14:10]);
    done.to_host = data[15];
    done.result = int'(data[17:16]);
    done.due = cycle + longint'(rand_range(event_lat_min, event_lat_max));
    done_by_tag[tag].push_back(done);
    task_slots[done.slot] = 1'b0;
    if (task_log_open.exists(tag)) begin
      task_log[task_log_open[tag]].done = cycle;
      task_log_open.delete(tag);
    end
    tasks_done++;
    if (done.result == TASK_RESULT_DISCARDED) tasks_discarded++;
    okn_tb_top.u_ref.ref_task_done(tag, done.slot, done.to_host, done.result);
  endtask

  // The block returns every firmware slot at the clear, so the count starts again at zero.
  task automatic drop_data_jobs();
    data_jobs.delete();
    reset_epoch++;
    slots_held = 0;
    okn_tb_top.u_ref.ref_task_ctrl_reset();
  endtask

  task automatic set_slot_limit(input int limit);
    config_write(MBX_FW_SLOT_LIMIT, 32'(limit));
    slot_limit = limit;
  endtask

  // SLOT_ROW and the TASK_* fields are shared, so their sequences hold this lock.
  task automatic data_lock();
    while (data_busy) @(posedge clk);
    data_busy = 1'b1;
  endtask

  // The held count is read and changed under the mailbox lock, so it is exact at the access.
  task automatic slot_take(input data_job_t job, output int slot, output bit ok);
    logic [31:0] value;
    logic [1:0] resp;
    bit at_limit;
    longint unsigned start;
    ok = 1'b0;
    slot = -1;
    start = cycle;
    forever begin
      if (job.epoch != reset_epoch) return;
      mbx_lock();
      at_limit = slots_held >= slot_limit;
      mbx_read_unlocked(MBX_SLOT_ALLOC, gap_max, value, resp);
      if (resp == AXI_RESP_OKAY && value[31]) slots_held++;
      mbx_busy = 1'b0;

      if (resp != AXI_RESP_OKAY) okn_tb_top.tb_error($sformatf("SLOT_ALLOC answered %0d", resp));
      if (resp == AXI_RESP_OKAY && value[31]) begin
        slot = int'(value[4:0]);
        last_slot = slot;
        if (at_limit)
          okn_tb_top.tb_error($sformatf(
                              "SLOT_ALLOC gave slot %0d with %0d held at FW_SLOT_LIMIT %0d",
                              slot,
                              slots_held - 1,
                              slot_limit
                              ));
        if (job.epoch != reset_epoch) begin
          slot_free(slot, reset_epoch);
          return;
        end
        ok = 1'b1;
        return;
      end

      alloc_zero++;
      if (at_limit) begin
        alloc_zero_at_limit++;
      end else if (alloc_strict && job.epoch == reset_epoch) begin
        okn_tb_top.tb_error(
            $sformatf(
            "SLOT_ALLOC read zero with %0d held, below FW_SLOT_LIMIT %0d", slots_held, slot_limit));
        return;
      end
      if (cycle - start > longint'(task_timeout)) begin
        okn_tb_top.tb_error($sformatf("no slot for tag %0d within %0d cycles", job.tag, task_timeout
                            ));
        return;
      end
      repeat (rand_range(1, alloc_retry)) @(posedge clk);
    end
  endtask

  // A slot of an earlier epoch went back to the pool at the clear, and its number may already
  // belong to a slot firmware took since, so it is not freed again.
  task automatic slot_free(input int slot, input int epoch);
    logic [1:0] resp;
    if (epoch != reset_epoch) return;
    mbx_lock();
    mbx_write_unlocked(MBX_SLOT_FREE, 32'(slot), gap_max, resp);
    if (resp == AXI_RESP_OKAY && epoch == reset_epoch) slots_held--;
    mbx_busy = 1'b0;
    if (resp != AXI_RESP_OKAY && epoch == reset_epoch)
      okn_tb_top.tb_error($sformatf("SLOT_FREE of slot %0d answered %0d", slot, resp));
  endtask

  task automatic fill_slot(input int index, input data_job_t job, input int slot, input int offset,
                           input int length, output bit ok);
    logic [ 1:0] resp;
    bit   [31:0] value;
    ok = 1'b1;
    worker_data[index].delete();
    for (int row = 0; 64 * row < length; row++) begin
      if (job.epoch != reset_epoch) begin
        ok = 1'b0;
        return;
      end
      data_lock();
      if (job.epoch != reset_epoch) begin
        data_busy = 1'b0;
        ok = 1'b0;
        return;
      end
      mbx_write(MBX_SLOT_ROW, (32'(row) << 8) | 32'(slot), resp);
      for (int k = 0; k < 16 && 64 * row + 4 * k < length; k++) begin
        value = data_dword(job.serial, offset + 64 * row + 4 * k);
        mbx_write(MBX_SLOT_DATA + 16'(4 * k), value, resp);
        if (resp != AXI_RESP_OKAY) begin
          data_busy = 1'b0;
          ok = 1'b0;
          if (job.epoch == reset_epoch)
            okn_tb_top.tb_error(
                $sformatf("SLOT_DATA write to held slot %0d row %0d answered %0d", slot, row, resp
                ));
          return;
        end
        worker_data[index].push_back(value);
        window_dwords_written++;
      end
      data_busy = 1'b0;
    end
  endtask

  // The reference model hears of the task before the mailbox lock drops, so before any done event.
  task automatic task_post(input int index, input data_job_t job, input int slot, input int offset,
                           input int length, input bit reload, output bit ok);
    logic [1:0] resp;
    bit [31:0] slot_dwords[$];
    task_log_t entry;
    for (int k = 0; k < worker_data[index].size() && 4 * k < length; k++)
      slot_dwords.push_back(worker_data[index][k]);
    data_lock();

    // A reset may have come while the worker waited for the lock, and the slot number may now
    // name a slot firmware took since.
    if (job.epoch != reset_epoch) begin
      data_busy = 1'b0;
      ok = 1'b0;
      return;
    end
    if (!post_cache || task_xfer_written != job.xfer) mbx_set(MBX_TASK_XFER, 32'(job.xfer));
    mbx_set(MBX_TASK_OFFSET, 32'(offset));
    if (!post_cache || task_len_written != length) mbx_set(MBX_TASK_LEN, 32'(length));
    task_xfer_written = job.xfer;
    task_len_written  = length;
    mbx_lock();
    mbx_write_unlocked(MBX_TASK_POST, (32'(job.to_host) << 24) | (32'(slot) << 16) | 32'(job.tag),
                       gap_max, resp);
    if (resp == AXI_RESP_OKAY) begin
      tasks_posted++;
      task_slots[slot] = 1'b1;
      entry.tag = job.tag;
      entry.offset = offset;
      entry.to_host = job.to_host;
      entry.reload = reload;
      entry.posted = cycle;
      entry.done = 0;
      task_log_open[job.tag] = task_log.size();
      task_log.push_back(entry);
      okn_tb_top.u_ref.ref_task_posted(job.tag, job.cid, slot, job.to_host, job.xfer, offset,
                                       length, job.prp1, job.prp2, slot_dwords);
      // The block takes a post that meets a controller reset and discards it after the clear.
      if (job.epoch != reset_epoch) okn_tb_top.u_ref.ref_task_met_reset(job.tag);
    end
    mbx_busy = 1'b0;
    data_busy = 1'b0;
    ok = resp == AXI_RESP_OKAY;
    if (!ok && job.epoch == reset_epoch)
      okn_tb_top.tb_error(
          $sformatf("TASK_POST of tag %0d slot %0d offset %0d refused", job.tag, slot, offset));
  endtask

  task automatic task_wait(input data_job_t job, input int slot, output int result, output bit ok);
    task_done_t done;
    longint unsigned start;
    ok = 1'b0;
    result = -1;
    start = cycle;
    forever begin
      if (job.power_epoch != power_epoch) return;
      if (done_by_tag.exists(
              job.tag
          ) && done_by_tag[job.tag].size() != 0 && done_by_tag[job.tag][0].due <= cycle)
        break;
      if (cycle - start > longint'(task_timeout)) begin
        okn_tb_top.tb_error(
            $sformatf(
            "no task done event for tag %0d slot %0d within %0d cycles", job.tag, slot, task_timeout
            ));
        return;
      end
      @(posedge clk);
    end
    done   = done_by_tag[job.tag].pop_front();
    result = done.result;
    if (done.slot != slot || done.to_host != job.to_host)
      okn_tb_top.tb_error($sformatf(
                          "task done for tag %0d names slot %0d direction %0d, posted %0d %0d",
                          job.tag,
                          done.slot,
                          done.to_host,
                          slot,
                          job.to_host
                          ));
    if (result == TASK_RESULT_DISCARDED && job.epoch == reset_epoch)
      okn_tb_top.tb_error($sformatf("task of tag %0d discarded with no controller reset", job.tag));
    ok = job.epoch == reset_epoch && result != TASK_RESULT_DISCARDED;
  endtask

  // Host-to-device data is read back through the window and compared with the model's bytes.
  task automatic check_slot(input data_job_t job, input int slot, input int length, output bit ok);
    logic [1:0] resp;
    logic [31:0] value;
    bit [31:0] expected;
    int rows;
    ok   = 1'b1;
    rows = (length + 63) / 64;
    for (int row = 0; row < rows; row++) begin
      if (row >= check_rows - 1 && row != rows - 1) continue;
      data_lock();
      if (job.epoch != reset_epoch) begin
        data_busy = 1'b0;
        ok = 1'b0;
        return;
      end
      mbx_write(MBX_SLOT_ROW, (32'(row) << 8) | 32'(slot), resp);
      for (int k = 0; k < 16 && 64 * row + 4 * k < length; k++) begin
        mbx_read_resp(MBX_SLOT_DATA + 16'(4 * k), value, resp);
        if (resp != AXI_RESP_OKAY) begin
          data_busy = 1'b0;
          ok = 1'b0;
          if (job.epoch == reset_epoch)
            okn_tb_top.tb_error(
                $sformatf("SLOT_DATA read of held slot %0d row %0d answered %0d", slot, row, resp));
          return;
        end
        expected = okn_tb_top.u_ref.ref_task_slot_dword(job.tag, 16 * row + k);
        window_dwords_checked++;
        if (value != expected) begin
          window_mismatches++;
          if (window_mismatches <= 4)
            okn_tb_top.tb_error($sformatf(
                                "tag %0d slot %0d row %0d dword %0d reads %h through the window, host gave %h",
                                job.tag,
                                slot,
                                row,
                                k,
                                value,
                                expected
                                ));
        end
      end
      data_busy = 1'b0;
    end
  endtask

  // Chunks go in order, except that back_step moves the last back_step chunks ahead of the
  // back_step before them (0 to 23, 28 to 31, then 24 to 27 for 32 chunks and a step of 4).
  function automatic void job_order(data_job_t job, ref int order[$]);
    int chunks;
    int step;
    chunks = (job.xfer + PAGE_BYTES - 1) / PAGE_BYTES;
    step   = job.back_step;
    order.delete();
    if (step <= 0 || chunks < 2 * step + 1) begin
      for (int c = 0; c < chunks; c++) order.push_back(c);
      return;
    end
    for (int c = 0; c < chunks - 2 * step; c++) order.push_back(c);
    for (int c = chunks - step; c < chunks; c++) order.push_back(c);
    for (int c = chunks - 2 * step; c < chunks - step; c++) order.push_back(c);
  endfunction

  task automatic run_job(input int index, input data_job_t job);
    int slot;
    int spare;
    int swap_slot;
    int result;
    int length;
    int offset;
    int previous;
    int order[$];
    bit ok;
    bit filled;
    bit spare_filled;
    bit swap_filled;
    logic [14:0] status;
    pending_t entry;
    status = '0;
    slot = -1;
    spare = -1;
    filled = 1'b0;
    spare_filled = 1'b0;
    previous = -1;
    job_order(job, order);

    // the second slot of a pair is taken and filled before the first task
    if (job.slot_pair) begin
      slot_take(job, spare, ok);
      if (!ok) return;
      if (job.to_host && !job.pair_refill) begin
        fill_slot(index, job, spare, 0, job.xfer < PAGE_BYTES ? job.xfer : PAGE_BYTES, ok);
        if (!ok) return;
      end
      spare_filled = 1'b1;
    end

    foreach (order[i]) begin
      offset = order[i] * PAGE_BYTES;
      length = job.xfer - offset < PAGE_BYTES ? job.xfer - offset : PAGE_BYTES;
      if (slot < 0) begin
        slot_take(job, slot, ok);
        if (!ok) return;
        filled = 1'b0;
      end

      // with keep_slot the slot is filled once, from chunk 0, and every task sends it again
      if (!job.keep_slot || !filled || job.pair_refill) begin
        worker_data[index].delete();
        if (job.to_host) begin
          if (job.keep_slot && !job.pair_refill)
            fill_slot(index, job, slot, 0, job.xfer < PAGE_BYTES ? job.xfer : PAGE_BYTES, ok);
          else fill_slot(index, job, slot, offset, length, ok);
          if (!ok) return;
        end
        filled = 1'b1;
      end
      repeat (rand_range(task_gap_min, task_gap_max)) @(posedge clk);

      task_post(index, job, slot, offset, length, i == 0 || offset <= previous, ok);
      if (!ok) return;
      previous = offset;
      task_wait(job, slot, result, ok);
      if (!ok) return;
      if (!job.to_host && result == TASK_RESULT_DONE) begin
        check_slot(job, slot, length, ok);
        if (!ok) return;
      end
      if (!job.keep_slot || result != TASK_RESULT_DONE || i == order.size() - 1) begin
        slot_free(slot, job.epoch);
        slot = -1;
        if (spare >= 0) slot_free(spare, job.epoch);
        spare = -1;
      end else if (job.slot_pair) begin
        swap_slot = slot;
        swap_filled = filled;
        slot = spare;
        filled = spare_filled;
        spare = swap_slot;
        spare_filled = swap_filled;
      end
      if (result != TASK_RESULT_DONE) begin
        tasks_failed++;
        status = result == TASK_RESULT_XFER_ERROR ? STATUS_DATA_XFER_ERROR :
            STATUS_INVALID_PRP_OFFSET;
        break;
      end
    end
    if (job.epoch != reset_epoch) return;

    entry.tag = job.tag;
    entry.opcode = job.opcode;
    entry.cid = job.cid;
    entry.status = status;
    entry.dw0 = dw0_for(job.cid);
    entry.due = cycle + longint'(rand_range(lat_min, lat_max));
    pending.push_back(entry);
    data_cmds_done++;
  endtask

  task automatic data_worker(input int index);
    data_job_t job;
    forever begin
      @(posedge clk);
      if (!rst_n || index >= data_workers || data_jobs.size() == 0) continue;
      job = data_jobs.pop_front();
      workers_busy++;
      run_job(index, job);
      workers_busy--;
    end
  endtask

  for (genvar index = 0; index < NUM_DATA_WORKERS; index++) begin : g_data_worker
    initial data_worker(index);
  end

  // QUEUE COMMANDS FROM THE ADMIN SQ
  // The group of an SQ is not in the command, so firmware takes the queue identifier modulo the
  // group count.
  task automatic run_queue_job(input queue_job_t job);
    logic [31:0] cdw10;
    logic [31:0] cdw11;
    longint unsigned base;
    int qid;
    int entries;
    int count;
    int polls;
    pending_t entry;
    entry = job.entry;
    cdw10 = job.sqe_dwords[10];
    cdw11 = job.sqe_dwords[11];
    qid = int'(cdw10[15:0]);
    entries = int'(cdw10[31:16]) + 1;
    base = {job.sqe_dwords[7], job.sqe_dwords[6][31:12], 12'h000};

    case (entry.opcode)
      OPC_CREATE_CQ: begin
        queue_write(qid, base, entries, (32'(cdw11[31:16]) << 24) | (32'(cdw11[1]) << 2),
                    (32'd1 << 8) | 32'(QOP_CREATE));
        okn_tb_top.u_ref.ref_cq_created(qid, entries);
      end
      OPC_CREATE_SQ: begin
        queue_write(qid, base, entries,
                    (32'(qid % MAX_GROUPS) << 16) | (32'(cdw11[31:16]) << 8) | 32'(cdw11[2:1]),
                    32'(QOP_CREATE));
        okn_tb_top.u_ref.ref_sq_created(qid, entries, int'(cdw11[31:16]));
      end
      OPC_DELETE_SQ: begin
        queue_command(qid, QOP_STOP, 1'b0);
        polls = 0;
        do begin
          queue_inflight(qid, count);
          polls++;
        end while (count != 0 && polls < QUEUE_POLL_LIMIT);
        if (count != 0)
          okn_tb_top.tb_error($sformatf(
                              "Q_INFLIGHT of SQ %0d still %0d after %0d reads", qid, count, polls));
        queue_command(qid, QOP_DELETE, 1'b0);
        okn_tb_top.u_ref.ref_sq_deleted(qid);
      end
      default: begin
        queue_command(qid, QOP_DELETE, 1'b1);
        okn_tb_top.u_ref.ref_cq_deleted(qid);
      end
    endcase

    if (job.epoch != reset_epoch || job.power_epoch != power_epoch) return;
    entry.due = cycle + longint'(rand_range(lat_min, lat_max));
    pending.push_back(entry);
  endtask

  initial begin
    forever begin
      @(posedge clk);
      if (queue_jobs.size() != 0) run_queue_job(queue_jobs.pop_front());
    end
  end

  // After rst_n nothing firmware held exists any more, and no done event will come.
  task automatic host_reset();
    pending.delete();
    held.delete();
    data_jobs.delete();
    queue_jobs.delete();
    done_by_tag.delete();
    task_log_open.delete();
    reset_epoch++;
    power_epoch++;
    slots_held = 0;
    task_slots = '0;
    reset_ack_owed = 1'b0;
    shutdown_ack_owed = 1'b0;
  endtask

  // A slot firmware holds with no task, for window accesses around a reset.
  task automatic take_spare_slot(output int slot);
    data_job_t job;
    logic [1:0] resp;
    bit ok;
    job = '{default: 0};
    job.epoch = reset_epoch;
    slot_take(job, slot, ok);
    if (!ok) begin
      slot = -1;
      return;
    end
    data_lock();
    mbx_write(MBX_SLOT_ROW, 32'(slot), resp);
    mbx_write(MBX_SLOT_DATA, 32'h5EED_0000 | 32'(slot), resp);
    data_busy = 1'b0;
  endtask

  // Firmware acknowledges the controller reset itself and reads a slot it holds with no task
  // on it, once before the acknowledge and once on the first edge after the FTL abort request
  // falls at the end of the reset. The mailbox and the window stay held from before the clear,
  // so nothing else goes ahead of the second read. The test clears auto_ack and waits for the
  // reset event first.
  task automatic ack_reset_and_probe(output logic [31:0] held_before, output int slot,
                                     output logic [1:0] resp_before, output logic [1:0] resp,
                                     output logic [31:0] data, output bit armed);
    logic [1:0] access_resp;
    logic [31:0] value;
    longint unsigned start;
    longint unsigned fall;
    longint unsigned ack_done;
    data_lock();
    mbx_lock();
    mbx_read_unlocked(MBX_SLOT_HELD, 0, held_before, access_resp);
    slot = -1;
    for (int s = MAX_SLOTS - 1; s >= 0; s--) if (held_before[s] && !task_slots[s]) slot = s;
    mbx_write_unlocked(MBX_SLOT_ROW, 32'(slot < 0 ? 0 : slot), 0, access_resp);
    mbx_read_unlocked(MBX_SLOT_DATA, 0, value, resp_before);

    // events first, or the clear would empty the FIFO under firmware
    forever begin
      mbx_read_unlocked(MBX_EVT_POP, 0, value, access_resp);
      if (!value[31]) break;
      take_event(value);
    end

    // The request is high from the reset event on. With the drain already done it falls a few
    // cycles after the acknowledge is written, often before its B response, so the fall is
    // watched from the write on and the slot is read on the read channel meanwhile.
    armed = okn_tb_top.nvme_ftl_abort_req;
    resp  = AXI_RESP_OKAY;
    data  = '0;
    start = cycle;
    fall  = cycle;
    fork
      begin
        mbx_write_unlocked(MBX_CTRL_ACK, 32'h1, 0, access_resp);
        ack_done = cycle;
      end
      if (armed) begin
        while (okn_tb_top.nvme_ftl_abort_req && cycle - start < longint'(task_timeout))
        @(posedge clk);
        fall = cycle;
        if (okn_tb_top.nvme_ftl_abort_req)
          okn_tb_top.tb_error(
              $sformatf(
              "the FTL abort request stayed high %0d cycles after the acknowledge", task_timeout));
        else mbx_read_unlocked(MBX_SLOT_DATA, 0, data, resp);
      end
    join
    reset_ack_owed = 1'b0;
    acks_sent++;
    if (armed)
      $display(
          "FW RESET abort request fell %0d cycles after the acknowledge write began, B at %0d",
          fall - start,
          ack_done - start
      );
    mbx_busy  = 1'b0;
    data_busy = 1'b0;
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
      main_busy = 1'b1;
      if (mbx_fw_irq || (poll_period > 0 && cycle % longint'(poll_period) == 0)) service();
      if (pending.size() != 0) post_due();
      if (auto_ack && reset_ack_owed && cycle >= reset_ack_due) begin
        reset_ack_owed = 1'b0;
        acks_sent++;
        mbx_set(MBX_CTRL_ACK, 32'h1);
      end
      // A shutdown does not stop tasks, so the acknowledge waits for the data commands.
      if (auto_ack && shutdown_ack_owed && cycle >= shutdown_ack_due && workers_busy == 0 &&
          data_jobs.size() == 0) begin
        shutdown_ack_owed = 1'b0;
        acks_sent++;
        mbx_set(MBX_CTRL_ACK, 32'h2);
      end
      main_busy = 1'b0;
    end
  end

endmodule
