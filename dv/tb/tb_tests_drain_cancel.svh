// requests bridge 0 gives its local home, sampled on the falling edge before the home takes them
bit home_req_watch;
longint home_req_t[$];
bit [FAB_REQ_OP_W-1:0] home_req_op[$];
bit [FAB_ID_W-1:0] home_req_id[$];
tb_line_t home_req_line[$];

always @(negedge clk) begin
  if (started && home_req_watch && rst_n[0] && req_out_valid[0] && req_out_ready[0]) begin
    home_req_t.push_back(cycle);
    home_req_op.push_back(req_out_opcode[0]);
    home_req_id.push_back(req_out_id[0]);
    home_req_line.push_back(tb_line_t'(req_out_addr[0]));
  end
end

function automatic longint arrived_at(int d, bit [4:0] op, tb_line_t line, output bit [7:0] tag,
                                      output bit [2:0] gen);
  tag = 0;
  gen = 0;
  foreach (link.dir[d].recv_log[k]) begin
    tb_msg m = link.dir[d].recv_log[k].msg;
    if (!m.is_dat && m.op == op && m.addr == line) begin
      tag = m.tag;
      gen = m.gen;
      return link.dir[d].recv_log[k].t;
    end
  end
  return -1;
endfunction

// Far reads reach bridge 0 while software has it quiesced, and software then clears link
// enable with QUIESCE still set. The far bridge's own drain ends the reads, so bridge 0 must
// never serve them after its drain, and with QUIESCE kept at the relink its pools are empty
// and the initial credit grant must come.
task automatic test_drain_held_far_requests(bit relink_quiesced);
  int kinds[3] = '{OP_RU, OP_RS, OP_RU};
  bit [4:0] link_ops[3] = '{L_RU, L_RS, L_RU};
  int capacity[TB_NUM_TYPES] = '{8, 8, 8, 104, 128};
  tb_line_t lines[$];
  tb_op ops[$];
  bit [7:0] tags[$];
  bit [2:0] gens[$];
  longint t_drain;
  longint t_drained;
  longint t_up;
  longint t_grant;
  longint t0;
  bit ok;
  string name = relink_quiesced ? "drain_held_relink_quiesced" : "drain_held";

  wait_link(200);
  link.dir[0].log_en = 1;
  link.dir[1].log_en = 1;
  home_req_watch = 1;

  // software owns bridge 0's link enable from here
  sw_link_want[0] = 0;
  wr(0, 12'h000, 32'h3);
  poll_reg(0, 12'h020, 32'h4, 32'h4, 2000, $sformatf("%s: quiesced before the far reads", name),
           ok);

  // three far reads of local lines
  for (int k = 0; k < 3; k++) begin
    tb_op op = new_op(kinds[k], home_line(0, tb_line_t'('h2828 + k)), 0);
    lines.push_back(op.line);
    sock[1].cores[k % 2].queue_op(op);
    ops.push_back(op);
  end
  t0 = cycle;
  ok = 0;
  while (!ok && cycle - t0 < 2000) begin
    @(negedge clk);
    ok = 1;
    foreach (lines[k]) begin
      bit [7:0] tag;
      bit [2:0] gen;
      if (arrived_at(1, link_ops[k], lines[k], tag, gen) < 0) ok = 0;
    end
  end
  check(ok, $sformatf("%s_setup: the three far reads did not reach bridge 0 within 2000 cycles",
                      name));
  foreach (lines[k]) begin
    bit [7:0] tag;
    bit [2:0] gen;
    void'(arrived_at(1, link_ops[k], lines[k], tag, gen));
    tags.push_back(tag);
    gens.push_back(gen);
  end
  cycles(60);
  foreach (home_req_t[i])
    foreach (lines[k])
      if (home_req_line[i] == lines[k])
        check(0, $sformatf(
              "%s_quiesce_served: bridge 0 gave its home opcode %0d id %03h for line %0h at %0d while CTRL.QUIESCE was set",
              name, home_req_op[i], home_req_id[i], lines[k], home_req_t[i]));

  // drain with QUIESCE still set
  t_drain = cycle;
  wr(0, 12'h000, 32'h2);
  foreach (ops[k]) begin
    wait_done(ops[k], 20000, $sformatf("%s: far read of line %0h", name, lines[k]));
    ops[k].expect_err = 1;
    check(ops[k].outcome == OUT_ERR, $sformatf(
          "%s_far_answer: far read of line %0h ended with outcome %0d, not the ErrResp of its own bridge's drain",
          name, lines[k], ops[k].outcome));
  end
  poll_reg(0, 12'h020, 32'h6, 32'h4, 20000, $sformatf("%s: drain ends quiesced", name), ok);
  t_drained = cycle;

  // relink
  wr(0, 12'h000, relink_quiesced ? 32'h3 : 32'h1);
  t0 = cycle;
  while (!link.up && cycle - t0 < 5000) @(negedge clk);
  check(link.up, $sformatf("%s_relink: link not up %0d cycles after link enable was set", name,
                           cycle - t0));
  t_up = cycle;

  // whole capacity of bridge 0's pools granted to the far transmitter
  t_grant = -1;
  while (link.up && cycle - t_up < 400) begin
    bit all = 1;
    for (int t = 0; t < TB_NUM_TYPES; t++) if (link.dir[1].granted[t] < capacity[t]) all = 0;
    if (all) begin
      t_grant = cycle;
      break;
    end
    @(negedge clk);
  end
  check(t_grant >= 0, $sformatf(
        "%s_initial_grant: %0d cycles after link up with CTRL.QUIESCE %0d, bridge 0 has granted REQ %0d, SNP %0d, RSP %0d, SHARED %0d, DAT %0d credits, expected %0d, %0d, %0d, %0d, %0d",
        name, cycle - t_up, relink_quiesced, link.dir[1].granted[T_REQ], link.dir[1].granted[T_SNP],
        link.dir[1].granted[T_RSP], link.dir[1].granted[T_SHARED], link.dir[1].granted[T_DAT],
        capacity[T_REQ], capacity[T_SNP], capacity[T_RSP], capacity[T_SHARED], capacity[T_DAT]));
  if (relink_quiesced) begin
    cycles(300);
    wr(0, 12'h000, 32'h1);
  end
  cycles(1000);

  // nothing of the drained reads after the drain
  foreach (home_req_t[i])
    foreach (lines[k])
      if (home_req_line[i] == lines[k] && home_req_t[i] > t_drain)
        check(0, $sformatf(
              "%s_home_request: bridge 0 gave its home opcode %0d id %03h for line %0h at %0d, after the drain from %0d to %0d that ended the far read (link up again at %0d)",
              name, home_req_op[i], home_req_id[i], lines[k], home_req_t[i], t_drain, t_drained,
              t_up));
  foreach (link.dir[0].sent_log[i]) begin
    tb_msg m = link.dir[0].sent_log[i].msg;
    if (link.dir[0].sent_log[i].t <= t_drain) continue;
    if (m.is_dat && (m.op[2:0] == D_COMPDATA_S || m.op[2:0] == D_COMPDATA_E))
      foreach (tags[k])
        if (m.tag == tags[k])
          check(0, $sformatf(
                "%s_link_data: bridge 0 sent CompData opcode %0d tag %0d gen %0d at %0d, answering the far read of line %0h (tag %0d gen %0d) that the drain from %0d ended",
                name, m.op[2:0], m.tag, m.gen, link.dir[0].sent_log[i].t, lines[k], tags[k],
                gens[k], t_drain));
  end
  home_req_watch = 0;
  sw_link_want[0] = 1;
  final_checks();
endtask

// The far socket keeps 128 ReadUniques of local lines outstanding while bridge 0's home holds
// its request input, so the inbound tracker fills, less its floor for far snoops, and the rest
// wait outside it. Software then clears link enable, and the home takes requests again 300
// cycles into the drain. Only the reads that held an inbound entry when the drain started may
// reach the home after that, and none after the drain has ended.
task automatic test_drain_tracker_full();
  int n_reads = 128;
  tb_line_t lines[$];
  tb_op ops[$];
  int n_arrived;
  bit [31:0] occupancy;
  longint t_drain;
  longint t_drained;
  longint t_up;
  longint t0;
  bit ok;

  wait_link(200);
  link.dir[0].log_en = 1;
  link.dir[1].log_en = 1;
  home_req_watch = 1;
  sw_link_want[0] = 0;
  sock[0].hold_req_out = 1;

  for (int k = 0; k < n_reads; k++) begin
    tb_op op = new_op(OP_RU, home_line(0, tb_line_t'('h3000 + k)), 0);
    lines.push_back(op.line);
    sock[1].cores[k % 2].queue_op(op);
    ops.push_back(op);
  end
  t0 = cycle;
  n_arrived = 0;
  while (n_arrived < n_reads && cycle - t0 < 5000) begin
    cycles(16);
    n_arrived = 0;
    foreach (link.dir[1].recv_log[k])
      if (!link.dir[1].recv_log[k].msg.is_dat && link.dir[1].recv_log[k].msg.op == L_RU) n_arrived++;
  end
  cycles(100);
  rd(0, 12'h024, occupancy);
  check(n_arrived == n_reads && int'(occupancy[24:16]) < n_arrived, $sformatf(
        "drain_full_setup: %0d of %0d far reads reached bridge 0 and %0d inbound entries are live, so none waits outside the tracker",
        n_arrived, n_reads, occupancy[24:16]));
  note($sformatf("drain_full: %0d far reads at bridge 0, %0d inbound entries live", n_arrived,
                 occupancy[24:16]));

  // drain with the home still holding its request input
  t_drain = cycle;
  wr(0, 12'h000, 32'h0);
  foreach (ops[k]) begin
    wait_done(ops[k], 20000, $sformatf("drain_full: far read of line %0h", lines[k]));
    ops[k].expect_err = 1;
    check(ops[k].outcome == OUT_ERR, $sformatf(
          "drain_full_far_answer: far read of line %0h ended with outcome %0d, not the ErrResp of its own bridge's drain",
          lines[k], ops[k].outcome));
  end
  while (cycle - t_drain < 300) @(negedge clk);
  sock[0].hold_req_out = 0;
  poll_reg(0, 12'h020, 32'h6, 32'h4, 20000, "drain_full: drain ends quiesced", ok);
  t_drained = cycle;
  wr(0, 12'h000, 32'h1);
  t0 = cycle;
  while (!link.up && cycle - t0 < 5000) @(negedge clk);
  check(link.up, $sformatf("drain_full_relink: link not up %0d cycles after link enable was set",
                           cycle - t0));
  t_up = cycle;
  cycles(1000);

  // only the entries live when the drain started finish at the home
  begin
    bit asked[tb_line_t];
    foreach (home_req_t[i])
      foreach (lines[k])
        if (home_req_line[i] == lines[k] && home_req_t[i] > t_drain &&
            !asked.exists(lines[k])) begin
          asked[lines[k]] = 1;
          if (asked.num() > int'(occupancy[24:16]))
            check(0, $sformatf(
                  "drain_full_queued_request: bridge 0 gave its home opcode %0d id %03h for line %0h at %0d, the far read of line number %0d to reach the home after the drain started at %0d with %0d inbound entries live",
                  home_req_op[i], home_req_id[i], lines[k], home_req_t[i], asked.num(), t_drain,
                  occupancy[24:16]));
        end
  end
  foreach (home_req_t[i])
    foreach (lines[k])
      if (home_req_line[i] == lines[k] && home_req_t[i] > t_drained)
        check(0, $sformatf(
              "drain_full_home_request: bridge 0 gave its home opcode %0d id %03h for line %0h at %0d, after the drain from %0d to %0d (link up again at %0d)",
              home_req_op[i], home_req_id[i], lines[k], home_req_t[i], t_drain, t_drained, t_up));
  foreach (link.dir[0].sent_log[i]) begin
    tb_msg m = link.dir[0].sent_log[i].msg;
    if (link.dir[0].sent_log[i].t > t_drained && m.is_dat &&
        (m.op[2:0] == D_COMPDATA_S || m.op[2:0] == D_COMPDATA_E))
      check(0, $sformatf(
            "drain_full_link_data: bridge 0 sent CompData opcode %0d tag %0d gen %0d at %0d, after the drain from %0d to %0d with no far read since",
            m.op[2:0], m.tag, m.gen, link.dir[0].sent_log[i].t, t_drain, t_drained));
  end
  home_req_watch = 0;
  sw_link_want[0] = 1;
  final_checks();
endtask

// Reads of far lines keep eight outstanding on bridge 0 while the link loses every CompData and
// CancelAck of the far bridge, so each outbound entry times out under one generation after
// another and its Cancels pile up. No Cancel copy of a generation may leave within a timeout of
// that generation's last copy. The answers are lost rather than held, because held answers keep
// their credits and would starve the far bridge's CancelAcks.
task automatic test_cancel_resend_spacing(bit starved_check);
  int period = int'(cfg_timeout_bridge[0][15:0]);
  int ticks = int'(cfg_timeout_bridge[0][23:16]);
  int gap_min;
  int n_live;
  int most_gens;
  int n_copies;
  int next_line;
  longint t_start;
  longint t_release;
  longint copies[int][$];
  bit gen_seen[int][8];
  tb_op ops[$];

  gap_min = (ticks - 1) * period;
  wait_link(200);
  link.dir[0].log_en = 1;
  link.dir[1].log_en = 1;
  link.dir[1].drop_n[3] = 1000000;
  link.dir[1].drop_op_n[L_CANCELACK] = 1000000;

  // eight reads outstanding for five timeouts
  t_start = cycle;
  next_line = 0;
  while (cycle - t_start < 5 * ticks * period) begin
    n_live = 0;
    foreach (ops[k]) if (!ops[k].done) n_live++;
    while (n_live < 8) begin
      tb_op op = new_op(OP_RS, home_line(1, tb_line_t'('h6a000 + next_line)), 0);
      sock[0].cores[next_line % 2].queue_op(op);
      ops.push_back(op);
      next_line++;
      n_live++;
    end
    @(negedge clk);
  end
  foreach (ops[k]) begin
    wait_done(ops[k], 2000, $sformatf("cancel_resend_spacing: read of line %0h", ops[k].line));
    ops[k].expect_err = 1;
    check(ops[k].outcome == OUT_ERR, $sformatf(
          "cancel_resend_spacing_answer: read of line %0h with its answer lost ended with outcome %0d, not ErrResp",
          ops[k].line, ops[k].outcome));
  end

  // resends while every answer is still lost, then the answers pass
  cycles(20 * ticks * period);
  t_release = cycle;
  link.dir[1].drop_n[3] = 0;
  link.dir[1].drop_op_n[L_CANCELACK] = 0;
  wait_idle_bounded(20000, "cancel_resend_spacing: answers pass");
  cycles(10 * ticks * period);

  // copies of each tag and generation, in order
  foreach (link.dir[0].sent_log[i]) begin
    tb_msg m = link.dir[0].sent_log[i].msg;
    if (m.is_dat || m.op != L_CANCEL) continue;
    copies[int'(m.tag) * 8 + int'(m.gen)].push_back(link.dir[0].sent_log[i].t);
    gen_seen[int'(m.tag)][m.gen] = 1;
  end
  most_gens = 0;
  foreach (gen_seen[tag]) begin
    int n = 0;
    for (int g = 0; g < 8; g++) if (gen_seen[tag][g]) n++;
    if (n > most_gens) most_gens = n;
  end
  check(most_gens >= 3, $sformatf(
        "cancel_resend_spacing_setup: no outbound entry has Cancels of three generations (most %0d), so generations never piled up",
        most_gens));

  n_copies = 0;
  foreach (copies[key]) begin
    n_copies += copies[key].size();
    for (int c = 1; c < copies[key].size() && !starved_check; c++)
      check(copies[key][c] - copies[key][c-1] > longint'(gap_min), $sformatf(
            "cancel_resend_spacing_gap: Cancel of tag %0d gen %0d left at %0d, %0d cycles after its copy at %0d, timeout more than %0d",
            key / 8, key % 8, copies[key][c], copies[key][c] - copies[key][c-1],
            copies[key][c-1], gap_min));

    // a generation still unanswered is resent while the answers are lost
    if (starved_check && copies[key][0] < t_release) begin
      longint last = copies[key][0];
      foreach (copies[key][c]) if (copies[key][c] < t_release) last = copies[key][c];
      check(t_release - last <= longint'(10 * ticks * period), $sformatf(
            "cancel_resend_starved: Cancel of tag %0d gen %0d last left at %0d, and none in the %0d cycles until the link stopped losing answers at %0d",
            key / 8, key % 8, last, t_release - last, t_release));
    end
  end
  $display("cancel_resend_spacing: %0d reads, %0d Cancel copies of %0d generations, at most %0d generations per entry",
           ops.size(), n_copies, copies.size(), most_gens);
  final_checks();
endtask

task automatic run_drain_cancel_test(output bit found);
  found = 1;
  case (test_name)
    "drain_held_far_requests":
    fork
      if ($test$plusargs("tracker_full")) test_drain_tracker_full();
      else test_drain_held_far_requests($test$plusargs("relink_quiesce"));
    join
    "cancel_resend_spacing":
    fork
      test_cancel_resend_spacing($test$plusargs("resend_starved"));
    join
    default: found = 0;
  endcase
endtask
