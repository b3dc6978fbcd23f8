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

    // records the units dropped at their own queues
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
    output logic                   o_log_closed,
    output logic     [ LOST_W-1:0] o_lost_count,
    input  logic                   i_lost_clear
);

  localparam int unsigned SRC_W = (SOURCES > 1) ? $clog2(SOURCES) : 1;
  localparam int unsigned PTR_W = (QUEUE_DEPTH > 1) ? $clog2(QUEUE_DEPTH) : 1;
  localparam int unsigned DEPTH_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned DROP_W = $clog2(SOURCES + 1);
  localparam int unsigned HELD_W = $clog2(SOURCES * QUEUE_DEPTH + 1);
  localparam int unsigned SUM_W = $clog2(SOURCES * QUEUE_DEPTH + SOURCES + 1 + (1 << UNIT_LOST_W));

  // log fifo; a pop in the cycle of a push into a full log keeps both
  logic log_full;
  logic log_empty;
  logic closed;
  logic log_pop;

  assign log_pop = i_log_pop && !log_empty;
  assign o_rec_logged = o_rec_valid && (!log_full || log_pop);
  assign closed = log_full && !log_pop;

  dcb_fifo #(
      .DEPTH(LOG_DEPTH),
      .WIDTH($bits(err_rec_t))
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

  // A queue per source. In a cycle in which the log is full and not popped,
  // every queue empties and keeps only the record arriving in that cycle, so a
  // backlog is counted lost at once instead of reaching the full log one record
  // per cycle. The head taken by the merge in that cycle still moves on.
  err_rec_t [SOURCES-1:0][QUEUE_DEPTH-1:0] queue_r;
  logic [SOURCES-1:0][PTR_W-1:0] wr_ptr_r;
  logic [SOURCES-1:0][PTR_W-1:0] rd_ptr_r;
  logic [SOURCES-1:0][DEPTH_W-1:0] held_r;
  logic [SOURCES-1:0] queue_empty;
  logic [SOURCES-1:0] queue_full;
  logic [SOURCES-1:0] queue_pop;
  logic [SOURCES-1:0] queue_push;
  logic [SOURCES-1:0] queue_drop;
  err_rec_t [SOURCES-1:0] queue_head;

  function automatic logic [PTR_W-1:0] ptr_next(input logic [PTR_W-1:0] ptr);
    if (32'(ptr) == QUEUE_DEPTH - 1) return '0;
    return ptr + 1'b1;
  endfunction

  for (genvar s = 0; s < SOURCES; s++) begin : g_queue
    assign queue_empty[s] = held_r[s] == '0;
    assign queue_full[s]  = 32'(held_r[s]) == QUEUE_DEPTH;
    assign queue_head[s]  = queue_r[s][rd_ptr_r[s]];
    assign queue_push[s]  = i_valid[s] && (closed || !queue_full[s] || queue_pop[s]);
    assign queue_drop[s]  = i_valid[s] && !queue_push[s];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_ptr_r[s] <= '0;
        rd_ptr_r[s] <= '0;
        held_r[s]   <= '0;
      end else if (closed) begin
        wr_ptr_r[s] <= queue_push[s] ? ptr_next(wr_ptr_r[s]) : wr_ptr_r[s];
        rd_ptr_r[s] <= wr_ptr_r[s];
        held_r[s]   <= DEPTH_W'(queue_push[s]);
      end else begin
        if (queue_push[s]) wr_ptr_r[s] <= ptr_next(wr_ptr_r[s]);
        if (queue_pop[s]) rd_ptr_r[s] <= ptr_next(rd_ptr_r[s]);
        held_r[s] <= held_r[s] + DEPTH_W'(queue_push[s]) - DEPTH_W'(queue_pop[s]);
      end
    end

    always_ff @(posedge i_clk) begin
      if (queue_push[s]) queue_r[s][wr_ptr_r[s]] <= i_rec[s];
    end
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

  // Drops at a full queue are counted a cycle late, because the fault streams
  // reach containment late in the cycle.
  logic [DROP_W-1:0] drops;
  logic [DROP_W-1:0] drop_r;

  always_comb begin
    drops = '0;
    for (int s = 0; s < SOURCES; s++) drops = drops + DROP_W'(queue_drop[s]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) drop_r <= '0;
    else drop_r <= drops;
  end

  // lost count, saturating
  logic [HELD_W-1:0] flushed;
  logic [ SUM_W-1:0] lost_now;
  logic [  LOST_W:0] lost_sum;

  always_comb begin
    flushed = '0;
    for (int s = 0; s < SOURCES; s++) begin
      flushed = flushed + HELD_W'(held_r[s]) - HELD_W'(queue_pop[s]);
    end
    if (!closed) flushed = '0;
    lost_now = SUM_W'(flushed) + SUM_W'(o_rec_valid && closed) + SUM_W'(drop_r)
        + SUM_W'(i_unit_lost);
    lost_sum = (LOST_W + 1)'(o_lost_count) + (LOST_W + 1)'(lost_now);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_lost_count <= '0;
    end else if (i_lost_clear) begin
      o_lost_count <= LOST_W'(lost_now);
    end else begin
      o_lost_count <= lost_sum[LOST_W] ? '1 : lost_sum[LOST_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rec_lost   <= 1'b0;
      o_log_closed <= 1'b0;
    end else begin
      o_rec_lost   <= lost_now != '0;
      o_log_closed <= closed;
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

  property p_held_range(int s);
    @(posedge i_clk) disable iff (!i_rst_n) 32'(held_r[s]) <= QUEUE_DEPTH;
  endproperty

  property p_no_backlog_when_closed(int s);
    @(posedge i_clk) disable iff (!i_rst_n) closed |=> held_r[s] <= 1;
  endproperty

  property p_lost_saturates;
    @(posedge i_clk) disable iff (!i_rst_n) (o_lost_count == '1) && !i_lost_clear |=> (o_lost_count == '1);
  endproperty

  for (genvar s = 0; s < SOURCES; s++) begin : g_assert
    a_cause_known :
    assert property (p_cause_known(s));
    a_held_range :
    assert property (p_held_range(s));
    a_no_backlog_when_closed :
    assert property (p_no_backlog_when_closed(s));
  end

  a_merge_onehot :
  assert property (p_merge_onehot);
  a_lost_saturates :
  assert property (p_lost_saturates);

endmodule
