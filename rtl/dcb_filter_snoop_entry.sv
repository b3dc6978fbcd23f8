module dcb_filter_snoop_entry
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
    input gen_t         [DEPTH-1:0]              i_gen,
    input logic         [DEPTH-1:0][NUM_GEN-1:0] i_stale,
    input logic         [DEPTH-1:0][NUM_GEN-1:0] i_cancel,
    input logic         [DEPTH-1:0]              i_free,

    // allocations
    input logic       i_fsnp_fire,
    input snoop_idx_t i_fsnp_idx,
    // the update reads only some fields of these records
    /* verilator lint_off UNUSEDSIGNAL */
    input fab_snp_t   i_fsnp,
    /* verilator lint_on UNUSEDSIGNAL */
    input gen_t       i_fsnp_gen,
    input logic       i_new_valid,
    input snoop_idx_t i_new_idx,
    /* verilator lint_off UNUSEDSIGNAL */
    input snoop_new_t i_new,
    /* verilator lint_on UNUSEDSIGNAL */
    input gen_t       i_new_gen,

    // outputs taken
    input logic       i_cfl_take,
    input snoop_idx_t i_cfl_idx,
    input logic       i_op_take,
    input snoop_idx_t i_op_idx,
    input logic       i_op_update,
    input logic       i_send,
    input snoop_idx_t i_send_idx,
    input logic       i_cancel_sent,
    input snoop_idx_t i_cancel_idx,
    input gen_t       i_cancel_gen,
    input logic       i_wb_take,
    input snoop_idx_t i_wb_idx,
    input logic       i_rsp_take,
    input snoop_idx_t i_rsp_idx,
    input logic       i_go_take,
    input snoop_idx_t i_go_idx,
    input logic       i_dat_take,
    input snoop_idx_t i_dat_idx,

    // filter results and line matches
    input logic                   i_res_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input snoop_res_t             i_res,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [DEPTH-1:0] i_writing,
    input logic       [DEPTH-1:0] i_joinable,
    input logic       [DEPTH-1:0] i_judging,
    input logic       [DEPTH-1:0] i_line_match,
    input logic       [DEPTH-1:0] i_inval_waiting,

    // far answers
    input logic       i_lrsp_take,
    input logic       i_lrsp_ack,
    input logic       i_lrsp_late,
    input snoop_idx_t i_lrsp_idx,
    input logic       i_lrsp_shared,
    /* verilator lint_off UNUSEDSIGNAL */
    input rx_msg_t    i_lrsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       i_ldat_take,
    input logic       i_ldat_late,
    input logic       i_ldat_direct,
    input snoop_idx_t i_ldat_idx,
    input logic       i_ldat_shared,
    input poison_t    i_ldat_poison,
    input logic       i_lrsp_done,
    input logic       i_ldat_done,

    // conflict and home results
    input logic       i_cfl_res_valid,
    input cfl_res_t   i_cfl_res,
    input logic       i_hrsp_take,
    input snoop_idx_t i_hrsp_idx,
    input logic       i_hrsp_dbid,

    // expiry, drain and link down
    input snoop_idx_t i_expire_idx,
    input logic       i_exp_valid,
    input logic       i_exp_sent,
    input logic       i_exp_resend,
    input logic       i_exp_final,
    input gen_t       i_exp_gen,
    input logic       i_drain,
    input logic       i_stale_clear,

    // next state
    output snoop_entry_t [DEPTH-1:0]              o_ent,
    output gen_t         [DEPTH-1:0]              o_gen,
    output logic         [DEPTH-1:0][NUM_GEN-1:0] o_stale,
    output logic         [DEPTH-1:0][NUM_GEN-1:0] o_cancel,
    output logic         [DEPTH-1:0]              o_restart,
    output logic                                  o_lost,
    output logic                                  o_res_pin,
    output logic                                  o_exp_answered
);

  // entries named by events, read from the registered table, of which only some fields are used
  /* verilator lint_off UNUSEDSIGNAL */
  snoop_entry_t rsp_ent;
  snoop_entry_t dat_ent;
  snoop_entry_t res_ent;
  snoop_entry_t join_ent;
  snoop_entry_t cfl_ent;
  snoop_entry_t cfl_join_ent;
  snoop_entry_t lrsp_ent;
  snoop_entry_t ldat_ent;
  snoop_entry_t exp_ent;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rsp_ent      = i_ent[i_rsp_idx];
  assign dat_ent      = i_ent[i_dat_idx];
  assign res_ent      = i_ent[i_res.entry];
  assign join_ent     = i_ent[i_res.join_idx];
  assign cfl_ent      = i_ent[i_cfl_res.entry];
  assign cfl_join_ent = i_ent[i_cfl_res.join_entry];
  assign lrsp_ent     = i_ent[i_lrsp_idx];
  assign ldat_ent     = i_ent[i_ldat_idx];
  assign exp_ent      = i_ent[i_expire_idx];

  // a joined snoop that has been answered releases the entry it joined
  logic rsp_release;
  logic dat_release;

  assign rsp_release = i_rsp_take && (rsp_ent.src != i_rsp_idx);
  assign dat_release = i_dat_take && (dat_ent.src != i_dat_idx);

  // filter result
  // The result was decided a cycle earlier. A join still needs its entry joinable, and a
  // snoop sent on its own still needs the back-invalidation waiting on its lookup.
  logic       res_flt;
  logic       res_join_before_read;
  logic       res_passes;
  logic       res_join;
  logic       res_inval_still;
  logic       res_inval;
  join_mode_e res_join_mode;

  assign res_flt = i_res_valid && (res_ent.state == ST_FLT_WAIT);
  assign res_join_before_read = join_ent.kind == KIND_BEFORE_READ;
  assign res_passes = !(i_res.hit && i_res.drain)
      && !(i_res.hit && !(i_res.join_found && res_join_before_read));
  assign res_join = res_flt && res_passes && i_res.join_found && i_joinable[i_res.join_idx];
  assign res_inval_still = (i_line_match & i_inval_waiting) != '0;
  assign res_inval = res_flt && res_passes && !i_res.join_found && i_res.inval_held_e
      && res_inval_still;
  assign o_res_pin = res_flt && i_res.hit && !i_res.drain
      && !(i_res.join_found && res_join_before_read);

  always_comb begin
    res_join_mode = JOIN_NONE;
    if (res_join) begin
      if (i_writing[i_res.join_idx]) res_join_mode = JOIN_WITH_DATA;
      else if (join_ent.late) res_join_mode = JOIN_WITHOUT_DATA;
      else res_join_mode = JOIN_WAIT;
    end
  end

  // conflict result
  // A join is judged on the registered state of the entry joined and the outputs it hands
  // over in this cycle. A join found by the filter result of the same cycle goes first.
  logic       cfl_join_try;
  logic       cfl_join_before_read;
  logic       cfl_join_go_now;
  logic       cfl_join_dat_now;
  join_mode_e cfl_join_mode;

  assign cfl_join_before_read = cfl_join_ent.kind == KIND_BEFORE_READ;
  assign cfl_join_go_now = i_go_take && (i_go_idx == i_cfl_res.join_entry);
  assign cfl_join_dat_now = i_dat_take && (i_dat_idx == i_cfl_res.join_entry);
  assign cfl_join_try = i_cfl_res_valid && (cfl_ent.state == ST_CFL_WAIT)
      && (cfl_ent.kind == KIND_HOME) && (i_cfl_res.outcome == CRES_JOIN)
      && (cfl_join_ent.state != ST_FREE)
      && ((cfl_join_ent.kind == KIND_BACK_INVAL) || cfl_join_before_read)
      && !cfl_join_ent.has_joiner && !(res_join && (i_res.join_idx == i_cfl_res.join_entry));

  always_comb begin
    cfl_join_mode = JOIN_NONE;
    if (cfl_join_try) begin
      case (cfl_join_ent.state)
        ST_CFL_Q, ST_CFL_WAIT, ST_SEND: cfl_join_mode = JOIN_WAIT;
        // an entry waiting only for its resent snoop has finished its write
        ST_SENT: cfl_join_mode = cfl_join_ent.late ? JOIN_WITHOUT_DATA : JOIN_WAIT;
        ST_WB_REQ, ST_WB_WAIT: cfl_join_mode = JOIN_WITH_DATA;
        // the WriteData leaving in this cycle ends the write
        ST_WD_DUE: begin
          if (!cfl_join_dat_now) cfl_join_mode = JOIN_WITH_DATA;
          else if (cfl_join_before_read) cfl_join_mode = JOIN_WITHOUT_DATA;
        end
        ST_GO_DUE: begin
          if (cfl_join_before_read && !cfl_join_go_now) cfl_join_mode = JOIN_WITHOUT_DATA;
        end
        default: ;
      endcase
    end
  end

  // far snoop responses
  // The far bridge can hold the first snoop's SnpRespData behind the resent snoop's dataless
  // answer. That answer is kept until the first SnpCancel is acknowledged, the data arrives or
  // the first snoop's late dataless answer shows that no data is coming. An acknowledgement
  // without either leaves the line unknown, so it is answered poisoned, also when it comes
  // before the resent snoop's dataless answer. After a late dataless answer of the first snoop
  // the resent snoop's answer stands at once, whichever of the two arrives first.
  logic lrsp_wait;
  logic kept_release;
  logic lrsp_lost;
  logic kept_lost;
  logic lrsp_go;
  logic lrsp_result_shared;

  assign lrsp_wait = i_lrsp_take && lrsp_ent.expired && lrsp_ent.held_e && !lrsp_ent.late
      && !lrsp_ent.first_answered && (lrsp_ent.first_gen != i_gen[i_lrsp_idx])
      && i_stale[i_lrsp_idx][lrsp_ent.first_gen];
  assign kept_release = (i_lrsp_ack || i_lrsp_late) && lrsp_ent.answered
      && (i_lrsp.hdr.gen == lrsp_ent.first_gen);
  assign lrsp_lost = i_lrsp_take && lrsp_ent.first_lost;
  assign kept_lost = kept_release && i_lrsp_ack && !lrsp_ent.first_answered;
  assign lrsp_go = (i_lrsp_take && !lrsp_wait) || kept_release;
  assign lrsp_result_shared = kept_release ? lrsp_ent.res_shared : i_lrsp_shared;

  // late data of the first snoop whose resent snoop has left and is not yet answered
  logic ldat_wait;

  assign ldat_wait = i_ldat_late && (ldat_ent.state == ST_SENT) && !ldat_ent.answered;

  // An expiry that meets a far answer ending the wait of the entry or of its joiner is
  // dropped, because that answer was decoded a cycle earlier. A kept answer or late data that
  // leaves the entry waiting does not stop its timer, and the expiry goes ahead.
  logic lrsp_end;
  logic ldat_end;

  assign lrsp_end = lrsp_go || i_lrsp_done;
  assign ldat_end = (i_ldat_take && !ldat_wait) || i_ldat_done;
  assign o_exp_answered = (lrsp_end && (i_lrsp_idx == i_expire_idx))
      || (ldat_end && (i_ldat_idx == i_expire_idx))
      || (lrsp_go && (lrsp_ent.kind != KIND_HOME) && lrsp_ent.has_joiner
          && (lrsp_ent.joiner == i_expire_idx))
      || (i_ldat_take && (ldat_ent.kind != KIND_HOME) && ldat_ent.has_joiner
          && (ldat_ent.joiner == i_expire_idx));

  // joins made in this cycle, for the answers passed on below
  logic [DEPTH-1:0] join_now;

  always_comb begin
    join_now = '0;
    if (res_join) join_now[i_res.join_idx] = 1'b1;
    if (cfl_join_mode != JOIN_NONE) join_now[i_cfl_res.join_entry] = 1'b1;
  end

  // An entry whose own result or loss ends it answers its joiner in the same cycle, whether
  // the joiner is registered or joins now. Each joiner compares its index with the one named.
  logic       lrsp_pass;
  snoop_idx_t lrsp_pass_idx;
  logic       ldat_pass;
  snoop_idx_t ldat_pass_idx;
  logic       exp_pass;
  snoop_idx_t exp_pass_idx;

  function automatic snoop_idx_t joiner_of(input logic has_joiner, input snoop_idx_t joiner,
                                           input logic res_joins, input snoop_idx_t res_entry,
                                           input snoop_idx_t cfl_entry);
    if (has_joiner) return joiner;
    if (res_joins) return res_entry;
    return cfl_entry;
  endfunction

  assign lrsp_pass = lrsp_go && (lrsp_ent.kind != KIND_HOME)
      && (lrsp_ent.has_joiner || join_now[i_lrsp_idx]);
  assign lrsp_pass_idx = joiner_of(
      lrsp_ent.has_joiner,
      lrsp_ent.joiner,
      res_join && (i_res.join_idx == i_lrsp_idx),
      i_res.entry,
      i_cfl_res.entry
  );
  assign ldat_pass = i_ldat_take && (ldat_ent.kind != KIND_HOME)
      && (ldat_ent.has_joiner || join_now[i_ldat_idx]);
  assign ldat_pass_idx = joiner_of(
      ldat_ent.has_joiner,
      ldat_ent.joiner,
      res_join && (i_res.join_idx == i_ldat_idx),
      i_res.entry,
      i_cfl_res.entry
  );
  assign exp_pass = i_exp_final && (exp_ent.kind != KIND_HOME) && !exp_ent.late
      && !(ldat_wait && (i_ldat_idx == i_expire_idx))
      && (exp_ent.has_joiner || join_now[i_expire_idx]);
  assign exp_pass_idx = joiner_of(
      exp_ent.has_joiner,
      exp_ent.joiner,
      res_join && (i_res.join_idx == i_expire_idx),
      i_res.entry,
      i_cfl_res.entry
  );

  // drain: entries sent or due to be sent answer for the line here, unless a far answer
  // moves them on in this cycle or is judged for them in this cycle
  logic [DEPTH-1:0] drain_lost;
  logic [DEPTH-1:0] drain_to_joiner;
  logic [DEPTH-1:0] drain_pass;
  logic [DEPTH-1:0] drain_pass_held_e;

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      drain_lost[e] = i_drain && ((i_ent[e].state == ST_SEND) || (i_ent[e].state == ST_SENT))
          && !i_judging[e] && !(lrsp_go && (32'(i_lrsp_idx) == e)) && !(i_ldat_take && (32'(i_ldat_idx) == e))
          && !(((i_lrsp_done && (32'(i_lrsp_idx) == e)) || (i_ldat_done && (32'(i_ldat_idx) == e)))
               && (i_ent[e].state == ST_SENT));
      drain_to_joiner[e] = drain_lost[e] && (i_ent[e].kind != KIND_HOME) && !i_ent[e].late;
    end
  end

  always_comb begin
    drain_pass        = '0;
    drain_pass_held_e = '0;
    for (int e = 0; e < DEPTH; e++) begin
      for (int t = 0; t < DEPTH; t++) begin
        if (drain_to_joiner[t] && i_ent[t].has_joiner && (32'(i_ent[t].joiner) == e)) begin
          drain_pass[e]        = 1'b1;
          drain_pass_held_e[e] = i_ent[t].held_e;
        end
      end
    end
    if (res_join && drain_to_joiner[i_res.join_idx]) begin
      drain_pass[i_res.entry]        = 1'b1;
      drain_pass_held_e[i_res.entry] = join_ent.held_e;
    end
    if ((cfl_join_mode != JOIN_NONE) && drain_to_joiner[i_cfl_res.join_entry]) begin
      drain_pass[i_cfl_res.entry]        = 1'b1;
      drain_pass_held_e[i_cfl_res.entry] = cfl_join_ent.held_e;
    end
  end

  // per-entry next state
  for (genvar e = 0; e < DEPTH; e++) begin : g_entry
    dcb_filter_snoop_entry_next #(
        .DEPTH(DEPTH),
        .INDEX(e)
    ) u_next (
        .i_clk                 (i_clk),
        .i_rst_n               (i_rst_n),
        .i_ent                 (i_ent[e]),
        .i_gen                 (i_gen[e]),
        .i_stale               (i_stale[e]),
        .i_cancel              (i_cancel[e]),
        .i_free                (i_free),
        .i_fsnp_fire           (i_fsnp_fire),
        .i_fsnp_idx            (i_fsnp_idx),
        .i_fsnp_unique         (i_fsnp.opcode == FSNP_UNIQUE),
        .i_fsnp_gen            (i_fsnp_gen),
        .i_new_valid           (i_new_valid),
        .i_new_idx             (i_new_idx),
        .i_new                 (i_new),
        .i_new_gen             (i_new_gen),
        .i_cfl_take            (i_cfl_take),
        .i_cfl_idx             (i_cfl_idx),
        .i_op_take             (i_op_take),
        .i_op_idx              (i_op_idx),
        .i_op_update           (i_op_update),
        .i_send                (i_send),
        .i_send_idx            (i_send_idx),
        .i_cancel_sent         (i_cancel_sent),
        .i_cancel_idx          (i_cancel_idx),
        .i_cancel_gen          (i_cancel_gen),
        .i_wb_take             (i_wb_take),
        .i_wb_idx              (i_wb_idx),
        .i_rsp_take            (i_rsp_take),
        .i_rsp_idx             (i_rsp_idx),
        .i_go_take             (i_go_take),
        .i_go_idx              (i_go_idx),
        .i_dat_take            (i_dat_take),
        .i_dat_idx             (i_dat_idx),
        .i_rsp_release         (rsp_release),
        .i_rsp_release_idx     (rsp_ent.src),
        .i_dat_release         (dat_release),
        .i_dat_release_idx     (dat_ent.src),
        .i_res_valid           (i_res_valid),
        .i_res                 (i_res),
        .i_res_join_before_read(res_join_before_read),
        .i_res_join_mode       (res_join_mode),
        .i_res_join_zero       (join_ent.zero),
        .i_res_join_poison     (join_ent.res_poison),
        .i_res_inval           (res_inval),
        .i_res_inval_still     (res_inval_still),
        .i_line_match          (i_line_match[e]),
        .i_inval_waiting       (i_inval_waiting[e]),
        .i_cfl_res_valid       (i_cfl_res_valid),
        .i_cfl_res             (i_cfl_res),
        .i_cfl_join_mode       (cfl_join_mode),
        .i_cfl_join_zero       (cfl_join_ent.zero),
        .i_cfl_join_poison     (cfl_join_ent.res_poison),
        .i_lrsp_go             (lrsp_go),
        .i_lrsp_poison         (kept_lost || lrsp_lost),
        .i_lrsp_wait           (lrsp_wait),
        .i_lrsp_ack            (i_lrsp_ack),
        .i_lrsp_late           (i_lrsp_late),
        .i_lrsp_done           (i_lrsp_done),
        .i_lrsp_idx            (i_lrsp_idx),
        .i_lrsp_gen            (i_lrsp.hdr.gen),
        .i_lrsp_shared         (i_lrsp_shared),
        .i_lrsp_result_shared  (lrsp_result_shared),
        .i_ldat_take           (i_ldat_take),
        .i_ldat_late           (i_ldat_late),
        .i_ldat_direct         (i_ldat_direct),
        .i_ldat_done           (i_ldat_done),
        .i_ldat_idx            (i_ldat_idx),
        .i_ldat_shared         (i_ldat_shared),
        .i_ldat_poison         (i_ldat_poison),
        .i_lrsp_pass           (lrsp_pass),
        .i_lrsp_pass_idx       (lrsp_pass_idx),
        .i_lrsp_pass_back_inval(lrsp_ent.kind == KIND_BACK_INVAL),
        .i_ldat_pass           (ldat_pass),
        .i_ldat_pass_idx       (ldat_pass_idx),
        .i_exp_pass            (exp_pass),
        .i_exp_pass_idx        (exp_pass_idx),
        .i_exp_pass_held_e     (exp_ent.held_e),
        .i_drain_pass          (drain_pass[e]),
        .i_drain_pass_held_e   (drain_pass_held_e[e]),
        .i_hrsp_take           (i_hrsp_take),
        .i_hrsp_idx            (i_hrsp_idx),
        .i_hrsp_dbid           (i_hrsp_dbid),
        .i_expire_idx          (i_expire_idx),
        .i_exp_valid           (i_exp_valid),
        .i_exp_sent            (i_exp_sent),
        .i_exp_resend          (i_exp_resend),
        .i_exp_final           (i_exp_final),
        .i_exp_gen             (i_exp_gen),
        .i_drain_lost          (drain_lost[e]),
        .i_stale_clear         (i_stale_clear),
        .o_ent                 (o_ent[e]),
        .o_gen                 (o_gen[e]),
        .o_stale               (o_stale[e]),
        .o_cancel              (o_cancel[e]),
        .o_restart             (o_restart[e])
    );
  end

  assign o_lost = i_exp_final;

  // assertions
  property p_one_join_target;
    @(posedge i_clk) disable iff (!i_rst_n)
      res_join && (cfl_join_mode != JOIN_NONE) |-> i_res.join_idx != i_cfl_res.join_entry;
  endproperty

  property p_passes_apart;
    @(posedge i_clk) disable iff (!i_rst_n)
      lrsp_pass && ldat_pass |-> (lrsp_pass_idx != ldat_pass_idx) && (i_lrsp_idx != i_ldat_idx);
  endproperty

  a_one_join_target :
  assert property (p_one_join_target);
  a_passes_apart :
  assert property (p_passes_apart);

endmodule
