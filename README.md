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
  every local request flow. Inbound tracker with reverse tag maps, a snoop floor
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
`make pnr-check` (unit-by-unit layout at reduced sizes), `make gl-x` and
`make gl-test` (gate level), and `make formal-sim` (the formal properties as
concurrent assertions in Verilator).

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| fabric request to link flit, uncontended | at most 8 cycles | 7 cycles | `make test` (test `latency`) |
| link data flit to fabric data, uncontended | at most 8 cycles | 7 cycles | `make test` (test `latency`) |
| read data cycles, 128 reads outstanding, 100-cycle round trip, footprint within the far filter | at least 95% | 95.2% (20.0 lines per header flit, 128 reads outstanding) | `make test` (test `throughput`) |
| read data cycles with the far filter full (every read costs a back-invalidation) | reported only | 43.2% (1.0 line per header flit, one back-invalidation per read) | `make test` (test `throughput_filter_full`) |
| injected bad messages logged with the right cause | at least 99% | 229 of 229 (seed 1), 239 of 239 (seed 2) | `make test` (tests `faults`, `faults_s2`) |
| RTL line and branch coverage over the CI test list | at least 90% each | 96.9% of lines (1,684 of 1,737), 95.5% of branches (1,224 of 1,282) | `make coverage` |
| test plan cover points | every point hit | 71 of 94 hit, 23 listed as known misses | `make coverage` |
| worst setup slack at 575 MHz, slow corner, after synthesis | 0 ps or more | -1,198 ps, measured before this revision's handshake registers; not measured since | `make synth` |
| cells after synthesis, default sizes | | 661,205, measured before this revision; not measured since | `make synth` |

## Verification

| check | what runs |
|---|---|
| unit testbenches | link receive pools (every consumer stalled in turn), remote filter (three sizes, with the eviction races), conflict unit (waiter order) |
| register header | `sw/dcb_regs.h` against the register block |
| two-socket testbench | directed cases in `dv/tests/cases/`, random traffic with backpressure, random contention on hot lines of both homes at link delays of 1, 20 and 100 cycles (with one-set, paired-WriteBack, held-snoop and imprecise-home variants, a heavy-load seed and a link-down seed), directed cover-point tests (pool overrun, credits at zero, exhausted generations, link down in chosen tracker states, each bridge reset alone), the bad-input stream with the fault matcher, registers over APB, latency and throughput, with the formal properties bound as concurrent assertions |
| formal | SymbiYosys at small sizes: entries freed once (outbound tracker and CompAck table to depth 10, inbound tracker to depth 9), one transaction per line per direction (conflict unit, depth 9), transmit credits (k-induction), receive credit room and both pools (link receive depth 8, header pool depth 5), answer within the timeout bound (outbound tracker with its timers, depth 27), snoop tracker freed once (12 entries, depth 8). |
| coverage | line and branch coverage of `rtl/` and the cover points of `doc/verification.rst` |
| mutants | `make mutants`: the 30 rows of `dv/mutants/mutants.tsv` against the test named in each row |
| protocol models | `make model`: message-level and pipeline-level rumur models |

## Known issues

Tests that fail stay in the suite. Each is listed with its reason in
`dv/tests/known_failures.list`, as are the cover points no test reaches yet;
they run in CI and do not fail it.

- Heavy contention still breaks single writer. `race_heavy_s7` (150 hot lines
  per home, both trackers near full) reports single-writer violations in
  fault-free traffic from cycle 5,420 on, and the cause is not traced. This is
  known data corruption, so the block is not releasable. The other seven
  contention seeds and the directed race cases pass.
- Review finding R3-7 (a possible three-way wait between a local-home snoop, a
  back-invalidation and a far WriteBack of one line) is open. The fix of R3-1
  should prevent it, but no test covers it. The conflict unit still holds a
  back-invalidation behind any far WriteBack of its line rather than only one
  taken as held E.
- When a back-invalidation of a line held E is still at its lookup, a local-home
  snoop of the line is sent to the far socket on its own, so the far socket can
  see two snoops of one line (the second answered SnpResp_I). Whether that
  breaks the one-transaction-per-line rule is not settled.
