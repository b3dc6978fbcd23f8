module dcb_contain_log
  import dcb_pkg::*;
#(
    parameter  int unsigned SOURCES     = 8,
    parameter  int unsigned QUEUE_DEPTH = 4,
    parameter  int unsigned LOG_DEPTH   = 32,
    parameter  int unsigned LOST_W      = 16,
    parameter  int unsigned UNIT_LOST_W = 3,
    localparam int unsigned COUNT_W     = $clog2(LOG_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // fault streams, no ready
    input logic     [SOURCES-1:0] i_valid,
    input err_rec_t [SOURCES-1:0] i_rec,

    // records the units dropped at their own full queues
    input logic [UNIT_LOST_W-1:0] i_unit_lost,

    // every merged record, for the cause counters
    output logic     o_rec_valid,
    output err_rec_t o_rec,
    output logic     o_rec_logged,
    output logic     o_rec_lost,

    // log head and pop
    output logic                   o_log_valid,
    output err_rec_t               o_log_head,
    input  logic                   i_log_pop,
    output logic     [COUNT_W-1:0] o_log_count,
    output logic     [ LOST_W-1:0] o_lost_count,
    input  logic                   i_lost_clear
);

  localparam int unsigned REC_W = $bits(err_rec_t);
  localparam int unsigned SRC_W = (SOURCES > 1) ? $clog2(SOURCES) : 1;
  localparam int unsigned SUM_W = $clog2(SOURCES + 2 + (1 << UNIT_LOST_W));

  // a queue per source
  logic [SOURCES-1:0] queue_push;
  logic [SOURCES-1:0] queue_full;
  logic [SOURCES-1:0] queue_empty;
  logic [SOURCES-1:0] queue_pop;
  logic [SOURCES-1:0] queue_drop;
  err_rec_t [SOURCES-1:0] queue_head;
  logic [SOURCES-1:0][$clog2(QUEUE_DEPTH+1)-1:0] queue_count_unused;

  for (genvar s = 0; s < SOURCES; s++) begin : g_queue
    assign queue_push[s] = i_valid[s] && (!queue_full[s] || queue_pop[s]);
    assign queue_drop[s] = i_valid[s] && !queue_push[s];

    dcb_fifo #(
        .DEPTH(QUEUE_DEPTH),
        .WIDTH(REC_W)
    ) u_queue (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_push     (queue_push[s]),
        .i_push_data(i_rec[s]),
        .o_full     (queue_full[s]),
        .i_pop      (queue_pop[s]),
        .o_pop_data (queue_head[s]),
        .o_empty    (queue_empty[s]),
        .o_count    (queue_count_unused[s])
    );
  end

  // merge, one record per cycle
  logic [SRC_W-1:0] grant_idx;

  dcb_rr_arb #(
      .N(SOURCES)
  ) u_merge_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (~queue_empty),
      .i_advance  (1'b1),
      .o_grant    (queue_pop),
      .o_grant_idx(grant_idx)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_rec_valid <= 1'b0;
    else o_rec_valid <= queue_pop != '0;
  end

  always_ff @(posedge i_clk) begin
    if (queue_pop != '0) o_rec <= queue_head[grant_idx];
  end

  // log fifo; a pop in the cycle of a push into a full log keeps both
  logic log_full;
  logic log_empty;
  logic log_pop;

  assign log_pop = i_log_pop && !log_empty;
  assign o_rec_logged = o_rec_valid && (!log_full || log_pop);

  dcb_fifo #(
      .DEPTH(LOG_DEPTH),
      .WIDTH(REC_W)
  ) u_log (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (o_rec_logged),
      .i_push_data(o_rec),
      .o_full     (log_full),
      .i_pop      (log_pop),
      .o_pop_data (o_log_head),
      .o_empty    (log_empty),
      .o_count    (o_log_count)
  );

  assign o_log_valid = !log_empty;

  // records lost in a unit, at a full source queue or at a full log, saturating
  logic [SUM_W-1:0] lost_now;
  logic [ LOST_W:0] lost_sum;

  always_comb begin
    lost_now = SUM_W'(o_rec_valid && !o_rec_logged) + SUM_W'(i_unit_lost);
    for (int s = 0; s < SOURCES; s++) lost_now = lost_now + SUM_W'(queue_drop[s]);
    lost_sum = (LOST_W + 1)'(o_lost_count) + (LOST_W + 1)'(lost_now);
  end

  assign o_rec_lost = lost_now != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_lost_count <= '0;
    end else if (i_lost_clear) begin
      o_lost_count <= LOST_W'(lost_now);
    end else begin
      o_lost_count <= lost_sum[LOST_W] ? '1 : lost_sum[LOST_W-1:0];
    end
  end

  // assertions
  property p_cause_known(int s);
    @(posedge i_clk) disable iff (!i_rst_n) i_valid[s] |-> (i_rec[s].cause != ERR_NONE)
        && (32'(i_rec[s].cause) < NUM_ERR_CAUSES);
  endproperty

  property p_merge_onehot;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        queue_pop
    );
  endproperty

  property p_lost_saturates;
    @(posedge i_clk) disable iff (!i_rst_n) (o_lost_count == '1) && !i_lost_clear |=> (o_lost_count == '1);
  endproperty

  for (genvar s = 0; s < SOURCES; s++) begin : g_assert
    a_cause_known :
    assert property (p_cause_known(s));
  end

  a_merge_onehot :
  assert property (p_merge_onehot);
  a_lost_saturates :
  assert property (p_lost_saturates);

endmodule
