// request port of bridge 0 and the link enables, sampled on the falling edge
bit port_watch;
longint port_ready_from;
longint port_ready_until;
int port_ready_high;
longint port_ready_first;
int port_valid_cycles;
int port_link_falls;
longint port_link_first_fall;
bit port_link_prev[2];
tb_core_rsp port_rsp_log[$];

always @(negedge clk) begin
  if (started && port_watch) begin
    if (cycle >= port_ready_from && cycle < port_ready_until) begin
      if (req_in_valid[0]) port_valid_cycles++;
      if (req_in_ready[0]) begin
        if (port_ready_high == 0) port_ready_first = cycle;
        port_ready_high++;
      end
    end
    for (int s = 0; s < 2; s++) begin
      if (port_link_prev[s] && !link_en[s]) begin
        if (port_link_falls == 0) port_link_first_fall = cycle;
        port_link_falls++;
      end
      port_link_prev[s] = link_en[s];
    end
    if (rst_n[0] && rsp_out_valid[0] && rsp_out_ready[0])
      port_rsp_log.push_back('{cycle, rsp_out_id[0], 3'(rsp_out_opcode[0])});
  end
end

function automatic void port_watch_start();
  port_ready_from = 0;
  port_ready_until = 0;
  port_ready_high = 0;
  port_ready_first = -1;
  port_valid_cycles = 0;
  port_link_falls = 0;
  port_link_first_fall = -1;
  port_link_prev[0] = link_en[0];
  port_link_prev[1] = link_en[1];
  port_rsp_log.delete();
  port_watch = 1;
endfunction

