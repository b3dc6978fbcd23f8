# k-induction over four steps proves the counters and the credit-timeout record at every
# depth. The cover task shows a counter filled to its far pool size, and a timeout record
# granted at a closed log beside an excess record, within 16 cycles.
[tasks]
kind
cover

[options]
kind: mode prove
kind: depth 4
cover: mode cover
cover: depth 16
timeout 540

[engines]
kind: smtbmc yices
cover: smtbmc yices

[script]
read_slang --ignore-assertions -f rtl/dcb_top.f dcb_link_tx_harness.sv --top dcb_link_tx_harness
read_slang -f rtl/dcb_top.f dcb_link_tx_props.sv --top dcb_link_tx_props
hierarchy -top dcb_link_tx_props
prep -top dcb_link_tx_props

[files]
rtl ../rtl
dcb_link_tx_harness.sv
dcb_link_tx_props.sv
