// faults placed inside a burst, one per phase
localparam int BURST_FLAGGED_DATA = 0;
localparam int BURST_FLAGGED_HEADER = 1;
localparam int BURST_DAMAGED_CONTROL = 2;
localparam int BURST_DAMAGED_SLOT = 3;
localparam int BURST_COUNT_MISMATCH = 4;
localparam int BURST_LOST_THEN_FLAGGED = 5;
localparam int BURST_INSIDE_KINDS = 6;

// faults of the header flit that announces the burst
localparam int BURST_COUNT_ABOVE = 6;
localparam int BURST_COUNT_BELOW = 7;
localparam int BURST_LOST_HEADER = 8;

localparam int BURST_LINES = 5;
localparam bit [7:0] BURST_ORPHAN_TAG = 8'd250;

function automatic string burst_kind_name(int kind);
  case (kind)
    BURST_FLAGGED_DATA: return "flagged_data";
    BURST_FLAGGED_HEADER: return "flagged_header";
    BURST_DAMAGED_CONTROL: return "damaged_control";
    BURST_DAMAGED_SLOT: return "damaged_slot";
    BURST_COUNT_MISMATCH: return "count_mismatch";
    BURST_LOST_THEN_FLAGGED: return "lost_then_flagged";
    BURST_COUNT_ABOVE: return "count_above";
    BURST_COUNT_BELOW: return "count_below";
    BURST_LOST_HEADER: return "lost_header";
    default: return "none";
  endcase
endfunction

function automatic tb_fault burst_record(int cause, int flit, int cls = 0, int op = 0, int tag = 0,
                                         int gen = 0);
  tb_fault f = new(0, cause);
  f.flit = flit % 65536;
  f.cls = cls;
  f.op = op;
  f.tag = tag;
  f.gen = gen;
  return f;
endfunction

