// times at which bridge src sent a full-slot message of one opcode, tag and generation
function automatic void copies_of(int src, bit [4:0] op, bit [7:0] tag, bit [2:0] gen,
                                  longint after, ref longint times[$]);
  times.delete();
  foreach (link.dir[src].sent_log[k]) begin
    tb_seen e = link.dir[src].sent_log[k];
    if (e.t > after && !e.msg.is_dat && e.msg.op == op && e.msg.tag == tag && e.msg.gen == gen)
      times.push_back(e.t);
  end
endfunction

function automatic string record_key(int cause, int cls, int op, int tag, int gen);
  return $sformatf("cause %0d class %0d opcode %0h tag %0d gen %0d", cause, cls, op, tag, gen);
endfunction

// records of bridge s from place n0 on must be exactly the expected ones, in order
function automatic void expect_records(int s, int n0, string want[$], string what);
  string got[$];
  for (int i = n0; i < log_recs[s].size(); i++) begin
    tb_logrec r = log_recs[s][i];
    got.push_back(record_key(r.cause, r.cls, r.op, r.tag, r.gen));
  end
  check(got.size() == want.size(), $sformatf("%s: bridge %0d logged %0d records, expected %0d:%s",
                                             what, s, got.size(), want.size(),
                                             meet_rec_list(s, n0)));
  foreach (want[k])
    if (k < got.size())
      check(got[k] == want[k], $sformatf("%s: bridge %0d record %0d is %s, expected %s", what, s,
                                         k, got[k], want[k]));
endfunction

// a stashed CompData leaves now, ahead of anything held, as the link's own message
function automatic void send_stashed(tb_msg m);
  m.seq = 0;
  m.hdr_num = -1;
  m.t_release = now;
  link.dir[1].hold_q.push_front(m);
endfunction

// A read of line expires while the link holds every answer of bridge 1. The link then takes
// its CompData out and lets the CancelAck and everything else through.
task automatic read_past_ack(tb_line_t line, string what, output tb_op op, output bit [7:0] tag,
                             output bit [2:0] gen, output longint t_sent, output longint t_ack,
                             output tb_msg stash);
  int timeout = timeout_cycles();
  int ticks = int'(cfg_timeout[23:16]);
  int period = int'(cfg_timeout[15:0]);
  int i_ack;
  int i_dat;
  longint t0;
  t_ack = 0;
  stash = null;
  op = new_op(OP_RS, line, 0);
  sock[0].cores[0].queue_op(op);
  wait_sent(0, L_RS, line, 500, tag, gen, t_sent);
  check(t_sent != 0, $sformatf("%s: ReadShared of line %0h never left", what, line));
  for (int c = 0; c < 4; c++) link.dir[1].hold_until[c] = now + 100000;
  wait_done(op, 2 * timeout, $sformatf("%s: read with its answers held", what));
  op.expect_err = 1;
  check(op.outcome == OUT_ERR, $sformatf("%s: read ended with outcome %0d, not ErrResp", what,
                                         op.outcome));
  check(op.t_done - op.t_accept > longint'((ticks - 1) * period) &&
        op.t_done - op.t_accept <= longint'(timeout + TRACKER_DEPTH + 17), $sformatf(
        "%s: ErrResp %0d cycles after acceptance, expected above %0d and at most %0d", what,
        op.t_done - op.t_accept, (ticks - 1) * period, timeout + TRACKER_DEPTH + 17));

  // the far bridge answers the Cancel behind the CompData it had sent
  t0 = cycle;
  i_ack = -1;
  while (i_ack < 0 && cycle - t0 < 2 * timeout) begin
    @(negedge clk);
    i_ack = meet_held(1, 0, L_CANCELACK, tag, gen, line);
  end
  i_dat = meet_held(1, 1, 0, tag, gen, line);
  check(i_dat >= 0 && i_ack > i_dat, $sformatf(
        "%s: held CompData at place %0d and CancelAck at place %0d", what, i_dat, i_ack));
  if (i_ack < 0 || i_dat < 0) return;
  stash = link.dir[1].hold_q[i_dat];
  link.dir[1].hold_q.delete(i_dat);
  meet_release(1, 0, now, now);
  t0 = cycle;
  while (t_ack <= 0 && cycle - t0 < 500) begin
    @(negedge clk);
    t_ack = meet_full_in(1, L_CANCELACK, tag, gen, t_sent);
  end
  check(t_ack > 0, $sformatf("%s: CancelAck never reached bridge 0", what));
endtask

