// fabric handshakes seen by the filter tests, sampled on the falling edge so that the core
// still holds the operation a response names
int home_writebacks[tb_line_t];
int far_wb_dbid;
int far_wb_comp;
tb_line_t far_wb_comp_lines[$];

always @(negedge clk) begin
  if (started && rst_n[0] && req_out_valid[0] && req_out_ready[0] && req_out_opcode[0] == F_WB) begin
    automatic tb_line_t line = tb_line_t'(req_out_addr[0]);
    if (!home_writebacks.exists(line)) home_writebacks[line] = 0;
    home_writebacks[line]++;
  end
  if (started && rst_n[1] && rsp_out_valid[1] && rsp_out_ready[1] &&
      (rsp_out_opcode[1] == R_COMP || rsp_out_opcode[1] == R_COMPDBID)) begin
    automatic tb_core core = sock[1].cores[rsp_out_id[1][9]];
    automatic int tag = int'(rsp_out_id[1][8:0]);
    if (core.out_ops.exists(tag) && core.out_ops[tag].kind == OP_WB) begin
      if (rsp_out_opcode[1] == R_COMPDBID) far_wb_dbid++;
      else begin
        far_wb_comp++;
        far_wb_comp_lines.push_back(core.out_ops[tag].line);
      end
    end
  end
end

task automatic read_filter_sets(int s, output int sets);
  bit [31:0] v;
  bit err;
  apb_read(s, 12'h030, v, err);
  sets = int'(v[12:0]);
  check(!err && sets >= 256 && sets <= 4096 && (sets & (sets - 1)) == 0, $sformatf(
        "s%0d PARAM_FILTER reads %08h, not a filter size", s, v));
  if (sets < 256) sets = 256;
endtask

// line homed in socket 0 or 1 that falls in the given filter set
function automatic tb_line_t set_line(int home, int sets, int set, int k);
  return home_line(home, tb_line_t'(longint'(k) * longint'(sets) + longint'(set)));
endfunction

function automatic int count_sent(int d, bit [4:0] op, tb_line_t line, longint after);
  int n = 0;
  foreach (link.dir[d].sent_log[k]) begin
    tb_msg m = link.dir[d].sent_log[k].msg;
    if (!m.is_dat && m.op == op && m.addr == line && link.dir[d].sent_log[k].t > after) n++;
  end
  return n;
endfunction

function automatic longint first_sent(int d, bit [4:0] op, tb_line_t line, longint after);
  foreach (link.dir[d].sent_log[k]) begin
    tb_msg m = link.dir[d].sent_log[k].msg;
    if (!m.is_dat && m.op == op && m.addr == line && link.dir[d].sent_log[k].t > after)
      return link.dir[d].sent_log[k].t;
  end
  return -1;
endfunction

