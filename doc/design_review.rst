Seim-TG design review
=====================

The architecture was reviewed before design by working concrete cases through it: operations that
meet on the same state, full queues, errors and resets in mid-operation, and a recomputation of its
budgets. Each fault below was shown with a failing case and the architecture was changed. Faults R1
to R12 come from the first review, R13 to R18 from a second review of the changed architecture,
R19 to R25 from a review of the time-step sequence as it was planned for building, which
replaced the newest-first rewind by plain writes with an order-free rewind, and R26 to R32 from a
review of the stream commit after its background drops, its started-frame condition and the count
per template copy were added. R33 comes from a review of release 1.0, which also led to the fixes
now recorded against R26, R27, R30 and R32. RX1 to RX5 come from the review of the receive analyzer
and RP1 to RP5 from the review of capture replay. Each review worked from the requirements and the
plan under review alone.
The fixes are described in the Seim-TG architecture document and the resulting rules in the Seim-TG
interface specification.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 32 14

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - R1
     - A BE job waiting for BE space ahead of TT jobs in one job FIFO, while the guard band holds
       BE launches back, blocks every TT job and deadlocks the port.
     - high
     - Separate TT and BE job FIFOs per port, and the lane serves TT first.
     - ``lane`` unit test
   * - R2
     - A BE frame leaving the deficit idle count at 5 makes the second frame of a following
       line-rate TT burst leave one word late.
     - high
     - Every BE frame is followed by the gap that returns the deficit idle count to zero, and the
       guard band counts that gap.
     - ``bg`` unit test, the guard band proof (``guard``) and top-level ``be_fill``
   * - R3
     - A stream commit completes while a BE or late TT job still names the retired template copy,
       and an idle calendar keeps a commit pending for ever.
     - high
     - Jobs are counted per template copy until the lane has read their last template line, and
       the commit waits only for jobs on a copy it replaces. An idle or empty calendar counts as
       past T. A first count per generation also held commits behind background jobs of unmarked
       templates that the guard band kept waiting, which ``random_mix`` found.
     - ``strm`` unit test (``commit_past_held_background``), ``random_mix``
   * - R4
     - With a change time at TL plus the lookahead, old entries at and after S are emitted while
       the swap instant is still being computed.
     - high
     - From acceptance until S is known, no old entry at or after C is emitted.
     - ``cal`` unit test, and the bounded swap proof (``swap_all``) for no old request at or after S
   * - R5
     - A skipped-sequence injection repeats the next number, and a flushed frame that carried a
       set-count skip loses the requested gap.
     - high
     - A skip advances the counter by two, and the rewind restores the sequence number and
       injection counters together.
     - ``strm`` unit test (skip and rewind of injected frames) and top-level ``reconfig``
   * - R6
     - A step rewinds a stream's number after the re-anchored calendar has already built later
       numbers, and a second step inside the rewind anchors in the wrong time line.
     - high
     - One step sequence per port with an epoch on every request, job and record, emission held
       until the rewind ends, and a later step restarting the sequence.
     - ``stage`` and ``cal`` unit tests, top-level ``time_step``, ``step_restart`` and
       ``step_back_multi_cycle``
   * - R7
     - A step arriving while a TT jumbo waits for space that only launches would free hangs the
       port.
     - high
     - At a step the lane discards a TT job with no reservation, and the rewind counts it as
       flushed.
     - ``lane`` unit test and top-level ``overload_port_step``
   * - R8
     - The rewind's read-modify-write of wide state rows, competing with BE jobs, takes 3 to
       13 us, so frames after a step are late or repeat numbers.
     - medium
     - Sequence number and injection counters in their own 64-bit memory, flush events queued,
       emission restarted a full lookahead after the rewind. The plain writes became the
       order-free rewind of R19.
     - ``strm`` unit test ``rewind_overload`` and top-level ``step_full_buffer``
   * - R9
     - 8,192 entries in a 100 us cycle with 40 % of streams active need 0.84 requests a cycle
       against 0.5 jobs a cycle, so every TT frame becomes late.
     - medium
     - A request stage at one request a cycle ahead of the job stage, and the request-rate limit
       stated in the specification.
     - ``strm`` unit test
   * - R10
     - A 16,000-byte oversize BE frame is longer on the wire than the lookahead and breaks the
       guard band and build-ahead budgets.
     - medium
     - Oversize frames are 9,600 bytes.
     - ``strm`` unit test
   * - R11
     - The clock accumulator add and the launch compare do not fit in one 2.56 ns cycle.
     - medium
     - Sum and sum minus 10^9 formed in parallel with seconds plus one precomputed, and
       ``tl_next`` exported as a register.
     - ``ptc`` unit test for function. Timing by ``make synth`` (Seim-TG implementation, Full
       build)
   * - R12
     - With a one-bit snapshot epoch, a stream idle across two snapshots reads a copy two
       snapshots old.
     - medium
     - A per-stream copied flag cleared in one cycle at each snapshot.
     - ``stat`` unit test
   * - R13
     - One port's full TT job FIFO blocks the FIFO shared by all ports, other ports go late, and
       a step then hangs every port.
     - high
     - The request stage takes a request only after reserving a place in the port's job FIFO,
       returned if the request is dropped.
     - ``strm`` unit test and top-level ``rev2_case1``, and ``overload_port_step`` for the step
       part
   * - R14
     - An oversize injection on a BE stream requested against credit for a 1,518-byte slot
       writes 600 lines into 124 free lines and overwrites staged frames.
     - high
     - BE lines are reserved in the lane from the job's actual length, and a BE job waits for
       space while TT jobs pass it.
     - ``lane`` unit test and top-level ``rev2_case2``
   * - R15
     - A stream commit completes while a TT request scheduled before T still waits in a request
       FIFO, which is then built from the new copy or dropped.
     - high
     - Completion also requires that no TT request scheduled before T remains in the request
       FIFOs, the request stage or the FIFO between the stages.
     - ``strm`` unit test and top-level ``rev2_case3``
   * - R16
     - A 9,216-byte BE build started while a TT jumbo waits for space makes that TT frame
       0.68 us late.
     - high
     - No BE build starts while a TT job waits for space, and the space wait is in the
       build-ahead budget.
     - ``lane`` unit test and top-level ``rev2_case4``
   * - R17
     - A backward step just after the lookahead has crossed S runs the new calendar for up to
       the step size before its change time.
     - high
     - The old calendar stays locked and the commit pending until TL passes S, and a step before
       that restores the old calendar with the swap pending.
     - ``cal`` unit test (lock until S, restore of the old calendar) and top-level
       ``rev2_case5``. The swap proof holds no time step, so it does not reach this case.
   * - R18
     - Build state has no start value at first use or after a mode change, so a PRBS state can
       lock at zero and a list index can run past a shorter list.
     - medium
     - A state-valid bit per stream, seeds and start values defined, a zero PRBS state, a value
       out of range or an index past the list restarting from the seed.
     - ``strm`` unit test and top-level ``rev2_case6``
   * - R19
     - A rewind and an old job of one stream meet on the sequence row in the job stage. The job
       writes its next number over the rewound row, and one number is missing from the stream.
     - high
     - Each rewind takes a job-stage slot with read, compare and write, and the same-stream bypass
       carries the kept row in both directions.
     - ``strm`` unit test (job behind rewind, rewind behind job)
   * - R20
     - A commit moves a stream to another port or makes it background during a step sequence. The
       new port builds a frame of it before the old port's rewind is applied, and a number
       repeats.
     - high
     - The request stage takes no background request and no request of the new epoch from any
       port while a sequence runs, a rewind is pending or old work is held.
     - ``strm`` unit test (``step_moved_stream``, ``hold_across_ports``, ``hold_sequence_busy``)
   * - R21
     - A step in the word in which a sequence would end leaves the calendar waiting for a
       ``rewind_done`` that never comes, and the port stops sending.
     - high
     - A sequence never ends in an event word, a restart wins over an end, and the calendar
       ignores ``rewind_done`` in the word of a step.
     - ``stage`` and ``cal`` unit tests, top-level ``step_restart``
   * - R22
     - A step that moves the time past S of an armed commit makes the commit done, and unlocks
       the administrative bank, before the engine has switched to it.
     - medium
     - Such a commit is done when emission restarts, and the specification says so.
     - ``cal`` unit test, top-level ``step_commits``
   * - R23
     - With four full TT buffers the rewinds take about 2,100 cycles, and holding one port's TT
       work at the job stage blocks the single work FIFO for every port.
     - medium
     - Holds are taken at the request stage, and old work and rewinds take turns in the job
       stage. Frames just after the re-anchor can still leave late in that case (see the budget).
     - ``strm`` unit test ``rewind_overload`` and top-level ``step_full_buffer``
   * - R24
     - 1,088 flush events meeting in ``stg_stat`` are counted up to 1,400 cycles after the end of
       the sequence, later than the 1 us the specification allows.
     - medium
     - ``stg_stat`` takes a flush event only when it can count it in time, and the sequence ends
       only when every event has been handed over.
     - ``stat`` and ``stage`` unit tests, top-level ``step_full_buffer``
   * - R25
     - A 4-bit epoch wraps after 16 steps while a reserved old frame is still being built, and
       that frame is then sent with a time of the old time line.
     - low
     - An 8-bit epoch. 256 steps take longer than any old item can live within the 2,000-cycle
       bound of a sequence.
     - the ``sequence_bounded`` assertion of ``stg_stage`` in every test
   * - R26
     - A background stream that a commit moves or makes time-triggered has its last old-copy
       frame staged behind 16 KB of other background frames, which the guard band can hold
       longer than the lookahead, so the new copy's first frame leaves before it.
     - high
     - None in hardware. The specification states that sequence numbers follow build order and
       that built background frames can leave after the new copy's. Listed in the known issues.
     - ``move_be_order`` (the order checked frame by frame), ``random_mix`` seed 2
   * - R27
     - A time-triggered stream moved to another port has its last old-copy frame late behind a
       jumbo frame, so the new port sends the next number first, and a step that flushes the late
       frame rewinds below a number already sent.
     - high
     - A launch mark per stream, the highest number carried by a started time-triggered frame. A
       flushed frame at or below it becomes a gap counted as flushed, and the rewind goes only to
       the oldest flushed frame above it, so no number is sent twice. The late old-copy frame
       still leaves after the new port's frames when no step comes, as the specification states.
     - ``move_late_order``, ``move_late_step``, ``strm`` unit test, ``class_change_step``
   * - R28
     - The architecture's done conditions of a stream commit leave out the frames below T that
       have not started, so a late frame of the old copy could follow a background frame of the
       new copy once the marks clear.
     - high
     - The condition is in both documents and in ``stg_strm``.
     - ``strm`` unit test ``leave_time_triggered``, ``class_change_step``
   * - R29
     - The restart at the first frame of a new copy has no trigger when the first frame comes
       long after done, or when two commits mark the stream with no frame between them.
     - medium
     - Already handled by one fresh bit per descriptor copy, set when the commit is accepted and
       cleared by the first job on that copy. The architecture now says so.
     - ``strm`` unit test
   * - R30
     - A step flushes the first frame of a new copy, which used up the restart, and rewinds the
       injection counters to an older frame of the old copy, so the injection schedule of the new
       copy does not start afresh.
     - medium
     - Each sequence-memory row carries a restart bit per descriptor copy. A flushed frame that
       restarted the injection counters hands its bit back, and the next frame built from that copy
       restarts them again.
     - ``inject_restart_step``, ``strm`` unit test
   * - R31
     - A step lands in the words in which the commit's registered conditions are still true, so
       the commit completes with the time below T.
     - low
     - None in hardware. The specification defines the meeting: the commit completes.
     - ``strm`` unit test ``commit_step_sweep``, cover point
       ``step_below_change_before_stream_done``
   * - R32
     - Writes to a retired template copy answer ``SLVERR`` for as long as a background job made
       from it waits, with no register that shows when that ends, so a script can leave the copy
       partly written and then mark it.
     - medium
     - A busy bit per template (``M_TMPL_BUSY``) and a summary (``M_TMPL_BUSY_ANY``), taken from
       the same vector that refuses the writes, so a bit read as clear stays clear until a commit
       marks the template again.
     - ``template_busy``, ``strm`` unit test ``commit_on_held_template``, lane unit test
   * - R33
     - Every write to descriptors, templates, layouts, modifier definitions and lists is refused
       from a stream commit request until it completes, which can be seconds, so software cannot
       prepare any other stream meanwhile.
     - medium
     - Only writes to the descriptors of marked streams and to marked templates are refused while
       a commit is pending. Other writes reach administrative copies that the commit neither reads
       nor flips.
     - ``commit_pending_writes``, ``strm`` unit test ``commit_unmarked_writes``, lane unit test

