module dcb_link_tx
  import dcb_pkg::*;
#(
    parameter  int unsigned QUEUE_DEPTH = 8,
    parameter  int unsigned DATA_DEPTH  = TX_DATA_DEPTH,
    localparam int unsigned AGE_W       = 8,
    localparam int unsigned COUNT_W     = $clog2(NUM_SLOTS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_up,

    // containment: drain, log state and timebase
    input  logic             i_drain,
    output logic             o_idle,
    input  logic             i_log_closed,
    input  logic             i_tick,
    input  logic [AGE_W-1:0] i_tick_count,

    // link
    output logic                      o_flit_valid,
    output logic      [   FLIT_W-1:0] o_flit,
    input  logic      [CRD_RET_W-1:0] i_crd_ret,
    input  pool_cfg_t                 i_pool_cfg,

    // header messages
    input  logic     i_req_valid,
    output logic     o_req_ready,
    input  msg_hdr_t i_req,
    input  req_check_t  i_req_check,
    output req_report_t o_req_report,
    input  logic     i_snp_valid,
    output logic     o_snp_ready,
    input  msg_hdr_t i_snp,
    input  logic     i_rsp_valid,
    output logic     o_rsp_ready,
    input  msg_hdr_t i_rsp,

    // data messages
    input  logic    i_dat_out_valid,
    output logic    o_dat_out_ready,
    input  tx_dat_t i_dat_out,
    input  logic    i_dat_in_valid,
    output logic    o_dat_in_ready,
    input  tx_dat_t i_dat_in,
    output logic    o_sent_valid,
    output tx_sent_t o_sent,

    // messages sent per class, REQ, SNP, RSP and DAT
    output logic [NUM_HDR_CLASSES:0][COUNT_W-1:0] o_count,

    output logic     o_err_valid,
    output err_rec_t o_err,
    output logic     [TX_LOST_W-1:0] o_err_lost
);

  localparam int unsigned SEQ_W = $clog2(DATA_DEPTH) + 2;
  localparam int unsigned TAKE_W = $clog2(NUM_SLOTS + 1);
  localparam int unsigned NUM_CLASSES = NUM_HDR_CLASSES + 1;
  localparam int unsigned RUN_W = 3;
  localparam int unsigned NUM_EVENTS = NUM_CREDIT_TYPES + NUM_CLASSES;
  localparam int unsigned EVENT_W = $clog2(NUM_EVENTS);

  // Link state. After link up the pipeline first empties what was left from before.
  // While the link is down messages wait in their queues, and only a drain discards
  // them, with the same flit pacing as on a live link.
  logic link_up;
  logic mode_up_r;
  logic live;
  logic drained;
  logic hdr_valid;
  logic out_busy;
  logic pending_zero;
  logic pending_one;
  logic rd_valid;
  logic data_empty;
  logic drain_r;

  // The drain comes through the whole packer, so it is registered here first and
  // takes effect one cycle after containment raises it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) drain_r <= 1'b0;
    else drain_r <= i_drain;
  end

  assign link_up = i_link_up && !drain_r;
  assign drained = !hdr_valid && !out_busy && pending_zero && !rd_valid;
  assign live = mode_up_r && link_up;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) mode_up_r <= 1'b0;
    else mode_up_r <= link_up && (mode_up_r || drained);
  end

  // send queues
  logic [SEQ_W-1:0] wr_seq;
  logic [TAKE_W-1:0] req_take;
  logic [TAKE_W-1:0] snp_take;
  logic [TAKE_W-1:0] rsp_take;
  logic [NUM_SLOTS-1:0] req_valid;
  logic [NUM_SLOTS-1:0] snp_valid;
  logic [NUM_SLOTS-1:0] rsp_valid;
  slot_t [NUM_SLOTS-1:0] req_slot;
  slot_t [NUM_SLOTS-1:0] snp_slot;
  slot_t [NUM_SLOTS-1:0] rsp_slot;
  logic [2*NUM_SLOTS-1:0] rsp_stamp_valid;
  logic [2*NUM_SLOTS-1:0][SEQ_W-1:0] rsp_stamp;
  // verilator lint_off UNUSEDSIGNAL
  logic [2*NUM_SLOTS-1:0] req_stamp_unused;
  logic [2*NUM_SLOTS-1:0] snp_stamp_unused;
  logic [2*NUM_SLOTS-1:0] req_ahead_unused;
  logic [2*NUM_SLOTS-1:0] snp_ahead_unused;
  req_report_t snp_report_unused;
  req_report_t rsp_report_unused;
  // verilator lint_on UNUSEDSIGNAL

  dcb_link_tx_queue #(
      .DEPTH  (QUEUE_DEPTH),
      .STAMP_W(1),
      .CHECK  (1'b1)
  ) u_req_queue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push_valid (i_req_valid),
      .o_push_ready (o_req_ready),
      .i_push       (i_req),
      .i_push_stamp (1'b0),
      .i_take       (req_take),
      .o_head_valid (req_valid),
      .o_head_slot  (req_slot),
      .o_stamp_valid(req_ahead_unused),
      .o_head_stamp (req_stamp_unused),
      .i_discard    (drain_r),
      .i_check      (i_req_check),
      .o_report     (o_req_report)
  );

  dcb_link_tx_queue #(
      .DEPTH  (QUEUE_DEPTH),
      .STAMP_W(1)
  ) u_snp_queue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push_valid (i_snp_valid),
      .o_push_ready (o_snp_ready),
      .i_push       (i_snp),
      .i_push_stamp (1'b0),
      .i_take       (snp_take),
      .o_head_valid (snp_valid),
      .o_head_slot  (snp_slot),
      .o_stamp_valid(snp_ahead_unused),
      .o_head_stamp (snp_stamp_unused),
      .i_discard    (drain_r),
      .i_check      ('0),
      .o_report     (snp_report_unused)
  );

  // a response is stamped with the count of data messages accepted before it
  dcb_link_tx_queue #(
      .DEPTH  (QUEUE_DEPTH),
      .STAMP_W(SEQ_W)
  ) u_rsp_queue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push_valid (i_rsp_valid),
      .o_push_ready (o_rsp_ready),
      .i_push       (i_rsp),
      .i_push_stamp (wr_seq),
      .i_take       (rsp_take),
      .o_head_valid (rsp_valid),
      .o_head_slot  (rsp_slot),
      .o_stamp_valid(rsp_stamp_valid),
      .o_head_stamp (rsp_stamp),
      .i_discard    (drain_r),
      .i_check      ('0),
      .o_report     (rsp_report_unused)
  );

  // data buffer and groups
  logic [RUN_W-1:0] group_max;
  logic [SEQ_W-1:0] ann_seq;
  logic [NUM_SLOTS-1:0] group_valid;
  slot_t [NUM_SLOTS-1:0] group_slot;
  logic [NUM_SLOTS-1:0][DCOUNT_W-1:0] group_end;
  logic [NUM_SLOTS-1:0][MAX_DATA_PER_HDR-1:0] group_fill;
  logic [NUM_SLOTS-1:0][MAX_DATA_PER_HDR-1:0] group_fill_next;
  logic [DCOUNT_W-1:0] announce;
  logic rd_live;
  line_data_t rd_data;
  tx_sent_t rd_sent;

  dcb_link_tx_data #(
      .DEPTH(DATA_DEPTH)
  ) u_data (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_dat_out_valid (i_dat_out_valid),
      .o_dat_out_ready (o_dat_out_ready),
      .i_dat_out       (i_dat_out),
      .i_dat_in_valid  (i_dat_in_valid),
      .o_dat_in_ready  (o_dat_in_ready),
      .i_dat_in        (i_dat_in),
      .i_group_max     (group_max),
      .o_wr_seq        (wr_seq),
      .o_ann_seq       (ann_seq),
      .o_group_valid   (group_valid),
      .o_group_slot    (group_slot),
      .o_group_end     (group_end),
      .o_group_fill    (group_fill),
      .o_group_fill_next(group_fill_next),
      .i_live          (live),
      .i_announce      (announce),
      .i_hdr_next      (hdr_valid),
      .o_pending_zero  (pending_zero),
      .o_pending_one   (pending_one),
      .o_rd_valid      (rd_valid),
      .o_rd_live       (rd_live),
      .o_rd_data       (rd_data),
      .o_rd_sent       (rd_sent),
      .o_empty         (data_empty)
  );

  // credits
  logic [NUM_CREDIT_TYPES-1:0][DCOUNT_W-1:0] used;
  logic [NUM_CREDIT_TYPES-1:0][MAX_DATA_PER_HDR:0] spend;
  logic [NUM_CREDIT_TYPES-1:0][MAX_DATA_PER_HDR-1:0] avail_therm;
  logic [NUM_CREDIT_TYPES-1:0] excess;
  logic [NUM_CLASSES-1:0] credit_wait;
  logic [NUM_CLASSES-1:0] credit_timeout;

  dcb_link_tx_credit #(
      .AGE_W(AGE_W)
  ) u_credit (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_link_up   (link_up),
      .i_drain     (i_drain),
      .i_tick      (i_tick),
      .i_tick_count(i_tick_count),
      .i_crd_ret   (i_crd_ret),
      .i_pool_cfg  (i_pool_cfg),
      .i_used      (used),
      .i_spend     (spend),
      .o_avail_therm(avail_therm),
      .o_excess    (excess),
      .o_group_max (group_max),
      .i_wait      (credit_wait),
      .o_timeout   (credit_timeout)
  );

  // packing
  logic hdr_live;
  slot_t [NUM_SLOTS-1:0] hdr_slot;
  slot_fmt_e [NUM_SLOTS-1:0] hdr_fmt;
  logic [DCOUNT_W-1:0] hdr_count;
  credit_type_e hdr_rc_type;
  logic [RC_COUNT_W-1:0] hdr_rc_base;
  logic [DCOUNT_W-1:0] hdr_rc_used;

  dcb_link_tx_pack #(
      .SEQ_W(SEQ_W)
  ) u_pack (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_link_up        (link_up),
      .i_live           (live),
      .i_discard        (drain_r),
      .i_rsp_valid      (rsp_valid),
      .i_rsp_slot       (rsp_slot),
      .i_rsp_stamp_valid(rsp_stamp_valid),
      .i_rsp_stamp      (rsp_stamp),
      .o_rsp_take       (rsp_take),
      .i_snp_valid      (snp_valid),
      .i_snp_slot       (snp_slot),
      .o_snp_take       (snp_take),
      .i_req_valid      (req_valid),
      .i_req_slot       (req_slot),
      .o_req_take       (req_take),
      .i_group_valid    (group_valid),
      .i_group_slot     (group_slot),
      .i_group_end      (group_end),
      .i_group_fill     (group_fill),
      .i_group_fill_next(group_fill_next),
      .i_ann_seq        (ann_seq),
      .i_pending_zero   (pending_zero),
      .i_pending_one    (pending_one),
      .o_announce       (announce),
      .i_avail_therm    (avail_therm),
      .o_used           (used),
      .o_spend          (spend),
      .o_wait           (credit_wait),
      .o_hdr_valid      (hdr_valid),
      .o_hdr_live       (hdr_live),
      .o_hdr_slot       (hdr_slot),
      .o_hdr_fmt        (hdr_fmt),
      .o_hdr_count      (hdr_count),
      .o_hdr_rc_type    (hdr_rc_type),
      .o_hdr_rc_base    (hdr_rc_base),
      .o_hdr_rc_used    (hdr_rc_used)
  );

  // checks, scrambling and the output register
  dcb_link_tx_out u_out (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_link_up    (link_up),
      .i_live       (live),
      .i_hdr_valid  (hdr_valid),
      .i_hdr_live   (hdr_live),
      .i_hdr_slot   (hdr_slot),
      .i_hdr_fmt    (hdr_fmt),
      .i_hdr_count  (hdr_count),
      .i_hdr_rc_type(hdr_rc_type),
      .i_hdr_rc_base(hdr_rc_base),
      .i_hdr_rc_used(hdr_rc_used),
      .i_rd_valid   (rd_valid),
      .i_rd_live    (rd_live),
      .i_rd_data    (rd_data),
      .i_rd_sent    (rd_sent),
      .o_busy       (out_busy),
      .o_flit_valid (o_flit_valid),
      .o_flit       (o_flit),
      .o_sent_valid (o_sent_valid),
      .o_sent       (o_sent),
      .o_count      (o_count)
  );

  // empty once every queue, the data buffer and the pipeline are
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_idle <= 1'b1;
    end else begin
      o_idle <= !req_valid[0] && !snp_valid[0] && !rsp_valid[0] && data_empty && drained
          && !o_sent_valid;
    end
  end

  // fault records: a small count of pending records per cause and credit type or class,
  // drained one per cycle in turn
  localparam int unsigned PEND_W = 2;
  localparam int unsigned MAX_DROPS = NUM_EVENTS * ((1 << PEND_W) - 1);

  logic [NUM_EVENTS-1:0] event_new;
  logic [NUM_EVENTS-1:0][PEND_W-1:0] event_count_r;
  logic [NUM_EVENTS-1:0] event_pending;
  logic [NUM_EVENTS-1:0] event_request;
  logic [NUM_EVENTS-1:0] event_grant;
  logic [EVENT_W-1:0] event_idx;
  logic [TX_LOST_W-1:0] event_drops;
  logic [TX_LOST_W-1:0] full_drops;
  logic [TX_LOST_W-1:0] held_count;
  err_rec_t record;

  assign event_new = {credit_timeout, excess};

  // While the log is closed every count keeps only the record found in this
  // cycle, and the older ones are dropped at once apart from the one granted.
  // The grant is one of them whenever any is pending, so the arbiter stays off
  // this sum.
  always_comb begin
    full_drops = '0;
    held_count = '0;
    for (int e = 0; e < NUM_EVENTS; e++) begin
      event_pending[e] = event_count_r[e] != '0;
      held_count = held_count + TX_LOST_W'(event_count_r[e]);
      if (event_new[e] && !event_grant[e] && (event_count_r[e] == '1)) begin
        full_drops = full_drops + 1'b1;
      end
    end
    event_drops = i_log_closed ? held_count - TX_LOST_W'(event_pending != '0) : full_drops;
  end

  // a record that finds its count full is dropped and reported as lost
  dcb_err_lost #(
      .MAX_DROPS(MAX_DROPS)
  ) u_err_lost (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_drop_count(event_drops),
      .o_lost_count(o_err_lost)
  );

  // A pending credit timeout holds off every excess record. Containment takes
  // the link down only on the timeout record, which a closed log would
  // otherwise drop behind an excess grant while the expired timer stays silent.
  always_comb begin
    event_request = event_pending;
    if (event_pending[NUM_EVENTS-1:NUM_CREDIT_TYPES] != '0) begin
      event_request[NUM_CREDIT_TYPES-1:0] = '0;
    end
  end

  dcb_rr_arb #(
      .N(NUM_EVENTS)
  ) u_event_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (event_request),
      .i_advance  (1'b1),
      .o_grant    (event_grant),
      .o_grant_idx(event_idx)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_count_r <= '0;
    end else if (i_log_closed) begin
      for (int e = 0; e < NUM_EVENTS; e++) event_count_r[e] <= PEND_W'(event_new[e]);
    end else begin
      for (int e = 0; e < NUM_EVENTS; e++) begin
        if (event_new[e] && !event_grant[e] && (event_count_r[e] != '1)) begin
          event_count_r[e] <= event_count_r[e] + 1'b1;
        end else if (!event_new[e] && event_grant[e]) begin
          event_count_r[e] <= event_count_r[e] - 1'b1;
        end
      end
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // a record keeps only the identity fields of the waiting head
  full_slot_t head;
  compact_slot_t group;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    head   = '0;
    group  = '0;
    record = '0;
    if (32'(event_idx) < NUM_CREDIT_TYPES) begin
      record.cause  = ERR_EXCESS_CREDIT;
      record.opcode = LINK_OP_W'(event_idx);
      case (credit_type_e'(event_idx))
        CRD_SNP: record.cls = CLS_SNP;
        CRD_RSP: record.cls = CLS_RSP;
        CRD_DAT: record.cls = CLS_DAT;
        default: record.cls = CLS_REQ;
      endcase
    end else begin
      record.cause = ERR_CREDIT_TIMEOUT;
      record.cls   = msg_class_e'(32'(event_idx) - NUM_CREDIT_TYPES);
      case (record.cls)
        CLS_REQ: head = full_slot_t'(req_slot[0]);
        CLS_SNP: head = full_slot_t'(snp_slot[0]);
        default: head = full_slot_t'(rsp_slot[0]);
      endcase
      group = compact_slot_t'(group_slot[0]);
      if (record.cls == CLS_DAT) begin
        record.opcode = LINK_OP_W'(group.opcode);
        record.tag = group.line[0].tag;
        record.gen = group.line[0].gen;
      end else begin
        record.opcode = head.opcode;
        record.tag = head.tag;
        record.gen = head.gen;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_err_valid <= 1'b0;
    else o_err_valid <= event_grant != '0;
  end

  always_ff @(posedge i_clk) begin
    if (event_grant != '0) o_err <= record;
  end

  // assertions
  property p_req_stable;
    @(posedge i_clk) disable iff (!i_rst_n) i_req_valid && !o_req_ready |=> i_req_valid && $stable(
        i_req
    );
  endproperty

  property p_snp_stable;
    @(posedge i_clk) disable iff (!i_rst_n) i_snp_valid && !o_snp_ready |=> i_snp_valid && $stable(
        i_snp
    );
  endproperty

  property p_rsp_stable;
    @(posedge i_clk) disable iff (!i_rst_n) i_rsp_valid && !o_rsp_ready |=> i_rsp_valid && $stable(
        i_rsp
    );
  endproperty

  property p_quiet_when_down;
    @(posedge i_clk) disable iff (!i_rst_n) !i_link_up |-> !o_flit_valid;
  endproperty

  // a timeout record follows the timer report by two cycles, log closed or not
  property p_timeout_reported;
    @(posedge i_clk) disable iff (!i_rst_n) credit_timeout != '0 |=> ##1 o_err_valid
        && (o_err.cause == ERR_CREDIT_TIMEOUT);
  endproperty

  m_req_stable :
  assume property (p_req_stable);
  m_snp_stable :
  assume property (p_snp_stable);
  m_rsp_stable :
  assume property (p_rsp_stable);
  a_quiet_when_down :
  assert property (p_quiet_when_down);
  a_timeout_reported :
  assert property (p_timeout_reported);

endmodule
