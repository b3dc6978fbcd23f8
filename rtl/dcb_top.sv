module dcb_top
  import dcb_pkg::*;
  import dcb_regs_pkg::*;
  import dcb_conflict_pkg::*;
#(
    parameter  int unsigned TRACKER_DEPTH = TRACKER_DEPTH_DEFAULT,
    parameter  int unsigned FILTER_SETS   = FILTER_SETS_DEFAULT,
    parameter  int unsigned PA_WIDTH      = PA_WIDTH_DEFAULT,
    localparam int unsigned LINE_W        = PA_WIDTH - LINE_OFFSET_W,
    localparam int unsigned ENTRY_W       = $clog2(TRACKER_DEPTH)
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

  // link receive and transmit
  pool_cfg_t                   pool_cfg;
  logic                        rx_req_valid;
  logic                        rx_req_ready;
  rx_msg_t                     rx_req;
  logic                        rx_snp_valid;
  logic                        rx_snp_ready;
  rx_msg_t                     rx_snp;
  logic                        rx_rsp_out_valid;
  logic                        rx_rsp_out_ready;
  rx_msg_t                     rx_rsp_out;
  logic                        rx_rsp_snp_valid;
  logic                        rx_rsp_snp_ready;
  rx_msg_t                     rx_rsp_snp;
  logic                        rx_dat_out_valid;
  logic                        rx_dat_out_ready;
  rx_dat_t                     rx_dat_out;
  logic                        rx_dat_in_valid;
  logic                        rx_dat_in_ready;
  rx_dat_t                     rx_dat_in;
  logic                        rx_dat_snp_valid;
  logic                        rx_dat_snp_ready;
  rx_dat_t                     rx_dat_snp;
  logic      [  NUM_MARKS-1:0] rx_mark_valid;
  mark_t     [  NUM_MARKS-1:0] rx_mark;
  logic                        rx_err_valid;
  err_rec_t                    rx_err;
  logic        [RX_LOST_W-1:0] link_rx_err_lost;
  msg_step_t [NUM_CLASSES-1:0] rx_count;

  // containment controls shared by the link and the local side
  logic                        contain_tick;
  logic      [            7:0] contain_tick_count;
  logic                        contain_tx_drain;
  logic                        contain_log_closed;
  logic                        contain_rx_flush;
  logic                        rx_link_en;
  logic                        tx_idle;
  logic                        contain_drain_req;
  logic                        contain_clear_stale;
  logic                        contain_hold_new;

  logic                        tx_req_valid;
  logic                        tx_req_ready;
  msg_hdr_t                    tx_req;
  req_check_t                  tx_req_check;
  req_report_t                 tx_req_report;
  logic                        tx_snp_valid;
  logic                        tx_snp_ready;
  msg_hdr_t                    tx_snp;
  logic                        tx_rsp_valid;
  logic                        tx_rsp_ready;
  msg_hdr_t                    tx_rsp;
  logic                        tx_dat_out_valid;
  logic                        tx_dat_out_ready;
  tx_dat_t                     tx_dat_out;
  logic                        tx_dat_in_valid;
  logic                        tx_dat_in_ready;
  tx_dat_t                     tx_dat_in;
  logic                        tx_sent_valid;
  tx_sent_t                    tx_sent;
  logic                        tx_err_valid;
  err_rec_t                    tx_err;
  logic        [TX_LOST_W-1:0] link_tx_err_lost;
  msg_step_t [NUM_CLASSES-1:0] tx_count;

  dcb_link u_link (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .o_link_tx_valid   (o_link_tx_valid),
      .o_link_tx_flit    (o_link_tx_flit),
      .i_link_rx_valid   (i_link_rx_valid),
      .i_link_rx_flit    (i_link_rx_flit),
      .i_link_rx_err     (i_link_rx_err),
      .o_link_crd_ret    (o_link_crd_ret),
      .i_link_crd_ret    (i_link_crd_ret),
      .i_link_up         (i_link_up),
      .i_rx_flush        (contain_rx_flush),
      .i_rx_link_en      (rx_link_en),
      .i_tx_drain        (contain_tx_drain),
      .i_log_closed      (contain_log_closed),
      .o_tx_idle         (tx_idle),
      .i_tick            (contain_tick),
      .i_tick_count      (contain_tick_count),
      .i_pool_cfg        (pool_cfg),
      .o_rx_req_valid    (rx_req_valid),
      .i_rx_req_ready    (rx_req_ready),
      .o_rx_req          (rx_req),
      .o_rx_snp_valid    (rx_snp_valid),
      .i_rx_snp_ready    (rx_snp_ready),
      .o_rx_snp          (rx_snp),
      .o_rx_rsp_out_valid(rx_rsp_out_valid),
      .i_rx_rsp_out_ready(rx_rsp_out_ready),
      .o_rx_rsp_out      (rx_rsp_out),
      .o_rx_rsp_snp_valid(rx_rsp_snp_valid),
      .i_rx_rsp_snp_ready(rx_rsp_snp_ready),
      .o_rx_rsp_snp      (rx_rsp_snp),
      .o_rx_dat_out_valid(rx_dat_out_valid),
      .i_rx_dat_out_ready(rx_dat_out_ready),
      .o_rx_dat_out      (rx_dat_out),
      .o_rx_dat_in_valid (rx_dat_in_valid),
      .i_rx_dat_in_ready (rx_dat_in_ready),
      .o_rx_dat_in       (rx_dat_in),
      .o_rx_dat_snp_valid(rx_dat_snp_valid),
      .i_rx_dat_snp_ready(rx_dat_snp_ready),
      .o_rx_dat_snp      (rx_dat_snp),
      .o_rx_mark_valid   (rx_mark_valid),
      .o_rx_mark         (rx_mark),
      .o_rx_count        (rx_count),
      .o_rx_err_valid    (rx_err_valid),
      .o_rx_err          (rx_err),
      .o_rx_err_lost     (link_rx_err_lost),
      .i_tx_req_valid    (tx_req_valid),
      .o_tx_req_ready    (tx_req_ready),
      .i_tx_req          (tx_req),
      .i_tx_req_check    (tx_req_check),
      .o_tx_req_report   (tx_req_report),
      .i_tx_snp_valid    (tx_snp_valid),
      .o_tx_snp_ready    (tx_snp_ready),
      .i_tx_snp          (tx_snp),
      .i_tx_rsp_valid    (tx_rsp_valid),
      .o_tx_rsp_ready    (tx_rsp_ready),
      .i_tx_rsp          (tx_rsp),
      .i_tx_dat_out_valid(tx_dat_out_valid),
      .o_tx_dat_out_ready(tx_dat_out_ready),
      .i_tx_dat_out      (tx_dat_out),
      .i_tx_dat_in_valid (tx_dat_in_valid),
      .o_tx_dat_in_ready (tx_dat_in_ready),
      .i_tx_dat_in       (tx_dat_in),
      .o_tx_sent_valid   (tx_sent_valid),
      .o_tx_sent         (tx_sent),
      .o_tx_count        (tx_count),
      .o_tx_err_valid    (tx_err_valid),
      .o_tx_err          (tx_err),
      .o_tx_err_lost     (link_tx_err_lost)
  );

  // local side
  logic out_err_valid;
  err_rec_t out_err;
  logic [OUT_LOST_W-1:0] out_err_lost;
  logic out_drained;
  logic out_idle;
  logic [$clog2(TRACKER_DEPTH+1)-1:0] out_occ;
  logic [$clog2(COMPACK_DEPTH+1)-1:0] out_occ_ack;
  logic in_err_valid;
  err_rec_t in_err;
  logic [IN_LOST_W-1:0] in_err_lost;
  logic in_drained;
  logic in_idle;
  logic [$clog2(TRACKER_DEPTH+1)-1:0] in_busy;
  logic flt_idle;
  logic [$clog2(SNOOP_TRACKER_DEPTH+1)-1:0] flt_busy;
  logic flt_err_valid;
  err_rec_t flt_err;
  logic [FILTER_LOST_W-1:0] flt_err_lost;
  logic flt_drained;

  // entry timers
  logic out_expire_valid;
  logic [ENTRY_W-1:0] out_expire_idx;
  gen_t out_expire_gen;
  logic out_cancel_valid;
  logic [ENTRY_W-1:0] out_cancel_idx;
  gen_t out_cancel_gen;
  logic out_start_valid;
  logic [ENTRY_W-1:0] out_start_idx;
  gen_t out_start_gen;
  logic [7:0] out_start_age;
  logic [1:0] out_stop_valid;
  logic [1:0][ENTRY_W-1:0] out_stop_idx;
  logic out_stale_set_valid;
  logic out_write_lost;
  logic [ENTRY_W-1:0] out_stale_set_idx;
  gen_t out_stale_set_gen;
  logic out_stale_clear_valid;
  logic [ENTRY_W-1:0] out_stale_clear_idx;
  gen_t out_stale_clear_gen;
  logic out_cancel_ready;
  logic in_expire_valid;
  logic [ENTRY_W-1:0] in_expire_idx;
  logic snp_expire_valid;
  dcb_filter_pkg::snoop_idx_t snp_expire_idx;
  gen_t snp_expire_count;
  logic in_start_valid;
  logic [ENTRY_W-1:0] in_start_idx;
  logic [1:0] in_stop_valid;
  logic [1:0][ENTRY_W-1:0] in_stop_idx;
  logic snp_start_valid;
  dcb_filter_pkg::snoop_idx_t snp_start_idx;
  logic snp_lost;
  gen_t snp_start_count;
  logic [1:0] snp_stop_valid;
  dcb_filter_pkg::snoop_idx_t [1:0] snp_stop_idx;

  dcb_local #(
      .TRACKER_DEPTH(TRACKER_DEPTH),
      .FILTER_SETS  (FILTER_SETS),
      .LINE_W       (LINE_W)
  ) u_local (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_req_in_valid         (i_req_in_valid),
      .o_req_in_ready         (o_req_in_ready),
      .i_req_in_opcode        (i_req_in_opcode),
      .i_req_in_id            (i_req_in_id),
      .i_req_in_addr          (i_req_in_addr),
      .i_snp_in_valid         (i_snp_in_valid),
      .o_snp_in_ready         (o_snp_in_ready),
      .i_snp_in_opcode        (i_snp_in_opcode),
      .i_snp_in_id            (i_snp_in_id),
      .i_snp_in_addr          (i_snp_in_addr),
      .i_rsp_in_valid         (i_rsp_in_valid),
      .o_rsp_in_ready         (o_rsp_in_ready),
      .i_rsp_in_opcode        (i_rsp_in_opcode),
      .i_rsp_in_id            (i_rsp_in_id),
      .i_rsp_in_idx           (i_rsp_in_idx),
      .i_dat_in_valid         (i_dat_in_valid),
      .o_dat_in_ready         (o_dat_in_ready),
      .i_dat_in_opcode        (i_dat_in_opcode),
      .i_dat_in_id            (i_dat_in_id),
      .i_dat_in_idx           (i_dat_in_idx),
      .i_dat_in_poison        (i_dat_in_poison),
      .i_dat_in_data          (i_dat_in_data),
      .o_req_out_valid        (o_req_out_valid),
      .i_req_out_ready        (i_req_out_ready),
      .o_req_out_opcode       (o_req_out_opcode),
      .o_req_out_id           (o_req_out_id),
      .o_req_out_addr         (o_req_out_addr),
      .o_snp_out_valid        (o_snp_out_valid),
      .i_snp_out_ready        (i_snp_out_ready),
      .o_snp_out_opcode       (o_snp_out_opcode),
      .o_snp_out_id           (o_snp_out_id),
      .o_snp_out_addr         (o_snp_out_addr),
      .o_rsp_out_valid        (o_rsp_out_valid),
      .i_rsp_out_ready        (i_rsp_out_ready),
      .o_rsp_out_opcode       (o_rsp_out_opcode),
      .o_rsp_out_id           (o_rsp_out_id),
      .o_rsp_out_idx          (o_rsp_out_idx),
      .o_dat_out_valid        (o_dat_out_valid),
      .i_dat_out_ready        (i_dat_out_ready),
      .o_dat_out_opcode       (o_dat_out_opcode),
      .o_dat_out_id           (o_dat_out_id),
      .o_dat_out_idx          (o_dat_out_idx),
      .o_dat_out_poison       (o_dat_out_poison),
      .o_dat_out_data         (o_dat_out_data),
      .i_rx_req_valid         (rx_req_valid),
      .o_rx_req_ready         (rx_req_ready),
      .i_rx_req               (rx_req),
      .i_rx_snp_valid         (rx_snp_valid),
      .o_rx_snp_ready         (rx_snp_ready),
      .i_rx_snp               (rx_snp),
      .i_rx_rsp_out_valid     (rx_rsp_out_valid),
      .o_rx_rsp_out_ready     (rx_rsp_out_ready),
      .i_rx_rsp_out           (rx_rsp_out),
      .i_rx_rsp_snp_valid     (rx_rsp_snp_valid),
      .o_rx_rsp_snp_ready     (rx_rsp_snp_ready),
      .i_rx_rsp_snp           (rx_rsp_snp),
      .i_rx_dat_out_valid     (rx_dat_out_valid),
      .o_rx_dat_out_ready     (rx_dat_out_ready),
      .i_rx_dat_out           (rx_dat_out),
      .i_rx_dat_in_valid      (rx_dat_in_valid),
      .o_rx_dat_in_ready      (rx_dat_in_ready),
      .i_rx_dat_in            (rx_dat_in),
      .i_rx_dat_snp_valid     (rx_dat_snp_valid),
      .o_rx_dat_snp_ready     (rx_dat_snp_ready),
      .i_rx_dat_snp           (rx_dat_snp),
      .i_rx_mark_valid        (rx_mark_valid),
      .i_rx_mark              (rx_mark),
      .o_tx_req_valid         (tx_req_valid),
      .i_tx_req_ready         (tx_req_ready),
      .o_tx_req               (tx_req),
      .o_tx_req_check         (tx_req_check),
      .i_tx_req_withdrawn     (tx_req_report.withdrawn),
      .o_tx_snp_valid         (tx_snp_valid),
      .i_tx_snp_ready         (tx_snp_ready),
      .o_tx_snp               (tx_snp),
      .o_tx_rsp_valid         (tx_rsp_valid),
      .i_tx_rsp_ready         (tx_rsp_ready),
      .o_tx_rsp               (tx_rsp),
      .o_tx_dat_out_valid     (tx_dat_out_valid),
      .i_tx_dat_out_ready     (tx_dat_out_ready),
      .o_tx_dat_out           (tx_dat_out),
      .o_tx_dat_in_valid      (tx_dat_in_valid),
      .i_tx_dat_in_ready      (tx_dat_in_ready),
      .o_tx_dat_in            (tx_dat_in),
      .i_tx_sent_valid        (tx_sent_valid),
      .i_tx_sent              (tx_sent),
      .i_link_en              (o_link_en),
      .i_link_up              (i_link_up),
      .i_tick                 (contain_tick),
      .i_tick_count           (contain_tick_count),
      .i_drain_req            (contain_drain_req),
      .i_clear_stale          (contain_clear_stale),
      .i_hold_new             (contain_hold_new),
      .o_out_drained          (out_drained),
      .o_out_idle             (out_idle),
      .o_in_drained           (in_drained),
      .o_in_idle              (in_idle),
      .o_filter_idle          (flt_idle),
      .o_filter_drained       (flt_drained),
      .i_out_expire_valid     (out_expire_valid),
      .i_out_expire_idx       (out_expire_idx),
      .i_out_expire_gen       (out_expire_gen),
      .i_out_cancel_valid     (out_cancel_valid),
      .i_out_cancel_idx       (out_cancel_idx),
      .i_out_cancel_gen       (out_cancel_gen),
      .o_out_start_valid      (out_start_valid),
      .o_out_start_idx        (out_start_idx),
      .o_out_start_gen        (out_start_gen),
      .o_out_start_age        (out_start_age),
      .o_out_stop_valid       (out_stop_valid),
      .o_out_stop_idx         (out_stop_idx),
      .o_out_stale_set_valid  (out_stale_set_valid),
      .o_out_write_lost       (out_write_lost),
      .o_out_stale_set_idx    (out_stale_set_idx),
      .o_out_stale_set_gen    (out_stale_set_gen),
      .o_out_stale_clear_valid(out_stale_clear_valid),
      .o_out_stale_clear_idx  (out_stale_clear_idx),
      .o_out_stale_clear_gen  (out_stale_clear_gen),
      .o_out_cancel_ready     (out_cancel_ready),
      .i_in_expire_valid      (in_expire_valid),
      .i_in_expire_idx        (in_expire_idx),
      .o_in_start_valid       (in_start_valid),
      .o_in_start_idx         (in_start_idx),
      .o_in_stop_valid        (in_stop_valid),
      .o_in_stop_idx          (in_stop_idx),
      .i_snp_expire_valid     (snp_expire_valid),
      .i_snp_expire_idx       (snp_expire_idx),
      .i_snp_expire_count     (snp_expire_count),
      .o_snp_start_valid      (snp_start_valid),
      .o_snp_start_idx        (snp_start_idx),
      .o_snp_lost             (snp_lost),
      .o_snp_start_count      (snp_start_count),
      .o_snp_stop_valid       (snp_stop_valid),
      .o_snp_stop_idx         (snp_stop_idx),
      .i_log_closed           (contain_log_closed),
      .o_out_err_valid        (out_err_valid),
      .o_out_err              (out_err),
      .o_out_err_lost         (out_err_lost),
      .o_in_err_valid         (in_err_valid),
      .o_in_err               (in_err),
      .o_in_err_lost          (in_err_lost),
      .o_filter_err_valid     (flt_err_valid),
      .o_filter_err           (flt_err),
      .o_filter_err_lost      (flt_err_lost),
      .o_out_occ              (out_occ),
      .o_out_occ_ack          (out_occ_ack),
      .o_in_busy              (in_busy),
      .o_filter_busy          (flt_busy)
  );

  // containment and registers
  dcb_control #(
      .TRACKER_DEPTH(TRACKER_DEPTH),
      .FILTER_SETS  (FILTER_SETS),
      .PA_WIDTH     (PA_WIDTH)
  ) u_control (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .o_flush_req            (o_flush_req),
      .i_flush_done           (i_flush_done),
      .i_apb_psel             (i_apb_psel),
      .i_apb_penable          (i_apb_penable),
      .i_apb_pwrite           (i_apb_pwrite),
      .i_apb_paddr            (i_apb_paddr),
      .i_apb_pwdata           (i_apb_pwdata),
      .o_apb_prdata           (o_apb_prdata),
      .o_apb_pready           (o_apb_pready),
      .o_apb_pslverr          (o_apb_pslverr),
      .o_irq                  (o_irq),
      .i_link_up              (i_link_up),
      .o_link_en              (o_link_en),
      .o_rx_link_en           (rx_link_en),
      .o_pool_cfg             (pool_cfg),
      .o_tick                 (contain_tick),
      .o_tick_count           (contain_tick_count),
      .o_tx_drain             (contain_tx_drain),
      .o_log_closed           (contain_log_closed),
      .o_rx_flush             (contain_rx_flush),
      .i_tx_idle              (tx_idle),
      .o_drain_req            (contain_drain_req),
      .o_clear_stale          (contain_clear_stale),
      .o_hold_new             (contain_hold_new),
      .i_out_drained          (out_drained),
      .i_out_idle             (out_idle),
      .i_in_drained           (in_drained),
      .i_in_idle              (in_idle),
      .i_filter_idle          (flt_idle),
      .i_filter_drained       (flt_drained),
      .o_out_expire_valid     (out_expire_valid),
      .o_out_expire_idx       (out_expire_idx),
      .o_out_expire_gen       (out_expire_gen),
      .o_out_cancel_valid     (out_cancel_valid),
      .o_out_cancel_idx       (out_cancel_idx),
      .o_out_cancel_gen       (out_cancel_gen),
      .i_out_start_valid      (out_start_valid),
      .i_out_start_idx        (out_start_idx),
      .i_out_start_gen        (out_start_gen),
      .i_out_start_age        (out_start_age),
      .i_out_stop_valid       (out_stop_valid),
      .i_out_stop_idx         (out_stop_idx),
      .i_out_stale_set_valid  (out_stale_set_valid),
      .i_out_write_lost       (out_write_lost),
      .i_out_stale_set_idx    (out_stale_set_idx),
      .i_out_stale_set_gen    (out_stale_set_gen),
      .i_out_stale_clear_valid(out_stale_clear_valid),
      .i_out_stale_clear_idx  (out_stale_clear_idx),
      .i_out_stale_clear_gen  (out_stale_clear_gen),
      .i_out_cancel_ready     (out_cancel_ready),
      .i_out_req_report       (tx_req_report),
      .o_in_expire_valid      (in_expire_valid),
      .o_in_expire_idx        (in_expire_idx),
      .i_in_start_valid       (in_start_valid),
      .i_in_start_idx         (in_start_idx),
      .i_in_stop_valid        (in_stop_valid),
      .i_in_stop_idx          (in_stop_idx),
      .o_snp_expire_valid     (snp_expire_valid),
      .o_snp_expire_idx       (snp_expire_idx),
      .o_snp_expire_count     (snp_expire_count),
      .i_snp_start_valid      (snp_start_valid),
      .i_snp_start_idx        (snp_start_idx),
      .i_snp_lost             (snp_lost),
      .i_snp_start_count      (snp_start_count),
      .i_snp_stop_valid       (snp_stop_valid),
      .i_snp_stop_idx         (snp_stop_idx),
      .i_rx_err_valid         (rx_err_valid),
      .i_rx_err               (rx_err),
      .i_rx_err_lost          (link_rx_err_lost),
      .i_tx_err_valid         (tx_err_valid),
      .i_tx_err               (tx_err),
      .i_tx_err_lost          (link_tx_err_lost),
      .i_out_err_valid        (out_err_valid),
      .i_out_err              (out_err),
      .i_out_err_lost         (out_err_lost),
      .i_in_err_valid         (in_err_valid),
      .i_in_err               (in_err),
      .i_in_err_lost          (in_err_lost),
      .i_filter_err_valid     (flt_err_valid),
      .i_filter_err           (flt_err),
      .i_filter_err_lost      (flt_err_lost),
      .i_rx_count             (rx_count),
      .i_tx_count             (tx_count),
      .i_out_occ              (out_occ),
      .i_out_occ_ack          (out_occ_ack),
      .i_in_busy              (in_busy),
      .i_filter_busy          (flt_busy)
  );

endmodule