Receive analyzer
----------------

The plan of the receive analyzer was reviewed in the same way, looking at ordinary operation,
limits and errors, and the budgets together. Each fault was shown with a concrete case, and the
plan was changed before design.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 32 14

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - RX1
     - Good frames with random payload at line rate on a port whose candidate offsets do not hold
       their signature pass the pattern, stream and compensation checks about once in 2^29
       frames per candidate, a few times a second at 37 million frames a second. One false
       number far ahead adds 2^30 to the loss and makes every later frame of the stream beyond
       the window. A false match at a lower candidate also hides the true signature.
     - high
     - A valid signature also needs a plausible launch time, 0 to ``R_LAT_MAX`` before the
       arrival time in the current epoch, or before the old time line's time at the step word in
       the previous epoch. A frame failing only that check is a good frame without a signature.
     - ``rx_false_signature``, ``rx_port`` unit test
   * - RX2
     - Snapshot, then a record copies stream 6, then ``R_CLEAR`` clears only the seen flags:
       stream 6 reads its old figures and stream 7 zero in one snapshot. Reading every row from
       the snapshot memory also returns an older snapshot for a row not updated since.
     - medium
     - ``R_CLEAR`` also clears the copied flags and acts as a snapshot of zeros, the copy is
       masked by the seen flag, and a row not copied is read from the live row through the
       update pipeline.
     - ``rx_clear_copy``, ``rx_snapshot_meets``, ``rx_stream`` unit test
   * - RX3
     - Stream 8 ends number 101 on port 2 in one word and 102 on port 1 in the next, while port 0
       loads the same bank. A round-robin pointer can apply 102 first and report a reorder that
       did not happen, and no model can predict the pointer.
     - medium
     - Records are applied by end word, then port number, through the fixed record latency and
       an oldest-first choice in each bank.
     - ``rx_order``, ``rx_stream`` unit test, the record queue proof (``rxq_queue``)
   * - RX4
     - One stream of 64-byte frames at line rate, all late or all duplicated, fills a 32-bit
       counter in under two minutes while the generator's own counter keeps counting.
     - medium
     - Every per-stream receive counter is 64 bits.
     - ``rx_wide``, ``rx_stream`` unit test
   * - RX5
     - With ``R_LAT_MAX`` at 2^32 - 1, a launch at 100.999 s and an arrival at 105.200 s give a
       latency in range with a seconds difference of 5, for which the plan had no constant.
     - low
     - Constants of 0 to 5 x 10^9, and any other seconds difference is out of range.
     - ``rx_seconds``, ``rx_port`` unit test
   * - RP1
     - Armed at 100 s with start 110 s and record 0 already fetched, a +200 ns step at 101 s
       restarts emission with record 0 at R, so the capture starts 9 s early. In a sparse capture
       a +100 ns step moves every later frame far earlier, and ports started together lose their
       alignment.
     - high
     - The oldest record not copied restarts at max(L + r, R), so the loop start moves forward only
       by R - (L + r) when that is positive, and an armed replay keeps its start unless its first
       record would fall below R.
     - ``rp_review1``, ``replay`` unit test (time steps, steps while armed)
   * - RP2
     - Loop count 1, the last record waits in the job FIFO behind a long background build when a
       step discards it. At the end of the rewind the replay either stays done with one frame
       neither sent nor counted, or restarts and reopens a replay already reported done or
       stopped.
     - medium
     - At a stop or the end of the last loop the place and loop of the last emitted record are
       latched, a restart re-emits only up to it, and done or stopped is reported only when no
       replay item is left in the time-triggered path.
     - ``rp_review2``, ``replay`` unit test (steps after a stop, stop inside a step sequence)
   * - RP3
     - 9,600-byte frames at line rate: two records do not fit in 16 KB, so the tail of a record is
       fetched only after the lane has copied part of the one before. At 4 us read latency that
       is 68 % of line rate, and frames drift later without bound.
     - medium
     - 32 KB of prefetch buffer per port, which holds three records of the largest size.
     - ``rp_review3``, ``rp_mixed_lengths``, ``replay`` unit test (slow memory, four ports at
       line rate)
   * - RP4
     - Three 64-byte records (size 240) looped twice. The next loop's first beat starts a new
       64-byte row, but the lane, stepping by length, takes the 16 bytes past the capture as the
       next header and sends the real header as frame bytes.
     - medium
     - After a loop's last record the parser and the copy both move to the next buffer row.
     - ``rp_review4``, ``replay`` unit test (captures ending inside a row)
   * - RP5
     - A replay launch carries its tag where stream and sequence go, so tag 0x1388 reads as stream
       904 and sequence 5,000. A later step flushes stream 904's frames as if already launched,
       and those numbers are never sent.
     - low
     - Launch and flush events carry a replay bit, and the launch marks, stream state and
       per-stream counters ignore events that have it.
     - ``rp_review5``, ``strm`` and ``stat`` unit tests

