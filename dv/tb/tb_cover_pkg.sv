package tb_cover_pkg;
  import tb_pkg::*;

  // rows of the conflict table, as seen at the ports and on the link
  localparam int ROW_LOCAL_WAITS = 0;
  localparam int ROW_LOCAL_EVICT = 1;
  localparam int ROW_FAR_REQ_WAITS = 2;
  localparam int ROW_TAG_OTHER_GEN = 3;
  localparam int ROW_TAG_SAME_GEN = 4;
  localparam int ROW_WAYS_PINNED = 5;
  localparam int ROW_FAR_SNP_WAITS = 6;
  localparam int ROW_FAR_SNP_PROCEEDS = 7;
  localparam int ROW_FAR_SNP_DEFERRED = 8;
  localparam int ROW_HOME_SNP_PROCEEDS = 9;
  localparam int ROW_HOME_SNP_DEFERRED = 10;
  localparam int ROW_HOME_SNP_JOINS = 11;
  localparam int ROW_HOME_SNP_WAITS = 12;
  localparam int ROW_BACKINV_WAITS = 13;
  localparam int NUM_ROWS = 14;
  localparam int FILTER_WAYS_TB = 16;

  // outbound entry states
  localparam int OS_ACCEPTED = 0, OS_SENT = 1, OS_ARRIVED = 2, OS_COMPACK = 3, OS_WRITE = 4;

  // snoop-tracker entry kinds
  localparam int SK_HOME = 0, SK_BEFORE_READ = 1, SK_BACKINV = 2;

  function automatic string row_name(int r);
    case (r)
      ROW_LOCAL_WAITS: return "local ReadShared/ReadUnique/WriteBack finds outbound or CompAck entry, waits";
      ROW_LOCAL_EVICT: return "local Evict finds a live transaction, answered Comp at once";
      ROW_FAR_REQ_WAITS: return "far request finds far-request or snoop-tracker entry, waits";
      ROW_TAG_OTHER_GEN: return "far request or snoop finds its tag live under another generation";
      ROW_TAG_SAME_GEN: return "far request or snoop finds its tag live under the same generation";
      ROW_WAYS_PINNED: return "far request finds every way of its set pinned, waits";
      ROW_FAR_SNP_WAITS: return "far snoop finds far-snoop entry, waits";
      ROW_FAR_SNP_PROCEEDS: return "far snoop finds outbound entry not sent or unanswered, proceeds";
      ROW_FAR_SNP_DEFERRED: return "far snoop finds response arrived or CompAck entry, deferred";
      ROW_HOME_SNP_PROCEEDS: return "local-home snoop finds far request not answered by the home, proceeds";
      ROW_HOME_SNP_DEFERRED: return "local-home snoop finds far request answered by the home, deferred";
      ROW_HOME_SNP_JOINS: return "local-home snoop finds back-invalidation or snoop before read, joins";
      ROW_HOME_SNP_WAITS: return "local-home snoop finds other snoop-tracker entry, waits";
      default: return "back-invalidation finds far-request entry, waits";
    endcase
  endfunction

  class cv_entry;
    tb_line_t line;
    int state;
    int kind;
    bit [2:0] fop;
    bit [9:0] id;
    bit [9:0] ack_id;
    bit [9:0] bid;
    bit [7:0] tag;
    bit [2:0] gen;
    bit issued;
    bit answered;
    bit responded;
    bit has_data;
    bit dbid;
    longint t;
  endclass

  // what one bridge holds, reconstructed from its ports and the link
  class cv_bridge;
    cv_entry outbound[$];
    cv_entry far_req[$];
    cv_entry far_snp[$];
    cv_entry snoop[$];
    cv_entry home_snp[$];
    bit wb_taken[tb_line_t];
  endclass

  class tb_cover;
    cv_bridge br[2];
    longint rows[NUM_ROWS];
    longint rows_bridge[2][NUM_ROWS];
    int set_bits;
    longint n_floor[2][TB_NUM_TYPES];
    bit at_floor[2][TB_NUM_TYPES];
    longint n_ops;
    bit trace_on;
    tb_line_t trace_line;
    bit show_rows;

    function new(int set_bits);
      this.set_bits = set_bits;
      for (int b = 0; b < 2; b++) begin
        br[b] = new();
        for (int t = 0; t < TB_NUM_TYPES; t++) begin
          n_floor[b][t] = 0;
          at_floor[b][t] = 0;
        end
        for (int r = 0; r < NUM_ROWS; r++) rows_bridge[b][r] = 0;
      end
      for (int r = 0; r < NUM_ROWS; r++) rows[r] = 0;
      n_ops = 0;
      trace_on = 0;
      show_rows = 0;
    endfunction

    // line of a link message, by address or by the tag of a tracked entry
    function tb_line_t line_of(int b, tb_msg m);
      cv_bridge x = br[b];
      int k;
      if (!m.is_dat && m.op[4:3] != 2'd2) return m.addr;
      k = find_tag(x.outbound, m.tag, m.gen);
      if (k >= 0) return x.outbound[k].line;
      k = find_tag(x.far_req, m.tag, m.gen);
      if (k >= 0) return x.far_req[k].line;
      k = find_tag(x.far_snp, m.tag, m.gen);
      if (k >= 0) return x.far_snp[k].line;
      k = find_tag(x.snoop, m.tag, m.gen);
      if (k >= 0) return x.snoop[k].line;
      return '1;
    endfunction

    function void trace(int b, tb_msg m, string dir);
      if (trace_on && line_of(b, m) == trace_line)
        $display("[%0d] line %0h: bridge %0d link %s %s", now, trace_line, b, dir, m.str());
    endfunction

    // the drain ends every transaction of both bridges
    function void link_down();
      for (int b = 0; b < 2; b++) br[b] = new();
    endfunction

    // a far WriteBack that went to the local home was taken as held E, and its line left the
    // filter when it ended
    function void far_req_end(int b, int k);
      cv_bridge x = br[b];
      x.wb_taken[x.far_req[k].line] = (x.far_req[k].fop == 3'(F_WB)) && (x.far_req[k].bid != 0);
      x.far_req.delete(k);
    endfunction

    function void hit(int b, int r, tb_line_t line);
      rows[r]++;
      rows_bridge[b][r]++;
      if (show_rows && rows[r] <= 20)
        $display("[%0d] cover row %0d at bridge %0d, line %0h", now, r + 1, b, line);
    endfunction

    function longint races();
      longint n = 0;
      for (int r = 0; r < NUM_ROWS; r++) n += rows[r];
      return n;
    endfunction

    function bit [TB_LINE_W-1:0] set_of(tb_line_t line);
      return line & ((tb_line_t'(1) << set_bits) - 1);
    endfunction

    function automatic int find(cv_entry q[$], tb_line_t line);
      foreach (q[k]) if (q[k].line == line) return k;
      return -1;
    endfunction

    function automatic int find_tag(cv_entry q[$], bit [7:0] tag, bit [2:0] gen);
      foreach (q[k]) if (q[k].issued && q[k].tag == tag && q[k].gen == gen) return k;
      return -1;
    endfunction

    // message that left bridge b on the link
    function void departed(int b, tb_msg m);
      cv_bridge x = br[b];
      int k;
      trace(b, m, "sends");
      if (m.is_dat) begin
        case (m.op[2:0])
          D_COMPDATA_S, D_COMPDATA_E: begin
            k = find_tag(x.far_req, m.tag, m.gen);
            if (k >= 0) far_req_end(b, k);
          end
          D_WRITEDATA, D_WRITEDATACANCEL: begin
            k = find_tag(x.outbound, m.tag, m.gen);
            if (k >= 0) x.outbound.delete(k);
          end
          default: begin
            k = find_tag(x.far_snp, m.tag, m.gen);
            if (k >= 0) x.far_snp.delete(k);
          end
        endcase
        return;
      end
      case (m.op)
        L_RS, L_RU, L_WB: begin
          bit [2:0] fop = (m.op == L_RS) ? 3'(F_RS) : (m.op == L_RU) ? 3'(F_RU) : 3'(F_WB);
          foreach (x.outbound[i]) begin
            if (x.outbound[i].state == OS_ACCEPTED && x.outbound[i].line == m.addr &&
                x.outbound[i].fop == fop) begin
              x.outbound[i].state = OS_SENT;
              x.outbound[i].issued = 1;
              x.outbound[i].tag = m.tag;
              x.outbound[i].gen = m.gen;
              break;
            end
          end
        end
        L_SNPS, L_SNPU: begin
          cv_entry e = new();
          e.line = m.addr;
          e.tag = m.tag;
          e.gen = m.gen;
          e.issued = 1;
          e.t = now;
          k = -1;
          foreach (x.snoop[i])
            if (x.snoop[i].line == m.addr && x.snoop[i].tag == m.tag && !x.snoop[i].responded)
              k = i;
          // a snoop sent again under a new generation keeps the kind of its entry
          if (k >= 0) e.kind = x.snoop[k].kind;
          else if (find(x.home_snp, m.addr) >= 0 && find(x.snoop, m.addr) < 0) e.kind = SK_HOME;
          else if (find(x.far_req, m.addr) >= 0) e.kind = SK_BEFORE_READ;
          else begin
            // no far request of the line arrived since the taken WriteBack, so this
            // back-invalidation was chosen while that WriteBack was live and waited for it
            e.kind = SK_BACKINV;
            if (x.wb_taken.exists(m.addr) && x.wb_taken[m.addr])
              hit(b, ROW_BACKINV_WAITS, m.addr);
            x.wb_taken.delete(m.addr);
          end
          x.snoop.push_back(e);
        end
        L_SNPRESP_I, L_SNPRESP_S: begin
          k = find_tag(x.far_snp, m.tag, m.gen);
          if (k >= 0) x.far_snp.delete(k);
        end
        L_COMP, L_ERR: begin
          k = find_tag(x.far_req, m.tag, m.gen);
          if (k >= 0) far_req_end(b, k);
        end

        // a cancelled far transaction sends no answer of its own
        L_CANCELACK: begin
          k = find_tag(x.far_req, m.tag, m.gen);
          if (k >= 0) far_req_end(b, k);
        end
        L_SNPCANCELACK: begin
          k = find_tag(x.far_snp, m.tag, m.gen);
          if (k >= 0) x.far_snp.delete(k);
        end
        default: ;
      endcase
    endfunction

    // message that reached bridge b from the link
    function void arrived(int b, tb_msg m);
      cv_bridge x = br[b];
      int k;
      trace(b, m, "receives");
      if (m.is_dat) begin
        case (m.op[2:0])
          D_COMPDATA_S, D_COMPDATA_E: begin
            k = find_tag(x.outbound, m.tag, m.gen);
            if (k >= 0 && x.outbound[k].state == OS_SENT) x.outbound[k].state = OS_ARRIVED;
          end
          // far WriteData or WriteDataCancel: its entry lives until the local home takes it
          D_WRITEDATA, D_WRITEDATACANCEL: ;
          default: begin
            k = find_tag(x.snoop, m.tag, m.gen);
            if (k >= 0) begin
              x.snoop[k].responded = 1;
              x.snoop[k].has_data = 1;
              x.snoop[k].t = now;
            end
          end
        endcase
        return;
      end
      case (m.op)
        L_RS, L_RU, L_WB: begin
          cv_entry e = new();
          bit [TB_LINE_W-1:0] set = set_of(m.addr);
          bit pinned[tb_line_t];
          if (find(x.far_req, m.addr) >= 0 || find(x.snoop, m.addr) >= 0)
            hit(b, ROW_FAR_REQ_WAITS, m.addr);
          foreach (x.far_req[i])
            if (x.far_req[i].tag == m.tag && x.far_req[i].gen != m.gen)
              hit(b, ROW_TAG_OTHER_GEN, m.addr);
            else if (x.far_req[i].tag == m.tag) hit(b, ROW_TAG_SAME_GEN, m.addr);
          foreach (x.far_req[i])
            if (x.far_req[i].line != m.addr && set_of(x.far_req[i].line) == set)
              pinned[x.far_req[i].line] = 1;
          foreach (x.snoop[i])
            if (x.snoop[i].line != m.addr && set_of(x.snoop[i].line) == set)
              pinned[x.snoop[i].line] = 1;
          if (pinned.size() >= FILTER_WAYS_TB) hit(b, ROW_WAYS_PINNED, m.addr);
          x.wb_taken.delete(m.addr);
          e.line = m.addr;
          e.fop = (m.op == L_RS) ? 3'(F_RS) : (m.op == L_RU) ? 3'(F_RU) : 3'(F_WB);
          e.tag = m.tag;
          e.gen = m.gen;
          e.issued = 1;
          e.t = now;
          x.far_req.push_back(e);
        end
        L_SNPS, L_SNPU: begin
          cv_entry e = new();
          bit deferred = 0;
          bit proceeds = 0;
          if (find(x.far_snp, m.addr) >= 0) hit(b, ROW_FAR_SNP_WAITS, m.addr);
          foreach (x.far_snp[i])
            if (x.far_snp[i].tag == m.tag && x.far_snp[i].gen != m.gen)
              hit(b, ROW_TAG_OTHER_GEN, m.addr);
            else if (x.far_snp[i].tag == m.tag) hit(b, ROW_TAG_SAME_GEN, m.addr);
          foreach (x.outbound[i]) begin
            if (x.outbound[i].line != m.addr) continue;
            if (x.outbound[i].state == OS_ACCEPTED || x.outbound[i].state == OS_SENT) proceeds = 1;
            else deferred = 1;
          end
          if (deferred) hit(b, ROW_FAR_SNP_DEFERRED, m.addr);
          else if (proceeds) hit(b, ROW_FAR_SNP_PROCEEDS, m.addr);
          e.line = m.addr;
          e.tag = m.tag;
          e.gen = m.gen;
          e.issued = 1;
          e.t = now;
          x.far_snp.push_back(e);
        end
        L_COMP, L_COMPDBID, L_ERR: begin
          k = find_tag(x.outbound, m.tag, m.gen);
          if (k >= 0 && x.outbound[k].state == OS_SENT) x.outbound[k].state = OS_ARRIVED;
        end
        L_SNPRESP_I, L_SNPRESP_S: begin
          k = find_tag(x.snoop, m.tag, m.gen);
          if (k >= 0) x.snoop.delete(k);
        end
        default: ;
      endcase
    endfunction

    // fabric handshakes of bridge b in one cycle
    function void req_in(int b, bit [1:0] op, bit [9:0] id, tb_line_t line);
      cv_bridge x = br[b];
      n_ops++;
      if (op == F_EV) begin
        if (find(x.outbound, line) >= 0 || find(x.far_snp, line) >= 0)
          hit(b, ROW_LOCAL_EVICT, line);
        return;
      end
      begin
        cv_entry e = new();
        if (find(x.outbound, line) >= 0) hit(b, ROW_LOCAL_WAITS, line);
        e.line = line;
        e.fop = 3'(op);
        e.id = id;
        e.state = OS_ACCEPTED;
        e.t = now;
        x.outbound.push_back(e);
      end
    endfunction

    function void snp_in(int b, bit [9:0] id, tb_line_t line);
      cv_bridge x = br[b];
      cv_entry e = new();
      int k = find(x.snoop, line);
      if (k >= 0 && x.snoop[k].kind != SK_HOME) hit(b, ROW_HOME_SNP_JOINS, line);
      else if (k >= 0) hit(b, ROW_HOME_SNP_WAITS, line);
      else begin
        int f = find(x.far_req, line);
        if (f >= 0 && x.far_req[f].answered) hit(b, ROW_HOME_SNP_DEFERRED, line);
        else if (f >= 0) hit(b, ROW_HOME_SNP_PROCEEDS, line);
      end
      e.line = line;
      e.id = id;
      e.t = now;
      x.home_snp.push_back(e);
    endfunction

    function void req_out(int b, bit [1:0] op, bit [9:0] id, tb_line_t line);
      cv_bridge x = br[b];
      if (id[9:8] == 2'd2) begin
        foreach (x.far_req[i])
          if (x.far_req[i].line == line && x.far_req[i].bid == 0 && !x.far_req[i].answered) begin
            x.far_req[i].bid = id;
            break;
          end
      end else if (id[9:8] == 2'd3) begin
        foreach (x.snoop[i])
          if (x.snoop[i].line == line) x.snoop[i].bid = id;
      end
    endfunction

    // answer of the local home to the bridge, by bridge id
    function void home_answer(int b, bit [9:0] id, bit [9:0] idx, bit dbid);
      cv_bridge x = br[b];
      if (id[9:8] == 2'd2) begin
        foreach (x.far_req[i])
          if (x.far_req[i].bid == id) begin
            x.far_req[i].answered = 1;
            x.far_req[i].dbid = dbid;
            x.far_req[i].ack_id = idx;
          end
      end else if (id[9:8] == 2'd3) begin
        foreach (x.snoop[i])
          if (x.snoop[i].bid == id && x.snoop[i].responded) begin
            if (dbid) begin
              x.snoop[i].answered = 1;
              x.snoop[i].ack_id = idx;
            end else begin
              x.snoop.delete(i);
            end
            break;
          end
      end
    endfunction

    // a joined snoop-tracker entry ends with the answer to the local home
    function void home_snoop_done(int b, int i);
      cv_bridge x = br[b];
      tb_line_t line = x.home_snp[i].line;
      x.home_snp.delete(i);
      foreach (x.snoop[k])
        if (x.snoop[k].line == line && x.snoop[k].responded) begin
          x.snoop.delete(k);
          break;
        end
    endfunction

    function void rsp_out(int b, bit [2:0] op, bit [9:0] id);
      cv_bridge x = br[b];
      case (op)
        R_SNPRESP_I, R_SNPRESP_S: begin
          foreach (x.home_snp[i])
            if (x.home_snp[i].id == id) begin
              home_snoop_done(b, i);
              break;
            end
        end
        R_COMP, R_ERR: begin
          foreach (x.outbound[i])
            if (x.outbound[i].id == id && x.outbound[i].state != OS_COMPACK) begin
              x.outbound.delete(i);
              break;
            end
        end
        R_COMPDBID: begin
          foreach (x.outbound[i])
            if (x.outbound[i].id == id && x.outbound[i].state != OS_COMPACK) begin
              x.outbound[i].state = OS_WRITE;
              break;
            end
        end
        default: ;
      endcase
    endfunction

    function void dat_out(int b, bit [2:0] op, bit [9:0] id, bit [9:0] idx);
      cv_bridge x = br[b];
      case (op)
        D_COMPDATA_S, D_COMPDATA_E: begin
          foreach (x.outbound[i])
            if (x.outbound[i].id == id && x.outbound[i].state != OS_COMPACK) begin
              x.outbound[i].state = OS_COMPACK;
              x.outbound[i].ack_id = idx;
              break;
            end
        end
        D_SNPDATA_I, D_SNPDATA_S: begin
          foreach (x.home_snp[i])
            if (x.home_snp[i].id == id) begin
              home_snoop_done(b, i);
              break;
            end
        end
        D_WRITEDATA, D_WRITEDATACANCEL: begin
          foreach (x.far_req[i])
            if (x.far_req[i].dbid && x.far_req[i].ack_id == id) begin
              far_req_end(b, i);
              return;
            end
          foreach (x.snoop[i])
            if (x.snoop[i].answered && x.snoop[i].ack_id == id) begin
              x.snoop.delete(i);
              break;
            end
        end
        default: ;
      endcase
    endfunction

    function void rsp_in(int b, bit [2:0] op, bit [9:0] id, bit [9:0] idx);
      cv_bridge x = br[b];
      if (op == R_COMPACK) begin
        foreach (x.outbound[i])
          if (x.outbound[i].state == OS_COMPACK && x.outbound[i].ack_id == id) begin
            x.outbound.delete(i);
            break;
          end
      end else begin
        home_answer(b, id, idx, op == R_COMPDBID);
      end
    endfunction

    function void dat_in(int b, bit [2:0] op, bit [9:0] id);
      if (op == D_COMPDATA_S || op == D_COMPDATA_E) home_answer(b, id, 0, 0);
    endfunction

    // a snoop-tracker entry answered without data has nothing to write
    function void tidy(int b);
      cv_bridge x = br[b];
      cv_entry keep[$];
      foreach (x.snoop[i])
        if (!(x.snoop[i].responded && now - x.snoop[i].t > 2000)) keep.push_back(x.snoop[i]);
      x.snoop = keep;
    endfunction

    // class floor or pool of the far bridge used up, as its sender's credits show
    function void credits(int b, int t, int room, int granted, int size);
      bit now_at = (granted >= size) && (room == 0);
      if (now_at && !at_floor[b][t]) n_floor[b][t]++;
      at_floor[b][t] = now_at;
    endfunction

    function void print();
      $display("cover: conflict outcomes seen at the ports and on the link (bridge 0, bridge 1)");
      for (int r = 0; r < NUM_ROWS; r++)
        $display("  cover row %2d %8d (%0d, %0d) %s", r + 1, rows[r], rows_bridge[0][r],
                 rows_bridge[1][r], row_name(r));
      $display("cover: pools used up to their floor (times entered, towards bridge 0, bridge 1)");
      for (int t = 0; t < TB_NUM_TYPES; t++)
        $display("  cover pool %-6s %0d, %0d", type_name(t), n_floor[1][t], n_floor[0][t]);
    endfunction
  endclass

endpackage
