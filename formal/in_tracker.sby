# Lookups leave through a skid buffer and frees are announced from a register, so the first
# far request is allocated, answered and its free announced at step 7 (cover c_free). Nine steps
# leave two cycles after that free, for the count to follow it and for a new allocation beside
# it. The same entry allocated twice needs more steps than CI affords and is left to the
# simulation checkers.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 9
cover: mode cover
cover: depth 10
timeout 540

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --ignore-assertions -f rtl/dcb_top.f dcb_in_tracker_harness.sv --top dcb_in_tracker_harness
read_slang -f rtl/dcb_top.f dcb_in_tracker_props.sv --top dcb_in_tracker_props
hierarchy -top dcb_in_tracker_props
prep -top dcb_in_tracker_props

[files]
rtl ../rtl
dcb_in_tracker_harness.sv
dcb_in_tracker_props.sv
