// Random run of the write port ordering wrapper with its SVA twins on.
module tb_formal_wr_order;
  import okn_pkg::*;

  localparam int unsigned CYCLES = 200000;
  localparam int unsigned MIN_RESPONSES = 30000;
  localparam int unsigned HANG_CYCLES = 2000;

  logic                   clk;
  logic                   rst_n;
  logic        [2:0]      choose_req;
  logic        [2:0][2:0] choose_tag;
  logic        [2:0]      choose_id;
  logic        [2:0][1:0] choose_len;
  logic        [2:0]      choose_beat;
  logic                   choose_awready;
  logic                   choose_wready;
  logic                   choose_bvalid;
  logic                   choose_bid;
  logic        [1:0]      choose_bresp;
  int unsigned            responses;
  int unsigned            idle_cycles;
  int unsigned            cycle_count;

  initial clk = 1'b0;

  always #1 clk = !clk;

  okn_formal_wr_order u_wrap (
      .clk           (clk),
      .rst_n         (rst_n),
      .choose_req    (choose_req),
      .choose_tag    (choose_tag),
      .choose_id     (choose_id),
      .choose_len    (choose_len),
      .choose_beat   (choose_beat),
      .choose_awready(choose_awready),
      .choose_wready (choose_wready),
      .choose_bvalid (choose_bvalid),
      .choose_bid    (choose_bid),
      .choose_bresp  (choose_bresp)
  );

  // STIMULUS
  // B responses stall for long stretches so one ID collects many outstanding writes.
  always @(negedge clk) begin
    automatic bit slow = ((cycle_count / 3000) % 3 == 2);
    for (int s = 0; s < 3; s++) begin
      choose_req[s]  <= ($urandom_range(99) < 50);
      choose_tag[s]  <= 3'($urandom);
      choose_id[s]   <= ($urandom_range(99) < 75);
      choose_len[s]  <= 2'($urandom);
      choose_beat[s] <= ($urandom_range(99) < 70);
    end
    choose_awready <= ($urandom_range(99) < 80);
    choose_wready  <= ($urandom_range(99) < 80);
    choose_bvalid  <= ($urandom_range(99) < (slow ? 2 : 70));
    choose_bid     <= 1'($urandom);
    choose_bresp   <= ($urandom_range(99) < 10) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      responses   <= 0;
      idle_cycles <= 0;
      cycle_count <= 0;
    end else begin
      cycle_count <= cycle_count + 1;
      if (|u_wrap.rsp_valid) begin
        responses   <= responses + 1;
        idle_cycles <= 0;
      end else if (u_wrap.id_count_q != '0 && !((cycle_count / 3000) % 3 == 2)) begin
        idle_cycles <= idle_cycles + 1;
      end else begin
        idle_cycles <= 0;
      end
    end
  end

  // RUN
  initial begin
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      if (idle_cycles > HANG_CYCLES) begin
        $display("TEST FAIL formal_wr_order: no response in %0d cycles with writes outstanding",
                 HANG_CYCLES);
        $finish;
      end
    end
    if (u_wrap.sva_errors != 0) begin
      $display("TEST FAIL formal_wr_order: %0d assertion failures", u_wrap.sva_errors);
    end else if (responses < MIN_RESPONSES) begin
      $display("TEST FAIL formal_wr_order: only %0d responses in %0d cycles", responses, CYCLES);
    end else begin
      $display("TEST PASS formal_wr_order (%0d responses)", responses);
    end
    $finish;
  end

endmodule
