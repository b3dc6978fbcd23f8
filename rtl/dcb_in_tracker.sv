module dcb_in_tracker
  import dcb_pkg::*;
  import dcb_conflict_pkg::*;
  import dcb_filter_pkg::*;
  import dcb_in_tracker_pkg::*;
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
    output logic       [TRACKER_DEPTH-1:0] o_look_write,
    output logic                           o_look_snp_data_valid,
    output logic       [      ENTRY_W-1:0] o_look_snp_data_entry,

    // lines of entries, kept by the conflict unit and read one cycle ahead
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
    output logic                            o_start_valid,
    output logic [ENTRY_W-1:0]              o_start_idx,
    output logic [        1:0]              o_stop_valid,
    output logic [        1:0][ENTRY_W-1:0] o_stop_idx,
    input  logic                            i_expire_valid,
    input  logic [ENTRY_W-1:0]              i_expire_idx,
    input  logic                            i_drain,
    input  logic                            i_hold,
    output logic                            o_drained,
    output logic                            o_idle,
    output logic [COUNT_W-1:0]              o_busy,

    input  logic                 i_log_closed,
    output logic                 o_err_valid,
    output err_rec_t             o_err,
    output logic [IN_LOST_W-1:0] o_err_lost
);

  localparam int unsigned ERR_DEPTH = 8;
  localparam int unsigned NUM_CLEARS = 4;
  localparam int unsigned NUM_ERR_SRC = 6;

  // entry table
  entry_state_e [TRACKER_DEPTH-1:0] state_r;
  entry_state_e [TRACKER_DEPTH-1:0] state_nxt;
  entry_kind_e  [TRACKER_DEPTH-1:0] kind_r;
  ltag_t        [TRACKER_DEPTH-1:0] tag_r;
  gen_t         [TRACKER_DEPTH-1:0] gen_r;
  fab_id_t      [TRACKER_DEPTH-1:0] home_r;
  logic         [TRACKER_DEPTH-1:0] cancel_r;
  logic         [TRACKER_DEPTH-1:0] mapped_r;
  logic         [TRACKER_DEPTH-1:0] held_r;
  logic         [      COUNT_W-1:0] free_count_r;
  logic         [TRACKER_DEPTH-1:0] free_vec;

  // free entry offer
  logic                             free_valid;
  logic         [      ENTRY_W-1:0] free_idx;

  dcb_pick_staged #(
      .DEPTH(TRACKER_DEPTH)
  ) u_free_pick (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_bits (free_vec),
      .o_valid(free_valid),
      .o_idx  (free_idx)
  );

  // allocation, reverse maps and fabric requests
  logic                                      alloc_valid;
  link_op_e                                  alloc_op;
  ltag_t                                     alloc_tag;
  gen_t                                      alloc_gen;
  logic                                      mark_valid;
  logic        [   ENTRY_W-1:0]              mark_entry;
  logic                                      ack_valid;
  msg_hdr_t                                  ack_msg;
  logic        [NUM_CLEARS-1:0]              clear_valid;
  logic        [NUM_CLEARS-1:0][ENTRY_W-1:0] clear_entry;
  logic        [NUM_CLEARS-1:0]              clear_snoop;
  ltag_t       [NUM_CLEARS-1:0]              clear_tag;
  ltag_t                                     wdat_tag;
  logic                                      wdat_live;
  gen_t                                      wdat_gen;
  logic        [   ENTRY_W-1:0]              wdat_entry;
  ltag_t                                     wdat_check_tag;
  logic                                      wdat_check_live;
  gen_t                                      wdat_check_gen;
  logic        [   ENTRY_W-1:0]              wdat_check_entry;
  logic        [   ENTRY_W-1:0]              ldat_entry;
  logic                                      alloc_err_valid;
  err_rec_t                                  alloc_err;
  logic                                      issue;
  logic                                      issue_far;
  logic                                      issue_snp;
  logic        [   ENTRY_W-1:0]              issue_idx;
  entry_kind_e                               issue_kind;
  logic                                      req_issue;
  logic        [   ENTRY_W-1:0]              req_issue_idx;
  fab_req_op_e                               req_issue_op;
  logic                                      room_req;
  logic                                      rsp_room;
  logic                                      alloc_idle;

  dcb_in_tracker_alloc #(
      .TRACKER_DEPTH(TRACKER_DEPTH),
      .LINE_W       (LINE_W),
      .SNOOP_FLOOR  (SNOOP_FLOOR),
      .NUM_CLEARS   (NUM_CLEARS)
  ) u_alloc (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_lreq_valid      (i_lreq_valid),
      .o_lreq_ready      (o_lreq_ready),
      .i_lreq            (i_lreq),
      .i_lsnp_valid      (i_lsnp_valid),
      .o_lsnp_ready      (o_lsnp_ready),
      .i_lsnp            (i_lsnp),
      .i_hold            (i_hold),
      .i_drain           (i_drain),
      .o_freq_valid      (o_freq_valid),
      .i_freq_ready      (i_freq_ready),
      .o_freq            (o_freq),
      .o_fsnp_valid      (o_fsnp_valid),
      .i_fsnp_ready      (i_fsnp_ready),
      .o_fsnp            (o_fsnp),
      .i_free_valid      (free_valid),
      .i_free_idx        (free_idx),
      .i_free_count      (free_count_r),
      .o_alloc_valid     (alloc_valid),
      .o_alloc_op        (alloc_op),
      .o_alloc_tag       (alloc_tag),
      .o_alloc_gen       (alloc_gen),
      .o_look_valid      (o_look_valid),
      .i_look_ready      (i_look_ready),
      .o_look_entry      (o_look_entry),
      .o_look_snoop      (o_look_snoop),
      .o_look_addr       (o_look_addr),
      .i_issue_req_valid (req_issue),
      .i_issue_req_op    (req_issue_op),
      .i_issue_req_entry (req_issue_idx),
      .i_issue_req_addr  (i_line_rd_addr[1]),
      .i_issue_snp_valid (issue_snp && !cancel_r[issue_idx]),
      .i_issue_snp_op    ((issue_kind == KIND_SNP_UNIQUE) ? FSNP_UNIQUE : FSNP_SHARED),
      .i_issue_snp_entry (issue_idx),
      .i_issue_snp_addr  (i_look_res_addr),
      .o_room_req        (room_req),
      .o_room_snp        (o_look_room_snp),
      .o_idle            (alloc_idle),
      .o_mark_valid      (mark_valid),
      .o_mark_entry      (mark_entry),
      .i_ack_room        (rsp_room),
      .o_ack_valid       (ack_valid),
      .o_ack             (ack_msg),
      .i_clear_valid     (clear_valid),
      .i_clear_entry     (clear_entry),
      .i_clear_snoop     (clear_snoop),
      .i_clear_tag       (clear_tag),
      .i_wdat_tag        (wdat_tag),
      .o_wdat_live       (wdat_live),
      .o_wdat_gen        (wdat_gen),
      .o_wdat_entry      (wdat_entry),
      .i_wdat_check_tag  (wdat_check_tag),
      .o_wdat_check_live (wdat_check_live),
      .o_wdat_check_gen  (wdat_check_gen),
      .o_wdat_check_entry(wdat_check_entry),
      .o_err_valid       (alloc_err_valid),
      .o_err             (alloc_err)
  );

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
  logic                             flt_load;
  logic         [      ENTRY_W-1:0] flt_idx;
  logic                             fres_valid;
  logic         [TRACKER_DEPTH-1:0] fres_hit;
  far_outcome_e                     fres_outcome;
  entry_state_e                     fres_next;
  logic                             go_take;
  logic         [TRACKER_DEPTH-1:0] go_hit;
  logic                             retry_wake_r;
  logic                             freed_any;
  logic                             flt_idle;
  logic         [TRACKER_DEPTH-1:0] flt_due_vec;
  logic         [TRACKER_DEPTH-1:0] flt_wait_vec;
  logic         [TRACKER_DEPTH-1:0] snoop_wait_vec;
  logic         [TRACKER_DEPTH-1:0] freeing_vec;
  far_op_e      [TRACKER_DEPTH-1:0] flt_op_vec;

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

  // Read data reported sent before the drain reached the transmitter has left on the link.
  // The drain is taken as old only after five cycles, to cover the transmitter's own
  // register and the sent report's path with its input register.
  logic [              4:0] drain_age_r;
  logic                     drain_old;
  logic [TRACKER_DEPTH-1:0] data_left_r;
  logic [TRACKER_DEPTH-1:0] unpin_vec;

  assign drain_old = &drain_age_r;

  // The drain sweep writes the line of a read whose data has left poisoned, so that read
  // no longer pins its way during the drain. While the drain is young, a read whose data
  // flit may be on its way out counts as sent too.
  always_comb begin
    for (int e = 0; e < TRACKER_DEPTH; e++) begin
      unpin_vec[e] = i_drain && kind_read(kind_r[e]) && !cancel_r[e]
                     && (((state_r[e] == ST_COMPACK) && data_left_r[e])
                         || ((state_r[e] == ST_SENDING) && !drain_old));
    end
  end

  dcb_in_tracker_filter #(
      .TRACKER_DEPTH(TRACKER_DEPTH),
      .LINE_W       (LINE_W)
  ) u_filter (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_due           (flt_due_vec),
      .i_op            (flt_op_vec),
      .i_waiting       (flt_wait_vec),
      .i_snooping      (snoop_wait_vec),
      .i_free          (free_vec),
      .i_unpin         (unpin_vec),
      .i_freed_any     (freed_any),
      .o_line_rd_entry (o_line_rd_entry[0]),
      .i_line_rd_addr  (i_line_rd_addr[0]),
      .o_issue_rd_entry(o_line_rd_entry[1]),
      .o_far_valid     (o_far_valid),
      .i_far_ready     (i_far_ready),
      .o_far           (o_far),
      .i_far_res_valid (i_far_res_valid),
      .i_far_res       (i_far_res),
      .i_pin_set       (i_pin_set),
      .o_pin_ways      (o_pin_ways),
      .i_go_valid      (i_go_valid),
      .i_go_entry      (i_go_entry),
      .i_wake          (i_wake),
      .o_load          (flt_load),
      .o_load_idx      (flt_idx),
      .o_res_valid     (fres_valid),
      .o_res_hit       (fres_hit),
      .o_res_outcome   (fres_outcome),
      .o_go_take       (go_take),
      .o_go_hit        (go_hit),
      .o_retry_wake    (retry_wake_r),
      .o_held          (held_r),
      .i_issue_room    (room_req),
      .o_issue_valid   (req_issue),
      .o_issue_idx     (req_issue_idx),
      .o_idle          (flt_idle)
  );

  always_comb begin
    case (fres_outcome)
      FRES_GO, FRES_HELD_E: fres_next = ST_ISSUE;
      FRES_SNOOP: fres_next = ST_SNOOP_WAIT;
      FRES_NOT_E: fres_next = ST_STALE_COMP;
      FRES_REMOVED: fres_next = ST_FREE;
      default: fres_next = ST_RETRY;
    endcase
  end

  always_comb begin
    case (kind_r[req_issue_idx])
      KIND_READ_UNIQUE: req_issue_op = FREQ_READ_UNIQUE;
      KIND_WRITE_BACK:  req_issue_op = FREQ_WRITE_BACK;
      default:          req_issue_op = FREQ_READ_SHARED;
    endcase
  end

  // home responses, link data and CompAck
  logic                       hrsp_upd;
  logic         [ENTRY_W-1:0] hrsp_idx;
  entry_state_e               hrsp_next;
  logic                       hrsp_home;
  logic                       hrsp_push;
  msg_hdr_t                   hrsp_msg;
  logic                       hrsp_end;
  logic                       hdat_upd;
  logic         [ENTRY_W-1:0] hdat_idx;
  entry_state_e               hdat_next;
  logic                       hdat_home;
  logic                       snp_data_valid;
  logic                       sent_upd;
  logic         [ENTRY_W-1:0] sent_idx;
  entry_state_e               sent_next;
  logic                       sent_clear;
  logic                       cack_upd;
  logic         [ENTRY_W-1:0] cack_idx;
  entry_state_e               cack_next;
  logic         [        2:0] home_err_valid;
  err_rec_t     [        2:0] home_err;
  logic                       home_idle;

  dcb_in_tracker_home #(
      .TRACKER_DEPTH(TRACKER_DEPTH)
  ) u_home (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_state         (state_r),
      .i_kind          (kind_r),
      .i_cancel        (cancel_r),
      .i_held          (held_r),
      .i_mapped        (mapped_r),
      .i_tag           (tag_r),
      .i_gen           (gen_r),
      .i_home          (home_r),
      .i_hrsp_valid    (i_hrsp_valid),
      .o_hrsp_ready    (o_hrsp_ready),
      .i_hrsp          (i_hrsp),
      .i_hdat_valid    (i_hdat_valid),
      .o_hdat_ready    (o_hdat_ready),
      .i_hdat          (i_hdat),
      .i_rsp_room      (rsp_room),
      .o_hrsp_upd      (hrsp_upd),
      .o_hrsp_idx      (hrsp_idx),
      .o_hrsp_next     (hrsp_next),
      .o_hrsp_home     (hrsp_home),
      .o_hrsp_push     (hrsp_push),
      .o_hrsp_msg      (hrsp_msg),
      .o_hdat_upd      (hdat_upd),
      .o_hdat_idx      (hdat_idx),
      .o_hdat_next     (hdat_next),
      .o_hdat_home     (hdat_home),
      .o_snp_data_valid(snp_data_valid),
      .o_tx_dat_valid  (o_tx_dat_valid),
      .i_tx_dat_ready  (i_tx_dat_ready),
      .o_tx_dat        (o_tx_dat),
      .i_sent_valid    (i_sent_valid),
      .i_sent          (i_sent),
      .o_sent_upd      (sent_upd),
      .o_sent_idx      (sent_idx),
      .o_sent_next     (sent_next),
      .o_sent_clear    (sent_clear),
      .o_frsp_valid    (o_frsp_valid),
      .i_frsp_ready    (i_frsp_ready),
      .o_frsp          (o_frsp),
      .o_cack_upd      (cack_upd),
      .o_cack_idx      (cack_idx),
      .o_cack_next     (cack_next),
      .o_err_valid     (home_err_valid),
      .o_err           (home_err),
      .o_idle          (home_idle)
  );

  // data of a read sent before the drain
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_age_r <= '0;
      data_left_r <= '0;
    end else begin
      drain_age_r <= {drain_age_r[3:0], i_drain};
      for (int e = 0; e < TRACKER_DEPTH; e++) begin
        if (alloc_valid && (free_idx == ENTRY_W'(e))) data_left_r[e] <= 1'b0;
        else if (sent_upd && (sent_idx == ENTRY_W'(e)) && !drain_old) data_left_r[e] <= 1'b1;
      end
    end
  end

  assign hrsp_end = hrsp_upd && ((hrsp_next == ST_FREE) || (hrsp_next == ST_REMOVE));

  // Expiries are registered at the port, because containment drives them from
  // logic. An entry whose wait started in the port cycle ignores the expiry.
  logic               expire_valid_r;
  logic [ENTRY_W-1:0] expire_idx_r;
  logic               expire_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) expire_valid_r <= 1'b0;
    else expire_valid_r <= i_expire_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_expire_valid) expire_idx_r <= i_expire_idx;
  end

  assign expire_valid = expire_valid_r && !(o_start_valid && (o_start_idx == expire_idx_r));

  // far write data, cancel work and link responses
  logic                       ldat_upd;
  logic                       fdat_upd;
  logic         [ENTRY_W-1:0] fdat_idx;
  entry_state_e               fdat_next;
  logic                       fdat_clear;
  logic                       svc_ack;
  logic                       svc_poison;
  logic         [ENTRY_W-1:0] svc_idx;
  entry_state_e               svc_next;
  logic                       svc_clear;
  logic                       expire_upd;
  logic                       write_err_valid;
  err_rec_t                   write_err;
  logic                       write_idle;

  dcb_in_tracker_write #(
      .TRACKER_DEPTH(TRACKER_DEPTH)
  ) u_write (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_state           (state_r),
      .i_kind            (kind_r),
      .i_cancel          (cancel_r),
      .i_held            (held_r),
      .i_mapped          (mapped_r),
      .i_tag             (tag_r),
      .i_gen             (gen_r),
      .i_home            (home_r),
      .i_ldat_valid      (i_ldat_valid),
      .o_ldat_ready      (o_ldat_ready),
      .i_ldat            (i_ldat),
      .o_wdat_tag        (wdat_tag),
      .i_wdat_live       (wdat_live),
      .i_wdat_gen        (wdat_gen),
      .i_wdat_entry      (wdat_entry),
      .o_ldat_upd        (ldat_upd),
      .o_ldat_entry      (ldat_entry),
      .o_wdat_check_tag  (wdat_check_tag),
      .i_wdat_check_live (wdat_check_live),
      .i_wdat_check_gen  (wdat_check_gen),
      .i_wdat_check_entry(wdat_check_entry),
      .o_fdat_valid      (o_fdat_valid),
      .i_fdat_ready      (i_fdat_ready),
      .o_fdat            (o_fdat),
      .o_fdat_upd        (fdat_upd),
      .o_fdat_idx        (fdat_idx),
      .o_fdat_next       (fdat_next),
      .o_fdat_clear      (fdat_clear),
      .o_svc_ack         (svc_ack),
      .o_svc_poison      (svc_poison),
      .o_svc_idx         (svc_idx),
      .o_svc_next        (svc_next),
      .o_svc_clear       (svc_clear),
      .i_expire_valid    (expire_valid),
      .i_expire_idx      (expire_idx_r),
      .o_expire_upd      (expire_upd),
      .i_hrsp_push       (hrsp_push),
      .i_hrsp_msg        (hrsp_msg),
      .i_ack_push        (ack_valid),
      .i_ack_msg         (ack_msg),
      .o_rsp_room        (rsp_room),
      .o_tx_rsp_valid    (o_tx_rsp_valid),
      .i_tx_rsp_ready    (i_tx_rsp_ready),
      .o_tx_rsp          (o_tx_rsp),
      .o_err_valid       (write_err_valid),
      .o_err             (write_err),
      .o_idle            (write_idle)
  );

  // A read that ends in the drain without its data having left removes its line, because
  // the far socket never received it and the sweep would otherwise write it poisoned.
  logic         cack_remove;
  logic         svc_remove;
  entry_state_e cack_end_next;
  entry_state_e svc_end_next;

  assign cack_remove = i_drain && kind_read(kind_r[cack_idx])
                       && (!data_left_r[cack_idx] || cancel_r[cack_idx]);
  assign svc_remove = i_drain && kind_read(kind_r[svc_idx])
                      && (!data_left_r[svc_idx] || cancel_r[svc_idx]);
  assign cack_end_next = ((cack_next == ST_FREE) && cack_remove) ? ST_REMOVE : cack_next;
  assign svc_end_next = ((svc_next == ST_FREE) && svc_remove) ? ST_REMOVE : svc_next;

  // entry table, its updates and the containment events
  dcb_in_tracker_table #(
      .TRACKER_DEPTH(TRACKER_DEPTH),
      .NUM_CLEARS   (NUM_CLEARS)
  ) u_table (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_alloc_valid        (alloc_valid),
      .i_free_idx           (free_idx),
      .i_alloc_op           (alloc_op),
      .i_alloc_tag          (alloc_tag),
      .i_alloc_gen          (alloc_gen),
      .i_mark_valid         (mark_valid),
      .i_mark_entry         (mark_entry),
      .i_alloc_idle         (alloc_idle),
      .i_issue              (issue),
      .i_issue_idx          (issue_idx),
      .i_issue_far          (issue_far),
      .i_flt_load           (flt_load),
      .i_flt_idx            (flt_idx),
      .i_fres_valid         (fres_valid),
      .i_fres_hit           (fres_hit),
      .i_fres_next          (fres_next),
      .i_go_hit             (go_hit),
      .i_retry_wake         (retry_wake_r),
      .i_req_issue          (req_issue),
      .i_req_issue_idx      (req_issue_idx),
      .i_freeing_vec        (freeing_vec),
      .i_flt_idle           (flt_idle),
      .o_freed_any          (freed_any),
      .i_hrsp               (i_hrsp),
      .i_hrsp_upd           (hrsp_upd),
      .i_hrsp_idx           (hrsp_idx),
      .i_hrsp_next          (hrsp_next),
      .i_hrsp_home          (hrsp_home),
      .i_hrsp_end           (hrsp_end),
      .i_hdat               (i_hdat),
      .i_hdat_upd           (hdat_upd),
      .i_hdat_idx           (hdat_idx),
      .i_hdat_next          (hdat_next),
      .i_hdat_home          (hdat_home),
      .i_snp_data_valid     (snp_data_valid),
      .i_sent_upd           (sent_upd),
      .i_sent_idx           (sent_idx),
      .i_sent_next          (sent_next),
      .i_sent_clear         (sent_clear),
      .i_cack_upd           (cack_upd),
      .i_cack_idx           (cack_idx),
      .i_cack_next          (cack_end_next),
      .i_home_idle          (home_idle),
      .i_ldat_upd           (ldat_upd),
      .i_wdat_entry         (ldat_entry),
      .i_fdat_upd           (fdat_upd),
      .i_fdat_idx           (fdat_idx),
      .i_fdat_next          (fdat_next),
      .i_fdat_clear         (fdat_clear),
      .i_svc_ack            (svc_ack),
      .i_svc_poison         (svc_poison),
      .i_svc_idx            (svc_idx),
      .i_svc_next           (svc_end_next),
      .i_svc_clear          (svc_clear),
      .i_expire_upd         (expire_upd),
      .i_expire_idx         (expire_idx_r),
      .i_write_idle         (write_idle),
      .o_clear_valid        (clear_valid),
      .o_clear_entry        (clear_entry),
      .o_clear_snoop        (clear_snoop),
      .o_clear_tag          (clear_tag),
      .o_state              (state_r),
      .o_state_nxt          (state_nxt),
      .o_kind               (kind_r),
      .o_tag                (tag_r),
      .o_gen                (gen_r),
      .o_home               (home_r),
      .o_cancel             (cancel_r),
      .o_mapped             (mapped_r),
      .o_free_count         (free_count_r),
      .o_free_vec           (free_vec),
      .o_look_free          (o_look_free),
      .o_look_answered      (o_look_answered),
      .o_look_write         (o_look_write),
      .o_look_snp_data_valid(o_look_snp_data_valid),
      .o_look_snp_data_entry(o_look_snp_data_entry),
      .i_drain              (i_drain),
      .o_start_valid        (o_start_valid),
      .o_start_idx          (o_start_idx),
      .o_stop_valid         (o_stop_valid),
      .o_stop_idx           (o_stop_idx),
      .o_idle               (o_idle),
      .o_drained            (o_drained),
      .o_busy               (o_busy)
  );

  // fault records
  logic     [NUM_ERR_SRC-1:0] err_push;
  err_rec_t [NUM_ERR_SRC-1:0] err_push_data;
  err_rec_t                   expire_err;

  // overdue far write data is logged against the CompDBID that asked for it
  assign expire_err = '{
          cause: ERR_TIMEOUT,
          cls: CLS_RSP,
          opcode: LOP_COMP_DBID,
          tag: tag_r[expire_idx_r],
          gen: gen_r[expire_idx_r],
          flit_num: '0
      };

  assign err_push      = {expire_upd, home_err_valid, write_err_valid, alloc_err_valid};
  assign err_push_data = {expire_err, home_err, write_err, alloc_err};

  dcb_in_tracker_err #(
      .DEPTH (ERR_DEPTH),
      .PUSHES(NUM_ERR_SRC)
  ) u_err (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_log_closed(i_log_closed),
      .i_push      (err_push),
      .i_push_data (err_push_data),
      .o_err_valid (o_err_valid),
      .o_err       (o_err),
      .o_lost      (o_err_lost)
  );

  // assertions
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

  property p_hits_decoded;
    @(posedge i_clk) disable iff (!i_rst_n) (fres_valid == (fres_hit != '0))
        && (go_take == (go_hit != '0)) && $onehot0(fres_hit) && $onehot0(go_hit);
  endproperty

  property p_req_issue;
    @(posedge i_clk) disable iff (!i_rst_n) req_issue |-> (state_r[req_issue_idx] == ST_ISSUE);
  endproperty

  a_issue_in_lookup :
  assert property (p_issue_in_lookup);
  a_result_kind :
  assert property (p_result_kind);
  a_hits_decoded :
  assert property (p_hits_decoded);
  a_req_issue :
  assert property (p_req_issue);

endmodule
