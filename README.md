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
coverage figures both come from its one run of the list. The unit testbenches
and the register header check run while that build compiles, one unit build
at a time, compiled at -O0. Other targets, run
outside CI: `make top-one TEST=<name>` (one test on a build without
coverage), `make soak` (a long contention run), `make test-corners`,
`make model` (rumur protocol models), `make synth` (stock OpenROAD flow
synthesis at the default size with the units kept as modules, then
slow-corner timing), `make synth-units` (each unit synthesized alone at the
default sizes and timed at the slow corner against `syn/units/constraint.sdc`),
`make pnr` and `make pnr-check` (unit-by-unit layout at reduced sizes),
`make gl-netlist`, `make gl-sta`, `make gl-x`, `make gl-cells` and
`make gl-test` (the reduced top at gate level), `make formal-one
PROOF=<file>:<task>` (one proof) and `make formal-sim` (the formal
properties as concurrent assertions in Verilator). The test runner takes `TEST_LIMIT` (seconds per test, 600 by
default, 1,200 in `.ci/run` because its tests run instrumented) and
`TEST_JOBS` (tests run at once), and each unit simulation is cut off after
`UNIT_LIMIT` seconds (600 by default). On five cores of a machine that was
also running one unit layout, `.ci/run` passed in 1,188 s on a clean clone
with an empty HOME (tests 1,188 s, mutants 1,152 s, formal 241 s, side by
side). The commits after that run change the README, a comment in the
layout makefile, a blank line in the RAM package, and the testbench's match
of a snoop's far answer, after which the 12 tests that use it were rerun and
passed.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| fabric request to link flit, uncontended | at most 8 cycles | 7 cycles | `make test` (test `latency`) |
| link data flit to fabric data, uncontended | at most 8 cycles | 7 cycles | `make test` (test `latency`) |
| link data flit to fabric data, local-home snoop answered at once with SnpRespData | at most 8 cycles | 8 cycles | `make test` (test `latency_snoop_data`) |
| read data cycles, 128 reads outstanding, 100-cycle round trip, footprint within the far filter | at least 95% | 95.2% (20.0 lines per header flit, 128 reads outstanding) | `make test` (test `throughput`) |
| read data cycles with the far filter full (every read costs a back-invalidation) | reported only | 41.7% (1.0 line per header flit, one back-invalidation per read) | `make test` (test `throughput_filter_full`) |
| injected bad messages logged with the right cause | at least 99% | 225 of 225 (seed 1), 231 of 231 (seed 2), with the testbench link keeping the link's order | `make test` (tests `faults`, `faults_s2`) |
| RTL line and branch coverage over the CI test list | at least 90% each | 97.7% of lines (2,458 of 2,516), 98.1% of branches (1,701 of 1,734) | `make test` then `make coverage-report` |
| test plan cover points | every point hit | 94 of 94 hit | `make test` then `make coverage-report` |
| mutant rows killed by the test named in their row | every row killed or proved equivalent, at most two waived | 27 of 30 killed, 1 proved equivalent (M34), 2 waived | `make mutants` |
| worst setup slack at 575 MHz, slow corner, after synthesis, default sizes | 0 ps or more | -2,630.5 ps, 1,095,852 cells (2.08E+05 µm²), on the RTL of the first redesign round (before the pipeline registers of this revision), ABC area script | `make synth` |
| worst setup slack at 575 MHz, slow corner, reduced top (TRACKER_DEPTH 32, FILTER_SETS 256, PA_WIDTH 52), ABC area script | 0 ps or more | -2,835 ps, 808,725 cells, on an older revision | `make gl-sta` |
| worst setup slack per unit at 575 MHz, slow corner, default sizes, unit SDC | 0 ps or more | see the unit table below | `make synth-units` |
| gate-level reset from X in Icarus, reduced top | every control output known | known after 8 reset cycles, on an earlier revision's RTL (below) | `make gl-x` |
| one top-level test on the synthesized netlist, reduced top | passes | `latency` passes (330 checks, 7 and 7 cycles), on the same RTL | `make gl-test` |