// the far socket writes back a full set while new far reads of that set evict it
task automatic test_filter_wb_race();
  int sets;
  int offsets[19] = '{-30, -20, -12, -8, -4, 0, 4, 8, 12, 20, 30, -9, -7, -5, -3, -1, 1, 3, 5};
  int before_lookup;
  int after_lookup;
  tb_line_t all_lines[$];
  wait_link(200);
  read_filter_sets(0, sets);
  link.dir[0].log_en = 1;
  link.dir[1].log_en = 1;
  before_lookup = 0;
  after_lookup = 0;

  foreach (offsets[r]) begin
    int set = 40 + 24 * r;
    tb_line_t old_lines[16];
    tb_line_t new_lines[16];
    int t_read[16];
    int t_wb[16];
    int order[16];
    int last;
    longint t0;
    int comp0;

    // far socket holds the whole set E and dirty
    for (int k = 0; k < 16; k++) begin
      old_lines[k] = set_line(0, sets, set, k);
      new_lines[k] = set_line(0, sets, set, 16 + k);
      all_lines.push_back(old_lines[k]);
      all_lines.push_back(new_lines[k]);
      sock[1].cores[0].queue_op(new_op(OP_RU, old_lines[k], 0));
    end
    for (int k = 0; k < 16; k++)
      sock[1].cores[0].queue_op(new_op(OP_STORE, old_lines[k], {32'(r), 32'(k) + 32'h100}));
    wait_idle_bounded(20000, "filling the set");
    home_writebacks.delete();
    comp0 = far_wb_comp;

    // the first rounds send each group at once, the later ones interleave single
    // requests two cycles apart with the WriteBacks in a shuffled order
    for (int k = 0; k < 16; k++) order[k] = k;
    if (r >= 11)
      for (int k = 15; k > 0; k--) begin
        int j = int'(rnd_range(k + 1));
        int swap = order[k];
        order[k] = order[j];
        order[j] = swap;
      end
    for (int k = 0; k < 16; k++) begin
      if (r < 11) begin
        t_read[k] = (offsets[r] < 0) ? 0 : offsets[r];
        t_wb[k] = (offsets[r] < 0) ? -offsets[r] : 0;
      end else begin
        t_read[k] = 10 + 2 * k;
        t_wb[order[k]] = 10 + 2 * k + offsets[r];
      end
    end
    last = 0;
    for (int k = 0; k < 16; k++) begin
      if (t_read[k] > last) last = t_read[k];
      if (t_wb[k] > last) last = t_wb[k];
    end
    t0 = cycle;
    for (int t = 0; t <= last; t++) begin
      for (int k = 0; k < 16; k++) begin
        if (t_wb[k] == t) sock[1].cores[0].queue_op(new_op(OP_WB, old_lines[k], 0));
        if (t_read[k] == t) sock[1].cores[1].queue_op(new_op(OP_RS, new_lines[k], 0));
      end
      @(negedge clk);
    end
    wait_idle_bounded(30000, $sformatf("race at offset %0d", offsets[r]));

    // one write per line at the home, with the far data
    for (int k = 0; k < 16; k++) begin
      int n = home_writebacks.exists(old_lines[k]) ? home_writebacks[old_lines[k]] : 0;
      int m = home_writebacks.exists(new_lines[k]) ? home_writebacks[new_lines[k]] : 0;
      check(n == 1, $sformatf("offset %0d: line %0h written %0d times at its home", offsets[r],
                              old_lines[k], n));
      check(m == 0, $sformatf("offset %0d: line %0h read shared was written %0d times",
                              offsets[r], new_lines[k], m));
      check(sock[0].home.mem.exists(old_lines[k]) &&
            sock[0].home.mem[old_lines[k]] == rf.cur_data(old_lines[k]) &&
            !(sock[0].home.mem_poison.exists(old_lines[k]) && sock[0].home.mem_poison[old_lines[k]] != 0),
            $sformatf("offset %0d: home of line %0h does not hold the far data", offsets[r],
                      old_lines[k]));
    end

    // classify each race by the answer to the far WriteBack
    for (int k = 0; k < 16; k++) begin
      longint t_wb = first_sent(1, L_WB, old_lines[k], t0);
      longint t_snp = first_sent(0, L_SNPU, old_lines[k], t0);
      bit dropped = 0;
      foreach (far_wb_comp_lines[j]) if (j >= comp0 && far_wb_comp_lines[j] == old_lines[k]) dropped = 1;
      if (t_wb < 0 || t_snp < 0) continue;
      if (dropped) after_lookup++;
      else if (t_snp > t_wb) before_lookup++;
    end
    $display("offset %0d: %0d far WriteBacks answered Comp so far, %0d CompDBID", offsets[r],
             far_wb_comp, far_wb_dbid);
  end

  $display("filter_wb_race: %0d WriteBacks taken before the back-invalidation's lookup, %0d after it",
           before_lookup, after_lookup);
  check(before_lookup > 0, "no WriteBack met a back-invalidation before its conflict lookup");
  check(after_lookup > 0, "no WriteBack met a back-invalidation after its conflict lookup");

  // every line reads back its last value at its home socket
  foreach (all_lines[k]) sock[0].cores[k % 2].queue_op(new_op(OP_RS, all_lines[k], 0));
  wait_idle_bounded(30000, "reading the lines back");
  final_checks();
endtask

// far reads spread over 64 lines of one set, so that almost every miss evicts
task automatic test_filter_set_full();
  int sets;
  int set;
  tb_line_t lines[64];
  int n_snp;
  int n_issued;
  longint t0;
  wait_link(200);
  read_filter_sets(0, sets);
  set = sets - 3;
  for (int k = 0; k < 64; k++) lines[k] = set_line(0, sets, set, k);
  link.dir[0].log_en = 1;
  gen_home_snoops = 1;
  sock[0].bp_out = 20;
  sock[1].bp_out = 20;

  // first fill the set, then each new line evicts
  for (int k = 0; k < 16; k++)
    sock[1].cores[k % 2].queue_op(new_op(k % 3 == 0 ? OP_RS : OP_RU, lines[k], 0));
  wait_idle_bounded(20000, "filling the set");
  t0 = cycle;
  n_issued = 0;
  while (cycle - t0 < 12000) begin
    @(negedge clk);
    for (int c = 0; c < 2; c++) begin
      tb_line_t line;
      int st;
      int kind;
      int r;
      tb_op op;
      if (!chance(20) || sock[1].cores[c].pend_q.size() > 2) continue;
      line = lines[rnd_range(64)];
      st = rf.state_of(1, c, line);
      r = rnd_range(100);
      case (st)
        ST_I: kind = (r < 50) ? OP_RS : OP_RU;
        ST_S: kind = (r < 40) ? OP_RU : (r < 70) ? OP_EV : OP_DROP;
        ST_E: kind = (r < 60) ? OP_STORE : (r < 85) ? OP_WB : OP_EV;
        default: continue;
      endcase
      if (!allowed(1, c, line, kind)) continue;
      op = new_op(kind, line, {32'(c), rnd()});
      rf.lock(line);
      sock[1].cores[c].queue_op(op);
      n_issued++;
    end
    // local writers keep the home side busy on the same set
    if (chance(2)) begin
      tb_line_t line = lines[rnd_range(64)];
      if (allowed(0, 0, line, OP_RU) && rf.state_of(0, 0, line) == ST_I) begin
        rf.lock(line);
        sock[0].cores[0].queue_op(new_op(OP_RU, line, 0));
      end
    end
  end
  wait_idle_bounded(30000, "set-full traffic");
  n_snp = 0;
  foreach (lines[k]) n_snp += count_sent(0, L_SNPU, lines[k], t0);
  $display("filter_set_full: %0d far operations issued, %0d SnpUnique sent to the far socket",
           n_issued, n_snp);
  check(n_snp >= 16, $sformatf("only %0d SnpUnique for a set that overflows", n_snp));

  // the home socket reads every line back
  for (int k = 0; k < 64; k++) sock[0].cores[1].queue_op(new_op(OP_RS, lines[k], 0));
  wait_idle_bounded(20000, "reading the set back");
  final_checks();
endtask

// the read stream of the throughput test, with a footprint past the far filter
task automatic test_throughput_filter_full();
  longint rt0;
  longint rt1;
  int h;
  int sets;
  int capacity;
  longint d0;
  longint window;
  longint lines_read;
  real frac;
  real per_hdr;
  real outstanding;
  real snp_per_read;
  int hdr0;
  int lines0;
  int n_snp;
  tb_line_t start;
  wait_link(300);
  read_filter_sets(1, sets);
  capacity = sets * 16;
  sock[1].home.lat_bridge = 4;
  sock[1].home.grant_e_pct = 0;
  one_read_rt(home_line(1, 'h10), rt0);
  h = 4 + 100 - int'(rt0);
  if (h < 0) h = 0;
  sock[1].home.lat_bridge = h;
  one_read_rt(home_line(1, 'h11), rt1);
  check(rt1 == 100, $sformatf("round trip %0d cycles (set to 100)", rt1));

  // fill the far filter, then measure
  start = home_line(1, 'h100000);
  flow_depth = 128;
  flow_next = start;
  flow_on = 1;
  while (longint'(flow_next - start) < longint'(capacity) + 2048 && cycle < max_cycles - 20000)
    @(negedge clk);
  check(longint'(flow_next - start) >= longint'(capacity), $sformatf(
        "only %0d reads issued for a filter of %0d lines", flow_next - start, capacity));
  d0 = sock[0].n_dat_out;
  hdr0 = link.dir[1].n_hdr_with_data;
  lines0 = link.dir[1].n_lines;
  lines_read = longint'(flow_next);
  sum_out = 0;
  n_out_samples = 0;
  link.dir[1].sent_log.delete();
  link.dir[1].log_en = 1;
  window = 4000;
  cycles(int'(window));
  link.dir[1].log_en = 0;
  flow_on = 0;
  lines_read = longint'(flow_next) - lines_read;
  n_snp = 0;
  foreach (link.dir[1].sent_log[k])
    if (!link.dir[1].sent_log[k].msg.is_dat && link.dir[1].sent_log[k].msg.op == L_SNPU) n_snp++;
  link.dir[1].sent_log.delete();
  frac = real'(sock[0].n_dat_out - d0) / real'(window);
  per_hdr = real'(link.dir[1].n_lines - lines0) /
      real'((link.dir[1].n_hdr_with_data - hdr0) > 0 ? (link.dir[1].n_hdr_with_data - hdr0) : 1);
  outstanding = real'(sum_out) / real'(n_out_samples > 0 ? n_out_samples : 1);
  snp_per_read = real'(n_snp) / real'(lines_read > 0 ? lines_read : 1);
  $display("throughput_filter_full: read data on %0.1f%% of %0d cycles, round trip %0d, %0.2f lines per header flit, %0.1f reads outstanding, %0.2f back-invalidations per read, filter %0d lines",
           frac * 100.0, window, rt1, per_hdr, outstanding, snp_per_read, capacity);
  if (frac < 0.95) note($sformatf("read data fraction %0.3f with the far filter full", frac));
  check(snp_per_read >= 0.9, $sformatf(
        "%0d back-invalidations for %0d reads: the far filter is not full", n_snp, lines_read));
  wait_idle_bounded(30000, "throughput drain");
  final_checks();
endtask

// orphan response or CompData naming an outbound tag above the default depth
function automatic void inject_outbound_orphan(bit data);
  bit [4:0] ops[3] = '{L_COMP, L_COMPDBID, L_ERR};
  bit [7:0] tag = 8'(128 + rnd_range(128));
  bit [2:0] gen = 3'(rnd());
  tb_msg m;
  if (data) begin
    m = new_dat(3'(1 + rnd_range(2)), tag, gen, 2'd0, {16{rnd()}});
    m.fault = K_ORPHAN_DAT;
  end else begin
    m = new_full(ops[rnd_range(3)], tag, gen, '0, 0);
    m.fault = K_ORPHAN_RSP;
  end
  m.counted = 1;
  link.dir[1].steal[data ? T_DAT : T_RSP]++;
  link.dir[1].inject_q.push_back(m);
endfunction

// orphan responses, orphan data and timeouts at once, with the log left full
task automatic test_lost_records(bit outbound_only);
  bit [31:0] st;
  bit [31:0] v;
  bit err;
  bit [31:0] count0[17];
  bit [31:0] count1[17];
  int n_timeouts;
  int injected;
  int matched;
  int link_faults;
  int drained;
  int got_timeouts;
  int misses;
  int lost;
  int counted;
  int unit_lost;
  int timeout;
  longint t0;
  tb_op reads[$];
  wait_link(200);
  timeout = timeout_cycles();
  for (int c = 1; c <= 16; c++) begin
    apb_read(0, 12'(12'h080 + 4 * c), count0[c], err);
    check(!err, $sformatf("ERR_COUNT[%0d] not readable", c));
  end

  // reads whose CompData is lost, so they expire together
  n_timeouts = 24;
  link.dir[1].drop_n[3] += n_timeouts;
  link.dir[1].check_credits = 0;
  for (int k = 0; k < n_timeouts; k++) begin
    tb_op op = new_op(OP_RS, home_line(1, 'h3000 + tb_line_t'(k)), 0);
    op.expect_err = 1;
    sock[0].cores[k % 2].queue_op(op);
    reads.push_back(op);
  end
  t0 = cycle;
  while (cycle - t0 < longint'(timeout) - 600) @(negedge clk);

  // orphans flood the receiver across the expiries, several to a header flit
  for (int k = 0; k < 1200; k++) begin
    @(negedge clk);
    for (int n = 0; n < 4 && link.dir[1].credit_room(T_RSP) >= 6; n++)
      if (outbound_only) inject_outbound_orphan(0);
      else link.dir[1].inject_extra(K_ORPHAN_RSP);
    for (int n = 0; n < 2 && link.dir[1].credit_room(T_DAT) >= 16; n++)
      if (outbound_only) inject_outbound_orphan(1);
      else link.dir[1].inject_extra(K_ORPHAN_DAT);
  end
  // units still hand queued records to the log long after the flood
  t0 = cycle;
  lost = -1;
  while (cycle - t0 < 100000) begin
    cycles(1000);
    apb_read(0, 12'h040, st, err);
    if (int'(st[31:16]) == lost) break;
    lost = int'(st[31:16]);
  end
  check(int'(st[31:16]) == lost, "error records still arriving 100,000 cycles after the flood");
  foreach (reads[k]) check(reads[k].done && reads[k].outcome == OUT_ERR, $sformatf(
      "read of line %0h with lost data did not end with an error response", reads[k].line));

  // records in the log, lost records and cause counters
  apb_read(0, 12'h040, st, err);
  lost = int'(st[31:16]);
  for (int c = 1; c <= 16; c++) apb_read(0, 12'(12'h080 + 4 * c), count1[c], err);
  apb_read(0, 12'h050, v, err);
  check(lost == 0 || v[1], $sformatf("IRQ_STATUS %08h: OVERFLOW not raised for %0d lost records",
                                     v, lost));
  log_lost[0] = 0;
  drain_log(0);
  drain_log(1);
  drained = log_recs[0].size();
  got_timeouts = count_recs(0, C_TIMEOUT);
  counted = 0;
  for (int c = 1; c <= 16; c++) counted += int'(count1[c] - count0[c]);
  link_faults = link.dir[1].recs.size();
  injected = link_faults;
  matched = 0;
  foreach (log_recs[0][i]) begin
    tb_logrec r = log_recs[0][i];
    if (r.cause == C_TIMEOUT) continue;
    check(r.cause == C_ORPHAN, $sformatf("unexpected record %s", r.str()));
    foreach (link.dir[1].recs[j]) begin
      tb_fault f = link.dir[1].recs[j];
      if (f.matched || f.cause != r.cause || f.cls != r.cls || f.op != r.op || f.tag != r.tag ||
          f.gen != r.gen || f.flit != r.flit)
        continue;
      f.matched = 1;
      r.matched = 1;
      matched++;
      break;
    end
    check(r.matched, $sformatf("record matches no injected orphan: %s", r.str()));
  end
  misses = (injected - matched) + (n_timeouts - got_timeouts);
  unit_lost = lost - (counted - drained);
  $display("lost_records: %0d orphans injected (%0d found in the log), %0d timeouts; log held %0d records (%0d timeouts); OVERFLOW %0d; cause counters %0d; %0d lost before the log",
           link_faults, matched, n_timeouts, drained, got_timeouts, lost, counted, unit_lost);
  check(got_timeouts <= n_timeouts, $sformatf("%0d timeout records for %0d expiries", got_timeouts,
                                              n_timeouts));
  check(drained + lost == link_faults + n_timeouts, $sformatf(
        "%0d records logged and %0d counted lost for %0d faults", drained, lost,
        link_faults + n_timeouts));
  check(misses == lost, $sformatf("fault matcher found %0d misses, OVERFLOW counted %0d", misses,
                                  lost));
  check(counted >= drained && counted <= link_faults + n_timeouts, $sformatf(
        "cause counters rose by %0d for %0d records logged and %0d faults", counted, drained,
        link_faults + n_timeouts));
  check(unit_lost > 0, "no record was lost at a unit's own queue");
  check(log_recs[1].size() == 0, $sformatf("s1 logged %0d records", log_recs[1].size()));
  apb_read(0, 12'h040, st, err);
  check(st[31:16] == 0, $sformatf("ERR_LOG_STATUS %08h after the overflow count was cleared", st));
  link.dir[1].check_credits = 1;
  wait_idle_bounded(20000, "lost_records");
  final_checks();
endtask

// Software clears CTRL.LINK_EN of bridge 0 while the link controller keeps the link up for
// 100 more cycles. The drain starts at the clear, and STATUS.QUIESCED waits for its end.
task automatic test_linkdown_clear_held();
  int sets;
  tb_line_t held_e[$];
  tb_op far_reads[$];
  int sent_before;
  int sent_after;
  bit [31:0] rx_before[4];
  bit [31:0] v;
  bit err;
  bit ok;
  bit quiesced_early;
  wait_link(200);
  read_filter_sets(0, sets);
  for (int k = 0; k < 8; k++) begin
    tb_line_t line = set_line(0, sets, (k * 131 + 5) % sets, k / 4);
    held_e.push_back(line);
    sock[1].cores[k % 2].queue_op(new_op(OP_RU, line, 0));
    sock[1].cores[k % 2].queue_op(new_op(OP_STORE, line, 64'h7100 + 64'(k)));
  end
  wait_idle_bounded(20000, "taking the lines");

  link.hold_up = 100;
  sw_link_want[0] = 0;
  apb_write(0, 12'h000, 32'h0);
  cycles(10);
  sent_before = 0;
  for (int k = 0; k < 4; k++) sent_before += link.dir[0].n_cls[k];
  for (int k = 0; k < 4; k++) apb_read(0, 12'(12'h110 + 4 * k), rx_before[k], err);

  // far requests keep arriving while the link is held up
  for (int k = 0; k < 8; k++) begin
    tb_op op = new_op(OP_RS, set_line(0, sets, (k * 71 + 3) % sets, 6), 0);
    op.expect_err = 1;
    sock[1].cores[k % 2].queue_op(op);
    far_reads.push_back(op);
  end
  quiesced_early = 0;
  while (link.up) begin
    apb_read(0, 12'h020, v, err);
    if (link.up && v[2]) quiesced_early = 1;
  end
  check(!quiesced_early, "linkdown_clear_quiesced: STATUS.QUIESCED set while i_link_up was high");
  sent_after = 0;
  for (int k = 0; k < 4; k++) sent_after += link.dir[0].n_cls[k];
  check(sent_after == sent_before, $sformatf(
        "linkdown_clear_sent: bridge 0 sent %0d messages after CTRL.LINK_EN was cleared",
        sent_after - sent_before));
  for (int k = 0; k < 4; k++) begin
    bit [31:0] rx_now;
    apb_read(0, 12'(12'h110 + 4 * k), rx_now, err);
    check(rx_now == rx_before[k], $sformatf(
          "linkdown_clear_parsed: RX_COUNT[%0d] of bridge 0 rose from %0d to %0d after the clear", k,
          rx_before[k], rx_now));
  end

  poll_reg(0, 12'h020, 32'h6, 32'h4, 20000, "linkdown_clear_drain: s0 drain ends quiesced", ok);
  foreach (held_e[k])
    check(sock[0].home.mem_poison.exists(held_e[k]) && sock[0].home.mem_poison[held_e[k]] == 2'b11,
          $sformatf("linkdown_clear_poison: line %0h held E by the far socket not written poisoned",
                    held_e[k]));

  link.hold_up = 0;
  enable_link(0);
  wait_link(300);
  wait_idle_bounded(20000, "linkdown_clear_held");
  drain_log(0);
  drain_log(1);
  final_checks();
endtask

// With the log unread, the far side returns seven credits of every type in each of 400
// cycles. Every loss counts in OVERFLOW in the cycle after it, so the count has settled
// 60 cycles after the last excess credit.
task automatic test_lost_count_settled();
  bit [31:0] st_early;
  bit [31:0] st_late;
  bit err;
  wait_link(200);
  apb_write(0, 12'h040, 32'h0);
  link.crd_flood[1] = 400;
  while (link.crd_flood[1] > 0) @(negedge clk);
  cycles(60);
  apb_read(0, 12'h040, st_early, err);
  cycles(400);
  apb_read(0, 12'h040, st_late, err);
  check(st_early[31:16] > 0, "lost_count_settled: no record was lost under the credit flood");
  check(st_late[31:16] == st_early[31:16], $sformatf(
        "lost_count_settled: OVERFLOW rose from %0d to %0d after the last excess credit",
        st_early[31:16], st_late[31:16]));
  final_checks();
endtask

// lines held E by the far socket are written poisoned at their home before the drain ends
task automatic test_linkdown_sweep_poison();
  int sets;
  tb_line_t held_e[$];
  tb_line_t held_s[$];
  tb_op after[$];
  bit ok;
  wait_link(200);
  read_filter_sets(0, sets);
  for (int k = 0; k < 24; k++) begin
    tb_line_t line = set_line(0, sets, (k * 97 + 11) % sets, k / 8);
    held_e.push_back(line);
    sock[1].cores[k % 2].queue_op(new_op(OP_RU, line, 0));
  end
  foreach (held_e[k])
    if (k % 3 != 0) sock[1].cores[k % 2].queue_op(new_op(OP_STORE, held_e[k], 64'h5000 + 64'(k)));
  for (int k = 0; k < 8; k++) begin
    tb_line_t line = set_line(0, sets, (k * 53 + 7) % sets, 5);
    held_s.push_back(line);
    sock[1].cores[k % 2].queue_op(new_op(OP_RS, line, 0));
  end
  wait_idle_bounded(20000, "taking the lines");
  foreach (held_e[k])
    check(rf.state_of(1, k % 2, held_e[k]) == ST_E, $sformatf("line %0h not held E by the far socket",
                                                              held_e[k]));

  link.force_down = 1;
  poll_reg(0, 12'h020, 32'h6, 32'h4, 20000, "s0 drain ends quiesced", ok);
  foreach (held_e[k])
    check(sock[0].home.mem_poison.exists(held_e[k]) && sock[0].home.mem_poison[held_e[k]] == 2'b11,
          $sformatf("line %0h held E by the far socket not written poisoned when s0 quiesced",
                    held_e[k]));
  foreach (held_s[k])
    check(!sock[0].home.mem_poison.exists(held_s[k]) || sock[0].home.mem_poison[held_s[k]] == 0,
          $sformatf("line %0h held S by the far socket was written poisoned", held_s[k]));
  poll_reg(1, 12'h020, 32'h6, 32'h4, 20000, "s1 drain ends quiesced", ok);

  // poisoned at the home, intact where only shared
  link.force_down = 0;
  enable_link(0);
  enable_link(1);
  wait_link(300);
  foreach (held_e[k]) begin
    tb_op op = new_op(OP_RS, held_e[k], 0);
    op.expect_err = 1;
    sock[0].cores[k % 2].queue_op(op);
    after.push_back(op);
  end
  foreach (held_s[k]) sock[0].cores[k % 2].queue_op(new_op(OP_RU, held_s[k], 0));
  wait_idle_bounded(20000, "reads after the drain");
  foreach (after[k]) check(after[k].done && after[k].outcome == OUT_POISON, $sformatf(
      "read of line %0h after the sweep ended with outcome %0d, not poison", after[k].line,
      after[k].outcome));
  drain_log(0);
  drain_log(1);
  final_checks();
endtask

// The far socket shares three full sets, and new far reads of those sets evict its lines. Each
// eviction takes a snoop-tracker entry for its back-invalidation, whose far snoop waits at the
// far socket's fabric, so the reads beyond the 32 entries retry. The link goes down at a
// different time in each round, and the far fabric takes the snoops again once the drain has
// started.
task automatic test_linkdown_retry();
  int sets;
  int offsets[6] = '{150, 250, 400, 600, 900, 1400};
  int extra[6] = '{2, 8, 4, 6, 3, 5};
  int n_err;
  int n_ok;
  wait_link(200);
  read_filter_sets(0, sets);
  n_err = 0;
  n_ok = 0;

  foreach (offsets[r]) begin
    int base = 29 + 53 * r;
    tb_line_t lines[$];
    tb_op far_reads[$];
    tb_op after[$];
    longint t0;
    bit ok;

    // far socket shares the three sets
    for (int k = 0; k < 48; k++) begin
      lines.push_back(set_line(0, sets, base + k % 3, k / 3));
      sock[1].cores[k % 2].queue_op(new_op(OP_RS, lines[k], 0));
    end
    wait_idle_bounded(20000, $sformatf("sharing the sets, offset %0d", offsets[r]));

    // evictions beyond the snoop tracker
    sock[1].hold_snp_out = 1;
    for (int k = 0; k < 32 + extra[r]; k++) begin
      tb_line_t line = set_line(0, sets, base + k % 3, 16 + k / 3);
      tb_op op = new_op(k % 2 ? OP_RU : OP_RS, line, 0);
      sock[1].cores[k % 2].queue_op(op);
      far_reads.push_back(op);
      lines.push_back(line);
    end
    t0 = cycle;
    while (cycle - t0 < longint'(offsets[r])) @(negedge clk);

    link.force_down = 1;
    cycles(30);
    sock[1].hold_snp_out = 0;
    wait_idle_bounded(30000, $sformatf("requests at link down, offset %0d", offsets[r]));
    for (int s = 0; s < 2; s++)
      poll_reg(s, 12'h020, 32'h6, 32'h4, 20000, $sformatf(
               "offset %0d: s%0d drain ends quiesced", offsets[r], s), ok);
    foreach (far_reads[k]) begin
      check(far_reads[k].done && far_reads[k].outcome inside {OUT_OK, OUT_ERR, OUT_POISON},
            $sformatf("offset %0d: far read of line %0h ended with outcome %0d", offsets[r],
                      far_reads[k].line, far_reads[k].outcome));
      if (far_reads[k].outcome == OUT_ERR || far_reads[k].outcome == OUT_POISON) begin
        far_reads[k].expect_err = 1;
        n_err++;
      end else n_ok++;
    end

    // the far socket reads every line again over the new link
    link.force_down = 0;
    enable_link(0);
    enable_link(1);
    wait_link(100);
    foreach (lines[k]) begin
      tb_op op = new_op(OP_RS, lines[k], 0);
      sock[1].cores[k % 2].queue_op(op);
      after.push_back(op);
    end
    wait_idle_bounded(20000, $sformatf("reads after relink, offset %0d", offsets[r]));
    // a line the far socket may have taken E before the drain is poisoned at its home
    foreach (after[k]) begin
      bit may_be_e = 0;
      foreach (far_reads[j]) if (far_reads[j].line == after[k].line && far_reads[j].outcome == OUT_OK) may_be_e = 1;
      if (may_be_e && after[k].outcome == OUT_POISON) after[k].expect_err = 1;
      check(after[k].done && (after[k].outcome == OUT_OK || may_be_e && after[k].outcome == OUT_POISON),
            $sformatf("offset %0d: far read of line %0h after relink ended with outcome %0d",
                      offsets[r], after[k].line, after[k].outcome));
    end
  end

  $display("linkdown_retry: %0d far reads answered with data, %0d with an error or poison", n_ok,
           n_err);
  drain_log(0);
  drain_log(1);
  final_checks();
endtask