// A far bridge sends the CompData of a timed-out read after its CancelAck. The late CompData
// is judged after the mark has cleared: a duplicate response while the entry is free, and an
// orphan response once the entry is live under the next generation. Neither reaches a
// requester, and the read that reuses the entry gets its own line.
task automatic test_late_after_cancelack();
  int timeout = timeout_cycles();
  tb_op op;
  tb_op reuse;
  tb_op reads[$];
  bit [7:0] tag;
  bit [2:0] gen;
  bit [2:0] new_gen;
  longint t_sent;
  longint t_ack;
  longint t_data;
  longint times[$];
  string want[$];
  tb_msg stash;
  int n0;
  bit found;
  wait_link(200);
  link.dir[0].log_en = 1;
  link.dir[1].log_en = 1;

  // entry free when the CompData lands
  read_past_ack(home_line(1, 'h5a00), "free entry", op, tag, gen, t_sent, t_ack, stash);
  cycles(30);
  if (stash != null) send_stashed(stash);
  t_data = -1;
  for (int k = 0; k < 500 && t_data < 0; k++) begin
    @(negedge clk);
    t_data = meet_data_in(1, tag, gen, t_ack);
  end
  check(t_data > t_ack, $sformatf("free entry: late CompData reached bridge 0 at %0d, CancelAck at %0d",
                                  t_data, t_ack));
  cycles(timeout + 100);
  copies_of(0, L_CANCEL, tag, gen, t_sent, times);
  check(times.size() == 1, $sformatf("free entry: %0d Cancels of tag %0d gen %0d, expected one",
                                     times.size(), tag, gen));
  drain_log(0);
  drain_log(1);
  want.delete();
  want.push_back(record_key(C_TIMEOUT, 0, int'(L_RS), int'(tag), int'(gen)));
  want.push_back(record_key(C_DUPLICATE, 3, int'(D_COMPDATA_S), int'(tag), int'(gen)));
  expect_records(0, 0, want, "late_after_ack_free");
  want.delete();
  expect_records(1, 0, want, "late_after_ack_free");

  // entry reused when the CompData lands
  n0 = log_recs[0].size();
  read_past_ack(home_line(1, 'h5a01), "reused entry", op, tag, gen, t_sent, t_ack, stash);
  cycles(30);
  sock[1].home.lat_bridge = 200;
  found = 0;
  reuse = null;
  for (int k = 0; k < 75 && !found; k++) begin
    for (int i = 0; i < 4; i++) begin
      tb_op next_read = new_op(OP_RS, home_line(1, tb_line_t'('h5b00 + 4 * k + i)), 0);
      sock[0].cores[i % 2].queue_op(next_read);
      reads.push_back(next_read);
    end
    cycles(8);
    foreach (link.dir[0].sent_log[i]) begin
      tb_seen e = link.dir[0].sent_log[i];
      if (found || e.t <= t_ack || e.msg.is_dat || e.msg.op != L_RS || e.msg.tag != tag) continue;
      found = 1;
      new_gen = e.msg.gen;
      foreach (reads[j]) if (reads[j].line == e.msg.addr) reuse = reads[j];
    end
  end
  check(found && reuse != null, $sformatf(
        "reused entry: %0d reads after the CancelAck never allocated entry %0d", reads.size(), tag));
  if (found) check(new_gen != gen, $sformatf(
        "reused entry: entry %0d allocated again under generation %0d, the one its late CompData carries",
        tag, new_gen));
  if (stash != null) send_stashed(stash);
  sock[1].home.lat_bridge = 4;
  wait_idle_bounded(4 * timeout, "reused entry");
  foreach (reads[k])
    check(reads[k].done && reads[k].outcome == OUT_OK, $sformatf(
          "reused entry: read of line %0h ended with outcome %0d", reads[k].line,
          reads[k].outcome));
  if (reuse != null)
    note($sformatf("late_after_ack: entry %0d gen %0d reused by the read of line %0h, outcome %0d",
                   tag, new_gen, reuse.line, reuse.outcome));
  t_data = meet_data_in(1, tag, gen, t_ack);
  check(t_data > t_ack, $sformatf("reused entry: late CompData reached bridge 0 at %0d, CancelAck at %0d",
                                  t_data, t_ack));
  cycles(timeout);
  copies_of(0, L_CANCEL, tag, gen, t_sent, times);
  check(times.size() == 1, $sformatf("reused entry: %0d Cancels of tag %0d gen %0d, expected one",
                                     times.size(), tag, gen));
  drain_log(0);
  drain_log(1);
  want.delete();
  want.push_back(record_key(C_TIMEOUT, 0, int'(L_RS), int'(tag), int'(gen)));
  want.push_back(record_key(C_ORPHAN, 3, int'(D_COMPDATA_S), int'(tag), int'(gen)));
  expect_records(0, n0, want, "late_after_ack_reused");
  want.delete();
  expect_records(1, 0, want, "late_after_ack_reused");
  final_checks();
endtask

// A local WriteBack of a far line expires while the far home is slow. The requester gets
// ErrResp, the bridge takes the link down, and the far bridge's drain writes the line
// poisoned at its home.
task automatic test_writeback_expiry();
  int timeout = timeout_cycles();
  int ticks = int'(cfg_timeout[23:16]);
  int period = int'(cfg_timeout[15:0]);
  int bound = timeout + TRACKER_DEPTH + 17;
  tb_line_t lines[$];
  tb_line_t line;
  tb_op wb;
  tb_op after;
  bit [7:0] tag;
  bit [2:0] gen;
  longint t_sent;
  longint t_fall;
  longint t0;
  string want[$];
  wait_link(200);
  take_dirty(0, 1, 'h5c00, 1, lines);
  line = lines[0];
  link.dir[0].log_en = 1;
  link.dir[1].log_en = 1;
  sock[1].home.lat_bridge = 3 * timeout;

  wb = new_op(OP_WB, line, 0);
  wb.expect_err = 1;
  sock[0].cores[0].queue_op(wb);
  wait_sent(0, L_WB, line, 500, tag, gen, t_sent);
  check(t_sent != 0, $sformatf("WriteBack of line %0h never left", line));
  t_fall = 0;
  t0 = cycle;
  while ((!wb.done || t_fall == 0) && cycle - t0 < 2 * timeout) begin
    if (!link_en[0] && t_fall == 0) t_fall = cycle;
    @(negedge clk);
  end

  // answer and link down both come from the expiry
  check(wb.done && wb.outcome == OUT_ERR, $sformatf(
        "writeback_expiry_answer: WriteBack of line %0h ended with outcome %0d (done %0d), expected ErrResp",
        line, wb.outcome, wb.done));
  check(wb.t_done - wb.t_accept > longint'((ticks - 1) * period) &&
        wb.t_done - wb.t_accept <= longint'(bound), $sformatf(
        "writeback_expiry_bound: ErrResp %0d cycles after acceptance, expected above %0d and at most %0d",
        wb.t_done - wb.t_accept, (ticks - 1) * period, bound));
  check(t_fall > wb.t_accept + longint'((ticks - 1) * period) &&
        t_fall <= wb.t_accept + longint'(bound), $sformatf(
        "writeback_expiry_link: link enable of bridge 0 fell %0d cycles after acceptance, expected above %0d and at most %0d",
        t_fall - wb.t_accept, (ticks - 1) * period, bound));
  foreach (link.dir[0].sent_log[i]) begin
    tb_seen e = link.dir[0].sent_log[i];
    check(!(e.msg.is_dat && e.msg.tag == tag && e.msg.op[2:0] == D_WRITEDATA), $sformatf(
          "writeback_expiry_data: bridge 0 sent WriteData of tag %0d gen %0d at %0d", e.msg.tag,
          e.msg.gen, e.t));
  end

  // both drains end, the far home answers and the link comes back
  t0 = cycle;
  while (!link.up && cycle - t0 < 8 * timeout + 20000) @(negedge clk);
  check(link.up, "writeback_expiry_relink: link did not come back after both drains");
  cycles(100);
  sock[1].home.lat_bridge = 4;
  check(sock[1].home.mem_poison.exists(line) && sock[1].home.mem_poison[line] == 2'b11 &&
        sock[1].home.mem[line] == '0, $sformatf(
        "writeback_expiry_poison: home of line %0h holds poison %0d and %s data after the far drain",
        line, sock[1].home.mem_poison.exists(line) ? sock[1].home.mem_poison[line] : 0,
        sock[1].home.mem[line] == '0 ? "zero" : "nonzero"));
  after = new_op(OP_RS, line, 0);
  after.expect_err = 1;
  sock[0].cores[1].queue_op(after);
  wait_done(after, 3000, "read of the written line");
  check(after.outcome == OUT_POISON, $sformatf(
        "writeback_expiry_read: read of line %0h after the drain ended with outcome %0d, not poison",
        line, after.outcome));

  drain_log(0);
  drain_log(1);
  want.push_back(record_key(C_TIMEOUT, 0, int'(L_WB), int'(tag), int'(gen)));
  expect_records(0, 0, want, "writeback_expiry_records");
  want.delete();
  want.push_back(record_key(C_LINK_DOWN, 0, 0, 0, 0));
  expect_records(1, 0, want, "writeback_expiry_records");
  wait_idle_bounded(5000, "writeback_expiry");
  final_checks();
endtask

// Bridge 1 never gets a request or Cancel of bridge 0, so reads expire one at a time until
// one entry has four stale generations. Each resend of that entry carries every one of them.
// A link down then clears every mark: no Cancel follows, and the entry's next eight
// allocations take eight generations in turn.
task automatic test_stale_cleared_link_down();
  int timeout = timeout_cycles();
  int ticks = int'(cfg_timeout[23:16]);
  int period = int'(cfg_timeout[15:0]);
  int bound = timeout + TRACKER_DEPTH + 17;
  bit [7:0] stale[int];
  int target;
  int most;
  int n_rounds;
  int n_err;
  int n_poison;
  int n_allocs;
  bit [2:0] last_gen;
  longint t_last;
  longint t_up;
  longint times[$];
  longint start[$];
  bit [7:0] seen[$];
  string want[$];
  bit ok;
  wait_link(200);
  link.dir[0].log_en = 1;
  link.dir[1].log_en = 1;
  link.dir[0].drop_n[0] = 1000000;
  link.dir[0].check_credits = 0;

  // one read at a time, each lost on the link
  target = -1;
  n_rounds = 0;
  for (int r = 0; r < 12 && target < 0; r++) begin
    tb_op op = new_op(OP_RS, home_line(1, tb_line_t'('h5e00 + r)), 0);
    bit [7:0] tag;
    bit [2:0] gen;
    longint t;
    sock[0].cores[r % 2].queue_op(op);
    wait_sent(0, L_RS, op.line, 500, tag, gen, t);
    wait_done(op, 2 * timeout, $sformatf("stale round %0d", r));
    op.expect_err = 1;
    n_rounds++;
    check(op.outcome == OUT_ERR && op.t_done - op.t_accept > longint'((ticks - 1) * period) &&
          op.t_done - op.t_accept <= longint'(bound), $sformatf(
          "stale_round_answer: read %0d ended with outcome %0d %0d cycles after acceptance, expected ErrResp above %0d and at most %0d",
          r, op.outcome, op.t_done - op.t_accept, (ticks - 1) * period, bound));
    if (t == 0) begin
      check(0, $sformatf("stale_round_sent: read %0d never left", r));
      continue;
    end
    if (!stale.exists(int'(tag))) stale[int'(tag)] = '0;
    check(!stale[int'(tag)][gen], $sformatf(
          "stale_round_alloc: entry %0d allocated under generation %0d while it was stale", tag,
          gen));
    stale[int'(tag)][gen] = 1'b1;
    want.push_back(record_key(C_TIMEOUT, 0, int'(L_RS), int'(tag), int'(gen)));
    if ($countones(stale[int'(tag)]) >= 4) begin
      target = int'(tag);
      last_gen = gen;
    end
  end
  most = 0;
  foreach (stale[k]) if ($countones(stale[k]) > most) most = $countones(stale[k]);
  check(target >= 0, $sformatf(
        "stale_setup: %0d reads left no entry with four stale generations (most %0d)", n_rounds,
        most));
  if (target < 0) begin
    final_checks();
    return;
  end
  for (int k = 0; k < timeout && times.size() == 0; k++) begin
    @(negedge clk);
    copies_of(0, L_CANCEL, 8'(target), last_gen, 0, times);
  end
  note($sformatf("stale_cleared_link_down: entry %0d has stale generations %08b after %0d reads",
                 target, stale[target], n_rounds));
  check(times.size() > 0, $sformatf("stale_first_cancel: no Cancel of entry %0d gen %0d", target,
                                    last_gen));
  t_last = (times.size() > 0) ? times[0] : cycle;

  // resends of the entry, grouped by the cycle they leave
  cycles(3 * timeout + 64);
  foreach (link.dir[0].sent_log[i]) begin
    tb_seen e = link.dir[0].sent_log[i];
    if (e.t <= t_last + 16 || e.msg.is_dat || e.msg.op != L_CANCEL || e.msg.tag != 8'(target))
      continue;
    if (start.size() == 0 || e.t - start[start.size()-1] > 16) begin
      start.push_back(e.t);
      seen.push_back('0);
    end
    seen[seen.size()-1][e.msg.gen] = 1'b1;
  end
  note($sformatf("stale_cleared_link_down: %0d resends of entry %0d after its last stale mark at %0d",
                 start.size(), target, t_last));
  check(start.size() >= 2, $sformatf(
        "stale_resend_count: %0d resends of entry %0d in the %0d cycles after its last stale mark",
        start.size(), target, 3 * timeout + 64));
  foreach (start[k]) begin
    check(seen[k] == stale[target], $sformatf(
          "stale_resend_cover: resend of entry %0d at %0d carries generations %08b, stale %08b",
          target, start[k], seen[k], stale[target]));
    check(start[k] - (k == 0 ? t_last : start[k-1]) > longint'((ticks - 1) * period), $sformatf(
          "stale_resend_gap: resend of entry %0d at %0d, %0d cycles after the copy before it",
          target, start[k], start[k] - (k == 0 ? t_last : start[k-1])));
  end

  // link down clears every mark
  link.force_down = 1;
  for (int s = 0; s < 2; s++)
    poll_reg(s, 12'h020, 32'h6, 32'h4, 20000, "stale_drain: drain ends quiesced", ok);
  link.dir[0].drop_n[0] = 0;
  link.force_down = 0;
  enable_link(0);
  enable_link(1);
  wait_link(0);
  t_up = cycle;
  cycles(100);
  link.dir[0].check_credits = 1;
  cycles(3 * timeout);
  foreach (link.dir[0].sent_log[i]) begin
    tb_seen e = link.dir[0].sent_log[i];
    check(e.t <= t_up || e.msg.is_dat || e.msg.op != L_CANCEL, $sformatf(
          "stale_cancel_after_link_down: Cancel of entry %0d gen %0d left at %0d, link up at %0d",
          e.msg.tag, e.msg.gen, e.t, t_up));
  end

  // a read stream until the entry has been allocated nine times
  n_err = rf.n_err;
  n_poison = rf.n_poison;
  flow_depth = 128;
  flow_next = home_line(1, 'h60000);
  flow_on = 1;
  n_allocs = 0;
  for (int k = 0; k < 200 && n_allocs < 9; k++) begin
    cycles(100);
    n_allocs = 0;
    foreach (link.dir[0].sent_log[i]) begin
      tb_seen e = link.dir[0].sent_log[i];
      if (e.t > t_up && !e.msg.is_dat && e.msg.op == L_RS && e.msg.tag == 8'(target)) n_allocs++;
    end
  end
  flow_on = 0;
  wait_idle_bounded(20000, "stale read stream");
  note($sformatf("stale_cleared_link_down: entry %0d allocated %0d times after link up",
                 target, n_allocs));
  check(n_allocs >= 9, $sformatf("stale_reuse_setup: entry %0d allocated %0d times after link up",
                                 target, n_allocs));
  begin
    bit [2:0] prev;
    int n = 0;
    foreach (link.dir[0].sent_log[i]) begin
      tb_seen e = link.dir[0].sent_log[i];
      if (e.t <= t_up || e.msg.is_dat || e.msg.op != L_RS || e.msg.tag != 8'(target)) continue;
      if (n > 0)
        check(e.msg.gen == 3'(prev + 3'd1), $sformatf(
              "stale_reuse_gen: entry %0d allocated under generation %0d after %0d at %0d, with no mark set",
              target, e.msg.gen, prev, e.t));
      prev = e.msg.gen;
      n++;
    end
  end
  check(rf.n_err == n_err && rf.n_poison == n_poison, $sformatf(
        "stale_reuse_outcome: %0d error responses and %0d poisoned lines in the read stream",
        rf.n_err - n_err, rf.n_poison - n_poison));

  drain_log(0);
  drain_log(1);
  want.push_back(record_key(C_LINK_DOWN, 0, 0, 0, 0));
  begin
    string got[$];
    bit same;
    foreach (log_recs[0][i]) begin
      tb_logrec r = log_recs[0][i];
      got.push_back(record_key(r.cause, r.cls, r.op, r.tag, r.gen));
    end
    got.sort();
    want.sort();
    same = (got.size() == want.size());
    foreach (want[k]) if (same && got[k] != want[k]) same = 0;
    check(same, $sformatf(
          "stale_records: bridge 0 logged %0d records, expected %0d timeouts and one link down:%s",
          got.size(), want.size() - 1, meet_rec_list(0, 0)));
  end
  want.delete();
  want.push_back(record_key(C_LINK_DOWN, 0, 0, 0, 0));
  expect_records(1, 0, want, "stale_records");
  final_checks();
endtask

task automatic run_v_cancel_test(output bit found);
  found = 1;
  case (test_name)
    "late_after_cancelack":
    fork
      test_late_after_cancelack();
    join
    "writeback_expiry":
    fork
      test_writeback_expiry();
    join
    "stale_cleared_link_down":
    fork
      test_stale_cleared_link_down();
    join
    default: found = 0;
  endcase
endtask
