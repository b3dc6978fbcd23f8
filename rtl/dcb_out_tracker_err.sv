module dcb_out_tracker_err
  import dcb_pkg::*;
#(
    parameter  int unsigned QUEUE_DEPTH = 4,
    localparam int unsigned NUM_SOURCES = 4,
    localparam int unsigned LOST_W      = OUT_LOST_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // containment found the log full and unpopped in the cycle before
    input logic i_log_closed,

    // link response and link data checks
    input logic     i_rsp_valid,
    input err_rec_t i_rsp,
    input logic     i_dat_valid,
    input err_rec_t i_dat,

    // entry timeouts
    input logic        i_exp_valid,
    input ltag_t       i_exp_tag,
    input gen_t        i_exp_gen,
    input fab_req_op_e i_exp_op,

    // requests that expired in the request registers
    input logic        i_req_exp_valid,
    input fab_req_op_e i_req_exp_op,

    output logic     o_err_valid,
    output err_rec_t o_err,

    // records dropped at a full queue, counted in the cycle after
    output logic [LOST_W-1:0] o_lost
);

  localparam int unsigned PTR_W = (QUEUE_DEPTH > 1) ? $clog2(QUEUE_DEPTH) : 1;
  localparam int unsigned HELD_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned MAX_DROPS = NUM_SOURCES * QUEUE_DEPTH;

  if ($clog2(MAX_DROPS + 1) > LOST_W) begin : g_lost_width_check
    $error("OUT_LOST_W must count every record the queues can hold");
  end

  // timeout records
  function automatic err_rec_t timeout_rec(input fab_req_op_e op, input ltag_t tag,
                                           input gen_t gen);
    err_rec_t rec;
    rec = '0;
    rec.cause = ERR_TIMEOUT;
    rec.cls = CLS_REQ;
    case (op)
      FREQ_READ_UNIQUE: rec.opcode = LOP_READ_UNIQUE;
      FREQ_WRITE_BACK:  rec.opcode = LOP_WRITE_BACK;
      default:          rec.opcode = LOP_READ_SHARED;
    endcase
    rec.tag = tag;
    rec.gen = gen;
    return rec;
  endfunction

  err_rec_t exp_rec;
  err_rec_t req_exp_rec;

  // a request without an entry has no tag or generation
  assign exp_rec     = timeout_rec(i_exp_op, i_exp_tag, i_exp_gen);
  assign req_exp_rec = timeout_rec(i_req_exp_op, '0, '0);

  // one queue per source
  logic     [NUM_SOURCES-1:0] offer;
  logic     [NUM_SOURCES-1:0] push;
  logic     [NUM_SOURCES-1:0] drop;
  err_rec_t [NUM_SOURCES-1:0] push_data;
  logic     [NUM_SOURCES-1:0] full;
  logic     [NUM_SOURCES-1:0] empty;
  logic     [NUM_SOURCES-1:0] pop;
  err_rec_t [NUM_SOURCES-1:0] pop_data;

  // Records are registered before their queues, because the timeout record
  // depends on the readies of the fabric output in its cycle.
  logic     [NUM_SOURCES-1:0] offer_r;
  err_rec_t [NUM_SOURCES-1:0] rec_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) offer_r <= '0;
    else offer_r <= {i_req_exp_valid, i_exp_valid, i_dat_valid, i_rsp_valid};
  end

  always_ff @(posedge i_clk) begin
    rec_r <= {req_exp_rec, exp_rec, i_dat, i_rsp};
  end

  assign offer = offer_r;
  assign push_data = rec_r;

  // While the log is closed every queue keeps only the record offered in that
  // cycle, and the older ones that are not granted are dropped at once.
  err_rec_t [NUM_SOURCES-1:0][QUEUE_DEPTH-1:0] queue_r;
  logic     [NUM_SOURCES-1:0][      PTR_W-1:0] wr_ptr_r;
  logic     [NUM_SOURCES-1:0][      PTR_W-1:0] rd_ptr_r;
  logic     [NUM_SOURCES-1:0][     HELD_W-1:0] held_r;

  function automatic logic [PTR_W-1:0] ptr_next(input logic [PTR_W-1:0] ptr);
    if (32'(ptr) == QUEUE_DEPTH - 1) return '0;
    return ptr + 1'b1;
  endfunction

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_queue
    assign full[s]     = 32'(held_r[s]) == QUEUE_DEPTH;
    assign empty[s]    = held_r[s] == '0;
    assign pop_data[s] = queue_r[s][rd_ptr_r[s]];
    assign push[s]     = offer[s] && (i_log_closed || !full[s]);
    assign drop[s]     = offer[s] && !push[s];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_ptr_r[s] <= '0;
        rd_ptr_r[s] <= '0;
        held_r[s]   <= '0;
      end else if (i_log_closed) begin
        wr_ptr_r[s] <= push[s] ? ptr_next(wr_ptr_r[s]) : wr_ptr_r[s];
        rd_ptr_r[s] <= wr_ptr_r[s];
        held_r[s]   <= HELD_W'(push[s]);
      end else begin
        if (push[s]) wr_ptr_r[s] <= ptr_next(wr_ptr_r[s]);
        if (pop[s]) rd_ptr_r[s] <= ptr_next(rd_ptr_r[s]);
        held_r[s] <= held_r[s] + HELD_W'(push[s]) - HELD_W'(pop[s]);
      end
    end

    always_ff @(posedge i_clk) begin
      if (push[s]) queue_r[s][wr_ptr_r[s]] <= push_data[s];
    end
  end

  // dropped records
  logic [LOST_W-1:0] flushed;
  logic [LOST_W-1:0] lost_r;

  always_comb begin
    flushed = '0;
    for (int s = 0; s < NUM_SOURCES; s++) flushed = flushed + LOST_W'(held_r[s]);
    flushed = flushed - LOST_W'(pop != '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) lost_r <= '0;
    else if (i_log_closed) lost_r <= flushed;
    else lost_r <= LOST_W'(drop[0]) + LOST_W'(drop[1]) + LOST_W'(drop[2]) + LOST_W'(drop[3]);
  end

  assign o_lost = lost_r;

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
  property p_lost_counted;
    @(posedge i_clk) disable iff (!i_rst_n) (drop != '0) |=> (o_lost != '0);
  endproperty

  property p_no_backlog_when_closed(int s);
    @(posedge i_clk) disable iff (!i_rst_n) i_log_closed |=> held_r[s] <= 1;
  endproperty

  property p_cause_set;
    @(posedge i_clk) disable iff (!i_rst_n) o_err_valid |-> (o_err.cause != ERR_NONE);
  endproperty

  a_lost_counted :
  assert property (p_lost_counted);
  a_cause_set :
  assert property (p_cause_set);

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_assert
    a_no_backlog_when_closed :
    assert property (p_no_backlog_when_closed(s));
  end

endmodule
