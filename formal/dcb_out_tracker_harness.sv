module dcb_out_tracker_harness
  import dcb_pkg::*;
#(
    localparam int unsigned DEPTH      = 32,
    localparam int unsigned TICK_COUNT = 2,
    localparam int unsigned LINE_W     = 8,
    localparam int unsigned IDX_W      = $clog2(DEPTH),
    localparam int unsigned ACK_IDX_W  = $clog2(COMPACK_DEPTH),
    localparam int unsigned AGE_W      = 8,
    localparam int unsigned REQ_W      = $bits(fab_req_t),
    localparam int unsigned RSP_W      = $bits(fab_rsp_t),
    localparam int unsigned FDAT_W     = $bits(fab_dat_t),
    localparam int unsigned RXMSG_W    = $bits(rx_msg_t),
    localparam int unsigned RXDAT_W    = $bits(rx_dat_t),
    localparam int unsigned SENT_W     = $bits(tx_sent_t),
    localparam int unsigned MARKS_W    = NUM_MARKS * $bits(mark_t)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_tick,

    input  logic                 i_req_valid,
    input  logic [    REQ_W-1:0] i_req,
    input  logic                 i_taken_valid,
    input  logic [   LINE_W-1:0] i_taken_addr,
    output logic                 o_req_ready,
    input  logic                 i_ack_valid,
    input  logic [    RSP_W-1:0] i_ack,
    input  logic                 i_wdat_valid,
    input  logic [   FDAT_W-1:0] i_wdat,
    input  logic                 i_rsp_ready,
    input  logic                 i_dat_ready,
    input  logic                 i_tx_req_ready,
    input  logic                 i_tx_dat_ready,
    input  logic                 i_sent_valid,
    input  logic [   SENT_W-1:0] i_sent,
    input  logic                 i_lrsp_valid,
    input  logic [  RXMSG_W-1:0] i_lrsp,
    input  logic                 i_ldat_valid,
    input  logic [  RXDAT_W-1:0] i_ldat,
    input  logic [NUM_MARKS-1:0] i_mark_valid,
    input  logic [  MARKS_W-1:0] i_mark,
    input  logic                 i_look_ready,
    input  logic                 i_look_res_valid,
    input  logic [    IDX_W-1:0] i_look_res_entry,
    input  logic                 i_look_res_proceed,
    input  logic [   LINE_W-1:0] i_look_res_addr,
    input  logic                 i_link_en,
    input  logic                 i_link_up,
    input  logic                 i_hold_new,
    input  logic                 i_drain,
    input  logic                 i_clear_stale,
    input  logic                 i_expire_valid,
    input  logic [    IDX_W-1:0] i_expire_idx,
    input  logic [    GEN_W-1:0] i_expire_gen,
    input  logic                 i_cancel_valid,
    input  logic [    IDX_W-1:0] i_cancel_idx,
    input  logic [    GEN_W-1:0] i_cancel_gen,
    input  logic                 i_wb_taken_valid,
    input  logic [    IDX_W-1:0] i_wb_taken_idx,

    output logic                     o_look_valid,
    output logic                     o_look_hold,
    output logic [        IDX_W-1:0] o_look_entry,
    output logic                     o_lrsp_ready,
    output logic                     o_ldat_ready,
    output logic                     o_rsp_valid,
    output logic [ FAB_RSP_OP_W-1:0] o_rsp_opcode,
    output logic [     FAB_ID_W-1:0] o_rsp_id,
    output logic                     o_dat_valid,
    output logic [     FAB_ID_W-1:0] o_dat_id,
    output logic                     o_start_valid,
    output logic [        IDX_W-1:0] o_start_idx,
    output logic [        GEN_W-1:0] o_start_gen,
    output logic [        AGE_W-1:0] o_start_age,
    output logic                     o_alloc,
    output logic [        IDX_W-1:0] o_alloc_idx,
    output logic                     o_take,
    output logic [     FAB_ID_W-1:0] o_take_id,
    output logic                     o_head_valid,
    output logic [        DEPTH-1:0] o_data_held,
    output logic [        GEN_W-1:0] o_alloc_gen,
    output logic [        DEPTH-1:0] o_free,
    output logic [        DEPTH-1:0] o_live,
    output logic                     o_ack_alloc,
    output logic [    ACK_IDX_W-1:0] o_ack_alloc_idx,
    output logic                     o_ack_free,
    output logic [    ACK_IDX_W-1:0] o_ack_free_idx,
    output logic [COMPACK_DEPTH-1:0] o_ack_live
);

  logic     [      1:0]            stop_valid;
  logic     [      1:0][IDX_W-1:0] stop_idx;
  logic                            expire_valid;
  logic     [IDX_W-1:0]            expire_idx;
  gen_t                            expire_gen;
  fab_rsp_t                        rsp;
  fab_dat_t                        dat;

  dcb_out_tracker #(
      .TRACKER_DEPTH(DEPTH),
      .LINE_W       (LINE_W)
  ) u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_req_valid        (i_req_valid),
      .o_req_ready        (o_req_ready),
      .i_req              (fab_req_t'(i_req)),
      .i_taken_valid      (i_taken_valid),
      .i_taken_addr       (i_taken_addr),
      .i_ack_valid        (i_ack_valid),
      .o_ack_ready        (),
      .i_ack              (fab_rsp_t'(i_ack)),
      .i_wdat_valid       (i_wdat_valid),
      .o_wdat_ready       (),
      .i_wdat             (fab_dat_t'(i_wdat)),
      .o_rsp_valid        (o_rsp_valid),
      .i_rsp_ready        (i_rsp_ready),
      .o_rsp              (rsp),
      .o_dat_valid        (o_dat_valid),
      .i_dat_ready        (i_dat_ready),
      .o_dat              (dat),
      .o_tx_req_valid     (),
      .i_tx_req_ready     (i_tx_req_ready),
      .o_tx_req           (),
      .o_tx_req_check     (),
      .i_tx_req_withdrawn ('0),
      .o_tx_dat_valid     (),
      .i_tx_dat_ready     (i_tx_dat_ready),
      .o_tx_dat           (),
      .i_sent_valid       (i_sent_valid),
      .i_sent             (tx_sent_t'(i_sent)),
      .i_lrsp_valid       (i_lrsp_valid),
      .o_lrsp_ready       (o_lrsp_ready),
      .i_lrsp             (rx_msg_t'(i_lrsp)),
      .i_ldat_valid       (i_ldat_valid),
      .o_ldat_ready       (o_ldat_ready),
      .i_ldat             (rx_dat_t'(i_ldat)),
      .i_mark_valid       (i_mark_valid),
      .i_mark             (i_mark),
      .o_look_valid       (o_look_valid),
      .i_look_ready       (i_look_ready),
      .o_look_entry       (o_look_entry),
      .o_look_addr        (),
      .o_look_hold        (o_look_hold),
      .i_look_res_valid   (i_look_res_valid),
      .i_look_res_entry   (i_look_res_entry),
      .i_look_res_proceed (i_look_res_proceed),
      .i_look_res_addr    (i_look_res_addr),
      .o_look_free        (o_free),
      .o_look_arrived     (),
      .o_look_write       (),
      .o_ack_alloc_valid  (),
      .o_ack_alloc_entry  (),
      .o_ack_alloc_from   (),
      .o_ack_free_valid   (o_ack_free),
      .o_ack_free_entry   (o_ack_free_idx),
      .i_link_en          (i_link_en),
      .i_link_up          (i_link_up),
      .i_hold_new         (i_hold_new),
      .i_drain            (i_drain),
      .i_clear_stale      (i_clear_stale),
      .o_drained          (),
      .o_idle             (),
      .o_start_valid      (o_start_valid),
      .o_start_idx        (o_start_idx),
      .o_start_gen        (o_start_gen),
      .o_start_age        (o_start_age),
      .o_stop_valid       (stop_valid),
      .o_stop_idx         (stop_idx),
      .i_expire_valid     (expire_valid),
      .i_expire_idx       (expire_idx),
      .i_expire_gen       (expire_gen),
      .o_stale_set_valid  (),
      .o_stale_set_idx    (),
      .o_stale_set_gen    (),
      .o_write_lost       (),
      .o_stale_clear_valid(),
      .o_stale_clear_idx  (),
      .o_stale_clear_gen  (),
      .i_cancel_valid     (i_cancel_valid),
      .o_cancel_ready     (),
      .i_cancel_idx       (i_cancel_idx),
      .i_cancel_gen       (i_cancel_gen),
      .i_wb_taken_valid   (i_wb_taken_valid),
      .i_wb_taken_idx     (i_wb_taken_idx),
      .o_occ              (),
      .o_occ_ack          (),
      .i_tick             (i_tick),
      .i_tick_count       (AGE_W'(TICK_COUNT)),
      .i_log_closed       (1'b0),
      .o_err_valid        (),
      .o_err              (),
      .o_err_lost         ()
  );

  // expiries come from the containment timers for the answer bound, and are free
  // inputs otherwise
`ifdef OUT_TIMEOUT
  dcb_contain_timers #(
      .DEPTH(DEPTH),
      .STOPS(2),
      .AGED (1'b1),
      .AGE_W(AGE_W)
  ) u_timers (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tick        (i_tick),
      .i_tick_count  (AGE_W'(TICK_COUNT)),
      .i_start_valid (o_start_valid),
      .i_start_idx   (o_start_idx),
      .i_start_gen   (o_start_gen),
      .i_start_flag  (1'b0),
      .i_start_age   (o_start_age),
      .i_stop_valid  (stop_valid),
      .i_stop_idx    (stop_idx),
      .i_stop_all    (1'b0),
      .i_restart_valid('0),
      .i_restart_idx ('0),
      .o_expire_valid(expire_valid),
      .i_expire_ready(1'b1),
      .o_expire_idx  (expire_idx),
      .o_expire_gen  (expire_gen),
      .o_expire_flag (),
      .o_busy        ()
  );
`else
  assign expire_valid = i_expire_valid;
  assign expire_idx   = i_expire_idx;
  assign expire_gen   = i_expire_gen;
`endif

  assign o_rsp_opcode = rsp.opcode;
  assign o_rsp_id     = rsp.id;
  assign o_dat_id     = dat.id;

  always_comb begin
    o_alloc         = u_dut.alloc_fire;
    o_alloc_idx     = u_dut.next_idx;
    o_take          = u_dut.req_take;
    o_take_id       = u_dut.req.id;
    o_head_valid    = u_dut.req_valid;
    o_data_held     = u_dut.u_table.data_held;
    o_alloc_gen     = u_dut.alloc_gen;
    o_live          = u_dut.look_live;
    o_ack_live      = u_dut.ack_live;
    o_ack_alloc     = u_dut.ack_alloc_valid;
    o_ack_alloc_idx = u_dut.ack_alloc_entry;
  end

endmodule
