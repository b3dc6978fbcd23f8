// messages of bridge 1 as bridge 0 takes them at its link input
typedef struct {
  longint t;
  bit is_dat;
  bit [4:0] op;
  bit [7:0] tag;
  bit [2:0] gen;
} tb_rx_event;

tb_rx_event realloc_rx[$];
tb_msg realloc_due[$];
bit realloc_watch;

always @(negedge clk) begin
  if (started && realloc_watch && rst_n[0] && link_rx_valid[0]) begin
    if (hdr_flit(link_rx_flit[0])) begin
      automatic tb_hdr h = decode_hdr(link_rx_flit[0]);
      for (int i = 0; i < 4; i++)
        if (h.fmt[i] == 2'd1 && h.slot_ok[i])
          realloc_rx.push_back(tb_rx_event'{cycle, 1'b0, h.full[i].op, h.full[i].tag,
                                            h.full[i].gen});
      foreach (h.lines[k]) realloc_due.push_back(h.lines[k]);
    end else if (realloc_due.size() > 0) begin
      automatic tb_msg m = realloc_due.pop_front();
      realloc_rx.push_back(tb_rx_event'{cycle, 1'b1, m.op, m.tag, m.gen});
    end
  end
end

// first arrival after a cycle, -1 when none; a data message arrives with its data flit
function automatic longint realloc_arrival(bit is_dat, bit [4:0] op, bit [7:0] tag, bit [2:0] gen,
                                           longint after);
  foreach (realloc_rx[k]) begin
    tb_rx_event e = realloc_rx[k];
    if (e.t > after && e.is_dat == is_dat && e.tag == tag && e.gen == gen &&
        (is_dat || e.op == op))
      return e.t;
  end
  return -1;
endfunction

localparam int RK_ACK_DATA = 0, RK_ACK_CLEAN = 1, RK_LATE_RSP = 2, RK_LOST_ACK = 3;
localparam int RK_DATA_AFTER_ACK = 4, RK_DUP_RSP = 5, RK_ACK_CLEAN_AFTER = 6;
localparam int RK_ACK_DATA_SHARED = 7;

function automatic string realloc_kind_name(int kind);
  case (kind)
    RK_ACK_DATA: return "cancelack_after_data";
    RK_ACK_CLEAN: return "cancelack_after_dataless";
    RK_LATE_RSP: return "late_dataless";
    RK_LOST_ACK: return "cancelack_lost_answer";
    RK_DATA_AFTER_ACK: return "late_data_after_cancelack";
    RK_ACK_CLEAN_AFTER: return "cancelack_after_later_dataless";
    RK_ACK_DATA_SHARED: return "cancelack_after_data_shared";
    default: return "duplicate_resent_answer";
  endcase
endfunction

// The chosen held messages of bridge 1 leave in the order given, each at its own cycle, and
// everything else held leaves with the last. They leave out of the sender's order, so the
// link's order check is told they are the link's own.
function automatic void realloc_release(tb_msg picks[$], longint at[$]);
  tb_msg rest[$];
  foreach (link.dir[1].hold_q[k]) begin
    bit picked = 0;
    foreach (picks[j]) if (picks[j] == link.dir[1].hold_q[k]) picked = 1;
    if (!picked) rest.push_back(link.dir[1].hold_q[k]);
  end
  for (int c = 0; c < 4; c++) link.dir[1].hold_until[c] = 0;
  link.dir[1].hold_q.delete();
  foreach (picks[j]) begin
    picks[j].t_release = at[j];
    picks[j].seq = 0;
    picks[j].hdr_num = -11 - j;
    link.dir[1].hold_q.push_back(picks[j]);
  end
  foreach (rest[k]) begin
    rest[k].t_release = at[at.size()-1];
    link.dir[1].hold_q.push_back(rest[k]);
  end
endfunction

// a held message is lost on the link, and the running count still carries it
function automatic void realloc_lose(tb_msg m);
  foreach (link.dir[1].hold_q[k])
    if (link.dir[1].hold_q[k] == m) begin
      int t = m.crd_type();
      link.dir[1].fwd_cnt[t]++;
      link.dir[1].hold_q.delete(k);
      return;
    end
endfunction

// a copy of a held message that the link adds; its credit is taken back from the receiver
function automatic tb_msg realloc_copy(tb_msg m);
  tb_msg d = m.copy();
  int t = m.crd_type();
  d.counted = 1;
  link.dir[1].steal[t]++;
  link.dir[1].hold_q.push_back(d);
  return d;
endfunction

