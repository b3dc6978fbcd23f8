module dcb_link_rx_harness
  import dcb_pkg::*;
#(
    localparam int unsigned CFG_W   = $bits(pool_cfg_t),
    localparam int unsigned TYPES_W = NUM_CREDIT_TYPES * POOL_CNT_W,
    localparam int unsigned KIDX_W  = 5,
    localparam int unsigned RING_W  = $clog2(DAT_POOL_DEPTH) + 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_up,
    input logic i_flush,
    input logic i_flit_valid,
    input logic [FLIT_W-1:0] i_flit,
    input logic i_flit_err,
    input logic [CFG_W-1:0] i_pool_cfg,
    input logic [6:0] i_ready,

    output logic [CRD_RET_W-1:0] o_crd_ret,
    output logic o_link_live,
    output logic [NUM_CREDIT_TYPES-1:0] o_parsed_any,
    output logic [NUM_CREDIT_TYPES*KIDX_W-1:0] o_parsed,
    output logic [NUM_CREDIT_TYPES*(POOL_CNT_W+1)-1:0] o_lost,
    output logic [TYPES_W-1:0] o_room,
    output logic [TYPES_W-1:0] o_cap,
    output logic [NUM_SLOTS-1:0] o_msg_valid,
    output logic [NUM_SLOTS*2-1:0] o_msg_class,
    output logic [RING_W-1:0] o_ring_count,
    output logic [2:0] o_out_count,
    output logic o_inflight
);

  dcb_link_rx u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_link_up      (i_link_up),
      .i_flush        (i_flush),
      .i_link_en      (1'b1),
      .i_flit_valid   (i_flit_valid),
      .i_flit         (i_flit),
      .i_flit_err     (i_flit_err),
      .o_crd_ret      (o_crd_ret),
      .i_pool_cfg     (pool_cfg_t'(i_pool_cfg)),
      .o_req_valid    (),
      .i_req_ready    (i_ready[0]),
      .o_req          (),
      .o_snp_valid    (),
      .i_snp_ready    (i_ready[1]),
      .o_snp          (),
      .o_rsp_out_valid(),
      .i_rsp_out_ready(i_ready[2]),
      .o_rsp_out      (),
      .o_rsp_snp_valid(),
      .i_rsp_snp_ready(i_ready[3]),
      .o_rsp_snp      (),
      .o_dat_out_valid(),
      .i_dat_out_ready(i_ready[4]),
      .o_dat_out      (),
      .o_dat_in_valid (),
      .i_dat_in_ready (i_ready[5]),
      .o_dat_in       (),
      .o_dat_snp_valid(),
      .i_dat_snp_ready(i_ready[6]),
      .o_dat_snp      (),
      .o_mark_valid   (),
      .o_mark         (),
      .i_log_closed   (1'b0),
      .o_err_valid    (),
      .o_err          (),
      .o_err_lost     ()
  );

  always_comb begin
    o_link_live = u_dut.link_up;
    o_parsed = u_dut.crd_parsed;
    for (int t = 0; t < NUM_CREDIT_TYPES; t++) o_parsed_any[t] = u_dut.crd_parsed[t] != '0;
    o_lost = u_dut.u_credit.lost;
    o_room = u_dut.crd_free;
    o_cap = u_dut.cap;
    o_msg_valid = u_dut.msg_valid;
    for (int k = 0; k < NUM_SLOTS; k++) o_msg_class[2*k+:2] = u_dut.msg[k].opcode[LINK_OP_W-1-:2];
    // lines in the consumer lists, in the output queues and read in flight
    o_ring_count = '0;
    o_out_count = '0;
    for (int q = 0; q < 3; q++) begin
      o_ring_count = o_ring_count + RING_W'(u_dut.u_dat_pool.count_r[q]);
      o_out_count = o_out_count + 3'(u_dut.u_dat_pool.out_count_r[q]);
    end
    o_inflight = u_dut.u_dat_pool.inflight_r != '0;
  end

endmodule
