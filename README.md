# Dunnville-CCB

Dunnville-CCB is a two-socket cache-coherence bridge written in SystemVerilog.
It joins the coherent fabric of one socket to a point-to-point link whose far
end is the other socket's bridge. It moves one 64-byte flit each way per clock,
keeps up to 128 outbound and 128 inbound transactions in flight, holds a
32K-line inclusive filter of local lines held by the far socket, and treats the
far socket as untrusted input.

```
 local fabric                                                        link
 request in ──┐                                       dcb_link  ┌──> flit out
 snoop in ────┤                 ┌─> dcb_out_tracker ──┐         │    credits in
 response in ─┼─> dcb_fab_in ───┼─> dcb_in_tracker ───┼─> dcb_link_tx
 data in ─────┘                 └─> dcb_remote ───────┘
                                    (dcb_filter) ^
                        dcb_conflict <┘   └── dcb_link_rx <──────── flit in
 request out <─┐                                                     credits out
 snoop out   <─┼── dcb_fab_out <── trackers, filter
 response out <┤
 data out    <─┘        dcb_contain (timers, Cancel, error log, drain)
                        dcb_regs (APB: configuration, status, log, counters)
```

The top level joins three blocks: `dcb_link` (link receive and transmit),
`dcb_local` (the fabric input and output stages around `dcb_trackers`, which
holds both trackers, the conflict unit and `dcb_remote`) and `dcb_control`
(containment and the registers).

The specification is `doc/interface.rst`. The internal structure is in
`doc/microarchitecture.rst`, the review of the plan and of later changes with
their covering tests is in `doc/design_review.rst`, and coverage and the test
plan's cover points are in `doc/verification.rst`. Software sees the block
through `sw/dcb_regs.h`.

## Features

- Link receive with descrambling, classification of every flit by sync, control
  CRC, group and slot CRCs and data count, a per-line CRC-7 check of every data
  flit, a 128-entry header pool shared by REQ, SNP and RSP with a floor per
  class, a 128-line data pool, a linked queue of its own for every consumer of
  each pool so that a stalled consumer never holds back another, credit return
  with the initial grant after link up and recovery of lost credits from
  running counts.
- Link transmit with per-class send queues, responses ahead of snoops ahead of
  requests with an anti-starvation slot, up to 20 data lines per header flit,
  credit counters that refuse and log returns above the far pool size, and a
  credit-wait timeout.
- Outbound tracker with generation tags and stale marks, CompAck table, and
  every local request flow, including WriteDataCancel from a cache whose
  WriteBack data a snoop took. Inbound tracker with reverse tag maps, a snoop floor
  and every far request and snoop flow.
- Conflict unit with two-stage address match on two lookup ports, per-line waits
  served in arrival order, snoop ordering by the response-arrived mark, deferral
  and joins.
- Remote filter of FILTER_SETS sets by 16 ways in banked one-port RAM with a
  write queue, snoop before read, pinned victims, back-invalidation, the
  eviction race with a far WriteBack and the link-down sweep.
- Containment with per-entry timers, Cancel and CancelAck, the error log with a
  count of records lost at full unit queues, link-down drain with the fabric
  flush, and quiesce. APB registers with a C header.
- Every handshake between units has a register on at least one side, except the
  paths listed under Known issues.

Parameters tested across their range: TRACKER_DEPTH 32 to 256, FILTER_SETS 256
to 4,096, PA_WIDTH 44 to 52. `make lint` builds all three corners, and the
filter unit testbench runs at 256, 2,048 and 4,096 sets. `make test-corners`
runs a reduced two-socket list at the small corner (32, 256, 44) and the large
corner (256, 4,096, 52), outside CI (see Known issues).

## Running

    make lint elab test

