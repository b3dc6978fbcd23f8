module dcb_filter_snoop
  import dcb_pkg::*;
  import dcb_filter_pkg::*;
  import dcb_filter_snoop_pkg::*;
#(
    parameter  int unsigned DEPTH   = SNOOP_TRACKER_DEPTH,
    parameter  int unsigned FLOOR   = SNOOP_BACKINV_FLOOR,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // local-home snoops
    input  logic     i_fsnp_valid,
    output logic     o_fsnp_ready,
    input  fab_snp_t i_fsnp,

    // entries made by the pipeline and the sweep
    output logic       o_free,
    output logic       o_spare,
    input  logic       i_new_valid,
    input  snoop_new_t i_new,

    // filter operations and their results
    output logic       o_op_valid,
    input  logic       i_op_ready,
    output snoop_op_t  o_op,
    input  logic       i_res_valid,
    input  snoop_res_t i_res,
    input  line_addr_t i_join_addr,
    output logic       o_join_valid,
    output snoop_idx_t o_join_idx,
    output logic       o_inval_waiting,
    output logic       o_inval_queued,
    output logic       o_inval_live,
    input  set_idx_t   i_pin_set,
    output way_mask_t  o_pin_ways,

    // conflict unit port B
    output logic                 o_cfl_req_valid,
    input  logic                 i_cfl_req_ready,
    output cfl_req_t             o_cfl_req,
    input  logic                 i_cfl_res_valid,
    input  cfl_res_t             i_cfl_res,
    output logic     [DEPTH-1:0] o_freed,
    output logic                 o_wake,

    // link
    output logic     o_tx_snp_valid,
    input  logic     i_tx_snp_ready,
    output msg_hdr_t o_tx_snp,
    input  logic     i_lrsp_valid,
    output logic     o_lrsp_ready,
    input  rx_msg_t  i_lrsp,
    input  logic     i_ldat_valid,
    output logic     o_ldat_ready,
    input  rx_dat_t  i_ldat,

    // local fabric
    output logic     o_freq_valid,
    input  logic     i_freq_ready,
    output fab_req_t o_freq,
    output logic     o_frsp_valid,
    input  logic     i_frsp_ready,
    output fab_rsp_t o_frsp,
    output logic     o_fdat_valid,
    input  logic     i_fdat_ready,
    output fab_dat_t o_fdat,
    input  logic     i_hrsp_valid,
    output logic     o_hrsp_ready,
    input  fab_rsp_t i_hrsp,
    input  logic     i_hdat_valid,
    output logic     o_hdat_ready,
    input  fab_dat_t i_hdat,

    // inbound tracker: snoop before read finished
    output logic    o_go_valid,
    output in_idx_t o_go_entry,

    // containment
    input  logic                           i_expire_valid,
    input  snoop_idx_t                     i_expire_idx,
    input  gen_t                           i_expire_count,
    output logic       [        DEPTH-1:0] o_timer_start,
    output gen_t       [        DEPTH-1:0] o_timer_count,
    output logic       [        DEPTH-1:0] o_timed,
    output logic                           o_lost,
    input  logic                           i_drain,
    input  logic                           i_stale_clear,
    output logic                           o_idle,
    output logic       [      COUNT_W-1:0] o_busy,
    input  logic                           i_log_closed,
    output logic                           o_err_valid,
    output err_rec_t                       o_err,
    output logic       [FILTER_LOST_W-1:0] o_err_lost
);

  localparam int unsigned SNOOP_FREE_MIN = FLOOR + 2;

  // entry table
  snoop_entry_t [  DEPTH-1:0]              ent_r;
  snoop_entry_t [  DEPTH-1:0]              ent_nxt;
  line_addr_t   [  DEPTH-1:0]              line_r;
  fab_id_t      [  DEPTH-1:0]              home_r;
  in_idx_t      [  DEPTH-1:0]              in_entry_r;
  set_idx_t     [  DEPTH-1:0]              set_r;
  way_idx_t     [  DEPTH-1:0]              way_r;
  gen_t         [  DEPTH-1:0]              gen_r;
  gen_t         [  DEPTH-1:0]              gen_nxt;
  logic         [  DEPTH-1:0][NUM_GEN-1:0] stale_r;
  logic         [  DEPTH-1:0][NUM_GEN-1:0] stale_nxt;
  logic         [  DEPTH-1:0][NUM_GEN-1:0] cancel_r;
  logic         [  DEPTH-1:0][NUM_GEN-1:0] cancel_nxt;

  logic         [  DEPTH-1:0]              free_vec;
  logic         [  DEPTH-1:0]              usable_vec;
  logic         [COUNT_W-1:0]              free_count;
  logic         [COUNT_W-1:0]              busy_count;

  // An entry made by the pipeline is registered and written to the table a cycle after the
  // decision, so no entry's next state waits on it. Its index is not offered in that cycle.
  logic                                    new_valid_r;
  snoop_new_t                              new_r;
  snoop_idx_t                              new_idx_r;

  always_comb begin
    free_count = '0;
    busy_count = '0;
    for (int e = 0; e < DEPTH; e++) begin
      free_vec[e]   = ent_r[e].state == ST_FREE;
      usable_vec[e] = free_vec[e] && (stale_r[e] != '1) && !(new_valid_r && (32'(new_idx_r) == e));
      free_count    = free_count + COUNT_W'(usable_vec[e]);
      busy_count    = busy_count + COUNT_W'(!free_vec[e]);
    end
  end

  assign o_busy = busy_count;

  // entries a missing local-home snoop can join
  logic [DEPTH-1:0] writing;
  logic [DEPTH-1:0] joinable;
  logic [DEPTH-1:0] line_match;
  logic [DEPTH-1:0] line_match_r;
  logic [DEPTH-1:0] inval_live;
  logic [DEPTH-1:0] inval_queued;
  logic [DEPTH-1:0] inval_waiting;

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      writing[e] = (ent_r[e].state == ST_WB_REQ) || (ent_r[e].state == ST_WB_WAIT)
                   || (ent_r[e].state == ST_WD_DUE);
      joinable[e] = !ent_r[e].has_joiner
                    && (((ent_r[e].kind == KIND_BACK_INVAL)
                         && ((ent_r[e].state == ST_SEND) || (ent_r[e].state == ST_SENT)
                             || writing[e]))
                        || ((ent_r[e].kind == KIND_SWEEP) && writing[e])
                        || ((ent_r[e].kind == KIND_BEFORE_READ)
                            && ((ent_r[e].state == ST_CFL_Q) || (ent_r[e].state == ST_CFL_WAIT)
                                || (ent_r[e].state == ST_SEND) || (ent_r[e].state == ST_SENT)
                                || writing[e])));
    end
  end

  // allocation picks: lowest for the pipeline, highest for the fabric
  logic       low_any;
  snoop_idx_t low_idx;
  logic       high_any;
  snoop_idx_t high_idx;

  always_comb begin
    low_any  = 1'b0;
    low_idx  = '0;
    high_any = 1'b0;
    high_idx = '0;
    for (int e = DEPTH - 1; e >= 0; e--) begin
      if (usable_vec[e]) begin
        low_any = 1'b1;
        low_idx = snoop_idx_t'(e);
      end
    end
    for (int e = 0; e < DEPTH; e++) begin
      if (usable_vec[e]) begin
        high_any = 1'b1;
        high_idx = snoop_idx_t'(e);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) new_valid_r <= 1'b0;
    else new_valid_r <= i_new_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_new_valid) begin
      new_r     <= i_new;
      new_idx_r <= low_idx;
    end
  end

  assign o_free  = low_any;
  assign o_spare = 32'(free_count) > FLOOR;

  // The fabric's ready leaves from a register. It counts the entries that stay usable
  // whatever frees in this cycle, so it never admits a snoop into the reserved entries.
  logic fsnp_fire;
  logic fsnp_room_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fsnp_room_r <= 1'b0;
    end else begin
      fsnp_room_r <= 32'(free_count) >= SNOOP_FREE_MIN + 32'(fsnp_fire) + 32'(i_new_valid);
    end
  end

  assign o_fsnp_ready = i_rst_n && fsnp_room_r;
  assign fsnp_fire = i_fsnp_valid && o_fsnp_ready;

  // work for the conflict unit and the filter
  logic       [DEPTH-1:0] cfl_due;
  logic       [DEPTH-1:0] op_due;
  logic                   cfl_any;
  snoop_idx_t             cfl_idx;
  logic                   op_any;
  snoop_idx_t             op_idx;

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      cfl_due[e] = ent_r[e].state == ST_CFL_Q;
      op_due[e]  = (ent_r[e].state == ST_FLT_Q) || (ent_r[e].state == ST_UPD_Q);
    end
  end

  dcb_pick #(
      .WIDTH(DEPTH)
  ) u_pick_cfl (
      .i_bits (cfl_due),
      .o_valid(cfl_any),
      .o_idx  (cfl_idx)
  );

  dcb_pick #(
      .WIDTH(DEPTH)
  ) u_pick_op (
      .i_bits (op_due),
      .o_valid(op_any),
      .o_idx  (op_idx)
  );

  // conflict lookups
  logic      cfl_room;
  logic      cfl_take;
  cfl_kind_e cfl_kind;

  assign cfl_take = cfl_any && cfl_room;

  always_comb begin
    case (ent_r[cfl_idx].kind)
      KIND_BACK_INVAL:  cfl_kind = CK_BACK_INVAL;
      KIND_BEFORE_READ: cfl_kind = CK_BEFORE_READ;
      default:          cfl_kind = ent_r[cfl_idx].unique_snoop ? CK_SNP_UNIQUE : CK_SNP_SHARED;
    endcase
  end

  dcb_skid #(
      .WIDTH($bits(cfl_req_t))
  ) u_cfl_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(cfl_take),
      .o_ready(cfl_room),
      .i_data (cfl_req_t'{kind: cfl_kind, entry: cfl_idx, addr: line_r[cfl_idx]}),
      .o_valid(o_cfl_req_valid),
      .i_ready(i_cfl_req_ready),
      .o_data (o_cfl_req)
  );

  // filter operations
  logic      op_valid_r;
  snoop_op_t op_r;
  logic      op_take;
  logic      op_update;

  assign op_take   = op_any && (!op_valid_r || i_op_ready);
  assign op_update = ent_r[op_idx].state == ST_UPD_Q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) op_valid_r <= 1'b0;
    else if (!op_valid_r || i_op_ready) op_valid_r <= op_any;
  end

  always_ff @(posedge i_clk) begin
    if (op_take) begin
      op_r <= '{
          update: op_update,
          downgrade:
          !
          ent_r[op_idx].unique_snoop
          &&
          ent_r[op_idx].res_shared
          && !
          ent_r[op_idx].zero,
          entry: op_idx,
          addr: line_r[op_idx]
      };
    end
  end

  assign o_op_valid = op_valid_r;
  assign o_op       = op_r;

  // far side: snoops, cancels and their answers
  logic                   tx_send;
  snoop_idx_t             send_idx;
  logic                   tx_cancel;
  snoop_idx_t             can_idx;
  gen_t                   can_gen;
  rx_msg_t                lrsp_msg;
  logic                   lrsp_take;
  logic                   lrsp_ack;
  logic                   lrsp_late;
  snoop_idx_t             lrsp_idx;
  logic                   lrsp_shared;
  logic                   ldat_take;
  logic                   ldat_late;
  logic                   lrsp_done;
  logic                   ldat_done;
  snoop_idx_t             ldat_idx;
  logic                   ldat_shared;
  poison_t                ldat_poison;
  logic                   buf_take;
  snoop_idx_t             buf_idx;
  logic                   buf_shared;
  poison_t                buf_poison;
  line_data_t             buf_line;
  logic                   ldat_direct;
  logic       [DEPTH-1:0] judging;
  logic                   exp_err_valid;
  err_rec_t               exp_err;
  logic       [DEPTH-1:0] exhausted;

  dcb_filter_snoop_link #(
      .DEPTH(DEPTH)
  ) u_link (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ent          (ent_r),
      .i_line         (line_r),
      .i_gen          (gen_r),
      .i_stale        (stale_r),
      .i_cancel       (cancel_r),
      .i_drain        (i_drain),
      .i_expire_valid (i_expire_valid),
      .i_expire_idx   (i_expire_idx),
      .i_stale_clear  (i_stale_clear),
      .o_send         (tx_send),
      .o_send_idx     (send_idx),
      .o_cancel       (tx_cancel),
      .o_cancel_idx   (can_idx),
      .o_cancel_gen   (can_gen),
      .o_tx_snp_valid (o_tx_snp_valid),
      .i_tx_snp_ready (i_tx_snp_ready),
      .o_tx_snp       (o_tx_snp),
      .i_lrsp_valid   (i_lrsp_valid),
      .o_lrsp_ready   (o_lrsp_ready),
      .i_lrsp         (i_lrsp),
      .i_ldat_valid   (i_ldat_valid),
      .o_ldat_ready   (o_ldat_ready),
      .i_ldat         (i_ldat),
      .o_rsp          (lrsp_msg),
      .o_rsp_take     (lrsp_take),
      .o_rsp_ack      (lrsp_ack),
      .o_rsp_late     (lrsp_late),
      .o_rsp_idx      (lrsp_idx),
      .o_rsp_shared   (lrsp_shared),
      .o_dat_take     (ldat_take),
      .o_dat_late     (ldat_late),
      .o_rsp_done     (lrsp_done),
      .o_dat_done     (ldat_done),
      .o_dat_idx      (ldat_idx),
      .o_dat_shared   (ldat_shared),
      .o_dat_poison   (ldat_poison),
      .o_buf_take     (buf_take),
      .o_buf_idx      (buf_idx),
      .o_buf_shared   (buf_shared),
      .o_buf_poison   (buf_poison),
      .o_buf_line     (buf_line),
      .o_judging      (judging),
      .i_log_closed   (i_log_closed),
      .i_exp_err_valid(exp_err_valid),
      .i_exp_err      (exp_err),
      .i_exhausted    (exhausted),
      .o_err_valid    (o_err_valid),
      .o_err          (o_err),
      .o_err_lost     (o_err_lost)
  );

  // home side: answers, writes and data to the local home
  logic       freq_take;
  snoop_idx_t wb_idx;
  logic       frsp_take;
  snoop_idx_t rsp_idx;
  logic       dat_take;
  snoop_idx_t dat_idx;
  logic       go_any;
  snoop_idx_t go_idx;
  logic       hrsp_take;
  snoop_idx_t hrsp_idx;
  logic       hrsp_dbid;
  fab_id_t    hrsp_index;
  logic       home_idle;

  dcb_filter_snoop_home #(
      .DEPTH(DEPTH)
  ) u_home (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ent           (ent_r),
      .i_line          (line_r),
      .i_home          (home_r),
      .i_in_entry      (in_entry_r),
      .i_far_dat_take  (buf_take),
      .i_far_dat_idx   (buf_idx),
      .i_far_dat_shared(buf_shared),
      .i_far_dat_poison(buf_poison),
      .i_far_dat_line  (buf_line),
      .o_far_dat_direct(ldat_direct),
      .o_wb_take       (freq_take),
      .o_wb_idx        (wb_idx),
      .o_rsp_take      (frsp_take),
      .o_rsp_idx       (rsp_idx),
      .o_dat_take      (dat_take),
      .o_dat_idx       (dat_idx),
      .o_go_take       (go_any),
      .o_go_idx        (go_idx),
      .o_freq_valid    (o_freq_valid),
      .i_freq_ready    (i_freq_ready),
      .o_freq          (o_freq),
      .o_frsp_valid    (o_frsp_valid),
      .i_frsp_ready    (i_frsp_ready),
      .o_frsp          (o_frsp),
      .o_fdat_valid    (o_fdat_valid),
      .i_fdat_ready    (i_fdat_ready),
      .o_fdat          (o_fdat),
      .i_hrsp_valid    (i_hrsp_valid),
      .o_hrsp_ready    (o_hrsp_ready),
      .i_hrsp          (i_hrsp),
      .i_hdat_valid    (i_hdat_valid),
      .o_hdat_ready    (o_hdat_ready),
      .i_hdat          (i_hdat),
      .o_hrsp_take     (hrsp_take),
      .o_hrsp_idx      (hrsp_idx),
      .o_hrsp_dbid     (hrsp_dbid),
      .o_hrsp_index    (hrsp_index),
      .o_go_valid      (o_go_valid),
      .o_go_entry      (o_go_entry),
      .o_idle          (home_idle)
  );

  // Every allocation advances the entry's count, which goes out with each timer start and
  // comes back with its expiry. An expiry still on its way from a previous allocation of the
  // entry carries an older count and is dropped.
  gen_t [DEPTH-1:0] alloc_count_r;

  // A snoop that expired before it left restarts its timer as it leaves, so the far socket
  // gets a whole timeout. The count advances too, which drops an expiry of the older run
  // that reaches the entry before the new start reaches containment.
  logic             send_restart;
  logic [DEPTH-1:0] send_restart_vec;

  assign send_restart = tx_send && ent_r[send_idx].expired
                        && (ent_r[send_idx].first_gen == gen_r[send_idx]);

  always_comb begin
    send_restart_vec = '0;
    if (send_restart) send_restart_vec[send_idx] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) alloc_count_r <= '0;
    else begin
      if (fsnp_fire) alloc_count_r[high_idx] <= alloc_count_r[high_idx] + 1'b1;
      if (new_valid_r) alloc_count_r[new_idx_r] <= alloc_count_r[new_idx_r] + 1'b1;
      if (send_restart) alloc_count_r[send_idx] <= alloc_count_r[send_idx] + 1'b1;
    end
  end

  assign o_timer_count = alloc_count_r;

  // expiry
  logic exp_valid;
  logic exp_sent;
  logic exp_answered;
  logic exp_resend;
  logic exp_final;
  logic exp_gen_ok;
  gen_t exp_gen;
  assign exp_sent = ent_r[i_expire_idx].state == ST_SENT;
  assign exp_valid    = i_expire_valid && (ent_r[i_expire_idx].state != ST_FREE) && !i_drain && !exp_answered
                        && (i_expire_count == alloc_count_r[i_expire_idx]);
  assign {exp_gen_ok, exp_gen} = gen_after(
      gen_r[i_expire_idx], stale_r[i_expire_idx] | (NUM_GEN'(1) << gen_r[i_expire_idx])
  );
  assign exp_resend = exp_valid && exp_sent && !ent_r[i_expire_idx].expired && exp_gen_ok;
  assign exp_final    = exp_valid && ((exp_sent && !exp_resend)
                                      || ((ent_r[i_expire_idx].state == ST_SEND) && ent_r[i_expire_idx].expired)
                                      || ent_r[i_expire_idx].late);

  // allocation generations
  logic fsnp_gen_ok;
  gen_t fsnp_gen;
  logic new_gen_ok;
  gen_t new_gen;

  assign {fsnp_gen_ok, fsnp_gen} = gen_after(gen_r[high_idx], stale_r[high_idx]);
  assign {new_gen_ok, new_gen}   = gen_after(gen_r[new_idx_r], stale_r[new_idx_r]);

  // entry updates
  logic [DEPTH-1:0] restart;
  logic             lost;
  logic             res_pin;

  dcb_filter_snoop_entry #(
      .DEPTH(DEPTH)
  ) u_entry (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ent          (ent_r),
      .i_gen          (gen_r),
      .i_stale        (stale_r),
      .i_cancel       (cancel_r),
      .i_free         (free_vec),
      .i_fsnp_fire    (fsnp_fire),
      .i_fsnp_idx     (high_idx),
      .i_fsnp         (i_fsnp),
      .i_fsnp_gen     (fsnp_gen),
      .i_new_valid    (new_valid_r),
      .i_new_idx      (new_idx_r),
      .i_new          (new_r),
      .i_new_gen      (new_gen),
      .i_cfl_take     (cfl_take),
      .i_cfl_idx      (cfl_idx),
      .i_op_take      (op_take),
      .i_op_idx       (op_idx),
      .i_op_update    (op_update),
      .i_send         (tx_send),
      .i_send_idx     (send_idx),
      .i_cancel_sent  (tx_cancel),
      .i_cancel_idx   (can_idx),
      .i_cancel_gen   (can_gen),
      .i_wb_take      (freq_take),
      .i_wb_idx       (wb_idx),
      .i_rsp_take     (frsp_take),
      .i_rsp_idx      (rsp_idx),
      .i_go_take      (go_any),
      .i_go_idx       (go_idx),
      .i_dat_take     (dat_take),
      .i_dat_idx      (dat_idx),
      .i_res_valid    (i_res_valid),
      .i_res          (i_res),
      .i_writing      (writing),
      .i_joinable     (joinable),
      .i_line_match   (line_match_r),
      .i_judging      (judging),
      .i_inval_waiting(inval_waiting),
      .i_lrsp_take    (lrsp_take),
      .i_lrsp_ack     (lrsp_ack),
      .i_lrsp_late    (lrsp_late),
      .i_lrsp_idx     (lrsp_idx),
      .i_lrsp_shared  (lrsp_shared),
      .i_lrsp         (lrsp_msg),
      .i_ldat_take    (ldat_take),
      .i_ldat_late    (ldat_late),
      .i_ldat_direct  (ldat_direct),
      .i_lrsp_done    (lrsp_done),
      .i_ldat_done    (ldat_done),
      .i_ldat_idx     (ldat_idx),
      .i_ldat_shared  (ldat_shared),
      .i_ldat_poison  (ldat_poison),
      .i_cfl_res_valid(i_cfl_res_valid),
      .i_cfl_res      (i_cfl_res),
      .i_hrsp_take    (hrsp_take),
      .i_hrsp_idx     (hrsp_idx),
      .i_hrsp_dbid    (hrsp_dbid),
      .i_expire_idx   (i_expire_idx),
      .i_exp_valid    (exp_valid),
      .i_exp_sent     (exp_sent),
      .i_exp_resend   (exp_resend),
      .i_exp_final    (exp_final),
      .i_exp_gen      (exp_gen),
      .i_drain        (i_drain),
      .i_stale_clear  (i_stale_clear),
      .o_ent          (ent_nxt),
      .o_gen          (gen_nxt),
      .o_stale        (stale_nxt),
      .o_cancel       (cancel_nxt),
      .o_restart      (restart),
      .o_lost         (lost),
      .o_res_pin      (res_pin),
      .o_exp_answered (exp_answered)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < DEPTH; e++) begin
        ent_r[e] <= '{state: ST_FREE, kind: KIND_HOME, default: '0};
      end
      gen_r    <= '0;
      stale_r  <= '0;
      cancel_r <= '0;
    end else begin
      ent_r    <= ent_nxt;
      gen_r    <= gen_nxt;
      stale_r  <= stale_nxt;
      cancel_r <= cancel_nxt;
    end
  end

  // fields written once per allocation or answer
  always_ff @(posedge i_clk) begin
    if (fsnp_fire) begin
      line_r[high_idx] <= line_addr_t'(i_fsnp.addr);
      home_r[high_idx] <= i_fsnp.id;
    end
    if (new_valid_r) begin
      line_r[new_idx_r]     <= new_r.addr;
      in_entry_r[new_idx_r] <= new_r.in_entry;
    end
    if (i_res_valid && i_res.hit) begin
      set_r[i_res.entry] <= i_res.set;
      way_r[i_res.entry] <= i_res.way;
    end
    if (hrsp_take && hrsp_dbid) home_r[hrsp_idx] <= hrsp_index;
  end

  // pinned ways of the stage 1 set, with the pin of the result taken in this cycle
  always_comb begin
    o_pin_ways = '0;
    for (int e = 0; e < DEPTH; e++) begin
      if (ent_r[e].pin && (set_r[e] == i_pin_set)) o_pin_ways[way_r[e]] = 1'b1;
    end
    if (res_pin && (i_res.set == i_pin_set)) o_pin_ways[i_res.way] = 1'b1;
  end

  // a local-home snoop that misses finds a back-invalidation or drain write of its line
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      line_match[e] = line_r[e] == i_join_addr;
      inval_live[e] = (ent_r[e].kind == KIND_BACK_INVAL) && (ent_r[e].state != ST_FREE);
      inval_waiting[e] = inval_live[e] && ent_r[e].held_e
                         && ((ent_r[e].state == ST_CFL_Q) || (ent_r[e].state == ST_CFL_WAIT));
      inval_queued[e] = inval_live[e]
                        && ((ent_r[e].state == ST_CFL_Q) || (ent_r[e].state == ST_CFL_WAIT)
                            || (ent_r[e].state == ST_BEHIND));
    end
  end

  // the result of this lookup reaches the table a cycle later, and only entries that are
  // already allocated keep their match
  always_ff @(posedge i_clk) begin
    line_match_r <= line_match & ~free_vec;
  end

  assign o_inval_live    = (line_match & inval_live) != '0;
  assign o_inval_queued  = (line_match & inval_queued) != '0;
  assign o_inval_waiting = (line_match & inval_waiting) != '0;

  always_comb begin
    o_join_valid = 1'b0;
    o_join_idx   = '0;
    for (int e = DEPTH - 1; e >= 0; e--) begin
      if (joinable[e] && line_match[e]) begin
        o_join_valid = 1'b1;
        o_join_idx   = snoop_idx_t'(e);
      end
    end
  end

  // frees and containment hooks
  logic [DEPTH-1:0] freed_vec;
  logic [DEPTH-1:0] cfl_freed;
  logic [DEPTH-1:0] cfl_freed_r;
  logic [DEPTH-1:0] restart_r;
  logic             wake_r;
  logic             lost_r;

  // the timer runs until the far answer of the entry's current generation is decoded
  logic [DEPTH-1:0] far_due;

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      case (ent_r[e].state)
        ST_CFL_Q, ST_CFL_WAIT, ST_FLT_Q, ST_FLT_WAIT, ST_SEND, ST_SENT, ST_BEHIND, ST_JOINED:
        far_due[e] = 1'b1;
        default: far_due[e] = 1'b0;
      endcase
    end
  end

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      freed_vec[e] = (ent_r[e].state != ST_FREE) && (ent_nxt[e].state == ST_FREE);
      cfl_freed[e] = ent_r[e].cfl && (ent_nxt[e].state == ST_FREE);
      o_timed[e]   = (ent_r[e].kind != KIND_SWEEP) && (far_due[e] || ent_r[e].late);
    end
  end

  // Frees, timer starts, the take-down and the wake-up leave from registers, because they
  // depend on link input. Port B hears of a free in the cycle after the entry reads free.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wake_r      <= 1'b0;
      cfl_freed_r <= '0;
      restart_r   <= '0;
      lost_r      <= 1'b0;
    end else begin
      wake_r      <= freed_vec != '0;
      cfl_freed_r <= cfl_freed;
      restart_r   <= restart | send_restart_vec;
      lost_r      <= lost || (exhausted != '0);
    end
  end

  assign o_wake = wake_r;
  assign o_freed = cfl_freed_r;
  assign o_timer_start = restart_r;
  assign o_lost = lost_r;
  assign o_idle = (free_vec == '1) && !new_valid_r && !o_cfl_req_valid && !op_valid_r
                  && !o_tx_snp_valid && home_idle;

  // timeout and exhausted generation records
  assign exp_err_valid = exp_resend || exp_final || (exp_valid && far_due[i_expire_idx]);
  assign exp_err = '{
          cause: ERR_TIMEOUT,
          cls: CLS_SNP,
          opcode: ent_r[i_expire_idx].unique_snoop ? LOP_SNP_UNIQUE : LOP_SNP_SHARED,
          tag: ltag_t'(i_expire_idx),
          gen: gen_r[i_expire_idx],
          flit_num: '0
      };

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      exhausted[e] = freed_vec[e] && (stale_nxt[e] == '1);
    end
  end

  // assertions
  property p_fsnp_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_fsnp_valid && !o_fsnp_ready |=> i_fsnp_valid && $stable(
        i_fsnp
    );
  endproperty

  property p_cfl_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_cfl_req_valid && !i_cfl_req_ready |=> o_cfl_req_valid && $stable(
        o_cfl_req
    );
  endproperty

  property p_new_room;
    @(posedge i_clk) disable iff (!i_rst_n) i_new_valid |-> low_any;
  endproperty

  property p_two_allocations;
    @(posedge i_clk) disable iff (!i_rst_n) fsnp_fire && new_valid_r |-> (new_idx_r != high_idx);
  endproperty

  property p_fsnp_room;
    @(posedge i_clk) disable iff (!i_rst_n)
      fsnp_fire |-> high_any && (32'(free_count) >= SNOOP_FREE_MIN);
  endproperty

  property p_reserve;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_new_valid && (i_new.kind == NEW_BEFORE_READ) |-> o_spare;
  endproperty

  property p_gen_left;
    @(posedge i_clk) disable iff (!i_rst_n)
      (fsnp_fire |-> fsnp_gen_ok) and (new_valid_r |-> new_gen_ok);
  endproperty

  property p_joiner_waits;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_res_valid && i_res.join_found |-> (ent_r[i_res.join_idx].kind == KIND_BACK_INVAL)
                                          || (ent_r[i_res.join_idx].kind == KIND_SWEEP)
                                          || (ent_r[i_res.join_idx].kind == KIND_BEFORE_READ);
  endproperty

  // Every allocation is freed exactly once. The shadow bit is set at allocation and cleared
  // at the free, and only an allocated entry can free.
  logic [DEPTH-1:0] alloc_vec;
  logic [DEPTH-1:0] allocated_r;

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      alloc_vec[e] = (fsnp_fire && (32'(high_idx) == e)) || (new_valid_r && (32'(new_idx_r) == e));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) allocated_r <= '0;
    else allocated_r <= (allocated_r & ~freed_vec) | alloc_vec;
  end

  for (genvar e = 0; e < DEPTH; e++) begin : g_once
    a_alloc_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc_vec[e] |-> !allocated_r[e] && (ent_r[e].state == ST_FREE)
                       && (ent_nxt[e].state != ST_FREE));
    a_free_allocated :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      freed_vec[e] |-> allocated_r[e] && !alloc_vec[e]);
    a_shadow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      allocated_r[e] == (ent_r[e].state != ST_FREE));
    a_lookup_freed_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) cfl_freed[e] |-> freed_vec[e]);
  end

  // A join names an entry allocated for the joining snoop's line. The conflict unit finds
  // its join at stage 2, a cycle before the result arrives. An entry that frees in that cycle
  // is skipped when the result is applied, so a join taken here must name an entry that was
  // already allocated then and had handed over its own lookup.
  logic       [DEPTH-1:0] live_last_r;
  logic       [DEPTH-1:0] handed_r;
  snoop_idx_t             cfl_join_idx;
  logic                   cfl_join;
  logic                   res_join;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_last_r <= '0;
      handed_r    <= '0;
    end else begin
      live_last_r <= ~free_vec;
      handed_r    <= handed_r & ~alloc_vec;
      if (o_cfl_req_valid && i_cfl_req_ready) handed_r[o_cfl_req.entry] <= 1'b1;
    end
  end

  assign cfl_join_idx = i_cfl_res.join_entry;
  assign cfl_join = i_cfl_res_valid && (i_cfl_res.outcome == CRES_JOIN)
      && (ent_r[i_cfl_res.entry].state == ST_CFL_WAIT) && (ent_r[i_cfl_res.entry].kind == KIND_HOME)
      && ((ent_r[cfl_join_idx].kind == KIND_BACK_INVAL)
          || (ent_r[cfl_join_idx].kind == KIND_BEFORE_READ))
      && (ent_r[cfl_join_idx].state != ST_FREE) && (ent_r[cfl_join_idx].state != ST_HOLD);
  assign res_join = i_res_valid && i_res.join_found && joinable[i_res.join_idx]
      && (ent_r[i_res.entry].state == ST_FLT_WAIT);

  property p_cfl_join_same_line;
    @(posedge i_clk) disable iff (!i_rst_n)
      cfl_join |-> live_last_r[cfl_join_idx] && handed_r[cfl_join_idx]
                   && (line_r[cfl_join_idx] == line_r[i_cfl_res.entry]);
  endproperty

  property p_res_join_same_line;
    @(posedge i_clk) disable iff (!i_rst_n)
      res_join |-> (ent_r[i_res.join_idx].state != ST_FREE)
                   && (line_r[i_res.join_idx] == line_r[i_res.entry]);
  endproperty

  // a snoop that has just joined is the joiner of an entry that stays allocated
  logic [DEPTH-1:0] joined_new;
  logic [DEPTH-1:0] joined_kept;

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      joined_new[e]  = (ent_nxt[e].state == ST_JOINED) && (ent_r[e].state != ST_JOINED);
      joined_kept[e] = 1'b0;
      for (int j = 0; j < DEPTH; j++) begin
        if (ent_nxt[j].has_joiner && (32'(ent_nxt[j].joiner) == e) && (ent_nxt[j].state != ST_FREE))
          joined_kept[e] = 1'b1;
      end
    end
  end

  property p_joined_kept;
    @(posedge i_clk) disable iff (!i_rst_n) (joined_new & ~joined_kept) == '0;
  endproperty

  assume_fsnp_stable :
  assume property (p_fsnp_stable);
  a_cfl_stable :
  assert property (p_cfl_stable);
  a_new_room :
  assert property (p_new_room);
  a_two_allocations :
  assert property (p_two_allocations);
  a_fsnp_room :
  assert property (p_fsnp_room);
  a_reserve :
  assert property (p_reserve);
  a_gen_left :
  assert property (p_gen_left);
  a_joiner_waits :
  assert property (p_joiner_waits);
  a_cfl_join_same_line :
  assert property (p_cfl_join_same_line);
  a_res_join_same_line :
  assert property (p_res_join_same_line);
  a_joined_kept :
  assert property (p_joined_kept);

endmodule
