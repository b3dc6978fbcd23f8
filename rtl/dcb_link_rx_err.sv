module dcb_link_rx_err
  import dcb_pkg::*;
#(
    parameter  int unsigned LANES = NUM_SLOTS + 1,
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned IDX_W = $clog2(LANES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // containment found the log full and unpopped in the cycle before
    input logic i_log_closed,

    input logic     [LANES-1:0] i_valid,
    input err_rec_t [LANES-1:0] i_rec,

    output logic                     o_err_valid,
    output err_rec_t                 o_err,
    output logic     [RX_LOST_W-1:0] o_err_lost
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned HELD_W = $clog2(DEPTH + 1);
  localparam int unsigned MAX_DROPS = LANES * DEPTH;
  localparam int unsigned DROP_W = $clog2(MAX_DROPS + 1);

  if (DROP_W != RX_LOST_W) begin : g_lost_width_check
    $error("RX_LOST_W must count every record the lanes can hold");
  end

  // A lane per source. While the log is closed every lane keeps only the record
  // arriving in that cycle, and the older ones that are not granted are dropped
  // at once, so no backlog reaches a full log one record per cycle.
  err_rec_t [LANES-1:0][ DEPTH-1:0] lane_r;
  logic     [LANES-1:0][ PTR_W-1:0] wr_ptr_r;
  logic     [LANES-1:0][ PTR_W-1:0] rd_ptr_r;
  logic     [LANES-1:0][HELD_W-1:0] held_r;
  logic     [LANES-1:0]             lane_full;
  logic     [LANES-1:0]             lane_empty;
  logic     [LANES-1:0]             lane_pop;
  logic     [LANES-1:0]             lane_push;
  err_rec_t [LANES-1:0]             lane_head;
  logic     [LANES-1:0]             grant;
  logic     [IDX_W-1:0]             grant_idx;

  function automatic logic [PTR_W-1:0] ptr_next(input logic [PTR_W-1:0] ptr);
    if (32'(ptr) == DEPTH - 1) return '0;
    return ptr + 1'b1;
  endfunction

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign lane_empty[l] = held_r[l] == '0;
    assign lane_full[l]  = 32'(held_r[l]) == DEPTH;
    assign lane_head[l]  = lane_r[l][rd_ptr_r[l]];
    assign lane_push[l]  = i_valid[l] && (i_log_closed || !lane_full[l] || lane_pop[l]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_ptr_r[l] <= '0;
        rd_ptr_r[l] <= '0;
        held_r[l]   <= '0;
      end else if (i_log_closed) begin
        wr_ptr_r[l] <= lane_push[l] ? ptr_next(wr_ptr_r[l]) : wr_ptr_r[l];
        rd_ptr_r[l] <= wr_ptr_r[l];
        held_r[l]   <= HELD_W'(lane_push[l]);
      end else begin
        if (lane_push[l]) wr_ptr_r[l] <= ptr_next(wr_ptr_r[l]);
        if (lane_pop[l]) rd_ptr_r[l] <= ptr_next(rd_ptr_r[l]);
        held_r[l] <= held_r[l] + HELD_W'(lane_push[l]) - HELD_W'(lane_pop[l]);
      end
    end

    always_ff @(posedge i_clk) begin
      if (lane_push[l]) lane_r[l][wr_ptr_r[l]] <= i_rec[l];
    end
  end

  // dropped records, reported in the next cycle
  logic [DROP_W-1:0] full_drops;
  logic [DROP_W-1:0] flushed;
  logic [DROP_W-1:0] drops;

  always_comb begin
    full_drops = '0;
    flushed = '0;
    for (int l = 0; l < LANES; l++) begin
      full_drops = full_drops + DROP_W'(i_valid[l] && !lane_push[l]);
      flushed = flushed + DROP_W'(held_r[l]);
    end
    flushed = flushed - DROP_W'(grant != '0);
    drops   = i_log_closed ? flushed : full_drops;
  end

  dcb_err_lost #(
      .MAX_DROPS(MAX_DROPS)
  ) u_err_lost (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_drop_count(drops),
      .o_lost_count(o_err_lost)
  );

  // one record a cycle towards containment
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
  logic [LANES-1:0] lane_held_ok;

  always_comb begin
    for (int l = 0; l < LANES; l++) lane_held_ok[l] = (32'(held_r[l]) <= DEPTH);
  end

  property p_lane_count;
    @(posedge i_clk) disable iff (!i_rst_n) lane_held_ok == '1;
  endproperty

  property p_no_backlog_when_closed(int l);
    @(posedge i_clk) disable iff (!i_rst_n) i_log_closed |=> held_r[l] <= 1;
  endproperty

  a_lane_count :
  assert property (p_lane_count);

  for (genvar l = 0; l < LANES; l++) begin : g_assert
    a_no_backlog_when_closed :
    assert property (p_no_backlog_when_closed(l));
  end

endmodule
