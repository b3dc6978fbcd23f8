module dcb_skid #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  logic             spare_valid;
  logic [WIDTH-1:0] spare_data;

  dcb_skid_spare #(
      .WIDTH(WIDTH)
  ) u_skid (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (i_valid),
      .o_ready      (o_ready),
      .i_data       (i_data),
      .o_valid      (o_valid),
      .i_ready      (i_ready),
      .o_data       (o_data),
      .o_spare_valid(spare_valid),
      .o_spare_data (spare_data)
  );

  // assertions
  property p_spare_held;
    @(posedge i_clk) disable iff (!i_rst_n) spare_valid |=> spare_valid ? $stable(
        spare_data
    ) : (o_valid && (o_data == $past(
        spare_data
    )));
  endproperty

  a_spare_held :
  assert property (p_spare_held);

endmodule
