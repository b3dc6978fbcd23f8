module dcb_link_rx_hdr_pool
  import dcb_pkg::*;
#(
    parameter  int unsigned DEPTH     = HDR_POOL_DEPTH,
    parameter  int unsigned STAMP_W   = 10,
    localparam int unsigned IDX_W     = $clog2(DEPTH),
    localparam int unsigned CNT_W     = $clog2(DEPTH + 1),
    localparam int unsigned NUM_TYPES = NUM_HDR_CLASSES + 1,
    localparam int unsigned RANK_W    = $clog2(NUM_SLOTS + 1),
    localparam int unsigned REL_W     = 2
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
    output logic [STAMP_W-1:0] o_rsp_stamp,
    output logic    o_rsp_snp_valid,
    input  logic    i_rsp_snp_ready,
    output rx_msg_t o_rsp_snp
);

  localparam int unsigned NUM_CLS = NUM_HDR_CLASSES;

  // class and credit type of each slot
  logic [NUM_SLOTS-1:0][1:0] slot_cls;
  logic [NUM_SLOTS-1:0][1:0] slot_type;

  always_comb begin
    for (int k = 0; k < NUM_SLOTS; k++) begin
      slot_cls[k]  = i_msg[k].opcode[LINK_OP_W-1-:2];
      slot_type[k] = i_msg[k].shared ? 2'(CRD_SHARED) : slot_cls[k];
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
  logic [NUM_CLS-1:0] release_valid;
  logic [NUM_CLS-1:0][IDX_W-1:0] release_idx;
  logic [CNT_W-1:0] free_count;

  dcb_link_rx_free_list #(
      .DEPTH (DEPTH),
      .LANES (NUM_SLOTS),
      .PUSHES(NUM_CLS)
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

  // entry storage
  rx_msg_t pool_r[DEPTH];
  logic [STAMP_W-1:0] stamp_r[DEPTH];
  logic [IDX_W-1:0] next_r[DEPTH];

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NUM_SLOTS; k++) begin
      if (o_admit[k]) begin
        pool_r[slot_idx[k]]  <= '{hdr: i_msg[k], flit_num: i_flit_num};
        stamp_r[slot_idx[k]] <= i_stamp;
      end
    end
  end

  // class queues: the head message sits in the output register, the rest are linked
  logic [NUM_CLS-1:0] out_valid_r;
  rx_msg_t [NUM_CLS-1:0] out_r;
  logic [STAMP_W-1:0] rsp_stamp_r;
  logic [NUM_CLS-1:0][IDX_W-1:0] out_idx_r;
  logic [NUM_CLS-1:0][IDX_W-1:0] head_r;
  logic [NUM_CLS-1:0][IDX_W-1:0] tail_r;
  logic [NUM_CLS-1:0][CNT_W-1:0] count_r;
  logic [NUM_CLS-1:0] accept;
  logic [NUM_CLS-1:0] out_free;
  logic [NUM_CLS-1:0] list_pop;
  logic [NUM_CLS-1:0] bypass;
  logic [NUM_CLS-1:0][RANK_W-2:0] first_slot;
  logic [NUM_SLOTS-1:0] append;
  logic [NUM_SLOTS-1:0] link_valid;
  logic [NUM_SLOTS-1:0][IDX_W-1:0] link_addr;
  logic [NUM_CLS-1:0] any_append;
  logic [NUM_CLS-1:0][IDX_W-1:0] first_append;
  logic [NUM_CLS-1:0][IDX_W-1:0] last_append;
  logic [NUM_CLS-1:0][RANK_W-1:0] append_count;

  always_comb begin
    logic [NUM_CLS-1:0] any_new;
    for (int c = 0; c < NUM_CLS; c++) begin
      out_free[c] = !out_valid_r[c] || accept[c];
      list_pop[c] = i_link_up && out_free[c] && (count_r[c] != '0);
      any_new[c] = 1'b0;
      first_slot[c] = '0;
      for (int k = NUM_SLOTS - 1; k >= 0; k--) begin
        if (o_admit[k] && (slot_cls[k] == 2'(c))) begin
          any_new[c] = 1'b1;
          first_slot[c] = (RANK_W - 1)'(k);
        end
      end
      bypass[c] = i_link_up && out_free[c] && (count_r[c] == '0) && any_new[c];
    end

    // chain appended slots behind the class tail
    any_append   = '0;
    first_append = '0;
    last_append  = tail_r;
    append_count = '0;
    for (int k = 0; k < NUM_SLOTS; k++) begin
      append[k] = o_admit[k] && !(bypass[slot_cls[k]] && (first_slot[slot_cls[k]] == (RANK_W - 1)'(k)));
      link_valid[k] = append[k] && (any_append[slot_cls[k]] || (count_r[slot_cls[k]] != '0));
      link_addr[k] = last_append[slot_cls[k]];
      if (append[k]) begin
        if (!any_append[slot_cls[k]]) first_append[slot_cls[k]] = slot_idx[k];
        any_append[slot_cls[k]]   = 1'b1;
        last_append[slot_cls[k]]  = slot_idx[k];
        append_count[slot_cls[k]] = append_count[slot_cls[k]] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NUM_SLOTS; k++) begin
      if (link_valid[k]) next_r[link_addr[k]] <= slot_idx[k];
    end
  end

  assign init = !i_link_up && (out_valid_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= '0;
      head_r      <= '0;
      tail_r      <= '0;
      count_r     <= '0;
    end else begin
      for (int c = 0; c < NUM_CLS; c++) begin
        if (list_pop[c] || bypass[c]) out_valid_r[c] <= 1'b1;
        else if (accept[c]) out_valid_r[c] <= 1'b0;

        if (list_pop[c] && (count_r[c] != CNT_W'(1))) head_r[c] <= next_r[head_r[c]];
        else if (any_append[c] && (list_pop[c] || (count_r[c] == '0))) head_r[c] <= first_append[c];

        tail_r[c]  <= last_append[c];
        count_r[c] <= count_r[c] - CNT_W'(list_pop[c]) + CNT_W'(append_count[c]);
        if (init) count_r[c] <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CLS; c++) begin
      if (list_pop[c]) begin
        out_r[c]     <= pool_r[head_r[c]];
        out_idx_r[c] <= head_r[c];
      end else if (bypass[c]) begin
        out_r[c]     <= '{hdr: i_msg[first_slot[c]], flit_num: i_flit_num};
        out_idx_r[c] <= slot_idx[first_slot[c]];
      end
    end
    if (list_pop[CLS_RSP]) rsp_stamp_r <= stamp_r[head_r[CLS_RSP]];
    else if (bypass[CLS_RSP]) rsp_stamp_r <= i_stamp;
  end

  // consumers, responses split by opcode in arrival order
  logic rsp_to_out;

  always_comb begin
    case (out_r[CLS_RSP].hdr.opcode)
      LOP_COMP, LOP_COMP_DBID, LOP_ERR_RESP, LOP_CANCEL_ACK: rsp_to_out = 1'b1;
      default: rsp_to_out = 1'b0;
    endcase
  end

  assign o_req_valid = out_valid_r[CLS_REQ];
  assign o_req = out_r[CLS_REQ];
  assign o_snp_valid = out_valid_r[CLS_SNP];
  assign o_snp = out_r[CLS_SNP];
  assign o_rsp_out_valid = out_valid_r[CLS_RSP] && rsp_to_out;
  assign o_rsp_out = out_r[CLS_RSP];
  assign o_rsp_stamp = rsp_stamp_r;
  assign o_rsp_snp_valid = out_valid_r[CLS_RSP] && !rsp_to_out;
  assign o_rsp_snp = out_r[CLS_RSP];

  assign accept[CLS_REQ] = o_req_valid && i_req_ready;
  assign accept[CLS_SNP] = o_snp_valid && i_snp_ready;
  assign accept[CLS_RSP] = (o_rsp_out_valid && i_rsp_out_ready)
      || (o_rsp_snp_valid && i_rsp_snp_ready);

  // release at acceptance
  always_comb begin
    o_release = '0;
    for (int c = 0; c < NUM_CLS; c++) begin
      release_valid[c] = accept[c];
      release_idx[c]   = out_idx_r[c];
      if (accept[c]) begin
        if (out_r[c].hdr.shared) o_release[CRD_SHARED] = o_release[CRD_SHARED] + 1'b1;
        else o_release[c] = o_release[c] + 1'b1;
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
  assign o_empty = (out_valid_r == '0) && (count_r == '0);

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
    @(posedge i_clk) !i_rst_n |=> !i_rst_n || (out_valid_r == '0);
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

endmodule
