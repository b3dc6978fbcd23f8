// answers of bridge 0 to its home's snoops, with the cycle each was first presented
typedef struct {
  longint t;
  tb_line_t line;
  bit data;
  bit [2:0] opcode;
  bit [1:0] poison;
  tb_flit_t value;
} tb_snoop_answer;

typedef struct {
  longint t;
  tb_line_t line;
} tb_line_event;

tb_snoop_answer snoop_answers[$];
tb_line_event poison_writes[$];
tb_line_event home_wb_issued[$];
longint rsp0_since = -1;
longint dat0_since = -1;
longint link_fell_at = -1;
bit link_up0_last;

// a snoop is named by its home's snoop id while the home waits for the answer
function automatic tb_line_t snooped_line(bit [9:0] id);
  if (sock[0].home.by_snp_id.exists(int'(id[7:0])))
    return sock[0].home.by_snp_id[int'(id[7:0])].line;
  return '1;
endfunction

always @(negedge clk) begin
  if (started && rst_n[0]) begin
    if (rsp_out_valid[0] && rsp0_since < 0) rsp0_since = cycle;
    if (dat_out_valid[0] && dat0_since < 0) dat0_since = cycle;
    if (rsp_out_valid[0] && rsp_out_ready[0]) begin
      if (rsp_out_opcode[0] == R_SNPRESP_I || rsp_out_opcode[0] == R_SNPRESP_S)
        snoop_answers.push_back(tb_snoop_answer'{rsp0_since, snooped_line(rsp_out_id[0]), 1'b0,
                                  3'(rsp_out_opcode[0]), 2'b00, '0});
      rsp0_since = -1;
    end
    if (dat_out_valid[0] && dat_out_ready[0]) begin
      if (dat_out_opcode[0] == D_SNPDATA_I || dat_out_opcode[0] == D_SNPDATA_S)
        snoop_answers.push_back(tb_snoop_answer'{dat0_since, snooped_line(dat_out_id[0]), 1'b1,
                                  3'(dat_out_opcode[0]), dat_out_poison[0], dat_out_data[0]});
      if (dat_out_opcode[0] == D_WRITEDATA && dat_out_poison[0] != 0 &&
          sock[0].home.by_idx.exists(int'(dat_out_id[0])))
        poison_writes.push_back(tb_line_event'{cycle, sock[0].home.by_idx[int'(dat_out_id[0])].line});
      dat0_since = -1;
    end
    if (req_out_valid[0] && req_out_ready[0] && req_out_opcode[0] == F_WB)
      home_wb_issued.push_back(tb_line_event'{cycle, tb_line_t'(req_out_addr[0])});
    if (link_up0_last && !link_up[0]) link_fell_at = cycle;
    link_up0_last = link_up[0];
  end
end

function automatic int snoop_answer_of(tb_line_t line, longint after);
  foreach (snoop_answers[k]) if (snoop_answers[k].line == line && snoop_answers[k].t > after) return k;
  return -1;
endfunction

task automatic wait_snoop_answer(tb_line_t line, longint after, int n, output int idx);
  longint t0 = cycle;
  idx = snoop_answer_of(line, after);
  while (idx < 0 && cycle - t0 < n) begin
    @(negedge clk);
    idx = snoop_answer_of(line, after);
  end
endtask

function automatic string answer_str(tb_snoop_answer a);
  if (!a.data) return (a.opcode == R_SNPRESP_S) ? "SnpResp_S" : "SnpResp_I";
  return $sformatf("%s poison %b", (a.opcode == D_SNPDATA_S) ? "SnpRespData_S" : "SnpRespData_I",
                   a.poison);
endfunction

function automatic longint first_wb_issued(tb_line_t line, longint after);
  foreach (home_wb_issued[k])
    if (home_wb_issued[k].line == line && home_wb_issued[k].t > after) return home_wb_issued[k].t;
  return -1;
endfunction

// cycles from a local core's read to its home's snoop at bridge 0, for a far-held line
task automatic home_snoop_lat(tb_line_t line, output int lat);
  tb_line_t lines[$];
  longint t0;
  lines.push_back(line);
  take_far_dirty(lines, 32'h5a1);
  t0 = cycle;
  sock[0].cores[0].queue_op(new_op(OP_RS, line, 0));
  wait_idle_bounded(5000, "home snoop calibration");
  lat = snoop_accepted.exists(line) ? int'(snoop_accepted[line] - t0) : -1;
  check(lat > 0, $sformatf("snoop_setup: the home never snooped line %0h", line));
  if (lat < 0) lat = 0;
endtask

// place of a held answer of bridge 1 to snoop tag and generation, -1 when absent
function automatic int held_answer(bit is_dat, bit [4:0] op, bit [7:0] tag, bit [2:0] gen);
  foreach (link.dir[1].hold_q[k]) begin
    tb_msg m = link.dir[1].hold_q[k];
    if (m.is_dat != is_dat || m.tag != tag || m.gen != gen) continue;
    if (is_dat && (m.op[2:0] == D_SNPDATA_I || m.op[2:0] == D_SNPDATA_S)) return k;
    if (!is_dat && m.op == op) return k;
  end
  return -1;
endfunction

// the three held messages leave first, in the order given and each at its own cycle, and
// everything else held leaves with the last. They are taken out of the sender's order, so
// the link's order check is told they are the link's own.
function automatic void release_three(int i0, longint t0, int i1, longint t1, int i2, longint t2);
  tb_msg picked[3];
  tb_msg rest[$];
  longint at[3];
  picked[0] = link.dir[1].hold_q[i0];
  picked[1] = link.dir[1].hold_q[i1];
  picked[2] = link.dir[1].hold_q[i2];
  at = '{t0, t1, t2};
  foreach (link.dir[1].hold_q[k]) if (k != i0 && k != i1 && k != i2) rest.push_back(link.dir[1].hold_q[k]);
  for (int c = 0; c < 4; c++) link.dir[1].hold_until[c] = 0;
  link.dir[1].hold_q.delete();
  for (int j = 0; j < 3; j++) begin
    picked[j].t_release = at[j];
    picked[j].seq = 0;
    picked[j].hdr_num = -1 - j;
    link.dir[1].hold_q.push_back(picked[j]);
  end
  foreach (rest[k]) begin
    rest[k].t_release = t2;
    link.dir[1].hold_q.push_back(rest[k]);
  end
endfunction

// a local-home snoop meets a back-invalidation (kind 0) or a snoop before read (kind 1)
// whose first snoop was answered late. The late SnpRespData arrives after the resend, the
// SnpCancelAck of the old generation 3 cycles later (or 3 cycles after the resent snoop's
// answer with +ack_after), and the resent snoop's SnpResp_I 20 cycles after the data. The
// home snoop reaches the bridge a few cycles after the data.
task automatic test_snoop_join_late(int kind);
  string name;
  int sets;
  int lat;
  int n_rounds;
  int n_joined;
  int n_wb_after;
  bit ack_after;
  int offsets[$];
  ack_after = $test$plusargs("ack_after");
  name = (kind == 0) ? "snoop_join_late_backinv" : "snoop_join_late_before_read";
  offsets = '{2, 5, 8, 11};
  wait_link(200);
  read_filter_sets(0, sets);
  link.dir[0].log_en = 1;
  link.dir[1].log_en = 1;
  link.dir[1].check_credits = 0;
  home_snoop_lat(home_line(0, 'h5a000), lat);
  note($sformatf("%s: the home snoops the bridge %0d cycles after a core's read", name, lat));
  n_rounds = 0;
  n_joined = 0;
  n_wb_after = 0;

  foreach (offsets[r]) begin
    tb_line_t lines[$];
    tb_line_t line;
    tb_seen snoops[$];
    tb_flit_t far_data;
    tb_op reader;
    tb_op after;
    longint t0;
    longint t_release;
    longint t_data;
    longint t_snoop;
    longint t_wb;
    longint t_ack;
    longint t_resent;
    int set;
    int i_dat;
    int i_rsp;
    int i_ack;
    int idx;
    int writes;
    bit data;
    n_rounds++;

    // the far socket holds a whole set dirty, or one line
    set = (41 + 67 * r) % sets;
    if (kind == 0) for (int k = 0; k < 16; k++) lines.push_back(set_line(0, sets, set, k + 2));
    else lines.push_back(home_line(0, tb_line_t'('h5a100 + 'h40 * r)));
    take_far_dirty(lines, 32'h5a00 + 32'(r));
    home_writebacks.delete();
    for (int d = 0; d < 2; d++) begin
      link.dir[d].sent_log.delete();
      link.dir[d].recv_log.delete();
    end

    // the far read that needs the snoop, with every answer of the far socket held
    t0 = cycle;
    hold_far_answers(64'h7fff_ffff_ffff_ffff, 64'h7fff_ffff_ffff_ffff);
    if (kind == 0) sock[1].cores[1].queue_op(new_op(OP_RS, set_line(0, sets, set, 18 + 16), 0));
    else sock[1].cores[1].queue_op(new_op(OP_RS, lines[0], 0));
    wait_first_snoop(0, '1, t0, 2000, snoops);
    if (snoops.size() == 0) begin
      check(0, $sformatf("join_late_setup: %s round %0d: bridge 0 sent no snoop", name, r));
      hold_far_answers(0, 0);
      break;
    end
    line = snoops[0].msg.addr;
    far_data = rf.cur_data(line);

    // the resent snoop's answer and the SnpCancelAck of the first generation are held too
    i_dat = -1;
    i_rsp = -1;
    i_ack = -1;
    for (int n = 0; n < 2000 && (i_dat < 0 || i_rsp < 0 || i_ack < 0); n++) begin
      @(negedge clk);
      if (snoops_of(0, line, t0, snoops) < 2) continue;
      i_dat = held_answer(1, 0, snoops[0].msg.tag, snoops[0].msg.gen);
      i_rsp = held_answer(0, L_SNPRESP_I, snoops[1].msg.tag, snoops[1].msg.gen);
      i_ack = held_answer(0, L_SNPCANCELACK, snoops[0].msg.tag, snoops[0].msg.gen);
    end
    if (i_dat < 0 || i_rsp < 0 || i_ack < 0) begin
      check(0, $sformatf("join_late_setup: %s round %0d: held late data %0d, resent answer %0d, SnpCancelAck %0d",
                         name, r, i_dat, i_rsp, i_ack));
      hold_far_answers(0, 0);
      wait_idle_bounded(20000, "join_late setup failure");
      continue;
    end
    t_release = cycle + 2;
    if (ack_after) release_three(i_dat, t_release, i_rsp, t_release + 20, i_ack, t_release + 23);
    else release_three(i_dat, t_release, i_ack, t_release + 3, i_rsp, t_release + 20);

    // the home snoop arrives offset cycles after the late data
    while (cycle < t_release + longint'(link_delay + offsets[r] - lat)) @(negedge clk);
    reader = new_op(OP_RS, line, 0);
    sock[0].cores[0].queue_op(reader);
    wait_snoop_answer(line, t0, 3000, idx);
    t_data = answer_arrived(0, snoops[0].msg.tag, snoops[0].msg.gen, data);
    t_snoop = snoop_accepted.exists(line) ? snoop_accepted[line] : -1;
    check(idx >= 0, $sformatf("join_late_answer: %s round %0d: home snoop of line %0h never answered",
                              name, r, line));
    if (idx >= 0) begin
      tb_snoop_answer a = snoop_answers[idx];
      check(a.data && a.poison == 0 && a.value == far_data, $sformatf(
            "join_late_answer: %s round %0d: home snoop of line %0h accepted at %0d, %0d cycles after the late data, answered %s at %0d%s",
            name, r, line, t_snoop, t_snoop - t_data, answer_str(a), a.t,
            (a.data && a.value != far_data) ? " with data other than the far data" : ""));
    end
    wait_idle_bounded(20000, $sformatf("%s round %0d", name, r));
    hold_far_answers(0, 0);
    cycles(100);

    // how the snoop met the entry, and the single write of the far data
    t_ack = meet_full_in(1, L_SNPCANCELACK, snoops[0].msg.tag, snoops[0].msg.gen, t0);
    t_resent = meet_full_in(1, L_SNPRESP_I, snoops[1].msg.tag, snoops[1].msg.gen, t0);
    check(t_data > 0 && data && t_snoop > t_data &&
          (ack_after ? t_ack > t_resent : t_ack < t_resent), $sformatf(
          "join_late_setup: %s round %0d: late data at %0d, SnpCancelAck at %0d, resent answer at %0d, home snoop at %0d",
          name, r, t_data, t_ack, t_resent, t_snoop));
    t_wb = first_wb_issued(line, t0);
    writes = home_writebacks.exists(line) ? home_writebacks[line] : 0;
    note($sformatf("%s round %0d: late data at %0d, SnpCancelAck at %0d, resent answer at %0d, home snoop at %0d, WriteBack to the home at %0d",
                   name, r, t_data, t_ack, t_resent, t_snoop, t_wb));
    // when the entry counts as having issued its write is not visible at the ports, so a
    // WriteBack that follows the snoop's acceptance is only counted
    if (t_wb < 0) n_joined++;
    else if (t_wb > t_snoop) n_wb_after++;
    check(writes <= 1, $sformatf(
          "join_late_write: %s round %0d: line %0h written %0d times at its home, first at %0d",
          name, r, line, writes, t_wb));
    check(sock[0].home.mem.exists(line) && sock[0].home.mem[line] == far_data &&
          !(sock[0].home.mem_poison.exists(line) && sock[0].home.mem_poison[line] != 0),
          $sformatf("join_late_home: %s round %0d: home of line %0h does not hold the far data",
                    name, r, line));
    check(link_en[0] && link_en[1] && link.up, $sformatf(
          "join_late_link: %s round %0d: the link went down", name, r));
    if (!(link_en[0] && link_en[1] && link.up)) begin
      for (int s = 0; s < 2; s++) begin
        log_recs[s].delete();
        drain_log(s);
        foreach (log_recs[s][i]) note($sformatf("%s round %0d: %s", name, r, log_recs[s][i].str()));
      end
      bounce_link($sformatf("%s round %0d", name, r));
    end
    check(reader.done && reader.outcome == OUT_OK, $sformatf(
          "join_late_read: %s round %0d: home core's read of line %0h ended with outcome %0d",
          name, r, line, reader.outcome));

    // the home hands the far data out again
    after = new_op(OP_RU, line, 0);
    sock[0].cores[1].queue_op(after);
    wait_done(after, 5000, $sformatf("%s round %0d read back", name, r));
    wait_idle_bounded(20000, $sformatf("%s round %0d read back", name, r));
  end
  note($sformatf("%s: %0d rounds, %0d without a WriteBack to the home, %0d with it after the home snoop's acceptance",
                 name, n_rounds, n_joined, n_wb_after));
  final_checks();
endtask

// a line held E and written by the far socket, in one of the last two filter sets, is snooped
// by its home 10 to 40 cycles after i_link_up falls. The drain's sweep reaches these sets
// last, so the snoop meets the set as the sweep takes it.
task automatic test_drain_snoop_sweep_end();
  int sets;
  int lat;
  int round;
  int delays[3];
  wait_link(200);
  read_filter_sets(0, sets);
  home_snoop_lat(home_line(0, 'h5b000), lat);
  delays = '{10, 25, 40};
  round = 0;
  for (int back = 1; back <= 2; back++)
    for (int u = 0; u < 2; u++)
      foreach (delays[j]) begin
        bit unique_read = 1'(u);
        tb_line_t lines[$];
        tb_line_t line;
        tb_op reader;
        longint t_force;
        longint t_snoop;
        int idx;
        line = set_line(0, sets, sets - back, 3 + round);
        lines.push_back(line);
        take_far_dirty(lines, 32'h5b00 + 32'(round));
        check(rf.state_of(1, 0, line) == ST_E, $sformatf(
              "drain_snoop_setup: line %0h not held E by the far socket", line));
        link_fell_at = -1;
        t_force = cycle;
        link.force_down = 1;
        while (link_fell_at < 0 && cycle - t_force < 100) @(negedge clk);
        while (cycle < link_fell_at + longint'(delays[j] - lat)) @(negedge clk);
        reader = new_op(unique_read ? OP_RU : OP_RS, line, 0);
        reader.expect_err = 1;
        sock[0].cores[0].queue_op(reader);
        wait_snoop_answer(line, link_fell_at, 6000, idx);
        t_snoop = snoop_accepted.exists(line) ? snoop_accepted[line] : -1;
        check(t_snoop > link_fell_at, $sformatf(
              "drain_snoop_setup: the home never snooped line %0h after the link fell", line));
        if (idx < 0) begin
          check(0, $sformatf("drain_snoop_answer: %s of line %0h in set %0d never answered",
                             unique_read ? "SnpUnique" : "SnpShared", line, sets - back));
        end else begin
          tb_snoop_answer a = snoop_answers[idx];
          check(a.data && a.opcode == D_SNPDATA_I && a.poison == 2'b11, $sformatf(
                "drain_snoop_answer: %s of line %0h in set %0d, accepted %0d cycles after i_link_up fell, answered %s %0d cycles later",
                unique_read ? "SnpUnique" : "SnpShared", line, sets - back,
                t_snoop - link_fell_at, answer_str(a), a.t - t_snoop));
        end
        bounce_link($sformatf("drain snoop round %0d", round));
        round++;
      end
  final_checks();
endtask

// local-home snoops reach the bridge during a drain, early and halfway through the sweep. Each
// lookup proceeds at once, the fabric output is ready and no line of the snoop's set waits for
// the sweep, so each answer is due within the drain's bound from the snoop's acceptance.
localparam int DRAIN_SNOOP_BOUND = 32;

task automatic test_drain_snoop_bound();
  int sets;
  int bound;
  int n_answered;
  int worst;
  tb_line_t held_e[$];
  tb_line_t held_s[$];
  tb_line_t batch[2][$];
  longint t_force;
  if (!$value$plusargs("drain_snoop_bound=%d", bound)) bound = DRAIN_SNOOP_BOUND;
  wait_link(200);
  read_filter_sets(0, sets);
  for (int b = 0; b < 2; b++) begin
    int first = (b == 0) ? sets / 4 : (3 * sets) / 4;
    for (int k = 0; k < 3; k++) begin
      tb_line_t line = set_line(0, sets, (k == 2) ? sets - 1 - b : first + 16 * k, 2);
      held_e.push_back(line);
      batch[b].push_back(line);
    end
    begin
      tb_line_t line = set_line(0, sets, first + 40, 3);
      held_s.push_back(line);
      batch[b].push_back(line);
      sock[1].cores[1].queue_op(new_op(OP_RS, line, 0));
    end
  end
  take_far_dirty(held_e, 32'h5c00);
  wait_idle_bounded(5000, "shared lines taken");

  link_fell_at = -1;
  t_force = cycle;
  link.force_down = 1;
  while (link_fell_at < 0 && cycle - t_force < 100) @(negedge clk);
  for (int b = 0; b < 2; b++) begin
    while (cycle < link_fell_at + ((b == 0) ? 10 : sets / 2)) @(negedge clk);
    foreach (batch[b][k]) begin
      tb_op op = new_op(OP_RU, batch[b][k], 0);
      if (k < 3) op.expect_err = 1;
      sock[0].cores[k % 2].queue_op(op);
    end
  end
  wait_idle_bounded(20000, "home reads during the drain");

  n_answered = 0;
  worst = 0;
  for (int b = 0; b < 2; b++)
    foreach (batch[b][k]) begin
      tb_line_t line = batch[b][k];
      int idx = snoop_answer_of(line, link_fell_at);
      longint t_snoop = snoop_accepted.exists(line) ? snoop_accepted[line] : -1;
      if (t_snoop <= link_fell_at) begin
        note($sformatf("drain_snoop_bound: the home did not snoop line %0h", line));
        continue;
      end
      if (idx < 0) begin
        check(0, $sformatf("drain_snoop_bound: snoop of line %0h accepted at %0d never answered",
                           line, t_snoop));
        continue;
      end
      n_answered++;
      if (int'(snoop_answers[idx].t - t_snoop) > worst) worst = int'(snoop_answers[idx].t - t_snoop);
      check(snoop_answers[idx].t - t_snoop <= longint'(bound), $sformatf(
            "drain_snoop_bound: snoop of line %0h accepted %0d cycles after i_link_up fell, answered %s %0d cycles later (bound %0d)",
            line, t_snoop - link_fell_at, answer_str(snoop_answers[idx]),
            snoop_answers[idx].t - t_snoop, bound));
      check(!(snoop_answers[idx].data && snoop_answers[idx].poison == 0), $sformatf(
            "drain_snoop_data: snoop of line %0h during the drain answered with unpoisoned data",
            line));
    end
  note($sformatf("drain_snoop_bound: %0d snoops answered, the slowest after %0d cycles", n_answered,
                 worst));
  check(n_answered >= 4, $sformatf("drain_snoop_setup: only %0d home snoops during the drain",
                                   n_answered));
  bounce_link("drain snoop bound");
  final_checks();
endtask

// a far line held S, then one held E, is snooped by its home, and the far socket answers
// neither the snoop nor its resend. The answer for the line must follow the second expiry
// within the Timeouts bound, and the second expiry comes at most one timeout after the resend.
task automatic test_snoop_expiry_answer();
  int ticks;
  int period;
  ticks = int'(cfg_timeout[23:16]);
  period = int'(cfg_timeout[15:0]);
  wait_link(200);
  link.dir[0].log_en = 1;
  link.dir[1].log_en = 1;
  link.dir[1].check_credits = 0;
  for (int e = 0; e < 2; e++) begin
    bit held_e = 1'(e);
    tb_line_t line = home_line(0, tb_line_t'('h5d000 + e));
    tb_seen snoops[$];
    tb_op reader;
    longint t0;
    longint t_resend;
    longint t_down;
    int idx;
    if (held_e) begin
      tb_line_t lines[$];
      lines.push_back(line);
      take_far_dirty(lines, 32'h5d00);
    end else begin
      sock[1].cores[0].queue_op(new_op(OP_RS, line, 0));
      wait_idle_bounded(5000, "far socket takes the line shared");
    end
    for (int d = 0; d < 2; d++) begin
      link.dir[d].sent_log.delete();
      link.dir[d].recv_log.delete();
    end
    t0 = cycle;
    hold_far_answers(64'h7fff_ffff_ffff_ffff, 64'h7fff_ffff_ffff_ffff);
    reader = new_op(OP_RU, line, 0);
    reader.expect_err = held_e;
    sock[0].cores[0].queue_op(reader);
    t_resend = -1;
    t_down = -1;
    idx = -1;
    for (int n = 0; n < 6 * ticks * period + 4000 && idx < 0; n++) begin
      @(negedge clk);
      if (t_resend < 0 && snoops_of(0, line, t0, snoops) >= 2) t_resend = snoops[1].t;
      if (t_down < 0 && !link_en[0]) t_down = cycle;
      idx = snoop_answer_of(line, t0);
    end
    hold_far_answers(0, 0);
    check(t_resend > 0, $sformatf("expiry_answer_setup: line %0h: no resent snoop", line));
    if (idx < 0) begin
      check(0, $sformatf("expiry_answer_kind: home snoop of line %0h held %s never answered",
                         line, held_e ? "E" : "S"));
    end else begin
      tb_snoop_answer a = snoop_answers[idx];
      if (held_e)
        check(a.data && a.opcode == D_SNPDATA_I && a.poison == 2'b11, $sformatf(
              "expiry_answer_kind: line %0h held E answered %s, not poisoned SnpRespData_I",
              line, answer_str(a)));
      else
        check(!a.data && a.opcode == R_SNPRESP_I, $sformatf(
              "expiry_answer_kind: line %0h held S answered %s, not SnpResp_I", line,
              answer_str(a)));
      check(t_resend > 0 && a.t <= t_resend + longint'(ticks * period + 16), $sformatf(
            "expiry_answer_bound: line %0h held %s answered %0d cycles after the resent snoop left (bound %0d), link enable fell %0d cycles after it",
            line, held_e ? "E" : "S", a.t - t_resend, ticks * period + 16, t_down - t_resend));
    end
    check(t_down > 0, $sformatf("expiry_answer_link: line %0h: the link stayed up after the second expiry",
                                line));
    bounce_link($sformatf("snoop expiry, line held %s", held_e ? "E" : "S"));
  end
  final_checks();
endtask

// link data to fabric data for a local-home snoop that the far socket answers at once with
// SnpRespData, on an idle bridge.
task automatic test_latency_snoop_data();
  int worst;
  wait_link(300);
  link.dir[0].log_en = 1;
  link.dir[1].log_en = 1;
  worst = 0;
  for (int n = 0; n < 6; n++) begin
    tb_line_t lines[$];
    tb_line_t line = home_line(0, tb_line_t'('h5e000 + n));
    tb_seen snoops[$];
    bit unique_read = 1'(n % 2 == 0);
    longint t0;
    longint t_in;
    int idx;
    lines.push_back(line);
    take_far_dirty(lines, 32'h5e00 + 32'(n));
    cycles(50);
    t0 = cycle;
    sock[0].cores[n % 2].queue_op(new_op(unique_read ? OP_RU : OP_RS, line, 0));
    wait_idle_bounded(3000, "latency snoop");
    cycles(20);
    idx = snoop_answer_of(line, t0);
    t_in = -1;
    if (snoops_of(0, line, t0, snoops) > 0)
      t_in = meet_data_in(1, snoops[0].msg.tag, snoops[0].msg.gen, t0);
    if (idx < 0 || t_in < 0 || !snoop_answers[idx].data) begin
      check(0, $sformatf("latency_snoop_setup: %s of line %0h: data flit at %0d, answer %s",
                         unique_read ? "SnpUnique" : "SnpShared", line, t_in,
                         idx < 0 ? "none" : answer_str(snoop_answers[idx])));
      continue;
    end
    $display("%s of line %0h: link data flit to fabric data %0d cycles",
             unique_read ? "SnpUnique" : "SnpShared", line, snoop_answers[idx].t - t_in);
    if (int'(snoop_answers[idx].t - t_in) > worst) worst = int'(snoop_answers[idx].t - t_in);
    check(snoop_answers[idx].t - t_in <= 8, $sformatf(
          "latency_snoop_data: %s of line %0h: link data flit to fabric data %0d cycles (at most 8)",
          unique_read ? "SnpUnique" : "SnpShared", line, snoop_answers[idx].t - t_in));
  end
  $display("latency_snoop_data: worst link data flit to fabric data %0d cycles", worst);
  final_checks();
endtask

// far ReadUniques are inside bridge 0 when the link falls, held at the request output for the
// first 600 cycles of the drain in the first round and at their lookup in the later ones. The
// next round's link down is the second drain for the lines of the round before, and it must
// not write them poisoned, because the far socket never held them after the first drain.
task automatic test_drain_far_read_relink();
  int arrive;
  int n_rounds;
  tb_line_t round_lines[int][$];
  longint round_fall[$];
  wait_link(200);
  link.dir[1].log_en = 1;

  // cycles from a far core's ReadUnique to its arrival at bridge 0
  begin
    tb_line_t line = home_line(0, 'h5f000);
    longint t0 = cycle;
    longint t_arrive = -1;
    sock[1].cores[0].queue_op(new_op(OP_RU, line, 0));
    wait_idle_bounded(5000, "far read calibration");
    foreach (link.dir[1].recv_log[k])
      if (t_arrive < 0 && !link.dir[1].recv_log[k].msg.is_dat &&
          link.dir[1].recv_log[k].msg.op == L_RU && link.dir[1].recv_log[k].msg.addr == line)
        t_arrive = link.dir[1].recv_log[k].t;
    arrive = int'(t_arrive - t0);
    check(t_arrive > 0, "far_read_relink_setup: calibration ReadUnique never reached bridge 0");
    note($sformatf("drain_far_read_relink: a far ReadUnique reaches bridge 0 %0d cycles after its core issues it",
                   arrive));
  end

  n_rounds = 7;
  poison_writes.delete();
  for (int r = 0; r <= n_rounds; r++) begin
    tb_line_t lines[$];
    longint t0;
    if (r < n_rounds) begin
      for (int k = 0; k < 4; k++) lines.push_back(home_line(0, tb_line_t'('h5f100 + 'h10 * r + k)));
      t0 = cycle;
      if (r == 0) sock[0].hold_req_out = 1;
      foreach (lines[k]) sock[1].cores[k % 2].queue_op(new_op(OP_RU, lines[k], 0));
      if (r == 0) cycles(arrive + 40);
      else while (cycle < t0 + longint'(arrive + r + 1)) @(negedge clk);
    end
    round_lines[r] = lines;
    round_fall.push_back(cycle);
    link.force_down = 1;
    if (r == 0) cycles(600);
    sock[0].hold_req_out = 0;
    bounce_link($sformatf("far read relink round %0d", r));
  end

  // poisoned writes of a round's lines in a later drain
  for (int r = 0; r < n_rounds; r++)
    foreach (poison_writes[i])
      foreach (round_lines[r][k])
        if (poison_writes[i].line == round_lines[r][k] && poison_writes[i].t > round_fall[r + 1])
          check(0, $sformatf(
                "far_read_relink_poison: line %0h of round %0d, whose far ReadUnique was inside the bridge at the link down at %0d, written poisoned at %0d in the drain from %0d",
                round_lines[r][k], r, round_fall[r], poison_writes[i].t,
                round_fall[r + 1]));
  final_checks();
endtask

task automatic run_snoop_test(output bit found);
  found = 1;
  case (test_name)
    "snoop_join_late_backinv":
    fork
      test_snoop_join_late(0);
    join
    "snoop_join_late_before_read":
    fork
      test_snoop_join_late(1);
    join
    "drain_snoop_sweep_end":
    fork
      test_drain_snoop_sweep_end();
    join
    "drain_snoop_bound":
    fork
      test_drain_snoop_bound();
    join
    "snoop_expiry_answer":
    fork
      test_snoop_expiry_answer();
    join
    "latency_snoop_data":
    fork
      test_latency_snoop_data();
    join
    "drain_far_read_relink":
    fork
      test_drain_far_read_relink();
    join
    default: found = 0;
  endcase
endtask
