module dcb_contain_timers
  import dcb_pkg::*;
#(
    parameter  int unsigned DEPTH   = TRACKER_DEPTH_DEFAULT,
    parameter  int unsigned STOPS   = 2,
    parameter  int unsigned RESTARTS = 1,
    parameter  int unsigned GROUP   = 16,
    parameter  bit          RESTART = 1'b0,
    parameter  bit          AGED    = 1'b0,
    parameter  int unsigned AGE_W   = 8,
    localparam int unsigned IDX_W   = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // timebase
    input logic             i_tick,
    input logic [AGE_W-1:0] i_tick_count,

    // one start per cycle, a start wins over a stop of the same entry
    input logic             i_start_valid,
    input logic [IDX_W-1:0] i_start_idx,
    input gen_t             i_start_gen,
    input logic             i_start_flag,
    input logic [AGE_W-1:0] i_start_age,

    input logic [STOPS-1:0]            i_stop_valid,
    input logic [STOPS-1:0][IDX_W-1:0] i_stop_idx,
    input logic                        i_stop_all,

    // restarts keep the generation and flag, and lose to a stop of the same entry
    input logic [RESTARTS-1:0]            i_restart_valid,
    input logic [RESTARTS-1:0][IDX_W-1:0] i_restart_idx,

    // expiries, one per cycle
    output logic             o_expire_valid,
    input  logic             i_expire_ready,
    output logic [IDX_W-1:0] o_expire_idx,
    output gen_t             o_expire_gen,
    output logic             o_expire_flag,

    output logic o_busy
);

  localparam int unsigned GROUPS = (DEPTH + GROUP - 1) / GROUP;
  localparam int unsigned SUB_W = $clog2(GROUP);
  localparam int unsigned GRP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned SPAN = GROUPS * GROUP;

  if ((GROUP & (GROUP - 1)) != 0) begin : g_group_check
    $error("timer pick group must be a power of two");
  end

  // per-entry state
  logic [DEPTH-1:0] running_r;
  logic [DEPTH-1:0] due_r;
  logic [DEPTH-1:0][AGE_W-1:0] age_r;
  gen_t [DEPTH-1:0] gen_r;
  logic [DEPTH-1:0] flag_r;
  logic [AGE_W-1:0] last_age_r;

  // a count lowered while a timer runs still ends it at the next tick
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) last_age_r <= AGE_W'(1);
    else last_age_r <= i_tick_count - 1'b1;
  end

  // An aged start brings the ticks seen before it and counts the tick of its
  // own cycle, and may be due at once. Any other start ignores that tick.
  logic [AGE_W-1:0] start_age;
  logic start_due;

  if (AGED) begin : g_aged
    assign start_age = i_start_age + AGE_W'(i_tick);
    assign start_due = (i_start_age > last_age_r) || (i_tick && (i_start_age >= last_age_r));
  end else begin : g_fresh
    /* verilator lint_off UNUSEDSIGNAL */
    logic [AGE_W-1:0] age_unused;
    /* verilator lint_on UNUSEDSIGNAL */

    assign age_unused = i_start_age;
    assign start_age  = '0;
    assign start_due  = 1'b0;
  end

  // expiry stage
  // The expiry leaves from a register, so a start or stop that arrives in its
  // cycle does not withdraw it. The tracker drops an expiry whose entry it has
  // just started or answered.
  logic cand_valid;
  logic [IDX_W-1:0] cand_idx;
  logic cand_live;
  logic cand_kill;
  logic report;
  logic exp_valid_r;
  logic [IDX_W-1:0] exp_idx_r;
  gen_t exp_gen_r;
  logic exp_flag_r;
  logic exp_free;
  logic exp_kill;
  logic [DEPTH-1:0] start_hit;
  logic [DEPTH-1:0] stop_hit;
  logic [DEPTH-1:0] restart_hit;

  always_comb begin
    start_hit = '0;
    stop_hit  = '0;
    restart_hit = '0;
    if (i_start_valid) start_hit[i_start_idx] = 1'b1;
    for (int r = 0; r < RESTARTS; r++) begin
      if (i_restart_valid[r]) restart_hit[i_restart_idx[r]] = 1'b1;
    end
    for (int s = 0; s < STOPS; s++) begin
      if (i_stop_valid[s]) stop_hit[i_stop_idx[s]] = 1'b1;
    end
    if (i_stop_all) stop_hit = '1;
  end

  always_comb begin
    cand_kill = i_stop_all || (i_start_valid && (i_start_idx == cand_idx));
    exp_kill  = i_stop_all || (i_start_valid && (i_start_idx == exp_idx_r));
    for (int s = 0; s < STOPS; s++) begin
      if (i_stop_valid[s] && (i_stop_idx[s] == cand_idx)) cand_kill = 1'b1;
      if (i_stop_valid[s] && (i_stop_idx[s] == exp_idx_r)) exp_kill = 1'b1;
    end
    for (int r = 0; r < RESTARTS; r++) begin
      if (i_restart_valid[r] && (i_restart_idx[r] == cand_idx)) cand_kill = 1'b1;
      if (i_restart_valid[r] && (i_restart_idx[r] == exp_idx_r)) exp_kill = 1'b1;
    end
  end

  // A start, stop or restart of the candidate outranks its report in the age
  // counters, so they take the report before the kill, which arrives late.
  logic report_early;

  assign exp_free = !exp_valid_r || i_expire_ready;
  assign cand_live = cand_valid && due_r[cand_idx] && !cand_kill;
  assign report = cand_live && exp_free;
  assign report_early = cand_valid && due_r[cand_idx] && exp_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) exp_valid_r <= 1'b0;
    else if (exp_free) exp_valid_r <= cand_live;
    else if (exp_kill) exp_valid_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (report) begin
      exp_idx_r  <= cand_idx;
      exp_gen_r  <= gen_r[cand_idx];
      exp_flag_r <= flag_r[cand_idx];
    end
  end

  assign o_expire_valid = exp_valid_r;
  assign o_expire_idx   = exp_idx_r;
  assign o_expire_gen   = exp_gen_r;
  assign o_expire_flag  = exp_flag_r;

  // timer state
  logic [DEPTH-1:0] report_hit;
  logic [DEPTH-1:0] count_up;

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      report_hit[e] = report_early && (cand_idx == IDX_W'(e));
      count_up[e] = i_tick && running_r[e] && !due_r[e];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= '0;
      due_r <= '0;
    end else begin
      for (int e = 0; e < DEPTH; e++) begin
        if (start_hit[e]) begin
          running_r[e] <= 1'b1;
          due_r[e] <= start_due;
        end else if (stop_hit[e]) begin
          running_r[e] <= 1'b0;
          due_r[e] <= 1'b0;
        end else if (restart_hit[e]) begin
          running_r[e] <= 1'b1;
          due_r[e] <= 1'b0;
        end else if (report_hit[e]) begin
          running_r[e] <= RESTART;
          due_r[e] <= 1'b0;
        end else if (count_up[e]) begin
          due_r[e] <= (age_r[e] >= last_age_r);
        end
      end
    end
  end

  // age counters
  // A stop leaves the age as it is, because a stopped timer's age is never read
  // and every start and restart loads it. This keeps the late stops off the ages.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r <= '0;
    end else begin
      for (int e = 0; e < DEPTH; e++) begin
        if (start_hit[e]) age_r[e] <= start_age;
        else if (restart_hit[e] || report_hit[e]) age_r[e] <= '0;
        else if (count_up[e]) age_r[e] <= age_r[e] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < DEPTH; e++) begin
      if (start_hit[e]) begin
        gen_r[e]  <= i_start_gen;
        flag_r[e] <= i_start_flag;
      end
    end
  end

  // pick stage: one held candidate per group
  // Each group picks the first due entry above its last pick, wrapping round,
  // so an entry that keeps expiring cannot hold back a higher one in its group.
  logic [SPAN-1:0] due_span;
  logic [GROUPS-1:0] slot_valid_r;
  logic [GROUPS-1:0][SUB_W-1:0] slot_sub_r;
  logic [GROUPS-1:0] slot_take;
  logic [GROUPS-1:0] slot_load;
  logic [GROUPS-1:0][SUB_W-1:0] slot_pick;
  logic [GROUPS-1:0] grant;
  logic [GRP_W-1:0] grant_idx;
  logic advance;

  // a granted candidate that is no longer due leaves its slot as well
  assign advance = exp_free || !cand_live;
  assign cand_valid = slot_valid_r != '0;
  assign cand_idx = IDX_W'({grant_idx, slot_sub_r[grant_idx]});

  always_comb begin
    due_span = '0;
    due_span[DEPTH-1:0] = due_r;
    for (int g = 0; g < GROUPS; g++) begin
      logic [GROUP-1:0] cand;
      logic [GROUP-1:0] upper;
      logic [SUB_W-1:0] first_any;
      logic [SUB_W-1:0] first_upper;
      cand = due_span[g*GROUP+:GROUP];
      if (slot_valid_r[g]) cand[slot_sub_r[g]] = 1'b0;
      for (int i = 0; i < GROUP; i++) upper[i] = cand[i] && (SUB_W'(i) > slot_sub_r[g]);
      slot_take[g] = grant[g] && advance;
      slot_load[g] = (cand != '0) && (!slot_valid_r[g] || slot_take[g]);
      first_any = '0;
      first_upper = '0;
      for (int i = GROUP - 1; i >= 0; i--) begin
        if (cand[i]) first_any = SUB_W'(i);
        if (upper[i]) first_upper = SUB_W'(i);
      end
      slot_pick[g] = (upper != '0) ? first_upper : first_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        if (slot_load[g]) slot_valid_r[g] <= 1'b1;
        else if (slot_take[g]) slot_valid_r[g] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_sub_r <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        if (slot_load[g]) slot_sub_r[g] <= slot_pick[g];
      end
    end
  end

  // Groups are served round-robin rather than by the lowest-first staged
  // picker, so a low group that keeps expiring cannot hold back a high one.
  dcb_rr_arb #(
      .N(GROUPS)
  ) u_group_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (slot_valid_r),
      .i_advance  (advance),
      .o_grant    (grant),
      .o_grant_idx(grant_idx)
  );

  assign o_busy = running_r != '0;

  // assertions
  property p_due_running;
    @(posedge i_clk) disable iff (!i_rst_n) (due_r & ~running_r) == '0;
  endproperty

  property p_report_due;
    @(posedge i_clk) disable iff (!i_rst_n) report |-> running_r[cand_idx];
  endproperty

  property p_count_legal;
    @(posedge i_clk) disable iff (!i_rst_n) i_tick_count >= AGE_W'(2);
  endproperty

  property p_slot_in_range(int g);
    @(posedge i_clk) disable iff (!i_rst_n) slot_valid_r[g] |-> ((32'(g) << SUB_W) | 32'(slot_sub_r[g])) < DEPTH;
  endproperty

  a_due_running :
  assert property (p_due_running);
  a_report_due :
  assert property (p_report_due);
  a_count_legal :
  assert property (p_count_legal);

  for (genvar g = 0; g < GROUPS; g++) begin : g_assert
    a_slot_in_range :
    assert property (p_slot_in_range(g));
  end

endmodule
