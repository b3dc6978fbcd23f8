module dcb_contain_cancel
  import dcb_pkg::*;
#(
    parameter  int unsigned DEPTH       = TRACKER_DEPTH_DEFAULT,
    parameter  int unsigned FRESH_DEPTH = 4,
    parameter  int unsigned AGE_W       = 8,
    localparam int unsigned IDX_W       = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic             i_tick,
    input logic [AGE_W-1:0] i_tick_count,

    // stale marks as the tracker sets and clears them
    input logic             i_stale_set_valid,
    input logic [IDX_W-1:0] i_stale_set_idx,
    input gen_t             i_stale_set_gen,
    input logic             i_stale_clear_valid,
    input logic [IDX_W-1:0] i_stale_clear_idx,
    input gen_t             i_stale_clear_gen,
    input logic             i_clear_all,
    input logic             i_hold,

    // cancels to send
    output logic             o_cancel_valid,
    input  logic             i_cancel_ready,
    output logic [IDX_W-1:0] o_cancel_idx,
    output gen_t             o_cancel_gen,

    output logic             o_exhausted_valid,
    output logic [IDX_W-1:0] o_exhausted_idx,
    output logic             o_busy
);

  typedef logic [NUM_GEN-1:0] gen_mask_t;

  typedef struct packed {
    logic [IDX_W-1:0] idx;
    gen_t gen;
  } cancel_t;

  localparam int unsigned CANCEL_W = $bits(cancel_t);

  // mirrored stale masks
  gen_mask_t [DEPTH-1:0] stale_r;
  gen_mask_t clear_mask;
  gen_mask_t set_mask;
  gen_mask_t set_after;
  gen_mask_t clear_after;

  always_comb begin
    clear_mask = '0;
    set_mask   = '0;
    if (i_stale_clear_valid) clear_mask[i_stale_clear_gen] = 1'b1;
    if (i_stale_set_valid) set_mask[i_stale_set_gen] = 1'b1;
    set_after = stale_r[i_stale_set_idx] | set_mask;
    if (i_stale_clear_valid && (i_stale_clear_idx == i_stale_set_idx)) begin
      set_after = (stale_r[i_stale_set_idx] & ~clear_mask) | set_mask;
    end
    clear_after = stale_r[i_stale_clear_idx] & ~clear_mask;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear_all) begin
      stale_r <= '0;
    end else begin
      if (i_stale_clear_valid) stale_r[i_stale_clear_idx] <= clear_after;
      if (i_stale_set_valid) stale_r[i_stale_set_idx] <= set_after;
    end
  end

  // every generation stale
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_exhausted_valid <= 1'b0;
    else o_exhausted_valid <= i_stale_set_valid && (set_after == '1) && !i_clear_all;
  end

  always_ff @(posedge i_clk) begin
    if (i_stale_set_valid) o_exhausted_idx <= i_stale_set_idx;
  end

  // resend timer per entry, restarted by each new mark and stopped when none is left
  logic timer_stop;
  logic resend_valid;
  logic resend_ready;
  logic [IDX_W-1:0] resend_idx;
  logic timer_busy;

  assign timer_stop = i_stale_clear_valid && (clear_after == '0)
      && !(i_stale_set_valid && (i_stale_set_idx == i_stale_clear_idx));

  // a resend covers every generation still stale, so the timer's own is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  gen_t resend_gen_unused;
  logic resend_flag_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  dcb_contain_timers #(
      .DEPTH  (DEPTH),
      .STOPS  (1),
      .RESTART(1'b1),
      .AGE_W  (AGE_W)
  ) u_timers (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tick        (i_tick),
      .i_tick_count  (i_tick_count),
      .i_start_valid (i_stale_set_valid),
      .i_start_idx   (i_stale_set_idx),
      .i_start_gen   (i_stale_set_gen),
      .i_start_flag  (1'b0),
      .i_start_age   ('0),
      .i_stop_valid  (timer_stop),
      .i_stop_idx    (i_stale_clear_idx),
      .i_stop_all    (i_clear_all),
      .o_expire_valid(resend_valid),
      .i_expire_ready(resend_ready),
      .o_expire_idx  (resend_idx),
      .o_expire_gen  (resend_gen_unused),
      .o_expire_flag (resend_flag_unused),
      .o_busy        (timer_busy)
  );

  // first cancel of each mark
  logic fresh_push;
  logic fresh_full;
  logic fresh_pop;
  logic fresh_empty;
  cancel_t fresh_head;
  logic [$clog2(FRESH_DEPTH+1)-1:0] fresh_count_unused;

  // a mark that finds the queue full is left to the resend timer
  assign fresh_push = i_stale_set_valid && (!fresh_full || fresh_pop);

  dcb_fifo #(
      .DEPTH(FRESH_DEPTH),
      .WIDTH(CANCEL_W)
  ) u_fresh (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (fresh_push),
      .i_push_data({i_stale_set_idx, i_stale_set_gen}),
      .o_full     (fresh_full),
      .i_pop      (fresh_pop),
      .o_pop_data (fresh_head),
      .o_empty    (fresh_empty),
      .o_count    (fresh_count_unused)
  );

  // resend of every generation still stale, one per cycle
  logic seq_valid_r;
  logic [IDX_W-1:0] seq_idx_r;
  gen_mask_t seq_mask_r;
  gen_t seq_gen;
  logic seq_pop;
  gen_mask_t seq_left;

  always_comb begin
    seq_gen = '0;
    for (int g = NUM_GEN - 1; g >= 0; g--) begin
      if (seq_mask_r[g]) seq_gen = GEN_W'(g);
    end
    seq_left = seq_mask_r;
    if (seq_pop) seq_left[seq_gen] = 1'b0;
    if (i_stale_clear_valid && (i_stale_clear_idx == seq_idx_r)) seq_left = seq_left & ~clear_mask;
  end

  assign resend_ready = !seq_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear_all) begin
      seq_valid_r <= 1'b0;
    end else if (resend_valid && resend_ready) begin
      seq_valid_r <= 1'b1;
    end else if (seq_valid_r) begin
      seq_valid_r <= seq_left != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (resend_valid && resend_ready) begin
      seq_idx_r  <= resend_idx;
      seq_mask_r <= stale_r[resend_idx];
    end else begin
      seq_mask_r <= seq_left;
    end
  end

  // Output, fresh marks first, and while held everything is dropped. A CancelAck
  // that clears a generation waiting here withdraws its resend.
  logic seq_ready;

  assign seq_ready = seq_valid_r && (seq_mask_r != '0);
  assign o_cancel_valid = !i_hold && (!fresh_empty || seq_ready);
  assign o_cancel_idx = !fresh_empty ? fresh_head.idx : seq_idx_r;
  assign o_cancel_gen = !fresh_empty ? fresh_head.gen : seq_gen;
  assign fresh_pop = !fresh_empty && (i_hold || i_cancel_ready);
  assign seq_pop = seq_ready && (i_hold || (fresh_empty && i_cancel_ready));

  assign o_busy = timer_busy || !fresh_empty || seq_valid_r;

  // assertions
  property p_set_once;
    @(posedge i_clk) disable iff (!i_rst_n) i_stale_set_valid |-> !stale_r[i_stale_set_idx][i_stale_set_gen];
  endproperty

  property p_clear_marked;
    @(posedge i_clk) disable iff (!i_rst_n) i_stale_clear_valid |-> stale_r[i_stale_clear_idx][i_stale_clear_gen];
  endproperty

  a_set_once :
  assert property (p_set_once);
  a_clear_marked :
  assert property (p_clear_marked);

endmodule
