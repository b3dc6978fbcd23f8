module dcb_link
  import dcb_pkg::*;
  import dcb_regs_pkg::*;
#(
    localparam int unsigned AGE_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // link pins
    output logic                 o_link_tx_valid,
    output logic [   FLIT_W-1:0] o_link_tx_flit,
    input  logic                 i_link_rx_valid,
    input  logic [   FLIT_W-1:0] i_link_rx_flit,
    input  logic                 i_link_rx_err,
    output logic [CRD_RET_W-1:0] o_link_crd_ret,
    input  logic [CRD_RET_W-1:0] i_link_crd_ret,
    input  logic                 i_link_up,

    // containment and configuration
    input  logic                  i_rx_flush,
    input  logic                  i_rx_link_en,
    input  logic                  i_tx_drain,
    input  logic                  i_log_closed,
    output logic                  o_tx_idle,
    input  logic                  i_tick,
    input  logic      [AGE_W-1:0] i_tick_count,
    input  pool_cfg_t             i_pool_cfg,

    // receive queues
    output logic    o_rx_req_valid,
    input  logic    i_rx_req_ready,
    output rx_msg_t o_rx_req,
    output logic    o_rx_snp_valid,
    input  logic    i_rx_snp_ready,
    output rx_msg_t o_rx_snp,
    output logic    o_rx_rsp_out_valid,
    input  logic    i_rx_rsp_out_ready,
    output rx_msg_t o_rx_rsp_out,
    output logic    o_rx_rsp_snp_valid,
    input  logic    i_rx_rsp_snp_ready,
    output rx_msg_t o_rx_rsp_snp,
    output logic    o_rx_dat_out_valid,
    input  logic    i_rx_dat_out_ready,
    output rx_dat_t o_rx_dat_out,
    output logic    o_rx_dat_in_valid,
    input  logic    i_rx_dat_in_ready,
    output rx_dat_t o_rx_dat_in,
    output logic    o_rx_dat_snp_valid,
    input  logic    i_rx_dat_snp_ready,
    output rx_dat_t o_rx_dat_snp,

    // receive marks, counts and errors
    output logic      [  NUM_MARKS-1:0] o_rx_mark_valid,
    output mark_t     [  NUM_MARKS-1:0] o_rx_mark,
    output msg_step_t [NUM_CLASSES-1:0] o_rx_count,
    output logic                        o_rx_err_valid,
    output err_rec_t                    o_rx_err,
    output logic        [RX_LOST_W-1:0] o_rx_err_lost,

    // transmit queues
    input  logic     i_tx_req_valid,
    output logic     o_tx_req_ready,
    input  msg_hdr_t i_tx_req,
    input  req_check_t  i_tx_req_check,
    output req_report_t o_tx_req_report,
    input  logic     i_tx_snp_valid,
    output logic     o_tx_snp_ready,
    input  msg_hdr_t i_tx_snp,
    input  logic     i_tx_rsp_valid,
    output logic     o_tx_rsp_ready,
    input  msg_hdr_t i_tx_rsp,
    input  logic     i_tx_dat_out_valid,
    output logic     o_tx_dat_out_ready,
    input  tx_dat_t  i_tx_dat_out,
    input  logic     i_tx_dat_in_valid,
    output logic     o_tx_dat_in_ready,
    input  tx_dat_t  i_tx_dat_in,

    // transmit reports
    output logic                        o_tx_sent_valid,
    output tx_sent_t                    o_tx_sent,
    output msg_step_t [NUM_CLASSES-1:0] o_tx_count,
    output logic                        o_tx_err_valid,
    output err_rec_t                    o_tx_err,
    output logic        [TX_LOST_W-1:0] o_tx_err_lost
);

  // containment controls
  logic contain_rx_flush;
  logic contain_tx_drain;
  logic tx_idle;
  logic contain_tick;
  logic [AGE_W-1:0] contain_tick_count;
  pool_cfg_t pool_cfg;

  assign contain_rx_flush = i_rx_flush;
  assign contain_tx_drain = i_tx_drain;
  assign o_tx_idle = tx_idle;
  assign contain_tick = i_tick;
  assign contain_tick_count = i_tick_count;
  assign pool_cfg = i_pool_cfg;

  // link receive
  logic rx_req_valid;
  logic rx_req_ready;
  rx_msg_t rx_req;
  logic rx_snp_valid;
  logic rx_snp_ready;
  rx_msg_t rx_snp;
  logic rx_rsp_out_valid;
  logic rx_rsp_out_ready;
  rx_msg_t rx_rsp_out;
  logic rx_rsp_snp_valid;
  logic rx_rsp_snp_ready;
  rx_msg_t rx_rsp_snp;
  logic rx_dat_out_valid;
  logic rx_dat_out_ready;
  rx_dat_t rx_dat_out;
  logic rx_dat_in_valid;
  logic rx_dat_in_ready;
  rx_dat_t rx_dat_in;
  logic rx_dat_snp_valid;
  logic rx_dat_snp_ready;
  rx_dat_t rx_dat_snp;
  logic [NUM_MARKS-1:0] rx_mark_valid;
  mark_t [NUM_MARKS-1:0] rx_mark;
  logic rx_err_valid;
  err_rec_t rx_err;
  logic [RX_LOST_W-1:0] link_rx_err_lost;
  msg_step_t [NUM_CLASSES-1:0] rx_count;

  dcb_link_rx u_link_rx (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_link_up      (i_link_up),
      .i_flush        (contain_rx_flush),
      .i_link_en      (i_rx_link_en),
      .i_flit_valid   (i_link_rx_valid),
      .i_flit         (i_link_rx_flit),
      .i_flit_err     (i_link_rx_err),
      .o_crd_ret      (o_link_crd_ret),
      .i_pool_cfg     (pool_cfg),
      .o_req_valid    (rx_req_valid),
      .i_req_ready    (rx_req_ready),
      .o_req          (rx_req),
      .o_snp_valid    (rx_snp_valid),
      .i_snp_ready    (rx_snp_ready),
      .o_snp          (rx_snp),
      .o_rsp_out_valid(rx_rsp_out_valid),
      .i_rsp_out_ready(rx_rsp_out_ready),
      .o_rsp_out      (rx_rsp_out),
      .o_rsp_snp_valid(rx_rsp_snp_valid),
      .i_rsp_snp_ready(rx_rsp_snp_ready),
      .o_rsp_snp      (rx_rsp_snp),
      .o_dat_out_valid(rx_dat_out_valid),
      .i_dat_out_ready(rx_dat_out_ready),
      .o_dat_out      (rx_dat_out),
      .o_dat_in_valid (rx_dat_in_valid),
      .i_dat_in_ready (rx_dat_in_ready),
      .o_dat_in       (rx_dat_in),
      .o_dat_snp_valid(rx_dat_snp_valid),
      .i_dat_snp_ready(rx_dat_snp_ready),
      .o_dat_snp      (rx_dat_snp),
      .o_mark_valid   (rx_mark_valid),
      .o_mark         (rx_mark),
      .o_count        (rx_count),
      .i_log_closed   (i_log_closed),
      .o_err_valid    (rx_err_valid),
      .o_err          (rx_err),
      .o_err_lost     (link_rx_err_lost)
  );

  assign o_rx_req_valid = rx_req_valid;
  assign rx_req_ready = i_rx_req_ready;
  assign o_rx_req = rx_req;
  assign o_rx_snp_valid = rx_snp_valid;
  assign rx_snp_ready = i_rx_snp_ready;
  assign o_rx_snp = rx_snp;
  assign o_rx_rsp_out_valid = rx_rsp_out_valid;
  assign rx_rsp_out_ready = i_rx_rsp_out_ready;
  assign o_rx_rsp_out = rx_rsp_out;
  assign o_rx_rsp_snp_valid = rx_rsp_snp_valid;
  assign rx_rsp_snp_ready = i_rx_rsp_snp_ready;
  assign o_rx_rsp_snp = rx_rsp_snp;
  assign o_rx_dat_out_valid = rx_dat_out_valid;
  assign rx_dat_out_ready = i_rx_dat_out_ready;
  assign o_rx_dat_out = rx_dat_out;
  assign o_rx_dat_in_valid = rx_dat_in_valid;
  assign rx_dat_in_ready = i_rx_dat_in_ready;
  assign o_rx_dat_in = rx_dat_in;
  assign o_rx_dat_snp_valid = rx_dat_snp_valid;
  assign rx_dat_snp_ready = i_rx_dat_snp_ready;
  assign o_rx_dat_snp = rx_dat_snp;
  assign o_rx_mark_valid = rx_mark_valid;
  assign o_rx_mark = rx_mark;
  assign o_rx_count = rx_count;
  assign o_rx_err_valid = rx_err_valid;
  assign o_rx_err = rx_err;
  assign o_rx_err_lost = link_rx_err_lost;

  // link transmit
  logic tx_req_valid;
  logic tx_req_ready;
  msg_hdr_t tx_req;
  logic tx_snp_valid;
  logic tx_snp_ready;
  msg_hdr_t tx_snp;
  logic tx_rsp_valid;
  logic tx_rsp_ready;
  msg_hdr_t tx_rsp;
  logic tx_dat_out_valid;
  logic tx_dat_out_ready;
  tx_dat_t tx_dat_out;
  logic tx_dat_in_valid;
  logic tx_dat_in_ready;
  tx_dat_t tx_dat_in;
  logic tx_sent_valid;
  tx_sent_t tx_sent;
  logic tx_err_valid;
  err_rec_t tx_err;
  logic [TX_LOST_W-1:0] link_tx_err_lost;
  msg_step_t [NUM_CLASSES-1:0] tx_count;

  assign tx_req_valid = i_tx_req_valid;
  assign o_tx_req_ready = tx_req_ready;
  assign tx_req = i_tx_req;
  assign tx_snp_valid = i_tx_snp_valid;
  assign o_tx_snp_ready = tx_snp_ready;
  assign tx_snp = i_tx_snp;
  assign tx_rsp_valid = i_tx_rsp_valid;
  assign o_tx_rsp_ready = tx_rsp_ready;
  assign tx_rsp = i_tx_rsp;
  assign tx_dat_out_valid = i_tx_dat_out_valid;
  assign o_tx_dat_out_ready = tx_dat_out_ready;
  assign tx_dat_out = i_tx_dat_out;
  assign tx_dat_in_valid = i_tx_dat_in_valid;
  assign o_tx_dat_in_ready = tx_dat_in_ready;
  assign tx_dat_in = i_tx_dat_in;
  assign o_tx_sent_valid = tx_sent_valid;
  assign o_tx_sent = tx_sent;
  assign o_tx_count = tx_count;
  assign o_tx_err_valid = tx_err_valid;
  assign o_tx_err = tx_err;
  assign o_tx_err_lost = link_tx_err_lost;

  dcb_link_tx u_link_tx (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_link_up      (i_link_up),
      .i_drain        (contain_tx_drain),
      .i_log_closed   (i_log_closed),
      .o_idle         (tx_idle),
      .i_tick         (contain_tick),
      .i_tick_count   (contain_tick_count),
      .o_flit_valid   (o_link_tx_valid),
      .o_flit         (o_link_tx_flit),
      .i_crd_ret      (i_link_crd_ret),
      .i_pool_cfg     (pool_cfg),
      .i_req_valid    (tx_req_valid),
      .o_req_ready    (tx_req_ready),
      .i_req          (tx_req),
      .i_req_check    (i_tx_req_check),
      .o_req_report   (o_tx_req_report),
      .i_snp_valid    (tx_snp_valid),
      .o_snp_ready    (tx_snp_ready),
      .i_snp          (tx_snp),
      .i_rsp_valid    (tx_rsp_valid),
      .o_rsp_ready    (tx_rsp_ready),
      .i_rsp          (tx_rsp),
      .i_dat_out_valid(tx_dat_out_valid),
      .o_dat_out_ready(tx_dat_out_ready),
      .i_dat_out      (tx_dat_out),
      .i_dat_in_valid (tx_dat_in_valid),
      .o_dat_in_ready (tx_dat_in_ready),
      .i_dat_in       (tx_dat_in),
      .o_sent_valid   (tx_sent_valid),
      .o_sent         (tx_sent),
      .o_count        (tx_count),
      .o_err_valid    (tx_err_valid),
      .o_err          (tx_err),
      .o_err_lost     (link_tx_err_lost)
  );

endmodule
