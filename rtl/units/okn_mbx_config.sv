// Firmware mailbox settings, namespace table and configuration pulses.
module okn_mbx_config
  import okn_pkg::*;
  import okn_mbx_pkg::*;
#(
    parameter int unsigned NUM_NAMESPACES = 16
) (
    input logic clk,
    input logic rst_n,

    // DECODED ACCESSES
    input  logic            wr_exec,
    input  mbx_reg_t        wr_reg,
    input  logic     [31:0] wr_data,
    input  mbx_reg_t        rd_reg,
    output logic     [31:0] cfg_read_data, // zero for registers kept elsewhere

    // SETTINGS SEEN BY THE OTHER MAILBOX MODULES
    output logic         [1:0] irq_enable,
    output cmd_tag_t           win_tag_next,
    output slot_t              row_slot,
    output row_t               row_row,
    output xfer_len_t          task_xfer,
    output xfer_len_t          task_offset,
    output chunk_bytes_t       task_len,

    // CONFIGURATION
    output queue_cfg_t                      mbx_ctrl_qcfg,
    output fw_cpl_t                         mbx_cpl_fw,
    output arb_cfg_t                        mbx_arb_cfg,
    output qid_t                            mbx_arb_stat_qid,
    output logic                            mbx_reg_cfg_valid,
    output group_cfg_t                      mbx_reg_cfg,
    output ns_entry_t  [NUM_NAMESPACES-1:0] mbx_parse_ns,
    output logic                            mbx_intr_vec_cfg_valid,
    output vec_cfg_t                        mbx_intr_vec_cfg,
    output logic       [              31:0] mbx_intr_tick,
    output logic       [          SLOT_W:0] mbx_buf_wr_limit,
    output logic       [          SLOT_W:0] mbx_buf_ftl_limit,
    output logic       [          SLOT_W:0] mbx_buf_fw_limit,
    output logic                            mbx_ctrl_reset_ack,
    output logic                            mbx_ctrl_shutdown_ack
);

  // RESET VALUES AND FIELDS
  localparam logic [31:0] TICK_RESET = 32'd57500;
  localparam logic [5:0] SLOT_LIMIT_RESET = 6'd16;
  localparam logic [5:0] WR_LIMIT_MIN = 6'd2;
  // Firmware keeps a reserve from reset, because the FTL takes every grant it can before firmware
  // runs and an idle FTL never returns one.
  localparam logic [5:0] FW_LIMIT_RESET = 6'd4;
  localparam int unsigned NS_SEL_W = NS_IDX_W;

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
      fw_limit_q    <= FW_LIMIT_RESET;
      win_tag_q     <= '0;
      row_slot_q    <= '0;
      row_row_q     <= '0;
      task_xfer_q   <= '0;
      task_offset_q <= '0;
      task_len_q    <= '0;
    end else begin
      if (wr_exec) begin
        case (wr_reg)
          IRQ_ENABLE: irq_enable_q <= wr_data[1:0];
          CPL_DW0: cpl_dw0_q <= wr_data;
          Q_QID: q_qid_q <= wr_data[QID_W-1:0];
          Q_BASE_LO: q_base_lo_q <= wr_data[31:12];
          Q_BASE_HI: q_base_hi_q <= wr_data;
          Q_SIZE: q_size_q <= wr_data[QPTR_W-1:0];
          Q_ATTR: begin
            q_prio_q   <= sq_prio_e'(wr_data[1:0]);
            q_ien_q    <= wr_data[2];
            q_cqid_q   <= wr_data[15:8];
            q_group_q  <= wr_data[16+:GROUP_W];
            q_vector_q <= wr_data[31:24];
          end
          ARB_CFG: begin
            arb_cfg_q.hpw   <= wr_data[7:0];
            arb_cfg_q.mpw   <= wr_data[15:8];
            arb_cfg_q.lpw   <= wr_data[23:16];
            arb_cfg_q.burst <= wr_data[26:24];
          end
          GRP_SEL: grp_sel_q <= wr_data[GROUP_W-1:0];
          NS_SEL: ns_sel_q <= wr_data[NS_SEL_W-1:0];
          VEC_SEL: vec_sel_q <= wr_data[VEC_W-1:0];
          INTR_TICK: tick_q <= wr_data;
          SLOT_LIMITS: begin
            wr_limit_q  <= (wr_data[5:0] < WR_LIMIT_MIN) ? WR_LIMIT_MIN : wr_data[5:0];
            ftl_limit_q <= wr_data[13:8];
          end
          FW_SLOT_LIMIT: fw_limit_q <= wr_data[5:0];
          WIN_TAG: win_tag_q <= wr_data[CMD_TAG_W-1:0];
          SLOT_ROW: begin
            row_slot_q <= wr_data[SLOT_W-1:0];
            row_row_q  <= wr_data[8+:ROW_W];
          end
          TASK_XFER: task_xfer_q <= wr_data[XFER_W-1:0];
          TASK_OFFSET: task_offset_q <= wr_data[XFER_W-1:0];
          TASK_LEN: task_len_q <= wr_data[CHUNK_BYTES_W-1:0];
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
          ns_table_q[n].size_lba[31:0] <= wr_data;
        end
        if (wr_exec && ns_sel_hit[n] && (wr_reg == NS_SIZE_HI)) begin
          ns_table_q[n].size_lba[47:32] <= wr_data[15:0];
        end
        if (wr_exec && ns_sel_hit[n] && (wr_reg == NS_ATTR)) begin
          ns_table_q[n].active <= wr_data[0];
          ns_table_q[n].lba_4k <= wr_data[1];
        end
      end
    end
  end

  assign irq_enable = irq_enable_q;
  assign win_tag_next = (wr_exec && (wr_reg == WIN_TAG)) ? wr_data[CMD_TAG_W-1:0] : win_tag_q;
  assign row_slot = row_slot_q;
  assign row_row = row_row_q;
  assign task_xfer = task_xfer_q;
  assign task_offset = task_offset_q;
  assign task_len = task_len_q;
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
      reset_ack_q     <= wr_exec && (wr_reg == CTRL_ACK) && wr_data[0];
      shutdown_ack_q  <= wr_exec && (wr_reg == CTRL_ACK) && wr_data[1];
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
        reg_cfg_q.value <= wr_data;
      end
      if (wr_exec && (wr_reg == VEC_COAL)) begin
        vec_cfg_q.vector     <= vec_sel_q;
        vec_cfg_q.threshold  <= wr_data[7:0];
        vec_cfg_q.time_ticks <= wr_data[15:8];
      end
    end
  end

  assign mbx_reg_cfg_valid = reg_cfg_valid_q;
  assign mbx_reg_cfg = reg_cfg_q;
  assign mbx_intr_vec_cfg_valid = vec_cfg_valid_q;
  assign mbx_intr_vec_cfg = vec_cfg_q;
  assign mbx_ctrl_reset_ack = reset_ack_q;
  assign mbx_ctrl_shutdown_ack = shutdown_ack_q;

  // QUEUE COMMAND AND COMPLETION POST FIELDS
  assign mbx_ctrl_qcfg.op = queue_op_e'(wr_data[1:0]);
  assign mbx_ctrl_qcfg.is_cq = wr_data[8];
  assign mbx_ctrl_qcfg.qid = q_qid_q;
  assign mbx_ctrl_qcfg.base_page = {q_base_hi_q, q_base_lo_q};
  assign mbx_ctrl_qcfg.size = q_size_q;
  assign mbx_ctrl_qcfg.prio = q_prio_q;
  assign mbx_ctrl_qcfg.cqid = q_cqid_q;
  assign mbx_ctrl_qcfg.group = q_group_q;
  assign mbx_ctrl_qcfg.vector = q_vector_q;
  assign mbx_ctrl_qcfg.ien = q_ien_q;

  assign mbx_cpl_fw.tag = wr_data[CMD_TAG_W-1:0];
  assign mbx_cpl_fw.status = wr_data[30:16];
  assign mbx_cpl_fw.dw0 = cpl_dw0_q;

  // SETTINGS READ
  // Namespace fields come from the selected entry and read zero when NS_SEL names no entry.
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

  always_comb begin
    case (rd_reg)
      IRQ_ENABLE: cfg_read_data = {30'd0, irq_enable_q};
      CPL_DW0: cfg_read_data = cpl_dw0_q;
      Q_QID: cfg_read_data = 32'(q_qid_q);
      Q_BASE_LO: cfg_read_data = {q_base_lo_q, 12'd0};
      Q_BASE_HI: cfg_read_data = q_base_hi_q;
      Q_SIZE: cfg_read_data = 32'(q_size_q);
      Q_ATTR: begin
        cfg_read_data = {q_vector_q, 2'd0, q_group_q, q_cqid_q, 5'd0, q_ien_q, q_prio_q};
      end
      ARB_CFG: begin
        cfg_read_data = {5'd0, arb_cfg_q.burst, arb_cfg_q.lpw, arb_cfg_q.mpw, arb_cfg_q.hpw};
      end
      GRP_SEL: cfg_read_data = 32'(grp_sel_q);
      NS_SEL: cfg_read_data = 32'(ns_sel_q);
      NS_SIZE_LO: cfg_read_data = ns_read_size_lo;
      NS_SIZE_HI: cfg_read_data = 32'(ns_read_size_hi);
      NS_ATTR: cfg_read_data = ns_read_attr;
      VEC_SEL: cfg_read_data = 32'(vec_sel_q);
      INTR_TICK: cfg_read_data = tick_q;
      SLOT_LIMITS: cfg_read_data = {18'd0, ftl_limit_q, 2'd0, wr_limit_q};
      FW_SLOT_LIMIT: cfg_read_data = 32'(fw_limit_q);
      WIN_TAG: cfg_read_data = 32'(win_tag_q);
      SLOT_ROW: cfg_read_data = {18'd0, row_row_q, 3'd0, row_slot_q};
      TASK_XFER: cfg_read_data = 32'(task_xfer_q);
      TASK_OFFSET: cfg_read_data = 32'(task_offset_q);
      TASK_LEN: cfg_read_data = 32'(task_len_q);
      default: cfg_read_data = '0;
    endcase
  end

endmodule
