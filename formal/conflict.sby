# The trackers use four entries of each table. A first transaction crosses, frees and hands its
# line to a waiting second one by step 6 (cover c_handover), so eight steps reach the second
# crossing and the cycle after it.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 8
cover: mode cover
cover: depth 8
timeout 540

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --ignore-assertions dcb_pkg.sv dcb_conflict_pkg.sv dcb_pick.sv dcb_conflict_wake.sv dcb_conflict.sv dcb_conflict_harness.sv --top dcb_conflict_harness
read_slang dcb_pkg.sv dcb_conflict_pkg.sv dcb_conflict_props.sv --top dcb_conflict_props
hierarchy -top dcb_conflict_props
prep -top dcb_conflict_props

[files]
../rtl/dcb_pkg.sv
../rtl/dcb_conflict_pkg.sv
../rtl/dcb_pick.sv
../rtl/dcb_conflict_wake.sv
../rtl/dcb_conflict.sv
dcb_conflict_harness.sv
dcb_conflict_props.sv
