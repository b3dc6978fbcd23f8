// socket 0's reads of far lines in the cut bursts, by line
tb_op cut_ops[tb_line_t];
tb_flit_t cut_data[tb_line_t];
tb_line_t cut_line_of[bit [10:0]];
int cut_n_good;
int cut_n_poison;

// CompData deliveries on socket 0's fabric: unpoisoned lines carry their home's value, and a
// poisoned line has both bits and zero data
task automatic cut_watch_data();
  forever begin
    tb_line_t line;
    @(negedge clk);
    if (!(dat_out_valid[0] && dat_out_ready[0])) continue;
    if (dat_out_opcode[0] != D_COMPDATA_S && dat_out_opcode[0] != D_COMPDATA_E) continue;
    line = '0;
    foreach (cut_ops[l])
      if (cut_ops[l].tag == dat_out_id[0][8:0] && cut_ops[l].c == int'(dat_out_id[0][9]) &&
          !cut_ops[l].done)
        line = l;
    if (!cut_data.exists(line)) continue;
    if (dat_out_poison[0] == 0) begin
      cut_n_good++;
      check(dat_out_data[0] == cut_data[line], $sformatf(
            "two_cuts_wrong_data: line %0h delivered unpoisoned with data that is not its own (word 0 %h)",
            line, dat_out_data[0][63:0]));
    end else begin
      cut_n_poison++;
      check(dat_out_poison[0] == 2'b11 && dat_out_data[0] == '0, $sformatf(
            "two_cuts_poison_form: line %0h delivered with poison %0b and data word 0 %h",
            line, dat_out_poison[0], dat_out_data[0][63:0]));
    end
  end
endtask

