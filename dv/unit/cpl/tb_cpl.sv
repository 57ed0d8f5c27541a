// Unit testbench of the completion unit behind the host write port.
module tb_cpl #(
    parameter int unsigned NUM_QUEUES   = 9,
    parameter int unsigned NUM_CMD_TAGS = 64,
    parameter string       TEST_NAME    = "cpl"
);
  import okn_pkg::*;

  localparam int unsigned RANDOM_COMMANDS = 3000;
  localparam int unsigned NUM_CREATED_CQS = 9;
  localparam int unsigned WATCHDOG_CYCLES = 300000;
  localparam int unsigned LATENCY_LIMIT = 10;

  typedef enum int {
    KIND_READ,
    KIND_FLUSH,
    KIND_ERROR,
    KIND_FIRMWARE
  } kind_e;

  typedef enum int {
    FIRST_NONE,
    FIRST_FTL,
    FIRST_DM,
    FIRST_XFER
  } first_e;

  typedef struct {
    bit           busy;
    kind_e        kind;
    int           sqid;
    int           cqid;
    int           cid;
    int           dispatch_cycle;
    int           aw_cycle;
    int           close_cycle;     // FTL handshake that closed the join, -1 before
    bit           ftl_done;
    bit           dm_done;
    first_e       first;
    nvme_status_t status;
    logic [31:0]  dw0;
    bit           cqe_seen;
    bit           consumed;
    bit           late_wanted;
    bit           late_sent;
    bit           early_b_sent;
    bit           cqe_b_sent;
    bit           expect_cancel;
    bit           cancel_seen;
  } command_t;

  logic clk;
  logic rst_n;
  logic ctrl_all_quiesce;
  logic ctrl_all_clear;
  logic ctrl_all_qcfg_valid;
  queue_cfg_t ctrl_all_qcfg;
  logic parse_cpl_ctx_valid;
  cpl_dispatch_t parse_cpl_ctx;
  qptr_t [NUM_QUEUES-1:0] parse_cpl_sq_head;
  qptr_t [NUM_QUEUES-1:0] arb_cpl_cq_head;
  qptr_t [NUM_QUEUES-1:0] cpl_arb_cq_tail;
  logic ftl_nvme_cpl_valid;
  logic nvme_ftl_cpl_ready;
  ftl_cpl_t ftl_nvme_cpl;
  logic parse_cpl_err_valid;
  logic cpl_parse_err_ready;
  tag_status_t parse_cpl_err;
  logic dm_cpl_done_valid;
  tag_status_t dm_cpl_done;
  logic cpl_dm_cancel_valid;
  cmd_tag_t cpl_dm_cancel;
  logic mbx_cpl_fw_valid;
  logic cpl_mbx_fw_ready;
  fw_cpl_t mbx_cpl_fw;
  logic cpl_mbx_fw_result_valid;
  logic cpl_mbx_fw_refused;
  logic cpl_wr_req_valid;
  logic wr_cpl_req_ready;
  wr_req_t cpl_wr_req;
  logic cpl_wr_beat_valid;
  logic wr_cpl_beat_ready;
  wr_beat_t cpl_wr_beat;
  logic wr_cpl_data_rsp_valid;
  wr_rsp_t wr_cpl_data_rsp;
  logic mux_data_rsp_valid;
  wr_rsp_t mux_data_rsp;
  logic wr_cpl_cqe_rsp_valid;
  wr_rsp_t wr_cpl_cqe_rsp;
  logic cpl_intr_cqe_valid;
  vec_t cpl_intr_cqe_vector;
  logic cpl_all_release_valid;
  tag_release_t cpl_all_release;
  logic cpl_mbx_event_valid;
  logic mbx_cpl_event_ready;
  fw_event_t cpl_mbx_event;
  logic cpl_ctrl_fatal;

  logic dma_host_awvalid;
  logic host_dma_awready;
  axi_ax_t dma_host_aw;
  logic dma_host_wvalid;
  logic host_dma_wready;
  axi_w_t dma_host_w;
  logic host_dma_bvalid;
  logic dma_host_bready;
  axi_b_t host_dma_b;
  logic wr_ctrl_idle;
  logic intr_rsp_valid;
  wr_rsp_t intr_rsp;
  logic unused_dm_req_ready;
  logic unused_dm_beat_ready;
  logic unused_intr_req_ready;
  logic unused_intr_beat_ready;

  okn_cpl #(
      .NUM_QUEUES  (NUM_QUEUES),
      .NUM_CMD_TAGS(NUM_CMD_TAGS)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctrl_all_quiesce       (ctrl_all_quiesce),
      .ctrl_all_clear         (ctrl_all_clear),
      .ctrl_all_qcfg_valid    (ctrl_all_qcfg_valid),
      .ctrl_all_qcfg          (ctrl_all_qcfg),
      .parse_cpl_ctx_valid    (parse_cpl_ctx_valid),
      .parse_cpl_ctx          (parse_cpl_ctx),
      .parse_cpl_sq_head      (parse_cpl_sq_head),
      .arb_cpl_cq_head        (arb_cpl_cq_head),
      .cpl_arb_cq_tail        (cpl_arb_cq_tail),
      .ftl_nvme_cpl_valid     (ftl_nvme_cpl_valid),
      .nvme_ftl_cpl_ready     (nvme_ftl_cpl_ready),
      .ftl_nvme_cpl           (ftl_nvme_cpl),
      .parse_cpl_err_valid    (parse_cpl_err_valid),
      .cpl_parse_err_ready    (cpl_parse_err_ready),
      .parse_cpl_err          (parse_cpl_err),
      .dm_cpl_done_valid      (dm_cpl_done_valid),
      .dm_cpl_done            (dm_cpl_done),
      .cpl_dm_cancel_valid    (cpl_dm_cancel_valid),
      .cpl_dm_cancel          (cpl_dm_cancel),
      .mbx_cpl_fw_valid       (mbx_cpl_fw_valid),
      .cpl_mbx_fw_ready       (cpl_mbx_fw_ready),
      .mbx_cpl_fw             (mbx_cpl_fw),
      .cpl_mbx_fw_result_valid(cpl_mbx_fw_result_valid),
      .cpl_mbx_fw_refused     (cpl_mbx_fw_refused),
      .cpl_wr_req_valid       (cpl_wr_req_valid),
      .wr_cpl_req_ready       (wr_cpl_req_ready),
      .cpl_wr_req             (cpl_wr_req),
      .cpl_wr_beat_valid      (cpl_wr_beat_valid),
      .wr_cpl_beat_ready      (wr_cpl_beat_ready),
      .cpl_wr_beat            (cpl_wr_beat),
      .wr_cpl_data_rsp_valid  (wr_cpl_data_rsp_valid),
      .wr_cpl_data_rsp        (wr_cpl_data_rsp),
      .wr_cpl_cqe_rsp_valid   (wr_cpl_cqe_rsp_valid),
      .wr_cpl_cqe_rsp         (wr_cpl_cqe_rsp),
      .cpl_intr_cqe_valid     (cpl_intr_cqe_valid),
      .cpl_intr_cqe_vector    (cpl_intr_cqe_vector),
      .cpl_all_release_valid  (cpl_all_release_valid),
      .cpl_all_release        (cpl_all_release),
      .cpl_mbx_event_valid    (cpl_mbx_event_valid),
      .mbx_cpl_event_ready    (mbx_cpl_event_ready),
      .cpl_mbx_event          (cpl_mbx_event),
      .cpl_ctrl_fatal         (cpl_ctrl_fatal)
  );

  // The data mover and interrupt sources stay idle, and data-write B responses are driven directly.
  okn_axi_wr_mux u_wr_mux (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctrl_all_quiesce     (ctrl_all_quiesce),
      .dm_wr_req_valid      (1'b0),
      .wr_dm_req_ready      (unused_dm_req_ready),
      .dm_wr_req            ('0),
      .dm_wr_beat_valid     (1'b0),
      .wr_dm_beat_ready     (unused_dm_beat_ready),
      .dm_wr_beat           ('0),
      .cpl_wr_req_valid     (cpl_wr_req_valid),
      .wr_cpl_req_ready     (wr_cpl_req_ready),
      .cpl_wr_req           (cpl_wr_req),
      .cpl_wr_beat_valid    (cpl_wr_beat_valid),
      .wr_cpl_beat_ready    (wr_cpl_beat_ready),
      .cpl_wr_beat          (cpl_wr_beat),
      .intr_wr_req_valid    (1'b0),
      .wr_intr_req_ready    (unused_intr_req_ready),
      .intr_wr_req          ('0),
      .intr_wr_beat_valid   (1'b0),
      .wr_intr_beat_ready   (unused_intr_beat_ready),
      .intr_wr_beat         ('0),
      .wr_cpl_data_rsp_valid(mux_data_rsp_valid),
      .wr_cpl_data_rsp      (mux_data_rsp),
      .wr_cpl_cqe_rsp_valid (wr_cpl_cqe_rsp_valid),
      .wr_cpl_cqe_rsp       (wr_cpl_cqe_rsp),
      .wr_intr_rsp_valid    (intr_rsp_valid),
      .wr_intr_rsp          (intr_rsp),
      .dma_host_awvalid     (dma_host_awvalid),
      .host_dma_awready     (host_dma_awready),
      .dma_host_aw          (dma_host_aw),
      .dma_host_wvalid      (dma_host_wvalid),
      .host_dma_wready      (host_dma_wready),
      .dma_host_w           (dma_host_w),
      .host_dma_bvalid      (host_dma_bvalid),
      .dma_host_bready      (dma_host_bready),
      .host_dma_b           (host_dma_b),
      .wr_ctrl_idle         (wr_ctrl_idle)
  );

  // CLOCK, WATCHDOG, FAILURES
  string failure;
  int cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog expired");
  end

  function automatic void fail(input string reason);
    if (failure == "") begin
      failure = reason;
      $display("cycle %0d: %s", cycle, reason);
    end
  endfunction

  function automatic logic is_error(input nvme_status_t s);
    return (s.sct != 3'd0) || (s.sc != 8'd0);
  endfunction

  function automatic nvme_status_t make_status(input int sc, input int sct);
    nvme_status_t s;
    s = '0;
    s.sc = 8'(sc);
    s.sct = 3'(sct);
    return s;
  endfunction

  // QUEUE SETUP
  int cq_size[NUM_QUEUES];
  logic [51:0] cq_base[NUM_QUEUES];
  int cq_vector[NUM_QUEUES];
  bit cq_ien[NUM_QUEUES];
  int cq_head[NUM_QUEUES];
  int cq_phase[NUM_QUEUES];
  int cq_owed[NUM_QUEUES];
  bit cq_hold[NUM_QUEUES];

  task automatic create_cq(input int q, input int size, input logic [51:0] base, input int vector,
                           input bit ien);
    cq_size[q] = size;
    cq_base[q] = base;
    cq_vector[q] = vector;
    cq_ien[q] = ien;
    cq_head[q] = 0;
    cq_phase[q] = 1;
    cq_owed[q] = 0;
    ctrl_all_qcfg <= '0;
    ctrl_all_qcfg.op <= QOP_CREATE;
    ctrl_all_qcfg.is_cq <= 1'b1;
    ctrl_all_qcfg.qid <= qid_t'(q);
    ctrl_all_qcfg.base_page <= base;
    ctrl_all_qcfg.size <= qptr_t'(size);
    ctrl_all_qcfg.vector <= vec_t'(vector);
    ctrl_all_qcfg.ien <= ien;
    ctrl_all_qcfg_valid <= 1'b1;
    @(posedge clk);
    ctrl_all_qcfg_valid <= 1'b0;
  endtask

  function automatic int cq_of_address(input logic [63:0] addr);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic [63:0] base = {cq_base[q], 12'h000};
      if (addr >= base && addr < base + 64'((cq_size[q] + 1) * 16)) return q;
    end
    return -1;
  endfunction

  // SQ HEAD, a known function of the cycle so SQHD can be checked against a window
  function automatic int sq_head_at(input int sq, input int at_cycle);
    return (at_cycle / 4 + sq * 100) % 4096;
  endfunction

  always @(posedge clk) begin
    for (int sq = 0; sq < NUM_QUEUES; sq++)
    parse_cpl_sq_head[sq] <= qptr_t'(sq_head_at(sq, cycle + 1));
  end

  // COMMAND TABLE OF THE MODEL
  command_t cmd[NUM_CMD_TAGS];
  int cid_tag[int];
  command_t done_by_cid[int];
  int next_cid;
  int free_tags[$];
  int completed;
  int refused;
  int late_events_expected[$];
  int fatal_expected;
  int fatal_seen;
  int latency_max;
  int latency_samples;
  int xfer_status_seen;
  int dm_status_seen;
  int ftl_status_seen;
  int late_seen;
  int same_cycle_joins;
  int cancel_seen;

  // DRIVER QUEUES, at most one transfer per interface per cycle
  typedef struct {
    int tag;
    nvme_status_t status;
    logic [31:0] dw0;
  } action_t;

  action_t dispatch_q[$];
  action_t ftl_q[$];
  action_t dm_q[$];
  action_t err_q[$];
  action_t fw_q[$];
  action_t bdata_q[$];
  int measure_tag;
  int measure_start;

  // DISPATCH
  always @(posedge clk) begin
    if (!rst_n) begin
      parse_cpl_ctx_valid <= 1'b0;
    end else begin
      parse_cpl_ctx_valid <= 1'b0;
      if (dispatch_q.size() > 0) begin
        automatic action_t a = dispatch_q.pop_front();
        automatic int t = a.tag;
        parse_cpl_ctx.tag <= cmd_tag_t'(t);
        parse_cpl_ctx.ctx.sqid <= qid_t'(cmd[t].sqid);
        parse_cpl_ctx.ctx.cqid <= qid_t'(cmd[t].cqid);
        parse_cpl_ctx.ctx.cid <= 16'(cmd[t].cid);
        parse_cpl_ctx.ctx.data_done_preset <= (cmd[t].kind != KIND_READ);
        parse_cpl_ctx_valid <= 1'b1;
        cmd[t].dispatch_cycle = cycle + 1;
        if (cmd[t].kind != KIND_READ) cmd[t].dm_done = 1'b1;
      end
    end
  end

  // FTL, DATA MOVER AND DATA-WRITE B DRIVERS
  // One block, so same-cycle arrivals reach the model in the order the DUT ranks them.
  always @(posedge clk) begin
    if (!rst_n) begin
      ftl_nvme_cpl_valid <= 1'b0;
      dm_cpl_done_valid <= 1'b0;
      wr_cpl_data_rsp_valid <= 1'b0;
    end else begin
      if (ftl_nvme_cpl_valid && nvme_ftl_cpl_ready) begin
        automatic int t = int'(ftl_nvme_cpl.tag);
        automatic bit dm_same = dm_cpl_done_valid && int'(dm_cpl_done.tag) == t;
        if (dm_same) same_cycle_joins++;
        if (is_error(ftl_nvme_cpl.status) && cmd[t].first == FIRST_NONE) begin
          cmd[t].first  = FIRST_FTL;
          cmd[t].status = ftl_nvme_cpl.status;
        end
        if (is_error(ftl_nvme_cpl.status) && !cmd[t].dm_done && !dm_same)
          cmd[t].expect_cancel = 1'b1;
        cmd[t].ftl_done = 1'b1;
        if (cmd[t].dm_done || dm_same) cmd[t].close_cycle = cycle;
        if (t == measure_tag) measure_start = cycle;
        ftl_nvme_cpl_valid <= 1'b0;
      end
      if ((!ftl_nvme_cpl_valid || nvme_ftl_cpl_ready) && ftl_q.size() > 0) begin
        automatic action_t a = ftl_q.pop_front();
        ftl_nvme_cpl.tag <= cmd_tag_t'(a.tag);
        ftl_nvme_cpl.status <= a.status;
        ftl_nvme_cpl_valid <= 1'b1;
      end

      if (dm_cpl_done_valid) begin
        automatic int t = int'(dm_cpl_done.tag);
        if (is_error(dm_cpl_done.status) && cmd[t].first == FIRST_NONE) begin
          cmd[t].first  = FIRST_DM;
          cmd[t].status = dm_cpl_done.status;
        end
        cmd[t].dm_done = 1'b1;
      end
      dm_cpl_done_valid <= 1'b0;
      if (dm_q.size() > 0) begin
        automatic action_t a = dm_q.pop_front();
        dm_cpl_done.tag <= cmd_tag_t'(a.tag);
        dm_cpl_done.status <= a.status;
        dm_cpl_done_valid <= 1'b1;
      end

      if (wr_cpl_data_rsp_valid) begin
        automatic int t = int'(wr_cpl_data_rsp.tag);
        // A B handshake after the one that closed the join meets a command already built.
        if (cmd[t].cqe_seen || (cmd[t].close_cycle >= 0 && cycle > cmd[t].close_cycle)) begin
          if (!cmd[t].late_sent) late_events_expected.push_back((cmd[t].sqid << 16) | cmd[t].cid);
          cmd[t].late_sent = 1'b1;
        end else begin
          cmd[t].early_b_sent = 1'b1;
          if (cmd[t].first == FIRST_NONE) begin
            cmd[t].first  = FIRST_XFER;
            cmd[t].status = make_status(SC_DATA_XFER_ERROR, 0);
          end
        end
      end
      wr_cpl_data_rsp_valid <= 1'b0;
      if (bdata_q.size() > 0) begin
        automatic action_t a = bdata_q.pop_front();
        wr_cpl_data_rsp.tag <= cmd_tag_t'(a.tag);
        wr_cpl_data_rsp.resp <= ($urandom % 2) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
        wr_cpl_data_rsp.discard <= 1'b0;
        wr_cpl_data_rsp_valid <= 1'b1;
      end
    end
  end

  // PARSE ERRORS AND FIRMWARE COMPLETIONS
  int fw_pending_tag[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      parse_cpl_err_valid <= 1'b0;
      mbx_cpl_fw_valid <= 1'b0;
    end else begin
      if (parse_cpl_err_valid && cpl_parse_err_ready) parse_cpl_err_valid <= 1'b0;
      if ((!parse_cpl_err_valid || cpl_parse_err_ready) && err_q.size() > 0) begin
        automatic action_t a = err_q.pop_front();
        parse_cpl_err.tag <= cmd_tag_t'(a.tag);
        parse_cpl_err.status <= a.status;
        cmd[a.tag].status   = a.status;
        cmd[a.tag].ftl_done = 1'b1;
        parse_cpl_err_valid <= 1'b1;
      end

      if (mbx_cpl_fw_valid && cpl_mbx_fw_ready) begin
        fw_pending_tag.push_back(int'(mbx_cpl_fw.tag));
        mbx_cpl_fw_valid <= 1'b0;
      end
      if ((!mbx_cpl_fw_valid || cpl_mbx_fw_ready) && fw_q.size() > 0) begin
        automatic action_t a = fw_q.pop_front();
        mbx_cpl_fw.tag <= cmd_tag_t'(a.tag);
        mbx_cpl_fw.status <= a.status;
        mbx_cpl_fw.dw0 <= a.dw0;
        cmd[a.tag].status = a.status;
        cmd[a.tag].dw0 = a.dw0;
        mbx_cpl_fw_valid <= 1'b1;
      end
    end
  end

  // FIRMWARE RESULTS
  int cq0_accepted;

  always @(posedge clk) begin
    if (rst_n && cpl_mbx_fw_result_valid) begin
      automatic int t;
      if (fw_pending_tag.size() == 0) fail("firmware result without a firmware completion");
      else begin
        t = fw_pending_tag.pop_front();
        if (cmd[t].cqid != 0 && cpl_mbx_fw_refused)
          fail("firmware completion to an I/O CQ refused");
        if (cpl_mbx_fw_refused) begin
          automatic action_t a;
          refused++;
          a.tag = t;
          a.status = cmd[t].status;
          a.dw0 = cmd[t].dw0;
          fw_q.push_back(a);
        end else if (cmd[t].cqid == 0) begin
          cq0_accepted++;
        end
      end
    end
  end

  // CANCEL CHECK
  always @(posedge clk) begin
    if (rst_n && cpl_dm_cancel_valid) begin
      automatic int t = int'(cpl_dm_cancel);
      if (!cmd[t].expect_cancel || cmd[t].cancel_seen)
        fail($sformatf("unexpected cancel of tag %0d", t));
      cmd[t].cancel_seen = 1'b1;
      cancel_seen++;
    end
  end

  // HOST MEMORY MODEL
  typedef struct {
    logic [63:0] addr;
    int tag;
    int id;
  } aw_rec_t;

  typedef struct {
    int tag;
    int due;
    bit error;
  } b_rec_t;

  logic [127:0] host_mem[longint];
  bit slot_unconsumed[longint];
  bit inject_cqe_errors;
  aw_rec_t aw_port_q[$];
  aw_rec_t aw_data_q[$];
  axi_w_t w_data_q[$];
  b_rec_t b_wait_q[16][$];
  bit b_hold;

  int cqe_tag_fifo[$];

  always @(posedge clk) begin
    if (rst_n && cpl_wr_req_valid && wr_cpl_req_ready) cqe_tag_fifo.push_back(int'(cpl_wr_req.tag));
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      host_dma_awready <= 1'b0;
      host_dma_wready  <= 1'b0;
      host_dma_bvalid  <= 1'b0;
    end else begin
      if (dma_host_awvalid && host_dma_awready) begin
        automatic aw_rec_t r;
        if (cqe_tag_fifo.size() == 0) fail("CQE AW on the port with none accepted");
        else begin
          r.tag  = cqe_tag_fifo.pop_front();
          r.addr = dma_host_aw.addr;
          r.id   = int'(dma_host_aw.id);
          if (r.id != (cq_vector[cmd[r.tag].cqid] % 16))
            fail($sformatf(
                 "CQE AWID %0d is not vector %0d mod 16 (tag %0d cq %0d)",
                 r.id,
                 cq_vector[cmd[r.tag].cqid],
                 r.tag,
                 cmd[r.tag].cqid
                 ));
          if (dma_host_aw.len != 0) fail("CQE AW len not zero");
          if (cq_of_address(r.addr) != cmd[r.tag].cqid) fail("CQE written outside its CQ");
          if (r.addr[3:0] != 0) fail("CQE address not 16-byte aligned");
          cmd[r.tag].cqe_seen = 1'b1;
          cmd[r.tag].aw_cycle = cycle;
          aw_data_q.push_back(r);
          if (cmd[r.tag].late_wanted) begin
            automatic action_t a;
            a.tag = r.tag;
            bdata_q.push_back(a);
          end
        end
      end
      host_dma_awready <= ($urandom % 4 != 0);

      // W may run ahead of its AW, so beats and AWs are paired in order.
      if (dma_host_wvalid && host_dma_wready) w_data_q.push_back(dma_host_w);
      while (aw_data_q.size() > 0 && w_data_q.size() > 0) begin
        automatic aw_rec_t r = aw_data_q.pop_front();
        automatic axi_w_t  w = w_data_q.pop_front();
        automatic b_rec_t  b;
        if (!w.last) fail("CQE beat without last");
        if (slot_unconsumed.exists(longint'(r.addr)) && slot_unconsumed[longint'(r.addr)])
          fail("CQE overwrote an entry the host has not consumed");
        slot_unconsumed[longint'(r.addr)] = 1'b1;
        if (r.addr[4]) begin
          if (w.strb != 32'hFFFF_0000) fail("CQE strobes wrong for the upper half");
          host_mem[longint'(r.addr)] = w.data[255:128];
        end else begin
          if (w.strb != 32'h0000_FFFF) fail("CQE strobes wrong for the lower half");
          host_mem[longint'(r.addr)] = w.data[127:0];
        end
        b.tag   = r.tag;
        b.due   = cycle + 3 + ($urandom % 12);
        b.error = inject_cqe_errors && ($urandom % 97 == 0);
        b_wait_q[r.id].push_back(b);
      end
      host_dma_wready <= ($urandom % 4 != 0);

      host_dma_bvalid <= 1'b0;
      if (!b_hold) begin
        automatic int start = $urandom % 16;
        for (int k = 0; k < 16; k++) begin
          automatic int id = (start + k) % 16;
          if (b_wait_q[id].size() > 0 && b_wait_q[id][0].due <= cycle
              && !(cmd[b_wait_q[id][0].tag].late_wanted && !cmd[b_wait_q[id][0].tag].late_sent)) begin
            automatic b_rec_t b = b_wait_q[id].pop_front();
            host_dma_bvalid <= 1'b1;
            host_dma_b.id   <= AXI_ID_W'(id);
            host_dma_b.resp <= b.error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
            if (b.error) fatal_expected++;
            cmd[b.tag].cqe_b_sent = 1'b1;
            break;
          end
        end
      end
    end
  end

  // LATENCY, from the FTL completion that closes the join to AW valid on the port
  always @(posedge clk) begin
    if (rst_n && measure_tag >= 0 && measure_start >= 0 && dma_host_awvalid) begin
      automatic int latency = cycle - measure_start;
      if (latency > latency_max) latency_max = latency;
      latency_samples++;
      if (latency > LATENCY_LIMIT)
        fail($sformatf("FTL completion to CQE AW took %0d cycles", latency));
      measure_tag   = -1;
      measure_start = -1;
    end
  end

  // RELEASE, INTERRUPT AND FATAL CHECKS
  bit intr_expect_valid = 1'b0;
  bit intr_expect_ien;
  int intr_expect_vector;

  always @(posedge clk) begin
    if (rst_n) begin
      if (cpl_all_release_valid) begin
        automatic int t = int'(cpl_all_release.tag);
        if (!cmd[t].busy || !cmd[t].cqe_b_sent)
          fail($sformatf("tag %0d released before its CQE B", t));
        else if (int'(cpl_all_release.sqid) != cmd[t].sqid) fail("release carries the wrong SQ");
        cmd[t].busy = 1'b0;
        if (!cmd[t].consumed) done_by_cid[cmd[t].cid] = cmd[t];
        if (cmd[t].expect_cancel && !cmd[t].cancel_seen) fail("expected cancel never came");
        if (cmd[t].late_wanted && !cmd[t].late_sent) fail("late error was not sent before release");
        completed++;
        free_tags.push_back(t);
      end
      // The interrupt pulse follows the CQE AW handshake by one cycle.
      if (intr_expect_valid) begin
        if (cpl_intr_cqe_valid != intr_expect_ien)
          fail("interrupt pulse does not follow the CQ's ien");
        if (cpl_intr_cqe_valid && int'(cpl_intr_cqe_vector) != intr_expect_vector)
          fail($sformatf("interrupt vector %0d, CQ has %0d", cpl_intr_cqe_vector, intr_expect_vector
               ));
      end else if (cpl_intr_cqe_valid) begin
        fail("interrupt pulse without a CQE AW");
      end
      intr_expect_valid = cpl_wr_req_valid && wr_cpl_req_ready && !ctrl_all_clear;
      if (intr_expect_valid) begin
        intr_expect_ien    = cq_ien[cmd[int'(cpl_wr_req.tag)].cqid];
        intr_expect_vector = cq_vector[cmd[int'(cpl_wr_req.tag)].cqid];
      end
      if (cpl_ctrl_fatal) fatal_seen++;
    end
  end

  // LATE ERROR EVENTS
  always @(posedge clk) begin
    if (!rst_n) begin
      mbx_cpl_event_ready <= 1'b0;
    end else begin
      if (cpl_mbx_event_valid && mbx_cpl_event_ready) begin
        if (late_events_expected.size() == 0) fail("late error event not expected");
        else begin
          automatic int e = late_events_expected.pop_front();
          late_seen++;
          if (cpl_mbx_event.kind != EVT_LATE_ERROR || int'(cpl_mbx_event.data) != e)
            fail("late error event carries the wrong SQ or CID");
        end
      end
      mbx_cpl_event_ready <= ($urandom % 3 != 0);
    end
  end

  // HOST CONSUMER
  // The head follows the model's own head, which create_cq returns to zero.
  always @(posedge clk) begin
    if (!rst_n) begin
      arb_cpl_cq_head <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) arb_cpl_cq_head[q] <= qptr_t'(cq_head[q]);
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (!cq_hold[q] && cq_size[q] > 0 && ($urandom % 3 != 0)) begin
          automatic longint addr = longint'({cq_base[q], 12'h000}) + longint'(cq_head[q] * 16);
          if (host_mem.exists(addr) && int'(host_mem[addr][112]) == cq_phase[q]) begin
            automatic nvme_cqe_t e = nvme_cqe_t'(host_mem[addr]);
            automatic int cid = int'(e.cid);
            slot_unconsumed[addr] = 1'b0;
            if (!cid_tag.exists(cid)) fail($sformatf("CQE with unknown CID %0d", cid));
            else begin
              automatic int t = cid_tag[cid];
              automatic command_t c = done_by_cid.exists(cid) ? done_by_cid[cid] : cmd[t];
              automatic int low = sq_head_at(c.sqid, c.dispatch_cycle);
              automatic int high = sq_head_at(c.sqid, c.aw_cycle);
              if (c.consumed) fail($sformatf("CID %0d completed twice", cid));
              if (c.cqid != q) fail("CQE on the wrong CQ");
              if (int'(e.sqid) != c.sqid) fail("CQE SQID wrong");
              if (e.status != c.status)
                fail($sformatf(
                     "CID %0d status %h, model %h (first %0d)", cid, e.status, c.status, c.first));
              if (e.dw0 != c.dw0) fail("CQE DW0 wrong");
              if (((int'(e.sqhd) - low + 4096) % 4096) > ((high - low + 4096) % 4096))
                fail("CQE SQHD outside the window of the completion");
              case (c.first)
                FIRST_FTL: ftl_status_seen++;
                FIRST_DM: dm_status_seen++;
                FIRST_XFER: xfer_status_seen++;
                default: ;
              endcase
              if (done_by_cid.exists(cid)) void'(done_by_cid.delete(cid));
              else cmd[t].consumed = 1'b1;
              cid_tag.delete(cid);
              cq_owed[q]--;
            end
            cq_head[q] = (cq_head[q] == cq_size[q]) ? 0 : cq_head[q] + 1;
            if (cq_head[q] == 0) cq_phase[q] ^= 1;
          end
        end
      end
    end
  end

  // COMMAND GENERATION
  function automatic nvme_status_t random_status(input int error_percent);
    if (($urandom % 100) < error_percent) begin
      case ($urandom % 3)
        0: return make_status(SC_DATA_XFER_ERROR, 0);
        1: return make_status(8'h81, 2);
        default: return make_status(SC_LBA_OUT_OF_RANGE, 0);
      endcase
    end
    return STATUS_SUCCESS;
  endfunction

  function automatic int new_command(input kind_e kind, input int sq);
    automatic int t = free_tags.pop_front();
    cmd[t] = '{kind: KIND_READ, first: FIRST_NONE, default: 0};
    cmd[t].busy = 1'b1;
    cmd[t].kind = kind;
    cmd[t].sqid = sq;
    cmd[t].cqid = sq;
    cmd[t].cid = next_cid;
    cmd[t].aw_cycle = -1;
    cmd[t].close_cycle = -1;
    cmd[t].status = STATUS_SUCCESS;
    cmd[t].dw0 = '0;
    cid_tag[next_cid] = t;
    next_cid = (next_cid + 1) % 65536;
    cq_owed[sq]++;
    return t;
  endfunction

  task automatic push_dispatch(input int t);
    automatic action_t a;
    a.tag = t;
    dispatch_q.push_back(a);
  endtask

  // Context reaches the unit before any completion of the tag.
  task automatic dispatch_and_wait(input int t);
    push_dispatch(t);
    while (cmd[t].dispatch_cycle == 0) @(posedge clk);
  endtask

  task automatic push_tag(ref action_t q[$], input int t, input nvme_status_t s);
    automatic action_t a;
    a.tag = t;
    a.status = s;
    a.dw0 = 32'(t * 7919 + 1);
    q.push_back(a);
  endtask

  // Runs one command through its steps with random gaps.
  task automatic run_command(input int t, input int error_percent);
    automatic kind_e kind = cmd[t].kind;
    dispatch_and_wait(t);
    repeat (1 + $urandom % 3) @(posedge clk);
    case (kind)
      KIND_READ: begin
        automatic int order = $urandom % 3;
        if ($urandom % 100 < error_percent / 2) begin
          automatic action_t a;
          a.tag = t;
          bdata_q.push_back(a);
          while (!cmd[t].early_b_sent) @(posedge clk);
        end
        if ($urandom % 100 < error_percent / 2) cmd[t].late_wanted = 1'b1;
        if (order == 0) begin
          push_tag(dm_q, t, random_status(error_percent));
          repeat ($urandom % 4) @(posedge clk);
          push_tag(ftl_q, t, random_status(error_percent));
        end else if (order == 1) begin
          push_tag(ftl_q, t, random_status(error_percent));
          repeat ($urandom % 4) @(posedge clk);
          push_tag(dm_q, t, random_status(error_percent));
        end else begin
          push_tag(ftl_q, t, random_status(error_percent));
          push_tag(dm_q, t, random_status(error_percent));
        end
      end
      KIND_FLUSH: push_tag(ftl_q, t, random_status(error_percent));
      KIND_ERROR: push_tag(err_q, t, make_status(SC_INVALID_NAMESPACE, 0));
      default: push_tag(fw_q, t, random_status(error_percent));
    endcase
  endtask

  task automatic wait_idle();
    automatic int guard = 0;
    while ((free_tags.size() != NUM_CMD_TAGS || cid_tag.size() != 0) && guard < 20000
           && failure == "") begin
      @(posedge clk);
      guard++;
    end
    if (free_tags.size() != NUM_CMD_TAGS || cid_tag.size() != 0)
      fail("commands did not all complete");
  endtask

  // DIRECTED CASES
  task automatic directed_latency();
    for (int i = 0; i < 8; i++) begin
      automatic int t = new_command(KIND_READ, 3);
      dispatch_and_wait(t);
      repeat (3) @(posedge clk);
      push_tag(dm_q, t, STATUS_SUCCESS);
      repeat (3) @(posedge clk);
      measure_tag   = t;
      measure_start = -1;
      push_tag(ftl_q, t, STATUS_SUCCESS);
      repeat (30) @(posedge clk);
    end
    wait_idle();
    if (latency_samples < 8 || latency_samples % 8 != 0) fail("latency was not measured");
  endtask

  task automatic directed_status();
    int t;
    // data mover error first, then FTL error
    t = new_command(KIND_READ, 4);
    dispatch_and_wait(t);
    repeat (2) @(posedge clk);
    push_tag(dm_q, t, make_status(SC_DATA_XFER_ERROR, 0));
    repeat (3) @(posedge clk);
    push_tag(ftl_q, t, make_status(SC_LBA_OUT_OF_RANGE, 0));
    // FTL error first, so the data mover is cancelled and its later error does not count
    t = new_command(KIND_READ, 4);
    dispatch_and_wait(t);
    repeat (2) @(posedge clk);
    push_tag(ftl_q, t, make_status(8'h81, 2));
    repeat (5) @(posedge clk);
    push_tag(dm_q, t, make_status(SC_DATA_XFER_ERROR, 0));
    // data-write B error before both halves
    t = new_command(KIND_READ, 4);
    dispatch_and_wait(t);
    repeat (2) @(posedge clk);
    begin
      automatic action_t a;
      a.tag = t;
      bdata_q.push_back(a);
    end
    while (!cmd[t].early_b_sent) @(posedge clk);
    push_tag(dm_q, t, STATUS_SUCCESS);
    push_tag(ftl_q, t, make_status(SC_LBA_OUT_OF_RANGE, 0));
    // FTL and data mover errors in one cycle
    t = new_command(KIND_READ, 4);
    dispatch_and_wait(t);
    repeat (3) @(posedge clk);
    push_tag(ftl_q, t, make_status(SC_LBA_OUT_OF_RANGE, 0));
    push_tag(dm_q, t, make_status(SC_DATA_XFER_ERROR, 0));
    // late data-write error after the CQE went out
    t = new_command(KIND_READ, 4);
    cmd[t].late_wanted = 1'b1;
    dispatch_and_wait(t);
    repeat (2) @(posedge clk);
    push_tag(dm_q, t, STATUS_SUCCESS);
    push_tag(ftl_q, t, STATUS_SUCCESS);
    wait_idle();
  endtask

  // A data-write B error from one cycle before to three cycles after the FTL completion that
  // closes the join. At offset 1 a second error follows at once and must not raise a second event.
  task automatic directed_b_window();
    for (int offset = -1; offset <= 3; offset++) begin
      automatic int t = new_command(KIND_READ, 4);
      automatic action_t b;
      b.tag = t;
      dispatch_and_wait(t);
      repeat (2) @(posedge clk);
      push_tag(dm_q, t, STATUS_SUCCESS);
      repeat (3) @(posedge clk);
      if (offset < 0) begin
        bdata_q.push_back(b);
        @(posedge clk);
        push_tag(ftl_q, t, STATUS_SUCCESS);
      end else begin
        push_tag(ftl_q, t, STATUS_SUCCESS);
        repeat (offset) @(posedge clk);
        bdata_q.push_back(b);
        if (offset == 1) begin
          @(posedge clk);
          bdata_q.push_back(b);
        end
      end
      wait_idle();
      if (offset < 1 && cmd[t].late_sent) fail($sformatf("B at offset %0d counted late", offset));
      if (offset >= 1 && !cmd[t].late_sent)
        fail($sformatf("B at offset %0d not counted late", offset));
    end
  endtask

  task automatic directed_back_to_back();
    // Flushes closing in consecutive cycles on one CQ, around its wrap.
    for (int round = 0; round < 6; round++) begin
      for (int i = 0; i < cq_size[5]; i++) begin
        automatic int t = new_command(KIND_FLUSH, 5);
        push_dispatch(t);
      end
      repeat (12) @(posedge clk);
      foreach (cmd[t]) begin
        if (cmd[t].busy && cmd[t].cqid == 5 && !cmd[t].ftl_done) push_tag(ftl_q, t, STATUS_SUCCESS);
      end
      wait_idle();
    end
  endtask

  task automatic directed_admin_full();
    // The host stops reading the admin CQ, and firmware completions past its room are refused.
    cq_hold[0] = 1'b1;
    for (int i = 0; i < cq_size[0] + 3; i++) begin
      automatic int t = new_command(KIND_FIRMWARE, 0);
      dispatch_and_wait(t);
      repeat (2) @(posedge clk);
      push_tag(fw_q, t, STATUS_SUCCESS);
      repeat (12) @(posedge clk);
    end
    repeat (100) @(posedge clk);
    if (refused == 0) fail("no admin completion was refused while the CQ was full");
    if (cq0_accepted != cq_size[0])
      fail($sformatf(
           "%0d admin completions accepted into %0d free entries", cq0_accepted, cq_size[0]));
    cq_hold[0] = 1'b0;
    wait_idle();
  endtask

  // A CQ is created again, over cleared host memory, while a Flush on it is in the join or status
  // stage. The CQE must land in slot 0 of the new queue, and the checker compares size and tail
  // with its own model.
  task automatic directed_create_race();
    for (int round = 0; round < 6; round++) begin
      automatic int delay = round % 2;
      automatic int size = (round % 3 == 2) ? 7 : 5 - round % 3;
      automatic int t = new_command(KIND_FLUSH, 4);
      dispatch_and_wait(t);
      push_tag(ftl_q, t, STATUS_SUCCESS);
      while (!(ftl_nvme_cpl_valid && nvme_ftl_cpl_ready && int'(ftl_nvme_cpl.tag) == t))
      @(posedge clk);
      repeat (delay) @(posedge clk);
      host_mem.delete();
      create_cq(4, size, cq_base[4], cq_vector[4], cq_ien[4]);
      cq_owed[4] = 1;
      wait_idle();
      if (cq_head[4] != 1) fail($sformatf("CQE after CREATE %0d cycles on not in slot 0", delay));
    end
    host_mem.delete();
    create_cq(4, 7, cq_base[4], cq_vector[4], cq_ien[4]);
  endtask

  task automatic random_traffic(input int count);
    for (int n = 0; n < count && failure == ""; n++) begin
      automatic int sq;
      automatic kind_e kind;
      automatic int pick = $urandom % 10;
      while ((free_tags.size() == 0) && failure == "") @(posedge clk);
      kind = (pick < 5) ? KIND_READ : (pick < 7) ? KIND_FLUSH : (pick < 8) ? KIND_ERROR
          : KIND_FIRMWARE;
      sq = 1 + $urandom % (NUM_CREATED_CQS - 1);
      if (kind == KIND_FIRMWARE && ($urandom % 2 == 0)) sq = 0;
      // admission keeps every I/O completion within its CQ's room
      if (sq != 0 && cq_owed[sq] >= cq_size[sq]) begin
        @(posedge clk);
        continue;
      end
      begin
        automatic int t = new_command(kind, sq);
        fork
          run_command(t, 20);
        join_none
      end
      repeat ($urandom % 3) @(posedge clk);
    end
    wait fork;
    wait_idle();
  endtask

  // Reset with completions in the pipeline and CQE responses held back. The unit comes out with
  // every tail at zero and nothing to send, and a recreated CQ fills from slot 0 with phase 1.
  task automatic reset_in_traffic();
    automatic int tags[$];
    create_cq(3, 63, 52'h0_0020_4000, 3, 1'b1);
    b_hold = 1'b1;
    for (int i = 0; i < 6; i++) begin
      automatic int t = new_command(KIND_FLUSH, 3);
      dispatch_and_wait(t);
      tags.push_back(t);
    end
    foreach (tags[i]) push_tag(ftl_q, tags[i], STATUS_SUCCESS);
    repeat (6) @(posedge clk);
    if (cpl_all_release_valid) fail("release while every CQE B is held");
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    dispatch_q.delete();
    ftl_q.delete();
    dm_q.delete();
    err_q.delete();
    fw_q.delete();
    bdata_q.delete();
    fw_pending_tag.delete();
    late_events_expected.delete();
    cqe_tag_fifo.delete();
    aw_data_q.delete();
    w_data_q.delete();
    for (int id = 0; id < 16; id++) b_wait_q[id].delete();
    host_mem.delete();
    slot_unconsumed.delete();
    cid_tag.delete();
    done_by_cid.delete();
    free_tags.delete();
    for (int t = 0; t < NUM_CMD_TAGS; t++) begin
      free_tags.push_back(t);
      cmd[t] = '{kind: KIND_READ, first: FIRST_NONE, default: 0};
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      cq_size[q] = 0;
      cq_owed[q] = 0;
    end
    b_hold = 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (cpl_wr_req_valid || cpl_all_release_valid || dma_host_awvalid)
      fail("CQE write or release in the first cycle after reset");
    foreach (cpl_arb_cq_tail[q]) if (cpl_arb_cq_tail[q] != '0) fail("tail not zero after reset");
    create_cq(3, 63, 52'h0_0020_4000, 3, 1'b1);
    directed_latency();
    if (cq_head[3] != 8) fail("completions after reset did not fill the CQ from slot 0");
  endtask

  task automatic quiesce_and_clear();
    automatic int t;
    inject_cqe_errors = 1'b0;
    // Quiesce holds back new CQEs, and taking it down lets them go.
    ctrl_all_quiesce <= 1'b1;
    for (int i = 0; i < 4; i++) begin
      t = new_command(KIND_FLUSH, 6);
      dispatch_and_wait(t);
      repeat (2) @(posedge clk);
      push_tag(ftl_q, t, STATUS_SUCCESS);
    end
    repeat (40) @(posedge clk);
    if (dma_host_awvalid || cpl_wr_req_valid) fail("CQE offered during quiesce");
    ctrl_all_quiesce <= 1'b0;
    wait_idle();

    // Clear returns every tail to zero, and a recreated CQ starts at slot 0 with phase 1.
    ctrl_all_clear <= 1'b1;
    @(posedge clk);
    ctrl_all_clear <= 1'b0;
    @(posedge clk);
    foreach (cpl_arb_cq_tail[q]) if (cpl_arb_cq_tail[q] != '0) fail("tail not cleared");
    host_mem.delete();
    create_cq(1, 7, 52'h0_0000_5000, 1, 1'b1);
    t = new_command(KIND_FLUSH, 1);
    dispatch_and_wait(t);
    repeat (2) @(posedge clk);
    push_tag(ftl_q, t, STATUS_SUCCESS);
    wait_idle();
    if (cq_head[1] != 1) fail("completion after clear did not land in slot 0");
  endtask

  // STIMULUS
  initial begin
    failure = "";
    cycle = 0;
    next_cid = 1;
    measure_tag = -1;
    measure_start = -1;
    latency_max = 0;
    rst_n = 1'b0;
    ctrl_all_quiesce = 1'b0;
    ctrl_all_clear = 1'b0;
    ctrl_all_qcfg_valid = 1'b0;
    b_hold = 1'b0;
    inject_cqe_errors = 1'b1;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      cq_size[q] = 0;
      cq_hold[q] = 1'b0;
    end
    for (int t = 0; t < NUM_CMD_TAGS; t++) begin
      free_tags.push_back(t);
      cmd[t] = '{kind: KIND_READ, first: FIRST_NONE, default: 0};
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    create_cq(0, 3, 52'h0_0000_1000, 0, 1'b1);
    create_cq(1, 1, 52'h0_0000_2000, 1, 1'b1);
    create_cq(2, 15, 52'h0_0001_3000, 17, 1'b0);
    create_cq(3, 63, 52'h0_0020_4000, 3, 1'b1);
    create_cq(4, 7, 52'h0_0300_5000, 4, 1'b1);
    create_cq(5, 4, 52'hF_FFFF_F000, 5, 1'b0);
    create_cq(6, 4095, 52'h0_0002_FFF8, 6, 1'b1);
    create_cq(7, 2, 52'h1_2345_6000, 40, 1'b1);
    create_cq(8, 31, 52'h0_0000_9000, 8, 1'b1);

    directed_latency();
    directed_status();
    directed_b_window();
    directed_back_to_back();
    directed_admin_full();
    directed_create_race();
    random_traffic(RANDOM_COMMANDS);
    quiesce_and_clear();
    reset_in_traffic();

    if (failure == "" && fatal_seen != fatal_expected)
      fail($sformatf("%0d fatal pulses for %0d CQE B errors", fatal_seen, fatal_expected));
    if (failure == "" && late_events_expected.size() != 0) fail("late error events missing");
    if (failure == "" && (xfer_status_seen == 0 || dm_status_seen == 0 || ftl_status_seen == 0
        || late_seen == 0 || cancel_seen == 0 || same_cycle_joins == 0))
      fail("a status source, late event or cancel was never exercised");
    if (failure == "") begin
      $display("MEASURE %s_ftl_to_cqe_aw_cycles max=%0d samples=%0d", TEST_NAME, latency_max,
               latency_samples);
      $display("MEASURE %s commands=%0d refused=%0d fatal=%0d late=%0d cancel=%0d same_cycle=%0d",
               TEST_NAME, completed, refused, fatal_seen, late_seen, cancel_seen, same_cycle_joins);
      $display("TEST PASS %s", TEST_NAME);
    end else begin
      $display("TEST FAIL %s: %s", TEST_NAME, failure);
    end
    $finish;
  end

endmodule
