int race_lines;
int race_queue;
int race_pct;
longint race_max_out[2];
longint race_max_in[2];
longint race_ops;
bit race_poll;
int race_bp;
bit race_stall;
bit race_quiesce;
bit race_one_set;
int race_pair_wb;
int race_hold;
bit race_quiet[2];
int race_far_late;
int race_dup_tags;
bit race_far_linkdown;
bit race_no_wb;
bit race_no_wb_home[2];

// every fall of i_link_up at each bridge, with that bridge's link enable at the fall
longint race_fall_t[2][$];
bit race_fall_en[2][$];
bit race_link_seen_up[2];

// ErrResp answers to far WriteBacks, at the fabric response port
longint race_wb_err_t[2][$];
tb_op race_wb_err_op[2][$];

// hot lines of one home, in three groups: sharing all low 20 bits, sharing only the filter
// set, and in distinct sets (with race_one_set, only the first two)
function automatic tb_line_t race_line(int h, int k);
  tb_line_t base = gen_base[h] | tb_line_t'(46'h0_0000_0155);
  if (race_one_set)
    return base | ((k % 2 == 0) ? tb_line_t'(k / 2 + 1) << 20 : tb_line_t'(k / 2 + 1) << 11);
  case (k % 3)
    0: return base | (tb_line_t'(k / 3 + 1) << 20);
    1: return base | (tb_line_t'(k / 3 + 1) << 11);
    default: return gen_base[h] | tb_line_t'(46'h0_0008_0000) | tb_line_t'(k * 33 + 7);
  endcase
endfunction

// a read that also writes back another line of its filter set held E, as a cache replacing a
// victim would
function automatic void race_pair_writeback(tb_core core, tb_line_t line);
  int h = home_of(line);
  tb_line_t held[$];
  tb_op op;
  for (int k = 0; k < race_lines; k++) begin
    tb_line_t other = race_line(h, k);
    if (other != line && core.state(other) == ST_E && cov.set_of(other) == cov.set_of(line))
      held.push_back(other);
  end
  if (held.size() == 0) return;
  op = new();
  op.kind = OP_WB;
  op.line = held[rnd_range(held.size())];
  op.value = 0;
  core.queue_op(op);
  race_ops++;
endfunction

function automatic void race_ops_of(int s);
  for (int c = 0; c < 2; c++) begin
    tb_core core = sock[s].cores[c];
    tb_line_t line;
    int r;
    int kind;
    tb_op op;
    if (race_quiet[s]) continue;
    if (!chance(race_pct)) continue;
    if (core.pend_q.size() + core.out_ops.size() >= race_queue) continue;
    line = race_line(rnd_range(2), rnd_range(race_lines));
    r = rnd_range(100);
    case (core.state(line))
      ST_I: kind = (r < 50) ? OP_RS : OP_RU;
      ST_S: kind = (r < 30) ? OP_RU : (r < 55) ? OP_EV : (r < 75) ? OP_DROP : OP_RS;
      ST_E: kind = (r < 45) ? OP_STORE : (r < 75) ? OP_WB : (r < 85) ? OP_EV : OP_RU;
      default: kind = (r < 50) ? OP_RS : OP_STORE;
    endcase

    // a WriteBack whose CompDBID comes back past the timeout takes the link down, so none
    // crosses the link while either direction may be held
    if (kind == OP_WB && home_of(line) != s &&
        (race_far_linkdown ? race_no_wb_home[home_of(line)] : race_no_wb))
      kind = OP_STORE;
    op = new();
    op.kind = kind;
    op.line = line;
    op.value = {32'(s * 2 + c), 32'(rnd())};
    core.queue_op(op);
    race_ops++;
    if (race_pair_wb > 0 && home_of(line) != s && (kind == OP_RS || kind == OP_RU) &&
        chance(race_pair_wb))
      race_pair_writeback(core, line);
  end
endfunction

// every cycle: link messages and fabric handshakes into the cover monitor
function automatic void cover_step();
  for (int b = 0; b < 2; b++) begin
    if (race_link_seen_up[b] && !link_up[b]) begin
      race_fall_t[b].push_back(cycle);
      race_fall_en[b].push_back(link_en[b]);
    end
    race_link_seen_up[b] = link_up[b];
  end
  for (int b = 0; b < 2; b++) begin
    while (link.dir[b].departed.size() > 0) begin
      tb_msg m = link.dir[b].departed.pop_front();
      cov.departed(b, m);
    end
    if (!rst_n[b]) continue;
    if (req_in_valid[b] && req_in_ready[b])
      cov.req_in(b, req_in_opcode[b], req_in_id[b], req_in_addr[b]);

    // a home answer and a snoop of its line in one cycle: the home answered first, because it
    // serializes the line
    if (rsp_in_valid[b] && rsp_in_ready[b])
      cov.rsp_in(b, rsp_in_opcode[b], rsp_in_id[b], rsp_in_idx[b]);
    if (rsp_out_valid[b] && rsp_out_ready[b] && rsp_out_opcode[b] == R_ERR) begin
      tb_core core = sock[b].cores[rsp_out_id[b][9]];
      int tag = int'(rsp_out_id[b][8:0]);
      if (core.out_ops.exists(tag) && core.out_ops[tag].remote &&
          core.out_ops[tag].sent == int'(F_WB)) begin
        race_wb_err_t[b].push_back(cycle);
        race_wb_err_op[b].push_back(core.out_ops[tag]);
      end
    end
    if (dat_in_valid[b] && dat_in_ready[b]) cov.dat_in(b, dat_in_opcode[b], dat_in_id[b]);
    if (snp_in_valid[b] && snp_in_ready[b]) cov.snp_in(b, snp_in_id[b], snp_in_addr[b]);

    if (req_out_valid[b] && req_out_ready[b])
      cov.req_out(b, req_out_opcode[b], req_out_id[b], req_out_addr[b]);
    if (rsp_out_valid[b] && rsp_out_ready[b]) cov.rsp_out(b, rsp_out_opcode[b], rsp_out_id[b]);
    if (dat_out_valid[b] && dat_out_ready[b])
      cov.dat_out(b, dat_out_opcode[b], dat_out_id[b], dat_out_idx[b]);
    cov.tidy(b);
  end
  for (int b = 0; b < 2; b++)
    while (link.dir[1-b].arrived.size() > 0) begin
      tb_msg m = link.dir[1-b].arrived.pop_front();
      cov.arrived(b, m);
    end
  if (link.up)
    for (int d = 0; d < 2; d++)
      for (int t = 0; t < TB_NUM_TYPES; t++)
        cov.credits(d, t, link.dir[d].credit_room(t), link.dir[d].granted[t],
                    link.dir[d].pool_size[t]);
endfunction

// the far socket's flush ends its link-down window
function automatic void flush_finished(int s);
  int n = 0;
  rf.window[s] = 0;
  for (int c = 0; c < 2; c++)
    foreach (sock[s].cores[c].st[line])
      if (home_of(line) != s && sock[s].cores[c].st[line] != ST_I) begin
        if (n < 4)
          check(0, $sformatf("s%0dc%0d holds line %0h of the far home after its flush", s, c,
                             line));
        n++;
      end
endfunction

function automatic void start_cover();
  cov_on = 1;
  for (int b = 0; b < 2; b++) begin
    race_fall_t[b].delete();
    race_fall_en[b].delete();
    race_wb_err_t[b].delete();
    race_wb_err_op[b].delete();
    race_link_seen_up[b] = link_up[b];
  end
  cov.trace_on = rf.trace_on;
  cov.trace_line = rf.trace_line;
  cov.show_rows = $test$plusargs("cover_show");
  link.dir[0].keep_events = 1;
  link.dir[1].keep_events = 1;
endfunction

// error counters and occupancy read over APB; causes set in allowed may count
task automatic print_err_counts(bit want_none, bit [16:0] allowed = '0, bit count_downs = 0);
  for (int s = 0; s < 2; s++) begin
    string line = "";
    for (int c = 1; c <= 16; c++) begin
      bit [31:0] v;
      bit err;
      apb_read(s, 12'(12'h080 + 4 * c), v, err);
      line = {line, $sformatf(" %0d", v[15:0])};
      if (want_none && count_downs && c == C_LINK_DOWN)
        check(int'(v[15:0]) == race_downs_logged(s), $sformatf(
              "race_link_down_count: bridge %0d counted %0d link downs, and i_link_up fell %0d times while its link enable was high",
              s, v[15:0], race_downs_logged(s)));
      else if (want_none && !allowed[c])
        check(v[15:0] == 0, $sformatf("bridge %0d logged %0d faults of cause %0d in fault-free traffic",
                                      s, v[15:0], c));
    end
    $display("cover: error causes 1 to 16 at bridge %0d:%s", s, line);
  end
endtask

task automatic poll_occupancy(int period);
  while (race_poll) begin
    for (int s = 0; s < 2; s++) begin
      bit [31:0] v;
      bit err;
      apb_read(s, 12'h024, v, err);
      if (longint'(v[8:0]) > race_max_out[s]) race_max_out[s] = longint'(v[8:0]);
      if (longint'(v[24:16]) > race_max_in[s]) race_max_in[s] = longint'(v[24:16]);
    end
    cycles(period);
  end
endtask

// A faulty far side: in turn, each socket's link output waits past the timeout, so its
// answers come late and the home-side bridge resends its snoops. Answers that reach the link
// in the last 100 cycles of the hold wait 60 cycles more, which leaves the home a window to
// snoop the line again while the resent snoop is out. The link keeps its order, so every
// message behind a held one waits too.
//
// No WriteBack crosses the link from a while before a hold until after it, in either
// direction. The held socket's own WriteBack waits in the link behind its held answers, and
// the other socket's waits for a held CompDBID, and either way it times out after it has
// left, which takes the link down. WriteBacks already queued at a core wait for the window
// to close.
//
// With race_far_linkdown only the other socket's WriteBacks are held back, and only when they
// are generated, so WriteBacks time out and the link goes down during the holds.
function automatic void race_late_answers(int elapsed);
  int period = 3 * race_far_late;
  int lead = 300 + 2 * link_delay;
  int trail = 200 + 2 * link_delay;
  int start = elapsed - 1000;
  int phase;
  int victim;
  if (start < 0) begin
    if (start == -lead) race_no_wb = 1;
    if (start == -300) race_no_wb_home[0] = 1;
  end else begin
    phase = start % period;
    victim = (start / period) % 2;
    if (phase == 0) begin
      link.dir[victim].hold_until[2] = now + longint'(race_far_late);
      link.dir[victim].hold_until[3] = now + longint'(race_far_late);
    end else if (phase == race_far_late - 100) begin
      link.dir[victim].hold_until[2] = now + 160;
    end else if (phase == race_far_late && !race_far_linkdown) begin
      race_read_resent(1 - victim);
    end
    if (phase == race_far_late + 60 + trail) race_no_wb = 0;
    if (phase == period - lead) race_no_wb = 1;
    if (phase == race_far_late + 200) race_no_wb_home[victim] = 0;
    if (phase == period - 300) race_no_wb_home[1-victim] = 1;
  end
  race_guard_writebacks(race_no_wb);
endfunction

// As the held data leaves, a core of the home reads each line whose snoop was sent again, so
// that the home can snoop the bridge while the resent snoop is still out.
function automatic void race_read_resent(int h);
  cv_bridge x = cov.br[h];
  bit done[tb_line_t];
  foreach (x.snoop[i])
    foreach (x.snoop[j]) begin
      tb_line_t line = x.snoop[i].line;
      tb_core core = sock[h].cores[done.size() % 2];
      tb_op op;
      if (j <= i || x.snoop[j].line != line || x.snoop[j].tag != x.snoop[i].tag) continue;
      if (x.snoop[i].kind != SK_HOME || done.exists(line) || home_of(line) != h) continue;
      if (core.pend_q.size() + core.out_ops.size() >= race_queue) continue;
      done[line] = 1;
      op = new();
      op.kind = OP_RU;
      op.line = line;
      op.value = {32'(h * 2), 32'(rnd())};
      core.queue_op(op);
      race_ops++;
    end
endfunction

function automatic void race_guard_writebacks(bit hold);
  for (int s = 0; s < 2; s++)
    for (int c = 0; c < 2; c++) begin
      sock[s].cores[c].far_wb_guard = race_far_late > 0 && !race_far_linkdown;
      sock[s].cores[c].hold_far_wb = hold;
    end
endfunction

// stall phases: one socket's fabric outputs are blocked for a while, and then its bridge
// quiesces, so that the receive pools of that bridge fill down to their floors
task automatic race_wait_ops(int ncycles);
  longint t0 = cycle;
  while (cycle - t0 < ncycles) begin
    @(negedge clk);
    if (race_stall) begin
      int phase = int'((cycle - t0) % 3000);
      int victim = int'(((cycle - t0) / 3000) % 2);
      sock[victim].bp_out = (phase < 600) ? 100 : race_bp;
      sock[1-victim].bp_out = race_bp;
      if (race_quiesce && phase == 600) begin
        fork
          begin
            apb_write(victim, 12'h000, 32'h3);
            cycles(800);
            apb_write(victim, 12'h000, 32'h1);
          end
        join_none
      end
    end
    if (race_hold > 0) begin
      int period = race_hold + 2000;
      int phase = int'((cycle - t0) % period);
      int victim = int'(((cycle - t0) / period) % 2);
      race_quiet[victim] = phase < 600 + race_hold;
      race_quiet[1-victim] = 0;
      sock[victim].hold_snp_out = phase >= 600 && phase < 600 + race_hold;
      sock[1-victim].hold_snp_out = 0;
    end
    if (race_far_late > 0) race_late_answers(int'(cycle - t0));
    race_ops_of(0);
    race_ops_of(1);
  end

  // queued far WriteBacks wait until the last hold has passed
  if (race_far_late > 0 && !race_far_linkdown) begin
    longint hold_end = 0;
    for (int d = 0; d < 2; d++)
      for (int c = 2; c < 4; c++)
        if (link.dir[d].hold_until[c] > hold_end) hold_end = link.dir[d].hold_until[c];
    hold_end += longint'(200 + 2 * link_delay);
    while (longint'(now) < hold_end) @(negedge clk);
  end
  race_no_wb = 0;
  race_no_wb_home = '{0, 0};
  race_guard_writebacks(0);
  sock[0].bp_out = race_bp;
  sock[1].bp_out = race_bp;
  for (int s = 0; s < 2; s++) begin
    sock[s].hold_snp_out = 0;
    race_quiet[s] = 0;
  end
endtask

task automatic race_setup(int lines, int queue, int pct, int bp);
  int snoop_all;
  race_lines = lines;
  race_queue = queue;
  race_pct = pct;
  race_ops = 0;
  race_bp = bp;
  race_stall = $test$plusargs("race_stall");
  race_quiesce = $test$plusargs("race_quiesce");
  race_one_set = $test$plusargs("race_one_set");
  if (!$value$plusargs("race_hold=%d", race_hold)) race_hold = 0;
  if (!$value$plusargs("race_pair_wb=%d", race_pair_wb)) race_pair_wb = 0;
  if (!$value$plusargs("race_snoop_all=%d", snoop_all)) snoop_all = 0;
  if (!$value$plusargs("race_far_late=%d", race_far_late)) race_far_late = 0;
  if (!$value$plusargs("race_dup_tags=%d", race_dup_tags)) race_dup_tags = 0;
  race_far_linkdown = $test$plusargs("race_far_linkdown");
  race_no_wb = 0;
  race_no_wb_home = '{0, 0};
  for (int s = 0; s < 2; s++) begin
    race_quiet[s] = 0;
    sock[s].home.snoop_all_pct = snoop_all;
    race_max_out[s] = 0;
    race_max_in[s] = 0;
    sock[s].bp_in = bp;
    sock[s].bp_out = bp;
    sock[s].send_snoops = 1;
    sock[s].check_ack_order = 1;
    for (int c = 0; c < 2; c++) begin
      sock[s].cores[c].lenient = 1;
      sock[s].cores[c].any_order = 1;
    end
  end
  rf.strict_outcomes = 1;
  rf.grant_order_on = 1;
  rf.answer_bound = timeout_cycles() + 128 + 15 + 64;

  // far requests and snoops repeated under their own tag and generation
  for (int d = 0; d < 2; d++) begin
    link.dir[d].fault_rate = race_dup_tags;
    link.dir[d].kind_en[K_DUP_REQ] = race_dup_tags > 0;
  end

  // held snoops expire, so far reads can end in ErrResp and their grants never arrive
  if (race_hold > 0 || race_far_late > 0) begin
    rf.strict_outcomes = 0;
    rf.grant_order_on = 0;
  end
  for (int d = 0; d < 2; d++) link.dir[d].predict_cancel_again = race_far_late > 0 || race_hold > 0;
  start_cover();
endtask

task automatic race_report();
  longint n = 0;
  final_checks();
  for (int s = 0; s < 2; s++) n += sock[s].n_far_snoops;
  $display("race: %0d operations issued, %0d races seen, %0d far snoops, %0d deliveries checked against the grant order",
           race_ops, cov.races(), n, rf.n_grant_checked);
  $display("race: highest occupancy read from OCC_TRACKER: outbound %0d, %0d; inbound %0d, %0d",
           race_max_out[0], race_max_out[1], race_max_in[0], race_max_in[1]);
  $display("race: %0d WriteBacks answered CompDBID with WriteDataCancel, %0d cancels reached the homes",
           rf.n_cancel_sent, rf.n_cancel_taken);
  // a cancel lost to containment reaches the home as a poisoned write instead
  if (rf.n_err == 0 && rf.n_poison == 0)
    check(rf.n_cancel_taken == rf.n_cancel_sent, $sformatf(
          "%0d WriteDataCancel sent by the caches, %0d taken by the homes", rf.n_cancel_sent,
          rf.n_cancel_taken));
  cov.print();
  // a held snoop expires once and its old answer arrives late; every record of these causes
  // has been matched one by one
  if (race_far_late > 0 || race_dup_tags > 0)
    print_err_counts(1, 17'(1 << C_LATE | 1 << C_DUP_FAR_TAG | 1 << C_TIMEOUT | 1 << C_ORPHAN |
                            1 << C_DUPLICATE), 1);
  else if (race_hold > 0)
    print_err_counts(1, 17'(1 << C_LATE | 1 << C_TIMEOUT | 1 << C_ORPHAN | 1 << C_DUPLICATE));
  else print_err_counts(1);
endtask

// random operations of both sockets on a small hot set, with every collision allowed
task automatic test_race(int lines, int queue, int pct, int bp, int ncycles);
  int len;
  if ($value$plusargs("race_cycles=%d", len)) ncycles = len;
  if ($value$plusargs("race_lines=%d", len)) lines = len;
  wait_link(200);
  race_setup(lines, queue, pct, bp);
  race_poll = 1;
  fork
    poll_occupancy(64);
  join_none
  if (race_dup_tags > 0 || race_far_late > 0) begin
    drain_on = 1;
    fork
      drain_loop(256);
    join_none
  end
  race_wait_ops(ncycles);
  race_poll = 0;
  for (int d = 0; d < 2; d++) begin
    link.dir[d].fault_rate = 0;
    link.dir[d].owed.delete();
  end
  wait_idle_bounded((race_hold > 0 || race_far_late > 0) ? 16 * 1024 : 3 * timeout_cycles(),
                    "race");
  if (race_dup_tags > 0 || race_far_late > 0 || race_hold > 0) race_match_faults();
  race_report();
endtask

// every repeated far tag is logged as a duplicate far tag, and every second answer to a resent
// cancel as a duplicate or orphan response, with its class, opcode, tag and generation;
// timeouts and late answers of the held answers carry no injected fault
task automatic race_match_faults();
  int injected;
  int matched;
  cycles(300);
  drain_on = 0;
  cycles(300);
  drain_log(0);
  drain_log(1);
  race_match_link_downs();
  race_match_late_data();
  matched = match_faults(injected, 0);
  race_print_timeouts();
  $display("race: %0d far tags repeated, %0d records expected, %0d logged with the right cause",
           link.dir[0].kind_count[K_DUP_REQ] + link.dir[1].kind_count[K_DUP_REQ], injected, matched);
  if (race_dup_tags > 0) check(injected > 0, "no far tag was repeated");
  check(matched * 100 >= injected * 99, $sformatf("%0d of %0d faults logged (at least 99%%)",
                                                  matched, injected));
endtask

function automatic int race_downs_logged(int s);
  int n = 0;
  foreach (race_fall_en[s][k]) if (race_fall_en[s][k]) n++;
  return n;
endfunction

// The bridge that took the link down expired a WriteBack while the link was up, and answered
// its requester ErrResp for it. Expiries are reported one per cycle, so the report can come up to
// TRACKER_DEPTH cycles after the expiry, and its answer waits behind those reported before it.
// A drain answers a WriteBack Comp, never ErrResp.
function automatic tb_op race_writeback_expiry(int s, longint t);
  int ticks = (cfg_timeout == 0) ? 16 : int'(cfg_timeout[23:16]);
  int period = (cfg_timeout == 0) ? 1024 : int'(cfg_timeout[15:0]);
  foreach (race_wb_err_t[s][k]) begin
    longint age = t - race_wb_err_op[s][k].t_accept;
    if (race_wb_err_t[s][k] >= t - 64 && race_wb_err_t[s][k] <= t + 2 * TRACKER_DEPTH &&
        age > longint'((ticks - 1) * period) &&
        age <= longint'(ticks * period) + longint'(TRACKER_DEPTH) + 16) begin
      tb_op op = race_wb_err_op[s][k];
      race_wb_err_t[s].delete(k);
      race_wb_err_op[s].delete(k);
      return op;
    end
  end
  return null;
endfunction

// A snoop expires a second time after its first expiry resent it under another generation of the
// same entry, and the first expiry logged a timeout of that entry too, within two timeouts.
function automatic bit race_second_expiry(int s, int i);
  tb_logrec r = log_recs[s][i];
  if (r.cause != C_TIMEOUT || r.cls != 1) return 0;
  for (int j = 0; j < i; j++) begin
    tb_logrec e = log_recs[s][j];
    if (e.cause == C_TIMEOUT && e.cls == 1 && e.tag == r.tag && e.gen != r.gen &&
        r.t - e.t <= longint'(2 * timeout_cycles() + 512))
      return 1;
  end
  return 0;
endfunction

// Each fall of i_link_up at a bridge whose link enable was high gives one link-down record there.
// A bridge whose own link enable fell first took the link down, and only an expiry that the
// specification lists does that. Here that is a WriteBack that expired while the link was up,
// or a record of a second snoop expiry, of exhausted generations or of a credit timeout.
function automatic void race_match_link_downs();
  for (int s = 0; s < 2; s++)
    foreach (race_fall_t[s][k]) begin
      longint t = race_fall_t[s][k];
      bit found = 0;
      if (race_fall_en[s][k]) begin
        foreach (log_recs[s][i])
          if (!log_recs[s][i].matched && log_recs[s][i].cause == C_LINK_DOWN &&
              log_recs[s][i].t >= t) begin
            log_recs[s][i].matched = 1;
            found = 1;
            break;
          end
        note($sformatf("race: link down at cycle %0d seen by bridge %0d with its link enable high, %s",
                       t, s, found ? "link-down record found" : "no link-down record read"));
        check(found || log_lost[s] > 0, $sformatf(
              "race_link_down_record: bridge %0d logged no link down for the fall of i_link_up at cycle %0d",
              s, t));
      end else begin
        tb_op wb = race_writeback_expiry(s, t);
        string cause = "";
        if (wb != null) begin
          cause = $sformatf("WriteBack of line %0h accepted at %0d answered ErrResp", wb.line,
                            wb.t_accept);
          found = 1;
        end else begin
          foreach (log_recs[s][i]) begin
            tb_logrec r = log_recs[s][i];
            if (r.matched || r.t < t - 64) continue;
            if (r.cause == C_GEN_EXHAUSTED || r.cause == C_CREDIT_TIMEOUT ||
                race_second_expiry(s, i)) begin
              r.matched = 1;
              cause = r.str();
              found = 1;
              break;
            end
          end
        end
        note($sformatf("race: link down at cycle %0d taken by bridge %0d: %s", t, s,
                       found ? cause : "no cause found"));
        if (!found)
          foreach (log_recs[s][i])
            if (log_recs[s][i].t >= t - 64 && log_recs[s][i].t <= t + 1024)
              note($sformatf("race:   record read after it: %s", log_recs[s][i].str()));
        check(found, $sformatf(
              "race_takedown_cause: bridge %0d took the link down at cycle %0d with no WriteBack expiry and no record of a cause",
              s, t));
      end
    end
endfunction

// Far WriteData that arrives after its far-request entry expired finds no live entry and is an
// orphan response. The expiry logged a timeout with RSP, CompDBID and the same far tag and
// generation before it.
function automatic void race_match_late_data();
  for (int s = 0; s < 2; s++)
    foreach (log_recs[s][i]) begin
      tb_logrec r = log_recs[s][i];
      if (r.matched || r.cause != C_ORPHAN || r.cls != 3 || (r.op != 3 && r.op != 6)) continue;
      for (int j = 0; j < i; j++) begin
        tb_logrec e = log_recs[s][j];
        if (e.matched || e.cause != C_TIMEOUT || e.cls != 2 || e.op != int'(L_COMPDBID) ||
            e.tag != r.tag || e.gen != r.gen)
          continue;
        e.matched = 1;
        r.matched = 1;
        note($sformatf("race: %s is the late data of the far-request entry that expired with %s",
                       r.str(), e.str()));
        break;
      end
    end
endfunction

// timeout records by class and opcode, per bridge
function automatic void race_print_timeouts();
  for (int s = 0; s < 2; s++) begin
    int count[int];
    string line = "";
    foreach (log_recs[s][i])
      if (log_recs[s][i].cause == C_TIMEOUT) begin
        int key = log_recs[s][i].cls * 32 + log_recs[s][i].op;
        count[key] = count.exists(key) ? count[key] + 1 : 1;
      end
    foreach (count[key])
      line = {line, $sformatf(" %s %02h: %0d,", (key / 32 == 0) ? "REQ" : (key / 32 == 1) ? "SNP" :
                                                (key / 32 == 2) ? "RSP" : "DAT", key % 32,
                              count[key])};
    $display("race: timeouts at bridge %0d by class and opcode:%s", s, line);
  end
endfunction

// sixteen requests to one line behind a slow home, answered in the order they arrived
task automatic test_waiters();
  tb_line_t line = home_line(1, 'h0_0000_0155);
  tb_op ops[$];
  longint accepted[$];
  wait_link(200);
  race_setup(1, 64, 0, 0);
  sock[1].home.lat_bridge = 150;
  sock[1].home.lat_local = 150;
  for (int k = 0; k < 16; k++) begin
    int s = k % 2;
    int c = (k / 2) % 2;
    tb_op op = force_issue(s, c, (k % 4 == 3) ? OP_RU : OP_RS, line);
    ops.push_back(op);
    cycles(2);
  end
  wait_idle_bounded(3 * timeout_cycles(), "waiters");
  foreach (ops[k]) begin
    check(ops[k].done && ops[k].outcome == OUT_OK, $sformatf(
          "waiter %0d (s%0dc%0d) ended with outcome %0d, not data", k, ops[k].s, ops[k].c,
          ops[k].outcome));
  end
  // the bridge's own waiters, in the order the request port took them
  for (int k = 0; k < 16; k += 2)
    for (int j = k + 2; j < 16; j += 2)
      if (ops[k].t_accept < ops[j].t_accept)
        check(ops[k].t_data < ops[j].t_data, $sformatf(
              "waiter accepted at %0d got data at %0d, after the one accepted at %0d (data at %0d)",
              ops[k].t_accept, ops[k].t_data, ops[j].t_accept, ops[j].t_data));
  race_report();
endtask

// contention with the link taken down in mid-traffic and brought up again
task automatic test_race_linkdown(int lines, int ncycles);
  wait_link(200);
  race_setup(lines, 8, 30, 20);
  rf.strict_outcomes = 0;
  rf.grant_order_on = 0;
  rf.answer_bound = 0;
  for (int round = 0; round < 3; round++) begin
    race_wait_ops(ncycles);
    note("link forced down under contention");
    link.force_down = 1;
    race_wait_ops(300 + rnd_range(300));
    link.force_down = 0;
    enable_link(0);
    enable_link(1);
  end
  race_wait_ops(ncycles);
  wait_idle_bounded(3 * timeout_cycles(), "race_linkdown");
  $display("race: %0d stores by far cores inside a link-down window", rf.n_window_stores);
  final_checks();
  $display("race: %0d operations issued, %0d races seen", race_ops, cov.races());
  cov.print();
endtask
