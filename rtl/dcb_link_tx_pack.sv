module dcb_link_tx_pack
  import dcb_pkg::*;
#(
    parameter  int unsigned SEQ_W       = 7,
    localparam int unsigned TAKE_W      = $clog2(NUM_SLOTS + 1),
    localparam int unsigned NUM_CLASSES = NUM_HDR_CLASSES + 1,
    localparam int unsigned WAIT_W      = 3,
    localparam int unsigned QUIET_W     = 6
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_up,
    input logic i_live,
    input logic i_discard,

    // send queue heads
    input  logic  [  NUM_SLOTS-1:0]            i_rsp_valid,
    input  slot_t [  NUM_SLOTS-1:0]            i_rsp_slot,
    input  logic  [2*NUM_SLOTS-1:0]            i_rsp_stamp_valid,
    input  logic  [2*NUM_SLOTS-1:0][SEQ_W-1:0] i_rsp_stamp,
    output logic  [     TAKE_W-1:0]            o_rsp_take,
    input  logic  [  NUM_SLOTS-1:0]            i_snp_valid,
    input  slot_t [  NUM_SLOTS-1:0]            i_snp_slot,
    output logic  [     TAKE_W-1:0]            o_snp_take,
    input  logic  [  NUM_SLOTS-1:0]            i_req_valid,
    input  slot_t [  NUM_SLOTS-1:0]            i_req_slot,
    output logic  [     TAKE_W-1:0]            o_req_take,

    // data groups
    input  logic  [NUM_SLOTS-1:0]               i_group_valid,
    input  slot_t [NUM_SLOTS-1:0]               i_group_slot,
    input  logic  [NUM_SLOTS-1:0][DCOUNT_W-1:0] i_group_end,
    input  logic  [NUM_SLOTS-1:0][DCOUNT_W-1:0] i_group_end_next,
    input  logic  [    SEQ_W-1:0]               i_ann_seq,
    input  logic                                i_pending_zero,
    input  logic                                i_pending_one,
    output logic  [ DCOUNT_W-1:0]               o_announce,

    // credits
    input  logic [NUM_CREDIT_TYPES-1:0][      DCOUNT_W-1:0] i_avail,
    output logic [NUM_CREDIT_TYPES-1:0][      DCOUNT_W-1:0] o_used,
    output logic [NUM_CREDIT_TYPES-1:0][MAX_DATA_PER_HDR:0] o_spend,
    output logic [     NUM_CLASSES-1:0]                     o_wait,

    // packed header flit
    output logic                          o_hdr_valid,
    output logic                          o_hdr_live,
    output slot_t        [ NUM_SLOTS-1:0] o_hdr_slot,
    output slot_fmt_e    [ NUM_SLOTS-1:0] o_hdr_fmt,
    output logic         [  DCOUNT_W-1:0] o_hdr_count,
    output credit_type_e                  o_hdr_rc_type,
    output logic         [RC_COUNT_W-1:0] o_hdr_rc_base,
    output logic         [  DCOUNT_W-1:0] o_hdr_rc_used
);

  typedef logic [TAKE_W-1:0] num_t;
  typedef logic [TAKE_W:0] sum_t;

  localparam num_t FULL = num_t'(NUM_SLOTS);
  localparam int unsigned SHARED_BIT = LINK_OP_W;

  // the slot check is linear, so setting the shared bit flips a fixed pattern
  localparam logic [CRC16_W-1:0] SHARED_FLIP = crc16_slot(
      FULL_BODY_W'(1) << SHARED_BIT
  ) ^ crc16_slot(
      '0
  );

  function automatic num_t min_num(input sum_t a, input sum_t b);
    return (a < b) ? num_t'(a) : num_t'(b);
  endfunction

  function automatic num_t prefix_count(input logic [NUM_SLOTS-1:0] valid);
    num_t n;
    n = '0;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      if (valid[i]) n = num_t'(i + 1);
    end
    return n;
  endfunction

  function automatic slot_t with_shared(input slot_t body, input logic shared);
    slot_t marked;
    marked = body;
    if (shared) begin
      marked[SHARED_BIT] = 1'b1;
      marked[SLOT_W-1-:CRC16_W] = body[SLOT_W-1-:CRC16_W] ^ SHARED_FLIP;
    end
    return marked;
  endfunction

  logic hdr_valid_r;
  logic [WAIT_W-1:0] snp_wait_r;
  logic [WAIT_W-1:0] req_wait_r;
  credit_type_e rc_type_r;
  logic [NUM_CREDIT_TYPES-1:0][RC_COUNT_W-1:0] sent_r;

  // credits as seen by this flit; a link that is down holds its messages, and a drain
  // takes them all without credits
  num_t shared_cr;
  num_t req_cr;
  num_t snp_cr;
  num_t rsp_cr;
  logic [DCOUNT_W-1:0] dat_cr;

  // The link state only gates the flit at the end, so the port stays off the
  // packing path. While the link is down and not draining nothing is emitted.
  always_comb begin
    if (i_discard) begin
      shared_cr = FULL;
      req_cr = FULL;
      snp_cr = FULL;
      rsp_cr = FULL;
      dat_cr = DCOUNT_W'(MAX_DATA_PER_HDR);
    end else begin
      shared_cr = num_t'(i_avail[CRD_SHARED]);
      req_cr = num_t'(i_avail[CRD_REQ]);
      snp_cr = num_t'(i_avail[CRD_SNP]);
      rsp_cr = num_t'(i_avail[CRD_RSP]);
      dat_cr = i_avail[CRD_DAT];
    end
  end

  // flit spacing
  logic emit_ok;
  logic announce_ok;

  assign emit_ok = i_pending_zero || !hdr_valid_r;
  assign announce_ok = i_pending_zero || (i_pending_one && !hdr_valid_r);

  // reserved slot for a starved class
  logic snp_starve;
  logic req_starve;
  logic pick_snp;
  logic reserve;
  logic reserve_snp;
  logic reserve_req;
  logic reserve_shared;
  num_t reserve_cr;

  assign snp_starve = i_snp_valid[0] && (snp_wait_r >= WAIT_W'(2));
  assign req_starve = i_req_valid[0] && (req_wait_r >= WAIT_W'(2));
  assign pick_snp = snp_starve && (!req_starve || (snp_wait_r >= req_wait_r));
  assign reserve_cr = pick_snp ? snp_cr : req_cr;
  assign reserve = (snp_starve || req_starve) && ((reserve_cr != '0) || (shared_cr != '0));
  assign reserve_snp = reserve && pick_snp;
  assign reserve_req = reserve && !pick_snp;
  assign reserve_shared = reserve && (reserve_cr == '0);

  // responses
  num_t rsp_n;
  num_t rsp_slots;
  num_t rsp_shared_cap;
  num_t rsp_k;
  num_t rsp_shared;

  assign rsp_n = prefix_count(i_rsp_valid);
  assign rsp_slots = reserve ? FULL - 1'b1 : FULL;
  assign rsp_shared_cap = shared_cr - num_t'(reserve_shared);

  always_comb begin
    rsp_k = min_num(sum_t'(rsp_n), sum_t'(rsp_slots));
    rsp_k = min_num(sum_t'(rsp_k), sum_t'(rsp_shared_cap) + sum_t'(rsp_cr));
    rsp_shared = min_num(sum_t'(rsp_k), sum_t'(rsp_shared_cap));
  end

  // The choice is serial (responses, then groups, then snoops, then requests), which is
  // too deep for one cycle. Every later choice is therefore formed for each possible
  // count of earlier slots, and the real counts only select among them.
  function automatic num_t sub_sat(input num_t a, input num_t b);
    return (a > b) ? a - b : '0;
  endfunction

  // Data groups are held back by an older response still queued. Each response's
  // hold is judged a cycle ahead for the window that every possible take leaves,
  // and a response pushed meanwhile is newer than every line in the group window.
  // The hold is only used where a group can be announced, never in the cycle after
  // an announcement, so the ahead copy can ignore that cycle's announcement.
  logic [2*NUM_SLOTS-1:0][NUM_SLOTS-1:0] ahead_clear;
  logic [NUM_SLOTS-1:0][NUM_SLOTS-1:0] stamp_clear_r;
  logic [NUM_SLOTS:0][NUM_SLOTS-1:0] dat_ok;
  num_t [NUM_SLOTS:0] dat_k_for;
  logic [NUM_SLOTS:0][DCOUNT_W-1:0] dat_lines_for;
  num_t dat_k;
  logic [DCOUNT_W-1:0] dat_lines;

  always_comb begin
    for (int p = 0; p < 2 * NUM_SLOTS; p++) begin
      for (int g = 0; g < NUM_SLOTS; g++) begin
        ahead_clear[p][g] = !i_rsp_stamp_valid[p]
            || (SEQ_W'(i_group_end_next[g]) <= (i_rsp_stamp[p] - i_ann_seq));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stamp_clear_r <= '1;
    end else begin
      for (int k = 0; k <= NUM_SLOTS; k++) begin
        if (o_rsp_take == num_t'(k)) begin
          for (int i = 0; i < NUM_SLOTS; i++) stamp_clear_r[i] <= ahead_clear[i+k];
        end
      end
    end
  end

  always_comb begin
    for (int r = 0; r <= NUM_SLOTS; r++) begin
      logic prefix;
      for (int g = 0; g < NUM_SLOTS; g++) begin
        dat_ok[r][g] = announce_ok && i_group_valid[g] && (num_t'(r + g) < rsp_slots)
            && (i_group_end[g] <= dat_cr);
        if ((r < NUM_SLOTS) && i_rsp_valid[r%NUM_SLOTS] && !stamp_clear_r[r%NUM_SLOTS][g]) begin
          dat_ok[r][g] = 1'b0;
        end
      end
      dat_k_for[r] = '0;
      dat_lines_for[r] = '0;
      prefix = 1'b1;
      for (int g = 0; g < NUM_SLOTS; g++) begin
        prefix = prefix && dat_ok[r][g];
        if (prefix) begin
          dat_k_for[r] = num_t'(g + 1);
          dat_lines_for[r] = i_group_end[g];
        end
      end
    end
  end

  always_comb begin
    dat_k = '0;
    dat_lines = '0;
    for (int r = 0; r <= NUM_SLOTS; r++) begin
      if (rsp_k == num_t'(r)) begin
        dat_k = dat_k_for[r];
        dat_lines = dat_lines_for[r];
      end
    end
  end

  // snoops and requests for every split of the first slots
  num_t snp_n;
  num_t req_n;
  num_t [NUM_SLOTS:0][NUM_SLOTS:0] snp_k_for;
  num_t [NUM_SLOTS:0][NUM_SLOTS:0] snp_shared_for;
  num_t [NUM_SLOTS:0][NUM_SLOTS:0] req_k_for;
  num_t [NUM_SLOTS:0][NUM_SLOTS:0] req_shared_for;
  num_t [NUM_SLOTS:0][NUM_SLOTS:0] snp_own_for;
  num_t [NUM_SLOTS:0][NUM_SLOTS:0] req_own_for;
  logic [NUM_SLOTS:0][NUM_SLOTS:0][DCOUNT_W-1:0] shared_used_for;
  num_t snp_k;
  num_t snp_shared;
  num_t req_k;
  num_t req_shared;
  num_t snp_own;
  num_t req_own;
  logic [DCOUNT_W-1:0] shared_used;

  assign snp_n = prefix_count(i_snp_valid);
  assign req_n = prefix_count(i_req_valid);

  always_comb begin
    for (int r = 0; r <= NUM_SLOTS; r++) begin
      for (int d = 0; d <= NUM_SLOTS; d++) begin
        num_t shared_left;
        num_t slots_left;
        num_t cap;
        num_t k;
        num_t k_shared;
        shared_left = sub_sat(shared_cr, min_num(sum_t'(r), sum_t'(rsp_shared_cap)));
        slots_left = sub_sat(FULL, num_t'(r) + num_t'(d));
        cap = sub_sat(shared_left, num_t'(reserve_req && reserve_shared));
        k = min_num(sum_t'(snp_n), sum_t'(sub_sat(slots_left, num_t'(reserve_req))));
        k = min_num(sum_t'(k), sum_t'(cap) + sum_t'(snp_cr));
        k_shared = min_num(sum_t'(k), sum_t'(cap));
        snp_k_for[r][d] = k;
        snp_shared_for[r][d] = k_shared;
        snp_own_for[r][d] = k - k_shared;
        shared_left = sub_sat(shared_left, k_shared);
        slots_left = sub_sat(slots_left, k);
        k = min_num(sum_t'(req_n), sum_t'(slots_left));
        k = min_num(sum_t'(k), sum_t'(shared_left) + sum_t'(req_cr));
        req_k_for[r][d] = k;
        req_shared_for[r][d] = min_num(sum_t'(k), sum_t'(shared_left));
        req_own_for[r][d] = k - req_shared_for[r][d];
        shared_used_for[r][d] = DCOUNT_W'(min_num(sum_t'(r), sum_t'(rsp_shared_cap))) +
            DCOUNT_W'(k_shared) + DCOUNT_W'(req_shared_for[r][d]);
      end
    end
  end

  // each response count first picks by its own group count, then the response count picks
  num_t [NUM_SLOTS:0] snp_k_at;
  num_t [NUM_SLOTS:0] snp_shared_at;
  num_t [NUM_SLOTS:0] req_k_at;
  num_t [NUM_SLOTS:0] req_shared_at;
  num_t [NUM_SLOTS:0] snp_own_at;
  num_t [NUM_SLOTS:0] req_own_at;
  logic [NUM_SLOTS:0][DCOUNT_W-1:0] shared_used_at;

  always_comb begin
    for (int r = 0; r <= NUM_SLOTS; r++) begin
      snp_k_at[r] = '0;
      snp_shared_at[r] = '0;
      req_k_at[r] = '0;
      req_shared_at[r] = '0;
      snp_own_at[r] = '0;
      req_own_at[r] = '0;
      shared_used_at[r] = '0;
      for (int d = 0; d <= NUM_SLOTS; d++) begin
        if (dat_k_for[r] == num_t'(d)) begin
          snp_k_at[r] = snp_k_for[r][d];
          snp_shared_at[r] = snp_shared_for[r][d];
          req_k_at[r] = req_k_for[r][d];
          req_shared_at[r] = req_shared_for[r][d];
          snp_own_at[r] = snp_own_for[r][d];
          req_own_at[r] = req_own_for[r][d];
          shared_used_at[r] = shared_used_for[r][d];
        end
      end
    end
  end

  always_comb begin
    snp_k = '0;
    snp_shared = '0;
    req_k = '0;
    req_shared = '0;
    snp_own = '0;
    req_own = '0;
    shared_used = '0;
    for (int r = 0; r <= NUM_SLOTS; r++) begin
      if (rsp_k == num_t'(r)) begin
        snp_own = snp_own_at[r];
        req_own = req_own_at[r];
        snp_k = snp_k_at[r];
        snp_shared = snp_shared_at[r];
        req_k = req_k_at[r];
        req_shared = req_shared_at[r];
        shared_used = shared_used_at[r];
      end
    end
  end

  // The spend of each type is also selected as a one-hot code, formed for every
  // split of the slots, so the credit counters need no decode of the late count.
  typedef logic [MAX_DATA_PER_HDR:0] spend_t;

  function automatic spend_t spend_code(input logic [DCOUNT_W-1:0] count);
    return spend_t'(1) << count;
  endfunction

  spend_t [NUM_SLOTS:0][NUM_CREDIT_TYPES-1:0] spend_at;
  spend_t [NUM_CREDIT_TYPES-1:0] spend;

  always_comb begin
    for (int r = 0; r <= NUM_SLOTS; r++) begin
      spend_at[r] = '0;
      for (int d = 0; d <= NUM_SLOTS; d++) begin
        if (dat_k_for[r] == num_t'(d)) begin
          spend_at[r][CRD_SHARED] = spend_code(shared_used_for[r][d]);
          spend_at[r][CRD_SNP] = spend_code(DCOUNT_W'(snp_own_for[r][d]));
          spend_at[r][CRD_REQ] = spend_code(DCOUNT_W'(req_own_for[r][d]));
        end
      end
      spend_at[r][CRD_RSP] = spend_code(DCOUNT_W'(sub_sat(num_t'(r), rsp_shared_cap)));
      spend_at[r][CRD_DAT] = spend_code(dat_lines_for[r]);
    end
    spend = '0;
    for (int r = 0; r <= NUM_SLOTS; r++) begin
      if (rsp_k == num_t'(r)) spend = spend_at[r];
    end
  end

  // any class that can send one message makes a flit
  logic can_send;

  assign can_send = (i_rsp_valid[0] && ((shared_cr != '0) || (rsp_cr != '0)))
      || (dat_k_for[0] != '0)
      || (i_snp_valid[0] && ((shared_cr != '0) || (snp_cr != '0)))
      || (i_req_valid[0] && ((shared_cr != '0) || (req_cr != '0)));

  // An empty header flit keeps the running counts flowing while a queue waits for
  // credits. It is never placed where a data flit is due.
  localparam int unsigned QUIET_LIMIT = 32;

  logic [QUIET_W-1:0] quiet_r;
  logic keepalive;

  assign keepalive = i_live && (o_wait != '0) && (32'(quiet_r) >= QUIET_LIMIT) && i_pending_zero;

  // the flit
  logic emit;
  num_t dat_base;
  num_t snp_base;
  num_t req_base;
  num_t used_slots;
  slot_t [NUM_SLOTS-1:0] slot;
  slot_fmt_e [NUM_SLOTS-1:0] fmt;

  assign dat_base = rsp_k;
  assign snp_base = rsp_k + dat_k;
  assign req_base = snp_base + snp_k;
  assign used_slots = req_base + req_k;
  assign emit = emit_ok && (can_send || keepalive) && (i_live || i_discard);

  always_comb begin
    for (int p = 0; p < NUM_SLOTS; p++) begin
      slot[p] = '0;
      fmt[p]  = SLOT_EMPTY;
      for (int i = 0; i <= p; i++) begin
        if ((num_t'(p) < rsp_k) && (i == p)) begin
          slot[p] = with_shared(i_rsp_slot[i], num_t'(i) < rsp_shared);
          fmt[p]  = SLOT_FULL;
        end
        if ((num_t'(p) >= dat_base) && (num_t'(p) < snp_base) && (num_t'(p) - dat_base == num_t'(i)))
        begin
          slot[p] = i_group_slot[i];
          fmt[p]  = SLOT_COMPACT;
        end
        if ((num_t'(p) >= snp_base) && (num_t'(p) < req_base) && (num_t'(p) - snp_base == num_t'(i)))
        begin
          slot[p] = with_shared(i_snp_slot[i], num_t'(i) < snp_shared);
          fmt[p]  = SLOT_FULL;
        end
        if ((num_t'(p) >= req_base) && (num_t'(p) < used_slots)
            && (num_t'(p) - req_base == num_t'(i))) begin
          slot[p] = with_shared(i_req_slot[i], num_t'(i) < req_shared);
          fmt[p]  = SLOT_FULL;
        end
      end
    end
  end

  // takes and spends
  assign o_rsp_take = emit ? rsp_k : '0;
  assign o_snp_take = emit ? snp_k : '0;
  assign o_req_take = emit ? req_k : '0;
  assign o_announce = emit ? dat_lines : '0;

  always_comb begin
    for (int t = 0; t < NUM_CREDIT_TYPES; t++)
    o_spend[t] = (emit && i_live) ? spend[t] : spend_t'(1);
  end

  always_comb begin
    o_used = '0;
    if (emit && i_live) begin
      o_used[CRD_SHARED] = shared_used;
      o_used[CRD_RSP] = DCOUNT_W'(rsp_k - rsp_shared);
      o_used[CRD_SNP] = DCOUNT_W'(snp_own);
      o_used[CRD_REQ] = DCOUNT_W'(req_own);
      o_used[CRD_DAT] = dat_lines;
    end
  end

  // heads that wait for a credit
  assign o_wait[CLS_REQ] = i_live && i_req_valid[0] && (shared_cr == '0) && (req_cr == '0);
  assign o_wait[CLS_SNP] = i_live && i_snp_valid[0] && (shared_cr == '0) && (snp_cr == '0);
  assign o_wait[CLS_RSP] = i_live && i_rsp_valid[0] && (shared_cr == '0) && (rsp_cr == '0);
  assign o_wait[CLS_DAT] = i_live && i_group_valid[0] && (i_group_end[0] > dat_cr);

  // cycles since the last header flit on the link
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_up) begin
      quiet_r <= '0;
    end else if (emit && i_live) begin
      quiet_r <= '0;
    end else if (32'(quiet_r) < QUIET_LIMIT) begin
      quiet_r <= quiet_r + 1'b1;
    end
  end

  // header flits a queue head has waited through
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snp_wait_r <= '0;
      req_wait_r <= '0;
    end else begin
      if (!i_snp_valid[0] || (emit && (snp_k != '0))) snp_wait_r <= '0;
      else if (emit && (snp_wait_r != '1)) snp_wait_r <= snp_wait_r + 1'b1;
      if (!i_req_valid[0] || (emit && (req_k != '0))) req_wait_r <= '0;
      else if (emit && (req_wait_r != '1)) req_wait_r <= req_wait_r + 1'b1;
    end
  end

  // running counts, one credit type per header flit in rotation; the spend of the last
  // flit is added a cycle late to keep the adders off the packing path
  logic [NUM_CREDIT_TYPES-1:0][DCOUNT_W-1:0] last_used_r;
  logic [RC_COUNT_W-1:0] rc_base;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_up) begin
      rc_type_r <= CRD_REQ;
      sent_r <= '0;
      last_used_r <= '0;
    end else begin
      if (emit && i_live) begin
        rc_type_r <= (rc_type_r == CRD_DAT) ? CRD_REQ : credit_type_e'(rc_type_r + 1'b1);
      end
      for (int t = 0; t < NUM_CREDIT_TYPES; t++) begin
        sent_r[t] <= sent_r[t] + RC_COUNT_W'(last_used_r[t]);
      end
      last_used_r <= o_used;
    end
  end

  assign rc_base = sent_r[rc_type_r] + RC_COUNT_W'(last_used_r[rc_type_r]);

  // header flit register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_valid_r <= 1'b0;
      o_hdr_live  <= 1'b0;
    end else begin
      hdr_valid_r <= emit;
      o_hdr_live  <= emit && i_live;
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit) begin
      o_hdr_slot    <= slot;
      o_hdr_fmt     <= fmt;
      o_hdr_count   <= dat_lines;
      o_hdr_rc_type <= rc_type_r;
      o_hdr_rc_base <= rc_base;
      o_hdr_rc_used <= o_used[rc_type_r];
    end
  end

  assign o_hdr_valid = hdr_valid_r;

  // assertions
  property p_slots_bound;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(used_slots) <= NUM_SLOTS;
  endproperty

  property p_data_bound;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(dat_lines) <= MAX_DATA_PER_HDR;
  endproperty

  property p_announce_spacing;
    @(posedge i_clk) disable iff (!i_rst_n) (o_announce != '0) |-> announce_ok;
  endproperty

  property p_reserve_served;
    @(posedge i_clk) disable iff (!i_rst_n) emit && reserve_snp |-> (snp_k != '0);
  endproperty

  property p_reserve_served_req;
    @(posedge i_clk) disable iff (!i_rst_n) emit && reserve_req |-> (req_k != '0);
  endproperty

  property p_emit_fills;
    @(posedge i_clk) disable iff (!i_rst_n) emit |-> (used_slots != '0) || keepalive;
  endproperty

  property p_no_back_to_back_while_data;
    @(posedge i_clk) disable iff (!i_rst_n) hdr_valid_r && !i_pending_zero |-> !emit;
  endproperty

  property p_empty_flit_no_data_due;
    @(posedge i_clk) disable iff (!i_rst_n) emit && (used_slots == '0) |-> i_pending_zero;
  endproperty

  logic [NUM_SLOTS-1:0][NUM_SLOTS-1:0] stamp_clear_match;

  always_comb begin
    for (int i = 0; i < NUM_SLOTS; i++) begin
      for (int g = 0; g < NUM_SLOTS; g++) begin
        stamp_clear_match[i][g] = !i_rsp_valid[i] || (stamp_clear_r[i][g]
            == (SEQ_W'(i_group_end[g]) <= (i_rsp_stamp[i] - i_ann_seq)));
      end
    end
  end

  property p_stamp_clear_ahead;
    @(posedge i_clk) disable iff (!i_rst_n) announce_ok |-> (stamp_clear_match == '1);
  endproperty

  logic [NUM_CREDIT_TYPES-1:0] spend_match;

  always_comb begin
    for (int t = 0; t < NUM_CREDIT_TYPES; t++) spend_match[t] = o_spend[t] == spend_code(o_used[t]);
  end

  property p_spend_code;
    @(posedge i_clk) disable iff (!i_rst_n) spend_match == '1;
  endproperty

  property p_hold_when_down;
    @(posedge i_clk) disable iff (!i_rst_n) !i_live && !i_discard |-> !emit;
  endproperty

  a_slots_bound :
  assert property (p_slots_bound);
  a_data_bound :
  assert property (p_data_bound);
  a_announce_spacing :
  assert property (p_announce_spacing);
  a_reserve_served :
  assert property (p_reserve_served);
  a_reserve_served_req :
  assert property (p_reserve_served_req);
  a_emit_fills :
  assert property (p_emit_fills);
  a_no_back_to_back_while_data :
  assert property (p_no_back_to_back_while_data);
  a_empty_flit_no_data_due :
  assert property (p_empty_flit_no_data_due);
  a_hold_when_down :
  assert property (p_hold_when_down);
  a_stamp_clear_ahead :
  assert property (p_stamp_clear_ahead);
  a_spend_code :
  assert property (p_spend_code);

endmodule
