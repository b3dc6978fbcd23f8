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
| injected bad messages logged with the right cause | at least 99% | 243 of 243 (seed 1), 255 of 255 (seed 2) | `make test` (tests `faults`, `faults_s2`) |
| worst setup slack at 575 MHz, slow corner, after synthesis | 0 ps or more | -1,198 ps | `make synth` |
| cells after synthesis, default sizes | | 661,205 | `make synth` |

The throughput figure is measured with the far filter holding the whole read
footprint. The figure with the far filter full is not measured yet.

## Verification

| check | what runs |
|---|---|
| unit testbenches | link receive pools, remote filter (three sizes), conflict unit |
| register header | `sw/dcb_regs.h` against the register block |
| two-socket testbench | directed cases in `dv/tests/cases/`, random traffic with backpressure on seeds 1 to 3, bad-input stream with the fault matcher, registers over APB, latency and throughput |
| formal | receive pools, transmit credits and outbound entry freeing, proved by SymbiYosys with the depths given in `doc/interface.rst` |
| protocol models | `make model`: message-level and pipeline-level rumur models |

## Known issues

Tests that fail stay in the suite. Each is listed with its reason in
`dv/tests/known_failures.list`; they run in CI and do not fail it.

- Timing: the design misses 575 MHz by 1,198 ps after synthesis (`make synth`).
  The failing paths run from the inbound tracker's service pick through conflict
  port B back into inbound allocation, and through the conflict unit's wake-up
  logic. This is the first measurement; the paths are to be fixed in the RTL.
- Size: the synthesized design has 661,205 cells, mostly the conflict unit's
  address table and comparators and the header pool's register array. Layout
  (`make pnr`) has not been set up or run.
- Mutation testing is not part of CI yet.
- Coverage measurement is not set up.
- Formal proofs are bounded for link receive (8 cycles, header pool 5 cycles)
  and the outbound tracker (18 cycles); the inbound tracker, conflict unit and
  containment have no proof yet.
- The message-level rumur model checks only its configuration without faults and
  timeouts within five minutes; the configurations with timeouts, Cancel, link
  down and link faults did not finish.
- Head-of-line blocking: the data pool keeps one ordered queue for its three
  consumers and the RSP class one queue for two, so a stalled consumer can hold
  back another's messages until a timeout ends the wait.
- Conflict unit: a woken waiter can lose its line to a newer request that
  arrives during its wake-up, repeatedly, until its timer ends it.
- Several files are past the 600-line guide (`dcb_filter_snoop.sv`,
  `dcb_in_tracker.sv`, `dcb_conflict.sv`), and the pickers and CRC trees exist
  in more than one copy.
