package tb_fabric_pkg;
  import tb_pkg::*;

  localparam int ST_I = 0, ST_S = 1, ST_E = 2, ST_WB = 3;
  localparam int OP_RS = 0, OP_RU = 1, OP_WB = 2, OP_EV = 3, OP_STORE = 4, OP_DROP = 5;
  localparam int OUT_NONE = 0, OUT_OK = 1, OUT_ERR = 2, OUT_POISON = 3, OUT_HIT = 4,
      OUT_LOST = 5;
  localparam int SRC_BRIDGE = 2;

  typedef class tb_op;

  // one transfer on a fabric channel
  class tb_fmsg;
    bit [2:0] op;
    bit [9:0] id;
    bit [9:0] idx;
    tb_line_t addr;
    bit [1:0] poison;
    tb_flit_t data;
    longint t_ready;
    tb_op owner;
  endclass

  // one core operation
  class tb_op;
    int s;
    int c;
    int kind;
    tb_line_t line;
    bit [63:0] value;
    bit [8:0] tag;
    bit remote;
    int sent;
    bit issued;
    bit done;
    int outcome;
    bit expect_err;
    bit late;
    longint t_queue;
    longint t_issue;
    longint t_accept;
    longint stall_accept;
    longint t_done;
    longint t_data;
  endclass

  // local delivery from the home to a core
  class tb_event;
    int kind;
    tb_line_t line;
    bit [9:0] hidx;
    tb_flit_t data;
    bit [1:0] poison;
    bit [8:0] tag;
    longint t;
  endclass

  localparam int EV_DATA_S = 0, EV_DATA_E = 1, EV_COMP = 2, EV_COMPDBID = 3;

  typedef class tb_core;
  typedef class tb_home;
  typedef class tb_socket;

  // reference model: memory shadow, cache states of every core, outcomes
  class tb_ref;
    bit [63:0] value[tb_line_t];
    bit poisoned[tb_line_t];
    bit unknown[tb_line_t];
    tb_core cores[2][2];
    int n_ok;
    int n_err;
    int n_poison;
    int n_hit;
    int n_lost;
    int n_data_checked;
    int n_data_unchecked;
    int n_cancel_sent;
    int n_cancel_taken;
    int lock_cnt[tb_line_t];
    longint lock_until[tb_line_t];
    int lock_gap;
    int bound;
    int remote_bound;
    int n_remote_late;
    bit strict_outcomes;
    bit link_down;
    tb_op all_ops[$];
    tb_op unexpected[$];

    // link-down window per far socket, and values its cores wrote inside it
    bit window[2];
    bit [63:0] window_values[tb_line_t][$];
    bit home_stored[tb_line_t];
    int n_window_stores;

    // values the homes granted across the link, in grant order per line
    bit [63:0] grant_value[tb_line_t][$];
    bit grant_order_on;
    int n_grant_checked;
    int answer_bound;
    bit trace_on;
    tb_line_t trace_line;

    function new();
      n_ok = 0;
      n_err = 0;
      n_poison = 0;
      n_hit = 0;
      n_lost = 0;
      n_data_checked = 0;
      n_data_unchecked = 0;
      n_cancel_sent = 0;
      n_cancel_taken = 0;
      lock_gap = 100;
      bound = 20000;
      remote_bound = 0;
      n_remote_late = 0;
      strict_outcomes = 0;
      link_down = 1;
      window = '{0, 0};
      n_window_stores = 0;
      grant_order_on = 0;
      n_grant_checked = 0;
      answer_bound = 0;
      trace_on = 0;
    endfunction

    function bit [63:0] cur_value(tb_line_t line);
      return value.exists(line) ? value[line] : 64'd0;
    endfunction

    function tb_flit_t cur_data(tb_line_t line);
      return line_data(line, cur_value(line));
    endfunction

    function int state_of(int s, int c, tb_line_t line);
      return cores[s][c].state(line);
    endfunction

    // single-writer invariant, checked on every change
    function void on_state(int s, int c, tb_line_t line, int st);
      if (st == ST_I) return;
      for (int s2 = 0; s2 < 2; s2++) begin
        for (int c2 = 0; c2 < 2; c2++) begin
          int o;
          if (s2 == s && c2 == c) continue;
          // from link down until its socket's flush, a far copy is stale and the local home
          // may answer for it meanwhile
          if (window[s2] && home_of(line) != s2) continue;
          if (window[s] && home_of(line) != s) continue;
          o = cores[s2][c2].state(line);
          if (st == ST_E || st == ST_WB)
            check(o == ST_I, $sformatf(
                  "single writer: s%0dc%0d takes line %0h unique while s%0dc%0d holds state %0d",
                  s, c, line, s2, c2, o));
          else
            check(o == ST_I || o == ST_S, $sformatf(
                  "single writer: s%0dc%0d takes line %0h shared while s%0dc%0d holds it unique",
                  s, c, line, s2, c2));
        end
      end
    endfunction

    // data-value invariant; returns the outcome of a data delivery
    function int on_data(int s, int c, tb_line_t line, tb_flit_t data, bit [1:0] poison,
                         bit excl);
      // poison in transit leaves the home's value intact; only a poisoned write loses it
      if (poison != 0) begin
        n_poison++;
        return OUT_POISON;
      end
      if (unknown.exists(line)) begin
        n_data_unchecked++;
        return OUT_OK;
      end
      n_data_checked++;
      if (window_values.exists(line))
        foreach (window_values[line][k])
          check(data != line_data(line, window_values[line][k]), $sformatf(
                "link-down window: s%0dc%0d got line %0h with value %0h written by a far core inside the window",
                s, c, line, window_values[line][k]));
      check(!poisoned.exists(line), $sformatf(
            "data value: s%0dc%0d got unpoisoned data for line %0h whose value was poisoned", s,
            c, line));
      check(data == cur_data(line), $sformatf(
            "data value: s%0dc%0d line %0h data differs from value %0h", s, c, line,
            cur_value(line)));
      return OUT_OK;
    endfunction

    function void trace(tb_line_t line, string what);
      if (trace_on && line == trace_line) $display("[%0d] line %0h: %s", now, line, what);
    endfunction

    // a line crossing the link carries the value its home granted, in the home's order
    function void on_grant(tb_line_t line);
      grant_value[line].push_back(cur_value(line));
    endfunction

    function void on_far_delivery(int s, int c, tb_line_t line, tb_flit_t data, bit [1:0] poison);
      bit [63:0] v;
      if (!grant_order_on) return;
      if (!grant_value.exists(line) || grant_value[line].size() == 0) begin
        check(0, $sformatf("grant order: s%0dc%0d got line %0h across the link with no grant of its home",
                           s, c, line));
        return;
      end
      v = grant_value[line].pop_front();
      if (poison != 0) return;
      n_grant_checked++;
      check(data == line_data(line, v), $sformatf(
            "grant order: s%0dc%0d line %0h does not carry the value %0h its home granted", s, c,
            line, v));
    endfunction

    function void on_store(int s, int c, tb_line_t line, bit [63:0] v);
      trace(line, $sformatf("s%0dc%0d stores %0h", s, c, v));
      if (window[s] && home_of(line) != s) begin
        window_values[line].push_back(v);
        n_window_stores++;
        return;
      end
      if (home_of(line) == s && window[1-s]) home_stored[line] = 1;
      value[line] = v;
      if (poisoned.exists(line)) poisoned.delete(line);
    endfunction

    function void start_window();
      window[0] = 1;
      window[1] = 1;
      home_stored.delete();
    endfunction

    function void on_done(tb_op op);
      case (op.outcome)
        OUT_OK: n_ok++;
        OUT_ERR: n_err++;
        OUT_HIT: n_hit++;
        OUT_LOST: n_lost++;
        default: ;
      endcase
      if (remote_bound > 0 && op.remote && op.issued && op.outcome != OUT_LOST &&
          op.t_done - op.t_accept > longint'(remote_bound)) begin
        n_remote_late++;
        check(0, $sformatf("s%0dc%0d op %0d on line %0h answered %0d cycles after acceptance (bound %0d)",
                           op.s, op.c, op.kind, op.line, op.t_done - op.t_accept, remote_bound));
      end
      if (op.expect_err)
        check(op.outcome == OUT_ERR || op.outcome == OUT_POISON, $sformatf(
              "s%0dc%0d op %0d on line %0h must end with an error or poison (outcome %0d)",
              op.s, op.c, op.kind, op.line, op.outcome));
      else if (strict_outcomes && (op.outcome == OUT_ERR || op.outcome == OUT_POISON))
        unexpected.push_back(op);
      if (lock_cnt.exists(op.line) && lock_cnt[op.line] > 0) lock_cnt[op.line]--;
      lock_until[op.line] = now + longint'(lock_gap);
    endfunction

    function bit line_free(tb_line_t line);
      if (lock_cnt.exists(line) && lock_cnt[line] > 0) return 0;
      if (lock_until.exists(line) && lock_until[line] > now) return 0;
      return 1;
    endfunction

    function void lock(tb_line_t line);
      if (!lock_cnt.exists(line)) lock_cnt[line] = 0;
      lock_cnt[line]++;
    endfunction

    // per-request completion bound
    function void check_bound();
      foreach (all_ops[k]) begin
        if (all_ops[k].issued && !all_ops[k].done && now - all_ops[k].t_issue == longint'(bound))
          check(0, $sformatf("s%0dc%0d op %0d on line %0h not complete after %0d cycles",
                             all_ops[k].s, all_ops[k].c, all_ops[k].kind, all_ops[k].line,
                             bound));
      end
    endfunction

    // answer bound of a request the bridge accepted, once per request
    // cycles in which the fabric held the bridge's response or data output do not count
    function void check_answer_bound();
      if (answer_bound == 0) return;
      foreach (all_ops[k]) begin
        tb_op op = all_ops[k];
        longint age;
        if (!op.remote || !op.issued || op.done || op.late || op.t_accept <= 0) continue;
        age = longint'(now) - op.t_accept - (cores[op.s][op.c].sock.n_stall - op.stall_accept);
        if (age > longint'(answer_bound)) begin
          op.late = 1;
          check(0, $sformatf("s%0dc%0d op %0d on line %0h accepted at %0d is not answered after %0d cycles",
                             op.s, op.c, op.kind, op.line, op.t_accept, answer_bound));
        end
      end
    endfunction

    function int open_ops();
      int n = 0;
      foreach (all_ops[k]) if (!all_ops[k].done) n++;
      return n;
    endfunction

    function void prune();
      tb_op keep[$];
      foreach (all_ops[k]) if (!all_ops[k].done || all_ops[k].expect_err) keep.push_back(all_ops[k]);
      all_ops = keep;
    endfunction
  endclass

  // caching agent
  class tb_core;
    int s;
    int c;
    tb_ref rf;
    tb_home home;
    tb_socket sock;
    int st[tb_line_t];
    tb_flit_t data[tb_line_t];
    bit [1:0] poison[tb_line_t];
    bit dirty[tb_line_t];
    bit wb_taken[tb_line_t];
    tb_op pend_q[$];
    tb_op out_ops[int];
    int busy[tb_line_t];
    int next_tag;
    tb_event inbox[$];
    tb_op last_op[tb_line_t];
    int max_out;
    bit lenient;
    bit any_order;
    bit far_wb_guard;
    bit hold_far_wb;

    function new(int s, int c, tb_ref rf);
      this.s = s;
      this.c = c;
      this.rf = rf;
      next_tag = 0;
      max_out = 256;
      lenient = 0;
      any_order = 0;
      far_wb_guard = 0;
      hold_far_wb = 0;
    endfunction

    function int state(tb_line_t line);
      return st.exists(line) ? st[line] : ST_I;
    endfunction

    function void set_state(tb_line_t line, int v);
      rf.trace(line, $sformatf("s%0dc%0d state %0d", s, c, v));
      st[line] = v;
      rf.on_state(s, c, line, v);
    endfunction

    function void queue_op(tb_op op);
      op.s = s;
      op.c = c;
      op.t_queue = now;
      op.remote = (home_of(op.line) != s);
      pend_q.push_back(op);
      rf.all_ops.push_back(op);
      last_op[op.line] = op;
    endfunction

    function void finish(tb_op op, int outcome);
      op.done = 1;
      op.outcome = outcome;
      op.t_done = now;
      if (op.issued && busy.exists(op.line)) busy[op.line]--;
      if (op.issued) out_ops.delete(int'(op.tag));
      if (op.sent == F_WB) wb_taken.delete(op.line);
      rf.on_done(op);
    endfunction

    function int alloc_tag();
      for (int k = 0; k < 512; k++) begin
        int t = (next_tag + k) % 512;
        if (!out_ops.exists(t)) begin
          next_tag = (t + 1) % 512;
          return t;
        end
      end
      return -1;
    endfunction

    // send a request to the bridge (remote line) or the local home
    function void send(tb_op op, int fop);
      int t;
      t = alloc_tag();
      op.tag = 9'(t);
      op.sent = fop;
      op.issued = 1;
      op.t_issue = now;
      out_ops[t] = op;
      if (!busy.exists(op.line)) busy[op.line] = 0;
      busy[op.line]++;
      if (op.remote) sock.push_req(op, fop);
      else home.request(c, fop, {1'b0, 9'(t)}, op.line, op);
    endfunction

    // A far WriteBack that the bridge must queue behind the other core's request of its line
    // can leave late enough for its answer to be held, so with the guard on it waits instead.
    function bit far_wb_waits(tb_line_t line);
      tb_core other;
      if (!far_wb_guard) return 0;
      if (hold_far_wb) return 1;
      other = sock.cores[1-c];
      return other.busy.exists(line) && other.busy[line] > 0;
    endfunction

    function bit try_issue(tb_op op);
      int cur;
      if (busy.exists(op.line) && busy[op.line] > 0) return 0;
      if (out_ops.size() >= max_out) return 0;
      cur = state(op.line);
      case (op.kind)
        OP_RS: begin
          if (cur == ST_S || cur == ST_E) finish(op, OUT_HIT);
          else send(op, F_RS);
        end
        OP_RU: begin
          if (cur == ST_E) finish(op, OUT_HIT);
          else send(op, F_RU);
        end
        OP_WB, OP_EV: begin
          if (cur == ST_E && op.remote && far_wb_waits(op.line)) return 0;
          if (cur == ST_E) begin
            set_state(op.line, ST_WB);
            send(op, F_WB);
          end else if (cur == ST_S) begin
            set_state(op.line, ST_I);
            send(op, F_EV);
          end else begin
            finish(op, OUT_HIT);
          end
        end
        OP_DROP: begin
          if (cur == ST_S) set_state(op.line, ST_I);
          finish(op, OUT_HIT);
        end
        OP_STORE: begin
          // random traffic picks a store from the state at generation, which a snoop may
          // have taken away since
          if (lenient && cur != ST_E) begin
            finish(op, OUT_HIT);
            return 1;
          end
          check(cur == ST_E, $sformatf("s%0dc%0d store to line %0h not held unique (state %0d)",
                                       s, c, op.line, cur));
          if (cur == ST_E) begin
            data[op.line] = line_data(op.line, op.value);
            poison[op.line] = 0;
            dirty[op.line] = 1;
            rf.on_store(s, c, op.line, op.value);
          end
          finish(op, cur == ST_E ? OUT_OK : OUT_ERR);
        end
        default: finish(op, OUT_HIT);
      endcase
      return 1;
    endfunction

    // data for a read, from the bridge or the local home
    function void got_data(tb_op op, bit excl, tb_flit_t d, bit [1:0] p);
      int res;
      op.t_data = now;
      check(op.kind == OP_RS || op.kind == OP_RU, $sformatf(
            "s%0dc%0d data for a non-read op on line %0h", s, c, op.line));
      if (op.kind == OP_RU)
        check(excl, $sformatf("s%0dc%0d ReadUnique of line %0h granted shared", s, c, op.line));
      res = rf.on_data(s, c, op.line, d, p, excl);
      data[op.line] = d;
      poison[op.line] = p;
      dirty[op.line] = 0;
      set_state(op.line, excl ? ST_E : ST_S);
      finish(op, res);
    endfunction

    // snoop of this core; returns 1 with data when it held the line dirty
    function bit snoop(tb_line_t line, bit excl, output tb_flit_t d, output bit [1:0] p,
                       output bit kept);
      int cur;
      bit has;
      cur = state(line);
      has = 0;
      kept = 0;
      d = '0;
      p = 0;
      if (cur == ST_WB) begin
        has = 1;
        d = data[line];
        p = poison[line];
        wb_taken[line] = 1;
        set_state(line, ST_I);
      end else if (cur == ST_E) begin
        if (dirty.exists(line) && dirty[line]) begin
          has = 1;
          d = data[line];
          p = poison[line];
        end
        dirty[line] = 0;
        if (excl) set_state(line, ST_I);
        else begin
          set_state(line, ST_S);
          kept = 1;
        end
      end else if (cur == ST_S) begin
        if (excl) set_state(line, ST_I);
        else kept = 1;
      end
      return has;
    endfunction

    // a WriteBack whose data a snoop took answers CompDBID with WriteDataCancel
    function bit cancels_write(tb_line_t line);
      if (!wb_taken.exists(line)) return 0;
      rf.n_cancel_sent++;
      rf.trace(line, $sformatf("s%0dc%0d cancels its WriteBack", s, c));
      return 1;
    endfunction

    function void step();
      tb_event rest[$];
      foreach (inbox[k]) begin
        tb_event e = inbox[k];
        if (e.t > now) begin
          rest.push_back(e);
          continue;
        end
        if (!out_ops.exists(int'(e.tag))) begin
          check(0, $sformatf("s%0dc%0d local response for unknown tag %0d", s, c, e.tag));
          continue;
        end
        begin
          tb_op op = out_ops[int'(e.tag)];
          case (e.kind)
            EV_DATA_S, EV_DATA_E: begin
              got_data(op, e.kind == EV_DATA_E, e.data, e.poison);
              home.compack(e.hidx);
            end
            EV_COMPDBID: begin
              if (cancels_write(op.line)) home.write_cancel(e.hidx);
              else home.writedata(e.hidx, data[op.line], poison[op.line]);
              if (state(op.line) == ST_WB) set_state(op.line, ST_I);
              finish(op, OUT_OK);
            end
            default: begin
              if (state(op.line) == ST_WB) set_state(op.line, ST_I);
              finish(op, OUT_OK);
            end
          endcase
        end
      end
      inbox = rest;

      // issue in order, or any operation whose line is not busy
      if (any_order) begin
        tb_op rest_q[$];
        bit seen[tb_line_t];
        foreach (pend_q[k]) begin
          tb_line_t line = pend_q[k].line;
          if (seen.exists(line) || !try_issue(pend_q[k])) begin
            seen[line] = 1;
            rest_q.push_back(pend_q[k]);
          end
        end
        pend_q = rest_q;
      end else begin
        while (pend_q.size() > 0) begin
          if (!try_issue(pend_q[0])) break;
          void'(pend_q.pop_front());
        end
      end
    endfunction

    function bit idle();
      return pend_q.size() == 0 && out_ops.size() == 0;
    endfunction
  endclass

  // home transaction
  class tb_txn;
    int src;
    int op;
    bit [9:0] id;
    tb_line_t line;
    longint t_ready;
    int state;
    bit [9:0] hidx;
    bit [7:0] snp_id;
    tb_op core_op;
  endclass

  localparam int TX_PEND = 0, TX_WAIT_SNP = 1, TX_WAIT_ACK = 2, TX_WAIT_WD = 3;

  // behavioural home of this socket's lines
  class tb_home;
    int s;
    tb_ref rf;
    tb_core cores[2];
    tb_socket sock;
    int owner[tb_line_t];
    bit [2:0] sharers[tb_line_t];
    tb_flit_t mem[tb_line_t];
    bit [1:0] mem_poison[tb_line_t];
    tb_txn pending[$];
    tb_txn busy[tb_line_t];
    tb_txn by_idx[int];
    tb_txn by_snp_id[int];
    int next_idx;
    int lat_bridge;
    int lat_local;
    int grant_e_pct;
    int snoop_all_pct;
    int n_bridge_reqs;

    function new(int s, tb_ref rf);
      this.s = s;
      this.rf = rf;
      next_idx = 0;
      lat_bridge = 4;
      lat_local = 3;
      grant_e_pct = 50;
      snoop_all_pct = 0;
      n_bridge_reqs = 0;
    endfunction

    function int own(tb_line_t line);
      return owner.exists(line) ? owner[line] : -1;
    endfunction

    function bit [2:0] shr(tb_line_t line);
      return sharers.exists(line) ? sharers[line] : 3'b000;
    endfunction

    function bit bridge_holds(tb_line_t line);
      return own(line) == SRC_BRIDGE || shr(line)[SRC_BRIDGE];
    endfunction

    function tb_flit_t rd(tb_line_t line);
      return mem.exists(line) ? mem[line] : line_data(line, 64'd0);
    endfunction

    function void request(int src, int op, bit [9:0] id, tb_line_t line, tb_op core_op);
      tb_txn t = new();
      t.src = src;
      t.op = op;
      t.id = id;
      t.line = line;
      t.t_ready = now + longint'(src == SRC_BRIDGE ? lat_bridge : lat_local);
      t.state = TX_PEND;
      t.core_op = core_op;
      if (src == SRC_BRIDGE) n_bridge_reqs++;
      pending.push_back(t);
    endfunction

    function bit [9:0] alloc_idx();
      for (int k = 0; k < 1024; k++) begin
        int i = (next_idx + k) % 1024;
        if (!by_idx.exists(i)) begin
          next_idx = (i + 1) % 1024;
          return 10'(i);
        end
      end
      return 0;
    endfunction

    function void done(tb_txn t);
      busy.delete(t.line);
      by_idx.delete(int'(t.hidx));
      if (by_snp_id.exists(int'(t.snp_id)) && by_snp_id[int'(t.snp_id)] == t)
        by_snp_id.delete(int'(t.snp_id));
    endfunction

    function void to_core(int c, int kind, tb_txn t, tb_flit_t d, bit [1:0] p);
      tb_event e = new();
      e.kind = kind;
      e.line = t.line;
      e.hidx = t.hidx;
      e.data = d;
      e.poison = p;
      e.tag = t.id[8:0];
      e.t = now + longint'(lat_local);
      cores[c].inbox.push_back(e);
    endfunction

    function void grant(tb_txn t);
      bit [2:0] others;
      bit uniq;
      int o;
      rf.trace(t.line, $sformatf("home s%0d grants to source %0d", s, t.src));
      o = own(t.line);
      others = shr(t.line);
      if (o >= 0) others[o] = 1;
      others[t.src] = 0;
      if (t.op == F_RU) uniq = 1;
      else uniq = (others == 0) && chance(grant_e_pct);
      if (uniq) begin
        owner[t.line] = t.src;
        sharers[t.line] = 0;
      end else begin
        bit [2:0] sh = shr(t.line);
        sh[t.src] = 1;
        sharers[t.line] = sh;
        if (o == t.src) owner[t.line] = -1;
      end
      t.state = TX_WAIT_ACK;
      if (t.src == SRC_BRIDGE) rf.on_grant(t.line);
      if (t.src == SRC_BRIDGE)
        sock.push_dat(uniq ? D_COMPDATA_E : D_COMPDATA_S, t.id, t.hidx, rd(t.line),
                      mem_poison.exists(t.line) ? mem_poison[t.line] : 2'b00, 0);
      else
        to_core(t.src, uniq ? EV_DATA_E : EV_DATA_S, t, rd(t.line),
                mem_poison.exists(t.line) ? mem_poison[t.line] : 2'b00);
    endfunction

    function void snoop_core(int c, tb_line_t line, bit excl);
      tb_flit_t d;
      bit [1:0] p;
      bit kept;
      bit [2:0] sh;
      if (cores[c].snoop(line, excl, d, p, kept)) begin
        mem[line] = d;
        mem_poison[line] = p;
      end
      sh = shr(line);
      sh[c] = kept;
      sharers[line] = sh;
      if (own(line) == c) owner[line] = -1;
    endfunction

    function void start(tb_txn t);
      int o;
      bit [2:0] sh;
      bit snp_bridge;
      rf.trace(t.line, $sformatf("home s%0d starts op %0d of source %0d id %0h (owner %0d, sharers %b)",
                                 s, t.op, t.src, t.id, own(t.line), shr(t.line)));
      busy[t.line] = t;
      t.hidx = alloc_idx();
      by_idx[int'(t.hidx)] = t;
      o = own(t.line);
      sh = shr(t.line);
      case (t.op)
        F_RS, F_RU: begin
          snp_bridge = 0;
          for (int c = 0; c < 2; c++) begin
            if (c == t.src) continue;
            if (t.op == F_RU && (o == c || sh[c] || cores[c].state(t.line) != ST_I))
              snoop_core(c, t.line, 1);
            if (t.op == F_RS && (o == c || cores[c].state(t.line) == ST_E ||
                                  cores[c].state(t.line) == ST_WB))
              snoop_core(c, t.line, 0);
          end
          if (t.src != SRC_BRIDGE) begin
            if (t.op == F_RU && (o == SRC_BRIDGE || sh[SRC_BRIDGE])) snp_bridge = 1;
            if (t.op == F_RS && o == SRC_BRIDGE) snp_bridge = 1;
            // an imprecise home also snoops the bridge for lines it does not record there
            if (snoop_all_pct > 0 && chance(snoop_all_pct)) snp_bridge = 1;
          end
          if (snp_bridge) begin
            t.state = TX_WAIT_SNP;
            // the snoop id holds only 8 bits of the index, so it is kept unique among live snoops
            t.snp_id = t.hidx[7:0];
            for (int k = 0; k < 256 && by_snp_id.exists(int'(t.snp_id)); k++) t.snp_id++;
            check(!by_snp_id.exists(int'(t.snp_id)), $sformatf("s%0d home: no free snoop id", s));
            by_snp_id[int'(t.snp_id)] = t;
            sock.push_snp(t.op == F_RU ? F_SNPU : F_SNPS, {2'b11, t.snp_id}, t.line);
          end else begin
            grant(t);
          end
        end
        F_WB: begin
          if (o == t.src) begin
            t.state = TX_WAIT_WD;
            if (t.src == SRC_BRIDGE) sock.push_rsp(R_COMPDBID, t.id, t.hidx);
            else to_core(t.src, EV_COMPDBID, t, '0, 0);
          end else begin
            if (t.src == SRC_BRIDGE) sock.push_rsp(R_COMP, t.id, t.hidx);
            else to_core(t.src, EV_COMP, t, '0, 0);
            done(t);
          end
        end
        default: begin
          sh[t.src] = 0;
          sharers[t.line] = sh;
          if (o == t.src) owner[t.line] = -1;
          if (t.src == SRC_BRIDGE) sock.push_rsp(R_COMP, t.id, t.hidx);
          else to_core(t.src, EV_COMP, t, '0, 0);
          done(t);
        end
      endcase
    endfunction

    function void step();
      tb_txn rest[$];
      bit blocked[tb_line_t];
      foreach (pending[k]) begin
        tb_txn t = pending[k];
        if (t.t_ready <= now && !busy.exists(t.line) && !blocked.exists(t.line)) start(t);
        else begin
          blocked[t.line] = 1;
          rest.push_back(t);
        end
      end
      pending = rest;
    endfunction

    function void compack(bit [9:0] hidx);
      tb_txn t;
      if (!by_idx.exists(int'(hidx)) || by_idx[int'(hidx)].state != TX_WAIT_ACK) begin
        check(0, $sformatf("s%0d home: CompAck for index %0d with no read waiting", s, hidx));
        return;
      end
      t = by_idx[int'(hidx)];
      done(t);
    endfunction

    function void writedata(bit [9:0] hidx, tb_flit_t d, bit [1:0] p);
      tb_txn t;
      if (!by_idx.exists(int'(hidx)) || by_idx[int'(hidx)].state != TX_WAIT_WD) begin
        check(0, $sformatf("s%0d home: WriteData for index %0d with no write waiting", s, hidx));
        return;
      end
      t = by_idx[int'(hidx)];
      rf.trace(t.line, $sformatf("home s%0d takes WriteData of source %0d poison %0d", s, t.src, p));
      mem[t.line] = d;
      mem_poison[t.line] = p;
      if (own(t.line) == t.src) owner[t.line] = -1;
      done(t);
    endfunction

    // memory and the owner on record stay, because that owner can be a requester granted the
    // line after the snoop
    function void write_cancel(bit [9:0] hidx);
      tb_txn t;
      if (!by_idx.exists(int'(hidx)) || by_idx[int'(hidx)].state != TX_WAIT_WD) begin
        check(0, $sformatf("s%0d home: WriteDataCancel for index %0d with no write waiting", s,
                           hidx));
        return;
      end
      t = by_idx[int'(hidx)];
      rf.trace(t.line, $sformatf("home s%0d takes WriteDataCancel of source %0d", s, t.src));
      rf.n_cancel_taken++;
      done(t);
    endfunction

    // answer of the bridge to a home snoop
    function void bridge_snoop_resp(bit [9:0] id, bit kept, bit has_data, tb_flit_t d,
                                    bit [1:0] p);
      tb_txn t;
      bit [2:0] sh;
      int i = int'({2'b00, id[7:0]});
      tb_txn found;
      found = null;
      if (by_snp_id.exists(int'(id[7:0])) && by_snp_id[int'(id[7:0])].state == TX_WAIT_SNP)
        found = by_snp_id[int'(id[7:0])];
      if (id[9:8] != 2'b11 || found == null) begin
        check(0, $sformatf("s%0d home: snoop response with id %0h matches no snoop", s, id));
        return;
      end
      t = found;
      rf.trace(t.line, $sformatf("home s%0d snoop answered, kept %0d data %0d", s, kept, has_data));
      by_snp_id.delete(int'(id[7:0]));
      if (has_data) begin
        mem[t.line] = d;
        mem_poison[t.line] = p;
      end
      sh = shr(t.line);
      sh[SRC_BRIDGE] = kept;
      sharers[t.line] = sh;
      if (own(t.line) == SRC_BRIDGE) owner[t.line] = -1;
      grant(t);
    endfunction

    function bit idle();
      return pending.size() == 0 && busy.size() == 0;
    endfunction
  endclass

  // fabric of one socket around its bridge
  class tb_socket;
    int s;
    tb_ref rf;
    tb_core cores[2];
    tb_home home;

    // channel queues into the bridge
    tb_fmsg q_req[$];
    tb_fmsg q_snp[$];
    tb_fmsg q_rsp[$];
    tb_fmsg q_dat[$];

    // backpressure, percent of cycles
    int bp_in;
    int bp_out;
    int snoop_lat;
    int home_snoop_delay;

    // bridge outputs sampled at this edge
    bit o_req_in_ready, o_snp_in_ready, o_rsp_in_ready, o_dat_in_ready;
    bit o_req_out_valid;
    bit [1:0] o_req_out_opcode;
    bit [9:0] o_req_out_id;
    tb_line_t o_req_out_addr;
    bit o_snp_out_valid;
    bit o_snp_out_opcode;
    bit [9:0] o_snp_out_id;
    tb_line_t o_snp_out_addr;
    bit o_rsp_out_valid;
    bit [2:0] o_rsp_out_opcode;
    bit [9:0] o_rsp_out_id, o_rsp_out_idx;
    bit o_dat_out_valid;
    bit [2:0] o_dat_out_opcode;
    bit [9:0] o_dat_out_id, o_dat_out_idx;
    bit [1:0] o_dat_out_poison;
    tb_flit_t o_dat_out_data;

    // bridge inputs driven after this edge
    bit i_req_valid, i_snp_valid, i_rsp_valid, i_dat_valid;
    tb_fmsg i_req, i_snp, i_rsp, i_dat;
    bit i_req_out_ready, i_snp_out_ready, i_rsp_out_ready, i_dat_out_ready;

    // statistics
    longint n_dat_out;
    longint n_stall;
    bit in_reset;
    bit reset_next;
    bit send_snoops;
    tb_fmsg delayed[$];
    int compack_delay;
    bit check_ack_order;
    int n_far_snoops;
    bit hold_snp_out;
    bit hold_req_out;
    bit hold_dat_out;
    bit was_reset;
    bit req_at_release;
    longint first_req_accept;
    bit trace;

    function new(int s, tb_ref rf);
      this.s = s;
      this.rf = rf;
      home = new(s, rf);
      home.sock = this;
      for (int c = 0; c < 2; c++) begin
        cores[c] = new(s, c, rf);
        cores[c].home = home;
        cores[c].sock = this;
        home.cores[c] = cores[c];
        rf.cores[s][c] = cores[c];
      end
      bp_in = 0;
      bp_out = 0;
      snoop_lat = 2;
      home_snoop_delay = 0;
      n_dat_out = 0;
      n_stall = 0;
      in_reset = 0;
      reset_next = 0;
      send_snoops = 1;
      compack_delay = 0;
      check_ack_order = 0;
      n_far_snoops = 0;
      hold_snp_out = 0;
      hold_req_out = 0;
      hold_dat_out = 0;
      i_req_valid = 0;
      i_snp_valid = 0;
      i_rsp_valid = 0;
      i_dat_valid = 0;
      i_req_out_ready = 0;
      i_snp_out_ready = 0;
      i_rsp_out_ready = 0;
      i_dat_out_ready = 0;
    endfunction

    function void push_req(tb_op op, int fop);
      tb_fmsg m = new();
      m.op = 3'(fop);
      m.id = {1'(op.c), op.tag};
      m.addr = op.line;
      m.t_ready = now;
      m.owner = op;
      q_req.push_back(m);
    endfunction

    function void push_rsp(bit [2:0] op, bit [9:0] id, bit [9:0] idx);
      tb_fmsg m = new();
      m.op = op;
      m.id = id;
      m.idx = idx;
      m.t_ready = now;
      q_rsp.push_back(m);
    endfunction

    function void push_dat(bit [2:0] op, bit [9:0] id, bit [9:0] idx, tb_flit_t d, bit [1:0] p,
                           int lat);
      tb_fmsg m = new();
      m.op = op;
      m.id = id;
      m.idx = idx;
      m.data = d;
      m.poison = p;
      m.t_ready = now + longint'(lat);
      q_dat.push_back(m);
    endfunction

    function void push_snp(bit op, bit [9:0] id, tb_line_t line);
      tb_fmsg m = new();
      m.op = {2'b00, op};
      m.id = id;
      m.addr = line;
      m.t_ready = now + longint'(home_snoop_delay);
      rf.trace(line, $sformatf("home s%0d snoops the bridge, op %0d", s, op));
      if (!send_snoops) check(0, $sformatf("s%0d home must snoop the far socket for line %0h (generator limit broken)",
                              s, line));
      q_snp.push_back(m);
    endfunction

    function tb_core core_of(bit [9:0] id);
      return cores[id[9]];
    endfunction

    function tb_op op_of(bit [9:0] id, string what);
      tb_core c = cores[id[9]];
      if (!c.out_ops.exists(int'(id[8:0]))) begin
        check(0, $sformatf("s%0d %s with id %0h names no outstanding core request", s, what, id));
        return null;
      end
      return c.out_ops[int'(id[8:0])];
    endfunction

    // far-home snoop of the local caches
    function void far_snoop(bit op, bit [9:0] id, tb_line_t line);
      bit has;
      bit kept_any;
      tb_flit_t d;
      bit [1:0] p;
      rf.trace(line, $sformatf("s%0d bridge snoops the caches, op %0d", s, op));
      check(home_of(line) != s, $sformatf("s%0d bridge snooped line %0h homed here", s, line));
      n_far_snoops++;
      if (check_ack_order)
        foreach (q_rsp[k])
          if (q_rsp[k].op == R_COMPACK && q_rsp[k].addr == line)
            check(0, $sformatf("s%0d far snoop of line %0h reached the caches before the CompAck of its read",
                               s, line));
      has = 0;
      kept_any = 0;
      for (int c = 0; c < 2; c++) begin
        tb_flit_t dc;
        bit [1:0] pc;
        bit kept;
        if (cores[c].snoop(line, op == F_SNPU, dc, pc, kept)) begin
          has = 1;
          d = dc;
          p = pc;
        end
        kept_any |= kept;
      end
      if (has) push_dat(kept_any ? D_SNPDATA_S : D_SNPDATA_I, id, 0, d, p, snoop_lat);
      else begin
        tb_fmsg m = new();
        m.op = kept_any ? R_SNPRESP_S : R_SNPRESP_I;
        m.id = id;
        m.t_ready = now + longint'(snoop_lat);
        q_rsp.push_back(m);
      end
    endfunction

    // fabric trace
    function void trace_sample();
      if (i_req_valid && o_req_in_ready)
        $display("[%0d] fab s%0d req in op %0d id %0h line %0h", now, s, i_req.op, i_req.id, i_req.addr);
      if (i_snp_valid && o_snp_in_ready)
        $display("[%0d] fab s%0d snp in op %0d id %0h line %0h", now, s, i_snp.op, i_snp.id, i_snp.addr);
      if (i_rsp_valid && o_rsp_in_ready)
        $display("[%0d] fab s%0d rsp in op %0d id %0h idx %0h", now, s, i_rsp.op, i_rsp.id, i_rsp.idx);
      if (i_dat_valid && o_dat_in_ready)
        $display("[%0d] fab s%0d dat in op %0d id %0h idx %0h poison %0b word %0h", now, s, i_dat.op,
                 i_dat.id, i_dat.idx, i_dat.poison, i_dat.data[63:0]);
      if (o_req_out_valid && i_req_out_ready)
        $display("[%0d] fab s%0d req out op %0d id %0h line %0h", now, s, o_req_out_opcode, o_req_out_id,
                 o_req_out_addr);
      if (o_snp_out_valid && i_snp_out_ready)
        $display("[%0d] fab s%0d snp out op %0d id %0h line %0h", now, s, o_snp_out_opcode, o_snp_out_id,
                 o_snp_out_addr);
      if (o_rsp_out_valid && i_rsp_out_ready)
        $display("[%0d] fab s%0d rsp out op %0d id %0h idx %0h", now, s, o_rsp_out_opcode, o_rsp_out_id,
                 o_rsp_out_idx);
      if (o_dat_out_valid && i_dat_out_ready)
        $display("[%0d] fab s%0d dat out op %0d id %0h idx %0h poison %0b word %0h", now, s,
                 o_dat_out_opcode, o_dat_out_id, o_dat_out_idx, o_dat_out_poison, o_dat_out_data[63:0]);
    endfunction

    function void trace_line_ports();
      if (i_req_valid && o_req_in_ready)
        rf.trace(i_req.addr, $sformatf("s%0d req in op %0d id %0h", s, i_req.op, i_req.id));
      if (i_snp_valid && o_snp_in_ready)
        rf.trace(i_snp.addr, $sformatf("s%0d snp in op %0d id %0h", s, i_snp.op, i_snp.id));
      if (o_req_out_valid && i_req_out_ready)
        rf.trace(o_req_out_addr, $sformatf("s%0d req out op %0d id %0h", s, o_req_out_opcode,
                                           o_req_out_id));
      if (o_rsp_out_valid && i_rsp_out_ready)
        $display("[%0d] s%0d rsp out op %0d id %0h idx %0h", now, s, o_rsp_out_opcode, o_rsp_out_id,
                 o_rsp_out_idx);
      if (o_dat_out_valid && i_dat_out_ready)
        $display("[%0d] s%0d dat out op %0d id %0h idx %0h poison %0d", now, s, o_dat_out_opcode,
                 o_dat_out_id, o_dat_out_idx, o_dat_out_poison);
      if (i_rsp_valid && o_rsp_in_ready)
        $display("[%0d] s%0d rsp in op %0d id %0h idx %0h", now, s, i_rsp.op, i_rsp.id, i_rsp.idx);
      if (i_dat_valid && o_dat_in_ready)
        $display("[%0d] s%0d dat in op %0d id %0h idx %0h", now, s, i_dat.op, i_dat.id, i_dat.idx);
    endfunction

    // handshakes of the edge just sampled
    function void sample();
      if (in_reset) begin
        was_reset = 1;
        return;
      end
      if (was_reset) begin
        was_reset = 0;
        req_at_release = i_req_valid;
        first_req_accept = -1;
      end
      if (trace) trace_sample();
      if (rf.trace_on) trace_line_ports();
      if ((o_rsp_out_valid && !i_rsp_out_ready) || (o_dat_out_valid && !i_dat_out_ready))
        n_stall++;
      if (i_req_valid && o_req_in_ready) begin
        tb_fmsg m = q_req.pop_front();
        if (first_req_accept < 0) first_req_accept = now;
        if (m.owner != null) begin
          m.owner.t_accept = now;
          m.owner.stall_accept = n_stall;
        end
        i_req_valid = 0;
      end
      if (i_snp_valid && o_snp_in_ready) begin
        void'(q_snp.pop_front());
        i_snp_valid = 0;
      end
      if (i_rsp_valid && o_rsp_in_ready) begin
        void'(q_rsp.pop_front());
        i_rsp_valid = 0;
      end
      if (i_dat_valid && o_dat_in_ready) begin
        void'(q_dat.pop_front());
        i_dat_valid = 0;
      end

      if (o_req_out_valid && i_req_out_ready) begin
        check(home_of(o_req_out_addr) == s, $sformatf(
              "s%0d bridge request out for line %0h homed in the other socket", s,
              o_req_out_addr));
        check(o_req_out_id[9:8] == 2'd2 || o_req_out_id[9:8] == 2'd3, $sformatf(
              "s%0d bridge request out id %0h is not an inbound or snoop-tracker id", s,
              o_req_out_id));
        home.request(SRC_BRIDGE, int'(o_req_out_opcode), o_req_out_id, o_req_out_addr, null);
      end
      if (o_snp_out_valid && i_snp_out_ready) far_snoop(o_snp_out_opcode, o_snp_out_id,
                                                        o_snp_out_addr);
      if (o_rsp_out_valid && i_rsp_out_ready) begin
        case (o_rsp_out_opcode)
          R_COMPACK: home.compack(o_rsp_out_id);
          R_SNPRESP_I, R_SNPRESP_S:
          home.bridge_snoop_resp(o_rsp_out_id, o_rsp_out_opcode == R_SNPRESP_S, 0, '0, 0);
          R_COMP, R_COMPDBID, R_ERR: begin
            tb_op op = op_of(o_rsp_out_id, "response");
            if (op != null) core_response(op, o_rsp_out_opcode, o_rsp_out_idx);
          end
          default: check(0, $sformatf("s%0d bridge response opcode %0d", s, o_rsp_out_opcode));
        endcase
      end
      if (o_dat_out_valid && i_dat_out_ready) begin
        n_dat_out++;
        case (o_dat_out_opcode)
          D_COMPDATA_S, D_COMPDATA_E: begin
            tb_op op = op_of(o_dat_out_id, "read data");
            if (op != null) begin
              tb_core c = cores[o_dat_out_id[9]];
              if (op.kind == OP_RS && op.remote)
                check(o_dat_out_opcode == D_COMPDATA_S, $sformatf(
                      "s%0d remote ReadShared of line %0h answered CompData_E", s, op.line));
              rf.on_far_delivery(s, int'(o_dat_out_id[9]), op.line, o_dat_out_data,
                                 o_dat_out_poison);
              c.got_data(op, o_dat_out_opcode == D_COMPDATA_E, o_dat_out_data,
                         o_dat_out_poison);
              push_rsp(R_COMPACK, o_dat_out_idx, 0);
              q_rsp[q_rsp.size()-1].addr = op.line;
              q_rsp[q_rsp.size()-1].t_ready = now + longint'(compack_delay);
            end
          end
          D_WRITEDATA: home.writedata(o_dat_out_id, o_dat_out_data, o_dat_out_poison);
          D_WRITEDATACANCEL: home.write_cancel(o_dat_out_id);
          D_SNPDATA_I, D_SNPDATA_S:
          home.bridge_snoop_resp(o_dat_out_id, o_dat_out_opcode == D_SNPDATA_S, 1,
                                 o_dat_out_data, o_dat_out_poison);
          default: check(0, $sformatf("s%0d bridge data opcode %0d", s, o_dat_out_opcode));
        endcase
      end
    endfunction

    function void core_response(tb_op op, bit [2:0] opc, bit [9:0] idx);
      tb_core c = cores[op.c];
      case (opc)
        R_COMPDBID: begin
          check(op.sent == F_WB, $sformatf("s%0d CompDBID to a non-WriteBack", s));
          if (c.cancels_write(op.line)) push_dat(D_WRITEDATACANCEL, idx, 0, '0, 2'b00, 0);
          else push_dat(D_WRITEDATA, idx, 0, c.data[op.line], c.poison[op.line], 0);
          if (c.state(op.line) == ST_WB) c.set_state(op.line, ST_I);
          c.finish(op, OUT_OK);
        end
        R_COMP: begin
          check(op.sent == F_WB || op.sent == F_EV, $sformatf(
                "s%0d Comp to a read of line %0h", s, op.line));
          if (c.state(op.line) == ST_WB) c.set_state(op.line, ST_I);
          c.finish(op, OUT_OK);
        end
        default: begin
          if (op.sent == F_WB) begin
            if (c.state(op.line) == ST_WB) c.set_state(op.line, ST_I);
            rf.unknown[op.line] = 1;
          end
          c.finish(op, OUT_ERR);
        end
      endcase
    endfunction

    function void drive_in(ref bit v, ref tb_fmsg cur, ref tb_fmsg q[$]);
      if (v) return;
      cur = null;
      if (q.size() > 0 && q[0].t_ready <= now && !chance(bp_in)) begin
        v = 1;
        cur = q[0];
      end
    endfunction

    // bridge inputs for the next cycle
    function void drive();
      if (reset_next) begin
        // The bridge still transfers at the edge before its reset, so its work is dropped only
        // once that edge has been sampled and the agents have answered it.
        if (!in_reset) abandon_bridge();
        i_req_valid = 0;
        i_snp_valid = 0;
        i_rsp_valid = 0;
        i_dat_valid = 0;
        i_req_out_ready = 0;
        i_snp_out_ready = 0;
        i_rsp_out_ready = 0;
        i_dat_out_ready = 0;
        return;
      end
      drive_in(i_req_valid, i_req, q_req);
      drive_in(i_snp_valid, i_snp, q_snp);
      drive_in(i_rsp_valid, i_rsp, q_rsp);
      drive_in(i_dat_valid, i_dat, q_dat);
      i_req_out_ready = !chance(bp_out) && !hold_req_out;
      i_snp_out_ready = !chance(bp_out) && !hold_snp_out;
      i_rsp_out_ready = !chance(bp_out);
      i_dat_out_ready = !chance(bp_out) && !hold_dat_out;
    endfunction

    function void step();
      sample();
      home.step();
      for (int c = 0; c < 2; c++) cores[c].step();
      drive();
    endfunction

    function bit idle();
      return cores[0].idle() && cores[1].idle();
    endfunction

    // the drain asks the caches to drop every line homed in the far socket
    function void flush_remote();
      int n = 0;
      for (int c = 0; c < 2; c++) begin
        tb_line_t lines[$];
        foreach (cores[c].st[line]) if (home_of(line) != s && cores[c].st[line] != ST_I)
          lines.push_back(line);
        foreach (lines[k]) begin
          // The far drain writes held-E lines poisoned, so their value is gone. A home core
          // that has stored to the line since the link went down was granted it after that
          // write, because the home snooped the far drain first, so its value stands.
          if ((cores[c].st[lines[k]] == ST_E || cores[c].st[lines[k]] == ST_WB) &&
              !rf.home_stored.exists(lines[k]))
            rf.poisoned[lines[k]] = 1;
          cores[c].set_state(lines[k], ST_I);
          n++;
        end
      end
      note($sformatf("s%0d flush dropped %0d remote lines", s, n));
    endfunction

    // a reset of this bridge alone loses every transaction it held
    function void abandon_bridge();
      tb_txn keep[$];
      int n = 0;
      for (int c = 0; c < 2; c++) begin
        tb_op lost[$];
        foreach (cores[c].out_ops[t]) if (cores[c].out_ops[t].remote) lost.push_back(cores[c].out_ops[t]);
        foreach (lost[k]) begin
          if (cores[c].state(lost[k].line) == ST_WB) begin
            cores[c].set_state(lost[k].line, ST_I);
            rf.unknown[lost[k].line] = 1;
          end
          cores[c].finish(lost[k], OUT_LOST);
          n++;
        end
      end
      // Lines of this socket that the far socket holds unique are lost without poison, because
      // the reset leaves no filter to sweep. The home keeps an older value.
      for (int c = 0; c < 2; c++) begin
        foreach (rf.cores[1-s][c].st[line]) begin
          if (home_of(line) == s
              && (rf.cores[1-s][c].st[line] == ST_E || rf.cores[1-s][c].st[line] == ST_WB))
            rf.unknown[line] = 1;
        end
      end
      q_req.delete();
      q_snp.delete();
      q_rsp.delete();
      q_dat.delete();
      i_req_valid = 0;
      i_snp_valid = 0;
      i_rsp_valid = 0;
      i_dat_valid = 0;
      // A far WriteBack dropped here loses its data, so the home keeps an older value.
      foreach (home.pending[k]) begin
        if (home.pending[k].src != SRC_BRIDGE) keep.push_back(home.pending[k]);
        else if (home.pending[k].op == F_WB) rf.unknown[home.pending[k].line] = 1;
      end
      home.pending = keep;
      begin
        tb_txn drop[$];
        foreach (home.by_idx[i]) if (home.by_idx[i].src == SRC_BRIDGE) drop.push_back(home.by_idx[i]);
        foreach (drop[k]) begin
          if (drop[k].op == F_WB) rf.unknown[drop[k].line] = 1;
          home.done(drop[k]);
        end
      end
      note($sformatf("s%0d bridge reset: %0d requests at the bridge abandoned", s, n));
    endfunction
  endclass

endpackage
