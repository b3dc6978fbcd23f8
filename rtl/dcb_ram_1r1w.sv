module dcb_ram_1r1w
  import dcb_ram_pkg::*;
#(
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
);

  localparam ram_macro_e MACRO = ram_macro(1'b1, DEPTH, WIDTH);
  localparam int unsigned MACRO_W = macro_width(MACRO);
  localparam int unsigned NUM_MACROS = macro_columns(MACRO, WIDTH);
  localparam int unsigned PAD_W = NUM_MACROS * MACRO_W;
  localparam int unsigned MACRO_ADDR_W = (macro_depth(MACRO) > 1) ? $clog2(macro_depth(MACRO)) : 1;

  if (MACRO != RAM_FLOPS) begin : g_macro
    logic [PAD_W-1:0] wr_data_pad;
    logic [PAD_W-1:0] rd_data_pad;
    logic [MACRO_ADDR_W-1:0] wr_addr_pad;
    logic [MACRO_ADDR_W-1:0] rd_addr_pad;

    assign wr_data_pad = PAD_W'(i_wr_data);
    assign o_rd_data   = rd_data_pad[WIDTH-1:0];
    assign wr_addr_pad = MACRO_ADDR_W'(i_wr_addr);
    assign rd_addr_pad = MACRO_ADDR_W'(i_rd_addr);

    for (genvar m = 0; m < NUM_MACROS; m++) begin : g_col
      if (MACRO == RAM_128X64) begin : g_128x64
        fakeregfile_128x64 u_macro (
            .rclk     (i_clk),
            .wclk     (i_clk),
            .ren_in   (i_rd_en),
            .raddr_in (rd_addr_pad),
            .rdata_out(rd_data_pad[m*MACRO_W+:MACRO_W]),
            .wen_in   (i_wr_en),
            .waddr_in (wr_addr_pad),
            .wdata_in (wr_data_pad[m*MACRO_W+:MACRO_W]),
            .wmask_in ({MACRO_W{1'b1}})
        );
      end else if (MACRO == RAM_64X64) begin : g_64x64
        fakeregfile_64x64 u_macro (
            .rclk     (i_clk),
            .wclk     (i_clk),
            .ren_in   (i_rd_en),
            .raddr_in (rd_addr_pad),
            .rdata_out(rd_data_pad[m*MACRO_W+:MACRO_W]),
            .wen_in   (i_wr_en),
            .waddr_in (wr_addr_pad),
            .wdata_in (wr_data_pad[m*MACRO_W+:MACRO_W]),
            .wmask_in ({MACRO_W{1'b1}})
        );
      end else begin : g_32x46
        fakeregfile_32x46 u_macro (
            .rclk     (i_clk),
            .wclk     (i_clk),
            .ren_in   (i_rd_en),
            .raddr_in (rd_addr_pad),
            .rdata_out(rd_data_pad[m*MACRO_W+:MACRO_W]),
            .wen_in   (i_wr_en),
            .waddr_in (wr_addr_pad),
            .wdata_in (wr_data_pad[m*MACRO_W+:MACRO_W]),
            .wmask_in ({MACRO_W{1'b1}})
        );
      end
    end
  end else begin : g_model
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (i_wr_en) mem[i_wr_addr] <= i_wr_data;
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) rd_data_r <= mem[i_rd_addr];
    end

    assign o_rd_data = rd_data_r;
  end

  // assertions
  property p_wr_addr_range;
    @(posedge i_clk) i_wr_en |-> (32'(i_wr_addr) < DEPTH);
  endproperty

  property p_rd_addr_range;
    @(posedge i_clk) i_rd_en |-> (32'(i_rd_addr) < DEPTH);
  endproperty

  a_wr_addr_range :
  assert property (p_wr_addr_range);
  a_rd_addr_range :
  assert property (p_rd_addr_range);

endmodule
