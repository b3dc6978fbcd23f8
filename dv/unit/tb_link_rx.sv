module tb_link_rx #(
    parameter int HDR_DEPTH = 128,
    parameter int DAT_DEPTH = 128
);
  import dcb_pkg::*;

  // pool sizes as link receive is built, with the default floors
  localparam int FLOOR = 8;
  localparam int SHARED = HDR_DEPTH - 3 * FLOOR;

  // messages outstanding before the random test sends another flit of up to 4 messages or 20 lines
  localparam int HDR_WINDOW = (SHARED - 4 < 60) ? SHARED - 4 : 60;
  localparam int DAT_WINDOW = (DAT_DEPTH - 20 < 80) ? DAT_DEPTH - 20 : 80;

  // flit layout, retyped from the link format
  localparam int SYNC_LSB = 0;
  localparam int FMT_LSB = 16;
  localparam int DCOUNT_LSB = 24;
  localparam int RCTYPE_LSB = 29;
  localparam int RCCOUNT_LSB = 32;
  localparam int GCRC_LSB = 40;
  localparam int CCRC_LSB = 64;
  localparam int SLOT_LSB = 88;
  localparam int SLOT_BITS = 106;
  localparam int LINE_BITS = 20;
  localparam bit [15:0] SYNC = 16'hb8e3;
  localparam longint unsigned SEED = 64'h0123456789abcdef;

  localparam int K_EMPTY = 0;
  localparam int K_FULL = 1;
  localparam int K_COMPACT = 2;
  localparam int K_RSVD = 3;

  localparam int T_REQ = 0;
  localparam int T_SNP = 1;
  localparam int T_RSP = 2;
  localparam int T_SHARED = 3;
  localparam int T_DAT = 4;

  // clock and dut
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic link_up = 1'b0;
  logic flush = 1'b0;
  logic flit_valid = 1'b0;
  logic [FLIT_W-1:0] flit = '0;
  logic flit_err = 1'b0;
  logic [CRD_RET_W-1:0] crd_ret;
  pool_cfg_t pool_cfg;
  logic req_valid, req_ready;
  rx_msg_t req;
  logic snp_valid, snp_ready;
  rx_msg_t snp;
  logic rsp_out_valid, rsp_out_ready;
  rx_msg_t rsp_out;
  logic rsp_snp_valid, rsp_snp_ready;
  rx_msg_t rsp_snp;
  logic dat_out_valid, dat_out_ready;
  rx_dat_t dat_out;
  logic dat_in_valid, dat_in_ready;
  rx_dat_t dat_in;
  logic dat_snp_valid, dat_snp_ready;
  rx_dat_t dat_snp;
  logic [NUM_MARKS-1:0] mark_valid;
  mark_t [NUM_MARKS-1:0] mark;
  logic err_valid;
  err_rec_t err;
  logic [RX_LOST_W-1:0] err_lost;
  int lost_total;

  assign pool_cfg = POOL_CFG_DEFAULT;

  dcb_link_rx #(
      .HDR_DEPTH(HDR_DEPTH),
      .DAT_DEPTH(DAT_DEPTH)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_link_up      (link_up),
      .i_flush        (flush),
      .i_link_en      (1'b1),
      .i_flit_valid   (flit_valid),
      .i_flit         (flit),
      .i_flit_err     (flit_err),
      .o_crd_ret      (crd_ret),
      .i_pool_cfg     (pool_cfg),
      .o_req_valid    (req_valid),
      .i_req_ready    (req_ready),
      .o_req          (req),
      .o_snp_valid    (snp_valid),
      .i_snp_ready    (snp_ready),
      .o_snp          (snp),
      .o_rsp_out_valid(rsp_out_valid),
      .i_rsp_out_ready(rsp_out_ready),
      .o_rsp_out      (rsp_out),
      .o_rsp_snp_valid(rsp_snp_valid),
      .i_rsp_snp_ready(rsp_snp_ready),
      .o_rsp_snp      (rsp_snp),
      .o_dat_out_valid(dat_out_valid),
      .i_dat_out_ready(dat_out_ready),
      .o_dat_out      (dat_out),
      .o_dat_in_valid (dat_in_valid),
      .i_dat_in_ready (dat_in_ready),
      .o_dat_in       (dat_in),
      .o_dat_snp_valid(dat_snp_valid),
      .i_dat_snp_ready(dat_snp_ready),
      .o_dat_snp      (dat_snp),
      .o_mark_valid   (mark_valid),
      .o_mark         (mark),
      .i_log_closed   (1'b0),
      .o_err_valid    (err_valid),
      .o_err          (err),
      .o_err_lost     (err_lost)
  );

  // reference crc and scrambler
  function automatic bit [31:0] ref_crc(input bit [511:0] bits, input int n, input int width,
                                        input bit [31:0] poly, input bit [31:0] init);
    bit [31:0] c;
    bit [31:0] msk;
    bit fb;
    c   = init;
    msk = (32'd1 << width) - 1;
    for (int i = n - 1; i >= 0; i--) begin
      fb = c[width-1] ^ bits[i];
      c  = (c << 1) & msk;
      if (fb) c = c ^ poly;
    end
    return c;
  endfunction

  function automatic bit [6:0] ref_crc7(input bit [511:0] d);
    return 7'(ref_crc(d, 512, 7, 32'h09, 32'h7f));
  endfunction

  function automatic longint unsigned xs(input longint unsigned x);
    x = x ^ (x << 13);
    x = x ^ (x >> 7);
    x = x ^ (x << 17);
    return x;
  endfunction

  longint unsigned tx_state;

  // a header flit reseeds the scrambler from its control word
  function automatic void reseed(input bit [511:0] hdr);
    tx_state = hdr[63:0] ^ SEED;
  endfunction

  // mask of the flit that follows a given scrambler state
  function automatic bit [511:0] mask_from(input longint unsigned state);
    bit [511:0] m;
    longint unsigned x;
    x = state;
    for (int w = 0; w < 8; w++) begin
      x = xs(x);
      m[64*w+:64] = x;
    end
    return m;
  endfunction

  // the last word of a mask is the scrambler state that follows it
  function automatic bit [511:0] next_mask();
    bit [511:0] m;
    m = mask_from(tx_state);
    tx_state = m[511:448];
    return m;
  endfunction

  // slot description
  typedef struct packed {
    bit [1:0] kind;
    bit [4:0] op;
    bit shared;
    bit [7:0] tag;
    bit [2:0] gen;
    bit [45:0] addr;
    bit bad_crc;
    bit [2:0] dop;
    bit [2:0] count;
    bit [4:0][7:0] ltag;
    bit [4:0][2:0] lgen;
    bit [4:0][1:0] lpois;
    bit [4:0][511:0] ldata;
  } tslot_t;

  typedef tslot_t slots_t[4];

  function automatic tslot_t empty_slot();
    tslot_t s;
    s = '0;
    return s;
  endfunction

  function automatic tslot_t full_slot(input bit [4:0] op, input bit shared, input bit [7:0] tag,
                                       input bit [2:0] gen);
    tslot_t s;
    s = '0;
    s.kind = 2'(K_FULL);
    s.op = op;
    s.shared = shared;
    s.tag = tag;
    s.gen = gen;
    s.addr = {$urandom, $urandom};
    return s;
  endfunction

  function automatic tslot_t grp_slot(input bit [2:0] dop, input int count, input bit [7:0] tag0);
    tslot_t s;
    s = '0;
    s.kind = 2'(K_COMPACT);
    s.dop = dop;
    s.count = 3'(count);
    for (int j = 0; j < 5; j++) begin
      s.ltag[j]  = tag0 + 8'(j);
      s.lgen[j]  = 3'($urandom);
      s.lpois[j] = ($urandom % 8 == 0) ? 2'($urandom) : 2'b00;
      for (int w = 0; w < 16; w++) s.ldata[j][32*w+:32] = $urandom;
    end
    return s;
  endfunction

  function automatic int slot_lines(input tslot_t s);
    return (s.kind == 2'(K_COMPACT)) ? int'(s.count) : 0;
  endfunction

  // credit type a sender counts for a full slot
  function automatic int full_type(input tslot_t s);
    if (s.shared) return T_SHARED;
    return int'(s.op[4:3]);
  endfunction

  function automatic bit op_known(input bit [4:0] op);
    case (op)
      5'h01, 5'h02, 5'h03, 5'h05, 5'h08, 5'h09, 5'h0a, 5'h10, 5'h11, 5'h12, 5'h13, 5'h14, 5'h15,
      5'h16:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic bit [105:0] slot_bits(input tslot_t s);
    bit [105:0] b;
    b = '0;
    case (int'(s.kind))
      K_FULL: begin
        b[4:0] = s.op;
        b[5] = s.shared;
        b[13:6] = s.tag;
        b[16:14] = s.gen;
        b[62:17] = s.addr;
        b[105:90] = 16'(ref_crc(512'(b[89:0]), 90, 16, 32'h1021, 32'hffff));
        if (s.bad_crc) b[100] = ~b[100];
      end
      K_COMPACT: begin
        b[2:0] = s.dop;
        b[5:3] = s.count;
        for (int j = 0; j < 5; j++) begin
          if (j < int'(s.count)) begin
            b[6+20*j+:8]  = s.ltag[j];
            b[14+20*j+:3] = s.lgen[j];
            b[17+20*j+:2] = s.lpois[j];
            b[19+20*j+:7] = ref_crc7(s.ldata[j]);
          end
        end
      end
      K_RSVD: begin
        b[4:0]  = s.op;
        b[13:6] = s.tag;
      end
      default: ;
    endcase
    return b;
  endfunction

  typedef struct packed {
    bit bad_sync;
    bit bad_ctrl;
    bit bad_group;
    bit force_dcount;
    bit [4:0] dcount;
    bit [2:0] rc_type;
    bit force_rc;
    bit [7:0] rc_count;
  } hopt_t;

  // send queue
  typedef struct packed {
    bit [511:0] raw;
    bit is_data;
    bit err;
    bit lost;
  } item_t;

  item_t send_q[$];
  int next_fn;
  int sent_count[5];
  int parsed_count[5];
  int rc_next;
  int cycle;
  int last_send_cycle;

  function automatic bit [511:0] build_hdr(input slots_t s, input hopt_t o, output int rc_t,
                                           output int rc_c);
    bit [511:0] f;
    bit [511:0] gbody;
    bit any_compact;
    int sum;
    f = '0;
    gbody = '0;
    any_compact = 1'b0;
    sum = 0;
    for (int i = 0; i < 4; i++) begin
      f[SLOT_LSB+SLOT_BITS*i+:SLOT_BITS] = slot_bits(s[i]);
      f[FMT_LSB+2*i+:2] = s[i].kind;
      if (s[i].kind == 2'(K_COMPACT)) begin
        any_compact = 1'b1;
        gbody[SLOT_BITS*i+:SLOT_BITS] = slot_bits(s[i]);
        sum += int'(s[i].count);
      end
    end
    f[SYNC_LSB+:16] = o.bad_sync ? 16'h1234 : SYNC;
    f[DCOUNT_LSB+:5] = o.force_dcount ? o.dcount : 5'(sum);
    rc_t = o.force_rc ? int'(o.rc_type) : rc_next;
    rc_c = o.force_rc ? int'(o.rc_count) : sent_count[rc_t] % 256;
    f[RCTYPE_LSB+:3] = 3'(rc_t);
    f[RCCOUNT_LSB+:8] = 8'(rc_c);
    if (any_compact) f[GCRC_LSB+:24] = 24'(ref_crc(gbody, 424, 24, 32'h864cfb, 32'hb704ce));
    if (o.bad_group) f[GCRC_LSB] = ~f[GCRC_LSB];
    f[CCRC_LSB+:24] = 24'(ref_crc(512'(f[63:0]), 64, 24, 32'h864cfb, 32'hb704ce));
    if (o.bad_ctrl) f[CCRC_LSB+3] = ~f[CCRC_LSB+3];
    return f;
  endfunction

  // the sender counts every message it sends, whatever happens to it on the link
  function automatic void count_sent(input slots_t s);
    for (int i = 0; i < 4; i++) begin
      if (s[i].kind == 2'(K_FULL) && op_known(s[i].op)) sent_count[full_type(s[i])]++;
      if (s[i].kind == 2'(K_COMPACT) && s[i].count >= 1 && s[i].count <= 5 && s[i].dop >= 1
          && s[i].dop <= 6)
        sent_count[T_DAT] += int'(s[i].count);
    end
  endfunction

  // expected streams
  typedef struct packed {
    bit [4:0] op;
    bit shared;
    bit [7:0] tag;
    bit [2:0] gen;
    bit [45:0] addr;
    bit [15:0] fn;
  } emsg_t;

  typedef struct packed {
    bit [2:0] op;
    bit [7:0] tag;
    bit [2:0] gen;
    bit [1:0] pois;
    bit [511:0] data;
    bit [15:0] fn;
    bit stream;
  } edat_t;

  typedef struct packed {
    bit [4:0] cause;
    bit [15:0] fn;
    bit chk_tag;
    bit [7:0] tag;
    bit [2:0] gen;
  } eerr_t;

  emsg_t q_req[$];
  emsg_t q_snp[$];
  emsg_t q_rsp_out[$];
  emsg_t q_rsp_snp[$];
  edat_t q_dat_out[$];
  edat_t q_dat_in[$];
  edat_t q_dat_snp[$];
  eerr_t err_exp[$];
  err_rec_t err_got[$];
  bit [10:0] mark_exp[$];
  bit [10:0] mark_got[$];
  int ret_total[5];
  int ret_exp[5];
  int test_fail;
  int passed;
  int failed;

  function automatic void fail(input string msg);
    test_fail++;
    $display("  FAIL at cycle %0d: %s", cycle, msg);
  endfunction

  function automatic void expect_err(input err_cause_e cause, input int fn, input bit chk_tag,
                                     input bit [7:0] tag, input bit [2:0] gen);
    err_exp.push_back('{cause: 5'(cause), fn: 16'(fn), chk_tag: chk_tag, tag: tag, gen: gen});
  endfunction

  function automatic void expect_full(input tslot_t s, input int fn);
    emsg_t m;
    m = '{op: s.op, shared: s.shared, tag: s.tag, gen: s.gen, addr: s.addr, fn: 16'(fn)};
    case (s.op[4:3])
      2'd0: q_req.push_back(m);
      2'd1: q_snp.push_back(m);
      default: begin
        if (s.op inside {5'h10, 5'h11, 5'h12, 5'h15}) q_rsp_out.push_back(m);
        else q_rsp_snp.push_back(m);
      end
    endcase
    if (s.op inside {5'h10, 5'h11, 5'h12}) mark_exp.push_back({s.tag, s.gen});
    parsed_count[full_type(s)]++;
  endfunction

  function automatic void expect_line(input bit [2:0] op, input bit [7:0] tag, input bit [2:0] gen,
                                      input bit [1:0] pois, input bit [511:0] data, input int fn,
                                      input bit stream);
    edat_t d;
    d = '{op: op, tag: tag, gen: gen, pois: pois, data: data, fn: 16'(fn), stream: stream};
    case (op)
      3'd1, 3'd2: q_dat_out.push_back(d);
      3'd3, 3'd6: q_dat_in.push_back(d);
      default: q_dat_snp.push_back(d);
    endcase
  endfunction

  // header flit: every well-formed message is expected unless told otherwise
  function automatic int send_hdr(input slots_t s, input hopt_t o, input bit flag,
                                  input bit expect_msgs);
    int fn;
    int rc_t;
    int rc_c;
    bit [511:0] f;
    fn = next_fn;
    count_sent(s);
    f = build_hdr(s, o, rc_t, rc_c);
    rc_next = (rc_next + 1) % 5;
    send_q.push_back('{raw: f, is_data: 1'b0, err: flag, lost: 1'b0});
    next_fn++;
    if (expect_msgs) begin
      for (int i = 0; i < 4; i++) begin
        if (s[i].kind == 2'(K_FULL) && !s[i].bad_crc && op_known(s[i].op)) expect_full(s[i], fn);
      end
    end
    return fn;
  endfunction

  function automatic void send_data(input bit [511:0] d, input bit flag);
    send_q.push_back('{raw: d, is_data: 1'b1, err: flag, lost: 1'b0});
    next_fn++;
  endfunction

  // a flit that the sender sends and the link loses: its scrambler step and running count stand
  function automatic void lose_hdr(input slots_t s);
    int rc_t;
    int rc_c;
    bit [511:0] f;
    count_sent(s);
    f = build_hdr(s, no_opt(), rc_t, rc_c);
    rc_next = (rc_next + 1) % 5;
    send_q.push_back('{raw: f, is_data: 1'b0, err: 1'b0, lost: 1'b1});
  endfunction

  function automatic void lose_data(input bit [511:0] d);
    send_q.push_back('{raw: d, is_data: 1'b1, err: 1'b0, lost: 1'b1});
  endfunction

  // data flit of line j of a group, expected as received
  function automatic void send_line(input tslot_t g, input int j, input int fn);
    send_data(g.ldata[j], 1'b0);
    expect_line(g.dop, g.ltag[j], g.lgen[j], g.lpois[j], g.ldata[j], fn, 1'b0);
    if (g.dop inside {3'd1, 3'd2}) mark_exp.push_back({g.ltag[j], g.lgen[j]});
  endfunction

  // data flits of every line of the groups, expected as received
  function automatic void send_lines(input slots_t s, input int fn);
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < slot_lines(s[i]); j++) send_line(s[i], j, fn);
    end
  endfunction

  function automatic void count_lines_parsed(input slots_t s);
    for (int i = 0; i < 4; i++) parsed_count[T_DAT] += slot_lines(s[i]);
  endfunction

  // header flit whose messages and lines are all expected, its lines sent by the caller
  function automatic int send_announcing(input slots_t s);
    int fn;
    fn = send_hdr(s, no_opt(), 1'b0, 1'b1);
    count_lines_parsed(s);
    credit_released(s);
    return fn;
  endfunction

  // header flit followed by every line it announces, all delivered
  function automatic int send_burst(input slots_t s);
    int fn;
    fn = send_announcing(s);
    send_lines(s, fn);
    return fn;
  endfunction

  function automatic hopt_t no_opt();
    hopt_t o;
    o = '0;
    return o;
  endfunction

  // consumers
  int ready_pct[7];

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  initial begin
    forever begin
      @(posedge clk);
      #2;
      req_ready = ($urandom % 100) < ready_pct[0];
      snp_ready = ($urandom % 100) < ready_pct[1];
      rsp_out_ready = ($urandom % 100) < ready_pct[2];
      rsp_snp_ready = ($urandom % 100) < ready_pct[3];
      dat_out_ready = ($urandom % 100) < ready_pct[4];
      dat_in_ready = ($urandom % 100) < ready_pct[5];
      dat_snp_ready = ($urandom % 100) < ready_pct[6];
    end
  end

  // driver
  initial begin
    item_t it;
    forever begin
      @(posedge clk);
      #1;
      if (link_up && send_q.size() != 0) begin
        it   = send_q.pop_front();
        flit = it.is_data ? (it.raw ^ next_mask()) : it.raw;
        if (!it.is_data) reseed(it.raw);
        flit_valid = !it.lost;
        flit_err = it.err;
        last_send_cycle = cycle;
      end else begin
        flit_valid = 1'b0;
        flit_err = 1'b0;
        flit = {16{$urandom}};
      end
    end
  end

  // monitors
  function automatic void check_msg(input string port, ref emsg_t q[$], input rx_msg_t m);
    emsg_t e;
    if (q.size() == 0) begin
      fail($sformatf("%s: unexpected message op %0h tag %0d", port, m.hdr.opcode, m.hdr.tag));
      return;
    end
    e = q.pop_front();
    if (e.op != m.hdr.opcode || e.shared != m.hdr.shared || e.tag != m.hdr.tag
        || e.gen != m.hdr.gen || e.addr != m.hdr.addr || e.fn != m.flit_num)
      fail($sformatf(
           "%s: got op %0h tag %0d gen %0d fn %0d, expected op %0h tag %0d gen %0d fn %0d",
           port,
           m.hdr.opcode,
           m.hdr.tag,
           m.hdr.gen,
           m.flit_num,
           e.op,
           e.tag,
           e.gen,
           e.fn
           ));
  endfunction

  // lines of a cut burst form their own ordered stream beside the data flits that follow; a
  // zero poisoned line is also a data flit that failed, so it may be the next line of either
  function automatic void check_dat(input string port, ref edat_t q[$], input rx_dat_t d);
    int hit;
    int first_flit;
    bit cut_line;
    hit = -1;
    first_flit = -1;
    cut_line = (d.hdr.poison == 2'b11) && (d.data == '0);
    for (int i = 0; i < q.size() && hit < 0; i++) begin
      if (q[i].stream == cut_line) hit = i;
    end
    for (int i = 0; i < q.size() && first_flit < 0; i++) begin
      if (!q[i].stream) first_flit = i;
    end
    if (cut_line && first_flit >= 0 && q[first_flit].tag == d.hdr.tag
        && q[first_flit].gen == d.hdr.gen && (hit < 0 || q[hit].tag != d.hdr.tag
        || q[hit].gen != d.hdr.gen))
      hit = first_flit;
    if (hit < 0 && q.size() != 0) hit = 0;
    if (hit < 0) begin
      fail($sformatf("%s: unexpected data tag %0d", port, d.hdr.tag));
      return;
    end
    if (q[hit].op != d.hdr.opcode || q[hit].tag != d.hdr.tag || q[hit].gen != d.hdr.gen
        || q[hit].pois != d.hdr.poison || q[hit].data != d.data || q[hit].fn != d.flit_num)
      fail($sformatf(
           "%s: got op %0d tag %0d gen %0d pois %b fn %0d, expected op %0d tag %0d gen %0d pois %b fn %0d%s",
           port,
           d.hdr.opcode,
           d.hdr.tag,
           d.hdr.gen,
           d.hdr.poison,
           d.flit_num,
           q[hit].op,
           q[hit].tag,
           q[hit].gen,
           q[hit].pois,
           q[hit].fn,
           (q[hit].data != d.data) ? " (data differs)" : ""
           ));
    q.delete(hit);
  endfunction

  // an ack never passes the data for its tracker announced in or before its own header flit
  function automatic void check_ack_order(input string port, ref edat_t q[$], input bit [15:0] fn);
    foreach (q[i]) begin
      if (q[i].fn <= fn)
        fail($sformatf(
             "%s: ack of flit %0d delivered ahead of data tag %0d of flit %0d",
             port,
             fn,
             q[i].tag,
             q[i].fn
             ));
    end
  endfunction

  function automatic void check_marked(input bit [7:0] tag, input bit [2:0] gen);
    for (int i = 0; i < mark_got.size(); i++) begin
      if (mark_got[i] == {tag, gen}) return;
    end
    fail($sformatf("no mark before delivery of tag %0d gen %0d", tag, gen));
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < NUM_MARKS; k++) begin
        if (mark_valid[k]) mark_got.push_back({mark[k].tag, mark[k].gen});
      end
      if (req_valid && req_ready) check_msg("req", q_req, req);
      if (snp_valid && snp_ready) check_msg("snp", q_snp, snp);
      if (rsp_out_valid && rsp_out_ready) begin
        if (rsp_out.hdr.opcode != LOP_CANCEL_ACK) check_marked(rsp_out.hdr.tag, rsp_out.hdr.gen);
        else check_ack_order("rsp_out", q_dat_out, rsp_out.flit_num);
        check_msg("rsp_out", q_rsp_out, rsp_out);
      end
      if (rsp_snp_valid && rsp_snp_ready) begin
        if (rsp_snp.hdr.opcode == LOP_SNP_CANCEL_ACK)
          check_ack_order("rsp_snp", q_dat_snp, rsp_snp.flit_num);
        check_msg("rsp_snp", q_rsp_snp, rsp_snp);
      end
      if (dat_out_valid && dat_out_ready) begin
        if (!(dat_out.hdr.poison == 2'b11 && dat_out.data == '0))
          check_marked(dat_out.hdr.tag, dat_out.hdr.gen);
        check_dat("dat_out", q_dat_out, dat_out);
      end
      if (dat_in_valid && dat_in_ready) check_dat("dat_in", q_dat_in, dat_in);
      if (dat_snp_valid && dat_snp_ready) check_dat("dat_snp", q_dat_snp, dat_snp);
      if (err_valid) err_got.push_back(err);
      lost_total += int'(err_lost);
      for (int t = 0; t < 5; t++) ret_total[t] += int'(crd_ret[3*t+:3]);
    end
  end

  // test control
  task automatic all_ready(input int pct);
    for (int i = 0; i < 7; i++) ready_pct[i] = pct;
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  // sender state and credits expected once the link comes up
  function automatic void restart_counts();
    tx_state = SEED;
    next_fn  = 0;
    rc_next  = 0;
    for (int t = 0; t < 5; t++) begin
      sent_count[t] = 0;
      parsed_count[t] = 0;
      ret_total[t] = 0;
    end
    ret_exp[T_REQ] = 8;
    ret_exp[T_SNP] = 8;
    ret_exp[T_RSP] = 8;
    ret_exp[T_SHARED] = SHARED;
    ret_exp[T_DAT] = DAT_DEPTH;
  endfunction

  task automatic link_cycle();
    link_up = 1'b0;
    all_ready(100);
    wait_cycles(20);
    send_q.delete();
    q_req.delete();
    q_snp.delete();
    q_rsp_out.delete();
    q_rsp_snp.delete();
    q_dat_out.delete();
    q_dat_in.delete();
    q_dat_snp.delete();
    err_exp.delete();
    err_got.delete();
    lost_total = 0;
    mark_exp.delete();
    mark_got.delete();
    restart_counts();
    @(posedge clk);
    #1;
    link_up = 1'b1;
    wait_cycles(60);
  endtask

  task automatic drain();
    int guard;
    all_ready(100);
    guard = 0;
    while ((send_q.size() != 0 || q_req.size() != 0 || q_snp.size() != 0 || q_rsp_out.size() != 0
            || q_rsp_snp.size() != 0 || q_dat_out.size() != 0 || q_dat_in.size() != 0
            || q_dat_snp.size() != 0) && guard < 4000) begin
      @(posedge clk);
      guard++;
    end
    wait_cycles(60);
  endtask

  // released messages each return one credit of their type
  task automatic end_test(input string name);
    eerr_t e;
    int hit;
    drain();
    if (q_req.size() + q_snp.size() + q_rsp_out.size() + q_rsp_snp.size() != 0)
      fail($sformatf(
           "header messages never delivered: req %0d snp %0d rsp_out %0d rsp_snp %0d",
           q_req.size(),
           q_snp.size(),
           q_rsp_out.size(),
           q_rsp_snp.size()
           ));
    if (q_dat_out.size() + q_dat_in.size() + q_dat_snp.size() != 0)
      fail($sformatf(
           "data messages never delivered: out %0d in %0d snp %0d",
           q_dat_out.size(),
           q_dat_in.size(),
           q_dat_snp.size()
           ));
    for (int i = 0; i < err_exp.size(); i++) begin
      e   = err_exp[i];
      hit = -1;
      for (int j = 0; j < err_got.size(); j++) begin
        if (err_got[j].cause == err_cause_e'(e.cause) && err_got[j].flit_num == e.fn
            && (!e.chk_tag || (err_got[j].tag == e.tag && err_got[j].gen == e.gen))) begin
          hit = j;
          break;
        end
      end
      if (hit < 0)
        fail($sformatf("missing error record cause %0d flit %0d tag %0d", e.cause, e.fn, e.tag));
      else err_got.delete(hit);
    end
    foreach (err_got[j])
      fail($sformatf(
           "unexpected error record cause %0d flit %0d tag %0d",
           err_got[j].cause,
           err_got[j].flit_num,
           err_got[j].tag
           ));
    foreach (mark_exp[i]) begin
      hit = -1;
      foreach (mark_got[j]) if (hit < 0 && mark_got[j] == mark_exp[i]) hit = j;
      if (hit < 0) fail($sformatf("missing mark tag %0d", mark_exp[i][10:3]));
      else mark_got.delete(hit);
    end
    if (mark_got.size() != 0) fail($sformatf("%0d unexpected marks", mark_got.size()));
    if (lost_total != 0) fail($sformatf("%0d error records lost", lost_total));
    for (int t = 0; t < 5; t++) begin
      if (ret_total[t] != ret_exp[t])
        fail($sformatf(
             "credits of type %0d: returned %0d, expected %0d", t, ret_total[t], ret_exp[t]));
    end
    if (test_fail == 0) begin
      passed++;
      $display("tb_link_rx: %s passed", name);
    end else begin
      failed++;
      $display("tb_link_rx: %s FAILED (%0d)", name, test_fail);
    end
    test_fail = 0;
  endtask

  // every consumed message gives its credit back
  function automatic void credit_released(input slots_t s);
    for (int i = 0; i < 4; i++) begin
      if (s[i].kind == 2'(K_FULL) && !s[i].bad_crc && op_known(s[i].op)) ret_exp[full_type(s[i])]++;
      if (s[i].kind == 2'(K_COMPACT) && s[i].count >= 1 && s[i].count <= 5 && s[i].dop >= 1
          && s[i].dop <= 6)
        ret_exp[T_DAT] += int'(s[i].count);
    end
  endfunction

  // Five one-slot flits carry each type's running count once, which returns the credits of every
  // message sent but never parsed.
  function automatic void recover_lost_credits(input bit [4:0] op, input int first_tag);
    slots_t s;
    for (int i = 0; i < 4; i++) s[i] = empty_slot();
    for (int n = 0; n < 5; n++) begin
      s[0] = full_slot(op, 1'b0, 8'(first_tag + n), 3'd0);
      void'(send_hdr(s, no_opt(), 1'b0, 1'b1));
      credit_released(s);
    end
    for (int t = 0; t < 5; t++) ret_exp[t] += sent_count[t] - parsed_count[t];
  endfunction

  localparam bit [4:0] OPS[14] = '{
      5'h01,
      5'h02,
      5'h03,
      5'h05,
      5'h08,
      5'h09,
      5'h0a,
      5'h10,
      5'h11,
      5'h12,
      5'h13,
      5'h14,
      5'h15,
      5'h16
  };

  function automatic tslot_t rand_full(input int tag);
    return full_slot(OPS[$urandom%14], 1'($urandom), 8'(tag), 3'($urandom));
  endfunction

  // tests
  task automatic t_link_up_credits();
    link_cycle();
    end_test("credit return after link up");
  endtask

  task automatic t_full_messages();
    slots_t s;
    int fn;
    link_cycle();
    for (int n = 0; n < 40; n++) begin
      int used;
      used = 1 + n % 4;
      for (int i = 0; i < 4; i++) s[i] = (i < used) ? rand_full(n * 4 + i) : empty_slot();
      if (n < 14) s[0] = full_slot(OPS[n], 1'(n), 8'(n), 3'(n));
      fn = send_hdr(s, no_opt(), 1'b0, 1'b1);
      credit_released(s);
      if (n % 3 == 0) wait_cycles(1);
    end
    end_test("full messages of every class, 1 to 4 per flit");
  endtask

  task automatic t_compact_groups();
    slots_t s;
    link_cycle();
    for (int n = 0; n < 12; n++) begin
      for (int i = 0; i < 4; i++) begin
        if (i == 0 || (n % 4) >= i)
          s[i] = grp_slot(3'(1 + (n + i) % 6), 1 + (n + i) % 5, 8'(n * 20 + i * 5));
        else s[i] = empty_slot();
      end
      if (n % 3 == 1) s[3] = rand_full(200 + n);
      void'(send_burst(s));
    end
    end_test("compact groups with data flits");
  endtask

  task automatic t_interleaved();
    slots_t s;
    slots_t h;
    int fn;
    int fn2;
    link_cycle();
    for (int n = 0; n < 6; n++) begin
      s[0] = grp_slot(3'd2, 5, 8'(n * 10));
      s[1] = grp_slot(3'd3, 3, 8'(n * 10 + 5));
      s[2] = empty_slot();
      s[3] = empty_slot();
      fn   = send_hdr(s, no_opt(), 1'b0, 1'b1);
      credit_released(s);
      for (int j = 0; j < 8; j++) begin
        tslot_t g;
        g = (j < 5) ? s[0] : s[1];
        send_line(g, (j < 5) ? j : j - 5, fn);
        if (j % 3 == 1) begin
          for (int i = 0; i < 4; i++)
          h[i] = (i <= j % 4) ? rand_full(100 + n * 8 + j + i) : empty_slot();
          fn2 = send_hdr(h, no_opt(), 1'b0, 1'b1);
          credit_released(h);
        end
      end
    end
    end_test("header flits interleaved with data flits");
  endtask

  int lat_hdr;
  int lat_dat;

  task automatic t_bypass_latency();
    slots_t s;
    int start;
    link_cycle();
    s[0] = full_slot(5'h01, 1'b0, 8'd7, 3'd1);
    s[1] = empty_slot();
    s[2] = empty_slot();
    s[3] = empty_slot();
    void'(send_hdr(s, no_opt(), 1'b0, 1'b1));
    credit_released(s);
    @(posedge clk);
    start = last_send_cycle;
    forever begin
      @(posedge clk);
      #3;
      if (req_valid) break;
    end
    lat_hdr = cycle - start;
    wait_cycles(5);
    s[0] = grp_slot(3'd1, 1, 8'd9);
    void'(send_burst(s));
    @(posedge clk);
    @(posedge clk);
    start = last_send_cycle;
    forever begin
      @(posedge clk);
      #3;
      if (dat_out_valid) break;
    end
    lat_dat = cycle - start;
    $display(
        "tb_link_rx: latency header flit to o_req_valid %0d cycles, data flit to o_dat_out_valid %0d cycles",
        lat_hdr, lat_dat);
    if (lat_hdr > 5) fail("header latency above 5 cycles");
    if (lat_dat > 5) fail("data latency above 5 cycles");
    end_test("bypass dequeue into an empty class and latency");
  endtask

  // REQ takes the whole shared part and its floor, the other floors still accept
  task automatic t_floor_protection();
    slots_t s;
    int fn;
    int tag;
    link_cycle();
    ready_pct[0] = 0;
    tag = 0;
    for (int n = 0; n < (SHARED + FLOOR) / 4; n++) begin
      for (int i = 0; i < 4; i++) begin
        s[i] = full_slot(5'h01, (tag < SHARED), 8'(tag), 3'(tag));
        tag++;
      end
      fn = send_hdr(s, no_opt(), 1'b0, 1'b1);
      credit_released(s);
    end
    for (int n = 0; n < 4; n++) begin
      s[0] = full_slot(5'h08, 1'b0, 8'(n), 3'd0);
      s[1] = full_slot(5'h10, 1'b0, 8'(n), 3'd1);
      s[2] = full_slot(5'h09, 1'b0, 8'(n + 4), 3'd0);
      s[3] = full_slot(5'h13, 1'b0, 8'(n + 4), 3'd1);
      fn   = send_hdr(s, no_opt(), 1'b0, 1'b1);
      credit_released(s);
    end
    while (send_q.size() != 0) @(posedge clk);
    wait_cycles(40);
    if (q_snp.size() != 0 || q_rsp_out.size() != 0 || q_rsp_snp.size() != 0)
      fail("snoops or responses held behind a flooded request class");
    // one request beyond its credits is dropped
    s[0] = full_slot(5'h02, 1'b0, 8'd250, 3'd2);
    s[1] = empty_slot();
    s[2] = empty_slot();
    s[3] = empty_slot();
    fn   = send_hdr(s, no_opt(), 1'b0, 1'b0);
    parsed_count[T_REQ]++;
    expect_err(ERR_POOL_OVERRUN, fn, 1'b1, 8'd250, 3'd2);
    wait_cycles(20);
    ready_pct[0] = 100;
    end_test("floor protection under a flooded class, overrun logged");
  endtask

  task automatic t_dat_overrun();
    slots_t s;
    int fn;
    int line;
    link_cycle();
    ready_pct[4] = 0;
    line = 0;
    for (int n = 0; n < 7; n++) begin
      for (int i = 0; i < 4; i++) s[i] = grp_slot(3'd1, 5, 8'(n * 20 + i * 5));
      fn = send_hdr(s, no_opt(), 1'b0, 1'b0);
      count_lines_parsed(s);
      for (int i = 0; i < 4; i++) begin
        if (line + 5 > DAT_DEPTH)
          expect_err(ERR_POOL_OVERRUN, fn, 1'b1, s[i].ltag[0], s[i].lgen[0]);
        for (int j = 0; j < 5; j++) begin
          send_data(s[i].ldata[j], 1'b0);
          if (line < DAT_DEPTH) begin
            expect_line(3'd1, s[i].ltag[j], s[i].lgen[j], s[i].lpois[j], s[i].ldata[j], fn, 1'b0);
            mark_exp.push_back({s[i].ltag[j], s[i].lgen[j]});
            ret_exp[T_DAT]++;
          end
          line++;
        end
      end
    end
    wait_cycles(200);
    ready_pct[4] = 100;
    end_test("data pool overrun logged per group");
  endtask

  // a flagged header flit loses its messages, the next running count of each type brings them back
  task automatic t_running_count();
    slots_t s;
    int fn;
    int shared_left;
    link_cycle();
    shared_left = SHARED;
    for (int n = 0; n < 3; n++) begin
      for (int i = 0; i < 4; i++) begin
        s[i] = full_slot(5'h01, 1'(i % 2) && (shared_left > 0), 8'(n * 4 + i), 3'd0);
        if (s[i].shared) shared_left--;
      end
      fn = send_hdr(s, no_opt(), 1'b1, 1'b0);
      expect_err(ERR_FLAGGED_FLIT, fn, 1'b0, 8'd0, 3'd0);
      s[0] = grp_slot(3'd4, 2, 8'(60 + n * 2));
      s[1] = full_slot(5'h08, shared_left > 0, 8'(70 + n), 3'd0);
      if (s[1].shared) shared_left--;
      s[2] = empty_slot();
      s[3] = empty_slot();
      fn   = send_hdr(s, no_opt(), 1'b1, 1'b0);
      expect_err(ERR_FLAGGED_FLIT, fn, 1'b0, 8'd0, 3'd0);
      for (int j = 0; j < 2; j++) send_data(s[0].ldata[j], 1'b0);
      expect_err(ERR_WRONG_BEAT_COUNT, fn + 1, 1'b0, 8'd0, 3'd0);
    end
    recover_lost_credits(5'h10, 80);
    end_test("running-count recovery after dropped header flits");
  endtask

  // a header flit whose slot fails its crc inside a burst cuts the burst short, and a lost flit
  // costs at most the rest of its burst because the next header flit reseeds the scrambler
  task automatic t_burst_faults();
    slots_t s;
    slots_t h;
    int fn;
    int fn2;
    link_cycle();
    for (int i = 0; i < 4; i++) begin
      s[i] = empty_slot();
      h[i] = empty_slot();
    end

    // bad slot crc in a header flit while a CompData burst is expected
    s[0] = grp_slot(3'd1, 3, 8'd10);
    fn   = send_announcing(s);
    send_line(s[0], 0, fn);
    h[0] = full_slot(5'h01, 1'b0, 8'd20, 3'd1);
    h[1] = full_slot(5'h10, 1'b0, 8'd21, 3'd2);
    h[1].bad_crc = 1'b1;
    fn2 = send_hdr(h, no_opt(), 1'b0, 1'b1);
    credit_released(h);
    expect_err(ERR_BAD_HEADER, fn2, 1'b1, 8'd21, 3'd2);
    expect_err(ERR_WRONG_BEAT_COUNT, fn2, 1'b0, 8'd0, 3'd0);
    for (int j = 1; j < 3; j++) expect_line(3'd1, s[0].ltag[j], s[0].lgen[j], 2'b11, '0, fn, 1'b1);
    for (int j = 1; j < 3; j++) send_data(s[0].ldata[j], 1'b0);
    expect_err(ERR_WRONG_BEAT_COUNT, next_fn - 2, 1'b0, 8'd0, 3'd0);
    s[0] = grp_slot(3'd2, 2, 8'd30);
    fn   = send_burst(s);

    // an empty header flit lost on the link, then eight bursts that all arrive intact
    h[0] = empty_slot();
    h[1] = empty_slot();
    lose_hdr(h);
    for (int n = 0; n < 8; n++) begin
      s[0] = grp_slot(3'(1 + n % 6), 1 + n % 3, 8'(40 + n * 4));
      fn   = send_burst(s);
      wait_cycles(n * 7);
    end

    // a data flit lost inside a burst poisons the rest of that burst only
    s[0] = grp_slot(3'd3, 3, 8'd80);
    fn   = send_announcing(s);
    send_line(s[0], 0, fn);
    lose_data(s[0].ldata[1]);
    send_data(s[0].ldata[2], 1'b0);
    expect_err(ERR_WRONG_BEAT_COUNT, next_fn - 1, 1'b1, s[0].ltag[1], s[0].lgen[1]);
    expect_line(3'd3, s[0].ltag[1], s[0].lgen[1], 2'b11, '0, fn, 1'b0);
    expect_line(3'd3, s[0].ltag[2], s[0].lgen[2], 2'b11, '0, fn, 1'b1);
    s[0] = grp_slot(3'd5, 4, 8'd90);
    fn   = send_burst(s);
    expect_err(ERR_WRONG_BEAT_COUNT, fn, 1'b0, 8'd0, 3'd0);

    // the slot lost to its crc comes back through the running counts
    recover_lost_credits(5'h14, 100);
    end_test("bad slot crc inside a burst, lost header and data flits");
  endtask

  task automatic t_errors();
    slots_t s;
    hopt_t o;
    int fn;
    link_cycle();

    // bad slot crc drops that slot only
    s[0] = full_slot(5'h01, 1'b0, 8'd1, 3'd1);
    s[1] = full_slot(5'h10, 1'b0, 8'd2, 3'd2);
    s[1].bad_crc = 1'b1;
    s[2] = full_slot(5'h08, 1'b0, 8'd3, 3'd3);
    s[3] = empty_slot();
    fn = send_hdr(s, no_opt(), 1'b0, 1'b1);
    credit_released(s);
    expect_err(ERR_BAD_HEADER, fn, 1'b1, 8'd2, 3'd2);

    // unknown opcodes: full, data-class encoding, reserved format, compact opcode, counts
    s[0] = full_slot(5'h07, 1'b0, 8'd4, 3'd4);
    s[1] = full_slot(5'h18, 1'b0, 8'd5, 3'd5);
    s[2] = full_slot(5'h00, 1'b0, 8'd6, 3'd6);
    s[3] = full_slot(5'h02, 1'b0, 8'd7, 3'd7);
    s[3].kind = 2'(K_RSVD);
    fn = send_hdr(s, no_opt(), 1'b0, 1'b1);
    expect_err(ERR_UNKNOWN_OPCODE, fn, 1'b1, 8'd4, 3'd4);
    expect_err(ERR_UNKNOWN_OPCODE, fn, 1'b1, 8'd5, 3'd5);
    expect_err(ERR_UNKNOWN_OPCODE, fn, 1'b1, 8'd6, 3'd6);
    expect_err(ERR_UNKNOWN_OPCODE, fn, 1'b0, 8'd7, 3'd7);

    s[0] = grp_slot(3'd7, 2, 8'd10);
    s[1] = grp_slot(3'd1, 2, 8'd20);
    s[2] = grp_slot(3'd3, 6, 8'd30);
    s[3] = full_slot(5'h11, 1'b0, 8'd40, 3'd0);
    fn   = send_hdr(s, no_opt(), 1'b0, 1'b1);
    credit_released(s);
    begin
      slots_t one;
      one[0] = s[1];
      one[1] = empty_slot();
      one[2] = empty_slot();
      one[3] = empty_slot();
      count_lines_parsed(one);
      for (int j = 0; j < 2; j++) send_data(s[0].ldata[j], 1'b0);
      send_lines(one, fn);
    end
    expect_err(ERR_UNKNOWN_OPCODE, fn, 1'b1, 8'd10, s[0].lgen[0]);
    expect_err(ERR_UNKNOWN_OPCODE, fn, 1'b1, 8'd30, s[2].lgen[0]);
    for (int j = 0; j < 6; j++) send_data({16{$urandom}}, 1'b0);

    s[0] = grp_slot(3'd1, 0, 8'd50);
    s[1] = empty_slot();
    s[2] = empty_slot();
    s[3] = empty_slot();
    fn   = send_hdr(s, no_opt(), 1'b0, 1'b1);
    expect_err(ERR_UNKNOWN_OPCODE, fn, 1'b1, 8'd0, 3'd0);

    // compact opcode 6 is WriteDataCancel, for the inbound tracker
    s[0] = grp_slot(3'd6, 2, 8'd54);
    fn = send_burst(s);

    // bad group crc drops every group but the data flits are still consumed
    s[0] = grp_slot(3'd1, 2, 8'd60);
    s[1] = full_slot(5'h01, 1'b0, 8'd61, 3'd1);
    s[2] = grp_slot(3'd5, 1, 8'd62);
    s[3] = empty_slot();
    o = no_opt();
    o.bad_group = 1'b1;
    fn = send_hdr(s, o, 1'b0, 1'b1);
    ret_exp[T_REQ]++;
    expect_err(ERR_BAD_HEADER, fn, 1'b1, 8'd60, s[0].lgen[0]);
    for (int j = 0; j < 2; j++) send_data(s[0].ldata[j], 1'b0);
    send_data(s[2].ldata[0], 1'b0);

    // bad control word drops the flit
    s[0] = full_slot(5'h01, 1'b0, 8'd70, 3'd0);
    o = no_opt();
    o.bad_ctrl = 1'b1;
    s[1] = empty_slot();
    s[2] = empty_slot();
    fn = send_hdr(s, o, 1'b0, 1'b0);
    expect_err(ERR_BAD_CONTROL, fn, 1'b0, 8'd0, 3'd0);

    // unannounced data flits: one record per run
    send_data({16{$urandom}}, 1'b0);
    expect_err(ERR_WRONG_BEAT_COUNT, next_fn - 1, 1'b0, 8'd0, 3'd0);
    send_data({16{$urandom}}, 1'b0);
    send_data({16{$urandom}}, 1'b0);

    // data count that differs from the groups
    s[0] = grp_slot(3'd2, 2, 8'd80);
    s[1] = full_slot(5'h02, 1'b0, 8'd81, 3'd0);
    o = no_opt();
    o.force_dcount = 1'b1;
    o.dcount = 5'd3;
    fn = send_hdr(s, o, 1'b0, 1'b1);
    ret_exp[T_REQ]++;
    expect_err(ERR_WRONG_BEAT_COUNT, fn, 1'b0, 8'd0, 3'd0);
    for (int j = 0; j < 3; j++) send_data({16{$urandom}}, 1'b0);

    // data check mismatch poisons the line and the rest of its header's lines
    s[0] = grp_slot(3'd3, 4, 8'd90);
    s[1] = empty_slot();
    fn   = send_announcing(s);
    send_line(s[0], 0, fn);
    send_data(s[0].ldata[1] ^ 512'h1, 1'b0);
    expect_err(ERR_WRONG_BEAT_COUNT, next_fn - 1, 1'b1, s[0].ltag[1], s[0].lgen[1]);
    expect_line(3'd3, s[0].ltag[1], s[0].lgen[1], 2'b11, '0, fn, 1'b0);
    for (int j = 2; j < 4; j++) begin
      send_data(s[0].ldata[j], 1'b0);
      expect_line(3'd3, s[0].ltag[j], s[0].lgen[j], 2'b11, '0, fn, 1'b0);
    end

    // flagged data flit is delivered poisoned, and so is the rest of its burst
    s[0] = grp_slot(3'd5, 2, 8'd100);
    fn   = send_announcing(s);
    send_data(s[0].ldata[0], 1'b1);
    expect_err(ERR_FLAGGED_FLIT, next_fn - 1, 1'b1, 8'd0, 3'd0);
    expect_line(3'd5, s[0].ltag[0], s[0].lgen[0], 2'b11, '0, fn, 1'b0);
    send_data(s[0].ldata[1], 1'b0);
    expect_line(3'd5, s[0].ltag[1], s[0].lgen[1], 2'b11, '0, fn, 1'b0);

    // header flit where data is expected, with data: the burst is cut short
    s[0] = grp_slot(3'd1, 5, 8'd110);
    s[1] = empty_slot();
    fn   = send_announcing(s);
    for (int j = 0; j < 2; j++) send_line(s[0], j, fn);
    for (int j = 2; j < 5; j++) expect_line(3'd1, s[0].ltag[j], s[0].lgen[j], 2'b11, '0, fn, 1'b1);
    begin
      slots_t n;
      int fn2;
      n[0] = grp_slot(3'd2, 3, 8'd120);
      n[1] = full_slot(5'h09, 1'b0, 8'd121, 3'd0);
      n[2] = empty_slot();
      n[3] = empty_slot();
      fn2  = send_announcing(n);
      expect_err(ERR_WRONG_BEAT_COUNT, fn2, 1'b0, 8'd0, 3'd0);
      send_lines(n, fn2);
    end

    // flagged header flit where data is expected is dropped and cuts the burst short
    s[0] = grp_slot(3'd4, 2, 8'd130);
    fn   = send_announcing(s);
    send_line(s[0], 0, fn);
    expect_line(3'd4, s[0].ltag[1], s[0].lgen[1], 2'b11, '0, fn, 1'b1);
    begin
      slots_t n;
      int fn2;
      n[0] = full_slot(5'h03, 1'b0, 8'd131, 3'd0);
      n[1] = empty_slot();
      n[2] = empty_slot();
      n[3] = empty_slot();
      fn2  = send_hdr(n, no_opt(), 1'b1, 1'b0);
      expect_err(ERR_FLAGGED_FLIT, fn2, 1'b0, 8'd0, 3'd0);
      expect_err(ERR_WRONG_BEAT_COUNT, fn2, 1'b0, 8'd0, 3'd0);
    end
    send_data(s[0].ldata[1], 1'b0);
    expect_err(ERR_WRONG_BEAT_COUNT, next_fn - 1, 1'b0, 8'd0, 3'd0);

    // lost messages come back through the running counts
    recover_lost_credits(5'h14, 140);
    end_test("error causes with their records");
  endtask

  // a flood of bad slots overflows the record queues, and every record is either logged or lost;
  // slots past the shared credits are sent in the reserved format, which spends no credit
  // bursts cut short one after another: every line still due follows in announcement order
  function automatic void expect_cut_lines(input slots_t s, input int fn, input int arrived);
    int n;
    n = 0;
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < slot_lines(s[i]); j++) begin
        if (n >= arrived) expect_line(s[i].dop, s[i].ltag[j], s[i].lgen[j], 2'b11, '0, fn, 1'b1);
        n++;
      end
    end
  endfunction

  // header flit that cuts short a burst of which the first lines arrived
  function automatic int send_cutting_hdr(input slots_t s, input slots_t cut, input int cut_fn,
                                          input int arrived);
    int fn;
    fn = send_announcing(s);
    expect_err(ERR_WRONG_BEAT_COUNT, fn, 1'b0, 8'd0, 3'd0);
    expect_cut_lines(cut, cut_fn, arrived);
    return fn;
  endfunction

  function automatic void send_first_lines(input slots_t s, input int fn, input int count);
    int n;
    n = 0;
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < slot_lines(s[i]); j++) begin
        if (n < count) send_line(s[i], j, fn);
        n++;
      end
    end
  endfunction

  task automatic t_repeated_cuts();
    slots_t a;
    slots_t b;
    slots_t c;
    slots_t h;
    int fn_a;
    int fn_b;
    int fn_c;
    int fn_h;
    link_cycle();
    all_ready(60);
    for (int i = 0; i < 4; i++) h[i] = empty_slot();

    // sixteen lines, two arrive, cut by five lines of which one arrives
    a[0] = grp_slot(3'd1, 5, 8'd0);
    a[1] = grp_slot(3'd2, 5, 8'd5);
    a[2] = grp_slot(3'd5, 5, 8'd10);
    a[3] = grp_slot(3'd1, 1, 8'd15);
    fn_a = send_announcing(a);
    send_first_lines(a, fn_a, 2);
    for (int i = 1; i < 4; i++) b[i] = empty_slot();
    b[0] = grp_slot(3'd1, 5, 8'd20);
    fn_b = send_cutting_hdr(b, a, fn_a, 2);
    send_first_lines(b, fn_b, 1);

    // cut again by a burst that is itself cut before any data arrives
    for (int i = 1; i < 4; i++) c[i] = empty_slot();
    c[0] = grp_slot(3'd5, 4, 8'd30);
    c[1] = grp_slot(3'd3, 3, 8'd40);
    fn_c = send_cutting_hdr(c, b, fn_b, 1);
    b[0] = grp_slot(3'd2, 3, 8'd50);
    fn_b = send_cutting_hdr(b, c, fn_c, 0);
    send_first_lines(b, fn_b, 2);

    // a flagged empty header flit cuts the third burst in a row
    fn_h = send_hdr(h, no_opt(), 1'b1, 1'b0);
    expect_err(ERR_FLAGGED_FLIT, fn_h, 1'b0, 8'd0, 3'd0);
    expect_err(ERR_WRONG_BEAT_COUNT, fn_h, 1'b0, 8'd0, 3'd0);
    expect_cut_lines(b, fn_b, 2);
    c[0] = grp_slot(3'd4, 3, 8'd60);
    c[1] = empty_slot();
    fn_c = send_burst(c);
    end_test("bursts cut short one after another");

    // Six bursts of twenty lines, each cut by the next header flit. The first is
    // being flushed and four wait, so the sixth is dropped and its credits return.
    if (DAT_DEPTH >= 120) begin
      link_cycle();
      all_ready(100);
      for (int n = 0; n < 6; n++) begin
        for (int i = 0; i < 4; i++) a[i] = grp_slot(3'(1 + (n + i) % 6), 5, 8'(n * 20 + i * 5));
        fn_a = send_announcing(a);
        if (n != 0) expect_err(ERR_WRONG_BEAT_COUNT, fn_a, 1'b0, 8'd0, 3'd0);
        if (n != 5) expect_cut_lines(a, fn_a, 0);
      end
      fn_h = send_hdr(h, no_opt(), 1'b0, 1'b1);
      expect_err(ERR_WRONG_BEAT_COUNT, fn_h, 1'b0, 8'd0, 3'd0);
      end_test("a burst cut short while five are held is dropped");
    end
  endtask

  // a header flit built before the call, queued as send_hdr queues it
  function automatic int push_hdr(input bit [511:0] f);
    int fn;
    fn = next_fn;
    rc_next = (rc_next + 1) % 5;
    send_q.push_back('{raw: f, is_data: 1'b0, err: 1'b0, lost: 1'b0});
    next_fn++;
    return fn;
  endfunction

  // An interleaved ReadShared arrives with its control CRC damaged and its sync and slot intact.
  // Its address is searched until the flit, descrambled as the first line, passes that line's
  // check, so only the slot CRC tells it from data.
  task automatic t_damaged_control();
    localparam int TRIES = 20000;
    slots_t s;
    slots_t h;
    hopt_t o;
    int fn;
    int fn_h;
    int rc_t;
    int rc_c;
    int tries;
    bit found;
    bit [511:0] f;
    bit [511:0] mask0;
    link_cycle();
    for (int i = 0; i < 4; i++) begin
      s[i] = empty_slot();
      h[i] = empty_slot();
    end

    // two CompData_S lines in one header flit
    s[0] = grp_slot(3'd1, 2, 8'd10);
    s[0].lpois = '0;
    fn = send_announcing(s);
    mask0 = mask_from(send_q[send_q.size()-1].raw[63:0] ^ SEED);

    h[0] = full_slot(5'h01, 1'b0, 8'd20, 3'd1);
    o = no_opt();
    o.bad_ctrl = 1'b1;
    count_sent(h);
    found = 1'b0;
    tries = 0;
    while (!found && tries < TRIES) begin
      h[0].addr = {$urandom, $urandom};
      f = build_hdr(h, o, rc_t, rc_c);
      found = (ref_crc7(f ^ mask0) == ref_crc7(s[0].ldata[0]));
      tries++;
    end
    if (!found) fail("no slot address makes the damaged flit pass the first line's check");
    fn_h = push_hdr(f);
    expect_err(ERR_WRONG_BEAT_COUNT, fn_h, 1'b0, 8'd0, 3'd0);
    expect_err(ERR_BAD_CONTROL, fn_h, 1'b0, 8'd0, 3'd0);
    expect_cut_lines(s, fn, 0);

    // the far side goes on with the burst, whose flits are now unannounced
    for (int j = 0; j < 2; j++) send_data(s[0].ldata[j], 1'b0);
    expect_err(ERR_WRONG_BEAT_COUNT, next_fn - 2, 1'b0, 8'd0, 3'd0);

    s[0] = grp_slot(3'd2, 3, 8'd30);
    fn   = send_burst(s);

    // the lost ReadShared comes back through the running counts
    recover_lost_credits(5'h14, 100);
    $display("tb_link_rx: damaged control word found after %0d slot addresses", tries);
    end_test("interleaved header flit with a damaged control word cuts the burst");
  endtask

  // The link controller flags the first flit it delivers after a loss. A lost data flit is
  // followed by the next line's flit, chosen to pass the lost line's check under the lost
  // line's mask, and a lost interleaved header flit by the line after it. The mask follows from
  // the checks of both lines through the group CRC, so both lines are drawn afresh each try.
  task automatic t_lost_flagged();
    localparam int TRIES = 20000;
    slots_t s;
    slots_t h;
    int fn;
    int fn2;
    int rc_t;
    int rc_c;
    int tries;
    bit found;
    bit [511:0] f;
    bit [511:0] line;
    bit [511:0] mask0;
    bit [511:0] mask1;
    link_cycle();
    for (int i = 0; i < 4; i++) begin
      s[i] = empty_slot();
      h[i] = empty_slot();
    end

    // lost data flit, next line flagged
    s[0] = grp_slot(3'd1, 2, 8'd40);
    s[0].lpois = '0;
    count_sent(s);
    found = 1'b0;
    tries = 0;
    while (!found && tries < TRIES) begin
      for (int j = 0; j < 2; j++) begin
        for (int w = 0; w < 16; w++) line[32*w+:32] = $urandom;
        s[0].ldata[j] = line;
      end
      f = build_hdr(s, no_opt(), rc_t, rc_c);
      mask0 = mask_from(f[63:0] ^ SEED);
      mask1 = mask_from(mask0[511:448]);
      found = (ref_crc7(s[0].ldata[1] ^ mask1 ^ mask0) == ref_crc7(s[0].ldata[0])) &&
          ((s[0].ldata[1][15:0] ^ mask1[15:0]) != SYNC);
      tries++;
    end
    if (!found) fail("no second line passes the first line's check one mask step out");
    fn = push_hdr(f);
    count_lines_parsed(s);
    credit_released(s);
    lose_data(s[0].ldata[0]);
    send_data(s[0].ldata[1], 1'b1);
    expect_err(ERR_FLAGGED_FLIT, next_fn - 1, 1'b0, 8'd0, 3'd0);
    expect_line(3'd1, s[0].ltag[0], s[0].lgen[0], 2'b11, '0, fn, 1'b0);
    mark_exp.push_back({s[0].ltag[0], s[0].lgen[0]});

    // the next burst cuts the line the receiver still expects
    h[0] = grp_slot(3'd2, 2, 8'd50);
    fn2  = send_announcing(h);
    expect_err(ERR_WRONG_BEAT_COUNT, fn2, 1'b0, 8'd0, 3'd0);
    expect_line(3'd1, s[0].ltag[1], s[0].lgen[1], 2'b11, '0, fn, 1'b1);
    send_lines(h, fn2);

    // lost interleaved header flit, next line flagged
    s[0] = grp_slot(3'd1, 2, 8'd60);
    s[0].lpois = '0;
    fn = send_announcing(s);
    send_first_lines(s, fn, 1);
    h[0] = full_slot(5'h01, 1'b0, 8'd70, 3'd2);
    lose_hdr(h);
    send_data(s[0].ldata[1], 1'b1);
    expect_err(ERR_FLAGGED_FLIT, next_fn - 1, 1'b0, 8'd0, 3'd0);
    expect_line(3'd1, s[0].ltag[1], s[0].lgen[1], 2'b11, '0, fn, 1'b0);
    mark_exp.push_back({s[0].ltag[1], s[0].lgen[1]});

    s[0] = grp_slot(3'd3, 3, 8'd80);
    fn   = send_burst(s);

    // the lost ReadShared comes back through the running counts
    recover_lost_credits(5'h14, 110);
    $display("tb_link_rx: second line found after %0d data words", tries);
    end_test("lost data and header flits with the next flit flagged");
  endtask

  // A cut burst that waits behind an older flush enters its lines behind newer data, and an ack
  // announced after it must still wait for them.
  task automatic t_ack_behind_cut();
    localparam bit [4:0] ACK_OPS[2] = '{5'h15, 5'h16};
    localparam bit [2:0] DAT_OPS[2] = '{3'd1, 3'd4};
    localparam string ACK_NAMES[2] = '{"CancelAck", "SnpCancelAck"};
    slots_t a;
    slots_t b;
    slots_t c;
    slots_t d;
    int fn_a;
    int fn_b;
    int fn_c;
    int fn_d;
    for (int k = 0; k < 2; k++) begin
      link_cycle();
      all_ready(100);
      for (int i = 0; i < 4; i++) begin
        a[i] = empty_slot();
        b[i] = empty_slot();
        c[i] = empty_slot();
        d[i] = empty_slot();
      end

      // eight lines, of which one arrives
      a[0] = grp_slot(DAT_OPS[k], 5, 8'd0);
      a[1] = grp_slot(DAT_OPS[k], 3, 8'd5);
      fn_a = send_announcing(a);
      send_first_lines(a, fn_a, 1);

      // four lines, the second for the acked entry, cut after one arrives
      b[0] = grp_slot(DAT_OPS[k], 4, 8'd20);
      fn_b = send_cutting_hdr(b, a, fn_a, 1);
      send_first_lines(b, fn_b, 1);

      // the ack and a one-line burst cut the second burst while the first still flushes
      c[0] = full_slot(ACK_OPS[k], 1'b0, 8'd21, 3'd0);
      c[1] = grp_slot(DAT_OPS[k], 1, 8'd30);
      fn_c = send_cutting_hdr(c, b, fn_b, 1);

      // four newer lines arrive while both cut bursts are still owed
      d[0] = grp_slot(DAT_OPS[k], 4, 8'd40);
      fn_d = send_cutting_hdr(d, c, fn_c, 0);
      send_lines(d, fn_d);
      end_test($sformatf("%s waits for the lines of a waiting cut burst", ACK_NAMES[k]));
    end
  endtask

  // Six cut bursts queue their lines for a stalled consumer, more bursts than the data pool
  // tracks one by one, and the ack announced with the last of them waits for all of them.
  task automatic t_ack_behind_many_cuts();
    localparam bit [4:0] ACK_OPS[2] = '{5'h15, 5'h16};
    localparam bit [2:0] DAT_OPS[2] = '{3'd2, 3'd5};
    localparam int STALLED[2] = '{4, 6};
    localparam string ACK_NAMES[2] = '{"CancelAck", "SnpCancelAck"};
    slots_t s;
    slots_t prev;
    int fn;
    int fn_prev;
    for (int k = 0; k < 2; k++) begin
      link_cycle();
      all_ready(100);
      ready_pct[STALLED[k]] = 0;
      for (int n = 0; n < 7; n++) begin
        for (int i = 0; i < 4; i++) s[i] = empty_slot();
        s[0] = grp_slot(DAT_OPS[k], (n < 5) ? 2 : 1, 8'(n * 8));
        if (n == 5) s[1] = full_slot(ACK_OPS[k], 1'b0, 8'd41, 3'd0);
        fn = send_announcing(s);
        if (n != 0) begin
          expect_err(ERR_WRONG_BEAT_COUNT, fn, 1'b0, 8'd0, 3'd0);
          expect_cut_lines(prev, fn_prev, 0);
        end
        if (n == 6) send_lines(s, fn);
        prev = s;
        fn_prev = fn;
      end
      wait_cycles(60);
      end_test($sformatf("%s waits for six cut bursts behind a stalled consumer", ACK_NAMES[k]));
    end
  endtask

  task automatic t_error_flood();
    localparam int FLITS = 24;
    slots_t s;
    int fn;
    int logged;
    int shared_left;
    link_cycle();
    shared_left = SHARED;
    for (int n = 0; n < FLITS; n++) begin
      for (int i = 0; i < 4; i++) begin
        s[i] = full_slot(5'h01, 1'b1, 8'(n * 4 + i), 3'(i));
        s[i].bad_crc = 1'b1;
        if (shared_left > 0) shared_left--;
        else s[i].kind = 2'(K_RSVD);
      end
      fn = send_hdr(s, no_opt(), 1'b0, 1'b1);
      for (int i = 0; i < 4; i++)
      expect_err((s[i].kind == 2'(K_RSVD)) ? ERR_UNKNOWN_OPCODE : ERR_BAD_HEADER, fn, 1'b1,
                 s[i].tag, s[i].gen);
    end
    recover_lost_credits(5'h14, 200);
    drain();

    // the records that were kept must each be expected
    logged = err_got.size();
    foreach (err_got[j]) begin
      int hit;
      hit = -1;
      foreach (err_exp[i]) begin
        if (hit < 0 && err_got[j].cause == err_cause_e'(err_exp[i].cause)
            && err_got[j].flit_num == err_exp[i].fn && err_got[j].tag == err_exp[i].tag)
          hit = i;
      end
      if (hit < 0) fail($sformatf("unexpected error record tag %0d", err_got[j].tag));
      else err_exp.delete(hit);
    end
    if (logged + lost_total != 4 * FLITS)
      fail($sformatf(
           "%0d records logged and %0d lost, expected %0d in all", logged, lost_total, 4 * FLITS));
    if (lost_total == 0) fail("the flood lost no record, so the lost count is not exercised");
    $display("tb_link_rx: error flood logged %0d records and reported %0d lost", logged,
             lost_total);
    err_exp.delete();
    err_got.delete();
    lost_total = 0;
    end_test("error record flood, every record logged or counted lost");
  endtask

  // random traffic with random consumer readiness
  task automatic t_backpressure();
    slots_t s;
    link_cycle();
    for (int n = 0; n < 150; n++) begin
      for (int i = 0; i < 4; i++) begin
        case ($urandom % 4)
          0: s[i] = empty_slot();
          1: s[i] = grp_slot(3'(1 + $urandom % 6), 1 + $urandom % 5, 8'($urandom));
          default: s[i] = full_slot(OPS[$urandom%14], 1'b0, 8'($urandom), 3'($urandom));
        endcase
      end
      // header messages spend shared credits, the waits below keep them within it and data
      // within the data pool
      for (int i = 0; i < 4; i++) begin
        if (s[i].kind == 2'(K_FULL)) s[i].shared = 1'b1;
      end
      void'(send_burst(s));
      for (int i = 0; i < 7; i++) ready_pct[i] = 20 + $urandom % 80;
      while (send_q.size() > 4) @(posedge clk);
      while (q_req.size() + q_snp.size() + q_rsp_out.size() + q_rsp_snp.size() > HDR_WINDOW) begin
        @(posedge clk);
      end
      while (q_dat_out.size() + q_dat_in.size() + q_dat_snp.size() > DAT_WINDOW) @(posedge clk);
    end
    end_test("backpressure from every consumer");
  endtask

  // link down with messages held by a stalled consumer
  task automatic t_link_down_flush();
    slots_t s;
    int fn;
    link_cycle();
    ready_pct[0] = 0;
    for (int i = 0; i < 4; i++) s[i] = full_slot(5'h01, 1'b1, 8'(i), 3'd0);
    fn = send_hdr(s, no_opt(), 1'b0, 1'b0);
    wait_cycles(20);
    link_up = 1'b0;
    wait_cycles(5);
    // the held message is still offered and leaves once accepted
    if (!req_valid) fail("message held by its consumer withdrawn at link down");
    q_req.push_back('{op: s[0].op, shared: s[0].shared, tag: s[0].tag, gen: s[0].gen,
                    addr: s[0].addr, fn: 16'(fn)});
    ready_pct[0] = 100;
    wait_cycles(10);
    link_cycle();
    end_test("link down flushes the pools");
  endtask

  // reset in mid-traffic, then a header flit in the first cycle after reset
  task automatic t_reset_mid_traffic();
    slots_t s;
    int fn;
    link_cycle();
    for (int n = 0; n < 10; n++) begin
      s[0] = grp_slot(3'd3, 4, 8'(n * 4));
      s[1] = full_slot(5'h01, 1'b1, 8'(n), 3'd0);
      s[2] = full_slot(5'h13, 1'b0, 8'(n), 3'd0);
      s[3] = empty_slot();
      fn   = send_hdr(s, no_opt(), 1'b0, 1'b1);
      send_lines(s, fn);
    end
    wait_cycles(12);
    rst_n = 1'b0;
    send_q.delete();
    for (int n = 0; n < 4; n++) begin
      @(posedge clk);
      #3;
      if (req_valid || snp_valid || rsp_out_valid || rsp_snp_valid || dat_out_valid
          || dat_in_valid || dat_snp_valid || err_valid || mark_valid != '0 || crd_ret != '0)
        fail("output active during reset");
    end
    q_req.delete();
    q_rsp_snp.delete();
    q_dat_in.delete();
    err_exp.delete();
    mark_exp.delete();
    mark_got.delete();
    err_got.delete();
    restart_counts();
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    s[0] = full_slot(5'h09, 1'b0, 8'd33, 3'd3);
    s[1] = grp_slot(3'd4, 1, 8'd34);
    s[2] = empty_slot();
    s[3] = empty_slot();
    fn = send_burst(s);
    end_test("reset in mid-traffic, flit in the first cycle after");
  endtask

  // each consumer in turn is stalled while the other consumers' traffic must still flow
  localparam string CONSUMER[7] = '{
      "req",
      "snp",
      "rsp_out",
      "rsp_snp",
      "dat_out",
      "dat_in",
      "dat_snp"
  };

  // messages ahead of the first ack in a queue, the ack and those behind it waiting for data
  function automatic int ahead_of_ack(ref emsg_t q[$], input bit [4:0] ack_op);
    foreach (q[i]) if (q[i].op == ack_op) return i;
    return q.size();
  endfunction

  // an ack held behind data for its own stalled tracker holds its queue, and is not counted
  function automatic int others_pending(input int stalled);
    int n;
    n = send_q.size();
    if (stalled != 0) n += q_req.size();
    if (stalled != 1) n += q_snp.size();
    if (stalled == 4) n += ahead_of_ack(q_rsp_out, 5'h15);
    else if (stalled != 2) n += q_rsp_out.size();
    if (stalled == 6) n += ahead_of_ack(q_rsp_snp, 5'h16);
    else if (stalled != 3) n += q_rsp_snp.size();
    if (stalled != 4) n += q_dat_out.size();
    if (stalled != 5) n += q_dat_in.size();
    if (stalled != 6) n += q_dat_snp.size();
    return n;
  endfunction

  task automatic t_consumer_stall();
    localparam bit [4:0] REQ_OPS[3] = '{5'h01, 5'h02, 5'h03};
    localparam bit [4:0] SNP_OPS[3] = '{5'h08, 5'h09, 5'h0a};
    localparam bit [4:0] RSP_OUT_OPS[3] = '{5'h10, 5'h11, 5'h12};
    localparam bit [4:0] RSP_SNP_OPS[3] = '{5'h13, 5'h14, 5'h16};
    localparam bit [2:0] OUT_DOPS[2] = '{3'd1, 3'd2};
    localparam bit [2:0] SNP_DOPS[2] = '{3'd4, 3'd5};
    slots_t s;
    int guard;
    int stalled_left;
    for (int c = 0; c < 7; c++) begin
      link_cycle();
      ready_pct[c] = 0;
      for (int n = 0; n < 8; n++) begin
        if (n % 2 == 0) begin
          s[0] = full_slot(REQ_OPS[n%3], 1'b1, 8'(c * 16 + n), 3'(n));
          s[1] = full_slot(SNP_OPS[n%3], 1'b1, 8'(c * 16 + n), 3'(n));
          s[2] = full_slot((n == 6) ? 5'h15 : RSP_OUT_OPS[n%3], 1'b1, 8'(c * 16 + n), 3'(n));
          s[3] = full_slot(RSP_SNP_OPS[n%3], 1'b1, 8'(c * 16 + n), 3'(n));
        end else begin
          s[0] = grp_slot(OUT_DOPS[(n/2)%2], 2, 8'(c * 32 + n * 4));
          s[1] = grp_slot(3'd3, 2, 8'(c * 32 + n * 4 + 2));
          s[2] = grp_slot(SNP_DOPS[(n/2)%2], 2, 8'(c * 32 + n * 4 + 64));
          s[3] = empty_slot();
        end
        void'(send_burst(s));
      end
      guard = 0;
      while (others_pending(
          c
      ) != 0 && guard < 400) begin
        @(posedge clk);
        guard++;
      end
      if (others_pending(c) != 0)
        fail($sformatf(
             "%0d messages of other consumers held back by the stalled %s consumer",
             others_pending(
                 c
             ),
             CONSUMER[c]
             ));
      case (c)
        0: stalled_left = q_req.size();
        1: stalled_left = q_snp.size();
        2: stalled_left = q_rsp_out.size();
        3: stalled_left = q_rsp_snp.size();
        4: stalled_left = q_dat_out.size();
        5: stalled_left = q_dat_in.size();
        default: stalled_left = q_dat_snp.size();
      endcase
      if (stalled_left == 0) fail($sformatf("stalled %s consumer was given messages", CONSUMER[c]));
      end_test($sformatf("%s consumer stalled, the others flow", CONSUMER[c]));
    end
  endtask

  initial begin
    void'($urandom(32'd20261220));
    passed = 0;
    failed = 0;
    test_fail = 0;
    lost_total = 0;
    cycle = 0;
    all_ready(100);
    rst_n = 1'b0;
    wait_cycles(5);
    #1;
    rst_n = 1'b1;
    wait_cycles(2);
    t_link_up_credits();
    t_full_messages();
    t_compact_groups();
    t_interleaved();
    t_bypass_latency();
    t_floor_protection();
    t_dat_overrun();
    t_running_count();
    t_errors();
    t_burst_faults();
    t_repeated_cuts();
    t_damaged_control();
    t_lost_flagged();
    t_ack_behind_cut();
    t_ack_behind_many_cuts();
    t_error_flood();
    t_backpressure();
    t_consumer_stall();
    t_link_down_flush();
    t_reset_mid_traffic();
    $display("tb_link_rx: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_link_rx: failures");
    $finish;
  end

  initial begin
    #20000000;
    $display("tb_link_rx: time-out");
    $display("tb_link_rx: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_link_rx: time-out");
  end

endmodule
