# Seim-TG

Seim-TG is a four-port 25 Gb/s time-triggered Ethernet traffic generator for a TSN tester ASIC.
Each port replays a cyclic emission calendar against a PTP hardware clock, builds every frame
ahead of time into a staging buffer and starts it on its 64-bit 25GMII in the 2.56 ns word that
contains its scheduled time, stamped with that word's time. Best-effort streams fill the gaps under
a guard band. A host configures the block through AXI4-Lite and changes calendars, streams and
templates while traffic runs. A receive analyzer beside the generator checks the frames that
arrive on four 25GMII receive ports and keeps per-stream loss, reorder, duplicate, latency and
jitter figures from their signatures. Each port can also replay a capture of frames from external
memory over an AXI4 read master, in place of its calendar, with every frame sent in the word of its
scheduled time. This is release 1.2, which adds capture replay. The reduced build with its replay
port is laid out with no negative slack and proved equal to its RTL, and the full build meets the
clock by both figures of synthesis. CI takes longer than its half-hour aim and, on two cores, than
its limit of 60 minutes. This and the other limitations are described in the Seim-TG known issues.

```
 AXI4-Lite ──► stg_host ──► register bus, commits, IRQ_STEP_DONE ──────────┐
 (100 MHz)        │                                                        ▼
 pps_in ──► stg_ptc ── lead time, step ──► every core unit            stg_stat
                                                                       ▲    ▲
 stg_cal[p] ── TT requests ──────┐  ◄── rewind_done                    │    │ flush
 stg_replay ── replay requests ──┤  (port p replaying)                 │    │ events
  ▲ AXI4 read (AR, R)            │  buffer lines ─► lane[p]            │    │
 stg_bg[p]  ── BE requests ──────┤                                     │    │
                                 ▼                                     │    │
              stg_strm request stage ─► job stage ─► TT FIFO, BE pool  │    │
                             ▲ rewinds                                 │    │
 lane[p]: stg_hdr ─► stg_pay ─► stg_csum ─► stg_stage[p] ─► stg_mac[p] ─► 25GMII tx[p]
                                             (launch, flush)   (patch, FCS)

 25GMII rx[p] ─► stg_rx_port[p] ── records ──► stg_rx_stream ◄── S_SNAPSHOT, R_CLEAR
                      ▲ pin time, epoch, step marks from stg_ptc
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
  frame above the stream's launch mark, so no number is ever sent twice, and every calendar
  re-anchors a lookahead after the end of its port's rewind, within 2,000 core cycles of the step.
  A new descriptor copy's injection schedule starts afresh at its first frame sent. Frequency
  adjustments need no flush. Each set and step advances a 4-bit time-line epoch that the
  signature carries.
- Eight background slots per port, paced by token bucket or by a random gap counted from the
  slot's own previous start. Their jobs wait in a pool, two places per slot, until the slot admits
  them for the window in sight or for the window floor, a window that recurs at least once in
  seven, and start only where they end before the next time-triggered launch. A job that fits no
  window holds back no other slot. A staged frame that no window fits any more, or a slot disabled
  with requests outstanding, starts a background flush of the port, which flushes and counts its
  background frames and rewinds their streams, so their numbers still rise by one.
- Error injection per stream (bad FCS, runt, oversize, skipped sequence) every Nth frame up to a
  set count.
- Per-stream and per-port 64-bit counters (frames, bytes, late, flushed) with an atomic snapshot,
  and a 512-entry transmit timestamp FIFO.
- PTP clock with fractional increment, ppb adjustment, set, step, PPS out and PPS-in capture.
- While a stream commit waits, only writes to the marked streams and templates are refused, and a
  busy bit per template shows when its retired copy can be written again.
- Capture replay per port from external memory through one AXI4 read master (512-bit data, 48-bit
  addresses, bursts of up to 16 beats, read data of the four ports interleaved), with a 32 KB
  prefetch buffer per port. Records carry their send time, length from 60 to 9,600 bytes, a bad-FCS,
  a timestamp and a signature-stamp flag and a tag. Replays loop by count and period, stop, end on
  format or bus errors with the failing address, restart after a time step without moving an armed
  start, and hold background frames back while the next record's time is unknown. Arms and calendar
  commits of one port exclude each other.
- Receive analyzer on four 25GMII receive ports: starts in lane 0 or 4 and any gap, preamble,
  length, code and FCS checks, four candidate signature offsets checked by pattern, stream,
  compensation word and a plausible launch time, arrival time taken as the launch time is stamped
  (a straight loopback measures 0 ns), per-port 64-bit counters, and per-stream 64-bit frames,
  bytes, late, lost, reordered, duplicate and beyond-window counts, latency minimum, maximum, sum
  and count, and RFC 3550 jitter, with a snapshot shared with the generator's counters and a clear.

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

The tools and their versions, and which tool runs each step, are listed in tools/. The
test command, which CI runs through .ci/run, is

```
make ci
```

It runs `make lint` (the formatter check against lint/verible.flags, then Verilator and slang on
the units, the full build and the reduced build), `make test` (every unit and top-level test on
fixed seeds, with assertions on), `make elab` (synthesis reads the whole design and finds no
latch, loop, undriven or multiply driven net), `make coverage` (line, branch and cover-point
coverage of every testbench in Verilator), `make formal` (the proofs, their covers and their
simulation twins) and `make mutants`, side by side on one budget of jobs. `make format` rewrites
the RTL in the committed format.
Outside CI, `make synth` synthesizes the full build and `make pnr` takes the reduced build (one
port, 512 streams, 1,024 entries, syn/stg_top_reduced.sv) through layout, equivalence and netlist
simulation.

## Measured results

Each figure was measured by the make target named beside it. The test, coverage, formal, mutant
and CI figures come from one `.ci/run` of commit f75db41 in a fresh clone with an empty HOME, on
two pinned cores with two jobs, alone on the machine. Its lint step failed on the formatting of two
RTL files, which the next commit mends with whitespace alone (the known issues give the details).
Synthesis of the full build and the layout steps ran on commit 8156ac0, whose RTL differs from
the release RTL only in that whitespace.

| Figure | Target | Result | Make target |
| --- | --- | --- | --- |
| Line rate, 64-byte frames from all 4,096 streams, 4 ports | 100 %, 12-byte average gap | 100.00 %, 11.998-byte average gap, 0 late, every port | `make test` (`line_rate`) |
| TT frames in their scheduled word under full background load | 20,000 a port, all exact | 20,112 a port, 0 late, 20,112 exact, every port | `make test` (`tt_exact`, `+long` line) |
| 50 reconfigurations and two time steps under traffic | no loss, duplicate or wrong configuration | 50 changes (20 calendar, 30 stream) and 2 steps, 0 errors, sequence gaps only where injected | `make test` (`reconfig`) |
| Step sequence, event word to IRQ_STEP_DONE | 2,000 core cycles | longest 1,407 cycles (`overload_port_step`), 525 with four full TT buffers (`step_full_buffer`) | `make test` (step tests) |
| Receive, four ports at the shortest gaps, all 4,096 streams | every frame analyzed, no record lost, every figure equal to the model | 32,768 frames a port (64-byte frames at 8-byte gaps and 67-byte frames at the 5-byte minimum, half of them starting in lane 4), 32,768 records a port, 0 lost, every read figure equal | `make test` (`rx_source_rate`, `+long` line) |
| Receive, transmit ports wired to receive ports at line rate | latency exactly 0 ns, jitter 0; through a delay of k words, the model's latency | ports 0 and 1 wired straight: 1,438 and 1,476 frames, every latency 0 ns; ports 2 and 3 through 37 and 1,200 words: 94 to 95 ns and 3,072 ns, equal to the model | `make test` (`rx_line_rate`) |
| Receive, every impairment, two steps, snapshots and a clear | 20,000 frames a port, every figure equal to the model | 23,072 to 23,137 frames a port on the wire, each impairment 83 to 155 times a port, 2 steps, 11 snapshots, 1 clear, every per-port counter and every figure of 64 streams equal | `make test` (`rx_impaired`, `+long` line) |
| Replay, four ports of 64-byte frames at line rate, 1 us read latency, stalls and interleaved read data | every frame in its word, stamped with that word's time, byte-exact, none late | 2,000 frames a port, 0 late, 2,000 exact, average gap 11.998 bytes; 4,980 of 10,000 beats interleaved, 297 bursts completed out of order | `make test` (`rp_line_rate`) |
| Replay, lengths 60 to 9,600 bytes at line rate, 4 us read latency | none late | 100 frames a port from 60 to 9,600 bytes, 0 late, 100 exact | `make test` (`rp_mixed_lengths`) |
| Replay with loops, background load, two time steps and a stop | 20,000 frames a port, every frame, counter and timestamp entry equal to the model | 20,105 to 20,217 frames a port, 0 late, every frame exact, 33 to 35 flushed a port, every counter and timestamp entry equal | `make test` (`rp_exact`, `+long` line) |
| Unit and top-level tests | all pass | 181 test runs and checks passed, none listed as known failing | `make test` |
| Line and branch coverage | 90 % | 97.7 % of lines (1,127/1,154), 99.0 % of branches (1,661/1,678), 85 of 85 cover points, every unit testbench and the seven top-level runs of `dv/coverage/top_runs` passing | `make coverage` |
| Formal proofs | proved | every property passes: FIFO order proved by PDR, guard band and receive record queues by k-induction, crossing FIFO, staging integrity, background flush, swap boundary and replay buffer bounded (depths 40, 20, 24, 15, 24 for a swap between two running calendars under one fixed stimulus, and 20), covers reached | `make formal` |
| Mutants | all killed, at most two waived | 104 rows (12 over `stg_replay`, 47 over the background admission, the job pool, the background flush, the rewinds and the stream commit check), 94 killed, 9 proved equivalent, 1 waived with its reason | `make mutants` |
| Full build, cells and registers | | 1,388,514 cells, 339,041 registers, 1,503,172 um2 | `make synth` |
| Full build, worst setup slack at the slow corner | 0 or more at 2.56 ns by both figures | +17.96 ps with ideal clocks before repair (the free line count of a staging buffer), total 0, +116 ps by the layout estimate | `make synth` |
| Reduced build with its replay port, layout | every net routed, no DRC, no negative slack at WC and BC, min and max delay on every port | 544,113 nets, 0 unrouted, 0 DRC violations, setup +223.38 and +935.76 ps, hold +33.37 and +1.42 ps at WC and BC, no port without both delays, port delays against virtual clocks that follow the tree | `make pnr` (`pnr-layout`) |
| Reduced build, equivalence and netlist | proved, outputs known after reset, one replay test passes | routed netlist equivalent to the synthesized netlist and to the RTL; every control output known after reset from X on the synthesized netlist; `one_port_one_stream`, `rx_one_port` and `rp_short_period` pass on it | `make pnr` (`pnr-equivalence`, `pnr-reset-check`, `pnr-top-test`) |
| CI run, all steps | aim half an hour; CI's limit on two cores 60 minutes | 4,506 s (75 minutes) on two pinned cores with two jobs, alone on the machine: `make test` 3,681 s, `make coverage` 2,105 s, `make mutants` 1,139 s, `make formal` 821 s, `make lint` 105 s (failed on formatting, mended by whitespace in the next commit), `make elab` 3 s, side by side; over the aim and over the limit of 60 minutes (known issues) | `.ci/run`, `make ci` |
