package tb_link_pkg;
  import tb_pkg::*;

  localparam int ACT_KEEP = 0, ACT_DROP = 1, ACT_HOLD = 2, ACT_DUP = 3;

  // error causes
  localparam int C_BAD_HEADER = 1, C_BAD_CONTROL = 2, C_UNKNOWN_OP = 3, C_ORPHAN = 4;
  localparam int C_DUPLICATE = 5, C_LATE = 6, C_BEAT_COUNT = 7, C_ILLEGAL_SNOOP = 8;
  localparam int C_EXCESS_CREDIT = 9, C_POOL_OVERRUN = 10, C_FLAGGED = 11, C_DUP_FAR_TAG = 12;
  localparam int C_TIMEOUT = 13, C_GEN_EXHAUSTED = 14, C_LINK_DOWN = 15, C_CREDIT_TIMEOUT = 16;

  // injected fault kinds
  localparam int K_BAD_SLOT = 1, K_BAD_GROUP = 2, K_BAD_CTRL = 3, K_UNK_FULL = 4;
  localparam int K_UNK_GROUP = 5, K_ORPHAN_RSP = 6, K_ORPHAN_DAT = 7, K_DUP_RSP = 8;
  localparam int K_DUP_DAT = 9, K_BEAT_CUT = 10, K_BEAT_COUNT = 11, K_BEAT_UNANNOUNCED = 12;
  localparam int K_BEAT_CHECK = 13, K_ILLEGAL_SNOOP = 14, K_EXCESS_CREDIT = 15;
  localparam int K_FLAG_HDR = 16, K_FLAG_DAT = 17, K_DUP_REQ = 18;
  localparam int NUM_RANDOM_KINDS = 19;

  // placed only by directed tests, never by the random fault stream
  localparam int K_POOL_OVERRUN = 19;

  // not injected: the answer to a Cancel or SnpCancel that its sender resent
  localparam int K_CANCEL_AGAIN = 20;
  localparam int NUM_KINDS = 21;

  function automatic string kind_name(int k);
    case (k)
      K_BAD_SLOT: return "bad header (slot crc)";
      K_BAD_GROUP: return "bad header (group crc)";
      K_BAD_CTRL: return "bad control word";
      K_UNK_FULL: return "unknown opcode (full slot)";
      K_UNK_GROUP: return "unknown opcode (group or slot format)";
      K_ORPHAN_RSP: return "orphan response (header)";
      K_ORPHAN_DAT: return "orphan response (data)";
      K_DUP_RSP: return "duplicate response (header)";
      K_DUP_DAT: return "duplicate response (data)";
      K_BEAT_CUT: return "wrong beat count (burst cut short)";
      K_BEAT_COUNT: return "wrong beat count (data count)";
      K_BEAT_UNANNOUNCED: return "wrong beat count (unannounced flit)";
      K_BEAT_CHECK: return "wrong beat count (data check)";
      K_ILLEGAL_SNOOP: return "illegal snoop result";
      K_EXCESS_CREDIT: return "excess credit";
      K_FLAG_HDR: return "flagged header flit";
      K_FLAG_DAT: return "flagged data flit";
      K_DUP_REQ: return "reused far tag";
      K_POOL_OVERRUN: return "pool overrun";
      K_CANCEL_AGAIN: return "answer to a resent cancel";
      default: return "none";
    endcase
  endfunction

  // one record the receiving bridge must log
  class tb_fault;
    int kind;
    int cause;
    int alt_cause;
    int cls;
    int op;
    int tag;
    int gen;
    int flit;
    bit chk_cls;
    bit chk_op;
    bit chk_tag;
    bit chk_gen;
    bit chk_flit;
    longint t;
    bit matched;

    function new(int kind, int cause);
      this.kind = kind;
      this.cause = cause;
      alt_cause = cause;
      cls = 0;
      op = 0;
      tag = 0;
      gen = 0;
      flit = 0;
      chk_cls = 1;
      chk_op = 1;
      chk_tag = 1;
      chk_gen = 1;
      chk_flit = 1;
      matched = 0;
    endfunction

    function void from_msg(tb_msg m);
      cls = m.cls();
      op = m.is_dat ? int'(m.op[2:0]) : int'(m.op);
      tag = int'(m.tag);
      gen = int'(m.gen);
    endfunction

    function string str();
      return $sformatf("%s: cause %0d class %0d opcode %0h tag %0d gen %0d flit %0d (t %0d)",
                       kind_name(kind), cause, cls, op, tag, gen, flit, t);
    endfunction
  endclass

  // one record read from a bridge's error log
  class tb_logrec;
    int s;
    int cause;
    int cls;
    int op;
    int tag;
    int gen;
    int flit;
    longint t;
    bit matched;

    function string str();
      return $sformatf("s%0d cause %0d class %0d opcode %0h tag %0d gen %0d flit %0d (read at %0d)",
                       s, cause, cls, op, tag, gen, flit, t);
    endfunction
  endclass

  // an extra flit placed into the stream
  class tb_raw;
    tb_flit_t flit;
    bit is_data;
    bit err;
    bit lost;
    tb_fault f;
  endclass

  // a message seen on the link, with the edge it was sampled at
  class tb_seen;
    longint t;
    tb_msg msg;
    bit data_flit;
  endclass

  // one direction of the link: the flits of socket src towards the other socket
  class tb_link_dir;
    int src;
    int delay;
    bit was_up;

    // scrambler state of the sender, of the output stream and of the receiver
    bit [63:0] in_scr;
    bit [63:0] out_scr;
    bit [63:0] rcv_scr;

    // monitor of the sender's stream
    tb_msg in_expect[$];
    int in_cnt[TB_NUM_TYPES];
    bit check_rc;
    bit check_format;
    int unannounced_run;

    // output stream
    tb_flit_t out_flit[$];
    longint out_time[$];
    bit out_data[$];
    tb_msg out_msg[$][$];
    int out_pending;
    int fwd_cnt[TB_NUM_TYPES];

    // credits on their way to the other socket, held back until crd_hold_until
    bit [14:0] crd_val[$];
    longint crd_time[$];
    longint crd_hold_until;

    // credits of a type with a gap pass one at a time, gap to gap plus spread cycles apart,
    // and until crd_flood_until one unearned credit of every type is added in each cycle
    int crd_gap[TB_NUM_TYPES];
    int crd_gap_spread[TB_NUM_TYPES];
    int crd_owed[TB_NUM_TYPES];
    longint crd_next[TB_NUM_TYPES];
    longint crd_flood_until;

    // message edits
    int drop_n[4];
    int dup_n[4];
    longint hold_until[4];
    int flag_n;
    int flag_dat_at;
    int corrupt_n;
    int damage_dat_n;
    int lose_dat_n;
    int burst_bad_n;
    int burst_bad_mode;
    int rate_drop;
    int rate_dup;
    int rate_flag;
    int rate_corrupt;
    int drop_op_n[32];
    int flag_hdr_dat_op;
    int flag_hdr_dat_n;
    tb_msg hold_q[$];
    tb_msg inject_q[$];

    // The link never reorders, so a held message holds every later message of every class
    // behind it. Held messages leave in arrival order, each header flit's messages together.
    tb_msg hold_data_wait[$];
    int in_seq;
    int out_seq;
    tb_raw raw_q[$];
    int faults_injected;
    bit out_err[$];
    tb_fault out_exp[$][$];

    // random bad messages, per 100,000 messages, spread over the enabled kinds
    int fault_rate;
    bit kind_en[NUM_KINDS];
    int kind_next;
    int kind_count[NUM_KINDS];
    bit cut_ok;
    tb_fault cut_pend;

    // A second SnpCancelAck since its SnpCancel last left is logged as a duplicate or orphan
    // response. A second CancelAck is dropped without a record, because a Cancel copy can cross
    // the first answer on the link. Marks the answers delivered since the cancel was last sent.
    bit predict_cancel_again;
    bit cancel_answered[2][256][8];

    // receiver's view of the output stream
    int rcv_expect;
    bit rcv_unannounced;
    int emit_cnt;

    // records the receiving bridge must log, credits to take back
    tb_fault recs[$];
    int steal[TB_NUM_TYPES];
    int crd_inj;
    int crd_inj_age;
    int cut_check;

    // logs and statistics
    bit log_en;
    tb_seen sent_log[$];
    tb_seen recv_log[$];
    int n_hdr;
    int n_hdr_with_data;
    int n_data;
    int n_lines;
    int n_cls[4];
    int dlv_expect;
    int dlv_burst;
    bit dlv_last_data;

    // messages as they leave the sender and reach the receiver, kept for the cover monitor
    bit keep_events;
    tb_msg departed[$];
    tb_msg arrived[$];

    // values driven towards the receiver after this edge
    bit rx_valid;
    tb_flit_t rx_flit;
    bit rx_err;
    bit [14:0] rx_crd;

    function new(int src, int delay);
      this.src = src;
      this.delay = delay;
      check_rc = 1;
      check_format = 1;
      flag_n = 0;
      flag_dat_at = 0;
      corrupt_n = 0;
      damage_dat_n = 0;
      lose_dat_n = 0;
      burst_bad_n = 0;
      burst_bad_mode = 0;
      rate_drop = 0;
      rate_dup = 0;
      rate_flag = 0;
      rate_corrupt = 0;
      faults_injected = 0;
      fault_rate = 0;
      predict_cancel_again = 0;
      kind_next = 1;
      cut_ok = 0;
      for (int k = 0; k < NUM_KINDS; k++) begin
        kind_en[k] = 0;
        kind_count[k] = 0;
      end
      log_en = 0;
      keep_events = 0;
      crd_hold_until = 0;
      crd_flood_until = 0;
      flag_hdr_dat_op = 0;
      flag_hdr_dat_n = 0;
      foreach (drop_op_n[k]) drop_op_n[k] = 0;
      for (int t = 0; t < TB_NUM_TYPES; t++) begin
        crd_gap[t] = 0;
        crd_gap_spread[t] = 0;
      end
      for (int c = 0; c < 4; c++) begin
        n_cls[c] = 0;
        drop_n[c] = 0;
        dup_n[c] = 0;
        hold_until[c] = 0;
      end
      clear();
    endfunction

    function void clear();
      in_scr = TB_SCRAMBLE_SEED;
      out_scr = TB_SCRAMBLE_SEED;
      rcv_scr = TB_SCRAMBLE_SEED;
      in_expect.delete();
      out_flit.delete();
      out_time.delete();
      out_data.delete();
      out_msg.delete();
      crd_val.delete();
      crd_time.delete();
      for (int t = 0; t < TB_NUM_TYPES; t++) begin
        crd_owed[t] = 0;
        crd_next[t] = 0;
      end
      hold_q.delete();
      hold_data_wait.delete();
      in_seq = 0;
      out_seq = 0;
      inject_q.delete();
      raw_q.delete();
      out_err.delete();
      out_exp.delete();
      out_pending = 0;
      dlv_expect = 0;
      dlv_burst = 0;
      dlv_last_data = 0;
      rcv_expect = 0;
      rcv_unannounced = 0;
      emit_cnt = 0;
      cut_pend = null;
      owed.delete();
      crd_inj = -1;
      crd_inj_age = 0;
      for (int t = 0; t < TB_NUM_TYPES; t++) steal[t] = 0;
      foreach (cancel_answered[k, t, g]) cancel_answered[k][t][g] = 0;
      unannounced_run = 0;
      for (int t = 0; t < TB_NUM_TYPES; t++) begin
        in_cnt[t] = 0;
        fwd_cnt[t] = 0;
      end
      rx_valid = 0;
      rx_err = 0;
      rx_crd = 0;
      rx_flit = '0;
    endfunction

    function tb_fault msg_fault(tb_msg m, int num);
      tb_fault f;
      case (m.fault)
        K_ILLEGAL_SNOOP: f = new(m.fault, C_ILLEGAL_SNOOP);
        K_DUP_REQ: f = new(m.fault, C_DUP_FAR_TAG);
        K_POOL_OVERRUN: f = new(m.fault, C_POOL_OVERRUN);
        K_ORPHAN_RSP, K_ORPHAN_DAT: f = new(m.fault, C_ORPHAN);
        default: begin
          // a duplicate that meets a reused entry is an orphan
          f = new(m.fault, C_DUPLICATE);
          f.alt_cause = C_ORPHAN;
        end
      endcase
      f.from_msg(m);
      f.flit = num;
      return f;
    endfunction

    // the receiver's flit classification, as far as the records need it
    function void rcv_model(tb_flit_t flit, bit is_data, bit err, int num, ref tb_fault exps[$]);
      tb_hdr h;
      tb_flit_t mask;
      bit hdr;
      hdr = !is_data && hdr_flit(flit);
      mask = scr_flit(rcv_scr, flit, hdr);
      if (!hdr) begin
        if (rcv_expect > 0) begin
          if (is_data) rcv_expect--;
          else if (!err && damaged_hdr(flit)) rcv_cut(num, exps);
          else rcv_consume(flit, mask, num, exps);
        end else if (is_data || flit[15:0] != TB_SYNC) begin
          // only a data flit of a cut burst has no record of its own
          if (is_data && !rcv_unannounced) begin
            tb_fault f = new(K_BEAT_UNANNOUNCED, C_BEAT_COUNT);
            f.cls = 3;
            f.flit = num;
            exps.push_back(f);
          end
          rcv_unannounced = 1;
        end else begin
          rcv_unannounced = 0;
        end
        return;
      end
      rcv_unannounced = 0;
      h = decode_hdr(flit);

      // only a clean interleaved header flit keeps the burst going
      if (rcv_expect > 0 && (err || h.dcount != 0 || !is_header(h, 1))) rcv_cut(num, exps);
      if (rcv_expect == 0 && !err) rcv_expect = int'(h.dcount);
    endfunction

    // the burst cut short by flit num
    function void rcv_cut(int num, ref tb_fault exps[$]);
      if (cut_pend == null) begin
        cut_pend = new(K_BEAT_CUT, C_BEAT_COUNT);
        cut_pend.cls = 3;
        cut_pend.chk_op = 0;
        cut_pend.chk_tag = 0;
        cut_pend.chk_gen = 0;
        cut_pend.chk_flit = 0;
      end
      cut_pend.flit = num;
      exps.push_back(cut_pend);
      cut_pend = null;
      rcv_expect = 0;
    endfunction

    // A header flit damaged in its control word: the sync matches, the control CRC fails, and
    // a slot read as a full slot passes its CRC. While data is expected it cuts the burst
    // short and is dropped as a bad control word, whose record comes with the flit.
    function bit damaged_hdr(tb_flit_t flit);
      if (flit[15:0] != TB_SYNC || hdr_flit(flit)) return 0;
      for (int i = 0; i < 4; i++) begin
        bit [105:0] s = flit[TB_SLOT_BASE+TB_SLOT_W*i+:TB_SLOT_W];
        if (s[105:90] == 16'(crc_bits({422'd0, s[89:0]}, 89, 90, 16, TB_CRC16_POLY, TB_CRC16_INIT)))
          return 1;
      end
      return 0;
    endfunction

    // a flit taken as the missing line of a cut burst
    function void rcv_consume(tb_flit_t flit, tb_flit_t mask, int num, ref tb_fault exps[$]);
      rcv_expect--;
      if (cut_pend != null && rcv_expect == 0) begin
        if (crc7_of(flit ^ mask) != 7'(cut_check)) begin
          cut_pend.flit = num;
          exps.push_back(cut_pend);
        end
        cut_pend = null;
      end
    endfunction

    // damage flips bits on the link, after the sender's scrambler has taken the flit
    function void emit(tb_flit_t flit, bit is_data, tb_msg msgs[$], bit err = 0,
                       tb_fault f = null, bit lost = 0, tb_flit_t damage = '0);
      tb_flit_t mask;
      tb_fault exps[$];
      int num;
      int pass_max;
      pass_max = 0;
      if (is_data) begin
        mask = scr_next(out_scr);
        flit = flit ^ mask;
      end else begin
        void'(scr_flit(out_scr, flit, hdr_flit(flit)));
      end
      flit = flit ^ damage;

      // the sender sent it, the link controller never presents it
      if (lost) return;

      num = emit_cnt % 65536;
      emit_cnt++;
      if (f != null) begin
        f.flit = num;
        exps.push_back(f);
      end
      if (!is_data)
        foreach (msgs[k])
          if (msgs[k].fault != 0 && (!msgs[k].is_dat || msgs[k].counted)) begin
            exps.push_back(msg_fault(msgs[k], num));
            msgs[k].fault = 0;
          end
      rcv_model(flit, is_data, err, num, exps);

      // the sender's messages leave in the order they came
      if (!is_data)
        foreach (msgs[k])
          if (msgs[k].seq > 0) begin
            check(msgs[k].seq > out_seq, $sformatf(
                  "tx%0d link model passed message %0d (%s) after message %0d", src, msgs[k].seq,
                  msgs[k].str(), out_seq));
            pass_max = (msgs[k].seq > pass_max) ? msgs[k].seq : pass_max;
          end
      if (pass_max > out_seq) out_seq = pass_max;

      out_flit.push_back(flit);
      out_time.push_back(now + longint'(delay) - 1);
      out_data.push_back(is_data);
      out_msg.push_back(msgs);
      out_err.push_back(err);
      out_exp.push_back(exps);
    endfunction

    // credits of the sender towards the receiver, as the link sees them
    virtual function int credit_room(int t);
      return 1000;
    endfunction

    virtual function int far_size(int t);
      return 0;
    endfunction

    virtual function bit snoop_unique_live(bit [7:0] tag, bit [2:0] gen);
      return 0;
    endfunction

    // kinds in turn; a kind that does not fit here waits for the next message where it does
    int owed[$];

    function int next_kind(bit [NUM_KINDS-1:0] fits);
      int k;
      foreach (owed[i])
        if (fits[owed[i]]) begin
          k = owed[i];
          owed.delete(i);
          return k;
        end
      if (!roll()) return 0;
      for (int n = 0; n < NUM_RANDOM_KINDS; n++) begin
        k = 1 + (kind_next - 1 + n) % (NUM_RANDOM_KINDS - 1);
        if (kind_en[k]) begin
          kind_next = 1 + k % (NUM_RANDOM_KINDS - 1);
          if (fits[k]) return k;
          if (owed.size() < 16) owed.push_back(k);
          return 0;
        end
      end
      return 0;
    endfunction

    function bit roll();
      return fault_rate > 0 && rnd_range(100000) < fault_rate;
    endfunction

    // kinds that add a message or flit of their own
    function bit [NUM_KINDS-1:0] extra_kinds();
      bit [NUM_KINDS-1:0] v;
      v = '0;
      v[K_BAD_SLOT] = 1;
      v[K_BAD_GROUP] = 1;
      v[K_BAD_CTRL] = 1;
      v[K_UNK_FULL] = 1;
      v[K_UNK_GROUP] = 1;
      v[K_ORPHAN_RSP] = credit_room(T_RSP) >= 6;
      v[K_ORPHAN_DAT] = credit_room(T_DAT) >= 16;
      v[K_BEAT_COUNT] = 1;
      v[K_BEAT_UNANNOUNCED] = 1;
      v[K_FLAG_HDR] = 1;
      v[K_EXCESS_CREDIT] = crd_inj < 0;
      return v;
    endfunction

    function tb_raw raw_hdr(tb_hdr h, bit err, tb_fault f);
      tb_raw r = new();
      h.rc_type = 3'd7;
      r.flit = encode_hdr(h);
      r.is_data = 0;
      r.err = err;
      r.lost = 0;
      r.f = f;
      return r;
    endfunction

    function tb_raw raw_data();
      tb_raw r = new();
      r.flit = {16{rnd()}};
      r.is_data = 1;
      r.err = 0;
      r.lost = 0;
      r.f = null;
      return r;
    endfunction

    // mask that a data flit sent next would carry
    function tb_flit_t data_mask_next();
      bit [63:0] s = out_scr;
      return scr_next(s);
    endfunction

    // A header flit with data count 0 and one full slot whose CRC fails, for the inside of a
    // burst. Mode 0 chooses the slot CRC so that the flit, taken as the next data flit, passes
    // the check of that line; the other modes flip one to three slot bits at random.
    function tb_flit_t burst_bad_hdr(bit [6:0] line_check, int mode);
      tb_hdr h = new();
      tb_flit_t f;
      tb_flit_t mask;
      bit [15:0] good;
      bit [6:0] base;
      bit [6:0] delta[16];
      tb_hdr d;
      int crc_lo = TB_SLOT_BASE + 90;
      h.fmt[0] = 2'd1;
      h.full[0] = new_full(L_COMP, 8'(rnd()), 3'(rnd()), '0, 0);
      h.rc_type = 3'd7;
      f = encode_hdr(h);
      good = f[crc_lo+:16];
      if (mode != 0) begin
        int n = 1 + rnd_range(3);
        for (int k = 0; k < n; k++) f[TB_SLOT_BASE+rnd_range(106)] ^= 1'b1;
        // flips that cancel leave the slot whole
        d = decode_hdr(f);
        if (d.slot_ok[0]) f[crc_lo] ^= 1'b1;
        return f;
      end

      // the data check is affine in the slot CRC bits
      mask = data_mask_next();
      f[crc_lo+:16] = '0;
      base = crc7_of(f ^ mask);
      for (int b = 0; b < 16; b++) begin
        tb_flit_t e = f;
        e[crc_lo+b] = 1'b1;
        delta[b] = crc7_of(e ^ mask) ^ base;
      end
      for (int v = 1; v < 65536; v++) begin
        bit [6:0] c = base;
        bit [15:0] bits = 16'(v);
        if (bits == good) continue;
        for (int b = 0; b < 16; b++) if (bits[b]) c ^= delta[b];
        if (c == line_check) begin
          f[crc_lo+:16] = bits;
          break;
        end
      end
      return f;
    endfunction

    function void add_line(tb_hdr h, int slot, bit [2:0] op, bit [7:0] tag, bit [2:0] gen);
      tb_msg l = new_dat(op, tag, gen, 2'd0, {16{rnd()}});
      l.slot = slot;
      h.lines.push_back(l);
    endfunction

    // build and queue one bad message of kind k
    function void inject_extra(int k);
      tb_hdr h = new();
      tb_fault f;
      bit [7:0] tag;
      bit [2:0] gen;
      tag = 8'(rnd());
      gen = 3'(rnd());
      case (k)
        K_BAD_SLOT: begin
          bit [4:0] ops[6] = '{L_COMP, L_COMPDBID, L_ERR, L_SNPRESP_I, L_RS, L_SNPS};
          bit [4:0] op = ops[rnd_range(6)];
          h.fmt[0] = 2'd1;
          h.full[0] = new_full(op, tag, gen, '0, 0);
          h.bad_slot[0] = 1;
          f = new(k, C_BAD_HEADER);
          f.from_msg(h.full[0]);
          raw_q.push_back(raw_hdr(h, 0, f));
        end
        K_BAD_GROUP, K_UNK_GROUP: begin
          bit [2:0] op;
          int form = (k == K_UNK_GROUP) ? rnd_range(3) : 0;
          op = (k == K_BAD_GROUP) ? 3'(1 + rnd_range(5)) : (rnd_range(3) == 0 ? 3'd0 :
                                                             (rnd_range(2) == 0 ? 3'd0 : 3'd7));
          f = new(k, (k == K_BAD_GROUP) ? C_BAD_HEADER : C_UNKNOWN_OP);
          f.cls = 3;
          if (form == 2) begin
            // reserved slot format, nothing to take from the slot
            h.fmt[1] = 2'd3;
            f.cls = 0;
            f.chk_cls = 0;
            raw_q.push_back(raw_hdr(h, 0, f));
          end else if (form == 1) begin
            // known opcode, count 0
            op = 3'(1 + rnd_range(5));
            h.fmt[0] = 2'd2;
            h.gop[0] = op;
            h.gcount[0] = 0;
            f.op = int'(op);
            raw_q.push_back(raw_hdr(h, 0, f));
          end else begin
            h.fmt[0] = 2'd2;
            h.gop[0] = op;
            h.gcount[0] = 3'd1;
            add_line(h, 0, op, tag, gen);
            h.dcount = 5'd1;
            h.bad_group = (k == K_BAD_GROUP);
            f.op = int'(op);
            f.tag = int'(tag);
            f.gen = int'(gen);
            raw_q.push_back(raw_hdr(h, 0, f));
            raw_q.push_back(raw_data());
          end
        end
        K_BAD_CTRL: begin
          h.bad_ctrl = 1;
          f = new(k, C_BAD_CONTROL);
          raw_q.push_back(raw_hdr(h, 0, f));
        end
        K_UNK_FULL: begin
          bit [4:0] ops[11] = '{5'h00, 5'h04, 5'h06, 5'h07, 5'h0b, 5'h0f, 5'h17, 5'h18, 5'h1a,
                                5'h1e, 5'h1f};
          bit [4:0] op = ops[rnd_range(11)];
          h.fmt[0] = 2'd1;
          h.full[0] = new_full(op, tag, gen, '0, 0);
          f = new(k, C_UNKNOWN_OP);
          f.from_msg(h.full[0]);
          // the class of an unknown opcode is not defined
          f.chk_cls = 0;
          raw_q.push_back(raw_hdr(h, 0, f));
        end
        K_ORPHAN_RSP: begin
          bit [4:0] ops[4] = '{L_COMP, L_COMPDBID, L_ERR, L_SNPRESP_I};
          bit [4:0] op = ops[rnd_range(4)];
          tb_msg m;
          if (op == L_SNPRESP_I) tag = 8'(32 + rnd_range(224));
          else tag = 8'(128 + rnd_range(128));
          m = new_full(op, tag, gen, '0, 0);
          m.fault = k;
          m.counted = 1;
          steal[T_RSP]++;
          inject_q.push_back(m);
        end
        K_ORPHAN_DAT: begin
          bit [2:0] op = 3'(1 + rnd_range(5));
          tb_msg m;
          if (op >= D_SNPDATA_I) tag = 8'(32 + rnd_range(224));
          else tag = 8'(128 + rnd_range(128));
          m = new_dat(op, tag, gen, 2'd0, {16{rnd()}});
          m.fault = k;
          m.counted = 1;
          steal[T_DAT]++;
          inject_q.push_back(m);
        end
        K_BEAT_COUNT: begin
          h.dcount = 5'd1;
          f = new(k, C_BEAT_COUNT);
          f.cls = 3;
          f.chk_op = 0;
          f.chk_tag = 0;
          f.chk_gen = 0;
          raw_q.push_back(raw_hdr(h, 0, f));
          raw_q.push_back(raw_data());
        end
        K_BEAT_UNANNOUNCED: begin
          tb_raw r = raw_data();
          r.is_data = 0;
          if (r.flit[15:0] == TB_SYNC) r.flit[0] = ~r.flit[0];
          f = new(k, C_BEAT_COUNT);
          f.cls = 3;
          r.f = f;
          raw_q.push_back(r);
          // a valid header ends the run of unannounced flits
          begin
            tb_hdr e = new();
            raw_q.push_back(raw_hdr(e, 0, null));
          end
        end
        K_FLAG_HDR: begin
          f = new(k, C_FLAGGED);
          raw_q.push_back(raw_hdr(h, 1, f));
        end
        K_EXCESS_CREDIT: begin
          crd_inj = rnd_range(3);
          crd_inj_age = 0;
        end
        default: ;
      endcase
    endfunction

    // a request beyond the credits the sender holds, for a receiver whose pool is full
    function void inject_overrun(bit [4:0] op, bit [7:0] tag, bit [2:0] gen, tb_line_t addr,
                                 bit shared);
      tb_msg m = new_full(op, tag, gen, addr, shared);
      m.fault = K_POOL_OVERRUN;
      m.counted = 1;
      kind_count[K_POOL_OVERRUN]++;
      inject_q.push_back(m);
    endfunction

    function void cancel_answer(tb_msg m);
      int k = (m.op == L_SNPCANCELACK) ? 1 : 0;
      if (k == 1 && cancel_answered[k][m.tag][m.gen]) begin
        tb_fault f = new(K_CANCEL_AGAIN, C_DUPLICATE);
        f.alt_cause = C_ORPHAN;
        f.from_msg(m);
        f.chk_flit = 0;
        f.t = now;
        recs.push_back(f);
        faults_injected++;
        kind_count[K_CANCEL_AGAIN]++;
      end
      cancel_answered[k][m.tag][m.gen] = 1;
    endfunction

    function tb_fault line_fault(int k, int cause, tb_msg m);
      tb_fault f = new(k, cause);
      f.from_msg(m);
      return f;
    endfunction

    function bit held_ahead();
      return hold_q.size() > 0 || inject_q.size() > 0;
    endfunction

    function bit data_due(tb_msg m);
      foreach (hold_data_wait[k]) if (hold_data_wait[k] == m) return 1;
      return 0;
    endfunction

    function int pick_action(int cls);
      if (drop_n[cls] > 0) begin
        drop_n[cls]--;
        return ACT_DROP;
      end
      if (hold_until[cls] > now) return ACT_HOLD;
      if (dup_n[cls] > 0) begin
        dup_n[cls]--;
        return ACT_DUP;
      end
      if (rate_drop > 0 && rnd_range(100000) < rate_drop) begin
        faults_injected++;
        return ACT_DROP;
      end
      if (rate_dup > 0 && rnd_range(100000) < rate_dup) begin
        faults_injected++;
        return ACT_DUP;
      end
      return ACT_KEEP;
    endfunction

    // callbacks filled in by the link owner
    virtual function void on_sent(tb_msg m);
    endfunction

    virtual function void on_spend(int crd_type);
    endfunction

    function void header_in(tb_flit_t flit, tb_hdr h, bit strict);
      bit modified;
      tb_hdr o;
      tb_msg keep_lines[$];
      tb_msg msgs[$];
      tb_msg dups[$];
      int sum;

      if (check_format) begin
        check(h.sync_ok && h.ctrl_ok, $sformatf("tx%0d header control word", src));
        for (int i = 0; i < 4; i++) begin
          check(h.fmt[i] != 2'd3, $sformatf("tx%0d reserved slot format", src));
          if (h.fmt[i] == 2'd1) begin
            check(h.slot_ok[i], $sformatf("tx%0d slot %0d crc", src, i));
            check(full_op_known(h.full[i].op), $sformatf("tx%0d slot %0d opcode %0h", src, i,
                                                         h.full[i].op));
          end
          if (h.fmt[i] == 2'd2) begin
            check(h.gcount[i] >= 1 && h.gcount[i] <= 5, $sformatf("tx%0d group count", src));
            check(h.gop[i] >= 1 && h.gop[i] <= 6, $sformatf("tx%0d group opcode", src));
          end
        end
        if (h.has_group) check(h.group_ok, $sformatf("tx%0d group crc", src));
        check(int'(h.dcount) == h.sum_counts, $sformatf(
              "tx%0d data count %0d vs compact %0d", src, h.dcount, h.sum_counts));
        check(h.dcount <= 20, $sformatf("tx%0d data count above 20", src));
        if (strict) check(h.dcount == 0, $sformatf("tx%0d announced data while data pending", src));
        if (strict)
          check(h.used > 0, $sformatf(
                "tx_empty_in_burst: tx%0d empty header flit while data is pending", src));
        check(h.rc_type <= 4, $sformatf("tx%0d rc_type %0d", src, h.rc_type));
      end

      n_hdr++;
      if (h.lines.size() > 0) n_hdr_with_data++;
      n_lines += h.lines.size();

      if (h.lines.size() > 0) h.lines[h.lines.size()-1].last_line = 1;

      // messages in slot order, which is their arrival order
      modified = 0;
      o = new();
      for (int i = 0; i < 4; i++) begin
        if (h.fmt[i] == 2'd1) begin
          tb_msg m = h.full[i];
          int act;
          m.t_in = now;
          m.seq = ++in_seq;
          m.hdr_num = n_hdr;
          n_cls[m.cls()]++;
          in_cnt[m.crd_type()]++;
          on_spend(m.crd_type());
          on_sent(m);
          if (log_en) begin
            tb_seen e = new();
            e.t = now;
            e.msg = m;
            sent_log.push_back(e);
          end
          if (drop_op_n[m.op] > 0) begin
            drop_op_n[m.op]--;
            act = ACT_DROP;
          end else begin
            act = pick_action(m.cls());
          end
          if (act != ACT_DROP && act != ACT_HOLD && held_ahead()) act = ACT_HOLD;
          m.act = act;
          if (act == ACT_DROP) begin
            fwd_cnt[m.crd_type()]++;
            modified = 1;
          end else if (act == ACT_HOLD) begin
            m.t_release = (hold_until[m.cls()] > now) ? hold_until[m.cls()] : now;
            m.counted = 1;
            hold_q.push_back(m);
            modified = 1;
          end else begin
            if (act == ACT_KEEP && (fault_rate > 0 || owed.size() > 0)) begin
              bit [NUM_KINDS-1:0] fits = extra_kinds();
              int k;
              fits[K_DUP_RSP] = (m.op == L_COMP || m.op == L_COMPDBID || m.op == L_ERR ||
                                 m.op == L_SNPRESP_I || m.op == L_SNPRESP_S) &&
                  credit_room(m.crd_type()) >= 2;
              fits[K_DUP_REQ] = (m.op == L_RS || m.op == L_RU || m.op == L_SNPS ||
                                 m.op == L_SNPU) && credit_room(m.crd_type()) >= 2;
              fits[K_ILLEGAL_SNOOP] = (m.op == L_SNPRESP_I) && snoop_unique_live(m.tag, m.gen);
              k = next_kind(fits);
              if (k == K_DUP_RSP || k == K_DUP_REQ) begin
                act = ACT_DUP;
                m.fault = k;
              end else if (k == K_ILLEGAL_SNOOP) begin
                m.op = L_SNPRESP_S;
                m.fault = k;
                modified = 1;
              end else if (k != 0) begin
                inject_extra(k);
              end
              if (k != 0) kind_count[k]++;
            end
            fwd_cnt[m.crd_type()]++;
            o.fmt[i] = 2'd1;
            o.full[i] = m;
            if (act == ACT_DUP) begin
              tb_msg d = m.copy();
              d.counted = 1;
              d.fault = m.fault;
              m.fault = 0;
              dups.push_back(d);
            end
          end
        end else if (h.fmt[i] == 2'd3) begin
          o.fmt[i] = 2'd3;
        end
        foreach (h.lines[n])
          if (h.lines[n].slot == i) begin
            tb_msg m = h.lines[n];
            m.t_in = now;
            m.seq = ++in_seq;
            m.hdr_num = n_hdr;
            n_cls[3]++;
            in_cnt[T_DAT]++;
            on_spend(T_DAT);
            m.act = pick_action(3);
            if (m.act == ACT_KEEP && (fault_rate > 0 || owed.size() > 0)) begin
              bit [NUM_KINDS-1:0] fits = extra_kinds();
              int k;
              fits[K_DUP_DAT] = credit_room(T_DAT) >= 2;
              fits[K_BEAT_CUT] = cut_ok && m.last_line && cut_pend == null;
              fits[K_BEAT_CHECK] = 1;
              fits[K_FLAG_DAT] = 1;
              k = next_kind(fits);
              if (k == K_DUP_DAT) begin
                m.act = ACT_DUP;
                m.fault = k;
              end else if (k == K_BEAT_CUT || k == K_BEAT_CHECK || k == K_FLAG_DAT) begin
                m.fault = k;
              end else if (k != 0) begin
                inject_extra(k);
              end
              if (k != 0) kind_count[k]++;
            end
            if (m.act != ACT_DROP && m.act != ACT_HOLD && held_ahead()) begin
              m.act = ACT_HOLD;
              m.fault = 0;
            end
            if (m.act == ACT_HOLD) begin
              m.t_release = (hold_until[3] > now) ? hold_until[3] : now;
              m.counted = 1;
              hold_q.push_back(m);
              hold_data_wait.push_back(m);
            end
            in_expect.push_back(m);
            if (m.act == ACT_DROP) fwd_cnt[T_DAT]++;
            if (m.act == ACT_DROP || m.act == ACT_HOLD) modified = 1;
            else begin
              fwd_cnt[T_DAT]++;
              keep_lines.push_back(m);
            end
          end
      end

      if (check_rc && h.rc_type <= 4)
        check(h.rc_count == 8'(in_cnt[h.rc_type]), $sformatf(
              "tx%0d running count %s %0d vs %0d", src, type_name(h.rc_type), h.rc_count,
              8'(in_cnt[h.rc_type])));

      // rebuild the groups of kept lines
      sum = 0;
      for (int i = 0; i < 4; i++) begin
        if (h.fmt[i] == 2'd2) begin
          int cnt = 0;
          foreach (keep_lines[k]) if (keep_lines[k].slot == i) cnt++;
          if (cnt > 0) begin
            o.fmt[i] = 2'd2;
            o.gop[i] = h.gop[i];
            o.gcount[i] = 3'(cnt);
            sum += cnt;
          end
        end
      end
      o.lines = keep_lines;
      o.dcount = 5'(sum);
      o.rc_type = h.rc_type;
      o.rc_count = (h.rc_type <= 4) ? 8'(fwd_cnt[h.rc_type]) : h.rc_count;
      if (o.rc_count != h.rc_count) modified = 1;

      for (int i = 0; i < 4; i++) if (o.fmt[i] == 2'd1) msgs.push_back(o.full[i]);
      foreach (keep_lines[k]) msgs.push_back(keep_lines[k]);

      if (!modified) begin
        emit(flit, 0, msgs);
        out_pending += int'(h.dcount);
      end else begin
        int used = 0;
        for (int i = 0; i < 4; i++) if (o.fmt[i] != 0) used++;
        if (used > 0 || h.used == 0) begin
          emit(encode_hdr(o), 0, msgs);
          out_pending += sum;
        end
      end

      // a damaged header flit ahead of the burst's first data flit
      if (burst_bad_n > 0 && keep_lines.size() > 0) begin
        tb_msg none[$];
        tb_flit_t bad = burst_bad_hdr(keep_lines[0].check, burst_bad_mode);
        tb_hdr bh = decode_hdr(bad);
        tb_fault bf = new(K_BAD_SLOT, C_BAD_HEADER);
        bf.from_msg(bh.full[0]);
        burst_bad_n--;
        emit(bad, 0, none, 0, bf);
      end

      // duplicated header messages follow at once, between data flits if need be
      if (dups.size() > 0) begin
        tb_hdr dh = pack_hdr(dups, 7, 8'd0);
        tb_msg dm[$];
        for (int i = 0; i < 4; i++) if (dh.fmt[i] == 2'd1) begin
          dm.push_back(dh.full[i]);
          fwd_cnt[dh.full[i].crd_type()]++;
          steal[dh.full[i].crd_type()]++;
        end
        dh.rc_type = 3'(dm[0].crd_type());
        dh.rc_count = 8'(fwd_cnt[dm[0].crd_type()]);
        emit(encode_hdr(dh), 0, dm);
      end
    endfunction

    function void data_in(tb_flit_t plain);
      tb_msg m;
      tb_msg none[$];
      tb_msg one[$];
      m = in_expect.pop_front();
      m.data = plain;
      if (check_format)
        check(crc7_of(plain) == m.check, $sformatf("tx%0d data check of tag %0d", src, m.tag));
      n_data++;
      on_sent(m);
      if (log_en) begin
        tb_seen e = new();
        e.t = now;
        e.msg = m;
        e.data_flit = 1;
        sent_log.push_back(e);
      end
      case (m.act)
        ACT_DROP: ;
        ACT_HOLD: begin
          m.counted = 1;
          for (int k = 0; k < hold_data_wait.size(); k++)
            if (hold_data_wait[k] == m) begin
              hold_data_wait.delete(k);
              break;
            end
        end
        default: begin
          one.push_back(m);
          if (m.fault == K_BEAT_CUT) begin
            // the line is announced but its flit never comes
            cut_pend = line_fault(K_BEAT_CUT, C_BEAT_COUNT, m);
            cut_pend.chk_op = 0;
            cut_pend.chk_tag = 0;
            cut_pend.chk_gen = 0;
            cut_pend.chk_flit = 0;
            cut_check = int'(m.check);
            out_pending--;
          end else if (m.fault == K_BEAT_CHECK || damage_dat_n > 0) begin
            tb_flit_t bad = plain;
            if (damage_dat_n > 0) damage_dat_n--;
            bad[rnd_range(512)] ^= 1'b1;
            emit(bad, 1, one, 0, line_fault(K_BEAT_CHECK, C_BEAT_COUNT, m));
            out_pending--;
          end else if (m.fault == K_FLAG_DAT) begin
            tb_fault ff = new(K_FLAG_DAT, C_FLAGGED);
            emit(plain, 1, one, 1, ff);
            out_pending--;
          end else begin
            emit(plain, 1, one, 0, null, lose_dat_n > 0);
            if (lose_dat_n > 0) lose_dat_n--;
            out_pending--;
          end
          m.fault = 0;
          if (m.act == ACT_DUP) begin
            tb_msg d = m.copy();
            d.counted = 1;
            d.fault = K_DUP_DAT;
            steal[T_DAT]++;
            inject_q.push_back(d);
          end
        end
      endcase
    endfunction

    function void flit_in(tb_flit_t flit);
      tb_hdr h;
      tb_flit_t mask;
      bit strict;
      bit hdr;
      hdr = hdr_flit(flit);
      mask = scr_flit(in_scr, flit, hdr);
      strict = in_expect.size() > 0;
      if (hdr) begin
        h = decode_hdr(flit);
        unannounced_run = 0;
        header_in(flit, h, strict);
      end else if (strict) begin
        data_in(flit ^ mask);
      end else begin
        if (check_format && unannounced_run == 0)
          check(0, $sformatf("tx%0d flit is neither header nor announced data", src));
        unannounced_run++;
      end
    endfunction

    function void inject_step();
      tb_msg q[$];
      // held messages whose time has come, oldest first
      while (hold_q.size() > 0 && hold_q[0].t_release <= now && !data_due(hold_q[0]))
        inject_q.push_back(hold_q.pop_front());
      if (out_pending != 0) return;
      while (raw_q.size() > 0 && (rcv_expect == 0 || raw_q[0].is_data)) begin
        tb_msg none[$];
        tb_raw r = raw_q.pop_front();
        emit(r.flit, r.is_data, none, r.err, r.f, r.lost);
      end
      while (inject_q.size() > 0) begin
        tb_hdr h;
        tb_msg msgs[$];
        int t0;
        int num;

        // messages of one sender header flit go out together, and never with others
        num = inject_q[0].hdr_num;
        q.delete();
        while (inject_q.size() > 0 && inject_q[0].hdr_num == num) q.push_back(inject_q.pop_front());
        h = pack_hdr(q, 0, 8'd0);
        while (q.size() > 0) inject_q.push_front(q.pop_back());
        foreach (h.full[i]) if (h.fmt[i] == 2'd1) msgs.push_back(h.full[i]);
        foreach (h.lines[k]) msgs.push_back(h.lines[k]);
        foreach (msgs[k]) if (msgs[k].counted) fwd_cnt[msgs[k].crd_type()]++;
        t0 = msgs[0].crd_type();
        h.rc_type = 3'(t0);
        h.rc_count = 8'(fwd_cnt[t0]);
        emit(encode_hdr(h), 0, msgs);
        out_pending += int'(h.dcount);
        foreach (h.lines[k]) begin
          tb_msg one[$];
          one.push_back(h.lines[k]);
          emit(h.lines[k].data, 1, one);
          out_pending--;
        end
      end
    endfunction

    // one clock edge
    function void step(bit up, bit tx_valid, tb_flit_t tx_flit, bit [14:0] crd);
      rx_valid = 0;
      rx_err = 0;
      rx_crd = 0;
      if (!up) begin
        if (was_up) clear();
        was_up = 0;
        return;
      end
      was_up = 1;

      if (crd != 0) begin
        crd_val.push_back(crd);
        crd_time.push_back(now + longint'(delay) - 1);
      end
      if (crd_time.size() > 0 && crd_time[0] <= now && crd_hold_until <= now) begin
        rx_crd = crd_val.pop_front();
        void'(crd_time.pop_front());
      end
      for (int t = 0; t < TB_NUM_TYPES; t++) begin
        if (crd_gap[t] == 0) continue;
        crd_owed[t] += int'(rx_crd[3*t+:3]);
        rx_crd[3*t+:3] = 3'd0;
        if (crd_owed[t] > 0 && now >= crd_next[t]) begin
          rx_crd[3*t+:3] = 3'd1;
          crd_owed[t]--;
          crd_next[t] = now + longint'(crd_gap[t]) + longint'(rnd_range(crd_gap_spread[t] + 1));
        end
      end
      if (now < crd_flood_until)
        for (int t = 0; t < TB_NUM_TYPES; t++)
          if (rx_crd[3*t+:3] != 3'd7) rx_crd[3*t+:3] = rx_crd[3*t+:3] + 3'd1;

      if (tx_valid) flit_in(tx_flit);
      inject_step();

      if (out_time.size() > 0 && out_time[0] <= now) begin
        tb_msg msgs[$];
        bit is_data;
        rx_valid = 1;
        rx_flit = out_flit.pop_front();
        void'(out_time.pop_front());
        is_data = out_data.pop_front();
        msgs = out_msg.pop_front();
        rx_err = out_err.pop_front();
        if (!is_data && flag_hdr_dat_n > 0)
          foreach (msgs[k])
            if (msgs[k].is_dat && int'(msgs[k].op[2:0]) == flag_hdr_dat_op) begin
              rx_err = 1;
              flag_hdr_dat_n--;
              break;
            end
        // data flits still due at the receiver, for cutting a burst in half
        if (is_data) begin
          if (dlv_expect > 0) dlv_expect--;
        end else begin
          int nl = 0;
          if (predict_cancel_again)
            foreach (msgs[k])
              if (!msgs[k].is_dat && (msgs[k].op == L_CANCELACK || msgs[k].op == L_SNPCANCELACK))
                cancel_answer(msgs[k]);
          foreach (msgs[k]) if (msgs[k].is_dat) nl++;
          if (nl > 0) begin
            dlv_expect = nl;
            dlv_burst = nl;
          end
        end
        dlv_last_data = is_data;
        if (keep_events)
          foreach (msgs[k]) if (is_data == msgs[k].is_dat) arrived.push_back(msgs[k]);
        begin
          tb_fault fs[$] = out_exp.pop_front();
          foreach (fs[k]) begin
            fs[k].t = now;
            recs.push_back(fs[k]);
            faults_injected++;
          end
        end
        // flag_dat_at counts data flits down to the one to flag
        if (is_data && flag_dat_at > 0) begin
          flag_dat_at--;
          if (flag_dat_at == 0) rx_err = 1;
        end
        if (flag_n > 0) begin
          flag_n--;
          rx_err = 1;
        end else if (rate_flag > 0 && rnd_range(100000) < rate_flag) begin
          faults_injected++;
          rx_err = 1;
        end
        if (corrupt_n > 0) begin
          corrupt_n--;
          rx_flit[rnd_range(512)] ^= 1'b1;
        end else if (rate_corrupt > 0 && rnd_range(100000) < rate_corrupt) begin
          faults_injected++;
          rx_flit[rnd_range(512)] ^= 1'b1;
        end
        if (log_en) begin
          foreach (msgs[k]) begin
            tb_seen e = new();
            e.t = now + 1;
            e.msg = msgs[k];
            e.data_flit = is_data;
            recv_log.push_back(e);
          end
        end
      end
    endfunction
  endclass

  // both directions, link state and credit bookkeeping
  class tb_link_sock_dir extends tb_link_dir;
    int granted[TB_NUM_TYPES];
    int spent[TB_NUM_TYPES];
    bit check_credits;
    bit [4:0] req_op[256][8];
    tb_link_sock_dir peer;
    bit check_grants;
    bit [4:0] snp_op[256];
    bit [2:0] snp_gen[256];
    bit snpu_hit;
    int pool_size[TB_NUM_TYPES];

    virtual function int credit_room(int t);
      return granted[t] - spent[t];
    endfunction

    virtual function int far_size(int t);
      return pool_size[t];
    endfunction

    virtual function bit snoop_unique_live(bit [7:0] tag, bit [2:0] gen);
      return snpu_hit;
    endfunction

    function new(int src, int delay);
      super.new(src, delay);
      check_credits = 1;
      check_grants = 1;
      for (int t = 0; t < TB_NUM_TYPES; t++) begin
        granted[t] = 0;
        spent[t] = 0;
      end
      foreach (req_op[i, g]) req_op[i][g] = 0;
      foreach (snp_op[i]) snp_op[i] = 0;
      pool_size = '{8, 8, 8, 104, 128};
      snpu_hit = 0;
    endfunction

    virtual function void on_spend(int crd_type);
      spent[crd_type]++;
      if (check_credits)
        check(spent[crd_type] <= granted[crd_type], $sformatf(
              "tx%0d sent %s message without a credit (%0d spent, %0d granted)", src,
              type_name(crd_type), spent[crd_type], granted[crd_type]));
    endfunction

    bit trace;

    virtual function void on_sent(tb_msg m);
      if (trace) $display("[%0d] link tx%0d %s", now, src, m.str());
      if (keep_events) departed.push_back(m);
      if (!m.is_dat && (m.op == L_RS || m.op == L_RU || m.op == L_WB))
        req_op[m.tag][m.gen] = m.op;
      if (peer != null && !m.is_dat && (m.op == L_CANCEL || m.op == L_SNPCANCEL))
        peer.cancel_answered[(m.op == L_SNPCANCEL) ? 1 : 0][m.tag][m.gen] = 0;
      if (!m.is_dat && (m.op == L_SNPS || m.op == L_SNPU)) begin
        snp_op[m.tag] = m.op;
        snp_gen[m.tag] = m.gen;
      end
      // a snoop answer: remember whether it answers a live SnpUnique, then retire it
      if (peer != null &&
          ((!m.is_dat && (m.op == L_SNPRESP_I || m.op == L_SNPRESP_S)) ||
           (m.is_dat && (m.op[2:0] == D_SNPDATA_I || m.op[2:0] == D_SNPDATA_S)))) begin
        snpu_hit = peer.snp_op[m.tag] == L_SNPU && peer.snp_gen[m.tag] == m.gen;
        peer.snp_op[m.tag] = 0;
      end
      // a timed-out request's tag can be reused under another generation before its late
      // answer passes, so the answer is judged against the request of its own generation
      if (m.is_dat && check_grants && peer != null) begin
        if (m.op[2:0] == D_COMPDATA_E)
          check(peer.req_op[m.tag][m.gen] != L_RS, $sformatf(
                "tx%0d CompData_E for a ReadShared (tag %0d gen %0d)", src, m.tag, m.gen));
      end
    endfunction

    function void clear_credits();
      for (int t = 0; t < TB_NUM_TYPES; t++) begin
        granted[t] = 0;
        spent[t] = 0;
      end
    endfunction
  endclass

  class tb_link;
    tb_link_sock_dir dir[2];
    bit force_down;
    int train;
    int up_count;
    bit up;
    // cycles the controller keeps the link up after a link enable falls
    int hold_up;
    int held;
    // cycles in which direction d returns seven credits of every type, unearned
    int crd_flood[2];

    // cycles the link stays up after a link enable falls, as a controller that first tells
    // its partner
    int linger;
    int linger_left;

    function new(int delay);
      dir[0] = new(0, delay);
      dir[1] = new(1, delay);
      dir[0].peer = dir[1];
      dir[1].peer = dir[0];
      force_down = 0;
      linger = 0;
      linger_left = 0;
      train = 4;
      up_count = 0;
      up = 0;
      hold_up = 0;
      held = 0;
      crd_flood = '{0, 0};
    endfunction

    function void set_delay(int delay);
      dir[0].delay = delay;
      dir[1].delay = delay;
    endfunction

    // sampled sender outputs of both sockets
    function void step(bit en0, bit en1, bit tx_valid0, tb_flit_t tx_flit0, bit [14:0] crd0,
                       bit tx_valid1, tb_flit_t tx_flit1, bit [14:0] crd1);
      bit next_up;
      if (en0 && en1 && !force_down) begin
        if (up_count < train) up_count++;
        linger_left = linger;
        held = 0;
      end else if (up && !force_down && (linger_left > 0 || held < hold_up)) begin
        if (linger_left > 0) linger_left--;
        held++;
      end else begin
        up_count = 0;
        linger_left = 0;
      end
      next_up = (up_count >= train);
      if (!up) begin
        dir[0].clear_credits();
        dir[1].clear_credits();
      end
      dir[0].step(up, tx_valid0, tx_flit0, crd0);
      dir[1].step(up, tx_valid1, tx_flit1, crd1);
      // credits of extra messages are taken back before they reach the sender
      for (int d = 0; d < 2; d++)
        for (int t = 0; t < TB_NUM_TYPES; t++)
          while (dir[d].steal[t] > 0 && dir[1-d].rx_crd[3*t+:3] != 0) begin
            dir[1-d].rx_crd[3*t+:3] = dir[1-d].rx_crd[3*t+:3] - 3'd1;
            dir[d].steal[t]--;
          end

      for (int d = 0; d < 2; d++)
        if (up && crd_flood[d] > 0) begin
          dir[d].rx_crd = '1;
          crd_flood[d]--;
        end

      // credits delivered to a socket refill its own transmitter
      if (up) begin
        for (int t = 0; t < TB_NUM_TYPES; t++) begin
          dir[1].granted[t] += int'(dir[0].rx_crd[3*t+:3]);
          dir[0].granted[t] += int'(dir[1].rx_crd[3*t+:3]);
        end
        // an unearned credit return to a sender whose counter is full
        for (int d = 0; d < 2; d++) begin
          int t = dir[d].crd_inj;
          if (t < 0) continue;
          if (dir[d].credit_room(t) == dir[d].far_size(t) && dir[1-d].rx_crd[3*t+:3] == 0) begin
            tb_fault f = new(K_EXCESS_CREDIT, C_EXCESS_CREDIT);
            f.op = t;
            // a shared credit is logged as REQ, the others as the class of their type
            f.cls = (t == T_SHARED) ? 0 : (t == T_DAT) ? 3 : t;
            f.chk_flit = 0;
            f.t = now;
            dir[1-d].rx_crd[3*t+:3] = 3'd7;
            dir[1-d].recs.push_back(f);
            dir[1-d].faults_injected++;
            dir[d].crd_inj = -1;
          end else if (++dir[d].crd_inj_age > 200) begin
            dir[d].crd_inj = -1;
            dir[d].kind_count[K_EXCESS_CREDIT]--;
          end
        end
      end
      up = next_up;
    endfunction
  endclass

endpackage
