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
read_slang --ignore-assertions -f rtl/dcb_top.f dcb_out_timeout_harness.sv --top dcb_out_timeout_harness
read_slang -f rtl/dcb_top.f dcb_out_timeout_props.sv --top dcb_out_timeout_props
hierarchy -top dcb_out_timeout_props
prep -top dcb_out_timeout_props

[files]
rtl ../rtl
dcb_out_timeout_harness.sv
dcb_out_timeout_props.sv
