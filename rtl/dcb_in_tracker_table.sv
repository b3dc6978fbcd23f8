module dcb_in_tracker_table
  import dcb_pkg::*;
  import dcb_conflict_pkg::*;
  import dcb_filter_pkg::*;
  import dcb_in_tracker_pkg::*;
#(
    parameter  int unsigned TRACKER_DEPTH = TRACKER_DEPTH_DEFAULT,
    parameter  int unsigned NUM_CLEARS    = 4,
    localparam int unsigned ENTRY_W       = $clog2(TRACKER_DEPTH),
    localparam int unsigned COUNT_W       = $clog2(TRACKER_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // allocation
    input logic                   i_alloc_valid,
    input logic     [ENTRY_W-1:0] i_free_idx,
    input link_op_e               i_alloc_op,
    input ltag_t                  i_alloc_tag,
    input gen_t                   i_alloc_gen,
    input logic                   i_mark_valid,
    input logic     [ENTRY_W-1:0] i_mark_entry,
    input logic                   i_alloc_idle,

    // lookup results and the filter
    input  logic                             i_issue,
    input  logic         [      ENTRY_W-1:0] i_issue_idx,
    input  logic                             i_issue_far,
    input  logic                             i_flt_load,
    input  logic         [      ENTRY_W-1:0] i_flt_idx,
    input  logic                             i_fres_valid,
    input  logic         [      ENTRY_W-1:0] i_fres_idx,
    input  entry_state_e                     i_fres_next,
    input  logic                             i_go_take,
    input  logic         [      ENTRY_W-1:0] i_go_idx,
    input  logic                             i_retry_wake,
    input  logic                             i_req_issue,
    input  logic         [      ENTRY_W-1:0] i_req_issue_idx,
    input  logic         [TRACKER_DEPTH-1:0] i_freeing_vec,
    input  logic                             i_flt_idle,
    output logic                             o_freed_any,

    // home responses, home data, link sends and CompAck
    // only the home index is kept
    /* verilator lint_off UNUSEDSIGNAL */
    input fab_rsp_t                   i_hrsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       i_hrsp_upd,
    input logic         [ENTRY_W-1:0] i_hrsp_idx,
    input entry_state_e               i_hrsp_next,
    input logic                       i_hrsp_home,
    input logic                       i_hrsp_end,
    /* verilator lint_off UNUSEDSIGNAL */
    input fab_dat_t                   i_hdat,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       i_hdat_upd,
    input logic         [ENTRY_W-1:0] i_hdat_idx,
    input entry_state_e               i_hdat_next,
    input logic                       i_hdat_home,
    input logic                       i_snp_data_valid,
    input logic                       i_sent_upd,
    input logic         [ENTRY_W-1:0] i_sent_idx,
    input entry_state_e               i_sent_next,
    input logic                       i_sent_clear,
    input logic                       i_cack_upd,
    input logic         [ENTRY_W-1:0] i_cack_idx,
    input entry_state_e               i_cack_next,
    input logic                       i_home_idle,

    // far write data, cancel work and expiries
    input logic                       i_ldat_upd,
    input logic         [ENTRY_W-1:0] i_wdat_entry,
    input logic                       i_fdat_upd,
    input logic         [ENTRY_W-1:0] i_fdat_idx,
    input entry_state_e               i_fdat_next,
    input logic                       i_fdat_clear,
    input logic                       i_svc_ack,
    input logic                       i_svc_poison,
    input logic         [ENTRY_W-1:0] i_svc_idx,
    input entry_state_e               i_svc_next,
    input logic                       i_svc_clear,
    input logic                       i_expire_upd,
    input logic         [ENTRY_W-1:0] i_expire_idx,
    input logic                       i_write_idle,

    // reverse map clears
    output logic  [NUM_CLEARS-1:0]              o_clear_valid,
    output logic  [NUM_CLEARS-1:0][ENTRY_W-1:0] o_clear_entry,
    output logic  [NUM_CLEARS-1:0]              o_clear_snoop,
    output ltag_t [NUM_CLEARS-1:0]              o_clear_tag,

    // entry table
    output entry_state_e [TRACKER_DEPTH-1:0] o_state,
    output entry_state_e [TRACKER_DEPTH-1:0] o_state_nxt,
    output entry_kind_e  [TRACKER_DEPTH-1:0] o_kind,
    output ltag_t        [TRACKER_DEPTH-1:0] o_tag,
    output gen_t         [TRACKER_DEPTH-1:0] o_gen,
    output fab_id_t      [TRACKER_DEPTH-1:0] o_home,
    output logic         [TRACKER_DEPTH-1:0] o_cancel,
    output logic         [TRACKER_DEPTH-1:0] o_mapped,
    output logic         [      COUNT_W-1:0] o_free_count,
    output logic         [TRACKER_DEPTH-1:0] o_free_vec,

    // conflict unit
    output logic [TRACKER_DEPTH-1:0] o_look_free,
    output logic [TRACKER_DEPTH-1:0] o_look_answered,
    output logic [TRACKER_DEPTH-1:0] o_look_write,
    output logic                     o_look_snp_data_valid,
    output logic [      ENTRY_W-1:0] o_look_snp_data_entry,

    // containment
    input  logic                            i_drain,
    output logic                            o_start_valid,
    output logic [ENTRY_W-1:0]              o_start_idx,
    output logic [        1:0]              o_stop_valid,
    output logic [        1:0][ENTRY_W-1:0] o_stop_idx,
    output logic                            o_idle,
    output logic                            o_drained,
    output logic [COUNT_W-1:0]              o_busy
);

  // tracker nets under their tracker names
  logic                                          alloc_valid;
  logic         [      ENTRY_W-1:0]              free_idx;
  link_op_e                                      alloc_op;
  ltag_t                                         alloc_tag;
  gen_t                                          alloc_gen;
  logic                                          mark_valid;
  logic         [      ENTRY_W-1:0]              mark_entry;
  logic                                          alloc_idle;
  logic                                          issue;
  logic         [      ENTRY_W-1:0]              issue_idx;
  logic                                          issue_far;
  logic                                          flt_load;
  logic         [      ENTRY_W-1:0]              flt_idx;
  logic                                          fres_valid;
  logic         [      ENTRY_W-1:0]              fres_idx;
  entry_state_e                                  fres_next;
  logic                                          go_take;
  logic         [      ENTRY_W-1:0]              go_idx;
  logic                                          retry_wake_r;
  logic                                          req_issue;
  logic         [      ENTRY_W-1:0]              req_issue_idx;
  logic         [TRACKER_DEPTH-1:0]              freeing_vec;
  logic                                          flt_idle;
  logic                                          hrsp_upd;
  logic         [      ENTRY_W-1:0]              hrsp_idx;
  entry_state_e                                  hrsp_next;
  logic                                          hrsp_home;
  logic                                          hrsp_end;
  logic                                          hdat_upd;
  logic         [      ENTRY_W-1:0]              hdat_idx;
  entry_state_e                                  hdat_next;
  logic                                          hdat_home;
  logic                                          snp_data_valid;
  logic                                          sent_upd;
  logic         [      ENTRY_W-1:0]              sent_idx;
  entry_state_e                                  sent_next;
  logic                                          sent_clear;
  logic                                          cack_upd;
  logic         [      ENTRY_W-1:0]              cack_idx;
  entry_state_e                                  cack_next;
  logic                                          home_idle;
  logic                                          ldat_upd;
  logic         [      ENTRY_W-1:0]              wdat_entry;
  logic                                          fdat_upd;
  logic         [      ENTRY_W-1:0]              fdat_idx;
  entry_state_e                                  fdat_next;
  logic                                          fdat_clear;
  logic                                          svc_ack;
  logic                                          svc_poison;
  logic         [      ENTRY_W-1:0]              svc_idx;
  entry_state_e                                  svc_next;
  logic                                          svc_clear;
  logic                                          expire_upd;
  logic                                          write_idle;
  logic                                          freed_any;
  logic         [   NUM_CLEARS-1:0]              clear_valid;
  logic         [   NUM_CLEARS-1:0][ENTRY_W-1:0] clear_entry;
  logic         [   NUM_CLEARS-1:0]              clear_snoop;
  ltag_t        [   NUM_CLEARS-1:0]              clear_tag;

  assign alloc_valid    = i_alloc_valid;
  assign free_idx       = i_free_idx;
  assign alloc_op       = i_alloc_op;
  assign alloc_tag      = i_alloc_tag;
  assign alloc_gen      = i_alloc_gen;
  assign mark_valid     = i_mark_valid;
  assign mark_entry     = i_mark_entry;
  assign alloc_idle     = i_alloc_idle;
  assign issue          = i_issue;
  assign issue_idx      = i_issue_idx;
  assign issue_far      = i_issue_far;
  assign flt_load       = i_flt_load;
  assign flt_idx        = i_flt_idx;
  assign fres_valid     = i_fres_valid;
  assign fres_idx       = i_fres_idx;
  assign fres_next      = i_fres_next;
  assign go_take        = i_go_take;
  assign go_idx         = i_go_idx;
  assign retry_wake_r   = i_retry_wake;
  assign req_issue      = i_req_issue;
  assign req_issue_idx  = i_req_issue_idx;
  assign freeing_vec    = i_freeing_vec;
  assign flt_idle       = i_flt_idle;
  assign hrsp_upd       = i_hrsp_upd;
  assign hrsp_idx       = i_hrsp_idx;
  assign hrsp_next      = i_hrsp_next;
  assign hrsp_home      = i_hrsp_home;
  assign hrsp_end       = i_hrsp_end;
  assign hdat_upd       = i_hdat_upd;
  assign hdat_idx       = i_hdat_idx;
  assign hdat_next      = i_hdat_next;
  assign hdat_home      = i_hdat_home;
  assign snp_data_valid = i_snp_data_valid;
  assign sent_upd       = i_sent_upd;
  assign sent_idx       = i_sent_idx;
  assign sent_next      = i_sent_next;
  assign sent_clear     = i_sent_clear;
  assign cack_upd       = i_cack_upd;
  assign cack_idx       = i_cack_idx;
  assign cack_next      = i_cack_next;
  assign home_idle      = i_home_idle;
  assign ldat_upd       = i_ldat_upd;
  assign wdat_entry     = i_wdat_entry;
  assign fdat_upd       = i_fdat_upd;
  assign fdat_idx       = i_fdat_idx;
  assign fdat_next      = i_fdat_next;
  assign fdat_clear     = i_fdat_clear;
  assign svc_ack        = i_svc_ack;
  assign svc_poison     = i_svc_poison;
  assign svc_idx        = i_svc_idx;
  assign svc_next       = i_svc_next;
  assign svc_clear      = i_svc_clear;
  assign expire_upd     = i_expire_upd;
  assign write_idle     = i_write_idle;

  // entry table
  entry_state_e [TRACKER_DEPTH-1:0] state_r;
  entry_state_e [TRACKER_DEPTH-1:0] state_nxt;
  entry_state_e [TRACKER_DEPTH-1:0] state_done;
  entry_kind_e  [TRACKER_DEPTH-1:0] kind_r;
  ltag_t        [TRACKER_DEPTH-1:0] tag_r;
  gen_t         [TRACKER_DEPTH-1:0] gen_r;
  fab_id_t      [TRACKER_DEPTH-1:0] home_r;
  logic         [TRACKER_DEPTH-1:0] cancel_r;
  logic         [TRACKER_DEPTH-1:0] cancel_nxt;
  logic         [TRACKER_DEPTH-1:0] mapped_r;
  logic         [TRACKER_DEPTH-1:0] mapped_nxt;

  logic         [      COUNT_W-1:0] free_count_r;
  logic         [TRACKER_DEPTH-1:0] free_vec;

  always_comb begin
    for (int e = 0; e < TRACKER_DEPTH; e++) free_vec[e] = state_r[e] == ST_FREE;
  end

  // reverse map slots of transactions that end this cycle
  assign clear_valid = {svc_clear, fdat_clear, sent_clear, hrsp_end && mapped_r[hrsp_idx]};
  assign clear_entry = {svc_idx, fdat_idx, sent_idx, hrsp_idx};

  always_comb begin
    for (int c = 0; c < NUM_CLEARS; c++) begin
      clear_snoop[c] = kind_snoop(kind_r[clear_entry[c]]);
      clear_tag[c]   = tag_r[clear_entry[c]];
    end
  end

  // local, link and filter side updates, which never meet an entry in its lookup
  always_comb begin
    state_done = state_r;
    for (int e = 0; e < TRACKER_DEPTH; e++) begin
      if ((state_r[e] == ST_RETRY) && retry_wake_r) state_done[e] = ST_FILTER;
    end
    if (hrsp_upd) state_done[hrsp_idx] = hrsp_next;
    if (hdat_upd) state_done[hdat_idx] = hdat_next;
    if (ldat_upd) state_done[wdat_entry] = ST_WRITING;
    if (sent_upd) state_done[sent_idx] = sent_next;
    if (cack_upd) state_done[cack_idx] = cack_next;
    if (fdat_upd) state_done[fdat_idx] = fdat_next;
    if (svc_ack) state_done[svc_idx] = svc_next;
    if (svc_poison) state_done[svc_idx] = ST_WRITING;
    if (expire_upd) state_done[i_expire_idx] = ST_POISON;
    if (flt_load) begin
      state_done[flt_idx] = (state_r[flt_idx] == ST_REMOVE) ? ST_REMOVE_WAIT : ST_FILTER_WAIT;
    end
    if (fres_valid) state_done[fres_idx] = fres_next;
    if (go_take) state_done[go_idx] = ST_ISSUE;
    if (req_issue) state_done[req_issue_idx] = ST_LOCAL;
  end

  // entry updates
  always_comb begin
    state_nxt  = state_done;
    cancel_nxt = cancel_r;
    mapped_nxt = mapped_r;
    if (alloc_valid) begin
      state_nxt[free_idx]  = ST_LOOKUP;
      cancel_nxt[free_idx] = 1'b0;
      mapped_nxt[free_idx] = 1'b1;
    end
    if (issue) state_nxt[issue_idx] = issue_far ? ST_FILTER : ST_LOCAL;
    if (mark_valid) cancel_nxt[mark_entry] = 1'b1;
    for (int c = 0; c < NUM_CLEARS; c++) begin
      if (clear_valid[c]) mapped_nxt[clear_entry[c]] = 1'b0;
    end

    // write data that a cancelled write will never get is replaced by poison
    // and so is write data still due when the link goes down
    for (int e = 0; e < TRACKER_DEPTH; e++) begin
      if (state_nxt[e] == ST_FREE) cancel_nxt[e] = 1'b0;
      if ((cancel_nxt[e] || i_drain) && (state_nxt[e] == ST_WDATA)) state_nxt[e] = ST_POISON;
    end
  end

  // entry state seen by the conflict unit
  // Frees are announced from a register, a cycle after the entry went free.
  // A free entry reads as answered in that cycle, and the free picker cannot
  // offer it again before the announcement.
  logic [TRACKER_DEPTH-1:0] look_free_r;
  logic                     snp_data_valid_r;
  logic [      ENTRY_W-1:0] snp_data_entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      look_free_r      <= '0;
      snp_data_valid_r <= 1'b0;
    end else begin
      for (int e = 0; e < TRACKER_DEPTH; e++) begin
        look_free_r[e] <= (state_r[e] != ST_FREE) && (state_done[e] == ST_FREE);
      end
      snp_data_valid_r <= snp_data_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (snp_data_valid) snp_data_entry_r <= hdat_idx;
  end

  always_comb begin
    for (int e = 0; e < TRACKER_DEPTH; e++) begin
      o_look_answered[e] = !kind_snoop(kind_r[e]) && state_answered(state_r[e]);
      o_look_write[e]    = kind_r[e] == KIND_WRITE_BACK;
    end
  end

  assign o_look_free           = look_free_r;
  assign o_look_snp_data_valid = snp_data_valid_r;
  assign o_look_snp_data_entry = snp_data_entry_r;

  // free count
  logic [2:0] free_gain;

  assign free_gain = 3'(hrsp_upd && (hrsp_next == ST_FREE))
                   + 3'(sent_upd && (sent_next == ST_FREE))
                   + 3'(cack_upd && (cack_next == ST_FREE))
                   + 3'(fdat_upd && (fdat_next == ST_FREE))
                   + 3'(svc_ack && (svc_next == ST_FREE))
                   + 3'(fres_valid && (fres_next == ST_FREE));

  assign freed_any = free_gain != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < TRACKER_DEPTH; e++) state_r[e] <= ST_FREE;
      cancel_r     <= '0;
      mapped_r     <= '0;
      free_count_r <= COUNT_W'(TRACKER_DEPTH);
    end else begin
      state_r      <= state_nxt;
      cancel_r     <= cancel_nxt;
      mapped_r     <= mapped_nxt;
      free_count_r <= free_count_r + COUNT_W'(free_gain) - COUNT_W'(alloc_valid);
    end
  end

  // transaction fields, reset so that fault records never carry unknowns
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < TRACKER_DEPTH; e++) kind_r[e] <= KIND_READ_SHARED;
      tag_r <= '0;
      gen_r <= '0;
    end else if (alloc_valid) begin
      kind_r[free_idx] <= op_kind(alloc_op);
      tag_r[free_idx]  <= alloc_tag;
      gen_r[free_idx]  <= alloc_gen;
    end
  end

  always_ff @(posedge i_clk) begin
    if (hrsp_upd && hrsp_home) home_r[hrsp_idx] <= i_hrsp.idx;
    if (hdat_upd && hdat_home) home_r[hdat_idx] <= i_hdat.idx;
  end

  // containment, registered: timers of waits for far write data, drain and occupancy
  logic                            start_valid_r;
  logic [ENTRY_W-1:0]              start_idx_r;
  logic [        1:0]              stop_valid_r;
  logic [        1:0][ENTRY_W-1:0] stop_idx_r;
  logic                            idle;
  logic                            drained_r;

  assign idle = (free_count_r == COUNT_W'(TRACKER_DEPTH)) && alloc_idle && flt_idle && home_idle
                && write_idle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_valid_r <= 1'b0;
      stop_valid_r  <= '0;
      drained_r     <= 1'b0;
    end else begin
      start_valid_r <= hrsp_upd && (hrsp_next == ST_WDATA);
      stop_valid_r  <= {mark_valid && (state_r[mark_entry] == ST_WDATA), ldat_upd};
      drained_r     <= i_drain && idle;
    end
  end

  always_ff @(posedge i_clk) begin
    start_idx_r <= hrsp_idx;
    stop_idx_r  <= {mark_entry, wdat_entry};
  end

  assign o_start_valid = start_valid_r;
  assign o_start_idx   = start_idx_r;
  assign o_stop_valid  = stop_valid_r;
  assign o_stop_idx    = stop_idx_r;
  assign o_idle        = idle;
  assign o_drained     = drained_r;
  assign o_busy        = COUNT_W'(TRACKER_DEPTH) - free_count_r;

  // table outputs
  always_comb begin
    o_freed_any   = freed_any;
    o_clear_valid = clear_valid;
    o_clear_entry = clear_entry;
    o_clear_snoop = clear_snoop;
    o_clear_tag   = clear_tag;
    o_state       = state_r;
    o_state_nxt   = state_nxt;
    o_kind        = kind_r;
    o_tag         = tag_r;
    o_gen         = gen_r;
    o_home        = home_r;
    o_cancel      = cancel_r;
    o_mapped      = mapped_r;
    o_free_count  = free_count_r;
    o_free_vec    = free_vec;
  end

  // assertions
  logic [TRACKER_DEPTH-1:0] going_free;
  logic [TRACKER_DEPTH-1:0] alloc_vec;

  always_comb begin
    for (int e = 0; e < TRACKER_DEPTH; e++) begin
      going_free[e] = !free_vec[e] && freeing_vec[e];
      alloc_vec[e]  = alloc_valid && (free_idx == ENTRY_W'(e));
    end
  end

  // Every free event names a distinct busy entry and allocation takes only a
  // free one, so each allocation is freed exactly once.
  property p_freed_once;
    @(posedge i_clk) disable iff (!i_rst_n) 32'($countones(
        going_free
    )) == 32'(free_gain);
  endproperty

  property p_free_count;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(free_count_r) == $countones(
        free_vec
    );
  endproperty

  property p_alloc_free;
    @(posedge i_clk) disable iff (!i_rst_n) alloc_valid |-> free_vec[free_idx];
  endproperty

  property p_free_stays;
    @(posedge i_clk) disable iff (!i_rst_n) (free_vec & ~freeing_vec & ~alloc_vec) == '0;
  endproperty

  property p_free_announced;
    @(posedge i_clk) disable iff (!i_rst_n) (look_free_r & ~free_vec) == '0;
  endproperty

  property p_alloc_announced;
    @(posedge i_clk) disable iff (!i_rst_n) alloc_valid |-> !look_free_r[free_idx];
  endproperty

  property p_cancel_live;
    @(posedge i_clk) disable iff (!i_rst_n) (cancel_r & free_vec) == '0;
  endproperty

  property p_mapped_live;
    @(posedge i_clk) disable iff (!i_rst_n) (mapped_r & free_vec) == '0;
  endproperty

  property p_mark_not_freed;
    @(posedge i_clk) disable iff (!i_rst_n) mark_valid |-> (state_nxt[mark_entry] != ST_FREE);
  endproperty

  property p_ports_apart;
    @(posedge i_clk) disable iff (!i_rst_n)
      !(ldat_upd && sent_upd && (wdat_entry == sent_idx))
      && !(cack_upd && fdat_upd && (cack_idx == fdat_idx))
      && !((svc_ack || svc_poison) && fdat_upd && (svc_idx == fdat_idx))
      && !(alloc_valid && hrsp_upd && (free_idx == hrsp_idx))
      && !(alloc_valid && hdat_upd && (free_idx == hdat_idx));
  endproperty

  a_freed_once :
  assert property (p_freed_once);
  a_free_count :
  assert property (p_free_count);
  a_alloc_free :
  assert property (p_alloc_free);
  a_free_stays :
  assert property (p_free_stays);
  a_free_announced :
  assert property (p_free_announced);
  a_alloc_announced :
  assert property (p_alloc_announced);
  a_cancel_live :
  assert property (p_cancel_live);
  a_mapped_live :
  assert property (p_mapped_live);
  a_mark_not_freed :
  assert property (p_mark_not_freed);
  a_ports_apart :
  assert property (p_ports_apart);

endmodule
