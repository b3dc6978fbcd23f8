module dcb_link_rx
  import dcb_pkg::*;
#(
    parameter  int unsigned HDR_DEPTH = HDR_POOL_DEPTH,
    parameter  int unsigned DAT_DEPTH = DAT_POOL_DEPTH,
    localparam int unsigned COUNT_W   = $clog2(NUM_SLOTS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_up,

    // containment drain: received flits are ignored and unheld pool entries flushed
    input logic i_flush,
    input logic i_link_en,

    // link
    input  logic                 i_flit_valid,
    input  logic [   FLIT_W-1:0] i_flit,
    input  logic                 i_flit_err,
    output logic [CRD_RET_W-1:0] o_crd_ret,

    // the far pool sizes are for transmit
    // verilator lint_off UNUSEDSIGNAL
    input pool_cfg_t i_pool_cfg,
    // verilator lint_on UNUSEDSIGNAL

    // header messages
    output logic    o_req_valid,
    input  logic    i_req_ready,
    output rx_msg_t o_req,
    output logic    o_snp_valid,
    input  logic    i_snp_ready,
    output rx_msg_t o_snp,
    output logic    o_rsp_out_valid,
    input  logic    i_rsp_out_ready,
    output rx_msg_t o_rsp_out,
    output logic    o_rsp_snp_valid,
    input  logic    i_rsp_snp_ready,
    output rx_msg_t o_rsp_snp,

    // data messages
    output logic    o_dat_out_valid,
    input  logic    i_dat_out_ready,
    output rx_dat_t o_dat_out,
    output logic    o_dat_in_valid,
    input  logic    i_dat_in_ready,
    output rx_dat_t o_dat_in,
    output logic    o_dat_snp_valid,
    input  logic    i_dat_snp_ready,
    output rx_dat_t o_dat_snp,

    // response-arrived marks
    output logic  [NUM_MARKS-1:0] o_mark_valid,
    output mark_t [NUM_MARKS-1:0] o_mark,

    // messages parsed per class, REQ, SNP, RSP and DAT
    output logic [NUM_HDR_CLASSES:0][COUNT_W-1:0] o_count,

    input  logic     i_log_closed,
    output logic     o_err_valid,
    output err_rec_t o_err,
    output logic     [RX_LOST_W-1:0] o_err_lost
);

  localparam int unsigned SUM_W = 5;
  localparam int unsigned KIDX_W = 5;
  localparam int unsigned LINE_IDX_W = 3;
  localparam int unsigned FLUSH_ID_W = 3;
  localparam int unsigned NUM_HDR_TYPES = NUM_HDR_CLASSES + 1;
  localparam int unsigned HDR_RANK_W = $clog2(NUM_SLOTS + 1);
  localparam int unsigned HDR_REL_W = 3;
  localparam int unsigned STAMP_W = 16;

  // The free lists deal out whole rows of lanes, and a pool's room must fit its
  // credit counters.
  if (((HDR_DEPTH & (HDR_DEPTH - 1)) != 0) || (HDR_DEPTH < 2 * NUM_SLOTS)
      || (HDR_DEPTH >= (1 << POOL_CNT_W))) begin : g_hdr_depth_check
    $error("header pool depth must be a power of two from 8 to 128");
  end

  if (((DAT_DEPTH & (DAT_DEPTH - 1)) != 0) || (DAT_DEPTH < 8)
      || (DAT_DEPTH >= (1 << POOL_CNT_W))) begin : g_dat_depth_check
    $error("data pool depth must be a power of two from 8 to 128");
  end

  // A drain looks like link down to every stage. A software clear of link enable
  // does too, and it also drops the flit leaving classification, so the clear
  // takes effect as if the link had fallen in the cycle of its write.
  logic link_up;

  assign link_up = i_link_up && i_link_en && !i_flush;

  // pool sizes per credit type
  pool_cnt_t [NUM_CREDIT_TYPES-1:0] cfg_cap;
  pool_cnt_t [NUM_CREDIT_TYPES-1:0] cap_r;
  pool_cnt_t [NUM_CREDIT_TYPES-1:0] cap;
  logic      [        POOL_CNT_W:0] floor_sum;
  logic                             cap_load;
  logic                             granted;
  logic                             hdr_empty;
  logic                             dat_empty;

  assign floor_sum = (POOL_CNT_W + 1)'(i_pool_cfg.req_floor) + (POOL_CNT_W + 1)'(i_pool_cfg.snp_floor)
      + (POOL_CNT_W + 1)'(i_pool_cfg.rsp_floor);

  always_comb begin
    cfg_cap[CRD_REQ] = i_pool_cfg.req_floor;
    cfg_cap[CRD_SNP] = i_pool_cfg.snp_floor;
    cfg_cap[CRD_RSP] = i_pool_cfg.rsp_floor;
    cfg_cap[CRD_SHARED] = (32'(floor_sum) < HDR_DEPTH)
        ? POOL_CNT_W'(HDR_DEPTH - 32'(floor_sum)) : '0;
    cfg_cap[CRD_DAT] = POOL_CNT_W'(DAT_DEPTH);
  end

  // The floors follow POOL_LOCAL only while the link is down and both pools are
  // empty, so a write never changes the room of entries still held.
  assign cap_load = !i_rst_n || (!link_up && hdr_empty && dat_empty);
  assign cap = cap_load ? cfg_cap : cap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cap_load) cap_r <= cfg_cap;
  end

  // input register and checks
  logic                       chk_valid;
  logic                       chk_err;
  hdr_flit_t                  chk_hdr;
  line_data_t                 chk_data;
  logic                       chk_sync_ok;
  logic                       chk_ctrl_ok;
  logic       [NUM_SLOTS-1:0] chk_slot_ok;
  logic                       chk_any_slot_ok;
  logic                       chk_group_ok;
  logic                       chk_strict;
  logic       [  CHECK_W-1:0] chk_check;
  logic       [    SUM_W-1:0] chk_sum;

  dcb_link_rx_check u_check (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_link_up    (link_up),
      .i_flit_valid (i_flit_valid),
      .i_flit       (i_flit),
      .i_flit_err   (i_flit_err),
      .o_valid      (chk_valid),
      .o_err        (chk_err),
      .o_hdr        (chk_hdr),
      .o_data       (chk_data),
      .o_sync_ok    (chk_sync_ok),
      .o_ctrl_ok    (chk_ctrl_ok),
      .o_slot_ok    (chk_slot_ok),
      .o_any_slot_ok(chk_any_slot_ok),
      .o_group_ok   (chk_group_ok),
      .o_strict     (chk_strict),
      .o_check      (chk_check),
      .o_sum        (chk_sum)
  );

  // classification and decode
  logic                                           hdr_valid;
  logic                                           new_burst;
  flit_num_t                                      hdr_flit_num;
  logic                                           cut;
  logic                                           cut_queued;
  logic          [FLUSH_ID_W-1:0]                 cut_id;
  credit_type_e                                   rc_type;
  logic          [RC_COUNT_W-1:0]                 rc_count;
  logic          [ NUM_SLOTS-1:0]                 msg_valid;
  msg_hdr_t      [ NUM_SLOTS-1:0]                 msg;
  logic          [ NUM_SLOTS-1:0]                 grp_kept;
  logic          [ NUM_SLOTS-1:0][LINE_IDX_W-1:0] grp_count;
  dat_op_e       [ NUM_SLOTS-1:0]                 grp_op;
  compact_line_t [ NUM_SLOTS-1:0]                 grp_line0;
  logic                                           dline_valid;
  logic          [    KIDX_W-1:0]                 dline_kidx;
  dat_hdr_t                                       dline_hdr;
  flit_num_t                                      dline_flit_num;
  line_data_t                                     dline_data;
  logic                                           dline_zero;
  logic                                           fline_valid;
  logic          [FLUSH_ID_W-1:0]                 flush_id;
  logic          [    KIDX_W-1:0]                 fline_kidx;
  dat_hdr_t                                       fline_hdr;
  flit_num_t                                      fline_flit_num;
  logic          [ NUM_SLOTS-1:0]                 slot_err_valid;
  err_rec_t      [ NUM_SLOTS-1:0]                 slot_err;
  logic                                           flit_err_valid;
  err_rec_t                                       flit_err;

  dcb_link_rx_classify u_classify (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_link_up       (link_up),
      .i_parse         (i_link_en),
      .i_valid         (chk_valid),
      .i_err           (chk_err),
      .i_hdr           (chk_hdr),
      .i_data          (chk_data),
      .i_sync_ok       (chk_sync_ok),
      .i_ctrl_ok       (chk_ctrl_ok),
      .i_slot_ok       (chk_slot_ok),
      .i_any_slot_ok   (chk_any_slot_ok),
      .i_group_ok      (chk_group_ok),
      .i_strict        (chk_strict),
      .i_check         (chk_check),
      .i_sum           (chk_sum),
      .o_hdr_valid     (hdr_valid),
      .o_new_burst     (new_burst),
      .o_hdr_flit_num  (hdr_flit_num),
      .o_cut           (cut),
      .o_cut_queued    (cut_queued),
      .o_cut_id        (cut_id),
      .o_rc_type       (rc_type),
      .o_rc_count      (rc_count),
      .o_msg_valid     (msg_valid),
      .o_msg           (msg),
      .o_grp_kept      (grp_kept),
      .o_grp_count     (grp_count),
      .o_grp_op        (grp_op),
      .o_grp_line0     (grp_line0),
      .o_dline_valid   (dline_valid),
      .o_dline_kidx    (dline_kidx),
      .o_dline_hdr     (dline_hdr),
      .o_dline_flit_num(dline_flit_num),
      .o_dline_data    (dline_data),
      .o_dline_zero    (dline_zero),
      .o_fline_valid   (fline_valid),
      .o_flush_id      (flush_id),
      .o_fline_kidx    (fline_kidx),
      .o_fline_hdr     (fline_hdr),
      .o_fline_flit_num(fline_flit_num),
      .o_slot_err_valid(slot_err_valid),
      .o_slot_err      (slot_err),
      .o_flit_err_valid(flit_err_valid),
      .o_flit_err      (flit_err)
  );

  // CancelAck and SnpCancelAck behind the data announced before them
  logic [STAMP_W-1:0] dat_stamp;
  logic [1:0][STAMP_W-1:0] ack_stamp;
  logic rsp_out_valid;
  logic rsp_snp_valid;
  logic [1:0] owed;
  logic [1:0] ack_order_ok_r;
  logic cancel_ack_hold;
  logic snp_cancel_ack_hold;

  // An ack waits at the head of its queue until the data for its tracker announced up to its
  // own header flit has been delivered or abandoned, because only link receive sees arrival
  // order across the classes. The release is registered to keep the valid a flop, and it is
  // given at once while the link is down.
  assign cancel_ack_hold = (o_rsp_out.hdr.opcode == LOP_CANCEL_ACK) && !ack_order_ok_r[0];
  assign snp_cancel_ack_hold = (o_rsp_snp.hdr.opcode == LOP_SNP_CANCEL_ACK) && !ack_order_ok_r[1];
  assign o_rsp_out_valid = rsp_out_valid && !cancel_ack_hold;
  assign o_rsp_snp_valid = rsp_snp_valid && !snp_cancel_ack_hold;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (o_rsp_out_valid && i_rsp_out_ready)) ack_order_ok_r[0] <= 1'b0;
    else if (rsp_out_valid && (!owed[0] || !link_up)) ack_order_ok_r[0] <= 1'b1;

    if (!i_rst_n || (o_rsp_snp_valid && i_rsp_snp_ready)) ack_order_ok_r[1] <= 1'b0;
    else if (rsp_snp_valid && (!owed[1] || !link_up)) ack_order_ok_r[1] <= 1'b1;
  end

  // header pool
  logic      [    NUM_SLOTS-1:0]                 admit;
  logic      [    NUM_SLOTS-1:0]                 hdr_overrun;
  logic      [NUM_HDR_TYPES-1:0][HDR_RANK_W-1:0] hdr_parsed;
  logic      [NUM_HDR_TYPES-1:0][ HDR_REL_W-1:0] hdr_release;
  pool_cnt_t [NUM_HDR_TYPES-1:0]                 hdr_free;

  dcb_link_rx_hdr_pool #(
      .DEPTH  (HDR_DEPTH),
      .STAMP_W(STAMP_W)
  ) u_hdr_pool (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_link_up      (link_up),
      .i_open         (granted),
      .i_cap          (cap[NUM_HDR_TYPES-1:0]),
      .i_msg_valid    (msg_valid),
      .i_msg          (msg),
      .i_flit_num     (hdr_flit_num),
      .i_stamp        (dat_stamp),
      .o_admit        (admit),
      .o_overrun      (hdr_overrun),
      .o_parsed       (hdr_parsed),
      .o_release      (hdr_release),
      .o_free         (hdr_free),
      .o_empty        (hdr_empty),
      .o_req_valid    (o_req_valid),
      .i_req_ready    (i_req_ready),
      .o_req          (o_req),
      .o_snp_valid    (o_snp_valid),
      .i_snp_ready    (i_snp_ready),
      .o_snp          (o_snp),
      .o_rsp_out_valid(rsp_out_valid),
      .i_rsp_out_ready(i_rsp_out_ready && !cancel_ack_hold),
      .o_rsp_out      (o_rsp_out),
      .o_rsp_out_stamp(ack_stamp[0]),
      .o_rsp_snp_valid(rsp_snp_valid),
      .i_rsp_snp_ready(i_rsp_snp_ready && !snp_cancel_ack_hold),
      .o_rsp_snp      (o_rsp_snp),
      .o_rsp_snp_stamp(ack_stamp[1])
  );

  // data pool
  logic      [NUM_SLOTS-1:0] grp_overrun;
  logic                      dline_mark;
  logic      [   KIDX_W-1:0] dat_parsed;
  logic      [   KIDX_W-1:0] dat_release;
  pool_cnt_t                 dat_free;

  dcb_link_rx_dat_pool #(
      .DEPTH  (DAT_DEPTH),
      .STAMP_W(STAMP_W)
  ) u_dat_pool (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_link_up       (link_up),
      .i_open          (granted),
      .i_hdr_valid     (hdr_valid),
      .i_new_burst     (new_burst),
      .i_cut           (cut),
      .i_cut_queued    (cut_queued),
      .i_cut_id        (cut_id),
      .i_grp_kept      (grp_kept),
      .i_grp_count     (grp_count),
      .o_grp_overrun   (grp_overrun),
      .i_dline_valid   (dline_valid),
      .i_dline_kidx    (dline_kidx),
      .i_dline_hdr     (dline_hdr),
      .i_dline_flit_num(dline_flit_num),
      .i_dline_data    (dline_data),
      .i_dline_zero    (dline_zero),
      .o_dline_mark    (dline_mark),
      .o_stamp         (dat_stamp),
      .i_ack_stamp     (ack_stamp),
      .o_owed          (owed),
      .i_fline_valid   (fline_valid),
      .i_flush_id      (flush_id),
      .i_fline_kidx    (fline_kidx),
      .i_fline_hdr     (fline_hdr),
      .i_fline_flit_num(fline_flit_num),
      .o_parsed        (dat_parsed),
      .o_release       (dat_release),
      .o_free          (dat_free),
      .o_empty         (dat_empty),
      .o_dat_out_valid (o_dat_out_valid),
      .i_dat_out_ready (i_dat_out_ready),
      .o_dat_out       (o_dat_out),
      .o_dat_in_valid  (o_dat_in_valid),
      .i_dat_in_ready  (i_dat_in_ready),
      .o_dat_in        (o_dat_in),
      .o_dat_snp_valid (o_dat_snp_valid),
      .i_dat_snp_ready (i_dat_snp_ready),
      .o_dat_snp       (o_dat_snp)
  );

  // credits
  pool_cnt_t [NUM_CREDIT_TYPES-1:0]             crd_free;
  logic      [NUM_CREDIT_TYPES-1:0][KIDX_W-1:0] crd_release;
  logic      [NUM_CREDIT_TYPES-1:0][KIDX_W-1:0] crd_parsed;

  always_comb begin
    for (int t = 0; t < NUM_HDR_TYPES; t++) begin
      crd_free[t]    = hdr_free[t];
      crd_release[t] = KIDX_W'(hdr_release[t]);
      crd_parsed[t]  = KIDX_W'(hdr_parsed[t]);
    end
    crd_free[CRD_DAT]    = dat_free;
    crd_release[CRD_DAT] = dat_release;
    crd_parsed[CRD_DAT]  = dat_parsed;
  end

  dcb_link_rx_credit u_credit (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_link_up (link_up),
      .i_cap     (cap),
      .i_free    (crd_free),
      .i_release (crd_release),
      .i_parsed  (crd_parsed),
      .i_empty   (hdr_empty && dat_empty),
      .i_rc_valid(hdr_valid),
      .i_rc_type (rc_type),
      .i_rc_count(rc_count),
      .o_granted (granted),
      .o_crd_ret (o_crd_ret)
  );

  // error records, one lane per slot and one per flit
  logic     [NUM_SLOTS:0] lane_valid;
  err_rec_t [NUM_SLOTS:0] lane_rec;

  always_comb begin
    for (int i = 0; i < NUM_SLOTS; i++) begin
      lane_valid[i] = slot_err_valid[i] || hdr_overrun[i] || grp_overrun[i];
      lane_rec[i]   = slot_err[i];
      if (hdr_overrun[i]) begin
        lane_rec[i] = '{
            cause: ERR_POOL_OVERRUN,
            cls: msg_class_e'(msg[i].opcode[LINK_OP_W-1-:2]),
            opcode: msg[i].opcode,
            tag: msg[i].tag,
            gen: msg[i].gen,
            flit_num: hdr_flit_num
        };
      end else if (grp_overrun[i]) begin
        lane_rec[i] = '{
            cause: ERR_POOL_OVERRUN,
            cls: CLS_DAT,
            opcode: LINK_OP_W'(grp_op[i]),
            tag: grp_line0[i].tag,
            gen: grp_line0[i].gen,
            flit_num: hdr_flit_num
        };
      end
    end
    lane_valid[NUM_SLOTS] = flit_err_valid;
    lane_rec[NUM_SLOTS]   = flit_err;
  end

  dcb_link_rx_err u_err (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_log_closed(i_log_closed),
      .i_valid    (lane_valid),
      .i_rec      (lane_rec),
      .o_err_valid(o_err_valid),
      .o_err      (o_err),
      .o_err_lost (o_err_lost)
  );

  // marks, at most in the cycle the message can leave
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_mark_valid <= '0;
    end else begin
      for (int k = 0; k < NUM_SLOTS; k++) begin
        o_mark_valid[k] <= admit[k] && ((msg[k].opcode == LOP_COMP)
            || (msg[k].opcode == LOP_COMP_DBID) || (msg[k].opcode == LOP_ERR_RESP));
      end
      o_mark_valid[NUM_SLOTS] <= dline_mark;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NUM_SLOTS; k++) begin
      if (admit[k]) o_mark[k] <= '{tag: msg[k].tag, gen: msg[k].gen};
    end
    if (dline_mark) o_mark[NUM_SLOTS] <= '{tag: dline_hdr.tag, gen: dline_hdr.gen};
  end

  // message counts, header messages as decoded and data messages as their line arrives
  logic [NUM_HDR_CLASSES:0][COUNT_W-1:0] count;

  always_comb begin
    count = '0;
    for (int k = 0; k < NUM_SLOTS; k++) begin
      if (msg_valid[k]) begin
        count[msg[k].opcode[LINK_OP_W-1-:2]] = count[msg[k].opcode[LINK_OP_W-1-:2]] + 1'b1;
      end
    end
    count[CLS_DAT] = COUNT_W'(dline_valid);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_count <= '0;
    else o_count <= count;
  end

  // assertions
  property p_overrun_exclusive;
    @(posedge i_clk) disable iff (!i_rst_n)
        (slot_err_valid & (hdr_overrun | grp_overrun)) == '0 && (hdr_overrun & grp_overrun) == '0;
  endproperty

  property p_floors_fit;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(floor_sum) <= HDR_DEPTH;
  endproperty

  property p_rsp_out_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
        o_rsp_out_valid && !i_rsp_out_ready |=> o_rsp_out_valid && $stable(
        o_rsp_out
    );
  endproperty

  a_overrun_exclusive :
  assert property (p_overrun_exclusive);
  property p_rsp_snp_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
        o_rsp_snp_valid && !i_rsp_snp_ready |=> o_rsp_snp_valid && $stable(
        o_rsp_snp
    );
  endproperty

  a_rsp_out_stable :
  assert property (p_rsp_out_stable);
  a_rsp_snp_stable :
  assert property (p_rsp_snp_stable);
  a_floors_fit :
  assert property (p_floors_fit);

endmodule
