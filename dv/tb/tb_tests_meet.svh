// handshakes at bridge 0 that the meeting tests time against
longint meet_ack_at[$];
longint meet_snoop_out[tb_line_t];
longint meet_irq_rise[$];
bit meet_irq_last;

always @(negedge clk) begin
  if (started && rst_n[0]) begin
    if (rsp_in_valid[0] && rsp_in_ready[0] && rsp_in_opcode[0] == R_COMPACK)
      meet_ack_at.push_back(cycle);
    if (snp_out_valid[0] && snp_out_ready[0])
      meet_snoop_out[tb_line_t'(snp_out_addr[0])] = cycle;
    if (irq[0] && !meet_irq_last) meet_irq_rise.push_back(cycle);
    meet_irq_last = irq[0];
  end
end

function automatic longint meet_first_ack(longint after);
  foreach (meet_ack_at[k]) if (meet_ack_at[k] > after) return meet_ack_at[k];
  return -1;
endfunction

// cycle in which bridge 1-d saw the data flit of a line with this tag and generation
function automatic longint meet_data_in(int d, bit [7:0] tag, bit [2:0] gen, longint after);
  foreach (link.dir[d].recv_log[k]) begin
    tb_seen e = link.dir[d].recv_log[k];
    if (e.t > after && e.data_flit && e.msg.tag == tag && e.msg.gen == gen) return e.t;
  end
  return -1;
endfunction

// cycle in which bridge 1-d saw a full-slot message, -1 when it did not
function automatic longint meet_full_in(int d, bit [4:0] op, bit [7:0] tag, bit [2:0] gen,
                                        longint after);
  foreach (link.dir[d].recv_log[k]) begin
    tb_seen e = link.dir[d].recv_log[k];
    if (e.t > after && !e.msg.is_dat && e.msg.op == op && e.msg.tag == tag && e.msg.gen == gen)
      return e.t;
  end
  return -1;
endfunction

// last link message of one opcode and line from socket src after a cycle, 0 when none
function automatic longint meet_sent_after(int src, bit [4:0] op, tb_line_t line, longint after);
  longint t = 0;
  foreach (link.dir[src].sent_log[k]) begin
    tb_msg m = link.dir[src].sent_log[k].msg;
    if (link.dir[src].sent_log[k].t > after && !m.is_dat && m.op == op && m.addr == line)
      t = link.dir[src].sent_log[k].t;
  end
  return t;
endfunction

function automatic int meet_count_sent(int src, bit [4:0] op, bit [7:0] tag, bit [2:0] gen,
                                       longint after);
  int n = 0;
  foreach (link.dir[src].sent_log[k]) begin
    tb_msg m = link.dir[src].sent_log[k].msg;
    if (link.dir[src].sent_log[k].t > after && !m.is_dat && m.op == op && m.tag == tag &&
        m.gen == gen)
      n++;
  end
  return n;
endfunction

// place of a message in the link's hold queue from socket src, -1 when absent
function automatic int meet_held(int src, bit is_dat, bit [4:0] op, bit [7:0] tag, bit [2:0] gen,
                                 tb_line_t line);
  foreach (link.dir[src].hold_q[k]) begin
    tb_msg m = link.dir[src].hold_q[k];
    if (m.is_dat != is_dat) continue;
    if (is_dat && m.tag == tag && m.gen == gen && m.op[2:0] <= D_COMPDATA_E) return k;
    if (!is_dat && m.op == op && (op == L_SNPU ? m.addr == line : (m.tag == tag && m.gen == gen)))
      return k;
  end
  return -1;
endfunction

// held messages up to and including place first leave at the first cycle, the rest at the second
function automatic void meet_release(int src, int first, longint t_first, longint t_rest);
  for (int c = 0; c < 4; c++) link.dir[src].hold_until[c] = 0;
  foreach (link.dir[src].hold_q[k])
    link.dir[src].hold_q[k].t_release = (k <= first) ? t_first : t_rest;
endfunction

// records of bridge s from place n0 on, by cause
function automatic int meet_recs(int s, int n0, int cause);
  int n = 0;
  for (int i = n0; i < log_recs[s].size(); i++) if (log_recs[s][i].cause == cause) n++;
  return n;
endfunction

function automatic string meet_rec_list(int s, int n0);
  string txt = "";
  for (int i = n0; i < log_recs[s].size(); i++) txt = {txt, " ", log_recs[s][i].str()};
  return txt;
endfunction

// the CompData of a read lands from ten cycles before to ten cycles after its expiry
task automatic test_meet_timeout_data();
  int timeout;
  tb_op op;
  bit [7:0] tag;
  bit [2:0] gen;
  longint t_sent;
  longint round_trip;
  int n_data;
  int n_err;
  string pattern;
  timeout = timeout_cycles();
  wait_link(200);
  link.dir[0].log_en = 1;
  link.dir[1].log_en = 1;

  // round trip with the far home answering at once
  op = new_op(OP_RS, home_line(1, 'h4000), 0);
  sock[0].cores[0].queue_op(op);
  wait_done(op, 2000, "calibration read");
  wait_sent(0, L_RS, op.line, 10, tag, gen, t_sent);
  round_trip = meet_data_in(1, tag, gen, op.t_accept) - op.t_accept;
  note($sformatf("meet_timeout_data: data flit arrives %0d cycles after acceptance, timeout %0d",
                 round_trip, timeout));
  check(round_trip > 0 && round_trip < longint'(timeout) - 20,
        "calibration read leaves room for the sweep");

  n_data = 0;
  n_err = 0;
  pattern = "";
  for (int k = -10; k <= 10; k++) begin
    tb_line_t line = home_line(1, tb_line_t'('h4100 + k + 10));
    longint t_data;
    longint t_ack;
    int n0;
    int n_cancel;
    int n_ack;
    int n_late;
    sock[1].home.lat_bridge = 4 + timeout - int'(round_trip) + k;
    op = new_op(OP_RS, line, 0);
    sock[0].cores[0].queue_op(op);
    wait_done(op, 3 * timeout, $sformatf("read %0d", k));
    wait_sent(0, L_RS, line, 10, tag, gen, t_sent);

    // a Cancel follows an error, and its CancelAck comes back
    if (op.outcome == OUT_ERR) begin
      longint t0 = cycle;
      while (meet_full_in(1, L_CANCELACK, tag, gen, t_sent) < 0 && cycle - t0 < 4 * timeout)
        @(negedge clk);
    end
    wait_idle_bounded(4 * timeout, "timeout sweep");
    cycles(200);
    n0 = log_recs[0].size();
    drain_log(0);
    t_data = meet_data_in(1, tag, gen, t_sent);
    t_ack = meet_full_in(1, L_CANCELACK, tag, gen, t_sent);
    n_cancel = meet_count_sent(0, L_CANCEL, tag, gen, t_sent);
    n_ack = 0;
    foreach (link.dir[1].recv_log[i])
      if (link.dir[1].recv_log[i].t > t_sent && !link.dir[1].recv_log[i].msg.is_dat &&
          link.dir[1].recv_log[i].msg.op == L_CANCELACK && link.dir[1].recv_log[i].msg.tag == tag &&
          link.dir[1].recv_log[i].msg.gen == gen)
        n_ack++;
    n_late = meet_recs(0, n0, C_LATE);
    if (op.outcome == OUT_OK) begin
      n_data++;
      pattern = {pattern, "D"};
      check(log_recs[0].size() == n0 && n_cancel == 0, $sformatf(
            "read %0d answered with data but %0d Cancels sent and records:%s", k, n_cancel,
            meet_rec_list(0, n0)));
    end else begin
      n_err++;
      pattern = {pattern, "E"};
      check(op.outcome == OUT_ERR, $sformatf("read %0d ended with outcome %0d", k, op.outcome));
      check(op.t_done - op.t_accept <= longint'(timeout + TRACKER_DEPTH + 17), $sformatf(
            "read %0d answered ErrResp %0d cycles after acceptance", k, op.t_done - op.t_accept));
      check(n_cancel >= 1 && t_ack > 0, $sformatf(
            "read %0d timed out: %0d Cancels sent, CancelAck at %0d", k, n_cancel, t_ack));
      check(meet_recs(0, n0, C_TIMEOUT) == 1 && n_late == (t_data > 0 ? 1 : 0) &&
            log_recs[0].size() - n0 == 1 + n_late, $sformatf(
            "read %0d timed out with its data %s, %0d Cancels and %0d CancelAcks: records%s", k,
            t_data > 0 ? "arriving late" : "never sent", n_cancel, n_ack, meet_rec_list(0, n0)));
      foreach (log_recs[0][i]) begin
        if (i < n0) continue;
        if (log_recs[0][i].cause == C_TIMEOUT)
          check(log_recs[0][i].cls == 0 && log_recs[0][i].op == int'(L_RS) &&
                log_recs[0][i].tag == int'(tag) && log_recs[0][i].gen == int'(gen),
                $sformatf("read %0d timeout record %s", k, log_recs[0][i].str()));
        if (log_recs[0][i].cause == C_LATE)
          check(log_recs[0][i].cls == 3 && log_recs[0][i].tag == int'(tag) &&
                log_recs[0][i].gen == int'(gen),
                $sformatf("read %0d late record %s", k, log_recs[0][i].str()));
      end
    end
  end
  sock[1].home.lat_bridge = 4;
  note($sformatf("meet_timeout_data: outcomes from 10 cycles early to 10 late: %s", pattern));
  check(n_data > 0 && n_err > 0, $sformatf(
        "the sweep never crossed the expiry (%0d answered with data, %0d with ErrResp)", n_data,
        n_err));
  final_checks();
endtask

// a late CompData and the CancelAck of its generation arrive back to back, in one header
// flit (gap -1) or one to three cycles apart
task automatic test_meet_cancelack_late();
  int timeout;
  int allocs;
  longint t0;
  timeout = timeout_cycles();
  wait_link(200);
  link.dir[0].log_en = 1;
  link.dir[1].log_en = 1;
  for (int g = -1; g <= 4; g++) begin
    tb_line_t line = home_line(1, tb_line_t'('h4400 + g + 1));
    tb_op op = new_op(OP_RS, line, 0);
    bit [7:0] tag;
    bit [2:0] gen;
    longint t_sent;
    longint t_data;
    longint t_ack;
    int i_dat;
    int i_ack;
    int n0;
    int n_cancel;
    int n_ack;
    op.expect_err = 1;
    sock[0].cores[0].queue_op(op);
    wait_sent(0, L_RS, line, 500, tag, gen, t_sent);
    check(t_sent != 0, $sformatf("gap %0d: ReadShared never left", g));
    link.dir[1].hold_until[2] = now + 100000;
    link.dir[1].hold_until[3] = now + 100000;
    wait_done(op, 2 * timeout, $sformatf("gap %0d: read with its data held", g));

    // the far bridge answers the Cancel at once, behind the data it already sent
    t0 = cycle;
    i_ack = -1;
    while (i_ack < 0 && cycle - t0 < timeout) begin
      @(negedge clk);
      i_ack = meet_held(1, 0, L_CANCELACK, tag, gen, line);
    end
    i_dat = meet_held(1, 1, 0, tag, gen, line);
    check(i_ack > i_dat && i_dat >= 0, $sformatf(
          "gap %0d: held CompData at %0d and CancelAck at %0d", g, i_dat, i_ack));
    if (i_ack < 0 || i_dat < 0) begin
      meet_release(1, 0, now, now);
      wait_idle_bounded(4 * timeout, "cancel sweep");
      continue;
    end
    if (g < 0) begin
      tb_msg ack = link.dir[1].hold_q[i_ack];
      link.dir[1].hold_q.delete(i_ack);
      ack.hdr_num = link.dir[1].hold_q[i_dat].hdr_num;
      link.dir[1].hold_q.insert(i_dat, ack);
      meet_release(1, i_dat + 1, now + 2, now + 2);
    end else begin
      meet_release(1, i_dat, now + 2, now + 2 + g);
    end
    wait_idle_bounded(4 * timeout, "cancel sweep");
    cycles(100);

    n0 = log_recs[0].size();
    drain_log(0);
    t_data = meet_data_in(1, tag, gen, t_sent);
    t_ack = meet_full_in(1, L_CANCELACK, tag, gen, t_sent);
    n_cancel = meet_count_sent(0, L_CANCEL, tag, gen, t_sent);
    n_ack = 0;
    foreach (link.dir[1].recv_log[i])
      if (link.dir[1].recv_log[i].t > t_sent && !link.dir[1].recv_log[i].msg.is_dat &&
          link.dir[1].recv_log[i].msg.op == L_CANCELACK && link.dir[1].recv_log[i].msg.tag == tag &&
          link.dir[1].recv_log[i].msg.gen == gen)
        n_ack++;
    note($sformatf("gap %0d: data flit at %0d, CancelAck at %0d, %0d Cancels", g, t_data, t_ack,
                   n_cancel));
    check(t_data > 0 && t_ack > 0, $sformatf("gap %0d: data or CancelAck never arrived", g));
    check(meet_recs(0, n0, C_TIMEOUT) == 1 && meet_recs(0, n0, C_LATE) == 1 &&
          log_recs[0].size() - n0 == 2, $sformatf(
          "gap %0d: expected one timeout and one late response, %0d CancelAcks, got%s", g, n_ack,
          meet_rec_list(0, n0)));
    foreach (log_recs[0][i])
      if (i >= n0 && log_recs[0][i].cause == C_LATE)
        check(log_recs[0][i].cls == 3 && log_recs[0][i].op == int'(D_COMPDATA_S) &&
              log_recs[0][i].tag == int'(tag) && log_recs[0][i].gen == int'(gen),
              $sformatf("gap %0d: late record %s", g, log_recs[0][i].str()));
  end

  // every stale mark cleared, so a read stream reuses the generations without a record
  flow_depth = 64;
  flow_next = home_line(1, 'h8000);
  flow_on = 1;
  cycles(4000);
  flow_on = 0;
  wait_idle_bounded(20000, "read stream after the cancels");
  allocs = log_recs[0].size();
  drain_log(0);
  drain_log(1);
  check(log_recs[0].size() == allocs && log_recs[1].size() == 0, $sformatf(
        "read stream after the cancels raised records:%s", meet_rec_list(0, allocs)));
  final_checks();
endtask

// a local request reaches the bridge around the cycle its line's CompAck-table entry or
// outbound WriteBack entry frees
task automatic test_meet_line_free();
  int deltas[int];
  longint wd_delay;
  wait_link(200);
  link.dir[0].log_en = 1;
  link.dir[1].log_en = 1;
  sock[0].compack_delay = 16;

  // read behind a read, around the first read's CompAck
  for (int k = -6; k <= 6; k++) begin
    tb_line_t line = home_line(1, tb_line_t'('h4800 + k + 6));
    tb_op first = new_op(OP_RS, line, 0);
    tb_op second;
    longint t_ack;
    longint t_second;
    sock[0].cores[0].queue_op(first);
    wait_done(first, 2000, "first read");
    while (cycle < first.t_data + 16 + k) @(negedge clk);
    second = force_issue(0, 1, OP_RS, line);
    wait_done(second, 3000, $sformatf("read %0d behind a read", k));
    t_ack = meet_first_ack(first.t_data);
    t_second = meet_sent_after(0, L_RS, line, first.t_accept);
    deltas[int'(second.t_accept - t_ack)] = 1;
    check(second.outcome == OUT_OK && second.t_done - second.t_accept < 1000, $sformatf(
          "read %0d behind a read ended with outcome %0d after %0d cycles", k, second.outcome,
          second.t_done - second.t_accept));
    check(t_ack > 0 && t_second > t_ack, $sformatf(
          "read %0d accepted %0d cycles from the CompAck at %0d left on the link at %0d", k,
          second.t_accept - t_ack, t_ack, t_second));
  end
  check(deltas.exists(-1) && deltas.exists(0) && deltas.exists(1),
        "reads behind a read missed the cycle of the CompAck");
  deltas.delete();
  sock[0].compack_delay = 0;
  wait_idle_bounded(5000, "reads behind reads");

  // read behind a WriteBack, around the cycle its WriteData leaves
  wd_delay = -1;
  for (int k = -7; k <= 6; k++) begin
    tb_line_t line = home_line(1, tb_line_t'('h4900 + k + 7));
    tb_op wb;
    tb_op second;
    longint t_queue;
    longint t_wd;
    longint t_second;
    bit [7:0] tag;
    bit [2:0] gen;
    sock[0].cores[0].queue_op(new_op(OP_RU, line, 0));
    sock[0].cores[0].queue_op(new_op(OP_STORE, line, {32'h11ee, 32'(k + 7)}));
    wait_idle_bounded(3000, "line taken for the WriteBack");
    wb = new_op(OP_WB, line, 0);
    t_queue = cycle;
    sock[0].cores[0].queue_op(wb);
    if (wd_delay >= 0) begin
      while (cycle < t_queue + wd_delay + k - 1) @(negedge clk);
      second = force_issue(0, 1, OP_RS, line);
    end
    wait_idle_bounded(3000, "read behind a WriteBack");
    wait_sent(0, L_WB, line, 10, tag, gen, t_wd);
    t_wd = -1;
    foreach (link.dir[0].sent_log[i])
      if (link.dir[0].sent_log[i].t > t_queue && link.dir[0].sent_log[i].data_flit &&
          link.dir[0].sent_log[i].msg.tag == tag && link.dir[0].sent_log[i].msg.gen == gen &&
          link.dir[0].sent_log[i].msg.op[2:0] == D_WRITEDATA)
        t_wd = link.dir[0].sent_log[i].t;
    check(t_wd > 0, $sformatf("WriteBack %0d: WriteData never left", k));
    if (wd_delay < 0) begin
      wd_delay = t_wd - t_queue;
      note($sformatf("meet_line_free: WriteData leaves %0d cycles after the WriteBack is queued",
                     wd_delay));
      continue;
    end
    t_second = meet_sent_after(0, L_RS, line, t_queue);
    deltas[int'(second.t_accept - t_wd)] = 1;
    check(second.outcome == OUT_OK && second.t_done - second.t_accept < 1000, $sformatf(
          "read %0d behind a WriteBack ended with outcome %0d after %0d cycles", k,
          second.outcome, second.t_done - second.t_accept));
    check(t_second > t_wd, $sformatf(
          "read %0d accepted %0d cycles from the WriteData at %0d left on the link at %0d", k,
          second.t_accept - t_wd, t_wd, t_second));
  end
  begin
    string txt = "";
    foreach (deltas[d]) txt = {txt, $sformatf(" %0d", d)};
    note($sformatf("meet_line_free: reads accepted at these cycles from the WriteData:%s", txt));
  end
  check(deltas.exists(-1) && deltas.exists(0) && deltas.exists(1),
        "reads behind a WriteBack missed the cycle of the WriteData");
  final_checks();
endtask

// a far snoop arrives from one to six cycles after the data flit of the read it follows
task automatic test_meet_snoop_data();
  wait_link(200);
  link.dir[0].log_en = 1;
  link.dir[1].log_en = 1;
  sock[0].compack_delay = 30;
  sock[0].check_ack_order = 1;
  for (int s = 1; s <= 6; s++) begin
    tb_line_t line = home_line(1, tb_line_t'('h4a00 + s));
    tb_op read_op = new_op(OP_RS, line, 0);
    tb_op ru = new_op(OP_RU, line, 0);
    bit [7:0] tag;
    bit [2:0] gen;
    longint t_sent;
    longint t0;
    longint t_data;
    longint t_ack;
    int i_dat;
    int i_snp;
    sock[0].cores[0].queue_op(read_op);
    wait_sent(0, L_RS, line, 500, tag, gen, t_sent);
    link.dir[1].hold_until[3] = now + 100000;

    // the far home orders the read first, then snoops for its own core
    t0 = cycle;
    while (!sock[1].home.busy.exists(line) && cycle - t0 < 500) @(negedge clk);
    sock[1].cores[0].queue_op(ru);
    i_snp = -1;
    while (i_snp < 0 && cycle - t0 < 3000) begin
      @(negedge clk);
      i_snp = meet_held(1, 0, L_SNPU, 0, 0, line);
    end
    i_dat = meet_held(1, 1, 0, tag, gen, line);
    check(i_snp > i_dat && i_dat >= 0, $sformatf(
          "spacing %0d: held CompData at %0d and SnpUnique at %0d", s, i_dat, i_snp));
    meet_release(1, i_dat, now + 2, now + 3 + s);
    wait_idle_bounded(5000, "snoop behind data");

    t_data = meet_data_in(1, tag, gen, t_sent);
    t_ack = meet_first_ack(read_op.t_data);
    t0 = -1;
    foreach (link.dir[1].recv_log[i])
      if (link.dir[1].recv_log[i].t > t_sent && !link.dir[1].recv_log[i].msg.is_dat &&
          link.dir[1].recv_log[i].msg.op == L_SNPU && link.dir[1].recv_log[i].msg.addr == line)
        t0 = link.dir[1].recv_log[i].t;
    note($sformatf("spacing %0d: data flit at %0d, SnpUnique %0d cycles later, CompAck at %0d, snoop of the caches at %0d",
                   s, t_data, t0 - t_data, t_ack, meet_snoop_out.exists(line) ? meet_snoop_out[line] : -1));
    check(read_op.outcome == OUT_OK && ru.outcome == OUT_OK, $sformatf(
          "spacing %0d: read outcome %0d, far ReadUnique outcome %0d", s, read_op.outcome,
          ru.outcome));
    check(t0 - t_data == longint'(s), $sformatf("spacing %0d: snoop arrived %0d cycles after the data",
                                               s, t0 - t_data));
    check(meet_snoop_out.exists(line) && t_ack > 0 && meet_snoop_out[line] > t_ack, $sformatf(
          "spacing %0d: snoop reached the caches at %0d, before the CompAck at %0d", s,
          meet_snoop_out.exists(line) ? meet_snoop_out[line] : -1, t_ack));
  end
  final_checks();
