Seim-TG formal properties
=========================

SymbiYosys checks the properties that simulation misses most easily: ordering, nothing lost or
duplicated, the calendar swap boundary and the guard band. Each proof folder under ``formal/``
holds a small harness that instantiates one unit at a small configuration, models its neighbours
as the interface specification describes them, and states the properties. A property is proved
when the engine closes it for every depth, and bounded otherwise, to the depth given in the table.
A bounded harness also holds cover statements, run as a task of their own, which show the step at
which each event that its properties are about is first reached, so that the bounded depth can be
compared with it.

Each property is written twice in its harness: once as an immediate assertion, which the proof
uses, and once as a concurrent SVA assertion. The concurrent form runs in simulation, in a
testbench of the same folder that drives the harness with random stimulus inside the same
assumptions.

``make formal`` runs ``formal/run.sh``, which runs ``JOBS`` proofs and simulation twins at once,
writes every log to ``build/formal/``, and prints one line for each proof task and twin. A proof
line names the method: proved by k-induction or PDR, bounded with its depth, or the steps at which
the covers were reached. The target fails if any proof fails, ends in an error or a time-out, is
left undecided, or leaves a cover unreached, and if any twin fails. The time of each task is given
under Results.

Results
-------

A depth counts solver steps from reset. The asynchronous FIFO runs with both clocks free, so its
24 steps hold about a dozen edges of each clock.

.. list-table::
   :header-rows: 1
   :widths: 22 16 20 12 30

   * - Property
     - Unit
     - Method
     - Result
     - Task
   * - Order, no loss, no duplicate, flags match occupancy
     - ``stg_fifo`` (depths 1, 3, 4)
     - prove (PDR)
     - pass
     - ``fifo_depth1``, ``fifo_depth3``, ``fifo_depth4``
   * - Gray pointers move one bit an edge, each side's view of the other pointer is never ahead,
       no overflow, no underflow, order
     - ``stg_afifo`` (4 entries)
     - bmc, depth 24
     - pass
     - ``afifo``
   * - Guard band: every word of a granted BE frame and its gap comes before the word of any
       pending TT frame
     - ``stg_bg_engine`` (1 slot)
     - prove (k-induction)
     - pass
     - ``guard``
   * - Staging integrity: every line read once in place and order, records in push order,
       pushed = launched + flushed + held, no line of a flushed frame on the wire, head primed
       within 12 cycles
     - ``stg_stage_buf`` (8 lines)
     - bmc, depth 20
     - pass
     - ``stage_integrity``
   * - Staging reach: a flushed frame, a flushed line dropped from the prefetch and one skipped
       (step 11), a frame through the buffer (step 19), a frame through after a flush (step 27)
     - ``stg_stage_buf`` (8 lines)
     - cover, depth 28
     - pass
     - ``stage_reach``
   * - Swap boundary: requests follow the reference walk, none expected is missing
     - ``stg_cal_engine`` (2 entries)
     - bmc, depth 15
     - pass
     - ``swap_expected``, ``swap_order``
   * - Swap boundary: no old request at or after S, the first new request at or after S
     - ``stg_cal_engine`` (2 entries)
     - bmc, depth 15
     - pass
     - ``swap_old``, ``swap_new``
   * - Swap instant equals the first boundary at or after the change time, a due request appears
       within 16 cycles
     - ``stg_cal_engine`` (2 entries)
     - bmc, depth 15
     - pass
     - ``swap_bound``
   * - All six swap properties above, under the fixed stimulus of the cover
     - ``stg_cal_engine`` (2 entries)
     - bmc, depth 24
     - pass
     - ``swap_pair``
   * - Swap reach: the first request of a calendar (step 13) and a swap between two running
       calendars (step 23), under the fixed stimulus
     - ``stg_cal_engine`` (2 entries)
     - cover, depth 24
     - pass
     - ``swap_reach``

