Formal proofs
=============

Four units carry formal proofs: the recursion engine ``bhr_lane_acs``, whose modular metrics must stay within half their range, the merge ``bhr_merge``, which must hand every LLR to the output once and in order, the issue check ``bhr_rls_issue`` of the adaptation pipeline, which must never let two updates of one pattern be in flight, and the coefficient bank ``bhr_coef``, whose committed copy may change only by a commit or an initialization pass. Each proof drives the unchanged RTL from a harness in ``formal/`` and runs under SymbiYosys, which reads the sources through Yosys's slang front end. The same harnesses also run in the simulator with random stimulus, where every property is a concurrent assertion.

Running the proofs
------------------

You run everything with ``make formal``. It runs ``make formal-proofs`` and then ``make formal-sim``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Target or variable
     - Meaning
   * - ``formal-proofs``
     - Runs every task of every ``formal/*.sby`` file through ``formal/run_proofs.sh``, each task in its own work folder under ``build/formal/proofs``. The target fails on any task that ends in anything but PASS (FAIL, UNKNOWN, TIMEOUT or ERROR), and when SymbiYosys is missing.
   * - ``formal-sim``
     - Builds and runs the harness testbenches in the simulator chosen by ``SIM``, judged like every other test (see *Tools*, section Tests). Logs are in ``build/formal/sim/``.
   * - ``FORMAL_JOBS``
     - Tasks run at a time, 2 by default
   * - ``SBY``
     - The SymbiYosys command, ``sby`` by default
   * - ``SEED``
     - Seed of the simulator runs

Every task of the recursion engine and merge proofs stops after 900 seconds, and every issue and bank task after 290 seconds, and then fails. The limits were raised from 290 seconds because five backward-engine tasks and the full-size merge check ran past it on a loaded machine. ``make formal`` runs ``FORMAL_JOBS`` tasks at once (``JOBS`` by default). With two jobs the proofs take 15 to 19 minutes, depending on the load of the machine, and the issue and bank proofs add about a minute.

Recursion engine
----------------

The engine holds its state metrics modulo 2^w and selects a branch by the sign of the modular difference of the two candidates. The select is exact while the candidates differ by less than 2^(w-1), and the LLR former's differences to state 0 are exact while the metrics spread by less than 2^(w-1).

The proofs run the real engine with ``MetricWidth`` = 6, C = 3 and A = 4. These keep the ratios of the design, where C = 2^(w-4) - 1 and A = 2^(w-4) (1023 and 1024 at w = 14). The engine is built with ``CHAINED`` = 1, and with ``chain_i`` held low it is the engine of the acquisition jobs. The harness feeds the engine the costs and starts listed below, in any order and with any gaps.

.. list-table:: Stimulus of the engine proofs
   :header-rows: 1
   :widths: 25 75

   * - Input
     - Range
   * - Channel cost
     - 0 to C for each of the 32 patterns, free in every step. A flat step is the case of all zeros.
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
     - The two candidates of every compare differ by at most 5C + A = 19, below 2^(w-1) = 32, so the modular select picks the true minimum
     - ``*_compare``
   * - ``GammaExact_A``, ``EnterExact_A``, ``MetricExact_A``
     - The step costs, the entering metrics and the metrics equal those of the reference modulo 2^w
     - ``*_engine``
   * - ``PairBound_A``, ``Spread_A``
     - Every pair of states differs by no more than its pair bound, so the spread is at most 4(C + A) = 28 forward and 4C = 12 backward
     - ``*_span1`` to ``*_span4_3``
   * - ``RelativeExact_A``
     - Every metric less the metric of state 0, as the LLR former forms it, equals the exact difference
     - ``*_relative``

The pair bound follows from the paths the two states share. Forward, two states that agree above bit j - 1 share every path older than j steps, and each bit in which they differ adds one a-priori term, so they differ by at most jC plus A for each differing bit. Backward, two states that agree in their low 4 - j bits share every path longer than j steps, together with its a-priori terms, so they differ by at most jC. The a-priori term of the newest bit enters a backward compare, because the two branches into a backward state differ in that bit, but never the backward spread.

Every task is an unbounded proof by k-induction (depth 1, depth 2 for ``*_engine``). Each task proves one group and takes as given only groups that other tasks prove without it: the compare group stands alone, the engine group stands on the compares, the pairs of span j stand on the compares and the span j - 1 pairs, and the relative metrics stand on the engine group and all pairs. The span-3 and span-4 pairs are split into two and four slices by their first state, to keep each task short. Every task runs once forward and once backward, and a cover task of depth 12 in each direction reaches both bounds.

.. list-table:: Engine tasks, each forward and backward, times on a shared 8-core machine
   :header-rows: 1
   :widths: 40 20 20 20

   * - Task
     - Kind
     - Forward (s)
     - Backward (s)
   * - ``compare``
     - induction
     - 121
     - 182
   * - ``engine``
     - induction
     - 21
     - 33
   * - ``span1``, ``span2``
     - induction
     - 2, 23
     - 2, 51
   * - ``span3_0``, ``span3_1``
     - induction
     - 33, 48
     - 56, 47
   * - ``span4_0`` to ``span4_3``
     - induction
     - 90 to 106
     - 103 to 187
   * - ``relative``
     - induction
     - 13
     - 7
   * - ``cover``
     - cover, depth 12
     - 12
     - 5

At the full size the same bounds hold with 4(C + A) = 8188 and 5C + A = 6139 against 2^13 = 8192. ``bhr_lane_acs`` checks both at elaboration (``SpreadFits_A``, ``CompareFits_A``), and the simulation harness runs full-size engines that reach both bounds.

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
   * - ``ReleaseInStep_A``
     - ``buf_release_o`` frees a lane's buffer no later than its window's last beat leaves and no more than ``MERGE_BUFS`` windows ahead
   * - ``QueueRoom_A``
     - The harness's own queues never overflow

The harness follows the output through a reference order: it takes descriptors one a cycle in position order, as *Design notes* (section Merge) describes, and queues every non-empty window. Instead of predicting every LLR it watches one. When a non-empty window is handed the harness may choose it together with any bit index, keeps the record the lane writes there, and checks it where it must leave. Since the solver may pick any window and any bit, every LLR written for an index below ``len`` is checked. A lost, repeated or misplaced beat moves some watched bit off its place, and a window never drained fails ``Progress_A``.

The merge at its real size is too large for an unbounded proof with these engines, and the proofs are bounded. A lane needs 64 cycles to write a window, so no beat can leave before cycle 66. The proof at the real size therefore reaches only the first window of each lane. A second proof cuts the window to 8 bits in a copy of ``bhr_pkg`` that the task writes before it reads the sources, with the slot spacing scaled to 8 cycles. The merge RTL is the same in both.

.. list-table:: Merge tasks
   :header-rows: 1
   :widths: 25 20 55

   * - Task
     - Depth, time
     - Reach
   * - ``full_bmc``
     - 68 cycles, 80 to 140 s
     - Real size. First descriptors of both lanes, 64 writes, the bypass of bit 0 and the first beats out.
   * - ``window8_bmc``
     - 18 cycles, 80 to 130 s
     - 8-bit windows. The first windows of both lanes out, every credit taken, the later windows written.
   * - ``window8_cover``
     - 18 cycles, 10 s
     - Reaches both lanes with every credit outstanding, a beat with ``m_last_o`` and a watched bit at the output

Note that the merge relies on the slot spacing. With descriptors of one lane in consecutive cycles its descriptor queue of four overflows (``DescRoom_A``). Any spacing of two cycles or more passes in simulation.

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
   * - ``ActiveRamByPass_A``
     - A RAM write names the active copy of its pattern only when the initialization pass writes
   * - ``ActiveDetByPass_A``
     - A detector register write names the active copy of its pattern only for a conversion started by the pass
   * - ``QueueExact_A``, ``LiveExact_A``, ``AccessHeld_A``, ``AccessShadow_A``, ``PassConsistent_A``, ``PassAfterUpdate_A``, ``ConversionNamed_A``, ``OneAccessConversion_A``
     - Invariants that make the proof inductive. They tie the status queue and live counts to the harness, hold a running access to a pending request outside a pass with its write aimed at the shadow copy, relate the pass counters, keep the end of a pass at least five cycles after a write-back, and tie every conversion in flight to its writer with the shadow copy named.

The task ``prove`` is an unbounded proof by k-induction of depth 1, which took 10 to 15 s. There is no cover task, because every status event lies behind the 66 cycles of the reset pass, which is deeper than a cover search reaches in the time limit. The simulation harness reaches each event instead, and eight planted faults in the bank (a status applied while in flight or pending, a write-back into the active copy, a queue that does not shift, a wait count off by one, a status that ignores the owner, a take that names the active copy and a head that never waits) each failed the proof.

Simulation of the same properties
---------------------------------

The harnesses are written so that the formal tools read immediate assertions and the simulator reads the same properties as concurrent assertions (``BHR_ASSERT``), with the input ranges as concurrent assumptions that check the stimulus.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Testbench
     - Stimulus and pass rule
   * - ``tb_lane_acs_check``
     - Four engines, forward and backward, at the full size and at the proof size. Costs are random, at the caps, or marching (the cap on every pattern with one bit set, moving one place a step), which drives both bounds. Starts come as lane slots or at random, with chained starts. The test fails unless both reduced engines reach both bounds.
   * - ``tb_merge_check``
     - Two harnesses, with slot spacings of 64 and 2. Random phases vary how often lanes hand descriptors, empty positions, short windows and output stalls. The test drains at the end and fails if a window is left or if fewer than 100 windows or 50 watched bits left a harness.
   * - ``tb_rls_issue_check``
     - One harness. Random phases vary the rate of candidates, the number of patterns they use (1, 2, 4 or 32), the tags, bursts of ``hold_i``, how often entries change and how many are dirty or owned by the candidate's tag, with an occasional reset. The test fails unless it reaches every corner of the cover task.
   * - ``tb_coef_check``
     - One harness, fed by a real ``bhr_rls_issue`` whose updates write back after a fixed delay of ``ADAPT_WB_LAT``, as the arithmetic does. Sectors start and end in order with tags from a small pool, statuses are offered for recent tags, and bank accesses and commands follow the register block's handshake. The test fails unless it sees a commit, a rollback, a firmware commit, a pass over dirty entries, a status applied right after its last sector ended and one applied the cycle after acceptance, a ready status waiting for an update in flight and a full queue.

Each takes ``+cycles=N`` (200,000 in ``make formal``) and ``+seed=N``.

What is not proved
------------------

- The merge is proved to a bounded depth only. An unbounded proof needs invariants that tie the harness's queues to the merge's descriptor queues, buffers and output registers.
- The engine is proved at reduced width. The full width rests on the same argument, the elaboration checks and simulation.
- A chained start is proved from metrics the engine itself reaches, not from a second engine.
- The branch metric unit, the alpha buffer and the LLR former are outside these proofs.
- The issue proof takes the candidate and ``hold_i`` as free inputs. The candidate rules of ``bhr_rls_cand``, the RLS arithmetic and the logic that forms ``hold_i`` are outside it.
- The bank proof rests on the contract above, which the issue check, the register block and the sector order keep but which no proof joins to the bank. It covers which copy every write names, not the values written, the converter's results or the snapshots.
