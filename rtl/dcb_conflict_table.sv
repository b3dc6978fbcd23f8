module dcb_conflict_table
  import dcb_conflict_pkg::*;
#(
    parameter  int unsigned DEPTH = 128,
    parameter  int unsigned BLK_W = 7,
    localparam int unsigned IDX_W = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // allocation, and allocation of an entry that needs no lookup
    input logic             i_alloc_valid,
    input logic [IDX_W-1:0] i_alloc_idx,
    input logic             i_live_valid,
    input logic [IDX_W-1:0] i_live_idx,

    // woken entries taken for their repeated lookup, or returned
    input logic [DEPTH-1:0] i_retry_take,
    input logic             i_retry_return,
    input logic [IDX_W-1:0] i_retry_return_idx,

    // registered lookup results
    input logic   [DEPTH-1:0] i_commit_sel,
    input logic               i_commit_wait,
    input table_e             i_commit_blk_tbl,
    input logic   [BLK_W-1:0] i_commit_blk_idx,

    // entries that gained a successor, and frees
    input logic [DEPTH-1:0] i_link,
    input logic [DEPTH-1:0] i_free,

    // freed blockers of every table
    input logic [NUM_TABLES-1:0]            i_wake_valid,
    input logic [NUM_TABLES-1:0][BLK_W-1:0] i_wake_idx,

    output logic [DEPTH-1:0] o_valid,
    output logic [DEPTH-1:0] o_done,
    output logic [DEPTH-1:0] o_woken,
    output logic [DEPTH-1:0] o_tail
);

  logic   [DEPTH-1:0]            valid_r;
  logic   [DEPTH-1:0]            done_r;
  logic   [DEPTH-1:0]            wait_r;
  logic   [DEPTH-1:0]            woken_r;
  logic   [DEPTH-1:0]            queued_r;
  logic   [DEPTH-1:0]            succ_r;
  table_e [DEPTH-1:0]            blk_tbl_r;
  logic   [DEPTH-1:0][BLK_W-1:0] blk_idx_r;

  logic   [DEPTH-1:0]            valid_nxt;
  logic   [DEPTH-1:0]            done_nxt;
  logic   [DEPTH-1:0]            wait_nxt;
  logic   [DEPTH-1:0]            woken_nxt;
  logic   [DEPTH-1:0]            queued_nxt;

  // wake-up, retries and results, in priority order within each entry
  logic   [DEPTH-1:0]            wake_hit;
  logic   [DEPTH-1:0]            commit_hit;

  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      wake_hit[k] = wait_r[k] && i_wake_valid[blk_tbl_r[k]]
                    && (i_wake_idx[blk_tbl_r[k]] == blk_idx_r[k]);
      commit_hit[k] = i_commit_sel[k];

      valid_nxt[k] = valid_r[k];
      done_nxt[k] = done_r[k];
      wait_nxt[k] = wait_r[k] && !wake_hit[k];
      woken_nxt[k] = woken_r[k] || wake_hit[k];
      queued_nxt[k] = queued_r[k];
      if (i_retry_take[k]) woken_nxt[k] = 1'b0;
      if (i_retry_return && (i_retry_return_idx == IDX_W'(k))) woken_nxt[k] = 1'b1;
      if (i_alloc_valid && (i_alloc_idx == IDX_W'(k))) valid_nxt[k] = 1'b1;
      if (i_live_valid && (i_live_idx == IDX_W'(k))) begin
        valid_nxt[k] = 1'b1;
        done_nxt[k]  = 1'b1;
      end
      if (commit_hit[k]) begin
        if (i_commit_wait) begin
          wait_nxt[k]   = 1'b1;
          queued_nxt[k] = 1'b1;
        end else begin
          done_nxt[k]   = 1'b1;
          queued_nxt[k] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= '0;
      done_r   <= '0;
      wait_r   <= '0;
      woken_r  <= '0;
      queued_r <= '0;
      succ_r   <= '0;
    end else begin
      valid_r  <= valid_nxt & ~i_free;
      done_r   <= done_nxt & ~i_free;
      wait_r   <= wait_nxt & ~i_free;
      woken_r  <= woken_nxt & ~i_free;
      queued_r <= queued_nxt & ~i_free;
      succ_r   <= (succ_r | i_link) & ~i_free;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < DEPTH; k++) begin
      if (commit_hit[k] && i_commit_wait) begin
        blk_tbl_r[k] <= i_commit_blk_tbl;
        blk_idx_r[k] <= i_commit_blk_idx;
      end
    end
  end

  // The result and links of a lookup reach the table a cycle after its
  // stage 2, so done and tail include them for the lookup now in stage 2.
  logic [DEPTH-1:0] commit_go;
  logic [DEPTH-1:0] commit_wait;

  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      commit_go[k]   = commit_hit[k] && !i_commit_wait;
      commit_wait[k] = commit_hit[k] && i_commit_wait;
    end
  end

  assign o_valid = valid_r;
  assign o_done  = done_r | commit_go;
  assign o_woken = woken_r;
  assign o_tail  = (queued_r | commit_wait) & ~commit_go & ~(succ_r | i_link);

  // assertions
  property p_states;
    @(posedge i_clk) disable iff (!i_rst_n)
      ((wait_r & woken_r) == '0) && ((wait_r & ~queued_r) == '0) && ((woken_r & ~queued_r) == '0)
      && ((queued_r & done_r) == '0) && ((queued_r & ~valid_r) == '0)
      && ((done_r & ~valid_r) == '0);
  endproperty

  property p_alloc_free_entry;
    @(posedge i_clk) disable iff (!i_rst_n)
      (!i_alloc_valid || !valid_r[i_alloc_idx]) && (!i_live_valid || !valid_r[i_live_idx]);
  endproperty

  property p_commit_pending;
    @(posedge i_clk) disable iff (!i_rst_n)
      $onehot0(i_commit_sel) && ((i_commit_sel & ~(valid_r & ~done_r & ~wait_r)) == '0);
  endproperty

  property p_link_queued;
    @(posedge i_clk) disable iff (!i_rst_n) (i_link & ~(queued_r & ~succ_r)) == '0;
  endproperty

  property p_retry_woken;
    @(posedge i_clk) disable iff (!i_rst_n) (i_retry_take & ~woken_r) == '0;
  endproperty

  a_states :
  assert property (p_states);
  a_alloc_free_entry :
  assert property (p_alloc_free_entry);
  a_commit_pending :
  assert property (p_commit_pending);
  a_link_queued :
  assert property (p_link_queued);
  a_retry_woken :
  assert property (p_retry_woken);

endmodule
