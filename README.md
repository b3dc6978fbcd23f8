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

`.ci/run` installs what it needs and runs `make lint elab test`, then
`make formal`, `make coverage` and `make mutants` (the deliberate test bugs of
`dv/mutants/mutants.tsv`, armed in one copy of `rtl/` and selected one at a
time at run time, never in `rtl/` itself). Other targets, run outside CI:
`make soak` (a long contention run), `make test-corners`, `make model` (rumur
protocol models), `make synth` (stock OpenROAD flow synthesis at the default
size with the units kept as modules, then slow-corner timing), `make pnr` and
`make pnr-check` (unit-by-unit layout at reduced sizes), `make gl-netlist`,
`make gl-sta`, `make gl-x` and `make gl-test` (the reduced top at gate level),
`make formal-one PROOF=<file>:<task>` (one proof) and `make formal-sim` (the
formal properties as concurrent assertions in Verilator). The test runner
takes `TEST_LIMIT` (seconds per test, 600 by default) and `TEST_JOBS` (tests
run at once).

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| fabric request to link flit, uncontended | at most 8 cycles | 7 cycles | `make test` (test `latency`) |
| link data flit to fabric data, uncontended | at most 8 cycles | 7 cycles | `make test` (test `latency`) |
| read data cycles, 128 reads outstanding, 100-cycle round trip, footprint within the far filter | at least 95% | 95.2% (20.0 lines per header flit, 128 reads outstanding) | `make test` (test `throughput`) |
| read data cycles with the far filter full (every read costs a back-invalidation) | reported only | 43.2% (1.0 line per header flit, one back-invalidation per read) | `make test` (test `throughput_filter_full`) |
| injected bad messages logged with the right cause | at least 99% | 229 of 229 (seed 1), 239 of 239 (seed 2) | `make test` (tests `faults`, `faults_s2`) |
| RTL line and branch coverage over the CI test list | at least 90% each | 97.5% of lines (1,762 of 1,808), 96.7% of branches (1,286 of 1,330) | `make coverage` |
| test plan cover points | every point hit | 92 of 94 hit, 2 listed as known misses | `make coverage` |
| mutant rows killed by the test named in their row | every row killed or proved equivalent, at most two waived | 27 of 30 killed, 1 proved equivalent (M34), 2 waived (M12 killed by `scripts/mutants.py run M12` after the table's run) | `make mutants` |
| worst setup slack at 575 MHz, slow corner, after synthesis | 0 ps or more | -2,911 ps with the ABC area script on this revision's RTL before the late-answer change (best figure -1,198 ps, an older tree mapped with the speed script) | `make synth` |
| cells after synthesis, default sizes | | 1,192,254 (2.15E+05 µm²), ABC area script, same RTL as the slack above | `make synth` |
| worst setup slack at 575 MHz, slow corner, reduced top (TRACKER_DEPTH 32, FILTER_SETS 256, PA_WIDTH 52), ABC area script | 0 ps or more | -2,835 ps, on this revision's RTL before the WriteDataCancel and late-answer changes | `make gl-sta` |
| cells after synthesis, reduced top | | 808,725, same RTL as the slack above | `make gl-netlist` |
| gate-level reset from X in Icarus, reduced top | every control output known | known after 8 reset cycles, on the RTL before this revision's changes | `make gl-x` |

## Verification

| check | what runs |
|---|---|
| unit testbenches | link receive pools (every consumer stalled in turn), remote filter (three sizes, with the eviction races), conflict unit (waiter order) |
| register header | `sw/dcb_regs.h` against the register block |
| two-socket testbench | directed cases in `dv/tests/cases/`, random traffic with backpressure, random contention on hot lines of both homes at link delays of 1, 20 and 100 cycles (with one-set, paired-WriteBack, held-snoop and imprecise-home variants, two heavy-load seeds that make caches cancel WriteBack data, and a link-down seed), directed cover-point tests (pool overrun, credits at zero, exhausted generations, repeated far tags, link down swept across chosen tracker states, each bridge reset alone), late snoop data after a resent snoop, local-home snoops swept across the end of a back-invalidation, the bad-input stream with the fault matcher, registers over APB, latency and throughput, with the formal properties bound as concurrent assertions |
| formal | SymbiYosys at small sizes: entries freed once (outbound tracker and CompAck table to depth 10, inbound tracker to depth 9), one transaction per line per direction (conflict unit, depth 9), transmit credits (k-induction), receive credit room and both pools (link receive depth 8, header pool depth 5), answer within the timeout bound (outbound tracker with its timers, depth 27), snoop tracker freed once and a joined snoop keeps its entry (12 entries, depth 8), and mutant M34 equivalent to conflict port B under the outbound tracker's arrived rule (abc pdr, unbounded). |
| coverage | line and branch coverage of `rtl/` and the cover points of `doc/verification.rst` |
| mutants | `make mutants`: the 30 rows of `dv/mutants/mutants.tsv` against the test or equivalence proof named in each row |
| protocol models | `make model`: message-level and pipeline-level rumur models |

## Known issues

Tests that fail stay in the suite. Each is listed with its reason in
`dv/tests/known_failures.list`, as are the cover points no test reaches yet;
they run in CI and do not fail it. This revision is not releasable: timing at
575 MHz is not met, layout has signed off only three small units, and the
gate-level test has not run.

- A reset of a bridge alone, without a drain first, loses the lines of its
  socket that the far socket holds E. They read back later with the home's older
  value, unpoisoned. The specification's reset section states this and requires
  software to clear `CTRL.LINK_EN` and wait for `STATUS.QUIESCED` before such a
  reset, so that the drain poisons those lines. `reset_mid` and
  `reset_first_access` reset without a drain and expect the loss.
- Timing at 575 MHz is not met, and after two real attempts the miss is listed
  with its best figure: -1,198 ps worst setup slack at the slow corner after
  synthesis of the full design (`make synth`, on an older tree). On this
  revision's RTL before the WriteDataCancel and late-answer changes, the
  reduced top (TRACKER_DEPTH 32, FILTER_SETS 256, PA_WIDTH 52) mapped with the
  ABC area script times at -2,835 ps (`make gl-sta`). Its worst paths start at
  the filter store's write-queue set register and run through the filter's
  decision logic and the snoop tracker's entry update into the snoop tracker's
  wake output and its generations-exhausted register, so the filter's lookup
  result and the snoop tracker's update share one cycle. The full design
  (`make synth`, ABC area script, 75 minutes, 1,192,254 cells) times at
  -2,911 ps on the same paths. The area script is what lets the snoop
  tracker's entry array map at all (the speed script ran for over an hour on
  it), and it gives slower logic than the speed script that measured -1,198 ps.
  Paths that also cross two unit boundaries in one cycle: the filter's pin
  set goes through the inbound tracker's compare and back, the timer start and
  stop events of all three trackers go through containment and back as the
  expiry, link enable and port A's ready reach the fabric input through the
  outbound tracker's request ready, the request in the fabric input's register
  reaches port A's stage 1 through the outbound tracker, and an outbound entry
  freed by an expiry or the drain reaches the conflict unit's free vector in
  the cycle of the update.
