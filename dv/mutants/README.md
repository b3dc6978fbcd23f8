# Mutants

`mutants.tsv` lists deliberate test bugs: one-line faults in the RTL, each with
its old text, new text and the test that must catch it. `scripts/mutants.py draw`
adds rows (lines drawn with shuf, the fault picked from a fixed list of
operators), and `make mutants` (`scripts/mutants.py run`) applies each row to a
copy of the tree under `build/mutants/` and runs its test there. The product RTL
is never changed.

The file and line of a row are where it was drawn. Because units are split and
edited after the draw, the script finds the row's old text among the files of
its unit (`rtl/<unit>*.sv`). Where the same text occurs more than once, the
neighbouring lines kept in `anchors.tsv` pick the place, then the drawn file and
line. A row whose old text is gone or cannot be placed fails the run.

Each copy is built with light C++ optimization, because the single test of a row
is short. Copies are built in parallel (`MUTANT_WORKERS`, by default half the
cores, each build with two jobs). When ccache is installed, the first top-level
copy is built alone and the others reuse its testbench objects, which are the
same in every copy and take most of the compile time.

| verdict | meaning |
|---|---|
| killed | the test failed with a check, an assertion or its cycle watchdog |
| survived | the test passed |
| crash | the test stopped without a failed check, not a kill |
| no-build, timeout | the copy did not build, or the run passed the wall-clock limit, not a kill |
| gone, ambiguous | the old text was not found, or not placed |

A survivor is killed by a new test named in its row, or proved equivalent. At
most two survivors are waived, each with its reason in `waivers.tsv`.

## Removed rows

| id | reason |
|---|---|
| M09 | the line was removed when the outbound tracker was split; the pipeline-empty term became the busy outputs of its parts. M31 was drawn for the same unit. |
A survivor listed as `mutant:` and its id, with a reason, in
`dv/tests/known_failures.list` is printed as a known survivor and does not fail
the run; it still needs a test.