`.ci/run` installs what it needs and runs three parts side by side, each
with its own log and exit status: `make lint elab test` followed by
`make coverage-report`, `make formal`, and `make mutants` (the deliberate test
bugs of `dv/mutants/mutants.tsv`, armed in one copy of `rtl/` and selected one
at a time at run time, never in `rtl/` itself). `make test` builds the
two-socket testbench once, with coverage, and the test results and the
coverage figures both come from its one run of the list. Other targets, run
outside CI: `make top-one TEST=<name>` (one test on a build without
coverage), `make soak` (a long contention run), `make test-corners`,
`make model` (rumur protocol models), `make synth` (stock OpenROAD flow
synthesis at the default size with the units kept as modules, then
slow-corner timing), `make synth-units` (each unit synthesized alone at the
default sizes and timed at the slow corner against `syn/units/constraint.sdc`),
`make pnr` and `make pnr-check` (unit-by-unit layout at reduced sizes),
`make gl-netlist`, `make gl-sta`, `make gl-x` and `make gl-test` (the reduced
top at gate level), `make formal-one PROOF=<file>:<task>` (one proof) and
`make formal-sim` (the formal properties as concurrent assertions in
Verilator). The test runner takes `TEST_LIMIT` (seconds per test, 600 by
default, 1,200 in `.ci/run` because its tests run instrumented) and
`TEST_JOBS` (tests run at once).

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| fabric request to link flit, uncontended | at most 8 cycles | 7 cycles | `make test` (test `latency`) |
| link data flit to fabric data, uncontended | at most 8 cycles | 7 cycles | `make test` (test `latency`) |
| read data cycles, 128 reads outstanding, 100-cycle round trip, footprint within the far filter | at least 95% | 95.2% (20.0 lines per header flit, 128 reads outstanding) | `make test` (test `throughput`) |
| read data cycles with the far filter full (every read costs a back-invalidation) | reported only | 43.2% (1.0 line per header flit, one back-invalidation per read) | `make test` (test `throughput_filter_full`) |
| injected bad messages logged with the right cause | at least 99% | 210 of 210 (seed 1), 269 of 269 (seed 2), with the testbench link keeping the link's order | `make test` (tests `faults`, `faults_s2`) |
| RTL line and branch coverage over the CI test list | at least 90% each | 97.1% of lines (1,810 of 1,864), 96.5% of branches (1,295 of 1,342) | `make test` then `make coverage-report` |
| test plan cover points | every point hit | 92 of 94 hit, 2 listed as known misses | `make test` then `make coverage-report` |
| mutant rows killed by the test named in their row | every row killed or proved equivalent, at most two waived | 27 of 30 killed (M35, drawn after the table's run, killed by `scripts/mutants.py run M35`), 1 proved equivalent (M34), 2 waived | `make mutants` |
| worst setup slack at 575 MHz, slow corner, after synthesis | 0 ps or more | -2,911 ps with the ABC area script on this revision's RTL before the late-answer change (best figure -1,198 ps, an older tree mapped with the speed script) | `make synth` |
| cells after synthesis, default sizes | | 1,192,254 (2.15E+05 µm²), ABC area script, same RTL as the slack above | `make synth` |
| worst setup slack at 575 MHz, slow corner, reduced top (TRACKER_DEPTH 32, FILTER_SETS 256, PA_WIDTH 52), ABC area script | 0 ps or more | -2,835 ps, on this revision's RTL before the WriteDataCancel and late-answer changes | `make gl-sta` |
| cells after synthesis, reduced top | | 808,725, same RTL as the slack above | `make gl-netlist` |
| worst setup slack per unit at 575 MHz, slow corner, default sizes, ABC area script, unit SDC, on the RTL before this revision's redesign | 0 ps or more | conflict unit -960.3, link transmit -924.5, outbound tracker -845.9, inbound tracker -762.1, link receive -308.9, fabric input -188.7, registers -125.3; remote filter, containment and fabric output did not finish | `make synth-units` |
| cells per unit after synthesis, default sizes, same RTL as the row above | | link receive 304,021 (header pool 186,471), conflict unit 250,772, inbound tracker 170,481, outbound tracker 90,641, link transmit 76,352, fabric input 17,552, registers 7,092 | `make synth-units` |
| gate-level reset from X in Icarus, reduced top | every control output known | known after 8 reset cycles, on the RTL before this revision's changes | `make gl-x` |

## Verification

| check | what runs |
|---|---|
| unit testbenches | link receive pools (every consumer stalled in turn), remote filter (three sizes, with the eviction races), conflict unit (waiter order) |
| register header | `sw/dcb_regs.h` against the register block |
| two-socket testbench | directed cases in `dv/tests/cases/`, random traffic with backpressure, random contention on hot lines of both homes at link delays of 1, 20 and 100 cycles (with one-set, paired-WriteBack, held-snoop and imprecise-home variants, two heavy-load seeds that make caches cancel WriteBack data, and a link-down seed), directed cover-point tests (pool overrun, credits at zero, exhausted generations, repeated far tags, link down swept across chosen tracker states, each bridge reset alone), late snoop data after a resent snoop, local-home snoops swept across the end of a back-invalidation, the bad-input stream with the fault matcher, registers over APB, latency and throughput, with the formal properties bound as concurrent assertions |
| formal | SymbiYosys at small sizes: entries freed once (outbound tracker and CompAck table to depth 12, inbound tracker to depth 9), one transaction per line per direction (conflict unit, depth 9), transmit credits (k-induction), receive credit room and both pools (link receive depth 8, header pool depth 5), answer within the timeout bound (outbound tracker with its timers, depth 28), snoop tracker freed once and a joined snoop keeps its entry (12 entries, depth 8), and mutant M34 equivalent to conflict port B under the outbound tracker's arrived rule (abc pdr, unbounded). |
| coverage | line and branch coverage of `rtl/` and the cover points of `doc/verification.rst` |
| mutants | `make mutants`: the 30 rows of `dv/mutants/mutants.tsv` against the test or equivalence proof named in each row |
| protocol models | `make model`: message-level and pipeline-level rumur models |

## Known issues

Tests that fail stay in the suite. Each is listed with its reason in
`dv/tests/known_failures.list`, as are the cover points no test reaches yet;
they run in CI and do not fail it. This revision is not releasable: timing at
575 MHz is not met, only the registers have signed off in layout on this
revision, and the gate-level test has not run.

- A reset of a bridge alone, without a drain first, loses the lines of its
  socket that the far socket holds E. They read back later with the home's older
  value, unpoisoned. The specification's reset section states this and requires
  software to clear `CTRL.LINK_EN` and wait for `STATUS.QUIESCED` before such a
  reset, so that the drain poisons those lines. `reset_mid` and
  `reset_first_access` reset without a drain and expect the loss.
- Timing at 575 MHz is not met. The miss was listed after two real attempts
  with its best figure, -1,198 ps worst setup slack at the slow corner after
  synthesis of the full design (`make synth`, on an older tree mapped with
  the speed script). The full design on the RTL before this revision's
  redesign times at -2,911 ps (`make synth`, ABC area script, 1,192,254 cells),
  and the reduced top at -2,835 ps (`make gl-sta`). Those worst paths run
  from the filter store's write-queue set register through the filter's
  decision into the snoop tracker's entry update. This revision redesigns that
  logic: the filter's result stage is split so that the tag compare and the
  hit, valid and E masks are registered before the decision, the inbound
  tracker's pin-way compare is registered, the snoop tracker's entry update is
  per-entry next-state logic, the outbound, inbound and conflict tables decode
  every event per entry, the header pool writes through a one-hot slot decode
  and reads queue heads through a one-hot head, and conflict port A offers its
  result whatever the outbound tracker's hold. Synthesized alone at the
  default sizes, the decision stage gains 70 ps (+794.0 ps), the filter store
  keeps +86.3 ps, the outbound tracker table goes from -210.7 to +101.8 ps and
  the inbound tracker table from +143.7 to +277.9 ps. The header pool at 32
  entries goes from 52,191 to 32,411 cells and from -10.8 to +8.0 ps. These
  are module runs with the stock flow and the layout SDC, made by hand during
  the redesign. `make synth-units`, whose table above was measured on the
  RTL before the redesign, and a full-size `make synth` have not yet run on
  this revision, so the redesign's effect on the unit and block figures is not
  measured. The failing paths of that table are the conflict unit's port B
  result into the inbound table's successor update (-852.7 ps register to
  register), link transmit's send queue read pointer into its credit counters
  (-335 ps), and port paths that cross a neighbouring unit in the same cycle.
  The crossings of two unit boundaries in one cycle around the outbound
  tracker, containment and the registers are now registered. Timer expiries
  leave containment from a register, and each tracker drops an expiry for the
  entry whose timer start it gave in the previous cycle. The request register
  moved from the fabric input into the outbound tracker, which compares its
  waiting WriteBacks with the taken line itself and offers the port A lookup
  from its own registers. The outbound entry frees and CompAck-table
  allocations reach the conflict unit from registers. A read is reported free
  when it moves into the CompAck table, so the read loop keeps its length,
  and any other entry freed with no other entry free is offered again one
  cycle later than before. Containment registers the log pop. The
  conflict unit's side of the free vector is unchanged. Measured alone with
  `make synth-unit-<unit>` (ABC area script, slow corner) on this revision:
  outbound tracker 90,438 cells and -281.6 ps (from -758.5 ps on the tree
  before), its worst paths from the data-flit-sent stream (`i_sent`) through
  the 128-way state select into the answer flags; fabric input 17,128 cells
  and +412.6 ps; registers 7,149 cells and +30.5 ps; containment 79,225 cells
  and -498.4 ps (from -607.3 ps), its worst path from the units' fault
  streams through the drop count of a full merge queue to `o_rec_lost`.