endtask

localparam int MEET_RS = 0, MEET_RU = 1, MEET_WB = 2, MEET_SNPS = 3, MEET_SNPU = 4;
localparam int MEET_BI = 5;

function automatic string meet_kind_name(int kind);
  case (kind)
    MEET_RS: return "ReadShared";
    MEET_RU: return "ReadUnique";
    MEET_WB: return "WriteBack";
    MEET_SNPS: return "SnpShared";
    MEET_SNPU: return "SnpUnique";
    default: return "eviction";
  endcase
endfunction

// the far core takes the line dirty when the kind needs it
function automatic void meet_prepare(int kind, tb_line_t line, int c);
  if (kind == MEET_WB || kind == MEET_SNPS || kind == MEET_SNPU) begin
    sock[1].cores[c].queue_op(new_op(OP_RU, line, 0));
    sock[1].cores[c].queue_op(new_op(OP_STORE, line, {32'h5e70, 32'(cycle)}));
  end
endfunction

// far kinds start at a core of socket 1, home snoops at a core of socket 0
function automatic void meet_start(int kind, tb_line_t line, int c);
  case (kind)
    MEET_RU: sock[1].cores[c].queue_op(new_op(OP_RU, line, 0));
    MEET_WB: sock[1].cores[c].queue_op(new_op(OP_WB, line, 0));
    MEET_SNPS: sock[0].cores[c].queue_op(new_op(OP_RS, line, 0));
    MEET_SNPU: sock[0].cores[c].queue_op(new_op(OP_RU, line, 0));
    default: sock[1].cores[c].queue_op(new_op(OP_RS, line, 0));
  endcase
