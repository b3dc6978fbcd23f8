module dcb_filter_snoop
  import dcb_pkg::*;
  import dcb_filter_pkg::*;
#(
    parameter  int unsigned DEPTH   = SNOOP_TRACKER_DEPTH,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // local-home snoops
    input  logic     i_fsnp_valid,
    output logic     o_fsnp_ready,
    input  fab_snp_t i_fsnp,

    // entries made by the pipeline and the sweep
    output logic       o_free,
    output logic       o_spare,
    input  logic       i_new_valid,
    input  snoop_new_t i_new,

    // filter operations and their results
    output logic       o_op_valid,
    input  logic       i_op_ready,
    output snoop_op_t  o_op,
    input  logic       i_res_valid,
    input  snoop_res_t i_res,
    input  line_addr_t i_join_addr,
    output logic       o_join_valid,
    output snoop_idx_t o_join_idx,
    input  set_idx_t   i_pin_set,
    output way_mask_t  o_pin_ways,

    // conflict unit port B
    output logic                 o_cfl_req_valid,
    input  logic                 i_cfl_req_ready,
    output cfl_req_t             o_cfl_req,
    input  logic                 i_cfl_res_valid,
    input  cfl_res_t             i_cfl_res,
    output logic     [DEPTH-1:0] o_freed,
    output logic                 o_wake,

    // link
    output logic     o_tx_snp_valid,
    input  logic     i_tx_snp_ready,
    output msg_hdr_t o_tx_snp,
    input  logic     i_lrsp_valid,
    output logic     o_lrsp_ready,
    input  rx_msg_t  i_lrsp,
    input  logic     i_ldat_valid,
    output logic     o_ldat_ready,
    input  rx_dat_t  i_ldat,

    // local fabric
    output logic     o_freq_valid,
    input  logic     i_freq_ready,
    output fab_req_t o_freq,
    output logic     o_frsp_valid,
    input  logic     i_frsp_ready,
    output fab_rsp_t o_frsp,
    output logic     o_fdat_valid,
    input  logic     i_fdat_ready,
    output fab_dat_t o_fdat,
    input  logic     i_hrsp_valid,
    output logic     o_hrsp_ready,
    input  fab_rsp_t i_hrsp,
    input  logic     i_hdat_valid,
    output logic     o_hdat_ready,
    input  fab_dat_t i_hdat,

    // inbound tracker: snoop before read finished
    output logic    o_go_valid,
    output in_idx_t o_go_entry,

    // containment
    input  logic                     i_expire_valid,
    input  snoop_idx_t               i_expire_idx,
    output logic       [  DEPTH-1:0] o_timer_start,
    output logic       [  DEPTH-1:0] o_timed,
    output logic                     o_lost,
    input  logic                     i_drain,
    input  logic                     i_stale_clear,
    output logic                     o_idle,
    output logic       [COUNT_W-1:0] o_busy,
    output logic                     o_err_valid,
    output err_rec_t                 o_err
);

  localparam int unsigned FDAT_DEPTH = 2;
  localparam int unsigned FDAT_CNT_W = $clog2(FDAT_DEPTH + 1);
  localparam int unsigned ERR_DEPTH = 2;
  localparam int unsigned ERR_CNT_W = $clog2(ERR_DEPTH + 1);
  localparam int unsigned NUM_ERR_SRC = 4;
  localparam int unsigned SNOOP_FREE_MIN = SNOOP_BACKINV_FLOOR + 2;
  localparam int unsigned BUF_W = DATA_W;

  typedef enum logic [4:0] {
    ST_FREE,
    ST_CFL_Q,
    ST_CFL_WAIT,
    ST_FLT_Q,
    ST_FLT_WAIT,
    ST_SEND,
    ST_SENT,
    ST_UPD_Q,
    ST_UPD_WAIT,
    ST_JOINED,
    ST_RSP_DUE,
    ST_DAT_DUE,
    ST_WB_REQ,
    ST_WB_WAIT,
    ST_WD_DUE,
    ST_GO_DUE,
    ST_HOLD
  } snoop_state_e;

  typedef enum logic [1:0] {
    KIND_HOME,
    KIND_BACK_INVAL,
    KIND_BEFORE_READ,
    KIND_SWEEP
  } snoop_kind_e;

  typedef struct packed {
    snoop_state_e state;
    snoop_kind_e kind;
    logic unique_snoop;
    logic held_e;
    logic keep;
    logic pin;
    logic expired;
    logic has_joiner;
    snoop_idx_t joiner;
    logic hold;
    snoop_idx_t src;
    logic res_shared;
    logic res_data;
    poison_t res_poison;
    logic zero;
    logic cfl;
  } entry_t;

  // next generation after gen that is not stale, with a found bit on top
  function automatic logic [GEN_W:0] gen_after(input gen_t gen, input logic [NUM_GEN-1:0] stale);
    gen_t candidate;
    logic [GEN_W:0] result;
    result = {1'b0, gen};
    for (int step = NUM_GEN; step >= 1; step--) begin
      candidate = gen + GEN_W'(step);
      if (!stale[candidate]) result = {1'b1, candidate};
    end
    return result;
  endfunction

  // entry table
  entry_t     [  DEPTH-1:0]              ent_r;
  entry_t     [  DEPTH-1:0]              ent_nxt;
  line_addr_t [  DEPTH-1:0]              line_r;
  fab_id_t    [  DEPTH-1:0]              home_r;
  in_idx_t    [  DEPTH-1:0]              in_entry_r;
  set_idx_t   [  DEPTH-1:0]              set_r;
  way_idx_t   [  DEPTH-1:0]              way_r;
  gen_t       [  DEPTH-1:0]              gen_r;
  gen_t       [  DEPTH-1:0]              gen_nxt;
  logic       [  DEPTH-1:0][NUM_GEN-1:0] stale_r;
  logic       [  DEPTH-1:0][NUM_GEN-1:0] stale_nxt;
  logic       [  DEPTH-1:0][NUM_GEN-1:0] cancel_r;
  logic       [  DEPTH-1:0][NUM_GEN-1:0] cancel_nxt;

  logic       [  DEPTH-1:0]              free_vec;
  logic       [  DEPTH-1:0]              usable_vec;
  logic       [COUNT_W-1:0]              free_count;

  always_comb begin
    free_count = '0;
    o_busy     = '0;
    for (int e = 0; e < DEPTH; e++) begin
      free_vec[e]   = ent_r[e].state == ST_FREE;
      usable_vec[e] = free_vec[e] && (stale_r[e] != '1);
      free_count    = free_count + COUNT_W'(usable_vec[e]);
      o_busy        = o_busy + COUNT_W'(!free_vec[e]);
    end
  end

  // allocation picks: lowest for the pipeline, highest for the fabric
  logic       low_any;
  snoop_idx_t low_idx;
  logic       high_any;
  snoop_idx_t high_idx;

  always_comb begin
    low_any  = 1'b0;
    low_idx  = '0;
    high_any = 1'b0;
    high_idx = '0;
    for (int e = DEPTH - 1; e >= 0; e--) begin
      if (usable_vec[e]) begin
        low_any = 1'b1;
        low_idx = snoop_idx_t'(e);
      end
    end
    for (int e = 0; e < DEPTH; e++) begin
      if (usable_vec[e]) begin
        high_any = 1'b1;
        high_idx = snoop_idx_t'(e);
      end
    end
  end

  assign o_free       = low_any;
  assign o_spare      = 32'(free_count) > SNOOP_BACKINV_FLOOR;
  assign o_fsnp_ready = i_rst_n && high_any && (32'(free_count) >= SNOOP_FREE_MIN);

  logic fsnp_fire;
  assign fsnp_fire = i_fsnp_valid && o_fsnp_ready;

  // picks of work per output
  logic [DEPTH-1:0] cfl_due;
  logic [DEPTH-1:0] op_due;
  logic [DEPTH-1:0] send_due;
  logic [DEPTH-1:0] rsp_due;
  logic [DEPTH-1:0] dat_due;
  logic [DEPTH-1:0] wb_due;
  logic [DEPTH-1:0] go_due;
  logic [DEPTH-1:0] cancel_any;

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      cfl_due[e]    = ent_r[e].state == ST_CFL_Q;
      op_due[e]     = (ent_r[e].state == ST_FLT_Q) || (ent_r[e].state == ST_UPD_Q);
      send_due[e]   = (ent_r[e].state == ST_SEND) && !i_drain;
      rsp_due[e]    = ent_r[e].state == ST_RSP_DUE;
      dat_due[e]    = (ent_r[e].state == ST_DAT_DUE) || (ent_r[e].state == ST_WD_DUE);
      wb_due[e]     = (ent_r[e].state == ST_WB_REQ) && !ent_r[e].hold;
      go_due[e]     = ent_r[e].state == ST_GO_DUE;
      // a resent snoop leaves ahead of the SnpCancel for its old generation
      cancel_any[e] = (cancel_r[e] != '0) && !i_drain && (ent_r[e].state != ST_SEND);
    end
  end

  logic       cfl_any;
  snoop_idx_t cfl_idx;
  logic       op_any;
  snoop_idx_t op_idx;
  logic       send_any;
  snoop_idx_t send_idx;
  logic       rsp_any;
  snoop_idx_t rsp_idx;
  logic       dat_any;
  snoop_idx_t dat_idx;
  logic       wb_any;
  snoop_idx_t wb_idx;
  logic       go_any;
  snoop_idx_t go_idx;
  logic       can_any;
  snoop_idx_t can_idx;

  dcb_pick #(
      .WIDTH(DEPTH)
  ) u_pick_cfl (
      .i_bits (cfl_due),
      .o_valid(cfl_any),
      .o_idx  (cfl_idx)
  );
  dcb_pick #(
      .WIDTH(DEPTH)
  ) u_pick_op (
      .i_bits (op_due),
      .o_valid(op_any),
      .o_idx  (op_idx)
  );
  dcb_pick #(
      .WIDTH(DEPTH)
  ) u_pick_send (
      .i_bits (send_due),
      .o_valid(send_any),
      .o_idx  (send_idx)
  );
  dcb_pick #(
      .WIDTH(DEPTH)
  ) u_pick_rsp (
      .i_bits (rsp_due),
      .o_valid(rsp_any),
      .o_idx  (rsp_idx)
  );
  dcb_pick #(
      .WIDTH(DEPTH)
  ) u_pick_dat (
      .i_bits (dat_due),
      .o_valid(dat_any),
      .o_idx  (dat_idx)
  );
  dcb_pick #(
      .WIDTH(DEPTH)
  ) u_pick_wb (
      .i_bits (wb_due),
      .o_valid(wb_any),
      .o_idx  (wb_idx)
  );
  dcb_pick #(
      .WIDTH(DEPTH)
  ) u_pick_go (
      .i_bits (go_due),
      .o_valid(go_any),
      .o_idx  (go_idx)
  );
  dcb_pick #(
      .WIDTH(DEPTH)
  ) u_pick_can (
      .i_bits (cancel_any),
      .o_valid(can_any),
      .o_idx  (can_idx)
  );

  // conflict lookups
  logic     cfl_valid_r;
  cfl_req_t cfl_r;
  logic     cfl_take;

  assign cfl_take = cfl_any && (!cfl_valid_r || i_cfl_req_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cfl_valid_r <= 1'b0;
    else if (!cfl_valid_r || i_cfl_req_ready) cfl_valid_r <= cfl_any;
  end

  cfl_kind_e cfl_kind;

  always_comb begin
    case (ent_r[cfl_idx].kind)
      KIND_BACK_INVAL:  cfl_kind = CK_BACK_INVAL;
      KIND_BEFORE_READ: cfl_kind = CK_BEFORE_READ;
      default:          cfl_kind = ent_r[cfl_idx].unique_snoop ? CK_SNP_UNIQUE : CK_SNP_SHARED;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (cfl_take) cfl_r <= '{kind: cfl_kind, entry: cfl_idx, addr: line_r[cfl_idx]};
  end

  assign o_cfl_req_valid = cfl_valid_r;
  assign o_cfl_req       = cfl_r;

  // filter operations
  logic      op_valid_r;
  snoop_op_t op_r;
  logic      op_take;
  logic      op_update;

  assign op_take   = op_any && (!op_valid_r || i_op_ready);
  assign op_update = ent_r[op_idx].state == ST_UPD_Q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) op_valid_r <= 1'b0;
    else if (!op_valid_r || i_op_ready) op_valid_r <= op_any;
  end

  always_ff @(posedge i_clk) begin
    if (op_take) begin
      op_r <= '{
          update: op_update,
          downgrade:
          !
          ent_r[op_idx].unique_snoop
          &&
          ent_r[op_idx].res_shared
          && !
          ent_r[op_idx].zero,
          entry: op_idx,
          addr: line_r[op_idx]
      };
    end
  end

  assign o_op_valid = op_valid_r;
  assign o_op       = op_r;

  // far snoops and cancels, taken in turn
  logic     tx_valid_r;
  msg_hdr_t tx_r;
  logic     tx_free;
  logic     tx_cancel_turn_r;
  logic     tx_send;
  logic     tx_cancel;
  gen_t     can_gen;

  always_comb begin
    can_gen = '0;
    for (int g = NUM_GEN - 1; g >= 0; g--) begin
      if (cancel_r[can_idx][g]) can_gen = gen_t'(g);
    end
  end

  assign tx_free   = !tx_valid_r || i_tx_snp_ready;
  assign tx_cancel = tx_free && can_any && (tx_cancel_turn_r || !send_any);
  assign tx_send   = tx_free && send_any && !tx_cancel;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_valid_r       <= 1'b0;
      tx_cancel_turn_r <= 1'b0;
    end else begin
      if (tx_free) tx_valid_r <= tx_send || tx_cancel;
      if (tx_send) tx_cancel_turn_r <= 1'b1;
      else if (tx_cancel) tx_cancel_turn_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tx_cancel) begin
      tx_r <= '{
          opcode: LOP_SNP_CANCEL,
          shared: 1'b0,
          tag: ltag_t'(can_idx),
          gen: can_gen,
          addr: '0
      };
    end else if (tx_send) begin
      tx_r <= '{
          opcode: ent_r[send_idx].unique_snoop ? LOP_SNP_UNIQUE : LOP_SNP_SHARED,
          shared: 1'b0,
          tag: ltag_t'(send_idx),
          gen: gen_r[send_idx],
          addr: line_r[send_idx]
      };
    end
  end

  assign o_tx_snp_valid = tx_valid_r;
  assign o_tx_snp       = tx_r;

  // writes to the local home
  logic     freq_valid_r;
  fab_req_t freq_r;
  logic     freq_take;

  assign freq_take = wb_any && (!freq_valid_r || i_freq_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) freq_valid_r <= 1'b0;
    else if (!freq_valid_r || i_freq_ready) freq_valid_r <= wb_any;
  end

  always_ff @(posedge i_clk) begin
    if (freq_take) begin
      freq_r <= '{opcode: FREQ_WRITE_BACK, id: bridge_id(BID_SNP, BID_ENTRY_W'(wb_idx)), addr: line_r[wb_idx]};
    end
  end

  assign o_freq_valid = freq_valid_r;
  assign o_freq       = freq_r;

  // snoop responses to the local home
  logic     frsp_valid_r;
  fab_rsp_t frsp_r;
  logic     frsp_take;

  assign frsp_take = rsp_any && (!frsp_valid_r || i_frsp_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) frsp_valid_r <= 1'b0;
    else if (!frsp_valid_r || i_frsp_ready) frsp_valid_r <= rsp_any;
  end

  always_ff @(posedge i_clk) begin
    if (frsp_take) begin
      frsp_r <= '{
          opcode: ent_r[rsp_idx].res_shared ? FRSP_SNP_RESP_S : FRSP_SNP_RESP_I,
          id: home_r[rsp_idx],
          idx: '0
      };
    end
  end

  assign o_frsp_valid = frsp_valid_r;
  assign o_frsp       = frsp_r;

  // data to the local home through the snoop data buffer
  logic                        fd_valid_r;
  fab_dat_t                    fd_hdr_r;
  logic                        fd_zero_r;
  logic                        fdat_full;
  logic                        fdat_empty;
  logic       [FDAT_CNT_W-1:0] fdat_count;
  logic                        dat_take;
  logic                        dat_write;
  fab_dat_t                    dat_hdr;
  logic       [     BUF_W-1:0] buf_rd;
  logic                        buf_wr;
  snoop_idx_t                  buf_wr_idx;

  assign dat_take  = dat_any && ((32'(fdat_count) + 32'(fd_valid_r)) < FDAT_DEPTH);
  assign dat_write = ent_r[dat_idx].state == ST_WD_DUE;

  always_comb begin
    dat_hdr = '{
        opcode: DAT_WRITE_DATA,
        id: home_r[dat_idx],
        idx: bridge_id(BID_SNP, BID_ENTRY_W'(dat_idx)),
        poison: ent_r[dat_idx].zero ? '1 : ent_r[dat_idx].res_poison,
        data: '0
    };
    if (!dat_write) begin
      dat_hdr.opcode = ent_r[dat_idx].res_shared ? DAT_SNP_DATA_S : DAT_SNP_DATA_I;
      dat_hdr.idx    = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fd_valid_r <= 1'b0;
    else fd_valid_r <= dat_take;
  end

  always_ff @(posedge i_clk) begin
    if (dat_take) begin
      fd_hdr_r  <= dat_hdr;
      fd_zero_r <= ent_r[dat_idx].zero;
    end
  end

  dcb_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(BUF_W)
  ) u_buf (
      .i_clk    (i_clk),
      .i_wr_en  (buf_wr),
      .i_wr_addr(buf_wr_idx),
      .i_wr_data(i_ldat.data),
      .i_rd_en  (dat_take),
      .i_rd_addr(ent_r[dat_idx].src),
      .o_rd_data(buf_rd)
  );

  fab_dat_t fd_out;

  always_comb begin
    fd_out = fd_hdr_r;
    if (!fd_zero_r) fd_out.data = buf_rd;
  end

  dcb_fifo #(
      .DEPTH(FDAT_DEPTH),
      .WIDTH($bits(fab_dat_t))
  ) u_fdat (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (fd_valid_r),
      .i_push_data(fd_out),
      .o_full     (fdat_full),
      .i_pop      (o_fdat_valid && i_fdat_ready),
      .o_pop_data (o_fdat),
      .o_empty    (fdat_empty),
      .o_count    (fdat_count)
  );

  assign o_fdat_valid = !fdat_empty;

  // end of snoops before reads
  logic    go_valid_r;
  in_idx_t go_entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) go_valid_r <= 1'b0;
    else go_valid_r <= go_any;
  end

  always_ff @(posedge i_clk) begin
    if (go_any) go_entry_r <= in_entry_r[go_idx];
  end

  assign o_go_valid = go_valid_r;
  assign o_go_entry = go_entry_r;

  // far responses, judged against the entry and its generations
  logic       lrsp_range;
  snoop_idx_t lrsp_idx;
  logic       lrsp_stale;
  logic       lrsp_live;
  logic       lrsp_cancel_ack;
  logic       lrsp_shared;
  logic       lrsp_fire;
  logic       lrsp_take;
  logic       lrsp_ack;
  err_cause_e lrsp_cause;

  assign o_lrsp_ready = i_rst_n;
  assign lrsp_fire = i_lrsp_valid && o_lrsp_ready;
  assign lrsp_range = 32'(i_lrsp.hdr.tag) < DEPTH;
  assign lrsp_idx = snoop_idx_t'(i_lrsp.hdr.tag);
  assign lrsp_stale = lrsp_range && stale_r[lrsp_idx][i_lrsp.hdr.gen];
  assign lrsp_live       = lrsp_range && (ent_r[lrsp_idx].state != ST_FREE)
                           && (gen_r[lrsp_idx] == i_lrsp.hdr.gen);
  assign lrsp_cancel_ack = i_lrsp.hdr.opcode == LOP_SNP_CANCEL_ACK;
  assign lrsp_shared = i_lrsp.hdr.opcode == LOP_SNP_RESP_S;

  always_comb begin
    lrsp_take  = 1'b0;
    lrsp_ack   = 1'b0;
    lrsp_cause = ERR_NONE;
    if (!lrsp_range) begin
      lrsp_cause = ERR_ORPHAN_RESPONSE;
    end else if (lrsp_stale) begin
      if (lrsp_cancel_ack) lrsp_ack = 1'b1;
      else lrsp_cause = ERR_LATE_RESPONSE;
    end else if (lrsp_live && !lrsp_cancel_ack && (ent_r[lrsp_idx].state == ST_SENT)) begin
      if (lrsp_shared && ent_r[lrsp_idx].unique_snoop) lrsp_cause = ERR_ILLEGAL_SNOOP_RESULT;
      else lrsp_take = 1'b1;
    end else if (lrsp_live || (gen_r[lrsp_idx] == i_lrsp.hdr.gen)) begin
      lrsp_cause = ERR_DUPLICATE_RESPONSE;
    end else begin
      lrsp_cause = ERR_ORPHAN_RESPONSE;
    end
  end

  // far snoop data; a response to the same entry in this cycle goes first
  logic       ldat_range;
  snoop_idx_t ldat_idx;
  logic       ldat_stale;
  logic       ldat_live;
  logic       ldat_shared;
  logic       ldat_known;
  logic       ldat_fire;
  logic       ldat_take;
  err_cause_e ldat_cause;

  assign ldat_range = 32'(i_ldat.hdr.tag) < DEPTH;
  assign ldat_idx = snoop_idx_t'(i_ldat.hdr.tag);
  assign o_ldat_ready = i_rst_n && !(i_lrsp_valid && (i_lrsp.hdr.tag == i_ldat.hdr.tag));
  assign ldat_fire = i_ldat_valid && o_ldat_ready;
  assign ldat_stale = ldat_range && stale_r[ldat_idx][i_ldat.hdr.gen];
  assign ldat_live    = ldat_range && (ent_r[ldat_idx].state != ST_FREE)
                        && (gen_r[ldat_idx] == i_ldat.hdr.gen);
  assign ldat_shared = i_ldat.hdr.opcode == DAT_SNP_DATA_S;
  assign ldat_known = ldat_shared || (i_ldat.hdr.opcode == DAT_SNP_DATA_I);

  always_comb begin
    ldat_take  = 1'b0;
    ldat_cause = ERR_NONE;
    if (!ldat_range || !ldat_known) begin
      ldat_cause = ERR_ORPHAN_RESPONSE;
    end else if (ldat_stale) begin
      ldat_cause = ERR_LATE_RESPONSE;
    end else if (ldat_live && (ent_r[ldat_idx].state == ST_SENT)) begin
      if ((ldat_shared && ent_r[ldat_idx].unique_snoop) || !ent_r[ldat_idx].held_e) begin
        ldat_cause = ERR_ILLEGAL_SNOOP_RESULT;
      end else begin
        ldat_take = 1'b1;
      end
    end else if (ldat_live || (gen_r[ldat_idx] == i_ldat.hdr.gen)) begin
      ldat_cause = ERR_DUPLICATE_RESPONSE;
    end else begin
      ldat_cause = ERR_ORPHAN_RESPONSE;
    end
  end

  // far data is kept in the slot of the entry that answers with it
  assign buf_wr = ldat_fire && ldat_take;
  assign buf_wr_idx = ((ent_r[ldat_idx].kind != KIND_HOME) && ent_r[ldat_idx].has_joiner) ?
                      ent_r[ldat_idx].joiner : ldat_idx;

  // home answers to writes
  bridge_id_t hrsp_id;
  snoop_idx_t hrsp_idx;
  logic       hrsp_take;

  // the home sends no data to these ids, and the fabric is trusted
  logic       unused_hdat;

  assign o_hrsp_ready = i_rst_n;
  assign o_hdat_ready = i_rst_n;
  assign unused_hdat = i_hdat_valid ^ (^i_hdat);
  assign hrsp_id = bridge_id_t'(i_hrsp.id);
  assign hrsp_idx = snoop_idx_t'(hrsp_id.entry);
  assign hrsp_take    = i_hrsp_valid && (hrsp_id.unit == BID_SNP) && (32'(hrsp_id.entry) < DEPTH)
                        && (ent_r[hrsp_idx].state == ST_WB_WAIT)
                        && ((i_hrsp.opcode == FRSP_COMP) || (i_hrsp.opcode == FRSP_COMP_DBID));

  // expiry
  logic exp_valid;
  logic exp_sent;
  logic exp_answered;
  logic exp_resend;
  logic exp_final;
  logic exp_gen_ok;
  gen_t exp_gen;
  assign exp_sent = ent_r[i_expire_idx].state == ST_SENT;
  assign exp_answered = (lrsp_fire && lrsp_take && (lrsp_idx == i_expire_idx))
                        || (ldat_fire && ldat_take && (ldat_idx == i_expire_idx));
  assign exp_valid    = i_expire_valid && (ent_r[i_expire_idx].state != ST_FREE) && !i_drain && !exp_answered;
  assign {exp_gen_ok, exp_gen} = gen_after(
      gen_r[i_expire_idx], stale_r[i_expire_idx] | (NUM_GEN'(1) << gen_r[i_expire_idx])
  );
  assign exp_resend = exp_valid && exp_sent && !ent_r[i_expire_idx].expired && exp_gen_ok;
  assign exp_final    = exp_valid && ((exp_sent && !exp_resend)
                                      || ((ent_r[i_expire_idx].state == ST_SEND) && ent_r[i_expire_idx].expired));

  // allocation generations
  logic fsnp_gen_ok;
  gen_t fsnp_gen;
  logic new_gen_ok;
  gen_t new_gen;

  assign {fsnp_gen_ok, fsnp_gen} = gen_after(gen_r[high_idx], stale_r[high_idx]);
  assign {new_gen_ok, new_gen}   = gen_after(gen_r[low_idx], stale_r[low_idx]);

  // an entry gives up on the far socket and answers for the line itself
  function automatic entry_t lost_self(input entry_t x, input snoop_idx_t e);
    entry_t y;
    y = x;
    case (x.kind)
      KIND_HOME: begin
        y.res_shared = 1'b0;
        y.res_data   = x.held_e;
        y.zero       = x.held_e;
        y.src        = e;
        if (x.keep) y.state = x.held_e ? ST_DAT_DUE : ST_RSP_DUE;
        else y.state = ST_UPD_Q;
      end
      KIND_BACK_INVAL: begin
        y.zero = 1'b1;
        if (x.held_e && !x.has_joiner) y.state = ST_WB_REQ;
        else y.state = ST_FREE;
      end
      default: begin
        y.zero  = x.held_e;
        y.state = x.held_e ? ST_WB_REQ : ST_GO_DUE;
      end
    endcase
    return y;
  endfunction

  // the snoop joined to a lost back-invalidation answers as the line stood
  function automatic entry_t lost_joiner(input logic held_e, input entry_t x, input snoop_idx_t j);
    entry_t y;
    y            = x;
    y.res_shared = 1'b0;
    y.res_data   = held_e;
    y.zero       = held_e;
    y.src        = j;
    y.state      = held_e ? ST_DAT_DUE : ST_RSP_DUE;
    return y;
  endfunction

  // entry updates
  logic [DEPTH-1:0] restart;
  logic             lost;

  always_comb begin
    snoop_idx_t j;
    entry_t     lost_ent;
    j          = '0;
    lost_ent   = ent_r[0];
    ent_nxt    = ent_r;
    gen_nxt    = gen_r;
    stale_nxt  = stale_r;
    cancel_nxt = cancel_r;
    restart    = '0;
    lost       = 1'b0;

    // new local-home snoop
    if (fsnp_fire) begin
      ent_nxt[high_idx] = '{
          state: ST_CFL_Q,
          kind: KIND_HOME,
          unique_snoop: i_fsnp.opcode == FSNP_UNIQUE,
          src: high_idx,
          default: '0
      };
      gen_nxt[high_idx] = fsnp_gen;
      restart[high_idx] = 1'b1;
    end

    // new entry from the pipeline or the sweep
    if (i_new_valid) begin
      ent_nxt[low_idx] = '{
          state: (i_new.kind == NEW_SWEEP) ? ST_WB_REQ : ST_CFL_Q,
          kind:
          (
          i_new.kind == NEW_SWEEP
          ) ?
          KIND_SWEEP
          : (
          (i_new.kind == NEW_BEFORE_READ) ? KIND_BEFORE_READ : KIND_BACK_INVAL
          ),
          unique_snoop: i_new.unique_snoop,
          held_e: i_new.held_e,
          zero: i_new.kind == NEW_SWEEP,
          src: low_idx,
          default: '0
      };
      gen_nxt[low_idx] = new_gen;
      restart[low_idx] = i_new.kind != NEW_SWEEP;
    end

    // outputs taken
    if (cfl_take) begin
      ent_nxt[cfl_idx].state = ST_CFL_WAIT;
      ent_nxt[cfl_idx].cfl   = 1'b1;
    end
    if (op_take) ent_nxt[op_idx].state = op_update ? ST_UPD_WAIT : ST_FLT_WAIT;
    if (tx_send) ent_nxt[send_idx].state = ST_SENT;
    if (tx_cancel) cancel_nxt[can_idx][can_gen] = 1'b0;
    if (freq_take) ent_nxt[wb_idx].state = ST_WB_WAIT;
    if (frsp_take) ent_nxt[rsp_idx].state = ST_FREE;
    if (go_any) ent_nxt[go_idx].state = ST_FREE;
    if (dat_take) begin
      if (ent_r[dat_idx].kind == KIND_BEFORE_READ) ent_nxt[dat_idx].state = ST_GO_DUE;
      else ent_nxt[dat_idx].state = ST_FREE;
      // a joined snoop that read the data of its back-invalidation releases it
      if (ent_r[dat_idx].src != dat_idx) ent_nxt[ent_r[dat_idx].src].hold = 1'b0;
    end

    // conflict results
    if (i_cfl_res_valid && (ent_r[i_cfl_res.entry].state == ST_CFL_WAIT)) begin
      if (ent_r[i_cfl_res.entry].kind != KIND_HOME) begin
        ent_nxt[i_cfl_res.entry].state = ST_SEND;
      end else begin
        ent_nxt[i_cfl_res.entry].keep  = i_cfl_res.keep_grant;
        ent_nxt[i_cfl_res.entry].state = ST_FLT_Q;
        if (i_cfl_res.outcome == CRES_JOIN) begin
          j = i_cfl_res.join_entry;
          if (((ent_r[j].kind == KIND_BACK_INVAL) || (ent_r[j].kind == KIND_BEFORE_READ))
              && !ent_r[j].has_joiner) begin
            if ((ent_r[j].state == ST_CFL_Q) || (ent_r[j].state == ST_CFL_WAIT) || (ent_r[j].state == ST_SEND)
                || (ent_r[j].state == ST_SENT)) begin
              ent_nxt[i_cfl_res.entry].state = ST_JOINED;
              ent_nxt[j].has_joiner = 1'b1;
              ent_nxt[j].joiner = i_cfl_res.entry;
            end else if ((ent_r[j].kind == KIND_BACK_INVAL) && ((ent_r[j].state == ST_WB_REQ)
                         || (ent_r[j].state == ST_WB_WAIT) || (ent_r[j].state == ST_WD_DUE))) begin
              // the write already holds the data: answer from it at once
              ent_nxt[i_cfl_res.entry].state      = ST_DAT_DUE;
              ent_nxt[i_cfl_res.entry].src        = j;
              ent_nxt[i_cfl_res.entry].res_data   = 1'b1;
              ent_nxt[i_cfl_res.entry].res_shared = 1'b0;
              ent_nxt[i_cfl_res.entry].zero       = ent_r[j].zero;
              ent_nxt[i_cfl_res.entry].res_poison = ent_r[j].res_poison;
              ent_nxt[j].hold                     = 1'b1;
              ent_nxt[j].has_joiner               = 1'b1;
              ent_nxt[j].joiner                   = i_cfl_res.entry;
            end
          end
        end
      end
    end

    // pipeline results
    if (i_res_valid) begin
      if (ent_r[i_res.entry].state == ST_FLT_WAIT) begin
        ent_nxt[i_res.entry].held_e = i_res.held_e;
        if (i_res.hit && i_drain) begin
          ent_nxt[i_res.entry].res_shared = 1'b0;
          ent_nxt[i_res.entry].res_data   = i_res.held_e;
          ent_nxt[i_res.entry].zero       = i_res.held_e;
          ent_nxt[i_res.entry].state      = i_res.held_e ? ST_DAT_DUE : ST_RSP_DUE;
        end else if (i_res.hit) begin
          ent_nxt[i_res.entry].pin   = 1'b1;
          ent_nxt[i_res.entry].state = ST_SEND;
        end else if (i_res.join_found && !ent_r[i_res.join_idx].has_joiner) begin
          ent_nxt[i_res.entry].state = ST_JOINED;
          ent_nxt[i_res.join_idx].has_joiner = 1'b1;
          ent_nxt[i_res.join_idx].joiner = i_res.entry;
        end else begin
          ent_nxt[i_res.entry].res_shared = 1'b0;
          ent_nxt[i_res.entry].res_data   = 1'b0;
          ent_nxt[i_res.entry].state      = ST_RSP_DUE;
        end
      end else if (ent_r[i_res.entry].state == ST_UPD_WAIT) begin
        ent_nxt[i_res.entry].state = ent_r[i_res.entry].res_data ? ST_DAT_DUE : ST_RSP_DUE;
      end
    end

    // far snoop response without data
    if (lrsp_fire && lrsp_take) begin
      case (ent_r[lrsp_idx].kind)
        KIND_HOME: begin
          ent_nxt[lrsp_idx].res_shared = lrsp_shared;
          ent_nxt[lrsp_idx].res_data   = 1'b0;
          ent_nxt[lrsp_idx].state      = ent_r[lrsp_idx].keep ? ST_RSP_DUE : ST_UPD_Q;
        end
        KIND_BACK_INVAL: begin
          if (ent_r[lrsp_idx].has_joiner) begin
            ent_nxt[ent_r[lrsp_idx].joiner].res_shared = 1'b0;
            ent_nxt[ent_r[lrsp_idx].joiner].res_data   = 1'b0;
            ent_nxt[ent_r[lrsp_idx].joiner].state      = ST_RSP_DUE;
          end
          ent_nxt[lrsp_idx].state = ST_FREE;
        end
        default: begin
          if (ent_r[lrsp_idx].has_joiner) begin
            ent_nxt[ent_r[lrsp_idx].joiner].res_shared = 1'b0;
            ent_nxt[ent_r[lrsp_idx].joiner].res_data   = 1'b0;
            ent_nxt[ent_r[lrsp_idx].joiner].state      = ST_RSP_DUE;
          end
          ent_nxt[lrsp_idx].state = ST_GO_DUE;
        end
      endcase
    end
    if (lrsp_fire && lrsp_ack) stale_nxt[lrsp_idx][i_lrsp.hdr.gen] = 1'b0;

    // far snoop data
    if (ldat_fire && ldat_take) begin
      ent_nxt[ldat_idx].res_shared = ldat_shared;
      ent_nxt[ldat_idx].res_data   = 1'b1;
      ent_nxt[ldat_idx].res_poison = i_ldat.hdr.poison;
      case (ent_r[ldat_idx].kind)
        KIND_HOME: begin
          ent_nxt[ldat_idx].state = ent_r[ldat_idx].keep ? ST_DAT_DUE : ST_UPD_Q;
        end
        KIND_BACK_INVAL: begin
          if (ent_r[ldat_idx].has_joiner) begin
            // the joined snoop takes the data, and the write is skipped
            ent_nxt[ent_r[ldat_idx].joiner].res_shared = 1'b0;
            ent_nxt[ent_r[ldat_idx].joiner].res_data   = 1'b1;
            ent_nxt[ent_r[ldat_idx].joiner].res_poison = i_ldat.hdr.poison;
            ent_nxt[ent_r[ldat_idx].joiner].state      = ST_DAT_DUE;
            ent_nxt[ldat_idx].state                    = ST_FREE;
          end else begin
            ent_nxt[ldat_idx].state = ST_WB_REQ;
          end
        end
        default: begin
          // the joined local-home snoop takes the data, and the read goes on without a write
          if (ent_r[ldat_idx].has_joiner) begin
            ent_nxt[ent_r[ldat_idx].joiner].res_shared = 1'b0;
            ent_nxt[ent_r[ldat_idx].joiner].res_data   = 1'b1;
            ent_nxt[ent_r[ldat_idx].joiner].res_poison = i_ldat.hdr.poison;
            ent_nxt[ent_r[ldat_idx].joiner].state      = ST_DAT_DUE;
            ent_nxt[ldat_idx].state                    = ST_GO_DUE;
          end else begin
            ent_nxt[ldat_idx].state = ST_WB_REQ;
          end
        end
      endcase
    end

    // home answers
    if (hrsp_take) begin
      if (i_hrsp.opcode == FRSP_COMP_DBID) ent_nxt[hrsp_idx].state = ST_WD_DUE;
      else if (ent_r[hrsp_idx].kind == KIND_BEFORE_READ) ent_nxt[hrsp_idx].state = ST_GO_DUE;
      else ent_nxt[hrsp_idx].state = ST_FREE;
    end

    // timeouts: resend once, then answer for the line and give up on the link
    if (exp_resend) begin
      stale_nxt[i_expire_idx][gen_r[i_expire_idx]]  = 1'b1;
      cancel_nxt[i_expire_idx][gen_r[i_expire_idx]] = 1'b1;
      gen_nxt[i_expire_idx]                         = exp_gen;
      ent_nxt[i_expire_idx].expired                 = 1'b1;
      ent_nxt[i_expire_idx].state                   = ST_SEND;
      restart[i_expire_idx]                         = 1'b1;
    end else if (exp_final) begin
      if (exp_sent) begin
        stale_nxt[i_expire_idx][gen_r[i_expire_idx]]  = 1'b1;
        cancel_nxt[i_expire_idx][gen_r[i_expire_idx]] = 1'b1;
      end
      lost_ent = ent_nxt[i_expire_idx];
      if ((lost_ent.kind != KIND_HOME) && lost_ent.has_joiner) begin
        ent_nxt[lost_ent.joiner] =
            lost_joiner(lost_ent.held_e, ent_nxt[lost_ent.joiner], lost_ent.joiner);
      end
      ent_nxt[i_expire_idx] = lost_self(lost_ent, i_expire_idx);
      lost = 1'b1;
    end else if (exp_valid) begin
      ent_nxt[i_expire_idx].expired = 1'b1;
    end

    // drain: nothing more is sent, and outstanding snoops are answered here
    if (i_drain) begin
      for (int e = 0; e < DEPTH; e++) begin
        if ((ent_nxt[e].state == ST_SEND) || (ent_nxt[e].state == ST_SENT)) begin
          lost_ent = ent_nxt[e];
          if ((lost_ent.kind != KIND_HOME) && lost_ent.has_joiner) begin
            ent_nxt[lost_ent.joiner] =
                lost_joiner(lost_ent.held_e, ent_nxt[lost_ent.joiner], lost_ent.joiner);
          end
          ent_nxt[e] = lost_self(lost_ent, snoop_idx_t'(e));
        end
      end
    end

    // a back-invalidation keeps its data until its joined snoop has read it, and then skips
    // a write it has not yet issued
    for (int e = 0; e < DEPTH; e++) begin
      if (ent_nxt[e].kind == KIND_BACK_INVAL) begin
        if (ent_nxt[e].hold && (ent_nxt[e].state == ST_FREE)) ent_nxt[e].state = ST_HOLD;
        if (!ent_nxt[e].hold && (ent_nxt[e].state == ST_HOLD)) ent_nxt[e].state = ST_FREE;
        if (!ent_nxt[e].hold && ent_nxt[e].has_joiner && (ent_nxt[e].state == ST_WB_REQ)) begin
          ent_nxt[e].state = ST_FREE;
        end
      end
      if (ent_nxt[e].state == ST_FREE) begin
        ent_nxt[e].pin        = 1'b0;
        ent_nxt[e].has_joiner = 1'b0;
        ent_nxt[e].hold       = 1'b0;
        ent_nxt[e].cfl        = 1'b0;
      end
    end

    if (i_stale_clear) begin
      stale_nxt  = '0;
      cancel_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < DEPTH; e++) begin
        ent_r[e] <= '{state: ST_FREE, kind: KIND_HOME, default: '0};
      end
      gen_r    <= '0;
      stale_r  <= '0;
      cancel_r <= '0;
    end else begin
      ent_r    <= ent_nxt;
      gen_r    <= gen_nxt;
      stale_r  <= stale_nxt;
      cancel_r <= cancel_nxt;
    end
  end

  // fields written once per allocation or answer
  always_ff @(posedge i_clk) begin
    if (fsnp_fire) begin
      line_r[high_idx] <= line_addr_t'(i_fsnp.addr);
      home_r[high_idx] <= i_fsnp.id;
    end
    if (i_new_valid) begin
      line_r[low_idx]     <= i_new.addr;
      in_entry_r[low_idx] <= i_new.in_entry;
    end
    if (i_res_valid && i_res.hit) begin
      set_r[i_res.entry] <= i_res.set;
      way_r[i_res.entry] <= i_res.way;
    end
    if (hrsp_take && (i_hrsp.opcode == FRSP_COMP_DBID)) home_r[hrsp_idx] <= i_hrsp.idx;
  end

  // pinned ways of the stage 1 set
  always_comb begin
    o_pin_ways = '0;
    for (int e = 0; e < DEPTH; e++) begin
      if (ent_r[e].pin && (set_r[e] == i_pin_set)) o_pin_ways[way_r[e]] = 1'b1;
    end
  end

  // a local-home snoop that misses finds a back-invalidation of its line
  always_comb begin
    o_join_valid = 1'b0;
    o_join_idx   = '0;
    for (int e = DEPTH - 1; e >= 0; e--) begin
      if ((ent_r[e].kind == KIND_BACK_INVAL) && !ent_r[e].has_joiner
          && ((ent_r[e].state == ST_CFL_Q) || (ent_r[e].state == ST_CFL_WAIT)
              || (ent_r[e].state == ST_SEND) || (ent_r[e].state == ST_SENT))
          && (line_r[e] == i_join_addr)) begin
        o_join_valid = 1'b1;
        o_join_idx   = snoop_idx_t'(e);
      end
    end
  end

  // containment hooks
  always_comb begin
    o_wake = 1'b0;
    for (int e = 0; e < DEPTH; e++) begin
      o_wake     = o_wake || ((ent_r[e].state != ST_FREE) && (ent_nxt[e].state == ST_FREE));
      o_freed[e] = ent_r[e].cfl && (ent_nxt[e].state == ST_FREE);
      o_timed[e] = (ent_r[e].state != ST_FREE) && (ent_r[e].kind != KIND_SWEEP);
    end
  end

  assign o_timer_start = restart;
  assign o_lost = lost;
  assign o_idle        = (free_vec == '1) && !cfl_valid_r && !op_valid_r && !tx_valid_r
                         && !freq_valid_r && !frsp_valid_r && !fd_valid_r && fdat_empty
                         && !go_valid_r;

  // fault records
  logic       [NUM_ERR_SRC-1:0] err_push;
  err_rec_t   [NUM_ERR_SRC-1:0] err_push_data;
  logic       [NUM_ERR_SRC-1:0] err_full;
  logic       [NUM_ERR_SRC-1:0] err_empty;
  err_rec_t   [NUM_ERR_SRC-1:0] err_head;
  logic       [NUM_ERR_SRC-1:0] err_pop;
  logic       [      DEPTH-1:0] exhausted_r;
  logic                         exh_any;
  snoop_idx_t                   exh_idx;

  dcb_pick #(
      .WIDTH(DEPTH)
  ) u_pick_exh (
      .i_bits (exhausted_r),
      .o_valid(exh_any),
      .o_idx  (exh_idx)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exhausted_r <= '0;
    end else begin
      for (int e = 0; e < DEPTH; e++) begin
        if ((ent_r[e].state != ST_FREE) && (ent_nxt[e].state == ST_FREE) && (stale_nxt[e] == '1)) begin
          exhausted_r[e] <= 1'b1;
        end
      end
      if (exh_any && !err_full[3]) exhausted_r[exh_idx] <= 1'b0;
    end
  end

  assign err_push = {
    exh_any && !err_full[3],
    i_expire_valid && (exp_resend || exp_final),
    ldat_fire && !ldat_take,
    lrsp_fire && !lrsp_take && !lrsp_ack
  };

  assign err_push_data[0] = '{
          cause: lrsp_cause,
          cls: CLS_RSP,
          opcode: i_lrsp.hdr.opcode,
          tag: i_lrsp.hdr.tag,
          gen: i_lrsp.hdr.gen,
          flit_num: i_lrsp.flit_num
      };
  assign err_push_data[1] = '{
          cause: ldat_cause,
          cls: CLS_DAT,
          opcode: LINK_OP_W'(i_ldat.hdr.opcode),
          tag: i_ldat.hdr.tag,
          gen: i_ldat.hdr.gen,
          flit_num: i_ldat.flit_num
      };
  assign err_push_data[2] = '{
          cause: ERR_TIMEOUT,
          cls: CLS_SNP,
          opcode: ent_r[i_expire_idx].unique_snoop ? LOP_SNP_UNIQUE : LOP_SNP_SHARED,
          tag: ltag_t'(i_expire_idx),
          gen: gen_r[i_expire_idx],
          flit_num: '0
      };
  assign err_push_data[3] = '{
          cause: ERR_GENERATIONS_EXHAUSTED,
          cls: CLS_SNP,
          opcode: '0,
          tag: ltag_t'(exh_idx),
          gen: '0,
          flit_num: '0
      };

  for (genvar s = 0; s < NUM_ERR_SRC; s++) begin : g_err
    logic [ERR_CNT_W-1:0] unused_count;

    dcb_fifo #(
        .DEPTH(ERR_DEPTH),
        .WIDTH($bits(err_rec_t))
    ) u_err (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_push     (err_push[s] && !err_full[s]),
        .i_push_data(err_push_data[s]),
        .o_full     (err_full[s]),
        .i_pop      (err_pop[s]),
        .o_pop_data (err_head[s]),
        .o_empty    (err_empty[s]),
        .o_count    (unused_count)
    );
  end

  always_comb begin
    err_pop     = '0;
    o_err_valid = 1'b0;
    o_err       = err_head[0];
    for (int s = NUM_ERR_SRC - 1; s >= 0; s--) begin
      if (!err_empty[s]) begin
        err_pop     = NUM_ERR_SRC'(1) << s;
        o_err_valid = 1'b1;
        o_err       = err_head[s];
      end
    end
  end

  // assertions
  property p_fsnp_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_fsnp_valid && !o_fsnp_ready |=> i_fsnp_valid && $stable(
        i_fsnp
    );
  endproperty

  property p_tx_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_tx_snp_valid && !i_tx_snp_ready |=> o_tx_snp_valid && $stable(
        o_tx_snp
    );
  endproperty

  property p_freq_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_freq_valid && !i_freq_ready |=> o_freq_valid && $stable(
        o_freq
    );
  endproperty

  property p_frsp_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_frsp_valid && !i_frsp_ready |=> o_frsp_valid && $stable(
        o_frsp
    );
  endproperty

  property p_cfl_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_cfl_req_valid && !i_cfl_req_ready |=> o_cfl_req_valid && $stable(
        o_cfl_req
    );
  endproperty

  property p_new_room;
    @(posedge i_clk) disable iff (!i_rst_n) i_new_valid |-> low_any;
  endproperty

  property p_two_allocations;
    @(posedge i_clk) disable iff (!i_rst_n) fsnp_fire && i_new_valid |-> (low_idx != high_idx);
  endproperty

  property p_reserve;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_new_valid && (i_new.kind == NEW_BEFORE_READ) |-> o_spare;
  endproperty

  property p_gen_left;
    @(posedge i_clk) disable iff (!i_rst_n)
      (fsnp_fire |-> fsnp_gen_ok) and (i_new_valid |-> new_gen_ok);
  endproperty

  property p_fdat_room;
    @(posedge i_clk) disable iff (!i_rst_n) fd_valid_r |-> !fdat_full;
  endproperty

  property p_err_room;
    @(posedge i_clk) disable iff (!i_rst_n) (err_push & err_full) == '0;
  endproperty

  property p_joiner_waits;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_res_valid && i_res.join_found |-> ent_r[i_res.join_idx].kind == KIND_BACK_INVAL;
  endproperty

  assume_fsnp_stable :
  assume property (p_fsnp_stable);
  a_tx_stable :
  assert property (p_tx_stable);
  a_freq_stable :
  assert property (p_freq_stable);
  a_frsp_stable :
  assert property (p_frsp_stable);
  a_cfl_stable :
  assert property (p_cfl_stable);
  a_new_room :
  assert property (p_new_room);
  a_two_allocations :
  assert property (p_two_allocations);
  a_reserve :
  assert property (p_reserve);
  a_gen_left :
  assert property (p_gen_left);
  a_fdat_room :
  assert property (p_fdat_room);
  a_err_room :
  assert property (p_err_room);
  a_joiner_waits :
  assert property (p_joiner_waits);

endmodule
