module dcb_fab_out_hold #(
    parameter int unsigned WIDTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // source side, with a registered ready
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,

    // arbiter side, passed straight through while the hold register is empty
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  logic             hold_valid_r;
  logic [WIDTH-1:0] hold_data_r;
  logic             in_fire;

  assign o_ready = i_rst_n && !hold_valid_r;
  assign in_fire = i_valid && o_ready;
  assign o_valid = hold_valid_r || in_fire;
  assign o_data  = hold_valid_r ? hold_data_r : i_data;

  // a transfer the arbiter does not take waits here
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= 1'b0;
    end else if (hold_valid_r) begin
      hold_valid_r <= !i_ready;
    end else begin
      hold_valid_r <= in_fire && !i_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_fire && !hold_valid_r && !i_ready) hold_data_r <= i_data;
  end

  // assertions
  property p_hold_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid && !i_ready |=> o_valid && $stable(
        o_data
    );
  endproperty

  a_hold_stable :
  assert property (p_hold_stable);

endmodule