// one header flit of compact CompData lines, without a running count
function automatic tb_flit_t cut_header(tb_msg lines[$]);
  tb_msg q[$] = lines;
  tb_hdr h = pack_hdr(q, 7, 8'd0);
  check(q.size() == 0, "two_cuts_pack: more lines than one header flit holds");
  return encode_hdr(h);
endfunction

// Socket 0 reads 26 far lines, and the link holds their CompData until every data flit has
// left socket 1. The link then presents them in three bursts. Burst 1 announces 16 lines and
// loses all but its first two data flits, burst 2 announces 5 and loses all but its first, and
// the header flit of burst 2 cuts burst 1. Burst 2 is cut two cycles later, while 14 lines of
// burst 1 still wait for their poisoned delivery, by the header flit of burst 3 (mode 0), by a
// flagged empty header flit (mode 1), or by a link down (mode 2).
task automatic test_two_cuts();
  int mode = 0;
  tb_msg held[$];
  tb_msg burst[3][$];
  tb_msg none[$];
  tb_link_sock_dir dir;
  longint t0;
  int sizes[3] = '{16, 5, 5};
  int kept[3] = '{2, 1, 5};
  int n_reads = 26;
  void'($value$plusargs("cut_mode=%d", mode));
  wait_link(200);
  dir = link.dir[1];
  dir.hold_until[3] = now + 100000;
  link.dir[0].log_en = 1;
  cut_n_good = 0;
  cut_n_poison = 0;
  fork
    cut_watch_data();
  join_none

  for (int k = 0; k < n_reads; k++) begin
    tb_line_t line = home_line(1, tb_line_t'('h3100 + 3 * k));
    tb_op op = new_op(OP_RS, line, 0);
    sock[0].cores[k % 2].queue_op(op);
    cut_ops[line] = op;
    cut_data[line] = sock[1].home.rd(line);
  end

  // every CompData held at the link, with its data flit
  t0 = cycle;
  while ((dir.hold_q.size() < n_reads || dir.hold_data_wait.size() > 0) && cycle - t0 < 5000)
    @(negedge clk);
  check(dir.hold_q.size() == n_reads && dir.hold_data_wait.size() == 0, $sformatf(
        "two_cuts_held: %0d CompData held at the link with %0d data flits still due, %0d expected",
        dir.hold_q.size(), dir.hold_data_wait.size(), n_reads));
  foreach (link.dir[0].sent_log[k]) begin
    tb_msg m = link.dir[0].sent_log[k].msg;
    if (!m.is_dat && m.op == L_RS) cut_line_of[{m.tag, m.gen}] = m.addr;
  end
  foreach (dir.hold_q[k]) held.push_back(dir.hold_q[k]);
  dir.hold_q.delete();
  dir.hold_data_wait.delete();
  dir.hold_until[3] = 0;
  foreach (held[k]) begin
    int b = (k < sizes[0]) ? 0 : (k < sizes[0] + sizes[1]) ? 1 : 2;
    check(held[k].op[2:0] == D_COMPDATA_S && cut_line_of.exists({held[k].tag, held[k].gen}),
          $sformatf("two_cuts_held_kind: held message %s is not the CompData of a read", held[k].str()));
    burst[b].push_back(held[k]);
  end
  if (n_fail > 0) begin
    final_checks();
    return;
  end

  // the three bursts as the link presents them
  dir.fwd_cnt[T_DAT] += n_reads;
  for (int b = 0; b < 2; b++) begin
    dir.emit(cut_header(burst[b]), 0, burst[b]);
    foreach (burst[b][k]) begin
      tb_msg one[$];
      one.push_back(burst[b][k]);
      dir.emit(burst[b][k].data, 1, one, 0, null, k >= kept[b]);
    end
  end
  if (mode == 1) begin
    tb_hdr empty = new();
    empty.rc_type = 3'd7;
    dir.emit(encode_hdr(empty), 0, none, 1);
  end
  if (mode != 2) begin
    dir.emit(cut_header(burst[2]), 0, burst[2]);
    foreach (burst[2][k]) begin
      tb_msg one[$];
      one.push_back(burst[2][k]);
      dir.emit(burst[2][k].data, 1, one);
    end
  end else begin
    // the link falls five cycles after the last flit, inside the flush of burst 1
    while (dir.out_flit.size() > 0) @(negedge clk);
    cycles(5);
    note("link forced down inside the flush of the first cut burst");
    link.force_down = 1;
    cycles(400);
    link.force_down = 0;
    enable_link(0);
    enable_link(1);
  end

  wait_idle_bounded(3 * timeout_cycles(), "two_cuts");
  foreach (cut_ops[line])
    check(cut_ops[line].done, $sformatf("two_cuts_incomplete: read of line %0h never completed",
                                        line));

  // what each requester receives, from the flits its line took
  foreach (held[k]) begin
    int b = (k < sizes[0]) ? 0 : (k < sizes[0] + sizes[1]) ? 1 : 2;
    int j = (b == 0) ? k : (b == 1) ? k - sizes[0] : k - sizes[0] - sizes[1];
    tb_line_t line = cut_line_of[{held[k].tag, held[k].gen}];
    tb_op op = cut_ops[line];
    bit intact = j < kept[b] && !(mode == 2 && b == 2);
    if (!op.done) continue;
    if (intact)
      check(op.outcome == OUT_OK, $sformatf(
            "two_cuts_intact: line %0h of burst %0d, whose data flit arrived, ended with outcome %0d, not data",
            line, b + 1, op.outcome));
    else if (mode == 2)
      check(op.outcome == OUT_POISON || op.outcome == OUT_ERR, $sformatf(
            "two_cuts_lost: line %0h of burst %0d, lost at the link down, ended with outcome %0d, not poison or an error",
            line, b + 1, op.outcome));
    else
      check(op.outcome == OUT_POISON, $sformatf(
            "two_cuts_not_poisoned: line %0h of cut burst %0d ended with outcome %0d, not poisoned data",
            line, b + 1, op.outcome));
  end

  // one wrong beat count per cut burst, and the flagged flit
  cycles(100);
  drain_log(0);
  if (mode != 2) begin
    check(count_recs(0, C_BEAT_COUNT) == 2, $sformatf(
          "two_cuts_records: bridge 0 logged %0d wrong beat counts, 2 expected",
          count_recs(0, C_BEAT_COUNT)));
    check(count_recs(0, C_FLAGGED) == (mode == 1 ? 1 : 0), $sformatf(
          "two_cuts_records: bridge 0 logged %0d flagged flits", count_recs(0, C_FLAGGED)));
  end
  note($sformatf("two_cuts mode %0d: %0d lines delivered good, %0d poisoned, %0d error responses",
                 mode, cut_n_good, cut_n_poison, rf.n_err));
  final_checks();
