// register map as the interface specification gives it
localparam int R_RW = 0, R_RO = 1, R_W1C = 2, R_WC = 3, R_RP = 4, R_LOG = 5;

typedef struct {
  bit [11:0] addr;
  string name;
  bit [31:0] reset;
  bit [31:0] wmask;
  int kind;
} tb_reg_t;

tb_reg_t reg_map[$];

function automatic void add_reg(bit [11:0] addr, string name, bit [31:0] reset, bit [31:0] wmask,
                                int kind);
  tb_reg_t r;
  r.addr = addr;
  r.name = name;
  r.reset = reset;
  r.wmask = wmask;
  r.kind = kind;
  reg_map.push_back(r);
endfunction

function automatic void build_reg_map();
  reg_map.delete();
  add_reg(12'h000, "CTRL", 32'h0, 32'h3, R_RW);
  add_reg(12'h004, "TIMEOUT", 32'h0010_0400, 32'h00ff_ffff, R_RW);
  add_reg(12'h008, "POOL_LOCAL", 32'h0008_0808, 32'h00ff_ffff, R_RW);
  add_reg(12'h00c, "POOL_FAR_CLASS", 32'h0008_0808, 32'h00ff_ffff, R_RW);
  add_reg(12'h010, "POOL_FAR_SHARED", 32'h0000_8068, 32'h0000_ffff, R_RW);
  add_reg(12'h020, "STATUS", 32'h4, 32'h0, R_RO);
  add_reg(12'h024, "OCC_TRACKER", 32'h0, 32'h0, R_RO);
  add_reg(12'h028, "OCC_TABLE", 32'h0, 32'h0, R_RO);
  add_reg(12'h02c, "PARAM_TRACKER", 32'(TRACKER_DEPTH) | (32'(PA_WIDTH) << 16), 32'h0, R_RO);
  add_reg(12'h030, "PARAM_FILTER", 32'(FILTER_SETS), 32'h0, R_RO);
  add_reg(12'h040, "ERR_LOG_STATUS", 32'h0, 32'h0, R_LOG);
  add_reg(12'h044, "ERR_LOG_HEAD0", 32'h0, 32'h0, R_RO);
  add_reg(12'h048, "ERR_LOG_HEAD1", 32'h0, 32'h0, R_RP);
  add_reg(12'h050, "IRQ_STATUS", 32'h0, 32'h0, R_W1C);
  add_reg(12'h054, "IRQ_MASK", 32'h1f, 32'h1f, R_RW);
  for (int c = 1; c <= 16; c++) add_reg(12'(12'h080 + 4 * c), $sformatf("ERR_COUNT[%0d]", c), 0, 0, R_WC);
  for (int k = 0; k < 4; k++) add_reg(12'(12'h100 + 4 * k), $sformatf("TX_COUNT[%0d]", k), 0, 0, R_WC);
  for (int k = 0; k < 4; k++) add_reg(12'(12'h110 + 4 * k), $sformatf("RX_COUNT[%0d]", k), 0, 0, R_WC);
endfunction

task automatic rd(int s, bit [11:0] addr, output bit [31:0] data, input string what = "");
  bit err;
  apb_read(s, addr, data, err);
  check(!err, $sformatf("s%0d read of %03h%s answered pslverr", s, addr, what));
  check(apb_last_waits[s] == 0, $sformatf("s%0d read of %03h took %0d wait states", s, addr,
                                          apb_last_waits[s]));
endtask

task automatic wr(int s, bit [11:0] addr, bit [31:0] data);
  apb_write(s, addr, data);
  check(!apb_last_err[s], $sformatf("s%0d write of %03h answered pslverr", s, addr));
  check(apb_last_waits[s] == 0, $sformatf("s%0d write of %03h took %0d wait states", s, addr,
                                          apb_last_waits[s]));
endtask

task automatic expect_reg(int s, bit [11:0] addr, bit [31:0] want, string what);
  bit [31:0] v;
  rd(s, addr, v);
  check(v == want, $sformatf("s%0d %s: register %03h reads %08h, expected %08h", s, what, addr, v,
                             want));
endtask

// poll until (value & mask) == want, at most n cycles
task automatic poll_reg(int s, bit [11:0] addr, bit [31:0] mask, bit [31:0] want, int n,
                        string what, output bit ok);
  bit [31:0] v;
  longint t0 = cycle;
  ok = 0;
  while (cycle - t0 < n) begin
    rd(s, addr, v);
    if ((v & mask) == want) begin
      ok = 1;
      break;
    end
    cycles(8);
  end
  check(ok, $sformatf("s%0d %s: register %03h reads %08h, waiting for %08h under mask %08h", s,
                      what, addr, v, want, mask));
endtask

function automatic bit [31:0] reg_reset(bit [11:0] addr);
  foreach (reg_map[i]) if (reg_map[i].addr == addr) return reg_map[i].reset;
  return 0;
endfunction

// register header against the same table
task automatic check_header();
  string path;
  int fd;
  string ln;
  bit [31:0] hdr[string];
  bit [31:0] want[string];
  if (!$value$plusargs("regs_header=%s", path)) path = "sw/dcb_regs.h";
  fd = $fopen(path, "r");
  check(fd != 0, $sformatf("register header %s not found", path));
  if (fd == 0) return;
  while ($fgets(ln, fd) != 0) begin
    string name;
    string val;
    bit [31:0] v;
    if ($sscanf(ln, "#define %s %s", name, val) != 2) continue;
    if (val.len() > 0 && val[0] == "(") val = val.substr(1, val.len() - 1);
    if (val.len() > 1 && val[val.len()-1] == "u") val = val.substr(0, val.len() - 2);
    if (val.len() > 2 && val.substr(0, 1) == "0x") begin
      if ($sscanf(val.substr(2, val.len() - 1), "%h", v) != 1) continue;
    end else if ($sscanf(val, "%d", v) != 1) continue;
    hdr[name] = v;
  end
  $fclose(fd);
  want["DCB_CTRL"] = 12'h000;
  want["DCB_TIMEOUT"] = 12'h004;
  want["DCB_POOL_LOCAL"] = 12'h008;
  want["DCB_POOL_FAR_CLASS"] = 12'h00c;
  want["DCB_POOL_FAR_SHARED"] = 12'h010;
  want["DCB_STATUS"] = 12'h020;
  want["DCB_OCC_TRACKER"] = 12'h024;
  want["DCB_OCC_TABLE"] = 12'h028;
  want["DCB_PARAM_TRACKER"] = 12'h02c;
  want["DCB_PARAM_FILTER"] = 12'h030;
  want["DCB_ERR_LOG_STATUS"] = 12'h040;
  want["DCB_ERR_LOG_HEAD0"] = 12'h044;
  want["DCB_ERR_LOG_HEAD1"] = 12'h048;
  want["DCB_IRQ_STATUS"] = 12'h050;
  want["DCB_IRQ_MASK"] = 12'h054;
  want["DCB_ERR_COUNT(c)"] = 12'h080;
  want["DCB_TX_COUNT(k)"] = 12'h100;
  want["DCB_RX_COUNT(k)"] = 12'h110;
  want["DCB_CTRL_RESET"] = 0;
  want["DCB_TIMEOUT_RESET"] = reg_reset(12'h004);
  want["DCB_POOL_LOCAL_RESET"] = reg_reset(12'h008);
  want["DCB_POOL_FAR_CLASS_RESET"] = reg_reset(12'h00c);
  want["DCB_POOL_FAR_SHARED_RESET"] = reg_reset(12'h010);
  want["DCB_STATUS_RESET"] = reg_reset(12'h020);
  want["DCB_IRQ_STATUS_RESET"] = 0;
  want["DCB_IRQ_MASK_RESET"] = reg_reset(12'h054);
  want["DCB_CTRL_LINK_EN_MASK"] = 32'h1;
  want["DCB_CTRL_QUIESCE_MASK"] = 32'h2;
  want["DCB_TIMEOUT_TICK_PERIOD_MASK"] = 32'h0000_ffff;
  want["DCB_TIMEOUT_TICK_COUNT_MASK"] = 32'h00ff_0000;
  want["DCB_STATUS_LINK_UP_MASK"] = 32'h1;
  want["DCB_STATUS_DRAINING_MASK"] = 32'h2;
  want["DCB_STATUS_QUIESCED_MASK"] = 32'h4;
  want["DCB_STATUS_FLUSH_MASK"] = 32'h8;
  want["DCB_OCC_TRACKER_OUTBOUND_MASK"] = 32'h0000_01ff;
  want["DCB_OCC_TRACKER_INBOUND_MASK"] = 32'h01ff_0000;
  want["DCB_OCC_TABLE_COMPACK_MASK"] = 32'h0000_003f;
  want["DCB_OCC_TABLE_SNOOP_MASK"] = 32'h003f_0000;
  want["DCB_ERR_LOG_STATUS_COUNT_MASK"] = 32'h0000_003f;
  want["DCB_ERR_LOG_STATUS_OVERFLOW_MASK"] = 32'hffff_0000;
  want["DCB_ERR_LOG_HEAD0_CAUSE_MASK"] = 32'h0000_001f;
  want["DCB_ERR_LOG_HEAD0_CLASS_MASK"] = 32'h0000_0300;
  want["DCB_ERR_LOG_HEAD0_OPCODE_MASK"] = 32'h001f_0000;
  want["DCB_ERR_LOG_HEAD0_VALID_MASK"] = 32'h8000_0000;
  want["DCB_ERR_LOG_HEAD1_TAG_MASK"] = 32'h0000_00ff;
  want["DCB_ERR_LOG_HEAD1_GEN_MASK"] = 32'h0000_0700;
  want["DCB_ERR_LOG_HEAD1_FLIT_MASK"] = 32'hffff_0000;
  want["DCB_ERR_COUNT_COUNT_MASK"] = 32'h0000_ffff;
  want["DCB_CAUSE_BAD_HEADER"] = 1;
  want["DCB_CAUSE_FLAGGED_FLIT"] = 11;
  want["DCB_CAUSE_CREDIT_TIMEOUT"] = 16;
  foreach (want[n])
    if (!hdr.exists(n)) check(0, $sformatf("register header has no %s", n));
    else check(hdr[n] == want[n], $sformatf("register header %s = %0h, the specification gives %0h",
                                            n, hdr[n], want[n]));
endtask

function automatic bit [31:0] irq_bits_now(int s);
  return {31'd0, irq[s]};
endfunction

// a few faults of known cause towards socket s
function automatic void inject_towards(int s, int kind, int n);
  for (int i = 0; i < n; i++) link.dir[1-s].inject_extra(kind);
endfunction

task automatic wait_log_count(int s, int n, int limit);
  bit ok;
  poll_reg(s, 12'h040, 32'h3f, 32'(n), limit, $sformatf("error log count %0d", n), ok);
endtask

// pop one record and compare it with the expected fault
task automatic pop_compare(int s, tb_fault f, string what);
  bit [31:0] h0;
  bit [31:0] h1;
  rd(s, 12'h044, h0);
  rd(s, 12'h048, h1);
  check(h0[31], $sformatf("s%0d %s: head record not valid", s, what));
  if (f == null) return;
  check(int'(h0[4:0]) == f.cause, $sformatf("s%0d %s: cause %0d, expected %0d", s, what, h0[4:0],
                                             f.cause));
  if (f.chk_cls)
    check(int'(h0[9:8]) == f.cls, $sformatf("s%0d %s: class %0d, expected %0d", s, what, h0[9:8],
                                             f.cls));
  if (f.chk_op)
    check(int'(h0[20:16]) == f.op, $sformatf("s%0d %s: opcode %0h, expected %0h", s, what,
                                              h0[20:16], f.op));
  if (f.chk_tag)
    check(int'(h1[7:0]) == f.tag, $sformatf("s%0d %s: tag %0d, expected %0d", s, what, h1[7:0],
                                             f.tag));
  if (f.chk_gen)
    check(int'(h1[10:8]) == f.gen, $sformatf("s%0d %s: generation %0d, expected %0d", s, what,
                                              h1[10:8], f.gen));
  if (f.chk_flit)
    check(int'(h1[31:16]) == f.flit, $sformatf("s%0d %s: flit %0d, expected %0d", s, what,
                                                h1[31:16], f.flit));
  f.matched = 1;
endtask

task automatic test_regs();
  bit [31:0] v;
  bit [31:0] v2;
  bit err;
  bit ok;
  int base;
  bit [11:0] unmapped[$] = '{12'h014, 12'h018, 12'h01c, 12'h034, 12'h038, 12'h03c, 12'h04c,
                             12'h058, 12'h05c, 12'h07c, 12'h080, 12'h0c4, 12'h0fc, 12'h120,
                             12'h200, 12'h7fc, 12'hffc, 12'h001, 12'h002, 12'h003, 12'h006,
                             12'h041, 12'h049, 12'h055, 12'h102};
  build_reg_map();
  while (!rst_n[0] || !rst_n[1]) @(negedge clk);
  cycles(2);
  check_header();

  // reset values
  for (int s = 0; s < 2; s++) begin
    check(link_en[s] === 1'b0 && irq[s] === 1'b0, $sformatf("s%0d after reset: link enable %b, irq %b", s, link_en[s], irq[s]));
    foreach (reg_map[i]) expect_reg(s, reg_map[i].addr, reg_map[i].reset, {reg_map[i].name, " reset"});
  end

  // unmapped and unaligned addresses
  foreach (unmapped[i]) begin
    apb_read(0, unmapped[i], v, err);
    check(err && v == 0, $sformatf("read of unmapped %03h: pslverr %0d data %08h", unmapped[i], err, v));
    apb_write(0, unmapped[i], 32'hffff_ffff);
    check(apb_last_err[0], $sformatf("write of unmapped %03h without pslverr", unmapped[i]));
  end
  cycles(2);
  check(!link_en[0], "a write to an unaligned address enabled the link");
  foreach (reg_map[i]) expect_reg(0, reg_map[i].addr, reg_map[i].reset, {reg_map[i].name, " after unmapped writes"});

  // read-write fields; pool floors keep to their legal range
  foreach (reg_map[i]) begin
    bit [31:0] p[3];
    bit pool;
    if (reg_map[i].kind != R_RW || reg_map[i].addr == 12'h000) continue;
    pool = reg_map[i].addr >= 12'h008 && reg_map[i].addr <= 12'h010;
    p = pool ? '{32'hff01_0101, 32'ha510_2030, 32'h5a20_1004} : '{32'hffff_ffff, 32'ha5a5_a5a5, 32'h0};
    for (int k = 0; k < 3; k++) begin
      wr(0, reg_map[i].addr, p[k]);
      expect_reg(0, reg_map[i].addr, p[k] & reg_map[i].wmask, {reg_map[i].name, " pattern"});
    end
    wr(0, reg_map[i].addr, reg_map[i].reset);
  end
  check(!irq[0], "irq high with an empty status and every mask bit clear");
  wr(0, 12'h000, 32'hffff_fffe);
  expect_reg(0, 12'h000, 32'h2, "CTRL quiesce only");
  check(!link_en[0], "link enable high with CTRL.LINK_EN clear");
  expect_reg(0, 12'h020, 32'h4, "STATUS quiesced while quiesce requested");
  wr(0, 12'h000, 32'h0);

  // read-only, write-1-to-clear and write-clears fields ignore or clear on write
  foreach (reg_map[i]) begin
    if (reg_map[i].kind == R_RW) continue;
    wr(0, reg_map[i].addr, 32'hffff_ffff);
  end
  foreach (reg_map[i]) expect_reg(0, reg_map[i].addr, reg_map[i].reset, {reg_map[i].name, " after write"});

  // link enable, status and interrupts
  for (int s = 0; s < 2; s++) wr(s, 12'h000, 32'h1);
  cycles(2);
  check(link_en[0] && link_en[1], "link enable does not follow CTRL.LINK_EN");
  wait_link(100);
  for (int s = 0; s < 2; s++) begin
    expect_reg(s, 12'h020, 32'h1, "STATUS with the link up");
    expect_reg(s, 12'h050, 32'h10, "IRQ_STATUS after link up");
    check(!irq[s], $sformatf("s%0d irq high while masked", s));
  end
  wr(0, 12'h054, 32'h0f);
  cycles(2);
  check(irq[0], "irq low with IRQ_STATUS.LINK_UP set and unmasked");
  wr(0, 12'h050, 32'h0f);
  expect_reg(0, 12'h050, 32'h10, "IRQ_STATUS after clearing other bits");
  wr(0, 12'h050, 32'h10);
  expect_reg(0, 12'h050, 32'h0, "IRQ_STATUS after clearing LINK_UP");
  cycles(2);
  check(!irq[0], "irq still high after its status bit was cleared");
  wr(0, 12'h054, 32'h1f);
  wr(1, 12'h050, 32'h1f);

  // quiesce with nothing in flight
  wr(0, 12'h000, 32'h3);
  poll_reg(0, 12'h020, 32'h4, 32'h4, 200, "STATUS.QUIESCED after quiesce", ok);
  expect_reg(0, 12'h050, 32'h08, "IRQ_STATUS.QUIESCED");
  wr(0, 12'h000, 32'h1);
  cycles(4);
  expect_reg(0, 12'h020, 32'h1, "STATUS after quiesce cleared");
  wr(0, 12'h050, 32'h08);

  // occupancy during traffic, message counters after it
  flow_depth = 32;
  flow_next = home_line(1, 'h2000);
  flow_on = 1;
  cycles(400);
  rd(0, 12'h024, v);
  check(v[8:0] != 0 && v[8:0] <= 128 && v[15:9] == 0, $sformatf("OCC_TRACKER.OUTBOUND %0d during a read stream", v[8:0]));
  rd(1, 12'h024, v);
  check(v[24:16] != 0 && v[24:16] <= 128, $sformatf("far OCC_TRACKER.INBOUND %0d during a read stream", v[24:16]));
  rd(0, 12'h028, v);
  check(v[5:0] <= 32 && v[21:16] <= 32, $sformatf("OCC_TABLE %08h out of range", v));
  flow_on = 0;
  for (int s = 0; s < 2; s++) begin
    sock[s].cores[0].queue_op(new_op(OP_RU, home_line(1 - s, 'h300), 0));
    sock[s].cores[0].queue_op(new_op(OP_STORE, home_line(1 - s, 'h300), 64'h77 + 64'(s)));
    sock[s].cores[0].queue_op(new_op(OP_WB, home_line(1 - s, 'h300), 0));
  end
  wait_idle_bounded(5000, "register traffic");
  cycles(200);
  for (int s = 0; s < 2; s++) begin
    expect_reg(s, 12'h024, 0, "OCC_TRACKER at idle");
    expect_reg(s, 12'h028, 0, "OCC_TABLE at idle");
    for (int k = 0; k < 4; k++) begin
      expect_reg(s, 12'(12'h100 + 4 * k), 32'(link.dir[s].n_cls[k]), $sformatf("TX_COUNT[%0d]", k));
      expect_reg(s, 12'(12'h110 + 4 * k), 32'(link.dir[1-s].n_cls[k]), $sformatf("RX_COUNT[%0d]", k));
    end
    for (int k = 0; k < 8; k++) begin
      wr(s, 12'(12'h100 + 4 * k), 32'h1234);
      expect_reg(s, 12'(12'h100 + 4 * k), 0, "message counter after a write");
    end
  end

  // error log: one record of each of several causes
  base = link.dir[1].recs.size();
  inject_towards(0, K_FLAG_HDR, 1);
  inject_towards(0, K_BAD_CTRL, 1);
  inject_towards(0, K_UNK_FULL, 1);
  inject_towards(0, K_BAD_SLOT, 1);
  inject_towards(0, K_BEAT_UNANNOUNCED, 1);
  inject_towards(0, K_BAD_GROUP, 1);
  wait_log_count(0, 6, 400);
  rd(0, 12'h044, v);
  rd(0, 12'h044, v2);
  check(v == v2 && v[31], "ERR_LOG_HEAD0 changes between reads or is not valid");
  expect_reg(0, 12'h040, 6, "ERR_LOG_STATUS after reading HEAD0");
  expect_reg(0, 12'h050, 32'h1, "IRQ_STATUS.ERROR");
  wr(0, 12'h054, 32'h1e);
  cycles(2);
  check(irq[0], "irq low with IRQ_STATUS.ERROR unmasked");
  check(link.dir[1].recs.size() == base + 6, $sformatf("%0d faults delivered, 6 expected", link.dir[1].recs.size() - base));
  for (int i = 0; i < 6 && base + i < link.dir[1].recs.size(); i++) begin
    pop_compare(0, link.dir[1].recs[base+i], $sformatf("record %0d", i));
    expect_reg(0, 12'h040, 32'(5 - i), "ERR_LOG_STATUS after a pop");
  end
  rd(0, 12'h044, v);
  check(!v[31], "ERR_LOG_HEAD0 valid with the log empty");
  expect_reg(0, 12'h048, 0, "ERR_LOG_HEAD1 with the log empty");
  expect_reg(0, 12'h040, 0, "ERR_LOG_STATUS after a pop of the empty log");
  expect_reg(0, 12'(12'h080 + 4 * 11), 1, "ERR_COUNT[11]");
  expect_reg(0, 12'(12'h080 + 4 * 2), 1, "ERR_COUNT[2]");
  expect_reg(0, 12'(12'h080 + 4 * 3), 1, "ERR_COUNT[3]");
  expect_reg(0, 12'(12'h080 + 4 * 1), 2, "ERR_COUNT[1]");
  expect_reg(0, 12'(12'h080 + 4 * 7), 1, "ERR_COUNT[7]");
  for (int c = 1; c <= 16; c++) expect_reg(1, 12'(12'h080 + 4 * c), 0, "ERR_COUNT of the bridge without faults");
  wr(0, 12'h050, 32'h1);
  cycles(2);
  check(!irq[0], "irq high after IRQ_STATUS.ERROR was cleared");
  wr(0, 12'h054, 32'h1f);
  for (int c = 1; c <= 16; c++) wr(0, 12'(12'h080 + 4 * c), 0);
  expect_reg(0, 12'(12'h080 + 4 * 1), 0, "ERR_COUNT[1] after a write");

  // overflow keeps the oldest 32
  base = link.dir[1].recs.size();
  inject_towards(0, K_FLAG_HDR, 40);
  poll_reg(0, 12'(12'h080 + 4 * 11), 32'hffff, 40, 600, "ERR_COUNT[11] counts lost records", ok);
  expect_reg(0, 12'h040, 32'd32 | (32'd8 << 16), "ERR_LOG_STATUS full with 8 lost");
  expect_reg(0, 12'h050, 32'h3, "IRQ_STATUS error and overflow");
  wr(0, 12'h040, 32'h0);
  expect_reg(0, 12'h040, 32'd32, "ERR_LOG_STATUS after clearing OVERFLOW");
  for (int i = 0; i < 32; i++) pop_compare(0, link.dir[1].recs[base+i], $sformatf("overflow record %0d", i));
  expect_reg(0, 12'h040, 0, "ERR_LOG_STATUS after popping a full log");
  wr(0, 12'h050, 32'h3);

  // pops while records arrive
  base = link.dir[1].recs.size();
  inject_towards(0, K_FLAG_HDR, 24);
  begin
    int got = 0;
    longint t0 = cycle;
    while (got < 24 && cycle - t0 < 2000) begin
      rd(0, 12'h044, v);
      if (!v[31]) continue;
      if (base + got < link.dir[1].recs.size())
        pop_compare(0, link.dir[1].recs[base+got], $sformatf("record %0d popped under arrivals", got));
      else
        pop_compare(0, null, "record popped under arrivals");
      got++;
    end
    check(got == 24, $sformatf("%0d of 24 records popped while they arrived", got));
    expect_reg(0, 12'h040, 0, "ERR_LOG_STATUS after pops under arrivals");
  end
  wr(0, 12'h050, 32'h1f);
  wr(1, 12'h050, 32'h1f);

  // link down from the link controller
  link.force_down = 1;
  for (int s = 0; s < 2; s++) begin
    bit seen_drain;
    poll_reg(s, 12'h000, 32'h1, 32'h0, 400, "CTRL.LINK_EN cleared at link down", ok);
    cycles(2);
    check(!link_en[s], $sformatf("s%0d link enable high after the bridge cleared it", s));
    rd(s, 12'h020, v);
    seen_drain = v[1];
    if (seen_drain) begin
      wr(s, 12'h000, 32'h1);
      rd(s, 12'h020, v2);
      if (v2[1]) expect_reg(s, 12'h000, 32'h0, "CTRL.LINK_EN written during the drain");
    end
    poll_reg(s, 12'h020, 32'h6, 32'h4, 20000, "drain ends quiesced", ok);
    expect_reg(s, 12'h000, 32'h0, "CTRL after the drain");
    rd(s, 12'h050, v);
    check(v[2] && v[3], $sformatf("s%0d IRQ_STATUS %08h lacks LINK_DOWN or QUIESCED", s, v));
    check(n_flush[s] > 0, $sformatf("s%0d drain raised no flush", s));
    wait_log_count(s, 1, 100);
    rd(s, 12'h044, v);
    check(v[4:0] == 5'(C_LINK_DOWN), $sformatf("s%0d link down logged as cause %0d", s, v[4:0]));
    rd(s, 12'h048, v);
    wr(s, 12'h050, 32'h1f);
  end

  // pool sizes take effect at the next link up
  wr(1, 12'h008, 32'h0010_1010);
  wr(0, 12'h00c, 32'h0010_1010);
  wr(0, 12'h010, 32'h0000_8050);
  link.force_down = 0;
  for (int s = 0; s < 2; s++) wr(s, 12'h000, 32'h1);
  wait_link(400);
  check(link.dir[0].granted[0] == 16 && link.dir[0].granted[1] == 16 &&
        link.dir[0].granted[2] == 16 && link.dir[0].granted[3] == 80 &&
        link.dir[0].granted[4] == 128, $sformatf("credits to socket 0 after link up %0d/%0d/%0d/%0d/%0d, expected 16/16/16/80/128",
        link.dir[0].granted[0], link.dir[0].granted[1], link.dir[0].granted[2],
        link.dir[0].granted[3], link.dir[0].granted[4]));
  check(link.dir[1].granted[0] == 8 && link.dir[1].granted[3] == 104 &&
        link.dir[1].granted[4] == 128, "credits to socket 1 changed with the far pool of socket 0");
  for (int s = 0; s < 2; s++) begin
    sock[s].cores[1].queue_op(new_op(OP_RS, home_line(1 - s, 'h310), 0));
    sock[s].cores[1].queue_op(new_op(OP_RU, home_line(1 - s, 'h311), 0));
  end
  wait_idle_bounded(5000, "traffic after link up");
  cycles(100);
  expect_reg(0, 12'h040, 0, "ERR_LOG_STATUS after link up with new pools");
  expect_reg(1, 12'h040, 0, "ERR_LOG_STATUS of the far bridge after link up");
  final_checks();
endtask
