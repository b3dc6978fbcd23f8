module dcb_link_rx_credit
  import dcb_pkg::*;
#(
    localparam int unsigned CNT_W = 5
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_up,

    // pool state per credit type
    input pool_cnt_t [NUM_CREDIT_TYPES-1:0]            i_cap,
    input pool_cnt_t [NUM_CREDIT_TYPES-1:0]            i_free,
    input logic      [NUM_CREDIT_TYPES-1:0][CNT_W-1:0] i_release,
    input logic      [NUM_CREDIT_TYPES-1:0][CNT_W-1:0] i_parsed,
    input logic                                        i_empty,

    // running count of a header flit
    input logic                          i_rc_valid,
    input credit_type_e                  i_rc_type,
    input logic         [RC_COUNT_W-1:0] i_rc_count,

    output logic                 o_granted,
    output logic [CRD_RET_W-1:0] o_crd_ret
);

  localparam int unsigned PEND_W = POOL_CNT_W + 1;
  localparam logic [PEND_W-1:0] RET_MAX = PEND_W'((1 << CRD_CNT_W) - 1);

  logic                                                granted_r;
  logic         [NUM_CREDIT_TYPES-1:0][    PEND_W-1:0] pend_r;
  logic         [NUM_CREDIT_TYPES-1:0][RC_COUNT_W-1:0] count_r;
  logic                                                lost_valid_r;
  credit_type_e                                        lost_type_r;
  logic         [      RC_COUNT_W-1:0]                 lost_diff_r;
  logic         [       CRD_RET_W-1:0]                 ret_r;

  // credits lost unparsed, clamped to those the sender still holds
  logic         [NUM_CREDIT_TYPES-1:0][    PEND_W-1:0] lost;
  logic         [NUM_CREDIT_TYPES-1:0][    PEND_W-1:0] outstanding;
  logic         [NUM_CREDIT_TYPES-1:0][RC_COUNT_W-1:0] count_nxt;
  logic         [NUM_CREDIT_TYPES-1:0][    PEND_W-1:0] ret;

  always_comb begin
    for (int t = 0; t < NUM_CREDIT_TYPES; t++) begin
      outstanding[t] = (PEND_W'(i_free[t]) > pend_r[t]) ? PEND_W'(i_free[t]) - pend_r[t] : '0;
      lost[t] = '0;
      if (granted_r && lost_valid_r && (lost_type_r == credit_type_e'(t))) begin
        lost[t] = (PEND_W'(lost_diff_r) < outstanding[t]) ? PEND_W'(lost_diff_r) : outstanding[t];
      end
      count_nxt[t] = count_r[t] + RC_COUNT_W'(i_parsed[t]) + RC_COUNT_W'(lost[t]);
      ret[t] = (pend_r[t] < RET_MAX) ? pend_r[t] : RET_MAX;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_up) begin
      granted_r    <= 1'b0;
      pend_r       <= '0;
      count_r      <= '0;
      lost_valid_r <= 1'b0;
      lost_type_r  <= CRD_REQ;
      lost_diff_r  <= '0;
      ret_r        <= '0;
    end else begin
      count_r <= count_nxt;
      for (int t = 0; t < NUM_CREDIT_TYPES; t++) begin
        // releases of entries left from before the link came up return nothing
        if (granted_r) pend_r[t] <= pend_r[t] - ret[t] + PEND_W'(i_release[t]) + lost[t];
        else if (i_empty) pend_r[t] <= PEND_W'(i_cap[t]);
        ret_r[t*CRD_CNT_W+:CRD_CNT_W] <= CRD_CNT_W'(ret[t]);
      end
      if (!granted_r && i_empty) granted_r <= 1'b1;

      lost_valid_r <= i_rc_valid && (32'(i_rc_type) < NUM_CREDIT_TYPES);
      lost_type_r  <= i_rc_type;
      if (32'(i_rc_type) < NUM_CREDIT_TYPES) lost_diff_r <= i_rc_count - count_nxt[i_rc_type];
    end
  end

  assign o_crd_ret = ret_r;
  assign o_granted = granted_r;

  // assertions
  logic [NUM_CREDIT_TYPES-1:0] pend_in_range;

  always_comb begin
    for (int t = 0; t < NUM_CREDIT_TYPES; t++) begin
      pend_in_range[t] = (pend_r[t] <= PEND_W'(i_cap[t]));
    end
  end

  property p_pend_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) pend_in_range == '1;
  endproperty

  property p_no_return_before_grant;
    @(posedge i_clk) disable iff (!i_rst_n) !granted_r |-> pend_r == '0;
  endproperty

  a_pend_in_range :
  assert property (p_pend_in_range);
  a_no_return_before_grant :
  assert property (p_no_return_before_grant);

endmodule
