# Port B with a row of the mutant table (its faulty file in mutant/, placed there by
# scripts/mutants.py) against the design, 32 tracker entries, unbounded (abc pdr).
# Mutant M34 changes how an outbound entry allocated on port A in the same cycle is flagged for
# stage 2. Stage 2 lets an outbound entry block a far snoop only once its response has arrived,
# and the outbound tracker offers its lookup in the cycle it allocates the entry (alloc_fire),
# which also clears the entry's arrived mark, so that mark is low in the next cycle. The miter
# assumes this, and that port A allocates only an entry that is not valid and a CompAck move
# names a valid entry, which the outbound table and the conflict unit assert themselves
# (a_alloc_free_entry, a_ack_from_live). Without the arrived rule the proof fails.
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 6
timeout 540

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --ignore-assertions -f rtl/dcb_top.f -G DEPTH=32 -G LINE_W=6 --top dcb_conflict_port_b
hierarchy -top dcb_conflict_port_b
flatten
rename dcb_conflict_port_b dcb_conflict_port_b_gold
design -stash gold
read_slang --ignore-assertions rtl/dcb_pkg.sv rtl/dcb_conflict_pkg.sv rtl/dcb_pick_first.sv rtl/dcb_pick_encode.sv mutant.sv -G DEPTH=32 -G LINE_W=6 --top dcb_conflict_port_b
hierarchy -top dcb_conflict_port_b
flatten
rename dcb_conflict_port_b dcb_conflict_port_b_gate
design -copy-from gold -as dcb_conflict_port_b_gold dcb_conflict_port_b_gold
read_slang rtl/dcb_pkg.sv rtl/dcb_conflict_pkg.sv dcb_conflict_port_b_equiv.sv --top dcb_conflict_port_b_equiv
hierarchy -top dcb_conflict_port_b_equiv
prep -top dcb_conflict_port_b_equiv

[files]
rtl ../rtl
mutant.sv mutant/dcb_conflict_port_b.sv
dcb_conflict_port_b_equiv.sv
