module dcb_ram_1p
  import dcb_ram_pkg::*;
#(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_wr,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    output logic [ WIDTH-1:0] o_rd_data
);

  localparam ram_macro_e MACRO = ram_macro(1'b0, DEPTH, WIDTH);
  localparam int unsigned MACRO_W = macro_width(MACRO);
  localparam int unsigned NUM_MACROS = macro_columns(MACRO, WIDTH);
  localparam int unsigned PAD_W = NUM_MACROS * MACRO_W;

  if (MACRO != RAM_FLOPS) begin : g_macro
    logic [PAD_W-1:0] wr_data_pad;
    logic [PAD_W-1:0] rd_data_pad;

    assign wr_data_pad = PAD_W'(i_wr_data);
    assign o_rd_data   = rd_data_pad[WIDTH-1:0];

    for (genvar m = 0; m < NUM_MACROS; m++) begin : g_col
      if (MACRO == RAM_256X256) begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk    (i_clk),
            .ce_in  (i_en),
            .we_in  (i_wr),
            .addr_in(i_addr),
            .wd_in  (wr_data_pad[m*MACRO_W+:MACRO_W]),
            .rd_out (rd_data_pad[m*MACRO_W+:MACRO_W])
        );
      end else if (MACRO == RAM_2048X39) begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (i_clk),
            .ce_in  (i_en),
            .we_in  (i_wr),
            .addr_in(i_addr),
            .wd_in  (wr_data_pad[m*MACRO_W+:MACRO_W]),
            .rd_out (rd_data_pad[m*MACRO_W+:MACRO_W])
        );
      end else begin : g_64x256
        fakeram7_64x256 u_macro (
            .clk    (i_clk),
            .ce_in  (i_en),
            .we_in  (i_wr),
            .addr_in(i_addr),
            .wd_in  (wr_data_pad[m*MACRO_W+:MACRO_W]),
            .rd_out (rd_data_pad[m*MACRO_W+:MACRO_W])
        );
      end
    end
  end else begin : g_model
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    // a write returns no data, like the macros
    always_ff @(posedge i_clk) begin
      if (i_en && i_wr) mem[i_addr] <= i_wr_data;
      if (i_en && !i_wr) rd_data_r <= mem[i_addr];
    end

    assign o_rd_data = rd_data_r;
  end

  // assertions
  property p_addr_range;
    @(posedge i_clk) i_en |-> (32'(i_addr) < DEPTH);
  endproperty

  a_addr_range :
  assert property (p_addr_range);

endmodule
