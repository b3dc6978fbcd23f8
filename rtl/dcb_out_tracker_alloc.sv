module dcb_out_tracker_alloc #(
    parameter  int unsigned DEPTH       = 128,
    localparam int unsigned IDX_W       = $clog2(DEPTH),
    localparam int unsigned GROUP_W     = 16,
    localparam int unsigned SUB_W       = $clog2(GROUP_W),
    localparam int unsigned NUM_GROUPS  = (DEPTH + GROUP_W - 1) / GROUP_W,
    localparam int unsigned GROUP_IDX_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // entries that are free and have a generation left
    input logic [DEPTH-1:0] i_avail,

    // the allocation takes the offered entry this cycle
    input logic i_take,

    // entry freeing this cycle, offered when no other is ready
    input logic             i_bypass_valid,
    input logic [IDX_W-1:0] i_bypass_idx,

    output logic             o_next_valid,
    output logic [IDX_W-1:0] o_next_idx
);

  localparam int unsigned PAD_DEPTH = NUM_GROUPS * GROUP_W;

  logic                             next_valid_r;
  logic [     IDX_W-1:0]            next_idx_r;
  logic [NUM_GROUPS-1:0]            group_valid_r;
  logic [NUM_GROUPS-1:0][SUB_W-1:0] group_sub_r;

  // candidates, with the offered entry held back
  logic [ PAD_DEPTH-1:0]            reserved;
  logic [ PAD_DEPTH-1:0]            candidate;

  always_comb begin
    reserved = '0;
    if (next_valid_r) reserved[next_idx_r] = 1'b1;
  end

  assign candidate = PAD_DEPTH'(i_avail) & ~reserved;

  // stage 1: lowest and highest candidate per group
  logic [NUM_GROUPS-1:0]            group_any;
  logic [NUM_GROUPS-1:0][SUB_W-1:0] group_first;
  logic [NUM_GROUPS-1:0][SUB_W-1:0] group_last;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_any[g]   = |candidate[g*GROUP_W+:GROUP_W];
      group_first[g] = '0;
      group_last[g]  = '0;
      for (int b = GROUP_W - 1; b >= 0; b--) begin
        if (candidate[g*GROUP_W+b]) group_first[g] = SUB_W'(b);
      end
      for (int b = 0; b < GROUP_W; b++) begin
        if (candidate[g*GROUP_W+b]) group_last[g] = SUB_W'(b);
      end
    end
  end

  // stage 2: lowest group with a candidate
  logic                   pick_any;
  logic [GROUP_IDX_W-1:0] pick_group;
  logic [      IDX_W-1:0] pick_idx;
  logic                   load_next;
  logic                   pick_load;

  always_comb begin
    pick_group = '0;
    for (int g = NUM_GROUPS - 1; g >= 0; g--) begin
      if (group_valid_r[g]) pick_group = GROUP_IDX_W'(g);
    end
  end

  assign pick_any  = |group_valid_r;
  assign pick_idx  = IDX_W'({pick_group, group_sub_r[pick_group]});
  assign load_next = !next_valid_r || i_take;
  assign pick_load = load_next && pick_any;

  // the group summary lags the offer by one cycle, so the group just picked
  // from falls back to its highest entry (or keeps its lowest when that was
  // not the one picked) to avoid offering one entry twice
  logic [NUM_GROUPS-1:0]            group_valid_nxt;
  logic [NUM_GROUPS-1:0][SUB_W-1:0] group_sub_nxt;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_valid_nxt[g] = group_any[g];
      group_sub_nxt[g]   = group_first[g];
      if (pick_load && (pick_group == GROUP_IDX_W'(g)) && (group_first[g] == group_sub_r[g])) begin
        group_valid_nxt[g] = group_first[g] != group_last[g];
        group_sub_nxt[g]   = group_last[g];
      end
    end
  end

  // summary reset matches all entries free with entry 0 offered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_valid_r <= 1'b1;
      next_idx_r   <= '0;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        group_valid_r[g] <= 1'b1;
        group_sub_r[g]   <= (g == 0) ? SUB_W'(1) : '0;
      end
    end else begin
      group_valid_r <= group_valid_nxt;
      group_sub_r   <= group_sub_nxt;
      if (load_next) begin
        next_valid_r <= pick_any || i_bypass_valid;
        next_idx_r   <= pick_any ? pick_idx : i_bypass_idx;
      end
    end
  end

  assign o_next_valid = next_valid_r;
  assign o_next_idx   = next_idx_r;

  // assertions
  property p_next_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) next_valid_r |-> (32'(next_idx_r) < DEPTH);
  endproperty

  property p_next_avail;
    @(posedge i_clk) disable iff (!i_rst_n) next_valid_r |-> i_avail[next_idx_r];
  endproperty

  property p_take_valid;
    @(posedge i_clk) disable iff (!i_rst_n) i_take |-> next_valid_r;
  endproperty

  property p_summary_exact;
    @(posedge i_clk) disable iff (!i_rst_n) pick_any |-> candidate[pick_idx];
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
  a_summary_exact :
  assert property (p_summary_exact);
  a_bypass_not_avail :
  assert property (p_bypass_not_avail);

endmodule