// A header flit with data count count and one full slot holding a Comp of a tag that no
// outbound entry has. It passes the strict test when count is 0.
function automatic tb_flit_t burst_slot_header(bit [2:0] gen, bit [4:0] count);
  tb_hdr h = new();
  h.fmt[0] = 2'd1;
  h.full[0] = new_full(L_COMP, BURST_ORPHAN_TAG, gen, '0, 0);
  h.dcount = count;
  h.rc_type = 3'd7;
  return encode_hdr(h);
endfunction

function automatic tb_flit_t burst_empty_header();
  tb_hdr h = new();
  h.rc_type = 3'd7;
  return encode_hdr(h);
endfunction

// every record of bridge s read since the phase began is one of want, and every one of want is
// there
function automatic void burst_match(int s, tb_fault want[$], string what);
  int fails = n_fail;
  foreach (log_recs[s][i]) log_recs[s][i].matched = 0;
  foreach (want[j]) begin
    bit found;
    found = 0;
    foreach (log_recs[s][i]) begin
      tb_logrec r = log_recs[s][i];
      if (r.matched || r.cause != want[j].cause || r.flit != want[j].flit) continue;
      if (r.cls != want[j].cls || r.op != want[j].op || r.tag != want[j].tag ||
          r.gen != want[j].gen)
        continue;
      r.matched = 1;
      found = 1;
      break;
    end
    check(found, $sformatf("burst_records: %s: bridge %0d did not log cause %0d class %0d opcode %0h tag %0d gen %0d flit %0d",
                           what, s, want[j].cause, want[j].cls, want[j].op, want[j].tag,
                           want[j].gen, want[j].flit));
  end
  foreach (log_recs[s][i])
    check(log_recs[s][i].matched, $sformatf("burst_records: %s: unexpected record %s", what,
                                            log_recs[s][i].str()));
  if (n_fail != fails)
    foreach (log_recs[s][i]) note($sformatf("%s: %s", what, log_recs[s][i].str()));
endfunction

task automatic burst_clear_logs();
  drain_log(0);
  drain_log(1);
  log_recs[0].delete();
  log_recs[1].delete();
  for (int d = 0; d < 2; d++) begin
    link.dir[d].sent_log.delete();
    link.dir[d].recv_log.delete();
  end
endtask

// link tag and generation of each request of the phase, to its line
function automatic tb_line_t burst_line_of(int d, bit [4:0] op, bit [7:0] tag, bit [2:0] gen);
  tb_line_t line = '1;
  foreach (link.dir[d].sent_log[k]) begin
    tb_msg m = link.dir[d].sent_log[k].msg;
    if (!m.is_dat && m.op == op && m.tag == tag && m.gen == gen) line = m.addr;
  end
  return line;
endfunction

// The bridge of socket src sends a burst of BURST_LINES lines to the other bridge: CompData of
// reads by the other socket, or WriteData of WriteBacks by socket src. The link holds the
// lines, presents them again under one header flit with the fault of kind placed before data
// flit position, and ends with an empty header flit.
task automatic burst_phase(int src, bit writes, int kind, int position, tb_line_t base);
  int dst = 1 - src;
  int req_socket = writes ? src : dst;
  int home_socket = writes ? dst : src;
  tb_link_sock_dir dir = link.dir[src];
  string what;
  tb_op ops[tb_line_t];
  tb_msg held[$];
  tb_msg q[$];
  tb_msg none[$];
  tb_hdr h;
  tb_line_t lines[$];
  tb_fault want[$];
  longint t0;
  int num_header;
  int num_fault;
  int num_data[BURST_LINES];
  int num_tail;
  int first_bad;
  bit flag_next;
  bit header_lost;
  bit [2:0] orphan_gen;
  int fails = n_fail;
  what = $sformatf("%s %s at %0d", writes ? "write" : "read", burst_kind_name(kind), position);

  // writer takes each line unique and stores to it
  for (int k = 0; k < BURST_LINES; k++)
    lines.push_back(home_line(home_socket, base + tb_line_t'(k)));
  if (writes) begin
    tb_op takes[$];
    foreach (lines[k]) begin
      tb_op take = new_op(OP_RU, lines[k], 0);
      sock[src].cores[k % 2].queue_op(take);
      sock[src].cores[k % 2].queue_op(new_op(OP_STORE, lines[k], {32'(base), 32'(k + 1)}));
      takes.push_back(take);
    end
    foreach (takes[k]) begin
      wait_done(takes[k], 4000, $sformatf("burst_setup: %s: ReadUnique of line %0h", what,
                                          lines[k]));
      check(takes[k].outcome == OUT_OK, $sformatf(
            "burst_setup: %s: ReadUnique of line %0h ended with outcome %0d", what, lines[k],
            takes[k].outcome));
    end
    wait_idle_bounded(2000, $sformatf("burst_setup: %s", what));
  end
  burst_clear_logs();

  // every line held at the link with its data flit
  dir.hold_until[3] = now + 100000;
  foreach (lines[k]) begin
    tb_op op = new_op(writes ? OP_WB : OP_RS, lines[k], 0);
    sock[req_socket].cores[k % 2].queue_op(op);
    ops[lines[k]] = op;
  end
  t0 = cycle;
  while ((dir.hold_q.size() < BURST_LINES || dir.hold_data_wait.size() > 0) && cycle - t0 < 5000)
    @(negedge clk);
  foreach (dir.hold_q[k]) held.push_back(dir.hold_q[k]);
  dir.hold_q.delete();
  dir.hold_data_wait.delete();
  dir.hold_until[3] = 0;
  check(held.size() == BURST_LINES, $sformatf(
        "burst_setup: %s: %0d messages held at the link, %0d lines expected", what, held.size(),
        BURST_LINES));
  foreach (held[k])
    check(held[k].is_dat && held[k].op[2:0] == (writes ? D_WRITEDATA : D_COMPDATA_S), $sformatf(
          "burst_setup: %s: held message %s is not a line of the burst", what, held[k].str()));
  if (n_fail != fails) return;
  dir.fwd_cnt[T_DAT] += BURST_LINES;

  // the burst as the link presents it
  q = held;
  h = pack_hdr(q, 7, 8'd0);
  if (kind == BURST_COUNT_ABOVE) h.dcount = 5'(BURST_LINES + 1);
  if (kind == BURST_COUNT_BELOW) h.dcount = 5'(BURST_LINES - 1);
  header_lost = (kind == BURST_LOST_HEADER);
  num_header = dir.emit_cnt;
  dir.emit(encode_hdr(h), 0, h.lines, 0, null, header_lost);
  flag_next = header_lost;
  orphan_gen = 3'(position);
  num_fault = -1;
  for (int j = 0; j < BURST_LINES; j++) begin
    tb_msg one[$];
    one.delete();
    one.push_back(h.lines[j]);
    if (j == position && kind < BURST_INSIDE_KINDS) begin
      num_fault = dir.emit_cnt;
      case (kind)
        BURST_FLAGGED_DATA: begin
          num_data[j] = dir.emit_cnt;
          dir.emit(h.lines[j].data, 1, one, 1);
          continue;
        end
        BURST_FLAGGED_HEADER: dir.emit(burst_slot_header(orphan_gen, 5'd0), 0, none, 1);
        BURST_DAMAGED_CONTROL: begin
          tb_flit_t damage = '0;
          tb_flit_t bad;
          tb_hdr bh;
          damage[87:64] = 24'h000a05;
          bad = damaged_control_hdr(h.lines[j].check, dir.data_mask_next(), damage);
          bh = decode_hdr(bad ^ damage);
          check(hdr_flit(bad) && !hdr_flit(bad ^ damage) && bh.sync_ok && bh.slot_ok[0],
                $sformatf("burst_setup: %s: no damaged header flit passes the line check", what));
          dir.emit(bad, 0, none, 0, null, 0, damage);
        end
        BURST_DAMAGED_SLOT: begin
          tb_flit_t bad = dir.burst_bad_hdr(h.lines[j].check, 0);
          tb_hdr bh = decode_hdr(bad);
          check(hdr_flit(bad) && !bh.slot_ok[0], $sformatf(
                "burst_setup: %s: the damaged slot passes its CRC", what));
          want.push_back(burst_record(C_BAD_HEADER, num_fault, int'(bh.full[0].op[4:3]),
                                      int'(bh.full[0].op), int'(bh.full[0].tag),
                                      int'(bh.full[0].gen)));
          dir.emit(bad, 0, none);
        end
        BURST_COUNT_MISMATCH: begin
          tb_msg orphan[$];
          orphan.push_back(new_full(L_COMP, BURST_ORPHAN_TAG, orphan_gen, '0, 0));
          dir.emit(burst_slot_header(orphan_gen, 5'd1), 0, orphan);
          dir.fwd_cnt[T_RSP]++;
          dir.steal[T_RSP]++;
        end
        default: begin
          dir.emit(h.lines[j].data, 1, one, 0, null, 1);
          num_data[j] = -1;
          flag_next = 1;
          continue;
        end
      endcase
    end
    num_data[j] = dir.emit_cnt;
    if (flag_next && num_fault < 0) num_fault = dir.emit_cnt;
    dir.emit(h.lines[j].data, 1, one, flag_next);
    flag_next = 0;
  end
  num_tail = dir.emit_cnt;
  if (flag_next && num_fault < 0) num_fault = dir.emit_cnt;
  dir.emit(burst_empty_header(), 0, none, flag_next);

  // records the specification gives for the fault
  case (kind)
    BURST_FLAGGED_DATA: want.push_back(burst_record(C_FLAGGED, num_fault));
    BURST_FLAGGED_HEADER, BURST_DAMAGED_CONTROL, BURST_DAMAGED_SLOT: begin
      want.push_back(burst_record(C_BEAT_COUNT, num_fault, 3));
      if (kind == BURST_FLAGGED_HEADER) want.push_back(burst_record(C_FLAGGED, num_fault));
      if (kind == BURST_DAMAGED_CONTROL) want.push_back(burst_record(C_BAD_CONTROL, num_fault));
      want.push_back(burst_record(C_BEAT_COUNT, num_data[position], 3));
    end
    BURST_COUNT_MISMATCH: begin
      want.push_back(burst_record(C_BEAT_COUNT, num_fault, 3));
      want.push_back(burst_record(C_ORPHAN, num_fault, 2, int'(L_COMP), int'(BURST_ORPHAN_TAG),
                                  int'(orphan_gen)));
      if (position < BURST_LINES - 1)
        want.push_back(burst_record(C_BEAT_COUNT, num_data[position+1], 3));
    end
    BURST_LOST_THEN_FLAGGED: begin
      want.push_back(burst_record(C_FLAGGED, num_fault));
      want.push_back(burst_record(C_BEAT_COUNT, num_tail, 3));
    end
    BURST_COUNT_ABOVE: begin
      want.push_back(burst_record(C_BEAT_COUNT, num_header, 3));
      want.push_back(burst_record(C_BEAT_COUNT, num_tail, 3));
    end
    BURST_COUNT_BELOW: begin
      want.push_back(burst_record(C_BEAT_COUNT, num_header, 3));
      want.push_back(burst_record(C_BEAT_COUNT, num_data[BURST_LINES-1], 3));
    end
    default: begin
      want.push_back(burst_record(C_FLAGGED, num_fault));
      want.push_back(burst_record(C_BEAT_COUNT, num_data[1], 3));
    end
  endcase
  first_bad = (kind < BURST_INSIDE_KINDS) ? position : 0;

  // dropped lines end by timeout
  if (kind >= BURST_INSIDE_KINDS)
    foreach (h.lines[j]) begin
      if (writes)
        want.push_back(burst_record(C_TIMEOUT, 0, 2, int'(L_COMPDBID), int'(h.lines[j].tag),
                                    int'(h.lines[j].gen)));
      else
        want.push_back(burst_record(C_TIMEOUT, 0, 0, int'(L_RS), int'(h.lines[j].tag),
                                    int'(h.lines[j].gen)));
    end

  // every requester answered, and every home write done
  foreach (ops[line])
    wait_done(ops[line], timeout_cycles() + TRACKER_DEPTH + 17, $sformatf(
              "burst_answer: %s: %s of line %0h", what, writes ? "WriteBack" : "ReadShared",
              line));
  t0 = cycle;
  while (cycle - t0 < 2 * timeout_cycles()) begin
    bit busy = 0;
    foreach (lines[k]) if (sock[home_socket].home.busy.exists(lines[k])) busy = 1;
    if (!busy) break;
    @(negedge clk);
  end
  cycles(100);
  drain_log(0);
  drain_log(1);

  // lines ahead of the fault good, the rest poisoned with zero data
  foreach (h.lines[j]) begin
    tb_line_t line = burst_line_of(writes ? src : dst, writes ? L_WB : L_RS, h.lines[j].tag,
                                   h.lines[j].gen);
    tb_op op;
    if (!ops.exists(line)) begin
      check(0, $sformatf("burst_setup: %s: line %0d of the burst (tag %0d gen %0d) names no request",
                         what, j, h.lines[j].tag, h.lines[j].gen));
      continue;
    end
    op = ops[line];
    if (!op.done) continue;
    if (writes) begin
      tb_home hm = sock[home_socket].home;
      bit [1:0] p = hm.mem_poison.exists(line) ? hm.mem_poison[line] : 2'b00;
      check(op.outcome == OUT_OK, $sformatf(
            "burst_answer: %s: WriteBack of line %0h ended with outcome %0d", what, line,
            op.outcome));
      if (j < first_bad)
        check(p == 2'b00 && hm.rd(line) == rf.cur_data(line), $sformatf(
              "burst_lines: %s: line %0d (%0h) written at its home with poison %0b and %s data",
              what, j, line, p, hm.rd(line) == rf.cur_data(line) ? "its own" : "wrong"));
      else
        check(p == 2'b11 && hm.rd(line) == '0, $sformatf(
              "burst_lines: %s: line %0d (%0h) written at its home with poison %0b and word 0 %h, not poisoned zero data",
              what, j, line, p, hm.rd(line)[63:0]));
    end else if (kind >= BURST_INSIDE_KINDS) begin
      check(op.outcome == OUT_ERR, $sformatf(
            "burst_lines: %s: read of line %0d (%0h), whose line was dropped, ended with outcome %0d, not ErrResp",
            what, j, line, op.outcome));
    end else begin
      tb_core core = sock[req_socket].cores[op.c];
      if (j < first_bad)
        check(op.outcome == OUT_OK, $sformatf(
              "burst_lines: %s: read of line %0d (%0h) ahead of the fault ended with outcome %0d, not good data",
              what, j, line, op.outcome));
      else
        check(op.outcome == OUT_POISON && core.poison[line] == 2'b11 && core.data[line] == '0,
              $sformatf("burst_lines: %s: read of line %0d (%0h) ended with outcome %0d, poison %0b, word 0 %h, not poisoned zero data",
                        what, j, line, op.outcome, core.poison[line], core.data[line][63:0]));
    end
  end

  burst_match(dst, want, what);
  begin
    tb_fault no_records[$];
    burst_match(src, no_records, $sformatf("%s, sending bridge", what));
  end
  check(log_lost[0] == 0 && log_lost[1] == 0, $sformatf(
        "burst_records: %s: records lost at the log (s0 %0d, s1 %0d)", what, log_lost[0],
        log_lost[1]));
endtask

// clean reads both ways afterwards, then every credit back at its sender
task automatic burst_after(tb_line_t base);
  tb_op ops[$];
  bit full;
  longint t0;
  burst_clear_logs();
  for (int k = 0; k < 8; k++)
    for (int s = 0; s < 2; s++) begin
      tb_op op = new_op(OP_RS, home_line(1 - s, base + tb_line_t'(k)), 0);
      sock[s].cores[k % 2].queue_op(op);
      ops.push_back(op);
    end
  wait_idle_bounded(5000, "burst_after");
  foreach (ops[k])
    check(ops[k].done && ops[k].outcome == OUT_OK, $sformatf(
          "burst_after: clean read of line %0h by socket %0d ended with outcome %0d", ops[k].line,
          ops[k].s, ops[k].outcome));

  t0 = cycle;
  do begin
    @(negedge clk);
    full = 1;
    for (int d = 0; d < 2; d++)
      for (int t = 0; t < TB_NUM_TYPES; t++)
        if (link.dir[d].credit_room(t) != link.dir[d].pool_size[t]) full = 0;
  end while (!full && cycle - t0 < 3000);
  for (int d = 0; d < 2; d++)
    for (int t = 0; t < TB_NUM_TYPES; t++)
      check(link.dir[d].credit_room(t) == link.dir[d].pool_size[t], $sformatf(
            "burst_credits: bridge %0d holds %0d %s credits after the bursts, %0d expected", d,
            link.dir[d].credit_room(t), type_name(t), link.dir[d].pool_size[t]));
  cycles(50);
  drain_log(0);
  drain_log(1);
  for (int s = 0; s < 2; s++) begin
    tb_fault no_records[$];
    burst_match(s, no_records, "clean reads after the bursts");
  end
endtask

task automatic test_burst_faults(int mode);
  int phase = 0;
  wait_link(200);
  link.dir[0].log_en = 1;
  link.dir[1].log_en = 1;
  rf.answer_bound = timeout_cycles() + TRACKER_DEPTH + 17;
  burst_clear_logs();
  log_lost[0] = 0;
  log_lost[1] = 0;
  if (mode < 2) begin
    for (int kind = 0; kind < BURST_INSIDE_KINDS; kind++)
      for (int p = 0; p < BURST_LINES; p++) begin
        burst_phase(mode == 0 ? 1 : 0, mode == 1, kind, p, tb_line_t'('h60000 + 16 * phase));
        phase++;
      end
  end else begin
    for (int kind = BURST_COUNT_ABOVE; kind <= BURST_LOST_HEADER; kind++)
      for (int writes = 0; writes < 2; writes++) begin
        burst_phase(writes ? 0 : 1, 1'(writes), kind, 0, tb_line_t'('h68000 + 16 * phase));
        phase++;
      end
  end
  note($sformatf("burst faults: %0d phases", phase));
  burst_after(tb_line_t'('h6f000));
  final_checks();
endtask

task automatic run_burst_fault_test(output bit found);
  found = 1;
  case (test_name)
    "burst_faults_read":
    fork
      test_burst_faults(0);
    join
    "burst_faults_write":
    fork
      test_burst_faults(1);
    join
    "burst_faults_header":
    fork
      test_burst_faults(2);
    join
    default: found = 0;
  endcase
endtask
