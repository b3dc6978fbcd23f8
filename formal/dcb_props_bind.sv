module dcb_entry_once_check #(
    parameter  int unsigned DEPTH           = 32,
    parameter  bit          FREE_REGISTERED = 1'b0,
    localparam int unsigned IDX_W           = $clog2(DEPTH)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_alloc,
    input logic [IDX_W-1:0] i_alloc_idx,
    input logic [DEPTH-1:0] i_free,
    input logic [DEPTH-1:0] i_live
);

  logic [DEPTH-1:0] busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      busy_r <= busy_r & ~i_free;
      if (i_alloc) busy_r[i_alloc_idx] <= 1'b1;
    end
  end

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> !busy_r[i_alloc_idx]);
  a_free_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_free & ~busy_r) == '0);
  a_free_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> !i_free[i_alloc_idx]);
  // a free reported from a register follows the entry's last live cycle
  a_live_shadow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_live == (FREE_REGISTERED ? (busy_r & ~i_free) : busy_r));

endmodule

module dcb_snoop_once_check #(
    parameter  int unsigned DEPTH = 32,
    localparam int unsigned IDX_W = $clog2(DEPTH)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_alloc_fabric,
    input logic [IDX_W-1:0] i_alloc_fabric_idx,
    input logic             i_alloc_new,
    input logic [IDX_W-1:0] i_alloc_new_idx,
    input logic [DEPTH-1:0] i_free_vec,
    input logic             i_cfl_accept,
    input logic [IDX_W-1:0] i_cfl_entry,
    input logic [DEPTH-1:0] i_freed
);

  logic [DEPTH-1:0] alloc;
  logic [DEPTH-1:0] alloc_r;
  logic [DEPTH-1:0] free_vec_r;
  logic [DEPTH-1:0] cfl_held_r;

  always_comb begin
    alloc = '0;
    if (i_alloc_fabric) alloc[i_alloc_fabric_idx] = 1'b1;
    if (i_alloc_new) alloc[i_alloc_new_idx] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_r    <= '0;
      free_vec_r <= '1;
      cfl_held_r <= '0;
    end else begin
      alloc_r    <= alloc;
      free_vec_r <= i_free_vec;
      cfl_held_r <= cfl_held_r & ~i_freed;
      if (i_cfl_accept) cfl_held_r[i_cfl_entry] <= 1'b1;
    end
  end

  // an entry leaves the free state exactly when it is allocated, and the conflict unit hears
  // of a free only for an entry whose request it took
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (alloc & ~i_free_vec) == '0);
  a_two_allocations :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_alloc_fabric && i_alloc_new |-> i_alloc_fabric_idx != i_alloc_new_idx);
  a_busy_by_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (free_vec_r & ~i_free_vec) == alloc_r);
  a_freed_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_freed & ~cfl_held_r) == '0);

endmodule

