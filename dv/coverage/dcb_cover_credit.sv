module dcb_cover_credit
  import dcb_pkg::*;
(
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic                             i_link_up,
    input pool_cnt_t [NUM_CREDIT_TYPES-1:0] i_count,
    input pool_cnt_t [NUM_CREDIT_TYPES-1:0] i_size
);

  // a counter is zero at every link up, so only a fall to zero counts
  c_req_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
      (i_count[CRD_REQ] != '0) ##1 (i_count[CRD_REQ] == '0));
  c_req_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
      (i_size[CRD_REQ] != '0) && (i_count[CRD_REQ] == i_size[CRD_REQ]));
  c_snp_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
      (i_count[CRD_SNP] != '0) ##1 (i_count[CRD_SNP] == '0));
  c_snp_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
      (i_size[CRD_SNP] != '0) && (i_count[CRD_SNP] == i_size[CRD_SNP]));
  c_rsp_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
      (i_count[CRD_RSP] != '0) ##1 (i_count[CRD_RSP] == '0));
  c_rsp_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
      (i_size[CRD_RSP] != '0) && (i_count[CRD_RSP] == i_size[CRD_RSP]));
  c_shared_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
      (i_count[CRD_SHARED] != '0) ##1 (i_count[CRD_SHARED] == '0));
  c_shared_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
      (i_size[CRD_SHARED] != '0) && (i_count[CRD_SHARED] == i_size[CRD_SHARED]));
  c_dat_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
      (i_count[CRD_DAT] != '0) ##1 (i_count[CRD_DAT] == '0));
  c_dat_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
      (i_size[CRD_DAT] != '0) && (i_count[CRD_DAT] == i_size[CRD_DAT]));

endmodule
