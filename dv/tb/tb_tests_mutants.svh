// header flit fields as sent, checked against the flit layout
int n_fields_hdr;
int n_fields_bad;

function automatic void check_hdr_fields(int s, tb_flit_t f);
  tb_hdr h = decode_hdr(f);
  int sum = 0;
  string what = "";
  if (!h.sync_ok || !h.ctrl_ok) return;
  n_fields_hdr++;
  for (int i = 0; i < 4; i++) begin
    bit [105:0] slot = f[TB_SLOT_BASE+TB_SLOT_W*i+:TB_SLOT_W];
    if (h.fmt[i] == 2'd3) what = $sformatf("slot %0d has the reserved format", i);
    if (h.fmt[i] == 2'd1 && slot[89:63] != '0)
      what = $sformatf("full slot %0d has reserved bits set", i);
    if (h.fmt[i] == 2'd2) sum += int'(slot[5:3]);
  end
  if (!h.has_group && f[63:40] != '0) what = "group CRC is not zero with no compact group";
  if (h.has_group && !h.group_ok) what = "group CRC fails";
  if (int'(h.dcount) != sum)
    what = $sformatf("data count %0d differs from the compact counts %0d", h.dcount, sum);
  if (what != "") begin
    n_fields_bad++;
    if (n_fields_bad <= 4) check(0, $sformatf("s%0d header flit %0h: %s", s, f[87:0], what));
  end
endfunction

// random traffic with backpressure while every header flit on both links is checked
task automatic test_flit_fields();
  n_fields_hdr = 0;
  n_fields_bad = 0;
  fork
    forever begin
      @(negedge clk);
      for (int s = 0; s < 2; s++) if (link_tx_valid[s]) check_hdr_fields(s, link_tx_flit[s]);
    end
  join_none
  test_random(30, 30, 8000, 10, 1);
  $display("flit fields: %0d header flits checked, %0d wrong", n_fields_hdr, n_fields_bad);
  check(n_fields_hdr > 0, "no header flit was checked");
  check(n_fields_bad == 0, $sformatf("%0d header flits with wrong fields", n_fields_bad));
endtask

// true once a message of this opcode and line has reached socket 0's bridge
function automatic bit arrived_at_s0(bit is_dat, bit [4:0] op, tb_line_t line);
  foreach (link.dir[1].recv_log[i]) begin
    tb_msg m = link.dir[1].recv_log[i].msg;
    if (m.is_dat == is_dat && m.op == op && (is_dat || m.addr == line)) return 1;
  end
  return 0;
endfunction

// A far snoop that arrives after the CompData of an outbound read is deferred until the
// requester has its data. The data channel to the requester is held, and earlier reads
// fill the fabric output stage, so the CompData stays in the receive pool.
task automatic test_snoop_behind_data();
  tb_line_t line = {1'b1, 45'h700};
  tb_op fillers[6];
  tb_op first;
  tb_op second;
  int snoops;
  int k;
  wait_link(200);
  link.dir[1].log_en = 1;
  sock[0].hold_dat_out = 1;
  foreach (fillers[i]) begin
    fillers[i] = new_op(OP_RS, {1'b1, 45'h710} + tb_line_t'(i), 0);
    sock[0].cores[1].queue_op(fillers[i]);
  end
  cycles(200);
  first = new_op(OP_RU, line, 0);
  sock[0].cores[0].queue_op(first);

  // the data reaches the bridge and waits there
  for (k = 0; k < 3000 && !arrived_at_s0(1, 5'(D_COMPDATA_E), line); k++) @(negedge clk);
  check(k < 3000, "CompData_E never reached the requester's bridge");
  cycles(20);
  snoops = sock[0].n_far_snoops;

  // a read of socket 1 makes its home snoop the requester
  second = new_op(OP_RU, line, 0);
  sock[1].cores[0].queue_op(second);
  for (k = 0; k < 3000 && !arrived_at_s0(0, L_SNPU, line); k++) @(negedge clk);
  check(k < 3000, "SnpUnique never reached the requester's bridge");
  cycles(400);
  check(sock[0].n_far_snoops == snoops, $sformatf(
        "far snoop of line %0h reached the caches while its CompData waited at the bridge", line));
  check(!second.done, "far ReadUnique completed while the requester's data was held");

  // released, the requester completes first and then gives the line up
  sock[0].hold_dat_out = 0;
  wait_done(first, 3000, "ReadUnique whose data was held");
  foreach (fillers[i]) wait_done(fillers[i], 3000, "ReadShared whose data was held");
  wait_done(second, 5000, "ReadUnique behind the deferred snoop");
  check(first.outcome == OUT_OK && second.outcome == OUT_OK, $sformatf(
        "outcomes %0d and %0d, both expected good", first.outcome, second.outcome));
  check(sock[0].n_far_snoops > snoops, "the deferred snoop never reached the caches");
  wait_idle_bounded(10000, "snoop behind data");
  final_checks();
endtask

// A Cancel that has been answered is not sent again. The far socket holds its answers a
// little past the timeout, so the CancelAck arrives well before the resend timer expires.
task automatic test_cancel_answered();
  tb_line_t line = {1'b1, 45'h640};
  tb_op op;
  bit [7:0] tag;
  bit [2:0] gen;
  bit found;
  int timeout;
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
        found = 1;
      end
  end
  check(found, "ReadShared never left on the link");
  for (int c = 0; c < 4; c++) link.dir[1].hold_until[c] = now + longint'(timeout) + 80;
  wait_done(op, 2 * timeout, "read with a held response");
  op.expect_err = 1;
  check(op.outcome == OUT_ERR, $sformatf("read with a held response ended with outcome %0d, not an error",
                                         op.outcome));

  // several resend periods after the answer
  cycles(5 * timeout);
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
  check(n_cancel == 1 && n_ack == 1, $sformatf(
        "%0d Cancels sent and %0d CancelAcks received for entry %0d generation %0d, expected one each",
        n_cancel, n_ack, tag, gen));
  drain_log(0);
  drain_log(1);
  check(count_recs(0, C_TIMEOUT) == 1 && count_recs(0, C_LATE) == 1 && log_recs[0].size() == 2,
        $sformatf("requester logged %0d records (%0d timeouts, %0d late), expected one of each",
                  log_recs[0].size(), count_recs(0, C_TIMEOUT), count_recs(0, C_LATE)));
  check(log_recs[1].size() == 0, $sformatf("far socket logged %0d records", log_recs[1].size()));

  // A slow home makes each of many reads in a row time out. Its answer comes after the
  // Cancel and well before the Cancel is due again, so every Cancel is answered once and
  // no generation is exhausted.
  sock[1].home.lat_bridge = timeout + 80;
  for (int i = 0; i < 24; i++) begin
    tb_op slow = new_op(OP_RS, {1'b1, 45'h900} + tb_line_t'(i), 0);
    sock[0].cores[0].queue_op(slow);
    wait_done(slow, 2 * timeout, $sformatf("read %0d at a slow home", i));
    slow.expect_err = 1;
    check(slow.outcome == OUT_ERR, $sformatf("read %0d at a slow home ended with outcome %0d", i,
                                             slow.outcome));
    cycles(150);
  end
  cycles(5 * timeout);
  sock[1].home.lat_bridge = 4;
  drain_log(0);
  drain_log(1);
  if (log_recs[0].size() != 26) foreach (log_recs[0][i]) $display("  %s", log_recs[0][i].str());
  check(count_recs(0, C_TIMEOUT) == 25 && count_recs(0, C_GEN_EXHAUSTED) == 0 &&
        log_recs[0].size() == 26, $sformatf(
        "requester logged %0d records (%0d timeouts, %0d generations exhausted), expected 26 (25, 0)",
        log_recs[0].size(), count_recs(0, C_TIMEOUT), count_recs(0, C_GEN_EXHAUSTED)));
  check(log_recs[1].size() == 0, $sformatf("far socket logged %0d records", log_recs[1].size()));
  wait_idle_bounded(20000, "cancel answered");
  final_checks();
endtask