Each unit synthesized alone at the default sizes (`make synth-units`, ABC
area script for every unit so that the figures compare with the full-size
run, slow corner, `syn/units/constraint.sdc`). The first columns are the
RTL of the first redesign round, the last ones this revision's RTL. The
remote filter was synthesized on this revision. Link transmit was
synthesized before its error arbiter held excess-credit records off behind
a pending credit timeout (a mask of the arbiter's requests by registered
counts). The units other than both trackers and containment were synthesized on an
earlier revision whose RTL of those units is the same except link
receive's, and link receive was not synthesized again after its
classification change (one registered OR of the slot CRC results and a few
gates before the burst cut). The outbound tracker was synthesized before its
response register's clear on a taken answer (one more term on one flop's
enable), and the inbound tracker before its reverse-map read for far write
data moved to the cycle of entry.

| unit | cells before | slack before, ps | cells | slack, ps | register to register, ps | worst path |
|---|---|---|---|---|---|---|
| remote filter | 160,615 | -2,886.6 | 157,848 | -1,473.5 | -1,473.5 | snoop tracker's far answer index through the answer's judgement and the expiry check into the take-down flag |
| link receive | 225,711 | -332.2 | 356,167 | +25.2 | +229.0 | `i_dat_out_ready` into the credit return's pending count |
| inbound tracker | 167,486 | -794.1 | 177,566 | +90.0 | +91.6 | `i_far_res` into the filter issue queue |
| outbound tracker | 88,642 | -758.5 | 109,213 | +98.4 | +268.6 | `i_expire_gen` into the answer unit's Comp register |
| conflict unit | 250,971 | -957.2 | 270,392 | +65.7 | +496.4 | port B's registered result address to `o_b_res_outcome` |
| link transmit | 76,352 | -924.5 | 92,637 | +108.1 | +182.2 | `i_dat_in_valid` into the data unit's last opcode |
| containment | 81,488 | -607.3 | 85,495 | +139.1 | +409.0 | the Cancel schedule's report register to `o_out_cancel_valid` |
| fabric input | 17,482 | -188.7 | 17,128 | +412.6 | +1,378.9 | `i_req_ready` to `o_req_ready` |
| fabric output | 20,982 | +197.5 | 20,982 | +197.5 | +966.1 | `i_in_dat_valid` into the data hold registers |
| registers | 7,092 | -125.3 | 7,061 | +140.4 | +1,242.4 | `i_apb_paddr` to `o_log_pop` |

Each unit laid out at reduced sizes with the stock OpenROAD flow (`make
pnr-<unit>`, one config and SDC, 575 MHz, every port with separate minimum
and maximum delays). Setup is given at the slow corner and hold at the fast
corner. Every layout that ran routed every net with no router DRC
violation. Link receive is laid out in parts (below), and "this revision"
means the unit's RTL has not changed since its run. Peak memory is the
detailed router's. The registers, the inbound tracker, the filter and the
parts of link receive ran with jemalloc preloaded, as `syn/pnr.mk` now
does, and the others before it was.

