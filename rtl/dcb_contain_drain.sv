module dcb_contain_drain
  import dcb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // configuration
    input logic i_cfg_link_en,
    input logic i_cfg_quiesce,

    // link
    input  logic i_link_up,
    output logic o_link_en,
    output logic o_link_en_clear,
    input  logic i_take_down,
    output logic o_link_fell,

    // drain steps
    output logic o_draining,
    output logic o_finish_req,
    input  logic i_finished,
    output logic o_flush_req,
    input  logic i_flush_done,
    output logic o_clear,

    // quiesce
    output logic o_hold_new,
    input  logic i_idle,
    output logic o_quiesced
);

  typedef enum logic [1:0] {
    DR_IDLE   = 2'd0,
    DR_FINISH = 2'd1,
    DR_FLUSH  = 2'd2,
    DR_LINK   = 2'd3
  } drain_state_e;

  drain_state_e state_r;
  drain_state_e state_nxt;
  logic link_up_r;
  logic link_en_r;
  logic cfg_link_en_r;
  logic lock_r;
  logic boot_r;
  logic fell;
  logic cleared;
  logic start;

  // the link falls, software clears link enable, or containment takes the link down
  assign fell    = link_up_r && !i_link_up;
  assign cleared = cfg_link_en_r && !i_cfg_link_en;
  assign start   = (state_r == DR_IDLE) && (fell || cleared || i_take_down);

  // A clear counts also while link enable is held low, as in the flush after reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_up_r     <= 1'b0;
      cfg_link_en_r <= 1'b0;
    end else begin
      link_up_r     <= i_link_up;
      cfg_link_en_r <= i_cfg_link_en;
    end
  end

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      DR_IDLE:   if (start) state_nxt = DR_FINISH;
      DR_FINISH: if (i_finished) state_nxt = DR_FLUSH;
      DR_FLUSH:  if (i_flush_done) state_nxt = DR_LINK;
      DR_LINK:   if (!i_link_up) state_nxt = DR_IDLE;
      default:   state_nxt = DR_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) state_r <= DR_IDLE;
    else state_r <= state_nxt;
  end

  // After reset the local caches can still hold far lines that the far filter has
  // dropped, so flush them once before the link may come up.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) boot_r <= 1'b1;
    else if (i_flush_done) boot_r <= 1'b0;
  end

  // Link enable stays low after a drain until software has written 0 and then 1, so a
  // write of 1 that reached the register during the drain does not count.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_r <= 1'b0;
    end else if (start) begin
      lock_r <= 1'b1;
    end else if ((state_r == DR_IDLE) && !i_cfg_link_en) begin
      lock_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) link_en_r <= 1'b0;
    else link_en_r <= i_cfg_link_en && (state_nxt == DR_IDLE) && !lock_r && !start && !boot_r;
  end

  // low in every cycle of reset
  assign o_link_en = link_en_r && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_link_en_clear <= 1'b0;
      o_link_fell <= 1'b0;
      o_clear <= 1'b0;
    end else begin
      o_link_en_clear <= start;
      o_link_fell <= fell && link_en_r;
      o_clear <= (state_r == DR_FLUSH) && i_flush_done;
    end
  end

  assign o_draining   = state_r != DR_IDLE;
  assign o_finish_req = state_r != DR_IDLE;
  assign o_flush_req  = ((state_r == DR_FLUSH) || boot_r) && i_rst_n;

  // Quiesced is reported only once the hold or the low link enable has passed the
  // outbound tracker's own register and a request taken in the cycle before it
  // shows in the idle inputs. With link enable low it also waits for the link to
  // be down, because a drain ends only then.
  logic [1:0] hold_seen_r;
  logic [1:0] link_off_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_hold_new  <= 1'b0;
      hold_seen_r <= '0;
      link_off_r  <= '1;
      o_quiesced  <= 1'b1;
    end else begin
      o_hold_new <= i_cfg_quiesce;
      hold_seen_r <= {hold_seen_r[0], o_hold_new && i_cfg_quiesce};
      link_off_r <= {link_off_r[0], !link_en_r};
      o_quiesced  <= (state_nxt == DR_IDLE) && i_idle
                     && ((i_cfg_quiesce && hold_seen_r[1])
                         || (!link_en_r && (link_off_r == '1) && !i_link_up));
    end
  end

  // assertions
  property p_enable_low_in_drain;
    @(posedge i_clk) disable iff (!i_rst_n) (state_r != DR_IDLE) |-> !o_link_en;
  endproperty

  property p_flush_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_flush_req && !i_flush_done |=> o_flush_req;
  endproperty

  property p_flush_falls;
    @(posedge i_clk) disable iff (!i_rst_n) o_flush_req && i_flush_done |=> !o_flush_req;
  endproperty

  property p_done_only_in_flush;
    @(posedge i_clk) disable iff (!i_rst_n) i_flush_done |-> o_flush_req;
  endproperty

  property p_enable_low_in_boot;
    @(posedge i_clk) disable iff (!i_rst_n) boot_r |-> !o_link_en;
  endproperty

  property p_not_quiesced_in_drain;
    @(posedge i_clk) disable iff (!i_rst_n) o_draining |-> !o_quiesced;
  endproperty

  property p_clear_drains;
    @(posedge i_clk) disable iff (!i_rst_n) cleared |=> o_draining;
  endproperty

  a_enable_low_in_drain :
  assert property (p_enable_low_in_drain);
  a_flush_held :
  assert property (p_flush_held);
  a_flush_falls :
  assert property (p_flush_falls);
  m_done_only_in_flush :
  assume property (p_done_only_in_flush);
  a_enable_low_in_boot :
  assert property (p_enable_low_in_boot);
  a_not_quiesced_in_drain :
  assert property (p_not_quiesced_in_drain);
  a_clear_drains :
  assert property (p_clear_drains);

endmodule
