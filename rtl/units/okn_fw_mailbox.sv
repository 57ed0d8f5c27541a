// Firmware mailbox slave: forwarded tags, completions, events, configuration and firmware data.
module okn_fw_mailbox
  import okn_pkg::*;
  import okn_mbx_pkg::*;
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
    input  logic                            ctrl_mbx_qcfg_refused,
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
    output logic        mbx_prp_task_valid,
    input  logic        prp_mbx_task_ready,
    output fw_task_t    mbx_prp_task,
    input  logic        prp_mbx_window_valid,
    input  cmd_tag_t    prp_mbx_window_tag,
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

  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam int unsigned FWD_FIFO_DEPTH = 8;
  localparam int unsigned EVT_FIFO_DEPTH = 32;
  localparam int unsigned FWD_CNT_W = $clog2(FWD_FIFO_DEPTH + 1);
  localparam int unsigned EVT_CNT_W = $clog2(EVT_FIFO_DEPTH + 3);

  // MAILBOX NETS
  logic                         wr_exec;
  mbx_reg_t                     wr_reg;
  logic         [         31:0] wr_data;
  logic         [          3:0] wr_dword;
  logic                         wr_slot_wait;
  logic                         win_wr_fire;
  logic                         win_rd_fire;
  logic                         slot_window_ok;
  logic                         cpl_tag_in_task;
  logic                         cpl_result_ok;
  logic                         free_allowed;
  logic                         post_answer_valid;
  logic                         post_refused;
  logic                         rd_accept;
  mbx_reg_t                     rd_reg;
  logic         [         31:0] reg_read_data;
  logic         [         31:0] cfg_read_data;
  logic                         rd_alloc;
  logic                         rd_slot_wait;
  logic                         sqe_port_free;
  logic         [          1:0] irq_enable;
  cmd_tag_t                     win_tag_next;
  slot_t                        row_slot;
  row_t                         row_row;
  xfer_len_t                    task_xfer;
  xfer_len_t                    task_offset;
  chunk_bytes_t                 task_len;
  logic         [NUM_SLOTS-1:0] slot_held;
  logic         [NUM_SLOTS-1:0] slot_in_task;
  logic         [          3:0] task_busy_count;
  logic                         task_sqe_valid;
  logic         [          3:0] task_sqe_dword;
  cmd_tag_t                     task_sqe_tag_next;
  logic                         task_event_valid;
  logic                         task_event_ready;
  fw_event_t                    task_event;

  // WRITE CHANNEL
  logic                         admin_sq_load;

  assign admin_sq_load = ctrl_all_qcfg_valid && !ctrl_all_qcfg.is_cq && (ctrl_all_qcfg.qid == '0)
      && (ctrl_all_qcfg.op == QOP_CREATE);

  okn_mbx_write u_write (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctrl_all_quiesce       (ctrl_all_quiesce),
      .ctrl_all_clear         (ctrl_all_clear),
      .admin_sq_load          (admin_sq_load),
      .fw_mbx_awvalid         (fw_mbx_awvalid),
      .mbx_fw_awready         (mbx_fw_awready),
      .fw_mbx_aw              (fw_mbx_aw),
      .fw_mbx_wvalid          (fw_mbx_wvalid),
      .mbx_fw_wready          (mbx_fw_wready),
      .fw_mbx_w               (fw_mbx_w),
      .mbx_fw_bvalid          (mbx_fw_bvalid),
      .fw_mbx_bready          (fw_mbx_bready),
      .mbx_fw_bresp           (mbx_fw_bresp),
      .wr_exec                (wr_exec),
      .wr_reg                 (wr_reg),
      .wr_data                (wr_data),
      .wr_dword               (wr_dword),
      .wr_slot_wait           (wr_slot_wait),
      .win_wr_fire            (win_wr_fire),
      .slot_window_ok         (slot_window_ok),
      .cpl_tag_in_task        (cpl_tag_in_task),
      .free_allowed           (free_allowed),
      .post_answer_valid      (post_answer_valid),
      .post_refused           (post_refused),
      .mbx_cpl_fw_valid       (mbx_cpl_fw_valid),
      .cpl_mbx_fw_ready       (cpl_mbx_fw_ready),
      .cpl_mbx_fw_result_valid(cpl_mbx_fw_result_valid),
      .cpl_mbx_fw_refused     (cpl_mbx_fw_refused),
      .cpl_result_ok          (cpl_result_ok),
      .mbx_ctrl_qcfg_valid    (mbx_ctrl_qcfg_valid),
      .ctrl_mbx_qcfg_ready    (ctrl_mbx_qcfg_ready),
      .ctrl_mbx_qcfg_refused  (ctrl_mbx_qcfg_refused)
  );

  // SETTINGS AND CONFIGURATION
  okn_mbx_config #(
      .NUM_NAMESPACES(NUM_NAMESPACES)
  ) u_config (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .wr_exec               (wr_exec),
      .wr_reg                (wr_reg),
      .wr_data               (wr_data),
      .rd_reg                (rd_reg),
      .cfg_read_data         (cfg_read_data),
      .irq_enable            (irq_enable),
      .win_tag_next          (win_tag_next),
      .row_slot              (row_slot),
      .row_row               (row_row),
      .task_xfer             (task_xfer),
      .task_offset           (task_offset),
      .task_len              (task_len),
      .mbx_ctrl_qcfg         (mbx_ctrl_qcfg),
      .mbx_cpl_fw            (mbx_cpl_fw),
      .mbx_arb_cfg           (mbx_arb_cfg),
      .mbx_arb_stat_qid      (mbx_arb_stat_qid),
      .mbx_reg_cfg_valid     (mbx_reg_cfg_valid),
      .mbx_reg_cfg           (mbx_reg_cfg),
      .mbx_parse_ns          (mbx_parse_ns),
      .mbx_intr_vec_cfg_valid(mbx_intr_vec_cfg_valid),
      .mbx_intr_vec_cfg      (mbx_intr_vec_cfg),
      .mbx_intr_tick         (mbx_intr_tick),
      .mbx_buf_wr_limit      (mbx_buf_wr_limit),
      .mbx_buf_ftl_limit     (mbx_buf_ftl_limit),
      .mbx_buf_fw_limit      (mbx_buf_fw_limit),
      .mbx_ctrl_reset_ack    (mbx_ctrl_reset_ack),
      .mbx_ctrl_shutdown_ack (mbx_ctrl_shutdown_ack)
  );

  // READ CHANNEL AND SQE WINDOW
  okn_mbx_read u_read (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctrl_all_clear         (ctrl_all_clear),
      .fw_mbx_arvalid         (fw_mbx_arvalid),
      .mbx_fw_arready         (mbx_fw_arready),
      .fw_mbx_ar              (fw_mbx_ar),
      .mbx_fw_rvalid          (mbx_fw_rvalid),
      .fw_mbx_rready          (fw_mbx_rready),
      .mbx_fw_r               (mbx_fw_r),
      .rd_accept              (rd_accept),
      .rd_reg                 (rd_reg),
      .reg_read_data          (reg_read_data),
      .rd_alloc               (rd_alloc),
      .rd_slot_wait           (rd_slot_wait),
      .slot_window_ok         (slot_window_ok),
      .win_rd_fire            (win_rd_fire),
      .buf_mbx_win_rdata_valid(buf_mbx_win_rdata_valid),
      .buf_mbx_win_rdata      (buf_mbx_win_rdata),
      .arb_mbx_stat_inflight  (arb_mbx_stat_inflight),
      .buf_mbx_fw_alloc_ready (buf_mbx_fw_alloc_ready),
      .buf_mbx_fw_alloc_slot  (buf_mbx_fw_alloc_slot),
      .win_tag_next           (win_tag_next),
      .task_sqe_valid         (task_sqe_valid),
      .task_sqe_dword         (task_sqe_dword),
      .task_sqe_tag_next      (task_sqe_tag_next),
      .sqe_port_free          (sqe_port_free),
      .mbx_parse_win_valid    (mbx_parse_win_valid),
      .mbx_parse_win_tag      (mbx_parse_win_tag),
      .mbx_parse_win_dword    (mbx_parse_win_dword),
      .parse_mbx_win_valid    (parse_mbx_win_valid),
      .parse_mbx_win_data     (parse_mbx_win_data)
  );

  // SLOT WINDOW
  okn_mbx_slot_window #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_slot_window (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctrl_all_clear       (ctrl_all_clear),
      .row_slot             (row_slot),
      .row_row              (row_row),
      .slot_held            (slot_held),
      .slot_in_task         (slot_in_task),
      .slot_window_ok       (slot_window_ok),
      .wr_slot_wait         (wr_slot_wait),
      .wr_dword             (wr_dword),
      .wr_data              (wr_data),
      .rd_slot_wait         (rd_slot_wait),
      .win_wr_fire          (win_wr_fire),
      .win_rd_fire          (win_rd_fire),
      .mbx_buf_win_req_valid(mbx_buf_win_req_valid),
      .buf_mbx_win_req_ready(buf_mbx_win_req_ready),
      .mbx_buf_win_req      (mbx_buf_win_req)
  );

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
      .reg_task_xfer         (task_xfer),
      .reg_task_offset       (task_offset),
      .reg_task_len          (task_len),
      .post_valid            (wr_exec && (wr_reg == TASK_POST)),
      .post_tag              (wr_data[CMD_TAG_W-1:0]),
      .post_slot             (wr_data[16+:SLOT_W]),
      .post_to_host          (wr_data[24]),
      .post_answer_valid     (post_answer_valid),
      .post_refused          (post_refused),
      .alloc_valid           (rd_alloc),
      .mbx_buf_fw_alloc_valid(mbx_buf_fw_alloc_valid),
      .buf_mbx_fw_alloc_ready(buf_mbx_fw_alloc_ready),
      .buf_mbx_fw_alloc_slot (buf_mbx_fw_alloc_slot),
      .free_valid            (wr_exec && (wr_reg == SLOT_FREE)),
      .free_slot             (wr_data[SLOT_W-1:0]),
      .free_allowed          (free_allowed),
      .mbx_buf_fw_free_valid (mbx_buf_fw_free_valid),
      .mbx_buf_fw_free       (mbx_buf_fw_free),
      .slot_held             (slot_held),
      .slot_in_task          (slot_in_task),
      .task_busy_count       (task_busy_count),
      .cpl_check_valid       (wr_exec && (wr_reg == CPL_POST)),
      .cpl_check_tag         (wr_data[CMD_TAG_W-1:0]),
      .cpl_tag_in_task       (cpl_tag_in_task),
      .sqe_port_free         (sqe_port_free),
      .sqe_req_valid         (task_sqe_valid),
      .sqe_req_dword         (task_sqe_dword),
      .sqe_req_tag_next      (task_sqe_tag_next),
      .sqe_rsp_valid         (parse_mbx_win_valid),
      .sqe_rsp_data          (parse_mbx_win_data),
      .ctrl_all_qcfg_valid   (ctrl_all_qcfg_valid),
      .ctrl_all_qcfg         (ctrl_all_qcfg),
      .parse_cpl_ctx_valid   (parse_cpl_ctx_valid),
      .parse_cpl_ctx         (parse_cpl_ctx),
      .mbx_prp_task_valid    (mbx_prp_task_valid),
      .prp_mbx_task_ready    (prp_mbx_task_ready),
      .mbx_prp_task          (mbx_prp_task),
      .prp_mbx_window_valid  (prp_mbx_window_valid),
      .prp_mbx_window_tag    (prp_mbx_window_tag),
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
  logic                     fwd_pop;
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

  assign fwd_pop  = rd_accept && (rd_reg == FWD_POP);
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
  logic                      evt_pop;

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

  assign evt_pop = rd_accept && (rd_reg == EVT_POP);

  // READ DATA
  always_comb begin
    case (rd_reg)
      MBX_VERSION: reg_read_data = VERSION_VALUE;
      IRQ_STATUS: reg_read_data = {30'd0, evt_valid, fwd_valid};
      FWD_POP: reg_read_data = {fwd_valid, 21'd0, fwd_valid ? fwd_tag : '0};
      FWD_COUNT: reg_read_data = 32'(fwd_count);
      FW_HELD: reg_read_data = 32'(held_q);
      EVT_POP: reg_read_data = {evt_valid, 3'd0, evt_valid ? evt_head : '0};
      EVT_COUNT: reg_read_data = 32'(evt_count);
      SLOT_HELD: reg_read_data = 32'(slot_held);
      TASK_BUSY: reg_read_data = 32'(task_busy_count);
      default: reg_read_data = cfg_read_data;
    endcase
  end

  // FIRMWARE INTERRUPT
  logic irq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |({evt_valid, fwd_valid} & irq_enable);
    end
  end

  assign mbx_fw_irq = irq_q;

endmodule
