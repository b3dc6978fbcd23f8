module dcb_out_tracker_alloc #(
    parameter  int unsigned DEPTH = 128,
    localparam int unsigned IDX_W = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // entries that are free and have a generation left
    input logic [DEPTH-1:0] i_avail,

    // the allocation takes the offered entry this cycle
    input logic i_take,

    // entry freeing this cycle, offered when no other is ready, and whether
    // its free reaches the conflict unit only in the next cycle
    input logic             i_bypass_valid,
    input logic [IDX_W-1:0] i_bypass_idx,
    input logic             i_bypass_hold,

    output logic             o_next_valid,
    output logic [IDX_W-1:0] o_next_idx
);

  // The offer is held in a register so that the request port sees a
  // registered valid, and the staged pick refills it. The entry in the offer
  // register is kept out of the pick until it is taken.
  logic             next_valid_r;
  logic [IDX_W-1:0] next_idx_r;
  logic [DEPTH-1:0] reserved;
  logic [DEPTH-1:0] candidate;
  logic             pick_valid;
  logic [IDX_W-1:0] pick_idx;
  logic             load_next;

  always_comb begin
    reserved = '0;
    if (next_valid_r) reserved[next_idx_r] = 1'b1;
  end

  assign candidate = i_avail & ~reserved;

  dcb_pick_staged #(
      .DEPTH(DEPTH)
  ) u_pick (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_bits (candidate),
      .o_valid(pick_valid),
      .o_idx  (pick_idx)
  );

  assign load_next = !next_valid_r || i_take;

  // reset offers entry 0, so a request in the first cycle after reset is taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_valid_r <= 1'b1;
      next_idx_r   <= '0;
    end else if (load_next) begin
      next_valid_r <= pick_valid || i_bypass_valid;
      next_idx_r   <= pick_valid ? pick_idx : i_bypass_idx;
    end
  end

  // The conflict unit sees a free one cycle after the update, so an entry
  // offered straight from such a free is held back for that cycle. Its next
  // lookup would otherwise meet the free in the conflict table.
  logic bypass_hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) bypass_hold_r <= 1'b0;
    else bypass_hold_r <= load_next && !pick_valid && i_bypass_valid && i_bypass_hold;
  end

  assign o_next_valid = next_valid_r && !bypass_hold_r;
  assign o_next_idx   = next_idx_r;

  // assertions
  property p_next_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) next_valid_r |-> (32'(next_idx_r) < DEPTH);
  endproperty

  property p_next_avail;
    @(posedge i_clk) disable iff (!i_rst_n) next_valid_r |-> i_avail[next_idx_r];
  endproperty

  property p_take_valid;
    @(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_next_valid;
  endproperty

  property p_pick_apart;
    @(posedge i_clk) disable iff (!i_rst_n) pick_valid && next_valid_r |-> pick_idx != next_idx_r;
  endproperty

  property p_bypass_not_avail;
    @(posedge i_clk) disable iff (!i_rst_n) i_bypass_valid |-> !candidate[i_bypass_idx];
  endproperty

  a_next_in_range :
  assert property (p_next_in_range);
  a_next_avail :
  assert property (p_next_avail);
  a_take_valid :
  assert property (p_take_valid);
  a_pick_apart :
  assert property (p_pick_apart);
  a_bypass_not_avail :
  assert property (p_bypass_not_avail);

endmodule
