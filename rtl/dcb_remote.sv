module dcb_remote
  import dcb_pkg::*;
  import dcb_conflict_pkg::*;
  import dcb_filter_pkg::*;
#(
    parameter  int unsigned TRACKER_DEPTH = TRACKER_DEPTH_DEFAULT,
    parameter  int unsigned FILTER_SETS   = FILTER_SETS_DEFAULT,
    parameter  int unsigned LINE_W        = LINE_MAX_W,
    parameter  int unsigned SNOOP_DEPTH   = SNOOP_TRACKER_DEPTH,
    parameter  int unsigned SNOOP_FLOOR   = SNOOP_BACKINV_FLOOR,
    localparam int unsigned ENTRY_W       = $clog2(TRACKER_DEPTH),
    localparam int unsigned ST_W          = $clog2(SNOOP_TRACKER_DEPTH),
    localparam int unsigned BUSY_W        = $clog2(SNOOP_TRACKER_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // far requests from the inbound tracker
    input  logic      i_far_valid,
    output logic      o_far_ready,
    input  far_req_t  i_far,
    output logic      o_far_res_valid,
    output far_res_t  o_far_res,
    output set_idx_t  o_pin_set,
    input  way_mask_t i_pin_ways,
    output logic      o_go_valid,
    output in_idx_t   o_go_entry,
    output logic      o_wake,

    // fabric snoops of local lines
    input  logic     i_fsnp_valid,
    output logic     o_fsnp_ready,
    input  fab_snp_t i_fsnp,

    // link snoops and their answers
    output logic     o_tx_snp_valid,
    input  logic     i_tx_snp_ready,
    output msg_hdr_t o_tx_snp,
    input  logic     i_lrsp_valid,
    output logic     o_lrsp_ready,
    input  rx_msg_t  i_lrsp,
    input  logic     i_ldat_valid,
    output logic     o_ldat_ready,
    input  rx_dat_t  i_ldat,

    // fabric requests, responses and data to the arbiter
    output logic     o_freq_valid,
    input  logic     i_freq_ready,
    output fab_req_t o_freq,
    output logic     o_frsp_valid,
    input  logic     i_frsp_ready,
    output fab_rsp_t o_frsp,
    output logic     o_fdat_valid,
    input  logic     i_fdat_ready,
    output fab_dat_t o_fdat,

    // home answers to back-invalidation snoops
    input  logic     i_hrsp_valid,
    output logic     o_hrsp_ready,
    input  fab_rsp_t i_hrsp,
    input  logic     i_hdat_valid,
    output logic     o_hdat_ready,
    input  fab_dat_t i_hdat,

    // conflict unit port b
    output logic                                 o_bf_valid,
    input  logic                                 i_bf_ready,
    output logic       [               ST_W-1:0] o_bf_entry,
    output logic                                 o_bf_back_inv,
    output logic       [             LINE_W-1:0] o_bf_addr,
    output logic                                 o_room_st,
    input  logic                                 i_res_valid,
    input  look_kind_e                           i_res_kind,
    input  logic       [            ENTRY_W-1:0] i_res_entry,
    input  outcome_e                             i_res_outcome,
    input  logic       [               ST_W-1:0] i_res_join,
    input  logic                                 i_res_keep,
    output logic                                 o_st_alloc_valid,
    output logic       [               ST_W-1:0] o_st_alloc_entry,
    output logic       [             LINE_W-1:0] o_st_alloc_addr,
    output logic       [SNOOP_TRACKER_DEPTH-1:0] o_st_free,

    // containment
    input  logic                    i_drain,
    input  logic                    i_clear_stale,
    output logic                    o_drained,
    output logic                    o_idle,
    output logic       [BUSY_W-1:0] o_busy,
    output logic                    o_start_valid,
    output snoop_idx_t              o_start_idx,
    output logic                    o_lost,
    output gen_t                    o_start_count,
    output logic       [       1:0] o_stop_valid,
    output snoop_idx_t [       1:0] o_stop_idx,
    input  logic                    i_expire_valid,
    input  snoop_idx_t              i_expire_idx,
    input  gen_t                    i_expire_count,
    input  logic                    i_log_closed,
    output logic                    o_err_valid,
    output err_rec_t                o_err,
    output logic [FILTER_LOST_W-1:0] o_err_lost
);

  // inbound tracker side
  logic far_valid;
  logic far_ready;
  far_req_t far_req;
  logic far_res_valid;
  far_res_t far_res;
  set_idx_t pin_set;
  way_mask_t pin_ways;
  logic far_go_valid;
  in_idx_t far_go_entry;
  logic far_wake;

  assign far_valid = i_far_valid;
  assign o_far_ready = far_ready;
  assign far_req = i_far;
  assign o_far_res_valid = far_res_valid;
  assign o_far_res = far_res;
  assign o_pin_set = pin_set;
  assign pin_ways = i_pin_ways;
  assign o_go_valid = far_go_valid;
  assign o_go_entry = far_go_entry;
  assign o_wake = far_wake;

  // fabric and link side
  logic fin_snp_valid;
  logic fin_snp_ready;
  fab_snp_t fin_snp;
  logic tx_snp_valid;
  logic tx_snp_ready;
  msg_hdr_t tx_snp;
  logic rx_rsp_snp_valid;
  logic rx_rsp_snp_ready;
  rx_msg_t rx_rsp_snp;
  logic rx_dat_snp_valid;
  logic rx_dat_snp_ready;
  rx_dat_t rx_dat_snp;
  logic flt_freq_valid;
  logic flt_freq_ready;
  fab_req_t flt_freq;
  logic flt_frsp_valid;
  logic flt_frsp_ready;
  fab_rsp_t flt_frsp;
  logic flt_fdat_valid;
  logic flt_fdat_ready;
  fab_dat_t flt_fdat;
  logic fin_rsp_snp_valid;
  logic fin_rsp_snp_ready;
  fab_rsp_t fin_rsp_snp;
  logic fin_dat_snp_valid;
  logic fin_dat_snp_ready;
  fab_dat_t fin_dat_snp;

  assign fin_snp_valid = i_fsnp_valid;
  assign o_fsnp_ready = fin_snp_ready;
  assign fin_snp = i_fsnp;
  assign o_tx_snp_valid = tx_snp_valid;
  assign tx_snp_ready = i_tx_snp_ready;
  assign o_tx_snp = tx_snp;
  assign rx_rsp_snp_valid = i_lrsp_valid;
  assign o_lrsp_ready = rx_rsp_snp_ready;
  assign rx_rsp_snp = i_lrsp;
  assign rx_dat_snp_valid = i_ldat_valid;
  assign o_ldat_ready = rx_dat_snp_ready;
  assign rx_dat_snp = i_ldat;
  assign o_freq_valid = flt_freq_valid;
  assign flt_freq_ready = i_freq_ready;
  assign o_freq = flt_freq;
  assign o_frsp_valid = flt_frsp_valid;
  assign flt_frsp_ready = i_frsp_ready;
  assign o_frsp = flt_frsp;
  assign o_fdat_valid = flt_fdat_valid;
  assign flt_fdat_ready = i_fdat_ready;
  assign o_fdat = flt_fdat;
  assign fin_rsp_snp_valid = i_hrsp_valid;
  assign o_hrsp_ready = fin_rsp_snp_ready;
  assign fin_rsp_snp = i_hrsp;
  assign fin_dat_snp_valid = i_hdat_valid;
  assign o_hdat_ready = fin_dat_snp_ready;
  assign fin_dat_snp = i_hdat;

  // conflict unit side
  logic look_bf_valid;
  logic look_bf_ready;
  logic [ST_W-1:0] look_bf_entry;
  logic look_bf_back_inv;
  logic [LINE_W-1:0] look_bf_addr;
  logic look_room_st;
  logic look_b_res_valid;
  look_kind_e look_b_res_kind;
  logic [ENTRY_W-1:0] look_b_res_entry;
  outcome_e look_b_res_outcome;
  logic [ST_W-1:0] look_b_res_join;
  logic look_b_res_keep;
  logic look_st_alloc_valid;
  logic [ST_W-1:0] look_st_alloc_entry;
  logic [LINE_W-1:0] look_st_alloc_addr;
  logic [SNOOP_TRACKER_DEPTH-1:0] look_st_free;

  assign o_bf_valid = look_bf_valid;
  assign look_bf_ready = i_bf_ready;
  assign o_bf_entry = look_bf_entry;
  assign o_bf_back_inv = look_bf_back_inv;
  assign o_bf_addr = look_bf_addr;
  assign o_room_st = look_room_st;
  assign look_b_res_valid = i_res_valid;
  assign look_b_res_kind = i_res_kind;
  assign look_b_res_entry = i_res_entry;
  assign look_b_res_outcome = i_res_outcome;
  assign look_b_res_join = i_res_join;
  assign look_b_res_keep = i_res_keep;
  assign o_st_alloc_valid = look_st_alloc_valid;
  assign o_st_alloc_entry = look_st_alloc_entry;
  assign o_st_alloc_addr = look_st_alloc_addr;
  assign o_st_free = look_st_free;

  // containment side
  logic contain_drain_req;
  logic contain_clear_stale;
  logic flt_drained;
  logic flt_idle;
  logic [$clog2(SNOOP_DEPTH+1)-1:0] flt_busy;
  logic snp_start_valid;
  snoop_idx_t snp_start_idx;
  gen_t snp_start_count;
  logic [1:0] snp_stop_valid;
  snoop_idx_t [1:0] snp_stop_idx;
  logic snp_expire_valid;
  snoop_idx_t snp_expire_idx;
  gen_t snp_expire_count;
  logic flt_err_valid;
  err_rec_t flt_err;
  logic [FILTER_LOST_W-1:0] flt_err_lost;
  logic flt_lost;

  assign contain_drain_req = i_drain;
  assign contain_clear_stale = i_clear_stale;
  assign o_drained = flt_drained;
  assign o_idle = flt_idle;
  assign o_busy = BUSY_W'(flt_busy);
  assign o_start_valid = snp_start_valid;
  assign o_start_idx = snp_start_idx;
  assign o_lost = flt_lost;
  assign o_start_count = snp_start_count;
  assign o_stop_valid = snp_stop_valid;
  assign o_stop_idx = snp_stop_idx;
  assign snp_expire_valid = i_expire_valid;
  assign snp_expire_idx = i_expire_idx;
  assign snp_expire_count = i_expire_count;
  assign o_err_valid = flt_err_valid;
  assign o_err = flt_err;
  assign o_err_lost = flt_err_lost;

  // filter, conflict request path and snoop timers
  logic flt_cfl_req_valid;
  logic flt_cfl_req_ready;
  cfl_req_t flt_cfl_req;
  logic flt_cfl_res_valid;
  cfl_res_t flt_cfl_res;
  logic [SNOOP_DEPTH-1:0] flt_cfl_freed;
  logic flt_expire_valid;
  snoop_idx_t flt_expire_idx;
  gen_t flt_expire_count;
  logic [SNOOP_DEPTH-1:0] flt_timer_start;
  gen_t [SNOOP_DEPTH-1:0] flt_timer_count;
  logic [SNOOP_DEPTH-1:0] flt_timed;
  logic flt_sweep_start;
  logic flt_sweep_done;

  dcb_filter #(
      .FILTER_SETS(FILTER_SETS),
      .LINE_W     (LINE_W),
      .SNOOP_DEPTH(SNOOP_DEPTH),
      .SNOOP_FLOOR(SNOOP_FLOOR)
  ) u_filter (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_far_valid    (far_valid),
      .o_far_ready    (far_ready),
      .i_far          (far_req),
      .o_far_res_valid(far_res_valid),
      .o_far_res      (far_res),
      .o_pin_set      (pin_set),
      .i_pin_ways     (pin_ways),
      .o_go_valid     (far_go_valid),
      .o_go_entry     (far_go_entry),
      .o_wake         (far_wake),
      .i_fsnp_valid   (fin_snp_valid),
      .o_fsnp_ready   (fin_snp_ready),
      .i_fsnp         (fin_snp),
      .o_cfl_req_valid(flt_cfl_req_valid),
      .i_cfl_req_ready(flt_cfl_req_ready),
      .o_cfl_req      (flt_cfl_req),
      .i_cfl_res_valid(flt_cfl_res_valid),
      .i_cfl_res      (flt_cfl_res),
      .o_cfl_freed    (flt_cfl_freed),
      .o_tx_snp_valid (tx_snp_valid),
      .i_tx_snp_ready (tx_snp_ready),
      .o_tx_snp       (tx_snp),
      .i_lrsp_valid   (rx_rsp_snp_valid),
      .o_lrsp_ready   (rx_rsp_snp_ready),
      .i_lrsp         (rx_rsp_snp),
      .i_ldat_valid   (rx_dat_snp_valid),
      .o_ldat_ready   (rx_dat_snp_ready),
      .i_ldat         (rx_dat_snp),
      .o_freq_valid   (flt_freq_valid),
      .i_freq_ready   (flt_freq_ready),
      .o_freq         (flt_freq),
      .o_frsp_valid   (flt_frsp_valid),
      .i_frsp_ready   (flt_frsp_ready),
      .o_frsp         (flt_frsp),
      .o_fdat_valid   (flt_fdat_valid),
      .i_fdat_ready   (flt_fdat_ready),
      .o_fdat         (flt_fdat),
      .i_hrsp_valid   (fin_rsp_snp_valid),
      .o_hrsp_ready   (fin_rsp_snp_ready),
      .i_hrsp         (fin_rsp_snp),
      .i_hdat_valid   (fin_dat_snp_valid),
      .o_hdat_ready   (fin_dat_snp_ready),
      .i_hdat         (fin_dat_snp),
      .i_expire_valid (flt_expire_valid),
      .i_expire_idx   (flt_expire_idx),
      .i_expire_count (flt_expire_count),
      .o_timer_start  (flt_timer_start),
      .o_timer_count  (flt_timer_count),
      .o_timed        (flt_timed),
      .o_lost         (flt_lost),
      .i_drain        (contain_drain_req),
      .i_stale_clear  (contain_clear_stale),
      .i_sweep_start  (flt_sweep_start),
      .o_sweep_done   (flt_sweep_done),
      .o_idle         (flt_idle),
      .o_busy         (flt_busy),
      .i_log_closed   (i_log_closed),
      .o_err_valid    (flt_err_valid),
      .o_err          (flt_err),
      .o_err_lost     (flt_err_lost)
  );

  dcb_filter_cfl #(
      .TRACKER_DEPTH(TRACKER_DEPTH),
      .LINE_W       (LINE_W)
  ) u_filter_cfl (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfl_req_valid (flt_cfl_req_valid),
      .o_cfl_req_ready (flt_cfl_req_ready),
      .i_cfl_req       (flt_cfl_req),
      .o_cfl_res_valid (flt_cfl_res_valid),
      .o_cfl_res       (flt_cfl_res),
      .i_cfl_freed     (SNOOP_TRACKER_DEPTH'(flt_cfl_freed)),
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
      .o_st_free       (look_st_free)
  );

  dcb_filter_contain #(
      .SNOOPS(SNOOP_DEPTH)
  ) u_filter_contain (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_timer_start (flt_timer_start),
      .i_timer_count (flt_timer_count),
      .i_timed       (flt_timed),
      .o_expire_valid(flt_expire_valid),
      .o_expire_idx  (flt_expire_idx),
      .o_expire_count(flt_expire_count),
      .o_sweep_start (flt_sweep_start),
      .i_sweep_done  (flt_sweep_done),
      .i_idle        (flt_idle),
      .o_start_valid (snp_start_valid),
      .o_start_idx   (snp_start_idx),
      .o_start_count (snp_start_count),
      .o_stop_valid  (snp_stop_valid),
      .o_stop_idx    (snp_stop_idx),
      .i_expire_valid(snp_expire_valid),
      .i_expire_idx  (snp_expire_idx),
      .i_expire_count(snp_expire_count),
      .i_drain       (contain_drain_req),
      .o_drained     (flt_drained)
  );

endmodule
