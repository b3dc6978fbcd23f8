module dcb_filter_decide
  import dcb_pkg::*;
  import dcb_filter_pkg::*;
#(
    parameter  int unsigned WAY_W    = 40,
    localparam int unsigned TAG_W    = WAY_W - 2,
    localparam int unsigned SET_BITS = WORDS_PER_SET * WAYS_PER_WORD * WAY_W
) (
    input flt_op_e                  i_op,
    input logic      [   TAG_W-1:0] i_tag,
    input logic      [SET_BITS-1:0] i_word,
    input way_mask_t                i_hit_vec,
    input way_mask_t                i_valid_vec,
    input way_mask_t                i_e_vec,
    input way_mask_t                i_pins,
    input logic                     i_spare,
    input logic                     i_free,
    input logic                     i_drain,
    input logic                     i_downgrade,
    input logic                     i_inval_waiting,
    input logic                     i_inval_live,

    output logic                           o_hit,
    output logic                           o_held_e,
    output way_idx_t                       o_hit_way,
    output way_idx_t                       o_way,
    output far_outcome_e                   o_outcome,
    output logic                           o_pin_retry,
    output logic                           o_write,
    output logic            [SET_BITS-1:0] o_new_word,
    output logic                           o_new_valid,
    output snoop_new_kind_e                o_new_kind,
    output logic                           o_new_unique,
    output logic                           o_new_held_e,
    output logic            [   TAG_W-1:0] o_new_tag,
    output way_mask_t                      o_sweep_mask
);

  localparam int unsigned RR_LSB = FILTER_WAYS * WAY_W;

  logic     [FILTER_WAYS-1:0][TAG_W-1:0] tag;
  way_idx_t                              rr;

  always_comb begin
    for (int w = 0; w < FILTER_WAYS; w++) tag[w] = i_word[w*WAY_W+:TAG_W];
  end

  assign rr = i_word[RR_LSB+:RR_W];

  // hit way
  way_mask_t  hit_first;
  flt_state_e hit_state;

  dcb_pick_first #(
      .WIDTH(FILTER_WAYS)
  ) u_hit_first (
      .i_bits (i_hit_vec),
      .o_valid(o_hit),
      .o_first(hit_first)
  );

  dcb_pick_encode #(
      .WIDTH(FILTER_WAYS)
  ) u_hit_encode (
      .i_one_hot(hit_first),
      .o_idx    (o_hit_way)
  );

  assign hit_state = ((i_e_vec & hit_first) != '0) ? FST_E : FST_S;
  assign o_held_e  = hit_state == FST_E;

  // first invalid way
  logic      inv_any;
  way_mask_t inv_first;
  way_idx_t  inv_way;

  dcb_pick_first #(
      .WIDTH(FILTER_WAYS)
  ) u_inv_first (
      .i_bits (~i_valid_vec),
      .o_valid(inv_any),
      .o_first(inv_first)
  );

  dcb_pick_encode #(
      .WIDTH(FILTER_WAYS)
  ) u_inv_encode (
      .i_one_hot(inv_first),
      .o_idx    (inv_way)
  );

  // The victim is the first unpinned way at or above the round-robin pointer, else the first
  // unpinned way. The pins arrive late, so the pointer's mask is formed without them and the
  // two picks run side by side.
  way_mask_t from_rr;
  way_mask_t cand;
  logic      rr_any;
  way_mask_t cand_first;
  logic      upper_any;
  way_mask_t upper_first;
  way_mask_t victim;
  way_idx_t  victim_way;

  always_comb begin
    for (int w = 0; w < FILTER_WAYS; w++) from_rr[w] = way_idx_t'(w) >= rr;
  end

  assign cand = ~i_pins;

  dcb_pick_first #(
      .WIDTH(FILTER_WAYS)
  ) u_cand_first (
      .i_bits (cand),
      .o_valid(rr_any),
      .o_first(cand_first)
  );

  dcb_pick_first #(
      .WIDTH(FILTER_WAYS)
  ) u_upper_first (
      .i_bits (cand & from_rr),
      .o_valid(upper_any),
      .o_first(upper_first)
  );

  assign victim = upper_any ? upper_first : cand_first;

  dcb_pick_encode #(
      .WIDTH(FILTER_WAYS)
  ) u_victim_encode (
      .i_one_hot(victim),
      .o_idx    (victim_way)
  );

  // The word is formed for the way the operation would take, whether or not it retries, and
  // only the write enable carries the late decision.
  logic                     far_read;
  logic                     evict;
  flt_state_e               grant;
  way_mask_t                early_way;
  way_mask_t                upd_way;
  logic       [WAY_W-1:0]   upd_value;

  assign far_read  = (i_op == OP_READ_SHARED) || (i_op == OP_READ_UNIQUE);
  assign evict     = far_read && !o_hit && !inv_any;
  assign grant     = (i_op == OP_READ_UNIQUE) ? FST_E : FST_S;
  assign early_way = (far_read && !o_hit) ? inv_first : hit_first;
  assign upd_way   = evict ? victim : early_way;

  always_comb begin
    case (i_op)
      OP_READ_SHARED, OP_READ_UNIQUE: upd_value = {grant, i_tag};
      OP_SNOOP_UPDATE: upd_value = i_downgrade ? {FST_S, i_tag} : {FST_I, TAG_W'(0)};
      default: upd_value = {FST_I, TAG_W'(0)};
    endcase
  end

  always_comb begin
    o_new_word = i_word;
    if (i_op == OP_SWEEP) begin
      o_new_word = '0;
    end else begin
      for (int w = 0; w < FILTER_WAYS; w++) begin
        if (upd_way[w]) o_new_word[w*WAY_W+:WAY_W] = upd_value;
      end
      if (evict) o_new_word[RR_LSB+:RR_W] = victim_way + 1'b1;
    end
  end

  logic [TAG_W-1:0] victim_tag;

  always_comb begin
    victim_tag = '0;
    for (int w = 0; w < FILTER_WAYS; w++) victim_tag = victim_tag | (victim[w] ? tag[w] : '0);
  end

  assign o_new_tag    = evict ? victim_tag : i_tag;
  assign o_sweep_mask = (i_op == OP_SWEEP) ? (i_e_vec & ~i_pins) : '0;

  // outcome
  always_comb begin
    o_way        = o_hit_way;
    o_outcome    = FRES_GO;
    o_pin_retry  = 1'b0;
    o_write      = 1'b0;
    o_new_valid  = 1'b0;
    o_new_kind   = NEW_BACK_INVAL;
    o_new_unique = 1'b1;
    o_new_held_e = 1'b0;
    case (i_op)
      OP_READ_SHARED, OP_READ_UNIQUE: begin
        if (!o_hit && i_inval_live) begin
          o_outcome = FRES_RETRY;
        end else if (o_hit) begin
          if ((i_op == OP_READ_SHARED) && (hit_state == FST_S)) begin
            o_outcome = FRES_GO;
          end else if (i_spare) begin
            // the far socket is snooped before the local read
            o_outcome    = FRES_SNOOP;
            o_write      = hit_state != grant;
            o_new_valid  = 1'b1;
            o_new_kind   = NEW_BEFORE_READ;
            o_new_held_e = hit_state == FST_E;
          end else begin
            o_outcome = FRES_RETRY;
          end
        end else if (i_drain) begin
          // its data never reaches the far socket, so the line is not recorded
          o_outcome = FRES_GO;
        end else if (inv_any) begin
          o_way   = inv_way;
          o_write = 1'b1;
        end else if (rr_any && i_free) begin
          o_way        = victim_way;
          o_write      = 1'b1;
          o_new_valid  = 1'b1;
          o_new_held_e = (i_e_vec & victim) != '0;
        end else begin
          o_outcome   = FRES_RETRY;
          o_pin_retry = !rr_any;
        end
      end
      OP_WRITE_CHECK: begin
        // A victim whose back-invalidation has not passed its conflict lookup is still
        // owned by the far socket. The write is taken, and the snoop waits behind it.
        if (o_hit) o_outcome = (hit_state == FST_E) ? FRES_HELD_E : FRES_NOT_E;
        else o_outcome = i_inval_waiting ? FRES_HELD_E : FRES_NOT_E;
      end
      OP_REMOVE: begin
        o_outcome = FRES_REMOVED;
        o_write   = o_hit;
      end
      // during the drain the snoop is answered here and the line leaves
      OP_SNOOP_LOOKUP: o_write = o_hit && i_drain;
      OP_SNOOP_UPDATE: o_write = o_hit;
      OP_SWEEP: o_write = 1'b1;
      default: o_outcome = FRES_GO;
    endcase
  end

endmodule