- Layout (`make pnr`) runs unit by unit at reduced sizes (TRACKER_DEPTH 32,
  FILTER_SETS 256, PA_WIDTH 44 where the unit has them). The conflict unit, the
  inbound tracker and link transmit are laid out as their submodules, and the
  logic in their own top files is not laid out. Port delays are measured from a
  clock pin of the unit, because clock insertion delay grows from about 60 ps
  to 170 ps at the fast corner with unit size. The minimum input delay of 15 ps
  (clock-to-output only) is an estimate. Three units sign off at both corners
  with every net routed and no DRC violation (`make pnr-check`): link receive
  credits (2,357 cells, 44.0 ps worst setup slack at WC), link receive errors
  (4,843 cells, 575.3 ps) and link transmit credits (1,828 cells, 476.3 ps).
  The outbound tracker (32,384 cells at global routing) passes after global
  routing with 7.3 ps setup slack at WC on `o_look_free` from `i_dat_ready`, a
  same-cycle path through the link-data skid and the response order in
  `dcb_out_tracker_recv`. Its detailed routing stopped during pin
  access without a result, so it does not sign off. No
  other unit has run on this revision, and the remote filter
  with its macros has never run.
- Gate level: on the RTL before this revision's changes, `make gl-netlist`
  synthesizes the reduced top in about 75 minutes (808,725 cells, the header
  pool alone 186,507) and `make gl-x` passes (every control output known after 8 reset cycles, started from X in
  Icarus). `make gl-test` has not run: Verilator had not finished building the
  two-socket testbench around the netlist after 26 minutes and 9 GB.
- M07 and M23 are waived with their reasons in `dv/mutants/waivers.tsv`. The
  last whole-table run (498 s with four workers, `make mutants`) came before
  `wb_taken_unsent`, the test that now kills M12, which was then run alone.
- Two cover points are not reached. `down.in.poison`: the expired WriteData
  wait leaves POISON within a few cycles because the write buffer to the home
  has room, and no test fills that buffer at link down. `down.out.drop`: the
  drain waits for the WriteData of a WriteBack given CompDBID (the
  specification's drain section), so no link down yet finds an outbound entry
  still in DROP. Conflict rows 5 and 13 are reached only
  by directed tests (`dup_far_tag`, `late_home`), not by random traffic,
  because the contention tests model no faulty far side and no resent snoop.
- `.ci/run` took 41 minutes on a clean clone on this 8-core machine while a
  synthesis and a layout run shared it, against an aim of half an hour. The
  two top-level testbench builds (test and coverage) and the formal proofs
  take most of it.
- Tests other than the late snoop tests hold messages in the testbench link
  and let later messages pass them, which the specification's link never does.
  Their results stand, but they also exercise orders that cannot occur.
- The parameter corners are not in CI. At the small corner `make corner-small`
  passes all 39 of its tests on this revision. At the large corner
  `make corner-large` passed all 41 tests with 1,800 s per test
  (`CORNER_LIMIT_large`) on this revision's RTL before the WriteDataCancel,
  timeout-record and late-answer changes, and has not run since; the longest
  test was `throughput_filter_full` at 359 s on a loaded machine.
- The outbound tracker's timeout proof (depth 27, abc bmc3) takes 240 to 510 s
  against the 540 s limit of its task and can time out on a loaded machine. No
  other engine was faster.
- The message-level rumur model checks only its configuration without faults and
  timeouts within five minutes. Its WriteBack-in-fabric variant (`WBFABRIC`,
  885 s) runs past that limit, is left out of `make model` and was run by
  hand. The pipeline model does not include the per-line waiter queues or the
  registered readies of the conflict unit.
- WriteDataCancel reaches the bridge only from the heavy contention seeds
  (`race_heavy_s7`, `race_heavy_s11`, 7 to 11 cancels each), because the
  directed cases cannot hold a WriteBack in the fabric while a snoop takes its
  data. A far Cancel that names a WriteBack whose WriteDataCancel was already
  taken still removes the filter entry, which a correct far bridge never
  causes.
- The RTL is about 21,000 lines against the requirements' guide of 7,000 to
  9,000. Every file is within about 600 lines of logic.