// place of a message of bridge 0 held in the link, -1 when absent
function automatic int realloc_held_out(bit [4:0] op, bit [7:0] tag, bit [2:0] gen);
  foreach (link.dir[0].hold_q[k]) begin
    tb_msg m = link.dir[0].hold_q[k];
    if (!m.is_dat && m.op == op && m.tag == tag && m.gen == gen) return k;
  end
  return -1;
endfunction

task automatic realloc_fresh_logs();
  for (int d = 0; d < 2; d++) begin
    link.dir[d].sent_log.delete();
    link.dir[d].recv_log.delete();
  end
  realloc_rx.delete();
  realloc_due.delete();
  drain_log(0);
  drain_log(1);
  log_recs[0].delete();
  log_recs[1].delete();
endtask

// One probe of the order in which the snoop tracker allocates and takes a SnpCancelAck, seen
// at the ports through the generation that the new snoop carries. Generation s of the entry
// is left stale with its SnpCancel held back, the entry is allocated until its generation is
// s - 1, and the SnpCancelAck for s then arrives target cycles before the next local-home
// snoop is accepted. The snoop carries s when the mark had cleared, and s + 1 when it had not.
task automatic realloc_probe(int p, int target, int lat, ref int link_lat, output int d,
                             output int after);
  int timeout = timeout_cycles();
  tb_line_t base = home_line(0, tb_line_t'('h6a000 + 16 * p));
  tb_line_t reuse[$];
  tb_line_t probe_line;
  tb_seen snoops[$];
  tb_msg stash;
  tb_msg ack;
  tb_op op;
  bit [7:0] tag;
  bit [2:0] s;
  bit [2:0] last;
  longint t0;
  longint t_rel;
  longint t_ack;
  longint t_acc;
  int i_cancel;
  int i_resend;
  int i_dat;
  int i_rsp;
  int idx;
  int n_reuse;
  d = 0;
  after = -1;
  for (int i = 0; i < 7; i++) reuse.push_back(base + tb_line_t'(1 + i));
  probe_line = base + tb_line_t'(8);

  // the far socket holds the first line dirty and the others clean
  sock[1].cores[0].queue_op(new_op(OP_RU, base, 0));
  sock[1].cores[0].queue_op(new_op(OP_STORE, base, {32'h6a00, 32'(p)}));
  foreach (reuse[k]) sock[1].cores[k % 2].queue_op(new_op(OP_RU, reuse[k], 0));
  sock[1].cores[1].queue_op(new_op(OP_RU, probe_line, 0));
  wait_idle_bounded(10000, "realloc probe lines taken");
  realloc_fresh_logs();

  // generation s expires, and its SnpCancel is kept back in the link
  t0 = cycle;
  hold_far_answers(64'h7fff_ffff_ffff_ffff, 64'h7fff_ffff_ffff_ffff);
  op = new_op(OP_RU, base, 0);
  sock[0].cores[0].queue_op(op);
  wait_first_snoop(0, base, t0, 2000, snoops);
  if (snoops.size() == 0) begin
    check(0, $sformatf("realloc_probe_setup: probe %0d: no snoop of line %0h", p, base));
    hold_far_answers(0, 0);
    wait_idle_bounded(20000, "realloc probe failure");
    return;
  end
  tag = snoops[0].msg.tag;
  s = snoops[0].msg.gen;
  link.dir[0].hold_until[1] = 64'h7fff_ffff_ffff_ffff;
  i_cancel = -1;
  i_resend = -1;
  for (int n = 0; n < 4 * timeout && (i_cancel < 0 || i_resend < 0); n++) begin
    @(negedge clk);
    i_cancel = realloc_held_out(L_SNPCANCEL, tag, s);
    i_resend = -1;
    foreach (link.dir[0].hold_q[k])
      if (!link.dir[0].hold_q[k].is_dat && link.dir[0].hold_q[k].op == L_SNPU &&
          link.dir[0].hold_q[k].addr == base)
        i_resend = k;
  end
  if (i_cancel < 0 || i_resend < 0) begin
    check(0, $sformatf("realloc_probe_setup: probe %0d: SnpCancel %0d, resent snoop %0d", p,
                       i_cancel, i_resend));
    link.dir[0].hold_until[1] = 0;
    foreach (link.dir[0].hold_q[k]) link.dir[0].hold_q[k].t_release = now;
    hold_far_answers(0, 0);
    wait_idle_bounded(20000, "realloc probe failure");
    return;
  end
  last = link.dir[0].hold_q[i_resend].gen;
  stash = link.dir[0].hold_q[i_cancel];
  link.dir[0].hold_q.delete(i_cancel);
  link.dir[0].hold_until[1] = 0;
  foreach (link.dir[0].hold_q[k]) link.dir[0].hold_q[k].t_release = now;

  // the first generation's data and the resent snoop's answer end the entry
  i_dat = -1;
  i_rsp = -1;
  for (int n = 0; n < 4 * timeout && (i_dat < 0 || i_rsp < 0); n++) begin
    @(negedge clk);
    i_dat = held_answer(1, 0, tag, s);
    i_rsp = held_answer(0, L_SNPRESP_I, tag, last);
  end
  check(i_dat >= 0 && i_rsp >= 0, $sformatf(
        "realloc_probe_setup: probe %0d: held late data %0d, resent answer %0d", p, i_dat, i_rsp));
  hold_far_answers(0, 0);
  wait_idle_bounded(20000, "realloc probe first snoop");
  check(op.done && op.outcome == OUT_OK, $sformatf(
        "realloc_probe_first: probe %0d: ReadUnique of line %0h ended with outcome %0d", p, base,
        op.outcome));

  // more allocations of the entry, one at a time, up to the generation before s
  n_reuse = int'(3'(s - 3'd1 - last));
  for (int k = 0; k < n_reuse; k++) begin
    tb_op r = new_op(OP_RS, reuse[k], 0);
    t0 = cycle;
    sock[0].cores[1].queue_op(r);
    wait_done(r, 4 * timeout, "realloc probe reuse");
    if (snoops_of(0, reuse[k], t0, snoops) != 1 || snoops[0].msg.tag != tag) begin
      note($sformatf("realloc probe %0d: the snoop of line %0h took entry %0d, not entry %0d",
                     p, reuse[k], (snoops.size() > 0) ? int'(snoops[0].msg.tag) : -1, tag));
      send_stashed_out(stash);
      wait_idle_bounded(20000, "realloc probe reuse");
      return;
    end
    check(snoops[0].msg.gen == 3'(last + 3'd1), $sformatf(
          "realloc_probe_gen: probe %0d: entry %0d allocated under generation %0d after %0d",
          p, tag, snoops[0].msg.gen, last));
    last = snoops[0].msg.gen;
  end
  check(last == 3'(s - 3'd1), $sformatf(
        "realloc_probe_setup: probe %0d: entry %0d at generation %0d, stale generation %0d", p,
        tag, last, s));

  // the SnpCancel leaves, and its SnpCancelAck is held to a known cycle
  link.dir[1].hold_until[2] = 64'h7fff_ffff_ffff_ffff;
  send_stashed_out(stash);
  idx = -1;
  for (int n = 0; n < 4 * timeout && idx < 0; n++) begin
    @(negedge clk);
    idx = held_answer(0, L_SNPCANCELACK, tag, s);
  end
  if (idx < 0) begin
    check(0, $sformatf("realloc_probe_setup: probe %0d: no SnpCancelAck of gen %0d", p, s));
    hold_far_answers(0, 0);
    wait_idle_bounded(20000, "realloc probe failure");
    return;
  end
  ack = link.dir[1].hold_q[idx];
  t_rel = cycle + 40;
  ack.t_release = t_rel;
  link.dir[1].hold_until[2] = 0;

  // the probe snoop
  while (cycle < t_rel + longint'(link_lat + target - lat)) @(negedge clk);
  op = new_op(OP_RS, probe_line, 0);
  sock[0].cores[0].queue_op(op);
  wait_done(op, 4 * timeout, "realloc probe snoop");
  wait_idle_bounded(20000, "realloc probe snoop");
  t_ack = realloc_arrival(0, L_SNPCANCELACK, tag, s, t_rel - 1);
  t_acc = snoop_accepted.exists(probe_line) ? snoop_accepted[probe_line] : -1;
  if (t_ack > 0) link_lat = int'(t_ack - t_rel);
  check(t_ack > 0 && t_acc > 0, $sformatf(
        "realloc_probe_setup: probe %0d: SnpCancelAck at %0d, probe snoop accepted at %0d", p,
        t_ack, t_acc));
  check(op.outcome == OUT_OK, $sformatf("realloc_probe_read: probe %0d: read of line %0h ended with outcome %0d",
                                        p, probe_line, op.outcome));
  if (snoops_of(0, probe_line, t_rel - 100, snoops) != 1 || snoops[0].msg.tag != tag) begin
    note($sformatf("realloc probe %0d: the probe snoop took entry %0d, not entry %0d", p,
                   (snoops.size() > 0) ? int'(snoops[0].msg.tag) : -1, tag));
    return;
  end
  d = int'(t_acc - t_ack);
  if (snoops[0].msg.gen == s) after = 1;
  else if (snoops[0].msg.gen == 3'(s + 3'd1)) after = 0;
  check(after >= 0, $sformatf(
        "realloc_probe_gen: probe %0d: entry %0d allocated under generation %0d, expected %0d or %0d",
        p, tag, snoops[0].msg.gen, s, 3'(s + 3'd1)));
  note($sformatf("realloc probe %0d: snoop accepted %0d cycles after the SnpCancelAck, generation %0d (%s)",
                 p, d, snoops[0].msg.gen, (after == 1) ? "mark cleared" : "mark still set"));
  check(link_en[0] && link_en[1] && link.up, $sformatf("realloc_probe_link: probe %0d: the link went down", p));
endtask

// a stashed message of bridge 0 leaves now, ahead of anything held, as the link's own
function automatic void send_stashed_out(tb_msg m);
  m.seq = 0;
  m.hdr_num = -1;
  m.t_release = now;
  link.dir[0].hold_q.push_front(m);
endfunction

// The smallest offset of snoop acceptance after SnpCancelAck arrival at which the allocation
// sees the mark cleared. The allocation one cycle earlier is the one made in the cycle in
// which the entry takes the SnpCancelAck.
task automatic realloc_calibrate(int lat, ref int link_lat, output int same_cycle, output bit ok);
  int lo;
  int hi;
  int d;
  int after;
  int p;
  ok = 0;
  same_cycle = 0;
  p = 0;
  realloc_probe(p++, -24, lat, link_lat, d, after);
  if (after != 0) begin
    check(0, $sformatf("realloc_calibrate: a snoop accepted %0d cycles after the SnpCancelAck gave %0d",
                       d, after));
    return;
  end
  lo = d;
  realloc_probe(p++, 24, lat, link_lat, d, after);
  if (after != 1) begin
    check(0, $sformatf("realloc_calibrate: a snoop accepted %0d cycles after the SnpCancelAck gave %0d",
                       d, after));
    return;
  end
  hi = d;
  while (hi - lo > 1 && p < 12) begin
    realloc_probe(p++, (lo + hi) / 2, lat, link_lat, d, after);
    if (after < 0) return;
    if (after == 1 && d < hi) hi = d;
    else if (after == 0 && d > lo) lo = d;
    else begin
      check(0, $sformatf("realloc_calibrate: probe at %0d gave %0d between %0d and %0d", d, after,
                         lo, hi));
      return;
    end
  end
  ok = (hi - lo == 1);
  same_cycle = lo;
  note($sformatf("realloc: the allocation sees a SnpCancelAck's clear when its snoop is accepted %0d cycles after the SnpCancelAck's header flit, so a snoop accepted %0d cycles after it is allocated in the cycle the entry takes it",
                 hi, lo));
endtask

// One round. The far socket holds line a and line b. A local core's ReadUnique of a is
// snooped, the far answers are held past the expiry, and they are then released in the
// order of the kind. A local core's ReadShared of b is timed so that its home snoop is
// accepted target cycles after the old generation's message that the kind sweeps.
task automatic realloc_round(int kind, int r, int target, int lat, ref int link_lat,
                             output int d, output bit same, output bit down);
  int timeout = timeout_cycles();
  string name = $sformatf("%s round %0d", realloc_kind_name(kind), r);
  tb_line_t a = home_line(0, tb_line_t'('h62000 + 'h800 * kind + 4 * r));
  tb_line_t b = a + tb_line_t'(1);
  tb_flit_t far_a;
  tb_seen snoops[$];
  tb_seen b_snoops[$];
  tb_msg m_first;
  tb_msg m_resent;
  tb_msg m_ack;
  tb_msg m_dup;
  tb_msg picks[$];
  longint at[$];
  tb_op reader_a;
  tb_op reader_b;
  bit [7:0] tag;
  bit [2:0] g1;
  bit [2:0] g2;
  bit first_data;
  bit [4:0] meet_op;
  bit meet_dat;
  bit [2:0] meet_gen;
  bit [2:0] want_b;
  bit up;
  longint t0;
  longint t1;
  longint t_rel;
  longint t_meet;
  longint t_acc;
  int i_first;
  int i_resent;
  int i_ack;
  int idx;
  int idx_b;
  int want[$];
  int got[$];
  int gap;
  int fails;
  d = 1 << 20;
  same = 0;
  down = 0;
  fails = n_fail;
  if (!$value$plusargs("realloc_gap=%d", gap)) gap = 1;

  // the far socket's copies of both lines
  first_data = (kind == RK_ACK_DATA || kind == RK_ACK_DATA_SHARED || kind == RK_DATA_AFTER_ACK);
  case (kind)
    RK_ACK_DATA, RK_ACK_DATA_SHARED, RK_DATA_AFTER_ACK: begin
      sock[1].cores[0].queue_op(new_op(OP_RU, a, 0));
      sock[1].cores[0].queue_op(new_op(OP_STORE, a, {32'h6200 + 32'(kind), 32'(r)}));
    end
    RK_ACK_CLEAN, RK_ACK_CLEAN_AFTER: sock[1].cores[0].queue_op(new_op(OP_RU, a, 0));
    default: sock[1].cores[0].queue_op(new_op(OP_RS, a, 0));
  endcase
  sock[1].cores[1].queue_op(new_op(OP_RU, b, 0));
  wait_idle_bounded(10000, {name, " lines taken"});
  // the far core drops its clean copy of b without telling, so the filter still records E
  if (kind == RK_ACK_DATA) sock[1].cores[1].set_state(b, ST_I);
  want_b = (kind == RK_ACK_DATA) ? R_SNPRESP_I : R_SNPRESP_S;
  far_a = rf.cur_data(a);
  realloc_fresh_logs();

  // first generation of a's snoop, resent at its expiry
  t0 = cycle;
  hold_far_answers(64'h7fff_ffff_ffff_ffff, 64'h7fff_ffff_ffff_ffff);
  reader_a = new_op(OP_RU, a, 0);
  if (kind == RK_DATA_AFTER_ACK) reader_a.expect_err = 1;
  sock[0].cores[0].queue_op(reader_a);
  wait_first_snoop(0, a, t0, 2000, snoops);
  if (snoops.size() == 0) begin
    check(0, $sformatf("realloc_setup: %s: no snoop of line %0h", name, a));
    hold_far_answers(0, 0);
    wait_idle_bounded(20000, {name, " failure"});
    return;
  end
  tag = snoops[0].msg.tag;
  g1 = snoops[0].msg.gen;
  g2 = g1;
  i_first = -1;
  i_resent = -1;
  i_ack = -1;
  for (int n = 0; n < 4 * timeout && (i_first < 0 || i_resent < 0 || i_ack < 0); n++) begin
    @(negedge clk);
    if (snoops_of(0, a, t0, snoops) < 2) continue;
    g2 = snoops[1].msg.gen;
    i_first = held_answer(first_data, L_SNPRESP_I, tag, g1);
    i_resent = held_answer(0, L_SNPRESP_I, tag, g2);
    i_ack = held_answer(0, L_SNPCANCELACK, tag, g1);
  end
  if (i_first < 0 || i_resent < 0 || i_ack < 0) begin
    check(0, $sformatf("realloc_setup: %s: held first answer %0d, resent answer %0d, SnpCancelAck %0d",
                       name, i_first, i_resent, i_ack));
    hold_far_answers(0, 0);
    wait_idle_bounded(20000, {name, " failure"});
    return;
  end
  check(snoops[1].msg.tag == tag && g2 != g1, $sformatf(
        "realloc_resend: %s: first snoop tag %0d gen %0d, resent tag %0d gen %0d", name, tag, g1,
        snoops[1].msg.tag, g2));
  m_first = link.dir[1].hold_q[i_first];
  m_resent = link.dir[1].hold_q[i_resent];
  m_ack = link.dir[1].hold_q[i_ack];

  // the held answers leave in the kind's order
  t1 = cycle + 2;
  t_rel = t1 + gap + 49;
  meet_dat = 0;
  meet_op = L_SNPCANCELACK;
  meet_gen = g1;
  case (kind)
    RK_ACK_DATA, RK_ACK_DATA_SHARED, RK_ACK_CLEAN: begin
      picks = '{m_first, m_resent, m_ack};
      at = '{t1, t1 + gap, t_rel};
    end
    RK_ACK_CLEAN_AFTER: begin
      picks = '{m_resent, m_first, m_ack};
      at = '{t1, t1 + gap, t_rel};
    end
    RK_LATE_RSP: begin
      picks = '{m_resent, m_first, m_ack};
      at = '{t1, t_rel, t_rel + 30};
      meet_op = L_SNPRESP_I;
    end
    RK_LOST_ACK: begin
      realloc_lose(m_first);
      picks = '{m_resent, m_ack};
      at = '{t1, t_rel};
    end
    RK_DATA_AFTER_ACK: begin
      picks = '{m_resent, m_ack, m_first};
      at = '{t1, t1 + 3, t_rel};
      meet_dat = 1;
    end
    default: begin
      m_dup = realloc_copy(m_resent);
      picks = '{m_first, m_resent, m_dup, m_ack};
      at = '{t1, t1 + gap, t_rel, t_rel + 30};
      meet_op = L_SNPRESP_I;
      meet_gen = g2;
    end
  endcase
  realloc_release(picks, at);

  // the home snoop of b, timed against the swept message
  while (cycle < t_rel + longint'(link_lat + target - lat)) @(negedge clk);
  reader_b = new_op(OP_RS, b, 0);
  sock[0].cores[1].queue_op(reader_b);
  wait_snoop_answer(b, t0, 4 * timeout, idx_b);
  wait_idle_bounded(4 * timeout, name);
  hold_far_answers(0, 0);
  cycles(40);

  t_meet = realloc_arrival(meet_dat, meet_op, tag, meet_gen, t_rel - 1);
  t_acc = snoop_accepted.exists(b) ? snoop_accepted[b] : -1;
  check(t_meet > 0 && t_acc > t0, $sformatf(
        "realloc_setup: %s: swept message at %0d, snoop of line %0h accepted at %0d", name, t_meet,
        b, t_acc));
  if (t_meet > 0 && t_acc > 0) begin
    d = int'(t_acc - t_meet);
    if (r == 0) link_lat = int'(t_meet - t_rel);
  end

  // the new snoop of b takes a's entry under the next generation
  void'(snoops_of(0, b, t0, b_snoops));
  check(b_snoops.size() == 1 && b_snoops[0].msg.op == L_SNPS, $sformatf(
        "realloc_b_snoop: %s: %0d link snoops of line %0h", name, b_snoops.size(), b));
  if (b_snoops.size() > 0 && b_snoops[0].msg.tag == tag) begin
    same = 1;
    check(b_snoops[0].msg.gen == 3'(g2 + 3'd1), $sformatf(
          "realloc_b_gen: %s: entry %0d allocated under generation %0d after %0d, stale %0d",
          name, tag, b_snoops[0].msg.gen, g2, g1));
  end

  // answers to the home and the home's lines
  check(idx_b >= 0, $sformatf("realloc_b_answer: %s: home snoop of line %0h never answered",
                              name, b));
  if (idx_b >= 0) begin
    tb_snoop_answer ans = snoop_answers[idx_b];
    check(!ans.data && ans.opcode == want_b, $sformatf(
          "realloc_b_answer: %s: home snoop of line %0h accepted %0d cycles after the swept message (entry %0d gen %0d) answered %s at %0d, expected %s",
          name, b, d, b_snoops.size() > 0 ? int'(b_snoops[0].msg.tag) : -1,
          b_snoops.size() > 0 ? int'(b_snoops[0].msg.gen) : -1, answer_str(ans), ans.t,
          (want_b == R_SNPRESP_I) ? "SnpResp_I" : "SnpResp_S"));
  end
  check(sock[0].home.rd(b) == rf.cur_data(b) &&
        !(sock[0].home.mem_poison.exists(b) && sock[0].home.mem_poison[b] != 0), $sformatf(
        "realloc_b_home: %s: home of line %0h holds %s data with poison %0d", name, b,
        (sock[0].home.rd(b) == rf.cur_data(b)) ? "its own" : "other",
        sock[0].home.mem_poison.exists(b) ? sock[0].home.mem_poison[b] : 0));
  check(reader_b.done && reader_b.outcome == OUT_OK, $sformatf(
        "realloc_b_read: %s: local read of line %0h ended with outcome %0d", name, b,
        reader_b.outcome));
  idx = snoop_answer_of(a, t0);
  check(idx >= 0, $sformatf("realloc_a_answer: %s: home snoop of line %0h never answered", name,
                            a));
  if (idx >= 0) begin
    tb_snoop_answer ans = snoop_answers[idx];
    case (kind)
      RK_ACK_DATA, RK_ACK_DATA_SHARED:
      check(ans.data && ans.opcode == D_SNPDATA_I && ans.poison == 0 && ans.value == far_a,
            $sformatf("realloc_a_answer: %s: home snoop of line %0h answered %s, expected the far data",
                      name, a, answer_str(ans)));
      RK_DATA_AFTER_ACK:
      check(ans.data && ans.opcode == D_SNPDATA_I && ans.poison == 2'b11 && ans.value == '0,
            $sformatf("realloc_a_answer: %s: home snoop of line %0h answered %s, expected poisoned SnpRespData_I",
                      name, a, answer_str(ans)));
      default:
      check(!ans.data && ans.opcode == R_SNPRESP_I, $sformatf(
            "realloc_a_answer: %s: home snoop of line %0h answered %s, expected SnpResp_I", name,
            a, answer_str(ans)));
    endcase
  end
  check(reader_a.done && reader_a.outcome == ((kind == RK_DATA_AFTER_ACK) ? OUT_POISON : OUT_OK),
        $sformatf("realloc_a_read: %s: local ReadUnique of line %0h ended with outcome %0d", name,
                  a, reader_a.outcome));

  // records of the old generation only, and the link stays up
  drain_log(0);
  drain_log(1);
  want.push_back(C_TIMEOUT);
  case (kind)
    RK_LOST_ACK: ;
    RK_DATA_AFTER_ACK: want.push_back(C_ORPHAN);
    RK_DUP_RSP: begin
      want.push_back(C_LATE);
      want.push_back(C_DUPLICATE);
    end
    default: want.push_back(C_LATE);
  endcase
  foreach (log_recs[0][i]) begin
    tb_logrec rec = log_recs[0][i];
    bit [2:0] rec_gen = (kind == RK_DUP_RSP && rec.cause != C_TIMEOUT && rec.cause != C_LATE) ?
        g2 : g1;
    // a copy meeting the allocation may be judged against the new occupant
    got.push_back((kind == RK_DUP_RSP && rec.cause == C_ORPHAN) ? C_DUPLICATE : rec.cause);
    check(rec.tag == int'(tag) && rec.gen == int'(rec_gen), $sformatf(
          "realloc_records: %s: bridge 0 logged %s, expected tag %0d gen %0d", name, rec.str(),
          tag, rec_gen));
  end
  got.sort();
  want.sort();
  check(realloc_same_list(got, want), $sformatf("realloc_records: %s: bridge 0 logged%s", name,
                               meet_rec_list(0, 0)));
  check(log_recs[1].size() == 0, $sformatf("realloc_records: %s: bridge 1 logged%s", name,
                                           meet_rec_list(1, 0)));
  up = link_en[0] && link_en[1] && link.up;
  check(up, $sformatf("realloc_link: %s: the link went down", name));
  if (n_fail != fails) begin
    note($sformatf("%s: line a %0h, line b %0h, snoop-tracker entry %0d", name, a, b, tag));
    realloc_timeline(tag, t0, a, b);
  end
  down = !up;
  if (!up) bounce_link(name);
  note($sformatf("%s: snoop of line %0h accepted %0d cycles after the swept message, %s, answered %s",
                 name, b, d, same ? $sformatf("entry %0d reused", tag) : "another entry",
                 (idx_b >= 0) ? answer_str(snoop_answers[idx_b]) : "never"));
endtask

// messages of one snoop-tracker entry on the link and the answers to the home, in time order
function automatic void realloc_timeline(bit [7:0] tag, longint t0, tb_line_t a, tb_line_t b);
  string lines[$];
  foreach (link.dir[0].sent_log[k]) begin
    tb_seen e = link.dir[0].sent_log[k];
    if (e.t > t0 && !e.msg.is_dat && e.msg.tag == tag &&
        (e.msg.op == L_SNPS || e.msg.op == L_SNPU || e.msg.op == L_SNPCANCEL))
      lines.push_back($sformatf("%8d bridge 0 sends %s", e.t, e.msg.str()));
  end
  foreach (realloc_rx[k]) begin
    tb_rx_event e = realloc_rx[k];
    if (e.t > t0 && e.tag == tag)
      lines.push_back($sformatf("%8d bridge 0 takes %s %s tag %0d gen %0d", e.t,
                                e.is_dat ? "data flit" : "header flit",
                                e.is_dat ? $sformatf("op%0d", e.op[2:0]) : $sformatf("op%02h", e.op),
                                e.tag, e.gen));
  end
  if (snoop_accepted.exists(b) && snoop_accepted[b] > t0)
    lines.push_back($sformatf("%8d bridge 0 accepts the home snoop of line b", snoop_accepted[b]));
  foreach (snoop_answers[k])
    if (snoop_answers[k].t > t0 && (snoop_answers[k].line == a || snoop_answers[k].line == b))
      lines.push_back($sformatf("%8d bridge 0 answers the home snoop of line %s %s",
                                snoop_answers[k].t, (snoop_answers[k].line == a) ? "a" : "b",
                                answer_str(snoop_answers[k])));
  if (link_fell_at > t0)
    lines.push_back($sformatf("%8d link up falls at bridge 0", link_fell_at));
  lines.sort();
  foreach (lines[k]) $display("    %s", lines[k]);
endfunction

function automatic bit realloc_same_list(int x[$], int y[$]);
  if (x.size() != y.size()) return 0;
  foreach (x[k]) if (x[k] != y[k]) return 0;
  return 1;
endfunction

// sweep of one kind; returns the rounds that met the cycle of interest
task automatic realloc_sweep(int kind, int lo, int hi, int lat, int same_cycle, ref int link_lat,
                             output int n_hit, output int n_same, output int d_min,
                             output int d_max);
  int n_down;
  int n_rounds;
  n_hit = 0;
  n_rounds = 0;
  n_same = 0;
  d_min = 1 << 20;
  d_max = -(1 << 20);
  n_down = 0;
  for (int r = 0; r <= hi - lo; r++) begin
    int d;
    bit same;
    bit down;
    realloc_round(kind, r, lo + r, lat, link_lat, d, same, down);
    n_rounds++;
    if (down) n_down++;
    // every round after such a start ends the same way, each after a drain and a link up
    if (n_down == 3) begin
      check(0, $sformatf("%s: sweep stopped at round %0d after the link went down in %0d rounds",
                         realloc_kind_name(kind), r, n_down));
      break;
    end
    if (!same) continue;
    n_same++;
    if (d < d_min) d_min = d;
    if (d > d_max) d_max = d;
    if (d == same_cycle) n_hit++;
  end
  $display("%s: %0d rounds, %0d reused the entry, snoop accepted %0d to %0d cycles after the swept message, %0d in the cycle the entry takes it",
           realloc_kind_name(kind), n_rounds, n_same, d_min, d_max, n_hit);
endtask

// The previous occupant's old-generation messages meet the allocation of its snoop-tracker
// entry by a new local-home snoop. The meeting cycle is found at the ports first, and every
// kind is then swept over 48 cycles around it.
task automatic test_snoop_realloc(bit cancelack);
  int lat;
  int link_lat;
  int same_cycle;
  int lo;
  int hi;
  bit ok;
  string kind_list;
  int kinds[$];
  string name = cancelack ? "snoop_cancelack_realloc" : "snoop_lateresp_realloc";
  wait_link(200);
  link.dir[0].log_en = 1;
  link.dir[1].log_en = 1;
  link.dir[0].check_credits = 0;
  link.dir[1].check_credits = 0;
  rf.strict_outcomes = 1;
  realloc_watch = 1;
  home_snoop_lat(home_line(0, 'h69000), lat);
  link_lat = link_delay;
  note($sformatf("%s: the home snoops the bridge %0d cycles after a core's read", name, lat));

  realloc_calibrate(lat, link_lat, same_cycle, ok);
  check(ok, $sformatf("%s: the cycle in which an allocation meets a SnpCancelAck was not found",
                      name));
  if (!ok) begin
    final_checks();
    return;
  end
  if (!$value$plusargs("realloc_lo=%d", lo)) lo = same_cycle - 24;
  if (!$value$plusargs("realloc_hi=%d", hi)) hi = same_cycle + 23;
  if ($value$plusargs("realloc_kinds=%s", kind_list))
    for (int i = 0; i < kind_list.len(); i++) kinds.push_back(int'(kind_list[i]) - 48);
  else if (cancelack) kinds = '{RK_ACK_DATA, RK_ACK_DATA_SHARED};
  else kinds = '{RK_LATE_RSP, RK_LOST_ACK, RK_DATA_AFTER_ACK, RK_DUP_RSP};

  foreach (kinds[k]) begin
    int n_hit;
    int n_same;
    int d_min;
    int d_max;
    realloc_sweep(kinds[k], lo, hi, lat, same_cycle, link_lat, n_hit, n_same, d_min, d_max);
    // a data flit is taken on its own path, so its sweep must only span the cycle
    if (kinds[k] == RK_DATA_AFTER_ACK)
      check(d_min <= same_cycle - 16 && d_max >= same_cycle + 16, $sformatf(
            "%s: %s: the sweep from %0d to %0d does not span %0d cycles either side of %0d",
            name, realloc_kind_name(kinds[k]), d_min, d_max, 16, same_cycle));
    else
      check(n_hit > 0, $sformatf(
            "%s: %s: no round allocated the entry in the cycle it took the old message (%0d rounds reused it, %0d to %0d cycles)",
            name, realloc_kind_name(kinds[k]), n_same, d_min, d_max));
  end
  final_checks();
endtask

task automatic run_v_realloc_test(output bit found);
  found = 1;
  case (test_name)
    "snoop_cancelack_realloc":
    fork
      test_snoop_realloc(1);
    join
    "snoop_lateresp_realloc":
    fork
      test_snoop_realloc(0);
    join
    default: found = 0;
  endcase
endtask
