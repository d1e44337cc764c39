Seim-TG coverage
================

Line and branch coverage of the RTL and the cover points of the Seim-TG test plan are measured with
Verilator. It builds every unit testbench and the top-level testbench with coverage counters, runs
every unit testbench on its fixed seeds and runs a chosen set of the top-level tests.
``make coverage`` runs the whole measurement and is one step of ``make ci``. The rest of the flow
uses another simulator, which counts no line or branch coverage, so every testbench is kept running
in both simulators.

Measurement
-----------

Every testbench with a file list ``dv/unit/<name>/sim.f`` is built once and run on each seed of its
``seeds`` file, or on seeds 1 and 2 without one. A unit testbench whose file list reads no RTL
module, only packages, has nothing of the RTL to measure and is not built under coverage. This
leaves out ``replay_models``, the self-check of the reference models, which still runs in
``make test``. The top-level testbench ``dv/top/sim.f`` is built once and runs the lines of
``dv/coverage/top_runs`` (see Top-level runs below), each of which must be a line of
``dv/top/tests.list``. A run passes when it exits with status 0 and its last line is
``TEST PASSED``, and only the data of passing runs is merged. A testbench that does not build, or a
run that fails, fails ``make coverage``. A test listed in ``dv/known_failing.txt`` is reported as a
known failure instead, and its data is not merged. The capture check with tshark belongs to
``make test`` and is not repeated here.

A line is one of Verilator's line points, a block of statements that runs as a unit. A branch is
one arm of an ``if`` or of the conditional operator. A module that is built with several parameter
sets is counted once for each set, and the table adds them up per file. Packages and files of
continuous assignments only have no points.

The target is 90 % of the lines and 90 % of the branches of the RTL as a whole, after the
exclusions below, and every cover point of the test plan hit. The cover points are cover
properties and covergroups in ``dv/coverage/cover/``, bound into the units of each testbench that
builds them (``top.sv`` into ``stg_top``). ``dv/coverage/plan_points`` maps every point of the
test plan to the cover points that measure it, and a plan point is hit when all of them are.

The run writes these files to ``$(BUILD)/coverage/``:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - File
     - Contents
   * - ``table.txt``
     - Lines and branches per RTL file and in total
   * - ``misses.txt``
     - Every RTL line and branch point that no run reached, as file, line and kind
   * - ``cover_points.txt``
     - Every test plan point as hit, missed or not built, with the count of each cover point
   * - ``annotated/``
     - Annotated sources, with the count of every point
   * - ``report.txt``
     - Verilator's summary by instance and by module
   * - ``logs/``
     - One log per build and per run

Top-level runs
--------------

Every unit testbench runs on all its seeds, and the top-level testbench runs the seven lines of
``dv/coverage/top_runs``. These are the only top-level runs that count in the figures below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Reason for the run
   * - ``random_mix`` seed 1
     - Random traffic on four ports. It reaches one line of ``stg_mac`` that no other listed run
       reaches, and gives ``launch_late`` and ``injection_flushed_rewound`` a second run
   * - ``step_commits`` seed 1
     - ``step_before_swap`` and ``step_after_swap``, which only this test and ``reconfig`` reach
   * - ``cycle_overrun`` seed 1
     - ``launch_late``
   * - ``step_injected`` seed 1
     - ``injection_flushed_rewound``
   * - ``one_port_one_stream`` seed 1
     - ``commit_done_idle_calendar``
   * - ``rx_seconds`` seed 1
     - ``receive_seconds_six_refused``, which only this test reaches
   * - ``rp_background`` seed 1
     - ``replay_unknown_holds_background``, a background frame held back by an unknown replay
       time, which needs the guard band of the top level. ``rp_exact`` reaches it too, at more
       than twice the run time

