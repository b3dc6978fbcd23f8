// socket 0's two far reads answered in one burst, and their lines
tb_op burst_ops[2];
tb_flit_t burst_data[2];

// CompData deliveries of the burst's reads: each must be poisoned, with both bits and zero data
task automatic burst_watch_data();
  forever begin
    @(negedge clk);
    if (!(dat_out_valid[0] && dat_out_ready[0])) continue;
    if (dat_out_opcode[0] != D_COMPDATA_S && dat_out_opcode[0] != D_COMPDATA_E) continue;
    for (int k = 0; k < 2; k++) begin
      tb_op op = burst_ops[k];
      if (op == null || op.done || op.tag != dat_out_id[0][8:0] || op.c != int'(dat_out_id[0][9]))
        continue;
      if (dat_out_poison[0] == 0)
        check(0, $sformatf(
              "burst_damaged_control_good: read %0d of line %0h delivered CompData with poison 0 and %s (word 0 %h, its own %h)",
              k, op.line, dat_out_data[0] == burst_data[k] ? "its own line" : "data that is not its line",
              dat_out_data[0][63:0], burst_data[k][63:0]));
      else
        check(dat_out_poison[0] == 2'b11 && dat_out_data[0] == '0, $sformatf(
              "burst_damaged_control_poison_form: read %0d of line %0h delivered with poison %0b and data word 0 %h",
              k, op.line, dat_out_poison[0], dat_out_data[0][63:0]));
    end
  end
endtask

// A header flit with data count 0 and a ReadShared in slot 0. The ReadShared's address is
// chosen so that the flit, once damage has hit its control CRC, passes the line check when
// descrambled with mask.
function automatic tb_flit_t damaged_control_hdr(bit [6:0] line_check, tb_flit_t mask,
                                                 tb_flit_t damage);
  for (int a = 0; a < 65536; a++) begin
    tb_hdr h = new();
    tb_flit_t f;
    h.fmt[0] = 2'd1;
    h.full[0] = new_full(L_RS, 8'd200, 3'd5, home_line(0, tb_line_t'('h3500 + a)), 0);
    h.rc_type = 3'd7;
    f = encode_hdr(h);
    if (crc7_of(f ^ damage ^ mask) == line_check) return f;
  end
  return '0;
endfunction

