# An entry is allocated, looked up, sent, answered and freed in five cycles, so ten steps
# reach the same entry allocated and freed twice, and the CompAck table entry it moved into.
[tasks]
bmc
cover

[options]
cover: mode cover
cover: depth 12
bmc: mode bmc
bmc: depth 10
timeout 540

[engines]
cover: smtbmc yices
bmc: abc bmc3

[script]
read_slang --ignore-assertions -f rtl/dcb_top.f dcb_out_tracker_harness.sv --top dcb_out_tracker_harness
read_slang -f rtl/dcb_top.f dcb_out_tracker_props.sv --top dcb_out_tracker_props
hierarchy -top dcb_out_tracker_props
prep -top dcb_out_tracker_props

[files]
rtl ../rtl
dcb_out_tracker_harness.sv
dcb_out_tracker_props.sv
