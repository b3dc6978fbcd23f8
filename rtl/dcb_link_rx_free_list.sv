module dcb_link_rx_free_list #(
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned LANES  = 4,
    parameter  int unsigned PUSHES = 3,
    localparam int unsigned IDX_W  = $clog2(DEPTH),
    localparam int unsigned LANE_W = $clog2(LANES),
    localparam int unsigned ROWS   = DEPTH / LANES,
    localparam int unsigned ROW_W  = $clog2(ROWS),
    localparam int unsigned POP_W  = $clog2(LANES + 1),
    localparam int unsigned CNT_W  = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init,

    // next free entries, oldest first
    output logic [LANES-1:0][IDX_W-1:0] o_window,
    input  logic [POP_W-1:0]            i_pop_count,

    // entries coming back
    input logic [PUSHES-1:0]            i_push_valid,
    input logic [PUSHES-1:0][IDX_W-1:0] i_push_idx,

    output logic [CNT_W-1:0] o_count
);

  // free entries rotate over the lanes in list order, so any four in a row sit in different lanes
  logic [ LANES-1:0][ ROWS-1:0][IDX_W-1:0] mem_r;
  logic [ LANES-1:0][  ROW_W:0]            head_r;
  logic [ LANES-1:0][  ROW_W:0]            tail_r;
  logic [LANE_W-1:0]                       rd_lane_r;
  logic [LANE_W-1:0]                       wr_lane_r;
  logic [ CNT_W-1:0]                       count_r;

  // lane heads in list order
  logic [ LANES-1:0][IDX_W-1:0]            lane_head;

  always_comb begin
    for (int l = 0; l < LANES; l++) lane_head[l] = mem_r[l][head_r[l][ROW_W-1:0]];
    for (int i = 0; i < LANES; i++) o_window[i] = lane_head[LANE_W'(rd_lane_r+LANE_W'(i))];
  end

  // pushes packed into consecutive lanes
  logic [LANES-1:0]            lane_push;
  logic [LANES-1:0][IDX_W-1:0] lane_push_idx;
  logic [LANES-1:0]            lane_pop;
  logic [POP_W-1:0]            push_count;

  always_comb begin
    logic [LANE_W-1:0] lane;
    push_count = '0;
    lane_push = '0;
    lane_push_idx = '0;
    for (int p = 0; p < PUSHES; p++) begin
      lane = LANE_W'(wr_lane_r + LANE_W'(push_count));
      if (i_push_valid[p]) begin
        lane_push[lane] = 1'b1;
        lane_push_idx[lane] = i_push_idx[p];
        push_count = push_count + 1'b1;
      end
    end
    for (int l = 0; l < LANES; l++) begin
      lane_pop[l] = (POP_W'(LANE_W'(LANE_W'(l) - rd_lane_r)) < i_pop_count);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      for (int l = 0; l < LANES; l++) begin
        head_r[l] <= '0;
        tail_r[l] <= (ROW_W + 1)'(ROWS);
        for (int r = 0; r < ROWS; r++) mem_r[l][r] <= IDX_W'(r * LANES + l);
      end
      rd_lane_r <= '0;
      wr_lane_r <= '0;
      count_r   <= CNT_W'(DEPTH);
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (lane_pop[l]) head_r[l] <= head_r[l] + 1'b1;
        if (lane_push[l]) begin
          mem_r[l][tail_r[l][ROW_W-1:0]] <= lane_push_idx[l];
          tail_r[l] <= tail_r[l] + 1'b1;
        end
      end
      rd_lane_r <= LANE_W'(rd_lane_r + LANE_W'(i_pop_count));
      wr_lane_r <= LANE_W'(wr_lane_r + LANE_W'(push_count));
      count_r   <= count_r - CNT_W'(i_pop_count) + CNT_W'(push_count);
    end
  end

  assign o_count = count_r;

  // assertions
  property p_no_underflow;
    @(posedge i_clk) disable iff (!i_rst_n || i_init) 32'(i_pop_count) <= 32'(count_r);
  endproperty

  property p_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n || i_init)
        32'(count_r) - 32'(i_pop_count) + 32'(push_count) <= DEPTH;
  endproperty

  logic [LANES-1:0] lane_empty;

  always_comb begin
    for (int l = 0; l < LANES; l++) lane_empty[l] = (head_r[l] == tail_r[l]);
  end

  property p_lane_pop_nonempty;
    @(posedge i_clk) disable iff (!i_rst_n || i_init) (lane_pop & lane_empty) == '0;
  endproperty

  a_no_underflow :
  assert property (p_no_underflow);
  a_no_overflow :
  assert property (p_no_overflow);
  a_lane_pop_nonempty :
  assert property (p_lane_pop_nonempty);

endmodule
