Seim-TG architecture
====================

Seim-TG is built as one request path shared by the four ports and four per-port build and launch
paths. Calendar engines and background engines raise frame requests. A request stage checks them
against the stream descriptors, and a job stage turns each surviving request into a frame job
carrying everything its port's lane needs. The lane builds the frame into a staging buffer at twice
line rate, and a launch sequencer starts it on the 25GMII in the word that contains its scheduled
time. The egress patches the launch time into the frame and appends the FCS.

What is seen at the ports and registers is specified in the Seim-TG interface specification. This
document describes how the design meets it.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 14 12 74

   * - Unit
     - Instances
     - Function
   * - ``stg_host``
     - 1
     - AXI4-Lite slave, clock crossing, core-side register bus, commit engine with change-time
       and replay checks, interrupt
   * - ``stg_ptc``
     - 1
     - PTP clock with fractional increment and ppb adjustment, set and step, time-line epoch and
       step marks, event latch, PPS out
       and PPS-in capture
   * - ``stg_cal``
     - 4 engines
     - Calendar banks, lookahead emission, boundary swap, re-anchor after a step, replay request
       mux
   * - ``stg_strm``
     - 1
     - Descriptors and version bits, modifier definitions and lists, sequence and build state,
       request stage and job stage shared by all ports, stream commit
   * - ``stg_bg``
     - 4 engines
     - Background slots with token bucket or random gap, admission of pool jobs, guard band
   * - ``stg_hdr``
     - 1, with 4 lane front ends
     - Template byte and layout memories, template fetch, field placement, length fields,
       signature placeholders, copy of replay frames
   * - ``stg_pay``
     - 4
     - Payload generator at 128 bits a cycle
   * - ``stg_csum``
     - 4
     - IPv4 and UDP checksums, staging writes with the checksum lines written last
   * - ``stg_stage``
     - 4
     - Time-triggered and background staging buffers with record queues, launch sequencer, step
       flush and rewind
   * - ``stg_mac``
     - 4
     - Preamble, deficit idle count, signature patch with the time-line epoch, CRC-32 over 64-bit
       words, 25GMII
   * - ``stg_stat``
     - 1
     - Per-port, replay and per-stream counters with snapshot, transmit timestamp FIFO
   * - ``stg_rx_port``
     - 4
     - 25GMII receive with starts in lanes 0 and 4, frame checks, CRC-32, signature search and
       checks, arrival time and latency, per-port receive counters, stream records
   * - ``stg_rx_stream``
     - 1
     - Record queues, two banks of per-stream rows with a read-modify-write pipeline each,
       sequence, latency and jitter figures, snapshot and clear, receive stream window
   * - ``stg_replay``
     - 1, with 4 port engines
     - AXI4 read master shared by the ports, prefetch buffers, record parser, emission of replay
       requests, loops, stop, errors, step restart, replay register window

``stg_top`` instantiates the units and connects their ports by name. It takes one configuration
struct parameter (``stg_cfg_t``) holding the numbers of ports, streams, entries, templates and
background slots, the staging size, the timestamp FIFO depth, the lookahead, and the replay buffer
size, memory address width and burst length. ``STG_CFG_FULL`` is the full build and
``STG_CFG_REDUCED`` the one-port build used for layout. Both builds carry the capture replay and
its AXI4 read port, the reduced one with its single port.

Data flow
---------

::

   AXI4-Lite ──► stg_host ──► register bus and commits ──► every unit
                    ▲
                    └──── irq, commit done, timestamp level

   stg_ptc ──► TL, TL_next, epoch, pin time, step marks, step ──► every core unit

   stg_cal[p] ── TT request ──┐                       ┌──► stg_stat ◄─── launch, flush,
   stg_bg[p]  ── BE request ──┤                       │        skip and drop events
                              ▼                       │
               stg_strm request stage (1 a cycle)     │
                              │ job FIFO or pool place reserved
                              ▼                       │
               stg_strm job stage (1 per 2 cycles)    │
                              │                       │
                 TT job FIFO[p], BE job pool[p]       │
                              ▼                       │
   lane[p]:  stg_hdr ──► stg_pay ──► stg_csum ──► stg_stage[p] ──► stg_mac[p] ──► 25GMII[p]
                                                  TT and BE buffers
                                                  launch sequencer
                                                        ▲
                          stg_bg[p] guard band ─────────┘

   AXI4 read ──► stg_replay ── replay requests ──► stg_cal[p], in place of the engine's
   (AR, R)          │                              requests while rp_active[p] is high
                    └── buffer lines ──► lane[p] ── rp_taken ──► stg_replay

   25GMII rx[p] ──► stg_rx_port[p] ── record ──► stg_rx_stream ◄── S_SNAPSHOT, R_CLEAR
                         ▲                         (two banks of rows)
                         └── pin time, epoch, step marks from stg_ptc

Clocks and resets
-----------------

The core clock (``clk_core``, 390.625 MHz) runs every unit except the host side of ``stg_host``,
which runs on ``clk_host`` (100 MHz). Each reset is synchronized in ``stg_top`` by
``stg_reset_sync`` and reaches the units as ``rst_n``, asserted asynchronously and released on the
clock.

Three signals cross between the domains:

* register requests and responses, through two ``stg_afifo`` instances of four entries, with up
  to eight accesses held on the host side;
* ``irq``, through ``stg_sync`` into the host domain;
* ``pps_in``, through ``stg_sync`` into the core domain.

Each side of the register crossing is reset by its own domain alone and sees the other domain only
through synchronizers. Each ``stg_afifo`` runs a handshake between its two sides. The read side,
after its reset or when it sees the write side's offer fall, clears its pointer and waits idle. It
runs on an offer seen after that with the write pointer at zero. The write side, after its reset or
when it sees the read side stop, stays down for a fixed number of its cycles, long enough for the
read side to see that and answer, then clears its pointer once it sees the read side idle, offers,
and runs once it sees the read side run with the read pointer at zero. Each side clears its pointer
only while the other does not use it. A side publishes its gray pointer a cycle after the binary
one and only while it runs, so an entry written at the edge of its reset is never shown to the
other side. A reset of either domain takes both FIFOs down on both sides. The host side is up while
both of its FIFO sides are, and the AXI4-Lite slave holds its ready signals low while it is down.
It sees a core reset within three host cycles, then answers every outstanding access with
``SLVERR`` in order and takes no response until the crossing is up again. A response that the core
still owes to a host side that has since been reset is dropped.

The down time is 8 host cycles in the request FIFO and 24 core cycles in the response FIFO. Each
must cover four periods of the reading clock and three of the writing clock. The host clock must
not run below 75 MHz, because the response FIFO's 24 core cycles (61.44 ns) cover four host periods
and three core periods only up to a host period of 13.44 ns.

The longest resynchronization follows a core reset shorter than a host cycle. The request FIFO's
host side can go down as late as the fourth host edge after the release, stays down for nine host
cycles, and sees the core side run on its offer within four more, 17 host cycles in all. After a
host reset the same side leaves its reset synchronizer by the third host edge and is up by the
sixteenth. The response FIFO is up earlier in both cases, and a slower host clock lowers the
counts.

Control state is reset. Memories are not, and every memory whose contents the datapath reads before
the host writes them is qualified by a reset flop per row: the sequence-valid bit, the
build-state-valid bit and the counter-valid bit, 4,096 of each. A row whose bit is clear reads as
its initial value.

Time base
---------

``stg_ptc`` holds the lead time TL, the exact time of the word whose launch is decided in the
current cycle, as seconds, nanoseconds and a 32-bit fraction. The increment is added every cycle.
This add is a one-cycle loop, so the accumulator forms the sum and the sum minus 10^9 in parallel,
selects on the sign of the second, and keeps seconds plus one ready in a register.

The unit exports ``tl`` and ``tl_next`` as registers, each rounded up to a whole nanosecond, so
that the launch decision is one compare and the integer compares used everywhere else agree with
word containment including the fraction. ``pin`` carries ``tl`` and the time-line epoch
``tl_epoch`` delayed by ``LAUNCH_LATENCY`` (4) cycles.

A ppb adjustment becomes a new increment through a pipelined multiply by the constant
47,223,664,829 and a 32-bit arithmetic shift, applied at one word. A set or step is applied at one
word and announced to every unit by a ``step`` pulse carrying a new 8-bit step epoch. Each event
latches its word time and increments the event count.

The time-line epoch is the low four bits of the step epoch, so it advances in the cycle in which
``tl`` first shows the time of a set or step, and ``P_STATUS`` shows it. When a set or step is
loaded, the unit also keeps two word times of the loaded word: the one it would have had without
the load, which is the accumulator's next word, and the loaded one. The pair waits in a staging
register and moves to ``step_mark`` in the cycle in which the loaded word reaches the pins, together
with its epoch in ``pin``. The receive ports judge frames sent before a step and received after it
against these marks. Loads are at least seven cycles apart, so the pair has always moved before the
next one is taken.

