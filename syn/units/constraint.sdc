set clk_period 1739
create_clock -name core_clock -period $clk_period [get_ports i_clk]

# DFFHQNx1_ASAP7_75t_R at the slow corner (RVT SS) with a light load: clock to QN
# 66 ps and setup of a rising D 29 ps. A port that a flop drives or captures on
# the far side is given only these, so the unit owns the rest of the cycle.
set clock_to_output 66
set setup 29

# block ports keep the quarter cycle of the block constraints
set io_max [expr {$clk_period * 0.25}]
set io_min 20

# a port with logic between it and the flops of the far unit gets half the cycle
set crossing [expr {$clk_period * 0.5}]

# Port lists come from the instance wiring and the unit netlists. A port is
# registered on its own side when only a flop, a buffer or an inverter sits
# between it and the boundary, so an enable or reset mux makes it logic.
switch [current_design] {
  dcb_fab_in {
    set block_ports {
      i_dat_data i_dat_id i_dat_idx i_dat_opcode i_dat_poison i_dat_valid i_req_addr
      i_req_id i_req_opcode i_req_valid i_rsp_id i_rsp_idx i_rsp_opcode i_rsp_valid
      i_rst_n i_snp_addr i_snp_id i_snp_opcode i_snp_valid o_dat_ready o_req_ready
      o_rsp_ready o_snp_ready
    }
    # logic on both sides of the boundary, or between units
    set crossing_ports {
      i_dat_in_ready i_dat_out_ready i_req_ready i_rsp_in_ready i_rsp_out_ready o_dat_in
      o_dat_in_valid o_dat_out o_dat_out_valid o_req o_req_valid o_rsp_in
      o_rsp_in_valid o_rsp_out o_rsp_out_valid
    }
    # far unit not yet classified from its netlist, so taken as a crossing
    set unclassified_ports {
      i_dat_snp_ready i_rsp_snp_ready i_snp_ready o_dat_snp
      o_dat_snp_valid o_rsp_snp o_rsp_snp_valid o_snp o_snp_valid
    }
  }
  dcb_fab_out {
    set block_ports {
      i_dat_ready i_req_ready i_rsp_ready i_rst_n i_snp_ready o_dat_data o_dat_id
      o_dat_idx o_dat_opcode o_dat_poison o_dat_valid o_req_addr o_req_id o_req_opcode
      o_req_valid o_rsp_id o_rsp_idx o_rsp_opcode o_rsp_valid o_snp_addr o_snp_id
      o_snp_opcode o_snp_valid
    }
    # logic on both sides of the boundary, or between units
    set crossing_ports {
      i_in_dat i_in_dat_valid i_in_req i_in_req_valid i_in_rsp i_in_snp i_in_snp_valid
      i_out_dat i_out_rsp i_out_rsp_valid o_in_dat_ready o_in_req_ready o_in_rsp_ready
      o_in_snp_ready o_out_dat_ready o_out_rsp_ready
    }
    # far unit not yet classified from its netlist, so taken as a crossing
    set unclassified_ports {
      i_snp_dat i_snp_dat_valid i_snp_req i_snp_req_valid i_snp_rsp i_snp_rsp_valid
      o_snp_dat_ready o_snp_req_ready o_snp_rsp_ready
    }
  }
  dcb_link_rx {
    set block_ports {
      i_flit i_flit_err i_flit_valid i_link_up i_rst_n o_crd_ret
    }
    # logic on both sides of the boundary, or between units
    set crossing_ports {
      i_dat_in_ready i_dat_out_ready i_req_ready i_rsp_out_ready i_snp_ready o_count
      o_dat_in o_dat_in_valid o_dat_out o_dat_out_valid o_mark_valid o_req o_req_valid
      o_rsp_out o_rsp_out_valid o_snp o_snp_valid
    }
    # far unit not yet classified from its netlist, so taken as a crossing
    set unclassified_ports {
      i_dat_snp_ready i_flush i_rsp_snp_ready o_dat_snp o_dat_snp_valid o_err o_err_lost
      o_err_valid o_rsp_snp o_rsp_snp_valid
    }
  }
  dcb_link_tx {
    set block_ports {
      i_crd_ret i_link_up i_rst_n o_flit o_flit_valid
    }
    # logic on both sides of the boundary, or between units
    set crossing_ports {
      i_dat_in i_dat_in_valid i_req i_rsp i_rsp_valid o_count o_dat_in_ready
      o_dat_out_ready o_req_ready o_rsp_ready o_sent o_sent_valid
    }
    # far unit not yet classified from its netlist, so taken as a crossing
    set unclassified_ports {
      i_drain i_snp i_snp_valid i_tick i_tick_count o_err o_err_lost o_err_valid o_idle
      o_snp_ready
    }
  }
  dcb_out_tracker {
    set block_ports {
      i_link_up i_req i_req_valid i_rst_n
    }
    # logic on both sides of the boundary, or between units
    set crossing_ports {
      i_ack i_ack_valid i_sent_valid i_wdat i_wdat_valid o_ack_ready o_occ o_occ_ack o_req_ready o_wdat_ready
    }
    # far unit not yet classified from its netlist, so taken as a crossing
    set unclassified_ports {
      i_cancel_gen i_cancel_idx i_cancel_valid i_clear_stale i_dat_ready i_drain
      i_expire_gen i_expire_idx i_expire_valid i_hold_new i_ldat i_ldat_valid i_link_en
      i_look_ready i_look_res_addr i_look_res_entry i_look_res_proceed i_look_res_valid
      i_lrsp i_lrsp_valid i_mark i_mark_valid i_rsp_ready i_sent i_taken_addr i_taken_valid i_tick i_tick_count
      i_tx_dat_ready i_tx_req_ready i_wb_taken_idx i_wb_taken_valid o_ack_alloc_entry
      o_ack_alloc_from o_ack_alloc_valid o_ack_free_entry o_ack_free_valid
      o_cancel_ready o_dat o_dat_valid o_drained o_err o_err_lost o_err_valid o_idle
      o_ldat_ready o_look_addr o_look_arrived o_look_entry o_look_free o_look_hold
      o_look_valid o_look_write o_lrsp_ready o_rsp o_rsp_valid o_stale_clear_gen
      o_stale_clear_idx o_stale_clear_valid o_stale_set_gen o_stale_set_idx
      o_stale_set_valid o_start_gen o_start_idx o_start_valid o_stop_idx o_stop_valid
      o_tx_dat o_tx_dat_valid o_tx_req o_tx_req_valid o_write_lost
    }
  }
  dcb_in_tracker {
    set block_ports {
      i_rst_n
    }
    # logic on both sides of the boundary, or between units
    set crossing_ports {
      i_sent_valid o_busy o_hdat_ready o_hrsp_ready
    }
    # far unit not yet classified from its netlist, so taken as a crossing
    set unclassified_ports {
      i_drain i_expire_idx i_expire_valid i_far_ready i_far_res i_far_res_valid
      i_fdat_ready i_freq_ready i_frsp_ready i_fsnp_ready i_go_entry i_go_valid i_hold
      i_ldat i_ldat_valid i_line_rd_addr i_look_ready i_look_res_addr i_look_res_entry
      i_look_res_kind i_look_res_outcome i_look_res_valid i_lreq i_lreq_valid i_lsnp
      i_lsnp_valid i_pin_set i_sent i_tx_dat_ready i_tx_rsp_ready i_wake o_drained o_err
      o_err_valid o_far o_far_valid o_fdat o_fdat_valid o_freq o_freq_valid o_frsp
      o_frsp_valid o_fsnp o_fsnp_valid o_idle o_ldat_ready o_line_rd_entry o_look_addr
      o_look_answered o_look_entry o_look_free o_look_room_req o_look_room_snp
      o_look_snoop o_look_snp_data_entry o_look_snp_data_valid o_look_valid o_look_write
      o_lreq_ready o_lsnp_ready o_pin_ways o_start_idx o_start_valid o_stop_idx
      o_stop_valid o_tx_dat o_tx_dat_valid o_tx_rsp o_tx_rsp_valid
    }
  }
  dcb_conflict {
    set block_ports {
      i_rst_n
    }
    # logic on both sides of the boundary, or between units
    set crossing_ports {
      i_a_addr i_a_hold i_a_valid i_ack_alloc_valid i_ack_free_entry i_ack_free_valid
      i_bf_back_inv i_bf_valid i_in_answered i_in_rd_entry i_in_write i_out_free
      i_out_write i_room_req i_st_alloc_valid o_a_ready o_a_res_addr o_a_res_entry
      o_a_res_proceed o_a_res_valid o_b_res_addr o_b_res_entry o_b_res_join o_b_res_keep
      o_b_res_kind o_b_res_outcome o_b_res_valid o_bf_ready o_bi_ready o_in_rd_addr
      o_taken_addr o_taken_valid o_wb_taken_idx o_wb_taken_valid
    }
    # far unit not yet classified from its netlist, so taken as a crossing
    set unclassified_ports {
      i_bf_addr i_bf_entry i_st_alloc_addr i_st_alloc_entry
    }
  }
  dcb_filter {
    set block_ports {
      i_rst_n
    }
    # logic on both sides of the boundary, or between units
    set crossing_ports {
      i_cfl_req_ready i_far i_pin_ways i_sweep_start o_busy o_cfl_req o_cfl_req_valid
      o_far_ready o_far_res o_far_res_valid o_fsnp_ready o_go_entry o_go_valid
      o_hdat_ready o_hrsp_ready o_idle o_lost o_pin_set o_sweep_done o_timed o_timer_start
      o_wake
    }
    # far unit not yet classified from its netlist, so taken as a crossing
    set unclassified_ports {
      i_drain i_expire_idx i_expire_valid i_fdat_ready i_freq_ready i_frsp_ready i_ldat
      i_ldat_valid i_lrsp i_lrsp_valid i_stale_clear i_tx_snp_ready o_err o_err_lost
      o_err_valid o_fdat o_fdat_valid o_freq o_freq_valid o_frsp o_frsp_valid
      o_ldat_ready o_lrsp_ready o_tx_snp o_tx_snp_valid
    }
  }
  dcb_contain {
    set block_ports {
      i_flush_done i_link_up i_rst_n
    }
    # logic on both sides of the boundary, or between units
    set crossing_ports {
      i_cfg_link_en i_in_err i_in_err_valid i_in_idle i_log_lost_clear i_log_pop
      i_out_cancel_ready i_snp_start_idx i_snp_lost i_snp_start_valid
      i_snp_stop_idx i_snp_stop_valid o_drain_req o_draining o_flush_req o_hold_new
      o_in_expire_idx o_in_expire_valid o_link_en o_link_en_clear o_log_count o_log_head
      o_log_lost o_log_valid o_out_cancel_gen o_out_cancel_idx o_out_cancel_valid
      o_out_expire_gen o_out_expire_idx o_out_expire_valid o_quiesced o_rec o_rec_logged
      o_rec_lost o_rec_valid o_snp_expire_idx o_snp_expire_valid
    }
    # far unit not yet classified from its netlist, so taken as a crossing
    set unclassified_ports {
      i_filter_err i_filter_err_lost i_filter_err_valid i_filter_idle i_rx_err
      i_rx_err_lost i_rx_err_valid i_tx_err i_tx_err_lost i_tx_err_valid i_tx_idle
      o_clear_stale o_rx_flush o_tick o_tick_count o_tx_drain
    }
  }
  dcb_regs {
    set block_ports {
      i_apb_paddr i_apb_penable i_apb_psel i_apb_pwdata i_apb_pwrite i_link_up i_rst_n
      o_apb_prdata o_apb_pready o_apb_pslverr o_irq
    }
    # logic on both sides of the boundary, or between units
    set crossing_ports {
      i_occ_inbound
    }
    # far unit not yet classified from its netlist, so taken as a crossing
    set unclassified_ports {
      i_draining i_flush_req i_link_en_clr i_log_count i_log_overflow i_log_rec
      i_log_valid i_occ_snoop i_quiesced i_rec i_rec_logged i_rec_lost i_rec_valid
      i_rx_count i_tx_count o_link_en o_log_overflow_clear o_log_pop o_pool_cfg
      o_quiesce o_tick_count o_tick_period
    }
  }
  default {
    error "no port lists for [current_design]"
  }
}

set inputs [all_inputs -no_clocks]
set_input_delay -max $clock_to_output -clock core_clock $inputs
set_input_delay -min $io_min -clock core_clock $inputs
set_output_delay -max $setup -clock core_clock [all_outputs]
set_output_delay -min $io_min -clock core_clock [all_outputs]

foreach {ports delay} [list $block_ports $io_max $crossing_ports $crossing \
                           $unclassified_ports $crossing] {
  if {$ports eq ""} {
    continue
  }
  foreach name $ports {
    if {[llength [get_ports -quiet $name]] == 0} {
      error "[current_design] has no port $name"
    }
  }
  foreach port [get_ports $ports] {
    if {[get_property $port direction] eq "input"} {
      set_input_delay -max $delay -clock core_clock $port
    } else {
      set_output_delay -max $delay -clock core_clock $port
    }
  }
}
