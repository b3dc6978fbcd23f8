# A far request is allocated and freed within five cycles of reset (cover c_free), so seven
# steps reach two entries freed and a free beside a new allocation. The same entry allocated
# twice needs more steps than CI affords and is left to the simulation checkers.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 7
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