endtask

// Socket 0 reads line A unique and line B shared, and socket 1's home answers the bridge only
// after socket 0 has timed both out, so each Cancel reaches socket 1 before the read's CompData
// could leave. The Cancel leaves the filter as it is (A in E, B in S). Then, in mode 0, the
// link goes down and the drain's sweep writes every line held E poisoned, so A is poisoned at
// its home and B keeps its value. In mode 1 socket 1's cores take both lines, the far socket
// answers the snoops SnpResp_I, and both keep their values. In mode 2 socket 0's answers are
// held past two snoop expiries, so the snoop tracker answers A with poison and B with
// SnpResp_I and takes the link down.
task automatic test_cancelled_read();
  int mode = 0;
  tb_line_t line_a = home_line(1, 'h4100);
  tb_line_t line_b = home_line(1, 'h4200);
  tb_flit_t value_a;
  tb_flit_t value_b;
  tb_op far_a;
  tb_op far_b;
  tb_op local_a;
  tb_op local_b;
  int reqs0;
  bit ok;
  bit [7:0] tag_a;
  bit [7:0] tag_b;
  int n_cancel;
  int n_ack;
  int n_data;
  longint t0;
  void'($value$plusargs("cancel_mode=%d", mode));
  wait_link(200);
  link.dir[0].log_en = 1;
  link.dir[1].log_en = 1;
  value_a = sock[1].home.rd(line_a);
  value_b = sock[1].home.rd(line_b);

  // both reads wait at the home past socket 0's timeout
  reqs0 = sock[1].home.n_bridge_reqs;
  sock[1].home.lat_bridge = timeout_cycles() + 300;
  sock[1].home.grant_e_pct = 0;
  far_a = new_op(OP_RU, line_a, 0);
  far_b = new_op(OP_RS, line_b, 0);
  far_a.expect_err = 1;
  far_b.expect_err = 1;
  sock[0].cores[0].queue_op(far_a);
  sock[0].cores[1].queue_op(far_b);
  t0 = cycle;
  while (sock[1].home.n_bridge_reqs < reqs0 + 2 && cycle - t0 < 2000) @(negedge clk);
  sock[1].home.lat_bridge = 4;
  wait_done(far_a, 2 * timeout_cycles(), "cancelled_read_answer: far ReadUnique of line A");
  wait_done(far_b, 2 * timeout_cycles(), "cancelled_read_answer: far ReadShared of line B");
  t0 = cycle;
  while (!sock[1].home.idle() && cycle - t0 < 6 * timeout_cycles()) @(negedge clk);
  cycles(300);

  // the far reads were cancelled and answered CancelAck, and no CompData of them left
  tag_a = 0;
  tag_b = 0;
  foreach (link.dir[0].sent_log[k]) begin
    tb_msg m = link.dir[0].sent_log[k].msg;
    if (!m.is_dat && m.op == L_RU && m.addr == line_a) tag_a = m.tag;
    if (!m.is_dat && m.op == L_RS && m.addr == line_b) tag_b = m.tag;
  end
  n_cancel = 0;
  foreach (link.dir[0].sent_log[k]) begin
    tb_msg m = link.dir[0].sent_log[k].msg;
    if (!m.is_dat && m.op == L_CANCEL && (m.tag == tag_a || m.tag == tag_b)) n_cancel++;
  end
  n_ack = 0;
  n_data = 0;
  foreach (link.dir[1].sent_log[k]) begin
    tb_msg m = link.dir[1].sent_log[k].msg;
    if (m.tag != tag_a && m.tag != tag_b) continue;
    if (!m.is_dat && m.op == L_CANCELACK) n_ack++;
    if (m.is_dat && (m.op[2:0] == D_COMPDATA_S || m.op[2:0] == D_COMPDATA_E)) n_data++;
  end
  check(far_a.outcome == OUT_ERR && far_b.outcome == OUT_ERR && n_cancel >= 2 && n_ack >= 2 &&
        n_data == 0, $sformatf(
        "cancelled_read_setup: outcomes %0d and %0d, %0d Cancels, %0d CancelAcks, %0d CompData on the link",
        far_a.outcome, far_b.outcome, n_cancel, n_ack, n_data));
  check(!sock[1].home.mem_poison.exists(line_a) && !sock[1].home.mem_poison.exists(line_b),
        "cancelled_read_home: a cancelled far read wrote its line at the home");

  if (mode == 0) begin
    note("link forced down after the cancelled reads");
    link.force_down = 1;
    cycles(50);
    for (int s = 0; s < 2; s++)
      poll_reg(s, 12'h020, 32'h6, 32'h4, 20000, "cancelled_read_drain: drain ends quiesced", ok);
    check(sock[1].home.mem_poison.exists(line_a) && sock[1].home.mem_poison[line_a] == 2'b11,
          "cancelled_read_sweep: the drain did not write line A, held E in the filter, poisoned at its home");
    check(!sock[1].home.mem_poison.exists(line_b) || sock[1].home.mem_poison[line_b] == 2'b00,
          "cancelled_read_sweep_shared: the drain wrote line B, held S in the filter, poisoned");
    link.force_down = 0;
    enable_link(0);
    enable_link(1);
    wait_link(100);
  end else if (mode == 2) begin
    link.dir[0].hold_until[2] = now + longint'(4 * timeout_cycles());
    link.dir[0].hold_until[3] = now + longint'(4 * timeout_cycles());
  end

  // socket 1's own cores take both lines
  local_a = new_op(OP_RU, line_a, 0);
  local_b = new_op(OP_RU, line_b, 0);
  sock[1].cores[0].queue_op(local_a);
  sock[1].cores[1].queue_op(local_b);
  wait_done(local_a, 8 * timeout_cycles(), "cancelled_read_local: ReadUnique of line A at its home");
  wait_done(local_b, 8 * timeout_cycles(), "cancelled_read_local: ReadUnique of line B at its home");
  if (mode == 1) begin
    check(local_a.outcome == OUT_OK && sock[1].cores[0].data[line_a] == value_a, $sformatf(
          "cancelled_read_snoop: line A, answered SnpResp_I by the far socket, read with outcome %0d",
          local_a.outcome));
  end else begin
    check(local_a.outcome == OUT_POISON, $sformatf(
          "cancelled_read_poison: line A, held E in the filter, read with outcome %0d, not poisoned",
          local_a.outcome));
  end
  check(local_b.outcome == OUT_OK && sock[1].cores[1].data[line_b] == value_b, $sformatf(
        "cancelled_read_shared: line B, held S in the filter, read with outcome %0d",
        local_b.outcome));
  if (mode == 2) begin
    for (int s = 0; s < 2; s++) link.dir[s].hold_until = '{0, 0, 0, 0};
    enable_link(0);
    enable_link(1);
  end
  wait_idle_bounded(4 * timeout_cycles(), "cancelled_read");
  final_checks();
endtask

task automatic run_verify_test(output bit found);
  found = 1;
  case (test_name)
    "two_cuts":
    fork
      test_two_cuts();
    join
    "cancelled_read":
    fork
      test_cancelled_read();
    join
    default: found = 0;
  endcase
endtask
