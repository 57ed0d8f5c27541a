// Firmware event queue fed by several sources in round robin.
module okn_event_fifo
  import okn_pkg::*;
#(
    parameter  int unsigned NUM_SOURCES = 3,
    parameter  int unsigned DEPTH       = 32,
    localparam int unsigned CNT_W       = $clog2(DEPTH + 3)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // SOURCES
    input  logic      [NUM_SOURCES-1:0] src_valid,
    output logic      [NUM_SOURCES-1:0] src_ready,
    input  fw_event_t [NUM_SOURCES-1:0] src_event,

    // FIRMWARE SIDE
    output logic                  pop_valid,
    input  logic                  pop_ready,
    output fw_event_t             pop_data,
    output logic      [CNT_W-1:0] count
);

  localparam int unsigned SRC_W = (NUM_SOURCES > 1) ? $clog2(NUM_SOURCES) : 1;

  // SOURCE REGISTERS
  // Each source parks its event in a register of its own and the pick is made among the
  // registers, so no ready depends on any source's valid.
  logic      [NUM_SOURCES-1:0] held_q;
  fw_event_t [NUM_SOURCES-1:0] held_event_q;
  logic      [NUM_SOURCES-1:0] src_fire;
  logic      [NUM_SOURCES-1:0] pushed;

  assign src_fire  = src_valid & src_ready;
  assign src_ready = ~held_q | pushed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else if (clear) begin
      held_q <= '0;
    end else if ((src_fire | pushed) != '0) begin
      held_q <= (held_q & ~pushed) | src_fire;
    end
  end

  always_ff @(posedge clk) begin
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (src_fire[source]) held_event_q[source] <= src_event[source];
    end
  end

  // ROUND ROBIN PICK
  // Registers passed over in the last cycle go ahead of newly loaded ones, so events keep their
  // order of arrival whenever the FIFO has room.
  logic      [NUM_SOURCES-1:0] grant;
  logic      [NUM_SOURCES-1:0] waiting_q;
  logic      [NUM_SOURCES-1:0] candidates;
  logic      [      SRC_W-1:0] last_q;
  logic      [      SRC_W-1:0] grant_index;
  logic                        push_valid;
  logic                        push_ready;
  fw_event_t                   push_data;

  assign candidates = ((held_q & waiting_q) != '0) ? (held_q & waiting_q) : held_q;

  always_comb begin
    grant = '0;
    grant_index = last_q;
    for (int step = NUM_SOURCES; step >= 1; step--) begin
      int source;
      source = int'(last_q) + step;
      if (source >= NUM_SOURCES) source = source - NUM_SOURCES;
      if (candidates[source]) begin
        grant = '0;
        grant[source] = 1'b1;
        grant_index = SRC_W'(source);
      end
    end
  end

  assign push_valid = (held_q != '0);
  assign push_data  = held_event_q[grant_index];
  assign pushed     = push_ready ? grant : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= '0;
    end else begin
      if (push_valid && push_ready) last_q <= grant_index;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
    end else if (clear) begin
      waiting_q <= '0;
    end else begin
      waiting_q <= held_q & ~pushed;
    end
  end

  // STORAGE
  okn_fifo_ram #(
      .WIDTH($bits(fw_event_t)),
      .DEPTH(DEPTH)
  ) u_fifo (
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

endmodule
