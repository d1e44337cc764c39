Seim-TG coverage
================

Line and branch coverage of the RTL is measured with Verilator, which builds every unit
testbench and the top-level testbench with coverage counters and runs them on their fixed seeds.
``make coverage`` runs the whole measurement, and the figures on this page come from one such run
of the repository as it stands. The rest of the flow uses another simulator, which counts no line
or branch coverage, so the testbenches are also kept building in Verilator for this step.

Measurement
-----------

Every testbench with a file list ``dv/unit/<name>/sim.f`` is built once and run on each seed of
its ``seeds`` file, or on seeds 1 and 2 without one. The top-level testbench ``dv/top/sim.f`` is
built once and runs every line of ``dv/top/tests.list``. A run counts when it exits with status 0
and its last line is ``TEST PASSED``, and only the data of such runs is merged. A testbench that
does not build, or a run that fails, fails ``make coverage``.

A line is one of Verilator's line points, a block of statements that runs as a unit. A branch is
one arm of an ``if`` or of the conditional operator. A module that is built with several parameter
sets is counted once for each set, and the table adds them up per file. Packages and files of
continuous assignments only have no points.

The target is 90 % of the lines and 90 % of the branches of the RTL as a whole, after the
exclusions below, and every cover point of the Seim-TG test plan hit. The cover points are
measured by cover properties and covergroups in ``dv/coverage/cover/``, which are bound into the
units of each testbench that builds them. ``dv/coverage/plan_points`` maps every point of the test
plan to its measurement, or says why it has none yet.

The run writes these files to ``build/coverage/``:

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
     - Every test plan cover point as hit, missed, not built or not measured, with its counts
   * - ``annotated/``
     - Annotated sources, with the count of every point
   * - ``report.txt``
     - Verilator's summary by instance and by module
   * - ``logs/``
     - One log per build and per run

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

Testbenches
-----------

Every unit testbench and the top-level testbench build in Verilator. Most top-level tests fail
there, so the top level adds little to the figures.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Testbench
     - Result in Verilator
   * - ``bg``, ``cal``, ``cal_anchor``, ``host``, ``lane``, ``lib_afifo``, ``lib_fifo``,
       ``lib_ram``, ``lib_ram_macro``, ``mac``, ``ptc``, ``stage``, ``stat``, ``strm``
     - Built and passed on every seed, and merged. ``strm`` has also failed in an earlier build
       (see below).
   * - ``lib_afifo_reset``
     - Seed 1 fails: ``wr_ready high while the write side is in reset`` at 41,114 ns. The
       harness samples ``wr_ready`` at the clock edge at which the write reset is asserted, so
       the check depends on event order. Seed 2 passes and is merged.
   * - ``lib_sync``
     - Both seeds fail at time 0 with ``stg_sync 2 stages in reset: q 000, expected 101``.
       Verilator starts ``rst_n`` at 0, so the reset assigned at time 0 makes no falling edge and
       the asynchronous reset never fires. The synchronizers are still measured through the
       other testbenches.
   * - top level
     - ``self_crc``, ``self_loopback``, ``self_loopback_fault`` and the two register scripts pass
       and are merged. ``line_rate`` ran past the 600 s limit, and every other test stops with
       ``host: bulk write stalled after 188 of 191`` from the AXI4-Lite host model.
       ``one_port_one_stream`` seed 1 passes in the project simulator, so the stall is specific to
       the Verilator build.

Verilator builds the top-level testbench without C++ optimization, because its test sequence
becomes one function of about 400,000 lines that the compiler did not finish optimizing in 15
minutes. The top-level runs are slower for it.

The ``strm`` testbench failed on seeds 3, 9 and 10 in one build with ``commit finished while
requests before the change time were queued``. The same seeds passed in another build and in
a build of the same testbench with one added ``$display``, which points to an ordering race.
Verilator warns that ``tt_req_valid`` in that testbench is driven from blocks with different
clocking.

