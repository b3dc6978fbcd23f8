module dcb_filter
  import dcb_pkg::*;
  import dcb_filter_pkg::*;
#(
    parameter  int unsigned FILTER_SETS = FILTER_SETS_DEFAULT,
    parameter  int unsigned LINE_W      = LINE_MAX_W,
    parameter  int unsigned SNOOP_DEPTH = SNOOP_TRACKER_DEPTH,
    parameter  int unsigned SNOOP_FLOOR = SNOOP_BACKINV_FLOOR,
    localparam int unsigned SET_W       = $clog2(FILTER_SETS),
    localparam int unsigned TAG_W       = LINE_W - SET_W,
    localparam int unsigned WAY_W       = TAG_W + 2,
    localparam int unsigned SNOOPS      = SNOOP_DEPTH,
    localparam int unsigned BUSY_W      = $clog2(SNOOPS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // inbound tracker: far requests
    input  logic      i_far_valid,
    output logic      o_far_ready,
    input  far_req_t  i_far,
    output logic      o_far_res_valid,
    output far_res_t  o_far_res,
    output set_idx_t  o_pin_set,
    input  way_mask_t i_pin_ways,
    output logic      o_go_valid,
    output in_idx_t   o_go_entry,
    output logic      o_wake,

    // local-home snoops
    input  logic     i_fsnp_valid,
    output logic     o_fsnp_ready,
    input  fab_snp_t i_fsnp,

    // conflict unit port B
    output logic                  o_cfl_req_valid,
    input  logic                  i_cfl_req_ready,
    output cfl_req_t              o_cfl_req,
    input  logic                  i_cfl_res_valid,
    input  cfl_res_t              i_cfl_res,
    output logic     [SNOOPS-1:0] o_cfl_freed,

    // link
    output logic     o_tx_snp_valid,
    input  logic     i_tx_snp_ready,
    output msg_hdr_t o_tx_snp,
    input  logic     i_lrsp_valid,
    output logic     o_lrsp_ready,
    input  rx_msg_t  i_lrsp,
    input  logic     i_ldat_valid,
    output logic     o_ldat_ready,
    input  rx_dat_t  i_ldat,

    // local fabric
    output logic     o_freq_valid,
    input  logic     i_freq_ready,
    output fab_req_t o_freq,
    output logic     o_frsp_valid,
    input  logic     i_frsp_ready,
    output fab_rsp_t o_frsp,
    output logic     o_fdat_valid,
    input  logic     i_fdat_ready,
    output fab_dat_t o_fdat,
    input  logic     i_hrsp_valid,
    output logic     o_hrsp_ready,
    input  fab_rsp_t i_hrsp,
    input  logic     i_hdat_valid,
    output logic     o_hdat_ready,
    input  fab_dat_t i_hdat,

    // containment
    input  logic                    i_expire_valid,
    input  snoop_idx_t              i_expire_idx,
    input  gen_t                    i_expire_count,
    output logic       [SNOOPS-1:0] o_timer_start,
    output gen_t       [SNOOPS-1:0] o_timer_count,
    output logic       [SNOOPS-1:0] o_timed,
    output logic                    o_lost,
    input  logic                    i_drain,
    input  logic                    i_stale_clear,
    input  logic                    i_sweep_start,
    output logic                    o_sweep_done,
    output logic                    o_idle,
    output logic       [BUSY_W-1:0] o_busy,
    input  logic                    i_log_closed,
    output logic                    o_err_valid,
    output err_rec_t                o_err,
    output logic [FILTER_LOST_W-1:0] o_err_lost
);

  localparam int unsigned SET_BITS = WORDS_PER_SET * WAYS_PER_WORD * WAY_W;
  localparam int unsigned SWEEP_DEPTH = 4;
  localparam int unsigned SWEEP_CNT_W = $clog2(SWEEP_DEPTH + 1);
  localparam int unsigned SWEEP_PTR_W = $clog2(SWEEP_DEPTH);

  typedef logic [SET_W-1:0] set_t;
  typedef logic [TAG_W-1:0] tag_t;

  typedef struct packed {
    flt_op_e op;
    in_idx_t entry;
    logic downgrade;
    line_addr_t addr;
  } stage_t;

  typedef struct packed {
    set_t set;
    way_mask_t mask;
    tag_t [FILTER_WAYS-1:0] tags;
  } sweep_t;

  // Containment's drain, stale clear and expiry are registered here, because they come from
  // another unit and reach every snoop-tracker entry.
  logic       drain_r;
  logic       stale_clear_r;
  logic       expire_valid_r;
  snoop_idx_t expire_idx_r;
  gen_t       expire_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_r        <= 1'b0;
      stale_clear_r  <= 1'b0;
      expire_valid_r <= 1'b0;
    end else begin
      drain_r        <= i_drain;
      stale_clear_r  <= i_stale_clear;
      expire_valid_r <= i_expire_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    expire_idx_r   <= i_expire_idx;
    expire_count_r <= i_expire_count;
  end

  // snoop tracker side of the pipeline
  logic                         snp_op_valid;
  logic                         snp_op_ready;
  snoop_op_t                    snp_op;
  logic                         snp_res_valid;
  snoop_res_t                   snp_res;
  logic                         snp_join_valid;
  logic                         inval_waiting;
  logic                         inval_queued;
  logic                         inval_live;
  snoop_idx_t                   snp_join_idx;
  way_mask_t                    snp_pins;
  logic                         snp_free;
  logic                         snp_spare;
  logic                         new_valid;
  snoop_new_t                   new_entry;
  logic                         snp_idle;
  logic                         sweep_empty;
  logic                         sweep_wait;

  // stage 0: snoop tracker operations, then the sweep and far requests in turn
  logic                         rd_room;
  logic                         sweep_active_r;
  set_t                         sweep_set_r;
  logic                         sweep_done_r;
  logic       [SWEEP_CNT_W-1:0] sweep_count;
  logic                         s1_valid_r;
  stage_t                       s1_r;
  logic                         s2_valid_r;
  stage_t                       s2_r;
  logic                         sweep_room;
  logic                         sweep_pick;
  logic                         sweep_can;
  logic                         sweep_turn_r;
  logic                         sweep_first;
  logic                         far_turn_r;
  logic                         sweep_issue;
  logic                         snp_issue;
  logic                         far_issue;
  logic                         s0_valid;
  logic                         s0_read;
  stage_t                       s0;

  // Every sweep read in flight keeps a slot in the sweep queue. The room is formed a cycle
  // ahead from the next queue count and the reads that will then be in flight.
  logic                   sweep_room_r;
  logic [SWEEP_CNT_W-1:0] sweep_count_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_room_r <= 1'b1;
    end else begin
      sweep_room_r <= (32'(sweep_count_nxt) + 32'(sweep_issue)
                       + 32'(s1_valid_r && (s1_r.op == OP_SWEEP))) < SWEEP_DEPTH;
    end
  end

  assign sweep_room = sweep_room_r;
  assign sweep_pick = sweep_active_r && sweep_room;

  // A far request held back only by a lookup of its own set is taken into a register, so
  // that the ready to the inbound tracker does not depend on the request's address. Nothing
  // else starts in that cycle, and the parked request goes first in the next one, when
  // stage 1 is empty, so it keeps its place among the lookups.
  logic     park_valid_r;
  far_req_t park_r;
  logic     far_valid;
  far_req_t far;
  logic     far_try;
  logic     park_load;

  assign far_valid = park_valid_r || i_far_valid;
  assign far       = park_valid_r ? park_r : i_far;

  // A lookup waits one cycle behind a lookup of its own set, so that the first one's write
  // and pins are visible at stage 1 of the second. Each source compares its own set, which
  // keeps the far request out of the snoop tracker's ready. The far result leaves a cycle
  // after stage 2, so the inbound tracker pins its way a cycle later than the snoop tracker
  // does. A sweep read also waits while a far request of its set is in stage 2, and a far
  // read right behind one takes its pin from the result register (stage 1).
  logic s2_far;
  logic sweep_same_set;
  logic snp_same_set;
  logic far_same_set;

  assign s2_far = s2_valid_r && (s2_r.op inside {OP_READ_SHARED, OP_READ_UNIQUE, OP_WRITE_CHECK,
                                                 OP_REMOVE});
  assign sweep_same_set = (s1_valid_r && (sweep_set_r == s1_r.addr[SET_W-1:0]))
                          || (s2_far && (sweep_set_r == s2_r.addr[SET_W-1:0]));
  assign snp_same_set = s1_valid_r && (snp_op.addr[SET_W-1:0] == s1_r.addr[SET_W-1:0]);
  assign far_same_set = s1_valid_r && (far.addr[SET_W-1:0] == s1_r.addr[SET_W-1:0]);

  // Snoop tracker operations go ahead of the sweep, so that drain snoops and answers at a
  // second expiry never wait for the whole sweep. A far request that waited while a sweep
  // set went goes ahead of the next one, so that entries finishing in the drain do not wait
  // for the whole sweep either. A sweep set passed over goes first in the next cycle it can,
  // so the sweep advances at least every other cycle. The sweep gives way to a far request
  // that tries even when that request is then parked, so that the address select and the
  // macro enables do not wait for the far request's set compare.
  assign sweep_can = sweep_pick && !sweep_same_set;
  assign sweep_first = sweep_can && sweep_turn_r;
  assign snp_op_ready = rd_room && !snp_same_set && !sweep_first && !park_valid_r;
  assign snp_issue = snp_op_valid && snp_op_ready;
  assign o_far_ready = i_rst_n && !park_valid_r && rd_room && !snp_op_valid && !sweep_first
                       && (!sweep_pick || far_turn_r);
  assign far_try = park_valid_r ? rd_room
                                 : (i_far_valid && rd_room && !snp_op_valid && !sweep_first
                                    && (!sweep_pick || far_turn_r));
  assign far_issue = far_try && !far_same_set;
  assign park_load = i_far_valid && o_far_ready && far_same_set;
  assign sweep_issue = sweep_can && rd_room && !snp_issue && !far_try;
  assign s0_valid = sweep_issue || snp_issue || far_issue;
  assign s0_read = sweep_issue || snp_issue || far_try;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_turn_r <= 1'b0;
      far_turn_r   <= 1'b0;
      park_valid_r <= 1'b0;
    end else begin
      if (sweep_issue) sweep_turn_r <= 1'b0;
      else if (sweep_can && rd_room && (snp_issue || far_try)) sweep_turn_r <= 1'b1;
      if (far_issue) far_turn_r <= 1'b0;
      else if (sweep_issue && far_valid) far_turn_r <= 1'b1;
      if (park_load) park_valid_r <= 1'b1;
      else if (far_issue) park_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (park_load) park_r <= i_far;
  end

  always_comb begin
    if (snp_issue) begin
      s0 = '{
          op: snp_op.update ? OP_SNOOP_UPDATE : OP_SNOOP_LOOKUP,
          entry: in_idx_t'(snp_op.entry),
          downgrade: snp_op.downgrade,
          addr: snp_op.addr
      };
    end else if (sweep_issue) begin
      s0 = '{op: OP_SWEEP, entry: '0, downgrade: 1'b0, addr: line_addr_t'(sweep_set_r)};
    end else begin
      s0 = '{op: flt_op_e'({1'b0, far.op}), entry: far.entry, downgrade: 1'b0, addr: far.addr};
    end
  end

  // sweep of every set, one a cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_active_r <= 1'b0;
      sweep_set_r    <= '0;
    end else if (i_sweep_start) begin
      sweep_active_r <= 1'b1;
      sweep_set_r    <= '0;
    end else if (sweep_issue) begin
      sweep_set_r <= sweep_set_r + 1'b1;
      if (sweep_set_r == '1) sweep_active_r <= 1'b0;
    end
  end

  // banked store
  logic [SET_BITS-1:0] s1_word;
  logic [SET_BITS-1:0] word;
  logic                wr_valid;
  logic [SET_BITS-1:0] wr_word;
  logic                store_idle;

  dcb_filter_store #(
      .FILTER_SETS(FILTER_SETS),
      .WAY_W      (WAY_W)
  ) u_store (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .o_rd_room (rd_room),
      .i_rd_valid(s0_valid),
      .i_rd_en   (s0_read),
      .i_rd_set  (s0.addr[SET_W-1:0]),
      .o_s1_word (s1_word),
      .o_word    (word),
      .i_wr_valid(wr_valid),
      .i_wr_set  (s2_r.addr[SET_W-1:0]),
      .i_wr_word (wr_word),
      .o_idle    (store_idle)
  );

  // stage 1 compares the tags and sends its set out for the pinned ways
  tag_t      s1_tag;
  way_mask_t s1_hit_vec;
  way_mask_t s1_valid_vec;
  way_mask_t s1_e_vec;
  way_mask_t s2_hit_vec_r;
  way_mask_t s2_valid_vec_r;
  way_mask_t s2_e_vec_r;
  way_mask_t s2_snp_pins_r;
  way_mask_t s2_res_pins_r;
  way_mask_t res_pins;
  way_mask_t pins;

  assign s1_tag = s1_r.addr[LINE_W-1:SET_W];

  always_comb begin
    for (int w = 0; w < FILTER_WAYS; w++) begin
      s1_valid_vec[w] = flt_state_e'(s1_word[w*WAY_W+TAG_W+:2]) != FST_I;
      s1_e_vec[w]     = flt_state_e'(s1_word[w*WAY_W+TAG_W+:2]) == FST_E;
      s1_hit_vec[w]   = s1_valid_vec[w] && (s1_word[w*WAY_W+:TAG_W] == s1_tag);
    end
  end

  assign o_pin_set = set_idx_t'(s1_r.addr[SET_W-1:0]);

  logic     far_res_valid_r;
  far_res_t far_res_r;
  logic     far_res_pins;

  assign far_res_pins = far_res_valid_r && (far_res_r.set == o_pin_set)
                        && (far_res_r.outcome inside {FRES_GO, FRES_SNOOP, FRES_HELD_E})
                        && (s1_r.op inside {OP_READ_SHARED, OP_READ_UNIQUE});
  assign res_pins = far_res_pins ? (way_mask_t'(1) << far_res_r.way) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= s0_valid;
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_r           <= s0;
    s2_r           <= s1_r;
    s2_hit_vec_r   <= s1_hit_vec;
    s2_valid_vec_r <= s1_valid_vec;
    s2_e_vec_r     <= s1_e_vec;
    s2_snp_pins_r  <= snp_pins;
    s2_res_pins_r  <= res_pins;
  end

  // the inbound tracker registers its compare, so its pins arrive with stage 2
  assign pins = i_pin_ways | s2_snp_pins_r | s2_res_pins_r;

  // stage 2 decides
  logic            hit;
  logic            held_e;
  way_idx_t        hit_way;
  way_idx_t        way;
  far_outcome_e    outcome;
  logic            pin_retry;
  logic            write;
  logic            dec_new;
  snoop_new_kind_e dec_new_kind;
  logic            dec_new_unique;
  logic            dec_new_held_e;
  tag_t            dec_new_tag;
  way_mask_t       sweep_mask;
  logic            far_op;
  logic            snoop_op;
  logic            dec_new_ok;

  dcb_filter_decide #(
      .WAY_W(WAY_W)
  ) u_decide (
      .i_op           (s2_r.op),
      .i_tag          (s2_r.addr[LINE_W-1:SET_W]),
      .i_word         (word),
      .i_hit_vec      (s2_hit_vec_r),
      .i_valid_vec    (s2_valid_vec_r),
      .i_e_vec        (s2_e_vec_r),
      .i_pins         (pins),
      .i_spare        (snp_spare),
      .i_free         (snp_free),
      .i_drain        (drain_r),
      .i_downgrade    (s2_r.downgrade),
      .i_inval_waiting(inval_waiting),
      .i_inval_live   (inval_live),
      .o_hit          (hit),
      .o_held_e       (held_e),
      .o_hit_way      (hit_way),
      .o_way          (way),
      .o_outcome      (outcome),
      .o_pin_retry    (pin_retry),
      .o_write        (write),
      .o_new_word     (wr_word),
      .o_new_valid    (dec_new),
      .o_new_kind     (dec_new_kind),
      .o_new_unique   (dec_new_unique),
      .o_new_held_e   (dec_new_held_e),
      .o_new_tag      (dec_new_tag),
      .o_sweep_mask   (sweep_mask)
  );

  assign far_op   = (s2_r.op == OP_READ_SHARED) || (s2_r.op == OP_READ_UNIQUE)
                    || (s2_r.op == OP_WRITE_CHECK) || (s2_r.op == OP_REMOVE);
  assign snoop_op = (s2_r.op == OP_SNOOP_LOOKUP) || (s2_r.op == OP_SNOOP_UPDATE);
  assign wr_valid = s2_valid_r && write;

  // A far result whose line has no way, a write check that misses or a read that misses
  // in the drain, pins nothing.
  logic set_none;

  assign set_none = ((s2_r.op == OP_WRITE_CHECK) || drain_r) && !hit;

  // The far result leaves from a register, because the pins and the snoop tracker's state
  // that decide it arrive late in stage 2.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) far_res_valid_r <= 1'b0;
    else far_res_valid_r <= s2_valid_r && far_op;
  end

  always_ff @(posedge i_clk) begin
    far_res_r <= '{
        outcome: outcome,
        entry: s2_r.entry,
        set: set_none ? SET_NONE : set_idx_t'(s2_r.addr[SET_W-1:0]),
        way: way
    };
  end

  assign o_far_res_valid = far_res_valid_r;
  assign o_far_res       = far_res_r;

  // Wake-ups leave a cycle after the snoop tracker's, because the far result reaches the
  // inbound tracker a cycle after its decision and a wake-up acts only on an entry that
  // already waits. A retry because every way is pinned by far-request entries wakes as its
  // result leaves, because the frees of those entries are not seen here.
  logic snp_wake;
  logic wake_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wake_r <= 1'b0;
    else wake_r <= snp_wake || (s2_valid_r && far_op && pin_retry);
  end

  assign o_wake = wake_r;

  // A drain snoop that misses while the sweep still holds lines of its set without an entry
  // looks again later, because its line may be among them and must be answered with poison.
  // The sweep queue holds sets in rising order, so its sets lie between the head and the
  // last one pushed. A line popped from the queue is still in the allocation register for
  // one cycle before the snoop tracker's compare sees its entry.
  logic sweep_holds_set;

  assign sweep_wait = drain_r && !hit && !snp_join_valid && sweep_holds_set;

  // A missing snoop never joins a back-invalidation still at its lookup, because that one
  // may wait on a WriteBack the home holds behind this snoop. A victim held E is snooped at
  // the far socket instead, and a victim held S is looked up again.
  logic inval_send;
  logic inval_retry;

  assign inval_send  = !hit && !snp_join_valid && inval_waiting;
  assign inval_retry = !hit && !snp_join_valid && inval_queued && !inval_waiting;

  // The snoop result is registered before the snoop tracker takes it, so that no entry's next
  // state waits on the decision. The tracker checks the join and the waiting back-invalidation
  // again in the next cycle and looks the filter up again when either has moved on.
  logic       snp_res_valid_r;
  snoop_res_t snp_res_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) snp_res_valid_r <= 1'b0;
    else snp_res_valid_r <= s2_valid_r && snoop_op;
  end

  always_ff @(posedge i_clk) begin
    snp_res_r <= '{
        entry: snoop_idx_t'(s2_r.entry),
        hit: hit,
        drain: drain_r,
        held_e: hit ? held_e : inval_send,
        inval_held_e: inval_send,
        retry: sweep_wait || inval_retry,
        join_found: snp_join_valid,
        join_idx: snp_join_idx,
        set: set_idx_t'(s2_r.addr[SET_W-1:0]),
        way: hit_way
    };
  end

  assign snp_res_valid = snp_res_valid_r;
  assign snp_res = snp_res_r;

  // lines held E that the sweep writes poisoned, one a cycle
  logic      sweep_push;
  sweep_t    sweep_in;
  sweep_t    sweep_head;
  logic      sweep_full;
  logic      sweep_pop;
  logic      sweep_loaded_r;
  way_mask_t sweep_left_r;
  way_mask_t sweep_left;
  way_mask_t sweep_next;
  logic      sweep_any;
  way_idx_t  sweep_way;
  logic      sweep_alloc;

  assign sweep_push = s2_valid_r && (s2_r.op == OP_SWEEP) && (sweep_mask != '0);

  always_comb begin
    sweep_in.set  = s2_r.addr[SET_W-1:0];
    sweep_in.mask = sweep_mask;
    for (int w = 0; w < FILTER_WAYS; w++) sweep_in.tags[w] = word[w*WAY_W+:TAG_W];
  end

  // Stage 0 keeps a queue slot for every swept set in flight, so the tail slot is free while
  // a sweep read is in stage 2. It is written whatever the late pins leave in the mask, and
  // only the push depends on them.
  sweep_t                   sweep_queue_r[SWEEP_DEPTH];
  logic   [SWEEP_PTR_W-1:0] sweep_wr_r;
  logic   [SWEEP_PTR_W-1:0] sweep_rd_r;
  logic                     sweep_read;

  assign sweep_read = s2_valid_r && (s2_r.op == OP_SWEEP);
  assign sweep_count_nxt = sweep_count + SWEEP_CNT_W'(sweep_push) - SWEEP_CNT_W'(sweep_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_wr_r  <= '0;
      sweep_rd_r  <= '0;
      sweep_count <= '0;
    end else begin
      if (sweep_push) sweep_wr_r <= sweep_wr_r + 1'b1;
      if (sweep_pop) sweep_rd_r <= sweep_rd_r + 1'b1;
      sweep_count <= sweep_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sweep_read) sweep_queue_r[sweep_wr_r] <= sweep_in;
  end

  assign sweep_head  = sweep_queue_r[sweep_rd_r];
  assign sweep_empty = sweep_count == '0;
  assign sweep_full  = 32'(sweep_count) == SWEEP_DEPTH;

  // sets still held by the sweep without a snoop-tracker entry
  set_t snp_set;
  set_t sweep_last_r;
  logic sweep_alloc_r;
  set_t sweep_alloc_set_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) sweep_alloc_r <= 1'b0;
    else sweep_alloc_r <= sweep_alloc;
  end

  always_ff @(posedge i_clk) begin
    if (sweep_push) sweep_last_r <= sweep_in.set;
    if (sweep_alloc) sweep_alloc_set_r <= sweep_head.set;
  end

  assign snp_set = s2_r.addr[SET_W-1:0];
  assign sweep_holds_set = (!sweep_empty && (snp_set >= sweep_head.set)
                            && (snp_set <= sweep_last_r))
                           || (sweep_alloc_r && (snp_set == sweep_alloc_set_r));

  assign sweep_left = sweep_loaded_r ? sweep_left_r : sweep_head.mask;

  dcb_pick #(
      .WIDTH(FILTER_WAYS)
  ) u_sweep_pick (
      .i_bits (sweep_left),
      .o_valid(sweep_any),
      .o_idx  (sweep_way)
  );

  assign sweep_alloc = !sweep_empty && sweep_any && !dec_new_ok && snp_free;
  assign sweep_next  = sweep_left & ~(way_mask_t'(1) << sweep_way);
  assign sweep_pop   = sweep_alloc && (sweep_next == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_loaded_r <= 1'b0;
    end else if (sweep_alloc) begin
      sweep_loaded_r <= sweep_next != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sweep_alloc) sweep_left_r <= sweep_next;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) sweep_done_r <= 1'b0;
    else if (i_sweep_start) sweep_done_r <= 1'b0;
    else if (!sweep_active_r && !s1_valid_r && !s2_valid_r && sweep_empty) sweep_done_r <= 1'b1;
  end

  assign o_sweep_done = sweep_done_r;

  // new snoop-tracker entries: back-invalidation or snoop before read, else a sweep write
  assign dec_new_ok = s2_valid_r && dec_new && (outcome != FRES_RETRY);
  assign new_valid = dec_new_ok || sweep_alloc;

  always_comb begin
    if (dec_new_ok) begin
      new_entry = '{
          kind: dec_new_kind,
          unique_snoop: dec_new_unique,
          held_e: dec_new_held_e,
          in_entry: s2_r.entry,
          addr:
          (
          dec_new_kind == NEW_BACK_INVAL
          ) ?
          line_addr_t'({dec_new_tag, s2_r.addr[SET_W-1:0]})
          :
          s2_r.addr
      };
    end else begin
      new_entry = '{
          kind: NEW_SWEEP,
          unique_snoop: 1'b1,
          held_e: 1'b1,
          in_entry: '0,
          addr: line_addr_t'({sweep_head.tags[sweep_way], sweep_head.set})
      };
    end
  end

  dcb_filter_snoop #(
      .DEPTH(SNOOPS),
      .FLOOR(SNOOP_FLOOR)
  ) u_snoop (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_fsnp_valid   (i_fsnp_valid),
      .o_fsnp_ready   (o_fsnp_ready),
      .i_fsnp         (i_fsnp),
      .o_free         (snp_free),
      .o_spare        (snp_spare),
      .i_new_valid    (new_valid),
      .i_new          (new_entry),
      .o_op_valid     (snp_op_valid),
      .i_op_ready     (snp_op_ready),
      .o_op           (snp_op),
      .i_res_valid    (snp_res_valid),
      .i_res          (snp_res),
      .i_join_addr    (s2_r.addr),
      .o_join_valid   (snp_join_valid),
      .o_join_idx     (snp_join_idx),
      .o_inval_waiting(inval_waiting),
      .o_inval_queued (inval_queued),
      .o_inval_live   (inval_live),
      .i_pin_set      (o_pin_set),
      .o_pin_ways     (snp_pins),
      .o_cfl_req_valid(o_cfl_req_valid),
      .i_cfl_req_ready(i_cfl_req_ready),
      .o_cfl_req      (o_cfl_req),
      .i_cfl_res_valid(i_cfl_res_valid),
      .i_cfl_res      (i_cfl_res),
      .o_freed        (o_cfl_freed),
      .o_wake         (snp_wake),
      .o_tx_snp_valid (o_tx_snp_valid),
      .i_tx_snp_ready (i_tx_snp_ready),
      .o_tx_snp       (o_tx_snp),
      .i_lrsp_valid   (i_lrsp_valid),
      .o_lrsp_ready   (o_lrsp_ready),
      .i_lrsp         (i_lrsp),
      .i_ldat_valid   (i_ldat_valid),
      .o_ldat_ready   (o_ldat_ready),
      .i_ldat         (i_ldat),
      .o_freq_valid   (o_freq_valid),
      .i_freq_ready   (i_freq_ready),
      .o_freq         (o_freq),
      .o_frsp_valid   (o_frsp_valid),
      .i_frsp_ready   (i_frsp_ready),
      .o_frsp         (o_frsp),
      .o_fdat_valid   (o_fdat_valid),
      .i_fdat_ready   (i_fdat_ready),
      .o_fdat         (o_fdat),
      .i_hrsp_valid   (i_hrsp_valid),
      .o_hrsp_ready   (o_hrsp_ready),
      .i_hrsp         (i_hrsp),
      .i_hdat_valid   (i_hdat_valid),
      .o_hdat_ready   (o_hdat_ready),
      .i_hdat         (i_hdat),
      .o_go_valid     (o_go_valid),
      .o_go_entry     (o_go_entry),
      .i_expire_valid (expire_valid_r),
      .i_expire_idx   (expire_idx_r),
      .i_expire_count (expire_count_r),
      .o_timer_start  (o_timer_start),
      .o_timer_count  (o_timer_count),
      .o_timed        (o_timed),
      .o_lost         (o_lost),
      .i_drain        (drain_r),
      .i_stale_clear  (stale_clear_r),
      .o_idle         (snp_idle),
      .o_busy         (o_busy),
      .i_log_closed   (i_log_closed),
      .o_err_valid    (o_err_valid),
      .o_err          (o_err),
      .o_err_lost     (o_err_lost)
  );

  assign o_idle = snp_idle && store_idle && !park_valid_r && !s1_valid_r && !s2_valid_r
                  && !far_res_valid_r && !snp_res_valid_r && sweep_empty && !sweep_active_r;

  // assertions
  property p_far_stable;
    @(posedge i_clk) disable iff (!i_rst_n) i_far_valid && !o_far_ready |=> i_far_valid && $stable(
        i_far
    );
  endproperty

  property p_sweep_room;
    @(posedge i_clk) disable iff (!i_rst_n) sweep_read |-> !sweep_full;
  endproperty

  property p_one_source;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {sweep_issue, snp_issue, far_issue}
    );
  endproperty

  // A sweep read behind a snoop lookup of the same set enters at least one cycle later, so
  // the snoop has hit the line itself and no sweep stage needs the set compare above.
  property p_sweep_behind_snoop;
    @(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && snoop_op && s1_valid_r && (s1_r.op == OP_SWEEP)
      |-> (s1_r.addr[SET_W-1:0] != snp_set);
  endproperty

  property p_sweep_sets_rise;
    @(posedge i_clk) disable iff (!i_rst_n)
      sweep_push && !sweep_empty |-> (sweep_in.set > sweep_last_r);
  endproperty

  property p_park_next;
    @(posedge i_clk) disable iff (!i_rst_n) park_load |-> !s0_valid ##1 (!rd_room || far_issue);
  endproperty

  assume_far_stable :
  assume property (p_far_stable);
  a_park_next :
  assert property (p_park_next);
  a_sweep_room :
  assert property (p_sweep_room);
  a_one_source :
  assert property (p_one_source);
  a_sweep_behind_snoop :
  assert property (p_sweep_behind_snoop);
  a_sweep_sets_rise :
  assert property (p_sweep_sets_rise);

endmodule
