module dcb_link_rx_hdr_pool_props
  import dcb_pkg::*;
#(
    localparam int unsigned DEPTH     = 8,
    localparam int unsigned IDX_W     = $clog2(DEPTH),
    localparam int unsigned CNT_W     = $clog2(DEPTH + 1),
    localparam int unsigned NUM_TYPES = NUM_HDR_CLASSES + 1,
    localparam int unsigned MSG_W     = $bits(msg_hdr_t),
    localparam int unsigned SUM_W     = POOL_CNT_W + 3,
    localparam int unsigned NUM_QUEUES = NUM_HDR_CLASSES + 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_up,

    input logic [NUM_TYPES*POOL_CNT_W-1:0] i_cap,
    input logic [NUM_SLOTS-1:0]            i_msg_valid,
    input logic [NUM_SLOTS*MSG_W-1:0]      i_msg,
    input logic [FLIT_NUM_W-1:0]           i_flit_num,

    input logic i_req_ready,
    input logic i_snp_ready,
    input logic i_rsp_out_ready,
    input logic i_rsp_snp_ready,

    // formal only: the entry followed by the checker
    input logic [IDX_W-1:0] i_watch
);

  logic      [NUM_SLOTS-1:0]                  admit;
  logic      [NUM_SLOTS-1:0][IDX_W-1:0]       slot_idx;
  logic      [NUM_QUEUES-1:0]                 accept;
  logic      [NUM_QUEUES-1:0][IDX_W-1:0]      out_idx;
  logic      [NUM_QUEUES-1:0]                 out_shared;
  pool_cnt_t [NUM_TYPES-1:0]                  room;
  logic      [CNT_W-1:0]                      free_count;
  logic                                       init;

  dcb_link_rx_hdr_pool_harness u_harness (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_link_up      (i_link_up),
      .i_cap          (i_cap),
      .i_msg_valid    (i_msg_valid),
      .i_msg          (i_msg),
      .i_flit_num     (i_flit_num),
      .i_req_ready    (i_req_ready),
      .i_snp_ready    (i_snp_ready),
      .i_rsp_out_ready(i_rsp_out_ready),
      .i_rsp_snp_ready(i_rsp_snp_ready),
      .o_admit        (admit),
      .o_slot_idx     (slot_idx),
      .o_accept       (accept),
      .o_out_idx      (out_idx),
      .o_out_shared   (out_shared),
      .o_room         (room),
      .o_free_count   (free_count),
      .o_init         (init)
  );

  pool_cnt_t [NUM_TYPES-1:0] cap;
  msg_hdr_t  [NUM_SLOTS-1:0] msg;

  assign cap = i_cap;
  assign msg = i_msg;

  // checking starts with the first reset
  logic checking_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) checking_r <= 1'b1;
  end

  // configuration: every floor at least one, the types together within the pool
  logic [SUM_W-1:0] cap_sum;
  logic cfg_ok;
  logic class_ok;

  always_comb begin
    cap_sum = '0;
    for (int t = 0; t < NUM_TYPES; t++) cap_sum = cap_sum + SUM_W'(cap[t]);
    cfg_ok = (32'(cap_sum) <= DEPTH);
    for (int c = 0; c < NUM_HDR_CLASSES; c++) cfg_ok = cfg_ok && (cap[c] != '0);
    class_ok = 1'b1;
    for (int k = 0; k < NUM_SLOTS; k++) begin
      if (i_msg_valid[k] && (msg[k].opcode[LINK_OP_W-1-:2] == 2'(CLS_DAT))) class_ok = 1'b0;
    end
  end

  // occupancy per credit type, counted from admissions and releases
  logic [NUM_TYPES-1:0][CNT_W-1:0] occ_r;
  logic [NUM_TYPES-1:0][2:0] admitted;
  logic [NUM_TYPES-1:0][2:0] released;
  logic [NUM_QUEUES-1:0][1:0] accept_type;
  logic [NUM_SLOTS-1:0][1:0] admit_type;
  pool_cnt_t [NUM_TYPES-1:0] cap_r;

  always_comb begin
    admitted = '0;
    released = '0;
    for (int k = 0; k < NUM_SLOTS; k++) begin
      admit_type[k] = msg[k].shared ? 2'(CRD_SHARED) : msg[k].opcode[LINK_OP_W-1-:2];
      if (admit[k]) admitted[admit_type[k]] = admitted[admit_type[k]] + 1'b1;
    end
    // the last queue is the second RSP consumer
    for (int q = 0; q < NUM_QUEUES; q++) begin
      accept_type[q] = out_shared[q] ? 2'(CRD_SHARED) : ((q == NUM_HDR_CLASSES) ? 2'(CLS_RSP) : 2'(q));
      if (accept[q]) released[accept_type[q]] = released[accept_type[q]] + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || init) begin
      occ_r <= '0;
      cap_r <= cap;
    end else begin
      for (int t = 0; t < NUM_TYPES; t++) begin
        occ_r[t] <= occ_r[t] + CNT_W'(admitted[t]) - CNT_W'(released[t]);
      end
    end
  end

  logic [CNT_W+1:0] occ_sum;
  logic [SUM_W-1:0] room_sum;
  logic [NUM_TYPES-1:0] type_within_cap;
  logic [NUM_TYPES-1:0] type_balanced;

  always_comb begin
    occ_sum = '0;
    room_sum = '0;
    for (int t = 0; t < NUM_TYPES; t++) begin
      occ_sum = occ_sum + (CNT_W + 2)'(occ_r[t]);
      room_sum = room_sum + SUM_W'(room[t]);
      type_within_cap[t] = (POOL_CNT_W'(occ_r[t]) <= cap_r[t]);
      type_balanced[t] = (POOL_CNT_W'(occ_r[t]) + room[t] == cap_r[t]);
    end
  end

  // one entry followed from allocation to release: an entry is never taken while it holds a
  // message and never released while it is free, with the credit type it was taken with
  function automatic logic entry_ok(input logic [IDX_W-1:0] entry, input logic live,
                                    input logic [1:0] entry_type);
    logic ok;
    int takes;
    ok = 1'b1;
    takes = 0;
    for (int k = 0; k < NUM_SLOTS; k++) begin
      if (admit[k] && (slot_idx[k] == entry)) takes++;
    end
    if ((takes > 1) || ((takes == 1) && live)) ok = 1'b0;
    for (int c = 0; c < NUM_QUEUES; c++) begin
      if (accept[c] && (out_idx[c] == entry) && (!live || (entry_type != accept_type[c]))) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  function automatic logic entry_taken(input logic [IDX_W-1:0] entry);
    logic taken;
    taken = 1'b0;
    for (int k = 0; k < NUM_SLOTS; k++) if (admit[k] && (slot_idx[k] == entry)) taken = 1'b1;
    return taken;
  endfunction

  function automatic logic [1:0] entry_take_type(input logic [IDX_W-1:0] entry);
    logic [1:0] take_type;
    take_type = '0;
    for (int k = 0; k < NUM_SLOTS; k++) begin
      if (admit[k] && (slot_idx[k] == entry)) take_type = admit_type[k];
    end
    return take_type;
  endfunction

  function automatic logic entry_released(input logic [IDX_W-1:0] entry);
    logic released_entry;
    released_entry = 1'b0;
    for (int c = 0; c < NUM_QUEUES; c++) begin
      if (accept[c] && (out_idx[c] == entry)) released_entry = 1'b1;
    end
    return released_entry;
  endfunction

`ifdef VERILATOR
  // environment
  m_cfg :
  assume property (@(posedge i_clk) cfg_ok);
  m_class :
  assume property (@(posedge i_clk) class_ok);

  for (genvar e = 0; e < DEPTH; e++) begin : g_entry
    logic live_r;
    logic [1:0] type_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || init) begin
        live_r <= 1'b0;
      end else if (entry_taken(IDX_W'(e))) begin
        live_r <= 1'b1;
        type_r <= entry_take_type(IDX_W'(e));
      end else if (entry_released(IDX_W'(e))) begin
        live_r <= 1'b0;
      end
    end

    a_entry_once :
    assert property (@(posedge i_clk) disable iff (!checking_r)
        entry_taken(IDX_W'(e)) || entry_released(IDX_W'(e)) |-> entry_ok(IDX_W'(e), live_r, type_r));
  end

  a_within_depth :
  assert property (@(posedge i_clk) disable iff (!checking_r)
        32'(occ_sum) + 32'(free_count) == DEPTH);
  a_rooms_backed :
  assert property (@(posedge i_clk) disable iff (!checking_r)
        32'(room_sum) <= 32'(free_count));
  a_type_within_cap :
  assert property (@(posedge i_clk) disable iff (!checking_r) type_within_cap == '1);
  a_type_balanced :
  assert property (@(posedge i_clk) disable iff (!checking_r) type_balanced == '1);
`else
  // the followed entry is any one, fixed for the whole trace
  logic [IDX_W-1:0] watch_r;
  logic watch_live_r;
  logic [1:0] watch_type_r;

  always_ff @(posedge i_clk) begin
    if (!checking_r) watch_r <= i_watch;
    if (!i_rst_n || init) begin
      watch_live_r <= 1'b0;
    end else if (entry_taken(watch_r)) begin
      watch_live_r <= 1'b1;
      watch_type_r <= entry_take_type(watch_r);
    end else if (entry_released(watch_r)) begin
      watch_live_r <= 1'b0;
    end
  end

  always_comb begin
    assume (cfg_ok);
    assume (class_ok);
  end

  always_ff @(posedge i_clk) begin
    if (checking_r) begin
      a_entry_once : assert (entry_ok(watch_r, watch_live_r, watch_type_r));
      a_within_depth : assert (32'(occ_sum) + 32'(free_count) == DEPTH);
      a_rooms_backed : assert (32'(room_sum) <= 32'(free_count));
      a_type_within_cap : assert (type_within_cap == '1);
      a_type_balanced : assert (type_balanced == '1);
    end
  end
`endif

endmodule
