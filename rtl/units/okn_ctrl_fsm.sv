// Controller enable, shutdown and reset sequences, CSTS and the queue configuration broadcast.
module okn_ctrl_fsm
  import okn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // BAR0 REGISTERS
    input  logic [31:0] bar_ctrl_cc,
    input  logic        bar_ctrl_cc_write,
    input  logic [31:0] bar_ctrl_aqa,
    input  logic [63:0] bar_ctrl_asq,
    input  logic [63:0] bar_ctrl_acq,
    output logic [31:0] ctrl_bar_csts,

    // QUEUE CONFIGURATION
    input  logic       mbx_ctrl_qcfg_valid,
    output logic       ctrl_mbx_qcfg_ready,
    input  queue_cfg_t mbx_ctrl_qcfg,
    output logic       ctrl_mbx_qcfg_refused,
    output logic       ctrl_all_qcfg_valid,
    output queue_cfg_t ctrl_all_qcfg,
    input  logic       arb_ctrl_stat_busy,     // SQ of the mailbox qid, a cycle old

    // CONTROL
    output logic ctrl_all_run,
    output logic ctrl_all_quiesce,
    output logic ctrl_all_clear,
    output logic ctrl_arb_wrr,

    // FATAL ERRORS
    input logic fetch_ctrl_fatal,
    input logic cpl_ctrl_fatal,
    input logic intr_ctrl_fatal,

    // DRAIN AND SHUTDOWN STATUS
    input  logic               rd_ctrl_idle,
    input  logic               wr_ctrl_idle,
    input  logic [CMD_TAG_W:0] arb_ctrl_inflight,
    input  logic [CMD_TAG_W:0] mbx_ctrl_fw_held,
    output logic               nvme_ftl_abort_req,
    input  logic               ftl_nvme_abort_ack,
    input  logic               mbx_ctrl_reset_ack,
    input  logic               mbx_ctrl_shutdown_ack,

    // FIRMWARE EVENTS
    output logic      ctrl_mbx_event_valid,
    input  logic      mbx_ctrl_event_ready,
    output fw_event_t ctrl_mbx_event
);

  // CC FIELDS
  localparam int unsigned CC_EN = 0;
  localparam int unsigned CC_CSS_LSB = 4;
  localparam int unsigned CC_MPS_LSB = 7;
  localparam int unsigned CC_AMS_LSB = 11;
  localparam int unsigned CC_SHN_LSB = 14;
  localparam int unsigned CC_IOSQES_LSB = 16;
  localparam int unsigned CC_IOCQES_LSB = 20;
  localparam logic [3:0] IOSQES_64B = 4'd6;
  localparam logic [3:0] IOCQES_16B = 4'd4;
  localparam logic [2:0] AMS_RR = 3'd0;
  localparam logic [2:0] AMS_WRR_URGENT = 3'd1;
  localparam logic [1:0] SHN_NONE = 2'b00;
  localparam logic [1:0] SHN_ABRUPT = 2'b10;
  localparam logic [1:0] SHST_NORMAL = 2'b00;
  localparam logic [1:0] SHST_OCCURRING = 2'b01;
  localparam logic [1:0] SHST_COMPLETE = 2'b10;
  localparam int unsigned AQA_ACQS_LSB = 16;
  localparam int unsigned EVENT_FIFO_DEPTH = 4;
  localparam int unsigned NUM_FATAL_CAUSES = 4;

  typedef enum logic [2:0] {
    ST_DISABLED = 3'd0,
    ST_LOAD_CQ  = 3'd1,
    ST_LOAD_SQ  = 3'd2,
    ST_READY    = 3'd3,
    ST_FAILED   = 3'd4,
    ST_DRAIN    = 3'd5,
    ST_CLEAR    = 3'd6
  } ctrl_state_e;

  // CC DECODE
  logic       cc_en;
  logic [1:0] cc_shn;
  logic       cc_supported;
  logic       cc_wrr;
  logic       enable_rise;
  logic       enable_fall;
  logic       shutdown_request;
  logic       en_q;

  assign cc_en = bar_ctrl_cc[CC_EN];
  assign cc_shn = bar_ctrl_cc[CC_SHN_LSB+:2];
  assign cc_wrr = (bar_ctrl_cc[CC_AMS_LSB+:3] == AMS_WRR_URGENT);
  assign cc_supported = (bar_ctrl_cc[CC_CSS_LSB+:3] == 3'd0)
      && (bar_ctrl_cc[CC_MPS_LSB+:4] == 4'd0)
      && ((bar_ctrl_cc[CC_AMS_LSB+:3] == AMS_RR) || cc_wrr)
      && (bar_ctrl_cc[CC_IOSQES_LSB+:4] == IOSQES_64B)
      && (bar_ctrl_cc[CC_IOCQES_LSB+:4] == IOCQES_16B);

  assign enable_rise = bar_ctrl_cc_write && cc_en && !en_q;
  assign enable_fall = bar_ctrl_cc_write && !cc_en && en_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_q <= 1'b0;
    end else begin
      if (bar_ctrl_cc_write) en_q <= cc_en;
    end
  end

  // STATE
  ctrl_state_e       state_q;
  ctrl_state_e       state_next;
  logic              drain_done;
  logic              start_enable;
  logic              reset_ack_q;
  logic              abort_ack_stale_q;
  logic              cfs_q;
  logic              shutdown_q;
  logic              shutdown_in_reset_q;
  logic        [1:0] shst_q;
  logic              shutdown_ack_q;
  logic              wrr_q;

  // An enable seen during the drain is acted on from the CC value once the drain ends.
  assign start_enable = ((state_q == ST_DISABLED) && enable_rise) || ((state_q == ST_CLEAR) && cc_en);

  // The abort acknowledge of the previous reset may still be high, so it counts once seen low.
  assign drain_done = rd_ctrl_idle && wr_ctrl_idle && ftl_nvme_abort_ack && !abort_ack_stale_q
      && reset_ack_q;

  always_comb begin
    state_next = state_q;
    case (state_q)
      ST_DISABLED, ST_CLEAR: begin
        if (start_enable) begin
          state_next = cc_supported ? ST_LOAD_CQ : ST_FAILED;
        end else begin
          state_next = ST_DISABLED;
        end
      end
      ST_LOAD_CQ: state_next = enable_fall ? ST_DRAIN : ST_LOAD_SQ;
      ST_LOAD_SQ: state_next = enable_fall ? ST_DRAIN : ST_READY;
      ST_READY, ST_FAILED: begin
        if (enable_fall) state_next = ST_DRAIN;
      end
      ST_DRAIN: begin
        if (drain_done) state_next = ST_CLEAR;
      end
      default: state_next = ST_DISABLED;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_DISABLED;
    end else begin
      state_q <= state_next;
    end
  end

  // DRAIN HANDSHAKES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_ack_q <= 1'b0;
    end else begin
      if (state_q != ST_DRAIN) begin
        reset_ack_q <= 1'b0;
      end else if (mbx_ctrl_reset_ack) begin
        reset_ack_q <= 1'b1;
      end
    end
  end

  // The FTL may come out of rst_n with its acknowledge still high, so it starts out stale too.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_ack_stale_q <= 1'b1;
    end else begin
      if (state_q == ST_CLEAR) begin
        abort_ack_stale_q <= 1'b1;
      end else if (!ftl_nvme_abort_ack) begin
        abort_ack_stale_q <= 1'b0;
      end
    end
  end

  // CONTROL OUTPUTS
  logic run_q;
  logic quiesce_q;
  logic clear_q;
  logic abort_req_q;
  logic fatal_any;

  assign fatal_any = fetch_ctrl_fatal || cpl_ctrl_fatal || intr_ctrl_fatal;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q       <= 1'b0;
      quiesce_q   <= 1'b0;
      clear_q     <= 1'b0;
      abort_req_q <= 1'b0;
    end else begin
      run_q <= (state_next == ST_READY) && !cfs_q && !fatal_any && !shutdown_q && !shutdown_request;
      quiesce_q <= (state_next == ST_DRAIN);
      clear_q <= (state_next == ST_CLEAR);
      abort_req_q <= (state_next == ST_DRAIN);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrr_q <= 1'b0;
    end else begin
      if (start_enable) wrr_q <= cc_wrr;
    end
  end

  assign ctrl_all_run = run_q;
  assign ctrl_all_quiesce = quiesce_q;
  assign ctrl_all_clear = clear_q;
  assign nvme_ftl_abort_req = abort_req_q;
  assign ctrl_arb_wrr = wrr_q;

  // STATUS
  logic bad_config;
  logic shutdown_done;
  logic rdy_q;

  assign bad_config = start_enable && !cc_supported;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfs_q <= 1'b0;
    end else begin
      if (fatal_any || bad_config) begin
        cfs_q <= 1'b1;
      end else if (state_q == ST_DRAIN && drain_done) begin
        cfs_q <= 1'b0;
      end
    end
  end

  // RDY holds through the drain and falls together with CFS when it ends, so a host that polls
  // for RDY clear sees the reset finished.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdy_q <= 1'b0;
    end else begin
      if ((state_q == ST_LOAD_SQ) && (state_next == ST_READY)) begin
        rdy_q <= 1'b1;
      end else if (state_q == ST_DRAIN && drain_done) begin
        rdy_q <= 1'b0;
      end
    end
  end

  // Shutdown is tracked beside the enable state, because CC.SHN can be written in any state.
  logic in_reset;
  logic shutdown_end;

  assign shutdown_request = bar_ctrl_cc_write && (cc_shn != SHN_NONE) && !shutdown_q;
  assign shutdown_done = (shst_q == SHST_OCCURRING) && shutdown_ack_q && wr_ctrl_idle
      && (arb_ctrl_inflight == mbx_ctrl_fw_held);
  assign in_reset = (state_q == ST_DRAIN) || (state_next == ST_DRAIN);

  // A shutdown requested during a reset outlives its clear, so the host still sees it complete.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shutdown_in_reset_q <= 1'b0;
    end else begin
      if (shutdown_request || !in_reset) begin
        shutdown_in_reset_q <= shutdown_request && in_reset;
      end
    end
  end

  assign shutdown_end = ((state_q == ST_CLEAR) && !shutdown_in_reset_q)
      || ((state_q == ST_DISABLED) && start_enable);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shutdown_q <= 1'b0;
      shst_q     <= SHST_NORMAL;
    end else begin
      if (shutdown_request) begin
        shutdown_q <= 1'b1;
        shst_q     <= SHST_OCCURRING;
      end else if (shutdown_end) begin
        shutdown_q <= 1'b0;
        shst_q     <= SHST_NORMAL;
      end else if (shutdown_done) begin
        shst_q <= SHST_COMPLETE;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shutdown_ack_q <= 1'b0;
    end else begin
      if (shutdown_request) begin
        shutdown_ack_q <= 1'b0;
      end else if (mbx_ctrl_shutdown_ack && shutdown_q) begin
        shutdown_ack_q <= 1'b1;
      end
    end
  end

  assign ctrl_bar_csts = {26'd0, 1'b0, 1'b0, shst_q, cfs_q, rdy_q};

  // QUEUE CONFIGURATION BROADCAST
  // Firmware commands wait while the admin pair is loaded and are dropped while the controller is not ready.
  logic       qcfg_valid_q;
  logic       qcfg_valid_d_q;
  queue_cfg_t qcfg_q;
  logic       mbx_qcfg_fire;
  logic       mbx_qcfg_take;
  logic       mbx_qcfg_refuse;
  logic       qcfg_refused_q;
  queue_cfg_t admin_cq_cfg;
  queue_cfg_t admin_sq_cfg;

  logic       unused_cfg_bits;

  assign unused_cfg_bits = ^{bar_ctrl_aqa[31:28], bar_ctrl_aqa[15:12], bar_ctrl_asq[11:0],
                             bar_ctrl_acq[11:0]};

  // The busy bit is a cycle old, so a command waits out the two cycles after
  // a broadcast. Otherwise a CREATE of the admin SQ right after its load
  // would find it idle.
  assign ctrl_mbx_qcfg_ready = (state_q != ST_LOAD_CQ) && (state_q != ST_LOAD_SQ) &&
      !qcfg_valid_q && !qcfg_valid_d_q;
  assign mbx_qcfg_fire = mbx_ctrl_qcfg_valid && ctrl_mbx_qcfg_ready;
  assign mbx_qcfg_refuse = mbx_qcfg_fire && (state_q == ST_READY) && !mbx_ctrl_qcfg.is_cq &&
      (mbx_ctrl_qcfg.op == QOP_CREATE) && arb_ctrl_stat_busy;
  assign mbx_qcfg_take = mbx_qcfg_fire && (state_q == ST_READY) && !mbx_qcfg_refuse;

  always_comb begin
    admin_cq_cfg           = '0;
    admin_cq_cfg.op        = QOP_CREATE;
    admin_cq_cfg.is_cq     = 1'b1;
    admin_cq_cfg.base_page = bar_ctrl_acq[AXI_ADDR_W-1:PAGE_SHIFT];
    admin_cq_cfg.size      = bar_ctrl_aqa[AQA_ACQS_LSB+:QPTR_W];
    admin_cq_cfg.ien       = 1'b1;

    admin_sq_cfg           = '0;
    admin_sq_cfg.op        = QOP_CREATE;
    admin_sq_cfg.base_page = bar_ctrl_asq[AXI_ADDR_W-1:PAGE_SHIFT];
    admin_sq_cfg.size      = bar_ctrl_aqa[QPTR_W-1:0];
    admin_sq_cfg.prio      = PRIO_URGENT;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qcfg_valid_q   <= 1'b0;
      qcfg_valid_d_q <= 1'b0;
    end else begin
      qcfg_valid_q   <= (state_q == ST_LOAD_CQ) || (state_q == ST_LOAD_SQ) || mbx_qcfg_take;
      qcfg_valid_d_q <= qcfg_valid_q;
    end
  end

  // REFUSED CREATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qcfg_refused_q <= 1'b0;
    end else if (mbx_qcfg_fire) begin
      qcfg_refused_q <= mbx_qcfg_refuse;
    end
  end

  assign ctrl_mbx_qcfg_refused = qcfg_refused_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qcfg_q <= '0;
    end else begin
      if (state_q == ST_LOAD_CQ) begin
        qcfg_q <= admin_cq_cfg;
      end else if (state_q == ST_LOAD_SQ) begin
        qcfg_q <= admin_sq_cfg;
      end else if (mbx_qcfg_take) begin
        qcfg_q <= mbx_ctrl_qcfg;
      end
    end
  end

  assign ctrl_all_qcfg_valid = qcfg_valid_q;
  assign ctrl_all_qcfg = qcfg_q;

  // EVENTS
  // Each kind waits in its own pending bit until the FIFO takes it, in fixed priority.
  logic      [          NUM_FATAL_CAUSES-1:0] fatal_pend_q;
  logic      [          NUM_FATAL_CAUSES-1:0] fatal_set;
  logic                                       reset_pend_q;
  logic                                       shutdown_pend_q;
  logic                                       shutdown_send;
  logic                                       abrupt_q;
  logic                                       enabled_pend_q;
  logic                                       event_push_valid;
  logic                                       event_push_ready;
  fw_event_t                                  event_push;
  logic      [          NUM_FATAL_CAUSES-1:0] fatal_pick;
  logic                                       reset_pick;
  logic                                       shutdown_pick;
  logic                                       enabled_pick;
  logic                                       event_push_fire;
  logic                                       enabled_set;
  logic      [$clog2(EVENT_FIFO_DEPTH+1)-1:0] event_count_unused;

  assign fatal_set[FATAL_FETCH_READ] = fetch_ctrl_fatal;
  assign fatal_set[FATAL_CQE_WRITE] = cpl_ctrl_fatal;
  assign fatal_set[FATAL_MSIX_WRITE] = intr_ctrl_fatal;
  assign fatal_set[FATAL_BAD_CONFIG] = bad_config;
  assign enabled_set = (state_q == ST_LOAD_SQ) && !enable_fall;

  // The clear empties the mailbox event FIFO, so the event of a shutdown that outlives the
  // reset waits here until the clear is over.
  assign shutdown_send = shutdown_pend_q && !shutdown_in_reset_q;

  always_comb begin
    fatal_pick = '0;
    reset_pick = 1'b0;
    shutdown_pick = 1'b0;
    enabled_pick = 1'b0;
    event_push = '0;
    if (fatal_pend_q != '0) begin
      for (int c = NUM_FATAL_CAUSES - 1; c >= 0; c--) begin
        if (fatal_pend_q[c]) begin
          fatal_pick = '0;
          fatal_pick[c] = 1'b1;
          event_push.kind = EVT_FATAL;
          event_push.data = 24'(c);
        end
      end
    end else if (reset_pend_q) begin
      reset_pick      = 1'b1;
      event_push.kind = EVT_CTRL_RESET;
    end else if (shutdown_send) begin
      shutdown_pick   = 1'b1;
      event_push.kind = EVT_SHUTDOWN;
      event_push.data = 24'(abrupt_q);
    end else if (enabled_pend_q) begin
      enabled_pick    = 1'b1;
      event_push.kind = EVT_ENABLED;
    end
  end

  assign event_push_valid = (fatal_pend_q != '0) || reset_pend_q || shutdown_send || enabled_pend_q;
  assign event_push_fire = event_push_valid && event_push_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fatal_pend_q    <= '0;
      reset_pend_q    <= 1'b0;
      shutdown_pend_q <= 1'b0;
      enabled_pend_q  <= 1'b0;
    end else begin
      fatal_pend_q <= fatal_set | (fatal_pend_q & ~(event_push_fire ? fatal_pick : '0));
      reset_pend_q <= (state_next == ST_DRAIN && state_q != ST_DRAIN)
          || (reset_pend_q && !(event_push_fire && reset_pick));
      shutdown_pend_q <= shutdown_request || (shutdown_pend_q && !(event_push_fire && shutdown_pick));
      enabled_pend_q <= enabled_set || (enabled_pend_q && !(event_push_fire && enabled_pick));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abrupt_q <= 1'b0;
    end else begin
      if (shutdown_request) abrupt_q <= (cc_shn == SHN_ABRUPT);
    end
  end

  okn_fifo #(
      .WIDTH($bits(fw_event_t)),
      .DEPTH(EVENT_FIFO_DEPTH)
  ) u_event_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(event_push_valid),
      .push_ready(event_push_ready),
      .push_data (event_push),
      .pop_valid (ctrl_mbx_event_valid),
      .pop_ready (mbx_ctrl_event_ready),
      .pop_data  (ctrl_mbx_event),
      .count     (event_count_unused)
  );

endmodule
