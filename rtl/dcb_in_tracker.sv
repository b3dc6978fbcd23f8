module dcb_in_tracker
  import dcb_pkg::*;
  import dcb_conflict_pkg::*;
  import dcb_filter_pkg::*;
#(
    parameter  int unsigned TRACKER_DEPTH = TRACKER_DEPTH_DEFAULT,
    parameter  int unsigned LINE_W        = LINE_MAX_W,
    parameter  int unsigned SNOOP_FLOOR   = IN_SNOOP_FLOOR_DEFAULT,
    localparam int unsigned ENTRY_W       = $clog2(TRACKER_DEPTH),
    localparam int unsigned COUNT_W       = $clog2(TRACKER_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // far requests, snoops and write data
    input  logic    i_lreq_valid,
    output logic    o_lreq_ready,
    input  rx_msg_t i_lreq,
    input  logic    i_lsnp_valid,
    output logic    o_lsnp_ready,
    input  rx_msg_t i_lsnp,
    input  logic    i_ldat_valid,
    output logic    o_ldat_ready,
    input  rx_dat_t i_ldat,

    // local fabric out
    output logic     o_freq_valid,
    input  logic     i_freq_ready,
    output fab_req_t o_freq,
    output logic     o_fsnp_valid,
    input  logic     i_fsnp_ready,
    output fab_snp_t o_fsnp,
    output logic     o_frsp_valid,
    input  logic     i_frsp_ready,
    output fab_rsp_t o_frsp,
    output logic     o_fdat_valid,
    input  logic     i_fdat_ready,
    output fab_dat_t o_fdat,

    // local homes and caches
    input  logic     i_hrsp_valid,
    output logic     o_hrsp_ready,
    input  fab_rsp_t i_hrsp,
    input  logic     i_hdat_valid,
    output logic     o_hdat_ready,
    input  fab_dat_t i_hdat,

    // link transmit
    output logic     o_tx_rsp_valid,
    input  logic     i_tx_rsp_ready,
    output msg_hdr_t o_tx_rsp,
    output logic     o_tx_dat_valid,
    input  logic     i_tx_dat_ready,
    output tx_dat_t  o_tx_dat,
    input  logic     i_sent_valid,
    input  tx_sent_t i_sent,

    // conflict lookup, port B
    output logic                           o_look_valid,
    input  logic                           i_look_ready,
    output logic       [      ENTRY_W-1:0] o_look_entry,
    output logic                           o_look_snoop,
    output logic       [       LINE_W-1:0] o_look_addr,
    output logic                           o_look_room_req,
    output logic                           o_look_room_snp,
    input  logic                           i_look_res_valid,
    input  look_kind_e                     i_look_res_kind,
    input  logic       [      ENTRY_W-1:0] i_look_res_entry,
    input  outcome_e                       i_look_res_outcome,
    input  logic       [       LINE_W-1:0] i_look_res_addr,
    output logic       [TRACKER_DEPTH-1:0] o_look_free,
    output logic       [TRACKER_DEPTH-1:0] o_look_answered,
    output logic                           o_look_snp_data_valid,
    output logic       [      ENTRY_W-1:0] o_look_snp_data_entry,

    // lines of entries, kept by the conflict unit
    output logic [1:0][ENTRY_W-1:0] o_line_rd_entry,
    input  logic [1:0][ LINE_W-1:0] i_line_rd_addr,

    // remote filter
    output logic      o_far_valid,
    input  logic      i_far_ready,
    output far_req_t  o_far,
    input  logic      i_far_res_valid,
    input  far_res_t  i_far_res,
    input  set_idx_t  i_pin_set,
    output way_mask_t o_pin_ways,
    input  logic      i_go_valid,
    input  in_idx_t   i_go_entry,
    input  logic      i_wake,

    // containment
    output logic                      o_start_valid,
    output logic        [ENTRY_W-1:0] o_start_idx,
    output logic        [        1:0] o_stop_valid,
    output logic [1:0]  [ENTRY_W-1:0] o_stop_idx,
    input  logic                      i_expire_valid,
    input  logic        [ENTRY_W-1:0] i_expire_idx,
    input  logic                      i_drain,
    input  logic                      i_hold,
    output logic                      o_drained,
    output logic                      o_idle,
    output logic        [COUNT_W-1:0] o_busy,

    output logic     o_err_valid,
    output err_rec_t o_err
);

  localparam int unsigned DAT_DEPTH = 2;
  localparam int unsigned RSP_DEPTH = 4;
  localparam int unsigned ERR_DEPTH = 8;
  localparam int unsigned NUM_ENDS = 2;
  localparam int unsigned NUM_CLEARS = 4;
  localparam int unsigned NUM_ERR_SRC = 5;
  localparam int unsigned ACK_PUSHES = 2;
  localparam int unsigned DAT_CNT_W = $clog2(DAT_DEPTH + 1);
  localparam int unsigned RSP_CNT_W = $clog2(RSP_DEPTH + 1);
  localparam int unsigned ERR_CNT_W = $clog2(ERR_DEPTH + 1);

  typedef enum logic [4:0] {
    ST_FREE,
    ST_LOOKUP,
    ST_LOCAL,
    ST_SENDING,
    ST_WDATA,
    ST_WRITING,
    ST_COMPACK,
    ST_POISON,
    ST_CANCEL_ACK,
    ST_FILTER,
    ST_FILTER_WAIT,
    ST_RETRY,
    ST_SNOOP_WAIT,
    ST_ISSUE,
    ST_STALE_COMP,
    ST_REMOVE,
    ST_REMOVE_WAIT
  } entry_state_e;

  typedef enum logic [2:0] {
    KIND_READ_SHARED,
    KIND_READ_UNIQUE,
    KIND_WRITE_BACK,
    KIND_SNP_SHARED,
    KIND_SNP_UNIQUE
  } entry_kind_e;

  typedef struct packed {
    logic [ENTRY_W-1:0] entry;
    fab_dat_t dat;
  } fdat_slot_t;

  function automatic logic kind_snoop(input entry_kind_e kind);
    return (kind == KIND_SNP_SHARED) || (kind == KIND_SNP_UNIQUE);
  endfunction

  function automatic logic kind_read(input entry_kind_e kind);
    return (kind == KIND_READ_SHARED) || (kind == KIND_READ_UNIQUE);
  endfunction

  function automatic entry_kind_e op_kind(input link_op_e opcode);
    case (opcode)
      LOP_READ_UNIQUE: return KIND_READ_UNIQUE;
      LOP_WRITE_BACK:  return KIND_WRITE_BACK;
      LOP_SNP_SHARED:  return KIND_SNP_SHARED;
      LOP_SNP_UNIQUE:  return KIND_SNP_UNIQUE;
      default:         return KIND_READ_SHARED;
    endcase
  endfunction

  // entry table
  entry_state_e [TRACKER_DEPTH-1:0] state_r;
  entry_state_e [TRACKER_DEPTH-1:0] state_nxt;
  entry_state_e [TRACKER_DEPTH-1:0] state_done;
  entry_kind_e  [TRACKER_DEPTH-1:0] kind_r;
  ltag_t        [TRACKER_DEPTH-1:0] tag_r;
  gen_t         [TRACKER_DEPTH-1:0] gen_r;
  fab_id_t      [TRACKER_DEPTH-1:0] home_r;
  logic         [TRACKER_DEPTH-1:0] cancel_r;
  logic         [TRACKER_DEPTH-1:0] cancel_nxt;
  logic         [TRACKER_DEPTH-1:0] mapped_r;
  logic         [TRACKER_DEPTH-1:0] mapped_nxt;
  logic         [      COUNT_W-1:0] free_count_r;

  logic         [TRACKER_DEPTH-1:0] free_vec;
  logic         [TRACKER_DEPTH-1:0] due_vec;

  always_comb begin
    for (int e = 0; e < TRACKER_DEPTH; e++) begin
      free_vec[e] = state_r[e] == ST_FREE;
      due_vec[e]  = (state_r[e] == ST_POISON) || (state_r[e] == ST_CANCEL_ACK)
                    || (state_r[e] == ST_STALE_COMP);
    end
  end

  // free entry offer and cancel work
  logic               free_valid;
  logic [ENTRY_W-1:0] free_idx;
  logic               svc_valid;
  logic [ENTRY_W-1:0] svc_idx;

  dcb_pick_staged #(
      .DEPTH(TRACKER_DEPTH)
  ) u_free_pick (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_bits (free_vec),
      .o_valid(free_valid),
      .o_idx  (free_idx)
  );

  dcb_pick_staged #(
      .DEPTH(TRACKER_DEPTH)
  ) u_svc_pick (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_bits (due_vec),
      .o_valid(svc_valid),
      .o_idx  (svc_idx)
  );

  // output queue state used before the queues
  logic         rsp_full;
  logic         dat_full;
  logic         fdat_full;

  // cancel work: poisoned write or cancel answer
  entry_state_e svc_state;
  logic         svc_ack;
  logic         svc_poison;
  msg_hdr_t     svc_msg;
  fdat_slot_t   svc_fdat;

  // a far WriteBack of a line not held E is answered Comp, or CancelAck once cancelled
  logic svc_comp;

  assign svc_state = state_r[svc_idx];
  assign svc_comp = (svc_state == ST_STALE_COMP) && !cancel_r[svc_idx];
  assign svc_ack = svc_valid && ((svc_state == ST_CANCEL_ACK) || (svc_state == ST_STALE_COMP))
                   && !rsp_full;
  assign svc_poison = svc_valid && (svc_state == ST_POISON) && !fdat_full;
  assign svc_msg = '{
          opcode: svc_comp ? LOP_COMP :
                  (kind_snoop(kind_r[svc_idx]) ? LOP_SNP_CANCEL_ACK : LOP_CANCEL_ACK),
          shared: 1'b0,
          tag: tag_r[svc_idx],
          gen: gen_r[svc_idx],
          addr: '0
      };
  assign svc_fdat = '{
          entry: svc_idx,
          dat: '{
              opcode: DAT_WRITE_DATA,
              id: home_r[svc_idx],
              idx: bridge_id(BID_IN, BID_ENTRY_W'(svc_idx)),
              poison: '1,
              data: '0
          }
      };

  // allocation front end
  logic                                      alloc_valid;
  link_op_e                                  alloc_op;
  ltag_t                                     alloc_tag;
  gen_t                                      alloc_gen;
  logic                                      mark_valid;
  logic        [   ENTRY_W-1:0]              mark_entry;
  logic                                      ack_busy;
  logic                                      ack_valid;
  msg_hdr_t                                  ack_msg;
  logic        [  NUM_ENDS-1:0]              end_valid;
  logic        [  NUM_ENDS-1:0][ENTRY_W-1:0] end_entry;
  logic        [NUM_CLEARS-1:0]              clear_valid;
  logic        [NUM_CLEARS-1:0]              clear_snoop;
  ltag_t       [NUM_CLEARS-1:0]              clear_tag;
  logic                                      wdat_live;
  gen_t                                      wdat_gen;
  logic        [   ENTRY_W-1:0]              wdat_entry;
  logic                                      alloc_err_valid;
  err_rec_t                                  alloc_err;
  logic                                      issue;
  logic                                      issue_far;
  logic                                      issue_snp;
  logic        [   ENTRY_W-1:0]              issue_idx;
  entry_kind_e                               issue_kind;
  logic                                      iq_pop;
  logic        [   ENTRY_W-1:0]              iq_head;
  fab_req_op_e                               iq_op;
  logic                                      room_req;
  logic                                      alloc_idle;

  dcb_in_tracker_alloc #(
      .TRACKER_DEPTH(TRACKER_DEPTH),
      .LINE_W       (LINE_W),
      .SNOOP_FLOOR  (SNOOP_FLOOR),
      .NUM_ENDS     (NUM_ENDS),
      .NUM_CLEARS   (NUM_CLEARS)
  ) u_alloc (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_lreq_valid     (i_lreq_valid),
      .o_lreq_ready     (o_lreq_ready),
      .i_lreq           (i_lreq),
      .i_lsnp_valid     (i_lsnp_valid),
      .o_lsnp_ready     (o_lsnp_ready),
      .i_lsnp           (i_lsnp),
      .i_hold           (i_hold),
      .o_freq_valid     (o_freq_valid),
      .i_freq_ready     (i_freq_ready),
      .o_freq           (o_freq),
      .o_fsnp_valid     (o_fsnp_valid),
      .i_fsnp_ready     (i_fsnp_ready),
      .o_fsnp           (o_fsnp),
      .i_free_valid     (free_valid),
      .i_free_idx       (free_idx),
      .i_free_count     (free_count_r),
      .o_alloc_valid    (alloc_valid),
      .o_alloc_op       (alloc_op),
      .o_alloc_tag      (alloc_tag),
      .o_alloc_gen      (alloc_gen),
      .o_look_valid     (o_look_valid),
      .i_look_ready     (i_look_ready),
      .o_look_snoop     (o_look_snoop),
      .o_look_addr      (o_look_addr),
      .i_issue_req_valid(iq_pop),
      .i_issue_req_op   (iq_op),
      .i_issue_req_entry(iq_head),
      .i_issue_req_addr (i_line_rd_addr[1]),
      .i_issue_snp_valid(issue_snp),
      .i_issue_snp_op   ((issue_kind == KIND_SNP_UNIQUE) ? FSNP_UNIQUE : FSNP_SHARED),
      .i_issue_snp_entry(issue_idx),
      .i_issue_snp_addr (i_look_res_addr),
      .o_room_req       (room_req),
      .o_room_snp       (o_look_room_snp),
      .o_idle           (alloc_idle),
      .o_mark_valid     (mark_valid),
      .o_mark_entry     (mark_entry),
      .i_ack_room       (!rsp_full && !svc_ack),
      .o_ack_busy       (ack_busy),
      .o_ack_valid      (ack_valid),
      .o_ack            (ack_msg),
      .i_end_valid      (end_valid),
      .i_end_entry      (end_entry),
      .i_clear_valid    (clear_valid),
      .i_clear_snoop    (clear_snoop),
      .i_clear_tag      (clear_tag),
      .i_wdat_tag       (i_ldat.hdr.tag),
      .o_wdat_live      (wdat_live),
      .o_wdat_gen       (wdat_gen),
      .o_wdat_entry     (wdat_entry),
      .o_err_valid      (alloc_err_valid),
      .o_err            (alloc_err)
  );

  assign o_look_entry = free_idx;

  // far requests wait for the filter, not for room in the request queue
  assign o_look_room_req = 1'b1;

  // lookup result: a clear snoop is issued, a clear request goes to the filter,
  // and a waiting entry stays in lookup
  assign issue      = i_look_res_valid && (i_look_res_outcome == OUTCOME_PROCEED)
                      && ((i_look_res_kind == LOOK_FAR_REQ) || (i_look_res_kind == LOOK_FAR_SNP));
  assign issue_idx = i_look_res_entry;
  assign issue_kind = kind_r[issue_idx];
  assign issue_far = issue && !kind_snoop(issue_kind);
  assign issue_snp = issue && kind_snoop(issue_kind);

  // filter requests and results, and local requests in filter order
  logic                                   flt_load;
  logic                     [ENTRY_W-1:0] flt_idx;
  logic                                   fres_valid;
  logic                     [ENTRY_W-1:0] fres_idx;
  far_outcome_e                           fres_outcome;
  entry_state_e                           fres_next;
  logic                                   go_take;
  logic                     [ENTRY_W-1:0] go_idx;
  logic                                   retry_wake_r;
  logic                                   freed_any;
  logic                                   flt_idle;
  logic               [TRACKER_DEPTH-1:0] held_r;
  logic               [TRACKER_DEPTH-1:0] flt_due_vec;
  logic               [TRACKER_DEPTH-1:0] flt_wait_vec;
  logic               [TRACKER_DEPTH-1:0] snoop_wait_vec;
  logic               [TRACKER_DEPTH-1:0] freeing_vec;
  far_op_e            [TRACKER_DEPTH-1:0] flt_op_vec;

  always_comb begin
    for (int e = 0; e < TRACKER_DEPTH; e++) begin
      flt_due_vec[e]    = (state_r[e] == ST_FILTER) || (state_r[e] == ST_REMOVE);
      flt_wait_vec[e]   = (state_r[e] == ST_FILTER_WAIT) || (state_r[e] == ST_REMOVE_WAIT);
      snoop_wait_vec[e] = state_r[e] == ST_SNOOP_WAIT;
      if (state_r[e] == ST_REMOVE) flt_op_vec[e] = FOP_REMOVE;
      else if (kind_r[e] == KIND_READ_SHARED) flt_op_vec[e] = FOP_READ_SHARED;
      else if (kind_r[e] == KIND_READ_UNIQUE) flt_op_vec[e] = FOP_READ_UNIQUE;
      else flt_op_vec[e] = FOP_WRITE_CHECK;
    end
  end

  always_comb begin
    for (int e = 0; e < TRACKER_DEPTH; e++) freeing_vec[e] = state_nxt[e] == ST_FREE;
  end

  dcb_in_tracker_filter #(
      .TRACKER_DEPTH(TRACKER_DEPTH),
      .LINE_W       (LINE_W)
  ) u_filter (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_due          (flt_due_vec),
      .i_op           (flt_op_vec),
      .i_waiting      (flt_wait_vec),
      .i_snooping     (snoop_wait_vec),
      .i_freeing      (freeing_vec),
      .i_freed_any    (freed_any),
      .o_line_rd_entry(o_line_rd_entry[0]),
      .i_line_rd_addr (i_line_rd_addr[0]),
      .o_far_valid    (o_far_valid),
      .i_far_ready    (i_far_ready),
      .o_far          (o_far),
      .i_far_res_valid(i_far_res_valid),
      .i_far_res      (i_far_res),
      .i_pin_set      (i_pin_set),
      .o_pin_ways     (o_pin_ways),
      .i_go_valid     (i_go_valid),
      .i_go_entry     (i_go_entry),
      .i_wake         (i_wake),
      .o_load         (flt_load),
      .o_load_idx     (flt_idx),
      .o_res_valid    (fres_valid),
      .o_res_idx      (fres_idx),
      .o_res_outcome  (fres_outcome),
      .o_go_take      (go_take),
      .o_go_idx       (go_idx),
      .o_retry_wake   (retry_wake_r),
      .o_held         (held_r),
      .i_issue_room   (room_req),
      .o_issue_valid  (iq_pop),
      .o_issue_idx    (iq_head),
      .o_idle         (flt_idle)
  );

  assign o_line_rd_entry[1] = iq_head;

  always_comb begin
    case (fres_outcome)
      FRES_GO, FRES_HELD_E: fres_next = ST_ISSUE;
      FRES_SNOOP:           fres_next = ST_SNOOP_WAIT;
      FRES_NOT_E:           fres_next = ST_STALE_COMP;
      FRES_REMOVED:         fres_next = ST_FREE;
      default: fres_next = (state_r[fres_idx] == ST_REMOVE_WAIT) ? ST_REMOVE : ST_RETRY;
    endcase
  end

  always_comb begin
    case (kind_r[iq_head])
      KIND_READ_UNIQUE: iq_op = FREQ_READ_UNIQUE;
      KIND_WRITE_BACK:  iq_op = FREQ_WRITE_BACK;
      default:          iq_op = FREQ_READ_SHARED;
    endcase
  end

  // home and snoop responses
  bridge_id_t                 hrsp_id;
  logic                       hrsp_in_range;
  logic         [ENTRY_W-1:0] hrsp_idx;
  entry_state_e               hrsp_state;
  entry_kind_e                hrsp_kind;
  logic                       hrsp_cancel;
  logic                       hrsp_fire;
  logic                       hrsp_take;
  logic                       hrsp_push;
  logic                       hrsp_home;
  link_op_e                   hrsp_op;
  entry_state_e               hrsp_next;
  logic                       hrsp_upd;
  logic                       hrsp_free;
  logic                       hrsp_end;
  msg_hdr_t                   hrsp_msg;

  assign hrsp_id       = bridge_id_t'(i_hrsp.id);
  assign hrsp_in_range = (hrsp_id.unit == BID_IN) && (32'(hrsp_id.entry) < TRACKER_DEPTH);
  assign hrsp_idx      = ENTRY_W'(hrsp_id.entry);
  assign hrsp_state    = state_r[hrsp_idx];
  assign hrsp_kind     = kind_r[hrsp_idx];
  assign hrsp_cancel   = cancel_r[hrsp_idx];

  // a cancel answered this cycle owns the response queue input
  assign o_hrsp_ready  = i_rst_n && !rsp_full && !svc_ack && !ack_busy;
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
        FRSP_SNP_RESP_I: begin
          hrsp_take = kind_snoop(hrsp_kind);
          hrsp_op   = hrsp_cancel ? LOP_SNP_CANCEL_ACK : LOP_SNP_RESP_I;
        end
        FRSP_SNP_RESP_S: begin
          hrsp_take = kind_snoop(hrsp_kind);
          hrsp_op   = hrsp_cancel ? LOP_SNP_CANCEL_ACK : LOP_SNP_RESP_S;
        end
        default: hrsp_take = 1'b0;
      endcase
    end
    // a WriteBack that held the line E removes it from the filter before it frees
    if ((hrsp_next == ST_FREE) && held_r[hrsp_idx]) hrsp_next = ST_REMOVE;
  end

  assign hrsp_upd = hrsp_fire && hrsp_take;
  assign hrsp_free = hrsp_upd && (hrsp_next == ST_FREE);
  assign hrsp_end = hrsp_upd && ((hrsp_next == ST_FREE) || (hrsp_next == ST_REMOVE));
  assign hrsp_msg = '{
          opcode: hrsp_op,
          shared: 1'b0,
          tag: tag_r[hrsp_idx],
          gen: gen_r[hrsp_idx],
          addr: '0
      };

  // home read data and snoop data
  bridge_id_t                 hdat_id;
  logic                       hdat_in_range;
  logic         [ENTRY_W-1:0] hdat_idx;
  entry_state_e               hdat_state;
  entry_kind_e                hdat_kind;
  logic                       hdat_cancel;
  logic                       hdat_fire;
  logic                       hdat_clash;
  logic                       hdat_take;
  logic                       hdat_send;
  logic                       hdat_home;
  dat_op_e                    hdat_op;
  entry_state_e               hdat_next;
  logic                       hdat_upd;
  tx_dat_t                    hdat_tx;

  assign hdat_id       = bridge_id_t'(i_hdat.id);
  assign hdat_in_range = (hdat_id.unit == BID_IN) && (32'(hdat_id.entry) < TRACKER_DEPTH);
  assign hdat_idx      = ENTRY_W'(hdat_id.entry);
  assign hdat_state    = state_r[hdat_idx];
  assign hdat_kind     = kind_r[hdat_idx];
  assign hdat_cancel   = cancel_r[hdat_idx];
  assign o_hdat_ready  = i_rst_n && !dat_full;
  assign hdat_fire     = i_hdat_valid && o_hdat_ready;

  // a home that answers one request on both channels in one cycle loses the data
  assign hdat_clash    = hrsp_fire && (hrsp_idx == hdat_idx);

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
        hdat_take = 1'b1;
        hdat_send = !hdat_cancel;
        hdat_next = hdat_cancel ? ST_CANCEL_ACK : ST_SENDING;
      end
    end
  end

  assign hdat_upd = hdat_fire && hdat_take;

  // Snoop data ends a WriteBack of the line that still waits unsent. A
  // cancelled snoop discards its data, so the WriteBack keeps it instead.
  assign o_look_snp_data_valid = hdat_upd && kind_snoop(hdat_kind) && !hdat_cancel;
  assign o_look_snp_data_entry = hdat_idx;
  assign hdat_tx = '{
          hdr: '{
              opcode: hdat_op,
              tag: tag_r[hdat_idx],
              gen: gen_r[hdat_idx],
              poison: i_hdat.poison
          },
          handle: HANDLE_W'(hdat_idx),
          data: i_hdat.data
      };

  // far write data
  logic       ldat_fire;
  logic       ldat_live;
  logic       ldat_take;
  logic       ldat_upd;
  fdat_slot_t ldat_fdat;

  assign o_ldat_ready = i_rst_n && !fdat_full && !svc_poison;
  assign ldat_fire = i_ldat_valid && o_ldat_ready;
  assign ldat_live = wdat_live && (wdat_gen == i_ldat.hdr.gen);
  assign ldat_take    = (i_ldat.hdr.opcode == DAT_WRITE_DATA) && ldat_live
                        && (state_r[wdat_entry] == ST_WDATA);
  assign ldat_upd = ldat_fire && ldat_take;
  assign ldat_fdat = '{
          entry: wdat_entry,
          dat: '{
              opcode: DAT_WRITE_DATA,
              id: home_r[wdat_entry],
              idx: bridge_id(BID_IN, BID_ENTRY_W'(wdat_entry)),
              poison: i_ldat.hdr.poison,
              data: i_ldat.data
          }
      };

  // data flits sent
  logic                       sent_in_range;
  logic         [ENTRY_W-1:0] sent_idx;
  entry_kind_e                sent_kind;
  logic                       sent_cancel;
  logic                       sent_take;
  logic                       sent_read;
  entry_state_e               sent_next;

  assign sent_in_range = 32'(i_sent.handle) < TRACKER_DEPTH;
  assign sent_idx      = ENTRY_W'(i_sent.handle);
  assign sent_kind     = kind_r[sent_idx];
  assign sent_cancel   = cancel_r[sent_idx];
  assign sent_take     = i_sent_valid && sent_in_range && (state_r[sent_idx] == ST_SENDING);
  assign sent_read     = kind_read(sent_kind);

  always_comb begin
    if (sent_read) sent_next = ST_COMPACK;
    else if (sent_cancel) sent_next = ST_CANCEL_ACK;
    else sent_next = ST_FREE;
  end

  // CompAck queue, one slot per entry so it never fills
  logic [ACK_PUSHES-1:0]              cack_push;
  logic [ACK_PUSHES-1:0][ENTRY_W-1:0] cack_push_idx;
  logic [ACK_PUSHES-1:0]              cack_drop;
  logic [   ENTRY_W-1:0]              cack_head;
  logic                               cack_empty;
  logic                               cack_pop;
  logic [   COUNT_W-1:0]              cack_count;

  assign cack_push     = {hdat_upd && (hdat_next == ST_COMPACK), sent_take && sent_read};
  assign cack_push_idx = {hdat_idx, sent_idx};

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
      .i_pop      (cack_pop),
      .o_pop_data (cack_head),
      .o_empty    (cack_empty),
      .o_count    (cack_count)
  );

  // CompAck to the home
  logic         frsp_valid_r;
  fab_rsp_t     frsp_r;
  entry_state_e frsp_next;

  assign cack_pop  = !cack_empty && (!frsp_valid_r || i_frsp_ready);
  assign frsp_next = cancel_r[cack_head] ? ST_CANCEL_ACK : ST_FREE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) frsp_valid_r <= 1'b0;
    else if (!frsp_valid_r || i_frsp_ready) frsp_valid_r <= !cack_empty;
  end

  always_ff @(posedge i_clk) begin
    if (cack_pop)
      frsp_r <= '{opcode: FRSP_COMP_ACK, id: home_r[cack_head], idx: bridge_id(BID_IN, BID_ENTRY_W'(cack_head))};
  end

  assign o_frsp_valid = frsp_valid_r;
  assign o_frsp       = frsp_r;

  // write data to the home
  logic                         fdat_empty;
  logic                         fdat_accept;
  fdat_slot_t                   fdat_head;
  logic         [  ENTRY_W-1:0] fdat_idx;
  entry_state_e                 fdat_next;
  logic         [DAT_CNT_W-1:0] fdat_count;

  dcb_fifo #(
      .DEPTH(DAT_DEPTH),
      .WIDTH($bits(fdat_slot_t))
  ) u_fdat (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (ldat_upd || svc_poison),
      .i_push_data(svc_poison ? svc_fdat : ldat_fdat),
      .o_full     (fdat_full),
      .i_pop      (fdat_accept),
      .o_pop_data (fdat_head),
      .o_empty    (fdat_empty),
      .o_count    (fdat_count)
  );

  assign o_fdat_valid = !fdat_empty;
  assign o_fdat       = fdat_head.dat;
  assign fdat_accept  = o_fdat_valid && i_fdat_ready;
  assign fdat_idx     = fdat_head.entry;
  always_comb begin
    if (cancel_r[fdat_idx]) fdat_next = ST_CANCEL_ACK;
    else if (held_r[fdat_idx]) fdat_next = ST_REMOVE;
    else fdat_next = ST_FREE;
  end

  // link data out
  logic                 dat_empty;
  logic [DAT_CNT_W-1:0] dat_count;

  dcb_fifo #(
      .DEPTH(DAT_DEPTH),
      .WIDTH($bits(tx_dat_t))
  ) u_tx_dat (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (hdat_upd && hdat_send),
      .i_push_data(hdat_tx),
      .o_full     (dat_full),
      .i_pop      (o_tx_dat_valid && i_tx_dat_ready),
      .o_pop_data (o_tx_dat),
      .o_empty    (dat_empty),
      .o_count    (dat_count)
  );

  assign o_tx_dat_valid = !dat_empty;

  // link responses out, cancel work first, then cancels, then the homes
  logic                     rsp_empty;
  logic                     rsp_push;
  msg_hdr_t                 rsp_push_data;
  logic     [RSP_CNT_W-1:0] rsp_count;

  assign rsp_push = svc_ack || ack_valid || (hrsp_upd && hrsp_push);

  always_comb begin
    if (svc_ack) rsp_push_data = svc_msg;
    else if (ack_valid) rsp_push_data = ack_msg;
    else rsp_push_data = hrsp_msg;
  end

  dcb_fifo #(
      .DEPTH(RSP_DEPTH),
      .WIDTH($bits(msg_hdr_t))
  ) u_tx_rsp (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (rsp_push),
      .i_push_data(rsp_push_data),
      .o_full     (rsp_full),
      .i_pop      (o_tx_rsp_valid && i_tx_rsp_ready),
      .o_pop_data (o_tx_rsp),
      .o_empty    (rsp_empty),
      .o_count    (rsp_count)
  );

  assign o_tx_rsp_valid = !rsp_empty;

  // reverse map slots of ended transactions
  logic sent_clear;
  logic fdat_clear;

  assign sent_clear = sent_take && !sent_cancel && mapped_r[sent_idx];
  assign fdat_clear = fdat_accept && !cancel_r[fdat_idx] && mapped_r[fdat_idx];

  assign clear_valid = {
    svc_ack && mapped_r[svc_idx], fdat_clear, sent_clear, hrsp_end && mapped_r[hrsp_idx]
  };
  assign clear_snoop = {
    kind_snoop(kind_r[svc_idx]),
    kind_snoop(kind_r[fdat_idx]),
    kind_snoop(sent_kind),
    kind_snoop(hrsp_kind)
  };
  assign clear_tag = {tag_r[svc_idx], tag_r[fdat_idx], tag_r[sent_idx], tag_r[hrsp_idx]};
  assign end_valid = {fdat_clear, sent_clear};
  assign end_entry = {fdat_idx, sent_idx};

  // far data that is overdue is replaced by poison, unless it arrives in that cycle
  logic         exp_take;
  entry_state_e svc_next;

  assign exp_take = i_expire_valid && (state_r[i_expire_idx] == ST_WDATA)
                    && !(ldat_upd && (wdat_entry == i_expire_idx));
  assign svc_next = ((svc_state == ST_CANCEL_ACK) && held_r[svc_idx]) ? ST_REMOVE : ST_FREE;

  // local, link and filter side updates, which never meet an entry in its lookup
  always_comb begin
    state_done = state_r;
    for (int e = 0; e < TRACKER_DEPTH; e++) begin
      if ((state_r[e] == ST_RETRY) && retry_wake_r) state_done[e] = ST_FILTER;
    end
    if (hrsp_upd) state_done[hrsp_idx] = hrsp_next;
    if (hdat_upd) state_done[hdat_idx] = hdat_next;
    if (ldat_upd) state_done[wdat_entry] = ST_WRITING;
    if (sent_take) state_done[sent_idx] = sent_next;
    if (cack_pop) state_done[cack_head] = frsp_next;
    if (fdat_accept) state_done[fdat_idx] = fdat_next;
    if (svc_ack) state_done[svc_idx] = svc_next;
    if (svc_poison) state_done[svc_idx] = ST_WRITING;
    if (exp_take) state_done[i_expire_idx] = ST_POISON;
    if (flt_load) begin
      state_done[flt_idx] = (state_r[flt_idx] == ST_REMOVE) ? ST_REMOVE_WAIT : ST_FILTER_WAIT;
    end
    if (fres_valid) state_done[fres_idx] = fres_next;
    if (go_take) state_done[go_idx] = ST_ISSUE;
    if (iq_pop) state_done[iq_head] = ST_LOCAL;
  end

  // entry updates
  always_comb begin
    state_nxt  = state_done;
    cancel_nxt = cancel_r;
    mapped_nxt = mapped_r;
    if (alloc_valid) begin
      state_nxt[free_idx]  = ST_LOOKUP;
      cancel_nxt[free_idx] = 1'b0;
      mapped_nxt[free_idx] = 1'b1;
    end
    if (issue) state_nxt[issue_idx] = issue_far ? ST_FILTER : ST_LOCAL;
    if (mark_valid) cancel_nxt[mark_entry] = 1'b1;
    if (clear_valid[0]) mapped_nxt[hrsp_idx] = 1'b0;
    if (clear_valid[1]) mapped_nxt[sent_idx] = 1'b0;
    if (clear_valid[2]) mapped_nxt[fdat_idx] = 1'b0;
    if (clear_valid[3]) mapped_nxt[svc_idx] = 1'b0;

    // write data that a cancelled write will never get is replaced by poison
    // and so is write data still due when the link goes down
    for (int e = 0; e < TRACKER_DEPTH; e++) begin
      if (state_nxt[e] == ST_FREE) cancel_nxt[e] = 1'b0;
      if ((cancel_nxt[e] || i_drain) && (state_nxt[e] == ST_WDATA)) state_nxt[e] = ST_POISON;
    end
  end

  // entry state seen by the conflict unit
  always_comb begin
    for (int e = 0; e < TRACKER_DEPTH; e++) begin
      o_look_free[e] = (state_r[e] != ST_FREE) && (state_done[e] == ST_FREE);
      o_look_answered[e] = !kind_snoop(kind_r[e]) && (state_r[e] != ST_FREE)
                           && (state_r[e] != ST_LOOKUP) && (state_r[e] != ST_LOCAL)
                           && (state_r[e] != ST_FILTER) && (state_r[e] != ST_FILTER_WAIT)
                           && (state_r[e] != ST_RETRY) && (state_r[e] != ST_SNOOP_WAIT)
                           && (state_r[e] != ST_ISSUE);
    end
  end

  logic [2:0] free_gain;

  assign free_gain = 3'(hrsp_free)
                   + 3'(sent_take && (sent_next == ST_FREE))
                   + 3'(cack_pop && (frsp_next == ST_FREE))
                   + 3'(fdat_accept && (fdat_next == ST_FREE))
                   + 3'(svc_ack && (svc_next == ST_FREE))
                   + 3'(fres_valid && (fres_next == ST_FREE));

  assign freed_any = free_gain != '0;

  // containment: timers of waits for far write data, drain and occupancy
  assign o_start_valid = hrsp_upd && (hrsp_next == ST_WDATA);
  assign o_start_idx   = hrsp_idx;
  assign o_stop_valid  = {mark_valid && (state_r[mark_entry] == ST_WDATA), ldat_upd};
  assign o_stop_idx    = {mark_entry, wdat_entry};
  assign o_idle        = (free_count_r == COUNT_W'(TRACKER_DEPTH)) && fdat_empty && dat_empty
                         && rsp_empty && cack_empty && !frsp_valid_r && flt_idle
                         && alloc_idle;
  assign o_drained     = i_drain && o_idle;
  assign o_busy        = COUNT_W'(TRACKER_DEPTH) - free_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < TRACKER_DEPTH; e++) state_r[e] <= ST_FREE;
      cancel_r     <= '0;
      mapped_r     <= '0;
      free_count_r <= COUNT_W'(TRACKER_DEPTH);
    end else begin
      state_r      <= state_nxt;
      cancel_r     <= cancel_nxt;
      mapped_r     <= mapped_nxt;
      free_count_r <= free_count_r + COUNT_W'(free_gain) - COUNT_W'(alloc_valid);
    end
  end

  // transaction fields, reset so that fault records never carry unknowns
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < TRACKER_DEPTH; e++) kind_r[e] <= KIND_READ_SHARED;
      tag_r <= '0;
      gen_r <= '0;
    end else if (alloc_valid) begin
      kind_r[free_idx] <= op_kind(alloc_op);
      tag_r[free_idx]  <= alloc_tag;
      gen_r[free_idx]  <= alloc_gen;
    end
  end

  always_ff @(posedge i_clk) begin
    if (hrsp_upd && hrsp_home) home_r[hrsp_idx] <= i_hrsp.idx;
    if (hdat_upd && hdat_home) home_r[hdat_idx] <= i_hdat.idx;
  end

  // fault records
  logic       [NUM_ERR_SRC-1:0] err_push;
  err_rec_t   [NUM_ERR_SRC-1:0] err_push_data;
  logic       [NUM_ERR_SRC-1:0] err_drop;
  logic       [  ERR_CNT_W-1:0] err_count;
  logic                         err_empty;
  err_cause_e                   hrsp_cause;
  err_cause_e                   hdat_cause;
  err_cause_e                   ldat_cause;
  err_cause_e                   sent_cause;

  assign hrsp_cause = (!hrsp_in_range || (hrsp_state == ST_FREE)) ? ERR_ORPHAN_RESPONSE
                                                                   : ERR_DUPLICATE_RESPONSE;
  assign hdat_cause = (!hdat_in_range || (hdat_state == ST_FREE)) ? ERR_ORPHAN_RESPONSE
                                                                   : ERR_DUPLICATE_RESPONSE;
  assign sent_cause = (!sent_in_range || (state_r[sent_idx] == ST_FREE)) ? ERR_ORPHAN_RESPONSE
                                                                         : ERR_DUPLICATE_RESPONSE;

  always_comb begin
    if (i_ldat.hdr.opcode != DAT_WRITE_DATA) ldat_cause = ERR_UNKNOWN_OPCODE;
    else if (!ldat_live) ldat_cause = ERR_ORPHAN_RESPONSE;
    else ldat_cause = ERR_DUPLICATE_RESPONSE;
  end

  assign err_push = {
    i_sent_valid && !sent_take,
    hdat_fire && !hdat_take,
    hrsp_fire && !hrsp_take,
    ldat_fire && !ldat_take,
    alloc_err_valid
  };

  // faults seen on the fabric side carry the entry's far tag and no flit number
  assign err_push_data[0] = alloc_err;
  assign err_push_data[1] = '{
          cause: ldat_cause,
          cls: CLS_DAT,
          opcode: LINK_OP_W'(i_ldat.hdr.opcode),
          tag: i_ldat.hdr.tag,
          gen: i_ldat.hdr.gen,
          flit_num: i_ldat.flit_num
      };
  assign err_push_data[2] = '{
          cause: hrsp_cause,
          cls: CLS_RSP,
          opcode: LINK_OP_W'(i_hrsp.opcode),
          tag: tag_r[hrsp_idx],
          gen: gen_r[hrsp_idx],
          flit_num: '0
      };
  assign err_push_data[3] = '{
          cause: hdat_cause,
          cls: CLS_DAT,
          opcode: LINK_OP_W'(i_hdat.opcode),
          tag: tag_r[hdat_idx],
          gen: gen_r[hdat_idx],
          flit_num: '0
      };
  assign err_push_data[4] = '{
          cause: sent_cause,
          cls: CLS_DAT,
          opcode: '0,
          tag: tag_r[sent_idx],
          gen: gen_r[sent_idx],
          flit_num: '0
      };

  dcb_in_tracker_queue #(
      .DEPTH (ERR_DEPTH),
      .WIDTH ($bits(err_rec_t)),
      .PUSHES(NUM_ERR_SRC)
  ) u_err (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (err_push),
      .i_push_data(err_push_data),
      .o_drop     (err_drop),
      .i_pop      (!err_empty),
      .o_pop_data (o_err),
      .o_empty    (err_empty),
      .o_count    (err_count)
  );

  assign o_err_valid = !err_empty;

  // assertions
  property p_ldat_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_ldat_valid && !o_ldat_ready |=> i_ldat_valid && $stable(
        i_ldat
    );
  endproperty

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

  property p_tx_dat_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_tx_dat_valid && !i_tx_dat_ready |=> o_tx_dat_valid && $stable(
        o_tx_dat
    );
  endproperty

  property p_sent_source;
    @(posedge i_clk) disable iff (!i_rst_n) i_sent_valid |-> (i_sent.src == SRC_IN);
  endproperty

  property p_free_count;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(free_count_r) == $countones(
        free_vec
    );
  endproperty

  property p_alloc_free;
    @(posedge i_clk) disable iff (!i_rst_n) alloc_valid |-> free_vec[free_idx];
  endproperty

  property p_cancel_live;
    @(posedge i_clk) disable iff (!i_rst_n) (cancel_r & free_vec) == '0;
  endproperty

  property p_mapped_live;
    @(posedge i_clk) disable iff (!i_rst_n) (mapped_r & free_vec) == '0;
  endproperty

  property p_mark_not_freed;
    @(posedge i_clk) disable iff (!i_rst_n) mark_valid |-> (state_nxt[mark_entry] != ST_FREE);
  endproperty

  property p_one_rsp_source;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {svc_ack, ack_valid, hrsp_upd && hrsp_push}
    );
  endproperty

  property p_rsp_room;
    @(posedge i_clk) disable iff (!i_rst_n) rsp_push |-> !rsp_full;
  endproperty

  property p_cack_no_drop;
    @(posedge i_clk) disable iff (!i_rst_n) cack_drop == '0;
  endproperty

  property p_cack_bound;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(cack_count) <= TRACKER_DEPTH;
  endproperty

  property p_err_no_drop;
    @(posedge i_clk) disable iff (!i_rst_n) err_drop == '0;
  endproperty

  property p_queue_bounds;
    @(posedge i_clk) disable iff (!i_rst_n)
      (32'(fdat_count) <= DAT_DEPTH) && (32'(dat_count) <= DAT_DEPTH)
      && (32'(rsp_count) <= RSP_DEPTH) && (32'(err_count) <= ERR_DEPTH);
  endproperty

  // at most one state change per entry a cycle from the response side
  property p_issue_in_lookup;
    @(posedge i_clk) disable iff (!i_rst_n) issue |-> (state_r[issue_idx] == ST_LOOKUP);
  endproperty

  property p_result_kind;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_look_res_valid && ((i_look_res_kind == LOOK_FAR_REQ) || (i_look_res_kind == LOOK_FAR_SNP))
      |-> (kind_snoop(
        kind_r[issue_idx]
    ) == (i_look_res_kind == LOOK_FAR_SNP)) && (i_look_res_outcome != OUTCOME_JOIN);
  endproperty

  property p_ports_apart;
    @(posedge i_clk) disable iff (!i_rst_n)
      !(hrsp_upd && hdat_upd && (hrsp_idx == hdat_idx))
      && !(hrsp_upd && sent_take && (hrsp_idx == sent_idx))
      && !(hdat_upd && sent_take && (hdat_idx == sent_idx))
      && !(ldat_upd && sent_take && (wdat_entry == sent_idx))
      && !(cack_pop && fdat_accept && (cack_head == fdat_idx))
      && !((svc_ack || svc_poison) && fdat_accept && (svc_idx == fdat_idx))
      && !(alloc_valid && hrsp_upd && (free_idx == hrsp_idx))
      && !(alloc_valid && hdat_upd && (free_idx == hdat_idx));
  endproperty

  assume_ldat_stable :
  assume property (p_ldat_stable);
  assume_hrsp_stable :
  assume property (p_hrsp_stable);
  assume_hdat_stable :
  assume property (p_hdat_stable);
  a_frsp_stable :
  assert property (p_frsp_stable);
  a_fdat_stable :
  assert property (p_fdat_stable);
  a_tx_rsp_stable :
  assert property (p_tx_rsp_stable);
  a_tx_dat_stable :
  assert property (p_tx_dat_stable);
  assume_sent_source :
  assume property (p_sent_source);
  a_free_count :
  assert property (p_free_count);
  a_alloc_free :
  assert property (p_alloc_free);
  a_cancel_live :
  assert property (p_cancel_live);
  a_mapped_live :
  assert property (p_mapped_live);
  a_mark_not_freed :
  assert property (p_mark_not_freed);
  a_one_rsp_source :
  assert property (p_one_rsp_source);
  a_rsp_room :
  assert property (p_rsp_room);
  a_cack_no_drop :
  assert property (p_cack_no_drop);
  a_cack_bound :
  assert property (p_cack_bound);
  a_err_no_drop :
  assert property (p_err_no_drop);
  a_queue_bounds :
  assert property (p_queue_bounds);
  a_ports_apart :
  assert property (p_ports_apart);
  a_issue_in_lookup :
  assert property (p_issue_in_lookup);
  a_result_kind :
  assert property (p_result_kind);

endmodule
