module dcb_in_tracker_alloc
  import dcb_pkg::*;
#(
    parameter  int unsigned TRACKER_DEPTH = TRACKER_DEPTH_DEFAULT,
    parameter  int unsigned LINE_W        = LINE_MAX_W,
    parameter  int unsigned SNOOP_FLOOR   = IN_SNOOP_FLOOR_DEFAULT,
    parameter  int unsigned NUM_CLEARS    = 4,
    localparam int unsigned ENTRY_W       = $clog2(TRACKER_DEPTH),
    localparam int unsigned COUNT_W       = $clog2(TRACKER_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // far requests and snoops
    input  logic    i_lreq_valid,
    output logic    o_lreq_ready,
    input  rx_msg_t i_lreq,
    input  logic    i_lsnp_valid,
    output logic    o_lsnp_ready,
    input  rx_msg_t i_lsnp,
    input  logic    i_hold,
    input  logic    i_drain,

    // requests to local homes, snoops of local caches
    output logic     o_freq_valid,
    input  logic     i_freq_ready,
    output fab_req_t o_freq,
    output logic     o_fsnp_valid,
    input  logic     i_fsnp_ready,
    output fab_snp_t o_fsnp,

    // entry offered for allocation
    input logic               i_free_valid,
    input logic [ENTRY_W-1:0] i_free_idx,
    input logic [COUNT_W-1:0] i_free_count,

    // allocation of the offered entry
    output logic     o_alloc_valid,
    output link_op_e o_alloc_op,
    output ltag_t    o_alloc_tag,
    output gen_t     o_alloc_gen,

    // conflict lookup of the new entry, port B
    output logic               o_look_valid,
    input  logic               i_look_ready,
    output logic [ENTRY_W-1:0] o_look_entry,
    output logic               o_look_snoop,
    output logic [ LINE_W-1:0] o_look_addr,

    // entries whose line is clear, issued to the local fabric
    input  logic                      i_issue_req_valid,
    input  fab_req_op_e               i_issue_req_op,
    input  logic        [ENTRY_W-1:0] i_issue_req_entry,
    input  logic        [ LINE_W-1:0] i_issue_req_addr,
    input  logic                      i_issue_snp_valid,
    input  fab_snp_op_e               i_issue_snp_op,
    input  logic        [ENTRY_W-1:0] i_issue_snp_entry,
    input  logic        [ LINE_W-1:0] i_issue_snp_addr,
    output logic                      o_room_req,
    output logic                      o_room_snp,
    output logic                      o_idle,

    // cancel of a live transaction
    output logic               o_mark_valid,
    output logic [ENTRY_W-1:0] o_mark_entry,

    // cancel answered at once
    input  logic     i_ack_room,
    output logic     o_ack_valid,
    output msg_hdr_t o_ack,

    // map slots of transactions that end this cycle
    input logic  [NUM_CLEARS-1:0]              i_clear_valid,
    input logic  [NUM_CLEARS-1:0][ENTRY_W-1:0] i_clear_entry,
    input logic  [NUM_CLEARS-1:0]              i_clear_snoop,
    input ltag_t [NUM_CLEARS-1:0]              i_clear_tag,

    // far write data lookup, as of the next cycle
    input  ltag_t               i_wdat_tag,
    output logic                o_wdat_live,
    output gen_t                o_wdat_gen,
    output logic  [ENTRY_W-1:0] o_wdat_entry,

    // far write data lookup, as of this cycle
    input  ltag_t               i_wdat_check_tag,
    output logic                o_wdat_check_live,
    output gen_t                o_wdat_check_gen,
    output logic  [ENTRY_W-1:0] o_wdat_check_entry,

    output logic     o_err_valid,
    output err_rec_t o_err
);

  localparam int unsigned IN_DEPTH = 2;
  localparam int unsigned FREQ_DEPTH = 4;
  localparam int unsigned FSNP_DEPTH = 8;
  localparam int unsigned IN_CNT_W = $clog2(IN_DEPTH + 1);
  localparam int unsigned FREQ_CNT_W = $clog2(FREQ_DEPTH + 1);
  localparam int unsigned FSNP_CNT_W = $clog2(FSNP_DEPTH + 1);
  localparam int unsigned REQ_TAGS = 1 << LTAG_W;
  localparam int unsigned SNP_TAG_W = $clog2(SNOOP_TRACKER_DEPTH);
  localparam int unsigned REQ_READS = 3;

  typedef struct packed {
    logic [ENTRY_W-1:0] entry;
    logic               snoop;
    logic [LINE_W-1:0]  addr;
  } look_t;

  logic look_room;

  // input queues
  rx_msg_t req_head;
  logic    req_full;
  logic    req_empty;
  logic    req_pop;
  rx_msg_t snp_head;
  logic    snp_full;
  logic    snp_empty;
  logic    snp_pop;

  // fill levels are not needed, full and empty are
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  IN_CNT_W-1:0] req_count;
  logic [  IN_CNT_W-1:0] snp_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FREQ_CNT_W-1:0] freq_count;
  logic [FSNP_CNT_W-1:0] fsnp_count;

  // Far messages without an entry when the drain starts are discarded, and so is every
  // one offered while it runs, so none reaches the home after the drain. The drain is
  // registered, as the hold is, so one message can still take an entry in the drain's
  // first cycle, and the drain finishes that entry like any other.
  logic drop_r;
  logic req_push;
  logic snp_push;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) drop_r <= 1'b0;
    else drop_r <= i_drain;
  end

  assign o_lreq_ready = i_rst_n && (!req_full || drop_r);
  assign o_lsnp_ready = i_rst_n && (!snp_full || drop_r);
  assign req_push     = i_lreq_valid && o_lreq_ready && !drop_r;
  assign snp_push     = i_lsnp_valid && o_lsnp_ready && !drop_r;

  dcb_fifo #(
      .DEPTH(IN_DEPTH),
      .WIDTH($bits(rx_msg_t))
  ) u_req_in (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (req_push),
      .i_push_data(i_lreq),
      .o_full     (req_full),
      .i_pop      (req_pop),
      .o_pop_data (req_head),
      .o_empty    (req_empty),
      .o_count    (req_count)
  );

  dcb_fifo #(
      .DEPTH(IN_DEPTH),
      .WIDTH($bits(rx_msg_t))
  ) u_snp_in (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (snp_push),
      .i_push_data(i_lsnp),
      .o_full     (snp_full),
      .i_pop      (snp_pop),
      .o_pop_data (snp_head),
      .o_empty    (snp_empty),
      .o_count    (snp_count)
  );

  // the credit bit was for link receive, addresses are read from the winner
  /* verilator lint_off UNUSEDSIGNAL */
  msg_hdr_t req_hdr;
  msg_hdr_t snp_hdr;
  msg_hdr_t win_hdr;
  /* verilator lint_on UNUSEDSIGNAL */

  assign req_hdr = req_head.hdr;
  assign snp_hdr = snp_head.hdr;

  // reverse maps
  logic [ REQ_READS-1:0]                rmap_live;
  gen_t [ REQ_READS-1:0]                rmap_gen;
  logic [ REQ_READS-1:0][  ENTRY_W-1:0] rmap_entry;
  logic                                 smap_live;
  gen_t                                 smap_gen;
  logic [   ENTRY_W-1:0]                smap_entry;
  logic                                 req_alloc;
  logic                                 snp_alloc;
  logic [NUM_CLEARS-1:0][SNP_TAG_W-1:0] snp_clear_tag;

  always_comb begin
    for (int c = 0; c < NUM_CLEARS; c++) snp_clear_tag[c] = i_clear_tag[c][SNP_TAG_W-1:0];
  end

  dcb_in_tracker_map #(
      .TAGS      (REQ_TAGS),
      .ENTRY_W   (ENTRY_W),
      .READS     (REQ_READS),
      .CLEARS    (NUM_CLEARS),
      .READ_AHEAD(3'b010)
  ) u_req_map (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_set      (req_alloc),
      .i_set_tag  (req_hdr.tag),
      .i_set_gen  (req_hdr.gen),
      .i_set_entry(i_free_idx),
      .i_clear    (i_clear_valid & ~i_clear_snoop),
      .i_clear_tag(i_clear_tag),
      .i_rd_tag   ({i_wdat_check_tag, i_wdat_tag, req_hdr.tag}),
      .o_rd_live  (rmap_live),
      .o_rd_gen   (rmap_gen),
      .o_rd_entry (rmap_entry)
  );

  dcb_in_tracker_map #(
      .TAGS   (SNOOP_TRACKER_DEPTH),
      .ENTRY_W(ENTRY_W),
      .READS  (1),
      .CLEARS (NUM_CLEARS)
  ) u_snp_map (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_set      (snp_alloc),
      .i_set_tag  (snp_hdr.tag[SNP_TAG_W-1:0]),
      .i_set_gen  (snp_hdr.gen),
      .i_set_entry(i_free_idx),
      .i_clear    (i_clear_valid & i_clear_snoop),
      .i_clear_tag(snp_clear_tag),
      .i_rd_tag   (snp_hdr.tag[SNP_TAG_W-1:0]),
      .o_rd_live  (smap_live),
      .o_rd_gen   (smap_gen),
      .o_rd_entry (smap_entry)
  );

  assign o_wdat_live        = rmap_live[1];
  assign o_wdat_gen         = rmap_gen[1];
  assign o_wdat_entry       = rmap_entry[1];
  assign o_wdat_check_live  = rmap_live[2];
  assign o_wdat_check_gen   = rmap_gen[2];
  assign o_wdat_check_entry = rmap_entry[2];

  // output queues
  logic     freq_full;
  logic     freq_empty;
  fab_req_t freq_push_data;
  logic     fsnp_full;
  logic     fsnp_empty;
  fab_snp_t fsnp_push_data;

  // The quiesce hold is registered here, as in the outbound tracker, because
  // containment drives it to both trackers. Containment allows for the cycle.
  logic hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) hold_r <= 1'b0;
    else hold_r <= i_hold;
  end

  // request head
  logic     req_is_alloc;
  logic     req_is_cancel;
  logic     req_same;
  logic     req_other;
  logic     req_room;
  logic     req_go;

  assign req_is_alloc = (req_hdr.opcode == LOP_READ_SHARED) || (req_hdr.opcode == LOP_READ_UNIQUE)
                        || (req_hdr.opcode == LOP_WRITE_BACK);
  assign req_is_cancel = req_hdr.opcode == LOP_CANCEL;
  assign req_same = rmap_live[0] && (rmap_gen[0] == req_hdr.gen);
  assign req_other = rmap_live[0] && (rmap_gen[0] != req_hdr.gen);
  assign req_room = i_free_valid && (i_free_count > COUNT_W'(SNOOP_FLOOR)) && look_room && !hold_r;

  // a tag live under another generation waits for that transaction to end
  always_comb begin
    if (req_empty || drop_r) req_go = 1'b0;
    else if (req_is_alloc) req_go = req_same || (!req_other && req_room);
    else if (req_is_cancel) req_go = i_ack_room;
    else req_go = 1'b1;
  end

  // snoop head
  logic snp_tag_ok;
  logic snp_is_alloc;
  logic snp_is_cancel;
  logic snp_same;
  logic snp_other;
  logic snp_room;
  logic snp_go;

  assign snp_tag_ok = 32'(snp_hdr.tag) < SNOOP_TRACKER_DEPTH;
  assign snp_is_alloc = (snp_hdr.opcode == LOP_SNP_SHARED) || (snp_hdr.opcode == LOP_SNP_UNIQUE);
  assign snp_is_cancel = snp_hdr.opcode == LOP_SNP_CANCEL;
  assign snp_same = smap_live && (smap_gen == snp_hdr.gen);
  assign snp_other = smap_live && (smap_gen != snp_hdr.gen);
  assign snp_room = i_free_valid && o_room_snp && look_room;

  always_comb begin
    if (snp_empty || drop_r) snp_go = 1'b0;
    else if (!snp_tag_ok) snp_go = 1'b1;
    else if (snp_is_alloc) snp_go = snp_same || (!snp_other && snp_room);
    else if (snp_is_cancel) snp_go = i_ack_room;
    else snp_go = 1'b1;
  end

  // one far message a cycle, requests and snoops in turn
  logic [1:0] grant;
  logic       grant_idx;

  dcb_rr_arb #(
      .N(2)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      ({snp_go, req_go}),
      .i_advance  (1'b1),
      .o_grant    (grant),
      .o_grant_idx(grant_idx)
  );

  assign req_pop = grant[0] || (drop_r && !req_empty);
  assign snp_pop = grant[1] || (drop_r && !snp_empty);

  // winner
  rx_msg_t               win_msg;
  logic                  win_same;
  logic    [ENTRY_W-1:0] win_entry;
  logic                  win_cancel;
  logic                  win_dup;
  logic                  win_unknown;
  logic                  win_bad_tag;
  logic                  win_ending;

  assign win_msg = grant_idx ? snp_head : req_head;
  assign win_hdr = win_msg.hdr;
  assign win_same = grant[1] ? snp_same : req_same;
  assign win_entry = grant[1] ? smap_entry : rmap_entry[0];

  assign req_alloc = grant[0] && req_is_alloc && !req_same;
  assign snp_alloc = grant[1] && snp_tag_ok && snp_is_alloc && !snp_same;
  assign win_cancel = (grant[0] && req_is_cancel) || (grant[1] && snp_tag_ok && snp_is_cancel);
  assign win_dup = (grant[0] && req_is_alloc && req_same)
                   || (grant[1] && snp_tag_ok && snp_is_alloc && snp_same);
  assign win_unknown = (grant[0] && !req_is_alloc && !req_is_cancel)
                       || (grant[1] && !snp_is_alloc && !snp_is_cancel);
  assign win_bad_tag = grant[1] && (snp_is_alloc || snp_is_cancel) && !snp_tag_ok;

  // A cancel that meets the last step of its transaction is answered at
  // once, behind the messages that step has already queued.
  always_comb begin
    win_ending = 1'b0;
    for (int n = 0; n < NUM_CLEARS; n++) begin
      if (i_clear_valid[n] && (i_clear_entry[n] == win_entry)) win_ending = 1'b1;
    end
  end

  assign o_mark_valid = win_cancel && win_same && !win_ending;
  assign o_mark_entry = win_entry;
  assign o_ack_valid = win_cancel && !o_mark_valid;
  assign o_ack = '{
          opcode: grant[1] ? LOP_SNP_CANCEL_ACK : LOP_CANCEL_ACK,
          shared: 1'b0,
          tag: win_hdr.tag,
          gen: win_hdr.gen,
          addr: '0
      };

  assign o_alloc_valid = req_alloc || snp_alloc;
  assign o_alloc_op = win_hdr.opcode;
  assign o_alloc_tag = win_hdr.tag;
  assign o_alloc_gen = win_hdr.gen;

  // lookups leave from a skid buffer, so allocation sees only its registered ready
  look_t look_in;
  look_t look_out;

  assign look_in = '{entry: i_free_idx, snoop: grant[1], addr: win_hdr.addr[LINE_W-1:0]};

  dcb_skid #(
      .WIDTH($bits(look_t))
  ) u_look (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(o_alloc_valid),
      .o_ready(look_room),
      .i_data (look_in),
      .o_valid(o_look_valid),
      .i_ready(i_look_ready),
      .o_data (look_out)
  );

  assign o_look_entry = look_out.entry;
  assign o_look_snoop = look_out.snoop;
  assign o_look_addr = look_out.addr;

  // fabric requests and snoops, issued once the line is clear
  assign freq_push_data = '{
          opcode: i_issue_req_op,
          id: bridge_id(BID_IN, BID_ENTRY_W'(i_issue_req_entry)),
          addr: line_addr_t'(i_issue_req_addr)
      };
  assign fsnp_push_data = '{
          opcode: i_issue_snp_op,
          id: bridge_id(BID_IN, BID_ENTRY_W'(i_issue_snp_entry)),
          addr: line_addr_t'(i_issue_snp_addr)
      };

  // Requests issue from the tracker's own queue one cycle after the room
  // check. Snoops issue straight from lookup results, and up to SNP_AHEAD
  // snoop lookups can be past their room check, in the skid buffer, the
  // conflict unit's stages or this cycle's allocation, so the snoop room is
  // registered and keeps that many slots spare.
  localparam int unsigned SNP_AHEAD = 6;

  logic room_snp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) room_snp_r <= 1'b0;
    else room_snp_r <= 32'(fsnp_count) + SNP_AHEAD <= FSNP_DEPTH;
  end

  assign o_room_req = 32'(freq_count) + 2 <= FREQ_DEPTH;
  assign o_room_snp = room_snp_r;
  assign o_idle     = freq_empty && fsnp_empty && !o_look_valid;

  dcb_fifo #(
      .DEPTH(FREQ_DEPTH),
      .WIDTH($bits(fab_req_t))
  ) u_freq (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_issue_req_valid),
      .i_push_data(freq_push_data),
      .o_full     (freq_full),
      .i_pop      (o_freq_valid && i_freq_ready),
      .o_pop_data (o_freq),
      .o_empty    (freq_empty),
      .o_count    (freq_count)
  );

  dcb_fifo #(
      .DEPTH(FSNP_DEPTH),
      .WIDTH($bits(fab_snp_t))
  ) u_fsnp (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_issue_snp_valid),
      .i_push_data(fsnp_push_data),
      .o_full     (fsnp_full),
      .i_pop      (o_fsnp_valid && i_fsnp_ready),
      .o_pop_data (o_fsnp),
      .o_empty    (fsnp_empty),
      .o_count    (fsnp_count)
  );

  assign o_freq_valid = !freq_empty;
  assign o_fsnp_valid = !fsnp_empty;

  // faults of far messages
  err_cause_e err_cause;

  always_comb begin
    if (win_dup) err_cause = ERR_DUPLICATE_FAR_TAG;
    else if (win_unknown) err_cause = ERR_UNKNOWN_OPCODE;
    else err_cause = ERR_BAD_HEADER;
  end

  assign o_err_valid = win_dup || win_unknown || win_bad_tag;
  assign o_err = '{
          cause: err_cause,
          cls: grant[1] ? CLS_SNP : CLS_REQ,
          opcode: win_hdr.opcode,
          tag: win_hdr.tag,
          gen: win_hdr.gen,
          flit_num: win_msg.flit_num
      };

  // assertions
  property p_lreq_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_lreq_valid && !o_lreq_ready |=> i_lreq_valid && $stable(
        i_lreq
    );
  endproperty

  property p_lsnp_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_lsnp_valid && !o_lsnp_ready |=> i_lsnp_valid && $stable(
        i_lsnp
    );
  endproperty

  property p_freq_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_freq_valid && !i_freq_ready |=> o_freq_valid && $stable(
        o_freq
    );
  endproperty

  property p_fsnp_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_fsnp_valid && !i_fsnp_ready |=> o_fsnp_valid && $stable(
        o_fsnp
    );
  endproperty

  property p_look_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_look_valid && !i_look_ready |=> o_look_valid && $stable(
        look_out
    );
  endproperty

  property p_look_room;
    @(posedge i_clk) disable iff (!i_rst_n) o_alloc_valid |-> look_room;
  endproperty

  property p_alloc_offered;
    @(posedge i_clk) disable iff (!i_rst_n) o_alloc_valid |-> i_free_valid;
  endproperty

  property p_issue_room;
    @(posedge i_clk) disable iff (!i_rst_n)
      !(i_issue_req_valid && freq_full) && !(i_issue_snp_valid && fsnp_full);
  endproperty

  property p_request_floor;
    @(posedge i_clk) disable iff (!i_rst_n) req_alloc |-> (i_free_count > COUNT_W'(SNOOP_FLOOR));
  endproperty

  property p_ack_room;
    @(posedge i_clk) disable iff (!i_rst_n) win_cancel |-> i_ack_room;
  endproperty

  property p_drop_none_taken;
    @(posedge i_clk) disable iff (!i_rst_n) drop_r |-> (grant == '0) && !req_push && !snp_push;
  endproperty

  property p_drop_empties;
    @(posedge i_clk) disable iff (!i_rst_n)
      drop_r && $past(drop_r) && $past(drop_r, 2) |-> req_empty && snp_empty;
  endproperty

  property p_mark_live;
    @(posedge i_clk) disable iff (!i_rst_n) o_mark_valid |-> (grant[1] ? smap_live : rmap_live[0]);
  endproperty

  assume_lreq_stable :
  assume property (p_lreq_stable);
  assume_lsnp_stable :
  assume property (p_lsnp_stable);
  a_freq_stable :
  assert property (p_freq_stable);
  a_fsnp_stable :
  assert property (p_fsnp_stable);
  a_look_stable :
  assert property (p_look_stable);
  a_look_room :
  assert property (p_look_room);
  a_alloc_offered :
  assert property (p_alloc_offered);
  a_request_floor :
  assert property (p_request_floor);
  a_issue_room :
  assert property (p_issue_room);
  a_ack_room :
  assert property (p_ack_room);
  a_mark_live :
  assert property (p_mark_live);
  a_drop_none_taken :
  assert property (p_drop_none_taken);
  a_drop_empties :
  assert property (p_drop_empties);

  if (SNOOP_FLOOR >= TRACKER_DEPTH) begin : g_bad_floor
    $error("snoop floor leaves no entry for requests");
  end

endmodule
