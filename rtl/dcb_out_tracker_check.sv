module dcb_out_tracker_check
  import dcb_pkg::*;
#(
    parameter  int unsigned DEPTH      = 128,
    parameter  int unsigned STATE_W    = 3,
    localparam int unsigned IDX_W      = $clog2(DEPTH),
    localparam int unsigned NUM_STATES = 1 << STATE_W
) (
    // message
    input ltag_t                  i_tag,
    input gen_t                   i_gen,
    input logic  [NUM_STATES-1:0] i_accept,
    input logic                   i_cancel_ack,

    // entry table
    input logic [DEPTH-1:0]              i_live,
    input logic [DEPTH-1:0]              i_used,
    input logic [DEPTH-1:0][STATE_W-1:0] i_state,
    input logic [DEPTH-1:0][  GEN_W-1:0] i_gen_table,
    input logic [DEPTH-1:0][NUM_GEN-1:0] i_stale,
    input logic [DEPTH-1:0][NUM_GEN-1:0] i_cleared,

    output logic       o_take,
    output logic       o_clear_stale,
    output err_cause_e o_cause
);

  logic               in_range;
  logic [  IDX_W-1:0] idx;
  logic               live;
  logic               used;
  logic [STATE_W-1:0] state;
  logic               gen_match;
  logic               stale;
  logic               cleared;

  assign in_range  = 32'(i_tag) < DEPTH;
  assign idx       = IDX_W'(i_tag);
  assign live      = in_range && i_live[idx];
  assign used      = in_range && i_used[idx];
  assign state     = i_state[idx];
  assign gen_match = i_gen_table[idx] == i_gen;
  assign stale     = in_range && i_stale[idx][i_gen];
  assign cleared   = in_range && i_cancel_ack && i_cleared[idx][i_gen];

  // stale generations first, since the entry may be live again under a newer one
  always_comb begin
    o_take        = 1'b0;
    o_clear_stale = 1'b0;
    o_cause       = ERR_ORPHAN_RESPONSE;
    if (!in_range) begin
      o_cause = ERR_ORPHAN_RESPONSE;
    end else if (stale) begin
      o_clear_stale = i_cancel_ack;
      o_take        = i_cancel_ack;
      o_cause       = i_cancel_ack ? ERR_NONE : ERR_LATE_RESPONSE;
    end else if (cleared) begin
      o_cause = ERR_NONE;
    end else if (live && gen_match) begin
      o_take  = i_accept[state];
      o_cause = i_accept[state] ? ERR_NONE : ERR_DUPLICATE_RESPONSE;
    end else if (!live && used && gen_match) begin
      o_cause = ERR_DUPLICATE_RESPONSE;
    end
  end

endmodule
