Seim-TG test plan
=================

Seim-TG is verified mainly at the top level against one transaction-level reference model. The
model is written from the Seim-TG interface specification without reference to the RTL, and
it turns the configuration history of a test into the expected frame list of every port, the
expected register values and the expected responses. Where the model and the RTL disagree, the
specification decides which is fixed. The hardest units also have testbenches of their own, checked
against independent implementations written from the same specification.

Every test is self-checking. It calls ``$error`` on any mismatch, has a cycle watchdog, and prints
``TEST PASSED`` as its last line only when every check passed. Tests run on fixed seeds, from
random initial state, with assertions on, and with backpressure, errors and resets under traffic
where the test says so.

``make test`` runs every unit test on the seeds of its folder and every line of
``dv/top/tests.list``, the top-level runs first in the order of that list, which names the longest
first. One run of each testbench fills the simulator's compile cache before its other runs start,
and runs of other testbenches use the free jobs meanwhile. Each run is held to one core of its
own, except the three ``+long`` lines, which are marked ``+all_cores``. The status columns below
give the outcome of ``make test``, and ``dv/known_failing.txt`` lists no test. ``make ci`` runs
``lint``, ``test``, ``elab``, ``coverage``, ``formal`` and ``mutants``, and each step runs even
when an earlier one fails.

The steps run side by side on one budget of jobs, the one with the longest chain first and the
mutant rows last. One ``.ci/run`` of commit f75db41 on two pinned cores with two jobs, in a fresh
clone with an empty HOME and alone on the machine, took 4,506 s, against the requirements' aim of
half an hour, and every step passed but the format check of ``make lint``, as the known issues
describe. The wall time of each step in that run is given below.

.. list-table::
   :header-rows: 1
   :widths: 30 30

   * - Make target
     - Wall time (s)
   * - ``test``
     - 3,681, 181 runs and checks passed
   * - ``coverage``
     - 2,105
   * - ``formal``
     - 821
   * - ``mutants``
     - 1,139
   * - ``lint``
     - 105, failed on the format of two RTL files
   * - ``elab``
     - 3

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
* no frame is lost or duplicated between the staging buffers and the wire;
* a token-bucket slot has sent no more than its depth, its refills since it was enabled and two
  of its longest frames;
* a frame of a random-gap slot starts at least ceil((L + 20 + g) / 8) words after the slot's
  previous frame of length L, with g the slot's minimum gap, and at least ceil(g / 8) words after
  a write to the slot's registers.

After each top-level run tshark decodes the pcap with IPv4 and UDP checksum validation on, and the
run fails on any bad checksum that was not injected.

Unit tests
----------

