rtl/dcb_pkg.sv
rtl/dcb_conflict_pkg.sv
rtl/dcb_regs_pkg.sv
rtl/dcb_filter_pkg.sv
rtl/dcb_out_tracker_pkg.sv
rtl/dcb_skid_spare.sv
rtl/dcb_skid.sv
rtl/dcb_fifo.sv
rtl/dcb_rr_arb.sv
rtl/dcb_ram_pkg.sv
rtl/dcb_ram_1p.sv
rtl/dcb_ram_1r1w.sv
rtl/dcb_pick.sv
rtl/dcb_pick_staged.sv
rtl/dcb_err_lost.sv
rtl/dcb_crc.sv
rtl/dcb_scrambler.sv
rtl/dcb_in_tracker_pkg.sv
rtl/dcb_in_tracker_table.sv
rtl/dcb_in_tracker.sv
rtl/dcb_in_tracker_alloc.sv
rtl/dcb_in_tracker_map.sv
rtl/dcb_in_tracker_queue.sv
rtl/dcb_in_tracker_err.sv
rtl/dcb_in_tracker_filter.sv
rtl/dcb_in_tracker_home.sv
rtl/dcb_in_tracker_write.sv
rtl/dcb_link_rx.sv
rtl/dcb_link_rx_check.sv
rtl/dcb_link_rx_classify.sv
rtl/dcb_link_rx_credit.sv
rtl/dcb_link_rx_dat_pool.sv
rtl/dcb_link_rx_entry_write.sv
rtl/dcb_link_rx_err.sv
rtl/dcb_link_rx_free_list.sv
rtl/dcb_link_rx_hdr_pool.sv
rtl/dcb_link_rx_head_read.sv
rtl/dcb_link_tx.sv
rtl/dcb_link_tx_credit.sv
rtl/dcb_link_tx_data.sv
rtl/dcb_link_tx_out.sv
rtl/dcb_link_tx_pack.sv
rtl/dcb_link_tx_queue.sv
rtl/dcb_link.sv
rtl/dcb_out_tracker_table.sv
rtl/dcb_out_tracker.sv
rtl/dcb_out_tracker_ack.sv
rtl/dcb_out_tracker_alloc.sv
rtl/dcb_out_tracker_req.sv
rtl/dcb_out_tracker_check.sv
rtl/dcb_out_tracker_err.sv
rtl/dcb_out_tracker_answer.sv
rtl/dcb_out_tracker_send.sv
rtl/dcb_out_tracker_recv.sv
rtl/dcb_contain_timers.sv
rtl/dcb_contain_cancel.sv
rtl/dcb_contain_log.sv
rtl/dcb_contain_drain.sv
rtl/dcb_contain.sv
rtl/dcb_filter_store.sv
rtl/dcb_filter_decide.sv
rtl/dcb_filter_snoop_pkg.sv
rtl/dcb_filter_snoop_link.sv
rtl/dcb_filter_snoop_home.sv
rtl/dcb_filter_snoop_entry_next.sv
rtl/dcb_filter_snoop_entry.sv
rtl/dcb_filter_snoop.sv
rtl/dcb_filter_cfl.sv
rtl/dcb_filter_contain.sv
rtl/dcb_filter.sv
rtl/dcb_remote.sv
rtl/dcb_pick_first.sv
rtl/dcb_pick_encode.sv
rtl/dcb_conflict_wake.sv
rtl/dcb_conflict_table.sv
rtl/dcb_conflict_port_a.sv
rtl/dcb_conflict_port_b.sv
rtl/dcb_conflict.sv
rtl/dcb_trackers.sv
rtl/dcb_fab_in.sv
rtl/dcb_fab_out_hold.sv
rtl/dcb_fab_out_merge.sv
rtl/dcb_fab_out.sv
rtl/dcb_local.sv
rtl/dcb_regs.sv
rtl/dcb_control.sv
rtl/dcb_top.sv