Capture replay RTL
------------------

The replay RTL of release 1.2 was read against the interface specification before layout, and
each suspected fault was run as a directed case. Three were confirmed and fixed in the RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 32 14

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - RV1
     - A replay job that asked for staging lines before a step is granted them during the port's
       rewind and takes a record, while the emit unit has already emptied its pending queue and
       counted it as discarded. The take pops a stale entry, the restart sends the taken record
       again, and with 9,600-byte records the line reader frees rows never written, the parser
       takes a false format error, later records are lost and the replay stays draining.
     - high
     - The pending queue is kept through the step sequence, and the restart point and discard
       count are taken in the cycle after the rewind ends, when the lane holds no replay job.
     - ``rp_step_jumbo``, ``replay`` unit test (record taken inside a step sequence, four
       timings)
   * - RV2
     - ``m_axi_rready`` is low in the first cycle after reset, where the specification has it high
       in every cycle outside reset.
     - low
     - Ready is driven by the reset register itself.
     - ``replay`` unit test (ready after reset)
   * - RV3
     - For one cycle after a format error, ``RP_ERR_ADDR`` holds the offset in the capture without
       the base, while the state already reads format error.
     - low
     - The base is added in the cycle that latches the error.
     - ``replay`` unit test (error address read after the error)

Release 1.2 RTL
---------------

