module dcb_fab_in
  import dcb_pkg::*;
#(
    parameter int unsigned LINE_W = LINE_MAX_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // fabric side
    input  logic                    i_req_valid,
    output logic                    o_req_ready,
    input  logic [FAB_REQ_OP_W-1:0] i_req_opcode,
    input  logic [    FAB_ID_W-1:0] i_req_id,
    input  logic [      LINE_W-1:0] i_req_addr,
    input  logic                    i_snp_valid,
    output logic                    o_snp_ready,
    input  logic [FAB_SNP_OP_W-1:0] i_snp_opcode,
    input  logic [    FAB_ID_W-1:0] i_snp_id,
    input  logic [      LINE_W-1:0] i_snp_addr,
    input  logic                    i_rsp_valid,
    output logic                    o_rsp_ready,
    input  logic [FAB_RSP_OP_W-1:0] i_rsp_opcode,
    input  logic [    FAB_ID_W-1:0] i_rsp_id,
    input  logic [    FAB_ID_W-1:0] i_rsp_idx,
    input  logic                    i_dat_valid,
    output logic                    o_dat_ready,
    input  logic [    DAT_OP_W-1:0] i_dat_opcode,
    input  logic [    FAB_ID_W-1:0] i_dat_id,
    input  logic [    FAB_ID_W-1:0] i_dat_idx,
    input  logic [    POISON_W-1:0] i_dat_poison,
    input  logic [      DATA_W-1:0] i_dat_data,

    // unit side
    output logic     o_req_valid,
    input  logic     i_req_ready,
    output fab_req_t o_req,
    output logic     o_snp_valid,
    input  logic     i_snp_ready,
    output fab_snp_t o_snp,
    output logic     o_rsp_out_valid,
    input  logic     i_rsp_out_ready,
    output fab_rsp_t o_rsp_out,
    output logic     o_rsp_in_valid,
    input  logic     i_rsp_in_ready,
    output fab_rsp_t o_rsp_in,
    output logic     o_rsp_snp_valid,
    input  logic     i_rsp_snp_ready,
    output fab_rsp_t o_rsp_snp,
    output logic     o_dat_out_valid,
    input  logic     i_dat_out_ready,
    output fab_dat_t o_dat_out,
    output logic     o_dat_in_valid,
    input  logic     i_dat_in_ready,
    output fab_dat_t o_dat_in,
    output logic     o_dat_snp_valid,
    input  logic     i_dat_snp_ready,
    output fab_dat_t o_dat_snp
);

  localparam int unsigned NUM_DEST = 3;
  localparam int unsigned DEST_OUT = 0;
  localparam int unsigned DEST_IN = 1;
  localparam int unsigned DEST_SNP = 2;

  fab_req_t req_in;
  fab_snp_t snp_in;
  fab_rsp_t rsp_in;
  fab_dat_t dat_in;

  assign req_in = '{
          opcode: fab_req_op_e'(i_req_opcode),
          id: i_req_id,
          addr: LINE_MAX_W'(i_req_addr)
      };
  assign snp_in = '{
          opcode: fab_snp_op_e'(i_snp_opcode),
          id: i_snp_id,
          addr: LINE_MAX_W'(i_snp_addr)
      };
  assign rsp_in = '{opcode: fab_rsp_op_e'(i_rsp_opcode), id: i_rsp_id, idx: i_rsp_idx};
  assign dat_in = '{
          opcode: dat_op_e'(i_dat_opcode),
          id: i_dat_id,
          idx: i_dat_idx,
          poison: i_dat_poison,
          data: i_dat_data
      };

  // Requests are registered in the outbound tracker, which also marks the
  // WriteBacks waiting there whose data a far snoop took.
  assign o_req_valid = i_req_valid;
  assign o_req_ready = i_rst_n && i_req_ready;
  assign o_req = req_in;

  // input registers
  dcb_skid #(
      .WIDTH($bits(fab_snp_t))
  ) u_snp_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_snp_valid),
      .o_ready(o_snp_ready),
      .i_data (snp_in),
      .o_valid(o_snp_valid),
      .i_ready(i_snp_ready),
      .o_data (o_snp)
  );

  // route by the bridge id unit ahead of the registers, so one stalled unit
  // never holds responses or data meant for another
  bid_unit_e rsp_unit;
  bid_unit_e dat_unit;
  logic [NUM_DEST-1:0] rsp_sel;
  logic [NUM_DEST-1:0] dat_sel;
  logic [NUM_DEST-1:0] rsp_dest_ready;
  logic [NUM_DEST-1:0] dat_dest_ready;
  logic [NUM_DEST-1:0] rsp_dest_valid;
  logic [NUM_DEST-1:0] dat_dest_valid;
  fab_rsp_t [NUM_DEST-1:0] rsp_dest;
  fab_dat_t [NUM_DEST-1:0] dat_dest;
  logic [NUM_DEST-1:0] rsp_dest_accept;
  logic [NUM_DEST-1:0] dat_dest_accept;

  assign rsp_unit = bid_unit_e'(i_rsp_id[FAB_ID_W-1-:2]);
  assign dat_unit = bid_unit_e'(i_dat_id[FAB_ID_W-1-:2]);

  assign rsp_sel[DEST_OUT] = (rsp_unit == BID_OUT) || (rsp_unit == BID_ACK);
  assign rsp_sel[DEST_IN] = rsp_unit == BID_IN;
  assign rsp_sel[DEST_SNP] = rsp_unit == BID_SNP;
  assign dat_sel[DEST_OUT] = (dat_unit == BID_OUT) || (dat_unit == BID_ACK);
  assign dat_sel[DEST_IN] = dat_unit == BID_IN;
  assign dat_sel[DEST_SNP] = dat_unit == BID_SNP;

  assign o_rsp_ready = |(rsp_sel & rsp_dest_ready);
  assign o_dat_ready = |(dat_sel & dat_dest_ready);

  for (genvar d = 0; d < NUM_DEST; d++) begin : g_dest
    dcb_skid #(
        .WIDTH($bits(fab_rsp_t))
    ) u_rsp_skid (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_rsp_valid && rsp_sel[d]),
        .o_ready(rsp_dest_ready[d]),
        .i_data (rsp_in),
        .o_valid(rsp_dest_valid[d]),
        .i_ready(rsp_dest_accept[d]),
        .o_data (rsp_dest[d])
    );

    dcb_skid #(
        .WIDTH($bits(fab_dat_t))
    ) u_dat_skid (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_dat_valid && dat_sel[d]),
        .o_ready(dat_dest_ready[d]),
        .i_data (dat_in),
        .o_valid(dat_dest_valid[d]),
        .i_ready(dat_dest_accept[d]),
        .o_data (dat_dest[d])
    );
  end

  assign o_rsp_out_valid = rsp_dest_valid[DEST_OUT];
  assign o_rsp_in_valid = rsp_dest_valid[DEST_IN];
  assign o_rsp_snp_valid = rsp_dest_valid[DEST_SNP];
  assign o_rsp_out = rsp_dest[DEST_OUT];
  assign o_rsp_in = rsp_dest[DEST_IN];
  assign o_rsp_snp = rsp_dest[DEST_SNP];
  assign rsp_dest_accept = {i_rsp_snp_ready, i_rsp_in_ready, i_rsp_out_ready};

  assign o_dat_out_valid = dat_dest_valid[DEST_OUT];
  assign o_dat_in_valid = dat_dest_valid[DEST_IN];
  assign o_dat_snp_valid = dat_dest_valid[DEST_SNP];
  assign o_dat_out = dat_dest[DEST_OUT];
  assign o_dat_in = dat_dest[DEST_IN];
  assign o_dat_snp = dat_dest[DEST_SNP];
  assign dat_dest_accept = {i_dat_snp_ready, i_dat_in_ready, i_dat_out_ready};

  // assertions
  property p_in_stable(logic valid, logic ready, logic [DATA_W+63:0] payload);
    @(posedge i_clk) disable iff (!i_rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  property p_ready_low_in_reset;
    @(posedge i_clk) !i_rst_n |-> !o_req_ready && !o_snp_ready && !o_rsp_ready && !o_dat_ready;
  endproperty

  a_rsp_in_stable :
  assume property (p_in_stable(i_rsp_valid, o_rsp_ready, (DATA_W + 64)'(rsp_in)));
  a_dat_in_stable :
  assume property (p_in_stable(i_dat_valid, o_dat_ready, (DATA_W + 64)'(dat_in)));
  a_ready_low_in_reset :
  assert property (p_ready_low_in_reset);

endmodule
