# Five steps reached two allocations in one cycle (step 2) and a free (step 4) before the unit was
# split and its frees registered, but not a free reported to the conflict unit (cover c_freed).
# The cover task has not been run on the split unit. Even with the unit read alone and the RAM
# replaced by a stand-in, the front end took 17 minutes on a loaded machine, most of it writing
# the AIG of the entry registers. The proof is therefore kept out of make formal and is run by
# hand with make formal FORMAL_PROOFS=filter_snoop:bmc.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 5
cover: mode cover
cover: depth 5
timeout 1800

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --ignore-assertions -f rtl/dcb_top.f dcb_filter_snoop_harness.sv --top dcb_filter_snoop_harness
read_slang -f rtl/dcb_top.f dcb_filter_snoop_props.sv --top dcb_filter_snoop_props
hierarchy -top dcb_filter_snoop_props
prep -top dcb_filter_snoop_props

[files]
rtl ../rtl
rtl/dcb_ram_1r1w.sv dcb_ram_1r1w_open.sv
dcb_filter_snoop_harness.sv
dcb_filter_snoop_props.sv
