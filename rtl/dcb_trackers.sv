module dcb_trackers
  import dcb_pkg::*;
  import dcb_conflict_pkg::*;
#(
    parameter  int unsigned TRACKER_DEPTH = TRACKER_DEPTH_DEFAULT,
    parameter  int unsigned FILTER_SETS   = FILTER_SETS_DEFAULT,
    parameter  int unsigned LINE_W        = LINE_MAX_W,
    localparam int unsigned ENTRY_W       = $clog2(TRACKER_DEPTH),
    localparam int unsigned ACK_W         = $clog2(COMPACK_DEPTH),
    localparam int unsigned ST_W          = $clog2(SNOOP_TRACKER_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // fabric input
    input  logic     i_fin_req_valid,
    output logic     o_fin_req_ready,
    input  fab_req_t i_fin_req,
    input  logic     i_fin_snp_valid,
    output logic     o_fin_snp_ready,
    input  fab_snp_t i_fin_snp,
    input  logic     i_fin_rsp_out_valid,
    output logic     o_fin_rsp_out_ready,
    input  fab_rsp_t i_fin_rsp_out,
    input  logic     i_fin_rsp_in_valid,
    output logic     o_fin_rsp_in_ready,
    input  fab_rsp_t i_fin_rsp_in,
    input  logic     i_fin_rsp_snp_valid,
    output logic     o_fin_rsp_snp_ready,
    input  fab_rsp_t i_fin_rsp_snp,
    input  logic     i_fin_dat_out_valid,
    output logic     o_fin_dat_out_ready,
    input  fab_dat_t i_fin_dat_out,
    input  logic     i_fin_dat_in_valid,
    output logic     o_fin_dat_in_ready,
    input  fab_dat_t i_fin_dat_in,
    input  logic     i_fin_dat_snp_valid,
    output logic     o_fin_dat_snp_ready,
    input  fab_dat_t i_fin_dat_snp,

    // fabric output
    output logic     o_out_rsp_valid,
    input  logic     i_out_rsp_ready,
    output fab_rsp_t o_out_rsp,
    output logic     o_out_dat_valid,
    input  logic     i_out_dat_ready,
    output fab_dat_t o_out_dat,
    output logic     o_in_freq_valid,
    input  logic     i_in_freq_ready,
    output fab_req_t o_in_freq,
    output logic     o_in_fsnp_valid,
    input  logic     i_in_fsnp_ready,
    output fab_snp_t o_in_fsnp,
    output logic     o_in_frsp_valid,
    input  logic     i_in_frsp_ready,
    output fab_rsp_t o_in_frsp,
    output logic     o_in_fdat_valid,
    input  logic     i_in_fdat_ready,
    output fab_dat_t o_in_fdat,
    output logic     o_filter_freq_valid,
    input  logic     i_filter_freq_ready,
    output fab_req_t o_filter_freq,
    output logic     o_filter_frsp_valid,
    input  logic     i_filter_frsp_ready,
    output fab_rsp_t o_filter_frsp,
    output logic     o_filter_fdat_valid,
    input  logic     i_filter_fdat_ready,
    output fab_dat_t o_filter_fdat,

    // link receive
    input  logic                    i_rx_req_valid,
    output logic                    o_rx_req_ready,
    input  rx_msg_t                 i_rx_req,
    input  logic                    i_rx_snp_valid,
    output logic                    o_rx_snp_ready,
    input  rx_msg_t                 i_rx_snp,
    input  logic                    i_rx_rsp_out_valid,
    output logic                    o_rx_rsp_out_ready,
    input  rx_msg_t                 i_rx_rsp_out,
    input  logic                    i_rx_rsp_snp_valid,
    output logic                    o_rx_rsp_snp_ready,
    input  rx_msg_t                 i_rx_rsp_snp,
    input  logic                    i_rx_dat_out_valid,
    output logic                    o_rx_dat_out_ready,
    input  rx_dat_t                 i_rx_dat_out,
    input  logic                    i_rx_dat_in_valid,
    output logic                    o_rx_dat_in_ready,
    input  rx_dat_t                 i_rx_dat_in,
    input  logic                    i_rx_dat_snp_valid,
    output logic                    o_rx_dat_snp_ready,
    input  rx_dat_t                 i_rx_dat_snp,
    input  logic    [NUM_MARKS-1:0] i_rx_mark_valid,
    input  mark_t   [NUM_MARKS-1:0] i_rx_mark,

    // link transmit
    output logic     o_tx_req_valid,
    input  logic     i_tx_req_ready,
    output msg_hdr_t o_tx_req,
    output req_check_t o_tx_req_check,
    input  tag_event_t i_tx_req_withdrawn,
    output logic     o_tx_snp_valid,
    input  logic     i_tx_snp_ready,
    output msg_hdr_t o_tx_snp,
    output logic     o_tx_rsp_valid,
    input  logic     i_tx_rsp_ready,
    output msg_hdr_t o_tx_rsp,
    output logic     o_tx_dat_out_valid,
    input  logic     i_tx_dat_out_ready,
    output tx_dat_t  o_tx_dat_out,
    output logic     o_tx_dat_in_valid,
    input  logic     i_tx_dat_in_ready,
    output tx_dat_t  o_tx_dat_in,
    input  logic     i_tx_sent_valid,
    input  tx_sent_t i_tx_sent,

    // containment controls
    input  logic       i_link_en,
    input  logic       i_link_up,
    input  logic       i_tick,
    input  logic [7:0] i_tick_count,
    input  logic       i_drain_req,
    input  logic       i_clear_stale,
    input  logic       i_hold_new,
    output logic       o_out_drained,
    output logic       o_out_idle,
    output logic       o_in_drained,
    output logic       o_in_idle,
    output logic       o_filter_idle,
    output logic       o_filter_drained,

    // outbound timers
    input  logic                            i_out_expire_valid,
    input  logic [ENTRY_W-1:0]              i_out_expire_idx,
    input  gen_t                            i_out_expire_gen,
    input  logic                            i_out_cancel_valid,
    input  logic [ENTRY_W-1:0]              i_out_cancel_idx,
    input  gen_t                            i_out_cancel_gen,
    output logic                            o_out_start_valid,
    output logic [ENTRY_W-1:0]              o_out_start_idx,
    output gen_t                            o_out_start_gen,
    output logic [        7:0]              o_out_start_age,
    output logic [        1:0]              o_out_stop_valid,
    output logic [        1:0][ENTRY_W-1:0] o_out_stop_idx,
    output logic                            o_out_stale_set_valid,
    output logic                            o_out_write_lost,
    output logic [ENTRY_W-1:0]              o_out_stale_set_idx,
    output gen_t                            o_out_stale_set_gen,
    output logic                            o_out_stale_clear_valid,
    output logic [ENTRY_W-1:0]              o_out_stale_clear_idx,
    output gen_t                            o_out_stale_clear_gen,
    output logic                            o_out_cancel_ready,

    // inbound timers
    input  logic                            i_in_expire_valid,
    input  logic [ENTRY_W-1:0]              i_in_expire_idx,
    output logic                            o_in_start_valid,
    output logic [ENTRY_W-1:0]              o_in_start_idx,
    output logic [        1:0]              o_in_stop_valid,
    output logic [        1:0][ENTRY_W-1:0] o_in_stop_idx,

    // snoop timers
    input  logic                             i_snp_expire_valid,
    input  dcb_filter_pkg::snoop_idx_t       i_snp_expire_idx,
    input  gen_t                             i_snp_expire_count,
    output logic                             o_snp_start_valid,
    output dcb_filter_pkg::snoop_idx_t       o_snp_start_idx,
    output logic                             o_snp_lost,
    output gen_t                             o_snp_start_count,
    output logic                       [1:0] o_snp_stop_valid,
    output dcb_filter_pkg::snoop_idx_t [1:0] o_snp_stop_idx,

    // error records
    input  logic           i_log_closed,
    output logic           o_out_err_valid,
    output err_rec_t       o_out_err,
    output logic     [OUT_LOST_W-1:0] o_out_err_lost,
    output logic           o_in_err_valid,
    output err_rec_t       o_in_err,
    output logic     [IN_LOST_W-1:0] o_in_err_lost,
    output logic           o_filter_err_valid,
    output err_rec_t       o_filter_err,
    output logic     [FILTER_LOST_W-1:0] o_filter_err_lost,

    // occupancy and counters
    output logic [      $clog2(TRACKER_DEPTH+1)-1:0] o_out_occ,
    output logic [      $clog2(COMPACK_DEPTH+1)-1:0] o_out_occ_ack,
    output logic [      $clog2(TRACKER_DEPTH+1)-1:0] o_in_busy,
    output logic [$clog2(SNOOP_TRACKER_DEPTH+1)-1:0] o_filter_busy
);

  // conflict unit
  logic                                              look_a_valid;
  logic                                              look_a_ready;
  logic       [            ENTRY_W-1:0]              look_a_entry;
  logic       [             LINE_W-1:0]              look_a_addr;
  logic                                              look_a_hold;
  logic                                              look_a_res_valid;
  logic       [            ENTRY_W-1:0]              look_a_res_entry;
  logic                                              look_a_res_proceed;
  logic       [             LINE_W-1:0]              look_a_res_addr;
  logic       [      TRACKER_DEPTH-1:0]              look_out_free;
  logic       [      TRACKER_DEPTH-1:0]              look_out_arrived;
  logic                                              look_ack_alloc_valid;
  logic       [              ACK_W-1:0]              look_ack_alloc_entry;
  logic       [            ENTRY_W-1:0]              look_ack_alloc_from;
  logic                                              look_ack_free_valid;
  logic       [              ACK_W-1:0]              look_ack_free_entry;
  logic                                              look_bi_valid;
  logic                                              look_bi_ready;
  logic       [            ENTRY_W-1:0]              look_bi_entry;
  logic                                              look_bi_snoop;
  logic       [             LINE_W-1:0]              look_bi_addr;
  logic                                              look_room_req;
  logic                                              look_room_snp;
  logic                                              look_b_res_valid;
  look_kind_e                                        look_b_res_kind;
  logic       [            ENTRY_W-1:0]              look_b_res_entry;
  outcome_e                                          look_b_res_outcome;
  logic       [             LINE_W-1:0]              look_b_res_addr;
  logic       [      TRACKER_DEPTH-1:0]              look_in_free;
  logic       [      TRACKER_DEPTH-1:0]              look_in_answered;
  logic       [      TRACKER_DEPTH-1:0]              look_in_write;
  logic                                              look_bf_valid;
  logic                                              look_bf_ready;
  logic       [               ST_W-1:0]              look_bf_entry;
  logic                                              look_bf_back_inv;
  logic       [             LINE_W-1:0]              look_bf_addr;
  logic                                              look_room_st;
  logic       [               ST_W-1:0]              look_b_res_join;
  logic                                              look_b_res_keep;
  logic                                              look_st_alloc_valid;
  logic       [               ST_W-1:0]              look_st_alloc_entry;
  logic       [             LINE_W-1:0]              look_st_alloc_addr;
  logic       [SNOOP_TRACKER_DEPTH-1:0]              look_st_free;
  logic       [                    1:0][ENTRY_W-1:0] look_in_rd_entry;
  logic       [                    1:0][ LINE_W-1:0] look_in_rd_addr;
  logic       [      TRACKER_DEPTH-1:0]              look_out_write;
  logic                                              look_snp_data_valid;
  logic       [            ENTRY_W-1:0]              look_snp_data_entry;
  logic                                              look_wb_taken_valid;
  logic       [            ENTRY_W-1:0]              look_wb_taken_idx;
  logic                                              look_taken_valid;
  logic       [             LINE_W-1:0]              look_taken_addr;

  dcb_conflict #(
      .TRACKER_DEPTH(TRACKER_DEPTH),
      .LINE_W       (LINE_W)
  ) u_conflict (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_a_valid        (look_a_valid),
      .o_a_ready        (look_a_ready),
      .i_a_entry        (look_a_entry),
      .i_a_addr         (look_a_addr),
      .i_a_hold         (look_a_hold),
      .o_a_res_valid    (look_a_res_valid),
      .o_a_res_entry    (look_a_res_entry),
      .o_a_res_proceed  (look_a_res_proceed),
      .o_a_res_addr     (look_a_res_addr),
      .i_out_free       (look_out_free),
      .i_out_arrived    (look_out_arrived),
      .i_ack_alloc_valid(look_ack_alloc_valid),
      .i_ack_alloc_entry(look_ack_alloc_entry),
      .i_ack_alloc_from (look_ack_alloc_from),
      .i_ack_free_valid (look_ack_free_valid),
      .i_ack_free_entry (look_ack_free_entry),
      .i_bi_valid       (look_bi_valid),
      .o_bi_ready       (look_bi_ready),
      .i_bi_entry       (look_bi_entry),
      .i_bi_snoop       (look_bi_snoop),
      .i_bi_addr        (look_bi_addr),
      .i_room_req       (look_room_req),
      .i_room_snp       (look_room_snp),
      .i_bf_valid       (look_bf_valid),
      .o_bf_ready       (look_bf_ready),
      .i_bf_entry       (look_bf_entry),
      .i_bf_back_inv    (look_bf_back_inv),
      .i_bf_addr        (look_bf_addr),
      .i_room_st        (look_room_st),
      .o_b_res_valid    (look_b_res_valid),
      .o_b_res_kind     (look_b_res_kind),
      .o_b_res_entry    (look_b_res_entry),
      .o_b_res_outcome  (look_b_res_outcome),
      .o_b_res_join     (look_b_res_join),
      .o_b_res_keep     (look_b_res_keep),
      .o_b_res_addr     (look_b_res_addr),
      .i_in_free        (look_in_free),
      .i_in_answered    (look_in_answered),
      .i_in_write       (look_in_write),
      .i_in_rd_entry    (look_in_rd_entry),
      .o_in_rd_addr     (look_in_rd_addr),
      .i_st_alloc_valid (look_st_alloc_valid),
      .i_st_alloc_entry (look_st_alloc_entry),
      .i_st_alloc_addr  (look_st_alloc_addr),
      .i_st_free        (look_st_free),
      .i_out_write      (look_out_write),
      .i_snp_data_valid (look_snp_data_valid),
      .i_snp_data_entry (look_snp_data_entry),
      .o_wb_taken_valid (look_wb_taken_valid),
      .o_wb_taken_idx   (look_wb_taken_idx),
      .o_taken_valid    (look_taken_valid),
      .o_taken_addr     (look_taken_addr)
  );

  // outbound tracker
  // the far snoop that takes a waiting WriteBack's data names its entry here
  logic               out_wb_taken_valid;
  logic [ENTRY_W-1:0] out_wb_taken_idx;

  assign out_wb_taken_valid = look_wb_taken_valid;
  assign out_wb_taken_idx   = look_wb_taken_idx;

  dcb_out_tracker #(
      .TRACKER_DEPTH(TRACKER_DEPTH),
      .LINE_W       (LINE_W)
  ) u_out_tracker (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_req_valid        (i_fin_req_valid),
      .o_req_ready        (o_fin_req_ready),
      .i_req              (i_fin_req),
      .i_taken_valid      (look_taken_valid),
      .i_taken_addr       (look_taken_addr),
      .i_ack_valid        (i_fin_rsp_out_valid),
      .o_ack_ready        (o_fin_rsp_out_ready),
      .i_ack              (i_fin_rsp_out),
      .i_wdat_valid       (i_fin_dat_out_valid),
      .o_wdat_ready       (o_fin_dat_out_ready),
      .i_wdat             (i_fin_dat_out),
      .o_rsp_valid        (o_out_rsp_valid),
      .i_rsp_ready        (i_out_rsp_ready),
      .o_rsp              (o_out_rsp),
      .o_dat_valid        (o_out_dat_valid),
      .i_dat_ready        (i_out_dat_ready),
      .o_dat              (o_out_dat),
      .o_tx_req_valid     (o_tx_req_valid),
      .i_tx_req_ready     (i_tx_req_ready),
      .o_tx_req           (o_tx_req),
      .o_tx_req_check     (o_tx_req_check),
      .i_tx_req_withdrawn (i_tx_req_withdrawn),
      .o_tx_dat_valid     (o_tx_dat_out_valid),
      .i_tx_dat_ready     (i_tx_dat_out_ready),
      .o_tx_dat           (o_tx_dat_out),
      .i_sent_valid       (i_tx_sent_valid && (i_tx_sent.src == SRC_OUT)),
      .i_sent             (i_tx_sent),
      .i_lrsp_valid       (i_rx_rsp_out_valid),
      .o_lrsp_ready       (o_rx_rsp_out_ready),
      .i_lrsp             (i_rx_rsp_out),
      .i_ldat_valid       (i_rx_dat_out_valid),
      .o_ldat_ready       (o_rx_dat_out_ready),
      .i_ldat             (i_rx_dat_out),
      .i_mark_valid       (i_rx_mark_valid),
      .i_mark             (i_rx_mark),
      .o_look_valid       (look_a_valid),
      .i_look_ready       (look_a_ready),
      .o_look_entry       (look_a_entry),
      .o_look_addr        (look_a_addr),
      .o_look_hold        (look_a_hold),
      .i_look_res_valid   (look_a_res_valid),
      .i_look_res_entry   (look_a_res_entry),
      .i_look_res_proceed (look_a_res_proceed),
      .i_look_res_addr    (look_a_res_addr),
      .o_look_free        (look_out_free),
      .o_look_arrived     (look_out_arrived),
      .o_look_write       (look_out_write),
      .o_ack_alloc_valid  (look_ack_alloc_valid),
      .o_ack_alloc_entry  (look_ack_alloc_entry),
      .o_ack_alloc_from   (look_ack_alloc_from),
      .o_ack_free_valid   (look_ack_free_valid),
      .o_ack_free_entry   (look_ack_free_entry),
      .i_link_en          (i_link_en),
      .i_link_up          (i_link_up),
      .i_hold_new         (i_hold_new),
      .i_drain            (i_drain_req),
      .i_clear_stale      (i_clear_stale),
      .o_drained          (o_out_drained),
      .o_idle             (o_out_idle),
      .o_start_valid      (o_out_start_valid),
      .o_start_idx        (o_out_start_idx),
      .o_start_gen        (o_out_start_gen),
      .o_start_age        (o_out_start_age),
      .o_stop_valid       (o_out_stop_valid),
      .o_stop_idx         (o_out_stop_idx),
      .i_expire_valid     (i_out_expire_valid),
      .i_expire_idx       (i_out_expire_idx),
      .i_expire_gen       (i_out_expire_gen),
      .o_stale_set_valid  (o_out_stale_set_valid),
      .o_stale_set_idx    (o_out_stale_set_idx),
      .o_stale_set_gen    (o_out_stale_set_gen),
      .o_write_lost       (o_out_write_lost),
      .o_stale_clear_valid(o_out_stale_clear_valid),
      .o_stale_clear_idx  (o_out_stale_clear_idx),
      .o_stale_clear_gen  (o_out_stale_clear_gen),
      .i_cancel_valid     (i_out_cancel_valid),
      .o_cancel_ready     (o_out_cancel_ready),
      .i_cancel_idx       (i_out_cancel_idx),
      .i_cancel_gen       (i_out_cancel_gen),
      .i_wb_taken_valid   (out_wb_taken_valid),
      .i_wb_taken_idx     (out_wb_taken_idx),
      .o_occ              (o_out_occ),
      .o_occ_ack          (o_out_occ_ack),
      .i_tick             (i_tick),
      .i_tick_count       (i_tick_count),
      .i_log_closed       (i_log_closed),
      .o_err_valid        (o_out_err_valid),
      .o_err              (o_out_err),
      .o_err_lost         (o_out_err_lost)
  );

  // inbound tracker
  logic                      far_valid;
  logic                      far_ready;
  dcb_filter_pkg::far_req_t  far_req;
  logic                      far_res_valid;
  dcb_filter_pkg::far_res_t  far_res;
  dcb_filter_pkg::set_idx_t  pin_set;
  dcb_filter_pkg::way_mask_t pin_ways;
  logic                      far_go_valid;
  dcb_filter_pkg::in_idx_t   far_go_entry;
  logic                      far_wake;
  logic                      in_expire_valid;

  // The expiry is registered in containment and cannot see the timer start of
  // the last cycle, so it is dropped for the entry that start names.
  assign in_expire_valid = i_in_expire_valid
                           && !(o_in_start_valid && (o_in_start_idx == i_in_expire_idx));

  dcb_in_tracker #(
      .TRACKER_DEPTH(TRACKER_DEPTH),
      .LINE_W       (LINE_W)
  ) u_in_tracker (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_lreq_valid         (i_rx_req_valid),
      .o_lreq_ready         (o_rx_req_ready),
      .i_lreq               (i_rx_req),
      .i_lsnp_valid         (i_rx_snp_valid),
      .o_lsnp_ready         (o_rx_snp_ready),
      .i_lsnp               (i_rx_snp),
      .i_ldat_valid         (i_rx_dat_in_valid),
      .o_ldat_ready         (o_rx_dat_in_ready),
      .i_ldat               (i_rx_dat_in),
      .o_freq_valid         (o_in_freq_valid),
      .i_freq_ready         (i_in_freq_ready),
      .o_freq               (o_in_freq),
      .o_fsnp_valid         (o_in_fsnp_valid),
      .i_fsnp_ready         (i_in_fsnp_ready),
      .o_fsnp               (o_in_fsnp),
      .o_frsp_valid         (o_in_frsp_valid),
      .i_frsp_ready         (i_in_frsp_ready),
      .o_frsp               (o_in_frsp),
      .o_fdat_valid         (o_in_fdat_valid),
      .i_fdat_ready         (i_in_fdat_ready),
      .o_fdat               (o_in_fdat),
      .i_hrsp_valid         (i_fin_rsp_in_valid),
      .o_hrsp_ready         (o_fin_rsp_in_ready),
      .i_hrsp               (i_fin_rsp_in),
      .i_hdat_valid         (i_fin_dat_in_valid),
      .o_hdat_ready         (o_fin_dat_in_ready),
      .i_hdat               (i_fin_dat_in),
      .o_tx_rsp_valid       (o_tx_rsp_valid),
      .i_tx_rsp_ready       (i_tx_rsp_ready),
      .o_tx_rsp             (o_tx_rsp),
      .o_tx_dat_valid       (o_tx_dat_in_valid),
      .i_tx_dat_ready       (i_tx_dat_in_ready),
      .o_tx_dat             (o_tx_dat_in),
      .i_sent_valid         (i_tx_sent_valid && (i_tx_sent.src == SRC_IN)),
      .i_sent               (i_tx_sent),
      .o_look_valid         (look_bi_valid),
      .i_look_ready         (look_bi_ready),
      .o_look_entry         (look_bi_entry),
      .o_look_snoop         (look_bi_snoop),
      .o_look_addr          (look_bi_addr),
      .o_look_room_req      (look_room_req),
      .o_look_room_snp      (look_room_snp),
      .i_look_res_valid     (look_b_res_valid),
      .i_look_res_kind      (look_b_res_kind),
      .i_look_res_entry     (look_b_res_entry),
      .i_look_res_outcome   (look_b_res_outcome),
      .i_look_res_addr      (look_b_res_addr),
      .o_look_free          (look_in_free),
      .o_look_answered      (look_in_answered),
      .o_look_write         (look_in_write),
      .o_look_snp_data_valid(look_snp_data_valid),
      .o_look_snp_data_entry(look_snp_data_entry),
      .o_line_rd_entry      (look_in_rd_entry),
      .i_line_rd_addr       (look_in_rd_addr),
      .o_far_valid          (far_valid),
      .i_far_ready          (far_ready),
      .o_far                (far_req),
      .i_far_res_valid      (far_res_valid),
      .i_far_res            (far_res),
      .i_pin_set            (pin_set),
      .o_pin_ways           (pin_ways),
      .i_go_valid           (far_go_valid),
      .i_go_entry           (far_go_entry),
      .i_wake               (far_wake),
      .o_start_valid        (o_in_start_valid),
      .o_start_idx          (o_in_start_idx),
      .o_stop_valid         (o_in_stop_valid),
      .o_stop_idx           (o_in_stop_idx),
      .i_expire_valid       (in_expire_valid),
      .i_expire_idx         (i_in_expire_idx),
      .i_drain              (i_drain_req),
      .i_hold               (i_hold_new),
      .o_drained            (o_in_drained),
      .o_idle               (o_in_idle),
      .o_busy               (o_in_busy),
      .i_log_closed         (i_log_closed),
      .o_err_valid          (o_in_err_valid),
      .o_err                (o_in_err),
      .o_err_lost           (o_in_err_lost)
  );

  // remote filter and snoop tracker
  dcb_remote #(
      .TRACKER_DEPTH(TRACKER_DEPTH),
      .FILTER_SETS  (FILTER_SETS),
      .LINE_W       (LINE_W)
  ) u_remote (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_far_valid     (far_valid),
      .o_far_ready     (far_ready),
      .i_far           (far_req),
      .o_far_res_valid (far_res_valid),
      .o_far_res       (far_res),
      .o_pin_set       (pin_set),
      .i_pin_ways      (pin_ways),
      .o_go_valid      (far_go_valid),
      .o_go_entry      (far_go_entry),
      .o_wake          (far_wake),
      .i_fsnp_valid    (i_fin_snp_valid),
      .o_fsnp_ready    (o_fin_snp_ready),
      .i_fsnp          (i_fin_snp),
      .o_tx_snp_valid  (o_tx_snp_valid),
      .i_tx_snp_ready  (i_tx_snp_ready),
      .o_tx_snp        (o_tx_snp),
      .i_lrsp_valid    (i_rx_rsp_snp_valid),
      .o_lrsp_ready    (o_rx_rsp_snp_ready),
      .i_lrsp          (i_rx_rsp_snp),
      .i_ldat_valid    (i_rx_dat_snp_valid),
      .o_ldat_ready    (o_rx_dat_snp_ready),
      .i_ldat          (i_rx_dat_snp),
      .o_freq_valid    (o_filter_freq_valid),
      .i_freq_ready    (i_filter_freq_ready),
      .o_freq          (o_filter_freq),
      .o_frsp_valid    (o_filter_frsp_valid),
      .i_frsp_ready    (i_filter_frsp_ready),
      .o_frsp          (o_filter_frsp),
      .o_fdat_valid    (o_filter_fdat_valid),
      .i_fdat_ready    (i_filter_fdat_ready),
      .o_fdat          (o_filter_fdat),
      .i_hrsp_valid    (i_fin_rsp_snp_valid),
      .o_hrsp_ready    (o_fin_rsp_snp_ready),
      .i_hrsp          (i_fin_rsp_snp),
      .i_hdat_valid    (i_fin_dat_snp_valid),
      .o_hdat_ready    (o_fin_dat_snp_ready),
      .i_hdat          (i_fin_dat_snp),
      .o_bf_valid      (look_bf_valid),
      .i_bf_ready      (look_bf_ready),
      .o_bf_entry      (look_bf_entry),
      .o_bf_back_inv   (look_bf_back_inv),
      .o_bf_addr       (look_bf_addr),
      .o_room_st       (look_room_st),
      .i_res_valid     (look_b_res_valid),
      .i_res_kind      (look_b_res_kind),
      .i_res_entry     (look_b_res_entry),
      .i_res_outcome   (look_b_res_outcome),
      .i_res_join      (look_b_res_join),
      .i_res_keep      (look_b_res_keep),
      .o_st_alloc_valid(look_st_alloc_valid),
      .o_st_alloc_entry(look_st_alloc_entry),
      .o_st_alloc_addr (look_st_alloc_addr),
      .o_st_free       (look_st_free),
      .i_drain         (i_drain_req),
      .i_clear_stale   (i_clear_stale),
      .o_drained       (o_filter_drained),
      .o_idle          (o_filter_idle),
      .o_busy          (o_filter_busy),
      .o_start_valid   (o_snp_start_valid),
      .o_start_idx     (o_snp_start_idx),
      .o_lost          (o_snp_lost),
      .o_start_count   (o_snp_start_count),
      .o_stop_valid    (o_snp_stop_valid),
      .o_stop_idx      (o_snp_stop_idx),
      .i_expire_valid  (i_snp_expire_valid),
      .i_expire_idx    (i_snp_expire_idx),
      .i_expire_count  (i_snp_expire_count),
      .i_log_closed    (i_log_closed),
      .o_err_valid     (o_filter_err_valid),
      .o_err           (o_filter_err),
      .o_err_lost      (o_filter_err_lost)
  );

  // assertions
  logic after_drain_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) after_drain_r <= 1'b0;
    else if (i_drain_req) after_drain_r <= 1'b1;
    else if (i_link_up) after_drain_r <= 1'b0;
  end

  property p_no_far_message_after_drain;
    @(posedge i_clk) disable iff (!i_rst_n)
      after_drain_r && !i_drain_req && !i_link_up |-> !i_rx_req_valid && !i_rx_snp_valid;
  endproperty

  a_no_far_message_after_drain :
  assert property (p_no_far_message_after_drain);

endmodule
