module dcb_top
  import dcb_pkg::*;
#(
    parameter int unsigned TRACKER_DEPTH = TRACKER_DEPTH_DEFAULT,
    parameter int unsigned FILTER_SETS = FILTER_SETS_DEFAULT,
    parameter int unsigned PA_WIDTH = PA_WIDTH_DEFAULT,
    localparam int unsigned LINE_W = PA_WIDTH - LINE_OFFSET_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // fabric request in
    input  logic                    i_req_in_valid,
    output logic                    o_req_in_ready,
    input  logic [FAB_REQ_OP_W-1:0] i_req_in_opcode,
    input  logic [    FAB_ID_W-1:0] i_req_in_id,
    input  logic [      LINE_W-1:0] i_req_in_addr,

    // fabric snoop in
    input  logic                    i_snp_in_valid,
    output logic                    o_snp_in_ready,
    input  logic [FAB_SNP_OP_W-1:0] i_snp_in_opcode,
    input  logic [    FAB_ID_W-1:0] i_snp_in_id,
    input  logic [      LINE_W-1:0] i_snp_in_addr,

    // fabric response in
    input  logic                    i_rsp_in_valid,
    output logic                    o_rsp_in_ready,
    input  logic [FAB_RSP_OP_W-1:0] i_rsp_in_opcode,
    input  logic [    FAB_ID_W-1:0] i_rsp_in_id,
    input  logic [    FAB_ID_W-1:0] i_rsp_in_idx,

    // fabric data in
    input  logic                i_dat_in_valid,
    output logic                o_dat_in_ready,
    input  logic [DAT_OP_W-1:0] i_dat_in_opcode,
    input  logic [FAB_ID_W-1:0] i_dat_in_id,
    input  logic [FAB_ID_W-1:0] i_dat_in_idx,
    input  logic [POISON_W-1:0] i_dat_in_poison,
    input  logic [  DATA_W-1:0] i_dat_in_data,

    // fabric request out
    output logic                    o_req_out_valid,
    input  logic                    i_req_out_ready,
    output logic [FAB_REQ_OP_W-1:0] o_req_out_opcode,
    output logic [    FAB_ID_W-1:0] o_req_out_id,
    output logic [      LINE_W-1:0] o_req_out_addr,

    // fabric snoop out
    output logic                    o_snp_out_valid,
    input  logic                    i_snp_out_ready,
    output logic [FAB_SNP_OP_W-1:0] o_snp_out_opcode,
    output logic [    FAB_ID_W-1:0] o_snp_out_id,
    output logic [      LINE_W-1:0] o_snp_out_addr,

    // fabric response out
    output logic                    o_rsp_out_valid,
    input  logic                    i_rsp_out_ready,
    output logic [FAB_RSP_OP_W-1:0] o_rsp_out_opcode,
    output logic [    FAB_ID_W-1:0] o_rsp_out_id,
    output logic [    FAB_ID_W-1:0] o_rsp_out_idx,

    // fabric data out
    output logic                o_dat_out_valid,
    input  logic                i_dat_out_ready,
    output logic [DAT_OP_W-1:0] o_dat_out_opcode,
    output logic [FAB_ID_W-1:0] o_dat_out_id,
    output logic [FAB_ID_W-1:0] o_dat_out_idx,
    output logic [POISON_W-1:0] o_dat_out_poison,
    output logic [  DATA_W-1:0] o_dat_out_data,

    // fabric flush of remote lines
    output logic o_flush_req,
    input  logic i_flush_done,

    // link
    output logic                 o_link_tx_valid,
    output logic [   FLIT_W-1:0] o_link_tx_flit,
    input  logic                 i_link_rx_valid,
    input  logic [   FLIT_W-1:0] i_link_rx_flit,
    input  logic                 i_link_rx_err,
    output logic [CRD_RET_W-1:0] o_link_crd_ret,
    input  logic [CRD_RET_W-1:0] i_link_crd_ret,
    input  logic                 i_link_up,
    output logic                 o_link_en,

    // apb
    input  logic        i_apb_psel,
    input  logic        i_apb_penable,
    input  logic        i_apb_pwrite,
    input  logic [11:0] i_apb_paddr,
    input  logic [31:0] i_apb_pwdata,
    output logic [31:0] o_apb_prdata,
    output logic        o_apb_pready,
    output logic        o_apb_pslverr,
    output logic        o_irq
);

  // fabric input routing
  logic fin_req_valid;
  logic fin_req_ready;
  fab_req_t fin_req;
  logic fin_snp_valid;
  logic fin_snp_ready;
  fab_snp_t fin_snp;
  logic fin_rsp_out_valid;
  logic fin_rsp_out_ready;
  fab_rsp_t fin_rsp_out;
  logic fin_rsp_in_valid;
  logic fin_rsp_in_ready;
  fab_rsp_t fin_rsp_in;
  logic fin_rsp_snp_valid;
  logic fin_rsp_snp_ready;
  fab_rsp_t fin_rsp_snp;
  logic fin_dat_out_valid;
  logic fin_dat_out_ready;
  fab_dat_t fin_dat_out;
  logic fin_dat_in_valid;
  logic fin_dat_in_ready;
  fab_dat_t fin_dat_in;
  logic fin_dat_snp_valid;
  logic fin_dat_snp_ready;
  fab_dat_t fin_dat_snp;

  dcb_fab_in #(
      .LINE_W(LINE_W)
  ) u_fab_in (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_req_valid    (i_req_in_valid),
      .o_req_ready    (o_req_in_ready),
      .i_req_opcode   (i_req_in_opcode),
      .i_req_id       (i_req_in_id),
      .i_req_addr     (i_req_in_addr),
      .i_snp_valid    (i_snp_in_valid),
      .o_snp_ready    (o_snp_in_ready),
      .i_snp_opcode   (i_snp_in_opcode),
      .i_snp_id       (i_snp_in_id),
      .i_snp_addr     (i_snp_in_addr),
      .i_rsp_valid    (i_rsp_in_valid),
      .o_rsp_ready    (o_rsp_in_ready),
      .i_rsp_opcode   (i_rsp_in_opcode),
      .i_rsp_id       (i_rsp_in_id),
      .i_rsp_idx      (i_rsp_in_idx),
      .i_dat_valid    (i_dat_in_valid),
      .o_dat_ready    (o_dat_in_ready),
      .i_dat_opcode   (i_dat_in_opcode),
      .i_dat_id       (i_dat_in_id),
      .i_dat_idx      (i_dat_in_idx),
      .i_dat_poison   (i_dat_in_poison),
      .i_dat_data     (i_dat_in_data),
      .o_req_valid    (fin_req_valid),
      .i_req_ready    (fin_req_ready),
      .o_req          (fin_req),
      .o_snp_valid    (fin_snp_valid),
      .i_snp_ready    (fin_snp_ready),
      .o_snp          (fin_snp),
      .o_rsp_out_valid(fin_rsp_out_valid),
      .i_rsp_out_ready(fin_rsp_out_ready),
      .o_rsp_out      (fin_rsp_out),
      .o_rsp_in_valid (fin_rsp_in_valid),
      .i_rsp_in_ready (fin_rsp_in_ready),
      .o_rsp_in       (fin_rsp_in),
      .o_rsp_snp_valid(fin_rsp_snp_valid),
      .i_rsp_snp_ready(fin_rsp_snp_ready),
      .o_rsp_snp      (fin_rsp_snp),
      .o_dat_out_valid(fin_dat_out_valid),
      .i_dat_out_ready(fin_dat_out_ready),
      .o_dat_out      (fin_dat_out),
      .o_dat_in_valid (fin_dat_in_valid),
      .i_dat_in_ready (fin_dat_in_ready),
      .o_dat_in       (fin_dat_in),
      .o_dat_snp_valid(fin_dat_snp_valid),
      .i_dat_snp_ready(fin_dat_snp_ready),
      .o_dat_snp      (fin_dat_snp)
  );

  // link receive
  pool_cfg_t pool_cfg;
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

  assign pool_cfg = POOL_CFG_DEFAULT;

  dcb_link_rx u_link_rx (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_link_up      (i_link_up),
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
      .o_err_valid    (rx_err_valid),
      .o_err          (rx_err)
  );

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

  dcb_link_tx u_link_tx (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_link_up      (i_link_up),
      .o_flit_valid   (o_link_tx_valid),
      .o_flit         (o_link_tx_flit),
      .i_crd_ret      (i_link_crd_ret),
      .i_pool_cfg     (pool_cfg),
      .i_req_valid    (tx_req_valid),
      .o_req_ready    (tx_req_ready),
      .i_req          (tx_req),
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
      .o_err_valid    (tx_err_valid),
      .o_err          (tx_err)
  );

  // outbound tracker
  logic out_rsp_valid;
  logic out_rsp_ready;
  fab_rsp_t out_rsp;
  logic out_dat_valid;
  logic out_dat_ready;
  fab_dat_t out_dat;
  logic out_err_valid;
  err_rec_t out_err;

  dcb_out_tracker #(
      .TRACKER_DEPTH(TRACKER_DEPTH),
      .LINE_W       (LINE_W)
  ) u_out_tracker (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_req_valid   (fin_req_valid),
      .o_req_ready   (fin_req_ready),
      .i_req         (fin_req),
      .i_ack_valid   (fin_rsp_out_valid),
      .o_ack_ready   (fin_rsp_out_ready),
      .i_ack         (fin_rsp_out),
      .i_wdat_valid  (fin_dat_out_valid),
      .o_wdat_ready  (fin_dat_out_ready),
      .i_wdat        (fin_dat_out),
      .o_rsp_valid   (out_rsp_valid),
      .i_rsp_ready   (out_rsp_ready),
      .o_rsp         (out_rsp),
      .o_dat_valid   (out_dat_valid),
      .i_dat_ready   (out_dat_ready),
      .o_dat         (out_dat),
      .o_tx_req_valid(tx_req_valid),
      .i_tx_req_ready(tx_req_ready),
      .o_tx_req      (tx_req),
      .o_tx_dat_valid(tx_dat_out_valid),
      .i_tx_dat_ready(tx_dat_out_ready),
      .o_tx_dat      (tx_dat_out),
      .i_sent_valid  (tx_sent_valid && (tx_sent.src == SRC_OUT)),
      .i_sent        (tx_sent),
      .i_lrsp_valid  (rx_rsp_out_valid),
      .o_lrsp_ready  (rx_rsp_out_ready),
      .i_lrsp        (rx_rsp_out),
      .i_ldat_valid  (rx_dat_out_valid),
      .o_ldat_ready  (rx_dat_out_ready),
      .i_ldat        (rx_dat_out),
      .i_mark_valid  (rx_mark_valid),
      .i_mark        (rx_mark),
      .o_err_valid   (out_err_valid),
      .o_err         (out_err)
  );

  // inbound tracker
  logic in_freq_valid;
  logic in_freq_ready;
  fab_req_t in_freq;
  logic in_fsnp_valid;
  logic in_fsnp_ready;
  fab_snp_t in_fsnp;
  logic in_frsp_valid;
  logic in_frsp_ready;
  fab_rsp_t in_frsp;
  logic in_fdat_valid;
  logic in_fdat_ready;
  fab_dat_t in_fdat;
  logic in_err_valid;
  err_rec_t in_err;

  dcb_in_tracker #(
      .TRACKER_DEPTH(TRACKER_DEPTH),
      .LINE_W       (LINE_W)
  ) u_in_tracker (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_lreq_valid  (rx_req_valid),
      .o_lreq_ready  (rx_req_ready),
      .i_lreq        (rx_req),
      .i_lsnp_valid  (rx_snp_valid),
      .o_lsnp_ready  (rx_snp_ready),
      .i_lsnp        (rx_snp),
      .i_ldat_valid  (rx_dat_in_valid),
      .o_ldat_ready  (rx_dat_in_ready),
      .i_ldat        (rx_dat_in),
      .o_freq_valid  (in_freq_valid),
      .i_freq_ready  (in_freq_ready),
      .o_freq        (in_freq),
      .o_fsnp_valid  (in_fsnp_valid),
      .i_fsnp_ready  (in_fsnp_ready),
      .o_fsnp        (in_fsnp),
      .o_frsp_valid  (in_frsp_valid),
      .i_frsp_ready  (in_frsp_ready),
      .o_frsp        (in_frsp),
      .o_fdat_valid  (in_fdat_valid),
      .i_fdat_ready  (in_fdat_ready),
      .o_fdat        (in_fdat),
      .i_hrsp_valid  (fin_rsp_in_valid),
      .o_hrsp_ready  (fin_rsp_in_ready),
      .i_hrsp        (fin_rsp_in),
      .i_hdat_valid  (fin_dat_in_valid),
      .o_hdat_ready  (fin_dat_in_ready),
      .i_hdat        (fin_dat_in),
      .o_tx_rsp_valid(tx_rsp_valid),
      .i_tx_rsp_ready(tx_rsp_ready),
      .o_tx_rsp      (tx_rsp),
      .o_tx_dat_valid(tx_dat_in_valid),
      .i_tx_dat_ready(tx_dat_in_ready),
      .o_tx_dat      (tx_dat_in),
      .i_sent_valid  (tx_sent_valid && (tx_sent.src == SRC_IN)),
      .i_sent        (tx_sent),
      .o_err_valid   (in_err_valid),
      .o_err         (in_err)
  );

  // fabric output arbitration
  dcb_fab_out #(
      .LINE_W(LINE_W)
  ) u_fab_out (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_in_req_valid (in_freq_valid),
      .o_in_req_ready (in_freq_ready),
      .i_in_req       (in_freq),
      .i_snp_req_valid(1'b0),
      .o_snp_req_ready(),
      .i_snp_req      ('0),
      .i_in_snp_valid (in_fsnp_valid),
      .o_in_snp_ready (in_fsnp_ready),
      .i_in_snp       (in_fsnp),
      .i_out_rsp_valid(out_rsp_valid),
      .o_out_rsp_ready(out_rsp_ready),
      .i_out_rsp      (out_rsp),
      .i_in_rsp_valid (in_frsp_valid),
      .o_in_rsp_ready (in_frsp_ready),
      .i_in_rsp       (in_frsp),
      .i_snp_rsp_valid(1'b0),
      .o_snp_rsp_ready(),
      .i_snp_rsp      ('0),
      .i_out_dat_valid(out_dat_valid),
      .o_out_dat_ready(out_dat_ready),
      .i_out_dat      (out_dat),
      .i_in_dat_valid (in_fdat_valid),
      .o_in_dat_ready (in_fdat_ready),
      .i_in_dat       (in_fdat),
      .i_snp_dat_valid(1'b0),
      .o_snp_dat_ready(),
      .i_snp_dat      ('0),
      .o_req_valid    (o_req_out_valid),
      .i_req_ready    (i_req_out_ready),
      .o_req_opcode   (o_req_out_opcode),
      .o_req_id       (o_req_out_id),
      .o_req_addr     (o_req_out_addr),
      .o_snp_valid    (o_snp_out_valid),
      .i_snp_ready    (i_snp_out_ready),
      .o_snp_opcode   (o_snp_out_opcode),
      .o_snp_id       (o_snp_out_id),
      .o_snp_addr     (o_snp_out_addr),
      .o_rsp_valid    (o_rsp_out_valid),
      .i_rsp_ready    (i_rsp_out_ready),
      .o_rsp_opcode   (o_rsp_out_opcode),
      .o_rsp_id       (o_rsp_out_id),
      .o_rsp_idx      (o_rsp_out_idx),
      .o_dat_valid    (o_dat_out_valid),
      .i_dat_ready    (i_dat_out_ready),
      .o_dat_opcode   (o_dat_out_opcode),
      .o_dat_id       (o_dat_out_id),
      .o_dat_idx      (o_dat_out_idx),
      .o_dat_poison   (o_dat_out_poison),
      .o_dat_data     (o_dat_out_data)
  );

  // the remote filter and snoop tracker own these channels once they are built
  assign tx_snp_valid = 1'b0;
  assign tx_snp = '0;
  assign fin_snp_ready = 1'b0;
  assign fin_rsp_snp_ready = 1'b1;
  assign fin_dat_snp_ready = 1'b1;
  assign rx_rsp_snp_ready = 1'b1;
  assign rx_dat_snp_ready = 1'b1;

  // link enable until the registers own it
  logic link_en_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) link_en_r <= 1'b0;
    else link_en_r <= 1'b1;
  end

  assign o_link_en = link_en_r;
  assign o_flush_req = 1'b0;

  // apb until the registers are built
  assign o_apb_prdata = '0;
  assign o_apb_pready = 1'b1;
  assign o_apb_pslverr = i_apb_psel && i_apb_penable;
  assign o_irq = 1'b0;

endmodule
