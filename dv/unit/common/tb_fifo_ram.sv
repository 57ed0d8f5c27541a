// Random push and pop against a queue model, plus a back-to-back throughput check.
module tb_fifo_ram;

  localparam int unsigned WIDTH = 16;
  localparam int unsigned DEPTH = 64;
  localparam int unsigned CNT_W = $clog2(DEPTH + 3);

  logic             clk;
  logic             rst_n;
  logic             clear;
  logic             push_valid;
  logic             push_ready;
  logic [WIDTH-1:0] push_data;
  logic             pop_valid;
  logic             pop_ready;
  logic [WIDTH-1:0] pop_data;
  logic [CNT_W-1:0] count;

  logic [WIDTH-1:0] model[$];
  int unsigned      errors;
  int unsigned      pops;
  logic [WIDTH-1:0] next_value;

  okn_fifo_ram #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // SCOREBOARD
  always @(posedge clk) begin
    if (rst_n && !clear) begin
      if (pop_valid && pop_ready) begin
        if (model.size() == 0 || model[0] !== pop_data) begin
          errors++;
          $display("pop mismatch: got %h", pop_data);
        end
        if (model.size() != 0) void'(model.pop_front());
        pops++;
      end
      if (push_valid && push_ready) model.push_back(push_data);
    end
  end

  // PHASES
  task automatic run_phase(input int unsigned cycles, input int unsigned push_pct,
                           input int unsigned pop_pct);
    repeat (cycles) begin
      @(negedge clk);
      push_valid = ($urandom_range(99) < push_pct);
      push_data  = next_value;
      pop_ready  = ($urandom_range(99) < pop_pct);
      @(posedge clk);
      if (push_valid && push_ready) next_value = next_value + 1'b1;
    end
    @(negedge clk);
    push_valid = 1'b0;
    pop_ready  = 1'b0;
  endtask

  initial begin
    int unsigned start_pops;
    errors     = 0;
    pops       = 0;
    next_value = '0;
    push_valid = 1'b0;
    pop_ready  = 1'b0;
    clear      = 1'b0;
    rst_n      = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    run_phase(4000, 60, 60);
    run_phase(2000, 90, 20);
    run_phase(2000, 20, 90);

    // Full FIFO, then pop and push every cycle: one word per cycle must come out.
    run_phase(200, 100, 0);
    run_phase(20, 0, 100);
    run_phase(20, 100, 0);
    start_pops = pops;
    run_phase(500, 100, 100);
    if (pops - start_pops < 495) begin
      errors++;
      $display("throughput: %0d pops in 500 cycles", pops - start_pops);
    end

    run_phase(2000, 50, 50);
    if (errors == 0) $display("TEST PASS fifo_ram");
    else $display("TEST FAIL fifo_ram: %0d errors", errors);
    $finish;
  end

  initial begin
    #100000;
    $display("TEST FAIL fifo_ram: watchdog");
    $finish;
  end

endmodule
