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
    input  logic         [TRACKER_DEPTH-1:0] i_fres_hit,
    input  entry_state_e                     i_fres_next,
    input  logic         [TRACKER_DEPTH-1:0] i_go_hit,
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

  // entry table
  entry_state_e [TRACKER_DEPTH-1:0] state_r;
  entry_state_e [TRACKER_DEPTH-1:0] state_nxt;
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
  assign o_clear_valid = {
    i_svc_clear, i_fdat_clear, i_sent_clear, i_hrsp_end && mapped_r[i_hrsp_idx]
  };
  assign o_clear_entry = {i_svc_idx, i_fdat_idx, i_sent_idx, i_hrsp_idx};

  always_comb begin
    for (int c = 0; c < NUM_CLEARS; c++) begin
      o_clear_snoop[c] = kind_snoop(kind_r[o_clear_entry[c]]);
      o_clear_tag[c]   = tag_r[o_clear_entry[c]];
    end
  end

  // local, link and filter side updates, which never meet an entry in its lookup
  logic         [TRACKER_DEPTH-1:0] alloc_hit;
  logic         [TRACKER_DEPTH-1:0] hrsp_hit;
  logic         [TRACKER_DEPTH-1:0] hdat_hit;
  logic         [TRACKER_DEPTH-1:0] svc_hit;
  logic         [TRACKER_DEPTH-1:0] issue_hit;
  logic         [TRACKER_DEPTH-1:0] req_hit;
  entry_state_e [TRACKER_DEPTH-1:0] state_base;
  entry_state_e [TRACKER_DEPTH-1:0] fres_state;

  always_comb begin
    for (int e = 0; e < TRACKER_DEPTH; e++) begin
      alloc_hit[e] = i_alloc_valid && (i_free_idx == ENTRY_W'(e));
      hrsp_hit[e] = i_hrsp_upd && (i_hrsp_idx == ENTRY_W'(e));
      hdat_hit[e] = i_hdat_upd && (i_hdat_idx == ENTRY_W'(e));
      svc_hit[e] = i_svc_idx == ENTRY_W'(e);
      issue_hit[e] = i_issue && (i_issue_idx == ENTRY_W'(e));
      req_hit[e] = i_req_issue && (i_req_issue_idx == ENTRY_W'(e));

      state_base[e] = state_r[e];
      if ((state_r[e] == ST_RETRY) && i_retry_wake) state_base[e] = ST_FILTER;
      if (hrsp_hit[e]) state_base[e] = i_hrsp_next;
      if (hdat_hit[e]) state_base[e] = i_hdat_next;
      if (i_ldat_upd && (i_wdat_entry == ENTRY_W'(e))) state_base[e] = ST_WRITING;
      if (i_sent_upd && (i_sent_idx == ENTRY_W'(e))) state_base[e] = i_sent_next;
      if (i_cack_upd && (i_cack_idx == ENTRY_W'(e))) state_base[e] = i_cack_next;
      if (i_fdat_upd && (i_fdat_idx == ENTRY_W'(e))) state_base[e] = i_fdat_next;
      if (i_svc_ack && svc_hit[e]) state_base[e] = i_svc_next;
      if (i_svc_poison && svc_hit[e]) state_base[e] = ST_WRITING;
      if (i_expire_upd && (i_expire_idx == ENTRY_W'(e))) state_base[e] = ST_POISON;
      if (i_flt_load && (i_flt_idx == ENTRY_W'(e))) begin
        state_base[e] = (state_r[e] == ST_REMOVE) ? ST_REMOVE_WAIT : ST_FILTER_WAIT;
      end

      // a removal that must retry goes back to its own state
      fres_state[e] = ((i_fres_next == ST_RETRY) && (state_r[e] == ST_REMOVE_WAIT)) ? ST_REMOVE
                                                                                   : i_fres_next;
    end
  end

  // Entry updates, in priority order within each entry: the table updates above,
  // a filter result, a snoop go, a local issue, an allocation and a lookup result.
  // The filter result and the go come from port decodes late in the cycle, so
  // they select among states prepared without them.
  logic         [TRACKER_DEPTH-1:0] over;
  entry_state_e [TRACKER_DEPTH-1:0] over_state;
  entry_state_e [TRACKER_DEPTH-1:0] base_final;
  logic         [TRACKER_DEPTH-1:0] cancel_kept;
  logic         [TRACKER_DEPTH-1:0] free_nxt;
  logic         [TRACKER_DEPTH-1:0] done_free;

  always_comb begin
    for (int e = 0; e < TRACKER_DEPTH; e++) begin
      // updates that replace the state outright
      over[e] = issue_hit[e] || alloc_hit[e] || req_hit[e] || i_go_hit[e];
      if (issue_hit[e]) begin
        if (i_issue_far) over_state[e] = ST_FILTER;
        else over_state[e] = cancel_r[e] ? ST_CANCEL_RESP : ST_LOCAL;
      end else if (alloc_hit[e]) over_state[e] = ST_LOOKUP;
      else if (req_hit[e]) over_state[e] = ST_LOCAL;
      else over_state[e] = ST_ISSUE;

      cancel_kept[e] = !alloc_hit[e] && cancel_r[e];
      if (i_mark_valid && (i_mark_entry == ENTRY_W'(e))) cancel_kept[e] = 1'b1;
      mapped_nxt[e] = alloc_hit[e] || mapped_r[e];
      for (int c = 0; c < NUM_CLEARS; c++) begin
        if (o_clear_valid[c] && (o_clear_entry[c] == ENTRY_W'(e))) mapped_nxt[e] = 1'b0;
      end

      // write data that a cancelled write will never get is replaced by poison
      // and so is write data still due when the link goes down
      base_final[e] = state_base[e];
      if ((cancel_kept[e] || i_drain) && (state_base[e] == ST_WDATA)) base_final[e] = ST_POISON;

      // a filter result never leaves an entry waiting for write data
      if (over[e]) state_nxt[e] = over_state[e];
      else if (i_fres_hit[e]) state_nxt[e] = fres_state[e];
      else state_nxt[e] = base_final[e];

      if (i_fres_hit[e]) free_nxt[e] = !over[e] && (i_fres_next == ST_FREE);
      else free_nxt[e] = !over[e] && (state_base[e] == ST_FREE);
      cancel_nxt[e] = cancel_kept[e] && !free_nxt[e];

      // free before the allocation and the lookup result
      if (i_go_hit[e] || req_hit[e]) done_free[e] = 1'b0;
      else if (i_fres_hit[e]) done_free[e] = i_fres_next == ST_FREE;
      else done_free[e] = state_base[e] == ST_FREE;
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
        look_free_r[e] <= (state_r[e] != ST_FREE) && done_free[e];
      end
      snp_data_valid_r <= i_snp_data_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_snp_data_valid) snp_data_entry_r <= i_hdat_idx;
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

  // free count, with the filter's removal added last
  logic [        2:0] free_gain;
  logic [        2:0] free_gain_base;
  logic               fres_free;
  logic [COUNT_W-1:0] free_count_base;

  assign free_gain_base = 3'(i_hrsp_upd && (i_hrsp_next == ST_FREE))
                        + 3'(i_sent_upd && (i_sent_next == ST_FREE))
                        + 3'(i_cack_upd && (i_cack_next == ST_FREE))
                        + 3'(i_fdat_upd && (i_fdat_next == ST_FREE))
                        + 3'(i_svc_ack && (i_svc_next == ST_FREE));
  assign fres_free = i_fres_valid && (i_fres_next == ST_FREE);
  assign free_gain = free_gain_base + 3'(fres_free);
  assign free_count_base = free_count_r + COUNT_W'(free_gain_base) - COUNT_W'(i_alloc_valid);

  assign o_freed_any = (free_gain_base != '0) || fres_free;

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
      free_count_r <= fres_free ? free_count_base + 1'b1 : free_count_base;
    end
  end

  // transaction fields, reset so that fault records never carry unknowns
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < TRACKER_DEPTH; e++) kind_r[e] <= KIND_READ_SHARED;
      tag_r <= '0;
      gen_r <= '0;
    end else begin
      for (int e = 0; e < TRACKER_DEPTH; e++) begin
        if (alloc_hit[e]) begin
          kind_r[e] <= op_kind(i_alloc_op);
          tag_r[e]  <= i_alloc_tag;
          gen_r[e]  <= i_alloc_gen;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < TRACKER_DEPTH; e++) begin
      if (hdat_hit[e] && i_hdat_home) home_r[e] <= i_hdat.idx;
      else if (hrsp_hit[e] && i_hrsp_home) home_r[e] <= i_hrsp.idx;
    end
  end

  // containment, registered: timers of waits for far write data, drain and occupancy
  logic                            start_valid_r;
  logic [ENTRY_W-1:0]              start_idx_r;
  logic [        1:0]              stop_valid_r;
  logic [        1:0][ENTRY_W-1:0] stop_idx_r;
  logic                            idle;
  logic                            drained_r;

  assign idle = (free_count_r == COUNT_W'(TRACKER_DEPTH)) && i_alloc_idle && i_flt_idle && i_home_idle
                && i_write_idle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_valid_r <= 1'b0;
      stop_valid_r  <= '0;
      drained_r     <= 1'b0;
    end else begin
      start_valid_r <= i_hrsp_upd && (i_hrsp_next == ST_WDATA);
      stop_valid_r  <= {i_mark_valid && (state_r[i_mark_entry] == ST_WDATA), i_ldat_upd};
      drained_r     <= i_drain && idle;
    end
  end

  always_ff @(posedge i_clk) begin
    start_idx_r <= i_hrsp_idx;
    stop_idx_r  <= {i_mark_entry, i_wdat_entry};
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
    o_state      = state_r;
    o_state_nxt  = state_nxt;
    o_kind       = kind_r;
    o_tag        = tag_r;
    o_gen        = gen_r;
    o_home       = home_r;
    o_cancel     = cancel_r;
    o_mapped     = mapped_r;
    o_free_count = free_count_r;
    o_free_vec   = free_vec;
  end

  // assertions
  logic [TRACKER_DEPTH-1:0] going_free;
  logic [TRACKER_DEPTH-1:0] alloc_vec;

  always_comb begin
    for (int e = 0; e < TRACKER_DEPTH; e++) begin
      going_free[e] = !free_vec[e] && i_freeing_vec[e];
      alloc_vec[e]  = i_alloc_valid && (i_free_idx == ENTRY_W'(e));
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
    @(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> free_vec[i_free_idx];
  endproperty

  property p_free_stays;
    @(posedge i_clk) disable iff (!i_rst_n) (free_vec & ~i_freeing_vec & ~alloc_vec) == '0;
  endproperty

  property p_free_announced;
    @(posedge i_clk) disable iff (!i_rst_n) (look_free_r & ~free_vec) == '0;
  endproperty

  property p_alloc_announced;
    @(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> !look_free_r[i_free_idx];
  endproperty

  property p_cancel_live;
    @(posedge i_clk) disable iff (!i_rst_n) (cancel_r & free_vec) == '0;
  endproperty

  property p_mapped_live;
    @(posedge i_clk) disable iff (!i_rst_n) (mapped_r & free_vec) == '0;
  endproperty

  property p_mark_not_freed;
    @(posedge i_clk) disable iff (!i_rst_n) i_mark_valid |-> (state_nxt[i_mark_entry] != ST_FREE);
  endproperty

  property p_fres_next;
    @(posedge i_clk) disable iff (!i_rst_n) i_fres_valid |-> (i_fres_next != ST_WDATA);
  endproperty

  property p_ports_apart;
    @(posedge i_clk) disable iff (!i_rst_n)
      !(i_ldat_upd && i_sent_upd && (i_wdat_entry == i_sent_idx))
      && !(i_cack_upd && i_fdat_upd && (i_cack_idx == i_fdat_idx))
      && !((i_svc_ack || i_svc_poison) && i_fdat_upd && (i_svc_idx == i_fdat_idx))
      && !(i_alloc_valid && i_hrsp_upd && (i_free_idx == i_hrsp_idx))
      && !(i_alloc_valid && i_hdat_upd && (i_free_idx == i_hdat_idx));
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
  a_fres_next :
  assert property (p_fres_next);
  a_ports_apart :
  assert property (p_ports_apart);

endmodule
