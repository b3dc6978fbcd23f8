module dcb_pick_staged #(
    parameter  int unsigned DEPTH       = 128,
    localparam int unsigned IDX_W       = $clog2(DEPTH),
    localparam int unsigned GROUP_W     = 16,
    localparam int unsigned SUB_W       = $clog2(GROUP_W),
    localparam int unsigned NUM_GROUPS  = (DEPTH + GROUP_W - 1) / GROUP_W,
    localparam int unsigned GROUP_IDX_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [DEPTH-1:0] i_bits,

    output logic             o_valid,
    output logic [IDX_W-1:0] o_idx
);

  localparam int unsigned PAD_DEPTH = NUM_GROUPS * GROUP_W;

  logic [ PAD_DEPTH-1:0]            bits_pad;
  logic [NUM_GROUPS-1:0]            group_any_r;
  logic [NUM_GROUPS-1:0][SUB_W-1:0] group_low_r;

  assign bits_pad = PAD_DEPTH'(i_bits);

  // stage 2: lowest group holding a candidate
  logic [GROUP_IDX_W-1:0] pick_group;

  always_comb begin
    pick_group = '0;
    for (int g = NUM_GROUPS - 1; g >= 0; g--) begin
      if (group_any_r[g]) pick_group = GROUP_IDX_W'(g);
    end
  end

  assign o_valid = |group_any_r;
  assign o_idx   = IDX_W'({pick_group, group_low_r[pick_group]});

  // stage 1: lowest candidate per group
  // The offer of this cycle is still set in i_bits, so it is held back from
  // the next summary whether or not it is taken. An offer not taken returns
  // one cycle later.
  logic [NUM_GROUPS-1:0]            group_any_nxt;
  logic [NUM_GROUPS-1:0][SUB_W-1:0] group_low_nxt;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      logic [GROUP_W-1:0] candidate;
      candidate = bits_pad[g*GROUP_W+:GROUP_W];
      if (o_valid && (pick_group == GROUP_IDX_W'(g))) candidate[group_low_r[g]] = 1'b0;
      group_any_nxt[g] = |candidate;
      group_low_nxt[g] = '0;
      for (int b = GROUP_W - 1; b >= 0; b--) begin
        if (candidate[b]) group_low_nxt[g] = SUB_W'(b);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_any_r <= '0;
      group_low_r <= '0;
    end else begin
      group_any_r <= group_any_nxt;
      group_low_r <= group_low_nxt;
    end
  end

  // assertions
  property p_offer_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid |-> (32'(o_idx) < DEPTH);
  endproperty

  property p_offer_set;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid |-> bits_pad[o_idx];
  endproperty

  a_offer_in_range :
  assert property (p_offer_in_range);
  a_offer_set :
  assert property (p_offer_set);

endmodule
