Seim-TG known issues
====================

Each line gives an issue and its reason. Tests that fail because of an issue below are listed in
``dv/known_failing.txt``, run in every ``make test`` and reported as known failures.

Features not yet built
----------------------

* The time-step flush and rewind are not built, because they follow the end-to-end path and the
  lookahead swap in the build order. After a step the staged TT frames are neither flushed nor
  counted, and after a forward step they leave late and flagged. ``time_step``, ``reconfig`` and
  ``rev2_case5`` fail for this reason.
* After a backward step the staged TT frames wait for their old scheduled times in the new time
  line, and the frames built after the step wait behind them and leave late, because nothing
  flushes the old frames.
* The calendar re-anchors a lookahead after the word of the step instead of after the end of the
  rewind, because the rewind is not built.
* ``S_FLUSHED`` and ``SS_FLUSHED`` stay at zero and ``IRQ_STEP_DONE`` is never raised, because no
  step sequence runs in the staging buffers.

Failing tests and missed targets
--------------------------------

* Target 3 (50 reconfigurations and two time steps) is not met, because the step flush is not
  built (``reconfig``).
* ``cal_commit`` reads ``C_OPER_CYCLE_NS`` as the new cycle time 5.5 us before the swap instant,
  where the specification has the operational registers change when the lookahead reaches the
  first old entry at or after S. The engine switches them when its walk fetches that entry, which
  is as soon as the last old entry before S has been emitted. The frames and the commit status are
  correct.
* ``make coverage`` fails although lines (96.8 %) and branches (98.1 %) are above target, because
  most top-level tests stop in Verilator with a stalled host write that the project simulator
  does not show, and 19 of the 47 cover points of the test plan have no measurement yet.
* The full build misses the core clock before layout repair by 55 ps (total -378 ps, in the
  per-port counter adds of ``stg_stat``, the CRC data path of ``stg_mac`` and the step target of
  ``stg_ptc``), although the synthesis layout estimate meets it by 97 ps. The full build has not
  been laid out. The reduced build met timing after layout on an earlier commit and has not been
  laid out again since the calendar and stream paths were pipelined.

Checks with limits
------------------

* The formal proofs of staging integrity and the swap boundary are bounded (depths 17 and 15),
  and the swap proof replaces the anchor unit by a stand-in that returns the right swap instant.
  Ordering between two frames in the stage and requests of a second calendar after a swap are
  checked only in simulation.
* The equivalence proof of the routed reduced build runs with the control rule off, because the
  block has two clocks, so glitches and clock-domain crossings are not checked by it. Synthesis
  warns that the crossing FIFOs and the host link reset are driven by flops clocked in both
  domains.
* The top-level test on the synthesized netlist (``make pnr``) passed once on a patched copy of the
  testbench, and the patch is now in the testbench, but ``make pnr`` has not been rerun since.
* The background engine's ``grant_before_next_tt`` assertion fires when the next-TT bound falls
  between two cycles while staying a correct lower bound. The formal harness keeps the bound from
  falling, and the design relies on its sources reporting in order.
* Background random gaps and token-bucket pacing are checked at the top level against bounds, not
  predicted exactly, because the slots of a port share one random source.
* Four mutants are recorded as equivalent rather than killed. Mutant 13 was proved with eqy on its
  module, mutant 26 with eqy at its only call site, and mutants 7 and 8 with SymbiYosys
  k-induction on a miter started from reset, because eqy starts registers in any state and the two
  versions agree only from reset. The proof files are not kept in the repository.
* The RTL has not been run through one Verible configuration. The files follow the layout of the
  library wrappers by hand, and some units were formatted with Verible's defaults, so the
  formatting differs between units.

* ``make ci`` took 8 minutes on an eight-core machine from a clean clone. Its time on two cores,
  for which CI aims at ten minutes, has not been measured.

Limitations
-----------

* Writes to descriptors, templates, layouts, modifier definitions and lists are refused while a
  stream commit is pending, because the template memories know only that a commit is pending and
  not which templates are marked.
* The guard band uses the worst-case gap after a background frame rather than the actual deficit
  idle count, and it is evaluated two words ahead with a 6 ns allowance, so background fill is up
  to one word per frame below the best possible (about 65 % of the wire in ``tt_exact``).
* A frame whose header, IPv4 or UDP header or signature reaches past byte L-5 has undefined
  checksums and signature, because the builder cuts every field at the end of the frame.
* Counters clear only at core reset, because no clear register is defined. Software works with
  differences between snapshots.
* Calendar entries are not checked for order in hardware. An unsorted calendar fails an assertion
  in simulation, because sorting is the host's duty.
* A calendar of one or two entries is emitted at one or two entries every three cycles, because
  the next cycle start is computed two stages behind the walk.
* The 2,000-cycle bound on the step sequence is a specification figure that cannot be checked
  until the rewind is built.
