module tb_in_tracker;
  import dcb_pkg::*;
  import dcb_conflict_pkg::*;
  import dcb_filter_pkg::*;

  localparam int unsigned DEPTH = 32;
  localparam int unsigned ENTRY_W = $clog2(DEPTH);
  localparam int unsigned CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic lreq_valid;
  rx_msg_t lreq;
  logic lsnp_valid;
  rx_msg_t lsnp;
  logic ldat_valid;
  rx_dat_t ldat;
  logic [7:0] ready;
  logic hrsp_valid;
  fab_rsp_t hrsp;
  logic hdat_valid;
  fab_dat_t hdat;
  logic sent_valid;
  tx_sent_t sent;
  logic look_res_valid;
  look_kind_e look_res_kind;
  logic [ENTRY_W-1:0] look_res_entry;
  outcome_e look_res_outcome;
  logic far_res_valid;
  far_res_t far_res;
  logic go_valid;
  in_idx_t go_entry;
  logic expire_valid;
  logic [ENTRY_W-1:0] expire_idx;
  logic drain = 1'b0;

  dcb_in_tracker_props u_props (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_lreq_valid      (lreq_valid),
      .i_lreq            (lreq),
      .i_lsnp_valid      (lsnp_valid),
      .i_lsnp            (lsnp),
      .i_ldat_valid      (ldat_valid),
      .i_ldat            (ldat),
      .i_freq_ready      (ready[0]),
      .i_fsnp_ready      (ready[1]),
      .i_frsp_ready      (ready[2]),
      .i_fdat_ready      (ready[3]),
      .i_hrsp_valid      (hrsp_valid),
      .i_hrsp            (hrsp),
      .i_hdat_valid      (hdat_valid),
      .i_hdat            (hdat),
      .i_tx_rsp_ready    (ready[4]),
      .i_tx_dat_ready    (ready[5]),
      .i_sent_valid      (sent_valid),
      .i_sent            (sent),
      .i_look_ready      (ready[6]),
      .i_look_res_valid  (look_res_valid),
      .i_look_res_kind   (look_res_kind),
      .i_look_res_entry  (look_res_entry),
      .i_look_res_outcome(look_res_outcome),
      .i_look_res_addr   (8'h3c),
      .i_line_rd_addr    ({8'h3c, 8'h3c}),
      .i_far_ready       (ready[7]),
      .i_far_res_valid   (far_res_valid),
      .i_far_res         (far_res),
      .i_pin_set         ('0),
      .i_go_valid        (go_valid),
      .i_go_entry        (go_entry),
      .i_wake            (1'b1),
      .i_expire_valid    (expire_valid),
      .i_expire_idx      (expire_idx),
      .i_drain           (drain),
      .i_hold            (1'b0)
  );

  always #5 clk = !clk;

  int alloc_count = 0;
  int free_count = 0;

  always @(posedge clk) begin
    if (u_props.look_take) alloc_count++;
    free_count += $countones(u_props.look_free);
  end

  // far messages hold until taken
  logic lreq_fired;
  logic lsnp_fired;
  logic ldat_fired;
  logic hrsp_fired;
  logic hdat_fired;

  always @(posedge clk) begin
    hrsp_fired <= hrsp_valid && u_props.hrsp_ready;
    hdat_fired <= hdat_valid && u_props.hdat_ready;
    lreq_fired <= lreq_valid && u_props.u_harness.u_dut.o_lreq_ready;
    lsnp_fired <= lsnp_valid && u_props.u_harness.u_dut.o_lsnp_ready;
    ldat_fired <= ldat_valid && u_props.u_harness.u_dut.o_ldat_ready;
  end

  // A filter result names only a request that has left for the filter and waits for it.
  // An entry in the tracker's line register already waits, but its request has not left.
  logic [DEPTH-1:0] far_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      far_open <= '0;
    end else begin
      far_open <= far_open & u_props.u_harness.u_dut.flt_wait_vec;
      if (far_res_valid) far_open[ENTRY_W'(far_res.entry)] <= 1'b0;
      if (u_props.u_harness.u_dut.o_far_valid && ready[7]) begin
        far_open[ENTRY_W'(u_props.u_harness.u_dut.o_far.entry)] <= 1'b1;
      end
    end
  end

  int first;
  int entry;
  logic [2:0] kind;

  // an entry that waits for the local home, or -1
  function automatic int waiting_entry();
    int start;
    start = $urandom_range(DEPTH - 1);
    for (int step = 0; step < DEPTH; step++) begin
      if (u_props.u_harness.u_dut.state_r[ENTRY_W'(start+step)] == 5'd2) begin
        return int'(ENTRY_W'(start + step));
      end
    end
    return -1;
  endfunction

  initial begin
    lreq_valid = 1'b0;
    lreq = '0;
    lsnp_valid = 1'b0;
    lsnp = '0;
    ldat_valid = 1'b0;
    ldat = '0;
    ready = '0;
    hrsp_valid = 1'b0;
    hrsp = '0;
    hdat_valid = 1'b0;
    hdat = '0;
    sent_valid = 1'b0;
    sent = '0;
    look_res_valid = 1'b0;
    look_res_kind = LOOK_FAR_REQ;
    look_res_entry = '0;
    look_res_outcome = OUTCOME_PROCEED;
    far_res_valid = 1'b0;
    far_res = '0;
    go_valid = 1'b0;
    go_entry = '0;
    expire_valid = 1'b0;
    expire_idx = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle == CYCLES / 2) rst_n = 1'b0;
      if (cycle == CYCLES / 2 + 2) rst_n = 1'b1;
      if ($urandom_range(1999) == 0) drain = !drain;
      ready = 8'($urandom) | 8'($urandom);

      // far requests, snoops and write data on a few tags
      if (!(lreq_valid && !lreq_fired && rst_n)) begin
        lreq_valid = $urandom_range(5) == 0;
        lreq = rx_msg_t'({$urandom, $urandom, $urandom});
        case ($urandom_range(
            3
        ))
          0: lreq.hdr.opcode = LOP_READ_SHARED;
          1: lreq.hdr.opcode = LOP_READ_UNIQUE;
          2: lreq.hdr.opcode = LOP_WRITE_BACK;
          default: lreq.hdr.opcode = ($urandom_range(7) == 0) ? LOP_CANCEL : LOP_READ_SHARED;
        endcase
        lreq.hdr.tag  = ltag_t'($urandom_range(63));
        lreq.hdr.addr = line_addr_t'($urandom_range(7));
      end
      if (!(lsnp_valid && !lsnp_fired && rst_n)) begin
        lsnp_valid = $urandom_range(7) == 0;
        lsnp = rx_msg_t'({$urandom, $urandom, $urandom});
        lsnp.hdr.opcode = ($urandom_range(1) == 0) ? LOP_SNP_SHARED : LOP_SNP_UNIQUE;
        lsnp.hdr.tag = ltag_t'($urandom_range(63));
        lsnp.hdr.addr = line_addr_t'($urandom_range(7));
      end
      if (!(ldat_valid && !ldat_fired && rst_n)) begin
        ldat_valid = $urandom_range(7) == 0;
        ldat.hdr.opcode = DAT_WRITE_DATA;
        ldat.hdr.tag = ltag_t'($urandom_range(63));
        ldat.hdr.gen = gen_t'($urandom);
        ldat.data = {16{$urandom}};
      end

      // the local home answers entries it was asked about, and sometimes others
      if (!(hrsp_valid && !hrsp_fired && rst_n)) begin
        hrsp_valid = 1'b0;
        entry = waiting_entry();
        if ((entry >= 0) && ($urandom_range(1) == 0)) begin
          kind = 3'(u_props.u_harness.u_dut.kind_r[entry]);
          hrsp_valid = (kind != 3'd0) && (kind != 3'd1) || ($urandom_range(7) == 0);
          case (kind)
            3'd2: hrsp.opcode = ($urandom_range(1) == 0) ? FRSP_COMP : FRSP_COMP_DBID;
            3'd3, 3'd4: hrsp.opcode = ($urandom_range(1) == 0) ? FRSP_SNP_RESP_I : FRSP_SNP_RESP_S;
            default: hrsp.opcode = FRSP_ERR_RESP;
          endcase
          hrsp.id  = bridge_id(BID_IN, 8'(entry));
          hrsp.idx = fab_id_t'($urandom);
        end
      end
      if (!(hdat_valid && !hdat_fired && rst_n)) begin
        hdat_valid = 1'b0;
        entry = waiting_entry();
        if ((entry >= 0) && !(hrsp_valid && (hrsp.id == bridge_id(
                BID_IN, 8'(entry)
            ))) && ($urandom_range(
                1
            ) == 0)) begin
          kind = 3'(u_props.u_harness.u_dut.kind_r[entry]);
          hdat_valid = kind != 3'd2;
          if (kind <= 3'd1)
            hdat.opcode = ($urandom_range(1) == 0) ? DAT_COMP_DATA_S : DAT_COMP_DATA_E;
          else hdat.opcode = ($urandom_range(1) == 0) ? DAT_SNP_DATA_I : DAT_SNP_DATA_S;
          hdat.id   = bridge_id(BID_IN, 8'(entry));
          hdat.idx  = fab_id_t'($urandom);
          hdat.data = {16{$urandom}};
        end
      end
      sent_valid = 1'b0;
      sent.src = SRC_IN;
      first = $urandom_range(DEPTH - 1);
      for (int step = 0; step < DEPTH; step++) begin
        if (!sent_valid && (u_props.u_harness.u_dut.state_r[ENTRY_W'(first + step)] == 5'd3)
            && ($urandom_range(
                1
            ) == 0)) begin
          sent_valid  = 1'b1;
          sent.handle = handle_t'(ENTRY_W'(first + step));
        end
      end
      far_res_valid = 1'b0;
      far_res = far_res_t'({$urandom, $urandom});
      first = $urandom_range(DEPTH - 1);
      for (int step = 0; step < DEPTH; step++) begin
        if (!far_res_valid && far_open[ENTRY_W'(first + step)]
            && u_props.u_harness.u_dut.flt_wait_vec[ENTRY_W'(first + step)]
            && ($urandom_range(1) == 0)) begin
          far_res_valid = 1'b1;
          far_res.entry = in_idx_t'(ENTRY_W'(first + step));
        end
      end
      if (u_props.u_harness.u_dut.state_r[ENTRY_W'(far_res.entry)] == 5'd16) begin
        far_res.outcome = FRES_REMOVED;
      end else if (u_props.u_harness.u_dut.kind_r[ENTRY_W'(far_res.entry)] == 3'd2) begin
        far_res.outcome = far_outcome_e'($urandom_range(2, 4));
      end else begin
        case ($urandom_range(
            2
        ))
          0: far_res.outcome = FRES_GO;
          1: far_res.outcome = FRES_SNOOP;
          default: far_res.outcome = FRES_RETRY;
        endcase
      end
      go_valid = $urandom_range(7) == 0;
      go_entry = in_idx_t'($urandom_range(DEPTH - 1));
      expire_valid = $urandom_range(31) == 0;
      expire_idx = ENTRY_W'($urandom);

      // a lookup result only for an open lookup, of the kind it asked
      look_res_valid = 1'b0;
      look_res_outcome = ($urandom_range(3) == 0) ? OUTCOME_WAIT : OUTCOME_PROCEED;
      if (rst_n && ($urandom_range(1) == 1)) begin
        first = $urandom_range(DEPTH - 1);
        for (int step = 0; step < DEPTH; step++) begin
          if (!look_res_valid && u_props.look_pending_r[ENTRY_W'(first+step)]) begin
            look_res_valid = 1'b1;
            look_res_entry = ENTRY_W'(first + step);
            look_res_kind  = u_props.look_snoop_r[look_res_entry] ? LOOK_FAR_SNP : LOOK_FAR_REQ;
          end
        end
      end

      // filter results and completions only for entries that wait for them
      #1;
      if (!u_props.results_waited) far_res_valid = 1'b0;
      #1;
      if (!u_props.results_waited) go_valid = 1'b0;
    end
    $display("tb_in_tracker: %0d cycles, %0d allocations, %0d frees, no assertion failed", CYCLES,
             alloc_count, free_count);
    $finish;
  end

endmodule
