module dcb_filter_snoop_entry
  import dcb_pkg::*;
  import dcb_filter_pkg::*;
  import dcb_filter_snoop_pkg::*;
#(
    parameter int unsigned DEPTH = SNOOP_TRACKER_DEPTH
) (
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
    input logic       [DEPTH-1:0] i_line_match,
    input logic       [DEPTH-1:0] i_inval_waiting,

    // far answers
    input logic       i_lrsp_take,
    input logic       i_lrsp_ack,
    input snoop_idx_t i_lrsp_idx,
    input logic       i_lrsp_shared,
    /* verilator lint_off UNUSEDSIGNAL */
    input rx_msg_t    i_lrsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       i_ldat_take,
    input logic       i_ldat_late,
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
    output logic                                  o_lost
);

  always_comb begin
    snoop_idx_t               j;
    snoop_entry_t             lost_ent;
    snoop_entry_t [DEPTH-1:0] drain_ent;
    logic         [DEPTH-1:0] drain_to_joiner;
    logic                     drain_joined;
    logic                     drain_held_e;
    logic                     rsp_wait;
    logic                     rsp_release;
    logic                     rsp_shared;
    j               = '0;
    lost_ent        = i_ent[0];
    drain_ent       = i_ent;
    drain_to_joiner = '0;
    drain_joined    = 1'b0;
    drain_held_e    = 1'b0;
    o_ent     = i_ent;
    o_gen     = i_gen;
    o_stale   = i_stale;
    o_cancel  = i_cancel;
    o_restart = '0;
    o_lost    = 1'b0;

    // new local-home snoop
    if (i_fsnp_fire) begin
      o_ent[i_fsnp_idx] = '{
          state: ST_CFL_Q,
          kind: KIND_HOME,
          unique_snoop: i_fsnp.opcode == FSNP_UNIQUE,
          src: i_fsnp_idx,
          default: '0
      };
      o_gen[i_fsnp_idx] = i_fsnp_gen;
      o_restart[i_fsnp_idx] = 1'b1;
    end

    // new entry from the pipeline or the sweep
    if (i_new_valid) begin
      o_ent[i_new_idx] = '{
          state: (i_new.kind == NEW_SWEEP) ? ST_WB_REQ : ST_CFL_Q,
          kind:
          (
          i_new.kind == NEW_SWEEP
          ) ?
          KIND_SWEEP
          : (
          (i_new.kind == NEW_BEFORE_READ) ? KIND_BEFORE_READ : KIND_BACK_INVAL
          ),
          unique_snoop: i_new.unique_snoop,
          held_e: i_new.held_e,
          zero: i_new.kind == NEW_SWEEP,
          src: i_new_idx,
          default: '0
      };
      o_gen[i_new_idx] = i_new_gen;
      o_restart[i_new_idx] = i_new.kind != NEW_SWEEP;
    end

    // outputs taken
    if (i_cfl_take) begin
      o_ent[i_cfl_idx].state = ST_CFL_WAIT;
      o_ent[i_cfl_idx].cfl   = 1'b1;
    end
    if (i_op_take) o_ent[i_op_idx].state = i_op_update ? ST_UPD_WAIT : ST_FLT_WAIT;
    if (i_send) o_ent[i_send_idx].state = ST_SENT;
    if (i_cancel_sent) o_cancel[i_cancel_idx][i_cancel_gen] = 1'b0;
    if (i_wb_take) o_ent[i_wb_idx].state = ST_WB_WAIT;
    if (i_rsp_take) begin
      o_ent[i_rsp_idx].state = ST_FREE;
      if (i_ent[i_rsp_idx].src != i_rsp_idx) o_ent[i_ent[i_rsp_idx].src].hold = 1'b0;
    end
    if (i_go_take) o_ent[i_go_idx].state = ST_FREE;
    if (i_dat_take) begin
      if (i_ent[i_dat_idx].kind == KIND_BEFORE_READ) o_ent[i_dat_idx].state = ST_GO_DUE;
      else o_ent[i_dat_idx].state = ST_FREE;
      // a joined snoop that has been answered releases the entry it joined
      if (i_ent[i_dat_idx].src != i_dat_idx) o_ent[i_ent[i_dat_idx].src].hold = 1'b0;
    end

    // pipeline results
    if (i_res_valid) begin
      if (i_ent[i_res.entry].state == ST_FLT_WAIT) begin
        o_ent[i_res.entry].held_e = i_res.held_e;
        if (i_res.hit && i_drain) begin
          o_ent[i_res.entry].res_shared = 1'b0;
          o_ent[i_res.entry].res_data   = i_res.held_e;
          o_ent[i_res.entry].zero       = i_res.held_e;
          o_ent[i_res.entry].state      = i_res.held_e ? ST_DAT_DUE : ST_RSP_DUE;
        end else if (i_res.hit
                     && !(i_res.join_found && (i_ent[i_res.join_idx].kind == KIND_BEFORE_READ))) begin
          o_ent[i_res.entry].pin   = 1'b1;
          o_ent[i_res.entry].state = ST_SEND;
        end else if (i_res.join_found && !i_ent[i_res.join_idx].has_joiner) begin
          o_ent[i_res.join_idx].has_joiner = 1'b1;
          o_ent[i_res.join_idx].joiner     = i_res.entry;
          if (i_writing[i_res.join_idx]) begin
            o_ent[i_res.entry].state      = ST_DAT_DUE;
            o_ent[i_res.entry].src        = i_res.join_idx;
            o_ent[i_res.entry].res_data   = 1'b1;
            o_ent[i_res.entry].res_shared = 1'b0;
            o_ent[i_res.entry].zero       = i_ent[i_res.join_idx].zero;
            o_ent[i_res.entry].res_poison = i_ent[i_res.join_idx].res_poison;
            o_ent[i_res.join_idx].hold    = 1'b1;
          end else begin
            o_ent[i_res.entry].state = ST_JOINED;
          end
        end else if (i_res.inval_held_e) begin
          o_ent[i_res.entry].state = ST_SEND;
          // the waiting back-invalidation sends its own snoop only after this one has ended
          for (int e = 0; e < DEPTH; e++) begin
            if (i_line_match[e] && i_inval_waiting[e]) begin
              o_ent[e].behind = 1'b1;
              o_ent[e].ahead  = i_res.entry;
            end
          end
        end else if (i_res.retry) begin
          o_ent[i_res.entry].state = ST_FLT_Q;
        end else begin
          o_ent[i_res.entry].res_shared = 1'b0;
          o_ent[i_res.entry].res_data   = 1'b0;
          o_ent[i_res.entry].state      = ST_RSP_DUE;
        end
      end else if (i_ent[i_res.entry].state == ST_UPD_WAIT) begin
        o_ent[i_res.entry].state = i_ent[i_res.entry].res_data ? ST_DAT_DUE : ST_RSP_DUE;
      end
    end

    // dataless answer kept for late data
    // The far bridge can hold the first snoop's SnpRespData behind the resent snoop's dataless
    // answer. That answer is kept until the first SnpCancel is acknowledged or the data arrives.
    rsp_wait    = i_lrsp_take && i_ent[i_lrsp_idx].expired && i_ent[i_lrsp_idx].held_e
                  && !i_ent[i_lrsp_idx].late && (i_ent[i_lrsp_idx].first_gen != i_gen[i_lrsp_idx])
                  && i_stale[i_lrsp_idx][i_ent[i_lrsp_idx].first_gen];
    rsp_release = i_lrsp_ack && i_ent[i_lrsp_idx].answered
                  && (i_lrsp.hdr.gen == i_ent[i_lrsp_idx].first_gen);
    rsp_shared = rsp_release ? i_ent[i_lrsp_idx].res_shared : i_lrsp_shared;
    if (rsp_wait) begin
      o_ent[i_lrsp_idx].answered   = 1'b1;
      o_ent[i_lrsp_idx].res_shared = i_lrsp_shared;
    end

    // far snoop response without data
    // Link results are applied ahead of conflict results and read the joiner from the next
    // state, so a snoop that joins in the cycle its entry's result arrives is still answered.
    if ((i_lrsp_take && !rsp_wait) || rsp_release) begin
      j = o_ent[i_lrsp_idx].joiner;
      o_ent[i_lrsp_idx].answered = 1'b0;
      case (i_ent[i_lrsp_idx].kind)
        KIND_HOME: begin
          o_ent[i_lrsp_idx].res_shared = rsp_shared;
          o_ent[i_lrsp_idx].res_data   = 1'b0;
          o_ent[i_lrsp_idx].state      = i_ent[i_lrsp_idx].keep ? ST_RSP_DUE : ST_UPD_Q;
        end
        KIND_BACK_INVAL: begin
          if (o_ent[i_lrsp_idx].has_joiner) begin
            o_ent[j].res_shared = 1'b0;
            o_ent[j].res_data   = 1'b0;
            o_ent[j].src        = j;
            o_ent[j].state      = ST_RSP_DUE;
          end
          o_ent[i_lrsp_idx].state = ST_FREE;
        end
        default: begin
          if (o_ent[i_lrsp_idx].has_joiner) begin
            o_ent[j].res_shared    = 1'b0;
            o_ent[j].res_data      = 1'b0;
            o_ent[j].src           = i_lrsp_idx;
            o_ent[j].state         = ST_RSP_DUE;
            o_ent[i_lrsp_idx].hold = 1'b1;
          end
          o_ent[i_lrsp_idx].state = ST_GO_DUE;
        end
      endcase
    end
    if (i_lrsp_ack) o_stale[i_lrsp_idx][i_lrsp.hdr.gen] = 1'b0;

    // far snoop data
    if (i_ldat_take) begin
      j = o_ent[i_ldat_idx].joiner;
      o_ent[i_ldat_idx].res_shared = i_ldat_shared;
      o_ent[i_ldat_idx].res_data = 1'b1;
      o_ent[i_ldat_idx].res_poison = i_ldat_poison;
      // Late data of the first snoop answers now, and the entry then waits for the resent one,
      // also when it leaves in this cycle. A resent snoop already answered is not waited for.
      if (i_ldat_late) begin
        o_ent[i_ldat_idx].late = ((i_ent[i_ldat_idx].state == ST_SENT)
                                  || (i_send && (i_send_idx == i_ldat_idx)))
                                 && !i_ent[i_ldat_idx].answered;
      end
      o_ent[i_ldat_idx].answered = 1'b0;
      if ((i_ent[i_ldat_idx].kind == KIND_HOME) || !o_ent[i_ldat_idx].has_joiner) begin
        if (i_ent[i_ldat_idx].kind == KIND_HOME) begin
          o_ent[i_ldat_idx].state = i_ent[i_ldat_idx].keep ? ST_DAT_DUE : ST_UPD_Q;
        end else begin
          o_ent[i_ldat_idx].state = ST_WB_REQ;
        end
      end else begin
        // the joined snoop takes the data and the write is skipped
        o_ent[j].res_shared = 1'b0;
        o_ent[j].res_data = 1'b1;
        o_ent[j].res_poison = i_ldat_poison;
        o_ent[j].zero = 1'b0;
        o_ent[j].src = i_ldat_idx;
        o_ent[j].state = ST_DAT_DUE;
        o_ent[i_ldat_idx].hold = 1'b1;
        o_ent[i_ldat_idx].state = (i_ent[i_ldat_idx].kind == KIND_BEFORE_READ) ? ST_GO_DUE : ST_FREE;
      end
    end

    // the resent snoop answered after the late data, which is not passed on
    if (i_lrsp_done) begin
      o_ent[i_lrsp_idx].late = 1'b0;
      if (i_ent[i_lrsp_idx].state == ST_SENT) o_ent[i_lrsp_idx].state = ST_FREE;
    end
    if (i_ldat_done) begin
      o_ent[i_ldat_idx].late = 1'b0;
      if (i_ent[i_ldat_idx].state == ST_SENT) o_ent[i_ldat_idx].state = ST_FREE;
    end

    // conflict results
    if (i_cfl_res_valid && (i_ent[i_cfl_res.entry].state == ST_CFL_WAIT)) begin
      if (i_ent[i_cfl_res.entry].kind != KIND_HOME) begin
        o_ent[i_cfl_res.entry].state = o_ent[i_cfl_res.entry].behind ? ST_BEHIND : ST_SEND;
      end else begin
        o_ent[i_cfl_res.entry].keep = i_cfl_res.keep_grant;
        o_ent[i_cfl_res.entry].state = ST_FLT_Q;
        j = i_cfl_res.join_entry;
        if ((i_cfl_res.outcome == CRES_JOIN) && (i_ent[j].state != ST_FREE) && !i_ent[j].late
            && ((i_ent[j].kind == KIND_BACK_INVAL) || (i_ent[j].kind == KIND_BEFORE_READ))
            && !o_ent[j].has_joiner) begin
          case (o_ent[j].state)
            ST_CFL_Q, ST_CFL_WAIT, ST_SEND, ST_SENT: begin
              o_ent[i_cfl_res.entry].state = ST_JOINED;
              o_ent[j].has_joiner          = 1'b1;
              o_ent[j].joiner              = i_cfl_res.entry;
            end
            // the write already holds the data, so the snoop is answered from it at once
            ST_WB_REQ, ST_WB_WAIT, ST_WD_DUE: begin
              o_ent[i_cfl_res.entry].state      = ST_DAT_DUE;
              o_ent[i_cfl_res.entry].src        = j;
              o_ent[i_cfl_res.entry].res_data   = 1'b1;
              o_ent[i_cfl_res.entry].res_shared = 1'b0;
              o_ent[i_cfl_res.entry].zero       = o_ent[j].zero;
              o_ent[i_cfl_res.entry].res_poison = o_ent[j].res_poison;
              o_ent[j].hold                     = 1'b1;
              o_ent[j].has_joiner               = 1'b1;
              o_ent[j].joiner                   = i_cfl_res.entry;
            end
            // a snoop before read that has finished without data or after its write
            ST_GO_DUE: begin
              if (i_ent[j].kind == KIND_BEFORE_READ) begin
                o_ent[i_cfl_res.entry].state      = ST_RSP_DUE;
                o_ent[i_cfl_res.entry].src        = j;
                o_ent[i_cfl_res.entry].res_data   = 1'b0;
                o_ent[i_cfl_res.entry].res_shared = 1'b0;
                o_ent[j].hold                     = 1'b1;
                o_ent[j].has_joiner               = 1'b1;
                o_ent[j].joiner                   = i_cfl_res.entry;
              end
            end
            default: ;
          endcase
        end
      end
    end

    // home answers
    if (i_hrsp_take) begin
      if (i_hrsp_dbid) o_ent[i_hrsp_idx].state = ST_WD_DUE;
      else if (i_ent[i_hrsp_idx].kind == KIND_BEFORE_READ) o_ent[i_hrsp_idx].state = ST_GO_DUE;
      else o_ent[i_hrsp_idx].state = ST_FREE;
    end

    // timeouts: resend once, then answer for the line and give up on the link
    if (i_exp_resend) begin
      o_stale[i_expire_idx][i_gen[i_expire_idx]]  = 1'b1;
      o_cancel[i_expire_idx][i_gen[i_expire_idx]] = 1'b1;
      o_gen[i_expire_idx]                         = i_exp_gen;
      o_ent[i_expire_idx].first_gen               = i_gen[i_expire_idx];
      o_ent[i_expire_idx].expired                 = 1'b1;
      o_ent[i_expire_idx].state                   = ST_SEND;
      o_restart[i_expire_idx]                     = 1'b1;
    end else if (i_exp_final) begin
      if (i_exp_sent) begin
        o_stale[i_expire_idx][i_gen[i_expire_idx]]  = 1'b1;
        o_cancel[i_expire_idx][i_gen[i_expire_idx]] = 1'b1;
      end
      lost_ent = o_ent[i_expire_idx];
      if ((lost_ent.kind != KIND_HOME) && lost_ent.has_joiner && !lost_ent.late) begin
        o_ent[lost_ent.joiner] =
            lost_joiner(lost_ent.held_e, o_ent[lost_ent.joiner], lost_ent.joiner);
      end
      o_ent[i_expire_idx] = lost_self(lost_ent, i_expire_idx);
      o_lost = 1'b1;
    end else if (i_exp_valid) begin
      o_ent[i_expire_idx].expired = 1'b1;
    end

    // drain: nothing more is sent, and outstanding snoops are answered here
    // Every entry is updated from its own flags and those of the lost entry it joined, so
    // that no entry is read or written through a variable index here.
    if (i_drain) begin
      drain_ent = o_ent;
      for (int e = 0; e < DEPTH; e++) begin
        drain_to_joiner[e] = ((drain_ent[e].state == ST_SEND) || (drain_ent[e].state == ST_SENT))
                             && (drain_ent[e].kind != KIND_HOME) && drain_ent[e].has_joiner
                             && !drain_ent[e].late;
      end
      for (int e = 0; e < DEPTH; e++) begin
        drain_joined = 1'b0;
        drain_held_e = 1'b0;
        for (int k = 0; k < DEPTH; k++) begin
          if (drain_to_joiner[k] && (32'(drain_ent[k].joiner) == e)) begin
            drain_joined = 1'b1;
            drain_held_e = drain_ent[k].held_e;
          end
        end
        if ((drain_ent[e].state == ST_SEND) || (drain_ent[e].state == ST_SENT)) begin
          o_ent[e] = lost_self(drain_ent[e], snoop_idx_t'(e));
        end
        if (drain_joined) begin
          o_ent[e] = lost_joiner(drain_held_e, drain_ent[e], snoop_idx_t'(e));
        end
      end
    end

    // A joined entry keeps its data until its joiner has been answered, and then skips a
    // write it has not yet issued. A snoop before read also holds its far read until then.
    for (int e = 0; e < DEPTH; e++) begin
      // a freed entry reads free for at least a cycle before it is allocated again
      if (o_ent[e].behind && i_free[o_ent[e].ahead]) begin
        o_ent[e].behind = 1'b0;
        if (o_ent[e].state == ST_BEHIND) o_ent[e].state = ST_SEND;
      end
      if ((o_ent[e].kind == KIND_BACK_INVAL) || (o_ent[e].kind == KIND_SWEEP)) begin
        if (o_ent[e].hold && (o_ent[e].state == ST_FREE)) o_ent[e].state = ST_HOLD;
        if (!o_ent[e].hold && (o_ent[e].state == ST_HOLD)) o_ent[e].state = ST_FREE;
      end
      if (!o_ent[e].hold && o_ent[e].has_joiner && (o_ent[e].state == ST_WB_REQ)) begin
        o_ent[e].state = (o_ent[e].kind == KIND_BEFORE_READ) ? ST_GO_DUE : ST_FREE;
      end
      if (o_ent[e].late && (o_ent[e].state == ST_FREE)) o_ent[e].state = ST_SENT;
      if (o_ent[e].state != ST_SENT) o_ent[e].answered = 1'b0;
      if (o_ent[e].state == ST_FREE) begin
        o_ent[e].pin        = 1'b0;
        o_ent[e].has_joiner = 1'b0;
        o_ent[e].hold       = 1'b0;
        o_ent[e].cfl        = 1'b0;
        o_ent[e].behind     = 1'b0;
      end
    end

    if (i_stale_clear) begin
      o_stale  = '0;
      o_cancel = '0;
    end
  end

endmodule
