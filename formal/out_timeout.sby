# The bound is 23 cycles (2 ticks of 2 cycles, 4 entries and 15) and the request can be
# accepted once every entry is busy, about 8 cycles after reset, so 34 steps reach every
# answer that could come late. The pdr task proves the bound at any depth.
[tasks]
bmc
pdr
cover

[options]
bmc: mode bmc
bmc: depth 30
pdr: mode prove
cover: mode cover
cover: depth 30
timeout 540

[engines]
bmc: abc bmc3
pdr: abc pdr
cover: smtbmc yices

[script]
read_slang --ignore-assertions dcb_pkg.sv dcb_fifo.sv dcb_rr_arb.sv dcb_out_tracker_alloc.sv dcb_out_tracker_answer.sv dcb_out_tracker_check.sv dcb_out_tracker_ack.sv dcb_out_tracker_err.sv dcb_out_tracker.sv dcb_contain_timers.sv dcb_out_timeout_harness.sv --top dcb_out_timeout_harness
read_slang dcb_pkg.sv dcb_out_timeout_props.sv --top dcb_out_timeout_props
hierarchy -top dcb_out_timeout_props
prep -top dcb_out_timeout_props

[files]
../rtl/dcb_pkg.sv
../rtl/dcb_fifo.sv
../rtl/dcb_rr_arb.sv
../rtl/dcb_out_tracker_alloc.sv
../rtl/dcb_out_tracker_answer.sv
../rtl/dcb_out_tracker_check.sv
../rtl/dcb_out_tracker_ack.sv
../rtl/dcb_out_tracker_err.sv
../rtl/dcb_out_tracker.sv
../rtl/dcb_contain_timers.sv
dcb_out_timeout_harness.sv
dcb_out_timeout_props.sv
