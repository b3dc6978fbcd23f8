module dcb_filter_snoop_entry_next
  import dcb_pkg::*;
  import dcb_filter_pkg::*;
  import dcb_filter_snoop_pkg::*;
#(
    parameter int unsigned DEPTH = SNOOP_TRACKER_DEPTH,
    parameter int unsigned INDEX = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // this entry
    input snoop_entry_t               i_ent,
    input gen_t                       i_gen,
    input logic         [NUM_GEN-1:0] i_stale,
    input logic         [NUM_GEN-1:0] i_cancel,
    input logic         [  DEPTH-1:0] i_free,

    // allocations
    input logic       i_fsnp_fire,
    input snoop_idx_t i_fsnp_idx,
    input logic       i_fsnp_unique,
    input gen_t       i_fsnp_gen,
    input logic       i_new_valid,
    input snoop_idx_t i_new_idx,
    // the update reads only some fields of this record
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
    input logic       i_rsp_release,
    input snoop_idx_t i_rsp_release_idx,
    input logic       i_dat_release,
    input snoop_idx_t i_dat_release_idx,

    // filter result
    input logic       i_res_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input snoop_res_t i_res,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       i_res_join_before_read,
    input join_mode_e i_res_join_mode,
    input logic       i_res_join_zero,
    input poison_t    i_res_join_poison,
    input logic       i_res_inval,
    input logic       i_res_inval_still,
    input logic       i_line_match,
    input logic       i_inval_waiting,

    // conflict result
    input logic       i_cfl_res_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input cfl_res_t   i_cfl_res,
    /* verilator lint_on UNUSEDSIGNAL */
    input join_mode_e i_cfl_join_mode,
    input logic       i_cfl_join_zero,
    input poison_t    i_cfl_join_poison,

    // far answers
    input logic       i_lrsp_go,
    input logic       i_lrsp_poison,
    input logic       i_lrsp_wait,
    input logic       i_lrsp_ack,
    input logic       i_lrsp_late,
    input logic       i_lrsp_done,
    input snoop_idx_t i_lrsp_idx,
    input gen_t       i_lrsp_gen,
    input logic       i_lrsp_shared,
    input logic       i_lrsp_result_shared,
    input logic       i_ldat_take,
    input logic       i_ldat_late,
    input logic       i_ldat_direct,
    input logic       i_ldat_done,
    input snoop_idx_t i_ldat_idx,
    input logic       i_ldat_shared,
    input poison_t    i_ldat_poison,

    // answers passed to a joiner
    input logic       i_lrsp_pass,
    input snoop_idx_t i_lrsp_pass_idx,
    input logic       i_lrsp_pass_back_inval,
    input logic       i_ldat_pass,
    input snoop_idx_t i_ldat_pass_idx,
    input logic       i_exp_pass,
    input snoop_idx_t i_exp_pass_idx,
    input logic       i_exp_pass_held_e,
    input logic       i_drain_pass,
    input logic       i_drain_pass_held_e,

    // home answers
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
    input logic       i_drain_lost,
    input logic       i_stale_clear,

    // next state
    output snoop_entry_t               o_ent,
    output gen_t                       o_gen,
    output logic         [NUM_GEN-1:0] o_stale,
    output logic         [NUM_GEN-1:0] o_cancel,
    output logic                       o_restart
);

  localparam snoop_idx_t SELF = snoop_idx_t'(INDEX);

  // events addressed to this entry
  logic fsnp_here;
  logic new_here;
  logic alloc_now;
  logic res_here;
  logic update_here;
  logic res_join_here;
  logic cfl_here;
  logic cfl_join_here;
  logic lrsp_here;
  logic ldat_here;
  logic exp_here;
  logic joined_now;
  logic has_joiner;
  logic marked;

  assign fsnp_here = i_fsnp_fire && (i_fsnp_idx == SELF);
  assign new_here = i_new_valid && (i_new_idx == SELF);
  assign alloc_now = fsnp_here || new_here;
  assign res_here = i_res_valid && (i_res.entry == SELF) && (i_ent.state == ST_FLT_WAIT);
  assign update_here = i_res_valid && (i_res.entry == SELF) && (i_ent.state == ST_UPD_WAIT);
  assign res_join_here = (i_res_join_mode != JOIN_NONE) && (i_res.join_idx == SELF);
  assign cfl_here = i_cfl_res_valid && (i_cfl_res.entry == SELF) && (i_ent.state == ST_CFL_WAIT);
  assign cfl_join_here = (i_cfl_join_mode != JOIN_NONE) && (i_cfl_res.join_entry == SELF);
  assign lrsp_here = i_lrsp_idx == SELF;
  assign ldat_here = i_ldat_idx == SELF;
  assign exp_here = i_expire_idx == SELF;
  assign joined_now = res_join_here || cfl_join_here;
  assign has_joiner = i_ent.has_joiner || joined_now;
  assign marked = i_res_inval && i_line_match && i_inval_waiting;

  // timed states before the snoop leaves
  logic unsent;

  always_comb begin
    case (i_ent.state)
      ST_CFL_Q, ST_CFL_WAIT, ST_FLT_Q, ST_FLT_WAIT, ST_SEND, ST_BEHIND, ST_JOINED: unsent = 1'b1;
      default: unsent = 1'b0;
    endcase
  end

  always_comb begin
    o_ent     = i_ent;
    o_gen     = i_gen;
    o_stale   = i_stale;
    o_cancel  = i_cancel;
    o_restart = 1'b0;

    // allocations
    if (fsnp_here) begin
      o_ent = '{
          state: ST_CFL_Q,
          kind: KIND_HOME,
          unique_snoop: i_fsnp_unique,
          src: SELF,
          default: '0
      };
      o_gen = i_fsnp_gen;
      o_restart = 1'b1;
    end
    if (new_here) begin
      o_ent = '{state: ST_CFL_Q, kind: KIND_BACK_INVAL, src: SELF, default: '0};
      case (i_new.kind)
        NEW_SWEEP: begin
          o_ent.state = ST_WB_REQ;
          o_ent.kind  = KIND_SWEEP;
          o_ent.zero  = 1'b1;
        end
        NEW_BEFORE_READ: o_ent.kind = KIND_BEFORE_READ;
        default: ;
      endcase
      o_ent.unique_snoop = i_new.unique_snoop;
      o_ent.held_e = i_new.held_e;
      o_gen = i_new_gen;
      o_restart = i_new.kind != NEW_SWEEP;
    end

    // outputs taken
    if (i_cfl_take && (i_cfl_idx == SELF)) begin
      o_ent.state = ST_CFL_WAIT;
      o_ent.cfl   = 1'b1;
    end
    if (i_op_take && (i_op_idx == SELF)) o_ent.state = i_op_update ? ST_UPD_WAIT : ST_FLT_WAIT;
    if (i_send && (i_send_idx == SELF)) o_ent.state = ST_SENT;
    if (i_cancel_sent && (i_cancel_idx == SELF)) o_cancel[i_cancel_gen] = 1'b0;
    if (i_wb_take && (i_wb_idx == SELF)) o_ent.state = ST_WB_WAIT;
    if (i_rsp_take && (i_rsp_idx == SELF)) o_ent.state = ST_FREE;
    if (i_rsp_release && (i_rsp_release_idx == SELF)) o_ent.hold = 1'b0;
    if (i_go_take && (i_go_idx == SELF)) o_ent.state = ST_FREE;
    if (i_dat_take && (i_dat_idx == SELF)) begin
      o_ent.state = (i_ent.kind == KIND_BEFORE_READ) ? ST_GO_DUE : ST_FREE;
      if (i_ent.update_after) o_ent.state = ST_UPD_Q;
    end
    if (i_dat_release && (i_dat_release_idx == SELF)) o_ent.hold = 1'b0;

    // filter result
    if (res_here) begin
      o_ent.held_e = i_res.held_e;
      if (i_res.hit && i_res.drain) begin
        o_ent.res_shared = 1'b0;
        o_ent.res_data   = i_res.held_e;
        o_ent.zero       = i_res.held_e;
        o_ent.state      = i_res.held_e ? ST_DAT_DUE : ST_RSP_DUE;
      end else if (i_res.hit && !(i_res.join_found && i_res_join_before_read)) begin
        o_ent.pin   = 1'b1;
        o_ent.state = ST_SEND;
      end else if (i_res_join_mode == JOIN_WITH_DATA) begin
        o_ent.state      = ST_DAT_DUE;
        o_ent.src        = i_res.join_idx;
        o_ent.res_data   = 1'b1;
        o_ent.res_shared = 1'b0;
        o_ent.zero       = i_res_join_zero;
        o_ent.res_poison = i_res_join_poison;
      end else if (i_res_join_mode == JOIN_WITHOUT_DATA) begin
        o_ent.state      = ST_RSP_DUE;
        o_ent.src        = i_res.join_idx;
        o_ent.res_data   = 1'b0;
        o_ent.res_shared = 1'b0;
      end else if (i_res_join_mode == JOIN_WAIT) begin
        o_ent.state = ST_JOINED;
      end else if (i_res.join_found) begin
        o_ent.state = ST_FLT_Q;
      end else if (i_res.inval_held_e) begin
        o_ent.state = i_res_inval_still ? ST_SEND : ST_FLT_Q;
      end else if (i_res.retry) begin
        o_ent.state = ST_FLT_Q;
      end else begin
        o_ent.res_shared = 1'b0;
        o_ent.res_data   = 1'b0;
        o_ent.state      = ST_RSP_DUE;
      end
    end else if (update_here) begin
      o_ent.state = i_ent.res_data ? ST_DAT_DUE : ST_RSP_DUE;
      if (i_ent.update_after) begin
        o_ent.update_after = 1'b0;
        o_ent.state        = ST_FREE;
      end
    end

    // joined by a filter or conflict result
    if (res_join_here) begin
      o_ent.has_joiner = 1'b1;
      o_ent.joiner     = i_res.entry;
      if (i_res_join_mode != JOIN_WAIT) o_ent.hold = 1'b1;
    end
    if (cfl_join_here) begin
      o_ent.has_joiner = 1'b1;
      o_ent.joiner     = i_cfl_res.entry;
      if (i_cfl_join_mode != JOIN_WAIT) o_ent.hold = 1'b1;
    end

    // a back-invalidation waiting on its lookup goes behind the snoop of this result
    if (marked) begin
      o_ent.behind = 1'b1;
      o_ent.ahead  = i_res.entry;
    end

    // dataless answer kept for late data
    if (i_lrsp_wait && lrsp_here) begin
      o_ent.answered   = 1'b1;
      o_ent.res_shared = i_lrsp_shared;
    end

    // far snoop response without data
    if (i_lrsp_go && lrsp_here && i_lrsp_poison) begin
      o_ent.answered = 1'b0;
      o_ent = lost_self(o_ent, SELF);
      // the far socket answered, so it keeps the copy that its answer reports
      if (i_ent.kind == KIND_HOME) o_ent.res_shared = i_lrsp_result_shared;
      if (has_joiner) o_ent.hold = 1'b1;
    end else if (i_lrsp_go && lrsp_here) begin
      o_ent.answered = 1'b0;
      case (i_ent.kind)
        KIND_HOME: begin
          o_ent.res_shared = i_lrsp_result_shared;
          o_ent.res_data   = 1'b0;
          o_ent.state      = i_ent.keep ? ST_RSP_DUE : ST_UPD_Q;
        end
        KIND_BACK_INVAL: o_ent.state = ST_FREE;
        default: begin
          if (has_joiner) o_ent.hold = 1'b1;
          o_ent.state = ST_GO_DUE;
        end
      endcase
    end
    if (i_lrsp_ack && lrsp_here) o_stale[i_lrsp_gen] = 1'b0;

    // First snoop acknowledged with neither its data nor a kept answer: its answer was lost.
    // An answer of an earlier occupant taken in the cycle the entry is allocated again must
    // not reach the new occupant.
    if (i_lrsp_late && lrsp_here && !alloc_now && i_ent.expired
        && (i_lrsp_gen == i_ent.first_gen)) begin
      o_ent.first_answered = 1'b1;
    end
    if (i_lrsp_ack && lrsp_here && !alloc_now && (i_lrsp_gen == i_ent.first_gen) && i_ent.expired
        && i_ent.held_e && !i_ent.late && !i_ent.answered && !i_ent.first_answered) begin
      o_ent.first_lost = 1'b1;
    end

    // far snoop data
    if (i_ldat_take && ldat_here) begin
      o_ent.res_shared = i_ldat_shared;
      o_ent.res_data   = 1'b1;
      o_ent.res_poison = i_ldat_poison;
      // Late data of the first snoop answers now, and the entry then waits for the resent one
      // if it has left. A resent snoop already answered is not waited for.
      if (i_ldat_late) o_ent.late = (i_ent.state == ST_SENT) && !i_ent.answered;
      o_ent.answered = 1'b0;
      // the home is answered first, and the pinned line keeps others off it until the update
      if (i_ent.kind == KIND_HOME) begin
        o_ent.state        = ST_DAT_DUE;
        o_ent.update_after = !i_ent.keep;
        // the data went to the home when it was judged
        if (i_ldat_direct) o_ent.state = i_ent.keep ? ST_FREE : ST_UPD_Q;
      end else if (!has_joiner) begin
        o_ent.state = ST_WB_REQ;
      end else begin
        // the joiner takes the data and the write is skipped
        o_ent.hold  = 1'b1;
        o_ent.state = (i_ent.kind == KIND_BEFORE_READ) ? ST_GO_DUE : ST_FREE;
      end
    end

    // the resent snoop answered after the late data, which is not passed on
    if ((i_lrsp_done && lrsp_here) || (i_ldat_done && ldat_here)) begin
      o_ent.late = 1'b0;
      if (i_ent.state == ST_SENT) o_ent.state = ST_FREE;
    end

    // conflict result
    if (cfl_here) begin
      if (i_ent.kind != KIND_HOME) begin
        o_ent.state = o_ent.behind ? ST_BEHIND : ST_SEND;
      end else begin
        o_ent.keep  = i_cfl_res.keep_grant;
        o_ent.state = ST_FLT_Q;
        case (i_cfl_join_mode)
          JOIN_WAIT: o_ent.state = ST_JOINED;
          // the write already holds the data, so the snoop is answered from it at once
          JOIN_WITH_DATA: begin
            o_ent.state      = ST_DAT_DUE;
            o_ent.src        = i_cfl_res.join_entry;
            o_ent.res_data   = 1'b1;
            o_ent.res_shared = 1'b0;
            o_ent.zero       = i_cfl_join_zero;
            o_ent.res_poison = i_cfl_join_poison;
          end
          // a snoop before read that has finished without data or after its write
          JOIN_WITHOUT_DATA: begin
            o_ent.state      = ST_RSP_DUE;
            o_ent.src        = i_cfl_res.join_entry;
            o_ent.res_data   = 1'b0;
            o_ent.res_shared = 1'b0;
          end
          default:   ;
        endcase
      end
    end

    // answers passed on by the entry this one joined
    if (i_lrsp_pass && (i_lrsp_pass_idx == SELF) && i_lrsp_poison) begin
      o_ent     = lost_joiner(1'b1, o_ent, SELF);
      o_ent.src = i_lrsp_idx;
    end else if (i_lrsp_pass && (i_lrsp_pass_idx == SELF)) begin
      o_ent.res_shared = 1'b0;
      o_ent.res_data   = 1'b0;
      o_ent.src        = i_lrsp_pass_back_inval ? SELF : i_lrsp_idx;
      o_ent.state      = ST_RSP_DUE;
    end
    if (i_ldat_pass && (i_ldat_pass_idx == SELF)) begin
      o_ent.res_shared = 1'b0;
      o_ent.res_data   = 1'b1;
      o_ent.res_poison = i_ldat_poison;
      o_ent.zero       = 1'b0;
      o_ent.src        = i_ldat_idx;
      o_ent.state      = ST_DAT_DUE;
    end

    // home answers
    if (i_hrsp_take && (i_hrsp_idx == SELF)) begin
      if (i_hrsp_dbid) o_ent.state = ST_WD_DUE;
      else if (i_ent.kind == KIND_BEFORE_READ) o_ent.state = ST_GO_DUE;
      else o_ent.state = ST_FREE;
    end

    // timeouts: resend once, then answer for the line and give up on the link
    if (i_exp_resend && exp_here) begin
      o_stale[i_gen]  = 1'b1;
      o_cancel[i_gen] = 1'b1;
      o_gen           = i_exp_gen;
      o_ent.first_gen = i_gen;
      o_ent.expired   = 1'b1;
      o_ent.state     = ST_SEND;
      o_restart       = 1'b1;
    end else if (i_exp_final && exp_here) begin
      if (i_exp_sent || i_ent.late) begin
        o_stale[i_gen]  = 1'b1;
        o_cancel[i_gen] = 1'b1;
      end
      o_ent = lost_self(o_ent, SELF);
    end else if (i_exp_valid && exp_here) begin
      o_ent.expired = 1'b1;
      // A snoop that has not left needs no SnpCancel. The timer restarts and this counts as
      // the first expiry, so the snoop is never sent with its timer stopped.
      if (unsent) begin
        o_ent.first_gen = i_gen;
        o_restart       = 1'b1;
      end
    end
    if (i_exp_pass && (i_exp_pass_idx == SELF)) o_ent = lost_joiner(i_exp_pass_held_e, o_ent, SELF);

    // drain: nothing more is sent, and outstanding snoops are answered here
    if (i_drain_lost) o_ent = lost_self(o_ent, SELF);
    if (i_drain_pass) o_ent = lost_joiner(i_drain_pass_held_e, o_ent, SELF);

    // A joined entry keeps its data until its joiner has been answered, and then skips a
    // write it has not yet issued. A snoop before read also holds its far read until then.
    // A freed entry reads free for at least a cycle before it is allocated again, so the
    // entry named by ahead is never a reused one.
    if (o_ent.behind && !marked && i_free[i_ent.ahead]) begin
      o_ent.behind = 1'b0;
      if (o_ent.state == ST_BEHIND) o_ent.state = ST_SEND;
    end
    if (o_ent.kind != KIND_HOME) begin
      if (o_ent.hold && (o_ent.state == ST_FREE)) o_ent.state = ST_HOLD;
      if (!o_ent.hold && (o_ent.state == ST_HOLD)) o_ent.state = ST_FREE;
    end
    if (!o_ent.hold && o_ent.has_joiner && (o_ent.state == ST_WB_REQ)) begin
      o_ent.state = (o_ent.kind == KIND_BEFORE_READ) ? ST_GO_DUE : ST_FREE;
    end
    if (o_ent.late && (o_ent.state == ST_FREE)) o_ent.state = ST_SENT;
    if (o_ent.state != ST_SENT) o_ent.answered = 1'b0;
    if (o_ent.state == ST_FREE) begin
      o_ent.pin        = 1'b0;
      o_ent.has_joiner = 1'b0;
      o_ent.hold       = 1'b0;
      o_ent.cfl        = 1'b0;
      o_ent.behind     = 1'b0;
    end

    if (i_stale_clear) begin
      o_stale  = '0;
      o_cancel = '0;
    end
  end

  // assertions
  logic passed;

  assign passed = (i_lrsp_pass && (i_lrsp_pass_idx == SELF))
      || (i_ldat_pass && (i_ldat_pass_idx == SELF)) || (i_exp_pass && (i_exp_pass_idx == SELF))
      || i_drain_pass;

  property p_pass_to_joiner;
    @(posedge i_clk) disable iff (!i_rst_n)
      passed |-> (i_ent.state == ST_JOINED) || res_here || cfl_here;
  endproperty

  property p_one_link_pass;
    @(posedge i_clk) disable iff (!i_rst_n)
      !(i_lrsp_pass && (i_lrsp_pass_idx == SELF) && i_ldat_pass && (i_ldat_pass_idx == SELF));
  endproperty

  property p_join_once;
    @(posedge i_clk) disable iff (!i_rst_n)
      joined_now |-> !i_ent.has_joiner && !(res_join_here && cfl_join_here);
  endproperty

  // an entry allocated again keeps nothing of its previous occupant's snoops
  property p_alloc_clean;
    @(posedge i_clk) disable iff (!i_rst_n)
      alloc_now |-> !o_ent.first_lost && !o_ent.first_answered && !o_ent.late && !o_ent.answered
                    && !o_ent.expired;
  endproperty

  // the first snoop's late dataless answer releases a kept answer in the cycle it arrives
  property p_kept_before_first;
    @(posedge i_clk) disable iff (!i_rst_n) i_ent.answered |-> !i_ent.first_answered;
  endproperty

  a_pass_to_joiner :
  assert property (p_pass_to_joiner);
  a_one_link_pass :
  assert property (p_one_link_pass);
  a_join_once :
  assert property (p_join_once);
  a_alloc_clean :
  assert property (p_alloc_clean);
  a_kept_before_first :
  assert property (p_kept_before_first);

endmodule
