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
read_slang --ignore-assertions dcb_pkg.sv dcb_conflict_pkg.sv dcb_filter_pkg.sv dcb_fifo.sv dcb_rr_arb.sv dcb_pick.sv dcb_pick_staged.sv dcb_in_tracker_map.sv dcb_in_tracker_queue.sv dcb_in_tracker_alloc.sv dcb_in_tracker_filter.sv dcb_in_tracker.sv dcb_in_tracker_harness.sv --top dcb_in_tracker_harness
read_slang dcb_pkg.sv dcb_conflict_pkg.sv dcb_filter_pkg.sv dcb_in_tracker_props.sv --top dcb_in_tracker_props
hierarchy -top dcb_in_tracker_props
prep -top dcb_in_tracker_props

[files]
../rtl/dcb_pkg.sv
../rtl/dcb_conflict_pkg.sv
../rtl/dcb_filter_pkg.sv
../rtl/dcb_fifo.sv
../rtl/dcb_rr_arb.sv
../rtl/dcb_pick.sv
../rtl/dcb_pick_staged.sv
../rtl/dcb_in_tracker_map.sv
../rtl/dcb_in_tracker_queue.sv
../rtl/dcb_in_tracker_alloc.sv
../rtl/dcb_in_tracker_filter.sv
../rtl/dcb_in_tracker.sv
dcb_in_tracker_harness.sv
dcb_in_tracker_props.sv
