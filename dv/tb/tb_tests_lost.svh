// Reads OVERFLOW and one cause counter so that each read samples no earlier than its stated
// cycle after the last flit, then again 1,000 cycles later. Every record is logged or counted
// lost once, and the log was never read.
task automatic lost_counts_check(string name, int records, bit [31:0] st0, bit [11:0] cause_addr,
                                 bit [31:0] cause0, longint t_last, int overflow_settled,
                                 int count_settled);
  bit [31:0] v;
  bit [31:0] st;
  bit [31:0] st_later;
  bit [31:0] cause;
  bit [31:0] cause_later;
  longint t_call;
  int latency;
  int logged;
  longint t_st;
  longint t_cause;

  // an idle read shows how many cycles a read takes to sample
  t_call = cycle;
  rd(0, 12'h054, v);
  latency = int'(apb_last_edge[0] - t_call);

  while (cycle + latency < t_last + overflow_settled) @(negedge clk);
  rd(0, 12'h040, st);
  t_st = apb_last_edge[0];
  while (cycle + latency < t_last + count_settled) @(negedge clk);
  rd(0, cause_addr, cause);
  t_cause = apb_last_edge[0];
  logged = 32 - int'(st0[5:0]);
  note($sformatf("%s: %0d records, ERR_LOG_STATUS %08h sampled %0d cycles after the last flit, cause counter %0d sampled %0d cycles after",
                 name, records, st, t_st - t_last, cause - cause0, t_cause - t_last));
  check(t_st - t_last >= overflow_settled && t_cause - t_last >= count_settled, $sformatf(
        "%s_read_time: reads sampled %0d and %0d cycles after the last flit, before %0d and %0d",
        name, t_st - t_last, t_cause - t_last, overflow_settled, count_settled));
  check(st[5:0] == 6'd32, $sformatf("%s_log_count: COUNT reads %0d, expected 32", name, st[5:0]));
  check(int'(st[31:16]) - int'(st0[31:16]) == records - logged, $sformatf(
        "%s_overflow: OVERFLOW rose by %0d for %0d records with room for %0d, expected %0d", name,
        int'(st[31:16]) - int'(st0[31:16]), records, logged, records - logged));
  check(int'(cause - cause0) >= logged && int'(cause - cause0) <= records, $sformatf(
        "%s_cause_count: the cause counter rose by %0d for %0d records", name, cause - cause0,
        records));

  cycles(1000);
  rd(0, 12'h040, st_later);
  rd(0, cause_addr, cause_later);
  check(st_later[31:16] == st[31:16] && cause_later == cause, $sformatf(
        "%s_settled: OVERFLOW %0d and cause counter %0d 1,000 cycles later, %0d and %0d at the stated cycles",
        name, st_later[31:16], cause_later - cause0, st[31:16], cause - cause0));
endtask

// Header flits from bridge 1 whose four full slots all fail their CRC, one flit a cycle, into
// a full error log. Each flit gives four bad header records.
task automatic test_lost_rx_flood();
  localparam int FLITS = 300;
  bit [31:0] st0;
  bit [31:0] bad0;
  bit sent[tb_flit_t];
  int seen;
  longint t0;
  longint t_last;
  wait_link(200);
  cycles(100);
  rd(0, 12'h040, st0);
  rd(0, 12'h084, bad0);

  for (int k = 0; k < FLITS; k++) begin
    tb_hdr h = new();
    tb_raw r;
    for (int i = 0; i < 4; i++) begin
      h.fmt[i] = 2'd1;
      h.full[i] = new_full(L_COMP, 8'(rnd()), 3'(rnd()), '0, 0);
      h.bad_slot[i] = 1;
    end
    r = link.dir[1].raw_hdr(h, 0, null);
    sent[r.flit] = 1;
    link.dir[1].raw_q.push_back(r);
  end

  // the last of them at the receiver's port
  seen = 0;
  t0 = cycle;
  t_last = 0;
  while (seen < FLITS && cycle - t0 < 4 * FLITS) begin
    @(negedge clk);
    if (link_rx_valid[0] && sent.exists(link_rx_flit[0])) begin
      seen++;
      t_last = cycle;
    end
  end
  check(seen == FLITS, $sformatf("lost_rx_flood: %0d of %0d bad flits reached bridge 0", seen,
                                 FLITS));
  check(t_last - t0 < 2 * FLITS, $sformatf("lost_rx_flood: the bad flits took %0d cycles",
                                           t_last - t0));
  lost_counts_check("lost_rx_flood", 4 * FLITS, st0, 12'h084, bad0, t_last, 8, 9);
  final_checks();
endtask

// fills bridge 0's error log with excess credits and waits until nothing more reaches it
task automatic lost_log_fill(string name, output bit [31:0] st0);
  bit [31:0] st_again;
  st0 = 0;
  for (int k = 0; k < 8 && st0[5:0] != 6'd32; k++) begin
    link.dir[1].crd_flood_until = now + 12;
    cycles(300);
    rd(0, 12'h040, st0);
  end
  cycles(300);
  rd(0, 12'h040, st_again);
  check(st0[5:0] == 6'd32 && st_again == st0, $sformatf(
        "%s_scene: ERR_LOG_STATUS %08h and then %08h after the excess credits, expected a full log that has settled",
        name, st0, st_again));
endtask

// reads of far lines, each on a line of its own, all accepted before any of them expires
task automatic lost_reads(tb_line_t base, int n, bit expect_err, ref tb_op ops[$]);
  ops.delete();
  for (int k = 0; k < n; k++) begin
    tb_op op = new_op(OP_RS, home_line(1, base + tb_line_t'(k)), 0);
    op.expect_err = expect_err;
    sock[0].cores[k % 2].queue_op(op);
    ops.push_back(op);
  end
endtask

task automatic lost_reads_done(string name, tb_op ops[$], int n, output longint t_last);
  longint t0 = cycle;
  bit all_done = 0;
  while (!all_done && cycle - t0 < n) begin
    @(negedge clk);
    all_done = 1;
    foreach (ops[k]) if (!ops[k].done) all_done = 0;
  end
  check(all_done, $sformatf("%s_scene: reads not answered within %0d cycles", name, n));
  t_last = 0;
  foreach (ops[k]) if (ops[k].t_done > t_last) t_last = ops[k].t_done;
endtask

// Phase 1: 24 reads lose their CompData on the link and expire together while bridge 0's log
// is full and unread. Every timeout record is lost, and the ErrResp of each read comes after
// its expiry is reported, so the last ErrResp bounds the cycle in which the outbound tracker
// found the last record. Phase 2: the far home answers so that the CompData of 24 reads
// arrives from 12 cycles before to 12 cycles after their expiries, so that late-response
// records from link data meet the timeout records in the outbound tracker. The
// specification gives no cycle for the judgement of a data flit, so phase 2 reads its counts
// 64 cycles after the last event and again 1,000 cycles later.
task automatic test_lost_outbound_flood();
  localparam int READS = 24;
  bit [31:0] st0;
  bit [31:0] st;
  bit [31:0] st_later;
  bit [31:0] cause0;
  bit [31:0] late0;
  bit [31:0] timeouts;
  bit [31:0] lates;
  bit [31:0] timeouts_later;
  bit [31:0] lates_later;
  tb_op ops[$];
  tb_op op;
  int timeout;
  longint t_last;
  longint t_sent;
  longint round_trip;
  bit [7:0] tag;
  bit [2:0] gen;
  int rounds_both;
  int delays[4] = '{-12, -4, 4, 12};
  timeout = timeout_cycles();
  wait_link(200);
  link.dir[0].log_en = 1;
  link.dir[1].log_en = 1;
  lost_log_fill("lost_outbound", st0);

  // phase 1: timeouts only
  rd(0, 12'h0b4, cause0);
  link.dir[1].check_credits = 0;
  link.dir[1].drop_n[3] += READS;
  lost_reads('h6400, READS, 1, ops);
  lost_reads_done("lost_outbound", ops, 3 * timeout, t_last);
  foreach (ops[k]) begin
    check(ops[k].outcome == OUT_ERR, $sformatf(
          "lost_outbound_answer: read %0d of line %0h, whose CompData was lost, ended with outcome %0d",
          k, ops[k].line, ops[k].outcome));
    check(ops[k].t_done - ops[k].t_accept <= longint'(timeout + TRACKER_DEPTH + 17), $sformatf(
          "lost_outbound_bound: read %0d answered ErrResp %0d cycles after acceptance", k,
          ops[k].t_done - ops[k].t_accept));
  end
  lost_counts_check("lost_outbound_timeouts", READS, st0, 12'h0b4, cause0, t_last, 5, 6);
  link.dir[1].check_credits = 1;

  // round trip of a read answered at once
  op = new_op(OP_RS, home_line(1, 'h6480), 0);
  sock[0].cores[0].queue_op(op);
  wait_done(op, 2000, "lost_outbound calibration read");
  wait_sent(0, L_RS, op.line, 10, tag, gen, t_sent);
  round_trip = meet_data_in(1, tag, gen, op.t_accept) - op.t_accept;
  check(round_trip > 0 && round_trip < longint'(timeout) - 40, $sformatf(
        "lost_outbound_scene: calibration read took %0d cycles against a timeout of %0d",
        round_trip, timeout));

  // phase 2: late CompData among the timeouts
  rounds_both = 0;
  foreach (delays[r]) begin
    int n_err;
    int n_late;
    longint t_data_last;
    longint t_end;
    rd(0, 12'h040, st0);
    rd(0, 12'h0b4, cause0);
    rd(0, 12'h098, late0);
    sock[1].home.lat_bridge = 4 + timeout - int'(round_trip) + delays[r];
    lost_reads(tb_line_t'('h6500 + 32 * r), READS, 0, ops);
    lost_reads_done("lost_outbound", ops, 3 * timeout, t_last);
    cycles(300);
    n_err = 0;
    n_late = 0;
    t_data_last = 0;
    foreach (ops[k]) begin
      longint t_data;
      check(ops[k].outcome == OUT_OK || ops[k].outcome == OUT_ERR, $sformatf(
            "lost_outbound_answer: read %0d of line %0h ended with outcome %0d", k, ops[k].line,
            ops[k].outcome));
      if (ops[k].outcome != OUT_ERR) continue;
      n_err++;
      void'(sent_at(0, L_RS, ops[k].line, tag, gen));
      t_data = meet_data_in(1, tag, gen, ops[k].t_accept);
      if (t_data > 0) begin
        n_late++;
        if (t_data > t_data_last) t_data_last = t_data;
      end
    end
    t_end = (t_data_last > t_last) ? t_data_last : t_last;
    while (cycle < t_end + 64) @(negedge clk);
    rd(0, 12'h040, st);
    rd(0, 12'h0b4, timeouts);
    rd(0, 12'h098, lates);
    note($sformatf("lost_outbound: data %0d cycles after the expiry bound: %0d ErrResp, %0d late CompData, OVERFLOW rose by %0d, timeout counter by %0d, late-response counter by %0d",
                   delays[r], n_err, n_late, st[31:16] - st0[31:16], timeouts - cause0,
                   lates - late0));
    if (n_err > 0 && n_late > 0) rounds_both++;
    check(st[5:0] == 6'd32, $sformatf("lost_outbound_log_count: COUNT reads %0d, expected 32",
                                      st[5:0]));
    check(int'(st[31:16]) - int'(st0[31:16]) == n_err + n_late, $sformatf(
          "lost_outbound_late_overflow: OVERFLOW rose by %0d for %0d timeouts and %0d late responses with the log full",
          int'(st[31:16]) - int'(st0[31:16]), n_err, n_late));
    check(int'(timeouts - cause0) <= n_err && int'(lates - late0) <= n_late, $sformatf(
          "lost_outbound_late_cause_count: the timeout counter rose by %0d for %0d timeouts and the late-response counter by %0d for %0d late responses",
          timeouts - cause0, n_err, lates - late0, n_late));
    cycles(1000);
    rd(0, 12'h040, st_later);
    rd(0, 12'h0b4, timeouts_later);
    rd(0, 12'h098, lates_later);
    check(st_later[31:16] == st[31:16] && timeouts_later == timeouts && lates_later == lates,
          $sformatf(
          "lost_outbound_late_settled: OVERFLOW %0d, timeout counter %0d and late-response counter %0d 1,000 cycles later, %0d, %0d and %0d before",
          st_later[31:16], timeouts_later, lates_later, st[31:16], timeouts, lates));
  end
  sock[1].home.lat_bridge = 4;
  check(rounds_both > 0, "lost_outbound_scene: no round had both timeouts and late CompData");
  final_checks();
endtask

task automatic run_lost_test(output bit found);
  found = 1;
  case (test_name)
    "lost_rx_flood": test_lost_rx_flood();
    "lost_outbound_flood": test_lost_outbound_flood();
    default: found = 0;
  endcase
endtask
