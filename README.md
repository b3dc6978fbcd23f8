# Dunnville-CCB

Dunnville-CCB is a two-socket cache-coherence bridge written in SystemVerilog.
It joins the coherent fabric of one socket to a point-to-point link whose far
end is the other socket's bridge. It moves one 64-byte flit each way per clock,
keeps up to 128 outbound and 128 inbound transactions in flight, holds a
32K-line inclusive filter of local lines held by the far socket, and treats the
far socket as untrusted input.

```
 local fabric                                                        link
 request in ──┐                                                 ┌──> flit out
 snoop in ────┤                 ┌─> dcb_out_tracker ──┐         │    credits in
 response in ─┼─> dcb_fab_in ───┼─> dcb_in_tracker ───┼─> dcb_link_tx
 data in ─────┘                 └─> dcb_filter ───────┘
                                     │   ^
                        dcb_conflict <┘   └── dcb_link_rx <──────── flit in
 request out <─┐                                                     credits out
 snoop out   <─┼── dcb_fab_out <── trackers, filter
 response out <┤
 data out    <─┘        dcb_contain (timers, Cancel, error log, drain)
                        dcb_regs (APB: configuration, status, log, counters)
```

The specification is `doc/interface.rst`. The internal structure is in
`doc/microarchitecture.rst`, and the review of the plan with its covering tests
is in `doc/design_review.rst`. Software sees the block through `sw/dcb_regs.h`.

## Features

- Link receive with descrambling, classification of every flit by sync, control
  CRC, group and slot CRCs and data count, a per-line CRC-7 check of every data
  flit, a 128-entry header pool shared by REQ, SNP and RSP with a floor per
  class, a 128-line data pool, credit return with the initial grant after link
  up and recovery of lost credits from running counts.
- Link transmit with per-class send queues, responses ahead of snoops ahead of
  requests with an anti-starvation slot, up to 20 data lines per header flit,
  credit counters that refuse and log returns above the far pool size, and a
  credit-wait timeout.
- Outbound tracker with generation tags and stale marks, CompAck table, and
  every local request flow. Inbound tracker with reverse tag maps, a snoop floor
  and every far request and snoop flow.
- Conflict unit with two-stage address match on two lookup ports, per-line waits,
  snoop ordering by the response-arrived mark, deferral and joins.
- Remote filter of FILTER_SETS sets by 16 ways in banked one-port RAM with a
  write queue, snoop before read, pinned victims, back-invalidation and the
  link-down sweep.
- Containment with per-entry timers, Cancel and CancelAck, the error log,
  link-down drain with the fabric flush, and quiesce. APB registers with a
  C header.

Parameters tested across their range: TRACKER_DEPTH 32 to 256, FILTER_SETS 256
to 4,096, PA_WIDTH 44 to 52 (`make lint` builds all three corners; the filter
unit testbench runs at 256, 2,048 and 4,096 sets).

## Running

    make lint elab test

`.ci/run` installs what it needs and runs `make lint elab test formal`.
Other targets, run outside CI: `make model` (rumur protocol models),
`make synth` (stock OpenROAD flow synthesis at the default size, then
slow-corner timing), `make formal-sim` (the formal properties as concurrent
assertions in Verilator).

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| fabric request to link flit, uncontended | at most 8 cycles | 7 cycles | `make test` (test `latency`) |
| link data flit to fabric data, uncontended | at most 8 cycles | 7 cycles | `make test` (test `latency`) |
| read data cycles, 128 reads outstanding, 100-cycle round trip | at least 95% | 95.2% (20.0 lines per header flit, 128 outstanding) | `make test` (test `throughput`) |
| injected bad messages logged with the right cause | at least 99% | 261 of 261 (seed 1), 225 of 225 (seed 2) | `make test` (tests `faults`, `faults_s2`) |
| worst setup slack at 575 MHz, slow corner, after synthesis | 0 ps or more | -1,198 ps (before the last fixes) | `make synth` |
| cells after synthesis, default sizes | | 661,205 (before the last fixes) | `make synth` |

