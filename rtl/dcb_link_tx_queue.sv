module dcb_link_tx_queue
  import dcb_pkg::*;
#(
    parameter  int unsigned DEPTH   = 8,
    parameter  int unsigned STAMP_W = 1,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned CNT_W   = $clog2(DEPTH + 1),
    localparam int unsigned TAKE_W  = $clog2(NUM_SLOTS + 1),
    localparam int unsigned AHEAD   = 2 * NUM_SLOTS
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                   i_push_valid,
    output logic                   o_push_ready,
    input  msg_hdr_t               i_push,
    input  logic     [STAMP_W-1:0] i_push_stamp,

    input logic [TAKE_W-1:0] i_take,
    output logic [NUM_SLOTS-1:0] o_head_valid,
    output slot_t [NUM_SLOTS-1:0] o_head_slot,
    output logic [AHEAD-1:0] o_stamp_valid,
    output logic [AHEAD-1:0][STAMP_W-1:0] o_head_stamp
);

  if ((DEPTH < NUM_SLOTS) || ((DEPTH & (DEPTH - 1)) != 0)) begin : g_depth_check
    $error("send queue depth must be a power of two of at least NUM_SLOTS");
  end

  typedef struct packed {
    slot_t slot;
    logic [STAMP_W-1:0] stamp;
  } entry_t;

  entry_t mem_r[DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [CNT_W-1:0] count_r;
  logic push;
  full_slot_t body;
  logic [CRC16_W-1:0] body_crc;

  // slot image with its check
  always_comb begin
    body = '0;
    body.opcode = i_push.opcode;
    body.shared = 1'b0;
    body.tag = i_push.tag;
    body.gen = i_push.gen;
    body.addr = i_push.addr;
    body.reserved = '0;
    body.crc = body_crc;
  end

  dcb_crc #(
      .DATA_W(FULL_BODY_W),
      .CRC_W (CRC16_W),
      .POLY  (CRC16_POLY),
      .INIT  (CRC16_INIT)
  ) u_slot_crc (
      .i_data(body[FULL_BODY_W-1:0]),
      .o_crc (body_crc)
  );

  assign o_push_ready = i_rst_n && (32'(count_r) < DEPTH);
  assign push = i_push_valid && o_push_ready;

  // The head valids are registered, formed for every take so that the late take
  // only selects. A take never exceeds the count.
  logic [NUM_SLOTS-1:0] head_valid_r;
  logic [NUM_SLOTS:0][NUM_SLOTS-1:0] valid_for;

  always_comb begin
    for (int k = 0; k <= NUM_SLOTS; k++) begin
      for (int i = 0; i < NUM_SLOTS; i++) begin
        valid_for[k][i] = (32'(count_r) > k + i) || (push && (32'(count_r) == k + i));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r <= '0;
      head_valid_r <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_r + PTR_W'(push);
      rd_ptr_r <= rd_ptr_r + PTR_W'(i_take);
      count_r  <= count_r + CNT_W'(push) - CNT_W'(i_take);
      for (int k = 0; k <= NUM_SLOTS; k++) begin
        if (i_take == TAKE_W'(k)) head_valid_r <= valid_for[k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) mem_r[wr_ptr_r] <= '{slot: slot_t'(body), stamp: i_push_stamp};
  end

  // head window, and the stamps of the window after any take
  always_comb begin
    for (int i = 0; i < NUM_SLOTS; i++) begin
      o_head_valid[i] = head_valid_r[i];
      o_head_slot[i]  = mem_r[rd_ptr_r+PTR_W'(i)].slot;
    end
    for (int i = 0; i < AHEAD; i++) begin
      o_stamp_valid[i] = 32'(count_r) > i;
      o_head_stamp[i]  = mem_r[rd_ptr_r+PTR_W'(i)].stamp;
    end
  end

  // assertions
  property p_take_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(i_take) <= 32'(count_r);
  endproperty

  property p_count_range;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH;
  endproperty

  property p_push_stable;
    @(posedge i_clk) disable iff (!i_rst_n) i_push_valid && !o_push_ready |=> i_push_valid
        && $stable(
        i_push
    );
  endproperty

  property p_slot_crc;
    @(posedge i_clk) disable iff (!i_rst_n) push |-> body_crc == crc16_slot(
        body[FULL_BODY_W-1:0]
    );
  endproperty

  logic [NUM_SLOTS-1:0] head_valid_match;

  always_comb begin
    for (int i = 0; i < NUM_SLOTS; i++) head_valid_match[i] = head_valid_r[i] == (32'(count_r) > i);
  end

  property p_head_valid;
    @(posedge i_clk) disable iff (!i_rst_n) head_valid_match == '1;
  endproperty

  a_head_valid :
  assert property (p_head_valid);
  a_take_in_range :
  assert property (p_take_in_range);
  a_count_range :
  assert property (p_count_range);
  m_push_stable :
  assume property (p_push_stable);
  a_slot_crc :
  assert property (p_slot_crc);

endmodule
