Seim-TG known issues
====================

Features not yet built
----------------------

* Time step flush and rewind are not built, because they follow the end-to-end path and the
  lookahead swap in the build order.
* The effect of a frequency adjustment on running calendars (frames of a shortened cycle leaving
  late in order) is not built or shown, because it depends on the launch sequencer.
* PPS out and PPS-in capture are not built, because no other feature depends on them.
* The counter snapshot is not built, because statistics come last in the build order.
* The transmit timestamp FIFO is not built, because statistics come last in the build order.
* Error injection is not built, because it comes last in the build order.
* Random-gap pacing of background slots is not built, because token-bucket pacing comes first.

Checks not yet run
------------------

* Unit and top-level tests. None has been written, so no result is claimed.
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
  idle count, so background fill is up to one word per frame below the best possible.
* A frame whose header, IPv4 or UDP header or signature reaches past byte L-5 has undefined
  checksums and signature, because the builder cuts every field at the end of the frame.
* Counters clear only at core reset, because no clear register is defined. Software works with
  differences between snapshots.
* The 2,000-cycle bound on the step sequence is a specification figure that has not yet been
  checked against the rewind of four full buffers.
