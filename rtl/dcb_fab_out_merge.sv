module dcb_fab_out_merge #(
    parameter  int unsigned SOURCES = 2,
    parameter  int unsigned WIDTH   = 8,
    localparam int unsigned GRANT_W = (SOURCES > 1) ? $clog2(SOURCES) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic [SOURCES-1:0]            i_valid,
    output logic [SOURCES-1:0]            o_ready,
    input  logic [SOURCES-1:0][WIDTH-1:0] i_data,

    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  logic [SOURCES-1:0]            src_valid;
  logic [SOURCES-1:0][WIDTH-1:0] src_data;
  logic [SOURCES-1:0]            grant;
  logic [GRANT_W-1:0]            grant_idx;
  logic                          arb_valid;
  logic                          arb_ready;
  logic [  WIDTH-1:0]            arb_data;

  // Every source enters through a hold register, so its ready is a register
  // and no path runs from one unit through the arbiter into another. A skid
  // buffer here would add a cycle, because the hold passes a transfer straight on.
  for (genvar s = 0; s < SOURCES; s++) begin : g_hold
    dcb_fab_out_hold #(
        .WIDTH(WIDTH)
    ) u_hold (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_valid[s]),
        .o_ready(o_ready[s]),
        .i_data (i_data[s]),
        .o_valid(src_valid[s]),
        .i_ready(grant[s] && arb_ready),
        .o_data (src_data[s])
    );
  end

  dcb_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (src_valid),
      .i_advance  (arb_valid && arb_ready),
      .o_grant    (grant),
      .o_grant_idx(grant_idx)
  );

  assign arb_valid = |src_valid;
  assign arb_data  = src_data[grant_idx];

  dcb_skid #(
      .WIDTH(WIDTH)
  ) u_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(arb_valid),
      .o_ready(arb_ready),
      .i_data (arb_data),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_data)
  );

  // assertions
  property p_one_taken;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        src_valid & grant & {SOURCES{arb_ready}}
    );
  endproperty

  property p_grant_when_valid;
    @(posedge i_clk) disable iff (!i_rst_n) arb_valid |-> (grant & src_valid) != '0;
  endproperty

  a_one_taken :
  assert property (p_one_taken);
  a_grant_when_valid :
  assert property (p_grant_when_valid);

endmodule