| layout | sizes | cells | WC setup, ps | BC hold, ps | peak memory | RTL | result |
|---|---|---|---|---|---|---|---|
| `pnr-regs` | TRACKER_DEPTH 32, FILTER_SETS 256, PA_WIDTH 44 | 4,443 | +99.7 | +27.2 | 1.9 GB | this revision | pass |
| `pnr-fab_out` | LINE_W 38 | 18,083 | +360.7 | +25.3 | | this revision | pass |
| `pnr-fab_in` | LINE_W 38 | 15,256 | +527.6 | +1.1 | | this revision | pass |
| `pnr-contain` | TRACKER_DEPTH 32 | 29,898 | +185.6 | +20.2 | 9.6 GB | this revision | pass |
| `pnr-out_tracker` | TRACKER_DEPTH 32, LINE_W 38 | 43,279 | +120.6 | +21.5 | 14.0 GB | this revision | pass |
| `pnr-conflict` | TRACKER_DEPTH 32, LINE_W 38 | 62,715 | +67.2 | +30.6 | 20.6 GB | this revision | pass |
| `pnr-in_tracker` | TRACKER_DEPTH 32, LINE_W 38 | 67,858 | -13.4 (TNS -83.8) | +22.2 | 18.3 GB | this revision | fail, setup |
| `pnr-filter` | FILTER_SETS 256, LINE_W 38, SNOOP_DEPTH 16, SNOOP_FLOOR 4 | 79,928 and 15 macros | -222.9 (TNS -35,623.4) | +11.6 | 23.0 GB | this revision | fail, setup |
| `pnr-link_rx_credit` | default | 2,357 | +44.0 | +27.0 | 1.6 GB | this revision | pass |
| `pnr-link_rx_err` | default | 4,727 | +575.2 | +28.1 | 1.9 GB | this revision | pass |
| `pnr-link_rx_classify` | default | 15,527 | +219.3 | +29.3 | 4.3 GB | this revision | pass |
| `pnr-link_rx_check` | default | 22,371 after synthesis | | | | | not laid out |
| `pnr-link_rx_hdr_pool` | DEPTH 32, STAMP_W 16 | 34,484 after synthesis | | | | | not laid out |
| `pnr-link_rx_dat_pool` | DEPTH 32, STAMP_W 16 | 45,562 and 12 macros after synthesis | | | | | not laid out |
| `pnr-link_tx` | QUEUE_DEPTH 8, DATA_DEPTH 32 | | | | | | not laid out |

## Verification

| check | what runs |
|---|---|
| unit testbenches | link receive (two pool sizes, 128 and 32 entries, every consumer stalled in turn, header and data flits lost or damaged inside a burst), remote filter (four sizes, one with 16 snoop entries, with the eviction races and drain snoops swept across the sweep), conflict unit (waiter order) |
| register header | `sw/dcb_regs.h` against the register block |
| two-socket testbench | directed cases in `dv/tests/cases/`, random traffic with backpressure, random contention on hot lines of both homes at link delays of 1, 20 and 100 cycles (with one-set, paired-WriteBack, held-snoop and imprecise-home variants, two heavy-load seeds that make caches cancel WriteBack data, and a link-down seed), directed cover-point tests (pool overrun, credits at zero, exhausted generations, repeated far tags, link down swept across chosen tracker states, each bridge reset alone), contention with a faulty far side (repeated tags, late answers, resent snoops, a far bridge that keeps its link enable low), directed meeting tests that sweep two events on one entry, line or set across each other cycle by cycle, late snoop data after a resent snoop, local-home snoops swept across the end of a back-invalidation, the bad-input stream with the fault matcher, registers over APB, latency and throughput, with the formal properties bound as concurrent assertions |
| formal | SymbiYosys at small sizes: entries freed once (outbound tracker and CompAck table to depth 12, inbound tracker to depth 9), one transaction per line per direction (conflict unit, depth 9), transmit credits and the credit-timeout record at an open or closed log (k-induction), receive credit room and both pools (link receive depth 8, header pool depth 5), answer within the timeout bound from acceptance at the fabric port (outbound tracker with its request registers and timers, depth 30), snoop tracker freed once and a joined snoop keeps its entry (12 entries, depth 10), and mutant M34 equivalent to conflict port B under the outbound tracker's arrived rule (abc pdr, unbounded). The harnesses of link receive, the outbound tracker and the snoop tracker hold the error log open and link enable high, so the record drops at a full log and a software clear of `CTRL.LINK_EN` are checked in simulation only. Link transmit's harness leaves the log free, but of its records only the credit-timeout record is proved. |
| coverage | line and branch coverage of `rtl/` and the cover points of `doc/verification.rst` |
| mutants | `make mutants`: the 30 rows of `dv/mutants/mutants.tsv` against the test or equivalence proof named in each row |
| protocol models | `make model`: message-level and pipeline-level rumur models |

