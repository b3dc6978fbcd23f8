module dcb_filter_snoop_link
  import dcb_pkg::*;
  import dcb_filter_pkg::*;
  import dcb_filter_snoop_pkg::*;
#(
    parameter int unsigned DEPTH = SNOOP_TRACKER_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,

    // entry table
    input snoop_entry_t [DEPTH-1:0]              i_ent,
    input line_addr_t   [DEPTH-1:0]              i_line,
    input gen_t         [DEPTH-1:0]              i_gen,
    input logic         [DEPTH-1:0][NUM_GEN-1:0] i_stale,
    input logic         [DEPTH-1:0][NUM_GEN-1:0] i_cancel,
    input logic                                  i_drain,
    input logic                                  i_expire_valid,
    input snoop_idx_t                            i_expire_idx,
    input logic                                  i_stale_clear,

    // far snoops and cancels
    output logic       o_send,
    output snoop_idx_t o_send_idx,
    output logic       o_cancel,
    output snoop_idx_t o_cancel_idx,
    output gen_t       o_cancel_gen,
    output logic       o_tx_snp_valid,
    input  logic       i_tx_snp_ready,
    output msg_hdr_t   o_tx_snp,

    // far answers, judged in one cycle and applied in the next
    input  logic                   i_lrsp_valid,
    output logic                   o_lrsp_ready,
    input  rx_msg_t                i_lrsp,
    input  logic                   i_ldat_valid,
    output logic                   o_ldat_ready,
    input  rx_dat_t                i_ldat,
    output rx_msg_t                o_rsp,
    output logic                   o_rsp_take,
    output logic                   o_rsp_ack,
    output logic                   o_rsp_late,
    output logic                   o_rsp_done,
    output snoop_idx_t             o_rsp_idx,
    output logic                   o_rsp_shared,
    output logic                   o_dat_take,
    output logic                   o_dat_late,
    output logic                   o_dat_done,
    output snoop_idx_t             o_dat_idx,
    output logic                   o_dat_shared,
    output poison_t                o_dat_poison,
    output logic                   o_buf_take,
    output snoop_idx_t             o_buf_idx,
    output logic                   o_buf_shared,
    output poison_t                o_buf_poison,
    output line_data_t             o_buf_line,
    output logic       [DEPTH-1:0] o_judging,

    // fault records
    input  logic                         i_log_closed,
    input  logic                         i_exp_err_valid,
    input  err_rec_t                     i_exp_err,
    input  logic     [        DEPTH-1:0] i_exhausted,
    output logic                         o_err_valid,
    output err_rec_t                     o_err,
    output logic     [FILTER_LOST_W-1:0] o_err_lost
);

  localparam int unsigned ERR_DEPTH = 2;
  localparam int unsigned ERR_PTR_W = $clog2(ERR_DEPTH);
  localparam int unsigned ERR_CNT_W = $clog2(ERR_DEPTH + 1);
  localparam int unsigned NUM_ERR_SRC = 4;
  localparam int unsigned ERR_MAX_DROPS = NUM_ERR_SRC * ERR_DEPTH + DEPTH;

  if ($clog2(ERR_MAX_DROPS + 1) > FILTER_LOST_W) begin : g_lost_width_check
    $error("FILTER_LOST_W must count every record the snoop tracker can hold");
  end

  // picks
  logic [DEPTH-1:0] send_due;
  logic [DEPTH-1:0] cancel_due;
  logic             send_any;
  logic             cancel_any;

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      // the late data of a first snoop answers for the line, so its resent snoop is not sent
      // in the cycle that data is applied
      send_due[e]   = (i_ent[e].state == ST_SEND) && !i_drain
                      && !(o_dat_late && (32'(o_dat_idx) == e));
      // a resent snoop leaves ahead of the SnpCancel for its old generation
      cancel_due[e] = (i_cancel[e] != '0) && !i_drain && (i_ent[e].state != ST_SEND);
    end
  end

  dcb_pick #(
      .WIDTH(DEPTH)
  ) u_pick_send (
      .i_bits (send_due),
      .o_valid(send_any),
      .o_idx  (o_send_idx)
  );

  dcb_pick #(
      .WIDTH(DEPTH)
  ) u_pick_cancel (
      .i_bits (cancel_due),
      .o_valid(cancel_any),
      .o_idx  (o_cancel_idx)
  );

  always_comb begin
    o_cancel_gen = '0;
    for (int g = NUM_GEN - 1; g >= 0; g--) begin
      if (i_cancel[o_cancel_idx][g]) o_cancel_gen = gen_t'(g);
    end
  end

  // snoops and cancels in turn
  logic     tx_room;
  logic     cancel_turn_r;
  msg_hdr_t tx_msg;

  assign o_cancel = tx_room && cancel_any && (cancel_turn_r || !send_any);
  assign o_send   = tx_room && send_any && !o_cancel;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cancel_turn_r <= 1'b0;
    else if (o_send) cancel_turn_r <= 1'b1;
    else if (o_cancel) cancel_turn_r <= 1'b0;
  end

  always_comb begin
    if (o_cancel) begin
      tx_msg = '{
          opcode: LOP_SNP_CANCEL,
          shared: 1'b0,
          tag: ltag_t'(o_cancel_idx),
          gen: o_cancel_gen,
          addr: '0
      };
    end else begin
      tx_msg = '{
          opcode: i_ent[o_send_idx].unique_snoop ? LOP_SNP_UNIQUE : LOP_SNP_SHARED,
          shared: 1'b0,
          tag: ltag_t'(o_send_idx),
          gen: i_gen[o_send_idx],
          addr: i_line[o_send_idx]
      };
    end
  end

  dcb_skid #(
      .WIDTH($bits(msg_hdr_t))
  ) u_tx_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(o_send || o_cancel),
      .o_ready(tx_room),
      .i_data (tx_msg),
      .o_valid(o_tx_snp_valid),
      .i_ready(i_tx_snp_ready),
      .o_data (o_tx_snp)
  );

  // Far answers are registered on arrival, judged from the register against the table, and
  // the judgement is applied to the table in the next cycle. An answer waits while the
  // entry it names was judged in the cycle before or expires in this cycle, so that it is
  // always judged on an entry that holds every earlier event. A response and data of one
  // entry present together go response first, and no response is taken while data waits,
  // which keeps arrival order.
  logic       lrsp_valid_r;
  rx_msg_t    lrsp;
  logic       ldat_valid_r;
  rx_dat_t    ldat;
  logic       lrsp_fire;
  logic       ldat_fire;
  logic       rsp_block;
  logic       dat_block;
  logic       rsp_judged_r;
  snoop_idx_t rsp_judged_idx_r;
  logic       dat_judged_r;
  snoop_idx_t dat_judged_idx_r;
  snoop_idx_t rsp_idx;
  snoop_idx_t dat_idx;

  assign rsp_idx = snoop_idx_t'(lrsp.hdr.tag);
  assign dat_idx = snoop_idx_t'(ldat.hdr.tag);

  function automatic logic entry_busy(input snoop_idx_t idx, input logic rsp_judged,
                                      input snoop_idx_t rsp_judged_idx, input logic dat_judged,
                                      input snoop_idx_t dat_judged_idx, input logic expire,
                                      input snoop_idx_t expire_idx);
    return (rsp_judged && (idx == rsp_judged_idx)) || (dat_judged && (idx == dat_judged_idx))
        || (expire && (idx == expire_idx));
  endfunction

  assign rsp_block = i_stale_clear || entry_busy(
      rsp_idx,
      rsp_judged_r,
      rsp_judged_idx_r,
      dat_judged_r,
      dat_judged_idx_r,
      i_expire_valid,
      i_expire_idx
  );
  assign dat_block = i_stale_clear || entry_busy(
      dat_idx,
      rsp_judged_r,
      rsp_judged_idx_r,
      dat_judged_r,
      dat_judged_idx_r,
      i_expire_valid,
      i_expire_idx
  );
  assign lrsp_fire = lrsp_valid_r && !rsp_block;
  assign ldat_fire = ldat_valid_r && !dat_block && !(lrsp_fire && (rsp_idx == dat_idx));

  assign o_lrsp_ready = i_rst_n && (!lrsp_valid_r || lrsp_fire) && !(ldat_valid_r && !ldat_fire);
  assign o_ldat_ready = i_rst_n && (!ldat_valid_r || ldat_fire);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lrsp_valid_r <= 1'b0;
      ldat_valid_r <= 1'b0;
      rsp_judged_r <= 1'b0;
      dat_judged_r <= 1'b0;
    end else begin
      if (o_lrsp_ready) lrsp_valid_r <= i_lrsp_valid;
      else if (lrsp_fire) lrsp_valid_r <= 1'b0;
      if (o_ldat_ready) ldat_valid_r <= i_ldat_valid;
      rsp_judged_r <= lrsp_fire;
      dat_judged_r <= ldat_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_lrsp_ready && i_lrsp_valid) lrsp <= i_lrsp;
    if (o_ldat_ready && i_ldat_valid) ldat <= i_ldat;
    rsp_judged_idx_r <= rsp_idx;
    dat_judged_idx_r <= dat_idx;
  end

  always_comb begin
    o_judging = '0;
    if (lrsp_fire && (32'(rsp_idx) < DEPTH)) o_judging[rsp_idx] = 1'b1;
    if (ldat_fire && (32'(dat_idx) < DEPTH)) o_judging[dat_idx] = 1'b1;
  end

  // far responses, judged against the entry and its generations
  logic       lrsp_range;
  logic       lrsp_stale;
  logic       lrsp_live;
  logic       lrsp_cancel_ack;
  logic       lrsp_take;
  logic       lrsp_ack;
  logic       lrsp_done;
  err_cause_e lrsp_cause;

  logic       lrsp_shared;

  assign lrsp_range = 32'(lrsp.hdr.tag) < DEPTH;
  assign lrsp_stale = lrsp_range && i_stale[rsp_idx][lrsp.hdr.gen];
  assign lrsp_live       = lrsp_range && (i_ent[rsp_idx].state != ST_FREE)
                           && (i_gen[rsp_idx] == lrsp.hdr.gen);
  assign lrsp_cancel_ack = lrsp.hdr.opcode == LOP_SNP_CANCEL_ACK;
  assign lrsp_shared = lrsp.hdr.opcode == LOP_SNP_RESP_S;

  always_comb begin
    lrsp_take  = 1'b0;
    lrsp_ack   = 1'b0;
    lrsp_done  = 1'b0;
    lrsp_cause = ERR_NONE;
    if (!lrsp_range) begin
      lrsp_cause = ERR_ORPHAN_RESPONSE;
    end else if (lrsp_stale) begin
      if (lrsp_cancel_ack) lrsp_ack = 1'b1;
      else lrsp_cause = ERR_LATE_RESPONSE;
    end else if (lrsp_live && !lrsp_cancel_ack && i_ent[rsp_idx].late) begin
      lrsp_done = 1'b1;
    end else if (lrsp_live && !lrsp_cancel_ack && (i_ent[rsp_idx].state == ST_SENT)
                 && !i_ent[rsp_idx].answered) begin
      if (lrsp_shared && i_ent[rsp_idx].unique_snoop) lrsp_cause = ERR_ILLEGAL_SNOOP_RESULT;
      else lrsp_take = 1'b1;
    end else if (lrsp_live || (i_gen[rsp_idx] == lrsp.hdr.gen)) begin
      lrsp_cause = ERR_DUPLICATE_RESPONSE;
    end else begin
      lrsp_cause = ERR_ORPHAN_RESPONSE;
    end
  end


  // far snoop data
  logic       ldat_range;
  logic       ldat_stale;
  logic       ldat_live;
  logic       ldat_known;
  logic       ldat_take;
  logic       ldat_late;
  logic       ldat_done;
  err_cause_e ldat_cause;

  logic       ldat_shared;

  assign ldat_range = 32'(ldat.hdr.tag) < DEPTH;
  assign ldat_stale = ldat_range && i_stale[dat_idx][ldat.hdr.gen];
  assign ldat_live    = ldat_range && (i_ent[dat_idx].state != ST_FREE)
                        && (i_gen[dat_idx] == ldat.hdr.gen);
  assign ldat_shared = ldat.hdr.opcode == DAT_SNP_DATA_S;
  assign ldat_known = ldat_shared || (ldat.hdr.opcode == DAT_SNP_DATA_I);

  always_comb begin
    ldat_take  = 1'b0;
    ldat_late  = 1'b0;
    ldat_done  = 1'b0;
    ldat_cause = ERR_NONE;
    if (!ldat_range || !ldat_known) begin
      ldat_cause = ERR_ORPHAN_RESPONSE;
    end else if (ldat_stale) begin
      ldat_cause = ERR_LATE_RESPONSE;
      // data of the first snoop of a resent one is still the line's only copy
      ldat_late = ((i_ent[dat_idx].state == ST_SEND) || (i_ent[dat_idx].state == ST_SENT))
                  && i_ent[dat_idx].expired && !i_ent[dat_idx].late
                  && (i_ent[dat_idx].first_gen == ldat.hdr.gen) && i_ent[dat_idx].held_e
                  && !(ldat_shared && i_ent[dat_idx].unique_snoop);
    end else if (ldat_live && i_ent[dat_idx].late) begin
      ldat_done = 1'b1;
    end else if (ldat_live && (i_ent[dat_idx].state == ST_SENT) && !i_ent[dat_idx].answered) begin
      if ((ldat_shared && i_ent[dat_idx].unique_snoop) || !i_ent[dat_idx].held_e) begin
        ldat_cause = ERR_ILLEGAL_SNOOP_RESULT;
      end else begin
        ldat_take = 1'b1;
      end
    end else if (ldat_live || (i_gen[dat_idx] == ldat.hdr.gen)) begin
      ldat_cause = ERR_DUPLICATE_RESPONSE;
    end else begin
      ldat_cause = ERR_ORPHAN_RESPONSE;
    end
  end

  // the data is written to the entry's buffer slot when judged, and nothing reads that slot
  // before the take reaches the entry
  assign o_buf_take = ldat_fire && (ldat_take || ldat_late);
  assign o_buf_idx    = dat_idx;
  assign o_buf_shared = ldat_shared;
  assign o_buf_poison = ldat.hdr.poison;
  assign o_buf_line   = ldat.data;

  // judgements, applied to the table in the next cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rsp_take <= 1'b0;
      o_rsp_ack  <= 1'b0;
      o_rsp_late <= 1'b0;
      o_rsp_done <= 1'b0;
      o_dat_take <= 1'b0;
      o_dat_late <= 1'b0;
      o_dat_done <= 1'b0;
    end else begin
      o_rsp_take <= lrsp_fire && lrsp_take;
      o_rsp_ack  <= lrsp_fire && lrsp_ack;
      o_rsp_late <= lrsp_fire && lrsp_stale && !lrsp_cancel_ack;
      o_rsp_done <= lrsp_fire && lrsp_done;
      o_dat_take <= ldat_fire && (ldat_take || ldat_late);
      o_dat_late <= ldat_fire && ldat_late;
      o_dat_done <= ldat_fire && ldat_done;
    end
  end

  always_ff @(posedge i_clk) begin
    o_rsp        <= lrsp;
    o_rsp_idx    <= rsp_idx;
    o_rsp_shared <= lrsp_shared;
    o_dat_idx    <= dat_idx;
    o_dat_shared <= ldat_shared;
    o_dat_poison <= ldat.hdr.poison;
  end

  // fault records, one queue per source
  logic       [      DEPTH-1:0] exhausted_r;
  logic                         exh_any;
  snoop_idx_t                   exh_idx;
  logic       [NUM_ERR_SRC-1:0] err_push;
  err_rec_t   [NUM_ERR_SRC-1:0] err_push_data;
  logic       [NUM_ERR_SRC-1:0] err_full;
  logic       [NUM_ERR_SRC-1:0] err_empty;
  err_rec_t   [NUM_ERR_SRC-1:0] err_head;
  logic       [NUM_ERR_SRC-1:0] err_pop;

  dcb_pick #(
      .WIDTH(DEPTH)
  ) u_pick_exh (
      .i_bits (exhausted_r),
      .o_valid(exh_any),
      .o_idx  (exh_idx)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exhausted_r <= '0;
    end else if (i_log_closed) begin
      exhausted_r <= i_exhausted;
    end else begin
      for (int e = 0; e < DEPTH; e++) begin
        if (i_exhausted[e]) exhausted_r[e] <= 1'b1;
      end
      if (exh_any && !err_full[3]) exhausted_r[exh_idx] <= 1'b0;
    end
  end

  assign err_push = {
    exh_any && (i_log_closed || !err_full[3]),
    i_exp_err_valid,
    ldat_fire && !ldat_take && !ldat_done,
    lrsp_fire && !lrsp_take && !lrsp_ack && !lrsp_done
  };

  assign err_push_data[0] = '{
          cause: lrsp_cause,
          cls: CLS_RSP,
          opcode: lrsp.hdr.opcode,
          tag: lrsp.hdr.tag,
          gen: lrsp.hdr.gen,
          flit_num: lrsp.flit_num
      };
  assign err_push_data[1] = '{
          cause: ldat_cause,
          cls: CLS_DAT,
          opcode: LINK_OP_W'(ldat.hdr.opcode),
          tag: ldat.hdr.tag,
          gen: ldat.hdr.gen,
          flit_num: ldat.flit_num
      };
  assign err_push_data[2] = i_exp_err;
  assign err_push_data[3] = '{
          cause: ERR_GENERATIONS_EXHAUSTED,
          cls: CLS_SNP,
          opcode: '0,
          tag: ltag_t'(exh_idx),
          gen: '0,
          flit_num: '0
      };

  // While the log is closed every queue keeps only the record pushed in that
  // cycle, and the exhaustion mask only the entries exhausted in that cycle. The
  // older records that are not taken on are dropped at once.
  err_rec_t [NUM_ERR_SRC-1:0][ERR_DEPTH-1:0] err_queue_r;
  logic     [NUM_ERR_SRC-1:0][ERR_PTR_W-1:0] err_wr_ptr_r;
  logic     [NUM_ERR_SRC-1:0][ERR_PTR_W-1:0] err_rd_ptr_r;
  logic     [NUM_ERR_SRC-1:0][ERR_CNT_W-1:0] err_held_r;
  logic     [NUM_ERR_SRC-1:0]                err_accept;

  for (genvar s = 0; s < NUM_ERR_SRC; s++) begin : g_err
    assign err_full[s]   = 32'(err_held_r[s]) == ERR_DEPTH;
    assign err_empty[s]  = err_held_r[s] == '0;
    assign err_head[s]   = err_queue_r[s][err_rd_ptr_r[s]];
    assign err_accept[s] = err_push[s] && (i_log_closed || !err_full[s]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        err_wr_ptr_r[s] <= '0;
        err_rd_ptr_r[s] <= '0;
        err_held_r[s]   <= '0;
      end else if (i_log_closed) begin
        err_wr_ptr_r[s] <= err_wr_ptr_r[s] + ERR_PTR_W'(err_accept[s]);
        err_rd_ptr_r[s] <= err_wr_ptr_r[s];
        err_held_r[s]   <= ERR_CNT_W'(err_accept[s]);
      end else begin
        err_wr_ptr_r[s] <= err_wr_ptr_r[s] + ERR_PTR_W'(err_accept[s]);
        err_rd_ptr_r[s] <= err_rd_ptr_r[s] + ERR_PTR_W'(err_pop[s]);
        err_held_r[s]   <= err_held_r[s] + ERR_CNT_W'(err_accept[s]) - ERR_CNT_W'(err_pop[s]);
      end
    end

    always_ff @(posedge i_clk) begin
      if (err_accept[s]) err_queue_r[s][err_wr_ptr_r[s]] <= err_push_data[s];
    end
  end

  // The exhaustion records wait in their own mask, so only the other three
  // sources can drop at a full queue.
  logic [FILTER_LOST_W-1:0] err_flushed;
  logic [FILTER_LOST_W-1:0] err_drops;

  always_comb begin
    err_flushed = '0;
    for (int s = 0; s < NUM_ERR_SRC; s++) err_flushed = err_flushed + FILTER_LOST_W'(err_held_r[s]);
    for (int e = 0; e < DEPTH; e++) err_flushed = err_flushed + FILTER_LOST_W'(exhausted_r[e]);
    err_flushed = err_flushed - FILTER_LOST_W'(err_pop != '0) - FILTER_LOST_W'(err_push[3]);
    if (i_log_closed) begin
      err_drops = err_flushed;
    end else begin
      err_drops = FILTER_LOST_W'(err_push[0] && err_full[0])
          + FILTER_LOST_W'(err_push[1] && err_full[1]) + FILTER_LOST_W'(err_push[2] && err_full[2]);
    end
  end

  dcb_err_lost #(
      .MAX_DROPS(ERR_MAX_DROPS)
  ) u_err_lost (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_drop_count(err_drops),
      .o_lost_count(o_err_lost)
  );

  always_comb begin
    err_pop     = '0;
    o_err_valid = 1'b0;
    o_err       = err_head[0];
    for (int s = NUM_ERR_SRC - 1; s >= 0; s--) begin
      if (!err_empty[s]) begin
        err_pop     = NUM_ERR_SRC'(1) << s;
        o_err_valid = 1'b1;
        o_err       = err_head[s];
      end
    end
  end

  // assertions
  property p_tx_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_tx_snp_valid && !i_tx_snp_ready |=> o_tx_snp_valid && $stable(
        o_tx_snp
    );
  endproperty

  property p_data_first;
    @(posedge i_clk) disable iff (!i_rst_n) ldat_valid_r && !ldat_fire |-> !o_lrsp_ready;
  endproperty

  property p_err_lost;
    @(posedge i_clk) disable iff (!i_rst_n) (err_drops != '0) |=> (o_err_lost == $past(
        err_drops
    ));
  endproperty

  a_tx_stable :
  assert property (p_tx_stable);
  a_data_first :
  assert property (p_data_first);
  a_err_lost :
  assert property (p_err_lost);

  for (genvar s = 0; s < NUM_ERR_SRC; s++) begin : g_err_assert
    a_err_no_backlog_when_closed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_log_closed |=> err_held_r[s] <= 1);
  end

endmodule
