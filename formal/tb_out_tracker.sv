module tb_out_tracker;
  import dcb_pkg::*;

  localparam int unsigned DEPTH = 32;
  localparam int unsigned IDX_W = $clog2(DEPTH);
  localparam int unsigned ACK_IDX_W = $clog2(COMPACK_DEPTH);
  localparam int unsigned CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic tick = 1'b0;
  logic watch = 1'b0;
  logic req_valid;
  fab_req_t req;
  logic ack_valid;
  fab_rsp_t ack;
  logic wdat_valid;
  fab_dat_t wdat;
  logic [3:0] ready;
  logic sent_valid;
  tx_sent_t sent;
  logic lrsp_valid;
  rx_msg_t lrsp;
  logic ldat_valid;
  rx_dat_t ldat;
  logic [NUM_MARKS-1:0] mark_valid;
  mark_t [NUM_MARKS-1:0] mark;
  logic look_ready;
  logic look_res_valid;
  logic [IDX_W-1:0] look_res_entry;
  logic look_res_proceed;
  logic link_en = 1'b1;
  logic drain = 1'b0;
  logic hold = 1'b0;
  logic expire_valid = 1'b0;
  logic [IDX_W-1:0] expire_idx = '0;
  gen_t expire_gen = '0;

  // the answer bound needs every answer taken at once
`ifdef OUT_TIMEOUT
  logic rsp_ready = 1'b1;
  logic dat_ready = 1'b1;
`else
  logic rsp_ready;
  logic dat_ready;

  assign rsp_ready = ready[0];
  assign dat_ready = ready[1];
`endif

  dcb_out_tracker_props u_props (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_tick            (tick),
      .i_watch           (watch),
      .i_req_valid       (req_valid),
      .i_req             (req),
      .i_taken_valid     (1'b0),
      .i_taken_addr      ('0),
      .i_ack_valid       (ack_valid),
      .i_ack             (ack),
      .i_wdat_valid      (wdat_valid),
      .i_wdat            (wdat),
      .i_rsp_ready       (rsp_ready),
      .i_dat_ready       (dat_ready),
      .i_tx_req_ready    (ready[2]),
      .i_tx_dat_ready    (ready[3]),
      .i_sent_valid      (sent_valid),
      .i_sent            (sent),
      .i_lrsp_valid      (lrsp_valid),
      .i_lrsp            (lrsp),
      .i_ldat_valid      (ldat_valid),
      .i_ldat            (ldat),
      .i_mark_valid      (mark_valid),
      .i_mark            (mark),
      .i_look_ready      (look_ready),
      .i_look_res_valid  (look_res_valid),
      .i_look_res_entry  (look_res_entry),
      .i_look_res_proceed(look_res_proceed),
      .i_look_res_addr   (8'h5a),
      .i_link_en         (link_en),
      .i_link_up         (1'b1),
      .i_hold_new        (hold),
      .i_drain           (drain),
      .i_clear_stale     (1'b0),
      .i_expire_valid    (expire_valid),
      .i_expire_idx      (expire_idx),
      .i_expire_gen      (expire_gen),
      .i_cancel_valid    (1'b0),
      .i_cancel_idx      ('0),
      .i_cancel_gen      ('0),
      .i_wb_taken_valid  (1'b0),
      .i_wb_taken_idx    ('0)
  );

  always #5 clk = !clk;

`ifdef OUT_TIMEOUT
  // the far side answers only some requests, late or never
  int watched = 0;
  int answered = 0;
  int undecoded = 0;

  always @(posedge clk) begin
    if (u_props.watch_start) watched++;
    if (u_props.watching_r && u_props.answer) answered++;
    if (u_props.watching_r && u_props.answer && !u_props.decoded_r) undecoded++;
  end
