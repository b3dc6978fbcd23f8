module dcb_top
  import dcb_pkg::*;
  import dcb_regs_pkg::*;
  import dcb_conflict_pkg::*;
#(
    parameter int unsigned TRACKER_DEPTH = TRACKER_DEPTH_DEFAULT,
    parameter int unsigned FILTER_SETS = FILTER_SETS_DEFAULT,
    parameter int unsigned PA_WIDTH = PA_WIDTH_DEFAULT,
    localparam int unsigned LINE_W = PA_WIDTH - LINE_OFFSET_W,
    localparam int unsigned ENTRY_W = $clog2(TRACKER_DEPTH),
    localparam int unsigned ACK_W = $clog2(COMPACK_DEPTH),
    localparam int unsigned ST_W = $clog2(SNOOP_TRACKER_DEPTH)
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

  // link receive and transmit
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
  logic link_rx_err_lost;
  msg_step_t [NUM_CLASSES-1:0] rx_count;

  // containment controls shared by the link units
  logic contain_tick;
  logic [7:0] contain_tick_count;
  logic contain_tx_drain;
  logic contain_rx_flush;
  logic tx_idle;
  logic contain_drain_req;
  logic contain_clear_stale;
  logic contain_hold_new;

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
  logic link_tx_err_lost;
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
      .i_tx_drain        (contain_tx_drain),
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

  // conflict unit
  logic look_a_valid;
  logic look_a_ready;
  logic [ENTRY_W-1:0] look_a_entry;
  logic [LINE_W-1:0] look_a_addr;
  logic look_a_hold;
  logic look_a_res_valid;
  logic [ENTRY_W-1:0] look_a_res_entry;
  logic look_a_res_proceed;
  logic [LINE_W-1:0] look_a_res_addr;
  logic [TRACKER_DEPTH-1:0] look_out_free;
  logic [TRACKER_DEPTH-1:0] look_out_arrived;
  logic look_ack_alloc_valid;
  logic [ACK_W-1:0] look_ack_alloc_entry;
  logic [ENTRY_W-1:0] look_ack_alloc_from;
  logic look_ack_free_valid;
  logic [ACK_W-1:0] look_ack_free_entry;
  logic look_bi_valid;
  logic look_bi_ready;
  logic [ENTRY_W-1:0] look_bi_entry;
  logic look_bi_snoop;
  logic [LINE_W-1:0] look_bi_addr;
  logic look_room_req;
  logic look_room_snp;
  logic look_b_res_valid;
  look_kind_e look_b_res_kind;
  logic [ENTRY_W-1:0] look_b_res_entry;
  outcome_e look_b_res_outcome;
  logic [LINE_W-1:0] look_b_res_addr;
  logic [TRACKER_DEPTH-1:0] look_in_free;
  logic [TRACKER_DEPTH-1:0] look_in_answered;
  logic [TRACKER_DEPTH-1:0] look_in_write;
  logic look_bf_valid;
  logic look_bf_ready;
  logic [ST_W-1:0] look_bf_entry;
  logic look_bf_back_inv;
  logic [LINE_W-1:0] look_bf_addr;
  logic look_room_st;
  logic [ST_W-1:0] look_b_res_join;
  logic look_b_res_keep;
  logic look_st_alloc_valid;
  logic [ST_W-1:0] look_st_alloc_entry;
  logic [LINE_W-1:0] look_st_alloc_addr;
  logic [SNOOP_TRACKER_DEPTH-1:0] look_st_free;
  logic [1:0][ENTRY_W-1:0] look_in_rd_entry;
  logic [1:0][LINE_W-1:0] look_in_rd_addr;
  logic [TRACKER_DEPTH-1:0] look_out_write;
  logic look_snp_data_valid;
  logic [ENTRY_W-1:0] look_snp_data_entry;
  logic look_wb_taken_valid;
  logic [ENTRY_W-1:0] look_wb_taken_idx;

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
      .o_wb_taken_idx   (look_wb_taken_idx)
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
  logic [1:0] out_err_lost;
  logic out_drained;
  logic out_idle;
  logic out_expire_valid;
  logic [ENTRY_W-1:0] out_expire_idx;
  gen_t out_expire_gen;
  logic out_cancel_valid;
  logic [ENTRY_W-1:0] out_cancel_idx;
  gen_t out_cancel_gen;
  logic out_start_valid;
  logic [ENTRY_W-1:0] out_start_idx;
  gen_t out_start_gen;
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
  logic [$clog2(TRACKER_DEPTH+1)-1:0] out_occ;
  logic [$clog2(COMPACK_DEPTH+1)-1:0] out_occ_ack;

  // the far snoop that takes a waiting WriteBack's data names its entry here
  logic out_wb_taken_valid;
  logic [ENTRY_W-1:0] out_wb_taken_idx;

  assign out_wb_taken_valid = look_wb_taken_valid;
  assign out_wb_taken_idx   = look_wb_taken_idx;

  dcb_out_tracker #(
      .TRACKER_DEPTH(TRACKER_DEPTH),
      .LINE_W       (LINE_W)
  ) u_out_tracker (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_req_valid        (fin_req_valid),
      .o_req_ready        (fin_req_ready),
      .i_req              (fin_req),
      .i_ack_valid        (fin_rsp_out_valid),
      .o_ack_ready        (fin_rsp_out_ready),
      .i_ack              (fin_rsp_out),
      .i_wdat_valid       (fin_dat_out_valid),
      .o_wdat_ready       (fin_dat_out_ready),
      .i_wdat             (fin_dat_out),
      .o_rsp_valid        (out_rsp_valid),
      .i_rsp_ready        (out_rsp_ready),
      .o_rsp              (out_rsp),
      .o_dat_valid        (out_dat_valid),
      .i_dat_ready        (out_dat_ready),
      .o_dat              (out_dat),
      .o_tx_req_valid     (tx_req_valid),
      .i_tx_req_ready     (tx_req_ready),
      .o_tx_req           (tx_req),
      .o_tx_dat_valid     (tx_dat_out_valid),
      .i_tx_dat_ready     (tx_dat_out_ready),
      .o_tx_dat           (tx_dat_out),
      .i_sent_valid       (tx_sent_valid && (tx_sent.src == SRC_OUT)),
      .i_sent             (tx_sent),
      .i_lrsp_valid       (rx_rsp_out_valid),
      .o_lrsp_ready       (rx_rsp_out_ready),
      .i_lrsp             (rx_rsp_out),
      .i_ldat_valid       (rx_dat_out_valid),
      .o_ldat_ready       (rx_dat_out_ready),
      .i_ldat             (rx_dat_out),
      .i_mark_valid       (rx_mark_valid),
      .i_mark             (rx_mark),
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
      .i_link_en          (o_link_en),
      .i_hold_new         (contain_hold_new),
      .i_drain            (contain_drain_req),
      .i_clear_stale      (contain_clear_stale),
      .o_drained          (out_drained),
      .o_idle             (out_idle),
      .o_start_valid      (out_start_valid),
      .o_start_idx        (out_start_idx),
      .o_start_gen        (out_start_gen),
      .o_stop_valid       (out_stop_valid),
      .o_stop_idx         (out_stop_idx),
      .i_expire_valid     (out_expire_valid),
      .i_expire_idx       (out_expire_idx),
      .i_expire_gen       (out_expire_gen),
      .o_stale_set_valid  (out_stale_set_valid),
      .o_stale_set_idx    (out_stale_set_idx),
      .o_stale_set_gen    (out_stale_set_gen),
      .o_write_lost       (out_write_lost),
      .o_stale_clear_valid(out_stale_clear_valid),
      .o_stale_clear_idx  (out_stale_clear_idx),
      .o_stale_clear_gen  (out_stale_clear_gen),
      .i_cancel_valid     (out_cancel_valid),
      .o_cancel_ready     (out_cancel_ready),
      .i_cancel_idx       (out_cancel_idx),
      .i_cancel_gen       (out_cancel_gen),
      .i_wb_taken_valid   (out_wb_taken_valid),
      .i_wb_taken_idx     (out_wb_taken_idx),
      .o_occ              (out_occ),
      .o_occ_ack          (out_occ_ack),
      .i_tick             (contain_tick),
      .i_tick_count       (contain_tick_count),
      .o_err_valid        (out_err_valid),
      .o_err              (out_err),
      .o_err_lost         (out_err_lost)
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
  logic in_expire_valid;
  logic [ENTRY_W-1:0] in_expire_idx;
  logic snp_expire_valid;
  dcb_filter_pkg::snoop_idx_t snp_expire_idx;
  logic far_valid;
  logic far_ready;
  dcb_filter_pkg::far_req_t far_req;
  logic far_res_valid;
  dcb_filter_pkg::far_res_t far_res;
  dcb_filter_pkg::set_idx_t pin_set;
  dcb_filter_pkg::way_mask_t pin_ways;
  logic far_go_valid;
  dcb_filter_pkg::in_idx_t far_go_entry;
  logic far_wake;
  logic in_start_valid;
  logic [ENTRY_W-1:0] in_start_idx;
  logic [1:0] in_stop_valid;
  logic [1:0][ENTRY_W-1:0] in_stop_idx;
  logic in_drained;
  logic in_idle;
  logic [$clog2(TRACKER_DEPTH+1)-1:0] in_busy;

  dcb_in_tracker #(
      .TRACKER_DEPTH(TRACKER_DEPTH),
      .LINE_W       (LINE_W)
  ) u_in_tracker (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_lreq_valid         (rx_req_valid),
      .o_lreq_ready         (rx_req_ready),
      .i_lreq               (rx_req),
      .i_lsnp_valid         (rx_snp_valid),
      .o_lsnp_ready         (rx_snp_ready),
      .i_lsnp               (rx_snp),
      .i_ldat_valid         (rx_dat_in_valid),
      .o_ldat_ready         (rx_dat_in_ready),
      .i_ldat               (rx_dat_in),
      .o_freq_valid         (in_freq_valid),
      .i_freq_ready         (in_freq_ready),
      .o_freq               (in_freq),
      .o_fsnp_valid         (in_fsnp_valid),
      .i_fsnp_ready         (in_fsnp_ready),
      .o_fsnp               (in_fsnp),
      .o_frsp_valid         (in_frsp_valid),
      .i_frsp_ready         (in_frsp_ready),
      .o_frsp               (in_frsp),
      .o_fdat_valid         (in_fdat_valid),
      .i_fdat_ready         (in_fdat_ready),
      .o_fdat               (in_fdat),
      .i_hrsp_valid         (fin_rsp_in_valid),
      .o_hrsp_ready         (fin_rsp_in_ready),
      .i_hrsp               (fin_rsp_in),
      .i_hdat_valid         (fin_dat_in_valid),
      .o_hdat_ready         (fin_dat_in_ready),
      .i_hdat               (fin_dat_in),
      .o_tx_rsp_valid       (tx_rsp_valid),
      .i_tx_rsp_ready       (tx_rsp_ready),
      .o_tx_rsp             (tx_rsp),
      .o_tx_dat_valid       (tx_dat_in_valid),
      .i_tx_dat_ready       (tx_dat_in_ready),
      .o_tx_dat             (tx_dat_in),
      .i_sent_valid         (tx_sent_valid && (tx_sent.src == SRC_IN)),
      .i_sent               (tx_sent),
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
      .o_start_valid        (in_start_valid),
      .o_start_idx          (in_start_idx),
      .o_stop_valid         (in_stop_valid),
      .o_stop_idx           (in_stop_idx),
      .i_expire_valid       (in_expire_valid),
      .i_expire_idx         (in_expire_idx),
      .i_drain              (contain_drain_req),
      .i_hold               (contain_hold_new),
      .o_drained            (in_drained),
      .o_idle               (in_idle),
      .o_busy               (in_busy),
      .o_err_valid          (in_err_valid),
      .o_err                (in_err)
  );

  // remote filter and snoop tracker
  logic flt_freq_valid;
  logic flt_freq_ready;
  fab_req_t flt_freq;
  logic flt_frsp_valid;
  logic flt_frsp_ready;
  fab_rsp_t flt_frsp;
  logic flt_fdat_valid;
  logic flt_fdat_ready;
  fab_dat_t flt_fdat;
  logic flt_idle;
  logic [$clog2(SNOOP_TRACKER_DEPTH+1)-1:0] flt_busy;
  logic flt_err_valid;
  err_rec_t flt_err;
  logic flt_err_lost;
  logic flt_drained;
  logic snp_start_valid;
  dcb_filter_pkg::snoop_idx_t snp_start_idx;
  logic snp_start_resend;
  logic [1:0] snp_stop_valid;
  dcb_filter_pkg::snoop_idx_t [1:0] snp_stop_idx;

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
      .i_fsnp_valid    (fin_snp_valid),
      .o_fsnp_ready    (fin_snp_ready),
      .i_fsnp          (fin_snp),
      .o_tx_snp_valid  (tx_snp_valid),
      .i_tx_snp_ready  (tx_snp_ready),
      .o_tx_snp        (tx_snp),
      .i_lrsp_valid    (rx_rsp_snp_valid),
      .o_lrsp_ready    (rx_rsp_snp_ready),
      .i_lrsp          (rx_rsp_snp),
      .i_ldat_valid    (rx_dat_snp_valid),
      .o_ldat_ready    (rx_dat_snp_ready),
      .i_ldat          (rx_dat_snp),
      .o_freq_valid    (flt_freq_valid),
      .i_freq_ready    (flt_freq_ready),
      .o_freq          (flt_freq),
      .o_frsp_valid    (flt_frsp_valid),
      .i_frsp_ready    (flt_frsp_ready),
      .o_frsp          (flt_frsp),
      .o_fdat_valid    (flt_fdat_valid),
      .i_fdat_ready    (flt_fdat_ready),
      .o_fdat          (flt_fdat),
      .i_hrsp_valid    (fin_rsp_snp_valid),
      .o_hrsp_ready    (fin_rsp_snp_ready),
      .i_hrsp          (fin_rsp_snp),
      .i_hdat_valid    (fin_dat_snp_valid),
      .o_hdat_ready    (fin_dat_snp_ready),
      .i_hdat          (fin_dat_snp),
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
      .i_drain         (contain_drain_req),
      .i_clear_stale   (contain_clear_stale),
      .o_drained       (flt_drained),
      .o_idle          (flt_idle),
      .o_busy          (flt_busy),
      .o_start_valid   (snp_start_valid),
      .o_start_idx     (snp_start_idx),
      .o_start_resend  (snp_start_resend),
      .o_stop_valid    (snp_stop_valid),
      .o_stop_idx      (snp_stop_idx),
      .i_expire_valid  (snp_expire_valid),
      .i_expire_idx    (snp_expire_idx),
      .o_err_valid     (flt_err_valid),
      .o_err           (flt_err),
      .o_err_lost      (flt_err_lost)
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

  // registers
  logic cfg_link_en;
  logic cfg_quiesce;
  logic [TICK_PERIOD_W-1:0] cfg_tick_period;
  logic [TICK_COUNT_W-1:0] cfg_tick_count;
  logic contain_link_en_clear;
  logic contain_draining;
  logic regs_log_pop;
  logic regs_log_lost_clear;

  // containment
  logic contain_quiesced;
  logic contain_rec_valid;
  err_rec_t contain_rec;
  logic contain_rec_logged;
  logic contain_rec_lost;
  logic log_valid;
  err_rec_t log_head;
  logic [5:0] log_count;
  logic [15:0] log_lost;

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
      .o_tick                 (contain_tick),
      .o_tick_count           (contain_tick_count),
      .o_tx_drain             (contain_tx_drain),
      .i_tx_idle              (tx_idle),
      .o_rx_flush             (contain_rx_flush),
      .o_flush_req            (o_flush_req),
      .i_flush_done           (i_flush_done),
      .o_drain_req            (contain_drain_req),
      .o_clear_stale          (contain_clear_stale),
      .o_hold_new             (contain_hold_new),
      .i_out_drained          (out_drained),
      .i_in_drained           (in_drained),
      .i_filter_drained       (flt_drained),
      .i_out_idle             (out_idle),
      .i_in_idle              (in_idle),
      .i_filter_idle          (flt_idle),
      .i_out_start_valid      (out_start_valid),
      .i_out_start_idx        (out_start_idx),
      .i_out_start_gen        (out_start_gen),
      .i_out_stop_valid       (out_stop_valid),
      .i_out_stop_idx         (out_stop_idx),
      .o_out_expire_valid     (out_expire_valid),
      .o_out_expire_idx       (out_expire_idx),
      .o_out_expire_gen       (out_expire_gen),
      .i_out_write_lost       (out_write_lost),
      .i_out_stale_set_valid  (out_stale_set_valid),
      .i_out_stale_set_idx    (out_stale_set_idx),
      .i_out_stale_set_gen    (out_stale_set_gen),
      .i_out_stale_clear_valid(out_stale_clear_valid),
      .i_out_stale_clear_idx  (out_stale_clear_idx),
      .i_out_stale_clear_gen  (out_stale_clear_gen),
      .o_out_cancel_valid     (out_cancel_valid),
      .i_out_cancel_ready     (out_cancel_ready),
      .o_out_cancel_idx       (out_cancel_idx),
      .o_out_cancel_gen       (out_cancel_gen),
      .i_snp_start_valid      (snp_start_valid),
      .i_snp_start_idx        (snp_start_idx),
      .i_snp_start_resend     (snp_start_resend),
      .i_snp_stop_valid       (snp_stop_valid),
      .i_snp_stop_idx         (snp_stop_idx),
      .o_snp_expire_valid     (snp_expire_valid),
      .o_snp_expire_idx       (snp_expire_idx),
      .i_in_start_valid       (in_start_valid),
      .i_in_start_idx         (in_start_idx),
      .i_in_stop_valid        (in_stop_valid),
      .i_in_stop_idx          (in_stop_idx),
      .o_in_expire_valid      (in_expire_valid),
      .o_in_expire_idx        (in_expire_idx),
      .i_rx_err_valid         (rx_err_valid),
      .i_rx_err               (rx_err),
      .i_tx_err_valid         (tx_err_valid),
      .i_tx_err               (tx_err),
      .i_out_err_valid        (out_err_valid),
      .i_out_err              (out_err),
      .i_in_err_valid         (in_err_valid),
      .i_in_err               (in_err),
      .i_filter_err_valid     (flt_err_valid),
      .i_filter_err           (flt_err),
      .i_out_err_lost         (out_err_lost),
      .i_tx_err_lost          (link_tx_err_lost),
      .i_rx_err_lost          (link_rx_err_lost),
      .i_filter_err_lost      (flt_err_lost),
      .o_rec_valid            (contain_rec_valid),
      .o_rec                  (contain_rec),
      .o_rec_logged           (contain_rec_logged),
      .o_rec_lost             (contain_rec_lost),
      .o_log_valid            (log_valid),
      .o_log_head             (log_head),
      .i_log_pop              (regs_log_pop),
      .o_log_count            (log_count),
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
      .i_link_en_clr       (contain_link_en_clear),
      .o_quiesce           (cfg_quiesce),
      .o_tick_period       (cfg_tick_period),
      .o_tick_count        (cfg_tick_count),
      .o_pool_cfg          (pool_cfg),
      .i_link_up           (i_link_up),
      .i_draining          (contain_draining),
      .i_quiesced          (contain_quiesced),
      .i_flush_req         (o_flush_req),
      .i_occ_outbound      (OCC_TRACKER_W'(out_occ)),
      .i_occ_inbound       (OCC_TRACKER_W'(in_busy)),
      .i_occ_compack       (OCC_TABLE_W'(out_occ_ack)),
      .i_occ_snoop         (OCC_TABLE_W'(flt_busy)),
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
      .i_tx_count          (tx_count),
      .i_rx_count          (rx_count)
  );

endmodule
