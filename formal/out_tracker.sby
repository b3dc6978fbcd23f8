# Free expiries: a request is taken into the request register, allocated, looked up, sent,
# answered and freed in six cycles, with the free reported to the conflict unit in the next. A
# freed entry is offered again two cycles after its free, so twelve steps reach the same entry
# allocated and freed twice, and the CompAck table entry it moved into.
# Timed (OUT_TIMEOUT): with ticks at most 2 cycles apart, a count of 2 and at most 3 requests
# accepted in all, the bound is 24 cycles from the request's acceptance at the fabric port.
# After reset in step 0 the three requests can be accepted in steps 1 to 3, the watched one
# last in step 3. Its answer is due by step 27, so 30 steps show a late one.
[tasks]
bmc free prove
cover free reach
timeout_bmc timed prove
timeout_cover timed reach

[options]
prove: mode bmc
reach: mode cover
bmc: depth 12
cover: depth 14
timeout_bmc: depth 30
timeout_cover: depth 32
timeout 540

[engines]
prove: abc bmc3
reach: smtbmc yices

[script]
free: read_slang --ignore-assertions -f rtl/dcb_top.f dcb_out_tracker_harness.sv --top dcb_out_tracker_harness
free: read_slang -f rtl/dcb_top.f dcb_out_tracker_props.sv --top dcb_out_tracker_props
timed: read_slang --ignore-assertions -D OUT_TIMEOUT -f rtl/dcb_top.f dcb_out_tracker_harness.sv --top dcb_out_tracker_harness
timed: read_slang -D OUT_TIMEOUT -f rtl/dcb_top.f dcb_out_tracker_props.sv --top dcb_out_tracker_props
hierarchy -top dcb_out_tracker_props
prep -top dcb_out_tracker_props

[files]
rtl ../rtl
dcb_out_tracker_harness.sv
dcb_out_tracker_props.sv
