module dcb_err_lost #(
    parameter  int unsigned MAX_DROPS = 5,
    localparam int unsigned DROP_W    = $clog2(MAX_DROPS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic [DROP_W-1:0] i_drop_count,
    output logic [DROP_W-1:0] o_lost_count
);

  // every drop of a cycle is reported in the next, so the counter adds the whole count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_lost_count <= '0;
    else o_lost_count <= i_drop_count;
  end

  // assertions
  property p_drops_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(i_drop_count) <= MAX_DROPS;
  endproperty

  a_drops_in_range :
  assert property (p_drops_in_range);

endmodule
