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
    input logic     [AGE_W-1:0] i_alloc_age,
    // the table keeps only the id and opcode of a request
    /* verilator lint_off UNUSEDSIGNAL */
    input fab_req_t             i_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                 i_look_proceed,
    input logic                 i_link_up,
    input logic     [IDX_W-1:0] i_look_idx,
    input logic                 i_park_send,
    input logic     [IDX_W-1:0] i_park_idx,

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
    input logic     [    IDX_W-1:0] i_link_rsp_idx,
    input logic     [NUM_MARKS-1:0] i_mark_valid,
    input mark_t    [NUM_MARKS-1:0] i_mark,

    // local answers and write data
    input  logic                     i_dat_taken,
    input  logic [        IDX_W-1:0] i_dat_idx,
    input  logic [TRACKER_DEPTH-1:0] i_answer_pending,
    input  logic                     i_answer_taken,
    input  logic [        IDX_W-1:0] i_answer_idx,
    input  logic                     i_answer_done,
    input  logic                     i_wdat_fire,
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
    output logic         [TRACKER_DEPTH-1:0][NUM_GEN-1:0] o_cleared,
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
    input  logic                        i_req_waiting,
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
    input  tag_event_t                  i_withdrawn,

    // occupancy
    output logic [    OCC_W-1:0] o_occ,
    output logic [ACK_OCC_W-1:0] o_occ_ack,

    // timebase, seen only by the answer-bound assertion
    input logic             i_tick,
    input logic [AGE_W-1:0] i_tick_count
);

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [NUM_GEN-1:0] stale_mask_t;

  // entry table
  entry_state_t [TRACKER_DEPTH-1:0] state_r;
  entry_state_t [TRACKER_DEPTH-1:0] state_nxt;
  entry_state_t [TRACKER_DEPTH-1:0] state_done;
  gen_t         [TRACKER_DEPTH-1:0] gen_r;
  gen_t         [TRACKER_DEPTH-1:0] gen_nxt;
  stale_mask_t  [TRACKER_DEPTH-1:0] stale_r;
  stale_mask_t  [TRACKER_DEPTH-1:0] stale_nxt;
  stale_mask_t  [TRACKER_DEPTH-1:0] cleared_r;
  stale_mask_t  [TRACKER_DEPTH-1:0] cleared_nxt;
  logic         [TRACKER_DEPTH-1:0] arrived_r;
  logic         [TRACKER_DEPTH-1:0] arrived_nxt;
  logic         [TRACKER_DEPTH-1:0] data_arrived_r;
  fab_id_t      [TRACKER_DEPTH-1:0] requester_r;
  fab_req_op_e  [TRACKER_DEPTH-1:0] op_r;
  logic         [TRACKER_DEPTH-1:0] live;
  logic         [TRACKER_DEPTH-1:0] used;
  logic         [TRACKER_DEPTH-1:0] avail;
  logic         [TRACKER_DEPTH-1:0] wdat_due;
  logic         [TRACKER_DEPTH-1:0] answer_set;
  logic         [TRACKER_DEPTH-1:0] answer_comp;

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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) mark_valid_r <= '0;
    else mark_valid_r <= i_mark_valid;
  end

  always_ff @(posedge i_clk) begin
    mark_r <= i_mark;
  end

  // events decoded per entry
  logic [TRACKER_DEPTH-1:0] alloc_hit;
  logic [TRACKER_DEPTH-1:0] alloc_taken;
  logic [TRACKER_DEPTH-1:0] look_send_hit;
  logic [TRACKER_DEPTH-1:0] look_proceed_hit;
  logic [TRACKER_DEPTH-1:0] look_park_hit;
  logic [TRACKER_DEPTH-1:0] park_send_hit;
  logic [TRACKER_DEPTH-1:0] parked;
  logic [TRACKER_DEPTH-1:0] lrsp_hit;
  logic [TRACKER_DEPTH-1:0] lrsp_clear_hit;
  logic [TRACKER_DEPTH-1:0] ldat_hit;
  logic [TRACKER_DEPTH-1:0] ldat_clear_hit;
  logic [TRACKER_DEPTH-1:0] dat_hit;
  logic [TRACKER_DEPTH-1:0] wdat_hit;
  logic [TRACKER_DEPTH-1:0] sent_hit;
  logic [TRACKER_DEPTH-1:0] answer_hit;
  logic [TRACKER_DEPTH-1:0] mark_hit;
  logic [TRACKER_DEPTH-1:0] data_mark_hit;
  logic [TRACKER_DEPTH-1:0] data_held;
  logic [TRACKER_DEPTH-1:0] expire_hit;
  logic [TRACKER_DEPTH-1:0] expire_sent;
  logic [TRACKER_DEPTH-1:0] wb_taken_hit;
  logic [TRACKER_DEPTH-1:0] taken;
  logic start_valid_r;
  idx_t start_idx_r;
  gen_t start_gen_r;
  logic [AGE_W-1:0] start_age_r;

  always_comb begin
    for (int e = 0; e < TRACKER_DEPTH; e++) begin
      alloc_hit[e] = i_alloc_fire && (i_next_idx == IDX_W'(e));
      alloc_taken[e] = alloc_hit[e] && i_req_taken && (i_req.opcode == FREQ_WRITE_BACK);
      look_proceed_hit[e] = i_look_proceed && (i_look_idx == IDX_W'(e));
      look_send_hit[e] = look_proceed_hit[e] && (state_r[e] == ENT_WAIT) && i_link_up;
      look_park_hit[e] = look_proceed_hit[e] && (state_r[e] == ENT_WAIT) && !i_link_up;
      park_send_hit[e] = i_park_send && (i_park_idx == IDX_W'(e));
      parked[e] = (state_r[e] == ENT_PARKED) || look_park_hit[e];
      lrsp_hit[e] = i_lrsp_take && (i_lrsp_idx == IDX_W'(e));
      lrsp_clear_hit[e] = i_lrsp_fire && i_lrsp_clear_stale && (i_lrsp_idx == IDX_W'(e));
      ldat_hit[e] = i_ldat_take && (i_ldat_idx == IDX_W'(e));
      ldat_clear_hit[e] = i_ldat_fire && i_ldat_clear_stale && (i_ldat_idx == IDX_W'(e));
      dat_hit[e] = i_dat_taken && (i_dat_idx == IDX_W'(e));
      wdat_hit[e] = i_wdat_fire && (i_wdat_idx == IDX_W'(e)) && (state_r[e] == ENT_WRITE_DATA);
      sent_hit[e] = i_sent_free && (i_sent_idx == IDX_W'(e));
      answer_hit[e] = i_answer_done && (i_answer_idx == IDX_W'(e));

      mark_hit[e] = 1'b0;
      for (int m = 0; m < NUM_MARKS; m++) begin
        if (mark_valid_r[m] && (32'(mark_r[m].tag) == 32'(e)) && (gen_r[e] == mark_r[m].gen)) begin
          mark_hit[e] = 1'b1;
        end
      end
      mark_hit[e] = mark_hit[e] && live[e] && (state_r[e] != ENT_WAIT)
                    && (state_r[e] != ENT_WAIT_ANSWERED) && (state_r[e] != ENT_PARKED);

      // CompData decoded for a waiting read, which may still wait in the pool
      // for a free CompAck-table entry
      data_mark_hit[e] = mark_valid_r[NUM_MARKS-1] && (32'(mark_r[NUM_MARKS-1].tag) == 32'(e))
                         && (gen_r[e] == mark_r[NUM_MARKS-1].gen) && (state_r[e] == ENT_READ);
      data_held[e] = data_mark_hit[e] || (data_arrived_r[e] && (state_r[e] == ENT_READ));

      // Timer expiry. A link response taken for the entry in the same cycle
      // wins. The expiry is registered in containment and cannot see the start
      // of the last cycle, so an entry allocated then ignores it even when its
      // generation was reused.
      expire_hit[e] = i_expire_valid && (i_expire_idx == IDX_W'(e)) && live[e]
                      && (gen_r[e] == i_expire_gen)
                      && ((state_r[e] == ENT_WAIT) || (state_r[e] == ENT_READ)
                          || (state_r[e] == ENT_WRITE) || (state_r[e] == ENT_PARKED))
                      && !(lrsp_hit[e] && !i_lrsp_cancel_ack) && !ldat_hit[e] && !data_held[e]
                      && !(start_valid_r && (start_idx_r == IDX_W'(e)));
      expire_sent[e] = ((state_r[e] != ENT_WAIT) && (state_r[e] != ENT_PARKED))
                       || look_send_hit[e] || park_send_hit[e];

      // the far snoop took the data, so the WriteBack is complete without sending
      wb_taken_hit[e] = i_wb_taken_valid && (i_wb_taken_idx == IDX_W'(e))
                        && ((state_r[e] == ENT_WAIT) || (state_r[e] == ENT_PARKED))
                        && (op_r[e] == FREQ_WRITE_BACK)
                        && !look_send_hit[e] && !park_send_hit[e] && !expire_hit[e];

      // A WriteBack whose data was taken while it sat in the fabric input stage
      // is marked in its allocation cycle, by the same update as a live entry.
      taken[e] = alloc_taken[e] || wb_taken_hit[e];
    end
  end

  logic stale_set;
  logic write_lost;

  assign stale_set = (expire_hit & expire_sent) != '0;

  // A WriteBack that times out, sent or waiting on another entry, is answered
  // ErrResp while the far home still records this socket as owner, so the link
  // goes down. One parked while the link was down has had its line poisoned by
  // the far drain already.
  always_comb begin
    write_lost = 1'b0;
    for (int e = 0; e < TRACKER_DEPTH; e++) begin
      if (expire_hit[e] && (expire_sent[e] || (state_r[e] == ENT_WAIT))
          && (op_r[e] == FREQ_WRITE_BACK)) begin
        write_lost = 1'b1;
      end
    end
  end

  // Events for containment are registered here. A stale mark set in the cycle
  // of the drain's clear is dropped, as it is in the table.
  logic stale_set_valid_r;
  idx_t stale_set_idx_r;
  gen_t stale_set_gen_r;
  logic write_lost_r;
  logic stale_clear_valid_r;
  idx_t stale_clear_idx_r;
  gen_t stale_clear_gen_r;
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
      stale_clear_valid_r <= i_lrsp_fire && i_lrsp_clear_stale && !i_clear_stale;
      start_valid_r       <= i_alloc_fire;
      stop_valid_r        <= {i_ldat_take, i_lrsp_take && !i_lrsp_cancel_ack};
    end
  end

  always_ff @(posedge i_clk) begin
    stale_set_idx_r   <= i_expire_idx;
    stale_set_gen_r   <= i_expire_gen;
    stale_clear_idx_r <= i_lrsp_idx;
    stale_clear_gen_r <= i_lrsp_gen;
    start_idx_r       <= i_next_idx;
    start_gen_r       <= i_alloc_gen;
    start_age_r       <= i_alloc_age;
    stop_idx_r        <= {i_ldat_idx, i_lrsp_idx};
  end

  assign o_stale_set_valid = stale_set_valid_r;
  assign o_stale_set_idx = stale_set_idx_r;
  assign o_stale_set_gen = stale_set_gen_r;
  assign o_write_lost = write_lost_r;
  assign o_stale_clear_valid = stale_clear_valid_r;
  assign o_stale_clear_idx = stale_clear_idx_r;
  assign o_stale_clear_gen = stale_clear_gen_r;

  // A timer starts at allocation with the ticks its request saw in the request
  // registers, and stops when the far response is taken. A read whose CompData
  // has been decoded ignores its expiry instead.
  assign o_start_valid = start_valid_r;
  assign o_start_idx = start_idx_r;
  assign o_start_gen = start_gen_r;
  assign o_start_age = start_age_r;
  assign o_stop_valid = stop_valid_r;
  assign o_stop_idx = stop_idx_r;

  // response-side updates, which never meet an entry that waits for its lookup
  always_comb begin
    for (int e = 0; e < TRACKER_DEPTH; e++) begin
      state_done[e] = state_r[e];
      if (lrsp_hit[e]) begin
        case (i_lrsp_opcode)
          LOP_COMP_DBID:  state_done[e] = ENT_WRITE_DATA;
          LOP_CANCEL_ACK: ;
          default:        state_done[e] = ENT_FREE;
        endcase
      end
      if (ldat_hit[e]) state_done[e] = ENT_DELIVER;
      if (dat_hit[e]) state_done[e] = ENT_FREE;
      if (wdat_hit[e]) state_done[e] = i_drain ? ENT_FREE : ENT_WRITE_SEND;
      if (sent_hit[e]) state_done[e] = ENT_FREE;
      if (answer_hit[e]) state_done[e] = ENT_FREE;
      if (state_r[e] == ENT_DROP) state_done[e] = ENT_FREE;
    end
  end

  // Owed answers are decided from the state before this cycle's updates. Only an
  // allocation, a far response and read data move an entry into or out of the
  // states a drain answers, and a lookup result or a local answer never does, so
  // the flags need not wait for the whole next state.
  logic [TRACKER_DEPTH-1:0] open_r;
  logic [TRACKER_DEPTH-1:0] open_next;
  logic [TRACKER_DEPTH-1:0] drain_set;

  always_comb begin
    for (int e = 0; e < TRACKER_DEPTH; e++) begin
      open_r[e] = (state_r[e] == ENT_WAIT) || (state_r[e] == ENT_READ) || (state_r[e] == ENT_WRITE)
                  || (state_r[e] == ENT_PARKED);
      open_next[e] = alloc_hit[e]
                     || (open_r[e] && !(lrsp_hit[e] && !i_lrsp_cancel_ack) && !ldat_hit[e]);
      drain_set[e] = i_drain && open_next[e] && !expire_hit[e] && !taken[e];
      answer_set[e] = expire_hit[e] || taken[e] || drain_set[e];
      // an entry allocated in this cycle has its opcode only at the request
      answer_comp[e] = taken[e] || (drain_set[e] && (alloc_hit[e]
                                                     ? (i_req.opcode == FREQ_WRITE_BACK)
                                                     : (op_r[e] == FREQ_WRITE_BACK)));
    end
  end

  // entry updates, in priority order within each entry
  always_comb begin
    for (int e = 0; e < TRACKER_DEPTH; e++) begin
      state_nxt[e]   = state_done[e];
      gen_nxt[e]     = gen_r[e];
      stale_nxt[e]   = stale_r[e];
      arrived_nxt[e] = arrived_r[e] || mark_hit[e];

      if (alloc_hit[e]) begin
        state_nxt[e]   = ENT_WAIT;
        gen_nxt[e]     = i_alloc_gen;
        arrived_nxt[e] = 1'b0;
      end
      if (look_send_hit[e] || park_send_hit[e]) begin
        state_nxt[e] = (op_r[e] == FREQ_WRITE_BACK) ? ENT_WRITE : ENT_READ;
      end
      if (look_park_hit[e]) state_nxt[e] = ENT_PARKED;
      if (look_proceed_hit[e] && (state_r[e] == ENT_WAIT_ANSWERED)) begin
        state_nxt[e] = (i_answer_pending[e] && !(i_answer_taken && (i_answer_idx == IDX_W'(e))))
                       ? ENT_ANSWER : ENT_DROP;
      end

      // a parked entry has left its lookup, so it answers without waiting there
      if (expire_hit[e]) begin
        state_nxt[e] = (expire_sent[e] || parked[e]) ? ENT_ANSWER : ENT_WAIT_ANSWERED;
        if (expire_sent[e]) stale_nxt[e][i_expire_gen] = 1'b1;
      end
      if (taken[e]) state_nxt[e] = parked[e] ? ENT_ANSWER : ENT_WAIT_ANSWERED;

      // drain: reads answer ErrResp, WriteBacks without CompDBID answer Comp
      if (drain_set[e]) begin
        state_nxt[e] = (state_nxt[e] == ENT_WAIT) ? ENT_WAIT_ANSWERED : ENT_ANSWER;
      end

      if (lrsp_clear_hit[e]) stale_nxt[e][i_lrsp_gen] = 1'b0;
      if (ldat_clear_hit[e]) stale_nxt[e][i_ldat_gen] = 1'b0;
      if (i_withdrawn.valid && (32'(i_withdrawn.tag) == 32'(e))) stale_nxt[e][i_withdrawn.gen] = 1'b0;
      if (i_clear_stale) stale_nxt[e] = '0;

      // A generation whose mark a CancelAck cleared is kept as cleared until it is used again.
      // A further CancelAck of it answers a Cancel copy that crossed the first on the link, and
      // is dropped without a record.
      cleared_nxt[e] = cleared_r[e];
      if (alloc_hit[e]) cleared_nxt[e][i_alloc_gen] = 1'b0;
      if (expire_hit[e] && expire_sent[e]) cleared_nxt[e][i_expire_gen] = 1'b0;
      if (lrsp_clear_hit[e]) cleared_nxt[e][i_lrsp_gen] = 1'b1;
      if (i_clear_stale) cleared_nxt[e] = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= '0;
      gen_r          <= '0;
      stale_r        <= '0;
      cleared_r      <= '0;
      arrived_r      <= '0;
      data_arrived_r <= '0;
    end else begin
      state_r        <= state_nxt;
      gen_r          <= gen_nxt;
      stale_r        <= stale_nxt;
      cleared_r      <= cleared_nxt;
      arrived_r      <= arrived_nxt;
      data_arrived_r <= data_held & ~alloc_hit;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < TRACKER_DEPTH; e++) begin
      if (alloc_hit[e]) begin
        requester_r[e] <= i_req.id;
        op_r[e]        <= i_req.opcode;
      end
    end
  end

  // Entry frees seen by the conflict unit. A read leaves the conflict unit
  // when its data is taken from the link, because its CompAck-table entry then
  // holds the line, so its later free is not reported again.
  logic [TRACKER_DEPTH-1:0] look_free_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      look_free_r <= '0;
    end else begin
      for (int e = 0; e < TRACKER_DEPTH; e++) begin
        look_free_r[e] <= ldat_hit[e]
            || (live[e] && (state_r[e] != ENT_DELIVER)
                && ((state_done[e] == ENT_IDLE) || (state_done[e] == ENT_FREE)));
      end
    end
  end

  assign o_look_free = look_free_r;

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
    for (int e = 0; e < COMPACK_DEPTH; e++) occ_ack_sum = occ_ack_sum + ACK_OCC_W'(i_ack_live[e]);
  end

  assign pipe_empty = !i_send_busy && !i_recv_busy && !i_answer_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_r     <= '0;
      occ_ack_r <= '0;
      idle_r    <= 1'b1;
      drained_r <= 1'b0;
    end else begin
      occ_r     <= occ_sum;
      occ_ack_r <= occ_ack_sum;
      idle_r    <= (live == '0) && (i_ack_live == '0) && !i_req_waiting;
      drained_r <= i_drain && (live == '0) && (i_ack_live == '0) && pipe_empty && !i_req_waiting;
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
    o_cleared     = cleared_r;
    o_op          = op_r;
    o_requester   = requester_r;
    o_live        = live;
    o_used        = used;
    o_avail       = avail;
    o_wdat_due    = wdat_due;
    o_expire_hit  = expire_hit != '0;
    o_stale_set   = stale_set;
  end

  // assertions
  // Every entry is freed exactly once per allocation. The owed bits follow
  // the allocation and free events alone, apart from the state table.
  logic [TRACKER_DEPTH-1:0] owed_r;
  logic [TRACKER_DEPTH-1:0][2:0] free_count;
  logic [COMPACK_DEPTH-1:0] ack_owed_r;

  always_comb begin
    for (int e = 0; e < TRACKER_DEPTH; e++) begin
      free_count[e] = 3'(lrsp_hit[e] && (i_lrsp_opcode != LOP_COMP_DBID)
                         && (i_lrsp_opcode != LOP_CANCEL_ACK))
                      + 3'(dat_hit[e]) + 3'(i_drain && wdat_hit[e]) + 3'(sent_hit[e])
                      + 3'(answer_hit[e]) + 3'(state_r[e] == ENT_DROP);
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
      if (i_alloc_fire) owed_r[i_next_idx] <= 1'b1;
      if (i_ack_free_valid) ack_owed_r[i_ack_free_entry] <= 1'b0;
      if (i_ack_alloc_valid) ack_owed_r[i_ack_alloc_entry] <= 1'b1;
    end
  end

  property p_free_once(int e);
    @(posedge i_clk) disable iff (!i_rst_n) (free_count[e] <= 3'd1) && ((free_count[e] == '0) || owed_r[e])
        && !(i_alloc_fire && (i_next_idx == IDX_W'(e)) && owed_r[e]) && (owed_r[e] == live[e]);
  endproperty

  property p_ack_free_once;
    @(posedge i_clk) disable iff (!i_rst_n) (!i_ack_free_valid || ack_owed_r[i_ack_free_entry])
        && (!i_ack_alloc_valid || !ack_owed_r[i_ack_alloc_entry])
        && !(i_ack_alloc_valid && i_ack_free_valid && (i_ack_alloc_entry == i_ack_free_entry))
        && (ack_owed_r == i_ack_live);
  endproperty

  // Every request that got an entry is answered within TICK_COUNT ticks of its
  // acceptance plus ANSWER_LATENCY cycles, unless its CompData has been decoded.
  // Cycles in which the response or data output is stalled by the fabric are
  // not counted.
  localparam int unsigned ANSWER_LATENCY = TRACKER_DEPTH + 16;
  localparam int unsigned LATE_W = 16;

  logic [TRACKER_DEPTH-1:0] accepted_r;
  logic [TRACKER_DEPTH-1:0] timing_r;
  logic [TRACKER_DEPTH-1:0][AGE_W-1:0] ticks_r;
  logic [TRACKER_DEPTH-1:0][LATE_W-1:0] late_r;
  logic [TRACKER_DEPTH-1:0] answered;
  logic output_stall;

  always_comb begin
    for (int e = 0; e < TRACKER_DEPTH; e++) begin
      answered[e] = (i_link_rsp_taken && (i_link_rsp_idx == IDX_W'(e)))
                    || dat_hit[e] || (i_answer_taken && (i_answer_idx == IDX_W'(e)));
    end
  end

  assign output_stall = (i_rsp_valid && !i_rsp_ready) || (i_dat_valid && !i_dat_ready);

  // the ticks up to the allocation cycle come with it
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
        if (timing_r[e] && (ticks_r[e] >= i_tick_count) && !output_stall && !data_arrived_r[e]
            && (late_r[e] != '1)) begin
          late_r[e] <= late_r[e] + 1'b1;
        end
      end
      if (i_alloc_fire) begin
        accepted_r[i_next_idx] <= 1'b1;
        timing_r[i_next_idx]   <= 1'b1;
        ticks_r[i_next_idx]    <= i_alloc_age;
        late_r[i_next_idx]     <= '0;
      end
    end
  end

  property p_answer_bound(int e);
    @(posedge i_clk) disable iff (!i_rst_n) accepted_r[e] |-> 32'(late_r[e]) <= ANSWER_LATENCY;
  endproperty

  property p_cleared_not_stale(int e);
    @(posedge i_clk) disable iff (!i_rst_n) (stale_r[e] & cleared_r[e]) == '0;
  endproperty

  for (genvar e = 0; e < TRACKER_DEPTH; e++) begin : g_entry_assert
    a_free_once :
    assert property (p_free_once(e));
    a_answer_bound :
    assert property (p_answer_bound(e));
    a_cleared_not_stale :
    assert property (p_cleared_not_stale(e));
  end

  a_ack_free_once :
  assert property (p_ack_free_once);

endmodule