Sets, steps and increment changes go through one update engine, which takes a snapshot of the
accumulator when the write is taken and loads the accumulator six cycles later, so the new time is
decided 8 cycles after the write. A step target is the snapshot plus seven increments plus the
signed offset, which is where the accumulator would otherwise have been at the load. The update
engine is busy for those cycles and refuses a second command.

The PPS-in capture uses a two-stage synchronizer and takes the pin time from two words further
back in the delay line, so it records the pin time of the word in which the first stage saw
``pps_in`` high.

Request path
------------

Calendar engines
~~~~~~~~~~~~~~~~

Each engine owns two banks of 8,192 entries (32-bit offset and 12-bit stream). One is operational
and the other administrative, selected by a bank bit. The engine walks the operational bank through
a four-stage pipeline (RAM read, operand, add, normalize) that holds as a whole while its head
waits, and pushes a request {stream, scheduled time, epoch} into a four-entry request FIFO while
the scheduled time is below the lookahead limit. The limit is TL plus the lookahead, registered two
cycles behind TL, so a request reaches the FIFO head two to three cycles after the limit passes its
time. The engine emits at most one entry a cycle. The next cycle start is formed two stages behind
the current one, so the last entry of a cycle waits until it is ready and a calendar cycle takes at
least three cycles. A skipped entry travels down the pipeline with the next cycle start as its time
and raises ``skip_evt`` when that time comes within the limit.

The engine exports ``cal_next`` to the guard band. It is the FIFO head when there is one, and
otherwise a registered lower bound for the engine's next request. During a commit the bound is held
at C or S, and during a re-anchor at the re-anchor point A. Host accesses to the administrative bank
are answered exactly three cycles after the request.

Finding the swap instant and re-anchoring need a remainder by the cycle time. One anchor unit per
engine, shared by commits and steps, computes the first boundary at or after a point. It forms the
difference over both time fields with a signed nanosecond part, multiplies the seconds by 10^9 as
(dsec x 5^9) << 9 with nine shift-and-add steps of three cycles each on a 26-bit adder, and runs
the restoring remainder from the top nine bits down, because no cycle time is below 1,000 ns. A
result takes 105 cycles from the start, counted to the edge that raises done, or at most 4 when the
point is not after the base. A step that needs the unit while a commit is using it waits.

While the remainder is pending after a commit, the engine holds old entries at or after the change
time C. Once S is known it emits old entries below S, and the first old entry at or after S, or an
idle or empty old calendar, switches the banks. The old bank and parameters stay locked until TL
has passed S, so a step before that point can restore the old calendar with the swap still
pending. ``C_STATE`` shows these phases (0 idle, 1 anchoring, 2 armed, 3 swapped and waiting for
done).

At a step the engine empties its request FIFO and pipeline, takes the new epoch and waits for
``rewind_done`` from the staging unit of its port. In that word it takes the re-anchor point
A = TL + lookahead. If the swap has happened but the commit is not done, the old bank and
parameters are restored first. When a pending S is at or before A, the new calendar starts at its
first boundary at or after A, and otherwise the operational calendar re-anchors at its first
boundary at or after A. A step during the wait restarts it, and a ``rewind_done`` in the word of a
step is ignored. Until A is known ``cal_next`` reports TL plus the lookahead, a lower bound of any
frame the port can still send.

The bank switch and ``C_STATE`` follow the walk, but ``C_OPER_*`` keep the old calendar until
TL plus the lookahead passes the first old entry at or after S, as the interface specification
states. A swap made when the walk restarts after a step keeps the old calendar in view, and the
commit pending, until the anchor unit has placed the walk, so both change in the word emission
restarts.

``stg_cal_engine`` joins three modules by name. ``stg_cal_walk`` holds the walk position, the entry
pipeline, the head decisions, the lower bound and the request FIFO. ``stg_cal_swap`` holds the
commit, swap and re-anchor control with the anchor unit and the operational view that the host
reads. ``stg_cal_bank`` holds the two banks and the host port. The time sums and the split time
compares that they share are functions of ``stg_cal_pkg``.

While ``rp_active`` of a port is high, ``stg_cal`` passes the port's replay requests and replay
next time to ``tt_req`` and ``cal_next`` in place of the engine's, and routes ``tt_req_ready`` to
the replay. The mux is one level of logic behind registered sources on both sides. A replay is
armed only on a port whose calendar is empty, and it ends only when it has nothing left to emit,
so neither source holds a request when ``rp_active`` changes. Assertions check both conditions.
Calendar requests carry the replay bit and fields at zero. ``cal_oper_nonzero`` and
``cal_admin_nonzero`` tell the replay unit and the host whether ``C_OPER_COUNT`` and
``C_ADMIN_COUNT`` of a port are nonzero.

Request stage
~~~~~~~~~~~~~

The request stage takes one request a cycle from the four ports' TT request FIFOs and BE request
interfaces, TT first within a port and round robin across ports. It takes a request only after
reserving a place in that port's TT job FIFO or BE job pool, and returns the place when the
request is dropped. The FIFO between the request and job stages therefore always drains, and a
port whose staging is full holds back only its own requests.

The stage reads the descriptor copy chosen by the stream's version bit and the pending commit, and
drops a request whose stream is disabled, on another port, of the other class, or outside its start
and stop times. A dropped request costs one descriptor read and raises ``drop_evt``. For a
background request it answers ``stg_bg`` with ``be_done`` marked dropped.

The two descriptor copies sit in two memories, so that a background request of a marked stream
within the lookahead before T can read both. It is dropped when the new copy is enabled and makes
the stream time-triggered or moves it to another port, so the stream's last old-copy frames are
built before the new copy's first time-triggered frames. After T, a background request of a marked
stream whose old copy is time-triggered on port p also reads both, and is dropped while port p
has a time-triggered frame below T that has not started. ``stg_strm`` takes that from the four
bounds the guard band uses (stage, lane, request and calendar), compared with T and registered, so
a background frame of the new copy never overtakes a late frame of the old one. The host's
descriptor window reaches either memory through the copy bit of its address.

A replay request (``replay`` set) takes the same slot and stages, in order with the calendar
requests of its port, and holds a TT job FIFO place like them. It reads no descriptor, is never
dropped and takes no template job count. It carries its record attributes (``rp``) in place of the
descriptor fields.

The unknown next time of a replaying port (``cal_next`` valid with time 0) is below every change
time, so a stream commit waits while that port's next record header is missing, and a background
request of a stream whose old copy is time-triggered on that port is dropped meanwhile. Both end
when the header arrives or the replay drains.

Job stage
~~~~~~~~~

The job stage makes one job every two cycles over all ports. It reads and writes the sequence
memory and the build-state memory once per job, with a bypass for back-to-back jobs of one stream.
It reads the modifier definitions and all eight list values of the template copy in one access.
``stg_strm_job`` holds the issue slot, the state memories and stages 1 and 2, ``stg_strm_draw``
the list reads, random draws and job assembly of stages 3 to 6, and ``stg_strm_out`` the PRBS
offset, the jump-ahead, the TT job FIFOs and the BE job pools of stages 7 to 9.

It assigns the sequence number, decides injection from the injection counters, computes the frame
length, the eight field values and the PRBS start state, and computes the PRBS state saved for the
next frame by jump-ahead over 8 x (length - 4) steps. The jump-ahead matrices are the one generated
constant table in the RTL. The job carries port, stream, class, scheduled time, epoch, template
number and copy, length, payload mode, PRBS state, payload word, field values, sequence number, the
sequence-memory row it started from, injection action, flags and slot.

A stream whose build-state-valid bit is clear starts from the initial values: PRBS all ones, length
at its minimum, increment, random and list modifiers at their minimum or index 0, decrement
modifiers at their maximum, random sources at their seeds. The bit is cleared by reset. Each
descriptor copy of a stream also has a fresh bit, set for the new copy when a commit that marks the
stream is accepted and cleared by the first job built from that copy, however long after done it
comes. That job starts from the initial values too, and counts injection from zero. A modifier
value outside its range and a list index past its list restart from the initial value.

The sequence row has a two-bit ``restart`` field, one bit per descriptor copy. In a job's reported
row, the bit of its copy is set when that job restarted the injection counters, and the counters
are those the job found in the stored row, not the zeros it counted from. A rewind to that row
therefore gives the old copy back its counters. In the stored row, a bit set means that the next
job of that copy must restart them, and that job clears it. A job restarts the counters when its
copy is fresh or its bit in the stored row is set.

