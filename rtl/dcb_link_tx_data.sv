module dcb_link_tx_data
  import dcb_pkg::*;
#(
    parameter  int unsigned DEPTH = TX_DATA_DEPTH,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned SEQ_W = PTR_W + 2,
    localparam int unsigned RUN_W = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // sources
    input  logic    i_dat_out_valid,
    output logic    o_dat_out_ready,
    input  tx_dat_t i_dat_out,
    input  logic    i_dat_in_valid,
    output logic    o_dat_in_ready,
    input  tx_dat_t i_dat_in,

    // grouping
    input logic [RUN_W-1:0] i_group_max,
    output logic [SEQ_W-1:0] o_wr_seq,
    output logic [SEQ_W-1:0] o_ann_seq,
    output logic [NUM_SLOTS-1:0] o_group_valid,
    output slot_t [NUM_SLOTS-1:0] o_group_slot,
    output logic [NUM_SLOTS-1:0][DCOUNT_W-1:0] o_group_end,
    output logic [NUM_SLOTS-1:0][MAX_DATA_PER_HDR-1:0] o_group_fill,
    output logic [NUM_SLOTS-1:0][MAX_DATA_PER_HDR-1:0] o_group_fill_next,

    // announcement and data flits
    input  logic                      i_live,
    input  logic       [DCOUNT_W-1:0] i_announce,
    input  logic                      i_hdr_next,
    output logic                      o_pending_zero,
    output logic                      o_pending_one,
    output logic                      o_rd_valid,
    output logic                      o_rd_live,
    output line_data_t                o_rd_data,
    output tx_sent_t                  o_rd_sent,
    output logic                      o_empty
);

  if ((DEPTH & (DEPTH - 1)) != 0) begin : g_depth_check
    $error("transmit data buffer depth must be a power of two");
  end

  localparam int unsigned WINDOW = MAX_DATA_PER_HDR;
  localparam int unsigned GROUP_W = $clog2(WINDOW + 1);

  typedef struct packed {
    dat_op_e opcode;
    ltag_t tag;
    gen_t gen;
    poison_t poison;
    logic [CHECK_W-1:0] check;
    logic [RUN_W-1:0] run;
    dat_src_e src;
    handle_t handle;
  } line_meta_t;

  line_meta_t meta_r[DEPTH];
  logic [SEQ_W-1:0] wr_seq_r;
  logic [SEQ_W-1:0] ann_seq_r;
  logic [SEQ_W-1:0] rd_seq_r;
  dat_op_e last_op_r;
  logic [RUN_W-1:0] last_run_r;
  logic space;
  logic [1:0] arb_req;
  logic [1:0] arb_grant;
  logic arb_idx;
  logic accept;
  tx_dat_t accepted;
  logic [CHECK_W-1:0] accepted_check;
  logic [RUN_W-1:0] accepted_run;
  logic read;
  logic rd_valid_r;
  logic rd_live_r;
  tx_sent_t rd_sent_r;

  // Each source has a holding register so that its ready is a flop. A line goes
  // straight to the buffer when it wins the write port and waits in its holding
  // register when it loses, which adds no cycle to an uncontended line.
  logic [1:0] hold_valid_r;
  tx_dat_t [1:0] hold_r;
  logic [1:0] src_valid;
  tx_dat_t [1:0] src_data;
  logic [1:0] src_fire;
  logic [1:0] cand_valid;
  tx_dat_t [1:0] cand_data;
  logic [1:0][CHECK_W-1:0] src_check;
  logic [1:0][CHECK_W-1:0] hold_check_r;
  logic [1:0][CHECK_W-1:0] cand_check;

  assign o_dat_out_ready = i_rst_n && !hold_valid_r[0];
  assign o_dat_in_ready = i_rst_n && !hold_valid_r[1];
  assign src_valid = {i_dat_in_valid, i_dat_out_valid};
  assign src_data = {i_dat_in, i_dat_out};
  assign src_fire = src_valid & {o_dat_in_ready, o_dat_out_ready};

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      cand_valid[s] = hold_valid_r[s] || src_fire[s];
      cand_data[s]  = hold_valid_r[s] ? hold_r[s] : src_data[s];
      cand_check[s] = hold_valid_r[s] ? hold_check_r[s] : src_check[s];
    end
  end

  // write port arbitration
  assign space   = (wr_seq_r - rd_seq_r) < SEQ_W'(DEPTH);
  assign arb_req = cand_valid & {2{i_rst_n && space}};

  dcb_rr_arb #(
      .N(2)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (arb_req),
      .i_advance  (accept),
      .o_grant    (arb_grant),
      .o_grant_idx(arb_idx)
  );

  assign accept   = arb_grant != '0;
  assign accepted = cand_data[arb_idx];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (src_fire[s] && !arb_grant[s]) hold_valid_r[s] <= 1'b1;
        else if (arb_grant[s]) hold_valid_r[s] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < 2; s++) begin
      if (src_fire[s] && !arb_grant[s]) begin
        hold_r[s] <= src_data[s];
        hold_check_r[s] <= src_check[s];
      end
    end
  end

  // Each source's line check is formed before the write port choice, so a late
  // valid only steers the mux and never waits on the check tree.
  for (genvar s = 0; s < 2; s++) begin : g_check
    dcb_crc #(
        .DATA_W(DATA_W),
        .CRC_W (CHECK_W),
        .POLY  (CRC7_POLY),
        .INIT  (CRC7_INIT)
    ) u_check (
        .i_data(src_data[s].data),
        .o_crc (src_check[s])
    );
  end

  assign accepted_check = cand_check[arb_idx];

  // a run of one opcode is cut into groups of at most i_group_max lines
  always_comb begin
    accepted_run = '0;
    if ((accepted.hdr.opcode == last_op_r) && ((last_run_r + 1'b1) < i_group_max)) begin
      accepted_run = last_run_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_seq_r   <= '0;
      last_op_r  <= DAT_NONE;
      last_run_r <= '0;
    end else if (accept) begin
      wr_seq_r   <= wr_seq_r + 1'b1;
      last_op_r  <= accepted.hdr.opcode;
      last_run_r <= accepted_run;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      meta_r[wr_seq_r[PTR_W-1:0]] <= '{
          opcode: accepted.hdr.opcode,
          tag: accepted.hdr.tag,
          gen: accepted.hdr.gen,
          poison: accepted.hdr.poison,
          check: accepted_check,
          run: accepted_run,
          src: arb_idx ? SRC_IN : SRC_OUT,
          handle: accepted.handle
      };
    end
  end

  dcb_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(DATA_W)
  ) u_buffer (
      .i_clk    (i_clk),
      .i_wr_en  (accept),
      .i_wr_addr(wr_seq_r[PTR_W-1:0]),
      .i_wr_data(accepted.data),
      .i_rd_en  (read),
      .i_rd_addr(rd_seq_r[PTR_W-1:0]),
      .o_rd_data(o_rd_data)
  );

  // group window over the oldest unannounced lines
  line_meta_t window[WINDOW];
  logic [WINDOW-1:0] window_valid;
  logic [WINDOW-1:0] window_start;
  logic [WINDOW-1:0][GROUP_W-1:0] window_group;
  logic [WINDOW-1:0][RUN_W-1:0] window_pos;
  logic [SEQ_W-1:0] unannounced;
  line_meta_t [NUM_SLOTS-1:0][COMPACT_PER_SLOT-1:0] pick;
  logic [NUM_SLOTS-1:0][COMPACT_PER_SLOT-1:0] pick_valid;
  logic [NUM_SLOTS-1:0][DCOUNT_W-1:0] group_end;
  logic [NUM_SLOTS-1:0][WINDOW-1:0] group_fill;
  compact_slot_t [NUM_SLOTS-1:0] group_slot;
  logic [NUM_SLOTS-1:0] group_valid;

  assign unannounced = wr_seq_r - ann_seq_r;

  always_comb begin
    for (int i = 0; i < WINDOW; i++) begin
      window[i] = meta_r[ann_seq_r[PTR_W-1:0]+PTR_W'(i)];
      window_valid[i] = unannounced > SEQ_W'(i);
      window_start[i] = (i == 0) || (window[i].run == '0);
    end
  end

  // group index and position in the group of each window line
  always_comb begin
    for (int i = 0; i < WINDOW; i++) begin
      window_group[i] = GROUP_W'($countones(window_start & WINDOW'((1 << (i + 1)) - 1))) - 1'b1;
      window_pos[i]   = window[i].run - ((window_group[i] == '0) ? window[0].run : '0);
    end
  end

  // group g begins between lines g and 5g, so only those lines are candidates
  always_comb begin
    for (int g = 0; g < NUM_SLOTS; g++) begin
      for (int j = 0; j < COMPACT_PER_SLOT; j++) begin
        pick[g][j] = '0;
        pick_valid[g][j] = 1'b0;
        for (int i = g + j; i <= COMPACT_PER_SLOT * g + j; i++) begin
          if ((i < WINDOW) && window_valid[i] && (window_group[i] == GROUP_W'(g))
              && (window_pos[i] == RUN_W'(j))) begin
            pick[g][j] = pick[g][j] | window[i];
            pick_valid[g][j] = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int g = 0; g < NUM_SLOTS; g++) begin
      // lines in groups 0 to g form a prefix of the window
      group_end[g] = '0;
      for (int i = 0; i < WINDOW; i++) begin
        if (window_valid[i] && (window_group[i] <= GROUP_W'(g))
            && ((i == WINDOW - 1) || !window_valid[i+1] || (window_group[i+1] > GROUP_W'(g)))) begin
          group_end[g] = group_end[g] | DCOUNT_W'(i + 1);
        end
      end
      // the same prefix as a thermometer code, bit i set when line i is in groups 0 to g
      for (int i = 0; i < WINDOW; i++) begin
        group_fill[g][i] = window_valid[i] && (window_group[i] <= GROUP_W'(g));
      end
      group_valid[g] = pick_valid[g][0];
      group_slot[g] = '0;
      group_slot[g].opcode = pick[g][0].opcode;
      group_slot[g].count = (g == 0) ? 3'(group_end[g]) : 3'(group_end[g] - group_end[g-1]);
      for (int j = 0; j < COMPACT_PER_SLOT; j++) begin
        if (pick_valid[g][j]) begin
          group_slot[g].line[j] = '{
              tag: pick[g][j].tag,
              gen: pick[g][j].gen,
              poison: pick[g][j].poison,
              check: pick[g][j].check
          };
        end
      end
    end
  end

  // the window is one cycle behind, which is safe because a header that announces
  // data is never followed at once by another that announces data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_group_valid <= '0;
    end else begin
      o_group_valid <= group_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    o_group_end  <= group_end;
    o_group_fill <= group_fill;
    for (int g = 0; g < NUM_SLOTS; g++) o_group_slot[g] <= slot_t'(group_slot[g]);
  end

  assign o_group_fill_next = group_fill;
  assign o_wr_seq = wr_seq_r;
  assign o_ann_seq = ann_seq_r;

  // Data flits in announcement order. The lines still to send are counted
  // ahead into two flags, because the packer starts from them. An announcement
  // always leaves at least one line to send, since a line is read only while
  // one is announced.
  logic pending_zero_r;
  logic pending_one_r;
  logic [SEQ_W-1:0] rd_seq_nxt;

  assign o_pending_zero = pending_zero_r;
  assign o_pending_one = pending_one_r;
  assign read = !pending_zero_r && !i_hdr_next;
  assign rd_seq_nxt = rd_seq_r + SEQ_W'(read);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ann_seq_r      <= '0;
      rd_seq_r       <= '0;
      rd_valid_r     <= 1'b0;
      rd_live_r      <= 1'b0;
      pending_zero_r <= 1'b1;
      pending_one_r  <= 1'b0;
    end else begin
      ann_seq_r      <= ann_seq_r + SEQ_W'(i_announce);
      rd_seq_r       <= rd_seq_nxt;
      rd_valid_r     <= read;
      rd_live_r      <= read && i_live;
      pending_zero_r <= (i_announce == '0) && (ann_seq_r == rd_seq_nxt);
      pending_one_r  <= (i_announce == '0) ? (ann_seq_r == rd_seq_nxt + 1'b1)
          : ((i_announce == DCOUNT_W'(1)) && (ann_seq_r == rd_seq_nxt));
    end
  end

  always_ff @(posedge i_clk) begin
    if (read) begin
      rd_sent_r <= '{
          src: meta_r[rd_seq_r[PTR_W-1:0]].src,
          handle: meta_r[rd_seq_r[PTR_W-1:0]].handle
      };
    end
  end

  assign o_rd_valid = rd_valid_r;
  assign o_rd_live  = rd_live_r;
  assign o_rd_sent  = rd_sent_r;
  assign o_empty    = (wr_seq_r == rd_seq_r) && !rd_valid_r && (hold_valid_r == '0);

  // assertions
  logic [NUM_SLOTS-1:0] fill_match;

  always_comb begin
    for (int g = 0; g < NUM_SLOTS; g++) begin
      fill_match[g] = 1'b1;
      for (int i = 0; i < WINDOW; i++) begin
        if (group_fill[g][i] != (group_end[g] > DCOUNT_W'(i))) fill_match[g] = 1'b0;
      end
    end
  end

  property p_pending;
    @(posedge i_clk) disable iff (!i_rst_n)
        (pending_zero_r == (ann_seq_r == rd_seq_r)) && (pending_one_r == (ann_seq_r == rd_seq_r + 1'b1));
  endproperty

  property p_group_fill;
    @(posedge i_clk) disable iff (!i_rst_n) fill_match == '1;
  endproperty

  property p_out_stable;
    @(posedge i_clk) disable iff (!i_rst_n) i_dat_out_valid && !o_dat_out_ready |=> i_dat_out_valid
        && $stable(
        i_dat_out
    );
  endproperty

  property p_in_stable;
    @(posedge i_clk) disable iff (!i_rst_n) i_dat_in_valid && !o_dat_in_ready |=> i_dat_in_valid
        && $stable(
        i_dat_in
    );
  endproperty

  property p_hold_granted_alone;
    @(posedge i_clk) disable iff (!i_rst_n) (hold_valid_r & src_fire) == '0;
  endproperty

  property p_buffer_bound;
    @(posedge i_clk) disable iff (!i_rst_n) (wr_seq_r - rd_seq_r) <= SEQ_W'(DEPTH);
  endproperty

  property p_announce_bound;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(i_announce) <= 32'(unannounced);
  endproperty

  property p_pointer_order;
    @(posedge i_clk) disable iff (!i_rst_n) (ann_seq_r - rd_seq_r) <= (wr_seq_r - rd_seq_r);
  endproperty

  property p_window_fresh;
    @(posedge i_clk) disable iff (!i_rst_n) (i_announce != '0) |=> (i_announce == '0);
  endproperty

  property p_check;
    @(posedge i_clk) disable iff (!i_rst_n) accept |-> accepted_check == crc7_line(
        accepted.data
    );
  endproperty

  property p_group_size;
    @(posedge i_clk) disable iff (!i_rst_n) (i_group_max >= RUN_W'(1)) && (i_group_max <= RUN_W'(
        COMPACT_PER_SLOT));
  endproperty

  m_out_stable :
  assume property (p_out_stable);
  m_in_stable :
  assume property (p_in_stable);
  a_hold_granted_alone :
  assert property (p_hold_granted_alone);
  a_group_fill :
  assert property (p_group_fill);
  a_pending :
  assert property (p_pending);
  a_buffer_bound :
  assert property (p_buffer_bound);
  a_announce_bound :
  assert property (p_announce_bound);
  a_pointer_order :
  assert property (p_pointer_order);
  a_window_fresh :
  assert property (p_window_fresh);
  a_check :
  assert property (p_check);
  a_group_size :
  assert property (p_group_size);

endmodule
