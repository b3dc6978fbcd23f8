module dcb_out_tracker_recv
  import dcb_pkg::*;
  import dcb_out_tracker_pkg::*;
#(
    parameter  int unsigned DEPTH     = 128,
    localparam int unsigned IDX_W     = $clog2(DEPTH),
    localparam int unsigned ACK_IDX_W = $clog2(COMPACK_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // link receive
    input  logic    i_lrsp_valid,
    output logic    o_lrsp_ready,
    input  rx_msg_t i_lrsp,
    input  logic    i_ldat_valid,
    output logic    o_ldat_ready,
    input  rx_dat_t i_ldat,

    // entry table
    input logic         [DEPTH-1:0]              i_live,
    input logic         [DEPTH-1:0]              i_used,
    input entry_state_t [DEPTH-1:0]              i_state,
    input logic         [DEPTH-1:0][  GEN_W-1:0] i_gen,
    input logic         [DEPTH-1:0][NUM_GEN-1:0] i_stale,
    input logic         [DEPTH-1:0][NUM_GEN-1:0] i_cleared,
    input fab_id_t      [DEPTH-1:0]              i_requester,

    // judged link responses
    output logic                 o_lrsp_fire,
    output logic                 o_lrsp_take,
    output logic                 o_lrsp_cancel_ack,
    output logic                 o_lrsp_clear_stale,
    output logic     [IDX_W-1:0] o_lrsp_idx,
    output link_op_e             o_lrsp_opcode,
    output gen_t                 o_lrsp_gen,
    output logic                 o_lrsp_err_valid,
    output err_rec_t             o_lrsp_err,

    // judged link read data
    output logic                 o_ldat_fire,
    output logic                 o_ldat_take,
    output logic                 o_ldat_clear_stale,
    output logic     [IDX_W-1:0] o_ldat_idx,
    output gen_t                 o_ldat_gen,
    output logic                 o_ldat_err_valid,
    output err_rec_t             o_ldat_err,

    // link responses for the local requester
    output logic                 o_link_rsp_valid,
    input  logic                 i_link_rsp_taken,
    output fab_rsp_t             o_link_rsp,
    output logic     [IDX_W-1:0] o_link_rsp_idx,

    // read data to the local requester, and the entry it frees
    output logic                 o_dat_valid,
    input  logic                 i_dat_ready,
    output fab_dat_t             o_dat,
    output logic                 o_dat_taken,
    output logic     [IDX_W-1:0] o_dat_idx,

    // local CompAck, whose idx carries nothing here
    input  logic                         i_ack_valid,
    output logic                         o_ack_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  fab_rsp_t                     i_ack,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                         o_ack_alloc_valid,
    output logic     [    ACK_IDX_W-1:0] o_ack_alloc_entry,
    output logic     [        IDX_W-1:0] o_ack_alloc_from,
    output logic                         o_ack_free_valid,
    output logic     [    ACK_IDX_W-1:0] o_ack_free_entry,
    output logic     [COMPACK_DEPTH-1:0] o_ack_live,

    output logic o_busy
);

  // link response input
  logic lrsp_valid;
  rx_msg_t lrsp;
  logic lrsp_advance;
  logic lrsp_order_hold;
  logic [NUM_STATES-1:0] lrsp_accept;
  logic lrsp_cancel_ack;
  logic lrsp_check_take;
  err_cause_e lrsp_check_cause;
  err_cause_e lrsp_cause;
  logic lrsp_take;
  logic [IDX_W-1:0] lrsp_idx;
  logic link_rsp_valid_r;
  fab_rsp_t link_rsp_r;
  logic [IDX_W-1:0] link_rsp_idx_r;

  // link data input
  logic ldat_valid;
  rx_dat_t ldat;
  logic ldat_advance;
  logic ldat_fire;
  logic ldat_take;
  logic [IDX_W-1:0] ldat_idx;
  logic [NUM_STATES-1:0] ldat_accept;
  logic ldat_check_take;
  err_cause_e ldat_cause;
  logic dat_valid;
  logic dat_taken;
  logic ack_next_valid;
  logic [ACK_IDX_W-1:0] ack_next_idx;

  dcb_skid #(
      .WIDTH($bits(rx_msg_t))
  ) u_lrsp_in (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_lrsp_valid),
      .o_ready(o_lrsp_ready),
      .i_data (i_lrsp),
      .o_valid(lrsp_valid),
      .i_ready(lrsp_advance),
      .o_data (lrsp)
  );

  dcb_skid #(
      .WIDTH($bits(rx_dat_t))
  ) u_ldat_in (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_ldat_valid),
      .o_ready(o_ldat_ready),
      .i_data (i_ldat),
      .o_valid(ldat_valid),
      .i_ready(ldat_advance),
      .o_data (ldat)
  );

  // A CancelAck waits until every data message ahead of it has been judged, so
  // a late CompData always meets its stale mark. The data skid is full when its
  // ready is low, and then holds a second message behind the one at its output.
  assign lrsp_order_hold = lrsp_valid && (lrsp.hdr.opcode == LOP_CANCEL_ACK)
                           && ((ldat_valid && !ldat_advance) || !o_ldat_ready);
  assign lrsp_advance = (!link_rsp_valid_r || i_link_rsp_taken) && !lrsp_order_hold;
  assign o_lrsp_fire = lrsp_valid && lrsp_advance;
  assign lrsp_idx = IDX_W'(lrsp.hdr.tag);

  always_comb begin
    lrsp_accept = '0;
    lrsp_cancel_ack = 1'b0;
    case (lrsp.hdr.opcode)
      LOP_COMP, LOP_COMP_DBID: lrsp_accept[ENT_WRITE] = 1'b1;
      LOP_ERR_RESP: begin
        lrsp_accept[ENT_READ]  = 1'b1;
        lrsp_accept[ENT_WRITE] = 1'b1;
      end
      LOP_CANCEL_ACK: lrsp_cancel_ack = 1'b1;
      default: ;
    endcase
  end

  dcb_out_tracker_check #(
      .DEPTH  (DEPTH),
      .STATE_W(STATE_W)
  ) u_lrsp_check (
      .i_tag        (lrsp.hdr.tag),
      .i_gen        (lrsp.hdr.gen),
      .i_accept     (lrsp_accept),
      .i_cancel_ack (lrsp_cancel_ack),
      .i_live       (i_live),
      .i_used       (i_used),
      .i_state      (i_state),
      .i_gen_table  (i_gen),
      .i_stale      (i_stale),
      .i_cleared    (i_cleared),
      .o_take       (lrsp_check_take),
      .o_clear_stale(o_lrsp_clear_stale),
      .o_cause      (lrsp_check_cause)
  );

  // read data wins when an ErrResp names the same read in the same cycle
  always_comb begin
    lrsp_take  = o_lrsp_fire && lrsp_check_take;
    lrsp_cause = lrsp_check_cause;
    if (lrsp_take && !lrsp_cancel_ack && ldat_take && (lrsp_idx == ldat_idx)) begin
      lrsp_take  = 1'b0;
      lrsp_cause = ERR_DUPLICATE_RESPONSE;
    end
  end

  assign o_lrsp_take = lrsp_take;
  assign o_lrsp_cancel_ack = lrsp_cancel_ack;
  assign o_lrsp_idx = lrsp_idx;
  assign o_lrsp_opcode = lrsp.hdr.opcode;
  assign o_lrsp_gen = lrsp.hdr.gen;
  assign o_lrsp_err_valid = o_lrsp_fire && (lrsp_cause != ERR_NONE);
  assign o_lrsp_err = '{
          cause: lrsp_cause,
          cls: CLS_RSP,
          opcode: lrsp.hdr.opcode,
          tag: lrsp.hdr.tag,
          gen: lrsp.hdr.gen,
          flit_num: lrsp.flit_num
      };

  // link response to the local requester; only CompDBID names its entry
  logic lrsp_dbid;

  assign lrsp_dbid = lrsp.hdr.opcode == LOP_COMP_DBID;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_rsp_valid_r <= 1'b0;
    end else if (lrsp_advance) begin
      link_rsp_valid_r <= lrsp_take && !lrsp_cancel_ack;
    end else if (i_link_rsp_taken) begin
      link_rsp_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (lrsp_advance && lrsp_take) begin
      case (lrsp.hdr.opcode)
        LOP_COMP_DBID: link_rsp_r.opcode <= FRSP_COMP_DBID;
        LOP_ERR_RESP:  link_rsp_r.opcode <= FRSP_ERR_RESP;
        default:       link_rsp_r.opcode <= FRSP_COMP;
      endcase
      link_rsp_r.id  <= i_requester[lrsp_idx];
      link_rsp_r.idx <= lrsp_dbid ? bridge_id(BID_OUT, BID_ENTRY_W'(lrsp_idx)) : '0;
      link_rsp_idx_r <= lrsp_idx;
    end
  end

  assign o_link_rsp_valid = link_rsp_valid_r;
  assign o_link_rsp       = link_rsp_r;
  assign o_link_rsp_idx   = link_rsp_idx_r;

  // link read data
  logic dat_room;

  assign dat_taken        = dat_valid && i_dat_ready;
  assign ldat_advance     = dat_room && ack_next_valid;
  assign ldat_fire        = ldat_valid && ldat_advance;
  assign ldat_idx         = IDX_W'(ldat.hdr.tag);
  assign ldat_take        = ldat_fire && ldat_check_take;

  always_comb begin
    ldat_accept = '0;
    if ((ldat.hdr.opcode == DAT_COMP_DATA_S) || (ldat.hdr.opcode == DAT_COMP_DATA_E)) begin
      ldat_accept[ENT_READ] = 1'b1;
    end
  end

  dcb_out_tracker_check #(
      .DEPTH  (DEPTH),
      .STATE_W(STATE_W)
  ) u_ldat_check (
      .i_tag        (ldat.hdr.tag),
      .i_gen        (ldat.hdr.gen),
      .i_accept     (ldat_accept),
      .i_cancel_ack (1'b0),
      .i_live       (i_live),
      .i_used       (i_used),
      .i_state      (i_state),
      .i_gen_table  (i_gen),
      .i_stale      (i_stale),
      .i_cleared    (i_cleared),
      .o_take       (ldat_check_take),
      .o_clear_stale(o_ldat_clear_stale),
      .o_cause      (ldat_cause)
  );

  assign o_ldat_fire = ldat_fire;
  assign o_ldat_take = ldat_take;
  assign o_ldat_idx = ldat_idx;
  assign o_ldat_gen = ldat.hdr.gen;
  assign o_ldat_err_valid = ldat_fire && (ldat_cause != ERR_NONE);
  assign o_ldat_err = '{
          cause: ldat_cause,
          cls: CLS_DAT,
          opcode: LINK_OP_W'(ldat.hdr.opcode),
          tag: ldat.hdr.tag,
          gen: ldat.hdr.gen,
          flit_num: ldat.flit_num
      };

  // Read data to the local requester, renamed to its CompAck-table entry. The
  // output register has a spare, so link data advances on a registered room and
  // the fabric's ready reaches only the two registers. Both hold entries in
  // delivery, and the one at the output frees when the fabric takes it.
  typedef struct packed {
    fab_dat_t         dat;
    logic [IDX_W-1:0] idx;
  } dat_slot_t;

  dat_slot_t dat_in;
  dat_slot_t dat_out;
  logic      dat_spare_valid;
  dat_slot_t dat_spare;

  always_comb begin
    dat_in.dat.opcode = ldat.hdr.opcode;
    dat_in.dat.id     = i_requester[ldat_idx];
    dat_in.dat.idx    = bridge_id(BID_ACK, BID_ENTRY_W'(ack_next_idx));
    dat_in.dat.poison = ldat.hdr.poison;
    dat_in.dat.data   = ldat.data;
    dat_in.idx        = ldat_idx;
  end

  dcb_skid_spare #(
      .WIDTH($bits(dat_slot_t))
  ) u_dat_out (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (ldat_take),
      .o_ready      (dat_room),
      .i_data       (dat_in),
      .o_valid      (dat_valid),
      .i_ready      (i_dat_ready),
      .o_data       (dat_out),
      .o_spare_valid(dat_spare_valid),
      .o_spare_data (dat_spare)
  );

  assign o_dat_valid = dat_valid;
  assign o_dat       = dat_out.dat;
  assign o_dat_taken = dat_taken;
  assign o_dat_idx   = dat_out.idx;

  // CompAck table, freed from a register of the local CompAck so that the fabric
  // input reaches no table state in its own cycle
  logic ack_valid_r;
  fab_rsp_op_e ack_op_r;
  fab_id_t ack_id_r;
  logic ack_entry_ok;
  logic ack_free;
  logic [ACK_IDX_W-1:0] ack_idx;

  assign o_ack_ready = i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ack_valid_r <= 1'b0;
    else ack_valid_r <= i_ack_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_ack_valid) begin
      ack_op_r <= i_ack.opcode;
      ack_id_r <= i_ack.id;
    end
  end

  assign ack_idx = ACK_IDX_W'(ack_id_r[BID_ENTRY_W-1:0]);
  assign ack_entry_ok = (ack_op_r == FRSP_COMP_ACK)
                        && (ack_id_r[FAB_ID_W-1-:2] == BID_ACK)
                        && (32'(ack_id_r[BID_ENTRY_W-1:0]) < COMPACK_DEPTH)
                        && o_ack_live[ack_idx];
  assign ack_free = ack_valid_r && ack_entry_ok;

  dcb_out_tracker_ack #(
      .DEPTH(COMPACK_DEPTH)
  ) u_ack (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_take      (ldat_take),
      .i_free_valid(ack_free),
      .i_free_idx  (ack_idx),
      .o_next_valid(ack_next_valid),
      .o_next_idx  (ack_next_idx),
      .o_live      (o_ack_live)
  );

  assign o_ack_alloc_valid = ldat_take;
  assign o_ack_alloc_entry = ack_next_idx;
  assign o_ack_alloc_from = ldat_idx;
  assign o_ack_free_valid = ack_free;
  assign o_ack_free_entry = ack_idx;

  assign o_busy = link_rsp_valid_r || dat_valid;

  // assertions
  property p_lrsp_routed;
    @(posedge i_clk) disable iff (!i_rst_n) lrsp_valid |-> (lrsp_accept != '0) || lrsp_cancel_ack;
  endproperty

  property p_ldat_routed;
    @(posedge i_clk) disable iff (!i_rst_n) ldat_valid |-> ldat_accept != '0;
  endproperty

  property p_ack_expected;
    @(posedge i_clk) disable iff (!i_rst_n) ack_valid_r |-> ack_entry_ok;
  endproperty

  property p_deliver_state;
    @(posedge i_clk) disable iff (!i_rst_n) (!dat_valid || (i_state[dat_out.idx] == ENT_DELIVER))
        && (!dat_spare_valid || (i_state[dat_spare.idx] == ENT_DELIVER));
  endproperty

  property p_ack_outstanding;
    @(posedge i_clk) disable iff (!i_rst_n)
        (!dat_valid || o_ack_live[dat_out.dat.idx[ACK_IDX_W-1:0]])
        && (!dat_spare_valid || o_ack_live[dat_spare.dat.idx[ACK_IDX_W-1:0]]);
  endproperty

  property p_dat_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_dat_valid && !i_dat_ready |=> o_dat_valid && $stable(
        o_dat
    );
  endproperty

  property p_link_rsp_once;
    @(posedge i_clk) disable iff (!i_rst_n) i_link_rsp_taken && !(lrsp_advance && lrsp_take)
        |=> !link_rsp_valid_r;
  endproperty

  property p_ready_low_in_reset;
    @(posedge i_clk) !i_rst_n |-> !(o_lrsp_ready || o_ldat_ready || o_ack_ready);
  endproperty

  a_lrsp_routed :
  assert property (p_lrsp_routed);
  a_ldat_routed :
  assert property (p_ldat_routed);
  a_ack_expected :
  assert property (p_ack_expected);
  a_deliver_state :
  assert property (p_deliver_state);
  a_ack_outstanding :
  assert property (p_ack_outstanding);
  a_dat_stable :
  assert property (p_dat_stable);
  a_link_rsp_once :
  assert property (p_link_rsp_once);
  a_ready_low_in_reset :
  assert property (p_ready_low_in_reset);

endmodule
