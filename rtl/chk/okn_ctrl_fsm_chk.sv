// Assertions bound into okn_ctrl_fsm.
module okn_ctrl_fsm_chk
  import okn_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic       [31:0] ctrl_bar_csts,
    input logic              mbx_ctrl_qcfg_valid,
    input logic              ctrl_mbx_qcfg_ready,
    input queue_cfg_t        mbx_ctrl_qcfg,
    input logic              ctrl_mbx_qcfg_refused,
    input logic              arb_ctrl_stat_busy,
    input logic              ctrl_all_qcfg_valid,
    input queue_cfg_t        ctrl_all_qcfg,
    input logic              ctrl_all_run,
    input logic              ctrl_all_quiesce,
    input logic              ctrl_all_clear,
    input logic              nvme_ftl_abort_req,
    input logic              ctrl_mbx_event_valid,
    input logic              mbx_ctrl_event_ready,
    input fw_event_t         ctrl_mbx_event
);

  localparam int unsigned CSTS_RDY = 0;
  localparam int unsigned CSTS_CFS = 1;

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

  // HANDSHAKES
  a_event_held :
  assert property (disable iff (!checks_on_q)
    ctrl_mbx_event_valid && !mbx_ctrl_event_ready |=> ctrl_mbx_event_valid
        && $stable(
      ctrl_mbx_event
  ));

  a_event_kind :
  assert property (disable iff (!checks_on_q)
    ctrl_mbx_event_valid |-> ctrl_mbx_event.kind inside {EVT_FATAL, EVT_CTRL_RESET, EVT_SHUTDOWN,
                                                          EVT_ENABLED});

  a_mbx_qcfg_held :
  assert property (disable iff (!checks_on_q)
    mbx_ctrl_qcfg_valid && !ctrl_mbx_qcfg_ready |=> mbx_ctrl_qcfg_valid && $stable(
      mbx_ctrl_qcfg
  ));

  // REFUSED CREATE
  logic mbx_sq_create_fire;

  assign mbx_sq_create_fire = mbx_ctrl_qcfg_valid && ctrl_mbx_qcfg_ready && !mbx_ctrl_qcfg.is_cq &&
      (mbx_ctrl_qcfg.op == QOP_CREATE);

  a_busy_create_not_sent :
  assert property (disable iff (!checks_on_q)
    mbx_sq_create_fire && arb_ctrl_stat_busy |=> !ctrl_all_qcfg_valid);

  a_sent_not_refused :
  assert property (disable iff (!checks_on_q)
    mbx_ctrl_qcfg_valid && ctrl_mbx_qcfg_ready ##1 ctrl_all_qcfg_valid |-> !ctrl_mbx_qcfg_refused);

  a_no_take_after_broadcast :
  assert property (disable iff (!checks_on_q)
    ctrl_all_qcfg_valid |-> !ctrl_mbx_qcfg_ready ##1 !ctrl_mbx_qcfg_ready);

  // CONTROL LEVELS
  a_run_or_quiesce :
  assert property (disable iff (!checks_on_q) !(ctrl_all_run && ctrl_all_quiesce));

  a_abort_with_quiesce :
  assert property (disable iff (!checks_on_q) nvme_ftl_abort_req == ctrl_all_quiesce);

  a_clear_one_cycle :
  assert property (disable iff (!checks_on_q) ctrl_all_clear |=> !ctrl_all_clear);

  a_clear_after_drain :
  assert property (disable iff (!checks_on_q) ctrl_all_clear |-> $past(
      ctrl_all_quiesce
  ) && !ctrl_all_quiesce);

  a_run_only_ready :
  assert property (disable iff (!checks_on_q) ctrl_all_run |-> ctrl_bar_csts[CSTS_RDY]
      && !ctrl_bar_csts[CSTS_CFS]);

  a_ready_falls_with_clear :
  assert property (disable iff (!checks_on_q) $fell(ctrl_bar_csts[CSTS_RDY]) |-> ctrl_all_clear);

  a_cfs_falls_with_clear :
  assert property (disable iff (!checks_on_q) $fell(ctrl_bar_csts[CSTS_CFS]) |-> ctrl_all_clear);

  a_shst_defined :
  assert property (disable iff (!checks_on_q) ctrl_bar_csts[3:2] != 2'b11);

  a_csts_reserved_zero :
  assert property (disable iff (!checks_on_q) ctrl_bar_csts[31:4] == '0);

  // ADMIN LOAD
  a_admin_pair_before_ready :
  assert property (disable iff (!checks_on_q) $rose(
      ctrl_bar_csts[CSTS_RDY]
  ) |-> ctrl_all_qcfg_valid && !ctrl_all_qcfg.is_cq && (ctrl_all_qcfg.qid == '0) && $past(
      ctrl_all_qcfg_valid && ctrl_all_qcfg.is_cq && (ctrl_all_qcfg.qid == '0)
  ));

  a_broadcast_known :
  assert property (disable iff (!checks_on_q) ctrl_all_qcfg_valid |-> !$isunknown(ctrl_all_qcfg));

  a_no_broadcast_in_clear :
  assert property (disable iff (!checks_on_q) ctrl_all_clear |-> !ctrl_all_qcfg_valid);

  a_known :
  assert property (disable iff (!checks_on_q) !$isunknown(
      {
        ctrl_bar_csts,
        ctrl_mbx_qcfg_ready,
        ctrl_mbx_qcfg_refused,
        ctrl_all_qcfg_valid,
        ctrl_all_run,
        ctrl_all_quiesce,
        ctrl_all_clear,
        nvme_ftl_abort_req,
        ctrl_mbx_event_valid
      }
  ));


endmodule

bind okn_ctrl_fsm okn_ctrl_fsm_chk u_ctrl_fsm_chk (.*);
