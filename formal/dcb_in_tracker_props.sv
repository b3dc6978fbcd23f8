module dcb_in_tracker_props
  import dcb_pkg::*;
  import dcb_conflict_pkg::*;
  import dcb_filter_pkg::*;
#(
    localparam int unsigned TRACKER_DEPTH = 32,
    localparam int unsigned LINE_W        = 8,
    localparam int unsigned ENTRY_W       = $clog2(TRACKER_DEPTH),
    localparam int unsigned COUNT_W       = $clog2(TRACKER_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                                      i_lreq_valid,
    input logic [   $bits(rx_msg_t)-1:0]             i_lreq,
    input logic                                      i_lsnp_valid,
    input logic [   $bits(rx_msg_t)-1:0]             i_lsnp,
    input logic                                      i_ldat_valid,
    input logic [   $bits(rx_dat_t)-1:0]             i_ldat,
    input logic                                      i_freq_ready,
    input logic                                      i_fsnp_ready,
    input logic                                      i_frsp_ready,
    input logic                                      i_fdat_ready,
    input logic                                      i_hrsp_valid,
    input logic [  $bits(fab_rsp_t)-1:0]             i_hrsp,
    input logic                                      i_hdat_valid,
    input logic [  $bits(fab_dat_t)-1:0]             i_hdat,
    input logic                                      i_tx_rsp_ready,
    input logic                                      i_tx_dat_ready,
    input logic                                      i_sent_valid,
    input logic [  $bits(tx_sent_t)-1:0]             i_sent,
    input logic                                      i_look_ready,
    input logic                                      i_look_res_valid,
    input logic [$bits(look_kind_e)-1:0]             i_look_res_kind,
    input logic [           ENTRY_W-1:0]             i_look_res_entry,
    input logic [  $bits(outcome_e)-1:0]             i_look_res_outcome,
    input logic [            LINE_W-1:0]             i_look_res_addr,
    input logic [                   1:0][LINE_W-1:0] i_line_rd_addr,
    input logic                                      i_far_ready,
    input logic                                      i_far_res_valid,
    input logic [  $bits(far_res_t)-1:0]             i_far_res,
    input logic [  $bits(set_idx_t)-1:0]             i_pin_set,
    input logic                                      i_go_valid,
    input logic [   $bits(in_idx_t)-1:0]             i_go_entry,
    input logic                                      i_wake,
    input logic                                      i_expire_valid,
    input logic [           ENTRY_W-1:0]             i_expire_idx,
    input logic                                      i_drain,
    input logic                                      i_hold
);

  logic                     look_valid;
  logic [      ENTRY_W-1:0] look_entry;
  logic                     look_snoop;
  logic [TRACKER_DEPTH-1:0] look_free;
  logic [      COUNT_W-1:0] busy;
  logic                     ldat_ready;
  logic                     hrsp_ready;
  logic                     hdat_ready;
  logic                     results_waited;

  dcb_in_tracker_harness u_harness (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_lreq_valid      (i_lreq_valid),
      .i_lreq            (i_lreq),
      .i_lsnp_valid      (i_lsnp_valid),
      .i_lsnp            (i_lsnp),
      .i_ldat_valid      (i_ldat_valid),
      .i_ldat            (i_ldat),
      .i_freq_ready      (i_freq_ready),
      .i_fsnp_ready      (i_fsnp_ready),
      .i_frsp_ready      (i_frsp_ready),
      .i_fdat_ready      (i_fdat_ready),
      .i_hrsp_valid      (i_hrsp_valid),
      .i_hrsp            (i_hrsp),
      .i_hdat_valid      (i_hdat_valid),
      .i_hdat            (i_hdat),
      .i_tx_rsp_ready    (i_tx_rsp_ready),
      .i_tx_dat_ready    (i_tx_dat_ready),
      .i_sent_valid      (i_sent_valid),
      .i_sent            (i_sent),
      .i_look_ready      (i_look_ready),
      .i_look_res_valid  (i_look_res_valid),
      .i_look_res_kind   (i_look_res_kind),
      .i_look_res_entry  (i_look_res_entry),
      .i_look_res_outcome(i_look_res_outcome),
      .i_look_res_addr   (i_look_res_addr),
      .i_line_rd_addr    (i_line_rd_addr),
      .i_far_ready       (i_far_ready),
      .i_far_res_valid   (i_far_res_valid),
      .i_far_res         (i_far_res),
      .i_pin_set         (i_pin_set),
      .i_go_valid        (i_go_valid),
      .i_go_entry        (i_go_entry),
      .i_wake            (i_wake),
      .i_expire_valid    (i_expire_valid),
      .i_expire_idx      (i_expire_idx),
      .i_drain           (i_drain),
      .i_hold            (i_hold),
      .o_look_valid      (look_valid),
      .o_look_entry      (look_entry),
      .o_look_snoop      (look_snoop),
      .o_look_free       (look_free),
      .o_busy            (busy),
      .o_ldat_ready      (ldat_ready),
      .o_hrsp_ready      (hrsp_ready),
      .o_hdat_ready      (hdat_ready),
      .o_results_waited  (results_waited)
  );

  logic checking_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) checking_r <= 1'b1;
  end

  // lookup results only for lookups in flight, of the kind asked
  logic [TRACKER_DEPTH-1:0] look_pending_r;
  logic [TRACKER_DEPTH-1:0] look_snoop_r;
  logic                     res_own;
  logic                     res_ok;
  logic                     look_take;

  assign look_take = look_valid && i_look_ready;

  assign res_own = (look_kind_e'(i_look_res_kind) == LOOK_FAR_REQ)
      || (look_kind_e'(i_look_res_kind) == LOOK_FAR_SNP);
  assign res_ok = !i_rst_n || !i_look_res_valid || !res_own
      || (look_pending_r[i_look_res_entry]
          && (look_snoop_r[i_look_res_entry] == (look_kind_e'(i_look_res_kind) == LOOK_FAR_SNP))
          && (outcome_e'(i_look_res_outcome) != OUTCOME_JOIN));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      look_pending_r <= '0;
      look_snoop_r   <= '0;
    end else begin
      if (i_look_res_valid && res_own && (outcome_e'(i_look_res_outcome) == OUTCOME_PROCEED)) begin
        look_pending_r[i_look_res_entry] <= 1'b0;
      end
      if (look_take) begin
        look_pending_r[look_entry] <= 1'b1;
        look_snoop_r[look_entry]   <= look_snoop;
      end
    end
  end

  // far write data and home answers hold until taken, and link transmit reports only its own
  logic                            hold_r;
  logic     [ $bits(rx_dat_t)-1:0] ldat_r;
  logic     [$bits(fab_rsp_t)-1:0] hrsp_r;
  logic     [$bits(fab_dat_t)-1:0] hdat_r;
  logic     [                 2:0] wait_r;
  tx_sent_t                        sent;
  logic                            ports_ok;

  always_ff @(posedge i_clk) begin
    wait_r <= {
      i_hdat_valid && !hdat_ready, i_hrsp_valid && !hrsp_ready, i_ldat_valid && !ldat_ready
    };
    hold_r <= i_rst_n;
    ldat_r <= i_ldat;
    hrsp_r <= i_hrsp;
    hdat_r <= i_hdat;
  end

  assign sent = tx_sent_t'(i_sent);
  assign ports_ok = !i_rst_n || !hold_r
      || ((!wait_r[0] || (i_ldat_valid && (i_ldat == ldat_r)))
          && (!wait_r[1] || (i_hrsp_valid && (i_hrsp == hrsp_r)))
          && (!wait_r[2] || (i_hdat_valid && (i_hdat == hdat_r)))
          && results_waited && (!i_sent_valid || (sent.src == SRC_IN)));

  // shadow of allocated entries
  logic [TRACKER_DEPTH-1:0] busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      busy_r <= busy_r & ~look_free;
      if (look_take) busy_r[look_entry] <= 1'b1;
    end
  end

  // an entry is allocated only while free and frees only while allocated, never both in one
  // cycle, and the occupancy count follows, so no entry frees twice or leaks
  // The count already includes the up to two lookups waiting in the skid buffer ahead of the
  // port, and already excludes an entry whose free is being announced, so both are allowed for.
  logic alloc_ok;
  logic free_ok;
  logic free_apart;
  logic count_ok;
  logic [31:0] held;
  logic [31:0] waiting;

  always_comb begin
    held       = $countones(busy_r & ~look_free);
    waiting    = 32'(busy) - held;
    alloc_ok   = !look_valid || !busy_r[look_entry];
    free_ok    = (look_free & ~busy_r) == '0;
    free_apart = !(look_valid && look_free[look_entry]);
    count_ok   = (32'(busy) >= held) && (waiting <= 32'd2) && (look_valid == (waiting != '0));
  end

`ifdef VERILATOR
  m_look_res :
  assume property (@(posedge i_clk) res_ok && ports_ok);

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!checking_r || !i_rst_n)
        look_valid |-> !busy_r[look_entry]);
  a_free_live :
  assert property (@(posedge i_clk) disable iff (!checking_r || !i_rst_n)
        (look_free & ~busy_r) == '0);
  a_free_apart :
  assert property (@(posedge i_clk) disable iff (!checking_r || !i_rst_n)
        look_valid |-> !look_free[look_entry]);
  a_count :
  assert property (@(posedge i_clk) disable iff (!checking_r || !i_rst_n) count_ok);
`else
  always_comb assume (res_ok && ports_ok);

  always_ff @(posedge i_clk) begin
    if (checking_r && i_rst_n) begin
      a_alloc_free : assert (alloc_ok);
      a_free_live : assert (free_ok);
      a_free_apart : assert (free_apart);
      a_count : assert (count_ok);
      c_free : cover (look_free != '0);
      c_free_drain : cover (i_drain && (look_free != '0));
      c_two_busy : cover ($countones(busy_r) >= 2 && (look_free != '0));
    end
  end
`endif

endmodule
