// request ready of bridge 0 per cycle, and the first cycle after each reset, sampled on the
// falling edge
bit window_watch;
bit window_ready[longint];
bit reset_seen[2];
longint first_cycle_at[2];
bit [3:0] first_cycle_ready[2];
bit first_cycle_snoop[2];
bit [9:0] first_cycle_snoop_id[2];
longint first_snoop_answer_at[2];
int first_snoop_answer[2];

always @(negedge clk) begin
  if (started) begin
    if (window_watch) window_ready[cycle] = req_in_ready[0];
    for (int s = 0; s < 2; s++) begin
      if (rst_n[s] && !reset_seen[s]) begin
        first_cycle_at[s] = cycle;
        first_cycle_ready[s] = {req_in_ready[s], snp_in_ready[s], rsp_in_ready[s], dat_in_ready[s]};
        first_cycle_snoop[s] = snp_in_valid[s] && snp_in_ready[s];
        first_cycle_snoop_id[s] = snp_in_id[s];
        first_snoop_answer_at[s] = -1;
        first_snoop_answer[s] = -1;
      end else if (rst_n[s] && first_cycle_snoop[s] && first_snoop_answer_at[s] < 0) begin
        if (rsp_out_valid[s] && rsp_out_ready[s] && rsp_out_id[s] == first_cycle_snoop_id[s] &&
            (rsp_out_opcode[s] == R_SNPRESP_I || rsp_out_opcode[s] == R_SNPRESP_S)) begin
          first_snoop_answer_at[s] = cycle;
          first_snoop_answer[s] = int'(rsp_out_opcode[s]);
        end
        if (dat_out_valid[s] && dat_out_ready[s] && dat_out_id[s] == first_cycle_snoop_id[s] &&
            (dat_out_opcode[s] == D_SNPDATA_I || dat_out_opcode[s] == D_SNPDATA_S)) begin
          first_snoop_answer_at[s] = cycle;
          first_snoop_answer[s] = 8 + int'(dat_out_opcode[s]);
        end
      end
      reset_seen[s] = rst_n[s];
    end
  end
end

// header-pool credits of bridge 0 that bridge 1 has spent and not yet got back
function automatic int far_header_credits_held();
  int n = 0;
  for (int t = T_REQ; t <= T_SHARED; t++) n += link.dir[1].spent[t] - link.dir[1].granted[t];
  return n;
endfunction

