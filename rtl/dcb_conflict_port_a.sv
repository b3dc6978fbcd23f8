module dcb_conflict_port_a
  import dcb_pkg::*;
  import dcb_conflict_pkg::*;
#(
    parameter  int unsigned DEPTH     = TRACKER_DEPTH_DEFAULT,
    parameter  int unsigned LINE_W    = LINE_MAX_W,
    localparam int unsigned ENTRY_W   = $clog2(DEPTH),
    localparam int unsigned ACK_DEPTH = COMPACK_DEPTH,
    localparam int unsigned ACK_W     = $clog2(ACK_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // outbound tracker
    input  logic               i_valid,
    output logic               o_ready,
    input  logic [ENTRY_W-1:0] i_entry,
    input  logic [ LINE_W-1:0] i_addr,
    input  logic               i_hold,
    output logic               o_res_valid,
    output logic [ENTRY_W-1:0] o_res_entry,
    output logic               o_res_proceed,
    output logic [ LINE_W-1:0] o_res_addr,

    // outbound table
    input logic [DEPTH-1:0]             i_out_valid,
    input logic [DEPTH-1:0]             i_out_done,
    input logic [DEPTH-1:0]             i_out_tail,
    input logic [DEPTH-1:0]             i_out_woken,
    input logic [DEPTH-1:0][LINE_W-1:0] i_out_addr,
    input logic [DEPTH-1:0]             i_out_free,

    // CompAck table
    input logic [ACK_DEPTH-1:0]             i_ack_valid,
    input logic [ACK_DEPTH-1:0][LINE_W-1:0] i_ack_addr,
    input logic [ACK_DEPTH-1:0]             i_ack_free,
    input logic                             i_ack_alloc_valid,
    input logic [    ACK_W-1:0]             i_ack_alloc_entry,
    input logic [  ENTRY_W-1:0]             i_ack_alloc_from,

    // table updates
    output logic             o_alloc,
    output logic [DEPTH-1:0] o_retry_take,

    // blocker marks, in the cycle of the result
    output logic                 o_mark,
    output table_e               o_mark_tbl,
    output logic   [ENTRY_W-1:0] o_mark_idx,

    // results and successor links, one cycle after the result
    output logic   [  DEPTH-1:0] o_commit_sel,
    output logic                 o_commit_wait,
    output table_e               o_commit_blk_tbl,
    output logic   [ENTRY_W-1:0] o_commit_blk_idx,
    output logic   [  DEPTH-1:0] o_link
);

  typedef logic [LINE_W-1:0] addr_t;
  typedef logic [ENTRY_W-1:0] entry_t;

  // retry: woken entry picked, then its line read
  logic               pick_valid;
  logic   [DEPTH-1:0] woken_first;
  entry_t             pick_idx;
  logic               ra1_valid_r;
  entry_t             ra1_idx_r;
  logic               ra2_valid_r;
  entry_t             ra2_idx_r;
  addr_t              ra2_addr_r;
  logic               ra1_load;
  logic               ra2_load;
  logic               advance;
  logic               retry_go;
  logic               ra2_valid_nxt;

  dcb_pick_first #(
      .WIDTH(DEPTH)
  ) u_first_woken (
      .i_bits (i_out_woken),
      .o_valid(pick_valid),
      .o_first(woken_first)
  );

  dcb_pick_encode #(
      .WIDTH(DEPTH)
  ) u_encode_woken (
      .i_one_hot(woken_first),
      .o_idx    (pick_idx)
  );

  assign ra2_load = !ra2_valid_r || retry_go;
  assign ra1_load = !ra1_valid_r || ra2_load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ra1_valid_r <= 1'b0;
      ra2_valid_r <= 1'b0;
    end else begin
      if (ra1_load) ra1_valid_r <= pick_valid;
      ra2_valid_r <= ra2_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ra1_load) ra1_idx_r <= pick_idx;
    if (ra2_load) begin
      ra2_idx_r  <= ra1_idx_r;
      ra2_addr_r <= i_out_addr[ra1_idx_r];
    end
  end

  assign o_retry_take = ra1_load ? woken_first : '0;

  // accepted requests that find stage 1 busy wait in the spare register
  logic   ready_r;
  logic   take;
  logic   spare_valid_r;
  entry_t spare_entry_r;
  addr_t  spare_addr_r;
  logic   spare_valid_nxt;

  assign take    = i_valid && ready_r;
  assign o_ready = ready_r;
  assign o_alloc = take;

  // stage 1 order: spare, retry, new request
  logic   s1_valid;
  logic   s1_retry;
  entry_t s1_entry;
  addr_t  s1_addr;
  logic   s2_valid_r;
  logic   s2_live;

  assign retry_go = advance && !spare_valid_r && ra2_valid_r;
  assign s1_valid = advance && (spare_valid_r || retry_go || take);
  assign s1_retry = !spare_valid_r && ra2_valid_r;
  assign s1_entry = spare_valid_r ? spare_entry_r : (ra2_valid_r ? ra2_idx_r : i_entry);
  assign s1_addr = spare_valid_r ? spare_addr_r : (ra2_valid_r ? ra2_addr_r : i_addr);

  assign spare_valid_nxt = spare_valid_r ? !advance : (take && !advance);
  assign ra2_valid_nxt = ra2_load ? ra1_valid_r : ra2_valid_r;

  // The ready is registered, so a request can arrive in a cycle where stage 2
  // holds. It then waits in the spare register and the ready drops. The frees
  // from the tracker reach only the candidate vectors, because an entry in
  // lookup or waiting never frees.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r       <= 1'b0;
      spare_valid_r <= 1'b0;
    end else begin
      ready_r       <= !spare_valid_nxt && !ra2_valid_nxt;
      spare_valid_r <= spare_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take && !advance) begin
      spare_entry_r <= i_entry;
      spare_addr_r  <= i_addr;
    end
  end

  // stage 1: partial compare
  logic [    DEPTH-1:0] s1_out;
  logic [ACK_DEPTH-1:0] s1_ack;

  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      s1_out[k] = i_out_valid[k] && (i_out_addr[k][PARTIAL_W-1:0] == s1_addr[PARTIAL_W-1:0])
                  && (entry_t'(k) != s1_entry);
    end
    for (int j = 0; j < ACK_DEPTH; j++) begin
      s1_ack[j] = i_ack_valid[j] && (i_ack_addr[j][PARTIAL_W-1:0] == s1_addr[PARTIAL_W-1:0]);
    end
    // a read moving into the CompAck table takes its match along
    if (i_ack_alloc_valid) s1_ack[i_ack_alloc_entry] = s1_out[i_ack_alloc_from];
  end

  // stage 2 registers
  logic                   s2_retry_r;
  entry_t                 s2_entry_r;
  addr_t                  s2_addr_r;
  logic   [    DEPTH-1:0] s2_out_r;
  logic   [ACK_DEPTH-1:0] s2_ack_r;
  logic   [ACK_DEPTH-1:0] s2_ack_held;

  assign s2_live = i_out_valid[s2_entry_r];
  assign advance = !s2_valid_r || !i_hold || !s2_live;

  always_comb begin
    s2_ack_held = s2_ack_r;
    if (i_ack_alloc_valid) s2_ack_held[i_ack_alloc_entry] = s2_out_r[i_ack_alloc_from];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_out_r   <= '0;
      s2_ack_r   <= '0;
    end else if (advance) begin
      s2_valid_r <= s1_valid;
      s2_out_r   <= s1_out & ~i_out_free;
      s2_ack_r   <= s1_ack & ~i_ack_free;
    end else begin
      s2_out_r <= s2_out_r & ~i_out_free;
      s2_ack_r <= s2_ack_held & ~i_ack_free;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance && s1_valid) begin
      s2_retry_r <= s1_retry;
      s2_entry_r <= s1_entry;
      s2_addr_r  <= s1_addr;
    end
  end

  // stage 2: full compare of the candidates
  logic [    DEPTH-1:0] s2_line;
  logic [    DEPTH-1:0] s2_done_hit;
  logic [    DEPTH-1:0] s2_tail_hit;
  logic [ACK_DEPTH-1:0] s2_ack_hit;

  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      s2_line[k] = s2_out_r[k]
                   && (i_out_addr[k][LINE_W-1:PARTIAL_W] == s2_addr_r[LINE_W-1:PARTIAL_W]);
    end
    for (int j = 0; j < ACK_DEPTH; j++) begin
      s2_ack_hit[j] = s2_ack_r[j] && i_ack_valid[j]
                      && (i_ack_addr[j][LINE_W-1:PARTIAL_W] == s2_addr_r[LINE_W-1:PARTIAL_W]);
    end
  end

  // a repeated lookup takes no notice of the entries queued behind it
  assign s2_done_hit = s2_line & i_out_done;
  assign s2_tail_hit = s2_retry_r ? '0 : (s2_line & i_out_tail);

  logic                   done_any;
  logic   [    DEPTH-1:0] s2_done_hit_first;
  entry_t                 done_first;
  logic                   tail_any;
  logic   [    DEPTH-1:0] s2_tail_hit_first;
  entry_t                 tail_first;
  logic                   ack_any;
  logic   [ACK_DEPTH-1:0] s2_ack_hit_first;
  logic   [    ACK_W-1:0] ack_first;

  dcb_pick_first #(
      .WIDTH(DEPTH)
  ) u_first_done (
      .i_bits (s2_done_hit),
      .o_valid(done_any),
      .o_first(s2_done_hit_first)
  );

  dcb_pick_encode #(
      .WIDTH(DEPTH)
  ) u_encode_done (
      .i_one_hot(s2_done_hit_first),
      .o_idx    (done_first)
  );

  dcb_pick_first #(
      .WIDTH(DEPTH)
  ) u_first_tail (
      .i_bits (s2_tail_hit),
      .o_valid(tail_any),
      .o_first(s2_tail_hit_first)
  );

  dcb_pick_encode #(
      .WIDTH(DEPTH)
  ) u_encode_tail (
      .i_one_hot(s2_tail_hit_first),
      .o_idx    (tail_first)
  );

  dcb_pick_first #(
      .WIDTH(ACK_DEPTH)
  ) u_first_ack (
      .i_bits (s2_ack_hit),
      .o_valid(ack_any),
      .o_first(s2_ack_hit_first)
  );

  dcb_pick_encode #(
      .WIDTH(ACK_DEPTH)
  ) u_encode_ack (
      .i_one_hot(s2_ack_hit_first),
      .o_idx    (ack_first)
  );

  logic commit;
  logic blocked;

  // The result is offered whatever the hold, and the tracker applies its own hold to take
  // it, so the hold never reaches the tracker back through this unit in one cycle.
  assign commit        = s2_valid_r && !i_hold && s2_live;
  // one reduction for done and tail, to shorten the result path
  assign blocked       = ((s2_done_hit | s2_tail_hit) != '0) || ack_any;

  assign o_res_valid   = s2_valid_r && s2_live;
  assign o_res_entry   = s2_entry_r;
  assign o_res_proceed = !blocked;
  assign o_res_addr    = s2_addr_r;

  table_e wait_tbl;
  entry_t wait_idx;

  always_comb begin
    if (tail_any) begin
      wait_tbl = TBL_OUT;
      wait_idx = tail_first;
    end else if (ack_any) begin
      wait_tbl = TBL_ACK;
      wait_idx = ENTRY_W'(ack_first);
    end else begin
      wait_tbl = TBL_OUT;
      wait_idx = done_first;
    end
  end

  assign o_mark     = commit && blocked;
  assign o_mark_tbl = wait_tbl;
  assign o_mark_idx = wait_idx;

  // the table update, a cycle after the result as on port B, with the entry one-hot
  logic   [DEPTH-1:0] commit_sel_r;
  logic               commit_wait_r;
  table_e             commit_blk_tbl_r;
  entry_t             commit_blk_idx_r;
  logic   [DEPTH-1:0] link_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_sel_r <= '0;
      link_r       <= '0;
    end else begin
      for (int k = 0; k < DEPTH; k++) commit_sel_r[k] <= commit && (s2_entry_r == entry_t'(k));
      link_r <= (commit && tail_any) ? (s2_tail_hit_first & ~i_out_free) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (commit) begin
      commit_wait_r    <= blocked;
      commit_blk_tbl_r <= wait_tbl;
      commit_blk_idx_r <= wait_idx;
    end
  end

  assign o_commit_sel     = commit_sel_r;
  assign o_commit_wait    = commit_wait_r;
  assign o_commit_blk_tbl = commit_blk_tbl_r;
  assign o_commit_blk_idx = commit_blk_idx_r;
  assign o_link           = link_r;

  // assertions
  logic [    DEPTH-1:0] ref_done;
  logic [    DEPTH-1:0] ref_tail;
  logic [ACK_DEPTH-1:0] ref_ack;
  logic                 ref_blocked;

  // full compare over every entry, for the checks only
  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      ref_done[k] = i_out_done[k] && (i_out_addr[k] == s2_addr_r) && (entry_t'(k) != s2_entry_r);
      ref_tail[k] = !s2_retry_r && i_out_tail[k] && (i_out_addr[k] == s2_addr_r)
                    && (entry_t'(k) != s2_entry_r);
    end
    for (int j = 0; j < ACK_DEPTH; j++) begin
      ref_ack[j] = i_ack_valid[j] && (i_ack_addr[j] == s2_addr_r);
    end
  end

  assign ref_blocked = (ref_done != '0) || (ref_tail != '0) || (ref_ack != '0);

  property p_exact;
    @(posedge i_clk) disable iff (!i_rst_n) commit |-> (blocked == ref_blocked);
  endproperty

  property p_blocked;
    @(posedge i_clk) disable iff (!i_rst_n) blocked == (done_any || tail_any || ack_any);
  endproperty

  property p_new_entry;
    @(posedge i_clk) disable iff (!i_rst_n) take |-> !i_out_valid[i_entry];
  endproperty

  property p_no_free_in_lookup;
    @(posedge i_clk) disable iff (!i_rst_n)
      !(s2_valid_r && i_out_free[s2_entry_r]) && !(spare_valid_r && i_out_free[spare_entry_r])
      && !(ra1_valid_r && i_out_free[ra1_idx_r]) && !(ra2_valid_r && i_out_free[ra2_idx_r]);
  endproperty

  property p_ready_means_room;
    @(posedge i_clk) disable iff (!i_rst_n) ready_r |-> !spare_valid_r && !ra2_valid_r;
  endproperty

  property p_result_held;
    @(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && i_hold && s2_live |=> s2_valid_r && $stable(
        s2_entry_r
    );
  endproperty

  a_exact :
  assert property (p_exact);
  a_blocked :
  assert property (p_blocked);
  a_new_entry :
  assert property (p_new_entry);
  a_no_free_in_lookup :
  assert property (p_no_free_in_lookup);
  a_ready_means_room :
  assert property (p_ready_means_room);
  a_result_held :
  assert property (p_result_held);

endmodule