- The filter holds a lookup of a set in the cycle after a lookup of the same
  set, so back-to-back accesses to one set run at half rate. Lookups of other
  sets start every cycle, and the throughput and latency figures above are
  unchanged.
- A far WriteBack that misses the filter while a back-invalidation of its
  line waits is answered as held E with way 0, and the inbound tracker may
  then pin way 0 of that set for it. This could keep an unrelated line held E
  out of the drain sweep's mask while the set is cleared. It was seen by
  reading the RTL and has not been worked through or tested.
- The header pool merges the next-pointer writes of one flit without
  priority, which relies on the link addresses of one cycle being distinct.
  An assertion checks it in simulation only, because the pool's proof reads
  the RTL without assertions.
- Layout (`make pnr`) now lays out each unit whole at reduced sizes: link
  transmit (QUEUE_DEPTH 8, DATA_DEPTH 32), registers (TRACKER_DEPTH 32,
  FILTER_SETS 256, PA_WIDTH 44), fabric input and output (LINE_W 38),
  containment (TRACKER_DEPTH 32), both trackers and the conflict unit
  (TRACKER_DEPTH 32, LINE_W 38) and the remote filter with its macros
  (FILTER_SETS 256, LINE_W 38). Link receive runs at its default sizes,
  because the header pool depth and the snoop tracker depth are package
  constants and no unit takes them as parameters, so link receive and the
  filter cannot yet be reduced below about 40,000 cells. The minimum input
  delay is 32 ps, the smallest fast-corner clock-to-output delay of the
  library's flops, and the minimum output delay of 20 ps has no written
  reason yet. Cells after synthesis (`make pnr-synth-<unit>`): registers
  4,448, fabric input 14,056, fabric output 16,630. The registers sign off
  at both corners on this revision's RTL (`make pnr-regs`, then the check of
  `make pnr-check` for that unit): 4,573 cells, every net routed, no DRC
  violation, worst setup slack 115.7 ps at WC and 520.7 ps at BC, worst hold
  slack 45.7 ps at WC and 38.6 ps at BC. `make pnr-check` as a whole fails,
  because no other unit has finished layout on this revision. The three
  units that signed off on earlier trees (link receive credits, link receive
  errors, link transmit credits) were parts of units now laid out whole.
