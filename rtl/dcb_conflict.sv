module dcb_conflict
  import dcb_pkg::*;
  import dcb_conflict_pkg::*;
#(
    parameter  int unsigned TRACKER_DEPTH = TRACKER_DEPTH_DEFAULT,
    parameter  int unsigned LINE_W        = LINE_MAX_W,
    localparam int unsigned ENTRY_W       = $clog2(TRACKER_DEPTH),
    localparam int unsigned ACK_W         = $clog2(COMPACK_DEPTH),
    localparam int unsigned ST_W          = $clog2(SNOOP_TRACKER_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // port A: local requests, allocated in the cycle of the lookup
    input  logic               i_a_valid,
    output logic               o_a_ready,
    input  logic [ENTRY_W-1:0] i_a_entry,
    input  logic [ LINE_W-1:0] i_a_addr,
    input  logic               i_a_hold,
    output logic               o_a_res_valid,
    output logic [ENTRY_W-1:0] o_a_res_entry,
    output logic               o_a_res_proceed,
    output logic [ LINE_W-1:0] o_a_res_addr,

    // outbound entries and the CompAck table
    input logic [TRACKER_DEPTH-1:0] i_out_free,
    input logic [TRACKER_DEPTH-1:0] i_out_arrived,
    input logic                     i_ack_alloc_valid,
    input logic [        ACK_W-1:0] i_ack_alloc_entry,
    input logic [      ENTRY_W-1:0] i_ack_alloc_from,
    input logic                     i_ack_free_valid,
    input logic [        ACK_W-1:0] i_ack_free_entry,

    // port B from the inbound tracker: far requests and far snoops
    input  logic               i_bi_valid,
    output logic               o_bi_ready,
    input  logic [ENTRY_W-1:0] i_bi_entry,
    input  logic               i_bi_snoop,
    input  logic [ LINE_W-1:0] i_bi_addr,
    input  logic               i_room_req,
    input  logic               i_room_snp,

    // port B from the filter: local-home snoops and back-invalidations
    input  logic              i_bf_valid,
    output logic              o_bf_ready,
    input  logic [  ST_W-1:0] i_bf_entry,
    input  logic              i_bf_back_inv,
    input  logic [LINE_W-1:0] i_bf_addr,
    input  logic              i_room_st,

    // port B results
    output logic                     o_b_res_valid,
    output look_kind_e               o_b_res_kind,
    output logic       [ENTRY_W-1:0] o_b_res_entry,
    output outcome_e                 o_b_res_outcome,
    output logic       [   ST_W-1:0] o_b_res_join,
    output logic                     o_b_res_keep,
    output logic       [ LINE_W-1:0] o_b_res_addr,

    // inbound entries
    input logic [TRACKER_DEPTH-1:0] i_in_free,
    input logic [TRACKER_DEPTH-1:0] i_in_answered,

    // lines of inbound entries
    input  logic [1:0][ENTRY_W-1:0] i_in_rd_entry,
    output logic [1:0][ LINE_W-1:0] o_in_rd_addr,

    // snoop-tracker entries live without a lookup (snoop before read), and frees
    input logic                           i_st_alloc_valid,
    input logic [               ST_W-1:0] i_st_alloc_entry,
    input logic [             LINE_W-1:0] i_st_alloc_addr,
    input logic [SNOOP_TRACKER_DEPTH-1:0] i_st_free,

    // far snoops answered with data take waiting WriteBacks of their line
    input  logic [TRACKER_DEPTH-1:0] i_out_write,
    input  logic                     i_snp_data_valid,
    input  logic [      ENTRY_W-1:0] i_snp_data_entry,
    output logic                     o_wb_taken_valid,
    output logic [      ENTRY_W-1:0] o_wb_taken_idx
);

  localparam int unsigned DEPTH = TRACKER_DEPTH;
  localparam int unsigned ACK_DEPTH = COMPACK_DEPTH;
  localparam int unsigned ST_DEPTH = SNOOP_TRACKER_DEPTH;

  typedef logic [LINE_W-1:0] addr_t;
  typedef logic [ENTRY_W-1:0] entry_t;

  typedef struct packed {
    table_e tbl;
    entry_t idx;
  } blocker_t;

  // line tables
  logic     [    DEPTH-1:0] out_valid_r;
  logic     [    DEPTH-1:0] out_done_r;
  logic     [    DEPTH-1:0] out_wait_r;
  logic     [    DEPTH-1:0] out_woken_r;
  blocker_t [    DEPTH-1:0] out_blk_r;
  addr_t    [    DEPTH-1:0] out_addr_r;
  logic     [ACK_DEPTH-1:0] ack_valid_r;
  addr_t    [ACK_DEPTH-1:0] ack_addr_r;
  logic     [    DEPTH-1:0] in_valid_r;
  logic     [    DEPTH-1:0] in_snoop_r;
  logic     [    DEPTH-1:0] in_done_r;
  logic     [    DEPTH-1:0] in_wait_r;
  logic     [    DEPTH-1:0] in_woken_r;
  blocker_t [    DEPTH-1:0] in_blk_r;
  addr_t    [    DEPTH-1:0] in_addr_r;
  logic     [ ST_DEPTH-1:0] st_valid_r;
  logic     [ ST_DEPTH-1:0] st_back_inv_r;
  logic     [ ST_DEPTH-1:0] st_join_r;
  logic     [ ST_DEPTH-1:0] st_done_r;
  logic     [ ST_DEPTH-1:0] st_wait_r;
  logic     [ ST_DEPTH-1:0] st_woken_r;
  blocker_t [ ST_DEPTH-1:0] st_blk_r;
  addr_t    [ ST_DEPTH-1:0] st_addr_r;

  // CompAck-table moves and frees as vectors
  logic     [ACK_DEPTH-1:0] ack_free;
  logic     [ACK_DEPTH-1:0] ack_alloc;

  always_comb begin
    ack_free  = '0;
    ack_alloc = '0;
    if (i_ack_free_valid) ack_free[i_ack_free_entry] = 1'b1;
    if (i_ack_alloc_valid) ack_alloc[i_ack_alloc_entry] = 1'b1;
  end

  // freed blockers, one broadcast per table a cycle
  logic     [NUM_TABLES-1:0]              wake_valid;
  entry_t   [NUM_TABLES-1:0]              wake_idx;
  logic                                   a_mark;
  logic                                   b_mark;
  blocker_t                               a_blocker;
  blocker_t                               b_blocker;
  logic     [NUM_TABLES-1:0][        1:0] mark_valid;
  logic     [           1:0][ENTRY_W-1:0] out_mark_idx;
  logic     [           1:0][ENTRY_W-1:0] in_mark_idx;
  logic     [           1:0][  ACK_W-1:0] ack_mark_idx;
  logic     [           1:0][   ST_W-1:0] st_mark_idx;
  logic     [     ACK_W-1:0]              ack_wake_idx;
  logic     [      ST_W-1:0]              st_wake_idx;

  always_comb begin
    for (int t = 0; t < NUM_TABLES; t++) begin
      mark_valid[t][0] = a_mark && (a_blocker.tbl == table_e'(t));
      mark_valid[t][1] = b_mark && (b_blocker.tbl == table_e'(t));
    end
  end

  assign out_mark_idx = {b_blocker.idx, a_blocker.idx};
  assign in_mark_idx  = {b_blocker.idx, a_blocker.idx};
  assign ack_mark_idx = {ACK_W'(b_blocker.idx), ACK_W'(a_blocker.idx)};
  assign st_mark_idx  = {ST_W'(b_blocker.idx), ST_W'(a_blocker.idx)};

  dcb_conflict_wake #(
      .DEPTH(DEPTH)
  ) u_wake_out (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_mark_valid(mark_valid[TBL_OUT]),
      .i_mark_idx  (out_mark_idx),
      .i_free      (i_out_free),
      .o_wake_valid(wake_valid[TBL_OUT]),
      .o_wake_idx  (wake_idx[TBL_OUT])
  );

  dcb_conflict_wake #(
      .DEPTH(ACK_DEPTH)
  ) u_wake_ack (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_mark_valid(mark_valid[TBL_ACK]),
      .i_mark_idx  (ack_mark_idx),
      .i_free      (ack_free),
      .o_wake_valid(wake_valid[TBL_ACK]),
      .o_wake_idx  (ack_wake_idx)
  );

  dcb_conflict_wake #(
      .DEPTH(DEPTH)
  ) u_wake_in (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_mark_valid(mark_valid[TBL_IN]),
      .i_mark_idx  (in_mark_idx),
      .i_free      (i_in_free),
      .o_wake_valid(wake_valid[TBL_IN]),
      .o_wake_idx  (wake_idx[TBL_IN])
  );

  dcb_conflict_wake #(
      .DEPTH(ST_DEPTH)
  ) u_wake_st (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_mark_valid(mark_valid[TBL_ST]),
      .i_mark_idx  (st_mark_idx),
      .i_free      (i_st_free),
      .o_wake_valid(wake_valid[TBL_ST]),
      .o_wake_idx  (st_wake_idx)
  );

  assign o_in_rd_addr[0]   = in_addr_r[i_in_rd_entry[0]];
  assign o_in_rd_addr[1]   = in_addr_r[i_in_rd_entry[1]];

  assign wake_idx[TBL_ACK] = ENTRY_W'(ack_wake_idx);
  assign wake_idx[TBL_ST]  = ENTRY_W'(st_wake_idx);

  function automatic logic woken_by(input blocker_t blk, input logic [NUM_TABLES-1:0] valid,
                                    input entry_t [NUM_TABLES-1:0] idx);
    return valid[blk.tbl] && (idx[blk.tbl] == blk.idx);
  endfunction

  // port A retry: woken entry picked, then its line read
  logic   ra_pick_valid;
  entry_t ra_pick_idx;
  logic   ra1_valid_r;
  entry_t ra1_idx_r;
  logic   ra2_valid_r;
  entry_t ra2_idx_r;
  addr_t  ra2_addr_r;
  logic   ra1_load;
  logic   ra2_load;
  logic   a_advance;
  logic   s2a_valid_r;

  dcb_pick #(
      .WIDTH(DEPTH)
  ) u_pick_a (
      .i_bits (out_woken_r),
      .o_valid(ra_pick_valid),
      .o_idx  (ra_pick_idx)
  );

  assign a_advance = !s2a_valid_r || !i_a_hold;
  assign o_a_ready = i_rst_n && !ra2_valid_r && a_advance;
  assign ra2_load  = !ra2_valid_r || a_advance;
  assign ra1_load  = !ra1_valid_r || ra2_load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ra1_valid_r <= 1'b0;
      ra2_valid_r <= 1'b0;
    end else begin
      if (ra1_load) ra1_valid_r <= ra_pick_valid;
      else if (i_out_free[ra1_idx_r]) ra1_valid_r <= 1'b0;
      if (ra2_load) ra2_valid_r <= ra1_valid_r && !i_out_free[ra1_idx_r];
      else if (i_out_free[ra2_idx_r]) ra2_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ra1_load) ra1_idx_r <= ra_pick_idx;
    if (ra2_load) begin
      ra2_idx_r  <= ra1_idx_r;
      ra2_addr_r <= out_addr_r[ra1_idx_r];
    end
  end

  // port A stage 1: partial compare, retries ahead of new requests
  logic                   s1a_valid;
  logic                   s1a_retry;
  entry_t                 s1a_entry;
  addr_t                  s1a_addr;
  logic                   a_alloc;
  logic   [    DEPTH-1:0] s1a_out;
  logic   [ACK_DEPTH-1:0] s1a_ack;

  assign a_alloc   = i_a_valid && o_a_ready;
  assign s1a_retry = ra2_valid_r && a_advance && !i_out_free[ra2_idx_r];
  assign s1a_valid = s1a_retry || a_alloc;
  assign s1a_entry = ra2_valid_r ? ra2_idx_r : i_a_entry;
  assign s1a_addr  = ra2_valid_r ? ra2_addr_r : i_a_addr;

  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      s1a_out[k] = out_valid_r[k] && (out_addr_r[k][PARTIAL_W-1:0] == s1a_addr[PARTIAL_W-1:0])
                   && !(ra2_valid_r && (entry_t'(k) == s1a_entry));
    end
    for (int j = 0; j < ACK_DEPTH; j++) begin
      s1a_ack[j] = ack_valid_r[j] && (ack_addr_r[j][PARTIAL_W-1:0] == s1a_addr[PARTIAL_W-1:0]);
    end
    // a read moving into the CompAck table takes its match along
    if (i_ack_alloc_valid) s1a_ack[i_ack_alloc_entry] = s1a_out[i_ack_alloc_from];
  end

  // port A stage 2 registers
  entry_t                 s2a_entry_r;
  addr_t                  s2a_addr_r;
  logic   [    DEPTH-1:0] s2a_out_r;
  logic   [ACK_DEPTH-1:0] s2a_ack_r;
  logic   [ACK_DEPTH-1:0] s2a_ack_held;
  logic                   s2a_kill;

  assign s2a_kill = i_out_free[s2a_entry_r] || !out_valid_r[s2a_entry_r];

  always_comb begin
    s2a_ack_held = s2a_ack_r;
    if (i_ack_alloc_valid) s2a_ack_held[i_ack_alloc_entry] = s2a_out_r[i_ack_alloc_from];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2a_valid_r <= 1'b0;
      s2a_out_r   <= '0;
      s2a_ack_r   <= '0;
    end else if (a_advance) begin
      s2a_valid_r <= s1a_valid;
      s2a_out_r   <= s1a_out & ~i_out_free;
      s2a_ack_r   <= s1a_ack & ~ack_free;
    end else begin
      s2a_valid_r <= s2a_valid_r && !s2a_kill;
      s2a_out_r   <= s2a_out_r & ~i_out_free;
      s2a_ack_r   <= s2a_ack_held & ~ack_free;
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_advance && s1a_valid) begin
      s2a_entry_r <= s1a_entry;
      s2a_addr_r  <= s1a_addr;
    end
  end

  // port A stage 2: full compare of the candidates
  logic   [    DEPTH-1:0] s2a_out_hit;
  logic   [ACK_DEPTH-1:0] s2a_ack_hit;
  logic                   s2a_out_any;
  entry_t                 s2a_out_first;
  logic                   s2a_ack_any;
  logic   [    ACK_W-1:0] s2a_ack_first;
  logic                   a_commit;
  logic                   a_blocked;

  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      s2a_out_hit[k] = s2a_out_r[k] && out_done_r[k]
                       && (out_addr_r[k][LINE_W-1:PARTIAL_W] == s2a_addr_r[LINE_W-1:PARTIAL_W]);
    end
    for (int j = 0; j < ACK_DEPTH; j++) begin
      s2a_ack_hit[j] = s2a_ack_r[j] && ack_valid_r[j]
                       && (ack_addr_r[j][LINE_W-1:PARTIAL_W] == s2a_addr_r[LINE_W-1:PARTIAL_W]);
    end
  end

  dcb_pick #(
      .WIDTH(DEPTH)
  ) u_first_a_out (
      .i_bits (s2a_out_hit),
      .o_valid(s2a_out_any),
      .o_idx  (s2a_out_first)
  );

  dcb_pick #(
      .WIDTH(ACK_DEPTH)
  ) u_first_a_ack (
      .i_bits (s2a_ack_hit),
      .o_valid(s2a_ack_any),
      .o_idx  (s2a_ack_first)
  );

  assign a_commit = s2a_valid_r && !i_a_hold && !s2a_kill;
  assign a_blocked = s2a_out_any || s2a_ack_any;
  assign a_mark = a_commit && a_blocked;
  assign a_blocker = s2a_ack_any ? blocker_t
