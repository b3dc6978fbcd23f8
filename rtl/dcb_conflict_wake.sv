module dcb_conflict_wake #(
    parameter  int unsigned DEPTH = 128,
    parameter  int unsigned MARKS = 2,
    localparam int unsigned IDX_W = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // an entry of this table recorded as a blocker
    input logic [MARKS-1:0]            i_mark_valid,
    input logic [MARKS-1:0][IDX_W-1:0] i_mark_idx,

    // entries freed this cycle
    input logic [DEPTH-1:0] i_free,

    // one freed blocker a cycle
    output logic             o_wake_valid,
    output logic [IDX_W-1:0] o_wake_idx
);

  logic [MARKS-1:0]            mark_valid_r;
  logic [MARKS-1:0][IDX_W-1:0] mark_idx_r;
  logic [DEPTH-1:0]            free_r;
  logic [DEPTH-1:0]            waited_r;
  logic [DEPTH-1:0]            pending_r;
  logic [DEPTH-1:0]            mark_vec;
  logic [DEPTH-1:0]            waited_now;
  logic [DEPTH-1:0]            pending_first;
  logic                        pick_valid;
  logic [IDX_W-1:0]            pick_idx;
  logic                        wake_valid_r;
  logic [IDX_W-1:0]            wake_idx_r;

  // Marks and frees are registered together, so a blocker freed in the cycle
  // its waiter is recorded still finds the mark one cycle later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_valid_r <= '0;
      free_r       <= '0;
    end else begin
      mark_valid_r <= i_mark_valid;
      free_r       <= i_free;
    end
  end

  always_ff @(posedge i_clk) begin
    mark_idx_r <= i_mark_idx;
  end

  always_comb begin
    mark_vec = '0;
    for (int m = 0; m < MARKS; m++) begin
      if (mark_valid_r[m]) mark_vec[mark_idx_r[m]] = 1'b1;
    end
  end

  assign waited_now = waited_r | mark_vec;

  dcb_pick_first #(
      .WIDTH(DEPTH)
  ) u_first (
      .i_bits (pending_r),
      .o_valid(pick_valid),
      .o_first(pending_first)
  );

  dcb_pick_encode #(
      .WIDTH(DEPTH)
  ) u_encode (
      .i_one_hot(pending_first),
      .o_idx    (pick_idx)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waited_r     <= '0;
      pending_r    <= '0;
      wake_valid_r <= 1'b0;
      wake_idx_r   <= '0;
    end else begin
      waited_r     <= waited_now & ~free_r;
      pending_r    <= (pending_r & ~pending_first) | (free_r & waited_now);
      wake_valid_r <= pick_valid;
      wake_idx_r   <= pick_idx;
    end
  end

  assign o_wake_valid = wake_valid_r;
  assign o_wake_idx   = wake_idx_r;

  // assertions
  property p_mark_in_range;
    @(posedge i_clk) disable iff (!i_rst_n)
      (!i_mark_valid[0] || (32'(i_mark_idx[0]) < DEPTH))
      && (!i_mark_valid[MARKS-1] || (32'(i_mark_idx[MARKS-1]) < DEPTH));
  endproperty

  a_mark_in_range :
  assert property (p_mark_in_range);

endmodule
