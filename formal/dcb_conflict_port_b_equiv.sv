module dcb_conflict_port_b_equiv
  import dcb_pkg::*;
  import dcb_conflict_pkg::*;
#(
    localparam int unsigned DEPTH     = 32,
    localparam int unsigned LINE_W    = 6,
    localparam int unsigned ENTRY_W   = $clog2(DEPTH),
    localparam int unsigned ACK_DEPTH = COMPACK_DEPTH,
    localparam int unsigned ACK_W     = $clog2(ACK_DEPTH),
    localparam int unsigned ST_DEPTH  = SNOOP_TRACKER_DEPTH,
    localparam int unsigned ST_W      = $clog2(ST_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic               i_bi_valid,
    input logic [ENTRY_W-1:0] i_bi_entry,
    input logic               i_bi_snoop,
    input logic [ LINE_W-1:0] i_bi_addr,
    input logic               i_room_req,
    input logic               i_room_snp,

    input logic              i_bf_valid,
    input logic [  ST_W-1:0] i_bf_entry,
    input logic              i_bf_back_inv,
    input logic [LINE_W-1:0] i_bf_addr,
    input logic              i_room_st,

    input logic [    DEPTH-1:0]             i_out_valid,
    input logic [    DEPTH-1:0][LINE_W-1:0] i_out_addr,
    input logic [    DEPTH-1:0]             i_out_arrived,
    input logic [    DEPTH-1:0]             i_out_free,
    input logic                             i_a_alloc,
    input logic [  ENTRY_W-1:0]             i_a_entry,
    input logic [PARTIAL_W-1:0]             i_a_partial,

    input logic [ACK_DEPTH-1:0]             i_ack_valid,
    input logic [ACK_DEPTH-1:0][LINE_W-1:0] i_ack_addr,
    input logic [ACK_DEPTH-1:0]             i_ack_free,
    input logic                             i_ack_alloc_valid,
    input logic [    ACK_W-1:0]             i_ack_alloc_entry,
    input logic [  ENTRY_W-1:0]             i_ack_alloc_from,

    input logic [DEPTH-1:0]             i_in_valid,
    input logic [DEPTH-1:0]             i_in_snoop,
    input logic [DEPTH-1:0]             i_in_done,
    input logic [DEPTH-1:0]             i_in_tail,
    input logic [DEPTH-1:0]             i_in_woken,
    input logic [DEPTH-1:0][LINE_W-1:0] i_in_addr,
    input logic [DEPTH-1:0]             i_in_answered,
    input logic [DEPTH-1:0]             i_in_write,
    input logic [DEPTH-1:0]             i_in_free,

    input logic [ ST_DEPTH-1:0]             i_st_valid,
    input logic [ ST_DEPTH-1:0]             i_st_back_inv,
    input logic [ ST_DEPTH-1:0]             i_st_join,
    input logic [ ST_DEPTH-1:0]             i_st_done,
    input logic [ ST_DEPTH-1:0]             i_st_tail,
    input logic [ ST_DEPTH-1:0]             i_st_woken,
    input logic [ ST_DEPTH-1:0][LINE_W-1:0] i_st_addr,
    input logic [ ST_DEPTH-1:0]             i_st_free,
    input logic                             i_st_alloc_valid,
    input logic [     ST_W-1:0]             i_st_alloc_entry,
    input logic [PARTIAL_W-1:0]             i_st_alloc_partial
);

  // the outputs of one copy
  typedef struct packed {
    logic                bi_ready;
    logic                bf_ready;
    logic                res_valid;
    logic [1:0]          res_kind;
    logic [ENTRY_W-1:0]  res_entry;
    logic [1:0]          res_outcome;
    logic [ST_W-1:0]     res_join;
    logic                res_keep;
    logic [LINE_W-1:0]   res_addr;
    logic                bi_alloc;
    logic                bf_alloc;
    logic [DEPTH-1:0]    retry_in_take;
    logic [ST_DEPTH-1:0] retry_st_take;
    logic                retry_return;
    logic [1:0]          retry_return_tbl;
    logic [ENTRY_W-1:0]  retry_return_idx;
    logic                mark;
    logic [1:0]          mark_tbl;
    logic [ENTRY_W-1:0]  mark_idx;
    logic [DEPTH-1:0]    commit_in_sel;
    logic [ST_DEPTH-1:0] commit_st_sel;
    logic                commit_wait;
    logic [1:0]          commit_blk_tbl;
    logic [ENTRY_W-1:0]  commit_blk_idx;
    logic [DEPTH-1:0]    in_link;
    logic [ST_DEPTH-1:0] st_link;
  } side_t;

  side_t gold;
  side_t gate;

  dcb_conflict_port_b_gold u_gold (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_bi_valid        (i_bi_valid),
      .o_bi_ready        (gold.bi_ready),
      .i_bi_entry        (i_bi_entry),
      .i_bi_snoop        (i_bi_snoop),
      .i_bi_addr         (i_bi_addr),
      .i_room_req        (i_room_req),
      .i_room_snp        (i_room_snp),
      .i_bf_valid        (i_bf_valid),
      .o_bf_ready        (gold.bf_ready),
      .i_bf_entry        (i_bf_entry),
      .i_bf_back_inv     (i_bf_back_inv),
      .i_bf_addr         (i_bf_addr),
      .i_room_st         (i_room_st),
      .o_res_valid       (gold.res_valid),
      .o_res_kind        (gold.res_kind),
      .o_res_entry       (gold.res_entry),
      .o_res_outcome     (gold.res_outcome),
      .o_res_join        (gold.res_join),
      .o_res_keep        (gold.res_keep),
      .o_res_addr        (gold.res_addr),
      .i_out_valid       (i_out_valid),
      .i_out_addr        (i_out_addr),
      .i_out_arrived     (i_out_arrived),
      .i_out_free        (i_out_free),
      .i_a_alloc         (i_a_alloc),
      .i_a_entry         (i_a_entry),
      .i_a_partial       (i_a_partial),
      .i_ack_valid       (i_ack_valid),
      .i_ack_addr        (i_ack_addr),
      .i_ack_free        (i_ack_free),
      .i_ack_alloc_valid (i_ack_alloc_valid),
      .i_ack_alloc_entry (i_ack_alloc_entry),
      .i_ack_alloc_from  (i_ack_alloc_from),
      .i_in_valid        (i_in_valid),
      .i_in_snoop        (i_in_snoop),
      .i_in_done         (i_in_done),
      .i_in_tail         (i_in_tail),
      .i_in_woken        (i_in_woken),
      .i_in_addr         (i_in_addr),
      .i_in_answered     (i_in_answered),
      .i_in_write        (i_in_write),
      .i_in_free         (i_in_free),
      .i_st_valid        (i_st_valid),
      .i_st_back_inv     (i_st_back_inv),
      .i_st_join         (i_st_join),
      .i_st_done         (i_st_done),
      .i_st_tail         (i_st_tail),
      .i_st_woken        (i_st_woken),
      .i_st_addr         (i_st_addr),
      .i_st_free         (i_st_free),
      .i_st_alloc_valid  (i_st_alloc_valid),
      .i_st_alloc_entry  (i_st_alloc_entry),
      .i_st_alloc_partial(i_st_alloc_partial),
      .o_bi_alloc        (gold.bi_alloc),
      .o_bf_alloc        (gold.bf_alloc),
      .o_retry_in_take   (gold.retry_in_take),
      .o_retry_st_take   (gold.retry_st_take),
      .o_retry_return    (gold.retry_return),
      .o_retry_return_tbl(gold.retry_return_tbl),
      .o_retry_return_idx(gold.retry_return_idx),
      .o_mark            (gold.mark),
      .o_mark_tbl        (gold.mark_tbl),
      .o_mark_idx        (gold.mark_idx),
      .o_commit_in_sel   (gold.commit_in_sel),
      .o_commit_st_sel   (gold.commit_st_sel),
      .o_commit_wait     (gold.commit_wait),
      .o_commit_blk_tbl  (gold.commit_blk_tbl),
      .o_commit_blk_idx  (gold.commit_blk_idx),
      .o_in_link         (gold.in_link),
      .o_st_link         (gold.st_link)
  );

  dcb_conflict_port_b_gate u_gate (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_bi_valid        (i_bi_valid),
      .o_bi_ready        (gate.bi_ready),
      .i_bi_entry        (i_bi_entry),
      .i_bi_snoop        (i_bi_snoop),
      .i_bi_addr         (i_bi_addr),
      .i_room_req        (i_room_req),
      .i_room_snp        (i_room_snp),
      .i_bf_valid        (i_bf_valid),
      .o_bf_ready        (gate.bf_ready),
      .i_bf_entry        (i_bf_entry),
      .i_bf_back_inv     (i_bf_back_inv),
      .i_bf_addr         (i_bf_addr),
      .i_room_st         (i_room_st),
      .o_res_valid       (gate.res_valid),
      .o_res_kind        (gate.res_kind),
      .o_res_entry       (gate.res_entry),
      .o_res_outcome     (gate.res_outcome),
      .o_res_join        (gate.res_join),
      .o_res_keep        (gate.res_keep),
      .o_res_addr        (gate.res_addr),
      .i_out_valid       (i_out_valid),
      .i_out_addr        (i_out_addr),
      .i_out_arrived     (i_out_arrived),
      .i_out_free        (i_out_free),
      .i_a_alloc         (i_a_alloc),
      .i_a_entry         (i_a_entry),
      .i_a_partial       (i_a_partial),
      .i_ack_valid       (i_ack_valid),
      .i_ack_addr        (i_ack_addr),
      .i_ack_free        (i_ack_free),
      .i_ack_alloc_valid (i_ack_alloc_valid),
      .i_ack_alloc_entry (i_ack_alloc_entry),
      .i_ack_alloc_from  (i_ack_alloc_from),
      .i_in_valid        (i_in_valid),
      .i_in_snoop        (i_in_snoop),
      .i_in_done         (i_in_done),
      .i_in_tail         (i_in_tail),
      .i_in_woken        (i_in_woken),
      .i_in_addr         (i_in_addr),
      .i_in_answered     (i_in_answered),
      .i_in_write        (i_in_write),
      .i_in_free         (i_in_free),
      .i_st_valid        (i_st_valid),
      .i_st_back_inv     (i_st_back_inv),
      .i_st_join         (i_st_join),
      .i_st_done         (i_st_done),
      .i_st_tail         (i_st_tail),
      .i_st_woken        (i_st_woken),
      .i_st_addr         (i_st_addr),
      .i_st_free         (i_st_free),
      .i_st_alloc_valid  (i_st_alloc_valid),
      .i_st_alloc_entry  (i_st_alloc_entry),
      .i_st_alloc_partial(i_st_alloc_partial),
      .o_bi_alloc        (gate.bi_alloc),
      .o_bf_alloc        (gate.bf_alloc),
      .o_retry_in_take   (gate.retry_in_take),
      .o_retry_st_take   (gate.retry_st_take),
      .o_retry_return    (gate.retry_return),
      .o_retry_return_tbl(gate.retry_return_tbl),
      .o_retry_return_idx(gate.retry_return_idx),
      .o_mark            (gate.mark),
      .o_mark_tbl        (gate.mark_tbl),
      .o_mark_idx        (gate.mark_idx),
      .o_commit_in_sel   (gate.commit_in_sel),
      .o_commit_st_sel   (gate.commit_st_sel),
      .o_commit_wait     (gate.commit_wait),
      .o_commit_blk_tbl  (gate.commit_blk_tbl),
      .o_commit_blk_idx  (gate.commit_blk_idx),
      .o_in_link         (gate.in_link),
      .o_st_link         (gate.st_link)
  );

  logic checking_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) checking_r <= 1'b1;
  end

  // context of the outbound tracker
  logic               alloc_last_r = 1'b0;
  logic [ENTRY_W-1:0] alloc_entry_r;

  always_ff @(posedge i_clk) begin
    alloc_last_r  <= i_a_alloc;
    alloc_entry_r <= i_a_entry;
  end

  // The outbound tracker offers its lookup in the cycle it allocates the entry
  // (alloc_fire), and the same allocation clears the entry's arrived mark, so the
  // mark is low in the next cycle. Port A allocates only an entry that is not
  // valid, and a CompAck move names an entry that has done its lookup, so the
  // two never name the same entry.
  logic context_ok;

  assign context_ok = !(alloc_last_r && i_out_arrived[alloc_entry_r])
      && !(i_a_alloc && i_out_valid[i_a_entry])
      && !(i_ack_alloc_valid && !i_out_valid[i_ack_alloc_from]);

  // The data registers behind a valid bit have no reset and start apart in the
  // two copies, so each output is compared only where the conflict unit reads it.
  logic same;

  always_comb begin
    same = (gold.bi_ready == gate.bi_ready) && (gold.bf_ready == gate.bf_ready)
        && (gold.res_valid == gate.res_valid) && (gold.bi_alloc == gate.bi_alloc)
        && (gold.bf_alloc == gate.bf_alloc) && (gold.retry_in_take == gate.retry_in_take)
        && (gold.retry_st_take == gate.retry_st_take)
        && (gold.retry_return == gate.retry_return) && (gold.mark == gate.mark)
        && (gold.commit_in_sel == gate.commit_in_sel)
        && (gold.commit_st_sel == gate.commit_st_sel) && (gold.in_link == gate.in_link)
        && (gold.st_link == gate.st_link);
    if (gold.res_valid) begin
      same = same && (gold.res_kind == gate.res_kind) && (gold.res_entry == gate.res_entry)
          && (gold.res_outcome == gate.res_outcome) && (gold.res_join == gate.res_join)
          && (gold.res_keep == gate.res_keep) && (gold.res_addr == gate.res_addr);
    end
    if (gold.retry_return) begin
      same = same && (gold.retry_return_tbl == gate.retry_return_tbl)
          && (gold.retry_return_idx == gate.retry_return_idx);
    end
    if ((gold.commit_in_sel != '0) || (gold.commit_st_sel != '0)) begin
      same = same && (gold.commit_wait == gate.commit_wait);
    end
    if (gold.mark) begin
      same = same && (gold.mark_tbl == gate.mark_tbl) && (gold.mark_idx == gate.mark_idx);
    end
    if (((gold.commit_in_sel != '0) || (gold.commit_st_sel != '0)) && gold.commit_wait) begin
      same = same && (gold.commit_blk_tbl == gate.commit_blk_tbl)
          && (gold.commit_blk_idx == gate.commit_blk_idx);
    end
  end

  always_comb assume (context_ok);

  always_ff @(posedge i_clk) begin
    if (checking_r && i_rst_n) begin
      a_same : assert (same);
      c_far_snoop_blocked :
      cover (gold.res_valid && (look_kind_e'(gold.res_kind) == LOOK_FAR_SNP)
             && (table_e'(gold.mark_tbl) == TBL_OUT) && gold.mark);
    end
  end

endmodule
