# Messages are parsed into the pools by step 5 and the first credit return comes at step 4
# (cover task), so eight steps leave three more for a release and the return after it, after a
# reset taken at any step from an unconstrained start. The long_reset task holds every reset for
# at least two cycles, since a one-cycle reset can leave the header pool room at a stale capacity.
[tasks]
bmc
long_reset
cover

[options]
bmc: mode bmc
bmc: depth 8
long_reset: mode bmc
long_reset: depth 8
cover: mode cover
cover: depth 6
timeout 540

[engines]
bmc: abc bmc3
long_reset: abc bmc3
cover: smtbmc yices

[script]
read_slang --ignore-assertions dcb_pkg.sv dcb_fifo.sv dcb_rr_arb.sv dcb_ram_1r1w.sv dcb_crc.sv dcb_scrambler.sv dcb_err_lost.sv dcb_link_rx_check.sv dcb_link_rx_classify.sv dcb_link_rx_credit.sv dcb_link_rx_dat_pool.sv dcb_link_rx_err.sv dcb_link_rx_free_list.sv dcb_link_rx_hdr_pool.sv dcb_link_rx.sv dcb_link_rx_harness.sv --top dcb_link_rx_harness
~long_reset: read_slang dcb_pkg.sv dcb_link_rx_props.sv --top dcb_link_rx_props
long_reset: read_slang -D LONG_RESET dcb_pkg.sv dcb_link_rx_props.sv --top dcb_link_rx_props
hierarchy -top dcb_link_rx_props
prep -top dcb_link_rx_props

[files]
../rtl/dcb_pkg.sv
../rtl/dcb_fifo.sv
../rtl/dcb_rr_arb.sv
../rtl/dcb_ram_1r1w.sv
../rtl/dcb_crc.sv
../rtl/dcb_scrambler.sv
../rtl/dcb_err_lost.sv
../rtl/dcb_link_rx_check.sv
../rtl/dcb_link_rx_classify.sv
../rtl/dcb_link_rx_credit.sv
../rtl/dcb_link_rx_dat_pool.sv
../rtl/dcb_link_rx_err.sv
../rtl/dcb_link_rx_free_list.sv
../rtl/dcb_link_rx_hdr_pool.sv
../rtl/dcb_link_rx.sv
dcb_link_rx_harness.sv
dcb_link_rx_props.sv
