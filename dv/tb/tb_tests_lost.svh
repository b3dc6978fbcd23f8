// Reads OVERFLOW and one cause counter so that each read samples no earlier than its stated
// cycle after the last flit, then again 1,000 cycles later. Every record is logged or counted
// lost once, and the log was never read.
task automatic lost_counts_check(string name, int records, bit [31:0] st0, bit [11:0] cause_addr,
                                 bit [31:0] cause0, longint t_last, int overflow_settled,
                                 int count_settled);
  bit [31:0] v;
  bit [31:0] st;
  bit [31:0] st_later;
  bit [31:0] cause;
  bit [31:0] cause_later;
  longint t_call;
  int latency;
  int logged;
  longint t_st;
  longint t_cause;

  // an idle read shows how many cycles a read takes to sample
  t_call = cycle;
  rd(0, 12'h054, v);
  latency = int'(apb_last_edge[0] - t_call);

  while (cycle + latency < t_last + overflow_settled) @(negedge clk);
  rd(0, 12'h040, st);
  t_st = apb_last_edge[0];
  while (cycle + latency < t_last + count_settled) @(negedge clk);
  rd(0, cause_addr, cause);
  t_cause = apb_last_edge[0];
  logged = 32 - int'(st0[5:0]);
  note($sformatf("%s: %0d records, ERR_LOG_STATUS %08h sampled %0d cycles after the last flit, cause counter %0d sampled %0d cycles after",
                 name, records, st, t_st - t_last, cause - cause0, t_cause - t_last));
  check(t_st - t_last >= overflow_settled && t_cause - t_last >= count_settled, $sformatf(
        "%s_read_time: reads sampled %0d and %0d cycles after the last flit, before %0d and %0d",
        name, t_st - t_last, t_cause - t_last, overflow_settled, count_settled));
  check(st[5:0] == 6'd32, $sformatf("%s_log_count: COUNT reads %0d, expected 32", name, st[5:0]));
  check(int'(st[31:16]) - int'(st0[31:16]) == records - logged, $sformatf(
        "%s_overflow: OVERFLOW rose by %0d for %0d records with room for %0d, expected %0d", name,
        int'(st[31:16]) - int'(st0[31:16]), records, logged, records - logged));
  check(int'(cause - cause0) >= logged && int'(cause - cause0) <= records, $sformatf(
        "%s_cause_count: the cause counter rose by %0d for %0d records", name, cause - cause0,
        records));

  cycles(1000);
  rd(0, 12'h040, st_later);
  rd(0, cause_addr, cause_later);
  check(st_later[31:16] == st[31:16] && cause_later == cause, $sformatf(
        "%s_settled: OVERFLOW %0d and cause counter %0d 1,000 cycles later, %0d and %0d at the stated cycles",
        name, st_later[31:16], cause_later - cause0, st[31:16], cause - cause0));
endtask

// Header flits from bridge 1 whose four full slots all fail their CRC, one flit a cycle, into
// a full error log. Each flit gives four bad header records.
task automatic test_lost_rx_flood();
  localparam int FLITS = 300;
  bit [31:0] st0;
  bit [31:0] bad0;
  bit sent[tb_flit_t];
  int seen;
  longint t0;
  longint t_last;
  wait_link(200);
  cycles(100);
  rd(0, 12'h040, st0);
  rd(0, 12'h084, bad0);

  for (int k = 0; k < FLITS; k++) begin
    tb_hdr h = new();
    tb_raw r;
    for (int i = 0; i < 4; i++) begin
      h.fmt[i] = 2'd1;
      h.full[i] = new_full(L_COMP, 8'(rnd()), 3'(rnd()), '0, 0);
      h.bad_slot[i] = 1;
    end
    r = link.dir[1].raw_hdr(h, 0, null);
    sent[r.flit] = 1;
    link.dir[1].raw_q.push_back(r);
  end

  // the last of them at the receiver's port
  seen = 0;
  t0 = cycle;
  t_last = 0;
  while (seen < FLITS && cycle - t0 < 4 * FLITS) begin
    @(negedge clk);
    if (link_rx_valid[0] && sent.exists(link_rx_flit[0])) begin
      seen++;
      t_last = cycle;
    end
  end
  check(seen == FLITS, $sformatf("lost_rx_flood: %0d of %0d bad flits reached bridge 0", seen,
                                 FLITS));
  check(t_last - t0 < 2 * FLITS, $sformatf("lost_rx_flood: the bad flits took %0d cycles",
                                           t_last - t0));
  lost_counts_check("lost_rx_flood", 4 * FLITS, st0, 12'h084, bad0, t_last, 8, 9);
  final_checks();
endtask

task automatic run_lost_test(output bit found);
  found = 1;
  case (test_name)
    "lost_rx_flood": test_lost_rx_flood();
    default: found = 0;
  endcase
endtask
