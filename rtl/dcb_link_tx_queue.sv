module dcb_link_tx_queue
  import dcb_pkg::*;
#(
    parameter  int unsigned DEPTH   = 8,
    parameter  int unsigned STAMP_W = 1,
    parameter  bit          CHECK   = 1'b0,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned CNT_W   = $clog2(DEPTH + 1),
    localparam int unsigned TAKE_W  = $clog2(NUM_SLOTS + 1),
    localparam int unsigned AHEAD   = 2 * NUM_SLOTS
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                   i_push_valid,
    output logic                   o_push_ready,
    input  msg_hdr_t               i_push,
    input  logic     [STAMP_W-1:0] i_push_stamp,

    input logic [TAKE_W-1:0] i_take,
    output logic [NUM_SLOTS-1:0] o_head_valid,
    output slot_t [NUM_SLOTS-1:0] o_head_slot,
    output logic [AHEAD-1:0] o_stamp_valid,
    output logic [AHEAD-1:0][STAMP_W-1:0] o_head_stamp,

    // REQ checks: withdrawn requests and Cancels never leave
    input  logic        i_discard,
    input  req_check_t  i_check,
    output req_report_t o_report
);

  if ((DEPTH < NUM_SLOTS) || ((DEPTH & (DEPTH - 1)) != 0)) begin : g_depth_check
    $error("send queue depth must be a power of two of at least NUM_SLOTS");
  end

  typedef struct packed {
    slot_t slot;
    logic [STAMP_W-1:0] stamp;
  } entry_t;

  entry_t mem_r[DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [CNT_W-1:0] count_r;
  logic push;
  full_slot_t body;
  logic [CRC16_W-1:0] body_crc;

  // slot image with its check
  always_comb begin
    body = '0;
    body.opcode = i_push.opcode;
    body.shared = 1'b0;
    body.tag = i_push.tag;
    body.gen = i_push.gen;
    body.addr = i_push.addr;
    body.reserved = '0;
    body.crc = body_crc;
  end

  dcb_crc #(
      .DATA_W(FULL_BODY_W),
      .CRC_W (CRC16_W),
      .POLY  (CRC16_POLY),
      .INIT  (CRC16_INIT)
  ) u_slot_crc (
      .i_data(body[FULL_BODY_W-1:0]),
      .o_crc (body_crc)
  );

  assign o_push_ready = i_rst_n && (32'(count_r) < DEPTH);
  assign push = i_push_valid && o_push_ready;

  // a withdrawn message at the head is dropped in a cycle without a take
  logic drop;
  logic [TAKE_W-1:0] take;

  assign take = drop ? TAKE_W'(1) : i_take;

  // The head valids are registered, formed for every take so that the late take
  // only selects. A take never exceeds the count.
  logic [NUM_SLOTS-1:0] head_valid_r;
  logic [NUM_SLOTS:0][NUM_SLOTS-1:0] valid_for;

  always_comb begin
    for (int k = 0; k <= NUM_SLOTS; k++) begin
      for (int i = 0; i < NUM_SLOTS; i++) begin
        valid_for[k][i] = (32'(count_r) > k + i) || (push && (32'(count_r) == k + i));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r <= '0;
      head_valid_r <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_r + PTR_W'(push);
      rd_ptr_r <= rd_ptr_r + PTR_W'(take);
      count_r  <= count_r + CNT_W'(push) - CNT_W'(take);
      for (int k = 0; k <= NUM_SLOTS; k++) begin
        if (take == TAKE_W'(k)) head_valid_r <= valid_for[k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) mem_r[wr_ptr_r] <= '{slot: slot_t'(body), stamp: i_push_stamp};
  end

  // head window, and the stamps of the window after any take
  logic [NUM_SLOTS-1:0] head_open;

  always_comb begin
    for (int i = 0; i < NUM_SLOTS; i++) begin
      o_head_valid[i] = head_valid_r[i] && (head_open[i] || i_discard);
      o_head_slot[i]  = mem_r[rd_ptr_r+PTR_W'(i)].slot;
    end
    for (int i = 0; i < AHEAD; i++) begin
      o_stamp_valid[i] = 32'(count_r) > i;
      o_head_stamp[i]  = mem_r[rd_ptr_r+PTR_W'(i)].stamp;
    end
  end

  if (CHECK) begin : g_check
    // A message is withdrawn by a mark set at its push or later by an event of the
    // outbound tracker's stale marks, which are registered with the marks themselves.
    // The head opens only up to the first withdrawn message, and a Cancel closes it
    // behind itself, so at most one Cancel is taken per cycle.
    logic [DEPTH-1:0] dead_r;
    logic [DEPTH-1:0] held;
    logic [DEPTH-1:0] kill;
    logic [NUM_SLOTS-1:0] head_cancel;
    logic [NUM_SLOTS-1:0] head_open_r;
    logic [NUM_SLOTS-1:0] head_sent;
    full_slot_t [NUM_SLOTS-1:0] head;
    tag_event_t withdraw;
    tag_event_t withdrawn_r;
    tag_event_t withdrawn_late_r;
    tag_event_t sent;
    tag_event_t sent_r;
    logic push_kill;

    // only the opcode, tag and generation of the stored slots are read
    /* verilator lint_off UNUSEDSIGNAL */
    full_slot_t [DEPTH-1:0] stored;
    /* verilator lint_on UNUSEDSIGNAL */

    function automatic logic hits(tag_event_t event_in, ltag_t tag, gen_t gen);
      return event_in.valid && (event_in.tag == tag) && (event_in.gen == gen);
    endfunction

    always_comb begin
      for (int i = 0; i < NUM_SLOTS; i++) begin
        head[i] = full_slot_t'(mem_r[rd_ptr_r+PTR_W'(i)].slot);
        head_cancel[i] = head[i].opcode == LOP_CANCEL;
      end
    end

    assign drop = head_valid_r[0] && !head_open_r[0] && !i_discard;

    // a dropped request withdraws its Cancels until the tracker's mark has cleared
    always_comb begin
      withdraw = '0;
      withdraw.valid = drop && !head_cancel[0];
      withdraw.tag = head[0].tag;
      withdraw.gen = head[0].gen;
    end

    always_comb begin
      for (int e = 0; e < DEPTH; e++) begin
        stored[e] = full_slot_t'(mem_r[e].slot);
        held[e] = CNT_W'(PTR_W'(PTR_W'(e) - rd_ptr_r)) < count_r;
        if (stored[e].opcode == LOP_CANCEL) begin
          kill[e] = hits(i_check.answered, stored[e].tag, stored[e].gen)
              || hits(withdraw, stored[e].tag, stored[e].gen);
        end else begin
          kill[e] = hits(i_check.expired, stored[e].tag, stored[e].gen);
        end
        kill[e] = kill[e] && held[e];
      end
      push_kill = (body.opcode == LOP_CANCEL) && (hits(withdraw, body.tag, body.gen)
          || hits(withdrawn_r, body.tag, body.gen)
          || hits(withdrawn_late_r, body.tag, body.gen));
    end

    // The head window is registered, formed for every take from the next marks
    // and opcodes, so that the packer starts from flops.
    logic [DEPTH-1:0] dead_nxt;
    logic [DEPTH-1:0] cancel_nxt;
    logic [NUM_SLOTS:0][NUM_SLOTS-1:0] open_for;

    always_comb begin
      for (int e = 0; e < DEPTH; e++) begin
        dead_nxt[e]   = dead_r[e] || kill[e];
        cancel_nxt[e] = stored[e].opcode == LOP_CANCEL;
        if (push && (wr_ptr_r == PTR_W'(e))) begin
          dead_nxt[e]   = i_check.dead || push_kill;
          cancel_nxt[e] = body.opcode == LOP_CANCEL;
        end
      end
      for (int k = 0; k <= NUM_SLOTS; k++) begin
        logic open;
        open = 1'b1;
        for (int i = 0; i < NUM_SLOTS; i++) begin
          open = open && !dead_nxt[rd_ptr_r+PTR_W'(k+i)];
          if (i > 0) open = open && !cancel_nxt[rd_ptr_r+PTR_W'(k+i-1)];
          open_for[k][i] = open;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        dead_r      <= '0;
        head_open_r <= '1;
      end else begin
        dead_r <= dead_nxt;
        for (int k = 0; k <= NUM_SLOTS; k++) begin
          if (take == TAKE_W'(k)) head_open_r <= open_for[k];
        end
      end
    end

    assign head_open = head_open_r;

    // reports, with no drop during a drain
    always_comb begin
      for (int i = 0; i < NUM_SLOTS; i++) begin
        head_sent[i] = o_head_valid[i] && head_cancel[i] && (32'(i_take) > i) && !i_discard;
      end
      sent = '0;
      for (int i = NUM_SLOTS - 1; i >= 0; i--) begin
        if (head_sent[i]) sent = '{valid: 1'b1, tag: head[i].tag, gen: head[i].gen};
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        withdrawn_r <= '0;
        withdrawn_late_r <= '0;
        sent_r <= '0;
      end else begin
        withdrawn_r <= withdraw;
        withdrawn_late_r <= withdrawn_r;
        sent_r <= sent;
      end
    end

    assign o_report = '{withdrawn: withdrawn_r, cancel_sent: sent_r};

    property p_one_cancel_sent;
      @(posedge i_clk) disable iff (!i_rst_n) $onehot0(head_sent);
    endproperty

    property p_take_open;
      @(posedge i_clk) disable iff (!i_rst_n) (i_take != '0) |-> o_head_valid[$clog2(NUM_SLOTS)'(i_take - 1'b1)];
    endproperty

    logic [NUM_SLOTS-1:0] open_ref;

    always_comb begin
      logic open;
      open = 1'b1;
      for (int i = 0; i < NUM_SLOTS; i++) begin
        open = open && !dead_r[rd_ptr_r+PTR_W'(i)];
        if (i > 0) open = open && !head_cancel[i-1];
        open_ref[i] = open;
      end
    end

    property p_open_registered;
      @(posedge i_clk) disable iff (!i_rst_n) ((head_open_r ^ open_ref) & head_valid_r) == '0;
    endproperty

    a_one_cancel_sent :
    assert property (p_one_cancel_sent);
    a_open_registered :
    assert property (p_open_registered);
    a_take_open :
    assert property (p_take_open);
  end else begin : g_no_check
    /* verilator lint_off UNUSEDSIGNAL */
    logic discard_unused;
    req_check_t check_unused;
    /* verilator lint_on UNUSEDSIGNAL */

    assign discard_unused = i_discard;
    assign check_unused = i_check;
    assign head_open = '1;
    assign drop = 1'b0;
    assign o_report = '0;
  end

  // assertions
  property p_take_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(i_take) <= 32'(count_r);
  endproperty

  property p_count_range;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH;
  endproperty

  property p_push_stable;
    @(posedge i_clk) disable iff (!i_rst_n) i_push_valid && !o_push_ready |=> i_push_valid
        && $stable(
        i_push
    );
  endproperty

  property p_slot_crc;
    @(posedge i_clk) disable iff (!i_rst_n) push |-> body_crc == crc16_slot(
        body[FULL_BODY_W-1:0]
    );
  endproperty

  logic [NUM_SLOTS-1:0] head_valid_match;

  always_comb begin
    for (int i = 0; i < NUM_SLOTS; i++) head_valid_match[i] = head_valid_r[i] == (32'(count_r) > i);
  end

  property p_head_valid;
    @(posedge i_clk) disable iff (!i_rst_n) head_valid_match == '1;
  endproperty

  a_head_valid :
  assert property (p_head_valid);
  a_take_in_range :
  assert property (p_take_in_range);
  a_count_range :
  assert property (p_count_range);
  m_push_stable :
  assume property (p_push_stable);
  a_slot_crc :
  assert property (p_slot_crc);

endmodule
