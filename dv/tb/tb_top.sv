module tb_top #(
    parameter int unsigned TRACKER_DEPTH = dcb_pkg::TRACKER_DEPTH_DEFAULT,
    parameter int unsigned FILTER_SETS = dcb_pkg::FILTER_SETS_DEFAULT,
    parameter int unsigned PA_WIDTH = dcb_pkg::PA_WIDTH_DEFAULT
);
  import dcb_pkg::*;
  import tb_pkg::*;
  import tb_link_pkg::*;
  import tb_fabric_pkg::*;
  import tb_cover_pkg::*;

  localparam int unsigned LINE_W = PA_WIDTH - 6;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  // bridge inputs
  logic                    rst_n           [2];
  logic                    req_in_valid    [2];
  logic [FAB_REQ_OP_W-1:0] req_in_opcode   [2];
  logic [    FAB_ID_W-1:0] req_in_id       [2];
  logic [      LINE_W-1:0] req_in_addr     [2];
  logic                    snp_in_valid    [2];
  logic [FAB_SNP_OP_W-1:0] snp_in_opcode   [2];
  logic [    FAB_ID_W-1:0] snp_in_id       [2];
  logic [      LINE_W-1:0] snp_in_addr     [2];
  logic                    rsp_in_valid    [2];
  logic [FAB_RSP_OP_W-1:0] rsp_in_opcode   [2];
  logic [    FAB_ID_W-1:0] rsp_in_id       [2];
  logic [    FAB_ID_W-1:0] rsp_in_idx      [2];
  logic                    dat_in_valid    [2];
  logic [    DAT_OP_W-1:0] dat_in_opcode   [2];
  logic [    FAB_ID_W-1:0] dat_in_id       [2];
  logic [    FAB_ID_W-1:0] dat_in_idx      [2];
  logic [    POISON_W-1:0] dat_in_poison   [2];
  logic [      DATA_W-1:0] dat_in_data     [2];
  logic                    req_out_ready   [2];
  logic                    snp_out_ready   [2];
  logic                    rsp_out_ready   [2];
  logic                    dat_out_ready   [2];
  logic                    flush_done      [2];
  logic                    link_rx_valid   [2];
  logic [      FLIT_W-1:0] link_rx_flit    [2];
  logic                    link_rx_err     [2];
  logic [   CRD_RET_W-1:0] link_crd_in     [2];
  logic                    link_up         [2];
  logic                    apb_psel        [2];
  logic                    apb_penable     [2];
  logic                    apb_pwrite      [2];
  logic [            11:0] apb_paddr       [2];
  logic [            31:0] apb_pwdata      [2];

  // bridge outputs
  logic                    req_in_ready    [2];
  logic                    snp_in_ready    [2];
  logic                    rsp_in_ready    [2];
  logic                    dat_in_ready    [2];
  logic                    req_out_valid   [2];
  logic [FAB_REQ_OP_W-1:0] req_out_opcode  [2];
  logic [    FAB_ID_W-1:0] req_out_id      [2];
  logic [      LINE_W-1:0] req_out_addr    [2];
  logic                    snp_out_valid   [2];
  logic [FAB_SNP_OP_W-1:0] snp_out_opcode  [2];
  logic [    FAB_ID_W-1:0] snp_out_id      [2];
  logic [      LINE_W-1:0] snp_out_addr    [2];
  logic                    rsp_out_valid   [2];
  logic [FAB_RSP_OP_W-1:0] rsp_out_opcode  [2];
  logic [    FAB_ID_W-1:0] rsp_out_id      [2];
  logic [    FAB_ID_W-1:0] rsp_out_idx     [2];
  logic                    dat_out_valid   [2];
  logic [    DAT_OP_W-1:0] dat_out_opcode  [2];
  logic [    FAB_ID_W-1:0] dat_out_id      [2];
  logic [    FAB_ID_W-1:0] dat_out_idx     [2];
  logic [    POISON_W-1:0] dat_out_poison  [2];
  logic [      DATA_W-1:0] dat_out_data    [2];
  logic                    flush_req       [2];
  logic                    link_tx_valid   [2];
  logic [      FLIT_W-1:0] link_tx_flit    [2];
  logic [   CRD_RET_W-1:0] link_crd_out    [2];
  logic                    link_en         [2];
  logic [            31:0] apb_prdata      [2];
  logic                    apb_pready      [2];
  logic                    apb_pslverr     [2];
  logic                    irq             [2];

  for (genvar s = 0; s < 2; s++) begin : g_socket
    dcb_top #(
        .TRACKER_DEPTH(TRACKER_DEPTH),
        .FILTER_SETS  (FILTER_SETS),
        .PA_WIDTH     (PA_WIDTH)
    ) u_bridge (
        .i_clk            (clk),
        .i_rst_n          (rst_n[s]),
        .i_req_in_valid   (req_in_valid[s]),
        .o_req_in_ready   (req_in_ready[s]),
        .i_req_in_opcode  (req_in_opcode[s]),
        .i_req_in_id      (req_in_id[s]),
        .i_req_in_addr    (req_in_addr[s]),
        .i_snp_in_valid   (snp_in_valid[s]),
        .o_snp_in_ready   (snp_in_ready[s]),
        .i_snp_in_opcode  (snp_in_opcode[s]),
        .i_snp_in_id      (snp_in_id[s]),
        .i_snp_in_addr    (snp_in_addr[s]),
        .i_rsp_in_valid   (rsp_in_valid[s]),
        .o_rsp_in_ready   (rsp_in_ready[s]),
        .i_rsp_in_opcode  (rsp_in_opcode[s]),
        .i_rsp_in_id      (rsp_in_id[s]),
        .i_rsp_in_idx     (rsp_in_idx[s]),
        .i_dat_in_valid   (dat_in_valid[s]),
        .o_dat_in_ready   (dat_in_ready[s]),
        .i_dat_in_opcode  (dat_in_opcode[s]),
        .i_dat_in_id      (dat_in_id[s]),
        .i_dat_in_idx     (dat_in_idx[s]),
        .i_dat_in_poison  (dat_in_poison[s]),
        .i_dat_in_data    (dat_in_data[s]),
        .o_req_out_valid  (req_out_valid[s]),
        .i_req_out_ready  (req_out_ready[s]),
        .o_req_out_opcode (req_out_opcode[s]),
        .o_req_out_id     (req_out_id[s]),
        .o_req_out_addr   (req_out_addr[s]),
        .o_snp_out_valid  (snp_out_valid[s]),
        .i_snp_out_ready  (snp_out_ready[s]),
        .o_snp_out_opcode (snp_out_opcode[s]),
        .o_snp_out_id     (snp_out_id[s]),
        .o_snp_out_addr   (snp_out_addr[s]),
        .o_rsp_out_valid  (rsp_out_valid[s]),
        .i_rsp_out_ready  (rsp_out_ready[s]),
        .o_rsp_out_opcode (rsp_out_opcode[s]),
        .o_rsp_out_id     (rsp_out_id[s]),
        .o_rsp_out_idx    (rsp_out_idx[s]),
        .o_dat_out_valid  (dat_out_valid[s]),
        .i_dat_out_ready  (dat_out_ready[s]),
        .o_dat_out_opcode (dat_out_opcode[s]),
        .o_dat_out_id     (dat_out_id[s]),
        .o_dat_out_idx    (dat_out_idx[s]),
        .o_dat_out_poison (dat_out_poison[s]),
        .o_dat_out_data   (dat_out_data[s]),
        .o_flush_req      (flush_req[s]),
        .i_flush_done     (flush_done[s]),
        .o_link_tx_valid  (link_tx_valid[s]),
        .o_link_tx_flit   (link_tx_flit[s]),
        .i_link_rx_valid  (link_rx_valid[s]),
        .i_link_rx_flit   (link_rx_flit[s]),
        .i_link_rx_err    (link_rx_err[s]),
        .o_link_crd_ret   (link_crd_out[s]),
        .i_link_crd_ret   (link_crd_in[s]),
        .i_link_up        (link_up[s]),
        .o_link_en        (link_en[s]),
        .i_apb_psel       (apb_psel[s]),
        .i_apb_penable    (apb_penable[s]),
        .i_apb_pwrite     (apb_pwrite[s]),
        .i_apb_paddr      (apb_paddr[s]),
        .i_apb_pwdata     (apb_pwdata[s]),
        .o_apb_prdata     (apb_prdata[s]),
        .o_apb_pready     (apb_pready[s]),
        .o_apb_pslverr    (apb_pslverr[s]),
        .o_irq            (irq[s])
    );
  end

  // testbench state
  tb_ref rf;
  tb_cover cov;
  bit cov_on;
  bit prev_down;
  bit prev_link_up;
  tb_link link;
  tb_socket sock[2];
  longint cycle;
  longint max_cycles;
  bit started;
  int rst_cnt[2];
  string test_name;
  int unsigned seed;
  int link_delay;

  // apb master per socket
  bit [11:0] apb_q_addr[2][$];
  bit [31:0] apb_q_data[2][$];
  bit apb_q_write[2][$];
  int apb_phase[2];
  bit [31:0] apb_last_rdata[2];
  bit apb_last_err[2];
  int apb_done[2];
  bit [31:0] apb_res_data[2][int];
  bit apb_res_err[2][int];
  int apb_res_waits[2][int];
  bit sw_link_want[2];
  int flush_wait[2];
  int flush_len[2];
  longint flush_done_at[2];
  bit prev_rst[2];
  longint release_edge[2];
  int apb_waits[2];
  int apb_last_waits[2];
  bit apb_first[2];
  longint apb_last_edge[2];
  bit last_rst_cycle[2];
  longint n_flush[2];
  bit gen_home_snoops;
  bit [31:0] cfg_timeout;
  bit [31:0] cfg_timeout_bridge[2];

  // generator state
  bit gen_on[2];
  int gen_pct;
  bit gen_local_only;
  int gen_lines;
  bit [TB_LINE_W-1:0] gen_base[2];
  int flow_on;
  int flow_depth;
  tb_line_t flow_next;
  longint win_start;
  longint win_dat;
  longint sum_out;
  longint n_out_samples;

  initial begin
    set_line_width(LINE_W);
    cycle = 0;
    started = 0;
    for (int s = 0; s < 2; s++) begin
      rst_n[s] = 1'b0;
      rst_cnt[s] = 0;
      apb_phase[s] = 0;
      apb_done[s] = 0;
      sw_link_want[s] = 0;
      flush_wait[s] = 0;
      flush_len[s] = 4;
      flush_done_at[s] = 0;
      gen_on[s] = 0;
      req_in_valid[s] = 0;
      req_in_opcode[s] = 0;
      req_in_id[s] = 0;
      req_in_addr[s] = 0;
      snp_in_valid[s] = 0;
      snp_in_opcode[s] = 0;
      snp_in_id[s] = 0;
      snp_in_addr[s] = 0;
      rsp_in_valid[s] = 0;
      rsp_in_opcode[s] = 0;
      rsp_in_id[s] = 0;
      rsp_in_idx[s] = 0;
      dat_in_valid[s] = 0;
      dat_in_opcode[s] = 0;
      dat_in_id[s] = 0;
      dat_in_idx[s] = 0;
      dat_in_poison[s] = 0;
      dat_in_data[s] = 0;
      req_out_ready[s] = 0;
      snp_out_ready[s] = 0;
      rsp_out_ready[s] = 0;
      dat_out_ready[s] = 0;
      flush_done[s] = 0;
      link_rx_valid[s] = 0;
      link_rx_flit[s] = 0;
      link_rx_err[s] = 0;
      link_crd_in[s] = 0;
      link_up[s] = 0;
      apb_psel[s] = 0;
      apb_penable[s] = 0;
      apb_pwrite[s] = 0;
      apb_paddr[s] = 0;
      apb_pwdata[s] = 0;
    end
    flow_on = 0;
    gen_home_snoops = 0;
    cfg_timeout = 0;
    cfg_timeout_bridge = '{0, 0};
    for (int s = 0; s < 2; s++) begin
      apb_waits[s] = 0;
      apb_first[s] = 0;
      n_flush[s] = 0;
    end
    gen_pct = 10;
    gen_lines = 8;
    gen_base[0] = '0;
    gen_base[1] = home_line(1, 0);
  end

  // line pools for the random generator
  function automatic tb_line_t pool_line(int h, int k);
    return gen_base[h] | tb_line_t'(k * 37 + 5);
  endfunction

  function automatic bit allowed(int s, int c, tb_line_t line, int kind);
    int other;
    if (!rf.line_free(line)) return 0;
    if (home_of(line) == s) return gen_home_snoops || !sock[s].home.bridge_holds(line);
    other = rf.state_of(s, 1 - c, line);
    if (kind == OP_RS || kind == OP_RU) begin
      if (other == ST_E || other == ST_WB) return 0;
      if (kind == OP_RU && other == ST_S) return 0;
    end
    return 1;
  endfunction

  function automatic void generate_ops(int s);
    for (int c = 0; c < 2; c++) begin
      tb_line_t line;
      int st;
      int kind;
      int r;
      tb_op op;
      if (!chance(gen_pct)) continue;
      if (sock[s].cores[c].pend_q.size() > 2) continue;
      line = pool_line(gen_local_only ? s : rnd_range(2), rnd_range(gen_lines));
      st = rf.state_of(s, c, line);
      r = rnd_range(100);
      case (st)
        ST_I: kind = (r < 55) ? OP_RS : OP_RU;
        ST_S: kind = (r < 35) ? OP_RU : (r < 65) ? OP_EV : (r < 85) ? OP_DROP : OP_RS;
        ST_E: kind = (r < 50) ? OP_STORE : (r < 80) ? OP_WB : (r < 90) ? OP_EV : OP_RS;
        default: continue;
      endcase
      if (!allowed(s, c, line, kind)) continue;
      op = new();
      op.kind = kind;
      op.line = line;
      op.value = {32'(s * 2 + c), 32'(rnd())};
      rf.lock(line);
      sock[s].cores[c].queue_op(op);
    end
  endfunction

  // closed loop of reads from socket 0 to distinct lines of socket 1
  function automatic void flow_ops();
    for (int c = 0; c < 2; c++) begin
      tb_core core = sock[0].cores[c];
      while (core.out_ops.size() + core.pend_q.size() < flow_depth / 2) begin
        tb_op op = new();
        op.kind = OP_RS;
        op.line = flow_next;
        flow_next++;
        core.queue_op(op);
      end
    end
  endfunction

  // main clock edge
  always @(posedge clk) begin
    if (started) begin
      bit next_rst[2];
      now = cycle;
      for (int s = 0; s < 2; s++) begin
        tb_socket k;
        k = sock[s];
        k.o_req_in_ready = req_in_ready[s];
        k.o_snp_in_ready = snp_in_ready[s];
        k.o_rsp_in_ready = rsp_in_ready[s];
        k.o_dat_in_ready = dat_in_ready[s];
        k.o_req_out_valid = req_out_valid[s];
        k.o_req_out_opcode = req_out_opcode[s];
        k.o_req_out_id = req_out_id[s];
        k.o_req_out_addr = req_out_addr[s];
        k.o_snp_out_valid = snp_out_valid[s];
        k.o_snp_out_opcode = snp_out_opcode[s];
        k.o_snp_out_id = snp_out_id[s];
        k.o_snp_out_addr = snp_out_addr[s];
        k.o_rsp_out_valid = rsp_out_valid[s];
        k.o_rsp_out_opcode = rsp_out_opcode[s];
        k.o_rsp_out_id = rsp_out_id[s];
        k.o_rsp_out_idx = rsp_out_idx[s];
        k.o_dat_out_valid = dat_out_valid[s];
        k.o_dat_out_opcode = dat_out_opcode[s];
        k.o_dat_out_id = dat_out_id[s];
        k.o_dat_out_idx = dat_out_idx[s];
        k.o_dat_out_poison = dat_out_poison[s];
        k.o_dat_out_data = dat_out_data[s];
        k.in_reset = !rst_n[s];
        if (rst_n[s] && !prev_rst[s]) release_edge[s] = cycle;
        if (!rst_n[s]) begin
          if (req_in_ready[s] || snp_in_ready[s] || rsp_in_ready[s] || dat_in_ready[s])
            check(0, $sformatf("s%0d a ready output is high in reset", s));
          if (link_en[s] && !prev_rst[s])
            check(0, $sformatf("s%0d link enable is high in reset", s));
        end
        prev_rst[s] = rst_n[s];
        last_rst_cycle[s] = (rst_cnt[s] == 1);
        next_rst[s] = (rst_cnt[s] == 0);
        if (rst_cnt[s] > 0) rst_cnt[s]--;
        k.reset_next = !next_rst[s];
      end

      rf.link_down = !link.up || !link_en[0] || !link_en[1];
      if (rf.link_down && !prev_down && cycle > 0) begin
        rf.start_window();
        cov.link_down();
      end
      prev_down = rf.link_down;
      link.step(link_en[0], link_en[1], link_tx_valid[0], link_tx_flit[0], link_crd_out[0],
                link_tx_valid[1], link_tx_flit[1], link_crd_out[1]);
      if (cov_on && link.up != prev_link_up)
        note(link.up ? "link up" : $sformatf("link down (link enable s0 %0d, s1 %0d)", link_en[0],
                                             link_en[1]));
      prev_link_up = link.up;

      if (cov_on) cover_step();
      for (int s = 0; s < 2; s++) begin
        sock[s].sample();
        sock[s].home.step();
      end
      for (int s = 0; s < 2; s++) if (gen_on[s]) generate_ops(s);
      if (flow_on != 0) flow_ops();
      for (int s = 0; s < 2; s++) begin
        sock[s].cores[0].step();
        sock[s].cores[1].step();
        sock[s].drive();
      end

      if (flow_on != 0) begin
        sum_out += longint'(sock[0].cores[0].out_ops.size() + sock[0].cores[1].out_ops.size());
        n_out_samples++;
      end
      if (cycle % 64 == 0) rf.check_bound();
      if (cycle % 64 == 0) rf.check_answer_bound();
      if (cycle % 4096 == 0) rf.prune();

      for (int s = 0; s < 2; s++) begin
        // apb access: setup, then access until pready
        if (apb_first[s] && last_rst_cycle[s] && apb_q_addr[s].size() > 0) begin
          // setup in the last reset cycle, access in the first cycle after it
          apb_phase[s] = 1;
        end else if (apb_first[s] && apb_phase[s] == 1 && !rst_n[s] && next_rst[s]) begin
          apb_phase[s] = 2;
          apb_first[s] = 0;
        end else if (!rst_n[s] || !next_rst[s]) begin
          apb_phase[s] = 0;
        end else if (apb_phase[s] == 2 && !apb_pready[s]) begin
          apb_waits[s]++;
        end else if (apb_phase[s] == 2 && apb_pready[s]) begin
          apb_last_rdata[s] = apb_prdata[s];
          apb_last_err[s] = apb_pslverr[s];
          apb_last_waits[s] = apb_waits[s];
          apb_last_edge[s] = cycle;
          apb_res_data[s][apb_done[s]] = apb_prdata[s];
          apb_res_err[s][apb_done[s]] = apb_pslverr[s];
          apb_res_waits[s][apb_done[s]] = apb_waits[s];
          apb_waits[s] = 0;
          apb_done[s]++;
          void'(apb_q_addr[s].pop_front());
          void'(apb_q_data[s].pop_front());
          void'(apb_q_write[s].pop_front());
          apb_phase[s] = 0;
        end else if (apb_phase[s] == 1) begin
          apb_phase[s] = 2;
        end else if (apb_phase[s] == 0 && apb_q_addr[s].size() > 0) begin
          apb_phase[s] = 1;
        end
        apb_psel[s] <= (apb_phase[s] != 0);
        apb_penable[s] <= (apb_phase[s] == 2);
        if (apb_phase[s] != 0) begin
          apb_paddr[s] <= apb_q_addr[s][0];
          apb_pwdata[s] <= apb_q_data[s][0];
          apb_pwrite[s] <= apb_q_write[s][0];
        end

        // flush of remote lines for the drain
        flush_done[s] <= 1'b0;
        if (flush_req[s] && rst_n[s]) n_flush[s]++;
        if (flush_req[s] && rst_n[s]) begin
          if (flush_wait[s] == 0) begin
            sock[s].flush_remote();
            flush_wait[s] = 1;
          end else if (flush_wait[s] == flush_len[s]) begin
            flush_done[s] <= 1'b1;
            flush_done_at[s] = cycle;
            flush_wait[s]++;
            flush_finished(s);
          end else if (flush_wait[s] < flush_len[s] + 1) begin
            flush_wait[s]++;
          end
        end else begin
          flush_wait[s] = 0;
        end
      end

      for (int s = 0; s < 2; s++) begin
        tb_socket k;
        k = sock[s];
        rst_n[s] <= next_rst[s];
        req_in_valid[s] <= k.i_req_valid;
        if (k.i_req_valid) begin
          req_in_opcode[s] <= k.i_req.op[1:0];
          req_in_id[s] <= k.i_req.id;
          req_in_addr[s] <= k.i_req.addr;
        end
        snp_in_valid[s] <= k.i_snp_valid;
        if (k.i_snp_valid) begin
          snp_in_opcode[s] <= k.i_snp.op[0];
          snp_in_id[s] <= k.i_snp.id;
          snp_in_addr[s] <= k.i_snp.addr;
        end
        rsp_in_valid[s] <= k.i_rsp_valid;
        if (k.i_rsp_valid) begin
          rsp_in_opcode[s] <= k.i_rsp.op;
          rsp_in_id[s] <= k.i_rsp.id;
          rsp_in_idx[s] <= k.i_rsp.idx;
        end
        dat_in_valid[s] <= k.i_dat_valid;
        if (k.i_dat_valid) begin
          dat_in_opcode[s] <= k.i_dat.op;
          dat_in_id[s] <= k.i_dat.id;
          dat_in_idx[s] <= k.i_dat.idx;
          dat_in_poison[s] <= k.i_dat.poison;
          dat_in_data[s] <= k.i_dat.data;
        end
        req_out_ready[s] <= k.i_req_out_ready;
        snp_out_ready[s] <= k.i_snp_out_ready;
        rsp_out_ready[s] <= k.i_rsp_out_ready;
        dat_out_ready[s] <= k.i_dat_out_ready;
        link_rx_valid[s] <= link.dir[1-s].rx_valid;
        if (link.dir[1-s].rx_valid) link_rx_flit[s] <= link.dir[1-s].rx_flit;
        link_rx_err[s] <= link.dir[1-s].rx_valid && link.dir[1-s].rx_err;
        link_crd_in[s] <= link.dir[1-s].rx_crd;
        link_up[s] <= link.up;
      end

      if (cycle >= max_cycles) begin
        check(0, $sformatf("watchdog: test still running after %0d cycles", max_cycles));
        report_state();
        finish_test();
      end
      cycle++;
    end
  end

  function automatic void report_state();
    $display("  link up %0d: s0 sent %0d headers, s1 sent %0d headers; credits granted to s0 %0d/%0d/%0d/%0d/%0d, to s1 %0d/%0d/%0d/%0d/%0d",
             link.up, link.dir[0].n_hdr, link.dir[1].n_hdr, link.dir[0].granted[0],
             link.dir[0].granted[1], link.dir[0].granted[2], link.dir[0].granted[3],
             link.dir[0].granted[4], link.dir[1].granted[0], link.dir[1].granted[1],
             link.dir[1].granted[2], link.dir[1].granted[3], link.dir[1].granted[4]);
    for (int s = 0; s < 2; s++) begin
      for (int c = 0; c < 2; c++) begin
        tb_core k = sock[s].cores[c];
        foreach (k.out_ops[t]) begin
          tb_op op = k.out_ops[t];
          $display("  open: s%0dc%0d op %0d line %0h tag %0d issued %0d accepted %0d", s, c,
                   op.kind, op.line, op.tag, op.t_issue, op.t_accept);
          break;
        end
        if (k.out_ops.size() > 0)
          $display("  s%0dc%0d has %0d open requests, %0d queued", s, c, k.out_ops.size(),
                   k.pend_q.size());
      end
      $display("  s%0d home: %0d pending, %0d busy lines", s, sock[s].home.pending.size(),
               sock[s].home.busy.size());
    end
  endfunction

  function automatic void finish_test();
    $display("%s: %0d passed, %0d failed", test_name, n_pass, n_fail);
    if (n_fail != 0) $fatal(1, "%s failed", test_name);
    $finish;
  endfunction

  // sequencer helpers, run on the falling edge
  task automatic cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // accesses complete in queue order, so each caller waits for its own slot
  task automatic apb_access(int s, bit [11:0] addr, bit [31:0] wdata, bit write,
                            output bit [31:0] data, output bit err);
    int slot;
    slot = apb_done[s] + apb_q_addr[s].size();
    apb_q_addr[s].push_back(addr);
    apb_q_data[s].push_back(wdata);
    apb_q_write[s].push_back(write);
    for (int k = 0; k < 256 && apb_done[s] <= slot; k++) @(negedge clk);
    check(apb_done[s] > slot, $sformatf("s%0d apb %s of %03h not answered", s,
                                        write ? "write" : "read", addr));
    data = 0;
    err = 0;
    if (apb_res_data[s].exists(slot)) begin
      data = apb_res_data[s][slot];
      err = apb_res_err[s][slot];
      apb_last_rdata[s] = data;
      apb_last_err[s] = err;
      apb_last_waits[s] = apb_res_waits[s][slot];
      apb_res_data[s].delete(slot);
      apb_res_err[s].delete(slot);
      apb_res_waits[s].delete(slot);
    end
  endtask

  task automatic apb_write(int s, bit [11:0] addr, bit [31:0] data);
    bit [31:0] v;
    bit err;
    apb_access(s, addr, data, 1'b1, v, err);
  endtask

  task automatic apb_read(int s, bit [11:0] addr, output bit [31:0] data, output bit err);
    apb_access(s, addr, 32'h0, 1'b0, data, err);
  endtask

  // after a drain, software waits for STATUS.QUIESCED with DRAINING low and sets CTRL.LINK_EN
  // again, because a write of 1 during the drain is ignored
  task automatic software_link(int s);
    forever begin
      bit [31:0] v;
      bit err;
      longint t0;
      @(negedge clk);
      if (!sw_link_want[s] || !rst_n[s] || link_en[s] || link.force_down) continue;
      t0 = cycle;
      v = 0;
      while (sw_link_want[s] && !link.force_down && cycle - t0 < 100000) begin
        apb_read(s, 12'h020, v, err);
        if (v[2] && !v[1]) break;
        cycles(8);
      end
      if (!sw_link_want[s] || link.force_down || !rst_n[s]) continue;
      if (!(v[2] && !v[1])) begin
        check(0, $sformatf("s%0d STATUS %08h: drain not finished after %0d cycles", s, v,
                           cycle - t0));
        sw_link_want[s] = 0;
        continue;
      end
      apb_write(s, 12'h000, 32'h1);
      cycles(2);
    end
  endtask

  // software enables the link of one socket once any drain has finished
  task automatic enable_link(int s);
    longint t0 = cycle;
    sw_link_want[s] = 1;
    while (!(link_en[s] && rst_n[s]) && cycle - t0 < 100000) @(negedge clk);
    check(link_en[s], $sformatf("s%0d link enable still low %0d cycles after software set it", s,
                                cycle - t0));
  endtask

  task automatic reset_socket(int s, int n);
    @(negedge clk);
    rst_cnt[s] = n;
    cycles(n + 1);
    enable_link(s);
  endtask

  task automatic wait_link(int settle);
    while (!link.up) @(negedge clk);
    cycles(settle);
  endtask

  function automatic bit all_idle();
    return sock[0].idle() && sock[1].idle() && sock[0].home.idle() && sock[1].home.idle();
  endfunction

  task automatic wait_idle();
    while (!all_idle()) @(negedge clk);
  endtask

  task automatic wait_idle_bounded(int n, string what);
    int k = 0;
    while (!all_idle() && k < n) begin
      @(negedge clk);
      k++;
    end
    check(all_idle(), $sformatf("%s: traffic did not drain within %0d cycles", what, n));
    if (!all_idle()) report_state();
  endtask

  function automatic tb_op new_op(int kind, tb_line_t line, bit [63:0] value);
    tb_op op = new();
    op.kind = kind;
    op.line = line;
    op.value = value;
    return op;
  endfunction

  function automatic void final_checks();
    rf.prune();
    foreach (rf.unexpected[k])
      check(rf.unexpected[k].expect_err, $sformatf(
            "s%0dc%0d op %0d on line %0h ended with an unexpected error or poison (%0d)",
            rf.unexpected[k].s, rf.unexpected[k].c, rf.unexpected[k].kind, rf.unexpected[k].line,
            rf.unexpected[k].outcome));
    foreach (rf.all_ops[k]) begin
      tb_op op = rf.all_ops[k];
      check(op.done, $sformatf("s%0dc%0d op %0d on line %0h never completed", op.s, op.c,
                               op.kind, op.line));
    end
    $display("outcomes: %0d data or completion, %0d hits, %0d error responses, %0d poisoned, %0d data checked, %0d unchecked",
             rf.n_ok, rf.n_hit, rf.n_err, rf.n_poison, rf.n_data_checked, rf.n_data_unchecked);
  endfunction

  `include "tb_tests.svh"
  `include "tb_tests_regs.svh"
  `include "tb_tests_corner.svh"
  `include "tb_race.svh"
  `include "tb_tests_mutants.svh"
  `include "tb_tests_filter.svh"
  `include "tb_tests_cover.svh"
  `include "tb_tests_late.svh"
  `include "tb_tests_meet.svh"
  `include "tb_tests_bound.svh"
  `include "tb_tests_lost.svh"
  `include "tb_tests_flit.svh"
  `include "tb_tests_snoop.svh"
  `include "tb_tests_verify.svh"
  `include "tb_tests_port.svh"
  `include "tb_tests_drain_cancel.svh"
  `include "tb_tests_burst_snoop.svh"
  `include "tb_tests_v_quiesce.svh"
  `include "tb_tests_v_cancel.svh"
  `include "tb_tests_snoop_timer.svh"
  `include "tb_tests_v_burst.svh"
  `include "tb_tests_v_outgen.svh"
  `include "tb_tests_v_credit.svh"
  `include "tb_tests_v_realloc.svh"

  initial begin
    string cases_dir;
    if (!$value$plusargs("test=%s", test_name)) test_name = "codec";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("link_delay=%d", link_delay)) link_delay = 20;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    if (!$value$plusargs("cases=%s", cases_dir)) cases_dir = "dv/tests/cases";
    gen_local_only = $test$plusargs("local_only");
    rng_seed(seed);
    n_pass = 0;
    n_fail = 0;
    n_fail_printed = 0;
    rf = new();
    begin
      bit [63:0] tl;
      if ($value$plusargs("trace_line=%h", tl)) begin
        rf.trace_on = 1;
        rf.trace_line = tb_line_t'(tl);
      end
    end
    cov = new(11);
    cov_on = 0;
    prev_down = 1;
    prev_link_up = 0;
    link = new(link_delay);
    for (int s = 0; s < 2; s++) sock[s] = new(s, rf);
    link.dir[0].trace = $test$plusargs("trace");
    link.dir[1].trace = link.dir[0].trace;
    for (int s = 0; s < 2; s++) sock[s].trace = $test$plusargs("fabric_trace");
    rf.lock_gap = 2 * link_delay + 80;
    win_dat = 0;
    sum_out = 0;
    n_out_samples = 0;
    $display("test %s seed %0d link delay %0d", test_name, seed, link_delay);
    @(negedge clk);
    rst_cnt[0] = 8;
    rst_cnt[1] = 8;
    started = 1;
    fork
      software_link(0);
      software_link(1);
    join_none
    pre_config();
    void'($value$plusargs("timeout_cfg=%h", cfg_timeout));
    if (test_name != "first_cycle" && test_name != "codec" && test_name != "regs") begin
      cycles(10);
      if (cfg_timeout != 0) begin
        apb_write(0, 12'h004, cfg_timeout);
        apb_write(1, 12'h004, cfg_timeout);
      end
      for (int s = 0; s < 2; s++) begin
        if (cfg_timeout_bridge[s] != 0) apb_write(s, 12'h004, cfg_timeout_bridge[s]);
      end
      enable_link(0);
      enable_link(1);
    end
    run_test(cases_dir);
    finish_test();
  end

endmodule
