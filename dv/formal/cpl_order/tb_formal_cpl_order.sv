// Random run of the completion ordering wrapper with its SVA twins on.
module tb_formal_cpl_order;
  import okn_pkg::*;

  localparam int unsigned CYCLES = 200000;
  localparam int unsigned MIN_RELEASES = 5000;
  localparam int unsigned HANG_CYCLES = 2000;

  logic                        clk;
  logic                        rst_n;
  logic                        choose_dispatch;
  logic        [CMD_TAG_W-1:0] choose_dispatch_tag;
  logic        [          1:0] choose_kind;
  logic                        choose_two_writes;
  logic        [          1:0] choose_cq_size;
  logic                        choose_cq_vector;
  logic                        choose_cq_ien;
  logic                        choose_dm_req;
  logic        [CMD_TAG_W-1:0] choose_dm_tag;
  logic                        choose_dm_done;
  logic        [CMD_TAG_W-1:0] choose_dm_done_tag;
  logic                        choose_dm_error;
  logic                        choose_ftl;
  logic        [CMD_TAG_W-1:0] choose_ftl_tag;
  logic                        choose_ftl_error;
  logic                        choose_err;
  logic        [CMD_TAG_W-1:0] choose_err_tag;
  logic                        choose_fw;
  logic        [CMD_TAG_W-1:0] choose_fw_tag;
  logic                        choose_awready;
  logic                        choose_wready;
  logic                        choose_bvalid;
  logic                        choose_bid;
  logic        [          1:0] choose_bresp;
  logic        [          1:0] choose_head_step;
  logic                        choose_event_ready;
  int unsigned                 releases;
  int unsigned                 idle_cycles;
  int unsigned                 kind_count          [4];
  int unsigned                 refused;

  initial clk = 1'b0;

  always #1 clk = !clk;

  okn_formal_cpl_order u_wrap (
      .clk                (clk),
      .rst_n              (rst_n),
      .choose_dispatch    (choose_dispatch),
      .choose_dispatch_tag(choose_dispatch_tag),
      .choose_kind        (choose_kind),
      .choose_two_writes  (choose_two_writes),
      .choose_cq_size     (choose_cq_size),
      .choose_cq_vector   (choose_cq_vector),
      .choose_cq_ien      (choose_cq_ien),
      .choose_dm_req      (choose_dm_req),
      .choose_dm_tag      (choose_dm_tag),
      .choose_dm_done     (choose_dm_done),
      .choose_dm_done_tag (choose_dm_done_tag),
      .choose_dm_error    (choose_dm_error),
      .choose_ftl         (choose_ftl),
      .choose_ftl_tag     (choose_ftl_tag),
      .choose_ftl_error   (choose_ftl_error),
      .choose_err         (choose_err),
      .choose_err_tag     (choose_err_tag),
      .choose_fw          (choose_fw),
      .choose_fw_tag      (choose_fw_tag),
      .choose_awready     (choose_awready),
      .choose_wready      (choose_wready),
      .choose_bvalid      (choose_bvalid),
      .choose_bid         (choose_bid),
      .choose_bresp       (choose_bresp),
      .choose_head_step   (choose_head_step),
      .choose_event_ready (choose_event_ready)
  );

  // STIMULUS
  // Host readiness swings between long stalls and full speed so queues fill and drain.
  always @(negedge clk) begin
    automatic bit slow = ((releases / 200) % 3 == 2);
    choose_dispatch     <= ($urandom_range(99) < 40);
    choose_dispatch_tag <= CMD_TAG_W'($urandom);
    choose_kind         <= 2'($urandom);
    choose_two_writes   <= 1'($urandom);
    choose_cq_size      <= 2'($urandom);
    choose_cq_vector    <= 1'($urandom);
    choose_cq_ien       <= 1'($urandom);
    choose_dm_req       <= ($urandom_range(99) < 60);
    choose_dm_tag       <= CMD_TAG_W'($urandom);
    choose_dm_done      <= ($urandom_range(99) < 40);
    choose_dm_done_tag  <= CMD_TAG_W'($urandom);
    choose_dm_error     <= ($urandom_range(99) < 5);
    choose_ftl          <= ($urandom_range(99) < 50);
    choose_ftl_tag      <= CMD_TAG_W'($urandom);
    choose_ftl_error    <= ($urandom_range(99) < 5);
    choose_err          <= ($urandom_range(99) < 50);
    choose_err_tag      <= CMD_TAG_W'($urandom);
    choose_fw           <= ($urandom_range(99) < 50);
    choose_fw_tag       <= CMD_TAG_W'($urandom);
    choose_awready      <= ($urandom_range(99) < (slow ? 10 : 80));
    choose_wready       <= ($urandom_range(99) < (slow ? 10 : 80));
    choose_bvalid       <= ($urandom_range(99) < (slow ? 10 : 70));
    choose_bid          <= 1'($urandom);
    choose_bresp        <= ($urandom_range(99) < 5) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    choose_head_step[0] <= ($urandom_range(99) < (slow ? 2 : 40));
    choose_head_step[1] <= ($urandom_range(99) < (slow ? 5 : 60));
    choose_event_ready  <= 1'($urandom);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      releases    <= 0;
      idle_cycles <= 0;
      refused     <= 0;
      kind_count  <= '{default: 0};
    end else if (u_wrap.cpl_all_release_valid) begin
      releases <= releases + 1;
      idle_cycles <= 0;
      kind_count[u_wrap.kind_q[u_wrap.cpl_all_release.tag[2:0]]] <=
          kind_count[u_wrap.kind_q[u_wrap.cpl_all_release.tag[2:0]]] + 1;
    end else if (rst_n && u_wrap.active_q != '0) begin
      idle_cycles <= idle_cycles + 1;
    end else begin
      idle_cycles <= 0;
    end
    if (rst_n && u_wrap.cpl_mbx_fw_result_valid && u_wrap.cpl_mbx_fw_refused)
      refused <= refused + 1;
  end

  // RUN
  initial begin
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      if (idle_cycles > HANG_CYCLES) begin
        $display("TEST FAIL formal_cpl_order: no release in %0d cycles with tags active",
                 HANG_CYCLES);
        $finish;
      end
    end
    if (u_wrap.sva_errors != 0) begin
      $display("TEST FAIL formal_cpl_order: %0d assertion failures", u_wrap.sva_errors);
    end else if (releases < MIN_RELEASES) begin
      $display("TEST FAIL formal_cpl_order: only %0d releases in %0d cycles", releases, CYCLES);
    end else begin
      $display(
          "TEST PASS formal_cpl_order (%0d releases: %0d Read, %0d no data, %0d error, %0d firmware, %0d refused)",
          releases, kind_count[0], kind_count[1], kind_count[2], kind_count[3], refused);
    end
    $finish;
  end

endmodule