Seven faults of the release 1.2 RTL were each shown by a directed case and fixed, with a test that
failed before the fix. The background pool and admission that mend F1 and F2, and the reset
handshake of the register crossing that mends F4, change the architecture, so each was then
reviewed by working concrete cases through its plan and its RTL. Rows B1 to B4 and H1 to H4 are
what those two reviews showed.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 32 14

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - F1
     - Every background job of a port entered one buffer that left in job order, and its head
       waited for its slot's random gap and for a guard-band window. A 9,216-byte frame that fits
       no gap of a calendar with one entry every 2,500 ns stopped a slot of 64-byte frames, and a
       slot with a 16,000-byte gap filled the buffer and left a token bucket beside it about 6 %
       of its rate.
     - high
     - Jobs wait in a pool per port until their slot admits them, when the frame is expected to
       fit before the next time-triggered frame and, for a random-gap slot, its gap is nearly
       over. The random gap is counted from the slot's own previous start.
     - ``bg_never_fits``, ``bg_gap_beside_bucket``, ``bg`` and ``strm`` unit tests
   * - F2
     - A random-gap slot written with ``EN`` clear and ``GAP_MODE`` kept made no draw, so its
       built head frame waited for ever and stopped every slot of the port.
     - high
     - A disabled slot makes no draw, and its frames start without a gap.
     - ``bg_disable_gap_mode``, ``bg`` unit test
   * - F3
     - A backward step that flushed only frames of a new descriptor copy wrote back the zeroed
       injection counters that the copy's first job reported, so the old copy's frames built
       again skipped a number after a count of two was used up (10, 12 for 10, 11, 12).
     - medium
     - The first job of a new copy reports the counters it found, with the restart bit of its
       copy set.
     - ``inject_count_after_step``, ``strm`` unit test
   * - F4
     - A reset of one clock domain cleared state that unreset flops of the other domain sampled
       at any instant, so a read could complete without a beat or with bits of two entries, and a
       write that the host never sent could execute.
     - high
     - Each side of each crossing FIFO is reset by its own domain and sees the other only
       through synchronizers, and a handshake clears a pointer only while the other side does
       not read it. No zero-delay simulation shows the original hazard.
     - ``host``, ``lib_afifo_reset`` unit tests, ``reset_core_mid``, ``reset_host_mid``,
       ``afifo`` proof
   * - F5
     - A stream commit whose conditions all held completed about one lookahead after T, because a
       port with an empty request queue counted as past T only when TL reached T plus the
       lookahead.
     - medium
     - Such a port is past T when its calendar's next request is at or after T, or the calendar
       is idle. The two-cycle wait after the checks was dropped, because a request granted before
       them reads its copy by the check and is taken by the flip.
     - ``strm_commit_latency``, ``commit_done_time``
   * - F6
     - ``E_STREAM``, ``P_INC_NS``, ``M_MARK_STREAM``, ``M_MARK_TEMPLATE``, ``G_STRM_CHANGE_NS``
       and ``G_CAL_CHANGE_NS`` refused writes with unnamed bits set.
     - low
     - Only the named field is checked.
     - ``register_unnamed_bits``, ``script_register_access``, ``cal``, ``ptc``, ``strm`` and
       ``host`` unit tests
   * - F7
     - Assertion ``old_work_served`` allowed eight cycles where old work legally waits nine behind
       the launch marks of four ports.
     - low
     - The bound follows from the launch mark unit's busy time and the number of ports.
     - ``strm`` unit test (old work behind marks)
   * - B1
     - Admission counted only a background frame on the wire, so at the start of a long
       time-triggered frame the window reached to the next one, and a 9,216-byte frame admitted
       there never fitted a later gap and held the port's buffer.
     - high
     - Admission counts the rest of every frame on the wire, of either class.
     - ``bg_long_tt_hold``, ``bg_pool_hold``
   * - B2
     - Pooled jobs that never fit kept their places after their slots were disabled, so four
       such slots filled a pool of eight and a slot enabled later sent nothing.
     - high
     - Every slot has two places of its own in a pool of sixteen.
     - ``bg_pool_hold``
   * - B3
     - A frame whose build time and guard-band duration together exceed the lookahead is admitted
       with no time-triggered frame in sight, and a calendar whose first frame becomes visible
       later can fall before its end and hold the port's buffer.
     - medium
     - Mended by the head flush of row G1 below. Capping the build time at the lookahead would
       keep frames above about 8 KB from ever being sent.
     - ``bg_late_calendar``, ``bg_calendar_after_jumbo``
   * - B4
     - A frame that the lane builds later than its estimate, because time-triggered frames went
       first, misses its window and waits at the head for the next one it fits.
     - medium
     - None. A periodic calendar gives the window again within one cycle, and the in-order
       buffer is listed in the known issues.
     - none
   * - H1
     - The crossing's wait of a fixed number of write-clock cycles covers the handshake only while
       the host clock runs at 75 MHz or more. At a 36 ns host period items were lost.
     - low
     - The host clock's range is specified.
     - none (below the range)
   * - H2
     - No test failed with the crossing's wait cut to one cycle.
     - low
     - Write-side resets placed just after the read side took the offer, at the clocks of both
       FIFOs.
     - ``lib_afifo_reset``, ``host`` unit test
   * - H3
     - The specification gave no time for the crossing to come back after a reset.
     - low
     - 17 host cycles after the later release, checked after every release.
     - ``host`` unit test
   * - H4
     - The reset table allowed one access answered before a core reset to complete with that
       answer, where up to three can.
     - low
     - Any such access may.
     - ``reset_core_mid``

