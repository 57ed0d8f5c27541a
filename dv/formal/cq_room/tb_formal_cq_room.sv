// Random run of the CQ room wrapper with its SVA twins on.
module tb_formal_cq_room;
  import okn_pkg::*;

  localparam int unsigned CYCLES = 200000;
  localparam int unsigned MIN_POSTS = 5000;
  localparam int unsigned MIN_FULL = 100;
  localparam int unsigned HANG_CYCLES = 2000;

  logic              clk;
  logic              rst_n;
  logic        [2:0] choose_size;
  logic              choose_shared_cq;
  sq_prio_e          choose_prio;
  logic              choose_wrr;
  logic        [2:0] choose_burst;
  logic              choose_db;
  logic        [1:0] choose_db_qid;
  logic              choose_db_is_cq;
  logic        [3:0] choose_db_value;
  logic              choose_fetch;
  logic              choose_fetch_sq;
  admit_cnt_t        choose_fetch_count;
  logic              choose_post;
  logic              choose_post_sq;
  logic              choose_release;
  logic              choose_release_sq;
  logic        [1:0] choose_open;
  logic        [1:0] choose_allow;
  logic              choose_event_ready;
  logic              choose_clear;
  int unsigned       posts;
  int unsigned       full_cycles;
  int unsigned       clears;
  int unsigned       idle_cycles;

  initial clk = 1'b0;

  always #1 clk = !clk;

  okn_formal_cq_room u_wrap (
      .clk               (clk),
      .rst_n             (rst_n),
      .choose_size       (choose_size),
      .choose_shared_cq  (choose_shared_cq),
      .choose_prio       (choose_prio),
      .choose_wrr        (choose_wrr),
      .choose_burst      (choose_burst),
      .choose_db         (choose_db),
      .choose_db_qid     (choose_db_qid),
      .choose_db_is_cq   (choose_db_is_cq),
      .choose_db_value   (choose_db_value),
      .choose_fetch      (choose_fetch),
      .choose_fetch_sq   (choose_fetch_sq),
      .choose_fetch_count(choose_fetch_count),
      .choose_post       (choose_post),
      .choose_post_sq    (choose_post_sq),
      .choose_release    (choose_release),
      .choose_release_sq (choose_release_sq),
      .choose_open       (choose_open),
      .choose_allow      (choose_allow),
      .choose_event_ready(choose_event_ready),
      .choose_clear      (choose_clear)
  );

  // STIMULUS
  // The host swings between consuming at once and leaving its CQs full for a while.
  // A CQ head doorbell mostly names a slot between the head and the tail, so that it is taken.
  always @(negedge clk) begin
    automatic bit slow = ((posts / 300) % 3 == 2);
    automatic int unsigned queue = $urandom_range(2, 1);
    choose_size <= 3'($urandom);
    choose_shared_cq <= 1'($urandom);
    choose_prio <= sq_prio_e'($urandom);
    choose_wrr <= 1'($urandom);
    choose_burst <= 3'($urandom);
    choose_db <= ($urandom_range(99) < 40);
    choose_db_qid <= ($urandom_range(99) < 5) ? 2'($urandom) : 2'(queue);
    choose_db_is_cq <= ($urandom_range(99) < (slow ? 5 : 50));
    choose_db_value <= ($urandom_range(
        99
    ) < 70) ? 4'(u_wrap.tail_q[queue] - 4'($urandom_range(
        1, 0
    ))) : 4'($urandom);
    choose_fetch <= ($urandom_range(99) < 50);
    choose_fetch_sq <= 1'($urandom);
    choose_fetch_count <= admit_cnt_t'($urandom_range(8, 1));
    choose_post <= ($urandom_range(99) < 50);
    choose_post_sq <= 1'($urandom);
    choose_release <= ($urandom_range(99) < 50);
    choose_release_sq <= 1'($urandom);
    choose_open <= ($urandom_range(99) < 90) ? 2'b11 : 2'($urandom);
    choose_allow <= ($urandom_range(99) < 70) ? 2'b11 : 2'($urandom);
    choose_event_ready <= ($urandom_range(99) < 80);
    choose_clear <= ($urandom_range(9999) < 3);
  end

  // PROGRESS
  always @(posedge clk) begin
    if (!rst_n) begin
      posts       <= 0;
      full_cycles <= 0;
      clears      <= 0;
      idle_cycles <= 0;
    end else begin
      if (u_wrap.post) posts <= posts + 1;
      if (u_wrap.clear) clears <= clears + 1;
      for (int q = 1; q < 3; q++) begin
        if (u_wrap.configured && u_wrap.owed_q[q] != '0
            && 5'(u_wrap.used[q]) + u_wrap.owed_q[q] == 5'(u_wrap.cq_size_q[q])) begin
          full_cycles <= full_cycles + 1;
        end
      end
      if (u_wrap.post || u_wrap.arb_fetch_admit_valid) begin
        idle_cycles <= 0;
      end else begin
        idle_cycles <= idle_cycles + 1;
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
        $display("TEST FAIL formal_cq_room: no admission or CQE in %0d cycles", HANG_CYCLES);
        $finish;
      end
    end
    if (u_wrap.sva_errors != 0) begin
      $display("TEST FAIL formal_cq_room: %0d assertion failures", u_wrap.sva_errors);
    end else if (posts < MIN_POSTS || full_cycles < MIN_FULL) begin
      $display("TEST FAIL formal_cq_room: only %0d CQEs and %0d cycles at full room", posts,
               full_cycles);
    end else begin
      $display(
          "TEST PASS formal_cq_room (%0d CQEs, %0d cycles at full room, %0d controller resets)",
          posts, full_cycles, clears);
    end
    $finish;
  end

endmodule
