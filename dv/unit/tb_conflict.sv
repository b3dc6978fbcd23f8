module tb_conflict;
  import dcb_pkg::*;
  import dcb_conflict_pkg::*;

  localparam int DEPTH = 32;
  localparam int LINE_W = 38;
  localparam int EW = 5;
  localparam int AW = 5;
  localparam int SW = 5;
  localparam int ACKS = 32;
  localparam int STS = 32;
  localparam int STALL_LIMIT = 300;

  typedef logic [LINE_W-1:0] addr_t;

  // clock and dut
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic a_valid, a_ready, a_hold, a_res_valid, a_res_proceed;
  logic a_res_offer;
  logic [EW-1:0] a_entry, a_res_entry;
  addr_t a_addr, a_res_addr;
  logic [DEPTH-1:0] out_free, out_arrived, in_free, in_answered, in_write;
  // the unit registers the answered bits, so a lookup sees those of the cycle before
  logic [DEPTH-1:0] in_answered_seen;
  logic ack_alloc_valid, ack_free_valid;
  logic [AW-1:0] ack_alloc_entry, ack_free_entry;
  logic [EW-1:0] ack_alloc_from;
  logic bi_valid, bi_ready, bi_snoop, room_req, room_snp;
  logic [EW-1:0] bi_entry;
  addr_t bi_addr;
  logic bf_valid, bf_ready, bf_back_inv, room_st;
  logic [SW-1:0] bf_entry;
  addr_t bf_addr;
  logic b_res_valid;
  look_kind_e b_res_kind;
  logic [EW-1:0] b_res_entry;
  outcome_e b_res_outcome;
  logic [SW-1:0] b_res_join;
  logic b_res_keep;
  addr_t b_res_addr;
  logic st_alloc_valid;
  logic [SW-1:0] st_alloc_entry;
  addr_t st_alloc_addr;
  logic [STS-1:0] st_free;

  dcb_conflict #(
      .TRACKER_DEPTH(DEPTH),
      .LINE_W       (LINE_W)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_a_valid        (a_valid),
      .o_a_ready        (a_ready),
      .i_a_entry        (a_entry),
      .i_a_addr         (a_addr),
      .i_a_hold         (a_hold),
      .o_a_res_valid    (a_res_offer),
      .o_a_res_entry    (a_res_entry),
      .o_a_res_proceed  (a_res_proceed),
      .o_a_res_addr     (a_res_addr),
      .i_out_free       (out_free),
      .i_out_arrived    (out_arrived),
      .i_ack_alloc_valid(ack_alloc_valid),
      .i_ack_alloc_entry(ack_alloc_entry),
      .i_ack_alloc_from (ack_alloc_from),
      .i_ack_free_valid (ack_free_valid),
      .i_ack_free_entry (ack_free_entry),
      .i_bi_valid       (bi_valid),
      .o_bi_ready       (bi_ready),
      .i_bi_entry       (bi_entry),
      .i_bi_snoop       (bi_snoop),
      .i_bi_addr        (bi_addr),
      .i_room_req       (room_req),
      .i_room_snp       (room_snp),
      .i_bf_valid       (bf_valid),
      .o_bf_ready       (bf_ready),
      .i_bf_entry       (bf_entry),
      .i_bf_back_inv    (bf_back_inv),
      .i_bf_addr        (bf_addr),
      .i_room_st        (room_st),
      .o_b_res_valid    (b_res_valid),
      .o_b_res_kind     (b_res_kind),
      .o_b_res_entry    (b_res_entry),
      .o_b_res_outcome  (b_res_outcome),
      .o_b_res_join     (b_res_join),
      .o_b_res_keep     (b_res_keep),
      .o_b_res_addr     (b_res_addr),
      .i_in_free        (in_free),
      .i_in_answered    (in_answered),
      .i_in_write       (in_write),
      .i_in_rd_entry    ('0),
      .o_in_rd_addr     (),
      .i_out_write      ('0),
      .i_snp_data_valid (1'b0),
      .i_snp_data_entry ('0),
      .i_st_alloc_valid (st_alloc_valid),
      .i_st_alloc_entry (st_alloc_entry),
      .i_st_alloc_addr  (st_alloc_addr),
      .i_st_free        (st_free)
  );

  // a result is taken only in a cycle without hold
  assign a_res_valid = a_res_offer && !a_hold;

  // reference of the tracked transactions, from the conflict table
  typedef enum {
    E_FREE,
    E_PEND,
    E_DONE,
    E_MARK
  } ent_e;

  ent_e  out_st[DEPTH];
  addr_t out_ad[DEPTH];
  bit    ack_live[ACKS];
  addr_t ack_ad[ACKS];
  ent_e  in_st[DEPTH];
  bit    in_snp[DEPTH];
  bit    in_wb[DEPTH];
  addr_t in_ad[DEPTH];
  ent_e  st_st[STS];
  bit    st_bi[STS];
  bit    st_join[STS];
  addr_t st_ad[STS];
  int    out_due[DEPTH];
  int    in_due[DEPTH];
  int    st_due[STS];
  // entries that have waited once, with the order in which they first waited
  bit    out_q[DEPTH];
  bit    in_q[DEPTH];
  bit    st_q[STS];
  int    out_seq[DEPTH];
  int    in_seq[DEPTH];
  int    st_seq[STS];
  int    wait_seq;
  // entries in the order they proceed: port A local requests, port B far requests
  int    served_a[$];
  int    served_b[$];
  int    out_stall[DEPTH];
  int    in_stall[DEPTH];
  int    st_stall[STS];

  // loop bounds held in variables keep the loops rolled in simulation
  int n_depth;
  int n_acks;
  int n_sts;

  int cycle;
  int failed;
  int passed;
  int test_failed;
  int results_a;
  int results_b;
  int waits_seen;
  int joins_seen;

  function automatic void fail(input string msg);
    test_failed++;
    if (test_failed <= 10) $display("tb_conflict: FAIL at cycle %0d: %s", cycle, msg);
  endfunction

  // outcome the table gives, judged on the state at the start of the cycle
  // a new lookup also waits behind every waiter of its kind on the line
  function automatic outcome_e expect_a(input int e);
    for (int k = 0; k < n_depth; k++) begin
      if (k != e && (out_st[k] == E_DONE || out_st[k] == E_MARK) && out_ad[k] == out_ad[e])
        return OUTCOME_WAIT;
      if (k != e && !out_q[e] && out_q[k] && out_ad[k] == out_ad[e]) return OUTCOME_WAIT;
    end
    for (int j = 0; j < n_acks; j++) if (ack_live[j] && ack_ad[j] == out_ad[e]) return OUTCOME_WAIT;
    return OUTCOME_PROCEED;
  endfunction

  function automatic outcome_e expect_b(input look_kind_e kind, input int e, output int join_idx);
    addr_t a;
    bit blocked;
    join_idx = -1;
    blocked = 0;
    a = (kind == LOOK_FAR_REQ || kind == LOOK_FAR_SNP) ? in_ad[e] : st_ad[e];
    case (kind)
      LOOK_FAR_REQ: begin
        for (int i = 0; i < n_depth; i++)
        if (i != e && !in_snp[i] && (in_st[i] == E_DONE || in_st[i] == E_MARK) && in_ad[i] == a)
          blocked = 1;
        for (int j = 0; j < n_sts; j++) if (st_st[j] == E_DONE && st_ad[j] == a) blocked = 1;
        for (int i = 0; i < n_depth; i++)
        if (i != e && !in_q[e] && in_q[i] && !in_snp[i] && in_ad[i] == a) blocked = 1;
      end
      LOOK_FAR_SNP: begin
        for (int k = 0; k < n_depth; k++) if (out_st[k] == E_MARK && out_ad[k] == a) blocked = 1;
        for (int j = 0; j < n_acks; j++) if (ack_live[j] && ack_ad[j] == a) blocked = 1;
        for (int i = 0; i < n_depth; i++)
        if (i != e && in_snp[i] && in_st[i] == E_DONE && in_ad[i] == a) blocked = 1;
        for (int i = 0; i < n_depth; i++)
        if (i != e && !in_q[e] && in_q[i] && in_snp[i] && in_ad[i] == a) blocked = 1;
      end
      LOOK_HOME_SNP: begin
        for (int j = 0; j < n_sts; j++)
        if (j != e && st_st[j] == E_DONE && st_ad[j] == a) begin
          // an entry whose free is reported in this cycle is already free in the snoop tracker
          if (st_join[j]) begin
            if (!st_free[j]) join_idx = j;
          end else begin
            blocked = 1;
          end
        end
        for (int j = 0; j < n_sts; j++)
        if (j != e && !st_q[e] && st_q[j] && !st_bi[j] && !st_join[j] && st_ad[j] == a) blocked = 1;
        for (int i = 0; i < n_depth; i++)
        if (!in_snp[i] && in_st[i] != E_FREE && in_answered_seen[i] && in_ad[i] == a) blocked = 1;
      end
      default: begin
        // a back-invalidation waits only for far WriteBacks of its line past their own lookup
        for (int i = 0; i < n_depth; i++)
        if (!in_snp[i] && in_wb[i] && (in_st[i] == E_DONE || in_st[i] == E_MARK) && in_ad[i] == a)
          blocked = 1;
      end
    endcase
    if (join_idx >= 0) return OUTCOME_JOIN;
    return blocked ? OUTCOME_WAIT : OUTCOME_PROCEED;
  endfunction

  // a home snoop keeps the filter grant of a far read the home has not answered
  function automatic bit expect_keep(input addr_t a);
    for (int i = 0; i < n_depth; i++)
    if (!in_snp[i] && !in_wb[i] && in_st[i] != E_FREE && !in_answered_seen[i] && in_ad[i] == a)
      return 1;
    return 0;
  endfunction

  // actions requested for the next cycle
  bit act_a;
  int act_a_entry;
  addr_t act_a_addr;
  bit act_bi;
  int act_bi_entry;
  bit act_bi_snoop;
  bit act_bi_wb;
  addr_t act_bi_addr;
  bit act_bf;
  int act_bf_entry;
  bit act_bf_bi;
  addr_t act_bf_addr;
  bit act_hold;
  bit act_room_req;
  bit act_room_snp;
  bit act_room_st;
  bit [DEPTH-1:0] act_out_free;
  bit [DEPTH-1:0] act_arrive;
  bit [DEPTH-1:0] act_in_free;
  bit [DEPTH-1:0] act_answer;
  bit [STS-1:0] act_st_free;
  int act_ack_alloc;
  int act_ack_from;
  int act_ack_free;
  int act_st_alloc;
  addr_t act_st_addr;

  // last results, for directed checks
  bit got_a[DEPTH];
  outcome_e last_a[DEPTH];
  bit got_in[DEPTH];
  outcome_e last_in[DEPTH];
  bit got_st[STS];
  outcome_e last_st[STS];
  int last_join[STS];

  function automatic void clear_actions();
    act_a = 0;
    act_bi = 0;
    act_bf = 0;
    act_hold = 0;
    act_room_req = 1;
    act_room_snp = 1;
    act_room_st = 1;
    act_out_free = '0;
    act_arrive = '0;
    act_in_free = '0;
    act_answer = '0;
    act_st_free = '0;
    act_ack_alloc = -1;
    act_ack_from = 0;
    act_ack_free = -1;
    act_st_alloc = -1;
    act_st_addr = '0;
  endfunction

  // one clock: drive, read the readies, take the results, update the reference
  bit a_taken;
  bit bi_taken;
  bit bf_taken;

  task automatic step();
    int join_idx;
    outcome_e want;
    @(negedge clk);
    a_hold = act_hold;
    room_req = act_room_req;
    room_snp = act_room_snp;
    room_st = act_room_st;
    out_free = act_out_free;
    in_free = act_in_free;
    st_free = act_st_free;
    in_answered_seen = in_answered;
    for (int k = 0; k < n_depth; k++) begin
      out_arrived[k] = out_st[k] == E_MARK;
      in_answered[k] = !in_snp[k] && in_st[k] == E_MARK;
      in_write[k]    = in_wb[k];
    end
    // the tracker writes the kind at allocation, before it offers the lookup
    if (act_bi) begin
      act_bi_wb = !act_bi_snoop && ($urandom_range(2) == 0);
      in_write[act_bi_entry] = act_bi_wb;
    end
    ack_alloc_valid = act_ack_alloc >= 0;
    ack_alloc_entry = AW'(act_ack_alloc);
    ack_alloc_from = EW'(act_ack_from);
    ack_free_valid = act_ack_free >= 0;
    ack_free_entry = AW'(act_ack_free);
    st_alloc_valid = act_st_alloc >= 0;
    st_alloc_entry = SW'(act_st_alloc);
    st_alloc_addr = act_st_addr;
    a_valid = 0;
    a_entry = EW'(act_a_entry);
    a_addr = act_a_addr;
    bi_valid = act_bi;
    bi_entry = EW'(act_bi_entry);
    bi_snoop = act_bi_snoop;
    bi_addr = act_bi_addr;
    bf_valid = act_bf;
    bf_entry = SW'(act_bf_entry);
    bf_back_inv = act_bf_bi;
    bf_addr = act_bf_addr;
    #1;
    a_valid = act_a && a_ready;
    #1;
    a_taken  = a_valid;
    bi_taken = bi_valid && bi_ready;
    bf_taken = bf_valid && bf_ready;

    // results against the reference
    if (a_res_valid) begin
      int e = int'(a_res_entry);
      results_a++;
      if (out_st[e] != E_PEND) fail($sformatf("port A result for entry %0d not in lookup", e));
      want = expect_a(e);
      if ((want == OUTCOME_PROCEED) != a_res_proceed)
        fail($sformatf("port A entry %0d proceed %0d, table says %s", e, a_res_proceed, want.name()
             ));
      if (a_res_addr != out_ad[e]) fail("port A result address");
      if (!a_res_proceed) waits_seen++;
      if (a_res_proceed) begin
        for (int k = 0; k < n_depth; k++)
        if (k != e && out_q[e] && out_q[k] && out_ad[k] == out_ad[e] && out_seq[k] < out_seq[e])
          fail($sformatf("port A entry %0d proceeds ahead of older waiter %0d", e, k));
        served_a.push_back(e);
      end
      out_due[e] = -10;
      got_a[e] = 1;
      last_a[e] = a_res_proceed ? OUTCOME_PROCEED : OUTCOME_WAIT;
      out_stall[e] = 0;
    end
    if (b_res_valid) begin
      int e = int'(b_res_entry);
      results_b++;
      if (b_res_kind == LOOK_FAR_REQ || b_res_kind == LOOK_FAR_SNP) begin
        if (in_st[e] != E_PEND)
          fail($sformatf("port B result for inbound entry %0d not in lookup", e));
        if ((b_res_kind == LOOK_FAR_SNP) != in_snp[e]) fail("port B result kind");
        if (b_res_addr != in_ad[e]) fail("port B result address");
        got_in[e]   = 1;
        last_in[e]  = b_res_outcome;
        in_stall[e] = 0;
        in_due[e]   = -10;
        if (b_res_outcome == OUTCOME_PROCEED) begin
          for (int i = 0; i < n_depth; i++)
          if (i != e && in_q[e] && in_q[i] && in_snp[i] == in_snp[e] && in_ad[i] == in_ad[e]
              && in_seq[i] < in_seq[e])
            fail($sformatf("port B entry %0d proceeds ahead of older waiter %0d", e, i));
          if (!in_snp[e]) served_b.push_back(e);
        end
      end else begin
        if (st_st[e] != E_PEND)
          fail($sformatf("port B result for snoop entry %0d not in lookup", e));
        if ((b_res_kind == LOOK_BACK_INV) != st_bi[e]) fail("port B result kind");
        if (b_res_addr != st_ad[e]) fail("port B result address");
        got_st[e] = 1;
        last_st[e] = b_res_outcome;
        last_join[e] = int'(b_res_join);
        st_stall[e] = 0;
        st_due[e] = -10;
        if (b_res_outcome != OUTCOME_WAIT && !st_bi[e]) begin
          for (int j = 0; j < n_sts; j++)
          if (j != e && st_q[e] && st_q[j] && !st_bi[j] && !st_join[j] && st_ad[j] == st_ad[e]
              && st_seq[j] < st_seq[e])
            fail($sformatf("home snoop %0d proceeds ahead of older waiter %0d", e, j));
        end
      end
      want = expect_b(b_res_kind, e, join_idx);
      if (want != b_res_outcome)
        fail($sformatf(
             "port B %s entry %0d outcome %s, table says %s",
             b_res_kind.name(),
             e,
             b_res_outcome.name(),
             want.name()
             ));
      if (b_res_outcome == OUTCOME_JOIN) begin
        joins_seen++;
        if (!(st_join[b_res_join] && st_st[b_res_join] == E_DONE && st_ad[b_res_join] == st_ad[e]))
          fail("join_idx names no back-invalidation or snoop before read of the line");
      end
      if (b_res_kind == LOOK_HOME_SNP && b_res_keep != expect_keep(st_ad[e]))
        fail($sformatf("port B home snoop %0d keep_grant %0d", e, b_res_keep));
      if (b_res_outcome == OUTCOME_WAIT) waits_seen++;
    end

    // first lookup of a new entry answers in the next cycle, one cycle later for
    // the second of two port B lookups taken together, and port A results wait
    // out every cycle of hold
    for (int k = 0; k < n_depth; k++) begin
      if (a_hold && out_due[k] >= cycle) out_due[k]++;
      if (out_due[k] == cycle) fail($sformatf("port A result late for entry %0d", k));
      if (in_due[k] == cycle) fail($sformatf("port B result late for entry %0d", k));
    end
    for (int j = 0; j < n_sts; j++) begin
      if (st_due[j] == cycle) fail($sformatf("port B filter result late for entry %0d", j));
    end

    // entries whose line is clear must see a result within a bound
    for (int k = 0; k < n_depth; k++) begin
      int join_unused;
      if (out_st[k] == E_PEND && expect_a(k) == OUTCOME_PROCEED) out_stall[k]++;
      else out_stall[k] = 0;
      if (in_st[k] == E_PEND && expect_b(
              in_snp[k] ? LOOK_FAR_SNP : LOOK_FAR_REQ, k, join_unused
          ) == OUTCOME_PROCEED)
        in_stall[k]++;
      else in_stall[k] = 0;
      if (out_stall[k] > STALL_LIMIT || in_stall[k] > STALL_LIMIT) begin
        fail($sformatf("entry %0d never woke", k));
        out_stall[k] = 0;
        in_stall[k]  = 0;
      end
    end
    for (int j = 0; j < n_sts; j++) begin
      int join_unused;
      if (st_st[j] == E_PEND && expect_b(
              st_bi[j] ? LOOK_BACK_INV : LOOK_HOME_SNP, j, join_unused
          ) != OUTCOME_WAIT)
        st_stall[j]++;
      else st_stall[j] = 0;
      if (st_stall[j] > STALL_LIMIT) begin
        fail($sformatf("snoop entry %0d never woke", j));
        st_stall[j] = 0;
      end
    end

    @(posedge clk);
    cycle++;

    // reference updates of this cycle
    if (a_res_valid && a_res_proceed) begin
      out_st[a_res_entry] = E_DONE;
      out_q[a_res_entry]  = 0;
    end else if (a_res_valid && !out_q[a_res_entry]) begin
      out_q[a_res_entry]   = 1;
      out_seq[a_res_entry] = wait_seq++;
    end
    if (b_res_valid && b_res_outcome != OUTCOME_WAIT) begin
      if (b_res_kind == LOOK_FAR_REQ || b_res_kind == LOOK_FAR_SNP) begin
        in_st[b_res_entry] = E_DONE;
        in_q[b_res_entry]  = 0;
      end else begin
        st_st[b_res_entry] = E_DONE;
        st_q[b_res_entry]  = 0;
      end
    end else if (b_res_valid) begin
      if (b_res_kind == LOOK_FAR_REQ || b_res_kind == LOOK_FAR_SNP) begin
        if (!in_q[b_res_entry]) begin
          in_q[b_res_entry]   = 1;
          in_seq[b_res_entry] = wait_seq++;
        end
      end else if (!st_q[b_res_entry]) begin
        st_q[b_res_entry]   = 1;
        st_seq[b_res_entry] = wait_seq++;
      end
    end
    for (int k = 0; k < n_depth; k++) begin
      if (act_arrive[k] && out_st[k] == E_DONE) out_st[k] = E_MARK;
      if (act_answer[k] && in_st[k] == E_DONE && !in_snp[k]) in_st[k] = E_MARK;
      if (act_out_free[k]) begin
        out_st[k] = E_FREE;
        out_q[k]  = 0;
      end
      if (act_in_free[k]) begin
        in_st[k] = E_FREE;
        in_q[k]  = 0;
      end
    end
    for (int j = 0; j < n_sts; j++) begin
      if (act_st_free[j]) begin
        st_st[j] = E_FREE;
        st_q[j]  = 0;
      end
    end
    if (act_ack_alloc >= 0) begin
      ack_live[act_ack_alloc] = 1;
      ack_ad[act_ack_alloc]   = out_ad[act_ack_from];
    end
    if (act_ack_free >= 0) ack_live[act_ack_free] = 0;
    if (act_st_alloc >= 0) begin
      st_st[act_st_alloc]   = E_DONE;
      st_bi[act_st_alloc]   = 0;
      st_join[act_st_alloc] = 1;
      st_ad[act_st_alloc]   = act_st_addr;
    end
    if (a_taken) begin
      out_st[act_a_entry]  = E_PEND;
      out_ad[act_a_entry]  = act_a_addr;
      out_due[act_a_entry] = cycle + (a_hold ? 1 : 0);
    end
    if (bi_taken) begin
      in_st[act_bi_entry]  = E_PEND;
      in_snp[act_bi_entry] = act_bi_snoop;
      in_wb[act_bi_entry]  = act_bi_wb;
      in_ad[act_bi_entry]  = act_bi_addr;
      in_due[act_bi_entry] = cycle + (bf_taken ? 1 : 0);
    end
    if (bf_taken) begin
      st_st[act_bf_entry]   = E_PEND;
      st_bi[act_bf_entry]   = act_bf_bi;
      st_join[act_bf_entry] = act_bf_bi;
      st_ad[act_bf_entry]   = act_bf_addr;
      st_due[act_bf_entry]  = cycle + (bi_taken ? 1 : 0);
    end
    clear_actions();
  endtask

  task automatic steps(input int n);
    repeat (n) step();
  endtask

  task automatic reset_all();
    rst_n = 0;
    clear_actions();
    for (int k = 0; k < n_depth; k++) begin
      out_st[k] = E_FREE;
      in_st[k] = E_FREE;
      in_snp[k] = 0;
      in_wb[k] = 0;
      out_due[k] = -10;
      in_due[k] = -10;
      out_q[k] = 0;
      in_q[k] = 0;
      out_stall[k] = 0;
      in_stall[k] = 0;
      got_a[k] = 0;
      got_in[k] = 0;
    end
    for (int j = 0; j < n_acks; j++) ack_live[j] = 0;
    for (int j = 0; j < n_sts; j++) begin
      st_st[j] = E_FREE;
      st_bi[j] = 0;
      st_join[j] = 0;
      st_due[j] = -10;
      st_q[j] = 0;
      st_stall[j] = 0;
      got_st[j] = 0;
    end
    steps(3);
    rst_n = 1;
    steps(1);
  endtask

  // directed helpers
  task automatic new_out(input int e, input addr_t a);
    act_a = 1;
    act_a_entry = e;
    act_a_addr = a;
    got_a[e] = 0;
  endtask

  task automatic new_in(input int e, input bit snoop, input addr_t a);
    act_bi = 1;
    act_bi_entry = e;
    act_bi_snoop = snoop;
    act_bi_addr = a;
    got_in[e] = 0;
  endtask

  task automatic new_st(input int e, input bit back_inv, input addr_t a);
    act_bf = 1;
    act_bf_entry = e;
    act_bf_bi = back_inv;
    act_bf_addr = a;
    got_st[e] = 0;
  endtask

  // a read moves to the CompAck table, and its outbound entry frees in the next cycle
  task automatic move_to_ack_table(input int ack, input int e);
    act_ack_alloc = ack;
    act_ack_from  = e;
    step();
    act_out_free[e] = 1;
    step();
    steps(12);
  endtask

  function automatic void want(input bit got, input outcome_e have, input outcome_e expect_outcome,
                               input string what);
    if (!got) fail($sformatf("%s: no result", what));
    else if (have != expect_outcome)
      fail($sformatf("%s: %s, expected %s", what, have.name(), expect_outcome.name()));
  endfunction

  function automatic void finish_test(input string name);
    if (test_failed == 0) begin
      passed++;
      $display("tb_conflict: %s passed", name);
    end else begin
      failed++;
      $display("tb_conflict: %s FAILED (%0d errors)", name, test_failed);
    end
    test_failed = 0;
  endfunction

  localparam addr_t LINE_X = 38'h12_3456_7891;
  localparam addr_t LINE_Y = 38'h00_0000_0041;
  // same low bits as LINE_X, other high bits
  localparam addr_t LINE_Z = 38'h22_3456_7891;

  // rows of the conflict table
  task automatic test_local_requests();
    reset_all();
    new_out(0, LINE_X);
    step();
    step();
    want(got_a[0], last_a[0], OUTCOME_PROCEED, "first local request");
    new_out(1, LINE_X);
    step();
    new_out(2, LINE_Z);
    step();
    want(got_a[1], last_a[1], OUTCOME_WAIT, "local request behind outbound entry");
    step();
    want(got_a[2], last_a[2], OUTCOME_PROCEED, "partial match of another line");
    got_a[1] = 0;
    act_arrive[0] = 1;
    step();
    move_to_ack_table(5, 0);
    want(got_a[1], last_a[1], OUTCOME_WAIT, "local request behind CompAck-table entry");
    got_a[1] = 0;
    act_ack_free = 5;
    step();
    steps(12);
    want(got_a[1], last_a[1], OUTCOME_PROCEED, "local request after the CompAck");
    finish_test("local_requests");
  endtask

  task automatic test_far_snoops();
    reset_all();
    new_out(0, LINE_X);
    steps(2);
    new_in(3, 1, LINE_X);
    steps(2);
    want(got_in[3], last_in[3], OUTCOME_PROCEED,
         "far snoop past an outbound entry with no response");
    new_in(4, 1, LINE_X);
    steps(2);
    want(got_in[4], last_in[4], OUTCOME_WAIT, "far snoop behind a far snoop");
    act_in_free[3] = 1;
    step();
    steps(12);
    want(got_in[4], last_in[4], OUTCOME_PROCEED, "far snoop after the far snoop frees");
    act_in_free[4] = 1;
    act_arrive[0]  = 1;
    step();
    new_in(6, 1, LINE_X);
    steps(2);
    want(got_in[6], last_in[6], OUTCOME_WAIT, "far snoop deferred by a response that arrived");
    got_in[6] = 0;
    move_to_ack_table(2, 0);
    want(got_in[6], last_in[6], OUTCOME_WAIT, "far snoop deferred by a CompAck-table entry");
    got_in[6] = 0;
    act_ack_free = 2;
    step();
    steps(12);
    want(got_in[6], last_in[6], OUTCOME_PROCEED,
         "deferred far snoop answered when its entry frees");
    // a local request takes no notice of far snoops
    new_out(1, LINE_X);
    steps(2);
    want(got_a[1], last_a[1], OUTCOME_PROCEED, "local request past a far snoop");
    finish_test("far_snoops");
  endtask

  task automatic test_far_requests();
    reset_all();
    new_in(0, 0, LINE_Y);
    steps(2);
    want(got_in[0], last_in[0], OUTCOME_PROCEED, "first far request");
    new_in(1, 0, LINE_Y);
    steps(2);
    want(got_in[1], last_in[1], OUTCOME_WAIT, "far request behind far request");
    act_st_alloc = 7;
    act_st_addr  = LINE_X;
    step();
    new_in(2, 0, LINE_X);
    steps(2);
    want(got_in[2], last_in[2], OUTCOME_WAIT, "far request behind snoop-tracker entry");
    act_st_free[7] = 1;
    act_in_free[0] = 1;
    step();
    steps(12);
    want(got_in[1], last_in[1], OUTCOME_PROCEED, "far request after its blocker frees");
    want(got_in[2], last_in[2], OUTCOME_PROCEED, "far request after the snoop frees");
    // far snoops and far requests live in different domains
    new_in(3, 1, LINE_Y);
    steps(2);
    want(got_in[3], last_in[3], OUTCOME_PROCEED, "far snoop past a far request");
    finish_test("far_requests");
  endtask

  task automatic test_home_snoops();
    reset_all();
    new_in(0, 0, LINE_Y);
    steps(2);
    new_st(0, 0, LINE_Y);
    steps(2);
    want(got_st[0], last_st[0], OUTCOME_PROCEED, "home snoop past an unanswered far request");
    act_st_free[0] = 1;
    act_answer[0]  = 1;
    step();
    new_st(1, 0, LINE_Y);
    steps(2);
    want(got_st[1], last_st[1], OUTCOME_WAIT, "home snoop deferred by an answered far request");
    got_st[1] = 0;
    act_in_free[0] = 1;
    step();
    steps(12);
    want(got_st[1], last_st[1], OUTCOME_PROCEED, "deferred home snoop after the far request frees");
    new_st(2, 0, LINE_Y);
    steps(2);
    want(got_st[2], last_st[2], OUTCOME_WAIT, "home snoop behind another snoop-tracker entry");
    act_st_free[1] = 1;
    step();
    steps(12);
    want(got_st[2], last_st[2], OUTCOME_PROCEED, "home snoop after the snoop frees");
    act_st_free[2] = 1;
    step();
    new_st(9, 1, LINE_X);
    steps(2);
    want(got_st[9], last_st[9], OUTCOME_PROCEED, "back-invalidation");
    new_st(10, 0, LINE_X);
    steps(2);
    want(got_st[10], last_st[10], OUTCOME_JOIN, "home snoop joins the back-invalidation");
    if (got_st[10] && last_join[10] != 9) fail("join_idx names the wrong entry");
    new_in(4, 0, LINE_Z);
    steps(2);
    new_st(11, 1, LINE_Z);
    steps(2);
    want(got_st[11], last_st[11], OUTCOME_WAIT, "back-invalidation behind a far request");
    act_in_free[4] = 1;
    step();
    steps(12);
    want(got_st[11], last_st[11], OUTCOME_PROCEED, "back-invalidation after the far request");
    finish_test("home_snoops");
  endtask

  // the blocker frees in the cycle its waiter is recorded
  task automatic test_same_cycle_wake();
    reset_all();
    new_out(0, LINE_X);
    steps(2);
    new_out(1, LINE_X);
    step();
    act_out_free[0] = 1;
    step();
    want(got_a[1], last_a[1], OUTCOME_WAIT, "waiter recorded as its blocker frees");
    got_a[1] = 0;
    steps(12);
    want(got_a[1], last_a[1], OUTCOME_PROCEED, "waiter woken by a free in its own cycle");
    // a read moves into the CompAck table while a lookup of its line is in flight
    new_out(2, LINE_Y);
    steps(2);
    act_arrive[2] = 1;
    step();
    new_out(3, LINE_Y);
    move_to_ack_table(0, 2);
    want(got_a[3], last_a[3], OUTCOME_WAIT, "lookup in flight across the move");
    act_ack_free = 0;
    step();
    steps(12);
    want(got_a[3], last_a[3], OUTCOME_PROCEED, "lookup after the CompAck");
    // stage 2 held by link transmit
    new_out(4, LINE_Z);
    act_hold = 1;
    step();
    act_hold = 1;
    step();
    act_hold = 1;
    step();
    if (got_a[4]) fail("result while held");
    step();
    want(got_a[4], last_a[4], OUTCOME_PROCEED, "held lookup");
    finish_test("same_cycle_wake");
  endtask

  // Sixteen requests to one line, alternating between the ports, arrive while
  // a slow blocker and then each served request hold the line. Every request
  // must proceed, and in the order it was accepted on its port. Entries are
  // taken from the top down, so an order by index would be the reverse.
  task automatic test_arrival_order(input int spacing, input int first_hold, input int hold);
    int arrived_a[$];
    int arrived_b[$];
    int free_at_a[DEPTH];
    int free_at_b[DEPTH];
    int next_a;
    int next_b;
    int sent;
    int c;
    reset_all();
    served_a.delete();
    served_b.delete();
    for (int k = 0; k < DEPTH; k++) begin
      free_at_a[k] = -1;
      free_at_b[k] = -1;
    end
    next_a = DEPTH - 2;
    next_b = DEPTH - 2;
    sent   = 0;
    new_out(DEPTH - 1, LINE_X);
    new_in(DEPTH - 1, 0, LINE_X);
    arrived_a.push_back(DEPTH - 1);
    arrived_b.push_back(DEPTH - 1);
    step();
    for (c = 0; c < 1500 && (served_a.size() < 9 || served_b.size() < 9); c++) begin
      // new requests keep arriving while earlier ones wake and retry
      act_room_req = $urandom_range(9) != 0;
      if (sent < 16 && c % spacing == 0) begin
        if (sent % 2 == 0) new_out(next_a, LINE_X);
        else if (act_room_req) new_in(next_b, 0, LINE_X);
      end
      for (int k = 0; k < DEPTH; k++) begin
        if (free_at_a[k] == cycle) act_out_free[k] = 1;
        if (free_at_b[k] == cycle) act_in_free[k] = 1;
      end
      step();
      if (a_taken) begin
        arrived_a.push_back(next_a);
        next_a--;
        sent++;
      end
      if (bi_taken) begin
        arrived_b.push_back(next_b);
        next_b--;
        sent++;
      end
      for (int k = 0; k < DEPTH; k++) begin
        if (out_st[k] == E_DONE && free_at_a[k] < cycle)
          free_at_a[k] = cycle + (k == DEPTH - 1 ? first_hold : hold);
        if (in_st[k] == E_DONE && free_at_b[k] < cycle)
          free_at_b[k] = cycle + (k == DEPTH - 1 ? first_hold : hold);
      end
    end
    if (arrived_a.size() != 9 || arrived_b.size() != 9)
      fail($sformatf("only %0d and %0d requests accepted", arrived_a.size(), arrived_b.size()));
    if (served_a != arrived_a)
      fail($sformatf("port A served %p, accepted %p", served_a, arrived_a));
    if (served_b != arrived_b)
      fail($sformatf("port B served %p, accepted %p", served_b, arrived_b));
    finish_test($sformatf("arrival_order_%0d_%0d_%0d", spacing, first_hold, hold));
  endtask

  // random traffic on a few lines with partial-key aliases
  addr_t lines[6];

  task automatic test_random(input int seed, input int n);
    int free_list[$];
    process::self().srandom(seed);
    reset_all();
    lines = '{LINE_X, LINE_Y, LINE_Z, 38'h22_3456_7892, 38'h01_0000_0041, 38'h00_0000_0042};
    for (int c = 0; c < n; c++) begin
      bit draining = c > n - 2000;
      act_hold = $urandom_range(99) < 20;
      act_room_req = $urandom_range(99) < 80;
      act_room_snp = $urandom_range(99) < 80;
      act_room_st = $urandom_range(99) < 80;
      if (!draining && $urandom_range(99) < 40) begin
        int e = $urandom_range(DEPTH - 1);
        if (out_st[e] == E_FREE) new_out(e, lines[$urandom_range(5)]);
      end
      if (!draining && $urandom_range(99) < 40) begin
        int e = $urandom_range(DEPTH - 1);
        bit s = 1'($urandom_range(1));
        if (in_st[e] == E_FREE && (s ? act_room_snp : act_room_req))
          new_in(e, s, lines[$urandom_range(5)]);
      end
      if (!draining && $urandom_range(99) < 20) begin
        int j = $urandom_range(STS - 1);
        if (st_st[j] == E_FREE) new_st(j, $urandom_range(3) == 0, lines[$urandom_range(5)]);
      end
      if (!draining && $urandom_range(99) < 3) begin
        int j = $urandom_range(STS - 1);
        if (st_st[j] == E_FREE && !(act_bf && act_bf_entry == j)) begin
          act_st_alloc = j;
          act_st_addr  = lines[$urandom_range(5)];
        end
      end
      // completions of entries past their lookup
      for (int k = 0; k < n_depth; k++) begin
        if (out_st[k] == E_DONE && $urandom_range(99) < 5) act_arrive[k] = 1;
        else if (out_st[k] == E_MARK && $urandom_range(99) < 8) begin
          if ($urandom_range(1) == 0 || act_ack_alloc >= 0) act_out_free[k] = 1;
          else begin
            for (int j = 0; j < n_acks; j++)
            if (!ack_live[j] && act_ack_alloc < 0 && act_ack_free != j) act_ack_alloc = j;
            if (act_ack_alloc >= 0) act_ack_from = k;
          end
        end
        if (in_st[k] == E_DONE && !in_snp[k] && $urandom_range(99) < 5) act_answer[k] = 1;
        else if ((in_st[k] == E_MARK || (in_st[k] == E_DONE && in_snp[k])) && $urandom_range(
                99
            ) < 6)
          act_in_free[k] = 1;
      end
      // an outbound read leaves its entry a cycle after moving to the table
      for (int j = 0; j < n_acks; j++) begin
        if (ack_live[j] && act_ack_free < 0 && act_ack_alloc != j && $urandom_range(99) < 4)
          act_ack_free = j;
      end
      for (int k = 0; k < n_depth; k++) begin
        // the moved entry frees in the cycle after the move
        if (out_st[k] == E_MARK) begin
          for (int j = 0; j < n_acks; j++)
          if (ack_live[j] && ack_ad[j] == out_ad[k] && $urandom_range(1) == 1) act_out_free[k] = 1;
        end
      end
      for (int j = 0; j < n_sts; j++) begin
        if (st_st[j] == E_DONE && $urandom_range(99) < 6 && act_st_alloc != j) act_st_free[j] = 1;
      end
      if (act_bf && act_st_free[act_bf_entry]) act_bf = 0;
      if (act_st_alloc >= 0 && act_st_free[act_st_alloc]) act_st_free[act_st_alloc] = 0;
      step();
    end
    for (int k = 0; k < n_depth; k++) begin
      if (out_st[k] == E_PEND || in_st[k] == E_PEND)
        fail($sformatf("entry %0d still in lookup", k));
    end
    for (int j = 0; j < n_sts; j++)
      if (st_st[j] == E_PEND) fail($sformatf("snoop entry %0d still in lookup", j));
    if (waits_seen < 50) fail($sformatf("only %0d waits seen", waits_seen));
    if (joins_seen < 5) fail($sformatf("only %0d joins seen", joins_seen));
    $display("tb_conflict: seed %0d, %0d port A and %0d port B results, %0d waits, %0d joins",
             seed, results_a, results_b, waits_seen, joins_seen);
    results_a  = 0;
    results_b  = 0;
    waits_seen = 0;
    joins_seen = 0;
    finish_test($sformatf("random_seed%0d", seed));
  endtask

  initial begin
    n_depth = DEPTH;
    n_acks = ACKS;
    n_sts = STS;
    cycle = 0;
    failed = 0;
    passed = 0;
    test_failed = 0;
    results_a = 0;
    results_b = 0;
    waits_seen = 0;
    joins_seen = 0;
    wait_seq = 0;
    test_local_requests();
    test_far_snoops();
    test_far_requests();
    test_home_snoops();
    test_same_cycle_wake();
    test_arrival_order(3, 60, 10);
    test_arrival_order(2, 8, 4);
    test_arrival_order(5, 12, 7);
    test_arrival_order(1, 30, 3);
    test_random(1, 20000);
    test_random(2, 20000);
    test_random(3, 20000);
    $display("tb_conflict: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_conflict: failures");
    $finish;
  end

  initial begin
    #10_000_000;
    $display("tb_conflict: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_conflict: time-out");
  end

endmodule
