// Top-level testbench harness for okn_top at release sizes.
module okn_tb_top;
  import okn_pkg::*;

  // CLOCK, RESET, CYCLE COUNT
  logic clk;
  logic rst_n;
  logic dut_rst_n;
  logic dut_reset_armed;
  longint unsigned cycle;

  // The design's reset synchronizer can start low from random state and then
  // gives its units no reset edge. Its input is held high for a few cycles
  // first, so the reset that follows reaches every unit as an edge.
  assign dut_rst_n = dut_reset_armed ? rst_n : 1'b1;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // BAR0
  logic host_bar_awvalid;
  logic bar_host_awready;
  axil_ax_t host_bar_aw;
  logic host_bar_wvalid;
  logic bar_host_wready;
  axil_w_t host_bar_w;
  logic bar_host_bvalid;
  logic host_bar_bready;
  logic [1:0] bar_host_bresp;
  logic host_bar_arvalid;
  logic bar_host_arready;
  axil_ax_t host_bar_ar;
  logic bar_host_rvalid;
  logic host_bar_rready;
  axil_r_t bar_host_r;

  // HOST MEMORY
  logic dma_host_awvalid;
  logic host_dma_awready;
  axi_ax_t dma_host_aw;
  logic dma_host_wvalid;
  logic host_dma_wready;
  axi_w_t dma_host_w;
  logic host_dma_bvalid;
  logic dma_host_bready;
  axi_b_t host_dma_b;
  logic dma_host_arvalid;
  logic host_dma_arready;
  axi_ax_t dma_host_ar;
  logic host_dma_rvalid;
  logic dma_host_rready;
  axi_r_t host_dma_r;

  // PCIE CONFIGURATION
  logic pcie_intr_msix_enable;
  logic pcie_intr_function_mask;

  // MAILBOX
  logic fw_mbx_awvalid;
  logic mbx_fw_awready;
  axil_ax_t fw_mbx_aw;
  logic fw_mbx_wvalid;
  logic mbx_fw_wready;
  axil_w_t fw_mbx_w;
  logic mbx_fw_bvalid;
  logic fw_mbx_bready;
  logic [1:0] mbx_fw_bresp;
  logic fw_mbx_arvalid;
  logic mbx_fw_arready;
  axil_ax_t fw_mbx_ar;
  logic mbx_fw_rvalid;
  logic fw_mbx_rready;
  axil_r_t mbx_fw_r;
  logic mbx_fw_irq;

  // FTL AND MEDIA PORT
  logic nvme_ftl_cmd_valid;
  logic ftl_nvme_cmd_ready;
  ftl_cmd_t nvme_ftl_cmd;
  logic nvme_ftl_grant_valid;
  logic ftl_nvme_grant_ready;
  slot_t nvme_ftl_grant;
  logic ftl_nvme_rd_post_valid;
  logic nvme_ftl_rd_post_ready;
  ftl_rd_post_t ftl_nvme_rd_post;
  logic nvme_ftl_wr_post_valid;
  logic ftl_nvme_wr_post_ready;
  ftl_wr_post_t nvme_ftl_wr_post;
  logic ftl_nvme_release_valid;
  logic nvme_ftl_release_ready;
  slot_t ftl_nvme_release;
  logic ftl_nvme_cpl_valid;
  logic nvme_ftl_cpl_ready;
  ftl_cpl_t ftl_nvme_cpl;
  logic nvme_ftl_abort_req;
  logic ftl_nvme_abort_ack;
  logic ftl_buf_req_valid;
  logic buf_ftl_req_ready;
  media_req_t ftl_buf_req;
  logic buf_ftl_rdata_valid;
  buf_row_t buf_ftl_rdata;

  // DESIGN UNDER TEST
  okn_top #(
      .NUM_IO_QUEUES     (MAX_IO_QUEUES),
      .NUM_CMD_TAGS      (MAX_CMD_TAGS),
      .NUM_FETCH_TAGS    (MAX_FETCH_TAGS),
      .NUM_DATA_READ_TAGS(MAX_DATA_READ_TAGS),
      .NUM_GROUPS        (MAX_GROUPS),
      .NUM_SLOTS         (MAX_SLOTS),
      .NUM_NAMESPACES    (MAX_NAMESPACES)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (dut_rst_n),
      .host_bar_awvalid       (host_bar_awvalid),
      .bar_host_awready       (bar_host_awready),
      .host_bar_aw            (host_bar_aw),
      .host_bar_wvalid        (host_bar_wvalid),
      .bar_host_wready        (bar_host_wready),
      .host_bar_w             (host_bar_w),
      .bar_host_bvalid        (bar_host_bvalid),
      .host_bar_bready        (host_bar_bready),
      .bar_host_bresp         (bar_host_bresp),
      .host_bar_arvalid       (host_bar_arvalid),
      .bar_host_arready       (bar_host_arready),
      .host_bar_ar            (host_bar_ar),
      .bar_host_rvalid        (bar_host_rvalid),
      .host_bar_rready        (host_bar_rready),
      .bar_host_r             (bar_host_r),
      .dma_host_awvalid       (dma_host_awvalid),
      .host_dma_awready       (host_dma_awready),
      .dma_host_aw            (dma_host_aw),
      .dma_host_wvalid        (dma_host_wvalid),
      .host_dma_wready        (host_dma_wready),
      .dma_host_w             (dma_host_w),
      .host_dma_bvalid        (host_dma_bvalid),
      .dma_host_bready        (dma_host_bready),
      .host_dma_b             (host_dma_b),
      .dma_host_arvalid       (dma_host_arvalid),
      .host_dma_arready       (host_dma_arready),
      .dma_host_ar            (dma_host_ar),
      .host_dma_rvalid        (host_dma_rvalid),
      .dma_host_rready        (dma_host_rready),
      .host_dma_r             (host_dma_r),
      .pcie_intr_msix_enable  (pcie_intr_msix_enable),
      .pcie_intr_function_mask(pcie_intr_function_mask),
      .fw_mbx_awvalid         (fw_mbx_awvalid),
      .mbx_fw_awready         (mbx_fw_awready),
      .fw_mbx_aw              (fw_mbx_aw),
      .fw_mbx_wvalid          (fw_mbx_wvalid),
      .mbx_fw_wready          (mbx_fw_wready),
      .fw_mbx_w               (fw_mbx_w),
      .mbx_fw_bvalid          (mbx_fw_bvalid),
      .fw_mbx_bready          (fw_mbx_bready),
      .mbx_fw_bresp           (mbx_fw_bresp),
      .fw_mbx_arvalid         (fw_mbx_arvalid),
      .mbx_fw_arready         (mbx_fw_arready),
      .fw_mbx_ar              (fw_mbx_ar),
      .mbx_fw_rvalid          (mbx_fw_rvalid),
      .fw_mbx_rready          (fw_mbx_rready),
      .mbx_fw_r               (mbx_fw_r),
      .mbx_fw_irq             (mbx_fw_irq),
      .nvme_ftl_cmd_valid     (nvme_ftl_cmd_valid),
      .ftl_nvme_cmd_ready     (ftl_nvme_cmd_ready),
      .nvme_ftl_cmd           (nvme_ftl_cmd),
      .nvme_ftl_grant_valid   (nvme_ftl_grant_valid),
      .ftl_nvme_grant_ready   (ftl_nvme_grant_ready),
      .nvme_ftl_grant         (nvme_ftl_grant),
      .ftl_nvme_rd_post_valid (ftl_nvme_rd_post_valid),
      .nvme_ftl_rd_post_ready (nvme_ftl_rd_post_ready),
      .ftl_nvme_rd_post       (ftl_nvme_rd_post),
      .nvme_ftl_wr_post_valid (nvme_ftl_wr_post_valid),
      .ftl_nvme_wr_post_ready (ftl_nvme_wr_post_ready),
      .nvme_ftl_wr_post       (nvme_ftl_wr_post),
      .ftl_nvme_release_valid (ftl_nvme_release_valid),
      .nvme_ftl_release_ready (nvme_ftl_release_ready),
      .ftl_nvme_release       (ftl_nvme_release),
      .ftl_nvme_cpl_valid     (ftl_nvme_cpl_valid),
      .nvme_ftl_cpl_ready     (nvme_ftl_cpl_ready),
      .ftl_nvme_cpl           (ftl_nvme_cpl),
      .nvme_ftl_abort_req     (nvme_ftl_abort_req),
      .ftl_nvme_abort_ack     (ftl_nvme_abort_ack),
      .ftl_buf_req_valid      (ftl_buf_req_valid),
      .buf_ftl_req_ready      (buf_ftl_req_ready),
      .ftl_buf_req            (ftl_buf_req),
      .buf_ftl_rdata_valid    (buf_ftl_rdata_valid),
      .buf_ftl_rdata          (buf_ftl_rdata)
  );

  // MODELS
  okn_tb_host_mem u_mem (
      .clk             (clk),
      .rst_n           (rst_n),
      .dma_host_awvalid(dma_host_awvalid),
      .host_dma_awready(host_dma_awready),
      .dma_host_aw     (dma_host_aw),
      .dma_host_wvalid (dma_host_wvalid),
      .host_dma_wready (host_dma_wready),
      .dma_host_w      (dma_host_w),
      .host_dma_bvalid (host_dma_bvalid),
      .dma_host_bready (dma_host_bready),
      .host_dma_b      (host_dma_b),
      .dma_host_arvalid(dma_host_arvalid),
      .host_dma_arready(host_dma_arready),
      .dma_host_ar     (dma_host_ar),
      .host_dma_rvalid (host_dma_rvalid),
      .dma_host_rready (dma_host_rready),
      .host_dma_r      (host_dma_r)
  );

  okn_tb_host_drv u_drv (
      .clk             (clk),
      .rst_n           (rst_n),
      .host_bar_awvalid(host_bar_awvalid),
      .bar_host_awready(bar_host_awready),
      .host_bar_aw     (host_bar_aw),
      .host_bar_wvalid (host_bar_wvalid),
      .bar_host_wready (bar_host_wready),
      .host_bar_w      (host_bar_w),
      .bar_host_bvalid (bar_host_bvalid),
      .host_bar_bready (host_bar_bready),
      .bar_host_bresp  (bar_host_bresp),
      .host_bar_arvalid(host_bar_arvalid),
      .bar_host_arready(bar_host_arready),
      .host_bar_ar     (host_bar_ar),
      .bar_host_rvalid (bar_host_rvalid),
      .host_bar_rready (host_bar_rready),
      .bar_host_r      (bar_host_r)
  );

  okn_tb_ftl u_ftl (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .nvme_ftl_cmd_valid    (nvme_ftl_cmd_valid),
      .ftl_nvme_cmd_ready    (ftl_nvme_cmd_ready),
      .nvme_ftl_cmd          (nvme_ftl_cmd),
      .nvme_ftl_grant_valid  (nvme_ftl_grant_valid),
      .ftl_nvme_grant_ready  (ftl_nvme_grant_ready),
      .nvme_ftl_grant        (nvme_ftl_grant),
      .ftl_nvme_rd_post_valid(ftl_nvme_rd_post_valid),
      .nvme_ftl_rd_post_ready(nvme_ftl_rd_post_ready),
      .ftl_nvme_rd_post      (ftl_nvme_rd_post),
      .nvme_ftl_wr_post_valid(nvme_ftl_wr_post_valid),
      .ftl_nvme_wr_post_ready(ftl_nvme_wr_post_ready),
      .nvme_ftl_wr_post      (nvme_ftl_wr_post),
      .ftl_nvme_release_valid(ftl_nvme_release_valid),
      .nvme_ftl_release_ready(nvme_ftl_release_ready),
      .ftl_nvme_release      (ftl_nvme_release),
      .ftl_nvme_cpl_valid    (ftl_nvme_cpl_valid),
      .nvme_ftl_cpl_ready    (nvme_ftl_cpl_ready),
      .ftl_nvme_cpl          (ftl_nvme_cpl),
      .nvme_ftl_abort_req    (nvme_ftl_abort_req),
      .ftl_nvme_abort_ack    (ftl_nvme_abort_ack),
      .ftl_buf_req_valid     (ftl_buf_req_valid),
      .buf_ftl_req_ready     (buf_ftl_req_ready),
      .ftl_buf_req           (ftl_buf_req),
      .buf_ftl_rdata_valid   (buf_ftl_rdata_valid),
      .buf_ftl_rdata         (buf_ftl_rdata)
  );

  okn_tb_fw u_fw (
      .clk           (clk),
      .rst_n         (rst_n),
      .fw_mbx_awvalid(fw_mbx_awvalid),
      .mbx_fw_awready(mbx_fw_awready),
      .fw_mbx_aw     (fw_mbx_aw),
      .fw_mbx_wvalid (fw_mbx_wvalid),
      .mbx_fw_wready (mbx_fw_wready),
      .fw_mbx_w      (fw_mbx_w),
      .mbx_fw_bvalid (mbx_fw_bvalid),
      .fw_mbx_bready (fw_mbx_bready),
      .mbx_fw_bresp  (mbx_fw_bresp),
      .fw_mbx_arvalid(fw_mbx_arvalid),
      .mbx_fw_arready(mbx_fw_arready),
      .fw_mbx_ar     (fw_mbx_ar),
      .mbx_fw_rvalid (mbx_fw_rvalid),
      .fw_mbx_rready (fw_mbx_rready),
      .mbx_fw_r      (mbx_fw_r),
      .mbx_fw_irq    (mbx_fw_irq)
  );

  okn_ref_model u_ref ();

  // ERRORS
  localparam int MAX_ERRORS_SHOWN = 200;
  string test_name;
  int error_count;
  string first_error;
  string error_log[$];

  function automatic void tb_error(string message);
    if (error_count == 0) first_error = message;
    error_count++;
    if (error_count <= MAX_ERRORS_SHOWN) begin
      error_log.push_back(message);
      $display("ERROR [%0d] %s", cycle, message);
    end
  endfunction

  // The verdict repeats every error, so that a listed failure is known only when each one is.
  function automatic void report_verdict();
    if (error_count == 0) begin
      $display("TEST PASS top_%s", test_name);
      return;
    end
    $display("TEST FAIL top_%s: %s (%0d errors)", test_name, first_error, error_count);
    foreach (error_log[i]) $display("TEST ERROR top_%s: %s", test_name, error_log[i]);
    if (error_count > MAX_ERRORS_SHOWN)
      $display(
          "TEST ERROR top_%s: %0d more errors not shown", test_name, error_count - MAX_ERRORS_SHOWN
      );
  endfunction

  // DATA PATTERN of namespace, LBA and dword within the block
  function automatic bit [31:0] pattern_dword(int nsid, longint unsigned lba, int dword);
    bit [31:0] value;
    value = lba[31:0] * 32'h9E37_79B1;
    value ^= {lba[47:32], 16'h0} ^ (32'(nsid) << 27);
    value ^= 32'(dword) * 32'h0100_0193;
    return value ^ 32'h5A5A_0000;
  endfunction

  // RESET
  task automatic apply_reset(input int cycles);
    rst_n <= 1'b0;
    u_ref.ref_reset();
    repeat (cycles) @(posedge clk);
    #0.5 rst_n = 1'b1;
    repeat (4) @(posedge clk);
  endtask

  // WATCHDOG
  longint unsigned watchdog_limit;

  always @(posedge clk) begin
    if (cycle == watchdog_limit && watchdog_limit != 0) begin
      tb_error($sformatf("watchdog after %0d cycles", cycle));
      report_verdict();
      $finish;
    end
  end

  `include "okn_tb_tests.sv"
  `include "okn_tb_tests_model.sv"
  `include "okn_tb_tests_review.sv"
  `include "okn_tb_tests_reuse.sv"
  `include "okn_tb_tests_fw.sv"
  `include "okn_tb_tests_closure.sv"
  `include "okn_tb_tests_mix.sv"
  `include "okn_tb_tests_qtags.sv"
  `include "okn_tb_tests_defects.sv"
  `include "okn_tb_tests_reset_cpl.sv"
  `include "okn_tb_tests_cover.sv"
  `include "okn_tb_tests_cc.sv"

  // TEST SELECTION
  initial begin
    int seed;

    // Give rst_n a falling edge before the first clock edge, so every asynchronous reset fires.
    // Assertions wait until the design has seen its own reset edge.
    $assertoff;
    dut_reset_armed = 1'b0;
    rst_n = 1'b1;
    #0.25 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.25 dut_reset_armed = 1'b1;
    #0.25 $asserton;
    pcie_intr_msix_enable   = 1'b1;
    pcie_intr_function_mask = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke_read";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("MAX_CYCLES=%d", watchdog_limit)) watchdog_limit = 1000000;
    void'($urandom(seed));
    apply_reset(8);
    run_test(test_name);
    finish_test();
  end

  task automatic finish_test();
    $display("STATS submitted %0d completed %0d, FTL took %0d completed %0d", u_drv.submitted,
             u_drv.completed, u_ftl.cmds_taken, u_ftl.cmds_completed);
    $display("STATS chunks posted %0d checked %0d", u_ftl.chunks_posted, u_ftl.chunks_checked);
    $display("STATS grants %0d releases %0d, forwarded %0d posted %0d refused %0d acks %0d",
             u_ftl.grants_taken, u_ftl.slots_released, u_fw.forwarded, u_fw.posted, u_fw.refused,
             u_fw.acks_sent);
    $display("STATS CQEs %0d, MSI-X messages %0d, data bytes to host %0d from host %0d",
             u_mem.cqe_count, u_mem.msix_count, u_mem.data_write_bytes, u_mem.data_read_bytes);
    u_ref.ref_final_check();
    foreach (u_ref.mismatch_log[i]) tb_error({"reference model: ", u_ref.mismatch_log[i]});
    if (u_ref.ref_error_count() > u_ref.mismatch_log.size())
      tb_error($sformatf("reference model reports %0d mismatches", u_ref.ref_error_count()));
    report_verdict();
    $finish;
  endtask

endmodule
