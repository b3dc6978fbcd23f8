module tb_link_tx;
  import dcb_pkg::*;

  localparam int unsigned MSG_W = $bits(msg_hdr_t);
  localparam int unsigned TDAT_W = $bits(tx_dat_t);
  localparam int unsigned CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic link_up = 1'b0;
  logic drain = 1'b0;
  logic log_closed = 1'b0;
  logic tick = 1'b0;
  logic [CRD_RET_W-1:0] crd_ret = '0;
  pool_cfg_t pool_cfg;
  logic [2:0] msg_valid;
  msg_hdr_t [2:0] msg;
  logic [1:0] dat_valid;
  tx_dat_t [1:0] dat;

  dcb_link_tx_props u_props (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_link_up      (link_up),
      .i_drain        (drain),
      .i_log_closed   (log_closed),
      .i_tick         (tick),
      .i_tick_count   (8'd4),
      .i_crd_ret      (crd_ret),
      .i_pool_cfg     (pool_cfg),
      .i_req_valid    (msg_valid[0]),
      .i_req          (msg[0]),
      .i_snp_valid    (msg_valid[1]),
      .i_snp          (msg[1]),
      .i_rsp_valid    (msg_valid[2]),
      .i_rsp          (msg[2]),
      .i_dat_out_valid(dat_valid[0]),
      .i_dat_out      (dat[0]),
      .i_dat_in_valid (dat_valid[1]),
      .i_dat_in       (dat[1])
  );

  always #5 clk = !clk;

  int spend_count = 0;
  int timeout_count = 0;
  int closed_count = 0;

  always @(posedge clk) begin
    if (u_props.used != '0) spend_count++;
    if (u_props.timeout_found) timeout_count++;
    if (u_props.closed_beside_excess_r && u_props.timeout_sent) closed_count++;
  end

  // valid and data hold until the transfer
  logic [2:0] msg_fired;
  logic [1:0] dat_fired;

  always @(posedge clk) begin
    msg_fired[0] <= msg_valid[0] && u_props.u_harness.u_dut.o_req_ready;
    msg_fired[1] <= msg_valid[1] && u_props.u_harness.u_dut.o_snp_ready;
    msg_fired[2] <= msg_valid[2] && u_props.u_harness.u_dut.o_rsp_ready;
    dat_fired[0] <= dat_valid[0] && u_props.u_harness.u_dut.o_dat_out_ready;
    dat_fired[1] <= dat_valid[1] && u_props.u_harness.u_dut.o_dat_in_ready;
  end

  initial begin
    pool_cfg = POOL_CFG_DEFAULT;
    pool_cfg.far_req_floor = 3;
    pool_cfg.far_shared = 5;
    pool_cfg.far_dat = 6;
    msg_valid = '0;
    msg = '0;
    dat_valid = '0;
    dat = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if ($urandom_range(199) == 0) link_up = !link_up;
      drain = $urandom_range(499) == 0;
      if ($urandom_range(99) == 0) log_closed = !log_closed;
      tick = $urandom_range(3) == 0;
      if (cycle == CYCLES / 2) rst_n = 1'b0;
      if (cycle == CYCLES / 2 + 2) rst_n = 1'b1;
      crd_ret = '0;
      if ($urandom_range(7) == 0) begin
        crd_ret[3*$urandom_range(NUM_CREDIT_TYPES - 1)+:3] = 3'($urandom);
      end
      for (int c = 0; c < 3; c++) begin
        if (msg_valid[c] && !msg_fired[c] && rst_n) continue;
        msg_valid[c] = $urandom_range(1) == 1;
        msg[c] = msg_hdr_t'({$urandom, $urandom});
      end
      for (int d = 0; d < 2; d++) begin
        if (dat_valid[d] && !dat_fired[d] && rst_n) continue;
        dat_valid[d] = $urandom_range(2) == 0;
        dat[d].hdr = dat_hdr_t'($urandom);
        dat[d].handle = handle_t'($urandom);
        dat[d].data = {16{$urandom}};
      end
    end
    $display("tb_link_tx: %0d cycles, %0d with credits spent, %0d credit timeouts, %0d %s",
             CYCLES, spend_count, timeout_count, closed_count,
             "timeout records sent at a closed log beside an excess record, no assertion failed");
    $finish;
  end

endmodule
