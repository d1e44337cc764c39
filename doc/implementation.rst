Seim-TG implementation
======================

The full build (four ports, 4,096 streams, 8,192 entries per port) is synthesized and timed at the
slow corner. The reduced build (one port, 512 streams, 1,024 entries, ``syn/stg_top_reduced.sv``)
is placed and routed, proved equal to its RTL and simulated as a netlist. Both use the ASAP7
reference flow with the regular threshold cells. Memories over 4,096 bits are built from the
PDK's fakeram macros behind the RAM wrapper (``STG_ASAP7_MACROS``). Which program runs each step,
and its version, is listed in the Tools document of the tools folder.

The release figures below were measured on commit 8156ac0, whose RTL is the release RTL.
Older figures name their commits. Each figure names the make target that produced it.

Constraints
-----------

The constraints are in ``syn/constraints.sdc``, in picoseconds. Every port has a minimum and a
maximum delay. The resets and ``pps_in`` reach only synchronizers, so their paths from the ports
are cut.

The port delays are given against two virtual clocks, ``clk_core_port`` and ``clk_host_port``,
with the periods of ``clk_core`` and ``clk_host``. They stand for the registers of the neighbouring
blocks (the AXI4 interconnect, the host bus and the 25GMII side of the PCS), which hang on the
same balanced clock trees as the block's own registers. Layout gives each virtual clock the arrival
of its clock tree at the block's registers as a source latency (the Tools document of the tools
folder names the step that aligns them), so that a port is timed against a neighbour clocked like
the block itself. Synthesis sees no clock tree and times the ports against
the ideal edge. An integration whose neighbours see the clock earlier than this block's registers
must time the ports again, because the minimum delays then no longer hold. Before commit cf60985
the delays were given against ``clk_core`` and ``clk_host`` themselves, with no latency at the
port, and the hold repair of the replay read data register did not close (see Results below).

.. list-table::
   :header-rows: 1

   * - Clock or ports
     - Period or delay (ps)
   * - ``clk_core``, ``clk_core_port``
     - period 2,560
   * - ``clk_host``, ``clk_host_port``
     - period 10,000
   * - AXI4-Lite inputs (``clk_host_port``)
     - max 3,000, min 300
   * - AXI4-Lite outputs and ``irq`` (``clk_host_port``)
     - max 3,000, min 0
   * - ``gmii_txd``, ``gmii_txc``, ``pps_out`` (``clk_core_port``)
     - max 640, min 0
   * - ``gmii_rxd``, ``gmii_rxc`` (``clk_core_port``)
     - max 640, min 100
   * - AXI4 read master outputs, ``m_axi_ar*`` and ``m_axi_rready`` (``clk_core_port``)
     - max 640, min 0
   * - AXI4 read master inputs, ``m_axi_arready`` and ``m_axi_r*`` (``clk_core_port``)
     - max 640, min 100
   * - ``rst_core_n``, ``pps_in`` (``clk_core_port``)
     - max 640, min 100
   * - ``rst_host_n`` (``clk_host_port``)
     - max 3,000, min 300

Clock crossings
~~~~~~~~~~~~~~~

The two clocks are asynchronous to each other. Every path from one clock or its virtual copy to
the other has a maximum delay of 2,560 ps, one period of ``clk_core``, the faster clock. It is given with
``-ignore_clock_latency``, so that once the clock tree is built it bounds the data path alone.
This is the form that OpenROAD and the synthesis take, since neither reads ``-datapath_only``. The
hold and removal checks between the two clocks are cut, because no common edge defines them.
Nothing else between the clocks is cut.

The bound keeps the bits of a Gray-coded pointer within one core period of each other at the
synchronizer, so the receiving side sees at most one bit change in flight and takes either the old
or the new pointer. The storage of a crossing FIFO is written an edge before the write pointer
moves, and its data reach the reading register within the same bound, while the pointer needs two
more receiving edges in its synchronizer. The data have therefore settled before the read side
sees the pointer.

