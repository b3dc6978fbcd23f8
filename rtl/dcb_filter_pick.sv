module dcb_filter_pick #(
    parameter  int unsigned N     = 32,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [    N-1:0] i_bits,
    output logic             o_any,
    output logic [IDX_W-1:0] o_idx
);

  // lowest set bit
  always_comb begin
    o_idx = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (i_bits[i]) o_idx = IDX_W'(i);
    end
  end

  assign o_any = i_bits != '0;

endmodule