## Known issues

Tests that fail stay in the suite. Each is listed with its reason in
`dv/tests/known_failures.list`; they run in CI and do not fail it. This
revision is not releasable: timing at 575 MHz is not met, the inbound
tracker and the filter miss setup in layout, several units have no layout
on it (below), and one test fails (`race_heavy_s62_far_faults`, below).

- A reset of a bridge alone, without a drain first, loses the lines of its
  socket that the far socket holds E, and the data of a far WriteBack still
  on the link. They read back later with the home's older value,
  unpoisoned. The specification's reset section states this and
  requires software to clear `CTRL.LINK_EN` and wait for `STATUS.QUIESCED`
  before such a reset, so that the drain poisons those lines. `reset_mid` and
  `reset_first_access` reset without a drain and expect the loss.
- Timing at 575 MHz is not met. The miss was first listed with -1,198 ps
  after two attempts at flow settings, and RTL redesign followed. At full
  size the first redesign round measured -2,630.5 ps (`make synth`,
  1,095,852 cells). The full-size synthesis and `make gl-sta` have not run
  since, because the full-size run takes about three hours. Unit by unit
  (`make synth-units`, table above) every unit now meets 575 MHz alone
  except the remote filter, at -1,473.5 ps. Its failing logic is the snoop
  tracker's entry next state, in which the far answer's judgement, the
  home-side pick of 32 entries and the joins set each entry's next state and,
  from it, the free, wake and take-down flags in one cycle. Two redesigns of
  that logic reached -1,125.4 ps at best and were not kept, so after two
  attempts the miss is listed. It was -1,328.9 ps before this revision and
  is -1,473.5 ps on it, because an expiry is now dropped when a far answer
  applied in the same cycle ends the entry's wait, which puts the answer's
  judgement, including the release of a kept answer, in front of the
  expiry check. Unit synthesis takes no
  buffering of high-fanout nets, so nets of fanout 80 to 160 cost 350 to
  750 ps each in these figures, and a path through a unit port depends on
  the delay the unit SDC gives that port.
- The unit constraint port lists (`syn/units/constraint.sdc`) were corrected
  by reading the RTL for the ports that no longer exist and for the outbound
  tracker's fabric request ports, and an unknown port name is now an error.
  They were not regenerated from unit netlists, and the ports added in this
  revision fall to the default delay of a registered crossing.
- Link receive grew from 225,711 to 331,282 cells (33,900 to 43,300 µm²)
  when the header pool's entry writes and queue-head reads moved into their
  own modules, because each is mapped on its own, and to 356,167 cells with
  the registered output queues and the held cut bursts of this revision.
- In the far-fault contention seeds every link down is a WriteBack that
  expired while its answer was held by the test or waited behind the far
  home's load, and the record check expects the link-down record of the
  other bridge and the orphan record of far WriteData that arrives after its
  entry expired. `race_heavy_s62_far_faults` still fails. On this revision it
  fails first because bridge 1 takes the link down at cycle 20,432 with no
  record read for it. A probe of that run showed a credit-wait timeout of
  the REQ queue, which is correct, because the testbench holds that bridge's
  link output for 1,200 cycles with the link up. Its record reached the log
  while the log was full and was lost there, so it counts only in
  `ERR_COUNT` and `OVERFLOW`, and the check needs a record read for every
  take-down. Of the 45 injected faults, 3 are missing because their records
  were lost at the full log, and 3 repeated far tags were discarded without
  a record by a drain while they waited in the inbound tracker's input queue,
  as the drain requires. The check and the fault matcher do not yet allow
  for either.
