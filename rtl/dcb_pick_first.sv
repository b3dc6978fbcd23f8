module dcb_pick_first #(
    parameter int unsigned WIDTH = 128
) (
    input  logic [WIDTH-1:0] i_bits,
    output logic             o_valid,
    output logic [WIDTH-1:0] o_first
);

  // The prefix OR doubles its span at every level, so the lowest set bit is
  // found log2(WIDTH) gates deep rather than through a chain.
  logic [WIDTH-1:0] below;

  always_comb begin
    below = i_bits << 1;
    for (int span = 1; span < WIDTH; span = span * 2) below = below | (below << span);
  end

  assign o_first = i_bits & ~below;
  assign o_valid = |i_bits;

endmodule
