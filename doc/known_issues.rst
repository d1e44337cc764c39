Seim-TG known issues
====================

Features not yet built
----------------------

* The time-step flush and rewind are not built, because they follow the end-to-end path and the
  lookahead swap in the build order. After a step the staged TT frames are neither flushed nor
  counted, and after a forward step they leave late and flagged.
* After a backward step the staged TT frames wait for their old scheduled times in the new time
  line, and the frames built after the step wait behind them and leave late, because nothing
  flushes the old frames.
* The calendar re-anchors a lookahead after the word of the step instead of after the end of the
  rewind, because the rewind is not built.
* ``S_FLUSHED`` and ``SS_FLUSHED`` stay at zero and ``IRQ_STEP_DONE`` is never raised, because no
  step sequence runs in the staging buffers.

Checks not yet run
------------------

* Unit and top-level tests. Their results are not yet recorded in this list.
* Targets. None of the three has been measured.
* Coverage. The 90 % line and branch target has not been run.
* Formal. The swap boundary, staging integrity and guard band proofs have not been written.
* Mutants. The thirty mutants have not been drawn.
* Layout. The reduced build has not been through synthesis, placement and routing, and the full
  build has not been synthesized or timed.

Limitations
-----------

* Writes to descriptors, templates, layouts, modifier definitions and lists are refused while a
  stream commit is pending, because the template memories know only that a commit is pending and
  not which templates are marked.
* The guard band uses the worst-case gap after a background frame rather than the actual deficit
  idle count, and it is evaluated two words ahead with a 6 ns allowance, so background fill is up
  to one word per frame below the best possible.
* A frame whose header, IPv4 or UDP header or signature reaches past byte L-5 has undefined
  checksums and signature, because the builder cuts every field at the end of the frame.
* Counters clear only at core reset, because no clear register is defined. Software works with
  differences between snapshots.
* Calendar entries are not checked for order in hardware. An unsorted calendar fails an assertion
  in simulation, because sorting is the host's duty.
* The 2,000-cycle bound on the step sequence is a specification figure that cannot be checked
  until the rewind is built.