The throughput figure is measured with the far filter holding the whole read
footprint. The figure with the far filter full is not measured yet.

## Verification

| check | what runs |
|---|---|
| unit testbenches | link receive pools, remote filter (three sizes), conflict unit |
| register header | `sw/dcb_regs.h` against the register block |
| two-socket testbench | directed cases in `dv/tests/cases/`, random traffic with backpressure on seeds 1 to 3, bad-input stream with the fault matcher, registers over APB, latency and throughput |
| formal | receive pools, transmit credits and outbound entry freeing, proved by SymbiYosys (depths under Known issues) |
| protocol models | `make model`: message-level and pipeline-level rumur models |

## Known issues

Tests that fail stay in the suite. Each is listed with its reason in
`dv/tests/known_failures.list`; they run in CI and do not fail it.

- `case_linkdown_flush` fails: when a local-home snoop of a line held E by the
  far socket reaches the bridge during the drain, before the filter sweep has
  reached that line, the sweep still issues its poisoned WriteBack and the
  snoop is answered SnpResp_I, so the home grants the old value unpoisoned.
- Timing: the design misses 575 MHz by 1,198 ps after synthesis (`make synth`,
  slow corner, total negative slack -8,604,115 ps). The worst paths run from
  the inbound tracker's service pick through conflict port B back into inbound
  allocation and the fabric snoop queue, and through the conflict unit's
  wake-up logic. This is the first measurement, taken on the design before the
  last containment and filter fixes of this revision; the paths are to be
  pipelined in the RTL.
- Size: the synthesized design has 661,205 cells, mostly the conflict unit's
  address table and comparators (161,127) and the header pool's register array
  (149,827). Layout (`make pnr`) has not been set up or run.
- The full test suite runs at the default sizes only. The parameter corners
  (TRACKER_DEPTH 32 and 256, FILTER_SETS 256 and 4,096, PA_WIDTH 44 and 52) are
  covered by lint, elaboration and the filter unit testbench, not by the
  two-socket tests.
- Not measured yet: read throughput with the far filter full (every read costs
  a back-invalidation).
- Mutation testing is not part of CI yet. `make mutants` on the 30 rows of
  `dv/mutants/mutants.tsv` (deliberate test bugs) killed 17 and left 13 alive:
  M06 to M12 (link transmit and outbound tracker, against `random_bp_s1`), M15
  (inbound tracker), M22 and M23 (filter unit testbench) and M25 to M27
  (containment, against `tb_linkdown`). Each survivor needs a new test or a
  proof of equivalence. Coverage measurement is not set up.
- Formal proofs are bounded for link receive (8 cycles, header pool 5 cycles)
  and the outbound tracker (18 cycles). The inbound tracker, conflict unit and
  containment have no proof yet. The link receive proof (`formal:link_rx:bmc`)
  fails at step 2 on this revision: its property that credit room never
  exceeds capacity broke when link receive began to freeze its pool capacities
  while the link is up or a pool holds messages. It is listed as a known
  failure.
- The message-level rumur model checks only its configuration without faults
  and timeouts within five minutes. The configurations with timeouts, Cancel,
  link down and link faults did not finish.
- Head-of-line blocking: the data pool keeps one ordered queue for its three
  consumers and the RSP class one queue for two, so a stalled consumer can hold
  back another's messages until a timeout ends the wait.
- Conflict unit: a woken waiter can lose its line to a newer request that
  arrives during its wake-up, repeatedly, until its timer ends it.
- Error records that overflow a unit's own small error queue (out tracker,
  link transmit under a flood of excess credits) are caught by an assertion but
  not counted as lost.
- The testbench does not check single-writer against a far socket's copy while
  the link is down or either link enable is low, the window in which the
  specification lets a far copy outlive the local answer until the far drain
  flushes it.
- Several files are past the 600-line guide (`dcb_filter_snoop.sv`,
  `dcb_in_tracker.sv`, `dcb_conflict.sv`), and the pickers and CRC trees exist
  in more than one copy.
