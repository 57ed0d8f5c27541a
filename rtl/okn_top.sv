// Oakham-NVMe host-side NVMe command and data path.
module okn_top
  import okn_pkg::*;
#(
    parameter int unsigned NUM_IO_QUEUES = 128,
    parameter int unsigned NUM_CMD_TAGS = 1024,
    parameter int unsigned NUM_FETCH_TAGS = 64,
    parameter int unsigned NUM_DATA_READ_TAGS = 64,
    parameter int unsigned NUM_GROUPS = 64,
    parameter int unsigned NUM_SLOTS = 32,
    parameter int unsigned NUM_NAMESPACES = 16,
    localparam int unsigned NUM_QUEUES = NUM_IO_QUEUES + 1
) (
    input logic clk,
    input logic rst_n,

    // BAR0 SLAVE
    input  logic           host_bar_awvalid,
    output logic           bar_host_awready,
    input  axil_ax_t       host_bar_aw,
    input  logic           host_bar_wvalid,
    output logic           bar_host_wready,
    input  axil_w_t        host_bar_w,
    output logic           bar_host_bvalid,
    input  logic           host_bar_bready,
    output logic     [1:0] bar_host_bresp,
    input  logic           host_bar_arvalid,
    output logic           bar_host_arready,
    input  axil_ax_t       host_bar_ar,
    output logic           bar_host_rvalid,
    input  logic           host_bar_rready,
    output axil_r_t        bar_host_r,

    // HOST MEMORY MASTER
    output logic    dma_host_awvalid,
    input  logic    host_dma_awready,
    output axi_ax_t dma_host_aw,
    output logic    dma_host_wvalid,
    input  logic    host_dma_wready,
    output axi_w_t  dma_host_w,
    input  logic    host_dma_bvalid,
    output logic    dma_host_bready,
    input  axi_b_t  host_dma_b,
    output logic    dma_host_arvalid,
    input  logic    host_dma_arready,
    output axi_ax_t dma_host_ar,
    input  logic    host_dma_rvalid,
    output logic    dma_host_rready,
    input  axi_r_t  host_dma_r,

    // PCIE CONFIGURATION SPACE
    input logic pcie_intr_msix_enable,
    input logic pcie_intr_function_mask,

    // FIRMWARE MAILBOX SLAVE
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

    // FLASH TRANSLATION LAYER
    output logic         nvme_ftl_cmd_valid,
    input  logic         ftl_nvme_cmd_ready,
    output ftl_cmd_t     nvme_ftl_cmd,
    output logic         nvme_ftl_grant_valid,
    input  logic         ftl_nvme_grant_ready,
    output slot_t        nvme_ftl_grant,
    input  logic         ftl_nvme_rd_post_valid,
    output logic         nvme_ftl_rd_post_ready,
    input  ftl_rd_post_t ftl_nvme_rd_post,
    output logic         nvme_ftl_wr_post_valid,
    input  logic         ftl_nvme_wr_post_ready,
    output ftl_wr_post_t nvme_ftl_wr_post,
    input  logic         ftl_nvme_release_valid,
    output logic         nvme_ftl_release_ready,
    input  slot_t        ftl_nvme_release,
    input  logic         ftl_nvme_cpl_valid,
    output logic         nvme_ftl_cpl_ready,
    input  ftl_cpl_t     ftl_nvme_cpl,
    output logic         nvme_ftl_abort_req,
    input  logic         ftl_nvme_abort_ack,

    // STAGING BUFFER MEDIA PORT
    input  logic       ftl_buf_req_valid,
    output logic       buf_ftl_req_ready,
    input  media_req_t ftl_buf_req,
    output logic       buf_ftl_rdata_valid,
    output buf_row_t   buf_ftl_rdata
);

  // RESET
  logic rst_sync_n;
  logic port_enable_q;

  okn_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // Ports stay closed in the first cycle after reset, whatever the units drive.
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      port_enable_q <= 1'b0;
    end else begin
      port_enable_q <= 1'b1;
    end
  end

  // UNIT-SIDE PORT SIGNALS
  logic bar_host_awready_unit;
  logic bar_host_wready_unit;
  logic bar_host_bvalid_unit;
  logic bar_host_arready_unit;
  logic bar_host_rvalid_unit;
  logic dma_host_awvalid_unit;
  logic dma_host_wvalid_unit;
  logic dma_host_bready_unit;
  logic dma_host_arvalid_unit;
  logic dma_host_rready_unit;
  logic mbx_fw_awready_unit;
  logic mbx_fw_wready_unit;
  logic mbx_fw_bvalid_unit;
  logic mbx_fw_arready_unit;
  logic mbx_fw_rvalid_unit;
  logic mbx_fw_irq_unit;
  logic nvme_ftl_cmd_valid_unit;
  logic nvme_ftl_grant_valid_unit;
  logic nvme_ftl_rd_post_ready_unit;
  logic nvme_ftl_wr_post_valid_unit;
  logic nvme_ftl_release_ready_unit;
  logic nvme_ftl_cpl_ready_unit;
  logic nvme_ftl_abort_req_unit;
  logic buf_ftl_req_ready_unit;
  logic buf_ftl_rdata_valid_unit;

  assign bar_host_awready       = port_enable_q && bar_host_awready_unit;
  assign bar_host_wready        = port_enable_q && bar_host_wready_unit;
  assign bar_host_bvalid        = port_enable_q && bar_host_bvalid_unit;
  assign bar_host_arready       = port_enable_q && bar_host_arready_unit;
  assign bar_host_rvalid        = port_enable_q && bar_host_rvalid_unit;
  assign dma_host_awvalid       = port_enable_q && dma_host_awvalid_unit;
  assign dma_host_wvalid        = port_enable_q && dma_host_wvalid_unit;
  assign dma_host_bready        = port_enable_q && dma_host_bready_unit;
  assign dma_host_arvalid       = port_enable_q && dma_host_arvalid_unit;
  assign dma_host_rready        = port_enable_q && dma_host_rready_unit;
  assign mbx_fw_awready         = port_enable_q && mbx_fw_awready_unit;
  assign mbx_fw_wready          = port_enable_q && mbx_fw_wready_unit;
  assign mbx_fw_bvalid          = port_enable_q && mbx_fw_bvalid_unit;
  assign mbx_fw_arready         = port_enable_q && mbx_fw_arready_unit;
  assign mbx_fw_rvalid          = port_enable_q && mbx_fw_rvalid_unit;
  assign mbx_fw_irq             = port_enable_q && mbx_fw_irq_unit;
  assign nvme_ftl_cmd_valid     = port_enable_q && nvme_ftl_cmd_valid_unit;
  assign nvme_ftl_grant_valid   = port_enable_q && nvme_ftl_grant_valid_unit;
  assign nvme_ftl_rd_post_ready = port_enable_q && nvme_ftl_rd_post_ready_unit;
  assign nvme_ftl_wr_post_valid = port_enable_q && nvme_ftl_wr_post_valid_unit;
  assign nvme_ftl_release_ready = port_enable_q && nvme_ftl_release_ready_unit;
  assign nvme_ftl_cpl_ready     = port_enable_q && nvme_ftl_cpl_ready_unit;
  assign nvme_ftl_abort_req     = port_enable_q && nvme_ftl_abort_req_unit;
  assign buf_ftl_req_ready      = port_enable_q && buf_ftl_req_ready_unit;
  assign buf_ftl_rdata_valid    = port_enable_q && buf_ftl_rdata_valid_unit;

  // Inputs are masked the same way, so no unit sees a transfer the port refused.
  logic host_bar_awvalid_en;
  logic host_bar_wvalid_en;
  logic host_bar_bready_en;
  logic host_bar_arvalid_en;
  logic host_bar_rready_en;
  logic host_dma_awready_en;
  logic host_dma_wready_en;
  logic host_dma_bvalid_en;
  logic host_dma_arready_en;
  logic host_dma_rvalid_en;
  logic fw_mbx_awvalid_en;
  logic fw_mbx_wvalid_en;
  logic fw_mbx_bready_en;
  logic fw_mbx_arvalid_en;
  logic fw_mbx_rready_en;
  logic ftl_nvme_cmd_ready_en;
  logic ftl_nvme_grant_ready_en;
  logic ftl_nvme_rd_post_valid_en;
  logic ftl_nvme_wr_post_ready_en;
  logic ftl_nvme_release_valid_en;
  logic ftl_nvme_cpl_valid_en;
  logic ftl_buf_req_valid_en;

  assign host_bar_awvalid_en       = port_enable_q && host_bar_awvalid;
  assign host_bar_wvalid_en        = port_enable_q && host_bar_wvalid;
  assign host_bar_bready_en        = port_enable_q && host_bar_bready;
  assign host_bar_arvalid_en       = port_enable_q && host_bar_arvalid;
  assign host_bar_rready_en        = port_enable_q && host_bar_rready;
  assign host_dma_awready_en       = port_enable_q && host_dma_awready;
  assign host_dma_wready_en        = port_enable_q && host_dma_wready;
  assign host_dma_bvalid_en        = port_enable_q && host_dma_bvalid;
  assign host_dma_arready_en       = port_enable_q && host_dma_arready;
  assign host_dma_rvalid_en        = port_enable_q && host_dma_rvalid;
  assign fw_mbx_awvalid_en         = port_enable_q && fw_mbx_awvalid;
  assign fw_mbx_wvalid_en          = port_enable_q && fw_mbx_wvalid;
  assign fw_mbx_bready_en          = port_enable_q && fw_mbx_bready;
  assign fw_mbx_arvalid_en         = port_enable_q && fw_mbx_arvalid;
  assign fw_mbx_rready_en          = port_enable_q && fw_mbx_rready;
  assign ftl_nvme_cmd_ready_en     = port_enable_q && ftl_nvme_cmd_ready;
  assign ftl_nvme_grant_ready_en   = port_enable_q && ftl_nvme_grant_ready;
  assign ftl_nvme_rd_post_valid_en = port_enable_q && ftl_nvme_rd_post_valid;
  assign ftl_nvme_wr_post_ready_en = port_enable_q && ftl_nvme_wr_post_ready;
  assign ftl_nvme_release_valid_en = port_enable_q && ftl_nvme_release_valid;
  assign ftl_nvme_cpl_valid_en     = port_enable_q && ftl_nvme_cpl_valid;
  assign ftl_buf_req_valid_en      = port_enable_q && ftl_buf_req_valid;

  // CONTROL
  logic                                ctrl_all_run;
  logic                                ctrl_all_quiesce;
  logic                                ctrl_all_clear;
  logic                                ctrl_arb_wrr;
  logic                                ctrl_all_qcfg_valid;
  queue_cfg_t                          ctrl_all_qcfg;
  logic           [              31:0] bar_ctrl_cc;
  logic                                bar_ctrl_cc_write;
  logic           [              31:0] bar_ctrl_aqa;
  logic           [              63:0] bar_ctrl_asq;
  logic           [              63:0] bar_ctrl_acq;
  logic           [              31:0] ctrl_bar_csts;
  logic                                fetch_ctrl_fatal;
  logic                                cpl_ctrl_fatal;
  logic                                intr_ctrl_fatal;
  logic                                rd_ctrl_idle;
  logic                                wr_ctrl_idle;
  logic           [       CMD_TAG_W:0] arb_ctrl_inflight;
  logic                                arb_ctrl_stat_busy;
  logic           [       CMD_TAG_W:0] mbx_ctrl_fw_held;
  logic                                mbx_ctrl_reset_ack;
  logic                                mbx_ctrl_shutdown_ack;

  // CONFIGURATION FROM THE MAILBOX
  logic                                mbx_ctrl_qcfg_valid;
  logic                                ctrl_mbx_qcfg_ready;
  logic                                ctrl_mbx_qcfg_refused;
  queue_cfg_t                          mbx_ctrl_qcfg;
  arb_cfg_t                            mbx_arb_cfg;
  qid_t                                mbx_arb_stat_qid;
  logic           [       CMD_TAG_W:0] arb_mbx_stat_inflight;
  logic                                mbx_reg_cfg_valid;
  group_cfg_t                          mbx_reg_cfg;
  ns_entry_t      [NUM_NAMESPACES-1:0] mbx_parse_ns;
  logic                                mbx_intr_vec_cfg_valid;
  vec_cfg_t                            mbx_intr_vec_cfg;
  logic           [              31:0] mbx_intr_tick;
  logic           [          SLOT_W:0] mbx_buf_wr_limit;
  logic           [          SLOT_W:0] mbx_buf_ftl_limit;

  // EVENTS
  logic                                arb_mbx_event_valid;
  logic                                mbx_arb_event_ready;
  fw_event_t                           arb_mbx_event;
  logic                                ctrl_mbx_event_valid;
  logic                                mbx_ctrl_event_ready;
  fw_event_t                           ctrl_mbx_event;
  logic                                cpl_mbx_event_valid;
  logic                                mbx_cpl_event_ready;
  fw_event_t                           cpl_mbx_event;

  // DOORBELLS, QUEUE POINTERS, MSI-X ACCESS
  logic                                bar_arb_db_valid;
  logic                                arb_bar_db_ready;
  doorbell_t                           bar_arb_db;
  qptr_t          [    NUM_QUEUES-1:0] arb_cpl_cq_head;
  qptr_t          [    NUM_QUEUES-1:0] cpl_arb_cq_tail;
  qptr_t          [    NUM_QUEUES-1:0] parse_cpl_sq_head;
  logic                                bar_intr_req_valid;
  logic                                intr_bar_req_ready;
  msix_access_t                        bar_intr_req;
  logic                                intr_bar_rdata_valid;
  logic           [              31:0] intr_bar_rdata;

  // ADMISSION, REGULATION, FETCH
  logic                                arb_fetch_admit_valid;
  admit_t                              arb_fetch_admit;
  logic                                fetch_arb_fetched_valid;
  fetched_t                            fetch_arb_fetched;
  logic                                arb_reg_admit_valid;
  group_admit_t                        arb_reg_admit;
  logic                                arb_reg_charge_valid;
  group_charge_t                       arb_reg_charge;
  logic           [    NUM_GROUPS-1:0] reg_arb_open;
  admit_cnt_t     [    NUM_GROUPS-1:0] reg_arb_allow;
  okn_time_t                           reg_all_time;
  logic                                fetch_parse_sqe_valid;
  fetched_sqe_t                        fetch_parse_sqe;
  logic                                parse_fetch_done_valid;
  fetch_tag_t                          parse_fetch_done;
  logic                                parse_arb_charge_valid;
  charge_t                             parse_arb_charge;

  // DISPATCH
  logic                                parse_all_xfer_valid;
  xfer_dispatch_t                      parse_all_xfer;
  logic                                parse_cpl_ctx_valid;
  cpl_dispatch_t                       parse_cpl_ctx;
  logic                                parse_mbx_fwd_valid;
  logic                                mbx_parse_fwd_ready;
  cmd_tag_t                            parse_mbx_fwd;
  logic                                parse_cpl_err_valid;
  logic                                cpl_parse_err_ready;
  tag_status_t                         parse_cpl_err;
  logic                                parse_dm_write_valid;
  logic                                dm_parse_write_ready;
  cmd_tag_t                            parse_dm_write;
  logic                                mbx_parse_win_valid;
  cmd_tag_t                            mbx_parse_win_tag;
  logic           [               3:0] mbx_parse_win_dword;
  logic                                parse_mbx_win_valid;
  logic           [              31:0] parse_mbx_win_data;

  // COMPLETION
  logic                                dm_cpl_done_valid;
  tag_status_t                         dm_cpl_done;
  logic                                cpl_dm_cancel_valid;
  cmd_tag_t                            cpl_dm_cancel;
  logic                                mbx_cpl_fw_valid;
  logic                                cpl_mbx_fw_ready;
  fw_cpl_t                             mbx_cpl_fw;
  logic                                cpl_mbx_fw_result_valid;
  logic                                cpl_mbx_fw_refused;
  logic                                cpl_intr_cqe_valid;
  vec_t                                cpl_intr_cqe_vector;
  logic                                cpl_all_release_valid;
  tag_release_t                        cpl_all_release;

  // FIRMWARE DATA
  logic           [          SLOT_W:0] mbx_buf_fw_limit;
  logic                                mbx_buf_fw_alloc_valid;
  logic                                buf_mbx_fw_alloc_ready;
  slot_t                               buf_mbx_fw_alloc_slot;
  logic                                mbx_buf_fw_free_valid;
  slot_t                               mbx_buf_fw_free;
  logic                                mbx_buf_win_req_valid;
  logic                                buf_mbx_win_req_ready;
  media_req_t                          mbx_buf_win_req;
  logic                                buf_mbx_win_rdata_valid;
  buf_row_t                            buf_mbx_win_rdata;
  logic                                mbx_all_task_valid;
  logic                                all_mbx_task_ready;
  fw_task_t                            mbx_all_task;
  logic                                dm_mbx_task_ready;
  logic                                dm_mbx_task_done_valid;
  tag_status_t                         dm_mbx_task_done;
  logic                                dm_mbx_aw_valid;
  logic                                mbx_prp_task_valid;
  logic                                prp_mbx_task_ready;
  fw_task_t                            mbx_prp_task;
  logic                                prp_mbx_window_valid;
  cmd_tag_t                            prp_mbx_window_tag;

  // PRP ENGINE
  logic                                dm_prp_req_valid;
  logic                                prp_dm_req_ready;
  prp_req_t                            dm_prp_req;
  logic                                prp_dm_rsp_valid;
  logic                                dm_prp_rsp_ready;
  prp_rsp_t                            prp_dm_rsp;

  // STAGING BUFFER HOST SIDE
  logic                                dm_buf_req_valid;
  logic                                buf_dm_req_ready;
  buf_host_req_t                       dm_buf_req;
  logic                                buf_dm_rdata_valid;
  buf_row_t                            buf_dm_rdata;
  logic                                dm_buf_alloc_valid;
  logic                                dm_buf_alloc_cont;
  logic                                buf_dm_alloc_ready;
  slot_t                               buf_dm_alloc_slot;
  logic                                dm_buf_free_valid;
  slot_t                               dm_buf_free;

  // HOST MEMORY READ SOURCES
  logic                                fetch_rd_req_valid;
  logic                                rd_fetch_req_ready;
  rd_req_t                             fetch_rd_req;
  logic                                rd_fetch_rsp_valid;
  logic                                fetch_rd_rsp_ready;
  rd_rsp_t                             rd_fetch_rsp;
  logic                                prp_rd_req_valid;
  logic                                rd_prp_req_ready;
  rd_req_t                             prp_rd_req;
  logic                                rd_prp_rsp_valid;
  logic                                prp_rd_rsp_ready;
  rd_rsp_t                             rd_prp_rsp;
  logic                                dm_rd_req_valid;
  logic                                rd_dm_req_ready;
  rd_req_t                             dm_rd_req;
  logic                                rd_dm_rsp_valid;
  logic                                dm_rd_rsp_ready;
  rd_rsp_t                             rd_dm_rsp;

  // HOST MEMORY WRITE SOURCES
  logic                                dm_wr_req_valid;
  logic                                wr_dm_req_ready;
  wr_req_t                             dm_wr_req;
  logic                                dm_wr_beat_valid;
  logic                                wr_dm_beat_ready;
  wr_beat_t                            dm_wr_beat;
  logic                                cpl_wr_req_valid;
  logic                                wr_cpl_req_ready;
  wr_req_t                             cpl_wr_req;
  logic                                cpl_wr_beat_valid;
  logic                                wr_cpl_beat_ready;
  wr_beat_t                            cpl_wr_beat;
  logic                                intr_wr_req_valid;
  logic                                wr_intr_req_ready;
  wr_req_t                             intr_wr_req;
  logic                                intr_wr_beat_valid;
  logic                                wr_intr_beat_ready;
  wr_beat_t                            intr_wr_beat;
  logic                                wr_cpl_data_rsp_valid;
  wr_rsp_t                             wr_cpl_data_rsp;
  logic                                wr_cpl_cqe_rsp_valid;
  wr_rsp_t                             wr_cpl_cqe_rsp;
  logic                                wr_intr_rsp_valid;
  wr_rsp_t                             wr_intr_rsp;

  // REGISTERS AND DOORBELLS
  okn_bar_regs #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_bar_regs (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .host_bar_awvalid    (host_bar_awvalid_en),
      .bar_host_awready    (bar_host_awready_unit),
      .host_bar_aw         (host_bar_aw),
      .host_bar_wvalid     (host_bar_wvalid_en),
      .bar_host_wready     (bar_host_wready_unit),
      .host_bar_w          (host_bar_w),
      .bar_host_bvalid     (bar_host_bvalid_unit),
      .host_bar_bready     (host_bar_bready_en),
      .bar_host_bresp      (bar_host_bresp),
      .host_bar_arvalid    (host_bar_arvalid_en),
      .bar_host_arready    (bar_host_arready_unit),
      .host_bar_ar         (host_bar_ar),
      .bar_host_rvalid     (bar_host_rvalid_unit),
      .host_bar_rready     (host_bar_rready_en),
      .bar_host_r          (bar_host_r),
      .bar_ctrl_cc         (bar_ctrl_cc),
      .bar_ctrl_cc_write   (bar_ctrl_cc_write),
      .bar_ctrl_aqa        (bar_ctrl_aqa),
      .bar_ctrl_asq        (bar_ctrl_asq),
      .bar_ctrl_acq        (bar_ctrl_acq),
      .ctrl_bar_csts       (ctrl_bar_csts),
      .bar_arb_db_valid    (bar_arb_db_valid),
      .arb_bar_db_ready    (arb_bar_db_ready),
      .bar_arb_db          (bar_arb_db),
      .bar_intr_req_valid  (bar_intr_req_valid),
      .intr_bar_req_ready  (intr_bar_req_ready),
      .bar_intr_req        (bar_intr_req),
      .intr_bar_rdata_valid(intr_bar_rdata_valid),
      .intr_bar_rdata      (intr_bar_rdata)
  );

  okn_ctrl_fsm u_ctrl_fsm (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .bar_ctrl_cc          (bar_ctrl_cc),
      .bar_ctrl_cc_write    (bar_ctrl_cc_write),
      .bar_ctrl_aqa         (bar_ctrl_aqa),
      .bar_ctrl_asq         (bar_ctrl_asq),
      .bar_ctrl_acq         (bar_ctrl_acq),
      .ctrl_bar_csts        (ctrl_bar_csts),
      .mbx_ctrl_qcfg_valid  (mbx_ctrl_qcfg_valid),
      .ctrl_mbx_qcfg_ready  (ctrl_mbx_qcfg_ready),
      .ctrl_mbx_qcfg_refused(ctrl_mbx_qcfg_refused),
      .arb_ctrl_stat_busy   (arb_ctrl_stat_busy),
      .mbx_ctrl_qcfg        (mbx_ctrl_qcfg),
      .ctrl_all_qcfg_valid  (ctrl_all_qcfg_valid),
      .ctrl_all_qcfg        (ctrl_all_qcfg),
      .ctrl_all_run         (ctrl_all_run),
      .ctrl_all_quiesce     (ctrl_all_quiesce),
      .ctrl_all_clear       (ctrl_all_clear),
      .ctrl_arb_wrr         (ctrl_arb_wrr),
      .fetch_ctrl_fatal     (fetch_ctrl_fatal),
      .cpl_ctrl_fatal       (cpl_ctrl_fatal),
      .intr_ctrl_fatal      (intr_ctrl_fatal),
      .rd_ctrl_idle         (rd_ctrl_idle),
      .wr_ctrl_idle         (wr_ctrl_idle),
      .arb_ctrl_inflight    (arb_ctrl_inflight),
      .mbx_ctrl_fw_held     (mbx_ctrl_fw_held),
      .nvme_ftl_abort_req   (nvme_ftl_abort_req_unit),
      .ftl_nvme_abort_ack   (ftl_nvme_abort_ack),
      .mbx_ctrl_reset_ack   (mbx_ctrl_reset_ack),
      .mbx_ctrl_shutdown_ack(mbx_ctrl_shutdown_ack),
      .ctrl_mbx_event_valid (ctrl_mbx_event_valid),
      .mbx_ctrl_event_ready (mbx_ctrl_event_ready),
      .ctrl_mbx_event       (ctrl_mbx_event)
  );

  // FIRMWARE MAILBOX
  okn_fw_mailbox #(
      .NUM_QUEUES    (NUM_QUEUES),
      .NUM_CMD_TAGS  (NUM_CMD_TAGS),
      .NUM_GROUPS    (NUM_GROUPS),
      .NUM_NAMESPACES(NUM_NAMESPACES),
      .NUM_SLOTS     (NUM_SLOTS)
  ) u_fw_mailbox (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .ctrl_all_quiesce       (ctrl_all_quiesce),
      .ctrl_all_clear         (ctrl_all_clear),
      .fw_mbx_awvalid         (fw_mbx_awvalid_en),
      .mbx_fw_awready         (mbx_fw_awready_unit),
      .fw_mbx_aw              (fw_mbx_aw),
      .fw_mbx_wvalid          (fw_mbx_wvalid_en),
      .mbx_fw_wready          (mbx_fw_wready_unit),
      .fw_mbx_w               (fw_mbx_w),
      .mbx_fw_bvalid          (mbx_fw_bvalid_unit),
      .fw_mbx_bready          (fw_mbx_bready_en),
      .mbx_fw_bresp           (mbx_fw_bresp),
      .fw_mbx_arvalid         (fw_mbx_arvalid_en),
      .mbx_fw_arready         (mbx_fw_arready_unit),
      .fw_mbx_ar              (fw_mbx_ar),
      .mbx_fw_rvalid          (mbx_fw_rvalid_unit),
      .fw_mbx_rready          (fw_mbx_rready_en),
      .mbx_fw_r               (mbx_fw_r),
      .mbx_fw_irq             (mbx_fw_irq_unit),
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
      .arb_mbx_event_valid    (arb_mbx_event_valid),
      .mbx_arb_event_ready    (mbx_arb_event_ready),
      .arb_mbx_event          (arb_mbx_event),
      .ctrl_mbx_event_valid   (ctrl_mbx_event_valid),
      .mbx_ctrl_event_ready   (mbx_ctrl_event_ready),
      .ctrl_mbx_event         (ctrl_mbx_event),
      .cpl_mbx_event_valid    (cpl_mbx_event_valid),
      .mbx_cpl_event_ready    (mbx_cpl_event_ready),
      .cpl_mbx_event          (cpl_mbx_event),
      .mbx_ctrl_reset_ack     (mbx_ctrl_reset_ack),
      .mbx_ctrl_shutdown_ack  (mbx_ctrl_shutdown_ack),
      .mbx_ctrl_fw_held       (mbx_ctrl_fw_held),
      .ctrl_all_qcfg_valid    (ctrl_all_qcfg_valid),
      .ctrl_all_qcfg          (ctrl_all_qcfg),
      .parse_cpl_ctx_valid    (parse_cpl_ctx_valid),
      .parse_cpl_ctx          (parse_cpl_ctx),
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
      .mbx_prp_task_valid     (mbx_prp_task_valid),
      .prp_mbx_task_ready     (prp_mbx_task_ready),
      .mbx_prp_task           (mbx_prp_task),
      .prp_mbx_window_valid   (prp_mbx_window_valid),
      .prp_mbx_window_tag     (prp_mbx_window_tag),
      .mbx_all_task_valid     (mbx_all_task_valid),
      .all_mbx_task_ready     (all_mbx_task_ready),
      .mbx_all_task           (mbx_all_task),
      .dm_mbx_task_done_valid (dm_mbx_task_done_valid),
      .dm_mbx_task_done       (dm_mbx_task_done),
      .dm_mbx_aw_valid        (dm_mbx_aw_valid),
      .dm_mbx_aw_tag          (dm_wr_req.tag),
      .wr_mbx_data_rsp_valid  (wr_cpl_data_rsp_valid),
      .wr_mbx_data_rsp        (wr_cpl_data_rsp)
  );

  // FIRMWARE TASK DISPATCH
  assign all_mbx_task_ready = dm_mbx_task_ready;
  assign dm_mbx_aw_valid = dm_wr_req_valid && wr_dm_req_ready;

  // QUEUE STATE AND ARBITRATION
  okn_queue_arb #(
      .NUM_QUEUES  (NUM_QUEUES),
      .NUM_CMD_TAGS(NUM_CMD_TAGS),
      .NUM_GROUPS  (NUM_GROUPS)
  ) u_queue_arb (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .ctrl_all_run           (ctrl_all_run),
      .ctrl_all_clear         (ctrl_all_clear),
      .ctrl_arb_wrr           (ctrl_arb_wrr),
      .ctrl_all_qcfg_valid    (ctrl_all_qcfg_valid),
      .ctrl_all_qcfg          (ctrl_all_qcfg),
      .mbx_arb_cfg            (mbx_arb_cfg),
      .bar_arb_db_valid       (bar_arb_db_valid),
      .arb_bar_db_ready       (arb_bar_db_ready),
      .bar_arb_db             (bar_arb_db),
      .arb_mbx_event_valid    (arb_mbx_event_valid),
      .mbx_arb_event_ready    (mbx_arb_event_ready),
      .arb_mbx_event          (arb_mbx_event),
      .cpl_arb_cq_tail        (cpl_arb_cq_tail),
      .arb_cpl_cq_head        (arb_cpl_cq_head),
      .arb_fetch_admit_valid  (arb_fetch_admit_valid),
      .arb_fetch_admit        (arb_fetch_admit),
      .fetch_arb_fetched_valid(fetch_arb_fetched_valid),
      .fetch_arb_fetched      (fetch_arb_fetched),
      .cpl_all_release_valid  (cpl_all_release_valid),
      .cpl_all_release        (cpl_all_release),
      .parse_arb_charge_valid (parse_arb_charge_valid),
      .parse_arb_charge       (parse_arb_charge),
      .arb_reg_admit_valid    (arb_reg_admit_valid),
      .arb_reg_admit          (arb_reg_admit),
      .arb_reg_charge_valid   (arb_reg_charge_valid),
      .arb_reg_charge         (arb_reg_charge),
      .reg_arb_open           (reg_arb_open),
      .reg_arb_allow          (reg_arb_allow),
      .mbx_arb_stat_qid       (mbx_arb_stat_qid),
      .arb_mbx_stat_inflight  (arb_mbx_stat_inflight),
      .arb_ctrl_inflight      (arb_ctrl_inflight),
      .arb_ctrl_stat_busy     (arb_ctrl_stat_busy)
  );

  // RATE REGULATORS
  okn_regulator #(
      .NUM_GROUPS(NUM_GROUPS)
  ) u_regulator (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .ctrl_all_clear      (ctrl_all_clear),
      .mbx_reg_cfg_valid   (mbx_reg_cfg_valid),
      .mbx_reg_cfg         (mbx_reg_cfg),
      .arb_reg_admit_valid (arb_reg_admit_valid),
      .arb_reg_admit       (arb_reg_admit),
      .arb_reg_charge_valid(arb_reg_charge_valid),
      .arb_reg_charge      (arb_reg_charge),
      .reg_arb_open        (reg_arb_open),
      .reg_arb_allow       (reg_arb_allow),
      .reg_all_time        (reg_all_time)
  );

  // SQE FETCH
  okn_sqe_fetch #(
      .NUM_QUEUES    (NUM_QUEUES),
      .NUM_CMD_TAGS  (NUM_CMD_TAGS),
      .NUM_FETCH_TAGS(NUM_FETCH_TAGS)
  ) u_sqe_fetch (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .ctrl_all_quiesce       (ctrl_all_quiesce),
      .ctrl_all_clear         (ctrl_all_clear),
      .ctrl_all_qcfg_valid    (ctrl_all_qcfg_valid),
      .ctrl_all_qcfg          (ctrl_all_qcfg),
      .arb_fetch_admit_valid  (arb_fetch_admit_valid),
      .arb_fetch_admit        (arb_fetch_admit),
      .fetch_arb_fetched_valid(fetch_arb_fetched_valid),
      .fetch_arb_fetched      (fetch_arb_fetched),
      .fetch_rd_req_valid     (fetch_rd_req_valid),
      .rd_fetch_req_ready     (rd_fetch_req_ready),
      .fetch_rd_req           (fetch_rd_req),
      .rd_fetch_rsp_valid     (rd_fetch_rsp_valid),
      .fetch_rd_rsp_ready     (fetch_rd_rsp_ready),
      .rd_fetch_rsp           (rd_fetch_rsp),
      .fetch_parse_sqe_valid  (fetch_parse_sqe_valid),
      .fetch_parse_sqe        (fetch_parse_sqe),
      .parse_fetch_done_valid (parse_fetch_done_valid),
      .parse_fetch_done       (parse_fetch_done),
      .cpl_all_release_valid  (cpl_all_release_valid),
      .cpl_all_release        (cpl_all_release),
      .fetch_ctrl_fatal       (fetch_ctrl_fatal)
  );

  // PARSE AND DISPATCH
  okn_parse #(
      .NUM_QUEUES    (NUM_QUEUES),
      .NUM_CMD_TAGS  (NUM_CMD_TAGS),
      .NUM_NAMESPACES(NUM_NAMESPACES)
  ) u_parse (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .ctrl_all_clear        (ctrl_all_clear),
      .ctrl_all_qcfg_valid   (ctrl_all_qcfg_valid),
      .ctrl_all_qcfg         (ctrl_all_qcfg),
      .mbx_parse_ns          (mbx_parse_ns),
      .fetch_parse_sqe_valid (fetch_parse_sqe_valid),
      .fetch_parse_sqe       (fetch_parse_sqe),
      .parse_fetch_done_valid(parse_fetch_done_valid),
      .parse_fetch_done      (parse_fetch_done),
      .parse_cpl_sq_head     (parse_cpl_sq_head),
      .parse_arb_charge_valid(parse_arb_charge_valid),
      .parse_arb_charge      (parse_arb_charge),
      .mbx_parse_win_valid   (mbx_parse_win_valid),
      .mbx_parse_win_tag     (mbx_parse_win_tag),
      .mbx_parse_win_dword   (mbx_parse_win_dword),
      .parse_mbx_win_valid   (parse_mbx_win_valid),
      .parse_mbx_win_data    (parse_mbx_win_data),
      .parse_all_xfer_valid  (parse_all_xfer_valid),
      .parse_all_xfer        (parse_all_xfer),
      .parse_cpl_ctx_valid   (parse_cpl_ctx_valid),
      .parse_cpl_ctx         (parse_cpl_ctx),
      .nvme_ftl_cmd_valid    (nvme_ftl_cmd_valid_unit),
      .ftl_nvme_cmd_ready    (ftl_nvme_cmd_ready_en),
      .nvme_ftl_cmd          (nvme_ftl_cmd),
      .parse_mbx_fwd_valid   (parse_mbx_fwd_valid),
      .mbx_parse_fwd_ready   (mbx_parse_fwd_ready),
      .parse_mbx_fwd         (parse_mbx_fwd),
      .parse_cpl_err_valid   (parse_cpl_err_valid),
      .cpl_parse_err_ready   (cpl_parse_err_ready),
      .parse_cpl_err         (parse_cpl_err),
      .parse_dm_write_valid  (parse_dm_write_valid),
      .dm_parse_write_ready  (dm_parse_write_ready),
      .parse_dm_write        (parse_dm_write)
  );

  // PRP ENGINE
  okn_prp #(
      .NUM_CMD_TAGS(NUM_CMD_TAGS)
  ) u_prp (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .ctrl_all_quiesce      (ctrl_all_quiesce),
      .ctrl_all_clear        (ctrl_all_clear),
      .parse_all_xfer_valid  (parse_all_xfer_valid),
      .parse_all_xfer        (parse_all_xfer),
      .mbx_prp_task_valid    (mbx_prp_task_valid),
      .prp_mbx_task_ready    (prp_mbx_task_ready),
      .mbx_prp_task          (mbx_prp_task),
      .prp_mbx_window_valid  (prp_mbx_window_valid),
      .prp_mbx_window_tag    (prp_mbx_window_tag),
      .dm_prp_task_done_valid(dm_mbx_task_done_valid),
      .dm_prp_task_done_tag  (dm_mbx_task_done.tag),
      .dm_prp_done_valid     (dm_cpl_done_valid),
      .dm_prp_done_tag       (dm_cpl_done.tag),
      .dm_prp_req_valid      (dm_prp_req_valid),
      .prp_dm_req_ready      (prp_dm_req_ready),
      .dm_prp_req            (dm_prp_req),
      .prp_dm_rsp_valid      (prp_dm_rsp_valid),
      .dm_prp_rsp_ready      (dm_prp_rsp_ready),
      .prp_dm_rsp            (prp_dm_rsp),
      .prp_rd_req_valid      (prp_rd_req_valid),
      .rd_prp_req_ready      (rd_prp_req_ready),
      .prp_rd_req            (prp_rd_req),
      .rd_prp_rsp_valid      (rd_prp_rsp_valid),
      .prp_rd_rsp_ready      (prp_rd_rsp_ready),
      .rd_prp_rsp            (rd_prp_rsp)
  );

  // DATA MOVER
  okn_data_mover #(
      .NUM_CMD_TAGS      (NUM_CMD_TAGS),
      .NUM_DATA_READ_TAGS(NUM_DATA_READ_TAGS),
      .NUM_GROUPS        (NUM_GROUPS)
  ) u_data_mover (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .ctrl_all_quiesce      (ctrl_all_quiesce),
      .ctrl_all_clear        (ctrl_all_clear),
      .parse_all_xfer_valid  (parse_all_xfer_valid),
      .parse_all_xfer        (parse_all_xfer),
      .parse_dm_write_valid  (parse_dm_write_valid),
      .dm_parse_write_ready  (dm_parse_write_ready),
      .parse_dm_write        (parse_dm_write),
      .ftl_nvme_rd_post_valid(ftl_nvme_rd_post_valid_en),
      .nvme_ftl_rd_post_ready(nvme_ftl_rd_post_ready_unit),
      .ftl_nvme_rd_post      (ftl_nvme_rd_post),
      .nvme_ftl_wr_post_valid(nvme_ftl_wr_post_valid_unit),
      .ftl_nvme_wr_post_ready(ftl_nvme_wr_post_ready_en),
      .nvme_ftl_wr_post      (nvme_ftl_wr_post),
      .cpl_dm_cancel_valid   (cpl_dm_cancel_valid),
      .cpl_dm_cancel         (cpl_dm_cancel),
      .ftl_nvme_cpl_valid    (ftl_nvme_cpl_valid_en),
      .nvme_ftl_cpl_ready    (nvme_ftl_cpl_ready_unit),
      .ftl_nvme_cpl_tag      (ftl_nvme_cpl.tag),
      .dm_prp_req_valid      (dm_prp_req_valid),
      .prp_dm_req_ready      (prp_dm_req_ready),
      .dm_prp_req            (dm_prp_req),
      .prp_dm_rsp_valid      (prp_dm_rsp_valid),
      .dm_prp_rsp_ready      (dm_prp_rsp_ready),
      .prp_dm_rsp            (prp_dm_rsp),
      .dm_rd_req_valid       (dm_rd_req_valid),
      .rd_dm_req_ready       (rd_dm_req_ready),
      .dm_rd_req             (dm_rd_req),
      .rd_dm_rsp_valid       (rd_dm_rsp_valid),
      .dm_rd_rsp_ready       (dm_rd_rsp_ready),
      .rd_dm_rsp             (rd_dm_rsp),
      .dm_wr_req_valid       (dm_wr_req_valid),
      .wr_dm_req_ready       (wr_dm_req_ready),
      .dm_wr_req             (dm_wr_req),
      .dm_wr_beat_valid      (dm_wr_beat_valid),
      .wr_dm_beat_ready      (wr_dm_beat_ready),
      .dm_wr_beat            (dm_wr_beat),
      .dm_buf_req_valid      (dm_buf_req_valid),
      .buf_dm_req_ready      (buf_dm_req_ready),
      .dm_buf_req            (dm_buf_req),
      .buf_dm_rdata_valid    (buf_dm_rdata_valid),
      .buf_dm_rdata          (buf_dm_rdata),
      .dm_buf_alloc_valid    (dm_buf_alloc_valid),
      .dm_buf_alloc_cont     (dm_buf_alloc_cont),
      .buf_dm_alloc_ready    (buf_dm_alloc_ready),
      .buf_dm_alloc_slot     (buf_dm_alloc_slot),
      .dm_buf_free_valid     (dm_buf_free_valid),
      .dm_buf_free           (dm_buf_free),
      .dm_cpl_done_valid     (dm_cpl_done_valid),
      .dm_cpl_done           (dm_cpl_done),
      .mbx_dm_task_valid     (mbx_all_task_valid),
      .dm_mbx_task_ready     (dm_mbx_task_ready),
      .mbx_dm_task           (mbx_all_task),
      .dm_mbx_task_done_valid(dm_mbx_task_done_valid),
      .dm_mbx_task_done      (dm_mbx_task_done)
  );

  // STAGING BUFFER
  okn_stage_buf #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_stage_buf (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .ctrl_all_clear         (ctrl_all_clear),
      .mbx_buf_wr_limit       (mbx_buf_wr_limit),
      .mbx_buf_ftl_limit      (mbx_buf_ftl_limit),
      .mbx_buf_fw_limit       (mbx_buf_fw_limit),
      .dm_buf_req_valid       (dm_buf_req_valid),
      .buf_dm_req_ready       (buf_dm_req_ready),
      .dm_buf_req             (dm_buf_req),
      .buf_dm_rdata_valid     (buf_dm_rdata_valid),
      .buf_dm_rdata           (buf_dm_rdata),
      .dm_buf_alloc_valid     (dm_buf_alloc_valid),
      .dm_buf_alloc_cont      (dm_buf_alloc_cont),
      .buf_dm_alloc_ready     (buf_dm_alloc_ready),
      .buf_dm_alloc_slot      (buf_dm_alloc_slot),
      .dm_buf_free_valid      (dm_buf_free_valid),
      .dm_buf_free            (dm_buf_free),
      .nvme_ftl_grant_valid   (nvme_ftl_grant_valid_unit),
      .ftl_nvme_grant_ready   (ftl_nvme_grant_ready_en),
      .nvme_ftl_grant         (nvme_ftl_grant),
      .ftl_nvme_release_valid (ftl_nvme_release_valid_en),
      .nvme_ftl_release_ready (nvme_ftl_release_ready_unit),
      .ftl_nvme_release       (ftl_nvme_release),
      .ftl_buf_req_valid      (ftl_buf_req_valid_en),
      .buf_ftl_req_ready      (buf_ftl_req_ready_unit),
      .ftl_buf_req            (ftl_buf_req),
      .buf_ftl_rdata_valid    (buf_ftl_rdata_valid_unit),
      .buf_ftl_rdata          (buf_ftl_rdata),
      .mbx_buf_fw_alloc_valid (mbx_buf_fw_alloc_valid),
      .buf_mbx_fw_alloc_ready (buf_mbx_fw_alloc_ready),
      .buf_mbx_fw_alloc_slot  (buf_mbx_fw_alloc_slot),
      .mbx_buf_fw_free_valid  (mbx_buf_fw_free_valid),
      .mbx_buf_fw_free        (mbx_buf_fw_free),
      .mbx_buf_win_req_valid  (mbx_buf_win_req_valid),
      .buf_mbx_win_req_ready  (buf_mbx_win_req_ready),
      .mbx_buf_win_req        (mbx_buf_win_req),
      .buf_mbx_win_rdata_valid(buf_mbx_win_rdata_valid),
      .buf_mbx_win_rdata      (buf_mbx_win_rdata)
  );

  // COMPLETION
  okn_cpl #(
      .NUM_QUEUES  (NUM_QUEUES),
      .NUM_CMD_TAGS(NUM_CMD_TAGS)
  ) u_cpl (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .ctrl_all_quiesce       (ctrl_all_quiesce),
      .ctrl_all_clear         (ctrl_all_clear),
      .ctrl_all_qcfg_valid    (ctrl_all_qcfg_valid),
      .ctrl_all_qcfg          (ctrl_all_qcfg),
      .parse_cpl_ctx_valid    (parse_cpl_ctx_valid),
      .parse_cpl_ctx          (parse_cpl_ctx),
      .parse_cpl_sq_head      (parse_cpl_sq_head),
      .arb_cpl_cq_head        (arb_cpl_cq_head),
      .cpl_arb_cq_tail        (cpl_arb_cq_tail),
      .ftl_nvme_cpl_valid     (ftl_nvme_cpl_valid_en),
      .nvme_ftl_cpl_ready     (nvme_ftl_cpl_ready_unit),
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

  // INTERRUPTS
  okn_intr #(
      .NUM_VECTORS(NUM_QUEUES)
  ) u_intr (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .ctrl_all_clear         (ctrl_all_clear),
      .pcie_intr_msix_enable  (pcie_intr_msix_enable),
      .pcie_intr_function_mask(pcie_intr_function_mask),
      .bar_intr_req_valid     (bar_intr_req_valid),
      .intr_bar_req_ready     (intr_bar_req_ready),
      .bar_intr_req           (bar_intr_req),
      .intr_bar_rdata_valid   (intr_bar_rdata_valid),
      .intr_bar_rdata         (intr_bar_rdata),
      .cpl_intr_cqe_valid     (cpl_intr_cqe_valid),
      .cpl_intr_cqe_vector    (cpl_intr_cqe_vector),
      .mbx_intr_vec_cfg_valid (mbx_intr_vec_cfg_valid),
      .mbx_intr_vec_cfg       (mbx_intr_vec_cfg),
      .mbx_intr_tick          (mbx_intr_tick),
      .intr_wr_req_valid      (intr_wr_req_valid),
      .wr_intr_req_ready      (wr_intr_req_ready),
      .intr_wr_req            (intr_wr_req),
      .intr_wr_beat_valid     (intr_wr_beat_valid),
      .wr_intr_beat_ready     (wr_intr_beat_ready),
      .intr_wr_beat           (intr_wr_beat),
      .wr_intr_rsp_valid      (wr_intr_rsp_valid),
      .wr_intr_rsp            (wr_intr_rsp),
      .intr_ctrl_fatal        (intr_ctrl_fatal)
  );

  // HOST MEMORY PORT
  okn_axi_rd_mux u_axi_rd_mux (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .ctrl_all_quiesce  (ctrl_all_quiesce),
      .fetch_rd_req_valid(fetch_rd_req_valid),
      .rd_fetch_req_ready(rd_fetch_req_ready),
      .fetch_rd_req      (fetch_rd_req),
      .rd_fetch_rsp_valid(rd_fetch_rsp_valid),
      .fetch_rd_rsp_ready(fetch_rd_rsp_ready),
      .rd_fetch_rsp      (rd_fetch_rsp),
      .prp_rd_req_valid  (prp_rd_req_valid),
      .rd_prp_req_ready  (rd_prp_req_ready),
      .prp_rd_req        (prp_rd_req),
      .rd_prp_rsp_valid  (rd_prp_rsp_valid),
      .prp_rd_rsp_ready  (prp_rd_rsp_ready),
      .rd_prp_rsp        (rd_prp_rsp),
      .dm_rd_req_valid   (dm_rd_req_valid),
      .rd_dm_req_ready   (rd_dm_req_ready),
      .dm_rd_req         (dm_rd_req),
      .rd_dm_rsp_valid   (rd_dm_rsp_valid),
      .dm_rd_rsp_ready   (dm_rd_rsp_ready),
      .rd_dm_rsp         (rd_dm_rsp),
      .dma_host_arvalid  (dma_host_arvalid_unit),
      .host_dma_arready  (host_dma_arready_en),
      .dma_host_ar       (dma_host_ar),
      .host_dma_rvalid   (host_dma_rvalid_en),
      .dma_host_rready   (dma_host_rready_unit),
      .host_dma_r        (host_dma_r),
      .rd_ctrl_idle      (rd_ctrl_idle)
  );

  okn_axi_wr_mux u_axi_wr_mux (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .ctrl_all_quiesce     (ctrl_all_quiesce),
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
      .intr_wr_req_valid    (intr_wr_req_valid),
      .wr_intr_req_ready    (wr_intr_req_ready),
      .intr_wr_req          (intr_wr_req),
      .intr_wr_beat_valid   (intr_wr_beat_valid),
      .wr_intr_beat_ready   (wr_intr_beat_ready),
      .intr_wr_beat         (intr_wr_beat),
      .wr_cpl_data_rsp_valid(wr_cpl_data_rsp_valid),
      .wr_cpl_data_rsp      (wr_cpl_data_rsp),
      .wr_cpl_cqe_rsp_valid (wr_cpl_cqe_rsp_valid),
      .wr_cpl_cqe_rsp       (wr_cpl_cqe_rsp),
      .wr_intr_rsp_valid    (wr_intr_rsp_valid),
      .wr_intr_rsp          (wr_intr_rsp),
      .dma_host_awvalid     (dma_host_awvalid_unit),
      .host_dma_awready     (host_dma_awready_en),
      .dma_host_aw          (dma_host_aw),
      .dma_host_wvalid      (dma_host_wvalid_unit),
      .host_dma_wready      (host_dma_wready_en),
      .dma_host_w           (dma_host_w),
      .host_dma_bvalid      (host_dma_bvalid_en),
      .dma_host_bready      (dma_host_bready_unit),
      .host_dma_b           (host_dma_b),
      .wr_ctrl_idle         (wr_ctrl_idle)
  );

endmodule
