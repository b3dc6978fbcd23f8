module dcb_link_tx_props
  import dcb_pkg::*;
#(
    localparam int unsigned AGE_W   = 8,
    localparam int unsigned MSG_W   = $bits(msg_hdr_t),
    localparam int unsigned TDAT_W  = $bits(tx_dat_t),
    localparam int unsigned CFG_W   = $bits(pool_cfg_t),
    localparam int unsigned TYPES_W = NUM_CREDIT_TYPES * POOL_CNT_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_up,
    input logic i_drain,
    input logic i_log_closed,
    input logic i_tick,
    input logic [AGE_W-1:0] i_tick_count,
    input logic [CRD_RET_W-1:0] i_crd_ret,
    input logic [CFG_W-1:0] i_pool_cfg,

    input logic i_req_valid,
    input logic [MSG_W-1:0] i_req,
    input logic i_snp_valid,
    input logic [MSG_W-1:0] i_snp,
    input logic i_rsp_valid,
    input logic [MSG_W-1:0] i_rsp,
    input logic i_dat_out_valid,
    input logic [TDAT_W-1:0] i_dat_out,
    input logic i_dat_in_valid,
    input logic [TDAT_W-1:0] i_dat_in
);

  logic flit_valid;
  pool_cnt_t [NUM_CREDIT_TYPES-1:0] count;
  pool_cnt_t [NUM_CREDIT_TYPES-1:0] size;
  logic [NUM_CREDIT_TYPES-1:0][DCOUNT_W-1:0] used;
  logic [NUM_CREDIT_TYPES-1:0] excess;
  logic timeout_found;
  logic excess_held;
  logic timeout_held;
  logic timeout_sent;

  dcb_link_tx_harness u_harness (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_link_up      (i_link_up),
      .i_drain        (i_drain),
      .i_log_closed   (i_log_closed),
      .i_tick         (i_tick),
      .i_tick_count   (i_tick_count),
      .i_crd_ret      (i_crd_ret),
      .i_pool_cfg     (i_pool_cfg),
      .i_req_valid    (i_req_valid),
      .i_req          (i_req),
      .i_snp_valid    (i_snp_valid),
      .i_snp          (i_snp),
      .i_rsp_valid    (i_rsp_valid),
      .i_rsp          (i_rsp),
      .i_dat_out_valid(i_dat_out_valid),
      .i_dat_out      (i_dat_out),
      .i_dat_in_valid (i_dat_in_valid),
      .i_dat_in       (i_dat_in),
      .o_flit_valid   (flit_valid),
      .o_count        (count),
      .o_size         (size),
      .o_used         (used),
      .o_excess       (excess),
      .o_timeout_found(timeout_found),
      .o_excess_held  (excess_held),
      .o_timeout_held (timeout_held),
      .o_timeout_sent (timeout_sent)
  );

  logic checking_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) checking_r <= 1'b1;
  end

  // the far pool sizes hold still after the first cycle
  logic [CFG_W-1:0] cfg_r;
  logic cfg_seen_r = 1'b0;

  always_ff @(posedge i_clk) begin
    cfg_r <= i_pool_cfg;
    cfg_seen_r <= 1'b1;
  end

  // A credit timeout found with reset high in that cycle and the next leaves as
  // a record in the cycle after. The cover wants the record granted at a closed
  // log while an excess record is held beside it.
  logic timeout_r = 1'b0;
  logic timeout_rr = 1'b0;
  logic closed_beside_excess_r = 1'b0;

  always_ff @(posedge i_clk) begin
    timeout_r <= i_rst_n && timeout_found;
    timeout_rr <= i_rst_n && timeout_r;
    closed_beside_excess_r <= i_rst_n && i_log_closed && timeout_held && excess_held;
  end

  logic cfg_stable;
  logic [NUM_CREDIT_TYPES-1:0] within_size;
  logic [NUM_CREDIT_TYPES-1:0] spend_held;
  logic [NUM_CREDIT_TYPES-1:0] spend_nonzero;

  assign cfg_stable = !cfg_seen_r || (i_pool_cfg == cfg_r);

  always_comb begin
    for (int t = 0; t < NUM_CREDIT_TYPES; t++) begin
      within_size[t]   = count[t] <= size[t];
      spend_held[t]    = POOL_CNT_W'(used[t]) <= count[t];
      spend_nonzero[t] = (used[t] == '0) || (count[t] != '0);
    end
  end

`ifdef VERILATOR
  m_cfg_stable :
  assume property (@(posedge i_clk) cfg_stable);

  for (genvar t = 0; t < NUM_CREDIT_TYPES; t++) begin : g_type
    a_within_size :
    assert property (@(posedge i_clk) disable iff (!checking_r) count[t] <= size[t]);
    a_spend_held :
    assert property (@(posedge i_clk) disable iff (!checking_r) used[t] != '0 |-> spend_held[t]);
    a_spend_nonzero :
    assert property (@(posedge i_clk) disable iff (!checking_r)
        count[t] == '0 |-> used[t] == '0);
  end

  a_timeout_sent :
  assert property (@(posedge i_clk) disable iff (!checking_r || !i_rst_n)
      timeout_found |=> ##1 timeout_sent);
`else
  always_comb assume (cfg_stable);

  always_ff @(posedge i_clk) begin
    if (checking_r) begin
      a_within_size : assert (within_size == '1);
      a_spend_held : assert (spend_held == '1);
      a_spend_nonzero : assert (spend_nonzero == '1);
      a_timeout_sent : assert (!timeout_rr || timeout_sent);
      c_spend_req : cover (used[CRD_REQ] != '0);
      c_spend_dat : cover (used[CRD_DAT] != '0);
      c_full : cover (count[CRD_SHARED] == size[CRD_SHARED] && size[CRD_SHARED] != '0);
      c_timeout_closed : cover (closed_beside_excess_r && timeout_sent);
    end
  end
`endif

endmodule
