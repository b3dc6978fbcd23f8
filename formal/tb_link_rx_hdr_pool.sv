module tb_link_rx_hdr_pool;
  import dcb_pkg::*;

  localparam int unsigned NUM_TYPES = NUM_HDR_CLASSES + 1;
  localparam int unsigned MSG_W = $bits(msg_hdr_t);
  localparam int unsigned CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic link_up = 1'b0;
  pool_cnt_t [NUM_TYPES-1:0] cap;
  logic [NUM_SLOTS-1:0] msg_valid;
  msg_hdr_t [NUM_SLOTS-1:0] msg;
  logic [FLIT_NUM_W-1:0] flit_num;
  logic [3:0] ready;

  dcb_link_rx_hdr_pool_props u_props (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_link_up      (link_up),
      .i_cap          (cap),
      .i_msg_valid    (msg_valid),
      .i_msg          (msg),
      .i_flit_num     (flit_num),
      .i_req_ready    (ready[0]),
      .i_snp_ready    (ready[1]),
      .i_rsp_out_ready(ready[2]),
      .i_rsp_snp_ready(ready[3]),
      .i_watch        ('0)
  );

  always #5 clk = !clk;

  int admit_count = 0;
  int release_count = 0;

  always @(posedge clk) begin
    admit_count += $countones(u_props.admit);
    release_count += $countones(u_props.accept);
  end

  initial begin
    cap = '{default: '0};
    cap[CRD_REQ] = 1;
    cap[CRD_SNP] = 2;
    cap[CRD_RSP] = 1;
    cap[CRD_SHARED] = 3;
    msg_valid = '0;
    msg = '0;
    flit_num = '0;
    ready = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if ($urandom_range(99) < 2) link_up = !link_up;
      if (!rst_n) begin
        cap[CRD_REQ] = pool_cnt_t'($urandom_range(2, 1));
        cap[CRD_SNP] = pool_cnt_t'($urandom_range(2, 1));
        cap[CRD_RSP] = pool_cnt_t'($urandom_range(2, 1));
        cap[CRD_SHARED] = pool_cnt_t'($urandom_range(8 - cap[0] - cap[1] - cap[2]));
      end
      if (cycle == CYCLES / 2) rst_n = 1'b0;
      if (cycle == CYCLES / 2 + 2) rst_n = 1'b1;
      for (int k = 0; k < NUM_SLOTS; k++) begin
        msg_valid[k] = $urandom_range(1) == 1;
        msg[k] = msg_hdr_t'({$urandom, $urandom});
        msg[k].opcode = link_op_e'({2'($urandom_range(2)), 3'($urandom)});
      end
      flit_num = flit_num + 1'b1;
      ready = 4'($urandom);
    end
    $display("tb_link_rx_hdr_pool: %0d cycles, %0d admitted, %0d released, no assertion failed", CYCLES, admit_count, release_count);
    $finish;
  end

endmodule
