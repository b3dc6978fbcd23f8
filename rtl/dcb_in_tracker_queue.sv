module dcb_in_tracker_queue #(
    parameter  int unsigned DEPTH  = 8,
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned PUSHES = 2,
    localparam int unsigned PTR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CNT_W  = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // pushes of one cycle enter in port order
    input  logic [PUSHES-1:0]            i_push,
    input  logic [PUSHES-1:0][WIDTH-1:0] i_push_data,
    output logic [PUSHES-1:0]            o_drop,

    input  logic             i_pop,
    output logic [WIDTH-1:0] o_pop_data,
    output logic             o_empty,
    output logic [CNT_W-1:0] o_count
);

  localparam int unsigned SUM_W = CNT_W + 1;

  // Slots are a register vector, not a memory, because each has its own write
  // select. As a memory they became one write port per slot in the proofs.
  logic [DEPTH-1:0][WIDTH-1:0] mem_r;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [CNT_W-1:0] count_r;

  function automatic logic [PTR_W-1:0] ptr_add(input logic [PTR_W-1:0] ptr,
                                               input logic [CNT_W-1:0] step);
    logic [SUM_W-1:0] sum;
    sum = SUM_W'(ptr) + SUM_W'(step);
    if (32'(sum) >= DEPTH) sum = sum - SUM_W'(DEPTH);
    return PTR_W'(sum);
  endfunction

  // slots for this cycle's pushes, each after the pushes that precede it
  // Once one push finds no room every later one is dropped too, so the room
  // test counts earlier pushes rather than earlier takes and stays shallow.
  // The pushes come late in the cycle, so every slot, room test and pointer is
  // prepared for each number of earlier pushes and only selected by the pushes.
  logic [PUSHES-1:0]            take;
  logic [PUSHES-1:0][CNT_W-1:0] earlier;
  logic [ CNT_W-1:0]            taken;
  logic [ DEPTH-1:0]            at_wr;
  logic [PUSHES-1:0]            room;
  logic [PUSHES-1:0][DEPTH-1:0] write;

  always_comb begin
    for (int s = 0; s < DEPTH; s++) at_wr[s] = wr_ptr_r == PTR_W'(s);
    for (int k = 0; k < PUSHES; k++) room[k] = (SUM_W'(count_r) + SUM_W'(k)) < SUM_W'(DEPTH);

    for (int p = 0; p < PUSHES; p++) begin
      earlier[p] = '0;
      for (int q = 0; q < p; q++) earlier[p] = earlier[p] + CNT_W'(i_push[q]);
      take[p]  = 1'b0;
      write[p] = '0;
      for (int k = 0; k <= p; k++) begin
        if (earlier[p] == CNT_W'(k)) begin
          take[p] = i_push[p] && room[k];
          for (int s = 0; s < DEPTH; s++) write[p][s] = take[p] && at_wr[(s+DEPTH-(k%DEPTH))%DEPTH];
        end
      end
    end
    taken = '0;
    for (int p = 0; p < PUSHES; p++) taken = taken + CNT_W'(take[p]);
  end

  assign o_drop = i_push & ~take;

  logic                       do_pop;
  logic [PUSHES:0][PTR_W-1:0] wr_ptr_step;
  logic [PUSHES:0][CNT_W-1:0] count_step;

  assign do_pop = i_pop && (count_r != '0);

  always_comb begin
    for (int k = 0; k <= PUSHES; k++) begin
      wr_ptr_step[k] = ptr_add(wr_ptr_r, CNT_W'(k));
      count_step[k]  = count_r + CNT_W'(k) - CNT_W'(do_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_step[taken];
      if (do_pop) rd_ptr_r <= ptr_add(rd_ptr_r, CNT_W'(1));
      count_r <= count_step[taken];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < DEPTH; s++) begin
      for (int p = 0; p < PUSHES; p++) begin
        if (write[p][s]) mem_r[s] <= i_push_data[p];
      end
    end
  end

  assign o_pop_data = mem_r[rd_ptr_r];
  assign o_empty    = (count_r == '0);
  assign o_count    = count_r;

  // assertions
  property p_no_underflow;
    @(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty;
  endproperty

  property p_count_range;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH;
  endproperty

  a_no_underflow :
  assert property (p_no_underflow);
  a_count_range :
  assert property (p_count_range);

endmodule
