module dcb_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [    N-1:0] i_req,
    input  logic             i_advance,
    output logic [    N-1:0] o_grant,
    output logic [IDX_W-1:0] o_grant_idx
);

  logic [N-1:0] mask_r;
  logic [N-1:0] masked_req;
  logic [N-1:0] pick_masked;
  logic [N-1:0] pick_all;

  // requests at or above the pointer win first
  assign masked_req = i_req & mask_r;
  assign pick_masked = masked_req & (~masked_req + 1'b1);
  assign pick_all = i_req & (~i_req + 1'b1);
  assign o_grant = (masked_req != '0) ? pick_masked : pick_all;

  always_comb begin
    o_grant_idx = '0;
    for (int i = 0; i < N; i++) begin
      if (o_grant[i]) o_grant_idx = IDX_W'(i);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '1;
    end else if (i_advance && (o_grant != '0)) begin
      // mask of every position above the grant
      mask_r <= ~((o_grant << 1) - 1'b1);
    end
  end

  // assertions
  property p_onehot;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        o_grant
    );
  endproperty

  property p_grant_requested;
    @(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0;
  endproperty

  a_onehot :
  assert property (p_onehot);
  a_grant_requested :
  assert property (p_grant_requested);

endmodule
