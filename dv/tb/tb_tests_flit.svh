// far line read by socket 0, and its CompData deliveries seen on socket 0's fabric
tb_line_t flit_line;
bit flit_zero_check;
int flit_n_good;
int flit_n_poison;

task automatic flit_watch_data();
  forever begin
    @(negedge clk);
    if (!(dat_out_valid[0] && dat_out_ready[0])) continue;
    if (int'(dat_out_opcode[0]) != int'(D_COMPDATA_S) && int'(dat_out_opcode[0]) != int'(D_COMPDATA_E))
      continue;
    if (dat_out_poison[0] == 0) begin
      flit_n_good++;
      check(dat_out_data[0] == rf.cur_data(flit_line), $sformatf(
            "flit_good_data: s0 CompData of line %0h has poison 0 and data that is not the line's (word 0 %h)",
            flit_line, dat_out_data[0][63:0]));
    end else begin
      flit_n_poison++;
      if (flit_zero_check)
        check(dat_out_poison[0] == 2'b11 && dat_out_data[0] == '0, $sformatf(
              "flit_poison_zero: s0 CompData of line %0h delivered with poison %0b and data word 0 %h, not both bits and zero data",
              flit_line, dat_out_poison[0], dat_out_data[0][63:0]));
    end
  end
endtask

task automatic flit_read(tb_line_t line, output tb_op op);
  flit_line = line;
  op = new_op(OP_RS, line, 0);
  sock[0].cores[0].queue_op(op);
  wait_done(op, 4000, $sformatf("flit_read_done: read of line %0h", line));
endtask

// A header flit with data count 0 and one damaged full slot is placed between a CompData's
// header flit and its data flit. Sync and control CRC are good and the flit is not flagged.
// Damage patterns 0 and 3 pass the line's data check when the flit is taken as data.
task automatic test_flit_hdr_in_burst();
  tb_op op;
  wait_link(200);
  flit_zero_check = 0;
  fork
    flit_watch_data();
  join_none
  for (int k = 0; k < 6; k++) begin
    link.dir[1].burst_bad_n = 1;
    link.dir[1].burst_bad_mode = k % 3;
    flit_read(home_line(1, tb_line_t'('h7a0 + k)), op);
    check(link.dir[1].burst_bad_n == 0, $sformatf(
          "flit_burst_placed: no damaged header flit was placed in the burst of read %0d", k));
    check(op.outcome == OUT_OK || op.outcome == OUT_POISON, $sformatf(
          "flit_burst_outcome: read %0d of line %0h ended with outcome %0d, not data or poison", k,
          op.line, op.outcome));
    cycles(200);
  end
  link.dir[1].burst_bad_n = 0;

  // the link is still in step
  flit_read(home_line(1, tb_line_t'('h7b0)), op);
  check(op.outcome == OUT_OK, $sformatf(
        "flit_burst_after: clean read after the damaged bursts ended with outcome %0d", op.outcome));
  note($sformatf("flit_hdr_in_burst: %0d lines good, %0d poisoned", flit_n_good, flit_n_poison));
  final_checks();
endtask

// The link controller loses an empty header flit of the idle far transmitter, then socket 0
// reads 8 far lines over 3,000 cycles. Only the rest of a burst may be lost, and none is open.
task automatic test_flit_lost_flit();
  tb_op op;
  tb_raw r;
  tb_hdr e;
  int n_poison;
  wait_link(200);
  flit_zero_check = 0;
  fork
    flit_watch_data();
  join_none
  e = new();
  r = link.dir[1].raw_hdr(e, 0, null);
  r.lost = 1;
  link.dir[1].raw_q.push_back(r);
  cycles(50);
  check(link.dir[1].raw_q.size() == 0, "flit_lost_sent: the lost header flit never left");
  n_poison = 0;
  for (int k = 0; k < 8; k++) begin
    longint t0 = cycle;
    flit_read(home_line(1, tb_line_t'('h7c0 + k)), op);
    if (op.outcome != OUT_OK) n_poison++;
    check(op.outcome == OUT_OK, $sformatf(
          "flit_lost_recovery: read %0d of 8 (line %0h) after the lost flit ended with outcome %0d",
          k, op.line, op.outcome));
    while (cycle - t0 < 375) @(negedge clk);
  end
  note($sformatf("flit_lost_flit: %0d of 8 reads poisoned or failed", n_poison));
  final_checks();
endtask

// The link controller loses the data flit of a far CompData, and socket 0 reads 7 more far
// lines while that read still waits. The lost line may end poisoned or with an error, every
// later line must arrive with good data.
task automatic test_flit_lost_data();
  tb_op first;
  tb_op op;
  int n_poison;
  wait_link(200);
  flit_zero_check = 0;
  fork
    flit_watch_data();
  join_none
  link.dir[1].lose_dat_n = 1;
  first = new_op(OP_RS, home_line(1, tb_line_t'('h7e0)), 0);
  sock[0].cores[0].queue_op(first);
  cycles(375);
  check(link.dir[1].lose_dat_n == 0, "flit_lost_data_sent: no data flit was lost");
  n_poison = 0;
  for (int k = 1; k < 8; k++) begin
    longint t0 = cycle;
    flit_read(home_line(1, tb_line_t'('h7e0 + k)), op);
    if (op.outcome != OUT_OK) n_poison++;
    check(op.outcome == OUT_OK, $sformatf(
          "flit_lost_data_recovery: read %0d of 8 (line %0h) after the lost data flit ended with outcome %0d",
          k, op.line, op.outcome));
    while (cycle - t0 < 375) @(negedge clk);
  end
  check(first.done && (first.outcome == OUT_POISON || first.outcome == OUT_ERR), $sformatf(
        "flit_lost_data_first: read of the lost line ended with outcome %0d (done %0d)",
        first.outcome, first.done));
  note($sformatf("flit_lost_data: %0d of 7 later reads poisoned or failed", n_poison));
  final_checks();
endtask

// A far CompData whose data flit is flagged, or fails its data check, is delivered with both
// poison bits and zero data.
task automatic test_flit_poison_zero();
  tb_op op;
  wait_link(200);
  flit_zero_check = 1;
  fork
    flit_watch_data();
  join_none

  link.dir[1].flag_dat_at = 1;
  flit_read(home_line(1, tb_line_t'('h7d0)), op);
  check(op.outcome == OUT_POISON, $sformatf(
        "flit_flagged_outcome: read with a flagged data flit ended with outcome %0d", op.outcome));
  cycles(200);

  link.dir[1].damage_dat_n = 1;
  flit_read(home_line(1, tb_line_t'('h7d1)), op);
  check(op.outcome == OUT_POISON, $sformatf(
        "flit_check_outcome: read with a data flit that fails its check ended with outcome %0d",
        op.outcome));
  cycles(200);

  check(flit_n_poison == 2, $sformatf("flit_poison_seen: %0d poisoned CompData seen, 2 expected",
                                      flit_n_poison));
  final_checks();
endtask

task automatic run_flit_test(output bit found);
  found = 1;
  case (test_name)
    "flit_hdr_in_burst":
    fork
      test_flit_hdr_in_burst();
    join
    "flit_lost_flit":
    fork
      test_flit_lost_flit();
    join
    "flit_lost_data":
    fork
      test_flit_lost_data();
    join
    "flit_poison_zero":
    fork
      test_flit_poison_zero();
    join
    default: found = 0;
  endcase
endtask