.. list-table::
   :header-rows: 1

   * - Crossing
     - Direction
     - Constraint
   * - Request FIFO of ``stg_host``: write pointer into its synchronizer, storage into the core-side
       registers, read pointer back
     - both
     - max 2,560 without clock latency, hold cut
   * - Response FIFO of ``stg_host``: write pointer, storage into the AXI4-Lite response
       registers, read pointer back
     - both
     - max 2,560 without clock latency, hold cut
   * - Handshake state of each FIFO side into the other side's synchronizer
     - both
     - max 2,560 without clock latency, hold cut
   * - Interrupt into its synchronizer
     - core to host
     - max 2,560 without clock latency, hold cut
   * - ``rst_core_n``, ``rst_host_n`` and ``pps_in`` at the ports
     - port to synchronizer
     - false path from the port

Synthesis runs the constraint file as commands of its script, so a line that it cannot apply stops
``make synth`` instead of being passed over with a warning. ``make synth`` lists the worst crossing
paths of each direction in ``host_to_core.rpt`` and ``core_to_host.rpt``.

``make pnr`` on commit 8156ac0 laid out the reduced build with these constraints, and its
synthesis step, which fails on a constraint line it passes over, passed. In the full build of
``make synth`` the worst crossing paths of commit 8156ac0 have +825 ps from ``clk_host`` to
``clk_core`` and +2,248 ps the other way. The crossing paths of the routed reduced build were not
listed on that commit.

Full build
----------

``make synth`` synthesizes ``stg_top`` with ``STG_CFG_FULL`` at the slow corner (SS, regular
threshold) and writes its reports to ``build/synth/``. Synthesis gives two setup figures. The
estimate of the layout counts the buffers, wires and clock tree that layout will add. The static
timing report takes ideal clocks and wires by fan-out alone, before any buffer is placed, so it is
the pessimistic one. The table gives both for commit 8156ac0, the release RTL with the background
flush and the window floor, for commit 7a3fb25, with the background admission by sampled windows and the flush of the head background frame, for commit
c0fb8ac, the RTL of release 1.2 with the background job pool, the reset handshake of the register crossing and the stream commit check by
the calendar's bound, for commit 07a2c6d, the first RTL of release 1.2, for commit
a503da9, with capture replay before the fixes of this release, for the RTL of
release 1.1 (commit 501af8c, with the receive analyzer), for the release 1.0 RTL of commit
cd4d1ed, for the RTL of commit d08f2e3 before the step sequence was built, and for commit ccc9e0b,
before the calendar and stream paths were pipelined.

.. list-table::
   :header-rows: 1

   * - Figure
     - 8156ac0
     - 7a3fb25
     - c0fb8ac
     - 07a2c6d
     - a503da9
     - 501af8c
     - cd4d1ed
     - d08f2e3
     - ccc9e0b
     - Target
   * - Cells
     - 1,388,514
     - 1,383,362
     - 1,372,693
     - 1,241,886
     - 1,242,238
     - 1,114,122
     - 928,427
     - 653,111
     - 643,834
     - ``synth``
   * - Registers
     - 339,041
     - 338,780
     - 337,063
     - 303,778
     - 303,614
     - 270,495
     - 221,140
     - 151,480
     - 149,791
     - ``synth``
   * - Area, all cells (um\ :sup:`2`)
     - 1,503,172
     - 1,495,811
     - 1,494,317
     - 1,474,231
     - 1,474,158
     - 1,410,642
     - 1,109,977
     - 948,111
     - 946,639
     - ``synth``
   * - Worst setup slack at the slow corner, layout estimate (ps)
     - +116
     - +114
     - +102
     - +71
     - +97
     - +81
     - +153
     - +97
     - +85
     - ``synth``
   * - Worst setup slack at the slow corner, ideal clocks and no buffers (ps)
     - +17.96
     - +26.14
     - +32.46
     - -49.43
     - +62.42
     - +46.25
     - +89.9
     - -55.4
     - -107.2
     - ``synth``
   * - Total negative setup slack, ideal clocks and no buffers (ps)
     - 0
     - 0
     - 0
     - -78.58 (5 endpoints)
     - 0
     - 0
     - 0
     - -378
     - -2,381
     - ``synth``
   * - Worst crossing path, ``clk_host`` to ``clk_core`` and back (ps, against 2,560)
     - +825, +2,248
     - +1,280, +2,243
     - +1,227, +2,244
     - +1,275, +2,160
     - +1,110, +2,160
     - +1,086, +2,160
     - +1,153, +2,183
     - not bounded
     - not bounded
     - ``synth``

