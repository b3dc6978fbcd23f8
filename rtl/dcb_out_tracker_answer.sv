module dcb_out_tracker_answer
  import dcb_pkg::*;
#(
    parameter  int unsigned DEPTH = 128,
    localparam int unsigned IDX_W = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // entries that owe their requester a Comp or else an ErrResp
    input  logic    [DEPTH-1:0] i_set,
    input  logic    [DEPTH-1:0] i_set_comp,
    input  fab_id_t [DEPTH-1:0] i_requester,
    output logic    [DEPTH-1:0] o_pending,

    // answers given without an entry
    input  logic     i_at_once_valid,
    output logic     o_at_once_ready,
    input  fab_rsp_t i_at_once,

    // link responses
    input  logic     i_link_valid,
    output logic     o_link_taken,
    input  fab_rsp_t i_link,

    // owed answers leaving, and the entry they belong to
    output logic             o_answer_taken,
    output logic [IDX_W-1:0] o_answer_idx,

    // responses to local requesters
    output logic     o_rsp_valid,
    input  logic     i_rsp_ready,
    output fab_rsp_t o_rsp,

    output logic o_busy
);

  // owed answers
  logic     [DEPTH-1:0] flag_r;
  logic     [DEPTH-1:0] comp_r;
  logic                 offer_valid;
  logic     [IDX_W-1:0] offer_idx;
  logic                 answer_valid_r;
  logic     [IDX_W-1:0] answer_idx_r;
  fab_rsp_t             answer_r;
  logic                 answer_taken;
  logic                 load;

  dcb_pick_staged #(
      .DEPTH(DEPTH)
  ) u_pick (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_bits (flag_r),
      .o_valid(offer_valid),
      .o_idx  (offer_idx)
  );

  assign load = offer_valid && (!answer_valid_r || answer_taken);

  // flags clear as their answer moves to the output register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flag_r         <= '0;
      answer_valid_r <= 1'b0;
    end else begin
      for (int e = 0; e < DEPTH; e++) begin
        if (i_set[e]) flag_r[e] <= 1'b1;
        else if (load && (offer_idx == IDX_W'(e))) flag_r[e] <= 1'b0;
      end
      if (load) answer_valid_r <= 1'b1;
      else if (answer_taken) answer_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < DEPTH; e++) begin
      if (i_set[e]) comp_r[e] <= i_set_comp[e];
    end
    if (load) begin
      answer_r.opcode <= comp_r[offer_idx] ? FRSP_COMP : FRSP_ERR_RESP;
      answer_r.id     <= i_requester[offer_idx];
      answer_r.idx    <= '0;
      answer_idx_r    <= offer_idx;
    end
  end

  always_comb begin
    o_pending = flag_r;
    if (answer_valid_r) o_pending[answer_idx_r] = 1'b1;
  end

  assign o_answer_taken = answer_taken;
  assign o_answer_idx   = answer_idx_r;

  // at-once answers keep a registered ready toward the request port
  logic     at_once_valid;
  fab_rsp_t at_once;
  logic     at_once_taken;

  dcb_skid #(
      .WIDTH($bits(fab_rsp_t))
  ) u_at_once (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_at_once_valid),
      .o_ready(o_at_once_ready),
      .i_data (i_at_once),
      .o_valid(at_once_valid),
      .i_ready(at_once_taken),
      .o_data (at_once)
  );

  // Owed answers go first, and at-once answers and link responses take turns.
  // A drain owes an answer to every entry at once, and they must leave one per
  // cycle to meet the timeout bound, while a turn for each of the other two
  // sources would cut that to one in three.
  localparam int unsigned RSP_SOURCES = 3;
  localparam int unsigned SRC_AT_ONCE = 0;
  localparam int unsigned SRC_LINK = 1;
  localparam int unsigned SRC_ANSWER = 2;

  logic [RSP_SOURCES-1:0] rsp_req;
  logic [RSP_SOURCES-1:0] rsp_arb_req;
  logic [RSP_SOURCES-1:0] rsp_grant;
  logic [$clog2(RSP_SOURCES)-1:0] rsp_arb_idx;
  logic rsp_take;
  fab_rsp_t rsp_pick;
  logic spare_valid_r;
  fab_rsp_t spare_r;

  assign rsp_req[SRC_AT_ONCE] = at_once_valid;
  assign rsp_req[SRC_LINK]    = i_link_valid;
  assign rsp_req[SRC_ANSWER]  = answer_valid_r;
  assign rsp_arb_req = answer_valid_r ? RSP_SOURCES'(1 << SRC_ANSWER) : rsp_req;

  // A chosen response leaves its source whenever the spare is empty, and one
  // the fabric does not take waits in the spare. The fabric's ready then moves
  // only the spare, and the sources see a registered room.
  dcb_rr_arb #(
      .N(RSP_SOURCES)
  ) u_rsp_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (rsp_arb_req),
      .i_advance  (rsp_take),
      .o_grant    (rsp_grant),
      .o_grant_idx(rsp_arb_idx)
  );

  assign rsp_take = (rsp_req != '0) && !spare_valid_r;

  always_comb begin
    rsp_pick = i_link;
    if (rsp_grant[SRC_AT_ONCE]) rsp_pick = at_once;
    else if (rsp_grant[SRC_ANSWER]) rsp_pick = answer_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) spare_valid_r <= 1'b0;
    else if (spare_valid_r) spare_valid_r <= !i_rsp_ready;
    else spare_valid_r <= rsp_take && !i_rsp_ready;
  end

  always_ff @(posedge i_clk) begin
    if (!spare_valid_r) spare_r <= rsp_pick;
  end

  assign o_rsp_valid   = spare_valid_r || (rsp_req != '0);
  assign o_rsp         = spare_valid_r ? spare_r : rsp_pick;

  assign at_once_taken = rsp_take && rsp_grant[SRC_AT_ONCE];
  assign o_link_taken  = rsp_take && rsp_grant[SRC_LINK];
  assign answer_taken  = rsp_take && rsp_grant[SRC_ANSWER];

  assign o_busy = at_once_valid || answer_valid_r || (flag_r != '0) || spare_valid_r;

  // assertions
  property p_set_once;
    @(posedge i_clk) disable iff (!i_rst_n) (i_set & o_pending) == '0;
  endproperty

  property p_one_source;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        rsp_grant
    ) && ((rsp_req != '0) == (rsp_grant != '0));
  endproperty

  property p_rsp_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid && !i_rsp_ready |=> o_rsp_valid && $stable(
        o_rsp
    );
  endproperty

  property p_grant_index;
    @(posedge i_clk) disable iff (!i_rst_n) (rsp_grant != '0) |-> rsp_grant[rsp_arb_idx];
  endproperty

  a_set_once :
  assert property (p_set_once);
  a_one_source :
  assert property (p_one_source);
  a_rsp_stable :
  assert property (p_rsp_stable);
  a_grant_index :
  assert property (p_grant_index);

endmodule
