module dcb_skid_spare #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data,
    output logic             o_spare_valid,
    output logic [WIDTH-1:0] o_spare_data
);

  logic             main_valid_r;
  logic [WIDTH-1:0] main_data_r;
  logic             spare_valid_r;
  logic [WIDTH-1:0] spare_data_r;
  logic             in_fire;
  logic             main_free;

  assign o_ready   = i_rst_n && !spare_valid_r;
  assign in_fire   = i_valid && o_ready;
  assign main_free = !main_valid_r || i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      main_valid_r  <= 1'b0;
      spare_valid_r <= 1'b0;
    end else if (main_free) begin
      main_valid_r  <= spare_valid_r || in_fire;
      spare_valid_r <= 1'b0;
    end else if (in_fire) begin
      spare_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (main_free) main_data_r <= spare_valid_r ? spare_data_r : i_data;
    if (!main_free && in_fire) spare_data_r <= i_data;
  end

  assign o_valid       = main_valid_r;
  assign o_data        = main_data_r;
  assign o_spare_valid = spare_valid_r;
  assign o_spare_data  = spare_data_r;

  // assertions
  property p_out_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid && !i_ready |=> o_valid && $stable(
        o_data
    );
  endproperty

  property p_spare_only_when_stalled;
    @(posedge i_clk) disable iff (!i_rst_n) spare_valid_r |-> main_valid_r;
  endproperty

  a_out_stable :
  assert property (p_out_stable);
  a_spare_only_when_stalled :
  assert property (p_spare_only_when_stalled);

endmodule