module dcb_in_tracker_once_check #(
    parameter  int unsigned DEPTH   = 32,
    localparam int unsigned IDX_W   = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_look_valid,
    input logic               i_look_ready,
    input logic [  IDX_W-1:0] i_alloc_idx,
    input logic [  DEPTH-1:0] i_free,
    input logic [COUNT_W-1:0] i_busy
);

  logic             alloc;
  logic [DEPTH-1:0] busy_r;
  logic [     31:0] held;
  logic [     31:0] waiting;

  assign alloc = i_look_valid && i_look_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      busy_r <= busy_r & ~i_free;
      if (alloc) busy_r[i_alloc_idx] <= 1'b1;
    end
  end

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> !busy_r[i_alloc_idx]);
  a_free_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_free & ~busy_r) == '0);
  a_free_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> !i_free[i_alloc_idx]);

  // the count includes up to two lookups still in the skid buffer ahead of the port, and
  // excludes an entry whose free is being announced
  assign held    = $countones(busy_r & ~i_free);
  assign waiting = 32'(i_busy) - held;

  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (32'(i_busy) >= held) && (waiting <= 32'd2) && (i_look_valid == (waiting != '0)));

endmodule

module dcb_line_once_check
  import dcb_pkg::*;
  import dcb_conflict_pkg::*;
#(
    parameter  int unsigned DEPTH     = 32,
    parameter  int unsigned LINE_W    = 46,
    localparam int unsigned IDX_W     = $clog2(DEPTH),
    localparam int unsigned ACK_DEPTH = COMPACK_DEPTH,
    localparam int unsigned ACK_W     = $clog2(COMPACK_DEPTH),
    localparam int unsigned ST_DEPTH  = SNOOP_TRACKER_DEPTH,
    localparam int unsigned ST_W      = $clog2(SNOOP_TRACKER_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_a_take,
    input logic [ IDX_W-1:0] i_a_entry,
    input logic [LINE_W-1:0] i_a_addr,
    input logic              i_a_res_valid,
    input logic [ IDX_W-1:0] i_a_res_entry,
    input logic              i_a_res_proceed,
    input logic [ DEPTH-1:0] i_out_free,
    input logic              i_ack_alloc,
    input logic [ ACK_W-1:0] i_ack_alloc_entry,
    input logic [ IDX_W-1:0] i_ack_alloc_from,
    input logic              i_ack_free,
    input logic [ ACK_W-1:0] i_ack_free_entry,

    input logic                      i_bi_take,
    input logic       [   IDX_W-1:0] i_bi_entry,
    input logic                      i_bi_snoop,
    input logic       [  LINE_W-1:0] i_bi_addr,
    input logic                      i_bf_take,
    input logic       [    ST_W-1:0] i_bf_entry,
    input logic       [  LINE_W-1:0] i_bf_addr,
    input logic                      i_b_res_valid,
    input look_kind_e                i_b_res_kind,
    input logic       [   IDX_W-1:0] i_b_res_entry,
    input outcome_e                  i_b_res_outcome,
    input logic       [   DEPTH-1:0] i_in_free,
    input logic       [ST_DEPTH-1:0] i_st_free
);

  // far lines leave in outbound and CompAck entries and arrive in far snoops. Local lines arrive
  // in far requests and leave in local-home snoops. A back-invalidation or a snoop before read
  // that meets a local-home snoop of its line is settled in the filter, where the snoop joins
  // it, so those two are not counted here.
  logic [    DEPTH-1:0] out_cross_r;
  logic [   LINE_W-1:0] out_line_r  [    DEPTH];
  logic [ACK_DEPTH-1:0] ack_cross_r;
  logic [   LINE_W-1:0] ack_line_r  [ACK_DEPTH];
  logic [    IDX_W-1:0] ack_from_r  [ACK_DEPTH];
  logic [ACK_DEPTH-1:0] ack_twin_r;
  logic [    DEPTH-1:0] in_cross_r;
  logic [    DEPTH-1:0] in_snoop_r;
  logic [   LINE_W-1:0] in_line_r   [    DEPTH];
  logic [ ST_DEPTH-1:0] st_cross_r;
  logic [   LINE_W-1:0] st_line_r   [ ST_DEPTH];
  logic                 b_in;
  logic                 b_st;

  assign b_in = i_b_res_valid && (i_b_res_outcome == OUTCOME_PROCEED)
      && ((i_b_res_kind == LOOK_FAR_REQ) || (i_b_res_kind == LOOK_FAR_SNP));
  assign b_st = i_b_res_valid && (i_b_res_outcome == OUTCOME_PROCEED)
      && (i_b_res_kind == LOOK_HOME_SNP);

  always_ff @(posedge i_clk) begin
    if (i_a_take) out_line_r[i_a_entry] <= i_a_addr;
    if (i_ack_alloc) begin
      ack_line_r[i_ack_alloc_entry] <= out_line_r[i_ack_alloc_from];
      ack_from_r[i_ack_alloc_entry] <= i_ack_alloc_from;
    end
    if (i_bi_take) begin
      in_line_r[i_bi_entry]  <= i_bi_addr;
      in_snoop_r[i_bi_entry] <= i_bi_snoop;
    end
    if (i_bf_take) st_line_r[i_bf_entry] <= i_bf_addr;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_cross_r <= '0;
      ack_cross_r <= '0;
      ack_twin_r  <= '0;
      in_cross_r  <= '0;
      st_cross_r  <= '0;
    end else begin
      out_cross_r <= out_cross_r & ~i_out_free;
      if (i_a_res_valid && i_a_res_proceed) out_cross_r[i_a_res_entry] <= 1'b1;
      if (i_a_take) out_cross_r[i_a_entry] <= 1'b0;
      for (int a = 0; a < ACK_DEPTH; a++) begin
        if (i_out_free[ack_from_r[a]]) ack_twin_r[a] <= 1'b0;
      end
      if (i_ack_free) begin
        ack_cross_r[i_ack_free_entry] <= 1'b0;
        ack_twin_r[i_ack_free_entry]  <= 1'b0;
      end
      if (i_ack_alloc) begin
        ack_cross_r[i_ack_alloc_entry] <= 1'b1;
        ack_twin_r[i_ack_alloc_entry]  <= !i_out_free[i_ack_alloc_from];
      end
      in_cross_r <= in_cross_r & ~i_in_free;
      if (b_in) in_cross_r[i_b_res_entry] <= 1'b1;
      if (i_bi_take) in_cross_r[i_bi_entry] <= 1'b0;
      st_cross_r <= st_cross_r & ~i_st_free;
      if (b_st) st_cross_r[ST_W'(i_b_res_entry)] <= 1'b1;
      if (i_bf_take) st_cross_r[i_bf_entry] <= 1'b0;
    end
  end

  // two crossing transactions of one line in one direction
  logic far_out_twice;
  logic far_in_twice;
  logic local_in_twice;
  logic local_out_twice;

  always_comb begin
    far_out_twice   = 1'b0;
    far_in_twice    = 1'b0;
    local_in_twice  = 1'b0;
    local_out_twice = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      for (int j = i + 1; j < DEPTH; j++) begin
        if (out_cross_r[i] && out_cross_r[j] && (out_line_r[i] == out_line_r[j])) begin
          far_out_twice = 1'b1;
        end
        if (in_cross_r[i] && in_cross_r[j] && (in_snoop_r[i] == in_snoop_r[j])
            && (in_line_r[i] == in_line_r[j])) begin
          if (in_snoop_r[i]) far_in_twice = 1'b1;
          else local_in_twice = 1'b1;
        end
      end
      for (int a = 0; a < ACK_DEPTH; a++) begin
        if (out_cross_r[i] && ack_cross_r[a] && (out_line_r[i] == ack_line_r[a])
            && !(ack_twin_r[a] && (32'(ack_from_r[a]) == i))) begin
          far_out_twice = 1'b1;
        end
      end
    end
    for (int a = 0; a < ACK_DEPTH; a++) begin
      for (int b = a + 1; b < ACK_DEPTH; b++) begin
        if (ack_cross_r[a] && ack_cross_r[b] && (ack_line_r[a] == ack_line_r[b])) begin
          far_out_twice = 1'b1;
        end
      end
    end
    for (int s = 0; s < ST_DEPTH; s++) begin
      for (int t = s + 1; t < ST_DEPTH; t++) begin
        if (st_cross_r[s] && st_cross_r[t] && (st_line_r[s] == st_line_r[t])) begin
          local_out_twice = 1'b1;
        end
      end
    end
  end

  a_far_out_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !far_out_twice);
  a_far_in_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !far_in_twice);
  a_local_in_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !local_in_twice);
  a_local_out_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !local_out_twice);

endmodule

module dcb_tx_credit_check
  import dcb_pkg::*;
(
    input logic                                           i_clk,
    input logic                                           i_rst_n,
    input pool_cnt_t [NUM_CREDIT_TYPES-1:0]               i_count,
    input pool_cnt_t [NUM_CREDIT_TYPES-1:0]               i_size,
    input logic      [NUM_CREDIT_TYPES-1:0][DCOUNT_W-1:0] i_used
);

  for (genvar t = 0; t < NUM_CREDIT_TYPES; t++) begin : g_type
    a_within_size :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_count[t] <= i_size[t]);
    a_spend_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) POOL_CNT_W'(i_used[t]) <= i_count[t]);
  end

