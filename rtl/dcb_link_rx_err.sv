module dcb_link_rx_err
  import dcb_pkg::*;
#(
    parameter  int unsigned LANES = NUM_SLOTS + 1,
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned IDX_W = $clog2(LANES)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic     [LANES-1:0] i_valid,
    input err_rec_t [LANES-1:0] i_rec,

    output logic     o_err_valid,
    output err_rec_t o_err,
    output logic     [RX_LOST_W-1:0] o_err_lost
);

  localparam int unsigned REC_W = $bits(err_rec_t);

  logic     [LANES-1:0]                      lane_full;
  logic     [LANES-1:0]                      lane_empty;
  logic     [LANES-1:0]                      lane_pop;
  logic     [LANES-1:0]                      lane_push;
  err_rec_t [LANES-1:0]                      lane_head;
  logic     [LANES-1:0]                      grant;
  logic     [LANES-1:0][$clog2(DEPTH+1)-1:0] lane_count;
  logic     [IDX_W-1:0]                      grant_idx;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign lane_push[l] = i_valid[l] && (!lane_full[l] || lane_pop[l]);

    dcb_fifo #(
        .DEPTH(DEPTH),
        .WIDTH(REC_W)
    ) u_fifo (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_push     (lane_push[l]),
        .i_push_data(i_rec[l]),
        .o_full     (lane_full[l]),
        .i_pop      (lane_pop[l]),
        .o_pop_data (lane_head[l]),
        .o_empty    (lane_empty[l]),
        .o_count    (lane_count[l])
    );
  end

  // a record that finds its lane full is dropped and reported as lost
  logic [$clog2(LANES+1)-1:0] drops;

  always_comb begin
    drops = '0;
    for (int l = 0; l < LANES; l++) drops = drops + (i_valid[l] && !lane_push[l]);
  end

  dcb_err_lost #(
      .MAX_DROPS(LANES)
  ) u_err_lost (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_drop_count(drops),
      .o_lost_count(o_err_lost)
  );

  dcb_rr_arb #(
      .N(LANES)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (~lane_empty),
      .i_advance  (1'b1),
      .o_grant    (grant),
      .o_grant_idx(grant_idx)
  );

  assign lane_pop = grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_err_valid <= 1'b0;
    else o_err_valid <= (grant != '0);
  end

  always_ff @(posedge i_clk) begin
    if (grant != '0) o_err <= lane_head[grant_idx];
  end

  // assertions
  logic [LANES-1:0] lane_count_ok;

  always_comb begin
    for (int l = 0; l < LANES; l++) lane_count_ok[l] = (32'(lane_count[l]) <= DEPTH);
  end

  property p_lane_count;
    @(posedge i_clk) disable iff (!i_rst_n) lane_count_ok == '1;
  endproperty

  a_lane_count :
  assert property (p_lane_count);

endmodule
