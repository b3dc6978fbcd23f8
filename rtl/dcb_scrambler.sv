module dcb_scrambler
  import dcb_pkg::*;
(
    input  logic [SCRAMBLE_W-1:0] i_state,
    output logic [    FLIT_W-1:0] o_mask
);

  // The generator is linear, so each mask bit is the parity of the state bits its row
  // selects. The rows come from the package function at elaboration, and the eight
  // chained xorshift steps never appear as logic.
  function automatic logic [FLIT_W-1:0][SCRAMBLE_W-1:0] mask_rows();
    logic [FLIT_W-1:0][SCRAMBLE_W-1:0] rows;
    logic [FLIT_W-1:0] column;
    for (int i = 0; i < SCRAMBLE_W; i++) begin
      column = scramble_mask(SCRAMBLE_W'(1) << i);
      for (int j = 0; j < FLIT_W; j++) rows[j][i] = column[j];
    end
    return rows;
  endfunction

  localparam logic [FLIT_W-1:0][SCRAMBLE_W-1:0] MASK_ROWS = mask_rows();

  always_comb begin
    for (int j = 0; j < FLIT_W; j++) o_mask[j] = ^(i_state & MASK_ROWS[j]);
  end

endmodule
