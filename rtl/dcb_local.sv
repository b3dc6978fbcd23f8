module dcb_local
  import dcb_pkg::*;
#(
    parameter  int unsigned TRACKER_DEPTH = TRACKER_DEPTH_DEFAULT,
    parameter  int unsigned FILTER_SETS   = FILTER_SETS_DEFAULT,
    parameter  int unsigned LINE_W        = LINE_MAX_W,
    localparam int unsigned ENTRY_W       = $clog2(TRACKER_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // fabric in
    input  logic                    i_req_in_valid,
    output logic                    o_req_in_ready,
    input  logic [FAB_REQ_OP_W-1:0] i_req_in_opcode,
    input  logic [    FAB_ID_W-1:0] i_req_in_id,
    input  logic [      LINE_W-1:0] i_req_in_addr,
    input  logic                    i_snp_in_valid,
    output logic                    o_snp_in_ready,
    input  logic [FAB_SNP_OP_W-1:0] i_snp_in_opcode,
    input  logic [    FAB_ID_W-1:0] i_snp_in_id,
    input  logic [      LINE_W-1:0] i_snp_in_addr,
    input  logic                    i_rsp_in_valid,
    output logic                    o_rsp_in_ready,
    input  logic [FAB_RSP_OP_W-1:0] i_rsp_in_opcode,
    input  logic [    FAB_ID_W-1:0] i_rsp_in_id,
    input  logic [    FAB_ID_W-1:0] i_rsp_in_idx,
    input  logic                    i_dat_in_valid,
    output logic                    o_dat_in_ready,
    input  logic [    DAT_OP_W-1:0] i_dat_in_opcode,
    input  logic [    FAB_ID_W-1:0] i_dat_in_id,
    input  logic [    FAB_ID_W-1:0] i_dat_in_idx,
    input  logic [    POISON_W-1:0] i_dat_in_poison,
    input  logic [      DATA_W-1:0] i_dat_in_data,

    // fabric out
    output logic                    o_req_out_valid,
    input  logic                    i_req_out_ready,
    output logic [FAB_REQ_OP_W-1:0] o_req_out_opcode,
    output logic [    FAB_ID_W-1:0] o_req_out_id,
    output logic [      LINE_W-1:0] o_req_out_addr,
    output logic                    o_snp_out_valid,
    input  logic                    i_snp_out_ready,
    output logic [FAB_SNP_OP_W-1:0] o_snp_out_opcode,
    output logic [    FAB_ID_W-1:0] o_snp_out_id,
    output logic [      LINE_W-1:0] o_snp_out_addr,
    output logic                    o_rsp_out_valid,
    input  logic                    i_rsp_out_ready,
    output logic [FAB_RSP_OP_W-1:0] o_rsp_out_opcode,
    output logic [    FAB_ID_W-1:0] o_rsp_out_id,
    output logic [    FAB_ID_W-1:0] o_rsp_out_idx,
    output logic                    o_dat_out_valid,
    input  logic                    i_dat_out_ready,
    output logic [    DAT_OP_W-1:0] o_dat_out_opcode,
    output logic [    FAB_ID_W-1:0] o_dat_out_id,
    output logic [    FAB_ID_W-1:0] o_dat_out_idx,
    output logic [    POISON_W-1:0] o_dat_out_poison,
    output logic [      DATA_W-1:0] o_dat_out_data,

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

  // fabric input routing
  logic     fin_req_valid;
  logic     fin_req_ready;
  fab_req_t fin_req;
  logic     fin_snp_valid;
  logic     fin_snp_ready;
  fab_snp_t fin_snp;
  logic     fin_rsp_out_valid;
  logic     fin_rsp_out_ready;
  fab_rsp_t fin_rsp_out;
  logic     fin_rsp_in_valid;
  logic     fin_rsp_in_ready;
  fab_rsp_t fin_rsp_in;
  logic     fin_rsp_snp_valid;
  logic     fin_rsp_snp_ready;
  fab_rsp_t fin_rsp_snp;
  logic     fin_dat_out_valid;
  logic     fin_dat_out_ready;
  fab_dat_t fin_dat_out;
  logic     fin_dat_in_valid;
  logic     fin_dat_in_ready;
  fab_dat_t fin_dat_in;
  logic     fin_dat_snp_valid;
  logic     fin_dat_snp_ready;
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

  // trackers to the fabric output
  logic     out_rsp_valid;
  logic     out_rsp_ready;
  fab_rsp_t out_rsp;
  logic     out_dat_valid;
  logic     out_dat_ready;
  fab_dat_t out_dat;
  logic     in_freq_valid;
  logic     in_freq_ready;
  fab_req_t in_freq;
  logic     in_fsnp_valid;
  logic     in_fsnp_ready;
  fab_snp_t in_fsnp;
  logic     in_frsp_valid;
  logic     in_frsp_ready;
  fab_rsp_t in_frsp;
  logic     in_fdat_valid;
  logic     in_fdat_ready;
  fab_dat_t in_fdat;
  logic     flt_freq_valid;
  logic     flt_freq_ready;
  fab_req_t flt_freq;
  logic     flt_frsp_valid;
  logic     flt_frsp_ready;
  fab_rsp_t flt_frsp;
  logic     flt_fdat_valid;
  logic     flt_fdat_ready;
  fab_dat_t flt_fdat;

  // trackers, conflict unit and remote filter
  dcb_trackers #(
      .TRACKER_DEPTH(TRACKER_DEPTH),
      .FILTER_SETS  (FILTER_SETS),
      .LINE_W       (LINE_W)
  ) u_trackers (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_fin_req_valid        (fin_req_valid),
      .o_fin_req_ready        (fin_req_ready),
      .i_fin_req              (fin_req),
      .i_fin_snp_valid        (fin_snp_valid),
      .o_fin_snp_ready        (fin_snp_ready),
      .i_fin_snp              (fin_snp),
      .i_fin_rsp_out_valid    (fin_rsp_out_valid),
      .o_fin_rsp_out_ready    (fin_rsp_out_ready),
      .i_fin_rsp_out          (fin_rsp_out),
      .i_fin_rsp_in_valid     (fin_rsp_in_valid),
      .o_fin_rsp_in_ready     (fin_rsp_in_ready),
      .i_fin_rsp_in           (fin_rsp_in),
      .i_fin_rsp_snp_valid    (fin_rsp_snp_valid),
      .o_fin_rsp_snp_ready    (fin_rsp_snp_ready),
      .i_fin_rsp_snp          (fin_rsp_snp),
      .i_fin_dat_out_valid    (fin_dat_out_valid),
      .o_fin_dat_out_ready    (fin_dat_out_ready),
      .i_fin_dat_out          (fin_dat_out),
      .i_fin_dat_in_valid     (fin_dat_in_valid),
      .o_fin_dat_in_ready     (fin_dat_in_ready),
      .i_fin_dat_in           (fin_dat_in),
      .i_fin_dat_snp_valid    (fin_dat_snp_valid),
      .o_fin_dat_snp_ready    (fin_dat_snp_ready),
      .i_fin_dat_snp          (fin_dat_snp),
      .o_out_rsp_valid        (out_rsp_valid),
      .i_out_rsp_ready        (out_rsp_ready),
      .o_out_rsp              (out_rsp),
      .o_out_dat_valid        (out_dat_valid),
      .i_out_dat_ready        (out_dat_ready),
      .o_out_dat              (out_dat),
      .o_in_freq_valid        (in_freq_valid),
      .i_in_freq_ready        (in_freq_ready),
      .o_in_freq              (in_freq),
      .o_in_fsnp_valid        (in_fsnp_valid),
      .i_in_fsnp_ready        (in_fsnp_ready),
      .o_in_fsnp              (in_fsnp),
      .o_in_frsp_valid        (in_frsp_valid),
      .i_in_frsp_ready        (in_frsp_ready),
      .o_in_frsp              (in_frsp),
      .o_in_fdat_valid        (in_fdat_valid),
      .i_in_fdat_ready        (in_fdat_ready),
      .o_in_fdat              (in_fdat),
      .o_filter_freq_valid    (flt_freq_valid),
      .i_filter_freq_ready    (flt_freq_ready),
      .o_filter_freq          (flt_freq),
      .o_filter_frsp_valid    (flt_frsp_valid),
      .i_filter_frsp_ready    (flt_frsp_ready),
      .o_filter_frsp          (flt_frsp),
      .o_filter_fdat_valid    (flt_fdat_valid),
      .i_filter_fdat_ready    (flt_fdat_ready),
      .o_filter_fdat          (flt_fdat),
      .i_rx_req_valid         (i_rx_req_valid),
      .o_rx_req_ready         (o_rx_req_ready),
      .i_rx_req               (i_rx_req),
      .i_rx_snp_valid         (i_rx_snp_valid),
      .o_rx_snp_ready         (o_rx_snp_ready),
      .i_rx_snp               (i_rx_snp),
      .i_rx_rsp_out_valid     (i_rx_rsp_out_valid),
      .o_rx_rsp_out_ready     (o_rx_rsp_out_ready),
      .i_rx_rsp_out           (i_rx_rsp_out),
      .i_rx_rsp_snp_valid     (i_rx_rsp_snp_valid),
      .o_rx_rsp_snp_ready     (o_rx_rsp_snp_ready),
      .i_rx_rsp_snp           (i_rx_rsp_snp),
      .i_rx_dat_out_valid     (i_rx_dat_out_valid),
      .o_rx_dat_out_ready     (o_rx_dat_out_ready),
      .i_rx_dat_out           (i_rx_dat_out),
      .i_rx_dat_in_valid      (i_rx_dat_in_valid),
      .o_rx_dat_in_ready      (o_rx_dat_in_ready),
      .i_rx_dat_in            (i_rx_dat_in),
      .i_rx_dat_snp_valid     (i_rx_dat_snp_valid),
      .o_rx_dat_snp_ready     (o_rx_dat_snp_ready),
      .i_rx_dat_snp           (i_rx_dat_snp),
      .i_rx_mark_valid        (i_rx_mark_valid),
      .i_rx_mark              (i_rx_mark),
      .o_tx_req_valid         (o_tx_req_valid),
      .i_tx_req_ready         (i_tx_req_ready),
      .o_tx_req               (o_tx_req),
      .o_tx_req_check         (o_tx_req_check),
      .i_tx_req_withdrawn     (i_tx_req_withdrawn),
      .o_tx_snp_valid         (o_tx_snp_valid),
      .i_tx_snp_ready         (i_tx_snp_ready),
      .o_tx_snp               (o_tx_snp),
      .o_tx_rsp_valid         (o_tx_rsp_valid),
      .i_tx_rsp_ready         (i_tx_rsp_ready),
      .o_tx_rsp               (o_tx_rsp),
      .o_tx_dat_out_valid     (o_tx_dat_out_valid),
      .i_tx_dat_out_ready     (i_tx_dat_out_ready),
      .o_tx_dat_out           (o_tx_dat_out),
      .o_tx_dat_in_valid      (o_tx_dat_in_valid),
      .i_tx_dat_in_ready      (i_tx_dat_in_ready),
      .o_tx_dat_in            (o_tx_dat_in),
      .i_tx_sent_valid        (i_tx_sent_valid),
      .i_tx_sent              (i_tx_sent),
      .i_link_en              (i_link_en),
      .i_link_up              (i_link_up),
      .i_tick                 (i_tick),
      .i_tick_count           (i_tick_count),
      .i_drain_req            (i_drain_req),
      .i_clear_stale          (i_clear_stale),
      .i_hold_new             (i_hold_new),
      .o_out_drained          (o_out_drained),
      .o_out_idle             (o_out_idle),
      .o_in_drained           (o_in_drained),
      .o_in_idle              (o_in_idle),
      .o_filter_idle          (o_filter_idle),
      .o_filter_drained       (o_filter_drained),
      .i_out_expire_valid     (i_out_expire_valid),
      .i_out_expire_idx       (i_out_expire_idx),
      .i_out_expire_gen       (i_out_expire_gen),
      .i_out_cancel_valid     (i_out_cancel_valid),
      .i_out_cancel_idx       (i_out_cancel_idx),
      .i_out_cancel_gen       (i_out_cancel_gen),
      .o_out_start_valid      (o_out_start_valid),
      .o_out_start_idx        (o_out_start_idx),
      .o_out_start_gen        (o_out_start_gen),
      .o_out_start_age        (o_out_start_age),
      .o_out_stop_valid       (o_out_stop_valid),
      .o_out_stop_idx         (o_out_stop_idx),
      .o_out_stale_set_valid  (o_out_stale_set_valid),
      .o_out_write_lost       (o_out_write_lost),
      .o_out_stale_set_idx    (o_out_stale_set_idx),
      .o_out_stale_set_gen    (o_out_stale_set_gen),
      .o_out_stale_clear_valid(o_out_stale_clear_valid),
      .o_out_stale_clear_idx  (o_out_stale_clear_idx),
      .o_out_stale_clear_gen  (o_out_stale_clear_gen),
      .o_out_cancel_ready     (o_out_cancel_ready),
      .i_in_expire_valid      (i_in_expire_valid),
      .i_in_expire_idx        (i_in_expire_idx),
      .o_in_start_valid       (o_in_start_valid),
      .o_in_start_idx         (o_in_start_idx),
      .o_in_stop_valid        (o_in_stop_valid),
      .o_in_stop_idx          (o_in_stop_idx),
      .i_snp_expire_valid     (i_snp_expire_valid),
      .i_snp_expire_idx       (i_snp_expire_idx),
      .i_snp_expire_count     (i_snp_expire_count),
      .o_snp_start_valid      (o_snp_start_valid),
      .o_snp_start_idx        (o_snp_start_idx),
      .o_snp_lost             (o_snp_lost),
      .o_snp_start_count      (o_snp_start_count),
      .o_snp_stop_valid       (o_snp_stop_valid),
      .o_snp_stop_idx         (o_snp_stop_idx),
      .i_log_closed           (i_log_closed),
      .o_out_err_valid        (o_out_err_valid),
      .o_out_err              (o_out_err),
      .o_out_err_lost         (o_out_err_lost),
      .o_in_err_valid         (o_in_err_valid),
      .o_in_err               (o_in_err),
      .o_in_err_lost          (o_in_err_lost),
      .o_filter_err_valid     (o_filter_err_valid),
      .o_filter_err           (o_filter_err),
      .o_filter_err_lost      (o_filter_err_lost),
      .o_out_occ              (o_out_occ),
      .o_out_occ_ack          (o_out_occ_ack),
      .o_in_busy              (o_in_busy),
      .o_filter_busy          (o_filter_busy)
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
      .i_snp_req_valid(flt_freq_valid),
      .o_snp_req_ready(flt_freq_ready),
      .i_snp_req      (flt_freq),
      .i_in_snp_valid (in_fsnp_valid),
      .o_in_snp_ready (in_fsnp_ready),
      .i_in_snp       (in_fsnp),
      .i_out_rsp_valid(out_rsp_valid),
      .o_out_rsp_ready(out_rsp_ready),
      .i_out_rsp      (out_rsp),
      .i_in_rsp_valid (in_frsp_valid),
      .o_in_rsp_ready (in_frsp_ready),
      .i_in_rsp       (in_frsp),
      .i_snp_rsp_valid(flt_frsp_valid),
      .o_snp_rsp_ready(flt_frsp_ready),
      .i_snp_rsp      (flt_frsp),
      .i_out_dat_valid(out_dat_valid),
      .o_out_dat_ready(out_dat_ready),
      .i_out_dat      (out_dat),
      .i_in_dat_valid (in_fdat_valid),
      .o_in_dat_ready (in_fdat_ready),
      .i_in_dat       (in_fdat),
      .i_snp_dat_valid(flt_fdat_valid),
      .o_snp_dat_ready(flt_fdat_ready),
      .i_snp_dat      (flt_fdat),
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

endmodule
