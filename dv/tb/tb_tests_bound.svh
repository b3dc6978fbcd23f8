// fabric outputs watched by the bound tests, sampled on the falling edge before the agents
// take them
bit idx_watch;
bit snoop_watch_on[2];
tb_line_t snoop_watch_line[2];
string snoop_watch_name[2];
int snoop_watch_answers[2];
bit tx_watch;
int tx_after_clear;

function automatic tb_txn home_snoop_of(int s, bit [9:0] id);
  if (id[9:8] != 2'b11 || !sock[s].home.by_snp_id.exists(int'(id[7:0]))) return null;
  return sock[s].home.by_snp_id[int'(id[7:0])];
endfunction

// answers of bridge s to its home's snoop of the watched line: data that is not the line's
// value must be poisoned, and a dataless answer means the written data is gone
function automatic void snoop_watch_step(int s);
  tb_txn t;
  tb_line_t line = snoop_watch_line[s];
  if (rsp_out_valid[s] && rsp_out_ready[s] &&
      (rsp_out_opcode[s] == R_SNPRESP_I || rsp_out_opcode[s] == R_SNPRESP_S)) begin
    t = home_snoop_of(s, rsp_out_id[s]);
    if (t != null && t.line == line) begin
      snoop_watch_answers[s]++;
      check(0, $sformatf("%s_dataless: bridge %0d answered its home's snoop of line %0h with SnpResp opcode %0d, so the far socket's written data is lost",
                         snoop_watch_name[s], s, line, rsp_out_opcode[s]));
    end
  end
  if (dat_out_valid[s] && dat_out_ready[s] &&
      (dat_out_opcode[s] == D_SNPDATA_I || dat_out_opcode[s] == D_SNPDATA_S)) begin
    t = home_snoop_of(s, dat_out_id[s]);
    if (t != null && t.line == line) begin
      snoop_watch_answers[s]++;
      check(dat_out_poison[s] != 0 || dat_out_data[s] == rf.cur_data(line), $sformatf(
            "%s_stale: bridge %0d answered its home's snoop of line %0h with unpoisoned data that is not the value %0h written last",
            snoop_watch_name[s], s, line, rf.cur_value(line)));
    end
  end
endfunction

always @(negedge clk) begin
  if (started) begin
    for (int s = 0; s < 2; s++) begin
      if (!rst_n[s]) continue;
      if (idx_watch &&
          ((rsp_out_valid[s] && rsp_out_ready[s] && rsp_out_opcode[s] != R_COMPDBID &&
            rsp_out_idx[s] != 0) ||
           (dat_out_valid[s] && dat_out_ready[s] && dat_out_opcode[s] != D_COMPDATA_S &&
            dat_out_opcode[s] != D_COMPDATA_E && dat_out_idx[s] != 0)))
        check(0, $sformatf(
              "fabric_idx_zero: bridge %0d response opcode %0d id %03h idx %03h (valid %0d), data opcode %0d id %03h idx %03h (valid %0d)",
              s, rsp_out_opcode[s], rsp_out_id[s], rsp_out_idx[s], rsp_out_valid[s] && rsp_out_ready[s],
              dat_out_opcode[s], dat_out_id[s], dat_out_idx[s], dat_out_valid[s] && dat_out_ready[s]));
      if (snoop_watch_on[s]) snoop_watch_step(s);
    end
    if (tx_watch && !link_en[0] && link_up[0] && link_tx_valid[0]) tx_after_clear++;
  end
end

function automatic int answer_bound();
  return timeout_cycles() + TRACKER_DEPTH + 17;
endfunction

// bridge 0 gets one REQ credit and no SHARED credit of bridge 1's header pool, set while the
// link is down, and link enable is set again with the link still held down
task automatic one_req_credit_setup();
  bit ok;
  wait_link(200);
  link.force_down = 1;
  for (int s = 0; s < 2; s++)
    poll_reg(s, 12'h020, 32'h6, 32'h4, 20000, "drain before the pool change", ok);
  wr(1, 12'h008, 32'h0077_0801);
  wr(0, 12'h00c, 32'h0077_0801);
  wr(0, 12'h010, 32'h0000_8000);
  wr(0, 12'h000, 32'h1);
  wr(1, 12'h000, 32'h1);
endtask

// a ReadUnique offered while bridge 0 is quiesced, and quiesce held for 300 cycles; the port
// takes it only after the clear, and it completes within the bound of its acceptance
task automatic test_quiesced_request_bound();
  tb_line_t line = home_line(1, 'h5a000);
  tb_op op;
  bit ok;
  longint t0;
  longint t_clear;
  int bound;
  bound = answer_bound();
  wait_link(200);
  link.dir[0].log_en = 1;
  wr(0, 12'h000, 32'h3);
  poll_reg(0, 12'h020, 32'h4, 32'h4, 2000, "quiesced before the request", ok);
  t0 = cycle;
  op = force_issue(0, 0, OP_RU, line);
  cycles(300);
  t_clear = cycle;
  wr(0, 12'h000, 32'h1);
  while (!op.done && cycle - t_clear < 4 * bound) @(negedge clk);
  cycles(200);

  check(op.t_accept >= t_clear, $sformatf(
        "quiesced_request_held: ReadUnique of line %0h offered at %0d was accepted at %0d, before the clear at %0d",
        line, t0, op.t_accept, t_clear));
  check(op.done && op.t_done - op.t_accept <= longint'(bound), $sformatf(
        "quiesced_request_bound: ReadUnique of line %0h accepted at %0d after quiesce answered %0d cycles after acceptance (done %0d), bound %0d",
        line, op.t_accept, (op.done ? op.t_done : longint'(cycle)) - op.t_accept, op.done, bound));
  check(op.outcome == OUT_OK, $sformatf(
        "quiesced_request_data: ReadUnique of line %0h held by quiesce ended with outcome %0d",
        line, op.outcome));
  check(count_sent(0, L_RU, line, t0) == 1, $sformatf(
        "quiesced_request_sent: ReadUnique of line %0h left on the link %0d times",
        line, count_sent(0, L_RU, line, t0)));
  final_checks();
endtask

// reads parked while the link is down, four ReadUniques behind them, and one REQ credit per
// 60 cycles
task automatic test_parked_request_bound();
  tb_op ops[$];
  longint t_last;
  int bound;
  bound = answer_bound();
  one_req_credit_setup();
  link.dir[0].log_en = 1;
  link.dir[1].log_en = 1;
  link.dir[1].crd_gap[T_REQ] = 60;
  for (int k = 0; k < 16; k++) begin
    tb_op op = new_op(OP_RS, home_line(1, 'h5b000 + tb_line_t'(k)), 0);
    sock[0].cores[k % 2].queue_op(op);
    ops.push_back(op);
    cycles(2);
  end
  cycles(20);
  link.force_down = 0;
  while (!link.up) @(negedge clk);
  for (int k = 0; k < 4; k++) begin
    tb_op op = new_op(OP_RU, home_line(1, 'h5b100 + tb_line_t'(k)), 0);
    sock[0].cores[k % 2].queue_op(op);
    ops.push_back(op);
    cycles(3);
  end
  t_last = cycle;
  while (cycle - t_last < 3 * bound) begin
    bit all_done = 1;
    foreach (ops[k]) if (!ops[k].done) all_done = 0;
    if (all_done) break;
    @(negedge clk);
  end

  foreach (ops[k]) begin
    longint age = (ops[k].done ? ops[k].t_done : longint'(cycle)) - ops[k].t_accept;
    string what = "answered";
    if (!ops[k].done) what = "not answered";
    check(ops[k].done && age <= longint'(bound), $sformatf(
          "parked_request_bound: request %0d (op %0d) of line %0h accepted at %0d %s after %0d cycles (outcome %0d), bound %0d",
          k, ops[k].kind, ops[k].line, ops[k].t_accept, what, age, ops[k].outcome, bound));
  end
  link.dir[1].crd_gap[T_REQ] = 0;
  wait_idle_bounded(20000, "parked requests");
  final_checks();
endtask

// a far ReadShared of a line the far socket wrote: the snoop before read is resent, the far
// answers reach bridge 0 together, and the fabric holds the WriteBack of the far data
task automatic test_snoop_answer_writeback_held();
  tb_line_t lines[$];
  tb_line_t line;
  tb_seen snoops[$];
  tb_op read;
  longint t0;
  longint t_release;
  longint t_down;
  int i_ack;
  int i_rsp;
  int writes;
  int timeout;
  timeout = timeout_cycles();
  line = home_line(0, 'h5d000);
  lines.push_back(line);
  wait_link(200);
  link.dir[0].log_en = 1;
  link.dir[1].log_en = 1;
  take_far_dirty(lines, 32'h5d);
  home_writebacks.delete();
  t0 = cycle;
  hold_far_answers(64'h7fff_ffff_ffff_ffff, 64'h7fff_ffff_ffff_ffff);
  sock[0].hold_req_out = 1;
  read = new_op(OP_RS, line, 0);
  sock[1].cores[1].queue_op(read);

  // the resent snoop and both far answers held in the link
  while (snoops_of(0, line, t0, snoops) < 2 && cycle - t0 < 4 * timeout) @(negedge clk);
  i_ack = -1;
  i_rsp = -1;
  while ((i_ack < 0 || i_rsp < 0) && snoops.size() >= 2 && cycle - t0 < 6 * timeout) begin
    @(negedge clk);
    i_ack = meet_held(1, 0, L_SNPCANCELACK, snoops[0].msg.tag, snoops[0].msg.gen, line);
    i_rsp = meet_held(1, 0, L_SNPRESP_I, snoops[1].msg.tag, snoops[1].msg.gen, line);
  end
  check(snoops.size() == 2 && i_ack >= 0 && i_rsp >= 0, $sformatf(
        "snoop_answer_scene: %0d snoops of line %0h, SnpCancelAck held at %0d, answer to the resent snoop held at %0d",
        snoops.size(), line, i_ack, i_rsp));
  t_release = cycle + 1;
  hold_far_answers(t_release, t_release);
  note($sformatf("snoop_answer_writeback_held: snoop at %0d, resent at %0d, far answers released at %0d",
                 snoops[0].t, snoops.size() > 1 ? snoops[1].t : 0, t_release));

  // the fabric takes no request from bridge 0 until 70 cycles after the answers arrive
  t_down = -1;
  while (cycle < t_release + longint'(link_delay) + 70) begin
    if (!link_en[0] && t_down < 0) t_down = cycle;
    @(negedge clk);
  end
  sock[0].hold_req_out = 0;
  for (int n = 0; n < 200; n++) begin
    if (!link_en[0] && t_down < 0) t_down = cycle;
    @(negedge clk);
  end
  check(t_down < 0, $sformatf(
        "snoop_answer_link_up: bridge 0 took the link down at %0d, %0d cycles after the far answers were released, while its WriteBack of line %0h waited for the fabric",
        t_down, t_down - t_release, line));
  hold_far_answers(0, 0);
  wait_idle_bounded(20000, "far read after the held WriteBack");
  writes = home_writebacks.exists(line) ? home_writebacks[line] : 0;
  check(writes == 1 && sock[0].home.mem.exists(line) && sock[0].home.mem[line] == rf.cur_data(line)
        && !(sock[0].home.mem_poison.exists(line) && sock[0].home.mem_poison[line] != 0),
        $sformatf("snoop_answer_written: line %0h written %0d times at its home, home holds the far data %0d",
                  line, writes, sock[0].home.mem.exists(line) && sock[0].home.mem[line] == rf.cur_data(line)));
  check(read.outcome == OUT_OK, $sformatf(
        "snoop_answer_read: far ReadShared of line %0h ended with outcome %0d", line, read.outcome));
  final_checks();
endtask

// home snoops of lines the far socket wrote, with every first snoop and every SnpCancelAck
// lost, so stale generations pile up until a first snoop takes the last generation of its
// snoop-tracker entry
task automatic test_snoop_gen_exhausted_link_down();
  int stale[int];
  tb_line_t line;
  longint t_round;
  longint t_down;
  int rounds;
  int tag;
  int timeout;
  bit last;
  timeout = timeout_cycles();
  wait_link(200);
  link.dir[0].log_en = 1;
  link.dir[1].log_en = 1;
  link.dir[1].drop_op_n[L_SNPCANCELACK] = 1000000;
  last = 0;
  t_round = cycle;
  tag = -1;
  for (rounds = 0; rounds < 200 && !last; rounds++) begin
    tb_line_t one[$];
    tb_seen snoops[$];
    tb_op op;
    line = home_line(0, 'h5e000 + tb_line_t'(rounds * 3));
    one.push_back(line);
    take_far_dirty(one, 32'h5e);
    op = new_op(OP_RU, line, 0);
    t_round = cycle;
    link.dir[0].drop_op_n[L_SNPU] = 1;
    sock[0].cores[0].queue_op(op);
    while (snoops_of(0, line, t_round, snoops) == 0 && cycle - t_round < 2 * timeout)
      @(negedge clk);
    if (snoops.size() == 0) break;
    tag = int'(snoops[0].msg.tag);
    if (!stale.exists(tag)) stale[tag] = 0;

    // The home's grant reaches the core 300 cycles late in the last round, so that the link
    // is down before the core takes the line the far socket may still hold.
    if (stale[tag] == 7) begin
      sock[0].home.lat_local = 300;
      last = 1;
      break;
    end
    stale[tag]++;
    while (!op.done && cycle - t_round < 6 * timeout) @(negedge clk);
    sock[0].cores[0].queue_op(new_op(OP_STORE, line, {32'h5e, 32'(rounds)}));
    cycles(20);
  end
  check(last, $sformatf(
        "snoop_gen_exhausted_scene: no snoop-tracker entry reached its last generation in %0d rounds",
        rounds));

  // the first snoop expires with no generation left
  t_down = -1;
  while (cycle - t_round < 4 * timeout) begin
    if (!link_en[0] && t_down < 0) t_down = cycle;
    @(negedge clk);
  end
  note($sformatf("snoop_gen_exhausted_link_down: entry %0d out of generations in round %0d",
                 tag, rounds + 1));
  check(t_down >= 0, $sformatf(
        "snoop_gen_exhausted_link_down: the link stayed up %0d cycles after the home snoop of line %0h, whose snoop-tracker entry %0d has no generation left for a resend",
        cycle - t_round, line, tag));
  sock[0].home.lat_local = 3;
  link.dir[1].drop_op_n[L_SNPCANCELACK] = 0;
  wait_idle_bounded(20000, "home snoops after the exhausted generations");
  drain_log(0);
  check(count_recs(0, C_GEN_EXHAUSTED) >= 1, $sformatf(
        "snoop_gen_exhausted_record: bridge 0 logged %0d generations-exhausted records",
        count_recs(0, C_GEN_EXHAUSTED)));
  final_checks();
endtask

// software clears link enable while the link controller keeps the link up for 100 cycles
task automatic test_link_en_clear_drain();
  tb_line_t lines[$];
  tb_line_t line;
  bit [31:0] v;
  bit [31:0] rx;
  longint t_clear;
  int rx_sum;
  bit ok;
  line = home_line(0, 'h5c000);
  lines.push_back(line);
  wait_link(200);
  take_far_dirty(lines, 32'h5c);
  home_writebacks.delete();

  // traffic both ways around the clear
  for (int k = 0; k < 8; k++) begin
    sock[1].cores[k % 2].queue_op(new_op(OP_RS, home_line(0, 'h5c100 + tb_line_t'(k)), 0));
    sock[0].cores[k % 2].queue_op(new_op(OP_RS, home_line(1, 'h5c200 + tb_line_t'(k)), 0));
  end
  cycles(30);
  sw_link_want[0] = 0;
  link.linger = 100;
  tx_after_clear = 0;
  tx_watch = 1;
  wr(0, 12'h000, 32'h0);
  t_clear = cycle;
  for (int k = 0; k < 4; k++) wr(0, 12'(12'h110 + 4 * k), 32'h0);

  // software polls for QUIESCED and then resets the bridge alone
  ok = 0;
  v = 0;
  while (cycle - t_clear < 5000) begin
    rd(0, 12'h020, v);
    if (v[2]) begin
      ok = 1;
      break;
    end
    cycles(4);
  end
  check(ok && !v[0] && !v[1], $sformatf(
        "swclear_quiesced_link_up: STATUS reads %08h %0d cycles after software cleared link enable, with the link controller holding the link up for 100 cycles",
        v, cycle - t_clear));
  rx_sum = 0;
  for (int k = 0; k < 4; k++) begin
    rd(0, 12'(12'h110 + 4 * k), rx);
    rx_sum += int'(rx);
  end
  check(rx_sum == 0, $sformatf(
        "swclear_rx_parsed: bridge 0 parsed %0d messages after software cleared link enable",
        rx_sum));
  check(tx_after_clear == 0, $sformatf(
        "swclear_tx_sent: bridge 0 sent %0d flits with link enable low and the link still up",
        tx_after_clear));
  tx_watch = 0;
  reset_socket(0, 8);
  link.linger = 0;
  cycles(100);
  check(sock[0].home.mem_poison.exists(line) && sock[0].home.mem_poison[line] != 0, $sformatf(
        "swclear_line_poisoned: line %0h held E by the far socket was not written poisoned at its home before QUIESCED (%0d WriteBacks)",
        line, home_writebacks.exists(line) ? home_writebacks[line] : 0));
  wait_idle_bounded(20000, "traffic after the reset");
  final_checks();
endtask

// random traffic with far faults and timeouts, with the idx outputs of both bridges watched
task automatic test_idx_zero_race();
  idx_watch = 1;
  test_race(12, 8, 30, 30, 20000);
  idx_watch = 0;
endtask

// 36 reads while the requesters hold their CompAcks for 2,000 cycles
task automatic test_compack_wait_read_data();
  tb_op ops[$];
  sock[0].compack_delay = 2000;
  wait_link(200);
  for (int k = 0; k < 36; k++) begin
    tb_op op = new_op(OP_RS, home_line(1, 'h5f800 + tb_line_t'(k)), 0);
    sock[0].cores[k % 2].queue_op(op);
    ops.push_back(op);
  end
  wait_idle_bounded(8000, "reads with their CompAcks held");
  foreach (ops[k])
    check(ops[k].outcome == OUT_OK, $sformatf(
          "compack_wait_read_data: read %0d of line %0h ended with outcome %0d at %0d (accepted at %0d)",
          k, ops[k].line, ops[k].outcome, ops[k].t_done, ops[k].t_accept));
  sock[0].compack_delay = 0;
  final_checks();
endtask

// excess credits of every type in each of 400 cycles, with the error log never read
task automatic test_overflow_flood_count();
  bit [31:0] st;
  bit [31:0] st_later;
  bit [31:0] excess;
  bit [31:0] excess_later;
  longint t_end;
  wait_link(200);
  cycles(300);
  link.dir[1].crd_flood_until = now + 401;
  t_end = now + 401;
  while (cycle < t_end + 8) @(negedge clk);
  rd(0, 12'h040, st);
  rd(0, 12'h0a4, excess);
  note($sformatf("overflow_flood_count: ERR_LOG_STATUS %08h read %0d cycles after the last excess credit, ERR_COUNT[9] %0d",
                 st, apb_last_edge[0] - t_end, excess));
  check(st[31:16] == 16'd1968, $sformatf(
        "flood_overflow_count: OVERFLOW reads %0d just after 2,000 excess credits with 32 records logged, expected 1968",
        st[31:16]));
  check(st[5:0] == 6'd32, $sformatf("flood_log_count: COUNT reads %0d, expected 32", st[5:0]));
  check(excess[15:0] >= 16'd32 && excess[15:0] <= 16'd2000, $sformatf(
        "flood_excess_count: ERR_COUNT[excess credit] reads %0d", excess[15:0]));
  cycles(1500);
  rd(0, 12'h040, st_later);
  rd(0, 12'h0a4, excess_later);
  check(st_later[31:16] == st[31:16] && excess_later == excess, $sformatf(
        "flood_counts_settled: OVERFLOW %0d and ERR_COUNT[excess credit] %0d 1,500 cycles later, %0d and %0d just after the flood",
        st_later[31:16], excess_later[15:0], st[31:16], excess[15:0]));
  final_checks();
endtask

// ten reads and one REQ credit every 30 to 40 cycles, so entries expire in the REQ send queue
// and Cancels wait for credits; kind 0 checks the requests, kind 1 the Cancels
task automatic test_slow_req_credit(int kind);
  tb_op ops[$];
  bit [7:0] sent_tag[$];
  bit [2:0] sent_gen[$];
  longint sent_t[$];
  longint t0;
  int n_dup;
  int gap_min;
  one_req_credit_setup();
  link.dir[0].log_en = 1;
  link.dir[1].log_en = 1;
  link.dir[1].crd_gap[T_REQ] = 30;
  link.dir[1].crd_gap_spread[T_REQ] = 10;
  link.force_down = 0;
  wait_link(100);
  t0 = cycle;
  for (int k = 0; k < 10; k++) begin
    tb_op op = new_op(OP_RS, home_line(1, 'h5f400 + tb_line_t'(k)), 0);
    sock[0].cores[k % 2].queue_op(op);
    ops.push_back(op);
  end
  wait_idle_bounded(10000, "reads with one REQ credit");
  cycles(1500);

  // requests that left, by tag and generation
  foreach (link.dir[0].sent_log[k]) begin
    tb_msg m = link.dir[0].sent_log[k].msg;
    if (link.dir[0].sent_log[k].t <= t0 || m.is_dat || m.op != L_RS) continue;
    sent_tag.push_back(m.tag);
    sent_gen.push_back(m.gen);
    sent_t.push_back(link.dir[0].sent_log[k].t);
  end

  if (kind == 0) begin
    foreach (ops[k]) begin
      longint ts = first_sent(0, L_RS, ops[k].line, t0);
      check(!(ops[k].outcome == OUT_ERR && ts > ops[k].t_done), $sformatf(
            "expired_request_left: read of line %0h answered ErrResp at %0d, and its request left on the link at %0d",
            ops[k].line, ops[k].t_done, ts));
    end
    foreach (link.dir[0].sent_log[k]) begin
      tb_msg m = link.dir[0].sent_log[k].msg;
      bit named = 0;
      if (link.dir[0].sent_log[k].t <= t0 || m.is_dat || m.op != L_CANCEL) continue;
      foreach (sent_tag[i])
        if (sent_tag[i] == m.tag && sent_gen[i] == m.gen) begin
          foreach (ops[j])
            if (first_sent(0, L_RS, ops[j].line, t0) == sent_t[i] && ops[j].outcome == OUT_ERR &&
                ops[j].t_done >= sent_t[i])
              named = 1;
        end
      check(named, $sformatf(
            "expired_request_cancel: Cancel of tag %0d gen %0d at %0d names no request that left before it expired",
            m.tag, m.gen, link.dir[0].sent_log[k].t));
    end
  end else begin
    gap_min = (int'(cfg_timeout[23:16]) - 1) * int'(cfg_timeout[15:0]);
    foreach (sent_tag[i]) begin
      longint copies[$];
      longint t_ack = -1;
      foreach (link.dir[0].sent_log[k]) begin
        tb_msg m = link.dir[0].sent_log[k].msg;
        if (link.dir[0].sent_log[k].t > sent_t[i] && !m.is_dat && m.op == L_CANCEL &&
            m.tag == sent_tag[i] && m.gen == sent_gen[i])
          copies.push_back(link.dir[0].sent_log[k].t);
      end
      t_ack = meet_full_in(1, L_CANCELACK, sent_tag[i], sent_gen[i], sent_t[i]);
      for (int c = 1; c < copies.size(); c++)
        check(copies[c] - copies[c-1] > longint'(gap_min), $sformatf(
              "cancel_copy_gap: Cancel of tag %0d gen %0d sent again at %0d, %0d cycles after the copy before, timeout at least %0d",
              sent_tag[i], sent_gen[i], copies[c], copies[c] - copies[c-1], gap_min + 1));
      foreach (copies[c])
        check(t_ack < 0 || copies[c] <= t_ack + 16, $sformatf(
              "cancel_copy_after_answer: Cancel of tag %0d gen %0d sent at %0d, %0d cycles after its CancelAck arrived",
              sent_tag[i], sent_gen[i], copies[c], copies[c] - t_ack));
    end
    drain_log(0);
    n_dup = 0;
    foreach (log_recs[0][i])
      if ((log_recs[0][i].cause == C_DUPLICATE || log_recs[0][i].cause == C_ORPHAN) &&
          log_recs[0][i].op == int'(L_CANCELACK))
        n_dup++;
    check(n_dup == 0, $sformatf(
          "cancel_answer_logged: bridge 0 logged %0d CancelAcks of the far bridge as duplicate or orphan responses",
          n_dup));
  end
  link.dir[1].crd_gap[T_REQ] = 0;
  link.dir[1].crd_gap_spread[T_REQ] = 0;
  foreach (ops[k]) if (ops[k].outcome == OUT_ERR) ops[k].expect_err = 1;
  final_checks();
endtask

// the header flit that carries the far socket's written data as SnpRespData_I is flagged
task automatic test_flagged_snoop_data_poison();
  tb_line_t lines[$];
  tb_line_t line;
  tb_seen snoops[$];
  tb_op op;
  longint t0;
  int timeout;
  timeout = timeout_cycles();
  line = home_line(0, 'h5f000);
  lines.push_back(line);
  wait_link(200);
  link.dir[0].log_en = 1;
  link.dir[1].log_en = 1;
  take_far_dirty(lines, 32'h5f);
  drain_log(0);
  log_recs[0].delete();
  snoop_watch_line[0] = line;
  snoop_watch_name[0] = "flagged_snoop_answer";
  snoop_watch_answers[0] = 0;
  snoop_watch_on[0] = 1;
  link.dir[1].flag_hdr_dat_op = int'(D_SNPDATA_I);
  link.dir[1].flag_hdr_dat_n = 1;
  t0 = cycle;
  op = new_op(OP_RU, line, 0);
  sock[0].cores[0].queue_op(op);
  while (!op.done && cycle - t0 < 8 * timeout) @(negedge clk);
  cycles(200);
  snoop_watch_on[0] = 0;

  check(snoop_watch_answers[0] == 1, $sformatf(
        "flagged_snoop_answer_count: bridge 0 answered its home's snoop of line %0h %0d times",
        line, snoop_watch_answers[0]));
  check(link_en[0] && link_en[1], "flagged_snoop_link_up: the link went down");
  check(snoops_of(0, line, t0, snoops) == 2 && link.dir[1].flag_hdr_dat_n == 0, $sformatf(
        "flagged_snoop_scene: %0d snoops of line %0h, %0d flags left", snoops.size(), line,
        link.dir[1].flag_hdr_dat_n));
  link.dir[1].flag_hdr_dat_n = 0;
  wait_idle_bounded(20000, "home read after the flagged snoop data");
  final_checks();
endtask

// the local caches answer a far snoop with dirty data 20 cycles after its SnpCancel arrived,
// which reaches the snoop at the caches because the link loses the resent snoop ahead of it
task automatic test_cancelled_snoop_data_sent();
  tb_line_t lines[$];
  tb_line_t line;
  tb_seen snoops[$];
  tb_op op;
  longint t0;
  longint t_cancel;
  int seq_data;
  int seq_ack;
  int taken;
  int timeout;
  timeout = timeout_cycles();
  wait_link(200);
  link.dir[0].log_en = 1;
  link.dir[1].log_en = 1;
  take_dirty(0, 1, 'h5f100, 1, lines);
  line = lines[0];
  snoop_watch_line[1] = line;
  snoop_watch_name[1] = "cancelled_snoop_answer";
  snoop_watch_answers[1] = 0;
  snoop_watch_on[1] = 1;
  taken = sock[0].n_far_snoops;
  sock[0].snoop_lat = 100000;
  t0 = cycle;
  op = new_op(OP_RU, line, 0);
  sock[1].cores[0].queue_op(op);

  while (snoops_of(1, line, t0, snoops) == 0 && cycle - t0 < 4 * timeout) @(negedge clk);
  link.dir[1].drop_op_n[L_SNPU] = 1;
  while (sock[0].n_far_snoops == taken && cycle - t0 < 4 * timeout) @(negedge clk);
  sock[0].snoop_lat = 2;
  t_cancel = -1;
  while (t_cancel < 0 && cycle - t0 < 6 * timeout) begin
    @(negedge clk);
    foreach (link.dir[1].recv_log[k])
      if (link.dir[1].recv_log[k].t > t0 && !link.dir[1].recv_log[k].msg.is_dat &&
          link.dir[1].recv_log[k].msg.op == L_SNPCANCEL)
        t_cancel = link.dir[1].recv_log[k].t;
  end
  cycles(20);
  foreach (sock[0].q_dat[k]) if (sock[0].q_dat[k].t_ready > now + 1000) sock[0].q_dat[k].t_ready = now;
  foreach (sock[0].q_rsp[k]) if (sock[0].q_rsp[k].t_ready > now + 1000) sock[0].q_rsp[k].t_ready = now;
  while (!op.done && cycle - t0 < 10 * timeout) @(negedge clk);
  cycles(200);
  snoop_watch_on[1] = 0;

  // the cancelled snoop's data leaves ahead of its SnpCancelAck
  void'(snoops_of(1, line, t0, snoops));
  seq_data = -1;
  seq_ack = -1;
  foreach (link.dir[0].sent_log[k]) begin
    tb_msg m = link.dir[0].sent_log[k].msg;
    if (link.dir[0].sent_log[k].t <= t0 || m.tag != snoops[0].msg.tag ||
        m.gen != snoops[0].msg.gen)
      continue;
    if (m.is_dat && (m.op[2:0] == D_SNPDATA_I || m.op[2:0] == D_SNPDATA_S) && seq_data < 0)
      seq_data = m.seq;
    if (!m.is_dat && m.op == L_SNPCANCELACK && seq_ack < 0) seq_ack = m.seq;
  end
  check(seq_data > 0 && seq_ack > 0 && seq_data < seq_ack, $sformatf(
        "cancelled_snoop_data_sent: bridge 0 sent the data of the cancelled snoop of line %0h (tag %0d gen %0d) as message %0d and its SnpCancelAck as message %0d",
        line, snoops[0].msg.tag, snoops[0].msg.gen, seq_data, seq_ack));
  check(snoop_watch_answers[1] == 1, $sformatf(
        "cancelled_snoop_answer_count: bridge 1 answered its home's snoop of line %0h %0d times",
        line, snoop_watch_answers[1]));
  check(snoops.size() == 2 && t_cancel > 0, $sformatf(
        "cancelled_snoop_scene: %0d snoops of line %0h from bridge 1, SnpCancel arrived at %0d",
        snoops.size(), line, t_cancel));
  link.dir[1].drop_op_n[L_SNPU] = 0;
  wait_idle_bounded(20000, "far read after the cancelled snoop");
  final_checks();
endtask

bit flush_watch;
bit flush_link_en_seen;

// Bridge 0 is reset alone, and its caches take 400 cycles to flush. Software sets
// CTRL.LINK_EN during the flush and clears it again before the flush ends. The clear starts a
// drain, so STATUS.QUIESCED stays low until the flush is done and the sweep of every filter
// set has run, and o_link_en stays low until software sets it again.
task automatic test_flush_link_en_clear();
  bit [31:0] v;
  bit [31:0] ctrl;
  int sets;
  longint t0;
  longint t_clear;
  longint t_quiesced;
  longint t_reset;
  tb_op ops[$];
  wait_link(200);
  read_filter_sets(0, sets);
  sw_link_want[0] = 0;
  flush_len[0] = 400;
  @(negedge clk);
  t_reset = cycle;
  rst_cnt[0] = 8;
  cycles(9);
  t0 = cycle;
  while (!flush_req[0] && cycle - t0 < 50) @(negedge clk);
  check(flush_req[0], "flush_clear_scene: no flush request within 50 cycles of the reset");
  rd(0, 12'h020, v);
  check(v[3] && !v[1] && !v[0], $sformatf(
        "flush_clear_status: STATUS reads %08h during the flush after reset, expected FLUSH 1, DRAINING 0 and LINK_UP 0",
        v));

  // set and clear link enable while the flush runs
  flush_watch = 1;
  flush_link_en_seen = 0;
  fork
    begin
      while (flush_watch) begin
        @(negedge clk);
        if (link_en[0]) flush_link_en_seen = 1;
      end
    end
  join_none
  wr(0, 12'h000, 32'h1);
  rd(0, 12'h000, ctrl);
  check(ctrl[0], $sformatf("flush_clear_kept: CTRL reads %08h after a write of 1 during the flush",
                           ctrl));
  cycles(20);
  check(flush_req[0] && flush_done_at[0] < t_reset, "flush_clear_scene: the flush ended before the clear");
  wr(0, 12'h000, 32'h0);
  t_clear = apb_last_edge[0];

  // a drain runs, and QUIESCED rises only once it has finished
  cycles(4);
  rd(0, 12'h020, v);
  check(v[1] && !v[2], $sformatf(
        "flush_clear_drain: STATUS reads %08h 4 cycles after the clear, expected DRAINING 1 and QUIESCED 0",
        v));
  t_quiesced = 0;
  while (cycle - t_clear < 20000) begin
    rd(0, 12'h020, v);
    if (v[2]) begin
      t_quiesced = apb_last_edge[0];
      break;
    end
    cycles(4);
  end
  check(t_quiesced > 0 && !v[1] && !v[3], $sformatf(
        "flush_clear_quiesced: STATUS reads %08h %0d cycles after the clear, expected QUIESCED 1, DRAINING 0 and FLUSH 0",
        v, cycle - t_clear));
  check(t_quiesced - t_clear >= longint'(sets), $sformatf(
        "flush_clear_sweep: QUIESCED read %0d cycles after the clear, sooner than a sweep of %0d sets",
        t_quiesced - t_clear, sets));
  check(flush_done_at[0] > t_clear && flush_done_at[0] < t_quiesced, $sformatf(
        "flush_clear_flush_done: last flush done at %0d, clear at %0d, QUIESCED read at %0d",
        flush_done_at[0], t_clear, t_quiesced));
  rd(0, 12'h000, ctrl);
  check(!ctrl[0], $sformatf("flush_clear_ctrl: CTRL reads %08h after the drain", ctrl));
  cycles(200);
  flush_watch = 0;
  check(!flush_link_en_seen, "flush_clear_link_en: o_link_en rose after software cleared CTRL.LINK_EN");

  // software enables the link again, and reads cross both ways
  t0 = cycle;
  while (flush_req[0] && cycle - t0 < 2000) @(negedge clk);
  check(!flush_req[0], "flush_clear_scene: the flush request stayed high");
  flush_len[0] = 4;
  enable_link(0);
  wait_link(200);
  for (int k = 0; k < 4; k++) begin
    tb_op op = new_op(OP_RS, home_line(1 - k % 2, 'h6c00 + tb_line_t'(k)), 0);
    sock[k % 2].cores[k / 2].queue_op(op);
    ops.push_back(op);
  end
  wait_idle_bounded(5000, "reads after the drain");
  foreach (ops[k])
    check(ops[k].outcome == OUT_OK, $sformatf(
          "flush_clear_traffic: read of line %0h after the link came back ended with outcome %0d",
          ops[k].line, ops[k].outcome));
  final_checks();
endtask

task automatic run_bound_test(output bit found);
  found = 1;
  case (test_name)
    "quiesced_request_bound": test_quiesced_request_bound();
    "parked_request_bound": test_parked_request_bound();
    "snoop_answer_writeback_held": test_snoop_answer_writeback_held();
    "snoop_gen_exhausted_link_down": test_snoop_gen_exhausted_link_down();
    "link_en_clear_drain": test_link_en_clear_drain();
    "idx_zero_race": test_idx_zero_race();
    "compack_wait_read_data": test_compack_wait_read_data();
    "overflow_flood_count": test_overflow_flood_count();
    "expired_request_unsent": test_slow_req_credit(0);
    "cancel_copy_spacing": test_slow_req_credit(1);
    "flagged_snoop_data_poison": test_flagged_snoop_data_poison();
    "cancelled_snoop_data_sent": test_cancelled_snoop_data_sent();
    "flush_link_en_clear": test_flush_link_en_clear();
    default: found = 0;
  endcase
endtask