- Gate level: `make gl-test` now compiles the netlist model without C++
  optimization to shorten its build. It has not built or run. On the RTL
  before this revision's redesign, `make gl-netlist` synthesized the reduced
  top in about 75 minutes (808,725 cells, the header pool alone 186,507) and
  `make gl-x` passed (every control output known after 8 reset cycles,
  started from X in Icarus). Neither has run on this revision.
- M07 and M23 are waived with their reasons in `dv/mutants/waivers.tsv`. M22
  left the table because the split filter stage removed its line, and M35 was
  drawn for the filter in its place.
- Three contention seeds with a faulty far side (`race_d20_s51_far_faults`,
  `race_d1_s52_far_faults`, `race_d100_s53_far_faults`) fail. Their far side
  repeats tags and answers late, and the link goes down several times without
  an injected cause. After a link up one bridge logs CancelAcks as orphan
  responses, and two seeds fail the answer-time assertion after such a link
  down. The likely cause is in the stimulus (WriteBacks queued before the
  late window reach the held home and time out), but no analysis has
  confirmed it. The link monitor's check of a CompData_E against a
  ReadShared compares tags without generations and raises false alarms when
  a timed-out ReadUnique's tag is reused. Conflict row 5 is hit in random
  traffic by `race_d20_s51_far_faults`, and row 13 is still reached only by
  the directed test `late_home`.
