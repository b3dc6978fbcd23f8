// snoops accepted at bridge 0's snoop port, by line
longint snoop_accepted[tb_line_t];

always @(negedge clk) begin
  if (started && rst_n[0] && snp_in_valid[0] && snp_in_ready[0])
    snoop_accepted[tb_line_t'(snp_in_addr[0])] = cycle;
end

// link snoops of one line from bridge d after a cycle, in the order they left
function automatic int snoops_of(int d, tb_line_t line, longint after, ref tb_seen found[$]);
  found.delete();
  foreach (link.dir[d].sent_log[k]) begin
    tb_msg m = link.dir[d].sent_log[k].msg;
    if (m.is_dat || (m.op != L_SNPS && m.op != L_SNPU)) continue;
    if (link.dir[d].sent_log[k].t > after && (line == '1 || m.addr == line))
      found.push_back(link.dir[d].sent_log[k]);
  end
  return found.size();
endfunction

// cycle in which an answer to snoop tag and generation reached bridge 1-d, -1 when none did
function automatic tb_seen answer_seen(int d, bit [7:0] tag, bit [2:0] gen);
  foreach (link.dir[1-d].recv_log[k]) begin
    tb_msg m = link.dir[1-d].recv_log[k].msg;
    if (m.tag != tag || m.gen != gen) continue;
    if ((m.is_dat && m.op[2:0] >= D_SNPDATA_I) ||
        (!m.is_dat && (m.op == L_SNPRESP_I || m.op == L_SNPRESP_S)))
      return link.dir[1-d].recv_log[k];
  end
  return null;
endfunction

function automatic longint answer_arrived(int d, bit [7:0] tag, bit [2:0] gen, output bit data);
  tb_seen answer = answer_seen(d, tag, gen);
  data = answer != null && answer.msg.is_dat;
  return (answer == null) ? -1 : answer.t;
endfunction

task automatic wait_first_snoop(int d, tb_line_t line, longint after, int n, ref tb_seen found[$]);
  longint t0 = cycle;
  while (snoops_of(d, line, after, found) == 0 && cycle - t0 < n) @(negedge clk);
endtask

// bridge 1's responses and data wait in the link until the given cycles, including those
// already waiting
function automatic void hold_far_answers(longint data_until, longint rsp_until);
  link.dir[1].hold_until[2] = rsp_until;
  link.dir[1].hold_until[3] = data_until;
  foreach (link.dir[1].hold_q[k])
    link.dir[1].hold_q[k].t_release = (link.dir[1].hold_q[k].cls() == 3) ? data_until : rsp_until;
endfunction

// far lines of home 0 taken E and written by socket 1, one core per line
task automatic take_far_dirty(ref tb_line_t lines[$], input bit [31:0] tag);
  foreach (lines[k]) sock[1].cores[k % 2].queue_op(new_op(OP_RU, lines[k], 0));
  foreach (lines[k])
    sock[1].cores[k % 2].queue_op(new_op(OP_STORE, lines[k], {tag, 32'(k) + 32'h10}));
  wait_idle_bounded(20000, "far socket takes its lines");
endtask

// the far socket answers the first snoop of a line late: kind 0 is a back-invalidation,
// 1 a snoop before read and 2 a local-home snoop, which a second home snoop then meets
task automatic test_late_snoop_data(int kind);
  string name;
  int sets;
  int lo;
  int hi;
  int step;
  int rsp_extra;
  int resend_at;
  int n_early;
  int n_unsent;
  int n_used;
  int n_rounds;
  int min_gap;
  int max_gap;
  int n_cancelled;
  bit by_cache;
  by_cache = $test$plusargs("late_cache");
  name = (kind == 0) ? "late_backinv" : (kind == 1) ? "late_before_read" : "late_home";
  if (by_cache) name = {name, "_cache"};
  if (!$value$plusargs("late_lo=%d", lo)) lo = -40;
  if (!$value$plusargs("late_hi=%d", hi)) hi = 40;
  if (!$value$plusargs("late_step=%d", step)) step = 2;
  rsp_extra = (kind == 2) ? 60 : 0;
  wait_link(200);
  read_filter_sets(0, sets);

  rf.strict_outcomes = 1;
  link.dir[0].log_en = 1;
  link.dir[1].log_en = 1;
  link.dir[1].check_credits = 0;
  start_cover();
  n_early = 0;
  n_cancelled = 0;
  n_unsent = 0;
  n_used = 0;
  n_rounds = 0;
  min_gap = 1 << 30;
  max_gap = -(1 << 30);
  resend_at = -1;

  // the first round only measures when the resent snoop leaves
  for (int offset = lo - step; offset <= hi; offset += step) begin
    tb_line_t lines[$];
    tb_line_t line;
    tb_seen snoops[$];
    longint t0;
    longint t_first;
    longint release_at;
    longint t_data;
    longint t_resend_answer;
    bit data;
    bit calibrate;
    int late0;
    int late;
    int n_snoops;
    int round;
    tb_op after;
    round = n_rounds;
    calibrate = (round == 0);
    n_rounds++;

    // the far socket holds a whole set dirty, or one line
    if (kind == 0) begin
      int set = (17 + 29 * round) % sets;
      for (int k = 0; k < 16; k++) lines.push_back(set_line(0, sets, set, k));
    end else begin
      lines.push_back(home_line(0, tb_line_t'('h48000 + 'h40 * round + kind * 'h8000)));
    end
    take_far_dirty(lines, 32'(round));
    drain_log(0);
    drain_log(1);
    late0 = count_recs(0, C_LATE);
    home_writebacks.delete();
    for (int d = 0; d < 2; d++) begin
      link.dir[d].sent_log.delete();
      link.dir[d].recv_log.delete();
    end
    t0 = cycle;
    hold_far_answers(64'h7fff_ffff_ffff_ffff, 64'h7fff_ffff_ffff_ffff);
    case (kind)
      0: sock[1].cores[1].queue_op(new_op(OP_RS, set_line(0, sets, (17 + 29 * round) % sets, 16),
                                          0));
      1: sock[1].cores[1].queue_op(new_op(OP_RS, lines[0], 0));
      default: sock[0].cores[0].queue_op(new_op(OP_RU, lines[0], 0));
    endcase
    wait_first_snoop(0, '1, t0, 2000, snoops);
    if (snoops.size() == 0) begin
      check(0, $sformatf("%s offset %0d: bridge 0 sent no snoop", name, offset));
      hold_far_answers(0, 0);
      break;
    end
    t_first = snoops[0].t;
    line = snoops[0].msg.addr;
    release_at = calibrate ? t_first + 3 * timeout_cycles() / 2 :
        t_first + longint'(resend_at) + longint'(offset);
    hold_far_answers(release_at, release_at + longint'(rsp_extra));

    // with a slow far cache the data is late before it leaves the far bridge, and the offset
    // is counted from the arrival of the resent snoop there
    if (by_cache && !calibrate) begin
      hold_far_answers(0, 0);
      sock[1].snoop_lat = resend_at + offset;
      release_at = t_first + longint'(link_delay + resend_at + offset);
      fork
        automatic int taken = sock[1].n_far_snoops;
        automatic longint give_up = release_at;
        begin
          while (sock[1].n_far_snoops == taken && cycle < give_up) @(negedge clk);
          sock[1].snoop_lat = 2;
        end
      join_none
    end

    // a second home snoop of the line, once the late data has had time to answer the first
    if (kind == 2) begin
      while (cycle < release_at + longint'(link_delay) + 4) @(negedge clk);
      sock[0].home.snoop_all_pct = 100;
      sock[0].cores[1].queue_op(new_op(OP_RU, line, 0));
    end
    wait_idle_bounded(4 * timeout_cycles(), $sformatf("%s offset %0d", name, offset));

    // the far read of a back-invalidation ends before its victim's snoop does
    while (cycle < release_at + longint'(rsp_extra + 4 * link_delay + 100)) @(negedge clk);
    sock[0].home.snoop_all_pct = 0;
    sock[1].snoop_lat = 2;
    hold_far_answers(0, 0);

    // how the late data met the resent snoop
    n_snoops = snoops_of(0, line, t0, snoops);
    check(n_snoops >= 1 && n_snoops <= ((kind == 2) ? 3 : 2), $sformatf(
          "%s offset %0d: %0d snoops of line %0h", name, offset, n_snoops, line));
    t_data = answer_arrived(0, snoops[0].msg.tag, snoops[0].msg.gen, data);
    if (by_cache && (t_data < 0 || !data)) begin
      n_cancelled++;
      t_data = 64'h7fff_ffff_ffff_ffff;
    end else begin
      check(t_data >= 0 && data, $sformatf("%s offset %0d: the first snoop's data never arrived",
                                           name, offset));
    end
    drain_log(0);
    drain_log(1);
    late = count_recs(0, C_LATE) - late0;
    check(late <= 1, $sformatf("%s offset %0d: %0d late responses logged", name, offset, late));
    if (calibrate) begin
      check(n_snoops >= 2, $sformatf("%s: no resent snoop with the answer held past the timeout",
                                     name));
      if (n_snoops < 2) break;
      resend_at = int'(snoops[1].t - t_first);
      note($sformatf("%s: snoop resent %0d cycles after the first", name, resend_at));
    end else if (t_data == 64'h7fff_ffff_ffff_ffff) begin
      note($sformatf("%s offset %0d: the first snoop was never answered on the link", name,
                     offset));
    end else if (n_snoops >= 2 && snoops[1].t < t_data) begin
      bit resent_data;
      check(late == 1, $sformatf("%s offset %0d: late data after the resent snoop logged %0d times",
                                 name, offset, late));
      t_resend_answer = answer_arrived(0, snoops[1].msg.tag, snoops[1].msg.gen, resent_data);
      if (t_resend_answer < 0 || t_resend_answer > t_data) begin
        n_used++;
        if (int'(t_data - snoops[1].t) < min_gap) min_gap = int'(t_data - snoops[1].t);
        if (int'(t_data - snoops[1].t) > max_gap) max_gap = int'(t_data - snoops[1].t);
      end
    end else if (late == 1) begin
      n_unsent++;
    end else begin
      n_early++;
    end
    check(link_en[0] && link_en[1], $sformatf("%s offset %0d: the link went down", name, offset));

    // one write of the far data at the home, and the home hands it out again
    if (kind != 2) begin
      int n = home_writebacks.exists(line) ? home_writebacks[line] : 0;
      check(n == 1, $sformatf("%s offset %0d: line %0h written %0d times at its home", name,
                              offset, line, n));
      check(sock[0].home.mem.exists(line) && sock[0].home.mem[line] == rf.cur_data(line) &&
            !(sock[0].home.mem_poison.exists(line) && sock[0].home.mem_poison[line] != 0),
            $sformatf("%s offset %0d: home of line %0h does not hold the far data", name, offset,
                      line));
    end
    after = new_op(OP_RS, line, 0);
    sock[0].cores[(kind == 2) ? 0 : 1].queue_op(after);
    wait_done(after, 4 * timeout_cycles(), $sformatf("%s offset %0d read back", name, offset));
    check(after.outcome == OUT_OK || after.outcome == OUT_HIT, $sformatf("%s offset %0d: read back ended with outcome %0d",
                                             name, offset, after.outcome));
    for (int s = 0; s < 2; s++)
      foreach (log_recs[s][i])
        check(s == 0 && (log_recs[s][i].cause == C_LATE || log_recs[s][i].cause == C_TIMEOUT),
              $sformatf("%s offset %0d: bridge %0d logged %s", name, offset, s,
                        log_recs[s][i].str()));
    for (int s = 0; s < 2; s++) log_recs[s].delete();
  end

  $display("%s: %0d rounds, late data before the timeout %0d, before the resent snoop left %0d, while the resent snoop was out %0d (%0d to %0d cycles after it left), never sent %0d",
           name, n_rounds - 1, n_early, n_unsent, n_used, min_gap, max_gap, n_cancelled);
  check(n_used > 0, $sformatf("%s: no round had the late data meet the resent snoop", name));
  cov.print();
  final_checks();
endtask

// a local-home snoop of a back-invalidated line swept across the cycles in which the
// back-invalidation ends, while home snoops of other lines keep taking snoop-tracker entries
task automatic test_join_at_free();
  int sets;
  int lo;
  int hi;
  int n_rounds;
  int n_joined;
  int n_after;
  int min_gap;
  int max_gap;
  if (!$value$plusargs("join_lo=%d", lo)) lo = 0;
  if (!$value$plusargs("join_hi=%d", hi)) hi = 48;
  wait_link(200);
  read_filter_sets(0, sets);
  rf.strict_outcomes = 1;
  link.dir[0].log_en = 1;
  link.dir[1].log_en = 1;
  link.dir[1].check_credits = 0;
  start_cover();
  n_rounds = 0;
  n_joined = 0;
  n_after = 0;
  min_gap = 1 << 30;
  max_gap = -(1 << 30);

  for (int offset = lo; offset <= hi; offset++) begin
    int set = (5 + 37 * n_rounds) % sets;
    tb_line_t lines[$];
    tb_line_t shared[$];
    tb_line_t victim;
    tb_seen snoops[$];
    longint t0;
    longint t_first;
    longint release_at;
    longint t_answer;
    longint t_join;
    bit data;
    int writes;
    tb_op joiner;
    tb_op after;
    n_rounds++;

    // a full set held dirty and eight lines held shared by the far socket
    for (int k = 0; k < 16; k++) lines.push_back(set_line(0, sets, set, k));
    take_far_dirty(lines, 32'(offset) | 32'h100);
    for (int k = 0; k < 8; k++) begin
      shared.push_back(set_line(0, sets, (set + sets / 2 + k) % sets, 20 + n_rounds));
      sock[1].cores[k % 2].queue_op(new_op(OP_RS, shared[k], 0));
    end
    wait_idle_bounded(20000, "shared lines taken");
    home_writebacks.delete();
    for (int d = 0; d < 2; d++) begin
      link.dir[d].sent_log.delete();
      link.dir[d].recv_log.delete();
    end

    // the answer of the back-invalidation is held a fixed time, so its end is known
    t0 = cycle;
    hold_far_answers(64'h7fff_ffff_ffff_ffff, 64'h7fff_ffff_ffff_ffff);
    sock[1].cores[1].queue_op(new_op(OP_RS, set_line(0, sets, set, 16), 0));
    wait_first_snoop(0, '1, t0, 2000, snoops);
    if (snoops.size() == 0) begin
      check(0, $sformatf("join offset %0d: no back-invalidation", offset));
      hold_far_answers(0, 0);
      break;
    end
    t_first = snoops[0].t;
    victim = snoops[0].msg.addr;
    release_at = t_first + 100;
    hold_far_answers(release_at, release_at);

    // home snoops that need snoop-tracker entries from just before the end onwards
    while (cycle < release_at + longint'(link_delay) - 4) @(negedge clk);
    fork
      begin
        for (int k = 0; k < 8; k++) begin
          sock[0].cores[0].queue_op(new_op(OP_RU, shared[k], 0));
          cycles(3);
        end
      end
    join_none
    while (cycle < release_at + longint'(link_delay) - 4 + longint'(offset)) @(negedge clk);
    // the home snoops the bridge even once it has taken the back-invalidation's write
    sock[0].home.snoop_all_pct = 100;
    joiner = force_issue(0, 1, OP_RU, victim);
    wait_idle_bounded(4 * timeout_cycles(), $sformatf("join offset %0d", offset));
    sock[0].home.snoop_all_pct = 0;
    hold_far_answers(0, 0);

    t_answer = answer_arrived(0, snoops[0].msg.tag, snoops[0].msg.gen, data);
    t_join = snoop_accepted.exists(victim) ? snoop_accepted[victim] : -1;
    writes = home_writebacks.exists(victim) ? home_writebacks[victim] : 0;
    check(t_answer >= 0 && data, $sformatf("join offset %0d: no data answered the back-invalidation",
                                           offset));
    check(t_join > t0, $sformatf("join offset %0d: the home never snooped line %0h", offset,
                                 victim));
    check(writes <= 1, $sformatf("join offset %0d: line %0h written %0d times at its home", offset,
                                 victim, writes));
    if (writes == 0) n_joined++;
    else n_after++;
    if (int'(t_join - t_answer) < min_gap) min_gap = int'(t_join - t_answer);
    if (int'(t_join - t_answer) > max_gap) max_gap = int'(t_join - t_answer);
    check(joiner.done && joiner.outcome == OUT_OK, $sformatf(
          "join offset %0d: ReadUnique of line %0h ended with outcome %0d", offset, victim,
          joiner.outcome));

    // the other core reads the far data back
    after = new_op(OP_RS, victim, 0);
    sock[0].cores[0].queue_op(after);
    wait_done(after, 4 * timeout_cycles(), $sformatf("join offset %0d read back", offset));
    check(after.outcome == OUT_OK, $sformatf("join offset %0d: read back ended with outcome %0d",
                                             offset, after.outcome));
  end

  $display("join_at_free: %0d rounds, home snoop accepted %0d to %0d cycles after the back-invalidation's data arrived, %0d joined, %0d after the write",
           n_rounds, min_gap, max_gap, n_joined, n_after);
  check(n_joined > 0 && n_after > 0, "the sweep did not reach both sides of the end");
  drain_log(0);
  drain_log(1);
  check(log_recs[0].size() == 0 && log_recs[1].size() == 0, $sformatf(
        "records in fault-free traffic: s0 %0d, s1 %0d", log_recs[0].size(), log_recs[1].size()));
  cov.print();
  final_checks();
endtask

// the far socket repeats a live request and a live snoop under the same tag and generation
task automatic test_dup_far_tag();
  tb_line_t held;
  tb_op read;
  tb_op snooper;
  int n;
  wait_link(200);
  rf.strict_outcomes = 1;
  link.dir[0].log_en = 1;
  link.dir[1].log_en = 1;
  link.dir[1].check_credits = 0;
  start_cover();

  // far request of a home-0 line, sent twice
  link.dir[1].dup_n[0] = 1;
  read = new_op(OP_RS, home_line(0, 'h7a000), 0);
  sock[1].cores[0].queue_op(read);
  wait_idle_bounded(5000, "duplicated far read");

  // far snoop of a home-1 line that socket 0 holds, sent twice
  held = home_line(1, 'h7a100);
  sock[0].cores[0].queue_op(new_op(OP_RS, held, 0));
  wait_idle_bounded(5000, "shared copy taken");
  link.dir[1].dup_n[1] = 1;
  snooper = new_op(OP_RU, held, 0);
  sock[1].cores[1].queue_op(snooper);
  wait_idle_bounded(5000, "duplicated far snoop");
  check(read.outcome == OUT_OK && snooper.outcome == OUT_OK, $sformatf(
        "outcomes %0d and %0d with duplicated far messages", read.outcome, snooper.outcome));

  cycles(200);
  drain_log(0);
  drain_log(1);
  n = count_recs(0, C_DUP_FAR_TAG);
  check(n == 2, $sformatf("bridge 0 logged %0d duplicate far tags, expected 2", n));
  foreach (log_recs[0][i])
    check(log_recs[0][i].cause == C_DUP_FAR_TAG, $sformatf("bridge 0 logged %s",
                                                           log_recs[0][i].str()));
  print_cause_counts(1);
  cov.print();
  final_checks();
endtask

// requests accepted while link enable is set and the link stays down time out in the send
// queue and behind each other, and then software takes the link down
task automatic test_linkdown_unsent();
  tb_op ops[$];
  tb_op after;
  bit ok;
  longint t0;
  int timeout;
  timeout = timeout_cycles();
  wait_link(200);
  link.force_down = 1;
  for (int s = 0; s < 2; s++)
    poll_reg(s, 12'h020, 32'h6, 32'h4, 20000, "drain ends quiesced", ok);
  apb_write(0, 12'h000, 32'h1);
  cycles(20);
  check(link_en[0], "bridge 0 link enable low after software set it");

  // a read and a ReadUnique of each line, the second waiting on the first
  for (int k = 0; k < 4; k++) begin
    tb_line_t line = home_line(1, 'h7c000 + tb_line_t'(k));
    ops.push_back(force_issue(0, 0, OP_RS, line));
    ops.push_back(force_issue(0, 1, OP_RU, line));
  end
  foreach (ops[k]) ops[k].expect_err = 1;
  t0 = cycle;
  while (cycle - t0 < 3 * timeout && link_en[0]) begin
    bit all_done = 1;
    foreach (ops[k]) if (!ops[k].done) all_done = 0;
    if (all_done) break;
    @(negedge clk);
  end
  cycles(20);
  $display("linkdown_unsent: %0d requests answered %0d cycles after they were issued, link enable %0d",
           ops.size(), cycle - t0, link_en[0]);
  if (link_en[0]) apb_write(0, 12'h000, 32'h0);
  poll_reg(0, 12'h020, 32'h6, 32'h4, 20000, "drain after the unsent requests ends quiesced", ok);
  foreach (ops[k])
    check(ops[k].done && ops[k].outcome == OUT_ERR, $sformatf(
          "request %0d on line %0h held while the link was down ended with outcome %0d", k,
          ops[k].line, ops[k].outcome));
  drain_log(0);
  drain_log(1);
  print_cause_counts(0);

  link.force_down = 0;
  enable_link(0);
  enable_link(1);
  wait_link(200);
  after = new_op(OP_RS, home_line(1, 'h7c000), 0);
  sock[0].cores[0].queue_op(after);
  wait_done(after, 3 * timeout, "read after the link came up");
  check(after.outcome == OUT_OK, $sformatf("read after the link came up ended with outcome %0d",
                                           after.outcome));
  final_checks();
endtask

// far WriteBacks of one set, far WriteBacks that race home snoops, and far reads in the same
// bank, with link down swept one cycle at a time across their ends at the home bridge
task automatic test_linkdown_sweep_remove();
  int sets;
  int lo;
  int hi;
  int round;
  if (!$value$plusargs("sweep_lo=%d", lo)) lo = 30;
  if (!$value$plusargs("sweep_hi=%d", hi)) hi = 130;
  wait_link(200);
  read_filter_sets(0, sets);
  round = 0;
  for (int offset = lo; offset <= hi; offset++) begin
    int set = (9 + 41 * round) % sets;
    tb_line_t lines[$];
    tb_line_t raced[$];
    for (int k = 0; k < 12; k++) lines.push_back(set_line(0, sets, set, k));
    for (int k = 0; k < 4; k++)
      raced.push_back(set_line(0, sets, (set + sets / 2) % sets, k));
    take_far_dirty(lines, 32'(round) | 32'h200);
    take_far_dirty(raced, 32'(round) | 32'h300);

    foreach (lines[k]) sock[1].cores[k % 2].queue_op(new_op(OP_WB, lines[k], 0));
    foreach (raced[k]) begin
      sock[1].cores[k % 2].queue_op(new_op(OP_WB, raced[k], 0));
      sock[0].cores[k % 2].queue_op(new_op(OP_RU, raced[k], 0));
    end
    for (int k = 0; k < 6; k++)
      sock[1].cores[k % 2].queue_op(new_op(OP_RS, set_line(0, sets, (set + 8 * (k + 1)) % sets,
                                                           40 + round), 0));
    cycles(offset);
    bounce_link($sformatf("remove sweep at offset %0d", offset));
    round++;
  end
  final_checks();
endtask

// a read answered after its timeout while it waits behind a read whose data the fabric
// holds, and a WriteBack whose CompDBID is lost, each at the start of a drain
task automatic test_linkdown_held_delivery();
  tb_line_t line;
  tb_line_t lines[$];
  tb_op first;
  tb_op second;
  tb_op wb;
  longint t0;
  int timeout;
  timeout = timeout_cycles();
  wait_link(200);

  line = home_line(1, 'h7d000);
  sock[0].hold_dat_out = 1;
  first = force_issue(0, 0, OP_RS, line);
  cycles(5);
  second = force_issue(0, 1, OP_RS, line);
  second.expect_err = 1;
  wait_done(second, 3 * timeout, "read behind a held delivery");
  check(second.outcome == OUT_ERR, $sformatf("read behind a held delivery ended with outcome %0d",
                                             second.outcome));
  cycles(50);
  note("link down with a read answered while it waits behind a held delivery");
  link.force_down = 1;
  cycles(30);
  sock[0].hold_dat_out = 0;
  wait_done(first, 2000, "read whose data the fabric held");
  check(first.outcome == OUT_OK, $sformatf("read whose data the fabric held ended with outcome %0d",
                                           first.outcome));
  bounce_link("held delivery");

  take_dirty(0, 1, 'h7d100, 1, lines);
  link.dir[1].drop_n[2] = 1;
  link.dir[1].check_credits = 0;
  wb = new_op(OP_WB, lines[0], 0);
  wb.expect_err = 1;
  sock[0].cores[0].queue_op(wb);
  t0 = cycle;
  while (link_en[0] && cycle - t0 < 3 * timeout) @(negedge clk);
  check(!link_en[0], "bridge 0 kept the link up after a WriteBack on the link timed out");
  link.dir[1].check_credits = 1;
  bounce_link("lost CompDBID");
  drain_log(0);
  drain_log(1);
  print_cause_counts(0);
  final_checks();
endtask

// the requester holds back the WriteData of a WriteBack given CompDBID through one drain, and
// the link goes down again while the same requester holds the data of a second WriteBack
task automatic test_linkdown_write_data_twice();
  tb_line_t lines[$];
  bit [7:0] tag;
  bit [2:0] gen;
  longint t;
  bit ok;
  bit [31:0] status;
  tb_op wb;
  wait_link(200);
  link.dir[1].log_en = 1;

  // the first drain flushes every remote line, so each round takes its own line after it
  for (int round = 0; round < 2; round++) begin
    take_dirty(0, 1, 'h7d200 + tb_line_t'(round), 1, lines);
    link.dir[1].sent_log.delete();
    wb = new_op(OP_WB, lines[0], 0);
    sock[0].cores[0].queue_op(wb);
    wait_sent(1, L_COMPDBID, '0, 1000, tag, gen, t);
    check(t != 0, $sformatf("CompDBID of WriteBack %0d never left the home bridge", round));
    sock[0].bp_in = 100;
    cycles(100);
    note($sformatf("link down %0d with WriteData held by the requester", round));
    link.force_down = 1;

    // the drain must not end while the data is held
    cycles(1000);
    rd(0, 12'h020, status);
    check(status[2] == 0, $sformatf(
          "link down %0d: bridge 0 quiesced with the WriteData of a WriteBack given CompDBID held",
          round));
    sock[0].bp_in = 0;
    wait_done(wb, 3000, $sformatf("WriteBack %0d whose data was held", round));
    for (int s = 0; s < 2; s++)
      poll_reg(s, 12'h020, 32'h6, 32'h4, 5000, $sformatf("drain %0d ends quiesced", round), ok);
    link.force_down = 0;
    enable_link(0);
    enable_link(1);
    wait_link(100);
  end

  bounce_link("write data twice");
  final_checks();
endtask

// responses bridge 1 gives its own cores
typedef struct {
  longint t;
  bit [9:0] id;
  bit [2:0] opcode;
} tb_core_rsp;

tb_core_rsp core_rsp_log[$];

always @(negedge clk) begin
  if (started && rst_n[1] && rsp_out_valid[1] && rsp_out_ready[1])
    core_rsp_log.push_back('{cycle, rsp_out_id[1], 3'(rsp_out_opcode[1])});
end

// a far core's WriteBack waits on its lookup behind the other core's ReadUnique of the line,
// whose snoop takes the data, so the WriteBack must end with Comp and never reach the link
task automatic test_wb_taken_unsent();
  tb_line_t line = case_line(64'h40);
  tb_seen snoops[$];
  tb_op read;
  tb_op writeback;
  tb_op last;
  longint t0;
  longint t_answer;
  int n_comp;
  int n_other;
  bit data;
  wait_link(200);
  link.dir[0].log_en = 1;
  link.dir[1].log_en = 1;

  // core 1 of the far socket owns the line dirty
  sock[1].cores[1].queue_op(new_op(OP_RU, line, 0));
  wait_idle_bounded(20000, "far core takes the line");
  sock[1].cores[1].queue_op(new_op(OP_STORE, line, 64'hc1));
  wait_idle_bounded(20000, "far core writes the line");
  for (int d = 0; d < 2; d++) begin
    link.dir[d].sent_log.delete();
    link.dir[d].recv_log.delete();
  end
  core_rsp_log.delete();
  t0 = cycle;

  // ReadUnique from core 0, then the WriteBack from core 1
  read = new_op(OP_RU, line, 0);
  writeback = new_op(OP_WB, line, 0);
  sock[1].cores[0].queue_op(read);
  sock[1].cores[1].queue_op(writeback);
  wait_idle_bounded(20000, "ReadUnique and WriteBack end");

  // the scene must have arisen
  check(snoops_of(0, line, t0, snoops) == 1, $sformatf(
        "home bridge sent %0d link snoops of line %0h, expected one", snoops.size(), line));
  t_answer = -1;
  data = 0;
  if (snoops.size() > 0) t_answer = answer_arrived(0, snoops[0].msg.tag, snoops[0].msg.gen, data);
  check(t_answer >= 0 && data, $sformatf(
        "snoop of line %0h was not answered with data (answer at cycle %0d, data %0d)", line,
        t_answer, data));
  check(writeback.done && writeback.t_accept < t_answer, $sformatf(
        "WriteBack of line %0h accepted at cycle %0d, not before the snoop answer at cycle %0d",
        line, writeback.t_accept, t_answer));

  // no WriteBack on the link, and Comp to the core
  check(count_sent(1, L_WB, line, t0) == 0, $sformatf(
        "requester bridge sent a WriteBack of line %0h at cycle %0d after the snoop took its data",
        line, first_sent(1, L_WB, line, t0)));
  n_comp = 0;
  n_other = 0;
  foreach (core_rsp_log[k]) begin
    if (core_rsp_log[k].id != {1'b1, writeback.tag}) continue;
    if (core_rsp_log[k].t < writeback.t_issue || core_rsp_log[k].t > writeback.t_done) continue;
    if (core_rsp_log[k].opcode == R_COMP) n_comp++;
    else n_other++;
  end
  check(writeback.outcome == OUT_OK && n_comp == 1 && n_other == 0, $sformatf(
        "WriteBack of line %0h ended with outcome %0d after %0d Comp and %0d other responses",
        line, writeback.outcome, n_comp, n_other));
  check(read.outcome == OUT_OK, $sformatf("ReadUnique of line %0h ended with outcome %0d", line,
                                          read.outcome));
  note($sformatf("snoop answered with data at cycle %0d, WriteBack accepted at cycle %0d",
                 t_answer, writeback.t_accept));

  // the new owner's value reaches the home socket
  sock[1].cores[0].queue_op(new_op(OP_STORE, line, 64'hc2));
  wait_idle_bounded(20000, "new owner writes the line");
  last = new_op(OP_RS, line, 0);
  sock[0].cores[0].queue_op(last);
  wait_idle_bounded(20000, "home core reads the line");
  check(last.outcome == OUT_OK, $sformatf("home read of line %0h ended with outcome %0d", line,
                                          last.outcome));
  final_checks();
endtask

task automatic run_late_test(output bit found);
  found = 1;
  case (test_name)
    "late_backinv": test_late_snoop_data(0);
    "late_before_read": test_late_snoop_data(1);
    "late_home": test_late_snoop_data(2);
    "join_at_free": test_join_at_free();
    "dup_far_tag": test_dup_far_tag();
    "linkdown_unsent": test_linkdown_unsent();
    "linkdown_sweep_remove": test_linkdown_sweep_remove();
    "linkdown_held_delivery": test_linkdown_held_delivery();
    "linkdown_write_data_twice": test_linkdown_write_data_twice();
    "wb_taken_unsent": test_wb_taken_unsent();
    default: found = 0;
  endcase
endtask
