# Mutants

`mutants.tsv` lists deliberate test bugs: one-line faults in the RTL, each with
its old text, new text and the test that must catch it. `scripts/mutants.py draw`
adds rows (lines drawn with shuf, the fault picked from a fixed list of
operators). The product RTL is never changed.

`make mutants` (`scripts/mutants.py run`) copies the tree to
`build/mutants/armed/` and arms every row there: the expression around the
row's fault is replaced by a choice between the faulty and the original
expression, made on a package variable that the simulation sets from
`+mutant=N`. Each testbench named in the table is then built once, every test
is first run with no row active and must pass, and each row's test is run
again with only that row active. A row counts exactly as if its line had been
edited in a copy of its own, and `scripts/mutants.py run --copies` does that
instead, building one copy per row, for a check of a single row.
`scripts/mutants.py apply ID DIR` leaves such a copy in `DIR` for trying other
tests on it.

The file and line of a row are where it was drawn. Because units are split and
edited after the draw, the script finds the row's old text among the files of
its unit (`rtl/<unit>*.sv`), with spacing ignored because Verible realigns
lines. Where the same text occurs more than once, the neighbouring lines kept
in `anchors.tsv` pick the place, then the drawn file and line. A row whose old
text is gone or cannot be placed fails the run.

A row whose test reads `equiv:` with an sby file and task (for example
`equiv:conflict_port_b_equiv:prove`) is proved equivalent instead of run. The
script copies the tree to `build/mutants/<id>/`, writes the row's file with the
fault in place to `formal/mutant/` of the copy, and runs that task there, which
reads the design from `rtl/` and the faulty file beside it. The proof states the
context under which the two agree, and its sby file gives the reason for each
assumption. Only a proof that passes counts. A failed proof leaves the row a
survivor, and one that times out or stops with an error is not run.

Builds and simulations run in parallel (`MUTANT_WORKERS`, by default half the
cores), each build with `JOBS` jobs.

| verdict | meaning |
|---|---|
| killed | the test failed with a check, an assertion or its cycle watchdog |
| equivalent | the row's equivalence proof passed |
| survived | the test passed |
| crash | the test stopped without a failed check, not a kill |
| no-build, timeout | the testbench did not build, or the run passed the wall-clock limit, not a kill |
| base-failed | the test failed with no row active, so its rows were not judged |
| gone, ambiguous, not-applied | the old text was not found, not placed, or could not be armed |

A survivor is killed by a new test named in its row, or proved equivalent. At
most two survivors are waived, each with its reason in `waivers.tsv`. A
survivor listed as `mutant:` and its id, with a reason, in
`dv/tests/known_failures.list` is printed as a known survivor and does not fail
the run; it still needs a test.

## Removed rows

| id | reason |
|---|---|
| M09 | the line was removed when the outbound tracker was split; the pipeline-empty term became the busy outputs of its parts. M31 was drawn for the same unit. |
