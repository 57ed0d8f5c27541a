// Leaf buffers from one bus to many macro pins, built from kept ASAP7 buffers.
module okn_fanout_asap7 #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned LOADS = 1
) (
    input  logic [WIDTH-1:0] in,
    output logic [WIDTH-1:0] out[LOADS]
);

  // A leaf buffer drives at most eight macro pins of 5 fF each. The input comes from the
  // wrapper's own input buffer, which drives the leaves, so two loads are left on it directly.
  localparam int unsigned LEAF_LOADS = 8;
  localparam int unsigned LEAVES = (LOADS + LEAF_LOADS - 1) / LEAF_LOADS;

  if (LOADS <= 2) begin : g_direct
    for (genvar l = 0; l < LOADS; l++) begin : g_load
      assign out[l] = in;
    end
  end else begin : g_leaves
    logic [WIDTH-1:0] leaf[LEAVES];

    for (genvar f = 0; f < LEAVES; f++) begin : g_leaf
      okn_buf_asap7 #(
          .WIDTH(WIDTH)
      ) u_leaf (
          .in (in),
          .out(leaf[f])
      );
    end

    for (genvar l = 0; l < LOADS; l++) begin : g_load
      assign out[l] = leaf[l/LEAF_LOADS];
    end
  end

endmodule
