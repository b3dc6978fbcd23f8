module dcb_link_rx_check
  import dcb_pkg::*;
#(
    localparam int unsigned SUM_W = 5
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_up,

    // raw link flits
    input logic              i_flit_valid,
    input logic [FLIT_W-1:0] i_flit,
    input logic              i_flit_err,

    // flit with its checks, two cycles later
    output logic                       o_valid,
    output logic                       o_err,
    output hdr_flit_t                  o_hdr,
    output line_data_t                 o_data,
    output logic                       o_sync_ok,
    output logic                       o_ctrl_ok,
    output logic       [NUM_SLOTS-1:0] o_slot_ok,
    output logic                       o_any_slot_ok,
    output logic                       o_group_ok,
    output logic                       o_strict,
    output logic       [  CHECK_W-1:0] o_check,
    output logic       [    SUM_W-1:0] o_sum
);

  localparam int unsigned SLOTS_W = NUM_SLOTS * SLOT_W;
  localparam logic [FLIT_W-1:0] SEED_MASK = scramble_mask(SCRAMBLE_SEED);

  // input register
  logic              in_valid_r;
  logic              in_err_r;
  logic [FLIT_W-1:0] in_flit_r;
  logic [FLIT_W-1:0] mask_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      in_err_r   <= 1'b0;
    end else begin
      in_valid_r <= i_flit_valid && i_link_up;
      in_err_r   <= i_flit_err && i_flit_valid && i_link_up;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_flit_valid) in_flit_r <= i_flit;
  end

  // field checks
  hdr_flit_t                               hdr;
  line_data_t                              data;
  logic       [  SLOTS_W-1:0]              group_body;
  logic       [NUM_SLOTS-1:0]              is_full;
  logic       [NUM_SLOTS-1:0]              is_compact;
  logic       [NUM_SLOTS-1:0]              slot_ok;
  logic                                    sync_ok;
  logic                                    ctrl_ok;
  logic                                    group_ok;
  logic                                    count_ok;
  logic                                    strict;
  logic       [    SUM_W-1:0]              sum;
  logic       [  CRC24_W-1:0]              ctrl_crc;
  logic       [  CRC24_W-1:0]              group_crc;
  logic       [NUM_SLOTS-1:0][CRC16_W-1:0] slot_crc;
  logic       [  CHECK_W-1:0]              check;

  assign hdr  = hdr_flit_t'(in_flit_r);
  assign data = in_flit_r ^ mask_r;

  always_comb begin
    group_body = '0;
    sum = '0;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      is_full[i] = (hdr.ctrl.slot_fmt[i] == SLOT_FULL);
      is_compact[i] = (hdr.ctrl.slot_fmt[i] == SLOT_COMPACT);
      slot_ok[i] = (slot_crc[i] == hdr.slot[i][SLOT_W-1-:CRC16_W]);
      if (is_compact[i]) begin
        group_body[i*SLOT_W+:SLOT_W] = hdr.slot[i];
        sum = sum + SUM_W'(hdr.slot[i][5:3]);
      end
    end
  end

  for (genvar i = 0; i < NUM_SLOTS; i++) begin : g_slot_crc
    dcb_crc #(
        .DATA_W(FULL_BODY_W),
        .CRC_W (CRC16_W),
        .POLY  (CRC16_POLY),
        .INIT  (CRC16_INIT)
    ) u_crc (
        .i_data(hdr.slot[i][FULL_BODY_W-1:0]),
        .o_crc (slot_crc[i])
    );
  end

  dcb_crc #(
      .DATA_W(CTRL_BODY_W),
      .CRC_W (CRC24_W),
      .POLY  (CRC24_POLY),
      .INIT  (CRC24_INIT)
  ) u_ctrl_crc (
      .i_data(in_flit_r[CTRL_BODY_W-1:0]),
      .o_crc (ctrl_crc)
  );

  dcb_crc #(
      .DATA_W(SLOTS_W),
      .CRC_W (CRC24_W),
      .POLY  (CRC24_POLY),
      .INIT  (CRC24_INIT)
  ) u_group_crc (
      .i_data(group_body),
      .o_crc (group_crc)
  );

  dcb_crc #(
      .DATA_W(DATA_W),
      .CRC_W (CHECK_W),
      .POLY  (CRC7_POLY),
      .INIT  (CRC7_INIT)
  ) u_check (
      .i_data(data),
      .o_crc (check)
  );

  assign sync_ok = (hdr.ctrl.sync == SYNC_PATTERN);
  assign ctrl_ok = (ctrl_crc == hdr.ctrl.ctrl_crc);
  assign group_ok = (is_compact == '0) || (group_crc == hdr.ctrl.group_crc);
  assign count_ok = (SUM_W'(hdr.ctrl.data_count) == sum);
  assign strict = sync_ok && ctrl_ok && (hdr.ctrl.slot_fmt != '0) && ((is_full & ~slot_ok) == '0)
      && group_ok && count_ok;

  // mask of the next flit: a header flit reseeds the scrambler, any other flit advances it
  logic [SCRAMBLE_W-1:0] state;
  logic [SCRAMBLE_W-1:0] seed;
  logic [    FLIT_W-1:0] mask_step;
  logic [    FLIT_W-1:0] mask_seed;
  logic                  is_hdr;

  assign state  = mask_r[FLIT_W-1-:SCRAMBLE_W];
  assign seed   = in_flit_r[SCRAMBLE_W-1:0] ^ SCRAMBLE_SEED;
  assign is_hdr = sync_ok && ctrl_ok;

  dcb_scrambler u_step (
      .i_state(state),
      .o_mask (mask_step)
  );

  dcb_scrambler u_seed (
      .i_state(seed),
      .o_mask (mask_seed)
  );

  // both masks are ready before the header test, which only drives the select
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_up) mask_r <= SEED_MASK;
    else if (in_valid_r) mask_r <= is_hdr ? mask_seed : mask_step;
  end

  // check register
  logic valid_r;
  logic err_r;
  hdr_flit_t hdr_r;
  line_data_t data_r;
  logic sync_ok_r;
  logic ctrl_ok_r;
  logic [NUM_SLOTS-1:0] slot_ok_r;
  logic any_slot_ok_r;
  logic group_ok_r;
  logic strict_r;
  logic [CHECK_W-1:0] check_r;
  logic [SUM_W-1:0] sum_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      err_r   <= 1'b0;
    end else begin
      valid_r <= in_valid_r && i_link_up;
      err_r   <= in_err_r && i_link_up;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_valid_r) begin
      hdr_r         <= hdr;
      data_r        <= data;
      sync_ok_r     <= sync_ok;
      ctrl_ok_r     <= ctrl_ok;
      slot_ok_r     <= slot_ok;
      any_slot_ok_r <= (slot_ok != '0);
      group_ok_r    <= group_ok;
      strict_r      <= strict;
      check_r       <= check;
      sum_r         <= sum;
    end
  end

  assign o_valid = valid_r;
  assign o_err = err_r;
  assign o_hdr = hdr_r;
  assign o_data = data_r;
  assign o_sync_ok = sync_ok_r;
  assign o_ctrl_ok = ctrl_ok_r;
  assign o_slot_ok = slot_ok_r;
  assign o_any_slot_ok = any_slot_ok_r;
  assign o_group_ok = group_ok_r;
  assign o_strict = strict_r;
  assign o_check = check_r;
  assign o_sum = sum_r;

  // assertions
  property p_err_with_valid;
    @(posedge i_clk) disable iff (!i_rst_n) o_err |-> o_valid;
  endproperty

  property p_ctrl_crc;
    @(posedge i_clk) disable iff (!i_rst_n) in_valid_r |-> ctrl_crc == crc24_ctrl(
        in_flit_r[CTRL_BODY_W-1:0]
    );
  endproperty

  property p_group_crc;
    @(posedge i_clk) disable iff (!i_rst_n) in_valid_r |-> group_crc == crc24_group(
        group_body
    );
  endproperty

  property p_slot_crc;
    @(posedge i_clk) disable iff (!i_rst_n) in_valid_r |-> slot_crc[0] == crc16_slot(
        hdr.slot[0][FULL_BODY_W-1:0]
    );
  endproperty

  property p_check;
    @(posedge i_clk) disable iff (!i_rst_n) in_valid_r |-> check == crc7_line(
        data
    );
  endproperty

  property p_mask;
    @(posedge i_clk) disable iff (!i_rst_n) mask_step == scramble_mask(
        state
    ) && mask_seed == scramble_mask(
        seed
    );
  endproperty

  a_err_with_valid :
  assert property (p_err_with_valid);
  a_ctrl_crc :
  assert property (p_ctrl_crc);
  a_group_crc :
  assert property (p_group_crc);
  a_slot_crc :
  assert property (p_slot_crc);
  a_check :
  assert property (p_check);
  a_mask :
  assert property (p_mask);

endmodule
