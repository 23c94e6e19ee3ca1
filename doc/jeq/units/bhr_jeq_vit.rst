bhr_jeq_vit
===========

The tentative Viterbi decides every group of a sector four groups after it arrives, on the 4-state trellis of the sector's 3-tap target. It handles one group a cycle. The four symbols of a group are taken in one step of the metric loop: a feedforward pipeline reduces each pair of start and end states to the cheapest of its four 4-symbol paths, so the loop is one add and one four-way compare-select. Decisions come from the survivor of state 0, which is kept by register exchange.

The unit is ``bhr_jeq_vit`` with three submodules: ``bhr_jeq_vit_branch`` (symbol costs, path sums, pair minima and the branch-cost differences), ``bhr_jeq_vit_acs`` (the metric loop) and ``bhr_jeq_vit_surv`` (the survivors).

Interface
---------

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Port
     - Dir
     - Meaning
   * - ``hdr_i``, ``y_i``, ``out_i``, ``end_i``
     - in
     - Record of the FIR: a group with its four y and o, or an end record with the sector's timing state
   * - ``cfg_slot_o``, ``cfg_i``
     - out, in
     - Read port of the sector configurations, the slot of ``hdr_i`` in the same cycle. Only the target taps are used
   * - ``decision_o``
     - out
     - ``jeq_decision_t`` of each group, decided or flushed, then the sector's end record

``decision_o`` carries the header of the group as it came in, ``decided``, the four bits (lane 0 the oldest) and their ideal values, and the group's y and o. A flushed group has ``decided`` low and zero bits and ideal values. An end record carries ``end_state`` and zeros in the group fields. Records leave in the order they came, at most one a cycle.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Stage
     - Work
   * - input
     - The target of the record's slot is read. Each lane's symbol cost for the eight patterns of three bits is formed from y - 16 id and 16 id - y side by side, then capped at 255
   * - 1
     - The 64 path sums of four symbol costs, the minimum of each (start, end) pair with the lowest path index on a tie, and the six differences B(q, s) - B(p, s) + 1 of the minima into each state
   * - 2
     - The metric loop steps, and the survivors take the winners
   * - 3
     - The survivor of state 0 gives the decisions of the group four back and their ideal values, and the oldest waiting record is released to the output register

A group's record leaves its queue entry in stage 3 of the group four later, so the decisions of group g are on ``decision_o`` four cycles after group g + 4 was on ``hdr_i``.

.. list-table:: Latency
   :header-rows: 1

   * - From
     - To
     - Cycles
   * - group g + 4 on ``hdr_i``
     - decisions of group g on ``decision_o``
     - 4
   * - end record on ``hdr_i``
     - first flushed group of the sector on ``decision_o``
     - 4, when nothing older waits

Metric loop
-----------

Metrics are 12 bits modulo 4096. Source p beats q (p < q) when cand(q) - cand(p) is not negative, and that sign is one three-input sum, M[q] + ~M[p] + (B(q, s) - B(p, s) + 1), which runs beside the four candidate adders. The winner of a state is the source that beats the other three, which selects the new metric, and on a sector's first group the winner comes from the branch costs alone and the metric is the winning branch cost. The spread of the metrics is at most 4 * 255 and two candidates differ by at most 8 * 255 = 2040, so the sign is exact. ``MetricSpread_A`` and ``CompareBound_A`` check both bounds in simulation, and ``formal/jeq_vit.sby`` proves them on 6-bit metrics with a cost cap of 3, together with the winner being the exact minimum.

Survivors
---------

Each state keeps 22 bits, bit 0 the newest symbol. A step shifts in b[4g], b[4g+1] from the winning path and b[4g+2], b[4g+3] from the state. At a sector's first group the sources hold only their own state bits.

Decision queue
--------------

Every record enters a queue of 16 entries at the input, so y, o and the end state wait there rather than in the pipeline. A group of index 4 or more decides the group four entries before it, because a sector's groups are contiguous in the queue. The head leaves when it is decided, when it is decided in this cycle, or when an end record has passed stage 2. By then every group of that sector has stepped and its last decision is written, and starting the flush there keeps the next sector's first decision from waiting behind the end record, so the latency of every decision stays at four cycles. End records pass in order, so a passed end record is always the head's own, and any group still undecided then is one of the sector's last four. ``QueueRoom_A`` checks that a record always finds room. In the testbench the queue held at most seven records, and the testbench checks the latency of every decision.

Synthesis
---------

Synthesized alone at 1,562 ps (``make synth TOP=bhr_jeq_vit``, ASAP7 RVT cells at the slow corner), the unit has 31,182 cells, 3,780 of them registers, and a worst setup slack of +63.2 ps, on the path from the target taps of ``cfg_i`` into the symbol costs. The longest internal path, 1,095 ps by the layout estimate, runs from the symbol costs through the path sums and their minima into the branch-cost differences. The metric loop took 702 ps when it was the longest path, in the first build with more pipeline stages, and its endpoints are no longer among the thousand worst.

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Checks
   * - ``MetricSpread_A``, ``CompareBound_A``
     - the two bounds of the modulo compare
   * - ``WinnerOneHot_A``
     - exactly one winner per state
   * - ``QueueRoom_A``, ``EndedWithinQueue_A``
     - queue room, and the count of passed end records
   * - ``DecisionTarget_A``, ``DecisionTargetIndex_A``
     - a decision lands on a waiting group of the same sector, four indexes back
   * - ``OutputInOrder_A``, ``OutputStartsSector_A``
     - output records in group order, each sector starting at group 0 and ending with its group count
