module tb_filter;
  import dcb_pkg::*;
  import dcb_filter_pkg::*;

  parameter int FILTER_SETS = 2048;
  parameter int PA_WIDTH = 52;
  parameter int SNOOP_DEPTH = SNOOP_TRACKER_DEPTH;
  localparam int SNOOP_FLOOR = SNOOP_DEPTH * SNOOP_BACKINV_FLOOR / SNOOP_TRACKER_DEPTH;
  localparam int LINE_W = PA_WIDTH - 6;
  localparam int SET_W = $clog2(FILTER_SETS);
  localparam int WAYS = 16;
  localparam int BANKS = FILTER_SETS / 256;

  // reference model of the filter: ways, states and round-robin pointer per set
  typedef struct {
    bit valid;
    longint unsigned tag;
    int state;
  } mway_t;

  mway_t model_ways[int][WAYS];
  int model_rr[int];
  bit model_pin[int][WAYS];

  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL %s (t=%0t)", what, $time);
    end
  endtask

  function automatic int set_of(input longint unsigned line);
    return int'(line % FILTER_SETS);
  endfunction

  function automatic longint unsigned tag_of(input longint unsigned line);
    return line / FILTER_SETS;
  endfunction

  function automatic void model_touch(input int set);
    if (!model_rr.exists(set)) begin
      model_rr[set] = 0;
      for (int w = 0; w < WAYS; w++) begin
        model_ways[set][w] = '{valid: 0, tag: 0, state: 0};
        model_pin[set][w] = 0;
      end
    end
  endfunction

  function automatic int model_find(input longint unsigned line);
    int set = set_of(line);
    model_touch(set);
    for (int w = 0; w < WAYS; w++) begin
      if (model_ways[set][w].valid && model_ways[set][w].tag == tag_of(line)) return w;
    end
    return -1;
  endfunction

  // allocate: returns way, victim line (or -1) through refs; -2 way means all pinned
  function automatic int model_alloc(input longint unsigned line, input int st,
                                     ref longint victim);
    int set = set_of(line);
    int w;
    victim = -1;
    model_touch(set);
    w = model_find(line);
    if (w >= 0) begin
      model_ways[set][w].state = st;
      return w;
    end
    for (int k = 0; k < WAYS; k++) begin
      if (!model_ways[set][k].valid) begin
        model_ways[set][k] = '{valid: 1, tag: tag_of(line), state: st};
        return k;
      end
    end
    for (int step = 0; step < WAYS; step++) begin
      int k = (model_rr[set] + step) % WAYS;
      if (!model_pin[set][k]) begin
        victim = longint'(model_ways[set][k].tag * FILTER_SETS + longint'(set));
        model_ways[set][k] = '{valid: 1, tag: tag_of(line), state: st};
        model_rr[set] = (k + 1) % WAYS;
        return k;
      end
    end
    return -2;
  endfunction

  // clock and dut
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  logic far_valid = 0, far_ready;
  far_req_t far = '0;
  logic far_res_valid;
  far_res_t far_res;
  set_idx_t pin_set;
  way_mask_t pin_ways;
  logic go_valid;
  in_idx_t go_entry;
  logic wake;
  logic fsnp_valid = 0, fsnp_ready;
  fab_snp_t fsnp = '0;
  logic cfl_req_valid, cfl_req_ready;
  cfl_req_t cfl_req;
  logic cfl_res_valid = 0;
  cfl_res_t cfl_res = '0;
  logic [SNOOP_DEPTH-1:0] cfl_freed;
  logic tx_valid, tx_ready;
  msg_hdr_t tx;
  logic lrsp_valid = 0, lrsp_ready;
  rx_msg_t lrsp = '0;
  logic ldat_valid = 0, ldat_ready;
  rx_dat_t ldat = '0;
  logic freq_valid, frsp_valid, fdat_valid;
  fab_req_t freq;
  fab_rsp_t frsp;
  fab_dat_t fdat;
  logic hrsp_valid = 0, hrsp_ready, hdat_ready;
  fab_rsp_t hrsp = '0;
  logic expire_valid = 0;
  snoop_idx_t expire_idx = '0;
  gen_t expire_count = '0;
  logic [SNOOP_DEPTH-1:0] timer_start, timed;
  gen_t [SNOOP_DEPTH-1:0] timer_count;
  logic lost;
  logic drain = 0, stale_clear = 0, sweep_start = 0, sweep_done, idle;
  logic err_valid;
  err_rec_t err;

  logic tx_hold = 1'b0;

  assign tx_ready = !tx_hold;
  assign cfl_req_ready = 1'b1;

  // Pins of the inbound tracker come from the model, registered as the tracker does. An entry
  // kept from a result pins the set and way that result names, compared on the whole set field.
  set_idx_t in_pin_set[$];
  way_idx_t in_pin_way[$];

  always @(posedge clk) begin
    pin_ways <= '0;
    if (model_pin.exists(int'(pin_set))) begin
      for (int w = 0; w < WAYS; w++) pin_ways[w] <= model_pin[int'(pin_set)][w];
    end
    foreach (in_pin_set[i]) if (in_pin_set[i] == pin_set) pin_ways[in_pin_way[i]] <= 1'b1;
  end

  dcb_filter #(
      .FILTER_SETS(FILTER_SETS),
      .LINE_W(LINE_W),
      .SNOOP_DEPTH(SNOOP_DEPTH),
      .SNOOP_FLOOR(SNOOP_FLOOR)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_far_valid(far_valid),
      .o_far_ready(far_ready),
      .i_far(far),
      .o_far_res_valid(far_res_valid),
      .o_far_res(far_res),
      .o_pin_set(pin_set),
      .i_pin_ways(pin_ways),
      .o_go_valid(go_valid),
      .o_go_entry(go_entry),
      .o_wake(wake),
      .i_fsnp_valid(fsnp_valid),
      .o_fsnp_ready(fsnp_ready),
      .i_fsnp(fsnp),
      .o_cfl_req_valid(cfl_req_valid),
      .i_cfl_req_ready(cfl_req_ready),
      .o_cfl_req(cfl_req),
      .i_cfl_res_valid(cfl_res_valid),
      .i_cfl_res(cfl_res),
      .o_cfl_freed(cfl_freed),
      .o_tx_snp_valid(tx_valid),
      .i_tx_snp_ready(tx_ready),
      .o_tx_snp(tx),
      .i_lrsp_valid(lrsp_valid),
      .o_lrsp_ready(lrsp_ready),
      .i_lrsp(lrsp),
      .i_ldat_valid(ldat_valid),
      .o_ldat_ready(ldat_ready),
      .i_ldat(ldat),
      .o_freq_valid(freq_valid),
      .i_freq_ready(1'b1),
      .o_freq(freq),
      .o_frsp_valid(frsp_valid),
      .i_frsp_ready(1'b1),
      .o_frsp(frsp),
      .o_fdat_valid(fdat_valid),
      .i_fdat_ready(1'b1),
      .o_fdat(fdat),
      .i_hrsp_valid(hrsp_valid),
      .o_hrsp_ready(hrsp_ready),
      .i_hrsp(hrsp),
      .i_hdat_valid(1'b0),
      .o_hdat_ready(hdat_ready),
      .i_hdat('0),
      .i_expire_valid(expire_valid),
      .i_expire_idx(expire_idx),
      .i_expire_count(expire_count),
      .o_timer_start(timer_start),
      .o_timer_count(timer_count),
      .o_timed(timed),
      .o_lost(lost),
      .i_drain(drain),
      .i_stale_clear(stale_clear),
      .i_sweep_start(sweep_start),
      .o_sweep_done(sweep_done),
      .o_idle(idle),
      .o_busy(),
      .i_log_closed(1'b0),
      .o_err_valid(err_valid),
      .o_err(err),
      .o_err_lost()
  );

  // monitors
  far_res_t res_q[$];
  msg_hdr_t snp_q[$];
  fab_req_t freq_q[$];
  fab_rsp_t frsp_q[$];
  fab_dat_t fdat_q[$];
  err_rec_t err_q[$];
  in_idx_t go_q[$];
  cfl_req_t cfl_q[$];
  bit auto_proceed = 1;
  bit cfl_manual = 0;
  cfl_res_t cfl_manual_res;
  longint go_cycle = 0;
  longint frsp_cycle = 0;
  longint fdat_cycle = 0;
  bit auto_home = 1;
  int n_freq = 0;
  longint hold_addr = -1;
  bit hold_seen = 0;
  bit freq_seen[longint];
  int lost_count = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (far_res_valid) res_q.push_back(far_res);
      if (tx_valid && tx_ready) snp_q.push_back(tx);
      if (freq_valid) begin
        freq_q.push_back(freq);
        freq_seen[longint'(freq.addr)] = 1;
        n_freq++;
      end
      if (frsp_valid) frsp_q.push_back(frsp);
      if (fdat_valid) fdat_q.push_back(fdat);
      if (err_valid) err_q.push_back(err);
      if (go_valid) begin
        go_q.push_back(go_entry);
        go_cycle = cycle;
      end
      if (frsp_valid) frsp_cycle = cycle;
      if (fdat_valid) fdat_cycle = cycle;
      if (cfl_req_valid && cfl_req_ready) cfl_q.push_back(cfl_req);
      if (lost) lost_count++;
    end
  end

  // containment stub: each timer keeps the count sent with its last start
  gen_t started_count[SNOOP_DEPTH];

  always @(posedge clk) begin
    for (int e = 0; e < SNOOP_DEPTH; e++) begin
      if (timer_start[e]) started_count[e] = timer_count[e];
    end
  end

  // One-shot timers for the cases that let them run. A start arms the timer, and its expiry or
  // the fall of timed disarms it, as in the containment unit.
  bit timer_armed[SNOOP_DEPTH];
  longint timer_armed_at[SNOOP_DEPTH];
  logic [SNOOP_DEPTH-1:0] timed_q = '0;

  always @(posedge clk) begin
    for (int e = 0; e < SNOOP_DEPTH; e++) begin
      if ((expire_valid && (int'(expire_idx) == e)) || (timed_q[e] && !timed[e])) begin
        timer_armed[e] = 0;
      end
      if (timer_start[e]) begin
        timer_armed[e] = 1;
        timer_armed_at[e] = cycle;
      end
    end
    timed_q <= timed;
  end

  task automatic expire(input int entry, input gen_t count);
    expire_valid = 1'b1;
    expire_idx = snoop_idx_t'(entry);
    expire_count = count;
    tick();
    expire_valid = 1'b0;
  endtask

  // one cycle of a running timer: the entry expires once its timer has run for the period
  int expiries = 0;

  task automatic timer_step(input int entry, input int period);
    if (timer_armed[entry] && (cycle - timer_armed_at[entry] >= longint'(period))) begin
      expiries++;
      expire(entry, started_count[entry]);
    end else begin
      tick();
    end
  endtask

  // A snoop held before it leaves until past its first expiry, and then never answered. The
  // kinds are a local-home snoop (0), a back-invalidation (1) and a snoop before read (2).
  task automatic unsent_expiry(input int kind, input bit hold_conflict, input longint unsigned line,
                               input int id, input string what);
    localparam int PERIOD = 64;
    far_res_t r;
    longint unsigned snooped;
    longint start;
    longint t_sent;
    longint t_answer;
    int entry;
    int guard;
    bit answered;
    bit sent_early;
    int n_snoop;
    msg_hdr_t sent;
    msg_hdr_t cancel;
    msg_hdr_t m;
    longint unsigned filler[2];
    int answered_fillers;

    // the line held E, then the snoop held at the conflict unit or the send queue
    snooped = line;
    if (kind == 1) begin
      for (int i = 0; i < WAYS; i++) begin
        far_read(1, 60, line + longint'(i + 1) * FILTER_SETS, {what, ": fill E"});
      end
      snooped = model_ways[set_of(line)][model_rr[set_of(line)]].tag * FILTER_SETS
                + longint'(set_of(line));
    end else begin
      far_read(1, 61, line, {what, ": read unique"});
    end
    // Two snoops fill the send buffer while the link takes none, so the snoop under test
    // stays in the tracker. Both are answered SnpResp_I once the buffer drains.
    if (!hold_conflict) begin
      for (int i = 0; i < 2; i++) begin
        filler[i] = longint'(FILTER_SETS) * longint'(20 + i) + 254;
        far_read(1, 64, filler[i], {what, ": read unique of a filler"});
      end
    end
    tick(5);
    cfl_q.delete();
    snp_q.delete();
    fdat_q.delete();
    frsp_q.delete();
    go_q.delete();
    freq_seen.delete();
    if (hold_conflict) auto_proceed = 0;
    else begin
      tx_hold = 1'b1;
      for (int i = 0; i < 2; i++) local_snoop(FSNP_UNIQUE, 142 + i, filler[i]);
      tick(12);
    end
    case (kind)
      0: local_snoop(FSNP_UNIQUE, id, line);
      1: far_read(0, 62, line + longint'(WAYS + 1) * FILTER_SETS, {what, ": evict the line"});
      default: far_read(0, 63, line, {what, ": read shared of the line"});
    endcase
    start = cycle;
    entry = -1;
    guard = 0;
    while (guard < 40 && entry < 0) begin
      tick();
      guard++;
      for (int e = 0; e < SNOOP_DEPTH; e++) begin
        if (!u_dut.u_snoop.free_vec[e] && longint'(u_dut.u_snoop.line_r[e]) == snooped) entry = e;
      end
    end
    check(entry >= 0, {"unsent_expiry_held: ", what});
    if (entry < 0) entry = 0;

    // first expiry while held, then release
    expiries = 0;
    guard = 0;
    while (expiries == 0 && guard < 2 * PERIOD) begin
      timer_step(entry, PERIOD);
      guard++;
    end
    repeat (PERIOD / 2) timer_step(entry, PERIOD);
    sent_early = (snp_q.size() != 0)
        || (u_dut.u_snoop.ent_r[entry].state == dcb_filter_snoop_pkg::ST_SENT);
    check(expiries == 1 && !sent_early, {"unsent_expiry_first: ", what});
    auto_proceed = 1;
    tx_hold = 1'b0;

    // the far socket never answers, and the home must be answered a whole timeout after the
    // snoop left and within one timeout and 48 cycles of it
    answered = 0;
    answered_fillers = 0;
    t_sent = -1;
    while (!answered && cycle - start < longint'(4 * PERIOD)) begin
      timer_step(entry, PERIOD);
      if (t_sent < 0)
        foreach (snp_q[i])
          if (snp_q[i].opcode != LOP_SNP_CANCEL && longint'(snp_q[i].addr) == snooped) t_sent = cycle;
      if (!hold_conflict && answered_fillers < 2) begin
        foreach (snp_q[i]) begin
          if (longint'(snp_q[i].addr) == filler[answered_fillers]) begin
            m = snp_q[i];
            snp_q.delete(i);
            answered_fillers++;
            send_rsp(LOP_SNP_RESP_I, m);
            break;
          end
        end
      end
      foreach (fdat_q[i]) begin
        if (kind == 0 && fdat_q[i].opcode == DAT_SNP_DATA_I && fdat_q[i].id == fab_id_t'(id)) begin
          answered = 1;
        end
        if (kind != 0 && fdat_q[i].opcode == DAT_WRITE_DATA) answered = 1;
      end
      foreach (frsp_q[i]) if (kind == 0 && frsp_q[i].id == fab_id_t'(id)) answered = 1;
    end
    t_answer = cycle;
    tick(20);
    check(answered && t_sent >= 0 && t_answer - t_sent >= longint'(PERIOD)
          && t_answer - t_sent <= longint'(PERIOD + 48), $sformatf(
          "unsent_expiry_answer: %s answered %0d %0d cycles after the snoop left (%0d after it was held), expiries %0d",
          what, answered, t_answer - t_sent, t_answer - start, expiries));
    if (kind == 0) begin
      check(fdat_q.size() == 1 && fdat_q[0].opcode == DAT_SNP_DATA_I && fdat_q[0].poison == 2'b11
            && fdat_q[0].data == '0, {"unsent_expiry_poison: ", what});
      foreach (frsp_q[i]) check(frsp_q[i].id != fab_id_t'(id), {"unsent_expiry_twice: ", what});
    end else begin
      check(freq_seen.exists(longint'(snooped)) && fdat_q.size() == 1
            && fdat_q[0].opcode == DAT_WRITE_DATA && fdat_q[0].poison == 2'b11,
            {"unsent_expiry_poison: ", what});
    end
    if (kind == 2) check(go_q.size() == 1 && go_q[0] == 63, {"unsent_expiry_read: ", what});

    // one snoop left, and the SnpCancel of it follows
    n_snoop = 0;
    cancel = '0;
    foreach (snp_q[i]) begin
      if (snp_q[i].opcode == LOP_SNP_CANCEL) cancel = snp_q[i];
      else if (longint'(snp_q[i].addr) == snooped) begin
        n_snoop++;
        sent = snp_q[i];
      end
    end
    check(n_snoop == 1 && cancel.opcode == LOP_SNP_CANCEL && cancel.tag == sent.tag
          && cancel.gen == sent.gen && lost_count == 1, $sformatf(
          "unsent_expiry_cancel: %s snoops %0d, lost %0d", what, n_snoop, lost_count));
    n_snoop = 0;
    foreach (err_q[i]) if (err_q[i].cause == ERR_TIMEOUT && int'(err_q[i].tag) == entry) n_snoop++;
    check(n_snoop == 2, $sformatf("unsent_expiry_log: %s timeouts logged %0d", what, n_snoop));
    if (cancel.opcode == LOP_SNP_CANCEL) send_rsp(LOP_SNP_CANCEL_ACK, cancel);
    tick(5);
    snp_q.delete();
    fdat_q.delete();
    frsp_q.delete();
    go_q.delete();
    err_q.delete();
    cfl_q.delete();
    lost_count = 0;
    if (kind == 0) model_ways[set_of(line)][model_find(line)].valid = 0;
    if (!hold_conflict) begin
      check(answered_fillers == 2, {"unsent_expiry_fillers: ", what});
      for (int i = 0; i < 2; i++) model_ways[set_of(filler[i])][model_find(filler[i])].valid = 0;
    end
  endtask

  // cycle each operation entered the lookup, for cases whose order the filter picks
  longint far_enter[int];
  longint update_enter[longint];
  longint lookup_enter[longint];
  longint sweep_enter[int];

  always @(posedge clk) begin
    if (rst_n) begin
      if (far_valid && far_ready) far_enter[int'(far.entry)] = cycle;
      if (u_dut.snp_issue && u_dut.snp_op.update) update_enter[longint'(u_dut.snp_op.addr)] = cycle;
      if (u_dut.snp_issue && !u_dut.snp_op.update) lookup_enter[longint'(u_dut.snp_op.addr)] = cycle;
      if (u_dut.sweep_issue) sweep_enter[int'(u_dut.sweep_set_r)] = cycle;
    end
  end

  // conflict stub: every lookup proceeds two cycles later
    always @(posedge clk) begin
    cfl_req_t r;
    cfl_res_valid <= 1'b0;
    if (cfl_manual) begin
      cfl_res_valid <= 1'b1;
      cfl_res <= cfl_manual_res;
      cfl_manual = 0;
    end else if (auto_proceed && cfl_q.size() > 0) begin
      r = cfl_q.pop_front();
      cfl_res_valid <= 1'b1;
      cfl_res <= '{entry: r.entry, outcome: CRES_PROCEED, join_entry: '0, keep_grant: 1'b0};
    end
  end

  // home stub: every WriteBack gets CompDBID, except one held back on request
  always @(posedge clk) begin
    fab_req_t r;
    int k;
    hrsp_valid <= 1'b0;
    k = -1;
    foreach (freq_q[i]) begin
      if (longint'(freq_q[i].addr) == hold_addr) hold_seen = 1;
      else if (k < 0) k = i;
    end
    if (auto_home && k >= 0) begin
      r = freq_q[k];
      freq_q.delete(k);
      hrsp_valid <= 1'b1;
      hrsp <= '{opcode: FRSP_COMP_DBID, id: r.id, idx: 10'h155};
    end
  end

  task automatic tick(input int n = 1);
    repeat (n) @(posedge clk);
    #1;
  endtask

  task automatic far_op(input far_op_e op, input int entry, input longint unsigned line);
    far_valid = 1'b1;
    far = '{op: op, entry: in_idx_t'(entry), addr: line_addr_t'(line)};
    do @(posedge clk); while (!far_ready);
    #1;
    far_valid = 1'b0;
  endtask

  task automatic wait_res(output far_res_t r);
    int guard = 0;
    while (res_q.size() == 0 && guard < 50) begin
      tick();
      guard++;
    end
    if (res_q.size() == 0) r = '{outcome: FRES_RETRY, entry: '1, set: '1, way: '1};
    else r = res_q.pop_front();
  endtask

  task automatic wait_q_snp(output msg_hdr_t m, output bit ok);
    int guard = 0;
    while (snp_q.size() == 0 && guard < 60) begin
      tick();
      guard++;
    end
    ok = snp_q.size() > 0;
    if (ok) m = snp_q.pop_front();
    else m = '0;
  endtask

  task automatic send_rsp(input link_op_e op, input msg_hdr_t snp);
    lrsp_valid = 1'b1;
    lrsp = '{hdr: '{opcode: op, shared: 1'b0, tag: snp.tag, gen: snp.gen, addr: '0}, flit_num: 16'd7};
    do @(posedge clk); while (!lrsp_ready);
    #1;
    lrsp_valid = 1'b0;
  endtask

  task automatic send_dat(input dat_op_e op, input msg_hdr_t snp, input logic [511:0] data);
    ldat_valid = 1'b1;
    ldat = '{hdr: '{opcode: op, tag: snp.tag, gen: snp.gen, poison: 2'b00}, flit_num: 16'd9, data: data};
    do @(posedge clk); while (!ldat_ready);
    #1;
    ldat_valid = 1'b0;
  endtask

  task automatic local_snoop(input fab_snp_op_e op, input int id, input longint unsigned line);
    fsnp_valid = 1'b1;
    fsnp = '{opcode: op, id: fab_id_t'(id), addr: line_addr_t'(line)};
    do @(posedge clk); while (!fsnp_ready);
    #1;
    fsnp_valid = 1'b0;
  endtask

  // far read checked against the model; returns the result
  task automatic far_read(input bit unique_read, input int entry, input longint unsigned line,
                          input string what);
    far_res_t r;
    longint victim;
    int w;
    int prev;
    int set = set_of(line);
    model_touch(set);
    prev = model_find(line);
    far_op(unique_read ? FOP_READ_UNIQUE : FOP_READ_SHARED, entry, line);
    wait_res(r);
    if (prev >= 0 && (unique_read || model_ways[set][prev].state == 2)) begin
      check(r.outcome == FRES_SNOOP && int'(r.way) == prev, {what, ": snoop before read"});
      model_ways[set][prev].state = unique_read ? 2 : 1;
    end else if (prev >= 0) begin
      check(r.outcome == FRES_GO && int'(r.way) == prev, {what, ": hit S"});
    end else begin
      w = model_alloc(line, unique_read ? 2 : 1, victim);
      if (w == -2) check(r.outcome == FRES_RETRY, {what, ": all pinned"});
      else check(r.outcome == FRES_GO && int'(r.way) == w && int'(r.set) == set,
                 $sformatf("%s: allocate way %0d got %0d/%0d", what, w, r.outcome, r.way));
    end
  endtask

  // lines whose back-invalidation the far socket has not answered yet
  bit model_inval[longint];

  // expected result of a far operation on the model, which it then updates
  function automatic void model_far(input far_op_e op, input longint unsigned line,
                                    output far_outcome_e outcome, output int way);
    int set = set_of(line);
    int w;
    longint victim;
    model_touch(set);
    w = model_find(line);
    way = w;
    case (op)
      FOP_WRITE_CHECK: begin
        outcome = (w >= 0 && model_ways[set][w].state == 2) ? FRES_HELD_E : FRES_NOT_E;
      end
      FOP_REMOVE: begin
        outcome = FRES_REMOVED;
        if (w >= 0) model_ways[set][w].valid = 0;
      end
      default: begin
        int grant = (op == FOP_READ_UNIQUE) ? 2 : 1;
        if (w >= 0 && grant == 1 && model_ways[set][w].state == 1) begin
          outcome = FRES_GO;
        end else if (w >= 0) begin
          outcome = FRES_SNOOP;
          model_ways[set][w].state = grant;
        end else if (model_inval.exists(longint'(line))) begin
          outcome = FRES_RETRY;
        end else begin
          way = model_alloc(line, grant, victim);
          outcome = (way == -2) ? FRES_RETRY : FRES_GO;
          if (victim >= 0) model_inval[victim] = 1;
        end
      end
    endcase
  endfunction

  // far operations issued back to back, each result checked in lookup order
  task automatic far_stream(input far_op_e ops[], input longint unsigned lines[], input int entry,
                            input string what);
    far_res_t r;
    far_outcome_e outcome;
    int way;
    res_q.delete();
    far_valid = 1'b1;
    foreach (ops[i]) begin
      far = '{op: ops[i], entry: in_idx_t'(entry + i), addr: line_addr_t'(lines[i])};
      do @(posedge clk); while (!far_ready);
      #1;
    end
    far_valid = 1'b0;
    foreach (ops[i]) begin
      model_far(ops[i], lines[i], outcome, way);
      wait_res(r);
      check(r.entry == in_idx_t'(entry + i) && r.outcome == outcome
            && (way < 0 || outcome == FRES_RETRY || int'(r.way) == way),
            $sformatf("%s: operation %0d outcome %0d way %0d, expected %0d way %0d", what, i,
                      r.outcome, r.way, outcome, way));
    end
  endtask

  // answer every snoop the filter sends with SnpResp_I
  task automatic drain_snoops();
    msg_hdr_t m;
    bit ok;
    do begin
      wait_q_snp(m, ok);
      if (ok) send_rsp(LOP_SNP_RESP_I, m);
    end while (ok);
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    tick(3);
    rst_n = 1'b1;
    model_ways.delete();
    model_rr.delete();
    model_pin.delete();
    in_pin_set.delete();
    in_pin_way.delete();
  endtask

  // ReadUnique, then a ReadShared that snoops the line held E
  task automatic snoop_before_read(input int entry, input longint unsigned line,
                                   output msg_hdr_t m, output bit ok);
    far_read(1, entry, line, "read unique");
    far_read(0, entry + 1, line, "read shared of a line held E");
    wait_q_snp(m, ok);
    check(ok && m.opcode == LOP_SNP_UNIQUE, "SnpUnique before the read");
  endtask

  // snoop before read that expires once and is sent again
  task automatic expire_snoop_before_read(input int entry, input longint unsigned line,
                                          output msg_hdr_t m, output msg_hdr_t resent,
                                          output msg_hdr_t cancel, output bit ok);
    far_read(1, entry, line, "read unique before late data");
    far_read(0, entry + 1, line, "snoop before read for late data");
    wait_q_snp(m, ok);
    expire(int'(m.tag), started_count[int'(m.tag)]);
    wait_q_snp(resent, ok);
    wait_q_snp(cancel, ok);
  endtask

  // fill a set, then evict a line of it while the conflict stub answers no lookup
  task automatic hold_back_invalidation(input bit unique_read, input int entry, input longint base,
                                        input int evicting_tag, output longint victim);
    string held = unique_read ? "E" : "S";
    for (int i = 0; i < 16; i++)
      far_read(unique_read, entry, base + longint'(i + 1) * FILTER_SETS, {"fill ", held});
    tick(5);
    auto_proceed = 0;
    far_read(unique_read, entry + 1, base + longint'(evicting_tag) * FILTER_SETS,
             {"evict a line held ", held});
    tick(4);
    check(cfl_q.size() == 1 && cfl_q[0].kind == CK_BACK_INVAL,
          {"held-", held, " back-invalidation waits"});
    victim = longint'(cfl_q[0].addr);
  endtask

  // second lookup proceeds past a held back-invalidation
  function automatic void proceed_second_lookup();
    if (cfl_q.size() == 2) begin
      cfl_manual_res = '{entry: cfl_q[1].entry, outcome: CRES_PROCEED, join_entry: '0,
                         keep_grant: 1'b0};
      cfl_manual = 1;
      cfl_q.delete(1);
    end
  endfunction

  // the back-invalidation of a victim leaves and is answered SnpResp_I
  task automatic answer_back_invalidation(input longint victim, input string what);
    msg_hdr_t m;
    bit ok;
    wait_q_snp(m, ok);
    check(ok && m.opcode == LOP_SNP_UNIQUE && longint'(m.addr) == victim, what);
    if (ok) send_rsp(LOP_SNP_RESP_I, m);
    tick(15);
  endtask

  task automatic snoop_past_back_invalidation(input int id, input longint victim,
                                              output msg_hdr_t m, output bit ok);
    local_snoop(FSNP_UNIQUE, id, victim);
    tick(4);
    check(cfl_q.size() == 2, "local-home snoop takes its lookup behind the back-invalidation");
    proceed_second_lookup();
    wait_q_snp(m, ok);
    check(ok && m.opcode == LOP_SNP_UNIQUE && longint'(m.addr) == victim,
          "snoop of the held-E victim sent to the far socket");
  endtask

  // local-home snoop whose lookup joins a snoop before read
  task automatic snoop_joins(input fab_snp_op_e op, input int id, input longint unsigned line,
                             input snoop_idx_t joined);
    local_snoop(op, id, line);
    tick(4);
    check(cfl_q.size() == 1, "local-home snoop takes its lookup");
    if (cfl_q.size() > 0) begin
      cfl_manual_res = '{entry: cfl_q[0].entry, outcome: CRES_JOIN,
                         join_entry: joined, keep_grant: 1'b0};
      cfl_manual = 1;
      void'(cfl_q.pop_front());
    end
  endtask

  // home answers a held WriteBack with Comp
  task automatic answer_held_write(input longint line);
    foreach (freq_q[i]) begin
      if (longint'(freq_q[i].addr) == line) begin
        hrsp <= '{opcode: FRSP_COMP, id: freq_q[i].id, idx: '0};
        hrsp_valid <= 1'b1;
        freq_q.delete(i);
        break;
      end
    end
  endtask

  task automatic start_sweep();
    drain = 1'b1;
    sweep_start = 1'b1;
    tick();
    sweep_start = 1'b0;
  endtask

  // answers of an entry's earlier snoop applied in the cycle a local-home snoop takes the entry
  int stale_at_alloc = 0;

  always @(posedge clk) begin
    if (rst_n && (u_dut.u_snoop.lrsp_ack || u_dut.u_snoop.lrsp_late) && u_dut.u_snoop.fsnp_fire
        && (u_dut.u_snoop.lrsp_idx == u_dut.u_snoop.high_idx)) begin
      stale_at_alloc++;
    end
  end

  // SnpUnique of a line held E that expires and is sent again, with the SnpCancel of the first
  task automatic resent_snoop(input int id, input longint unsigned line, output int entry,
                              output msg_hdr_t first, output msg_hdr_t resent,
                              output msg_hdr_t cancel);
    bit ok;
    local_snoop(FSNP_UNIQUE, id, line);
    wait_q_snp(first, ok);
    entry = int'(first.tag);
    expire(entry, started_count[entry]);
    wait_q_snp(resent, ok);
    wait_q_snp(cancel, ok);
    check(ok && resent.tag == first.tag && resent.gen != first.gen
          && cancel.opcode == LOP_SNP_CANCEL && cancel.gen == first.gen,
          "snoop sent again and its first send cancelled");
  endtask

  // the entry has answered the home with the far data and is free again
  task automatic entry_freed(input int entry, input int id, input logic [511:0] data,
                             input longint unsigned line);
    tick(20);
    check(fdat_q.size() == 1 && fdat_q[0].opcode == DAT_SNP_DATA_I && fdat_q[0].id == fab_id_t'(id)
          && fdat_q[0].data == data && fdat_q[0].poison == 0 && frsp_q.size() == 0
          && u_dut.u_snoop.free_vec[entry], "far data answered and the entry freed");
    fdat_q.delete();
    err_q.delete();
    model_ways[set_of(line)][model_find(line)].valid = 0;
  endtask

  // A stale answer is judged a cycle after it is taken and applied a cycle later, so the
  // snoop offered a cycle after the answer is taken is allocated as the answer is applied.
  task automatic stale_meets_allocation(input link_op_e op, input msg_hdr_t stale, input int id,
                                        input longint unsigned line, input int entry,
                                        output msg_hdr_t m);
    bit ok;
    stale_at_alloc = 0;
    send_rsp(op, stale);
    tick();
    local_snoop(FSNP_SHARED, id, line);
    wait_q_snp(m, ok);
    check(ok && m.opcode == LOP_SNP_SHARED && int'(m.tag) == entry && stale_at_alloc == 1,
          "stale answer applied as a local-home snoop takes the same entry");
  endtask

  // Expiry offsets count from the cycle a far answer is applied to the table, which is the
  // cycle after the answer is judged in the tracker's input register.
  int watch_answer = -1;
  int watch_expiry = -1;
  longint answer_at = -1;
  longint expiry_at = -1;
  bit late_applied = 0;
  bit late_send_room = 0;

  always @(posedge clk) begin
    if (rst_n && (watch_answer >= 0)) begin
      if (answer_at < 0 && ((u_dut.u_snoop.u_link.lrsp_valid_r
                             && (int'(u_dut.u_snoop.u_link.rsp_idx) == watch_answer))
                            || (u_dut.u_snoop.u_link.ldat_valid_r
                                && (int'(u_dut.u_snoop.u_link.dat_idx) == watch_answer)))) begin
        answer_at = cycle;
      end
      if (u_dut.u_snoop.i_expire_valid && (int'(u_dut.u_snoop.i_expire_idx) == watch_expiry)) begin
        expiry_at = cycle;
      end
      if (u_dut.u_snoop.u_link.o_dat_late && (int'(u_dut.u_snoop.u_link.o_dat_idx) == watch_answer))
      begin
        late_applied   = 1;
        late_send_room = u_dut.u_snoop.u_link.tx_room
            && (u_dut.u_snoop.ent_r[watch_answer].state == dcb_filter_snoop_pkg::ST_SEND);
      end
    end
  end

  // a far answer of one entry, and an expiry of the same or another entry at the offset given
  task automatic answer_at_expiry(input bit with_data, input link_op_e op, input msg_hdr_t to,
                                  input logic [511:0] data, input int expiring, input int offset,
                                  input string what);
    int answer_wait;
    int expiry_wait;
    gen_t count;
    count = started_count[expiring];
    answer_wait = (offset < -1) ? -offset - 1 : 0;
    expiry_wait = (offset < -1) ? 0 : offset + 1;
    watch_answer = int'(to.tag);
    watch_expiry = expiring;
    answer_at = -1;
    expiry_at = -1;
    late_applied = 0;
    fork
      begin
        tick(answer_wait);
        if (with_data) send_dat(DAT_SNP_DATA_I, to, data);
        else send_rsp(op, to);
      end
      begin
        tick(expiry_wait);
        expire(expiring, count);
      end
    join
    tick(2);
    check(answer_at >= 0 && expiry_at >= 0 && (expiry_at - answer_at - 1 == longint'(offset)),
          $sformatf("%s: expiry %0d cycles from the answer's cycle", what,
                    expiry_at - answer_at - 1));
    watch_answer = -1;
    watch_expiry = -1;
  endtask

  // timeout records of one entry and generation
  function automatic int timeouts(input int entry, input gen_t gen);
    int n = 0;
    foreach (err_q[i]) begin
      if (err_q[i].cause == ERR_TIMEOUT && int'(err_q[i].tag) == entry && err_q[i].gen == gen) n++;
    end
    return n;
  endfunction

  // the home's one answer: dataless, poisoned data or the far data
  function automatic bit home_answer(input int id, input bit poisoned, input bit with_data,
                                     input logic [511:0] data);
    if (poisoned) begin
      return frsp_q.size() == 0 && fdat_q.size() == 1 && fdat_q[0].opcode == DAT_SNP_DATA_I
          && fdat_q[0].id == fab_id_t'(id) && fdat_q[0].poison == 2'b11 && fdat_q[0].data == '0;
    end
    if (with_data) begin
      return frsp_q.size() == 0 && fdat_q.size() == 1 && fdat_q[0].opcode == DAT_SNP_DATA_I
          && fdat_q[0].id == fab_id_t'(id) && fdat_q[0].poison == 2'b00 && fdat_q[0].data == data;
    end
    return fdat_q.size() == 0 && frsp_q.size() == 1 && frsp_q[0].opcode == FRSP_SNP_RESP_I
        && frsp_q[0].id == fab_id_t'(id);
  endfunction

  // the home's answer, link state, SnpCancels and timeout records after an expiry
  task automatic check_expiry_result(input int id, input bit poisoned, input bit with_data,
                                     input logic [511:0] data, input int entry, input gen_t gen,
                                     input bit second, input string what);
    check(home_answer(id, poisoned, with_data, data), {what, ": home answer"});
    check(lost_count == int'(second), {what, ": link state"});
    check(cancels_are(entry, int'(second), gen), {what, ": SnpCancels"});
    check(timeouts(entry, gen) == int'(second), {what, ": timeout records"});
  endtask

  // SnpCancels sent since the last check, each answered by its SnpCancelAck
  function automatic bit cancels_are(input int entry, input int n, input gen_t gen);
    int found = 0;
    foreach (snp_q[i]) begin
      if (snp_q[i].opcode == LOP_SNP_CANCEL && int'(snp_q[i].tag) == entry && snp_q[i].gen == gen)
        found++;
    end
    return (snp_q.size() == n) && (found == n);
  endfunction

  task automatic answer_cancels();
    while (snp_q.size() > 0) begin
      if (snp_q[0].opcode == LOP_SNP_CANCEL) send_rsp(LOP_SNP_CANCEL_ACK, snp_q[0]);
      void'(snp_q.pop_front());
    end
  endtask

  // the entry frees once its answers are done and its snoops are acknowledged
  task automatic settle_resent(input int entry, input bit first_open, input msg_hdr_t cancel,
                               input longint unsigned line, input string what);
    answer_cancels();
    if (first_open) send_rsp(LOP_SNP_CANCEL_ACK, cancel);
    tick(20);
    check(u_dut.u_snoop.free_vec[entry] && !timed[entry], {what, ": entry freed"});
    frsp_q.delete();
    fdat_q.delete();
    err_q.delete();
    snp_q.delete();
    lost_count = 0;
    model_ways[set_of(line)][model_find(line)].valid = 0;
  endtask

  // The resent SnpUnique of a line held E is answered SnpResp_I and kept, while the resent
  // snoop's timer expires. The first send's late SnpResp_I releases the answer good, and its
  // SnpCancelAck without that answer releases it lost. An expiry from the release's cycle on is
  // ignored, and an earlier one is a second expiry. A SnpCancelAck after a good release changes
  // nothing.
  task automatic kept_release_expiry(input bit first_answered, input int offset, input int id,
                                     input longint unsigned line);
    int entry;
    msg_hdr_t first;
    msg_hdr_t resent;
    msg_hdr_t cancel;
    bit second;
    string what;
    what = $sformatf("kept answer released %s, expiry at %0d", first_answered ? "good" : "lost",
                     offset);
    second = offset < 0;
    far_read(1, 120, line, {what, ": read unique"});
    resent_snoop(id, line, entry, first, resent, cancel);
    send_rsp(LOP_SNP_RESP_I, resent);
    tick(10);
    check(frsp_q.size() == 0 && fdat_q.size() == 0, {what, ": dataless answer kept"});
    err_q.delete();
    lost_count = 0;
    if (first_answered) answer_at_expiry(0, LOP_SNP_RESP_I, first, '0, entry, offset, what);
    else answer_at_expiry(0, LOP_SNP_CANCEL_ACK, cancel, '0, entry, offset, what);
    tick(20);
    check_expiry_result(id, second || !first_answered, 0, '0, entry, resent.gen, second, what);
    if (first_answered) begin
      answer_cancels();
      frsp_q.delete();
      fdat_q.delete();
      send_rsp(LOP_SNP_CANCEL_ACK, cancel);
      tick(20);
      check(frsp_q.size() == 0 && fdat_q.size() == 0 && lost_count == int'(second)
            && !u_dut.u_snoop.stale_r[entry][first.gen],
            {what, ": SnpCancelAck after the release changes nothing"});
    end
    settle_resent(entry, 0, cancel, line, what);
  endtask

  // Both dataless answers of a resent SnpUnique of a line held E, the first send's late one
  // and the resent one, in either order and gap cycles apart. The home gets SnpResp_I as soon as
  // both are in, and the SnpCancelAck of the first send, held until later, changes nothing.
  task automatic late_dataless_answers(input bit late_first, input int gap, input int id,
                                       input longint unsigned line);
    int entry;
    msg_hdr_t first;
    msg_hdr_t resent;
    msg_hdr_t cancel;
    longint second_sent;
    string what;
    what = $sformatf("late dataless answer %s the resent one, %0d cycles apart",
                     late_first ? "before" : "after", gap);
    far_read(1, 123, line, {what, ": read unique"});
    resent_snoop(id, line, entry, first, resent, cancel);
    lost_count = 0;
    err_q.delete();
    send_rsp(LOP_SNP_RESP_I, late_first ? first : resent);
    tick(gap - 1);
    check(frsp_q.size() == 0 && fdat_q.size() == 0, {what, ": no answer after the first one"});
    send_rsp(LOP_SNP_RESP_I, late_first ? resent : first);
    second_sent = cycle;
    tick(15);
    check(home_answer(id, 0, 0, '0) && frsp_cycle - second_sent <= 15,
          {what, ": home answered SnpResp_I within 15 cycles of both answers"});
    check(lost_count == 0 && timeouts(entry, resent.gen) == 0, {what, ": link kept up"});
    frsp_q.delete();
    tick(40);
    send_rsp(LOP_SNP_CANCEL_ACK, cancel);
    tick(20);
    check(frsp_q.size() == 0 && fdat_q.size() == 0 && lost_count == 0
          && u_dut.u_snoop.free_vec[entry] && !u_dut.u_snoop.stale_r[entry][first.gen]
          && !u_dut.u_snoop.ent_r[entry].first_lost,
          {what, ": SnpCancelAck changes nothing"});
    settle_resent(entry, 0, cancel, line, what);
  endtask

  // The resent snoop's dataless answer is kept while its timer expires. The timer runs on while
  // the answer is kept, so every expiry here is a second expiry.
  task automatic kept_take_expiry(input int offset, input int id, input longint unsigned line);
    int entry;
    msg_hdr_t first;
    msg_hdr_t resent;
    msg_hdr_t cancel;
    string what;
    what = $sformatf("dataless answer kept, expiry at %0d", offset);
    far_read(1, 121, line, {what, ": read unique"});
    resent_snoop(id, line, entry, first, resent, cancel);
    err_q.delete();
    lost_count = 0;
    answer_at_expiry(0, LOP_SNP_RESP_I, resent, '0, entry, offset, what);
    tick(20);
    check_expiry_result(id, 1, 0, '0, entry, resent.gen, 1, what);
    settle_resent(entry, 1, cancel, line, what);
  endtask

  // Late data of the first send arrives after the resent snoop has left, while the resent
  // snoop's timer expires. The data answers the home unless the expiry comes first, and any
  // expiry ends the wait for the resent snoop and takes the link down.
  task automatic late_data_expiry(input int offset, input int id, input longint unsigned line,
                                  input logic [511:0] data);
    int entry;
    msg_hdr_t first;
    msg_hdr_t resent;
    msg_hdr_t cancel;
    string what;
    what = $sformatf("late data after the resend, expiry at %0d", offset);
    far_read(1, 122, line, {what, ": read unique"});
    resent_snoop(id, line, entry, first, resent, cancel);
    err_q.delete();
    lost_count = 0;
    answer_at_expiry(1, LOP_SNP_RESP_I, first, data, entry, offset, what);
    tick(20);
    check_expiry_result(id, offset < 0, 1, data, entry, resent.gen, 1, what);
    settle_resent(entry, 1, cancel, line, what);
  endtask

  // Late data of the first send is applied as the held send queue frees for the resent snoop,
  // and the resent snoop's timer expires in that cycle. The resent snoop is never sent, and the
  // data ends the entry's wait. The send queue frees in the cycle the data is applied (0) or a
  // cycle later (1).
  task automatic late_data_unsent(input int release_offset, input int id,
                                  input longint unsigned line, input longint unsigned other_line,
                                  input logic [511:0] data);
    int entry;
    int n_resent;
    int n_timeouts;
    msg_hdr_t first;
    msg_hdr_t held;
    gen_t count;
    string what;
    what = $sformatf("late data before the resend leaves, send queue free at %0d", release_offset);
    far_read(1, 123, line, {what, ": read unique"});
    far_read(1, 124, other_line, {what, ": read unique of a second line"});
    snp_q.delete();
    tx_hold = 1'b1;
    local_snoop(FSNP_UNIQUE, id, line);
    for (int t = 0; t < 60 && !tx_valid; t++) tick();
    first = tx;
    entry = int'(first.tag);
    local_snoop(FSNP_UNIQUE, id + 1, other_line);
    for (int t = 0; t < 60 && u_dut.u_snoop.u_link.tx_room; t++) tick();
    check(tx_valid && first.opcode == LOP_SNP_UNIQUE && !u_dut.u_snoop.u_link.tx_room,
          {what, ": send queue held full"});
    expire(entry, started_count[entry]);
    tick(3);
    check(u_dut.u_snoop.ent_r[entry].state == dcb_filter_snoop_pkg::ST_SEND,
          {what, ": snoop due to be sent again"});
    err_q.delete();
    lost_count = 0;
    frsp_q.delete();
    fdat_q.delete();
    count = started_count[entry];
    watch_answer = entry;
    watch_expiry = entry;
    late_applied = 0;
    send_dat(DAT_SNP_DATA_I, first, data);
    fork
      begin
        tick(release_offset);
        tx_hold = 1'b0;
      end
      expire(entry, count);
    join
    tick(2);
    check(late_applied && (late_send_room == (release_offset == 0)),
          {what, ": send queue room in the cycle the data is applied"});
    watch_answer = -1;
    watch_expiry = -1;
    tick(20);
    n_resent = 0;
    foreach (snp_q[i]) begin
      if (int'(snp_q[i].tag) == entry && snp_q[i].opcode == LOP_SNP_UNIQUE
          && snp_q[i].gen != first.gen) n_resent++;
    end
    check(n_resent == 0, {what, ": resent snoop not sent"});
    check(home_answer(id, 0, 1, data), {what, ": home answer"});
    n_timeouts = 0;
    foreach (err_q[i]) if (err_q[i].cause == ERR_TIMEOUT && int'(err_q[i].tag) == entry) n_timeouts++;
    check(lost_count == 0 && n_timeouts == 0, {what, ": link up and no timeout"});
    foreach (snp_q[i]) begin
      if (snp_q[i].opcode == LOP_SNP_UNIQUE && longint'(snp_q[i].addr) == other_line)
        held = snp_q[i];
    end
    answer_cancels();
    send_rsp(LOP_SNP_RESP_I, held);
    tick(20);
    check(u_dut.u_snoop.free_vec[entry] && !timed[entry] && frsp_q.size() == 1
          && frsp_q[0].id == fab_id_t'(id + 1), {what, ": entries freed"});
    frsp_q.delete();
    fdat_q.delete();
    err_q.delete();
    snp_q.delete();
    model_ways[set_of(line)][model_find(line)].valid = 0;
    model_ways[set_of(other_line)][model_find(other_line)].valid = 0;
  endtask

  // A local-home snoop joined to a sent back-invalidation expires around the far data that
  // answers it. An expiry from the cycle the data is applied on is ignored, and an earlier one
  // restarts its timer with a timeout record.
  task automatic joined_answer_expiry(input int offset, input int id, input longint unsigned line,
                                      input logic [511:0] data);
    msg_hdr_t m;
    bit ok;
    int joiner;
    int n;
    string what;
    what = $sformatf("joined snoop answered, expiry at %0d", offset);
    far_read(1, 125, line, {what, ": evict a line held E"});
    wait_q_snp(m, ok);
    check(ok && m.opcode == LOP_SNP_UNIQUE, {what, ": back-invalidation sent"});
    local_snoop(FSNP_UNIQUE, id, longint'(m.addr));
    tick(12);
    joiner = int'(u_dut.u_snoop.ent_r[m.tag].joiner);
    check(snp_q.size() == 0 && u_dut.u_snoop.ent_r[m.tag].has_joiner
          && u_dut.u_snoop.ent_r[joiner].state == dcb_filter_snoop_pkg::ST_JOINED,
          {what, ": snoop joined"});
    err_q.delete();
    lost_count = 0;
    n = n_freq;
    answer_at_expiry(1, LOP_SNP_RESP_I, m, data, joiner, offset, what);
    tick(20);
    check(home_answer(id, 0, 1, data) && n_freq == n, {what, ": joined snoop answered with the data"});
    check(lost_count == 0 && snp_q.size() == 0, {what, ": link up and no SnpCancel"});
    check(err_q.size() == int'(offset < 0) && (err_q.size() == 0 || (err_q[0].cause == ERR_TIMEOUT
          && int'(err_q[0].tag) == joiner)), {what, ": timeout records"});
    check(u_dut.u_snoop.free_vec[joiner] && u_dut.u_snoop.free_vec[m.tag], {what, ": entries freed"});
    frsp_q.delete();
    fdat_q.delete();
    err_q.delete();
  endtask

  initial begin
    far_res_t r;
    msg_hdr_t m;
    bit ok;
    longint base;
    longint line;
    longint victim;
    int n;
    int start;
    int e_count;
    int entry;
    gen_t old_count;
    msg_hdr_t resent;
    msg_hdr_t cancel;
    longint reused_line;
    int gaps[] = '{1, 2, 3, 7, 20};
    longint probe;

    $display("tb_filter: FILTER_SETS %0d PA_WIDTH %0d SNOOP_DEPTH %0d", FILTER_SETS, PA_WIDTH,
             SNOOP_DEPTH);
    rst_n = 1'b0;
    tick(3);
    @(negedge clk);
    rst_n = 1'b1;

    // first cycle after reset
    far_valid = 1'b1;
    far = '{op: FOP_READ_SHARED, entry: 8'd1, addr: line_addr_t'(5)};
    #1;
    check(far_ready, "far request accepted in the first cycle after reset");
    @(posedge clk);
    #1;
    far_valid = 1'b0;
    model_touch(5);
    void'(model_alloc(5, 1, victim));
    wait_res(r);
    check(r.outcome == FRES_GO && r.way == 0, "first read after reset allocates way 0");

    // sustained allocation across banks
    base = longint'(FILTER_SETS) * 3 + 16;
    n = 64;
    start = int'(cycle);
    far_valid = 1'b1;
    for (int i = 0; i < n; i++) begin
      far = '{op: FOP_READ_UNIQUE, entry: in_idx_t'(i), addr: line_addr_t'(base + i)};
      do @(posedge clk); while (!far_ready);
      #1;
    end
    far_valid = 1'b0;
    // one bank cannot take a lookup and a write in one cycle
    if (BANKS > 1) begin
      check(int'(cycle) - start == n, $sformatf("64 allocations in %0d cycles", int'(cycle) - start));
    end
    $display("tb_filter: %0d far allocations across banks took %0d cycles", n, int'(cycle) - start);
    tick(4);
    for (int i = 0; i < n; i++) begin
      void'(model_alloc(base + i, 2, victim));
      r = res_q.pop_front();
      check(r.outcome == FRES_GO && int'(r.entry) == i && int'(r.way) == model_find(base + i),
            "streamed allocation result");
    end

    // bank conflicts and read-through: one set, back to back
    base = longint'(FILTER_SETS) * 7 + 3;
    for (int i = 0; i < 6; i++) begin
      far_read(i % 2, 10 + i, base + longint'(i) * FILTER_SETS, "same set");
    end
    far_op(FOP_READ_UNIQUE, 20, base + 100 * FILTER_SETS);
    far_op(FOP_READ_SHARED, 21, base + 100 * FILTER_SETS);
    far_op(FOP_WRITE_CHECK, 22, base + 100 * FILTER_SETS);
    tick(4);
    r = res_q.pop_front();
    void'(model_alloc(base + 100 * FILTER_SETS, 2, victim));
    check(r.outcome == FRES_GO, "read unique allocates");
    r = res_q.pop_front();
    check(r.outcome == FRES_SNOOP, "read shared right behind it sees E through the queue");
    model_ways[set_of(base)][model_find(base + 100 * FILTER_SETS)].state = 1;
    r = res_q.pop_front();
    check(r.outcome == FRES_NOT_E, "write check sees the downgrade to S through the queue");
    drain_snoops();
    tick(10);

    // fill a set, then every new read evicts
    base = 9;
    for (int i = 0; i < 16; i++) far_read(0, 30, base + longint'(i + 1) * FILTER_SETS, "fill");
    for (int i = 0; i < 4; i++) begin
      longint expect_victim;
      line = base + longint'(40 + i) * FILTER_SETS;
      void'(model_find(line));
      begin
        longint tmp;
        mway_t saved[WAYS];
        int saved_rr;
        saved = model_ways[set_of(line)];
        saved_rr = model_rr[set_of(line)];
        void'(model_alloc(line, 1, tmp));
        expect_victim = tmp;
        model_ways[set_of(line)] = saved;
        model_rr[set_of(line)] = saved_rr;
      end
      far_read(0, 31, line, "evicting read");
      wait_q_snp(m, ok);
      check(ok && m.opcode == LOP_SNP_UNIQUE && longint'(m.addr) == expect_victim,
            $sformatf("back-invalidation of the victim %0d got %0d", expect_victim, m.addr));
      if (ok) send_rsp(LOP_SNP_RESP_I, m);
    end
    tick(10);

    // pinned ways are never victims, and all pinned waits
    model_touch(set_of(base));
    for (int w = 0; w < WAYS; w++) model_pin[set_of(base)][w] = (w != 11);
    line = base + longint'(60) * FILTER_SETS;
    far_read(0, 32, line, "pinned set");
    check(model_find(line) == 11, "only unpinned way taken");
    wait_q_snp(m, ok);
    if (ok) send_rsp(LOP_SNP_RESP_I, m);
    for (int w = 0; w < WAYS; w++) model_pin[set_of(base)][w] = 1;
    line = base + longint'(61) * FILTER_SETS;
    far_read(0, 33, line, "fully pinned set");
    for (int w = 0; w < WAYS; w++) model_pin[set_of(base)][w] = 0;
    tick(10);

    // snoop before read: ReadUnique of a line held S, far returns dirty data
    go_q.delete();
    line = 77;
    far_read(0, 40, line, "read shared");
    far_read(1, 41, line, "read unique of a line held S");
    wait_q_snp(m, ok);
    check(ok && m.opcode == LOP_SNP_UNIQUE && longint'(m.addr) == line, "SnpUnique before the read");
    tick(2);
    if (ok) send_dat(DAT_SNP_DATA_I, m, {16{32'hcafe_0001}});
    tick(20);
    check(err_q.size() == 1 && err_q[0].cause == ERR_ILLEGAL_SNOOP_RESULT,
          "data for a line held S is an illegal snoop result");
    err_q.delete();
    if (ok) send_rsp(LOP_SNP_RESP_I, m);
    tick(10);
    check(go_q.size() == 1 && go_q[0] == 41, "read released after the snoop");
    go_q.delete();

    line = 78;
    snoop_before_read(42, line, m, ok);
    if (ok) send_dat(DAT_SNP_DATA_I, m, {16{32'h1234_5678}});
    tick(20);
    check(fdat_q.size() == 1 && fdat_q[0].opcode == DAT_WRITE_DATA && fdat_q[0].id == 10'h155
          && fdat_q[0].data == {16{32'h1234_5678}} && fdat_q[0].poison == 0,
          "dirty snoop data written to the home");
    check(go_q.size() == 1 && go_q[0] == 43, "read released after the write");
    fdat_q.delete();
    go_q.delete();

    // local-home snoops: miss, then hit with a shared result
    line = longint'(FILTER_SETS) * 300 + 45;
    check(model_find(line) < 0, "model: snooped line absent");
    local_snoop(FSNP_SHARED, 100, line);
    tick(12);
    check(frsp_q.size() == 1 && frsp_q[0].opcode == FRSP_SNP_RESP_I && frsp_q[0].id == 100,
          "missing snoop answered SnpResp_I");
    frsp_q.delete();
    line = longint'(FILTER_SETS) * 5 + 200;
    far_read(1, 44, line, "read unique for a snoop");
    local_snoop(FSNP_SHARED, 101, line);
    wait_q_snp(m, ok);
    check(ok && m.opcode == LOP_SNP_SHARED && longint'(m.addr) == line, "hit forwarded as SnpShared");
    if (ok) send_rsp(LOP_SNP_RESP_S, m);
    tick(15);
    check(frsp_q.size() == 1 && frsp_q[0].opcode == FRSP_SNP_RESP_S && frsp_q[0].id == 101,
          "far S result answered to the home");
    frsp_q.delete();
    far_op(FOP_WRITE_CHECK, 45, line);
    wait_res(r);
    check(r.outcome == FRES_NOT_E, "line left in S after the snoop");
    model_ways[set_of(line)][model_find(line)].state = 1;

    // An expiry of the entry's previous snoop that arrives after the entry is taken again is
    // dropped, and the first expiry of the new snoop sends it again.
    reused_line = longint'(FILTER_SETS) * 6 + 201;
    far_read(1, 47, reused_line, "read unique for a reused snoop entry");
    local_snoop(FSNP_SHARED, 104, reused_line);
    wait_q_snp(m, ok);
    entry = int'(m.tag);
    old_count = started_count[entry];
    if (ok) send_rsp(LOP_SNP_RESP_S, m);
    tick(15);
    check(frsp_q.size() == 1 && frsp_q[0].opcode == FRSP_SNP_RESP_S && frsp_q[0].id == 104,
          "first snoop of the entry answered");
    frsp_q.delete();
    model_ways[set_of(reused_line)][model_find(reused_line)].state = 1;
    local_snoop(FSNP_UNIQUE, 105, reused_line);
    expire(entry, old_count);
    wait_q_snp(m, ok);
    check(ok && m.opcode == LOP_SNP_UNIQUE && int'(m.tag) == entry,
          "second snoop takes the same entry");
    tick(5);
    check(started_count[entry] != old_count, "second snoop timed with a new count");
    expire(entry, started_count[entry]);
    wait_q_snp(resent, ok);
    check(ok && resent.opcode == LOP_SNP_UNIQUE && resent.tag == m.tag && resent.gen != m.gen,
          "first expiry of the second snoop sends it again");
    if (ok) send_rsp(LOP_SNP_RESP_I, resent);
    tick(15);
    check(frsp_q.size() == 1 && frsp_q[0].opcode == FRSP_SNP_RESP_I && frsp_q[0].id == 105
          && fdat_q.size() == 0, "resent snoop answered SnpResp_I");
    check(snp_q.size() == 1 && snp_q[0].opcode == LOP_SNP_CANCEL && snp_q[0].tag == m.tag
          && snp_q[0].gen == m.gen, "SnpCancel of the first send follows the resend");
    if (snp_q.size() > 0) send_rsp(LOP_SNP_CANCEL_ACK, snp_q.pop_front());
    check(err_q.size() == 1 && err_q[0].cause == ERR_TIMEOUT && err_q[0].gen == m.gen,
          "one timeout logged");
    frsp_q.delete();
    err_q.delete();
    model_ways[set_of(reused_line)][model_find(reused_line)].valid = 0;

    // the link goes down at the second expiry, not the first
    probe = longint'(FILTER_SETS) * 7 + 211;
    far_read(1, 48, probe, "read unique before a lost snoop");
    local_snoop(FSNP_UNIQUE, 106, probe);
    wait_q_snp(m, ok);
    entry = int'(m.tag);
    check(ok && timed[entry], "snoop timed while it waits for the far socket");
    lost_count = 0;
    expire(entry, started_count[entry]);
    wait_q_snp(resent, ok);
    check(ok && resent.gen != m.gen, "first expiry sends the snoop again");
    tick(10);
    check(lost_count == 0, "link kept up at the first expiry");
    expire(entry, started_count[entry]);
    tick(15);
    check(lost_count == 1, "link taken down at the second expiry");
    check(fdat_q.size() == 1 && fdat_q[0].opcode == DAT_SNP_DATA_I && fdat_q[0].id == 106
          && fdat_q[0].poison == 2'b11 && fdat_q[0].data == '0, "lost line held E answered poisoned");
    while (snp_q.size() > 0) send_rsp(LOP_SNP_CANCEL_ACK, snp_q.pop_front());
    tick(5);
    fdat_q.delete();
    err_q.delete();
    model_ways[set_of(probe)][model_find(probe)].valid = 0;

    // a kept dataless answer whose first snoop is acknowledged without data answers poisoned
    probe = longint'(FILTER_SETS) * 7 + 212;
    far_read(1, 49, probe, "read unique before a kept answer");
    local_snoop(FSNP_UNIQUE, 107, probe);
    wait_q_snp(m, ok);
    entry = int'(m.tag);
    lost_count = 0;
    expire(entry, started_count[entry]);
    wait_q_snp(resent, ok);
    wait_q_snp(cancel, ok);
    check(ok && cancel.opcode == LOP_SNP_CANCEL && cancel.gen == m.gen, "SnpCancel of the first snoop");
    send_rsp(LOP_SNP_RESP_I, resent);
    tick(15);
    check(frsp_q.size() == 0 && fdat_q.size() == 0, "dataless answer of a line held E kept");
    send_rsp(LOP_SNP_CANCEL_ACK, cancel);
    tick(15);
    check(frsp_q.size() == 0 && fdat_q.size() == 1 && fdat_q[0].opcode == DAT_SNP_DATA_I
          && fdat_q[0].id == 107 && fdat_q[0].poison == 2'b11 && fdat_q[0].data == '0,
          "kept answer acknowledged without data answers poisoned");
    check(lost_count == 0, "link kept up for a kept answer");
    fdat_q.delete();
    err_q.delete();
    model_ways[set_of(probe)][model_find(probe)].valid = 0;

    // A SnpCancelAck of an entry's previous snoop, taken as a local-home snoop allocates the
    // entry, leaves the new snoop's dataless answer unpoisoned. The previous snoop was freed
    // after its kept answer and the first send's late data.
    probe = longint'(FILTER_SETS) * 7 + 217;
    reused_line = longint'(FILTER_SETS) * 7 + 218;
    far_read(1, 65, probe, "read unique before an entry is reused");
    far_read(1, 66, reused_line, "read unique for the snoop that reuses the entry");
    resent_snoop(111, probe, entry, m, resent, cancel);
    send_rsp(LOP_SNP_RESP_I, resent);
    send_dat(DAT_SNP_DATA_I, m, {16{32'h1a7e_0001}});
    entry_freed(entry, 111, {16{32'h1a7e_0001}}, probe);
    stale_meets_allocation(LOP_SNP_CANCEL_ACK, cancel, 112, reused_line, entry, m);
    send_rsp(LOP_SNP_RESP_I, m);
    tick(15);
    check(frsp_q.size() == 1 && frsp_q[0].opcode == FRSP_SNP_RESP_I && frsp_q[0].id == 112
          && fdat_q.size() == 0, "reused entry's dataless answer passed on unpoisoned");
    frsp_q.delete();
    fdat_q.delete();
    err_q.delete();
    model_ways[set_of(reused_line)][model_find(reused_line)].valid = 0;

    // A late SnpResp of an entry's previous snoop, taken as a local-home snoop allocates the
    // entry, does not mark the new snoop's first send answered. A kept answer of the new snoop
    // whose first send is then acknowledged without an answer still goes out poisoned.
    probe = longint'(FILTER_SETS) * 7 + 219;
    reused_line = longint'(FILTER_SETS) * 7 + 220;
    far_read(1, 67, probe, "read unique before an entry is reused");
    far_read(1, 68, reused_line, "read unique for the snoop that reuses the entry");
    resent_snoop(113, probe, entry, m, resent, cancel);
    send_dat(DAT_SNP_DATA_I, resent, {16{32'h1a7e_0002}});
    entry_freed(entry, 113, {16{32'h1a7e_0002}}, probe);
    stale_meets_allocation(LOP_SNP_RESP_I, m, 114, reused_line, entry, m);
    send_rsp(LOP_SNP_CANCEL_ACK, cancel);
    expire(entry, started_count[entry]);
    wait_q_snp(resent, ok);
    wait_q_snp(cancel, ok);
    check(ok && resent.tag == m.tag && cancel.opcode == LOP_SNP_CANCEL && cancel.gen == m.gen,
          "reused entry's snoop sent again and its first send cancelled");
    send_rsp(LOP_SNP_RESP_I, resent);
    tick(15);
    check(frsp_q.size() == 0 && fdat_q.size() == 0, "reused entry's dataless answer kept");
    send_rsp(LOP_SNP_CANCEL_ACK, cancel);
    tick(15);
    check(frsp_q.size() == 0 && fdat_q.size() == 1 && fdat_q[0].opcode == DAT_SNP_DATA_I
          && fdat_q[0].id == 114 && fdat_q[0].poison == 2'b11 && fdat_q[0].data == '0,
          "reused entry's kept answer acknowledged without data answers poisoned");
    fdat_q.delete();
    err_q.delete();
    model_ways[set_of(reused_line)][model_find(reused_line)].valid = 0;

    // both dataless answers of a resent snoop, in either order, before its SnpCancelAck
    foreach (gaps[i]) begin
      late_dataless_answers(1, gaps[i], 170 + i, longint'(FILTER_SETS) * (46 + i) + 222);
      late_dataless_answers(0, gaps[i], 175 + i, longint'(FILTER_SETS) * (51 + i) + 222);
    end

    // A SnpCancelAck taken as a local-home snoop allocates the entry freed by a late dataless
    // answer leaves the new snoop's dataless answer unpoisoned.
    probe = longint'(FILTER_SETS) * 7 + 223;
    reused_line = longint'(FILTER_SETS) * 7 + 224;
    far_read(1, 69, probe, "read unique before a late release");
    far_read(1, 70, reused_line, "read unique for the snoop that reuses the entry");
    resent_snoop(115, probe, entry, m, resent, cancel);
    send_rsp(LOP_SNP_RESP_I, resent);
    send_rsp(LOP_SNP_RESP_I, m);
    tick(20);
    check(frsp_q.size() == 1 && frsp_q[0].opcode == FRSP_SNP_RESP_I && frsp_q[0].id == 115
          && fdat_q.size() == 0 && u_dut.u_snoop.free_vec[entry],
          "late dataless answer releases the kept answer and frees the entry");
    frsp_q.delete();
    err_q.delete();
    model_ways[set_of(probe)][model_find(probe)].valid = 0;
    stale_meets_allocation(LOP_SNP_CANCEL_ACK, cancel, 116, reused_line, entry, m);
    send_rsp(LOP_SNP_RESP_I, m);
    tick(15);
    check(frsp_q.size() == 1 && frsp_q[0].opcode == FRSP_SNP_RESP_I && frsp_q[0].id == 116
          && fdat_q.size() == 0, "entry reused at a late release's SnpCancelAck answers unpoisoned");
    frsp_q.delete();
    fdat_q.delete();
    err_q.delete();
    model_ways[set_of(reused_line)][model_find(reused_line)].valid = 0;

    // expiries of the resent snoop around its answers and the first send's answers
    for (int k = -2; k <= 2; k++) begin
      kept_release_expiry(1, k, 130 + k, longint'(FILTER_SETS) * (22 + k) + 222);
      kept_release_expiry(0, k, 135 + k, longint'(FILTER_SETS) * (27 + k) + 222);
      kept_take_expiry(k, 140 + k, longint'(FILTER_SETS) * (32 + k) + 222);
      late_data_expiry(k, 145 + k, longint'(FILTER_SETS) * (37 + k) + 222,
                       {16{32'h1a7e_0a00 + 32'(k + 2)}});
    end
    late_data_unsent(0, 150, longint'(FILTER_SETS) * 40 + 222, longint'(FILTER_SETS) * 41 + 222,
                     {16{32'h1a7e_0b00}});
    late_data_unsent(1, 152, longint'(FILTER_SETS) * 42 + 222, longint'(FILTER_SETS) * 43 + 222,
                     {16{32'h1a7e_0b01}});

    // expiries of a joined snoop around the far data that answers it
    base = 245;
    model_touch(int'(base));
    n = 0;
    for (int w = 0; w < WAYS; w++) n += int'(model_ways[int'(base)][w].valid);
    check(n == 0 && snp_q.size() == 0, "set empty and no snoop left before the joined snoops");
    for (int i = 0; i < 16; i++) far_read(1, 125, base + longint'(i + 1) * FILTER_SETS, "fill E");
    for (int k = -2; k <= 1; k++) begin
      joined_answer_expiry(k, 160 + k, base + longint'(90 + k) * FILTER_SETS,
                           {16{32'h1a7e_0c00 + 32'(k + 2)}});
    end

    // the timer stops at the far data, so an expiry while the write waits does nothing
    go_q.delete();
    probe = longint'(FILTER_SETS) * 7 + 213;
    far_read(1, 52, probe, "read unique before a held write");
    far_read(0, 53, probe, "read shared of a line held E");
    wait_q_snp(m, ok);
    entry = int'(m.tag);
    hold_addr = probe;
    hold_seen = 0;
    if (ok) send_dat(DAT_SNP_DATA_I, m, {16{32'h7e57_0001}});
    tick(10);
    check(hold_seen && !timed[entry], "timer stopped once the far data is decoded");
    lost_count = 0;
    expire(entry, started_count[entry]);
    tick(10);
    check(lost_count == 0 && err_q.size() == 0 && snp_q.size() == 0,
          "expiry after the far data neither resends nor takes the link down");
    hold_addr = -1;
    tick(20);
    check(go_q.size() == 1 && go_q[0] == 53, "read released after the held write");
    go_q.delete();
    fdat_q.delete();

    // a local-home snoop joins a snoop before read that holds late data, while it writes
    probe = longint'(FILTER_SETS) * 7 + 214;
    expire_snoop_before_read(54, probe, m, resent, cancel, ok);
    entry = int'(m.tag);
    hold_addr = probe;
    hold_seen = 0;
    send_dat(DAT_SNP_DATA_I, m, {16{32'h5ca1_ab1e}});
    tick(10);
    check(hold_seen, "late data of the first snoop written to the home");
    send_rsp(LOP_SNP_CANCEL_ACK, cancel);
    fdat_q.delete();
    local_snoop(FSNP_SHARED, 108, probe);
    tick(15);
    check(snp_q.size() == 0 && fdat_q.size() == 1 && fdat_q[0].opcode == DAT_SNP_DATA_I
          && fdat_q[0].id == 108 && fdat_q[0].data == {16{32'h5ca1_ab1e}},
          "snoop joined to late data answered with it");
    send_rsp(LOP_SNP_RESP_I, resent);
    hold_addr = -1;
    tick(20);
    check(go_q.size() == 1 && go_q[0] == 55, "read released after the late write");
    go_q.delete();
    fdat_q.delete();
    err_q.delete();

    // a local-home snoop joins a late entry after its write, before the resent snoop's answer
    probe = longint'(FILTER_SETS) * 7 + 215;
    expire_snoop_before_read(56, probe, m, resent, cancel, ok);
    entry = int'(m.tag);
    send_dat(DAT_SNP_DATA_I, m, {16{32'h5ca1_ab1f}});
    send_rsp(LOP_SNP_CANCEL_ACK, cancel);
    tick(20);
    check(go_q.size() == 1 && go_q[0] == 57, "read released after the late write");
    frsp_q.delete();
    local_snoop(FSNP_SHARED, 109, probe);
    tick(15);
    check(snp_q.size() == 0 && frsp_q.size() == 1 && frsp_q[0].opcode == FRSP_SNP_RESP_I
          && frsp_q[0].id == 109, "snoop of a late entry after its write answered SnpResp_I");
    send_rsp(LOP_SNP_RESP_I, resent);
    tick(10);
    check(!timed[entry] && err_q.size() == 2, "late entry ends at the resent snoop's answer");
    go_q.delete();
    fdat_q.delete();
    frsp_q.delete();
    err_q.delete();

    // snoop data answers the home ahead of the filter update
    probe = longint'(FILTER_SETS) * 7 + 216;
    far_read(1, 58, probe, "read unique before snoop data");
    local_snoop(FSNP_UNIQUE, 110, probe);
    wait_q_snp(m, ok);
    update_enter.delete();
    fdat_q.delete();
    if (ok) send_dat(DAT_SNP_DATA_I, m, {16{32'h0da7_a001}});
    tick(20);
    check(fdat_q.size() == 1 && fdat_q[0].id == 110 && fdat_q[0].data == {16{32'h0da7_a001}}
          && update_enter.exists(probe) && fdat_cycle <= update_enter[probe],
          "snoop data answered ahead of the filter update");
    far_op(FOP_WRITE_CHECK, 59, probe);
    wait_res(r);
    check(r.outcome == FRES_NOT_E, "line removed after the snoop data");
    model_ways[set_of(probe)][model_find(probe)].valid = 0;
    fdat_q.delete();

    // SnpResp_S to a SnpUnique is illegal
    local_snoop(FSNP_UNIQUE, 102, line);
    wait_q_snp(m, ok);
    if (ok) send_rsp(LOP_SNP_RESP_S, m);
    tick(5);
    check(err_q.size() == 1 && err_q[0].cause == ERR_ILLEGAL_SNOOP_RESULT && err_q[0].tag == m.tag,
          "S after SnpUnique is an illegal snoop result");
    err_q.delete();
    if (ok) send_rsp(LOP_SNP_RESP_I, m);
    tick(15);
    check(frsp_q.size() == 1 && frsp_q[0].opcode == FRSP_SNP_RESP_I, "snoop answered after the legal result");
    frsp_q.delete();
    check(model_find(line) >= 0, "model holds the line before the removal");
    far_op(FOP_WRITE_CHECK, 46, line);
    wait_res(r);
    check(r.outcome == FRES_NOT_E, "line removed by SnpUnique");
    model_ways[set_of(line)][model_find(line)].valid = 0;

    // a local-home snoop joins a back-invalidation and takes its data
    base = 11;
    for (int i = 0; i < 16; i++) far_read(1, 50, base + longint'(i + 1) * FILTER_SETS, "fill E");
    line = base + longint'(90) * FILTER_SETS;
    far_read(0, 51, line, "evict an E line");
    wait_q_snp(m, ok);
    check(ok && m.opcode == LOP_SNP_UNIQUE, "back-invalidation sent");
    local_snoop(FSNP_UNIQUE, 103, longint'(m.addr));
    tick(12);
    check(snp_q.size() == 0, "joined snoop sends nothing to the far socket");
    if (ok) send_dat(DAT_SNP_DATA_I, m, {16{32'h0bad_f00d}});
    tick(15);
    check(fdat_q.size() == 1 && fdat_q[0].opcode == DAT_SNP_DATA_I && fdat_q[0].id == 103
          && fdat_q[0].data == {16{32'h0bad_f00d}}, "joined snoop answered with the far data");
    check(freq_q.size() == 0 && hrsp_valid == 0, "back-invalidation skipped its write");
    fdat_q.delete();

    // a read unique right behind a read that evicts another line of its set
    base = 15;
    for (int i = 0; i < 16; i++) far_read(0, 80, base + longint'(i + 1) * FILTER_SETS, "fill S");
    go_q.delete();
    line = base + longint'(2) * FILTER_SETS;
    victim = base + longint'(1) * FILTER_SETS;
    far_valid = 1'b1;
    far = '{op: FOP_READ_SHARED, entry: 8'd81, addr: line_addr_t'(base + longint'(95) * FILTER_SETS)};
    do @(posedge clk); while (!far_ready);
    #1;
    far = '{op: FOP_READ_UNIQUE, entry: 8'd82, addr: line_addr_t'(line)};
    do @(posedge clk); while (!far_ready);
    #1;
    far_valid = 1'b0;
    wait_res(r);
    check(r.outcome == FRES_GO && r.entry == 81, "evicting read allocates");
    wait_res(r);
    check(r.outcome == FRES_SNOOP && r.entry == 82, "read unique behind it snoops before the read");
    n = 0;
    for (int i = 0; i < 2; i++) begin
      wait_q_snp(m, ok);
      if (ok && longint'(m.addr) == victim) n += 1;
      if (ok && longint'(m.addr) == line) n += 2;
      tick(5);
      check(go_q.size() == 0, "read held while a snoop is outstanding");
      if (ok) send_rsp(LOP_SNP_RESP_I, m);
    end
    check(n == 3, "back-invalidation and snoop before read both sent");
    tick(10);
    check(go_q.size() == 1 && go_q[0] == 82, "read released after its snoop");
    go_q.delete();
    void'(model_alloc(base + longint'(95) * FILTER_SETS, 1, victim));
    model_ways[set_of(line)][model_find(line)].state = 2;

    // a local-home snoop meets a snoop before read whose write is at the home
    line = longint'(FILTER_SETS) * 9 + 61;
    snoop_before_read(83, line, m, ok);
    hold_addr = line;
    hold_seen = 0;
    if (ok) send_dat(DAT_SNP_DATA_I, m, {16{32'hd00d_0002}});
    tick(10);
    check(hold_seen, "far data goes to the home as a WriteBack");
    auto_proceed = 0;
    fdat_q.delete();
    snoop_joins(FSNP_SHARED, 107, line, snoop_idx_t'(m.tag));
    tick(15);
    check(snp_q.size() == 0, "joined snoop sends nothing to the far socket");
    check(fdat_q.size() == 1 && fdat_q[0].opcode == DAT_SNP_DATA_I && fdat_q[0].id == 107
          && fdat_q[0].data == {16{32'hd00d_0002}}, "joined snoop answered with the far data");
    check(go_q.size() == 0, "read waits for the home to answer the write");
    answer_held_write(line);
    hold_addr = -1;
    tick(10);
    check(go_q.size() == 1 && go_q[0] == 84 && go_cycle > fdat_cycle,
          "read released after the joined snoop and the write");
    go_q.delete();
    fdat_q.delete();
    auto_proceed = 1;

    // a local-home snoop joins in the cycle the snoop before read ends without data
    line = longint'(FILTER_SETS) * 9 + 62;
    snoop_before_read(85, line, m, ok);
    auto_proceed = 0;
    frsp_q.delete();
    snoop_joins(FSNP_UNIQUE, 108, line, snoop_idx_t'(m.tag));
    @(posedge clk);
    #1;
    lrsp_valid = 1'b1;
    lrsp = '{hdr: '{opcode: LOP_SNP_RESP_I, shared: 1'b0, tag: m.tag, gen: m.gen, addr: '0}, flit_num: 16'd13};
    #1;
    check(cfl_res_valid && lrsp_ready, "join result and snoop result in one cycle");
    @(posedge clk);
    #1;
    lrsp_valid = 1'b0;
    tick(15);
    check(snp_q.size() == 0, "joined snoop sends nothing to the far socket");
    check(frsp_q.size() == 1 && frsp_q[0].opcode == FRSP_SNP_RESP_I && frsp_q[0].id == 108,
          "joined snoop answered SnpResp_I");
    check(go_q.size() == 1 && go_q[0] == 86 && go_cycle >= frsp_cycle,
          "read released once the joined snoop is answered");
    go_q.delete();
    frsp_q.delete();
    auto_proceed = 1;

    // far WriteBack of a victim whose back-invalidation still waits on its lookup is taken
    base = 13;
    for (int i = 0; i < 16; i++) far_read(1, 70, base + longint'(i + 1) * FILTER_SETS, "fill E");
    tick(5);
    check(cfl_q.size() == 0, "no lookup left before the race");
    auto_proceed = 0;
    line = base + longint'(91) * FILTER_SETS;
    far_read(0, 71, line, "evict during a far WriteBack");
    tick(4);
    check(cfl_q.size() == 1 && cfl_q[0].kind == CK_BACK_INVAL, "back-invalidation waits on its lookup");
    victim = longint'(cfl_q[0].addr);
    n = n_freq;
    far_op(FOP_WRITE_CHECK, 72, victim);
    wait_res(r);
    check(r.outcome == FRES_HELD_E, "far WriteBack taken while the back-invalidation waits");
    auto_proceed = 1;
    answer_back_invalidation(victim, "back-invalidation sent after the WriteBack");
    check(n_freq == n, "back-invalidation answered I writes nothing");

    // far WriteBack that arrives after the back-invalidation was sent is stale
    line = base + longint'(92) * FILTER_SETS;
    far_read(0, 73, line, "evict before a far WriteBack");
    wait_q_snp(m, ok);
    check(ok && m.opcode == LOP_SNP_UNIQUE, "back-invalidation sent");
    far_op(FOP_WRITE_CHECK, 74, longint'(m.addr));
    wait_res(r);
    check(r.outcome == FRES_NOT_E, "far WriteBack behind a sent back-invalidation answered Comp");
    fdat_q.delete();
    n = n_freq;
    if (ok) send_dat(DAT_SNP_DATA_I, m, {16{32'h5eed_0001}});
    tick(20);
    check(n_freq == n + 1 && fdat_q.size() == 1 && fdat_q[0].opcode == DAT_WRITE_DATA
          && fdat_q[0].data == {16{32'h5eed_0001}} && fdat_q[0].poison == 0,
          "far data written once by the back-invalidation");
    fdat_q.delete();

    // a local-home snoop meets a held-E victim whose back-invalidation waits on a far WriteBack
    hold_back_invalidation(1, 76, 130, 93, victim);
    far_op(FOP_WRITE_CHECK, 78, victim);
    wait_res(r);
    check(r.outcome == FRES_HELD_E, "far WriteBack of the held-E victim taken");
    n = n_freq;
    fdat_q.delete();
    snoop_past_back_invalidation(109, victim, m, ok);
    if (ok) send_dat(DAT_SNP_DATA_I, m, {16{32'hfeed_0003}});
    tick(15);
    check(fdat_q.size() == 1 && fdat_q[0].opcode == DAT_SNP_DATA_I && fdat_q[0].id == 109
          && fdat_q[0].data == {16{32'hfeed_0003}}, "snoop answered with the WriteBack data");
    fdat_q.delete();
    auto_proceed = 1;
    answer_back_invalidation(victim, "back-invalidation sent after the snoop");
    check(n_freq == n && snp_q.size() == 0, "back-invalidation answered I writes nothing");

    // the back-invalidation passes its lookup while that snoop is still out, and waits for it
    hold_back_invalidation(1, 82, 132, 95, victim);
    fdat_q.delete();
    snoop_past_back_invalidation(111, victim, m, ok);
    auto_proceed = 1;
    tick(30);
    check(cfl_q.size() == 0 && snp_q.size() == 0,
          "back-invalidation past its lookup holds its snoop while the first is out");
    if (ok) send_dat(DAT_SNP_DATA_I, m, {16{32'hfeed_0004}});
    tick(15);
    check(fdat_q.size() == 1 && fdat_q[0].opcode == DAT_SNP_DATA_I && fdat_q[0].id == 111,
          "first snoop answered with the far data");
    fdat_q.delete();
    answer_back_invalidation(victim, "back-invalidation sent once the first snoop has ended");
    check(snp_q.size() == 0, "one snoop of the line at a time");

    // far WriteBack of a victim held S while its back-invalidation waits is not taken
    hold_back_invalidation(0, 79, 131, 94, victim);
    n = n_freq;
    far_op(FOP_WRITE_CHECK, 81, victim);
    wait_res(r);
    check(r.outcome == FRES_NOT_E, "far WriteBack of a victim held S answered Comp");

    // a local-home snoop of that victim waits until the back-invalidation can be joined
    frsp_q.delete();
    local_snoop(FSNP_UNIQUE, 110, victim);
    tick(4);
    proceed_second_lookup();
    tick(20);
    check(snp_q.size() == 0 && frsp_q.size() == 0, "snoop of a held-S victim waits");
    auto_proceed = 1;
    answer_back_invalidation(victim, "back-invalidation of the held-S victim sent");
    check(snp_q.size() == 0 && frsp_q.size() == 1 && frsp_q[0].opcode == FRSP_SNP_RESP_I
          && frsp_q[0].id == 110, "snoop answered from the back-invalidation");
    check(n_freq == n, "nothing written for a victim held S");
    frsp_q.delete();

    // a response and data for one snoop in the same cycle: the response is judged first
    line = longint'(FILTER_SETS) * 6 + 201;
    far_read(1, 75, line, "read unique for a double answer");
    local_snoop(FSNP_SHARED, 104, line);
    wait_q_snp(m, ok);
    check(ok && m.opcode == LOP_SNP_SHARED, "hit forwarded for the double answer");
    err_q.delete();
    frsp_q.delete();
    lrsp_valid = 1'b1;
    lrsp = '{hdr: '{opcode: LOP_SNP_RESP_I, shared: 1'b0, tag: m.tag, gen: m.gen, addr: '0}, flit_num: 16'd11};
    ldat_valid = 1'b1;
    ldat = '{hdr: '{opcode: DAT_SNP_DATA_I, tag: m.tag, gen: m.gen, poison: 2'b00}, flit_num: 16'd12, data: '0};
    #1;
    check(lrsp_ready && ldat_ready, "response and data taken in one cycle");
    @(posedge clk);
    #1;
    lrsp_valid = 1'b0;
    ldat_valid = 1'b0;
    check(!lrsp_ready && !ldat_ready, "link readies low while the data is held");
    tick(15);
    check(frsp_q.size() == 1 && frsp_q[0].opcode == FRSP_SNP_RESP_I && frsp_q[0].id == 104,
          "response judged ahead of the data");
    check(err_q.size() == 1 && err_q[0].cause == ERR_DUPLICATE_RESPONSE && err_q[0].flit_num == 12,
          "data behind the response is a duplicate");
    err_q.delete();
    frsp_q.delete();
    model_ways[set_of(line)][model_find(line)].valid = 0;

`include "dv/unit/tb_filter_mutants.svh"

    // far operations on one set back to back: reads, snoops before read, removals, checks
    begin
      automatic longint unsigned line1 = longint'(FILTER_SETS) * 21 + 100;
      automatic longint unsigned line2 = longint'(FILTER_SETS) * 22 + 100;
      automatic longint unsigned line3 = longint'(FILTER_SETS) * 23 + 100;
      automatic longint unsigned line4 = longint'(FILTER_SETS) * 24 + 100;
      far_stream('{FOP_READ_UNIQUE, FOP_READ_SHARED, FOP_WRITE_CHECK, FOP_READ_SHARED, FOP_REMOVE,
                   FOP_READ_UNIQUE, FOP_WRITE_CHECK, FOP_REMOVE, FOP_WRITE_CHECK, FOP_READ_SHARED,
                   FOP_READ_UNIQUE, FOP_WRITE_CHECK, FOP_REMOVE, FOP_READ_SHARED},
                 '{line1, line1, line1, line2, line2, line3, line3, line1, line1, line4, line4,
                   line4, line4, line2}, 140, "one set back to back");
      drain_snoops();
      tick(10);
      go_q.delete();
    end

    // evictions back to back, each followed at once by a read of its victim
    base = 101;
    for (int i = 0; i < 16; i++) far_read(0, 160, base + longint'(i + 1) * FILTER_SETS, "fill");
    begin
      automatic far_op_e ops[] = new[8];
      automatic longint unsigned lines[] = new[8];
      automatic longint victim_line[2];
      for (int k = 0; k < 2; k++) begin
        automatic mway_t saved[WAYS] = model_ways[set_of(base)];
        automatic int saved_rr = model_rr[set_of(base)];
        automatic longint tmp;
        for (int j = 0; j < k; j++) void'(model_alloc(base + longint'(50 + j) * FILTER_SETS, 1, tmp));
        void'(model_alloc(base + longint'(50 + k) * FILTER_SETS, 1, tmp));
        victim_line[k] = tmp;
        model_ways[set_of(base)] = saved;
        model_rr[set_of(base)] = saved_rr;
      end
      ops = '{FOP_READ_SHARED, FOP_READ_SHARED, FOP_READ_UNIQUE, FOP_READ_SHARED, FOP_WRITE_CHECK,
              FOP_REMOVE, FOP_READ_UNIQUE, FOP_WRITE_CHECK};
      lines = '{base + longint'(50) * FILTER_SETS, longint'(victim_line[0]),
                base + longint'(51) * FILTER_SETS, longint'(victim_line[1]),
                base + longint'(50) * FILTER_SETS, base + longint'(51) * FILTER_SETS,
                base + longint'(52) * FILTER_SETS, base + longint'(52) * FILTER_SETS};
      far_stream(ops, lines, 170, "evictions back to back");
      n = 0;
      do begin
        wait_q_snp(m, ok);
        if (ok && (longint'(m.addr) == victim_line[0] || longint'(m.addr) == victim_line[1])) n++;
        if (ok) send_rsp(LOP_SNP_RESP_I, m);
      end while (ok);
      check(n == 2, "both victims back-invalidated");
      model_inval.delete();
      tick(10);
      go_q.delete();
    end

    // a local-home snoop and a far allocation of its line, started a cycle apart in turn
    for (int delay = 0; delay < 10; delay++) begin
      automatic longint unsigned snooped = longint'(FILTER_SETS) * (30 + delay) + 140 + delay % 4;
      automatic bit far_first;
      automatic bit forwarded = 0;
      automatic bit answered = 0;
      res_q.delete();
      snp_q.delete();
      frsp_q.delete();
      far_enter.delete();
      lookup_enter.delete();
      fork
        begin
          tick(delay / 2);
          local_snoop(FSNP_SHARED, 140 + delay, snooped);
        end
        begin
          tick(5 - (delay + 1) / 2);
          far_op(FOP_READ_UNIQUE, 150 + delay, snooped);
        end
      join
      wait_res(r);
      tick(15);
      check(far_enter.exists(150 + delay) && lookup_enter.exists(longint'(snooped)),
            "snoop and far read both entered the lookup");
      far_first = far_enter[150 + delay] < lookup_enter[longint'(snooped)];
      begin
        far_outcome_e outcome;
        int way;
        model_far(FOP_READ_UNIQUE, snooped, outcome, way);
        check(r.outcome == outcome && int'(r.way) == way, "far read beside a snoop allocates");
      end
      foreach (snp_q[i]) begin
        if (snp_q[i].opcode == LOP_SNP_SHARED && longint'(snp_q[i].addr) == snooped) forwarded = 1;
      end
      foreach (frsp_q[i]) begin
        if (frsp_q[i].opcode == FRSP_SNP_RESP_I && frsp_q[i].id == fab_id_t'(140 + delay)) answered = 1;
      end
      check(far_first ? (forwarded && !answered) : (answered && !forwarded), $sformatf(
            "snoop %0s the far read in the lookup: forwarded %0d, answered at once %0d",
            far_first ? "behind" : "ahead of", forwarded, answered));
      foreach (snp_q[i]) send_rsp(LOP_SNP_RESP_S, snp_q[i]);
      snp_q.delete();
      tick(15);
      if (forwarded) model_ways[set_of(snooped)][model_find(snooped)].state = 1;
      far_op(FOP_WRITE_CHECK, 160 + delay, snooped);
      wait_res(r);
      check(r.outcome == (forwarded ? FRES_NOT_E : FRES_HELD_E),
            "line in S after a forwarded snoop, else in E");
      frsp_q.delete();
    end

    // a snoop's filter update and far operations of its set, started a cycle apart in turn
    for (int delay = 0; delay < 8; delay++) begin
      automatic longint unsigned snooped = longint'(FILTER_SETS) * 40 + 150 + delay;
      automatic longint unsigned other = longint'(FILTER_SETS) * 41 + 150 + delay;
      automatic far_outcome_e check_outcome;
      automatic far_outcome_e alloc_outcome;
      automatic int check_way;
      automatic int alloc_way;
      far_read(1, 170, snooped, "read unique before a snoop");
      local_snoop(FSNP_UNIQUE, 150 + delay, snooped);
      wait_q_snp(m, ok);
      check(ok && m.opcode == LOP_SNP_UNIQUE && longint'(m.addr) == snooped, "snoop forwarded");
      res_q.delete();
      far_enter.delete();
      update_enter.delete();
      fork
        if (ok) send_rsp(LOP_SNP_RESP_I, m);
        begin
          tick(delay);
          far_valid = 1'b1;
          far = '{op: FOP_WRITE_CHECK, entry: 8'd171, addr: line_addr_t'(snooped)};
          do @(posedge clk); while (!far_ready);
          #1;
          far = '{op: FOP_READ_UNIQUE, entry: 8'd172, addr: line_addr_t'(other)};
          do @(posedge clk); while (!far_ready);
          #1;
          far_valid = 1'b0;
        end
      join
      tick(15);
      check(update_enter.exists(longint'(snooped)), "snoop update entered the lookup");
      if (update_enter.exists(longint'(snooped)) && update_enter[longint'(snooped)] < far_enter[171]) begin
        model_ways[set_of(snooped)][model_find(snooped)].valid = 0;
      end
      model_far(FOP_WRITE_CHECK, snooped, check_outcome, check_way);
      if (update_enter.exists(longint'(snooped)) && update_enter[longint'(snooped)] > far_enter[171]
          && update_enter[longint'(snooped)] < far_enter[172]) begin
        model_ways[set_of(snooped)][model_find(snooped)].valid = 0;
      end
      model_far(FOP_READ_UNIQUE, other, alloc_outcome, alloc_way);
      if (model_find(snooped) >= 0) model_ways[set_of(snooped)][model_find(snooped)].valid = 0;
      wait_res(r);
      check(r.entry == 171 && r.outcome == check_outcome, $sformatf(
            "write check %0d cycles behind a snoop answer: outcome %0d, expected %0d", delay,
            r.outcome, check_outcome));
      wait_res(r);
      check(r.entry == 172 && r.outcome == alloc_outcome && int'(r.way) == alloc_way, $sformatf(
            "allocation %0d cycles behind a snoop answer: way %0d, expected %0d", delay, r.way,
            alloc_way));
      far_op(FOP_WRITE_CHECK, 173, snooped);
      wait_res(r);
      check(r.outcome == FRES_NOT_E, "snoop update kept beside the allocation");
      far_op(FOP_WRITE_CHECK, 174, other);
      wait_res(r);
      check(r.outcome == FRES_HELD_E, "allocation kept beside the snoop update");
      frsp_q.delete();
      fdat_q.delete();
    end

    // orphan and late responses
    send_rsp(LOP_SNP_RESP_I, '{opcode: LOP_SNP_UNIQUE, shared: 0, tag: 8'd200, gen: 0, addr: '0});
    tick(3);
    check(err_q.size() == 1 && err_q[0].cause == ERR_ORPHAN_RESPONSE, "tag out of range is an orphan");
    err_q.delete();

    // A far WriteBack that misses while the back-invalidation of its line waits has no way in
    // the filter. The inbound entry kept for it must not protect the line now in way 0.
    base = 170;
    for (int i = 0; i < 16; i++) far_read(1, 200, base + longint'(i + 1) * FILTER_SETS, "fill E");
    tick(5);
    check(cfl_q.size() == 0, "no lookup left before the WriteBack race");
    auto_proceed = 0;
    line = base + longint'(94) * FILTER_SETS;
    far_read(1, 201, line, "evict way 0 beside a far WriteBack");
    check(model_find(line) == 0, "model: new line held E in way 0");
    tick(4);
    check(cfl_q.size() == 1 && cfl_q[0].kind == CK_BACK_INVAL, "back-invalidation of way 0 waits");
    victim = longint'(cfl_q[0].addr);
    far_op(FOP_WRITE_CHECK, 202, victim);
    wait_res(r);
    check(r.outcome == FRES_HELD_E, "far WriteBack of the waiting victim taken");
    in_pin_set.push_back(r.set);
    in_pin_way.push_back(r.way);
    auto_proceed = 1;
    answer_back_invalidation(victim, "back-invalidation sent after the WriteBack");
    freq_seen.delete();

    // a snoop that expires before it leaves is still answered at its second expiry
    lost_count = 0;
    unsent_expiry(0, 0, longint'(FILTER_SETS) * 13 + 250, 141, "local-home snoop held for a credit");
    unsent_expiry(0, 1, longint'(FILTER_SETS) * 12 + 250, 140, "local-home snoop held at the conflict unit");
    unsent_expiry(1, 1, 251, 0, "back-invalidation held at the conflict unit");
    unsent_expiry(1, 0, 252, 0, "back-invalidation held for a credit");
    unsent_expiry(2, 1, longint'(FILTER_SETS) * 14 + 253, 0, "snoop before read held at the conflict unit");
    unsent_expiry(2, 0, longint'(FILTER_SETS) * 15 + 253, 0, "snoop before read held for a credit");

    // sweep: every line held E is written poisoned
    tick(20);
    e_count = 0;
    foreach (model_ways[s]) begin
      for (int w = 0; w < WAYS; w++) begin
        if (model_ways[s][w].valid && model_ways[s][w].state == 2) e_count++;
      end
    end
    fdat_q.delete();
    freq_q.delete();
    line = longint'(FILTER_SETS) * 3 + 16 + 40;
    check(model_find(line) >= 0 && model_ways[set_of(line)][model_find(line)].state == 2,
          "model: line held E before the drain");
    hold_addr = line;
    hold_seen = 0;
    start_sweep();
    start = int'(cycle);
    while (!hold_seen && int'(cycle) - start < 4 * FILTER_SETS) tick();
    check(hold_seen, "sweep issued the write of the held line");

    // a snoop during the drain meets the sweep's write still at the home
    local_snoop(FSNP_SHARED, 120, line);
    while (!sweep_done && int'(cycle) - start < 4 * FILTER_SETS + 2000) tick();
    check(sweep_done, "sweep finished");
    check(freq_seen.exists(longint'(base + longint'(94) * FILTER_SETS)),
          "sweep writes the line held E beside the kept far WriteBack");
    tick(20);
    n = 0;
    foreach (fdat_q[i]) begin
      if (fdat_q[i].opcode == DAT_SNP_DATA_I && fdat_q[i].id == 120 && fdat_q[i].poison == 2'b11) n++;
    end
    check(n == 1, "snoop of a line the sweep is writing answered with poison");
    answer_held_write(line);
    hold_addr = -1;
    tick();
    e_count--;
    $display("tb_filter: sweep of %0d sets with %0d lines held E took %0d cycles", FILTER_SETS,
             e_count, int'(cycle) - start);
    tick(200);
    n = 0;
    foreach (fdat_q[i]) if (fdat_q[i].opcode == DAT_WRITE_DATA && fdat_q[i].poison == 2'b11) n++;
    check(n == e_count, $sformatf("poisoned writes %0d, lines held E %0d", n, e_count));
    drain = 1'b0;
    far_op(FOP_WRITE_CHECK, 60, base + longint'(3) * FILTER_SETS);
    wait_res(r);
    check(r.outcome == FRES_NOT_E, "filter empty after the sweep");
    // far checks and removals of the first sets, back to back with the sweep reaching them
    model_ways.delete();
    model_rr.delete();
    model_pin.delete();
    in_pin_set.delete();
    in_pin_way.delete();
    for (int k = 0; k < 8; k++) far_read(1, 180 + k, longint'(FILTER_SETS) * 60 + longint'(k), "fill E");
    tick(5);
    fdat_q.delete();
    far_enter.delete();
    sweep_enter.delete();
    drain = 1'b1;
    sweep_start = 1'b1;
    fork
      begin
        tick();
        sweep_start = 1'b0;
      end
      begin
        far_valid = 1'b1;
        for (int k = 0; k < 8; k++) begin
          far = '{op: (k % 2) ? FOP_REMOVE : FOP_WRITE_CHECK, entry: in_idx_t'(190 + k),
                  addr: line_addr_t'(longint'(FILTER_SETS) * 60 + longint'(k))};
          do @(posedge clk); while (!far_ready);
          #1;
        end
        far_valid = 1'b0;
      end
    join
    start = int'(cycle);
    while (!sweep_done && int'(cycle) - start < 4 * FILTER_SETS + 2000) tick();
    tick(50);
    n = 0;
    for (int k = 0; k < 8; k++) begin
      automatic bit swept_first = sweep_enter.exists(k) && far_enter.exists(190 + k)
                                  && sweep_enter[k] < far_enter[190 + k];
      check(sweep_enter.exists(k) && far_enter.exists(190 + k), "sweep and far operation entered");
      wait_res(r);
      if (k % 2) check(r.outcome == FRES_REMOVED, "removal beside the sweep");
      else check(r.outcome == (swept_first ? FRES_NOT_E : FRES_HELD_E), $sformatf(
                 "write check of set %0d %0s its sweep", k, swept_first ? "behind" : "ahead of"));
      if (swept_first || !(k % 2)) n++;
    end
    e_count = 0;
    foreach (fdat_q[i]) if (fdat_q[i].opcode == DAT_WRITE_DATA && fdat_q[i].poison == 2'b11) e_count++;
    check(e_count == n, $sformatf("poisoned writes beside removals %0d, expected %0d", e_count, n));
    drain = 1'b0;
    model_ways.delete();
    model_rr.delete();
    tick(5);
    check(idle, "filter idle at the end");

    // drain: a local-home snoop of a line held E, started at every delay across the sweep of
    // its set, gets poisoned SnpRespData_I while the sweep's WriteBack of the line is held
    begin : drain_snoop_sweep
      longint x;
      longint accepted;
      longint answered;
      int worst;
      int poisoned;
      int dataless;
      worst = 0;
      for (int d = 0; d < 48; d++) begin
        do_reset();
        res_q.delete();
        snp_q.delete();
        freq_q.delete();
        frsp_q.delete();
        fdat_q.delete();
        cfl_q.delete();
        err_q.delete();
        for (int s = 2; s >= 1; s--) begin
          for (int k = 0; k < 4; k++) begin
            far_read(1, 40 + k + 4 * s, longint'(FILTER_SETS) * (k + 1) + longint'(FILTER_SETS - s),
                     "drain snoop fill");
          end
        end
        x = longint'(FILTER_SETS) * 4 + longint'(FILTER_SETS - 1);
        hold_addr = x;
        hold_seen = 0;
        start_sweep();
        tick(FILTER_SETS - 32 + d);
        local_snoop((d % 2) ? FSNP_SHARED : FSNP_UNIQUE, 100, x);
        accepted = cycle;
        answered = 0;
        for (int t = 0; t < 4 * FILTER_SETS && answered == 0; t++) begin
          foreach (fdat_q[i]) if (fdat_q[i].id == 100) answered = cycle;
          foreach (frsp_q[i]) if (frsp_q[i].id == 100) answered = cycle;
          if (answered == 0) tick();
        end
        poisoned = 0;
        dataless = 0;
        foreach (fdat_q[i]) begin
          if (fdat_q[i].opcode == DAT_SNP_DATA_I && fdat_q[i].id == 100 && fdat_q[i].poison == 2'b11)
            poisoned++;
        end
        foreach (frsp_q[i]) if (frsp_q[i].id == 100) dataless++;
        check(poisoned == 1 && dataless == 0, $sformatf(
              "drain snoop %0d cycles into the sweep: poisoned SnpRespData_I %0d, dataless %0d",
              FILTER_SETS - 31 + d, poisoned, dataless));
        if (int'(answered - accepted) > worst) worst = int'(answered - accepted);
        answer_held_write(x);
        hold_addr = -1;
        tick();
        while (!sweep_done) tick();
        tick(20);
        drain = 1'b0;
        tick(5);
        check(idle, "filter idle after the drain snoop");
      end
      $display("tb_filter: drain snoops across the sweep answered within %0d cycles", worst);
      check(worst <= 24, $sformatf("drain snoop answered within 24 cycles, took %0d", worst));

      // a far read looked up in the drain leaves no filter entry
      do_reset();
      res_q.delete();
      drain = 1'b1;
      tick(2);
      x = longint'(FILTER_SETS) * 9 + 17;
      far_op(FOP_READ_UNIQUE, 70, x);
      wait_res(r);
      check(r.outcome == FRES_GO && r.set == SET_NONE, "far read in the drain proceeds unpinned");
      tick(10);
      drain = 1'b0;
      tick(2);
      far_op(FOP_WRITE_CHECK, 71, x);
      wait_res(r);
      check(r.outcome == FRES_NOT_E, "far read in the drain left no filter entry");
      far_op(FOP_READ_SHARED, 72, x);
      wait_res(r);
      check(r.outcome == FRES_GO && r.set != SET_NONE, "far read after the drain records its line");
      tick(10);

      // far requests take turns with the sweep, which still advances every other cycle
      res_q.delete();
      start_sweep();
      tick(8);
      accepted = cycle;
      far_valid = 1'b1;
      for (int k = 0; k < 16; k++) begin
        far = '{op: FOP_REMOVE, entry: in_idx_t'(80 + k),
                addr: line_addr_t'(longint'(FILTER_SETS) * 11 + longint'(k * 7 % FILTER_SETS))};
        do @(posedge clk); while (!far_ready);
        #1;
      end
      far_valid = 1'b0;
      check(int'(cycle - accepted) <= 40, $sformatf(
            "16 far removals beside the sweep took %0d cycles", int'(cycle - accepted)));
      accepted = cycle;
      while (!sweep_done && int'(cycle - accepted) < 2 * FILTER_SETS) tick();
      check(sweep_done, "sweep finished beside far removals");
      n = 0;
      for (int k = 0; k < 16; k++) begin
        wait_res(r);
        if (r.outcome == FRES_REMOVED && r.entry == in_idx_t'(80 + k)) n++;
      end
      check(n == 16, $sformatf("far removals beside the sweep answered in order, %0d of 16", n));
      drain = 1'b0;
      tick(10);

      // the answer at a second expiry does not wait for the sweep of the drain it starts
      do_reset();
      snp_q.delete();
      frsp_q.delete();
      fdat_q.delete();
      err_q.delete();
      x = longint'(FILTER_SETS) * 12 + 33;
      far_read(1, 90, x, "second expiry fill");
      local_snoop(FSNP_UNIQUE, 110, x);
      wait_q_snp(m, ok);
      entry = int'(m.tag);
      tick(5);
      expire(entry, started_count[entry]);
      wait_q_snp(resent, ok);
      check(ok && resent.opcode == LOP_SNP_UNIQUE && int'(resent.tag) == entry, "snoop sent again");
      tick(5);
      expire(entry, started_count[entry]);
      accepted = cycle;
      start_sweep();
      answered = 0;
      for (int t = 0; t < 4 * FILTER_SETS && answered == 0; t++) begin
        foreach (fdat_q[i]) if (fdat_q[i].id == 110) answered = cycle;
        foreach (frsp_q[i]) if (frsp_q[i].id == 110) answered = cycle;
        if (answered == 0) tick();
      end
      poisoned = 0;
      foreach (fdat_q[i]) begin
        if (fdat_q[i].opcode == DAT_SNP_DATA_I && fdat_q[i].id == 110 && fdat_q[i].poison == 2'b11)
          poisoned++;
      end
      check(poisoned == 1 && answered != 0 && int'(answered - accepted) <= 16, $sformatf(
            "second expiry answered with poison %0d cycles after the expiry", int'(answered - accepted)));
      while (!sweep_done) tick();
      tick(20);
      drain = 1'b0;
      tick(10);
    end

    $display("tb_filter: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_filter failed");
    $finish;
  end

  initial begin
    #5000000;
    $display("tb_filter: timeout");
    $display("tb_filter: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_filter timeout");
  end

endmodule
