// records of one bridge by cause, in the form the fault matcher prints
function automatic void print_cause_counts(int s);
  int n[17];
  for (int c = 0; c <= 16; c++) n[c] = 0;
  foreach (log_recs[s][i])
    if (log_recs[s][i].cause >= 0 && log_recs[s][i].cause <= 16) n[log_recs[s][i].cause]++;
  $display("bridge %0d error records:", s);
  for (int c = 1; c <= 16; c++)
    if (n[c] > 0) $display("  records of cause %0d with no injected fault: %0d", c, n[c]);
endfunction

// first link message of one opcode and line from socket src, 0 when none
function automatic longint sent_at(int src, bit [4:0] op, tb_line_t line, output bit [7:0] tag,
                                   output bit [2:0] gen);
  tag = 0;
  gen = 0;
  foreach (link.dir[src].sent_log[k]) begin
    tb_msg m = link.dir[src].sent_log[k].msg;
    if (!m.is_dat && m.op == op && (line == '0 || m.addr == line)) begin
      tag = m.tag;
      gen = m.gen;
      return link.dir[src].sent_log[k].t;
    end
  end
  return 0;
endfunction

task automatic wait_sent(int src, bit [4:0] op, tb_line_t line, int n, output bit [7:0] tag,
                         output bit [2:0] gen, output longint t);
  longint t0 = cycle;
  t = 0;
  while (t == 0 && cycle - t0 < n) begin
    @(negedge clk);
    t = sent_at(src, op, line, tag, gen);
  end
endtask

// link down until both drains end quiesced, then up again
task automatic bounce_link(string what);
  bit ok;
  link.force_down = 1;
  wait_idle_bounded(30000, what);
  for (int s = 0; s < 2; s++)
    poll_reg(s, 12'h020, 32'h6, 32'h4, 20000, $sformatf("%s: drain ends quiesced", what), ok);
  link.force_down = 0;
  enable_link(0);
  enable_link(1);
  wait_link(100);
endtask

// lines of one home taken E and written by one socket
task automatic take_dirty(int s, int home, tb_line_t base, int n, ref tb_line_t lines[$]);
  lines.delete();
  for (int i = 0; i < n; i++) begin
    tb_line_t line = home_line(home, base + tb_line_t'(i));
    sock[s].cores[i % 2].queue_op(new_op(OP_RU, line, 0));
    sock[s].cores[i % 2].queue_op(new_op(OP_STORE, line, 64'(cycle) + 64'(i)));
    lines.push_back(line);
  end
  wait_idle_bounded(10000, "dirty lines taken");
endtask

task automatic wait_room(int d, int t, int n, string what);
  longint t0 = cycle;
  while (link.dir[d].credit_room(t) != 0 && cycle - t0 < n) @(negedge clk);
  check(link.dir[d].credit_room(t) == 0, $sformatf("%s: bridge %0d still holds %0d %s credits",
                                                   what, d, link.dir[d].credit_room(t),
                                                   type_name(t)));
endtask

// bridge 1's messages wait in the link, so its SNP, RSP and DAT counters run down to zero
// once the REQ class has used up the shared credits
task automatic test_credit_zero();
  tb_line_t held_by_0[$];
  tb_line_t held_by_1[$];
  int hold;
  bit [31:0] v;
  bit err;
  wait_link(200);
  start_cover();
  for (int i = 0; i < 12; i++) begin
    tb_line_t a = home_line(1, 'hc00 + tb_line_t'(i));
    tb_line_t b = home_line(0, 'hc00 + tb_line_t'(i));
    sock[0].cores[i % 2].queue_op(new_op(OP_RU, a, 0));
    sock[1].cores[i % 2].queue_op(new_op(OP_RS, b, 0));
    held_by_0.push_back(a);
    held_by_1.push_back(b);
  end
  wait_idle_bounded(5000, "setup reads");

  hold = 5000;
  for (int k = 0; k < 4; k++) link.dir[1].hold_until[k] = now + longint'(hold);

  // requests of socket 1 take the REQ floor and the shared part
  for (int i = 0; i < 116; i++)
    sock[1].cores[i % 2].queue_op(new_op(OP_RS, home_line(0, 'hd000 + tb_line_t'(i)), 0));
  wait_room(1, T_SHARED, 2000, "shared");
  wait_room(1, T_REQ, 2000, "request floor");

  // data for reads of socket 0 fills the far data pool
  for (int i = 0; i < 140; i++)
    sock[0].cores[i % 2].queue_op(new_op(OP_RS, home_line(1, 'he000 + tb_line_t'(i)), 0));
  wait_room(1, T_DAT, 3000, "data pool");

  // snoops of socket 1's home and snoop answers of socket 1's caches, after the data because
  // data never passes a response queued before it
  foreach (held_by_0[i]) sock[1].cores[i % 2].queue_op(new_op(OP_RU, held_by_0[i], 0));
  foreach (held_by_1[i]) sock[0].cores[i % 2].queue_op(new_op(OP_RU, held_by_1[i], 0));
  wait_room(1, T_SNP, 2000, "snoop floor");
  wait_room(1, T_RSP, 2000, "response floor");
  $display("credit_zero: bridge 1 holds REQ %0d, SNP %0d, RSP %0d, SHARED %0d, DAT %0d at cycle %0d",
           link.dir[1].credit_room(T_REQ), link.dir[1].credit_room(T_SNP),
           link.dir[1].credit_room(T_RSP), link.dir[1].credit_room(T_SHARED),
           link.dir[1].credit_room(T_DAT), cycle);

  wait_idle_bounded(40000, "traffic after the hold");
  drain_log(0);
  drain_log(1);
  check(log_recs[0].size() == 0 && log_recs[1].size() == 0, $sformatf(
        "records after the hold: s0 %0d, s1 %0d", log_recs[0].size(), log_recs[1].size()));
  cov.print();
  final_checks();
endtask

// the far socket sends past its credits into a pool held full by quiesce
task automatic test_pool_overrun();
  tb_op flood[$];
  int injected;
  int matched;
  wait_link(200);
  wr(0, 12'h000, 32'h3);
  for (int i = 0; i < 160; i++) begin
    tb_op op = new_op(OP_RS, home_line(0, 'hb000 + tb_line_t'(i)), 0);
    sock[1].cores[i % 2].queue_op(op);
    flood.push_back(op);
  end
  wait_room(1, T_SHARED, 3000, "flood");
  wait_room(1, T_REQ, 3000, "flood");
  cycles(100);

  // one request on the REQ floor and one on the shared part, neither with a credit
  link.dir[1].inject_overrun(L_RS, 8'd3, 3'd5, home_line(0, 'hbf00), 0);
  link.dir[1].inject_overrun(L_RU, 8'd4, 3'd6, home_line(0, 'hbf01), 1);
  cycles(200);
  wr(0, 12'h000, 32'h1);
  wait_idle_bounded(20000, "flood after quiesce");
  foreach (flood[k])
    check(flood[k].done && flood[k].outcome == OUT_OK, $sformatf(
          "flood request %0d outcome %0d", k, flood[k].outcome));
  drain_log(0);
  drain_log(1);
  matched = match_faults(injected, 1);
  check(injected == 2 && matched == 2, $sformatf("%0d of %0d overruns logged", matched, injected));
  final_checks();
endtask

// reads to a silent far home time out on the same entries until one has no generation left
task automatic test_gen_exhausted();
  bit [7:0] stale[int];
  int exhausted[$];
  int timeout;
  int rounds;
  int width;
  bit down;
  bit ok;
  tb_op after;
  timeout = timeout_cycles();
  width = 8;
  wait_link(200);
  link.dir[0].log_en = 1;
  link.dir[0].drop_n[0] = 1000000;
  link.dir[0].check_credits = 0;
  down = 0;
  for (rounds = 0; rounds < 200 && !down && exhausted.size() == 0; rounds++) begin
    tb_op ops[$];
    link.dir[0].sent_log.delete();
    for (int i = 0; i < width; i++) begin
      tb_op op = new_op(OP_RS, home_line(1, 'h10000 + tb_line_t'(rounds * width + i)), 0);
      sock[0].cores[i % 2].queue_op(op);
      ops.push_back(op);
    end
    // watch link enable every cycle, because software sets it again after the drain
    for (int n = 0; n < 3 * timeout; n++) begin
      bit all_done = 1;
      foreach (ops[k]) if (!ops[k].done) all_done = 0;
      if (!link_en[0]) down = 1;
      if (all_done) break;
      @(negedge clk);
    end
    foreach (ops[k]) begin
      check(ops[k].done, "read to the silent home not answered");
      ops[k].expect_err = 1;
    end
    // only an expiry after the request left marks its generation stale
    foreach (ops[k]) begin
      bit [7:0] tag;
      bit [2:0] gen;
      if (sent_at(0, L_RS, ops[k].line, tag, gen) == 0) continue;
      if (!stale.exists(int'(tag))) stale[int'(tag)] = 0;
      stale[int'(tag)][gen] = 1'b1;
      if (stale[int'(tag)] == 8'hff) exhausted.push_back(int'(tag));
    end
    drain_log(0);
  end
  for (int n = 0; n < 200; n++) begin
    if (!link_en[0]) down = 1;
    @(negedge clk);
  end
  $display("gen_exhausted: %0d rounds of %0d reads, %0d entries without a generation", rounds,
           width, exhausted.size());
  check(exhausted.size() > 0, "no entry ran out of generations");
  check(down, "the link stayed up after an entry ran out of generations");
  drain_log(0);
  drain_log(1);
  check(count_recs(0, C_GEN_EXHAUSTED) >= 1, $sformatf(
        "%0d generations-exhausted records", count_recs(0, C_GEN_EXHAUSTED)));
  foreach (log_recs[0][i])
    if (log_recs[0][i].cause == C_GEN_EXHAUSTED) begin
      bit known = 0;
      foreach (exhausted[k]) if (exhausted[k] == log_recs[0][i].tag) known = 1;
      check(known, $sformatf("generations exhausted logged for entry %0d, which had a generation left",
                             log_recs[0][i].tag));
    end
  print_cause_counts(0);

  // the home answers again once the drain has cleared the stale marks
  link.dir[0].drop_n[0] = 0;
  link.force_down = 1;
  for (int s = 0; s < 2; s++)
    poll_reg(s, 12'h020, 32'h6, 32'h4, 20000, "drain ends quiesced", ok);
  link.force_down = 0;
  enable_link(0);
  enable_link(1);
  wait_link(200);
  link.dir[0].check_credits = 1;
  after = new_op(OP_RS, home_line(1, 'h1f000), 0);
  sock[0].cores[0].queue_op(after);
  wait_done(after, 3 * timeout, "read after the link came back");
  check(after.outcome == OUT_OK, $sformatf("read after the link came back ended with outcome %0d",
                                           after.outcome));
  final_checks();
endtask

// the far socket keeps its credit returns, so bridge 0's data queue waits past the timeout
task automatic test_credit_timeout();
  tb_op reads[$];
  bit [7:0] tags[$];
  bit [2:0] gens[$];
  longint t0;
  bit ok;
  int n16;
  wait_link(200);
  link.dir[0].log_en = 1;
  link.dir[1].log_en = 1;
  link.dir[1].crd_hold_until = 64'h7fff_ffff_ffff_ffff;
  for (int i = 0; i < 150; i++) begin
    tb_op op = new_op(OP_RS, home_line(0, 'h6000 + tb_line_t'(i)), 0);
    sock[1].cores[i % 2].queue_op(op);
    reads.push_back(op);
  end
  t0 = cycle;
  while (link_en[0] && cycle - t0 < 8000) @(negedge clk);
  $display("credit_timeout: bridge 0 holds %0d DAT credits, sent %0d data flits, link enable %0d at cycle %0d",
           link.dir[0].credit_room(T_DAT), link.dir[0].n_data, link_en[0], cycle);
  check(!link_en[0], "bridge 0 kept the link up with its data queue out of credits");
  if (link_en[0]) begin
    report_state();
    finish_test();
  end
  // Hold the link down until both drains are seen quiesced, because software enables
  // it again as soon as a drain ends and quiesced then falls.
  link.force_down = 1;
  link.dir[1].crd_hold_until = 0;

  // reads whose data never left bridge 0, by far tag and generation
  foreach (link.dir[1].sent_log[k]) begin
    tb_msg m = link.dir[1].sent_log[k].msg;
    bit answered = 0;
    if (m.is_dat || m.op != L_RS) continue;
    foreach (link.dir[0].sent_log[j]) begin
      tb_msg d = link.dir[0].sent_log[j].msg;
      if (d.is_dat && d.tag == m.tag && d.gen == m.gen &&
          link.dir[0].sent_log[j].t > link.dir[1].sent_log[k].t)
        answered = 1;
    end
    if (!answered) begin
      tags.push_back(m.tag);
      gens.push_back(m.gen);
    end
  end
  wait_idle_bounded(30000, "reads at the credit timeout");
  foreach (reads[k]) if (reads[k].outcome == OUT_ERR) reads[k].expect_err = 1;
  for (int s = 0; s < 2; s++)
    poll_reg(s, 12'h020, 32'h6, 32'h4, 20000, "drain ends quiesced", ok);
  link.force_down = 0;
  drain_log(0);
  drain_log(1);
  n16 = count_recs(0, C_CREDIT_TIMEOUT);
  check(n16 == 1, $sformatf("%0d credit-timeout records, expected 1", n16));
  foreach (log_recs[0][i])
    if (log_recs[0][i].cause == C_CREDIT_TIMEOUT) begin
      tb_logrec r = log_recs[0][i];
      bit known = 0;
      foreach (tags[k]) if (int'(tags[k]) == r.tag && int'(gens[k]) == r.gen) known = 1;
      check(r.cls == 3 && r.op == int'(D_COMPDATA_S) && known, $sformatf(
            "credit-timeout record %s, expected CompData_S of one of %0d unanswered reads", r.str(),
            tags.size()));
    end
  check(count_recs(1, C_LINK_DOWN) == 1, $sformatf("bridge 1 logged link down %0d times",
                                                   count_recs(1, C_LINK_DOWN)));
  print_cause_counts(0);
  enable_link(0);
  wait_link(200);
  begin
    tb_op after = new_op(OP_RS, home_line(0, 'h6f00), 0);
    sock[1].cores[0].queue_op(after);
    wait_done(after, 5000, "read after the link came back");
    check(after.outcome == OUT_OK, $sformatf("read after the link came back ended with outcome %0d",
                                             after.outcome));
  end
  final_checks();
endtask

// link down while the fabric holds an ErrResp owed after a timeout
task automatic test_linkdown_answer();
  bit [7:0] tag;
  bit [2:0] gen;
  longint t;
  int timeout;
  tb_op op;
  timeout = timeout_cycles();
  wait_link(200);
  link.dir[0].log_en = 1;
  link.dir[0].drop_n[0] = 1000000;
  link.dir[0].check_credits = 0;
  op = new_op(OP_RS, home_line(1, 'h7100), 0);
  sock[0].cores[0].queue_op(op);
  wait_sent(0, L_RS, op.line, 500, tag, gen, t);
  check(t != 0, "read never left on the link");
  sock[0].bp_out = 100;
  cycles(timeout + 100);
  check(!op.done, "read answered while the fabric held the response output");
  note("link down with an ErrResp owed");
  link.force_down = 1;
  cycles(30);
  sock[0].bp_out = 0;
  link.dir[0].drop_n[0] = 0;
  wait_done(op, 2000, "read held at the response output");
  op.expect_err = 1;
  check(op.outcome == OUT_ERR, $sformatf("held read ended with outcome %0d", op.outcome));
  link.force_down = 0;
  bounce_link("answer");
  link.dir[0].check_credits = 1;
  final_checks();
endtask

// far WriteData lost on the link, so the home-side entry writes poison while the fabric holds it
task automatic test_linkdown_poison();
  tb_line_t lines[$];
  bit [7:0] tag;
  bit [2:0] gen;
  longint t;
  int timeout;
  int n;
  tb_op wb;
  timeout = timeout_cycles();
  wait_link(200);
  take_dirty(0, 1, 'h7200, 1, lines);
  link.dir[1].log_en = 1;
  link.dir[0].drop_n[3] = 1;
  link.dir[0].check_credits = 0;
  wb = new_op(OP_WB, lines[0], 0);
  sock[0].cores[0].queue_op(wb);
  wait_sent(1, L_COMPDBID, '0, 1000, tag, gen, t);
  check(t != 0, "CompDBID never left the home bridge");

  // hold the home's fabric only from just before the earliest expiry, because cycles in
  // which the fabric holds an output are not counted
  while (cycle < t + longint'(timeout - int'(cfg_timeout[15:0])) - 8) @(negedge clk);
  sock[1].bp_out = 100;
  t = cycle;
  n = 0;
  while (n == 0 && cycle - t < longint'(2 * timeout)) begin
    bit [31:0] v;
    bit err;
    apb_read(1, 12'h0b4, v, err);
    n = int'(v[15:0]);
  end
  check(n == 1, $sformatf("home bridge counted %0d timeouts of far WriteData, expected 1", n));
  if (n == 0) begin
    sock[1].bp_out = 0;
    t = cycle;
    while (n == 0 && cycle - t < longint'(3 * timeout)) begin
      bit [31:0] v;
      bit err;
      apb_read(1, 12'h0b4, v, err);
      n = int'(v[15:0]);
    end
    note($sformatf("with the fabric free again, %0d timeouts after %0d more cycles", n, cycle - t));
    sock[1].bp_out = 100;
  end
  cycles(20);
  note("link down with poison owed to the home");
  link.force_down = 1;
  cycles(30);
  sock[1].bp_out = 0;
  wait_done(wb, 3000, "WriteBack whose data was lost");
  link.force_down = 0;
  bounce_link("poison");
  link.dir[0].check_credits = 1;
  drain_log(1);
  check(count_recs(1, C_TIMEOUT) == 1, $sformatf("home bridge logged %0d timeouts, expected 1",
                                                 count_recs(1, C_TIMEOUT)));
  final_checks();
endtask

// The WriteData of one far WriteBack is lost on the link while the home holds back every data
// output and the WriteData of five more fills the write path to it. The entry's timer expires
// into a poisoned write that finds the write buffer full, and the link goes down before the
// line is written. The five go out while the first WriteBack is still live in bridge 0, so no
// tag of theirs is live in the home bridge under another generation.
task automatic test_linkdown_poison_full();
  tb_line_t lines[$];
  bit [7:0] tag;
  bit [2:0] gen;
  longint t;
  int timeout;
  tb_op wb;
  tb_op fill[$];
  int n;
  timeout = timeout_cycles();
  wait_link(200);
  take_dirty(0, 1, 'h7400, 6, lines);
  link.dir[1].log_en = 1;
  link.dir[0].check_credits = 0;

  // WriteData of the first line lost on the link
  link.dir[0].drop_n[3] = 1;
  wb = new_op(OP_WB, lines[0], 0);
  sock[0].cores[0].queue_op(wb);
  wait_sent(1, L_COMPDBID, '0, 1000, tag, gen, t);
  check(t != 0, "CompDBID never left the home bridge");

  // far WriteData of the other lines fills the write path to the held home
  sock[1].hold_dat_out = 1;
  for (int i = 1; i < lines.size(); i++) begin
    tb_op op = new_op(OP_WB, lines[i], 0);
    sock[0].cores[i % 2].queue_op(op);
    fill.push_back(op);
  end
  wait_done(wb, 2000, "WriteBack whose data is lost");
  foreach (fill[k]) wait_done(fill[k], 2000, "WriteBack into the held write path");

  t = cycle;
  n = 0;
  while (n == 0 && cycle - t < longint'(2 * timeout)) begin
    bit [31:0] v;
    bit err;
    apb_read(1, 12'h0b4, v, err);
    n = int'(v[15:0]);
  end
  check(n == 1, $sformatf("home bridge counted %0d timeouts of far WriteData, expected 1", n));
  cycles(20);
  note("link down with a poisoned line owed to a full write buffer");
  link.force_down = 1;
  cycles(50);
  sock[1].hold_dat_out = 0;
  bounce_link("poison behind a full write buffer");
  link.dir[0].check_credits = 1;

  // the lost line reads back poisoned from its home
  wb = new_op(OP_RS, lines[0], 0);
  wb.expect_err = 1;
  sock[1].cores[0].queue_op(wb);
  wait_done(wb, 3000, "read of the lost line");
  check(wb.outcome == OUT_POISON, $sformatf("lost line read back with outcome %0d, not poison",
                                            wb.outcome));
  drain_log(1);
  n = count_recs(1, C_TIMEOUT);
  check(n == 1, $sformatf("home bridge logged %0d timeouts, expected 1", n));
  n = count_recs(1, C_LINK_DOWN);
  check(n == 1, $sformatf("home bridge logged %0d link-down records, expected 1", n));
  final_checks();
endtask

// The WriteData of four far WriteBacks is lost on the link while bridge 1 holds its data output
// to the home, and the WriteData of sixteen later WriteBacks fills the write path behind them
// and waits in the receive pool. Socket 0 holds its CompDBIDs until all twenty have them, so
// the lost WriteBacks keep their entries in bridge 0 and no later one reuses their tags. The
// later ones get their CompDBIDs at least 300 cycles after them, so only the lost ones expire
// before the link goes down. Their entries then owe poisoned writes, and at most one of them
// finds room in the held path, whatever the spacing of the data that filled it. The link goes
// down 20 cycles after the four timeouts are counted, while the path is still held.
task automatic test_linkdown_poison_held();
  localparam int LOST = 4;
  localparam int FILL = 16;
  tb_line_t lines[$];
  bit [10:0] lost_ids[$];
  bit [10:0] fill_ids[$];
  longint t_lost;
  longint t_lost_last;
  longint t0;
  longint t_first_fill;
  int timeout;
  int n;
  int n_other;
  int n_held;
  tb_op wbs[$];
  tb_op reads[$];
  timeout = timeout_cycles();
  wait_link(200);
  take_dirty(0, 1, 'h7c00, LOST + FILL, lines);
  link.dir[0].log_en = 1;
  link.dir[1].log_en = 1;
  link.dir[0].check_credits = 0;

  // the first WriteBacks get their CompDBIDs, which socket 0 does not take yet
  sock[0].bp_out = 100;
  for (int i = 0; i < LOST; i++) begin
    tb_op op = new_op(OP_WB, lines[i], 0);
    sock[0].cores[i % 2].queue_op(op);
    wbs.push_back(op);
  end
  t0 = cycle;
  lost_ids.delete();
  while (lost_ids.size() < LOST && cycle - t0 < 1000) begin
    @(negedge clk);
    lost_ids.delete();
    foreach (link.dir[1].sent_log[k]) begin
      tb_msg m = link.dir[1].sent_log[k].msg;
      if (m.is_dat || m.op != L_COMPDBID) continue;
      if (lost_ids.size() == 0) t_lost = link.dir[1].sent_log[k].t;
      t_lost_last = link.dir[1].sent_log[k].t;
      lost_ids.push_back({m.gen, m.tag});
    end
  end
  check(lost_ids.size() == LOST, $sformatf(
        "poison_held_scene: %0d of the first %0d CompDBIDs left bridge 1", lost_ids.size(), LOST));

  // the others, with bridge 1's data output to its home held
  cycles(300);
  sock[1].hold_dat_out = 1;
  for (int i = LOST; i < LOST + FILL; i++) begin
    tb_op op = new_op(OP_WB, lines[i], 0);
    sock[0].cores[i % 2].queue_op(op);
    wbs.push_back(op);
  end
  t0 = cycle;
  fill_ids.delete();
  t_first_fill = 0;
  while (fill_ids.size() < FILL && cycle - t0 < 2000) begin
    @(negedge clk);
    fill_ids.delete();
    foreach (link.dir[1].sent_log[k]) begin
      tb_msg m = link.dir[1].sent_log[k].msg;
      if (link.dir[1].sent_log[k].t <= t_lost_last || m.is_dat || m.op != L_COMPDBID) continue;
      if (fill_ids.size() == 0) t_first_fill = link.dir[1].sent_log[k].t;
      fill_ids.push_back({m.gen, m.tag});
    end
  end
  check(fill_ids.size() == FILL && t_first_fill - t_lost_last >= 300, $sformatf(
        "poison_held_scene: %0d of %0d later CompDBIDs left bridge 1, the first %0d cycles after the last lost one's",
        fill_ids.size(), FILL, t_first_fill - t_lost_last));

  // socket 0 takes its CompDBIDs, and the first WriteData are lost
  link.dir[0].drop_n[3] = LOST;
  sock[0].bp_out = 0;
  foreach (wbs[k]) wait_done(wbs[k], 2000, "WriteBack of the scene");
  cycles(100);
  foreach (lost_ids[k])
    check(meet_data_in(0, lost_ids[k][7:0], lost_ids[k][10:8], t_lost - 1) < 0, $sformatf(
          "poison_held_scene: the WriteData of tag %0d gen %0d reached bridge 1, another one was lost",
          lost_ids[k][7:0], lost_ids[k][10:8]));

  // link down once every lost WriteData has timed out
  t0 = cycle;
  n = 0;
  while (n < LOST && cycle - t0 < longint'(2 * timeout)) begin
    bit [31:0] v;
    rd(1, 12'h0b4, v);
    n = int'(v[15:0]);
  end
  check(n == LOST, $sformatf("poison_held_timeout: bridge 1 counted %0d timeouts, expected %0d", n,
                             LOST));
  cycles(20);
  note("link down with poisoned writes held behind the write path");
  link.force_down = 1;
  cycles(50);
  sock[1].hold_dat_out = 0;
  bounce_link("poison held behind the write path");
  link.dir[0].check_credits = 1;

  // the lost lines are poisoned at their home, and every other line has its data or poison
  for (int k = 0; k < LOST; k++)
    check(sock[1].home.mem_poison.exists(lines[k]) && sock[1].home.mem_poison[lines[k]] == 2'b11,
          $sformatf("poison_held_home: line %0h whose WriteData was lost is not poisoned at its home",
                    lines[k]));
  foreach (lines[k]) begin
    tb_op op = new_op(OP_RS, lines[k], 0);
    op.expect_err = (k < LOST);
    sock[1].cores[k % 2].queue_op(op);
    reads.push_back(op);
  end
  wait_idle_bounded(5000, "reads of the written lines");
  foreach (reads[k])
    if (k < LOST)
      check(reads[k].outcome == OUT_POISON, $sformatf(
            "poison_held_read: line %0h whose WriteData was lost read back with outcome %0d",
            lines[k], reads[k].outcome));
    else
      check(reads[k].outcome == OUT_OK || reads[k].outcome == OUT_POISON, $sformatf(
            "poison_held_fill: line %0h read back with outcome %0d", lines[k], reads[k].outcome));

  // A timeout of each lost WriteData's entry and one link down. WriteData that its consumer held
  // when the drain started is judged after the drain, and can be logged against its own entry.
  drain_log(1);
  n_other = 0;
  n_held = 0;
  foreach (log_recs[1][i]) begin
    tb_logrec r = log_recs[1][i];
    bit [10:0] id = 11'({r.gen[2:0], r.tag[7:0]});
    if (r.cause == C_TIMEOUT)
      check(r.cls == 2 && r.op == int'(L_COMPDBID) && id inside {lost_ids}, $sformatf(
            "poison_held_record: timeout record %s, expected RSP CompDBID of a lost WriteData",
            r.str()));
    else if ((r.cause == C_ORPHAN || r.cause == C_DUPLICATE || r.cause == C_LATE) && r.cls == 3 &&
             r.op == int'(D_WRITEDATA) && id inside {fill_ids})
      n_held++;
    else if (r.cause != C_LINK_DOWN) n_other++;
  end
  note($sformatf("linkdown_poison_held: %0d records of WriteData judged after the drain", n_held));
  check(count_recs(1, C_TIMEOUT) == LOST && count_recs(1, C_LINK_DOWN) == 1 && n_other == 0,
        $sformatf("poison_held_record: bridge 1 logged %0d timeouts, %0d link downs and %0d others:%s",
                  count_recs(1, C_TIMEOUT), count_recs(1, C_LINK_DOWN), n_other,
                  meet_rec_list(1, 0)));
  final_checks();
endtask

// A local read waits on the CompAck-table entry of another read of its line and times out
// there, so it is answered without being sent. Its lookup proceeds when the CompAck arrives,
// and the link goes down at offsets swept around that CompAck.
task automatic test_linkdown_sweep_drop();
  int timeout;
  int lo;
  int hi;
  int delay;
  timeout = timeout_cycles();
  if (!$value$plusargs("sweep_lo=%d", lo)) lo = -4;
  if (!$value$plusargs("sweep_hi=%d", hi)) hi = 24;
  delay = 2 * timeout;
  wait_link(200);
  sock[0].compack_delay = delay;
  for (int offset = lo; offset <= hi; offset++) begin
    tb_line_t line = home_line(1, 'h7600 + tb_line_t'(offset - lo));
    tb_op first;
    tb_op second;
    longint t_ack;
    first = new_op(OP_RU, line, 0);
    sock[0].cores[0].queue_op(first);
    wait_done(first, 2000, "ReadUnique ahead of the waiting read");
    t_ack = first.t_data + longint'(delay);
    second = new_op(OP_RS, line, 0);
    second.expect_err = 1;
    sock[0].cores[1].queue_op(second);
    wait_done(second, 2 * timeout, "read waiting on the CompAck-table entry");
    check(second.outcome == OUT_ERR, $sformatf("waiting read ended with outcome %0d, not an error",
                                               second.outcome));
    check(cycle < t_ack, "waiting read answered after the CompAck it waited for");
    while (cycle < t_ack + longint'(offset)) @(negedge clk);
    bounce_link($sformatf("drop sweep at offset %0d", offset));
  end
  sock[0].compack_delay = 0;
  final_checks();
endtask

// write traffic both ways under backpressure, link down swept across it
task automatic test_linkdown_sweep_write();
  int step;
  int span;
  if (!$value$plusargs("sweep_step=%d", step)) step = 2;
  if (!$value$plusargs("sweep_span=%d", span)) span = 150;
  wait_link(200);
  for (int offset = 0; offset <= span; offset += step) begin
    tb_line_t l0[$];
    tb_line_t l1[$];
    tb_line_t base = tb_line_t'('h20000 + offset * 64);
    take_dirty(0, 1, base, 8, l0);
    take_dirty(1, 0, base, 8, l1);
    for (int s = 0; s < 2; s++) begin
      sock[s].bp_in = 60;
      sock[s].bp_out = 60;
    end
    for (int i = 0; i < 8; i++) begin
      sock[0].cores[i % 2].queue_op(new_op(OP_WB, l0[i], 0));
      sock[1].cores[i % 2].queue_op(new_op(OP_WB, l1[i], 0));
    end
    for (int i = 0; i < 4; i++) begin
      sock[0].cores[i % 2].queue_op(new_op(OP_RS, home_line(1, base + 'h20 + tb_line_t'(i)), 0));
      sock[1].cores[i % 2].queue_op(new_op(OP_RU, home_line(0, base + 'h20 + tb_line_t'(i)), 0));
    end
    cycles(offset);
    bounce_link($sformatf("write sweep at offset %0d", offset));
    for (int s = 0; s < 2; s++) begin
      sock[s].bp_in = 0;
      sock[s].bp_out = 0;
    end
  end
  final_checks();
endtask

// a Cancel meets a live far read at a slow home, link down swept around its CancelAck
task automatic test_linkdown_sweep_cancel();
  int timeout;
  longint t_cancel;
  longint t_ack;
  longint t_issue;
  int lo;
  int hi;
  bit [7:0] tag;
  bit [2:0] gen;
  tb_op op;
  timeout = timeout_cycles();
  wait_link(200);
  link.dir[0].log_en = 1;
  link.dir[1].log_en = 1;
  sock[1].home.lat_bridge = 2 * timeout;

  // one undisturbed run gives the times of the Cancel and its CancelAck
  op = new_op(OP_RS, home_line(1, 'h7400), 0);
  t_issue = cycle;
  sock[0].cores[0].queue_op(op);
  wait_sent(1, L_CANCELACK, '0, 6 * timeout, tag, gen, t_ack);
  t_cancel = sent_at(0, L_CANCEL, '0, tag, gen);
  check(t_cancel != 0 && t_ack != 0, "no Cancel and CancelAck on the link");
  wait_idle_bounded(6 * timeout, "calibration read");
  op.expect_err = 1;
  cycles(4 * timeout);
  note($sformatf("Cancel %0d and CancelAck %0d cycles after the read", t_cancel - t_issue,
                 t_ack - t_issue));
  lo = int'(t_ack - t_issue) - 24;
  hi = int'(t_ack - t_issue) + 2;

  for (int offset = lo; offset <= hi; offset++) begin
    link.dir[0].sent_log.delete();
    link.dir[1].sent_log.delete();
    op = new_op(OP_RS, home_line(1, 'h7500 + tb_line_t'(offset - lo)), 0);
    sock[0].cores[0].queue_op(op);
    cycles(offset);
    bounce_link($sformatf("cancel sweep at offset %0d", offset));
    op.expect_err = 1;
  end
  sock[1].home.lat_bridge = 4;
  final_checks();
endtask

// link down while the requester holds back the WriteData of a WriteBack given CompDBID
task automatic test_linkdown_write_data();
  tb_line_t lines[$];
  bit [7:0] tag;
  bit [2:0] gen;
  longint t;
  tb_op wb;
  wait_link(200);
  take_dirty(0, 1, 'h7300, 1, lines);
  link.dir[1].log_en = 1;
  wb = new_op(OP_WB, lines[0], 0);
  sock[0].cores[0].queue_op(wb);
  wait_sent(1, L_COMPDBID, '0, 1000, tag, gen, t);
  check(t != 0, "CompDBID never left the home bridge");
  sock[0].bp_in = 100;
  cycles(100);
  note("link down with WriteData held by the requester");
  link.force_down = 1;
  cycles(30);
  sock[0].bp_in = 0;
  bounce_link("write data");
  final_checks();
endtask

// link down while WriteData waits for a data credit the far socket keeps
task automatic test_linkdown_write_send();
  tb_line_t lines[$];
  longint t0;
  tb_op wb;
  wait_link(200);
  take_dirty(0, 1, 'h7380, 1, lines);
  link.dir[1].crd_hold_until = 64'h7fff_ffff_ffff_ffff;
  for (int i = 0; i < 130; i++)
    sock[1].cores[i % 2].queue_op(new_op(OP_RS, home_line(0, 'h7800 + tb_line_t'(i)), 0));
  // fewer credits than a full compact group is enough to hold the WriteData back
  t0 = cycle;
  while (link.dir[0].credit_room(T_DAT) >= 5 && cycle - t0 < 5000) @(negedge clk);
  cycles(300);
  $display("linkdown_write_send: bridge 0 holds %0d DAT credits, sent %0d data flits",
           link.dir[0].credit_room(T_DAT), link.dir[0].n_data);
  check(link.dir[0].credit_room(T_DAT) < 5, "bridge 0 kept a full group of data credits");
  wb = new_op(OP_WB, lines[0], 0);
  sock[0].cores[0].queue_op(wb);
  wait_done(wb, 2000, "WriteBack given CompDBID");
  cycles(50);
  note("link down with WriteData waiting for a credit");
  link.force_down = 1;
  cycles(10);
  link.dir[1].crd_hold_until = 0;
  bounce_link("write send");
  final_checks();
endtask

// far reads wait on a filter set whose ways are all pinned, then behind a slow back-invalidation
task automatic test_linkdown_set_full();
  int sets;
  int set;
  tb_op ops[$];
  wait_link(200);
  read_filter_sets(1, sets);
  set = 5;
  sock[1].home.lat_bridge = 1500;
  for (int k = 0; k < 20; k++)
    sock[0].cores[k % 2].queue_op(new_op(OP_RS, set_line(1, sets, set, k), 0));
  cycles(400);
  note("link down with far reads waiting on a pinned set");
  bounce_link("pinned set");
  sock[1].home.lat_bridge = 4;

  for (int k = 20; k < 36; k++)
    sock[0].cores[k % 2].queue_op(new_op(OP_RS, set_line(1, sets, set, k), 0));
  wait_idle_bounded(10000, "set filled");
  sock[0].snoop_lat = 600;
  for (int k = 36; k < 40; k++)
    sock[0].cores[k % 2].queue_op(new_op(OP_RS, set_line(1, sets, set, k), 0));
  cycles(250);
  note("link down with far reads waiting behind back-invalidations");
  bounce_link("victim set");
  sock[0].snoop_lat = 2;
  final_checks();
endtask

// a far WriteBack races a local-home snoop of its line, link down swept across the race
task automatic test_linkdown_sweep_stale();
  int span;
  if (!$value$plusargs("sweep_span=%d", span)) span = 90;
  wait_link(200);
  for (int offset = 0; offset <= span; offset++) begin
    tb_line_t lines[$];
    take_dirty(0, 1, tb_line_t'('h30000 + offset * 4), 1, lines);
    sock[0].cores[0].queue_op(new_op(OP_WB, lines[0], 0));
    sock[1].cores[1].queue_op(new_op(OP_RU, lines[0], 0));
    cycles(offset);
    bounce_link($sformatf("stale sweep at offset %0d", offset));
  end
  final_checks();
endtask

// the far socket keeps its credit returns while its home snoops lines socket 0 holds, so the
// snoop responses of bridge 0 wait past the timeout
task automatic test_credit_timeout_rsp();
  tb_line_t lines[$];
  bit [7:0] tags[$];
  bit [2:0] gens[$];
  longint t0;
  bit ok;
  int n16;
  wait_link(200);
  for (int i = 0; i < 120; i++) begin
    tb_line_t line = home_line(1, 'h6800 + tb_line_t'(i));
    sock[0].cores[i % 2].queue_op(new_op(OP_RS, line, 0));
    lines.push_back(line);
  end
  wait_idle_bounded(10000, "shared copies taken");
  link.dir[0].log_en = 1;
  link.dir[1].log_en = 1;
  link.dir[1].crd_hold_until = 64'h7fff_ffff_ffff_ffff;
  foreach (lines[i]) sock[1].cores[i % 2].queue_op(new_op(OP_RU, lines[i], 0));
  t0 = cycle;
  while (link_en[0] && cycle - t0 < 8000) @(negedge clk);
  $display("credit_timeout_rsp: bridge 0 holds %0d RSP and %0d SHARED credits, link enable %0d at cycle %0d",
           link.dir[0].credit_room(T_RSP), link.dir[0].credit_room(T_SHARED), link_en[0], cycle);
  check(!link_en[0], "bridge 0 kept the link up with its response queue out of credits");
  // Hold the link down until both drains are seen quiesced, because software enables
  // it again as soon as a drain ends and quiesced then falls.
  link.force_down = 1;
  link.dir[1].crd_hold_until = 0;

  // snoops that bridge 0 never answered, by snoop-tracker tag and generation
  foreach (link.dir[1].sent_log[k]) begin
    tb_msg m = link.dir[1].sent_log[k].msg;
    bit answered = 0;
    if (m.is_dat || m.op != L_SNPU) continue;
    foreach (link.dir[0].sent_log[j]) begin
      tb_msg d = link.dir[0].sent_log[j].msg;
      if (((!d.is_dat && d.op[4:3] == 2'd2) ||
           (d.is_dat && (d.op[2:0] == D_SNPDATA_I || d.op[2:0] == D_SNPDATA_S))) &&
          d.tag == m.tag && d.gen == m.gen && link.dir[0].sent_log[j].t > link.dir[1].sent_log[k].t)
        answered = 1;
    end
    if (!answered) begin
      tags.push_back(m.tag);
      gens.push_back(m.gen);
    end
  end
  wait_idle_bounded(30000, "snoops at the credit timeout");
  for (int s = 0; s < 2; s++)
    poll_reg(s, 12'h020, 32'h6, 32'h4, 20000, "drain ends quiesced", ok);
  link.force_down = 0;
  drain_log(0);
  drain_log(1);
  n16 = count_recs(0, C_CREDIT_TIMEOUT);
  check(n16 == 1, $sformatf("%0d credit-timeout records, expected 1", n16));
  foreach (log_recs[0][i])
    if (log_recs[0][i].cause == C_CREDIT_TIMEOUT) begin
      tb_logrec r = log_recs[0][i];
      bit known = 0;
      foreach (tags[k]) if (int'(tags[k]) == r.tag && int'(gens[k]) == r.gen) known = 1;
      check(r.cls == 2 && r.op == int'(L_SNPRESP_I) && known, $sformatf(
            "credit-timeout record %s, expected SnpResp_I of one of %0d unanswered snoops",
            r.str(), tags.size()));
    end
  print_cause_counts(0);
  final_checks();
endtask

// The far bridge keeps its link enable low after a drain while this bridge has set its own,
// so local requests wait for a link that does not come up. Each must be answered ErrResp by
// its timer without leaving, so once the link is up no request or Cancel of them is sent and
// no answer to one is logged.
task automatic test_linkdown_far_disabled();
  tb_op ops[$];
  longint t0;
  longint t_up;
  int timeout;
  int bound;
  int n_sent;
  bit ok;
  timeout = timeout_cycles();
  bound = timeout + int'(TRACKER_DEPTH) + 17;
  wait_link(200);
  start_cover();

  // both drains end, and then only bridge 1 asks for the link again
  sw_link_want[0] = 0;
  link.force_down = 1;
  for (int s = 0; s < 2; s++)
    poll_reg(s, 12'h020, 32'h6, 32'h4, 20000, "drain ends quiesced", ok);
  link.force_down = 0;
  enable_link(1);
  cycles(50);
  check(!link.up, "link came up with bridge 0 disabled");

  // a batch, then a read every 4 cycles across the expiries of the batch
  t0 = cycle;
  for (int i = 0; i < 8; i++) begin
    tb_op op = new_op((i % 2 == 0) ? OP_RS : OP_RU, home_line(0, tb_line_t'('h7400 + i)), 0);
    sock[1].cores[i % 2].queue_op(op);
    ops.push_back(op);
  end
  while (cycle < t0 + longint'(timeout) - 100) @(negedge clk);
  for (int i = 0; i < 40; i++) begin
    tb_op op = new_op((i % 2 == 0) ? OP_RS : OP_RU, home_line(0, tb_line_t'('h7500 + i)), 0);
    sock[1].cores[i % 2].queue_op(op);
    ops.push_back(op);
    cycles(4);
  end

  // every read ends in ErrResp within the bound while the link is down
  while (cycle < t0 + longint'(2 * timeout + 400)) @(negedge clk);
  foreach (ops[k]) begin
    ops[k].expect_err = 1;
    check(ops[k].done && ops[k].outcome == OUT_ERR, $sformatf(
          "read %0d of line %0h, accepted at %0d with the link down, ended with outcome %0d (done %0d)",
          k, ops[k].line, ops[k].t_accept, ops[k].outcome, ops[k].done));
    if (ops[k].done)
      check(ops[k].t_done - ops[k].t_accept <= longint'(bound), $sformatf(
            "read %0d of line %0h answered %0d cycles after acceptance (bound %0d)", k,
            ops[k].line, ops[k].t_done - ops[k].t_accept, bound));
  end

  // link up: nothing of the expired reads may follow
  link.dir[1].log_en = 1;
  link.dir[1].sent_log.delete();
  sw_link_want[0] = 1;
  enable_link(0);
  wait_link(0);
  t_up = cycle;
  cycles(timeout + 400);
  n_sent = 0;
  foreach (link.dir[1].sent_log[k]) begin
    tb_msg m = link.dir[1].sent_log[k].msg;
    if (!m.is_dat && (m.op == L_RS || m.op == L_RU || m.op == L_CANCEL)) begin
      if (n_sent < 4)
        note($sformatf("bridge 1 sends %s at %0d, after link up at %0d", m.str(),
                       link.dir[1].sent_log[k].t, t_up));
      n_sent++;
    end
  end
  check(n_sent == 0, $sformatf("bridge 1 sent %0d requests or Cancels of reads answered while the link was down",
                               n_sent));
  drain_log(0);
  drain_log(1);
  check(count_recs(1, C_ORPHAN) == 0 && count_recs(1, C_DUPLICATE) == 0, $sformatf(
        "bridge 1 logged %0d orphan and %0d duplicate responses after link up",
        count_recs(1, C_ORPHAN), count_recs(1, C_DUPLICATE)));
  print_cause_counts(0);
  print_cause_counts(1);
  wait_idle_bounded(3 * timeout, "far disabled");
  final_checks();
endtask

task automatic run_cover_test(output bit found);
  found = 1;
  case (test_name)
    "credit_zero":
    fork
      test_credit_zero();
    join
    "pool_overrun":
    fork
      test_pool_overrun();
    join
    "gen_exhausted":
    fork
      test_gen_exhausted();
    join
    "credit_timeout":
    fork
      test_credit_timeout();
    join
    "credit_timeout_rsp":
    fork
      test_credit_timeout_rsp();
    join
    "linkdown_answer":
    fork
      test_linkdown_answer();
    join
    "linkdown_poison":
    fork
      test_linkdown_poison();
    join
    "linkdown_poison_full":
    fork
      test_linkdown_poison_full();
    join
    "linkdown_poison_held":
    fork
      test_linkdown_poison_held();
    join
    "linkdown_sweep_drop":
    fork
      test_linkdown_sweep_drop();
    join
    "linkdown_sweep_write":
    fork
      test_linkdown_sweep_write();
    join
    "linkdown_sweep_cancel":
    fork
      test_linkdown_sweep_cancel();
    join
    "linkdown_write_data":
    fork
      test_linkdown_write_data();
    join
    "linkdown_write_send":
    fork
      test_linkdown_write_send();
    join
    "linkdown_set_full":
    fork
      test_linkdown_set_full();
    join
    "linkdown_sweep_stale":
    fork
      test_linkdown_sweep_stale();
    join
    "linkdown_far_disabled":
    fork
      test_linkdown_far_disabled();
    join
    default: found = 0;
  endcase
endtask
