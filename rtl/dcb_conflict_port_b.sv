module dcb_conflict_port_b
  import dcb_pkg::*;
  import dcb_conflict_pkg::*;
#(
    parameter  int unsigned DEPTH     = TRACKER_DEPTH_DEFAULT,
    parameter  int unsigned LINE_W    = LINE_MAX_W,
    localparam int unsigned ENTRY_W   = $clog2(DEPTH),
    localparam int unsigned ACK_DEPTH = COMPACK_DEPTH,
    localparam int unsigned ACK_W     = $clog2(ACK_DEPTH),
    localparam int unsigned ST_DEPTH  = SNOOP_TRACKER_DEPTH,
    localparam int unsigned ST_W      = $clog2(ST_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // inbound tracker: far requests and far snoops
    input  logic               i_bi_valid,
    output logic               o_bi_ready,
    input  logic [ENTRY_W-1:0] i_bi_entry,
    input  logic               i_bi_snoop,
    input  logic [ LINE_W-1:0] i_bi_addr,
    input  logic               i_room_req,
    input  logic               i_room_snp,

    // filter: local-home snoops and back-invalidations
    input  logic              i_bf_valid,
    output logic              o_bf_ready,
    input  logic [  ST_W-1:0] i_bf_entry,
    input  logic              i_bf_back_inv,
    input  logic [LINE_W-1:0] i_bf_addr,
    input  logic              i_room_st,

    // results
    output logic                     o_res_valid,
    output look_kind_e               o_res_kind,
    output logic       [ENTRY_W-1:0] o_res_entry,
    output outcome_e                 o_res_outcome,
    output logic       [   ST_W-1:0] o_res_join,
    output logic                     o_res_keep,
    output logic       [ LINE_W-1:0] o_res_addr,

    // outbound table, with the port A allocation of this cycle
    input logic [    DEPTH-1:0]             i_out_valid,
    input logic [    DEPTH-1:0][LINE_W-1:0] i_out_addr,
    input logic [    DEPTH-1:0]             i_out_arrived,
    input logic [    DEPTH-1:0]             i_out_free,
    input logic                             i_a_alloc,
    input logic [  ENTRY_W-1:0]             i_a_entry,
    input logic [PARTIAL_W-1:0]             i_a_partial,

    // CompAck table
    input logic [ACK_DEPTH-1:0]             i_ack_valid,
    input logic [ACK_DEPTH-1:0][LINE_W-1:0] i_ack_addr,
    input logic [ACK_DEPTH-1:0]             i_ack_free,
    input logic                             i_ack_alloc_valid,
    input logic [    ACK_W-1:0]             i_ack_alloc_entry,
    input logic [  ENTRY_W-1:0]             i_ack_alloc_from,

    // inbound table
    input logic [DEPTH-1:0]             i_in_valid,
    input logic [DEPTH-1:0]             i_in_snoop,
    input logic [DEPTH-1:0]             i_in_done,
    input logic [DEPTH-1:0]             i_in_tail,
    input logic [DEPTH-1:0]             i_in_woken,
    input logic [DEPTH-1:0][LINE_W-1:0] i_in_addr,
    input logic [DEPTH-1:0]             i_in_answered,
    input logic [DEPTH-1:0]             i_in_write,
    input logic [DEPTH-1:0]             i_in_free,

    // snoop-tracker table, with the entries live without a lookup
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
    input logic [PARTIAL_W-1:0]             i_st_alloc_partial,

    // table updates
    output logic                  o_bi_alloc,
    output logic                  o_bf_alloc,
    output logic   [   DEPTH-1:0] o_retry_in_take,
    output logic   [ST_DEPTH-1:0] o_retry_st_take,
    output logic                  o_retry_return,
    output table_e                o_retry_return_tbl,
    output logic   [ ENTRY_W-1:0] o_retry_return_idx,

    // blocker marks, in the cycle of the result
    output logic                 o_mark,
    output table_e               o_mark_tbl,
    output logic   [ENTRY_W-1:0] o_mark_idx,

    // results and successor links, one cycle after the result
    output logic   [   DEPTH-1:0] o_commit_in_sel,
    output logic   [ST_DEPTH-1:0] o_commit_st_sel,
    output logic                  o_commit_wait,
    output table_e                o_commit_blk_tbl,
    output logic   [ ENTRY_W-1:0] o_commit_blk_idx,
    output logic   [   DEPTH-1:0] o_in_link,
    output logic   [ST_DEPTH-1:0] o_st_link
);

  typedef logic [LINE_W-1:0] addr_t;
  typedef logic [ENTRY_W-1:0] entry_t;

  // entry bit of an inbound or snoop-tracker vector
  function automatic logic entry_bit(input table_e tbl, input entry_t idx,
                                     input logic [DEPTH-1:0] in_bits,
                                     input logic [ST_DEPTH-1:0] st_bits);
    return (tbl == TBL_ST) ? st_bits[ST_W'(idx)] : in_bits[idx];
  endfunction

  // retry: woken snoop-tracker entries, then inbound entries, each with room
  logic       [ST_DEPTH-1:0] woken_st_ready;
  logic       [   DEPTH-1:0] woken_in_ready;
  logic                      woken_st_any;
  logic       [ST_DEPTH-1:0] woken_st_first;
  logic       [    ST_W-1:0] woken_st_idx;
  logic                      woken_in_any;
  logic       [   DEPTH-1:0] woken_in_first;
  entry_t                    woken_in_idx;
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
  logic                      rb2_valid_nxt;
  look_kind_e                rb1_kind;
  addr_t                     rb1_addr;
  logic                      spare_valid_r;

  always_comb begin
    for (int j = 0; j < ST_DEPTH; j++) woken_st_ready[j] = i_st_woken[j] && i_room_st;
    for (int i = 0; i < DEPTH; i++) begin
      woken_in_ready[i] = i_in_woken[i] && (i_in_snoop[i] ? i_room_snp : i_room_req);
    end
  end

  dcb_pick_first #(
      .WIDTH(ST_DEPTH)
  ) u_first_woken_st (
      .i_bits (woken_st_ready),
      .o_valid(woken_st_any),
      .o_first(woken_st_first)
  );

  dcb_pick_encode #(
      .WIDTH(ST_DEPTH)
  ) u_encode_woken_st (
      .i_one_hot(woken_st_first),
      .o_idx    (woken_st_idx)
  );

  dcb_pick_first #(
      .WIDTH(DEPTH)
  ) u_first_woken_in (
      .i_bits (woken_in_ready),
      .o_valid(woken_in_any),
      .o_first(woken_in_first)
  );

  dcb_pick_encode #(
      .WIDTH(DEPTH)
  ) u_encode_woken_in (
      .i_one_hot(woken_in_first),
      .o_idx    (woken_in_idx)
  );

  // Only snoop-tracker entries can end while they wait, and their frees come
  // from a register.
  assign rb1_gone = (rb1_tbl_r == TBL_ST) && i_st_free[ST_W'(rb1_idx_r)];
  assign rb2_gone = ((rb2_tbl_r == TBL_ST) && i_st_free[ST_W'(rb2_idx_r)]) || !entry_bit(
      rb2_tbl_r, rb2_idx_r, i_in_valid, i_st_valid
  );

  always_comb begin
    case (rb2_kind_r)
      LOOK_FAR_REQ: rb2_room = i_room_req;
      LOOK_FAR_SNP: rb2_room = i_room_snp;
      default:      rb2_room = i_room_st;
    endcase
  end

  // A retry that lost its room goes back among the woken entries, and one
  // behind the spare register keeps its place.
  assign rb2_go = rb2_valid_r && rb2_room && !rb2_gone && !spare_valid_r;
  assign rb2_return = rb2_valid_r && !rb2_room && !rb2_gone;
  assign rb2_load = !rb2_valid_r || rb2_go || rb2_return || rb2_gone;
  assign rb1_load = !rb1_valid_r || rb2_load;
  assign rb2_valid_nxt = rb2_load ? (rb1_valid_r && !rb1_gone) : rb2_valid_r;

  always_comb begin
    if (rb1_tbl_r == TBL_ST) begin
      rb1_kind = i_st_back_inv[ST_W'(rb1_idx_r)] ? LOOK_BACK_INV : LOOK_HOME_SNP;
      rb1_addr = i_st_addr[ST_W'(rb1_idx_r)];
    end else begin
      rb1_kind = i_in_snoop[rb1_idx_r] ? LOOK_FAR_SNP : LOOK_FAR_REQ;
      rb1_addr = i_in_addr[rb1_idx_r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rb1_valid_r <= 1'b0;
      rb2_valid_r <= 1'b0;
    end else begin
      if (rb1_load) rb1_valid_r <= woken_st_any || woken_in_any;
      else if (rb1_gone) rb1_valid_r <= 1'b0;
      rb2_valid_r <= rb2_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rb1_load) begin
      rb1_tbl_r <= woken_st_any ? TBL_ST : TBL_IN;
      rb1_idx_r <= woken_st_any ? ENTRY_W'(woken_st_idx) : woken_in_idx;
    end
    if (rb2_load) begin
      rb2_tbl_r  <= rb1_tbl_r;
      rb2_idx_r  <= rb1_idx_r;
      rb2_kind_r <= rb1_kind;
      rb2_addr_r <= rb1_addr;
    end
  end

  assign o_retry_st_take    = rb1_load ? woken_st_first : '0;
  assign o_retry_in_take    = (rb1_load && !woken_st_any) ? woken_in_first : '0;
  assign o_retry_return     = rb2_return;
  assign o_retry_return_tbl = rb2_tbl_r;
  assign o_retry_return_idx = rb2_idx_r;

  // new lookups: both sources can be taken in one cycle, and the second waits
  // in the spare register
  logic       ready_r;
  logic       filter_turn_r;
  logic       bf_take;
  logic       bi_take;
  logic       bf_first;
  logic       spare_valid_nxt;
  look_kind_e spare_kind_r;
  table_e     spare_tbl_r;
  entry_t     spare_entry_r;
  addr_t      spare_addr_r;
  look_kind_e bf_kind;
  look_kind_e bi_kind;

  assign o_bi_ready = ready_r;
  assign o_bf_ready = ready_r;
  assign bf_take    = i_bf_valid && ready_r;
  assign bi_take    = i_bi_valid && ready_r;
  assign o_bf_alloc = bf_take;
  assign o_bi_alloc = bi_take;
  assign bf_kind    = i_bf_back_inv ? LOOK_BACK_INV : LOOK_HOME_SNP;
  assign bi_kind    = i_bi_snoop ? LOOK_FAR_SNP : LOOK_FAR_REQ;

  // back-invalidations first, then home snoops and far lookups in turn
  assign bf_first   = bf_take && (!bi_take || i_bf_back_inv || filter_turn_r);
  assign spare_valid_nxt = bf_take && bi_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r       <= 1'b0;
      spare_valid_r <= 1'b0;
      filter_turn_r <= 1'b0;
    end else begin
      ready_r       <= !spare_valid_nxt && !rb2_valid_nxt;
      spare_valid_r <= spare_valid_nxt;
      if (bi_take && !bf_take) filter_turn_r <= 1'b1;
      else if (bf_take && !bi_take && !i_bf_back_inv) filter_turn_r <= 1'b0;
      else if (bf_take && bi_take) filter_turn_r <= !bf_first;
    end
  end

  always_ff @(posedge i_clk) begin
    if (spare_valid_nxt) begin
      if (bf_first) begin
        spare_kind_r  <= bi_kind;
        spare_tbl_r   <= TBL_IN;
        spare_entry_r <= i_bi_entry;
        spare_addr_r  <= i_bi_addr;
      end else begin
        spare_kind_r  <= bf_kind;
        spare_tbl_r   <= TBL_ST;
        spare_entry_r <= ENTRY_W'(i_bf_entry);
        spare_addr_r  <= i_bf_addr;
      end
    end
  end

  // stage 1 order: spare, retry, new lookups
  logic       s1_valid;
  logic       s1_retry;
  look_kind_e s1_kind;
  table_e     s1_tbl;
  entry_t     s1_entry;
  addr_t      s1_addr;

  always_comb begin
    s1_valid = 1'b1;
    s1_retry = 1'b0;
    if (spare_valid_r) begin
      s1_kind  = spare_kind_r;
      s1_tbl   = spare_tbl_r;
      s1_entry = spare_entry_r;
      s1_addr  = spare_addr_r;
    end else if (rb2_valid_r) begin
      s1_valid = rb2_go;
      s1_retry = 1'b1;
      s1_kind  = rb2_kind_r;
      s1_tbl   = rb2_tbl_r;
      s1_entry = rb2_idx_r;
      s1_addr  = rb2_addr_r;
    end else if (bf_first) begin
      s1_kind  = bf_kind;
      s1_tbl   = TBL_ST;
      s1_entry = ENTRY_W'(i_bf_entry);
      s1_addr  = i_bf_addr;
    end else begin
      s1_valid = bi_take;
      s1_kind  = bi_kind;
      s1_tbl   = TBL_IN;
      s1_entry = i_bi_entry;
      s1_addr  = i_bi_addr;
    end
  end

  // candidates include the allocations of this cycle on port A, on the other half
  // of port B and without lookup
  logic [    DEPTH-1:0] s1_out;
  logic [ACK_DEPTH-1:0] s1_ack;
  logic [    DEPTH-1:0] s1_in;
  logic [ ST_DEPTH-1:0] s1_st;

  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      s1_out[k] = i_out_valid[k] && (i_out_addr[k][PARTIAL_W-1:0] == s1_addr[PARTIAL_W-1:0]);
    end
    if (i_a_alloc && (i_a_partial == s1_addr[PARTIAL_W-1:0])) s1_out[i_a_entry] = 1'b1;
    for (int j = 0; j < ACK_DEPTH; j++) begin
      s1_ack[j] = i_ack_valid[j] && (i_ack_addr[j][PARTIAL_W-1:0] == s1_addr[PARTIAL_W-1:0]);
    end
    if (i_ack_alloc_valid) s1_ack[i_ack_alloc_entry] = s1_out[i_ack_alloc_from];
    for (int i = 0; i < DEPTH; i++) begin
      s1_in[i] = i_in_valid[i] && (i_in_addr[i][PARTIAL_W-1:0] == s1_addr[PARTIAL_W-1:0])
                 && !((s1_tbl == TBL_IN) && (entry_t'(i) == s1_entry));
    end
    if (bi_take && (s1_tbl == TBL_ST) && (i_bi_addr[PARTIAL_W-1:0] == s1_addr[PARTIAL_W-1:0])) begin
      s1_in[i_bi_entry] = 1'b1;
    end
    for (int j = 0; j < ST_DEPTH; j++) begin
      s1_st[j] = i_st_valid[j] && (i_st_addr[j][PARTIAL_W-1:0] == s1_addr[PARTIAL_W-1:0])
                 && !((s1_tbl == TBL_ST) && (entry_t'(j) == s1_entry));
    end
    if (i_st_alloc_valid && (i_st_alloc_partial == s1_addr[PARTIAL_W-1:0])) begin
      s1_st[i_st_alloc_entry] = 1'b1;
    end
  end

  // stage 2 registers
  logic                            s2_valid_r;
  logic                            s2_retry_r;
  look_kind_e                      s2_kind_r;
  table_e                          s2_tbl_r;
  entry_t                          s2_entry_r;
  addr_t                           s2_addr_r;
  logic       [LINE_W-1:PARTIAL_W] s2_addr_n_r;
  logic       [         DEPTH-1:0] s2_out_r;
  logic       [     ACK_DEPTH-1:0] s2_ack_r;
  logic       [         DEPTH-1:0] s2_in_r;
  logic       [      ST_DEPTH-1:0] s2_st_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_out_r   <= '0;
      s2_ack_r   <= '0;
      s2_in_r    <= '0;
      s2_st_r    <= '0;
    end else begin
      s2_valid_r <= s1_valid;
      s2_out_r   <= s1_out & ~i_out_free;
      s2_ack_r   <= s1_ack & ~i_ack_free;
      s2_in_r    <= s1_in & ~i_in_free;
      s2_st_r    <= s1_st & ~i_st_free;
    end
  end

  // The line is also kept inverted for the remote-homed compares, so that
  // synthesis does not merge the two copies and each drives half the compares.
  always_ff @(posedge i_clk) begin
    if (s1_valid) begin
      s2_retry_r  <= s1_retry;
      s2_kind_r   <= s1_kind;
      s2_tbl_r    <= s1_tbl;
      s2_entry_r  <= s1_entry;
      s2_addr_r   <= s1_addr;
      s2_addr_n_r <= ~s1_addr[LINE_W-1:PARTIAL_W];
    end
  end

  // stage 2: qualify by the lookup kind and the entry state
  logic [    DEPTH-1:0] q_out;
  logic [ACK_DEPTH-1:0] q_ack;
  logic [    DEPTH-1:0] q_in;
  logic [ ST_DEPTH-1:0] q_st;
  logic [ ST_DEPTH-1:0] q_join;
  logic [    DEPTH-1:0] q_in_tail;
  logic [ ST_DEPTH-1:0] q_st_tail;

  always_comb begin
    q_out     = '0;
    q_ack     = '0;
    q_in      = '0;
    q_st      = '0;
    q_join    = '0;
    q_in_tail = '0;
    q_st_tail = '0;
    case (s2_kind_r)
      LOOK_FAR_REQ: begin
        q_in      = i_in_valid & ~i_in_snoop & i_in_done;
        q_st      = i_st_valid & i_st_done;
        q_in_tail = i_in_tail & ~i_in_snoop;
      end
      LOOK_FAR_SNP: begin
        q_out     = i_out_valid & i_out_arrived;
        q_ack     = i_ack_valid;
        q_in      = i_in_valid & i_in_snoop & i_in_done;
        q_in_tail = i_in_tail & i_in_snoop;
      end
      LOOK_HOME_SNP: begin
        q_in      = i_in_valid & ~i_in_snoop & i_in_answered;
        q_st      = i_st_valid & ~i_st_join & i_st_done;
        // an entry freed a cycle ago may already hold another line in the snoop tracker
        q_join    = i_st_valid & i_st_join & i_st_done & ~i_st_free;
        q_st_tail = i_st_tail & ~i_st_back_inv & ~i_st_join;
      end
      // A WriteBack still at its own lookup will find the back-invalidation and wait for it,
      // so only one that has passed its lookup can hold a back-invalidation.
      default: q_in = i_in_valid & ~i_in_snoop & i_in_write & i_in_done;
    endcase
    // a repeated lookup takes no notice of the entries queued behind it
    if (s2_retry_r) begin
      q_in_tail = '0;
      q_st_tail = '0;
    end
  end

  logic [    DEPTH-1:0] out_hit;
  logic [ACK_DEPTH-1:0] ack_hit;
  logic [    DEPTH-1:0] in_line;
  logic [ ST_DEPTH-1:0] st_line;
  logic [    DEPTH-1:0] in_hit;
  logic [ ST_DEPTH-1:0] st_hit;
  logic [ ST_DEPTH-1:0] join_hit;
  logic [    DEPTH-1:0] in_tail_hit;
  logic [ ST_DEPTH-1:0] st_tail_hit;
  logic [    DEPTH-1:0] keep_hit;

  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      out_hit[k] = s2_out_r[k] && q_out[k] && (i_out_addr[k][LINE_W-1:PARTIAL_W] == ~s2_addr_n_r);
      in_line[k] = s2_in_r[k]
                   && (i_in_addr[k][LINE_W-1:PARTIAL_W] == s2_addr_r[LINE_W-1:PARTIAL_W]);
    end
    for (int j = 0; j < ACK_DEPTH; j++) begin
      ack_hit[j] = s2_ack_r[j] && q_ack[j] && (i_ack_addr[j][LINE_W-1:PARTIAL_W] == ~s2_addr_n_r);
    end
    for (int j = 0; j < ST_DEPTH; j++) begin
      st_line[j] = s2_st_r[j]
                   && (i_st_addr[j][LINE_W-1:PARTIAL_W] == s2_addr_r[LINE_W-1:PARTIAL_W]);
    end
    in_hit      = in_line & q_in;
    in_tail_hit = in_line & q_in_tail;
    keep_hit    = in_line & i_in_valid & ~i_in_snoop & ~i_in_write & ~i_in_answered;
    st_hit      = st_line & q_st;
    st_tail_hit = st_line & q_st_tail;
    join_hit    = st_line & q_join;
  end

  logic                   out_any;
  logic   [    DEPTH-1:0] out_hit_first;
  entry_t                 out_first;
  logic                   ack_any;
  logic   [ACK_DEPTH-1:0] ack_hit_first;
  logic   [    ACK_W-1:0] ack_first;
  logic                   in_any;
  logic   [    DEPTH-1:0] in_hit_first;
  entry_t                 in_first;
  logic                   st_any;
  logic   [ ST_DEPTH-1:0] st_hit_first;
  logic   [     ST_W-1:0] st_first;
  logic                   joined_any;
  logic   [ ST_DEPTH-1:0] join_hit_first;
  logic   [     ST_W-1:0] joined_first;
  logic                   in_tail_any;
  logic   [    DEPTH-1:0] in_tail_hit_first;
  entry_t                 in_tail_first;
  logic                   st_tail_any;
  logic   [ ST_DEPTH-1:0] st_tail_hit_first;
  logic   [     ST_W-1:0] st_tail_first;

  dcb_pick_first #(
      .WIDTH(DEPTH)
  ) u_first_out (
      .i_bits (out_hit),
      .o_valid(out_any),
      .o_first(out_hit_first)
  );

  dcb_pick_encode #(
      .WIDTH(DEPTH)
  ) u_encode_out (
      .i_one_hot(out_hit_first),
      .o_idx    (out_first)
  );

  dcb_pick_first #(
      .WIDTH(ACK_DEPTH)
  ) u_first_ack (
      .i_bits (ack_hit),
      .o_valid(ack_any),
      .o_first(ack_hit_first)
  );

  dcb_pick_encode #(
      .WIDTH(ACK_DEPTH)
  ) u_encode_ack (
      .i_one_hot(ack_hit_first),
      .o_idx    (ack_first)
  );

  dcb_pick_first #(
      .WIDTH(DEPTH)
  ) u_first_in (
      .i_bits (in_hit),
      .o_valid(in_any),
      .o_first(in_hit_first)
  );

  dcb_pick_encode #(
      .WIDTH(DEPTH)
  ) u_encode_in (
      .i_one_hot(in_hit_first),
      .o_idx    (in_first)
  );

  dcb_pick_first #(
      .WIDTH(ST_DEPTH)
  ) u_first_st (
      .i_bits (st_hit),
      .o_valid(st_any),
      .o_first(st_hit_first)
  );

  dcb_pick_encode #(
      .WIDTH(ST_DEPTH)
  ) u_encode_st (
      .i_one_hot(st_hit_first),
      .o_idx    (st_first)
  );

  dcb_pick_first #(
      .WIDTH(ST_DEPTH)
  ) u_first_join (
      .i_bits (join_hit),
      .o_valid(joined_any),
      .o_first(join_hit_first)
  );

  dcb_pick_encode #(
      .WIDTH(ST_DEPTH)
  ) u_encode_join (
      .i_one_hot(join_hit_first),
      .o_idx    (joined_first)
  );

  dcb_pick_first #(
      .WIDTH(DEPTH)
  ) u_first_in_tail (
      .i_bits (in_tail_hit),
      .o_valid(in_tail_any),
      .o_first(in_tail_hit_first)
  );

  dcb_pick_encode #(
      .WIDTH(DEPTH)
  ) u_encode_in_tail (
      .i_one_hot(in_tail_hit_first),
      .o_idx    (in_tail_first)
  );

  dcb_pick_first #(
      .WIDTH(ST_DEPTH)
  ) u_first_st_tail (
      .i_bits (st_tail_hit),
      .o_valid(st_tail_any),
      .o_first(st_tail_hit_first)
  );

  dcb_pick_encode #(
      .WIDTH(ST_DEPTH)
  ) u_encode_st_tail (
      .i_one_hot(st_tail_hit_first),
      .o_idx    (st_tail_first)
  );

  logic     commit;
  logic     queued;
  logic     blocked;
  outcome_e outcome;

  assign commit = s2_valid_r && entry_bit(
      s2_tbl_r, s2_entry_r, i_in_valid, i_st_valid
  ) && !((s2_tbl_r == TBL_ST) && i_st_free[ST_W'(s2_entry_r)]);
  assign queued = in_tail_any || st_tail_any;

  // one reduction over every kind of hit, to shorten the result path
  assign blocked = (out_hit != '0) || (ack_hit != '0) || ((in_line & (q_in | q_in_tail)) != '0)
      || ((st_line & (q_st | q_st_tail)) != '0);

  always_comb begin
    if (joined_any) outcome = OUTCOME_JOIN;
    else if (blocked) outcome = OUTCOME_WAIT;
    else outcome = OUTCOME_PROCEED;
  end

  // a new lookup queues behind the last waiter of its line, else waits for a blocker
  table_e wait_tbl;
  entry_t wait_idx;

  always_comb begin
    if (in_tail_any) begin
      wait_tbl = TBL_IN;
      wait_idx = in_tail_first;
    end else if (st_tail_any) begin
      wait_tbl = TBL_ST;
      wait_idx = ENTRY_W'(st_tail_first);
    end else if (st_any) begin
      wait_tbl = TBL_ST;
      wait_idx = ENTRY_W'(st_first);
    end else if (in_any) begin
      wait_tbl = TBL_IN;
      wait_idx = in_first;
    end else if (ack_any) begin
      wait_tbl = TBL_ACK;
      wait_idx = ENTRY_W'(ack_first);
    end else begin
      wait_tbl = TBL_OUT;
      wait_idx = out_first;
    end
  end

  assign o_mark     = commit && (outcome == OUTCOME_WAIT);
  assign o_mark_tbl = wait_tbl;
  assign o_mark_idx = wait_idx;

  // The table update is registered after the result, to keep the picks out of
  // the per-entry decode. The tables show it to the next lookup in the same
  // cycle, so the entry is registered one-hot. A tail freed in the cycle of the
  // result takes no successor.
  logic   [   DEPTH-1:0] commit_in_sel_r;
  logic   [ST_DEPTH-1:0] commit_st_sel_r;
  logic                  commit_wait_r;
  table_e                commit_blk_tbl_r;
  entry_t                commit_blk_idx_r;
  logic   [   DEPTH-1:0] in_link_r;
  logic   [ST_DEPTH-1:0] st_link_r;
  logic                  link;

  assign link = commit && queued && !joined_any;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_in_sel_r <= '0;
      commit_st_sel_r <= '0;
      in_link_r       <= '0;
      st_link_r       <= '0;
    end else begin
      for (int k = 0; k < DEPTH; k++) begin
        commit_in_sel_r[k] <= commit && (s2_tbl_r == TBL_IN) && (s2_entry_r == entry_t'(k));
      end
      for (int j = 0; j < ST_DEPTH; j++) begin
        commit_st_sel_r[j] <= commit && (s2_tbl_r == TBL_ST) && (ST_W'(s2_entry_r) == ST_W'(j));
      end
      in_link_r <= (link && in_tail_any) ? (in_tail_hit_first & ~i_in_free) : '0;
      st_link_r <= (link && !in_tail_any) ? (st_tail_hit_first & ~i_st_free) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (commit) begin
      commit_wait_r    <= outcome == OUTCOME_WAIT;
      commit_blk_tbl_r <= wait_tbl;
      commit_blk_idx_r <= wait_idx;
    end
  end

  assign o_commit_in_sel  = commit_in_sel_r;
  assign o_commit_st_sel  = commit_st_sel_r;
  assign o_commit_wait    = commit_wait_r;
  assign o_commit_blk_tbl = commit_blk_tbl_r;
  assign o_commit_blk_idx = commit_blk_idx_r;
  assign o_in_link        = in_link_r;
  assign o_st_link        = st_link_r;

  assign o_res_valid      = commit;
  assign o_res_kind       = s2_kind_r;
  assign o_res_entry      = s2_entry_r;
  assign o_res_outcome    = outcome;
  assign o_res_join       = joined_first;
  assign o_res_keep       = (s2_kind_r == LOOK_HOME_SNP) && (keep_hit != '0);
  assign o_res_addr       = s2_addr_r;

  // assertions
  logic [    DEPTH-1:0] ref_out;
  logic [ACK_DEPTH-1:0] ref_ack;
  logic [    DEPTH-1:0] ref_in;
  logic [ ST_DEPTH-1:0] ref_st;
  logic [ ST_DEPTH-1:0] ref_join;
  logic                 ref_blocked;
  logic                 ref_joined;

  // full compare over every entry, for the checks only
  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      ref_out[k] = q_out[k] && (i_out_addr[k] == s2_addr_r);
      ref_in[k]  = (q_in[k] || q_in_tail[k]) && (i_in_addr[k] == s2_addr_r)
                   && !((s2_tbl_r == TBL_IN) && (entry_t'(k) == s2_entry_r));
    end
    for (int j = 0; j < ACK_DEPTH; j++) begin
      ref_ack[j] = q_ack[j] && (i_ack_addr[j] == s2_addr_r);
    end
    for (int j = 0; j < ST_DEPTH; j++) begin
      ref_st[j] = (q_st[j] || q_st_tail[j]) && (i_st_addr[j] == s2_addr_r)
                  && !((s2_tbl_r == TBL_ST) && (entry_t'(j) == s2_entry_r));
      ref_join[j] = q_join[j] && (i_st_addr[j] == s2_addr_r);
    end
  end

  assign ref_blocked = (ref_out != '0) || (ref_ack != '0) || (ref_in != '0) || (ref_st != '0);
  assign ref_joined  = ref_join != '0;

  property p_exact;
    @(posedge i_clk) disable iff (!i_rst_n)
      commit |-> (blocked == ref_blocked) && (joined_any == ref_joined);
  endproperty

  property p_blocked;
    @(posedge i_clk) disable iff (!i_rst_n)
      blocked == (out_any || ack_any || in_any || st_any || queued);
  endproperty

  property p_bi_new_entry;
    @(posedge i_clk) disable iff (!i_rst_n) bi_take |-> !i_in_valid[i_bi_entry];
  endproperty

  property p_bf_new_entry;
    @(posedge i_clk) disable iff (!i_rst_n) bf_take |-> !i_st_valid[i_bf_entry];
  endproperty

  property p_no_in_free_in_lookup;
    @(posedge i_clk) disable iff (!i_rst_n)
      !(s2_valid_r && (s2_tbl_r == TBL_IN) && i_in_free[s2_entry_r])
      && !(spare_valid_r && (spare_tbl_r == TBL_IN) && i_in_free[spare_entry_r])
      && !(rb1_valid_r && (rb1_tbl_r == TBL_IN) && i_in_free[rb1_idx_r])
      && !(rb2_valid_r && (rb2_tbl_r == TBL_IN) && i_in_free[rb2_idx_r]);
  endproperty

  property p_room;
    @(posedge i_clk) disable iff (!i_rst_n) rb2_go |-> (rb2_kind_r != LOOK_FAR_REQ) || i_room_req;
  endproperty

  property p_ready_means_room;
    @(posedge i_clk) disable iff (!i_rst_n) ready_r |-> !spare_valid_r && !rb2_valid_r;
  endproperty

  a_exact :
  assert property (p_exact);
  a_blocked :
  assert property (p_blocked);
  a_bi_new_entry :
  assert property (p_bi_new_entry);
  a_bf_new_entry :
  assert property (p_bf_new_entry);
  a_no_in_free_in_lookup :
  assert property (p_no_in_free_in_lookup);
  a_room :
  assert property (p_room);
  a_ready_means_room :
  assert property (p_ready_means_room);

endmodule
