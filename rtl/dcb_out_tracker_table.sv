module dcb_out_tracker_table
  import dcb_pkg::*;
  import dcb_out_tracker_pkg::*;
#(
    parameter  int unsigned TRACKER_DEPTH = TRACKER_DEPTH_DEFAULT,
    localparam int unsigned IDX_W         = $clog2(TRACKER_DEPTH),
    localparam int unsigned ACK_IDX_W     = $clog2(COMPACK_DEPTH),
    localparam int unsigned STOPS         = 2,
    localparam int unsigned AGE_W         = 8,
    localparam int unsigned OCC_W         = $clog2(TRACKER_DEPTH + 1),
    localparam int unsigned ACK_OCC_W     = $clog2(COMPACK_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // allocation and lookup
    input logic                 i_alloc_fire,
    input logic                 i_req_taken,
    input logic     [IDX_W-1:0] i_next_idx,
    input gen_t                 i_alloc_gen,
    // the table keeps only the id and opcode of a request
    /* verilator lint_off UNUSEDSIGNAL */
    input fab_req_t             i_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                 i_look_send,
    input logic                 i_look_proceed,
    input logic     [IDX_W-1:0] i_look_idx,

    // link responses and read data
    input logic                     i_lrsp_fire,
    input logic                     i_lrsp_take,
    input logic                     i_lrsp_cancel_ack,
    input logic                     i_lrsp_clear_stale,
    input logic     [    IDX_W-1:0] i_lrsp_idx,
    input link_op_e                 i_lrsp_opcode,
    input gen_t                     i_lrsp_gen,
    input logic                     i_ldat_fire,
    input logic                     i_ldat_take,
    input logic                     i_ldat_clear_stale,
    input logic     [    IDX_W-1:0] i_ldat_idx,
    input gen_t                     i_ldat_gen,
    input logic                     i_link_rsp_taken,
    input fab_rsp_t                 i_link_rsp,
    input logic     [NUM_MARKS-1:0] i_mark_valid,
    input mark_t    [NUM_MARKS-1:0] i_mark,

    // local answers and write data
    input  logic                     i_dat_taken,
    input  logic [        IDX_W-1:0] i_dat_idx,
    input  logic [TRACKER_DEPTH-1:0] i_answer_pending,
    input  logic                     i_answer_taken,
    input  logic [        IDX_W-1:0] i_answer_idx,
    input  logic                     i_answer_done,
    input  logic                     i_wdat_forward,
    input  logic                     i_wdat_drop,
    input  logic [        IDX_W-1:0] i_wdat_idx,
    input  logic                     i_sent_free,
    input  logic [        IDX_W-1:0] i_sent_idx,
    input  logic                     i_rsp_valid,
    input  logic                     i_rsp_ready,
    input  logic                     i_dat_valid,
    input  logic                     i_dat_ready,
    input  logic                     i_ack_alloc_valid,
    input  logic [    ACK_IDX_W-1:0] i_ack_alloc_entry,
    input  logic                     i_ack_free_valid,
    input  logic [    ACK_IDX_W-1:0] i_ack_free_entry,
    input  logic [COMPACK_DEPTH-1:0] i_ack_live,
    output logic [TRACKER_DEPTH-1:0] o_answer_set,
    output logic [TRACKER_DEPTH-1:0] o_answer_comp,

    // entry table
    output entry_state_t [TRACKER_DEPTH-1:0]              o_state,
    output gen_t         [TRACKER_DEPTH-1:0]              o_gen,
    output logic         [TRACKER_DEPTH-1:0][NUM_GEN-1:0] o_stale,
    output fab_req_op_e  [TRACKER_DEPTH-1:0]              o_op,
    output fab_id_t      [TRACKER_DEPTH-1:0]              o_requester,
    output logic         [TRACKER_DEPTH-1:0]              o_live,
    output logic         [TRACKER_DEPTH-1:0]              o_used,
    output logic         [TRACKER_DEPTH-1:0]              o_avail,
    output logic         [TRACKER_DEPTH-1:0]              o_wdat_due,

    // conflict unit
    output logic [TRACKER_DEPTH-1:0] o_look_free,
    output logic [TRACKER_DEPTH-1:0] o_look_arrived,
    output logic [TRACKER_DEPTH-1:0] o_look_write,

    // containment
    input  logic                        i_drain,
    input  logic                        i_clear_stale,
    input  logic                        i_send_busy,
    input  logic                        i_recv_busy,
    input  logic                        i_answer_busy,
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
    input  logic                        i_wb_taken_valid,
    input  logic [IDX_W-1:0]            i_wb_taken_idx,
    output logic                        o_expire_hit,
    output logic                        o_stale_set,
    output logic                        o_stale_set_valid,
    output logic [IDX_W-1:0]            o_stale_set_idx,
    output gen_t                        o_stale_set_gen,
    output logic                        o_write_lost,
    output logic                        o_stale_clear_valid,
    output logic [IDX_W-1:0]            o_stale_clear_idx,
    output gen_t                        o_stale_clear_gen,

    // occupancy
    output logic [    OCC_W-1:0] o_occ,
    output logic [ACK_OCC_W-1:0] o_occ_ack,

    // timebase, seen only by the answer-bound assertion
    input logic             i_tick,
    input logic [AGE_W-1:0] i_tick_count
);

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [NUM_GEN-1:0] stale_mask_t;

  // tracker nets under their tracker names
  logic                         alloc_fire;
  idx_t                         next_idx;
  gen_t                         alloc_gen;
  logic                         look_send;
  logic                         look_proceed;
  idx_t                         look_idx;
  logic                         lrsp_fire;
  logic                         lrsp_take;
  logic                         lrsp_cancel_ack;
  logic                         lrsp_clear_stale;
  idx_t                         lrsp_idx;
  link_op_e                     lrsp_opcode;
  gen_t                         lrsp_gen;
  logic                         ldat_fire;
  logic                         ldat_take;
  logic                         ldat_clear_stale;
  idx_t                         ldat_idx;
  gen_t                         ldat_gen;
  logic                         link_rsp_taken;
  // the answer-bound check reads only the entry a link response answers
  /* verilator lint_off UNUSEDSIGNAL */
  fab_rsp_t                     link_rsp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         dat_taken;
  idx_t                         dat_idx;
  logic     [TRACKER_DEPTH-1:0] answer_pending;
  logic                         answer_taken;
  idx_t                         answer_idx;
  logic                         answer_done;
  logic                         wdat_forward;
  logic                         wdat_drop;
  idx_t                         wdat_idx;
  logic                         sent_free;
  idx_t                         sent_idx;
  logic     [COMPACK_DEPTH-1:0] ack_live;
  logic                         send_busy;
  logic                         recv_busy;
  logic                         answer_busy;
  logic     [TRACKER_DEPTH-1:0] answer_set;
  logic     [TRACKER_DEPTH-1:0] answer_comp;

  assign alloc_fire       = i_alloc_fire;
  assign next_idx         = i_next_idx;
  assign alloc_gen        = i_alloc_gen;
  assign look_send        = i_look_send;
  assign look_proceed     = i_look_proceed;
  assign look_idx         = i_look_idx;
  assign lrsp_fire        = i_lrsp_fire;
  assign lrsp_take        = i_lrsp_take;
  assign lrsp_cancel_ack  = i_lrsp_cancel_ack;
  assign lrsp_clear_stale = i_lrsp_clear_stale;
  assign lrsp_idx         = i_lrsp_idx;
  assign lrsp_opcode      = i_lrsp_opcode;
  assign lrsp_gen         = i_lrsp_gen;
  assign ldat_fire        = i_ldat_fire;
  assign ldat_take        = i_ldat_take;
  assign ldat_clear_stale = i_ldat_clear_stale;
  assign ldat_idx         = i_ldat_idx;
  assign ldat_gen         = i_ldat_gen;
  assign link_rsp_taken   = i_link_rsp_taken;
  assign link_rsp         = i_link_rsp;
  assign dat_taken        = i_dat_taken;
  assign dat_idx          = i_dat_idx;
  assign answer_pending   = i_answer_pending;
  assign answer_taken     = i_answer_taken;
  assign answer_idx       = i_answer_idx;
  assign answer_done      = i_answer_done;
  assign wdat_forward     = i_wdat_forward;
  assign wdat_drop        = i_wdat_drop;
  assign wdat_idx         = i_wdat_idx;
  assign sent_free        = i_sent_free;
  assign sent_idx         = i_sent_idx;
  assign ack_live         = i_ack_live;
  assign send_busy        = i_send_busy;
  assign recv_busy        = i_recv_busy;
  assign answer_busy      = i_answer_busy;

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
    if (alloc_fire && i_req_taken && (i_req.opcode == FREQ_WRITE_BACK)) begin
      answer_set[next_idx]  = 1'b1;
      answer_comp[next_idx] = 1'b1;
      state_nxt[next_idx]   = ENT_WAIT_ANSWERED;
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

  // table outputs
  always_comb begin
    o_answer_set  = answer_set;
    o_answer_comp = answer_comp;
    o_state       = state_r;
    o_gen         = gen_r;
    o_stale       = stale_r;
    o_op          = op_r;
    o_requester   = requester_r;
    o_live        = live;
    o_used        = used;
    o_avail       = avail;
    o_wdat_due    = wdat_due;
    o_expire_hit  = expire_hit;
    o_stale_set   = stale_set;
  end

  // assertions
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
      if (i_ack_free_valid) ack_owed_r[i_ack_free_entry] <= 1'b0;
      if (i_ack_alloc_valid) ack_owed_r[i_ack_alloc_entry] <= 1'b1;
    end
  end

  property p_free_once(int e);
    @(posedge i_clk) disable iff (!i_rst_n) (free_count[e] <= 3'd1) && ((free_count[e] == '0) || owed_r[e])
        && !(alloc_fire && (next_idx == IDX_W'(e)) && owed_r[e]) && (owed_r[e] == live[e]);
  endproperty

  property p_ack_free_once;
    @(posedge i_clk) disable iff (!i_rst_n) (!i_ack_free_valid || ack_owed_r[i_ack_free_entry])
        && (!i_ack_alloc_valid || !ack_owed_r[i_ack_alloc_entry])
        && !(i_ack_alloc_valid && i_ack_free_valid && (i_ack_alloc_entry == i_ack_free_entry))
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

  assign output_stall = (i_rsp_valid && !i_rsp_ready) || (i_dat_valid && !i_dat_ready);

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
