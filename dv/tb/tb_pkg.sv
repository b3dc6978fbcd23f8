package tb_pkg;

  // line addresses are held at the widest PA_WIDTH, and the home socket is the top bit of
  // the design's own line width, set from tb_top before the first cycle
  localparam int TB_LINE_W = 46;
  localparam int TB_ID_W = 10;
  localparam int TB_FLIT_W = 512;
  localparam int TB_NUM_TYPES = 5;

  typedef bit [TB_LINE_W-1:0] tb_line_t;
  typedef bit [TB_FLIT_W-1:0] tb_flit_t;

  // link format, written from the link format notes
  localparam bit [15:0] TB_SYNC = 16'hb8e3;
  localparam int TB_SLOT_BASE = 88;
  localparam int TB_SLOT_W = 106;
  localparam bit [23:0] TB_CRC24_POLY = 24'h864cfb;
  localparam bit [23:0] TB_CRC24_INIT = 24'hb704ce;
  localparam bit [23:0] TB_CRC16_POLY = 24'h001021;
  localparam bit [23:0] TB_CRC16_INIT = 24'h00ffff;
  localparam bit [23:0] TB_CRC7_POLY = 24'h000009;
  localparam bit [23:0] TB_CRC7_INIT = 24'h00007f;
  localparam bit [63:0] TB_SCRAMBLE_SEED = 64'h0123456789abcdef;

  // link opcodes
  localparam bit [4:0] L_RS = 5'h01, L_RU = 5'h02, L_WB = 5'h03, L_CANCEL = 5'h05;
  localparam bit [4:0] L_SNPS = 5'h08, L_SNPU = 5'h09, L_SNPCANCEL = 5'h0a;
  localparam bit [4:0] L_COMP = 5'h10, L_COMPDBID = 5'h11, L_ERR = 5'h12;
  localparam bit [4:0] L_SNPRESP_I = 5'h13, L_SNPRESP_S = 5'h14;
  localparam bit [4:0] L_CANCELACK = 5'h15, L_SNPCANCELACK = 5'h16;

  // data opcodes, fabric and compact headers alike
  localparam bit [2:0] D_COMPDATA_S = 3'd1, D_COMPDATA_E = 3'd2, D_WRITEDATA = 3'd3;
  localparam bit [2:0] D_SNPDATA_I = 3'd4, D_SNPDATA_S = 3'd5, D_WRITEDATACANCEL = 3'd6;

  // fabric opcodes
  localparam bit [1:0] F_RS = 2'd0, F_RU = 2'd1, F_WB = 2'd2, F_EV = 2'd3;
  localparam bit F_SNPS = 1'b0, F_SNPU = 1'b1;
  localparam bit [2:0] R_COMP = 3'd0, R_COMPDBID = 3'd1, R_ERR = 3'd2, R_COMPACK = 3'd3;
  localparam bit [2:0] R_SNPRESP_I = 3'd4, R_SNPRESP_S = 3'd5;

  // credit types
  localparam int T_REQ = 0, T_SNP = 1, T_RSP = 2, T_SHARED = 3, T_DAT = 4;

  // checks and counters
  int unsigned n_pass;
  int unsigned n_fail;
  int unsigned n_fail_printed;
  longint unsigned now;

  function automatic void check(bit ok, string what);
    if (ok) begin
      n_pass++;
    end else begin
      n_fail++;
      if (n_fail_printed < 40) begin
        $display("[%0d] FAIL %s", now, what);
        n_fail_printed++;
      end
    end
  endfunction

  function automatic void note(string what);
    $display("[%0d] %s", now, what);
  endfunction

  // deterministic generator, independent of the simulator's
  bit [63:0] rng_state = 64'h9e3779b97f4a7c15;

  function automatic void rng_seed(int unsigned seed);
    rng_state = 64'h9e3779b97f4a7c15 ^ {32'h5bd1e995, seed};
    if (rng_state == 0) rng_state = 1;
  endfunction

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[47:16];
  endfunction

  function automatic int unsigned rnd_range(int unsigned n);
    return (n == 0) ? 0 : rnd() % n;
  endfunction

  function automatic bit chance(int unsigned percent);
    return rnd_range(100) < percent;
  endfunction

  // line data derived from line and stored value
  function automatic bit [63:0] mix64(bit [63:0] z);
    z = z + 64'h9e3779b97f4a7c15;
    z = (z ^ (z >> 30)) * 64'hbf58476d1ce4e5b9;
    z = (z ^ (z >> 27)) * 64'h94d049bb133111eb;
    return z ^ (z >> 31);
  endfunction

  function automatic tb_flit_t line_data(tb_line_t line, bit [63:0] value);
    tb_flit_t d;
    for (int w = 0; w < 8; w++) d[64*w+:64] = mix64({18'd0, line} ^ (value * 64'h100000001b3) ^ w);
    return d;
  endfunction

  int unsigned tb_line_w = TB_LINE_W;

  function automatic void set_line_width(int unsigned width);
    tb_line_w = width;
  endfunction

  function automatic int home_of(tb_line_t line);
    return int'(line[tb_line_w-1]);
  endfunction

  function automatic tb_line_t home_line(int home, tb_line_t offset);
    return (tb_line_t'(home) << (tb_line_w - 1)) | offset;
  endfunction

  // case files name socket 1's lines with bit 45 set, as at the default width
  function automatic tb_line_t case_line(bit [63:0] value);
    return home_line(int'(value[TB_LINE_W-1]), tb_line_t'(value[TB_LINE_W-2:0]));
  endfunction

  // crc, bit-serial, bits enter from v[hi] downwards
  function automatic bit [23:0] crc_bits(tb_flit_t v, int hi, int n, int w, bit [23:0] poly,
                                         bit [23:0] init);
    bit [23:0] c;
    bit [23:0] keep;
    bit fb;
    c = init;
    keep = (24'd1 << w) - 24'd1;
    for (int i = hi; i > hi - n; i--) begin
      fb = c[w-1] ^ v[i];
      c = (c << 1) & keep;
      if (fb) c = c ^ poly;
    end
    return c;
  endfunction

  function automatic bit [6:0] crc7_of(tb_flit_t data);
    return crc_bits(data, 511, 512, 7, TB_CRC7_POLY, TB_CRC7_INIT);
  endfunction

  // scrambler
  function automatic bit [63:0] xs64(bit [63:0] x);
    x = x ^ (x << 13);
    x = x ^ (x >> 7);
    x = x ^ (x << 17);
    return x;
  endfunction

  // mask of the next flit; advances the state
  function automatic tb_flit_t scr_next(ref bit [63:0] s);
    tb_flit_t m;
    bit [63:0] x;
    x = s;
    for (int w = 0; w < 8; w++) begin
      x = xs64(x);
      m[64*w+:64] = x;
    end
    s = x;
    return m;
  endfunction

  // a header flit by sync and control CRC, in every state
  function automatic bit hdr_flit(tb_flit_t f);
    return f[15:0] == TB_SYNC && f[87:64] == crc_bits(f, 63, 64, 24, TB_CRC24_POLY, TB_CRC24_INIT);
  endfunction

  // state after a header flit
  function automatic bit [63:0] scr_seed(tb_flit_t f);
    return f[63:0] ^ TB_SCRAMBLE_SEED;
  endfunction

  // a header flit reseeds the state, any other flit takes the next mask
  function automatic tb_flit_t scr_flit(ref bit [63:0] s, input tb_flit_t f, input bit hdr);
    if (hdr) begin
      s = scr_seed(f);
      return '0;
    end
    return scr_next(s);
  endfunction

  // one link message
  class tb_msg;
    bit is_dat;
    bit [4:0] op;
    bit shared;
    bit [7:0] tag;
    bit [2:0] gen;
    tb_line_t addr;
    bit [1:0] poison;
    bit [6:0] check;
    tb_flit_t data;
    bit bad_check;
    int slot;
    longint t_in;
    int act;
    longint t_release;
    bit counted;
    int fault;
    bit last_line;

    // place in the sender's stream, 0 for a message the link adds
    int seq;
    int hdr_num;

    function tb_msg copy();
      tb_msg m = new();
      m.is_dat = is_dat;
      m.op = op;
      m.shared = shared;
      m.tag = tag;
      m.gen = gen;
      m.addr = addr;
      m.poison = poison;
      m.check = check;
      m.data = data;
      m.bad_check = bad_check;
      m.slot = slot;
      m.t_in = t_in;
      m.act = act;
      m.t_release = t_release;
      m.counted = counted;
      m.fault = 0;
      m.last_line = last_line;
      return m;
    endfunction

    function int crd_type();
      if (is_dat) return T_DAT;
      if (shared) return T_SHARED;
      return int'(op[4:3]);
    endfunction

    function int cls();
      if (is_dat) return 3;
      return int'(op[4:3]);
    endfunction

    function string str();
      if (is_dat)
        return $sformatf("dat op%0d tag%0d gen%0d poison%0d", op[2:0], tag, gen, poison);
      return $sformatf("op%02h%s tag%0d gen%0d addr%0h", op, shared ? "s" : "", tag, gen, addr);
    endfunction
  endclass

  function automatic tb_msg new_full(bit [4:0] op, bit [7:0] tag, bit [2:0] gen, tb_line_t addr,
                                     bit shared);
    tb_msg m = new();
    m.is_dat = 0;
    m.op = op;
    m.tag = tag;
    m.gen = gen;
    m.addr = addr;
    m.shared = shared;
    return m;
  endfunction

  function automatic tb_msg new_dat(bit [2:0] op, bit [7:0] tag, bit [2:0] gen, bit [1:0] poison,
                                    tb_flit_t data);
    tb_msg m = new();
    m.is_dat = 1;
    m.op = {2'b00, op};
    m.tag = tag;
    m.gen = gen;
    m.poison = poison;
    m.data = data;
    m.check = crc7_of(data);
    return m;
  endfunction

  // header flit: slot formats, full messages in their slots, compact lines in slot order
  class tb_hdr;
    bit [1:0] fmt[4];
    bit [2:0] gop[4];
    bit [2:0] gcount[4];
    tb_msg full[4];
    tb_msg lines[$];
    bit [4:0] dcount;
    bit [2:0] rc_type;
    bit [7:0] rc_count;
    // decode results
    bit sync_ok;
    bit ctrl_ok;
    bit group_ok;
    bit has_group;
    bit slot_ok[4];
    int used;
    int sum_counts;
    // encode faults
    bit bad_ctrl;
    bit bad_group;
    bit bad_slot[4];

    function new();
      for (int i = 0; i < 4; i++) begin
        fmt[i] = 0;
        gop[i] = 0;
        gcount[i] = 0;
        full[i] = null;
        slot_ok[i] = 1;
        bad_slot[i] = 0;
      end
      dcount = 0;
      rc_type = 0;
      rc_count = 0;
      bad_ctrl = 0;
      bad_group = 0;
    endfunction

    // lines of slot i, in order
    function void slot_lines(int i, ref tb_msg q[$]);
      q.delete();
      foreach (lines[k]) if (lines[k].slot == i) q.push_back(lines[k]);
    endfunction
  endclass

  function automatic tb_flit_t encode_hdr(tb_hdr h);
    tb_flit_t f;
    tb_flit_t g;
    bit [105:0] s;
    bit any_group;
    tb_msg q[$];
    f = '0;
    f[15:0] = TB_SYNC;
    for (int i = 0; i < 4; i++) f[16+2*i+:2] = h.fmt[i];
    f[28:24] = h.dcount;
    f[31:29] = h.rc_type;
    f[39:32] = h.rc_count;
    any_group = 0;
    for (int i = 0; i < 4; i++) begin
      s = '0;
      if (h.fmt[i] == 2'd1 && h.full[i] != null) begin
        s[4:0] = h.full[i].op;
        s[5] = h.full[i].shared;
        s[13:6] = h.full[i].tag;
        s[16:14] = h.full[i].gen;
        s[62:17] = h.full[i].addr;
        s[105:90] = crc_bits({422'd0, s[89:0]}, 89, 90, 16, TB_CRC16_POLY, TB_CRC16_INIT);
        if (h.bad_slot[i]) s[105:90] = ~s[105:90];
      end else if (h.fmt[i] == 2'd2) begin
        any_group = 1;
        h.slot_lines(i, q);
        s[2:0] = h.gop[i];
        s[5:3] = h.gcount[i];
        foreach (q[j]) begin
          if (j < 5) begin
            s[6+20*j+:8] = q[j].tag;
            s[6+20*j+8+:3] = q[j].gen;
            s[6+20*j+11+:2] = q[j].poison;
            s[6+20*j+13+:7] = q[j].bad_check ? ~q[j].check : q[j].check;
          end
        end
      end
      f[TB_SLOT_BASE+TB_SLOT_W*i+:TB_SLOT_W] = s;
    end
    if (any_group) begin
      g = f;
      for (int i = 0; i < 4; i++)
        if (h.fmt[i] != 2'd2) g[TB_SLOT_BASE+TB_SLOT_W*i+:TB_SLOT_W] = '0;
      f[63:40] = crc_bits(g, 511, 424, 24, TB_CRC24_POLY, TB_CRC24_INIT);
      if (h.bad_group) f[63:40] = ~f[63:40];
    end
    f[87:64] = crc_bits(f, 63, 64, 24, TB_CRC24_POLY, TB_CRC24_INIT);
    if (h.bad_ctrl) f[87:64] = ~f[87:64];
    return f;
  endfunction

  function automatic tb_hdr decode_hdr(tb_flit_t f);
    tb_hdr h = new();
    tb_flit_t g;
    bit [105:0] s;
    h.sync_ok = (f[15:0] == TB_SYNC);
    h.ctrl_ok = (f[87:64] == crc_bits(f, 63, 64, 24, TB_CRC24_POLY, TB_CRC24_INIT));
    h.dcount = f[28:24];
    h.rc_type = f[31:29];
    h.rc_count = f[39:32];
    h.used = 0;
    h.sum_counts = 0;
    h.has_group = 0;
    for (int i = 0; i < 4; i++) begin
      h.fmt[i] = f[16+2*i+:2];
      if (h.fmt[i] != 0) h.used++;
      if (h.fmt[i] == 2'd2) h.has_group = 1;
    end
    h.group_ok = 1;
    if (h.has_group) begin
      g = f;
      for (int i = 0; i < 4; i++)
        if (h.fmt[i] != 2'd2) g[TB_SLOT_BASE+TB_SLOT_W*i+:TB_SLOT_W] = '0;
      h.group_ok = (f[63:40] == crc_bits(g, 511, 424, 24, TB_CRC24_POLY, TB_CRC24_INIT));
    end
    for (int i = 0; i < 4; i++) begin
      s = f[TB_SLOT_BASE+TB_SLOT_W*i+:TB_SLOT_W];
      h.slot_ok[i] = 1;
      if (h.fmt[i] == 2'd1) begin
        h.slot_ok[i] = (s[105:90] == crc_bits({422'd0, s[89:0]}, 89, 90, 16, TB_CRC16_POLY,
                                              TB_CRC16_INIT));
        h.full[i] = new_full(s[4:0], s[13:6], s[16:14], s[62:17], s[5]);
        h.full[i].slot = i;
      end else if (h.fmt[i] == 2'd2) begin
        h.gop[i] = s[2:0];
        h.gcount[i] = s[5:3];
        h.sum_counts += int'(s[5:3]);
        for (int j = 0; j < int'(s[5:3]) && j < 5; j++) begin
          tb_msg m = new();
          m.is_dat = 1;
          m.op = {2'b00, s[2:0]};
          m.tag = s[6+20*j+:8];
          m.gen = s[6+20*j+8+:3];
          m.poison = s[6+20*j+11+:2];
          m.check = s[6+20*j+13+:7];
          m.slot = i;
          h.lines.push_back(m);
        end
      end
    end
    return h;
  endfunction

  // Header test by sync and control CRC, and with strict set the test that a header flit must
  // also pass to keep a burst going
  function automatic bit is_header(tb_hdr h, bit strict);
    if (!h.sync_ok || !h.ctrl_ok) return 0;
    if (!strict) return 1;
    if (h.used == 0) return 0;
    for (int i = 0; i < 4; i++) if (h.fmt[i] == 2'd1 && !h.slot_ok[i]) return 0;
    if (h.has_group && !h.group_ok) return 0;
    if (int'(h.dcount) != h.sum_counts) return 0;
    return 1;
  endfunction

  function automatic bit full_op_known(bit [4:0] op);
    case (op)
      L_RS, L_RU, L_WB, L_CANCEL, L_SNPS, L_SNPU, L_SNPCANCEL, L_COMP, L_COMPDBID, L_ERR,
      L_SNPRESP_I, L_SNPRESP_S, L_CANCELACK, L_SNPCANCELACK:
      return 1;
      default: return 0;
    endcase
  endfunction

  // build a header flit from messages (at most 4 slots, 5 lines per group, 20 per flit)
  function automatic tb_hdr pack_hdr(ref tb_msg q[$], input int rc_type, input bit [7:0] rc_count);
    tb_hdr h = new();
    int slot;
    int nlines;
    slot = 0;
    nlines = 0;
    while (q.size() > 0 && slot < 4) begin
      tb_msg m = q[0];
      if (!m.is_dat) begin
        h.fmt[slot] = 2'd1;
        m.slot = slot;
        h.full[slot] = m;
        void'(q.pop_front());
        slot++;
      end else begin
        int cnt;
        bit [2:0] op;
        op = m.op[2:0];
        cnt = 0;
        while (q.size() > 0 && q[0].is_dat && q[0].op[2:0] == op && cnt < 5 && nlines < 20) begin
          q[0].slot = slot;
          h.lines.push_back(q.pop_front());
          cnt++;
          nlines++;
        end
        if (cnt == 0) break;
        h.fmt[slot] = 2'd2;
        h.gop[slot] = op;
        h.gcount[slot] = 3'(cnt);
        slot++;
      end
    end
    h.dcount = 5'(nlines);
    h.rc_type = 3'(rc_type);
    h.rc_count = rc_count;
    return h;
  endfunction

  function automatic string type_name(int t);
    case (t)
      T_REQ: return "REQ";
      T_SNP: return "SNP";
      T_RSP: return "RSP";
      T_SHARED: return "SHARED";
      default: return "DAT";
    endcase
  endfunction

endpackage