Commit 8156ac0 meets the clock by both figures. Its worst endpoint with ideal clocks is the free
line count of a time-triggered staging buffer (+17.96 ps), and the latest path of the layout
estimate is the update stage of ``stg_rx_stream``. Synthesis of the first RTL of this change
(commit 1d9ad7a) missed by 35.79 ps on the fetch counters of a replay port, logic the change did
not touch, and a later one (commit b2b497b) by 88.76 ps from the time base through a background
start into the gap count of a slot. The gap count now forms the count after a start and the count
without one side by side, and the start only selects between them.

Commit 7a3fb25 meets the clock by both figures. Its worst endpoint with ideal clocks is the
accumulator of the time base in ``stg_ptc`` (+26.14 ps), and the latest path of the layout estimate
runs into the flushed-count sum of ``stg_stat``. The window maximum forms its period length, 13 C, over
two register stages, one carry chain in each.

Commit c0fb8ac meets the clock by both figures. Its worst endpoint with ideal clocks is the free
line count of a background staging buffer (+32.46 ps), and the latest path of the layout estimate
is the update stage of ``stg_rx_stream``. The stream commit check no longer forms T plus the
lookahead, and a port whose request queue is empty is compared through the calendar's registered
bound, so the path that missed the clock on commit 07a2c6d is gone. The background job pools (16
jobs of 593 bits a port) and the admission add about 33,000 registers.

Commit 07a2c6d misses the clock by the pessimistic figure. Its worst path runs from the state
register of a replay port through the time that the guard band takes for a port whose next header
is missing, and the compare of that bound with the change time in the stream commit check
(``bound_split`` of ``stg_strm_regs``, -49.43 ps), and four endpoints of the replay line reader's
fetch counters follow (-18.20 to -0.27 ps). The layout estimate meets the clock with 71 ps to spare.
This is the second attempt at the figure on this release. The replay fixes of commit 1df3a67 first
left the seconds borrow of the step restart (``anchor_sec_borrow``) at -115.18 ps and the format
error address at -30.12 ps. Forming the low word of the 48-bit add and subtract of
``stg_replay_pkg`` in two 16-bit halves side by side mended both, and the next run showed the free
line count of the staging buffer (-71.42 ps, behind the late grant from the lanes) and the carry of
a receive counter (-62.01 ps, where synthesis had chained the all-ones compares of the middle
segments behind the low add). The staging buffer now sums the returned lines before the grant and
takes the grant by a late select, and each middle segment of ``stg_counter64`` keeps its all-ones
flag in a register. Each of those paths then met the clock, and the paths above were left, as the
known issues record.

Commit a503da9 holds the RTL of commit 47ef9a9, with capture replay and with the calendar engine
and the job stage split into modules. No endpoint misses the clock, so no path was changed. The
worst endpoint with ideal clocks is the seconds of the moved loop start in the step restart of
``stg_replay_emit`` (``anchor_sec_borrow``, +62.42 ps), a 48-bit subtract with borrow from the held
record. The latest path of the layout estimate is the update stage of ``stg_rx_stream``. Outside
``stg_replay`` the worst endpoints are the split change-time compares of the stream commit check
in ``stg_strm_req`` (``held_split``, +81.1 ps) and the receive CRC of ``stg_rx_port_data``
(+87.5 ps). The build has 33,119 registers more than release 1.1.
Every ``m_axi_*`` port has a maximum and a minimum delay, and synthesis reported no constraint line
that it could not apply.

The receive analyzer adds 78 memory macros of 2,048 x 39 bits to the full build (the live and
snapshot rows of ``stg_rx_stream``, 21 and 18 a bank) and about 30,000 registers in its four ports,
and the launch marks add two more such macros. Its worst paths at 501af8c are the update stage of
``stg_rx_stream`` and the CRC of ``stg_rx_port``, both with positive slack. On the RTL before the
guard band compare was split (commit 769e62d), the same synthesis gave -25.7 ps with ideal clocks
(TNS -64 ps) on the path from the guard band's frame end through the 80-bit bound compare and the
grant into the background sequencer of ``stg_stage``. Its seconds compare now runs a word ahead.

Of the 69,660 registers added since d08f2e3, about 46,000 are in ``stg_stat``: 13,164 in the
per-port flush queues and 32,768 written and copied flags of the per-port flush counter banks.
About 6,100 are the job counts per template copy of ``stg_strm``. The rest hold the step sequence
of the other units.