Background admission and head flush
-----------------------------------

Three faults of the background pool's admission were each shown by a directed case and fixed,
with a test that failed before the fix (G1 to G3). The fix adds the window maximum, stale jobs and
the flush of the head background frame, which changes the architecture, so its plan was reviewed
by working concrete cases through it before the RTL was changed. Rows P1 to P9 are what that
review showed, with the plan's answer, and rows R1 to R6 what a review of the RTL then showed.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 32 14

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - G1
     - A 9,216-byte frame admitted with no time-triggered frame in sight, then a calendar of one
       64-byte frame every 2,500 ns committed 2,700 to 2,900 ns before its end. The frame waited
       at the head of the in-order buffer for ever, and a 64-byte slot beside it sent nothing.
     - high
     - A head whose duration exceeds every window sampled in the last one or two periods of the
       calendar is flushed, once the new calendar's windows have been sampled for a period.
     - ``bg_calendar_after_jumbo``, ``bg_late_calendar``
   * - G2
     - A slot holding two 9,216-byte jobs that fit no window was disabled and enabled again 3 us
       later with a 64-byte stream. It sent nothing, and the old jobs kept their template busy.
     - high
     - Jobs of a slot disabled or given another stream are stale, leave the pool without a fit,
       and are sent or flushed.
     - ``bg_reenable_other_stream``, ``bg_reenable_hold``
   * - G3
     - Admission asked that a frame be built and sent within the window in sight, so 400-byte
       frames beside 64-byte time-triggered frames every 250 ns were never sent, and the
       tt_exact configuration filled 55 % of the wire.
     - medium
     - A frame is also admitted when it fits a sampled window, and queues for it.
     - ``bg_fill_windows``, ``bg_fill_tt_exact``, ``bg`` unit test
   * - P1
     - A flushed background frame loses its sequence number. Also, during a step's hold the
       calendar bound reads as a window of about 4,000 ns, which a maximum sampled at every word
       would take, admitting frames that then miss and are flushed.
     - high
     - Windows are sampled only at the first free word after a time-triggered frame, never
       during a step's hold, and a step keeps the maximum and stops its period. The lost numbers
       of the flushes that remain are listed in the known issues, because a rewind of a
       background stream would need every later frame of the stream flushed too.
     - ``bg`` unit test (step hold), known issues
   * - P2
     - A count of old requests, lowered by takes and by dropped requests of the slot's new
       stream, reached zero while an old job was still pooled, which then never left.
     - high
     - A stale mark per pooled job, and a count of old requests still to be answered, lowered
       only by their answers.
     - ``bg_reenable_hold`` (dropped request case)
   * - P3
     - Two slots naming one stream: a pooled job of the stream that never fits holds the other
       slot's jobs of that stream through the pool's stream order, also after that slot is given
       another stream.
     - medium
     - None. The stream order of the pool is kept. Listed in the known issues.
     - none
   * - P4
     - A slot of variable lengths stops at its first frame that fits no window, and its template
       stays busy while the calendar runs.
     - medium
     - None beyond disabling the slot, which passes the job on. A frame that never fits may
       wait. Listed in the known issues.
     - ``bg_never_fits``
   * - P5
     - An admission margin of 14 ns over the sampled window kept out frames within about 10 ns of
       the window that the guard band lets start.
     - medium
     - The sample is exact at the first free word, so admission and flush take 2 ns.
     - ``bg`` unit test (fit boundary)
   * - P6
     - Under capture replay the period of the maximum bore no relation to the capture's gaps, so
       frames would be flushed every loop.
     - high
     - While the port replays the period is that of a 2^32 - 1 ns cycle, so frames wait instead.
     - ``cal`` unit test (cycle output), known issues
   * - P7
     - A frame that fits only a rare window is admitted for it and holds the port's other frames
       at the head for up to a calendar cycle. After a commit to a much longer cycle, samples of
       the old calendar stayed for two new periods.
     - medium
     - A change of the cycle clears the maximum, which learns for one period. The hold for a rare
       window is kept and listed in the known issues. The queue for a later window is bounded by
       the window in sight plus the maximum.
     - ``bg_late_calendar``, ``bg_fill_tt_exact``
   * - P8
     - A flush during a step sequence would add to ``S_FLUSHED`` beyond the step's own count, and
       the register table and Statistics timing did not cover background flushes.
     - medium
     - No flush while a step sequence runs, and the specification covers the count and its time.
     - ``stage`` unit test, formal ``drop_integrity``
   * - P9
     - Flushing on a head that is not granted flushes a random-gap head whose gap has not passed
       although the guard band fits it.
     - low
     - The flush needs the guard band not to fit the head.
     - ``bg`` unit test
   * - R1
     - A stale job was held to the queue bound of the window in sight plus the window maximum, so
       beside 64-byte time-triggered frames every 250 ns a disabled slot's 9,216-byte jobs never
       left the pool and its new stream waited behind them.
     - high
     - A stale job needs only Q + D + 14 <= 4,000.
     - ``bg_reenable_other_stream`` (``+dense_calendar``)
   * - R2
     - The walk takes a new cycle time a lookahead before the wire, so the first period after a
       change to a short cycle learnt only windows of the old calendar, and frames admitted for a
       large old window that fit the new calendar were flushed.
     - high
     - No sample is taken for 1,625 core cycles after a change of the cycle time.
     - ``bg`` unit test (learning monitor)
   * - R3
     - A sample in the pipeline at a step's event word was counted, and the assertion on samples
       fired on one dropped there.
     - low
     - No sample is taken in the event word, and the assertion leaves it out.
     - ``bg`` unit test (step hold)
   * - R4
     - The assertion on flush requests checked the request of the flush's own cycle, where the
       stage acts on the one of the cycle before.
     - low
     - The assertion checks the request of the cycle before.
     - ``bg`` and ``stage`` unit tests
   * - R5
     - The learning flag fell before the last samples of the first period reached the flush
       compare.
     - low
     - The flush sees the flag two cycles longer.
     - ``bg`` unit test (learning monitor)
   * - R6
     - The head's primed flag, three compare stages deep, now reaches the record memory enable
       through the flush.
     - low
     - None. Synthesis of the full build and the layout of the reduced build meet the clock.
     - ``make synth``, ``make pnr``

