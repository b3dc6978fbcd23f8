module dcb_out_tracker
  import dcb_pkg::*;
  import dcb_out_tracker_pkg::*;
#(
    parameter int unsigned TRACKER_DEPTH = TRACKER_DEPTH_DEFAULT,
    parameter int unsigned LINE_W = LINE_MAX_W,
    parameter int unsigned ERR_QUEUE_DEPTH = 4,
    localparam int unsigned IDX_W = $clog2(TRACKER_DEPTH),
    localparam int unsigned ACK_IDX_W = $clog2(COMPACK_DEPTH),
    localparam int unsigned STOPS = 2,
    localparam int unsigned LOST_W = 2,
    localparam int unsigned AGE_W = 8,
    localparam int unsigned OCC_W = $clog2(TRACKER_DEPTH + 1),
    localparam int unsigned ACK_OCC_W = $clog2(COMPACK_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // local requests
    input  logic     i_req_valid,
    output logic     o_req_ready,
    input  fab_req_t i_req,

    // local CompAck
    input  logic     i_ack_valid,
    output logic     o_ack_ready,
    input  fab_rsp_t i_ack,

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

    // timebase, seen only by the answer-bound assertion
    input logic             i_tick,
    input logic [AGE_W-1:0] i_tick_count,

    output logic                  o_err_valid,
    output err_rec_t              o_err,
    output logic     [LOST_W-1:0] o_err_lost
);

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
  entry_state_t [TRACKER_DEPTH-1:0] state_r;
  entry_state_t [TRACKER_DEPTH-1:0] state_nxt;
  entry_state_t [TRACKER_DEPTH-1:0] state_done;
  gen_t         [TRACKER_DEPTH-1:0] gen_r;
  gen_t         [TRACKER_DEPTH-1:0] gen_nxt;
  stale_mask_t  [TRACKER_DEPTH-1:0] stale_r;
  stale_mask_t  [TRACKER_DEPTH-1:0] stale_nxt;
  logic         [TRACKER_DEPTH-1:0] arrived_r;
  logic         [TRACKER_DEPTH-1:0] arrived_nxt;
  fab_id_t      [TRACKER_DEPTH-1:0] requester_r;
  fab_req_op_e  [TRACKER_DEPTH-1:0] op_r;
  logic         [TRACKER_DEPTH-1:0] live;
  logic         [TRACKER_DEPTH-1:0] used;
  logic         [TRACKER_DEPTH-1:0] avail;
  logic         [TRACKER_DEPTH-1:0] wdat_due;

  always_comb begin
    for (int e = 0; e < TRACKER_DEPTH; e++) begin
      live[e]     = (state_r[e] != ENT_IDLE) && (state_r[e] != ENT_FREE);
      used[e]     = state_r[e] != ENT_IDLE;
      avail[e]    = !live[e] && (stale_r[e] != '1);
      wdat_due[e] = state_r[e] == ENT_WRITE_DATA;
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

  // allocation and conflict lookup stage 1; an Evict, and every request while
  // the link is disabled, is answered at once without an entry
  logic req_at_once;
  logic at_once_ready;
  logic at_once_fire;
  fab_rsp_t at_once_rsp;
  gen_t alloc_gen;

  // The hold for quiesce is registered again here, so it reaches the fabric input from a
  // register of this unit. Containment allows for the extra cycle before it reports quiesced.
  logic hold_new_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) hold_new_r <= 1'b0;
    else hold_new_r <= i_hold_new;
  end

  assign req_at_once = (i_req.opcode == FREQ_EVICT) || !i_link_en;
  assign o_req_ready  = i_rst_n
                        && (req_at_once ? at_once_ready
                                        : (next_valid && i_look_ready && !hold_new_r));
  assign alloc_fire = i_req_valid && o_req_ready && !req_at_once;
  assign at_once_fire = i_req_valid && o_req_ready && req_at_once;
  assign alloc_gen = gen_advance(gen_r[next_idx], stale_r[next_idx]);

  assign at_once_rsp = '{
          opcode: (i_req.opcode == FREQ_EVICT) ? FRSP_COMP : FRSP_ERR_RESP,
          id: i_req.id,
          idx: '0
      };

  assign o_look_valid = alloc_fire;
  assign o_look_entry = next_idx;
  assign o_look_addr = i_req.addr[LINE_W-1:0];

  // lookup stage 2: a request goes to the link only when its line is clear, and
  // an entry already answered leaves without sending
  logic look_proceed;
  logic look_send;
  idx_t look_idx;
  logic send_busy;
  logic wdat_expected;
  logic wdat_forward;
  logic wdat_drop;
  idx_t wdat_idx;

  assign look_proceed = i_look_res_valid && i_look_res_proceed;
  assign look_idx = i_look_res_entry;
  assign look_send = look_proceed && (state_r[look_idx] == ENT_WAIT);

  dcb_out_tracker_send #(
      .DEPTH(TRACKER_DEPTH)
  ) u_send (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_look_send    (look_send),
      .i_look_idx     (look_idx),
      .i_look_op      (op_r[look_idx]),
      .i_look_gen     (gen_r[look_idx]),
      .i_look_addr    (line_addr_t'(i_look_res_addr)),
      .o_look_hold    (o_look_hold),
      .i_cancel_valid (i_cancel_valid),
      .o_cancel_ready (o_cancel_ready),
      .i_cancel_idx   (i_cancel_idx),
      .i_cancel_gen   (i_cancel_gen),
      .i_stale        (stale_r),
      .o_tx_req_valid (o_tx_req_valid),
      .i_tx_req_ready (i_tx_req_ready),
      .o_tx_req       (o_tx_req),
      .i_wdat_valid   (i_wdat_valid),
      .o_wdat_ready   (o_wdat_ready),
      .i_wdat         (i_wdat),
      .i_wdat_due     (wdat_due),
      .i_gen          (gen_r),
      .i_drain        (i_drain),
      .o_wdat_expected(wdat_expected),
      .o_wdat_forward (wdat_forward),
      .o_wdat_drop    (wdat_drop),
      .o_wdat_idx     (wdat_idx),
      .o_tx_dat_valid (o_tx_dat_valid),
      .i_tx_dat_ready (i_tx_dat_ready),
      .o_tx_dat       (o_tx_dat),
      .o_busy         (send_busy)
  );

  // link responses and read data
  logic lrsp_fire;
  logic lrsp_take;
  logic lrsp_cancel_ack;
  logic lrsp_clear_stale;
  idx_t lrsp_idx;
  link_op_e lrsp_opcode;
  gen_t lrsp_gen;
  logic lrsp_err_valid;
  err_rec_t lrsp_err;
  logic ldat_fire;
  logic ldat_take;
  logic ldat_clear_stale;
  idx_t ldat_idx;
  gen_t ldat_gen;
  logic ldat_err_valid;
  err_rec_t ldat_err;
  logic link_rsp_valid;
  logic link_rsp_taken;
  fab_rsp_t link_rsp;
  logic dat_taken;
  idx_t dat_idx;
  logic [COMPACK_DEPTH-1:0] ack_live;
  logic recv_busy;

  dcb_out_tracker_recv #(
      .DEPTH(TRACKER_DEPTH)
  ) u_recv (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_lrsp_valid      (i_lrsp_valid),
      .o_lrsp_ready      (o_lrsp_ready),
      .i_lrsp            (i_lrsp),
      .i_ldat_valid      (i_ldat_valid),
      .o_ldat_ready      (o_ldat_ready),
      .i_ldat            (i_ldat),
      .i_live            (live),
      .i_used            (used),
      .i_state           (state_r),
      .i_gen             (gen_r),
      .i_stale           (stale_r),
      .i_requester       (requester_r),
      .o_lrsp_fire       (lrsp_fire),
      .o_lrsp_take       (lrsp_take),
      .o_lrsp_cancel_ack (lrsp_cancel_ack),
      .o_lrsp_clear_stale(lrsp_clear_stale),
      .o_lrsp_idx        (lrsp_idx),
      .o_lrsp_opcode     (lrsp_opcode),
      .o_lrsp_gen        (lrsp_gen),
      .o_lrsp_err_valid  (lrsp_err_valid),
      .o_lrsp_err        (lrsp_err),
      .o_ldat_fire       (ldat_fire),
      .o_ldat_take       (ldat_take),
      .o_ldat_clear_stale(ldat_clear_stale),
      .o_ldat_idx        (ldat_idx),
      .o_ldat_gen        (ldat_gen),
      .o_ldat_err_valid  (ldat_err_valid),
      .o_ldat_err        (ldat_err),
      .o_link_rsp_valid  (link_rsp_valid),
      .i_link_rsp_taken  (link_rsp_taken),
      .o_link_rsp        (link_rsp),
      .o_dat_valid       (o_dat_valid),
      .i_dat_ready       (i_dat_ready),
      .o_dat             (o_dat),
      .o_dat_taken       (dat_taken),
      .o_dat_idx         (dat_idx),
      .i_ack_valid       (i_ack_valid),
      .o_ack_ready       (o_ack_ready),
      .i_ack             (i_ack),
      .o_ack_alloc_valid (o_ack_alloc_valid),
      .o_ack_alloc_entry (o_ack_alloc_entry),
      .o_ack_alloc_from  (o_ack_alloc_from),
      .o_ack_free_valid  (o_ack_free_valid),
      .o_ack_free_entry  (o_ack_free_entry),
      .o_ack_live        (ack_live),
      .o_busy            (recv_busy)
  );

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
    bypass_idx   = dat_idx;
    if (dat_taken && (stale_r[dat_idx] != '1)) begin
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

  // local answers: owed answers, link responses and at-once answers
  logic [TRACKER_DEPTH-1:0] answer_set;
  logic [TRACKER_DEPTH-1:0] answer_comp;
  logic [TRACKER_DEPTH-1:0] answer_pending;
  logic answer_taken;
  idx_t answer_idx;
  logic answer_done;
  logic answer_busy;

  dcb_out_tracker_answer #(
      .DEPTH(TRACKER_DEPTH)
  ) u_answer (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_set          (answer_set),
      .i_set_comp     (answer_comp),
      .i_requester    (requester_r),
      .o_pending      (answer_pending),
      .i_at_once_valid(at_once_fire),
      .o_at_once_ready(at_once_ready),
      .i_at_once      (at_once_rsp),
      .i_link_valid   (link_rsp_valid),
      .o_link_taken   (link_rsp_taken),
      .i_link         (link_rsp),
      .o_answer_taken (answer_taken),
      .o_answer_idx   (answer_idx),
      .o_rsp_valid    (o_rsp_valid),
      .i_rsp_ready    (i_rsp_ready),
      .o_rsp          (o_rsp),
      .o_busy         (answer_busy)
  );

  assign answer_done = answer_taken && (state_r[answer_idx] == ENT_ANSWER);

  // timer expiry; a link response taken for the entry in the same cycle wins
  logic expire_hit;
  logic expire_sent;
  logic wb_taken_hit;
  logic stale_set;
  logic write_lost;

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

  assign stale_set = expire_hit && expire_sent;

  // a WriteBack that left and timed out may have lost its line, so the link goes down
  assign write_lost = stale_set && (op_r[i_expire_idx] == FREQ_WRITE_BACK);

  // Events for containment are registered here. A stale mark set in the cycle
  // of the drain's clear is dropped, as it is in the table.
  logic stale_set_valid_r;
  idx_t stale_set_idx_r;
  gen_t stale_set_gen_r;
  logic write_lost_r;
  logic stale_clear_valid_r;
  idx_t stale_clear_idx_r;
  gen_t stale_clear_gen_r;
  logic start_valid_r;
  idx_t start_idx_r;
  gen_t start_gen_r;
  logic [STOPS-1:0] stop_valid_r;
  idx_t [STOPS-1:0] stop_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_set_valid_r   <= 1'b0;
      write_lost_r        <= 1'b0;
      stale_clear_valid_r <= 1'b0;
      start_valid_r       <= 1'b0;
      stop_valid_r        <= '0;
    end else begin
      stale_set_valid_r   <= stale_set && !i_clear_stale;
      write_lost_r        <= write_lost;
      stale_clear_valid_r <= lrsp_fire && lrsp_clear_stale && !i_clear_stale;
      start_valid_r       <= alloc_fire;
      stop_valid_r        <= {ldat_take, lrsp_take && !lrsp_cancel_ack};
    end
  end

  always_ff @(posedge i_clk) begin
    stale_set_idx_r   <= i_expire_idx;
    stale_set_gen_r   <= i_expire_gen;
    stale_clear_idx_r <= lrsp_idx;
    stale_clear_gen_r <= lrsp_gen;
    start_idx_r       <= next_idx;
    start_gen_r       <= alloc_gen;
    stop_idx_r        <= {ldat_idx, lrsp_idx};
  end

  assign o_stale_set_valid = stale_set_valid_r;
  assign o_stale_set_idx = stale_set_idx_r;
  assign o_stale_set_gen = stale_set_gen_r;
  assign o_write_lost = write_lost_r;
  assign o_stale_clear_valid = stale_clear_valid_r;
  assign o_stale_clear_idx = stale_clear_idx_r;
  assign o_stale_clear_gen = stale_clear_gen_r;

  // timers start at allocation and stop when the far response is taken
  assign o_start_valid = start_valid_r;
  assign o_start_idx = start_idx_r;
  assign o_start_gen = start_gen_r;
  assign o_stop_valid = stop_valid_r;
  assign o_stop_idx = stop_idx_r;

  // response-side updates, which never meet an entry that waits for its lookup
  always_comb begin
    state_done = state_r;
    if (lrsp_take) begin
      case (lrsp_opcode)
        LOP_COMP_DBID:  state_done[lrsp_idx] = ENT_WRITE_DATA;
        LOP_CANCEL_ACK: ;
        default:        state_done[lrsp_idx] = ENT_FREE;
      endcase
    end
    if (ldat_take) state_done[ldat_idx] = ENT_DELIVER;
    if (dat_taken) state_done[dat_idx] = ENT_FREE;
    if (wdat_forward) state_done[wdat_idx] = ENT_WRITE_SEND;
    if (wdat_drop) state_done[wdat_idx] = ENT_FREE;
    if (sent_free) state_done[sent_idx] = ENT_FREE;
    if (answer_done) state_done[answer_idx] = ENT_FREE;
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
                             && !(answer_taken && (answer_idx == look_idx)))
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

    if (lrsp_fire && lrsp_clear_stale) stale_nxt[lrsp_idx][lrsp_gen] = 1'b0;
    if (ldat_fire && ldat_clear_stale) stale_nxt[ldat_idx][ldat_gen] = 1'b0;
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

  assign pipe_empty = !send_busy && !recv_busy && !answer_busy;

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

  // error records
  dcb_out_tracker_err #(
      .QUEUE_DEPTH(ERR_QUEUE_DEPTH)
  ) u_err (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rsp_valid(lrsp_err_valid),
      .i_rsp      (lrsp_err),
      .i_dat_valid(ldat_err_valid),
      .i_dat      (ldat_err),
      .i_exp_valid(expire_hit),
      .i_exp_tag  (LTAG_W'(i_expire_idx)),
      .i_exp_gen  (i_expire_gen),
      .i_exp_op   (op_r[i_expire_idx]),
      .o_err_valid(o_err_valid),
      .o_err      (o_err),
      .o_lost     (o_err_lost)
  );

  // assertions
  if ((TRACKER_DEPTH < 32) || (TRACKER_DEPTH > 256)) begin : g_depth_check
    $error("TRACKER_DEPTH out of range");
  end

  // stalled transfers
  property p_rsp_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid && !i_rsp_ready |=> o_rsp_valid && $stable(
        o_rsp
    );
  endproperty

  property p_req_stable;
    @(posedge i_clk) disable iff (!i_rst_n) i_req_valid && !o_req_ready |=> i_req_valid && $stable(
        i_req
    );
  endproperty

  property p_lrsp_stable;
    @(posedge i_clk) disable iff (!i_rst_n) i_lrsp_valid && !o_lrsp_ready |=> i_lrsp_valid
        && $stable(
        i_lrsp
    );
  endproperty

  property p_ldat_stable;
    @(posedge i_clk) disable iff (!i_rst_n) i_ldat_valid && !o_ldat_ready |=> i_ldat_valid
        && $stable(
        i_ldat
    );
  endproperty

  property p_wdat_stable;
    @(posedge i_clk) disable iff (!i_rst_n) i_wdat_valid && !o_wdat_ready |=> i_wdat_valid
        && $stable(
        i_wdat
    );
  endproperty

  a_rsp_stable :
  assert property (p_rsp_stable);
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
    @(posedge i_clk) disable iff (!i_rst_n) i_wdat_valid |-> wdat_expected;
  endproperty

  property p_sent_expected;
    @(posedge i_clk) disable iff (!i_rst_n) i_sent_valid |-> sent_free;
  endproperty

  property p_look_waiting;
    @(posedge i_clk) disable iff (!i_rst_n)
        i_look_res_valid |-> (state_r[look_idx] == ENT_WAIT) || (state_r[look_idx] == ENT_WAIT_ANSWERED);
  endproperty

  property p_stale_clear_marked;
    @(posedge i_clk) disable iff (!i_rst_n)
        lrsp_fire && lrsp_clear_stale |-> stale_r[lrsp_idx][lrsp_gen];
  endproperty

  property p_stale_set_fresh;
    @(posedge i_clk) disable iff (!i_rst_n) stale_set |-> !stale_r[i_expire_idx][i_expire_gen];
  endproperty

  property p_drained_idle;
    @(posedge i_clk) disable iff (!i_rst_n) o_drained |-> o_idle;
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
  a_look_waiting :
  assert property (p_look_waiting);
  a_stale_clear_marked :
  assert property (p_stale_clear_marked);
  a_stale_set_fresh :
  assert property (p_stale_set_fresh);
  a_drained_idle :
  assert property (p_drained_idle);

  // Every entry is freed exactly once per allocation. The owed bits follow
  // the allocation and free events alone, apart from the state table.
  logic [TRACKER_DEPTH-1:0] owed_r;
  logic [TRACKER_DEPTH-1:0][2:0] free_count;
  logic [COMPACK_DEPTH-1:0] ack_owed_r;

  always_comb begin
    free_count = '0;
    if (lrsp_take && (lrsp_opcode != LOP_COMP_DBID) && (lrsp_opcode != LOP_CANCEL_ACK)) begin
      free_count[lrsp_idx] = free_count[lrsp_idx] + 1'b1;
    end
    if (dat_taken) free_count[dat_idx] = free_count[dat_idx] + 1'b1;
    if (wdat_drop) free_count[wdat_idx] = free_count[wdat_idx] + 1'b1;
    if (sent_free) free_count[sent_idx] = free_count[sent_idx] + 1'b1;
    if (answer_done) free_count[answer_idx] = free_count[answer_idx] + 1'b1;
    for (int e = 0; e < TRACKER_DEPTH; e++) begin
      if (state_r[e] == ENT_DROP) free_count[e] = free_count[e] + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r     <= '0;
      ack_owed_r <= '0;
    end else begin
      for (int e = 0; e < TRACKER_DEPTH; e++) begin
        if (free_count[e] != '0) owed_r[e] <= 1'b0;
      end
      if (alloc_fire) owed_r[next_idx] <= 1'b1;
      if (o_ack_free_valid) ack_owed_r[o_ack_free_entry] <= 1'b0;
      if (o_ack_alloc_valid) ack_owed_r[o_ack_alloc_entry] <= 1'b1;
    end
  end

  property p_free_once(int e);
    @(posedge i_clk) disable iff (!i_rst_n) (free_count[e] <= 3'd1) && ((free_count[e] == '0) || owed_r[e])
        && !(alloc_fire && (next_idx == IDX_W'(e)) && owed_r[e]) && (owed_r[e] == live[e]);
  endproperty

  property p_ack_free_once;
    @(posedge i_clk) disable iff (!i_rst_n) (!o_ack_free_valid || ack_owed_r[o_ack_free_entry])
        && (!o_ack_alloc_valid || !ack_owed_r[o_ack_alloc_entry])
        && !(o_ack_alloc_valid && o_ack_free_valid && (o_ack_alloc_entry == o_ack_free_entry))
        && (ack_owed_r == ack_live);
  endproperty

  // Every accepted request is answered within TICK_COUNT ticks of the timer
  // start plus ANSWER_LATENCY cycles. Cycles in which the response or data
  // output is stalled by the fabric are not counted.
  localparam int unsigned ANSWER_LATENCY = TRACKER_DEPTH + 16;
  localparam int unsigned LATE_W = 16;

  logic [TRACKER_DEPTH-1:0] accepted_r;
  logic [TRACKER_DEPTH-1:0] timing_r;
  logic [TRACKER_DEPTH-1:0][AGE_W-1:0] ticks_r;
  logic [TRACKER_DEPTH-1:0][LATE_W-1:0] late_r;
  logic [TRACKER_DEPTH-1:0] answered;
  logic output_stall;

  always_comb begin
    answered = '0;
    if (link_rsp_taken) answered[IDX_W'(link_rsp.idx[BID_ENTRY_W-1:0])] = 1'b1;
    if (dat_taken) answered[dat_idx] = 1'b1;
    if (answer_taken) answered[answer_idx] = 1'b1;
  end

  assign output_stall = (o_rsp_valid && !i_rsp_ready) || (o_dat_valid && !i_dat_ready);

  // the timer starts a cycle after acceptance, so ticks count from the cycle after that
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_r <= '0;
      timing_r   <= '0;
      ticks_r    <= '0;
      late_r     <= '0;
    end else begin
      for (int e = 0; e < TRACKER_DEPTH; e++) begin
        timing_r[e] <= accepted_r[e] && !answered[e];
        if (answered[e]) begin
          accepted_r[e] <= 1'b0;
        end
        if (timing_r[e] && i_tick && (ticks_r[e] < i_tick_count)) begin
          ticks_r[e] <= ticks_r[e] + 1'b1;
        end
        if (timing_r[e] && (ticks_r[e] >= i_tick_count) && !output_stall && (late_r[e] != '1)) begin
          late_r[e] <= late_r[e] + 1'b1;
        end
      end
      if (alloc_fire) begin
        accepted_r[next_idx] <= 1'b1;
        timing_r[next_idx]   <= 1'b0;
        ticks_r[next_idx]    <= '0;
        late_r[next_idx]     <= '0;
      end
    end
  end

  property p_answer_bound(int e);
    @(posedge i_clk) disable iff (!i_rst_n) accepted_r[e] |-> 32'(late_r[e]) <= ANSWER_LATENCY;
  endproperty

  for (genvar e = 0; e < TRACKER_DEPTH; e++) begin : g_entry_assert
    a_free_once :
    assert property (p_free_once(e));
    a_answer_bound :
    assert property (p_answer_bound(e));
  end

  a_ack_free_once :
  assert property (p_ack_free_once);

endmodule