The paths that missed the clock in the static report were fixed in the RTL. The last column gives
the slack of the worst endpoint of the same path on commit d2fe0f1, or on cd4d1ed where marked,
where the report lists every endpoint within 300 ps of the clock in ``near.rpt``.

.. list-table::
   :header-rows: 1

   * - Path
     - Change
     - Before (ps)
     - d2fe0f1 (ps)
   * - ``stg_stat`` per-port counter add (``port_count``)
     - 64-bit counters add in 16-bit segments, each upper segment incremented beside the low add
       and picked by its carry
     - -55.4
     - above +300
   * - ``stg_stat`` counter bank update (``write_new``)
     - same-stream compare made a stage ahead, segmented add
     - -29.6
     - above +300
   * - ``stg_mac`` data share of the CRC (``r1_data_crc``)
     - data bytes and lane codes moved to the top of the word in the input stage, a stage ahead of
       the CRC tree
     - -43.6
     - above +300
   * - ``stg_ptc`` seconds normalize of the step target (``norm_sec``)
     - seconds plus one and offset plus one added a stage ahead of the compares that pick them
     - -36.5
     - above +300
   * - ``stg_ptc`` frequency adjustment multiply (``partial``)
     - four partial products by quarters of the gain, summed over two stages
     - -52.1
     - above +300
   * - ``stg_ptc`` clock accumulator (``acc``)
     - the fraction sum kept a word ahead in a register, so its carry only picks one of the two
       nanosecond sums
     - -89.9
     - above +300 (+60.2 into the fraction sum register)
   * - ``stg_ptc`` fraction sum register (``acc_frac_sum``)
     - the load word and its kind decided a cycle ahead in registers, and the increment of the next
       word and the fraction sum of a set or step registered a word ahead, so the loop holds one
       adder of two registers and the load picks after it
     - -177.5
     - above +300 (cd4d1ed)
   * - ``stg_ptc`` lead add of the step target (``lead_ns``)
     - the increment plus one kept in its own register, so the two nanosecond sums stay apart, and
       the fraction carry registered beside both sums
     - -41.1
     - above +300 (cd4d1ed)
   * - ``stg_stage`` staging bound into the guard band and the background start
     - the bound registered in ``stg_stage``
     - -407.2
     - above +300
   * - ``stg_hdr`` lane bound into the guard band and the background start
     - the bounds of all four sources registered together in ``stg_bg``
     - -196.8
     - above +300

