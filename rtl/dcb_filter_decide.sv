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
    output way_idx_t                       o_way,
    output far_outcome_e                   o_outcome,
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
  way_idx_t   hit_way;
  flt_state_e hit_state;

  always_comb begin
    hit_way = '0;
    for (int w = FILTER_WAYS - 1; w >= 0; w--) begin
      if (i_hit_vec[w]) hit_way = way_idx_t'(w);
    end
  end

  assign o_hit     = i_hit_vec != '0;
  assign hit_state = i_e_vec[hit_way] ? FST_E : FST_S;
  assign o_held_e  = hit_state == FST_E;

  // victim: invalid way first, then round robin over unpinned ways
  logic      inv_any;
  way_idx_t  inv_way;
  way_mask_t cand;
  way_mask_t cand_rot;
  logic      rr_any;
  way_idx_t  rr_step;
  way_idx_t  rr_way;

  always_comb begin
    inv_way = '0;
    for (int w = FILTER_WAYS - 1; w >= 0; w--) begin
      if (!i_valid_vec[w]) inv_way = way_idx_t'(w);
    end
  end

  assign inv_any = i_valid_vec != '1;
  assign cand    = ~i_pins;

  always_comb begin
    for (int w = 0; w < FILTER_WAYS; w++) cand_rot[w] = cand[rr+way_idx_t'(w)];
  end

  assign rr_any = cand != '0;

  always_comb begin
    rr_step = '0;
    for (int w = FILTER_WAYS - 1; w >= 0; w--) begin
      if (cand_rot[w]) rr_step = way_idx_t'(w);
    end
  end

  assign rr_way = rr + rr_step;

  // words after each kind of update
  function automatic logic [SET_BITS-1:0] set_way(input logic [SET_BITS-1:0] word,
                                                  input way_idx_t way, input flt_state_e st,
                                                  input logic [TAG_W-1:0] line_tag);
    logic [SET_BITS-1:0] result;
    result = word;
    result[32'(way)*WAY_W+:WAY_W] = {st, line_tag};
    return result;
  endfunction

  flt_state_e grant;

  assign grant = (i_op == OP_READ_UNIQUE) ? FST_E : FST_S;

  always_comb begin
    o_way        = hit_way;
    o_outcome    = FRES_GO;
    o_write      = 1'b0;
    o_new_word   = i_word;
    o_new_valid  = 1'b0;
    o_new_kind   = NEW_BACK_INVAL;
    o_new_unique = 1'b1;
    o_new_held_e = 1'b0;
    o_new_tag    = i_tag;
    o_sweep_mask = '0;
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
            o_new_word   = set_way(i_word, hit_way, grant, i_tag);
            o_new_valid  = 1'b1;
            o_new_kind   = NEW_BEFORE_READ;
            o_new_unique = 1'b1;
            o_new_held_e = hit_state == FST_E;
          end else begin
            o_outcome = FRES_RETRY;
          end
        end else if (i_drain) begin
          // its data never reaches the far socket, so the line is not recorded
          o_outcome = FRES_GO;
        end else if (inv_any) begin
          o_way      = inv_way;
          o_write    = 1'b1;
          o_new_word = set_way(i_word, inv_way, grant, i_tag);
        end else if (rr_any && i_free) begin
          o_way                    = rr_way;
          o_write                  = 1'b1;
          o_new_word               = set_way(i_word, rr_way, grant, i_tag);
          o_new_word[RR_LSB+:RR_W] = rr_way + 1'b1;
          o_new_valid              = 1'b1;
          o_new_kind               = NEW_BACK_INVAL;
          o_new_held_e             = i_e_vec[rr_way];
          o_new_tag                = tag[rr_way];
        end else begin
          o_outcome = FRES_RETRY;
        end
      end
      OP_WRITE_CHECK: begin
        // A victim whose back-invalidation has not passed its conflict lookup is still
        // owned by the far socket. The write is taken, and the snoop waits behind it.
        if (o_hit) o_outcome = (hit_state == FST_E) ? FRES_HELD_E : FRES_NOT_E;
        else o_outcome = i_inval_waiting ? FRES_HELD_E : FRES_NOT_E;
      end
      OP_REMOVE: begin
        o_outcome  = FRES_REMOVED;
        o_write    = o_hit;
        o_new_word = set_way(i_word, hit_way, FST_I, '0);
      end
      OP_SNOOP_LOOKUP: begin
        // during the drain the snoop is answered here and the line leaves
        o_write    = o_hit && i_drain;
        o_new_word = set_way(i_word, hit_way, FST_I, '0);
      end
      OP_SNOOP_UPDATE: begin
        o_write = o_hit;
        if (i_downgrade) o_new_word = set_way(i_word, hit_way, FST_S, i_tag);
        else o_new_word = set_way(i_word, hit_way, FST_I, '0);
      end
      OP_SWEEP: begin
        o_write      = 1'b1;
        o_new_word   = '0;
        o_sweep_mask = i_e_vec & ~i_pins;
      end
      default: o_outcome = FRES_GO;
    endcase
  end

endmodule
