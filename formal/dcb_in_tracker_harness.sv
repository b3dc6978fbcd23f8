module dcb_in_tracker_harness
  import dcb_pkg::*;
  import dcb_conflict_pkg::*;
  import dcb_filter_pkg::*;
#(
    localparam int unsigned TRACKER_DEPTH = 32,
    localparam int unsigned LINE_W        = 8,
    localparam int unsigned ENTRY_W       = $clog2(TRACKER_DEPTH),
    localparam int unsigned COUNT_W       = $clog2(TRACKER_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                                      i_lreq_valid,
    input logic [   $bits(rx_msg_t)-1:0]             i_lreq,
    input logic                                      i_lsnp_valid,
    input logic [   $bits(rx_msg_t)-1:0]             i_lsnp,
    input logic                                      i_ldat_valid,
    input logic [   $bits(rx_dat_t)-1:0]             i_ldat,
    input logic                                      i_freq_ready,
    input logic                                      i_fsnp_ready,
    input logic                                      i_frsp_ready,
    input logic                                      i_fdat_ready,
    input logic                                      i_hrsp_valid,
    input logic [  $bits(fab_rsp_t)-1:0]             i_hrsp,
    input logic                                      i_hdat_valid,
    input logic [  $bits(fab_dat_t)-1:0]             i_hdat,
    input logic                                      i_tx_rsp_ready,
    input logic                                      i_tx_dat_ready,
    input logic                                      i_sent_valid,
    input logic [  $bits(tx_sent_t)-1:0]             i_sent,
    input logic                                      i_look_ready,
    input logic                                      i_look_res_valid,
    input logic [$bits(look_kind_e)-1:0]             i_look_res_kind,
    input logic [           ENTRY_W-1:0]             i_look_res_entry,
    input logic [  $bits(outcome_e)-1:0]             i_look_res_outcome,
    input logic [            LINE_W-1:0]             i_look_res_addr,
    input logic [                   1:0][LINE_W-1:0] i_line_rd_addr,
    input logic                                      i_far_ready,
    input logic                                      i_far_res_valid,
    input logic [  $bits(far_res_t)-1:0]             i_far_res,
    input logic [  $bits(set_idx_t)-1:0]             i_pin_set,
    input logic                                      i_go_valid,
    input logic [   $bits(in_idx_t)-1:0]             i_go_entry,
    input logic                                      i_wake,
    input logic                                      i_expire_valid,
    input logic [           ENTRY_W-1:0]             i_expire_idx,
    input logic                                      i_drain,
    input logic                                      i_hold,

    output logic                     o_look_valid,
    output logic [      ENTRY_W-1:0] o_look_entry,
    output logic                     o_look_snoop,
    output logic [TRACKER_DEPTH-1:0] o_look_free,
    output logic [      COUNT_W-1:0] o_busy,
    output logic                     o_ldat_ready,
    output logic                     o_hrsp_ready,
    output logic                     o_hdat_ready,
    output logic                     o_results_waited
);

  dcb_in_tracker #(
      .TRACKER_DEPTH(TRACKER_DEPTH),
      .LINE_W       (LINE_W)
  ) u_dut (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_lreq_valid         (i_lreq_valid),
      .o_lreq_ready         (),
      .i_lreq               (rx_msg_t'(i_lreq)),
      .i_lsnp_valid         (i_lsnp_valid),
      .o_lsnp_ready         (),
      .i_lsnp               (rx_msg_t'(i_lsnp)),
      .i_ldat_valid         (i_ldat_valid),
      .o_ldat_ready         (o_ldat_ready),
      .i_ldat               (rx_dat_t'(i_ldat)),
      .o_freq_valid         (),
      .i_freq_ready         (i_freq_ready),
      .o_freq               (),
      .o_fsnp_valid         (),
      .i_fsnp_ready         (i_fsnp_ready),
      .o_fsnp               (),
      .o_frsp_valid         (),
      .i_frsp_ready         (i_frsp_ready),
      .o_frsp               (),
      .o_fdat_valid         (),
      .i_fdat_ready         (i_fdat_ready),
      .o_fdat               (),
      .i_hrsp_valid         (i_hrsp_valid),
      .o_hrsp_ready         (o_hrsp_ready),
      .i_hrsp               (fab_rsp_t'(i_hrsp)),
      .i_hdat_valid         (i_hdat_valid),
      .o_hdat_ready         (o_hdat_ready),
      .i_hdat               (fab_dat_t'(i_hdat)),
      .o_tx_rsp_valid       (),
      .i_tx_rsp_ready       (i_tx_rsp_ready),
      .o_tx_rsp             (),
      .o_tx_dat_valid       (),
      .i_tx_dat_ready       (i_tx_dat_ready),
      .o_tx_dat             (),
      .i_sent_valid         (i_sent_valid),
      .i_sent               (tx_sent_t'(i_sent)),
      .o_look_valid         (o_look_valid),
      .i_look_ready         (i_look_ready),
      .o_look_entry         (o_look_entry),
      .o_look_snoop         (o_look_snoop),
      .o_look_addr          (),
      .o_look_room_req      (),
      .o_look_room_snp      (),
      .i_look_res_valid     (i_look_res_valid),
      .i_look_res_kind      (look_kind_e'(i_look_res_kind)),
      .i_look_res_entry     (i_look_res_entry),
      .i_look_res_outcome   (outcome_e'(i_look_res_outcome)),
      .i_look_res_addr      (i_look_res_addr),
      .o_look_free          (o_look_free),
      .o_look_answered      (),
      .o_look_snp_data_valid(),
      .o_look_snp_data_entry(),
      .o_line_rd_entry      (),
      .i_line_rd_addr       (i_line_rd_addr),
      .o_far_valid          (),
      .i_far_ready          (i_far_ready),
      .o_far                (),
      .i_far_res_valid      (i_far_res_valid),
      .i_far_res            (far_res_t'(i_far_res)),
      .i_pin_set            (set_idx_t'(i_pin_set)),
      .o_pin_ways           (),
      .i_go_valid           (i_go_valid),
      .i_go_entry           (in_idx_t'(i_go_entry)),
      .i_wake               (i_wake),
      .o_start_valid        (),
      .o_start_idx          (),
      .o_stop_valid         (),
      .o_stop_idx           (),
      .i_expire_valid       (i_expire_valid),
      .i_expire_idx         (i_expire_idx),
      .i_drain              (i_drain),
      .i_hold               (i_hold),
      .o_drained            (),
      .o_idle               (),
      .o_busy               (o_busy),
      .i_log_closed         (1'b0),
      .o_err_valid          (),
      .o_err                (),
      .o_err_lost           ()
  );

  // filter results and snoop-before-read completions name entries that wait for them, and a
  // result fits the operation: a removal for an entry in state 16 (remove wait), a write check
  // for kind 2 (WriteBack), a read otherwise.
  far_res_t       far_res;
  logic     [4:0] res_state;
  logic     [2:0] res_kind;
  logic           res_fits;

  assign far_res   = far_res_t'(i_far_res);
  assign res_state = 5'(u_dut.state_r[ENTRY_W'(far_res.entry)]);
  assign res_kind  = 3'(u_dut.kind_r[ENTRY_W'(far_res.entry)]);

  always_comb begin
    if (res_state == 5'd16) res_fits = far_res.outcome == FRES_REMOVED;
    else if (res_kind == 3'd2)
      res_fits = far_res.outcome inside {FRES_HELD_E, FRES_NOT_E, FRES_RETRY};
    else res_fits = far_res.outcome inside {FRES_GO, FRES_SNOOP, FRES_RETRY};
  end

  assign o_results_waited = (!i_far_res_valid || (u_dut.u_filter.o_res_valid && res_fits))
      && (!i_go_valid || u_dut.u_filter.o_go_take);

endmodule
