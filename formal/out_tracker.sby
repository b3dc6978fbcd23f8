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
read_slang --ignore-assertions dcb_pkg.sv dcb_out_tracker_pkg.sv dcb_fifo.sv dcb_rr_arb.sv dcb_skid.sv dcb_pick_staged.sv dcb_out_tracker_alloc.sv dcb_out_tracker_answer.sv dcb_out_tracker_check.sv dcb_out_tracker_ack.sv dcb_out_tracker_err.sv dcb_out_tracker_send.sv dcb_out_tracker_recv.sv dcb_out_tracker.sv dcb_out_tracker_harness.sv --top dcb_out_tracker_harness
read_slang dcb_pkg.sv dcb_out_tracker_props.sv --top dcb_out_tracker_props
hierarchy -top dcb_out_tracker_props
prep -top dcb_out_tracker_props

[files]
../rtl/dcb_pkg.sv
../rtl/dcb_out_tracker_pkg.sv
../rtl/dcb_rr_arb.sv
../rtl/dcb_skid.sv
../rtl/dcb_pick_staged.sv
../rtl/dcb_out_tracker_alloc.sv
../rtl/dcb_out_tracker_answer.sv
../rtl/dcb_out_tracker_check.sv
../rtl/dcb_out_tracker_ack.sv
../rtl/dcb_out_tracker_err.sv
../rtl/dcb_out_tracker_send.sv
../rtl/dcb_out_tracker_recv.sv
../rtl/dcb_fifo.sv
../rtl/dcb_out_tracker.sv
dcb_out_tracker_harness.sv
dcb_out_tracker_props.sv