'{tbl: TBL_ACK, idx: ENTRY_W'(s2a_ack_first)}
      : blocker_t
'{tbl: TBL_OUT, idx: s2a_out_first};

  assign o_a_res_valid = a_commit;
  assign o_a_res_entry = s2a_entry_r;
  assign o_a_res_proceed = !a_blocked;
  assign o_a_res_addr = s2a_addr_r;

  // port B retry: woken snoop-tracker entries, then inbound entries, each with room
  logic       [ST_DEPTH-1:0] rb_st_ready;
  logic       [   DEPTH-1:0] rb_in_ready;
  logic                      rb_st_any;
  logic       [    ST_W-1:0] rb_st_idx;
  logic                      rb_in_any;
  entry_t                    rb_in_idx;
  logic                      rb1_valid_r;
  table_e                    rb1_tbl_r;
  entry_t                    rb1_idx_r;
  logic                      rb1_load;
  logic                      rb1_gone;
  logic                      rb2_valid_r;
  table_e                    rb2_tbl_r;
  entry_t                    rb2_idx_r;
  look_kind_e                rb2_kind_r;
  addr_t                     rb2_addr_r;
  logic                      rb2_load;
  logic                      rb2_gone;
  logic                      rb2_room;
  logic                      rb2_go;
  logic                      rb2_return;
  look_kind_e                rb1_kind;
  addr_t                     rb1_addr;

  always_comb begin
    for (int j = 0; j < ST_DEPTH; j++) rb_st_ready[j] = st_woken_r[j] && i_room_st;
    for (int i = 0; i < DEPTH; i++) begin
      rb_in_ready[i] = in_woken_r[i] && (in_snoop_r[i] ? i_room_snp : i_room_req);
    end
  end

  dcb_pick #(
      .WIDTH(ST_DEPTH)
  ) u_pick_b_st (
      .i_bits (rb_st_ready),
      .o_valid(rb_st_any),
      .o_idx  (rb_st_idx)
  );

  dcb_pick #(
      .WIDTH(DEPTH)
  ) u_pick_b_in (
      .i_bits (rb_in_ready),
      .o_valid(rb_in_any),
      .o_idx  (rb_in_idx)
  );

  // entry bit of an inbound or snoop-tracker vector
  function automatic logic entry_bit(input table_e tbl, input entry_t idx,
                                     input logic [DEPTH-1:0] in_free,
                                     input logic [ST_DEPTH-1:0] st_free);
    return (tbl == TBL_ST) ? st_free[ST_W'(idx)] : in_free[idx];
  endfunction

  assign rb1_gone = entry_bit(rb1_tbl_r, rb1_idx_r, i_in_free, i_st_free);
  assign rb2_gone = entry_bit(
      rb2_tbl_r, rb2_idx_r, i_in_free, i_st_free
  ) || !entry_bit(
      rb2_tbl_r, rb2_idx_r, in_valid_r, st_valid_r
  );

  always_comb begin
    case (rb2_kind_r)
      LOOK_FAR_REQ: rb2_room = i_room_req;
      LOOK_FAR_SNP: rb2_room = i_room_snp;
      default:      rb2_room = i_room_st;
    endcase
  end

  // A retry that lost its room goes back among the woken entries. The port
  // readies see only registered entry state, and an entry freed in this cycle
  // is dropped at stage 2 instead.
  logic bf_back_inv_go;
  logic rb2_live;

  assign bf_back_inv_go = i_bf_valid && i_bf_back_inv;
  assign rb2_live = entry_bit(rb2_tbl_r, rb2_idx_r, in_valid_r, st_valid_r);
  assign rb2_go = rb2_valid_r && rb2_room && rb2_live && !bf_back_inv_go;
  assign rb2_return = rb2_valid_r && !rb2_room && !rb2_gone;
  assign rb2_load = !rb2_valid_r || rb2_go || rb2_return || rb2_gone;
  assign rb1_load = !rb1_valid_r || rb2_load;

  always_comb begin
    if (rb1_tbl_r == TBL_ST) begin
      rb1_kind = st_back_inv_r[ST_W'(rb1_idx_r)] ? LOOK_BACK_INV : LOOK_HOME_SNP;
      rb1_addr = st_addr_r[ST_W'(rb1_idx_r)];
    end else begin
      rb1_kind = in_snoop_r[rb1_idx_r] ? LOOK_FAR_SNP : LOOK_FAR_REQ;
      rb1_addr = in_addr_r[rb1_idx_r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rb1_valid_r <= 1'b0;
      rb2_valid_r <= 1'b0;
    end else begin
      if (rb1_load) rb1_valid_r <= rb_st_any || rb_in_any;
      else if (rb1_gone) rb1_valid_r <= 1'b0;
      if (rb2_load) rb2_valid_r <= rb1_valid_r && !rb1_gone;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rb1_load) begin
      rb1_tbl_r <= rb_st_any ? TBL_ST : TBL_IN;
      rb1_idx_r <= rb_st_any ? ENTRY_W'(rb_st_idx) : rb_in_idx;
    end
    if (rb2_load) begin
      rb2_tbl_r  <= rb1_tbl_r;
      rb2_idx_r  <= rb1_idx_r;
      rb2_kind_r <= rb1_kind;
      rb2_addr_r <= rb1_addr;
    end
  end

  // port B stage 1: back-invalidations, retries, then new lookups in turn
  logic       b_filter_turn_r;
  logic       bf_alloc;
  logic       bi_alloc;
  logic       s1b_valid;
  look_kind_e s1b_kind;
  table_e     s1b_tbl;
  entry_t     s1b_entry;
  addr_t      s1b_addr;

  assign o_bf_ready = i_rst_n && (i_bf_back_inv || (!rb2_go && (!i_bi_valid || b_filter_turn_r)));
  assign o_bi_ready = i_rst_n && !bf_back_inv_go && !rb2_go && (!i_bf_valid || !b_filter_turn_r);
  assign bf_alloc   = i_bf_valid && o_bf_ready;
  assign bi_alloc   = i_bi_valid && o_bi_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) b_filter_turn_r <= 1'b0;
    else if (bi_alloc) b_filter_turn_r <= 1'b1;
    else if (bf_alloc && !i_bf_back_inv) b_filter_turn_r <= 1'b0;
  end

  always_comb begin
    s1b_valid = 1'b1;
    if (bf_alloc) begin
      s1b_kind  = i_bf_back_inv ? LOOK_BACK_INV : LOOK_HOME_SNP;
      s1b_tbl   = TBL_ST;
      s1b_entry = ENTRY_W'(i_bf_entry);
      s1b_addr  = i_bf_addr;
    end else if (rb2_go) begin
      s1b_kind  = rb2_kind_r;
      s1b_tbl   = rb2_tbl_r;
      s1b_entry = rb2_idx_r;
      s1b_addr  = rb2_addr_r;
    end else begin
      s1b_valid = bi_alloc;
      s1b_kind  = i_bi_snoop ? LOOK_FAR_SNP : LOOK_FAR_REQ;
      s1b_tbl   = TBL_IN;
      s1b_entry = i_bi_entry;
      s1b_addr  = i_bi_addr;
    end
  end

  // candidates include the allocations of this cycle on port A and without lookup
  logic [    DEPTH-1:0] s1b_out;
  logic [ACK_DEPTH-1:0] s1b_ack;
  logic [    DEPTH-1:0] s1b_in;
  logic [ ST_DEPTH-1:0] s1b_st;

  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      s1b_out[k] = out_valid_r[k] && (out_addr_r[k][PARTIAL_W-1:0] == s1b_addr[PARTIAL_W-1:0]);
    end
    if (a_alloc && (i_a_addr[PARTIAL_W-1:0] == s1b_addr[PARTIAL_W-1:0])) s1b_out[i_a_entry] = 1'b1;
    for (int j = 0; j < ACK_DEPTH; j++) begin
      s1b_ack[j] = ack_valid_r[j] && (ack_addr_r[j][PARTIAL_W-1:0] == s1b_addr[PARTIAL_W-1:0]);
    end
    if (i_ack_alloc_valid) s1b_ack[i_ack_alloc_entry] = s1b_out[i_ack_alloc_from];
    for (int i = 0; i < DEPTH; i++) begin
      s1b_in[i] = in_valid_r[i] && (in_addr_r[i][PARTIAL_W-1:0] == s1b_addr[PARTIAL_W-1:0])
                  && !((s1b_tbl == TBL_IN) && (entry_t'(i) == s1b_entry));
    end
    for (int j = 0; j < ST_DEPTH; j++) begin
      s1b_st[j] = st_valid_r[j] && (st_addr_r[j][PARTIAL_W-1:0] == s1b_addr[PARTIAL_W-1:0])
                  && !((s1b_tbl == TBL_ST) && (entry_t'(j) == s1b_entry));
    end
    if (i_st_alloc_valid && (i_st_alloc_addr[PARTIAL_W-1:0] == s1b_addr[PARTIAL_W-1:0])) begin
      s1b_st[i_st_alloc_entry] = 1'b1;
    end
  end

  // port B stage 2 registers
  logic                       s2b_valid_r;
  look_kind_e                 s2b_kind_r;
  table_e                     s2b_tbl_r;
  entry_t                     s2b_entry_r;
  addr_t                      s2b_addr_r;
  logic       [    DEPTH-1:0] s2b_out_r;
  logic       [ACK_DEPTH-1:0] s2b_ack_r;
  logic       [    DEPTH-1:0] s2b_in_r;
  logic       [ ST_DEPTH-1:0] s2b_st_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2b_valid_r <= 1'b0;
      s2b_out_r   <= '0;
      s2b_ack_r   <= '0;
      s2b_in_r    <= '0;
      s2b_st_r    <= '0;
    end else begin
      s2b_valid_r <= s1b_valid;
      s2b_out_r   <= s1b_out & ~i_out_free;
      s2b_ack_r   <= s1b_ack & ~ack_free;
      s2b_in_r    <= s1b_in & ~i_in_free;
      s2b_st_r    <= s1b_st & ~i_st_free;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1b_valid) begin
      s2b_kind_r  <= s1b_kind;
      s2b_tbl_r   <= s1b_tbl;
      s2b_entry_r <= s1b_entry;
      s2b_addr_r  <= s1b_addr;
    end
  end

  // port B stage 2: qualify by the lookup kind and the entry state
  logic [    DEPTH-1:0] q_out;
  logic [ACK_DEPTH-1:0] q_ack;
  logic [    DEPTH-1:0] q_in;
  logic [ ST_DEPTH-1:0] q_st;
  logic [ ST_DEPTH-1:0] q_join;

  always_comb begin
    q_out  = '0;
    q_ack  = '0;
    q_in   = '0;
    q_st   = '0;
    q_join = '0;
    case (s2b_kind_r)
      LOOK_FAR_REQ: begin
        q_in = in_valid_r & ~in_snoop_r & in_done_r;
        q_st = st_valid_r & st_done_r;
      end
      LOOK_FAR_SNP: begin
        q_out = out_valid_r & i_out_arrived;
        q_ack = ack_valid_r;
        q_in  = in_valid_r & in_snoop_r & in_done_r;
      end
      LOOK_HOME_SNP: begin
        q_in   = in_valid_r & ~in_snoop_r & i_in_answered;
        q_st   = st_valid_r & ~st_join_r & st_done_r;
        q_join = st_valid_r & st_join_r & st_done_r;
      end
      default: q_in = in_valid_r & ~in_snoop_r;
    endcase
  end

  logic [    DEPTH-1:0] s2b_out_hit;
  logic [ACK_DEPTH-1:0] s2b_ack_hit;
  logic [    DEPTH-1:0] s2b_in_hit;
  logic [ ST_DEPTH-1:0] s2b_st_hit;
  logic [ ST_DEPTH-1:0] s2b_join_hit;
  logic [ ST_DEPTH-1:0] s2b_st_line;
  logic [    DEPTH-1:0] s2b_in_line;
  logic [    DEPTH-1:0] s2b_keep_hit;

  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      s2b_out_hit[k] = s2b_out_r[k] && q_out[k]
                       && (out_addr_r[k][LINE_W-1:PARTIAL_W] == s2b_addr_r[LINE_W-1:PARTIAL_W]);
      s2b_in_line[k] = s2b_in_r[k]
                       && (in_addr_r[k][LINE_W-1:PARTIAL_W] == s2b_addr_r[LINE_W-1:PARTIAL_W]);
    end
    s2b_in_hit   = s2b_in_line & q_in;
    s2b_keep_hit = s2b_in_line & in_valid_r & ~in_snoop_r & ~i_in_answered;
    for (int j = 0; j < ACK_DEPTH; j++) begin
      s2b_ack_hit[j] = s2b_ack_r[j] && q_ack[j]
                       && (ack_addr_r[j][LINE_W-1:PARTIAL_W] == s2b_addr_r[LINE_W-1:PARTIAL_W]);
    end
    for (int j = 0; j < ST_DEPTH; j++) begin
      s2b_st_line[j] = s2b_st_r[j] && (st_addr_r[j][LINE_W-1:PARTIAL_W] == s2b_addr_r[LINE_W-1:PARTIAL_W]);
    end
    s2b_st_hit   = s2b_st_line & q_st;
    s2b_join_hit = s2b_st_line & q_join;
  end

  logic               b_out_any;
  entry_t             b_out_first;
  logic               b_ack_any;
  logic   [ACK_W-1:0] b_ack_first;
  logic               b_in_any;
  entry_t             b_in_first;
  logic               b_st_any;
  logic   [ ST_W-1:0] b_st_first;
  logic               b_join_any;
  logic   [ ST_W-1:0] b_join_first;

  dcb_pick #(
      .WIDTH(DEPTH)
  ) u_first_b_out (
      .i_bits (s2b_out_hit),
      .o_valid(b_out_any),
      .o_idx  (b_out_first)
  );

  dcb_pick #(
      .WIDTH(ACK_DEPTH)
  ) u_first_b_ack (
      .i_bits (s2b_ack_hit),
      .o_valid(b_ack_any),
      .o_idx  (b_ack_first)
  );

  dcb_pick #(
      .WIDTH(DEPTH)
  ) u_first_b_in (
      .i_bits (s2b_in_hit),
      .o_valid(b_in_any),
      .o_idx  (b_in_first)
  );

  dcb_pick #(
      .WIDTH(ST_DEPTH)
  ) u_first_b_st (
      .i_bits (s2b_st_hit),
      .o_valid(b_st_any),
      .o_idx  (b_st_first)
  );

  dcb_pick #(
      .WIDTH(ST_DEPTH)
  ) u_first_b_join (
      .i_bits (s2b_join_hit),
      .o_valid(b_join_any),
      .o_idx  (b_join_first)
  );

  logic     b_commit;
  logic     b_blocked;
  outcome_e b_outcome;

  assign b_commit = s2b_valid_r && entry_bit(
      s2b_tbl_r, s2b_entry_r, in_valid_r, st_valid_r
  ) && !entry_bit(
      s2b_tbl_r, s2b_entry_r, i_in_free, i_st_free
  );
  assign b_blocked = b_out_any || b_ack_any || b_in_any || b_st_any;

  always_comb begin
    if (b_join_any) b_outcome = OUTCOME_JOIN;
    else if (b_blocked) b_outcome = OUTCOME_WAIT;
    else b_outcome = OUTCOME_PROCEED;
  end

  always_comb begin
    if (b_st_any) b_blocker = '{tbl: TBL_ST, idx: ENTRY_W'(b_st_first)};
    else if (b_in_any) b_blocker = '{tbl: TBL_IN, idx: b_in_first};
    else if (b_ack_any) b_blocker = '{tbl: TBL_ACK, idx: ENTRY_W'(b_ack_first)};
    else b_blocker = '{tbl: TBL_OUT, idx: b_out_first};
  end

  assign b_mark = b_commit && (b_outcome == OUTCOME_WAIT);

  assign o_b_res_valid   = b_commit;
  assign o_b_res_kind    = s2b_kind_r;
  assign o_b_res_entry   = s2b_entry_r;
  assign o_b_res_outcome = b_outcome;
  assign o_b_res_join    = b_join_first;
  assign o_b_res_keep    = (s2b_kind_r == LOOK_HOME_SNP) && (s2b_keep_hit != '0);
  assign o_b_res_addr    = s2b_addr_r;

  // outbound table
  logic [DEPTH-1:0] out_valid_nxt;
  logic [DEPTH-1:0] out_done_nxt;
  logic [DEPTH-1:0] out_wait_nxt;
  logic [DEPTH-1:0] out_woken_nxt;

  always_comb begin
    out_valid_nxt = out_valid_r;
    out_done_nxt  = out_done_r;
    out_wait_nxt  = out_wait_r;
    out_woken_nxt = out_woken_r;
    for (int k = 0; k < DEPTH; k++) begin
      if (out_wait_r[k] && woken_by(out_blk_r[k], wake_valid, wake_idx)) begin
        out_wait_nxt[k]  = 1'b0;
        out_woken_nxt[k] = 1'b1;
      end
    end
    if (ra1_load && ra_pick_valid) out_woken_nxt[ra_pick_idx] = 1'b0;
    if (a_alloc) out_valid_nxt[i_a_entry] = 1'b1;
    if (a_commit) begin
      if (a_blocked) out_wait_nxt[s2a_entry_r] = 1'b1;
      else out_done_nxt[s2a_entry_r] = 1'b1;
    end
    out_valid_nxt = out_valid_nxt & ~i_out_free;
    out_done_nxt  = out_done_nxt & ~i_out_free;
    out_wait_nxt  = out_wait_nxt & ~i_out_free;
    out_woken_nxt = out_woken_nxt & ~i_out_free;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= '0;
      out_done_r  <= '0;
      out_wait_r  <= '0;
      out_woken_r <= '0;
      ack_valid_r <= '0;
    end else begin
      out_valid_r <= out_valid_nxt;
      out_done_r  <= out_done_nxt;
      out_wait_r  <= out_wait_nxt;
      out_woken_r <= out_woken_nxt;
      ack_valid_r <= (ack_valid_r | ack_alloc) & ~ack_free;
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_alloc) out_addr_r[i_a_entry] <= i_a_addr;
    if (a_mark) out_blk_r[s2a_entry_r] <= a_blocker;
    if (i_ack_alloc_valid) ack_addr_r[i_ack_alloc_entry] <= out_addr_r[i_ack_alloc_from];
  end

  // inbound table
  logic [DEPTH-1:0] in_valid_nxt;
  logic [DEPTH-1:0] in_done_nxt;
  logic [DEPTH-1:0] in_wait_nxt;
  logic [DEPTH-1:0] in_woken_nxt;

  always_comb begin
    in_valid_nxt = in_valid_r;
    in_done_nxt  = in_done_r;
    in_wait_nxt  = in_wait_r;
    in_woken_nxt = in_woken_r;
    for (int i = 0; i < DEPTH; i++) begin
      if (in_wait_r[i] && woken_by(in_blk_r[i], wake_valid, wake_idx)) begin
        in_wait_nxt[i]  = 1'b0;
        in_woken_nxt[i] = 1'b1;
      end
    end
    if (rb1_load && !rb_st_any && rb_in_any) in_woken_nxt[rb_in_idx] = 1'b0;
    if (rb2_return && (rb2_tbl_r == TBL_IN)) in_woken_nxt[rb2_idx_r] = 1'b1;
    if (bi_alloc) in_valid_nxt[i_bi_entry] = 1'b1;
    if (b_commit && (s2b_tbl_r == TBL_IN)) begin
      if (b_outcome == OUTCOME_WAIT) in_wait_nxt[s2b_entry_r] = 1'b1;
      else in_done_nxt[s2b_entry_r] = 1'b1;
    end
    in_valid_nxt = in_valid_nxt & ~i_in_free;
    in_done_nxt  = in_done_nxt & ~i_in_free;
    in_wait_nxt  = in_wait_nxt & ~i_in_free;
    in_woken_nxt = in_woken_nxt & ~i_in_free;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= '0;
      in_done_r  <= '0;
      in_wait_r  <= '0;
      in_woken_r <= '0;
    end else begin
      in_valid_r <= in_valid_nxt;
      in_done_r  <= in_done_nxt;
      in_wait_r  <= in_wait_nxt;
      in_woken_r <= in_woken_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (bi_alloc) begin
      in_addr_r[i_bi_entry]  <= i_bi_addr;
      in_snoop_r[i_bi_entry] <= i_bi_snoop;
    end
    if (b_mark && (s2b_tbl_r == TBL_IN)) in_blk_r[s2b_entry_r] <= b_blocker;
  end

  // snoop-tracker table
  logic [ST_DEPTH-1:0] st_valid_nxt;
  logic [ST_DEPTH-1:0] st_done_nxt;
  logic [ST_DEPTH-1:0] st_wait_nxt;
  logic [ST_DEPTH-1:0] st_woken_nxt;
  logic [    ST_W-1:0] s2b_st_entry;

  assign s2b_st_entry = ST_W'(s2b_entry_r);

  always_comb begin
    st_valid_nxt = st_valid_r;
    st_done_nxt  = st_done_r;
    st_wait_nxt  = st_wait_r;
    st_woken_nxt = st_woken_r;
    for (int j = 0; j < ST_DEPTH; j++) begin
      if (st_wait_r[j] && woken_by(st_blk_r[j], wake_valid, wake_idx)) begin
        st_wait_nxt[j]  = 1'b0;
        st_woken_nxt[j] = 1'b1;
      end
    end
    if (rb1_load && rb_st_any) st_woken_nxt[rb_st_idx] = 1'b0;
    if (rb2_return && (rb2_tbl_r == TBL_ST)) st_woken_nxt[ST_W'(rb2_idx_r)] = 1'b1;
    if (bf_alloc) st_valid_nxt[i_bf_entry] = 1'b1;
    if (i_st_alloc_valid) begin
      st_valid_nxt[i_st_alloc_entry] = 1'b1;
      st_done_nxt[i_st_alloc_entry]  = 1'b1;
    end
    if (b_commit && (s2b_tbl_r == TBL_ST)) begin
      if (b_outcome == OUTCOME_WAIT) st_wait_nxt[s2b_st_entry] = 1'b1;
      else st_done_nxt[s2b_st_entry] = 1'b1;
    end
    st_valid_nxt = st_valid_nxt & ~i_st_free;
    st_done_nxt  = st_done_nxt & ~i_st_free;
    st_wait_nxt  = st_wait_nxt & ~i_st_free;
    st_woken_nxt = st_woken_nxt & ~i_st_free;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      st_valid_r <= '0;
      st_done_r  <= '0;
      st_wait_r  <= '0;
      st_woken_r <= '0;
    end else begin
      st_valid_r <= st_valid_nxt;
      st_done_r  <= st_done_nxt;
      st_wait_r  <= st_wait_nxt;
      st_woken_r <= st_woken_nxt;
    end
  end

  // back-invalidations and snoops before a far read are joined by local-home snoops
  always_ff @(posedge i_clk) begin
    if (bf_alloc) begin
      st_addr_r[i_bf_entry]     <= i_bf_addr;
      st_back_inv_r[i_bf_entry] <= i_bf_back_inv;
      st_join_r[i_bf_entry]     <= i_bf_back_inv;
    end
    if (i_st_alloc_valid) begin
      st_addr_r[i_st_alloc_entry]     <= i_st_alloc_addr;
      st_back_inv_r[i_st_alloc_entry] <= 1'b0;
      st_join_r[i_st_alloc_entry]     <= 1'b1;
    end
    if (b_mark && (s2b_tbl_r == TBL_ST)) st_blk_r[s2b_st_entry] <= b_blocker;
  end

  // waiting writebacks taken by far snoop data
  logic               take1_valid_r;
  entry_t             take1_entry_r;
  logic               take2_valid_r;
  addr_t              take2_addr_r;
  logic   [DEPTH-1:0] take2_hit;
  logic               take2_any;
  entry_t             take2_first;
  logic               take3_valid_r;
  entry_t             take3_idx_r;

  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      take2_hit[k] = out_valid_r[k] && i_out_write[k] && (out_addr_r[k] == take2_addr_r);
    end
  end

  dcb_pick #(
      .WIDTH(DEPTH)
  ) u_first_taken (
      .i_bits (take2_hit),
      .o_valid(take2_any),
      .o_idx  (take2_first)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take1_valid_r <= 1'b0;
      take2_valid_r <= 1'b0;
      take3_valid_r <= 1'b0;
    end else begin
      take1_valid_r <= i_snp_data_valid;
      take2_valid_r <= take1_valid_r;
      take3_valid_r <= take2_valid_r && take2_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_snp_data_valid) take1_entry_r <= i_snp_data_entry;
    if (take1_valid_r) take2_addr_r <= in_addr_r[take1_entry_r];
    if (take2_valid_r) take3_idx_r <= take2_first;
  end

  assign o_wb_taken_valid = take3_valid_r;
  assign o_wb_taken_idx   = take3_idx_r;

  // assertions
  if ((TRACKER_DEPTH < 32) || (TRACKER_DEPTH > 256)) begin : g_depth_check
    $error("TRACKER_DEPTH out of range");
  end

  // reference compare of the full line over every entry, for the checks only
  logic [    DEPTH-1:0] ref_a_out;
  logic [ACK_DEPTH-1:0] ref_a_ack;
  logic [    DEPTH-1:0] ref_b_out;
  logic [ACK_DEPTH-1:0] ref_b_ack;
  logic [    DEPTH-1:0] ref_b_in;
  logic [ ST_DEPTH-1:0] ref_b_st;
  logic [ ST_DEPTH-1:0] ref_b_join;
  logic                 a_line_busy;
  logic                 b_line_busy;
  logic                 b_line_join;

  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      ref_a_out[k] = out_done_r[k] && (out_addr_r[k] == s2a_addr_r) && (entry_t'(k) != s2a_entry_r);
      ref_b_out[k] = q_out[k] && (out_addr_r[k] == s2b_addr_r);
      ref_b_in[k]  = q_in[k] && (in_addr_r[k] == s2b_addr_r)
                     && !((s2b_tbl_r == TBL_IN) && (entry_t'(k) == s2b_entry_r));
    end
    for (int j = 0; j < ACK_DEPTH; j++) begin
      ref_a_ack[j] = ack_valid_r[j] && (ack_addr_r[j] == s2a_addr_r);
      ref_b_ack[j] = q_ack[j] && (ack_addr_r[j] == s2b_addr_r);
    end
    for (int j = 0; j < ST_DEPTH; j++) begin
      ref_b_st[j] = q_st[j] && (st_addr_r[j] == s2b_addr_r)
                    && !((s2b_tbl_r == TBL_ST) && (entry_t'(j) == s2b_entry_r));
      ref_b_join[j] = q_join[j] && (st_addr_r[j] == s2b_addr_r);
    end
  end

  assign a_line_busy = (ref_a_out != '0) || (ref_a_ack != '0);
  assign b_line_busy = (ref_b_out != '0) || (ref_b_ack != '0) || (ref_b_in != '0)
                       || (ref_b_st != '0);
  assign b_line_join = ref_b_join != '0;

  // the partial compare and the candidate vectors lose no entry
  property p_a_exact;
    @(posedge i_clk) disable iff (!i_rst_n) a_commit |-> (a_blocked == a_line_busy);
  endproperty

  property p_b_exact;
    @(posedge i_clk) disable iff (!i_rst_n)
      b_commit |-> (b_blocked == b_line_busy) && (b_join_any == b_line_join);
  endproperty

  // one transaction per line crosses the bridge in each direction: a local
  // request, far request or far snoop proceeds only when no other transaction
  // of its line has crossed in its direction
  property p_one_per_line_out;
    @(posedge i_clk) disable iff (!i_rst_n) !(a_commit && !a_blocked && a_line_busy);
  endproperty

  property p_one_per_line_in;
    @(posedge i_clk) disable iff (!i_rst_n)
      !(b_commit && (s2b_tbl_r == TBL_IN) && (b_outcome == OUTCOME_PROCEED) && b_line_busy);
  endproperty

  property p_a_new_entry;
    @(posedge i_clk) disable iff (!i_rst_n) i_a_valid |-> o_a_ready && !out_valid_r[i_a_entry];
  endproperty

  property p_bi_new_entry;
    @(posedge i_clk) disable iff (!i_rst_n) bi_alloc |-> !in_valid_r[i_bi_entry];
  endproperty

  property p_bf_new_entry;
    @(posedge i_clk) disable iff (!i_rst_n) bf_alloc |-> !st_valid_r[i_bf_entry];
  endproperty

  property p_st_alloc_new;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_st_alloc_valid |-> !st_valid_r[i_st_alloc_entry] && !(bf_alloc && (i_bf_entry == i_st_alloc_entry));
  endproperty

  property p_ack_from_live;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_ack_alloc_valid |-> out_done_r[i_ack_alloc_from] && !ack_valid_r[i_ack_alloc_entry];
  endproperty

  property p_ack_free_live;
    @(posedge i_clk) disable iff (!i_rst_n) i_ack_free_valid |-> ack_valid_r[i_ack_free_entry];
  endproperty

  property p_wait_states;
    @(posedge i_clk) disable iff (!i_rst_n)
      ((out_wait_r & out_woken_r) == '0) && ((out_wait_r & out_done_r) == '0)
      && ((in_wait_r & in_woken_r) == '0) && ((st_wait_r & st_woken_r) == '0)
      && ((out_wait_r & ~out_valid_r) == '0) && ((in_wait_r & ~in_valid_r) == '0)
      && ((st_wait_r & ~st_valid_r) == '0);
  endproperty

  property p_b_room;
    @(posedge i_clk) disable iff (!i_rst_n) s1b_valid && (s1b_kind == LOOK_FAR_REQ) |-> i_room_req;
  endproperty

  property p_b_one_source;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {bf_alloc, bi_alloc, rb2_go}
    );
  endproperty

  property p_snp_data_entry;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_snp_data_valid |-> in_valid_r[i_snp_data_entry] && in_snoop_r[i_snp_data_entry];
  endproperty

  property p_snp_data_held;
    @(posedge i_clk) disable iff (!i_rst_n) take1_valid_r |-> in_valid_r[take1_entry_r];
  endproperty

  a_a_exact :
  assert property (p_a_exact);
  a_b_exact :
  assert property (p_b_exact);
  a_one_per_line_out :
  assert property (p_one_per_line_out);
  a_one_per_line_in :
  assert property (p_one_per_line_in);
  a_a_new_entry :
  assert property (p_a_new_entry);
  a_bi_new_entry :
  assert property (p_bi_new_entry);
  a_bf_new_entry :
  assert property (p_bf_new_entry);
  a_st_alloc_new :
  assert property (p_st_alloc_new);
  a_ack_from_live :
  assert property (p_ack_from_live);
  a_ack_free_live :
  assert property (p_ack_free_live);
  a_wait_states :
  assert property (p_wait_states);
  a_b_room :
  assert property (p_b_room);
  a_b_one_source :
  assert property (p_b_one_source);
  a_snp_data_entry :
  assert property (p_snp_data_entry);
  a_snp_data_held :
  assert property (p_snp_data_held);

endmodule