- A local-home snoop whose own filter or conflict result joins an entry,
  and which is passed that entry's answer in the cycle of its own timer
  expiry, is handled as an expiry of an unsent snoop. Its timer restarts
  and a timeout record is logged that an expiry a cycle later would not
  log. This was found by reading the RTL, and no test lands that cycle.
- A credit return that exceeds the credits issued, received in the cycle
  `o_link_en` falls or in the two cycles after while `i_link_up` is still
  high, logs no record. The specification does not say whether the drain
  judges credit returns. `credit_timeout_full_log` reports such rounds
  without judging them.
- A flit lost or repeated on the link is safe only because the link
  controller flags the flit after a loss and never repeats one, as the
  specification's Ports section requires of the integrator. A header flit
  whose sync is damaged, or whose control word and every used slot are
  damaged, is taken as data inside a burst and is guarded by the line's
  CRC-7 alone.
- A Cancel waiting in the outbound tracker's send registers whose mark
  clears becomes live again if the same generation is marked stale before it
  leaves, so two copies of it can leave. This needs about eight allocations
  of one entry while link transmit's REQ queue stays full.
- The Cancel schedule takes link transmit's reports a cycle late, so a copy
  reported as sent in the cycle after its entry's last mark cleared restarts
  that entry's resend timer. The timer then expires once with nothing to
  send, and containment's busy flag stays up for that timeout. This was
  found by reading the RTL, and no test checks it.
- A far bridge that sends a late answer after its CancelAck, once the entry
  has been allocated again under the same generation, has that answer taken
  as the new request's. The generation check relies on the far bridge
  sending the CancelAck after every message of the transaction, as Cancel
  requires, and no test sends an answer out of that order.
- `snoop_cancel_clean` and `snoop_cancel_clean_issued` pass on the RTL
  before the cancelled snoop's dataless result was sent, because the far
  bridge's in-order snoop input holds the SnpCancel behind the resent snoop
  until the first snoop has ended. A far snoop cancelled before its issue
  was reached only in a throwaway run that dropped the resent snoop, so no
  test in the list fails without that change.
- A far read cancelled outside a drain leaves its filter line recorded, so a
  later drain or snoop expiry writes that line poisoned although the far
  socket never received it, as the specification states (`cancelled_read_drain`,
  `cancelled_read_snoop_expiry`). Up to five bursts cut short in a row are
  held for their poisoned delivery. The lines of a sixth are not delivered, and
  their requesters get ErrResp at the timeout, as the specification states.
- A snoop-tracker entry whose snoop has not left logs a timeout record at
  every expiry while it waits on a lookup or on another entry, and its timer
  restarts each time. The microarchitecture argues that these waits cannot
  form a cycle, so each ends through the timer of the entry waited for, the
  far WriteData timer, the credit timeout or the fabric rules. No assertion
  checks it.
- The snoop timers carry a 3-bit count, which advances at every allocation
  and when a snoop that expired before it left is sent, and an expiry is
  taken only when its count matches the entry's. The count could wrap if it
  advanced eight times for one entry before any of its new timer starts
  reached containment, which is argued, not proved.
- `snoop_timer_backinv_behind` watches each waiting snoop until it would have
  expired unanswered, but it reads the error log through APB. A timeout
  record found within about four cycles after the snoop leaves is therefore
  counted with the expiries of its wait. Such an expiry is still caught when
  it also sends a snoop or SnpCancel, writes the home or takes the link down.
- The testbench drops a reset bridge's queued home snoops without ending the
  home's transaction, so `reset_mid` and `reset_first_access` turn snoops to
  that bridge off.
- The conflict unit registers the home's answered mark before the local-home
  snoop compare, so a snoop that reaches the compare in the cycle after the
  answer is treated as unanswered. The design review argues this safe
  (the home snoops the bridge only after its CompAck, which follows the data
  flit), and no test lands that exact cycle.
- The filter holds a lookup of a set in the cycle after a lookup of the same
  set, so back-to-back accesses to one set run at half rate. Lookups of other
  sets start every cycle, and the throughput and latency figures above are
  unchanged.
