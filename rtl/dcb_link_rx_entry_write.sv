module dcb_link_rx_entry_write #(
    parameter  int unsigned DEPTH = 128,
    parameter  int unsigned PORTS = 4,
    parameter  int unsigned WIDTH = 8,
    localparam int unsigned IDX_W = $clog2(DEPTH),
    localparam int unsigned HIT_W = $clog2(PORTS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [PORTS-1:0]            i_valid,
    input logic [PORTS-1:0][IDX_W-1:0] i_idx,
    input logic [PORTS-1:0][WIDTH-1:0] i_data,

    output logic [DEPTH-1:0]            o_en,
    output logic [DEPTH-1:0][WIDTH-1:0] o_data
);

  // The ports always name distinct entries, so each entry ors in the data of the
  // port that names it instead of choosing by priority.
  logic [PORTS-1:0][DEPTH-1:0] sel;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      for (int e = 0; e < DEPTH; e++) sel[p][e] = i_valid[p] && (i_idx[p] == IDX_W'(e));
    end
    for (int e = 0; e < DEPTH; e++) begin
      o_en[e]   = 1'b0;
      o_data[e] = '0;
      for (int p = 0; p < PORTS; p++) begin
        if (sel[p][e]) begin
          o_en[e]   = 1'b1;
          o_data[e] = o_data[e] | i_data[p];
        end
      end
    end
  end

  // assertions
  logic [DEPTH-1:0] ports_apart;

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      logic [HIT_W-1:0] hits;
      hits = '0;
      for (int p = 0; p < PORTS; p++) hits = hits + HIT_W'(sel[p][e]);
      ports_apart[e] = hits <= HIT_W'(1);
    end
  end

  property p_ports_apart;
    @(posedge i_clk) disable iff (!i_rst_n) ports_apart == '1;
  endproperty

  a_ports_apart :
  assert property (p_ports_apart);

endmodule
