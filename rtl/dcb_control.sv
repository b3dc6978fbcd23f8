module dcb_control
  import dcb_pkg::*;
  import dcb_regs_pkg::*;
#(
    parameter  int unsigned TRACKER_DEPTH = TRACKER_DEPTH_DEFAULT,
    parameter  int unsigned FILTER_SETS   = FILTER_SETS_DEFAULT,
    parameter  int unsigned PA_WIDTH      = PA_WIDTH_DEFAULT,
    localparam int unsigned ENTRY_W       = $clog2(TRACKER_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // fabric flush of remote lines
    output logic o_flush_req,
    input  logic i_flush_done,

    // apb
    input  logic        i_apb_psel,
    input  logic        i_apb_penable,
    input  logic        i_apb_pwrite,
    input  logic [11:0] i_apb_paddr,
    input  logic [31:0] i_apb_pwdata,
    output logic [31:0] o_apb_prdata,
    output logic        o_apb_pready,
    output logic        o_apb_pslverr,
    output logic        o_irq,

    // link and drain control
    input  logic            i_link_up,
    output logic            o_link_en,
    output logic            o_rx_link_en,
    output pool_cfg_t       o_pool_cfg,
    output logic            o_tick,
    output logic      [7:0] o_tick_count,
    output logic            o_tx_drain,
    output logic            o_log_closed,
    output logic            o_rx_flush,
    input  logic            i_tx_idle,
    output logic            o_drain_req,
    output logic            o_clear_stale,
    output logic            o_hold_new,
    input  logic            i_out_drained,
    input  logic            i_out_idle,
    input  logic            i_in_drained,
    input  logic            i_in_idle,
    input  logic            i_filter_idle,
    input  logic            i_filter_drained,

    // outbound timers
    output logic                            o_out_expire_valid,
    output logic [ENTRY_W-1:0]              o_out_expire_idx,
    output gen_t                            o_out_expire_gen,
    output logic                            o_out_cancel_valid,
    output logic [ENTRY_W-1:0]              o_out_cancel_idx,
    output gen_t                            o_out_cancel_gen,
    input  logic                            i_out_start_valid,
    input  logic [ENTRY_W-1:0]              i_out_start_idx,
    input  gen_t                            i_out_start_gen,
    input  logic [        7:0]              i_out_start_age,
    input  logic [        1:0]              i_out_stop_valid,
    input  logic [        1:0][ENTRY_W-1:0] i_out_stop_idx,
    input  logic                            i_out_stale_set_valid,
    input  logic                            i_out_write_lost,
    input  logic [ENTRY_W-1:0]              i_out_stale_set_idx,
    input  gen_t                            i_out_stale_set_gen,
    input  logic                            i_out_stale_clear_valid,
    input  logic [ENTRY_W-1:0]              i_out_stale_clear_idx,
    input  gen_t                            i_out_stale_clear_gen,
    input  logic                            i_out_cancel_ready,
    input  req_report_t                     i_out_req_report,

    // inbound timers
    output logic                            o_in_expire_valid,
    output logic [ENTRY_W-1:0]              o_in_expire_idx,
    input  logic                            i_in_start_valid,
    input  logic [ENTRY_W-1:0]              i_in_start_idx,
    input  logic [        1:0]              i_in_stop_valid,
    input  logic [        1:0][ENTRY_W-1:0] i_in_stop_idx,

    // snoop timers
    output logic                             o_snp_expire_valid,
    output dcb_filter_pkg::snoop_idx_t       o_snp_expire_idx,
    output gen_t                             o_snp_expire_count,
    input  logic                             i_snp_start_valid,
    input  dcb_filter_pkg::snoop_idx_t       i_snp_start_idx,
    input  logic                             i_snp_lost,
    input  gen_t                             i_snp_start_count,
    input  logic                       [1:0] i_snp_stop_valid,
    input  dcb_filter_pkg::snoop_idx_t [1:0] i_snp_stop_idx,

    // error records
    input logic           i_rx_err_valid,
    input err_rec_t       i_rx_err,
    input logic     [RX_LOST_W-1:0] i_rx_err_lost,
    input logic           i_tx_err_valid,
    input err_rec_t       i_tx_err,
    input logic     [TX_LOST_W-1:0] i_tx_err_lost,
    input logic           i_out_err_valid,
    input err_rec_t       i_out_err,
    input logic     [OUT_LOST_W-1:0] i_out_err_lost,
    input logic     [IN_LOST_W-1:0] i_in_err_lost,
    input logic           i_in_err_valid,
    input err_rec_t       i_in_err,
    input logic           i_filter_err_valid,
    input err_rec_t       i_filter_err,
    input logic     [FILTER_LOST_W-1:0] i_filter_err_lost,

    // occupancy and counters
    input msg_step_t [                  NUM_CLASSES-1:0] i_rx_count,
    input msg_step_t [                  NUM_CLASSES-1:0] i_tx_count,
    input logic      [      $clog2(TRACKER_DEPTH+1)-1:0] i_out_occ,
    input logic      [      $clog2(COMPACK_DEPTH+1)-1:0] i_out_occ_ack,
    input logic      [      $clog2(TRACKER_DEPTH+1)-1:0] i_in_busy,
    input logic      [$clog2(SNOOP_TRACKER_DEPTH+1)-1:0] i_filter_busy
);

  // registers
  logic                         cfg_link_en;
  logic                         cfg_quiesce;
  logic     [TICK_PERIOD_W-1:0] cfg_tick_period;
  logic     [ TICK_COUNT_W-1:0] cfg_tick_count;
  logic                         contain_link_en_clear;
  logic                         contain_draining;
  logic                         regs_log_pop;
  logic                         regs_log_lost_clear;

  // containment
  logic                         contain_quiesced;
  logic                         contain_rec_valid;
  err_rec_t                     contain_rec;
  logic                         contain_rec_logged;
  logic                         contain_rec_lost;
  logic                         log_valid;
  err_rec_t                     log_head;
  logic     [              5:0] log_count;
  logic     [             15:0] log_lost;

  dcb_contain #(
      .TRACKER_DEPTH(TRACKER_DEPTH)
  ) u_contain (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_cfg_link_en          (cfg_link_en),
      .i_cfg_quiesce          (cfg_quiesce),
      .i_cfg_tick_period      (cfg_tick_period),
      .i_cfg_tick_count       (cfg_tick_count),
      .o_link_en              (o_link_en),
      .o_link_en_clear        (contain_link_en_clear),
      .o_draining             (contain_draining),
      .o_quiesced             (contain_quiesced),
      .i_link_up              (i_link_up),
      .o_tick                 (o_tick),
      .o_tick_count           (o_tick_count),
      .o_tx_drain             (o_tx_drain),
      .i_tx_idle              (i_tx_idle),
      .o_rx_flush             (o_rx_flush),
      .o_flush_req            (o_flush_req),
      .i_flush_done           (i_flush_done),
      .o_drain_req            (o_drain_req),
      .o_clear_stale          (o_clear_stale),
      .o_hold_new             (o_hold_new),
      .i_out_drained          (i_out_drained),
      .i_in_drained           (i_in_drained),
      .i_filter_drained       (i_filter_drained),
      .i_out_idle             (i_out_idle),
      .i_in_idle              (i_in_idle),
      .i_filter_idle          (i_filter_idle),
      .i_out_start_valid      (i_out_start_valid),
      .i_out_start_idx        (i_out_start_idx),
      .i_out_start_gen        (i_out_start_gen),
      .i_out_start_age        (i_out_start_age),
      .i_out_stop_valid       (i_out_stop_valid),
      .i_out_stop_idx         (i_out_stop_idx),
      .o_out_expire_valid     (o_out_expire_valid),
      .o_out_expire_idx       (o_out_expire_idx),
      .o_out_expire_gen       (o_out_expire_gen),
      .i_out_write_lost       (i_out_write_lost),
      .i_out_stale_set_valid  (i_out_stale_set_valid),
      .i_out_stale_set_idx    (i_out_stale_set_idx),
      .i_out_stale_set_gen    (i_out_stale_set_gen),
      .i_out_stale_clear_valid(i_out_stale_clear_valid),
      .i_out_stale_clear_idx  (i_out_stale_clear_idx),
      .i_out_stale_clear_gen  (i_out_stale_clear_gen),
      .o_out_cancel_valid     (o_out_cancel_valid),
      .i_out_cancel_ready     (i_out_cancel_ready),
      .o_out_cancel_idx       (o_out_cancel_idx),
      .o_out_cancel_gen       (o_out_cancel_gen),
      .i_out_req_report       (i_out_req_report),
      .i_snp_start_valid      (i_snp_start_valid),
      .i_snp_start_idx        (i_snp_start_idx),
      .i_snp_lost             (i_snp_lost),
      .i_snp_start_count      (i_snp_start_count),
      .i_snp_stop_valid       (i_snp_stop_valid),
      .i_snp_stop_idx         (i_snp_stop_idx),
      .o_snp_expire_valid     (o_snp_expire_valid),
      .o_snp_expire_idx       (o_snp_expire_idx),
      .o_snp_expire_count     (o_snp_expire_count),
      .i_in_start_valid       (i_in_start_valid),
      .i_in_start_idx         (i_in_start_idx),
      .i_in_stop_valid        (i_in_stop_valid),
      .i_in_stop_idx          (i_in_stop_idx),
      .o_in_expire_valid      (o_in_expire_valid),
      .o_in_expire_idx        (o_in_expire_idx),
      .i_rx_err_valid         (i_rx_err_valid),
      .i_rx_err               (i_rx_err),
      .i_tx_err_valid         (i_tx_err_valid),
      .i_tx_err               (i_tx_err),
      .i_out_err_valid        (i_out_err_valid),
      .i_out_err              (i_out_err),
      .i_in_err_valid         (i_in_err_valid),
      .i_in_err               (i_in_err),
      .i_filter_err_valid     (i_filter_err_valid),
      .i_filter_err           (i_filter_err),
      .i_filter_err_lost      (i_filter_err_lost),
      .i_out_err_lost         (i_out_err_lost),
      .i_in_err_lost          (i_in_err_lost),
      .i_tx_err_lost          (i_tx_err_lost),
      .i_rx_err_lost          (i_rx_err_lost),
      .o_rec_valid            (contain_rec_valid),
      .o_rec                  (contain_rec),
      .o_rec_logged           (contain_rec_logged),
      .o_rec_lost             (contain_rec_lost),
      .o_log_valid            (log_valid),
      .o_log_head             (log_head),
      .i_log_pop              (regs_log_pop),
      .o_log_count            (log_count),
      .o_log_closed           (o_log_closed),
      .o_log_lost             (log_lost),
      .i_log_lost_clear       (regs_log_lost_clear)
  );

  // apb registers
  dcb_regs #(
      .TRACKER_DEPTH(TRACKER_DEPTH),
      .FILTER_SETS  (FILTER_SETS),
      .PA_WIDTH     (PA_WIDTH)
  ) u_regs (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_apb_psel          (i_apb_psel),
      .i_apb_penable       (i_apb_penable),
      .i_apb_pwrite        (i_apb_pwrite),
      .i_apb_paddr         (i_apb_paddr),
      .i_apb_pwdata        (i_apb_pwdata),
      .o_apb_prdata        (o_apb_prdata),
      .o_apb_pready        (o_apb_pready),
      .o_apb_pslverr       (o_apb_pslverr),
      .o_irq               (o_irq),
      .o_link_en           (cfg_link_en),
      .o_rx_link_en        (o_rx_link_en),
      .i_link_en_clr       (contain_link_en_clear),
      .o_quiesce           (cfg_quiesce),
      .o_tick_period       (cfg_tick_period),
      .o_tick_count        (cfg_tick_count),
      .o_pool_cfg          (o_pool_cfg),
      .i_link_up           (i_link_up),
      .i_draining          (contain_draining),
      .i_quiesced          (contain_quiesced),
      .i_flush_req         (o_flush_req),
      .i_occ_outbound      (OCC_TRACKER_W'(i_out_occ)),
      .i_occ_inbound       (OCC_TRACKER_W'(i_in_busy)),
      .i_occ_compack       (OCC_TABLE_W'(i_out_occ_ack)),
      .i_occ_snoop         (OCC_TABLE_W'(i_filter_busy)),
      .i_log_valid         (log_valid),
      .i_log_rec           (log_head),
      .i_log_count         (log_count),
      .o_log_pop           (regs_log_pop),
      .i_log_overflow      (log_lost),
      .o_log_overflow_clear(regs_log_lost_clear),
      .i_rec_valid         (contain_rec_valid),
      .i_rec               (contain_rec),
      .i_rec_logged        (contain_rec_logged),
      .i_rec_lost          (contain_rec_lost),
      .i_tx_count          (i_tx_count),
      .i_rx_count          (i_rx_count)
  );

endmodule