- The header pool merges the next-pointer writes of one flit without
  priority, which relies on the link addresses of one cycle being distinct.
  An assertion checks it in simulation only, because the pool's proof reads
  the RTL without assertions.
- Layout (`make pnr`, table under Measured results) is not complete, and
  `make pnr-check` as a whole fails. Past 40,000 cells each unit is laid out
  at reduced sizes. At its layout sizes the remote filter keeps the snoop
  data buffer in the first 16 rows of `fakeregfile_32x46`, which takes it
  from 127,770 to 78,026 cells after synthesis (`make pnr-synth-filter`).
  The detailed router is the memory peak of every layout, 18.3 GB for the
  inbound tracker and 23.0 GB for the filter with jemalloc, so on the 23 GiB
  machine these ran on only one such layout runs at a time.
- The inbound tracker missed setup at the slow corner in both of its
  layouts: by 10.9 ps on the RTL before it read its reverse map for far
  write data on entry, and by 13.4 ps on this revision (TNS -83.8 ps,
  register to register -4.8 ps). Every failing endpoint now runs from the
  home response port (`i_hrsp`) through the table's next-state logic into
  the entry state and lookup-free flags, against the SDC's quarter-cycle
  input delay. After two layouts the miss is listed. Registering the home
  response on entry would take that logic off the port, at a cycle of
  home-response latency, and has not been done.
- The remote filter's first layout routed every net with no DRC violation
  and met hold, but missed setup at the slow corner by 222.9 ps (TNS
  -35,623.4 ps, register to register -77.4 ps). Its worst endpoints are the
  snoop tracker's wake and lost flags and entry fields, reached from the
  conflict result port (`i_cfl_res`) through the entry next state, which is
  the logic of the listed miss at 575 MHz above.
- Link receive is 124,725 cells at HDR_DEPTH 32 DAT_DEPTH 32 (`make
  pnr-synth-link_rx`), so it is laid out part by part from the same config
  and SDC, each part with the parameters link receive gives it at those
  sizes: the flit check (`make pnr-link_rx_check`), classification
  (`pnr-link_rx_classify`), the header pool (`pnr-link_rx_hdr_pool`), the
  data pool (`pnr-link_rx_dat_pool`), credit return (`pnr-link_rx_credit`)
  and the error lanes (`pnr-link_rx_err`). The module that joins them
  (about 1,000 cells of pool size select, ack holds, error lane select,
  marks and counts) is in no layout. Every port between parts is timed
  against a quarter cycle on its far side, which holds where one side of the
  port is a flop or a gate or two. It does not hold for the parsed and
  released counts of both pools into credit return's counters or for the
  overrun flags of both pools into the error lanes' push, which have logic
  on both sides and are timed only before layout, by the unit synthesis
  (`make synth-units`). Credit return, the error lanes and classification
  pass layout, and the flit check and both pools have not been laid out.
- Link transmit has no layout on this revision. Its one attempt, on an
  earlier revision, was stopped in detailed routing at 70% when the machine
  ran out of memory beside other jobs.
- Gate level, on an earlier revision's RTL, before this revision's changes
  to containment, the snoop tracker, link transmit and the inbound tracker:
  `make gl-netlist` gives 899,057 cells and 35 macros
  in 35 minutes with a 2.1 GiB peak on a loaded machine, `make gl-x` passes
  in 6 minutes with a 9.5 GiB peak in Icarus, and `make gl-cells` passes for
  the 68 combinational cell types the netlist uses. `make gl-test` passes the
  `latency` test in 37 minutes (verilation 13 minutes and 8.7 GiB, C++ build
  24 minutes at two jobs, run 26 s), and its output matches the RTL at the
  same sizes line for line. The gate-level model in Verilator starts from
  zeros, so the start from X rests on `make gl-x` alone, and the property
  checks are left out at gate level. The netlist conversion knows only the
  one flop type synthesis maps to, and another type fails the build.
