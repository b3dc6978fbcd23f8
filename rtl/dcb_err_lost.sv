module dcb_err_lost #(
    parameter  int unsigned MAX_DROPS = 5,
    parameter  int unsigned BACKLOG_W = 16,
    localparam int unsigned DROP_W    = $clog2(MAX_DROPS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic [DROP_W-1:0] i_drop_count,
    output logic              o_lost
);

  // Records can be dropped several to a cycle but are reported one per cycle, so the excess
  // waits in a backlog. The backlog saturates rather than wraps, like the counters it feeds.
  localparam logic [BACKLOG_W-1:0] BACKLOG_MAX = '1;

  logic [BACKLOG_W-1:0] backlog_r;
  logic [  BACKLOG_W:0] backlog_sum;
  logic                 report;

  assign report = (backlog_r != '0) || (i_drop_count != '0);
  assign backlog_sum = (BACKLOG_W + 1)'(backlog_r) + (BACKLOG_W + 1)'(i_drop_count)
      - (BACKLOG_W + 1)'(report);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      backlog_r <= '0;
      o_lost    <= 1'b0;
    end else begin
      backlog_r <= backlog_sum[BACKLOG_W] ? BACKLOG_MAX : backlog_sum[BACKLOG_W-1:0];
      o_lost    <= report;
    end
  end

  // assertions
  property p_drops_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(i_drop_count) <= MAX_DROPS;
  endproperty

  a_drops_in_range :
  assert property (p_drops_in_range);

endmodule