The other top-level runs of ``make test`` are not run under coverage. They are every ``+long``
run, every seed past the first of a test, and every test that the list above leaves out. To
choose the list, every unit seed and the first line of every top-level test without ``+long`` (64
runs) were run under coverage once, on commit d9fbad8 with the unit testbenches as in Results
below. The unit testbenches alone reached 896 of the 927 lines, 1,276 of the 1,296 branches and
67 of the 72 test plan points. The 64 top-level runs added 11 lines, 6 branches and the other 5
points, and the six listed runs reach all of these. The 20 capture replay lines of
``dv/top/tests.list`` came after this choice. Their cover points are reached by the ``replay`` unit
testbench and ``rp_background``, and the other replay runs are not run under coverage. Outside
coverage, 14 of them were run in the simulator with the replay cover points counted, to find the
run for the last point.

A new top-level run is added to the list when it reaches a point that no listed run or unit
testbench reaches, or when a new cover point of the test plan needs it.

Sampling in the models
----------------------

The host and receiver models drive and sample through clocking blocks. Outputs change 1 ps after
the clock edge, inputs are sampled in the time step before it, and the host takes a handshake from
the sampled valid and ready together, as the slave sees them. Without this, most top-level tests
stopped in Verilator with a bulk host write that never completed. The host model wrote a valid
signal twice in one time step (low at the end of one access, high for the next), and Verilator
keeps the first of two nonblocking writes made in one step by a suspended process, so the next
access was lost. With clocking drives, an access started between two edges only begins after the
next edge, which is why the handshake is read from both sampled signals.

Resets and the ``pps_in`` pulse of the grandmaster model are driven 1 ps after a clock edge for the
same reason. A reset released in the step of the edge raced the reset synchronizers of the design,
and two pulses of ``pps_in`` back to back wrote it low and high in one step, so Verilator lost the
second pulse. The model now holds ``pps_in`` low for one edge after each pulse. The unit
testbenches of the synchronizers and of the asynchronous FIFO assert their resets 1 ps after an
edge of the clock of the side they reset, and start a reset high so that it falls after time 0.

Build
-----

Nearly all of the processor time of ``make coverage`` goes into building the models, so the
build does as little as it can without leaving out anything that the figures need. The times in
this section compare one build or run with and without a choice. Each was measured when the choice
was made and is recorded with the commit that made it (48d8064, 1a8a4ea, 814bf53, 845be2b and
57a02cf), and none was measured again since.

Verilator copies a module task into every call, and a class method it compiles once. The host
model's bus accesses and the larger configuration and check helpers of the top-level testbench are
therefore class methods behind module tasks of the same names, and each top-level test runs in a
fork branch of its own, which Verilator turns into a function of its own.

The top-level testbench is built with only the tests of ``dv/coverage/top_runs`` in it. Every test
of the dispatchers in ``dv/top`` that no listed run names gets a define ``STG_TB_SKIP_<test>``,
which takes its dispatch line, and with it the only call of its test task, out of the build. A run
of a test left out would end with ``unknown test`` and fail. The build of ``make test`` defines
none of them and keeps every test. With the six runs then listed the generated code of the top level
shrank from about 1,000,000 to 585,000 lines, and what is left is mostly the design at its full
size with its coverage counters.

Verilator's runtime library (``verilated.cpp`` and the coverage, timing and thread support) is the
same in every model, so it is compiled once, by the first build that gets to it, and copied into
the other builds, which link it unchanged. A build whose compiler commands for it differ compiles
its own. Before this each of the 22 builds compiled it again, at 20 to 30 seconds of processor
time each. The build uses no ccache, because the CI runs start from an empty cache.

The seeds of most unit testbenches run for seconds, so their models are compiled without
optimization, which takes about a third of the compile time at the default level. A unit
testbench whose seeds run longer names its level in a ``coverage_opt`` file in its folder (``bg``
and ``strm`` use ``-O1``). One generated file of ``strm`` took 8.6 s of processor time to compile
at ``-O0`` against 23.2 s at ``-O1``, but its seeds, which take about 20 s each at ``-O1``, ran
for more than 4 minutes each at ``-O0``, so it keeps ``-O1``. The top level keeps the default
level, because its runs are long. A generated file of more than 200,000 lines would still be
compiled without optimization.

