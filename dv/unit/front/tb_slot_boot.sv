// Unit testbench of firmware slot allocation from reset, with the staging pool and a greedy FTL.
module tb_slot_boot;
  import okn_pkg::*;

  localparam int unsigned NUM_QUEUES = 129;
  localparam int unsigned NUM_CMD_TAGS = 1024;
  localparam int unsigned NUM_GROUPS = 64;
  localparam int unsigned NUM_SLOTS = 32;
  localparam int unsigned NUM_NAMESPACES = 16;
  localparam longint WATCHDOG_CYCLES = 20_000;
  localparam int unsigned SETTLE_CYCLES = 200;
  localparam logic [15:0] A_FW_SLOT_LIMIT = 16'h0C4;
  localparam logic [15:0] A_SLOT_ALLOC = 16'h180;
  localparam logic [15:0] A_SLOT_HELD = 16'h188;
  localparam int unsigned FTL_LIMIT_RESET = 16;
  localparam int unsigned FW_LIMIT_RESET = 4;

  logic   clk;
  logic   rst_n;
  longint cycle;
  int     errors;

  `include "tb_axil_master.svh"

  logic                               ctrl_all_clear;
  logic                               mbx_ctrl_qcfg_valid;
  logic                               ctrl_mbx_qcfg_ready;
  queue_cfg_t                         mbx_ctrl_qcfg;
  arb_cfg_t                           mbx_arb_cfg;
  qid_t                               mbx_arb_stat_qid;
  logic          [       CMD_TAG_W:0] arb_mbx_stat_inflight;
  logic                               mbx_reg_cfg_valid;
  group_cfg_t                         mbx_reg_cfg;
  ns_entry_t     [NUM_NAMESPACES-1:0] mbx_parse_ns;
  logic                               mbx_intr_vec_cfg_valid;
  vec_cfg_t                           mbx_intr_vec_cfg;
  logic          [              31:0] mbx_intr_tick;
  logic          [          SLOT_W:0] mbx_buf_wr_limit;
  logic          [          SLOT_W:0] mbx_buf_ftl_limit;
  logic                               parse_mbx_fwd_valid;
  logic                               mbx_parse_fwd_ready;
  cmd_tag_t                           parse_mbx_fwd;
  logic                               mbx_parse_win_valid;
  cmd_tag_t                           mbx_parse_win_tag;
  logic          [               3:0] mbx_parse_win_dword;
  logic                               parse_mbx_win_valid;
  logic          [              31:0] parse_mbx_win_data;
  logic                               mbx_cpl_fw_valid;
  logic                               cpl_mbx_fw_ready;
  fw_cpl_t                            mbx_cpl_fw;
  logic                               cpl_mbx_fw_result_valid;
  logic                               cpl_mbx_fw_refused;
  logic          [               2:0] src_valid;
  logic          [               2:0] src_ready;
  fw_event_t     [               2:0] src_event;
  logic                               mbx_ctrl_reset_ack;
  logic                               mbx_ctrl_shutdown_ack;
  logic          [       CMD_TAG_W:0] mbx_ctrl_fw_held;
  logic                               mbx_fw_irq;
  logic                               ctrl_all_quiesce;
  logic          [          SLOT_W:0] mbx_buf_fw_limit;
  logic                               mbx_buf_fw_alloc_valid;
  logic                               buf_mbx_fw_alloc_ready;
  slot_t                              buf_mbx_fw_alloc_slot;
  logic                               mbx_buf_fw_free_valid;
  slot_t                              mbx_buf_fw_free;
  logic                               mbx_buf_win_req_valid;
  logic                               buf_mbx_win_req_ready;
  media_req_t                         mbx_buf_win_req;
  logic                               buf_mbx_win_rdata_valid;
  buf_row_t                           buf_mbx_win_rdata;
  logic                               mbx_all_task_valid;
  logic                               all_mbx_task_ready;
  fw_task_t                           mbx_all_task;
  logic                               mbx_prp_task_valid;
  fw_task_t                           mbx_prp_task;
  logic                               dm_mbx_task_done_valid;
  tag_status_t                        dm_mbx_task_done;
  logic                               dm_mbx_aw_valid;
  cmd_tag_t                           dm_mbx_aw_tag;
  logic                               wr_mbx_data_rsp_valid;
  wr_rsp_t                            wr_mbx_data_rsp;
  logic                               ctrl_all_qcfg_valid;
  queue_cfg_t                         ctrl_all_qcfg;
  logic                               parse_cpl_ctx_valid;
  cpl_dispatch_t                      parse_cpl_ctx;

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
      .ctrl_mbx_qcfg_refused  (1'b0),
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
      .prp_mbx_task_ready     (1'b0),
      .mbx_prp_task           (mbx_prp_task),
      .prp_mbx_window_valid   (1'b0),
      .prp_mbx_window_tag     ('0),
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

  logic  dm_buf_alloc_valid;
  logic  dm_buf_alloc_cont;
  logic  buf_dm_alloc_ready;
  slot_t buf_dm_alloc_slot;
  logic  dm_buf_free_valid;
  slot_t dm_buf_free;
  logic  nvme_ftl_grant_valid;
  logic  ftl_nvme_grant_ready;
  slot_t nvme_ftl_grant;
  logic  ftl_nvme_release_valid;
  logic  nvme_ftl_release_ready;
  slot_t ftl_nvme_release;

  okn_stage_pool #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_pool (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctrl_all_clear        (ctrl_all_clear),
      .mbx_buf_wr_limit      (mbx_buf_wr_limit),
      .mbx_buf_ftl_limit     (mbx_buf_ftl_limit),
      .mbx_buf_fw_limit      (mbx_buf_fw_limit),
      .dm_buf_alloc_valid    (dm_buf_alloc_valid),
      .dm_buf_alloc_cont     (dm_buf_alloc_cont),
      .buf_dm_alloc_ready    (buf_dm_alloc_ready),
      .buf_dm_alloc_slot     (buf_dm_alloc_slot),
      .dm_buf_free_valid     (dm_buf_free_valid),
      .dm_buf_free           (dm_buf_free),
      .nvme_ftl_grant_valid  (nvme_ftl_grant_valid),
      .ftl_nvme_grant_ready  (ftl_nvme_grant_ready),
      .nvme_ftl_grant        (nvme_ftl_grant),
      .ftl_nvme_release_valid(ftl_nvme_release_valid),
      .nvme_ftl_release_ready(nvme_ftl_release_ready),
      .ftl_nvme_release      (ftl_nvme_release),
      .mbx_buf_fw_alloc_valid(mbx_buf_fw_alloc_valid),
      .buf_mbx_fw_alloc_ready(buf_mbx_fw_alloc_ready),
      .buf_mbx_fw_alloc_slot (buf_mbx_fw_alloc_slot),
      .mbx_buf_fw_free_valid (mbx_buf_fw_free_valid),
      .mbx_buf_fw_free       (mbx_buf_fw_free)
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
        $display("TEST FAIL slot_boot: watchdog after %0d cycles", cycle);
        $finish;
      end
    end
  end

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // IDLE UNITS
  initial begin
    ctrl_all_clear          = 1'b0;
    ctrl_all_quiesce        = 1'b0;
    ctrl_mbx_qcfg_ready     = 1'b0;
    arb_mbx_stat_inflight   = '0;
    parse_mbx_fwd_valid     = 1'b0;
    parse_mbx_fwd           = '0;
    parse_mbx_win_valid     = 1'b0;
    parse_mbx_win_data      = '0;
    cpl_mbx_fw_ready        = 1'b0;
    cpl_mbx_fw_result_valid = 1'b0;
    cpl_mbx_fw_refused      = 1'b0;
    src_valid               = '0;
    src_event               = '0;
    buf_mbx_win_req_ready   = 1'b0;
    buf_mbx_win_rdata_valid = 1'b0;
    buf_mbx_win_rdata       = '0;
    all_mbx_task_ready      = 1'b0;
    dm_mbx_task_done_valid  = 1'b0;
    dm_mbx_task_done        = '0;
    dm_mbx_aw_valid         = 1'b0;
    dm_mbx_aw_tag           = '0;
    wr_mbx_data_rsp_valid   = 1'b0;
    wr_mbx_data_rsp         = '0;
    ctrl_all_qcfg_valid     = 1'b0;
    ctrl_all_qcfg           = '0;
    parse_cpl_ctx_valid     = 1'b0;
    parse_cpl_ctx           = '0;
    dm_buf_alloc_valid      = 1'b0;
    dm_buf_alloc_cont       = 1'b0;
    dm_buf_free_valid       = 1'b0;
    dm_buf_free             = '0;
    ftl_nvme_release_valid  = 1'b0;
    ftl_nvme_release        = '0;
  end

  // GREEDY FTL
  // It takes every grant from the first cycle out of reset and never returns one.
  logic        [NUM_SLOTS-1:0] ftl_held;
  int unsigned                 ftl_grants;

  assign ftl_nvme_grant_ready = 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftl_held   <= '0;
      ftl_grants <= 0;
    end else if (nvme_ftl_grant_valid) begin
      if (ftl_held[nvme_ftl_grant]) fail($sformatf("slot %0d granted twice", nvme_ftl_grant));
      ftl_held[nvme_ftl_grant] <= 1'b1;
      ftl_grants <= ftl_grants + 1;
    end
  end

  // FIRMWARE
  logic [NUM_SLOTS-1:0] fw_held;

  task automatic read_check(input logic [15:0] addr, input logic [31:0] expected,
                            input string what);
    logic [31:0] data;
    logic [ 1:0] resp;
    m_read(addr, data, resp);
    if ((resp != AXI_RESP_OKAY) || (data != expected)) begin
      fail($sformatf("%s: read %h resp %0d, expected %h", what, data, resp, expected));
    end
  endtask

  task automatic write_check(input logic [15:0] addr, input logic [31:0] data, input string what);
    logic [1:0] resp;
    m_write(addr, data, 4'hF, resp);
    if (resp != AXI_RESP_OKAY) fail($sformatf("%s: write resp %0d", what, resp));
  endtask

  task automatic alloc(output int slot, input string what);
    logic [31:0] data;
    logic [ 1:0] resp;
    slot = -1;
    m_read(A_SLOT_ALLOC, data, resp);
    if (resp != AXI_RESP_OKAY) fail($sformatf("%s: SLOT_ALLOC resp %0d", what, resp));
    if (data[31]) begin
      slot = int'(data[SLOT_W-1:0]);
      if (data[30:SLOT_W] != '0) fail($sformatf("%s: SLOT_ALLOC reads %h", what, data));
      if (ftl_held[slot]) fail($sformatf("%s: slot %0d is held by the FTL", what, slot));
      if (fw_held[slot]) fail($sformatf("%s: slot %0d allocated twice", what, slot));
      fw_held[slot] = 1'b1;
    end else if (data != '0) begin
      fail($sformatf("%s: SLOT_ALLOC refusal reads %h", what, data));
    end
  endtask

  initial begin
    int slot;
    errors  = 0;
    fw_held = '0;
    m_init();
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // The FTL has taken all it may before firmware makes its first access.
    repeat (SETTLE_CYCLES) @(negedge clk);
    if (ftl_grants != FTL_LIMIT_RESET - FW_LIMIT_RESET) begin
      fail($sformatf(
           "FTL holds %0d grants after reset, expected %0d",
           ftl_grants,
           FTL_LIMIT_RESET - FW_LIMIT_RESET
           ));
    end
    read_check(A_FW_SLOT_LIMIT, 32'(FW_LIMIT_RESET), "FW_SLOT_LIMIT at reset");

    // Firmware sets the limit it already has and takes its slots for an Identify.
    write_check(A_FW_SLOT_LIMIT, 32'(FW_LIMIT_RESET), "FW_SLOT_LIMIT");
    for (int n = 0; n < FW_LIMIT_RESET; n++) begin
      alloc(slot, $sformatf("allocation %0d", n));
      if (slot < 0) fail($sformatf("allocation %0d refused with the FTL idle", n));
    end
    alloc(slot, "beyond the limit");
    if (slot >= 0) fail("allocation beyond FW_SLOT_LIMIT");
    read_check(A_SLOT_HELD, 32'(fw_held), "SLOT_HELD");

    repeat (SETTLE_CYCLES) @(negedge clk);
    if (ftl_grants != FTL_LIMIT_RESET - FW_LIMIT_RESET) begin
      fail($sformatf("FTL holds %0d grants with firmware at its limit", ftl_grants));
    end

    if (errors == 0) $display("TEST PASS slot_boot");
    else $display("TEST FAIL slot_boot: %0d errors", errors);
    $finish;
  end

endmodule
