// first cycle in which a link enable or the link was low while a waiting snoop was watched
bit behind_watch_on;
longint behind_down_at;

task automatic behind_link_watch();
  while (behind_watch_on) begin
    @(negedge clk);
    if (behind_watch_on && behind_down_at < 0 && !(link_en[0] && link_en[1] && link.up))
      behind_down_at = cycle;
  end
endtask

task automatic behind_drain_logs();
  for (int s = 0; s < 2; s++) log_recs[s].delete();
  fork
    drain_log(0);
    drain_log(1);
  join
endtask

// the first snoop of the victim under another tag than the home snoop's is the
// back-invalidation that waited
function automatic tb_seen behind_snoop(tb_line_t victim, longint t0, int first_tag);
  tb_seen snoops[$];
  void'(snoops_of(0, victim, t0, snoops));
  foreach (snoops[k])
    if (int'(snoops[k].msg.tag) != first_tag) return snoops[k];
  return null;
endfunction

// nothing may expire from the waiting snoop's departure to the cycle by which it would expire
// unanswered. Its timer restarts when it is queued, a cycle or more before it leaves, and a
// snoop-tracker record counts within 5 cycles, so a log read whose access phase is 4 cycles
// after the departure holds every expiry of the wait.
task automatic behind_watch(int r, tb_line_t victim, tb_flit_t far_data, tb_seen behind,
                            int timeout);
  longint t_behind;
  longint t_end;
  longint t_answer;
  int tag;
  int gen;
  int reqs;
  int n_waits;
  int n_snoops;
  int n_cancels;
  bit far_copy;
  bit answer_data;
  bit [4:0] answer_op;
  tb_seen answer;
  bit [31:0] occupancy;
  bit err;
  t_behind = behind.t;
  tag = int'(behind.msg.tag);
  gen = int'(behind.msg.gen);
  t_end = t_behind + longint'(timeout) + 4;
  reqs = sock[0].home.n_bridge_reqs;
  far_copy = rf.state_of(1, 0, victim) != ST_I || rf.state_of(1, 1, victim) != ST_I;
  check(cycle <= t_behind + 3, $sformatf(
        "backinv_behind_setup: round %0d: the waiting snoop was seen %0d cycles after it left",
        r, cycle - t_behind));
  behind_down_at = -1;
  behind_watch_on = 1;
  fork
    behind_link_watch();
  join_none

  // records of the wait
  while (cycle < t_behind + 3) @(negedge clk);
  behind_drain_logs();
  n_waits = 0;
  foreach (log_recs[0][i])
    if (log_recs[0][i].cause == C_TIMEOUT && log_recs[0][i].tag == tag &&
        log_recs[0][i].gen == gen)
      n_waits++;

  // records of the watch
  while (cycle < t_end) @(negedge clk);
  behind_drain_logs();
  apb_read(0, 12'h028, occupancy, err);
  behind_watch_on = 0;

  // link messages of the watch
  n_snoops = 0;
  n_cancels = 0;
  for (int d = 0; d < 2; d++) begin
    foreach (link.dir[d].sent_log[k]) begin
      tb_seen e = link.dir[d].sent_log[k];
      if (e.t < t_behind || e.t > t_end || e.msg.is_dat || e == behind) continue;
      if (d == 0 && (e.msg.op == L_SNPS || e.msg.op == L_SNPU)) n_snoops++;
      if (e.msg.op == L_SNPCANCEL || e.msg.op == L_CANCEL) n_cancels++;
    end
  end

  // the far answer
  answer = answer_seen(0, 8'(tag), 3'(gen));
  t_answer = (answer == null) ? -1 : answer.t;
  answer_data = answer != null && answer.msg.is_dat;
  answer_op = (answer == null) ? 5'd0 : answer.msg.op;

  note($sformatf("backinv_behind round %0d: waiting entry %0d gen %0d logged %0d timeouts before it left at %0d, answered at %0d, watched to %0d",
                 r, tag, gen, n_waits, t_behind, t_answer, t_end));
  check(behind_down_at < 0, $sformatf(
        "backinv_behind_window: round %0d: the link went down at %0d, %0d cycles after the waiting snoop left",
        r, behind_down_at, behind_down_at - t_behind));
  check(n_snoops == 0 && n_cancels == 0, $sformatf(
        "backinv_behind_window: round %0d: %0d more snoops and %0d Cancel or SnpCancel messages left within %0d cycles of the waiting snoop",
        r, n_snoops, n_cancels, t_end - t_behind));
  for (int s = 0; s < 2; s++)
    foreach (log_recs[s][i])
      check(0, $sformatf("backinv_behind_records: round %0d: record within %0d cycles of the waiting snoop: %s",
                         r, t_end - t_behind, log_recs[s][i].str()));
  check(!far_copy, $sformatf(
        "backinv_behind_setup: round %0d: the far socket still holds line %0h when the waiting snoop leaves",
        r, victim));
  check(t_answer >= 0 && !answer_data && answer_op == L_SNPRESP_I, $sformatf(
        "backinv_behind_answer: round %0d: the waiting snoop was answered at %0d with %s opcode %0h, not SnpResp_I",
        r, t_answer, answer_data ? "data" : "header", answer_op));
  check(occupancy[21:16] == 0, $sformatf(
        "backinv_behind_entry: round %0d: %0d snoop-tracker entries live %0d cycles after the waiting snoop left",
        r, occupancy[21:16], t_end - t_behind));
  check(sock[0].home.n_bridge_reqs == reqs, $sformatf(
        "backinv_behind_home_write: round %0d: the home took %0d requests of the bridge within %0d cycles of the waiting snoop",
        r, sock[0].home.n_bridge_reqs - reqs, t_end - t_behind));
  check(sock[0].home.mem.exists(victim) && sock[0].home.mem[victim] == far_data &&
        !(sock[0].home.mem_poison.exists(victim) && sock[0].home.mem_poison[victim] != 0),
        $sformatf("backinv_behind_home_write: round %0d: home of line %0h does not hold the far data %0d cycles after the waiting snoop left",
                  r, victim, t_end - t_behind));
endtask

// the back-invalidation of a far line held E waits for a local-home snoop of that line,
// which missed the filter while the back-invalidation was still at its lookup. The far
// socket's answers are held past the home snoop's resend and released a set number of
// cycles before the resent snoop's timer ends, so the back-invalidation expires while it
// waits and sends its own snoop late in its restarted timer. The far socket answers that
// snoop at once. Until that snoop would have expired unanswered, the link must stay up, and
// no record, further snoop, Cancel or home request may follow it. The home snoop's arrival
// is swept across the back-invalidation's lookup.
task automatic test_snoop_timer_backinv_behind();
  int ticks;
  int period;
  int timeout;
  int sets;
  int lat;
  int n_rounds;
  int n_behind;
  int n_down;
  int margins[3];
  ticks = int'(cfg_timeout[23:16]);
  period = int'(cfg_timeout[15:0]);
  timeout = ticks * period;
  margins = '{28, 34, 40};
  wait_link(200);
  read_filter_sets(0, sets);
  link.dir[0].log_en = 1;
  link.dir[1].log_en = 1;
  link.dir[1].check_credits = 0;
  home_snoop_lat(home_line(0, 'h5e000), lat);
  note($sformatf("snoop_timer_backinv_behind: the home snoops the bridge %0d cycles after a core's read",
                 lat));
  n_rounds = 0;
  n_behind = 0;
  n_down = 0;

  for (int r = 0; r < 24; r++) begin
    tb_line_t lines[$];
    tb_line_t victim;
    tb_line_t far_line;
    tb_flit_t far_data;
    tb_seen snoops[$];
    tb_seen behind;
    tb_op far_read;
    tb_op reader;
    longint t0;
    longint t_far;
    longint t_resend;
    longint t_release;
    longint t_behind;
    longint t_answer;
    int set;
    int first_tag;
    int behind_tag;
    int behind_gen;
    bit data;
    bit up;
    int quiet;
    n_rounds++;

    // a fresh set filled in order, so its first line is the victim
    set = (97 + 53 * r) % sets;
    for (int k = 0; k < 16; k++) begin
      tb_line_t line = set_line(0, sets, set, k + 2);
      lines.push_back(line);
      sock[1].cores[0].queue_op(new_op(OP_RU, line, 0));
      sock[1].cores[0].queue_op(new_op(OP_STORE, line, {32'h5e00 + 32'(r), 32'(k) + 32'h10}));
      wait_idle_bounded(5000, "far socket takes its lines");
    end
    victim = lines[0];
    far_line = set_line(0, sets, set, 18);
    far_data = rf.cur_data(victim);
    behind_drain_logs();
    for (int d = 0; d < 2; d++) begin
      link.dir[d].sent_log.delete();
      link.dir[d].recv_log.delete();
    end

    // the far read that evicts the victim, then the home core's read of the victim
    t0 = cycle;
    hold_far_answers(64'h7fff_ffff_ffff_ffff, 64'h7fff_ffff_ffff_ffff);
    far_read = new_op(OP_RS, far_line, 0);
    sock[1].cores[1].queue_op(far_read);
    t_far = 0;
    for (int n = 0; n < 2000 && t_far == 0; n++) begin
      @(negedge clk);
      t_far = meet_sent_after(1, L_RS, far_line, t0);
    end
    if (t_far == 0) begin
      check(0, $sformatf("backinv_behind_setup: round %0d: the far read never left", r));
      hold_far_answers(0, 0);
      wait_idle_bounded(20000, "backinv_behind setup failure");
      continue;
    end
    while (cycle < t_far + longint'(link_delay + r - lat)) @(negedge clk);
    reader = new_op(OP_RU, victim, 0);
    sock[0].cores[0].queue_op(reader);

    // the first snoop of the victim is resent at its expiry
    t_resend = -1;
    first_tag = -1;
    for (int n = 0; n < 4 * timeout + 2000 && t_resend < 0; n++) begin
      @(negedge clk);
      if (snoops_of(0, victim, t0, snoops) == 0) continue;
      first_tag = int'(snoops[0].msg.tag);
      foreach (snoops[k])
        if (k > 0 && int'(snoops[k].msg.tag) == first_tag && t_resend < 0) t_resend = snoops[k].t;
    end
    if (t_resend < 0) begin
      check(0, $sformatf("backinv_behind_setup: round %0d: the snoop of line %0h was not resent",
                         r, victim));
      hold_far_answers(0, 0);
      wait_idle_bounded(20000, "backinv_behind setup failure");
      continue;
    end

    // every held answer arrives a margin before the resent snoop's timer ends
    t_release = t_resend + longint'(timeout - link_delay - margins[r%3]);
    hold_far_answers(t_release, t_release);

    // the waiting snoop, looked for until the traffic has been idle for 50 cycles
    behind = null;
    quiet = 0;
    for (int n = 0; n < 20050 && behind == null && quiet < 50; n++) begin
      @(negedge clk);
      quiet = all_idle() ? quiet + 1 : 0;
      behind = behind_snoop(victim, t0, first_tag);
    end
    t_behind = -1;
    behind_tag = -1;
    behind_gen = 0;
    if (behind != null) begin
      t_behind = behind.t;
      behind_tag = int'(behind.msg.tag);
      behind_gen = int'(behind.msg.gen);
      behind_watch(r, victim, far_data, behind, timeout);
    end
    wait_idle_bounded(20000, $sformatf("backinv_behind round %0d", r));
    hold_far_answers(0, 0);
    cycles(50);
    t_answer = (t_behind < 0) ? -1 : answer_arrived(0, 8'(behind_tag), 3'(behind_gen), data);
    if (t_behind >= 0) n_behind++;
    note($sformatf("backinv_behind round %0d: resent snoop at %0d, answers released at %0d, %s",
                   r, t_resend, t_release,
                   (t_behind < 0) ? "no second snoop of the victim" :
                   $sformatf("waiting snoop left at %0d (%0d cycles after the resend), answered at %0d",
                             t_behind, t_behind - t_resend, t_answer)));

    up = link_en[0] && link_en[1] && link.up;
    check(up, $sformatf(
          "backinv_behind_link: round %0d: the link went down, the waiting snoop left %0d cycles after the resend and was answered at %0d",
          r, t_behind - t_resend, t_answer));
    if (!up) begin
      n_down++;
      for (int s = 0; s < 2; s++) begin
        log_recs[s].delete();
        drain_log(s);
        foreach (log_recs[s][i]) note($sformatf("backinv_behind round %0d: %s", r, log_recs[s][i].str()));
      end
      bounce_link($sformatf("backinv_behind round %0d", r));
    end
    check(reader.done && reader.outcome == OUT_OK, $sformatf(
          "backinv_behind_read: round %0d: home core's read of line %0h ended with outcome %0d",
          r, victim, reader.outcome));
    check(far_read.done && far_read.outcome == OUT_OK, $sformatf(
          "backinv_behind_far_read: round %0d: far read of line %0h ended with outcome %0d",
          r, far_line, far_read.outcome));
    check(sock[0].home.mem.exists(victim) && sock[0].home.mem[victim] == far_data &&
          !(sock[0].home.mem_poison.exists(victim) && sock[0].home.mem_poison[victim] != 0),
          $sformatf("backinv_behind_home: round %0d: home of line %0h does not hold the far data",
                    r, victim));
  end
  check(n_behind > 0, $sformatf(
        "backinv_behind_setup: no round of %0d made the back-invalidation wait for the home snoop",
        n_rounds));
  note($sformatf("snoop_timer_backinv_behind: %0d rounds, %0d with the back-invalidation behind the home snoop, %0d link downs",
                 n_rounds, n_behind, n_down));
  final_checks();
endtask

task automatic run_snoop_timer_test(output bit found);
  found = 1;
  case (test_name)
    "snoop_timer_backinv_behind":
    fork
      test_snoop_timer_backinv_behind();
    join
    default: found = 0;
  endcase
endtask