`else
  int alloc_count = 0;
  int free_count = 0;

  always @(posedge clk) begin
    if (u_props.alloc) alloc_count++;
    free_count += $countones(u_props.free);
  end
`endif

  // valid and data hold until the transfer
  logic req_fired;
  logic lrsp_fired;
  logic ldat_fired;
  logic wdat_fired;

  always @(posedge clk) begin
    req_fired  <= req_valid && u_props.u_harness.u_dut.o_req_ready;
    lrsp_fired <= lrsp_valid && u_props.u_harness.u_dut.o_lrsp_ready;
    ldat_fired <= ldat_valid && u_props.u_harness.u_dut.o_ldat_ready;
    wdat_fired <= wdat_valid && u_props.u_harness.u_dut.o_wdat_ready;
  end

  // Transfers out of the tracker that the requester and link transmit answer.
  // The CompAck and the sent report are registered in the tracker, so an entry
  // still shows live in the cycle after its one answer and can't be picked from
  // the tracker's state.
  logic dbid_fired;
  logic [IDX_W-1:0] dbid_entry;
  logic dat_fired;
  logic [ACK_IDX_W-1:0] dat_entry;
  logic tx_dat_fired;
  handle_t tx_dat_handle;

  always @(posedge clk) begin
    dbid_fired <= rst_n && u_props.u_harness.u_dut.o_rsp_valid && rsp_ready
        && (u_props.u_harness.u_dut.o_rsp.opcode == FRSP_COMP_DBID);
    dbid_entry <= IDX_W'(u_props.u_harness.u_dut.o_rsp.idx);
    dat_fired <= rst_n && u_props.u_harness.u_dut.o_dat_valid && dat_ready;
    dat_entry <= ACK_IDX_W'(u_props.u_harness.u_dut.o_dat.idx);
    tx_dat_fired <= rst_n && u_props.u_harness.u_dut.o_tx_dat_valid && ready[3];
    tx_dat_handle <= u_props.u_harness.u_dut.o_tx_dat.handle;
  end

  // The tracker registers the hold, so the port closes a cycle after the hold
  // rises and opens a cycle after it falls.
  logic hold_seen = 1'b0;
  int   holds = 0;
  int   refused = 0;

  always @(posedge clk) begin
    hold_seen <= rst_n && hold;
    if (rst_n && hold && !hold_seen) holds++;
    if (rst_n && hold_seen && req_valid) refused++;
  end

  a_closed_while_held :
  assert property (@(posedge clk) disable iff (!rst_n)
        hold_seen |-> !(req_valid && u_props.u_harness.u_dut.o_req_ready));

  // One answer per accepted request (Comp, CompDBID, ErrResp or CompData). The
  // count is taken down before the request port's transfer of the same cycle.
  fab_id_t rsp_id;
  fab_id_t dat_id;
  logic rsp_answer;
  logic dat_answer;
  int answers_owed[1 << FAB_ID_W];

  assign rsp_id = u_props.u_harness.u_dut.o_rsp.id;
  assign dat_id = u_props.u_harness.u_dut.o_dat.id;
  assign rsp_answer = u_props.u_harness.u_dut.o_rsp_valid && rsp_ready
      && (u_props.u_harness.u_dut.o_rsp.opcode inside {FRSP_COMP, FRSP_COMP_DBID, FRSP_ERR_RESP});
  assign dat_answer = u_props.u_harness.u_dut.o_dat_valid && dat_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      answers_owed = '{default: 0};
    end else begin
      if (rsp_answer) begin
        a_rsp_owed :
        assert (answers_owed[rsp_id] != 0)
        else $error("response to requester %h, which is owed no answer", rsp_id);
        if (answers_owed[rsp_id] != 0) answers_owed[rsp_id]--;
      end
      if (dat_answer) begin
        a_dat_owed :
        assert (answers_owed[dat_id] != 0)
        else $error("data to requester %h, which is owed no answer", dat_id);
        if (answers_owed[dat_id] != 0) answers_owed[dat_id]--;
      end
      if (req_valid && u_props.u_harness.u_dut.o_req_ready) answers_owed[req.id]++;
    end
  end

  // answers owed by the requester and link transmit
  logic [COMPACK_DEPTH-1:0] ack_owed;
  logic [DEPTH-1:0] wdat_owed;
  handle_t sent_queue[$];

  int first;
  int entry;
  logic [9:0] next_id = '0;

  initial begin
    req_valid = 1'b0;
    req = '0;
    ack_valid = 1'b0;
    ack = '0;
    wdat_valid = 1'b0;
    wdat = '0;
    ready = '0;
    sent_valid = 1'b0;
    sent = '0;
    lrsp_valid = 1'b0;
    lrsp = '0;
    ldat_valid = 1'b0;
    ldat = '0;
    mark_valid = '0;
    mark = '0;
    look_ready = 1'b0;
    look_res_valid = 1'b0;
    look_res_entry = '0;
    look_res_proceed = 1'b0;
    ack_owed = '0;
    wdat_owed = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle == CYCLES / 2) rst_n = 1'b0;
      if (cycle == CYCLES / 2 + 2) rst_n = 1'b1;

      // quiesce hold from containment, mostly low, cleared by the reset
      if (!rst_n) hold = 1'b0;
      else if (hold ? ($urandom_range(31) == 0) : ($urandom_range(127) == 0)) hold = !hold;
