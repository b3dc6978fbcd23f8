module dcb_link_tx_credit
  import dcb_pkg::*;
#(
    parameter  int unsigned AGE_W       = 8,
    localparam int unsigned NUM_CLASSES = NUM_HDR_CLASSES + 1,
    localparam int unsigned RUN_W       = 3
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_up,
    input logic i_drain,

    // timebase shared with the entry timers
    input logic             i_tick,
    input logic [AGE_W-1:0] i_tick_count,

    input logic [CRD_RET_W-1:0] i_crd_ret,
    // verilator lint_off UNUSEDSIGNAL
    // the local pool floors belong to link receive
    input pool_cfg_t i_pool_cfg,
    // verilator lint_on UNUSEDSIGNAL

    input  logic [NUM_CREDIT_TYPES-1:0][      DCOUNT_W-1:0] i_used,
    input  logic [NUM_CREDIT_TYPES-1:0][MAX_DATA_PER_HDR:0] i_spend,
    output logic [NUM_CREDIT_TYPES-1:0][MAX_DATA_PER_HDR-1:0] o_avail_therm,
    output logic [NUM_CREDIT_TYPES-1:0]                     o_excess,
    output logic [           RUN_W-1:0]                     o_group_max,

    input  logic [NUM_CLASSES-1:0] i_wait,
    output logic [NUM_CLASSES-1:0] o_timeout
);

  localparam int unsigned SUM_W = POOL_CNT_W + 1;

  logic [NUM_CREDIT_TYPES-1:0][CRD_CNT_W-1:0] ret_r;
  pool_cnt_t [NUM_CREDIT_TYPES-1:0] count_r;
  pool_cnt_t [NUM_CREDIT_TYPES-1:0] count_nxt;
  pool_cnt_t [NUM_CREDIT_TYPES-1:0] size;
  logic [NUM_CREDIT_TYPES-1:0] excess_nxt;

  assign size[CRD_REQ] = i_pool_cfg.far_req_floor;
  assign size[CRD_SNP] = i_pool_cfg.far_snp_floor;
  assign size[CRD_RSP] = i_pool_cfg.far_rsp_floor;
  assign size[CRD_SHARED] = i_pool_cfg.far_shared;
  assign size[CRD_DAT] = i_pool_cfg.far_dat;

  // returns are registered at the port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_r <= '0;
    end else begin
      for (int t = 0; t < NUM_CREDIT_TYPES; t++) begin
        ret_r[t] <= i_link_up ? i_crd_ret[t*CRD_CNT_W+:CRD_CNT_W] : '0;
      end
    end
  end

  // a return is refused above the far pool size; this cycle's spend is not yet on the
  // link, so it cannot make room for a return
  pool_cnt_t [NUM_CREDIT_TYPES-1:0] capped;
  pool_cnt_t [NUM_CREDIT_TYPES-1:0][NUM_SLOTS:0] after_spend;

  always_comb begin
    for (int t = 0; t < NUM_CREDIT_TYPES; t++) begin
      logic [SUM_W-1:0] sum;
      sum = SUM_W'(count_r[t]) + SUM_W'(ret_r[t]);
      excess_nxt[t] = sum > SUM_W'(size[t]);
      capped[t] = excess_nxt[t] ? size[t] : sum[POOL_CNT_W-1:0];
    end
  end

  // The spend arrives late in the cycle and one-hot, so every possible count and
  // spendable amount is formed ahead and the spend only selects one. The spendable amount
  // is registered beside the count as a thermometer code (bit i set when it exceeds i),
  // which keeps its clamp and decode off the packing path. A drain takes every message
  // without credits, so the amount is full while it lasts, registered with the
  // transmitter's own copy of the drain.
  typedef logic [MAX_DATA_PER_HDR-1:0] therm_t;

  logic [NUM_CREDIT_TYPES-1:0][DCOUNT_W-1:0] avail_nxt;
  logic [NUM_CREDIT_TYPES-1:0][DCOUNT_W-1:0] avail_r;
  logic [NUM_CREDIT_TYPES-1:0][MAX_DATA_PER_HDR:0][DCOUNT_W-1:0] avail_for;
  therm_t [NUM_CREDIT_TYPES-1:0] therm_nxt;
  therm_t [NUM_CREDIT_TYPES-1:0] therm_full;
  therm_t [NUM_CREDIT_TYPES-1:0] therm_r;
  therm_t [NUM_CREDIT_TYPES-1:0][MAX_DATA_PER_HDR:0] therm_for;

  function automatic therm_t therm(input logic [DCOUNT_W-1:0] count);
    therm_t code;
    for (int i = 0; i < MAX_DATA_PER_HDR; i++) code[i] = count > DCOUNT_W'(i);
    return code;
  endfunction

  function automatic logic [DCOUNT_W-1:0] spendable(input pool_cnt_t count,
                                                    input logic [DCOUNT_W-1:0] limit);
    return (count > POOL_CNT_W'(limit)) ? limit : DCOUNT_W'(count);
  endfunction

  pool_cnt_t [MAX_DATA_PER_HDR:0] dat_after;

  always_comb begin
    avail_for = '0;
    dat_after = '0;
    for (int t = 0; t < NUM_CREDIT_TYPES; t++) begin
      for (int u = 0; u <= NUM_SLOTS; u++) begin
        after_spend[t][u] = (capped[t] > POOL_CNT_W'(u)) ? capped[t] - POOL_CNT_W'(u) : '0;
        avail_for[t][u]   = spendable(after_spend[t][u], DCOUNT_W'(NUM_SLOTS));
      end
      count_nxt[t] = '0;
      if (t == int'(CRD_DAT)) begin
        for (int u = 0; u <= MAX_DATA_PER_HDR; u++) begin
          dat_after[u] = (capped[t] > POOL_CNT_W'(u)) ? capped[t] - POOL_CNT_W'(u) : '0;
          avail_for[t][u] = spendable(dat_after[u], DCOUNT_W'(MAX_DATA_PER_HDR));
          if (i_spend[t][u]) count_nxt[t] = count_nxt[t] | dat_after[u];
        end
      end else begin
        for (int u = 0; u <= NUM_SLOTS; u++) begin
          if (i_spend[t][u]) count_nxt[t] = count_nxt[t] | after_spend[t][u];
        end
      end
      avail_nxt[t] = '0;
      therm_nxt[t] = '0;
      for (int u = 0; u <= MAX_DATA_PER_HDR; u++) begin
        therm_for[t][u] = therm(avail_for[t][u]);
        if (i_spend[t][u]) begin
          avail_nxt[t] = avail_nxt[t] | avail_for[t][u];
          therm_nxt[t] = therm_nxt[t] | therm_for[t][u];
        end
      end
      therm_full[t] = therm(DCOUNT_W'((t == int'(CRD_DAT)) ? MAX_DATA_PER_HDR : NUM_SLOTS));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_up) begin
      count_r  <= '0;
      o_excess <= '0;
    end else begin
      count_r  <= count_nxt;
      o_excess <= excess_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      avail_r <= '0;
      therm_r <= '0;
    end else if (i_drain) begin
      for (int t = 0; t < NUM_CREDIT_TYPES; t++) begin
        avail_r[t] <= DCOUNT_W'((t == int'(CRD_DAT)) ? MAX_DATA_PER_HDR : NUM_SLOTS);
      end
      therm_r <= therm_full;
    end else if (!i_link_up) begin
      avail_r <= '0;
      therm_r <= '0;
    end else begin
      avail_r <= avail_nxt;
      therm_r <= therm_nxt;
    end
  end

  assign o_avail_therm = therm_r;

  // a group never needs more data credits than the far pool holds
  always_comb begin
    if (i_pool_cfg.far_dat >= POOL_CNT_W'(COMPACT_PER_SLOT)) o_group_max = RUN_W'(COMPACT_PER_SLOT);
    else if (i_pool_cfg.far_dat == '0) o_group_max = RUN_W'(1);
    else o_group_max = RUN_W'(i_pool_cfg.far_dat);
  end

  // credit wait timers in ticks, as long as an entry timeout, one report per wait
  logic [NUM_CLASSES-1:0][AGE_W-1:0] age_r;
  logic [NUM_CLASSES-1:0] expired_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_up) begin
      age_r     <= '0;
      expired_r <= '0;
      o_timeout <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        o_timeout[c] <= 1'b0;
        if (!i_wait[c]) begin
          age_r[c]     <= '0;
          expired_r[c] <= 1'b0;
        end else if (i_tick && !expired_r[c]) begin
          age_r[c] <= age_r[c] + 1'b1;
          if (age_r[c] >= i_tick_count - 1'b1) begin
            expired_r[c] <= 1'b1;
            o_timeout[c] <= 1'b1;
          end
        end
      end
    end
  end

  // assertions
  property p_spend_covered(int t);
    @(posedge i_clk) disable iff (!i_rst_n) i_used[t] <= avail_r[t];
  endproperty

  property p_therm_matches(int t);
    @(posedge i_clk) disable iff (!i_rst_n) therm_r[t] == therm(avail_r[t]);
  endproperty

  property p_within_size(int t);
    @(posedge i_clk) disable iff (!i_rst_n) count_r[t] <= size[t];
  endproperty

  property p_avail_matches(int t);
    @(posedge i_clk) disable iff (!i_rst_n || !i_link_up) avail_r[t] == spendable(
        count_r[t], DCOUNT_W'((t == int'(CRD_DAT)) ? MAX_DATA_PER_HDR : NUM_SLOTS)
    );
  endproperty

  for (genvar t = 0; t < NUM_CREDIT_TYPES; t++) begin : g_assert
    a_avail_matches :
    assert property (p_avail_matches(t));
    a_therm_matches :
    assert property (p_therm_matches(t));
    a_spend_covered :
    assert property (p_spend_covered(t));
    a_within_size :
    assert property (p_within_size(t));
  end

endmodule