The times below were measured by ``make formal JOBS=2`` on six cores of an eight-core machine
that other jobs shared, with a load average of 4 to 10. The target took 17 minutes and 33.5 minutes
of processor time, which is over the 10 minutes that CI aims at. Each simulation twin took a
second or less. ``swap_expected`` and ``swap_order`` take almost half of the processor time. In a
run before the latest changes to the calendar engine and to the swap harness they took 92 and
57 s. With the engine as it was before its latest change, step 13 of ``swap_expected`` alone took
more than a minute, so the increase lies in the harness, but its cause has not been found.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Task
     - Time (s)
   * - ``afifo``
     - 8
   * - ``fifo_depth1``
     - 1
   * - ``fifo_depth3``
     - 1
   * - ``fifo_depth4``
     - 4
   * - ``guard``
     - 262
   * - ``stage_integrity``
     - 152
   * - ``stage_reach``
     - 147
   * - ``swap_expected``
     - 537
   * - ``swap_order``
     - 397
   * - ``swap_old``
     - 65
   * - ``swap_new``
     - 166
   * - ``swap_bound``
     - 30
   * - ``swap_pair``
     - 77
   * - ``swap_reach``
     - 110

The simulation twins pass. The staging twin follows about 400 frames to the wire and 280 flushed
frames. It first failed on the buffer's own checker ``only_flushed_lines_skipped``, which lost a
flush mark when a flushed frame reused the place of a line dropped from the prefetch in the same
cycle. The checker was fixed, and the buffer itself had skipped that line correctly.

Harnesses
---------

Every harness starts from reset. The tables below say which neighbour each harness replaces by a
stand-in and what the stand-in hides, that is, what the proof cannot see and which other check
covers it.

Library FIFOs
~~~~~~~~~~~~~

The ``stg_fifo`` harness keeps its own occupancy count and follows one item, picked at its push,
to its pop. The item must still be inside the FIFO, and it must leave with its data after exactly
the items that were ahead of it. A flush drops it. Because the pick is free, the proof covers
every item.

The ``stg_afifo`` harness uses the same follower across the two clocks and a checker bound into
the FIFO that reads its binary and gray pointers. Both resets are asserted together at the start
and not again.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Stand-in
     - Hidden from the proof
   * - Producer and consumer with free valid and ready (both FIFOs)
     - Nothing of the FIFO. The protocols of real neighbours are checked in their own harnesses
       and unit tests.
   * - Synchronizer flops without metastability (``stg_afifo``)
     - A pointer bit that settles a cycle late or early. The gray code makes this safe by
       construction, and it is not checked by any proof.
   * - One reset of both sides at the start (``stg_afifo``)
     - Reset of one side in mid-traffic, which the unit tests of the library FIFOs drive.

Staging buffer
~~~~~~~~~~~~~~

The lane model builds one frame at a time as the lanes do: it reserves the frame's lines, writes
every reserved line exactly once in any order, and pushes the record after the last line. Frame
lengths run from 60 bytes to a full buffer. The egress model starts a primed head once the
previous frame has sent its words, and flushes the head, primed or not, in any cycle in which it
does not start it.

One line, picked when it is written, is followed to the wire, where its two words must appear at
its place in its frame and nowhere else in it, and its frame must start with the record that was
pushed for it after exactly the frames ahead of it. A followed frame that is flushed instead must
leave the head as that record, and neither word of its line may reach the wire until its place is
written again. Only the picked line carries data and the others are written as zero. The buffer
never looks at line data, so one followed nonzero line stands for every value, and the proof fixes
its two halves to 1 and 2. The harness also counts records pushed, launched and flushed, and the
difference must equal the records that the buffer holds in its push queue, record memory, read
stage and head.

The harness also states invariants of the buffer, written as the strengthening for a proof by
induction. They relate the free count to the two pointers, and the readable lines and the lines in
flight to the rest of the active frame, the lines still to drop and the frames of the queued
records. The queued records form a chain of frames that ends where the lane reserves, the
streaming counters agree with the egress model, and every place still to be streamed holds the
line it was written with. The followed line is found by its distance from the prefetch head,
because its place can already hold a line of a later frame. The invariants hold in the simulation
twin. The proof tasks leave them out, because k-induction with them does not close (see Limits)
and with them the bounded run on a loaded machine took 135 s to reach step 13, where the run
without them takes 150 to 200 s for all 20 steps.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Stand-in
     - Hidden from the proof
   * - Lane model, one frame at a time
     - Frames of the TT and BE lanes interleaved at the reservation port and line writes in two
       successive cycles to one bank beyond the write queue's four entries. The unit test of
       ``stg_stage`` drives TT and BE frames together.
   * - Egress model with a free start and a free flush
     - The launch decision of ``stg_stage`` (due time, the MAC's start window, the epoch compare
       that marks a record old), the flush event queue, the rewind queue and the step sequence
       end. These are checked by the stage unit test and the top-level step tests. The free
       flush is a superset of what the sequencer does, so the buffer is shown safe for any choice
       of flushed records.
   * - Behavioural model of the RAM wrapper
     - The memory macro behind the wrapper, which the library RAM tests run in both memory
       builds.