Background flush and window floor
---------------------------------

The head flush and the sampled window of the section above brought four faults, each shown by a
directed case and fixed, with a test that failed before the fix (G1 to G4). The fix turns the head
flush into a flush of all the port's background work with a rewind of every stream it touches,
and admits by a window floor in place of the window maximum. It changes the architecture, so its
plan was reviewed by working concrete cases through it before the RTL was written (P1 to P7), and
the RTL was then read by a reviewer who had not written it (R rows).

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 32 14

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - G1
     - A background frame flushed at the head kept the number it was built with, so its stream
       skipped that number: a slot of 9,216-byte frames disabled beside a running calendar, a
       9,216-byte frame admitted before a calendar started, and random-length slots disabled
       beside a steady calendar on four ports.
     - high
     - Every flush is a background flush of the port, which flushes every built background frame,
       discards every pooled or outstanding job, and rewinds each stream to its oldest flushed
       frame through the rewind queue.
     - ``bg_flush_disable``, ``bg_flush_renumber``, ``bg_flush_steady``
   * - G2
     - A 5,000-ns calendar whose first frame is 9,600 bytes every second cycle. Two window samples
       lay more than a period apart, a period passed with none, the window maximum fell to zero,
       and 60 background frames of 64 bytes that fit every window were flushed in 150 us.
     - high
     - A period ends only once it holds a sample.
     - ``bg_oversize_windows``, ``bg_random_tt_windows``, ``bg`` unit test (three periods with no
       sample)
   * - G3
     - A 40-us calendar of 148 windows of 220 ns and one of 3,220 ns. A 9,216-byte frame was
       admitted for the long window at any time and waited at the head of the in-order buffer, so
       a 64-byte slot beside it sent 0.33 of its rate.
     - high
     - Admission for a later window uses the window floor, the smallest maximum of groups of four
       samples, so a frame admitted for it starts within seven windows.
     - ``bg_rare_window``, ``bg`` unit test (floor boundary)
   * - G4
     - Two slots named one stream of 9,216-byte frames, and one of them was given another stream.
       Its old jobs waited in the pool behind the other slot's job of the stream, and its new
       stream sent nothing.
     - high
     - A write that disables a slot or names another stream while the slot has requests
       outstanding starts a background flush, which discards them. The stale marks are removed.
     - ``bg_retire_shared_stream``, ``bg`` unit test (retire case)
   * - P1
     - A commit moved a background stream to another port or to the time-triggered class while
       frames of its old copy waited on the old port. A flush there rewound the stream below
       numbers that the new copy had taken, so numbers were sent twice.
     - high
     - A maker tag per stream, {port, background}, of the last job. A background rewind applies
       only when the tag is that of its port, and is otherwise a gap.
     - ``strm`` unit test (background flush cases)
   * - P2
     - Background rewinds raised the request hold that a step's rewinds use, which stops every
       port's time-triggered requests, and waited for the launch-mark unit, which dense
       time-triggered starts keep busy. A flush on one port made time-triggered frames late on all.
     - high
     - Background rewinds take no mark lookup, do not wait for the mark unit and do not raise the
       hold. The flush holds only its own port's requests until its rewinds have issued.
     - ``strm`` unit test (rewinds with the mark unit busy)
   * - P3
     - The end condition could see the last pooled job in the cycle of its take, in neither the
       pool nor the lane, and end the flush while the job was then built.
     - low
     - The end uses the registered outstanding count, and the lane counts its holding register.
     - ``bg`` unit test (end conditions), ``lane`` unit test
   * - P4
     - The engine's request register loaded from the pick and not from the request made, so a
       request during a flush went out uncounted and its count wrapped.
     - low
     - The register loads only a request made.
     - ``bg`` unit test (no request during a flush)
   * - P5
     - Sixteen discarded 9,216-byte jobs added their durations to the 14-bit queue sum.
     - low
     - Jobs taken during a flush are not counted, and the sums are cleared when it ends.
     - ``bg`` unit test, assertion ``queue_still_in_purge``
   * - P6
     - Groups of samples running across periods kept the floor above a window maximum that had
       fallen, so a frame could be admitted by the floor and flushed by the maximum, again and
       again.
     - low
     - The floor is never above the maximum, and a group completed at the end of a period belongs
       to the next one.
     - ``bg`` unit test (floor above the maximum)
   * - P7
     - A calendar of the same cycle time, or a capture, kept an old floor, so frames admitted for
       windows that no longer came blocked the buffer for up to two periods.
     - low
     - The calendar unit pulses ``cal_switch`` at every switch of the walk, which restarts the
       maximum and the floor, and the floor is zero while the port replays.
     - ``bg`` unit test (switch restart, replay floor), ``cal`` unit test (switch pulse)
   * - R1
     - A time step during a background flush. The step's time-triggered rewinds queued behind the
       flush's background rewinds, which the request hold did not see, so requests of the new time
       line were let through before those rewinds and a number could be sent twice.
     - high
     - The rewind queue counts its time-triggered entries, and the count holds requests and work.
     - ``strm`` unit test (rewinds behind background ones), ``stage`` unit test, ``bg_flush_step``
   * - R2
     - A stream moved off a port's background class and back by two commits while a job of it
       waited in the pool. A flush then rewound it below numbers sent meanwhile, because the tag
       held only the last maker.
     - high
     - The maker memory keeps the length of the maker's run of numbers, and a background rewind
       applies only within that run.
     - ``strm`` unit test (double move)
   * - R3
     - Background rewinds took turns with all work, so a flush halved the job stage's rate for
       time-triggered work on every port.
     - low
     - A background rewind issues only in a slot that no work wants.
     - ``strm`` unit test (work beside background rewinds)
   * - R4
     - The floor was compared with the maximum of the cycle before, so for one cycle after a
       period ended a frame could be admitted that the flush start then rejected.
     - low
     - The floor is compared with the maximum of the same cycle, and an assertion checks it.
     - ``bg`` unit test (floor against the maximum), assertion ``floor_within_maximum``
   * - R5
     - Most new assertions of the flush restated the logic they checked, so they could not fail,
       and no check counted the work of a port across a flush.
     - low
     - A check in ``stg_top`` counts every background request against its drop, start or flush
       event, and requires them equal when a flush ends.
     - every top-level run, assertion ``flush_ends_answered``
   * - R6
     - The launch-mark unit's busy flag fed the rewind arbiter ahead of the memory addresses, and
       the flush level reached the lane's space request and the record memory enable.
     - low
     - The arbiter runs on the offers alone and the busy flag only gates the chosen take. The flush
       level stays as it is, and synthesis of the full build and the layout meet the clock.
     - ``make synth``, ``make pnr``
   * - R7
     - A frame admitted by the floor just before a switch to another calendar can wait at the head
       until the maximum has learnt the new calendar.
     - low
     - None. The specification states it, and the known issues list it.
     - none
   * - R8
     - A lane comment said that a job that had asked for lines is always built, which a
       time-triggered job taking the request over makes false, and the specification counted
       every restart after a step as a switch of calendar.
     - low
     - The comment and the specification were corrected.
     - none
