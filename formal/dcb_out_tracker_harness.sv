// outbound tracker at the smallest depth, entry events brought out for the checker
module dcb_out_tracker_harness
  import dcb_pkg::*;
#(
    localparam int unsigned DEPTH     = 32,
    localparam int unsigned LINE_W    = 8,
    localparam int unsigned IDX_W     = $clog2(DEPTH),
    localparam int unsigned ACK_IDX_W = $clog2(COMPACK_DEPTH),
    localparam int unsigned REQ_W     = $bits(fab_req_t),
    localparam int unsigned RSP_W     = $bits(fab_rsp_t),
    localparam int unsigned FDAT_W    = $bits(fab_dat_t),
    localparam int unsigned RXMSG_W   = $bits(rx_msg_t),
    localparam int unsigned RXDAT_W   = $bits(rx_dat_t),
    localparam int unsigned SENT_W    = $bits(tx_sent_t),
    localparam int unsigned MARKS_W   = NUM_MARKS * $bits(mark_t)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic               i_req_valid,
    input logic [REQ_W-1:0]   i_req,
    input logic               i_ack_valid,
    input logic [RSP_W-1:0]   i_ack,
    input logic               i_wdat_valid,
    input logic [FDAT_W-1:0]  i_wdat,
    input logic               i_rsp_ready,
    input logic               i_dat_ready,
    input logic               i_tx_req_ready,
    input logic               i_tx_dat_ready,
    input logic               i_sent_valid,
    input logic [SENT_W-1:0]  i_sent,
    input logic               i_lrsp_valid,
    input logic [RXMSG_W-1:0] i_lrsp,
    input logic               i_ldat_valid,
    input logic [RXDAT_W-1:0] i_ldat,
    input logic [NUM_MARKS-1:0] i_mark_valid,
    input logic [MARKS_W-1:0] i_mark,
    input logic               i_look_ready,
    input logic               i_look_res_valid,
    input logic [IDX_W-1:0]   i_look_res_entry,
    input logic               i_look_res_proceed,
    input logic [LINE_W-1:0]  i_look_res_addr,

    output logic                 o_look_valid,
    output logic                 o_look_hold,
    output logic [IDX_W-1:0]     o_look_entry,
    output logic                 o_alloc,
    output logic [IDX_W-1:0]     o_alloc_idx,
    output logic                 o_free_rsp,
    output logic [IDX_W-1:0]     o_free_rsp_idx,
    output logic                 o_free_dat,
    output logic [IDX_W-1:0]     o_free_dat_idx,
    output logic                 o_free_sent,
    output logic [IDX_W-1:0]     o_free_sent_idx,
    output logic [DEPTH-1:0]     o_live,
    output logic                 o_ack_alloc,
    output logic [ACK_IDX_W-1:0] o_ack_alloc_idx,
    output logic                 o_ack_free,
    output logic [ACK_IDX_W-1:0] o_ack_free_idx,
    output logic [COMPACK_DEPTH-1:0] o_ack_live
);

  dcb_out_tracker #(
      .TRACKER_DEPTH(DEPTH),
      .LINE_W       (LINE_W)
  ) u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_req_valid       (i_req_valid),
      .o_req_ready       (),
      .i_req             (fab_req_t'(i_req)),
      .i_ack_valid       (i_ack_valid),
      .o_ack_ready       (),
      .i_ack             (fab_rsp_t'(i_ack)),
      .i_wdat_valid      (i_wdat_valid),
      .o_wdat_ready      (),
      .i_wdat            (fab_dat_t'(i_wdat)),
      .o_rsp_valid       (),
      .i_rsp_ready       (i_rsp_ready),
      .o_rsp             (),
      .o_dat_valid       (),
      .i_dat_ready       (i_dat_ready),
      .o_dat             (),
      .o_tx_req_valid    (),
      .i_tx_req_ready    (i_tx_req_ready),
      .o_tx_req          (),
      .o_tx_dat_valid    (),
      .i_tx_dat_ready    (i_tx_dat_ready),
      .o_tx_dat          (),
      .i_sent_valid      (i_sent_valid),
      .i_sent            (tx_sent_t'(i_sent)),
      .i_lrsp_valid      (i_lrsp_valid),
      .o_lrsp_ready      (),
      .i_lrsp            (rx_msg_t'(i_lrsp)),
      .i_ldat_valid      (i_ldat_valid),
      .o_ldat_ready      (),
      .i_ldat            (rx_dat_t'(i_ldat)),
      .i_mark_valid      (i_mark_valid),
      .i_mark            (i_mark),
      .o_look_valid      (o_look_valid),
      .i_look_ready      (i_look_ready),
      .o_look_entry      (o_look_entry),
      .o_look_addr       (),
      .o_look_hold       (o_look_hold),
      .i_look_res_valid  (i_look_res_valid),
      .i_look_res_entry  (i_look_res_entry),
      .i_look_res_proceed(i_look_res_proceed),
      .i_look_res_addr   (i_look_res_addr),
      .o_look_free       (),
      .o_look_arrived    (),
      .o_ack_alloc_valid (),
      .o_ack_alloc_entry (),
      .o_ack_alloc_from  (),
      .o_ack_free_valid  (),
      .o_ack_free_entry  (),
      .o_err_valid       (),
      .o_err             ()
  );

  // an entry frees when a response, delivered read data or sent write data ends it
  always_comb begin
    o_alloc         = u_dut.alloc_fire;
    o_alloc_idx     = u_dut.next_idx;
    o_free_rsp      = u_dut.lrsp_take && (u_dut.lrsp_r.hdr.opcode != LOP_COMP_DBID)
        && !u_dut.lrsp_cancel_ack;
    o_free_rsp_idx  = u_dut.lrsp_idx;
    o_free_dat      = u_dut.dat_taken;
    o_free_dat_idx  = u_dut.dat_idx_r;
    o_free_sent     = u_dut.sent_free;
    o_free_sent_idx = u_dut.sent_idx;
    o_live          = u_dut.live;
    o_ack_alloc     = u_dut.ldat_take;
    o_ack_alloc_idx = u_dut.ack_next_idx;
    o_ack_free      = u_dut.ack_free;
    o_ack_free_idx  = u_dut.ack_idx;
    o_ack_live      = u_dut.ack_live;
  end

endmodule
