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

Each property is written in its harness as an immediate assertion, which the proof uses, and
again as a concurrent SVA assertion. Both forms run in simulation, in a testbench of the same folder
that drives the harness with random stimulus inside the same assumptions. The proof reads the
immediate forms only, and the concurrent forms are left out of it, because its SystemVerilog
reader rejects the property implications that most of them use. Some concurrent
assertions join several immediate ones, for example the queue invariants of the record queue
harness. Two are stronger than their immediate form. The concurrent ``swap_instant`` checks the
swap instant against its definition in every cycle of the armed phase, and the concurrent
``busy_bounded`` checks that the wire is busy for fewer successive words than the longest frame
and its gap take, where the immediate form checks only the value of the busy count.

``make formal`` runs ``formal/run.sh``, which runs ``JOBS`` proofs and simulation twins at once, or
under ``make ci`` as many as the jobs shared by all steps allow, with the slowest proofs first. It
writes every log to ``build/formal/`` and prints one line for each proof task and twin. A proof line
names the method: proved by k-induction or PDR, bounded with its depth, or the steps at which the
covers were reached. The line of a proof task is followed by the assertions that the task holds, as
named in the solver's model. The target fails if any proof fails, ends in an error or a time-out, is
left undecided, or leaves a cover unreached, and if any twin fails. The time of each task is given
under Results.

Results
-------

Every task and simulation twin below passed in ``make formal`` as a step of the ``.ci/run`` of
commit f75db41 on two pinned cores (821 s of wall time beside the other steps). ``guard`` took
158 s, ``drop_integrity`` 68 s and ``drop_reach`` 20 s there. The times of the
table were taken in the run of commit 07a2c6d, except where a row says otherwise. A depth counts
solver steps from reset. The asynchronous FIFO runs with both clocks free, so its 40 steps hold
about twenty edges of each clock.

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
   * - Gray pointers move one bit an edge outside a clear and trail their binary pointers by at
       most one, each side's view of the other pointer is never ahead, no overflow, no underflow,
       order, transfers only while up
     - ``stg_afifo`` (4 entries)
     - bmc, depth 40
     - pass
     - ``afifo``
   * - Guard band: every word of a granted BE frame and its gap comes before the word of any
       pending TT frame, no background flush starts from a granted head or around a step's event
       word, no grant or request is made while a flush runs, and a flush ends only with the lane
       idle, the stage quiet and no request outstanding
     - ``stg_bg_engine`` (1 slot)
     - prove (k-induction)
     - pass
     - ``guard``
   * - Background flush: a flushed BE head never reaches the wire, gives exactly one flush event
       with its length and sequence row, which enters the rewind queue, is flushed only while the
       port's flush runs, never with a start or another flush, no BE frame starts during a flush,
       a quiet stage holds no BE record, event or rewind, and every flush of the three kinds
       gives one event
     - ``stg_stage`` (8 lines a buffer, rewind queue of 4)
     - bmc, depth 24
     - pass
     - ``drop_integrity``
   * - Background flush reach: a watched head flushed and its event sent, a start after a flush,
       a flush waiting behind a time-triggered flush and behind a lane discard, and the end of a
       flush
     - ``stg_stage`` (8 lines a buffer)
     - cover, depth 32
     - pass
     - ``drop_reach``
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
   * - Swap boundary: requests follow the reference walk (``request_in_order``), none expected is
       missing (``request_expected``), no old request at or after S (``old_before_swap``), the
       first new request at or after S (``new_from_swap``), the swap instant equals the first
       boundary at or after the change time (``swap_instant``), a due request appears within
       16 cycles (``request_in_time``)
     - ``stg_cal_engine`` (2 entries)
     - bmc, depth 15
     - pass
     - ``swap_all``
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
   * - Receive record queues: no queue overflows or holds two records, no head waits more than
       8 cycles, every record picked is issued in the next slot and written three cycles later,
       a followed record is issued exactly once, intact and at most 9 cycles after it arrives,
       records of one bank are issued in end-word then port order
     - ``stg_rx_stream`` (4 ports, 8 streams)
     - prove (k-induction, depth 10)
     - pass
     - ``rxq_queue``
   * - Receive queue reach: four records at once and four records for one bank in one cycle (step
       1), a host read in a free slot (step 2)
       and in the slot after a record (step 4), four records of one bank in four cycles of one
       window (step 4), a pair on one bank in one cycle and in two (step 5), a record issued
       after the longest wait (step 10)
     - ``stg_rx_stream`` (4 ports, 8 streams)
     - cover, depth 24
     - pass
     - ``rxq_reach``
   * - Replay buffer: rows reserved and not yet freed never exceed the buffer
       (``space_never_exceeded``), every beat taken is written once, in the next cycle and into
       the buffer of its ID only (``beat_written_once``), at the row after the previous beat of
       its ID and with its data (``beat_in_place``), and a followed beat keeps its row until the
       line reader frees it (``tracked_beat_intact``, ``tracked_row_kept``,
       ``tracked_row_written``)
     - ``stg_replay`` (2 ports, 8 rows, bursts of 4)
     - bmc, depth 20
     - pass
     - ``replay_buffer``
   * - Replay reach: a row at the end of a loop (step 11), a full buffer (step 11), a followed
       beat freed (step 12), bursts outstanding on both IDs, beats of one ID between beats of the
       other, and a burst that completes before an older burst of the other ID (step 16), both
       buffers full (step 17), a beat in the row after the buffer's last (step 19)
     - ``stg_replay`` (2 ports, 8 rows, bursts of 4)
     - cover, depth 20
     - pass
     - ``replay_reach``