endmodule

module dcb_rx_pool_check
  import dcb_pkg::*;
#(
    localparam int unsigned KIDX_W    = 5,
    localparam int unsigned CNT_W     = $clog2(DAT_POOL_DEPTH + 1),
    localparam int unsigned QUEUES    = 3,
    localparam int unsigned OUT_CNT_W = 2,
    localparam int unsigned BAL_W     = 16
) (
    input logic                                            i_clk,
    input logic                                            i_rst_n,
    input logic                                            i_link_up,
    input pool_cfg_t                                       i_pool_cfg,
    input logic      [NUM_CREDIT_TYPES-1:0][CRD_CNT_W-1:0] i_crd_ret,
    input logic      [NUM_CREDIT_TYPES-1:0][   KIDX_W-1:0] i_parsed,
    input logic      [NUM_CREDIT_TYPES-1:0][ POOL_CNT_W:0] i_lost,
    input pool_cnt_t [NUM_CREDIT_TYPES-1:0]                i_room,
    input pool_cnt_t [NUM_CREDIT_TYPES-1:0]                i_cap,
    input logic      [           CNT_W-1:0]                i_store_free,
    input logic                                            i_store_returning,
    input logic      [          QUEUES-1:0][OUT_CNT_W-1:0] i_out_count,
    input logic      [          QUEUES-1:0]                i_inflight
);

  // credits the far side holds in this receiver's view, over one link-up period
  logic signed [NUM_CREDIT_TYPES-1:0][BAL_W-1:0] held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_up) begin
      held_r <= '0;
    end else begin
      for (int t = 0; t < NUM_CREDIT_TYPES; t++) begin
        held_r[t] <= held_r[t] + BAL_W'(i_crd_ret[t]) - BAL_W'(i_parsed[t]) - BAL_W'(i_lost[t]);
      end
    end
  end

  // floors below 1 or summing past the pool leave behaviour undefined, and the room is reloaded
  // one cycle after a new capacity while the link is down, so only link-up cycles with legal
  // floors are checked.
  logic checked;

  assign checked = i_link_up && (i_pool_cfg.req_floor != '0) && (i_pool_cfg.snp_floor != '0)
      && (i_pool_cfg.rsp_floor != '0)
      && (32'(i_pool_cfg.req_floor) + 32'(i_pool_cfg.snp_floor) + 32'(i_pool_cfg.rsp_floor)
          <= HDR_POOL_DEPTH);

  for (genvar t = 0; t < NUM_CREDIT_TYPES; t++) begin : g_type
    a_held_within_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        checked |-> $signed(held_r[t]) <= $signed(BAL_W'(i_room[t])));
    a_room_within_cap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) checked |-> i_room[t] <= i_cap[t]);
  end

  // data lines in the shared store, in flight to the consumer queues and in those queues; the
  // index of a line just read reaches the free list a cycle later
  logic [31:0] dat_held;

  always_comb begin
    dat_held = DAT_POOL_DEPTH - 32'(i_store_free) - 32'(i_store_returning);
    for (int q = 0; q < QUEUES; q++) dat_held = dat_held + 32'(i_out_count[q]) + 32'(i_inflight[q]);
  end

  a_dat_lines_within :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
        checked |-> dat_held + 32'(i_room[CRD_DAT]) <= DAT_POOL_DEPTH);

