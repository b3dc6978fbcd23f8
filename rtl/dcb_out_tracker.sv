module dcb_out_tracker
  import dcb_pkg::*;
#(
    parameter int unsigned TRACKER_DEPTH = TRACKER_DEPTH_DEFAULT,
    parameter int unsigned LINE_W = LINE_MAX_W,
    parameter int unsigned ERR_QUEUE_DEPTH = 4,
    localparam int unsigned IDX_W = $clog2(TRACKER_DEPTH),
    localparam int unsigned ACK_IDX_W = $clog2(COMPACK_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // local requests
    input  logic     i_req_valid,
    output logic     o_req_ready,
    input  fab_req_t i_req,

    // local CompAck, whose idx carries nothing for this unit
    input  logic     i_ack_valid,
    output logic     o_ack_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  fab_rsp_t i_ack,
    /* verilator lint_on UNUSEDSIGNAL */

    // local write data
    input  logic     i_wdat_valid,
    output logic     o_wdat_ready,
    input  fab_dat_t i_wdat,

    // responses to local requesters
    output logic     o_rsp_valid,
    input  logic     i_rsp_ready,
    output fab_rsp_t o_rsp,

    // read data to local requesters
    output logic     o_dat_valid,
    input  logic     i_dat_ready,
    output fab_dat_t o_dat,

    // link transmit
    output logic     o_tx_req_valid,
    input  logic     i_tx_req_ready,
    output msg_hdr_t o_tx_req,
    output logic     o_tx_dat_valid,
    input  logic     i_tx_dat_ready,
    output tx_dat_t  o_tx_dat,
    input  logic     i_sent_valid,
    input  tx_sent_t i_sent,

    // link receive
    input  logic                    i_lrsp_valid,
    output logic                    o_lrsp_ready,
    input  rx_msg_t                 i_lrsp,
    input  logic                    i_ldat_valid,
    output logic                    o_ldat_ready,
    input  rx_dat_t                 i_ldat,
    input  logic    [NUM_MARKS-1:0] i_mark_valid,
    input  mark_t   [NUM_MARKS-1:0] i_mark,

    // conflict lookup, port A
    output logic                     o_look_valid,
    input  logic                     i_look_ready,
    output logic [        IDX_W-1:0] o_look_entry,
    output logic [       LINE_W-1:0] o_look_addr,
    output logic                     o_look_hold,
    input  logic                     i_look_res_valid,
    input  logic [        IDX_W-1:0] i_look_res_entry,
    input  logic                     i_look_res_proceed,
    input  logic [       LINE_W-1:0] i_look_res_addr,
    output logic [TRACKER_DEPTH-1:0] o_look_free,
    output logic [TRACKER_DEPTH-1:0] o_look_arrived,
    output logic                     o_ack_alloc_valid,
    output logic [    ACK_IDX_W-1:0] o_ack_alloc_entry,
    output logic [        IDX_W-1:0] o_ack_alloc_from,
    output logic                     o_ack_free_valid,
    output logic [    ACK_IDX_W-1:0] o_ack_free_entry,

    output logic     o_err_valid,
    output err_rec_t o_err
);

  typedef enum logic [2:0] {
    ENT_IDLE       = 3'd0,
    ENT_FREE       = 3'd1,
    ENT_READ       = 3'd2,
    ENT_DELIVER    = 3'd3,
    ENT_WRITE      = 3'd4,
    ENT_WRITE_DATA = 3'd5,
    ENT_WRITE_SEND = 3'd6,
    ENT_WAIT       = 3'd7
  } entry_state_e;

  localparam int unsigned STATE_W = $bits(entry_state_e);
  localparam int unsigned NUM_STATES = 1 << STATE_W;

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [NUM_GEN-1:0] stale_mask_t;

  // advance past the generation in use, skipping stale ones
  function automatic gen_t gen_advance(input gen_t gen, input stale_mask_t stale);
    gen_t result;
    gen_t candidate;
    result = gen;
    for (int step = NUM_GEN; step >= 1; step--) begin
      candidate = gen + GEN_W'(step);
      if (!stale[candidate]) result = candidate;
    end
    return result;
  endfunction

  function automatic fab_id_t bridge_id(input bid_unit_e unit, input logic [BID_ENTRY_W-1:0] entry);
    bridge_id_t id;
    id.unit  = unit;
    id.entry = entry;
    return fab_id_t'(id);
  endfunction

  // entry table
  logic        [TRACKER_DEPTH-1:0][STATE_W-1:0] state_r;
  logic        [TRACKER_DEPTH-1:0][STATE_W-1:0] state_nxt;
  logic        [TRACKER_DEPTH-1:0][STATE_W-1:0] state_done;
  logic        [TRACKER_DEPTH-1:0][  GEN_W-1:0] gen_r;
  logic        [TRACKER_DEPTH-1:0][  GEN_W-1:0] gen_nxt;
  stale_mask_t [TRACKER_DEPTH-1:0]              stale_r;
  stale_mask_t [TRACKER_DEPTH-1:0]              stale_nxt;
  logic        [TRACKER_DEPTH-1:0]              arrived_r;
  logic        [TRACKER_DEPTH-1:0]              arrived_nxt;
  fab_id_t     [TRACKER_DEPTH-1:0]              requester_r;
  fab_req_op_e [TRACKER_DEPTH-1:0]              op_r;
  logic        [TRACKER_DEPTH-1:0]              live;
  logic        [TRACKER_DEPTH-1:0]              used;
  logic        [TRACKER_DEPTH-1:0]              avail;

  always_comb begin
    for (int e = 0; e < TRACKER_DEPTH; e++) begin
      live[e]  = (state_r[e] != ENT_IDLE) && (state_r[e] != ENT_FREE);
      used[e]  = state_r[e] != ENT_IDLE;
      avail[e] = !live[e] && (stale_r[e] != '1);
    end
  end

  // free entry offer
  logic alloc_fire;
  logic next_valid;
  idx_t next_idx;
  logic bypass_valid;
  idx_t bypass_idx;

  dcb_out_tracker_alloc #(
      .DEPTH(TRACKER_DEPTH)
  ) u_alloc (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_avail       (avail),
      .i_take        (alloc_fire),
      .i_bypass_valid(bypass_valid),
      .i_bypass_idx  (bypass_idx),
      .o_next_valid  (next_valid),
      .o_next_idx    (next_idx)
  );

  // allocation, conflict lookup stage 1
  logic req_is_evict;
  logic evict_fire;
  logic evict_valid_r;
  fab_rsp_t evict_rsp_r;
  logic evict_taken;
  gen_t alloc_gen;
  logic tx_req_valid_r;
  msg_hdr_t tx_req_r;
  logic tx_req_free;
  logic look_send;
  idx_t look_idx;

  assign req_is_evict = i_req.opcode == FREQ_EVICT;
  assign tx_req_free = !tx_req_valid_r || i_tx_req_ready;
  assign o_req_ready  = i_rst_n
                        && (req_is_evict ? (!evict_valid_r || evict_taken)
                                         : (next_valid && i_look_ready));
  assign alloc_fire = i_req_valid && o_req_ready && !req_is_evict;
  assign evict_fire = i_req_valid && o_req_ready && req_is_evict;
  assign alloc_gen = gen_advance(gen_r[next_idx], stale_r[next_idx]);

  assign o_look_valid = alloc_fire;
  assign o_look_entry = next_idx;
  assign o_look_addr = i_req.addr[LINE_W-1:0];
  assign o_look_hold = !tx_req_free;

  // lookup stage 2: a request goes to the link only when its line is clear
  assign look_send = i_look_res_valid && i_look_res_proceed;
  assign look_idx = i_look_res_entry;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_req_valid_r <= 1'b0;
      evict_valid_r  <= 1'b0;
    end else begin
      if (tx_req_free) tx_req_valid_r <= look_send;
      if (evict_fire) evict_valid_r <= 1'b1;
      else if (evict_taken) evict_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (look_send) begin
      case (op_r[look_idx])
        FREQ_READ_UNIQUE: tx_req_r.opcode <= LOP_READ_UNIQUE;
        FREQ_WRITE_BACK:  tx_req_r.opcode <= LOP_WRITE_BACK;
        default:          tx_req_r.opcode <= LOP_READ_SHARED;
      endcase
      tx_req_r.shared <= 1'b0;
      tx_req_r.tag    <= LTAG_W'(look_idx);
      tx_req_r.gen    <= gen_r[look_idx];
      tx_req_r.addr   <= line_addr_t'(i_look_res_addr);
    end
    if (evict_fire) begin
      evict_rsp_r.opcode <= FRSP_COMP;
      evict_rsp_r.id     <= i_req.id;
      evict_rsp_r.idx    <= '0;
    end
  end

  assign o_tx_req_valid = tx_req_valid_r;
  assign o_tx_req       = tx_req_r;

  // link responses
  logic lrsp_valid_r;
  rx_msg_t lrsp_r;
  logic lrsp_advance;
  logic lrsp_fire;
  logic [NUM_STATES-1:0] lrsp_accept;
  logic lrsp_cancel_ack;
  logic lrsp_check_take;
  logic lrsp_take;
  logic lrsp_clear_stale;
  err_cause_e lrsp_check_cause;
  err_cause_e lrsp_cause;
  idx_t lrsp_idx;
  logic link_rsp_valid_r;
  fab_rsp_t link_rsp_r;
  logic link_rsp_taken;
  logic ldat_take;
  idx_t ldat_idx;

  assign lrsp_advance = !link_rsp_valid_r || link_rsp_taken;
  assign o_lrsp_ready = i_rst_n && (!lrsp_valid_r || lrsp_advance);
  assign lrsp_fire    = lrsp_valid_r && lrsp_advance;
  assign lrsp_idx     = IDX_W'(lrsp_r.hdr.tag);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) lrsp_valid_r <= 1'b0;
    else if (o_lrsp_ready) lrsp_valid_r <= i_lrsp_valid;
  end

  always_ff @(posedge i_clk) begin
    if (o_lrsp_ready && i_lrsp_valid) lrsp_r <= i_lrsp;
  end

  always_comb begin
    lrsp_accept = '0;
    lrsp_cancel_ack = 1'b0;
    case (lrsp_r.hdr.opcode)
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
      .DEPTH  (TRACKER_DEPTH),
      .STATE_W(STATE_W)
  ) u_lrsp_check (
      .i_tag        (lrsp_r.hdr.tag),
      .i_gen        (lrsp_r.hdr.gen),
      .i_accept     (lrsp_accept),
      .i_cancel_ack (lrsp_cancel_ack),
      .i_live       (live),
      .i_used       (used),
      .i_state      (state_r),
      .i_gen_table  (gen_r),
      .i_stale      (stale_r),
      .o_take       (lrsp_check_take),
      .o_clear_stale(lrsp_clear_stale),
      .o_cause      (lrsp_check_cause)
  );

  // read data wins when an ErrResp names the same read in the same cycle
  always_comb begin
    lrsp_take  = lrsp_fire && lrsp_check_take;
    lrsp_cause = lrsp_check_cause;
    if (lrsp_take && !lrsp_cancel_ack && ldat_take && (lrsp_idx == ldat_idx)) begin
      lrsp_take  = 1'b0;
      lrsp_cause = ERR_DUPLICATE_RESPONSE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_rsp_valid_r <= 1'b0;
    end else if (lrsp_advance) begin
      link_rsp_valid_r <= lrsp_take && !lrsp_cancel_ack;
    end
  end

  always_ff @(posedge i_clk) begin
    if (lrsp_advance && lrsp_take) begin
      case (lrsp_r.hdr.opcode)
        LOP_COMP_DBID: link_rsp_r.opcode <= FRSP_COMP_DBID;
        LOP_ERR_RESP:  link_rsp_r.opcode <= FRSP_ERR_RESP;
        default:       link_rsp_r.opcode <= FRSP_COMP;
      endcase
      link_rsp_r.id  <= requester_r[lrsp_idx];
      link_rsp_r.idx <= bridge_id(BID_OUT, BID_ENTRY_W'(lrsp_idx));
    end
  end

  // link read data
  logic ldat_valid_r;
  rx_dat_t ldat_r;
  logic ldat_advance;
  logic ldat_fire;
  logic [NUM_STATES-1:0] ldat_accept;
  logic ldat_check_take;
  logic ldat_clear_stale;
  err_cause_e ldat_cause;
  logic ack_next_valid;
  logic [ACK_IDX_W-1:0] ack_next_idx;
  logic [COMPACK_DEPTH-1:0] ack_live;
  logic dat_valid_r;
  fab_dat_t dat_r;
  idx_t dat_idx_r;
  logic dat_taken;

  assign dat_taken    = dat_valid_r && i_dat_ready;
  assign ldat_advance = (!dat_valid_r || dat_taken) && ack_next_valid;
  assign o_ldat_ready = i_rst_n && (!ldat_valid_r || ldat_advance);
  assign ldat_fire    = ldat_valid_r && ldat_advance;
  assign ldat_idx     = IDX_W'(ldat_r.hdr.tag);
  assign ldat_take    = ldat_fire && ldat_check_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ldat_valid_r <= 1'b0;
    else if (o_ldat_ready) ldat_valid_r <= i_ldat_valid;
  end

  always_ff @(posedge i_clk) begin
    if (o_ldat_ready && i_ldat_valid) ldat_r <= i_ldat;
  end

  always_comb begin
    ldat_accept = '0;
    if ((ldat_r.hdr.opcode == DAT_COMP_DATA_S) || (ldat_r.hdr.opcode == DAT_COMP_DATA_E)) begin
      ldat_accept[ENT_READ] = 1'b1;
    end
  end

  dcb_out_tracker_check #(
      .DEPTH  (TRACKER_DEPTH),
      .STATE_W(STATE_W)
  ) u_ldat_check (
      .i_tag        (ldat_r.hdr.tag),
      .i_gen        (ldat_r.hdr.gen),
      .i_accept     (ldat_accept),
      .i_cancel_ack (1'b0),
      .i_live       (live),
      .i_used       (used),
      .i_state      (state_r),
      .i_gen_table  (gen_r),
      .i_stale      (stale_r),
      .o_take       (ldat_check_take),
      .o_clear_stale(ldat_clear_stale),
      .o_cause      (ldat_cause)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dat_valid_r <= 1'b0;
    end else if (!dat_valid_r || dat_taken) begin
      dat_valid_r <= ldat_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ldat_take) begin
      dat_r.opcode <= ldat_r.hdr.opcode;
      dat_r.id     <= requester_r[ldat_idx];
      dat_r.idx    <= bridge_id(BID_ACK, BID_ENTRY_W'(ack_next_idx));
      dat_r.poison <= ldat_r.hdr.poison;
      dat_r.data   <= ldat_r.data;
      dat_idx_r    <= ldat_idx;
    end
  end

  assign o_dat_valid = dat_valid_r;
  assign o_dat       = dat_r;

  // CompAck table
  logic ack_entry_ok;
  logic ack_free;
  logic [ACK_IDX_W-1:0] ack_idx;

  assign o_ack_ready = i_rst_n;
  assign ack_idx = ACK_IDX_W'(i_ack.id[BID_ENTRY_W-1:0]);
  assign ack_entry_ok = (i_ack.opcode == FRSP_COMP_ACK)
                        && (i_ack.id[FAB_ID_W-1-:2] == BID_ACK)
                        && (32'(i_ack.id[BID_ENTRY_W-1:0]) < COMPACK_DEPTH)
                        && ack_live[ack_idx];
  assign ack_free = i_ack_valid && o_ack_ready && ack_entry_ok;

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
      .o_live      (ack_live)
  );

  assign o_ack_alloc_valid = ldat_take;
  assign o_ack_alloc_entry = ack_next_idx;
  assign o_ack_alloc_from  = ldat_idx;
  assign o_ack_free_valid  = ack_free;
  assign o_ack_free_entry  = ack_idx;

  // local write data to the link
  logic wdat_entry_ok;
  logic wdat_fire;
  logic wdat_forward;
  idx_t wdat_idx;
  logic tx_dat_valid_r;
  tx_dat_t tx_dat_r;

  assign wdat_idx = IDX_W'(i_wdat.id[BID_ENTRY_W-1:0]);
  assign wdat_entry_ok = (i_wdat.id[FAB_ID_W-1-:2] == BID_OUT)
                         && (32'(i_wdat.id[BID_ENTRY_W-1:0]) < TRACKER_DEPTH)
                         && (state_r[wdat_idx] == ENT_WRITE_DATA);
  assign o_wdat_ready = i_rst_n && (!tx_dat_valid_r || i_tx_dat_ready);
  assign wdat_fire = i_wdat_valid && o_wdat_ready;
  assign wdat_forward = wdat_fire && wdat_entry_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_dat_valid_r <= 1'b0;
    end else if (!tx_dat_valid_r || i_tx_dat_ready) begin
      tx_dat_valid_r <= wdat_forward;
    end
  end

  always_ff @(posedge i_clk) begin
    if (wdat_forward) begin
      tx_dat_r.hdr.opcode <= DAT_WRITE_DATA;
      tx_dat_r.hdr.tag    <= LTAG_W'(wdat_idx);
      tx_dat_r.hdr.gen    <= gen_r[wdat_idx];
      tx_dat_r.hdr.poison <= i_wdat.poison;
      tx_dat_r.handle     <= HANDLE_W'(wdat_idx);
      tx_dat_r.data       <= i_wdat.data;
    end
  end

  assign o_tx_dat_valid = tx_dat_valid_r;
  assign o_tx_dat       = tx_dat_r;

  // write data left on the link
  logic sent_free;
  idx_t sent_idx;

  assign sent_idx = IDX_W'(i_sent.handle);
  assign sent_free = i_sent_valid && (i_sent.src == SRC_OUT)
                     && (32'(i_sent.handle) < TRACKER_DEPTH)
                     && (state_r[sent_idx] == ENT_WRITE_SEND);

  // freed entries offered straight to the allocation
  always_comb begin
    bypass_valid = 1'b0;
    bypass_idx   = dat_idx_r;
    if (dat_taken && (stale_r[dat_idx_r] != '1)) begin
      bypass_valid = 1'b1;
    end else if (sent_free && (stale_r[sent_idx] != '1)) begin
      bypass_valid = 1'b1;
      bypass_idx   = sent_idx;
    end
  end

  // response-arrived marks, registered off the decoder
  logic  [NUM_MARKS-1:0] mark_valid_r;
  mark_t [NUM_MARKS-1:0] mark_r;
  logic  [NUM_MARKS-1:0] mark_hit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) mark_valid_r <= '0;
    else mark_valid_r <= i_mark_valid;
  end

  always_ff @(posedge i_clk) begin
    mark_r <= i_mark;
  end

  always_comb begin
    for (int m = 0; m < NUM_MARKS; m++) begin
      mark_hit[m] = mark_valid_r[m] && (32'(mark_r[m].tag) < TRACKER_DEPTH)
                    && live[IDX_W'(mark_r[m].tag)]
                    && (state_r[IDX_W'(mark_r[m].tag)] != ENT_WAIT)
                    && (gen_r[IDX_W'(mark_r[m].tag)] == mark_r[m].gen);
    end
  end

  // response-side updates, which never meet an entry that waits for its lookup
  always_comb begin
    state_done = state_r;
    if (lrsp_take) begin
      case (lrsp_r.hdr.opcode)
        LOP_COMP_DBID:  state_done[lrsp_idx] = ENT_WRITE_DATA;
        LOP_CANCEL_ACK: ;
        default:        state_done[lrsp_idx] = ENT_FREE;
      endcase
    end
    if (ldat_take) state_done[ldat_idx] = ENT_DELIVER;
    if (dat_taken) state_done[dat_idx_r] = ENT_FREE;
    if (wdat_forward) state_done[wdat_idx] = ENT_WRITE_SEND;
    if (sent_free) state_done[sent_idx] = ENT_FREE;
  end

  // entry updates
  always_comb begin
    state_nxt   = state_done;
    gen_nxt     = gen_r;
    stale_nxt   = stale_r;
    arrived_nxt = arrived_r;

    for (int m = 0; m < NUM_MARKS; m++) begin
      if (mark_hit[m]) arrived_nxt[IDX_W'(mark_r[m].tag)] = 1'b1;
    end

    if (alloc_fire) begin
      state_nxt[next_idx]   = ENT_WAIT;
      gen_nxt[next_idx]     = alloc_gen;
      arrived_nxt[next_idx] = 1'b0;
    end
    if (look_send) state_nxt[look_idx] = (op_r[look_idx] == FREQ_WRITE_BACK) ? ENT_WRITE : ENT_READ;

    if (lrsp_fire && lrsp_clear_stale) stale_nxt[lrsp_idx][lrsp_r.hdr.gen] = 1'b0;
    if (ldat_fire && ldat_clear_stale) stale_nxt[ldat_idx][ldat_r.hdr.gen] = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= '0;
      gen_r     <= '0;
      stale_r   <= '0;
      arrived_r <= '0;
    end else begin
      state_r   <= state_nxt;
      gen_r     <= gen_nxt;
      stale_r   <= stale_nxt;
      arrived_r <= arrived_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (alloc_fire) begin
      requester_r[next_idx] <= i_req.id;
      op_r[next_idx]        <= i_req.opcode;
    end
  end

  // entry state seen by the conflict unit
  always_comb begin
    for (int e = 0; e < TRACKER_DEPTH; e++) begin
      o_look_free[e] = live[e] && ((state_done[e] == ENT_IDLE) || (state_done[e] == ENT_FREE));
    end
  end

  assign o_look_arrived = arrived_r;

  // responses to local requesters
  logic rsp_hold_r;
  logic rsp_hold_sel_r;
  logic rsp_turn_r;
  logic rsp_sel;

  always_comb begin
    if (rsp_hold_r) rsp_sel = rsp_hold_sel_r;
    else if (evict_valid_r && link_rsp_valid_r) rsp_sel = rsp_turn_r;
    else rsp_sel = evict_valid_r;
  end

  assign o_rsp_valid    = evict_valid_r || link_rsp_valid_r;
  assign o_rsp          = rsp_sel ? evict_rsp_r : link_rsp_r;
  assign evict_taken    = o_rsp_valid && i_rsp_ready && rsp_sel;
  assign link_rsp_taken = o_rsp_valid && i_rsp_ready && !rsp_sel;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_hold_r     <= 1'b0;
      rsp_hold_sel_r <= 1'b0;
      rsp_turn_r     <= 1'b0;
    end else begin
      rsp_hold_r     <= o_rsp_valid && !i_rsp_ready;
      rsp_hold_sel_r <= rsp_sel;
      if (o_rsp_valid && i_rsp_ready) rsp_turn_r <= !rsp_sel;
    end
  end

  // error records
  err_rec_t lrsp_err;
  err_rec_t ldat_err;

  assign lrsp_err = '{
          cause: lrsp_cause,
          cls: CLS_RSP,
          opcode: lrsp_r.hdr.opcode,
          tag: lrsp_r.hdr.tag,
          gen: lrsp_r.hdr.gen,
          flit_num: lrsp_r.flit_num
      };
  assign ldat_err = '{
          cause: ldat_cause,
          cls: CLS_DAT,
          opcode: LINK_OP_W'(ldat_r.hdr.opcode),
          tag: ldat_r.hdr.tag,
          gen: ldat_r.hdr.gen,
          flit_num: ldat_r.flit_num
      };

  dcb_out_tracker_err #(
      .QUEUE_DEPTH(ERR_QUEUE_DEPTH)
  ) u_err (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rsp_valid(lrsp_fire && (lrsp_cause != ERR_NONE)),
      .i_rsp      (lrsp_err),
      .i_dat_valid(ldat_fire && (ldat_cause != ERR_NONE)),
      .i_dat      (ldat_err),
      .o_err_valid(o_err_valid),
      .o_err      (o_err)
  );

  // assertions
  if ((TRACKER_DEPTH < 32) || (TRACKER_DEPTH > 256)) begin : g_depth_check
    $error("TRACKER_DEPTH out of range");
  end

  // stalled transfers
  logic tx_req_stall;
  logic tx_dat_stall;
  logic rsp_stall;
  logic dat_stall;
  logic req_stall;
  logic lrsp_stall;
  logic ldat_stall;
  logic wdat_stall;

  assign tx_req_stall = o_tx_req_valid && !i_tx_req_ready;
  assign tx_dat_stall = o_tx_dat_valid && !i_tx_dat_ready;
  assign rsp_stall = o_rsp_valid && !i_rsp_ready;
  assign dat_stall = o_dat_valid && !i_dat_ready;
  assign req_stall = i_req_valid && !o_req_ready;
  assign lrsp_stall = i_lrsp_valid && !o_lrsp_ready;
  assign ldat_stall = i_ldat_valid && !o_ldat_ready;
  assign wdat_stall = i_wdat_valid && !o_wdat_ready;

  property p_tx_req_stable;
    @(posedge i_clk) disable iff (!i_rst_n) tx_req_stall |=> o_tx_req_valid && $stable(
        o_tx_req
    );
  endproperty

  property p_tx_dat_stable;
    @(posedge i_clk) disable iff (!i_rst_n) tx_dat_stall |=> o_tx_dat_valid && $stable(
        o_tx_dat
    );
  endproperty

  property p_rsp_stable;
    @(posedge i_clk) disable iff (!i_rst_n) rsp_stall |=> o_rsp_valid && $stable(
        o_rsp
    );
  endproperty

  property p_dat_stable;
    @(posedge i_clk) disable iff (!i_rst_n) dat_stall |=> o_dat_valid && $stable(
        o_dat
    );
  endproperty

  property p_req_stable;
    @(posedge i_clk) disable iff (!i_rst_n) req_stall |=> i_req_valid && $stable(
        i_req
    );
  endproperty

  property p_lrsp_stable;
    @(posedge i_clk) disable iff (!i_rst_n) lrsp_stall |=> i_lrsp_valid && $stable(
        i_lrsp
    );
  endproperty

  property p_ldat_stable;
    @(posedge i_clk) disable iff (!i_rst_n) ldat_stall |=> i_ldat_valid && $stable(
        i_ldat
    );
  endproperty

  property p_wdat_stable;
    @(posedge i_clk) disable iff (!i_rst_n) wdat_stall |=> i_wdat_valid && $stable(
        i_wdat
    );
  endproperty

  a_tx_req_stable :
  assert property (p_tx_req_stable);
  a_tx_dat_stable :
  assert property (p_tx_dat_stable);
  a_rsp_stable :
  assert property (p_rsp_stable);
  a_dat_stable :
  assert property (p_dat_stable);
  m_req_stable :
  assume property (p_req_stable);
  m_lrsp_stable :
  assume property (p_lrsp_stable);
  m_ldat_stable :
  assume property (p_ldat_stable);
  m_wdat_stable :
  assume property (p_wdat_stable);

  property p_ready_low_in_reset;
    @(posedge i_clk) !i_rst_n |-> !(o_req_ready || o_ack_ready || o_wdat_ready
                                    || o_lrsp_ready || o_ldat_ready);
  endproperty

  property p_alloc_free;
    @(posedge i_clk) disable iff (!i_rst_n) alloc_fire |-> !live[next_idx];
  endproperty

  property p_alloc_gen_fresh;
    @(posedge i_clk) disable iff (!i_rst_n) alloc_fire |-> !stale_r[next_idx][alloc_gen];
  endproperty

  property p_rsp_data_apart;
    @(posedge i_clk) disable iff (!i_rst_n) lrsp_take && wdat_forward |-> lrsp_idx != wdat_idx;
  endproperty

  property p_wdat_expected;
    @(posedge i_clk) disable iff (!i_rst_n) i_wdat_valid |-> wdat_entry_ok;
  endproperty

  property p_sent_expected;
    @(posedge i_clk) disable iff (!i_rst_n) i_sent_valid |-> sent_free;
  endproperty

  property p_ack_expected;
    @(posedge i_clk) disable iff (!i_rst_n) i_ack_valid |-> ack_entry_ok;
  endproperty

  property p_lrsp_routed;
    @(posedge i_clk) disable iff (!i_rst_n) lrsp_valid_r |-> (lrsp_accept != '0) || lrsp_cancel_ack;
  endproperty

  property p_ldat_routed;
    @(posedge i_clk) disable iff (!i_rst_n) ldat_valid_r |-> ldat_accept != '0;
  endproperty

  property p_look_waiting;
    @(posedge i_clk) disable iff (!i_rst_n) i_look_res_valid |-> state_r[look_idx] == ENT_WAIT;
  endproperty

  property p_deliver_state;
    @(posedge i_clk) disable iff (!i_rst_n) dat_valid_r |-> state_r[dat_idx_r] == ENT_DELIVER;
  endproperty

  property p_ack_outstanding;
    @(posedge i_clk) disable iff (!i_rst_n) dat_valid_r |-> ack_live[dat_r.idx[ACK_IDX_W-1:0]];
  endproperty

  a_ready_low_in_reset :
  assert property (p_ready_low_in_reset);
  a_alloc_free :
  assert property (p_alloc_free);
  a_alloc_gen_fresh :
  assert property (p_alloc_gen_fresh);
  a_rsp_data_apart :
  assert property (p_rsp_data_apart);
  a_wdat_expected :
  assert property (p_wdat_expected);
  a_sent_expected :
  assert property (p_sent_expected);
  a_ack_expected :
  assert property (p_ack_expected);
  a_lrsp_routed :
  assert property (p_lrsp_routed);
  a_ldat_routed :
  assert property (p_ldat_routed);
  a_deliver_state :
  assert property (p_deliver_state);
  a_look_waiting :
  assert property (p_look_waiting);
  a_ack_outstanding :
  assert property (p_ack_outstanding);

endmodule
