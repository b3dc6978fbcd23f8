module dcb_out_tracker_props
  import dcb_pkg::*;
#(
    localparam int unsigned DEPTH       = 32,
    localparam int unsigned TICK_PERIOD = 2,
    localparam int unsigned TICK_COUNT  = 2,
`ifdef VERILATOR
    localparam int unsigned MAX_REQS    = 256,
`else
    localparam int unsigned MAX_REQS    = 3,
`endif
    localparam int unsigned LIVE        = (MAX_REQS < DEPTH) ? MAX_REQS : DEPTH,
    localparam int unsigned BOUND       = TICK_COUNT * TICK_PERIOD + LIVE + 17,
    localparam int unsigned LINE_W      = 8,
    localparam int unsigned IDX_W       = $clog2(DEPTH),
    localparam int unsigned ACK_IDX_W   = $clog2(COMPACK_DEPTH),
    localparam int unsigned AGE_W       = 8,
    localparam int unsigned REQ_W       = $bits(fab_req_t),
    localparam int unsigned RSP_W       = $bits(fab_rsp_t),
    localparam int unsigned FDAT_W      = $bits(fab_dat_t),
    localparam int unsigned RXMSG_W     = $bits(rx_msg_t),
    localparam int unsigned RXDAT_W     = $bits(rx_dat_t),
    localparam int unsigned SENT_W      = $bits(tx_sent_t),
    localparam int unsigned MARKS_W     = NUM_MARKS * $bits(mark_t)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_tick,
    input logic i_watch,

    input logic                 i_req_valid,
    input logic [    REQ_W-1:0] i_req,
    input logic                 i_taken_valid,
    input logic [   LINE_W-1:0] i_taken_addr,
    input logic                 i_ack_valid,
    input logic [    RSP_W-1:0] i_ack,
    input logic                 i_wdat_valid,
    input logic [   FDAT_W-1:0] i_wdat,
    input logic                 i_rsp_ready,
    input logic                 i_dat_ready,
    input logic                 i_tx_req_ready,
    input logic                 i_tx_dat_ready,
    input logic                 i_sent_valid,
    input logic [   SENT_W-1:0] i_sent,
    input logic                 i_lrsp_valid,
    input logic [  RXMSG_W-1:0] i_lrsp,
    input logic                 i_ldat_valid,
    input logic [  RXDAT_W-1:0] i_ldat,
    input logic [NUM_MARKS-1:0] i_mark_valid,
    input logic [  MARKS_W-1:0] i_mark,
    input logic                 i_look_ready,
    input logic                 i_look_res_valid,
    input logic [    IDX_W-1:0] i_look_res_entry,
    input logic                 i_look_res_proceed,
    input logic [   LINE_W-1:0] i_look_res_addr,
    input logic                 i_link_en,
    input logic                 i_link_up,
    input logic                 i_hold_new,
    input logic                 i_drain,
    input logic                 i_clear_stale,
    input logic                 i_expire_valid,
    input logic [    IDX_W-1:0] i_expire_idx,
    input logic [    GEN_W-1:0] i_expire_gen,
    input logic                 i_cancel_valid,
    input logic [    IDX_W-1:0] i_cancel_idx,
    input logic [    GEN_W-1:0] i_cancel_gen,
    input logic                 i_wb_taken_valid,
    input logic [    IDX_W-1:0] i_wb_taken_idx
);

  logic                        req_ready;
  logic                        look_valid;
  logic                        look_hold;
  logic    [        IDX_W-1:0] look_entry;
  logic                        lrsp_ready;
  logic                        ldat_ready;
  logic                        rsp_valid;
  logic    [ FAB_RSP_OP_W-1:0] rsp_opcode;
  logic    [     FAB_ID_W-1:0] rsp_id;
  logic                        dat_valid;
  logic    [     FAB_ID_W-1:0] dat_id;
  logic                        start_valid;
  logic    [        IDX_W-1:0] start_idx;
  logic    [        GEN_W-1:0] start_gen;
  logic                        alloc;
  logic    [        IDX_W-1:0] alloc_idx;
  logic                        take;
  fab_id_t                     take_id;
  logic                        head_valid;
  logic    [        DEPTH-1:0] data_held;
  logic    [        GEN_W-1:0] alloc_gen;
  logic    [        DEPTH-1:0] free;
  logic    [        DEPTH-1:0] live;
  logic                        ack_alloc;
  logic    [    ACK_IDX_W-1:0] ack_alloc_idx;
  logic                        ack_free;
  logic    [    ACK_IDX_W-1:0] ack_free_idx;
  logic    [COMPACK_DEPTH-1:0] ack_live;

  dcb_out_tracker_harness u_harness (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_tick            (i_tick),
      .i_req_valid       (i_req_valid),
      .i_req             (i_req),
      .i_taken_valid     (i_taken_valid),
      .i_taken_addr      (i_taken_addr),
      .o_req_ready       (req_ready),
      .i_ack_valid       (i_ack_valid),
      .i_ack             (i_ack),
      .i_wdat_valid      (i_wdat_valid),
      .i_wdat            (i_wdat),
      .i_rsp_ready       (i_rsp_ready),
      .i_dat_ready       (i_dat_ready),
      .i_tx_req_ready    (i_tx_req_ready),
      .i_tx_dat_ready    (i_tx_dat_ready),
      .i_sent_valid      (i_sent_valid),
      .i_sent            (i_sent),
      .i_lrsp_valid      (i_lrsp_valid),
      .i_lrsp            (i_lrsp),
      .i_ldat_valid      (i_ldat_valid),
      .i_ldat            (i_ldat),
      .i_mark_valid      (i_mark_valid),
      .i_mark            (i_mark),
      .i_look_ready      (i_look_ready),
      .i_look_res_valid  (i_look_res_valid),
      .i_look_res_entry  (i_look_res_entry),
      .i_look_res_proceed(i_look_res_proceed),
      .i_look_res_addr   (i_look_res_addr),
      .i_link_en         (i_link_en),
      .i_link_up         (i_link_up),
      .i_hold_new        (i_hold_new),
      .i_drain           (i_drain),
      .i_clear_stale     (i_clear_stale),
      .i_expire_valid    (i_expire_valid),
      .i_expire_idx      (i_expire_idx),
      .i_expire_gen      (i_expire_gen),
      .i_cancel_valid    (i_cancel_valid),
      .i_cancel_idx      (i_cancel_idx),
      .i_cancel_gen      (i_cancel_gen),
      .i_wb_taken_valid  (i_wb_taken_valid),
      .i_wb_taken_idx    (i_wb_taken_idx),
      .o_look_valid      (look_valid),
      .o_look_hold       (look_hold),
      .o_look_entry      (look_entry),
      .o_lrsp_ready      (lrsp_ready),
      .o_ldat_ready      (ldat_ready),
      .o_rsp_valid       (rsp_valid),
      .o_rsp_opcode      (rsp_opcode),
      .o_rsp_id          (rsp_id),
      .o_dat_valid       (dat_valid),
      .o_dat_id          (dat_id),
      .o_start_valid     (start_valid),
      .o_start_idx       (start_idx),
      .o_start_gen       (start_gen),
      .o_start_age       (),
      .o_alloc           (alloc),
      .o_alloc_idx       (alloc_idx),
      .o_take            (take),
      .o_take_id         (take_id),
      .o_head_valid      (head_valid),
      .o_data_held       (data_held),
      .o_alloc_gen       (alloc_gen),
      .o_free            (free),
      .o_live            (live),
      .o_ack_alloc       (ack_alloc),
      .o_ack_alloc_idx   (ack_alloc_idx),
      .o_ack_free        (ack_free),
      .o_ack_free_idx    (ack_free_idx),
      .o_ack_live        (ack_live)
  );

  logic checking_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) checking_r <= 1'b1;
  end

  // one lookup result per lookup, the last one with proceed, offered again while held
  logic [DEPTH-1:0] look_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      look_pending_r <= '0;
    end else begin
      if (i_look_res_valid && i_look_res_proceed && !look_hold) begin
        look_pending_r[i_look_res_entry] <= 1'b0;
      end
      if (look_valid && i_look_ready) look_pending_r[look_entry] <= 1'b1;
    end
  end

`ifdef OUT_TIMEOUT
  // a tick at least every TICK_PERIOD cycles
  localparam int unsigned GAP_W = $clog2(TICK_PERIOD + 1);

  logic [GAP_W-1:0] gap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_tick) gap_r <= '0;
    else gap_r <= gap_r + 1'b1;
  end

  // requests accepted, at most MAX_REQS in all
  logic [7:0] accepted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) accepted_r <= '0;
    else if (i_req_valid && req_ready && (accepted_r != '1)) accepted_r <= accepted_r + 1'b1;
  end

  // One watched request at a time, picked by i_watch at its acceptance. It
  // leaves the request registers at the take after the one request that can be
  // ahead of it, for an entry or an at-once answer.
  fab_req_t             req;
  rx_msg_t              lrsp;
  rx_dat_t              ldat;
  logic                 watch_start;
  logic                 watching_r;
  logic                 ahead_r;
  logic                 held_r;
  logic                 entry_r;
  fab_id_t              id_r;
  logic     [IDX_W-1:0] idx_r;
  gen_t                 gen_r;
  logic                 decoded_r;
  logic     [      7:0] age_r;
  logic                 answer;
  logic                 decode;
  logic                 watch_take;

  assign req = fab_req_t'(i_req);
  assign lrsp = rx_msg_t'(i_lrsp);
  assign ldat = rx_dat_t'(i_ldat);
  assign watch_start = i_rst_n && i_req_valid && req_ready && i_watch && !watching_r;
  assign watch_take = watching_r && held_r && take && !ahead_r;

  // the answer to the requester, or the far response of its entry arriving
  // first; CompData counts from its response-arrived mark
  assign answer = (rsp_valid && i_rsp_ready && (rsp_id == id_r)
                   && ((rsp_opcode == FRSP_COMP) || (rsp_opcode == FRSP_COMP_DBID)
                       || (rsp_opcode == FRSP_ERR_RESP)))
      || (dat_valid && i_dat_ready && (dat_id == id_r));
  assign decode = entry_r
      && ((i_lrsp_valid && lrsp_ready && (lrsp.hdr.opcode != LOP_CANCEL_ACK)
           && (IDX_W'(lrsp.hdr.tag) == idx_r) && ((32'(lrsp.hdr.tag) >> IDX_W) == 0)
           && (lrsp.hdr.gen == gen_r))
          || (i_ldat_valid && ldat_ready && (IDX_W'(ldat.hdr.tag) == idx_r)
              && ((32'(ldat.hdr.tag) >> IDX_W) == 0) && (ldat.hdr.gen == gen_r))
          || data_held[idx_r]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watching_r <= 1'b0;
      held_r     <= 1'b0;
      entry_r    <= 1'b0;
      decoded_r  <= 1'b0;
      age_r      <= '0;
    end else if (watch_start) begin
      watching_r <= 1'b1;
      held_r     <= 1'b1;
      ahead_r    <= head_valid && !take;
      entry_r    <= 1'b0;
      decoded_r  <= 1'b0;
      id_r       <= req.id;
      age_r      <= 8'd1;
    end else if (watching_r) begin
      if (answer) watching_r <= 1'b0;
      if (take && held_r) ahead_r <= 1'b0;
      if (watch_take) begin
        held_r  <= 1'b0;
        entry_r <= alloc;
        idx_r   <= alloc_idx;
        gen_r   <= alloc_gen;
      end
      if (decode) decoded_r <= 1'b1;
      if (age_r != '1) age_r <= age_r + 1'b1;
    end
  end

  logic in_time;

  assign in_time = !watching_r || decoded_r || (32'(age_r) <= BOUND);

  // requesters keep their ids unique and take every answer at once
  logic env_ok;

  assign env_ok = !i_rst_n
      || ((32'(gap_r) < TICK_PERIOD) && i_rsp_ready && i_dat_ready
          && !(watching_r && i_req_valid && (req.id == id_r))
          && ((MAX_REQS > 255) || !i_req_valid || (32'(req.id) == 32'(accepted_r)))
          && ((MAX_REQS > 255) || !(i_req_valid && (32'(accepted_r) >= MAX_REQS)))
          && (!i_look_res_valid || look_pending_r[i_look_res_entry]));

`ifdef VERILATOR
  m_env :
  assume property (@(posedge i_clk) env_ok);

  a_in_time :
  assert property (@(posedge i_clk) disable iff (!checking_r || !i_rst_n)
        watching_r && !decoded_r |-> age_r <= 8'(BOUND));
`else
  always_comb assume (env_ok);

  always_ff @(posedge i_clk) begin
    if (checking_r && i_rst_n) begin
      a_in_time : assert (in_time);
      c_answered :
      cover (watching_r && answer && !decoded_r && (age_r > 8'(TICK_COUNT * TICK_PERIOD)));
      c_expired_entry : cover (watching_r && answer && entry_r && !decoded_r);
    end
  end
`endif
`else
  logic look_res_ok;

  assign look_res_ok = !i_rst_n || !i_look_res_valid || look_pending_r[i_look_res_entry];

  // shadow of allocated entries
  logic [DEPTH-1:0] busy_r;
  logic [COMPACK_DEPTH-1:0] ack_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r     <= '0;
      ack_busy_r <= '0;
    end else begin
      busy_r <= busy_r & ~free;
      if (alloc) busy_r[alloc_idx] <= 1'b1;
      if (ack_free) ack_busy_r[ack_free_idx] <= 1'b0;
      if (ack_alloc) ack_busy_r[ack_alloc_idx] <= 1'b1;
    end
  end

  // an entry frees, as reported to the conflict unit, only while allocated, never in the
  // cycle it is allocated, and it is live from its allocation to the cycle before the
  // registered free
  logic alloc_ok;
  logic free_ok;
  logic free_apart;
  logic ack_alloc_ok;
  logic ack_free_ok;
  logic ack_once;

  always_comb begin
    alloc_ok = !alloc || !busy_r[alloc_idx];
    free_ok = (free & ~busy_r) == '0;
    free_apart = !(alloc && free[alloc_idx]);
    ack_alloc_ok = !ack_alloc || !ack_busy_r[ack_alloc_idx];
    ack_free_ok = !ack_free || ack_busy_r[ack_free_idx];
    ack_once = !(ack_alloc && ack_free && (ack_alloc_idx == ack_free_idx));
  end

`ifdef VERILATOR
  m_look_res :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
        i_look_res_valid |-> look_pending_r[i_look_res_entry]);

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!checking_r) alloc |-> !busy_r[alloc_idx]);
  a_free_live :
  assert property (@(posedge i_clk) disable iff (!checking_r) (free & ~busy_r) == '0);
  a_free_apart :
  assert property (@(posedge i_clk) disable iff (!checking_r) alloc |-> !free[alloc_idx]);
  a_live_shadow :
  assert property (@(posedge i_clk) disable iff (!checking_r) live == (busy_r & ~free));
  a_ack_alloc_free :
  assert property (@(posedge i_clk) disable iff (!checking_r)
        ack_alloc |-> !ack_busy_r[ack_alloc_idx]);
  a_ack_free_live :
  assert property (@(posedge i_clk) disable iff (!checking_r)
        ack_free |-> ack_busy_r[ack_free_idx]);
  a_ack_once :
  assert property (@(posedge i_clk) disable iff (!checking_r) ack_once);
  a_ack_shadow :
  assert property (@(posedge i_clk) disable iff (!checking_r) ack_live == ack_busy_r);
`else
  always_comb assume (look_res_ok);

  always_ff @(posedge i_clk) begin
    if (checking_r) begin
      a_alloc_free : assert (alloc_ok);
      a_free_live : assert (free_ok);
      a_free_apart : assert (free_apart);
      a_live_shadow : assert (live == (busy_r & ~free));
      a_ack_alloc_free : assert (ack_alloc_ok);
      a_ack_free_live : assert (ack_free_ok);
      a_ack_once : assert (ack_once);
      a_ack_shadow : assert (ack_live == ack_busy_r);
      c_free : cover (free != '0);
      c_free_drain : cover (i_drain && (free != '0));
      c_expire_live : cover (i_expire_valid && live[i_expire_idx]);
      c_ack_free : cover (ack_free);
    end
  end
`endif
`endif

endmodule
