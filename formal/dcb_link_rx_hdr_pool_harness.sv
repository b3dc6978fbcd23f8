module dcb_link_rx_hdr_pool_harness
  import dcb_pkg::*;
#(
    localparam int unsigned DEPTH     = 8,
    localparam int unsigned IDX_W     = $clog2(DEPTH),
    localparam int unsigned CNT_W     = $clog2(DEPTH + 1),
    localparam int unsigned NUM_TYPES = NUM_HDR_CLASSES + 1,
    localparam int unsigned MSG_W     = $bits(msg_hdr_t),
    localparam int unsigned NUM_QUEUES = NUM_HDR_CLASSES + 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_up,

    input logic [NUM_TYPES*POOL_CNT_W-1:0] i_cap,
    input logic [NUM_SLOTS-1:0]            i_msg_valid,
    input logic [NUM_SLOTS*MSG_W-1:0]      i_msg,
    input logic [FLIT_NUM_W-1:0]           i_flit_num,

    input logic i_req_ready,
    input logic i_snp_ready,
    input logic i_rsp_out_ready,
    input logic i_rsp_snp_ready,

    output logic [NUM_SLOTS-1:0]                  o_admit,
    output logic [NUM_SLOTS*IDX_W-1:0]            o_slot_idx,
    output logic [NUM_QUEUES-1:0]                 o_accept,
    output logic [NUM_QUEUES*IDX_W-1:0]           o_out_idx,
    output logic [NUM_QUEUES-1:0]                 o_out_shared,
    output logic [NUM_TYPES*POOL_CNT_W-1:0]       o_room,
    output logic [CNT_W-1:0]                      o_free_count,
    output logic                                  o_init
);

  pool_cnt_t [NUM_TYPES-1:0] cap;
  msg_hdr_t  [NUM_SLOTS-1:0] msg;

  assign cap = i_cap;
  assign msg = i_msg;

  dcb_link_rx_hdr_pool #(
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_link_up      (i_link_up),
      .i_open         (1'b1),
      .i_cap          (cap),
      .i_msg_valid    (i_msg_valid),
      .i_msg          (msg),
      .i_flit_num     (i_flit_num),
      .i_stamp        ('0),
      .o_rsp_out_stamp(),
      .o_rsp_snp_stamp(),
      .o_admit        (),
      .o_overrun      (),
      .o_parsed       (),
      .o_release      (),
      .o_free         (),
      .o_empty        (),
      .o_req_valid    (),
      .i_req_ready    (i_req_ready),
      .o_req          (),
      .o_snp_valid    (),
      .i_snp_ready    (i_snp_ready),
      .o_snp          (),
      .o_rsp_out_valid(),
      .i_rsp_out_ready(i_rsp_out_ready),
      .o_rsp_out      (),
      .o_rsp_snp_valid(),
      .i_rsp_snp_ready(i_rsp_snp_ready),
      .o_rsp_snp      ()
  );

  always_comb begin
    o_admit = u_dut.o_admit;
    o_slot_idx = u_dut.slot_idx;
    o_accept = u_dut.accept;
    o_out_idx = u_dut.out_head_idx;
    for (int q = 0; q < NUM_QUEUES; q++) o_out_shared[q] = u_dut.out_head[q].hdr.shared;
    o_room = u_dut.free_r;
    o_free_count = u_dut.free_count;
    o_init = u_dut.init;
  end

endmodule