`ifdef OUT_TIMEOUT
      if ($urandom_range(2999) == 0) drain = !drain;
      if ($urandom_range(2999) == 0) link_en = !link_en;
      tick  = !tick || ($urandom_range(3) == 0);
      watch = $urandom_range(15) == 0;
      ready = {2'($urandom), 2'b11};
`endif

      // requests, with ids that no outstanding request uses for the answer bound
      if (!(req_valid && !req_fired && rst_n)) begin
        req_valid  = $urandom_range(1) == 1;
        req.opcode = fab_req_op_e'($urandom);
`ifdef OUT_TIMEOUT
        req.id = fab_id_t'(next_id);
        next_id++;
`else
        req.id = fab_id_t'($urandom);
`endif
        req.addr = line_addr_t'($urandom);
      end

      // one CompAck for each CompData taken, in any order
      if (dat_fired) ack_owed[dat_entry] = 1'b1;
      if (!rst_n) ack_owed = '0;
      ack_valid = 1'b0;
      ack.opcode = FRSP_COMP_ACK;
      ack.idx = fab_id_t'($urandom);
      if ($urandom_range(1) == 0) begin
        first = $urandom_range(COMPACK_DEPTH - 1);
        for (int step = 0; step < COMPACK_DEPTH; step++) begin
          entry = (first + step) % COMPACK_DEPTH;
          if (!ack_valid && ack_owed[entry]) begin
            ack_valid = 1'b1;
            ack.id = {BID_ACK, 8'(entry)};
            ack_owed[entry] = 1'b0;
          end
        end
      end

      // one WriteData or WriteDataCancel for each CompDBID taken
      if (dbid_fired) wdat_owed[dbid_entry] = 1'b1;
      if (!rst_n) wdat_owed = '0;
      if (!(wdat_valid && !wdat_fired && rst_n)) begin
        wdat_valid  = 1'b0;
        wdat.opcode = ($urandom_range(7) == 0) ? DAT_WRITE_DATA_CANCEL : DAT_WRITE_DATA;
        wdat.idx    = fab_id_t'($urandom);
        wdat.data   = {16{$urandom}};
        wdat.poison = poison_t'($urandom);
        if ($urandom_range(1) == 0) begin
          first = $urandom_range(DEPTH - 1);
          for (int step = 0; step < DEPTH; step++) begin
            entry = (first + step) % DEPTH;
            if (!wdat_valid && wdat_owed[entry]) begin
              wdat_valid = 1'b1;
              wdat.id = {BID_OUT, 8'(entry)};
              wdat_owed[entry] = 1'b0;
            end
          end
        end
      end
`ifndef OUT_TIMEOUT
      ready = 4'($urandom);
