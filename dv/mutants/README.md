# Mutants

`mutants.tsv` lists deliberate test bugs: one-line faults in the RTL, each with
its old text, new text and the test that must catch it. `scripts/mutants.py draw`
adds rows (lines drawn with shuf, the fault picked from a fixed list of
operators), and `scripts/mutants.py run` applies each row to a copy of `rtl/`
under `build/mutants/` and runs its test. The product RTL is never changed. A
row is killed when its test fails, its cycle watchdog included; a build error or
a wall-clock time-out is not a kill. Waived survivors, at most two, are listed
in `waivers.tsv` with their reason.
