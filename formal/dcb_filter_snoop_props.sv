module dcb_filter_snoop_props
  import dcb_pkg::*;
  import dcb_filter_pkg::*;
#(
    parameter  int unsigned DEPTH   = SNOOP_TRACKER_DEPTH,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                          i_fsnp_valid,
    input logic [  $bits(fab_snp_t)-1:0] i_fsnp,
    input logic                          i_new_valid,
    input logic [$bits(snoop_new_t)-1:0] i_new,
    input logic                          i_op_ready,
    input logic                          i_res_valid,
    input logic [$bits(snoop_res_t)-1:0] i_res,
    input logic [$bits(line_addr_t)-1:0] i_join_addr,
    input logic [  $bits(set_idx_t)-1:0] i_pin_set,
    input logic                          i_cfl_req_ready,
    input logic                          i_cfl_res_valid,
    input logic [  $bits(cfl_res_t)-1:0] i_cfl_res,
    input logic                          i_tx_snp_ready,
    input logic                          i_lrsp_valid,
    input logic [   $bits(rx_msg_t)-1:0] i_lrsp,
    input logic                          i_ldat_valid,
    input logic [   $bits(rx_dat_t)-1:0] i_ldat,
    input logic                          i_freq_ready,
    input logic                          i_frsp_ready,
    input logic                          i_fdat_ready,
    input logic                          i_hrsp_valid,
    input logic [  $bits(fab_rsp_t)-1:0] i_hrsp,
    input logic                          i_hdat_valid,
    input logic [  $bits(fab_dat_t)-1:0] i_hdat,
    input logic                          i_expire_valid,
    input logic [$bits(snoop_idx_t)-1:0] i_expire_idx,
    input logic [      $bits(gen_t)-1:0] i_expire_count,
    input logic                          i_drain,
    input logic                          i_stale_clear
);

  logic                         fsnp_ready;
  logic                         free;
  logic                         spare;
  logic                         op_valid;
  logic [$bits(snoop_op_t)-1:0] op;
  logic                         cfl_req_valid;
  logic [ $bits(cfl_req_t)-1:0] cfl_req;
  logic [            DEPTH-1:0] freed;
  logic [          COUNT_W-1:0] busy;
  logic                         alloc_fabric;
  logic [      SNOOP_IDX_W-1:0] alloc_fabric_idx;
  logic                         alloc_new;
  logic [      SNOOP_IDX_W-1:0] alloc_new_idx;
  logic                         join_back_inval;
  logic                         joined;
  logic                         joined_lost;
  logic                         join_at_result;
  logic [            DEPTH-1:0] freeing;

  dcb_filter_snoop_harness u_harness (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_fsnp_valid      (i_fsnp_valid),
      .i_fsnp            (i_fsnp),
      .i_new_valid       (i_new_valid),
      .i_new             (i_new),
      .i_op_ready        (i_op_ready),
      .i_res_valid       (i_res_valid),
      .i_res             (i_res),
      .i_join_addr       (i_join_addr),
      .i_pin_set         (i_pin_set),
      .i_cfl_req_ready   (i_cfl_req_ready),
      .i_cfl_res_valid   (i_cfl_res_valid),
      .i_cfl_res         (i_cfl_res),
      .i_tx_snp_ready    (i_tx_snp_ready),
      .i_lrsp_valid      (i_lrsp_valid),
      .i_lrsp            (i_lrsp),
      .i_ldat_valid      (i_ldat_valid),
      .i_ldat            (i_ldat),
      .i_freq_ready      (i_freq_ready),
      .i_frsp_ready      (i_frsp_ready),
      .i_fdat_ready      (i_fdat_ready),
      .i_hrsp_valid      (i_hrsp_valid),
      .i_hrsp            (i_hrsp),
      .i_hdat_valid      (i_hdat_valid),
      .i_hdat            (i_hdat),
      .i_expire_valid    (i_expire_valid),
      .i_expire_idx      (i_expire_idx),
      .i_expire_count    (i_expire_count),
      .i_drain           (i_drain),
      .i_stale_clear     (i_stale_clear),
      .o_fsnp_ready      (fsnp_ready),
      .o_free            (free),
      .o_spare           (spare),
      .o_op_valid        (op_valid),
      .o_op              (op),
      .o_cfl_req_valid   (cfl_req_valid),
      .o_cfl_req         (cfl_req),
      .o_freed           (freed),
      .o_busy            (busy),
      .o_alloc_fabric    (alloc_fabric),
      .o_alloc_fabric_idx(alloc_fabric_idx),
      .o_alloc_new       (alloc_new),
      .o_alloc_new_idx   (alloc_new_idx),
      .o_join_back_inval (join_back_inval),
      .o_joined          (joined),
      .o_joined_lost     (joined_lost),
      .o_join_at_result  (join_at_result),
      .o_freeing         (freeing)
  );

  logic checking_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) checking_r <= 1'b1;
  end

  snoop_new_t new_msg;
  snoop_res_t res;
  cfl_req_t   cfl_req_msg;
  cfl_res_t   cfl_res;
  snoop_op_t  op_msg;

  assign new_msg = snoop_new_t'(i_new);
  assign res = snoop_res_t'(i_res);
  assign cfl_req_msg = cfl_req_t'(cfl_req);
  assign cfl_res = cfl_res_t'(i_cfl_res);
  assign op_msg = snoop_op_t'(op);

  // requests to the conflict unit and the filter pipeline, each answered once
  logic [DEPTH-1:0] cfl_held_r;
  logic [DEPTH-1:0] cfl_pending_r;
  logic [DEPTH-1:0] op_pending_r;
  logic             cfl_accept;

  assign cfl_accept = cfl_req_valid && i_cfl_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfl_held_r    <= '0;
      cfl_pending_r <= '0;
      op_pending_r  <= '0;
    end else begin
      cfl_held_r <= cfl_held_r & ~freed;
      if (cfl_accept) begin
        cfl_held_r[cfl_req_msg.entry]    <= 1'b1;
        cfl_pending_r[cfl_req_msg.entry] <= 1'b1;
      end
      if (i_cfl_res_valid) cfl_pending_r[cfl_res.entry] <= 1'b0;
      if (op_valid && i_op_ready) op_pending_r[op_msg.entry] <= 1'b1;
      if (i_res_valid) op_pending_r[res.entry] <= 1'b0;
    end
  end

  // the fabric holds a snoop still until it is taken
  logic                        fsnp_wait_r;
  logic [$bits(fab_snp_t)-1:0] fsnp_r;

  always_ff @(posedge i_clk) begin
    fsnp_wait_r <= i_rst_n && i_fsnp_valid && !fsnp_ready;
    fsnp_r      <= i_fsnp;
  end

  logic env_ok;

  // at a reduced DEPTH, every entry index stays below it
  always_comb begin
    env_ok = 1'b1;
    if (i_res_valid && ((32'(res.entry) >= DEPTH) || (32'(res.join_idx) >= DEPTH))) env_ok = 1'b0;
    if (i_cfl_res_valid && ((32'(cfl_res.entry) >= DEPTH) || (32'(cfl_res.join_entry) >= DEPTH))) begin
      env_ok = 1'b0;
    end
    if (i_expire_valid && (32'(i_expire_idx) >= DEPTH)) env_ok = 1'b0;
    if (i_new_valid && !free) env_ok = 1'b0;
    if (i_new_valid && (new_msg.kind == NEW_BEFORE_READ) && !spare) env_ok = 1'b0;
    if (i_res_valid && !op_pending_r[res.entry]) env_ok = 1'b0;
    if (i_res_valid && res.join_found && !join_back_inval) env_ok = 1'b0;
    if (i_cfl_res_valid && !cfl_pending_r[cfl_res.entry]) env_ok = 1'b0;
    if (fsnp_wait_r && (!i_fsnp_valid || (i_fsnp != fsnp_r))) env_ok = 1'b0;
    if (!i_rst_n) env_ok = 1'b1;
  end

  // shadow of allocated entries, and its copy a cycle late for the registered count
  logic [DEPTH-1:0] busy_r;
  logic [DEPTH-1:0] busy_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r      <= '0;
      busy_last_r <= '0;
    end else begin
      busy_r <= busy_r & ~freeing;
      if (alloc_fabric) busy_r[alloc_fabric_idx] <= 1'b1;
      if (alloc_new) busy_r[alloc_new_idx] <= 1'b1;
      busy_last_r <= busy_r;
    end
  end

  // entries freed before, to see one allocated again
  logic [DEPTH-1:0] freed_before_r;
  logic             realloc;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) freed_before_r <= '0;
    else freed_before_r <= freed_before_r | freeing;
  end

  assign realloc = (alloc_fabric && freed_before_r[alloc_fabric_idx])
      || (alloc_new && freed_before_r[alloc_new_idx]);

  // allocations take free entries, two in one cycle take two, frees take held ones, the
  // count follows, and the conflict unit hears a free only for an entry it holds
  logic alloc_ok;
  logic free_ok;
  logic count_ok;
  logic freed_held;

  always_comb begin
    alloc_ok = !(alloc_fabric && busy_r[alloc_fabric_idx])
        && !(alloc_new && busy_r[alloc_new_idx])
        && !(alloc_fabric && alloc_new && (alloc_fabric_idx == alloc_new_idx));
    free_ok = (freeing & ~busy_r) == '0;
    count_ok = 32'(busy) == $countones(busy_r);
    freed_held = (freed & ~cfl_held_r) == '0;
  end

`ifdef VERILATOR
  m_env :
  assume property (@(posedge i_clk) env_ok);

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!checking_r || !i_rst_n) alloc_ok);
  a_free_live :
  assert property (@(posedge i_clk) disable iff (!checking_r || !i_rst_n) free_ok);
  a_count :
  assert property (@(posedge i_clk) disable iff (!checking_r || !i_rst_n) count_ok);
  a_freed_held :
  assert property (@(posedge i_clk) disable iff (!checking_r || !i_rst_n) freed_held);
  a_joined_kept :
  assert property (@(posedge i_clk) disable iff (!checking_r || !i_rst_n) !joined_lost);
`else
  always_comb assume (env_ok);

  always_ff @(posedge i_clk) begin
    if (checking_r && i_rst_n) begin
      a_alloc_free : assert (alloc_ok);
      a_free_live : assert (free_ok);
      a_count : assert (count_ok);
      a_freed_held : assert (freed_held);
      a_joined_kept : assert (!joined_lost);
      c_free : cover (freeing != '0);
      c_freed : cover (freed != '0);
      c_two_allocations : cover (alloc_fabric && alloc_new);
      c_realloc : cover (realloc);
      c_joined : cover (joined);
      c_join_at_result : cover (join_at_result);
    end
  end
`endif

endmodule
