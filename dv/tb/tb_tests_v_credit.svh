// Bridge 0's timeout is one cycle per tick, so a credit wait expires within one cycle of the
// same point in every round, whatever the phase of a tick.
localparam bit [31:0] FULL_LOG_TIMEOUT = {8'd0, 8'd200, 16'd1};
localparam int FULL_LOG_TICKS = 200;
localparam int FULL_LOG_RECORDS = 32;
localparam int FULL_LOG_READS = 128;
localparam int FULL_LOG_FIRST = -14;
localparam int FULL_LOG_LAST = 3;
localparam int FULL_LOG_CONTROL = -80;
localparam int FULL_LOG_SLACK = 64;

localparam bit [11:0] ADDR_ERR_LOG_STATUS = 12'h040;
localparam bit [11:0] ADDR_COUNT_EXCESS = 12'h0a4;
localparam bit [11:0] ADDR_COUNT_CREDIT_TIMEOUT = 12'h0c0;

typedef struct {
  bit injected;
  bit placed;
  bit judged;
  int offset;
  bit went_down;
  longint to_down;
  longint injected_at;
  longint down_at;
  int credit_timeouts;
  int excess_credits;
  int overflow;
} full_log_result_t;

longint full_log_down_at;

// negedges up to cycle stop_cycle, noting the first in which bridge 0's link enable is low
task automatic full_log_until(longint stop_cycle, bit stop_at_down);
  if (!link_en[0] && full_log_down_at == 0) full_log_down_at = cycle;
  while (cycle < stop_cycle && !(stop_at_down && full_log_down_at != 0)) begin
    @(negedge clk);
    if (!link_en[0] && full_log_down_at == 0) full_log_down_at = cycle;
  end
endtask

task automatic full_log_counters(output int credit_timeouts, output int excess_credits,
                                 output int overflow, output int records);
  bit [31:0] v;
  rd(0, ADDR_COUNT_CREDIT_TIMEOUT, v);
  credit_timeouts = int'(v[15:0]);
  rd(0, ADDR_COUNT_EXCESS, v);
  excess_credits = int'(v[15:0]);
  rd(0, ADDR_ERR_LOG_STATUS, v);
  overflow = int'(v[31:16]);
  records = int'(v[5:0]);
endtask

// bad control words from the far side until bridge 0 holds a full log
task automatic full_log_fill(string what);
  int credit_timeouts;
  int excess_credits;
  int overflow;
  int records;
  longint t0;
  drain_log(0);
  log_recs[0].delete();
  full_log_counters(credit_timeouts, excess_credits, overflow, records);
  check(records == 0 && overflow == 0, $sformatf(
        "%s: error log holds %0d records and OVERFLOW %0d before the fill", what, records,
        overflow));
  for (int i = records; i < FULL_LOG_RECORDS; i++) link.dir[1].inject_extra(K_BAD_CTRL);
  t0 = cycle;
  while (records < FULL_LOG_RECORDS && cycle - t0 < 2000) begin
    cycles(16);
    full_log_counters(credit_timeouts, excess_credits, overflow, records);
  end
  check(records == FULL_LOG_RECORDS && overflow == 0, $sformatf(
        "%s: error log holds %0d records and OVERFLOW %0d after the fill", what, records,
        overflow));
endtask

// One round from a fresh link. The far socket's reads take every DAT credit of bridge 0 while
// the far bridge keeps its credit returns, and one more read leaves its CompData waiting in
// the data queue. With inject set, one unearned REQ credit return reaches bridge 0 at offset
// cycles from the expected take-down, expect_down cycles after that read left the far bridge.
task automatic full_log_round(int round, bit inject, int offset, longint expect_down,
                              output full_log_result_t result);
  string what = inject ? $sformatf("round %0d offset %0d", round, offset) :
      $sformatf("round %0d without excess credit", round);
  int timeout = FULL_LOG_TICKS;
  int bound = link_delay + timeout + FULL_LOG_SLACK;
  int request_bound = timeout + int'(TRACKER_DEPTH) + 17;
  tb_line_t base = home_line(0, tb_line_t'('h7000 + 'h100 * round));
  tb_line_t line = base | tb_line_t'(FULL_LOG_READS);
  tb_op reads[$];
  tb_op last_read;
  tb_op behind;
  tb_op after[$];
  int credit_timeouts[2];
  int excess_credits[2];
  int overflow[2];
  int records;
  bit [7:0] tag;
  bit [2:0] gen;
  longint t_sent;
  longint t_inject;
  longint t0;
  bit ok;

  result.injected = inject;
  result.placed = 0;
  result.judged = 0;
  result.offset = offset;
  result.went_down = 0;
  result.to_down = 0;
  result.injected_at = 0;
  result.down_at = 0;
  bounce_link(what);
  for (int d = 0; d < 2; d++) begin
    link.dir[d].sent_log.delete();
    link.dir[d].recv_log.delete();
    link.dir[d].recs.delete();
  end

  // full log, then every credit return of the far bridge held
  full_log_fill(what);
  t0 = cycle;
  while ((link.dir[0].credit_room(T_REQ) != link.dir[0].far_size(T_REQ) ||
          link.dir[0].credit_room(T_DAT) != link.dir[0].far_size(T_DAT)) && cycle - t0 < 1000)
    @(negedge clk);
  check(link.dir[0].credit_room(T_DAT) == link.dir[0].far_size(T_DAT), $sformatf(
        "%s: bridge 0 holds %0d DAT credits before the hold", what,
        link.dir[0].credit_room(T_DAT)));
  full_log_counters(credit_timeouts[0], excess_credits[0], overflow[0], records);
  link.dir[1].crd_hold_until = 64'h7fff_ffff_ffff_ffff;

  // far reads that take every DAT credit
  for (int i = 0; i < FULL_LOG_READS; i++) begin
    tb_op op = new_op(OP_RS, base | tb_line_t'(i), 0);
    sock[1].cores[i % 2].queue_op(op);
    reads.push_back(op);
  end
  wait_idle_bounded(20000, $sformatf("%s: reads that take the DAT credits", what));
  foreach (reads[k])
    check(reads[k].outcome == OUT_OK, $sformatf("%s: far read %0d ended with outcome %0d", what,
                                               k, reads[k].outcome));
  check(link.dir[0].credit_room(T_DAT) == 0, $sformatf(
        "%s: bridge 0 still holds %0d DAT credits", what, link.dir[0].credit_room(T_DAT)));
  check(link_en[0], $sformatf("%s: bridge 0 took the link down before the last read", what));
  cycles(50);

  // the read whose CompData waits for a credit
  link.dir[1].log_en = 1;
  last_read = new_op(OP_RS, line, 0);
  sock[1].cores[0].queue_op(last_read);
  wait_sent(1, L_RS, line, 2000, tag, gen, t_sent);
  check(t_sent != 0, $sformatf("%s: the last ReadShared never left bridge 1", what));
  full_log_down_at = 0;

  // a local request whose home snoop waits for that far read
  full_log_until(t_sent + longint'(link_delay + timeout / 2), 1);
  behind = new_op(OP_RU, line, 0);
  sock[0].cores[0].queue_op(behind);

  // excess credit at its offset from the expected take-down
  if (inject) begin
    t_inject = t_sent + expect_down + longint'(offset);
    full_log_until(t_inject, 0);
    link.dir[0].crd_inj = T_REQ;
    link.dir[0].crd_inj_age = 0;
    full_log_until(t_inject + 1, 0);
    result.placed = link.dir[0].crd_inj < 0;
    link.dir[0].crd_inj = -1;
    result.injected_at = t_inject;
    check(result.placed || (full_log_down_at != 0 && full_log_down_at <= t_inject), $sformatf(
          "%s: excess REQ credit not placed at %0d with the link up", what, t_inject));
  end

  // take-down within the credit-wait bound
  full_log_until(t_sent + longint'(bound), 1);
  if (full_log_down_at != 0) begin
    result.went_down = 1;
    result.down_at = full_log_down_at;
    result.to_down = full_log_down_at - t_sent;
  end
  check(result.went_down, $sformatf(
        "credit_timeout_link_up: %s: bridge 0 keeps the link up %0d cycles after the last ReadShared left bridge 1 (bound %0d)",
        what, cycle - t_sent, bound));
  check(!result.went_down || result.to_down >= longint'(timeout), $sformatf(
        "%s: link down %0d cycles after the last ReadShared left bridge 1, before a whole credit wait",
        what, result.to_down));
  if (!result.went_down) begin
    // how long the link stays up, for the report
    full_log_until(t_sent + longint'(bound + 3 * timeout + 1000), 1);
    if (full_log_down_at != 0)
      note($sformatf("%s: link down %0d cycles after the last ReadShared left bridge 1", what,
                     full_log_down_at - t_sent));
    else
      note($sformatf("%s: link still up %0d cycles after the last ReadShared left bridge 1",
                     what, cycle - t_sent));
  end

  // drain of both bridges, then the counters of the round
  link.force_down = 1;
  link.dir[1].crd_hold_until = 0;
  link.dir[1].log_en = 0;
  wait_idle_bounded(30000, $sformatf("%s: requests at the take-down", what));
  for (int s = 0; s < 2; s++)
    poll_reg(s, 12'h020, 32'h6, 32'h4, 20000, $sformatf("%s: drain ends quiesced", what), ok);
  check(last_read.done, $sformatf("%s: the far read waiting for its credit never completed",
                                  what));
  if (behind.done)
    check(behind.t_done - behind.t_queue <= longint'(request_bound), $sformatf(
          "%s: local ReadUnique behind the far read completed after %0d cycles (bound %0d)",
          what, behind.t_done - behind.t_queue, request_bound));
  else
    check(0, $sformatf("%s: local ReadUnique behind the far read still open", what));
  full_log_counters(credit_timeouts[1], excess_credits[1], overflow[1], records);
  result.credit_timeouts = credit_timeouts[1] - credit_timeouts[0];
  result.excess_credits = excess_credits[1] - excess_credits[0];
  result.overflow = overflow[1] - overflow[0];
  check(records == FULL_LOG_RECORDS, $sformatf("%s: error log holds %0d records after the round",
                                               what, records));

  // A return presented once o_link_en is low meets a drain, and whether it is judged is not
  // specified, so it is only reported.
  result.judged = result.placed && !(result.went_down && result.injected_at >= result.down_at - 1);
  if (result.placed && !result.judged)
    note($sformatf("%s: excess credit presented %0d cycles after the first with link enable low, ERR_COUNT[9] +%0d",
                   what, result.injected_at - result.down_at + 1, result.excess_credits));

  // Every counted record was lost at the full log. Of two records found in one cycle, link
  // transmit may drop one on its way, which then counts in OVERFLOW alone.
  check(result.credit_timeouts <= 1 && result.excess_credits <= int'(result.placed), $sformatf(
        "%s: ERR_COUNT[16] went up by %0d and ERR_COUNT[9] by %0d", what,
        result.credit_timeouts, result.excess_credits));
  check(result.overflow >= result.credit_timeouts + result.excess_credits, $sformatf(
        "%s: OVERFLOW went up by %0d, less than the %0d records counted by cause", what,
        result.overflow, result.credit_timeouts + result.excess_credits));
  if (!result.judged || offset == FULL_LOG_CONTROL) begin
    check(result.credit_timeouts == 1, $sformatf(
          "%s: ERR_COUNT[16] went up by %0d, expected 1", what, result.credit_timeouts));
    check(!result.judged || result.excess_credits == 1, $sformatf(
          "%s: ERR_COUNT[9] went up by %0d, expected 1", what, result.excess_credits));
    check(result.overflow >= 1 + int'(result.judged), $sformatf(
          "%s: OVERFLOW went up by %0d, expected at least %0d", what, result.overflow,
          1 + int'(result.judged)));
  end else begin
    check(result.credit_timeouts + result.excess_credits >= 1, $sformatf(
          "%s: neither ERR_COUNT[16] nor ERR_COUNT[9] went up", what));
    check(result.overflow >= 2, $sformatf("%s: OVERFLOW went up by %0d, expected at least 2",
                                          what, result.overflow));
  end

  drain_log(0);
  drain_log(1);
  log_recs[0].delete();
  log_recs[1].delete();

  // every local request completes after the relink
  link.force_down = 0;
  enable_link(0);
  enable_link(1);
  wait_link(100);
  for (int s = 0; s < 2; s++)
    for (int c = 0; c < 2; c++) begin
      tb_op op = new_op(c == 0 ? OP_RS : OP_RU, home_line(1 - s, tb_line_t'(
                        'h7f000 + 'h10 * round + 2 * s + c)), 0);
      sock[s].cores[c].queue_op(op);
      after.push_back(op);
      op = new_op(OP_RS, home_line(s, tb_line_t'('h7f800 + 'h10 * round + 2 * s + c)), 0);
      sock[s].cores[c].queue_op(op);
      after.push_back(op);
    end
  t0 = cycle;
  while (cycle - t0 < 2 * request_bound && !(after[0].done && after[1].done && after[2].done &&
                                            after[3].done && after[4].done && after[5].done &&
                                            after[6].done && after[7].done))
    @(negedge clk);
  foreach (after[k]) begin
    // bridge 1 keeps the reset timeout
    int limit = (after[k].s == 0) ? request_bound : 16 * 1024 + int'(TRACKER_DEPTH) + 17;
    if (!after[k].done) wait_done(after[k], limit, $sformatf("%s: request %0d after the relink",
                                                            what, k));
    check(after[k].done && after[k].t_done - after[k].t_queue <= longint'(limit), $sformatf(
          "%s: request %0d after the relink answered after %0d cycles (bound %0d)", what, k,
          (after[k].done ? after[k].t_done : cycle) - after[k].t_queue, limit));
    check(after[k].outcome == OUT_OK || after[k].outcome == OUT_ERR ||
          after[k].outcome == OUT_POISON, $sformatf(
          "%s: request %0d after the relink ended with outcome %0d", what, k, after[k].outcome));
  end
endtask

task automatic test_credit_timeout_full_log();
  full_log_result_t calibration;
  full_log_result_t result;
  full_log_result_t results[$];
  longint expect_down;
  int round;
  int link_up_rounds;
  int dropped_rounds;
  string kind;
  string outcome;
  max_cycles = 600000;
  wait_link(200);
  apb_write(0, 12'h004, FULL_LOG_TIMEOUT);

  // expiry from the ports, in a round without excess credit
  round = 0;
  full_log_round(round, 0, 0, 0, calibration);
  round++;
  results.push_back(calibration);
  if (!calibration.went_down) begin
    note("credit_timeout_full_log: no take-down in the calibration round, sweep skipped");
    final_checks();
    return;
  end
  expect_down = calibration.to_down;
  note($sformatf("credit_timeout_full_log: link down %0d cycles after the last ReadShared left bridge 1",
                 expect_down));

  full_log_round(round, 1, FULL_LOG_CONTROL, expect_down, result);
  round++;
  results.push_back(result);
  for (int offset = FULL_LOG_FIRST; offset <= FULL_LOG_LAST; offset++) begin
    full_log_round(round, 1, offset, expect_down, result);
    round++;
    results.push_back(result);
  end

  link_up_rounds = 0;
  dropped_rounds = 0;
  $display("credit_timeout_full_log rounds (offset of the excess credit from the take-down):");
  foreach (results[k]) begin
    full_log_result_t r = results[k];
    if (!r.went_down) link_up_rounds++;
    if (r.placed && r.credit_timeouts == 0) dropped_rounds++;
    if (!r.injected) kind = "no excess";
    else if (!r.placed) kind = $sformatf("offset %0d, not placed", r.offset);
    else if (!r.judged) kind = $sformatf("offset %0d, not judged", r.offset);
    else kind = $sformatf("offset %0d", r.offset);
    if (!r.went_down) outcome = "link stays up";
    else if (r.placed)
      outcome = $sformatf("down after %0d cycles, excess %0d from it", r.to_down,
                          r.injected_at - r.down_at);
    else outcome = $sformatf("down after %0d cycles", r.to_down);
    $display("  round %0d, %s: %s, ERR_COUNT[16] +%0d, ERR_COUNT[9] +%0d, OVERFLOW +%0d",
             k, kind, outcome, r.credit_timeouts, r.excess_credits, r.overflow);
  end
  $display("credit_timeout_full_log: %0d rounds, %0d with the link left up, %0d with the credit-timeout record dropped",
           results.size(), link_up_rounds, dropped_rounds);
  final_checks();
endtask

task automatic run_v_credit_test(output bit found);
  found = 1;
  case (test_name)
    "credit_timeout_full_log":
    fork
      test_credit_timeout_full_log();
    join
    default: found = 0;
  endcase
endtask
