# The tracker is checked at 12 entries instead of 32. Fabric snoops still need ten free entries
# and the pipeline keeps eight for back-invalidations, so both kinds are taken at this size.
# Fabric snoops are admitted from a registered ready and pipeline entries are written a cycle
# after they are chosen, so cover reaches two allocations in one cycle in step 3, a free in
# step 5, a freed entry allocated again in step 7 and a free reported to the conflict unit in
# step 8. Depth 10 therefore checks every free up to two steps past the first reuse of an entry.
# A local-home snoop first joins another entry by a conflict result in step 6 (cover c_joined),
# so a_joined_kept checks such joins, with any entry named, for four steps. A join found by the
# filter pipeline needs more steps than this depth and is checked only by the tracker's own
# assertions in simulation.
# At 32 entries the abc engine spent most of its time in writing the AIG of the entry registers,
# so both tasks run smtbmc on the word-level model.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 10
timeout 1200

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --ignore-assertions -f rtl/dcb_top.f dcb_filter_snoop_harness.sv -G DEPTH=12 --top dcb_filter_snoop_harness
read_slang -f rtl/dcb_top.f dcb_filter_snoop_props.sv -G DEPTH=12 --top dcb_filter_snoop_props
hierarchy -top dcb_filter_snoop_props
prep -top dcb_filter_snoop_props

[files]
rtl ../rtl
rtl/dcb_ram_1r1w.sv dcb_ram_1r1w_open.sv
dcb_filter_snoop_harness.sv
dcb_filter_snoop_props.sv