- A CancelAck for a generation whose mark an earlier CancelAck cleared is
  dropped without a record, because a Cancel copy can cross its answer on
  the link. A CancelAck that arrives after its generation has been
  allocated again is still logged as a duplicate response, which needs
  seven further allocations of one entry within a link round trip.
- The inbound tracker drops its queued error records at a full log as the
  other units do, but no test makes several of its sources report in one
  cycle, so that drop has run only in a simulation of the queue alone. The
  `no_backlog_when_closed` assertions of containment, link receive, the
  outbound tracker and the snoop tracker restate their own branch, and no
  check compares the records found with those logged plus those counted
  lost.
- The registers keep their own copy of the error log's valid flag to gate
  the pop off the APB decode. It follows containment's push and pop rules,
  and `a_head_tracked` compares it with the log in simulation only.
- Verible's formatter, run with its default options, would change 31 of the
  87 RTL files (port alignment and line wrapping). Formatting is not checked
  in CI, and the mutant rows name their lines by text, so a reformat must
  keep those lines.
- M07 and M23 are waived with their reasons in `dv/mutants/waivers.tsv`.
- Conflict rows 5 and 13 are now hit in random traffic by the faulty-far-side
  seeds. Row 9 is hit only by `race_d100_s65_far_faults_stall`, and the printed counts of rows 3, 4, 5, 6 and 11 in those seeds were too
  high before the cover monitor learned to retire requests at their
  CancelAck.
- The testbench link keeps the link's order in every test. The
  order-dependent logic found in link receive, both trackers, the conflict
  unit and the filter is listed in the microarchitecture under Message order,
  and none of it serves only orders the link cannot produce. The search was
  not a line-by-line review of those units.
- The parameter corners are not in CI and have not run on this revision. At
  the small corner `make corner-small` passed all 39 of its tests two
  revisions ago, and at the large corner `make corner-large` passed all 41
  with 1,800 s per test on an older one.
- Cover point `down.in.retry` is reached only by `linkdown_retry`, in which
  back-invalidations hold every snoop-tracker entry while far reads retry.
  That test accepts poison after relink for lines whose far read got data
  before the drain, as drain step 5 writes them. Far reads whose victims are
  all pinned were seen to wait in FILTER_WAIT rather than RETRY, which the
  microarchitecture's text on pinned ways does not say; the RTL was not
  checked against it.
- The message-level rumur model runs its WriteBack-in-fabric variant in
  `make model` with one requesting core in socket 0 (391,882 states). The cut
  leaves out the states where both cores of socket 0 hold or request the line
  while a WriteBack waits in the fabric, which the model still checks without
  that variant. The pipeline model does not include the per-line waiter
  queues, the registered readies of the conflict unit, the filter's same-set
  hold or this revision's pipeline registers. The message model checks
  snoop timeouts, SnpCancel and the link down they cause only in its cut-down
  `TIMEOUTS` run (one core per socket, one outbound and one far-request
  entry, only snoop-tracker entries expire, 205,324 states). Outbound Cancel
  and CancelAck, WriteBack and far WriteData expiry, and link faults are
  written in the model but not checked, because those runs do not finish in
  five minutes. Quiesce is not modelled. `make model` needs Debian's `rumur`
  package, which `.ci/run` does not install because CI does not run the
  models.
- WriteDataCancel reaches the bridge only from the heavy contention seeds
  (`race_heavy_s7`, `race_heavy_s11`, 7 to 11 cancels each), because the
  directed cases cannot hold a WriteBack in the fabric while a snoop takes its
  data. A far Cancel that names a WriteBack whose WriteDataCancel was already
  taken still removes the filter entry, which a correct far bridge never
  causes.
- The RTL is about 22,800 lines against the requirements' guide of 7,000 to
  9,000. Every file is within about 600 lines of logic.
