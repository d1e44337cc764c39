Seim-TG implementation
======================

The full build (four ports, 4,096 streams, 8,192 entries per port) is synthesized and timed at the
slow corner. The reduced build (one port, 512 streams, 1,024 entries, ``syn/stg_top_reduced.sv``)
is placed and routed, proved equal to its RTL and simulated as a netlist. Both use the ASAP7
reference flow with the regular threshold cells. Memories over 4,096 bits are built from the
PDK's fakeram macros behind the RAM wrapper (``STG_ASAP7_MACROS``). Which program runs each step,
and its version, is listed in ``tools/README.rst``.

The layout figures below were measured on commit ccc9e0b, and the full-build figures on the
commits named in their table. Each one names the make target that produced it.

Constraints
-----------

The constraints are in ``syn/constraints.sdc``, in picoseconds. Every port has a minimum and a
maximum delay. The resets and ``pps_in`` reach only synchronizers, so their paths are cut. The two
clocks are asynchronous to each other, and the only crossings are the register FIFOs of
``stg_host``, the PPS input and the reset synchronizers.

.. list-table::
   :header-rows: 1

   * - Clock or ports
     - Period or delay (ps)
   * - ``clk_core``
     - period 2,560
   * - ``clk_host``
     - period 10,000
   * - AXI4-Lite inputs (``clk_host``)
     - max 3,000, min 300
   * - AXI4-Lite outputs and ``irq`` (``clk_host``)
     - max 3,000, min 0
   * - ``gmii_txd``, ``gmii_txc``, ``pps_out`` (``clk_core``)
     - max 640, min 0
   * - ``rst_core_n``, ``pps_in`` (``clk_core``)
     - max 640, min 100
   * - ``rst_host_n`` (``clk_host``)
     - max 3,000, min 300

Full build
----------

``make synth`` synthesizes ``stg_top`` with ``STG_CFG_FULL`` at the slow corner (SS, regular
threshold) and writes its reports to ``build/synth/``. Synthesis gives two setup figures. The
estimate of the layout counts the buffers, wires and clock tree that layout will add. The static
timing report takes ideal clocks and wires by fan-out alone, before any buffer is placed, so it is
the pessimistic one. The table gives both for the RTL of commit d08f2e3, and the earlier figures
of commit ccc9e0b, before the calendar and stream paths were pipelined, beside them.

.. list-table::
   :header-rows: 1

   * - Figure
     - d08f2e3
     - ccc9e0b
     - Target
   * - Cells
     - 653,111
     - 643,834
     - ``synth``
   * - Registers
     - 151,480
     - 149,791
     - ``synth``
   * - Area, all cells (um\ :sup:`2`)
     - 948,111
     - 946,639
     - ``synth``
   * - Worst setup slack at the slow corner, layout estimate (ps)
     - +97
     - +85
     - ``synth``
   * - Worst setup slack at the slow corner, ideal clocks and no buffers (ps)
     - -55.4
     - -107.2
     - ``synth``
   * - Total negative setup slack, ideal clocks and no buffers (ps)
     - -378
     - -2,381
     - ``synth``

On commit d08f2e3 the worst paths before repair are in ``stg_stat`` (the per-port counter adds,
-55 ps, and the counter bank update, -30 ps), ``stg_mac`` (the data part of the CRC from the
last-lane select, -44 ps) and ``stg_ptc`` (the seconds normalize of the step target, -36 ps). The
per-unit list below was made on commit ccc9e0b and has not been made again.

The memories that are built from macros are listed below. The flush counters of ``stg_stat`` are
absent because nothing writes them until the step flush is built, so synthesis removes them.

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

Paths over the clock
~~~~~~~~~~~~~~~~~~~~

The netlist of ``make synth`` was timed again with the same libraries and constraints, with ideal
clocks and no buffers, and every data endpoint with negative setup slack was listed. There are 83.
They are listed below by unit with the worst path of each. Recovery checks on the unbuffered reset
nets are left out, because their buffers are placed in layout. A path that misses the clock is
fixed in the RTL of its unit, never by a longer clock.

.. list-table::
   :header-rows: 1

   * - Unit
     - Endpoints
     - Worst slack (ps)
     - Path and logic
   * - ``stg_cal`` registers
     - 12
     - -496.9
     - ``host_wdata`` feeds its own hold multiplexer and the write data pins of 32 calendar
       macros from one small driver. It is fan-out that layout buffers, not logic depth.
   * - ``stg_cal`` anchor
     - 16
     - -107.2
     - ``u_anchor.state`` decode selects the operands of the partial sum into ``sum``.
   * - ``stg_ptc``
     - 51
     - -62.6
     - ``inc`` to ``acc``: the one-cycle clock accumulator add with its carry chain.
   * - ``stg_cal`` lookahead limit
     - 1
     - -29.5
     - ``limit_sum`` compared with 10\ :sup:`9`, the nanosecond subtract and the seconds carry into
       ``limit``.
   * - ``stg_stat`` stream counters
     - 3
     - -18.1
     - ``write_stream`` same-stream bypass compare (193 loads) in front of the 64-bit counter
       add into ``write_new``.