Every unit model is compiled as one file (Verilator's ``__ALL.cpp``), without the parallel build
of one object per generated file. At ``-O0`` each generated file took about 0.9 s of processor time
however small it was, most of it for the headers, and the unit models had 668 such files. A unit
model of 300,000 generated lines or more (``strm`` and ``rx_port``) is still compiled one object
per file, so that its make keeps two jobs busy. The
``rx_stream`` build took 118 s of processor time in files and 30 s as one file, and ``lane`` 98 s
against 54 s, with the runtime library left out of both figures. The top level keeps one object
per file, which its make compiles two at a time.

The unit testbenches are verilated without Verilator's gate optimization (``-fno-gate``). In the
``host`` testbench that pass took 852 of the 875 s of processor time that verilation took, and it
inlined three signals. Without it verilation took 4 s and gave the same 177,000 lines of code. The
``rx_port`` testbench had taken 686 s of processor time to verilate. The top level keeps the
pass, because its runs are long.

The objects compiled without optimization hold their own copies of the runtime's inline helpers,
and the linker keeps the first copy it meets. Linked through Verilator's archive, those unoptimized
copies were kept, and a top-level run took about 45 % longer (``rx_source_rate`` 370 s against
255 s of one core). The objects compiled with optimization are therefore linked first.

Lint warnings are off in these builds, except ``IMPLICIT``. A cover bind that connects a signal
its target module does not have makes Verilator create an implicit net in the target, and the
cover point then watches that net and is never hit. Such a warning in a file of
``dv/coverage/cover/`` fails the build.

The top-level testbench is built first and the unit testbenches after it, largest first, and the
top-level runs start first, in the order of their list, which names the longest first. Under
``make ci`` the builds and runs take their jobs from the budget that all steps share. The output
gives the wall time and the processor time of every build and run, and their totals.

Exclusions
----------

``dv/coverage/exclusions`` lists every exclusion with its reason, and the build leaves those
lines without counters.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Lines
     - Reason
   * - ``rtl/lib/sim/*.sv``
     - Behavioral models of the ASAP7 fakeram macros. They stand in for the hard macros in
       simulation and are not taped out.
   * - ``rtl/lib/stg_ram_tile.sv`` 21 to 59
     - Constant functions that choose the macro and its tiling for localparams. They are evaluated
       during elaboration only.
   * - ``rtl/pay/stg_pay.sv`` 53 to 87
     - Constant functions that build the PRBS matrices for localparams. They are evaluated during
       elaboration only.
   * - ``rtl/rx/stg_rx_stream.sv`` 108 to 109 and 218 to 219
     - A record lost to a full port queue, and the overflow flag that it sets. A port sends a bank
       at most one record in nine cycles and the bank takes one in two, so a queue never holds
       more than one of its two entries. The record queue proof shows that no queue fills, and
       the ``queue_never_overflows`` assertion holds in every test.

Results
-------

The figures below were measured by ``make coverage`` as a step of one ``.ci/run`` of commit
f75db41, with two jobs on two pinned cores, over every unit testbench but ``replay_models`` and
the seven top-level runs of the list. Every build and every run passed. In that run
``stg_bg_admit.sv`` reached 42 of 42 lines and 103 of 104 branches, ``stg_hdr_lane.sv`` 37 of 37
lines and 92 of 94 branches, ``stg_strm_job.sv`` 36 of 36 lines and 57 of 58 branches, and
``stg_bg_engine.sv``, ``stg_stage.sv``, ``stg_stage_rewind.sv``, ``stg_cal.sv`` and
``stg_cal_engine.sv`` every line and branch. The builds and
runs were not timed one by one in that run, and the other figures per file and the times below
come from the runs of commits 07a2c6d and e46c7e9.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Target
     - Result
   * - RTL lines
     - 90 %
     - 97.7 % (1,127 of 1,154)
   * - RTL branches
     - 90 %
     - 99.0 % (1,661 of 1,678)
   * - Test plan cover points
     - all hit
     - 85 of 85 hit
   * - Top-level runs
     - all pass
     - 7 of 7 pass
   * - Builds
     -
     - 22 on commit 07a2c6d, 2,169 s of processor time, the runtime library 24 s of it
   * - Runs
     -
     - 59 on commit 07a2c6d, 854 s of processor time
   * - ``make coverage`` in all
     -
     - 1,193 s wall time beside the other steps

The processor time of each build in the run of commit e46c7e9 was this, in seconds. The ``strm``
model has more than 300,000 generated lines, so it is compiled in parts at ``-O1``, and its parts
ran side by side. Its seeds had taken 274 to 329 s of processor time each at ``-O0``, against about
20 s at ``-O1``.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Testbench
     - Build, processor s
   * - ``top``
     - 1,078
   * - ``strm``
     - 641
   * - ``rx_port``
     - 255
   * - ``lane``
     - 71
   * - ``cal``
     - 42
   * - ``bg``
     - 42
   * - ``replay``
     - 38
   * - ``host``
     - 36
   * - ``rx_stream``
     - 30
   * - ``rx_stream_reduced``
     - 26
   * - ``stat``
     - 18
   * - ``ptc``
     - 18
   * - ``stage``
     - 17
   * - ``mac``
     - 12
   * - ``cal_anchor``
     - 8
   * - ``lib_ram_macro``
     - 6
   * - ``lib_ram``
     - 6
   * - ``lib_fifo``
     - 5
   * - ``lib_afifo_reset``
     - 5
   * - ``lib_afifo``
     - 5
   * - ``lib_sync``
     - 4

In the two-core ``.ci/run`` of commit 50e8c16, which still compiled ``strm`` at ``-O0`` and each
unit model one object per generated file, the step took 3,859 s of wall time and 3,818 s of
processor time (2,152 s of builds and 1,666 s of runs) with the same figures.

The figures per file of the run of commit 07a2c6d are these.

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - File
     - Lines, % (hit/total)
     - Branches, % (hit/total)
   * - ``rtl/bg/stg_bg.sv``
     - 100.0 (4/4)
     - 100.0 (8/8)
   * - ``rtl/bg/stg_bg_engine.sv``
     - 100.0 (49/49)
     - 100.0 (44/44)
   * - ``rtl/cal/stg_cal.sv``
     - 100.0 (1/1)
     - 100.0 (8/8)
   * - ``rtl/cal/stg_cal_anchor.sv``
     - 91.7 (11/12)
     - 100.0 (20/20)
   * - ``rtl/cal/stg_cal_bank.sv``
     - 100.0 (2/2)
     - 100.0 (10/10)
   * - ``rtl/cal/stg_cal_engine.sv``
     - no points
     - no points
   * - ``rtl/cal/stg_cal_pkg.sv``
     - no points
     - no points
   * - ``rtl/cal/stg_cal_regs.sv``
     - 100.0 (32/32)
     - 100.0 (42/42)
   * - ``rtl/cal/stg_cal_swap.sv``
     - 100.0 (16/16)
     - 100.0 (38/38)
   * - ``rtl/cal/stg_cal_walk.sv``
     - 100.0 (29/29)
     - 100.0 (34/34)
   * - ``rtl/csum/stg_csum.sv``
     - 100.0 (21/21)
     - 100.0 (40/40)
   * - ``rtl/hdr/stg_hdr.sv``
     - 100.0 (26/26)
     - 98.1 (53/54)
   * - ``rtl/hdr/stg_hdr_lane.sv``
     - 100.0 (35/35)
     - 97.7 (84/86)
   * - ``rtl/hdr/stg_lane_pkg.sv``
     - no points
     - no points
   * - ``rtl/host/stg_host.sv``
     - 100.0 (2/2)
     - 100.0 (2/2)
   * - ``rtl/host/stg_host_axi.sv``
     - 100.0 (12/12)
     - 100.0 (30/30)
   * - ``rtl/host/stg_host_core.sv``
     - 98.5 (66/67)
     - 100.0 (44/44)
   * - ``rtl/lib/stg_afifo.sv``
     - 100.0 (6/6)
     - 100.0 (10/10)
   * - ``rtl/lib/stg_counter64.sv``
     - 100.0 (5/5)
     - 100.0 (6/6)
   * - ``rtl/lib/stg_fifo.sv``
     - 100.0 (6/6)
     - 100.0 (8/8)
   * - ``rtl/lib/stg_ram_sp.sv``
     - 100.0 (3/3)
     - 100.0 (4/4)
   * - ``rtl/lib/stg_ram_tile.sv``
     - 100.0 (1/1)
     - 100.0 (2/2)
   * - ``rtl/lib/stg_reset_sync.sv``
     - 100.0 (1/1)
     - 100.0 (2/2)
   * - ``rtl/lib/stg_sync.sv``
     - 100.0 (1/1)
     - 100.0 (2/2)
   * - ``rtl/mac/stg_mac.sv``
     - 91.7 (44/48)
     - 98.3 (59/60)
   * - ``rtl/pay/stg_pay.sv``
     - 94.1 (16/17)
     - 100.0 (12/12)
   * - ``rtl/ptc/stg_ptc.sv``
     - 91.4 (85/93)
     - 98.6 (73/74)
   * - ``rtl/replay/stg_replay.sv``
     - 100.0 (18/18)
     - 100.0 (34/34)
   * - ``rtl/replay/stg_replay_buf.sv``
     - 100.0 (5/5)
     - 100.0 (4/4)
   * - ``rtl/replay/stg_replay_emit.sv``
     - 100.0 (21/21)
     - 100.0 (70/70)
   * - ``rtl/replay/stg_replay_fetch.sv``
     - 100.0 (8/8)
     - 100.0 (16/16)
   * - ``rtl/replay/stg_replay_lines.sv``
     - 100.0 (10/10)
     - 100.0 (16/16)
   * - ``rtl/replay/stg_replay_parse.sv``
     - 86.7 (26/30)
     - 86.4 (19/22)
   * - ``rtl/replay/stg_replay_pkg.sv``
     - no points
     - no points
   * - ``rtl/replay/stg_replay_port.sv``
     - 98.0 (48/49)
     - 100.0 (20/20)
   * - ``rtl/rx/stg_rx.sv``
     - 100.0 (2/2)
     - no points
   * - ``rtl/rx/stg_rx_pkg.sv``
     - no points
     - no points
   * - ``rtl/rx/stg_rx_port.sv``
     - 100.0 (19/19)
     - 97.6 (41/42)
   * - ``rtl/rx/stg_rx_port_data.sv``
     - 100.0 (8/8)
     - 100.0 (18/18)
   * - ``rtl/rx/stg_rx_port_frame.sv``
     - 100.0 (14/14)
     - 100.0 (20/20)
   * - ``rtl/rx/stg_rx_port_pkg.sv``
     - no points
     - no points
   * - ``rtl/rx/stg_rx_row_update.sv``
     - 100.0 (12/12)
     - 100.0 (18/18)
   * - ``rtl/rx/stg_rx_sig.sv``
     - 100.0 (20/20)
     - 100.0 (10/10)
   * - ``rtl/rx/stg_rx_sig_diff.sv``
     - 100.0 (4/4)
     - 100.0 (8/8)
   * - ``rtl/rx/stg_rx_stream.sv``
     - 100.0 (19/19)
     - 100.0 (32/32)
   * - ``rtl/rx/stg_rx_stream_bank.sv``
     - 100.0 (30/30)
     - 100.0 (34/34)
   * - ``rtl/stage/stg_stage.sv``
     - 100.0 (12/12)
     - 100.0 (30/30)
   * - ``rtl/stage/stg_stage_buf.sv``
     - 100.0 (23/23)
     - 98.1 (53/54)
   * - ``rtl/stage/stg_stage_rewind.sv``
     - 100.0 (1/1)
     - 100.0 (8/8)
   * - ``rtl/stat/stg_stat.sv``
     - 98.0 (49/50)
     - 95.9 (71/74)
   * - ``rtl/stat/stg_stat_pkg.sv``
     - no points
     - no points
   * - ``rtl/stat/stg_stat_strm.sv``
     - 100.0 (8/8)
     - 100.0 (28/28)
   * - ``rtl/stat/stg_stat_ts.sv``
     - 100.0 (2/2)
     - 100.0 (12/12)
   * - ``rtl/stg_pkg.sv``
     - no points
     - no points
   * - ``rtl/stg_regmap_pkg.sv``
     - no points
     - no points
   * - ``rtl/stg_top.sv``
     - no points
     - no points
   * - ``rtl/strm/stg_prbs_jump_table.sv``
     - no points
     - no points
   * - ``rtl/strm/stg_strm.sv``
     - 100.0 (10/10)
     - 100.0 (10/10)
   * - ``rtl/strm/stg_strm_draw.sv``
     - 100.0 (18/18)
     - 100.0 (18/18)
   * - ``rtl/strm/stg_strm_job.sv``
     - 100.0 (29/29)
     - 98.0 (49/50)
   * - ``rtl/strm/stg_strm_jump.sv``
     - 50.0 (4/8)
     - 100.0 (4/4)
   * - ``rtl/strm/stg_strm_mark.sv``
     - 100.0 (10/10)
     - 100.0 (22/22)
   * - ``rtl/strm/stg_strm_next.sv``
     - 100.0 (25/25)
     - 96.7 (29/30)
   * - ``rtl/strm/stg_strm_out.sv``
     - 100.0 (5/5)
     - 100.0 (10/10)
   * - ``rtl/strm/stg_strm_pkg.sv``
     - no points
     - no points
   * - ``rtl/strm/stg_strm_rand.sv``
     - 100.0 (11/11)
     - 100.0 (6/6)
   * - ``rtl/strm/stg_strm_regs.sv``
     - 100.0 (58/58)
     - 100.0 (74/74)
   * - ``rtl/strm/stg_strm_req.sv``
     - 100.0 (37/37)
     - 100.0 (58/58)

Files without points (``stg_top.sv``, ``stg_cal_engine.sv``, the packages and the PRBS jump table)
hold only declarations, instances and continuous assignments, and are listed with no points.

Uncovered code
--------------

``$(BUILD)/coverage/misses.txt`` lists every point that no run reached. The 25 lines and 15
branches fall in these files. The reasons have not been traced one by one in this measurement.

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - File
     - Lines missed
     - Branches missed
   * - ``rtl/ptc/stg_ptc.sv``
     - 8
     - 1
   * - ``rtl/replay/stg_replay_parse.sv``
     - 4
     - 3
   * - ``rtl/mac/stg_mac.sv``
     - 4
     - 1
   * - ``rtl/stat/stg_stat.sv``
     - 1
     - 3
   * - ``rtl/strm/stg_strm_jump.sv``
     - 4
     - 0
   * - ``rtl/hdr/stg_hdr_lane.sv``
     - 0
     - 2
   * - ``rtl/cal/stg_cal_anchor.sv``
     - 1
     - 0
   * - ``rtl/hdr/stg_hdr.sv``
     - 0
     - 1
   * - ``rtl/host/stg_host_core.sv``
     - 1
     - 0
   * - ``rtl/pay/stg_pay.sv``
     - 1
     - 0
   * - ``rtl/replay/stg_replay_port.sv``
     - 1
     - 0
   * - ``rtl/rx/stg_rx_port.sv``
     - 0
     - 1
   * - ``rtl/stage/stg_stage_buf.sv``
     - 0
     - 1
   * - ``rtl/strm/stg_strm_job.sv``
     - 0
     - 1
   * - ``rtl/strm/stg_strm_next.sv``
     - 0
     - 1

The missed lines of ``stg_mac`` (``patch_kind``) and ``stg_strm_jump`` (``seed``) lie in functions
that are called with constants, which Verilator may fold during the build so that they are never
counted. They are candidates for an exclusion once that is confirmed.

Cover points
------------

Each test plan point is measured by the cover points that ``dv/coverage/plan_points`` names. Points
that need state from two units are read at the unit that holds the decision, and the step points
read the step sequence signals of the staging, lane, stream and calendar units. All 84 were hit in
the run of commit e46c7e9. The 1 s cycle is committed by a directed case of the ``cal`` unit
testbench, and the flushed injected frame by the top-level test ``step_injected``, which steps the
clock forward and back while frames with a bad FCS, from a stream that injects into every frame, are
staged.

These points are measured with limits:

* ``calendar_entries_all`` counts a full calendar of the build's size. It is hit only in the
  ``cal`` unit testbench, whose calendars hold 64 entries. No top-level test runs a calendar of
  8,192 entries.
* ``injection_flushed_rewound`` recognizes an injected frame by its bad FCS flag, by its runt or
  oversize length, or by a sequence number past the row that the flush rewinds to. A frame flushed
  from the lane carries only its length, so there only runts and oversize frames are recognized.
* ``request_dropped`` counts every drop together and does not tell the drop reasons apart.
* The modifier wrap points are predicted in the job stage from the stored value and the modifier
  definition, as the Seim-TG interface specification states the wrap, and not read from the
  result.

Receive points
--------------

The receive points are bound into ``stg_rx_port_frame``, ``stg_rx_sig``, ``stg_rx_row_update``,
``stg_rx_stream_bank`` and ``stg_rx_stream``. The unit testbenches ``rx_port``, ``rx_stream``
and ``rx_stream_reduced`` read ``rtl/rx/rx.f``, so they carry the points as well as the
top-level testbench does. They are read as follows:

* A start in lane 4 is the first data word of a frame taken in the shifted view of
  ``stg_rx_port_frame``. ``receive_terminate_start_one_word`` also needs a word at the pins, in
  the four cycles before, with a terminate in lanes 0 to 3 and a start in lane 4.
* The sequence points classify the record against the row at the input of
  ``stg_rx_row_update``, by the per-stream rules of the Seim-TG interface specification, before
  the update is made. A number below the first number is less than 64 behind the next expected
  number but older than the first number received, so that the window is not yet full.
* ``receive_first_after_clear`` is an update marked first for a row that was updated before.
  Only ``R_CLEAR`` takes the seen flag of such a row away.
* ``receive_seconds_five`` and ``receive_seconds_six_refused`` take the launch seconds of each
  enabled candidate when the frame summary is formed, and carry them to the frame's result.
* The snapshot and clear points count a write in the issue cycle of an update and in the cycle
  after it. A snapshot and a clear act on every stream, so the update is always of a stream
  that they touch.
* ``receive_queue_deepest`` is one record in each of the four port queues of a bank at once.
  That is the deepest the tests reach, and no queue ever holds two records, which the
  ``queue_holds_one`` assertion checks and the record queue proof shows. The fourth of those
  records waits 7 cycles or more (``receive_record_wait_longest``) against a bound of 8.
* ``receive_four_ports_one_stream`` and ``receive_queue_deepest`` count only in builds with
  several ports, because with one port they would hold for every record.

The figures of the receive files are those of the per-file table under Results.

In an earlier measurement over the unit testbenches alone, the one missed branch of
``stg_rx_port`` was the low-word read of a stream figure past the streams of the build. The stream
window holds 4,096 streams, so that branch is reached only in a build with fewer streams, and no
testbench builds the receive port at the reduced size. The missed branch of the run of commit
e46c7e9 was not traced again. In that earlier measurement every receive point but
``receive_seconds_six_refused`` was hit by the unit testbenches. That point is meant for the
top-level test ``rx_seconds``, because the ``rx_port`` testbench sends launch times no more than
2^32 ns before arrival.