endmodule

module dcb_answer_time_check
  import dcb_pkg::*;
#(
    parameter  int unsigned DEPTH    = 32,
    localparam int unsigned IDX_W    = $clog2(DEPTH),
    localparam int unsigned PERIOD_W = 16,
    localparam int unsigned AGE_W    = 8,
    localparam int unsigned HELD     = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                    i_accept,
    input logic                    i_take,
    input logic                    i_take_alloc,
    input logic                    i_once_taken,
    input logic                    i_start,
    input logic     [   IDX_W-1:0] i_start_idx,
    input gen_t                    i_start_gen,
    input fab_id_t                 i_req_id,
    input logic                    i_rsp_valid,
    input logic                    i_rsp_ready,
    input fab_rsp_t                i_rsp,
    input logic                    i_dat_valid,
    input logic                    i_dat_ready,
    input fab_id_t                 i_dat_id,
    input logic                    i_lrsp_take,
    input msg_hdr_t                i_lrsp,
    input logic                    i_ldat_take,
    input dat_hdr_t                i_ldat,
    input logic                    i_mark_valid,
    input mark_t                   i_mark,
    input logic     [PERIOD_W-1:0] i_tick_period,
    input logic     [   AGE_W-1:0] i_tick_count
);

  // the bound of the specification, with a period of 0 acting as 1 and a count below 2 as 2
  logic [31:0] bound;

  assign bound = ((i_tick_count < AGE_W'(2)) ? 32'd2 : 32'(i_tick_count))
      * ((i_tick_period == '0) ? 32'd1 : 32'(i_tick_period)) + DEPTH + 17;

  // Cycles in which the requester holds an answer back do not count, so ages
  // are kept as stamps of a clock that stops in those cycles.
  logic        stalled;
  logic [31:0] clock_r;

  assign stalled = (i_rsp_valid && !i_rsp_ready) || (i_dat_valid && !i_dat_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) clock_r <= '0;
    else if (!stalled) clock_r <= clock_r + 1;
  end

  // Requests in the request registers, and those answered at once from there,
  // leave in order. A request that gets an entry hands its stamp on to the
  // entry's start in the next cycle.
  logic [31:0] reg_stamp_r[HELD];
  logic [31:0] once_stamp_r[HELD];
  int unsigned reg_count_r;
  int unsigned once_count_r;
  logic [31:0] start_stamp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reg_count_r  <= 0;
      once_count_r <= 0;
    end else begin
      automatic int unsigned reg_count = reg_count_r;
      automatic int unsigned once_count = once_count_r;
      if (i_once_taken && (once_count != 0)) begin
        for (int i = 0; i < HELD - 1; i++) once_stamp_r[i] <= once_stamp_r[i+1];
        once_count--;
      end
      if (i_take && (reg_count != 0)) begin
        if (i_take_alloc) start_stamp_r <= reg_stamp_r[0];
        else if (once_count < HELD) begin
          once_stamp_r[once_count] <= reg_stamp_r[0];
          once_count++;
        end
        for (int i = 0; i < HELD - 1; i++) reg_stamp_r[i] <= reg_stamp_r[i+1];
        reg_count--;
      end
      if (i_accept && (reg_count < HELD)) begin
        reg_stamp_r[reg_count] <= clock_r;
        reg_count++;
      end
      reg_count_r  <= reg_count;
      once_count_r <= once_count;
    end
  end

  // every entry from the acceptance of its request to its answer
  logic    [DEPTH-1:0] waiting_r;
  logic    [DEPTH-1:0] decoded_r;
  fab_id_t             id_r       [DEPTH];
  gen_t                gen_r      [DEPTH];
  logic    [     31:0] stamp_r    [DEPTH];
  logic                rsp_answer;
  logic                dat_answer;

  assign rsp_answer = i_rsp_valid && i_rsp_ready
      && ((i_rsp.opcode == FRSP_COMP) || (i_rsp.opcode == FRSP_COMP_DBID)
          || (i_rsp.opcode == FRSP_ERR_RESP));
  assign dat_answer = i_dat_valid && i_dat_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r <= '0;
      decoded_r <= '0;
    end else begin
      for (int e = 0; e < DEPTH; e++) begin
        if (waiting_r[e]) begin
          if ((rsp_answer && (i_rsp.id == id_r[e])) || (dat_answer && (i_dat_id == id_r[e]))) begin
            waiting_r[e] <= 1'b0;
          end
          if ((i_lrsp_take && (i_lrsp.opcode != LOP_CANCEL_ACK) && (32'(i_lrsp.tag) == e)
               && (i_lrsp.gen == gen_r[e]))
              || (i_ldat_take && (32'(i_ldat.tag) == e) && (i_ldat.gen == gen_r[e]))
              || (i_mark_valid && (32'(i_mark.tag) == e) && (i_mark.gen == gen_r[e]))) begin
            decoded_r[e] <= 1'b1;
          end
        end
      end
      if (i_start) begin
        waiting_r[i_start_idx] <= 1'b1;
        decoded_r[i_start_idx] <= 1'b0;
        id_r[i_start_idx]      <= i_req_id;
        gen_r[i_start_idx]     <= i_start_gen;
        stamp_r[i_start_idx]   <= start_stamp_r;
      end
    end
  end

  logic [31:0] reg_age;
  logic [31:0] once_age;

  assign reg_age  = (reg_count_r != 0) ? clock_r - reg_stamp_r[0] : '0;
  assign once_age = (once_count_r != 0) ? clock_r - once_stamp_r[0] : '0;

  a_answer_held_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (reg_age <= bound) && (once_age <= bound) && (reg_count_r <= 2) && (once_count_r < HELD));

  for (genvar e = 0; e < DEPTH; e++) begin : g_entry
    a_answer_in_time :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        waiting_r[e] && !decoded_r[e] |-> clock_r - stamp_r[e] <= bound);
  end

endmodule

bind dcb_out_tracker dcb_entry_once_check #(
    .DEPTH          (TRACKER_DEPTH),
    .FREE_REGISTERED(1'b1)
) u_entry_once_check (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_alloc    (alloc_fire),
    .i_alloc_idx(next_idx),
    .i_free     (o_look_free),
    .i_live     (look_live)
);

bind dcb_out_tracker dcb_entry_once_check #(
    .DEPTH(COMPACK_DEPTH)
) u_ack_once_check (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_alloc    (ack_alloc_valid),
    .i_alloc_idx(ack_alloc_entry),
    .i_free     (COMPACK_DEPTH'(o_ack_free_valid) << o_ack_free_entry),
    .i_live     (ack_live)
);

bind dcb_in_tracker dcb_in_tracker_once_check #(
    .DEPTH(TRACKER_DEPTH)
) u_in_once_check (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_look_valid(o_look_valid),
    .i_look_ready(i_look_ready),
    .i_alloc_idx (o_look_entry),
    .i_free      (o_look_free),
    .i_busy      (o_busy)
);

bind dcb_filter_snoop dcb_snoop_once_check #(
    .DEPTH(DEPTH)
) u_snoop_once_check (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_alloc_fabric    (fsnp_fire),
    .i_alloc_fabric_idx(high_idx),
    .i_alloc_new       (new_valid_r),
    .i_alloc_new_idx   (new_idx_r),
    .i_free_vec        (free_vec),
    .i_cfl_accept      (o_cfl_req_valid && i_cfl_req_ready),
    .i_cfl_entry       (o_cfl_req.entry),
    .i_freed           (o_freed)
);

bind dcb_conflict dcb_line_once_check #(
    .DEPTH (TRACKER_DEPTH),
    .LINE_W(LINE_W)
) u_line_once_check (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_a_take         (i_a_valid && o_a_ready),
    .i_a_entry        (i_a_entry),
    .i_a_addr         (i_a_addr),
    .i_a_res_valid    (o_a_res_valid && !i_a_hold),
    .i_a_res_entry    (o_a_res_entry),
    .i_a_res_proceed  (o_a_res_proceed),
    .i_out_free       (i_out_free),
    .i_ack_alloc      (i_ack_alloc_valid),
    .i_ack_alloc_entry(i_ack_alloc_entry),
    .i_ack_alloc_from (i_ack_alloc_from),
    .i_ack_free       (i_ack_free_valid),
    .i_ack_free_entry (i_ack_free_entry),
    .i_bi_take        (i_bi_valid && o_bi_ready),
    .i_bi_entry       (i_bi_entry),
    .i_bi_snoop       (i_bi_snoop),
    .i_bi_addr        (i_bi_addr),
    .i_bf_take        (i_bf_valid && o_bf_ready),
    .i_bf_entry       (i_bf_entry),
    .i_bf_addr        (i_bf_addr),
    .i_b_res_valid    (o_b_res_valid),
    .i_b_res_kind     (o_b_res_kind),
    .i_b_res_entry    (o_b_res_entry),
    .i_b_res_outcome  (o_b_res_outcome),
    .i_in_free        (i_in_free),
    .i_st_free        (i_st_free)
);

bind dcb_link_tx_credit dcb_tx_credit_check u_tx_credit_check (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_count(count_r),
    .i_size (size),
    .i_used (i_used)
);

bind dcb_link_rx dcb_rx_pool_check u_rx_pool_check (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_link_up        (link_up),
    .i_pool_cfg       (i_pool_cfg),
    .i_crd_ret        (o_crd_ret),
    .i_parsed         (crd_parsed),
    .i_lost           (u_credit.lost),
    .i_room           (crd_free),
    .i_cap            (cap),
    .i_store_free     (u_dat_pool.free_count),
    .i_store_returning(u_dat_pool.free_valid_r),
    .i_out_count      (u_dat_pool.out_count_r),
    .i_inflight       (u_dat_pool.inflight_r)
);

bind dcb_top dcb_answer_time_check #(
    .DEPTH(TRACKER_DEPTH)
) u_answer_time_check (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_accept     (u_local.u_trackers.u_out_tracker.i_req_valid
                   && u_local.u_trackers.u_out_tracker.o_req_ready),
    .i_take       (u_local.u_trackers.u_out_tracker.req_take),
    .i_take_alloc (u_local.u_trackers.u_out_tracker.alloc_fire),
    .i_once_taken (u_local.u_trackers.u_out_tracker.u_answer.at_once_taken),
    .i_start      (u_local.u_trackers.u_out_tracker.o_start_valid),
    .i_start_idx  (u_local.u_trackers.u_out_tracker.o_start_idx),
    .i_start_gen  (u_local.u_trackers.u_out_tracker.o_start_gen),
    .i_req_id     (u_local.u_trackers.u_out_tracker.requester_r[
                       u_local.u_trackers.u_out_tracker.o_start_idx]),
    .i_rsp_valid  (u_local.u_trackers.u_out_tracker.o_rsp_valid),
    .i_rsp_ready  (u_local.u_trackers.u_out_tracker.i_rsp_ready),
    .i_rsp        (u_local.u_trackers.u_out_tracker.o_rsp),
    .i_dat_valid  (u_local.u_trackers.u_out_tracker.o_dat_valid),
    .i_dat_ready  (u_local.u_trackers.u_out_tracker.i_dat_ready),
    .i_dat_id     (u_local.u_trackers.u_out_tracker.o_dat.id),
    .i_lrsp_take  (u_local.u_trackers.u_out_tracker.i_lrsp_valid
                   && u_local.u_trackers.u_out_tracker.o_lrsp_ready),
    .i_lrsp       (u_local.u_trackers.u_out_tracker.i_lrsp.hdr),
    .i_ldat_take  (u_local.u_trackers.u_out_tracker.i_ldat_valid
                   && u_local.u_trackers.u_out_tracker.o_ldat_ready),
    .i_ldat       (u_local.u_trackers.u_out_tracker.i_ldat.hdr),
    .i_mark_valid (u_local.u_trackers.u_out_tracker.i_mark_valid[NUM_MARKS-1]),
    .i_mark       (u_local.u_trackers.u_out_tracker.i_mark[NUM_MARKS-1]),
    .i_tick_period(u_control.u_contain.i_cfg_tick_period),
    .i_tick_count (u_control.u_contain.i_cfg_tick_count)
);
