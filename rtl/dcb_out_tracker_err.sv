module dcb_out_tracker_err
  import dcb_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // link response and link data checks
    input logic     i_rsp_valid,
    input err_rec_t i_rsp,
    input logic     i_dat_valid,
    input err_rec_t i_dat,

    // entry timeouts
    input logic     i_exp_valid,
    input err_rec_t i_exp,

    output logic     o_err_valid,
    output err_rec_t o_err
);

  localparam int unsigned NUM_SOURCES = 3;
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);

  logic     [NUM_SOURCES-1:0] push;
  err_rec_t [NUM_SOURCES-1:0] push_data;
  logic     [NUM_SOURCES-1:0] full;
  logic     [NUM_SOURCES-1:0] empty;
  logic     [NUM_SOURCES-1:0] pop;
  err_rec_t [NUM_SOURCES-1:0] pop_data;

  assign push_data = {i_exp, i_dat, i_rsp};

  // a record that finds its queue full is dropped
  assign push = {i_exp_valid, i_dat_valid, i_rsp_valid} & ~full;

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_queue
    // fill level is not needed, full and empty say enough
    /* verilator lint_off UNUSEDSIGNAL */
    logic [COUNT_W-1:0] count;
    /* verilator lint_on UNUSEDSIGNAL */

    dcb_fifo #(
        .DEPTH(QUEUE_DEPTH),
        .WIDTH($bits(err_rec_t))
    ) u_queue (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_push     (push[s]),
        .i_push_data(push_data[s]),
        .o_full     (full[s]),
        .i_pop      (pop[s]),
        .o_pop_data (pop_data[s]),
        .o_empty    (empty[s]),
        .o_count    (count)
    );
  end

  // the queues take turns, one record a cycle
  logic     [$clog2(NUM_SOURCES)-1:0] select;
  logic                               err_valid_r;
  err_rec_t                           err_r;

  dcb_rr_arb #(
      .N(NUM_SOURCES)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (~empty),
      .i_advance  (1'b1),
      .o_grant    (pop),
      .o_grant_idx(select)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) err_valid_r <= 1'b0;
    else err_valid_r <= |pop;
  end

  always_ff @(posedge i_clk) begin
    if (|pop) err_r <= pop_data[select];
  end

  assign o_err_valid = err_valid_r;
  assign o_err       = err_r;

  // assertions
  property p_rsp_no_drop;
    @(posedge i_clk) disable iff (!i_rst_n) i_rsp_valid |-> !full[0];
  endproperty

  property p_dat_no_drop;
    @(posedge i_clk) disable iff (!i_rst_n) i_dat_valid |-> !full[1];
  endproperty

  property p_exp_no_drop;
    @(posedge i_clk) disable iff (!i_rst_n) i_exp_valid |-> !full[2];
  endproperty

  property p_cause_set;
    @(posedge i_clk) disable iff (!i_rst_n) o_err_valid |-> (o_err.cause != ERR_NONE);
  endproperty

  a_rsp_no_drop :
  assert property (p_rsp_no_drop);
  a_dat_no_drop :
  assert property (p_dat_no_drop);
  a_exp_no_drop :
  assert property (p_exp_no_drop);
  a_cause_set :
  assert property (p_cause_set);

endmodule