- The test plan figure above predates `linkdown_sweep_drop` and the present
  `linkdown_poison_full`, which reach the points `down.out.drop` and
  `down.in.poison`. A coverage build ran only those two tests and hit both,
  and the whole coverage run has not been repeated.
- The testbench link now keeps the link's order in every test. The cases
  that used to reach their race only through a message passing an earlier one
  were reworked (`model_victim_under_snoop` now holds a fabric output
  instead). The order-dependent logic found in link receive, both trackers,
  the conflict unit and the filter is listed in the microarchitecture under
  Message order, and none of it serves only such orders. The search was not
  a line-by-line review of those units.
- The parameter corners are not in CI and have not run on this revision. At
  the small corner `make corner-small` passed all 39 of its tests on the
  previous revision, and at the large corner `make corner-large` passed all 41
  with 1,800 s per test on an older one.
- `.ci/run` took 37 minutes on a clean clone of this revision's RTL with an
  empty HOME (tests 2,214 s, mutants 2,212 s and formal 615 s side by side),
  against an aim of half an hour, while four unit syntheses, two layouts and
  three proof runs from outside it shared the 8-core machine. No unloaded run
  has been timed. In that run the outbound tracker's timeout proof (depth 27,
  abc bmc3) stopped at its 540 s limit at depth 25. Of three runs of the same
  proof made beside it on the same loaded machine, one passed and two stopped
  at the limit, and one of those was on the RTL before this revision. On the
  final tree with the machine nearly idle, `make formal` (four proofs at once)
  passed all 16 tasks, the timeout proof in 213 s. The proof took 240 to
  510 s on earlier revisions and passed in every earlier CI run. The tests now run at lower priority than the proofs so that the proofs
  keep whole cores. No other engine was faster.
- The message-level rumur model runs its WriteBack-in-fabric variant in
  `make model` with one requesting core in socket 0 (391,882 states). The cut
  leaves out the states where both cores of socket 0 hold or request the line
  while a WriteBack waits in the fabric, which the model still checks without
  that variant. The pipeline model does not include the per-line waiter
  queues, the registered readies of the conflict unit or the filter's
  same-set hold.
- WriteDataCancel reaches the bridge only from the heavy contention seeds
  (`race_heavy_s7`, `race_heavy_s11`, 7 to 11 cancels each), because the
  directed cases cannot hold a WriteBack in the fabric while a snoop takes its
  data. A far Cancel that names a WriteBack whose WriteDataCancel was already
  taken still removes the filter entry, which a correct far bridge never
  causes.
- The RTL is about 21,600 lines against the requirements' guide of 7,000 to
  9,000. Every file is within about 600 lines of logic.
