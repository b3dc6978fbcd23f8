bind dcb_link_tx_credit dcb_cover_credit u_cover_credit (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_link_up(i_link_up),
    .i_count  (count_r),
    .i_size   (size)
);

bind dcb_out_tracker dcb_cover_out_drain #(
    .DEPTH(TRACKER_DEPTH)
) u_cover_out_drain (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_drain(i_drain),
    .i_state(state_r)
);

bind dcb_in_tracker dcb_cover_in_drain #(
    .DEPTH(TRACKER_DEPTH)
) u_cover_in_drain (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_drain(i_drain),
    .i_state(state_r)
);
