Seim-TG test plan
=================

Seim-TG is verified mainly at the top level against one transaction-level reference model. The
model is written from the Seim-TG interface specification by someone who has not read the RTL, and
it turns the configuration history of a test into the expected frame list of every port, the
expected register values and the expected responses. Where the model and the RTL disagree, the
specification decides which is fixed. The hardest units also have testbenches of their own, checked
against independent implementations written from the same specification.

Every test is self-checking. It calls ``$error`` on any mismatch, has a cycle watchdog, and prints
``TEST PASSED`` as its last line only when every check passed. Tests run on fixed seeds, from
random initial state, with assertions on, and with backpressure, errors and resets under traffic
where the test says so. The status columns say which tests have been written, and this plan
records no results.

Testbench
---------

The top-level testbench instantiates ``stg_top`` with these models around it:

* a 25GMII receiver per port with its own copy of PTP time, rebuilt from the reset values and the
  clock's event latch, which checks the preamble, the FCS, the signature and the word in which
  each preamble arrived against the stamped time, and writes a pcap file;
* an AXI4-Lite host that runs reconfiguration scripts, with random backpressure on the response
  channels and random order of write address and data;
* a grandmaster that slews the clock through ``P_ADJ_PPB``, steps it and drives ``pps_in``.

A scoreboard compares each received frame with the next expected frame of its stream, byte for
byte, and checks the invariants on every frame:

* sequence numbers of a stream rise by one on the wire except where a skip was injected, since
  flushed frames are rewound;
* every frame matches the configuration in force at its scheduled time;
* no time-triggered frame leaves after its word unless it is flagged late;
* no frame is lost or duplicated between the staging buffers and the wire.

After each top-level run tshark decodes the pcap with IPv4 and UDP checksum validation on, and the
run fails on any bad checksum that was not injected.

Unit tests
----------

Unit tests live in ``dv/unit/<name>/``. Expected values come from models in the testbench.

.. list-table::
   :header-rows: 1
   :widths: 16 22 50 12

   * - Unit
     - Test
     - Checks
     - Status
   * - ``stg_ptc``
     - ``ptc``
     - Accumulator against a 96-bit integer model over 10^7 words, second carry, ppb formula
       over the whole range, set and step at one word, event latch, rounded-up ``tl`` and
       ``tl_next``, pin time delay, PPS out edge word, PPS-in capture
     - written
   * - ``stg_host``
     - ``host``
     - Pipelined accesses, write address and data in either order, in-order responses, every
       ``SLVERR`` case, commit refusal reasons, interrupt set and clear, each reset alone with an
       access in the first cycle after release
     - written
   * - ``stg_cal``
     - ``cal``
     - Emission order and lookahead, one entry a cycle, stall on a full FIFO, skipped entries,
       swap instant for base times before and after C, no old entry at or after C before S is
       known, lock until S, re-anchor after a step, restore of the old calendar
     - written
   * - ``stg_cal``
     - ``cal_anchor``
     - Anchor unit against a model of the first boundary base + k x cycle (k >= 0) at or after
       a point, on and beside boundaries, across second rollovers and with the base after the
       point
     - written
   * - ``stg_strm``
     - ``strm``
     - Request checks and drops, job FIFO place reservation, one request a cycle and one job per
       two cycles, sequence numbers, injection schedule, length and modifier sequences, random
       draws, PRBS jump-ahead against a bit-serial model, copy choice against T, commit
       completion conditions, state-valid start values
     - in progress
   * - ``stg_bg``
     - ``bg``
     - Token bucket accounting, round robin, at most two requests outstanding per slot, random
       gap draws, guard band decision against an exact model of the wire
     - written
   * - lane
     - ``lane``
     - ``stg_hdr``, ``stg_pay`` and ``stg_csum`` together: frame bytes for every payload mode,
       modifier operation and length, field order, IPv4 and UDP checksums, checksum lines last,
       TT first, BE waiting for space, no BE build while a TT job waits
     - written
   * - ``stg_stage``
     - ``stage``
     - Line reservation and free, record order, launch word and late flag, TT before BE, full
       buffers that wrap, reset with frames staged
     - written
   * - ``stg_stage``
     - ``stage``
     - Step flush and rewind order newest first, restart by a second step
     - not yet written, the step flush is not built
   * - ``stg_mac``
     - ``mac``
     - Preamble and terminate placement, deficit idle count over all lengths mod 8, the gap
       after BE frames, signature patch and compensation word, CRC-32, bad FCS
     - written
   * - ``stg_stat``
     - ``stat``
     - Counter updates with same-stream bypass, snapshot consistency with updates in the same
       cycle, low-then-high reads, timestamp FIFO order, overflow count
     - written
   * - Library
     - ``lib_fifo``, ``lib_afifo``, ``lib_afifo_reset``, ``lib_ram``, ``lib_ram_macro``,
       ``lib_sync``
     - FIFO order and flush, crossing FIFO with both sides and with one side in reset, RAM
       wrapper in flops and tiled onto macros, data and reset synchronizers
     - written

