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

    // withdrawn requests and Cancels sent, from link transmit
    input req_report_t i_report,

    output logic             o_exhausted_valid,
    output logic [IDX_W-1:0] o_exhausted_idx,
    output logic             o_busy
);

  typedef logic [NUM_GEN-1:0] gen_mask_t;

  typedef struct packed {
    logic [IDX_W-1:0] idx;
    gen_t gen;
  } cancel_t;

  // Reports from link transmit are registered here, a cycle after the tracker
  // takes them. A copy handed over in that cycle for a withdrawn mark is dropped
  // by the tracker, and a resend timer restarts a cycle after its copy left.
  req_report_t report_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear_all) report_r <= '0;
    else report_r <= i_report;
  end

  // Mirrored stale masks. A mark also clears when its request is withdrawn from the
  // send queue.
  gen_mask_t [DEPTH-1:0] stale_r;
  gen_mask_t [DEPTH-1:0] stale_nxt;
  logic [IDX_W-1:0] withdraw_idx;
  logic withdraw_valid;
  gen_mask_t clear_mask;
  gen_mask_t set_mask;
  gen_mask_t withdraw_mask;
  gen_mask_t set_row;
  gen_mask_t clear_row;
  gen_mask_t withdraw_row;
  gen_mask_t set_after;
  gen_mask_t clear_after;
  gen_mask_t withdraw_after;

  // a withdrawal after a faulty early CancelAck finds its mark already clear
  assign withdraw_idx = IDX_W'(report_r.withdrawn.tag);
  assign withdraw_row = stale_r[withdraw_idx];
  assign withdraw_valid = report_r.withdrawn.valid && withdraw_row[report_r.withdrawn.gen];

  // Clearing a bit that is not set changes nothing, so the withdraw mask needs no
  // lookup of the mark.
  always_comb begin
    clear_mask = '0;
    set_mask = '0;
    withdraw_mask = '0;
    if (i_stale_clear_valid) clear_mask[i_stale_clear_gen] = 1'b1;
    if (i_stale_set_valid) set_mask[i_stale_set_gen] = 1'b1;
    if (report_r.withdrawn.valid) withdraw_mask[report_r.withdrawn.gen] = 1'b1;
  end

  function automatic gen_mask_t row_next(gen_mask_t row, logic [IDX_W-1:0] idx);
    gen_mask_t next;
    next = row;
    if (i_stale_clear_valid && (i_stale_clear_idx == idx)) next = next & ~clear_mask;
    if (report_r.withdrawn.valid && (withdraw_idx == idx)) next = next & ~withdraw_mask;
    if (i_stale_set_valid && (i_stale_set_idx == idx)) next = next | set_mask;
    return next;
  endfunction

  always_comb begin
    for (int e = 0; e < DEPTH; e++) stale_nxt[e] = row_next(stale_r[e], IDX_W'(e));
  end

  // rows after this cycle's changes, each from its own registered row
  assign set_row = stale_r[i_stale_set_idx];
  assign clear_row = stale_r[i_stale_clear_idx];
  assign set_after = row_next(set_row, i_stale_set_idx);
  assign clear_after = row_next(clear_row, i_stale_clear_idx);
  assign withdraw_after = row_next(withdraw_row, withdraw_idx);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear_all) stale_r <= '0;
    else stale_r <= stale_nxt;
  end

  // every generation stale
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_exhausted_valid <= 1'b0;
    else o_exhausted_valid <= i_stale_set_valid && (set_after == '1) && !i_clear_all;
  end

  always_ff @(posedge i_clk) begin
    if (i_stale_set_valid) o_exhausted_idx <= i_stale_set_idx;
  end

  // Resend timer per entry. It is stopped when a copy is handed over and started
  // again when any copy of the entry leaves, so the next copy follows a whole
  // timeout after the last one sent. A mark that finds the fresh queue full starts
  // it at once. A cleared mark that leaves others restarts it, because a copy
  // withdrawn for that mark never reports leaving.
  localparam int unsigned CANCEL_STOPS = 3;
  localparam int unsigned CANCEL_RESTARTS = 3;

  logic handover;
  logic fresh_push;
  logic resend_valid;
  logic resend_ready;
  logic [IDX_W-1:0] resend_idx;
  logic timer_busy;
  logic [CANCEL_STOPS-1:0] stop_valid;
  logic [CANCEL_STOPS-1:0][IDX_W-1:0] stop_idx;
  logic [CANCEL_RESTARTS-1:0] restart_valid;
  logic [CANCEL_RESTARTS-1:0][IDX_W-1:0] restart_idx;
  logic clear_alone;
  logic withdraw_alone;

  assign clear_alone = !(i_stale_set_valid && (i_stale_set_idx == i_stale_clear_idx));
  assign withdraw_alone = !(i_stale_set_valid && (i_stale_set_idx == withdraw_idx));
  assign stop_valid = {
    withdraw_valid && (withdraw_after == '0) && withdraw_alone,
    i_stale_clear_valid && (clear_after == '0) && clear_alone,
    handover
  };
  assign stop_idx = {withdraw_idx, i_stale_clear_idx, o_cancel_idx};
  assign restart_valid = {
    withdraw_valid && (withdraw_after != '0),
    i_stale_clear_valid && (clear_after != '0),
    report_r.cancel_sent.valid
  };
  assign restart_idx = {withdraw_idx, i_stale_clear_idx, IDX_W'(report_r.cancel_sent.tag)};

  // a resend covers every generation still stale, so the timer's own is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  gen_t resend_gen_unused;
  logic resend_flag_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  dcb_contain_timers #(
      .DEPTH   (DEPTH),
      .STOPS   (CANCEL_STOPS),
      .RESTARTS(CANCEL_RESTARTS),
      .AGE_W   (AGE_W)
  ) u_timers (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_tick         (i_tick),
      .i_tick_count   (i_tick_count),
      .i_start_valid  (i_stale_set_valid && !fresh_push),
      .i_start_idx    (i_stale_set_idx),
      .i_start_gen    (i_stale_set_gen),
      .i_start_flag   (1'b0),
      .i_start_age    ('0),
      .i_stop_valid   (stop_valid),
      .i_stop_idx     (stop_idx),
      .i_stop_all     (i_clear_all),
      .i_restart_valid(restart_valid),
      .i_restart_idx  (restart_idx),
      .o_expire_valid (resend_valid),
      .i_expire_ready (resend_ready),
      .o_expire_idx   (resend_idx),
      .o_expire_gen   (resend_gen_unused),
      .o_expire_flag  (resend_flag_unused),
      .o_busy         (timer_busy)
  );

  // first cancel of each mark
  // A queued copy whose mark clears is dropped at the head even when the same
  // generation is marked again meanwhile, because the new mark queues its own copy
  // and the pending bits cannot count two.
  localparam int unsigned FRESH_PTR_W = (FRESH_DEPTH > 1) ? $clog2(FRESH_DEPTH) : 1;
  localparam int unsigned FRESH_CNT_W = $clog2(FRESH_DEPTH + 1);

  cancel_t [FRESH_DEPTH-1:0] fresh_r;
  logic [FRESH_DEPTH-1:0] fresh_live_r;
  logic [FRESH_PTR_W-1:0] fresh_wr_r;
  logic [FRESH_PTR_W-1:0] fresh_rd_r;
  logic [FRESH_CNT_W-1:0] fresh_count_r;
  logic fresh_full;
  logic fresh_pop;
  logic fresh_empty;
  cancel_t fresh_head;
  logic fresh_head_live;
  logic [FRESH_DEPTH-1:0] fresh_kill;

  function automatic logic [FRESH_PTR_W-1:0] fresh_next(logic [FRESH_PTR_W-1:0] ptr);
    if (32'(ptr) == FRESH_DEPTH - 1) return '0;
    return ptr + 1'b1;
  endfunction

  assign fresh_full = 32'(fresh_count_r) == FRESH_DEPTH;
  assign fresh_empty = fresh_count_r == '0;
  assign fresh_head = fresh_r[fresh_rd_r];
  assign fresh_head_live = fresh_live_r[fresh_rd_r];

  // a mark that finds the queue full is left to the resend timer
  assign fresh_push = i_stale_set_valid && (!fresh_full || fresh_pop);

  always_comb begin
    for (int q = 0; q < FRESH_DEPTH; q++) begin
      fresh_kill[q] = (i_stale_clear_valid && (fresh_r[q].idx == i_stale_clear_idx)
          && (fresh_r[q].gen == i_stale_clear_gen))
          || (withdraw_valid && (fresh_r[q].idx == withdraw_idx)
          && (fresh_r[q].gen == report_r.withdrawn.gen));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear_all) begin
      fresh_wr_r <= '0;
      fresh_rd_r <= '0;
      fresh_count_r <= '0;
      fresh_live_r <= '0;
    end else begin
      if (fresh_push) fresh_wr_r <= fresh_next(fresh_wr_r);
      if (fresh_pop) fresh_rd_r <= fresh_next(fresh_rd_r);
      fresh_count_r <= fresh_count_r + FRESH_CNT_W'(fresh_push) - FRESH_CNT_W'(fresh_pop);
      for (int q = 0; q < FRESH_DEPTH; q++) begin
        if (fresh_push && (fresh_wr_r == FRESH_PTR_W'(q))) fresh_live_r[q] <= 1'b1;
        else if (fresh_kill[q] || (fresh_pop && (fresh_rd_r == FRESH_PTR_W'(q)))) begin
          fresh_live_r[q] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fresh_push) fresh_r[fresh_wr_r] <= '{idx: i_stale_set_idx, gen: i_stale_set_gen};
  end

  // Copies queued or on their way, per generation. An expiry that finds any copy of
  // its entry here is dropped, because the timer can have run out while a later copy
  // waited, and that copy's leaving restarts the timer.
  gen_mask_t [DEPTH-1:0] pending_r;
  gen_mask_t [DEPTH-1:0] pending_nxt;
  logic [DEPTH-1:0] pending_any;
  logic [IDX_W-1:0] sent_idx;
  gen_mask_t sent_mask;
  logic resend_load;

  assign sent_idx = IDX_W'(report_r.cancel_sent.tag);
  assign resend_load = resend_valid && resend_ready && !pending_any[resend_idx];

  always_comb begin
    for (int e = 0; e < DEPTH; e++) pending_any[e] = pending_r[e] != '0;
  end

  always_comb begin
    sent_mask = '0;
    if (report_r.cancel_sent.valid) sent_mask[report_r.cancel_sent.gen] = 1'b1;
    for (int e = 0; e < DEPTH; e++) begin
      pending_nxt[e] = pending_r[e];
      if (report_r.cancel_sent.valid && (sent_idx == IDX_W'(e))) begin
        pending_nxt[e] = pending_nxt[e] & ~sent_mask;
      end
      if (fresh_push && (i_stale_set_idx == IDX_W'(e))) pending_nxt[e] = pending_nxt[e] | set_mask;
      if (resend_load && (resend_idx == IDX_W'(e))) pending_nxt[e] = pending_nxt[e] | stale_r[e];
      if (i_stale_clear_valid && (i_stale_clear_idx == IDX_W'(e))) begin
        pending_nxt[e] = pending_nxt[e] & ~clear_mask;
      end
      if (withdraw_valid && (withdraw_idx == IDX_W'(e))) begin
        pending_nxt[e] = pending_nxt[e] & ~withdraw_mask;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear_all) pending_r <= '0;
    else pending_r <= pending_nxt;
  end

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
  end

  always_comb begin
    seq_left = seq_mask_r;
    if (seq_pop) seq_left[seq_gen] = 1'b0;
    if (i_stale_clear_valid && (i_stale_clear_idx == seq_idx_r)) seq_left = seq_left & ~clear_mask;
    if (withdraw_valid && (withdraw_idx == seq_idx_r)) seq_left = seq_left & ~withdraw_mask;
  end

  assign resend_ready = !seq_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear_all) begin
      seq_valid_r <= 1'b0;
    end else if (resend_load) begin
      seq_valid_r <= 1'b1;
    end else if (seq_valid_r) begin
      seq_valid_r <= seq_left != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (resend_load) begin
      seq_idx_r  <= resend_idx;
      seq_mask_r <= stale_r[resend_idx];
    end else begin
      seq_mask_r <= seq_left;
    end
  end

  // Output, fresh marks first, and while held everything is dropped. A copy whose
  // mark has cleared, or clears in this cycle, is dropped here, because its handover
  // would stop the timer that the clear has just restarted.
  logic seq_ready;
  logic [IDX_W-1:0] out_idx;
  gen_t out_gen;
  logic out_live;

  assign seq_ready = seq_valid_r && (seq_mask_r != '0);
  assign out_idx = !fresh_empty ? fresh_head.idx : seq_idx_r;
  assign out_gen = !fresh_empty ? fresh_head.gen : seq_gen;
  assign out_live = (fresh_empty || fresh_head_live) && stale_r[out_idx][out_gen]
      && !(i_stale_clear_valid && (i_stale_clear_idx == out_idx) && (i_stale_clear_gen == out_gen))
      && !(withdraw_valid && (withdraw_idx == out_idx) && (report_r.withdrawn.gen == out_gen));
  assign o_cancel_valid = !i_hold && (!fresh_empty || seq_ready) && out_live;
  assign o_cancel_idx = out_idx;
  assign o_cancel_gen = out_gen;
  assign fresh_pop = !fresh_empty && (i_hold || i_cancel_ready || !out_live);
  assign seq_pop = seq_ready && (i_hold || (fresh_empty && (i_cancel_ready || !out_live)));
  assign handover = o_cancel_valid && i_cancel_ready;

  assign o_busy = timer_busy || !fresh_empty || seq_valid_r;

  // assertions
  property p_set_once;
    @(posedge i_clk) disable iff (!i_rst_n) i_stale_set_valid |-> !stale_r[i_stale_set_idx][i_stale_set_gen];
  endproperty

  property p_clear_marked;
    @(posedge i_clk) disable iff (!i_rst_n) i_stale_clear_valid |-> stale_r[i_stale_clear_idx][i_stale_clear_gen];
  endproperty

  property p_handover_marked;
    @(posedge i_clk) disable iff (!i_rst_n) handover |-> stale_nxt[o_cancel_idx][o_cancel_gen];
  endproperty

  // every copy that leaves was counted, so no resend starts while it waits
  logic [DEPTH-1:0] pending_unmarked;

  always_comb begin
    for (int e = 0; e < DEPTH; e++) pending_unmarked[e] = (pending_r[e] & ~stale_r[e]) != '0;
  end

  property p_pending_marked;
    @(posedge i_clk) disable iff (!i_rst_n) pending_unmarked == '0;
  endproperty

  property p_sent_pending;
    @(posedge i_clk) disable iff (!i_rst_n) report_r.cancel_sent.valid
        |-> pending_r[sent_idx][report_r.cancel_sent.gen] || !stale_r[sent_idx][report_r.cancel_sent.gen];
  endproperty

  // one queued first copy per generation
  logic [FRESH_DEPTH-1:0] fresh_same;

  always_comb begin
    for (int q = 0; q < FRESH_DEPTH; q++) begin
      fresh_same[q] = fresh_live_r[q] && (fresh_r[q].idx == i_stale_set_idx)
          && (fresh_r[q].gen == i_stale_set_gen);
    end
  end

  property p_fresh_single;
    @(posedge i_clk) disable iff (!i_rst_n) fresh_push |-> fresh_same == '0;
  endproperty

  a_set_once :
  assert property (p_set_once);
  a_clear_marked :
  assert property (p_clear_marked);
  a_handover_marked :
  assert property (p_handover_marked);
  a_pending_marked :
  assert property (p_pending_marked);
  a_sent_pending :
  assert property (p_sent_pending);
  a_fresh_single :
  assert property (p_fresh_single);

endmodule
