module dcb_filter_contain
  import dcb_pkg::*;
  import dcb_filter_pkg::*;
#(
    parameter  int unsigned SNOOPS = SNOOP_TRACKER_DEPTH,
    localparam int unsigned STOPS  = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // filter side
    input  logic       [SNOOPS-1:0] i_timer_start,
    input  gen_t       [SNOOPS-1:0] i_timer_count,
    input  logic       [SNOOPS-1:0] i_timed,
    output logic                    o_expire_valid,
    output snoop_idx_t              o_expire_idx,
    output gen_t                    o_expire_count,
    output logic                    o_sweep_start,
    input  logic                    i_sweep_done,
    input  logic                    i_idle,

    // containment side
    output logic                   o_start_valid,
    output snoop_idx_t             o_start_idx,
    output gen_t                   o_start_count,
    output logic       [STOPS-1:0] o_stop_valid,
    output snoop_idx_t [STOPS-1:0] o_stop_idx,
    input  logic                   i_expire_valid,
    input  snoop_idx_t             i_expire_idx,
    input  gen_t                   i_expire_count,
    input  logic                   i_drain,
    output logic                   o_drained
);

  // pending timer events, one start and two stops a cycle
  logic       [SNOOPS-1:0] start_due_r;
  logic       [SNOOPS-1:0] stop_due_r;
  logic       [SNOOPS-1:0] timed_r;
  logic       [SNOOPS-1:0] fell;
  logic       [SNOOPS-1:0] stop_vec;
  logic       [SNOOPS-1:0] stop_rest;
  logic                    stop_any0;
  logic                    stop_any1;
  snoop_idx_t              stop_idx0;
  snoop_idx_t              stop_idx1;
  logic       [SNOOPS-1:0] start_sent;
  logic       [SNOOPS-1:0] stop_sent;

  assign fell = timed_r & ~i_timed;

  dcb_pick #(
      .WIDTH(SNOOPS)
  ) u_start_pick (
      .i_bits (start_due_r),
      .o_valid(o_start_valid),
      .o_idx  (o_start_idx)
  );

  assign o_start_count = i_timer_count[o_start_idx];

  // a start wins over a stop of the same entry, so stops wait behind starts
  assign stop_vec = stop_due_r & ~start_due_r;

  dcb_pick #(
      .WIDTH(SNOOPS)
  ) u_stop_pick0 (
      .i_bits (stop_vec),
      .o_valid(stop_any0),
      .o_idx  (stop_idx0)
  );

  assign stop_rest = stop_vec & ~(SNOOPS'(1) << stop_idx0);

  dcb_pick #(
      .WIDTH(SNOOPS)
  ) u_stop_pick1 (
      .i_bits (stop_rest),
      .o_valid(stop_any1),
      .o_idx  (stop_idx1)
  );

  assign o_stop_valid = {stop_any1, stop_any0};
  assign o_stop_idx   = {stop_idx1, stop_idx0};

  always_comb begin
    start_sent = '0;
    stop_sent  = '0;
    if (o_start_valid) start_sent[o_start_idx] = 1'b1;
    if (stop_any0) stop_sent[stop_idx0] = 1'b1;
    if (stop_any1) stop_sent[stop_idx1] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_due_r <= '0;
      stop_due_r  <= '0;
      timed_r     <= '0;
    end else begin
      start_due_r <= ((start_due_r & ~start_sent) & ~fell) | i_timer_start;
      stop_due_r  <= ((stop_due_r & ~stop_sent) | fell) & ~i_timer_start;
      timed_r     <= i_timed;
    end
  end

  assign o_expire_valid = i_expire_valid;
  assign o_expire_idx   = i_expire_idx;
  assign o_expire_count = i_expire_count;

  // sweep at the start of a drain, drained once it and every snoop are done
  logic drain_r;
  logic swept_r;
  logic drained_r;

  assign o_sweep_start = i_drain && !drain_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_r   <= 1'b0;
      swept_r   <= 1'b0;
      drained_r <= 1'b0;
    end else begin
      drain_r   <= i_drain;
      swept_r   <= i_drain && drain_r;
      drained_r <= i_drain && swept_r && i_sweep_done && i_idle;
    end
  end

  // registered, because the drain request that gates it comes from containment
  assign o_drained = drained_r;

  // assertions
  property p_start_wins;
    @(posedge i_clk) disable iff (!i_rst_n) o_stop_valid[0] |-> !start_due_r[o_stop_idx[0]];
  endproperty

  property p_stops_apart;
    @(posedge i_clk) disable iff (!i_rst_n) o_stop_valid[1] |-> (o_stop_idx[1] != o_stop_idx[0]);
  endproperty

  a_start_wins :
  assert property (p_start_wins);
  a_stops_apart :
  assert property (p_stops_apart);

endmodule
