`timescale 1ns / 10ps
module tb_gl_reset;

  // port widths of the netlist, which carries no package
  localparam int LINE_W = 46;
  localparam int FAB_ID_W = 10;
  localparam int FAB_REQ_OP_W = 2;
  localparam int FAB_SNP_OP_W = 1;
  localparam int FAB_RSP_OP_W = 3;
  localparam int DAT_OP_W = 3;
  localparam int POISON_W = 2;
  localparam int DATA_W = 512;
  localparam int FLIT_W = 512;
  localparam int CRD_RET_W = 15;

  localparam int CONTROL_W = 4 + 4 + 2 + CRD_RET_W + 1 + 32 + 3;
  localparam int RESET_CYCLES = 8;
  localparam int RUN_CYCLES = 64;

  logic clk;
  logic rst_n;

  // inputs held idle
  logic in_valid;
  logic out_ready;
  logic [LINE_W-1:0] addr;
  logic [FAB_ID_W-1:0] id;
  logic [DATA_W-1:0] data;
  logic [FLIT_W-1:0] flit;
  logic [CRD_RET_W-1:0] crd;
  logic link_up;
  logic flush_done;

  // control outputs
  logic req_in_ready;
  logic snp_in_ready;
  logic rsp_in_ready;
  logic dat_in_ready;
  logic req_out_valid;
  logic snp_out_valid;
  logic rsp_out_valid;
  logic dat_out_valid;
  logic flush_req;
  logic link_tx_valid;
  logic [CRD_RET_W-1:0] crd_ret;
  logic link_en;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;

  // data outputs
  logic [FAB_REQ_OP_W-1:0] req_out_opcode;
  logic [FAB_ID_W-1:0] req_out_id;
  logic [LINE_W-1:0] req_out_addr;
  logic [FAB_SNP_OP_W-1:0] snp_out_opcode;
  logic [FAB_ID_W-1:0] snp_out_id;
  logic [LINE_W-1:0] snp_out_addr;
  logic [FAB_RSP_OP_W-1:0] rsp_out_opcode;
  logic [FAB_ID_W-1:0] rsp_out_id;
  logic [FAB_ID_W-1:0] rsp_out_idx;
  logic [DAT_OP_W-1:0] dat_out_opcode;
  logic [FAB_ID_W-1:0] dat_out_id;
  logic [FAB_ID_W-1:0] dat_out_idx;
  logic [POISON_W-1:0] dat_out_poison;
  logic [DATA_W-1:0] dat_out_data;
  logic [FLIT_W-1:0] link_tx_flit;

  dcb_top u_bridge (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_req_in_valid  (in_valid),
      .o_req_in_ready  (req_in_ready),
      .i_req_in_opcode (FAB_REQ_OP_W'(0)),
      .i_req_in_id     (id),
      .i_req_in_addr   (addr),
      .i_snp_in_valid  (in_valid),
      .o_snp_in_ready  (snp_in_ready),
      .i_snp_in_opcode (FAB_SNP_OP_W'(0)),
      .i_snp_in_id     (id),
      .i_snp_in_addr   (addr),
      .i_rsp_in_valid  (in_valid),
      .o_rsp_in_ready  (rsp_in_ready),
      .i_rsp_in_opcode (FAB_RSP_OP_W'(0)),
      .i_rsp_in_id     (id),
      .i_rsp_in_idx    (id),
      .i_dat_in_valid  (in_valid),
      .o_dat_in_ready  (dat_in_ready),
      .i_dat_in_opcode (DAT_OP_W'(0)),
      .i_dat_in_id     (id),
      .i_dat_in_idx    (id),
      .i_dat_in_poison (POISON_W'(0)),
      .i_dat_in_data   (data),
      .o_req_out_valid (req_out_valid),
      .i_req_out_ready (out_ready),
      .o_req_out_opcode(req_out_opcode),
      .o_req_out_id    (req_out_id),
      .o_req_out_addr  (req_out_addr),
      .o_snp_out_valid (snp_out_valid),
      .i_snp_out_ready (out_ready),
      .o_snp_out_opcode(snp_out_opcode),
      .o_snp_out_id    (snp_out_id),
      .o_snp_out_addr  (snp_out_addr),
      .o_rsp_out_valid (rsp_out_valid),
      .i_rsp_out_ready (out_ready),
      .o_rsp_out_opcode(rsp_out_opcode),
      .o_rsp_out_id    (rsp_out_id),
      .o_rsp_out_idx   (rsp_out_idx),
      .o_dat_out_valid (dat_out_valid),
      .i_dat_out_ready (out_ready),
      .o_dat_out_opcode(dat_out_opcode),
      .o_dat_out_id    (dat_out_id),
      .o_dat_out_idx   (dat_out_idx),
      .o_dat_out_poison(dat_out_poison),
      .o_dat_out_data  (dat_out_data),
      .o_flush_req     (flush_req),
      .i_flush_done    (flush_done),
      .o_link_tx_valid (link_tx_valid),
      .o_link_tx_flit  (link_tx_flit),
      .i_link_rx_valid (in_valid),
      .i_link_rx_flit  (flit),
      .i_link_rx_err   (in_valid),
      .o_link_crd_ret  (crd_ret),
      .i_link_crd_ret  (crd),
      .i_link_up       (link_up),
      .o_link_en       (link_en),
      .i_apb_psel      (in_valid),
      .i_apb_penable   (in_valid),
      .i_apb_pwrite    (in_valid),
      .i_apb_paddr     (12'h0),
      .i_apb_pwdata    (32'h0),
      .o_apb_prdata    (apb_prdata),
      .o_apb_pready    (apb_pready),
      .o_apb_pslverr   (apb_pslverr),
      .o_irq           (irq)
  );

  logic [CONTROL_W-1:0] control;
  logic [CONTROL_W-1:0] control_reset;

  assign control = {
    req_in_ready,
    snp_in_ready,
    rsp_in_ready,
    dat_in_ready,
    req_out_valid,
    snp_out_valid,
    rsp_out_valid,
    dat_out_valid,
    flush_req,
    link_tx_valid,
    crd_ret,
    link_en,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    irq
  };

  // every bit of control is low during reset, as specified
  assign control_reset = '0;

  int errors;

  task automatic report(input string phase, input int cycle);
    errors++;
    if (errors <= 10) begin
      $display("%s cycle %0d: control outputs %b", phase, cycle, control);
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    errors = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b1;
    addr = '0;
    id = '0;
    data = '0;
    flit = '0;
    crd = '0;
    link_up = 1'b0;
    flush_done = 1'b0;

    // reset values from the second edge on
    @(posedge clk);
    for (int cycle = 1; cycle < RESET_CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      if (control !== control_reset) report("reset", cycle);
    end
    rst_n = 1'b1;

    // known values after reset
    for (int cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      #1;
      if ($isunknown(control)) report("run", cycle);
      @(posedge clk);
    end

    if (errors == 0) begin
      $display("gl-x: pass, every control output known after %0d reset cycles", RESET_CYCLES);
    end else begin
      $display("gl-x: FAIL, %0d cycles with unknown or wrong control outputs", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
