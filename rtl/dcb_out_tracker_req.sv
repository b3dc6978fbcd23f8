module dcb_out_tracker_req
  import dcb_pkg::*;
#(
    parameter int unsigned LINE_W = LINE_MAX_W,
    parameter int unsigned AGE_W  = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // timebase
    input logic             i_tick,
    input logic [AGE_W-1:0] i_tick_count,

    // hold for quiesce, from a register
    input logic i_hold,

    // fabric requests
    input  logic     i_req_valid,
    output logic     o_req_ready,
    input  fab_req_t i_req,

    // line whose data a far snoop has just taken from the local caches
    input logic              i_taken_valid,
    input logic [LINE_W-1:0] i_taken_addr,

    // request at the head
    output logic                 o_head_valid,
    input  logic                 i_head_take,
    output fab_req_t             o_head,
    output logic                 o_head_taken,
    output logic     [AGE_W-1:0] o_head_age,
    output logic                 o_head_expired
);

  // request registers, closed to new requests while held
  logic     spare_valid;
  fab_req_t spare;
  logic     skid_valid;
  logic     skid_ready;

  assign skid_valid  = i_req_valid && !i_hold;
  assign o_req_ready = skid_ready && !i_hold;

  dcb_skid_spare #(
      .WIDTH($bits(fab_req_t))
  ) u_skid (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (skid_valid),
      .o_ready      (skid_ready),
      .i_data       (i_req),
      .o_valid      (o_head_valid),
      .i_ready      (i_head_take),
      .o_data       (o_head),
      .o_spare_valid(spare_valid),
      .o_spare_data (spare)
  );

  // WriteBacks waiting here whose data a far snoop took
  logic head_free;
  logic head_taken_r;
  logic spare_taken_r;
  logic head_hit;
  logic spare_hit;

  assign head_free = !o_head_valid || i_head_take;
  assign head_hit  = i_taken_valid && o_head_valid && (o_head.opcode == FREQ_WRITE_BACK)
                     && (o_head.addr[LINE_W-1:0] == i_taken_addr);
  assign spare_hit = i_taken_valid && spare_valid && (spare.opcode == FREQ_WRITE_BACK)
                     && (spare.addr[LINE_W-1:0] == i_taken_addr);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_taken_r  <= 1'b0;
      spare_taken_r <= 1'b0;
    end else if (head_free) begin
      head_taken_r  <= spare_valid && (spare_taken_r || spare_hit);
      spare_taken_r <= 1'b0;
    end else begin
      head_taken_r  <= head_taken_r || head_hit;
      spare_taken_r <= spare_taken_r || spare_hit;
    end
  end

  assign o_head_taken = head_taken_r || head_hit;

  // Ticks seen since acceptance, counted from the cycle after it as the entry
  // timers count from their start. A register whose count reaches the timeout
  // is expired, so its request is answered without an entry.
  logic [AGE_W-1:0] last_age_r;
  logic [AGE_W-1:0] head_age_r;
  logic [AGE_W-1:0] spare_age_r;
  logic head_due_r;
  logic spare_due_r;
  logic [AGE_W-1:0] head_age_step;
  logic [AGE_W-1:0] spare_age_step;
  logic head_due_step;
  logic spare_due_step;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) last_age_r <= AGE_W'(1);
    else last_age_r <= i_tick_count - 1'b1;
  end

  assign head_age_step  = head_age_r + AGE_W'(i_tick && !head_due_r);
  assign head_due_step  = head_due_r || (i_tick && (head_age_r >= last_age_r));
  assign spare_age_step = spare_age_r + AGE_W'(i_tick && !spare_due_r);
  assign spare_due_step = spare_due_r || (i_tick && (spare_age_r >= last_age_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_age_r  <= '0;
      head_due_r  <= 1'b0;
      spare_age_r <= '0;
      spare_due_r <= 1'b0;
    end else begin
      if (head_free) begin
        head_age_r <= spare_valid ? spare_age_step : '0;
        head_due_r <= spare_valid && spare_due_step;
      end else begin
        head_age_r <= head_age_step;
        head_due_r <= head_due_step;
      end
      if (!head_free && !spare_valid) begin
        spare_age_r <= '0;
        spare_due_r <= 1'b0;
      end else begin
        spare_age_r <= spare_age_step;
        spare_due_r <= spare_due_step;
      end
    end
  end

  // an entry timer started from this age also counts the tick of this cycle
  assign o_head_age = head_age_step;
  assign o_head_expired = head_due_r;

  // assertions
  property p_taken_only_writeback;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_head_taken |-> o_head_valid && (o_head.opcode == FREQ_WRITE_BACK);
  endproperty

  // the spare's mark moves with it, so the spare must move whole into the head
  property p_spare_moves_whole;
    @(posedge i_clk) disable iff (!i_rst_n)
      spare_valid && head_free |=> o_head_valid && (o_head == $past(
        spare
    ));
  endproperty

  // the spare is younger than the head, so it never expires first
  property p_spare_younger;
    @(posedge i_clk) disable iff (!i_rst_n) spare_valid && spare_due_r |-> head_due_r;
  endproperty

  a_taken_only_writeback :
  assert property (p_taken_only_writeback);
  a_spare_moves_whole :
  assert property (p_spare_moves_whole);
  a_spare_younger :
  assert property (p_spare_younger);

endmodule
