module dcb_cover_out_drain #(
    parameter int unsigned DEPTH = 128
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_drain,
    input logic [DEPTH-1:0][4-1:0] i_state
);

  localparam int unsigned NUM_STATES = 11;

  logic drain_r;
  logic start;
  logic [NUM_STATES-1:0] held;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) drain_r <= 1'b0;
    else drain_r <= i_drain;
  end

  assign start = i_drain && !drain_r;

  always_comb begin
    held = '0;
    for (int e = 0; e < DEPTH; e++) begin
      for (int s = 0; s < NUM_STATES; s++) begin
        if (i_state[e] == 4'(s)) held[s] = 1'b1;
      end
    end
  end

  // entry states held when the drain starts, one cover each because Verilator merges
  // the cover points of a generate loop
  c_idle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && held[0]);
  c_free :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && held[1]);
  c_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && held[2]);
  c_deliver :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && held[3]);
  c_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && held[4]);
  c_write_data :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && held[5]);
  c_write_send :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && held[6]);
  c_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && held[7]);
  c_wait_answered :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && held[8]);
  c_answer :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && held[9]);
  c_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && held[10]);

endmodule
