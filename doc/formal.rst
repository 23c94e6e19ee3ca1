Formal proofs
=============

The recursion engine ``bhr_lane_acs`` is proved at reduced width to keep its state metrics within half the modulo range for any input, which is what makes its modular compares and the LLR former's differences exact. You run the proofs with ``make formal``, which calls SymbiYosys through ``formal/run_proofs.sh`` for every task of ``formal/lane_acs.sby``. The target fails on any task that does not end in PASS, a time-out included.

What is proved
--------------

The harness ``formal/bhr_lane_acs_check.sv`` drives the real engine, built with ``MetricWidth`` = 6, C = 3 and A = 4, which keep the full design's ratio of caps to the modulo range. Branch costs have the structure of the design: a free channel cost of 0 to C per pattern, zero on flat steps, plus an a-priori term of 0 to A added to the 16 patterns of one value of the newest bit. The engine may start fresh, from equal metrics, or chained from a state of the same form, in any cycle, and may idle in any cycle.

.. list-table::
   :header-rows: 1
   :widths: 22 53 25

   * - Task group
     - Property
     - Kind
   * - ``*_span1`` to ``*_span4_*``
     - Every pair of states differs by no more than its bound, and so the spread stays within 4(C + A) forward and 4C backward
     - induction, unbounded
   * - ``*_compare``
     - The two candidates of every compare differ by no more than 5C + A, so the modular select picks the true minimum
     - induction, unbounded
   * - ``*_engine``
     - The engine's metrics equal those of a reference recursion two bits wider that compares the sums directly
     - induction, unbounded
   * - ``*_relative``
     - Every metric relative to state 0, as the LLR former forms it, equals the true difference
     - induction, unbounded
   * - ``*_cover``
     - Both bounds are reached
     - cover, depth 12

The pair bounds are proved one span at a time (the span-4 pairs in four slices), each task taking the others as given, so that every task finishes in a few minutes. Each group is run for the forward and the backward engine. The full-size constants meet the same bounds, which ``bhr_lane_acs`` checks at elaboration (``SpreadFits_A``), and the lanes assert the spread in simulation on every engine (``MetricSpread_A``).

What is not proved
------------------

The merge's ordering (nothing lost, duplicated or reordered under any stall) has no proof yet, and the properties of the harness are not yet run as concurrent assertions in the simulator. The design's own assertions cover both in every test.
