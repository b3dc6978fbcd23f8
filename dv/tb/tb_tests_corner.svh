// per-test configuration written before the link is enabled
function automatic void pre_config();
  case (test_name)
    "faults": cfg_timeout = {8'd0, 8'd16, 16'd128};
    "late_cancel", "cancel_answered": cfg_timeout = {8'd0, 8'd8, 16'd32};
    "silent_home": cfg_timeout = {8'd0, 8'd16, 16'd64};
    "lost_outbound_flood": cfg_timeout = {8'd0, 8'd16, 16'd32};
    "linkdown_poison_held": cfg_timeout = {8'd0, 8'd16, 16'd64};
    "gen_exhausted", "linkdown_answer", "linkdown_poison", "linkdown_sweep_cancel":
    cfg_timeout = {8'd0, 8'd8, 16'd32};
    // TIMEOUT is sampled at link up, and only bridge 0's credit waits are under test
    "credit_timeout", "credit_timeout_rsp": cfg_timeout_bridge[0] = {8'd0, 8'd8, 16'd32};
    "cancel_starved": cfg_timeout_bridge[0] = {8'd0, 8'd4, 16'd16};
    // only bridge 0's Cancels are under test, and the far bridge must outlast the held answers
    "cancel_resend_spacing": cfg_timeout_bridge[0] = {8'd0, 8'd2, 16'd10};
    // the requester side of a snoop before read outlives two home-side snoop timeouts
    "late_before_read": cfg_timeout_bridge[1] = {8'd0, 8'd255, 16'd16};
    "snoop_answer_writeback_held": cfg_timeout_bridge[1] = {8'd0, 8'd255, 16'd16};
    // the far socket's reads take their lines well inside bridge 1's timeout, whatever the
    // home side's latency, while bridge 0 keeps the short snoop timeout under test
    "snoop_gen_exhausted_link_down": cfg_timeout_bridge[1] = {8'd0, 8'd64, 16'd64};
    // a short snoop timeout at the home side, and a far read that outlives its snoop's resend
    "snoop_join_late_backinv", "snoop_join_late_before_read": begin
      cfg_timeout_bridge[0] = {8'd0, 8'd8, 16'd20};
      cfg_timeout_bridge[1] = {8'd0, 8'd64, 16'd64};
    end
    default: ;
  endcase
endfunction

function automatic int timeout_cycles();
  return (cfg_timeout == 0) ? 16 * 1024 : int'(cfg_timeout[15:0]) * int'(cfg_timeout[23:16]);
endfunction

// issue a request even while the core has another on the same line
function automatic tb_op force_issue(int s, int c, int kind, tb_line_t line);
  tb_op op = new_op(kind, line, 0);
  tb_core k = sock[s].cores[c];
  op.s = s;
  op.c = c;
  op.t_queue = now;
  op.remote = (home_of(line) != s);
  rf.all_ops.push_back(op);
  k.last_op[line] = op;
  k.send(op, kind == OP_RU ? F_RU : F_RS);
  return op;
endfunction

function automatic int count_recs(int s, int cause);
  int n = 0;
  foreach (log_recs[s][i]) if (log_recs[s][i].cause == cause) n++;
  return n;
endfunction

task automatic wait_done(tb_op op, int n, string what);
  longint t0 = cycle;
  while (!op.done && cycle - t0 < n) @(negedge clk);
  check(op.done, $sformatf("%s: not complete after %0d cycles", what, n));
endtask

// a far snoop that lands between the data of a read and its CompAck is deferred
task automatic test_snoop_ack();
  tb_line_t line = home_line(1, 'h500);
  tb_op rd0;
  tb_op rd1;
  longint t_snp;
  wait_link(200);
  link.dir[1].log_en = 1;
  sock[0].compack_delay = 300;
  sock[0].check_ack_order = 1;
  rd0 = new_op(OP_RU, line, 0);
  sock[0].cores[0].queue_op(rd0);
  wait_done(rd0, 3000, "ReadUnique before the snoop");
  sock[0].cores[0].queue_op(new_op(OP_STORE, line, 64'h5a5a));
  rd1 = new_op(OP_RU, line, 0);
  sock[1].cores[0].queue_op(rd1);
  wait_idle_bounded(10000, "snoop after data");
  check(rd1.done && rd1.outcome == OUT_OK, "far ReadUnique after the snoop completes with data");
  check(sock[0].n_far_snoops > 0, "the far home never snooped the requester");
  t_snp = 0;
  foreach (link.dir[1].recv_log[k])
    if (!link.dir[1].recv_log[k].msg.is_dat && link.dir[1].recv_log[k].msg.op == L_SNPU &&
        link.dir[1].recv_log[k].msg.addr == line) begin
      t_snp = link.dir[1].recv_log[k].t;
      break;
    end
  check(t_snp != 0 && t_snp < rd0.t_data + 300, $sformatf(
        "SnpUnique reached the requester at %0d, not inside the CompAck window from %0d", t_snp,
        rd0.t_data));
  final_checks();
endtask

// a late response after the timeout answered, then Cancel clears the generation
task automatic test_late_cancel();
  tb_line_t line = home_line(1, 'h600);
  tb_op op;
  bit [7:0] tag;
  bit [2:0] gen;
  bit found;
  longint t_sent;
  longint t_cancel;
  longint t_ack;
  int timeout;
  int allocs;
  bit reused;
  int n_cancel;
  int n_ack;
  timeout = timeout_cycles();
  wait_link(200);
  link.dir[0].log_en = 1;
  link.dir[1].log_en = 1;
  op = new_op(OP_RS, line, 0);
  sock[0].cores[0].queue_op(op);
  found = 0;
  for (int k = 0; k < 200 && !found; k++) begin
    @(negedge clk);
    foreach (link.dir[0].sent_log[i])
      if (!link.dir[0].sent_log[i].msg.is_dat && link.dir[0].sent_log[i].msg.op == L_RS &&
          link.dir[0].sent_log[i].msg.addr == line) begin
        tag = link.dir[0].sent_log[i].msg.tag;
        gen = link.dir[0].sent_log[i].msg.gen;
        t_sent = link.dir[0].sent_log[i].t;
        found = 1;
      end
  end
  check(found, "ReadShared never left on the link");
  for (int c = 0; c < 4; c++) link.dir[1].hold_until[c] = now + 3 * longint'(timeout);
  wait_done(op, 2 * timeout, "read with a held response");
  op.expect_err = 1;
  check(op.outcome == OUT_ERR, $sformatf("read with a held response ended with outcome %0d, not an error", op.outcome));
  check(op.t_done - op.t_accept <= longint'(timeout + 20), $sformatf(
        "timeout answered %0d cycles after acceptance (timeout %0d)", op.t_done - op.t_accept, timeout));
  cycles(4 * timeout);
  t_cancel = 0;
  t_ack = 0;
  foreach (link.dir[0].sent_log[i])
    if (!link.dir[0].sent_log[i].msg.is_dat && link.dir[0].sent_log[i].msg.op == L_CANCEL &&
        link.dir[0].sent_log[i].msg.tag == tag && link.dir[0].sent_log[i].msg.gen == gen && t_cancel == 0)
      t_cancel = link.dir[0].sent_log[i].t;
  foreach (link.dir[1].recv_log[i])
    if (!link.dir[1].recv_log[i].msg.is_dat && link.dir[1].recv_log[i].msg.op == L_CANCELACK &&
        link.dir[1].recv_log[i].msg.tag == tag && link.dir[1].recv_log[i].msg.gen == gen && t_ack == 0)
      t_ack = link.dir[1].recv_log[i].t;
  check(t_cancel != 0, "no Cancel followed the timeout of a sent request");
  check(t_ack != 0, "no CancelAck reached the requester");

  // The Cancel is resent after each further timeout while the far socket holds its sends.
  // Every CancelAck after the first finds its generation cleared and is dropped without a record.
  n_cancel = 0;
  n_ack = 0;
  foreach (link.dir[0].sent_log[i])
    if (!link.dir[0].sent_log[i].msg.is_dat && link.dir[0].sent_log[i].msg.op == L_CANCEL &&
        link.dir[0].sent_log[i].msg.tag == tag && link.dir[0].sent_log[i].msg.gen == gen)
      n_cancel++;
  foreach (link.dir[1].recv_log[i])
    if (!link.dir[1].recv_log[i].msg.is_dat && link.dir[1].recv_log[i].msg.op == L_CANCELACK &&
        link.dir[1].recv_log[i].msg.tag == tag && link.dir[1].recv_log[i].msg.gen == gen)
      n_ack++;
  check(n_ack == n_cancel, $sformatf("%0d Cancels sent and %0d CancelAcks received", n_cancel,
                                     n_ack));
  drain_log(0);
  check(count_recs(0, C_TIMEOUT) == 1 && count_recs(0, C_LATE) == 1 && log_recs[0].size() == 2,
        $sformatf("requester logged %0d records (%0d timeouts, %0d late), expected 2 (1, 1)",
                  log_recs[0].size(), count_recs(0, C_TIMEOUT), count_recs(0, C_LATE)));
  foreach (log_recs[0][i]) begin
    tb_logrec r = log_recs[0][i];
    if (r.cause == C_TIMEOUT)
      check(r.cls == 0 && r.op == int'(L_RS) && r.tag == int'(tag) && r.gen == int'(gen),
            $sformatf("timeout record %s", r.str()));
    else if (r.cause == C_LATE)
      check(r.cls == 3 && r.op == int'(D_COMPDATA_S) && r.tag == int'(tag) && r.gen == int'(gen),
            $sformatf("late response record %s", r.str()));
    else check(0, $sformatf("unexpected record %s", r.str()));
  end

  // the generation comes back once the CancelAck has cleared it
  flow_depth = 128;
  flow_next = home_line(1, 'h8000);
  flow_on = 1;
  allocs = 0;
  reused = 0;
  for (int k = 0; k < 40000 && !(reused && allocs >= 8); k += 100) begin
    cycles(100);
    allocs = 0;
    foreach (link.dir[0].sent_log[i]) begin
      tb_msg m = link.dir[0].sent_log[i].msg;
      if (m.is_dat || m.op[4:3] != 2'd0 || m.op == L_CANCEL || m.tag != tag) continue;
      if (link.dir[0].sent_log[i].t <= t_sent) continue;
      if (m.gen == gen) begin
        check(link.dir[0].sent_log[i].t > t_ack, $sformatf(
              "generation %0d of entry %0d reused at %0d while still stale", gen, tag,
              link.dir[0].sent_log[i].t));
        reused = 1;
      end
      allocs++;
    end
  end
  flow_on = 0;
  check(reused || allocs < 8, $sformatf("entry %0d allocated %0d times after the CancelAck without reusing generation %0d",
                                        tag, allocs, gen));
  $display("late_cancel: entry %0d allocated %0d times after the timeout, generation %0d %s, %0d Cancels sent",
           tag, allocs, gen, reused ? "reused" : "not reused", n_cancel);
  wait_idle_bounded(20000, "read stream after the cancel");
  drain_log(0);
  drain_log(1);
  check(log_recs[0].size() == 2 && log_recs[1].size() == 0, $sformatf(
        "records after the read stream: s0 %0d (expected 2), s1 %0d", log_recs[0].size(),
        log_recs[1].size()));
  final_checks();
endtask

// link down with every outbound entry busy and a data burst half delivered
task automatic test_linkdown_busy();
  bit ok;
  longint t0;
  int busy;
  tb_op after[$];
  wait_link(200);
  for (int d = 0; d < 2; d++) link.dir[d].check_credits = 0;
  flow_depth = 200;
  flow_next = home_line(1, 'h9000);
  flow_on = 1;
  gen_pct = 5;
  gen_on[1] = 1;
  busy = 0;
  t0 = cycle;
  while (cycle - t0 < 5000) begin
    @(negedge clk);
    busy = 0;
    for (int c = 0; c < 2; c++)
      foreach (sock[0].cores[c].out_ops[t])
        if (sock[0].cores[c].out_ops[t].t_accept != 0 && !sock[0].cores[c].out_ops[t].done) busy++;
    if (busy >= 128 && link.dir[1].dlv_last_data && link.dir[1].dlv_expect >= 2) break;
  end
  check(busy >= 128, $sformatf("only %0d outbound requests accepted before link down", busy));
  check(link.dir[1].dlv_expect >= 2, "link went down outside a data burst");
  note($sformatf("link down with %0d requests accepted, %0d of %0d lines of a burst still due", busy,
                 link.dir[1].dlv_expect, link.dir[1].dlv_burst));
  link.force_down = 1;
  flow_on = 0;
  gen_on[1] = 0;
  wait_idle_bounded(30000, "requests at link down");
  for (int s = 0; s < 2; s++) poll_reg(s, 12'h020, 32'h6, 32'h4, 20000, "drain ends quiesced", ok);
  drain_log(0);
  drain_log(1);
  check(count_recs(0, C_LINK_DOWN) == 1 && count_recs(1, C_LINK_DOWN) == 1,
        "link down not logged once by each bridge");
  check(rf.n_err > 0, "no request answered ErrResp at link down");

  // link up and traffic again
  link.force_down = 0;
  enable_link(0);
  enable_link(1);
  wait_link(300);
  for (int d = 0; d < 2; d++) link.dir[d].check_credits = 1;
  for (int s = 0; s < 2; s++)
    for (int c = 0; c < 2; c++)
      for (int i = 0; i < 6; i++) begin
        tb_op op = new_op(i % 2 ? OP_RU : OP_RS, home_line(1 - s, 'h9800 + tb_line_t'(16 * s + 8 * c + i)), 0);
        sock[s].cores[c].queue_op(op);
        after.push_back(op);
      end
  wait_idle_bounded(10000, "traffic after link up");
  foreach (after[k])
    check(after[k].done && after[k].outcome == OUT_OK, $sformatf(
          "request on line %0h after link up ended with outcome %0d", after[k].line, after[k].outcome));
  final_checks();
endtask

// the far socket fills the header pool down to the REQ floor; SNP, RSP and DAT keep moving
task automatic test_class_floor();
  bit ok;
  tb_op wb;
  tb_op rs;
  tb_op ru;
  tb_op flood[$];
  bit floor_seen;
  longint t0;
  tb_line_t b = home_line(1, 'ha00);
  tb_line_t c = home_line(1, 'ha01);
  tb_line_t d = home_line(1, 'ha02);
  wait_link(200);
  sock[0].cores[1].queue_op(new_op(OP_RU, c, 0));
  sock[0].cores[0].queue_op(new_op(OP_RU, b, 0));
  sock[0].cores[0].queue_op(new_op(OP_STORE, b, 64'h1234));
  wait_idle_bounded(3000, "setup reads");
  sock[1].home.lat_bridge = 1500;
  wb = new_op(OP_WB, b, 0);
  rs = new_op(OP_RS, d, 0);
  sock[0].cores[0].queue_op(wb);
  sock[0].cores[1].queue_op(rs);
  cycles(60);
  wr(0, 12'h000, 32'h3);

  // flood from the far socket into the quiesced bridge
  for (int i = 0; i < 160; i++) begin
    tb_op op = new_op(OP_RS, home_line(0, 'hb000 + tb_line_t'(i)), 0);
    sock[1].cores[i % 2].queue_op(op);
    flood.push_back(op);
  end
  floor_seen = 0;
  t0 = cycle;
  while (cycle - t0 < 3000 && !floor_seen) begin
    @(negedge clk);
    floor_seen = link.dir[1].credit_room(T_REQ) == 0 && link.dir[1].credit_room(T_SHARED) == 0;
  end
  check(floor_seen, "the far socket never ran out of REQ and SHARED credits");
  ru = new_op(OP_RU, c, 0);
  sock[1].cores[1].queue_op(ru);
  t0 = cycle;
  while (cycle - t0 < 4000 && !(wb.done && rs.done && ru.done)) @(negedge clk);
  check(wb.done && rs.done && ru.done, $sformatf(
        "with the REQ class at its floor: WriteBack %0d, ReadShared %0d, snooping ReadUnique %0d done",
        wb.done, rs.done, ru.done));
  check(flood[0].done == 0 || flood[0].outcome == OUT_OK, "flooding request failed");
  wr(0, 12'h000, 32'h1);
  wait_idle_bounded(20000, "flood after quiesce");
  foreach (flood[k])
    check(flood[k].done && flood[k].outcome == OUT_OK, $sformatf("flood request %0d outcome %0d", k, flood[k].outcome));
  drain_log(0);
  drain_log(1);
  check(log_recs[0].size() == 0 && log_recs[1].size() == 0, $sformatf(
        "records after the flood: s0 %0d, s1 %0d", log_recs[0].size(), log_recs[1].size()));
  final_checks();
endtask

// sixteen requests to one line, far home silent, all answered within one timeout
task automatic test_silent_home();
  tb_line_t line = home_line(1, 'h700);
  tb_op ops[$];
  tb_op last;
  int timeout;
  timeout = timeout_cycles();
  wait_link(200);
  link.dir[0].drop_n[0] = 100000;
  link.dir[0].check_credits = 0;
  for (int i = 0; i < 16; i++) ops.push_back(force_issue(0, i % 2, OP_RS, line));
  foreach (ops[k]) begin
    wait_done(ops[k], 2 * timeout, $sformatf("request %0d to the silent home", k));
    ops[k].expect_err = 1;
  end
  foreach (ops[k]) begin
    check(ops[k].outcome == OUT_ERR, $sformatf("request %0d ended with outcome %0d", k, ops[k].outcome));
    check(ops[k].t_accept != 0 && ops[k].t_done - ops[k].t_accept <= longint'(timeout + 20), $sformatf(
          "request %0d answered %0d cycles after acceptance (timeout %0d)", k,
          ops[k].t_done - ops[k].t_accept, timeout));
  end
  drain_log(0);
  check(count_recs(0, C_TIMEOUT) == 16, $sformatf("%0d timeouts logged for 16 requests", count_recs(0, C_TIMEOUT)));

  // the home answers again once the Cancel gets through
  link.dir[0].drop_n[0] = 0;
  cycles(3 * timeout);
  last = new_op(OP_RS, line, 0);
  sock[0].cores[0].queue_op(last);
  wait_done(last, 2 * timeout, "read after the home came back");
  check(last.outcome == OUT_OK, $sformatf("read after the home came back ended with outcome %0d", last.outcome));
  final_checks();
endtask

// reset of one bridge in mid-traffic; apb and a request in the first cycle after it
task automatic test_reset_first_access();
  bit [31:0] v;
  int d;
  wait_link(200);
  for (int s = 0; s < 2; s++) begin
    sock[s].bp_in = 20;
    sock[s].bp_out = 20;
    sock[s].send_snoops = 0;
  end
  gen_pct = 10;
  gen_on[0] = 1;
  gen_on[1] = 1;
  cycles(3000);
  note("reset of socket 1 in mid-traffic, apb read in the first cycle after it");
  @(negedge clk);
  rst_cnt[1] = 10;
  sock[1].bp_in = 0;
  d = apb_done[1];
  apb_first[1] = 1;
  apb_q_addr[1].push_back(12'h02c);
  apb_q_data[1].push_back(0);
  apb_q_write[1].push_back(1'b0);
  cycles(11);
  for (int k = 0; k < 8 && apb_done[1] == d; k++) @(negedge clk);
  check(apb_done[1] != d, "apb read of the first cycle not answered");
  check(apb_last_edge[1] == release_edge[1] && apb_last_waits[1] == 0, $sformatf(
        "apb read of the first cycle completed at edge %0d with %0d wait states (reset ended at %0d)",
        apb_last_edge[1], apb_last_waits[1], release_edge[1]));
  check(apb_last_rdata[1] == (32'(TRACKER_DEPTH) | (32'(PA_WIDTH) << 16)) && !apb_last_err[1], $sformatf(
        "apb read of the first cycle returned %08h", apb_last_rdata[1]));
  check(sock[1].first_req_accept == release_edge[1] || !sock[1].req_at_release, $sformatf(
        "request waiting at reset release accepted at %0d (reset ended at %0d)",
        sock[1].first_req_accept, release_edge[1]));
  sock[1].bp_in = 20;
  enable_link(1);
  cycles(3000);
  gen_on[0] = 0;
  gen_on[1] = 0;
  wait_idle_bounded(30000, "reset_first_access");
  final_checks();
endtask

// Bridge 0 has one REQ credit of the far pool, and the far side returns its credits in one
// cycle of every 31, so requests and Cancels wait in the REQ send queue past the timeout
// while no head waits as long as a credit timeout.
// A request whose entry expires there never leaves and gets no Cancel. A Cancel is sent again
// only a timeout after its last copy left, and the far side's answers are never faults.
task automatic test_cancel_starved();
  tb_op ops[$];
  bit ok;
  bit starve;
  int timeout;
  longint last_sent[bit [10:0]];
  timeout = 64;
  wait_link(200);
  // the far header pool has no shared part, so every REQ credit returns as REQ
  apb_write(1, 12'h008, 32'h0040_3F01);
  apb_write(0, 12'h00C, 32'h0040_3F01);
  apb_write(0, 12'h010, 32'h0000_8000);
  link.force_down = 1;
  for (int s = 0; s < 2; s++)
    poll_reg(s, 12'h020, 32'h6, 32'h4, 20000, "cancel_starved: drain ends quiesced", ok);
  link.force_down = 0;
  enable_link(0);
  enable_link(1);
  wait_link(100);
  link.dir[0].log_en = 1;
  link.dir[1].log_en = 1;
  starve = 1;
  fork
    while (starve) begin
      link.dir[1].crd_hold_until = now + 30;
      cycles(31);
    end
  join_none

  // reads that expire in the send queue, at a fast far home
  for (int k = 0; k < 10; k++) begin
    tb_op op = new_op(OP_RS, {1'b1, 45'hA00} + tb_line_t'(k), 0);
    sock[0].cores[k % 2].queue_op(op);
    ops.push_back(op);
  end
  foreach (ops[k]) begin
    wait_done(ops[k], 20 * timeout, "cancel_starved: read at a fast home");
    if (ops[k].outcome == OUT_ERR) ops[k].expect_err = 1;
  end
  cycles(10 * timeout);
  foreach (ops[k])
    if (ops[k].outcome == OUT_ERR)
      foreach (link.dir[0].sent_log[i]) begin
        tb_msg m = link.dir[0].sent_log[i].msg;
        check(m.is_dat || m.op != L_RS || m.addr != ops[k].line ||
              link.dir[0].sent_log[i].t <= ops[k].t_done, $sformatf(
              "cancel_starved_expired: ReadShared of line %0h left at %0d, after its ErrResp at %0d",
              ops[k].line, link.dir[0].sent_log[i].t, ops[k].t_done));
      end
  foreach (link.dir[0].sent_log[i]) begin
    tb_msg m = link.dir[0].sent_log[i].msg;
    bit found = 0;
    if (m.is_dat || m.op != L_CANCEL) continue;
    for (int j = 0; j < i; j++)
      if (!link.dir[0].sent_log[j].msg.is_dat && link.dir[0].sent_log[j].msg.op != L_CANCEL &&
          link.dir[0].sent_log[j].msg.tag == m.tag && link.dir[0].sent_log[j].msg.gen == m.gen)
        found = 1;
    check(found, $sformatf("cancel_starved_expired: Cancel of tag %0d gen %0d for a request that never left",
                           m.tag, m.gen));
  end

  // reads that leave and expire at a slow far home, whose Cancels wait for credits
  sock[1].home.lat_bridge = 3 * timeout;
  ops.delete();
  for (int k = 0; k < 6; k++) begin
    tb_op op = new_op(OP_RS, {1'b1, 45'hB00} + tb_line_t'(k), 0);
    sock[0].cores[k % 2].queue_op(op);
    ops.push_back(op);
  end
  foreach (ops[k]) begin
    wait_done(ops[k], 20 * timeout, "cancel_starved: read at a slow home");
    if (ops[k].outcome == OUT_ERR) ops[k].expect_err = 1;
  end
  cycles(20 * timeout);
  starve = 0;
  link.dir[1].crd_hold_until = 0;
  sock[1].home.lat_bridge = 4;
  cycles(10 * timeout);
  foreach (link.dir[0].sent_log[i]) begin
    tb_msg m = link.dir[0].sent_log[i].msg;
    if (m.is_dat || m.op != L_CANCEL) continue;
    if (last_sent.exists({m.tag, m.gen}))
      check(link.dir[0].sent_log[i].t - last_sent[{m.tag, m.gen}] > longint'(timeout * 3 / 4),
            $sformatf("cancel_starved_spacing: Cancel of tag %0d gen %0d sent again %0d cycles after its last copy",
                      m.tag, m.gen, link.dir[0].sent_log[i].t - last_sent[{m.tag, m.gen}]));
    last_sent[{m.tag, m.gen}] = link.dir[0].sent_log[i].t;
  end
  check(last_sent.num() > 0, "cancel_starved_spacing: no Cancel was sent for the reads at the slow home");
  drain_log(0);
  drain_log(1);
  check(count_recs(0, C_DUPLICATE) == 0 && count_recs(0, C_ORPHAN) == 0, $sformatf(
        "cancel_starved_answers: bridge 0 logged %0d duplicate and %0d orphan responses",
        count_recs(0, C_DUPLICATE), count_recs(0, C_ORPHAN)));
  wait_idle_bounded(20000, "cancel_starved");
  final_checks();
endtask
