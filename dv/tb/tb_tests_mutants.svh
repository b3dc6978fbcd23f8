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
