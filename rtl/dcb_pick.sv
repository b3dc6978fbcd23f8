module dcb_pick #(
    parameter  int unsigned WIDTH = 128,
    localparam int unsigned IDX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic [WIDTH-1:0] i_bits,
    output logic             o_valid,
    output logic [IDX_W-1:0] o_idx
);

  // lowest set bit
  logic [WIDTH-1:0] first;

  dcb_pick_first #(
      .WIDTH(WIDTH)
  ) u_first (
      .i_bits (i_bits),
      .o_valid(o_valid),
      .o_first(first)
  );

  dcb_pick_encode #(
      .WIDTH(WIDTH)
  ) u_encode (
      .i_one_hot(first),
      .o_idx    (o_idx)
  );

endmodule