The library FIFO tasks use the abc engines (PDR for ``stg_fifo``, bmc3 for ``stg_afifo``), the
replay tasks use smtbmc with yices, and every other task uses smtbmc with bitwuzla. The bounded
staging and swap-pair tasks and the staging, swap and record queue cover tasks model memories as
registers (``--nomem``) instead of solver arrays, which is the same model and solved two to three
times faster, and the cover tasks write each trace's waveform by replaying it in Yosys (``vcd_sim``)
instead of reading every signal back from the solver, which had taken most of their time. The guard
proof runs bitwuzla without its abstraction of wide multipliers, which saved about a tenth.
``swap_all`` and the record queue proof keep solver arrays, because registers were not faster there.
The replay tasks use yices, which reached the bounded steps of that harness faster than bitwuzla
when both ran side by side.

The times below were measured by ``make formal`` in one ``.ci/run`` on two pinned cores (commit
01910b7), where the step shared the two jobs with the coverage step and took 1,068 seconds of wall
time. Each simulation twin took a second or less. The swap harness and the calendar engine it
holds have changed since that run, as has the asynchronous FIFO, and the times of single tasks
were not recorded again, except that the ``afifo`` task at depth 40 took 34 s when run alone. In the
two-core ``.ci/run`` of commit 50e8c16 the whole ``make formal`` step, replay tasks included, took
1,401 s of wall time beside the other steps.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Task
     - Wall time (s)
   * - ``afifo``
     - 12
   * - ``fifo_depth1``
     - 0
   * - ``fifo_depth3``
     - 2
   * - ``fifo_depth4``
     - 4
   * - ``guard``
     - 335
   * - ``rxq_queue``
     - 79
   * - ``rxq_reach``
     - 10
   * - ``stage_integrity``
     - 96
   * - ``stage_reach``
     - 21
   * - ``swap_all``
     - 441
   * - ``swap_pair``
     - 36
   * - ``swap_reach``
     - 27

The replay tasks were added after that run (commit e9304d6), and their times were recorded with
commit 327a028. Each was run alone by ``formal/run.sh``, the script of ``make formal``, on the
same two pinned cores while other work kept both of them busy, so their wall times are long and
their processor times are the figures to compare. ``replay_buffer`` took 361 s of processor time
(2,228 s wall) and ``replay_reach`` 22 s (232 s wall). The replay twin took 5 s.

The concurrent forms of ``swap_instant`` and ``busy_bounded`` were added with commits c03fe86 and
5dcd575. They are left out of the proof, and the proof models of the swap and guard band harnesses
read with them are the same as before. Afterwards the two twins, ``swap_pair``, ``swap_reach`` and
``guard`` were run again alone by ``formal/run.sh`` on three pinned cores shared with other work,
and all passed. ``guard`` took 429 s of processor time (1,124 s wall), ``swap_pair`` 71 s of wall
time and ``swap_reach`` 51 s. ``swap_all`` was not run again.

