module dcb_link_rx_head_read #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 8
) (
    input  logic [DEPTH-1:0]            i_sel,
    input  logic [DEPTH-1:0][WIDTH-1:0] i_data,
    output logic [WIDTH-1:0]            o_data
);

  // one-hot select, so the read is an and-or over the entries
  always_comb begin
    o_data = '0;
    for (int e = 0; e < DEPTH; e++) begin
      if (i_sel[e]) o_data = o_data | i_data[e];
    end
  end

endmodule
