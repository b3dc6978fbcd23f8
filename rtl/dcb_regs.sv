module dcb_regs
  import dcb_pkg::*;
  import dcb_regs_pkg::*;
#(
    parameter int unsigned TRACKER_DEPTH = TRACKER_DEPTH_DEFAULT,
    parameter int unsigned FILTER_SETS = FILTER_SETS_DEFAULT,
    parameter int unsigned PA_WIDTH = PA_WIDTH_DEFAULT
) (
    input logic i_clk,
    input logic i_rst_n,

    // apb
    input  logic      i_apb_psel,
    input  logic      i_apb_penable,
    input  logic      i_apb_pwrite,
    input  apb_addr_t i_apb_paddr,
    input  apb_data_t i_apb_pwdata,
    output apb_data_t o_apb_prdata,
    output logic      o_apb_pready,
    output logic      o_apb_pslverr,
    output logic      o_irq,

    // control
    output logic                          o_link_en,
    output logic                          o_rx_link_en,
    input  logic                          i_link_en_clr,
    output logic                          o_quiesce,
    output logic      [TICK_PERIOD_W-1:0] o_tick_period,
    output logic      [ TICK_COUNT_W-1:0] o_tick_count,
    output pool_cfg_t                     o_pool_cfg,

    // status
    input logic                     i_link_up,
    input logic                     i_draining,
    input logic                     i_quiesced,
    input logic                     i_flush_req,
    input logic [OCC_TRACKER_W-1:0] i_occ_outbound,
    input logic [OCC_TRACKER_W-1:0] i_occ_inbound,
    input logic [  OCC_TABLE_W-1:0] i_occ_compack,
    input logic [  OCC_TABLE_W-1:0] i_occ_snoop,

    // error log
    input  logic                       i_log_valid,
    input  err_rec_t                   i_log_rec,
    input  logic     [LOG_COUNT_W-1:0] i_log_count,
    output logic                       o_log_pop,
    input  logic     [ OVERFLOW_W-1:0] i_log_overflow,
    output logic                       o_log_overflow_clear,

    // every record, logged or lost
    input logic     i_rec_valid,
    // verilator lint_off UNUSEDSIGNAL
    // only the cause is counted
    input err_rec_t i_rec,
    // verilator lint_on UNUSEDSIGNAL
    input logic     i_rec_logged,
    input logic     i_rec_lost,

    // messages per class in this cycle
    input msg_step_t [NUM_CLASSES-1:0] i_tx_count,
    input msg_step_t [NUM_CLASSES-1:0] i_rx_count
);

  // apb decode
  logic      access;
  logic      rd_access;
  logic      wr_access;
  logic      aligned;
  apb_addr_t word_addr;

  assign access = i_rst_n && i_apb_psel && i_apb_penable;
  assign aligned = (i_apb_paddr[BYTE_OFFSET_W-1:0] == '0);
  assign word_addr = {i_apb_paddr[APB_ADDR_W-1:BYTE_OFFSET_W], BYTE_OFFSET_W'(0)};

  logic sel_ctrl;
  logic sel_timeout;
  logic sel_pool_local;
  logic sel_pool_far_class;
  logic sel_pool_far_shared;
  logic sel_status;
  logic sel_occ_tracker;
  logic sel_occ_table;
  logic sel_param_tracker;
  logic sel_param_filter;
  logic sel_log_status;
  logic sel_log_head0;
  logic sel_log_head1;
  logic sel_irq_status;
  logic sel_irq_mask;
  logic [NUM_COUNTED_CAUSES-1:0] sel_err_count;
  logic [NUM_CLASSES-1:0] sel_tx_count;
  logic [NUM_CLASSES-1:0] sel_rx_count;
  logic mapped;

  assign sel_ctrl = aligned && (word_addr == ADDR_CTRL);
  assign sel_timeout = aligned && (word_addr == ADDR_TIMEOUT);
  assign sel_pool_local = aligned && (word_addr == ADDR_POOL_LOCAL);
  assign sel_pool_far_class = aligned && (word_addr == ADDR_POOL_FAR_CLASS);
  assign sel_pool_far_shared = aligned && (word_addr == ADDR_POOL_FAR_SHARED);
  assign sel_status = aligned && (word_addr == ADDR_STATUS);
  assign sel_occ_tracker = aligned && (word_addr == ADDR_OCC_TRACKER);
  assign sel_occ_table = aligned && (word_addr == ADDR_OCC_TABLE);
  assign sel_param_tracker = aligned && (word_addr == ADDR_PARAM_TRACKER);
  assign sel_param_filter = aligned && (word_addr == ADDR_PARAM_FILTER);
  assign sel_log_status = aligned && (word_addr == ADDR_ERR_LOG_STATUS);
  assign sel_log_head0 = aligned && (word_addr == ADDR_ERR_LOG_HEAD0);
  assign sel_log_head1 = aligned && (word_addr == ADDR_ERR_LOG_HEAD1);
  assign sel_irq_status = aligned && (word_addr == ADDR_IRQ_STATUS);
  assign sel_irq_mask = aligned && (word_addr == ADDR_IRQ_MASK);

  // counter arrays
  localparam int unsigned ERR_REGION_LSB = ERR_COUNT_INDEX_W + BYTE_OFFSET_W;
  localparam int unsigned MSG_REGION_LSB = CLASS_INDEX_W + 1 + BYTE_OFFSET_W;

  logic err_region;
  logic tx_region;
  logic rx_region;
  logic [ERR_COUNT_INDEX_W-1:0] err_index;
  logic [CLASS_INDEX_W-1:0] class_index;

  assign err_region = aligned && (word_addr[APB_ADDR_W-1:ERR_REGION_LSB]
      == ADDR_ERR_COUNT[APB_ADDR_W-1:ERR_REGION_LSB]);
  assign err_index = word_addr[ERR_REGION_LSB-1:BYTE_OFFSET_W];
  assign tx_region = aligned && (word_addr[APB_ADDR_W-1:MSG_REGION_LSB]
      == ADDR_TX_COUNT[APB_ADDR_W-1:MSG_REGION_LSB]) && !word_addr[MSG_REGION_LSB-1];
  assign rx_region = aligned && (word_addr[APB_ADDR_W-1:MSG_REGION_LSB]
      == ADDR_RX_COUNT[APB_ADDR_W-1:MSG_REGION_LSB]) && word_addr[MSG_REGION_LSB-1];
  assign class_index = word_addr[MSG_REGION_LSB-2:BYTE_OFFSET_W];

  always_comb begin
    for (int c = 0; c < NUM_COUNTED_CAUSES; c++) begin
      sel_err_count[c] = err_region && (err_index == ERR_COUNT_INDEX_W'(c + 1));
    end
    for (int k = 0; k < NUM_CLASSES; k++) begin
      sel_tx_count[k] = tx_region && (class_index == CLASS_INDEX_W'(k));
      sel_rx_count[k] = rx_region && (class_index == CLASS_INDEX_W'(k));
    end
  end

  assign mapped = sel_ctrl || sel_timeout || sel_pool_local || sel_pool_far_class
      || sel_pool_far_shared || sel_status || sel_occ_tracker || sel_occ_table
      || sel_param_tracker || sel_param_filter || sel_log_status || sel_log_head0
      || sel_log_head1 || sel_irq_status || sel_irq_mask || (|sel_err_count)
      || (|sel_tx_count) || (|sel_rx_count);

  assign rd_access = access && !i_apb_pwrite && mapped;
  assign wr_access = access && i_apb_pwrite && mapped;

  // write views
  // verilator lint_off UNUSEDSIGNAL
  // reserved bits of the write data
  ctrl_reg_t        wr_ctrl;
  timeout_reg_t     wr_timeout;
  pool_class_reg_t  wr_pool_class;
  pool_shared_reg_t wr_pool_shared;
  irq_reg_t         wr_irq;
  // verilator lint_on UNUSEDSIGNAL

  assign wr_ctrl = ctrl_reg_t'(i_apb_pwdata);
  assign wr_timeout = timeout_reg_t'(i_apb_pwdata);
  assign wr_pool_class = pool_class_reg_t'(i_apb_pwdata);
  assign wr_pool_shared = pool_shared_reg_t'(i_apb_pwdata);
  assign wr_irq = irq_reg_t'(i_apb_pwdata);

  // control
  logic link_en_r;
  logic link_en_nxt;
  logic quiesce_r;

  // the bridge's clear wins over a write, and a drain ignores a write of 1
  always_comb begin
    link_en_nxt = link_en_r;
    if (wr_access && sel_ctrl) begin
      if (!wr_ctrl.link_en) link_en_nxt = 1'b0;
      else if (!i_draining) link_en_nxt = 1'b1;
    end
    if (i_link_en_clr) link_en_nxt = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_en_r <= 1'b0;
      quiesce_r <= 1'b0;
    end else begin
      link_en_r <= link_en_nxt;
      if (wr_access && sel_ctrl) quiesce_r <= wr_ctrl.quiesce;
    end
  end

  assign o_link_en = link_en_r && i_rst_n;

  // Link receive drops its pipeline in the cycle after a clearing write, so it
  // takes the flop itself and reaches it with no logic on the way.
  assign o_rx_link_en = link_en_r;
  assign o_quiesce = quiesce_r;

  // configuration as written
  timeout_reg_t timeout_r;
  timeout_reg_t timeout_nxt;
  pool_cfg_t    pool_r;
  pool_cfg_t    pool_nxt;

  always_comb begin
    timeout_nxt = timeout_r;
    pool_nxt = pool_r;
    if (wr_access && sel_timeout) begin
      timeout_nxt.tick_period = wr_timeout.tick_period;
      timeout_nxt.tick_count  = wr_timeout.tick_count;
    end
    if (wr_access && sel_pool_local) begin
      pool_nxt.req_floor = wr_pool_class.req;
      pool_nxt.snp_floor = wr_pool_class.snp;
      pool_nxt.rsp_floor = wr_pool_class.rsp;
    end
    if (wr_access && sel_pool_far_class) begin
      pool_nxt.far_req_floor = wr_pool_class.req;
      pool_nxt.far_snp_floor = wr_pool_class.snp;
      pool_nxt.far_rsp_floor = wr_pool_class.rsp;
    end
    if (wr_access && sel_pool_far_shared) begin
      pool_nxt.far_shared = wr_pool_shared.shared;
      pool_nxt.far_dat    = wr_pool_shared.dat;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timeout_r <= '{reserved: '0, tick_count: TICK_COUNT_RESET, tick_period: TICK_PERIOD_RESET};
      pool_r <= POOL_CFG_DEFAULT;
    end else begin
      timeout_r <= timeout_nxt;
      pool_r    <= pool_nxt;
    end
  end

  // configuration in use, sampled when the link comes up and held while it is up,
  // so a write while the link is up takes effect at the next link up
  logic      [TICK_PERIOD_W-1:0] tick_period_r;
  logic      [ TICK_COUNT_W-1:0] tick_count_r;
  pool_cfg_t                     pool_live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_period_r <= TICK_PERIOD_RESET;
      tick_count_r  <= TICK_COUNT_RESET;
      pool_live_r   <= POOL_CFG_DEFAULT;
    end else if (!i_link_up) begin
      tick_period_r <= (timeout_nxt.tick_period == '0) ? TICK_PERIOD_W'(1)
          : timeout_nxt.tick_period;
      tick_count_r <= (timeout_nxt.tick_count < TICK_COUNT_MIN) ? TICK_COUNT_MIN
          : timeout_nxt.tick_count;
      pool_live_r <= pool_nxt;
    end
  end

  assign o_tick_period = tick_period_r;
  assign o_tick_count  = tick_count_r;
  assign o_pool_cfg    = pool_live_r;

  // status inputs
  logic                     link_up_r;
  logic                     draining_r;
  logic                     quiesced_r;
  logic                     flush_r;
  logic [OCC_TRACKER_W-1:0] occ_outbound_r;
  logic [OCC_TRACKER_W-1:0] occ_inbound_r;
  logic [  OCC_TABLE_W-1:0] occ_compack_r;
  logic [  OCC_TABLE_W-1:0] occ_snoop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_up_r      <= 1'b0;
      draining_r     <= 1'b0;
      quiesced_r     <= 1'b1;
      flush_r        <= 1'b0;
      occ_outbound_r <= '0;
      occ_inbound_r  <= '0;
      occ_compack_r  <= '0;
      occ_snoop_r    <= '0;
    end else begin
      link_up_r      <= i_link_up;
      draining_r     <= i_draining;
      quiesced_r     <= i_quiesced;
      flush_r        <= i_flush_req;
      occ_outbound_r <= i_occ_outbound;
      occ_inbound_r  <= i_occ_inbound;
      occ_compack_r  <= i_occ_compack;
      occ_snoop_r    <= i_occ_snoop;
    end
  end

  // event inputs
  logic                         rec_valid_r;
  err_cause_e                   rec_cause_r;
  logic                         logged_r;
  logic                         lost_r;
  msg_step_t  [NUM_CLASSES-1:0] tx_step_r;
  msg_step_t  [NUM_CLASSES-1:0] rx_step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_valid_r <= 1'b0;
      rec_cause_r <= ERR_NONE;
      logged_r    <= 1'b0;
      lost_r      <= 1'b0;
      tx_step_r   <= '0;
      rx_step_r   <= '0;
    end else begin
      rec_valid_r <= i_rec_valid;
      rec_cause_r <= i_rec.cause;
      logged_r    <= i_rec_logged;
      lost_r      <= i_rec_lost;
      tx_step_r   <= i_tx_count;
      rx_step_r   <= i_rx_count;
    end
  end

  // error counters, an event in the cycle of a clearing write is kept
  logic [NUM_COUNTED_CAUSES-1:0][ERR_COUNT_W-1:0] err_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_count_r <= '0;
    end else begin
      for (int c = 0; c < NUM_COUNTED_CAUSES; c++) begin
        logic [ERR_COUNT_W-1:0] base;
        base = (wr_access && sel_err_count[c]) ? '0 : err_count_r[c];
        if (rec_valid_r && (rec_cause_r == err_cause_e'(c + 1)) && (base != '1)) begin
          err_count_r[c] <= base + 1'b1;
        end else begin
          err_count_r[c] <= base;
        end
      end
    end
  end

  // message counters, wrapping
  logic [NUM_CLASSES-1:0][MSG_COUNT_W-1:0] tx_count_r;
  logic [NUM_CLASSES-1:0][MSG_COUNT_W-1:0] rx_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_count_r <= '0;
      rx_count_r <= '0;
    end else begin
      for (int k = 0; k < NUM_CLASSES; k++) begin
        tx_count_r[k] <= ((wr_access && sel_tx_count[k]) ? '0 : tx_count_r[k])
            + MSG_COUNT_W'(tx_step_r[k]);
        rx_count_r[k] <= ((wr_access && sel_rx_count[k]) ? '0 : rx_count_r[k])
            + MSG_COUNT_W'(rx_step_r[k]);
      end
    end
  end

  // interrupt, a new event wins over a clearing write
  irq_bits_t irq_status_r;
  irq_bits_t irq_mask_r;
  irq_bits_t irq_set;
  irq_bits_t irq_clear;

  assign irq_set = '{
          link_up: i_link_up && !link_up_r,
          quiesced: i_quiesced && !quiesced_r,
          link_down: !i_link_up && link_up_r,
          overflow: lost_r,
          error: logged_r
      };
  assign irq_clear = (wr_access && sel_irq_status) ? wr_irq.bits : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_mask_r   <= '1;
    end else begin
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_set;
      if (wr_access && sel_irq_mask) irq_mask_r <= wr_irq.bits;
    end
  end

  assign o_irq = i_rst_n && |(irq_status_r & ~irq_mask_r);

  // The log valid is rebuilt here a cycle ahead, from the count, the record being
  // logged and the pop that acts in this cycle, because containment's own valid
  // arrives too late to gate the pop in the same cycle.
  logic log_valid_r;
  logic log_pop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_valid_r <= 1'b0;
      log_pop_r   <= 1'b0;
    end else begin
      log_valid_r <= i_rec_logged || (i_log_count > LOG_COUNT_W'(log_pop_r));
      log_pop_r   <= o_log_pop;
    end
  end

  // log head, zero while the log is empty
  log_head0_reg_t head0;
  log_head1_reg_t head1;

  always_comb begin
    head0 = '0;
    head1 = '0;
    if (log_valid_r) begin
      head0.valid    = 1'b1;
      head0.opcode   = i_log_rec.opcode;
      head0.cls      = i_log_rec.cls;
      head0.cause    = i_log_rec.cause;
      head1.flit_num = i_log_rec.flit_num;
      head1.gen      = i_log_rec.gen;
      head1.tag      = i_log_rec.tag;
    end
  end

  // The lost count lives with the log, and any write here clears it. Both
  // outputs leave the block, so they skip the decode of every other register.
  assign o_log_pop = access && !i_apb_pwrite && sel_log_head1 && log_valid_r;
  assign o_log_overflow_clear = access && i_apb_pwrite && sel_log_status;

  // read views
  ctrl_reg_t          rd_ctrl;
  pool_class_reg_t    rd_pool_local;
  pool_class_reg_t    rd_pool_far_class;
  pool_shared_reg_t   rd_pool_far_shared;
  status_reg_t        rd_status;
  occ_tracker_reg_t   rd_occ_tracker;
  occ_table_reg_t     rd_occ_table;
  param_tracker_reg_t rd_param_tracker;
  param_filter_reg_t  rd_param_filter;
  log_status_reg_t    rd_log_status;
  irq_reg_t           rd_irq_status;
  irq_reg_t           rd_irq_mask;
  err_count_reg_t     rd_err_count;

  assign rd_ctrl = '{reserved: '0, quiesce: quiesce_r, link_en: link_en_r};
  assign rd_pool_local = '{
          reserved: '0,
          rsp: pool_r.rsp_floor,
          snp: pool_r.snp_floor,
          req: pool_r.req_floor
      };
  assign rd_pool_far_class = '{
          reserved: '0,
          rsp: pool_r.far_rsp_floor,
          snp: pool_r.far_snp_floor,
          req: pool_r.far_req_floor
      };
  assign rd_pool_far_shared = '{reserved: '0, dat: pool_r.far_dat, shared: pool_r.far_shared};
  assign rd_status = '{
          reserved: '0,
          flush: flush_r,
          quiesced: quiesced_r,
          draining: draining_r,
          link_up: link_up_r
      };
  assign rd_occ_tracker = '{
          reserved_high: '0,
          inbound: occ_inbound_r,
          reserved_low: '0,
          outbound: occ_outbound_r
      };
  assign rd_occ_table = '{
          reserved_high: '0,
          snoop: occ_snoop_r,
          reserved_low: '0,
          compack: occ_compack_r
      };
  assign rd_param_tracker = '{
          reserved_high: '0,
          pa_width: PARAM_PA_W'(PA_WIDTH),
          reserved_low: '0,
          tracker_depth: PARAM_DEPTH_W'(TRACKER_DEPTH)
      };
  assign rd_param_filter = '{reserved: '0, filter_sets: PARAM_SETS_W'(FILTER_SETS)};
  assign rd_log_status = '{overflow: i_log_overflow, reserved: '0, count: i_log_count};
  assign rd_irq_status = '{reserved: '0, bits: irq_status_r};
  assign rd_irq_mask = '{reserved: '0, bits: irq_mask_r};

  always_comb begin
    rd_err_count = '0;
    for (int c = 0; c < NUM_COUNTED_CAUSES; c++) begin
      if (sel_err_count[c]) rd_err_count.count = err_count_r[c];
    end
  end

  // read mux, selects are one-hot
  apb_data_t rd_data;

  always_comb begin
    rd_data = '0;
    if (sel_ctrl) rd_data |= rd_ctrl;
    if (sel_timeout) rd_data |= timeout_r;
    if (sel_pool_local) rd_data |= rd_pool_local;
    if (sel_pool_far_class) rd_data |= rd_pool_far_class;
    if (sel_pool_far_shared) rd_data |= rd_pool_far_shared;
    if (sel_status) rd_data |= rd_status;
    if (sel_occ_tracker) rd_data |= rd_occ_tracker;
    if (sel_occ_table) rd_data |= rd_occ_table;
    if (sel_param_tracker) rd_data |= rd_param_tracker;
    if (sel_param_filter) rd_data |= rd_param_filter;
    if (sel_log_status) rd_data |= rd_log_status;
    if (sel_log_head0) rd_data |= head0;
    if (sel_log_head1) rd_data |= head1;
    if (sel_irq_status) rd_data |= rd_irq_status;
    if (sel_irq_mask) rd_data |= rd_irq_mask;
    rd_data |= rd_err_count;
    for (int k = 0; k < NUM_CLASSES; k++) begin
      if (sel_tx_count[k]) rd_data |= tx_count_r[k];
      if (sel_rx_count[k]) rd_data |= rx_count_r[k];
    end
  end

  // every access completes in its access phase
  assign o_apb_prdata  = rd_access ? rd_data : '0;
  assign o_apb_pready  = i_rst_n;
  assign o_apb_pslverr = access && !mapped;

  // assertions
  property p_penable_in_select;
    @(posedge i_clk) disable iff (!i_rst_n) i_apb_penable |-> i_apb_psel;
  endproperty

  property p_access_follows_setup;
    @(posedge i_clk) disable iff (!i_rst_n)
        i_apb_psel && !i_apb_penable |=> i_apb_psel && i_apb_penable;
  endproperty

  property p_access_stable;
    @(posedge i_clk) disable iff (!i_rst_n) i_apb_psel && !i_apb_penable |=> $stable(
        i_apb_paddr
    ) && $stable(
        i_apb_pwrite
    );
  endproperty

  property p_pop_nonempty;
    @(posedge i_clk) disable iff (!i_rst_n) o_log_pop |-> i_log_valid;
  endproperty

  property p_head_tracked;
    @(posedge i_clk) disable iff (!i_rst_n)
        rd_access && (sel_log_head0 || sel_log_head1) |-> (log_valid_r == i_log_valid);
  endproperty

  property p_log_count;
    @(posedge i_clk) disable iff (!i_rst_n)
        (32'(i_log_count) <= ERR_LOG_DEPTH) && (i_log_valid == (i_log_count != '0));
  endproperty

  property p_record_fate;
    @(posedge i_clk) disable iff (!i_rst_n) i_rec_logged |-> i_rec_valid;
  endproperty

  property p_record_cause;
    @(posedge i_clk) disable iff (!i_rst_n)
        i_rec_valid |-> (i_rec.cause != ERR_NONE) && (32'(i_rec.cause) < NUM_ERR_CAUSES);
  endproperty

  property p_message_steps;
    @(posedge i_clk) disable iff (!i_rst_n)
        (32'(i_tx_count[CLS_DAT]) <= 1) && (32'(i_rx_count[CLS_DAT]) <= 1)
        && (32'(i_tx_count[CLS_REQ]) <= NUM_SLOTS) && (32'(i_rx_count[CLS_REQ]) <= NUM_SLOTS)
        && (32'(i_tx_count[CLS_SNP]) <= NUM_SLOTS) && (32'(i_rx_count[CLS_SNP]) <= NUM_SLOTS)
        && (32'(i_tx_count[CLS_RSP]) <= NUM_SLOTS) && (32'(i_rx_count[CLS_RSP]) <= NUM_SLOTS);
  endproperty

  property p_occupancy;
    @(posedge i_clk) disable iff (!i_rst_n)
        (32'(i_occ_outbound) <= TRACKER_DEPTH) && (32'(i_occ_inbound) <= TRACKER_DEPTH)
        && (32'(i_occ_compack) <= COMPACK_DEPTH) && (32'(i_occ_snoop) <= SNOOP_TRACKER_DEPTH);
  endproperty

  property p_pool_held_while_up;
    @(posedge i_clk) disable iff (!i_rst_n) i_link_up ##1 i_link_up |-> $stable(
        o_pool_cfg
    );
  endproperty

  property p_no_enable_in_drain;
    @(posedge i_clk) disable iff (!i_rst_n) i_draining && !link_en_r |=> !link_en_r;
  endproperty

  property p_clear_takes_link_down;
    @(posedge i_clk) disable iff (!i_rst_n) i_link_en_clr |=> !link_en_r;
  endproperty

  a_penable_in_select :
  assert property (p_penable_in_select);
  a_access_follows_setup :
  assert property (p_access_follows_setup);
  a_access_stable :
  assert property (p_access_stable);
  a_pop_nonempty :
  assert property (p_pop_nonempty);
  a_head_tracked :
  assert property (p_head_tracked);
  a_log_count :
  assert property (p_log_count);
  a_record_fate :
  assert property (p_record_fate);
  a_record_cause :
  assert property (p_record_cause);
  a_message_steps :
  assert property (p_message_steps);
  a_occupancy :
  assert property (p_occupancy);
  a_pool_held_while_up :
  assert property (p_pool_held_while_up);
  a_no_enable_in_drain :
  assert property (p_no_enable_in_drain);
  a_clear_takes_link_down :
  assert property (p_clear_takes_link_down);

endmodule
