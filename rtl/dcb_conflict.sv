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
    input logic [TRACKER_DEPTH-1:0] i_in_write,

    // lines of inbound entries, read one cycle ahead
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
    output logic [      ENTRY_W-1:0] o_wb_taken_idx,
    output logic                     o_taken_valid,
    output logic [       LINE_W-1:0] o_taken_addr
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
  logic  [    DEPTH-1:0] out_valid;
  logic  [    DEPTH-1:0] out_done;
  logic  [    DEPTH-1:0] out_woken;
  logic  [    DEPTH-1:0] out_tail;
  addr_t [    DEPTH-1:0] out_addr_r;
  logic  [ACK_DEPTH-1:0] ack_valid_r;
  addr_t [ACK_DEPTH-1:0] ack_addr_r;
  logic  [    DEPTH-1:0] in_valid;
  logic  [    DEPTH-1:0] in_done;
  logic  [    DEPTH-1:0] in_woken;
  logic  [    DEPTH-1:0] in_tail;
  logic  [    DEPTH-1:0] in_snoop_r;
  addr_t [    DEPTH-1:0] in_addr_r;
  logic  [ ST_DEPTH-1:0] st_valid;
  logic  [ ST_DEPTH-1:0] st_done;
  logic  [ ST_DEPTH-1:0] st_woken;
  logic  [ ST_DEPTH-1:0] st_tail;
  logic  [ ST_DEPTH-1:0] st_back_inv_r;
  logic  [ ST_DEPTH-1:0] st_join_r;
  addr_t [ ST_DEPTH-1:0] st_addr_r;

  // CompAck-table moves and frees as vectors
  logic  [ACK_DEPTH-1:0] ack_free;
  logic  [ACK_DEPTH-1:0] ack_alloc;

  always_comb begin
    ack_free  = '0;
    ack_alloc = '0;
    if (i_ack_free_valid) ack_free[i_ack_free_entry] = 1'b1;
    if (i_ack_alloc_valid) ack_alloc[i_ack_alloc_entry] = 1'b1;
  end

  // port A
  logic                 a_alloc;
  logic     [DEPTH-1:0] a_retry_take;
  logic                 a_mark;
  blocker_t             a_blocker;
  logic     [DEPTH-1:0] a_commit_sel;
  logic                 a_commit_wait;
  blocker_t             a_commit_blk;
  logic     [DEPTH-1:0] out_link;

  dcb_conflict_port_a #(
      .DEPTH (DEPTH),
      .LINE_W(LINE_W)
  ) u_port_a (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_valid          (i_a_valid),
      .o_ready          (o_a_ready),
      .i_entry          (i_a_entry),
      .i_addr           (i_a_addr),
      .i_hold           (i_a_hold),
      .o_res_valid      (o_a_res_valid),
      .o_res_entry      (o_a_res_entry),
      .o_res_proceed    (o_a_res_proceed),
      .o_res_addr       (o_a_res_addr),
      .i_out_valid      (out_valid),
      .i_out_done       (out_done),
      .i_out_tail       (out_tail),
      .i_out_woken      (out_woken),
      .i_out_addr       (out_addr_r),
      .i_out_free       (i_out_free),
      .i_ack_valid      (ack_valid_r),
      .i_ack_addr       (ack_addr_r),
      .i_ack_free       (ack_free),
      .i_ack_alloc_valid(i_ack_alloc_valid),
      .i_ack_alloc_entry(i_ack_alloc_entry),
      .i_ack_alloc_from (i_ack_alloc_from),
      .o_alloc          (a_alloc),
      .o_retry_take     (a_retry_take),
      .o_mark           (a_mark),
      .o_mark_tbl       (a_blocker.tbl),
      .o_mark_idx       (a_blocker.idx),
      .o_commit_sel     (a_commit_sel),
      .o_commit_wait    (a_commit_wait),
      .o_commit_blk_tbl (a_commit_blk.tbl),
      .o_commit_blk_idx (a_commit_blk.idx),
      .o_link           (out_link)
  );

  // The answered and WriteBack bits of inbound entries are registered on entry,
  // so a lookup judges them as they stood a cycle before its stage 2. The
  // WriteBack bit is fixed from allocation, which is at least a cycle before
  // the entry's lookup is taken.
  logic [DEPTH-1:0] in_answered_r;
  logic [DEPTH-1:0] in_write_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_answered_r <= '0;
      in_write_r    <= '0;
    end else begin
      in_answered_r <= i_in_answered;
      in_write_r    <= i_in_write;
    end
  end

  // port B
  logic                    bi_alloc;
  logic                    bf_alloc;
  logic     [   DEPTH-1:0] b_retry_in_take;
  logic     [ST_DEPTH-1:0] b_retry_st_take;
  logic                    b_retry_return;
  table_e                  b_retry_return_tbl;
  entry_t                  b_retry_return_idx;
  logic                    b_mark;
  blocker_t                b_blocker;
  logic     [   DEPTH-1:0] b_commit_in_sel;
  logic     [ST_DEPTH-1:0] b_commit_st_sel;
  logic                    b_commit_wait;
  blocker_t                b_commit_blk;
  logic     [   DEPTH-1:0] in_link;
  logic     [ST_DEPTH-1:0] st_link;

  dcb_conflict_port_b #(
      .DEPTH (DEPTH),
      .LINE_W(LINE_W)
  ) u_port_b (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_bi_valid        (i_bi_valid),
      .o_bi_ready        (o_bi_ready),
      .i_bi_entry        (i_bi_entry),
      .i_bi_snoop        (i_bi_snoop),
      .i_bi_addr         (i_bi_addr),
      .i_room_req        (i_room_req),
      .i_room_snp        (i_room_snp),
      .i_bf_valid        (i_bf_valid),
      .o_bf_ready        (o_bf_ready),
      .i_bf_entry        (i_bf_entry),
      .i_bf_back_inv     (i_bf_back_inv),
      .i_bf_addr         (i_bf_addr),
      .i_room_st         (i_room_st),
      .o_res_valid       (o_b_res_valid),
      .o_res_kind        (o_b_res_kind),
      .o_res_entry       (o_b_res_entry),
      .o_res_outcome     (o_b_res_outcome),
      .o_res_join        (o_b_res_join),
      .o_res_keep        (o_b_res_keep),
      .o_res_addr        (o_b_res_addr),
      .i_out_valid       (out_valid),
      .i_out_addr        (out_addr_r),
      .i_out_arrived     (i_out_arrived),
      .i_out_free        (i_out_free),
      .i_a_alloc         (a_alloc),
      .i_a_entry         (i_a_entry),
      .i_a_partial       (i_a_addr[PARTIAL_W-1:0]),
      .i_ack_valid       (ack_valid_r),
      .i_ack_addr        (ack_addr_r),
      .i_ack_free        (ack_free),
      .i_ack_alloc_valid (i_ack_alloc_valid),
      .i_ack_alloc_entry (i_ack_alloc_entry),
      .i_ack_alloc_from  (i_ack_alloc_from),
      .i_in_valid        (in_valid),
      .i_in_snoop        (in_snoop_r),
      .i_in_done         (in_done),
      .i_in_tail         (in_tail),
      .i_in_woken        (in_woken),
      .i_in_addr         (in_addr_r),
      .i_in_answered     (in_answered_r),
      .i_in_write        (in_write_r),
      .i_in_free         (i_in_free),
      .i_st_valid        (st_valid),
      .i_st_back_inv     (st_back_inv_r),
      .i_st_join         (st_join_r),
      .i_st_done         (st_done),
      .i_st_tail         (st_tail),
      .i_st_woken        (st_woken),
      .i_st_addr         (st_addr_r),
      .i_st_free         (i_st_free),
      .i_st_alloc_valid  (i_st_alloc_valid),
      .i_st_alloc_entry  (i_st_alloc_entry),
      .i_st_alloc_partial(i_st_alloc_addr[PARTIAL_W-1:0]),
      .o_bi_alloc        (bi_alloc),
      .o_bf_alloc        (bf_alloc),
      .o_retry_in_take   (b_retry_in_take),
      .o_retry_st_take   (b_retry_st_take),
      .o_retry_return    (b_retry_return),
      .o_retry_return_tbl(b_retry_return_tbl),
      .o_retry_return_idx(b_retry_return_idx),
      .o_mark            (b_mark),
      .o_mark_tbl        (b_blocker.tbl),
      .o_mark_idx        (b_blocker.idx),
      .o_commit_in_sel   (b_commit_in_sel),
      .o_commit_st_sel   (b_commit_st_sel),
      .o_commit_wait     (b_commit_wait),
      .o_commit_blk_tbl  (b_commit_blk.tbl),
      .o_commit_blk_idx  (b_commit_blk.idx),
      .o_in_link         (in_link),
      .o_st_link         (st_link)
  );

  // freed blockers, one broadcast per table a cycle
  logic   [NUM_TABLES-1:0]              wake_valid;
  entry_t [NUM_TABLES-1:0]              wake_idx;
  logic   [NUM_TABLES-1:0][        1:0] mark_valid;
  logic   [           1:0][ENTRY_W-1:0] out_mark_idx;
  logic   [           1:0][ENTRY_W-1:0] in_mark_idx;
  logic   [           1:0][  ACK_W-1:0] ack_mark_idx;
  logic   [           1:0][   ST_W-1:0] st_mark_idx;
  logic   [     ACK_W-1:0]              ack_wake_idx;
  logic   [      ST_W-1:0]              st_wake_idx;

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

  assign wake_idx[TBL_ACK] = ENTRY_W'(ack_wake_idx);
  assign wake_idx[TBL_ST]  = ENTRY_W'(st_wake_idx);

  // Line reads leave from a register. The tracker gives the entry of the next cycle, and a
  // line written in this cycle is passed on, so the read matches the table as before.
  addr_t [1:0] in_rd_addr_r;

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < 2; p++) begin
      if (bi_alloc && (i_bi_entry == i_in_rd_entry[p])) in_rd_addr_r[p] <= i_bi_addr;
      else in_rd_addr_r[p] <= in_addr_r[i_in_rd_entry[p]];
    end
  end

  assign o_in_rd_addr = in_rd_addr_r;

  // outbound table
  dcb_conflict_table #(
      .DEPTH(DEPTH),
      .BLK_W(ENTRY_W)
  ) u_table_out (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_alloc_valid     (a_alloc),
      .i_alloc_idx       (i_a_entry),
      .i_live_valid      (1'b0),
      .i_live_idx        ('0),
      .i_retry_take      (a_retry_take),
      .i_retry_return    (1'b0),
      .i_retry_return_idx('0),
      .i_commit_sel      (a_commit_sel),
      .i_commit_wait     (a_commit_wait),
      .i_commit_blk_tbl  (a_commit_blk.tbl),
      .i_commit_blk_idx  (a_commit_blk.idx),
      .i_link            (out_link),
      .i_free            (i_out_free),
      .i_wake_valid      (wake_valid),
      .i_wake_idx        (wake_idx),
      .o_valid           (out_valid),
      .o_done            (out_done),
      .o_woken           (out_woken),
      .o_tail            (out_tail)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ack_valid_r <= '0;
    else ack_valid_r <= (ack_valid_r | ack_alloc) & ~ack_free;
  end

  always_ff @(posedge i_clk) begin
    if (a_alloc) out_addr_r[i_a_entry] <= i_a_addr;
    if (i_ack_alloc_valid) ack_addr_r[i_ack_alloc_entry] <= out_addr_r[i_ack_alloc_from];
  end

  // inbound table
  dcb_conflict_table #(
      .DEPTH(DEPTH),
      .BLK_W(ENTRY_W)
  ) u_table_in (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_alloc_valid     (bi_alloc),
      .i_alloc_idx       (i_bi_entry),
      .i_live_valid      (1'b0),
      .i_live_idx        ('0),
      .i_retry_take      (b_retry_in_take),
      .i_retry_return    (b_retry_return && (b_retry_return_tbl == TBL_IN)),
      .i_retry_return_idx(b_retry_return_idx),
      .i_commit_sel      (b_commit_in_sel),
      .i_commit_wait     (b_commit_wait),
      .i_commit_blk_tbl  (b_commit_blk.tbl),
      .i_commit_blk_idx  (b_commit_blk.idx),
      .i_link            (in_link),
      .i_free            (i_in_free),
      .i_wake_valid      (wake_valid),
      .i_wake_idx        (wake_idx),
      .o_valid           (in_valid),
      .o_done            (in_done),
      .o_woken           (in_woken),
      .o_tail            (in_tail)
  );

  always_ff @(posedge i_clk) begin
    if (bi_alloc) begin
      in_addr_r[i_bi_entry]  <= i_bi_addr;
      in_snoop_r[i_bi_entry] <= i_bi_snoop;
    end
  end

  // snoop-tracker table
  dcb_conflict_table #(
      .DEPTH(ST_DEPTH),
      .BLK_W(ENTRY_W)
  ) u_table_st (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_alloc_valid     (bf_alloc),
      .i_alloc_idx       (i_bf_entry),
      .i_live_valid      (i_st_alloc_valid),
      .i_live_idx        (i_st_alloc_entry),
      .i_retry_take      (b_retry_st_take),
      .i_retry_return    (b_retry_return && (b_retry_return_tbl == TBL_ST)),
      .i_retry_return_idx(ST_W'(b_retry_return_idx)),
      .i_commit_sel      (b_commit_st_sel),
      .i_commit_wait     (b_commit_wait),
      .i_commit_blk_tbl  (b_commit_blk.tbl),
      .i_commit_blk_idx  (b_commit_blk.idx),
      .i_link            (st_link),
      .i_free            (i_st_free),
      .i_wake_valid      (wake_valid),
      .i_wake_idx        (wake_idx),
      .o_valid           (st_valid),
      .o_done            (st_done),
      .o_woken           (st_woken),
      .o_tail            (st_tail)
  );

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
  end

  // waiting writebacks taken by far snoop data
  logic               take1_valid_r;
  entry_t             take1_entry_r;
  logic               take2_valid_r;
  addr_t              take2_addr_r;
  logic   [DEPTH-1:0] take2_hit;
  logic               take2_any;
  logic   [DEPTH-1:0] take2_hit_first;
  entry_t             take2_first;
  logic               take3_valid_r;
  entry_t             take3_idx_r;

  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      take2_hit[k] = out_valid[k] && i_out_write[k] && (out_addr_r[k] == take2_addr_r);
    end
  end

  dcb_pick_first #(
      .WIDTH(DEPTH)
  ) u_first_taken (
      .i_bits (take2_hit),
      .o_valid(take2_any),
      .o_first(take2_hit_first)
  );

  dcb_pick_encode #(
      .WIDTH(DEPTH)
  ) u_encode_taken (
      .i_one_hot(take2_hit_first),
      .o_idx    (take2_first)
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

  // the same line for WriteBacks still in the fabric request registers
  assign o_taken_valid    = take2_valid_r;
  assign o_taken_addr     = take2_addr_r;

  // assertions
  if ((TRACKER_DEPTH < 32) || (TRACKER_DEPTH > 256)) begin : g_depth_check
    $error("TRACKER_DEPTH out of range");
  end

  // full-line reference of the transactions that have crossed, for the checks only
  logic [    DEPTH-1:0] ref_out_line;
  logic [ACK_DEPTH-1:0] ref_ack_line;
  logic [ACK_DEPTH-1:0] ref_ack_snp;
  logic [    DEPTH-1:0] ref_req_line;
  logic [    DEPTH-1:0] ref_snp_line;
  logic [ ST_DEPTH-1:0] ref_st_line;
  logic                 out_line_busy;
  logic                 far_req_line_busy;
  logic                 far_snp_line_busy;

  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      ref_out_line[k] = out_done[k] && (out_addr_r[k] == o_a_res_addr)
                        && (entry_t'(k) != o_a_res_entry);
      ref_req_line[k] = in_done[k] && !in_snoop_r[k] && (in_addr_r[k] == o_b_res_addr)
                        && (entry_t'(k) != o_b_res_entry);
      ref_snp_line[k] = (in_done[k] && in_snoop_r[k] && (in_addr_r[k] == o_b_res_addr)
                         && (entry_t'(k) != o_b_res_entry))
                        || (out_valid[k] && i_out_arrived[k] && (out_addr_r[k] == o_b_res_addr));
    end
    for (int j = 0; j < ACK_DEPTH; j++) begin
      ref_ack_line[j] = ack_valid_r[j] && (ack_addr_r[j] == o_a_res_addr);
      ref_ack_snp[j]  = ack_valid_r[j] && (ack_addr_r[j] == o_b_res_addr);
    end
    for (int j = 0; j < ST_DEPTH; j++) begin
      ref_st_line[j] = st_done[j] && (st_addr_r[j] == o_b_res_addr);
    end
  end

  assign out_line_busy = (ref_out_line != '0) || (ref_ack_line != '0);
  assign far_req_line_busy = (ref_req_line != '0) || (ref_st_line != '0);
  assign far_snp_line_busy = (ref_snp_line != '0) || (ref_ack_snp != '0);

  // one transaction per line crosses the bridge in each direction: a local
  // request, far request or far snoop proceeds only when no other transaction
  // of its line has crossed in its direction
  property p_one_per_line_out;
    @(posedge i_clk) disable iff (!i_rst_n)
      !(o_a_res_valid && !i_a_hold && o_a_res_proceed && out_line_busy);
  endproperty

  property p_one_per_line_in;
    @(posedge i_clk) disable iff (!i_rst_n)
      !(o_b_res_valid && (o_b_res_outcome == OUTCOME_PROCEED)
        && (((o_b_res_kind == LOOK_FAR_REQ) && far_req_line_busy)
            || ((o_b_res_kind == LOOK_FAR_SNP) && far_snp_line_busy)));
  endproperty

  property p_st_alloc_new;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_st_alloc_valid |-> !st_valid[i_st_alloc_entry] && !(bf_alloc && (i_bf_entry == i_st_alloc_entry));
  endproperty

  property p_ack_from_live;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_ack_alloc_valid |-> out_done[i_ack_alloc_from] && !ack_valid_r[i_ack_alloc_entry];
  endproperty

  property p_ack_free_live;
    @(posedge i_clk) disable iff (!i_rst_n) i_ack_free_valid |-> ack_valid_r[i_ack_free_entry];
  endproperty

  property p_snp_data_entry;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_snp_data_valid |-> in_valid[i_snp_data_entry] && in_snoop_r[i_snp_data_entry];
  endproperty

  property p_snp_data_held;
    @(posedge i_clk) disable iff (!i_rst_n) take1_valid_r |-> in_valid[take1_entry_r];
  endproperty

  a_one_per_line_out :
  assert property (p_one_per_line_out);
  a_one_per_line_in :
  assert property (p_one_per_line_in);
  a_st_alloc_new :
  assert property (p_st_alloc_new);
  a_ack_from_live :
  assert property (p_ack_from_live);
  a_ack_free_live :
  assert property (p_ack_free_live);
  a_snp_data_entry :
  assert property (p_snp_data_entry);
  a_snp_data_held :
  assert property (p_snp_data_held);

endmodule
