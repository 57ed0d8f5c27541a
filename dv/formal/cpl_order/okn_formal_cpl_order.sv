// Completion unit and write port with abstract parse, data mover, FTL, firmware and host.
// Design outputs that no property reads stay open, and only the low bits of a chosen tag are used.
/* verilator lint_off UNUSEDSIGNAL */
// rst_n also gates the environment's valids, so nothing is offered while the design is in reset.
/* verilator lint_off SYNCASYNCNET */
module okn_formal_cpl_order
  import okn_pkg::*;
#(
    parameter int unsigned NUM_QUEUES    = 2,
    parameter int unsigned NUM_CMD_TAGS  = 8,
    parameter int unsigned RELEASE_LIMIT = 3,   // port B of a CQE to cpl_all_release
    parameter int unsigned ID_DEPTH      = 32,  // writes outstanding per AWID in the host model
    parameter int unsigned ORDER_DEPTH   = 4    // requests accepted and not yet on the port
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 choose_dispatch,
    input logic [CMD_TAG_W-1:0] choose_dispatch_tag,
    input logic [          1:0] choose_kind,
    input logic                 choose_two_writes,
    input logic [          1:0] choose_cq_size,
    input logic                 choose_cq_vector,
    input logic                 choose_cq_ien,
    input logic                 choose_dm_req,
    input logic [CMD_TAG_W-1:0] choose_dm_tag,
    input logic                 choose_dm_done,
    input logic [CMD_TAG_W-1:0] choose_dm_done_tag,
    input logic                 choose_dm_error,
    input logic                 choose_ftl,
    input logic [CMD_TAG_W-1:0] choose_ftl_tag,
    input logic                 choose_ftl_error,
    input logic                 choose_err,
    input logic [CMD_TAG_W-1:0] choose_err_tag,
    input logic                 choose_fw,
    input logic [CMD_TAG_W-1:0] choose_fw_tag,
    input logic                 choose_awready,
    input logic                 choose_wready,
    input logic                 choose_bvalid,
    input logic                 choose_bid,
    input logic [          1:0] choose_bresp,
    input logic [          1:0] choose_head_step,
    input logic                 choose_event_ready
);

  localparam int unsigned TAG_IDX_W = $clog2(NUM_CMD_TAGS);
  localparam int unsigned NUM_IDS = 2;
  localparam int unsigned ID_PTR_W = $clog2(ID_DEPTH);
  localparam int unsigned ID_CNT_W = ID_PTR_W + 1;
  localparam int unsigned SEQ_W = ID_PTR_W + 2;
  localparam int unsigned ORDER_PTR_W = $clog2(ORDER_DEPTH);
  localparam int unsigned ORDER_CNT_W = ORDER_PTR_W + 1;
  localparam int unsigned AGE_W = $clog2(RELEASE_LIMIT + 2);
  localparam int unsigned OWED_W = TAG_IDX_W + 1;
  localparam qid_t ADMIN_QID = qid_t'(0);
  localparam qid_t IO_QID = qid_t'(1);
  localparam int unsigned ADDR_CHECK_W = 16;  // CQ bases sit in pages 1 and 2, data writes from 8000h
  localparam logic [AXI_ADDR_W-1:0] DATA_REGION = AXI_ADDR_W'(1) << (ADDR_CHECK_W - 1);

  typedef logic [TAG_IDX_W-1:0] tag_idx_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [AGE_W-1:0] age_t;
  typedef logic [OWED_W-1:0] owed_t;

  typedef enum logic [1:0] {
    KIND_READ     = 2'd0,  // FTL completion and data-done
    KIND_NO_DATA  = 2'd1,  // FTL completion only
    KIND_ERROR    = 2'd2,  // direct error from parse
    KIND_FIRMWARE = 2'd3   // firmware completion on the admin CQ
  } kind_e;

  typedef enum logic {
    SRC_DATA = 1'b0,
    SRC_CQE  = 1'b1
  } source_e;

  typedef struct packed {
    source_e                 source;
    tag_idx_t                tag;
    awid_t                   awid;
    logic [ADDR_CHECK_W-1:0] addr;
    logic [AXI_LEN_W-1:0]    len;
  } accepted_t;

  typedef struct packed {
    source_e  source;
    tag_idx_t tag;
    seq_t     seq;
  } outstanding_t;

  // DESIGN SIGNALS
  logic                                           ctrl_all_qcfg_valid;
  queue_cfg_t                                     ctrl_all_qcfg;
  logic                                           parse_cpl_ctx_valid;
  cpl_dispatch_t                                  parse_cpl_ctx;
  qptr_t         [  NUM_QUEUES-1:0]               parse_cpl_sq_head;
  qptr_t         [  NUM_QUEUES-1:0]               arb_cpl_cq_head;
  qptr_t         [  NUM_QUEUES-1:0]               cpl_arb_cq_tail;
  logic                                           ftl_nvme_cpl_valid;
  logic                                           nvme_ftl_cpl_ready;
  ftl_cpl_t                                       ftl_nvme_cpl;
  logic                                           parse_cpl_err_valid;
  logic                                           cpl_parse_err_ready;
  tag_status_t                                    parse_cpl_err;
  logic                                           dm_cpl_done_valid;
  tag_status_t                                    dm_cpl_done;
  logic                                           cpl_dm_cancel_valid;
  cmd_tag_t                                       cpl_dm_cancel;
  logic                                           mbx_cpl_fw_valid;
  logic                                           cpl_mbx_fw_ready;
  fw_cpl_t                                        mbx_cpl_fw;
  logic                                           cpl_mbx_fw_result_valid;
  logic                                           cpl_mbx_fw_refused;
  logic                                           cpl_wr_req_valid;
  logic                                           wr_cpl_req_ready;
  wr_req_t                                        cpl_wr_req;
  logic                                           cpl_wr_beat_valid;
  logic                                           wr_cpl_beat_ready;
  wr_beat_t                                       cpl_wr_beat;
  logic                                           wr_cpl_data_rsp_valid;
  wr_rsp_t                                        wr_cpl_data_rsp;
  logic                                           wr_cpl_cqe_rsp_valid;
  wr_rsp_t                                        wr_cpl_cqe_rsp;
  logic                                           cpl_intr_cqe_valid;
  vec_t                                           cpl_intr_cqe_vector;
  logic                                           cpl_all_release_valid;
  tag_release_t                                   cpl_all_release;
  logic                                           cpl_mbx_event_valid;
  logic                                           mbx_cpl_event_ready;
  fw_event_t                                      cpl_mbx_event;
  logic                                           cpl_ctrl_fatal;
  logic                                           dm_wr_req_valid;
  logic                                           wr_dm_req_ready;
  wr_req_t                                        dm_wr_req;
  logic                                           dm_wr_beat_valid;
  logic                                           wr_dm_beat_ready;
  wr_beat_t                                       dm_wr_beat;
  logic                                           wr_intr_req_ready;
  logic                                           wr_intr_beat_ready;
  logic                                           wr_intr_rsp_valid;
  wr_rsp_t                                        wr_intr_rsp;
  logic                                           dma_host_awvalid;
  logic                                           host_dma_awready;
  axi_ax_t                                        dma_host_aw;
  logic                                           dma_host_wvalid;
  logic                                           host_dma_wready;
  axi_w_t                                         dma_host_w;
  logic                                           host_dma_bvalid;
  logic                                           dma_host_bready;
  axi_b_t                                         host_dma_b;
  logic                                           wr_ctrl_idle;

  // ENVIRONMENT STATE
  logic          [NUM_CMD_TAGS-1:0]               active_q;
  kind_e         [NUM_CMD_TAGS-1:0]               kind_q;
  logic          [NUM_CMD_TAGS-1:0][         1:0] writes_total_q;
  logic          [NUM_CMD_TAGS-1:0][         1:0] writes_left_q;
  logic          [NUM_CMD_TAGS-1:0]               data_done_q;
  logic          [NUM_CMD_TAGS-1:0]               finished_q;  // FTL, parse or firmware half taken
  logic          [NUM_CMD_TAGS-1:0]               cqe_accepted_q;
  logic          [NUM_CMD_TAGS-1:0]               cqe_on_port_q;
  logic          [NUM_CMD_TAGS-1:0][         1:0] data_on_port_q;
  logic          [NUM_CMD_TAGS-1:0]               cqe_b_q;
  age_t          [NUM_CMD_TAGS-1:0]               cqe_b_age_q;
  logic          [             1:0]               config_step_q;
  qptr_t         [  NUM_QUEUES-1:0]               cq_size_q;
  vec_t                                           io_vector_q;
  qptr_t         [  NUM_QUEUES-1:0]               head_q;
  logic                                           configured;

  // ABSTRACT DATA MOVER, FTL, PARSE AND FIRMWARE
  logic                                           dm_busy_q;
  tag_idx_t                                       dm_tag_q;
  logic          [             3:0]               dm_beats_owed_q;
  logic                                           ftl_busy_q;
  ftl_cpl_t                                       ftl_cpl_q;
  logic                                           err_busy_q;
  tag_idx_t                                       err_tag_q;
  logic                                           fw_busy_q;
  logic                                           fw_waiting_q;
  tag_idx_t                                       fw_tag_q;

  // HOST MODEL STATE
  accepted_t     [ ORDER_DEPTH-1:0]               order_q;
  logic          [ ORDER_PTR_W-1:0]               order_rd_q;
  logic          [ ORDER_PTR_W-1:0]               order_wr_q;
  logic          [ ORDER_CNT_W-1:0]               order_count_q;
  outstanding_t  [     NUM_IDS-1:0][ID_DEPTH-1:0] id_q;
  logic          [     NUM_IDS-1:0][ID_PTR_W-1:0] id_rd_q;
  logic          [     NUM_IDS-1:0][ID_PTR_W-1:0] id_wr_q;
  logic          [     NUM_IDS-1:0][ID_CNT_W-1:0] id_count_q;
  seq_t                                           aw_seq_q;
  seq_t                                           w_done_q;
  logic                                           expect_valid_s1;
  outstanding_t                                   expect_s1;
  logic          [             1:0]               expect_resp_s1;
  logic                                           expect_valid_s2;
  outstanding_t                                   expect_s2;
  logic          [             1:0]               expect_resp_s2;

  // HANDSHAKES
  logic                                           dispatch;
  tag_idx_t                                       dispatch_tag;
  kind_e                                          dispatch_kind;
  logic                                           dm_accept;
  logic                                           cpl_accept;
  logic                                           port_aw;
  logic                                           port_w_last;
  logic                                           port_b;
  logic                                           b_allowed;
  logic                                           ftl_accept;
  logic                                           err_accept;
  logic                                           fw_accept;
  accepted_t                                      order_head;
  outstanding_t                                   b_head;
  logic                                           b_id;
  logic                                           aw_id;
  owed_t                                          io_owed;
  qptr_t                                          io_used;
  logic                                           io_room;

  // PROPERTY TERMS
  logic                                           single_accept_ok;
  logic                                           cqe_accept_ok;
  logic                                           port_order_ok;
  logic                                           cqe_after_data_ok;
  logic                                           cqe_port_once_ok;
  logic                                           data_rsp_ok;
  logic                                           cqe_rsp_ok;
  logic                                           intr_rsp_ok;
  logic                                           release_ok;
  logic                                           release_bound_ok;
  logic                                           fw_result_ok;
  logic                                           model_room_ok;

  // QUEUE CONFIGURATION
  assign configured = (config_step_q == 2'd2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      config_step_q <= '0;
      cq_size_q     <= '0;
      io_vector_q   <= '0;
    end else if (!configured) begin
      config_step_q <= config_step_q + 1'b1;
      cq_size_q[config_step_q[0]] <= qptr_t'(choose_cq_size) + 1'b1;
      if (config_step_q[0]) io_vector_q <= vec_t'(choose_cq_vector);
    end
  end

  always_comb begin
    ctrl_all_qcfg_valid = !configured && rst_n;
    ctrl_all_qcfg = '0;
    ctrl_all_qcfg.op = QOP_CREATE;
    ctrl_all_qcfg.is_cq = 1'b1;
    ctrl_all_qcfg.qid = qid_t'(config_step_q[0]);
    ctrl_all_qcfg.base_page = page_num_t'(config_step_q[0]) + 1'b1;
    ctrl_all_qcfg.size = qptr_t'(choose_cq_size) + 1'b1;
    ctrl_all_qcfg.vector = config_step_q[0] ? vec_t'(choose_cq_vector) : '0;
    ctrl_all_qcfg.ien = choose_cq_ien;
  end

  // HOST CQ HEADS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (choose_head_step[q] && head_q[q] != cpl_arb_cq_tail[q]) begin
          head_q[q] <= (head_q[q] == cq_size_q[q]) ? '0 : head_q[q] + 1'b1;
        end
      end
    end
  end

  assign arb_cpl_cq_head   = head_q;
  assign parse_cpl_sq_head = '0;

  // CQ ROOM
  // Admission rule: entries in use plus completions owed stay below the size field.
  always_comb begin
    io_owed = '0;
    for (int t = 0; t < NUM_CMD_TAGS; t++) begin
      if (active_q[t] && kind_q[t] != KIND_FIRMWARE && !cqe_accepted_q[t]) io_owed = io_owed + 1'b1;
    end
  end

  assign io_used = (cpl_arb_cq_tail[IO_QID] >= head_q[IO_QID])
      ? cpl_arb_cq_tail[IO_QID] - head_q[IO_QID]
      : cpl_arb_cq_tail[IO_QID] + cq_size_q[IO_QID] + 1'b1 - head_q[IO_QID];
  assign io_room = (io_used + qptr_t'(io_owed)) < cq_size_q[IO_QID];

  // DISPATCH
  assign dispatch_tag = tag_idx_t'(choose_dispatch_tag);
  assign dispatch_kind = kind_e'(choose_kind);
  assign dispatch = rst_n && configured && choose_dispatch && !active_q[dispatch_tag]
      && (dispatch_kind == KIND_FIRMWARE || io_room);

  always_comb begin
    parse_cpl_ctx_valid = dispatch;
    parse_cpl_ctx.tag = cmd_tag_t'(dispatch_tag);
    parse_cpl_ctx.ctx.sqid = (dispatch_kind == KIND_FIRMWARE) ? ADMIN_QID : IO_QID;
    parse_cpl_ctx.ctx.cqid = (dispatch_kind == KIND_FIRMWARE) ? ADMIN_QID : IO_QID;
    parse_cpl_ctx.ctx.cid = 16'(dispatch_tag);
    parse_cpl_ctx.ctx.data_done_preset = (dispatch_kind != KIND_READ);
  end

  // DATA MOVER
  // Data AWs of a Read go out one at a time, and data-done follows the last accepted AW.
  assign dm_accept = dm_wr_req_valid && wr_dm_req_ready;
  assign dm_wr_req_valid = dm_busy_q;

  always_comb begin
    dm_wr_req.addr = DATA_REGION | (AXI_ADDR_W'(dm_tag_q) << PAGE_SHIFT)
        | (AXI_ADDR_W'(writes_left_q[dm_tag_q]) << 9);
    dm_wr_req.len = '0;
    dm_wr_req.awid = awid_t'(io_vector_q);
    dm_wr_req.tag = cmd_tag_t'(dm_tag_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dm_busy_q <= 1'b0;
      dm_tag_q  <= '0;
    end else if (dm_busy_q) begin
      if (dm_accept) dm_busy_q <= 1'b0;
    end else if (choose_dm_req && active_q[tag_idx_t'(choose_dm_tag)]
                 && writes_left_q[tag_idx_t'(choose_dm_tag)] != '0) begin
      dm_busy_q <= 1'b1;
      dm_tag_q  <= tag_idx_t'(choose_dm_tag);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dm_beats_owed_q <= '0;
    end else if (dm_accept != (dm_wr_beat_valid && wr_dm_beat_ready)) begin
      dm_beats_owed_q <= dm_accept ? dm_beats_owed_q + 1'b1 : dm_beats_owed_q - 1'b1;
    end
  end

  assign dm_wr_beat_valid = (dm_beats_owed_q != '0);
  assign dm_wr_beat.data = '0;
  assign dm_wr_beat.strb = '1;
  assign dm_wr_beat.last = 1'b1;

  assign dm_cpl_done_valid = rst_n && choose_dm_done && active_q[tag_idx_t'(choose_dm_done_tag)]
      && kind_q[tag_idx_t'(choose_dm_done_tag)] == KIND_READ
      && !data_done_q[tag_idx_t'(choose_dm_done_tag)]
      && writes_left_q[tag_idx_t'(choose_dm_done_tag)] == '0
      && !(dm_busy_q && dm_tag_q == tag_idx_t'(choose_dm_done_tag));
  assign dm_cpl_done.tag = cmd_tag_t'(tag_idx_t'(choose_dm_done_tag));
  assign dm_cpl_done.status = choose_dm_error ?
      '{dnr: 1'b0, more: 1'b0, crd: 2'd0, sct: SCT_GENERIC, sc: SC_DATA_XFER_ERROR}
      : STATUS_SUCCESS;

  // FTL COMPLETIONS
  assign ftl_accept = ftl_nvme_cpl_valid && nvme_ftl_cpl_ready;
  assign ftl_nvme_cpl_valid = ftl_busy_q;
  assign ftl_nvme_cpl = ftl_cpl_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftl_busy_q <= 1'b0;
      ftl_cpl_q  <= '0;
    end else if (ftl_busy_q) begin
      if (ftl_accept) ftl_busy_q <= 1'b0;
    end else if (choose_ftl && active_q[tag_idx_t'(choose_ftl_tag)]
                 && !finished_q[tag_idx_t'(choose_ftl_tag)]
                 && (kind_q[tag_idx_t'(choose_ftl_tag)] == KIND_READ
                     || kind_q[tag_idx_t'(choose_ftl_tag)] == KIND_NO_DATA)) begin
      ftl_busy_q <= 1'b1;
      ftl_cpl_q.tag <= cmd_tag_t'(tag_idx_t'(choose_ftl_tag));
      ftl_cpl_q.status <= choose_ftl_error ?
      '{dnr: 1'b1, more: 1'b0, crd: 2'd0, sct: 3'd2, sc: 8'h81}
      : STATUS_SUCCESS;
    end
  end

  // PARSE ERRORS
  assign err_accept = parse_cpl_err_valid && cpl_parse_err_ready;
  assign parse_cpl_err_valid = err_busy_q;
  assign parse_cpl_err.tag = cmd_tag_t'(err_tag_q);
  assign parse_cpl_err.status = '{
          dnr: 1'b1,
          more: 1'b0,
          crd: 2'd0,
          sct: SCT_GENERIC,
          sc: SC_LBA_OUT_OF_RANGE
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_busy_q <= 1'b0;
      err_tag_q  <= '0;
    end else if (err_busy_q) begin
      if (err_accept) err_busy_q <= 1'b0;
    end else if (choose_err && active_q[tag_idx_t'(choose_err_tag)]
                 && !finished_q[tag_idx_t'(choose_err_tag)]
                 && kind_q[tag_idx_t'(choose_err_tag)] == KIND_ERROR) begin
      err_busy_q <= 1'b1;
      err_tag_q  <= tag_idx_t'(choose_err_tag);
    end
  end

  // FIRMWARE
  // One firmware completion at a time, posted again after a refusal.
  assign fw_accept = mbx_cpl_fw_valid && cpl_mbx_fw_ready;
  assign mbx_cpl_fw_valid = fw_busy_q;
  assign mbx_cpl_fw.tag = cmd_tag_t'(fw_tag_q);
  assign mbx_cpl_fw.status = STATUS_SUCCESS;
  assign mbx_cpl_fw.dw0 = 32'(fw_tag_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_busy_q    <= 1'b0;
      fw_waiting_q <= 1'b0;
      fw_tag_q     <= '0;
    end else if (fw_busy_q) begin
      if (fw_accept) begin
        fw_busy_q    <= 1'b0;
        fw_waiting_q <= 1'b1;
      end
    end else if (fw_waiting_q) begin
      if (cpl_mbx_fw_result_valid) fw_waiting_q <= 1'b0;
    end else if (choose_fw && active_q[tag_idx_t'(choose_fw_tag)]
                 && !finished_q[tag_idx_t'(choose_fw_tag)]
                 && kind_q[tag_idx_t'(choose_fw_tag)] == KIND_FIRMWARE) begin
      fw_busy_q <= 1'b1;
      fw_tag_q  <= tag_idx_t'(choose_fw_tag);
    end
  end

  assign mbx_cpl_event_ready = choose_event_ready;

  // PER-TAG COMMAND STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q       <= '0;
      kind_q         <= '{default: KIND_READ};
      writes_total_q <= '0;
      writes_left_q  <= '0;
      data_done_q    <= '0;
      finished_q     <= '0;
      cqe_accepted_q <= '0;
      cqe_on_port_q  <= '0;
      data_on_port_q <= '0;
      cqe_b_q        <= '0;
      cqe_b_age_q    <= '0;
    end else begin
      for (int t = 0; t < NUM_CMD_TAGS; t++) begin
        if (dispatch && dispatch_tag == tag_idx_t'(t)) begin
          active_q[t] <= 1'b1;
          kind_q[t] <= dispatch_kind;
          writes_total_q[t] <= (dispatch_kind == KIND_READ) ? (choose_two_writes ? 2'd2 : 2'd1) : 2'd0;
          writes_left_q[t]  <= (dispatch_kind == KIND_READ) ? (choose_two_writes ? 2'd2 : 2'd1) : 2'd0;
          data_done_q[t] <= 1'b0;
          finished_q[t] <= 1'b0;
          cqe_accepted_q[t] <= 1'b0;
          cqe_on_port_q[t] <= 1'b0;
          data_on_port_q[t] <= '0;
          cqe_b_q[t] <= 1'b0;
          cqe_b_age_q[t] <= '0;
        end

        if (dm_accept && dm_tag_q == tag_idx_t'(t)) writes_left_q[t] <= writes_left_q[t] - 1'b1;
        if (dm_cpl_done_valid && tag_idx_t'(choose_dm_done_tag) == tag_idx_t'(t)) begin
          data_done_q[t] <= 1'b1;
        end
        if (ftl_accept && tag_idx_t'(ftl_nvme_cpl.tag) == tag_idx_t'(t)) finished_q[t] <= 1'b1;
        if (err_accept && err_tag_q == tag_idx_t'(t)) finished_q[t] <= 1'b1;
        if (fw_waiting_q && cpl_mbx_fw_result_valid && !cpl_mbx_fw_refused
            && fw_tag_q == tag_idx_t'(t)) begin
          finished_q[t] <= 1'b1;
        end
        if (cpl_accept && tag_idx_t'(cpl_wr_req.tag) == tag_idx_t'(t)) cqe_accepted_q[t] <= 1'b1;
        if (port_aw && order_head.tag == tag_idx_t'(t)) begin
          if (order_head.source == SRC_CQE) cqe_on_port_q[t] <= 1'b1;
          else data_on_port_q[t] <= data_on_port_q[t] + 1'b1;
        end
        if (port_b && b_head.source == SRC_CQE && b_head.tag == tag_idx_t'(t)) cqe_b_q[t] <= 1'b1;
        if (cqe_b_q[t] && cqe_b_age_q[t] != age_t'(RELEASE_LIMIT + 1)) begin
          cqe_b_age_q[t] <= cqe_b_age_q[t] + 1'b1;
        end
        if (cpl_all_release_valid && tag_idx_t'(cpl_all_release.tag) == tag_idx_t'(t)) begin
          active_q[t] <= 1'b0;
        end
      end
    end
  end

  // DESIGN
  okn_cpl #(
      .NUM_QUEUES  (NUM_QUEUES),
      .NUM_CMD_TAGS(NUM_CMD_TAGS)
  ) u_cpl (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctrl_all_quiesce       (1'b0),
      .ctrl_all_clear         (1'b0),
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

  okn_axi_wr_mux u_wr_mux (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctrl_all_quiesce     (1'b0),
      .dm_wr_req_valid      (dm_wr_req_valid),
      .wr_dm_req_ready      (wr_dm_req_ready),
      .dm_wr_req            (dm_wr_req),
      .dm_wr_beat_valid     (dm_wr_beat_valid),
      .wr_dm_beat_ready     (wr_dm_beat_ready),
      .dm_wr_beat           (dm_wr_beat),
      .cpl_wr_req_valid     (cpl_wr_req_valid),
      .wr_cpl_req_ready     (wr_cpl_req_ready),
      .cpl_wr_req           (cpl_wr_req),
      .cpl_wr_beat_valid    (cpl_wr_beat_valid),
      .wr_cpl_beat_ready    (wr_cpl_beat_ready),
      .cpl_wr_beat          (cpl_wr_beat),
      .intr_wr_req_valid    (1'b0),
      .wr_intr_req_ready    (wr_intr_req_ready),
      .intr_wr_req          ('0),
      .intr_wr_beat_valid   (1'b0),
      .wr_intr_beat_ready   (wr_intr_beat_ready),
      .intr_wr_beat         ('0),
      .wr_cpl_data_rsp_valid(wr_cpl_data_rsp_valid),
      .wr_cpl_data_rsp      (wr_cpl_data_rsp),
      .wr_cpl_cqe_rsp_valid (wr_cpl_cqe_rsp_valid),
      .wr_cpl_cqe_rsp       (wr_cpl_cqe_rsp),
      .wr_intr_rsp_valid    (wr_intr_rsp_valid),
      .wr_intr_rsp          (wr_intr_rsp),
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

  // ACCEPTANCE ORDER
  assign cpl_accept = cpl_wr_req_valid && wr_cpl_req_ready;
  assign order_head = order_q[order_rd_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_q       <= '0;
      order_rd_q    <= '0;
      order_wr_q    <= '0;
      order_count_q <= '0;
    end else begin
      if (cpl_accept || dm_accept) begin
        order_q[order_wr_q].source <= cpl_accept ? SRC_CQE : SRC_DATA;
        order_q[order_wr_q].tag <= cpl_accept ? tag_idx_t'(cpl_wr_req.tag) : dm_tag_q;
        order_q[order_wr_q].awid <= cpl_accept ? cpl_wr_req.awid : dm_wr_req.awid;
        order_q[order_wr_q].addr <= ADDR_CHECK_W'(cpl_accept ? cpl_wr_req.addr : dm_wr_req.addr);
        order_q[order_wr_q].len <= cpl_accept ? cpl_wr_req.len : dm_wr_req.len;
        order_wr_q <= order_wr_q + 1'b1;
      end
      if (port_aw) order_rd_q <= order_rd_q + 1'b1;
      if ((cpl_accept || dm_accept) != port_aw) begin
        order_count_q <= port_aw ? order_count_q - 1'b1 : order_count_q + 1'b1;
      end
    end
  end

  // HOST WRITE CHANNELS
  // B for an ID comes back in AW order and only once the W burst of that AW has passed.
  assign host_dma_awready = choose_awready;
  assign host_dma_wready = choose_wready;
  assign port_aw = dma_host_awvalid && host_dma_awready;
  assign port_w_last = dma_host_wvalid && host_dma_wready && dma_host_w.last;
  assign aw_id = dma_host_aw.id[0];
  assign b_id = choose_bid;
  assign b_head = id_q[b_id][id_rd_q[b_id]];
  assign b_allowed = (id_count_q[b_id] != '0) && (seq_t'(w_done_q - b_head.seq) != '0)
      && (seq_t'(w_done_q - b_head.seq) <= seq_t'(ID_DEPTH));
  assign host_dma_bvalid = rst_n && choose_bvalid && b_allowed;
  assign host_dma_b.id = AXI_ID_W'(b_id);
  assign host_dma_b.resp = choose_bresp;
  assign port_b = host_dma_bvalid && dma_host_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_q       <= '0;
      id_rd_q    <= '0;
      id_wr_q    <= '0;
      id_count_q <= '0;
      aw_seq_q   <= '0;
      w_done_q   <= '0;
    end else begin
      if (port_aw) begin
        id_q[aw_id][id_wr_q[aw_id]].source <= order_head.source;
        id_q[aw_id][id_wr_q[aw_id]].tag <= order_head.tag;
        id_q[aw_id][id_wr_q[aw_id]].seq <= aw_seq_q;
        id_wr_q[aw_id] <= id_wr_q[aw_id] + 1'b1;
        aw_seq_q <= aw_seq_q + 1'b1;
      end
      if (port_w_last) w_done_q <= w_done_q + 1'b1;
      if (port_b) id_rd_q[b_id] <= id_rd_q[b_id] + 1'b1;
      for (int i = 0; i < NUM_IDS; i++) begin
        if ((port_aw && aw_id == i[0]) != (port_b && b_id == i[0])) begin
          id_count_q[i] <= (port_aw && aw_id == i[0]) ? id_count_q[i] + 1'b1 : id_count_q[i] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid_s1 <= 1'b0;
      expect_s1       <= '0;
      expect_resp_s1  <= '0;
    end else begin
      expect_valid_s1 <= port_b;
      if (port_b) begin
        expect_s1      <= b_head;
        expect_resp_s1 <= choose_bresp;
      end
    end
  end

  // The write port delivers a response two cycles after its B.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid_s2 <= 1'b0;
      expect_s2       <= '0;
      expect_resp_s2  <= '0;
    end else begin
      expect_valid_s2 <= expect_valid_s1;
      if (expect_valid_s1) begin
        expect_s2      <= expect_s1;
        expect_resp_s2 <= expect_resp_s1;
      end
    end
  end

  // PROPERTY TERMS
  assign single_accept_ok = !(cpl_accept && dm_accept);

  assign cqe_accept_ok = active_q[tag_idx_t'(cpl_wr_req.tag)]
      && !cqe_accepted_q[tag_idx_t'(cpl_wr_req.tag)]
      && finished_q[tag_idx_t'(cpl_wr_req.tag)]
      && (kind_q[tag_idx_t'(cpl_wr_req.tag)] != KIND_READ || data_done_q[tag_idx_t'(cpl_wr_req.tag)])
      && cpl_wr_req.awid == awid_t'((kind_q[tag_idx_t'(cpl_wr_req.tag)] == KIND_FIRMWARE)
                                    ? '0 : io_vector_q);

  assign port_order_ok = (order_count_q != '0)
      && dma_host_aw.id == AXI_ID_W'(order_head.awid)
      && ADDR_CHECK_W'(dma_host_aw.addr) == order_head.addr
      && dma_host_aw.len == order_head.len;

  assign cqe_after_data_ok = (order_head.source != SRC_CQE)
      || (data_on_port_q[order_head.tag] == writes_total_q[order_head.tag]);

  assign cqe_port_once_ok = (order_head.source != SRC_CQE) || !cqe_on_port_q[order_head.tag];

  assign data_rsp_ok = (wr_cpl_data_rsp_valid == (expect_valid_s2 && expect_s2.source == SRC_DATA))
      && (!wr_cpl_data_rsp_valid || (tag_idx_t'(wr_cpl_data_rsp.tag) == expect_s2.tag
                                     && wr_cpl_data_rsp.resp == expect_resp_s2
                                     && !wr_cpl_data_rsp.discard));

  assign cqe_rsp_ok = (wr_cpl_cqe_rsp_valid == (expect_valid_s2 && expect_s2.source == SRC_CQE))
      && (!wr_cpl_cqe_rsp_valid || (tag_idx_t'(wr_cpl_cqe_rsp.tag) == expect_s2.tag
                                    && wr_cpl_cqe_rsp.resp == expect_resp_s2
                                    && !wr_cpl_cqe_rsp.discard));

  assign intr_rsp_ok = !wr_intr_rsp_valid;

  assign release_ok = !cpl_all_release_valid
      || (active_q[tag_idx_t'(cpl_all_release.tag)]
          && cqe_b_q[tag_idx_t'(cpl_all_release.tag)]
          && cpl_all_release.sqid == ((kind_q[tag_idx_t'(cpl_all_release.tag)] == KIND_FIRMWARE)
                                      ? ADMIN_QID : IO_QID));

  always_comb begin
    release_bound_ok = 1'b1;
    for (int t = 0; t < NUM_CMD_TAGS; t++) begin
      if (active_q[t] && cqe_b_q[t] && cqe_b_age_q[t] > age_t'(RELEASE_LIMIT)) begin
        release_bound_ok = 1'b0;
      end
    end
  end

  assign fw_result_ok = !cpl_mbx_fw_result_valid || fw_waiting_q;

  assign model_room_ok = (order_count_q != ORDER_CNT_W'(ORDER_DEPTH))
      && (id_count_q[0] != ID_CNT_W'(ID_DEPTH)) && (id_count_q[1] != ID_CNT_W'(ID_DEPTH));

`ifdef FORMAL
  // FORMAL PROPERTIES
  logic init_q = 1'b1;

  always @(posedge clk) init_q <= 1'b0;

  always @(*) begin
    if (init_q)
      assume (!rst_n);
      else assume (rst_n);
  end

  always @(posedge clk) begin
    if (rst_n && !init_q) begin
      co_single_accept : assert (!(cpl_accept || dm_accept) || single_accept_ok);
      co_cqe_accept : assert (!cpl_accept || cqe_accept_ok);
      co_port_order : assert (!port_aw || port_order_ok);
      co_cqe_after_data : assert (!port_aw || cqe_after_data_ok);
      co_cqe_port_once : assert (!port_aw || cqe_port_once_ok);
      co_data_rsp : assert (data_rsp_ok);
      co_cqe_rsp : assert (cqe_rsp_ok);
      co_intr_rsp : assert (intr_rsp_ok);
      co_release : assert (release_ok);
      co_release_bound : assert (release_bound_ok);
      co_fw_result : assert (fw_result_ok);
      co_model_room : assert (model_room_ok);
      co_read_cqe_on_port :
      cover (port_aw && order_head.source == SRC_CQE && kind_q[order_head.tag] == KIND_READ);
    end
  end
`endif

`ifdef VERILATOR
  // SVA TWINS
  int unsigned sva_errors = 0;

  co_single_accept_sva :
  assert property (@(posedge clk) disable iff (!rst_n) (cpl_accept || dm_accept) |-> single_accept_ok)
  else begin
    sva_errors++;
    $display("%m failed at %0t", $time);
  end

  co_cqe_accept_sva :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_accept |-> cqe_accept_ok)
  else begin
    sva_errors++;
    $display("%m failed at %0t", $time);
  end

  co_port_order_sva :
  assert property (@(posedge clk) disable iff (!rst_n) port_aw |-> port_order_ok)
  else begin
    sva_errors++;
    $display("%m failed at %0t", $time);
  end

  co_cqe_after_data_sva :
  assert property (@(posedge clk) disable iff (!rst_n) port_aw |-> cqe_after_data_ok)
  else begin
    sva_errors++;
    $display("%m failed at %0t", $time);
  end

  co_cqe_port_once_sva :
  assert property (@(posedge clk) disable iff (!rst_n) port_aw |-> cqe_port_once_ok)
  else begin
    sva_errors++;
    $display("%m failed at %0t", $time);
  end

  co_data_rsp_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      (port_b && b_head.source == SRC_DATA) |=> ##1 wr_cpl_data_rsp_valid
      && tag_idx_t'(wr_cpl_data_rsp.tag) == $past(
      b_head.tag, 2
  ) && wr_cpl_data_rsp.resp == $past(
      choose_bresp, 2
  ))
  else begin
    sva_errors++;
    $display("%m failed at %0t", $time);
  end

  co_cqe_rsp_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      (port_b && b_head.source == SRC_CQE) |=> ##1 wr_cpl_cqe_rsp_valid
      && tag_idx_t'(wr_cpl_cqe_rsp.tag) == $past(
      b_head.tag, 2
  ) && wr_cpl_cqe_rsp.resp == $past(
      choose_bresp, 2
  ))
  else begin
    sva_errors++;
    $display("%m failed at %0t", $time);
  end

  co_no_stray_rsp_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_cpl_data_rsp_valid || wr_cpl_cqe_rsp_valid || wr_intr_rsp_valid) |-> $past(
      port_b, 2
  ) && !wr_intr_rsp_valid)
  else begin
    sva_errors++;
    $display("%m failed at %0t", $time);
  end

  co_release_sva :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_all_release_valid |-> release_ok)
  else begin
    sva_errors++;
    $display("%m failed at %0t", $time);
  end

  for (genvar t = 0; t < NUM_CMD_TAGS; t++) begin : g_release
    co_release_bound_sva :
    assert property (@(posedge clk) disable iff (!rst_n)
        (port_b && b_head.source == SRC_CQE && b_head.tag == tag_idx_t'(t))
        |-> ##[1:RELEASE_LIMIT] (cpl_all_release_valid
                                 && tag_idx_t'(cpl_all_release.tag) == tag_idx_t'(t)))
    else begin
      sva_errors++;
      $display("%m failed at %0t", $time);
    end
  end

  co_fw_result_sva :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_mbx_fw_result_valid |-> fw_result_ok)
  else begin
    sva_errors++;
    $display("%m failed at %0t", $time);
  end

  co_model_room_sva :
  assert property (@(posedge clk) disable iff (!rst_n) model_room_ok)
  else begin
    sva_errors++;
    $display("%m failed at %0t", $time);
  end
`endif

endmodule
