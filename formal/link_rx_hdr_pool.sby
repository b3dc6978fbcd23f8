# The harness pool has 8 entries and takes four messages a cycle, so it can fill in two cycles
# and five steps leave room for a full pool, an overrun of it and a release.
# The bit-level abc engine spent about three times as long on the last step as smtbmc with
# bitwuzla on the word-level model, so the task runs smtbmc.
[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 5
timeout 540

[engines]
bmc: smtbmc bitwuzla

[script]
read_slang --ignore-assertions -f rtl/dcb_top.f dcb_link_rx_hdr_pool_harness.sv --top dcb_link_rx_hdr_pool_harness
read_slang -f rtl/dcb_top.f dcb_link_rx_hdr_pool_props.sv --top dcb_link_rx_hdr_pool_props
hierarchy -top dcb_link_rx_hdr_pool_props
prep -top dcb_link_rx_hdr_pool_props

[files]
rtl ../rtl
dcb_link_rx_hdr_pool_harness.sv
dcb_link_rx_hdr_pool_props.sv
