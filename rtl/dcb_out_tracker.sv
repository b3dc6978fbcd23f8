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
    localparam int unsigned LOST_W = OUT_LOST_W,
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

    // line whose data a far snoop has just taken from the local caches
    input logic              i_taken_valid,
    input logic [LINE_W-1:0] i_taken_addr,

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
    output req_check_t o_tx_req_check,
    input  tag_event_t i_tx_req_withdrawn,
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
    input  logic                        i_link_up,
    input  logic                        i_hold_new,
    input  logic                        i_drain,
    input  logic                        i_clear_stale,
    output logic                        o_drained,
    output logic                        o_idle,
    output logic                        o_start_valid,
    output logic [IDX_W-1:0]            o_start_idx,
    output gen_t                        o_start_gen,
    output logic [AGE_W-1:0]            o_start_age,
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

    // timebase
    input logic             i_tick,
    input logic [AGE_W-1:0] i_tick_count,

    input  logic                  i_log_closed,
    output logic                  o_err_valid,
    output err_rec_t              o_err,
    output logic     [LOST_W-1:0] o_err_lost
);

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [NUM_GEN-1:0] stale_mask_t;

  // entry table
  entry_state_t [TRACKER_DEPTH-1:0] state_r;
  gen_t         [TRACKER_DEPTH-1:0] gen_r;
  stale_mask_t  [TRACKER_DEPTH-1:0] stale_r;
  stale_mask_t  [TRACKER_DEPTH-1:0] cleared_r;
  fab_id_t      [TRACKER_DEPTH-1:0] requester_r;
  fab_req_op_e  [TRACKER_DEPTH-1:0] op_r;
  logic         [TRACKER_DEPTH-1:0] live;
  logic         [TRACKER_DEPTH-1:0] used;
  logic         [TRACKER_DEPTH-1:0] avail;
  logic         [TRACKER_DEPTH-1:0] wdat_due;

  // free entry offer
  logic                             alloc_fire;
  logic                             next_valid;
  idx_t                             next_idx;
  logic                             bypass_valid;
  idx_t                             bypass_idx;
  logic                             bypass_hold;

  dcb_out_tracker_alloc #(
      .DEPTH(TRACKER_DEPTH)
  ) u_alloc (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_avail       (avail),
      .i_take        (alloc_fire),
      .i_bypass_valid(bypass_valid),
      .i_bypass_idx  (bypass_idx),
      .i_bypass_hold (bypass_hold),
      .o_next_valid  (next_valid),
      .o_next_idx    (next_idx)
  );

  // The hold for quiesce and the link enable are registered again here, so the
  // request port's ready and the lookup request leave from registers of this
  // unit. Containment allows for the extra cycle before it reports quiesced or
  // starts the drain.
  logic hold_new_r;
  logic link_en_r;
  logic link_up_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_new_r <= 1'b0;
      link_en_r  <= 1'b0;
      link_up_r  <= 1'b0;
    end else begin
      hold_new_r <= i_hold_new;
      link_en_r  <= i_link_en;
      link_up_r  <= i_link_up;
    end
  end

  // Request registers. The hold closes the request port only, and the requests
  // it finds in the registers take entries as usual.
  logic req_valid;
  logic req_take;
  fab_req_t req;
  logic req_taken;
  logic [AGE_W-1:0] req_age;
  logic req_expired;

  dcb_out_tracker_req #(
      .LINE_W(LINE_W),
      .AGE_W (AGE_W)
  ) u_req (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tick        (i_tick),
      .i_tick_count  (i_tick_count),
      .i_hold        (hold_new_r),
      .i_req_valid   (i_req_valid),
      .o_req_ready   (o_req_ready),
      .i_req         (i_req),
      .i_taken_valid (i_taken_valid),
      .i_taken_addr  (i_taken_addr),
      .o_head_valid  (req_valid),
      .i_head_take   (req_take),
      .o_head        (req),
      .o_head_taken  (req_taken),
      .o_head_age    (req_age),
      .o_head_expired(req_expired)
  );

  // allocation and conflict lookup stage 1; an Evict, every request while the
  // link is disabled, and a request that expired before it got an entry are
  // answered at once without an entry
  logic req_at_once;
  logic at_once_ready;
  logic at_once_fire;
  logic at_once_comp;
  fab_rsp_t at_once_rsp;
  gen_t alloc_gen;

  // The lookup is offered without regard to the conflict unit's ready, and the
  // entry is taken in the cycle the ready accepts it.
  assign req_at_once = (req.opcode == FREQ_EVICT) || !link_en_r || req_expired;
  assign o_look_valid = req_valid && !req_at_once && next_valid;
  assign alloc_fire = o_look_valid && i_look_ready;
  assign at_once_fire = req_valid && req_at_once && at_once_ready;
  assign req_take = alloc_fire || at_once_fire;
  assign alloc_gen = gen_t'(gen_after(gen_r[next_idx], stale_r[next_idx]));

  assign at_once_comp = (req.opcode == FREQ_EVICT) || (req_expired && req_taken);

  // an expiry answered ErrResp here is logged as an entry's would be
  logic at_once_timeout;

  assign at_once_timeout = at_once_fire && req_expired && !at_once_comp;

  // An expired WriteBack that never left is answered ErrResp while the far home
  // still records this socket as owner, so the link is taken down as for an
  // entry whose WriteBack had left.
  logic table_write_lost;
  logic req_write_lost_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_write_lost_r <= 1'b0;
    end else begin
      req_write_lost_r <= at_once_timeout && link_up_r && (req.opcode == FREQ_WRITE_BACK);
    end
  end

  assign o_write_lost = table_write_lost || req_write_lost_r;
  assign at_once_rsp = '{
          opcode: at_once_comp ? FRSP_COMP : FRSP_ERR_RESP,
          id: req.id,
          idx: '0
      };

  assign o_look_entry = next_idx;
  assign o_look_addr = req.addr[LINE_W-1:0];

  // A request in the registers while the link is enabled will take an entry, so
  // the tracker is not idle. Quiesce waits for the requests that the hold found.
  logic req_waiting;

  assign req_waiting = req_valid && link_en_r;

  // lookup stage 2: a request goes to the link only when its line is clear, and
  // an entry already answered leaves without sending
  logic look_take;
  logic look_proceed;
  logic look_send;
  logic look_park;
  idx_t look_idx;
  logic send_hold;
  logic send_valid;
  idx_t send_idx;
  logic [LINE_W-1:0] send_line;
  logic send_busy;
  logic wdat_expected;
  logic wdat_fire;
  logic wdat_forward;
  idx_t wdat_idx;

  assign look_take = i_look_res_valid && !o_look_hold;
  assign look_proceed = look_take && i_look_res_proceed;
  assign look_idx = i_look_res_entry;
  assign look_send = look_proceed && (state_r[look_idx] == ENT_WAIT) && link_up_r;
  assign look_park = look_proceed && (state_r[look_idx] == ENT_WAIT) && !link_up_r;

  // Requests whose lookup proceeds while the link is down wait here with their
  // line instead of in the transmit queue. A full queue would hold every later
  // lookup and stop allocation, and a queued request could still leave after
  // its entry had answered.
  logic [TRACKER_DEPTH-1:0] parked;
  logic [TRACKER_DEPTH-1:0] park_candidates;
  logic release_r;
  logic park_valid_r;
  idx_t park_idx_r;
  logic pick_valid;
  idx_t pick_idx;
  logic park_send;
  logic park_gone;
  logic park_load;
  logic [LINE_W-1:0] park_addr;

  always_comb begin
    for (int e = 0; e < TRACKER_DEPTH; e++) parked[e] = state_r[e] == ENT_PARKED;
    park_candidates = parked;
    if (park_valid_r) park_candidates[park_idx_r] = 1'b0;
  end

  dcb_pick #(
      .WIDTH(TRACKER_DEPTH)
  ) u_pick_park (
      .i_bits (park_candidates),
      .o_valid(pick_valid),
      .o_idx  (pick_idx)
  );

  dcb_ram_1r1w #(
      .DEPTH(TRACKER_DEPTH),
      .WIDTH(LINE_W)
  ) u_park_addr (
      .i_clk    (i_clk),
      .i_wr_en  (look_park),
      .i_wr_addr(look_idx),
      .i_wr_data(i_look_res_addr),
      .i_rd_en  (park_load),
      .i_rd_addr(pick_idx),
      .o_rd_data(park_addr)
  );

  // once the link is up, parked requests leave ahead of any new lookup result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) release_r <= 1'b0;
    else release_r <= link_up_r && (parked != '0);
  end

  assign park_send = park_valid_r && release_r && !send_hold
                     && (state_r[park_idx_r] == ENT_PARKED);
  assign park_gone = park_valid_r && (state_r[park_idx_r] != ENT_PARKED);
  assign park_load = !park_valid_r || park_send || park_gone;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) park_valid_r <= 1'b0;
    else if (park_load) park_valid_r <= pick_valid;
  end

  always_ff @(posedge i_clk) begin
    if (park_load) park_idx_r <= pick_idx;
  end

  // send register, fed by a lookup result or a parked request
  assign o_look_hold = send_hold || release_r;
  assign send_valid = look_send || park_send;
  assign send_idx = park_send ? park_idx_r : look_idx;
  assign send_line = park_send ? park_addr : i_look_res_addr;

  // A request whose entry expired after it was handed over, and a Cancel whose mark
  // has cleared, are withdrawn in the send queue. The events leave from registers
  // loaded with the marks, so each change after the check at the push reaches the
  // message in the queue.
  logic tx_req_dead;
  tag_event_t stale_set_event;
  tag_event_t stale_clear_rsp;
  tag_event_t stale_clear_dat_r;
  tag_event_t withdrawn_r;
  logic clear_stale_r;

  always_comb begin
    o_tx_req_check = '0;
    o_tx_req_check.dead = tx_req_dead;
    o_tx_req_check.expired = '{valid: o_stale_set_valid, tag: LTAG_W'(o_stale_set_idx),
                               gen: o_stale_set_gen};
    o_tx_req_check.answered = '{valid: o_stale_clear_valid, tag: LTAG_W'(o_stale_clear_idx),
                                gen: o_stale_clear_gen};
  end

  dcb_out_tracker_send #(
      .DEPTH(TRACKER_DEPTH)
  ) u_send (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_look_send    (send_valid),
      .i_look_idx     (send_idx),
      .i_look_op      (op_r[send_idx]),
      .i_look_gen     (gen_r[send_idx]),
      .i_look_addr    (line_addr_t'(send_line)),
      .o_look_hold    (send_hold),
      .i_cancel_valid (i_cancel_valid),
      .o_cancel_ready (o_cancel_ready),
      .i_cancel_idx   (i_cancel_idx),
      .i_cancel_gen   (i_cancel_gen),
      .i_stale        (stale_r),
      .o_tx_req_valid (o_tx_req_valid),
      .i_tx_req_ready (i_tx_req_ready),
      .o_tx_req       (o_tx_req),
      .o_tx_req_dead  (tx_req_dead),
      .i_stale_set    (stale_set_event),
      .i_stale_clear_rsp(stale_clear_rsp),
      .i_stale_clear_dat(stale_clear_dat_r),
      .i_stale_clear_withdrawn(withdrawn_r),
      .i_stale_clear_all(clear_stale_r),
      .i_wdat_valid   (i_wdat_valid),
      .o_wdat_ready   (o_wdat_ready),
      .i_wdat         (i_wdat),
      .i_wdat_due     (wdat_due),
      .i_gen          (gen_r),
      .i_drain        (i_drain),
      .o_wdat_expected(wdat_expected),
      .o_wdat_fire    (wdat_fire),
      .o_wdat_forward (wdat_forward),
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
  idx_t link_rsp_idx;
  logic dat_taken;
  idx_t dat_idx;
  logic [COMPACK_DEPTH-1:0] ack_live;
  logic recv_busy;
  logic ack_alloc_valid;
  logic [ACK_IDX_W-1:0] ack_alloc_entry;
  idx_t ack_alloc_from;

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
      .i_cleared         (cleared_r),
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
      .o_link_rsp_idx    (link_rsp_idx),
      .o_dat_valid       (o_dat_valid),
      .i_dat_ready       (i_dat_ready),
      .o_dat             (o_dat),
      .o_dat_taken       (dat_taken),
      .o_dat_idx         (dat_idx),
      .i_ack_valid       (i_ack_valid),
      .o_ack_ready       (o_ack_ready),
      .i_ack             (i_ack),
      .o_ack_alloc_valid (ack_alloc_valid),
      .o_ack_alloc_entry (ack_alloc_entry),
      .o_ack_alloc_from  (ack_alloc_from),
      .o_ack_free_valid  (o_ack_free_valid),
      .o_ack_free_entry  (o_ack_free_entry),
      .o_ack_live        (ack_live),
      .o_busy            (recv_busy)
  );

  // Changes to the stale marks in the previous cycle, for the send register. The
  // set and the CancelAck clear are the registered events for containment.
  assign stale_set_event = '{valid: o_stale_set_valid, tag: LTAG_W'(o_stale_set_idx),
                             gen: o_stale_set_gen};
  assign stale_clear_rsp = '{valid: o_stale_clear_valid, tag: LTAG_W'(o_stale_clear_idx),
                             gen: o_stale_clear_gen};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_clear_dat_r <= '0;
      withdrawn_r       <= '0;
      clear_stale_r     <= 1'b0;
    end else begin
      stale_clear_dat_r <= '{valid: ldat_fire && ldat_clear_stale, tag: LTAG_W'(ldat_idx),
                             gen: ldat_gen};
      withdrawn_r       <= i_tx_req_withdrawn;
      clear_stale_r     <= i_clear_stale;
    end
  end

  // A read moves into the CompAck table when its data is taken from the link,
  // which depends on the fabric output's ready, so the conflict unit is told a
  // cycle later. The outbound entry frees no earlier than that.
  logic ack_alloc_valid_r;
  logic [ACK_IDX_W-1:0] ack_alloc_entry_r;
  idx_t ack_alloc_from_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ack_alloc_valid_r <= 1'b0;
    else ack_alloc_valid_r <= ack_alloc_valid;
  end

  always_ff @(posedge i_clk) begin
    ack_alloc_entry_r <= ack_alloc_entry;
    ack_alloc_from_r  <= ack_alloc_from;
  end

  assign o_ack_alloc_valid = ack_alloc_valid_r;
  assign o_ack_alloc_entry = ack_alloc_entry_r;
  assign o_ack_alloc_from  = ack_alloc_from_r;

  // Write data left on the link, or was discarded by a drain. The report is
  // registered first, because it comes from logic in link transmit.
  logic sent_valid_r;
  idx_t sent_idx_r;
  logic sent_free;
  idx_t sent_idx;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_valid_r <= 1'b0;
    end else begin
      sent_valid_r <= i_sent_valid && (i_sent.src == SRC_OUT)
                      && (32'(i_sent.handle) < TRACKER_DEPTH);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sent_valid) sent_idx_r <= IDX_W'(i_sent.handle);
  end

  assign sent_idx = sent_idx_r;
  assign sent_free = sent_valid_r && (state_r[sent_idx] == ENT_WRITE_SEND);

  // freed entries offered straight to the allocation; a delivered read has
  // left the conflict unit already
  always_comb begin
    bypass_valid = 1'b0;
    bypass_idx   = dat_idx;
    bypass_hold  = 1'b0;
    if (dat_taken && (stale_r[dat_idx] != '1)) begin
      bypass_valid = 1'b1;
    end else if (sent_free && (stale_r[sent_idx] != '1)) begin
      bypass_valid = 1'b1;
      bypass_idx   = sent_idx;
      bypass_hold  = 1'b1;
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

  logic expire_hit;
  logic stale_set;

  // entry table, its updates and the containment events
  dcb_out_tracker_table #(
      .TRACKER_DEPTH(TRACKER_DEPTH)
  ) u_table (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_alloc_fire(alloc_fire),
      .i_req_taken(req_taken),
      .i_next_idx(next_idx),
      .i_alloc_gen(alloc_gen),
      .i_alloc_age(req_age),
      .i_req(req),
      .i_look_proceed(look_proceed),
      .i_link_up(link_up_r),
      .i_look_idx(look_idx),
      .i_park_send(park_send),
      .i_park_idx(park_idx_r),
      .i_lrsp_fire(lrsp_fire),
      .i_lrsp_take(lrsp_take),
      .i_lrsp_cancel_ack(lrsp_cancel_ack),
      .i_lrsp_clear_stale(lrsp_clear_stale),
      .i_lrsp_idx(lrsp_idx),
      .i_lrsp_opcode(lrsp_opcode),
      .i_lrsp_gen(lrsp_gen),
      .i_ldat_fire(ldat_fire),
      .i_ldat_take(ldat_take),
      .i_ldat_clear_stale(ldat_clear_stale),
      .i_ldat_idx(ldat_idx),
      .i_ldat_gen(ldat_gen),
      .i_link_rsp_taken(link_rsp_taken),
      .i_link_rsp_idx(link_rsp_idx),
      .i_mark_valid(i_mark_valid),
      .i_mark(i_mark),
      .i_dat_taken(dat_taken),
      .i_dat_idx(dat_idx),
      .i_answer_pending(answer_pending),
      .i_answer_taken(answer_taken),
      .i_answer_idx(answer_idx),
      .i_answer_done(answer_done),
      .i_wdat_fire(wdat_fire),
      .i_wdat_idx(wdat_idx),
      .i_sent_free(sent_free),
      .i_sent_idx(sent_idx),
      .i_rsp_valid(o_rsp_valid),
      .i_rsp_ready(i_rsp_ready),
      .i_dat_valid(o_dat_valid),
      .i_dat_ready(i_dat_ready),
      .i_ack_alloc_valid(ack_alloc_valid),
      .i_ack_alloc_entry(ack_alloc_entry),
      .i_ack_free_valid(o_ack_free_valid),
      .i_ack_free_entry(o_ack_free_entry),
      .i_ack_live(ack_live),
      .o_answer_set(answer_set),
      .o_answer_comp(answer_comp),
      .o_state(state_r),
      .o_gen(gen_r),
      .o_stale(stale_r),
      .o_cleared(cleared_r),
      .o_op(op_r),
      .o_requester(requester_r),
      .o_live(live),
      .o_used(used),
      .o_avail(avail),
      .o_wdat_due(wdat_due),
      .o_look_free(o_look_free),
      .o_look_arrived(o_look_arrived),
      .o_look_write(o_look_write),
      .i_drain(i_drain),
      .i_clear_stale(i_clear_stale),
      .i_send_busy(send_busy),
      .i_recv_busy(recv_busy),
      .i_answer_busy(answer_busy),
      .i_req_waiting(req_waiting),
      .o_drained(o_drained),
      .o_idle(o_idle),
      .o_start_valid(o_start_valid),
      .o_start_idx(o_start_idx),
      .o_start_gen(o_start_gen),
      .o_start_age(o_start_age),
      .o_stop_valid(o_stop_valid),
      .o_stop_idx(o_stop_idx),
      .i_expire_valid(i_expire_valid),
      .i_expire_idx(i_expire_idx),
      .i_expire_gen(i_expire_gen),
      .i_wb_taken_valid(i_wb_taken_valid),
      .i_wb_taken_idx(i_wb_taken_idx),
      .o_expire_hit(expire_hit),
      .o_stale_set(stale_set),
      .o_stale_set_valid(o_stale_set_valid),
      .o_stale_set_idx(o_stale_set_idx),
      .o_stale_set_gen(o_stale_set_gen),
      .o_write_lost(table_write_lost),
      .o_stale_clear_valid(o_stale_clear_valid),
      .o_stale_clear_idx(o_stale_clear_idx),
      .o_stale_clear_gen(o_stale_clear_gen),
      .i_withdrawn(i_tx_req_withdrawn),
      .o_occ(o_occ),
      .o_occ_ack(o_occ_ack),
      .i_tick(i_tick),
      .i_tick_count(i_tick_count)
  );

  // error records
  dcb_out_tracker_err #(
      .QUEUE_DEPTH(ERR_QUEUE_DEPTH)
  ) u_err (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_log_closed   (i_log_closed),
      .i_rsp_valid    (lrsp_err_valid),
      .i_rsp          (lrsp_err),
      .i_dat_valid    (ldat_err_valid),
      .i_dat          (ldat_err),
      .i_exp_valid    (expire_hit),
      .i_exp_tag      (LTAG_W'(i_expire_idx)),
      .i_exp_gen      (i_expire_gen),
      .i_exp_op       (op_r[i_expire_idx]),
      .i_req_exp_valid(at_once_timeout),
      .i_req_exp_op   (req.opcode),
      .o_err_valid    (o_err_valid),
      .o_err          (o_err),
      .o_lost         (o_err_lost)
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
    @(posedge i_clk) disable iff (!i_rst_n) sent_valid_r |-> sent_free;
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

  // entries the conflict unit still holds
  logic [TRACKER_DEPTH-1:0] look_live;

  always_comb begin
    for (int e = 0; e < TRACKER_DEPTH; e++) begin
      look_live[e] = live[e] && (state_r[e] != ENT_DELIVER);
    end
  end

  property p_look_free_gone;
    @(posedge i_clk) disable iff (!i_rst_n) (o_look_free & look_live) == '0;
  endproperty

  property p_park_apart;
    @(posedge i_clk) disable iff (!i_rst_n) !(look_send && park_send) && !(look_park && link_up_r);
  endproperty

  // a request that expired in the request registers leaves them once the owed
  // answers ahead of it have gone
  logic [IDX_W+1:0] expired_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !(req_valid && req_expired) || req_take) expired_wait_r <= '0;
    else if (!(o_rsp_valid && !i_rsp_ready) && (expired_wait_r != '1)) begin
      expired_wait_r <= expired_wait_r + 1'b1;
    end
  end

  property p_expired_answered;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(expired_wait_r) <= TRACKER_DEPTH + 8;
  endproperty

  // quiesce closes the request port
  property p_closed_while_held;
    @(posedge i_clk) disable iff (!i_rst_n) i_req_valid && o_req_ready |-> !hold_new_r;
  endproperty

  // an expiry answered without an entry is queued, or counted lost, a cycle later
  property p_at_once_expiry_logged;
    @(posedge i_clk) disable iff (!i_rst_n)
        at_once_fire && req_expired && (at_once_rsp.opcode == FRSP_ERR_RESP)
        |=> ##1 $past(u_err.push[3]) || (o_err_lost != '0);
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
  a_park_apart :
  assert property (p_park_apart);
  a_expired_answered :
  assert property (p_expired_answered);
  a_look_free_gone :
  assert property (p_look_free_gone);
  a_closed_while_held :
  assert property (p_closed_while_held);
  a_at_once_expiry_logged :
  assert property (p_at_once_expiry_logged);

endmodule