endfunction

// cycle in which the kind's request or snoop reached bridge 0, -1 when it did not
function automatic longint meet_arrival(int kind, tb_line_t line, longint after);
  bit [4:0] op;
  if (kind == MEET_SNPS || kind == MEET_SNPU)
    return (snoop_accepted.exists(line) && snoop_accepted[line] > after) ? snoop_accepted[line] : -1;
  op = (kind == MEET_RU) ? L_RU : (kind == MEET_WB) ? L_WB : L_RS;
  foreach (link.dir[1].recv_log[k]) begin
    tb_msg m = link.dir[1].recv_log[k].msg;
    if (link.dir[1].recv_log[k].t > after && !m.is_dat && m.op == op && m.addr == line)
      return link.dir[1].recv_log[k].t;
  end
  return -1;
endfunction

// both kinds start so that they reach bridge 0 gap cycles apart
task automatic meet_pair(int kind_a, tb_line_t line_a, int kind_b, tb_line_t line_b, int gap,
                         ref longint delay[6], output longint seen);
  longint t0 = cycle;
  longint most = (delay[kind_a] > delay[kind_b] - gap) ? delay[kind_a] : delay[kind_b] - gap;
  bit started_a = 0;
  bit started_b = 0;
  while (!(started_a && started_b)) begin
    if (!started_a && cycle >= t0 + most - delay[kind_a]) begin
      meet_start(kind_a, line_a, 0);
      started_a = 1;
    end
    if (!started_b && cycle >= t0 + most - delay[kind_b] + gap) begin
      meet_start(kind_b, line_b, 1);
      started_b = 1;
    end
    if (!(started_a && started_b)) @(negedge clk);
  end
  wait_idle_bounded(20000, "filter set pair");
  seen = meet_arrival(kind_b, line_b, t0) - meet_arrival(kind_a, line_a, t0);
