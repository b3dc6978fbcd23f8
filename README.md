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
| RTL line and branch coverage over the CI test list | at least 90% each | 97.3% of lines (1,749 of 1,798), 95.7% of branches (1,260 of 1,316) | `make coverage` |
| test plan cover points | every point hit | 86 of 94 hit, 8 listed as known misses | `make coverage` |
| mutant rows killed by the test named in their row | every row killed or proved equivalent, at most two waived | 27 of 30 killed, 2 waived, 1 known survivor (M34) | `make mutants` |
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
`dv/tests/known_failures.list`, as are the cover points no test reaches yet and
the one surviving mutant; they run in CI and do not fail it. Because of the
first two items below this revision is not releasable.

- Heavy contention still breaks single writer (review finding C-14, open). A
  local WriteBack whose data a far snoop takes before the bridge accepts it,
  while it waits in the fabric behind a full or quiesced outbound tracker, can
  reach the far home after another local core has read the line E. The far home
  answers CompDBID, writes the old data and drops the line from its filter. The
  fabric rules allow this sequence and the bridge cannot tell the stale
  WriteBack from one of the new owner, so the fix needs a change of the fabric
  contract (for example a snoop answer that names the WriteBack it cancels).
  `race_heavy_s7` fails this way, and so do race_heavy seeds 11 and 12 (run by
  hand). Findings C-12 and C-13 on the same test are fixed. The same
  fault at the fabric request registers (`race_d1_s25_wide`) is fixed.
- The home-side bridge does not time out its wait for far WriteData that the
  link lost after CompDBID (`linkdown_poison`), so the local home waits for that
  write until the link goes down. In `credit_timeout` and `credit_timeout_rsp`
  the credit-wait timeout now fires and takes the link down, but the drain
  then never reports quiesced, which is a hang of the drain.
- A reset of a bridge alone, without a drain first, loses the lines of its
  socket that the far socket holds E. They read back later with the home's older
  value, unpoisoned. The specification's reset section states this and requires
  software to clear `CTRL.LINK_EN` and wait for `STATUS.QUIESCED` before such a
  reset, so that the drain poisons those lines. `reset_mid` and
  `reset_first_access` reset without a drain and expect the loss.
- No test yet has a back-invalidation or a snoop before read use late
  SnpRespData of a resent snoop, and conflict row 13 is not reached. Whether
  the join index carried through the filter pipeline can name an entry that
  frees and is allocated again between lookup and result has not been checked.
- Timing at 575 MHz is not met, and after two real attempts the miss stands at
  its best measured figure: -1,198 ps worst setup slack at the slow corner after
  synthesis (`make synth`, on an older tree). `make synth` now keeps the units as
  modules so that ABC maps one at a time, but on this revision it did not finish
  within two hours on a loaded machine (ABC was still mapping the snoop tracker
  after an hour), so the slack, the worst paths and the cell count per unit are
  not measured. The snoop tracker's drain no longer reads and writes its entry
  array through a variable index, which halves it to about 96,000 generic cells
  before mapping (unit alone, yosys `synth -noabc` with the RAM macros). The
  inbound tracker's line reads and containment's quiesce hold are now
  registered. Paths that still cross two unit boundaries in one cycle: conflict
  port A's result depends on the outbound tracker's hold (registering it
  measured 94.8% read throughput, below the target), the filter's pin set goes
  through the inbound tracker's compare and back, the timer start and stop
  events of the inbound tracker and the filter go through containment and back,
  and link enable and port A's ready reach the fabric input through the
  outbound tracker's request ready.
- Layout (`make pnr`) runs unit by unit at reduced sizes (TRACKER_DEPTH 32,
  FILTER_SETS 256, PA_WIDTH 44 where the unit has them). The conflict unit, the
  inbound tracker and link transmit are laid out as their submodules, and the
  logic in their own top files is not laid out. Port delays are measured from a
  clock pin of the unit, because clock insertion delay grows from about 60 ps
  to 170 ps at the fast corner with unit size. The minimum input delay of 15 ps
  (clock-to-output only) is an estimate. Link receive credits (2,274 cells) and
  link receive errors (4,806 cells) sign off at both corners with every net
  routed and no DRC violation, laid out under an earlier constraint set and
  re-timed under the committed one. The outbound tracker (31,064
  cells) missed by 2.1 ps after global routing on `o_look_free`, a same-cycle
  output, and its detailed routing had not finished when this revision was
  made. No other unit has finished, and
  the remote filter with its macros has not run.
- The gate-level checks (`make gl-x`, `make gl-test`) have not run. Synthesis of
  the reduced top stopped after an hour in ABC on the snoop tracker, and the
  area-script mapping now in the recipe has not been tried.
- Mutant M34 (a far snoop lookup that misses an outbound entry allocated on
  port A in the same cycle) survives. It matters only if an outbound entry is
  answered one cycle after allocation, which the tracker cannot do, and no
  constrained proof has been written. M07 and M23 are waived with their reasons
  in `dv/mutants/waivers.tsv`. The whole table took 651 s
  with four workers on this 8-core machine (`make mutants`).
- 8 of the 94 cover points are not reached (listed with reasons in
  `dv/tests/known_failures.list`): conflict rows 5 and 13, and six tracker
  states at the start of a link-down drain. Two of those states
  (WAIT_ANSWERED and REMOVE_WAIT) were caught by random traffic on an earlier
  revision and are not on this one.
- The parameter corners are not in CI. `make test-corners` now runs PA_WIDTH 44
  at the small corner. Its last full run, before this revision's last fixes,
  passed 37 tests with `reset_mid` and `reset_first_access` failing on the
  reset behaviour that the specification now states, and those two and
  `lost_records` pass there since. At the large corner 35 tests passed,
  `random_s1` and `random_bp_s1` were cut off by the 600 s limit of the test
  runner, and `throughput_filter_full` did not finish.
- `link_rx_hdr_pool:bmc` and the outbound tracker's timeout proof take 340 to
  510 s against the 540 s limit of each proof task on a loaded machine and can
  time out there.
- The message-level rumur model checks only its configuration without faults and
  timeouts within five minutes, and the pipeline model does not include the
  per-line waiter queues or the registered readies of the conflict unit.
- The RTL is about 21,000 lines against the requirements' guide of 7,000 to
  9,000. Every file is within about 600 lines of logic.
