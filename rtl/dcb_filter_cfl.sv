module dcb_filter_cfl
  import dcb_pkg::*;
  import dcb_conflict_pkg::*;
  import dcb_filter_pkg::*;
#(
    parameter  int unsigned TRACKER_DEPTH = TRACKER_DEPTH_DEFAULT,
    parameter  int unsigned LINE_W        = LINE_MAX_W,
    localparam int unsigned ENTRY_W       = $clog2(TRACKER_DEPTH),
    localparam int unsigned SNOOPS        = SNOOP_TRACKER_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,

    // filter side
    input  logic                  i_cfl_req_valid,
    output logic                  o_cfl_req_ready,
    input  cfl_req_t              i_cfl_req,
    output logic                  o_cfl_res_valid,
    output cfl_res_t              o_cfl_res,
    input  logic     [SNOOPS-1:0] i_cfl_freed,

    // conflict unit port B, filter half
    output logic                     o_bf_valid,
    input  logic                     i_bf_ready,
    output snoop_idx_t               o_bf_entry,
    output logic                     o_bf_back_inv,
    output logic       [ LINE_W-1:0] o_bf_addr,
    output logic                     o_room_st,
    input  logic                     i_res_valid,
    input  look_kind_e               i_res_kind,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [ENTRY_W-1:0] i_res_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input  outcome_e                 i_res_outcome,
    input  snoop_idx_t               i_res_join,
    input  logic                     i_res_keep,
    output logic                     o_st_alloc_valid,
    output snoop_idx_t               o_st_alloc_entry,
    output logic       [ LINE_W-1:0] o_st_alloc_addr,
    output logic       [ SNOOPS-1:0] o_st_free
);

  // a snoop before a read is registered without a lookup and always proceeds
  logic       before_read;
  logic       br_valid_r;
  snoop_idx_t br_entry_r;
  logic       lookup_res;
  logic       br_take;

  assign before_read      = i_cfl_req.kind == CK_BEFORE_READ;
  assign br_take          = i_cfl_req_valid && before_read && !br_valid_r;
  assign o_cfl_req_ready  = before_read ? !br_valid_r : i_bf_ready;
  assign o_bf_valid       = i_cfl_req_valid && !before_read;
  assign o_bf_entry       = i_cfl_req.entry;
  assign o_bf_back_inv    = i_cfl_req.kind == CK_BACK_INVAL;
  assign o_bf_addr        = LINE_W'(i_cfl_req.addr);
  assign o_room_st        = 1'b1;
  assign o_st_alloc_valid = br_take;
  assign o_st_alloc_entry = i_cfl_req.entry;
  assign o_st_alloc_addr  = LINE_W'(i_cfl_req.addr);

  // Frees leave the snoop tracker from a register and reach the conflict unit a cycle
  // late, which breaks the loop from a result through the snoop tracker's next state back
  // into the lookup stage. An entry is never offered for a new lookup in the cycle after
  // it frees.
  assign o_st_free = i_cfl_freed;

  // waits are repeated inside the conflict unit, and only final results go back
  assign lookup_res = i_res_valid && (i_res_outcome != OUTCOME_WAIT)
                      && ((i_res_kind == LOOK_HOME_SNP) || (i_res_kind == LOOK_BACK_INV));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) br_valid_r <= 1'b0;
    else if (br_take) br_valid_r <= 1'b1;
    else if (!lookup_res) br_valid_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (br_take) br_entry_r <= i_cfl_req.entry;
  end

  // results are registered here, so the conflict unit's stage 2 ends at this boundary
  logic     res_valid_r;
  cfl_res_t res_r;
  cfl_res_t res;

  always_comb begin
    if (lookup_res) begin
      res = '{
          entry: snoop_idx_t'(i_res_entry),
          outcome: (i_res_outcome == OUTCOME_JOIN) ? CRES_JOIN : CRES_PROCEED,
          join_entry: i_res_join,
          keep_grant: i_res_keep
      };
    end else begin
      res = '{entry: br_entry_r, outcome: CRES_PROCEED, join_entry: '0, keep_grant: 1'b0};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) res_valid_r <= 1'b0;
    else res_valid_r <= lookup_res || br_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (lookup_res || br_valid_r) res_r <= res;
  end

  assign o_cfl_res_valid = res_valid_r;
  assign o_cfl_res       = res_r;

  // assertions
  property p_br_held;
    @(posedge i_clk) disable iff (!i_rst_n) br_valid_r && lookup_res |=> br_valid_r;
  endproperty

  a_br_held :
  assert property (p_br_held);

endmodule