Unit tests live in ``dv/unit/<name>/``. Expected values come from models in the testbench. A
``seeds`` file in the folder names the seeds that ``make test`` runs.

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
       ``tl_next``, pin time delay, PPS out edge word, PPS-in capture, a ``P_INC_NS`` write
       with bits [31:8] set
     - passes
   * - ``stg_host``
     - ``host``
     - Pipelined accesses, write address and data in either order, in-order responses, every
       ``SLVERR`` case, commit refusal reasons, interrupt set and clear, ``IRQ_STEP_DONE`` set
       when the last busy port ends its step sequence and kept over a clear that meets it, each
       reset alone with an access in the first cycle after release, and each reset placed from two
       units before to two after an edge of the other clock with accesses outstanding, and short
       resets of both domains close together in either order, and a second short reset of one
       domain just after the other domain's side of a crossing FIFO has taken the new offer of
       the first, at a core clock phase drawn per seed. Every accepted access completes once,
       with ``SLVERR`` when the core cannot have answered it or when it was taken within three
       host cycles of a core reset, and every write on the register bus is one the host sent.
       After every release a ready signal rises within the specification's limit, unless eight
       accesses are held. A calendar commit request on every port and a stream commit request
       reach the core from three cycles before to three cycles after the completion of the
       pending commit of their kind (``commit_meets_done``).
       In the cycle of the completion the request is refused as busy with the pending bit clear,
       both interrupt bits of the kind are set and the next request is accepted
     - passes
   * - ``stg_cal``
     - ``cal``
     - Emission order and lookahead, one entry a cycle, stall on a full FIFO, skipped entries,
       swap instant for base times before and after C, no old entry at or after C before S is
       known, lock until S, restore of the old calendar. After a step, no request until the
       rewind ends and a re-anchor at TL plus the lookahead, with the rewind ending after one word
       and 1,900 words late, a second step during the wait, ``rewind_done`` in a step word
       ignored, commits and S passing during the wait, and a switch back. ``E_STREAM`` writes
       carry random bits above the stream field. ``cal_cycle`` shows the cycle time of the
       calendar in force outside a commit, 0 for none or an empty one, and all ones while the
       port replays
     - passes
   * - ``stg_cal``
     - ``cal_anchor``
     - Anchor unit against a model of the first boundary base + k x cycle (k >= 0) at or after
       a point, on and beside boundaries, across second rollovers and with the base after the
       point
     - passes
   * - ``stg_strm``
     - ``strm``
     - Request checks and drops, job FIFO place reservation, one request a cycle and one job per
       two cycles, sequence numbers, injection schedule, length and modifier sequences, random
       draws, PRBS jump-ahead against a bit-serial model, copy choice against T, commit
       completion conditions, state-valid start values
     - passes
   * - ``stg_strm``
     - ``strm``
     - Rewinds in random order, sequence numbers across 2^32, skip and bad-FCS injection rewound,
       a job behind a rewind and a rewind behind a job of the same stream, no background or
       new-epoch request taken while a sequence runs, a rewind is pending or old work is held
       (``hold_across_ports``, ``hold_sequence_busy``, ``hold_work_in_flight``), a stream moved
       to another port by a commit during a sequence (``step_moved_stream``), 4 x 264 rewinds
       against old work (``rewind_overload``), reset in mid-sequence
     - passes
   * - ``stg_strm``
     - ``strm``
     - A stream commit gives a stream with skipped-sequence injection every second frame a new
       copy, and a step flushes only the new copy's frames after T. The old copy's frames built
       again below T go on with its own schedule: with ``D_INJ_COUNT`` 2 used up none is injected,
       and with 0 the every-second schedule runs on (``old_copy_after_new_copy_step``)
     - passes
   * - ``stg_strm``
     - ``strm``
     - Writes to ``M_MARK_STREAM`` and ``M_MARK_TEMPLATE`` with bits set above the index field
       are accepted and mark the stream or template of the index (``mark_upper_bits``)
     - passes
   * - ``stg_strm``
     - ``strm``
     - Every port starts a frame in the word before a step's event word and offers a rewind from
       the word after it, with the work queue full of work that the step makes old. Old work
       waits nine cycles for the launch mark unit and one rewind, within the bound of the
       assertion ``old_work_served`` (``old_work_behind_marks``)
     - passes
   * - ``stg_strm``
     - ``strm``
     - Background requests of a stream that a commit makes time-triggered or moves to another
       port, dropped in the lookahead before T, with and without a step in that window, and none
       dropped for a stream that stays background on its port (``leave_background``); a PRBS
       stream moved to another port with another order, with an old-copy job built after the new
       copy's (``prbs_order_after_move``); per stream, sequence numbers rise by one in the order
       of scheduled time (TT) or request time (BE). Background requests of a stream turned from
       TT to BE dropped while an old-copy frame below T waits to start, and the commit held for it
       (``leave_time_triggered``); a commit not held by background jobs of an unmarked template
       that a lane does not take (``commit_past_held_background``), nor by those of the marked
       template itself, whose retired copy then refuses list and modifier definition writes until
       the lane has read them (``commit_on_held_template``)
     - passes
   * - ``stg_strm``
     - ``strm``
     - Background job pool: every offer against a model of the pool rules (the oldest job whose
       slot is admitted and with no older job of its slot or stream, offered in the cycle after
       the pick), the offered job unchanged until its take, the take report's slot and length,
       and never more than 16 requests outstanding a port. Directed cases: a slot not admitted
       holds back no other slot, a stream's job in an admitted slot waits for its older job in
       another slot, a slot's jobs in job order, and the oldest first whatever the slot numbers
       (``pool_admission``); random admission on every port with the lane stalling
       (``pool_random_admit``)
     - passes
   * - ``stg_strm``
     - ``strm``
     - A backward step of 10 us across the change time T of a stream commit, placed in each of
       the ten words from six after to three before the word in which the commit completes
       without a step, and once three words before the time reaches T (``commit_step_sweep``).
       Old-copy frames below T have started and three new-copy frames after T are flushed by the
       step. A step in the two words before completion, or later, leaves the completion in its
       word, and frames after the step use the new copies also below T. A step before T keeps
       the commit pending, with its marks, busy bit and old version bit, until the new time line
       reaches T. The numbers go on from the last frame started, so none is lost or repeated
     - passes
   * - ``stg_strm``
     - ``strm_commit_latency``
     - The commit of ``commit_step_sweep`` with every condition met must complete within four
       words of the time reaching T. A backward step four words before its completion, and also
       halfway to it when the completion comes more than eight words after T, must find it done
       if the time had reached T before the step, and pending until the new time line reaches T
       otherwise
     - passes
   * - ``stg_bg``
     - ``bg``
     - Token bucket accounting, round robin, at most two requests outstanding per slot and 16
       per port against a model of the pool and lane, random gap draws and start-to-start
       distances against the reference draws, guard band decision against an exact model of the
       wire, falling next-TT bounds and time steps forward and back, one during the rewind of
       another. Directed cases: 9,216-byte frames that never fit between time-triggered frames
       2,500 ns apart are never admitted and leave once the port is idle, while a slot of 64-byte
       frames beside them keeps its rate; a 16,000-byte random gap beside a token bucket of
       2 bytes a cycle, which keeps its rate; a random gap slot disabled with ``GAP_MODE`` kept,
       whose frames leave at once and which draws nothing, followed by a gap slot whose starts
       follow the reference draws exactly and a token bucket slot at its rate. The window
       maximum: every sample against the window from the first free word to the bound, admission
       and flush of frames at D + 2 = M and M + 1 ns, a frame that fits no window flushed within
       two periods but not while the maximum learns, the maximum held through a step's hold with
       no fitting frame flushed around it
     - passes
   * - ``stg_bg``
     - ``bg_pool_hold``
     - Time-triggered frames of 9,216 bytes every 5,800 ns, whose gaps of about 2,840 ns fit no
       9,216-byte background frame. Slot 3 sends 64-byte frames from a bucket of 64 bytes every 64
       cycles, and over 12,000 cycles beside slot 5 of 9,216-byte frames it must still start 20.
       Then four slots leave two frames each that never fit beside time-triggered frames every
       2,500 ns and are disabled, the eight frames must still wait, and a slot enabled after them
       must send 90 % of its 64-byte frames at one every 64 cycles
     - passes
   * - ``stg_bg``
     - ``bg_late_calendar``
     - A 9,216-byte frame taken with no time-triggered frame in sight, then a calendar whose first
       frame appears 4,100 ns after the take and one every 2,500 ns after it. The frame must be
       flushed within two periods of the first time-triggered frame and not before the window
       maximum has learnt the calendar, the later 9,216-byte jobs must stay in the pool, and a
       slot of 64-byte frames beside it must keep its rate
     - passes
   * - ``stg_bg``
     - ``bg_reenable_hold``
     - A slot whose 9,216-byte frames never fit between time-triggered frames every 2,500 ns is
       disabled and enabled again with 64-byte frames. Both old jobs must be flushed and none
       started, and the new stream and another slot must keep their rates. Then the same with a
       dropped request of the new stream answered before the second old job leaves
     - passes
   * - lane
     - ``lane``
     - ``stg_hdr``, ``stg_pay`` and ``stg_csum`` together: frame bytes for every payload mode,
       modifier operation and length, field order, IPv4 and UDP checksums, checksum lines last,
       TT first, BE waiting for space, no BE build while a TT job waits. At a step, old TT jobs
       without a reservation are discarded, a reserved old frame is built to its end, each job
       releases its template copy once, and BE frames go on
     - passes
   * - ``stg_stage``
     - ``stage``
     - Line reservation and free, record order, launch word and late flag, TT before BE, full
       buffers that wrap, reset with frames staged, ``be_start`` for every background start and
       ``frame_start`` with ``frame_len`` for every start of either class. Background flushes on
       random registered requests: the flushed frame never reaches the wire, the next one starts
       normally, one flush event with ``be`` set and none in the rewind queue, no start in the
       cycle after a request, and a request that waits behind a time-triggered flush, a lane
       discard or a step sequence
     - passes
   * - ``stg_stage``
     - ``stage``
     - Step sequence, 12 a seed: a full buffer of 256 64-byte records and six jobs, a jumbo
       buffer, a jumbo frame on the wire that completes, due frames behind a slow wire, lane
       discards while records flush, a restart by a second step, a step in the cycle in which
       the end shows, a full rewind queue, reset in mid-sequence. Flush events and rewinds are
       checked against the model with the statistics end held off for up to 150 cycles and the
       stream end for up to 800
     - passes
   * - ``stg_mac``
     - ``mac``
     - Preamble and terminate placement, deficit idle count over all lengths mod 8, the gap
       after BE frames, signature patch and compensation word, CRC-32, bad FCS
     - passes
   * - ``stg_stat``
     - ``stat``
     - Counter updates with same-stream bypass, snapshot consistency with updates in the same
       cycle, low-then-high reads, timestamp FIFO order, overflow count. Flush counting into
       ``S_FLUSHED`` and ``SS_FLUSHED`` per port, a full buffer flushed on every port under
       line-rate launches, bursts of 272 flushes a port with a snapshot in mid-burst, the last
       count within 1 us (390 cycles) of the last event taken, refusal while the flush queue is
       full, reset in mid-burst
     - passes
   * - ``stg_rx_port``
     - ``rx_port``
     - A character model of the wire written from the specification, with its own CRC,
       compensation sum and time arithmetic. Every record checked for value and exact cycle, and
       every counter read back after each batch. Terminate and start at every gap from 0 to 11
       bytes, lengths 56 to 71, starts in lanes 0 and 4, cut frames, error and start characters,
       preamble faults, frames at 16,383, 16,384 and 16,421 bytes with every kind of dropped
       character in every lane, false candidates (bad compensation word at each bit, future time,
       stream past the build, wrong epoch, flag and magic faults, nanoseconds of 10^9 or more),
       previous-epoch frames after steps, latencies up to 5.99 s and a seconds difference that
       wraps 2^48, settings and ``EN`` rewritten during long frames, the first word after reset,
       ``clear`` during traffic, reset in mid-frame, register errors and the held high word
       across both receive windows
     - passes
   * - ``stg_rx_stream``
     - ``rx_stream``, ``rx_stream_reduced``
     - Reference model self-check first (every sequence case, window edges at 64, first number,
       wrap at 2^32 and d = -2^31, jitter steps up to the 36-bit steady state, minimum and maximum
       with no valid latency, epoch in the compensation word, previous-epoch and out-of-range
       launch times, lane-4 and back-to-back starts, cut, runt, FCS, oversize and 16,384-byte
       frames, the cut rule). Records driven as ports drive them, register bus driven directly.
       Four ports naming one stream in one word and in neighbouring words, all four ports on one
       bank at one record every 9 cycles for 10,000 records with ``R_STATUS`` and
       ``R_OVERFLOWS`` zero, every sequence case, latency and jitter figures, a snapshot and a
       clear swept across records ending 75 cycles before to 12 cycles after the write and
       checked against every cut the specification allows, first record after a clear, reads of
       copied and uncopied rows under full traffic within 256 cycles, refused accesses, the
       held high word across snapshots and clears and after low-word reads of other figures,
       streams and port counters, ``clear`` once per ``R_CLEAR``, a core reset in mid-traffic
       with an access and a record in the first cycle after it, random traffic with snapshots
       and clears. The reduced build runs the same cases with one port and 512 streams.
     - passes
   * - Library
     - ``lib_fifo``, ``lib_afifo``, ``lib_afifo_reset``, ``lib_ram``, ``lib_ram_macro``,
       ``lib_sync``
     - FIFO order and flush, crossing FIFO with both sides and with one side in reset, the latter
       also with 24 resets of one side that start anywhere in its clock cycle and last one to
       three of its cycles, and with 160 write resets each placed just after the read side has
       taken a new offer, at the clock periods and down times of both register crossing FIFOs,
       RAM wrapper in flops and tiled onto macros, data and reset synchronizers
     - passes

Top-level tests
---------------