The staging twin follows about 400 frames to the wire and 280 flushed frames. It first failed on the
buffer's own checker ``only_flushed_lines_skipped``, which lost a flush mark when a flushed frame
reused the place of a line dropped from the prefetch in the same cycle. The checker was fixed, and
the buffer itself had skipped that line correctly.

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
the FIFO that reads its binary and gray pointers and the states of its two sides. Both resets are
asserted together at the start and not again, so the write side's down time, which only guards
against a read state that answers an older offer, is one cycle there. The handshake between the
two sides first lets an item through at step 28, so the depth of 40 leaves twelve steps of
transfers.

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

The lane model builds one frame at a time as the lanes do. It reserves the frame's lines, writes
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
predicts every request. It steps through the valid entries of the calendar in force, moves to the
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

The ``swap_pair`` and ``swap_reach`` tasks add assumptions to those of the general task
(``swap_all``), so each of their traces is also a trace of the general proofs. They keep reset
released after the first cycle, the request stage ready and the banks unwritten, and fix one
stimulus: a start time of 1,000 ns, an increment of 700 ns a word, offsets 0 and 100 ns in both
banks, and commits of two entries with a cycle time of 8,191 ns, the change time at the lookahead
limit and the base at the change time. The commit cycles and the stream numbers stay free. Under
this stimulus the cover reaches the first request of a calendar at step 13 and a swap between two
running calendars at step 23, and ``swap_pair`` checks all six properties to depth 24, so its traces
hold that swap. The general task leaves the stimulus free and runs to depth 15.

The simulation twin uses the real anchor unit and runs 100,000 cycles with about 300 swaps.

Receive record queues
~~~~~~~~~~~~~~~~~~~~~

The harness instantiates the whole ``stg_rx_stream`` with 4 ports and 8 streams, so each bank has
four rows, and reads the port queues, the arbiter and the issue register of each bank through
hierarchical names. The RAM wrapper keeps the row memories in flops at this size. The row
memories, the row update and the register answers feed none of the properties and are removed from
the proof model, which keeps the operation registers and the row flags.

Each port sends a record in any cycle in which its previous record is at least 9 cycles old,
with any stream number below 8, and several ports can send in one cycle. Reset is asserted in the
first cycle only. The host reads one figure of any stream at a time, and a new read waits until
the previous one has been answered. Snapshots and clears are not written, because they act on
the row flags only and never on the queues or the arbiter.

Two records are followed, each marked by a sequence number that no other record carries. The
first is marked only while neither is in flight, and the second after the first or in the same
cycle on a higher port, so the first always comes first in end-word then port order. A mark can
fall on any record of any port in any cycle, so the two stand for every pair of records. A
followed record must be issued, as a record and not as a host read, exactly once, with its
fields unchanged, in the bank of its stream parity and at most 9 cycles after it arrives. It is
thus picked at most 8 cycles after it arrives and issued at most 20 cycles after its frame's end
word. When both
are in the same bank, the second must not be issued while the first still waits. Every pick of
a bank must be followed by an issue in the next cycle and by a write to the live memory three
cycles after that, and no queue may be offered a record while full.

The queues and the arbiter never look at a record's fields other than its stream, so the proof
gives the other fields values only in the two followed records and sets them to zero elsewhere.

The induction is strengthened by these invariants, each also an assertion:

* the write and read pointers of every queue agree with its count;
* a port has at most one record queued in both banks together, and that record's age equals
  the cycles since the port's last record plus one;
* an issue register holds an operation only in its bank's slot;
* a followed record in flight is found in exactly one place, at the head of its port's queue in
  its bank with its age equal to the cycles it has waited, or in the issue register of its bank,
  and a record that is not in flight is found nowhere;
* when both followed records are in flight, the first has waited longer, or as long on a lower
  port.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Stand-in
     - Hidden from the proof
   * - Record inputs at the shortest spacing of the receive ports, with any stream and port
     - Whether ``stg_rx_port`` keeps 9 cycles between records and the record latency of 11
       cycles. An assertion in ``stg_rx_stream`` checks the spacing in every simulation.
   * - Host reads of stream figures only, one at a time
     - Snapshots, clears, the shared registers and the answer data. The row pipeline and its
       forwarding are checked by the unit testbench of ``stg_rx_stream``, which also reads under
       full traffic.
   * - Reset at the start only
     - A reset in mid-traffic, which the unit testbench drives.

