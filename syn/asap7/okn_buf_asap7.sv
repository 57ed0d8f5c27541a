// One kept ASAP7 buffer for every bit of a bus.
module okn_buf_asap7 #(
    parameter int unsigned WIDTH = 1
) (
    input  logic [WIDTH-1:0] in,
    output logic [WIDTH-1:0] out
);

  // Yosys would remove or merge these buffers without keep.
  for (genvar b = 0; b < WIDTH; b++) begin : g_bit
    (* keep *) BUFx4_ASAP7_75t_R u_buf (
        .A(in[b]),
        .Y(out[b])
    );
  end

endmodule
