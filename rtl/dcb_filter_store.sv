module dcb_filter_store
  import dcb_pkg::*;
  import dcb_filter_pkg::*;
#(
    parameter  int unsigned FILTER_SETS = FILTER_SETS_DEFAULT,
    parameter  int unsigned WAY_W       = 40,
    parameter  int unsigned WQ_DEPTH    = 4,
    localparam int unsigned SET_W       = $clog2(FILTER_SETS),
    localparam int unsigned WORD_W      = WAYS_PER_WORD * WAY_W,
    localparam int unsigned SET_BITS    = WORDS_PER_SET * WORD_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Lookup read at stage 0. The macros are read on i_rd_en, which can be high for a
    // lookup that then waits, and the lookup enters stage 1 on i_rd_valid.
    output logic             o_rd_room,
    input  logic             i_rd_valid,
    input  logic             i_rd_en,
    input  logic [SET_W-1:0] i_rd_set,

    // newest contents of the stage 1 set, and the same registered for stage 2
    output logic [SET_BITS-1:0] o_s1_word,
    output logic [SET_BITS-1:0] o_word,

    // whole-set update from stage 2
    input logic                i_wr_valid,
    input logic [   SET_W-1:0] i_wr_set,
    input logic [SET_BITS-1:0] i_wr_word,

    output logic o_idle
);

  localparam int unsigned BANKS = FILTER_SETS / BANK_SETS;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned BANK_IDX_W = (BANK_W > 0) ? BANK_W : 1;
  localparam int unsigned ROW_W = $clog2(BANK_SETS);
  localparam int unsigned WQ_IDX_W = (WQ_DEPTH > 1) ? $clog2(WQ_DEPTH) : 1;
  localparam int unsigned WQ_CNT_W = $clog2(WQ_DEPTH + 1);
  localparam int unsigned TAG_W = WAY_W - 2;

  typedef logic [BANK_IDX_W-1:0] bank_t;
  typedef logic [ROW_W-1:0] row_t;

  function automatic bank_t bank_of(input logic [SET_W-1:0] set);
    return bank_t'(set & SET_W'(BANKS - 1));
  endfunction

  function automatic row_t row_of(input logic [SET_W-1:0] set);
    return row_t'(set >> BANK_W);
  endfunction

  // a set with every way invalid needs no macro write
  function automatic logic word_empty(input logic [SET_BITS-1:0] word);
    logic any;
    any = 1'b0;
    for (int w = 0; w < FILTER_WAYS; w++) begin
      any = any | (word[w*WAY_W+TAG_W+:2] != FST_I);
    end
    return !any;
  endfunction

  // write queue
  logic [WQ_DEPTH-1:0]                wq_valid_r;
  logic [WQ_DEPTH-1:0][   SET_W-1:0]  wq_set_r;
  logic [WQ_DEPTH-1:0][SET_BITS-1:0]  wq_word_r;

  // pipeline of the read
  logic                s1_valid_r;
  logic                s1_read_r;
  logic [   SET_W-1:0] s1_set_r;
  logic                s2_valid_r;
  logic [   SET_W-1:0] s2_set_r;
  logic [SET_BITS-1:0] word2_r;

  // Queue read-through happens at stage 1 only. The lookup that last updated the set has
  // left stage 2 by then, because a lookup never follows one of its own set directly.
  logic                s0_wq_hit;
  logic                s1_wq_hit;
  logic [SET_BITS-1:0] s1_wq_word;

  always_comb begin
    s0_wq_hit  = 1'b0;
    s1_wq_hit  = 1'b0;
    s1_wq_word = '0;
    for (int q = 0; q < WQ_DEPTH; q++) begin
      if (wq_valid_r[q] && (wq_set_r[q] == i_rd_set)) s0_wq_hit = 1'b1;
      if (wq_valid_r[q] && (wq_set_r[q] == s1_set_r)) begin
        s1_wq_hit  = 1'b1;
        s1_wq_word = wq_word_r[q];
      end
    end
  end

  // drain of the candidate chosen a cycle ahead, unless the lookup reads its bank
  logic                cand_valid_r;
  logic [WQ_IDX_W-1:0] cand_idx_r;
  logic                cand_ok;
  logic [   SET_W-1:0] cand_set;
  logic                cand_empty;
  logic                drain_valid;
  logic                drain_write;
  bank_t               rd_bank;

  assign rd_bank = bank_of(i_rd_set);

  // an empty set only clears its valid bit, so it needs no bank
  assign cand_ok     = cand_valid_r && wq_valid_r[cand_idx_r];
  assign cand_set    = wq_set_r[cand_idx_r];
  assign cand_empty  = word_empty(wq_word_r[cand_idx_r]);
  assign drain_valid = cand_ok && (cand_empty || !(i_rd_en && (bank_of(cand_set) == rd_bank)));
  assign drain_write = drain_valid && !cand_empty;

  // push: merge into the entry of the same set, else a free one
  logic                wr_match;
  logic [WQ_IDX_W-1:0] wr_match_idx;
  logic                wr_free;
  logic [WQ_IDX_W-1:0] wr_free_idx;
  logic [WQ_IDX_W-1:0] wr_idx;

  always_comb begin
    wr_match     = 1'b0;
    wr_match_idx = '0;
    wr_free      = 1'b0;
    wr_free_idx  = '0;
    for (int q = WQ_DEPTH - 1; q >= 0; q--) begin
      if (wq_valid_r[q] && (wq_set_r[q] == i_wr_set)) begin
        wr_match     = 1'b1;
        wr_match_idx = WQ_IDX_W'(q);
      end
      if (!wq_valid_r[q]) begin
        wr_free     = 1'b1;
        wr_free_idx = WQ_IDX_W'(q);
      end
    end
    wr_idx = wr_match ? wr_match_idx : wr_free_idx;
  end

  // a drain and a push to one entry in one cycle leave the pushed word queued
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wq_valid_r <= '0;
    end else begin
      if (drain_valid) wq_valid_r[cand_idx_r] <= 1'b0;
      if (i_wr_valid) wq_valid_r[wr_idx] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr_valid) begin
      wq_set_r[wr_idx]  <= i_wr_set;
      wq_word_r[wr_idx] <= i_wr_word;
    end
  end

  // The next candidate is the next other queued entry, round robin, else the candidate
  // itself while it waits, else the free entry that the update now in stage 2 may take.
  // Only the last choice depends on this cycle's drain, and none on the update's decision,
  // so the candidate can name a free entry and is checked when it is used.
  logic [WQ_DEPTH-1:0] others;
  logic                other_any;
  logic [WQ_IDX_W-1:0] other_idx;

  always_comb begin
    others = wq_valid_r;
    if (cand_valid_r) others[cand_idx_r] = 1'b0;
    other_any = 1'b0;
    other_idx = '0;
    for (int step = WQ_DEPTH; step >= 1; step--) begin
      if (others[(32'(cand_idx_r) + 32'(step)) % WQ_DEPTH]) begin
        other_any = 1'b1;
        other_idx = WQ_IDX_W'((32'(cand_idx_r) + 32'(step)) % WQ_DEPTH);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
      cand_idx_r   <= '0;
    end else if (other_any) begin
      cand_valid_r <= 1'b1;
      cand_idx_r   <= other_idx;
    end else if (cand_ok && !drain_valid) begin
      cand_valid_r <= 1'b1;
    end else begin
      cand_valid_r <= s2_valid_r && !wr_match && wr_free;
      cand_idx_r   <= wr_free_idx;
    end
  end

  // Every lookup in flight may queue one update. The room for the next cycle is formed
  // from the registered count for each value of the late terms.
  logic [WQ_CNT_W-1:0] wq_count_r;
  logic                push_new;
  logic                refill;
  logic                drop;
  logic [         2:0] late_sum;
  logic [WQ_CNT_W+1:0] base;

  assign push_new = i_wr_valid && !wr_match;
  assign refill   = i_wr_valid && wr_match && (wr_match_idx == cand_idx_r);
  assign drop     = drain_valid && !refill;
  assign late_sum = 3'(push_new) + 3'(i_rd_valid);
  assign base     = (WQ_CNT_W + 2)'(wq_count_r) + (WQ_CNT_W + 2)'(s1_valid_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wq_count_r <= '0;
      o_rd_room  <= 1'b1;
    end else begin
      wq_count_r <= wq_count_r + WQ_CNT_W'(push_new) - WQ_CNT_W'(drop);
      o_rd_room  <= (32'(base) + 32'(late_sum)) < (WQ_DEPTH + 32'(drop));
    end
  end

  // The set valid vector is written a cycle after the drain, and stage 1 reads it with that
  // pending write applied. The select over every set then starts from registers.
  logic [FILTER_SETS-1:0] set_valid_r;
  logic                   sv_pend_r;
  logic [      SET_W-1:0] sv_pend_set_r;
  logic                   sv_pend_write_r;
  logic                   s1_set_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) sv_pend_r <= 1'b0;
    else sv_pend_r <= drain_valid;
  end

  always_ff @(posedge i_clk) begin
    sv_pend_set_r   <= cand_set;
    sv_pend_write_r <= drain_write;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) set_valid_r <= '0;
    else if (sv_pend_r) set_valid_r[sv_pend_set_r] <= sv_pend_write_r;
  end

  assign s1_set_valid = (sv_pend_r && (sv_pend_set_r == s1_set_r)) ? sv_pend_write_r
                                                                    : set_valid_r[s1_set_r];

  // banks of three one-port words
  logic [BANKS-1:0][SET_BITS-1:0] bank_rd;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic bank_read;
    logic bank_write;
    row_t bank_addr;

    assign bank_read  = i_rd_en && (rd_bank == bank_t'(b));
    assign bank_write = drain_write && (bank_of(cand_set) == bank_t'(b));
    assign bank_addr  = bank_write ? row_of(cand_set) : row_of(i_rd_set);

    for (genvar w = 0; w < WORDS_PER_SET; w++) begin : g_word
      dcb_ram_1p #(
          .DEPTH(BANK_SETS),
          .WIDTH(WORD_W)
      ) u_ram (
          .i_clk    (i_clk),
          .i_en     (bank_read || bank_write),
          .i_wr     (bank_write),
          .i_addr   (bank_addr),
          .i_wr_data(wq_word_r[cand_idx_r][w*WORD_W+:WORD_W]),
          .o_rd_data(bank_rd[b][w*WORD_W+:WORD_W])
      );
    end
  end

  // Every lookup reads the macros. A set that the queue holds at stage 0 reads as empty
  // unless the queue still holds it at stage 1, because only an empty set can leave the
  // queue while a lookup reads its bank.
  logic [BANK_IDX_W-1:0] s1_bank_r;
  logic [  SET_BITS-1:0] word1;

  always_comb begin
    if (s1_wq_hit) word1 = s1_wq_word;
    else if (s1_read_r && s1_set_valid) word1 = bank_rd[s1_bank_r];
    else word1 = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_read_r  <= 1'b0;
      s2_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_rd_valid;
      s1_read_r  <= i_rd_valid && !s0_wq_hit;
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_set_r  <= i_rd_set;
    s1_bank_r <= rd_bank;
    s2_set_r  <= s1_set_r;
    word2_r   <= word1;
  end

  assign o_s1_word = word1;
  assign o_word    = word2_r;
  assign o_idle    = (wq_valid_r == '0) && !sv_pend_r;

  // assertions
  property p_room;
    @(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> o_rd_room;
  endproperty

  property p_push_slot;
    @(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> (wr_match || wr_free);
  endproperty

  logic wq_duplicate;

  always_comb begin
    wq_duplicate = 1'b0;
    for (int q = 0; q < WQ_DEPTH; q++) begin
      for (int r = q + 1; r < WQ_DEPTH; r++) begin
        if (wq_valid_r[q] && wq_valid_r[r] && (wq_set_r[q] == wq_set_r[r])) wq_duplicate = 1'b1;
      end
    end
  end

  property p_one_per_set;
    @(posedge i_clk) disable iff (!i_rst_n) !wq_duplicate;
  endproperty

  property p_push_in_flight;
    @(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> s2_valid_r && (i_wr_set == s2_set_r);
  endproperty

  property p_no_same_set_behind;
    @(posedge i_clk) disable iff (!i_rst_n) i_rd_valid && s1_valid_r |-> (i_rd_set != s1_set_r);
  endproperty

  logic [WQ_CNT_W-1:0] wq_count;

  always_comb begin
    wq_count = '0;
    for (int q = 0; q < WQ_DEPTH; q++) wq_count = wq_count + WQ_CNT_W'(wq_valid_r[q]);
  end

  property p_count;
    @(posedge i_clk) disable iff (!i_rst_n) wq_count_r == wq_count;
  endproperty

  property p_room_exact;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_rd_room == ((32'(wq_count) + 32'(s1_valid_r) + 32'(s2_valid_r)) < WQ_DEPTH);
  endproperty

  property p_read_enabled;
    @(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> i_rd_en;
  endproperty

  a_room :
  assert property (p_room);
  a_count :
  assert property (p_count);
  a_room_exact :
  assert property (p_room_exact);
  a_read_enabled :
  assert property (p_read_enabled);
  a_push_slot :
  assert property (p_push_slot);
  a_one_per_set :
  assert property (p_one_per_set);
  a_push_in_flight :
  assert property (p_push_in_flight);
  a_no_same_set_behind :
  assert property (p_no_same_set_behind);

endmodule