// Software quiesces bridge 0 while a stream of reads waits at its request port, far reads
// arrive while it is quiesced, and a home snoop and a far snoop cross it. The port must be
// closed from the third cycle after the access phase of the write that sets CTRL.QUIESCE up to
// the third cycle after the one that clears it, and open again in that cycle.
task automatic test_quiesce_port_window();
  int n_stream = 24;
  int n_far = 6;
  tb_line_t far_written = home_line(0, 'h7c000);
  tb_line_t near_written = home_line(1, 'h7c100);
  tb_line_t written[$];
  tb_op stream[$];
  tb_op far_reads[$];
  tb_op home_read;
  tb_op far_snoop_read;
  longint t_set;
  longint t_clear;
  longint t_quiesced;
  longint t_status;
  longint t0;
  bit [31:0] status;
  bit [31:0] irq;
  bit busy;
  bit ok;
  int held_base;
  int held;
  int n_early;
  int n_open;
  longint first_open;

  wait_link(200);
  link.dir[1].log_en = 1;

  // lines written across the link, for the snoops while quiesced
  written.push_back(far_written);
  take_far_dirty(written, 32'h7c);
  sock[0].cores[0].queue_op(new_op(OP_RU, near_written, 0));
  wait_idle_bounded(5000, "port_window: socket 0 takes its far line");
  sock[0].cores[0].queue_op(new_op(OP_STORE, near_written, 64'h7c10_0000_0000_0001));
  wait_idle_bounded(100, "port_window: socket 0 writes its far line");
  check(rf.state_of(1, 0, far_written) == ST_E && rf.state_of(0, 0, near_written) == ST_E,
        $sformatf("port_window_scene: line %0h in state %0d at socket 1, line %0h in state %0d at socket 0",
                  far_written, rf.state_of(1, 0, far_written), near_written,
                  rf.state_of(0, 0, near_written)));

  wr(0, 12'h050, 32'h1f);
  home_req_t.delete();
  home_req_op.delete();
  home_req_id.delete();
  home_req_line.delete();
  home_req_watch = 1;
  window_ready.delete();
  window_watch = 1;

  // a stream of reads across the write that sets QUIESCE
  for (int k = 0; k < n_stream; k++) begin
    tb_op op = new_op(OP_RS, home_line(1, 'h7c200 + tb_line_t'(k)), 0);
    sock[0].cores[k % 2].queue_op(op);
    stream.push_back(op);
  end
  wr(0, 12'h000, 32'h3);
  t_set = apb_last_edge[0];
  rd(0, 12'h020, status);
  t_status = apb_last_edge[0];
  busy = 0;
  foreach (stream[k]) if (stream[k].t_accept > 0 && !stream[k].done) busy = 1;
  if (busy)
    check(!status[2], $sformatf(
          "port_window_status_busy: STATUS reads %08h at %0d with reads accepted before the quiesce still in flight",
          status, t_status));

  // the reads taken before the port closed complete, and QUIESCED follows
  t0 = cycle;
  ok = 0;
  while (cycle - t0 < 5000) begin
    rd(0, 12'h020, status);
    if (status[2]) begin
      ok = 1;
      break;
    end
    cycles(4);
  end
  t_quiesced = apb_last_edge[0];
  check(ok, $sformatf("port_window_quiesced: STATUS reads %08h %0d cycles after CTRL.QUIESCE was set",
                      status, cycle - t0));
  n_early = 0;
  foreach (stream[k]) begin
    if (stream[k].t_accept == 0) continue;
    n_early++;
    check(stream[k].done && stream[k].t_done < t_quiesced, $sformatf(
          "port_window_in_flight: read %0d of line %0h accepted at %0d is not complete when QUIESCED reads 1 at %0d",
          k, stream[k].line, stream[k].t_accept, t_quiesced));
  end
  note($sformatf("port_window: QUIESCE set in the access phase at %0d, %0d reads accepted before the port closed, QUIESCED at %0d",
                 t_set, n_early, t_quiesced));
  check(n_early < n_stream, "port_window_stream: every read was accepted before the port closed");
  rd(0, 12'h050, irq);
  check(irq[3], $sformatf("port_window_irq: IRQ_STATUS reads %08h after STATUS.QUIESCED rose", irq));

  // far reads while quiesced: at most two leave the pool, and none reaches the home
  cycles(100);
  held_base = far_header_credits_held();
  for (int k = 0; k < n_far; k++) begin
    tb_op op = new_op(OP_RS, home_line(0, 'h7c400 + tb_line_t'(k)), 0);
    sock[1].cores[k % 2].queue_op(op);
    far_reads.push_back(op);
  end
  t0 = cycle;
  ok = 0;
  while (!ok && cycle - t0 < 2000) begin
    @(negedge clk);
    ok = 1;
    foreach (far_reads[k]) begin
      bit [7:0] tag;
      bit [2:0] gen;
      if (arrived_at(1, L_RS, far_reads[k].line, tag, gen) < 0) ok = 0;
    end
  end
  check(ok, "port_window_far_setup: the far reads did not reach bridge 0 within 2000 cycles");
  cycles(300);
  held = far_header_credits_held() - held_base;
  note($sformatf("port_window: %0d of %0d far reads hold their credits while quiesced", held, n_far));
  check(held >= n_far - 2 && held <= n_far, $sformatf(
        "port_window_far_credits: %0d of %0d far reads hold their header-pool credits at bridge 0 300 cycles after arriving while quiesced, expected %0d to %0d",
        held, n_far, n_far - 2, n_far));

  // snoops still flow: the home snoops the far writer, and the far home snoops socket 0
  home_read = new_op(OP_RS, far_written, 0);
  sock[0].cores[1].queue_op(home_read);
  far_snoop_read = new_op(OP_RU, near_written, 0);
  sock[1].cores[1].queue_op(far_snoop_read);
  wait_done(home_read, 3000, "port_window_home_snoop: home read of the far-written line");
  wait_done(far_snoop_read, 3000, "port_window_far_snoop: far read of the line socket 0 wrote");
  check(home_read.outcome == OUT_OK && far_snoop_read.outcome == OUT_OK, $sformatf(
        "port_window_snoops: home read ended with outcome %0d, far read with %0d, while quiesced",
        home_read.outcome, far_snoop_read.outcome));
  foreach (far_reads[k])
    check(!far_reads[k].done, $sformatf(
          "port_window_far_held: far read of line %0h completed at %0d while bridge 0 was quiesced",
          far_reads[k].line, far_reads[k].t_done));
  foreach (home_req_t[i])
    foreach (far_reads[k])
      if (home_req_line[i] == far_reads[k].line)
        check(0, $sformatf(
              "port_window_far_served: bridge 0 gave its home opcode %0d for line %0h at %0d while quiesced",
              home_req_op[i], home_req_line[i], home_req_t[i]));

  // clear, and every held request completes
  wr(0, 12'h000, 32'h1);
  t_clear = apb_last_edge[0];
  t0 = cycle;
  while (cycle - t0 < 5000) begin
    bit all_done = 1;
    foreach (stream[k]) if (!stream[k].done) all_done = 0;
    foreach (far_reads[k]) if (!far_reads[k].done) all_done = 0;
    if (all_done) break;
    @(negedge clk);
  end
  cycles(10);
  window_watch = 0;

  // port closed exactly over the window
  n_open = 0;
  first_open = -1;
  for (longint c = t_set + 3; c <= t_clear + 2; c++) begin
    if (!window_ready.exists(c) || window_ready[c]) begin
      if (n_open == 0) first_open = c;
      n_open++;
    end
  end
  check(n_open == 0, $sformatf(
        "port_window_closed: request ready of bridge 0 high in %0d cycles from %0d to %0d (QUIESCE set at %0d, cleared at %0d), first at %0d",
        n_open, t_set + 3, t_clear + 2, t_set, t_clear, first_open));
  check(window_ready.exists(t_clear + 3) && window_ready[t_clear + 3], $sformatf(
        "port_window_reopen: request ready of bridge 0 low in cycle %0d, the third after the access phase at %0d that cleared QUIESCE, with reads waiting",
        t_clear + 3, t_clear));
  first_open = -1;
  foreach (stream[k]) begin
    check(stream[k].t_accept <= t_set + 2 || stream[k].t_accept >= t_clear + 3, $sformatf(
          "port_window_accept: read %0d of line %0h accepted at %0d, inside the closed window from %0d to %0d",
          k, stream[k].line, stream[k].t_accept, t_set + 3, t_clear + 2));
    if (stream[k].t_accept >= t_clear + 3 && (first_open < 0 || stream[k].t_accept < first_open))
      first_open = stream[k].t_accept;
    check(stream[k].done && stream[k].outcome == OUT_OK, $sformatf(
          "port_window_read: read %0d of line %0h accepted at %0d ended with outcome %0d (done %0d)",
          k, stream[k].line, stream[k].t_accept, stream[k].outcome, stream[k].done));
  end
  check(first_open == t_clear + 3, $sformatf(
        "port_window_first_accept: first read after the clear at %0d accepted at %0d, expected %0d",
        t_clear, first_open, t_clear + 3));

  // held far reads are served once the quiesce ends
  foreach (far_reads[k])
    check(far_reads[k].done && far_reads[k].outcome == OUT_OK, $sformatf(
          "port_window_far_read: far read of line %0h ended with outcome %0d (done %0d) after the quiesce",
          far_reads[k].line, far_reads[k].outcome, far_reads[k].done));
  foreach (home_req_t[i])
    foreach (far_reads[k])
      if (home_req_line[i] == far_reads[k].line && home_req_t[i] <= t_clear)
        check(0, $sformatf(
              "port_window_far_early: bridge 0 gave its home the far read of line %0h at %0d, before the clear at %0d",
              home_req_line[i], home_req_t[i], t_clear));
  home_req_watch = 0;
  wait_idle_bounded(5000, "port_window");
  cycles(200);
  check(far_header_credits_held() == held_base, $sformatf(
        "port_window_credits_back: bridge 1 holds %0d more header-pool credits of bridge 0 than before the far reads",
        held_base - far_header_credits_held()));
  final_checks();
endtask

localparam int DRAIN_HELD_DIRTY = 0, DRAIN_HELD_CLEAN = 1, DRAIN_SHARED = 2,
    DRAIN_WRITTEN_BACK = 3, DRAIN_NEAR_DIRTY = 4, DRAIN_UNTOUCHED = 5, DRAIN_IN_FLIGHT = 6;

// Each socket takes lines of the other in every state, software clears CTRL.LINK_EN of bridge
// 0 while reads cross the link both ways, and after the relink every line is read across the
// link again. Lines the far socket held E come back poisoned with zero data, every other line
// keeps its value.
task automatic test_drain_relink_values();
  tb_line_t lines[$];
  int kinds[$];
  bit [63:0] values[$];
  tb_op after[$];
  int counts[DRAIN_IN_FLIGHT] = '{6, 3, 4, 3, 3, 3};
  bit [31:0] v;
  bit ok;
  longint t_clear;

  wait_link(200);

  // every kind of line at both homes, held by the other socket
  for (int h = 0; h < 2; h++)
    for (int kind = 0; kind < DRAIN_IN_FLIGHT; kind++)
      for (int k = 0; k < counts[kind]; k++) begin
        lines.push_back(home_line(h, 'h7d000 + tb_line_t'('h40 * kind + k)));
        kinds.push_back(kind);
        values.push_back(64'h0);
      end
  foreach (lines[i]) begin
    int h = home_of(lines[i]);
    case (kinds[i])
      DRAIN_HELD_DIRTY, DRAIN_HELD_CLEAN, DRAIN_WRITTEN_BACK:
      sock[1-h].cores[i % 2].queue_op(new_op(OP_RU, lines[i], 0));
      DRAIN_SHARED: sock[1-h].cores[i % 2].queue_op(new_op(OP_RS, lines[i], 0));
      DRAIN_NEAR_DIRTY: sock[h].cores[i % 2].queue_op(new_op(OP_RU, lines[i], 0));
      default: ;
    endcase
  end
  wait_idle_bounded(20000, "drain_values: taking the lines");
  foreach (lines[i]) begin
    int h = home_of(lines[i]);
    if (kinds[i] == DRAIN_HELD_DIRTY || kinds[i] == DRAIN_WRITTEN_BACK) begin
      values[i] = {32'h7d00_0000 | 32'(i), 32'h0000_5eed};
      sock[1-h].cores[i % 2].queue_op(new_op(OP_STORE, lines[i], values[i]));
    end else if (kinds[i] == DRAIN_NEAR_DIRTY) begin
      values[i] = {32'h7d10_0000 | 32'(i), 32'h0000_5eed};
      sock[h].cores[i % 2].queue_op(new_op(OP_STORE, lines[i], values[i]));
    end
  end
  wait_idle_bounded(2000, "drain_values: writing the lines");
  foreach (lines[i])
    if (kinds[i] == DRAIN_WRITTEN_BACK)
      sock[1-home_of(lines[i])].cores[i % 2].queue_op(new_op(OP_WB, lines[i], 0));
  wait_idle_bounded(20000, "drain_values: writing lines back");
  foreach (lines[i]) begin
    int h = home_of(lines[i]);
    int want;
    int got;
    case (kinds[i])
      DRAIN_HELD_DIRTY, DRAIN_HELD_CLEAN: want = ST_E;
      DRAIN_SHARED: want = ST_S;
      default: want = ST_I;
    endcase
    got = rf.state_of(1 - h, i % 2, lines[i]);
    if (kinds[i] == DRAIN_NEAR_DIRTY) begin
      want = ST_E;
      got = rf.state_of(h, i % 2, lines[i]);
    end
    check(got == want, $sformatf("drain_values_scene: line %0h of kind %0d in state %0d, expected %0d",
                                 lines[i], kinds[i], got, want));
  end

  for (int s = 0; s < 2; s++) begin
    wr(s, 12'h0bc, 32'h0);
    wr(s, 12'h050, 32'h1f);
  end
  sw_link_want[0] = 0;
  sw_link_want[1] = 0;

  // reads crossing the link both ways when software clears link enable
  for (int h = 0; h < 2; h++)
    for (int k = 0; k < 8; k++) begin
      tb_line_t line = home_line(h, 'h7d400 + tb_line_t'(k));
      lines.push_back(line);
      kinds.push_back(DRAIN_IN_FLIGHT);
      values.push_back(64'h0);
      sock[1-h].cores[k % 2].queue_op(new_op((k % 2 == 1) ? OP_RU : OP_RS, line, 0));
    end
  cycles(40);
  wr(0, 12'h000, 32'h0);
  t_clear = apb_last_edge[0];
  for (int s = 0; s < 2; s++)
    poll_reg(s, 12'h020, 32'h7, 32'h4, 20000, $sformatf(
             "drain_values_quiesced: bridge %0d after software cleared link enable at %0d", s,
             t_clear), ok);
  wait_idle_bounded(20000, "drain_values: reads in flight at the clear");

  // link-down records and interrupts
  rd(0, 12'h0bc, v);
  check(v == 0, $sformatf(
        "drain_values_link_down_count: ERR_COUNT[15] of bridge 0 reads %0d, expected 0 because its link enable fell before the link",
        v));
  rd(1, 12'h0bc, v);
  check(v == 1, $sformatf(
        "drain_values_link_down_count: ERR_COUNT[15] of bridge 1 reads %0d, expected 1", v));
  for (int s = 0; s < 2; s++) begin
    rd(s, 12'h050, v);
    check(v[2] && v[3], $sformatf(
          "drain_values_irq: IRQ_STATUS of bridge %0d reads %08h after the drain, LINK_DOWN and QUIESCED expected",
          s, v));
  end

  // home memory after both drains
  foreach (lines[i]) begin
    tb_home home = sock[home_of(lines[i])].home;
    bit [1:0] poison = home.mem_poison.exists(lines[i]) ? home.mem_poison[lines[i]] : 2'b00;
    tb_flit_t data = home.rd(lines[i]);
    case (kinds[i])
      DRAIN_HELD_DIRTY, DRAIN_HELD_CLEAN:
      check(poison == 2'b11 && data == '0, $sformatf(
            "drain_values_poisoned: line %0h of kind %0d held E by the far socket has poison %0b at its home, data word %0h",
            lines[i], kinds[i], poison, data[63:0]));
      DRAIN_SHARED, DRAIN_WRITTEN_BACK, DRAIN_UNTOUCHED:
      check(poison == 2'b00 && data == line_data(lines[i], values[i]), $sformatf(
            "drain_values_kept: line %0h of kind %0d has poison %0b at its home and %s value %0h",
            lines[i], kinds[i], poison,
            (data == line_data(lines[i], values[i])) ? "the" : "not the", values[i]));
      default: ;
    endcase
  end

  // relink, and every line read across the link
  enable_link(0);
  enable_link(1);
  wait_link(100);
  foreach (lines[i]) begin
    tb_op op = new_op(OP_RS, lines[i], 0);
    int reader = 1 - home_of(lines[i]);
    if (kinds[i] == DRAIN_HELD_DIRTY || kinds[i] == DRAIN_HELD_CLEAN) op.expect_err = 1;
    check(rf.state_of(reader, i % 2, lines[i]) == ST_I, $sformatf(
          "drain_values_flushed: socket %0d still holds line %0h in state %0d after the drain",
          reader, lines[i], rf.state_of(reader, i % 2, lines[i])));
    sock[reader].cores[i % 2].queue_op(op);
    after.push_back(op);
  end
  wait_idle_bounded(20000, "drain_values: reads after the relink");
  foreach (after[i]) begin
    tb_core core = sock[1-home_of(lines[i])].cores[i % 2];
    bit [1:0] poison = core.poison.exists(lines[i]) ? core.poison[lines[i]] : 2'b00;
    tb_flit_t data = core.data.exists(lines[i]) ? core.data[lines[i]] : '1;
    case (kinds[i])
      DRAIN_HELD_DIRTY, DRAIN_HELD_CLEAN:
      check(after[i].outcome == OUT_POISON && poison == 2'b11 && data == '0,
            $sformatf(
            "drain_values_read_poisoned: read of line %0h of kind %0d after the relink ended with outcome %0d, poison %0b",
            lines[i], kinds[i], after[i].outcome, poison));
      DRAIN_IN_FLIGHT:
      check(after[i].outcome == OUT_POISON || after[i].outcome == OUT_OK, $sformatf(
            "drain_values_read_in_flight: read of line %0h after the relink ended with outcome %0d",
            lines[i], after[i].outcome));
      default:
      check(after[i].outcome == OUT_OK && poison == 2'b00 &&
            data == line_data(lines[i], values[i]), $sformatf(
            "drain_values_read_kept: read of line %0h of kind %0d after the relink ended with outcome %0d, poison %0b, %s value %0h",
            lines[i], kinds[i], after[i].outcome, poison,
            (data == line_data(lines[i], values[i])) ? "the" : "not the", values[i]));
    endcase
  end
  final_checks();
endtask

// Each bridge in turn is reset alone in mid-traffic. In the first cycle after the reset a
// request, a home snoop and an APB write are presented, and the four fabric inputs must be
// ready. With CTRL.LINK_EN still 0 the request is answered ErrResp, and with an empty filter
// the snoop is answered SnpResp_I.
task automatic test_reset_first_cycle_ports();
  int answer_limit = 32;
  for (int victim = 1; victim >= 0; victim--) begin
    tb_op request;
    tb_op snooped;
    bit [31:0] v;
    int done_before;
    wait_link(200);
    link.dir[victim].log_en = 1;
    for (int s = 0; s < 2; s++) begin
      sock[s].bp_in = 20;
      sock[s].bp_out = 20;
    end
    gen_pct = 10;
    gen_on[0] = 1;
    gen_on[1] = 1;
    cycles(2000);
    gen_on[0] = 0;
    gen_on[1] = 0;

    // reset in mid-traffic, with the first-cycle transfers queued during it
    note($sformatf("reset_first_cycle: reset of bridge %0d in mid-traffic", victim));
    @(negedge clk);
    sw_link_want[victim] = 0;
    rst_cnt[victim] = 10;
    @(negedge clk);
    sock[victim].bp_in = 0;
    sock[victim].bp_out = 0;
    sock[victim].home.snoop_all_pct = 100;
    request = force_issue(victim, 0, OP_RS, home_line(1 - victim, 'h7e000 + tb_line_t'(victim)));
    request.expect_err = 1;
    snooped = force_issue(victim, 1, OP_RU, home_line(victim, 'h7e100 + tb_line_t'(victim)));
    done_before = apb_done[victim];
    apb_first[victim] = 1;
    apb_q_addr[victim].push_back(12'h054);
    apb_q_data[victim].push_back(32'h0000_000a);
    apb_q_write[victim].push_back(1'b1);
    cycles(10);
    for (int k = 0; k < 8 && apb_done[victim] == done_before; k++) @(negedge clk);
    sock[victim].home.snoop_all_pct = 0;
    wait_done(request, 200, "reset_first_request_done: request of the first cycle");
    wait_done(snooped, 200, "reset_first_snoop_done: home read whose snoop came in the first cycle");
    cycles(answer_limit);

    // fabric inputs and APB in the first cycle
    check(first_cycle_at[victim] == release_edge[victim] && first_cycle_ready[victim] == 4'b1111,
          $sformatf(
          "reset_first_ready: bridge %0d inputs ready (request, snoop, response, data) %04b in cycle %0d, the first after the reset ended at %0d",
          victim, first_cycle_ready[victim], first_cycle_at[victim], release_edge[victim]));
    check(apb_done[victim] != done_before && apb_last_edge[victim] == release_edge[victim] &&
          apb_last_waits[victim] == 0 && !apb_last_err[victim], $sformatf(
          "reset_first_apb: bridge %0d APB write of the first cycle completed at %0d with %0d wait states, pslverr %0d (reset ended at %0d)",
          victim, apb_last_edge[victim], apb_last_waits[victim], apb_last_err[victim],
          release_edge[victim]));
    if (apb_res_data[victim].exists(done_before)) begin
      apb_res_data[victim].delete(done_before);
      apb_res_err[victim].delete(done_before);
      apb_res_waits[victim].delete(done_before);
    end
    rd(victim, 12'h054, v);
    check(v == 32'h0000_000a, $sformatf(
          "reset_first_apb_value: bridge %0d IRQ_MASK reads %08h after the write of 0000000a in the first cycle",
          victim, v));
    wr(victim, 12'h054, 32'h0000_001f);

    // request of the first cycle
    check(request.t_accept == release_edge[victim], $sformatf(
          "reset_first_request_accept: bridge %0d took the request of the first cycle at %0d (reset ended at %0d)",
          victim, request.t_accept, release_edge[victim]));
    check(request.done && request.outcome == OUT_ERR &&
          request.t_done - request.t_accept <= longint'(answer_limit), $sformatf(
          "reset_first_request_answer: ReadShared of line %0h accepted at %0d with CTRL.LINK_EN 0 ended with outcome %0d at %0d",
          request.line, request.t_accept, request.outcome, request.t_done));

    // snoop of the first cycle, against the empty filter
    check(first_cycle_snoop[victim] && first_snoop_answer[victim] == int'(R_SNPRESP_I) &&
          first_snoop_answer_at[victim] - first_cycle_at[victim] <= longint'(answer_limit), $sformatf(
          "reset_first_snoop: bridge %0d snoop of the first cycle (taken %0d, id %03h) answered %0d at %0d, SnpResp_I within %0d cycles expected",
          victim, first_cycle_snoop[victim], first_cycle_snoop_id[victim],
          first_snoop_answer[victim], first_snoop_answer_at[victim], answer_limit));
    check(snooped.outcome == OUT_OK, $sformatf(
          "reset_first_snoop_read: home read of line %0h ended with outcome %0d", snooped.line,
          snooped.outcome));

    // relink and traffic again
    sock[victim].bp_in = 20;
    sock[victim].bp_out = 20;
    enable_link(victim);
    wait_link(100);
    gen_on[0] = 1;
    gen_on[1] = 1;
    cycles(1500);
    gen_on[0] = 0;
    gen_on[1] = 0;
    wait_idle_bounded(30000, $sformatf("reset_first_cycle: traffic after the reset of bridge %0d",
                                       victim));
    check(count_sent(victim, L_RS, request.line, 0) == 0, $sformatf(
          "reset_first_request_sent: the ReadShared of line %0h answered ErrResp left on the link",
          request.line));
  end
  final_checks();
endtask

task automatic run_v_quiesce_test(output bit found);
  found = 1;
  case (test_name)
    "quiesce_port_window":
    fork
      test_quiesce_port_window();
    join
    "drain_relink_values":
    fork
      test_drain_relink_values();
    join
    "reset_first_cycle_ports":
    fork
      test_reset_first_cycle_ports();
    join
    default: found = 0;
  endcase
endtask