Guard band
~~~~~~~~~~

The harness drives the time base as exact time in sixteenths of a nanosecond, with any increment
from 2 ns to the bound of 41/16 ns a word, and gives the engine the word time rounded up to a
whole nanosecond. A time step moves the exact time by a free amount in any word. One TT frame at a
free time stands for every TT frame. Until its word comes, the first present of the four next-TT
inputs is at or below its time, and with none present the frame lies past the lookahead. A step
flushes the tracked frame, and the next one lies at least a lookahead after the event word.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Stand-in
     - Hidden from the proof
   * - Free next-TT bounds that stay at or below the tracked frame
     - Whether ``stg_cal``, ``stg_strm``, the lane and ``stg_stage`` report correct lower bounds.
       The top-level tests check every TT launch against its scheduled word, which fails if a
       bound is too high.
   * - Launch decision as in the sequencer (no BE start over a due TT frame, only on a free wire)
     - The sequencer's own pipeline, checked by the stage unit test.
   * - MAC gap at its worst case (12 bytes and a deficit of up to 7, to a whole word)
     - The actual deficit idle count, which can only be smaller, so the bound holds. Background
       fill below the best possible is listed in the known issues.
   * - Times inside two seconds
     - The carry into the seconds field beyond the first second boundary.

Calendar swap
~~~~~~~~~~~~~

The harness drives ``stg_cal_engine`` directly. The host model writes the administrative bank
only while no commit is pending, never in the cycle of a commit, and commits with a change time
at or past the lookahead limit, a cycle time from 1,000 to 8,191 ns, and entries sorted by offset
with every offset below 4,096 ns. A reference walk, fed from the harness copy of both banks,
predicts every request: it steps through the valid entries of the calendar in force, moves to the
armed calendar at its swap instant S once the next old entry is at or after S, and is compared
with each request taken from the engine.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Stand-in
     - Hidden from the proof
   * - Anchor unit replaced by a model that returns S as the specification defines it, the first
       boundary at or after the change time, three cycles after its start, for change times
       within eight cycles of the new base
     - The anchor's own arithmetic (the seconds difference, the multiply by 10^9, the remainder
       loop and the normalization), its latency, which is three cycles for a base at or after
       the change time and about 100 otherwise, change times many cycles after the base, and a
       step's re-anchor waiting behind a commit for the one anchor unit.
       The anchor arithmetic is checked by the anchor unit test against an independent model,
       and the latency by the simulation twin, which uses the real anchor unit.
   * - Time base inside second zero with any increment up to 4,095 ns a word
     - Second rollover of the walk and of the swap instant.
   * - No time step (``step`` and ``rewind_done`` held low)
     - The re-anchor after a step, the switch of an armed calendar in the event word, and the
       commit that completes only after the re-anchor. The top-level step tests cover these.
   * - A new commit only after the reference walk has reached the previous swap
     - A commit overtaking a pending swap, which the host interface refuses.

The ``swap_pair`` and ``swap_reach`` tasks add assumptions to those of the five general tasks
(``swap_expected`` to ``swap_bound``), so each of their traces is also a trace of the general
proofs. They keep reset released after the first
cycle, the request stage ready and the banks unwritten, and fix one stimulus: a start time of
1,000 ns, an increment of 700 ns a word, offsets 0 and 100 ns in both banks, and commits of two
entries with a cycle time of 8,191 ns, the change time at the lookahead limit and the base at the
change time. The commit cycles and the stream numbers stay free. Under this stimulus the cover
reaches the first request of a calendar at step 13 and a swap between two running calendars at
step 23, and ``swap_pair`` checks all six properties to depth 24, so its traces hold that swap. The
general tasks leave the stimulus free and run to depth 15.

