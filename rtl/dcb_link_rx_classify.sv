module dcb_link_rx_classify
  import dcb_pkg::*;
#(
    localparam int unsigned SUM_W = 5,
    localparam int unsigned KIDX_W = 5,
    localparam int unsigned LINE_IDX_W = 3,
    localparam int unsigned FLUSH_ID_W = 3
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_up,
    input logic i_parse,

    // checked flit
    input logic                       i_valid,
    input logic                       i_err,
    input hdr_flit_t                  i_hdr,
    input line_data_t                 i_data,
    input logic                       i_sync_ok,
    input logic                       i_ctrl_ok,
    input logic       [NUM_SLOTS-1:0] i_slot_ok,
    input logic                       i_any_slot_ok,
    input logic                       i_group_ok,
    input logic                       i_strict,
    input logic       [  CHECK_W-1:0] i_check,
    input logic       [    SUM_W-1:0] i_sum,

    // header flit taken
    output logic                                           o_hdr_valid,
    output logic                                           o_new_burst,
    output flit_num_t                                      o_hdr_flit_num,
    output logic                                           o_cut,
    output logic                                           o_cut_queued,
    output logic          [FLUSH_ID_W-1:0]                 o_cut_id,
    output credit_type_e                                   o_rc_type,
    output logic          [RC_COUNT_W-1:0]                 o_rc_count,
    output logic          [ NUM_SLOTS-1:0]                 o_msg_valid,
    output msg_hdr_t      [ NUM_SLOTS-1:0]                 o_msg,
    output logic          [ NUM_SLOTS-1:0]                 o_grp_kept,
    output logic          [ NUM_SLOTS-1:0][LINE_IDX_W-1:0] o_grp_count,
    output dat_op_e       [ NUM_SLOTS-1:0]                 o_grp_op,
    output compact_line_t [ NUM_SLOTS-1:0]                 o_grp_line0,

    // data flit of a kept line
    output logic                    o_dline_valid,
    output logic       [KIDX_W-1:0] o_dline_kidx,
    output dat_hdr_t                o_dline_hdr,
    output flit_num_t               o_dline_flit_num,
    output line_data_t              o_dline_data,
    output logic                    o_dline_zero,

    // line of a burst cut short, delivered poisoned with zero data
    output logic      [FLUSH_ID_W-1:0] o_flush_id,
    output logic                       o_fline_valid,
    output logic      [    KIDX_W-1:0] o_fline_kidx,
    output dat_hdr_t                   o_fline_hdr,
    output flit_num_t                  o_fline_flit_num,

    // error records
    output logic     [NUM_SLOTS-1:0] o_slot_err_valid,
    output err_rec_t [NUM_SLOTS-1:0] o_slot_err,
    output logic                     o_flit_err_valid,
    output err_rec_t                 o_flit_err
);

  localparam int unsigned LINE_OFFSET = LINK_OP_W + 1;
  localparam poison_t POISON_ALL = '1;
  localparam int unsigned FLUSH_WAIT = 4;
  localparam int unsigned WAIT_PTR_W = $clog2(FLUSH_WAIT);
  localparam int unsigned WAIT_CNT_W = $clog2(FLUSH_WAIT + 1);

  typedef struct packed {
    slot_t [NUM_SLOTS-1:0]                slot;
    logic [NUM_SLOTS-1:0]                 kept;
    logic [NUM_SLOTS-1:0][LINE_IDX_W-1:0] count;
    logic [NUM_SLOTS-1:0][SUM_W-1:0]      start;
    logic [NUM_SLOTS-1:0][KIDX_W-1:0]     kept_start;
    flit_num_t                            flit_num;
  } burst_t;

  typedef struct packed {
    burst_t                burst;
    logic [SUM_W-1:0]      pos;
    logic [SUM_W-1:0]      last;
    logic [FLUSH_ID_W-1:0] id;
  } flush_t;

  typedef struct packed {
    logic              kept;
    logic [KIDX_W-1:0] kidx;
    dat_op_e           opcode;
    compact_line_t     line;
  } line_sel_t;

  function automatic compact_line_t slot_line(input slot_t slot, input logic [LINE_IDX_W-1:0] idx);
    compact_line_t line;
    line = '0;
    for (int j = 0; j < COMPACT_PER_SLOT; j++) begin
      if (32'(idx) == j) line = slot[LINE_OFFSET+j*COMPACT_LINE_W+:COMPACT_LINE_W];
    end
    return line;
  endfunction

  // flit position within a burst to its compact line
  // the flit number travels beside the line
  // verilator lint_off UNUSEDSIGNAL
  function automatic line_sel_t burst_line(input burst_t burst, input logic [SUM_W-1:0] pos);
    // verilator lint_on UNUSEDSIGNAL
    line_sel_t                  sel;
    logic      [LINE_IDX_W-1:0] idx;
    sel = '0;
    idx = '0;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      if ((burst.count[i] != '0) && (pos >= burst.start[i])) begin
        idx = LINE_IDX_W'(pos - burst.start[i]);
        sel.kept = burst.kept[i];
        sel.kidx = burst.kept_start[i] + KIDX_W'(idx);
        sel.opcode = dat_op_e'(burst.slot[i][DAT_OP_W-1:0]);
        sel.line = slot_line(burst.slot[i], idx);
      end
    end
    return sel;
  endfunction

  function automatic err_rec_t make_err(input err_cause_e cause, input msg_class_e cls,
                                        input logic [LINK_OP_W-1:0] opcode, input ltag_t tag,
                                        input gen_t gen, input flit_num_t flit_num);
    err_rec_t rec;
    rec.cause = cause;
    rec.cls = cls;
    rec.opcode = opcode;
    rec.tag = tag;
    rec.gen = gen;
    rec.flit_num = flit_num;
    return rec;
  endfunction

  // state
  logic      [  DCOUNT_W-1:0] expect_r;
  logic      [     SUM_W-1:0] pos_r;
  logic                       poison_rest_r;
  logic                       run_r;
  flit_num_t                  flit_num_r;
  burst_t                     burst_r;
  logic                       flush_active_r;
  logic      [     SUM_W-1:0] flush_pos_r;
  logic      [     SUM_W-1:0] flush_end_r;
  logic      [FLUSH_ID_W-1:0] flush_id_r;
  burst_t                     flush_r;

  // classification
  logic                       expecting;
  logic                       is_hdr;
  logic                       damaged_hdr;
  logic                       keep;
  logic                       take_hdr;
  logic                       take_data;
  logic                       new_burst;
  logic                       cut;
  logic                       count_bad;
  logic                       data_count_ok;

  assign data_count_ok = (SUM_W'(i_hdr.ctrl.data_count) == i_sum);

  assign expecting = (expect_r != '0);
  assign is_hdr = i_sync_ok && i_ctrl_ok;
  assign keep = i_strict && !i_err && (i_hdr.ctrl.data_count == '0);
  assign take_hdr = i_valid && is_hdr && !i_err;
  assign new_burst = take_hdr && (i_hdr.ctrl.data_count != '0);

  // Inside a burst, a flit with the sync, a failing control CRC and any passing slot CRC is
  // taken as a header flit with a damaged control word, so it cuts the burst instead of reaching
  // the line's CRC-7. A data flit looks like that about once in 2^30.
  assign damaged_hdr = i_sync_ok && !i_ctrl_ok && i_any_slot_ok && !i_err;
  assign take_data = i_valid && expecting && !is_hdr && !damaged_hdr;
  assign cut = i_valid && expecting && (is_hdr || damaged_hdr) && !keep;
  assign count_bad = take_hdr && !data_count_ok;

  // slot decode
  logic     [NUM_SLOTS-1:0] msg_valid;
  msg_hdr_t [NUM_SLOTS-1:0] msg;
  logic     [NUM_SLOTS-1:0] grp_kept;
  logic     [NUM_SLOTS-1:0] slot_err_valid;
  err_rec_t [NUM_SLOTS-1:0] slot_err;
  logic     [NUM_SLOTS-1:0] first_compact;
  burst_t                   burst_new;

  always_comb begin
    logic seen_compact;
    logic [SUM_W-1:0] start;
    logic [KIDX_W-1:0] kept_start;
    seen_compact = 1'b0;
    start = '0;
    kept_start = '0;
    burst_new = '0;
    burst_new.flit_num = flit_num_r;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      // reserved bits and the slot crc are not decoded here
      // verilator lint_off UNUSEDSIGNAL
      full_slot_t    full;
      // verilator lint_on UNUSEDSIGNAL
      compact_slot_t compact;
      full = full_slot_t'(i_hdr.slot[i]);
      compact = compact_slot_t'(i_hdr.slot[i]);
      msg[i] = '{
          opcode: full.opcode,
          shared: full.shared,
          tag: full.tag,
          gen: full.gen,
          addr: full.addr
      };
      msg_valid[i] = 1'b0;
      grp_kept[i] = 1'b0;
      slot_err_valid[i] = 1'b0;
      slot_err[i] = make_err(
        ERR_UNKNOWN_OPCODE,
        msg_class_e'(full.opcode[LINK_OP_W-1-:2]),
        full.opcode,
        full.tag,
        full.gen,
        flit_num_r
      );
      first_compact[i] = 1'b0;
      case (i_hdr.ctrl.slot_fmt[i])
        SLOT_FULL: begin
          if (!i_slot_ok[i]) begin
            slot_err_valid[i] = 1'b1;
            slot_err[i].cause = ERR_BAD_HEADER;
          end else if (!link_op_known(
                  full.opcode
              ) || (full.opcode[LINK_OP_W-1-:2] == CLS_DAT)) begin
            slot_err_valid[i] = 1'b1;
          end else begin
            msg_valid[i] = 1'b1;
          end
        end
        SLOT_COMPACT: begin
          first_compact[i] = !seen_compact;
          seen_compact = 1'b1;
          slot_err[i] = make_err(
            ERR_UNKNOWN_OPCODE,
            CLS_DAT,
            LINK_OP_W'(compact.opcode),
            compact.line[0].tag,
            compact.line[0].gen,
            flit_num_r
          );
          if (!i_group_ok) begin
            slot_err_valid[i] = first_compact[i];
            slot_err[i].cause = ERR_BAD_HEADER;
          end else if (!data_count_ok) begin
            slot_err_valid[i] = 1'b0;
          end else if (!dat_op_known(
                  compact.opcode
              ) || (compact.count == '0) || (32'(compact.count) > COMPACT_PER_SLOT)) begin
            slot_err_valid[i] = 1'b1;
          end else begin
            grp_kept[i] = 1'b1;
          end
          burst_new.count[i] = compact.count;
        end
        SLOT_RESERVED: begin
          slot_err_valid[i] = 1'b1;
        end
        default: ;
      endcase
      burst_new.slot[i] = i_hdr.slot[i];
      burst_new.kept[i] = grp_kept[i];
      burst_new.start[i] = start;
      burst_new.kept_start[i] = kept_start;
      start = start + SUM_W'(burst_new.count[i]);
      if (grp_kept[i]) kept_start = kept_start + KIDX_W'(compact.count);
    end
  end

  // data flit against its compact line
  line_sel_t cur_line;
  line_sel_t flush_line;
  logic      check_bad;
  logic      data_bad;
  poison_t   data_poison;

  assign cur_line = burst_line(burst_r, pos_r);
  assign flush_line = burst_line(flush_r, flush_pos_r);
  assign check_bad = (i_check != cur_line.line.check);
  assign data_bad = i_err || poison_rest_r || check_bad;
  assign data_poison = data_bad ? POISON_ALL : cur_line.line.poison;

  // flit level error
  logic     flit_err_valid;
  err_rec_t flit_err;
  err_rec_t cut_err;

  // a flagged or damaged header flit decodes no slot, so slot lane 0 carries the record of the
  // burst it cuts
  assign cut_err = make_err(ERR_WRONG_BEAT_COUNT, CLS_DAT, '0, '0, '0, flit_num_r);

  always_comb begin
    flit_err_valid = 1'b0;
    flit_err = make_err(ERR_FLAGGED_FLIT, CLS_REQ, '0, '0, '0, flit_num_r);
    if (i_valid) begin
      if (i_err) begin
        flit_err_valid = 1'b1;
      end else if (take_data) begin
        flit_err_valid = cur_line.kept && check_bad && !poison_rest_r;
        flit_err = make_err(
          ERR_WRONG_BEAT_COUNT,
          CLS_DAT,
          LINK_OP_W'(cur_line.opcode),
          cur_line.line.tag,
          cur_line.line.gen,
          flit_num_r
        );
      end else if ((cut && is_hdr) || count_bad) begin
        flit_err_valid = 1'b1;
        flit_err.cause = ERR_WRONG_BEAT_COUNT;
        flit_err.cls = CLS_DAT;
      end else if (!is_hdr) begin
        flit_err_valid = i_sync_ok || !run_r;
        flit_err.cause = i_sync_ok ? ERR_BAD_CONTROL : ERR_WRONG_BEAT_COUNT;
        flit_err.cls = i_sync_ok ? CLS_REQ : CLS_DAT;
      end
    end
  end

  // Bursts cut short wait here while an older one is flushed, so their lines
  // follow in announcement order. A cut that finds every place taken drops the
  // rest of its burst, and the data pool returns those credits at once.
  flush_t                  wait_r       [FLUSH_WAIT];
  logic   [WAIT_PTR_W-1:0] wait_rd_r;
  logic   [WAIT_PTR_W-1:0] wait_wr_r;
  logic   [WAIT_CNT_W-1:0] wait_count_r;
  logic   [FLUSH_ID_W-1:0] next_id_r;
  logic                    flush_finish;
  logic                    flush_free;
  logic                    wait_load;
  logic                    cut_direct;
  logic                    cut_wait;

  assign flush_finish = flush_active_r && (flush_pos_r + 1'b1 == flush_end_r);
  assign flush_free = !flush_active_r || flush_finish;
  assign wait_load = flush_free && (wait_count_r != '0);
  assign cut_direct = cut && flush_free && (wait_count_r == '0);
  assign cut_wait = cut && !cut_direct && ((32'(wait_count_r) < FLUSH_WAIT) || wait_load);

  // burst state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_up) begin
      expect_r       <= '0;
      pos_r          <= '0;
      poison_rest_r  <= 1'b0;
      run_r          <= 1'b0;
      flit_num_r     <= '0;
      flush_active_r <= 1'b0;
      flush_pos_r    <= '0;
      flush_end_r    <= '0;
      flush_id_r     <= '0;
      wait_rd_r      <= '0;
      wait_wr_r      <= '0;
      wait_count_r   <= '0;
      next_id_r      <= '0;
    end else begin
      if (i_valid) flit_num_r <= flit_num_r + 1'b1;

      if (i_valid) begin
        if (!expecting && !is_hdr && !i_sync_ok) begin
          if (!i_err) run_r <= 1'b1;
        end else begin
          run_r <= 1'b0;
        end
      end

      if (new_burst) begin
        expect_r      <= i_hdr.ctrl.data_count;
        pos_r         <= '0;
        poison_rest_r <= 1'b0;
      end else if (cut) begin
        expect_r <= '0;
      end else if (take_data) begin
        expect_r <= expect_r - 1'b1;
        pos_r    <= pos_r + 1'b1;
        // a flagged flit may be a damaged interleaved header that reseeded the far scrambler
        if (i_err || (cur_line.kept && check_bad)) poison_rest_r <= 1'b1;
      end

      if (cut_direct) begin
        flush_active_r <= 1'b1;
        flush_pos_r    <= pos_r;
        flush_end_r    <= pos_r + SUM_W'(expect_r);
        flush_id_r     <= next_id_r;
      end else if (wait_load) begin
        flush_active_r <= 1'b1;
        flush_pos_r    <= wait_r[wait_rd_r].pos;
        flush_end_r    <= wait_r[wait_rd_r].last;
        flush_id_r     <= wait_r[wait_rd_r].id;
      end else if (flush_active_r) begin
        flush_pos_r <= flush_pos_r + 1'b1;
        if (flush_finish) flush_active_r <= 1'b0;
      end

      if (cut_direct || cut_wait) next_id_r <= next_id_r + 1'b1;
      if (cut_wait) wait_wr_r <= wait_wr_r + 1'b1;
      if (wait_load) wait_rd_r <= wait_rd_r + 1'b1;
      wait_count_r <= wait_count_r + WAIT_CNT_W'(cut_wait) - WAIT_CNT_W'(wait_load);
    end
  end

  always_ff @(posedge i_clk) begin
    if (new_burst) burst_r <= burst_new;
    if (cut_direct) flush_r <= burst_r;
    else if (wait_load) flush_r <= wait_r[wait_rd_r].burst;
    if (cut_wait) begin
      wait_r[wait_wr_r] <= '{
          burst: burst_r,
          pos: pos_r,
          last: pos_r + SUM_W'(expect_r),
          id: next_id_r
      };
    end
  end

  // stage register
  logic hdr_valid_r;
  logic new_burst_r;
  flit_num_t hdr_flit_num_r;
  logic cut_r;
  logic cut_queued_r;
  logic [FLUSH_ID_W-1:0] cut_id_r;
  credit_type_e rc_type_r;
  logic [RC_COUNT_W-1:0] rc_count_r;
  logic [NUM_SLOTS-1:0] msg_valid_r;
  msg_hdr_t [NUM_SLOTS-1:0] msg_r;
  logic [NUM_SLOTS-1:0] grp_kept_r;
  logic [NUM_SLOTS-1:0][LINE_IDX_W-1:0] grp_count_r;
  dat_op_e [NUM_SLOTS-1:0] grp_op_r;
  compact_line_t [NUM_SLOTS-1:0] grp_line0_r;
  logic dline_valid_r;
  logic [KIDX_W-1:0] dline_kidx_r;
  dat_hdr_t dline_hdr_r;
  flit_num_t dline_flit_num_r;
  line_data_t dline_data_r;
  logic dline_zero_r;
  logic fline_valid_r;
  logic [KIDX_W-1:0] fline_kidx_r;
  dat_hdr_t fline_hdr_r;
  flit_num_t fline_flit_num_r;
  logic [NUM_SLOTS-1:0] slot_err_valid_r;
  err_rec_t [NUM_SLOTS-1:0] slot_err_r;
  logic flit_err_valid_r;
  err_rec_t flit_err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_up) begin
      hdr_valid_r      <= 1'b0;
      new_burst_r      <= 1'b0;
      cut_r            <= 1'b0;
      cut_queued_r     <= 1'b0;
      msg_valid_r      <= '0;
      grp_kept_r       <= '0;
      dline_valid_r    <= 1'b0;
      fline_valid_r    <= 1'b0;
      slot_err_valid_r <= '0;
      flit_err_valid_r <= 1'b0;
    end else begin
      hdr_valid_r      <= take_hdr;
      new_burst_r      <= new_burst;
      cut_r            <= cut;
      cut_queued_r     <= cut_direct || cut_wait;
      msg_valid_r      <= take_hdr ? msg_valid : '0;
      grp_kept_r       <= take_hdr ? grp_kept : '0;
      dline_valid_r    <= take_data && cur_line.kept;
      fline_valid_r    <= flush_active_r && flush_line.kept;
      slot_err_valid_r <= take_hdr ? slot_err_valid : NUM_SLOTS'(cut);
      flit_err_valid_r <= flit_err_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_hdr) begin
      hdr_flit_num_r <= flit_num_r;
      rc_type_r      <= i_hdr.ctrl.rc_type;
      rc_count_r     <= i_hdr.ctrl.rc_count;
      msg_r          <= msg;
      slot_err_r     <= slot_err;
      for (int i = 0; i < NUM_SLOTS; i++) begin
        grp_count_r[i] <= burst_new.count[i];
        grp_op_r[i]    <= dat_op_e'(i_hdr.slot[i][DAT_OP_W-1:0]);
        grp_line0_r[i] <= slot_line(i_hdr.slot[i], '0);
      end
    end else if (cut) begin
      slot_err_r[0] <= cut_err;
    end
    if (take_data) begin
      dline_kidx_r <= cur_line.kidx;
      dline_hdr_r <= '{
          opcode: cur_line.opcode,
          tag: cur_line.line.tag,
          gen: cur_line.line.gen,
          poison: data_poison
      };
      dline_flit_num_r <= burst_r.flit_num;
      dline_data_r <= i_data;
      dline_zero_r <= data_bad;
    end
    cut_id_r <= next_id_r;
    if (flush_active_r) begin
      fline_kidx_r <= flush_line.kidx;
      fline_hdr_r <= '{
          opcode: flush_line.opcode,
          tag: flush_line.line.tag,
          gen: flush_line.line.gen,
          poison: POISON_ALL
      };
      fline_flit_num_r <= flush_r.flit_num;
    end
    flit_err_r <= flit_err;
  end

  // outputs, dropped while parsing is off
  assign o_hdr_valid = hdr_valid_r && i_parse;
  assign o_new_burst = new_burst_r && i_parse;
  assign o_hdr_flit_num = hdr_flit_num_r;
  assign o_cut = cut_r && i_parse;
  assign o_cut_queued = cut_queued_r;
  assign o_cut_id = cut_id_r;
  assign o_rc_type = rc_type_r;
  assign o_rc_count = rc_count_r;
  assign o_msg_valid = i_parse ? msg_valid_r : '0;
  assign o_msg = msg_r;
  assign o_grp_kept = i_parse ? grp_kept_r : '0;
  assign o_grp_count = grp_count_r;
  assign o_grp_op = grp_op_r;
  assign o_grp_line0 = grp_line0_r;
  assign o_dline_valid = dline_valid_r && i_parse;
  assign o_dline_kidx = dline_kidx_r;
  assign o_dline_hdr = dline_hdr_r;
  assign o_dline_flit_num = dline_flit_num_r;
  assign o_dline_data = dline_data_r;
  assign o_dline_zero = dline_zero_r;
  assign o_fline_valid = fline_valid_r && i_parse;
  assign o_flush_id = flush_id_r;
  assign o_fline_kidx = fline_kidx_r;
  assign o_fline_hdr = fline_hdr_r;
  assign o_fline_flit_num = fline_flit_num_r;
  assign o_slot_err_valid = i_parse ? slot_err_valid_r : '0;
  assign o_slot_err = slot_err_r;
  assign o_flit_err_valid = flit_err_valid_r && i_parse;
  assign o_flit_err = flit_err_r;

  // assertions
  property p_data_only_when_expected;
    @(posedge i_clk) disable iff (!i_rst_n) take_data |-> expecting;
  endproperty

  property p_burst_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(expect_r) + 32'(pos_r) <= 31;
  endproperty

  property p_header_never_data;
    @(posedge i_clk) disable iff (!i_rst_n) i_valid && i_sync_ok && i_ctrl_ok |-> !take_data;
  endproperty

  property p_damaged_header_cuts;
    @(posedge i_clk) disable iff (!i_rst_n) i_valid && expecting && damaged_hdr |-> cut && !take_data;
  endproperty

  property p_flush_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) flush_active_r |-> flush_pos_r < flush_end_r;
  endproperty

  property p_wait_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(wait_count_r) <= FLUSH_WAIT;
  endproperty

  property p_wait_behind_flush;
    @(posedge i_clk) disable iff (!i_rst_n) wait_count_r != '0 |-> flush_active_r;
  endproperty

  a_data_only_when_expected :
  assert property (p_data_only_when_expected);
  a_burst_in_range :
  assert property (p_burst_in_range);
  a_header_never_data :
  assert property (p_header_never_data);
  a_damaged_header_cuts :
  assert property (p_damaged_header_cuts);
  a_flush_in_range :
  assert property (p_flush_in_range);
  a_wait_in_range :
  assert property (p_wait_in_range);
  a_wait_behind_flush :
  assert property (p_wait_behind_flush);

endmodule