The simulation twin drives the same harness for 40,000 cycles in phases of full rate on one
bank, full rate on both banks and light random load, with random stream numbers and host reads.
It follows about 2,400 first and 1,100 second records, 600 pairs of them on one bank, and takes
a free slot for about 3,300 host reads. In the twin the input constraints are checked by
concurrent assertions at each clock edge instead of being assumed.

Capture replay buffer
~~~~~~~~~~~~~~~~~~~~~

The harness instantiates the whole ``stg_replay`` with two ports, a buffer of 8 rows (512 bytes)
per port and bursts of up to 4 beats, and drives its register window, its AXI4 read channels and
the time-triggered path of both ports. The proof script cuts out each port's parser, emission stage
and line reader before any cells are merged, so every output of theirs that the fetch, the buffer
or the port's state machine reads becomes a free input. The fetch, the buffer with its bank
arbitration, the port's registers and state machine, and the unit's read address arbiter and beat
register stay as written.

The register bus writes any value to any register of the window, with at least one idle cycle
between two requests. The memory model keeps the bursts of each ID in the order they were
accepted. It returns a beat only for an ID with a burst outstanding, in the order of that ID's
bursts, and sets RLAST on the last beat of each burst. ARREADY and RRESP are free, and beats of
the two IDs interleave in any way, so bursts of different IDs complete in any order. The free row
of each port's line reader returns to 0 after the port starts, never moves back and never passes
the port's written row. The simulation twin checks the same rule on the real line reader at every
edge.

The harness counts for each port, since its latest start, the rows asked on the address channel,
the burst waiting there included, and the beats taken on the read channel. Every beat taken must
be written in the next cycle into the buffer of its ID and of no other port, exactly once, at the
row that follows the previous beat of that ID, modulo the buffer, with its data. The rows asked
and not yet freed must never exceed the buffer. One beat, picked when it is taken, is followed
until the line reader frees its row. It must be written with its own data, and its row must not be
written again before it is freed. The pick is free, so the proof covers every beat. The write path
never looks at beat data, so the proof drives bit 0 of ``RDATA``, which is 1 on the followed beat
and 0 on every other, and holds the other bits at zero.

The harness also asserts these invariants, which were written to strengthen an induction (see
Limits) and hold in the bounded proof and in the twin:

* the fetch's reservation counter equals the rows asked, and its written counter plus a beat in
  the write register equals the beats taken;
* the beats owed by the memory model equal the beats of its outstanding bursts less those already
  returned, every burst has 1 to 4 beats and no ID has more than 8 bursts outstanding;
* a port whose replay is not armed, running or draining owes no beat and writes none, and its
  fetch has stopped or ended, so a port starts only with its buffer quiet;
* a running fetch has rows left in its loop, no more than the loop holds;
* the read address register holds a burst of at most 4 beats for one of the two ports, and the
  rotating pointer names one of them;
* a followed beat that was written lies below the written row of its port.

The fetch and the buffer count rows modulo 2,048 at every buffer size. The buffer size enters only
the space compare, the row index and the bank split, so 8 rows and bursts of up to 4 reach every
relation between a burst and the space left that 512 rows and bursts of 16 have: a burst that fits
exactly, one that waits for rows to be freed, and bursts cut short by the 1 KB boundary or the end
of a loop. Each beat is routed by comparing its ID with the port number, and every relation that
the properties are about is between two IDs, which two ports give: beats of one ID between beats
of the other, and a burst that completes before an older burst of the other ID. The ID field keeps
its two bits.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Stand-in
     - Hidden from the proof
   * - Parser, emission stage and line reader cut out, with the free row constrained as above
     - Whether the line reader frees only rows of records it has copied, and whether the parser
       and the emission stage read only rows that are written. The twin runs the real units and
       checks the free-row rule, and the replay unit test compares every frame byte with the
       capture.
   * - Emission, error and drain inputs of the port's state machine free
     - Nothing: the state machine sees every sequence of them, real or not.
   * - Register requests with at least one idle cycle between them
     - Nothing. The host keeps one request in flight, so its requests are further apart. Requests
       in consecutive cycles would let an arm be checked against the parameters of the cycle
       before a write, which the host never does.
   * - No time step and no reset after the start
     - A step acts on the parser, the emission stage and the line reader, which are cut out, and
       not on the fetch or the buffer. A reset in mid-traffic gives no defined result by the
       specification.

