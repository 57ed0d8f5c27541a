// Completion unit alone, with the write port reduced to per-tag B ordering.
// Design outputs that no property reads stay open, and only the low bits of a chosen tag are used.
/* verilator lint_off UNUSEDSIGNAL */
// rst_n also gates the environment's valids, so nothing is offered while the design is in reset.
/* verilator lint_off SYNCASYNCNET */
module okn_formal_cpl_join
  import okn_pkg::*;
#(
    parameter int unsigned NUM_QUEUES    = 2,
    parameter int unsigned NUM_CMD_TAGS  = 8,
    parameter int unsigned RELEASE_LIMIT = 2   // CQE response to cpl_all_release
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
    input logic                 choose_req_ready,
    input logic                 choose_beat_ready,
    input logic                 choose_data_rsp,
    input logic [CMD_TAG_W-1:0] choose_data_rsp_tag,
    input logic                 choose_cqe_rsp,
    input logic [CMD_TAG_W-1:0] choose_cqe_rsp_tag,
    input logic [          1:0] choose_resp,
    input logic [          1:0] choose_head_step,
    input logic                 choose_event_ready
);

  localparam int unsigned TAG_IDX_W = $clog2(NUM_CMD_TAGS);
  localparam int unsigned AGE_W = $clog2(RELEASE_LIMIT + 2);
  localparam int unsigned OWED_W = TAG_IDX_W + 1;
  localparam qid_t ADMIN_QID = qid_t'(0);
  localparam qid_t IO_QID = qid_t'(1);

  typedef logic [TAG_IDX_W-1:0] tag_idx_t;
  typedef logic [AGE_W-1:0] age_t;
  typedef logic [OWED_W-1:0] owed_t;

  typedef enum logic [1:0] {
    KIND_READ     = 2'd0,  // FTL completion and data-done
    KIND_NO_DATA  = 2'd1,  // FTL completion only
    KIND_ERROR    = 2'd2,  // direct error from parse
    KIND_FIRMWARE = 2'd3   // firmware completion on the admin CQ
  } kind_e;

  // DESIGN SIGNALS
  logic                                  ctrl_all_qcfg_valid;
  queue_cfg_t                            ctrl_all_qcfg;
  logic                                  parse_cpl_ctx_valid;
  cpl_dispatch_t                         parse_cpl_ctx;
  qptr_t         [  NUM_QUEUES-1:0]      parse_cpl_sq_head;
  qptr_t         [  NUM_QUEUES-1:0]      arb_cpl_cq_head;
  qptr_t         [  NUM_QUEUES-1:0]      cpl_arb_cq_tail;
  logic                                  ftl_nvme_cpl_valid;
  logic                                  nvme_ftl_cpl_ready;
  ftl_cpl_t                              ftl_nvme_cpl;
  logic                                  parse_cpl_err_valid;
  logic                                  cpl_parse_err_ready;
  tag_status_t                           parse_cpl_err;
  logic                                  dm_cpl_done_valid;
  tag_status_t                           dm_cpl_done;
  logic                                  cpl_dm_cancel_valid;
  cmd_tag_t                              cpl_dm_cancel;
  logic                                  mbx_cpl_fw_valid;
  logic                                  cpl_mbx_fw_ready;
  fw_cpl_t                               mbx_cpl_fw;
  logic                                  cpl_mbx_fw_result_valid;
  logic                                  cpl_mbx_fw_refused;
  logic                                  cpl_wr_req_valid;
  logic                                  wr_cpl_req_ready;
  wr_req_t                               cpl_wr_req;
  logic                                  cpl_wr_beat_valid;
  logic                                  wr_cpl_beat_ready;
  wr_beat_t                              cpl_wr_beat;
  logic                                  wr_cpl_data_rsp_valid;
  wr_rsp_t                               wr_cpl_data_rsp;
  logic                                  wr_cpl_cqe_rsp_valid;
  wr_rsp_t                               wr_cpl_cqe_rsp;
  logic                                  cpl_intr_cqe_valid;
  vec_t                                  cpl_intr_cqe_vector;
  logic                                  cpl_all_release_valid;
  tag_release_t                          cpl_all_release;
  logic                                  cpl_mbx_event_valid;
  logic                                  mbx_cpl_event_ready;
  fw_event_t                             cpl_mbx_event;
  logic                                  cpl_ctrl_fatal;

  // ENVIRONMENT STATE
  logic          [NUM_CMD_TAGS-1:0]      active_q;
  kind_e         [NUM_CMD_TAGS-1:0]      kind_q;
  logic          [NUM_CMD_TAGS-1:0][1:0] writes_total_q;
  logic          [NUM_CMD_TAGS-1:0][1:0] data_b_q;
  logic          [NUM_CMD_TAGS-1:0]      data_done_q;
  logic          [NUM_CMD_TAGS-1:0]      finished_q;  // FTL, parse or firmware half taken
  logic          [NUM_CMD_TAGS-1:0]      cqe_accepted_q;
  logic          [NUM_CMD_TAGS-1:0]      cqe_b_q;
  age_t          [NUM_CMD_TAGS-1:0]      cqe_b_age_q;
  logic          [             1:0]      config_step_q;
  qptr_t         [  NUM_QUEUES-1:0]      cq_size_q;
  vec_t                                  io_vector_q;
  qptr_t         [  NUM_QUEUES-1:0]      head_q;
  logic                                  configured;
  logic                                  ftl_busy_q;
  ftl_cpl_t                              ftl_cpl_q;
  logic                                  err_busy_q;
  tag_idx_t                              err_tag_q;
  logic                                  fw_busy_q;
  logic                                  fw_waiting_q;
  tag_idx_t                              fw_tag_q;
  logic          [             1:0]      beat_owed_q;

  // HANDSHAKES
  logic                                  dispatch;
  tag_idx_t                              dispatch_tag;
  kind_e                                 dispatch_kind;
  logic                                  cpl_accept;
  logic                                  ftl_accept;
  logic                                  err_accept;
  logic                                  fw_accept;
  tag_idx_t                              data_rsp_tag;
  tag_idx_t                              cqe_rsp_tag;
  tag_idx_t                              req_tag;
  tag_idx_t                              release_tag;
  owed_t                                 io_owed;
  qptr_t                                 io_used;
  logic                                  io_room;

  // PROPERTY TERMS
  logic                                  cqe_accept_ok;
  logic                                  release_ok;
  logic                                  release_bound_ok;
  logic                                  fw_result_ok;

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

  // DATA-DONE
  assign dm_cpl_done_valid = rst_n && choose_dm_done && active_q[tag_idx_t'(choose_dm_done_tag)]
      && kind_q[tag_idx_t'(choose_dm_done_tag)] == KIND_READ
      && !data_done_q[tag_idx_t'(choose_dm_done_tag)];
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

  // WRITE PORT
  // Data B responses of a tag come before its CQE's B because both use one AWID.
  assign wr_cpl_req_ready = choose_req_ready;
  assign cpl_accept = cpl_wr_req_valid && wr_cpl_req_ready;
  assign req_tag = tag_idx_t'(cpl_wr_req.tag);
  assign wr_cpl_beat_ready = choose_beat_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_owed_q <= '0;
    end else if (cpl_accept != (cpl_wr_beat_valid && wr_cpl_beat_ready)) begin
      beat_owed_q <= cpl_accept ? beat_owed_q + 1'b1 : beat_owed_q - 1'b1;
    end
  end

  assign data_rsp_tag = tag_idx_t'(choose_data_rsp_tag);
  assign wr_cpl_data_rsp_valid = rst_n && choose_data_rsp && active_q[data_rsp_tag]
      && data_b_q[data_rsp_tag] != writes_total_q[data_rsp_tag];
  assign wr_cpl_data_rsp.tag = cmd_tag_t'(data_rsp_tag);
  assign wr_cpl_data_rsp.resp = choose_resp;
  assign wr_cpl_data_rsp.discard = 1'b0;

  assign cqe_rsp_tag = tag_idx_t'(choose_cqe_rsp_tag);
  assign wr_cpl_cqe_rsp_valid = rst_n && choose_cqe_rsp && active_q[cqe_rsp_tag]
      && cqe_accepted_q[cqe_rsp_tag] && !cqe_b_q[cqe_rsp_tag]
      && data_b_q[cqe_rsp_tag] == writes_total_q[cqe_rsp_tag]
      && !(wr_cpl_data_rsp_valid && data_rsp_tag == cqe_rsp_tag);
  assign wr_cpl_cqe_rsp.tag = cmd_tag_t'(cqe_rsp_tag);
  assign wr_cpl_cqe_rsp.resp = choose_resp;
  assign wr_cpl_cqe_rsp.discard = 1'b0;

  // PER-TAG COMMAND STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q       <= '0;
      kind_q         <= '{default: KIND_READ};
      writes_total_q <= '0;
      data_b_q       <= '0;
      data_done_q    <= '0;
      finished_q     <= '0;
      cqe_accepted_q <= '0;
      cqe_b_q        <= '0;
      cqe_b_age_q    <= '0;
    end else begin
      for (int t = 0; t < NUM_CMD_TAGS; t++) begin
        if (dispatch && dispatch_tag == tag_idx_t'(t)) begin
          active_q[t] <= 1'b1;
          kind_q[t] <= dispatch_kind;
          writes_total_q[t] <= (dispatch_kind == KIND_READ) ? (choose_two_writes ? 2'd2 : 2'd1) : 2'd0;
          data_b_q[t] <= '0;
          data_done_q[t] <= 1'b0;
          finished_q[t] <= 1'b0;
          cqe_accepted_q[t] <= 1'b0;
          cqe_b_q[t] <= 1'b0;
          cqe_b_age_q[t] <= '0;
        end

        if (dm_cpl_done_valid && tag_idx_t'(choose_dm_done_tag) == tag_idx_t'(t)) begin
          data_done_q[t] <= 1'b1;
        end
        if (wr_cpl_data_rsp_valid && data_rsp_tag == tag_idx_t'(t))
          data_b_q[t] <= data_b_q[t] + 1'b1;
        if (ftl_accept && tag_idx_t'(ftl_nvme_cpl.tag) == tag_idx_t'(t)) finished_q[t] <= 1'b1;
        if (err_accept && err_tag_q == tag_idx_t'(t)) finished_q[t] <= 1'b1;
        if (fw_waiting_q && cpl_mbx_fw_result_valid && !cpl_mbx_fw_refused
            && fw_tag_q == tag_idx_t'(t)) begin
          finished_q[t] <= 1'b1;
        end
        if (cpl_accept && req_tag == tag_idx_t'(t)) cqe_accepted_q[t] <= 1'b1;
        if (wr_cpl_cqe_rsp_valid && cqe_rsp_tag == tag_idx_t'(t)) cqe_b_q[t] <= 1'b1;
        if (cqe_b_q[t] && cqe_b_age_q[t] != age_t'(RELEASE_LIMIT + 1)) begin
          cqe_b_age_q[t] <= cqe_b_age_q[t] + 1'b1;
        end
        if (cpl_all_release_valid && release_tag == tag_idx_t'(t)) active_q[t] <= 1'b0;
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

  // PROPERTY TERMS
  assign cqe_accept_ok = active_q[req_tag] && !cqe_accepted_q[req_tag] && finished_q[req_tag]
      && (kind_q[req_tag] != KIND_READ || data_done_q[req_tag])
      && cpl_wr_req.awid == awid_t'((kind_q[req_tag] == KIND_FIRMWARE) ? '0 : io_vector_q);

  assign release_tag = tag_idx_t'(cpl_all_release.tag);
  assign release_ok = !cpl_all_release_valid
      || (active_q[release_tag] && cqe_b_q[release_tag]
          && cpl_all_release.sqid == ((kind_q[release_tag] == KIND_FIRMWARE) ? ADMIN_QID : IO_QID));

  always_comb begin
    release_bound_ok = 1'b1;
    for (int t = 0; t < NUM_CMD_TAGS; t++) begin
      if (active_q[t] && cqe_b_q[t] && cqe_b_age_q[t] > age_t'(RELEASE_LIMIT)) begin
        release_bound_ok = 1'b0;
      end
    end
  end

  assign fw_result_ok = !cpl_mbx_fw_result_valid || fw_waiting_q;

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
      cj_cqe_accept : assert (!cpl_accept || cqe_accept_ok);
      cj_beat_follows :
      assert (!(cpl_wr_beat_valid && wr_cpl_beat_ready) || beat_owed_q != '0 || cpl_accept);
      cj_release : assert (release_ok);
      cj_release_bound : assert (release_bound_ok);
      cj_fw_result : assert (fw_result_ok);
      cj_read_released : cover (cpl_all_release_valid && kind_q[release_tag] == KIND_READ);
      cj_fw_refused : cover (cpl_mbx_fw_result_valid && cpl_mbx_fw_refused);
    end
  end
`endif

`ifdef VERILATOR
  // SVA TWINS
  int unsigned sva_errors = 0;

  cj_cqe_accept_sva :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_accept |-> cqe_accept_ok)
  else begin
    sva_errors++;
    $display("%m failed at %0t", $time);
  end

  cj_beat_follows_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cpl_wr_beat_valid && wr_cpl_beat_ready) |-> (beat_owed_q != '0 || cpl_accept))
  else begin
    sva_errors++;
    $display("%m failed at %0t", $time);
  end

  cj_release_sva :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_all_release_valid |-> release_ok)
  else begin
    sva_errors++;
    $display("%m failed at %0t", $time);
  end

  for (genvar t = 0; t < NUM_CMD_TAGS; t++) begin : g_release
    cj_release_bound_sva :
    assert property (@(posedge clk) disable iff (!rst_n)
        (wr_cpl_cqe_rsp_valid && cqe_rsp_tag == tag_idx_t'(t))
        |-> ##[1:RELEASE_LIMIT] (cpl_all_release_valid && release_tag == tag_idx_t'(t)))
    else begin
      sva_errors++;
      $display("%m failed at %0t", $time);
    end
  end

  cj_fw_result_sva :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_mbx_fw_result_valid |-> fw_result_ok)
  else begin
    sva_errors++;
    $display("%m failed at %0t", $time);
  end
`endif

endmodule