- The snoop tracker guards its own error queue with a room assertion instead of
  a lost-record count. The lost-record tests pass on this revision, but on an
  earlier one their flood stopped on that assertion, and in the one run at
  TRACKER_DEPTH 32 and FILTER_SETS 256 it did (`small.lost_records`).
- A reset of the home-side bridge while the far socket holds its lines E returns
  the old values unpoisoned (small corner, `reset_mid` and
  `reset_first_access`). The specification's reset section does not require
  poisoning here, and this weakness is not resolved.
- Timing at 575 MHz is not met. The only figure is from the tree before this
  revision's handshake registers: -1,198 ps worst setup slack at the slow corner
  after synthesis (`make synth`), with the worst paths from the inbound
  tracker's service pick through conflict port B back into inbound allocation
  and through the conflict unit's wake-up logic. Those paths are now registered.
  `make synth` on this revision ran for two hours without finishing (ABC mapping
  of the snoop tracker), so the new slack, the worst paths and the cell count
  per unit are not measured. This is the second attempt, and the miss stands at
  its best measured figure. Paths that still cross two unit boundaries in one
  cycle: conflict port A's ready and result depend on the outbound tracker's
  hold, the inbound tracker's line-read index goes through the conflict unit's
  address multiplexer back into the tracker, the filter's pin set goes through
  the inbound tracker's compare back into the filter, containment's hold reaches
  the fabric input through the outbound tracker's request ready, and the timer
  start and stop events of the inbound tracker and the filter go through
  containment back into those units.
- Layout (`make pnr`) has signed off no unit. It runs unit by unit at
  TRACKER_DEPTH 32, FILTER_SETS 256 and PA_WIDTH 44. The conflict unit (about
  65,000 cells), the inbound tracker (about 58,000) and link transmit (about
  44,000) are over 40,000 cells at their smallest legal sizes and stop after
  clock tree synthesis, and the snoop tracker (about 191,000 cells before
  mapping, mostly multiplexers of its entry arrays) is not laid out. On the tree
  before this revision's timing registers, the outbound tracker reached global
  routing with -3.9 ps setup slack at the slow corner and the inbound tracker
  missed by 600 ps on a port-to-port path that is now registered. The minimum
  input delay of the layout constraints is 250 ps (clock tree insertion plus
  clock-to-output), an estimate that wants review.
- The gate-level checks (`make gl-x`, `make gl-test`) have not run: synthesis of
  the reduced top did not finish in two hours.
- Mutants are not in CI yet. The last runs, on copies of the tree during this
  revision, killed every row they ran except M07, M11, M15, M22 and M27, and M23
  is waived with its reason. Rows M17, M19 and M20 left the table because their
  lines are gone after the conflict unit was split, and M32 to M34 were drawn in
  their place and have not run. The whole table has not been run on the final
  tree, so its CI time is not known.
- 23 of the 94 cover points are not reached (listed with reasons in
  `dv/tests/known_failures.list`): conflict rows 4, 5, 11, 13 and 14 in random
  traffic, error causes 10, 14 and 16, three credit counters at zero, the DAT
  floor, nine tracker states at the start of a drain, and bridge 0 reset alone.
- The parameter corners are not in CI. At TRACKER_DEPTH 32 and FILTER_SETS 256
  the reduced list ran once with the reset and lost-record failures above. The
  large corner has not run, and PA_WIDTH 44 cannot run because the testbench
  puts the home socket in line address bit 45.
- The snoop-tracker proof takes about 19 minutes and is left out of `make
  formal`. Every other proof is bounded at the depths above.
- The message-level rumur model checks only its configuration without faults and
  timeouts within five minutes, and the pipeline model does not include the
  per-line waiter queues or the registered readies of the conflict unit.
- `dcb_top.sv` is 979 lines of wiring, past the 600-line guide, and the RTL is
  about 18,000 lines against the requirements' guide of 7,000 to 9,000.
