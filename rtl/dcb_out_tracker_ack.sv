module dcb_out_tracker_ack #(
    parameter  int unsigned DEPTH = 32,
    localparam int unsigned IDX_W = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // allocation of the offered entry
    input logic i_take,

    // local CompAck
    input logic             i_free_valid,
    input logic [IDX_W-1:0] i_free_idx,

    output logic             o_next_valid,
    output logic [IDX_W-1:0] o_next_idx,
    output logic [DEPTH-1:0] o_live
);

  logic [DEPTH-1:0] live_r;
  logic             next_valid_r;
  logic [IDX_W-1:0] next_idx_r;

  // lowest free entry other than the one offered
  logic [DEPTH-1:0] candidate;
  logic             pick_any;
  logic [IDX_W-1:0] pick_idx;
  logic             load_next;

  always_comb begin
    candidate = ~live_r;
    if (next_valid_r) candidate[next_idx_r] = 1'b0;
  end

  always_comb begin
    pick_idx = '0;
    for (int i = DEPTH - 1; i >= 0; i--) begin
      if (candidate[i]) pick_idx = IDX_W'(i);
    end
  end

  assign pick_any  = |candidate;
  assign load_next = !next_valid_r || i_take;

  // table state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r       <= '0;
      next_valid_r <= 1'b1;
      next_idx_r   <= '0;
    end else begin
      if (i_take) live_r[next_idx_r] <= 1'b1;
      if (i_free_valid) live_r[i_free_idx] <= 1'b0;
      if (load_next) begin
        next_valid_r <= pick_any || i_free_valid;
        next_idx_r   <= pick_any ? pick_idx : i_free_idx;
      end
    end
  end

  assign o_next_valid = next_valid_r;
  assign o_next_idx   = next_idx_r;
  assign o_live       = live_r;

  // assertions
  property p_take_valid;
    @(posedge i_clk) disable iff (!i_rst_n) i_take |-> next_valid_r;
  endproperty

  property p_next_free;
    @(posedge i_clk) disable iff (!i_rst_n) next_valid_r |-> !live_r[next_idx_r];
  endproperty

  property p_free_live;
    @(posedge i_clk) disable iff (!i_rst_n) i_free_valid |-> live_r[i_free_idx];
  endproperty

  property p_free_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_free_valid |-> (32'(i_free_idx) < DEPTH);
  endproperty

  a_take_valid :
  assert property (p_take_valid);
  a_next_free :
  assert property (p_next_free);
  a_free_live :
  assert property (p_free_live);
  a_free_in_range :
  assert property (p_free_in_range);

endmodule
