module dcb_filter_snoop_harness
  import dcb_pkg::*;
  import dcb_filter_pkg::*;
#(
    parameter  int unsigned DEPTH   = SNOOP_TRACKER_DEPTH,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                          i_fsnp_valid,
    input logic [  $bits(fab_snp_t)-1:0] i_fsnp,
    input logic                          i_new_valid,
    input logic [$bits(snoop_new_t)-1:0] i_new,
    input logic                          i_op_ready,
    input logic                          i_res_valid,
    input logic [$bits(snoop_res_t)-1:0] i_res,
    input logic [$bits(line_addr_t)-1:0] i_join_addr,
    input logic [  $bits(set_idx_t)-1:0] i_pin_set,
    input logic                          i_cfl_req_ready,
    input logic                          i_cfl_res_valid,
    input logic [  $bits(cfl_res_t)-1:0] i_cfl_res,
    input logic                          i_tx_snp_ready,
    input logic                          i_lrsp_valid,
    input logic [   $bits(rx_msg_t)-1:0] i_lrsp,
    input logic                          i_ldat_valid,
    input logic [   $bits(rx_dat_t)-1:0] i_ldat,
    input logic                          i_freq_ready,
    input logic                          i_frsp_ready,
    input logic                          i_fdat_ready,
    input logic                          i_hrsp_valid,
    input logic [  $bits(fab_rsp_t)-1:0] i_hrsp,
    input logic                          i_hdat_valid,
    input logic [  $bits(fab_dat_t)-1:0] i_hdat,
    input logic                          i_expire_valid,
    input logic [$bits(snoop_idx_t)-1:0] i_expire_idx,
    input logic [      $bits(gen_t)-1:0] i_expire_count,
    input logic                          i_drain,
    input logic                          i_stale_clear,

    output logic                         o_fsnp_ready,
    output logic                         o_free,
    output logic                         o_spare,
    output logic                         o_op_valid,
    output logic [$bits(snoop_op_t)-1:0] o_op,
    output logic                         o_cfl_req_valid,
    output logic [ $bits(cfl_req_t)-1:0] o_cfl_req,
    output logic [            DEPTH-1:0] o_freed,
    output logic [          COUNT_W-1:0] o_busy,
    output logic                         o_alloc_fabric,
    output logic [      SNOOP_IDX_W-1:0] o_alloc_fabric_idx,
    output logic                         o_alloc_new,
    output logic [      SNOOP_IDX_W-1:0] o_alloc_new_idx,
    output logic                         o_join_back_inval,
    output logic                         o_joined,
    output logic                         o_joined_lost,
    output logic                         o_join_at_result,
    output logic [            DEPTH-1:0] o_freeing
);

  dcb_filter_snoop #(
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_fsnp_valid   (i_fsnp_valid),
      .o_fsnp_ready   (o_fsnp_ready),
      .i_fsnp         (fab_snp_t'(i_fsnp)),
      .o_free         (o_free),
      .o_spare        (o_spare),
      .i_new_valid    (i_new_valid),
      .i_new          (snoop_new_t'(i_new)),
      .o_op_valid     (o_op_valid),
      .i_op_ready     (i_op_ready),
      .o_op           (o_op),
      .i_res_valid    (i_res_valid),
      .i_res          (snoop_res_t'(i_res)),
      .i_join_addr    (line_addr_t'(i_join_addr)),
      .o_join_valid   (),
      .o_join_idx     (),
      .o_inval_waiting(),
      .i_pin_set      (set_idx_t'(i_pin_set)),
      .o_pin_ways     (),
      .o_cfl_req_valid(o_cfl_req_valid),
      .i_cfl_req_ready(i_cfl_req_ready),
      .o_cfl_req      (o_cfl_req),
      .i_cfl_res_valid(i_cfl_res_valid),
      .i_cfl_res      (cfl_res_t'(i_cfl_res)),
      .o_freed        (o_freed),
      .o_wake         (),
      .o_tx_snp_valid (),
      .i_tx_snp_ready (i_tx_snp_ready),
      .o_tx_snp       (),
      .i_lrsp_valid   (i_lrsp_valid),
      .o_lrsp_ready   (),
      .i_lrsp         (rx_msg_t'(i_lrsp)),
      .i_ldat_valid   (i_ldat_valid),
      .o_ldat_ready   (),
      .i_ldat         (rx_dat_t'(i_ldat)),
      .o_freq_valid   (),
      .i_freq_ready   (i_freq_ready),
      .o_freq         (),
      .o_frsp_valid   (),
      .i_frsp_ready   (i_frsp_ready),
      .o_frsp         (),
      .o_fdat_valid   (),
      .i_fdat_ready   (i_fdat_ready),
      .o_fdat         (),
      .i_hrsp_valid   (i_hrsp_valid),
      .o_hrsp_ready   (),
      .i_hrsp         (fab_rsp_t'(i_hrsp)),
      .i_hdat_valid   (i_hdat_valid),
      .o_hdat_ready   (),
      .i_hdat         (fab_dat_t'(i_hdat)),
      .o_go_valid     (),
      .o_go_entry     (),
      .i_expire_valid (i_expire_valid),
      .i_expire_idx   (snoop_idx_t'(i_expire_idx)),
      .i_expire_count (gen_t'(i_expire_count)),
      .o_timer_start  (),
      .o_timer_count  (),
      .o_timed        (),
      .o_lost         (),
      .i_drain        (i_drain),
      .i_stale_clear  (i_stale_clear),
      .o_idle         (),
      .o_busy         (o_busy),
      .i_log_closed   (1'b0),
      .o_err_valid    (),
      .o_err          (),
      .o_err_lost     ()
  );

  snoop_res_t res_msg;

  assign res_msg = snoop_res_t'(i_res);

  // allocations and frees inside the tracker, where kind 1 is a back-invalidation and state 0 is free
  always_comb begin
    o_alloc_fabric     = u_dut.fsnp_fire;
    o_alloc_fabric_idx = u_dut.high_idx;
    o_alloc_new        = u_dut.new_valid_r;
    o_alloc_new_idx    = u_dut.new_idx_r;
    o_join_back_inval  = u_dut.ent_r[res_msg.join_idx].kind == 2'd1;
    o_joined           = u_dut.joined_new != '0;
    o_joined_lost      = (u_dut.joined_new & ~u_dut.joined_kept) != '0;
    o_join_at_result   = (u_dut.u_entry.lrsp_pass && u_dut.u_entry.join_now[u_dut.lrsp_idx])
        || (u_dut.u_entry.ldat_pass && u_dut.u_entry.join_now[u_dut.ldat_idx])
        || (u_dut.u_entry.exp_pass && u_dut.u_entry.join_now[i_expire_idx]);
    for (int e = 0; e < DEPTH; e++) begin
      o_freeing[e] = (u_dut.ent_r[e].state != '0) && (u_dut.ent_nxt[e].state == '0);
    end
  end

endmodule
