module dcb_link_rx_dat_pool
  import dcb_pkg::*;
#(
    parameter  int unsigned DEPTH      = DAT_POOL_DEPTH,
    parameter  int unsigned STAMP_W    = 16,
    localparam int unsigned IDX_W      = $clog2(DEPTH),
    localparam int unsigned CNT_W      = $clog2(DEPTH + 1),
    localparam int unsigned KIDX_W     = 5,
    localparam int unsigned LINE_IDX_W = 3,
    localparam int unsigned FLUSH_ID_W = 3,
    localparam int unsigned FLUSH_IDS  = 2 ** FLUSH_ID_W,
    localparam int unsigned OUT_DEPTH  = 3,
    localparam int unsigned OUT_CNT_W  = $clog2(OUT_DEPTH + 1),
    localparam int unsigned OUT_PTR_W  = $clog2(OUT_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_up,
    input logic i_open,

    // compact groups of a header flit
    input  logic                                  i_hdr_valid,
    input  logic                                  i_new_burst,
    input  logic                                  i_cut,
    input  logic                                  i_cut_queued,
    input  logic [FLUSH_ID_W-1:0]                 i_cut_id,
    input  logic [ NUM_SLOTS-1:0]                 i_grp_kept,
    input  logic [ NUM_SLOTS-1:0][LINE_IDX_W-1:0] i_grp_count,
    output logic [ NUM_SLOTS-1:0]                 o_grp_overrun,

    // data flit of a kept line
    input  logic                    i_dline_valid,
    input  logic       [KIDX_W-1:0] i_dline_kidx,
    input  dat_hdr_t                i_dline_hdr,
    input  flit_num_t               i_dline_flit_num,
    input  line_data_t              i_dline_data,
    input  logic                    i_dline_zero,
    output logic                    o_dline_mark,

    // stamp of the header messages of this flit, and data still owed ahead of the two acks
    output logic [STAMP_W-1:0]              o_stamp,
    input  logic [        1:0][STAMP_W-1:0] i_ack_stamp,
    output logic [        1:0]              o_owed,

    // line of a burst cut short
    input logic                       i_fline_valid,
    input logic      [FLUSH_ID_W-1:0] i_flush_id,
    input logic      [    KIDX_W-1:0] i_fline_kidx,
    input dat_hdr_t                   i_fline_hdr,
    input flit_num_t                  i_fline_flit_num,

    // accounting
    output logic      [KIDX_W-1:0] o_parsed,
    output logic      [KIDX_W-1:0] o_release,
    output pool_cnt_t              o_free,
    output logic                   o_empty,

    // consumers
    output logic    o_dat_out_valid,
    input  logic    i_dat_out_ready,
    output rx_dat_t o_dat_out,
    output logic    o_dat_in_valid,
    input  logic    i_dat_in_ready,
    output rx_dat_t o_dat_in,
    output logic    o_dat_snp_valid,
    input  logic    i_dat_snp_ready,
    output rx_dat_t o_dat_snp
);

  typedef logic [STAMP_W-1:0] seq_t;

  typedef struct packed {
    dat_hdr_t  hdr;
    flit_num_t flit_num;
    seq_t      seq;
    logic      zero;
    logic      flushed;
  } meta_t;

  // one queue per consumer
  localparam int unsigned NUM_QUEUES = 3;
  localparam int unsigned Q_W = 2;
  localparam int unsigned Q_OUT = 0;
  localparam int unsigned Q_IN = 1;
  localparam int unsigned Q_SNP = 2;

  function automatic logic [Q_W-1:0] line_queue(input dat_op_e opcode);
    case (opcode)
      DAT_COMP_DATA_S, DAT_COMP_DATA_E: return Q_W'(Q_OUT);
      DAT_WRITE_DATA, DAT_WRITE_DATA_CANCEL: return Q_W'(Q_IN);
      default: return Q_W'(Q_SNP);
    endcase
  endfunction

  // admission of the kept lines of a new burst
  pool_cnt_t              free_r;
  logic      [KIDX_W-1:0] burst_admit_r;
  logic      [KIDX_W-1:0] burst_done_r;
  logic      [KIDX_W-1:0] kept_count;
  logic      [KIDX_W-1:0] admit_count;

  always_comb begin
    logic [KIDX_W-1:0] start;
    start = '0;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      if (i_grp_kept[i]) start = start + KIDX_W'(i_grp_count[i]);
    end
    kept_count = i_hdr_valid ? start : '0;
    if (!i_open) admit_count = '0;
    else if (POOL_CNT_W'(kept_count) <= free_r) admit_count = kept_count;
    else admit_count = KIDX_W'(free_r);
    start = '0;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      o_grp_overrun[i] = 1'b0;
      if (i_grp_kept[i]) begin
        start = start + KIDX_W'(i_grp_count[i]);
        o_grp_overrun[i] = i_hdr_valid && (start > admit_count);
      end
    end
  end

  assign o_parsed = kept_count;

  // line sequence numbers in announcement order, for the ack holds
  logic [STAMP_W-1:0] arrived_r;
  logic [STAMP_W-1:0] burst_base_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_up) begin
      arrived_r    <= '0;
      burst_base_r <= '0;
    end else begin
      arrived_r <= arrived_r + STAMP_W'(admit_count);
      if (i_new_burst) burst_base_r <= arrived_r;
    end
  end

  // bursts cut short, by flush id
  logic [ FLUSH_IDS-1:0]             flush_valid_r;
  logic [ FLUSH_IDS-1:0][KIDX_W-1:0] flush_admit_r;
  seq_t [ FLUSH_IDS-1:0]             flush_base_r;
  seq_t [ FLUSH_IDS-1:0]             flush_next_r;
  logic                              burst_left;
  logic                              cut_record;
  logic [FLUSH_ID_W-1:0]             line_id_r;
  logic [    KIDX_W-1:0]             line_admit_r;
  seq_t                              line_base_r;
  seq_t                              flush_seq;

  assign burst_left = burst_admit_r > burst_done_r;
  assign cut_record = i_cut && i_cut_queued;
  assign flush_seq  = line_base_r + STAMP_W'(i_fline_kidx);

  // The record of the next flushed line is picked a cycle ahead, which keeps
  // the record select off the lane path. A burst whose flush starts at once is
  // taken from the burst registers.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_id_r    <= '0;
      line_admit_r <= '0;
      line_base_r  <= '0;
    end else begin
      line_id_r <= i_flush_id;
      if (cut_record && (i_cut_id == i_flush_id)) begin
        line_admit_r <= burst_admit_r;
        line_base_r  <= burst_base_r;
      end else begin
        line_admit_r <= flush_admit_r[i_flush_id];
        line_base_r  <= flush_base_r[i_flush_id];
      end
    end
  end

  // lines that enter the pool
  logic              data_push;
  logic              flush_push;
  logic [KIDX_W-1:0] abandon;

  assign data_push = i_dline_valid && (i_dline_kidx < burst_admit_r);
  assign flush_push = i_fline_valid && (i_fline_kidx < line_admit_r);
  assign abandon = (i_cut && !i_cut_queued && burst_left) ? burst_admit_r - burst_done_r : '0;
  assign o_dline_mark = data_push
      && ((i_dline_hdr.opcode == DAT_COMP_DATA_S) || (i_dline_hdr.opcode == DAT_COMP_DATA_E));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_up) begin
      burst_admit_r <= '0;
      burst_done_r  <= '0;
      flush_valid_r <= '0;
    end else begin
      if (i_dline_valid) burst_done_r <= i_dline_kidx + 1'b1;
      if (i_new_burst) begin
        burst_admit_r <= admit_count;
        burst_done_r  <= '0;
      end else if (i_cut) begin
        burst_admit_r <= '0;
        burst_done_r  <= '0;
      end

      if (flush_push && (i_fline_kidx + 1'b1 == line_admit_r)) flush_valid_r[line_id_r] <= 1'b0;
      if (cut_record) flush_valid_r[i_cut_id] <= burst_left;
    end
  end

  always_ff @(posedge i_clk) begin
    if (flush_push) flush_next_r[line_id_r] <= flush_seq + 1'b1;
    if (cut_record) begin
      flush_admit_r[i_cut_id] <= burst_admit_r;
      flush_base_r[i_cut_id]  <= burst_base_r;
      flush_next_r[i_cut_id]  <= burst_base_r + STAMP_W'(burst_done_r);
    end
  end

  assign o_stamp = arrived_r + STAMP_W'(admit_count);

  // the two lines that can arrive in one cycle, the flushed one older
  localparam int unsigned LANES = 2;

  logic [LANES-1:0] lane_valid;
  meta_t [LANES-1:0] lane_meta;
  logic [LANES-1:0][Q_W-1:0] lane_queue;

  always_comb begin
    lane_valid[0] = flush_push;
    lane_valid[1] = data_push;
    lane_meta[0] = '{
        hdr: i_fline_hdr,
        flit_num: i_fline_flit_num,
        seq: flush_seq,
        zero: 1'b1,
        flushed: 1'b1
    };
    lane_meta[1] = '{
        hdr: i_dline_hdr,
        flit_num: i_dline_flit_num,
        seq: burst_base_r + STAMP_W'(i_dline_kidx),
        zero: i_dline_zero,
        flushed: 1'b0
    };
    for (int l = 0; l < LANES; l++) lane_queue[l] = line_queue(lane_meta[l].hdr.opcode);
  end

  // output queues, one per consumer
  logic [NUM_QUEUES-1:0][OUT_CNT_W-1:0] out_count_r;
  logic [NUM_QUEUES-1:0][OUT_PTR_W-1:0] out_rd_r;
  logic [NUM_QUEUES-1:0][OUT_PTR_W-1:0] out_wr_r;
  rx_dat_t out_r[NUM_QUEUES][OUT_DEPTH];
  seq_t [NUM_QUEUES-1:0][OUT_DEPTH-1:0] out_seq_r;
  logic [NUM_QUEUES-1:0][OUT_DEPTH-1:0] out_flushed_r;
  logic [NUM_QUEUES-1:0] out_valid;
  logic [NUM_QUEUES-1:0] out_pop;
  logic [NUM_QUEUES-1:0] out_room;
  logic [NUM_QUEUES-1:0] out_push;
  rx_dat_t [NUM_QUEUES-1:0] out_push_data;
  seq_t [NUM_QUEUES-1:0] out_push_seq;
  logic [NUM_QUEUES-1:0] out_push_flushed;

  // linked queues in the shared store
  logic [NUM_QUEUES-1:0][IDX_W-1:0] head_r;
  logic [NUM_QUEUES-1:0][IDX_W-1:0] tail_r;
  logic [NUM_QUEUES-1:0][CNT_W-1:0] count_r;
  logic [NUM_QUEUES-1:0] inflight_r;
  meta_t meta_r[DEPTH];
  logic [IDX_W-1:0] next_r[DEPTH];
  meta_t rd_meta_r;
  line_data_t rd_data;
  logic init;

  // The lists and the read port see the link state a cycle late, which keeps
  // the flush off the entry writes. A line that leaves in that cycle is not
  // pushed into its output queue.
  logic link_up_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) link_up_r <= 1'b0;
    else link_up_r <= i_link_up;
  end

  // lanes that go straight to an idle consumer
  logic [LANES-1:0] lane_bypass;
  logic [LANES-1:0] lane_take;
  logic [LANES-1:0][IDX_W-1:0] lane_idx;
  logic [NUM_QUEUES-1:0] bypass;
  logic [NUM_QUEUES-1:0] bypass_lane;
  logic [$clog2(LANES+1)-1:0] take_count;
  logic [LANES-1:0][IDX_W-1:0] window;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      out_room[q] = (32'(out_count_r[q]) + 32'(inflight_r[q])) < OUT_DEPTH;
      bypass[q] = 1'b0;
      bypass_lane[q] = 1'b0;
    end
    take_count = '0;
    for (int l = 0; l < LANES; l++) begin
      lane_bypass[l] = lane_valid[l] && link_up_r && !bypass[lane_queue[l]]
          && (count_r[lane_queue[l]] == '0) && !inflight_r[lane_queue[l]]
          && out_room[lane_queue[l]];
      if (lane_bypass[l]) begin
        bypass[lane_queue[l]] = 1'b1;
        bypass_lane[lane_queue[l]] = 1'(l);
      end
      lane_take[l] = lane_valid[l] && !lane_bypass[l];
      lane_idx[l]  = window[take_count];
      if (lane_take[l]) take_count = take_count + 1'b1;
    end
  end

  // read port, one consumer per cycle
  logic [NUM_QUEUES-1:0] rd_want;
  logic [NUM_QUEUES-1:0] rd_grant;
  logic [Q_W-1:0] rd_queue;
  logic rd_issue;
  logic [IDX_W-1:0] rd_idx;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      rd_want[q] = link_up_r && (count_r[q] != '0) && out_room[q];
    end
  end

  dcb_rr_arb #(
      .N(NUM_QUEUES)
  ) u_rd_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (rd_want),
      .i_advance  (1'b1),
      .o_grant    (rd_grant),
      .o_grant_idx(rd_queue)
  );

  assign rd_issue = (rd_grant != '0);
  assign rd_idx   = head_r[rd_queue];

  // Free entries are taken at arrival and returned in the cycle after their line
  // is read out. The return is registered because the read choice waits on the
  // consumers' readies, and a line is accepted no earlier than that cycle, so the
  // free list never holds fewer entries than the DAT room.
  logic [CNT_W-1:0] free_count;
  logic free_valid_r;
  logic [IDX_W-1:0] free_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) free_valid_r <= 1'b0;
    else free_valid_r <= rd_issue;
  end

  always_ff @(posedge i_clk) begin
    if (rd_issue) free_idx_r <= rd_idx;
  end

  dcb_link_rx_free_list #(
      .DEPTH (DEPTH),
      .LANES (LANES),
      .PUSHES(1)
  ) u_free_list (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_init      (init),
      .o_window    (window),
      .i_pop_count (take_count),
      .i_push_valid(free_valid_r),
      .i_push_idx  (free_idx_r),
      .o_count     (free_count)
  );

  // appends in arrival order behind each tail
  logic [LANES-1:0] link_valid;
  logic [LANES-1:0][IDX_W-1:0] link_addr;
  logic [NUM_QUEUES-1:0] any_append;
  logic [NUM_QUEUES-1:0][IDX_W-1:0] first_append;
  logic [NUM_QUEUES-1:0][IDX_W-1:0] last_append;
  logic [NUM_QUEUES-1:0][1:0] append_count;

  always_comb begin
    any_append   = '0;
    first_append = '0;
    last_append  = tail_r;
    append_count = '0;
    for (int l = 0; l < LANES; l++) begin
      link_valid[l] = lane_take[l] && (any_append[lane_queue[l]] || (count_r[lane_queue[l]] != '0));
      link_addr[l] = last_append[lane_queue[l]];
      if (lane_take[l]) begin
        if (!any_append[lane_queue[l]]) first_append[lane_queue[l]] = lane_idx[l];
        any_append[lane_queue[l]]   = 1'b1;
        last_append[lane_queue[l]]  = lane_idx[l];
        append_count[lane_queue[l]] = append_count[lane_queue[l]] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (lane_take[l]) meta_r[lane_idx[l]] <= lane_meta[l];
      if (link_valid[l]) next_r[link_addr[l]] <= lane_idx[l];
    end
    if (rd_issue) rd_meta_r <= meta_r[rd_idx];
  end

  dcb_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(DATA_W)
  ) u_data_ram (
      .i_clk    (i_clk),
      .i_wr_en  (lane_take[1]),
      .i_wr_addr(lane_idx[1]),
      .i_wr_data(i_dline_data),
      .i_rd_en  (rd_issue),
      .i_rd_addr(rd_idx),
      .o_rd_data(rd_data)
  );

  assign init = !link_up_r && (out_count_r == '0) && (inflight_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || init) begin
      head_r     <= '0;
      tail_r     <= '0;
      count_r    <= '0;
      inflight_r <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (rd_grant[q] && (count_r[q] != CNT_W'(1))) head_r[q] <= next_r[head_r[q]];
        else if (any_append[q] && (rd_grant[q] || (count_r[q] == '0))) head_r[q] <= first_append[q];

        tail_r[q]  <= last_append[q];
        count_r[q] <= count_r[q] - CNT_W'(rd_grant[q]) + CNT_W'(append_count[q]);
      end
      inflight_r <= rd_grant;
    end
  end

  // output queue writes
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      out_push[q] = (inflight_r[q] || bypass[q]) && i_link_up;
      if (inflight_r[q]) begin
        out_push_data[q] = '{
            hdr: rd_meta_r.hdr,
            flit_num: rd_meta_r.flit_num,
            data: rd_meta_r.zero ? '0 : rd_data
        };
        out_push_seq[q] = rd_meta_r.seq;
        out_push_flushed[q] = rd_meta_r.flushed;
      end else begin
        out_push_data[q] = '{
            hdr: lane_meta[bypass_lane[q]].hdr,
            flit_num: lane_meta[bypass_lane[q]].flit_num,
            data: lane_meta[bypass_lane[q]].zero ? '0 : i_dline_data
        };
        out_push_seq[q] = lane_meta[bypass_lane[q]].seq;
        out_push_flushed[q] = lane_meta[bypass_lane[q]].flushed;
      end
    end
  end

  // Output queues. A queue takes a line whenever it and the read in flight
  // leave a place, so the consumers' readies reach only the counts. While the
  // link is down a consumer keeps only the line it is offered.
  function automatic logic [OUT_PTR_W-1:0] out_step(input logic [OUT_PTR_W-1:0] ptr);
    return (32'(ptr) == OUT_DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  logic [NUM_QUEUES-1:0] out_write;
  logic [NUM_QUEUES-1:0] out_keep;
  logic [NUM_QUEUES-1:0][OUT_PTR_W-1:0] out_rd_nxt;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      out_write[q]  = inflight_r[q] || bypass[q];
      out_keep[q]   = out_valid[q] && !out_pop[q];
      out_rd_nxt[q] = out_pop[q] ? out_step(out_rd_r[q]) : out_rd_r[q];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_count_r <= '0;
      out_rd_r    <= '0;
      out_wr_r    <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        out_rd_r[q] <= out_rd_nxt[q];
        if (!i_link_up) begin
          out_count_r[q] <= OUT_CNT_W'(out_keep[q]);
          out_wr_r[q]    <= out_keep[q] ? out_step(out_rd_nxt[q]) : out_rd_nxt[q];
        end else begin
          out_count_r[q] <= out_count_r[q] + OUT_CNT_W'(out_push[q]) - OUT_CNT_W'(out_pop[q]);
          if (out_push[q]) out_wr_r[q] <= out_step(out_wr_r[q]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (out_write[q]) begin
        out_r[q][out_wr_r[q]]     <= out_push_data[q];
        out_seq_r[q][out_wr_r[q]] <= out_push_seq[q];
      end
    end
  end

  // A line kept across link down must not count against the cut bursts of the next session.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_up) begin
      out_flushed_r <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (out_push[q]) out_flushed_r[q][out_wr_r[q]] <= out_push_flushed[q];
      end
    end
  end

  // consumers
  logic [NUM_QUEUES-1:0] out_ready;
  rx_dat_t [NUM_QUEUES-1:0] out_head;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      out_valid[q] = (out_count_r[q] != '0);
      out_head[q]  = out_r[q][out_rd_r[q]];
    end
  end

  assign out_ready[Q_OUT] = i_dat_out_ready;
  assign out_ready[Q_IN] = i_dat_in_ready;
  assign out_ready[Q_SNP] = i_dat_snp_ready;
  assign out_pop = out_valid & out_ready;

  assign o_dat_out_valid = out_valid[Q_OUT];
  assign o_dat_out = out_head[Q_OUT];
  assign o_dat_in_valid = out_valid[Q_IN];
  assign o_dat_in = out_head[Q_IN];
  assign o_dat_snp_valid = out_valid[Q_SNP];
  assign o_dat_snp = out_head[Q_SNP];

  // data still owed ahead of a CancelAck (outbound tracker) or SnpCancelAck (snoop tracker)
  function automatic logic owed_before(input seq_t seq, input seq_t stamp);
    seq_t ahead;
    ahead = stamp - seq;
    return (ahead != '0) && !ahead[STAMP_W-1];
  endfunction

  localparam int unsigned ACK_Q[2] = '{Q_OUT, Q_SNP};

  // Lines of a cut burst that waited behind an older flush are queued behind newer data,
  // so the head of a queue no longer bounds the lines behind it. Each ack queue therefore
  // counts its queued flushed lines per cut burst, oldest first. When every place is taken
  // a burst is counted with the newest place, whose older base only holds an ack longer.
  localparam int unsigned CUT_PLACES = 4;
  localparam int unsigned CUT_PTR_W = $clog2(CUT_PLACES);
  localparam int unsigned CUT_CNT_W = $clog2(CUT_PLACES + 1);

  seq_t [1:0][CUT_PLACES-1:0]            cut_base_r;
  logic [1:0][CUT_PLACES-1:0][CNT_W-1:0] cut_left_r;
  logic [1:0][ CUT_PTR_W-1:0]            cut_rd_r;
  logic [1:0][ CUT_PTR_W-1:0]            cut_wr_r;
  logic [1:0][ CUT_CNT_W-1:0]            cut_used_r;
  logic [1:0]                            cut_enter;
  logic [1:0]                            cut_leave;
  logic [1:0]                            cut_open;
  logic [1:0][ CUT_PTR_W-1:0]            cut_last;
  logic [1:0][     CNT_W-1:0]            head_left;
  logic [1:0]                            cut_done;

  always_comb begin
    for (int a = 0; a < 2; a++) begin
      cut_enter[a] = flush_push && (lane_queue[0] == Q_W'(ACK_Q[a]));
      cut_leave[a] = out_pop[ACK_Q[a]] && out_flushed_r[ACK_Q[a]][out_rd_r[ACK_Q[a]]];
      cut_last[a] = cut_wr_r[a] - 1'b1;
      cut_open[a] = cut_enter[a] && ((cut_used_r[a] == '0)
          || ((32'(cut_used_r[a]) < CUT_PLACES) && (cut_base_r[a][cut_last[a]] != line_base_r)));
      head_left[a] = cut_left_r[a][cut_rd_r[a]] - CNT_W'(cut_leave[a]);
      if (cut_enter[a] && !cut_open[a] && (cut_last[a] == cut_rd_r[a])) begin
        head_left[a] = head_left[a] + 1'b1;
      end
      cut_done[a] = cut_leave[a] && (head_left[a] == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_up) begin
      cut_rd_r   <= '0;
      cut_wr_r   <= '0;
      cut_used_r <= '0;
    end else begin
      for (int a = 0; a < 2; a++) begin
        if (cut_open[a]) cut_wr_r[a] <= cut_wr_r[a] + 1'b1;
        if (cut_done[a]) cut_rd_r[a] <= cut_rd_r[a] + 1'b1;
        cut_used_r[a] <= cut_used_r[a] + CUT_CNT_W'(cut_open[a]) - CUT_CNT_W'(cut_done[a]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int a = 0; a < 2; a++) begin
      if (cut_leave[a]) cut_left_r[a][cut_rd_r[a]] <= head_left[a];
      if (cut_open[a]) begin
        cut_base_r[a][cut_wr_r[a]] <= line_base_r;
        cut_left_r[a][cut_wr_r[a]] <= CNT_W'(1);
      end else if (cut_enter[a] && !(cut_leave[a] && (cut_last[a] == cut_rd_r[a]))) begin
        cut_left_r[a][cut_last[a]] <= cut_left_r[a][cut_last[a]] + 1'b1;
      end
    end
  end

  // A line read from its list is not in the output queue yet, so an empty output queue with
  // a read in flight or a list behind it counts as owing, which costs at most a cycle or two.
  always_comb begin
    for (int a = 0; a < 2; a++) begin
      if (out_valid[ACK_Q[a]]) begin
        o_owed[a] = owed_before(out_seq_r[ACK_Q[a]][out_rd_r[ACK_Q[a]]], i_ack_stamp[a]);
      end else begin
        o_owed[a] = inflight_r[ACK_Q[a]] || (count_r[ACK_Q[a]] != '0);
      end
      if ((burst_done_r < burst_admit_r) && owed_before(
              burst_base_r + STAMP_W'(burst_done_r), i_ack_stamp[a]
          )) begin
        o_owed[a] = 1'b1;
      end
      for (int f = 0; f < FLUSH_IDS; f++) begin
        if (flush_valid_r[f] && owed_before(flush_next_r[f], i_ack_stamp[a])) o_owed[a] = 1'b1;
      end
      if ((cut_used_r[a] != '0) && owed_before(cut_base_r[a][cut_rd_r[a]], i_ack_stamp[a])) begin
        o_owed[a] = 1'b1;
      end
    end
  end

  // room and credits
  assign o_release = KIDX_W'(out_pop[0]) + KIDX_W'(out_pop[1]) + KIDX_W'(out_pop[2]) + abandon;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || init) begin
      free_r <= POOL_CNT_W'(DEPTH);
    end else begin
      free_r <= free_r + POOL_CNT_W'(o_release) - POOL_CNT_W'(admit_count);
    end
  end

  assign o_free  = free_r;
  assign o_empty = (free_r == POOL_CNT_W'(DEPTH)) && (out_valid == '0);

  // assertions
  logic [NUM_QUEUES-1:0] out_in_range;
  logic [CNT_W+1:0] held;

  always_comb begin
    held = (CNT_W + 2)'(DEPTH) - (CNT_W + 2)'(free_count) - (CNT_W + 2)'(free_valid_r);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      out_in_range[q] = (32'(out_count_r[q]) <= OUT_DEPTH);
      held = held + (CNT_W + 2)'(out_count_r[q]) + (CNT_W + 2)'(inflight_r[q]);
    end
  end

  property p_out_stable;
    @(posedge i_clk) disable iff (!i_rst_n) out_valid[Q_OUT] && !out_pop[Q_OUT] |=> $stable(
        o_dat_out
    ) && out_valid[Q_OUT];
  endproperty

  property p_in_stable;
    @(posedge i_clk) disable iff (!i_rst_n) out_valid[Q_IN] && !out_pop[Q_IN] |=> $stable(
        o_dat_in
    ) && out_valid[Q_IN];
  endproperty

  property p_snp_stable;
    @(posedge i_clk) disable iff (!i_rst_n) out_valid[Q_SNP] && !out_pop[Q_SNP] |=> $stable(
        o_dat_snp
    ) && out_valid[Q_SNP];
  endproperty

  property p_out_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) out_in_range == '1;
  endproperty

  property p_take_fits;
    @(posedge i_clk) disable iff (!i_rst_n || init) 32'(take_count) <= 32'(free_count);
  endproperty

  property p_held_within_credits;
    @(posedge i_clk) disable iff (!i_rst_n || !i_link_up) 32'(held) + 32'(free_r) <= DEPTH;
  endproperty

  property p_free_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(free_r) <= DEPTH;
  endproperty

  property p_lanes_in_order;
    @(posedge i_clk) disable iff (!i_rst_n) i_hdr_valid |-> !i_dline_valid;
  endproperty

  property p_cut_leave_counted;
    @(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
        (!cut_leave[0] || (cut_used_r[0] != '0)) && (!cut_leave[1] || (cut_used_r[1] != '0));
  endproperty

  a_out_stable :
  assert property (p_out_stable);
  a_in_stable :
  assert property (p_in_stable);
  a_snp_stable :
  assert property (p_snp_stable);
  a_out_no_overflow :
  assert property (p_out_no_overflow);
  a_take_fits :
  assert property (p_take_fits);
  a_held_within_credits :
  assert property (p_held_within_credits);
  a_free_in_range :
  assert property (p_free_in_range);
  a_lanes_in_order :
  assert property (p_lanes_in_order);
  a_cut_leave_counted :
  assert property (p_cut_leave_counted);

endmodule