endtask

// every line a far core may still hold is written there and then read unique here, which
// finds it only through the filter
task automatic meet_verify(ref tb_line_t lines[$]);
  foreach (lines[k])
    for (int c = 0; c < 2; c++)
      if (sock[1].cores[c].state(lines[k]) == ST_E)
        sock[1].cores[c].queue_op(new_op(OP_STORE, lines[k], {32'hc0de, 32'(cycle) + 32'(k)}));
  wait_idle_bounded(5000, "far stores");
  foreach (lines[k]) sock[0].cores[k % 2].queue_op(new_op(OP_RU, lines[k], 0));
  wait_idle_bounded(20000, "home reads of the set");
endtask

// back-to-back operations of every kind on two lines of one filter set, and on a full set
task automatic test_meet_filter_set();
  longint delay[6];
  int n_round;
  int gaps[int];
  wait_link(200);
  link.dir[0].log_en = 1;
  link.dir[1].log_en = 1;

  // how long each kind takes to reach bridge 0
  for (int kind = MEET_RS; kind <= MEET_SNPU; kind++) begin
    tb_line_t line = home_line(0, tb_line_t'('h2f000 + kind));
    tb_line_t lines[$];
    longint t0;
    meet_prepare(kind, line, 0);
    wait_idle_bounded(5000, "calibration setup");
    t0 = cycle;
    meet_start(kind, line, 0);
    wait_idle_bounded(5000, "calibration");
    delay[kind] = meet_arrival(kind, line, t0) - t0;
    check(delay[kind] > 0, $sformatf("%s never reached bridge 0", meet_kind_name(kind)));
    lines.push_back(line);
    meet_verify(lines);
  end
  delay[MEET_BI] = delay[MEET_RS];
  note($sformatf("meet_filter_set: arrival after %0d/%0d/%0d/%0d/%0d cycles", delay[0], delay[1],
                 delay[2], delay[3], delay[4]));

  // two lines of one set, one set per round
  n_round = 0;
  for (int a = MEET_RS; a <= MEET_SNPU; a++)
    for (int b = MEET_RS; b <= MEET_SNPU; b++)
      for (int gap = 0; gap <= 2; gap++) begin
        tb_line_t x = home_line(0, tb_line_t'('h30000 + n_round));
        tb_line_t y = x + tb_line_t'('h1000);
        tb_line_t lines[$];
        longint seen;
        meet_prepare(a, x, 0);
        meet_prepare(b, y, 1);
        wait_idle_bounded(5000, "pair setup");
        meet_pair(a, x, b, y, gap, delay, seen);
        gaps[int'(seen)] = 1;
        if (seen != longint'(gap))
          note($sformatf("%s then %s meant %0d cycles apart arrived %0d apart", meet_kind_name(a),
                         meet_kind_name(b), gap, seen));
        lines.push_back(x);
        lines.push_back(y);
        meet_verify(lines);
        n_round++;
      end
  check(gaps.exists(0) && gaps.exists(1) && gaps.exists(2), "pairs never met 0, 1 and 2 cycles apart");

  // a full set: an eviction next to each kind
  for (int b = MEET_RS; b <= MEET_BI; b++) begin
    if (b == MEET_SNPS) continue;
    for (int gap = 0; gap <= 2; gap++) begin
      tb_line_t base = home_line(0, tb_line_t'('h38000 + n_round));
      tb_line_t lines[$];
      tb_line_t line_b;
      longint seen;
      for (int i = 0; i < 16; i++) begin
        tb_line_t line = base + tb_line_t'(i * 'h1000);
        sock[1].cores[i % 2].queue_op(new_op(OP_RU, line, 0));
        sock[1].cores[i % 2].queue_op(new_op(OP_STORE, line, {32'hf011, 32'(i)}));
        lines.push_back(line);
      end
      wait_idle_bounded(10000, "full set");
      line_b = (b == MEET_WB || b == MEET_SNPU) ? base + tb_line_t'('h1000) :
          base + tb_line_t'(17 * 'h1000);
      lines.push_back(base + tb_line_t'(16 * 'h1000));
      if (b != MEET_WB && b != MEET_SNPU) lines.push_back(line_b);
      meet_pair(MEET_BI, base + tb_line_t'(16 * 'h1000), b, line_b, gap, delay, seen);
      if (seen != longint'(gap))
        note($sformatf("eviction then %s meant %0d cycles apart arrived %0d apart",
                       meet_kind_name(b), gap, seen));
      meet_verify(lines);
      n_round++;
    end
  end
  check_snoop_once();
  final_checks();
endtask

// the link goes down from four cycles before to four after a request's allocation, and
// around the arrival of its data
task automatic test_meet_linkdown();
  tb_op op;
  longint t_queue;
  longint to_accept;
  longint to_data;
  bit [7:0] tag;
  bit [2:0] gen;
  longint t_sent;
  string pattern;
  wait_link(200);
  link.dir[0].log_en = 1;
  link.dir[1].log_en = 1;
  op = new_op(OP_RS, home_line(1, 'h4c00), 0);
  t_queue = cycle;
  sock[0].cores[0].queue_op(op);
  wait_done(op, 2000, "calibration read");
  wait_sent(0, L_RS, op.line, 10, tag, gen, t_sent);
  to_accept = op.t_accept - t_queue;
  to_data = meet_data_in(1, tag, gen, t_sent) - t_queue;
  note($sformatf("meet_linkdown: accepted %0d and data flit %0d cycles after queueing", to_accept,
                 to_data));

  for (int part = 0; part < 2; part++) begin
    pattern = "";
    for (int k = -4; k <= 4; k++) begin
      tb_line_t line = home_line(1, tb_line_t'('h4c10 + part * 'h20 + k + 4));
      op = new_op(OP_RS, line, 0);
      t_queue = cycle;
      sock[0].cores[0].queue_op(op);
      while (cycle < t_queue + (part == 0 ? to_accept : to_data) + k) @(negedge clk);
      link.force_down = 1;
      wait_done(op, 20000, $sformatf("read with the link down at %0d", k));
      pattern = {pattern, op.outcome == OUT_OK ? "D" : op.outcome == OUT_ERR ? "E" : "?"};
      if (part == 0)
        check(op.outcome == OUT_ERR, $sformatf(
              "link down %0d cycles from allocation: outcome %0d, not ErrResp", k, op.outcome));
      else
        check(op.outcome == OUT_ERR || op.outcome == OUT_OK, $sformatf(
              "link down %0d cycles from the data: outcome %0d", k, op.outcome));
      bounce_link($sformatf("link down %0d", k));
    end
    note($sformatf("meet_linkdown: %s outcomes from 4 cycles early to 4 late: %s",
                   part == 0 ? "allocation" : "data", pattern));
  end

  // both directions carry traffic again
  for (int s = 0; s < 2; s++)
    for (int c = 0; c < 2; c++) begin
      op = new_op(c == 0 ? OP_RS : OP_RU, home_line(1 - s, tb_line_t'('h4d00 + 2 * s + c)), 0);
      sock[s].cores[c].queue_op(op);
    end
  wait_idle_bounded(10000, "traffic after the link downs");
  final_checks();
endtask

bit [7:0] meet_next_tag;

// an orphan Comp whose tag names no outbound entry, towards bridge 0
function automatic bit [7:0] meet_orphan();
  tb_msg m;
  bit [7:0] tag = meet_next_tag;
  meet_next_tag = (meet_next_tag == 8'hff) ? 8'(TRACKER_DEPTH) : meet_next_tag + 8'd1;
  m = new_full(L_COMP, tag, 3'd0, '0, 0);
  m.fault = K_ORPHAN_RSP;
  m.counted = 1;
  link.dir[1].steal[T_RSP]++;
  link.dir[1].inject_q.push_back(m);
  return tag;
endfunction

task automatic meet_pop(output bit [7:0] tag, output longint t);
  bit [31:0] v;
  bit err;
  apb_read(0, 12'h048, v, err);
  tag = v[7:0];
  t = apb_last_edge[0];
endtask

// an error log pop meets the arrival of a new record, with room in the log and with it full
task automatic test_meet_log_pop();
  bit [31:0] v;
  bit err;
  bit [7:0] tag;
  bit [7:0] tag_new;
  bit [7:0] queue_tags[$];
  longint t_pop;
  int injected;
  int offsets[int];
  int n_lost;
  bit lost_seen;
  wait_link(200);
  meet_next_tag = 8'(TRACKER_DEPTH);
  apb_write(0, 12'h090, 0);
  apb_write(0, 12'h054, 32'h1e);
  apb_write(0, 12'h050, 32'h1f);
  injected = 0;

  // one record waits while the next arrives around the pop
  for (int k = 0; k < 48; k++) begin
    int n_irq;
    tag = meet_orphan();
    injected++;
    cycles(80);
    apb_write(0, 12'h050, 32'h1);
    cycles(4);
    n_irq = meet_irq_rise.size();
    tag_new = meet_orphan();
    injected++;
    cycles(k);
    begin
      bit [7:0] got;
      meet_pop(got, t_pop);
      check(got == tag, $sformatf("pop %0d returned tag %0d, not the older record's %0d", k, got,
                                  tag));
    end
    cycles(80);
    if (meet_irq_rise.size() > n_irq) offsets[int'(t_pop - meet_irq_rise[n_irq])] = 1;
    apb_read(0, 12'h040, v, err);
    check(v[5:0] == 1 && v[31:16] == 0, $sformatf(
          "pop %0d: log holds %0d records with %0d lost, expected the new record alone", k,
          v[5:0], v[31:16]));
    apb_read(0, 12'h044, v, err);
    check(v[31] && v[4:0] == 5'(C_ORPHAN), $sformatf("pop %0d: head record %08h", k, v));
    meet_pop(tag, t_pop);
    check(tag == tag_new, $sformatf("pop %0d: new record has tag %0d, expected %0d", k, tag,
                                    tag_new));
  end
  begin
    string txt = "";
    foreach (offsets[d]) txt = {txt, $sformatf(" %0d", d)};
    note($sformatf("meet_log_pop: pops at these cycles from the interrupt of the new record:%s",
                   txt));
  end

  // the log is full when the new record arrives around the pop
  for (int i = 0; i < 32; i++) begin
    queue_tags.push_back(meet_orphan());
    injected++;
    cycles(2);
  end
  cycles(150);
  apb_read(0, 12'h040, v, err);
  check(v[5:0] == 32 && v[31:16] == 0, $sformatf("log filled to %0d records, %0d lost", v[5:0],
                                                 v[31:16]));
  n_lost = 0;
  lost_seen = 0;
  for (int k = 0; k < 48; k++) begin
    tag_new = meet_orphan();
    injected++;
    cycles(k);
    meet_pop(tag, t_pop);
    check(queue_tags.size() > 0 && tag == queue_tags[0], $sformatf(
          "full pop %0d returned tag %0d, not the oldest record's", k, tag));
    void'(queue_tags.pop_front());
    cycles(80);
    apb_read(0, 12'h040, v, err);
    if (v[5:0] == 32 && v[31:16] == 0) begin
      check(!lost_seen, $sformatf("full pop %0d kept the new record after a later pop lost one", k));
      queue_tags.push_back(tag_new);
    end else begin
      check(v[5:0] == 31 && v[31:16] == 1, $sformatf(
            "full pop %0d: log holds %0d records with %0d lost", k, v[5:0], v[31:16]));
      lost_seen = 1;
      n_lost++;
      apb_write(0, 12'h040, 0);
      queue_tags.push_back(meet_orphan());
      injected++;
      cycles(80);
    end
  end
  note($sformatf("meet_log_pop: with the log full, %0d of 48 new records were lost", n_lost));
  check(n_lost > 0 && n_lost < 48, "the pops never met the arrival at the full log");

  // the remaining records come out in order and every record counted
  apb_read(0, 12'h040, v, err);
  check(v[5:0] == 32, $sformatf("log holds %0d records at the end, expected 32", v[5:0]));
  while (queue_tags.size() > 0) begin
    meet_pop(tag, t_pop);
    check(tag == queue_tags[0], $sformatf("final pop returned tag %0d, expected %0d", tag,
                                          queue_tags[0]));
    void'(queue_tags.pop_front());
  end
  apb_read(0, 12'h090, v, err);
  check(v[15:0] == 16'(injected), $sformatf("orphan counter %0d after %0d records", v[15:0],
                                            injected));
  final_checks();
endtask

task automatic run_meet_test(output bit found);
  found = 1;
  case (test_name)
    "meet_timeout_data": test_meet_timeout_data();
    "meet_cancelack_late": test_meet_cancelack_late();
    "meet_line_free": test_meet_line_free();
    "meet_snoop_data": test_meet_snoop_data();
    "meet_filter_set": test_meet_filter_set();
    "meet_linkdown": test_meet_linkdown();
    "meet_log_pop": test_meet_log_pop();
    default: found = 0;
  endcase
endtask
