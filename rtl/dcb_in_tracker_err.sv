module dcb_in_tracker_err
  import dcb_pkg::*;
#(
    parameter  int unsigned DEPTH  = 8,
    parameter  int unsigned PUSHES = 6,
    localparam int unsigned LOST_W = IN_LOST_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // containment found the log full and unpopped in the cycle before
    input logic i_log_closed,

    // records of one cycle enter in port order
    input logic     [PUSHES-1:0] i_push,
    input err_rec_t [PUSHES-1:0] i_push_data,

    output logic     o_err_valid,
    output err_rec_t o_err,

    // records dropped here, counted in the cycle after
    output logic [LOST_W-1:0] o_lost
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned SUM_W = CNT_W + 1;

  if ((PUSHES > DEPTH) || ($clog2(DEPTH + 1) > LOST_W)) begin : g_size_check
    $error("the record queue must hold one cycle's records, and IN_LOST_W count the queue");
  end

  // Records are registered before their queue, because the slots of six pushes
  // take most of a cycle after the allocation's judgement.
  logic     [PUSHES-1:0] push_r;
  err_rec_t [PUSHES-1:0] push_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) push_r <= '0;
    else push_r <= i_push;
  end

  always_ff @(posedge i_clk) begin
    push_data_r <= i_push_data;
  end

  function automatic logic [PTR_W-1:0] ptr_add(input logic [PTR_W-1:0] ptr,
                                               input logic [CNT_W-1:0] step);
    logic [SUM_W-1:0] sum;
    sum = SUM_W'(ptr) + SUM_W'(step);
    if (32'(sum) >= DEPTH) sum = sum - SUM_W'(DEPTH);
    return PTR_W'(sum);
  endfunction

  // slots for this cycle's records, each after the records that precede it
  // While the log is closed every record of the cycle is kept, so none is
  // dropped at the room test.
  err_rec_t [ DEPTH-1:0]            queue_r;
  logic     [ PTR_W-1:0]            wr_ptr_r;
  logic     [ PTR_W-1:0]            rd_ptr_r;
  logic     [ CNT_W-1:0]            held_r;
  logic     [PUSHES-1:0]            take;
  logic     [PUSHES-1:0]            drop;
  logic     [PUSHES-1:0][PTR_W-1:0] slot;
  logic     [PUSHES-1:0][CNT_W-1:0] earlier;
  logic     [ CNT_W-1:0]            taken;
  logic                             pop;

  always_comb begin
    for (int p = 0; p < PUSHES; p++) begin
      earlier[p] = '0;
      for (int q = 0; q < p; q++) earlier[p] = earlier[p] + CNT_W'(push_r[q]);
      slot[p] = ptr_add(wr_ptr_r, earlier[p]);
      take[p] = push_r[p]
          && (i_log_closed || ((SUM_W'(held_r) + SUM_W'(earlier[p])) < SUM_W'(DEPTH)));
    end
    taken = '0;
    for (int p = 0; p < PUSHES; p++) taken = taken + CNT_W'(take[p]);
  end

  assign drop = push_r & ~take;
  assign pop  = (held_r != '0);

  // While the log is closed the queue keeps only the records that enter in
  // that cycle. The head still leaves, and every older record is dropped.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      held_r   <= '0;
    end else begin
      wr_ptr_r <= ptr_add(wr_ptr_r, taken);
      if (i_log_closed) begin
        rd_ptr_r <= wr_ptr_r;
        held_r   <= taken;
      end else begin
        if (pop) rd_ptr_r <= ptr_add(rd_ptr_r, CNT_W'(1));
        held_r <= held_r + taken - CNT_W'(pop);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PUSHES; p++) begin
      if (take[p]) queue_r[slot[p]] <= push_data_r[p];
    end
  end

  assign o_err_valid = pop;
  assign o_err       = queue_r[rd_ptr_r];

  // dropped records
  logic [LOST_W-1:0] dropped;
  logic [LOST_W-1:0] lost_r;

  always_comb begin
    dropped = '0;
    for (int p = 0; p < PUSHES; p++) dropped = dropped + LOST_W'(drop[p]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) lost_r <= '0;
    else if (i_log_closed) lost_r <= LOST_W'(held_r) - LOST_W'(pop);
    else lost_r <= dropped;
  end

  assign o_lost = lost_r;

  // assertions
  property p_no_drop_at_room;
    @(posedge i_clk) disable iff (!i_rst_n) (drop == '0) && (32'(held_r) <= DEPTH);
  endproperty

  property p_no_backlog_when_closed;
    @(posedge i_clk) disable iff (!i_rst_n) i_log_closed |=> 32'(held_r) <= PUSHES;
  endproperty

  a_no_drop_at_room :
  assert property (p_no_drop_at_room);
  a_no_backlog_when_closed :
  assert property (p_no_backlog_when_closed);

endmodule
