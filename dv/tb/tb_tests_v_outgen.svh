// cycles in which bridge 0's link input carried a flit during the reuse sweep
bit reuse_watch;
bit reuse_rx_at[longint];

always @(negedge clk) begin
  if (started && reuse_watch && rst_n[0] && link_rx_valid[0]) reuse_rx_at[cycle] = 1;
end

localparam int REUSE_ACK = 0, REUSE_LATE_DATA = 1, REUSE_LATE_COMP = 2, REUSE_ACK_AGAIN = 3;
localparam int REUSE_DUP_FREE = 4, REUSE_DUP_WAIT = 5;

localparam int REUSE_STEPS = 7;

int reuse_rounds;
int reuse_groups;
int reuse_last_gen[int];
longint reuse_rx_lag;
longint reuse_accept_lag;

function automatic string reuse_kind_name(int kind);
  case (kind)
    REUSE_ACK: return "CancelAck of the stale generation";
    REUSE_LATE_DATA: return "late CompData of the stale generation";
    REUSE_LATE_COMP: return "late Comp of the stale generation";
    REUSE_ACK_AGAIN: return "second CancelAck of the acknowledged generation";
    REUSE_DUP_FREE: return "CompData again for the last generation";
    default: return "CompData again behind the last generation's data";
  endcase
endfunction

// held messages of bridge 1 go to the head of its stream in this order, each leaving alone at
// its own cycle, and the rest of the stream leaves from cycle rest
function automatic void reuse_lead(tb_msg lead[$], longint at[$], longint rest);
  foreach (link.dir[1].hold_q[k]) link.dir[1].hold_q[k].t_release = rest;
  for (int k = lead.size() - 1; k >= 0; k--) begin
    lead[k].seq = 0;
    reuse_groups++;
    lead[k].hdr_num = -reuse_groups;
    lead[k].t_release = at[k];
    link.dir[1].hold_q.push_front(lead[k]);
  end
endfunction

