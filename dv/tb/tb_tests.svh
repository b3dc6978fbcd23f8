// codec against independently computed vectors and against itself
task automatic test_codec();
  tb_flit_t data;
  tb_flit_t f;
  tb_flit_t want;
  tb_flit_t m;
  bit [63:0] s;
  tb_hdr h;
  tb_hdr d;
  tb_msg q[$];

  for (int i = 0; i < 64; i++) data[8*i+:8] = 8'(i);
  check(crc7_of(data) == 7'h40, $sformatf("crc7 vector %02h", crc7_of(data)));

  q.push_back(new_full(L_RS, 8'h12, 3'd5, 46'h200000001234, 0));
  q.push_back(new_dat(D_COMPDATA_S, 8'd3, 3'd1, 2'd0, data));
  begin
    tb_msg x = new_dat(D_COMPDATA_S, 8'd4, 3'd2, 2'd2, '0);
    x.check = 7'h55;
    q.push_back(x);
  end
  q.push_back(new_full(L_SNPRESP_I, 8'ha5, 3'd7, '0, 1));
  h = pack_hdr(q, T_RSP, 8'h37);
  check(q.size() == 0, "pack took every message");
  f = encode_hdr(h);
  want = 512'h000000000000000000000000002cec4000000000000000001e973000000000000000ab2048010344b9ac00000040000000246944815a19b98f3719374219b8e3;
  check(f == want, $sformatf("header vector\n got %h\nwant %h", f, want));

  d = decode_hdr(f);
  check(is_header(d, 1) && is_header(d, 0), "vector decodes as a header");
  check(d.full[0].op == L_RS && d.full[0].tag == 8'h12 && d.full[0].gen == 3'd5 &&
        d.full[0].addr == 46'h200000001234, "slot 0 fields");
  check(d.lines.size() == 2 && d.lines[1].tag == 8'd4 && d.lines[1].poison == 2'd2 &&
        d.lines[1].check == 7'h55, "compact fields");
  check(d.full[2].op == L_SNPRESP_I && d.full[2].shared == 1, "slot 2 fields");
  check(d.rc_type == 3'(T_RSP) && d.rc_count == 8'h37 && d.dcount == 5'd2, "control fields");

  s = TB_SCRAMBLE_SEED;
  m = scr_next(s);
  check(m[63:0] == 64'h3f2800d6569e01b4 && s == 64'hf7bfd187e61dfc7a, "scrambler vector");
  m = scr_next(s);
  want = 512'h8e05319fe5e6116b4e417b2596a942842b3977acd4c01a7a8315a8935850a2746cffc72319568ca7c0fbb6ec64d0e40504f961248ccfdbb86caf9459e0279802;
  check((data ^ m) == want, "scrambled data vector");

  // the header vector reseeds the state
  check(hdr_flit(f), "codec_reseed_header: header vector fails the sync and control CRC test");
  m = scr_flit(s, f, 1);
  check(s == 64'h8e145c50cbb2750c, $sformatf(
        "codec_reseed_state: state %h after the header vector", s));
  m = scr_flit(s, data, 0);
  want = 512'hb2ea339a191631d7b578d83eea17817f6b11f282851403b2e7809b36d065c3bf752e61e3933047baed8bf62405950112907dcf6d96aa09cbf1caec9b6ed7d3e6;
  check((data ^ m) == want && s == 64'h8dd40ea6222c08ef,
        "codec_reseed_data: data vector after the header vector");

  // every single-bit error of a used field is caught
  for (int b = 0; b < 512; b++) begin
    tb_flit_t e = f;
    tb_hdr x;
    e[b] = ~e[b];
    x = decode_hdr(e);
    if (b < 88) check(!is_header(x, 0) || !is_header(x, 1), $sformatf("control bit %0d", b));
    else if (b < 88 + 106 || (b >= 88 + 212 && b < 88 + 318))
      check(!is_header(x, 1), $sformatf("full slot bit %0d", b));
    else if (b < 88 + 212) check(!x.group_ok, $sformatf("group bit %0d", b));
  end

  // random round trips
  for (int n = 0; n < 300; n++) begin
    tb_msg in[$];
    tb_msg keep[$];
    tb_hdr r;
    tb_hdr back;
    int k = 1 + rnd_range(12);
    for (int i = 0; i < k; i++) begin
      if (chance(50))
        in.push_back(new_full(5'(rnd()), 8'(rnd()), 3'(rnd()), tb_line_t'({rnd(), rnd()}),
                              1'(rnd())));
      else
        in.push_back(new_dat(3'(1 + rnd_range(5)), 8'(rnd()), 3'(rnd()), 2'(rnd()),
                             {16{rnd()}}));
    end
    keep = in;
    r = pack_hdr(in, rnd_range(5), 8'(rnd()));
    back = decode_hdr(encode_hdr(r));
    check(is_header(back, 1) || (back.used == 0), $sformatf("round trip %0d is a header", n));
    check(back.dcount == r.dcount && back.rc_type == r.rc_type && back.rc_count == r.rc_count,
          $sformatf("round trip %0d control", n));
    for (int i = 0; i < 4; i++) begin
      check(back.fmt[i] == r.fmt[i], $sformatf("round trip %0d format %0d", n, i));
      if (r.fmt[i] == 2'd1)
        check(back.full[i].op == r.full[i].op && back.full[i].tag == r.full[i].tag &&
              back.full[i].gen == r.full[i].gen && back.full[i].addr == r.full[i].addr &&
              back.full[i].shared == r.full[i].shared, $sformatf("round trip %0d slot %0d", n, i));
    end
    check(back.lines.size() == r.lines.size(), $sformatf("round trip %0d lines", n));
    foreach (back.lines[j])
      if (j < r.lines.size())
        check(back.lines[j].tag == r.lines[j].tag && back.lines[j].gen == r.lines[j].gen &&
              back.lines[j].poison == r.lines[j].poison &&
              back.lines[j].check == r.lines[j].check && back.lines[j].op == r.lines[j].op,
              $sformatf("round trip %0d line %0d", n, j));
  end

  // link model edits keep the stream well formed
  test_link_edits();
  test_rcv_rules();
endtask

// records due at the last flit of a stream, or -1 when one has another cause
function automatic int last_recs(tb_link_sock_dir a, int cause);
  tb_fault fs[$] = a.out_exp[a.out_exp.size()-1];
  foreach (fs[k]) if (fs[k].cause != cause) return -1;
  return fs.size();
endfunction

// the receiver classification model on short streams
task automatic test_rcv_rules();
  tb_link_sock_dir a;
  tb_hdr h;
  tb_hdr e;
  tb_msg q[$];
  tb_msg none[$];
  tb_flit_t hf;
  a = new(0, 1);
  a.check_credits = 0;

  // a clean interleaved header flit keeps the burst, an empty one cuts it
  q.push_back(new_dat(D_COMPDATA_S, 8'd1, 3'd0, 2'd0, {16{rnd()}}));
  h = pack_hdr(q, 7, 8'd0);
  hf = encode_hdr(h);
  a.emit(hf, 0, h.lines);
  check(a.rcv_expect == 1 && a.out_scr == scr_seed(hf) && a.rcv_scr == a.out_scr,
        "codec_rules_announce: header flit with one line");
  q.push_back(new_full(L_COMP, 8'd2, 3'd0, '0, 0));
  h = pack_hdr(q, 7, 8'd0);
  a.emit(encode_hdr(h), 0, none);
  check(a.rcv_expect == 1 && last_recs(a, 0) == 0, "codec_rules_keep: interleaved header flit");
  e = new();
  e.rc_type = 3'd7;
  hf = encode_hdr(e);
  a.emit(hf, 0, none);
  check(a.rcv_expect == 0 && last_recs(a, C_BEAT_COUNT) == 1,
        "codec_rules_cut: empty header flit inside a burst");
  check(a.rcv_scr == scr_seed(hf), "codec_rules_cut_seed: empty header flit reseeds");
  a.emit({16{rnd()}}, 1, none);
  check(last_recs(a, C_BEAT_COUNT) == 1 && a.rcv_scr == a.out_scr,
        "codec_rules_unannounced: data flit of the cut burst");
  a.emit({16{rnd()}}, 1, none);
  check(last_recs(a, 0) == 0, "codec_rules_run: second unannounced flit of a run");

  // a flagged header flit inside a burst cuts it, and a lost flit moves the sender alone
  q.push_back(new_dat(D_COMPDATA_S, 8'd3, 3'd0, 2'd0, {16{rnd()}}));
  h = pack_hdr(q, 7, 8'd0);
  a.emit(encode_hdr(h), 0, h.lines);
  q.push_back(new_full(L_COMP, 8'd4, 3'd0, '0, 0));
  h = pack_hdr(q, 7, 8'd0);
  a.emit(encode_hdr(h), 0, none, 1);
  check(a.rcv_expect == 0 && last_recs(a, C_BEAT_COUNT) == 1,
        "codec_rules_flagged: flagged header flit inside a burst");
  hf = encode_hdr(e);
  hf[39:32] = 8'h5a;
  hf[87:64] = crc_bits(hf, 63, 64, 24, TB_CRC24_POLY, TB_CRC24_INIT);
  a.emit(hf, 0, none, 0, null, 1);
  check(a.out_scr == scr_seed(hf) && a.rcv_scr != a.out_scr, "codec_rules_lost: lost header flit");
  a.emit(encode_hdr(e), 0, none);
  check(a.rcv_scr == a.out_scr, "codec_rules_resync: next header flit resyncs");
endtask

// stream from the packer, through one direction with drops and duplicates, into a monitor
task automatic test_link_edits();
  tb_link_sock_dir a;
  tb_link_sock_dir mon;
  bit [63:0] scr;
  tb_flit_t hf;
  int sent_n;
  int got_n;
  int dropped;
  int duped;
  a = new(0, 2);
  mon = new(1, 1);
  a.check_credits = 0;
  mon.check_credits = 0;
  mon.check_rc = 0;
  mon.log_en = 1;
  a.rate_drop = 5000;
  a.rate_dup = 5000;
  scr = TB_SCRAMBLE_SEED;
  sent_n = 0;
  for (int n = 0; n < 400; n++) begin
    tb_msg in[$];
    tb_hdr r;
    tb_flit_t m;
    int k = 1 + rnd_range(8);
    for (int i = 0; i < k; i++) begin
      if (chance(50)) in.push_back(new_full(L_COMP, 8'(n), 3'(i), '0, 0));
      else in.push_back(new_dat(D_COMPDATA_S, 8'(n), 3'(i), 2'd0, {16{rnd()}}));
    end
    r = pack_hdr(in, T_DAT, 8'(a.in_cnt[T_DAT] + 0));
    // running count of the packed messages
    r.rc_count = 8'(a.in_cnt[T_DAT] + r.lines.size());
    now++;
    hf = encode_hdr(r);
    scr = scr_seed(hf);
    a.step(1, 1, hf, 0);
    if (a.rx_valid) mon.step(1, 1, a.rx_flit, 0);
    sent_n += 4 - 0;
    foreach (r.lines[j]) begin
      now++;
      m = scr_next(scr);
      a.step(1, 1, r.lines[j].data ^ m, 0);
      if (a.rx_valid) mon.step(1, 1, a.rx_flit, 0);
    end
  end
  for (int n = 0; n < 4000; n++) begin
    now++;
    a.step(1, 0, '0, 0);
    if (a.rx_valid) mon.step(1, 1, a.rx_flit, 0);
    else mon.step(1, 0, '0, 0);
  end
  check(a.faults_injected > 0, "link edits injected faults");
  check(mon.in_expect.size() == 0, "monitor has no data outstanding");
  foreach (mon.sent_log[k]) begin
    tb_msg x = mon.sent_log[k].msg;
    if (x.is_dat && mon.sent_log[k].data_flit)
      check(crc7_of(x.data) == x.check, "edited data keeps its check");
  end
  $display("link edits: %0d faults, %0d messages through", a.faults_injected,
           mon.sent_log.size());
endtask

task automatic test_random(int bp_in, int bp_out, int ncycles, int pct, bit snoops = 0);
  wait_link(200);
  for (int s = 0; s < 2; s++) begin
    sock[s].bp_in = bp_in;
    sock[s].bp_out = bp_out;
    sock[s].send_snoops = snoops;
  end
  gen_pct = pct;
  gen_on[0] = 1;
  gen_on[1] = 1;
  cycles(ncycles);
  gen_on[0] = 0;
  gen_on[1] = 0;
  wait_idle_bounded(30000, "random");
  final_checks();
  $display("link: s0 sent %0d headers %0d data, s1 sent %0d headers %0d data", link.dir[0].n_hdr,
           link.dir[0].n_data, link.dir[1].n_hdr, link.dir[1].n_data);
  check(link.dir[0].n_data > 0 && link.dir[1].n_data > 0, "traffic crossed the link both ways");
endtask

task automatic test_reset_mid();
  int victim = 1;
  void'($value$plusargs("reset_socket=%d", victim));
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
  note($sformatf("reset of socket %0d in mid-traffic", victim));
  reset_socket(victim, 10);
  cycles(3000);
  gen_on[0] = 0;
  gen_on[1] = 0;
  wait_idle_bounded(30000, "reset_mid");
  final_checks();
endtask

// a request presented in the first cycle after each reset ends
task automatic test_first_cycle();
  tb_op op[3];
  op[0] = new_op(OP_RS, home_line(1, 'h100), 0);
  sock[0].cores[0].queue_op(op[0]);
  cycles(12);
  check(op[0].t_accept == release_edge[0], $sformatf(
        "request presented in the first cycle after reset accepted at edge %0d (reset ended at %0d)",
        op[0].t_accept, release_edge[0]));
  enable_link(0);
  enable_link(1);
  wait_link(50);
  wait_idle_bounded(5000, "first request");
  check(op[0].done && (op[0].outcome == OUT_OK || op[0].outcome == OUT_ERR),
        "request of the first cycle completes");

  for (int s = 0; s < 2; s++) begin
    @(negedge clk);
    rst_cnt[s] = 6;
    @(negedge clk);
    op[s+1] = new_op(OP_RU, home_line(1 - s, 'h200 + tb_line_t'(s)), 0);
    sock[s].cores[1].queue_op(op[s+1]);
    cycles(7);
    check(op[s+1].t_accept == release_edge[s], $sformatf(
          "socket %0d: request in the first cycle after reset accepted at edge %0d (reset ended at %0d)",
          s, op[s+1].t_accept, release_edge[s]));
    enable_link(s);
    wait_link(50);
    wait_idle_bounded(5000, $sformatf("request after reset of socket %0d", s));
    check(op[s+1].done && (op[s+1].outcome == OUT_OK || op[s+1].outcome == OUT_ERR),
          $sformatf("request queued in reset of socket %0d completes", s));
  end
  final_checks();
endtask

// find the link messages of one read: request flit out, data flit in
function automatic bit read_times(int src, tb_op op, output longint t_flit, output longint t_in);
  bit [7:0] tag;
  bit found;
  found = 0;
  t_flit = 0;
  t_in = 0;
  foreach (link.dir[src].sent_log[k]) begin
    tb_msg m = link.dir[src].sent_log[k].msg;
    if (!m.is_dat && (m.op == L_RS || m.op == L_RU) && m.addr == op.line &&
        link.dir[src].sent_log[k].t >= op.t_accept) begin
      t_flit = link.dir[src].sent_log[k].t;
      tag = m.tag;
      found = 1;
      break;
    end
  end
  if (!found) return 0;
  found = 0;
  foreach (link.dir[1-src].recv_log[k]) begin
    tb_msg m = link.dir[1-src].recv_log[k].msg;
    if (m.is_dat && link.dir[1-src].recv_log[k].data_flit && m.tag == tag &&
        (m.op[2:0] == D_COMPDATA_S || m.op[2:0] == D_COMPDATA_E) &&
        link.dir[1-src].recv_log[k].t > t_flit) begin
      t_in = link.dir[1-src].recv_log[k].t;
      found = 1;
      break;
    end
  end
  return found;
endfunction

task automatic test_latency();
  int worst_req;
  int worst_dat;
  worst_req = 0;
  worst_dat = 0;
  wait_link(300);
  link.dir[0].log_en = 1;
  link.dir[1].log_en = 1;
  for (int n = 0; n < 8; n++) begin
    int s = n % 2;
    tb_op op = new_op((n % 4 < 2) ? OP_RS : OP_RU, home_line(1 - s, 'h400 + tb_line_t'(n)), 0);
    longint t_flit;
    longint t_in;
    sock[s].cores[n/4].queue_op(op);
    wait_idle_bounded(3000, "latency read");
    cycles(50);
    if (!read_times(s, op, t_flit, t_in)) begin
      check(0, $sformatf("latency: link messages of read %0d not found", n));
      continue;
    end
    $display("read %0d from socket %0d: request to flit %0d cycles, data flit to fabric %0d cycles",
             n, s, t_flit - op.t_accept, op.t_data - t_in);
    check(t_flit - op.t_accept <= 8, $sformatf("fabric request to link flit %0d cycles (at most 8)",
                                              t_flit - op.t_accept));
    check(op.t_data - t_in <= 8, $sformatf("link data flit to fabric data %0d cycles (at most 8)",
                                          op.t_data - t_in));
    if (int'(t_flit - op.t_accept) > worst_req) worst_req = int'(t_flit - op.t_accept);
    if (int'(op.t_data - t_in) > worst_dat) worst_dat = int'(op.t_data - t_in);
  end
  $display("latency: worst request to flit %0d cycles, worst data flit to fabric %0d cycles",
           worst_req, worst_dat);
  final_checks();
endtask

task automatic one_read_rt(tb_line_t line, output longint rt);
  tb_op op = new_op(OP_RS, line, 0);
  longint t_flit;
  longint t_in;
  link.dir[0].log_en = 1;
  link.dir[1].log_en = 1;
  sock[0].cores[0].queue_op(op);
  wait_idle_bounded(3000, "calibration read");
  cycles(20);
  rt = 0;
  if (read_times(0, op, t_flit, t_in)) rt = t_in - t_flit;
  else check(0, "throughput: calibration read not seen on the link");
  link.dir[0].log_en = 0;
  link.dir[1].log_en = 0;
  link.dir[0].sent_log.delete();
  link.dir[1].recv_log.delete();
endtask

task automatic test_throughput();
  longint rt0;
  longint rt1;
  int h0;
  int h;
  longint d0;
  longint window;
  real frac;
  real per_hdr;
  real outstanding;
  int hdr0;
  int lines0;
  wait_link(300);
  h0 = 4;
  sock[1].home.lat_bridge = h0;
  sock[1].home.grant_e_pct = 0;
  one_read_rt(home_line(1, 'h10), rt0);
  h = h0 + 100 - int'(rt0);
  if (h < 0) begin
    check(0, $sformatf("throughput: unloaded round trip %0d exceeds 100 with a zero-latency home",
                       rt0 - h0));
    h = 0;
  end
  sock[1].home.lat_bridge = h;
  one_read_rt(home_line(1, 'h11), rt1);
  $display("throughput: far home latency %0d gives a round trip of %0d cycles", h, rt1);
  check(rt1 == 100, $sformatf("round trip %0d cycles (set to 100)", rt1));

  flow_depth = 128;
  flow_next = home_line(1, 'h1000);
  flow_on = 1;
  cycles(1500);
  d0 = sock[0].n_dat_out;
  hdr0 = link.dir[1].n_hdr_with_data;
  lines0 = link.dir[1].n_lines;
  sum_out = 0;
  n_out_samples = 0;
  window = 4000;
  cycles(int'(window));
  frac = real'(sock[0].n_dat_out - d0) / real'(window);
  per_hdr = real'(link.dir[1].n_lines - lines0) /
      real'((link.dir[1].n_hdr_with_data - hdr0) > 0 ? (link.dir[1].n_hdr_with_data - hdr0) : 1);
  outstanding = real'(sum_out) / real'(n_out_samples > 0 ? n_out_samples : 1);
  flow_on = 0;
  $display("throughput: read data on %0.1f%% of %0d cycles, round trip %0d, %0.2f lines per header flit, %0.1f reads outstanding",
           frac * 100.0, window, rt1, per_hdr, outstanding);
  check(frac >= 0.95, $sformatf("read data fraction %0.3f (at least 0.95)", frac));
  wait_idle_bounded(20000, "throughput drain");
  final_checks();
endtask

// error log of one bridge, drained over apb
tb_logrec log_recs[2][$];
int log_lost[2];
bit drain_on;

task automatic drain_log(int s);
  bit [31:0] st;
  bit [31:0] h0;
  bit [31:0] h1;
  bit err;
  int n;
  apb_read(s, 12'h040, st, err);
  n = int'(st[5:0]);
  if (st[31:16] != 0) begin
    log_lost[s] += int'(st[31:16]);
    apb_write(s, 12'h040, 32'h0);
  end
  for (int i = 0; i < n; i++) begin
    tb_logrec r;
    apb_read(s, 12'h044, h0, err);
    if (!h0[31]) begin
      check(0, $sformatf("s%0d error log holds %0d records but the head is not valid", s, n));
      break;
    end
    apb_read(s, 12'h048, h1, err);
    r = new();
    r.s = s;
    r.cause = int'(h0[4:0]);
    r.cls = int'(h0[9:8]);
    r.op = int'(h0[20:16]);
    r.tag = int'(h1[7:0]);
    r.gen = int'(h1[10:8]);
    r.flit = int'(h1[31:16]);
    r.t = cycle;
    log_recs[s].push_back(r);
  end
endtask

task automatic drain_loop(int period);
  while (drain_on) begin
    cycles(period);
    if (!drain_on) break;
    drain_log(0);
    drain_log(1);
  end
endtask

function automatic bit rec_fits(tb_logrec r, tb_fault f, bit want_flit);
  if (f.matched || f.chk_flit != want_flit) return 0;
  if (r.cause != f.cause && r.cause != f.alt_cause) return 0;
  if (f.chk_flit && r.flit != f.flit) return 0;
  return f.t <= r.t;
endfunction

// match every injected fault against the records of its bridge; returns the number matched
function automatic int match_faults(output int injected, input bit print_all);
  int matched = 0;
  int per_kind[NUM_KINDS];
  int per_kind_hit[NUM_KINDS];
  int extra[17];
  tb_fault miss[$];
  int miss_s[$];
  injected = 0;
  for (int k = 0; k < NUM_KINDS; k++) begin
    per_kind[k] = 0;
    per_kind_hit[k] = 0;
  end
  for (int c = 0; c < 17; c++) extra[c] = 0;
  for (int s = 0; s < 2; s++) begin
    tb_fault exp[$] = link.dir[1-s].recs;
    // faults with a known flit first, then the rest
    for (int pass = 1; pass >= 0; pass--) begin
      foreach (log_recs[s][i]) begin
        tb_logrec r = log_recs[s][i];
        if (r.matched) continue;
        foreach (exp[j]) begin
          if (!rec_fits(r, exp[j], 1'(pass))) continue;
          exp[j].matched = 1;
          r.matched = 1;
          if (exp[j].chk_cls) check(r.cls == exp[j].cls, $sformatf("record_class: %s, expected %s", r.str(), exp[j].str()));
          if (exp[j].chk_op) check(r.op == exp[j].op, $sformatf("record_opcode: %s, expected %s", r.str(), exp[j].str()));
          if (exp[j].chk_tag) check(r.tag == exp[j].tag, $sformatf("record_tag: %s, expected %s", r.str(), exp[j].str()));
          if (exp[j].chk_gen) check(r.gen == exp[j].gen, $sformatf("record_generation: %s, expected %s", r.str(), exp[j].str()));
          if (exp[j].cause == C_EXCESS_CREDIT)
            check(r.flit == 0, $sformatf("record_flit: %s, expected %s", r.str(), exp[j].str()));
          if (r.cause != exp[j].cause)
            note($sformatf("accepted alternative cause: %s for %s", r.str(), exp[j].str()));
          break;
        end
      end
    end
    foreach (exp[j]) begin
      injected++;
      per_kind[exp[j].kind]++;
      if (exp[j].matched) begin
        matched++;
        per_kind_hit[exp[j].kind]++;
      end else begin
        miss.push_back(exp[j]);
        miss_s.push_back(s);
      end
    end
    foreach (log_recs[s][i]) if (!log_recs[s][i].matched) begin
      int c = log_recs[s][i].cause;
      if (c >= 0 && c <= 16) extra[c]++;
      if (print_all || (c != C_TIMEOUT && c != C_LATE)) begin
        note($sformatf("record with no injected fault: %s", log_recs[s][i].str()));
        check(0, $sformatf("unexpected_record_c%0d: s%0d logged cause %0d with no injected fault", c, s, c));
      end
    end
  end
  for (int k = 1; k < NUM_KINDS; k++)
    if (per_kind[k] > 0)
      $display("  %-40s injected %4d logged %4d", kind_name(k), per_kind[k], per_kind_hit[k]);
  for (int c = 0; c <= 16; c++)
    if (extra[c] > 0) $display("  records of cause %0d with no injected fault: %0d", c, extra[c]);
  if (miss.size() > 0) begin
    $display("faults not logged with the right cause (%0d):", miss.size());
    foreach (miss[k]) $display("  s%0d %s", miss_s[k], miss[k].str());
  end
  $display("records lost to log overflow: s0 %0d, s1 %0d", log_lost[0], log_lost[1]);
  return matched;
endfunction

task automatic test_faults();
  int n_cycles;
  int injected;
  int matched;
  int timeout;
  if (!$value$plusargs("fault_cycles=%d", n_cycles)) n_cycles = 250000;
  timeout = int'(cfg_timeout[15:0]) * int'(cfg_timeout[23:16]);
  for (int d = 0; d < 2; d++) begin
    link.dir[d].rate_drop = 0;
    link.dir[d].rate_dup = 0;
    link.dir[d].rate_flag = 0;
    link.dir[d].rate_corrupt = 0;
    link.dir[d].check_rc = 1;
    link.dir[d].check_credits = 1;
    link.dir[d].fault_rate = 100;
    link.dir[d].cut_ok = 1;
    for (int k = 1; k < NUM_RANDOM_KINDS; k++) link.dir[d].kind_en[k] = 1;
  end
  max_cycles = longint'(n_cycles) + 100000;
  rf.bound = 2 * timeout + 2000;
  rf.remote_bound = timeout + 64;
  gen_lines = 128;
  // +fault_no_snoops keeps local lines away from the far socket, for a bridge without snoops
  gen_home_snoops = !$test$plusargs("fault_no_snoops");
  wait_link(200);
  drain_on = 1;
  fork
    drain_loop(256);
  join_none
  test_random(20, 20, n_cycles, 50, gen_home_snoops);
  for (int d = 0; d < 2; d++) begin
    link.dir[d].fault_rate = 0;
    link.dir[d].cut_ok = 0;
    link.dir[d].owed.delete();
  end
  cycles(2 * timeout);
  drain_on = 0;
  cycles(300);
  drain_log(0);
  drain_log(1);
  matched = match_faults(injected, 0);
  $display("faults: %0d injected, %0d logged with the right cause (%0.2f%%)", injected, matched,
           injected > 0 ? 100.0 * real'(matched) / real'(injected) : 0.0);
  for (int k = 1; k < NUM_RANDOM_KINDS; k++)
    check(link.dir[0].kind_count[k] + link.dir[1].kind_count[k] > 0,
          $sformatf("fault kind %s was never injected", kind_name(k)));
  check(injected >= 100, $sformatf("only %0d faults injected", injected));
  check(matched * 100 >= injected * 99, $sformatf("%0d of %0d faults logged (at least 99%%)",
                                                  matched, injected));
endtask

// directed case file
task automatic run_case(string path);
  int fd;
  int lineno;
  string ln;
  fd = $fopen(path, "r");
  if (fd == 0) begin
    check(0, $sformatf("unknown test, and no case file %s", path));
    return;
  end
  rf.strict_outcomes = 1;
  if (!$test$plusargs("max_cycles")) max_cycles = 60000;
  wait_link(200);
  lineno = 0;
  while ($fgets(ln, fd) != 0) begin
    string w[6];
    int n;
    int hash;
    lineno++;
    hash = -1;
    for (int i = 0; i < ln.len(); i++) if (ln[i] == "#") begin
      hash = i;
      break;
    end
    if (hash >= 0) ln = ln.substr(0, hash - 1);
    for (int i = 0; i < 6; i++) w[i] = "";
    n = 0;
    for (int i = 0; i < ln.len(); i++) begin
      byte ch = ln[i];
      if (ch == " " || ch == "\t" || ch == "\n" || ch == "\r") begin
        if (w[n] != "" && n < 5) n++;
      end else begin
        w[n] = {w[n], string'(ch)};
      end
    end
    if (w[n] != "") n++;
    if (n == 0) continue;
    case_command(w, n, lineno);
  end
  $fclose(fd);
  wait_idle_bounded(50000, "case end");
  final_checks();
endtask

// snoops of one line from one bridge never overlap: each is answered on the link before the
// next is sent
function automatic void check_snoop_once();
  int n_snoops = 0;
  for (int d = 0; d < 2; d++) begin
    longint t_end[tb_line_t];
    foreach (link.dir[d].sent_log[k]) begin
      tb_msg m = link.dir[d].sent_log[k].msg;
      longint t = link.dir[d].sent_log[k].t;
      longint t_answer = -1;
      if (m.is_dat || (m.op != L_SNPS && m.op != L_SNPU)) continue;
      foreach (link.dir[1-d].sent_log[j]) begin
        tb_msg r = link.dir[1-d].sent_log[j].msg;
        if (link.dir[1-d].sent_log[j].t < t || r.tag != m.tag || r.gen != m.gen) continue;
        if ((!r.is_dat && (r.op == L_SNPRESP_I || r.op == L_SNPRESP_S))
            || (r.is_dat && (r.op[2:0] == D_SNPDATA_I || r.op[2:0] == D_SNPDATA_S))) begin
          t_answer = link.dir[1-d].sent_log[j].t;
          break;
        end
      end
      check(!t_end.exists(m.addr) || (t_end[m.addr] >= 0 && t_end[m.addr] <= t), $sformatf(
            "bridge %0d sent a second snoop of line %0h at cycle %0d before the first was answered",
            d, m.addr, t));
      t_end[m.addr] = t_answer;
      n_snoops++;
    end
  end
  note($sformatf("%0d link snoops checked, one at a time per line", n_snoops));
endfunction

function automatic int class_of(string c);
  case (c)
    "req": return 0;
    "snp": return 1;
    "rsp": return 2;
    "dat": return 3;
    default: return -1;
  endcase
endfunction

function automatic bit [63:0] hexval(string t);
  bit [63:0] v;
  v = 0;
  void'($sscanf(t, "%h", v));
  return v;
endfunction

// fabhold S CH N: bridge S's fabric output CH (req, snp or dat) is held for N cycles, so the
// far side answers late without the link passing one message by another
task automatic fabric_hold(int s, string ch, int n, int lineno);
  case (ch)
    "req": sock[s].hold_req_out = 1;
    "snp": sock[s].hold_snp_out = 1;
    "dat": sock[s].hold_dat_out = 1;
    default: begin
      check(0, $sformatf("case line %0d: unknown fabric output %s", lineno, ch));
      return;
    end
  endcase
  fork
    begin
      cycles(n);
      case (ch)
        "req": sock[s].hold_req_out = 0;
        "snp": sock[s].hold_snp_out = 0;
        default: sock[s].hold_dat_out = 0;
      endcase
    end
  join_none
endtask

task automatic case_command(string w[6], int n, int lineno);
  int s;
  int c;
  s = w[1].atoi();
  c = w[2].atoi();
  case (w[0])
    "wait": cycles(w[1].atoi());
    "idle": wait_idle();
    "req": begin
      tb_op op = new();
      op.line = case_line(hexval(w[4]));
      case (w[3])
        "rs": op.kind = OP_RS;
        "ru": op.kind = OP_RU;
        "wb": op.kind = OP_WB;
        "ev": op.kind = OP_EV;
        default: check(0, $sformatf("case line %0d: unknown op %s", lineno, w[3]));
      endcase
      sock[s].cores[c].queue_op(op);
    end
    "store": sock[s].cores[c].queue_op(new_op(OP_STORE, case_line(hexval(w[3])), hexval(w[4])));
    "flag": link.dir[s].flag_n += w[2].atoi();
    "flagdat": link.dir[s].flag_dat_at = w[2].atoi();
    "drop", "dup", "hold": begin
      int k = class_of(w[2]);
      int cnt = w[3].atoi();
      if (k < 0) check(0, $sformatf("case line %0d: unknown class %s", lineno, w[2]));
      else if (w[0] == "drop") link.dir[s].drop_n[k] += cnt;
      else if (w[0] == "dup") link.dir[s].dup_n[k] += cnt;
      else link.dir[s].hold_until[k] = now + longint'(cnt);
      link.dir[s].check_credits = 0;
    end
    "snpdelay": sock[s].home_snoop_delay = w[2].atoi();
    "fabhold": fabric_hold(s, w[2], w[3].atoi(), lineno);
    "log": begin
      link.dir[0].log_en = 1;
      link.dir[1].log_en = 1;
    end
    "snoop_once": check_snoop_once();
    "linkdown": link.force_down = 1;
    "linkup": begin
      link.force_down = 0;
      enable_link(0);
      enable_link(1);
    end
    "reset": reset_socket(s, 8);
    "expect_err": begin
      tb_line_t line = case_line(hexval(w[3]));
      if (!sock[s].cores[c].last_op.exists(line)) begin
        check(0, $sformatf("case line %0d: expect_err names no operation", lineno));
      end else begin
        tb_op op = sock[s].cores[c].last_op[line];
        op.expect_err = 1;
        if (op.done)
          check(op.outcome == OUT_ERR || op.outcome == OUT_POISON, $sformatf(
                "case line %0d: operation ended with outcome %0d, not an error or poison",
                lineno, op.outcome));
      end
    end
    default: check(0, $sformatf("case line %0d: unknown command %s", lineno, w[0]));
  endcase
endtask

// Every test is called inside a fork of its own, because Verilator inlines module tasks and
// emits each fork branch as a separate C++ function. Called directly, all tests end up in one
// function of about 130,000 lines, which gcc compiles alone for most of the build.
task automatic run_test(string cases_dir);
  case (test_name)
    "codec":
    fork
      test_codec();
    join
    "random":
    fork
      test_random(0, 0, 20000, 10);
    join
    "random_bp":
    fork
      test_random(30, 30, 20000, 10);
    join
    "reset_mid":
    fork
      test_reset_mid();
    join
    "first_cycle":
    fork
      test_first_cycle();
    join
    "latency":
    fork
      test_latency();
    join
    "throughput":
    fork
      test_throughput();
    join
    "faults":
    fork
      test_faults();
    join
    "regs":
    fork
      test_regs();
    join
    "snoop_ack":
    fork
      test_snoop_ack();
    join
    "late_cancel":
    fork
      test_late_cancel();
    join
    "linkdown_busy":
    fork
      test_linkdown_busy();
    join
    "class_floor":
    fork
      test_class_floor();
    join
    "silent_home":
    fork
      test_silent_home();
    join
    "reset_first_access":
    fork
      test_reset_first_access();
    join
    "flit_fields":
    fork
      test_flit_fields();
    join
    "race":
    fork
      test_race(12, 8, 30, 30, 20000);
    join
    "race_heavy":
    fork
      test_race(150, 160, 100, 10, 20000);
    join
    "waiters":
    fork
      test_waiters();
    join
    "race_linkdown":
    fork
      test_race_linkdown(12, 4000);
    join
    "filter_wb_race":
    fork
      test_filter_wb_race();
    join
    "filter_set_full":
    fork
      test_filter_set_full();
    join
    "throughput_filter_full":
    fork
      test_throughput_filter_full();
    join
    "lost_records":
    fork
      test_lost_records(0);
    join
    "lost_records_outbound":
    fork
      test_lost_records(1);
    join
    "lost_count_settled":
    fork
      test_lost_count_settled();
    join
    "linkdown_sweep_poison":
    fork
      test_linkdown_sweep_poison();
    join
    "linkdown_clear_held":
    fork
      test_linkdown_clear_held();
    join
    "linkdown_retry":
    fork
      test_linkdown_retry();
    join
    "snoop_behind_data":
    fork
      test_snoop_behind_data();
    join
    "cancel_starved":
    fork
      test_cancel_starved();
    join
    "cancel_answered":
    fork
      test_cancel_answered();
    join
    default: begin
      bit found;
      run_cover_test(found);
      if (!found) begin
        fork
          run_late_test(found);
        join
      end
      if (!found) begin
        fork
          run_meet_test(found);
        join
      end
      if (!found) begin
        fork
          run_bound_test(found);
        join
      end
      if (!found) begin
        fork
          run_lost_test(found);
        join
      end
      if (!found) begin
        fork
          run_flit_test(found);
        join
      end
      if (!found) begin
        fork
          run_snoop_test(found);
        join
      end
      if (!found) begin
        fork
          run_verify_test(found);
        join
      end
      if (!found) begin
        fork
          run_port_test(found);
        join
      end
      if (!found) begin
        fork
          run_drain_cancel_test(found);
        join
      end
      if (!found) begin
        fork
          run_burst_snoop_test(found);
        join
      end
      if (!found) begin
        fork
          run_v_quiesce_test(found);
        join
      end
      if (!found) begin
        fork
          run_v_cancel_test(found);
        join
      end
      if (!found) begin
        fork
          run_snoop_timer_test(found);
        join
      end
      if (!found) begin
        fork
          run_burst_fault_test(found);
        join
      end
      if (!found) begin
        fork
          run_v_outgen_test(found);
        join
      end
      if (!found) begin
        fork
          run_v_credit_test(found);
        join
      end
      if (!found) begin
        fork
          run_v_realloc_test(found);
        join
      end
      if (!found) begin
        fork
          run_case($sformatf("%s/%s.case", cases_dir, test_name));
        join
      end
    end
  endcase
endtask
