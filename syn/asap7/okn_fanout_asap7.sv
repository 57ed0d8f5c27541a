// Buffer tree from one bus to many macro pins, built from kept ASAP7 buffers.
module okn_fanout_asap7 #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned LOADS = 1
) (
    input  logic [WIDTH-1:0] in,
    output logic [WIDTH-1:0] out[LOADS]
);

  // A leaf buffer drives at most eight macro pins of 5 fF each. Two loads are
  // left on the net itself.
  localparam int unsigned LEAF_LOADS = 8;
  localparam int unsigned LEAVES = (LOADS + LEAF_LOADS - 1) / LEAF_LOADS;

  // The hierarchical flow maps each module with its own ABC run, which never
  // buffers a net that leaves the module, so the tree is built here from
  // platform cells. Every cell carries keep, because Yosys would otherwise
  // remove or merge the buffers.
  if (LOADS <= 2) begin : g_direct
    for (genvar l = 0; l < LOADS; l++) begin : g_load
      assign out[l] = in;
    end
  end else if (LEAVES == 1) begin : g_one_level
    logic [WIDTH-1:0] leaf;

    for (genvar b = 0; b < WIDTH; b++) begin : g_bit
      (* keep *) BUFx4_ASAP7_75t_R u_leaf (
          .A(in[b]),
          .Y(leaf[b])
      );
    end

    for (genvar l = 0; l < LOADS; l++) begin : g_load
      assign out[l] = leaf;
    end
  end else begin : g_two_levels
    logic [WIDTH-1:0] root;
    logic [WIDTH-1:0] leaf [LEAVES];

    for (genvar b = 0; b < WIDTH; b++) begin : g_bit
      (* keep *) BUFx4_ASAP7_75t_R u_root (
          .A(in[b]),
          .Y(root[b])
      );
      for (genvar f = 0; f < LEAVES; f++) begin : g_leaf
        (* keep *) BUFx4_ASAP7_75t_R u_leaf (
            .A(root[b]),
            .Y(leaf[f][b])
        );
      end
    end

    for (genvar l = 0; l < LOADS; l++) begin : g_load
      assign out[l] = leaf[l/LEAF_LOADS];
    end
  end

endmodule
