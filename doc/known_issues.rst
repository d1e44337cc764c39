Seim-TG known issues
====================

Release 1.2 has every feature of the requirements, the receive analyzer and capture replay, the
first two items of their later work. No data corruption or hang is known. The issues below are
limitations of the design and checks whose reach is limited, each with its reason.

Limitations
-----------

* The guard band uses the worst-case gap after a background frame rather than the actual deficit
  idle count, and it compares bounds registered one word earlier, so background fill is up to one
  word per frame below the best possible.
* The background buffer of a port is in order, so a frame admitted by the window floor waits at its
  head for up to seven windows and the port's other background frames wait with it. A frame that
  fits only windows rarer than that is admitted only when the window in sight holds its build and
  its guard band, so it may never be sent: in ``bg_rare_window`` the 9,216-byte frames of slot 5,
  which fit the one 3,220-ns window of a 40-us cycle, stay in the pool.
* A background flush takes every background frame and job of its port, not only those of the
  stream that caused it, and it lasts at least until a frame being built is finished, up to about
  600 core cycles for a 9,216-byte frame. The port's other streams pause meanwhile and are rebuilt
  with their numbers, but with their length, payload and modifier state advanced by the builds that
  were flushed, and the tokens of the discarded jobs are not returned to their buckets. A disable
  of one slot with requests outstanding therefore interrupts the other slots of the port.
* A frame admitted by the window floor just before its port switches to another calendar can wait
  at the head, and hold the port's background frames, until the window maximum has learnt the new
  calendar, about one period of its cycle, before it is flushed. Found by review, no test.
* Background building pauses while a step sequence runs and while the rewinds of any port are
  applied, because a commit may have moved a stream to another port or class. With four full TT
  buffers of 64-byte frames the rewinds take about 2,100 core cycles, so the first frames after
  the re-anchor can leave late, flagged and counted. ``step_full_buffer`` measured none late.
* Sequence numbers are given in build order. A stream that a commit moves from time-triggered on
  one port to time-triggered on another can carry its numbers out of order across the two ports.
  Its new-copy frames are built in the lookahead before T, so an old-copy frame that turns late
  afterwards, or an old-copy request scheduled within a few cycles of T that waits in its port's
  queue, leaves after them (``move_late_order``). A background frame of the old copy that still
  waits in the pool or in staging when the first new-copy frame leaves is sent out of order too
  (``move_be_order``). A step
  never sends a number twice: a flushed frame at or below the stream's launch mark becomes a gap
  (``move_late_step``). For a move from time-triggered to background, the new copy's requests are
  dropped until the old copy's frames below T have started or been flushed.
* Writes to a retired template copy answer ``SLVERR`` for as long as a background job made from it
  waits in the pool or its lane. A job of an enabled slot that fits neither the window in sight
  nor the window floor waits in the pool, and with it the later jobs of its slot and stream, for
  as long as the time-triggered frames run, until its slot is disabled or given another stream.
  A stream with variable lengths stops at its first such frame. Software waits for the template's
  bit in ``M_TMPL_BUSY`` to clear, or disables the slot.
* Two slots that name one stream share its order in the pool, so a job of the stream that waits in
  one slot holds back the stream's jobs of the other for as long as both name it.
* While a port replays, the window floor is zero, so background frames are admitted only when the
  window in sight holds their build and guard band, and background fill between replay frames is
  lower than beside a calendar. The period of the window maximum is then about 4.5 s.
* The generator's counters clear only at core reset, because no clear register is defined for
  them. Software works with differences between snapshots. ``R_CLEAR`` clears the receive side
  only.
* Calendar entries are not checked for order in hardware. An unsorted calendar fails an assertion
  in simulation, because sorting is the host's duty.
* A calendar of one or two entries is emitted at one or two entries every three cycles, because
  the next cycle start is computed two stages behind the walk.
* Per-stream flushed counters are kept per port and summed on a read, so that four ports flushing
  at once are counted within 1 us. This costs 24 memory macros and about 46,000 registers in the
  full build.

* The replay read master counts the beats of each burst and does not read ``m_axi_rlast``, so a
  memory that ends a burst early or late is not detected.
* The replay parser takes three cycles a record, because the next header position depends on the
  length just read, so records with equal times are emitted one every three cycles.
