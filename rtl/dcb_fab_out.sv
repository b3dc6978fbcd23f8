module dcb_fab_out
  import dcb_pkg::*;
#(
    parameter int unsigned LINE_W = LINE_MAX_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // unit side
    input  logic     i_in_req_valid,
    output logic     o_in_req_ready,
    input  fab_req_t i_in_req,
    input  logic     i_snp_req_valid,
    output logic     o_snp_req_ready,
    input  fab_req_t i_snp_req,
    input  logic     i_in_snp_valid,
    output logic     o_in_snp_ready,
    input  fab_snp_t i_in_snp,
    input  logic     i_out_rsp_valid,
    output logic     o_out_rsp_ready,
    input  fab_rsp_t i_out_rsp,
    input  logic     i_in_rsp_valid,
    output logic     o_in_rsp_ready,
    input  fab_rsp_t i_in_rsp,
    input  logic     i_snp_rsp_valid,
    output logic     o_snp_rsp_ready,
    input  fab_rsp_t i_snp_rsp,
    input  logic     i_out_dat_valid,
    output logic     o_out_dat_ready,
    input  fab_dat_t i_out_dat,
    input  logic     i_in_dat_valid,
    output logic     o_in_dat_ready,
    input  fab_dat_t i_in_dat,
    input  logic     i_snp_dat_valid,
    output logic     o_snp_dat_ready,
    input  fab_dat_t i_snp_dat,

    // fabric side
    output logic                    o_req_valid,
    input  logic                    i_req_ready,
    output logic [FAB_REQ_OP_W-1:0] o_req_opcode,
    output logic [    FAB_ID_W-1:0] o_req_id,
    output logic [      LINE_W-1:0] o_req_addr,
    output logic                    o_snp_valid,
    input  logic                    i_snp_ready,
    output logic [FAB_SNP_OP_W-1:0] o_snp_opcode,
    output logic [    FAB_ID_W-1:0] o_snp_id,
    output logic [      LINE_W-1:0] o_snp_addr,
    output logic                    o_rsp_valid,
    input  logic                    i_rsp_ready,
    output logic [FAB_RSP_OP_W-1:0] o_rsp_opcode,
    output logic [    FAB_ID_W-1:0] o_rsp_id,
    output logic [    FAB_ID_W-1:0] o_rsp_idx,
    output logic                    o_dat_valid,
    input  logic                    i_dat_ready,
    output logic [    DAT_OP_W-1:0] o_dat_opcode,
    output logic [    FAB_ID_W-1:0] o_dat_id,
    output logic [    FAB_ID_W-1:0] o_dat_idx,
    output logic [    POISON_W-1:0] o_dat_poison,
    output logic [      DATA_W-1:0] o_dat_data
);

  localparam int unsigned NUM_REQ_SRC = 2;
  localparam int unsigned NUM_RSP_SRC = 3;
  localparam int unsigned NUM_DAT_SRC = 3;

  // request channel
  fab_req_t req_reg;

  dcb_fab_out_merge #(
      .SOURCES(NUM_REQ_SRC),
      .WIDTH  ($bits(fab_req_t))
  ) u_req_merge (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid({i_snp_req_valid, i_in_req_valid}),
      .o_ready({o_snp_req_ready, o_in_req_ready}),
      .i_data ({i_snp_req, i_in_req}),
      .o_valid(o_req_valid),
      .i_ready(i_req_ready),
      .o_data (req_reg)
  );

  assign o_req_opcode = req_reg.opcode;
  assign o_req_id = req_reg.id;
  assign o_req_addr = req_reg.addr[LINE_W-1:0];

  // snoop channel
  fab_snp_t snp_reg;

  dcb_skid #(
      .WIDTH($bits(fab_snp_t))
  ) u_snp_reg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_in_snp_valid),
      .o_ready(o_in_snp_ready),
      .i_data (i_in_snp),
      .o_valid(o_snp_valid),
      .i_ready(i_snp_ready),
      .o_data (snp_reg)
  );

  assign o_snp_opcode = snp_reg.opcode;
  assign o_snp_id = snp_reg.id;
  assign o_snp_addr = snp_reg.addr[LINE_W-1:0];

  // response channel
  fab_rsp_t rsp_reg;

  dcb_fab_out_merge #(
      .SOURCES(NUM_RSP_SRC),
      .WIDTH  ($bits(fab_rsp_t))
  ) u_rsp_merge (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid({i_snp_rsp_valid, i_in_rsp_valid, i_out_rsp_valid}),
      .o_ready({o_snp_rsp_ready, o_in_rsp_ready, o_out_rsp_ready}),
      .i_data ({i_snp_rsp, i_in_rsp, i_out_rsp}),
      .o_valid(o_rsp_valid),
      .i_ready(i_rsp_ready),
      .o_data (rsp_reg)
  );

  assign o_rsp_opcode = rsp_reg.opcode;
  assign o_rsp_id = rsp_reg.id;
  assign o_rsp_idx = rsp_reg.idx;

  // data channel
  fab_dat_t dat_reg;

  dcb_fab_out_merge #(
      .SOURCES(NUM_DAT_SRC),
      .WIDTH  ($bits(fab_dat_t))
  ) u_dat_merge (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid({i_snp_dat_valid, i_in_dat_valid, i_out_dat_valid}),
      .o_ready({o_snp_dat_ready, o_in_dat_ready, o_out_dat_ready}),
      .i_data ({i_snp_dat, i_in_dat, i_out_dat}),
      .o_valid(o_dat_valid),
      .i_ready(i_dat_ready),
      .o_data (dat_reg)
  );

  assign o_dat_opcode = dat_reg.opcode;
  assign o_dat_id = dat_reg.id;
  assign o_dat_idx = dat_reg.idx;
  assign o_dat_poison = dat_reg.poison;
  assign o_dat_data = dat_reg.data;

  // assertions
  property p_src_stable(logic valid, logic ready, logic [DATA_W+63:0] payload);
    @(posedge i_clk) disable iff (!i_rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_out_dat_stable :
  assert property (p_src_stable(i_out_dat_valid, o_out_dat_ready, (DATA_W + 64)'(i_out_dat)));
  a_in_dat_stable :
  assert property (p_src_stable(i_in_dat_valid, o_in_dat_ready, (DATA_W + 64)'(i_in_dat)));
  a_out_rsp_stable :
  assert property (p_src_stable(i_out_rsp_valid, o_out_rsp_ready, (DATA_W + 64)'(i_out_rsp)));
  a_in_rsp_stable :
  assert property (p_src_stable(i_in_rsp_valid, o_in_rsp_ready, (DATA_W + 64)'(i_in_rsp)));
  a_in_req_stable :
  assert property (p_src_stable(i_in_req_valid, o_in_req_ready, (DATA_W + 64)'(i_in_req)));

endmodule
