// FTL command queue: a registered output stage in front of a RAM FIFO, bypassed while it is empty.
module okn_parse_ftl_queue
  import okn_pkg::*;
#(
    parameter  int unsigned DEPTH = 1024,
    localparam int unsigned CNT_W = $clog2(DEPTH + 3)
) (
    input  logic     clk,
    input  logic     rst_n,
    input  logic     clear,
    input  logic     push_valid,
    output logic     push_ready,
    input  ftl_cmd_t push_data,
    output logic     pop_valid,
    input  logic     pop_ready,
    output ftl_cmd_t pop_data
);

  logic                 out_valid_q;
  ftl_cmd_t             out_data_q;
  logic                 out_free;
  logic                 bypass;
  logic                 ram_push;
  logic                 ram_push_ready;
  logic                 ram_pop_valid;
  logic                 ram_pop_ready;
  ftl_cmd_t             ram_pop_data;
  logic     [CNT_W-1:0] ram_count;

  assign out_free      = !out_valid_q || pop_ready;
  assign bypass        = push_valid && (ram_count == '0) && out_free;

  // The RAM push is the complement of the bypass, written so that pop_ready passes two gates
  // before the RAM write enable.
  assign ram_push      = push_valid && ((ram_count != '0) || (out_valid_q && !pop_ready));
  assign ram_pop_ready = out_free;
  assign push_ready    = bypass || ram_push_ready;
  assign pop_valid     = out_valid_q;
  assign pop_data      = out_data_q;

  okn_fifo_ram #(
      .WIDTH($bits(ftl_cmd_t)),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .push_valid(ram_push),
      .push_ready(ram_push_ready),
      .push_data (push_data),
      .pop_valid (ram_pop_valid),
      .pop_ready (ram_pop_ready),
      .pop_data  (ram_pop_data),
      .count     (ram_count)
  );

  // OUTPUT STAGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (clear) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= bypass || ram_pop_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (bypass) begin
      out_data_q <= push_data;
    end else if (ram_pop_valid && ram_pop_ready) begin
      out_data_q <= ram_pop_data;
    end
  end

endmodule