* The arm's check of the start time compares S with the lead time of the core word before the
  write reaches the replay unit, one word earlier than the specification's rule.
* On a replaying port, a stream commit waits while the port's next record header is missing,
  because the guard band's next time is then unknown and reads as a time-triggered frame below
  the change time. Background requests of a stream whose old copy is time-triggered on that port
  are dropped meanwhile. A memory that never answers holds the commit.
* The rewind path for replay frames in the stream unit (``stg_strm_job`` and ``stg_strm``) is
  never used, because the staging unit never queues a rewind for a replay frame, which its
  assertion ``no_replay_rewind`` checks in every run. One load branch of the replay parser
  (``stg_replay_parse``) cannot be reached either. Both are left in place in this release.
* The segmented 64-bit add of the per-stream statistics rows (``stg_stat_strm``) is a read, add
  and write through memory and keeps its own function, while the registered per-port and receive
  counters share ``stg_counter64``.

Checks with limits
------------------

* Verilator keeps the first of two nonblocking writes to one variable in a time step where the
  language gives the last. The ``bg`` unit test's build trial met this when a stop and a new cycle
  time came in one time step, and now waits a clock between them and checks the new cycle time.
  Five other cases of that test set a new cycle time soon after the wire goes idle
  (``tt_periodic``, ``tt_pattern``, ``sample_gap_case``, ``floor_limit_case``,
  ``replay_floor_case``) and ``switch_restart_case`` too. They pass in both simulators, but they
  were not checked to run under Verilator with the cycle time they intend.

* ``two_step_four_ports`` does not reach the nine-cycle wait of old time-triggered work behind the
  launch marks of four ports, for which ``old_work_served`` used to fire. The ``strm`` unit test
  reaches it, with every port starting a frame in the word before a step's event word.
* No zero-delay simulation shows the hazard of a reset of one clock domain meeting an edge of the
  other, which the reset handshake of the register crossing removes. The host and FIFO unit tests
  place each reset within a fraction of a cycle of the other clock's edges and check that every
  access completes once and that no write the host did not send executes, and the FIFO proof is
  bounded. The crossing's wait counts a fixed number of cycles of each write clock, which covers
  the handshake only while the host clock runs at 75 MHz or more, and the host unit test runs at
  100 MHz only.
* In the coverage build, Verilator evaluated ``$stable`` in the assertion ``offer_held`` of
  ``stg_strm_out``, inside a loop over the ports, against the value of another port, so the
  assertion failed where the simulator of ``make test`` saw it hold. That assertion now keeps the
  values of the cycle before in registers of its own port. ``be_request_stable`` in
  ``stg_strm_req`` has the same form, has not fired in either simulator, and was not rewritten, so
  under Verilator its check may be made against another port's request.
* The port delays of the layout are given against virtual clocks that take the arrival of the
  block's own clock tree, because the neighbouring registers are assumed to hang on the same
  balanced tree. An integration that clocks the AXI4 memory, the host bus or the 25GMII side
  earlier than this block's registers must time the ports again, since the minimum delays then
  no longer hold. Against the ideal clock edge, as in the first layout attempt, the hold of the
  replay read data register did not close (see the Seim-TG implementation document, Reduced
  build).
* The formal proofs of staging integrity and of the swap boundary are bounded (see the Seim-TG
  formal properties document for the depths, the times and the steps their covers reach), and the
  swap proof replaces the anchor unit by a stand-in that returns the right swap instant. Neither
  closed by induction. PDR on the staging harness ran 20 minutes without converging, and
  k-induction with the buffer invariants fails on an unreachable state in which the lane's writes
  starve the prefetch. k-induction on the swap harness fails on an unreachable state too. The
  general swap tasks run to depth 15, and a swap between two running calendars, which first
  happens at step 23, is proved to depth 24 only under one fixed stimulus (``swap_pair``). Other
  swaps between two calendars are checked by the proof's simulation twin (about 300 swaps) and the
  ``cal`` unit test. Ordering between two frames in the stage is checked only in simulation. The
  bound of 2,000 core cycles on a step sequence is checked by an assertion in simulation and has
  no proof.
* The immediate form of ``swap_instant`` in the swap proof holds only while the harness's
  reference walk holds the commit armed, so the swap instant of a first calendar is proved only
  through the requests that follow it. Its concurrent form checks every armed cycle, in the
  simulation twin only.
