Formal proofs
=============

Five units carry formal proofs: the recursion engine ``bhr_lane_acs``, whose modular metrics must stay within half their range, the merge ``bhr_merge``, which must hand every LLR to the output once, in order and in time, the candidate selection ``bhr_rls_cand`` and the issue check ``bhr_rls_issue`` of the adaptation pipeline, which must pick candidates by the rules of the specification and never let two updates of one pattern be in flight, and the coefficient bank ``bhr_coef``, whose committed copy may change only by a commit or an initialization pass, and which holds update issue while a status is ready or a bank access or pass runs. Each proof drives the unchanged RTL from a harness in ``formal/`` and runs under SymbiYosys, which reads the sources through Yosys's slang front end. The same harnesses also run in the simulator with random stimulus, where every property is a concurrent assertion.

Running the proofs
------------------

You run everything with ``make formal``. It runs ``make formal-proofs`` and then ``make formal-sim``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Target or variable
     - Meaning
   * - ``formal-proofs``
     - Runs every task of every ``formal/*.sby`` file, except the tasks whose names end in ``_full``, through ``formal/run_proofs.sh``, each task in its own work folder under ``build/formal/proofs``. The target fails on any task that ends in anything but PASS (FAIL, UNKNOWN, TIMEOUT or ERROR), and when SymbiYosys is missing.
   * - ``formal-full``
     - Runs the tasks whose names end in ``_full``. These are deeper forms of CI tasks, too long for CI, and ``make formal`` leaves them out.
   * - ``formal-sim``
     - Builds and runs the harness testbenches in the simulator chosen by ``SIM``, judged like every other test (see *Tools*, section Tests). Logs are in ``build/formal/sim/``.
   * - ``FORMAL_JOBS``
     - Tasks run at a time, 2 by default
   * - ``SBY``
     - The SymbiYosys command, ``sby`` by default
   * - ``SEED``
     - Seed of the simulator runs

Every task of the recursion engine and merge proofs stops after 900 seconds, every issue, candidate, bank and paced merge task after 290 seconds, and the paced merge task ``window4_bmc_full`` after 3600 seconds, and then fails. The limits were raised from 290 seconds because five backward-engine tasks and the full-size merge check ran past it on a loaded machine. ``make formal`` runs ``FORMAL_JOBS`` tasks at once (``JOBS`` by default). On two cores inside ``.ci/run`` it took 637 s.

Recursion engine
----------------

The engine holds its state metrics modulo 2^w and selects a branch by the sign of the modular difference of the two candidates. The select is exact while the candidates differ by less than 2^(w-1), and the LLR former's differences to state 0 are exact while the metrics spread by less than 2^(w-1).

A channel cost is min(C, x) + l, the capped quadratic term plus the log term, so it lies in 0 to C + L, and every bound below carries C + L. The proofs run the real engine with ``MetricWidth`` = 6, C = 4, L = 1 and A = 2. Both bounds then take about the same share of the half range as at the full size (28 and 27 of 32, against 28,664 and 27,638 of 32,768). The engine is built with ``CHAINED`` = 1, and with ``chain_i`` held low it is the engine of the acquisition jobs. The harness feeds the engine the costs and starts listed below, in any order and with any gaps.

.. list-table:: Stimulus of the engine proofs
   :header-rows: 1
   :widths: 25 75

   * - Input
     - Range
   * - Channel cost
     - min(C, x) + l for each of the 32 patterns, with the quadratic term x free over one bit more than C needs (0 to 15 at C = 4) and the log term l from 0 to L, both free in every step. Every cost from 0 to C + L is reached, so the cost of each pattern is as free as the specification allows. A flat step is the case of all zeros.
   * - A-priori term
     - 0 to A, added to the 16 patterns of one value of the newest bit (either value), free in every step
   * - Fresh start
     - From equal metrics of zero, in any cycle. The first step after reset must be one.
   * - Chained start
     - From the engine's own metrics. These stand for the end state of the source engine, which runs in the same direction on costs of the same form.
   * - Idle
     - ``run_i`` low in any cycle, with or without a start

The harness keeps a reference recursion two bits wider, which compares the two sums directly. Its differences stay far inside its own range, so it holds the exact metrics modulo 2^(w+2), and the engine's metrics must equal its low w bits.

.. list-table:: Properties of the engine
   :header-rows: 1
   :widths: 22 58 20

   * - Assertion
     - Property
     - Proof tasks
   * - ``NeighbourBound_A``
     - Two states one bit apart differ by no more than their pair bound (below)
     - ``*_compare``
   * - ``CompareRange_A``
     - The two candidates of every compare differ by at most 5(C + L) + A = 27, below 2^(w-1) = 32, so the modular select picks the true minimum
     - ``*_compare``
   * - ``GammaExact_A``, ``EnterExact_A``, ``MetricExact_A``
     - The step costs, the entering metrics and the metrics equal those of the reference modulo 2^w
     - ``*_engine``
   * - ``PairBound_A``, ``Spread_A``
     - Every pair of states differs by no more than its pair bound, so the spread is at most 4(C + L + A) = 28 forward and 4(C + L) = 20 backward
     - ``*_span1``, ``*_span2``, ``*_span3_0_full`` to ``*_span4_3_full``
   * - ``RelativeExact_A``
     - Every metric less the metric of state 0, as the LLR former forms it, equals the exact difference
     - ``*_relative``

The pair bound follows from the paths the two states share. Forward, two states that agree above bit j - 1 share every path older than j steps, and each bit in which they differ adds one a-priori term, so they differ by at most j(C + L) plus A for each differing bit. Backward, two states that agree in their low 4 - j bits share every path longer than j steps, together with its a-priori terms, so they differ by at most j(C + L). The a-priori term of the newest bit enters a backward compare, because the two branches into a backward state differ in that bit, but never the backward spread.

Every task is an unbounded proof by k-induction (depth 1, depth 2 for ``*_engine``). Each task proves one group and takes as given only groups that other tasks prove without it: the compare group stands alone, the engine group stands on the compares, the pairs of span j stand on the compares and the span j - 1 pairs, and the relative metrics stand on the engine group and all pairs. The span-3 and span-4 pairs are split into two and four slices by their first state, to keep each task short. Every task runs once forward and once backward, and a cover task of depth 12 in each direction reaches both bounds. The twelve span-3 and span-4 slices carry the suffix ``_full``, so CI leaves them to ``make formal-full``. In CI the relative task therefore stands on pairs of span 3 and 4 that only ``make formal-full`` proves.

.. list-table:: Engine tasks, each forward and backward, times on a shared 8-core machine
   :header-rows: 1
   :widths: 40 20 20 20

   * - Task
     - Kind
     - Forward (s)
     - Backward (s)
   * - ``compare``
     - induction
     - 237
     - 335
   * - ``engine``, ``plain_engine``
     - induction
     - 141, 82
     - 73, 69
   * - ``span1``, ``span2``
     - induction
     - 3, 48
     - 6, 97
   * - ``span3_0_full``, ``span3_1_full``
     - induction
     - 70, 67
     - 88, 82
   * - ``span4_0_full`` to ``span4_3_full``
     - induction
     - 87 to 102
     - 96 to 114
   * - ``relative``
     - induction
     - 20
     - 30
   * - ``cover``
     - cover, depth 12
     - 11
     - 21

At the full size the same bounds hold with 4(C + L + A) = 28,664 and 5(C + L) + A = 27,638 against 2^15 = 32,768. ``bhr_lane_acs`` checks both at elaboration (``SpreadFits_A``, ``CompareFits_A``), and the simulation harness runs full-size engines that reach both bounds.

Merge
-----

The merge proof assumes that the lanes keep the contract below, and checks the output stream under any pattern of ``m_ready_i``.

.. list-table:: Lane contract assumed by the merge proof
   :header-rows: 1
   :widths: 25 75

   * - Rule
     - Form in the harness
   * - Order
     - Position n belongs to lane n mod 2, and each lane hands one descriptor per position in position order, empty or not
   * - Slots
     - Descriptors of one lane are at least ``SlotSpacing`` cycles apart (64, the slot length)
   * - LLR writes
     - After a non-empty descriptor, indices 63 down to 0 on consecutive cycles from the next cycle. The next descriptor of the lane comes no earlier than the write of index 0.
   * - Credit
     - A non-empty descriptor is handed only while the lane has fewer than ``MERGE_BUFS`` (three) windows that ``buf_release_o`` has not yet freed
   * - Lead
     - A lane hands position p only once the other lane has handed every position before p - 5
   * - Window
     - ``len`` is even, from 2 to 64, and every other field is free. LLR values are free.

.. list-table:: Properties of the merge
   :header-rows: 1
   :widths: 22 78

   * - Assertion
     - Property
   * - ``BeatDue_A``
     - Every output beat belongs to the next non-empty window in position order, and that window is fully written
   * - ``BeatExact_A``
     - The watched LLR (below) leaves in its own window, beat and bit, as the complete record written by the lane
   * - ``BeatFramed_A``
     - Each beat carries its window's tag and training flag, ``first`` on the first beat of a first window, and ``m_last_o`` exactly on the last beat of a window marked last
   * - ``DataPadded_A``
     - The output data holds the two extrinsic LLRs of the candidate record with zero padding
   * - ``CandidateValid_A``
     - A candidate record is presented exactly on each output transfer
   * - ``StreamHeld_A``
     - Valid, data, user, last and candidate stay stable while the output is stalled
   * - ``Progress_A``
     - A written window whose earlier positions have all been handed waits fewer than 8 cycles for the output to become valid
   * - ``WatchInTime_A``
     - Paced tasks only (below): the watched LLR leaves no more than ``LatencyBound`` = 3W/2 cycles after the lane wrote it, for windows of W bits
   * - ``ReleaseInStep_A``
     - ``buf_release_o`` frees a lane's buffer no later than its window's last beat leaves and no more than ``MERGE_BUFS`` windows ahead
   * - ``QueueRoom_A``
     - The harness's own queues never overflow

The harness follows the output through a reference order: it takes descriptors one a cycle in position order, as *Design notes* (section Merge) describes, and queues every non-empty window. Instead of predicting every LLR it watches one. When a non-empty window is handed the harness may choose it together with any bit index, keeps the record the lane writes there, and checks it where it must leave. Since the solver may pick any window and any bit, every LLR written for an index below ``len`` is checked. A lost, repeated or misplaced beat moves some watched bit off its place, and a window never drained fails ``Progress_A``.

When two lanes hand non-empty windows in the same cycle, ``watch_i`` arms the lane that ``watch_lane_i`` names, so a window of either lane can be watched.

The merge at its real size is too large for an unbounded proof with these engines, and the proofs are bounded. A lane needs 64 cycles to write a window, so no beat can leave before cycle 66. The proof at the real size therefore reaches only the first window of each lane. A second proof cuts the window to 8 bits in a copy of ``bhr_pkg`` that the task writes before it reads the sources, with the slot spacing scaled to 8 cycles. The merge RTL is the same in both.

Latency at full rate
~~~~~~~~~~~~~~~~~~~~

The paced tasks of ``formal/merge_paced.sby`` check the merge's share of the latency limit. The harness is built with ``Paced`` = 1, which adds three rules to the lane contract: ``m_ready_i`` is always high, lane 0 asks to hand a descriptor in every cycle, and lane 1 asks only while lane 0's last descriptor is between half a slot and a slot old. The lanes then hand one window each per slot, half a slot apart, as a full-rate input makes the ingress deal them. Empty windows, short windows and the watched bit stay free. The paced tasks also fix the LLR values and the tag, training, first and last fields to zero, because they only time the watched bit and the order tasks check those fields. Beyond the properties above, they check ``WatchInTime_A``.

Bit i of a window is written W - 1 - i cycles after the first write and leaves in beat i/2, so it waits i + i/2 + 1 cycles. Bit W - 1 waits longest, 3W/2 - 1 cycles, and ``LatencyBound`` allows 3W/2. At W = 4 a bound of 4 fails at depth 7. The task cuts the LLR record to its ``ext`` field in the package copy, as the merge moves the record without looking into it, and the window to 4 bits with a slot spacing of 4.

At the real size the bound is 96 cycles of the 320 that the specification allows from a beat to its LLR. The rest is the schedule of the ingress and the lane (the window fill, ``WIN_LEAD`` and the reverse write), which is fixed at full rate and is measured by the top-level tests (see `Latency in the top-level tests`_). The simulation harness runs a paced instance at the real size.

Why induction does not close
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The merge properties are not proved by induction at any size. A k-induction run at W = 4 (depth 8, the order properties) fails in its step with a trace that starts in a state no reset reaches: the harness's turn bit and the merge's turn bit differ, the harness counts seven finished windows on each lane against three and six handed, and the merge's order queue holds five windows that the harness never queued. Such a state keeps the properties for any number of cycles (an idle output keeps every queue as it is), so no depth closes the step. The step closes only with invariants that tie the harness to the merge, at least:

- the turn bits equal, and each descriptor queue of the merge holds the empty flags of the harness's descriptor queue of that lane, entry by entry;
- the merge's order queue, followed by the windows whose last beat sits in the output register or the skid register, equals the harness's window queue, with each window's buffer its lane count modulo ``MERGE_BUFS``;
- the allocation, write and order pointers and the allocated and complete bits of each lane equal the counts of handed, finished and released windows modulo ``MERGE_BUFS``, and the meta data of each allocated buffer equals the queued descriptor;
- the merge's beat counter leads the harness's output beat by the number of full output registers, across window ends, and each full output register holds the beat that the harness expects there;
- the watched record sits in its buffer at its index from its write until its beat issues.

The harness counts windows modulo 8 while the buffers wrap modulo 3, so these invariants need counters of their own in the harness. They were not written. A property-directed reachability run (``abc pdr``) on the order properties at W = 4 and W = 8 ran for 14 and 9 minutes and closed 3 of the 10 properties in each, without a result for the others. The merge's order therefore rests on the bounded depths below, on the simulation harness and on the top-level tests.

.. list-table:: Merge tasks
   :header-rows: 1
   :widths: 25 20 55

   * - Task
     - Depth, time
     - Reach
   * - ``full_bmc_full``
     - 68 cycles, 80 to 140 s before the harness took a watched lane, over 420 s after
     - Real size. First descriptors of both lanes, 64 writes, the bypass of bit 0 and the first beats out. Run by ``make formal-full`` only.
   * - ``window8_bmc``
     - 18 cycles, 80 to 130 s before the harness took a watched lane, 316 s after
     - 8-bit windows. The first windows of both lanes out, every credit taken, the later windows written.
   * - ``window8_cover``
     - 18 cycles, 10 s
     - Reaches both lanes with every credit outstanding, a beat with ``m_last_o`` and a watched bit at the output
   * - ``window4_bmc`` of ``merge_paced.sby``
     - 16 cycles, 54 s
     - 4-bit windows, paced. Four slots of each lane, every buffer reused once.
   * - ``window4_bmc_full`` of ``merge_paced.sby``
     - 20 cycles, 325 s
     - The same, five slots of each lane. Run by ``make formal-full`` only.

Note that the merge relies on the slot spacing. With descriptors of one lane in consecutive cycles its descriptor queue of four overflows (``DescRoom_A``). Any spacing of two cycles or more passes in simulation.

Candidate selection
-------------------

The candidate selection ``bhr_rls_cand`` registers each output transfer, applies the rules of *Interface specification*, section *Candidates*, to its two bits, and hands the first eligible one to the issue check two cycles after the transfer. The proof runs the unchanged unit at its real size. The configuration is free in every cycle, and every field of a transfer is free within the contract below, which the merge and the lanes keep.

.. list-table:: Contract assumed by the candidate proof
   :header-rows: 1
   :widths: 25 75

   * - Rule
     - Form in the harness
   * - Framing
     - ``first`` is set exactly on the first transfer after reset or after a transfer with ``last``. The other transfers of a sector carry the tag and training flag of its first.
   * - Gap
     - Every ``gap`` is from 1 to 64. The gap of bit 0 of a transfer follows from bit 1 (1 when bit 1 is erased, else the gap of bit 1 plus one, saturating at 64), the gap of bit 1 of a transfer follows in the same way from bit 0 of the next transfer of the sector, and bit 1 of a transfer with ``last`` has a gap of 64.
   * - Everything else
     - Free: transfer gaps, samples, decisions, known bits, APP magnitudes and erase flags, and the configuration in every cycle. A reset may come in any cycle after the first, which must be one.

The gap rules make every gap the distance to the next erased bit of the sector, saturated at 64, as *Design notes* define it, so a gap above MARGIN (at most 63) means that no bit from k + 1 to k + MARGIN is erased.

The harness keeps its own copy of the sector's last four bits (decision or known bit, APP magnitude), its last two samples, the count of bits since the sector began (up to four) and the count of clean bits since the last erased bit, saturating at 127 and taken as 127 at the sector start. It captures the configuration at the first transfer. From these it forms, for bit k of each transfer, the pattern b[k] to b[k-4] and the samples y[k] to y[k-2], and applies the rules as the specification states them: training or decision-directed by the sector's flag and its enable, k >= 4, all five APP magnitudes at least the threshold outside training, at least MARGIN + 5 clean bits up to and including k, and a gap above MARGIN.

.. list-table:: Properties of the candidate selection
   :header-rows: 1
   :widths: 22 78

   * - Assertion
     - Property
   * - ``PickExact_A``
     - A candidate is handed two cycles after a transfer exactly when one of its bits is eligible
   * - ``PickFieldsExact_A``
     - The handed candidate is the first eligible bit (bit 0 before bit 1), with its pattern, its three samples, the sector's tag and the sector's configuration with K clamped to 6 to 12
   * - ``BeatExact_A``, ``ConfigExact_A``, ``HistoryExact_A``
     - Invariants that make the proof inductive. They tie the registered transfer, the captured configuration, the bit, confidence and sample histories, the clean-bit run and the context count to the harness.

The task ``prove`` of ``formal/rls_cand.sby`` is an unbounded proof by k-induction of depth 1, which took 15 to 40 s. The task ``cover`` (depth 12) reaches bit 0 chosen, bit 1 chosen after bit 0 failed, both bits eligible, a skip below the threshold, a skip for an erasure behind and one ahead, and a bit taken with an erased bit just outside the margin on each side, in 8 to 24 s. Eight planted faults in a copy of the unit (the threshold on four magnitudes, a gap compared with at least instead of above, decision and known bit swapped, the clean run carried across a sector start, a clean run one bit short, bit 1 preferred to bit 0, the enables swapped and a context count that starts at one) each failed the proof, and a bounded run of depth 14 found a trace for each.

Issue check
-----------

The issue check decides in one cycle whether the chosen candidate issues an update, by the rules of *Interface specification*, section *Issue*. The proof runs the unchanged ``bhr_rls_issue`` at its real size (32 patterns, 4-bit tags, ``ADAPT_WB_LAT`` = 32, ``ADAPT_FLIGHT`` = 36), since the unit has no parameters and its state is small. Every input is free in every cycle: the candidate (valid, pattern, tag, samples, controls), ``hold_i`` and the select, dirty and owner state of all 32 entries. Nothing ties the entry state of a pattern in flight, and a reset may come in any cycle after the first, which must be one.

The harness keeps its own count of the cycles since the last issue of each pattern and of any pattern, and applies the rules to each candidate.

.. list-table:: Properties of the issue check
   :header-rows: 1
   :widths: 22 78

   * - Assertion
     - Property
   * - ``OnePerPattern_A``
     - No update of a pattern issues while an earlier update of the same pattern issued in one of the last ``ADAPT_WB_LAT`` cycles, so no two updates of one pattern are in flight
   * - ``NoIssueOnHold_A``
     - No update issues while ``hold_i`` is high
   * - ``NoIssueForeign_A``
     - No update issues for a pattern that is dirty and owned by firmware or by another tag
   * - ``IssueExact_A``
     - A candidate issues exactly when it is valid and none of the three rules above skips it
   * - ``SourceCopy_A``
     - The RAM is read exactly in an issue cycle, at ``{copy, pattern}`` of the candidate, where the copy is the shadow (not select) for a dirty entry and the active one (select) for a clean entry
   * - ``InFlight_A``
     - ``inflight_o`` is high exactly in the ``ADAPT_FLIGHT`` cycles after an issue
   * - ``UpdateHanded_A``
     - The arithmetic gets an update exactly in the cycle after each issue, with the pattern, tag, samples and controls of the issued candidate. The unit has a single issue output, so at most one update issues a cycle.
   * - ``EventsExact_A``
     - The events of the check show, one cycle later, exactly the outcome of the rules and the candidate's pattern
   * - ``TimersExact_A``
     - The hazard timers, busy bits and flight timer equal what the harness's counts give

``TimersExact_A`` is the invariant that makes the proof inductive. It reads the unit's timers by hierarchical name. The task ``prove`` is an unbounded proof by k-induction of depth 1, which took 5 s. The task ``cover`` (depth 38) reaches an issue from the shadow copy, an owner skip, a hold skip, a pattern skipped in the last cycle of its busy window and issued in the next (step 34) and the last cycle in flight (step 37), in 50 to 70 s. Six planted faults in the unit (a busy window one cycle short, a read of the active copy of a dirty entry, an owner check that ignores firmware, a check that ignores the hold, a flight one cycle short and a wrong tag handed to the arithmetic) each failed the proof.

Bank status rules
-----------------

The bank keeps a select, a dirty and an owner field per pattern, and changes them by the rules of *Interface specification*, sections *Coefficient bank*, *Commands* and *Sector status*. The proof runs the unchanged ``bhr_coef`` with all its submodules at the real size (32 patterns, 16 tags, a status queue of four, live counts of ``LIVE_W`` = 4 bits). The task reads the register-file macro as a black box and cuts its outputs, so the RAM read data is free in every cycle. The RAM contents, the converter arithmetic, the detector register values and the snapshots feed no property and drop out of the model. The properties speak of the write enables of the RAM and of the detector registers, not of the values written.

Every input of the bank is free, within the contract below that the rest of the block keeps.

.. list-table:: Contract assumed by the bank proof
   :header-rows: 1
   :widths: 25 75

   * - Rule
     - Form in the harness
   * - Commands
     - ``cmd_i`` is nonzero only while no bank access is pending, since APB carries one transfer at a time
   * - Requests
     - ``req_valid_i`` is high only while ``bank_pending_i`` is high, and stays high until ``req_done_o``. The request fields are free.
   * - Write-back timing
     - ``inflight_i`` is high in the cycle of every write-back and in the four cycles after it (write-back at c + 32, in flight to c + 36)
   * - Write-back and pass
     - No write-back while the initialization pass writes, since the drain lets every earlier update land first
   * - Write-back owner
     - A write-back to a dirty entry carries the tag that owns it
   * - Sectors
     - A sector of a tag ends only while one of that tag is live, and a tag has at most 15 live sectors. The ends of a tag are those of its oldest live sectors, as sectors leave the block in order.
   * - Everything else
     - Free in every cycle: statuses, starts, source reads, write-back pattern and data, ``bank_pending_i``, ``inflight_i`` outside the rule above, configuration and snapshots. A reset may come in any cycle after the first, which must be one.

The harness keeps its own queue of accepted statuses. Each entry holds the status and the number of sectors it still waits for, taken at acceptance as the live sectors of its tag less one that ends in the same cycle, and counted down by every later end of the tag.

.. list-table:: Properties of the bank
   :header-rows: 1
   :widths: 22 78

   * - Assertion
     - Property
   * - ``FlipOwned_A``
     - A select bit changes only for a dirty entry that is owned by firmware at ``fw_commit``, or by the tag of a pass status applied in that cycle, or at the end of an initialization pass. A fail status therefore never changes the committed copy.
   * - ``CleanOwned_A``
     - A dirty bit clears only for an entry owned by firmware at ``fw_commit`` or ``fw_discard``, or by the tag of the applied status, or at the end of a pass
   * - ``ApplyClear_A``
     - A status is applied only in a cycle with ``inflight_i`` and ``bank_pending_i`` low
   * - ``ApplyEnded_A``
     - A status is applied only after every sector it waits for has ended
   * - ``ApplyInOrder_A``
     - The applied status is the oldest accepted status not yet applied, so statuses are applied in acceptance order, one a cycle
   * - ``ReadyExact_A``
     - ``status_ready_o`` is high exactly while the queue holds fewer than four statuses and no pass runs
   * - ``EventsExact_A``
     - ``status_applied`` or ``status_dropped`` is set exactly in the cycle after each application
   * - ``HoldExact_A``
     - ``hold_o`` is high exactly while the initialization pass runs, a bank access is pending, or the head status is ready: accepted in an earlier cycle, with every sector it waits for ended in an earlier cycle, and no bank access pending
   * - ``ApplyExact_A``
     - The head status is applied exactly in a cycle in which it is ready and ``inflight_i`` is low
   * - ``ActiveRamByPass_A``
     - A RAM write names the active copy of its pattern only when the initialization pass writes
   * - ``ActiveDetByPass_A``
     - A detector register write names the active copy of its pattern only for a conversion started by the pass
   * - ``QueueExact_A``, ``LiveExact_A``, ``AccessHeld_A``, ``AccessShadow_A``, ``PassConsistent_A``, ``PassAfterUpdate_A``, ``ConversionNamed_A``, ``OneAccessConversion_A``
     - Invariants that make the proof inductive. They tie the status queue and live counts to the harness, hold a running access to a pending request outside a pass with its write aimed at the shadow copy, relate the pass counters, keep the end of a pass at least five cycles after a write-back, and tie every conversion in flight to its writer with the shadow copy named.

The task ``prove`` is an unbounded proof by k-induction of depth 1, which took 10 to 15 s. There is no cover task, because every status event lies behind the 66 cycles of the reset pass, which is deeper than a cover search reaches in the time limit. The simulation harness reaches each event instead, and eight planted faults in the bank (a status applied while in flight or pending, a write-back into the active copy, a queue that does not shift, a wait count off by one, a status that ignores the owner, a take that names the active copy and a head that never waits) each failed the proof, and so did two planted holds (one that ignores a ready status, one that ignores a pending access).

The hold rule joins the bank proof to the issue proof. The block wires ``hold_o`` of the bank to ``hold_i`` of the adaptation pipeline and ``inflight_o`` of the issue check to ``inflight_i`` of the bank, with nothing between them. ``HoldExact_A`` shows that the hold is high whenever a status is ready, ``NoIssueOnHold_A`` and ``InFlight_A`` of the issue proof show that no update issues under the hold and that ``inflight_o`` falls ``ADAPT_FLIGHT`` cycles after the last issue, and ``ApplyExact_A`` shows that the ready status is then applied. A ready status is therefore applied within ``ADAPT_FLIGHT`` + 1 = 37 cycles, unless a bank access becomes pending first, which takes the readiness away until the access ends. This chain is an argument over three proved properties, not a proof of its own.

Latency in the top-level tests
------------------------------

Every top-level test runs a latency check, ``bhr_progress_check`` in ``dv/tb``, which ``tb_top`` binds into ``bhr_ddnp``. It records the cycle in which each input beat is accepted and counts the output beats, which leave in input order, so every beat is checked while it is the oldest beat inside the block. ``LatencyBound_A`` fails when that beat has been inside for more than 320 cycles, the specification's limit, unless one of these excuses it:

- ``m_axis_tready_i`` was low in a cycle since the beat was accepted;
- ``s_axis_tvalid_i`` was low in a cycle after the beat and before the last beat of its sector was accepted, since the window of the beat cannot start without the rest of its input;
- an initialization pass ran (``init_busy`` high) in such a cycle, since the pass refuses input by design.

The check also fails when an output beat comes without an input beat and when more than 8192 beats are inside. It ends by printing how many beats it held to the limit and the longest latency among them. It stayed quiet in all 42 tests of ``dv/tests.mk`` under ``make test``. The longest latency it held was 304 cycles, in ``stall_finding1``, for a beat accepted soon after an output stall ended, when the merge still held earlier windows. Short sectors reached 274 cycles (``smoke``, ``sector_lengths``), and ``throughput`` 242. To see that it fires, ``formal/progress_plants.tsv`` lists a deliberate test bug, which the mutant runner applies to a copy of the RTL (``python3 dv/mutants/run.py --table formal/progress_plants.tsv --units bhr_ingress_sched --sim SIM``, with the simulator that ``make`` uses as ``SIM``). It starts each lane with one merge credit instead of three, which delays the slots without changing any LLR, and ``LatencyBound_A`` failed in ``smoke`` on beat 326 after 321 cycles.

Simulation of the same properties
---------------------------------

The harnesses are written so that the formal tools read immediate assertions and the simulator reads the same properties as concurrent assertions (``BHR_ASSERT``), with the input ranges as concurrent assumptions that check the stimulus.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Testbench
     - Stimulus and pass rule
   * - ``tb_lane_acs_check``
     - Eight engines, forward and backward, chained and plain, at the full size and at the proof size. The quadratic terms are drawn up to twice the cap and the log terms up to L. Costs are random, at the largest channel cost C + L, or marching (the largest cost on every pattern with one bit set, moving one place a step), which drives both bounds. Starts come as lane slots or at random, with chained starts. The test fails unless every reduced engine reaches both bounds.
   * - ``tb_merge_check``
     - Three harnesses, with slot spacings of 64 and 2 and a paced one of spacing 64 at the real size. Random phases vary how often lanes hand descriptors (except in the paced harness), empty positions, short windows and output stalls. The test drains at the end and fails if a window is left or if fewer than 100 windows or 50 watched bits left a harness.
   * - ``tb_rls_cand_check``
     - One harness. Random sectors of 1 to 8 or 1 to 160 transfers, with random phases of the transfer rate, the share of erased bits (none to 20%), of APP magnitudes below the threshold, of training sectors and of disabled adaptation, margins up to 63 and an occasional reset. The configuration changes in every cycle. The test fails unless it reaches every corner of the cover task.
   * - ``tb_rls_issue_check``
     - One harness. Random phases vary the rate of candidates, the number of patterns they use (1, 2, 4 or 32), the tags, bursts of ``hold_i``, how often entries change and how many are dirty or owned by the candidate's tag, with an occasional reset. The test fails unless it reaches every corner of the cover task.
   * - ``tb_coef_check``
     - One harness, fed by a real ``bhr_rls_issue`` whose updates write back after a fixed delay of ``ADAPT_WB_LAT``, as the arithmetic does. Sectors start and end in order with tags from a small pool, statuses are offered for recent tags, and bank accesses and commands follow the register block's handshake. The test fails unless it sees a commit, a rollback, a firmware commit, a pass over dirty entries, a status applied right after its last sector ended and one applied the cycle after acceptance, a ready status waiting for an update in flight and a full queue.

Each takes ``+cycles=N`` (200,000 in ``make formal``) and ``+seed=N``.

What is not proved
------------------

- The merge's order is proved to bounded depths only, for the reasons in `Why induction does not close`_.
- The merge's latency bound is proved at 4-bit windows to a bounded depth, under the paced contract, and covers only the merge's share of the limit. The limit from beat to LLR is checked in simulation only, by ``bhr_progress_check``, and only in the runs of the tests.
- The engine is proved at reduced width. The full width rests on the same argument, the elaboration checks and simulation.
- A chained start is proved from metrics the engine itself reaches, not from a second engine.
- The branch metric unit, the alpha buffer and the LLR former are outside these proofs, and so is the gap that the lanes compute, which the candidate proof assumes.
- The candidate proof checks the rule on erasures ahead through the gap, as ``gap`` > MARGIN. That this equals the rule of the specification rests on the gap contract, which no proof joins to the lanes.
- The RLS arithmetic is outside the proofs.
- The bank proof rests on the contract above, which the issue check, the register block and the sector order keep but which no proof joins to the bank. It covers which copy every write names, not the values written, the converter's results or the snapshots.
- That a ready status is applied within 37 cycles is argued from three proved properties and the wiring of ``bhr_ddnp``, not proved on the joined units.
