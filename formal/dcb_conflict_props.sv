module dcb_conflict_props
  import dcb_pkg::*;
  import dcb_conflict_pkg::*;
#(
    localparam int unsigned TRACKER_DEPTH = 32,
    localparam int unsigned LINE_W        = 6,
    localparam int unsigned ENTRY_W       = $clog2(TRACKER_DEPTH),
    localparam int unsigned ACK_W         = $clog2(COMPACK_DEPTH),
    localparam int unsigned ST_W          = $clog2(SNOOP_TRACKER_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [6:0] i_watch_x,
    input logic [6:0] i_watch_y,
    input logic [4:0] i_st_alloc_for,

    input logic                                        i_a_valid,
    input logic [            ENTRY_W-1:0]              i_a_entry,
    input logic [             LINE_W-1:0]              i_a_addr,
    input logic                                        i_a_hold,
    input logic [      TRACKER_DEPTH-1:0]              i_out_free,
    input logic [      TRACKER_DEPTH-1:0]              i_out_arrived,
    input logic                                        i_ack_alloc_valid,
    input logic [              ACK_W-1:0]              i_ack_alloc_entry,
    input logic [            ENTRY_W-1:0]              i_ack_alloc_from,
    input logic                                        i_ack_free_valid,
    input logic [              ACK_W-1:0]              i_ack_free_entry,
    input logic                                        i_bi_valid,
    input logic [            ENTRY_W-1:0]              i_bi_entry,
    input logic                                        i_bi_snoop,
    input logic [             LINE_W-1:0]              i_bi_addr,
    input logic                                        i_room_req,
    input logic                                        i_room_snp,
    input logic                                        i_bf_valid,
    input logic [               ST_W-1:0]              i_bf_entry,
    input logic                                        i_bf_back_inv,
    input logic [             LINE_W-1:0]              i_bf_addr,
    input logic                                        i_room_st,
    input logic [      TRACKER_DEPTH-1:0]              i_in_free,
    input logic [      TRACKER_DEPTH-1:0]              i_in_answered,
    input logic [                    1:0][ENTRY_W-1:0] i_in_rd_entry,
    input logic                                        i_st_alloc_valid,
    input logic [               ST_W-1:0]              i_st_alloc_entry,
    input logic [             LINE_W-1:0]              i_st_alloc_addr,
    input logic [SNOOP_TRACKER_DEPTH-1:0]              i_st_free,
    input logic [      TRACKER_DEPTH-1:0]              i_out_write,
    input logic                                        i_snp_data_valid,
    input logic [            ENTRY_W-1:0]              i_snp_data_entry
);

  logic                          a_ready;
  logic                          a_res_valid;
  logic [           ENTRY_W-1:0] a_res_entry;
  logic                          a_res_proceed;
  logic                          bi_ready;
  logic                          bf_ready;
  logic                          b_res_valid;
  logic [$bits(look_kind_e)-1:0] b_res_kind;
  logic [           ENTRY_W-1:0] b_res_entry;
  logic [  $bits(outcome_e)-1:0] b_res_outcome;

  dcb_conflict_harness u_harness (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_a_valid        (i_a_valid),
      .i_a_entry        (i_a_entry),
      .i_a_addr         (i_a_addr),
      .i_a_hold         (i_a_hold),
      .i_out_free       (i_out_free),
      .i_out_arrived    (i_out_arrived),
      .i_ack_alloc_valid(i_ack_alloc_valid),
      .i_ack_alloc_entry(i_ack_alloc_entry),
      .i_ack_alloc_from (i_ack_alloc_from),
      .i_ack_free_valid (i_ack_free_valid),
      .i_ack_free_entry (i_ack_free_entry),
      .i_bi_valid       (i_bi_valid),
      .i_bi_entry       (i_bi_entry),
      .i_bi_snoop       (i_bi_snoop),
      .i_bi_addr        (i_bi_addr),
      .i_room_req       (i_room_req),
      .i_room_snp       (i_room_snp),
      .i_bf_valid       (i_bf_valid),
      .i_bf_entry       (i_bf_entry),
      .i_bf_back_inv    (i_bf_back_inv),
      .i_bf_addr        (i_bf_addr),
      .i_room_st        (i_room_st),
      .i_in_free        (i_in_free),
      .i_in_answered    (i_in_answered),
      .i_in_rd_entry    (i_in_rd_entry),
      .i_st_alloc_valid (i_st_alloc_valid),
      .i_st_alloc_entry (i_st_alloc_entry),
      .i_st_alloc_addr  (i_st_alloc_addr),
      .i_st_free        (i_st_free),
      .i_out_write      (i_out_write),
      .i_snp_data_valid (i_snp_data_valid),
      .i_snp_data_entry (i_snp_data_entry),
      .o_a_ready        (a_ready),
      .o_a_res_valid    (a_res_valid),
      .o_a_res_entry    (a_res_entry),
      .o_a_res_proceed  (a_res_proceed),
      .o_bi_ready       (bi_ready),
      .o_bf_ready       (bf_ready),
      .o_b_res_valid    (b_res_valid),
      .o_b_res_kind     (b_res_kind),
      .o_b_res_entry    (b_res_entry),
      .o_b_res_outcome  (b_res_outcome)
  );

  logic checking_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) checking_r <= 1'b1;
  end

  localparam int unsigned SLOT_W = 7;

  // the stimulus uses the first four entries of every table
  localparam int unsigned USED = 4;

  typedef enum logic [1:0] {
    SLOT_OUT = 2'd0,
    SLOT_ACK = 2'd1,
    SLOT_IN  = 2'd2,
    SLOT_ST  = 2'd3
  } slot_table_e;

  // events of the four tables
  logic a_take;
  logic a_res_take;
  logic bi_take;
  logic bf_take;
  logic b_own_in;
  logic b_own_st;

  assign a_take = i_a_valid && a_ready;
  assign a_res_take = a_res_valid && !i_a_hold;
  assign bi_take = i_bi_valid && bi_ready;
  assign bf_take = i_bf_valid && bf_ready;
  assign b_own_in = b_res_valid
      && ((look_kind_e'(b_res_kind) == LOOK_FAR_REQ) || (look_kind_e'(b_res_kind) == LOOK_FAR_SNP));
  assign b_own_st = b_res_valid
      && ((look_kind_e'(b_res_kind) == LOOK_HOME_SNP) || (look_kind_e'(b_res_kind) == LOOK_BACK_INV));

  // entries held by the trackers, and outbound entries whose lookup proceeded. A result that
  // meets the free of its entry is dropped, because the tracker no longer holds the entry.
  logic [TRACKER_DEPTH-1:0] out_live_r;
  logic [TRACKER_DEPTH-1:0] out_cross_r;
  logic [TRACKER_DEPTH-1:0] out_moved_r;
  logic [COMPACK_DEPTH-1:0] ack_live_r;
  logic [TRACKER_DEPTH-1:0] in_live_r;
  logic [SNOOP_TRACKER_DEPTH-1:0] st_live_r;
  logic [TRACKER_DEPTH-1:0] in_snoop_live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_live_r  <= '0;
      out_cross_r <= '0;
      out_moved_r <= '0;
      ack_live_r  <= '0;
      in_live_r   <= '0;
      st_live_r   <= '0;
    end else begin
      out_live_r  <= out_live_r & ~i_out_free;
      out_cross_r <= out_cross_r & ~i_out_free;
      if (a_res_take && a_res_proceed && !i_out_free[a_res_entry]) out_cross_r[a_res_entry] <= 1'b1;
      if (a_take) out_live_r[i_a_entry] <= 1'b1;
      out_moved_r <= out_moved_r & ~i_out_free;
      if (i_ack_alloc_valid) out_moved_r[i_ack_alloc_from] <= 1'b1;
      if (i_ack_free_valid) ack_live_r[i_ack_free_entry] <= 1'b0;
      if (i_ack_alloc_valid) ack_live_r[i_ack_alloc_entry] <= 1'b1;
      in_live_r <= in_live_r & ~i_in_free;
      if (bi_take) begin
        in_live_r[i_bi_entry]       <= 1'b1;
        in_snoop_live_r[i_bi_entry] <= i_bi_snoop;
      end
      st_live_r <= st_live_r & ~i_st_free;
      if (bf_take) st_live_r[i_bf_entry] <= 1'b1;
      if (i_st_alloc_valid) st_live_r[i_st_alloc_entry] <= 1'b1;
    end
  end

  // trackers look up and allocate only free entries, free only held ones, and move an
  // outbound entry whose lookup proceeded into a free CompAck entry once. Port A is offered only
  // while ready, the inbound tracker always has room for a far request, and snoop data names a
  // held far-snoop entry.
  logic env_ok;

  always_comb begin
    env_ok = 1'b1;
    if (i_a_valid && (!a_ready || out_live_r[i_a_entry])) env_ok = 1'b0;
    if (!i_room_req) env_ok = 1'b0;
    if ((i_a_valid && (32'(i_a_entry) >= USED)) || (i_bi_valid && (32'(i_bi_entry) >= USED))
        || (i_bf_valid && (32'(i_bf_entry) >= USED))
        || (i_st_alloc_valid && (32'(i_st_alloc_entry) >= USED))
        || (i_ack_alloc_valid && (32'(i_ack_alloc_entry) >= USED))) begin
      env_ok = 1'b0;
    end
    if (i_snp_data_valid && (!in_live_r[i_snp_data_entry] || !in_snoop_live_r[i_snp_data_entry])) begin
      env_ok = 1'b0;
    end
    if ((i_out_free & ~out_live_r) != '0) env_ok = 1'b0;
    if (a_take && i_out_free[i_a_entry]) env_ok = 1'b0;
    if (i_ack_alloc_valid
        && (ack_live_r[i_ack_alloc_entry] || !out_cross_r[i_ack_alloc_from]
            || out_moved_r[i_ack_alloc_from] || i_out_free[i_ack_alloc_from]))
      env_ok = 1'b0;
    if (i_ack_free_valid && (!ack_live_r[i_ack_free_entry]
                             || (i_ack_alloc_valid && (i_ack_alloc_entry == i_ack_free_entry))))
      env_ok = 1'b0;
    if (bi_take && (in_live_r[i_bi_entry] || i_in_free[i_bi_entry])) env_ok = 1'b0;
    if ((i_in_free & ~in_live_r) != '0) env_ok = 1'b0;
    if (bf_take && (st_live_r[i_bf_entry] || i_st_free[i_bf_entry])) env_ok = 1'b0;
    if (i_st_alloc_valid && (st_live_r[i_st_alloc_entry] || i_st_free[i_st_alloc_entry]
                             || (bf_take && (i_bf_entry == i_st_alloc_entry))))
      env_ok = 1'b0;
    if ((i_st_free & ~st_live_r) != '0) env_ok = 1'b0;
    if (!i_rst_n) env_ok = 1'b1;
  end

  // lines of outbound entries, read when an entry moves to the CompAck table
  logic [LINE_W-1:0] out_line_r[TRACKER_DEPTH];

  always_ff @(posedge i_clk) begin
    if (a_take) out_line_r[i_a_entry] <= i_a_addr;
  end

  // lines of far-request entries whose lookup proceeded. The filter makes at most one snoop
  // before read for each, on its line.
  logic [LINE_W-1:0] in_line_r[TRACKER_DEPTH];
  logic [TRACKER_DEPTH-1:0] in_snoop_r;
  logic [TRACKER_DEPTH-1:0] in_cross_r;
  logic [TRACKER_DEPTH-1:0] in_before_read_r;

  always_ff @(posedge i_clk) begin
    if (bi_take) begin
      in_line_r[i_bi_entry]  <= i_bi_addr;
      in_snoop_r[i_bi_entry] <= i_bi_snoop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_cross_r       <= '0;
      in_before_read_r <= '0;
    end else begin
      in_cross_r       <= in_cross_r & ~i_in_free;
      in_before_read_r <= in_before_read_r & ~i_in_free;
      if (b_own_in && (outcome_e'(b_res_outcome) == OUTCOME_PROCEED) && !i_in_free[b_res_entry])
        in_cross_r[b_res_entry] <= 1'b1;
      if (bi_take) in_cross_r[i_bi_entry] <= 1'b0;
      if (i_st_alloc_valid) in_before_read_r[i_st_alloc_for] <= 1'b1;
    end
  end

  logic before_read_ok;

  assign before_read_ok = !i_rst_n || !i_st_alloc_valid
      || (in_cross_r[i_st_alloc_for] && !in_snoop_r[i_st_alloc_for]
          && !in_before_read_r[i_st_alloc_for] && (in_line_r[i_st_alloc_for] == i_st_alloc_addr));

  // two watched table slots, each a table and an entry, fixed from reset on
  logic [SLOT_W-1:0] watch_r             [2];
  logic              watch_seen_r = 1'b0;
  logic              watch_ok;

  always_ff @(posedge i_clk) begin
    watch_r[0]   <= i_watch_x;
    watch_r[1]   <= i_watch_y;
    watch_seen_r <= i_rst_n;
  end

  assign watch_ok = !i_rst_n || !watch_seen_r || ((i_watch_x == watch_r[0]) && (i_watch_y == watch_r[1]));

  // only local-home snoops count among snoop-tracker entries. A back-invalidation or a snoop
  // before read that meets a local-home snoop of its line is settled in the filter, where the
  // snoop misses and joins it, so the conflict unit alone lets both proceed.
  // each watched slot is held or crossing (its lookup proceeded), with its line and direction
  // group, and a CompAck entry keeps the outbound entry it came from while that one is held
  logic [ SLOT_W-1:0] watch       [2];
  logic [        1:0] live_r;
  logic [        1:0] cross_r;
  logic [ LINE_W-1:0] line_r      [2];
  logic [        1:0] group_r     [2];
  logic [ENTRY_W-1:0] from_r      [2];
  logic [        1:0] from_live_r;
  logic [        1:0] home_r;

  assign watch[0] = i_watch_x;
  assign watch[1] = i_watch_y;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < 2; s++) begin
      slot_table_e table_sel;
      logic [ENTRY_W-1:0] idx;
      table_sel = slot_table_e'(watch[s][SLOT_W-1-:2]);
      idx = watch[s][ENTRY_W-1:0];
      if (!i_rst_n) begin
        live_r[s] <= 1'b0;
        cross_r[s] <= 1'b0;
        from_live_r[s] <= 1'b0;
      end else begin
        if (from_live_r[s] && i_out_free[from_r[s]]) from_live_r[s] <= 1'b0;
        case (table_sel)
          SLOT_OUT: begin
            if (i_out_free[idx]) begin
              live_r[s]  <= 1'b0;
              cross_r[s] <= 1'b0;
            end
            if (a_res_take && a_res_proceed && (a_res_entry == idx) && !i_out_free[idx]) begin
              cross_r[s] <= 1'b1;
            end
            if (a_take && (i_a_entry == idx)) begin
              live_r[s]  <= 1'b1;
              cross_r[s] <= 1'b0;
              line_r[s]  <= i_a_addr;
              group_r[s] <= 2'd0;
            end
          end
          SLOT_ACK: begin
            if (i_ack_free_valid && (i_ack_free_entry == ACK_W'(idx))) begin
              live_r[s] <= 1'b0;
              cross_r[s] <= 1'b0;
              from_live_r[s] <= 1'b0;
            end
            if (i_ack_alloc_valid && (i_ack_alloc_entry == ACK_W'(idx))) begin
              live_r[s]      <= 1'b1;
              cross_r[s]     <= 1'b1;
              line_r[s]      <= out_line_r[i_ack_alloc_from];
              group_r[s]     <= 2'd0;
              from_r[s]      <= i_ack_alloc_from;
              from_live_r[s] <= 1'b1;
            end
          end
          SLOT_IN: begin
            if (i_in_free[idx]) begin
              live_r[s]  <= 1'b0;
              cross_r[s] <= 1'b0;
            end
            if (b_own_in && (b_res_entry == idx) && !i_in_free[idx]
                && (outcome_e'(b_res_outcome) == OUTCOME_PROCEED)) begin
              cross_r[s] <= 1'b1;
            end
            if (bi_take && (i_bi_entry == idx)) begin
              live_r[s]  <= 1'b1;
              cross_r[s] <= 1'b0;
              line_r[s]  <= i_bi_addr;
              group_r[s] <= i_bi_snoop ? 2'd1 : 2'd2;
            end
          end
          default: begin
            if (i_st_free[ST_W'(idx)]) begin
              live_r[s]  <= 1'b0;
              cross_r[s] <= 1'b0;
            end
            if (b_own_st && (ST_W'(b_res_entry) == ST_W'(idx)) && home_r[s] && !i_st_free[ST_W'(idx)]
                && (outcome_e'(b_res_outcome) == OUTCOME_PROCEED)) begin
              cross_r[s] <= 1'b1;
            end
            if (bf_take && (i_bf_entry == ST_W'(idx))) begin
              live_r[s]  <= 1'b1;
              cross_r[s] <= 1'b0;
              line_r[s]  <= i_bf_addr;
              group_r[s] <= 2'd3;
              home_r[s]  <= !i_bf_back_inv;
            end
            if (i_st_alloc_valid && (i_st_alloc_entry == ST_W'(idx))) begin
              live_r[s]  <= 1'b1;
              cross_r[s] <= 1'b0;
              line_r[s]  <= i_st_alloc_addr;
              group_r[s] <= 2'd3;
              home_r[s]  <= 1'b0;
            end
          end
        endcase
      end
    end
  end

  // at most one transaction per line crosses in each direction, where an outbound entry and
  // the CompAck entry it moved into count as one
  logic twin;
  logic one_per_line;

  assign twin = ((slot_table_e'(i_watch_x[SLOT_W-1-:2]) == SLOT_OUT) && from_live_r[1]
                 && (from_r[1] == i_watch_x[ENTRY_W-1:0]))
      || ((slot_table_e'(i_watch_y[SLOT_W-1-:2]) == SLOT_OUT) && from_live_r[0]
          && (from_r[0] == i_watch_y[ENTRY_W-1:0]));
  assign one_per_line = (i_watch_x == i_watch_y) || !cross_r[0] || !cross_r[1]
      || (group_r[0] != group_r[1]) || (line_r[0] != line_r[1]) || twin;

`ifdef VERILATOR
  m_env :
  assume property (@(posedge i_clk) env_ok && watch_ok && before_read_ok);

  a_one_per_line :
  assert property (@(posedge i_clk) disable iff (!checking_r || !i_rst_n) one_per_line);
`else
  always_comb assume (env_ok && watch_ok && before_read_ok);

  // the first watched slot crossed, freed, and the second crossed on its line after it
  logic first_crossed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) first_crossed_r <= 1'b0;
    else if (cross_r[0]) first_crossed_r <= 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (checking_r && i_rst_n) begin
      a_one_per_line : assert (one_per_line);
      c_two_live :
      cover (live_r == 2'b11 && (line_r[0] == line_r[1]) && (group_r[0] == group_r[1])
                          && (i_watch_x != i_watch_y));
      c_handover :
      cover (first_crossed_r && !live_r[0] && cross_r[1] && (line_r[0] == line_r[1])
             && (group_r[0] == group_r[1]) && (i_watch_x != i_watch_y));
      c_cross_past_wait :
      cover (cross_r == 2'b01 && live_r == 2'b11 && (line_r[0] == line_r[1])
                                 && (group_r[0] == group_r[1]) && (i_watch_x != i_watch_y)
                                 && (a_res_take || b_res_valid));
    end
  end
`endif

endmodule