The PRBS memory holds, per stream, the steps taken since the seed modulo the register period,
together with the register order they count for. A job of another order starts from the seed.

For a background job the stage reports ``be_done`` with the actual frame length to the slot's token
bucket.

A replay job takes one issue slot like any job and leaves the sequence, build-state, PRBS and
modifier memories, the valid and fresh bits and the list banks alone, and no bypass is taken from
it. Stage 6 forms it from the request (sequence number from the tag, length, bad FCS, timestamp
and signature flags and offset, scheduled time and epoch) with every other field zero, and it
enters the port's TT job FIFO in order. A rewind whose ``replay`` bit is set is acknowledged in the
cycle it is offered and never issues.

Background job pool
~~~~~~~~~~~~~~~~~~~

Each port's background jobs wait for the lane in a pool of 16 entries, two for each of the eight
slots (``BE_SLOT_JOBS`` times the build's slot count, ``BE_POOL_JOBS`` in the full build), held in
flops. A job may leave when ``stg_bg`` admits its slot on ``be_admit`` and no older job of its
slot or of its stream is in the pool. Among the jobs that may leave, the oldest leaves first. Jobs
of one slot and of one stream therefore leave in job order, and a job whose slot is not admitted
holds back no job of another slot and stream.

An age matrix orders the entries. A wait matrix marks, per entry, the older entries of its slot or
stream. Both rows of an entry are written with it and its column is cleared then, so the stale
bits of a freed entry are hidden by its valid bit until the entry is written again. In a cycle
with no job offered, the pool picks the oldest job that may leave and offers it to the lane
(``be_job_valid``) from the next cycle, unchanged until the lane takes it. No job is picked in the
cycle of a take, so an offer follows the previous take by at least one idle cycle. The take is
reported to ``stg_bg`` in its cycle on ``be_take_valid`` and ``be_take``, with the slot and length
that were registered at the pick.

An entry holds the 560-bit job, its valid bit and its rows of the age and wait matrices, 593 flops,
so the pool of a port takes 9,488 flops and its offer register 34 more. The pick is two 16-input reductions deep behind the
registered ``be_admit``, the valid bits and the matrices, and its result is registered in the offer.

The request stage reserves a pool place for each background request it takes, and returns the
place at the take or when the request is dropped. ``stg_bg`` keeps at most two requests of a slot
outstanding, from the request to the take or the drop, so a port never has more than 16 and the
reservation never holds back a request that it presents. An assertion checks this. Because every
slot has its own two places, jobs that wait for a window that never comes, of a slot enabled or
disabled, leave every other slot its places.

Stream commit
~~~~~~~~~~~~~

From acceptance of a stream commit with change time T, the request stage chooses the new copy for a
marked stream or template when the TT scheduled time, or TL for a BE request, is at or after T.
``stg_strm`` counts jobs per template and template copy, from the request stage until the lane
reports ``tmpl_release`` with the job's template and copy after reading its last template line. Each
of the 1,024 counters compares its own template and copy with the take and the four releases of the
cycle. The counts are at most 108, the jobs that four ports can hold in their TT job FIFOs, BE job
pools and lanes (six, 16 and five jobs). The commit completes when every calendar has
emitted past T, no TT request scheduled below T remains in a request FIFO, the request stage or the
FIFO between the stages, no port has a TT frame below T that has not started (from the four guard
band bounds, as for the background drop above), and TL is at or after T. A calendar has emitted
past T when the head of its request FIFO, or ``cal_next`` while the FIFO is empty, is at or after
T, or when it is idle. The checks are registered twice, so they see the state of two cycles before,
and the marked version bits flip in the cycle after they hold, when the marks clear too. A
background request granted before TL reached T has read its template version by the cycle of the
checks and reaches the take by the cycle of the flip, so its old copy is neither changed nor missed
by the counts. The counts do not hold the commit,
because a background job can wait in its lane for as long as the guard band keeps its buffer full.
Instead, a registered bit per template shows a job on the copy that the host writes. The bit is
formed from the version bits of the next cycle, so it covers a retired copy from the first cycle
after the flip, and it counts a take of its own cycle, because the last take of that copy can come
in the cycle of the flip.

The busy vector (``tmpl_busy``) is that bit ORed with the template's mark while a commit is
pending. ``stg_strm`` refuses modifier definition and list writes, and ``stg_hdr`` template byte and
layout writes, to a template whose busy bit is set in the cycle of the request. ``stg_hdr`` takes
the bit in that cycle and acts on it one cycle later. Descriptor writes are refused only for a
marked stream while a commit is pending, and the mark registers for any stream or template. Writes
to streams and templates that are not marked go to their administrative copy, which no frame of
the pending commit reads and which the flip leaves alone. ``M_TMPL_BUSY`` and ``M_TMPL_BUSY_ANY``
are read from the same vector in the cycle of the request, so the status that software reads and
the refusal never disagree. A bit clears in the second cycle after the lane's ``tmpl_release`` of
the last job, one cycle for the count and one for the registered bit.

Lanes
-----

Each port has one lane that builds one frame at a time at 128 bits a cycle. Before building, the
lane reserves the frame's lines in the TT or BE staging buffer from the job's actual length. A
ready TT job starts before any BE job. A BE job that finds too little space waits in the lane's
BE holding register and TT jobs pass it, while the pool offers no other BE job. No BE build starts
while a TT job waits for space, so a background build cannot stand between a TT frame and its
space.

A lane takes a job into a TT or BE holding register and requests its lines. A BE request still
waiting for space is replaced by the TT request when a TT job arrives, so the space request is not
held stable and the stage answers from the request of the same cycle. Template row 0 and the layout
are read in one arbiter slot, and row 1 only when the header reaches past byte 64 of the frame
(the smaller of ``hdr_len`` and length minus 4 is above 64). Lines then follow one a cycle, with a
fixed gap of 5 cycles after each frame, so a 64-byte frame takes 9 cycles of a lane with all four
lanes busy.

``stg_hdr`` reads the template from sixteen 32-bit banks read together as 512 bits, shared round
robin by the four lanes, places the field values, the IPv4 total length and UDP length, and the
signature placeholders. ``stg_pay`` passes the header lines through and fills the rest with the
payload, and writes length minus 4 bytes. ``stg_csum`` computes the IPv4 and UDP checksums as the
lines pass, writes the lines that carry checksum fields last, and pushes the frame's record after
its last line, at which point the frame becomes visible to the sequencer.

A TT job with the replay bit is copied instead of built. The lane reserves its lines in the TT
buffer like any TT job and pulses ``rp_taken`` in the cycle the reservation is granted, which
hands the record to the lane. It fetches no template and releases none. The build slot then pulls
the frame's lines from the replay buffer on ``rp_line_valid`` and ``rp_line_ready``, one a cycle
while the buffer offers them, and marks every byte as a header byte with no field, checksum word or
held line. ``stg_pay`` and ``stg_csum`` therefore pass the bytes unchanged and only clear the bytes
past the frame end in its last line. The record carries stream 0, the tag in place of the sequence
number, a zero sequence row, the stamp, bad-FCS and timestamp flags and the signature offset of the
job, and the replay bit. Because replay and built jobs take the same holding register, prep slot
and build slot, they stay in job order, and a 64-byte replay frame takes the same 9 cycles as a
built one.

Staging and launch
------------------

Each port has a 16 KB TT buffer and a 16 KB BE buffer, each made of two single-port banks of 512
lines of 128 bits, interleaved by line so that lane writes and sequencer reads share the banks at
full rate. Each bank has a write queue of four lines, and a queued write wins the bank, so a read
never sees a line older than its last write. Each buffer keeps a record queue of 256 records in
build order. Lines return to the free pool when their read is issued, so a second jumbo frame can
be built while the first drains. A four-line prefetch feeds the MAC, and a head starts only when
two lines are in it.

Once a cycle the launch sequencer decides whether a frame starts in the word with time TL. The TT
head starts when its scheduled time is below ``tl_next`` and the MAC reports the wire free, and is
late when its scheduled time is below ``tl``. With no TT frame due, the BE head starts when the
wire is free and ``stg_bg`` grants it. The sequencer hands the MAC the record, the launch time and
the late flag, and streams the frame at 64 bits a cycle.

The launch is registered. A launch decided in cycle c reaches the MAC in cycle L = c + 1, data word
k follows in cycle L + k without gaps for (length + 3) / 8 words, rounded down, and the preamble is
at the pins in cycle c + 4 (``LAUNCH_LATENCY``). The MAC's start permission is combinational.

The MAC sends the preamble word, the data with the signature patched and the compensation word
written, the FCS and the terminate character. The signature is patched only when the record's
``sig_en`` is set, at its ``sig_off`` of up to 254 bytes, and bytes of a signature that would fall
in the FCS are not sent. The signature takes the launch time, the late bit and the time-line epoch
of the launch cycle, which is the epoch of the preamble word. The epoch comes from ``tl_epoch`` and
not from the record, because a background frame built before a step can leave after it. The CRC-32
step is the package function ``crc32_bytes``, which the receive ports share. The share of each
word's data is formed a stage ahead, so only the share of the running value stays in the
word-to-word loop. It sends a launch event to ``stg_stat`` in cycle L + 1, with the record's replay
bit. It keeps the deficit idle count, counts the terminate character as the first gap byte, and
turns the gap rule of the interface specification into the first word at which the next frame may
start.

Guard band
~~~~~~~~~~

``stg_bg`` grants the BE head only if the frame and its following gap, at most floor((L + 34) / 8)
words, end before the next TT launch, using 41/16 ns per word as the bound on the increment. The
next TT launch is the first present of the TT buffer head, the TT job in the lane, the TT job FIFO,
the request stage, the calendar's request FIFO and its next unemitted entry, which are in scheduled
order. The frame end and the latest allowed TL are formed two cycles ahead of the word they grant,
so 6 ns are added to the wire time for those two words. The bounds of the four sources are
registered together and compared source by source, so a hand-over between two sources stays seamless
and the bound used is one word old. The first present source is picked by one function of the shared
package, which ``stg_strm`` uses for its started-frame condition as well. Between steps the next TT
frame only moves later, so the old bound is still a lower bound. No grant is given in the event word
of a step or the word after it, and a forward step also moves TL past the allowed value.
``be_grant`` also needs the BE head present with the same length for three cycles. ``stg_stage``
registers its own bound as well, which keeps the record queue read off the grant path.

Each slot may have two requests outstanding, which lets one slot keep up with 64-byte frames
across the job latency. The engine counts a request from the cycle it is made until ``be_take``
of its slot or a dropped ``be_done``, and a slot is eligible while its count is below two. A free-running 64-cycle
counter refills slot s when it equals s, and a refill that meets a charge waits one cycle. The
random gaps of a port come from one xorshift32 source, drawn one slot at a time with the multiply
(x * span) >> 32 done one byte of x a cycle. Each slot keeps the rest of its gap as an 18-bit
signed byte count. ``be_start`` of its frame sets it to L + 20, from ``be_head_len`` and
``be_head_slot`` of that cycle, and a write sets it to 0. It falls by 8 every cycle and rises by g
when the draw ends, and it stops at -2^17, which stays negative whatever gap is added. A registered
bit per slot says that the gap has passed, so the grant only selects it by the head's slot.

Admission
~~~~~~~~~

``stg_bg_admit``, one per engine, forms the registered ``be_admit``. Per slot it keeps the guard
band duration D, the build time and their sum for the slot's jobs in the pool, at most two, added
by ``be_done`` and removed by ``be_take``, and the count of its frames taken and neither started
nor flushed. Per port it keeps Q, the sum of D over those frames, and the
words left of the frame last started on the wire, which ``mac_start_ok`` clears. ``stg_stage``
reports every start, time-triggered or background, on ``frame_start`` with its length on
``frame_len``, and every flush of the background head on ``be_dropped``. Starts and flushes are
registered once before they enter these accounts, which keeps the launch decision off the duration
adders, and a background frame leaves Q in that same cycle, so Q never drops in between. The
window takes the first present of the four guard band sources, and TL, into one register stage,
and forms t - TL saturated to 13 bits in the next.

Two paths admit a job. The window in sight: the build time plus D, and Q plus D, against the
window less 14 ns and the window capped at the lookahead less 14 ns, as registered limits. The
window floor: D plus 2 ns against the floor, with Q plus D within the window in sight plus the
floor, capped at the lookahead, less 14 ns, which keeps the queue for a later window short. The
vector is registered, a take clears it for the next cycle, which gives the accounts that cycle to
take the frame in, and ``step_valid`` closes it in the event word.

The window maximum is sampled in the cycle after the first word with ``mac_start_ok`` that follows
a start that is not background, when the window register shows the window from that word. Two
13-bit maxima, of the current and the previous period, and a 31-bit period count make it, and the
period length, ceil(13 C / 32) core cycles, is registered from ``cal_cycle``, which ``stg_cal``
registers per port from the cycle time its walk uses (0 with no calendar, all ones while the port
replays). A period ends when its count has reached the length and it holds a sample, so the
maximum never falls for want of samples. A change of ``cal_cycle``, or a ``cal_switch`` pulse
from ``stg_cal`` when the walk runs another calendar of the same cycle time, clears both maxima
and takes no sample for 1,625 cycles, a lookahead, because the walk switches that long before the
wire, and a step keeps them. Either stops the count, which starts again with the next sample, and
the unit is learning until the period that starts there has ended, which the flush start sees
two cycles later. The maximum, or 8,191 ns while no time-triggered frame is in sight, is
registered.

The window floor groups the samples by four with a 2-bit count and a running group maximum. A
completed group enters the minimum of the current period, and at the end of a period that minimum
becomes the previous one, a group completed in that cycle going to the new period. A floor with no
group holds all ones, so the smaller of the two needs no valid select. The floor used is that
minimum, no higher than the registered maximum, zero with no group and while the port replays,
and 8,191 ns with nothing in sight, registered with its fit limit. A step restarts the group, and
a change of cycle or a switch clears it with the maxima.

Background flush
~~~~~~~~~~~~~~~~

The engine holds the port's flush state in one register, ``be_purge``. It is set by a head whose
D plus 2 ns exceeds the window maximum, steady, not fitted by the guard band, with the unit not
learning and neither this word nor the one before a step's event word, and by an accepted write
to ``B_CTRL`` that clears ``EN`` or names another stream while the slot's outstanding count after
that cycle is not zero. While it is set the engine makes no request and gives no grant, and the
admission vector is all ones, so the pool hands its jobs to the lane in pool order. Jobs taken
then do not enter Q or the per-slot counts, which are cleared when the flush ends.

The lane discards a background job in its holding register that has not asked for lines,
reporting it on the flush output with ``be`` set after any time-triggered discard and releasing its
template generation, and a job that has asked is built. The stage flushes every primed background
head through the buffer's head flush when the flush event FIFO takes an event, no lane discard or
time-triggered flush is taken, and no step sequence runs. Background events now enter the rewind
queue. The flush ends in the cycle after the engine's outstanding counts are all zero, the lane
reports ``be_idle`` (no holding register and no background frame between its grant of lines and
its record) and the stage reports ``be_quiet``, registered from an empty background buffer, no
record or event entering, an empty event FIFO and an empty rewind queue. A take lowers the count
in the cycle the job enters the holding register, a record leaves the lane's count in the cycle it
enters the buffer, and an event enters the FIFO in the cycle the lane lets the job go, so no job is
invisible to all three.

``stg_strm_job`` keeps a 3-bit maker tag per stream, {port, background}, beside the sequence rows,
written by every job at stage 3 and bypassed like the row. A background rewind is applied, keeping
the oldest row, only when the tag is its own port's background tag, and otherwise keeps the row,
which makes the flushed numbers gaps for a stream that a commit has moved. Background rewinds
take no launch-mark lookup, do not wait for the mark unit and do not raise the request hold, so a
flush on one port holds no time-triggered request on any port. Once the port's rewind queue is
empty every rewind has issued ahead of the port's next request, and the job stage's bypass gives
that request the rewound row.

The build time is 19 cycles plus one per 16 bytes of the frame, from admission to a head that the
guard band can grant with the lane free. It was measured in simulation of the top level, with
background frames of 129 to 9,170 bytes sent one at a time beside a calendar. From ``be_take`` to
the cycle in which the BE head was valid, primed and steady for three cycles took 17 or 18 cycles
plus ceil(L / 16) in all 54 frames, and the pool's offer register adds one cycle from
``be_admit`` to the take. A lane busy with other frames, or with time-triggered jobs, makes the
frame later than this, and the head then waits for its window under the guard band.

Time step
~~~~~~~~~

Every request, job and record carries an 8-bit step epoch, and each unit keeps the epoch of the
last step. An item of another epoch is old, and in the event word every time-triggered item is
old. At a step each port stops TT launches, its calendar engine stops and empties its request FIFO,
and old items drain towards the staging unit, where they are flushed. A request that has left the
calendar queue becomes a job as usual, because it counts as a frame being built.

The lane discards an old TT job that has not asked for lines. It reports the job on ``lane_flush``
with its stream, length and sequence row, and releases its template copy as if it had been built. An
old replay job is discarded in the same place without a report, because its record was never taken
from the replay buffer and ``stg_replay`` emits it again after the rewind. A frame that asked for
lines before the step is built to the end. The staging unit flushes old TT records from the head of
the record queue, one every two cycles, and frees their lines at once. Lines already in the prefetch
are popped unsent after the frame on the wire has taken its last line. Each flushed record and each
reported lane discard becomes exactly one flush event, which goes to ``stg_stat`` and into a rewind
queue of 512 entries in the same cycle, and flushing waits while either is full. The flush event of
a replay frame carries the replay bit, is seen by ``stg_replay`` as well, and stays out of the
rewind queue, because the frame has no stream state. The rewind queue is two single-port banks by
entry parity behind a four-entry output stage.

Rewinds are applied in any order. The job stage reads the stream's sequence row in the rewind's
issue slot and writes the rewind's row only when its sequence number lies before the stored one in
modular order (the stored number minus the rewind's is 1 to 2^31 - 1), so the row of the oldest
flushed frame remains whatever the order and across a restarted sequence. The bypass between
back-to-back issues of one stream carries the row that was kept. Work and rewinds take turns in the
job stage while old work is held, so old work reaches its lane within a few cycles.

A rewind also leaves the stored counters alone when its frame is at or below the stream's launch
mark, which makes the frame a gap. The marks sit in ``stg_strm_mark``, a 4,096 x 32-bit memory with
a valid bit per stream in flops, cleared by reset. Each TT launch event from the MACs is held in a
one-entry register per port and then read, compared and written back in three cycles, keeping the
later number in modular order. A start of the same stream in the compare cycle takes the number
being written. Because the write takes the single port, two starts are recorded every four cycles,
against at most four in 10 cycles from the wire. Background starts are not recorded. Instead, every
background job of a stream clears its valid bit in stage 1 of the job stage, so a mark never falls
2^31 or more behind its counter while a stream runs in the background. The commit rules build no
background job of a stream while a TT frame of its old copy waits to start, and a stream that
returns to TT carries numbers above every background frame, so no gap is lost. The interface
specification states this rule. A simulation model of the specified mark in ``stg_strm_job``, fed
with every start, checks at each rewind that it finds the same gap as the recorded mark. Starts and
rewinds of replay frames touch no mark.

A rewind issues only while the mark memory has no start in flight, and the mark is read in the
rewind's issue slot. The gap test then compares the mark with the number in the rewind's row, 32
bits from two registers in stage 2, beside the older-row test. The row differs from the carried
number only for a skipped number, and no started frame carries a number between them, so the
result is the one the interface specification gives for the carried number. A TT start cannot
reach the memory after the first rewind of a step, because starts stop in the event word and new
TT requests wait for every rewind.

A synthesis of ``stg_strm_mark`` alone at the slow corner, which no make target runs, was recorded
with commit 19bd7a7. It gave 9,960 um2, of which 6,710 um2 are the two 2,048 x 39 macros that hold
the marks, and 4,368 registers, mostly the valid bits. Its longest path, the same-stream test, the
forwarding multiplexer and the 32-bit compare into the written mark, had 350 ps of slack. The unit
has changed since (the replay events and a lint waiver) and was not synthesized alone again.
``make synth`` times it within the full build. The ``restart`` field adds two bits to each sequence
row and to each row carried by jobs, records and flush events, which was not measured separately.

Every rewind, gap or not, ORs the ``restart`` bits of its row into the stored row. A step that
flushes the first job of a new copy therefore makes the next job of that copy restart the
injection counters, while jobs of the old copy go on from the restored row.

While any port runs its sequence, has rewinds offered or not yet written, or the stream unit still
holds old TT work, the request stage takes no background request and no TT request of the new
epoch from any port. A commit can move a stream to another port or make it background, so a flush
of any port can be for the stream taken. Work taken just before the rewinds arrived waits for them
in the job stage.

The sequence of a port ends when neither ``stg_strm`` (``strm_old_tt``) nor the lane
(``lane_old_tt``) holds an old TT item and no old record or flush event remains in the staging
unit. ``rewind_done`` then pulses, never in an event word, and the engine re-anchors a lookahead
after TL, on the calendar in force at that point. A step during a sequence restarts it with the
items still old. ``stg_host`` raises ``IRQ_STEP_DONE`` when ``step_busy`` has fallen on every port.

Statistics
----------

Launch and flush events of all ports enter per-port FIFOs, 4 launch events and 272 flush events
deep. The launch counters (frames, bytes, late) and the flushed counters each live in two banks by
stream parity, and each bank has its own read-modify-write pipeline with a same-stream bypass,
issuing on alternate cycles. A snapshot clears the 4,096 per-stream copied flags in one cycle, as a
core reset does. The first update of a stream after a snapshot copies its old value into the
snapshot memory and sets the flag. A host read returns the snapshot memory for a flagged stream
and the live value otherwise, ordered through the same pipeline. The twelve per-port counters of
each port are ``stg_counter64`` instances, updated one cycle after the events and read live. A
low-word read of any counter holds its high word for the read that follows. The timestamp FIFO
takes launch events of streams with the timestamp flag.

Replay launch and flush events carry the replay bit. They update the port counters and the
port's replay counters, and are kept out of the launch and flush FIFOs, so they never reach a
per-stream counter. A replay launch with the timestamp flag enters the timestamp FIFO with its
replay bit, which ``T_ID`` shows in bit 30, and with its stream field and tag as the MAC passes
them on (stream 0, the tag in the sequence field).

Receive analyzer
----------------

The receive analyzer sits beside the generator in the core clock domain and shares its time base,
register bus and snapshot. Each ``stg_rx_port`` turns its 25GMII receive word into per-port
counters and one record per good frame with a valid signature, and ``stg_rx_stream`` applies the
records of all ports to one row per stream. The clock gives the receive side the pin time and its
epoch, which is the arrival time of the word at the receive pins in the same cycle, and the times
of the latest set or step on the old and new time lines. A port wired straight from its transmit
pins to its receive pins therefore measures a latency of 0 ns. The records of all ports arrive at
the stream analyzer with the same fixed latency, so their order of arrival is the order of the
words in which their frames ended, with no tag carried from the port.

Receive port
~~~~~~~~~~~~

Each port has one ``stg_rx_port``. It decodes the 25GMII receive word, checks every frame, finds its
signature and keeps the per-port counters. Good frames with a valid signature leave as one record
each, exactly ``RX_REC_LATENCY`` (11) core cycles after the word that holds the frame's terminate is
at ``gmii_rxd``. The port takes one word every cycle and never stalls, so any pattern of characters
on the wire is decoded at full rate. It is built from four units: ``stg_rx_port_frame`` (framing),
``stg_rx_port_data`` (CRC and capture), ``stg_rx_sig`` with three ``stg_rx_sig_diff`` per candidate
(checks) and the register and counter logic of ``stg_rx_port`` itself.

Framing
^^^^^^^

The framing stage registers the word and keeps the upper half of the word before. It forms two
views of the current word: the word as received, and the upper half of the previous word followed
by the lower half of the current one. A frame that starts in lane 0 is read through the first view
and a frame that starts in lane 4 through the second, so both look like lane-0 frames to the rest
of the pipeline. In one cycle a lane-4 frame can end in the previous word's upper half while a
lane-0 frame starts in the current word, because a start word carries no frame bytes. A start word
cut within its preamble ends a frame in the same cycle, so the preamble error counter can take two
frames in one cycle.

One flag, set when lane 4 of the current word may begin a frame, carries the end rules of the
specification. It is set after a terminate in lanes 0 to 3, after a control character in lanes 0
to 3 that a frame past the limit dropped, and when the lower half of the word lies outside any
frame. It is clear after a frame cut by any other control character in lanes 0 to 3, because the
rest of that word is ignored, the lane-4 start included. After 16,384 frame bytes the framing stage
ends the frame as oversize, waits for the next control character and drops it, whatever it is.

``R_CTRL.EN``, the candidate offsets, ``R_MAX_LEN`` and ``R_LAT_MAX`` are copied into the frame's
state when its start is accepted. A lane-0 start is decided while its word is in the input
register, and a lane-4 start one cycle later, with the settings of that cycle. A write during a
frame therefore applies from a later frame, and ``EN`` only gates the acceptance of a start.

Two registers mark the words seen since the reset. Lanes 0 to 3 of the first word after the
release may end a frame that the port never saw, so lane 4 of that word is not free and a start
there is not seen. A start in lane 0 of the same word is seen when ``EN`` is already set.

CRC and capture
^^^^^^^^^^^^^^^

The CRC-32 is checked by its residue. The framing stage moves the bytes of a frame's last word to
the top lanes, because leading zero bytes leave a zero CRC unchanged. One tree then serves every
byte count. It gives the data share of every word a stage ahead of the loop, as the sum of the
shares of the word's two halves, each registered. The loop holds one fixed 64-bit step of the
register, and the register returns to its initial value at the last word of each frame, so no
mux sits in the loop at a frame's first word. The last word takes its register share from a mux of
the nine partial steps, outside the loop.

Each candidate offset is split into a word number and an even shift of 0 to 6 bytes, and the 20
signature bytes are captured from the words as they pass. Nothing is searched after the frame
ends.

Checks
^^^^^^

The check pipeline takes one frame summary a cycle. Each time difference (arrival less launch, old
time at the step less launch, and arrival less the new time at the step) is formed by its own
three-stage unit. The first stage subtracts the seconds in two 24-bit halves, each with its own
borrow, and the nanoseconds as a signed 33-bit number. The second tests for a seconds difference of
0 to 5, which a difference that wraps the 48-bit seconds never passes, and picks its constant of 0
to 5 x 10^9. The third adds the two in 35 bits, and the compare against ``R_LAT_MAX`` follows in the
next stage. The compensation word takes three stages beside them: the 19-bit sum of the launch time
words, the late bit and the epoch (the package function ``sig_sum``, which the MAC and ``sig_comp``
also use), then the one's complement fold, then the compare. A nanoseconds field of 10^9 or more
fails the field checks of its candidate.

Counters
^^^^^^^^

The increments of the nine counters are formed from the check result and registered. Each 64-bit
counter is an ``stg_counter64``, shared with the statistics unit, of four 16-bit segments. The
lowest segment adds the increment, and each segment above it takes one through a mux when every
segment between carries, so no carry chain spans the counter and a read never sees a
half-updated value. ``R_CLEAR`` zeros the counters in the cycle it reaches the port.

Pipeline
^^^^^^^^

Cycles are counted from the word at the pins that holds the frame's terminate.

.. list-table:: Receive port pipeline
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Work
   * - 0
     - Word at ``gmii_rxd``
   * - 1
     - Input register. Start detection, preamble check, lane alignment, end and limit detection,
       last word moved to the top lanes
   * - 2
     - Data share of the CRC, capture hits
   * - 3
     - CRC loop, final CRC of the last word, signature capture, frame length
   * - 4
     - Classification, field checks, compensation sum, seconds and nanosecond differences
   * - 5
     - Compensation fold, seconds range and constant
   * - 6
     - Compensation compare, time differences complete
   * - 7
     - Latency range against ``R_LAT_MAX``, candidate pass bits
   * - 8
     - Lowest passing candidate
   * - 9
     - Counter increments registered, record formed
   * - 10
     - Counters updated. A record whose terminate was in the word at the pins waits here
   * - 11
     - Record out (``rec_valid``)

A frame whose start is in lane 4 and whose terminate lies in the upper half of a word is seen by
the pipeline one cycle later than the others. Its record goes straight out, while the records of
all other frames pass one extra register, so every record has the same latency from its terminate
word. Records are at least nine cycles apart, so the two paths never meet. A frame that is cut,
reaches the limit or fails any check makes no record and only counts.

Registers
^^^^^^^^^

The port answers every address of its own 0x100-byte window. Offsets that name no register,
unaligned addresses and writes to counters answer ``SLVERR``.

.. list-table:: Port registers
   :header-rows: 1
   :widths: 22 78

   * - Register
     - Implementation
   * - ``R_CTRL``
     - ``EN`` in one flop, reset clear
   * - ``R_SIG_OFFk``
     - Offset [7:0] and enable [15] per candidate. A write with bit 0 set answers ``SLVERR``.
   * - ``R_MAX_LEN``
     - Bits [13:0] only. A write whose bits [13:0] are below 64 answers ``SLVERR``, and bits
       [31:14] are ignored.
   * - ``R_LAT_MAX``
     - All 32 bits
   * - ``R_GOOD_FRAMES`` to ``R_NO_LATENCY``
     - Nine 64-bit counters, read live, with the held high word below

A low-word read of a counter stores its high word and address. A later high-word read of that
address returns the stored word. Every port decodes every request on the register bus, so the store
is dropped by any other low-word read of either receive window: a counter of another port in the
build, or a 64-bit figure of a stream in the build. ``RS_LAT_MIN`` and ``RS_LAT_MAX`` reads, reads
that answer ``SLVERR`` and registers of the shared block do not drop it.

Timing
^^^^^^

The port was synthesized alone at the ASAP7 slow corner against a 2,560 ps clock, with 640 ps of
input and output delay on its ports, and the register-to-register paths then set the worst slack. No
make target runs this synthesis. Its figures were recorded with commit a55ada1, and the port has
changed since only in its counters, which now use ``stg_counter64``. ``make synth`` times the port
within the full build. The first run missed the clock by 6 ps in the counter update. Registering the
increments left a ripple through both counter halves that missed by 107 ps, which the 16-bit pieces
removed. The other paths within 300 ps of the clock were the CRC data share with its byte shift, the
CRC loop with its first-word mux and the compensation sum and fold in one stage. The byte shift
moved into the framing stage, the data share was split into two halves, the first-word mux left the
loop and the compensation word was split into three stages, all without changing ``RX_REC_LATENCY``.
The final run has a worst slack of +204 ps, in the CRC loop, and no path within 100 ps of the clock.
One port has 24,171 cells, 7,521 of them registers. The synthesis estimate of the layout (wires,
clock tree and port buffers) leaves 45 ps on the data share. No layout of the port alone was run.

Stream analyzer
~~~~~~~~~~~~~~~

``stg_rx_stream`` applies the stream records of the receive ports to one row per stream and
answers the receive stream statistics window and the shared receive registers. The rows are split
into two banks by the parity of the stream number. Each bank (``stg_rx_stream_bank``) has its own
live row memory and snapshot memory, both one-port behind ``stg_ram_sp``, and takes one
read-modify-write every two cycles. Bank 0 issues in the cycles in which a free-running phase bit
is clear and bank 1 in the others, so the two banks never issue in the same cycle.

A record reaches the analyzer ``RX_REC_LATENCY`` (11) cycles after the word that holds its frame's
terminate, for one cycle and without back-pressure. It is written into a queue of its port and
bank (``stg_fifo``, two entries) together with a 6-bit tag of its arrival cycle. Because the record
latency is the same on every port, arrival order is end-word order. In the cycle before its issue
slot a bank picks the head with the largest age (arrival cycle subtracted from the current one),
the lower port on a tie, which is the order of the specification. A host read of the bank takes
the slot only when no record of the bank is waiting.

Pipeline
^^^^^^^^

Cycles are counted from the pick of one operation. The next operation of the same bank is picked
two cycles later.

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Stage
     - Cycle
     - Work
   * - Pick
     - p
     - Oldest queue head or the waiting host read, loaded into the issue register. The row
       address and enables of both memories are registered for the next cycle.
   * - Issue
     - p+1
     - Live row read, snapshot row read for a host read. Seen and copied flags read and, for an
       update, set. Row compared with the update now in the second compute stage, and the
       old-row select registered.
   * - First compute
     - p+2
     - Old row taken from memory, from the write register when the compare matched, or as zeros
       when the row was not seen. Sequence difference d = s - n, next number s + 1, low 32-bit
       halves of the frame, byte, late, latency sum, latency count, reordered, duplicate and
       beyond increments and of the lost decrement, lost high half plus and minus one, latency
       compares, and the jitter sum for either sign of the latency step as a low part (bits
       [17:0] with its carry) and a high part without that carry. A host read selects its
       64-bit word here.
   * - Second compute
     - p+3
     - High halves picked by the low carries, lost + d, jitter high part plus the low carry,
       window shift by d + 1, window fill, sequence case, lost, reordered, duplicate and
       beyond, minimum, maximum and jitter. A host read answers.
   * - Write
     - p+4
     - New row written to the live memory. On the first update of a row after a snapshot, its old
       figures are written to the snapshot memory.

The write falls in a cycle in which the bank does not issue. The operation picked two cycles
later reads its row in cycle p+3, before the write, and takes the result from the write register
instead when the row is the same. No other forwarding is needed, so four records of one stream
from four ports are applied exactly as if applied one at a time.

Timing
^^^^^^

The unit meets the 2.56 ns core clock at the slow corner, full size and reduced. A 32-bit carry
chain takes most of a cycle there, so no stage holds a longer one, and the 32-bit ones start at
a register or right after the one-gate old-row select. The rules below keep the long paths
inside the clock.

* ``lost + d`` is a carry-select add. The low 16 bits are added once, the upper 16 bits are added
  with a carry-in of zero and of one, and the low carry picks between them. The carry out of bit
  31 then picks the high half from the old one and the one incremented in the first stage.
* The jitter sum J16 - (J16 >> 4) + abs(D) has four terms of 36 bits. The first stage adds bits
  [17:0] of the four terms into a 20-bit sum and bits [35:18] without a carry-in. The second
  stage adds the low sum's carry (0 to 3) into the upper part.
* The count figures are incremented or decremented in two 32-bit halves like the frame counter,
  so no 64-bit chain is placed in the first stage.
* The old-row select is a registered one-hot pair (take the memory, take the write register,
  neither for an unseen row), kept in one register per 16 row bits so that no select net drives
  more than 16 gates.
* The address, enable and write enable of each memory come straight from registers loaded a
  cycle ahead, separate for the live and the snapshot memory, because a macro address net drives
  up to 21 macros.
* The overflow count adds the queue losses a cycle after they happen, off the path from the
  record inputs through the queue full flags.

Rows and memories
^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Row field
     - Bits
     - Use
   * - Frames, bytes, late, lost, reordered, duplicate, beyond
     - 7 x 64
     - Reported figures
   * - Latency minimum, maximum
     - 2 x 32
     - Reported, zero until the first valid latency
   * - Latency sum, latency count
     - 2 x 64
     - Reported figures
   * - J16
     - 36
     - Reported jitter
   * - Next expected number n
     - 32
     - Sequence state
   * - Window
     - 64
     - Bit i set when number n-1-i has arrived
   * - Fill c
     - 7
     - Window positions at or after the first number received, 0 to 64
   * - Latency seen
     - 1
     - A valid latency has been applied since the clear
   * - Previous latency
     - 32
     - Last valid latency, for the jitter step

The reported figures take 676 bits and the whole row 812 bits.

.. list-table::
   :header-rows: 1
   :widths: 20 12 18 10 40

   * - Memory
     - Instances
     - Rows (full, reduced)
     - Width
     - Implementation (full, reduced)
   * - Live rows
     - 2
     - 2,048 and 256
     - 812
     - 21 macros of 2,048 x 39 bits, 4 macros of 256 x 256 bits, each instance
   * - Snapshot rows
     - 2
     - 2,048 and 256
     - 676
     - 18 macros of 2,048 x 39 bits, 3 macros of 256 x 256 bits, each instance
   * - Seen and copied flags
     - 2 x 2
     - 2,048 and 256
     - 1
     - Registers
   * - Port queues
     - 2 x ports
     - 2
     - 98
     - Record and arrival tag, registers

At full size the row memories hold 6.1 Mbit in 78 macros, and the reduced build uses 14. All
four sit behind ``stg_ram_sp``, which picks the macro shape.

Snapshot and clear
^^^^^^^^^^^^^^^^^^

The analyzer decodes the ``S_SNAPSHOT`` write on the register bus without answering it. A
snapshot clears every copied flag, and a clear (any write to ``R_CLEAR``) clears every copied and
every seen flag. Both act in the cycle in which the write reaches the core, and an operation
issued in that cycle is after them. An update that finds its copied flag clear sets it and writes
its old figures, already zero when the row was not seen, to the snapshot memory. A host read
returns the snapshot row when the copied flag is set, and otherwise the live row through the
pipeline, masked by the seen flag and forwarded like an update. The flags are read and written
at issue, so each record is wholly before or wholly after each snapshot and clear.

A clear also increments ``R_CLEAR_COUNT``, zeroes ``R_OVERFLOWS`` and drives ``clear`` to the
receive ports in the same cycle. A core reset leaves every flag clear, which reads as a clear.

Queue depth and latency
^^^^^^^^^^^^^^^^^^^^^^^

A good frame occupies at least 9 words at a receive port (start, preamble, 64 bytes and the
terminate, with the next start at best in lane 4 of the terminate's word), so a port delivers at
most one record in any nine cycles, and at most four records reach one bank in any nine
consecutive cycles. The bank picks in every other cycle. Take a pick at which no record was
waiting, and count the picks after it. Before the j-th later pick, the records that can have
arrived number at most 4 for j up to 4 and 8 for j from 5 to 9, while j - 1 picks have been made,
so at most four records wait at any pick and none wait at the ninth. A record therefore has at
most three records ahead of it, its first chance to be picked is within two cycles of its arrival,
and it is picked at most 8 cycles after it arrives. The port's next record for the bank arrives
no earlier than 9 cycles after the first, so a queue never holds more than one record, and the
second entry is margin. A record that still met a full queue would be dropped, counted in
``R_OVERFLOWS`` and flagged in ``R_STATUS``.

A record is thus issued at most 11 + 8 + 1 = 20 cycles after its frame ended, well inside the 64
cycles that the specification allows before a snapshot or clear must include it. A host read
issues at the first pick at which no record of its bank waits, which comes within nine picks, so
it is answered within about 25 cycles of reaching the core.

The assertions of ``stg_rx_stream`` check the input spacing, that no queue holds two records,
that no head waits more than 8 cycles, that no queue overflows and that reads answer once and in
time. Those of the bank check oldest-first picking, that a host read never takes a slot a record
was waiting for, that no write meets an issue on a memory, and that the registered memory
controls equal the issue and write they stand for.

Registers
^^^^^^^^^

The analyzer answers the receive stream statistics window, the shared receive registers at
0x800 to 0xFFF of the receive window, and with ``SLVERR`` the 0x100 bytes of every port past the
build (0x000 to 0x7FF with a port number of ``CFG.ports`` or more). The per-port registers of the
ports in the build are left to the ports. Errors, shared registers and the held high word of a
figure answer in the next cycle, and other figure reads when the bank takes them.

A low-word read of a 64-bit figure holds its high word until the next low-word read of any other
64-bit counter or figure in either receive window. The analyzer watches every request on the bus
and drops its hold on a low-word read (offsets 0x40 to 0x87 with bit 2 clear) of a per-port
counter of a port in the build. A low-word read of another figure of its own window replaces the
hold when it is answered. ``RS_LAT_MIN`` and ``RS_LAT_MAX`` are single 32-bit registers, so a
read of either neither holds nor drops anything.

Capture replay
--------------

``stg_replay`` is one instance in the core clock domain. It holds the AXI4 read master, the register
window and the lookahead limit TL + 4,000 ns, which are shared, and one ``stg_replay_port`` per
port. A port engine is built from five blocks: the fetch (``stg_replay_fetch``), the prefetch buffer
(``stg_replay_buf``), the record parser (``stg_replay_parse``), the emission stage with the restart
logic (``stg_replay_emit``) and the line reader that feeds the lane (``stg_replay_lines``). The
port's replay state machine and its registers sit in ``stg_replay_port``.

Read master
~~~~~~~~~~~

Each fetch walks its capture in 64-byte rows and offers one burst, whose length is the smallest of
the configured burst, the rows left to the next 1 KB boundary and the rows left in the loop. The
length is formed in a register from the fetch address, so a port offers again two cycles after it
was granted. A burst is offered only while the port's buffer has room for all its beats. A rotating
pointer picks one port among those offering, and the pick is loaded into the address register when
it is empty or accepted in the same cycle. The grant reserves the rows at once (``alloc_row``). When
the last burst of a loop is granted the fetch returns to the base, so the next loop follows without
a gap, and it stops after the last loop, at the end of emission or at the first bus error.

``m_axi_rready`` is the core reset register itself, so it is low in reset and high from the first
cycle after it. Every beat is registered with
its ID and response and written one cycle later into its port's next row (``written_row``). A
second walk over the capture, advanced per beat, gives each beat its address, which the fetch
latches with the row at the first beat with ``SLVERR`` or ``DECERR``.

Prefetch buffer
~~~~~~~~~~~~~~~

The 32 KB buffer of a port holds 512 rows in two banks by row parity, each a 256 x 512-bit one-port
RAM behind ``stg_ram_sp`` (two 256 x 256 macros). A beat write always takes its bank. The beats of a
port fill consecutive rows, so a bank is written at most every other cycle and a read that meets a
write waits one cycle at most. Of the two readers, the line reader goes before the parser when both
want one bank. No write buffer is needed.

Rows are counted modulo 2,048 and 16-byte slots modulo 8,192, twice the buffer, so two positions
that are less than one buffer apart order correctly through the sign of their difference. Space is
``alloc_row - free_row``, and ``free_row`` moves only as the line reader finishes rows of taken
records. It moves to the row after each finished row, and at the end of a record to the row of the
next header, so every row from the oldest record not taken onwards stays in the buffer.

Parser and emission
~~~~~~~~~~~~~~~~~~~

The parser reads the row of the next header once that row is written, takes the header fields and
the record's slot count in the next cycle, and checks the record in the third cycle. The next header
position depends on the length just read, so a record takes three cycles, against the 10.5 cycles of
a 64-byte frame at line rate. The last record of a loop moves the position to the next row. The
next loop start L + P is formed in two stages behind every change of L, and the parser waits for it
at a loop end. A format error, or a header in or after the first failed row, becomes an error item
that follows the records before it.

Emission is three stages: the sum L + r as separate nanosecond and second sums, the normalization
with its carry into the seconds, and a hold stage. The hold stage compares the scheduled time with
the lookahead limit into a register, so a record leaves one cycle after the compare. It emits when
the compare is true, the record's last row is written and not at or after a failed beat, the
two-entry request FIFO has room and the pending queue has room. An error item, or a record that
holds a byte of a failed beat, ends emission there instead.

Every emitted record enters the pending queue, 16 entries of {buffer position, capture offset, loop,
L, next position, length}. ``rp_taken`` moves the head to the line reader. Between the engine and
the lane a port's TT path holds the two requests of the FIFO, at most six more under the port's TT
credits in the stream unit, and the job that the lane holds before it reserves lines, so the queue
does not limit emission. A full queue would hold emission back rather than lose a record.

Step restart
~~~~~~~~~~~~

A step empties the request FIFO in its event word and holds the parser and the emission stages. The
pending queue is kept through the sequence, because a job that asked the stage for lines before the
step keeps its request and can be granted them during the sequence. Its ``rp_taken`` then pops the
head as usual, and the frame is copied, staged and flushed with a count. The sequence ends only when
the lane holds no old job, so no take comes after ``rewind_done``. In the next cycle the engine takes
the queue's head as its restart point, or, with the queue empty, the place after the last record
emitted, counts the queue as discarded and empties it. In the same cycle it latches R from the
lookahead limit, and it then reloads the parser at the restart point and marks the first record. The hold stage compares that record's L + r with R and forms R - r in one
stage, and in the next it replaces the time with R and returns R - r to the parser as the new loop
start when L + r was below R. The parser waits for that answer before it reads the next header. The
record then carries R - r as its L, and so does the restart point, so the pending queue and a later
restart keep the move.

When emission had ended before the event word, a budget equal to the discarded records limits the
restart to them. Otherwise the budget is zero, so a replay stopped during the sequence sends none of
them again. An arm during the sequence ends it.

Lines and drain
~~~~~~~~~~~~~~~

The line reader keeps taken records in a four-entry queue and walks the rows of the oldest one,
reading one row at a time into a two-row FIFO, and sends the frame's ceil((len - 4) / 16) lines,
one a cycle while ``rp_line_ready`` is high.

Each port counts the records in the TT path: emitted, less replay launch events, replay flush
events and records discarded by a step. The replay leaves the draining state when that count is
zero, no beat is outstanding, the line reader is empty and no restart is pending.

The guard band's next time is the head of the request FIFO, else the time of the record in the hold
stage, else unknown (valid with time 0) while records may still be emitted, and not valid after the
end of emission.

A synthesis of ``stg_replay`` alone in the full build, at the slow corner with ideal clocks and 640
ps of delay on every input and output, was recorded with commit 914e3cc. No make target runs it. It
gave 62,300 um2, 44,000 um2 of it in the 16 macros of 256 x 256 bits, 30,400 registers and a worst
setup slack of 93 ps, on the seconds of the next loop start. The unit has changed since and was not
synthesized alone again. ``make synth`` times it within the full build. Every add of a 32-bit value
to 48-bit seconds or to an address forms the low word first and picks the high half by its carry,
because synthesis did not always meet the cycle with a 48-bit carry chain. The unit was not placed
and routed.

Register access takes three cycles: decode, the port's answer, and the response register. The
arm checks use flags registered from the parameters, the calendar state and the lookahead limit, so
the start time is compared with TL of the cycle before the request reaches the replay unit.

Register bus
------------

``stg_host`` turns each AXI4-Lite access into one core-domain register request, a single-cycle
pulse, with one request in flight. The replay window is passed to the bus like every unit window
and answered by ``stg_replay``. A calendar commit is refused with the replay reason after the busy,
time and parameter checks when the port's ``rp_active`` is high and ``stg_cal`` reports a nonzero
administrative count, and the end events of each port's replay set its done, stopped or error
interrupt bit. The unit owning the window answers with a single-cycle response
within 256 cycles and drives zero otherwise, and ``stg_host`` ORs the responses. It answers
``SLVERR`` itself for addresses outside every window, for addresses with bits [1:0] not zero and
writes whose strobes are not all set, which never reach the units, and when no response arrives in
time. The
request and response structs are type parameters of every unit.

Memories
--------

All memories sit behind ``stg_ram_sp``, single port with registered read, which keeps arrays of
4,096 bits or less in flops and maps larger ones to the PDK's SRAM macros.

.. list-table::
   :header-rows: 1
   :widths: 26 38 36

   * - Memory
     - Full build
     - Users
   * - Calendar banks
     - 4 ports x 2 x 8,192 x 44 bits
     - Engine reads the operational bank, host writes the other
   * - Descriptors
     - 4,096 x 2 copies x about 280 bits
     - Request stage reads, host writes
   * - Sequence memory
     - 4,096 x 66 bits
     - Job stage, rewind writes
   * - Launch marks
     - 4,096 x 32 bits, with 4,096 valid bits in flops
     - TT launch events, rewind reads
   * - Build state
     - 4,096 x about 320 bits
     - Job stage, one access per job
   * - Modifier definitions
     - 512 x 2 copies x 8 x 103 bits
     - Job stage reads, host writes
   * - Lists
     - 8 banks x 512 x 2 copies x 16 x 32 bits
     - Job stage reads one value per bank, host writes
   * - Template bytes
     - 16 banks x 2,048 x 32 bits
     - Lanes read 512 bits, host writes one bank
   * - Layouts
     - 512 x 2 copies x 116 bits
     - Lanes read, host writes
   * - Staging
     - 4 ports x 2 buffers x 2 banks x 512 x 128 bits
     - Lane writes, sequencer reads
   * - Record queues
     - 4 ports x 2 x up to 256 records
     - Lane pushes, sequencer pops, rewind reads
   * - Counters and snapshot
     - 2 banks x 2,048 x 192 bits and 2 banks x 2,048 x 64 bits, each with a snapshot copy
     - Update pipelines, host reads
   * - Timestamp FIFO
     - 512 x 127 bits
     - Launch events in, host reads
   * - Receive live rows
     - 2 banks x 2,048 x 812 bits
     - Record updates, host reads of rows not copied
   * - Receive snapshot rows
     - 2 banks x 2,048 x 676 bits
     - Copy on the first update after a snapshot, host reads
   * - Replay prefetch buffers
     - 4 ports x 2 banks x 256 x 512 bits (32 KB a port)
     - Read beats write a row, the line reader reads a row for the lane

Host writes share each memory with the datapath, which has priority. Every datapath user leaves the
host a free cycle within the register response time.

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Figure
     - Budget
   * - Wire
     - 64 bits a cycle per port. A 64-byte frame with a 12-byte average gap takes 10.5 words.
   * - Lane
     - 128 bits a cycle. A 64-byte frame takes 4 lines and the 5-cycle gap after it, 9 cycles
       against the 10.5 words of the wire. A 9,216-byte frame takes 576 lines, an oversize
       frame 600.
   * - Request stage
     - One request a cycle for all ports, dropped or not.
   * - Job stage
     - One job every two cycles for all ports. Four ports of 64-byte frames at line rate need
       0.38.
   * - Build ahead
     - The calendar emits 1,562 cycles (4,000 ns) ahead. A BE build already running (600
       cycles), the pipeline (20) and a 9,216-byte TT build (576) take 1,196.
   * - Space wait
     - Of two back-to-back 9,216-byte TT frames, the second waits 256 cycles for 128 lines of
       the first to drain and is ready at cycle 852, against its word at about 1,155. No BE build
       can start during the wait.
   * - Step
     - Four full TT buffers of 64-byte frames give 4 x 262 flushes. Flushing takes about 520
       cycles a port, within the 2,000-cycle bound. The rewinds take two job-stage cycles each,
       about 2,100 cycles for all four ports, and new requests wait for them, so frames of the
       first 0.2 us after the re-anchor can leave late in that case. The launch marks delay the
       first rewind only while starts from before the event word are still being recorded, at
       most eight cycles after the last of them.
   * - Staging
     - 16 KB per buffer holds the 12,500 bytes that 4 us of line rate needs.
   * - Guard band
     - A 9,600-byte frame and its gap take at most 1,204 words, 3.09 us at 41/16 ns a word, within
       the lookahead.
   * - Timing
     - Every path in one 2.56 ns cycle at the slow corner. A 32-bit add stage takes about 1.1 ns.