Results
-------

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
     - 100.0 (43/43)
     - 100.0 (38/38)
   * - ``rtl/cal/stg_cal.sv``
     - 100.0 (4/4)
     - 50.0 (1/2)
   * - ``rtl/cal/stg_cal_anchor.sv``
     - 91.7 (11/12)
     - 100.0 (20/20)
   * - ``rtl/cal/stg_cal_engine.sv``
     - 97.7 (42/43)
     - 100.0 (78/78)
   * - ``rtl/cal/stg_cal_regs.sv``
     - 100.0 (32/32)
     - 100.0 (42/42)
   * - ``rtl/csum/stg_csum.sv``
     - 100.0 (21/21)
     - 100.0 (40/40)
   * - ``rtl/hdr/stg_hdr.sv``
     - 100.0 (23/23)
     - 97.9 (47/48)
   * - ``rtl/hdr/stg_hdr_lane.sv``
     - 100.0 (26/26)
     - 96.8 (60/62)
   * - ``rtl/host/stg_host.sv``
     - 100.0 (2/2)
     - 100.0 (2/2)
   * - ``rtl/host/stg_host_axi.sv``
     - 100.0 (12/12)
     - 100.0 (30/30)
   * - ``rtl/host/stg_host_core.sv``
     - 96.9 (63/65)
     - 100.0 (42/42)
   * - ``rtl/lib/stg_afifo.sv``
     - 100.0 (6/6)
     - 100.0 (10/10)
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
     - 93.8 (45/48)
     - 98.3 (59/60)
   * - ``rtl/pay/stg_pay.sv``
     - 94.1 (16/17)
     - 100.0 (12/12)
   * - ``rtl/ptc/stg_ptc.sv``
     - 89.7 (70/78)
     - 98.3 (57/58)
   * - ``rtl/stage/stg_stage.sv``
     - 100.0 (3/3)
     - 100.0 (12/12)
   * - ``rtl/stage/stg_stage_buf.sv``
     - 100.0 (16/16)
     - 100.0 (36/36)
   * - ``rtl/stat/stg_stat.sv``
     - 96.0 (48/50)
     - 88.6 (62/70)
   * - ``rtl/stat/stg_stat_strm.sv``
     - 100.0 (8/8)
     - 100.0 (26/26)
   * - ``rtl/stat/stg_stat_ts.sv``
     - 100.0 (2/2)
     - 100.0 (12/12)
   * - ``rtl/strm/stg_strm.sv``
     - 100.0 (7/7)
     - 100.0 (4/4)
   * - ``rtl/strm/stg_strm_job.sv``
     - 100.0 (46/46)
     - 98.1 (53/54)
   * - ``rtl/strm/stg_strm_jump.sv``
     - 50.0 (4/8)
     - 100.0 (4/4)
   * - ``rtl/strm/stg_strm_next.sv``
     - 100.0 (24/24)
     - 96.4 (27/28)
   * - ``rtl/strm/stg_strm_rand.sv``
     - 100.0 (11/11)
     - 100.0 (6/6)
   * - ``rtl/strm/stg_strm_regs.sv``
     - 100.0 (34/34)
     - 96.8 (60/62)
   * - ``rtl/strm/stg_strm_req.sv``
     - 100.0 (29/29)
     - 100.0 (50/50)
   * - Total
     - 96.8 (664/686)
     - 98.1 (916/934)

The files without points (``stg_top.sv``, the packages and the PRBS jump table) are left out of
the table. The RTL meets the line and branch target. ``make coverage`` still fails, because of
the failed runs above and the cover points that are not measured.

Uncovered code
--------------

``build/coverage/misses.txt`` lists every point. They fall into these groups:

* ``stg_ptc``: reads of ``P_CTRL`` and of the set and step time registers, the ``lead_ns``
  wrap at 10^9 and the target word at 999,999,999 ns.
* ``stg_stat``: the timestamp FIFO read path of the host state machine (``HOST_TS``, the held
  write and offset), the high word of a port counter and a wait on ``ts_wait``.
* ``stg_mac``: the body of ``patch_kind``. It is called with loop constants, so Verilator folds
  it during the build and never counts it. It is a candidate for an exclusion.
* ``stg_strm_jump``: the case arms of ``seed``. Every PRBS order runs through this unit, yet the
  counts stay at zero, so Verilator most likely folds this function too. This needs a check before
  it is excluded.
* ``stg_strm``: an ``MOD_LIST`` case in the job stage, one limit compare in ``stg_strm_next``, a
  host write branch and the nanosecond limit at 10^9 in the registers.
* ``stg_hdr``: the host wait limit and two ``mem_rvalid`` else arms in the lane.
* Default arms of full state decodes in ``stg_cal_anchor``, ``stg_host_core`` and ``stg_pay``,
  and the register reset of ``oper_cycle`` in ``stg_cal_engine``.
* ``stg_cal``: the carry arm of the seconds increment, which needs the low seconds bits to wrap.

Cover points
------------

28 of the 47 points listed for the test plan are hit and none is missed. The other 19 have no
measurement yet, and ``cover_points.txt`` gives the reason for each. They are the swap instant and
base time cases of commits, a commit done with an idle calendar, the calendar FIFO level, entry
count and cycle time limits, the length modes, modifier operations and BE wait in the lane, a TT
frame due while the wire is busy, all four step points and the flushed injection (the staging
flush is not built), the snapshot and high-word cases of statistics, the injection count limit,
and the interrupt event and clear in one cycle. The drop reasons are counted together, because
``request_dropped`` does not tell them apart yet.
