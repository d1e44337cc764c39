# Seim-TG

Seim-TG is a four-port 25 Gb/s time-triggered Ethernet traffic generator for a TSN tester ASIC.
Each port replays a cyclic emission calendar against a PTP hardware clock, builds every frame
ahead of time into a staging buffer and starts it on its 64-bit 25GMII in the 2.56 ns word that
contains its scheduled time, stamped with that word's time. Best-effort streams fill the gaps under
a guard band. A host configures the block through AXI4-Lite and changes calendars, streams and
templates while traffic runs. This is release 1.0. Its known issues (doc/known_issues.rst) include
two cases, found by review, in which a stream that a commit moves between ports carries its
sequence numbers out of order or repeats them after a step.

```
 AXI4-Lite ──► stg_host ──► register bus, commits, IRQ_STEP_DONE ──────────┐
 (100 MHz)        │                                                        ▼
 pps_in ──► stg_ptc ── lead time, step ──► every core unit            stg_stat
                                                                       ▲    ▲
 stg_cal[p] ── TT requests ──┐  ◄── rewind_done                        │    │ flush
 stg_bg[p]  ── BE requests ──┤                                         │    │ events
                             ▼                                         │    │
              stg_strm request stage ─► job stage ─► TT/BE job FIFO[p] │    │
                             ▲ rewinds                                 │    │
 lane[p]: stg_hdr ─► stg_pay ─► stg_csum ─► stg_stage[p] ─► stg_mac[p] ─► 25GMII[p]
                                             (launch, flush)   (patch, FCS)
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
  Fixed, incrementing or random lengths from 64 to 9,216 bytes. IPv4 header and UDP checksums,
  with the bytes of a frame that ends inside its headers or signature defined exactly.
- A 20-byte signature with stream, sequence number, the 80-bit launch time of the preamble word
  and a compensation word that keeps the UDP checksum valid, patched at the egress before the FCS.
- Frames late because the wire was busy leave as soon as it frees, flagged and counted, in order.
- Time steps and sets: staged and queued time-triggered frames of the old time line are flushed
  and counted once, sequence numbers and injection counters are rewound to the oldest flushed
  frame, and every calendar re-anchors a lookahead after the end of its port's rewind, within
  2,000 core cycles of the step. Frequency adjustments need no flush.
- Eight background slots per port, paced by token bucket or random gap, started only where they
  end before the next time-triggered launch.
- Error injection per stream (bad FCS, runt, oversize, skipped sequence) every Nth frame up to a
  set count.
- Per-stream and per-port 64-bit counters (frames, bytes, late, flushed) with an atomic snapshot,
  and a 512-entry transmit timestamp FIFO.
- PTP clock with fractional increment, ppb adjustment, set, step, PPS out and PPS-in capture.

The known issues document lists the limitations and the checks whose reach is limited.

## Documents

| Document | Contents |
| --- | --- |
| doc/interface.rst | ports, registers, timing and every rule seen from outside |
| doc/architecture.rst | units, pipelines, memories and budgets |
| doc/design_review.rst | faults found in the architecture and the tests that cover them |
| doc/test_plan.rst | unit and top-level tests and cover points |
| doc/implementation.rst | synthesis and layout results and the constraints |
| doc/formal.rst | formal properties and results |
| doc/coverage.rst | line and branch coverage and cover points |
| doc/known_issues.rst | limitations and checks with limits |
| sw/include/stg_regs.h | register header for software, generated from rtl/stg_regmap_pkg.sv |

## Build and test

The tools and their versions, and which tool runs each step, are listed in tools/README.rst. The
test command, which CI runs through .ci/run, is

```
make ci
```

It runs `make lint` (the formatter check against lint/verible.flags, then Verilator and slang on
the units, the full build and the reduced build), `make test` (every unit and top-level test on
fixed seeds, with assertions on), `make elab` (synthesis reads the whole design and finds no
latch, loop, undriven or multiply driven net), `make coverage` (line, branch and cover-point
coverage of every testbench in Verilator), `make formal` (the proofs, their covers and their
simulation twins) and `make mutants`. `make format` rewrites the RTL in the committed format.
Outside CI, `make synth` synthesizes the full build and `make pnr` takes the reduced build (one
port, 512 streams, 1,024 entries, syn/stg_top_reduced.sv) through layout, equivalence and netlist
simulation.

## Measured results

Each figure was measured by the make target named beside it, on commit cd4d1ed, whose RTL is
that of the release: the test, coverage, formal and mutant figures by `.ci/run` in a fresh clone
on five cores, the others by `make synth` and `make pnr`. Since then the testbench has changed
only where the strm unit testbench calls one task for its repeated quick commit, after which the
strm unit test and its mutant rows were run again and pass or are killed as before.

| Figure | Target | Result | Make target |
| --- | --- | --- | --- |
| Line rate, 64-byte frames from all 4,096 streams, 4 ports | 100 %, 12-byte average gap | 100.00 %, 11.998-byte average gap, 0 late, every port | `make test` (`line_rate`) |
| TT frames in their scheduled word under full background load | 20,000 a port, all exact | 20,114 a port, 0 late, 20,114 exact, every port | `make test` (`tt_exact`, `+long` line) |
| 50 reconfigurations and two time steps under traffic | no loss, duplicate or wrong configuration | 50 changes (20 calendar, 30 stream) and 2 steps, 0 errors, sequence gaps only where injected | `make test` (`reconfig`) |
| Step sequence, event word to IRQ_STEP_DONE | 2,000 core cycles | longest 794 cycles in the top-level tests (`overload_port_step`), 524 with four full TT buffers (`step_full_buffer`) | `make test` (step tests) |
| Unit and top-level tests | all pass | 97 test runs and checks pass, among them `random_mix` on six seeds, none listed as known failing | `make test` |
| Line and branch coverage | 90 % | 97.5 % of lines, 98.8 % of branches, 47 of 47 cover points hit, 95 runs in Verilator | `make coverage` |
| Formal proofs | proved | every property passes: FIFO order and guard band proved, crossing FIFO, staging integrity and swap boundary bounded (depths 24, 20, 15, and 24 for a swap between two running calendars under one fixed stimulus), covers reached | `make formal` |
| Mutants | all killed, at most two waived | 39 rows, 35 killed, 4 proved equivalent, none waived | `make mutants` |
| Full build, cells and registers | | 928,427 cells, 221,140 registers | `make synth` |
| Full build, worst setup slack at the slow corner | 0 or more at 2.56 ns | +89.9 ps with ideal clocks before repair, +153 ps by the layout estimate | `make synth` |
| Reduced build, layout | every net routed, no DRC, no negative slack | 0 unrouted, 0 router DRC; setup +292.74 ps (WC), +1,198.87 ps (BC); hold +41.89 ps (WC), +4.47 ps (BC) | `make pnr` |
| Reduced build, equivalence and netlist | proved, outputs known after reset, one test passes | routed netlist equal to the synthesized netlist and to the RTL; every control output known after reset from X; `one_port_one_stream` passes on the netlist | `make pnr` |
| CI run, all steps | 30 minutes on two cores | 54.8 minutes on five cores (`.ci/run`, beside synthesis and layout); 62 minutes on two cores, step by step on an earlier tree | `.ci/run`, `make ci` |

