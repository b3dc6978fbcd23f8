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
read_slang --ignore-assertions -f rtl/dcb_top.f dcb_link_rx_harness.sv --top dcb_link_rx_harness
~long_reset: read_slang -f rtl/dcb_top.f dcb_link_rx_props.sv --top dcb_link_rx_props
long_reset: read_slang -D LONG_RESET -f rtl/dcb_top.f dcb_link_rx_props.sv --top dcb_link_rx_props
hierarchy -top dcb_link_rx_props
prep -top dcb_link_rx_props

[files]
rtl ../rtl
dcb_link_rx_harness.sv
dcb_link_rx_props.sv
