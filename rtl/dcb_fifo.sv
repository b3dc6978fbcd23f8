module dcb_fifo #(
    parameter  int unsigned DEPTH = 4,
    parameter  int unsigned WIDTH = 8,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_push_data,
    output logic             o_full,
    input  logic             i_pop,
    output logic [WIDTH-1:0] o_pop_data,
    output logic             o_empty,
    output logic [CNT_W-1:0] o_count
);

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [CNT_W-1:0] count_r;
  logic do_push;
  logic do_pop;

  assign do_push = i_push && (!o_full || i_pop);
  assign do_pop  = i_pop && !o_empty;

  function automatic logic [PTR_W-1:0] ptr_next(input logic [PTR_W-1:0] ptr);
    if (32'(ptr) == DEPTH - 1) return '0;
    return ptr + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (do_push) wr_ptr_r <= ptr_next(wr_ptr_r);
      if (do_pop) rd_ptr_r <= ptr_next(rd_ptr_r);
      count_r <= count_r + CNT_W'(do_push) - CNT_W'(do_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (do_push) mem_r[wr_ptr_r] <= i_push_data;
  end

  assign o_pop_data = mem_r[rd_ptr_r];
  assign o_empty = (count_r == '0);
  assign o_full = (32'(count_r) == DEPTH);
  assign o_count = count_r;

  // assertions
  property p_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) i_push && o_full |-> i_pop;
  endproperty

  property p_no_underflow;
    @(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty;
  endproperty

  property p_count_range;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH;
  endproperty

  a_no_overflow :
  assert property (p_no_overflow);
  a_no_underflow :
  assert property (p_no_underflow);
  a_count_range :
  assert property (p_count_range);

endmodule
