module dcb_link_tx_out
  import dcb_pkg::*;
#(
    localparam int unsigned COUNT_W = $clog2(NUM_SLOTS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_up,
    input logic i_live,

    // packed header flit
    input logic                          i_hdr_valid,
    input logic                          i_hdr_live,
    input slot_t        [ NUM_SLOTS-1:0] i_hdr_slot,
    input slot_fmt_e    [ NUM_SLOTS-1:0] i_hdr_fmt,
    input logic         [  DCOUNT_W-1:0] i_hdr_count,
    input credit_type_e                  i_hdr_rc_type,
    input logic         [RC_COUNT_W-1:0] i_hdr_rc_base,
    input logic         [  DCOUNT_W-1:0] i_hdr_rc_used,

    // data flit read from the buffer
    input logic       i_rd_valid,
    input logic       i_rd_live,
    input line_data_t i_rd_data,
    input tx_sent_t   i_rd_sent,

    output logic                  o_busy,
    output logic                  o_flit_valid,
    output logic     [FLIT_W-1:0] o_flit,
    output logic                  o_sent_valid,
    output tx_sent_t              o_sent,

    // messages sent per class, REQ, SNP, RSP and DAT
    output logic [NUM_HDR_CLASSES:0][COUNT_W-1:0] o_count
);

  localparam int unsigned SLOTS_W = NUM_SLOTS * SLOT_W;
  localparam logic [FLIT_W-1:0] FIRST_MASK = scramble_mask(SCRAMBLE_SEED);

  // group and control checks
  logic [SLOTS_W-1:0] group_body;
  logic any_compact;
  logic [CRC24_W-1:0] group_crc;
  logic [CRC24_W-1:0] ctrl_crc;
  ctrl_word_t ctrl;

  always_comb begin
    any_compact = 1'b0;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      group_body[i*SLOT_W+:SLOT_W] = (i_hdr_fmt[i] == SLOT_COMPACT) ? i_hdr_slot[i] : '0;
      if (i_hdr_fmt[i] == SLOT_COMPACT) any_compact = 1'b1;
    end
  end

  dcb_crc #(
      .DATA_W(SLOTS_W),
      .CRC_W (CRC24_W),
      .POLY  (CRC24_POLY),
      .INIT  (CRC24_INIT)
  ) u_group_crc (
      .i_data(group_body),
      .o_crc (group_crc)
  );

  always_comb begin
    ctrl = '0;
    ctrl.sync = SYNC_PATTERN;
    ctrl.slot_fmt = i_hdr_fmt;
    ctrl.data_count = i_hdr_count;
    ctrl.rc_type = i_hdr_rc_type;
    ctrl.rc_count = i_hdr_rc_base + RC_COUNT_W'(i_hdr_rc_used);
    ctrl.group_crc = any_compact ? group_crc : '0;
    ctrl.ctrl_crc = ctrl_crc;
  end

  dcb_crc #(
      .DATA_W(CTRL_BODY_W),
      .CRC_W (CRC24_W),
      .POLY  (CRC24_POLY),
      .INIT  (CRC24_INIT)
  ) u_ctrl_crc (
      .i_data(ctrl[CTRL_BODY_W-1:0]),
      .o_crc (ctrl_crc)
  );

  // header stage
  logic crc_valid_r;
  logic crc_live_r;
  hdr_flit_t crc_flit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crc_valid_r <= 1'b0;
      crc_live_r  <= 1'b0;
    end else begin
      crc_valid_r <= i_hdr_valid;
      crc_live_r  <= i_hdr_valid && i_hdr_live && i_live;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_hdr_valid) crc_flit_r <= '{slot: i_hdr_slot, ctrl: ctrl};
  end

  // header messages per class; data messages are counted as their flit leaves
  logic [NUM_HDR_CLASSES:0][COUNT_W-1:0] hdr_count;
  logic [NUM_HDR_CLASSES:0][COUNT_W-1:0] crc_count_r;
  full_slot_t [NUM_SLOTS-1:0] full;

  always_comb begin
    hdr_count = '0;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      full[i] = full_slot_t'(i_hdr_slot[i]);
      if (i_hdr_fmt[i] == SLOT_FULL) begin
        hdr_count[full[i].opcode[LINK_OP_W-1-:2]] = hdr_count[full[i].opcode[LINK_OP_W-1-:2]] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_hdr_valid) crc_count_r <= hdr_count;
  end

  assign o_busy = crc_valid_r;

  // output stage; the packer never lets a header and a data flit meet here
  logic out_valid_r;
  logic out_live_r;
  logic out_live_nxt;
  logic [FLIT_W-1:0] out_flit_r;
  logic [FLIT_W-1:0] mask_r;
  logic sent_valid_r;
  tx_sent_t sent_r;
  logic [NUM_HDR_CLASSES:0][COUNT_W-1:0] out_count_r;

  assign out_live_nxt = (crc_valid_r ? crc_live_r : i_rd_live) && i_live;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      out_live_r   <= 1'b0;
      sent_valid_r <= 1'b0;
      out_count_r  <= '0;
    end else begin
      out_count_r <= '0;
      if (out_live_nxt && crc_valid_r) out_count_r <= crc_count_r;
      else if (out_live_nxt && i_rd_valid) out_count_r[CLS_DAT] <= COUNT_W'(1);
      out_valid_r  <= crc_valid_r || i_rd_valid;
      out_live_r   <= out_live_nxt;
      sent_valid_r <= !crc_valid_r && i_rd_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (crc_valid_r) out_flit_r <= crc_flit_r;
    else if (i_rd_valid) out_flit_r <= i_rd_data ^ mask_r;
    if (!crc_valid_r && i_rd_valid) sent_r <= i_rd_sent;
  end

  // scrambler: reseeded by every header flit sent, advanced by every data flit
  logic [SCRAMBLE_W-1:0] seed;
  logic [    FLIT_W-1:0] mask_step;
  logic [    FLIT_W-1:0] mask_seed;

  assign seed = crc_flit_r.ctrl[SCRAMBLE_W-1:0] ^ SCRAMBLE_SEED;

  dcb_scrambler u_step (
      .i_state(mask_r[FLIT_W-1-:SCRAMBLE_W]),
      .o_mask (mask_step)
  );

  dcb_scrambler u_seed (
      .i_state(seed),
      .o_mask (mask_seed)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_up) begin
      mask_r <= FIRST_MASK;
    end else if (out_live_nxt) begin
      mask_r <= crc_valid_r ? mask_seed : mask_step;
    end
  end

  assign o_flit_valid = out_valid_r && out_live_r && i_link_up;
  assign o_flit = out_flit_r;
  assign o_sent_valid = sent_valid_r;
  assign o_sent = sent_r;
  assign o_count = i_link_up ? out_count_r : '0;

  // assertions
  property p_no_collision;
    @(posedge i_clk) disable iff (!i_rst_n) !(crc_valid_r && i_rd_valid);
  endproperty

  property p_ctrl_crc;
    @(posedge i_clk) disable iff (!i_rst_n) i_hdr_valid |-> ctrl_crc == crc24_ctrl(
        ctrl[CTRL_BODY_W-1:0]
    );
  endproperty

  property p_group_crc;
    @(posedge i_clk) disable iff (!i_rst_n) i_hdr_valid |-> group_crc == crc24_group(
        group_body
    );
  endproperty

  property p_count_matches_groups;
    @(posedge i_clk) disable iff (!i_rst_n) i_hdr_valid |-> 32'(i_hdr_count) == (
        (i_hdr_fmt[0] == SLOT_COMPACT ? 32'(i_hdr_slot[0][5:3]) : 0)
        + (i_hdr_fmt[1] == SLOT_COMPACT ? 32'(i_hdr_slot[1][5:3]) : 0)
        + (i_hdr_fmt[2] == SLOT_COMPACT ? 32'(i_hdr_slot[2][5:3]) : 0)
        + (i_hdr_fmt[3] == SLOT_COMPACT ? 32'(i_hdr_slot[3][5:3]) : 0));
  endproperty

  property p_mask;
    @(posedge i_clk) disable iff (!i_rst_n) mask_step == scramble_mask(
        mask_r[FLIT_W-1-:SCRAMBLE_W]
    ) && mask_seed == scramble_mask(
        seed
    );
  endproperty

  a_no_collision :
  assert property (p_no_collision);
  a_mask :
  assert property (p_mask);
  a_ctrl_crc :
  assert property (p_ctrl_crc);
  a_group_crc :
  assert property (p_group_crc);
  a_count_matches_groups :
  assert property (p_count_matches_groups);

endmodule
