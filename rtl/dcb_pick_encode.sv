module dcb_pick_encode #(
    parameter  int unsigned WIDTH = 128,
    localparam int unsigned IDX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic [WIDTH-1:0] i_one_hot,
    output logic [IDX_W-1:0] o_idx
);

  // an OR tree per index bit
  always_comb begin
    for (int b = 0; b < IDX_W; b++) begin
      logic [WIDTH-1:0] with_bit;
      for (int i = 0; i < WIDTH; i++) with_bit[i] = ((i >> b) & 1) == 1;
      o_idx[b] = |(i_one_hot & with_bit);
    end
  end

endmodule
