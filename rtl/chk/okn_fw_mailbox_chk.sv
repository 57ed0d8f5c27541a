// Assertions bound into okn_fw_mailbox.
module okn_fw_mailbox_chk
  import okn_pkg::*;
#(
    parameter int unsigned NUM_CMD_TAGS = 1024
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     ctrl_all_clear,
    input logic                     fw_mbx_awvalid,
    input logic                     mbx_fw_awready,
    input axil_ax_t                 fw_mbx_aw,
    input logic                     fw_mbx_wvalid,
    input logic                     mbx_fw_wready,
    input axil_w_t                  fw_mbx_w,
    input logic                     mbx_fw_bvalid,
    input logic                     fw_mbx_bready,
    input logic       [        1:0] mbx_fw_bresp,
    input logic                     fw_mbx_arvalid,
    input logic                     mbx_fw_arready,
    input axil_ax_t                 fw_mbx_ar,
    input logic                     mbx_fw_rvalid,
    input logic                     fw_mbx_rready,
    input axil_r_t                  mbx_fw_r,
    input logic                     mbx_fw_irq,
    input logic                     mbx_ctrl_qcfg_valid,
    input logic                     ctrl_mbx_qcfg_ready,
    input queue_cfg_t               mbx_ctrl_qcfg,
    input logic                     mbx_reg_cfg_valid,
    input logic                     mbx_intr_vec_cfg_valid,
    input logic       [   SLOT_W:0] mbx_buf_wr_limit,
    input logic                     parse_mbx_fwd_valid,
    input logic                     mbx_parse_fwd_ready,
    input cmd_tag_t                 parse_mbx_fwd,
    input logic                     mbx_parse_win_valid,
    input logic                     parse_mbx_win_valid,
    input logic                     mbx_buf_win_req_valid,
    input logic                     buf_mbx_win_req_ready,
    input media_req_t               mbx_buf_win_req,
    input logic                     mbx_prp_task_valid,
    input logic                     prp_mbx_task_ready,
    input fw_task_t                 mbx_prp_task,
    input logic                     mbx_all_task_valid,
    input logic                     all_mbx_task_ready,
    input fw_task_t                 mbx_all_task,
    input logic                     mbx_buf_fw_alloc_valid,
    input logic                     mbx_buf_fw_free_valid,
    input logic                     mbx_cpl_fw_valid,
    input logic                     cpl_mbx_fw_ready,
    input fw_cpl_t                  mbx_cpl_fw,
    input logic                     cpl_mbx_fw_result_valid,
    input logic                     arb_mbx_event_valid,
    input logic                     mbx_arb_event_ready,
    input fw_event_t                arb_mbx_event,
    input logic                     ctrl_mbx_event_valid,
    input logic                     mbx_ctrl_event_ready,
    input fw_event_t                ctrl_mbx_event,
    input logic                     cpl_mbx_event_valid,
    input logic                     mbx_cpl_event_ready,
    input fw_event_t                cpl_mbx_event,
    input logic                     mbx_ctrl_reset_ack,
    input logic                     mbx_ctrl_shutdown_ack,
    input logic       [CMD_TAG_W:0] mbx_ctrl_fw_held
);

  localparam logic [SLOT_W:0] WR_LIMIT_MIN = 2;

  default clocking cb @(posedge clk);
  endclocking

  // Assertions are disabled through a flop so that rst_n keeps only its asynchronous use.
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on_q <= 1'b0;
    end else begin
      checks_on_q <= 1'b1;
    end
  end

  // FIRMWARE SIDE HOLDS ITS REQUESTS
  a_aw_held :
  assert property (disable iff (!checks_on_q)
    fw_mbx_awvalid && !mbx_fw_awready |=> fw_mbx_awvalid && $stable(
      fw_mbx_aw
  ));

  a_w_held :
  assert property (disable iff (!checks_on_q)
    fw_mbx_wvalid && !mbx_fw_wready |=> fw_mbx_wvalid && $stable(
      fw_mbx_w
  ));

  a_ar_held :
  assert property (disable iff (!checks_on_q)
    fw_mbx_arvalid && !mbx_fw_arready |=> fw_mbx_arvalid && $stable(
      fw_mbx_ar
  ));

  // RESPONSES HOLD
  a_b_held :
  assert property (disable iff (!checks_on_q)
    mbx_fw_bvalid && !fw_mbx_bready |=> mbx_fw_bvalid && $stable(
      mbx_fw_bresp
  ));

  a_r_held :
  assert property (disable iff (!checks_on_q)
    mbx_fw_rvalid && !fw_mbx_rready |=> mbx_fw_rvalid && $stable(
      mbx_fw_r
  ));

  // OUTGOING CHANNELS HOLD
  a_qcfg_held :
  assert property (disable iff (!checks_on_q)
    mbx_ctrl_qcfg_valid && !ctrl_mbx_qcfg_ready |=> mbx_ctrl_qcfg_valid && $stable(
      mbx_ctrl_qcfg
  ));

  // The clear withdraws a post, because okn_cpl forgets it there.
  a_cpl_held :
  assert property (disable iff (!checks_on_q)
    mbx_cpl_fw_valid && !cpl_mbx_fw_ready && !ctrl_all_clear |=> mbx_cpl_fw_valid && $stable(
      mbx_cpl_fw
  ));

  a_cpl_gone_after_clear :
  assert property (disable iff (!checks_on_q) mbx_cpl_fw_valid && ctrl_all_clear |=> !mbx_cpl_fw_valid);

  // INCOMING CHANNELS HOLD
  a_fwd_held :
  assert property (disable iff (!checks_on_q)
    parse_mbx_fwd_valid && !mbx_parse_fwd_ready |=> parse_mbx_fwd_valid && $stable(
      parse_mbx_fwd
  ));

  a_arb_event_held :
  assert property (disable iff (!checks_on_q)
    arb_mbx_event_valid && !mbx_arb_event_ready |=> arb_mbx_event_valid && $stable(
      arb_mbx_event
  ));

  a_ctrl_event_held :
  assert property (disable iff (!checks_on_q)
    ctrl_mbx_event_valid && !mbx_ctrl_event_ready |=> ctrl_mbx_event_valid
        && $stable(
      ctrl_mbx_event
  ));

  a_cpl_event_held :
  assert property (disable iff (!checks_on_q)
    cpl_mbx_event_valid && !mbx_cpl_event_ready |=> cpl_mbx_event_valid && $stable(
      cpl_mbx_event
  ));

  // Each source has a register of its own, so its ready falls only after one of its events.
  a_arb_event_ready_falls :
  assert property (disable iff (!checks_on_q)
    mbx_arb_event_ready && !(arb_mbx_event_valid && !ctrl_all_clear) |=> mbx_arb_event_ready);

  a_ctrl_event_ready_falls :
  assert property (disable iff (!checks_on_q)
    mbx_ctrl_event_ready && !(ctrl_mbx_event_valid && !ctrl_all_clear) |=> mbx_ctrl_event_ready);

  a_cpl_event_ready_falls :
  assert property (disable iff (!checks_on_q)
    mbx_cpl_event_ready && !(cpl_mbx_event_valid && !ctrl_all_clear) |=> mbx_cpl_event_ready);

  // PULSES
  a_reg_cfg_pulse :
  assert property (disable iff (!checks_on_q) mbx_reg_cfg_valid |=> !mbx_reg_cfg_valid);

  a_vec_cfg_pulse :
  assert property (disable iff (!checks_on_q) mbx_intr_vec_cfg_valid |=> !mbx_intr_vec_cfg_valid);

  a_ack_pulses :
  assert property (disable iff (!checks_on_q)
    mbx_ctrl_reset_ack || mbx_ctrl_shutdown_ack |=> !mbx_ctrl_reset_ack && !mbx_ctrl_shutdown_ack);

  // OWED ANSWERS
  // Window dwords and completion results arrive only for a request made, one at a time.
  logic win_owed_q;
  logic result_owed_q;
  logic win_sent_q;

  // The SQE window answers exactly two cycles after each request, one request per cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_sent_q    <= 1'b0;
      win_owed_q    <= 1'b0;
      result_owed_q <= 1'b0;
    end else begin
      win_sent_q <= mbx_parse_win_valid;
      win_owed_q <= win_sent_q;
      if (ctrl_all_clear) begin
        result_owed_q <= 1'b0;
      end else if (mbx_cpl_fw_valid && cpl_mbx_fw_ready && !cpl_mbx_fw_result_valid) begin
        result_owed_q <= 1'b1;
      end else if (cpl_mbx_fw_result_valid) begin
        result_owed_q <= 1'b0;
      end
    end
  end

  a_win_answer_owed :
  assert property (disable iff (!checks_on_q) parse_mbx_win_valid |-> win_owed_q);

  // SLOT WINDOW AND TASKS
  // The clear withdraws a window request, as firmware holds no slot after it.
  a_slot_req_stable :
  assert property (disable iff (!checks_on_q)
    mbx_buf_win_req_valid && !buf_mbx_win_req_ready && !ctrl_all_clear |=>
    mbx_buf_win_req_valid && $stable(
      mbx_buf_win_req
  ));

  a_slot_req_gone_after_clear :
  assert property (disable iff (!checks_on_q) ctrl_all_clear |=> !mbx_buf_win_req_valid);

  a_slot_write_one_dword :
  assert property (disable iff (!checks_on_q) mbx_buf_win_req_valid && mbx_buf_win_req.write |->
    $onehot(
      mbx_buf_win_req.dword_en
  ));

  // Both task registers hold until their handshake, and the clear drops them.
  a_task_stable :
  assert property (disable iff (!checks_on_q)
    mbx_all_task_valid && !all_mbx_task_ready |=>
    ctrl_all_clear || (mbx_all_task_valid && $stable(
      mbx_all_task
  )));

  // The prep valid stays high in the clear cycle, where okn_prp ignores it, and drops after.
  a_prp_task_stable :
  assert property (disable iff (!checks_on_q)
    mbx_prp_task_valid && !prp_mbx_task_ready && !ctrl_all_clear |=>
    ctrl_all_clear || (mbx_prp_task_valid && $stable(
      mbx_prp_task
  )));

  a_prp_task_gone_after_clear :
  assert property (disable iff (!checks_on_q) ctrl_all_clear |=> !mbx_prp_task_valid);

  a_task_fields :
  assert property (disable iff (!checks_on_q) mbx_all_task_valid |->
    (mbx_all_task.dir != DIR_NONE) && (mbx_all_task.bytes != '0) &&
    (mbx_all_task.bytes <= chunk_bytes_t'(CHUNK_BYTES)) &&
    (xfer_len_t'({mbx_all_task.chunk, 12'd0}) + xfer_len_t'(mbx_all_task.bytes) ==
     mbx_all_task.task_end) && (mbx_all_task.task_end <= mbx_all_task.xfer_len));

  a_result_owed :
  assert property (disable iff (!checks_on_q)
    cpl_mbx_fw_result_valid |-> result_owed_q || (mbx_cpl_fw_valid && cpl_mbx_fw_ready));

  // LIMITS
  a_held_bounded :
  assert property (disable iff (!checks_on_q) mbx_ctrl_fw_held <= (CMD_TAG_W + 1)'(NUM_CMD_TAGS));

  a_write_limit_floor :
  assert property (disable iff (!checks_on_q) mbx_buf_wr_limit >= WR_LIMIT_MIN);

  a_known :
  assert property (disable iff (!checks_on_q) !$isunknown(
      {
        mbx_fw_awready,
        mbx_fw_wready,
        mbx_fw_bvalid,
        mbx_fw_arready,
        mbx_fw_rvalid,
        mbx_fw_irq,
        mbx_ctrl_qcfg_valid,
        mbx_reg_cfg_valid,
        mbx_intr_vec_cfg_valid,
        mbx_parse_fwd_ready,
        mbx_parse_win_valid,
        mbx_cpl_fw_valid,
        mbx_arb_event_ready,
        mbx_ctrl_event_ready,
        mbx_cpl_event_ready,
        mbx_ctrl_reset_ack,
        mbx_ctrl_shutdown_ack,
        mbx_ctrl_fw_held,
        mbx_buf_win_req_valid,
        mbx_all_task_valid,
        mbx_buf_fw_alloc_valid,
        mbx_buf_fw_free_valid
      }
  ));

endmodule

bind okn_fw_mailbox okn_fw_mailbox_chk #(.NUM_CMD_TAGS(NUM_CMD_TAGS)) u_fw_mailbox_chk (.*);
