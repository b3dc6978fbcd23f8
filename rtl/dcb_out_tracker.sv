module dcb_out_tracker
  import dcb_pkg::*;
#(
    parameter int unsigned TRACKER_DEPTH = TRACKER_DEPTH_DEFAULT,
    parameter int unsigned LINE_W = LINE_MAX_W,
    parameter int unsigned ERR_QUEUE_DEPTH = 4,
    localparam int unsigned IDX_W = $clog2(TRACKER_DEPTH),
    localparam int unsigned ACK_IDX_W = $clog2(COMPACK_DEPTH),
    localparam int unsigned STOPS = 2,
    localparam int unsigned OCC_W = $clog2(TRACKER_DEPTH + 1),
    localparam int unsigned ACK_OCC_W = $clog2(COMPACK_DEPTH + 1)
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
    output logic [TRACKER_DEPTH-1:0] o_look_write,
    output logic                     o_ack_alloc_valid,
    output logic [    ACK_IDX_W-1:0] o_ack_alloc_entry,
    output logic [        IDX_W-1:0] o_ack_alloc_from,
    output logic                     o_ack_free_valid,
    output logic [    ACK_IDX_W-1:0] o_ack_free_entry,

    // containment
    input  logic                        i_link_en,
    input  logic                        i_hold_new,
    input  logic                        i_drain,
    input  logic                        i_clear_stale,
    output logic                        o_drained,
    output logic                        o_idle,
    output logic                        o_start_valid,
    output logic [IDX_W-1:0]            o_start_idx,
    output gen_t                        o_start_gen,
    output logic [STOPS-1:0]            o_stop_valid,
    output logic [STOPS-1:0][IDX_W-1:0] o_stop_idx,
    input  logic                        i_expire_valid,
    input  logic [IDX_W-1:0]            i_expire_idx,
    input  gen_t                        i_expire_gen,
    output logic                        o_stale_set_valid,
    output logic [IDX_W-1:0]            o_stale_set_idx,
    output gen_t                        o_stale_set_gen,
    output logic                        o_write_lost,
    output logic                        o_stale_clear_valid,
    output logic [IDX_W-1:0]            o_stale_clear_idx,
    output gen_t                        o_stale_clear_gen,
    input  logic                        i_cancel_valid,
    output logic                        o_cancel_ready,
    input  logic [IDX_W-1:0]            i_cancel_idx,
    input  gen_t                        i_cancel_gen,

    // a far snoop took the data of this waiting WriteBack
    input logic             i_wb_taken_valid,
    input logic [IDX_W-1:0] i_wb_taken_idx,

    // occupancy
    output logic [    OCC_W-1:0] o_occ,
    output logic [ACK_OCC_W-1:0] o_occ_ack,

    output logic     o_err_valid,
    output err_rec_t o_err
);

  // answered entries owe their requester a local answer and never send
  typedef enum logic [3:0] {
    ENT_IDLE          = 4'd0,
    ENT_FREE          = 4'd1,
    ENT_READ          = 4'd2,
    ENT_DELIVER       = 4'd3,
    ENT_WRITE         = 4'd4,
    ENT_WRITE_DATA    = 4'd5,
    ENT_WRITE_SEND    = 4'd6,
    ENT_WAIT          = 4'd7,
    ENT_WAIT_ANSWERED = 4'd8,
    ENT_ANSWER        = 4'd9,
    ENT_DROP          = 4'd10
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

  // allocation, conflict lookup stage 1; an Evict, and every request while the link
  // is disabled, is answered at once without an entry
  logic req_at_once;
  logic at_once_fire;
  logic at_once_valid_r;
  fab_rsp_t at_once_rsp_r;
  logic at_once_taken;
  gen_t alloc_gen;
  logic tx_req_valid_r;
  msg_hdr_t tx_req_r;
  logic tx_req_free;
  logic look_proceed;
  logic look_send;
  idx_t look_idx;
  logic cancel_load;

  assign req_at_once = (i_req.opcode == FREQ_EVICT) || !i_link_en;
  assign tx_req_free = !tx_req_valid_r || i_tx_req_ready;
  assign o_req_ready  = i_rst_n
                        && (req_at_once ? (!at_once_valid_r || at_once_taken)
                                        : (next_valid && i_look_ready && !i_hold_new));
  assign alloc_fire = i_req_valid && o_req_ready && !req_at_once;
  assign at_once_fire = i_req_valid && o_req_ready && req_at_once;
  assign alloc_gen = gen_advance(gen_r[next_idx], stale_r[next_idx]);

  assign o_look_valid = alloc_fire;
  assign o_look_entry = next_idx;
  assign o_look_addr = i_req.addr[LINE_W-1:0];

  // A waiting Cancel holds the lookup results back, so it never meets a request
  // for the send register.
  assign o_look_hold = !tx_req_free || i_cancel_valid;
  assign cancel_load = tx_req_free && i_cancel_valid;
  assign o_cancel_ready = cancel_load;

  // lookup stage 2: a request goes to the link only when its line is clear, and
  // an entry already answered leaves without sending
  assign look_proceed = i_look_res_valid && i_look_res_proceed;
  assign look_idx = i_look_res_entry;
  assign look_send = look_proceed && (state_r[look_idx] == ENT_WAIT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_req_valid_r  <= 1'b0;
      at_once_valid_r <= 1'b0;
    end else begin
      if (tx_req_free) tx_req_valid_r <= look_send || cancel_load;
      if (at_once_fire) at_once_valid_r <= 1'b1;
      else if (at_once_taken) at_once_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cancel_load) begin
      tx_req_r.opcode <= LOP_CANCEL;
      tx_req_r.shared <= 1'b0;
      tx_req_r.tag    <= LTAG_W'(i_cancel_idx);
      tx_req_r.gen    <= i_cancel_gen;
      tx_req_r.addr   <= '0;
    end else if (look_send) begin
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
    if (at_once_fire) begin
      at_once_rsp_r.opcode <= (i_req.opcode == FREQ_EVICT) ? FRSP_COMP : FRSP_ERR_RESP;
      at_once_rsp_r.id     <= i_req.id;
      at_once_rsp_r.idx    <= '0;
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
  logic ldat_valid_r;
  logic ldat_advance;
  logic lrsp_order_hold;

  // a CancelAck waits until the data message ahead of it has been judged, so a late
  // CompData always meets its stale mark
  assign lrsp_order_hold = lrsp_valid_r && (lrsp_r.hdr.opcode == LOP_CANCEL_ACK) && ldat_valid_r
                           && !ldat_advance;
  assign lrsp_advance = (!link_rsp_valid_r || link_rsp_taken) && !lrsp_order_hold;
  assign o_lrsp_ready = i_rst_n && (!lrsp_valid_r || lrsp_advance);
  assign lrsp_fire = lrsp_valid_r && lrsp_advance;
  assign lrsp_idx = IDX_W'(lrsp_r.hdr.tag);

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
  rx_dat_t ldat_r;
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

  // local write data to the link; during a drain it is taken and dropped
  logic wdat_entry_ok;
  logic wdat_fire;
  logic wdat_forward;
  logic wdat_drop;
  idx_t wdat_idx;
  logic tx_dat_valid_r;
  tx_dat_t tx_dat_r;

  assign wdat_idx = IDX_W'(i_wdat.id[BID_ENTRY_W-1:0]);
  assign wdat_entry_ok = (i_wdat.id[FAB_ID_W-1-:2] == BID_OUT)
                         && (32'(i_wdat.id[BID_ENTRY_W-1:0]) < TRACKER_DEPTH)
                         && (state_r[wdat_idx] == ENT_WRITE_DATA);
  assign o_wdat_ready = i_rst_n && (!tx_dat_valid_r || i_tx_dat_ready);
  assign wdat_fire = i_wdat_valid && o_wdat_ready;
  assign wdat_forward = wdat_fire && wdat_entry_ok && !i_drain;
  assign wdat_drop = wdat_fire && wdat_entry_ok && i_drain;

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

  // write data left on the link, or was discarded by a drain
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
                    && (state_r[IDX_W'(mark_r[m].tag)] != ENT_WAIT_ANSWERED)
                    && (gen_r[IDX_W'(mark_r[m].tag)] == mark_r[m].gen);
    end
  end

  // local answers owed by containment
  logic [TRACKER_DEPTH-1:0] answer_set;
  logic [TRACKER_DEPTH-1:0] answer_comp;
  logic [TRACKER_DEPTH-1:0] answer_pending;
  logic answer_valid;
  logic answer_ready;
  idx_t answer_idx;
  logic answer_is_comp;
  logic answer_rsp_valid_r;
  fab_rsp_t answer_rsp_r;
  idx_t answer_rsp_idx_r;
  logic answer_taken;
  logic answer_done;

  dcb_out_tracker_answer #(
      .DEPTH(TRACKER_DEPTH)
  ) u_answer (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_set     (answer_set),
      .i_set_comp(answer_comp),
      .o_valid   (answer_valid),
      .i_ready   (answer_ready),
      .o_idx     (answer_idx),
      .o_comp    (answer_is_comp),
      .o_pending (answer_pending)
  );

  assign answer_ready = !answer_rsp_valid_r || answer_taken;
  assign answer_done  = answer_taken && (state_r[answer_rsp_idx_r] == ENT_ANSWER);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) answer_rsp_valid_r <= 1'b0;
    else if (answer_ready) answer_rsp_valid_r <= answer_valid;
  end

  always_ff @(posedge i_clk) begin
    if (answer_ready && answer_valid) begin
      answer_rsp_r.opcode <= answer_is_comp ? FRSP_COMP : FRSP_ERR_RESP;
      answer_rsp_r.id     <= requester_r[answer_idx];
      answer_rsp_r.idx    <= bridge_id(BID_OUT, BID_ENTRY_W'(answer_idx));
      answer_rsp_idx_r    <= answer_idx;
    end
  end

  // timer expiry; a link response taken for the entry in the same cycle wins
  logic expire_hit;
  logic expire_sent;
  logic wb_taken_hit;

  assign expire_hit = i_expire_valid && live[i_expire_idx] && (gen_r[i_expire_idx] == i_expire_gen)
                      && ((state_r[i_expire_idx] == ENT_WAIT)
                          || (state_r[i_expire_idx] == ENT_READ)
                          || (state_r[i_expire_idx] == ENT_WRITE))
                      && !(lrsp_take && !lrsp_cancel_ack && (lrsp_idx == i_expire_idx))
                      && !(ldat_take && (ldat_idx == i_expire_idx));
  assign expire_sent = (state_r[i_expire_idx] != ENT_WAIT)
                       || (look_send && (look_idx == i_expire_idx));

  // the far snoop took the data, so the WriteBack is complete without sending
  assign wb_taken_hit = i_wb_taken_valid && (state_r[i_wb_taken_idx] == ENT_WAIT)
                        && (op_r[i_wb_taken_idx] == FREQ_WRITE_BACK)
                        && !(look_send && (look_idx == i_wb_taken_idx))
                        && !(expire_hit && (i_expire_idx == i_wb_taken_idx));

  assign o_stale_set_valid = expire_hit && expire_sent;
  assign o_stale_set_idx = i_expire_idx;
  assign o_stale_set_gen = i_expire_gen;

  // a WriteBack that left and timed out may have lost its line, so the link goes down
  assign o_write_lost = o_stale_set_valid && (op_r[i_expire_idx] == FREQ_WRITE_BACK);

  assign o_stale_clear_valid = lrsp_fire && lrsp_clear_stale;
  assign o_stale_clear_idx = lrsp_idx;
  assign o_stale_clear_gen = lrsp_r.hdr.gen;

  // timers start at allocation and stop when the far response is taken
  assign o_start_valid = alloc_fire;
  assign o_start_idx = next_idx;
  assign o_start_gen = alloc_gen;
  assign o_stop_valid = {ldat_take, lrsp_take && !lrsp_cancel_ack};
  assign o_stop_idx = {ldat_idx, lrsp_idx};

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
    if (wdat_drop) state_done[wdat_idx] = ENT_FREE;
    if (sent_free) state_done[sent_idx] = ENT_FREE;
    if (answer_done) state_done[answer_rsp_idx_r] = ENT_FREE;
    for (int e = 0; e < TRACKER_DEPTH; e++) begin
      if (state_r[e] == ENT_DROP) state_done[e] = ENT_FREE;
    end
  end

  // entry updates
  always_comb begin
    state_nxt   = state_done;
    gen_nxt     = gen_r;
    stale_nxt   = stale_r;
    arrived_nxt = arrived_r;
    answer_set  = '0;
    answer_comp = '0;

    for (int m = 0; m < NUM_MARKS; m++) begin
      if (mark_hit[m]) arrived_nxt[IDX_W'(mark_r[m].tag)] = 1'b1;
    end

    if (alloc_fire) begin
      state_nxt[next_idx]   = ENT_WAIT;
      gen_nxt[next_idx]     = alloc_gen;
      arrived_nxt[next_idx] = 1'b0;
    end
    if (look_send) state_nxt[look_idx] = (op_r[look_idx] == FREQ_WRITE_BACK) ? ENT_WRITE : ENT_READ;
    if (look_proceed && (state_r[look_idx] == ENT_WAIT_ANSWERED)) begin
      state_nxt[look_idx] = (answer_pending[look_idx]
                             && !(answer_taken && (answer_rsp_idx_r == look_idx)))
                            ? ENT_ANSWER : ENT_DROP;
    end

    if (expire_hit) begin
      answer_set[i_expire_idx] = 1'b1;
      state_nxt[i_expire_idx]  = expire_sent ? ENT_ANSWER : ENT_WAIT_ANSWERED;
      if (expire_sent) stale_nxt[i_expire_idx][i_expire_gen] = 1'b1;
    end
    if (wb_taken_hit) begin
      answer_set[i_wb_taken_idx]  = 1'b1;
      answer_comp[i_wb_taken_idx] = 1'b1;
      state_nxt[i_wb_taken_idx]   = ENT_WAIT_ANSWERED;
    end

    // drain: reads answer ErrResp, WriteBacks without CompDBID answer Comp
    if (i_drain) begin
      for (int e = 0; e < TRACKER_DEPTH; e++) begin
        if ((state_nxt[e] == ENT_WAIT) || (state_nxt[e] == ENT_READ)
            || (state_nxt[e] == ENT_WRITE)) begin
          answer_set[e]  = 1'b1;
          answer_comp[e] = op_r[e] == FREQ_WRITE_BACK;
          state_nxt[e]   = (state_nxt[e] == ENT_WAIT) ? ENT_WAIT_ANSWERED : ENT_ANSWER;
        end
      end
    end

    if (lrsp_fire && lrsp_clear_stale) stale_nxt[lrsp_idx][lrsp_r.hdr.gen] = 1'b0;
    if (ldat_fire && ldat_clear_stale) stale_nxt[ldat_idx][ldat_r.hdr.gen] = 1'b0;
    if (i_clear_stale) stale_nxt = '0;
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

  // unsent writebacks
  always_comb begin
    for (int e = 0; e < TRACKER_DEPTH; e++) begin
      o_look_write[e] = (state_r[e] == ENT_WAIT) && (op_r[e] == FREQ_WRITE_BACK);
    end
  end

  // occupancy, idle and drained
  logic [OCC_W-1:0] occ_r;
  logic [ACK_OCC_W-1:0] occ_ack_r;
  logic idle_r;
  logic drained_r;
  logic pipe_empty;
  logic [OCC_W-1:0] occ_sum;
  logic [ACK_OCC_W-1:0] occ_ack_sum;

  always_comb begin
    occ_sum     = '0;
    occ_ack_sum = '0;
    for (int e = 0; e < TRACKER_DEPTH; e++) occ_sum = occ_sum + OCC_W'(live[e]);
    for (int e = 0; e < COMPACK_DEPTH; e++) occ_ack_sum = occ_ack_sum + ACK_OCC_W'(ack_live[e]);
  end

  assign pipe_empty = !tx_req_valid_r && !tx_dat_valid_r && !at_once_valid_r && !link_rsp_valid_r
                      && !dat_valid_r && !answer_rsp_valid_r && !answer_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_r     <= '0;
      occ_ack_r <= '0;
      idle_r    <= 1'b1;
      drained_r <= 1'b0;
    end else begin
      occ_r     <= occ_sum;
      occ_ack_r <= occ_ack_sum;
      idle_r    <= (live == '0) && (ack_live == '0);
      drained_r <= i_drain && (live == '0) && (ack_live == '0) && pipe_empty;
    end
  end

  assign o_occ     = occ_r;
  assign o_occ_ack = occ_ack_r;
  assign o_idle    = idle_r;
  assign o_drained = drained_r;

  // responses to local requesters: at-once answers, link responses and
  // containment answers in turn
  localparam int unsigned RSP_SOURCES = 3;
  localparam int unsigned SRC_AT_ONCE = 0;
  localparam int unsigned SRC_LINK = 1;
  localparam int unsigned SRC_ANSWER = 2;

  logic [RSP_SOURCES-1:0] rsp_req;
  logic [RSP_SOURCES-1:0] rsp_grant;
  logic [RSP_SOURCES-1:0] rsp_hold_grant_r;
  logic rsp_hold_r;
  logic [RSP_SOURCES-1:0] rsp_arb_grant;
  logic [$clog2(RSP_SOURCES)-1:0] rsp_arb_idx_unused;

  assign rsp_req[SRC_AT_ONCE] = at_once_valid_r;
  assign rsp_req[SRC_LINK]    = link_rsp_valid_r;
  assign rsp_req[SRC_ANSWER]  = answer_rsp_valid_r;

  dcb_rr_arb #(
      .N(RSP_SOURCES)
  ) u_rsp_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (rsp_req),
      .i_advance  (o_rsp_valid && i_rsp_ready),
      .o_grant    (rsp_arb_grant),
      .o_grant_idx(rsp_arb_idx_unused)
  );

  assign rsp_grant   = rsp_hold_r ? rsp_hold_grant_r : rsp_arb_grant;
  assign o_rsp_valid = rsp_req != '0;

  always_comb begin
    o_rsp = link_rsp_r;
    if (rsp_grant[SRC_AT_ONCE]) o_rsp = at_once_rsp_r;
    else if (rsp_grant[SRC_ANSWER]) o_rsp = answer_rsp_r;
  end

  assign at_once_taken  = i_rsp_ready && rsp_grant[SRC_AT_ONCE];
  assign link_rsp_taken = i_rsp_ready && rsp_grant[SRC_LINK];
  assign answer_taken   = i_rsp_ready && rsp_grant[SRC_ANSWER];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_hold_r       <= 1'b0;
      rsp_hold_grant_r <= '0;
    end else begin
      rsp_hold_r       <= o_rsp_valid && !i_rsp_ready;
      rsp_hold_grant_r <= rsp_grant;
    end
  end

  // error records
  err_rec_t lrsp_err;
  err_rec_t ldat_err;
  err_rec_t expire_err;

  always_comb begin
    expire_err = '0;
    expire_err.cause = ERR_TIMEOUT;
    expire_err.cls = CLS_REQ;
    case (op_r[i_expire_idx])
      FREQ_READ_UNIQUE: expire_err.opcode = LOP_READ_UNIQUE;
      FREQ_WRITE_BACK:  expire_err.opcode = LOP_WRITE_BACK;
      default:          expire_err.opcode = LOP_READ_SHARED;
    endcase
    expire_err.tag = LTAG_W'(i_expire_idx);
    expire_err.gen = i_expire_gen;
  end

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
      .i_exp_valid(expire_hit),
      .i_exp      (expire_err),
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
    @(posedge i_clk) disable iff (!i_rst_n)
        i_look_res_valid |-> (state_r[look_idx] == ENT_WAIT) || (state_r[look_idx] == ENT_WAIT_ANSWERED);
  endproperty

  property p_cancel_apart;
    @(posedge i_clk) disable iff (!i_rst_n) cancel_load |-> !i_look_res_valid;
  endproperty

  property p_stale_clear_marked;
    @(posedge i_clk) disable iff (!i_rst_n)
        o_stale_clear_valid |-> stale_r[o_stale_clear_idx][o_stale_clear_gen];
  endproperty

  property p_stale_set_fresh;
    @(posedge i_clk) disable iff (!i_rst_n)
        o_stale_set_valid |-> !stale_r[o_stale_set_idx][o_stale_set_gen];
  endproperty

  property p_answer_one_source;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        rsp_grant
    ) && (o_rsp_valid == (rsp_grant != '0));
  endproperty

  property p_drained_idle;
    @(posedge i_clk) disable iff (!i_rst_n) o_drained |-> o_idle;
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
  a_cancel_apart :
  assert property (p_cancel_apart);
  a_stale_clear_marked :
  assert property (p_stale_clear_marked);
  a_stale_set_fresh :
  assert property (p_stale_set_fresh);
  a_answer_one_source :
  assert property (p_answer_one_source);
  a_drained_idle :
  assert property (p_drained_idle);
  a_ack_outstanding :
  assert property (p_ack_outstanding);

endmodule
