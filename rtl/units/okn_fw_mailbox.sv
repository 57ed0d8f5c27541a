// Firmware mailbox slave: forwarded tags, completions, events, configuration and firmware data.
module okn_fw_mailbox
  import okn_pkg::*;
#(
    parameter int unsigned NUM_QUEUES     = 129,
    parameter int unsigned NUM_CMD_TAGS   = 1024,
    // verilator lint_off UNUSEDPARAM
    // The top passes every size to each unit, and the mailbox has no use for the group count.
    parameter int unsigned NUM_GROUPS     = 64,
    // verilator lint_on UNUSEDPARAM
    parameter int unsigned NUM_SLOTS      = 32,
    parameter int unsigned NUM_NAMESPACES = 16
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_quiesce,
    input logic ctrl_all_clear,

    // MAILBOX SLAVE
    input  logic           fw_mbx_awvalid,
    output logic           mbx_fw_awready,
    input  axil_ax_t       fw_mbx_aw,
    input  logic           fw_mbx_wvalid,
    output logic           mbx_fw_wready,
    input  axil_w_t        fw_mbx_w,
    output logic           mbx_fw_bvalid,
    input  logic           fw_mbx_bready,
    output logic     [1:0] mbx_fw_bresp,
    input  logic           fw_mbx_arvalid,
    output logic           mbx_fw_arready,
    input  axil_ax_t       fw_mbx_ar,
    output logic           mbx_fw_rvalid,
    input  logic           fw_mbx_rready,
    output axil_r_t        mbx_fw_r,
    output logic           mbx_fw_irq,

    // CONFIGURATION
    output logic                            mbx_ctrl_qcfg_valid,
    input  logic                            ctrl_mbx_qcfg_ready,
    output queue_cfg_t                      mbx_ctrl_qcfg,
    output arb_cfg_t                        mbx_arb_cfg,
    output qid_t                            mbx_arb_stat_qid,
    input  logic       [       CMD_TAG_W:0] arb_mbx_stat_inflight,
    output logic                            mbx_reg_cfg_valid,
    output group_cfg_t                      mbx_reg_cfg,
    output ns_entry_t  [NUM_NAMESPACES-1:0] mbx_parse_ns,
    output logic                            mbx_intr_vec_cfg_valid,
    output vec_cfg_t                        mbx_intr_vec_cfg,
    output logic       [              31:0] mbx_intr_tick,
    output logic       [          SLOT_W:0] mbx_buf_wr_limit,
    output logic       [          SLOT_W:0] mbx_buf_ftl_limit,

    // FORWARDED COMMANDS AND SQE WINDOW
    input  logic            parse_mbx_fwd_valid,
    output logic            mbx_parse_fwd_ready,
    input  cmd_tag_t        parse_mbx_fwd,
    output logic            mbx_parse_win_valid,
    output cmd_tag_t        mbx_parse_win_tag,
    output logic     [ 3:0] mbx_parse_win_dword,
    input  logic            parse_mbx_win_valid,
    input  logic     [31:0] parse_mbx_win_data,

    // FIRMWARE COMPLETIONS
    output logic    mbx_cpl_fw_valid,
    input  logic    cpl_mbx_fw_ready,
    output fw_cpl_t mbx_cpl_fw,
    input  logic    cpl_mbx_fw_result_valid,
    input  logic    cpl_mbx_fw_refused,

    // EVENTS
    input  logic      arb_mbx_event_valid,
    output logic      mbx_arb_event_ready,
    input  fw_event_t arb_mbx_event,
    input  logic      ctrl_mbx_event_valid,
    output logic      mbx_ctrl_event_ready,
    input  fw_event_t ctrl_mbx_event,
    input  logic      cpl_mbx_event_valid,
    output logic      mbx_cpl_event_ready,
    input  fw_event_t cpl_mbx_event,

    // CONTROLLER HANDSHAKES
    output logic               mbx_ctrl_reset_ack,
    output logic               mbx_ctrl_shutdown_ack,
    output logic [CMD_TAG_W:0] mbx_ctrl_fw_held,

    // QUEUES AND DISPATCHES SEEN FOR TASK AWIDS
    input logic          ctrl_all_qcfg_valid,
    input queue_cfg_t    ctrl_all_qcfg,
    input logic          parse_cpl_ctx_valid,
    input cpl_dispatch_t parse_cpl_ctx,

    // FIRMWARE SLOTS AND SLOT WINDOW
    output logic       [SLOT_W:0] mbx_buf_fw_limit,
    output logic                  mbx_buf_fw_alloc_valid,
    input  logic                  buf_mbx_fw_alloc_ready,
    input  slot_t                 buf_mbx_fw_alloc_slot,
    output logic                  mbx_buf_fw_free_valid,
    output slot_t                 mbx_buf_fw_free,
    output logic                  mbx_buf_win_req_valid,
    input  logic                  buf_mbx_win_req_ready,
    output media_req_t            mbx_buf_win_req,
    input  logic                  buf_mbx_win_rdata_valid,
    input  buf_row_t              buf_mbx_win_rdata,

    // DATA TASKS
    output logic        mbx_all_task_valid,
    input  logic        all_mbx_task_ready,
    output fw_task_t    mbx_all_task,
    input  logic        dm_mbx_task_done_valid,
    input  tag_status_t dm_mbx_task_done,
    input  logic        dm_mbx_aw_valid,
    input  cmd_tag_t    dm_mbx_aw_tag,
    input  logic        wr_mbx_data_rsp_valid,
    input  wr_rsp_t     wr_mbx_data_rsp
);

  // REGISTER MAP (dword index)
  // The index has one bit more than the map, so an offset outside the map never aliases a register.
  localparam int unsigned REG_W = 7;
  localparam logic [REG_W:0] MBX_VERSION = 8'h00;
  localparam logic [REG_W:0] IRQ_STATUS = 8'h01;
  localparam logic [REG_W:0] IRQ_ENABLE = 8'h02;
  localparam logic [REG_W:0] FWD_POP = 8'h04;
  localparam logic [REG_W:0] FWD_COUNT = 8'h05;
  localparam logic [REG_W:0] FW_HELD = 8'h06;
  localparam logic [REG_W:0] EVT_POP = 8'h08;
  localparam logic [REG_W:0] EVT_COUNT = 8'h09;
  localparam logic [REG_W:0] CPL_DW0 = 8'h0C;
  localparam logic [REG_W:0] CPL_POST = 8'h0D;
  localparam logic [REG_W:0] CTRL_ACK = 8'h10;
  localparam logic [REG_W:0] Q_QID = 8'h14;
  localparam logic [REG_W:0] Q_BASE_LO = 8'h15;
  localparam logic [REG_W:0] Q_BASE_HI = 8'h16;
  localparam logic [REG_W:0] Q_SIZE = 8'h17;
  localparam logic [REG_W:0] Q_ATTR = 8'h18;
  localparam logic [REG_W:0] Q_CMD = 8'h19;
  localparam logic [REG_W:0] Q_INFLIGHT = 8'h1A;
  localparam logic [REG_W:0] ARB_CFG = 8'h1C;
  localparam logic [REG_W:0] GRP_SEL = 8'h20;
  localparam logic [REG_W:0] GRP_T_PEAK = 8'h21;
  localparam logic [REG_W:0] GRP_TAU_BYTE = 8'h26;
  localparam logic [REG_W:0] NS_SEL = 8'h28;
  localparam logic [REG_W:0] NS_SIZE_LO = 8'h29;
  localparam logic [REG_W:0] NS_SIZE_HI = 8'h2A;
  localparam logic [REG_W:0] NS_ATTR = 8'h2B;
  localparam logic [REG_W:0] VEC_SEL = 8'h2C;
  localparam logic [REG_W:0] VEC_COAL = 8'h2D;
  localparam logic [REG_W:0] INTR_TICK = 8'h2E;
  localparam logic [REG_W:0] SLOT_LIMITS = 8'h30;
  localparam logic [REG_W:0] FW_SLOT_LIMIT = 8'h31;
  localparam logic [REG_W:0] WIN_TAG = 8'h40;
  localparam logic [REG_W:0] WIN_DATA = 8'h50;
  localparam logic [REG_W:0] SLOT_ALLOC = 8'h60;
  localparam logic [REG_W:0] SLOT_FREE = 8'h61;
  localparam logic [REG_W:0] SLOT_HELD = 8'h62;
  localparam logic [REG_W:0] SLOT_ROW = 8'h63;
  localparam logic [REG_W:0] TASK_XFER = 8'h64;
  localparam logic [REG_W:0] TASK_OFFSET = 8'h65;
  localparam logic [REG_W:0] TASK_LEN = 8'h66;
  localparam logic [REG_W:0] TASK_POST = 8'h67;
  localparam logic [REG_W:0] TASK_BUSY = 8'h68;
  localparam logic [REG_W:0] SLOT_DATA = 8'h70;
  localparam logic [REG_W:0] REG_NONE = 8'h80;

  // RESET VALUES AND FIELDS
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [31:0] TICK_RESET = 32'd57500;
  localparam logic [5:0] SLOT_LIMIT_RESET = 6'd16;
  localparam logic [5:0] WR_LIMIT_MIN = 6'd2;
  localparam int unsigned FWD_FIFO_DEPTH = 8;
  localparam int unsigned EVT_FIFO_DEPTH = 32;
  localparam int unsigned FWD_CNT_W = $clog2(FWD_FIFO_DEPTH + 1);
  localparam int unsigned EVT_CNT_W = $clog2(EVT_FIFO_DEPTH + 3);
  localparam int unsigned NS_SEL_W = NS_IDX_W;

  typedef enum logic [2:0] {
    WR_IDLE     = 3'd0,
    WR_CPL_POST = 3'd1,
    WR_CPL_WAIT = 3'd2,
    WR_QCFG     = 3'd3,
    WR_RESP     = 3'd4,
    WR_SETTLE   = 3'd5,
    WR_TASK     = 3'd6,
    WR_WIN      = 3'd7
  } wr_state_e;

  // Queue commands are answered only once the admission pipeline has taken them in.
  localparam int unsigned QCFG_SETTLE_CYCLES = 4;

  typedef enum logic [2:0] {
    RD_IDLE      = 3'd0,
    RD_STAT      = 3'd1,
    RD_WIN_WAIT  = 3'd2,
    RD_RESP      = 3'd3,
    RD_ALLOC     = 3'd4,
    RD_SLOT_REQ  = 3'd5,
    RD_SLOT_DATA = 3'd6
  } rd_state_e;

  // Offsets past 0x1FF are undefined, which leaves the low seven dword bits as the index.
  function automatic logic in_map(logic [AXIL_ADDR_W-1:REG_W+2] upper);
    return upper == '0;
  endfunction

  logic unused_axil_bits;

  assign unused_axil_bits = ^{fw_mbx_aw.prot, fw_mbx_ar.prot, fw_mbx_aw.addr[1:0],
                              fw_mbx_ar.addr[1:0], fw_mbx_w.strb};

  // WRITE CHANNEL
  // One write at a time: AW and W are held until the B handshake.
  wr_state_e                   wr_state_q;
  logic                        aw_held_q;
  logic      [AXIL_ADDR_W-1:2] aw_addr_q;
  logic                        w_held_q;
  logic      [           31:0] w_data_q;
  logic                        wr_exec;
  logic      [        REG_W:0] wr_reg;
  logic                        b_fire;
  logic      [            1:0] bresp_q;
  logic                        cpl_fire;
  logic                        cpl_result_ok;
  logic                        qcfg_fire;
  logic      [            2:0] settle_q;
  logic                        wr_slot_data;
  logic                        wr_refused;
  logic                        win_wr_fire;
  logic                        post_answer_valid;
  logic                        post_refused;
  logic                        cpl_tag_in_task;
  logic                        free_allowed;
  logic                        slot_window_ok;
  logic      [  NUM_SLOTS-1:0] slot_held;
  logic      [  NUM_SLOTS-1:0] slot_in_task;
  logic      [            3:0] task_busy_count;
  logic                        task_event_valid;
  logic                        task_event_ready;
  fw_event_t                   task_event;

  // Writes that are answered SLVERR at once, with no effect
  assign wr_slot_data = wr_reg[REG_W:4] == SLOT_DATA[REG_W:4];
  assign wr_refused = ((wr_reg == CPL_POST) && cpl_tag_in_task) ||
      ((wr_reg == SLOT_FREE) && !free_allowed) || (wr_slot_data && !slot_window_ok);

  assign mbx_fw_awready = !aw_held_q;
  assign mbx_fw_wready = !w_held_q;
  assign wr_exec = (wr_state_q == WR_IDLE) && aw_held_q && w_held_q;
  assign wr_reg = in_map(
      aw_addr_q[AXIL_ADDR_W-1:REG_W+2]
  ) ? {1'b0, aw_addr_q[REG_W+1:2]} : REG_NONE;
  assign b_fire = mbx_fw_bvalid && fw_mbx_bready;
  assign cpl_fire = mbx_cpl_fw_valid && cpl_mbx_fw_ready;
  assign qcfg_fire = mbx_ctrl_qcfg_valid && ctrl_mbx_qcfg_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
    end else begin
      if (b_fire) begin
        aw_held_q <= 1'b0;
      end else if (fw_mbx_awvalid && mbx_fw_awready) begin
        aw_held_q <= 1'b1;
      end
      if (b_fire) begin
        w_held_q <= 1'b0;
      end else if (fw_mbx_wvalid && mbx_fw_wready) begin
        w_held_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_addr_q <= '0;
      w_data_q  <= '0;
    end else begin
      if (fw_mbx_awvalid && mbx_fw_awready) aw_addr_q <= fw_mbx_aw.addr[AXIL_ADDR_W-1:2];
      if (fw_mbx_wvalid && mbx_fw_wready) w_data_q <= fw_mbx_w.data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_state_q <= WR_IDLE;
    end else begin
      case (wr_state_q)
        WR_IDLE: begin
          if (wr_exec) begin
            if ((wr_reg == CPL_POST) && !cpl_tag_in_task) begin
              wr_state_q <= WR_CPL_POST;
            end else if (wr_reg == Q_CMD) begin
              wr_state_q <= WR_QCFG;
            end else if (wr_reg == TASK_POST) begin
              wr_state_q <= WR_TASK;
            end else if (wr_slot_data && slot_window_ok) begin
              wr_state_q <= WR_WIN;
            end else begin
              wr_state_q <= WR_RESP;
            end
          end
        end
        WR_TASK: begin
          if (post_answer_valid) wr_state_q <= WR_RESP;
        end
        WR_WIN: begin
          if (win_wr_fire) wr_state_q <= WR_RESP;
        end
        WR_CPL_POST: begin
          if (cpl_fire) wr_state_q <= cpl_mbx_fw_result_valid ? WR_RESP : WR_CPL_WAIT;
        end
        // A controller reset drops a completion still owed, so the post is answered OKAY.
        WR_CPL_WAIT: begin
          if (cpl_mbx_fw_result_valid || ctrl_all_clear) wr_state_q <= WR_RESP;
        end
        WR_QCFG: begin
          if (qcfg_fire) wr_state_q <= WR_SETTLE;
        end
        WR_SETTLE: begin
          if (settle_q == 3'(QCFG_SETTLE_CYCLES - 1)) wr_state_q <= WR_RESP;
        end
        default: begin
          if (b_fire) wr_state_q <= WR_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (wr_state_q == WR_SETTLE) begin
      settle_q <= settle_q + 1'b1;
    end else if (settle_q != '0) begin
      settle_q <= '0;
    end
  end

  assign cpl_result_ok = cpl_mbx_fw_result_valid && !cpl_mbx_fw_refused
      && ((wr_state_q == WR_CPL_WAIT) || cpl_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bresp_q <= AXI_RESP_OKAY;
    end else begin
      if (wr_exec) begin
        bresp_q <= wr_refused ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end else if (cpl_mbx_fw_result_valid && ((wr_state_q == WR_CPL_WAIT) || cpl_fire)) begin
        bresp_q <= cpl_mbx_fw_refused ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end else if ((wr_state_q == WR_TASK) && post_answer_valid) begin
        bresp_q <= post_refused ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end
    end
  end

  assign mbx_fw_bvalid = (wr_state_q == WR_RESP);
  assign mbx_fw_bresp  = bresp_q;

  // SETTINGS
  // These keep their values through a controller reset.
  logic         [               1:0] irq_enable_q;
  logic         [              31:0] cpl_dw0_q;
  qid_t                              q_qid_q;
  logic         [             31:12] q_base_lo_q;
  logic         [              31:0] q_base_hi_q;
  qptr_t                             q_size_q;
  sq_prio_e                          q_prio_q;
  logic                              q_ien_q;
  qid_t                              q_cqid_q;
  group_t                            q_group_q;
  vec_t                              q_vector_q;
  arb_cfg_t                          arb_cfg_q;
  group_t                            grp_sel_q;
  logic         [      NS_SEL_W-1:0] ns_sel_q;
  ns_entry_t    [NUM_NAMESPACES-1:0] ns_table_q;
  vec_t                              vec_sel_q;
  logic         [              31:0] tick_q;
  logic         [               5:0] wr_limit_q;
  logic         [               5:0] ftl_limit_q;
  logic         [               5:0] fw_limit_q;
  cmd_tag_t                          win_tag_q;
  slot_t                             row_slot_q;
  row_t                              row_row_q;
  xfer_len_t                         task_xfer_q;
  xfer_len_t                         task_offset_q;
  chunk_bytes_t                      task_len_q;
  logic         [NUM_NAMESPACES-1:0] ns_sel_hit;

  always_comb begin
    for (int n = 0; n < NUM_NAMESPACES; n++) begin
      ns_sel_hit[n] = (ns_sel_q == NS_SEL_W'(n));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q  <= '0;
      cpl_dw0_q     <= '0;
      q_qid_q       <= '0;
      q_base_lo_q   <= '0;
      q_base_hi_q   <= '0;
      q_size_q      <= '0;
      q_prio_q      <= PRIO_URGENT;
      q_ien_q       <= 1'b0;
      q_cqid_q      <= '0;
      q_group_q     <= '0;
      q_vector_q    <= '0;
      arb_cfg_q     <= '0;
      grp_sel_q     <= '0;
      ns_sel_q      <= '0;
      vec_sel_q     <= '0;
      tick_q        <= TICK_RESET;
      wr_limit_q    <= SLOT_LIMIT_RESET;
      ftl_limit_q   <= SLOT_LIMIT_RESET;
      fw_limit_q    <= '0;
      win_tag_q     <= '0;
      row_slot_q    <= '0;
      row_row_q     <= '0;
      task_xfer_q   <= '0;
      task_offset_q <= '0;
      task_len_q    <= '0;
    end else begin
      if (wr_exec) begin
        case (wr_reg)
          IRQ_ENABLE: irq_enable_q <= w_data_q[1:0];
          CPL_DW0: cpl_dw0_q <= w_data_q;
          Q_QID: q_qid_q <= w_data_q[QID_W-1:0];
          Q_BASE_LO: q_base_lo_q <= w_data_q[31:12];
          Q_BASE_HI: q_base_hi_q <= w_data_q;
          Q_SIZE: q_size_q <= w_data_q[QPTR_W-1:0];
          Q_ATTR: begin
            q_prio_q   <= sq_prio_e'(w_data_q[1:0]);
            q_ien_q    <= w_data_q[2];
            q_cqid_q   <= w_data_q[15:8];
            q_group_q  <= w_data_q[16+:GROUP_W];
            q_vector_q <= w_data_q[31:24];
          end
          ARB_CFG: begin
            arb_cfg_q.hpw   <= w_data_q[7:0];
            arb_cfg_q.mpw   <= w_data_q[15:8];
            arb_cfg_q.lpw   <= w_data_q[23:16];
            arb_cfg_q.burst <= w_data_q[26:24];
          end
          GRP_SEL: grp_sel_q <= w_data_q[GROUP_W-1:0];
          NS_SEL: ns_sel_q <= w_data_q[NS_SEL_W-1:0];
          VEC_SEL: vec_sel_q <= w_data_q[VEC_W-1:0];
          INTR_TICK: tick_q <= w_data_q;
          SLOT_LIMITS: begin
            wr_limit_q  <= (w_data_q[5:0] < WR_LIMIT_MIN) ? WR_LIMIT_MIN : w_data_q[5:0];
            ftl_limit_q <= w_data_q[13:8];
          end
          FW_SLOT_LIMIT: fw_limit_q <= w_data_q[5:0];
          WIN_TAG: win_tag_q <= w_data_q[CMD_TAG_W-1:0];
          SLOT_ROW: begin
            row_slot_q <= w_data_q[SLOT_W-1:0];
            row_row_q  <= w_data_q[8+:ROW_W];
          end
          TASK_XFER: task_xfer_q <= w_data_q[XFER_W-1:0];
          TASK_OFFSET: task_offset_q <= w_data_q[XFER_W-1:0];
          TASK_LEN: task_len_q <= w_data_q[CHUNK_BYTES_W-1:0];
          default: ;
        endcase
      end
    end
  end

  // NAMESPACE TABLE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ns_table_q <= '0;
    end else begin
      for (int n = 0; n < NUM_NAMESPACES; n++) begin
        if (wr_exec && ns_sel_hit[n] && (wr_reg == NS_SIZE_LO)) begin
          ns_table_q[n].size_lba[31:0] <= w_data_q;
        end
        if (wr_exec && ns_sel_hit[n] && (wr_reg == NS_SIZE_HI)) begin
          ns_table_q[n].size_lba[47:32] <= w_data_q[15:0];
        end
        if (wr_exec && ns_sel_hit[n] && (wr_reg == NS_ATTR)) begin
          ns_table_q[n].active <= w_data_q[0];
          ns_table_q[n].lba_4k <= w_data_q[1];
        end
      end
    end
  end

  assign mbx_parse_ns = ns_table_q;
  assign mbx_arb_cfg = arb_cfg_q;
  assign mbx_arb_stat_qid = q_qid_q;
  assign mbx_intr_tick = tick_q;
  assign mbx_buf_wr_limit = wr_limit_q[SLOT_W:0];
  assign mbx_buf_ftl_limit = ftl_limit_q[SLOT_W:0];
  assign mbx_buf_fw_limit = fw_limit_q[SLOT_W:0];

  // COMMAND PULSES
  logic       reg_cfg_valid_q;
  group_cfg_t reg_cfg_q;
  logic       vec_cfg_valid_q;
  vec_cfg_t   vec_cfg_q;
  logic       reset_ack_q;
  logic       shutdown_ack_q;
  logic       grp_write;

  assign grp_write = wr_exec && (wr_reg >= GRP_T_PEAK) && (wr_reg <= GRP_TAU_BYTE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_cfg_valid_q <= 1'b0;
      vec_cfg_valid_q <= 1'b0;
      reset_ack_q     <= 1'b0;
      shutdown_ack_q  <= 1'b0;
    end else begin
      reg_cfg_valid_q <= grp_write;
      vec_cfg_valid_q <= wr_exec && (wr_reg == VEC_COAL);
      reset_ack_q     <= wr_exec && (wr_reg == CTRL_ACK) && w_data_q[0];
      shutdown_ack_q  <= wr_exec && (wr_reg == CTRL_ACK) && w_data_q[1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_cfg_q <= '0;
      vec_cfg_q <= '0;
    end else begin
      if (grp_write) begin
        reg_cfg_q.group <= grp_sel_q;
        reg_cfg_q.param <= group_param_e'(3'(wr_reg - GRP_T_PEAK));
        reg_cfg_q.value <= w_data_q;
      end
      if (wr_exec && (wr_reg == VEC_COAL)) begin
        vec_cfg_q.vector     <= vec_sel_q;
        vec_cfg_q.threshold  <= w_data_q[7:0];
        vec_cfg_q.time_ticks <= w_data_q[15:8];
      end
    end
  end

  assign mbx_reg_cfg_valid = reg_cfg_valid_q;
  assign mbx_reg_cfg = reg_cfg_q;
  assign mbx_intr_vec_cfg_valid = vec_cfg_valid_q;
  assign mbx_intr_vec_cfg = vec_cfg_q;
  assign mbx_ctrl_reset_ack = reset_ack_q;
  assign mbx_ctrl_shutdown_ack = shutdown_ack_q;

  // QUEUE COMMANDS AND COMPLETION POSTS
  assign mbx_ctrl_qcfg_valid = (wr_state_q == WR_QCFG);
  assign mbx_ctrl_qcfg.op = queue_op_e'(w_data_q[1:0]);
  assign mbx_ctrl_qcfg.is_cq = w_data_q[8];
  assign mbx_ctrl_qcfg.qid = q_qid_q;
  assign mbx_ctrl_qcfg.base_page = {q_base_hi_q, q_base_lo_q};
  assign mbx_ctrl_qcfg.size = q_size_q;
  assign mbx_ctrl_qcfg.prio = q_prio_q;
  assign mbx_ctrl_qcfg.cqid = q_cqid_q;
  assign mbx_ctrl_qcfg.group = q_group_q;
  assign mbx_ctrl_qcfg.vector = q_vector_q;
  assign mbx_ctrl_qcfg.ien = q_ien_q;

  assign mbx_cpl_fw_valid = (wr_state_q == WR_CPL_POST);
  assign mbx_cpl_fw.tag = w_data_q[CMD_TAG_W-1:0];
  assign mbx_cpl_fw.status = w_data_q[30:16];
  assign mbx_cpl_fw.dw0 = cpl_dw0_q;

  // READ CHANNEL
  rd_state_e           rd_state_q;
  logic                ar_fire;
  logic      [REG_W:0] rd_reg;
  logic                rd_win;
  logic                rd_slot_data;
  logic      [    3:0] rd_dword_q;
  logic      [    1:0] rresp_q;
  logic                win_rd_fire;
  logic                rd_owner_s1_q;
  logic                rd_owner_s2_q;
  logic      [   31:0] rd_data_q;
  logic      [   31:0] reg_read_data;
  logic                win_valid_q;
  logic      [    3:0] win_dword_q;
  logic                fwd_pop;
  logic                evt_pop;

  assign ar_fire = fw_mbx_arvalid && mbx_fw_arready;
  assign mbx_fw_arready = (rd_state_q == RD_IDLE);
  assign rd_reg = in_map(
      fw_mbx_ar.addr[AXIL_ADDR_W-1:REG_W+2]
  ) ? {1'b0, fw_mbx_ar.addr[REG_W+1:2]} : REG_NONE;
  assign rd_win = (rd_reg[REG_W:4] == WIN_DATA[REG_W:4]);
  assign rd_slot_data = (rd_reg[REG_W:4] == SLOT_DATA[REG_W:4]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_state_q <= RD_IDLE;
    end else begin
      case (rd_state_q)
        RD_IDLE: begin
          if (ar_fire) begin
            if (rd_win) begin
              rd_state_q <= RD_WIN_WAIT;
            end else if (rd_reg == Q_INFLIGHT) begin
              rd_state_q <= RD_STAT;
            end else if (rd_reg == SLOT_ALLOC) begin
              rd_state_q <= RD_ALLOC;
            end else if (rd_slot_data && slot_window_ok) begin
              rd_state_q <= RD_SLOT_REQ;
            end else begin
              rd_state_q <= RD_RESP;
            end
          end
        end
        RD_STAT:  rd_state_q <= RD_RESP;
        RD_ALLOC: rd_state_q <= RD_RESP;
        RD_WIN_WAIT: begin
          if (parse_mbx_win_valid && rd_owner_s2_q) rd_state_q <= RD_RESP;
        end
        RD_SLOT_REQ: begin
          if (win_rd_fire) rd_state_q <= RD_SLOT_DATA;
        end
        RD_SLOT_DATA: begin
          if (buf_mbx_win_rdata_valid) rd_state_q <= RD_RESP;
        end
        default: begin
          if (fw_mbx_rready) rd_state_q <= RD_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_data_q <= '0;
    end else begin
      if (ar_fire) begin
        rd_data_q <= reg_read_data;
      end else if (rd_state_q == RD_STAT) begin
        rd_data_q <= 32'(arb_mbx_stat_inflight);
      end else if (rd_state_q == RD_ALLOC) begin
        rd_data_q <= buf_mbx_fw_alloc_ready ? {1'b1, 26'd0, buf_mbx_fw_alloc_slot} : '0;
      end else if ((rd_state_q == RD_WIN_WAIT) && parse_mbx_win_valid && rd_owner_s2_q) begin
        rd_data_q <= parse_mbx_win_data;
      end else if ((rd_state_q == RD_SLOT_DATA) && buf_mbx_win_rdata_valid) begin
        rd_data_q <= buf_mbx_win_rdata[32*rd_dword_q+:32];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rresp_q    <= AXI_RESP_OKAY;
      rd_dword_q <= '0;
    end else if (ar_fire) begin
      rresp_q    <= (rd_slot_data && !slot_window_ok) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      rd_dword_q <= rd_reg[3:0];
    end
  end

  assign mbx_fw_rvalid = (rd_state_q == RD_RESP);
  assign mbx_fw_r.data = rd_data_q;
  assign mbx_fw_r.resp = rresp_q;

  // SQE WINDOW
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid_q <= 1'b0;
    end else begin
      win_valid_q <= ar_fire && rd_win;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_dword_q <= '0;
    end else begin
      if (ar_fire && rd_win) win_dword_q <= rd_reg[3:0];
    end
  end

  // The task engine uses the port in cycles a WIN_DATA read leaves free. Answers come back two
  // cycles after their request and each side follows its own.
  logic           task_sqe_valid;
  logic     [3:0] task_sqe_dword;
  cmd_tag_t       task_sqe_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_owner_s1_q <= 1'b0;
      rd_owner_s2_q <= 1'b0;
    end else begin
      rd_owner_s1_q <= win_valid_q;
      rd_owner_s2_q <= rd_owner_s1_q;
    end
  end

  assign mbx_parse_win_valid = win_valid_q || task_sqe_valid;
  assign mbx_parse_win_tag   = win_valid_q ? win_tag_q : task_sqe_tag;
  assign mbx_parse_win_dword = win_valid_q ? win_dword_q : task_sqe_dword;

  // SLOT WINDOW
  // One media access per firmware access. A waiting write goes ahead of a waiting read.
  logic win_wr_wait;
  logic win_rd_wait;

  assign slot_window_ok = slot_held[row_slot_q] && !slot_in_task[row_slot_q];
  assign win_wr_wait = (wr_state_q == WR_WIN);
  assign win_rd_wait = (rd_state_q == RD_SLOT_REQ);
  assign mbx_buf_win_req_valid = win_wr_wait || win_rd_wait;
  assign win_wr_fire = win_wr_wait && buf_mbx_win_req_ready;
  assign win_rd_fire = !win_wr_wait && win_rd_wait && buf_mbx_win_req_ready;

  always_comb begin
    mbx_buf_win_req.write    = win_wr_wait;
    mbx_buf_win_req.slot     = row_slot_q;
    mbx_buf_win_req.row      = row_row_q;
    mbx_buf_win_req.dword_en = win_wr_wait ? lane_mask_t'(1) << aw_addr_q[5:2] : '0;
    mbx_buf_win_req.data     = {BUF_LANES{w_data_q}};
  end

  // FIRMWARE SLOTS AND DATA TASKS
  okn_fw_task #(
      .NUM_QUEUES  (NUM_QUEUES),
      .NUM_CMD_TAGS(NUM_CMD_TAGS),
      .NUM_SLOTS   (NUM_SLOTS)
  ) u_fw_task (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctrl_all_quiesce      (ctrl_all_quiesce),
      .ctrl_all_clear        (ctrl_all_clear),
      .reg_task_xfer         (task_xfer_q),
      .reg_task_offset       (task_offset_q),
      .reg_task_len          (task_len_q),
      .post_valid            (wr_exec && (wr_reg == TASK_POST)),
      .post_tag              (w_data_q[CMD_TAG_W-1:0]),
      .post_slot             (w_data_q[16+:SLOT_W]),
      .post_to_host          (w_data_q[24]),
      .post_answer_valid     (post_answer_valid),
      .post_refused          (post_refused),
      .alloc_valid           (rd_state_q == RD_ALLOC),
      .mbx_buf_fw_alloc_valid(mbx_buf_fw_alloc_valid),
      .buf_mbx_fw_alloc_ready(buf_mbx_fw_alloc_ready),
      .buf_mbx_fw_alloc_slot (buf_mbx_fw_alloc_slot),
      .free_valid            (wr_exec && (wr_reg == SLOT_FREE)),
      .free_slot             (w_data_q[SLOT_W-1:0]),
      .free_allowed          (free_allowed),
      .mbx_buf_fw_free_valid (mbx_buf_fw_free_valid),
      .mbx_buf_fw_free       (mbx_buf_fw_free),
      .slot_held             (slot_held),
      .slot_in_task          (slot_in_task),
      .task_busy_count       (task_busy_count),
      .cpl_check_valid       (wr_exec && (wr_reg == CPL_POST)),
      .cpl_check_tag         (w_data_q[CMD_TAG_W-1:0]),
      .cpl_tag_in_task       (cpl_tag_in_task),
      .sqe_port_free         (!win_valid_q),
      .sqe_req_valid         (task_sqe_valid),
      .sqe_req_dword         (task_sqe_dword),
      .sqe_req_tag           (task_sqe_tag),
      .sqe_rsp_valid         (parse_mbx_win_valid),
      .sqe_rsp_data          (parse_mbx_win_data),
      .ctrl_all_qcfg_valid   (ctrl_all_qcfg_valid),
      .ctrl_all_qcfg         (ctrl_all_qcfg),
      .parse_cpl_ctx_valid   (parse_cpl_ctx_valid),
      .parse_cpl_ctx         (parse_cpl_ctx),
      .mbx_all_task_valid    (mbx_all_task_valid),
      .all_mbx_task_ready    (all_mbx_task_ready),
      .mbx_all_task          (mbx_all_task),
      .dm_mbx_task_done_valid(dm_mbx_task_done_valid),
      .dm_mbx_task_done      (dm_mbx_task_done),
      .dm_mbx_aw_valid       (dm_mbx_aw_valid),
      .dm_mbx_aw_tag         (dm_mbx_aw_tag),
      .wr_mbx_data_rsp_valid (wr_mbx_data_rsp_valid),
      .wr_mbx_data_rsp       (wr_mbx_data_rsp),
      .task_event_valid      (task_event_valid),
      .task_event_ready      (task_event_ready),
      .task_event            (task_event)
  );

  // FORWARDED TAGS
  // Parse keeps its own queue of every forwarded tag, so a few entries here are enough.
  logic                     fwd_valid;
  cmd_tag_t                 fwd_tag;
  logic     [FWD_CNT_W-1:0] fwd_count;
  logic     [  CMD_TAG_W:0] held_q;
  logic                     held_dec;

  okn_fifo #(
      .WIDTH(CMD_TAG_W),
      .DEPTH(FWD_FIFO_DEPTH)
  ) u_fwd_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ctrl_all_clear),
      .push_valid(parse_mbx_fwd_valid),
      .push_ready(mbx_parse_fwd_ready),
      .push_data (parse_mbx_fwd),
      .pop_valid (fwd_valid),
      .pop_ready (fwd_pop),
      .pop_data  (fwd_tag),
      .count     (fwd_count)
  );

  assign fwd_pop  = ar_fire && (rd_reg == FWD_POP);
  assign held_dec = cpl_result_ok && (held_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      if (ctrl_all_clear) begin
        held_q <= '0;
      end else if ((fwd_pop && fwd_valid) != held_dec) begin
        held_q <= held_dec ? held_q - 1'b1 : held_q + 1'b1;
      end
    end
  end

  assign mbx_ctrl_fw_held = held_q;

  // EVENTS
  logic                      evt_valid;
  fw_event_t                 evt_head;
  logic      [EVT_CNT_W-1:0] evt_count;

  okn_event_fifo #(
      .NUM_SOURCES(4),
      .DEPTH      (EVT_FIFO_DEPTH)
  ) u_event_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .clear(ctrl_all_clear),
      .src_valid({
        task_event_valid, cpl_mbx_event_valid, ctrl_mbx_event_valid, arb_mbx_event_valid
      }),
      .src_ready({
        task_event_ready, mbx_cpl_event_ready, mbx_ctrl_event_ready, mbx_arb_event_ready
      }),
      .src_event({task_event, cpl_mbx_event, ctrl_mbx_event, arb_mbx_event}),
      .pop_valid(evt_valid),
      .pop_ready(evt_pop),
      .pop_data(evt_head),
      .count(evt_count)
  );

  assign evt_pop = ar_fire && (rd_reg == EVT_POP);

  // Namespace fields of the selected entry, zero when NS_SEL names no entry.
  logic [31:0] ns_read_size_lo;
  logic [15:0] ns_read_size_hi;
  logic [31:0] ns_read_attr;

  always_comb begin
    ns_read_size_lo = '0;
    ns_read_size_hi = '0;
    ns_read_attr    = '0;
    for (int n = 0; n < NUM_NAMESPACES; n++) begin
      if (ns_sel_hit[n]) begin
        ns_read_size_lo = ns_table_q[n].size_lba[31:0];
        ns_read_size_hi = ns_table_q[n].size_lba[47:32];
        ns_read_attr    = {30'd0, ns_table_q[n].lba_4k, ns_table_q[n].active};
      end
    end
  end

  // READ DATA
  always_comb begin
    case (rd_reg)
      MBX_VERSION: reg_read_data = VERSION_VALUE;
      IRQ_STATUS: reg_read_data = {30'd0, evt_valid, fwd_valid};
      IRQ_ENABLE: reg_read_data = {30'd0, irq_enable_q};
      FWD_POP: reg_read_data = {fwd_valid, 21'd0, fwd_valid ? fwd_tag : '0};
      FWD_COUNT: reg_read_data = 32'(fwd_count);
      FW_HELD: reg_read_data = 32'(held_q);
      EVT_POP: reg_read_data = {evt_valid, 3'd0, evt_valid ? evt_head : '0};
      EVT_COUNT: reg_read_data = 32'(evt_count);
      CPL_DW0: reg_read_data = cpl_dw0_q;
      Q_QID: reg_read_data = 32'(q_qid_q);
      Q_BASE_LO: reg_read_data = {q_base_lo_q, 12'd0};
      Q_BASE_HI: reg_read_data = q_base_hi_q;
      Q_SIZE: reg_read_data = 32'(q_size_q);
      Q_ATTR: begin
        reg_read_data = {q_vector_q, 2'd0, q_group_q, q_cqid_q, 5'd0, q_ien_q, q_prio_q};
      end
      ARB_CFG: begin
        reg_read_data = {5'd0, arb_cfg_q.burst, arb_cfg_q.lpw, arb_cfg_q.mpw, arb_cfg_q.hpw};
      end
      GRP_SEL: reg_read_data = 32'(grp_sel_q);
      NS_SEL: reg_read_data = 32'(ns_sel_q);
      NS_SIZE_LO: reg_read_data = ns_read_size_lo;
      NS_SIZE_HI: reg_read_data = 32'(ns_read_size_hi);
      NS_ATTR: reg_read_data = ns_read_attr;
      VEC_SEL: reg_read_data = 32'(vec_sel_q);
      INTR_TICK: reg_read_data = tick_q;
      SLOT_LIMITS: reg_read_data = {18'd0, ftl_limit_q, 2'd0, wr_limit_q};
      FW_SLOT_LIMIT: reg_read_data = 32'(fw_limit_q);
      WIN_TAG: reg_read_data = 32'(win_tag_q);
      SLOT_HELD: reg_read_data = 32'(slot_held);
      SLOT_ROW: reg_read_data = {18'd0, row_row_q, 3'd0, row_slot_q};
      TASK_XFER: reg_read_data = 32'(task_xfer_q);
      TASK_OFFSET: reg_read_data = 32'(task_offset_q);
      TASK_LEN: reg_read_data = 32'(task_len_q);
      TASK_BUSY: reg_read_data = 32'(task_busy_count);
      default: reg_read_data = '0;
    endcase
  end

  // FIRMWARE INTERRUPT
  logic irq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |({evt_valid, fwd_valid} & irq_enable_q);
    end
  end

  assign mbx_fw_irq = irq_q;

endmodule