* The equivalence proof of the routed reduced build runs with the control rule off, because the
  block has two clocks, so glitches and clock-domain crossings are not checked by it.
* Background random gaps and token-bucket pacing are checked at the top level against bounds, not
  predicted exactly, because the slots of a port share one random source.
* The edge of the change-time window is tested with a margin of the host-to-core latency (about
  22 to 26 words in ``change_in_lookahead``), because the specification does not fix the word in
  which a register write reaches the core.
* The staging buffer's checks ``flushed_line_not_streamed`` and ``only_flushed_lines_dropped``
  mark flushed lines with one bit a line place, so a place flushed again before its earlier mark
  is cleared can make them fire on correct behaviour. The staging proof's simulation twin fails this
  way on seed 2, and ``make formal`` runs seed 1. With background flushes the same can happen in a
  background buffer that is nearly full, which no test has shown.
* Eight mutants are recorded as equivalent rather than killed. ``make mutants`` proves them again
  from the files in ``dv/mutants/equivalence/``. The proof of row 53 compares the output
  ``anchor_move`` of ``stg_replay_emit`` only while ``anchor_valid`` is high, because its only
  reader takes it under that condition, and a guard file checks that the reader is unchanged. Rows 31 to 40, drawn over the step logic, were
  run once before the table was committed.
* Frames of one stream can leave in another order than they were built when a stream commit moves
  the stream to another port or class, because frames of the old copy can leave late or wait in
  the background pool or staging after frames of the new copy have left. The scoreboard takes the build order
  from the sequence numbers the frames carry. A frame that carries a later number than the model
  expects, by up to 308, makes the model set those numbers aside for background frames of the old
  copy, which are then matched against the state that copy left, or else build the stream's
  pending time-triggered frames of the other ports first. A fault that builds frames in another
  order but numbers them to match is therefore caught only by their contents. For a stream that
  has changed port or class, the scoreboard checks that every sequence number is sent once within
  a window of 308 numbers, which covers a background staging buffer full of runts, and not their
  order. Streams that keep their port and class are still checked for a rise of exactly one. The
  directed tests ``move_late_order``, ``move_late_step`` and ``move_be_order`` check the order of
  a moved stream frame by frame, and ``move_be_order`` reaches the model's hold of old background
  frames.
* ``cut_fields`` uses time-triggered streams only, because the scoreboard cannot match a
  background frame whose signature is cut. Some of its frames send the flags of the signature
  but not its compensation word. After the first set of the clock their flags carry a time-line
  epoch that the unsent word would offset, so their UDP checksums are invalid, as the
  specification states for a signature sent in part. The capture check of this test therefore
  expects bad frames and does not tell which frames they are. The scoreboard still checks every
  byte of every frame.
* CI misses the requirements' aim of half an hour, and on two cores its limit of 60 minutes. One
  ``.ci/run`` of commit f75db41 in a fresh clone with an empty HOME, on two pinned cores with two
  jobs, alone on the machine, took 4,506 s (75 minutes): ``make test`` 3,681 s, ``make coverage``
  2,105 s, ``make mutants`` 1,139 s, ``make formal`` 821 s, ``make lint`` 105 s and ``make elab``
  3 s, side by side. Every step passed but ``make lint``, whose format check found two RTL files
  (``stg_bg_admit.sv``, ``stg_top.sv``) not in their formatted form. Commit 1c1be47 formats them,
  with whitespace alone and no other change to the RTL, and a ``.ci/run`` of that commit was
  started but had not ended when these figures were written, so no CI figure of the release
  commit itself is given. The simulator's time per top-level run is most of ``make test``, and a
  split of one run found the design and the host accesses, not the testbench models, to be most
  of it. ``swap_all`` and ``guard`` take most of ``make formal``.
* The receive top-level tests feed the reference model each receive word 2,048 cycles after it
  arrives, because the testbench learns the time line of a set or step only when it reads the
  event latch back. Every receive test ends with a check that the model has taken every word.
* A receive snapshot or clear is checked stream by stream against the cut rule of the
  specification, not as one instant across all streams, and each read may be matched to another
  cut within the 64-cycle band.