Top-level tests
---------------

The top-level tests are listed in ``dv/top/tests.list`` and run by ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 24 64 12

   * - Test
     - Purpose and pass criterion
     - Status
   * - ``self_crc``, ``self_loopback``, ``self_loopback_fault``
     - The testbench's own CRC, checksum and receiver code against known vectors and a loopback
       transmitter of its own. The fault variant plants errors that the receiver and the capture
       check must report.
     - passes
   * - ``one_port_one_stream``
     - One port, an L2 and an IPv4/UDP stream with signature, through the calendar, builder,
       staging and MAC into the receiver. Every frame in its word with the exact stamp.
     - passes
   * - ``four_port_many``
     - Four ports, many streams and templates, every payload, length and modifier mode, three
       seeds. All frames match the model.
     - passes
   * - ``line_rate``
     - Target 1: all four ports at line rate with 64-byte frames from all 4,096 streams.
     - passes
   * - ``tt_exact``
     - Target 2: time-triggered frames under full background load in both pacing modes. The CI
       line sends about 2,000 frames a port and the ``+long`` line 20,000.
     - passes
   * - ``reconfig_nostep``
     - Target 3 without the time steps: 50 calendar and stream changes under traffic.
     - fails, see the known issues
   * - ``reconfig``
     - Target 3 in full, with two time steps.
     - fails, the step flush is not built
   * - ``be_fill``
     - Background fill between TT frames under the guard band, every TT frame on time.
     - passes
   * - ``cal_commit``
     - Calendar swaps at a change time, refusal inside the lookahead window, pending and done
       status.
     - fails, see the known issues
   * - ``clock_slew``
     - Frequency adjustment under traffic.
     - passes
   * - ``time_step``
     - A forward step with frames staged.
     - fails, the step flush is not built
   * - ``inject``
     - Every injection kind, every Nth frame and a set count, across a stream commit.
     - fails, see the known issues
   * - ``stats``
     - Per-port and per-stream counters, a snapshot under traffic, the timestamp FIFO with
       overflow, and the interrupt.
     - passes
   * - ``reset_core_mid``, ``reset_host_mid``
     - Each domain's reset alone in mid-traffic, with an access in the first host cycle after
       release.
     - passes
   * - ``script``
     - Register scripts from ``dv/tests/cases``: register access and refusals, and a stream
       change.
     - passes
   * - ``rev2_case1`` to ``rev2_case6``
     - The six cases of the second architecture review (see the design review).
     - cases 1 to 4 and 6 pass, case 5 fails because the step flush is not built
   * - ``gate_level`` (``make pnr``)
     - The synthesized reduced netlist started from X leaves reset with every control output
       known, and runs ``one_port_one_stream``.
     - see the implementation document

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 8 62 18 12

   * - #
     - Target
     - Measured
     - Status
   * - 1
     - All four ports sustain 100 % line rate with 64-byte frames drawn from all 4,096 streams, at
       an average gap of 12 bytes.
     - 100.00 %, average gap 11.998 bytes, 0 late, every port (``line_rate``)
     - met
   * - 2
     - Over at least 20,000 TT frames per port under full background load, every frame not
       flagged late leaves in its scheduled word and carries that word's time.
     - 20,113 frames a port, 0 late, 20,113 exact (``tt_exact`` with ``+long``)
     - met
   * - 3
     - Across 50 reconfigurations and two time steps under traffic, no frame is lost,
       duplicated or built from the wrong configuration, and sequence gaps appear only where
       injected.
     - see the known issues (``reconfig``, ``reconfig_nostep``)
     - not met

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 26 62 12

   * - Test
     - Case and expected outcome
     - Status
   * - ``cycle_overrun``
     - A frame runs past the cycle boundary into the next cycle's first entry, which leaves late
       and flagged, and nothing is dropped.
     - not yet written
   * - ``change_in_lookahead``
     - Calendar and stream commits with change times already past, inside the lookahead and one
       nanosecond past it. The first two are refused with reason time and change nothing.
     - not yet written
   * - ``step_back_multi_cycle``
     - A backward step of more than one cycle with frames staged. Staged TT frames are flushed
       and counted, numbers rewound, and emission re-anchors a lookahead after the rewind with
       no late frame.
     - not yet written
   * - ``delete_staged``
     - A stream deleted by a commit while its frames are staged. Frames scheduled before T leave,
       later requests are dropped and counted.
     - not yet written
   * - ``adjust_short_cycle``
     - A frequency adjustment makes the cycle shorter than its frames. Excess frames leave late
       in order, none is dropped, and no flush happens.
     - not yet written