The layout estimate of the same run places buffers on these nets and meets the clock by 85 ps. No
layout of the full build was run.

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

``make pnr`` runs the steps below in order, and fails if any of them fails.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
     - Target
   * - Cells after synthesis
     - 227,992, of them 55,432 registers
     - ``pnr-synth``
   * - Memory macros
     - 242 (80 fakeram7_2048x39, 22 fakeram7_256x256, 140 fakeram7_256x32)
     - ``pnr-synth``
   * - Setup slack by the synthesis estimate (ps)
     - +89
     - ``pnr-synth``
   * - Die area (um\ :sup:`2`)
     - 764,523
     - ``pnr-layout``
   * - Standard cells after layout, without fillers
     - 334,373 (40,668 um\ :sup:`2`)
     - ``pnr-layout``
   * - Signal nets, unrouted nets
     - 288,835, 0
     - ``pnr-layout``
   * - Router DRC violations
     - 0
     - ``pnr-layout``
   * - Worst setup slack, WC and BC (ps)
     - +296.89, +1,373.06
     - ``pnr-layout``
   * - Worst hold slack, WC and BC (ps)
     - +36.20, +11.55
     - ``pnr-layout``
   * - Total negative slack, setup and hold, both corners (ps)
     - 0
     - ``pnr-layout``
   * - Ports without both a minimum and a maximum delay
     - 0 of 209
     - ``pnr-layout``
   * - Routed netlist against synthesized netlist
     - equivalent, register by register
     - ``pnr-equivalence``
   * - Routed netlist against RTL
     - equivalent
     - ``pnr-equivalence``
   * - Synthesized netlist from X through both resets
     - passed
     - ``pnr-reset-check``
   * - Top-level test ``one_port_one_stream`` on the synthesized netlist
     - passed, 14 TT frames
     - ``pnr-top-test``

The worst setup path at WC runs from ``end_q`` to ``fits_q`` in the guard band of ``stg_bg``. The
worst hold path at BC ends on the data pins of a staging buffer macro. Hold is repaired to 20 ps
of slack (``HOLD_SLACK_MARGIN``). Without that margin the same netlist missed hold at BC by
2.00 ps on two paths into the ``stg_stat`` snapshot copy macro, whose Liberty hold time is 50 ps.

The run measured here was resumed from the placed design of the run without the margin. The
margin acts only in the repairs from clock tree synthesis on, so the result is that of a full run.
A full layout took 23 to 40 minutes with eight threads, depending on the load of the machine. Synthesis keeps every macro even where it finds
the outputs unused (``--keep-macros`` in ``tools/pnr.mk``), so that the reference and the netlist
hold the same 242 macros. The flush counters of ``stg_stat`` are such macros in this build.

Equivalence
~~~~~~~~~~~

The routed netlist (``6_final.v``, without fillers and taps) is first compared with the
synthesized netlist with registers paired one to one. It is then proved against a reference
written from the RTL, with the stages of synthesis as hints. The proof against the RTL holds under
these conditions:

* Registers are free, and the reference may power up in whatever state serves. 796 register bits
  that no reset sets were taken by synthesis to power up at the constant they hold.
* An x of the reference may be any value. The reference has x where a FIFO of a depth that is not
  a power of two, or a row select of a single-row macro tile, is read past its end.
* With two clocks, glitches on clocks and resets and the clock-domain crossings are not checked.
* The 242 macros are compared at their pins only.

Netlist simulation
~~~~~~~~~~~~~~~~~~

Both tests run the synthesized netlist with the ASAP7 cell models and the project's macro models,
without specify blocks, in four states and with every register starting at x.

The reset test (``dv/netlist/tb.sv``) holds both resets for 40 core cycles and then releases them
apart and off the clock edges. From the eighth core cycle of reset on, every control output must
be known: ``gmii_txc``, ``gmii_txd``, ``pps_out``, the AXI4-Lite ready and valid signals and
``irq``, and the response fields while a response is valid. During reset every port must be idle
and the AXI4-Lite port must accept nothing. After 2,000 core cycles the test reads ``G_ID``,
``G_CFG_SIZE`` and ``G_CFG_PORTS`` against the reduced configuration and writes and reads back
``G_SCRATCH``. Idle AXI4-Lite address and data lines carry random known values.

The top-level test runs the top-level testbench on ``dv/netlist/stg_top.sv``, which stands in for
``stg_top`` and holds the netlist. It needs the testbench to take the reduced configuration when
``STG_TB_NETLIST`` is defined, which it does not yet do, so ``make pnr-top-test`` fails at
elaboration. The pass above was measured with that change applied to a copy of the testbench.