`endif
      // Link transmit reports each data flit it took once, in order, and reports
      // the inbound tracker's flits on the same port.
      if (tx_dat_fired) sent_queue.push_back(tx_dat_handle);
      if (!rst_n) sent_queue.delete();
      sent_valid = 1'b0;
      sent.src = SRC_OUT;
      sent.handle = handle_t'($urandom);
      if ((sent_queue.size() != 0) && ($urandom_range(1) == 0)) begin
        sent_valid  = 1'b1;
        sent.handle = sent_queue.pop_front();
      end else if ($urandom_range(7) == 0) begin
        sent_valid = 1'b1;
        sent.src   = SRC_IN;
      end

`ifdef OUT_TIMEOUT
      // link responses, mostly for no entry, so that many requests time out
      if (!(lrsp_valid && !lrsp_fired && rst_n)) begin
        lrsp_valid = $urandom_range(7) == 0;
        lrsp = rx_msg_t'({$urandom, $urandom, $urandom});
        case ($urandom_range(
            2
        ))
          0: lrsp.hdr.opcode = LOP_COMP;
          1: lrsp.hdr.opcode = LOP_COMP_DBID;
          default: lrsp.hdr.opcode = LOP_ERR_RESP;
        endcase
        lrsp.hdr.tag = ltag_t'($urandom_range(DEPTH - 1));
        lrsp.hdr.gen = u_props.u_harness.u_dut.gen_r[IDX_W'(lrsp.hdr.tag)];
      end
      if (!(ldat_valid && !ldat_fired && rst_n)) begin
        ldat_valid = $urandom_range(7) == 0;
        ldat.hdr.opcode = ($urandom_range(1) == 0) ? DAT_COMP_DATA_S : DAT_COMP_DATA_E;
        ldat.hdr.tag = ltag_t'($urandom_range(DEPTH - 1));
        ldat.hdr.gen = u_props.u_harness.u_dut.gen_r[IDX_W'(ldat.hdr.tag)];
        ldat.data = {16{$urandom}};
      end
      look_ready = $urandom_range(3) != 0;

      // a lookup result only for an open lookup, and none while held
      look_res_valid = 1'b0;
      look_res_proceed = $urandom_range(3) != 0;
      #1;
      if (rst_n && ($urandom_range(1) == 1) && !u_props.look_hold) begin
        first = $urandom_range(DEPTH - 1);
        for (int step = 0; step < DEPTH; step++) begin
          if (!look_res_valid && u_props.look_pending_r[IDX_W'(first+step)]) begin
            look_res_valid = 1'b1;
            look_res_entry = IDX_W'(first + step);
          end
        end
      end
`else
      // link responses, mostly for entries that wait for one
      if (!(lrsp_valid && !lrsp_fired && rst_n)) begin
        lrsp_valid = $urandom_range(3) == 0;
        lrsp = rx_msg_t'({$urandom, $urandom, $urandom});
        case ($urandom_range(
            3
        ))
          0: lrsp.hdr.opcode = LOP_COMP;
          1: lrsp.hdr.opcode = LOP_COMP_DBID;
          2: lrsp.hdr.opcode = LOP_ERR_RESP;
          default: lrsp.hdr.opcode = LOP_CANCEL_ACK;
        endcase
        lrsp.hdr.tag = ltag_t'($urandom_range(DEPTH - 1));
        if ($urandom_range(7) != 0) begin
          first = $urandom_range(DEPTH - 1);
          for (int step = 0; step < DEPTH; step++) begin
            entry = (first + step) % DEPTH;
            if (u_props.u_harness.u_dut.state_r[entry] inside {4'd2, 4'd4}) begin
              lrsp.hdr.tag = ltag_t'(entry);
              lrsp.hdr.gen = u_props.u_harness.u_dut.gen_r[entry];
            end
          end
        end
      end
      if (!(ldat_valid && !ldat_fired && rst_n)) begin
        ldat_valid = $urandom_range(3) == 0;
        ldat.hdr.opcode = ($urandom_range(1) == 0) ? DAT_COMP_DATA_S : DAT_COMP_DATA_E;
        ldat.hdr.tag = ltag_t'($urandom_range(DEPTH - 1));
        ldat.hdr.gen = gen_t'($urandom);
        if ($urandom_range(7) != 0) begin
          first = $urandom_range(DEPTH - 1);
          for (int step = 0; step < DEPTH; step++) begin
            entry = (first + step) % DEPTH;
            if (u_props.u_harness.u_dut.state_r[entry] == 4'd2) begin
              ldat.hdr.tag = ltag_t'(entry);
              ldat.hdr.gen = u_props.u_harness.u_dut.gen_r[entry];
            end
          end
        end
      end
      mark_valid = NUM_MARKS'($urandom);
      for (int m = 0; m < NUM_MARKS; m++) begin
        mark[m].tag = ltag_t'($urandom_range(DEPTH - 1));
        mark[m].gen = gen_t'($urandom);
      end
      look_ready = $urandom_range(3) != 0;
      if ($urandom_range(999) == 0) drain = !drain;
      expire_valid = $urandom_range(49) == 0;
      expire_idx = IDX_W'($urandom);
      expire_gen = u_props.u_harness.u_dut.gen_r[expire_idx];

      // a lookup result only for an entry whose lookup is open
      look_res_valid = 1'b0;
      if (rst_n && ($urandom_range(1) == 1) && !u_props.look_hold) begin
        look_res_entry = IDX_W'($urandom);
        for (int step = 0; step < DEPTH; step++) begin
          if (!look_res_valid && u_props.look_pending_r[IDX_W'(look_res_entry+IDX_W'(step))]) begin
            look_res_valid = 1'b1;
            look_res_entry = IDX_W'(look_res_entry + IDX_W'(step));
          end
        end
      end
      look_res_proceed = $urandom_range(3) != 0;
`endif
    end
`ifdef OUT_TIMEOUT
    $display(
        "tb_out_timeout: %0d cycles, %0d requests watched, %0d answered (%0d before any far response), %0d holds, %0d request cycles held off, no assertion failed",
        CYCLES, watched, answered, undecoded, holds, refused);
`else
    $display(
        "tb_out_tracker: %0d cycles, %0d allocations, %0d frees, %0d holds, %0d request cycles held off, no assertion failed",
        CYCLES, alloc_count, free_count, holds, refused);
`endif
    $finish;
  end

endmodule
