module dcb_cover_in_drain #(
    parameter int unsigned DEPTH = 128
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_drain,
    input logic [DEPTH-1:0][5-1:0] i_state
);

  localparam int unsigned NUM_STATES = 17;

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
        if (i_state[e] == 5'(s)) held[s] = 1'b1;
      end
    end
  end

  // entry states held when the drain starts, one cover each because Verilator merges
  // the cover points of a generate loop
  c_free :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && held[0]);
  c_lookup :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && held[1]);
  c_local :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && held[2]);
  c_sending :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && held[3]);
  c_wdata :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && held[4]);
  c_writing :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && held[5]);
  c_compack :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && held[6]);
  c_poison :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && held[7]);
  c_cancel_ack :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && held[8]);
  c_filter :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && held[9]);
  c_filter_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && held[10]);
  c_retry :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && held[11]);
  c_snoop_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && held[12]);
  c_issue :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && held[13]);
  c_stale_comp :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && held[14]);
  c_remove :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && held[15]);
  c_remove_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && held[16]);

endmodule