The top-level tests are listed in ``dv/top/tests.list`` with their seeds and run by ``make test``.
Every test runs on seed 1 unless the table names other seeds.

.. list-table::
   :header-rows: 1
   :widths: 24 64 12

   * - Test
     - Purpose and pass criterion
     - Status
   * - ``self_crc``
     - The testbench's own CRC and checksum code against known vectors.
     - passes
   * - ``self_loopback`` (seeds 1 and 7)
     - The receiver and the capture check against a loopback transmitter of the testbench's own.
     - passes
   * - ``self_loopback_fault``
     - The loopback transmitter plants a bad payload byte, FCS and compensation word and a hidden
       late flag, and the receiver and the capture check must report each.
     - passes
   * - ``one_port_one_stream``
     - One port, an L2 and an IPv4/UDP stream with signature, through the calendar, builder,
       staging and MAC into the receiver. Every frame in its word with the exact stamp.
     - passes
   * - ``four_port_many`` (seeds 1 to 3)
     - Four ports, many streams and templates, every payload, length and modifier mode. All
       frames match the model.
     - passes
   * - ``line_rate``
     - Target 1: all four ports at line rate with 64-byte frames from all 4,096 streams.
     - passes
   * - ``be_fill``
     - Background fill between TT frames under the guard band, every TT frame on time.
     - passes
   * - ``cal_commit``
     - Calendar swaps at a change time, refusal inside the lookahead window and in the past, a
       busy refusal while pending, pending and done status, and the operational registers showing
       the old calendar until the lookahead reaches S.
     - passes
   * - ``reset_core_mid``, ``reset_host_mid``
     - Each domain's reset alone in mid-traffic, with an access in the first host cycle after
       release.
     - passes
   * - ``script`` (two scripts)
     - Register scripts from ``dv/tests/cases``: register access and refusals, and a stream
       change.
     - passes
   * - ``clock_slew``
     - Frequency adjustment both ways under traffic, then a PPS-in capture.
     - passes
   * - ``time_step``
     - A forward step of 300 us on two ports with frames staged. The flushed count lies in its
       range and equals the frames missing, each stream's ``SS_FLUSHED`` matches, no TT frame
       leaves before the re-anchor, and sequence numbers run on.
     - passes
   * - ``tt_exact`` (seed 1, and seed 2 with ``+long``)
     - Target 2: time-triggered frames under full background load in both pacing modes. The
       seed 1 line sends about 2,000 frames a port and the ``+long`` line 20,000.
     - passes
   * - ``reconfig_nostep`` (seeds 1 and 2)
     - Target 3 without the time steps: 50 calendar and stream changes under traffic.
     - passes
   * - ``reconfig`` (seeds 1 and 4)
     - Target 3 in full: 50 changes under traffic with a forward step of 150 us and a backward
       step of 120 us among them. On seed 4 a calendar in force at the re-anchor point has its
       base after that point, so emission restarts at the base.
     - passes
   * - ``inject``
     - Every injection kind, every Nth frame and a set count, across a stream commit.
     - passes
   * - ``stats``
     - Per-port and per-stream counters, a snapshot under traffic, the timestamp FIFO with
       overflow, and the interrupt.
     - passes
   * - ``rev2_case1`` to ``rev2_case6``
     - The six cases R13 to R18 of the second review, one test each (see Review cases).
     - passes
   * - ``cycle_overrun``, ``change_in_lookahead``, ``delete_staged``, ``adjust_short_cycle``
     - The corner cases of the requirements, one test each (see Corner cases).
     - passes
   * - ``step_back_multi_cycle``
     - Four ports, a backward step of more than two cycles while a jumbo frame is on the wire and
       the next waits for buffer space. The frame on the wire completes, the waiting one is
       flushed, and the restart boundary follows the length of the rewind.
     - passes
   * - ``step_forward``
     - A forward step of 1.23 ms on four ports under background load, then a step of 2.5 us,
       inside the lookahead.
     - passes
   * - ``step_restart``
     - Two steps 31 cycles apart. Every frame is flushed and counted once, and emission restarts
       a lookahead after the second rewind.
     - passes
   * - ``step_set``
     - A set under traffic behaves as a step, with flush, counters, ``IRQ_STEP_DONE``, epoch and
       re-anchor.
     - passes
   * - ``step_commits``
     - A backward step with a calendar commit pending, a calendar commit whose engine had
       switched, and a stream commit pending. All three stay pending with S unchanged and the
       old calendar back, and a forward step past all three then brings in the new copies.
     - passes
   * - ``overload_port_step``
     - Port 0 overloaded with 9,216-byte frames, port 1 at 64-byte line rate, then a step of
       50,048 ns. Every port finishes its sequence, and port 1 has no late frame before or after
       the step.
     - passes
   * - ``step_full_buffer``
     - 64-byte TT frames every 22 ns on all four ports (1.22 times line rate) keep each TT buffer
       full, then a forward step of 112,168 ns and a backward step of 45,528 ns. At least 200
       frames must be flushed on every port.
     - passes
   * - ``cut_fields``
     - Frames cut inside the header, a modifier field, the IPv4 and UDP headers or the signature
       (see Corner cases).
     - passes
   * - ``step_injected``
     - A forward step of 3.46 ms and a backward step of 23.5 us on two ports whose streams inject
       bad FCS and skipped numbers, one of them into every frame. Frames of that stream must be
       flushed, and injected errors must still reach the receiver after the restarts.
     - passes
   * - ``class_change``
     - Two ports, each with one stream that a stream commit turns from TT to BE and one turned
       from BE to TT, both also named by a background slot. A filler frame makes the entries
       behind it late. Six commits flip the classes with T on a cycle boundary, on an entry of the
       TT stream, 1 ns after it, 1 ns before an entry of the other stream, on the filler and at the
       last nanosecond of the cycle. Sequence numbers rise by one on the wire, and every changed
       stream sends frames of its new class.
     - passes
   * - ``class_change_step``
     - The streams of ``class_change`` with a jumbo filler on port 1, so entries behind it leave
       about 3 us late. A forward step of 5 us from 2 us before T, then, with the classes changed
       back, a backward step of 5 us from 1.5 us after T while old-copy TT frames are staged and
       new background frames have been built. Sequence numbers rise by one with no repeat or gap,
       because the new copy's background requests are dropped while the late old-copy frame waits.
     - passes
   * - ``port_move_prbs``
     - Two streams move from port 0 to port 1 and change PRBS-31 to PRBS-7 and PRBS-23 to PRBS-15.
       Each cycle of port 0 opens with 4,000 entries of a disabled stream, so its calendar emits
       the last old-copy entries after the first new-copy frames are built. Payload bytes are
       compared with the model, the first new-copy frame with the new generator from its seed,
       and every sequence number must be sent once.
     - passes
   * - ``random_mix`` (seeds 1 to 6)
     - Constrained-random traffic on four ports from drawn calendars, streams, templates with
       modifiers, injection and background slots in both pacing modes, then 30 to 38 drawn
       actions: calendar and stream commits (some refused as too close or past), deletes and
       re-enables, moves between ports and classes, frequency adjustments of both signs, a forward
       step, a backward step longer than any cycle, two steps within one sequence and a set. Every
       frame matches the model, each time event passes the step checks, and at rest the port and
       stream counters match the scoreboard and the model. Seed 6 also lets template commits
       change the operation of a modifier slot. A template rewrite retries while its retired copy
       refuses writes.
     - passes
   * - ``move_late_order``
     - A TT stream moves from port 0 to port 1. A jumbo frame holds its last old-copy frame about
       2 us late, so port 1 sends the next two numbers first. The six frames around the change are
       checked one by one for port, scheduled time and number.
     - passes
   * - ``move_late_step``
     - The case of ``move_late_order`` with a forward step of 5 us fired while the late old-copy
       frame waits. That frame is flushed as a gap and never sent, no number repeats, and the new
       copy continues from the number after the last one sent.
     - passes
   * - ``move_be_order``
     - A BE stream of 1,518-byte frames on port 0 moves to TT on port 1 while two of its jobs wait
       in the pool for a window that fits them. Old-copy and new-copy frames each rise
       by one, the new copy starts after the old copy's last number, and old-copy frames leave
       after the first new-copy frame. The model must set numbers aside for old background frames.
     - passes
   * - ``inject_restart_step``
     - A forward step of 500 ns flushes an old-copy frame with the first frame of a new copy that
       injects a bad FCS into every third frame. The old copy injects into every second frame. After
       the restart the new copy injects into exactly its third, sixth and ninth frames sent.
     - passes
   * - ``template_busy``
     - A stream commit marks the template of a background stream whose jobs wait in the lane behind
       the guard band. The template's ``M_TMPL_BUSY`` bit is set while the commit is pending and
       after done while a job of the retired copy waits, writes are refused then, and the first
       write after a read of clear is accepted and goes into force with the next commit.
     - passes
   * - ``commit_pending_writes``
     - While a stream commit that marks one stream and one template is pending, the descriptor of
       an unmarked stream and the bytes, layout, modifier definitions and lists of an unmarked
       template are written and accepted, and writes to the marked ones and to the mark registers
       are refused. Every frame matches the copy the model puts in force, through a second commit
       that marks the unmarked ones.
     - passes
   * - ``inject_count_after_step``
     - One stream on port 0 with an entry every 1,000 ns. A copy that skips a sequence number in
       every second frame up to a count of two is replaced at T by one without injection, and a
       step of -7 us about 560 ns before T flushes only the four frames of the new copy. The three
       old-copy frames built again must carry the next three numbers. In a second round the old
       copy has no count limit and is at phase one, so the first frame built again must skip a
       number. Every number carried is checked against the injection rules, with the counters
       restarted at the first frame sent of each new copy.
     - passes
   * - ``register_unnamed_bits``
     - ``E_STREAM``, ``P_INC_NS``, ``M_MARK_STREAM``, ``M_MARK_TEMPLATE``, ``G_STRM_CHANGE_NS``
       and ``G_CAL_CHANGE_NS`` written with unnamed bits set must answer ``OKAY``, read back their
       named bits and act on them. The entry names stream 0x9C6, the swap instant follows the
       change time in bits [29:0], the increment write is latched as an event, ``M_MARK_COUNT``
       counts both marks and the marked stream and template change copy at T. Values out of range
       in the named bits and writes to locked registers must still answer ``SLVERR``. The full
       build has no stream or template number out of range in the fields of ``E_STREAM`` and the
       mark registers, so their refusal is checked with the register locked by a pending commit.
     - passes
   * - ``commit_done_time``
     - One port with one entry in a 3,000 ns cycle and three stream commits of a changed
       descriptor, T 5.0, 6.2 and 7.4 us ahead. With only ``IRQ_STRM_DONE`` enabled, ``irq`` must
       rise within 18 core cycles of the word in which W reaches T (four for the check two words
       behind, the compare and the done register, and 14 for the interrupt crossing and its
       sample), and every ``G_STRM_STATUS`` read issued four cycles or more after that word must
       read done. ``irq`` rose after 11 to 12 cycles.
     - passes
   * - ``two_step_four_ports``
     - Four ports with nine entries at the same offsets of a 2,289 ns cycle and frames of 520 to
       735 bytes. Ten rounds of a backward step of three cycles or more and, after every port
       has restarted, a forward step of 13,734 ns aimed from 8 ns before to 28 ns after the frame
       starts of one entry, with the design's assertions on. Every frame, flush count and counter
       is checked.
     - passes
   * - ``bg_never_fits``
     - One TT frame every 2,500 ns. Slot 3 sends 64-byte frames from a token bucket of B_RATE 64,
       then slot 5 asks for 9,216-byte frames, whose guard band fits no gap. Over 30 us slot 3 must
       send its credit of one frame every 64 cycles less 10 frames, and no fewer than 10 below its
       count over the 30 us before, while slot 5 sends nothing and every TT frame leaves exactly.
     - passes
   * - ``bg_calendar_after_jumbo``
     - One port with no calendar, slot 3 of 64-byte frames at one every 64 cycles and slot 5 of
       9,216-byte frames on a period of 1,668 words. A calendar of one 64-byte frame every
       2,500 ns is committed with its change time 2,700, 2,800 or 2,900 ns (seeds 1 to 3) after
       the predicted start of a 9,216-byte frame, 4,400 ns after its change-time writes. Over
       25 us from 3 us after the change, slot 3 must send its credit less 6 frames, no 9,216-byte
       frame may start, one to three jobs of the jumbo stream (the waiting frame and at most its
       slot's two pooled jobs) must count in ``SS_FLUSHED`` and at least as many in ``S_FLUSHED``,
       and every time-triggered frame must leave exactly.
     - passes
   * - ``bg_reenable_other_stream``
     - One 64-byte time-triggered frame every 2,500 ns, slot 2 of 64-byte frames and slot 5 of
       9,216-byte frames, none of which may start. A stream commit retires the jumbo template
       while its jobs are pooled. Slot 5 is disabled, and enabled again 3 us later with another
       64-byte stream. The new stream must send its credit less 6 frames over 30 us, slot 2 its
       credit before and after the write, the template's busy bit must clear within 4,050 ns of
       the write and a write to its retired copy must answer OKAY, and the disable must discard
       exactly the jumbo stream's two pooled jobs (``SS_FLUSHED``), with ``S_FLUSHED`` at least 2.
     - passes
   * - ``bg_flush_disable``
     - One 64-byte time-triggered frame every 2,500 ns, slot 3 of 64-byte frames at B_RATE 64 and
       slot 5 of 9,216-byte frames, which fit no window. 40 us after slot 5 is enabled both slots
       are written off and an empty calendar is committed, and slot 5 is then enabled again. No
       frame of slot 5 may start before the empty calendar takes over, ``SS_FLUSHED`` of its
       stream must be at least 1 and ``S_FLUSHED`` at least the sum over the port's streams, the
       first frame of slot 5 after its return must carry the number after the last one received
       (0 if none), and every stream's numbers, read from the signature, must rise by one from 0.
     - passes
   * - ``bg_flush_renumber``
     - As ``bg_calendar_after_jumbo`` (change time 2,800 ns after a predicted jumbo start), so a
       9,216-byte frame admitted with no time-triggered frame in sight is flushed at the head. An
       empty calendar then replaces the running one and the jumbo frames leave again. At least
       one flush must be counted in ``S_FLUSHED`` and ``SS_FLUSHED``, and every stream's numbers
       must rise by one across the run.
     - passes
   * - ``bg_flush_steady``
     - Four ports, each with three time-triggered entries of 64 to 263 bytes in a cycle of 1,000
       to 1,500 ns and three token-bucket slots of B_RATE 512 and B_DEPTH 20,000 with frames of
       64 to 1,518 bytes. After 60 us (``+steady_ns`` sets another time) the slots are written off
       one at a time, 3 us apart, so frames of the other slots follow each flush. Every stream's
       numbers must rise by one on every port, ``S_FLUSHED`` of each port must be at least 1 and
       equal the sum of ``SS_FLUSHED`` of its streams, and some background frame must start after
       the first write.
     - passes
   * - ``bg_retire_shared_stream``
     - One 64-byte time-triggered frame every 2,500 ns, slot 2 of 64-byte frames at B_RATE 64, and
       slots 4 and 5 sharing one stream of 9,216-byte frames. After 15 us slot 5 is written to
       B_RATE 64, B_DEPTH 2,000 and B_GAP 0 with another 64-byte stream. Over the next 30 us the
       new stream must send its credit less 6 frames and slot 2 at least 95 % of its credit, no
       jumbo frame may start, the jumbo stream must count a flush, ``S_FLUSHED`` must equal the
       sum of ``SS_FLUSHED`` and every stream's numbers must rise by one.
     - passes
   * - ``bg_flush_step``
     - Sixteen 64-byte time-triggered entries 50 ns apart in a cycle of 2,000 ns on port 0, and
       slots 1, 4 and 6 of 64-byte frames at B_RATE 2,048 and B_DEPTH 20,000, which fill the
       window after the entries. Slot 4 is written off 1,400 ns into a cycle (``+into_ns``), and a
       step of -5,013 ns (``+step_ns``) is commanded four core cycles after the write's response,
       so its event word comes within 160 words of the response. Every stream's numbers, read from
       the signature, must rise by one, ``S_FLUSHED`` must equal the sum of ``SS_FLUSHED`` with
       both classes flushing at least one frame, the step must pass every check of the step
       tests, no frame of slot 4 may start after the write, slots 1 and 6 must send again after
       ``IRQ_STEP_DONE``, and every time-triggered frame must leave exactly.
     - passes
   * - ``bg_fill_windows``
     - Eight 64-byte time-triggered frames in a cycle of 2,000 ns, one every 250 ns, and a slot
       of 400-byte frames (139 ns by the guard band) at 8 bytes a cycle. Of 160 windows measured
       after 10 us, at least 158 must hold one 400-byte start, none two, and every start must end
       by the guard band before the next time-triggered frame.
     - passes
   * - ``bg_fill_tt_exact``
     - Port 0 of the ``tt_exact`` configuration over eight cycles of 12,800 ns, two cycles after
       its slots start. The wire must be busy at least 64.0 % of the words, against the 65 % of
       the in-order background buffer, and the slot of 64- to 400-byte frames must send at least
       250 frames. Every time-triggered frame must leave exactly.
     - passes
   * - ``bg_oversize_windows``
     - A cycle of 5,000 ns with two time-triggered 64-byte streams, A at offset 0 and B at 500 ns,
       where every second frame of A is injected oversize (9,600 bytes), so the window maximum takes
       two samples a cycle. Slot 2 sends fixed 64-byte frames from a token bucket of B_RATE 64 and
       B_DEPTH 2,000. Over 150 us ``S_FLUSHED`` and the stream's ``SS_FLUSHED`` must stay 0, the
       numbers carried in the signatures of the background stream, A and B must rise by exactly
       one from 0, and from 5 us on the slot must send its credit less 36 frames (a full bucket
       and five frames made and not started).
     - passes
   * - ``bg_random_tt_windows``
     - As ``bg_oversize_windows``, with A of uniform random lengths from 64 to 9,216 bytes and no
       injection. No background frame may be flushed, and the numbers and the slot's credit are
       checked as there.
     - passes
   * - ``bg_rare_window``
     - A cycle of 40,000 ns with 148 time-triggered 64-byte frames 250 ns apart, which leaves 148
       windows of about 220 ns and one of about 3,220 ns. Slot 2 sends 64-byte frames from a token
       bucket of B_RATE 64 and B_DEPTH 2,000, and must send at least 0.95 of its credit of one
       frame every 64 cycles over one cycle alone, from 4 us after its enable. Slot 5 then asks for
       9,216-byte frames at B_RATE 4,000 and B_DEPTH 20,000. Over the two cycles that follow, slot 2
       must again send at least 0.95 of its credit, with no stretch of more than 5 us without one
       of its frames, and the numbers of all three streams must rise by exactly one. Slot 5 need
       send nothing, and every time-triggered frame must leave exactly.
     - passes
   * - ``bg_long_tt_hold``
     - One 9,216-byte TT frame every 5,800 ns, which leaves gaps of about 2,840 ns. Slot 3 sends
       64-byte frames from a token bucket of B_RATE 64, then slot 5 asks for 9,216-byte frames,
       whose guard band fits no gap. Over 30 us beside slot 5, slot 3 must send at least half of
       its count over 30 us alone, which must exceed 100, and no frame may leave late.
     - passes
   * - ``bg_gap_beside_bucket``
     - Slot 0 sends 256-byte frames at 2 bytes a cycle, then slot 1 asks for a random gap of
       16,000 bytes. Over 60 us slot 0 must keep 90 % of its measured rate alone and of its bucket
       rate, and slot 1's frames must start 2,035 to 2,164 words apart. The 129 words above the gap
       cover two frames of slot 0 staged ahead and one on the wire, one build and 8 words of
       registered bounds.
     - passes
   * - ``bg_disable_gap_mode``
     - A random-gap slot with gaps of 100 to 600 bytes and frames of 64 to 264 bytes is disabled
       with ``GAP_MODE`` kept. At most three of its frames may start after the write is answered,
       all within 300 words. A token bucket of B_RATE 256 must then send 95 % of its rate on the
       idle port, and another slot must send the disabled slot's stream.
     - passes
   * - ``rx_self``
     - The receive reference of the testbench alone. Frames, runts and FCS errors made up by the
       receive-only source come back from its decoder with the counter, stream, number and latency
       they were made with.
     - passes
   * - ``rx_source_rate`` (seed 1, and seed 2 with ``+long``)
     - Four ports of frames from all 4,096 streams, 8,192 a port (32,768 with ``+long``), from the
       receive-only source. 64-byte frames alternate with 67-byte frames, starts are in lanes 0
       and 4, and every gap is the shortest the lanes allow, which is 8 bytes after a 64-byte frame
       and 5 bytes after a 67-byte frame. Every frame must be good with a record, every per-port
       counter and every figure of 256 streams (the frame count of the others) must equal the
       reference, and the gap histogram is printed. A 64-byte frame cannot have a gap below 8
       bytes with starts in lanes 0 and 4, so it takes 10 words.
     - passes
   * - ``rx_line_rate``
     - The generator at line rate with 64-byte frames, wired straight back on ports 0 and 1 and
       through a delay line of 37 and 1,200 words on ports 2 and 3. Straight ports must read a
       latency of exactly 0 ns and no jitter, and every counter and figure must equal the
       reference. The generator started every frame in lane 0 in this run, so lane 4 starts come
       only from the other receive tests.
     - passes
   * - ``rx_impaired`` (seed 1, and seed 2 with ``+long``)
     - Generator traffic on four ports through the link model with every impairment (drop,
       duplicate, swap, corrupt, foreign frames and false signatures with wrong times, lane 4
       starts, one-byte gaps with the terminate and the next start in one word, cut frames, error
       characters, frames past 16,383 bytes and bad preambles), two time steps, ten snapshots with
       reads under traffic and a clear. Every per-port counter and every figure of every stream
       must equal the reference. Seed 2 must carry at least 20,000 frames a port through the link
       model, and carried about 22,600 in a run of three minutes.
     - passes
   * - ``rx_false_signature``
     - Good frames whose candidates hold signatures that fail only the time check, some with a
       true signature at a higher candidate and some at the latency limit (review RX1).
     - passes
   * - ``rx_clear_copy``
     - A snapshot, a record that copies its row, then ``R_CLEAR``. Rows read zero until the next
       snapshot, and later records start their streams afresh (review RX2).
     - passes
   * - ``rx_order``
     - Consecutive numbers of one stream end in consecutive words on different ports while another
       port loads the same bank. The stream must show no loss, reorder or duplicate (review RX3).
     - passes
   * - ``rx_wide``
     - Loss, latency sum and jitter past 2^32, read through the high words. Reads of
       ``RS_LAT_MIN`` and ``RS_LAT_MAX`` between a low and a high word keep the held high word
       (review RX4).
     - passes
   * - ``rx_seconds``
     - Launch times 5 and 6 seconds before arrival with ``R_LAT_MAX`` at 2^32 - 1, at and past the
       32-bit limit (review RX5).
     - passes
   * - ``rx_reset_mid``
     - A core reset in the middle of frames on every port, ``R_CTRL`` written in the first cycle
       after it, the rest of the cut frame ignored, then fresh figures after the clock is set
       again.
     - passes
   * - ``rx_snapshot_meets``
     - Snapshots and a clear meet records of one stream from four ports. Every row must equal the
       reference at a cut that the snapshot rule allows, and two reads without a snapshot must
       agree.
     - passes
   * - ``rx_seq_wrap``
     - Sequence numbers across 2^32 with a reorder, a duplicate and a number beyond the window.
     - passes
   * - ``rx_steps``
     - Two time steps under traffic on two ports, with frames launched on the old time line and
       received after the step, one and two epochs back.
     - passes
   * - ``rx_injected``
     - The generator's bad FCS, runt, oversize and skipped-number injections wired straight to
       the receive side. The counters must match the frames the transmit side saw.
     - passes
   * - ``rx_rules``
     - Directed cases of the reception rules. A frame reaches 16,384 bytes, the next control
       character (terminate, error or a start in lane 0) is dropped, and a start in lane 4 of
       that word begins a frame. A cut by an error, idle or start character in lanes 0 to 3 hides
       a start in lane 4 of the same word. A ``R_MAX_LEN`` write keeps bits [13:0] and ignores
       bits [31:14], and an out-of-range value answers ``SLVERR``. ``EN`` cleared and set while a
       long frame arrives applies from the next frame. Registers of ports past the build answer
       ``SLVERR``.
     - passes
   * - ``rx_one_port``
     - Port 0 of the generator wired straight to receive port 0, with four time-triggered streams
       below 512 (layer 2 and UDP, fixed, incrementing and random lengths), so that the reduced
       build can run it as well. About 2,300 frames. Every frame must match the transmit model,
       the per-port counters and every figure of the four streams must equal the receive
       reference, and every latency must be 0 ns with no jitter, loss or reorder.
     - passes
   * - Netlist reset check and top-level tests (``make pnr-reset-check``, ``make pnr-top-test``)
     - The synthesized reduced netlist started from X leaves reset with every control output
       known, and runs ``one_port_one_stream``, ``rx_one_port`` and ``rp_short_period``.
     - see the implementation document

The receive reference of the testbench takes each word at the receive pins 2,048 cycles late,
because the testbench learns of a set or step only when it reads the event latch back. Every
receive test therefore fails when it ends before the reference has taken the last busy word of
each port, and a test that changes a port register under traffic keeps frame starts out of the
write's window, since the interface specification leaves the old or new value free there.

``overload_port_step`` steps by a multiple of 64 ns on purpose. A step that is not a multiple of
64 ns moves the word grid against the fixed offsets of a schedule at full line rate, so some
frames of port 1 leave one word late, flagged. A step of 50,011 ns gave 378 such frames.

Targets
-------

The targets are those of the requirements, and each is measured by the test named beside it in
``make test``.

.. list-table::
   :header-rows: 1
   :widths: 8 46 34 12

   * - #
     - Target
     - Measured by ``make test``
     - Status
   * - 1
     - All four ports sustain 100 % line rate with 64-byte frames drawn from all 4,096 streams, at
       an average gap of 12 bytes.
     - 100.00 %, average gap 11.998 bytes, 0 late, every port (``line_rate``)
     - met
   * - 2
     - Over at least 20,000 time-triggered frames per port under full background load, every
       frame not flagged late leaves in its scheduled word and carries that word's time exactly.
     - 20,113 frames a port, 0 late, 20,113 exact (``tt_exact`` with ``+long``)
     - met
   * - 3
     - Across 50 reconfigurations and two time steps under traffic, no frame is lost, duplicated
       or built from the wrong configuration, and sequence gaps appear only where injected.
     - 50 reconfigurations and two time steps on four ports with no lost, duplicated or wrong
       frame and no gap that was not injected (``reconfig``)
     - met

Step sequence bound
-------------------

A step sequence must end within 2,000 core cycles of its event word, as the interface
specification states. ``irq`` follows its status bits within one core cycle and three host cycles,
so each top-level step test allows 16 core cycles on top. It measures the sequence
from the event word to ``IRQ_STEP_DONE`` at the pin and fails past 2,016 core cycles. The
``sequence_bounded`` assertion of ``stg_stage`` checks the 2,000-cycle bound in every test.

The lengths below were measured by ``make test`` on commit d56f037 (``reconfig`` on its seed 1).

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Sequence length, core cycles
   * - ``time_step``
     - 28
   * - ``rev2_case5``
     - 12
   * - ``reconfig``
     - 28 and 32
   * - ``step_forward``
     - 21 and 28
   * - ``step_back_multi_cycle``
     - 504
   * - ``step_restart``
     - 13 after the second event word, which came 31 cycles after the first
   * - ``step_set``
     - 16
   * - ``step_commits``
     - 16 and 32
   * - ``step_injected``
     - 20 and 32
   * - ``overload_port_step``
     - 837
   * - ``step_full_buffer``
     - 528 and 528
   * - ``stage`` unit test, seeds 1 to 3
     - 983 at most (a restart with the statistics end held off), 521 at most with both ends
       ready

The stage unit test counts to the end of the sequence, without the interrupt.

Corner cases
------------

Each corner case of the requirements has a top-level test of its own.

.. list-table::
   :header-rows: 1
   :widths: 26 62 12

   * - Test
     - Case and expected outcome
     - Status
   * - ``cycle_overrun``
     - A 9,216-byte frame on port 0 and a 1,518-byte frame on port 1 run past the cycle boundary.
       The next cycle's first entries leave as the wire frees, with the late bit set in the
       signature and the timestamp entry and counted in ``S_LATE`` and ``SS_LATE``. Later entries
       leave in their words, and nothing is dropped or reordered.
     - passes
   * - ``change_in_lookahead``
     - Calendar and stream commits with change times in the past, 2 us inside the lookahead, and
       1 ns inside the limit taken at the word in which the write starts, are refused for time
       with their status, and the marks and calendar registers are unchanged. Change times at the
       limit taken at the word in which the response returns, and 1 ns beyond it, are accepted
       and swap exactly at the change time. The specification leaves the host-to-core latency
       between the two limits open (about 22 to 26 words), so cases inside it are checked only
       for consistency.
     - passes
   * - ``step_back_multi_cycle``
     - A backward step of more than one cycle with frames staged. Staged TT frames are flushed
       and counted, numbers rewound, and emission re-anchors a lookahead after the rewind (see
       Top-level tests).
     - passes
   * - ``delete_staged``
     - A stream commit clears ``EN`` with eight frames of the stream in the lookahead. Frames
       scheduled before T leave from the old copy, later requests are dropped and counted in
       ``S_DROPPED``, and after the stream is enabled again its sequence numbers run on without a
       gap.
     - passes
   * - ``adjust_short_cycle``
     - An adjustment of +500,000 ppb makes a cycle of ten 9,212-byte frames shorter than its
       frames. Late frames leave as soon as the wire frees, flagged and counted, and none is
       dropped or flushed. After a return to 0 ppb the schedule is on time again within five
       cycles.
     - passes

Frame building has one more edge case, tested by ``cut_fields``. Descriptor lengths of 64 to 90
bytes and runt injection cut the header, a modifier field, the IPv4 and UDP headers and the
signature at every byte. The bytes sent must match the model, the checksums count cut bytes as
zero, and only the signature bytes that are sent are patched. Frames with complete IPv4 and UDP
headers pass tshark. The test uses TT streams only, because the scoreboard cannot recognize a BE
frame whose signature is cut. It passes.

Review cases
------------

Each fault in the Seim-TG design review is covered by the test or run named in its row of the
review table. R1 to R12 are covered by the tests named there. The cases of the second review have the directed top-level tests
below, and the cases of the third review, which covers the time-step sequence as built, are
covered by the unit and top-level tests named in the second table.

.. list-table::
   :header-rows: 1
   :widths: 8 26 54 12

   * - #
     - Test
     - Case and expected outcome
     - Status
   * - R13
     - ``rev2_case1``, ``overload_port_step``
     - Port 0 overloaded with 9,216-byte TT frames, port 1 at 64-byte line rate, then a step.
       Port 1 stays on time and the step completes on every port.
     - passes
   * - R14
     - ``rev2_case2``
     - Oversize injection on a BE stream with the BE buffer nearly full. No staged frame is
       overwritten, every BE frame carries its own bytes.
     - passes
   * - R15
     - ``rev2_case3``
     - A late port holds a request scheduled before T when a commit changing its stream
       completes. The frame uses the old copy and the commit waits for it.
     - passes
   * - R16
     - ``rev2_case4``
     - Back-to-back 9,216-byte TT frames with a 9,216-byte BE job arriving while the second waits
       for space. The TT frame leaves in its word.
     - passes
   * - R17
     - ``rev2_case5``
     - A backward step of 1 ms just after the lookahead crossed S. The old calendar runs until S
       in the new time line and the commit stays pending until then.
     - passes
   * - R18
     - ``rev2_case6``
     - First frames after reset, and a commit from PRBS-31 to PRBS-7 and from a 16-value list to
       a 4-value list. Payloads and fields match the start values in the specification.
     - passes

.. list-table::
   :header-rows: 1
   :widths: 8 34 46 12

   * - #
     - Test
     - Case and expected outcome
     - Status
   * - R19
     - ``strm`` unit test
     - A rewind and an old job of one stream meet on the sequence row, in both orders. No number
       is lost or repeated.
     - passes
   * - R20
     - ``strm`` unit test (``step_moved_stream``, ``hold_across_ports``, ``hold_sequence_busy``)
     - A commit moves a stream to another port or to the background during a sequence. No request
       of the new epoch or background request is taken until the rewinds are applied.
     - passes
   * - R21
     - ``stage`` and ``cal`` unit tests, ``step_restart``
     - A step in the word in which a sequence would end. The restart wins, and the calendar
       ignores ``rewind_done`` in a step word and restarts after the second rewind.
     - passes
   * - R22
     - ``cal`` unit test, ``step_commits``
     - A step moves the time past S of an armed commit. The commit is done only when emission
       restarts.
     - passes
   * - R23
     - ``strm`` unit test (``rewind_overload``), ``step_full_buffer``
     - Four full TT buffers flushed at once. Old work and rewinds take turns and the sequence
       stays within its bound.
     - passes
   * - R24
     - ``stat`` and ``stage`` unit tests, ``step_full_buffer``
     - Flush events from four ports meet in ``stg_stat``. Every event is counted within 1 us and
       the sequence ends only after every event is handed over.
     - passes
   * - R25
     - ``sequence_bounded`` assertion of ``stg_stage``, in every test
     - A reserved old frame still being built after many steps. Every sequence ends within its
       2,000-cycle bound, so no old item lives through the 256 steps that wrap the 8-bit epoch.
     - holds

Capture replay
--------------

Replay tests run in the top-level testbench with two more models: an AXI4 memory on the read
master, reset with the core domain, and a replay reference that turns the capture, the arm, stops
and steps into the expected frames, counters and timestamp entries of each port. The memory has a
fixed and a random read latency, random ``m_axi_arready`` and ``m_axi_rvalid`` stalls, read data of
different IDs interleaved and completed out of order, and ``SLVERR`` or ``DECERR`` at chosen
addresses from a chosen pass over them. It checks the master's protocol in every test. Frames of a
replay port are checked by the replay reference, background frames of the same port by the
scoreboard. A replay frame may leave late only in the word in which the wire frees after the frame
before it.

The top-level tests found two faults, both fixed. A move of a port's loop start made at the
restart of one step was undone at the restart of the next step (``rp_review1``), and the reference
model ended a word across a forward step at its own time plus the increment instead of at the
next word's time (``rp_exact``).

.. list-table::
   :header-rows: 1
   :widths: 24 64 12

   * - Test
     - Purpose and pass criterion
     - Status
   * - ``rp_review1``
     - RP1. A +200 ns step and, 12 us later, a +10 us step. Port 0 is armed with its first
       record fetched and starts at S. Port 1 has a record every microsecond and moves forward
       by R - (L + r) at the second step. Port 2's next record is due 100 ns past the lookahead
       at the first step, so it moves to R, and its later records keep that move through the
       second step, whose R lies before them. Port 3's records lie beyond R at both steps and
       keep their times. Then armed replays that have emitted nothing meet a +10 us step: port
       0's first record, due 6 us ahead, leaves on time at R within the bound of the step
       sequence, and port 1's, due 24 us ahead, leaves in the word of S. Port 2's first record,
       due 6 us ahead at a -5 us step, also leaves in the word of S. Each keeps the 1 us spacing
       of its three records.
     - passes
   * - ``rp_review2``
     - RP2. Loop count 1 on four ports, each with 9,600-byte background frames, and a +200 ns
       step whose event comes 10 to 85 ns after each port's last record was emitted. Every
       record is sent or flushed exactly once, the replay ends done, and at least one port had
       its last record discarded by the step and emitted again.
     - passes
   * - ``rp_review3``
     - RP3. 9,600-byte records back to back with 4 us read latency. No frame is late.
     - passes
   * - ``rp_review4``
     - RP4. Three 64-byte records (size 240) in two loops, with a plausible header right past the
       capture, and five odd lengths in three loops. Every frame is byte-exact.
     - passes
   * - ``rp_review5``
     - RP5. A replay whose tags read as stream and sequence pairs of calendar streams 0 and 904,
       then a step that flushes their staged frames. The streams' numbers run on without a gap
       and their counters count no replay frame.
     - passes
   * - ``rp_refusals``
     - Each arm refusal (every parameter rule, start past and inside the lookahead, calendar in
       force, calendar commit pending, busy) and the order of the rules, ``SLVERR`` on writes to
       a busy replay, the calendar commit refused for the replay and one with no entries taken, a
       capture at the top of the address space, and a second arm after done.
     - passes
   * - ``rp_arm_race``
     - A calendar commit and an arm of one port written back to back in both orders. The later
       one is refused.
     - passes
   * - ``rp_stop``
     - A stop of a replay that loops until stopped, a stop of an armed replay, and stops of an
       idle and a stopped replay, which do nothing.
     - passes
   * - ``rp_format_errors``
     - A length of 59 and of 9,601, nanoseconds of 10^9, and a record past base + size, one a
       port. Exactly the records before the bad one are sent and its address is latched. The
       9,601-byte record also runs past base + size, so port 1 is then armed again with a length
       of 9,601 alone, in a record that takes the 9,616 bytes of a 9,600-byte record and is
       followed by two more. The 60-to-9,600 rule must end that replay in the format error state
       after three records, with the header address latched and the error interrupt on ``irq``.
     - passes
   * - ``rp_bus_errors``
     - ``SLVERR`` and ``DECERR`` beats inside records. Exactly the records before the first one
       holding a byte of the beat are sent and the beat address is latched. A second phase fails
       a beat that starts with a header in loop 0 (4 records sent), a beat inside a record in
       loop 1 (14 sent) and the first beat of the capture in loop 2 (24 sent), while the fourth
       port runs its three loops to done. State, error address, loops done, counters and
       interrupt bits match the reference and these counts, ``irq`` follows the error bits, no
       read of a port is outstanding once its state has ended, and no frame or read of it
       follows.
     - passes
   * - ``rp_step_stop``
     - A +200 ns step that meets a stop or an error on each port. Port 0's stop reaches the core in
       the event word or later, by the order of the host writes, and before the port's rewind ends:
       no replay frame leaves after the event word, and nothing after the replay has ended. Port 1's
       stop follows the step command at once and may reach the core before, in or after the event
       word, and the reference accepts the outcome of each. Both end stopped with
       ``IRQ_RP_STOPPED``, and their flushed and loop counts lie in the range the reference gives.
       Port 2's last good record is emitted next to the event word, and port 3's failed beat
       arrives during its step sequence, which the test reads from the restart of port 3 at R.
       Every record before the bad one is sent or flushed exactly once, and the error address is
       latched.
     - passes
   * - ``rp_reset_core_mid``
     - A core reset during two replays with reads outstanding. The master and the memory go
       quiet, an arm in the first cycle after the release is refused for its cleared size,
       registers and counters read zero, and a new replay runs.
     - passes
   * - ``rp_reset_host_mid``
     - A host reset alone during a replay, with a read in the first host cycle after. The
       replay runs on and ends done.
     - passes
   * - ``rp_analyzer``
     - Stamped replay frames looped into the receive analyzer of their port, which measures
       0 ns latency for every frame.
     - passes
   * - ``rp_timestamps``
     - Timestamp entries of replay frames on two ports, with a late frame and a bad FCS: bit 30
       of ``T_ID``, the tag in ``T_SEQ``, the launch time and the late flag.
     - passes
   * - ``rp_background``
     - Background frames between replay frames, none late. With 8 us read latency no background
       frame starts between the arm and the first beat, and traffic runs before and after.
     - passes
   * - ``rp_short_period``
     - Three loops with a period shorter than the capture. Frames leave in record order, late
       ones right after the frame before them.
     - passes
   * - ``rp_line_rate``
     - Replay target 1. Four ports replay 64-byte frames 10 and 11 words apart, two loops of
       1,000 records, from a memory with 1 us latency, stalls and interleaved read data. Every
       frame leaves in its word with that word's stamp, byte-exact, none late.
     - passes
   * - ``rp_mixed_lengths``
     - Replay target 2. Four ports replay lengths from 60 to 9,600 bytes back to back with 4 us
       read latency. No frame is late.
     - passes
   * - ``rp_exact`` (seed 1, and seed 2 with ``+long``)
     - Replay target 3. Four ports with loops, background load, a forward and a backward step and
       a stop. Every frame, counter and timestamp entry equals the reference. The seed 1 line
       sends about 2,000 frames a port and the ``+long`` line 20,000.
     - passes
   * - ``rp_step_jumbo``
     - A capture of 16 records of 9,600 bytes at line rate, one loop, read with about 100 cycles
       of latency, is replayed on three ports. The first replay has no step and ends before the
       second is stepped by +200 ns 30 us into its capture. The third is armed after that step
       and stepped by -200 ns 31.5 us into its capture. Both steps come while a frame emitted
       behind the one on the wire waits for room in the staging buffer. Every frame is a record
       of the capture, byte-exact, in order and sent once. The records not sent are exactly those
       after the last one that started before the event, one or two, and are counted in
       ``S_RP_FLUSHED``. The restart leaves no frame within a lookahead of the event, no frame is
       late, and each replay ends done with its interrupt bit and counters equal to the
       reference. The first replay is checked after both steps, which must leave it as it
       ended, and background frames on the fourth port are left undisturbed.
     - passes

Cover points
------------

Top-level and unit tests together must hit each of these, measured by cover properties and
covergroups in ``dv/coverage/cover/``. ``dv/coverage/plan_points`` names the cover points that
measure each point of the plan. ``make coverage``, a step of ``make ci``, counts them and fails if
any is missed.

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
       step with a stream commit pending, step below the change time in the two words before a
       stream commit completes
   * - Statistics
     - Snapshot in the cycle of an update to the same stream, high word read without its low word,
       timestamp FIFO full and popped in one cycle
   * - Injection
     - Each kind, count reached, injected frame flushed and rewound
   * - Host
     - Write address before data and after, eight accesses outstanding, response backpressure,
       interrupt event and clear in one cycle, each reset with an access outstanding
   * - Receive frames
     - Start in lane 4 (``rx_source_rate``, ``rx_port``), terminate and the next start in one
       word (``rx_impaired``, ``rx_port``), frame at the 16,384-byte limit and a start in lane 4
       of the word whose control character it dropped (``rx_rules``), frame cut by a control
       character and start cut in its preamble word (``rx_impaired``, ``rx_rules``)
   * - Receive signatures
     - Previous-epoch frame left out of the latency (``rx_steps``), false candidate rejected by
       the time check alone (``rx_false_signature``), launch 5 seconds before arrival accepted and
       6 seconds refused (``rx_seconds``)
   * - Receive sequence
     - In order, numbers missing, reordered into a hole, duplicate, beyond the window, below the
       first number (``rx_stream``, ``rx_seq_wrap``, ``rx_impaired``), numbers across 2^32
       (``rx_seq_wrap``), first record of a stream after a clear (``rx_clear_copy``,
       ``rx_stream``)
   * - Receive rows
     - Snapshot and clear each in the issue cycle of an update and in the cycle after
       (``rx_snapshot_meets``, ``rx_stream``), clear while records arrive or wait
       (``rx_impaired``, ``rx_stream``), read of a copied row (``rx_clear_copy``, ``rx_stream``),
       records of four ports for one stream in one word, the deepest record queue and a record
       waiting 7 cycles or more (``rx_snapshot_meets``, ``rx_stream``)
   * - Replay
     - Read data beats of two IDs interleaved, a beat write meeting a lane read of one port's
       buffer on the same bank and on the other bank, a loop wrap of a capture whose size is not
       a multiple of 64 in the read requests and in the parser, each format error alone (length
       below 60, length above 9,600, nanoseconds of 10^9 or more, record past base + size), the
       bus error on a beat that starts with a header and on a beat of frame bytes, the step
       restart with its record moved to R and with its record kept at its own time, a stop
       during a step sequence (``replay``), an unknown next time holding back a background
       frame (``rp_background``)

Some points are measured with limits (the drop reasons, for one, are counted together). The
Seim-TG coverage document lists those limits and the figures of the last run.

Formal properties
-----------------

SymbiYosys proves these at small sizes, each also written as concurrent SVA that runs in
simulation. A bounded proof states its depth. ``make formal``, a step of ``make ci``, runs every
proof with its simulation twin and fails on any proof that fails, ends in an error or a time-out,
or is left undecided, and on any cover that is not reached.

.. list-table::
   :header-rows: 1
   :widths: 24 52 24

   * - Property
     - Statement
     - Status
   * - Swap boundary
     - No request with a scheduled time at or after S comes from the old bank, and none below S
       from the new bank.
     - bounded, depth 15, passes
   * - Staging integrity
     - Every reserved line is written once and read once, and records leave in the order they
       were pushed. With a flush in any cycle, pushed records equal those launched, flushed and
       held, and no line of a flushed frame reaches the wire.
     - bounded, depth 20, passes
   * - Guard band
     - A BE frame granted in word w ends with its gap before the word of the next TT frame.
     - proved by k-induction
   * - Replay buffer
     - Rows reserved and not yet freed never exceed a port's buffer, and every read data beat is
       written once, in order, into the buffer of its own port, across interleaved IDs.
     - bounded, depth 20, passes
   * - Progress
     - A step sequence ends within its bound with any mix of full FIFOs.
     - no proof, checked in simulation by ``sequence_bounded``

The library FIFOs are also proved (order, no loss and no duplicate, by PDR), and the asynchronous
FIFO is bounded to depth 40. The cover task reaches a swap between two running calendars at step
23, beyond the depth of the swap proof, as the known issues say. The Seim-TG formal properties
document gives each
harness, its stand-ins and what they hide, the cover steps, and the run times.

Coverage and mutants
--------------------

Line and branch coverage of the RTL must reach 90 %, with every exclusion given a reason.
``make coverage`` measures it with Verilator over every unit testbench and the top-level runs of
``dv/coverage/top_runs``, and gave the figures below in one ``.ci/run`` of commit f75db41. The
Seim-TG coverage document gives them per file and lists the runs.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure (``make coverage``)
     - Target
     - Result
   * - RTL lines
     - 90 %
     - 97.7 % (1,127 of 1,154)
   * - RTL branches
     - 90 %
     - 99.0 % (1,661 of 1,678)
   * - Plan cover points
     - all hit
     - 85 hit
   * - Top-level runs in Verilator
     - all pass
     - 7 of 7 pass
   * - Unit runs in Verilator
     - all pass
     - all pass

Each mutant is a one-line RTL fault from ``dv/mutants/table.csv``, applied to a copy of the RTL
and run against the test named in its row. The first 30 rows were drawn once across the units,
half in control logic. Rows 31 to 40 were drawn later over the lines changed for the step
sequence, rows 41 to 52 over the receive analyzer, rows 53 to 64 over ``stg_replay`` and rows 65
to 76 over the background admission, the job pool and the stream commit check, rows 77 to 88
over the window maximum, the stale marks and the head flush, rows 89 to 102 over the background
flush, the window floor, the maker tag and the calendar switch, rows 103 to 110 over the rewind
count and the run length of the maker memory, and rows 111 to 114 over the gap count of the
background engine. Rows 3, 4, 15, 27, 29, 67, 72, 78, 81 and 95 left the table because their
lines are gone. A survivor gets a new test or is proved equivalent,
and at most two may be waived. ``make mutants``, a step of ``make ci``, gave these results in
one ``.ci/run`` of commit f75db41.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Result (``make mutants``)
     - Rows
   * - Killed
     - 94 of 104
   * - Proved equivalent
     - 9 (rows 7, 8, 13, 26, 49, 53, 76, 84 and 92)
   * - Waived
     - 1 (row 114)

Rows 88, 92, 97 and 114 survived their first run. Row 88, the flush compare of the head made
inclusive, is killed by a case of the ``bg`` unit test whose windows are all as long as the
frame's duration plus 2 ns. Row 97, a reset removed from ``cal_switch``, is killed by the ``cal``
unit test's check that the switch and the cycle time are known after reset, which relies on the
simulator starting registers unknown. Row 92, a reset removed from the background flag of the job
stage's third stage, is proved equivalent. Row 114 is waived: it sets a slot's gap as passed for
one cycle after a start that meets the end of its gap draw, where no grant reads it because the
head is not steady for three cycles after a start. A miter of the whole background engine was not
built for it.

Rows 53 and 64 survived their first run. Row 64, a reset removed from ``RP_REFUSAL``, is killed by
the check of every replay register's reset value that the ``replay`` unit test gained for it. Row
53, a reset removed from a data register of the emission stage, is proved equivalent.

The equivalence proofs are described in the Seim-TG formal properties document, and ``make
mutants`` runs them again on every run. The seeds of a row run one at a time, and a row is killed
at its first seed that fails with a verdict, so its later seeds do not run. A row survives only
when every seed passes, and a seed that runs out of time or ends without a verdict does not count
as a kill.
