module dcb_link_rx_hdr_pool
  import dcb_pkg::*;
#(
    parameter  int unsigned DEPTH     = HDR_POOL_DEPTH,
    parameter  int unsigned STAMP_W   = 10,
    localparam int unsigned IDX_W     = $clog2(DEPTH),
    localparam int unsigned CNT_W     = $clog2(DEPTH + 1),
    localparam int unsigned NUM_TYPES = NUM_HDR_CLASSES + 1,
    localparam int unsigned RANK_W    = $clog2(NUM_SLOTS + 1),
    localparam int unsigned REL_W     = 3
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_up,
    input logic i_open,

    // capacity per credit type: REQ, SNP, RSP floors and SHARED
    input pool_cnt_t [NUM_TYPES-1:0] i_cap,

    // messages of one header flit
    input logic      [NUM_SLOTS-1:0] i_msg_valid,
    input msg_hdr_t  [NUM_SLOTS-1:0] i_msg,
    input flit_num_t                 i_flit_num,
    input logic      [  STAMP_W-1:0] i_stamp,

    // admission result
    output logic [NUM_SLOTS-1:0] o_admit,
    output logic [NUM_SLOTS-1:0] o_overrun,

    // accounting per credit type
    output logic      [NUM_TYPES-1:0][RANK_W-1:0] o_parsed,
    output logic      [NUM_TYPES-1:0][ REL_W-1:0] o_release,
    output pool_cnt_t [NUM_TYPES-1:0]             o_free,
    output logic                                  o_empty,

    // consumers
    output logic    o_req_valid,
    input  logic    i_req_ready,
    output rx_msg_t o_req,
    output logic    o_snp_valid,
    input  logic    i_snp_ready,
    output rx_msg_t o_snp,
    output logic    o_rsp_out_valid,
    input  logic    i_rsp_out_ready,
    output rx_msg_t o_rsp_out,
    output logic [STAMP_W-1:0] o_rsp_out_stamp,
    output logic    o_rsp_snp_valid,
    input  logic    i_rsp_snp_ready,
    output rx_msg_t o_rsp_snp,
    output logic [STAMP_W-1:0] o_rsp_snp_stamp
);

  // one queue per consumer, the two RSP consumers split by opcode at arrival
  localparam int unsigned NUM_QUEUES = 4;
  localparam int unsigned Q_REQ = 0;
  localparam int unsigned Q_SNP = 1;
  localparam int unsigned Q_RSP_OUT = 2;
  localparam int unsigned Q_RSP_SNP = 3;

  function automatic logic [1:0] queue_class(input int unsigned q);
    return (q == Q_RSP_SNP) ? 2'(CLS_RSP) : 2'(q);
  endfunction

  logic [NUM_SLOTS-1:0][1:0] slot_cls;
  logic [NUM_SLOTS-1:0][1:0] slot_type;
  logic [NUM_SLOTS-1:0][1:0] slot_queue;

  always_comb begin
    for (int k = 0; k < NUM_SLOTS; k++) begin
      slot_cls[k]   = i_msg[k].opcode[LINK_OP_W-1-:2];
      slot_type[k]  = i_msg[k].shared ? 2'(CRD_SHARED) : slot_cls[k];
      slot_queue[k] = slot_cls[k];
      if (slot_cls[k] == 2'(CLS_RSP)) begin
        case (i_msg[k].opcode)
          LOP_COMP, LOP_COMP_DBID, LOP_ERR_RESP, LOP_CANCEL_ACK: slot_queue[k] = 2'(Q_RSP_OUT);
          default: slot_queue[k] = 2'(Q_RSP_SNP);
        endcase
      end
    end
  end

  // admission against the room of each type
  pool_cnt_t [NUM_TYPES-1:0] free_r;
  logic [NUM_SLOTS-1:0][RANK_W-1:0] alloc_rank;
  logic [RANK_W-1:0] alloc_count;
  logic [NUM_TYPES-1:0][RANK_W-1:0] admitted;

  always_comb begin
    logic [RANK_W-1:0] rank;
    o_parsed = '0;
    admitted = '0;
    alloc_count = '0;
    for (int k = 0; k < NUM_SLOTS; k++) begin
      rank = o_parsed[slot_type[k]];
      o_admit[k] = i_msg_valid[k] && i_open && (free_r[slot_type[k]] > POOL_CNT_W'(rank));
      o_overrun[k] = i_msg_valid[k] && !o_admit[k];
      if (i_msg_valid[k]) o_parsed[slot_type[k]] = rank + 1'b1;
      if (o_admit[k]) admitted[slot_type[k]] = admitted[slot_type[k]] + 1'b1;
      alloc_rank[k] = alloc_count;
      if (o_admit[k]) alloc_count = alloc_count + 1'b1;
    end
  end

  // free list
  logic init;
  logic [NUM_SLOTS-1:0][IDX_W-1:0] window;
  logic [NUM_SLOTS-1:0][IDX_W-1:0] slot_idx;
  logic [NUM_QUEUES-1:0] release_valid;
  logic [NUM_QUEUES-1:0][IDX_W-1:0] release_idx;
  logic [CNT_W-1:0] free_count;

  dcb_link_rx_free_list #(
      .DEPTH (DEPTH),
      .LANES (NUM_SLOTS),
      .PUSHES(NUM_QUEUES)
  ) u_free_list (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_init      (init),
      .o_window    (window),
      .i_pop_count (alloc_count),
      .i_push_valid(release_valid),
      .i_push_idx  (release_idx),
      .o_count     (free_count)
  );

  always_comb begin
    for (int k = 0; k < NUM_SLOTS; k++) slot_idx[k] = window[alloc_rank[k][RANK_W-2:0]];
  end

  // entry storage, written per entry from the one slot that took it
  logic [DEPTH-1:0] write_en;
  msg_hdr_t [DEPTH-1:0] write_hdr;
  rx_msg_t [DEPTH-1:0] pool_r;
  logic [DEPTH-1:0][STAMP_W-1:0] stamp_r;
  logic [DEPTH-1:0][IDX_W-1:0] next_r;

  dcb_link_rx_entry_write #(
      .DEPTH(DEPTH),
      .PORTS(NUM_SLOTS),
      .WIDTH($bits(msg_hdr_t))
  ) u_entry_write (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(o_admit),
      .i_idx  (slot_idx),
      .i_data (i_msg),
      .o_en   (write_en),
      .o_data (write_hdr)
  );

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < DEPTH; e++) begin
      if (write_en[e]) begin
        pool_r[e]  <= '{hdr: write_hdr[e], flit_num: i_flit_num};
        stamp_r[e] <= i_stamp;
      end
    end
  end

  // The lists see the link state a cycle late, which keeps the flush off the
  // entry writes. A message that leaves a list in that cycle is not pushed into
  // its output queue and stays out of the free list until the pool is reset.
  logic link_up_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) link_up_r <= 1'b0;
    else link_up_r <= i_link_up;
  end

  // Each consumer has an output queue two messages deep. A list pops whenever
  // that queue holds at most one message, so no pop waits on the consumer's
  // ready and a consumer that takes one message per cycle is never starved.
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  rx_msg_t [NUM_QUEUES-1:0][OUT_DEPTH-1:0] out_r;
  logic [NUM_QUEUES-1:0][OUT_DEPTH-1:0][IDX_W-1:0] out_idx_r;
  logic [1:0][OUT_DEPTH-1:0][STAMP_W-1:0] out_stamp_r;
  logic [NUM_QUEUES-1:0][OUT_CNT_W-1:0] out_count_r;
  logic [NUM_QUEUES-1:0] out_rd_r;
  logic [NUM_QUEUES-1:0] out_wr_r;
  logic [NUM_QUEUES-1:0] out_valid;
  rx_msg_t [NUM_QUEUES-1:0] out_head;
  logic [NUM_QUEUES-1:0][IDX_W-1:0] out_head_idx;
  logic [NUM_QUEUES-1:0] out_push;
  logic [NUM_QUEUES-1:0][IDX_W-1:0] head_r;
  logic [NUM_QUEUES-1:0][IDX_W-1:0] head_nxt;
  logic [NUM_QUEUES-1:0][DEPTH-1:0] head_sel_r;
  logic [NUM_QUEUES-1:0][IDX_W-1:0] tail_r;
  logic [NUM_QUEUES-1:0][CNT_W-1:0] count_r;
  logic [NUM_QUEUES-1:0] accept;
  logic [NUM_QUEUES-1:0] out_room;
  logic [NUM_QUEUES-1:0] list_pop;
  logic [NUM_QUEUES-1:0] bypass;
  logic [NUM_QUEUES-1:0][RANK_W-2:0] first_slot;
  logic [NUM_SLOTS-1:0] append;
  logic [NUM_SLOTS-1:0] link_valid;
  logic [NUM_SLOTS-1:0][IDX_W-1:0] link_addr;
  logic [NUM_QUEUES-1:0] any_append;
  logic [NUM_QUEUES-1:0][IDX_W-1:0] first_append;
  logic [NUM_QUEUES-1:0][IDX_W-1:0] last_append;
  logic [NUM_QUEUES-1:0][RANK_W-1:0] append_count;

  always_comb begin
    logic [NUM_QUEUES-1:0] any_new;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      out_room[q] = out_count_r[q] < OUT_CNT_W'(OUT_DEPTH);
      list_pop[q] = link_up_r && out_room[q] && (count_r[q] != '0);
      any_new[q] = 1'b0;
      first_slot[q] = '0;
      for (int k = NUM_SLOTS - 1; k >= 0; k--) begin
        if (o_admit[k] && (slot_queue[k] == 2'(q))) begin
          any_new[q] = 1'b1;
          first_slot[q] = (RANK_W - 1)'(k);
        end
      end
      bypass[q] = link_up_r && out_room[q] && (count_r[q] == '0) && any_new[q];
      out_push[q] = (list_pop[q] || bypass[q]) && i_link_up;
    end

    // chain appended slots behind the queue tail
    any_append   = '0;
    first_append = '0;
    last_append  = tail_r;
    append_count = '0;
    for (int k = 0; k < NUM_SLOTS; k++) begin
      append[k] = o_admit[k]
          && !(bypass[slot_queue[k]] && (first_slot[slot_queue[k]] == (RANK_W - 1)'(k)));
      link_valid[k] = append[k] && (any_append[slot_queue[k]] || (count_r[slot_queue[k]] != '0));
      link_addr[k] = last_append[slot_queue[k]];
      if (append[k]) begin
        if (!any_append[slot_queue[k]]) first_append[slot_queue[k]] = slot_idx[k];
        any_append[slot_queue[k]]   = 1'b1;
        last_append[slot_queue[k]]  = slot_idx[k];
        append_count[slot_queue[k]] = append_count[slot_queue[k]] + 1'b1;
      end
    end
  end

  // links name distinct entries, the queue tails and the entries taken this cycle
  logic [DEPTH-1:0] link_en;
  logic [DEPTH-1:0][IDX_W-1:0] link_next;

  dcb_link_rx_entry_write #(
      .DEPTH(DEPTH),
      .PORTS(NUM_SLOTS),
      .WIDTH(IDX_W)
  ) u_link_write (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(link_valid),
      .i_idx  (link_addr),
      .i_data (slot_idx),
      .o_en   (link_en),
      .o_data (link_next)
  );

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < DEPTH; e++) begin
      if (link_en[e]) next_r[e] <= link_next[e];
    end
  end

  // Queue heads are read through a one-hot copy of the head index, registered
  // with it, so that each read is an and-or tree rather than a binary mux.
  rx_msg_t [NUM_QUEUES-1:0] head_msg;
  logic [NUM_QUEUES-1:0][IDX_W-1:0] head_next;
  logic [1:0][STAMP_W-1:0] head_stamp;
  logic [DEPTH-1:0][$bits(rx_msg_t)+IDX_W-1:0] entry;

  always_comb begin
    for (int e = 0; e < DEPTH; e++) entry[e] = {pool_r[e], next_r[e]};
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_head
    dcb_link_rx_head_read #(
        .DEPTH(DEPTH),
        .WIDTH($bits(rx_msg_t) + IDX_W)
    ) u_read (
        .i_sel (head_sel_r[q]),
        .i_data(entry),
        .o_data({head_msg[q], head_next[q]})
    );
  end

  for (genvar r = 0; r < 2; r++) begin : g_stamp
    dcb_link_rx_head_read #(
        .DEPTH(DEPTH),
        .WIDTH(STAMP_W)
    ) u_read (
        .i_sel (head_sel_r[Q_RSP_OUT+r]),
        .i_data(stamp_r),
        .o_data(head_stamp[r])
    );
  end

  assign init = !link_up_r && (out_count_r == '0);

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      head_nxt[q] = head_r[q];
      if (list_pop[q] && (count_r[q] != CNT_W'(1))) head_nxt[q] = head_next[q];
      else if (any_append[q] && (list_pop[q] || (count_r[q] == '0))) head_nxt[q] = first_append[q];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
      for (int q = 0; q < NUM_QUEUES; q++) head_sel_r[q] <= DEPTH'(1);
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        head_r[q] <= head_nxt[q];
        for (int e = 0; e < DEPTH; e++) head_sel_r[q][e] <= head_nxt[q] == IDX_W'(e);

        tail_r[q]  <= last_append[q];
        count_r[q] <= count_r[q] - CNT_W'(list_pop[q]) + CNT_W'(append_count[q]);
        if (init) count_r[q] <= '0;
      end
    end
  end

  // output queues: while the link is down a consumer keeps only the message it is offered
  logic [NUM_QUEUES-1:0] out_keep;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      out_valid[q] = out_count_r[q] != '0;
      out_head[q] = out_r[q][out_rd_r[q]];
      out_head_idx[q] = out_idx_r[q][out_rd_r[q]];
      out_keep[q] = out_valid[q] && !accept[q];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_count_r <= '0;
      out_rd_r    <= '0;
      out_wr_r    <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        out_rd_r[q] <= out_rd_r[q] ^ accept[q];
        if (!i_link_up) begin
          out_count_r[q] <= OUT_CNT_W'(out_keep[q]);
          out_wr_r[q]    <= out_rd_r[q] ^ accept[q] ^ out_keep[q];
        end else begin
          out_count_r[q] <= out_count_r[q] + OUT_CNT_W'(out_push[q]) - OUT_CNT_W'(accept[q]);
          out_wr_r[q]    <= out_wr_r[q] ^ out_push[q];
        end
      end
    end
  end

  // The slot behind the head is written whenever a list pops, so the flush
  // reaches only the counts.
  always_ff @(posedge i_clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (list_pop[q]) begin
        out_r[q][out_wr_r[q]]     <= head_msg[q];
        out_idx_r[q][out_wr_r[q]] <= head_r[q];
      end else if (bypass[q]) begin
        out_r[q][out_wr_r[q]]     <= '{hdr: i_msg[first_slot[q]], flit_num: i_flit_num};
        out_idx_r[q][out_wr_r[q]] <= slot_idx[first_slot[q]];
      end
    end
    for (int r = 0; r < 2; r++) begin
      if (list_pop[Q_RSP_OUT+r]) out_stamp_r[r][out_wr_r[Q_RSP_OUT+r]] <= head_stamp[r];
      else if (bypass[Q_RSP_OUT+r]) out_stamp_r[r][out_wr_r[Q_RSP_OUT+r]] <= i_stamp;
    end
  end

  // consumers
  assign o_req_valid = out_valid[Q_REQ];
  assign o_req = out_head[Q_REQ];
  assign o_snp_valid = out_valid[Q_SNP];
  assign o_snp = out_head[Q_SNP];
  assign o_rsp_out_valid = out_valid[Q_RSP_OUT];
  assign o_rsp_out = out_head[Q_RSP_OUT];
  assign o_rsp_out_stamp = out_stamp_r[0][out_rd_r[Q_RSP_OUT]];
  assign o_rsp_snp_valid = out_valid[Q_RSP_SNP];
  assign o_rsp_snp = out_head[Q_RSP_SNP];
  assign o_rsp_snp_stamp = out_stamp_r[1][out_rd_r[Q_RSP_SNP]];

  assign accept[Q_REQ] = o_req_valid && i_req_ready;
  assign accept[Q_SNP] = o_snp_valid && i_snp_ready;
  assign accept[Q_RSP_OUT] = o_rsp_out_valid && i_rsp_out_ready;
  assign accept[Q_RSP_SNP] = o_rsp_snp_valid && i_rsp_snp_ready;

  // release at acceptance
  always_comb begin
    o_release = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      release_valid[q] = accept[q];
      release_idx[q]   = out_head_idx[q];
      if (accept[q]) begin
        if (out_head[q].hdr.shared) o_release[CRD_SHARED] = o_release[CRD_SHARED] + 1'b1;
        else o_release[queue_class(q)] = o_release[queue_class(q)] + 1'b1;
      end
    end
  end

  // room per credit type
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || init) begin
      free_r <= i_cap;
    end else begin
      for (int t = 0; t < NUM_TYPES; t++) begin
        free_r[t] <= free_r[t] + POOL_CNT_W'(o_release[t]) - POOL_CNT_W'(admitted[t]);
      end
    end
  end

  assign o_free  = free_r;
  assign o_empty = (out_count_r == '0) && (count_r == '0);

  // assertions
  logic [NUM_TYPES-1:0] free_in_range;

  always_comb begin
    for (int t = 0; t < NUM_TYPES; t++) free_in_range[t] = (free_r[t] <= i_cap[t]);
  end

  property p_req_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_req_valid && !i_req_ready |=> o_req_valid && $stable(
        o_req
    );
  endproperty

  property p_snp_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_snp_valid && !i_snp_ready |=> o_snp_valid && $stable(
        o_snp
    );
  endproperty

  property p_rsp_out_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
        o_rsp_out_valid && !i_rsp_out_ready |=> o_rsp_out_valid && $stable(
        o_rsp_out
    );
  endproperty

  property p_rsp_snp_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
        o_rsp_snp_valid && !i_rsp_snp_ready |=> o_rsp_snp_valid && $stable(
        o_rsp_snp
    );
  endproperty

  property p_alloc_fits;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(alloc_count) <= 32'(free_count);
  endproperty

  property p_free_in_range;
    @(posedge i_clk) disable iff (!i_rst_n || !i_link_up) free_in_range == '1;
  endproperty

  property p_ready_low_in_reset;
    @(posedge i_clk) !i_rst_n |=> !i_rst_n || (out_valid == '0);
  endproperty

  logic [NUM_QUEUES-1:0] head_sel_match;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++)
    head_sel_match[q] = head_sel_r[q] == (DEPTH'(1) << head_r[q]);
  end

  property p_head_sel;
    @(posedge i_clk) disable iff (!i_rst_n) head_sel_match == '1;
  endproperty

  a_req_stable :
  assert property (p_req_stable);
  a_snp_stable :
  assert property (p_snp_stable);
  a_rsp_out_stable :
  assert property (p_rsp_out_stable);
  a_rsp_snp_stable :
  assert property (p_rsp_snp_stable);
  a_alloc_fits :
  assert property (p_alloc_fits);
  a_free_in_range :
  assert property (p_free_in_range);
  a_ready_low_in_reset :
  assert property (p_ready_low_in_reset);
  a_head_sel :
  assert property (p_head_sel);

endmodule
