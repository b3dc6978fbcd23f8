module dcb_out_tracker_send
  import dcb_pkg::*;
#(
    parameter  int unsigned DEPTH = 128,
    localparam int unsigned IDX_W = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // a request whose lookup proceeded, sent unless already answered
    input  logic                    i_look_send,
    input  logic        [IDX_W-1:0] i_look_idx,
    input  fab_req_op_e             i_look_op,
    input  gen_t                    i_look_gen,
    input  line_addr_t              i_look_addr,
    output logic                    o_look_hold,

    // Cancels from containment
    input  logic                          i_cancel_valid,
    output logic                          o_cancel_ready,
    input  logic [IDX_W-1:0]              i_cancel_idx,
    input  gen_t                          i_cancel_gen,
    input  logic [DEPTH-1:0][NUM_GEN-1:0] i_stale,

    // REQ messages to link transmit, and whether the message at the output is
    // withdrawn: a request whose generation is marked stale, or a Cancel whose
    // mark has cleared
    output logic     o_tx_req_valid,
    input  logic     i_tx_req_ready,
    output msg_hdr_t o_tx_req,
    output logic     o_tx_req_dead,

    // every change to the stale marks in the previous cycle
    input tag_event_t i_stale_set,
    input tag_event_t i_stale_clear_rsp,
    input tag_event_t i_stale_clear_dat,
    input tag_event_t i_stale_clear_withdrawn,
    input logic       i_stale_clear_all,

    // local write data or its cancel, taken and dropped during a drain; its
    // idx carries nothing here
    input  logic                            i_wdat_valid,
    output logic                            o_wdat_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  fab_dat_t                        i_wdat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [DEPTH-1:0]            i_wdat_due,
    input  logic     [DEPTH-1:0][GEN_W-1:0] i_gen,
    input  logic                            i_drain,
    output logic                            o_wdat_expected,
    output logic                            o_wdat_fire,
    output logic                            o_wdat_forward,
    output logic     [IDX_W-1:0]            o_wdat_idx,

    // WriteData lines to link transmit
    output logic    o_tx_dat_valid,
    input  logic    i_tx_dat_ready,
    output tx_dat_t o_tx_dat,

    output logic o_busy
);

  // Cancel waiting for the send register
  logic                 cancel_valid_r;
  logic     [IDX_W-1:0] cancel_idx_r;
  gen_t                 cancel_gen_r;
  logic                 cancel_stale;
  logic                 cancel_load;
  logic                 cancel_done;

  // REQ send register
  logic                 req_ready;
  logic                 req_valid;
  msg_hdr_t             req;

  assign o_cancel_ready = i_rst_n && !cancel_valid_r;

  // a mark cleared meanwhile by its CancelAck or the drain needs no Cancel
  assign cancel_stale = i_stale[cancel_idx_r][cancel_gen_r];
  assign cancel_load = cancel_valid_r && cancel_stale && req_ready;
  assign cancel_done = cancel_load || (cancel_valid_r && !cancel_stale);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cancel_valid_r <= 1'b0;
    end else if (i_cancel_valid && o_cancel_ready) begin
      cancel_valid_r <= 1'b1;
    end else if (cancel_done) begin
      cancel_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cancel_valid && o_cancel_ready) begin
      cancel_idx_r <= i_cancel_idx;
      cancel_gen_r <= i_cancel_gen;
    end
  end

  // A waiting Cancel holds the lookup results back, so it never meets a
  // request for the send register.
  assign o_look_hold = !req_ready || cancel_valid_r;
  assign req_valid   = i_look_send || cancel_load;

  always_comb begin
    req = '0;
    if (cancel_load) begin
      req.opcode = LOP_CANCEL;
      req.tag    = LTAG_W'(cancel_idx_r);
      req.gen    = cancel_gen_r;
    end else begin
      case (i_look_op)
        FREQ_READ_UNIQUE: req.opcode = LOP_READ_UNIQUE;
        FREQ_WRITE_BACK:  req.opcode = LOP_WRITE_BACK;
        default:          req.opcode = LOP_READ_SHARED;
      endcase
      req.tag  = LTAG_W'(i_look_idx);
      req.gen  = i_look_gen;
      req.addr = i_look_addr;
    end
  end

  // The send register has a spare, so its ready is a register. Each slot keeps
  // the stale mark that its tag and generation had in the previous cycle, and
  // the changes of that cycle, which arrive registered, bring it up to date. The
  // withdrawn bit is thus formed from registers alone, with no lookup in the
  // stale masks. A request enters with its fresh generation unmarked, and a
  // Cancel only while its mark is set.
  function automatic logic hits(tag_event_t event_in, ltag_t tag, gen_t gen);
    return event_in.valid && (event_in.tag == tag) && (event_in.gen == gen);
  endfunction

  function automatic logic stale_now(ltag_t tag, gen_t gen, logic stale_before);
    logic cleared;
    cleared = i_stale_clear_all || hits(i_stale_clear_rsp, tag, gen)
              || hits(i_stale_clear_dat, tag, gen) || hits(i_stale_clear_withdrawn, tag, gen);
    return !cleared && (stale_before || hits(i_stale_set, tag, gen));
  endfunction

  logic     main_valid_r;
  msg_hdr_t main_r;
  logic     main_stale_r;
  logic     spare_valid_r;
  msg_hdr_t spare_r;
  logic     spare_stale_r;
  logic     main_free;
  logic     req_fire;
  logic     main_stale;
  logic     spare_stale;

  assign req_ready   = i_rst_n && !spare_valid_r;
  assign req_fire    = req_valid && req_ready;
  assign main_free   = !main_valid_r || i_tx_req_ready;
  assign main_stale  = stale_now(main_r.tag, main_r.gen, main_stale_r);
  assign spare_stale = stale_now(spare_r.tag, spare_r.gen, spare_stale_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      main_valid_r  <= 1'b0;
      spare_valid_r <= 1'b0;
    end else if (main_free) begin
      main_valid_r  <= spare_valid_r || req_fire;
      spare_valid_r <= 1'b0;
    end else if (req_fire) begin
      spare_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!main_free) begin
      main_stale_r <= main_stale;
    end else if (spare_valid_r) begin
      main_r       <= spare_r;
      main_stale_r <= spare_stale;
    end else begin
      main_r       <= req;
      main_stale_r <= cancel_load;
    end
    if (!main_free && req_fire) begin
      spare_r       <= req;
      spare_stale_r <= cancel_load;
    end else begin
      spare_stale_r <= spare_stale;
    end
  end

  assign o_tx_req_valid = main_valid_r;
  assign o_tx_req       = main_r;
  assign o_tx_req_dead  = (main_r.opcode == LOP_CANCEL) ? !main_stale : main_stale;

  // write data for an entry given CompDBID
  logic                wdat_ready;
  logic                wdat_fire;
  logic                wdat_cancel;
  logic    [IDX_W-1:0] wdat_idx;
  tx_dat_t             wdat_line;

  // The entry table checks its own entry for the data, so the fire it sees
  // leaves out the search of the entries that await data.
  logic wdat_id_ok;

  assign wdat_idx = IDX_W'(i_wdat.id[BID_ENTRY_W-1:0]);
  assign wdat_id_ok = (i_wdat.id[FAB_ID_W-1-:2] == BID_OUT)
                      && (32'(i_wdat.id[BID_ENTRY_W-1:0]) < DEPTH);
  assign o_wdat_expected = wdat_id_ok && i_wdat_due[wdat_idx];
  assign o_wdat_fire = wdat_fire && wdat_id_ok;
  assign o_wdat_ready = wdat_ready;
  assign wdat_fire = i_wdat_valid && wdat_ready;
  assign o_wdat_forward = wdat_fire && o_wdat_expected && !i_drain;
  assign o_wdat_idx = wdat_idx;
  assign wdat_cancel = i_wdat.opcode == DAT_WRITE_DATA_CANCEL;

  // a cancel leaves with zero content, whatever the requester drove
  always_comb begin
    wdat_line.hdr.opcode = wdat_cancel ? DAT_WRITE_DATA_CANCEL : DAT_WRITE_DATA;
    wdat_line.hdr.tag    = LTAG_W'(wdat_idx);
    wdat_line.hdr.gen    = i_gen[wdat_idx];
    wdat_line.hdr.poison = wdat_cancel ? '0 : i_wdat.poison;
    wdat_line.handle     = HANDLE_W'(wdat_idx);
    wdat_line.data       = wdat_cancel ? '0 : i_wdat.data;
  end

  dcb_skid #(
      .WIDTH($bits(tx_dat_t))
  ) u_dat_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(o_wdat_forward),
      .o_ready(wdat_ready),
      .i_data (wdat_line),
      .o_valid(o_tx_dat_valid),
      .i_ready(i_tx_dat_ready),
      .o_data (o_tx_dat)
  );

  assign o_busy = o_tx_req_valid || o_tx_dat_valid || cancel_valid_r;

  // assertions
  property p_send_apart;
    @(posedge i_clk) disable iff (!i_rst_n) !(i_look_send && cancel_load);
  endproperty

  property p_send_room;
    @(posedge i_clk) disable iff (!i_rst_n) i_look_send |-> req_ready;
  endproperty

  property p_spare_stalled;
    @(posedge i_clk) disable iff (!i_rst_n) spare_valid_r |-> main_valid_r;
  endproperty

  property p_main_stale;
    @(posedge i_clk) disable iff (!i_rst_n)
        main_valid_r |-> main_stale == i_stale[IDX_W'(main_r.tag)][main_r.gen];
  endproperty

  property p_tx_req_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_tx_req_valid && !i_tx_req_ready |=> o_tx_req_valid
        && $stable(
        o_tx_req
    );
  endproperty

  property p_tx_dat_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_tx_dat_valid && !i_tx_dat_ready |=> o_tx_dat_valid
        && $stable(
        o_tx_dat
    );
  endproperty

  a_send_apart :
  assert property (p_send_apart);
  a_send_room :
  assert property (p_send_room);
  a_spare_stalled :
  assert property (p_spare_stalled);
  a_main_stale :
  assert property (p_main_stale);
  a_tx_req_stable :
  assert property (p_tx_req_stable);
  a_tx_dat_stable :
  assert property (p_tx_dat_stable);

endmodule
