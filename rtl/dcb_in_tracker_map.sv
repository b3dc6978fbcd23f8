module dcb_in_tracker_map
  import dcb_pkg::*;
#(
    parameter  int unsigned TAGS    = 256,
    parameter  int unsigned ENTRY_W = 7,
    parameter  int unsigned READS   = 1,
    parameter  int unsigned CLEARS  = 1,
    parameter  logic [READS-1:0] READ_AHEAD = '0,
    localparam int unsigned TAG_W   = $clog2(TAGS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // accepted far message
    input logic               i_set,
    input logic [  TAG_W-1:0] i_set_tag,
    input gen_t               i_set_gen,
    input logic [ENTRY_W-1:0] i_set_entry,

    // transactions that ended
    input logic [CLEARS-1:0]            i_clear,
    input logic [CLEARS-1:0][TAG_W-1:0] i_clear_tag,

    // lookups
    input  logic [READS-1:0][  TAG_W-1:0] i_rd_tag,
    output logic [READS-1:0]              o_rd_live,
    output gen_t [READS-1:0]              o_rd_gen,
    output logic [READS-1:0][ENTRY_W-1:0] o_rd_entry
);

  logic [TAGS-1:0]              live_r;
  gen_t [TAGS-1:0]              gen_r;
  logic [TAGS-1:0][ENTRY_W-1:0] entry_r;

  // live bits
  logic [TAGS-1:0]              set_hit;
  logic [TAGS-1:0]              clear_hit;

  always_comb begin
    set_hit   = '0;
    clear_hit = '0;
    if (i_set) set_hit[i_set_tag] = 1'b1;
    for (int c = 0; c < CLEARS; c++) begin
      if (i_clear[c]) clear_hit[i_clear_tag[c]] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) live_r <= '0;
    else live_r <= (live_r & ~clear_hit) | set_hit;
  end

  always_ff @(posedge i_clk) begin
    if (i_set) begin
      gen_r[i_set_tag]   <= i_set_gen;
      entry_r[i_set_tag] <= i_set_entry;
    end
  end

  // A read marked in READ_AHEAD returns the slot as it will be in the next
  // cycle, with this cycle's set or clear of the same tag applied.
  for (genvar r = 0; r < READS; r++) begin : g_read
    if (READ_AHEAD[r]) begin : g_ahead
      logic set_same;
      logic clear_same;

      assign set_same = i_set && (i_set_tag == i_rd_tag[r]);

      always_comb begin
        clear_same = 1'b0;
        for (int c = 0; c < CLEARS; c++) begin
          if (i_clear[c] && (i_clear_tag[c] == i_rd_tag[r])) clear_same = 1'b1;
        end
      end

      assign o_rd_live[r]  = set_same || (live_r[i_rd_tag[r]] && !clear_same);
      assign o_rd_gen[r]   = set_same ? i_set_gen : gen_r[i_rd_tag[r]];
      assign o_rd_entry[r] = set_same ? i_set_entry : entry_r[i_rd_tag[r]];
    end else begin : g_now
      assign o_rd_live[r]  = live_r[i_rd_tag[r]];
      assign o_rd_gen[r]   = gen_r[i_rd_tag[r]];
      assign o_rd_entry[r] = entry_r[i_rd_tag[r]];
    end
  end

  // assertions
  property p_set_free_slot;
    @(posedge i_clk) disable iff (!i_rst_n) i_set |-> !live_r[i_set_tag];
  endproperty

  property p_set_clear_apart;
    @(posedge i_clk) disable iff (!i_rst_n) (set_hit & clear_hit) == '0;
  endproperty

  property p_clear_live_slot;
    @(posedge i_clk) disable iff (!i_rst_n) (clear_hit & ~live_r) == '0;
  endproperty

  a_set_free_slot :
  assert property (p_set_free_slot);
  a_set_clear_apart :
  assert property (p_set_clear_apart);
  a_clear_live_slot :
  assert property (p_clear_live_slot);

endmodule
