module dcb_filter_snoop_home
  import dcb_pkg::*;
  import dcb_filter_pkg::*;
  import dcb_filter_snoop_pkg::*;
#(
    parameter int unsigned DEPTH = SNOOP_TRACKER_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,

    // entry table
    input snoop_entry_t [DEPTH-1:0] i_ent,
    input line_addr_t   [DEPTH-1:0] i_line,
    input fab_id_t      [DEPTH-1:0] i_home,
    input in_idx_t      [DEPTH-1:0] i_in_entry,

    // far snoop data taken by an entry
    input  logic       i_far_dat_take,
    input  snoop_idx_t i_far_dat_idx,
    input  logic       i_far_dat_shared,
    input  poison_t    i_far_dat_poison,
    input  line_data_t i_far_dat_line,
    output logic       o_far_dat_direct,

    // work taken from the table
    output logic       o_wb_take,
    output snoop_idx_t o_wb_idx,
    output logic       o_rsp_take,
    output snoop_idx_t o_rsp_idx,
    output logic       o_dat_take,
    output snoop_idx_t o_dat_idx,
    output logic       o_go_take,
    output snoop_idx_t o_go_idx,

    // local fabric
    output logic       o_freq_valid,
    input  logic       i_freq_ready,
    output fab_req_t   o_freq,
    output logic       o_frsp_valid,
    input  logic       i_frsp_ready,
    output fab_rsp_t   o_frsp,
    output logic       o_fdat_valid,
    input  logic       i_fdat_ready,
    output fab_dat_t   o_fdat,
    input  logic       i_hrsp_valid,
    output logic       o_hrsp_ready,
    input  fab_rsp_t   i_hrsp,
    input  logic       i_hdat_valid,
    output logic       o_hdat_ready,
    input  fab_dat_t   i_hdat,
    output logic       o_hrsp_take,
    output snoop_idx_t o_hrsp_idx,
    output logic       o_hrsp_dbid,
    output fab_id_t    o_hrsp_index,

    // inbound tracker: snoop before read finished
    output logic    o_go_valid,
    output in_idx_t o_go_entry,

    output logic o_idle
);

  localparam int unsigned FDAT_DEPTH = 2;
  localparam int unsigned FDAT_CNT_W = $clog2(FDAT_DEPTH + 1);

  // picks
  logic [DEPTH-1:0] wb_due;
  logic [DEPTH-1:0] rsp_due;
  logic [DEPTH-1:0] dat_due;
  logic [DEPTH-1:0] go_due;
  logic             wb_any;
  logic             rsp_any;
  logic             dat_any;

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      wb_due[e]  = (i_ent[e].state == ST_WB_REQ) && !i_ent[e].hold;
      rsp_due[e] = i_ent[e].state == ST_RSP_DUE;
      dat_due[e] = (i_ent[e].state == ST_DAT_DUE) || (i_ent[e].state == ST_WD_DUE);
      go_due[e]  = (i_ent[e].state == ST_GO_DUE) && !i_ent[e].hold;
    end
  end

  dcb_pick #(
      .WIDTH(DEPTH)
  ) u_pick_wb (
      .i_bits (wb_due),
      .o_valid(wb_any),
      .o_idx  (o_wb_idx)
  );

  dcb_pick #(
      .WIDTH(DEPTH)
  ) u_pick_rsp (
      .i_bits (rsp_due),
      .o_valid(rsp_any),
      .o_idx  (o_rsp_idx)
  );

  dcb_pick #(
      .WIDTH(DEPTH)
  ) u_pick_dat (
      .i_bits (dat_due),
      .o_valid(dat_any),
      .o_idx  (o_dat_idx)
  );

  dcb_pick #(
      .WIDTH(DEPTH)
  ) u_pick_go (
      .i_bits (go_due),
      .o_valid(o_go_take),
      .o_idx  (o_go_idx)
  );

  // WriteBack requests
  logic freq_room;

  assign o_wb_take = wb_any && freq_room;

  dcb_skid #(
      .WIDTH($bits(fab_req_t))
  ) u_freq_out (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(o_wb_take),
      .o_ready(freq_room),
      .i_data(fab_req_t
'{
          opcode: FREQ_WRITE_BACK,
          id: bridge_id(BID_SNP, BID_ENTRY_W'(o_wb_idx)),
          addr: i_line[o_wb_idx]
      }
      ),
      .o_valid(o_freq_valid),
      .i_ready(i_freq_ready),
      .o_data(o_freq)
  );

  // snoop responses without data
  logic frsp_room;

  assign o_rsp_take = rsp_any && frsp_room;

  dcb_skid #(
      .WIDTH($bits(fab_rsp_t))
  ) u_frsp_out (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(o_rsp_take),
      .o_ready(frsp_room),
      .i_data(fab_rsp_t
'{
          opcode: i_ent[o_rsp_idx].res_shared ? FRSP_SNP_RESP_S : FRSP_SNP_RESP_I,
          id: i_home[o_rsp_idx],
          idx: '0
      }
      ),
      .o_valid(o_frsp_valid),
      .i_ready(i_frsp_ready),
      .o_data(o_frsp)
  );

  // snoop data and WriteData through the data buffer
  logic                        fd_valid_r;
  fab_dat_t                    fd_hdr_r;
  logic                        fd_zero_r;
  logic                        fd_direct_r;
  line_data_t                  direct_line_r;
  logic                        fd_room;
  logic                        direct_take;
  logic                        fdat_full;
  logic                        fdat_empty;
  logic       [FDAT_CNT_W-1:0] fdat_count;
  logic                        dat_write;
  fab_dat_t                    dat_hdr;
  line_data_t                  buf_rd;
  snoop_idx_t                  buf_wr_idx;
  fab_dat_t                    fd_out;

  assign fd_room = (32'(fdat_count) + 32'(fd_valid_r)) < FDAT_DEPTH;
  assign o_dat_take = dat_any && fd_room;
  assign dat_write = i_ent[o_dat_idx].state == ST_WD_DUE;

  // Far data taken by a local-home snoop is loaded into the data register in the cycle it is
  // judged, unless the pick takes the register. The entry then skips ST_DAT_DUE, which saves
  // the cycles of the table update and the pick on the link data to fabric data path.
  assign direct_take = i_far_dat_take && (i_ent[i_far_dat_idx].kind == KIND_HOME) && fd_room
      && !o_dat_take;

  always_comb begin
    dat_hdr = '{
        opcode: DAT_WRITE_DATA,
        id: i_home[o_dat_idx],
        idx: '0,
        poison: i_ent[o_dat_idx].zero ? '1 : i_ent[o_dat_idx].res_poison,
        data: '0
    };
    if (!dat_write) begin
      dat_hdr.opcode = i_ent[o_dat_idx].res_shared ? DAT_SNP_DATA_S : DAT_SNP_DATA_I;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fd_valid_r  <= 1'b0;
      fd_direct_r <= 1'b0;
    end else begin
      fd_valid_r  <= o_dat_take || direct_take;
      fd_direct_r <= direct_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (direct_take) begin
      fd_hdr_r <= '{
          opcode: i_far_dat_shared ? DAT_SNP_DATA_S : DAT_SNP_DATA_I,
          id: i_home[i_far_dat_idx],
          idx: '0,
          poison: i_far_dat_poison,
          data: '0
      };
      fd_zero_r <= 1'b0;
    end else if (o_dat_take) begin
      fd_hdr_r  <= dat_hdr;
      fd_zero_r <= i_ent[o_dat_idx].zero;
    end
  end

  // loaded in every cycle, so the line needs no enable from the judgement
  always_ff @(posedge i_clk) begin
    direct_line_r <= i_far_dat_line;
  end

  assign o_far_dat_direct = fd_direct_r;

  // far data stays in the slot of the entry that took it, and a joiner reads it from there
  assign buf_wr_idx = i_far_dat_idx;

  dcb_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(DATA_W)
  ) u_buf (
      .i_clk    (i_clk),
      .i_wr_en  (i_far_dat_take),
      .i_wr_addr(buf_wr_idx),
      .i_wr_data(i_far_dat_line),
      .i_rd_en  (o_dat_take),
      .i_rd_addr(i_ent[o_dat_idx].src),
      .o_rd_data(buf_rd)
  );

  always_comb begin
    fd_out = fd_hdr_r;
    if (fd_direct_r) fd_out.data = direct_line_r;
    else if (!fd_zero_r) fd_out.data = buf_rd;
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
  logic go_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) go_valid_r <= 1'b0;
    else go_valid_r <= o_go_take;
  end

  always_ff @(posedge i_clk) begin
    if (o_go_take) o_go_entry <= i_in_entry[o_go_idx];
  end

  assign o_go_valid = go_valid_r;

  // home answers to writes
  bridge_id_t hrsp_id;

  // the home sends no data to these ids, and the fabric is trusted
  logic       unused_hdat;

  assign o_hrsp_ready = i_rst_n;
  assign o_hdat_ready = i_rst_n;
  assign unused_hdat = i_hdat_valid ^ (^i_hdat);
  assign hrsp_id = bridge_id_t'(i_hrsp.id);
  assign o_hrsp_idx = snoop_idx_t'(hrsp_id.entry);
  assign o_hrsp_take  = i_hrsp_valid && (hrsp_id.unit == BID_SNP) && (32'(hrsp_id.entry) < DEPTH)
                        && (i_ent[o_hrsp_idx].state == ST_WB_WAIT)
                        && ((i_hrsp.opcode == FRSP_COMP) || (i_hrsp.opcode == FRSP_COMP_DBID));

  assign o_hrsp_dbid = i_hrsp.opcode == FRSP_COMP_DBID;
  assign o_hrsp_index = i_hrsp.idx;

  assign o_idle = !o_freq_valid && !o_frsp_valid && !fd_valid_r && fdat_empty && !go_valid_r;

  // assertions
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

  property p_fdat_room;
    @(posedge i_clk) disable iff (!i_rst_n) fd_valid_r |-> !fdat_full;
  endproperty

  a_freq_stable :
  assert property (p_freq_stable);
  a_frsp_stable :
  assert property (p_frsp_stable);
  a_fdat_room :
  assert property (p_fdat_room);

  // a local-home snoop in flight answers from its own slot and has no zero line
  a_direct_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    direct_take |-> (i_ent[i_far_dat_idx].src == i_far_dat_idx) && !i_ent[i_far_dat_idx].zero);

endmodule
