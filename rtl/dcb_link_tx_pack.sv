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
    input  logic  [NUM_SLOTS-1:0][MAX_DATA_PER_HDR-1:0] i_group_fill,
    input  logic  [NUM_SLOTS-1:0][MAX_DATA_PER_HDR-1:0] i_group_fill_next,
    input  logic  [    SEQ_W-1:0]               i_ann_seq,
    input  logic                                i_pending_zero,
    input  logic                                i_pending_one,
    output logic  [ DCOUNT_W-1:0]               o_announce,

    // credits
    input  logic [NUM_CREDIT_TYPES-1:0][MAX_DATA_PER_HDR-1:0] i_avail_therm,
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
  localparam int unsigned SHARED_BIT = LINK_OP_W;

  // the slot check is linear, so setting the shared bit flips a fixed pattern
  localparam logic [CRC16_W-1:0] SHARED_FLIP = crc16_slot(
      FULL_BODY_W'(1) << SHARED_BIT
  ) ^ crc16_slot(
      '0
  );

  // Counts of header slots are carried as thermometer codes, bit i set when the
  // count exceeds i. A minimum is then an and, and a sum or difference is an
  // and-or of a few terms, which keeps the serial choice of the slots shallow.
  typedef logic [NUM_SLOTS-1:0] therm_t;
  typedef logic [MAX_DATA_PER_HDR:0] spend_t;

  function automatic logic at_least(input therm_t count, input int n);
    if (n <= 0) return 1'b1;
    if (n > NUM_SLOTS) return 1'b0;
    return count[n-1];
  endfunction

  function automatic logic exactly(input therm_t count, input int n);
    return at_least(count, n) && !at_least(count, n + 1);
  endfunction

  function automatic therm_t therm_of(input int n);
    therm_t code;
    for (int i = 0; i < NUM_SLOTS; i++) code[i] = i < n;
    return code;
  endfunction

  // sum, at most NUM_SLOTS
  function automatic therm_t therm_add(input therm_t a, input therm_t b);
    therm_t sum;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      sum[i] = 1'b0;
      for (int j = 0; j <= i + 1; j++) sum[i] = sum[i] | (at_least(a, j) & at_least(b, i + 1 - j));
    end
    return sum;
  endfunction

  // difference, at least zero
  function automatic therm_t therm_sub(input therm_t a, input therm_t b);
    therm_t diff;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      diff[i] = 1'b0;
      for (int j = 0; j + i < NUM_SLOTS; j++) diff[i] = diff[i] | (exactly(b, j) & a[i+j]);
    end
    return diff;
  endfunction

  function automatic therm_t therm_less_one(input therm_t a, input logic less);
    return less ? (a >> 1) : a;
  endfunction

  function automatic num_t count_of(input therm_t a);
    return num_t'($countones(a));
  endfunction

  function automatic spend_t spend_of(input therm_t a);
    spend_t code;
    code = '0;
    for (int u = 0; u <= NUM_SLOTS; u++) code[u] = exactly(a, u);
    return code;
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

  // Credits as seen by this flit. During a drain the credit unit offers full
  // credits, because the drain takes every message without them. The link state
  // only gates the flit at the end, so the port stays off the packing path.
  // While the link is down and not draining nothing is emitted.
  therm_t shared_cr;
  therm_t req_cr;
  therm_t snp_cr;
  therm_t rsp_cr;
  logic [MAX_DATA_PER_HDR-1:0] dat_cr;

  assign shared_cr = therm_t'(i_avail_therm[CRD_SHARED]);
  assign req_cr = therm_t'(i_avail_therm[CRD_REQ]);
  assign snp_cr = therm_t'(i_avail_therm[CRD_SNP]);
  assign rsp_cr = therm_t'(i_avail_therm[CRD_RSP]);
  assign dat_cr = i_avail_therm[CRD_DAT];

  // The queue heads are thermometer codes already, because a head window is a prefix.
  therm_t rsp_n;
  therm_t snp_n;
  therm_t req_n;

  assign rsp_n = i_rsp_valid;
  assign snp_n = i_snp_valid;
  assign req_n = i_req_valid;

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
  logic reserve_cr;

  assign snp_starve = i_snp_valid[0] && (snp_wait_r >= WAIT_W'(2));
  assign req_starve = i_req_valid[0] && (req_wait_r >= WAIT_W'(2));
  assign pick_snp = snp_starve && (!req_starve || (snp_wait_r >= req_wait_r));
  assign reserve_cr = pick_snp ? snp_cr[0] : req_cr[0];
  assign reserve = (snp_starve || req_starve) && (reserve_cr || shared_cr[0]);
  assign reserve_snp = reserve && pick_snp;
  assign reserve_req = reserve && !pick_snp;
  assign reserve_shared = reserve && !reserve_cr;

  // responses
  therm_t rsp_slots;
  therm_t rsp_shared_cap;
  therm_t rsp_k_therm;
  therm_t rsp_shared_therm;
  logic [NUM_SLOTS:0] rsp_sel;

  assign rsp_slots = reserve ? therm_of(NUM_SLOTS - 1) : therm_of(NUM_SLOTS);
  assign rsp_shared_cap = therm_less_one(shared_cr, reserve_shared);
  assign rsp_k_therm = rsp_n & rsp_slots & therm_add(rsp_shared_cap, rsp_cr);
  assign rsp_shared_therm = rsp_k_therm & rsp_shared_cap;

  always_comb begin
    for (int r = 0; r <= NUM_SLOTS; r++) rsp_sel[r] = exactly(rsp_k_therm, r);
  end

  // The choice is serial (responses, then groups, then snoops, then requests), which is
  // too deep for one cycle. Every later choice is therefore formed for each possible
  // count of earlier slots, and the real counts only select among them.

  // Data groups are held back by an older response still queued. Each response's
  // hold is judged a cycle ahead for the window that every possible take leaves,
  // and a response pushed meanwhile is newer than every line in the group window.
  // The hold is only used where a group can be announced, never in the cycle after
  // an announcement, so the ahead copy can ignore that cycle's announcement. A group
  // ends at or before a stamp when its lines all lie below the stamp's distance.
  logic [2*NUM_SLOTS-1:0][NUM_SLOTS-1:0] ahead_clear;
  logic [2*NUM_SLOTS-1:0][MAX_DATA_PER_HDR-1:0] stamp_below;
  logic [NUM_SLOTS-1:0][NUM_SLOTS-1:0] stamp_clear_r;
  logic [NUM_SLOTS-1:0] dat_fit;
  logic [NUM_SLOTS:0][NUM_SLOTS-1:0] dat_ok;
  therm_t [NUM_SLOTS:0] dat_k_for;
  logic [NUM_SLOTS:0][DCOUNT_W-1:0] dat_lines_for;
  spend_t [NUM_SLOTS:0] dat_spend_for;
  spend_t [NUM_SLOTS-1:0] group_spend;

  always_comb begin
    for (int p = 0; p < 2 * NUM_SLOTS; p++) begin
      for (int i = 0; i < MAX_DATA_PER_HDR; i++) begin
        stamp_below[p][i] = (i_rsp_stamp[p] - i_ann_seq) > SEQ_W'(i);
      end
      for (int g = 0; g < NUM_SLOTS; g++) begin
        ahead_clear[p][g] = !i_rsp_stamp_valid[p]
            || ((i_group_fill_next[g] & ~stamp_below[p]) == '0);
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

  // a group fits when its lines all lie within the data credits
  always_comb begin
    for (int g = 0; g < NUM_SLOTS; g++) begin
      dat_fit[g] = (i_group_fill[g] & ~dat_cr) == '0;
      group_spend[g] = spend_t'(1) << i_group_end[g];
    end
  end

  always_comb begin
    for (int r = 0; r <= NUM_SLOTS; r++) begin
      logic prefix;
      for (int g = 0; g < NUM_SLOTS; g++) begin
        dat_ok[r][g] = announce_ok && i_group_valid[g] && at_least(rsp_slots, r + g + 1)
            && dat_fit[g];
        if ((r < NUM_SLOTS) && i_rsp_valid[r%NUM_SLOTS] && !stamp_clear_r[r%NUM_SLOTS][g]) begin
          dat_ok[r][g] = 1'b0;
        end
      end
      prefix = 1'b1;
      for (int g = 0; g < NUM_SLOTS; g++) begin
        prefix = prefix && dat_ok[r][g];
        dat_k_for[r][g] = prefix;
      end
      dat_lines_for[r] = '0;
      dat_spend_for[r] = spend_t'(1);
      for (int g = 0; g < NUM_SLOTS; g++) begin
        if (exactly(dat_k_for[r], g + 1)) begin
          dat_lines_for[r] = i_group_end[g];
          dat_spend_for[r] = group_spend[g];
        end
      end
    end
  end

  // snoops and requests for every split of the first slots
  therm_t [NUM_SLOTS:0][NUM_SLOTS:0] snp_k_for;
  therm_t [NUM_SLOTS:0][NUM_SLOTS:0] snp_shared_for;
  therm_t [NUM_SLOTS:0][NUM_SLOTS:0] snp_own_for;
  therm_t [NUM_SLOTS:0][NUM_SLOTS:0] req_k_for;
  therm_t [NUM_SLOTS:0][NUM_SLOTS:0] req_shared_for;
  therm_t [NUM_SLOTS:0][NUM_SLOTS:0] req_own_for;
  therm_t [NUM_SLOTS:0][NUM_SLOTS:0] shared_used_for;

  always_comb begin
    for (int r = 0; r <= NUM_SLOTS; r++) begin
      for (int d = 0; d <= NUM_SLOTS; d++) begin
        therm_t rsp_taken;
        therm_t shared_left;
        therm_t slots_left;
        therm_t cap;
        therm_t k;
        therm_t k_shared;
        therm_t rsp_snp_shared;
        rsp_taken = therm_of(r) & rsp_shared_cap;
        shared_left = therm_sub(shared_cr, rsp_taken);
        slots_left = therm_of(NUM_SLOTS - r - d);
        cap = therm_less_one(shared_left, reserve_req && reserve_shared);
        k = snp_n & therm_less_one(slots_left, reserve_req) & therm_add(cap, snp_cr);
        k_shared = k & cap;
        snp_k_for[r][d] = k;
        snp_shared_for[r][d] = k_shared;
        snp_own_for[r][d] = therm_sub(k, cap);
        rsp_snp_shared = therm_add(rsp_taken, k_shared);
        shared_left = therm_sub(shared_left, k_shared);
        slots_left = therm_sub(slots_left, k);
        k = req_n & slots_left & therm_add(shared_left, req_cr);
        req_k_for[r][d] = k;
        req_shared_for[r][d] = k & shared_left;
        req_own_for[r][d] = therm_sub(k, shared_left);
        // the shared credits taken never exceed those offered
        shared_used_for[r][d] = therm_add(rsp_snp_shared, k) & shared_cr;
      end
    end
  end

  // The response count and each response count's group count select together,
  // as one and-or over every split. The spend of each type is selected as a
  // one-hot code, so the credit counters need no decode of the late count.
  therm_t snp_k_therm;
  therm_t snp_shared_therm;
  therm_t snp_own_therm;
  therm_t req_k_therm;
  therm_t req_shared_therm;
  therm_t req_own_therm;
  logic [DCOUNT_W-1:0] dat_lines;
  spend_t [NUM_CREDIT_TYPES-1:0] spend;
  num_t snp_base;
  num_t req_base;
  num_t used_slots;

  always_comb begin
    snp_k_therm = '0;
    snp_shared_therm = '0;
    snp_own_therm = '0;
    req_k_therm = '0;
    req_shared_therm = '0;
    req_own_therm = '0;
    dat_lines = '0;
    spend = '0;
    snp_base = '0;
    req_base = '0;
    used_slots = '0;
    for (int r = 0; r <= NUM_SLOTS; r++) begin
      if (rsp_sel[r]) begin
        dat_lines = dat_lines | dat_lines_for[r];
        spend[CRD_DAT] = spend[CRD_DAT] | dat_spend_for[r];
        spend[CRD_RSP] = spend[CRD_RSP] | spend_of(therm_sub(therm_of(r), rsp_shared_cap));
      end
      for (int d = 0; d <= NUM_SLOTS; d++) begin
        if (rsp_sel[r] && exactly(dat_k_for[r], d)) begin
          snp_k_therm = snp_k_therm | snp_k_for[r][d];
          snp_shared_therm = snp_shared_therm | snp_shared_for[r][d];
          snp_own_therm = snp_own_therm | snp_own_for[r][d];
          req_k_therm = req_k_therm | req_k_for[r][d];
          req_shared_therm = req_shared_therm | req_shared_for[r][d];
          req_own_therm = req_own_therm | req_own_for[r][d];
          spend[CRD_SHARED] = spend[CRD_SHARED] | spend_of(shared_used_for[r][d]);
          spend[CRD_SNP] = spend[CRD_SNP] | spend_of(snp_own_for[r][d]);
          spend[CRD_REQ] = spend[CRD_REQ] | spend_of(req_own_for[r][d]);
          snp_base = snp_base | num_t'(r + d);
          req_base = req_base | (num_t'(r + d) + count_of(snp_k_for[r][d]));
          used_slots = used_slots
              | (num_t'(r + d) + count_of(snp_k_for[r][d]) + count_of(req_k_for[r][d]));
        end
      end
    end
  end

  // counts in binary, for the slots, the takes and the running counts
  num_t rsp_k;
  num_t rsp_shared;
  num_t snp_k;
  num_t snp_shared;
  num_t snp_own;
  num_t req_k;
  num_t req_shared;
  num_t req_own;
  logic [DCOUNT_W-1:0] shared_used;

  assign rsp_k = count_of(rsp_k_therm);
  assign rsp_shared = count_of(rsp_shared_therm);
  assign snp_k = count_of(snp_k_therm);
  assign snp_shared = count_of(snp_shared_therm);
  assign snp_own = count_of(snp_own_therm);
  assign req_k = count_of(req_k_therm);
  assign req_shared = count_of(req_shared_therm);
  assign req_own = count_of(req_own_therm);
  assign shared_used = DCOUNT_W'(rsp_shared) + DCOUNT_W'(snp_shared) + DCOUNT_W'(req_shared);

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
  slot_t [NUM_SLOTS-1:0] slot;
  slot_fmt_e [NUM_SLOTS-1:0] fmt;

  assign dat_base = rsp_k;
  assign emit = emit_ok && (can_send || keepalive) && (i_live || i_discard);

  always_comb begin
    for (int p = 0; p < NUM_SLOTS; p++) begin
      slot[p] = '0;
      fmt[p]  = SLOT_EMPTY;
      for (int i = 0; i <= p; i++) begin
        if ((num_t'(p) < rsp_k) && (i == p)) begin
          slot[p] = with_shared(i_rsp_slot[i], rsp_shared_therm[i]);
          fmt[p]  = SLOT_FULL;
        end
        if ((num_t'(p) >= dat_base) && (num_t'(p) < snp_base) && (num_t'(p) - dat_base == num_t'(i)))
        begin
          slot[p] = i_group_slot[i];
          fmt[p]  = SLOT_COMPACT;
        end
        if ((num_t'(p) >= snp_base) && (num_t'(p) < req_base) && (num_t'(p) - snp_base == num_t'(i)))
        begin
          slot[p] = with_shared(i_snp_slot[i], snp_shared_therm[i]);
          fmt[p]  = SLOT_FULL;
        end
        if ((num_t'(p) >= req_base) && (num_t'(p) < used_slots)
            && (num_t'(p) - req_base == num_t'(i))) begin
          slot[p] = with_shared(i_req_slot[i], req_shared_therm[i]);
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
  assign o_wait[CLS_DAT] = i_live && i_group_valid[0] && !dat_fit[0];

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
    for (int t = 0; t < NUM_CREDIT_TYPES; t++) spend_match[t] = o_spend[t] == (spend_t'(1) << o_used[t]);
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
