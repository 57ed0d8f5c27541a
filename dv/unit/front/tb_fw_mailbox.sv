// Unit testbench of the firmware mailbox registers, queues and handshakes.
module tb_fw_mailbox;
  import okn_pkg::*;

  localparam int unsigned NUM_QUEUES = 129;
  localparam int unsigned NUM_CMD_TAGS = 1024;
  localparam int unsigned NUM_GROUPS = 64;
  localparam int unsigned NUM_SLOTS = 32;
  localparam int unsigned NUM_NAMESPACES = 16;
  localparam longint WATCHDOG_CYCLES = 400_000;
  localparam int unsigned WIN_LATENCY = 2;

  // Mailbox offsets and reset values as the register table gives them
  localparam logic [15:0] A_MBX_VERSION = 16'h000;
  localparam logic [15:0] A_IRQ_STATUS = 16'h004;
  localparam logic [15:0] A_IRQ_ENABLE = 16'h008;
  localparam logic [15:0] A_FWD_POP = 16'h010;
  localparam logic [15:0] A_FWD_COUNT = 16'h014;
  localparam logic [15:0] A_FW_HELD = 16'h018;
  localparam logic [15:0] A_EVT_POP = 16'h020;
  localparam logic [15:0] A_EVT_COUNT = 16'h024;
  localparam logic [15:0] A_CPL_DW0 = 16'h030;
  localparam logic [15:0] A_CPL_POST = 16'h034;
  localparam logic [15:0] A_CTRL_ACK = 16'h040;
  localparam logic [15:0] A_Q_QID = 16'h050;
  localparam logic [15:0] A_Q_BASE_LO = 16'h054;
  localparam logic [15:0] A_Q_BASE_HI = 16'h058;
  localparam logic [15:0] A_Q_SIZE = 16'h05C;
  localparam logic [15:0] A_Q_ATTR = 16'h060;
  localparam logic [15:0] A_Q_CMD = 16'h064;
  localparam logic [15:0] A_Q_INFLIGHT = 16'h068;
  localparam logic [15:0] A_ARB_CFG = 16'h070;
  localparam logic [15:0] A_GRP_SEL = 16'h080;
  localparam logic [15:0] A_GRP_T_PEAK = 16'h084;
  localparam logic [15:0] A_NS_SEL = 16'h0A0;
  localparam logic [15:0] A_NS_SIZE_LO = 16'h0A4;
  localparam logic [15:0] A_NS_SIZE_HI = 16'h0A8;
  localparam logic [15:0] A_NS_ATTR = 16'h0AC;
  localparam logic [15:0] A_VEC_SEL = 16'h0B0;
  localparam logic [15:0] A_VEC_COAL = 16'h0B4;
  localparam logic [15:0] A_INTR_TICK = 16'h0B8;
  localparam logic [15:0] A_SLOT_LIMITS = 16'h0C0;
  localparam logic [15:0] A_WIN_TAG = 16'h100;
  localparam logic [15:0] A_WIN_DATA = 16'h140;
  localparam logic [15:0] A_FW_SLOT_LIMIT = 16'h0C4;
  localparam logic [15:0] A_SLOT_ALLOC = 16'h180;
  localparam logic [15:0] A_SLOT_FREE = 16'h184;
  localparam logic [15:0] A_SLOT_HELD = 16'h188;
  localparam logic [15:0] A_SLOT_ROW = 16'h18C;
  localparam logic [15:0] A_TASK_XFER = 16'h190;
  localparam logic [15:0] A_TASK_OFFSET = 16'h194;
  localparam logic [15:0] A_TASK_LEN = 16'h198;
  localparam logic [15:0] A_TASK_POST = 16'h19C;
  localparam logic [15:0] A_TASK_BUSY = 16'h1A0;
  localparam logic [15:0] A_SLOT_DATA = 16'h1C0;
  localparam int unsigned MAX_TASKS = 8;
  localparam logic [31:0] EXP_VERSION = 32'h0001_0000;
  localparam logic [31:0] EXP_TICK_RESET = 32'd57500;
  localparam logic [31:0] EXP_SLOT_LIMITS_RESET = 32'h0000_1010;
  localparam logic [31:0] EXP_FW_SLOT_LIMIT_RESET = 32'd4;

  logic   clk;
  logic   rst_n;
  longint cycle;
  int     errors;

  `include "tb_axil_master.svh"

  longint m_b_done_cycle;

  always @(negedge clk) begin
    #1;
    if (m_bvalid && m_bready) m_b_done_cycle = cycle;
  end

  logic                            ctrl_all_clear;
  logic                            mbx_ctrl_qcfg_valid;
  logic                            ctrl_mbx_qcfg_ready;
  logic                            ctrl_mbx_qcfg_refused;
  queue_cfg_t                      mbx_ctrl_qcfg;
  arb_cfg_t                        mbx_arb_cfg;
  qid_t                            mbx_arb_stat_qid;
  logic       [       CMD_TAG_W:0] arb_mbx_stat_inflight;
  logic                            mbx_reg_cfg_valid;
  group_cfg_t                      mbx_reg_cfg;
  ns_entry_t  [NUM_NAMESPACES-1:0] mbx_parse_ns;
  logic                            mbx_intr_vec_cfg_valid;
  vec_cfg_t                        mbx_intr_vec_cfg;
  logic       [              31:0] mbx_intr_tick;
  logic       [          SLOT_W:0] mbx_buf_wr_limit;
  logic       [          SLOT_W:0] mbx_buf_ftl_limit;
  logic                            parse_mbx_fwd_valid;
  logic                            mbx_parse_fwd_ready;
  cmd_tag_t                        parse_mbx_fwd;
  logic                            mbx_parse_win_valid;
  cmd_tag_t                        mbx_parse_win_tag;
  logic       [               3:0] mbx_parse_win_dword;
  logic                            parse_mbx_win_valid;
  logic       [              31:0] parse_mbx_win_data;
  logic                            mbx_cpl_fw_valid;
  logic                            cpl_mbx_fw_ready;
  fw_cpl_t                         mbx_cpl_fw;
  logic                            cpl_mbx_fw_result_valid;
  logic                            cpl_mbx_fw_refused;
  logic       [               2:0] src_valid;
  logic       [               2:0] src_ready;
  fw_event_t  [               2:0] src_event;
  logic                            mbx_ctrl_reset_ack;
  logic                            mbx_ctrl_shutdown_ack;
  logic       [       CMD_TAG_W:0] mbx_ctrl_fw_held;
  logic                            mbx_fw_irq;
  logic                            ctrl_all_quiesce;
  logic       [          SLOT_W:0] mbx_buf_fw_limit;
  logic                            mbx_buf_fw_alloc_valid;
  logic                            buf_mbx_fw_alloc_ready;
  slot_t                           buf_mbx_fw_alloc_slot;
  logic                            mbx_buf_fw_free_valid;
  slot_t                           mbx_buf_fw_free;
  logic                            mbx_buf_win_req_valid;
  logic                            buf_mbx_win_req_ready;
  media_req_t                      mbx_buf_win_req;
  logic                            buf_mbx_win_rdata_valid;
  buf_row_t                        buf_mbx_win_rdata;
  logic                            mbx_all_task_valid;
  logic                            all_mbx_task_ready;
  fw_task_t                        mbx_all_task;
  logic                            mbx_prp_task_valid;
  logic                            prp_mbx_task_ready;
  fw_task_t                        mbx_prp_task;
  logic                            prp_mbx_window_valid;
  cmd_tag_t                        prp_mbx_window_tag;
  logic                            dm_mbx_task_done_valid;
  tag_status_t                     dm_mbx_task_done;
  logic                            dm_mbx_aw_valid;
  cmd_tag_t                        dm_mbx_aw_tag;
  logic                            wr_mbx_data_rsp_valid;
  wr_rsp_t                         wr_mbx_data_rsp;
  logic                            ctrl_all_qcfg_valid;
  queue_cfg_t                      ctrl_all_qcfg;
  logic                            parse_cpl_ctx_valid;
  cpl_dispatch_t                   parse_cpl_ctx;

  okn_fw_mailbox #(
      .NUM_QUEUES    (NUM_QUEUES),
      .NUM_CMD_TAGS  (NUM_CMD_TAGS),
      .NUM_GROUPS    (NUM_GROUPS),
      .NUM_NAMESPACES(NUM_NAMESPACES),
      .NUM_SLOTS     (NUM_SLOTS)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctrl_all_clear         (ctrl_all_clear),
      .ctrl_all_quiesce       (ctrl_all_quiesce),
      .fw_mbx_awvalid         (m_awvalid),
      .mbx_fw_awready         (m_awready),
      .fw_mbx_aw              (m_aw),
      .fw_mbx_wvalid          (m_wvalid),
      .mbx_fw_wready          (m_wready),
      .fw_mbx_w               (m_w),
      .mbx_fw_bvalid          (m_bvalid),
      .fw_mbx_bready          (m_bready),
      .mbx_fw_bresp           (m_bresp),
      .fw_mbx_arvalid         (m_arvalid),
      .mbx_fw_arready         (m_arready),
      .fw_mbx_ar              (m_ar),
      .mbx_fw_rvalid          (m_rvalid),
      .fw_mbx_rready          (m_rready),
      .mbx_fw_r               (m_r),
      .mbx_fw_irq             (mbx_fw_irq),
      .mbx_ctrl_qcfg_valid    (mbx_ctrl_qcfg_valid),
      .ctrl_mbx_qcfg_ready    (ctrl_mbx_qcfg_ready),
      .ctrl_mbx_qcfg_refused  (ctrl_mbx_qcfg_refused),
      .mbx_ctrl_qcfg          (mbx_ctrl_qcfg),
      .mbx_arb_cfg            (mbx_arb_cfg),
      .mbx_arb_stat_qid       (mbx_arb_stat_qid),
      .arb_mbx_stat_inflight  (arb_mbx_stat_inflight),
      .mbx_reg_cfg_valid      (mbx_reg_cfg_valid),
      .mbx_reg_cfg            (mbx_reg_cfg),
      .mbx_parse_ns           (mbx_parse_ns),
      .mbx_intr_vec_cfg_valid (mbx_intr_vec_cfg_valid),
      .mbx_intr_vec_cfg       (mbx_intr_vec_cfg),
      .mbx_intr_tick          (mbx_intr_tick),
      .mbx_buf_wr_limit       (mbx_buf_wr_limit),
      .mbx_buf_ftl_limit      (mbx_buf_ftl_limit),
      .parse_mbx_fwd_valid    (parse_mbx_fwd_valid),
      .mbx_parse_fwd_ready    (mbx_parse_fwd_ready),
      .parse_mbx_fwd          (parse_mbx_fwd),
      .mbx_parse_win_valid    (mbx_parse_win_valid),
      .mbx_parse_win_tag      (mbx_parse_win_tag),
      .mbx_parse_win_dword    (mbx_parse_win_dword),
      .parse_mbx_win_valid    (parse_mbx_win_valid),
      .parse_mbx_win_data     (parse_mbx_win_data),
      .mbx_cpl_fw_valid       (mbx_cpl_fw_valid),
      .cpl_mbx_fw_ready       (cpl_mbx_fw_ready),
      .mbx_cpl_fw             (mbx_cpl_fw),
      .cpl_mbx_fw_result_valid(cpl_mbx_fw_result_valid),
      .cpl_mbx_fw_refused     (cpl_mbx_fw_refused),
      .arb_mbx_event_valid    (src_valid[0]),
      .mbx_arb_event_ready    (src_ready[0]),
      .arb_mbx_event          (src_event[0]),
      .ctrl_mbx_event_valid   (src_valid[1]),
      .mbx_ctrl_event_ready   (src_ready[1]),
      .ctrl_mbx_event         (src_event[1]),
      .cpl_mbx_event_valid    (src_valid[2]),
      .mbx_cpl_event_ready    (src_ready[2]),
      .cpl_mbx_event          (src_event[2]),
      .mbx_ctrl_reset_ack     (mbx_ctrl_reset_ack),
      .mbx_ctrl_shutdown_ack  (mbx_ctrl_shutdown_ack),
      .mbx_ctrl_fw_held       (mbx_ctrl_fw_held),
      .mbx_buf_fw_limit       (mbx_buf_fw_limit),
      .mbx_buf_fw_alloc_valid (mbx_buf_fw_alloc_valid),
      .buf_mbx_fw_alloc_ready (buf_mbx_fw_alloc_ready),
      .buf_mbx_fw_alloc_slot  (buf_mbx_fw_alloc_slot),
      .mbx_buf_fw_free_valid  (mbx_buf_fw_free_valid),
      .mbx_buf_fw_free        (mbx_buf_fw_free),
      .mbx_buf_win_req_valid  (mbx_buf_win_req_valid),
      .buf_mbx_win_req_ready  (buf_mbx_win_req_ready),
      .mbx_buf_win_req        (mbx_buf_win_req),
      .buf_mbx_win_rdata_valid(buf_mbx_win_rdata_valid),
      .buf_mbx_win_rdata      (buf_mbx_win_rdata),
      .mbx_all_task_valid     (mbx_all_task_valid),
      .all_mbx_task_ready     (all_mbx_task_ready),
      .mbx_all_task           (mbx_all_task),
      .mbx_prp_task_valid     (mbx_prp_task_valid),
      .prp_mbx_task_ready     (prp_mbx_task_ready),
      .mbx_prp_task           (mbx_prp_task),
      .prp_mbx_window_valid   (prp_mbx_window_valid),
      .prp_mbx_window_tag     (prp_mbx_window_tag),
      .dm_mbx_task_done_valid (dm_mbx_task_done_valid),
      .dm_mbx_task_done       (dm_mbx_task_done),
      .dm_mbx_aw_valid        (dm_mbx_aw_valid),
      .dm_mbx_aw_tag          (dm_mbx_aw_tag),
      .wr_mbx_data_rsp_valid  (wr_mbx_data_rsp_valid),
      .wr_mbx_data_rsp        (wr_mbx_data_rsp),
      .ctrl_all_qcfg_valid    (ctrl_all_qcfg_valid),
      .ctrl_all_qcfg          (ctrl_all_qcfg),
      .parse_cpl_ctx_valid    (parse_cpl_ctx_valid),
      .parse_cpl_ctx          (parse_cpl_ctx)
  );

  // CLOCK, CYCLE COUNT, WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        $display("TEST FAIL fw_mailbox: watchdog after %0d cycles", cycle);
        $finish;
      end
    end
  end

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // UNIT STUBS
  // Every stub drives at the falling edge and samples one time unit later.

  // forwarded tags from parse
  cmd_tag_t fwd_to_send[$];
  int unsigned fwd_valid_percent;

  always @(negedge clk) begin
    if (!parse_mbx_fwd_valid && fwd_to_send.size() != 0 && $urandom_range(
            0, 99
        ) < fwd_valid_percent) begin
      parse_mbx_fwd_valid = 1'b1;
      parse_mbx_fwd = fwd_to_send.pop_front();
    end
    #1;
    if (parse_mbx_fwd_valid && mbx_parse_fwd_ready) begin
      @(negedge clk);
      parse_mbx_fwd_valid = 1'b0;
      parse_mbx_fwd = cmd_tag_t'($urandom);
    end
  end

  // SQE window: the dword comes back a fixed two cycles after the request
  function automatic logic [31:0] win_pattern(input cmd_tag_t tag, input logic [3:0] dword);
    return {tag, 2'b10, dword, 16'hC0DE ^ {6'd0, tag}};
  endfunction

  logic        [31:0] win_pipe_data [WIN_LATENCY];
  logic               win_pipe_valid[WIN_LATENCY];
  int unsigned        win_requests;

  logic [31:0] sqe_table[cmd_tag_t][16];

  always @(negedge clk) begin
    parse_mbx_win_valid = win_pipe_valid[WIN_LATENCY-1];
    parse_mbx_win_data  = win_pipe_valid[WIN_LATENCY-1] ? win_pipe_data[WIN_LATENCY-1] : $urandom;
    for (int i = WIN_LATENCY - 1; i > 0; i--) begin
      win_pipe_valid[i] = win_pipe_valid[i-1];
      win_pipe_data[i]  = win_pipe_data[i-1];
    end
    #1;
    win_pipe_valid[0] = mbx_parse_win_valid;
    if (sqe_table.exists(mbx_parse_win_tag)) begin
      win_pipe_data[0] = sqe_table[mbx_parse_win_tag][mbx_parse_win_dword];
    end else begin
      win_pipe_data[0] = win_pattern(mbx_parse_win_tag, mbx_parse_win_dword);
    end
    if (mbx_parse_win_valid) win_requests++;
  end

  // STAGING BUFFER STUB
  // Slots come from a free list unless refused; the media side takes window requests with
  // random ready and returns read rows three cycles later from a dword model.
  int unsigned pool_ready_percent;
  int unsigned win_ready_percent;
  bit pool_free[32];
  logic [31:0] buf_model[32][64][16];
  buf_row_t win_pipe_row[3];
  logic win_pipe_rd[3];
  int unsigned win_buf_accesses;
  longint win_buf_last_write_cycle;
  longint win_buf_last_read_cycle;

  always @(negedge clk) begin
    int unsigned pick;
    buf_row_t row;
    buf_mbx_win_rdata_valid = win_pipe_rd[2];
    buf_mbx_win_rdata = win_pipe_rd[2] ? win_pipe_row[2] : buf_row_t'({16{$urandom}});
    win_pipe_rd[2] = win_pipe_rd[1];
    win_pipe_row[2] = win_pipe_row[1];
    win_pipe_rd[1] = win_pipe_rd[0];
    win_pipe_row[1] = win_pipe_row[0];
    win_pipe_rd[0] = 1'b0;
    buf_mbx_win_req_ready = ($urandom_range(0, 99) < win_ready_percent);
    // the lowest free slot at or above a random start
    pick = $urandom_range(0, 31);
    buf_mbx_fw_alloc_slot = slot_t'(pick);
    for (int k = 0; k < 32; k++) begin
      if (pool_free[(pick+k)%32]) begin
        buf_mbx_fw_alloc_slot = slot_t'((pick + k) % 32);
        break;
      end
    end
    // the pool enforces FW_SLOT_LIMIT and refuses at random otherwise
    begin
      int unsigned taken;
      taken = 0;
      for (int k = 0; k < 32; k++) if (!pool_free[k]) taken++;
      buf_mbx_fw_alloc_ready = pool_free[buf_mbx_fw_alloc_slot] && (taken < mbx_buf_fw_limit) &&
          ($urandom_range(0, 99) < pool_ready_percent);
    end
    #1;
    if (rst_n && mbx_buf_fw_alloc_valid && buf_mbx_fw_alloc_ready) begin
      pool_free[buf_mbx_fw_alloc_slot] = 1'b0;
    end
    if (rst_n && mbx_buf_fw_free_valid) begin
      if (pool_free[mbx_buf_fw_free]) fail($sformatf("free of slot %0d that is free", mbx_buf_fw_free));
      pool_free[mbx_buf_fw_free] = 1'b1;
    end
    if (rst_n && mbx_buf_win_req_valid && buf_mbx_win_req_ready) begin
      win_buf_accesses++;
      for (int k = 0; k < 16; k++) begin
        row[k*32+:32] = buf_model[mbx_buf_win_req.slot][mbx_buf_win_req.row][k];
      end
      if (mbx_buf_win_req.write) begin
        if ($countones(mbx_buf_win_req.dword_en) != 1) fail("window write of more than one dword");
        for (int k = 0; k < 16; k++) begin
          if (mbx_buf_win_req.dword_en[k]) begin
            buf_model[mbx_buf_win_req.slot][mbx_buf_win_req.row][k] = mbx_buf_win_req.data[k*32+:32];
          end
        end
        win_buf_last_write_cycle = cycle;
      end else begin
        win_pipe_rd[0]  = 1'b1;
        win_pipe_row[0] = row;
        win_buf_last_read_cycle = cycle;
      end
    end
  end

  // PRP STUB
  // Takes tasks with random ready and reports their windows present after a random wait, in
  // any order. The data mover may take a task only after that report.
  int unsigned prp_ready_percent;
  bit          prp_hold;
  fw_task_t    prp_waiting[$];
  fw_task_t    window_told[cmd_tag_t];

  always @(negedge clk) begin
    prp_mbx_task_ready = ($urandom_range(0, 99) < prp_ready_percent);
    #1;
    if (rst_n && !ctrl_all_clear && mbx_prp_task_valid && prp_mbx_task_ready) begin
      prp_waiting.push_back(mbx_prp_task);
    end
  end

  initial begin
    prp_mbx_window_valid = 1'b0;
    prp_mbx_window_tag = '0;
    forever begin
      @(negedge clk);
      prp_mbx_window_valid = 1'b0;
      if (ctrl_all_clear) prp_waiting.delete();
      if (!prp_hold && prp_waiting.size() > 0 && $urandom_range(0, 7) == 0) begin
        int pick;
        pick = $urandom_range(0, prp_waiting.size() - 1);
        prp_mbx_window_valid = 1'b1;
        prp_mbx_window_tag = prp_waiting[pick].tag;
        window_told[prp_waiting[pick].tag] = prp_waiting[pick];
        prp_waiting.delete(pick);
      end
    end
  end

  // DATA PATH STUB
  // Takes task dispatches with random ready, and plays each task's writes, B responses and done.
  int unsigned task_ready_percent;
  fw_task_t dispatched[$];
  typedef struct {
    fw_task_t    task_value;
    int unsigned writes;
    int unsigned bad_b;   // index of the B that returns SLVERR, or writes for none
    logic [7:0]  done_sc;
  } dp_job_t;
  dp_job_t dp_jobs[$];
  int unsigned dp_writes_plan;
  int unsigned dp_bad_b_plan;
  logic [7:0] dp_done_sc_plan;
  bit dp_hold;
  bit dp_b_with_done;  // every B waits, and the first comes in the cycle of the done

  always @(negedge clk) begin
    all_mbx_task_ready = ($urandom_range(0, 99) < task_ready_percent);
    #1;
    if (rst_n && mbx_all_task_valid && all_mbx_task_ready) begin
      dp_job_t job;
      if (!window_told.exists(mbx_all_task.tag)) begin
        fail($sformatf("task of tag %h dispatched before its windows", mbx_all_task.tag));
      end else begin
        if (window_told[mbx_all_task.tag] != mbx_all_task) begin
          fail($sformatf("task of tag %h differs from the one sent to okn_prp", mbx_all_task.tag));
        end
        window_told.delete(mbx_all_task.tag);
      end
      dispatched.push_back(mbx_all_task);
      job.task_value = mbx_all_task;
      job.writes = (mbx_all_task.dir == DIR_TO_HOST) ? dp_writes_plan : 0;
      job.bad_b = dp_bad_b_plan;
      job.done_sc = dp_done_sc_plan;
      dp_jobs.push_back(job);
    end
  end

  // one job at a time: its writes, its done, then its B responses in random order with the done
  initial begin
    dm_mbx_task_done_valid = 1'b0;
    dm_mbx_task_done = '0;
    dm_mbx_aw_valid = 1'b0;
    dm_mbx_aw_tag = '0;
    wr_mbx_data_rsp_valid = 1'b0;
    wr_mbx_data_rsp = '0;
    forever begin
      dp_job_t job;
      int unsigned b_left;
      int unsigned b_index;
      @(negedge clk);
      if (dp_jobs.size() == 0 || dp_hold) continue;
      job = dp_jobs.pop_front();
      repeat ($urandom_range(0, 6)) @(negedge clk);
      for (int w = 0; w < job.writes; w++) begin
        dm_mbx_aw_valid = 1'b1;
        dm_mbx_aw_tag = job.task_value.tag;
        @(negedge clk);
        dm_mbx_aw_valid = 1'b0;
        repeat ($urandom_range(0, 2)) @(negedge clk);
      end
      b_left = job.writes;
      b_index = 0;
      // B responses of early writes may come back before the done
      while (b_left != 0 && !dp_b_with_done && $urandom_range(0, 1) == 0) begin
        wr_mbx_data_rsp_valid = 1'b1;
        wr_mbx_data_rsp.tag = job.task_value.tag;
        wr_mbx_data_rsp.resp = (b_index == job.bad_b) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        wr_mbx_data_rsp.discard = 1'b0;
        @(negedge clk);
        wr_mbx_data_rsp_valid = 1'b0;
        b_left--;
        b_index++;
      end
      dm_mbx_task_done_valid = 1'b1;
      dm_mbx_task_done.tag = job.task_value.tag;
      dm_mbx_task_done.status = STATUS_SUCCESS;
      dm_mbx_task_done.status.sc = job.done_sc;
      // a B response in the cycle of the done
      if (b_left != 0 && (dp_b_with_done || $urandom_range(0, 1) == 0)) begin
        wr_mbx_data_rsp_valid = 1'b1;
        wr_mbx_data_rsp.tag = job.task_value.tag;
        wr_mbx_data_rsp.resp = (b_index == job.bad_b) ? AXI_RESP_DECERR : AXI_RESP_OKAY;
        b_left--;
        b_index++;
      end
      @(negedge clk);
      dm_mbx_task_done_valid = 1'b0;
      wr_mbx_data_rsp_valid = 1'b0;
      while (b_left != 0) begin
        repeat ($urandom_range(0, 20)) @(negedge clk);
        wr_mbx_data_rsp_valid = 1'b1;
        wr_mbx_data_rsp.tag = job.task_value.tag;
        wr_mbx_data_rsp.resp = (b_index == job.bad_b) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        @(negedge clk);
        wr_mbx_data_rsp_valid = 1'b0;
        b_left--;
        b_index++;
      end
    end
  end

  // completion unit: random ready, result after 0 to 3 cycles, refusals on request
  // Like okn_cpl, the stub forgets a post it takes in the clear cycle and a result still owed.
  fw_cpl_t cpl_taken[$];
  int unsigned cpl_ready_percent;
  logic cpl_refuse_next;
  int unsigned cpl_result_wait;
  logic cpl_result_pending;
  logic cpl_result_refused;
  int unsigned cpl_dropped_at_clear;

  always @(negedge clk) begin
    cpl_mbx_fw_result_valid = 1'b0;
    cpl_mbx_fw_refused = 1'b0;
    if (cpl_result_pending) begin
      if (cpl_result_wait == 0) begin
        cpl_mbx_fw_result_valid = 1'b1;
        cpl_mbx_fw_refused = cpl_result_refused;
        cpl_result_pending = 1'b0;
      end else begin
        cpl_result_wait--;
      end
    end
    cpl_mbx_fw_ready = !cpl_result_pending && !cpl_mbx_fw_result_valid &&
        ($urandom_range(0, 99) < cpl_ready_percent);
    // a result in the cycle of the handshake itself
    if (cpl_mbx_fw_ready && $urandom_range(0, 3) == 0) begin
      #1;
      if (mbx_cpl_fw_valid && ctrl_all_clear) begin
        cpl_dropped_at_clear++;
      end else if (mbx_cpl_fw_valid) begin
        cpl_mbx_fw_result_valid = 1'b1;
        cpl_mbx_fw_refused = cpl_refuse_next;
        cpl_taken.push_back(mbx_cpl_fw);
        cpl_result_wait = 0;
      end
    end else begin
      #1;
      if (ctrl_all_clear) begin
        cpl_result_pending = 1'b0;
        if (mbx_cpl_fw_valid && cpl_mbx_fw_ready) cpl_dropped_at_clear++;
      end else if (mbx_cpl_fw_valid && cpl_mbx_fw_ready) begin
        cpl_taken.push_back(mbx_cpl_fw);
        cpl_result_pending = 1'b1;
        cpl_result_refused = cpl_refuse_next;
        cpl_result_wait = $urandom_range(0, 3);
      end
    end
  end

  // controller side of queue commands
  typedef struct {
    longint     cycle;
    queue_cfg_t cfg;
  } qcfg_seen_t;

  qcfg_seen_t qcfg_taken[$];
  int unsigned qcfg_ready_percent;
  logic        qcfg_refuse_next;  // the controller refuses the next command it takes
  int unsigned qcfg_refused_count;

  // The refusal is held from the cycle after the handshake until the next one.
  always @(negedge clk) begin
    ctrl_mbx_qcfg_ready = ($urandom_range(0, 99) < qcfg_ready_percent);
    #1;
    if (mbx_ctrl_qcfg_valid && ctrl_mbx_qcfg_ready) begin
      qcfg_taken.push_back('{cycle, mbx_ctrl_qcfg});
      @(posedge clk);
      ctrl_mbx_qcfg_refused <= qcfg_refuse_next;
    end
  end

  // in-flight count of the queue named one cycle earlier
  function automatic logic [CMD_TAG_W:0] inflight_of(input qid_t qid);
    return (CMD_TAG_W + 1)'(qid) * 3 + 1;
  endfunction

  always @(negedge clk) begin
    arb_mbx_stat_inflight = inflight_of(mbx_arb_stat_qid);
  end

  // event sources
  fw_event_t events_to_send[3][$];
  fw_event_t events_stored[$];
  int unsigned event_source_of[$];
  int unsigned event_valid_percent;

  for (genvar s = 0; s < 3; s++) begin : g_source
    always @(negedge clk) begin
      if (!src_valid[s] && events_to_send[s].size() != 0 && $urandom_range(
              0, 99
          ) < event_valid_percent) begin
        src_valid[s] = 1'b1;
        src_event[s] = events_to_send[s].pop_front();
      end
      #1;
      if (src_valid[s] && src_ready[s]) begin
        events_stored.push_back(src_event[s]);
        event_source_of.push_back(s);
        @(negedge clk);
        src_valid[s] = 1'b0;
        src_event[s] = fw_event_t'($urandom);
      end
    end
  end

  // pulse monitors
  group_cfg_t reg_cfg_seen[$];
  vec_cfg_t vec_cfg_seen[$];
  int unsigned reset_acks;
  int unsigned shutdown_acks;

  always @(negedge clk) begin
    #1;
    if (rst_n) begin
      if (mbx_reg_cfg_valid) reg_cfg_seen.push_back(mbx_reg_cfg);
      if (mbx_intr_vec_cfg_valid) vec_cfg_seen.push_back(mbx_intr_vec_cfg);
      if (mbx_ctrl_reset_ack) reset_acks++;
      if (mbx_ctrl_shutdown_ack) shutdown_acks++;
    end
  end

  // REGISTER MODEL
  logic        [ 1:0] model_irq_enable;
  logic        [31:0] model_cpl_dw0;
  logic        [31:0] model_q_qid;
  logic        [31:0] model_q_base_lo;
  logic        [31:0] model_q_base_hi;
  logic        [31:0] model_q_size;
  logic        [31:0] model_q_attr;
  logic        [31:0] model_arb_cfg;
  logic        [31:0] model_grp_sel;
  logic        [31:0] model_ns_sel;
  logic        [31:0] model_ns_size_lo  [NUM_NAMESPACES];
  logic        [31:0] model_ns_size_hi  [NUM_NAMESPACES];
  logic        [31:0] model_ns_attr     [NUM_NAMESPACES];
  logic        [31:0] model_vec_sel;
  logic        [31:0] model_tick;
  logic        [31:0] model_slot_limits;
  logic        [31:0] model_win_tag;
  cmd_tag_t           model_fwd         [             $];
  int unsigned        model_held;

  task automatic model_reset();
    model_irq_enable  = '0;
    model_cpl_dw0     = '0;
    model_q_qid       = '0;
    model_q_base_lo   = '0;
    model_q_base_hi   = '0;
    model_q_size      = '0;
    model_q_attr      = '0;
    model_arb_cfg     = '0;
    model_grp_sel     = '0;
    model_ns_sel      = '0;
    model_vec_sel     = '0;
    model_tick        = EXP_TICK_RESET;
    model_slot_limits = EXP_SLOT_LIMITS_RESET;
    model_win_tag     = '0;
    model_held        = 0;
    for (int n = 0; n < NUM_NAMESPACES; n++) begin
      model_ns_size_lo[n] = '0;
      model_ns_size_hi[n] = '0;
      model_ns_attr[n]    = '0;
    end
  endtask

  task automatic model_setting_write(input logic [15:0] addr, input logic [31:0] data);
    case (addr)
      A_IRQ_ENABLE: model_irq_enable = data[1:0];
      A_CPL_DW0: model_cpl_dw0 = data;
      A_Q_QID: model_q_qid = data & 32'h0000_00FF;
      A_Q_BASE_LO: model_q_base_lo = data & 32'hFFFF_F000;
      A_Q_BASE_HI: model_q_base_hi = data;
      A_Q_SIZE: model_q_size = data & 32'h0000_0FFF;
      A_Q_ATTR: model_q_attr = data & 32'hFF3F_FF07;
      A_ARB_CFG: model_arb_cfg = data & 32'h07FF_FFFF;
      A_GRP_SEL: model_grp_sel = data & 32'h0000_003F;
      A_NS_SEL: model_ns_sel = data & 32'h0000_000F;
      A_NS_SIZE_LO: if (model_ns_sel < NUM_NAMESPACES) model_ns_size_lo[model_ns_sel] = data;
      A_NS_SIZE_HI: begin
        if (model_ns_sel < NUM_NAMESPACES) model_ns_size_hi[model_ns_sel] = data & 32'h0000_FFFF;
      end
      A_NS_ATTR: if (model_ns_sel < NUM_NAMESPACES) model_ns_attr[model_ns_sel] = data & 32'h3;
      A_VEC_SEL: model_vec_sel = data & 32'h0000_00FF;
      A_INTR_TICK: model_tick = data;
      A_SLOT_LIMITS: begin
        model_slot_limits = data & 32'h0000_3F3F;
        if (model_slot_limits[5:0] < 6'd2) model_slot_limits[5:0] = 6'd2;
      end
      A_WIN_TAG: model_win_tag = data & 32'h0000_03FF;
      default: ;
    endcase
  endtask

  function automatic logic [31:0] model_setting_read(input logic [15:0] addr);
    case (addr)
      A_MBX_VERSION: return EXP_VERSION;
      A_IRQ_ENABLE: return {30'd0, model_irq_enable};
      A_CPL_DW0: return model_cpl_dw0;
      A_Q_QID: return model_q_qid;
      A_Q_BASE_LO: return model_q_base_lo;
      A_Q_BASE_HI: return model_q_base_hi;
      A_Q_SIZE: return model_q_size;
      A_Q_ATTR: return model_q_attr;
      A_Q_INFLIGHT: return 32'(inflight_of(model_q_qid[7:0]));
      A_ARB_CFG: return model_arb_cfg;
      A_GRP_SEL: return model_grp_sel;
      A_NS_SEL: return model_ns_sel;
      A_NS_SIZE_LO: return model_ns_size_lo[model_ns_sel];
      A_NS_SIZE_HI: return model_ns_size_hi[model_ns_sel];
      A_NS_ATTR: return model_ns_attr[model_ns_sel];
      A_VEC_SEL: return model_vec_sel;
      A_INTR_TICK: return model_tick;
      A_SLOT_LIMITS: return model_slot_limits;
      A_WIN_TAG: return model_win_tag;
      default: return 32'd0;
    endcase
  endfunction

  localparam logic [15:0] SETTINGS[19] = '{
      A_IRQ_ENABLE,
      A_CPL_DW0,
      A_Q_QID,
      A_Q_BASE_LO,
      A_Q_BASE_HI,
      A_Q_SIZE,
      A_Q_ATTR,
      A_ARB_CFG,
      A_GRP_SEL,
      A_NS_SEL,
      A_NS_SIZE_LO,
      A_NS_SIZE_HI,
      A_NS_ATTR,
      A_VEC_SEL,
      A_INTR_TICK,
      A_SLOT_LIMITS,
      A_WIN_TAG,
      A_Q_INFLIGHT,
      A_MBX_VERSION
  };

  // ACCESS HELPERS
  task automatic write_ok(input logic [15:0] addr, input logic [31:0] data, input string what);
    logic [1:0] resp;
    m_write(addr, data, 4'hF, resp);
    if (resp != AXI_RESP_OKAY) fail($sformatf("%s: write of %h answered %0d", what, addr, resp));
  endtask

  task automatic read_expect(input logic [15:0] addr, input logic [31:0] expected,
                             input string what);
    logic [31:0] data;
    logic [ 1:0] resp;
    m_read(addr, data, resp);
    if (resp != AXI_RESP_OKAY) fail($sformatf("%s: read of %h answered %0d", what, addr, resp));
    if (data !== expected) begin
      fail($sformatf("%s: read of %h gave %h, expected %h", what, addr, data, expected));
    end
  endtask

  task automatic read_value(input logic [15:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    m_read(addr, data, resp);
    if (resp != AXI_RESP_OKAY) fail($sformatf("read of %h answered %0d", addr, resp));
  endtask

  task automatic check_settings(input string what);
    foreach (SETTINGS[i]) read_expect(SETTINGS[i], model_setting_read(SETTINGS[i]), what);
    check_setting_outputs(what);
  endtask

  task automatic check_setting_outputs(input string what);
    if (mbx_arb_cfg != {model_arb_cfg[7:0], model_arb_cfg[15:8], model_arb_cfg[23:16], model_arb_cfg[26:24]})
    begin
      fail($sformatf("%s: mbx_arb_cfg %p", what, mbx_arb_cfg));
    end
    if (mbx_intr_tick != model_tick) fail($sformatf("%s: mbx_intr_tick %0d", what, mbx_intr_tick));
    if ((mbx_buf_wr_limit != model_slot_limits[5:0]) || (mbx_buf_ftl_limit != model_slot_limits[13:8])) begin
      fail($sformatf("%s: slot limits %0d %0d", what, mbx_buf_wr_limit, mbx_buf_ftl_limit));
    end
    if (mbx_arb_stat_qid != model_q_qid[7:0]) fail($sformatf("%s: mbx_arb_stat_qid", what));
    for (int n = 0; n < NUM_NAMESPACES; n++) begin
      if ((mbx_parse_ns[n].size_lba != {model_ns_size_hi[n][15:0], model_ns_size_lo[n]})
          || (mbx_parse_ns[n].active != model_ns_attr[n][0])
          || (mbx_parse_ns[n].lba_4k != model_ns_attr[n][1])) begin
        fail($sformatf("%s: namespace %0d is %p", what, n, mbx_parse_ns[n]));
      end
    end
  endtask

  // Outputs that other units see must sit at their reset values while rst_n is low.
  task automatic check_outputs_in_reset();
    if (mbx_fw_irq || m_bvalid || m_rvalid || mbx_ctrl_qcfg_valid || mbx_cpl_fw_valid
        || mbx_reg_cfg_valid || mbx_intr_vec_cfg_valid || mbx_parse_win_valid || mbx_ctrl_reset_ack
        || mbx_ctrl_shutdown_ack || mbx_ctrl_fw_held != '0 || mbx_arb_cfg != '0
        || mbx_intr_tick != EXP_TICK_RESET || mbx_buf_wr_limit != 6'd16 || mbx_buf_ftl_limit != 6'd16
        || mbx_parse_ns != '0 || mbx_arb_stat_qid != '0) begin
      fail("outputs not at reset values during rst_n");
    end
  endtask

  // TEST PARTS
  task automatic check_reset_values(input string what);
    check_settings(what);
    read_expect(A_IRQ_STATUS, 32'd0, what);
    read_expect(A_FWD_POP, 32'd0, what);
    read_expect(A_FWD_COUNT, 32'd0, what);
    read_expect(A_FW_HELD, 32'd0, what);
    read_expect(A_EVT_POP, 32'd0, what);
    read_expect(A_EVT_COUNT, 32'd0, what);
    read_expect(A_CPL_POST, 32'd0, what);
    read_expect(A_CTRL_ACK, 32'd0, what);
    read_expect(A_Q_CMD, 32'd0, what);
    read_expect(A_GRP_T_PEAK, 32'd0, what);
    read_expect(A_VEC_COAL, 32'd0, what);
    read_expect(16'h01BC, 32'd0, what);
    read_expect(A_SLOT_HELD, 32'd0, what);
    read_expect(A_TASK_BUSY, 32'd0, what);
    read_expect(A_FW_SLOT_LIMIT, EXP_FW_SLOT_LIMIT_RESET, what);
    read_expect(16'h0200, 32'd0, what);
    if (mbx_fw_irq || mbx_ctrl_qcfg_valid || mbx_cpl_fw_valid || mbx_reg_cfg_valid
        || mbx_intr_vec_cfg_valid || mbx_ctrl_reset_ack || mbx_ctrl_shutdown_ack) begin
      fail($sformatf("%s: an output pulse or valid is high", what));
    end
  endtask

  function automatic logic [15:0] random_setting_addr();
    return SETTINGS[$urandom_range(0, 16)];
  endfunction

  task automatic random_settings(input int unsigned count);
    for (int i = 0; i < count; i++) begin
      logic [15:0] addr;
      logic [31:0] data;
      addr = random_setting_addr();
      data = $urandom;
      if (addr == A_NS_SEL && $urandom_range(0, 1) == 0) data = $urandom_range(0, 15);
      if (addr == A_SLOT_LIMITS && $urandom_range(0, 2) == 0) data[5:0] = 6'($urandom_range(0, 2));
      write_ok(addr, data, "random settings");
      model_setting_write(addr, data);
      if ($urandom_range(0, 2) == 0) begin
        logic [15:0] read_addr;
        read_addr = SETTINGS[$urandom_range(0, 18)];
        read_expect(read_addr, model_setting_read(read_addr), "random settings");
      end
    end
    check_settings("after random settings");
  endtask

  // undefined offsets and read-only registers ignore writes
  task automatic check_ignored_writes();
    logic [15:0] addrs[$];
    addrs = '{
        16'h00C,
        16'h01C,
        16'h038,
        16'h044,
        16'h06C,
        16'h074,
        16'h09C,
        16'h0BC,
        16'h0C8,
        16'h104,
        16'h13C,
        16'h1A4,
        16'h1BC,
        16'h200,
        16'h4000,
        16'hFFFC,
        A_MBX_VERSION,
        A_IRQ_STATUS,
        A_FWD_COUNT,
        A_FW_HELD,
        A_EVT_COUNT,
        A_Q_INFLIGHT,
        A_WIN_DATA + 16'd8
    };
    foreach (addrs[i]) begin
      int unsigned reg_before;
      int unsigned vec_before;
      int unsigned qcfg_before;
      int unsigned cpl_before;
      reg_before  = reg_cfg_seen.size();
      vec_before  = vec_cfg_seen.size();
      qcfg_before = qcfg_taken.size();
      cpl_before  = cpl_taken.size();
      write_ok(addrs[i], $urandom, "ignored write");
      if (addrs[i] >= 16'h100)
        read_expect(addrs[i] < 16'h140 ? addrs[i] : 16'h01BC, 32'd0, "ignored");
      if (reg_cfg_seen.size() != reg_before || vec_cfg_seen.size() != vec_before
          || qcfg_taken.size() != qcfg_before || cpl_taken.size() != cpl_before) begin
        fail($sformatf("write of %h had an effect", addrs[i]));
      end
    end
    check_settings("after ignored writes");
  endtask

  // firmware pops every waiting tag, in order, until FWD_POP reads invalid
  task automatic pop_forwarded(input int unsigned expect_count, input string what);
    int unsigned popped;
    logic [31:0] data;
    popped = 0;
    forever begin
      read_value(A_FWD_POP, data);
      if (!data[31]) begin
        if (data != 32'd0) fail($sformatf("%s: empty FWD_POP read %h", what, data));
        if (model_fwd.size() == 0) break;
        repeat (4) @(negedge clk);
        continue;
      end
      if (model_fwd.size() == 0) begin
        fail($sformatf("%s: popped tag %0d that was never forwarded", what, data[9:0]));
        break;
      end
      if (data != {1'b1, 21'd0, model_fwd[0]}) begin
        fail($sformatf("%s: FWD_POP %h, expected tag %0d", what, data, model_fwd[0]));
      end
      void'(model_fwd.pop_front());
      model_held++;
      popped++;
      if ($urandom_range(0, 3) == 0) read_expect(A_FW_HELD, model_held, what);
    end
    if (popped != expect_count)
      fail($sformatf("%s: popped %0d of %0d tags", what, popped, expect_count));
    read_expect(A_FW_HELD, model_held, what);
    read_expect(A_FWD_COUNT, 32'd0, what);
    if (32'(mbx_ctrl_fw_held) != model_held)
      fail($sformatf("%s: mbx_ctrl_fw_held %0d", what, mbx_ctrl_fw_held));
  endtask

  task automatic forward_tags(input int unsigned count, input string what);
    for (int i = 0; i < count; i++) begin
      cmd_tag_t tag;
      tag = cmd_tag_t'($urandom);
      fwd_to_send.push_back(tag);
      model_fwd.push_back(tag);
    end
    while (fwd_to_send.size() != 0 || parse_mbx_fwd_valid) begin
      @(negedge clk);
      if ($urandom_range(0, 7) == 0) pop_forwarded_some();
    end
    pop_forwarded(model_fwd.size(), what);
  endtask

  task automatic pop_forwarded_some();
    logic [31:0] data;
    read_value(A_FWD_POP, data);
    if (data[31]) begin
      if (data[9:0] != model_fwd[0])
        fail($sformatf("FWD_POP %h, expected tag %0d", data, model_fwd[0]));
      void'(model_fwd.pop_front());
      model_held++;
    end
  endtask

  // FWD_COUNT, IRQ_STATUS and the interrupt with tags waiting
  task automatic check_fwd_status();
    cmd_tag_t tag;
    tag = cmd_tag_t'($urandom);
    write_ok(A_IRQ_ENABLE, 32'h1, "fwd irq");
    model_setting_write(A_IRQ_ENABLE, 32'h1);
    fwd_to_send.push_back(tag);
    model_fwd.push_back(tag);
    repeat (10) @(negedge clk);
    read_expect(A_FWD_COUNT, 32'd1, "fwd status");
    read_expect(A_IRQ_STATUS, 32'd1, "fwd status");
    if (!mbx_fw_irq) fail("interrupt low with a tag waiting and enabled");
    write_ok(A_IRQ_ENABLE, 32'h2, "fwd irq");
    model_setting_write(A_IRQ_ENABLE, 32'h2);
    repeat (2) @(negedge clk);
    if (mbx_fw_irq) fail("interrupt high with its enable off");
    pop_forwarded(1, "fwd status");
    read_expect(A_IRQ_STATUS, 32'd0, "fwd status");
  endtask

  // completion posts, accepted and refused
  task automatic post_completions(input int unsigned count, input int unsigned refuse_percent);
    for (int i = 0; i < count; i++) begin
      logic [31:0] dw0;
      cmd_tag_t tag;
      logic [14:0] status;
      logic refuse;
      logic [1:0] resp;
      int unsigned taken_before;
      fw_cpl_t expected;
      dw0 = $urandom;
      tag = cmd_tag_t'($urandom);
      status = 15'($urandom);
      refuse = ($urandom_range(0, 99) < refuse_percent);
      write_ok(A_CPL_DW0, dw0, "cpl dw0");
      model_setting_write(A_CPL_DW0, dw0);
      taken_before = cpl_taken.size();
      cpl_refuse_next = refuse;
      m_write(A_CPL_POST, {1'b0, status, 6'd0, tag}, 4'hF, resp);
      expected.tag = tag;
      expected.status = status;
      expected.dw0 = dw0;
      if (cpl_taken.size() != taken_before + 1) begin
        fail("completion post not taken exactly once");
      end else if (cpl_taken[$] != expected) begin
        fail($sformatf("completion post carried %p", cpl_taken[$]));
      end
      if (resp != (refuse ? AXI_RESP_SLVERR : AXI_RESP_OKAY)) begin
        fail($sformatf("completion post answered %0d, refused %0d", resp, refuse));
      end
      if (!refuse && model_held != 0) model_held--;
      read_expect(A_FW_HELD, model_held, "after completion");
    end
  endtask

  // queue commands reach the controller before their B
  task automatic queue_commands(input int unsigned count);
    for (int i = 0; i < count; i++) begin
      logic [31:0] values[5];
      logic [15:0] addrs[5];
      logic [31:0] cmd;
      logic [1:0] resp;
      int unsigned taken_before;
      queue_cfg_t expected;
      addrs = '{A_Q_QID, A_Q_BASE_LO, A_Q_BASE_HI, A_Q_SIZE, A_Q_ATTR};
      foreach (addrs[k]) begin
        if ($urandom_range(0, 3) != 0) begin
          values[k] = $urandom;
          write_ok(addrs[k], values[k], "queue registers");
          model_setting_write(addrs[k], values[k]);
        end
      end
      cmd = (i % 4 == 0) ? 32'(QOP_CREATE) : $urandom & 32'h0000_0103;
      taken_before = qcfg_taken.size();
      qcfg_refuse_next = (cmd[1:0] == 2'(QOP_CREATE)) && !cmd[8] &&
          ((i % 8 == 0) || ($urandom_range(0, 2) == 0));
      m_write(A_Q_CMD, cmd, 4'hF, resp);
      expected.op = queue_op_e'(cmd[1:0]);
      expected.is_cq = cmd[8];
      expected.qid = model_q_qid[7:0];
      expected.base_page = {model_q_base_hi, model_q_base_lo[31:12]};
      expected.size = model_q_size[11:0];
      expected.prio = sq_prio_e'(model_q_attr[1:0]);
      expected.cqid = model_q_attr[15:8];
      expected.group = model_q_attr[21:16];
      expected.vector = model_q_attr[31:24];
      expected.ien = model_q_attr[2];
      if (resp != (qcfg_refuse_next ? AXI_RESP_SLVERR : AXI_RESP_OKAY)) begin
        fail($sformatf("Q_CMD answered %0d with refusal %0d", resp, qcfg_refuse_next));
      end
      if (qcfg_refuse_next) qcfg_refused_count++;
      if (qcfg_taken.size() != taken_before + 1) begin
        fail("Q_CMD not forwarded exactly once");
      end else begin
        if (qcfg_taken[$].cfg != expected) begin
          fail($sformatf("Q_CMD sent %p, expected %p", qcfg_taken[$].cfg, expected));
        end
        if (qcfg_taken[$].cycle >= m_b_done_cycle) fail("Q_CMD answered before the handshake");
      end
      read_expect(A_Q_INFLIGHT, 32'(inflight_of(model_q_qid[7:0])), "Q_INFLIGHT after Q_QID");
    end
  endtask

  // group parameters and vector coalescing come out as single pulses
  task automatic config_pulses(input int unsigned count);
    for (int i = 0; i < count; i++) begin
      int unsigned reg_before;
      int unsigned vec_before;
      logic [31:0] value;
      int unsigned param;
      if ($urandom_range(0, 1) == 0) begin
        value = $urandom;
        write_ok(A_GRP_SEL, value, "grp sel");
        model_setting_write(A_GRP_SEL, value);
      end
      if ($urandom_range(0, 1) == 0) begin
        value = $urandom;
        write_ok(A_VEC_SEL, value, "vec sel");
        model_setting_write(A_VEC_SEL, value);
      end
      reg_before = reg_cfg_seen.size();
      vec_before = vec_cfg_seen.size();
      value = $urandom;
      param = $urandom_range(0, 5);
      write_ok(A_GRP_T_PEAK + 16'(param * 4), value, "grp param");
      if (reg_cfg_seen.size() != reg_before + 1) begin
        fail("group write did not pulse once");
      end else if ((reg_cfg_seen[$].group != model_grp_sel[5:0])
                   || (reg_cfg_seen[$].param != group_param_e'(param))
                   || (reg_cfg_seen[$].value != value)) begin
        fail($sformatf("group write sent %p", reg_cfg_seen[$]));
      end
      read_expect(A_GRP_T_PEAK + 16'(param * 4), 32'd0, "group parameter reads zero");
      value = $urandom;
      write_ok(A_VEC_COAL, value, "vec coal");
      if (vec_cfg_seen.size() != vec_before + 1) begin
        fail("VEC_COAL write did not pulse once");
      end else if ((vec_cfg_seen[$].vector != model_vec_sel[7:0])
                   || (vec_cfg_seen[$].threshold != value[7:0])
                   || (vec_cfg_seen[$].time_ticks != value[15:8])) begin
        fail($sformatf("VEC_COAL sent %p", vec_cfg_seen[$]));
      end
    end
  endtask

  task automatic ctrl_acks();
    for (int value = 0; value < 4; value++) begin
      int unsigned reset_before;
      int unsigned shutdown_before;
      reset_before = reset_acks;
      shutdown_before = shutdown_acks;
      write_ok(A_CTRL_ACK, 32'(value), "ctrl ack");
      repeat (2) @(negedge clk);
      if (reset_acks != reset_before + value[0] || shutdown_acks != shutdown_before + value[1]) begin
        fail($sformatf(
             "CTRL_ACK %0d gave %0d reset and %0d shutdown pulses",
             value,
             reset_acks - reset_before,
             shutdown_acks - shutdown_before
             ));
      end
    end
  endtask

  task automatic window_reads(input int unsigned count);
    for (int i = 0; i < count; i++) begin
      logic [31:0] tag_value;
      int unsigned dword;
      int unsigned requests_before;
      if ($urandom_range(0, 1) == 0) begin
        tag_value = $urandom;
        write_ok(A_WIN_TAG, tag_value, "win tag");
        model_setting_write(A_WIN_TAG, tag_value);
      end
      dword = $urandom_range(0, 15);
      requests_before = win_requests;
      read_expect(A_WIN_DATA + 16'(dword * 4), win_pattern(model_win_tag[9:0], 4'(dword)),
                  "window");
      if (win_requests != requests_before + 1) fail("window read did not request exactly once");
    end
  endtask

  // Events from three sources: per-source order is kept and nothing is lost or added. Sources
  // that wait on a full FIFO leave in round robin order, so only spaced arrivals are checked for
  // their global order.
  task automatic pop_events(output fw_event_t popped[$]);
    logic [31:0] data;
    int unsigned empty_reads;
    empty_reads = 0;
    popped.delete();
    while (empty_reads < 3) begin
      read_value(A_EVT_POP, data);
      if (data[31]) begin
        popped.push_back(fw_event_t'(data[27:0]));
        if (data[30:28] != 3'd0) fail($sformatf("EVT_POP reserved bits set: %h", data));
        empty_reads = 0;
      end else begin
        if (data != 32'd0) fail($sformatf("empty EVT_POP read %h", data));
        empty_reads++;
        repeat (8) @(negedge clk);
      end
    end
  endtask

  function automatic fw_event_t make_event(input int unsigned source, input int unsigned index);
    fw_event_t value;
    value.kind = event_kind_e'(4'(source + 1));
    value.data = 24'((source << 16) | index);
    return value;
  endfunction

  task automatic events_random(input int unsigned per_source, input logic pop_while_sending);
    fw_event_t popped[$];
    fw_event_t all_popped[$];
    int unsigned next_index[3];
    int unsigned stored_before;
    int unsigned stall_cycles;
    int unsigned last_stored;
    logic full_checked;
    stored_before = events_stored.size();
    for (int s = 0; s < 3; s++) begin
      for (int i = 0; i < per_source; i++) events_to_send[s].push_back(make_event(s, i));
      next_index[s] = 0;
    end
    // Without pops the queue fills and the sources must wait, so pops start once nothing moves.
    stall_cycles = 0;
    full_checked = 1'b0;
    last_stored  = events_stored.size();
    while (events_to_send[0].size() + events_to_send[1].size() + events_to_send[2].size() != 0
           || src_valid != '0) begin
      @(negedge clk);
      stall_cycles = (events_stored.size() == last_stored) ? stall_cycles + 1 : 0;
      last_stored  = events_stored.size();
      if (stall_cycles > 40 && !full_checked && !pop_while_sending) begin
        read_expect(A_EVT_COUNT, 32'd32, "full event queue");
        full_checked = 1'b1;
      end
      if ((pop_while_sending && $urandom_range(0, 3) == 0) || stall_cycles > 40) begin
        logic [31:0] data;
        read_value(A_EVT_POP, data);
        if (data[31]) all_popped.push_back(fw_event_t'(data[27:0]));
      end
    end
    pop_events(popped);
    foreach (popped[i]) all_popped.push_back(popped[i]);
    if (all_popped.size() != 3 * per_source) begin
      fail($sformatf("%0d events popped of %0d", all_popped.size(), 3 * per_source));
    end
    foreach (all_popped[i]) begin
      int unsigned source;
      source = int'(all_popped[i].kind) - 1;
      if (source > 2 || all_popped[i] != make_event(source, next_index[source])) begin
        fail($sformatf("event %0d popped as %p", i, all_popped[i]));
      end else begin
        next_index[source]++;
      end
    end
  endtask

  // spaced arrivals keep their global order, and the count and interrupt follow the queue
  task automatic events_spaced(input int unsigned count);
    fw_event_t expected[$];
    fw_event_t popped  [$];
    write_ok(A_IRQ_ENABLE, 32'h2, "evt irq");
    model_setting_write(A_IRQ_ENABLE, 32'h2);
    for (int i = 0; i < count; i++) begin
      int unsigned source;
      source = $urandom_range(0, 2);
      expected.push_back(make_event(source, 1000 + i));
      events_to_send[source].push_back(expected[$]);
      while (events_to_send[source].size() != 0 || src_valid[source]) @(negedge clk);
    end
    repeat (6) @(negedge clk);
    read_expect(A_EVT_COUNT, 32'(count), "event count");
    read_expect(A_IRQ_STATUS, 32'h2, "event irq status");
    if (!mbx_fw_irq) fail("interrupt low with events waiting and enabled");
    pop_events(popped);
    if (popped.size() != count)
      fail($sformatf("%0d spaced events popped of %0d", popped.size(), count));
    foreach (popped[i]) begin
      if (i < expected.size() && popped[i] != expected[i]) begin
        fail($sformatf("spaced event %0d is %p, expected %p", i, popped[i], expected[i]));
      end
    end
    read_expect(A_EVT_COUNT, 32'd0, "event count after pops");
    if (mbx_fw_irq) fail("interrupt high with nothing waiting");
  endtask

  // a source left waiting goes ahead of a newer arrival from a source the round robin favours
  task automatic events_age_order();
    fw_event_t popped[$];
    int unsigned stored_before;
    event_valid_percent = 100;
    @(negedge clk);
    #2;
    events_to_send[2].push_back(make_event(2, 500));
    repeat (4) @(negedge clk);
    #2;
    stored_before = events_stored.size();
    events_to_send[0].push_back(make_event(0, 501));
    events_to_send[2].push_back(make_event(2, 502));
    @(negedge clk);
    #2;
    events_to_send[1].push_back(make_event(1, 503));
    repeat (8) @(negedge clk);
    if (events_stored.size() != stored_before + 3) fail("age order events not all taken");
    pop_events(popped);
    if (popped.size() != 4) begin
      fail($sformatf("age order: %0d events popped", popped.size()));
    end else if ((popped[1] != make_event(0, 501)) || (popped[2] != make_event(2, 502))
                 || (popped[3] != make_event(1, 503))) begin
      fail($sformatf("age order broken: %p %p %p", popped[1], popped[2], popped[3]));
    end
    event_valid_percent = 50;
  endtask

  // pops and accepted completion posts overlap, so FW_HELD sees increments and decrements together
  task automatic overlapped_pops_and_posts(input int unsigned count);
    int unsigned pops;
    int unsigned posts;
    pops = 0;
    posts = 0;
    cpl_refuse_next = 1'b0;
    for (int i = 0; i < count; i++) begin
      cmd_tag_t tag;
      tag = cmd_tag_t'($urandom);
      fwd_to_send.push_back(tag);
      model_fwd.push_back(tag);
    end
    fork
      begin
        while (pops < count) begin
          logic [31:0] data;
          read_value(A_FWD_POP, data);
          if (data[31]) begin
            if (data[9:0] != model_fwd[0]) fail($sformatf("overlapped FWD_POP %h", data));
            void'(model_fwd.pop_front());
            pops++;
          end
        end
      end
      begin
        while (posts < count) begin
          logic [1:0] resp;
          if (pops > posts) begin
            m_write(A_CPL_POST, 32'(posts), 4'hF, resp);
            if (resp != AXI_RESP_OKAY) fail("overlapped completion post refused");
            posts++;
          end else begin
            @(negedge clk);
          end
        end
      end
    join
    read_expect(A_FW_HELD, model_held, "after overlapped pops and posts");
  endtask

  // a controller reset clears tags, held count and events and keeps every setting
  task automatic controller_clear();
    cmd_tag_t tag;
    for (int i = 0; i < 5; i++) begin
      tag = cmd_tag_t'($urandom);
      fwd_to_send.push_back(tag);
      model_fwd.push_back(tag);
    end
    for (int i = 0; i < 3; i++) events_to_send[i].push_back(make_event(i, 77));
    while (fwd_to_send.size() != 0 || parse_mbx_fwd_valid || src_valid != '0
           || events_to_send[0].size() + events_to_send[1].size() + events_to_send[2].size() != 0) begin
      @(negedge clk);
    end
    pop_forwarded_some();
    model_fwd.delete();
    repeat (4) @(negedge clk);
    if (mbx_ctrl_fw_held == '0) fail("held count zero before the clear");
    @(negedge clk);
    ctrl_all_clear = 1'b1;
    @(negedge clk);
    ctrl_all_clear = 1'b0;
    model_held = 0;
    repeat (3) @(negedge clk);
    read_expect(A_FWD_COUNT, 32'd0, "after clear");
    read_expect(A_FWD_POP, 32'd0, "after clear");
    read_expect(A_FW_HELD, 32'd0, "after clear");
    read_expect(A_EVT_COUNT, 32'd0, "after clear");
    read_expect(A_EVT_POP, 32'd0, "after clear");
    if (mbx_ctrl_fw_held != '0) fail("mbx_ctrl_fw_held not cleared");
    check_settings("after clear");
  endtask

  // FIRMWARE SLOTS, WINDOW AND TASKS
  logic [31:0] model_slot_held;
  int unsigned model_slot_limit;

  task automatic write_resp(input logic [15:0] addr, input logic [31:0] data,
                            input logic [1:0] expected, input string what);
    logic [1:0] resp;
    m_write(addr, data, 4'hF, resp);
    if (resp != expected) fail($sformatf("%s: write of %h answered %0d, expected %0d", what, addr,
                                         resp, expected));
  endtask

  task automatic read_resp(input logic [15:0] addr, input logic [1:0] expected,
                           output logic [31:0] data, input string what);
    logic [1:0] resp;
    m_read(addr, data, resp);
    if (resp != expected) fail($sformatf("%s: read of %h answered %0d, expected %0d", what, addr,
                                         resp, expected));
  endtask

  task automatic alloc_slot(output int slot, input string what);
    logic [31:0] data;
    read_resp(A_SLOT_ALLOC, AXI_RESP_OKAY, data, what);
    if (data[31]) begin
      slot = int'(data[4:0]);
      if (data[30:5] != '0) fail($sformatf("%s: SLOT_ALLOC reads %h", what, data));
      if (model_slot_held[slot]) fail($sformatf("%s: slot %0d given twice", what, slot));
      model_slot_held[slot] = 1'b1;
    end else begin
      slot = -1;
      if (data != '0) fail($sformatf("%s: SLOT_ALLOC refusal reads %h", what, data));
    end
  endtask

  // allocation up to the limit, refusals from the pool, frees and the held bits
  task automatic slot_alloc_free();
    int slot;
    int got[$];
    model_slot_limit = 5;
    write_ok(A_FW_SLOT_LIMIT, 32'hFFFF_FFC5, "slot limit");
    read_expect(A_FW_SLOT_LIMIT, 32'd5, "slot limit");
    if (mbx_buf_fw_limit != 6'd5) fail("mbx_buf_fw_limit");
    pool_ready_percent = 0;
    alloc_slot(slot, "pool refuses");
    if (slot != -1) fail("slot taken while the pool refused");
    pool_ready_percent = 100;
    for (int i = 0; i < 5; i++) begin
      alloc_slot(slot, "alloc");
      if (slot < 0) fail("allocation below the limit refused");
      else got.push_back(slot);
    end
    alloc_slot(slot, "at the limit");
    if (slot != -1) fail("allocation beyond FW_SLOT_LIMIT");
    read_expect(A_SLOT_HELD, model_slot_held, "held bits");
    // a free of a slot not held is refused and changes nothing
    for (int s = 0; s < 32; s++) begin
      if (!model_slot_held[s]) begin
        write_resp(A_SLOT_FREE, s, AXI_RESP_SLVERR, "free of a slot not held");
        break;
      end
    end
    write_resp(A_SLOT_FREE, got[0], AXI_RESP_OKAY, "free");
    model_slot_held[got[0]] = 1'b0;
    read_expect(A_SLOT_HELD, model_slot_held, "held bits after free");
    write_resp(A_SLOT_FREE, got[0], AXI_RESP_SLVERR, "second free");
    alloc_slot(slot, "alloc after free");
    if (slot < 0) fail("allocation after a free refused");
    // lowering the limit takes nothing back
    write_ok(A_FW_SLOT_LIMIT, 32'd2, "lower limit");
    alloc_slot(slot, "above the lowered limit");
    if (slot != -1) fail("allocation above a lowered limit");
    read_expect(A_SLOT_HELD, model_slot_held, "held bits after lowering");
    for (int s = 0; s < 32; s++) begin
      if (model_slot_held[s]) begin
        write_resp(A_SLOT_FREE, s, AXI_RESP_OKAY, "free all");
        model_slot_held[s] = 1'b0;
      end
    end
    read_expect(A_SLOT_HELD, 32'd0, "all freed");
    write_ok(A_FW_SLOT_LIMIT, 32'd6, "limit");
    model_slot_limit = 6;
    pool_ready_percent = 70;
  endtask

  // dword writes and reads of held slots against the buffer model, refusals of other slots
  task automatic window_accesses(input int unsigned count);
    int slots[$];
    int slot;
    logic [31:0] data;
    for (int i = 0; i < 2; i++) begin
      do alloc_slot(slot, "window alloc"); while (slot < 0);
      slots.push_back(slot);
    end
    for (int i = 0; i < count; i++) begin
      int unsigned row;
      int unsigned dword;
      int unsigned accesses_before;
      slot = slots[$urandom_range(0, 1)];
      row = $urandom_range(0, 63);
      dword = $urandom_range(0, 15);
      write_ok(A_SLOT_ROW, {18'd0, 6'(row), 3'd0, 5'(slot)}, "slot row");
      read_expect(A_SLOT_ROW, {18'd0, 6'(row), 3'd0, 5'(slot)}, "slot row");
      accesses_before = win_buf_accesses;
      if ($urandom_range(0, 1) == 0) begin
        data = $urandom;
        write_resp(A_SLOT_DATA + 16'(4 * dword), data, AXI_RESP_OKAY, "window write");
        if (buf_model[slot][row][dword] !== data) fail("window write not in the buffer");
      end else begin
        read_resp(A_SLOT_DATA + 16'(4 * dword), AXI_RESP_OKAY, data, "window read");
        if (data !== buf_model[slot][row][dword]) begin
          fail($sformatf("window read slot %0d row %0d dword %0d: %h, expected %h", slot, row,
                         dword, data, buf_model[slot][row][dword]));
        end
      end
      if (win_buf_accesses != accesses_before + 1) fail("window access not made exactly once");
    end
    // a slot firmware does not hold is refused with no media access
    for (int s = 0; s < 32; s++) begin
      if (!model_slot_held[s]) begin
        int unsigned accesses_before;
        accesses_before = win_buf_accesses;
        write_ok(A_SLOT_ROW, s, "foreign row");
        write_resp(A_SLOT_DATA, 32'h1234_5678, AXI_RESP_SLVERR, "foreign write");
        read_resp(A_SLOT_DATA + 16'd4, AXI_RESP_SLVERR, data, "foreign read");
        if (data != '0) fail("refused window read not zero");
        if (win_buf_accesses != accesses_before) fail("refused window access reached the buffer");
        break;
      end
    end
    // A read and a write of one dword that wait together are made in the order they asked, and
    // a read that waits behind a write sees the written value.
    write_ok(A_SLOT_ROW, slots[0], "race row");
    win_ready_percent = 0;
    fork
      write_resp(A_SLOT_DATA + 16'd8, 32'hCAFE_0001, AXI_RESP_OKAY, "race write");
      begin
        while (!(mbx_buf_win_req_valid && mbx_buf_win_req.write)) @(negedge clk);
        read_resp(A_SLOT_DATA + 16'd8, AXI_RESP_OKAY, data, "race read");
        if (data != 32'hCAFE_0001) fail($sformatf("read waiting behind a write saw %h", data));
      end
      begin
        while (!(mbx_buf_win_req_valid && mbx_buf_win_req.write)) @(negedge clk);
        repeat (12) @(negedge clk);
        win_ready_percent = 60;
      end
    join
    win_ready_percent = 0;
    fork
      begin
        read_resp(A_SLOT_DATA + 16'd8, AXI_RESP_OKAY, data, "race read first");
        if (data != 32'hCAFE_0001) fail($sformatf("read ahead of a write saw %h", data));
      end
      begin
        while (!(mbx_buf_win_req_valid && !mbx_buf_win_req.write)) @(negedge clk);
        write_resp(A_SLOT_DATA + 16'd8, 32'hCAFE_0002, AXI_RESP_OKAY, "race write second");
      end
      begin
        while (!(mbx_buf_win_req_valid && !mbx_buf_win_req.write)) @(negedge clk);
        repeat (12) @(negedge clk);
        win_ready_percent = 60;
      end
    join
    if (buf_model[slots[0]][0][2] !== 32'hCAFE_0002) fail("second race write not in the buffer");
    foreach (slots[i]) begin
      write_resp(A_SLOT_FREE, slots[i], AXI_RESP_OKAY, "window free");
      model_slot_held[slots[i]] = 1'b0;
    end
  endtask

  // task registers and posts
  typedef struct {
    cmd_tag_t tag;
    int slot;
    bit to_host;
    int unsigned xfer;
    int unsigned offset;
    int unsigned len;
    logic [63:0] prp1;
    logic [63:0] prp2;
  } fw_task_spec_t;

  function automatic logic [63:0] page_addr(input int unsigned page);
    return {32'h0000_0012, 20'(page), 12'h000};
  endfunction

  // A CQ is created with a random vector and the command is dispatched on it, as the queue
  // broadcast and parse would do, so the task must carry that vector's AWID.
  awid_t exp_awid[cmd_tag_t];

  task automatic set_sqe(input cmd_tag_t tag, input logic [63:0] prp1, input logic [63:0] prp2);
    qid_t cq;
    vec_t vector;
    cq = qid_t'($urandom_range(0, 128));
    vector = vec_t'($urandom);
    @(negedge clk);
    ctrl_all_qcfg_valid = 1'b1;
    ctrl_all_qcfg = '0;
    ctrl_all_qcfg.op = QOP_CREATE;
    ctrl_all_qcfg.is_cq = 1'b1;
    ctrl_all_qcfg.qid = cq;
    ctrl_all_qcfg.vector = vector;
    @(negedge clk);
    ctrl_all_qcfg_valid = 1'b0;
    // an SQ create on the same qid changes nothing
    ctrl_all_qcfg_valid = 1'b1;
    ctrl_all_qcfg.is_cq = 1'b0;
    ctrl_all_qcfg.vector = ~vector;
    @(negedge clk);
    ctrl_all_qcfg_valid = 1'b0;
    parse_cpl_ctx_valid = 1'b1;
    parse_cpl_ctx = '0;
    parse_cpl_ctx.tag = tag;
    parse_cpl_ctx.ctx.cqid = cq;
    parse_cpl_ctx.ctx.sqid = qid_t'($urandom);
    @(negedge clk);
    parse_cpl_ctx_valid = 1'b0;
    exp_awid[tag] = awid_t'(vector);
    for (int k = 0; k < 16; k++) sqe_table[tag][k] = $urandom;
    sqe_table[tag][6] = prp1[31:0];
    sqe_table[tag][7] = prp1[63:32];
    sqe_table[tag][8] = prp2[31:0];
    sqe_table[tag][9] = prp2[63:32];
  endtask

  task automatic post_task(input fw_task_spec_t t, input logic [1:0] expected, input string what);
    write_ok(A_TASK_XFER, t.xfer, what);
    write_ok(A_TASK_OFFSET, t.offset, what);
    write_ok(A_TASK_LEN, t.len, what);
    write_resp(A_TASK_POST, {7'd0, t.to_host, 3'd0, 5'(t.slot), 6'd0, t.tag}, expected, what);
  endtask

  function automatic bit task_fields_ok(input fw_task_spec_t t);
    return (t.len != 0) && (t.len <= 4096) && (t.len % 4 == 0) && (t.offset % 4096 == 0) &&
        (t.offset + t.len <= t.xfer) && (t.xfer <= 32'h10_0000);
  endfunction

  function automatic bit task_prp_ok(input fw_task_spec_t t);
    int unsigned span;
    span = int'(t.prp1[11:0]) + t.xfer;
    if (t.prp1[1:0] != 0) return 1'b0;
    if (span > 4096 && span <= 8192 && t.prp2[11:0] != 0) return 1'b0;
    if (span > 8192 && t.prp2[2:0] != 0) return 1'b0;
    return 1'b1;
  endfunction

  task automatic expect_dispatch(input fw_task_spec_t t, input string what,
                                 input bit reload = 1'b1);
    fw_task_t d;
    longint start;
    start = cycle;
    while (dispatched.size() == 0 && cycle - start < 400) @(negedge clk);
    if (dispatched.size() == 0) begin
      fail($sformatf("%s: no dispatch", what));
      return;
    end
    d = dispatched.pop_front();
    if (d.tag != t.tag || d.dir != (t.to_host ? DIR_TO_HOST : DIR_TO_DEV)
        || d.xfer_len != xfer_len_t'(t.xfer) || d.task_end != xfer_len_t'(t.offset + t.len)
        || d.prp1 != t.prp1 || d.prp2 != t.prp2 || d.chunk != chunk_t'(t.offset / 4096)
        || d.slot != slot_t'(t.slot) || d.bytes != chunk_bytes_t'(t.len)
        || d.awid != exp_awid[t.tag] || d.prp_reload != reload) begin
      fail($sformatf("%s: dispatch %p", what, d));
    end
  endtask

  function automatic logic [23:0] done_data(input fw_task_spec_t t, input int unsigned result);
    return {6'd0, 2'(result), t.to_host, 5'(t.slot), t.tag};
  endfunction

  task automatic expect_done_event(input fw_task_spec_t t, input int unsigned result,
                                   input string what);
    logic [31:0] data;
    longint start;
    start = cycle;
    do begin
      read_value(A_EVT_POP, data);
      if (!data[31]) repeat (5) @(negedge clk);
    end while (!data[31] && cycle - start < 3000);
    if (!data[31]) fail($sformatf("%s: no done event", what));
    else if (data[27:24] != EVT_TASK_DONE || data[23:0] != done_data(t, result)) begin
      fail($sformatf("%s: event %h, expected kind 5 data %h", what, data, done_data(t, result)));
    end
  endtask

  function automatic fw_task_spec_t good_task(input cmd_tag_t tag, input int slot,
                                              input bit to_host);
    fw_task_spec_t t;
    t.tag = tag;
    t.slot = slot;
    t.to_host = to_host;
    t.offset = 4096 * $urandom_range(0, 3);
    t.len = 4 * $urandom_range(1, 1024);
    t.xfer = t.offset + t.len + 4 * $urandom_range(0, 3000);
    t.prp1 = page_addr($urandom_range(1, 1000)) + 4 * $urandom_range(0, 1023);
    if (int'(t.prp1[11:0]) + t.xfer <= 8192) t.prp2 = page_addr($urandom_range(1, 1000));
    else t.prp2 = page_addr($urandom_range(1, 1000)) + 8 * $urandom_range(0, 511);
    return t;
  endfunction

  // every refusal reason, then tasks with their events, B counting and error results
  task automatic task_posts();
    int slots[$];
    int slot;
    fw_task_spec_t t;
    fw_task_spec_t bad;
    logic [31:0] data;
    int unsigned accesses_before;
    for (int i = 0; i < 3; i++) begin
      do alloc_slot(slot, "task alloc"); while (slot < 0);
      slots.push_back(slot);
    end
    dp_writes_plan = 3;
    dp_bad_b_plan = 99;
    dp_done_sc_plan = 8'h00;

    // refusals
    t = good_task(10'h011, slots[0], 1'b1);
    set_sqe(t.tag, t.prp1, t.prp2);
    bad = t; bad.len = 0; post_task(bad, AXI_RESP_SLVERR, "zero length");
    bad = t; bad.len = 4100; bad.xfer = 8192; post_task(bad, AXI_RESP_SLVERR, "length over 4096");
    bad = t; bad.len = 6; post_task(bad, AXI_RESP_SLVERR, "length not dwords");
    bad = t; bad.offset = 512; bad.xfer = 8192; post_task(bad, AXI_RESP_SLVERR, "offset not chunk");
    bad = t; bad.xfer = t.offset + t.len - 4; post_task(bad, AXI_RESP_SLVERR, "past the transfer");
    bad = t; bad.xfer = 32'h10_0004; post_task(bad, AXI_RESP_SLVERR, "transfer over 1 MB");
    for (int s = 0; s < 32; s++) begin
      if (!model_slot_held[s]) begin
        bad = t; bad.slot = s; post_task(bad, AXI_RESP_SLVERR, "slot not held");
        break;
      end
    end
    if (dispatched.size() != 0) fail("refused task dispatched");

    // a good task, held back from reporting until its B responses are in
    dp_hold = 1'b1;
    post_task(t, AXI_RESP_OKAY, "first task");
    expect_dispatch(t, "first task");
    read_expect(A_TASK_BUSY, 32'd1, "busy with one task");
    bad = t; bad.slot = slots[1]; post_task(bad, AXI_RESP_SLVERR, "second task of one tag");
    bad = t; bad.tag = 10'h012; post_task(bad, AXI_RESP_SLVERR, "second task on one slot");
    write_ok(A_SLOT_ROW, slots[0], "row of a task slot");
    accesses_before = win_buf_accesses;
    read_resp(A_SLOT_DATA, AXI_RESP_SLVERR, data, "window on a task slot");
    write_resp(A_SLOT_DATA, 32'h55, AXI_RESP_SLVERR, "window write on a task slot");
    if (win_buf_accesses != accesses_before) fail("window reached a slot with a task");
    write_resp(A_SLOT_FREE, slots[0], AXI_RESP_SLVERR, "free of a task slot");
    read_expect(A_EVT_COUNT, 32'd0, "no event before the done");
    dp_hold = 1'b0;
    expect_done_event(t, 0, "first task done");
    read_expect(A_TASK_BUSY, 32'd0, "idle after the done");

    // PRP alignment faults end at once with result 2 and no dispatch
    bad = t; bad.tag = 10'h020; bad.prp1 = t.prp1 | 64'h2;
    set_sqe(bad.tag, bad.prp1, bad.prp2);
    post_task(bad, AXI_RESP_OKAY, "PRP1 not dword aligned");
    expect_done_event(bad, 2, "PRP1 not dword aligned");
    bad = t; bad.tag = 10'h021; bad.prp1 = page_addr(7) + 12'h800; bad.xfer = 4096 + 2048;
    bad.offset = 4096; bad.len = 2048; bad.prp2 = page_addr(9) + 12'h010;
    set_sqe(bad.tag, bad.prp1, bad.prp2);
    post_task(bad, AXI_RESP_OKAY, "PRP2 page not aligned");
    expect_done_event(bad, 2, "PRP2 page not aligned");
    bad = t; bad.tag = 10'h022; bad.prp1 = page_addr(7) + 12'h800; bad.xfer = 12288;
    bad.offset = 8192; bad.len = 4096; bad.prp2 = page_addr(9) + 12'h014;
    set_sqe(bad.tag, bad.prp1, bad.prp2);
    post_task(bad, AXI_RESP_OKAY, "PRP2 list not qword aligned");
    expect_done_event(bad, 2, "PRP2 list not qword aligned");
    // the same layouts with good alignment are dispatched
    bad.tag = 10'h023; bad.prp2 = page_addr(9) + 12'h018;
    set_sqe(bad.tag, bad.prp1, bad.prp2);
    post_task(bad, AXI_RESP_OKAY, "list qword aligned");
    expect_dispatch(bad, "list qword aligned");
    expect_done_event(bad, 0, "list qword aligned");
    if (dispatched.size() != 0) fail("a task with a bad PRP was dispatched");

    // results from the data path: write errors and the done status
    t = good_task(10'h031, slots[1], 1'b1);
    set_sqe(t.tag, t.prp1, t.prp2);
    dp_writes_plan = 9;
    dp_bad_b_plan = 4;
    post_task(t, AXI_RESP_OKAY, "write error");
    expect_dispatch(t, "write error");
    expect_done_event(t, 1, "write error");
    dp_bad_b_plan = 8;
    t.tag = 10'h032;
    set_sqe(t.tag, t.prp1, t.prp2);
    post_task(t, AXI_RESP_OKAY, "last write error");
    expect_dispatch(t, "last write error");
    expect_done_event(t, 1, "last write error");
    dp_b_with_done = 1'b1;
    dp_bad_b_plan = 0;
    t.tag = 10'h033;
    set_sqe(t.tag, t.prp1, t.prp2);
    post_task(t, AXI_RESP_OKAY, "write error with the done");
    expect_dispatch(t, "write error with the done");
    expect_done_event(t, 1, "write error with the done");
    dp_b_with_done = 1'b0;
    dp_bad_b_plan = 99;
    dp_done_sc_plan = SC_DATA_XFER_ERROR;
    t = good_task(10'h033, slots[2], 1'b0);
    set_sqe(t.tag, t.prp1, t.prp2);
    post_task(t, AXI_RESP_OKAY, "read error");
    expect_dispatch(t, "read error");
    expect_done_event(t, 1, "read error");
    dp_done_sc_plan = SC_INVALID_PRP_OFFSET;
    t.tag = 10'h034;
    set_sqe(t.tag, t.prp1, t.prp2);
    post_task(t, AXI_RESP_OKAY, "list entry offset");
    expect_dispatch(t, "list entry offset");
    expect_done_event(t, 2, "list entry offset");
    dp_done_sc_plan = 8'h00;
    dp_writes_plan = 3;

    // eight tasks in flight, and the ninth refused
    begin
      fw_task_spec_t many[$];
      fw_task_spec_t sorted[$];
      int more[$];
      logic [31:0] events[$];
      write_ok(A_FW_SLOT_LIMIT, 32'd12, "limit for eight");
      for (int i = 0; i < 9; i++) begin
        do alloc_slot(slot, "eight alloc"); while (slot < 0);
        more.push_back(slot);
      end
      dp_hold = 1'b1;
      for (int i = 0; i < 8; i++) begin
        t = good_task(cmd_tag_t'(10'h100 + i), more[i], i % 2);
        set_sqe(t.tag, t.prp1, t.prp2);
        post_task(t, AXI_RESP_OKAY, "one of eight");
        expect_dispatch(t, "one of eight");
        many.push_back(t);
      end
      read_expect(A_TASK_BUSY, 32'd8, "eight busy");
      t = good_task(10'h108, more[8], 1'b1);
      set_sqe(t.tag, t.prp1, t.prp2);
      post_task(t, AXI_RESP_SLVERR, "ninth task");
      dp_hold = 1'b0;
      for (int i = 0; i < 8; i++) begin
        logic [31:0] ev;
        longint start;
        start = cycle;
        do begin
          read_value(A_EVT_POP, ev);
        end while (!ev[31] && cycle - start < 5000);
        events.push_back(ev);
      end
      foreach (many[i]) begin
        bit found;
        found = 1'b0;
        foreach (events[k]) if (events[k] == {1'b1, 3'd0, EVT_TASK_DONE, done_data(many[i], 0)}) found = 1'b1;
        if (!found) fail($sformatf("no done event for task of tag %h", many[i].tag));
      end
      read_expect(A_TASK_BUSY, 32'd0, "eight done");
      foreach (more[i]) begin
        write_resp(A_SLOT_FREE, more[i], AXI_RESP_OKAY, "free eight");
        model_slot_held[more[i]] = 1'b0;
      end
      write_ok(A_FW_SLOT_LIMIT, 32'd6, "limit back");
    end
    foreach (slots[i]) begin
      write_resp(A_SLOT_FREE, slots[i], AXI_RESP_OKAY, "task free");
      model_slot_held[slots[i]] = 1'b0;
    end
  endtask

  // list positions: later tasks of a command go on, a lower offset or a completion post reloads;
  // a completion post is refused while a task of its tag is in flight
  task automatic task_positions();
    int slot;
    int unsigned cpl_before;
    fw_task_spec_t t;
    cpl_refuse_next = 1'b0;
    do alloc_slot(slot, "position alloc"); while (slot < 0);
    t = good_task(10'h155, slot, 1'b1);
    t.xfer = 65536;
    t.prp1 = page_addr(40) + 12'h100;
    t.prp2 = page_addr(41) + 12'h040;
    t.len = 4096;
    set_sqe(t.tag, t.prp1, t.prp2);
    t.offset = 8192;
    dp_hold = 1'b1;
    post_task(t, AXI_RESP_OKAY, "position first");
    expect_dispatch(t, "position first", 1'b1);
    cpl_before = cpl_taken.size();
    write_resp(A_CPL_POST, {1'b0, 15'h0, 6'd0, t.tag}, AXI_RESP_SLVERR, "completion with a task");
    if (cpl_taken.size() != cpl_before) fail("completion with a task in flight reached okn_cpl");
    dp_hold = 1'b0;
    expect_done_event(t, 0, "position first");
    t.offset = 12288;
    post_task(t, AXI_RESP_OKAY, "position next");
    expect_dispatch(t, "position next", 1'b0);
    expect_done_event(t, 0, "position next");
    t.offset = 12288;
    post_task(t, AXI_RESP_OKAY, "position same");
    expect_dispatch(t, "position same", 1'b1);
    expect_done_event(t, 0, "position same");
    t.offset = 4096 * 10;
    t.xfer = 65536 - 4;
    post_task(t, AXI_RESP_OKAY, "position other length");
    expect_dispatch(t, "position other length", 1'b1);
    expect_done_event(t, 0, "position other length");
    t.xfer = 65536;
    t.offset = 4096 * 11;
    post_task(t, AXI_RESP_OKAY, "position back");
    expect_dispatch(t, "position back", 1'b1);
    expect_done_event(t, 0, "position back");
    t.offset = 4096 * 12;
    post_task(t, AXI_RESP_OKAY, "position on");
    expect_dispatch(t, "position on", 1'b0);
    expect_done_event(t, 0, "position on");
    write_ok(A_CPL_POST, {1'b0, 15'h0, 6'd0, t.tag}, "completion after the tasks");
    t.offset = 4096 * 13;
    post_task(t, AXI_RESP_OKAY, "position after completion");
    expect_dispatch(t, "position after completion", 1'b1);
    expect_done_event(t, 0, "position after completion");
    write_resp(A_SLOT_FREE, slot, AXI_RESP_OKAY, "position free");
    model_slot_held[slot] = 1'b0;
  endtask

  // task SQE reads share the parse window port with WIN_DATA reads
  task automatic task_beside_window_reads();
    int slot;
    fw_task_spec_t t;
    do alloc_slot(slot, "beside alloc"); while (slot < 0);
    t = good_task(10'h2AA, slot, 1'b1);
    set_sqe(t.tag, t.prp1, t.prp2);
    fork
      post_task(t, AXI_RESP_OKAY, "task beside window reads");
      for (int i = 0; i < 12; i++) begin
        int unsigned dword;
        dword = $urandom_range(0, 15);
        read_expect(A_WIN_DATA + 16'(dword * 4), win_pattern(model_win_tag[9:0], 4'(dword)),
                    "window beside a task");
      end
    join
    expect_dispatch(t, "task beside window reads");
    expect_done_event(t, 0, "task beside window reads");
    write_resp(A_SLOT_FREE, slot, AXI_RESP_OKAY, "beside free");
    model_slot_held[slot] = 1'b0;
  endtask

  // a controller reset: no done events under quiesce, every task reported discarded after the
  // clear, a post during the reset taken and discarded, and the held slots gone
  task automatic task_controller_reset();
    int slot;
    fw_task_spec_t t[$];
    fw_task_spec_t late;
    logic [31:0] events[$];
    dp_hold = 1'b1;
    for (int i = 0; i < 3; i++) begin
      fw_task_spec_t one;
      do alloc_slot(slot, "reset alloc"); while (slot < 0);
      one = good_task(cmd_tag_t'(10'h300 + i), slot, i != 1);
      set_sqe(one.tag, one.prp1, one.prp2);
      post_task(one, AXI_RESP_OKAY, "task before reset");
      expect_dispatch(one, "task before reset");
      t.push_back(one);
    end
    // one task still waits for its windows when the reset starts, and is never dispatched
    begin
      fw_task_spec_t waiting;
      do alloc_slot(slot, "reset alloc"); while (slot < 0);
      waiting = good_task(10'h310, slot, 1'b1);
      set_sqe(waiting.tag, waiting.prp1, waiting.prp2);
      prp_hold = 1'b1;
      post_task(waiting, AXI_RESP_OKAY, "task waiting for windows before reset");
      repeat (30) @(negedge clk);
      if (dispatched.size() != 0) fail("task dispatched while its windows were missing");
      t.push_back(waiting);
    end
    do alloc_slot(slot, "reset alloc"); while (slot < 0);
    @(negedge clk);
    ctrl_all_quiesce = 1'b1;
    // the data path finishes one of them during the drain; it is still reported as discarded
    dp_hold = 1'b0;
    late = good_task(10'h3F0, slot, 1'b1);
    set_sqe(late.tag, late.prp1, late.prp2);
    post_task(late, AXI_RESP_OKAY, "task during reset");
    repeat (200) @(negedge clk);
    read_expect(A_EVT_COUNT, 32'd0, "no done events during the drain");
    if (dispatched.size() != 0) fail("task dispatched during the reset");
    dp_jobs.delete();
    @(negedge clk);
    ctrl_all_clear = 1'b1;
    @(negedge clk);
    ctrl_all_clear = 1'b0;
    ctrl_all_quiesce = 1'b0;
    prp_hold = 1'b0;
    window_told.delete();
    model_slot_held = '0;
    for (int s = 0; s < 32; s++) pool_free[s] = 1'b1;
    t.push_back(late);
    repeat (3) @(negedge clk);
    read_expect(A_SLOT_HELD, 32'd0, "held after clear");
    for (int i = 0; i < 5; i++) begin
      logic [31:0] ev;
      read_value(A_EVT_POP, ev);
      events.push_back(ev);
    end
    foreach (t[i]) begin
      bit found;
      found = 1'b0;
      foreach (events[k]) if (events[k] == {1'b1, 3'd0, EVT_TASK_DONE, done_data(t[i], 3)}) found = 1'b1;
      if (!found) fail($sformatf("no discard event for task of tag %h", t[i].tag));
    end
    read_expect(A_EVT_POP, 32'd0, "exactly one event per task");
    read_expect(A_TASK_BUSY, 32'd0, "no task after the discards");
    write_resp(A_SLOT_FREE, t[0].slot, AXI_RESP_SLVERR, "free after clear");
  endtask

  // A controller reset with one task in each state before the data mover (PREP, WAIT and READY).
  // All three are discarded and never reach okn_prp or the data mover again, and tasks posted
  // right after the clear are taken and run.
  task automatic task_clear_in_each_state();
    int slot;
    fw_task_spec_t t[$];
    fw_task_spec_t one;
    logic [31:0] events[$];
    for (int i = 0; i < 3; i++) begin
      do alloc_slot(slot, "states alloc"); while (slot < 0);
      one = good_task(cmd_tag_t'(10'h320 + i), slot, i != 1);
      set_sqe(one.tag, one.prp1, one.prp2);
      t.push_back(one);
    end

    // READY: windows reported, the data mover never ready
    task_ready_percent = 0;
    post_task(t[0], AXI_RESP_OKAY, "task left ready");
    repeat (200) @(negedge clk);
    // WAIT: taken by okn_prp, windows held back
    prp_hold = 1'b1;
    post_task(t[1], AXI_RESP_OKAY, "task left waiting");
    repeat (100) @(negedge clk);
    // PREP: okn_prp never ready
    prp_ready_percent = 0;
    post_task(t[2], AXI_RESP_OKAY, "task left in prep");
    repeat (50) @(negedge clk);
    read_expect(A_TASK_BUSY, 32'd3, "three tasks before the reset");
    if (dispatched.size() != 0) fail("a task reached the data mover before the reset");

    @(negedge clk);
    ctrl_all_quiesce = 1'b1;
    repeat (20) @(negedge clk);
    ctrl_all_clear = 1'b1;
    @(negedge clk);
    ctrl_all_clear = 1'b0;
    ctrl_all_quiesce = 1'b0;
    model_slot_held = '0;
    for (int s = 0; s < 32; s++) pool_free[s] = 1'b1;
    prp_waiting.delete();
    window_told.delete();
    prp_ready_percent = 60;
    task_ready_percent = 60;
    prp_hold = 1'b0;

    // new tasks at once, on new slots
    begin
      fw_task_spec_t fresh;
      do alloc_slot(slot, "after states alloc"); while (slot < 0);
      fresh = good_task(10'h330, slot, 1'b1);
      set_sqe(fresh.tag, fresh.prp1, fresh.prp2);
      post_task(fresh, AXI_RESP_OKAY, "task right after the clear");
      expect_dispatch(fresh, "task right after the clear");
      begin
        longint start;
        start = cycle;
        while (events.size() < 4 && cycle - start < 3000) begin
          logic [31:0] ev;
          read_value(A_EVT_POP, ev);
          if (ev[31]) events.push_back(ev);
          else repeat (5) @(negedge clk);
        end
      end
      foreach (t[i]) begin
        bit found;
        found = 1'b0;
        foreach (events[k]) if (events[k] == {1'b1, 3'd0, EVT_TASK_DONE, done_data(t[i], 3)}) found = 1'b1;
        if (!found) fail($sformatf("no discard event for task of tag %h", t[i].tag));
      end
      begin
        bit found;
        found = 1'b0;
        foreach (events[k]) if (events[k] == {1'b1, 3'd0, EVT_TASK_DONE, done_data(fresh, 0)}) found = 1'b1;
        if (!found) fail("no done event for the task after the clear");
      end
      if (dispatched.size() != 0) fail("a discarded task reached the data mover after the clear");
      read_expect(A_TASK_BUSY, 32'd0, "no task after the states case");
      write_resp(A_SLOT_FREE, slot, AXI_RESP_OKAY, "free after the states case");
      model_slot_held[slot] = 1'b0;
    end
  endtask

  // COMPLETION POSTS AND WINDOW ACCESSES ACROSS THE CLEAR
  // Waits for a write's B for at most a bound, so a post left waiting for ever fails the test.
  logic [1:0] bounded_resp;
  bit bounded_answered;

  task automatic write_bounded(input logic [15:0] addr, input logic [31:0] data);
    bounded_answered = 1'b0;
    fork
      begin
        logic [1:0] resp;
        m_write(addr, data, 4'hF, resp);
        bounded_resp = resp;
        bounded_answered = 1'b1;
      end
      repeat (400) @(negedge clk);
    join_any
    disable fork;
  endtask

  task automatic stop_if_hung(input bit answered, input string what);
    if (!answered) begin
      fail($sformatf("%s: no write response", what));
      $display("TEST FAIL fw_mailbox: %0d errors", errors);
      $finish;
    end
  endtask

  // The controller loads the admin SQ at an enable, which ends the reset for completion posts.
  task automatic admin_sq_load();
    @(negedge clk);
    ctrl_all_qcfg_valid = 1'b1;
    ctrl_all_qcfg = '0;
    ctrl_all_qcfg.op = QOP_CREATE;
    @(negedge clk);
    ctrl_all_qcfg_valid = 1'b0;
  endtask

  task automatic post_dropped(input logic [31:0] data, input string what);
    int unsigned taken_before;
    taken_before = cpl_taken.size();
    write_bounded(A_CPL_POST, data);
    stop_if_hung(bounded_answered, what);
    if (bounded_resp != AXI_RESP_OKAY) fail($sformatf("%s: answered %0d", what, bounded_resp));
    repeat (10) @(negedge clk);
    if (cpl_taken.size() != taken_before) fail($sformatf("%s: offered to the completion unit", what));
  endtask

  // A post offered before the reset and still waiting at the clear is answered OKAY and is not
  // offered after it, and one taken in the clear cycle is dropped there and still answered.
  // Posts from the start of the reset until the admin SQ is loaded again are never offered.
  task automatic cpl_post_across_clear();
    int unsigned taken_before;
    int unsigned dropped_before;
    cpl_refuse_next = 1'b0;
    admin_sq_load();

    // not ready through the drain and the clear, ready at once after it
    cpl_ready_percent = 0;
    taken_before = cpl_taken.size();
    fork
      write_bounded(A_CPL_POST, 32'h0005_0123);
      begin
        while (!mbx_cpl_fw_valid) @(negedge clk);
        ctrl_all_quiesce = 1'b1;
        repeat (20) @(negedge clk);
        ctrl_all_clear = 1'b1;
        @(negedge clk);
        ctrl_all_clear = 1'b0;
        ctrl_all_quiesce = 1'b0;
        cpl_ready_percent = 100;
      end
    join
    stop_if_hung(bounded_answered, "post waiting at the clear");
    repeat (20) @(negedge clk);
    if (cpl_taken.size() != taken_before) fail("a post waiting at the clear was offered after it");
    if (bounded_resp != AXI_RESP_OKAY) begin
      fail($sformatf("post waiting at the clear answered %0d", bounded_resp));
    end

    // written after the clear and before the admin SQ is loaded
    post_dropped(32'h0007_0125, "post after the clear");
    admin_sq_load();

    // ready in the clear cycle only
    cpl_ready_percent = 0;
    dropped_before = cpl_dropped_at_clear;
    taken_before = cpl_taken.size();
    fork
      write_bounded(A_CPL_POST, 32'h0006_0124);
      begin
        while (!mbx_cpl_fw_valid) @(negedge clk);
        ctrl_all_quiesce = 1'b1;
        repeat (5) @(negedge clk);
        @(posedge clk);
        #1 cpl_ready_percent = 100;
        @(negedge clk);
        ctrl_all_clear = 1'b1;
        @(posedge clk);
        #1 cpl_ready_percent = 0;
        @(negedge clk);
        ctrl_all_clear = 1'b0;
        ctrl_all_quiesce = 1'b0;
      end
    join
    stop_if_hung(bounded_answered, "post taken in the clear cycle");
    if (cpl_dropped_at_clear != dropped_before + 1) fail("no post was taken in the clear cycle");
    if (cpl_taken.size() != taken_before) fail("a post taken in the clear cycle was kept");
    if (bounded_resp != AXI_RESP_OKAY) begin
      fail($sformatf("post taken in the clear cycle answered %0d", bounded_resp));
    end

    // written during the drain, with the completion unit ready
    cpl_ready_percent = 100;
    @(negedge clk);
    ctrl_all_quiesce = 1'b1;
    post_dropped(32'h0008_0126, "post during the drain");
    ctrl_all_clear = 1'b1;
    @(negedge clk);
    ctrl_all_clear = 1'b0;
    ctrl_all_quiesce = 1'b0;
    post_dropped(32'h0009_0127, "second post after the clear");
    admin_sq_load();
    cpl_ready_percent = 50;
    post_completions(5, 30);
  endtask

  // A window access the buffer has not accepted by the clear is refused and never made.
  task automatic window_across_clear();
    int slot;
    int written_slot;
    logic [31:0] data;
    int unsigned accesses_before;
    do alloc_slot(written_slot, "window clear alloc"); while (written_slot < 0);
    write_ok(A_SLOT_ROW, {18'd0, 6'd9, 3'd0, 5'(written_slot)}, "window clear row");
    buf_model[written_slot][9][3] = 32'h0BAD_0000;
    win_ready_percent = 0;
    accesses_before = win_buf_accesses;
    @(negedge clk);
    ctrl_all_quiesce = 1'b1;
    fork
      write_bounded(A_SLOT_DATA + 16'd12, 32'h1234_0003);
      begin
        while (!mbx_buf_win_req_valid) @(negedge clk);
        repeat (10) @(negedge clk);
        ctrl_all_clear = 1'b1;
        @(negedge clk);
        ctrl_all_clear = 1'b0;
        model_slot_held = '0;
        for (int s = 0; s < 32; s++) pool_free[s] = 1'b1;
        win_ready_percent = 60;
      end
    join
    stop_if_hung(bounded_answered, "window write waiting at the clear");
    if (bounded_resp != AXI_RESP_SLVERR) begin
      fail($sformatf("window write waiting at the clear answered %0d", bounded_resp));
    end

    // the same for a read, with the slot held again
    win_ready_percent = 0;
    do alloc_slot(slot, "window clear alloc"); while (slot < 0);
    write_ok(A_SLOT_ROW, {18'd0, 6'd9, 3'd0, 5'(slot)}, "window clear row");
    fork
      read_resp(A_SLOT_DATA + 16'd16, AXI_RESP_SLVERR, data, "window read waiting at the clear");
      begin
        while (!mbx_buf_win_req_valid) @(negedge clk);
        repeat (10) @(negedge clk);
        ctrl_all_clear = 1'b1;
        @(negedge clk);
        ctrl_all_clear = 1'b0;
        ctrl_all_quiesce = 1'b0;
        model_slot_held = '0;
        for (int s = 0; s < 32; s++) pool_free[s] = 1'b1;
        win_ready_percent = 60;
      end
    join
    if (data != '0) fail($sformatf("window read waiting at the clear returned %h", data));
    repeat (20) @(negedge clk);
    if (win_buf_accesses != accesses_before) fail("a window access waiting at the clear was made");
    if (buf_model[written_slot][9][3] !== 32'h0BAD_0000) fail("window write landed after the clear");
    read_expect(A_SLOT_HELD, 32'd0, "held after the window clears");
  endtask

  // MAIN
  initial begin
    errors = 0;

    // A falling edge at time 1 resets every flop before the first clock edge.
    rst_n  = 1'b1;
    #1 rst_n = 1'b0;
    m_init();
    ctrl_all_clear = 1'b0;
    ctrl_all_quiesce = 1'b0;
    ctrl_all_qcfg_valid = 1'b0;
    ctrl_all_qcfg = '0;
    parse_cpl_ctx_valid = 1'b0;
    parse_cpl_ctx = '0;
    pool_ready_percent = 70;
    win_ready_percent = 60;
    task_ready_percent = 60;
    prp_ready_percent = 60;
    prp_hold = 1'b0;
    for (int s = 0; s < 32; s++) pool_free[s] = 1'b1;
    for (int i = 0; i < 3; i++) win_pipe_rd[i] = 1'b0;
    win_buf_accesses = 0;
    model_slot_held = '0;
    dp_hold = 1'b0;
    dp_b_with_done = 1'b0;
    dp_writes_plan = 3;
    dp_bad_b_plan = 99;
    dp_done_sc_plan = 8'h00;
    parse_mbx_fwd_valid = 1'b0;
    parse_mbx_fwd = '0;
    fwd_valid_percent = 50;
    parse_mbx_win_valid = 1'b0;
    parse_mbx_win_data = '0;
    for (int i = 0; i < WIN_LATENCY; i++) win_pipe_valid[i] = 1'b0;
    win_requests = 0;
    cpl_mbx_fw_ready = 1'b0;
    cpl_mbx_fw_result_valid = 1'b0;
    cpl_mbx_fw_refused = 1'b0;
    cpl_ready_percent = 50;
    cpl_refuse_next = 1'b0;
    cpl_result_pending = 1'b0;
    cpl_dropped_at_clear = 0;
    ctrl_mbx_qcfg_ready = 1'b0;
    ctrl_mbx_qcfg_refused = 1'b0;
    qcfg_refuse_next = 1'b0;
    qcfg_refused_count = 0;
    qcfg_ready_percent = 40;
    arb_mbx_stat_inflight = '0;
    src_valid = '0;
    src_event = '0;
    event_valid_percent = 50;
    reset_acks = 0;
    shutdown_acks = 0;
    m_b_done_cycle = 0;
    model_reset();
    repeat (2) @(negedge clk);
    #1 check_outputs_in_reset();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    check_reset_values("after rst_n");
    random_settings(300);
    check_ignored_writes();
    forward_tags(40, "forward");
    check_fwd_status();
    post_completions(30, 30);
    forward_tags(12, "forward again");
    post_completions(20, 0);
    queue_commands(20);
    if (qcfg_refused_count == 0) fail("no Q_CMD refused");
    config_pulses(20);
    ctrl_acks();
    window_reads(40);
    events_random(20, 1'b0);
    events_random(30, 1'b1);
    event_valid_percent = 100;
    events_random(25, 1'b0);
    event_valid_percent = 50;
    events_spaced(20);
    events_age_order();
    overlapped_pops_and_posts(40);
    controller_clear();
    slot_alloc_free();
    window_accesses(60);
    task_posts();
    task_positions();
    task_beside_window_reads();
    task_controller_reset();
    task_clear_in_each_state();
    cpl_post_across_clear();
    window_across_clear();
    random_settings(50);

    // reset alone restores every reset value
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    #1 check_outputs_in_reset();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    model_fwd.delete();
    model_slot_held = '0;
    @(negedge clk);
    check_reset_values("after a second rst_n");

    repeat (10) @(negedge clk);
    if (m_b_seen != m_writes_sent) fail("B responses missing");
    if (errors == 0) begin
      $display("TEST PASS fw_mailbox");
    end else begin
      $display("TEST FAIL fw_mailbox: %0d errors", errors);
    end
    $finish;
  end

endmodule