// Socket 0 reads two far lines, and the link presents both CompData in one header flit. Ahead
// of the first data flit the far transmitter sends an interleaved header flit whose control
// CRC the link damages, and that flit passes the first line's check when taken as data. It
// must cut the burst short, so both lines arrive poisoned, and be logged as a bad control word.
task automatic test_burst_damaged_control();
  tb_link_sock_dir dir;
  tb_msg held[$];
  tb_msg none[$];
  tb_flit_t damage;
  tb_flit_t bad;
  tb_hdr bad_hdr;
  tb_fault bad_rec;
  tb_op after;
  tb_line_t first_line;
  longint t0;
  int n_bad;
  int injected;
  int matched;
  int n_cut;
  int n_run;
  wait_link(200);
  dir = link.dir[1];
  link.dir[0].log_en = 1;
  drain_log(0);
  log_recs[0].delete();
  fork
    burst_watch_data();
  join_none

  // both CompData held at the link with their data flits
  dir.hold_until[3] = now + 100000;
  for (int k = 0; k < 2; k++) begin
    tb_line_t line = home_line(1, tb_line_t'('h3400 + k));
    burst_ops[k] = new_op(OP_RS, line, 0);
    burst_data[k] = sock[1].home.rd(line);
    sock[0].cores[k].queue_op(burst_ops[k]);
  end
  t0 = cycle;
  while ((dir.hold_q.size() < 2 || dir.hold_data_wait.size() > 0) && cycle - t0 < 5000)
    @(negedge clk);
  check(dir.hold_q.size() == 2 && dir.hold_data_wait.size() == 0, $sformatf(
        "burst_damaged_control_scene: %0d CompData held at the link with %0d data flits still due, 2 expected",
        dir.hold_q.size(), dir.hold_data_wait.size()));
  if (n_fail > 0) begin
    final_checks();
    return;
  end
  foreach (dir.hold_q[k]) held.push_back(dir.hold_q[k]);
  dir.hold_q.delete();
  dir.hold_data_wait.delete();
  dir.hold_until[3] = 0;
  dir.fwd_cnt[T_DAT] += 2;
  first_line = '1;
  foreach (link.dir[0].sent_log[k]) begin
    tb_msg m = link.dir[0].sent_log[k].msg;
    if (!m.is_dat && m.op == L_RS && m.tag == held[0].tag && m.gen == held[0].gen)
      first_line = m.addr;
  end

  // burst header flit, the damaged header flit, then both data flits
  dir.emit(cut_header(held), 0, held);
  damage = '0;
  damage[87:64] = 24'h000a05;
  bad = damaged_control_hdr(held[0].check, dir.data_mask_next(), damage);
  bad_hdr = decode_hdr(bad);
  check(hdr_flit(bad) && bad_hdr.slot_ok[0] && !hdr_flit(bad ^ damage), $sformatf(
        "burst_damaged_control_scene: no ReadShared address makes the damaged header flit pass the check %02h",
        held[0].check));
  n_bad = dir.emit_cnt % 65536;
  bad_rec = new(K_BAD_CTRL, C_BAD_CONTROL);
  dir.emit(bad, 0, none, 0, bad_rec, 0, damage);
  foreach (held[k]) begin
    tb_msg one[$];
    one.push_back(held[k]);
    dir.emit(held[k].data, 1, one);
  end
  note($sformatf("burst_damaged_control: burst of lines %0h and %0h, damaged header flit %0d with ReadShared of line %0h",
                 first_line, burst_ops[0].line == first_line ? burst_ops[1].line : burst_ops[0].line,
                 n_bad, bad_hdr.full[0].addr));

  // both reads answered, with poisoned lines
  for (int k = 0; k < 2; k++) begin
    wait_done(burst_ops[k], 4000, $sformatf("burst_damaged_control_done: read %0d of line %0h", k,
                                            burst_ops[k].line));
    check(burst_ops[k].outcome == OUT_POISON, $sformatf(
          "burst_damaged_control_outcome: read %0d of line %0h%s ended with outcome %0d, not poisoned data",
          k, burst_ops[k].line, burst_ops[k].line == first_line ? " (first in the burst)" : "",
          burst_ops[k].outcome));
  end

  // the cut, the bad control word and the run of unannounced data flits
  cycles(100);
  drain_log(0);
  n_cut = 0;
  n_run = 0;
  foreach (log_recs[0][i]) begin
    tb_logrec r = log_recs[0][i];
    if (r.cause == C_BEAT_COUNT && r.flit == n_bad) n_cut++;
    if (r.cause == C_BEAT_COUNT && r.flit == (n_bad + 1) % 65536) n_run++;
  end
  check(count_recs(0, C_BAD_CONTROL) == 1 && count_recs(0, C_BEAT_COUNT) == 2 && n_cut == 1 &&
        n_run == 1 && log_recs[0].size() == 3, $sformatf(
        "burst_damaged_control_records: bridge 0 logged %0d records, %0d bad control words and %0d wrong beat counts (%0d at flit %0d, %0d at flit %0d), expected 1 bad control word and 2 wrong beat counts",
        log_recs[0].size(), count_recs(0, C_BAD_CONTROL), count_recs(0, C_BEAT_COUNT), n_cut,
        n_bad, n_run, (n_bad + 1) % 65536));
  matched = match_faults(injected, 1);
  check(matched == injected && injected == 3, $sformatf(
        "burst_damaged_control_model: %0d of %0d records the link model expects were logged, 3 expected",
        matched, injected));

  // the link is in step again
  after = new_op(OP_RS, home_line(1, tb_line_t'('h3410)), 0);
  sock[0].cores[0].queue_op(after);
  wait_done(after, 4000, "burst_damaged_control_after");
  check(after.outcome == OUT_OK, $sformatf(
        "burst_damaged_control_after: clean far read after the burst ended with outcome %0d",
        after.outcome));
  final_checks();
endtask