The simulation twin uses the real anchor unit and runs 100,000 cycles with about 300 swaps.

Mutant equivalence proofs
-------------------------

A mutant of the mutant table that no test can kill is recorded as equivalent only with a proof in
``dv/mutants/equivalence/``, named after its row. ``make mutants`` applies the row to a copy of
``rtl/`` and runs the proof again, and a proof that does not pass fails the target.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Row
     - Proof
     - Reason
   * - 7, 8
     - SymbiYosys k-induction on a miter of the anchor unit and its mutant, from reset
       (``miter_anchor.sv``)
     - The part counter counts 0, 3, 2 instead of 0, 1, 2 in one state, and only part 2 is read.
       The induction is strengthened by the equality of every other register, so it closes at
       depth 3. The two copies agree only from reset, which is why a sequential equivalence tool
       that starts registers free does not prove it.
   * - 13
     - eqy on ``stg_host_core``
     - The two port offsets differ by 512, which is 16 after the shift by five, and the port
       number keeps two bits.
   * - 26
     - eqy on the payload step fold at its only call site (``site_steps_mod.sv``)
     - Step counts are whole bytes, so the first fold is at most 254 and the second never
       carries. The proof checks first that the design still calls the fold only there, with the
       same argument.

Limits
------

The staging proof is bounded. PDR ran on the staging harness for 20 minutes without converging.
k-induction with the buffer invariants fails at depths 3 and 6 on a state in which the buffer is
full, the lane holds five reserved lines and the active frame has five lines left with two in
flight, so that the lane's writes hold back the reads of one bank until the prefetch runs empty.
That state is not reachable, because the lane can reserve that much space only after the prefetch
has filled, but the invariant that says so, a relation between the prefetch fill, the free count
and the lane's unwritten lines, has not been written. At depth 10 the induction had not finished
after 12 minutes and was stopped. The bound was not raised, because steps past 20 took from two to
more than ten minutes each, which ``make formal`` has no room for. At depth 20 the staging proof
holds a frame from its reservation to its last word on the wire, and flushes whose lines are
dropped from the prefetch or skipped, but not a frame that is launched after a flush and reaches
the wire, which first happens at step 27. That case, and ordering between two frames on the wire,
are checked by the simulation twin only.

The general swap tasks are bounded at depth 15. Run by k-induction at depth 24, the swap harness
fails ``request_in_order`` from a state that the bounded run from reset does not reach. Closing it
needs invariants that tie each entry of the five pipeline stages and the four request queue
places to a position of the reference walk, and these have not been written. PDR on a copy of the
harness with narrower inputs (a lookahead of 1,000 ns and cycle times up to 2,047 ns) gave no
answer in 10 minutes.

The shortest swap between two running calendars that was found takes 23 steps from reset. Both
commits pass through the anchor unit, the second commit waits until the first is done, and the
first new request needs six cycles through the entry pipeline and the request queue. The first
calendar is done only after the time base passes its swap instant, and the second change time lies
a lookahead past the time base, so the old walk covers more than 4,000 ns before it reaches the
second swap instant. With a longer cycle time the old walk gets there after the entries of a single
cycle, which is why the harness allows cycle times up to 8,191 ns. With every stimulus free, the
bounded check of all swap properties in one task did not finish step 13 in two minutes, and in the
narrower copy with the start time and the increment fixed, step 13 still took a minute. Only under
the fixed stimulus of ``swap_pair`` does depth 24 take about a minute, so a swap between two
running calendars is proved for that stimulus only. Other swaps between two calendars are checked
by the simulation twin. An engine changed to stop holding old entries at or after S passed the
general tasks in an earlier run, and fails ``swap_pair`` on ``request_in_order`` as well as the
simulation twin. Time steps, second rollover and reset in mid-traffic are outside the staging and
swap harnesses.

No proof bounds the step sequence of ``stg_stage``. Its bound of 2,000 core cycles is checked by
an assertion in simulation only. A harness for it needs the whole ``stg_stage`` with its
512-entry rewind queue, and bounds on how long the stream unit and the lanes hold their old flags,
and it has not been written.
