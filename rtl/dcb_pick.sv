module dcb_pick #(
    parameter  int unsigned WIDTH = 128,
    localparam int unsigned IDX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic [WIDTH-1:0] i_bits,
    output logic             o_valid,
    output logic [IDX_W-1:0] o_idx
);

  // lowest set bit
  always_comb begin
    o_idx = '0;
    for (int i = WIDTH - 1; i >= 0; i--) begin
      if (i_bits[i]) o_idx = IDX_W'(i);
    end
  end

  assign o_valid = |i_bits;

endmodule
