module tb_link_rx;
  import dcb_pkg::*;

  localparam int unsigned CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic link_up = 1'b0;
  logic flush = 1'b0;
  pool_cfg_t pool_cfg;
  logic [6:0] ready;

  // a transmitter of this design feeds the receiver, and the link flags, flips or drops flits
  logic tx_valid;
  logic [FLIT_W-1:0] tx_flit;
  logic rx_valid;
  logic [FLIT_W-1:0] rx_flit;
  logic rx_err;
  logic [2:0] msg_valid;
  msg_hdr_t [2:0] msg;
  logic [1:0] dat_valid;
  tx_dat_t [1:0] dat;

  dcb_link_tx u_tx (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_link_up      (link_up),
      .i_drain        (1'b0),
      .o_idle         (),
      .i_tick         (1'b0),
      .i_tick_count   (8'd16),
      .o_flit_valid   (tx_valid),
      .o_flit         (tx_flit),
      .i_crd_ret      (u_props.crd_ret),
      .i_pool_cfg     (pool_cfg),
      .i_req_valid    (msg_valid[0]),
      .o_req_ready    (),
      .i_req          (msg[0]),
      .i_req_check    ('0),
      .o_req_report   (),
      .i_snp_valid    (msg_valid[1]),
      .o_snp_ready    (),
      .i_snp          (msg[1]),
      .i_rsp_valid    (msg_valid[2]),
      .o_rsp_ready    (),
      .i_rsp          (msg[2]),
      .i_dat_out_valid(dat_valid[0]),
      .o_dat_out_ready(),
      .i_dat_out      (dat[0]),
      .i_dat_in_valid (dat_valid[1]),
      .o_dat_in_ready (),
      .i_dat_in       (dat[1]),
      .o_sent_valid   (),
      .o_sent         (),
      .o_err_valid    (),
      .o_err          ()
  );

  dcb_link_rx_props u_props (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_link_up   (link_up),
      .i_flush     (flush),
      .i_flit_valid(rx_valid),
      .i_flit      (rx_flit),
      .i_flit_err  (rx_err),
      .i_pool_cfg  (pool_cfg),
      .i_ready     (ready)
  );

  always #5 clk = !clk;

  int parsed_count = 0;
  int returned_count = 0;

  always @(posedge clk) begin
    if (u_props.parsed_any != '0) parsed_count++;
    if (u_props.crd_ret != '0) returned_count++;
  end

  logic [2:0] msg_fired;
  logic [1:0] dat_fired;

  always @(posedge clk) begin
    msg_fired[0] <= msg_valid[0] && u_tx.o_req_ready;
    msg_fired[1] <= msg_valid[1] && u_tx.o_snp_ready;
    msg_fired[2] <= msg_valid[2] && u_tx.o_rsp_ready;
    dat_fired[0] <= dat_valid[0] && u_tx.o_dat_out_ready;
    dat_fired[1] <= dat_valid[1] && u_tx.o_dat_in_ready;
  end

  always_comb begin
    rx_valid = tx_valid;
    rx_flit = tx_flit;
    rx_err = 1'b0;
    if ($urandom_range(199) == 0) rx_flit[$urandom_range(FLIT_W - 1)] = !rx_flit[$urandom_range(FLIT_W - 1)];
    if ($urandom_range(199) == 0) rx_err = 1'b1;
    if ($urandom_range(299) == 0) rx_valid = 1'b0;
  end

  initial begin
    pool_cfg = POOL_CFG_DEFAULT;
    pool_cfg.req_floor = 2;
    pool_cfg.snp_floor = 1;
    pool_cfg.rsp_floor = 3;
    pool_cfg.far_req_floor = 2;
    pool_cfg.far_snp_floor = 1;
    pool_cfg.far_rsp_floor = 3;
    pool_cfg.far_shared = POOL_CNT_W'(HDR_POOL_DEPTH - 6);
    ready = '0;
    msg_valid = '0;
    msg = '0;
    dat_valid = '0;
    dat = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    link_up = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if ($urandom_range(1999) == 0) link_up = !link_up;
      if (!link_up && ($urandom_range(99) == 0)) link_up = 1'b1;
      // a drain takes the link down on both sides
      flush = $urandom_range(2999) == 0;
      if (flush) link_up = 1'b0;
      if (cycle == CYCLES / 2) rst_n = 1'b0;
      if (cycle == CYCLES / 2 + 2) rst_n = 1'b1;
      ready = 7'($urandom) | 7'($urandom);
      for (int c = 0; c < 3; c++) begin
        if (msg_valid[c] && !msg_fired[c] && rst_n) continue;
        msg_valid[c] = $urandom_range(1) == 1;
        msg[c] = msg_hdr_t'({$urandom, $urandom});
        case (c)
          0: msg[c].opcode = LOP_READ_SHARED;
          1: msg[c].opcode = LOP_SNP_UNIQUE;
          default: msg[c].opcode = ($urandom_range(1) == 0) ? LOP_COMP : LOP_SNP_RESP_I;
        endcase
      end
      for (int d = 0; d < 2; d++) begin
        if (dat_valid[d] && !dat_fired[d] && rst_n) continue;
        dat_valid[d] = $urandom_range(1) == 0;
        dat[d].hdr = dat_hdr_t'($urandom);
        dat[d].hdr.opcode = (d == 0) ? DAT_WRITE_DATA : DAT_COMP_DATA_S;
        dat[d].handle = handle_t'($urandom);
        dat[d].data = {16{$urandom}};
      end
    end
    $display("tb_link_rx: %0d cycles, %0d with messages parsed, %0d with credits returned, no assertion failed", CYCLES, parsed_count, returned_count);
    $finish;
  end

endmodule
