module dcb_link_rx_props
  import dcb_pkg::*;
#(
    localparam int unsigned CFG_W   = $bits(pool_cfg_t),
    localparam int unsigned TYPES_W = NUM_CREDIT_TYPES * POOL_CNT_W,
    localparam int unsigned KIDX_W  = 5,
    localparam int unsigned RING_W  = $clog2(DAT_POOL_DEPTH) + 1,
    localparam int unsigned BAL_W   = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_up,
    input logic i_flush,
    input logic i_flit_valid,
    input logic [FLIT_W-1:0] i_flit,
    input logic i_flit_err,
    input logic [CFG_W-1:0] i_pool_cfg,
    input logic [6:0] i_ready
);

  logic [NUM_CREDIT_TYPES-1:0][CRD_CNT_W-1:0] crd_ret;
  logic link_live;
  logic [NUM_CREDIT_TYPES-1:0] parsed_any;
  logic [NUM_CREDIT_TYPES-1:0][KIDX_W-1:0] parsed;
  logic [NUM_CREDIT_TYPES-1:0][POOL_CNT_W:0] lost;
  pool_cnt_t [NUM_CREDIT_TYPES-1:0] room;
  pool_cnt_t [NUM_CREDIT_TYPES-1:0] cap;
  logic [NUM_SLOTS-1:0] msg_valid;
  logic [NUM_SLOTS-1:0][1:0] msg_class;
  logic [RING_W-1:0] ring_count;
  logic [2:0] out_count;
  logic inflight;

  dcb_link_rx_harness u_harness (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_link_up   (i_link_up),
      .i_flush     (i_flush),
      .i_flit_valid(i_flit_valid),
      .i_flit      (i_flit),
      .i_flit_err  (i_flit_err),
      .i_pool_cfg  (i_pool_cfg),
      .i_ready     (i_ready),
      .o_crd_ret   (crd_ret),
      .o_link_live (link_live),
      .o_parsed_any(parsed_any),
      .o_parsed    (parsed),
      .o_lost      (lost),
      .o_room      (room),
      .o_cap       (cap),
      .o_msg_valid (msg_valid),
      .o_msg_class (msg_class),
      .o_ring_count(ring_count),
      .o_out_count (out_count),
      .o_inflight  (inflight)
  );

  logic checking_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) checking_r <= 1'b1;
  end

  // local floors as the register block documents them, holding still
  pool_cfg_t cfg;
  logic [CFG_W-1:0] cfg_r;
  logic cfg_seen_r = 1'b0;
  logic cfg_ok;

  assign cfg = pool_cfg_t'(i_pool_cfg);

  always_ff @(posedge i_clk) begin
    cfg_r <= i_pool_cfg;
    cfg_seen_r <= 1'b1;
  end

  assign cfg_ok = (cfg.req_floor != '0) && (cfg.snp_floor != '0) && (cfg.rsp_floor != '0)
      && (32'(cfg.req_floor) + 32'(cfg.snp_floor) + 32'(cfg.rsp_floor) <= HDR_POOL_DEPTH)
      && (!cfg_seen_r || (i_pool_cfg == cfg_r));

  // credits held by the far side in this receiver's view: returned less consumed, where a
  // message consumes a credit when it is parsed or counted lost, over one link-up period
  logic signed [NUM_CREDIT_TYPES-1:0][BAL_W-1:0] held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !link_live) begin
      held_r <= '0;
    end else begin
      for (int t = 0; t < NUM_CREDIT_TYPES; t++) begin
        held_r[t] <= held_r[t] + BAL_W'(crd_ret[t]) - BAL_W'(parsed[t]) - BAL_W'(lost[t]);
      end
    end
  end

  logic [NUM_CREDIT_TYPES-1:0] held_within_room;
  logic [NUM_CREDIT_TYPES-1:0] room_within_cap;
  logic class_known;
  logic dat_lines_within;

  always_comb begin
    for (int t = 0; t < NUM_CREDIT_TYPES; t++) begin
      held_within_room[t] = $signed(held_r[t]) <= $signed(BAL_W'(room[t]));
      room_within_cap[t] = room[t] <= cap[t];
    end
    class_known = 1'b1;
    for (int k = 0; k < NUM_SLOTS; k++) begin
      if (msg_valid[k] && (msg_class[k] == 2'(CLS_DAT))) class_known = 1'b0;
    end
    dat_lines_within = 32'(ring_count) + 32'(out_count) + 32'(inflight) + 32'(room[CRD_DAT])
        <= DAT_POOL_DEPTH;
  end

`ifdef LONG_RESET
  logic reset_prev_r = 1'b0;
  logic reset_prev2_r = 1'b0;

  always_ff @(posedge i_clk) begin
    reset_prev_r  <= !i_rst_n;
    reset_prev2_r <= reset_prev_r;
  end

  always_comb assume (!reset_prev_r || reset_prev2_r || !i_rst_n);
`endif

`ifdef VERILATOR
  m_cfg :
  assume property (@(posedge i_clk) cfg_ok);

  for (genvar t = 0; t < NUM_CREDIT_TYPES; t++) begin : g_type
    a_held_within_room :
    assert property (@(posedge i_clk) disable iff (!checking_r || !i_rst_n)
        $signed(held_r[t]) <= $signed(BAL_W'(room[t])));
    a_room_within_cap :
    assert property (@(posedge i_clk) disable iff (!checking_r || !i_rst_n) room[t] <= cap[t]);
  end
  a_class_known :
  assert property (@(posedge i_clk) disable iff (!checking_r || !i_rst_n) class_known);
  a_dat_lines_within :
  assert property (@(posedge i_clk) disable iff (!checking_r || !i_rst_n) dat_lines_within);
`else
  always_comb assume (cfg_ok);

  always_ff @(posedge i_clk) begin
    if (checking_r && i_rst_n) begin
      a_held_within_room : assert (held_within_room == '1);
      a_room_within_cap : assert (room_within_cap == '1);
      a_class_known : assert (class_known);
      a_dat_lines_within : assert (dat_lines_within);
      c_req_parsed : cover (parsed_any[CRD_REQ]);
      c_dat_parsed : cover (parsed_any[CRD_DAT]);
      c_req_returned : cover (crd_ret[CRD_REQ] != '0);
    end
  end
`endif

endmodule
