module dcb_in_tracker_filter
  import dcb_pkg::*;
  import dcb_filter_pkg::*;
#(
    parameter  int unsigned TRACKER_DEPTH = TRACKER_DEPTH_DEFAULT,
    parameter  int unsigned LINE_W        = LINE_MAX_W,
    localparam int unsigned ENTRY_W       = $clog2(TRACKER_DEPTH),
    localparam int unsigned COUNT_W       = $clog2(TRACKER_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // entries due for a filter request, and the request each makes
    input logic    [TRACKER_DEPTH-1:0] i_due,
    input far_op_e [TRACKER_DEPTH-1:0] i_op,
    input logic    [TRACKER_DEPTH-1:0] i_waiting,
    input logic    [TRACKER_DEPTH-1:0] i_snooping,
    input logic    [TRACKER_DEPTH-1:0] i_free,
    input logic    [TRACKER_DEPTH-1:0] i_unpin,
    input logic                        i_freed_any,

    // lines of the picked and the issued entry, read from the entry of the next cycle
    output logic [ENTRY_W-1:0] o_line_rd_entry,
    input  logic [ LINE_W-1:0] i_line_rd_addr,
    output logic [ENTRY_W-1:0] o_issue_rd_entry,

    // filter
    output logic      o_far_valid,
    input  logic      i_far_ready,
    output far_req_t  o_far,
    input  logic      i_far_res_valid,
    input  far_res_t  i_far_res,
    input  set_idx_t  i_pin_set,
    output way_mask_t o_pin_ways,
    input  logic      i_go_valid,
    input  in_idx_t   i_go_entry,
    input  logic      i_wake,

    // entry updates
    output logic                             o_load,
    output logic         [      ENTRY_W-1:0] o_load_idx,
    output logic                             o_res_valid,
    output logic         [TRACKER_DEPTH-1:0] o_res_hit,
    output far_outcome_e                     o_res_outcome,
    output logic                             o_go_take,
    output logic         [TRACKER_DEPTH-1:0] o_go_hit,
    output logic                             o_retry_wake,
    output logic         [TRACKER_DEPTH-1:0] o_held,

    // local requests in filter order
    input  logic               i_issue_room,
    output logic               o_issue_valid,
    output logic [ENTRY_W-1:0] o_issue_idx,

    output logic o_idle
);

  // requests: a staged pick, a register that reads the line, and a skid buffer
  logic                   pick_valid;
  logic     [ENTRY_W-1:0] pick_idx;
  logic                   line_valid_r;
  logic     [ENTRY_W-1:0] line_idx_r;
  far_op_e                line_op_r;
  logic                   line_go;
  logic                   far_room;
  far_req_t               far_in;

  dcb_pick_staged #(
      .DEPTH(TRACKER_DEPTH)
  ) u_pick (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_bits (i_due),
      .o_valid(pick_valid),
      .o_idx  (pick_idx)
  );

  assign line_go    = line_valid_r && far_room;
  assign o_load     = pick_valid && (!line_valid_r || line_go);
  assign o_load_idx = pick_idx;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) line_valid_r <= 1'b0;
    else if (!line_valid_r || line_go) line_valid_r <= pick_valid;
  end

  always_ff @(posedge i_clk) begin
    if (o_load) begin
      line_idx_r <= pick_idx;
      line_op_r  <= i_op[pick_idx];
    end
  end

  // The conflict unit registers the line it reads, so it is given the entry that the
  // register here will hold in the next cycle.
  assign o_line_rd_entry = o_load ? pick_idx : line_idx_r;
  assign far_in = '{
          op: line_op_r,
          entry: in_idx_t'(line_idx_r),
          addr: line_addr_t'(i_line_rd_addr)
      };

  dcb_skid #(
      .WIDTH($bits(far_req_t))
  ) u_far (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(line_go),
      .o_ready(far_room),
      .i_data (far_in),
      .o_valid(o_far_valid),
      .i_ready(i_far_ready),
      .o_data (o_far)
  );

  // Results and goes arrive late in the cycle, so each entry also decodes its own
  // hit from the port, next to its state, without the indexed read of the wait vector.
  logic               outcome_pin;
  logic               res_issue;
  logic [ENTRY_W-1:0] res_idx;
  logic [ENTRY_W-1:0] go_idx;

  assign res_idx = ENTRY_W'(i_far_res.entry);
  assign o_res_valid   = i_far_res_valid && (32'(i_far_res.entry) < TRACKER_DEPTH)
                         && i_waiting[res_idx];
  assign o_res_outcome = i_far_res.outcome;
  assign outcome_pin   = (i_far_res.outcome == FRES_GO) || (i_far_res.outcome == FRES_SNOOP)
                         || (i_far_res.outcome == FRES_HELD_E);
  assign res_issue     = o_res_valid && ((i_far_res.outcome == FRES_GO)
                                         || (i_far_res.outcome == FRES_HELD_E));

  assign go_idx = ENTRY_W'(i_go_entry);
  assign o_go_take = i_go_valid && (32'(i_go_entry) < TRACKER_DEPTH) && i_snooping[go_idx];

  always_comb begin
    for (int e = 0; e < TRACKER_DEPTH; e++) begin
      o_res_hit[e] = i_far_res_valid && (i_far_res.entry == in_idx_t'(e)) && i_waiting[e];
      o_go_hit[e]  = i_go_valid && (i_go_entry == in_idx_t'(e)) && i_snooping[e];
    end
  end

  // a retry is presented again once a snoop-tracker entry or one of ours frees
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_retry_wake <= 1'b0;
    else o_retry_wake <= i_wake || i_freed_any;
  end

  // issue queue, one slot per entry so it never fills
  logic [        1:0]              iq_push;
  logic [        1:0][ENTRY_W-1:0] iq_push_idx;
  logic [        1:0]              iq_drop;
  logic                            iq_empty;
  logic [COUNT_W-1:0]              iq_count;
  logic                            iq_pop;
  logic [ENTRY_W-1:0]              iq_head;
  logic                            issue_valid_r;
  logic [ENTRY_W-1:0]              issue_idx_r;

  assign iq_push     = {o_go_take, res_issue};
  assign iq_push_idx = {go_idx, res_idx};

  dcb_in_tracker_queue #(
      .DEPTH (TRACKER_DEPTH),
      .WIDTH (ENTRY_W),
      .PUSHES(2)
  ) u_issue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (iq_push),
      .i_push_data(iq_push_idx),
      .o_drop     (iq_drop),
      .i_pop      (iq_pop),
      .o_pop_data (iq_head),
      .o_empty    (iq_empty),
      .o_count    (iq_count)
  );

  // the head is registered, and its line read, before it goes to the home
  assign iq_pop = !iq_empty && i_issue_room;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) issue_valid_r <= 1'b0;
    else issue_valid_r <= iq_pop;
  end

  always_ff @(posedge i_clk) begin
    if (iq_pop) issue_idx_r <= iq_head;
  end

  assign o_issue_valid    = issue_valid_r;
  assign o_issue_idx      = issue_idx_r;
  assign o_issue_rd_entry = iq_pop ? iq_head : issue_idx_r;
  assign o_idle           = iq_empty && !issue_valid_r && !line_valid_r && !o_far_valid;

  // ways pinned by every result taken in an earlier cycle
  logic     [TRACKER_DEPTH-1:0] pinned_r;
  set_idx_t [TRACKER_DEPTH-1:0] set_r;
  way_idx_t [TRACKER_DEPTH-1:0] way_r;

  way_mask_t pin_ways;

  always_comb begin
    pin_ways = '0;
    for (int e = 0; e < TRACKER_DEPTH; e++) begin
      if (pinned_r[e] && !i_unpin[e] && (set_r[e] == i_pin_set)) pin_ways[way_r[e]] = 1'b1;
    end
  end

  // the compare is registered here, so the set crosses no further unit in its cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_pin_ways <= '0;
    else o_pin_ways <= pin_ways;
  end

  // Pins and held marks clear from the registered free state, a cycle after the
  // entry frees. A free entry reads neither, and a way stays pinned for that cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pinned_r <= '0;
      o_held   <= '0;
    end else begin
      pinned_r <= (pinned_r & ~i_free) | (outcome_pin ? o_res_hit : '0);
      o_held   <= (o_held & ~i_free) | ((i_far_res.outcome == FRES_HELD_E) ? o_res_hit : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < TRACKER_DEPTH; e++) begin
      if (outcome_pin && o_res_hit[e]) begin
        set_r[e] <= i_far_res.set;
        way_r[e] <= i_far_res.way;
      end
    end
  end

  // assertions
  property p_far_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_far_valid && !i_far_ready |=> o_far_valid && $stable(
        o_far
    );
  endproperty

  property p_line_due;
    @(posedge i_clk) disable iff (!i_rst_n) line_valid_r |-> i_waiting[line_idx_r];
  endproperty

  property p_res_waited;
    @(posedge i_clk) disable iff (!i_rst_n) i_far_res_valid |-> o_res_valid;
  endproperty

  property p_go_waited;
    @(posedge i_clk) disable iff (!i_rst_n) i_go_valid |-> o_go_take;
  endproperty

  property p_issue_queue;
    @(posedge i_clk) disable iff (!i_rst_n) (iq_drop == '0) && (32'(iq_count) <= TRACKER_DEPTH);
  endproperty

  a_far_stable :
  assert property (p_far_stable);
  a_line_due :
  assert property (p_line_due);
  a_res_waited :
  assert property (p_res_waited);
  a_go_waited :
  assert property (p_go_waited);
  a_issue_queue :
  assert property (p_issue_queue);

endmodule
