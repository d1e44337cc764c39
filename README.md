# Seim-TG

Seim-TG is a four-port 25 Gb/s time-triggered Ethernet traffic generator for a TSN tester ASIC.
Each port replays a cyclic emission calendar against a PTP hardware clock, builds every frame
ahead of time into a staging buffer and starts it on its 64-bit 25GMII in the 2.56 ns word that
contains its scheduled time, stamped with that word's time. Best-effort streams fill the gaps under
a guard band. A host configures the block through AXI4-Lite and changes calendars, streams and
templates while traffic runs.

```
 AXI4-Lite ──► stg_host ──► register bus, commits ─────────────────────────┐
 (100 MHz)        │                                                        ▼
 pps_in ──► stg_ptc ── lead time, step ──► every core unit            stg_stat
                                                                       ▲    ▲
 stg_cal[p] ── TT requests ──┐                                         │    │
 stg_bg[p]  ── BE requests ──┤                                         │    │
                             ▼                                         │    │
              stg_strm request stage ─► job stage ─► TT/BE job FIFO[p] │    │
                             │                                         │    │
 lane[p]: stg_hdr ─► stg_pay ─► stg_csum ─► stg_stage[p] ─► stg_mac[p] ─► 25GMII[p]
                                             (launch)        (patch, FCS)
```

## Features

- Four 25GMII transmit ports (64 bits at 390.625 MHz), each with a calendar of up to 8,192
  entries, a cycle time from 1 us to 1 s and a 4,000 ns lookahead.
- 4,096 streams with administrative and operational descriptor copies, 512 header templates of up
  to 128 bytes with eight field modifiers each (increment, decrement, random in range, list), and
  hitless changes: calendar swaps at the first cycle boundary at or after a change time, and
  per-stream version bits for descriptors and templates. A change time in the past or inside the
  lookahead is refused.
- Payloads of PRBS-7, -15, -23 or -31 with per-stream state, incrementing byte or a fixed word.
  Fixed, incrementing or random lengths from 64 to 9,216 bytes. IPv4 header and UDP checksums.
- A 20-byte signature with stream, sequence number, the 80-bit launch time of the preamble word
  and a compensation word that keeps the UDP checksum valid, patched at the egress before the FCS.
- Frames late because the wire was busy leave as soon as it frees, flagged and counted, in order.
- Eight background slots per port, paced by token bucket or random gap, started only where they
  end before the next time-triggered launch.
- Error injection per stream (bad FCS, runt, oversize, skipped sequence) every Nth frame up to a
  set count.
- Per-stream and per-port 64-bit counters with an atomic snapshot, and a 512-entry transmit
  timestamp FIFO.
- PTP clock with fractional increment, ppb adjustment, set, step, PPS out and PPS-in capture.

The time-step flush and rewind are not built yet. The known issues document lists this and every
other open point.

## Documents

| Document | Contents |
| --- | --- |
| doc/interface.rst | ports, registers, timing and every rule seen from outside |
| doc/architecture.rst | units, pipelines, memories and budgets |
| doc/design_review.rst | faults found in the architecture and the tests that cover them |
| doc/test_plan.rst | unit and top-level tests and cover points |
| doc/implementation.rst | synthesis and layout results |
| doc/formal.rst | formal properties and results |
| doc/coverage.rst | line and branch coverage |
| doc/known_issues.rst | known issues, missing features and missed targets |
| sw/include/stg_regs.h | register header for software, generated from rtl/stg_regmap_pkg.sv |

## Build and test

The tools and their versions, and which tool runs each step, are listed in tools/README.rst. The
test command, which CI runs through .ci/run, is

```
make ci
```

It runs `make lint` (Verilator and slang on the full and reduced builds), `make test` (every unit
and top-level test on fixed seeds, with assertions on), `make elab` (synthesis reads the whole
design and finds no latch, loop, undriven or multiply driven net) and `make mutants`. Outside CI,
`make synth` synthesizes the full build and `make pnr` takes the reduced build (one port, 512
streams, 1,024 entries, syn/stg_top_reduced.sv) through layout.

## Measured results

Each figure was measured by the make target named beside it. Results that were not measured are
not listed.

| Figure | Target | Result | Make target |
| --- | --- | --- | --- |
| Line rate, 64-byte frames from all 4,096 streams, 4 ports | 100 %, 12-byte average gap | 100.00 %, 11.998-byte average gap, 0 late, every port | `make test` (`line_rate`) |
| TT frames in their scheduled word under full background load | 20,000 a port, all exact | 20,113 a port, 0 late, 20,113 exact, every port | `make test` (`tt_exact`, `+long` line) |
| 50 reconfigurations and two time steps | no loss, duplicate or wrong configuration | not met: the step flush is not built (50 changes without steps pass in `reconfig_nostep`) | `make test` (`reconfig`) |
| Unit and top-level tests | all pass | 69 passed, 0 failed, and 4 known failures listed in dv/known_failing.txt | `make test` |
| Mutants | all killed, at most two waived | 26 killed, 4 proved equivalent, none waived | `make mutants` |
| Full build, cells and registers | | 653,111 cells, 151,480 registers | `make synth` |
| Full build, worst setup slack at the slow corner | 0 or more at 2.56 ns | +97 ps by the layout estimate; -55 ps with ideal clocks before repair, not met (see the known issues) | `make synth` |
| Reduced build, layout | every net routed, no DRC, no negative slack | 0 unrouted, 0 router DRC; setup +296.9 ps (WC), +1,373 ps (BC); hold +36.2 ps (WC), +11.6 ps (BC) | `make pnr` |
| Reduced build, equivalence and netlist | proved, outputs known after reset | routed netlist equal to the synthesized netlist and to the RTL; every control output known after reset from X | `make pnr` |
| Line and branch coverage | 90 % | 96.8 % of lines, 98.1 % of branches (the run fails on the top-level tests in Verilator, see the known issues) | `make coverage` |
| Formal proofs | proved | every property passes, two of them bounded (depths 15 and 17) | `make formal` |

The layout figures were measured on an earlier commit of the RTL, before the calendar and stream
paths were pipelined. doc/implementation.rst names the commit of every synthesis and layout
figure.
