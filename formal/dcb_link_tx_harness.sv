module dcb_link_tx_harness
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
    input logic [TDAT_W-1:0] i_dat_in,

    output logic o_flit_valid,
    output logic [TYPES_W-1:0] o_count,
    output logic [TYPES_W-1:0] o_size,
    output logic [NUM_CREDIT_TYPES*DCOUNT_W-1:0] o_used,
    output logic [NUM_CREDIT_TYPES-1:0] o_excess,
    output logic o_timeout_found,
    output logic o_excess_held,
    output logic o_timeout_held,
    output logic o_timeout_sent
);

  logic err_valid;
  err_rec_t err;

  dcb_link_tx #(
      .QUEUE_DEPTH(4),
      .DATA_DEPTH (8)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_link_up      (i_link_up),
      .i_drain        (i_drain),
      .i_log_closed   (i_log_closed),
      .o_idle         (),
      .i_tick         (i_tick),
      .i_tick_count   (i_tick_count),
      .o_flit_valid   (o_flit_valid),
      .o_flit         (),
      .i_crd_ret      (i_crd_ret),
      .i_pool_cfg     (pool_cfg_t'(i_pool_cfg)),
      .i_req_valid    (i_req_valid),
      .o_req_ready    (),
      .i_req          (msg_hdr_t'(i_req)),
      .i_req_check    ('0),
      .o_req_report   (),
      .i_snp_valid    (i_snp_valid),
      .o_snp_ready    (),
      .i_snp          (msg_hdr_t'(i_snp)),
      .i_rsp_valid    (i_rsp_valid),
      .o_rsp_ready    (),
      .i_rsp          (msg_hdr_t'(i_rsp)),
      .i_dat_out_valid(i_dat_out_valid),
      .o_dat_out_ready(),
      .i_dat_out      (tx_dat_t'(i_dat_out)),
      .i_dat_in_valid (i_dat_in_valid),
      .o_dat_in_ready (),
      .i_dat_in       (tx_dat_t'(i_dat_in)),
      .o_sent_valid   (),
      .o_sent         (),
      .o_err_valid    (err_valid),
      .o_err          (err),
      .o_err_lost     ()
  );

  always_comb begin
    o_count  = u_dut.u_credit.count_r;
    o_size   = u_dut.u_credit.size;
    o_used   = u_dut.used;
    o_excess = u_dut.u_credit.excess_nxt;
    o_timeout_found = u_dut.credit_timeout != '0;
    o_excess_held = u_dut.event_pending[NUM_CREDIT_TYPES-1:0] != '0;
    o_timeout_held = u_dut.event_pending[NUM_CREDIT_TYPES+:NUM_HDR_CLASSES+1] != '0;
    o_timeout_sent = err_valid && (err.cause == ERR_CREDIT_TIMEOUT);
  end

endmodule