// a held message of bridge 1 taken out of its place, null when none is held
function automatic tb_msg reuse_take(bit is_dat, bit [4:0] op, bit [7:0] tag, bit [2:0] gen);
  int i = meet_held(1, is_dat, op, tag, gen, '0);
  tb_msg m;
  if (i < 0) return null;
  m = link.dir[1].hold_q[i];
  link.dir[1].hold_q.delete(i);
  return m;
endfunction

// a message the link adds to bridge 1's stream, whose credit it takes back
function automatic tb_msg reuse_extra(bit [4:0] op, bit [7:0] tag, bit [2:0] gen);
  tb_msg m = new_full(op, tag, gen, '0, 0);
  int kind = m.crd_type();
  m.counted = 1;
  link.dir[1].steal[kind]++;
  return m;
endfunction

function automatic tb_msg reuse_extra_data(bit [7:0] tag, bit [2:0] gen, tb_flit_t value);
  tb_msg m = new_dat(D_COMPDATA_S, tag, gen, 2'b00, value);
  m.counted = 1;
  link.dir[1].steal[T_DAT]++;
  return m;
endfunction

function automatic tb_msg reuse_copy(tb_msg m);
  tb_msg d = m.copy();
  d.counted = 1;
  link.dir[1].steal[T_DAT]++;
  return d;
endfunction

// header flits that brought bridge 0 a message of this tag and generation after a cycle
function automatic void reuse_arrivals(bit is_dat, bit [4:0] op, bit [7:0] tag, bit [2:0] gen,
                                       longint after, ref longint times[$]);
  times.delete();
  foreach (link.dir[1].recv_log[k]) begin
    tb_seen e = link.dir[1].recv_log[k];
    if (e.t <= after || e.data_flit || e.msg.is_dat != is_dat) continue;
    if (e.msg.tag != tag || e.msg.gen != gen) continue;
    if (is_dat && e.msg.op[2:0] != D_COMPDATA_S && e.msg.op[2:0] != D_COMPDATA_E) continue;
    if (!is_dat && e.msg.op != op) continue;
    times.push_back(e.t);
  end
endfunction

// ReadShareds of the other requests of a round that have left, and the entries they took
function automatic int reuse_fill_sent(tb_line_t base, ref bit used[int]);
  int n = 0;
  used.delete();
  foreach (link.dir[0].sent_log[k]) begin
    tb_msg m = link.dir[0].sent_log[k].msg;
    if (m.is_dat || m.op != L_RS || m.addr <= base || m.addr >= base + tb_line_t'(TRACKER_DEPTH))
      continue;
    used[int'(m.tag)] = 1;
    n++;
  end
  return n;
endfunction

// Every allocation by bridge 0 other than the new request of a round takes the generation
// after its entry's last one, because no other generation is then stale.
function automatic void reuse_check_generations(string what, tb_line_t line);
  foreach (link.dir[0].sent_log[k]) begin
    tb_msg m = link.dir[0].sent_log[k].msg;
    if (m.is_dat || m.op != L_RS) continue;
    if (reuse_last_gen.exists(int'(m.tag)) && m.addr != line)
      check(m.gen == 3'(reuse_last_gen[int'(m.tag)] + 1), $sformatf(
            "%s: entry %0d allocated under generation %0d after generation %0d at %0d", what,
            m.tag, m.gen, reuse_last_gen[int'(m.tag)], link.dir[0].sent_log[k].t));
    reuse_last_gen[int'(m.tag)] = int'(m.gen);
  end
endfunction

// records of bridge 0 from place first up to place last must be exactly the expected ones
function automatic void reuse_expect(int first, int last, string want[$], string what);
  string got[$];
  for (int i = first; i < last; i++) begin
    tb_logrec r = log_recs[0][i];
    got.push_back(record_key(r.cause, r.cls, r.op, r.tag, r.gen));
  end
  check(got.size() == want.size(), $sformatf("%s: bridge 0 logged %0d records, expected %0d:%s",
                                             what, got.size(), want.size(),
                                             meet_rec_list(0, first)));
  foreach (want[k])
    if (k < got.size())
      check(got[k] == want[k], $sformatf("%s: bridge 0 record %0d is %s, expected %s", what, k,
                                         got[k], want[k]));
endfunction

// everything held leaves and the round drains
task automatic reuse_abort(string what, tb_msg taken[$]);
  foreach (taken[k]) if (taken[k] != null) link.dir[1].hold_q.push_front(taken[k]);
  for (int c = 0; c < 4; c++) link.dir[1].hold_until[c] = 0;
  foreach (link.dir[1].hold_q[k]) link.dir[1].hold_q[k].t_release = 0;
  sock[1].home.lat_bridge = 4;
  wait_idle_bounded(4 * timeout_cycles(), what);
endtask

// One round. A first request takes an entry and every other entry is then taken. When the
// first request expires, seven more requests take the entry in turn, so the next
// generation in line for it is the expired one. A new request then takes the entry, and a
// message of an earlier generation reaches bridge 0 offset cycles after the new request's
// transfer (after the first request's data when the new request waits for the entry). got
// returns the measured offset, and outcome which side of the allocation the message landed
// on: 0 before and 1 after, as the generation taken or the record shows.
task automatic reuse_round(int kind, int offset, output longint got, output int outcome);
  int timeout = timeout_cycles();
  bit expiry = (kind <= REUSE_ACK_AGAIN);
  string what = $sformatf("%s, offset %0d", reuse_kind_name(kind), offset);
  tb_line_t base = home_line(1, tb_line_t'('h100000 + reuse_rounds * TRACKER_DEPTH));
  tb_line_t line = home_line(1, tb_line_t'('h300000 + reuse_rounds * 16 + REUSE_STEPS));
  tb_op first;
  tb_op fresh;
  tb_op fill[$];
  bit [7:0] tag;
  bit [2:0] gen;
  bit [2:0] gen_want;
  bit [7:0] new_tag;
  bit [2:0] new_gen;
  longint t_sent;
  longint t_new;
  longint t0;
  longint release_at;
  longint issue_at;
  longint rest;
  longint t_meet;
  longint times_first;
  longint times[$];
  tb_msg ack;
  tb_msg data;
  tb_msg lead[$];
  tb_msg taken[$];
  longint at[$];
  string want[$];
  string dup_ack;
  bit used[int];
  int n0[2];
  int reqs;
  int n_sent;
  int n_other;
  int n_mid;
  got = 0;
  outcome = -1;
  fresh = null;
  reuse_rounds++;
  for (int d = 0; d < 2; d++) begin
    link.dir[d].sent_log.delete();
    link.dir[d].recv_log.delete();
  end
  reuse_rx_at.delete();
  n0[0] = log_recs[0].size();
  n0[1] = log_recs[1].size();

  // first request, with every answer of the far bridge held in the link, and a far home that
  // answers an expiring request only after its Cancel
  for (int c = 0; c < 4; c++) link.dir[1].hold_until[c] = 64'h7fff_ffff_ffff_ffff;
  if (expiry) sock[1].home.lat_bridge = timeout + 100;
  reqs = sock[1].home.n_bridge_reqs;
  first = new_op(OP_RS, base, 0);
  first.expect_err = expiry;
  sock[0].cores[0].queue_op(first);
  wait_sent(0, L_RS, base, 500, tag, gen, t_sent);
  t0 = cycle;
  while (sock[1].home.n_bridge_reqs == reqs && cycle - t0 < 500) @(negedge clk);
  sock[1].home.lat_bridge = 4;
  check(t_sent != 0 && sock[1].home.n_bridge_reqs > reqs, $sformatf(
        "%s: the first ReadShared never reached the far home", what));
  if (t_sent == 0) begin
    reuse_abort(what, taken);
    return;
  end

  // every other entry, taken late enough to outlive the new request's allocation
  if (expiry) while (cycle < first.t_accept + longint'(timeout * 11 / 16)) @(negedge clk);
  for (int k = 1; k < TRACKER_DEPTH; k++) begin
    tb_op op = new_op(OP_RS, base + tb_line_t'(k), 0);
    sock[0].cores[k % 2].queue_op(op);
    fill.push_back(op);
  end
  t0 = cycle;
  n_sent = 0;
  while (n_sent < TRACKER_DEPTH - 1 && cycle - t0 < 4 * TRACKER_DEPTH + 500) begin
    @(negedge clk);
    n_sent = reuse_fill_sent(base, used);
  end
  check(n_sent == TRACKER_DEPTH - 1 && used.size() == TRACKER_DEPTH - 1 &&
        !used.exists(int'(tag)) && !first.done, $sformatf(
        "%s: %0d other requests left under %0d entries, entry %0d %s, while the first request was %s",
        what, n_sent, used.size(), tag, used.exists(int'(tag)) ? "among them" : "not among them",
        first.done ? "answered" : "open"));

  if (expiry) begin
    // the first request expires, and the far bridge answers its Cancel
    wait_done(first, 2 * timeout, what);
    check(first.outcome == OUT_ERR, $sformatf("%s: first request ended with outcome %0d", what,
                                              first.outcome));
    t0 = cycle;
    while (meet_held(1, 0, L_CANCELACK, tag, gen, '0) < 0 && cycle - t0 < timeout)
      @(negedge clk);
    ack = reuse_take(0, L_CANCELACK, tag, gen);
    taken.push_back(ack);
    check(ack != null && meet_held(1, 1, 0, tag, gen, '0) < 0, $sformatf(
          "%s: CancelAck of entry %0d gen %0d %s, CompData of it %s", what, tag, gen,
          ack != null ? "held" : "missing", meet_held(1, 1, 0, tag, gen, '0) < 0 ? "none" : "held"));
    if (ack == null) begin
      reuse_abort(what, taken);
      return;
    end

    // the first CancelAck clears the mark well ahead of the meeting
    if (kind == REUSE_ACK_AGAIN) begin
      lead.push_back(ack);
      at.push_back(cycle + 1);
      reuse_lead(lead, at, 64'h7fff_ffff_ffff_ffff);
      taken.delete();
      t0 = cycle;
      times.delete();
      while (times.size() == 0 && cycle - t0 < 500) begin
        @(negedge clk);
        reuse_arrivals(0, L_CANCELACK, tag, gen, t_sent, times);
      end
      check(times.size() == 1, $sformatf("%s: the first CancelAck never reached bridge 0", what));
      cycles(20);
    end

    // the entry's other generations in turn
    for (int i = 0; i < REUSE_STEPS; i++) begin
      tb_line_t step_line;
      tb_op step;
      bit [7:0] step_tag;
      bit [2:0] step_gen;
      longint t_step;
      tb_msg step_data;
      step_line = home_line(1, tb_line_t'('h300000 + reuse_rounds * 16 + i));
      step = force_issue(0, 0, OP_RS, step_line);
      wait_sent(0, L_RS, step_line, 500, step_tag, step_gen, t_step);
      check(t_step != 0 && step_tag == tag && step_gen == 3'(gen + 1 + i), $sformatf(
            "%s: step %0d left at %0d as entry %0d gen %0d, expected entry %0d gen %0d", what, i,
            t_step, step_tag, step_gen, tag, 3'(gen + 1 + i)));
      t0 = cycle;
      while (meet_held(1, 1, 0, step_tag, step_gen, '0) < 0 && cycle - t0 < 500)
        @(negedge clk);
      step_data = reuse_take(1, 0, step_tag, step_gen);
      if (step_data != null) begin
        lead.delete();
        at.delete();
        lead.push_back(step_data);
        at.push_back(cycle + 1);
        reuse_lead(lead, at, 64'h7fff_ffff_ffff_ffff);
      end
      wait_done(step, 1000, $sformatf("%s: step %0d", what, i));
      check(step.outcome == OUT_OK, $sformatf("%s: step %0d ended with outcome %0d", what, i,
                                              step.outcome));
    end
  end else begin
    // the first request's data, then the entry is free or the new request waits for it
    t0 = cycle;
    while (meet_held(1, 1, 0, tag, gen, '0) < 0 && cycle - t0 < 1000) @(negedge clk);
    data = reuse_take(1, 0, tag, gen);
    check(data != null, $sformatf("%s: the first request's CompData never reached the link",
                                  what));
    if (data == null) begin
      reuse_abort(what, taken);
      return;
    end
    if (kind == REUSE_DUP_FREE) begin
      lead.push_back(data);
      at.push_back(cycle + 1);
      reuse_lead(lead, at, 64'h7fff_ffff_ffff_ffff);
      wait_done(first, 1000, what);
      check(first.outcome == OUT_OK, $sformatf("%s: first request ended with outcome %0d", what,
                                               first.outcome));
      cycles(16);
    end else begin
      fresh = force_issue(0, 1, OP_RS, line);
      cycles(40);
      check(sent_at(0, L_RS, line, new_tag, new_gen) == 0, $sformatf(
            "%s: the new request left with every entry busy", what));
    end
  end

  // the meeting
  for (int c = 0; c < 4; c++) link.dir[1].hold_until[c] = 0;
  lead.delete();
  at.delete();
  release_at = cycle + 2;
  if (kind == REUSE_DUP_WAIT) begin
    lead.push_back(data);
    at.push_back(release_at);
    lead.push_back(reuse_copy(data));
    at.push_back(release_at + longint'(offset));
    rest = release_at + longint'(offset) + 40;
    issue_at = 0;
  end else begin
    issue_at = release_at + reuse_rx_lag - longint'(offset) - reuse_accept_lag;
    if (issue_at <= cycle) begin
      release_at += cycle + 1 - issue_at;
      issue_at = cycle + 1;
    end
    case (kind)
      REUSE_ACK: lead.push_back(ack);
      REUSE_LATE_DATA:
      lead.push_back(reuse_extra_data(tag, gen, line_data(base, 64'h1a7e)));
      REUSE_LATE_COMP: lead.push_back(reuse_extra(L_COMP, tag, gen));
      REUSE_ACK_AGAIN: lead.push_back(reuse_extra(L_CANCELACK, tag, gen));
      default: lead.push_back(reuse_copy(data));
    endcase
    at.push_back(release_at);

    // the CancelAck of a late answer's generation follows once the entry is reused
    if (kind == REUSE_LATE_DATA || kind == REUSE_LATE_COMP) begin
      lead.push_back(ack);
      at.push_back(release_at + 24 + longint'(offset < 0 ? -offset : offset));
    end
    rest = ((at[at.size()-1] > issue_at) ? at[at.size()-1] : issue_at) + 40;
  end
  reuse_lead(lead, at, rest);
  if (kind != REUSE_DUP_WAIT) begin
    while (cycle < issue_at) @(negedge clk);
    fresh = force_issue(0, 1, OP_RS, line);
  end
  wait_done(fresh, 4 * timeout, what);
  wait_idle_bounded(4 * timeout, what);
  cycles(40);

  // a further CancelAck of the expired generation, judged against the entry left behind
  drain_log(0);
  n_mid = log_recs[0].size();
  if (expiry) begin
    tb_msg again = reuse_extra(L_CANCELACK, tag, gen);
    reuse_groups++;
    again.hdr_num = -reuse_groups;
    link.dir[1].inject_q.push_back(again);
    cycles(60);
  end
  drain_log(0);
  drain_log(1);

  // where the message met the new request, at the ports
  case (kind)
    REUSE_ACK, REUSE_ACK_AGAIN: reuse_arrivals(0, L_CANCELACK, tag, gen, t_sent, times);
    REUSE_LATE_COMP: reuse_arrivals(0, L_COMP, tag, gen, t_sent, times);
    default: reuse_arrivals(1, 0, tag, gen, t_sent, times);
  endcase
  t_meet = 0;
  if (kind == REUSE_ACK || kind == REUSE_LATE_DATA || kind == REUSE_LATE_COMP) begin
    if (times.size() >= 1) t_meet = times[0];
  end else if (times.size() >= 2) begin
    t_meet = times[1];
  end
  check(t_meet > 0 && reuse_rx_at.exists(t_meet), $sformatf(
        "%s: the meeting message reached bridge 0's link input at %0d", what, t_meet));
  times_first = (times.size() > 0) ? times[0] : 0;
  if (kind == REUSE_DUP_WAIT) begin
    got = (t_meet > 0) ? t_meet - times[0] : -999;
  end else begin
    got = (t_meet > 0) ? t_meet - fresh.t_accept : -999;
    if (t_meet > 0) reuse_rx_lag = t_meet - at[0];
    if (fresh.t_accept > 0) reuse_accept_lag = fresh.t_accept - issue_at;
  end

  // The new request takes the entry under the expired generation only once its CancelAck has
  // cleared the mark, and under the one after it otherwise.
  t_new = sent_at(0, L_RS, line, new_tag, new_gen);
  case (kind)
    REUSE_ACK: begin
      gen_want = (new_gen == gen) ? gen : 3'(gen + 1);
      outcome = (new_gen == gen) ? 0 : 1;
    end
    REUSE_LATE_DATA, REUSE_LATE_COMP: gen_want = 3'(gen + 1);
    default: gen_want = expiry ? gen : 3'(gen + 1);
  endcase
  check(t_new != 0 && new_tag == tag && new_gen == gen_want, $sformatf(
        "%s: new request left at %0d as entry %0d gen %0d, expected entry %0d gen %0d", what,
        t_new, new_tag, new_gen, tag, gen_want));
  check(fresh.done && fresh.outcome == OUT_OK, $sformatf(
        "%s: new request of line %0h ended with outcome %0d", what, line, fresh.outcome));
  if (!expiry)
    check(first.outcome == OUT_OK, $sformatf("%s: first request ended with outcome %0d", what,
                                             first.outcome));
  foreach (fill[k])
    if (!(fill[k].done && fill[k].outcome == OUT_OK)) begin
      check(0, $sformatf("%s: request of line %0h that kept an entry busy ended with outcome %0d",
                         what, fill[k].line, fill[k].outcome));
      break;
    end

  // records: a CancelAck of a generation that the entry holds again, or held last, is a
  // duplicate response, and one of an acknowledged generation is dropped
  dup_ack = record_key(C_DUPLICATE, 2, int'(L_CANCELACK), int'(tag), int'(gen));
  if (expiry) begin
    want.push_back(record_key(C_TIMEOUT, 0, int'(L_RS), int'(tag), int'(gen)));
    if (kind == REUSE_LATE_DATA)
      want.push_back(record_key(C_LATE, 3, int'(D_COMPDATA_S), int'(tag), int'(gen)));
    if (kind == REUSE_LATE_COMP)
      want.push_back(record_key(C_LATE, 2, int'(L_COMP), int'(tag), int'(gen)));
    if (kind == REUSE_ACK_AGAIN) begin
      outcome = 0;
      for (int i = n0[0]; i < n_mid; i++)
        if (record_key(log_recs[0][i].cause, log_recs[0][i].cls, log_recs[0][i].op,
                       log_recs[0][i].tag, log_recs[0][i].gen) == dup_ack)
          outcome = 1;
      if (outcome == 1) want.push_back(dup_ack);
    end
    reuse_expect(n0[0], n_mid, want, what);
    want.delete();
    if (new_gen == gen) want.push_back(dup_ack);
    expect_records(0, n_mid, want, {what, ", further CancelAck"});
  end else begin
    int n = log_recs[0].size() - n0[0];
    tb_logrec r = (n == 1) ? log_recs[0][n0[0]] : null;
    check(r != null && r.cls == 3 && r.op == int'(data.op[2:0]) && r.tag == int'(tag) &&
          r.gen == int'(gen) && (r.cause == C_DUPLICATE || r.cause == C_ORPHAN), $sformatf(
          "%s: expected one duplicate or orphan response of CompData tag %0d gen %0d, got%s",
          what, tag, gen, meet_rec_list(0, n0[0])));
    if (r != null) outcome = (r.cause == C_ORPHAN) ? 1 : 0;
  end
  want.delete();
  expect_records(1, n0[1], want, what);

  // one Cancel for the expired generation and none from an earlier round
  copies_of(0, L_CANCEL, tag, gen, 0, times);
  n_other = 0;
  foreach (link.dir[0].sent_log[k])
    if (!link.dir[0].sent_log[k].msg.is_dat && link.dir[0].sent_log[k].msg.op == L_CANCEL)
      n_other++;
  n_other -= times.size();
  check(times.size() == (expiry ? 1 : 0) && n_other == 0, $sformatf(
        "%s: %0d Cancels of entry %0d gen %0d and %0d of other generations", what, times.size(),
        tag, gen, n_other));
  reuse_check_generations(what, line);

  if (kind == REUSE_DUP_WAIT)
    note($sformatf("%s: data flit header at %0d, delivered %0d, again at %0d, new request transferred %0d and left %0d, outcome %0d",
                   what, times_first, first.t_data, t_meet, fresh.t_accept, t_new, outcome));
  else if (kind == REUSE_DUP_FREE)
    note($sformatf("%s: data delivered %0d, again at %0d, new request transferred %0d and left %0d, outcome %0d",
                   what, first.t_data, t_meet, fresh.t_accept, t_new, outcome));
  else
    note($sformatf("%s: entry %0d gen %0d answered ErrResp %0d, message at %0d, new request transferred %0d and left %0d as gen %0d",
                   what, tag, gen, first.t_done, t_meet, fresh.t_accept, t_new, new_gen));
endtask

// A message of an earlier generation of an outbound entry meets, cycle by cycle, the entry's
// allocation to a new request.
task automatic test_out_realloc_meet();
  int timeout = timeout_cycles();
  int lo;
  int hi;
  int wait_hi;
  int rounds[6];
  int landed[6];
  int outcomes[6][$];
  longint offsets[6][$];
  int total;
  int kind_first;
  int kind_last;
  wait_link(200);
  kind_first = REUSE_ACK;
  kind_last = REUSE_DUP_WAIT;
  if ($value$plusargs("reuse_kind=%d", kind_first)) kind_last = kind_first;
  if (!$value$plusargs("reuse_lo=%d", lo)) lo = -10;
  if (!$value$plusargs("reuse_hi=%d", hi)) hi = 8;
  if (!$value$plusargs("reuse_wait_hi=%d", wait_hi)) wait_hi = 16;
  rf.strict_outcomes = 1;
  rf.answer_bound = timeout + TRACKER_DEPTH + 17;
  link.dir[0].log_en = 1;
  link.dir[1].log_en = 1;
  reuse_watch = 1;
  reuse_rx_lag = longint'(link_delay);
  reuse_accept_lag = 1;
  reuse_rounds = 0;

  for (int kind = kind_first; kind <= kind_last; kind++) begin
    int first_offset = (kind == REUSE_DUP_WAIT) ? 2 : lo;
    int last_offset = (kind == REUSE_DUP_WAIT) ? wait_hi : hi;
    rounds[kind] = 0;
    landed[kind] = 0;
    for (int k = first_offset; k <= last_offset; k++) begin
      longint got;
      int outcome;
      reuse_round(kind, k, got, outcome);
      rounds[kind]++;
      if (kind != REUSE_DUP_WAIT && got == 0) landed[kind]++;
      offsets[kind].push_back(got);
      outcomes[kind].push_back(outcome);
    end
  end

  // Where the outcome depends on the order, the message lands before the allocation at the
  // early offsets of the sweep and after it at the late ones, switching once.
  for (int kind = kind_first; kind <= kind_last; kind++) begin
    string pattern;
    int n_before;
    int n_after;
    bit ordered;
    bit split;
    pattern = "";
    n_before = 0;
    n_after = 0;
    ordered = 1;
    split = (kind == REUSE_ACK || kind == REUSE_ACK_AGAIN || kind >= REUSE_DUP_FREE);
    for (int k = 0; k < outcomes[kind].size(); k++) begin
      string side;
      side = "-";
      if (outcomes[kind][k] == 0) side = "before";
      if (outcomes[kind][k] == 1) side = "after";
      pattern = {pattern, $sformatf(" %0d:%s", offsets[kind][k], side)};
      if (outcomes[kind][k] == 0) begin
        n_before++;
        if (n_after > 0) ordered = 0;
      end
      if (outcomes[kind][k] == 1) n_after++;
      if (k > 0) ordered &= offsets[kind][k] > offsets[kind][k-1];
    end
    note($sformatf("out_realloc_meet: %s, offset and side of the allocation:%s",
                   reuse_kind_name(kind), pattern));
    if (!split) continue;
    check(ordered, $sformatf("%s: the sweep does not switch once from before the allocation to after it",
                             reuse_kind_name(kind)));
    check(n_after > 0 && (kind == REUSE_DUP_WAIT || n_before > 0), $sformatf(
          "%s: the sweep never crossed the allocation (%0d rounds before it, %0d after)",
          reuse_kind_name(kind), n_before, n_after));
    if (kind == REUSE_DUP_WAIT && n_before > 0 && n_after > 0) landed[kind] = 1;
  end

  // no Cancel after the last round, so every mark cleared
  for (int d = 0; d < 2; d++) link.dir[d].sent_log.delete();
  cycles(timeout + 100);
  begin
    int n = 0;
    foreach (link.dir[0].sent_log[k])
      if (!link.dir[0].sent_log[k].msg.is_dat && link.dir[0].sent_log[k].msg.op == L_CANCEL) n++;
    check(n == 0, $sformatf("%0d Cancels left after the last round", n));
  end

  total = 0;
  for (int kind = kind_first; kind <= kind_last; kind++) begin
    string how;
    how = "with the message at i_link_rx_valid in the cycle the new request transferred";
    if (kind == REUSE_DUP_WAIT) how = "with the allocation between two offsets of the sweep";
    $display("out_realloc_meet: %s: %0d rounds, %0d %s", reuse_kind_name(kind), rounds[kind],
             landed[kind], how);
    total += landed[kind];
    check(landed[kind] > 0, $sformatf("%s: no round landed the meeting in the allocation cycle",
                                      reuse_kind_name(kind)));
  end
  $display("out_realloc_meet: %0d rounds landed the meeting in the allocation cycle", total);
  final_checks();
endtask

task automatic run_v_outgen_test(output bit found);
  found = 1;
  case (test_name)
    "out_realloc_meet":
    fork
      test_out_realloc_meet();
    join
    default: found = 0;
  endcase
endtask
