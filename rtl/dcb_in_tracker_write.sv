module dcb_in_tracker_write
  import dcb_pkg::*;
  import dcb_in_tracker_pkg::*;
#(
    parameter  int unsigned TRACKER_DEPTH = TRACKER_DEPTH_DEFAULT,
    localparam int unsigned ENTRY_W       = $clog2(TRACKER_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // entry table
    input entry_state_e [TRACKER_DEPTH-1:0] i_state,
    input entry_kind_e  [TRACKER_DEPTH-1:0] i_kind,
    input logic         [TRACKER_DEPTH-1:0] i_cancel,
    input logic         [TRACKER_DEPTH-1:0] i_held,
    input logic         [TRACKER_DEPTH-1:0] i_mapped,
    input ltag_t        [TRACKER_DEPTH-1:0] i_tag,
    input gen_t         [TRACKER_DEPTH-1:0] i_gen,
    input fab_id_t      [TRACKER_DEPTH-1:0] i_home,

    // far write data and its entry from the reverse map, read as of the next cycle
    input  logic                  i_ldat_valid,
    output logic                  o_ldat_ready,
    input  rx_dat_t               i_ldat,
    output ltag_t                 o_wdat_tag,
    input  logic                  i_wdat_live,
    input  gen_t                  i_wdat_gen,
    input  logic    [ENTRY_W-1:0] i_wdat_entry,
    output logic                  o_ldat_upd,
    output logic    [ENTRY_W-1:0] o_ldat_entry,

    // reverse map read of the registered far write data, for checks
    output ltag_t               o_wdat_check_tag,
    input  logic                i_wdat_check_live,
    input  gen_t                i_wdat_check_gen,
    input  logic  [ENTRY_W-1:0] i_wdat_check_entry,

    // write data to the home
    output logic                       o_fdat_valid,
    input  logic                       i_fdat_ready,
    output fab_dat_t                   o_fdat,
    output logic                       o_fdat_upd,
    output logic         [ENTRY_W-1:0] o_fdat_idx,
    output entry_state_e               o_fdat_next,
    output logic                       o_fdat_clear,

    // poisoned writes, cancel answers and stale Comp
    output logic                       o_svc_ack,
    output logic                       o_svc_poison,
    output logic         [ENTRY_W-1:0] o_svc_idx,
    output entry_state_e               o_svc_next,
    output logic                       o_svc_clear,

    // overdue far write data
    input  logic               i_expire_valid,
    input  logic [ENTRY_W-1:0] i_expire_idx,
    output logic               o_expire_upd,

    // link responses, in port order: service, home answers, cancels at once
    input  logic     i_hrsp_push,
    input  msg_hdr_t i_hrsp_msg,
    input  logic     i_ack_push,
    input  msg_hdr_t i_ack_msg,
    output logic     o_rsp_room,
    output logic     o_tx_rsp_valid,
    input  logic     i_tx_rsp_ready,
    output msg_hdr_t o_tx_rsp,

    output logic     o_err_valid,
    output err_rec_t o_err,

    output logic o_idle
);

  localparam int unsigned FDAT_DEPTH = 3;
  localparam int unsigned FDAT_CNT_W = $clog2(FDAT_DEPTH + 1);
  localparam int unsigned RSP_DEPTH = 8;
  localparam int unsigned RSP_PUSHES = 3;
  localparam int unsigned RSP_CNT_W = $clog2(RSP_DEPTH + 1);

  typedef struct packed {
    logic [ENTRY_W-1:0] entry;
    logic keep_filter;
    fab_dat_t dat;
  } fdat_slot_t;

  function automatic fdat_slot_t home_write(input logic [ENTRY_W-1:0] entry, input fab_id_t home,
                                            input logic cancel, input poison_t poison,
                                            input line_data_t data);
    return
    '{
        entry: entry,
        keep_filter: cancel,
        dat: '{
            opcode: cancel ? DAT_WRITE_DATA_CANCEL : DAT_WRITE_DATA,
            id: home,
            idx: '0,
            poison: poison,
            data: data
        }
    }
    ;
  endfunction

  // service pick, registered before it acts
  // The entry held in the register is masked from the picker until its
  // state moves, so it is never offered twice.
  logic [TRACKER_DEPTH-1:0] due_vec;
  logic                     pick_valid;
  logic [      ENTRY_W-1:0] pick_idx;
  logic                     svc_valid_r;
  logic [      ENTRY_W-1:0] svc_idx_r;
  logic                     svc_done;

  always_comb begin
    for (int e = 0; e < TRACKER_DEPTH; e++) begin
      due_vec[e] = ((i_state[e] == ST_POISON) || (i_state[e] == ST_CANCEL_ACK)
                    || (i_state[e] == ST_STALE_COMP) || (i_state[e] == ST_CANCEL_RESP))
                   && !(svc_valid_r && (svc_idx_r == ENTRY_W'(e)));
    end
  end

  dcb_pick_staged #(
      .DEPTH(TRACKER_DEPTH)
  ) u_pick (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_bits (due_vec),
      .o_valid(pick_valid),
      .o_idx  (pick_idx)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) svc_valid_r <= 1'b0;
    else if (!svc_valid_r || svc_done) svc_valid_r <= pick_valid;
  end

  always_ff @(posedge i_clk) begin
    if (!svc_valid_r || svc_done) svc_idx_r <= pick_idx;
  end

  // service work
  entry_state_e svc_state;
  logic         svc_comp;
  logic         svc_snoop_resp;
  link_op_e     svc_op;
  logic         fdat_full;
  logic         rsp_room_r;
  msg_hdr_t     svc_msg;

  assign o_svc_idx = svc_idx_r;
  assign svc_state = i_state[svc_idx_r];

  // a far WriteBack of a line not held E is answered Comp, or CancelAck once cancelled
  assign svc_comp = (svc_state == ST_STALE_COMP) && !i_cancel[svc_idx_r];
  assign svc_snoop_resp = svc_state == ST_CANCEL_RESP;
  assign o_svc_ack = svc_valid_r && ((svc_state == ST_CANCEL_ACK) || (svc_state == ST_STALE_COMP)
                                     || svc_snoop_resp) && rsp_room_r;

  // far write data that is actually written goes first
  assign o_svc_poison = svc_valid_r && (svc_state == ST_POISON) && !fdat_full && !o_ldat_upd;
  assign svc_done = o_svc_ack || o_svc_poison;

  // a far snoop cancelled before its issue answers SnpResp_I, then its SnpCancelAck
  always_comb begin
    if (svc_snoop_resp) o_svc_next = ST_CANCEL_ACK;
    else if ((svc_state == ST_CANCEL_ACK) && i_held[svc_idx_r]) o_svc_next = ST_REMOVE;
    else o_svc_next = ST_FREE;
  end

  always_comb begin
    if (svc_comp) svc_op = LOP_COMP;
    else if (svc_snoop_resp) svc_op = LOP_SNP_RESP_I;
    else if (kind_snoop(i_kind[svc_idx_r])) svc_op = LOP_SNP_CANCEL_ACK;
    else svc_op = LOP_CANCEL_ACK;
  end

  assign o_svc_clear = o_svc_ack && !svc_snoop_resp && i_mapped[svc_idx_r];
  assign svc_msg = '{
          opcode: svc_op,
          shared: 1'b0,
          tag: i_tag[svc_idx_r],
          gen: i_gen[svc_idx_r],
          addr: '0
      };

  // far write data or its cancel
  logic                  ldat_room_r;
  logic                  ldat_accept;
  logic                  ldat_valid_r;
  logic                  ldat_cancel;
  logic                  ldat_known;
  logic                  ldat_live;
  logic                  ldat_take;
  rx_dat_t               ldat_r;
  logic                  ldat_live_r;
  logic    [ENTRY_W-1:0] ldat_entry_r;

  // Far write data is registered before it acts, so the link input never
  // reaches the entry table in the same cycle. Its reverse-map slot is read
  // as it will stand in the next cycle and registered beside it, to keep
  // the map's tag mux off the path to the entry table and the home queue.
  assign o_ldat_ready = i_rst_n && ldat_room_r;
  assign ldat_accept  = i_ldat_valid && o_ldat_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ldat_valid_r <= 1'b0;
    else ldat_valid_r <= ldat_accept;
  end

  assign o_wdat_tag = i_ldat.hdr.tag;

  always_ff @(posedge i_clk) begin
    if (ldat_accept) begin
      ldat_r       <= i_ldat;
      ldat_live_r  <= i_wdat_live && (i_wdat_gen == i_ldat.hdr.gen);
      ldat_entry_r <= i_wdat_entry;
    end
  end

  assign o_wdat_check_tag = ldat_r.hdr.tag;
  assign o_ldat_entry = ldat_entry_r;
  assign ldat_cancel = ldat_r.hdr.opcode == DAT_WRITE_DATA_CANCEL;
  assign ldat_known = (ldat_r.hdr.opcode == DAT_WRITE_DATA) || ldat_cancel;
  assign ldat_live = ldat_live_r;
  assign ldat_take = ldat_known && ldat_live && (i_state[ldat_entry_r] == ST_WDATA);
  assign o_ldat_upd = ldat_valid_r && ldat_take;

  // far data that is overdue is replaced by poison, unless it arrives in that cycle
  assign o_expire_upd = i_expire_valid && (i_state[i_expire_idx] == ST_WDATA)
                        && !(o_ldat_upd && (ldat_entry_r == i_expire_idx));

  // write data to the home
  logic                        fdat_push;
  fdat_slot_t                  fdat_push_data;
  logic                        fdat_empty;
  fdat_slot_t                  fdat_head;
  logic       [FDAT_CNT_W-1:0] fdat_count;
  logic       [FDAT_CNT_W-1:0] fdat_count_nxt;

  assign fdat_push = o_ldat_upd || o_svc_poison;
  // a cancel goes to the home with zero content, even when its flit arrived poisoned
  assign fdat_push_data = o_svc_poison ? home_write(
      svc_idx_r, i_home[svc_idx_r], 1'b0, '1, '0
  ) : ldat_cancel ? home_write(
      ldat_entry_r, i_home[ldat_entry_r], 1'b1, '0, '0
  ) : home_write(
      ldat_entry_r, i_home[ldat_entry_r], 1'b0, ldat_r.hdr.poison, ldat_r.data
  );

  dcb_fifo #(
      .DEPTH(FDAT_DEPTH),
      .WIDTH($bits(fdat_slot_t))
  ) u_fdat (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push(fdat_push),
      .i_push_data(fdat_push_data),
      .o_full(fdat_full),
      .i_pop(o_fdat_upd),
      .o_pop_data(fdat_head),
      .o_empty(fdat_empty),
      .o_count(fdat_count)
  );

  assign o_fdat_valid   = !fdat_empty;
  assign o_fdat         = fdat_head.dat;
  assign o_fdat_upd     = o_fdat_valid && i_fdat_ready;
  assign o_fdat_idx     = fdat_head.entry;
  assign o_fdat_clear   = o_fdat_upd && !i_cancel[o_fdat_idx] && i_mapped[o_fdat_idx];
  assign fdat_count_nxt = fdat_count + FDAT_CNT_W'(fdat_push) - FDAT_CNT_W'(o_fdat_upd);

  // A cancelled write keeps its filter entry, because the far home can have
  // granted the line to another of its cores since the snoop.
  always_comb begin
    if (i_cancel[o_fdat_idx]) o_fdat_next = ST_CANCEL_ACK;
    else if (i_held[o_fdat_idx] && !fdat_head.keep_filter) o_fdat_next = ST_REMOVE;
    else o_fdat_next = ST_FREE;
  end

  // one slot is kept for the data in the input register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ldat_room_r <= 1'b0;
    else ldat_room_r <= 32'(fdat_count_nxt) < (FDAT_DEPTH - 1);
  end

  // link responses
  // Each source pushes at most once a cycle. The room is registered and
  // needs space for two cycles of pushes, because it was judged a cycle
  // before the pushes it admits.
  logic     [RSP_PUSHES-1:0] rsp_push;
  msg_hdr_t [RSP_PUSHES-1:0] rsp_push_data;
  logic     [RSP_PUSHES-1:0] rsp_drop;
  logic                      rsp_empty;
  logic     [ RSP_CNT_W-1:0] rsp_count;

  assign rsp_push      = {i_ack_push, i_hrsp_push, o_svc_ack};
  assign rsp_push_data = {i_ack_msg, i_hrsp_msg, svc_msg};

  dcb_in_tracker_queue #(
      .DEPTH (RSP_DEPTH),
      .WIDTH ($bits(msg_hdr_t)),
      .PUSHES(RSP_PUSHES)
  ) u_tx_rsp (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (rsp_push),
      .i_push_data(rsp_push_data),
      .o_drop     (rsp_drop),
      .i_pop      (o_tx_rsp_valid && i_tx_rsp_ready),
      .o_pop_data (o_tx_rsp),
      .o_empty    (rsp_empty),
      .o_count    (rsp_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rsp_room_r <= 1'b0;
    else rsp_room_r <= 32'(rsp_count) + 2 * RSP_PUSHES <= RSP_DEPTH;
  end

  assign o_rsp_room     = rsp_room_r;
  assign o_tx_rsp_valid = !rsp_empty;

  assign o_idle         = fdat_empty && rsp_empty && !ldat_valid_r;

  // faults of far write data
  err_cause_e ldat_cause;

  always_comb begin
    if (!ldat_known) ldat_cause = ERR_UNKNOWN_OPCODE;
    else if (!ldat_live) ldat_cause = ERR_ORPHAN_RESPONSE;
    else ldat_cause = ERR_DUPLICATE_RESPONSE;
  end

  assign o_err_valid = ldat_valid_r && !ldat_take;
  assign o_err = '{
          cause: ldat_cause,
          cls: CLS_DAT,
          opcode: LINK_OP_W'(ldat_r.hdr.opcode),
          tag: ldat_r.hdr.tag,
          gen: ldat_r.hdr.gen,
          flit_num: ldat_r.flit_num
      };

  // assertions
  property p_ldat_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_ldat_valid && !o_ldat_ready |=> i_ldat_valid && $stable(
        i_ldat
    );
  endproperty

  property p_fdat_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_fdat_valid && !i_fdat_ready |=> o_fdat_valid && $stable(
        o_fdat
    );
  endproperty

  property p_tx_rsp_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_tx_rsp_valid && !i_tx_rsp_ready |=> o_tx_rsp_valid && $stable(
        o_tx_rsp
    );
  endproperty

  property p_svc_due;
    @(posedge i_clk) disable iff (!i_rst_n)
      svc_valid_r |-> (svc_state == ST_POISON) || (svc_state == ST_CANCEL_ACK)
                      || (svc_state == ST_STALE_COMP) || (svc_state == ST_CANCEL_RESP);
  endproperty

  property p_svc_once;
    @(posedge i_clk) disable iff (!i_rst_n) pick_valid && svc_valid_r |-> (pick_idx != svc_idx_r);
  endproperty

  property p_svc_stable;
    @(posedge i_clk) disable iff (!i_rst_n) svc_valid_r && !svc_done |=> svc_valid_r && $stable(
        svc_idx_r
    );
  endproperty

  property p_fdat_room;
    @(posedge i_clk) disable iff (!i_rst_n) fdat_push |-> !fdat_full;
  endproperty

  property p_rsp_room;
    @(posedge i_clk) disable iff (!i_rst_n) (rsp_drop == '0) && (32'(rsp_count) <= RSP_DEPTH);
  endproperty

  property p_rsp_pushes_admitted;
    @(posedge i_clk) disable iff (!i_rst_n) (rsp_push != '0) |-> rsp_room_r;
  endproperty

  property p_one_write;
    @(posedge i_clk) disable iff (!i_rst_n) !(o_ldat_upd && o_svc_poison);
  endproperty

  property p_ldat_read_ahead;
    @(posedge i_clk) disable iff (!i_rst_n)
      ldat_valid_r |-> (ldat_live_r == (i_wdat_check_live && (i_wdat_check_gen == ldat_r.hdr.gen)))
                       && (ldat_entry_r == i_wdat_check_entry);
  endproperty

  assume_ldat_stable :
  assume property (p_ldat_stable);
  a_fdat_stable :
  assert property (p_fdat_stable);
  a_tx_rsp_stable :
  assert property (p_tx_rsp_stable);
  a_svc_due :
  assert property (p_svc_due);
  a_svc_once :
  assert property (p_svc_once);
  a_svc_stable :
  assert property (p_svc_stable);
  a_fdat_room :
  assert property (p_fdat_room);
  a_rsp_room :
  assert property (p_rsp_room);
  a_rsp_pushes_admitted :
  assert property (p_rsp_pushes_admitted);
  a_one_write :
  assert property (p_one_write);
  a_ldat_read_ahead :
  assert property (p_ldat_read_ahead);

endmodule
