module dcb_out_tracker_answer #(
    parameter  int unsigned DEPTH       = 128,
    localparam int unsigned IDX_W       = $clog2(DEPTH),
    localparam int unsigned GROUP_W     = 16,
    localparam int unsigned SUB_W       = $clog2(GROUP_W),
    localparam int unsigned NUM_GROUPS  = (DEPTH + GROUP_W - 1) / GROUP_W,
    localparam int unsigned GROUP_IDX_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // entries that owe their requester a local answer
    input logic [DEPTH-1:0] i_set,
    input logic [DEPTH-1:0] i_set_comp,

    // one answer at a time, Comp or else ErrResp
    output logic             o_valid,
    input  logic             i_ready,
    output logic [IDX_W-1:0] o_idx,
    output logic             o_comp,

    // answer owed and not yet taken
    output logic [DEPTH-1:0] o_pending
);

  localparam int unsigned PAD_DEPTH = NUM_GROUPS * GROUP_W;

  logic [      DEPTH-1:0]            flag_r;
  logic [      DEPTH-1:0]            comp_r;
  logic                              out_valid_r;
  logic [      IDX_W-1:0]            out_idx_r;
  logic                              out_comp_r;
  logic                              load;

  // lowest flag per group, then lowest group
  logic [  PAD_DEPTH-1:0]            flags;
  logic [ NUM_GROUPS-1:0]            group_any;
  logic [ NUM_GROUPS-1:0][SUB_W-1:0] group_first;
  logic                              pick_any;
  logic [GROUP_IDX_W-1:0]            pick_group;
  logic [      IDX_W-1:0]            pick_idx;

  always_comb begin
    flags = '0;
    flags[DEPTH-1:0] = flag_r;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_any[g]   = |flags[g*GROUP_W+:GROUP_W];
      group_first[g] = '0;
      for (int b = GROUP_W - 1; b >= 0; b--) begin
        if (flags[g*GROUP_W+b]) group_first[g] = SUB_W'(b);
      end
    end
    pick_group = '0;
    for (int g = NUM_GROUPS - 1; g >= 0; g--) begin
      if (group_any[g]) pick_group = GROUP_IDX_W'(g);
    end
  end

  assign pick_any = |group_any;
  assign pick_idx = IDX_W'({pick_group, group_first[pick_group]});
  assign load     = pick_any && (!out_valid_r || i_ready);

  // flags clear as their answer moves to the output register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flag_r      <= '0;
      out_valid_r <= 1'b0;
    end else begin
      for (int e = 0; e < DEPTH; e++) begin
        if (i_set[e]) flag_r[e] <= 1'b1;
        else if (load && (pick_idx == IDX_W'(e))) flag_r[e] <= 1'b0;
      end
      if (load) out_valid_r <= 1'b1;
      else if (i_ready) out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < DEPTH; e++) begin
      if (i_set[e]) comp_r[e] <= i_set_comp[e];
    end
    if (load) begin
      out_idx_r  <= pick_idx;
      out_comp_r <= comp_r[pick_idx];
    end
  end

  assign o_valid = out_valid_r;
  assign o_idx   = out_idx_r;
  assign o_comp  = out_comp_r;

  always_comb begin
    o_pending = flag_r;
    if (out_valid_r) o_pending[out_idx_r] = 1'b1;
  end

  // assertions
  property p_set_once;
    @(posedge i_clk) disable iff (!i_rst_n) (i_set & o_pending) == '0;
  endproperty

  property p_out_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid && !i_ready |=> o_valid && $stable(
        o_idx
    ) && $stable(
        o_comp
    );
  endproperty

  a_set_once :
  assert property (p_set_once);
  a_out_stable :
  assert property (p_out_stable);

endmodule
