# The trackers use four entries of each table. A first transaction crosses, frees and hands its
# line to a waiting second one by step 7 (cover c_handover), so nine steps reach the second
# crossing and the cycle after it.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 9
cover: mode cover
cover: depth 8
timeout 540

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --ignore-assertions -f rtl/dcb_top.f dcb_conflict_harness.sv --top dcb_conflict_harness
read_slang -f rtl/dcb_top.f dcb_conflict_props.sv --top dcb_conflict_props
hierarchy -top dcb_conflict_props
prep -top dcb_conflict_props

[files]
rtl ../rtl
dcb_conflict_harness.sv
dcb_conflict_props.sv
