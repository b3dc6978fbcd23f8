module tb_conflict;
  import dcb_pkg::*;
  import dcb_conflict_pkg::*;

  localparam int unsigned DEPTH = 32;
  localparam int unsigned ENTRY_W = $clog2(DEPTH);
  localparam int unsigned LINE_W = 6;
  localparam int unsigned USED = 4;
  localparam int unsigned PHASE_CYCLES = 5000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [6:0] watch_x;
  logic [6:0] watch_y;
  logic [4:0] st_alloc_for;

  logic a_valid;
  logic [ENTRY_W-1:0] a_entry;
  logic [LINE_W-1:0] a_addr;
  logic a_hold;
  logic [DEPTH-1:0] out_free;
  logic [DEPTH-1:0] out_arrived;
  logic ack_alloc_valid;
  logic [4:0] ack_alloc_entry;
  logic [ENTRY_W-1:0] ack_alloc_from;
  logic ack_free_valid;
  logic [4:0] ack_free_entry;
  logic bi_valid;
  logic [ENTRY_W-1:0] bi_entry;
  logic bi_snoop;
  logic [LINE_W-1:0] bi_addr;
  logic bf_valid;
  logic [4:0] bf_entry;
  logic bf_back_inv;
  logic [LINE_W-1:0] bf_addr;
  logic [DEPTH-1:0] in_free;
  logic [DEPTH-1:0] in_answered;
  logic st_alloc_valid;
  logic [4:0] st_alloc_entry;
  logic [LINE_W-1:0] st_alloc_addr;
  logic [SNOOP_TRACKER_DEPTH-1:0] st_free;

  dcb_conflict_props u_props (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_watch_x        (watch_x),
      .i_watch_y        (watch_y),
      .i_st_alloc_for   (st_alloc_for),
      .i_a_valid        (a_valid),
      .i_a_entry        (a_entry),
      .i_a_addr         (a_addr),
      .i_a_hold         (a_hold),
      .i_out_free       (out_free),
      .i_out_arrived    (out_arrived),
      .i_ack_alloc_valid(ack_alloc_valid),
      .i_ack_alloc_entry(ack_alloc_entry),
      .i_ack_alloc_from (ack_alloc_from),
      .i_ack_free_valid (ack_free_valid),
      .i_ack_free_entry (ack_free_entry),
      .i_bi_valid       (bi_valid),
      .i_bi_entry       (bi_entry),
      .i_bi_snoop       (bi_snoop),
      .i_bi_addr        (bi_addr),
      .i_room_req       (1'b1),
      .i_room_snp       (1'b1),
      .i_bf_valid       (bf_valid),
      .i_bf_entry       (bf_entry),
      .i_bf_back_inv    (bf_back_inv),
      .i_bf_addr        (bf_addr),
      .i_room_st        (1'b1),
      .i_in_free        (in_free),
      .i_in_answered    (in_answered),
      .i_in_rd_entry    ('0),
      .i_st_alloc_valid (st_alloc_valid),
      .i_st_alloc_entry (st_alloc_entry),
      .i_st_alloc_addr  (st_alloc_addr),
      .i_st_free        (st_free),
      .i_out_write      ('0),
      .i_snp_data_valid (1'b0),
      .i_snp_data_entry ('0)
  );

  always #5 clk = !clk;

  int crossings = 0;

  always @(posedge clk) begin
    if (u_props.a_res_take && u_props.a_res_proceed) crossings++;
  end

  // each phase watches two slots of one direction, on the few entries the stimulus uses
  logic [6:0] pairs[4][2] = '{'{7'h00, 7'h01}, '{7'h02, 7'h21}, '{7'h40, 7'h41}, '{7'h60, 7'h62}};

  int e;

  // entries free only after their lookup has proceeded, so no waiter is freed. A snoop before
  // read has no lookup and may free at any time.
  logic [SNOOP_TRACKER_DEPTH-1:0] st_done_r;

  always @(posedge clk) begin
    if (!rst_n) begin
      st_done_r <= '0;
    end else begin
      st_done_r <= st_done_r & ~st_free;
      if (u_props.b_own_st && (u_props.b_res_outcome != OUTCOME_WAIT))
        st_done_r[5'(u_props.b_res_entry)] <= 1'b1;
      if (st_alloc_valid) st_done_r[st_alloc_entry] <= 1'b1;
    end
  end

  // lookups still in the pipeline
  logic [DEPTH-1:0] out_open_r;
  logic [DEPTH-1:0] in_open_r;
  logic [SNOOP_TRACKER_DEPTH-1:0] st_open_r;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_open_r <= '0;
      in_open_r  <= '0;
      st_open_r  <= '0;
    end else begin
      if (u_props.a_res_take) out_open_r[u_props.a_res_entry] <= 1'b0;
      if (u_props.b_own_in) in_open_r[u_props.b_res_entry] <= 1'b0;
      if (u_props.b_own_st) st_open_r[5'(u_props.b_res_entry)] <= 1'b0;
      if (u_props.a_take) out_open_r[a_entry] <= 1'b1;
      if (u_props.bi_take) in_open_r[bi_entry] <= 1'b1;
      if (u_props.bf_take) st_open_r[bf_entry] <= 1'b1;
    end
  end

  initial begin
    a_valid = 1'b0;
    a_entry = '0;
    a_addr = '0;
    a_hold = 1'b0;
    out_free = '0;
    out_arrived = '0;
    ack_alloc_valid = 1'b0;
    ack_alloc_entry = '0;
    ack_alloc_from = '0;
    ack_free_valid = 1'b0;
    ack_free_entry = '0;
    bi_valid = 1'b0;
    bi_entry = '0;
    bi_snoop = 1'b0;
    bi_addr = '0;
    bf_valid = 1'b0;
    bf_entry = '0;
    bf_back_inv = 1'b0;
    bf_addr = '0;
    in_free = '0;
    in_answered = '0;
    st_alloc_valid = 1'b0;
    st_alloc_entry = '0;
    st_alloc_addr = '0;
    st_alloc_for = '0;
    st_free = '0;
    for (int phase = 0; phase < 4; phase++) begin
      rst_n = 1'b0;
      a_valid = 1'b0;
      out_free = '0;
      ack_alloc_valid = 1'b0;
      ack_free_valid = 1'b0;
      bi_valid = 1'b0;
      bf_valid = 1'b0;
      in_free = '0;
      st_alloc_valid = 1'b0;
      st_free = '0;
      watch_x = pairs[phase][0];
      watch_y = pairs[phase][1];
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      for (int cycle = 0; cycle < PHASE_CYCLES; cycle++) begin
        @(negedge clk);
        out_arrived = DEPTH'($urandom);
        in_answered = DEPTH'($urandom);
        a_hold = $urandom_range(7) == 0;

        // frees of held entries
        out_free = u_props.out_cross_r & ~out_open_r & DEPTH'($urandom) & DEPTH'($urandom);
        in_free = u_props.in_cross_r & ~in_open_r & DEPTH'($urandom) & DEPTH'($urandom);
        st_free = u_props.st_live_r & ~st_open_r & st_done_r & 32'($urandom) & 32'($urandom);
        ack_free_entry = 5'($urandom_range(USED - 1));
        ack_free_valid = u_props.ack_live_r[ack_free_entry] && ($urandom_range(3) == 0);

        // lookups of free entries on a few lines
        a_entry = ENTRY_W'($urandom_range(USED - 1));
        a_addr = LINE_W'($urandom_range(1));
        a_valid = !u_props.out_live_r[a_entry] && ($urandom_range(1) == 0);
        bi_entry = ENTRY_W'($urandom_range(USED - 1));
        bi_snoop = $urandom_range(1) == 0;
        bi_addr = LINE_W'($urandom_range(1));
        bi_valid = !u_props.in_live_r[bi_entry] && ($urandom_range(1) == 0);
        bf_entry = 5'($urandom_range(USED - 1));
        bf_back_inv = $urandom_range(3) == 0;
        bf_addr = LINE_W'($urandom_range(1));
        bf_valid = !u_props.st_live_r[bf_entry] && ($urandom_range(1) == 0);

        // an outbound entry whose lookup proceeded moves once into a free CompAck entry
        ack_alloc_valid = 1'b0;
        ack_alloc_entry = 5'($urandom_range(USED - 1));
        ack_alloc_from = ENTRY_W'($urandom_range(USED - 1));
        if (u_props.out_cross_r[ack_alloc_from] && !u_props.out_moved_r[ack_alloc_from]
            && !out_free[ack_alloc_from] && !u_props.ack_live_r[ack_alloc_entry]
            && !(ack_free_valid && (ack_free_entry == ack_alloc_entry)) && ($urandom_range(
                3
            ) == 0)) begin
          ack_alloc_valid = 1'b1;
        end

        // a snoop before read for a far request whose lookup proceeded
        st_alloc_valid = 1'b0;
        st_alloc_entry = 5'($urandom_range(USED - 1));
        st_alloc_for = 5'($urandom_range(USED - 1));
        e = int'(st_alloc_for);
        st_alloc_addr = u_props.in_line_r[e];
        if (u_props.in_cross_r[e] && !u_props.in_snoop_r[e] && !u_props.in_before_read_r[e]
            && !u_props.st_live_r[st_alloc_entry] && !st_free[st_alloc_entry]
            && !(bf_valid && (bf_entry == st_alloc_entry)) && ($urandom_range(
                3
            ) == 0)) begin
          st_alloc_valid = 1'b1;
        end

        // port A is offered only while ready, and a lookup whose entry frees in the same cycle
        // is not taken
        #1;
        if (!u_props.a_ready) a_valid = 1'b0;
        if (a_valid && u_props.a_ready && out_free[a_entry]) out_free[a_entry] = 1'b0;
        if (bi_valid && u_props.bi_ready && in_free[bi_entry]) in_free[bi_entry] = 1'b0;
        if (bf_valid && u_props.bf_ready && st_free[bf_entry]) st_free[bf_entry] = 1'b0;
        if (ack_alloc_valid && out_free[ack_alloc_from]) ack_alloc_valid = 1'b0;
      end
    end
    $display("tb_conflict: %0d cycles in four phases, %0d outbound crossings, no assertion failed",
             4 * PHASE_CYCLES, crossings);
    $finish;
  end

endmodule
