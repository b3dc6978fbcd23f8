module dcb_link_rx_dat_pool
  import dcb_pkg::*;
#(
    parameter  int unsigned DEPTH      = DAT_POOL_DEPTH,
    localparam int unsigned IDX_W      = $clog2(DEPTH),
    localparam int unsigned KIDX_W     = 5,
    localparam int unsigned LINE_IDX_W = 3,
    localparam int unsigned OUT_DEPTH  = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_up,
    input logic i_open,

    // compact groups of a header flit
    input  logic                                 i_hdr_valid,
    input  logic                                 i_new_burst,
    input  logic                                 i_cut,
    input  logic [NUM_SLOTS-1:0]                 i_grp_kept,
    input  logic [NUM_SLOTS-1:0][LINE_IDX_W-1:0] i_grp_count,
    output logic [NUM_SLOTS-1:0]                 o_grp_overrun,

    // data flit of a kept line
    input  logic                    i_dline_valid,
    input  logic       [KIDX_W-1:0] i_dline_kidx,
    input  dat_hdr_t                i_dline_hdr,
    input  flit_num_t               i_dline_flit_num,
    input  line_data_t              i_dline_data,
    output logic                    o_dline_mark,
    output logic       [KIDX_W-1:0] o_admitted,

    // line of a burst cut short
    input logic                   i_fline_valid,
    input logic      [KIDX_W-1:0] i_fline_kidx,
    input dat_hdr_t               i_fline_hdr,
    input flit_num_t              i_fline_flit_num,

    // accounting
    output logic      [KIDX_W-1:0] o_parsed,
    output logic      [KIDX_W-1:0] o_release,
    output pool_cnt_t              o_free,
    output logic                   o_empty,

    // consumers
    output logic    o_dat_out_valid,
    input  logic    i_dat_out_ready,
    output rx_dat_t o_dat_out,
    output logic    o_dat_in_valid,
    input  logic    i_dat_in_ready,
    output rx_dat_t o_dat_in,
    output logic    o_dat_snp_valid,
    input  logic    i_dat_snp_ready,
    output rx_dat_t o_dat_snp
);

  typedef struct packed {
    dat_hdr_t  hdr;
    flit_num_t flit_num;
    logic      zero;
  } meta_t;

  // admission of the kept lines of a new burst
  pool_cnt_t              free_r;
  logic      [KIDX_W-1:0] burst_admit_r;
  logic      [KIDX_W-1:0] burst_done_r;
  logic      [KIDX_W-1:0] flush_admit_r;
  logic      [KIDX_W-1:0] flush_done_r;
  logic      [KIDX_W-1:0] kept_count;
  logic      [KIDX_W-1:0] admit_count;

  always_comb begin
    logic [KIDX_W-1:0] start;
    start = '0;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      if (i_grp_kept[i]) start = start + KIDX_W'(i_grp_count[i]);
    end
    kept_count = i_hdr_valid ? start : '0;
    if (!i_open) admit_count = '0;
    else if (POOL_CNT_W'(kept_count) <= free_r) admit_count = kept_count;
    else admit_count = KIDX_W'(free_r);
    start = '0;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      o_grp_overrun[i] = 1'b0;
      if (i_grp_kept[i]) begin
        start = start + KIDX_W'(i_grp_count[i]);
        o_grp_overrun[i] = i_hdr_valid && (start > admit_count);
      end
    end
  end

  assign o_parsed = kept_count;

  // lines that enter the pool
  logic              data_push;
  logic              flush_push;
  logic [KIDX_W-1:0] flush_done;
  logic [KIDX_W-1:0] abandon;

  assign data_push = i_dline_valid && (i_dline_kidx < burst_admit_r);
  assign flush_push = i_fline_valid && (i_fline_kidx < flush_admit_r);
  assign flush_done = i_fline_valid ? i_fline_kidx + 1'b1 : flush_done_r;
  assign abandon = (i_cut && (flush_admit_r > flush_done)) ? flush_admit_r - flush_done : '0;
  assign o_admitted = admit_count;
  assign o_dline_mark = data_push
      && ((i_dline_hdr.opcode == DAT_COMP_DATA_S) || (i_dline_hdr.opcode == DAT_COMP_DATA_E));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_up) begin
      burst_admit_r <= '0;
      burst_done_r  <= '0;
      flush_admit_r <= '0;
      flush_done_r  <= '0;
    end else begin
      if (i_dline_valid) burst_done_r <= i_dline_kidx + 1'b1;
      if (i_new_burst) begin
        burst_admit_r <= admit_count;
        burst_done_r  <= '0;
      end
      flush_done_r <= flush_done;
      if (i_cut) begin
        flush_admit_r <= burst_admit_r;
        flush_done_r  <= burst_done_r;
      end
    end
  end

  // ring of lines, oldest at the read pointer
  logic       [                IDX_W:0] wr_ptr_r;
  logic       [                IDX_W:0] rd_ptr_r;
  meta_t                                meta_r      [DEPTH];
  logic                                 ring_empty;
  logic                                 init;
  logic                                 inflight_r;
  meta_t                                rd_meta_r;
  line_data_t                           rd_data;

  logic       [$clog2(OUT_DEPTH+1)-1:0] out_count_r;
  logic                                 out_rd_r;
  logic                                 out_wr_r;
  rx_dat_t    [          OUT_DEPTH-1:0] out_r;
  logic                                 out_pop;
  logic                                 out_room;
  logic                                 bypass;
  logic                                 rd_issue;
  logic       [              IDX_W-1:0] data_addr;

  assign ring_empty = (wr_ptr_r == rd_ptr_r);
  assign out_room = (32'(out_count_r) - 32'(out_pop) + 32'(inflight_r)) < OUT_DEPTH;
  assign bypass = i_link_up && ring_empty && !inflight_r && (data_push != flush_push) && out_room;
  assign rd_issue = i_link_up && !ring_empty && out_room;
  assign data_addr = IDX_W'(wr_ptr_r) + IDX_W'(flush_push);
  assign init = !i_link_up && (out_count_r == '0) && !inflight_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || init) begin
      wr_ptr_r   <= '0;
      rd_ptr_r   <= '0;
      inflight_r <= 1'b0;
    end else begin
      if (!bypass) wr_ptr_r <= wr_ptr_r + (IDX_W + 1)'(data_push) + (IDX_W + 1)'(flush_push);
      if (rd_issue) rd_ptr_r <= rd_ptr_r + 1'b1;
      inflight_r <= rd_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!bypass && flush_push) begin
      meta_r[IDX_W'(wr_ptr_r)] <= '{hdr: i_fline_hdr, flit_num: i_fline_flit_num, zero: 1'b1};
    end
    if (!bypass && data_push) begin
      meta_r[data_addr] <= '{hdr: i_dline_hdr, flit_num: i_dline_flit_num, zero: 1'b0};
    end
    if (rd_issue) rd_meta_r <= meta_r[IDX_W'(rd_ptr_r)];
  end

  dcb_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(DATA_W)
  ) u_data_ram (
      .i_clk    (i_clk),
      .i_wr_en  (data_push && !bypass),
      .i_wr_addr(data_addr),
      .i_wr_data(i_dline_data),
      .i_rd_en  (rd_issue),
      .i_rd_addr(IDX_W'(rd_ptr_r)),
      .o_rd_data(rd_data)
  );

  // output queue
  logic    out_push;
  rx_dat_t out_push_data;
  rx_dat_t out_head;
  logic    out_valid;

  always_comb begin
    out_push = inflight_r || bypass;
    if (inflight_r) begin
      out_push_data = '{
          hdr: rd_meta_r.hdr,
          flit_num: rd_meta_r.flit_num,
          data: rd_meta_r.zero ? '0 : rd_data
      };
    end else if (flush_push) begin
      out_push_data = '{hdr: i_fline_hdr, flit_num: i_fline_flit_num, data: '0};
    end else begin
      out_push_data = '{hdr: i_dline_hdr, flit_num: i_dline_flit_num, data: i_dline_data};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_count_r <= '0;
      out_rd_r    <= 1'b0;
      out_wr_r    <= 1'b0;
    end else begin
      out_count_r <= out_count_r + out_push - out_pop;
      if (out_push) out_wr_r <= !out_wr_r;
      if (out_pop) out_rd_r <= !out_rd_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_push) out_r[out_wr_r] <= out_push_data;
  end

  assign out_valid = (out_count_r != '0);
  assign out_head  = out_r[out_rd_r];

  // consumers by opcode, the head blocks
  logic to_out;
  logic to_in;

  assign to_out = (out_head.hdr.opcode == DAT_COMP_DATA_S) || (out_head.hdr.opcode == DAT_COMP_DATA_E);
  assign to_in = (out_head.hdr.opcode == DAT_WRITE_DATA);

  assign o_dat_out_valid = out_valid && to_out;
  assign o_dat_in_valid = out_valid && to_in;
  assign o_dat_snp_valid = out_valid && !to_out && !to_in;
  assign o_dat_out = out_head;
  assign o_dat_in = out_head;
  assign o_dat_snp = out_head;
  assign out_pop = (o_dat_out_valid && i_dat_out_ready) || (o_dat_in_valid && i_dat_in_ready)
      || (o_dat_snp_valid && i_dat_snp_ready);

  // room and credits
  assign o_release = KIDX_W'(out_pop) + abandon;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || init) begin
      free_r <= POOL_CNT_W'(DEPTH);
    end else begin
      free_r <= free_r + POOL_CNT_W'(o_release) - POOL_CNT_W'(admit_count);
    end
  end

  assign o_free  = free_r;
  assign o_empty = (free_r == POOL_CNT_W'(DEPTH)) && !out_valid;

  // assertions
  property p_out_stable;
    @(posedge i_clk) disable iff (!i_rst_n) out_valid && !out_pop |=> out_valid && $stable(
        out_head
    );
  endproperty

  property p_out_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(out_count_r) <= OUT_DEPTH;
  endproperty

  logic [IDX_W:0] ring_count;

  assign ring_count = wr_ptr_r - rd_ptr_r;

  property p_ring_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(ring_count) <= DEPTH;
  endproperty

  property p_free_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(free_r) <= DEPTH;
  endproperty

  property p_lanes_in_order;
    @(posedge i_clk) disable iff (!i_rst_n) i_hdr_valid |-> !i_dline_valid;
  endproperty

  a_out_stable :
  assert property (p_out_stable);
  a_out_no_overflow :
  assert property (p_out_no_overflow);
  a_ring_no_overflow :
  assert property (p_ring_no_overflow);
  a_free_in_range :
  assert property (p_free_in_range);
  a_lanes_in_order :
  assert property (p_lanes_in_order);

endmodule
