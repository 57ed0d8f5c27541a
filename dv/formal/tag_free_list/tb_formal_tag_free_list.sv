// Random run of the free list wrapper with its SVA twins on.
module tb_formal_tag_free_list;
  import okn_pkg::*;

  localparam int unsigned CYCLES = 200000;
  localparam int unsigned MIN_POPS = 50000;

  logic                        clk;
  logic                        rst_n;
  logic                        choose_clear;
  logic                        choose_pop;
  logic                        choose_release;
  logic        [CMD_TAG_W-1:0] choose_release_tag;
  int unsigned                 pops;
  int unsigned                 clears;

  initial clk = 1'b0;

  always #1 clk = !clk;

  okn_formal_tag_free_list u_wrap (
      .clk               (clk),
      .rst_n             (rst_n),
      .choose_clear      (choose_clear),
      .choose_pop        (choose_pop),
      .choose_release    (choose_release),
      .choose_release_tag(choose_release_tag)
  );

  // STIMULUS
  // Pops and releases each run in bursts, so the list is drained and refilled often.
  always @(negedge clk) begin
    choose_clear       <= ($urandom_range(3999) == 0);
    choose_pop         <= ($urandom_range(99) < ((pops / 1000) % 2 == 0 ? 70 : 30));
    choose_release     <= ($urandom_range(99) < ((pops / 1000) % 2 == 0 ? 30 : 80));
    choose_release_tag <= CMD_TAG_W'($urandom);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pops   <= 0;
      clears <= 0;
    end else begin
      if (u_wrap.pop) pops <= pops + 1;
      if (u_wrap.clear) clears <= clears + 1;
    end
  end

  // RUN
  initial begin
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES) @(posedge clk);
    if (u_wrap.sva_errors != 0) begin
      $display("TEST FAIL formal_tag_free_list: %0d assertion failures", u_wrap.sva_errors);
    end else if (pops < MIN_POPS) begin
      $display("TEST FAIL formal_tag_free_list: only %0d pops in %0d cycles", pops, CYCLES);
    end else begin
      $display("TEST PASS formal_tag_free_list (%0d pops, %0d clears)", pops, clears);
    end
    $finish;
  end

endmodule
