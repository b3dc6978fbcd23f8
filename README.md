# Dunnville-CCB

Dunnville-CCB is a two-socket cache-coherence bridge written in SystemVerilog. It
joins the coherent fabric of one socket to a point-to-point link whose far end
is the other socket's bridge, moves one 64-byte flit each way per clock, keeps
up to 128 outbound and 128 inbound transactions in flight, and treats the far
socket as untrusted input.

```
            local fabric                                   link controller
  req/snp/rsp/dat in ──> dcb_fab_in ─┬─> dcb_out_tracker ──┐
                                      │                     ├─> dcb_link_tx ──> flit out
                                      └─> dcb_in_tracker ───┘        ^ credits in
                          dcb_conflict <──┘ (both trackers)
  req/snp/rsp/dat out <── dcb_fab_out <── trackers <── dcb_link_rx <── flit in
                                                          credits out ^
                 dcb_contain (timers, error log, drain)   dcb_regs (APB)
```

The specification is `doc/interface.rst`, the internal structure
`doc/microarchitecture.rst`, and the review of the plan `doc/design_review.rst`.

## Running

    make lint elab test

`.ci/run` installs what it needs and runs the same command. `make model` runs the
rumur protocol models (outside CI).

## Status

This block is under construction; the list below says what runs today.

| target | what it runs | result |
|---|---|---|
| `make lint` | Verilator -Wall and slang on the default, smallest and largest builds | clean |
| `make elab` | Yosys reads the whole design: no latch, loop, undriven or multiply driven net | clean |
| `make test` | unit testbenches (link receive, filter, conflict), register header check, two-socket top-level tests | see known issues |

## Known issues

- The remote filter is built and unit-tested but not yet wired into the top
  level, so local-home snoops of the far socket are refused and far WriteBacks
  are accepted without the held-E check.
- Containment is wired for the error log, the link units and the drain
  sequence, but the trackers do not act on timeouts, Cancel or the drain yet.
- Tests that fail because of the two points above are listed with their reason
  in `dv/tests/known_failures.list`; they run in CI and do not fail it.
