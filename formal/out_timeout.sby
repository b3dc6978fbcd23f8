# With ticks at most 2 cycles apart, a count of 2 and at most 3 requests accepted in all, the
# bound is 22 cycles. After reset in step 0 the three requests can be accepted in steps 1 to 3,
# the watched one last in step 3. Its answer is due by step 25, so 27 steps show a late one.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 27
cover: mode cover
cover: depth 30
timeout 540

[engines]
bmc: abc bmc3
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