The "Before" figures come from the runs of ``make synth`` in which each path was the worst of its
unit: d08f2e3 for the first four, d56f037 for the fraction sum register, and working trees of
2026-12-20 for the others. Synthesis does not give the same slack to an unchanged path when other
units change, so a path can move by about 200 ps between runs. On commit 895ef6d, after the
product of the increment and the lead had been shared, the fraction sum register missed again by
128 ps, because the selects of the load reached the adder through a net of 81 loads (synthesis
shares the adders of a register's alternatives, so the select stays in front of the carry chain),
and the lead add missed by 12 ps. On cd4d1ed the worst endpoints are the
background buffer's free count in ``stg_stage`` (+89.9 ps) and the word-to-word CRC loop of
``stg_mac`` (+126.2 ps).

The memories that are built from macros are listed below for commit d08f2e3. The flush counters
of ``stg_stat`` were absent then, because nothing wrote them, and synthesis removed them. Since
the step sequence was built they are kept per port, so that each port's flush queue drains at one
event every two cycles or faster whatever streams it names, and a read of ``SS_FLUSHED`` sums the
four ports. They add 32 fakeram7_2048x39 macros (4 ports, 2 banks, live and snapshot).

Capture replay adds the rows from "Replay prefetch buffers" down, as ``make synth`` built them on
commit a503da9. Each port has one of each. The prefetch buffers take 16 fakeram7_256x256 macros of
44,030 um\ :sup:`2` in all, and the four queues of a port are kept in flops, 4,502 bits a port and
18,008 bits in the full build.

.. list-table::
   :header-rows: 1

   * - Memory
     - Macro
     - Count
   * - Calendar banks (offset and stream, 4 ports, 2 banks)
     - fakeram7_2048x39
     - 64
   * - Descriptors
     - fakeram7_2048x39
     - 32
   * - Build state
     - fakeram7_2048x39
     - 16
   * - Sequence memory
     - fakeram7_2048x39
     - 4
   * - PRBS state
     - fakeram7_2048x39
     - 2
   * - Modifier definitions
     - fakeram7_256x256
     - 16
   * - Modifier lists (8 banks)
     - fakeram7_2048x39
     - 64
   * - Template bytes (16 banks)
     - fakeram7_2048x39
     - 16
   * - Template layouts
     - fakeram7_256x32
     - 16
   * - Staging buffers (4 ports, TT and BE, 2 banks)
     - fakeram7_256x32
     - 128
   * - Record queues (4 ports, TT and BE)
     - fakeram7_256x256
     - 8
   * - Launch counters, live and snapshot (2 banks)
     - fakeram7_2048x39
     - 20
   * - Timestamp FIFO
     - fakeram7_256x32
     - 8
   * - Replay prefetch buffers (4 ports, 2 banks of 256 x 512 bits)
     - fakeram7_256x256
     - 16
   * - Replay pending queue (16 x 184 bits)
     - flops
     - 4
   * - Replay row FIFO of the line reader (2 x 541 bits)
     - flops
     - 4
   * - Replay request FIFO (2 x 158 bits)
     - flops
     - 4
   * - Replay taken records of the line reader (4 x 40 bits)
     - flops
     - 4

Reduced build
-------------

Layout runs the stock OpenROAD-flow-scripts flow on the synthesized netlist with the settings in
``syn/config.mk``: a core at 55 % utilization, placement density 0.60 and a 2 um halo around each
macro. The flow optimizes at the slow corner (WC, 0.63 V, 100 C) and repairs and reports both WC
and the fast corner (BC, 0.77 V, 25 C). The fakeram macros have one Liberty view, which is read at
both corners, so their pin timing at BC is that of their one characterization point and not of the
fast corner. Recovery and removal checks are left out of the floorplan step, because the reset
nets are buffered only during placement and would otherwise hold the floorplan repair on
unbuffered reset fan-out. ``syn/signoff.tcl`` times the routed design with its extracted
parasitics at both corners and counts unrouted nets and the violations of the last detailed-route
iteration, and checks that every port other than the clocks has both delays. ``syn/pnr.sh``
fails if any net is unrouted, any violation is left, any slack is negative or a port delay is
missing.

Results
~~~~~~~

``make pnr`` runs the steps below in order, and fails if any of them fails. The figures are those
of commit 8156ac0, the release RTL, of commit 7a3fb25, with the admission by sampled windows, of
commit c0fb8ac, the RTL before the background admission by
sampled windows, of commit 07a2c6d, the first RTL of release 1.2, whose reduced
build has the replay port and the AXI4 read master beside the transmit and receive ports, and of
release 1.1 (commit 501af8c).

.. list-table::
   :header-rows: 1

   * - Figure
     - 8156ac0
     - 7a3fb25
     - c0fb8ac
     - 07a2c6d
     - 501af8c
     - Target
   * - Cells after synthesis
     - 425,141, of them 104,317 registers
     - 424,742, of them 104,264 registers
     - 422,339, of them 103,802 registers
     - 386,986, of them 94,837 registers
     - 351,275, of them 85,148 registers
     - ``pnr-synth``
   * - Memory macros
     - 274 (80 fakeram7_2048x39, 40 fakeram7_256x256, 154 fakeram7_256x32)
     - 272 (80 fakeram7_2048x39, 40 fakeram7_256x256, 152 fakeram7_256x32)
     - 272 (80 fakeram7_2048x39, 40 fakeram7_256x256, 152 fakeram7_256x32)
     - 272 (80 fakeram7_2048x39, 40 fakeram7_256x256, 152 fakeram7_256x32)
     - 268 (80 fakeram7_2048x39, 36 fakeram7_256x256, 152 fakeram7_256x32)
     - ``pnr-synth``
   * - Setup slack by the synthesis estimate (ps)
     - +3
     - +73
     - +105
     - +31
     - +5
     - ``pnr-synth``
   * - Design area after layout, utilization
     - 513,055 um\ :sup:`2`, 56 %
     - 512,366 um\ :sup:`2`, 56 %
     - 511,981 um\ :sup:`2`, 56 %
     - 505,088 um\ :sup:`2`, 56 %
     - 487,452 um\ :sup:`2`, 56 %
     - ``pnr-layout``
   * - Signal nets, unrouted nets
     - 544,113, 0
     - 535,120, 0
     - 537,032, 0
     - 494,549, 0
     - 448,231, 0
     - ``pnr-layout``
   * - Router DRC violations
     - 0
     - 0
     - 0
     - 0
     - 0
     - ``pnr-layout``
   * - Worst setup slack, WC and BC (ps)
     - +223.38, +935.76
     - +357.45, +945.44
     - +302.42, +984.81
     - +181.25, +715.38
     - +233.37, +1,222.04
     - ``pnr-layout``
   * - Worst hold slack, WC and BC (ps)
     - +33.37, +1.42
     - +28.34, +11.59
     - +38.02, +13.68
     - +30.72, +14.02
     - +35.68, +12.48
     - ``pnr-layout``
   * - Total negative slack, setup and hold, both corners (ps)
     - 0
     - 0
     - 0
     - 0
     - 0
     - ``pnr-layout``
   * - Ports without both a minimum and a maximum delay
     - 0
     - 0
     - 0
     - 0
     - 0
     - ``pnr-layout``
   * - Routed netlist against synthesized netlist
     - equivalent, register by register
     - equivalent, register by register
     - equivalent, register by register
     - equivalent, register by register
     - equivalent, register by register
     - ``pnr-equivalence``
   * - Routed netlist against RTL
     - equivalent
     - equivalent
     - equivalent
     - equivalent
     - equivalent
     - ``pnr-equivalence``
   * - Synthesized netlist from X through both resets
     - passed
     - passed
     - passed
     - passed
     - passed, without the AXI4 read master
     - ``pnr-reset-check``
   * - Top-level test ``one_port_one_stream`` on the synthesized netlist
     - passed
     - passed
     - passed
     - passed
     - passed
     - ``pnr-top-test``
   * - Top-level test ``rx_one_port`` on the synthesized netlist
     - passed
     - passed
     - passed
     - passed
     - passed
     - ``pnr-top-test``
   * - Top-level test ``rp_short_period`` on the synthesized netlist
     - passed
     - passed
     - passed
     - passed
     - not built then
     - ``pnr-top-test``

On commit 8156ac0 the hold repair after the clock tree found 4,169 endpoints short of hold and
inserted 14,263 buffers, and the repair after global routing found 1,061 and inserted 10,947 more.
The best-case hold slack of +1.42 ps is the smallest of the layouts so far. ``make pnr`` took 26
minutes with six threads, on a machine whose cores also ran simulations, a mutant run and the
formal and coverage steps. On commit 7a3fb25 the
hold repair after the clock tree found 3,858 endpoints short of hold and
inserted 11,088 buffers, and the repair after global routing found 896 and inserted 5,618 more.
``make pnr`` took 27 minutes with eight threads, on a machine whose cores also ran simulations.

On commit c0fb8ac, with the background job pool and the reset handshake of the register crossing,
the hold repair after the clock tree found 3,545 endpoints short of hold and inserted 10,858
buffers, and the repair after global routing 8,707 more. ``make pnr`` took 18 minutes with four
threads, on a machine whose other cores ran simulations.

The port delays of commit 07a2c6d are timed against the virtual clocks, which follow the clock
tree from clock tree synthesis on (see Constraints). ``clk_core`` reaches its 94,681 register pins
between 611 and 1,121 ps after its source. Before the hold repair after the tree, 3,724 endpoints
were short of hold, the worst the replay read data register ``beat_data`` at -365 ps, which is
timed against the earliest arrival of the tree, and the repair closed them with 14,673 buffers.
``make pnr`` took 35 minutes with four threads on four cores of its own (92 minutes of processor
time), while CI ran on the other cores.

The first layout with the replay port (commit 80ccda4) timed the ports against the ideal clock
edge. It ran with two threads on two shared cores and was still in global routing 2.5 hours later.
After clock tree synthesis its hold repair found 4,145 endpoints short of hold, the worst at
-843 ps, and left the replay read data register ``beat_data`` (512 bits, loaded from
``m_axi_rdata`` behind a minimum input delay of 100 ps) at -414 ps, because the rows around it had
no room for the hold fixes. The second attempt gave the port delays to the virtual clocks. It
passed on commit 78d81a0 (the RTL before the replay fixes of this release, setup +153.47 and
+782.31 ps, hold +26.67 and +11.92 ps at WC and BC, routed netlist equivalent to the RTL) and on
commit 1df3a67 (setup +290.77 and +913.65 ps, hold +39.76 and +14.46 ps), and then on commit
07a2c6d as in the table. A setting of the flow's own variable for the alignment, in place of the
hook, did not reach the stock flow (the Tools document of the tools folder).

On commit afde5b0 the worst crossing path at WC ran from the storage of the request FIFO of
``stg_host`` to a response register of the core side and arrived at 1,420 ps, against its bound of
2,560 ps. Hold is repaired to the margin of ``HOLD_SLACK_MARGIN``. ``make pnr`` took 41 minutes
with six threads on commit 501af8c, on six cores that the CI steps shared, and 26 minutes with
three threads on commit cd4d1ed, on a machine that ran the CI steps on its other cores. Earlier
commits also passed ``make pnr``: cd4d1ed (286,306 cells) with setup slacks of +292.74 and
+1,198.87 ps and hold slacks of +41.89 and +4.47 ps at WC and BC, afde5b0 with setup slacks of
+128.03 and +1,232.76 ps and hold slacks of +34.09 and +12.48 ps, and d2fe0f1 and d56f037 with
setup slacks of +286.17 and +245.10 ps and hold slacks of +7.57 and +0.39 ps at the corners where
each was smallest. Synthesis keeps every macro even where it finds the outputs unused, so that the reference and the netlist hold the same
macros.

Equivalence
~~~~~~~~~~~

The routed netlist (``6_final.v``, without fillers and taps) is first compared with the
synthesized netlist with registers paired one to one. It is then proved against a reference
written from the RTL, with the stages of synthesis as hints. The proof against the RTL holds under
these conditions:

* Registers are free, and the reference may power up in whatever state serves. Register bits
  that no reset sets were taken by synthesis to power up at the constant they hold (796 bits on
  commit afde5b0, not counted again since).
* An x of the reference may be any value. The reference has x where a FIFO of a depth that is not
  a power of two, or a row select of a single-row macro tile, is read past its end.
* With two clocks, glitches on clocks and resets and the clock-domain crossings are not checked.
* The macros are compared at their pins only.

Netlist simulation
~~~~~~~~~~~~~~~~~~

Both tests run the synthesized netlist with the ASAP7 cell models and the project's macro models,
without specify blocks, in four states and with every register starting at x.

The reset test (``dv/netlist/tb.sv``) holds both resets for 40 core cycles and then releases them
apart and off the clock edges. From the eighth core cycle of reset on, every control output must
be known: ``gmii_txc``, ``gmii_txd``, ``pps_out``, the AXI4-Lite ready and valid signals, ``irq``,
``m_axi_arvalid`` and ``m_axi_rready``, the response fields while a response is valid and the read
request fields while ``m_axi_arvalid`` is asserted. During reset every port must be idle, the
AXI4-Lite port must accept nothing and the AXI4 read master must neither request nor take data.
From core cycle 1,040 on, with no replay armed, ``m_axi_arvalid`` must stay low and
``m_axi_rready`` high. After 2,000 core cycles the test reads ``G_ID``, ``G_CFG_SIZE`` and
``G_CFG_PORTS`` against the reduced configuration and writes and reads back ``G_SCRATCH``. Idle
AXI4-Lite address and data lines and the inputs of the read master carry random known values.

The top-level tests run the top-level testbench on ``dv/netlist/stg_top.sv``, which stands in for
``stg_top`` and holds the netlist. With ``STG_TB_NETLIST`` defined the testbench takes the reduced
configuration, with its AXI4 memory model and replay reference, and ``make pnr-top-test`` runs
``one_port_one_stream``, ``rx_one_port`` and ``rp_short_period`` on it unchanged.
``rp_short_period`` is a short replay test that uses port 0 alone. It replays 8 records in
three loops from the memory model and checks every frame, its stamp and its timestamp entry
against the replay reference, and the replay counters and interrupt at the end.
