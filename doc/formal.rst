Seim-TG formal properties
=========================

SymbiYosys checks the properties that simulation misses most easily: ordering, nothing lost or
duplicated, the calendar swap boundary and the guard band. Each proof folder under ``formal/``
holds a small harness that instantiates one unit at a small configuration, models its neighbours
as the interface specification describes them, and states the properties. A property is proved
when the engine closes it for every depth, and bounded otherwise, to the depth given in the table.
Each property is written twice in its harness: once as an immediate assertion, which the proof
uses, and once as a concurrent SVA assertion. The concurrent form runs in simulation, in a
testbench of the same folder that drives the harness with random stimulus inside the same
assumptions.

``make formal`` runs ``formal/run.sh``, which writes every proof and its log to ``build/formal/``
and then runs the simulation twins. It fails if any proof fails, ends in an error, or is left
undecided, and if any twin fails.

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
     - prove (k-induction, depth 5)
     - pass
     - ``guard``
   * - Staging integrity: every line read once in place and order, records in push order, none
       lost or duplicated, head primed within 12 cycles
     - ``stg_stage_buf`` (8 lines)
     - bmc, depth 17
     - pass
     - ``stage``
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

Harnesses
---------

Library FIFOs
~~~~~~~~~~~~~

The ``stg_fifo`` harness keeps its own occupancy count and follows one item, picked at its push,
to its pop. The item must still be inside the FIFO, and it must leave with its data after exactly
the items that were ahead of it. A flush drops it. Because the pick is free, the proof covers
every item.

The ``stg_afifo`` harness uses the same follower across the two clocks and a checker bound into
the FIFO that reads its binary and gray pointers. Both resets are asserted together at the start
and not again, and the synchronizers are modelled without metastability. Resets in mid-traffic are
left to the unit tests.

Staging buffer
~~~~~~~~~~~~~~

The lane model builds one frame at a time as the lanes do: it reserves the frame's lines, writes
every reserved line exactly once in any order, and pushes the record after the last line. Frame
lengths run from 60 bytes to a full buffer. The egress model starts a primed head once the
previous frame has sent its words. One line, picked when it is written, is followed to the wire,
where its two words must appear at its place in its frame, and its frame must start with the
record that was pushed for it after exactly the frames ahead of it. Only the picked line carries
data and the others are written as zero. The buffer never looks at line data, so one followed
nonzero line stands for every value.

At depth 17 the followed frame reaches the wire with both words of its line, but a second frame
queued behind it does not, so ordering between frames is checked by the simulation twin only. An
unbounded proof was tried with PDR and did not converge in five minutes. The simulation twin runs
40,000 cycles and follows about 700 frames.

Guard band
~~~~~~~~~~

The harness drives the time base as exact time in sixteenths of a nanosecond, with any increment
from 2 ns to the bound of 41/16 ns a word, and gives the engine the word time rounded up to a
whole nanosecond. One TT frame at a free time stands for every TT frame. Until its word comes, the
first present of the four next-TT inputs is at or below its time, and with none present the frame
lies past the lookahead. The stage decision is modelled as in the sequencer (no BE start over a
due TT frame, and only on a free wire), and the MAC gap rule is abstracted to its worst case: a BE
frame takes its preamble word, its bytes, and 12 gap bytes plus a deficit of up to 7, rounded up
to a whole word. Times stay inside one second in the proof, so the carry into seconds is not
covered.

Calendar swap
~~~~~~~~~~~~~

The harness drives ``stg_cal_engine`` directly. The host model writes the administrative bank
only while no commit is pending, never in the cycle of a commit, and commits with a change time
at or past the lookahead limit, a cycle time from 1,000 to 2,047 ns, and entries sorted by offset
with every offset below 4,096 ns. A reference walk, fed from the harness copy of both banks,
predicts every request: it steps through the valid entries of the calendar in force, moves to the
armed calendar at its swap instant S once the next old entry is at or after S, and is compared
with each request taken from the engine.

The anchor unit is replaced by a stand-in that returns the first boundary at or after the change
time four cycles after its start. The stand-in and the reference compute S only for change times
within eight cycles of the new base, and all times stay inside second zero. Time steps are not
driven, and a new commit waits until the reference walk has reached the previous swap. The
simulation twin uses the real anchor unit and runs 60,000 cycles with about 190 swaps.

Limits
------

The swap proofs reach the first request after the first swap and a second commit, but not the
requests of a second calendar. Deeper runs slow down sharply from the first request on, so the
swap boundary between two running calendars is checked by the simulation twin only. An engine
changed to stop holding old entries at or after S passed the bounded proofs and failed the
simulation twin. Time steps, second rollover and reset in mid-traffic are outside every harness.