The simulation twin drives the same harness, with the real parser, emission stage and line reader,
through 40 rounds in which both ports replay captures of 2 to 14 valid records, 1 to 4 loops, from
a memory model that returns the beats of ready IDs in random interleaving. Every other round the
memory is slow, so that both IDs have bursts outstanding, one round in four stops a port early and
one in four returns some beats with ``SLVERR``. In the twin the memory rules and the free-row rule
are checked by concurrent assertions at each clock edge instead of being assumed. It takes
about 3,500 beats, follows about 270 of them to the freeing of their rows, and sees about 70
beats of one ID between beats of the other, 45 bursts that complete before an older burst of the
other ID and 76 first rows after a wrap of the buffer.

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
   * - 49
     - SymbiYosys k-induction of the record queue harness on the mutated copy of
       ``stg_rx_stream``
     - The line only sums the records lost to a full queue. The harness shows on the mutated
       copy, under the input rule of the receive ports, that no queue ever fills, so the line sums
       zeros as the original does.
   * - 53
     - SymbiYosys k-induction on a miter of the emission stage of ``stg_replay`` and its mutant,
       from reset (``miter_replay_emit.sv``)
     - The mutant leaves ``hold_sched`` without a reset. Every output of the two copies agrees,
       except ``anchor_move`` before the register's first load, so ``anchor_move`` is compared
       only while ``anchor_valid`` is high, the only cycle in which the parser reads it. The proof
       checks first that the design still reads ``anchor_move`` at that one place.
   * - 76
     - SymbiYosys k-induction on a miter of ``stg_strm_regs`` and its mutant at the reduced build
       size, from reset (``miter_strm_regs.sv``)
     - The commit age is read only as equal to 2, which the count 0, 3, 2 of the mutant reaches
       in the same cycle as 0, 1, 2.
   * - 84
     - SymbiYosys k-induction on a miter of ``stg_bg_admit`` and its mutant, from reset, with a
       reset allowed at any later step (``miter_bg_admit.sv``)
     - The mutant leaves the queue bound of the window floor without a reset. The bound is
       loaded at every edge out of reset from registers that are reset, and in the cycle after a
       reset the pool is empty, so admission never reads the value it held.
   * - 92
     - SymbiYosys k-induction on the mutated job stage alone, from reset, with a reset allowed at
       any later step, against a reset copy of the flag (``miter_strm_job.sv``)
     - The background flag of the job stage's third stage is read only together with its valid
       bit, which is reset and loaded at the same edges, so its value out of reset is never read.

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

The general swap task is bounded at depth 15. Run by k-induction at depth 24, the swap harness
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

The immediate ``swap_instant`` is checked only while the reference walk holds the commit armed.
The walk takes the new calendar as soon as its next old entry is at or after S, and at once when
no old calendar runs, which often comes before the anchor unit answers. The proof therefore checks
the swap instant of a first calendar only through the requests that follow it
(``request_in_order``). In a copy of the twin that counted the cases, 109 of 304 entries into the
armed phase came while the walk still held the commit armed. The concurrent form is checked in
every cycle of the armed phase, in the twin only.

No proof bounds the step sequence of ``stg_stage``. Its bound of 2,000 core cycles is checked by
an assertion in simulation only. A harness for it needs the whole ``stg_stage`` with its
512-entry rewind queue, and bounds on how long the stream unit and the lanes hold their old flags,
and it has not been written.

The replay buffer proof is bounded at depth 20. Its traces hold a full buffer on both ports, beats
of the two IDs interleaved, a burst that completes before an older one and the first row written
after the buffer wraps (step 19), but not a second pass over the buffer, which the twin makes many
times, or the wrap of the row counters at 2,048 rows, which neither reaches. k-induction with the
invariants listed under the harness was stopped undecided at depths 2, 3 and 4, after at most a
minute of solver time each, and PDR after about 100 s, so whether the invariants close the proof was
not found out. At depth 1 the induction fails on an arm whose parameter check, formed a cycle ahead,
does not match a parameter written in the cycle before. That state is not reachable, because two
requests never come in consecutive cycles.

No queue of the receive analyzer ever holds two records, so no cover reaches a queue with two
entries, and the second entry of each queue is never used. The proof runs at 8 streams only.
Past the bank choice the stream number selects only a row, which the queues and the arbiter never
look at, so the result carries over to the full stream count, but the full configuration was not
run. The proof follows a record to the write register of its bank and no further. Whether the row
update applies it correctly, and a reset in mid-traffic, are checked by the unit testbench of
``stg_rx_stream``.