* The rule that a lane-4 start takes the receive settings of the next word, and the free choice
  of old or new settings for a frame during a write, are tested in the ``rx_port`` unit test only.
  The top-level tests keep frame starts away from the words of a settings write.
* The held high word of a receive counter is shown in the ``rx_port`` unit test by forcing the
  byte counter near 2^32, because 2^32 bytes take about 5 x 10^8 cycles. ``RS_BYTES`` passing
  2^32 is not shown, and ``rx_wide`` shows the 64-bit figures through ``RS_LOST``,
  ``RS_LAT_SUM`` and ``RS_JITTER`` instead. ``R_OVERFLOWS`` cannot be made to count, because the
  design never loses a record.
* The record queue proof (``rxq_queue``) follows a record from the port to the bank's write
  register, at four ports and 8 streams. The row update itself, snapshots, clears and reset in
  mid-traffic are checked by the unit and top-level tests only.
* No test proves that a start from before a step's event word reaches the launch mark before the
  first rewind of that step. An assertion in ``stg_strm_job`` checks it in every run.
* The replay buffer proof (``replay_buffer``, ``make formal``) is bounded at depth 20, at two
  ports, 8 rows a port and bursts of up to 4 beats. Its traces reach a full buffer on both ports,
  interleaved beats and one wrap of the buffer, but not a second pass over it or the wrap of the
  row counters, which the simulation twin reaches. k-induction with the listed invariants stopped
  undecided at depths 2 to 4, and PDR was stopped after about 100 seconds.
* The replay unit forms its arm checks from the registers a cycle ahead, so an arm in the cycle
  right after a parameter write would be checked against the old value. The host never issues two
  requests in consecutive cycles, which an assertion in ``stg_replay`` checks in every run.
* The replay pending queue holds 16 records a port, which must cover every replay item of the
  time-triggered path between the replay unit and the lane. An assertion compares the queue's
  count with a model of the records emitted and not yet taken, and its depth, in every run, and
  no proof does.
* The replay reference model knows the re-anchor point R of a step only within the window that the
  2,000-cycle bound of the step sequence gives, and narrows it with every frame it sees. It cannot
  tell an arm that reaches the core in a step's event word or during its sequence, whose times the
  step does not move, from an earlier arm, so tests arm a replay well clear of a step. It takes
  the number of records a step flushed from the first record it sees after the restart, so two
  identical consecutive frames in a capture could be told apart wrongly. Captures built by the
  testbench's capture writer are never identical. With a slow memory, tests must widen the window
  in which a stop may act.
* ``rp_review1`` and ``rp_review2`` place their steps against the emission of given records and
  assert that the case they are built for happened, so a change of the host or pipeline latency
  can move them off their case and fail them. ``rp_step_stop`` places its stops and its failed
  beat by the host and memory latency in the same way. The arm race in ``rp_arm_race`` is two
  writes back to back, not in one cycle. Whether a stop in the event word or later reached the
  core before the port's rewind ended cannot be seen at the ports, so the replay reference accepts
  a restart that sends the records emitted before such a stop, and port 2 of ``rp_step_stop``
  cannot show that its format error was taken after the restart. Targets 1 and 2 of capture
  replay have no ``+long`` line.
* The specification does not define ``RP_LOOPS_DONE`` after a stop during a step sequence, when
  no record is restarted. ``rp_step_stop`` accepts the range that the replay reference gives.
* A stop written during a step sequence to a replay that had already ended by its last loop does
  nothing, because a stop acts only on an armed or running replay, so the records discarded by
  the step are sent again. The specification's rule that a stop during the sequence takes effect
  at once does not say which of the two rules holds here. No test reaches the case.
* The memory model counts the passes over a beat by its reads, which equals the loop number only
  while the read master reads each beat once a loop. ``rp_bus_errors`` never rereads a beat. Its
  check that nothing is sent after the end is taken from the word in which the host first reads
  the end state, 1 us or more after the change.
* ``rp_reset_core_mid`` checks that ``S_RP_FRAMES`` reads zero after the core reset, but not the
  other replay counters. Frames that arrive after a replay test's last collection of frames are
  not checked. The testbench's calendar commit helper accepts a pending state where a test
  expects a refusal.
* The ``bg`` unit testbench takes the end time against which it checks ``want_fits`` from a
  register inside the design, so that register itself is not checked there.