function automatic string port_rsp_list(tb_op op);
  string text = "";
  foreach (port_rsp_log[k]) begin
    if (port_rsp_log[k].id != {1'(op.c), op.tag}) continue;
    if (port_rsp_log[k].t < op.t_issue) continue;
    text = {text, $sformatf(" %0d@%0d", port_rsp_log[k].opcode, port_rsp_log[k].t)};
  end
  return (text == "") ? " none" : text;
endfunction

function automatic int port_rsp_count(tb_op op, bit [2:0] opcode);
  int n = 0;
  foreach (port_rsp_log[k])
    if (port_rsp_log[k].id == {1'(op.c), op.tag} && port_rsp_log[k].t >= op.t_issue &&
        port_rsp_log[k].opcode == opcode)
      n++;
  return n;
endfunction

function automatic string port_rec_list(int s);
  string text = "";
  foreach (log_recs[s][i])
    text = {text, $sformatf(" (cause %0d class %0d opcode %02h tag %0d gen %0d)",
                            log_recs[s][i].cause, log_recs[s][i].cls, log_recs[s][i].op,
                            log_recs[s][i].tag, log_recs[s][i].gen)};
  return (text == "") ? " none" : text;
endfunction

// a WriteBack of a written far line offered while bridge 0 is quiesced, and quiesce held past
// the answer bound
task automatic test_quiesce_writeback_held();
  tb_line_t line = home_line(1, 'h61000);
  bit [63:0] value = 64'h6100_0000_5eed_0001;
  tb_op read;
  tb_op store;
  tb_op writeback;
  tb_op home_read;
  bit [31:0] timeouts[2];
  longint t_write;
  longint t_clear;
  int bound;
  bit ok;
  bound = answer_bound();
  wait_link(200);

  // core 0 of socket 0 takes the line unique and writes it
  read = new_op(OP_RU, line, 0);
  sock[0].cores[0].queue_op(read);
  wait_idle_bounded(5000, "ReadUnique of the far line");
  check(read.outcome == OUT_OK && sock[0].cores[0].state(line) == ST_E, $sformatf(
        "quiesce_wb_scene: ReadUnique of line %0h ended with outcome %0d and state %0d", line,
        read.outcome, sock[0].cores[0].state(line)));
  store = new_op(OP_STORE, line, value);
  sock[0].cores[0].queue_op(store);
  wait_idle_bounded(100, "store to the far line");
  for (int s = 0; s < 2; s++) wr(s, 12'h0b4, 32'h0);

  // software quiesces bridge 0 and waits for QUIESCED
  port_watch_start();
  wr(0, 12'h000, 32'h3);
  t_write = cycle;
  port_ready_from = t_write + 8;
  port_ready_until = 64'h7fff_ffff_ffff_ffff;
  poll_reg(0, 12'h020, 32'h4, 32'h4, 2000, "quiesced before the WriteBack", ok);

  // the WriteBack is offered and quiesce held for the bound plus 100 cycles
  writeback = new_op(OP_WB, line, 0);
  sock[0].cores[0].queue_op(writeback);
  cycles(bound + 100);
  t_clear = cycle;
  port_ready_until = t_clear;
  wr(0, 12'h000, 32'h1);
  while (!writeback.done && cycle - t_clear < 4 * bound) @(negedge clk);
  wait_idle_bounded(20000, "WriteBack after quiesce");
  cycles(100);
  port_watch = 0;

  note($sformatf("quiesce_writeback_held: CTRL written at %0d, WriteBack issued at %0d, accepted at %0d, done at %0d, quiesce cleared at %0d",
                 t_write, writeback.t_issue, writeback.t_accept, writeback.t_done, t_clear));
  check(port_valid_cycles > 0 && writeback.t_issue < t_clear, $sformatf(
        "quiesce_wb_offered: WriteBack of line %0h issued at %0d, request valid in %0d cycles of the quiesce",
        line, writeback.t_issue, port_valid_cycles));
  check(port_ready_high == 0, $sformatf(
        "quiesce_port_ready: request ready of bridge 0 high in %0d cycles between %0d (8 cycles after the CTRL write) and the clear at %0d, first at %0d",
        port_ready_high, port_ready_from, t_clear, port_ready_first));
  check(writeback.t_accept >= t_clear, $sformatf(
        "quiesce_wb_accepted: WriteBack of line %0h accepted at %0d while quiesced (cleared at %0d)",
        line, writeback.t_accept, t_clear));
  check(writeback.done && writeback.outcome == OUT_OK &&
        port_rsp_count(writeback, R_COMPDBID) == 1 && port_rsp_count(writeback, R_ERR) == 0 &&
        port_rsp_count(writeback, R_COMP) == 0, $sformatf(
        "quiesce_wb_answer: WriteBack of line %0h ended with outcome %0d (done %0d), responses (opcode@cycle)%s, expected one CompDBID",
        line, writeback.outcome, writeback.done, port_rsp_list(writeback)));
  check(writeback.done && writeback.t_done - writeback.t_accept <= longint'(bound), $sformatf(
        "quiesce_wb_bound: WriteBack of line %0h answered %0d cycles after acceptance, bound %0d",
        line, writeback.t_done - writeback.t_accept, bound));
  check(port_link_falls == 0, $sformatf(
        "quiesce_link_down: link enable fell %0d times, first at %0d (WriteBack accepted at %0d)",
        port_link_falls, port_link_first_fall, writeback.t_accept));
  for (int s = 0; s < 2; s++) rd(s, 12'h0b4, timeouts[s]);
  check(timeouts[0] == 0 && timeouts[1] == 0, $sformatf(
        "quiesce_timeouts: ERR_COUNT[13] reads %0d at bridge 0 and %0d at bridge 1, expected none",
        timeouts[0], timeouts[1]));

  // the written value is at the far home, and its own core reads it
  check(sock[1].home.mem.exists(line) && sock[1].home.mem[line] == line_data(line, value) &&
        !(sock[1].home.mem_poison.exists(line) && sock[1].home.mem_poison[line] != 0), $sformatf(
        "quiesce_home_value: home of line %0h holds the written value %0h: %0d, poison %0b",
        line, value, sock[1].home.mem.exists(line) && sock[1].home.mem[line] == line_data(line, value),
        sock[1].home.mem_poison.exists(line) ? sock[1].home.mem_poison[line] : 2'b00));
  home_read = new_op(OP_RS, line, 0);
  sock[1].cores[0].queue_op(home_read);
  wait_idle_bounded(5000, "home core reads the line");
  check(home_read.outcome == OUT_OK && sock[1].cores[0].data[line] == line_data(line, value),
        $sformatf("quiesce_home_read: home core read of line %0h ended with outcome %0d, value %0h expected",
                  line, home_read.outcome, value));
  final_checks();
endtask

// every outbound entry holds decoded read data that waits for a CompAck-table entry, while
// the requesters withhold their CompAcks, so two more reads expire at the request port
task automatic test_expire_at_port_record();
  tb_op reads[$];
  tb_op probes[$];
  bit [4:0] probe_op[2];
  bit [31:0] count_before;
  bit [31:0] count_after;
  bit [31:0] occupancy;
  longint t0;
  int n_reads;
  int n_done;
  int n_ok;
  int bound;
  bit ok;
  bound = answer_bound();
  n_reads = int'(TRACKER_DEPTH) + 32;
  wait_link(200);
  link.dir[0].log_en = 1;
  sock[0].compack_delay = 1000000;
  drain_log(0);
  log_recs[0].delete();
  rd(0, 12'h0b4, count_before);
  for (int k = 0; k < n_reads; k++) begin
    tb_op op = new_op(OP_RS, home_line(1, 'h62000 + tb_line_t'(k)), 0);
    sock[0].cores[k % 2].queue_op(op);
    reads.push_back(op);
  end

  // 32 reads in the CompAck table, and the rest holding every outbound entry
  poll_reg(0, 12'h028, 32'h3f, 32'd32, 20000, "CompAck table full", ok);
  poll_reg(0, 12'h024, 32'h1ff, 32'(TRACKER_DEPTH), 20000, "outbound tracker full", ok);
  cycles(100);
  n_done = 0;
  n_ok = 0;
  foreach (reads[k]) begin
    if (reads[k].done) n_done++;
    if (reads[k].done && reads[k].outcome == OUT_OK) n_ok++;
  end
  rd(0, 12'h024, occupancy);
  check(n_done == 32 && n_ok == 32 && occupancy[8:0] == 9'(TRACKER_DEPTH), $sformatf(
        "expire_port_scene: %0d of %0d reads done (%0d with data), %0d outbound entries live",
        n_done, n_reads, n_ok, occupancy[8:0]));

  // a ReadShared and a ReadUnique wait at the port for an entry
  t0 = cycle;
  probe_op[0] = L_RS;
  probe_op[1] = L_RU;
  for (int k = 0; k < 2; k++) begin
    tb_op op = new_op(k == 0 ? OP_RS : OP_RU, home_line(1, 'h62400 + tb_line_t'(k)), 0);
    op.expect_err = 1;
    sock[0].cores[k].queue_op(op);
    probes.push_back(op);
  end
  while (!(probes[0].done && probes[1].done) && cycle - t0 < 4 * bound) @(negedge clk);
  cycles(50);
  rd(0, 12'h0b4, count_after);
  drain_log(0);

  note($sformatf("expire_at_port_record: probes issued at %0d, accepted at %0d and %0d, answered at %0d and %0d, bound %0d",
                 t0, probes[0].t_accept, probes[1].t_accept, probes[0].t_done, probes[1].t_done,
                 bound));
  foreach (probes[k]) begin
    check(probes[k].t_accept > t0 && probes[k].done && probes[k].outcome == OUT_ERR &&
          probes[k].t_done - probes[k].t_accept <= longint'(bound), $sformatf(
          "expire_port_answer: %s of line %0h accepted at %0d ended with outcome %0d (done %0d) %0d cycles after acceptance, ErrResp within %0d expected",
          k == 0 ? "ReadShared" : "ReadUnique", probes[k].line, probes[k].t_accept,
          probes[k].outcome, probes[k].done,
          (probes[k].done ? probes[k].t_done : longint'(cycle)) - probes[k].t_accept, bound));
    check(count_sent(0, probe_op[k], probes[k].line, t0) == 0, $sformatf(
          "expire_port_unsent: request of line %0h left on the link at %0d", probes[k].line,
          first_sent(0, probe_op[k], probes[k].line, t0)));
  end
  check(count_after[15:0] - count_before[15:0] == 16'd2, $sformatf(
        "expire_port_count: ERR_COUNT[13] went from %0d to %0d over two requests expired at the port",
        count_before[15:0], count_after[15:0]));
  foreach (probe_op[k]) begin
    int n = 0;
    foreach (log_recs[0][i])
      if (log_recs[0][i].cause == C_TIMEOUT && log_recs[0][i].cls == 0 &&
          log_recs[0][i].op == int'(probe_op[k]))
        n++;
    check(n == 1, $sformatf(
          "expire_port_record: %0d timeout records of class REQ and opcode %02h in the log of bridge 0, expected one; records:%s",
          n, probe_op[k], port_rec_list(0)));
  end
  check(log_recs[0].size() == 2, $sformatf(
        "expire_port_records: %0d records in the log of bridge 0, expected the two timeouts;%s",
        log_recs[0].size(), port_rec_list(0)));

  // the CompAcks go, and every read completes
  foreach (sock[0].q_rsp[k]) sock[0].q_rsp[k].t_ready = now;
  sock[0].compack_delay = 0;
  wait_idle_bounded(20000, "reads after the CompAcks");
  n_ok = 0;
  foreach (reads[k]) if (reads[k].outcome == OUT_OK) n_ok++;
  check(n_ok == n_reads, $sformatf("expire_port_reads: %0d of %0d reads ended with data", n_ok,
                                   n_reads));
  final_checks();
endtask

task automatic run_port_test(output bit found);
  found = 1;
  case (test_name)
    "quiesce_writeback_held": test_quiesce_writeback_held();
    "expire_at_port_record": test_expire_at_port_record();
    default: found = 0;
  endcase
endtask