Review cases
------------

Each fault in the Seim-TG design review gets a directed test. R1 to R12 are covered by the tests
named in the review table. The cases of the second review also get the directed top-level tests
below.

.. list-table::
   :header-rows: 1
   :widths: 8 26 54 12

   * - #
     - Test
     - Case and expected outcome
     - Status
   * - R13
     - ``overload_port_step``
     - Port 0 overloaded with 9,216-byte TT frames, port 1 at 64-byte line rate, then a step.
       Port 1 stays on time and the step completes on every port.
     - not yet written
   * - R14
     - ``be_oversize_full``
     - Oversize injection on a BE stream with the BE buffer nearly full. No staged frame is
       overwritten, every BE frame carries its own bytes.
     - not yet written
   * - R15
     - ``commit_queued_pre_t``
     - A late port holds a request scheduled before T when a commit changing its stream
       completes. The frame uses the old copy and the commit waits for it.
     - not yet written
   * - R16
     - ``be_build_tt_wait``
     - Back-to-back 9,216-byte TT frames with a 9,216-byte BE job arriving while the second waits
       for space. The TT frame leaves in its word.
     - not yet written
   * - R17
     - ``step_after_swap``
     - A backward step of 1 ms just after the lookahead crossed S. The old calendar runs until S
       in the new time line and the commit stays pending until then.
     - not yet written
   * - R18
     - ``build_state_start``
     - First frames after reset, and a commit from PRBS-31 to PRBS-7 and from a 16-value list to
       a 4-value list. Payloads and fields match the start values in the specification.
     - not yet written

Cover points
------------

Top-level and unit tests together must hit each of these, measured by covergroups in the testbench.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Group
     - Points
   * - Commits
     - Each refusal reason for both kinds, commit while pending, S equal to C, base time before
       and after C, calendar and stream commits at one change time, done with an idle calendar
   * - Calendar
     - Skipped entry, emission stalled by a full FIFO, entry count 0 and 8,192, cycle time at
       1 us and 1 s
   * - Request path
     - Each drop reason, request stage busy every cycle for 1,000 cycles, job FIFO full on one
       port while others run
   * - Lane
     - Each payload mode, length mode, modifier operation with wrap, list wrap, TT job waiting
       for space, BE job waiting while a TT job passes
   * - Launch
     - Late frame, TT due while the wire is busy, guard band refusing a BE frame, deficit idle
       count at every value 0 to 7, gap after a BE frame for every length mod 8
   * - Step
     - Forward and backward step, step during a rewind, step before and after a lookahead swap,
       step with a stream commit pending
   * - Statistics
     - Snapshot in the cycle of an update to the same stream, high word read without its low word,
       timestamp FIFO full and popped in one cycle
   * - Injection
     - Each kind, count reached, injected frame flushed and rewound
   * - Host
     - Write address before data and after, eight accesses outstanding, response backpressure,
       interrupt event and clear in one cycle, each reset with an access outstanding

Formal properties
-----------------

SymbiYosys proves these at small sizes (one port, 16 streams, 32 entries), each also written as
concurrent SVA that runs in simulation. A bounded proof states its depth.

.. list-table::
   :header-rows: 1
   :widths: 24 64 12

   * - Property
     - Statement
     - Status
   * - Swap boundary
     - No request with a scheduled time at or after S comes from the old bank, and none below S
       from the new bank.
     - not yet written
   * - Staging integrity
     - Every reserved line is written once and read once, and records leave in the order they
       were pushed.
     - not yet written
   * - Guard band
     - A BE frame granted in word w ends with its gap before the word of the next TT frame.
     - not yet written
   * - Progress
     - A step sequence ends within its bound with any mix of full FIFOs.
     - not yet written

Coverage and mutants
--------------------

Line and branch coverage of the RTL must reach 90 %, with every exclusion given a reason. Thirty
one-line mutants, drawn once across the units, half in control logic, are each run against the test
that should catch them. A survivor gets a new test or is proved equivalent. Neither has been run
yet.