// Socket 1 reads a line of socket 0 with ReadUnique and never writes it. It then drops the
// clean copy with Evict (mode 0) or keeps it (mode 1). A core of socket 0 reads the line, and
// the home snoops bridge 0 with SnpShared. The snoop expires at bridge 0, is sent again, and
// the first is cancelled before the far caches saw it (mode 0), or while the far caches hold
// it (mode 1). The dataless answers must stand: the home gets SnpResp_I (mode 0) or
// SnpResp_S (mode 1) and keeps its line.
task automatic test_snoop_cancel_clean(int mode);
  string name;
  tb_line_t line;
  tb_flit_t old_data;
  tb_flit_t now_data;
  tb_op take;
  tb_op drop;
  tb_op reader;
  tb_seen snoops[$];
  longint t0;
  longint t_cancel;
  bit [4:0] want_link;
  bit [2:0] want_home;
  int taken;
  int idx;
  int n_answers;
  int seq_answer;
  int seq_ack;
  bit [4:0] op_answer;
  bit cancel_sent;
  int timeout;
  name = (mode == 0) ? "snoop_cancel_clean" : "snoop_cancel_clean_issued";
  line = home_line(0, tb_line_t'('h5f300 + mode));
  want_link = (mode == 0) ? L_SNPRESP_I : L_SNPRESP_S;
  want_home = (mode == 0) ? R_SNPRESP_I : R_SNPRESP_S;
  timeout = timeout_cycles();
  wait_link(200);
  link.dir[0].log_en = 1;
  link.dir[1].log_en = 1;

  // the far socket takes the line E and never writes it
  take = new_op(OP_RU, line, 0);
  sock[1].cores[0].queue_op(take);
  wait_done(take, 4000, $sformatf("%s_scene: far ReadUnique of line %0h", name, line));
  check(take.outcome == OUT_OK && sock[1].cores[0].state(line) == ST_E, $sformatf(
        "%s_scene: far ReadUnique of line %0h ended with outcome %0d and state %0d, not E", name,
        line, take.outcome, sock[1].cores[0].state(line)));

  // mode 0: the far core drops its clean copy, and its Evict is answered without a link message
  if (mode == 0) begin
    bit sent = 0;
    t0 = cycle;
    sock[1].cores[0].set_state(line, ST_I);
    drop = new_op(OP_EV, line, 0);
    drop.s = 1;
    drop.c = 0;
    drop.t_queue = now;
    drop.remote = 1;
    rf.all_ops.push_back(drop);
    sock[1].cores[0].send(drop, F_EV);
    wait_done(drop, 2000, $sformatf("%s_scene: far Evict of line %0h", name, line));
    cycles(50);
    foreach (link.dir[1].sent_log[k]) if (link.dir[1].sent_log[k].t > t0) sent = 1;
    check(drop.outcome == OUT_OK && !sent, $sformatf(
          "%s_scene: far Evict of line %0h ended with outcome %0d, link message sent %0d", name,
          line, drop.outcome, sent));
  end
  old_data = sock[0].home.rd(line);
  drain_log(0);
  log_recs[0].delete();
  taken = sock[1].n_far_snoops;

  // Mode 0: the link holds bridge 0's snoops until the SnpCancel of the first has left, so
  // bridge 1 takes the SnpCancel right behind the snoop it cancels. Mode 1: the far caches
  // take the snoop and answer late.
  if (mode == 0) begin
    link.dir[0].hold_until[1] = now + 100000;
  end else begin
    sock[1].snoop_lat = 100000;
  end
  t0 = cycle;
  reader = new_op(OP_RS, line, 0);
  sock[0].cores[0].queue_op(reader);
  if (mode == 0) begin
    bit cancel_left = 0;
    while (!cancel_left && cycle - t0 < 4 * timeout) begin
      @(negedge clk);
      foreach (link.dir[0].sent_log[k])
        if (link.dir[0].sent_log[k].t > t0 && !link.dir[0].sent_log[k].msg.is_dat &&
            link.dir[0].sent_log[k].msg.op == L_SNPCANCEL)
          cancel_left = 1;
    end
    link.dir[0].hold_until[1] = 0;
    foreach (link.dir[0].hold_q[k]) link.dir[0].hold_q[k].t_release = now;
  end

  // the SnpCancel of the first snoop reaches bridge 1
  t_cancel = -1;
  while (t_cancel < 0 && cycle - t0 < 4 * timeout) begin
    @(negedge clk);
    foreach (link.dir[0].recv_log[k])
      if (link.dir[0].recv_log[k].t > t0 && !link.dir[0].recv_log[k].msg.is_dat &&
          link.dir[0].recv_log[k].msg.op == L_SNPCANCEL)
        t_cancel = link.dir[0].recv_log[k].t;
  end
  check(t_cancel > 0 && (mode == 0 ? sock[1].n_far_snoops == taken : sock[1].n_far_snoops > taken),
        $sformatf("%s_scene: SnpCancel reached bridge 1 at %0d, with %0d snoops at the far caches",
                  name, t_cancel, sock[1].n_far_snoops - taken));
  cycles(10);
  sock[1].hold_snp_out = 0;
  sock[1].snoop_lat = 2;
  foreach (sock[1].q_rsp[k]) if (sock[1].q_rsp[k].t_ready > now + 1000) sock[1].q_rsp[k].t_ready = now;
  wait_done(reader, 10 * timeout, $sformatf("%s_read: home read of line %0h", name, line));
  cycles(200);

  // the home's answer and its line
  n_answers = 0;
  idx = -1;
  foreach (snoop_answers[k])
    if (snoop_answers[k].line == line && snoop_answers[k].t > t0) begin
      n_answers++;
      if (idx < 0) idx = k;
    end
  check(idx >= 0 && !snoop_answers[idx].data && snoop_answers[idx].opcode == want_home, $sformatf(
        "%s_home_answer: bridge 0 answered its home's snoop of line %0h with %s, expected %s",
        name, line, idx < 0 ? "nothing" : answer_str(snoop_answers[idx]),
        (mode == 0) ? "SnpResp_I" : "SnpResp_S"));
  check(n_answers == 1, $sformatf("%s_home_answer_count: bridge 0 answered the snoop of line %0h %0d times",
                                  name, line, n_answers));
  now_data = sock[0].home.rd(line);
  check(now_data == old_data &&
        !(sock[0].home.mem_poison.exists(line) && sock[0].home.mem_poison[line] != 0), $sformatf(
        "%s_home_line: home memory of line %0h changed to word 0 %h poison %0b, was word 0 %h unpoisoned",
        name, line, now_data[63:0],
        sock[0].home.mem_poison.exists(line) ? sock[0].home.mem_poison[line] : 2'b00, old_data[63:0]));
  check(reader.outcome == OUT_OK, $sformatf("%s_read: home read of line %0h ended with outcome %0d, not data",
                                            name, line, reader.outcome));

  // on the link: two snoops, a SnpCancel of the first, and an answer of the first ahead of
  // its SnpCancelAck
  void'(snoops_of(0, line, t0, snoops));
  check(snoops.size() == 2, $sformatf("%s_scene: %0d snoops of line %0h left bridge 0, 2 expected",
                                      name, snoops.size(), line));
  cancel_sent = 0;
  seq_answer = -1;
  seq_ack = -1;
  op_answer = 0;
  if (snoops.size() > 0) begin
    bit [7:0] tag = snoops[0].msg.tag;
    bit [2:0] gen = snoops[0].msg.gen;
    foreach (link.dir[0].sent_log[k]) begin
      tb_msg m = link.dir[0].sent_log[k].msg;
      if (link.dir[0].sent_log[k].t > t0 && !m.is_dat && m.op == L_SNPCANCEL && m.tag == tag &&
          m.gen == gen)
        cancel_sent = 1;
    end
    foreach (link.dir[1].sent_log[k]) begin
      tb_msg m = link.dir[1].sent_log[k].msg;
      if (link.dir[1].sent_log[k].t <= t0 || m.tag != tag || m.gen != gen) continue;
      if (seq_answer < 0 &&
          ((!m.is_dat && (m.op == L_SNPRESP_I || m.op == L_SNPRESP_S)) ||
           (m.is_dat && (m.op[2:0] == D_SNPDATA_I || m.op[2:0] == D_SNPDATA_S)))) begin
        seq_answer = m.seq;
        op_answer = m.is_dat ? 5'(m.op[2:0]) : m.op;
      end
      if (seq_ack < 0 && !m.is_dat && m.op == L_SNPCANCELACK) seq_ack = m.seq;
    end
    check(cancel_sent, $sformatf("%s_scene: bridge 0 sent no SnpCancel of tag %0d gen %0d", name,
                                 tag, gen));
    check(seq_answer > 0 && seq_ack > 0 && seq_answer < seq_ack && op_answer == want_link, $sformatf(
          "%s_old_answer: bridge 1 sent the cancelled snoop of line %0h (tag %0d gen %0d) answer opcode %02h as message %0d and its SnpCancelAck as message %0d, expected opcode %02h ahead of the SnpCancelAck",
          name, line, tag, gen, op_answer, seq_answer, seq_ack, want_link));
  end

  // one expiry and one late answer, and the link stays up
  drain_log(0);
  check(count_recs(0, C_TIMEOUT) == 1 && count_recs(0, C_LATE) == 1 && log_recs[0].size() == 2,
        $sformatf("%s_records: bridge 0 logged %0d records, %0d timeouts and %0d late responses, expected one of each",
                  name, log_recs[0].size(), count_recs(0, C_TIMEOUT), count_recs(0, C_LATE)));
  check(link_en[0] && link_en[1], $sformatf("%s_link: the link went down", name));
  wait_idle_bounded(5000, name);
  final_checks();
endtask

task automatic run_burst_snoop_test(output bit found);
  found = 1;
  case (test_name)
    "burst_damaged_control": test_burst_damaged_control();
    "snoop_cancel_clean": test_snoop_cancel_clean(0);
    "snoop_cancel_clean_issued": test_snoop_cancel_clean(1);
    default: found = 0;
  endcase
endtask
