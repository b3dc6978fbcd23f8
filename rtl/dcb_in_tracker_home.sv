module dcb_in_tracker_home
  import dcb_pkg::*;
  import dcb_in_tracker_pkg::*;
#(
    parameter  int unsigned TRACKER_DEPTH = TRACKER_DEPTH_DEFAULT,
    localparam int unsigned ENTRY_W       = $clog2(TRACKER_DEPTH),
    localparam int unsigned COUNT_W       = $clog2(TRACKER_DEPTH + 1)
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

    // local homes and caches
    input  logic     i_hrsp_valid,
    output logic     o_hrsp_ready,
    input  fab_rsp_t i_hrsp,
    input  logic     i_hdat_valid,
    output logic     o_hdat_ready,
    input  fab_dat_t i_hdat,
    input  logic     i_rsp_room,

    // home answers
    output logic                       o_hrsp_upd,
    output logic         [ENTRY_W-1:0] o_hrsp_idx,
    output entry_state_e               o_hrsp_next,
    output logic                       o_hrsp_home,
    output logic                       o_hrsp_push,
    output msg_hdr_t                   o_hrsp_msg,
    output logic                       o_hdat_upd,
    output logic         [ENTRY_W-1:0] o_hdat_idx,
    output entry_state_e               o_hdat_next,
    output logic                       o_hdat_home,
    output logic                       o_snp_data_valid,

    // link data out and data flits sent
    output logic                       o_tx_dat_valid,
    input  logic                       i_tx_dat_ready,
    output tx_dat_t                    o_tx_dat,
    input  logic                       i_sent_valid,
    input  tx_sent_t                   i_sent,
    output logic                       o_sent_upd,
    output logic         [ENTRY_W-1:0] o_sent_idx,
    output entry_state_e               o_sent_next,
    output logic                       o_sent_clear,

    // CompAck to the home
    output logic                       o_frsp_valid,
    input  logic                       i_frsp_ready,
    output fab_rsp_t                   o_frsp,
    output logic                       o_cack_upd,
    output logic         [ENTRY_W-1:0] o_cack_idx,
    output entry_state_e               o_cack_next,

    // faults of home responses, home data and sent flits
    output logic     [2:0] o_err_valid,
    output err_rec_t [2:0] o_err,

    output logic o_idle
);

  localparam int unsigned DAT_DEPTH = 2;
  localparam int unsigned DAT_CNT_W = $clog2(DAT_DEPTH + 1);
  localparam int unsigned ACK_PUSHES = 2;

  // home and snoop responses
  bridge_id_t   hrsp_id;
  logic         hrsp_in_range;
  entry_state_e hrsp_state;
  entry_kind_e  hrsp_kind;
  logic         hrsp_cancel;
  logic         hrsp_fire;
  logic         hrsp_take;
  logic         hrsp_push;
  logic         hrsp_home;
  link_op_e     hrsp_op;
  entry_state_e hrsp_next;

  assign hrsp_id       = bridge_id_t'(i_hrsp.id);
  assign hrsp_in_range = (hrsp_id.unit == BID_IN) && (32'(hrsp_id.entry) < TRACKER_DEPTH);
  assign o_hrsp_idx    = ENTRY_W'(hrsp_id.entry);
  assign hrsp_state    = i_state[o_hrsp_idx];
  assign hrsp_kind     = i_kind[o_hrsp_idx];
  assign hrsp_cancel   = i_cancel[o_hrsp_idx];

  assign o_hrsp_ready  = i_rst_n && i_rsp_room;
  assign hrsp_fire     = i_hrsp_valid && o_hrsp_ready;

  always_comb begin
    hrsp_take = 1'b0;
    hrsp_push = 1'b1;
    hrsp_home = 1'b0;
    hrsp_next = ST_FREE;
    hrsp_op   = LOP_COMP;
    if (hrsp_in_range && (hrsp_state == ST_LOCAL)) begin
      case (i_hrsp.opcode)
        FRSP_COMP: begin
          hrsp_take = hrsp_kind == KIND_WRITE_BACK;
          hrsp_op   = hrsp_cancel ? LOP_CANCEL_ACK : LOP_COMP;
        end
        FRSP_COMP_DBID: begin
          hrsp_take = hrsp_kind == KIND_WRITE_BACK;
          hrsp_home = 1'b1;
          hrsp_push = !hrsp_cancel;
          hrsp_next = hrsp_cancel ? ST_POISON : ST_WDATA;
          hrsp_op   = LOP_COMP_DBID;
        end
        FRSP_ERR_RESP: begin
          hrsp_take = !kind_snoop(hrsp_kind);
          hrsp_op   = hrsp_cancel ? LOP_CANCEL_ACK : LOP_ERR_RESP;
        end
        // A cancelled snoop still sends its dataless result, so that the snooper can tell
        // it from lost data. The SnpCancelAck follows from the service register.
        FRSP_SNP_RESP_I: begin
          hrsp_take = kind_snoop(hrsp_kind);
          hrsp_next = hrsp_cancel ? ST_CANCEL_ACK : ST_FREE;
          hrsp_op   = LOP_SNP_RESP_I;
        end
        FRSP_SNP_RESP_S: begin
          hrsp_take = kind_snoop(hrsp_kind);
          hrsp_next = hrsp_cancel ? ST_CANCEL_ACK : ST_FREE;
          hrsp_op   = LOP_SNP_RESP_S;
        end
        default: hrsp_take = 1'b0;
      endcase
    end
    // A WriteBack that held the line E removes it from the filter before it frees. A Comp
    // leaves the entry alone, because the snoop the home ordered first has already set it.
    if ((hrsp_next == ST_FREE) && i_held[o_hrsp_idx] && (i_hrsp.opcode != FRSP_COMP)) begin
      hrsp_next = ST_REMOVE;
    end
  end

  assign o_hrsp_upd = hrsp_fire && hrsp_take;
  assign o_hrsp_next = hrsp_next;
  assign o_hrsp_home = hrsp_home;
  assign o_hrsp_push = o_hrsp_upd && hrsp_push;
  assign o_hrsp_msg = '{
          opcode: hrsp_op,
          shared: 1'b0,
          tag: i_tag[o_hrsp_idx],
          gen: i_gen[o_hrsp_idx],
          addr: '0
      };

  // home read data and snoop data
  bridge_id_t   hdat_id;
  logic         hdat_in_range;
  entry_state_e hdat_state;
  entry_kind_e  hdat_kind;
  logic         hdat_cancel;
  logic         hdat_fire;
  logic         hdat_clash;
  logic         hdat_take;
  logic         hdat_send;
  logic         hdat_home;
  dat_op_e      hdat_op;
  entry_state_e hdat_next;
  logic         dat_full;
  tx_dat_t      hdat_tx;

  assign hdat_id       = bridge_id_t'(i_hdat.id);
  assign hdat_in_range = (hdat_id.unit == BID_IN) && (32'(hdat_id.entry) < TRACKER_DEPTH);
  assign o_hdat_idx    = ENTRY_W'(hdat_id.entry);
  assign hdat_state    = i_state[o_hdat_idx];
  assign hdat_kind     = i_kind[o_hdat_idx];
  assign hdat_cancel   = i_cancel[o_hdat_idx];
  assign o_hdat_ready  = i_rst_n && !dat_full;
  assign hdat_fire     = i_hdat_valid && o_hdat_ready;

  // a home that answers one request on both channels in one cycle loses the data
  assign hdat_clash    = hrsp_fire && (o_hrsp_idx == o_hdat_idx);

  always_comb begin
    hdat_take = 1'b0;
    hdat_send = 1'b0;
    hdat_home = 1'b0;
    hdat_next = ST_SENDING;
    hdat_op   = i_hdat.opcode;
    if (hdat_in_range && (hdat_state == ST_LOCAL) && !hdat_clash) begin
      if (kind_read(
              hdat_kind
          ) && ((i_hdat.opcode == DAT_COMP_DATA_S) || (i_hdat.opcode == DAT_COMP_DATA_E))) begin
        // ReadShared is granted S on the link whatever the home granted
        hdat_take = 1'b1;
        hdat_home = 1'b1;
        hdat_send = !hdat_cancel;
        hdat_next = hdat_cancel ? ST_COMPACK : ST_SENDING;
        hdat_op   = (hdat_kind == KIND_READ_SHARED) ? DAT_COMP_DATA_S : DAT_COMP_DATA_E;
      end
      if (kind_snoop(
              hdat_kind
          ) && ((i_hdat.opcode == DAT_SNP_DATA_I) || (i_hdat.opcode == DAT_SNP_DATA_S))) begin
        // A cancelled snoop still sends its data, because it can be the only copy of a
        // dirty line. The SnpCancelAck follows once the data flit has left.
        hdat_take = 1'b1;
        hdat_send = 1'b1;
        hdat_next = ST_SENDING;
      end
    end
  end

  assign o_hdat_upd = hdat_fire && hdat_take;
  assign o_hdat_next = hdat_next;
  assign o_hdat_home = hdat_home;

  // snoop data ends a WriteBack of the line that still waits unsent
  assign o_snp_data_valid = o_hdat_upd && kind_snoop(hdat_kind);

  assign hdat_tx = '{
          hdr: '{
              opcode: hdat_op,
              tag: i_tag[o_hdat_idx],
              gen: i_gen[o_hdat_idx],
              poison: i_hdat.poison
          },
          handle: HANDLE_W'(o_hdat_idx),
          data: i_hdat.data
      };

  // link data out
  logic                 dat_empty;
  logic [DAT_CNT_W-1:0] dat_count;

  dcb_fifo #(
      .DEPTH(DAT_DEPTH),
      .WIDTH($bits(tx_dat_t))
  ) u_tx_dat (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (o_hdat_upd && hdat_send),
      .i_push_data(hdat_tx),
      .o_full     (dat_full),
      .i_pop      (o_tx_dat_valid && i_tx_dat_ready),
      .o_pop_data (o_tx_dat),
      .o_empty    (dat_empty),
      .o_count    (dat_count)
  );

  assign o_tx_dat_valid = !dat_empty;

  // Data flits sent. The report is registered first, because link transmit
  // drives it from logic.
  logic        sent_valid_r;
  handle_t     sent_handle_r;
  logic        sent_in_range;
  entry_kind_e sent_kind;
  logic        sent_cancel;
  logic        sent_read;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) sent_valid_r <= 1'b0;
    else sent_valid_r <= i_sent_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_sent_valid) sent_handle_r <= i_sent.handle;
  end

  assign sent_in_range = 32'(sent_handle_r) < TRACKER_DEPTH;
  assign o_sent_idx    = ENTRY_W'(sent_handle_r);
  assign sent_kind     = i_kind[o_sent_idx];
  assign sent_cancel   = i_cancel[o_sent_idx];
  assign o_sent_upd    = sent_valid_r && sent_in_range && (i_state[o_sent_idx] == ST_SENDING);
  assign sent_read     = kind_read(sent_kind);
  assign o_sent_clear  = o_sent_upd && !sent_cancel && i_mapped[o_sent_idx];

  always_comb begin
    if (sent_read) o_sent_next = ST_COMPACK;
    else if (sent_cancel) o_sent_next = ST_CANCEL_ACK;
    else o_sent_next = ST_FREE;
  end

  // CompAck queue, one slot per entry so it never fills
  logic     [ACK_PUSHES-1:0]              cack_push;
  logic     [ACK_PUSHES-1:0][ENTRY_W-1:0] cack_push_idx;
  logic     [ACK_PUSHES-1:0]              cack_drop;
  logic                                   cack_empty;
  logic     [   COUNT_W-1:0]              cack_count;
  logic                                   frsp_valid_r;
  fab_rsp_t                               frsp_r;

  assign cack_push     = {o_hdat_upd && (hdat_next == ST_COMPACK), o_sent_upd && sent_read};
  assign cack_push_idx = {o_hdat_idx, o_sent_idx};

  dcb_in_tracker_queue #(
      .DEPTH (TRACKER_DEPTH),
      .WIDTH (ENTRY_W),
      .PUSHES(ACK_PUSHES)
  ) u_cack (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (cack_push),
      .i_push_data(cack_push_idx),
      .o_drop     (cack_drop),
      .i_pop      (o_cack_upd),
      .o_pop_data (o_cack_idx),
      .o_empty    (cack_empty),
      .o_count    (cack_count)
  );

  assign o_cack_upd  = !cack_empty && (!frsp_valid_r || i_frsp_ready);
  assign o_cack_next = i_cancel[o_cack_idx] ? ST_CANCEL_ACK : ST_FREE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) frsp_valid_r <= 1'b0;
    else if (!frsp_valid_r || i_frsp_ready) frsp_valid_r <= !cack_empty;
  end

  always_ff @(posedge i_clk) begin
    if (o_cack_upd) begin
      frsp_r <= '{
          opcode: FRSP_COMP_ACK,
          id: i_home[o_cack_idx],
          idx: '0
      };
    end
  end

  assign o_frsp_valid = frsp_valid_r;
  assign o_frsp = frsp_r;

  assign o_idle = dat_empty && cack_empty && !frsp_valid_r;

  // faults seen on the fabric side carry the entry's far tag and no flit number
  assign o_err_valid = {
    sent_valid_r && !o_sent_upd, hdat_fire && !hdat_take, hrsp_fire && !hrsp_take
  };
  assign o_err[0] = '{
          cause: answer_cause(hrsp_in_range, hrsp_state),
          cls: CLS_RSP,
          opcode: LINK_OP_W'(i_hrsp.opcode),
          tag: i_tag[o_hrsp_idx],
          gen: i_gen[o_hrsp_idx],
          flit_num: '0
      };
  assign o_err[1] = '{
          cause: answer_cause(hdat_in_range, hdat_state),
          cls: CLS_DAT,
          opcode: LINK_OP_W'(i_hdat.opcode),
          tag: i_tag[o_hdat_idx],
          gen: i_gen[o_hdat_idx],
          flit_num: '0
      };
  assign o_err[2] = '{
          cause: answer_cause(sent_in_range, i_state[o_sent_idx]),
          cls: CLS_DAT,
          opcode: '0,
          tag: i_tag[o_sent_idx],
          gen: i_gen[o_sent_idx],
          flit_num: '0
      };

  // assertions
  property p_hrsp_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_hrsp_valid && !o_hrsp_ready |=> i_hrsp_valid && $stable(
        i_hrsp
    );
  endproperty

  property p_hdat_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_hdat_valid && !o_hdat_ready |=> i_hdat_valid && $stable(
        i_hdat
    );
  endproperty

  property p_frsp_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_frsp_valid && !i_frsp_ready |=> o_frsp_valid && $stable(
        o_frsp
    );
  endproperty

  property p_tx_dat_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_tx_dat_valid && !i_tx_dat_ready |=> o_tx_dat_valid && $stable(
        o_tx_dat
    );
  endproperty

  property p_sent_source;
    @(posedge i_clk) disable iff (!i_rst_n) i_sent_valid |-> (i_sent.src == SRC_IN);
  endproperty

  property p_cack_queue;
    @(posedge i_clk) disable iff (!i_rst_n) (cack_drop == '0) && (32'(cack_count) <= TRACKER_DEPTH);
  endproperty

  property p_dat_bound;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(dat_count) <= DAT_DEPTH;
  endproperty

  property p_answers_apart;
    @(posedge i_clk) disable iff (!i_rst_n)
      !(o_hrsp_upd && o_hdat_upd && (o_hrsp_idx == o_hdat_idx))
      && !(o_hrsp_upd && o_sent_upd && (o_hrsp_idx == o_sent_idx))
      && !(o_hdat_upd && o_sent_upd && (o_hdat_idx == o_sent_idx));
  endproperty

  assume_hrsp_stable :
  assume property (p_hrsp_stable);
  assume_hdat_stable :
  assume property (p_hdat_stable);
  a_frsp_stable :
  assert property (p_frsp_stable);
  a_tx_dat_stable :
  assert property (p_tx_dat_stable);
  assume_sent_source :
  assume property (p_sent_source);
  a_cack_queue :
  assert property (p_cack_queue);
  a_dat_bound :
  assert property (p_dat_bound);
  a_answers_apart :
  assert property (p_answers_apart);

endmodule
