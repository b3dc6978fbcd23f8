module dcb_contain
  import dcb_pkg::*;
#(
    parameter  int unsigned TRACKER_DEPTH = TRACKER_DEPTH_DEFAULT,
    parameter  int unsigned LOG_DEPTH     = 32,
    localparam int unsigned IDX_W         = $clog2(TRACKER_DEPTH),
    localparam int unsigned SNP_IDX_W     = $clog2(SNOOP_TRACKER_DEPTH),
    localparam int unsigned PERIOD_W      = 16,
    localparam int unsigned AGE_W         = 8,
    localparam int unsigned STOPS         = 2,
    localparam int unsigned LOG_COUNT_W   = $clog2(LOG_DEPTH + 1),
    localparam int unsigned LOST_W        = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // configuration
    input logic                i_cfg_link_en,
    input logic                i_cfg_quiesce,
    input logic [PERIOD_W-1:0] i_cfg_tick_period,
    input logic [   AGE_W-1:0] i_cfg_tick_count,

    // status
    output logic o_link_en,
    output logic o_link_en_clear,
    output logic o_draining,
    output logic o_quiesced,

    // link units
    input  logic             i_link_up,
    output logic             o_tick,
    output logic [AGE_W-1:0] o_tick_count,
    output logic             o_tx_drain,
    input  logic             i_tx_idle,
    output logic             o_rx_flush,

    // fabric flush
    output logic o_flush_req,
    input  logic i_flush_done,

    // drain and quiesce of the trackers and the filter
    output logic o_drain_req,
    output logic o_clear_stale,
    output logic o_hold_new,
    input  logic i_out_drained,
    input  logic i_in_drained,
    input  logic i_filter_drained,
    input  logic i_out_idle,
    input  logic i_in_idle,
    input  logic i_filter_idle,

    // outbound entry timers
    input  logic                        i_out_start_valid,
    input  logic [IDX_W-1:0]            i_out_start_idx,
    input  gen_t                        i_out_start_gen,
    input  logic [AGE_W-1:0]            i_out_start_age,
    input  logic [STOPS-1:0]            i_out_stop_valid,
    input  logic [STOPS-1:0][IDX_W-1:0] i_out_stop_idx,
    output logic                        o_out_expire_valid,
    output logic [IDX_W-1:0]            o_out_expire_idx,
    output gen_t                        o_out_expire_gen,
    input  logic                        i_out_write_lost,

    // outbound stale marks and cancels
    input  logic             i_out_stale_set_valid,
    input  logic [IDX_W-1:0] i_out_stale_set_idx,
    input  gen_t             i_out_stale_set_gen,
    input  logic             i_out_stale_clear_valid,
    input  logic [IDX_W-1:0] i_out_stale_clear_idx,
    input  gen_t             i_out_stale_clear_gen,
    output logic             o_out_cancel_valid,
    input  logic             i_out_cancel_ready,
    output logic [IDX_W-1:0] o_out_cancel_idx,
    output gen_t             o_out_cancel_gen,
    input  req_report_t      i_out_req_report,

    // snoop-tracker entry timers, and the snoop tracker's take-down
    input  logic                                i_snp_start_valid,
    input  logic [SNP_IDX_W-1:0]                i_snp_start_idx,
    input  logic                                i_snp_lost,
    input  gen_t                                i_snp_start_count,
    input  logic [    STOPS-1:0]                i_snp_stop_valid,
    input  logic [    STOPS-1:0][SNP_IDX_W-1:0] i_snp_stop_idx,
    output logic                                o_snp_expire_valid,
    output logic [SNP_IDX_W-1:0]                o_snp_expire_idx,
    output gen_t                                o_snp_expire_count,

    // inbound waits for far data
    input  logic                        i_in_start_valid,
    input  logic [IDX_W-1:0]            i_in_start_idx,
    input  logic [STOPS-1:0]            i_in_stop_valid,
    input  logic [STOPS-1:0][IDX_W-1:0] i_in_stop_idx,
    output logic                        o_in_expire_valid,
    output logic [IDX_W-1:0]            o_in_expire_idx,

    // fault streams
    input logic     i_rx_err_valid,
    input err_rec_t i_rx_err,
    input logic     i_tx_err_valid,
    input err_rec_t i_tx_err,
    input logic     i_out_err_valid,
    input err_rec_t i_out_err,
    input logic     i_in_err_valid,
    input err_rec_t i_in_err,
    input logic     i_filter_err_valid,
    input err_rec_t i_filter_err,

    // records dropped at a unit's own full queue
    input logic [   OUT_LOST_W-1:0] i_out_err_lost,
    input logic [    IN_LOST_W-1:0] i_in_err_lost,
    input logic [    TX_LOST_W-1:0] i_tx_err_lost,
    input logic [    RX_LOST_W-1:0] i_rx_err_lost,
    input logic [FILTER_LOST_W-1:0] i_filter_err_lost,

    // records for the cause counters, and the log
    output logic                       o_rec_valid,
    output err_rec_t                   o_rec,
    output logic                       o_rec_logged,
    output logic                       o_rec_lost,
    output logic                       o_log_valid,
    output err_rec_t                   o_log_head,
    input  logic                       i_log_pop,
    output logic     [LOG_COUNT_W-1:0] o_log_count,
    output logic                       o_log_closed,
    output logic     [     LOST_W-1:0] o_log_lost,
    input  logic                       i_log_lost_clear
);

  localparam int unsigned SOURCES = 7;

  // timebase; a period of 0 acts as 1 and a count below 2 as 2
  logic [PERIOD_W-1:0] period_last_r;
  logic [PERIOD_W-1:0] tick_count_r;
  logic                tick_r;
  logic [   AGE_W-1:0] count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      period_last_r <= '0;
      count_r <= AGE_W'(2);
    end else begin
      period_last_r <= (i_cfg_tick_period == '0) ? '0 : i_cfg_tick_period - 1'b1;
      count_r <= (i_cfg_tick_count < AGE_W'(2)) ? AGE_W'(2) : i_cfg_tick_count;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_count_r <= '0;
      tick_r <= 1'b0;
    end else begin
      tick_r <= tick_count_r >= period_last_r;
      tick_count_r <= (tick_count_r >= period_last_r) ? '0 : tick_count_r + 1'b1;
    end
  end

  assign o_tick = tick_r;
  assign o_tick_count = count_r;

  // drain sequencer
  logic take_down_r;
  logic finished;
  logic link_fell;
  logic drain_clear;

  assign finished = i_out_drained && i_in_drained && i_filter_drained && i_tx_idle;

  dcb_contain_drain u_drain (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg_link_en  (i_cfg_link_en),
      .i_cfg_quiesce  (i_cfg_quiesce),
      .i_link_up      (i_link_up),
      .o_link_en      (o_link_en),
      .o_link_en_clear(o_link_en_clear),
      .i_take_down    (take_down_r),
      .o_link_fell    (link_fell),
      .o_draining     (o_draining),
      .o_finish_req   (o_drain_req),
      .i_finished     (finished),
      .o_flush_req    (o_flush_req),
      .i_flush_done   (i_flush_done),
      .o_clear        (drain_clear),
      .o_hold_new     (o_hold_new),
      .i_idle         (i_out_idle && i_in_idle && i_filter_idle),
      .o_quiesced     (o_quiesced)
  );

  assign o_tx_drain = o_draining;
  assign o_rx_flush = o_draining;
  assign o_clear_stale = drain_clear;

  // The outbound and snoop timers carry no flag, and no busy output is needed
  // because the drain waits on the trackers themselves.
  /* verilator lint_off UNUSEDSIGNAL */
  logic out_flag_unused;
  logic snp_flag_unused;
  logic out_busy_unused;
  logic snp_busy_unused;
  logic in_busy_unused;
  logic out_cancel_busy_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  // outbound timers
  dcb_contain_timers #(
      .DEPTH(TRACKER_DEPTH),
      .STOPS(STOPS),
      .AGED (1'b1),
      .AGE_W(AGE_W)
  ) u_out_timers (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tick        (tick_r),
      .i_tick_count  (count_r),
      .i_start_valid (i_out_start_valid),
      .i_start_idx   (i_out_start_idx),
      .i_start_gen   (i_out_start_gen),
      .i_start_flag  (1'b0),
      .i_start_age   (i_out_start_age),
      .i_stop_valid  (i_out_stop_valid),
      .i_stop_idx    (i_out_stop_idx),
      .i_stop_all    (1'b0),
      .i_restart_valid('0),
      .i_restart_idx ('0),
      .o_expire_valid(o_out_expire_valid),
      .i_expire_ready(1'b1),
      .o_expire_idx  (o_out_expire_idx),
      .o_expire_gen  (o_out_expire_gen),
      .o_expire_flag (out_flag_unused),
      .o_busy        (out_busy_unused)
  );

  // Inbound timers run without a generation, because the inbound tracker checks its own
  // entry state at expiry.
  /* verilator lint_off UNUSEDSIGNAL */
  gen_t in_gen_unused;
  logic in_flag_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  // snoop-tracker timers
  dcb_contain_timers #(
      .DEPTH(SNOOP_TRACKER_DEPTH),
      .STOPS(STOPS),
      .AGE_W(AGE_W)
  ) u_snp_timers (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tick        (tick_r),
      .i_tick_count  (count_r),
      .i_start_valid (i_snp_start_valid),
      .i_start_idx   (i_snp_start_idx),
      .i_start_gen   (i_snp_start_count),
      .i_start_flag  (1'b0),
      .i_start_age   ('0),
      .i_stop_valid  (i_snp_stop_valid),
      .i_stop_idx    (i_snp_stop_idx),
      .i_stop_all    (1'b0),
      .i_restart_valid('0),
      .i_restart_idx ('0),
      .o_expire_valid(o_snp_expire_valid),
      .i_expire_ready(1'b1),
      .o_expire_idx  (o_snp_expire_idx),
      .o_expire_gen  (o_snp_expire_count),
      .o_expire_flag (snp_flag_unused),
      .o_busy        (snp_busy_unused)
  );

  // inbound timers
  dcb_contain_timers #(
      .DEPTH(TRACKER_DEPTH),
      .STOPS(STOPS),
      .AGE_W(AGE_W)
  ) u_in_timers (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tick        (tick_r),
      .i_tick_count  (count_r),
      .i_start_valid (i_in_start_valid),
      .i_start_idx   (i_in_start_idx),
      .i_start_gen   ('0),
      .i_start_flag  (1'b0),
      .i_start_age   ('0),
      .i_stop_valid  (i_in_stop_valid),
      .i_stop_idx    (i_in_stop_idx),
      .i_stop_all    (1'b0),
      .i_restart_valid('0),
      .i_restart_idx ('0),
      .o_expire_valid(o_in_expire_valid),
      .i_expire_ready(1'b1),
      .o_expire_idx  (o_in_expire_idx),
      .o_expire_gen  (in_gen_unused),
      .o_expire_flag (in_flag_unused),
      .o_busy        (in_busy_unused)
  );

  // outbound Cancel schedule
  logic out_exhausted_valid;
  logic [IDX_W-1:0] out_exhausted_idx;

  dcb_contain_cancel #(
      .DEPTH(TRACKER_DEPTH),
      .AGE_W(AGE_W)
  ) u_out_cancel (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_tick             (tick_r),
      .i_tick_count       (count_r),
      .i_stale_set_valid  (i_out_stale_set_valid),
      .i_stale_set_idx    (i_out_stale_set_idx),
      .i_stale_set_gen    (i_out_stale_set_gen),
      .i_stale_clear_valid(i_out_stale_clear_valid),
      .i_stale_clear_idx  (i_out_stale_clear_idx),
      .i_stale_clear_gen  (i_out_stale_clear_gen),
      .i_clear_all        (drain_clear),
      .i_hold             (o_draining),
      .o_cancel_valid     (o_out_cancel_valid),
      .i_cancel_ready     (i_out_cancel_ready),
      .o_cancel_idx       (o_out_cancel_idx),
      .o_cancel_gen       (o_out_cancel_gen),
      .i_report           (i_out_req_report),
      .o_exhausted_valid  (out_exhausted_valid),
      .o_exhausted_idx    (out_exhausted_idx),
      .o_busy             (out_cancel_busy_unused)
  );

  // faults that take the link down
  logic credit_timeout;

  assign credit_timeout = i_tx_err_valid && (i_tx_err.cause == ERR_CREDIT_TIMEOUT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_down_r <= 1'b0;
    end else begin
      take_down_r <= out_exhausted_valid || credit_timeout || i_snp_lost || i_out_write_lost;
    end
  end

  // records raised here
  err_rec_t out_exhausted_rec;
  err_rec_t link_down_rec;

  always_comb begin
    out_exhausted_rec = '0;
    out_exhausted_rec.cause = ERR_GENERATIONS_EXHAUSTED;
    out_exhausted_rec.tag = LTAG_W'(out_exhausted_idx);
    link_down_rec = '0;
    link_down_rec.cause = ERR_LINK_DOWN;
  end

  // unit losses, summed a cycle ahead of the lost count
  localparam int unsigned UNIT_LOST_W = $clog2(
      (1 << OUT_LOST_W) + (1 << IN_LOST_W) + (1 << TX_LOST_W) + (1 << RX_LOST_W)
          + (1 << FILTER_LOST_W) - 4
  );

  logic [UNIT_LOST_W-1:0] unit_lost_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unit_lost_r <= '0;
    end else begin
      unit_lost_r <= UNIT_LOST_W'(i_out_err_lost) + UNIT_LOST_W'(i_in_err_lost)
          + UNIT_LOST_W'(i_tx_err_lost) + UNIT_LOST_W'(i_rx_err_lost)
          + UNIT_LOST_W'(i_filter_err_lost);
    end
  end

  // The log pop from the registers is registered before it reaches the log.
  // A pop of an empty log is dropped here rather than carried into a cycle in
  // which a new record may have arrived unseen. The head read by the pop is
  // still the one shown, because an APB transfer takes at least two cycles.
  logic log_pop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) log_pop_r <= 1'b0;
    else log_pop_r <= i_log_pop && o_log_valid;
  end

  // error log
  dcb_contain_log #(
      .SOURCES    (SOURCES),
      .LOG_DEPTH  (LOG_DEPTH),
      .LOST_W     (LOST_W),
      .UNIT_LOST_W(UNIT_LOST_W)
  ) u_log (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid({
        link_fell,
        out_exhausted_valid,
        i_filter_err_valid,
        i_in_err_valid,
        i_out_err_valid,
        i_tx_err_valid,
        i_rx_err_valid
      }),
      .i_rec({
        link_down_rec, out_exhausted_rec, i_filter_err, i_in_err, i_out_err, i_tx_err, i_rx_err
      }),
      .i_unit_lost(unit_lost_r),
      .o_rec_valid(o_rec_valid),
      .o_rec(o_rec),
      .o_rec_logged(o_rec_logged),
      .o_rec_lost(o_rec_lost),
      .o_log_valid(o_log_valid),
      .o_log_head(o_log_head),
      .i_log_pop(log_pop_r),
      .o_log_count(o_log_count),
      .o_log_closed(o_log_closed),
      .o_lost_count(o_log_lost),
      .i_lost_clear(i_log_lost_clear)
  );

  // assertions
  property p_link_en_low_in_reset;
    @(posedge i_clk) !i_rst_n |-> !o_link_en;
  endproperty

  property p_flush_with_link_en_low;
    @(posedge i_clk) disable iff (!i_rst_n) o_flush_req |-> !o_link_en;
  endproperty

  property p_tick_spacing;
    @(posedge i_clk) disable iff (!i_rst_n) tick_r && (period_last_r != '0) |=> !tick_r;
  endproperty

  a_link_en_low_in_reset :
  assert property (p_link_en_low_in_reset);
  a_flush_with_link_en_low :
  assert property (p_flush_with_link_en_low);
  a_tick_spacing :
  assert property (p_tick_spacing);

endmodule
