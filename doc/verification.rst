Verification
============

The top-level testbench drives ``bhr_ddnp`` through its four ports and checks every value the block returns against a transaction model. The model and the tests are written from *Interface specification* alone, so a wrong choice inside the RTL shows up as a mismatch instead of being copied into the expected values.

Testbench
---------

The testbench top (``tb_top``) holds the clock, the block, a port bundle and a bundle of the block's internal candidate records. Its classes live in three packages.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Package
     - Contents
   * - ``bhr_model_pkg``
     - The transaction model. ``bhr_bank_model`` holds the registers and both copies of the bank with select, dirty and owner bits, and the coefficient conversion (its RECIP, LN and KLN2 tables are computed from their formulas). ``bhr_detector`` is the windowed max-log-MAP with the distance of every bit to the next erasure (``erasure_gaps``). ``bhr_rls::update`` is the RLS arithmetic of *Interface specification*, section *RLS arithmetic*, on 64-bit integers. ``bhr_block_model`` is the cycle engine: initialization passes, the status queue with its waits, issue checks, updates in flight and their write-backs, bank window accesses, lagged statistics counters (``bhr_counter``), sticky ``ERROR`` bits and the quality figures. The detector and RLS functions are static, so that unit testbenches can call them.
   * - ``bhr_tb_pkg``
     - The sector transaction, an AXI4-Stream source with random gaps, a sink with random and long stalls, the status and APB drivers, the port monitor, the scoreboard with its event log and timeline, the covergroups and the test classes.
   * - ``bhr_cand_pkg``
     - The candidate record checker. The scoreboard hands it every output transfer with its sector and beat, and it compares the record taken in that cycle once the sector's expected values exist.

Drivers change their signals on the falling clock edge. The monitor samples every port one time unit before the rising edge and logs, with its cycle, every input beat, output transfer, accepted status, APB selection and completion, and every change of ``s_axis_tready_o``, ``status_ready_o`` and ``status_valid_i``. LLRs, tags and ``tlast`` are compared as soon as the sector's expected values exist. Everything else is compared by the timeline.

Model timeline
~~~~~~~~~~~~~~

Adaptation makes the bank depend on the decisions and APP magnitudes of every sector, and those are known only when the sector's last beat has been accepted and the model has detected it. Output beats of a long sector leave well before that, and each of them decides an issue check two cycles later. The scoreboard therefore replays the log cycle by cycle behind real time. The timeline stops before the first cycle that holds an issue check whose sector has no results yet, and catches up when that sector's last beat arrives. A sector's snapshot is taken when the timeline reaches its first beat. This is always possible before the sector's last beat, because only transfers of earlier, complete sectors come before it.

The engine takes the events of one cycle in this order, and every read sees the state at the start of the cycle:

#. the input beat, where a first beat takes the sector's snapshot (active coefficients, ``CTRL.CLIP_ERASE``, ``LLR_SCALE.SA`` and ``LLR_SCALE.SO``) and the beat adds its framing, erasure and clip events;
#. the output transfer, where a first transfer captures the sector's adaptation and quality controls, the transfer schedules its issue check for two cycles later, and a last transfer counts the sector, sets its end and captures its quality figures;
#. the first selected cycle of an APB transfer, which opens a bank window access;
#. the accepted status, which notes the sectors of its tag that it must wait for;
#. the APB completion, whose read data and error are compared;
#. the end of the cycle: the issue check due, the application of the head status, write-backs, the APB write or command, the end of an initialization pass, and the start of a bank window access's pending cycles.

At a reset the timeline replays everything before it. A sector cut short by the reset takes its expected values, and the bits its candidates use, from the source's plan. At the end of a test the timeline replays up to the last cycle, and an event it never reached, or an issue check it could not decide, fails the test.

Checks
------

Every test checks the following, and prints ``TEST FAILED`` if any of them fails.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - LLRs, tag and ``tlast``
     - Exactly one output beat for every input beat, in order, equal to the model. The zero bits of ``m_axis_tdata_o`` must be zero.
   * - Candidate records
     - ``cand_valid`` inside ``bhr_ddnp`` is high in every cycle with an output transfer and in no other cycle, and ``cand`` then equals the model in every field of *Design notes*, section Merge: the tag, training flag, first and last beat, and for each bit the LLR, hard decision, APP magnitude, sample, erasure after clip erasure, known bit and distance to the next erased bit. The number of records checked is printed at the end of the test.
   * - Output stream
     - The payload is held and valid stays high while ``m_axis_tready_i`` is low. No output bit is unknown.
   * - Reset
     - While ``rst_ni`` is low and in the two cycles after it rises, ``s_axis_tready_o``, ``status_ready_o`` and ``pready_o`` are low and ``m_axis_tvalid_o`` is low.
   * - APB
     - PRDATA and PSLVERR of every completion equal the model in the cycle it completes, for every register, counter, window field and entry state. A register access, an access to fields 9 to 15 and a write to the active window complete in their first access cycle.
   * - Bank window accesses
     - An access never completes during an initialization pass or with an update in flight, and it completes at most 46 cycles (``ADAPT_FLIGHT`` plus ten) after its first pending cycle.
   * - Initialization
     - ``STATUS.INIT_BUSY`` reads 1 in exactly the cycles of each pass. ``s_axis_tready_o`` is low in every cycle of a pass, so no beat is accepted then.
   * - Status queue
     - ``status_ready_o`` is high exactly when no pass runs and fewer than four statuses are queued. ``STATUS_LEVEL`` equals the statuses queued at the start of the read's cycle.
   * - Statistics
     - Every counter read equals the events of the model from the last ``CMD.CLEAR_STATS`` window up to four cycles before the read.
   * - ``ERROR``
     - A bit reads 1 when an event set it four or more cycles before the read and no clear could have removed it, and 0 when no event could have set it. Reads in between are not judged.
   * - ``STATUS`` and ``QUALITY``
     - ``INIT_DONE``, ``BUSY`` and the three quality registers equal the model in the cycle of the read.
   * - End of test
     - Every expected beat arrived, no beat arrived in the 200 quiet cycles after the last one, every register, counter, window field and entry state read at the end equals the model, and the timeline replayed every event.
   * - Watchdog
     - A test still running at its cycle limit fails.

Running the tests
-----------------

``make test`` builds ``tb_top`` once and runs every entry of ``dv/tests.mk``, in the team simulator unless you set ``SIM=verilator``. ``make test-NAME`` runs one entry, and the log is written to ``build/test/SIM/NAME.log``. The design starts every run from a random state.

Each entry passes ``+TEST`` (the test class) and ``+SEED`` (the seed of every random choice). You can also pass ``+SECTORS`` and ``+STALLS`` to change the size of the tests that take them, and ``+MAX_CYCLES`` to change the watchdog. To repeat a failure, run the same test and seed.

A test prints each phase and, every ten sectors, the sectors, beats and mismatches so far. A mismatch is printed with the test, the seed, the cycle, the sector, the beat and the bits, and the expected and seen values. The first 20 are printed and the rest are counted. The last lines give a summary, the cover counts, the candidate records checked and the verdict.

A test that fails on a known fault of the design stays in the suite and is named in ``KNOWN_ISSUE_TESTS`` of ``dv/tests.mk`` until the fault is fixed. ``make test`` still runs it and prints ``known issue: NAME failed``, or ``known issue: NAME passed, take it off the list`` once it passes. Its outcome is left out of the closing line ``N passed, M failed`` and does not fail the target. ``make test-NAME`` reports such a test like any other.

Writing a test
~~~~~~~~~~~~~~

A test class extends ``bhr_test`` and fills in ``body()``. The base class resets the block, runs the body, drains the traffic, reads every register at a quiet point and prints the verdict. Every APB access a test makes is compared by the scoreboard, so a test only drives traffic and, where a corner must be reached, calls ``require()``. These tasks and functions serve adaptation tests:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Task or function
     - Action
   * - ``enable_adaptation(train_en, dd_en, forget_k, threshold, margin)``, ``disable_adaptation()``
     - Write ``ADAPT_CTRL``
   * - ``set_divergence_limits(p_limit, var_floor, var_ceil)``, ``set_low_thresh(threshold)``
     - Write ``P_LIMIT``, ``VAR_FLOOR``, ``VAR_CEIL`` and ``QUALITY_CTRL``
   * - ``env.adapt_sector(beats, tag, training, ...)``, ``env.set_tag(sector, tag, training)``, ``env.fill_known(sector, value)``, ``env.erase_bits(sector, first, count)``
     - Build a sector with one tag and training flag, set every known bit, or erase a run of bits
   * - ``send_status(tag, pass, gap)``, ``wait_statuses()``
     - Queue a decoder status after a gap of idle cycles, and wait until every queued status has been accepted
   * - ``read_entry(pattern, active, values)``, ``read_entry_state(pattern, value)``, ``read_statistics()``, ``clear_stats()``
     - Read a whole entry through either window, an entry state, or every counter and quality register, and issue ``CMD.CLEAR_STATS``
   * - ``wait_quiet()``
     - Wait until the drivers are idle, every beat is out, the timeline has caught up, no pass runs, nothing is in flight, no status is queued, and the lags of the counters, ``ERROR`` and the quality figures have passed
   * - ``expected_register(addr)``
     - The model's value of any register for a read in the next cycle, valid once ``wait_quiet()`` has returned
   * - ``env.coverage.issue_outcomes``, ``status_outcomes``, ``divergence_reads``, ``bank_during_updates``, ``clear_meetings``, ``quality_captures``
     - Counts of the adaptation cover points, indexed by ``issue_outcome_e`` and ``status_outcome_e``, for ``require()``

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 20 40 18 22

   * - Test
     - What it checks
     - Finding or corner case
     - Cover points
   * - ``smoke``
     - Six sectors from one beat to 700 beats at full rate.
     - 
     - ``sector_cg``
   * - ``sector_lengths``
     - Back-to-back sectors of 1, 2, 31, 32, 33, 63, 64, 65 and more beats, then random sectors with input gaps, 70% output ready and new controls every six sectors.
     - every length from one beat
     - ``sector_cg``
   * - ``stall_finding1``
     - Long sectors with an output stall of 1,000 to 5,000 cycles, started at points spread over two window periods of output, with input offered every cycle.
     - finding 1, stalls of thousands of cycles mid-window
     - ``stall_cg``, ``buffer_cg``
   * - ``stall_random``
     - Random sectors under random stalls of 300 to 6,000 cycles.
     - finding 1, long stalls
     - ``stall_cg``
   * - ``stall_out_of_order``
     - Output held from reset while sector 1 (windows 0 to 2), sector 2 (windows 6 to 10) and sector 3 (from window 14) arrive, so that lane 0 holds windows 0 and 2 and lane 1 runs ahead. Window 6 must not see sector 3's samples after the output resumes.
     - finding 1, lanes out of order
     - ``buffer_cg``
   * - ``one_beat_between``
     - A one-beat sector (and two in a row) between a long sector and the next.
     - finding 2
     - ``sector_cg``
   * - ``pause_after_one_beat``
     - A sector whose successor pauses for 3,000 cycles after one beat. The first sector must drain before the successor resumes, and its latency is measured.
     - finding 2
     - 
   * - ``first_after_reset``
     - The same sector as the first after reset, from random state and after resets in mid-traffic, with identical LLRs every time.
     - finding 7
     - 
   * - ``predecessor_independence``
     - The same sector after five different predecessors, with identical LLRs.
     - finding 7
     - 
   * - ``apriori_extremes``
     - A-priori LLRs of -32 and +31 on every bit with SA of 4095, 16 and 0, over low-noise, random and capped samples.
     - finding 9
     - a-priori extremes, required by the test
   * - ``erasure_bursts``
     - Bursts across a window boundary, at the sector start and end, single erasures at window edges, a wholly erased sector, erasures exactly 63 and 64 bits after a bit, and clipped samples with ``CLIP_ERASE`` off and on.
     - bursts at window and sector edges
     - ``erase_cg``, and clipped bits with ``CLIP_ERASE`` off and on, required by the test
   * - ``apb_during_sector``
     - Random bank writes, reads, control writes, commits and discards during sectors, then first beats in the cycle of a register write, a command and a bank write.
     - APB writes during a sector, meetings
     - ``apb_cg``, ``meeting_cg``
   * - ``bank_commands``
     - Register masks and byte strobes, field writes with strobes, commit and discard, a pass from a new target, variance and delta, and a new configuration written during a pass, which must wait for the next pass.
     - firmware commit and discard
     - ``apb_cg``
   * - ``bank_field_after_discard``
     - A whole entry written and discarded, then one field written. The rest of the entry must come from the active copy, before and after a commit.
     - finding 3
     - 
   * - ``bank_readback_after_reset``
     - Both windows of every entry after reset from random state, and after resets that follow bank traffic.
     - finding 3
     - 
   * - ``apb_errors``
     - Unmapped addresses, fields 9 to 15, writes to read-only registers and to the active window and entry states, also during a pass and during a sector.
     - PSLVERR cases
     - ``apb_cg``
   * - ``reset_mid_traffic``
     - Six resets during sectors, stalls, statuses and a waiting bank write. An ID read, a beat and a status are offered in the first cycle after reset, and the read must complete there.
     - reset alone, first cycle after reset
     - 
   * - ``status_queue``
     - Statuses back to back, during a pass and with gaps, with ``STATUS`` and ``DROPPED_STATUS_COUNT`` read throughout.
     - status queue full, dropped statuses
     - ``bhr_csr.BankWaitsForInit_C``, and a full status queue, required by the test
   * - ``init_during_sector``
     - ``CMD.INIT`` (also restarted, and with commit and discard) during a sector from a changed target. Input must wait, the sector keeps its snapshot and the next sector sees the new bank.
     - init command during a sector
     - 
   * - ``framing_errors``
     - Tag and training changes inside a sector, both in one beat, a sector of 40,962 bits, and clears of each sticky bit.
     - over-length sector
     - ``sector_cg``
   * - ``throughput``
     - Three back-to-back sectors of 40,960 bits with output ready high.
     - finding 2, full-length sector
     - ``sector_cg``
   * - ``random_a``, ``random_b``
     - Everything at once on two seeds: random sectors, stalls, statuses and APB traffic.
     - 
     - every covergroup
   * - ``error_clear_meeting``
     - An ``ERROR`` clear completing from five cycles before to eight cycles after the beat that changes the tag or the training flag. A clear up to the beat's cycle must leave the bit set, and a clear more than three cycles after it must clear the bit. Clears in between are not judged. The model sets the bit at the beat, so the test sets it again when the clear falls in the beat's cycle.
     - set and clear in one cycle
     - ``bhr_csr.ErrorSetAndClear_C``
   * - ``overlength_long``
     - A sector 300 beats past 40,960 bits with a tag change before the limit and a training change after it, then a sector two beats past the limit. ``OVERLENGTH`` is set and ``FRAMING_COUNT`` counts each sector once for its length.
     - beats past the limit
     - ``sector_cg``
   * - ``stall_phases``
     - Output stalls of 1, 6, 40, 300, 1,500 and 4,500 cycles, each from the first, the 14th and the last beat of a window.
     - every stall length at every phase
     - ``stall_cg``
   * - ``bank_conversion_rails``
     - Every field of every entry on either side of a saturation point of the conversion, or at an end of its range, then sectors detected with that bank. The test also requires that the model gives other LLRs for at least one of these sectors when the means and taps wrap instead of saturating.
     - saturating conversion
     - 
   * - ``buffers_ahead``
     - The output held behind a sector of one window, then sectors of 1, 40, 100, 135, 170, 200 and 300 beats. The input takes the next sector and blocks, so each length puts another number of windows ahead of the output (1, 2, 4, 5, 6, 7 and 10 with seed 81). The test requires every bin of ``ahead_cp`` while blocked.
     - buffers ahead of a held output
     - ``buffer_cg``
   * - ``quality_writes``, ``clear_meeting_sides``
     - ``quality_writes`` writes the three quality registers with random strobes before the first sector, between sectors and while one passes, and requires every write to be seen. ``clear_meeting_sides`` completes ``CMD.CLEAR_STATS`` 2 to 9 cycles after one erased beat and requires a clear that meets it only on the cleared side and one that meets it only on the kept side.
     - writes to read-only quality registers, a clear beside one event
     - ``apb_cg.class_write_cross.quality_x_auto_1``, ``clear_cg.meeting_cp.event_cleared``, ``clear_cg.meeting_cp.event_kept``

Measurements
~~~~~~~~~~~~

Measurements are printed as ``make test measurement`` lines, and a miss fails the test.

.. list-table::
   :header-rows: 1

   * - Figure
     - Limit (cycles)
     - Test
   * - First beat to next first beat, back-to-back 40,960-bit sectors
     - 20,576
     - ``throughput``
   * - Largest latency from a beat's acceptance to its LLR beat, at full rate
     - 320
     - ``throughput``
   * - Largest latency of a sector whose successor pauses after one beat
     - 320
     - ``pause_after_one_beat``

Cover points
~~~~~~~~~~~~

Every cover point of the plan is a covergroup bin of a testbench or a cover property of the RTL, and it is named here as ``make coverage`` names it in ``build/coverage/summary.txt``. A bin is named by covergroup, coverpoint or cross, and bin (``stall_cg.length_phase_cross.huge_x_window_end``), and a cover property by module and label (``bhr_csr.ErrorSetAndClear_C``). ``make coverage`` fails when a point is never hit, unless it is listed with its reason in ``dv/coverage_unhit.txt`` (see `Coverage`_). The top-level covergroups are in ``bhr_coverage``, and every test prints the counts behind them in its last lines.

.. list-table:: Covergroups of the top-level testbench
   :header-rows: 1
   :widths: 22 78

   * - Covergroup
     - Coverpoints and bins
   * - ``sector_cg``
     - ``length_cp``: one beat, under 64 bits, a multiple of 64 bits, a short last window, 40,960 bits, over 40,960 bits
   * - ``erase_cg``
     - ``place_cp``: an erased bit at a window start, at a window end, at the sector start, at the sector end, and a burst across a window boundary
   * - ``stall_cg``
     - ``length_cp`` (1, 2 to 15, 16 to 255, 256 to 1,023, 1,024 to 4,095 and 4,096 or more cycles) crossed with ``phase_cp`` (the stalled output beat first, inside or last in its window)
   * - ``apb_cg``
     - ``class_cp`` (each register group, both windows, entry states, window holes and unmapped addresses) crossed with ``write_cp`` (read or write), and ``error_cp`` (PSLVERR)
   * - ``meeting_cg``
     - ``kind_cp``: a first beat accepted in the cycle a register write, a command or a bank write completes
   * - ``buffer_cg``
     - ``ahead_cp`` (windows accepted but not yet sent, that is input beats less output beats, from 0 to 3, each of 4 to 7, and 8 or more) crossed with ``blocked_cp`` (sampled when a long output stall has held the input for 64 cycles, which is how the lanes' full buffers show at the ports)
   * - ``issue_cg``
     - ``outcome_cp`` (issued, skipped for a hold, skipped for an update of the pattern in flight, skipped for another owner) crossed with ``training_cp`` (training or decision-directed sector)
   * - ``status_cg``
     - ``outcome_cp``: applied as a pass, applied as a fail, dropped, waited for a sector of its tag, waited for updates in flight
   * - ``divergence_cg``
     - ``seen_cp``: a read of ``DIVERGE_COUNT`` that returns a count above zero and equals the model
   * - ``bank_access_cg``
     - ``waited_cp`` (an access that became pending with or without updates in flight) crossed with ``write_cp``
   * - ``clear_cg``
     - ``meeting_cp``: ``CMD.CLEAR_STATS`` with no counter event near it, with an event four cycles before it (cleared), with an event in the last four cycles (kept), or both
   * - ``quality_cg``
     - ``length_cp``: quality figures captured for a sector under 64 bits, of 64 to 40,959 bits, and of 40,960 bits or more

The unit testbenches have covergroups of their own, which *Unit testbenches* describes with their corners: ``bmu_cg`` (``tb_bmu``), ``slot_cg`` and ``llr_cg`` (``tb_lane``), ``rls_issue_cg`` (``tb_rls``) and ``rls_math_cg`` (``tb_rls_math``). A coverpoint without bins of its own has Verilator's automatic bins (``auto_0`` and up, over the values that are not ignored), and a bin array has one bin for each value of its range (``value[0]`` for the first).

``slot_cg.jobs_cp`` ignores seven job sets {FA, F, BA, B}, read as a 4-bit value with FA as its top bit, because the slot table cannot produce them. In the slot of position n, FA and BA work on window n - 1, F on window n - 2 and B on window n - 4, and three empty positions separate two sectors. BA runs only when window n - 1 is not the first of its sector, so window n - 2 belongs to the same sector and F runs too, which rules out 2, 3, 10 and 11. FA and F together have windows n - 1 and n - 2 in one sector, so BA runs as well, which rules out 12 and 13. FA without F makes window n - 1 the first of its sector, with positions n - 2 to n - 4 empty, so B cannot run, which rules out 9. The ignored sets are left out of ``jobs_spacing_cross`` too.

.. list-table:: Cover properties of the RTL
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Cover properties
   * - ``bhr_ingress_sched``
     - ``CreditReturnStart_C``
   * - ``bhr_lane``
     - ``SlotsBackToBack_C``, ``FromForwardAcq_C``, ``FromBackwardAcq_C``, ``ReadBeforeWrite_C``
   * - ``bhr_merge``
     - ``CreditMargin_C``, ``Bypass_C``, ``SkidUsed_C``, ``BackToBack_C``
   * - ``bhr_rls_cand``
     - ``SkipDisabled_C``, ``SkipShortContext_C``, ``SkipLowConfidence_C``, ``SkipErasureBehind_C``, ``SkipErasureAhead_C``, ``SecondBitIgnored_C``, ``SecondBitChosen_C``, ``MarginMaxNoErasure_C``, ``ErasureAtMarginAhead_C``, ``ErasureAtMarginBehind_C``, ``ErasureMarginMaxAhead_C``
   * - ``bhr_rls_issue``
     - ``Issue_C``, ``SkipHold_C``, ``SkipBusy_C``, ``SkipOwner_C``, ``IssueFromShadow_C``, ``HazardEveryCycle_C``
   * - ``bhr_rls_math``
     - ``Tap1Bad_C``, ``Tap2Bad_C``, ``VarLow_C``, ``VarHigh_C``
   * - ``bhr_rls_gain``
     - ``QuadNegative_C``, ``Pi1Saturated_C``, ``Pi2Saturated_C``, ``Gain1Saturated_C``, ``Gain2Saturated_C``
   * - ``bhr_rls_pupdate``
     - ``P11Negative_C``, ``P11OverLimit_C``, ``P22Negative_C``, ``P22OverLimit_C``, ``P12Range_C``
   * - ``bhr_csr``
     - ``BankWaitsForInit_C``, ``ErrorSetAndClear_C``, ``ClearStats_C``, ``FirmwareTook_C``
   * - ``bhr_csr_counter``
     - ``ClearWithStep_C``
   * - ``bhr_csr_stats``
     - ``PatternBackToBack_C``
   * - ``bhr_csr_quality``
     - ``BackToBackSectors_C``, ``BitsAtCap_C``
   * - ``bhr_rst_sync``
     - ``Release_C``

The unit notes describe what each property shows. A point is counted over every instance of its module and every testbench that builds it.

Coverage
--------

``make coverage`` runs every test of the detector (``dv/tests.mk`` and ``dv/unit.mk``) under Verilator with ``--coverage-line`` and ``--coverage-user``, merges the data of all runs and writes ``build/coverage/summary.txt``, with annotated sources in ``build/coverage/annotated``. The summary gives the lines and branches of every design file as lcov counts them, every cover property of the RTL and every covergroup bin of the testbenches. The equalizer's tests do not run in this target. The target fails when:

* an exclusion no longer starts, or ends, on the line that its fragment names (checked before any test runs),
* a test fails, or no coverage data was written,
* lcov fails, or a design file is missing from its list (the packages, ``bhr_ram_1r1w``, ``bhr_ddnp``, ``bhr_ingress`` and ``bhr_lane`` may have no points),
* a design file is below 90% of its lines or of its branches (``COVERAGE_LIMIT``),
* a cover property or a covergroup bin was never hit and is not listed in ``dv/coverage_unhit.txt``,
* a listed point is not in the data (a listed point that was hit is only reported, so that the list can be trimmed),
* a cover property of the RTL or a covergroup of a testbench has no point in the data,
* a line of the exclusion file, of lcov's list or of the data cannot be read.

Lines and branches
~~~~~~~~~~~~~~~~~~

Verilator puts a counter on every statement block and on every arm of a decision, and keeps one for every instance. verilator_coverage writes the info file for lcov from a copy of the merged data that holds the line and branch points only, with the instance and the parameter set taken out of each point's name. Every point of a module is then counted once, over all its instances and every testbench that builds it. lcov gives the figures of each design file (``lcov --list``) and of the whole design (``lcov --summary``) from that file:

* A line is every source line that a point holds, and it is hit when one of its points was hit.
* Every point on a line that holds more than one point is a branch, and the blocks count as well. A point alone on its line is no branch, so a ``case`` item on a line of its own is counted as a line only.

``lcov --list`` prints each rate to 0.1%. The summary takes the hit count back from the rate and the number of lines or branches, which is exact below 1,000, and fails on a larger file.

On the data of this release the lines are the same as in the count of the earlier releases (2,128 of 2,134), which took every source line inside a block or an arm. The branches are not. That count took every arm of an ``if``, ``else if``, ``else``, ``case`` or ``?:`` once, 649 in all. lcov counts 778, because a block that shares its line with an arm is a branch too, a point that spans several lines is a branch on each of them where another point sits, and an arm alone on its line is none. Every branch of both counts was hit. Without the instance names taken out, an arm that some instances never take is a missed branch. ``bhr_rls_pp`` then stood at 75.9% of its branches, because the top carries of its partial products are reached by some of its instances only, and ``bhr_rls_add``, ``bhr_csr_adder`` and ``bhr_ingress_stream`` were also below 90%.

Continuous assignments carry points only for ``?:``, functions in packages (``csr_decode`` and ``reg_access`` of ``bhr_csr_pkg``) carry none, and a generate branch that is not built carries none. ``bhr_ddnp``, ``bhr_ingress`` and ``bhr_lane``, which only connect their units beside excluded checkers, ``bhr_ram_1r1w`` (whose every instance is a macro) and the packages therefore have no figures. Concurrent assertions carry no points. The cover properties of the RTL are counted apart from the lines and branches.

The BMU is measured in ``tb_bmu`` alone. Its eight instances in ``tb_top`` and four in ``tb_lane`` are built without points (``dv/coverage_bmu_off.vlt``), because their counters made these two builds take most of the time of ``make coverage``. ``tb_bmu`` builds a full BMU and one of 16 pattern units on the same inputs, and checks both against the model. The BMU declares no cover property.

Verilator 5.052 places the counter of a block after its last statement, so an arm that ends in ``return`` reads 0 however often it runs. A two-function test module shows it: an ``if`` arm that returns reads 0 after six passes, while the same arm written with a result variable reads 6. These arms are excluded, and the exclusion file names a test that fails when each of them returns another value.

Cover points in the data
~~~~~~~~~~~~~~~~~~~~~~~~

With ``--coverage-user`` Verilator writes a counter for every cover property and every covergroup bin into the same data as the lines and branches. A cover property is a point of type ``user`` with its label, its file and its line. Its count is the number of cycles in which the property matched, summed over the instances of the module. A covergroup bin is a point of type ``covergroup`` named by its group, its coverpoint or cross and its bin. Ignore and illegal bins are points too, marked with their bin type, and the summary leaves them out of the figures. A class covergroup carries no class name in the data, so the covergroup names of all testbenches must differ. Note that ``get_coverage()`` of Verilator 5.052 returns 0, so a testbench cannot report its own coverage. The summary reads the data instead.

The summary also reads the sources. Every ``BHR_COVER`` and ``cover property`` of the design files and every covergroup of the detector's testbenches must have at least one point in the data, so that a point which Verilator drops or a testbench that is not built shows as a failure and not as a point that was never hit.

Points left unhit
~~~~~~~~~~~~~~~~~

``dv/coverage_unhit.txt`` holds the points that no test hits, one a line: the point's name as the summary prints it, then the reason. A point can only be listed with a reason that holds, such as a value that the design or the testbench cannot produce. A point that a test could reach but does not is a gap in the stimulus and gets a test instead.

Exclusions
~~~~~~~~~~

Every exclusion is a line range in ``dv/coverage_exclusions.vlt`` with its reason written above it. Its comment gives the number and a fragment of the first line of the range, and of the last line when the range has more than one, in the form ``// 150 "`ifndef SYNTHESIS" 173 "`endif"``. A fragment is any part of its line without a double quote. ``make coverage`` checks every fragment against its line before it runs the tests, and names each stale exclusion with the text now on its line, for example::

   stale exclusion dv/coverage_exclusions.vlt:15: rtl/bhr_bmu.sv line 115 should hold "`ifndef SYNTHESIS" but reads "prior_positive_d = (prior_llr > 0);"

After an RTL edit you move the range to the lines that now hold the fragment, and keep the fragment. Excluding a line takes out every point on it, so a few covered arms leave the figures with the missed arm beside them.

.. list-table:: Exclusions
   :header-rows: 1
   :widths: 28 30 42

   * - Group
     - Where
     - Reason
   * - Simulation-only checkers
     - the ```ifndef SYNTHESIS`` blocks of ``bhr_bmu``, ``bhr_bmu_pattern``, ``bhr_coef``, ``bhr_coef_live``, ``bhr_csr_counter``, ``bhr_csr_divider``, ``bhr_csr_quality``, ``bhr_csr_stats``, ``bhr_ingress``, ``bhr_lane``, ``bhr_lane_acs``, ``bhr_merge`` (those of ``bhr_rls``, ``bhr_rls_cand`` and ``bhr_rls_issue`` are counted)
     - reference models and assertion signals, not built into the netlist
   * - Elaboration checks
     - every ``BHR_ASSERT_INIT`` outside the ``bhr_rls`` units, whose own are counted
     - an initial block that stops the run on a bad parameter
   * - Requests never forwarded
     - the error arm and the ``field_replace`` default of ``bhr_coef_access``
     - ``bhr_csr`` answers unmapped fields and active window writes itself
   * - Unused state codes
     - defaults of ``bhr_coef_access``, ``bhr_coef_init`` and ``bhr_csr``
     - no transition reaches them
   * - Transfer leaving early
     - ``BANK_COMPLETE`` of ``bhr_csr``
     - needs ``penable_i`` to fall without ``pready_o``, which APB4 forbids
   * - Counter saturation
     - ``bhr_csr_counter``
     - 2^32 - 1 events
   * - Clamps out of reach
     - ``rs``, the upper ``lterm`` clamp and the lower tap clamp of ``bhr_coef_conv``
     - the 24-bit fields cannot reach them
   * - Arms that end in ``return``
     - ``field_image``, the mean and upper tap saturation, the ``BACKWARD`` arms of ``bhr_lane_acs``, ``min4`` of ``bhr_lane_llr``
     - never counted by Verilator. They are shown to run by the bank read-back that ends every test, by ``bank_conversion_rails`` and by ``lane_random``

Figures
~~~~~~~

``make coverage`` on this release ran the 69 tests of the detector under Verilator and passed every check. Inside ``.ci/run`` on all eight cores of the machine it took 921 s. The figures are lcov's.

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
   * - Lines of the design files
     - 2,143 of 2,149 (99.7%), every file at least 94.7% (``bhr_bmu_pattern``, 108 of 114, measured in ``tb_bmu``)
   * - Branches of the design files
     - 791 of 791 (100%)
   * - Exclusions
     - 51 line ranges, every fragment on its line
   * - Cover properties of the design
     - 49 of 49 hit
   * - Covergroup bins of the testbenches
     - 339 of 339 hit
   * - Points listed as never hit
     - none

Runs without ``quality_writes`` and ``clear_meeting_sides`` missed ``apb_cg.class_write_cross.quality_x_auto_1``, and without the regression seeds also the two single-sided bins of ``clear_cg.meeting_cp``. The two tests were written to reach them. The exclusions of ``bhr_bmu`` and ``bhr_bmu_pattern`` had not moved with those files in earlier releases, so the figures of those releases do not carry over.

Interpretations
---------------

Where *Interface specification* leaves a value open, the model takes the reading below and the tests avoid depending on it where they can.

* Register bits outside the listed fields read 0 and ignore writes.
* The pass after reset holds ``STATUS.INIT_BUSY`` from the first cycle in which the block can accept a transfer (the third cycle after ``rst_ni`` rises) for 66 cycles.
* ``CMD.INIT`` completing in the last cycle of a pass lets that pass end as usual and starts a new one from the next cycle.
* A bank window access is a read or write of fields 0 to 8 through the shadow window, or a read of fields 0 to 8 through the active window. Writes to the active window and accesses to fields 9 to 15 complete at once with an error and are never pending.
* ``status_ready_o`` is high whenever no pass runs and fewer than four statuses are queued, counted as ``STATUS_LEVEL`` counts them. A status applied in a cycle frees its place from the next cycle.
* The quality figures count the sector's bits as the ports carry them, so a sector of N bits gives ``QUALITY_BITS`` = N up to 2^20 - 1.

Not yet covered
---------------

A full status queue can be forced from the ports only by statuses that wait for a sector of their tag, so it is counted when it happens and required only by the tests that build that case.

Mutant table
------------

The mutant table ``dv/mutants/table.tsv`` holds one-line faults in the RTL of both blocks, each with the test that must catch it. ``make mutants`` applies every row to its own copy of ``rtl/`` and runs that test, so each CI run shows whether the tests still notice a change to the sampled lines. The table is a tab-separated file with a header line and one row a fault.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Column
     - Contents
   * - ``id``
     - ``m`` and three digits, in the order of the draws. ``m002``, ``m008`` and ``m026`` have left the table (see `Rows that changed`_).
   * - ``unit``
     - The RTL file stem, such as ``bhr_merge``. Units whose names start with ``bhr_jeq`` belong to the equalizer, and the others to the detector.
   * - ``file``, ``line``
     - The source file and the line that the fault replaces
   * - ``class``
     - ``control`` or ``datapath``, as the draw classed the line
   * - ``old``
     - The code of the line, without its indent and comment
   * - ``new``
     - The same line with the fault
   * - ``test``
     - The test that must kill the row, an entry of the detector's or the equalizer's test lists
   * - ``status``
     - The outcome, and for a row that is not killed, its reason (see `Outcomes`_)

Drawing rows
~~~~~~~~~~~~

``dv/mutants/draw.py`` appends rows to the table. You name the units, the number of rows and the seed, for example::

   python3 dv/mutants/draw.py bhr_merge bhr_merge_fifo --count 10 --seed 4242

The script reads ``rtl/UNIT.sv`` of each unit and keeps the lines that hold logic. It leaves out declarations, port connections, comments, assertions, macros, the code under ```ifndef SYNTHESIS``, lines with a string or a tab, enum and parameter items, generate conditions (labelled ``g_*``), lines already in the table and lines that none of its faults fits. A line is ``control`` when it is a condition or a ``case``, when it holds a comparison, ``&&``, ``||``, ``!`` or ``?:``, or when the signal it assigns has a control name (valid, ready, state, count, ptr, sel and the like). Every other line is ``datapath``.

Half of the rows come from each class, the odd one from control, and a class that runs short is filled from the other. The lines of each class are sorted by file and line, shuffled by ``shuf`` with the seed repeated as its random source, and taken from the top. The same units, count, seed, table and RTL therefore give the same rows with the same version of ``shuf``. Each new row is numbered on from the highest id, takes its unit's test from ``dv/mutants/tests.map`` and starts as ``not run``.

The fault is the first change of the list below that fits the line. It is made in the condition of an ``if`` or in the right-hand side of an assignment, and never inside an index.

#. ``==`` and ``!=`` swapped, ``<=`` to ``<``, ``>=`` to ``>``, ``<`` to ``<=``, ``>`` to ``>=``, ``&&`` and ``||`` swapped
#. a ``!`` or ``~`` dropped
#. ``+`` and ``-`` swapped, ``&`` and ``|`` swapped
#. ``1'b0`` and ``1'b1`` swapped, ``'0`` and ``'1`` swapped
#. the first other literal raised by one, in its own width and base
#. the whole condition negated, as ``!(...)``
#. the whole right-hand side inverted, as ``~(...)``

The last change also inverts assignments of an enum value, which do not build without a cast (``m056``).

.. list-table:: Draws
   :header-rows: 1
   :widths: 18 62 20

   * - Rows
     - Units
     - Seed
   * - ``m001`` to ``m030``
     - The detector's ingress, BMU, lane, merge, bank and register units
     - not recorded
   * - ``m031``
     - ``bhr_coef_access``, in place of ``m002``
     - not recorded
   * - ``m032`` to ``m047``
     - The adaptation pipeline (the ``bhr_rls`` units), the quality figures, the LLR former and the BMU
     - not recorded
   * - ``m048`` to ``m077``
     - Every unit of ``rtl/bhr_jeq.f``
     - 6402

The equalizer's draw can be repeated from its seed on the RTL it was drawn from. The detector's rows cannot be drawn again, because their seeds were not recorded.

Running the table
~~~~~~~~~~~~~~~~~

``make mutants`` runs ``dv/mutants/run.py`` on every row of the table. ``MUTANT_BLOCK`` (``bhr_ddnp`` or ``bhr_jeq``) keeps the rows of one block, and ``MUTANT_UNITS`` keeps those of the units it names, for example ``make mutants MUTANT_UNITS="bhr_merge bhr_merge_fifo"``. CI runs the detector's rows in its step ``mutants`` and the equalizer's rows in ``jeq-mutants``.

.. list-table::
   :header-rows: 1
   :widths: 30 18 52

   * - Variable
     - Default
     - Use
   * - ``MUTANT_JOBS``
     - ``JOBS``
     - Rows run at once
   * - ``MUTANT_TIMEOUT``
     - 600
     - Wall-clock seconds of one test
   * - ``MUTANT_PROOF_TIMEOUT``
     - 1800
     - Wall-clock seconds of one proof

The runner takes these steps:

#. It counts the waived rows of each block over the whole table, and fails when a block has more than two.
#. It runs every test that the selected rows name on the unchanged RTL, each in its own folder under ``build/mutants/baseline``, and stops when one of them fails.
#. It builds each mutant in ``build/mutants/ID`` from a copy of ``rtl/``, with links to the repository's ``Makefile``, ``tools/``, ``dv/`` and ``syn/``. The row's line is replaced when its code equals ``old``. Otherwise the one line of the file whose code equals ``old`` is replaced, and a row with no such line, or more than one, is reported as ``line gone``. The new line keeps the indent and loses the comment.
#. It runs the row's test with ``make test-TEST`` on one job and one tool thread, and then, for a proved row whose test passes, the proof that its status names.
#. It prints one line for each row with its outcome and time, then the counts of each block, and fails unless every row is killed, proved or accepted.

A row whose code has moved is printed with ``(now line N)``, and you then set its ``line`` to N. The runner never writes the table, so you record each outcome in the ``status`` column yourself.

Outcomes
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Status
     - Meaning
   * - ``killed``
     - The row's test fails on the mutated copy after its simulation ran, which means that its log holds ``TEST FAILED`` (the cycle watchdog prints it too), an error message of a failed assertion or an ``$error``. A build error, a wall-clock time-out, a line that is gone and a run that ends with a nonzero exit status or without ``TEST PASSED`` but shows neither of these are never a kill, and each fails the target.
   * - ``waived: equivalent; REASON``
     - The row may survive its test, because the fault cannot be seen at the block's ports for the reason given. The reason is argued, not proved, and a block may hold at most two waived rows.
   * - ``does not build: REASON``
     - The mutated copy does not build, for example because of an inverted enum value. The row is accepted only while its build fails. Once it builds, it must be killed.
   * - ``proved: equivalent at TOP from reset; REASON``, ``proved: formal formal/mutants/ID.sby; REASON``
     - The row survives its test, and a proof shows that the fault cannot be seen. A proved row that its test kills fails the target.
   * - ``survived``, ``not run``
     - Not accepted. The row fails the target when its test passes.

A proved row names its proof in one of two forms. With ``equivalent at TOP from reset`` the runner calls ``make mutant-equiv`` in the mutant's folder. Synthesis builds TOP from the mutated RTL once, and the equivalence checker proves that netlist equal from reset both to the mutated RTL, which shows that synthesis kept the fault, and to the unchanged RTL, which shows that the fault does not reach the ports of TOP. With ``formal formal/mutants/ID.sby`` the runner runs that SymbiYosys harness, which holds the unchanged and the mutated module side by side and proves their outputs equal. The harness reads the mutated RTL from ``../../rtl`` and the unchanged RTL from ``../../rtl_orig``, both relative to the harness file. This form is used for units on which the equivalence checker was seen to fail. In both forms REASON says why the fault cannot be seen, and a proof that finds a difference, gives no answer or runs out of time fails the target.

Outcomes of this release
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 12 72

   * - Block
     - Rows
     - Outcomes
   * - Detector
     - 44
     - 42 killed. ``m021`` proved at ``bhr_ingress_intake`` by the equivalence checker (about 20 s), because ``parity_q`` is read only inside a sector and the beat that opens a sector loads it. ``m009`` proved by ``formal/mutants/m009.sby``, because its raised reset value lasts one cycle and reaches the intake only through a one-beat sector in the second cycle after reset, which the bank's initialization pass on the same reset holds off (task ``busy``). The checker found that difference at ``bhr_ingress_sched`` and ``bhr_ingress`` and gave no answer at ``bhr_ddnp``. None waived.
   * - Equalizer
     - 30
     - 24 killed. ``m051`` proved at ``bhr_jeq_frame_sync`` and ``m063`` at ``bhr_jeq_lms`` by the equivalence checker. ``m062`` proved by ``formal/mutants/m062.sby`` (the zero-phase start reads the first period only for a filtered group, and no group is filtered before the first sector start loads it) and ``m064`` by ``formal/mutants/m064.sby`` (the slot of the output register is read only with a closing beat, which loads it from the close queue), where the checker gave no answer. ``m065`` proved by ``formal/mutants/m065.sby``, a composition of eleven unit proofs (the Viterbi's records differ only in the fields it leaves unset, and no reader takes those fields, because the phase detectors take only decided groups and the framing reads bits, errors and end states only where they are set). ``m056`` does not build. None waived.

The harnesses assume only what their comments give: a reset in the first cycle, the registers without a reset powering up alike in both copies, and for ``m009`` the hold of the intake in the two cycles after reset, which its task ``busy`` proves of the bank, while the wiring of that hold in ``bhr_ddnp.sv`` is read, not proved. ``m062`` proves the header contract of the interpolator and the FIR that it assumes, with their wiring restated from ``bhr_jeq.sv``. ``m065`` takes the product registers of two copies as equal where it proves their operands equal, takes slot reuse from the specification and fewer than 65,536 groups a sector, and argues the nesting of its unit proofs from the structure of the enclosing units (``formal/mutants/m065.rst``). Each harness names the registers of its units, so a new register makes its proof fail until the harness names it too. ``make mutants MUTANT_BLOCK=bhr_ddnp`` took 4 min 37 s with three jobs, and ``MUTANT_BLOCK=bhr_jeq`` 2 min 53 s, on a shared machine.

Rows that changed
~~~~~~~~~~~~~~~~~

A row keeps its fault for as long as its code is in the design. The rows below were moved, rewritten, given another test or dropped. Their lines are those of the present RTL.

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - Row
     - Change
     - Reason
   * - ``m002``
     - Dropped before its first run, replaced by ``m031``
     - Its fault, ``state_d = ~(AccRespond);``, inverts a value of the access state enum and does not build. Such rows were not yet accepted, so ``m031``, a control line of the same unit, took its place.
   * - ``m006``
     - ``bhr_coef.sv`` line 311 to 342
     - The bank's rework, which applies statuses after their sectors end, drains before a commanded pass and adds the update port, put lines above it. Its code also stands on line 346, so the row needs its exact line.
   * - ``m007``
     - ``bhr_merge.sv`` line 297 to 306
     - The lanes' merge buffers moved into arrays of their own, and a check of the descriptor spacing was added.
   * - ``m008``
     - Dropped, after ``lane_random`` had killed it
     - Its line, ``if (!start_i) begin`` in ``bhr_lane_acs``, left when F and B began to start from a copy of the acquisition end states. The select between stepping and starting is now one line, ``assign metric_d = start_i ? start_next : loop_next;`` (line 142). The same fault there (``!start_i``) was run once on a scratch copy of the table and ``lane_random`` killed it by ``MetricSpread_A`` and model mismatches. It is not a row of the table.
   * - ``m010``
     - Test ``erasure_bursts`` to ``throughput``
     - With the parity held, every sector takes the same snapshot, so each first beat waits until the last slots of the sector before have read it. That costs rate but changes no value. ``erasure_bursts`` lets the row survive, and ``throughput`` kills it.
   * - ``m012``
     - ``bhr_coef.sv`` line 318 to 349
     - The bank's rework put lines above it.
   * - ``m013``
     - ``bhr_coef_access.sv`` line 117 to 115
     - The bank's rework, and then the change that counts a firmware take in the read cycle again, moved its line.
   * - ``m014``
     - ``bhr_lane.sv`` line 191 to ``bhr_lane_ctrl.sv`` line 255, unit ``bhr_lane`` to ``bhr_lane_ctrl``
     - The third merge buffer of each lane and the start copy of F and B moved its line in ``bhr_lane``. The step counter then moved into ``bhr_lane_ctrl`` with the rest of the lane's step control and its alpha buffer.
   * - ``m017``
     - ``bhr_coef_access.sv`` line 123 to 121
     - The bank's rework and the firmware take in the read cycle moved its line.
   * - ``m018``
     - ``bhr_csr.sv`` line 172 to 243
     - The adaptation and quality registers, and then the APB decode from the address and write flag registered in the setup phase, put lines above it.
   * - ``m019``
     - ``bhr_coef_init.sv`` line 122 to 138
     - The bank's rework put lines above it.
   * - ``m022``
     - ``bhr_coef_access.sv`` line 149 to 148
     - The bank's rework moved its line.
   * - ``m023``
     - Test ``apb_errors`` to ``erasure_bursts``, and ``bhr_csr.sv`` line 213 to 311
     - The fault makes ``CTRL.CLIP_ERASE`` change in every cycle without a write. ``apb_errors`` lets the row survive, and ``erasure_bursts``, which sends clipped samples with ``CLIP_ERASE`` off and on, kills it. The line moved with the adaptation and quality registers and the registered APB decode.
   * - ``m024``
     - ``bhr_coef_status.sv`` line 50 to 71
     - The bank's rework put lines above it.
   * - ``m026``
     - Dropped, after ``bmu_random`` had killed it
     - Its line, ``high2_q <= high2_d;`` in ``bhr_bmu_pattern``, left when the pattern unit's products were given carry-save stages. That stage is now the carry-save pair of the error tree. The carry word inverted (``error_carry_q <= ~(error_carry_d);``, line 309) and the sum word inverted (line 308) were each run once on a scratch copy of the table, and ``bmu_random`` killed both by gamma mismatches. Neither is a row of the table.
   * - ``m028``
     - ``bhr_csr.sv`` line 169 to 240
     - The adaptation and quality registers and the registered APB decode put lines above it.
   * - ``m029``
     - ``bhr_csr.sv`` line 339 to 476
     - The adaptation and quality registers and the registered APB decode put lines above it.
   * - ``m030``
     - ``bhr_coef_init.sv`` line 57 to 60
     - The bank's rework put lines above it.
   * - ``m031``
     - ``bhr_coef_access.sv`` line 213 to 208
     - The bank's rework and the firmware take in the read cycle moved its line.
   * - ``m035``
     - ``bhr_rls_recip.sv`` line 90 to 120
     - The timing rework of the RLS shifts and late adds put lines above the reciprocal's index register.
   * - ``m040``
     - Test ``rls_math_random`` to ``rls_math_corners``, and rewritten from line 343 to line 360 of ``bhr_rls_gain.sv``
     - ``rls_math_random`` lets the row survive. ``rls_math_corners`` requires gains that saturate within 2^22 of 2^32, where gains taken modulo 2^32 would keep an update that must be a divergence write, and kills it. The timing rework then formed the shifted and saturated gain for every h and wrote the saturation test as one statement. ``old`` and ``new`` now hold that statement, with the same change of ``|`` to ``&`` in the reduction of the high bits.
   * - ``m041``
     - ``bhr_bmu_pattern.sv`` line 221 to 216
     - The cost cap moved to the quadratic term alone, which removed lines above it.
   * - ``m042``
     - ``bhr_bmu_pattern.sv`` line 111 to 108
     - The cost cap on the quadratic term alone removed lines above it.
   * - ``m043``
     - ``bhr_bmu_pattern.sv`` line 180 to 175
     - The cost cap on the quadratic term alone removed lines above it.
   * - ``m047``
     - ``bhr_bmu_pattern.sv`` line 194 to 189
     - The cost cap on the quadratic term alone removed lines above it.
   * - ``m048``
     - ``bhr_jeq_timing.sv`` line 276 to 296
     - The timing unit began to place a group once both delayed streams hold its last tap, which put lines above it.
   * - ``m049``
     - ``bhr_jeq_zps.sv`` line 177 to 178
     - The zero-phase start took its estimate from groups 4 to 7. Its code also stands on line 110, so the row needs its exact line.
   * - ``m057``
     - Test ``jeq_lms_steps`` to ``jeq_apb_during_frozen``
     - The fault corrupts the held values of pending tap writes. ``jeq_lms_steps`` writes no tap, so it lets the row survive. ``jeq_apb_during_frozen`` writes taps and kills it.
   * - ``m062``
     - ``bhr_jeq_timing.sv`` line 339 to 359
     - The placement of a group once both delayed streams hold its last tap put lines above it.
   * - ``m067``
     - ``bhr_jeq_interp.sv`` line 80 to 87
     - The interpolator's span index was kept inside its array, which put lines above it.
   * - ``m072``
     - ``bhr_jeq_interp.sv`` line 89 to 96
     - The interpolator's span index was kept inside its array, which put lines above it.

Mutation probe
--------------

The mutation probe measures how well the tests catch faults in the control logic of the units where control bugs hide, and in the BMU and the lane. It is separate from the mutant table of ``make mutants``, which it leaves unchanged, and it does not run in CI. Every row of its table, ``dv/mutants/probe.tsv``, is a deliberate test bug. ``dv/mutants/probe.py`` applies each one to a copy of ``rtl/`` in ``build/probe/ID`` with the copy-and-apply code of ``dv/mutants/run.py``, so the design itself is never changed.

Mutants
~~~~~~~

The probe takes every line of the files below that the draw of ``dv/mutants/draw.py`` accepts, which leaves out declarations, comments, assertions and simulation-only code, and changes it once with the first operator of the draw's fixed list that fits the line. Lines of the control units that only carry payload (samples, bank values, LLRs and the means and variance that initialization computes) are left to the datapath mutants of the CI table. The script names them in ``PAYLOAD``. The BMU and the lane are probed on every line the draw accepts.

.. list-table::
   :header-rows: 1
   :widths: 20 40 28 12

   * - Unit
     - Files
     - Own tests
     - Mutants
   * - ``bhr_rls_issue``
     - ``bhr_rls_issue``
     - ``rls_random``, ``rls_runs``, ``rls_reset``, ``formal_rls_issue``, ``formal_coef``
     - 62
   * - ``bhr_rls_cand``
     - ``bhr_rls_cand``
     - ``rls_random``, ``rls_runs``, ``rls_reset``
     - 57
   * - ``bhr_coef``
     - ``bhr_coef``, ``bhr_coef_status``, ``bhr_coef_live``, ``bhr_coef_access``, ``bhr_coef_init``
     - ``formal_coef``
     - 219
   * - ``bhr_merge``
     - ``bhr_merge``
     - ``formal_merge``
     - 95
   * - ``bhr_ingress_sched``
     - ``bhr_ingress_sched``
     - none
     - 127
   * - ``bhr_csr_stats``
     - ``bhr_csr_stats``
     - ``csr_counters``, ``csr_apb``, ``csr_quality``, ``csr_map``
     - 30
   * - ``bhr_bmu``
     - ``bhr_bmu``, ``bhr_bmu_pattern``
     - ``bmu_random``, ``bmu_corners``, ``bmu_parity``
     - 140
   * - ``bhr_lane``
     - ``bhr_lane``, ``bhr_lane_ctrl``, ``bhr_lane_acs``, ``bhr_lane_llr``
     - ``lane_random``, ``lane_random_odd``, ``lane_back_to_back``, ``lane_corners``, ``lane_reset``
     - 242

Running the probe
~~~~~~~~~~~~~~~~~

``make probe`` runs every row that has not been run yet, unit by unit in the order of the table, with ``PROBE_JOBS`` (3) mutants at a time. ``PROBE_ARGS`` passes options to the script: ``--units`` and ``--ids`` select rows, ``--limit N`` tries only the first N top-level tests of each mutant, ``--go-on`` takes up the rows that a limited run left alive, ``--rerun`` runs rows again, and ``--eqy IDS`` writes equivalence jobs. Run it on the cores you may use, for example ``taskset -c 2-7 make probe PROBE_ARGS="--units bhr_merge --limit 3"``. The script writes each outcome into the table as soon as it is known, so an interrupted run can go on where it stopped. Two runs must not share one table, because each writes the whole table.

Every test that the probe may use must first pass on the unchanged design. Their run times are kept in ``build/probe/baseline-SIM.tsv`` together with a digest of ``rtl/``, and reused while ``rtl/`` is unchanged. Each mutant then runs its tests one at a time and stops at the first kill, in this order:

#. the unit's own tests of ``dv/unit.mk`` and ``make formal-sim``, the fastest first;
#. the top-level tests that the script names first for the unit;
#. the other tests of ``dv/tests.mk``, by baseline time divided by one plus the mutants of the unit that the test has killed so far.

A mutant is killed when a test fails after its simulation has run, which means a ``TEST FAILED`` line (the cycle watchdog prints one too), a failed assertion or an ``$error``. A build error, a failure before the simulation started and a wall-clock time-out are no kill. A test is stopped after five times its baseline time, and at least 180 s, and the next test then runs. A row reads ``alive`` when a limited run tried all its tests without a kill, and ``survived`` only when every test was tried. A row that is shown equivalent reads ``equivalent (proved)`` or ``equivalent (reasoned)``, and its note gives the reason.

The probe runs in the team simulator. A top-level test there costs an elaboration of a few seconds and a run of 5 to 30 s. A mutant that survives every top-level test costs about 510 s, and 650 s when the two longest regressions come last, with three mutants at a time on a machine loaded by other runs. A Verilator build of ``tb_top`` on a loaded machine had not finished after 47 minutes, against about six minutes on an idle machine, so one build a mutant would cost more than the tests it saves.

Equivalence
~~~~~~~~~~~

``python3 dv/mutants/probe.py --eqy ID`` writes an equivalence job for eqy in ``build/probe/eqy/ID``. It compares the unit's module before and after the change as one partition with eqy's ``sat`` strategy, and you run it with ``eqy -f ID.eqy`` in that folder. The job can prove a mutant equivalent only where the module's outputs do not change. A mutant that is equivalent because of what the rest of the block feeds the module, such as a reset value that is overwritten before use, an output that nothing reads or a queue slot that is never read, cannot be proved this way and is argued in the table of survivors. As a check of the job, it fails on p065, the killed mutant next to p064.

The job proves nothing on ``bhr_ingress_sched`` or ``bhr_bmu_pattern``. It passes p454 and p461, which change a job length and a job entry of the scheduler and are killed by ``smoke``, and p675, which inverts the error sign of the pattern unit and is killed by ``bmu_corners``. Its other passes on these modules (p458, p558, p560) are therefore not counted, and every equivalent of the scheduler, the BMU and the lane is argued.

Results
~~~~~~~

The control units were probed in five runs, three mutants at a time in the team simulator. The first pass took every row with ``--limit 3``, so that a mutant met its own tests and at most three top-level tests. The second took the rows of ``bhr_csr_stats`` and the last nine of ``bhr_ingress_sched``, which the first pass had not reached, against the whole suite (39 mutants in 1,186 s). The third took the 23 scheduler rows that the first pass had left alive against the rest of the suite, ``snapshot_reuse`` first (23 mutants in 3,209 s), and a fourth run took ``p282`` of ``bhr_coef_access``, which a simulator fault had left undecided, through the whole suite (852 s). A fifth run took the other 13 rows of ``bhr_rls_cand``, ``bhr_coef`` and ``bhr_merge`` that the first pass had left alive, all of them equivalent, through the whole suite on the later RTL (13 mutants in 2,502 s), and none was killed. Every row of the six control units that no test killed has therefore met every test of ``dv/tests.mk`` and its unit's own tests.

The lane's step control moved into ``bhr_lane_ctrl`` and the per-pattern counters took a prefix adder while the third pass ran, so its last rows and the lane probe ran on the later RTL. Neither change touched a probed line of the control units, and their killed rows were not run again.

.. list-table::
   :header-rows: 1
   :widths: 20 10 10 10 10 10 10 10 10

   * - Unit
     - Mutants
     - Killed
     - Killed by a new test
     - Build error
     - Equivalent, proved
     - Equivalent by reasoning
     - Survived, listed
     - Alive or not decided
   * - ``bhr_rls_issue``
     - 62
     - 61
     - 0
     - 1
     - 0
     - 0
     - 0
     - 0
   * - ``bhr_rls_cand``
     - 57
     - 52
     - 0
     - 0
     - 2
     - 3
     - 0
     - 0
   * - ``bhr_coef``
     - 219
     - 184
     - 4
     - 23
     - 0
     - 8
     - 0
     - 0
   * - ``bhr_merge``
     - 95
     - 87
     - 0
     - 7
     - 0
     - 1
     - 0
     - 0
   * - ``bhr_ingress_sched``
     - 127
     - 100
     - 8
     - 2
     - 0
     - 14
     - 3
     - 0
   * - ``bhr_csr_stats``
     - 30
     - 29
     - 0
     - 0
     - 0
     - 0
     - 1
     - 0
   * - Total
     - 590
     - 513
     - 12
     - 33
     - 2
     - 26
     - 4
     - 0

A row killed by a new test counts once, under that column. A row that survived and is listed met every test without being shown equivalent, and the table below gives its reason. The last column counts the rows left undecided, of which there are none.

Most kills come from the unit's own tests. ``rls_random`` killed 112 of the 113 killed mutants of ``bhr_rls_issue`` and ``bhr_rls_cand``, ``formal_coef`` 120 of the 188 of the bank and ``bank_commands`` 61, ``formal_merge`` all 87 of the merge, ``csr_counters`` 20 and ``csr_map`` 8 of the 29 of the statistics counters, and ``smoke`` 93 of the 108 of the scheduler. Many of these kills are assertions of the RTL itself, which the tests run with.

Inverting an enumerated state or an unpacked array does not build, so the state assignments of ``bhr_coef_access`` and ``bhr_coef_init``, and the pointer arrays of the merge, are not probed. The draw's operator list has no other operator for these lines.

Survivors
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 22 28 42

   * - Row
     - Line
     - Change
     - Fate
   * - p121
     - ``bhr_coef.sv`` 154
     - ``count + ...`` made ``count - ...`` in the count of discarded entries
     - Killed by ``init_partial_discard``. Every test before it discarded 0 or all 32 entries, and -32 equals 32 in the 6-bit count
   * - p177, p178, p179
     - ``bhr_coef.sv`` 359 to 361
     - Reset value of ``select_q``, ``dirty_q`` and ``owner_q`` inverted
     - Killed by ``reset_pass_reads``. The pass after reset overwrites all three, and no test before it read ``ENTRY_STATE`` during that pass
   * - p064, p066
     - ``bhr_rls_cand.sv`` 72, 74
     - ``<`` made ``<=`` and ``>`` made ``>=`` in the clamp of ``FORGET_K``
     - Equivalent, proved with eqy. At the limit both arms give the limit
   * - p073, p100, p101
     - ``bhr_rls_cand.sv`` 97, 161, 162
     - Reset value of ``sector_cfg_q``, ``run_q`` and ``context_q`` inverted
     - Equivalent by reasoning. The first transfer of a sector loads the controls and starts the run and context from constants, and the first transfer after a reset is always a first transfer
   * - p184
     - ``bhr_coef.sv`` 374
     - ``&&`` made ``||`` in ``ev_d.status_applied``
     - Equivalent by reasoning. No counter reads ``status_applied``
   * - p192, p193
     - ``bhr_coef.sv`` 391, 392
     - Reset value of ``done_q`` set, and its load inverted
     - Equivalent by reasoning. ``INIT_DONE`` is ``done_q`` while no pass runs, a pass runs from reset until its last cycle, and ``done_q`` is set by then in all three versions
   * - p209
     - ``bhr_coef_status.sv`` 53
     - ``<`` made ``<=`` in the shift of the status queue
     - Equivalent by reasoning (eqy cannot prove it at module level). The last entry then takes a value from outside the queue on a pop, but it is above the level after a pop and a push writes it before it is read
   * - p240
     - ``bhr_coef_access.sv`` 84
     - Default of ``field_image`` made all ones
     - Equivalent by reasoning. ``bhr_csr`` answers fields 9 to 15 itself, so the default is never taken
   * - p256, p290, p291
     - ``bhr_coef_access.sv`` 118, 194, 195
     - Write and read arms of a bank access swapped, the merged entry inverted
     - Killed by ``bank_commands`` on a second run. In the first pass the simulator met an internal fault, started the run again and passed the time limit, after ``bank_commands`` had already printed mismatches
   * - p282
     - ``bhr_coef_access.sv`` 177
     - Reset value of ``err_q`` set
     - Equivalent by reasoning, after it survived the whole suite (the first pass was cut short by a simulator fault). ``err_q`` is read only in ``AccRespond``, and the only way into ``AccRespond`` passes ``AccIdle``, which loads ``err_q`` with the request's error
   * - p301, p302
     - ``bhr_coef_init.sv`` 72, 73
     - Default of ``index_d`` and ``drain_d`` inverted
     - Equivalent by reasoning (eqy timed out on p301 and cannot prove p302 at module level). Outside the pass only the idle state keeps the default, its index is never used, and a start sets ``drain_q`` before the state that reads it
   * - p423
     - ``bhr_merge.sv`` 313
     - Reset value of ``main_q`` set
     - Equivalent by reasoning. ``main_q`` is read only with ``main_valid_q``, and every load that sets ``main_valid_q`` loads ``main_q``
   * - p468
     - ``bhr_ingress_sched.sv`` 125
     - ``>=`` made ``>`` in the start age
     - Killed by ``throughput``, which the first pass did not reach
   * - p483, p485
     - ``bhr_ingress_sched.sv`` 157, 159
     - ``>=`` made ``>`` in the store ages
     - Killed by ``regress_b``. A ring entry frees a cycle late, and the latency check finds a beat that waited past 320 cycles
   * - p489, p491, p492, p539, p541, p542, p545, p547
     - ``bhr_ingress_sched.sv`` 165 to 302
     - Snapshot frontier inverted or moved two or four positions on, the reach subtracted in the retirement, ``&&`` made ``||``, the retire condition inverted, a pending retirement never set, the reset of its registers inverted
     - Killed by ``snapshot_reuse``. Every one lets a sector's first beat take its parity's snapshot while the last slots of the sector before of that parity still read it, which no earlier test could show
   * - p488, p490
     - ``bhr_ingress_sched.sv`` 164, 166
     - ``>=`` made ``>`` in the snapshot ages
     - Survived the whole suite, and listed. The snapshot is freed a cycle late, which holds the next first beat of that parity a cycle longer. The LLRs and their order are unchanged, and no limit of the specification depends on that cycle
   * - p495
     - ``bhr_ingress_sched.sv`` 178
     - Reset value of ``age_q`` inverted (0)
     - Survived the whole suite, and listed. Each lane's first slot after reset starts up to 63 cycles late, and ring entries free two positions later until then. The pass after reset holds the input for most of that time, and the LLRs are unchanged
   * - p496
     - ``bhr_ingress_sched.sv`` 179
     - Reset value of ``prev_age_q`` inverted
     - Equivalent by reasoning. ``prev_age_q`` is read only while ``age_q`` is below ``StoreAge``, which happens only after a slot start, and every slot start loads ``prev_age_q`` from ``age_q``
   * - p498, p499
     - ``bhr_ingress_sched.sv`` 181, 182
     - Reset values of ``store_done_q`` and ``snap_done_q`` moved
     - Equivalent by reasoning. The reset value lives for the first cycle after reset only, while the pass after reset holds the input and no retirement is pending
   * - p508 to p512
     - ``bhr_ingress_sched.sv`` 208 to 212
     - Reset values of the slot and job registers set
     - Equivalent by reasoning. The lane and the stream readers read them only from a slot start on, and every slot start loads them
   * - p458
     - ``bhr_ingress_sched.sv`` 111
     - Length of the F job inverted
     - Equivalent by reasoning. The length only marks padding in the F stream. Inverted it marks bit 63 of a full window, whose forward step feeds no LLR, and nothing of a shorter window, whose bits past the end put out no LLR. The bit information comes from the B stream
   * - p540
     - ``bhr_ingress_sched.sv`` 288
     - Check of slot Q + 3 moved to slot Q - 3
     - Equivalent by reasoning. The next sector of the same parity starts at position Q + 8 or later, whose entry frees only once slot Q + 5 is done with the store. Slot Q + 5 starts at least 64 cycles after slot Q + 3 in the same lane, so the check of slot Q + 3 never holds a first beat
   * - p549
     - ``bhr_ingress_sched.sv`` 304
     - Reset value of ``retire_pos_q`` set
     - Equivalent by reasoning. A sector end sets the pending flag and loads the position in the same cycle, and the position is not used while the flag is clear
   * - p555, p558, p560
     - ``bhr_ingress_sched.sv`` 327 to 332
     - Reset, start value and count of ``spacing_q`` changed
     - Equivalent by reasoning. ``spacing_q`` feeds only the assertion ``SlotSpacing_A``, so the mutant weakens that check and leaves the design unchanged (p555 does not even read in synthesis)
   * - p572
     - ``bhr_csr_stats.sv`` 242
     - Saturated count made 0
     - Survived the whole suite, and listed. A per-pattern count saturates only after 2^32 events, which no simulation reaches, and the unit test checks saturation only on the 8-bit instance of the shared counter

The three tests that the probe added are in ``dv/tb/bhr_tb_probe_tests.svh`` and run with the other top-level tests. ``reset_pass_reads`` resets the block from idle and twice in mid-sector, with entries dirty, selected and owned by a sector, and reads ``ENTRY_STATE`` and ``STATUS`` back to back from the first cycle after each reset through the pass. Every entry state must read clean, select 0 and owned by firmware, and ``STATUS`` must not show ``INIT_DONE`` while ``INIT_BUSY`` is set. ``init_partial_discard`` issues ``CMD.INIT`` after sectors that leave 13 or 14 of the 32 entries dirty, with nothing in flight, and ``DISCARD_COUNT`` must move by exactly the number of dirty entries read before the command.

``snapshot_reuse`` runs sixteen rounds of three sectors from idle: one window and 1 to 10 beats, then one or two beats, then two windows. The first sector ends one window after its start, so both lanes start its last two slots together, and the third sector, which takes the first sector's snapshot parity, must wait for those slots to stop reading the snapshot rather than for its ring entry. The test writes new LLR scales, the clip-erase control and a committed bank change as soon as the first sector's first beat is in, and requires every third sector to start after those writes. The scoreboard compares every LLR of the three tests with the model as usual, so a snapshot that is taken too early shows in the last LLRs of the first sector.

No row has been run under Verilator. A row shown equivalent by reasoning has been argued from the RTL alone and has no proof.

BMU and lane
~~~~~~~~~~~~

The BMU and the lane were probed with the lane's step control and alpha buffer in ``bhr_lane_ctrl``, on their RTL with 15-bit metrics and the cost cap on the sum of the quadratic and log terms. When the cap moved to the quadratic term alone, the rows of the 13 lines that the change removed left the table (12 killed and p704, equivalent), and the others follow their lines. The probe has not been run again on these units since. Every mutant ran its unit's own tests first (``--limit 0``, 382 mutants in 1,779 s), and those left alive then ran the three top-level tests named first for the unit (``--go-on --limit 3``): ``smoke``, ``apriori_extremes`` and ``erasure_bursts`` for the BMU, and ``first_after_reset``, ``reset_mid_traffic`` and ``smoke`` for the lane. No other top-level test was run on them.

.. list-table::
   :header-rows: 1
   :widths: 20 10 10 10 10 10 10 10 10

   * - Unit
     - Mutants
     - Killed
     - Killed by a new test
     - Build error
     - Equivalent, proved
     - Equivalent by reasoning
     - Survived, listed
     - Alive or not decided
   * - ``bhr_bmu``
     - 127
     - 117
     - 0
     - 3
     - 0
     - 7
     - 0
     - 0
   * - ``bhr_lane``
     - 242
     - 192
     - 0
     - 4
     - 0
     - 46
     - 0
     - 0
   * - Total
     - 369
     - 309
     - 0
     - 7
     - 0
     - 53
     - 0
     - 0

Two of the build errors, p630 and p633, change constants of ``bhr_bmu_pattern``. An elaboration check of the module stops the first, and elaboration of the second does not finish within the time limit. ``bmu_corners`` killed all 117 killed mutants of the BMU and ``lane_reset`` 191 of the 192 of the lane, because the probe tries the fastest unit test first. No mutant that the unit tests left alive was killed by the three top-level tests, and every one of them is equivalent for one of the reasons below. The earlier probe of these units, on their RTL before the BMU was pipelined, found the same kinds.

.. list-table:: Equivalent mutants of the BMU and lane
   :header-rows: 1
   :widths: 22 38 40

   * - Rows
     - Mutated code
     - Reason
   * - p592, p593, p595, p917
     - Every stage inverted in the parity, flat and a-priori delays of ``bhr_bmu`` and the ``apri_q`` delay of ``bhr_lane_llr``
     - The stages that are read (parity 4 and 6, flat 8, a-priori 5, ``apri_q`` 4) sit behind an even number of inversions
   * - p605, p606, p609, p939, p958, p960, p964
     - ``>`` made ``>=`` or ``<`` made ``<=`` in ``prior_positive_d``, ``prior_negative_d`` and the ``APRI_CAP`` compare of ``bhr_bmu``, and the limits of magnitude, LLR and APP magnitude in ``bhr_lane_llr``
     - The compare changes only when both sides are equal, and then both branches give the same value. A zero lambda has a zero term, a product at ``APRI_CAP`` is its own cap, and a value at a limit is the limit
   * - p895, p897 to p900
     - Five compares of ``min4`` in ``bhr_lane_llr``
     - ``min4`` then returns the other of two equal inputs. The sixth compare (``a_c``) changes the result and is killed
   * - p934 to p937
     - Both compares and both limit values of ext in ``bhr_lane_llr``
     - The limit is never reached. For one bit, abs(min1 - min0) is at most one branch cost, C + L + A, plus the spread of beta, 4 (C + L). So abs(APP) is at most 27,638 and abs(ext) at most 29,686, below 32,767
   * - p957
     - Default of ``llr_d`` in ``bhr_lane_llr``
     - Every field of ``llr_d`` is assigned after its default
   * - p676
     - Mask of the error complement in ``bhr_bmu_pattern`` made two bits wider
     - The wider mask is cut back to the width of ``complement``, which keeps the same bits
   * - p735, p736, p739, p740
     - ``init`` and ``chain`` of FA and BA in ``bhr_lane``
     - FA and BA are built without the chain, so ``init_i``, ``chain_i`` and ``load_i`` reach only the assertion ``ChainBuilt_A``, which holds because ``load_i`` of FA and BA stays low
   * - p885, p888
     - Start metrics all ones in ``bhr_lane_acs``, for a chained engine without an acquisition and for an engine that is not chained
     - The LLR former reads alpha and beta relative to state 0, so any vector of equal metrics acts as all zero
   * - p862
     - ``win_q`` of ``bhr_lane_ctrl`` loaded in every cycle but the one of ``win_load``
     - ``slot_q`` holds from the cycle after a slot start until the next start, at least 64 cycles later, so ``win_q`` already holds ``b_win`` of the slot when ``win_valid_o`` rises, and ``win_o`` is read only with ``win_valid_o``
   * - p798
     - ``load_q`` of ``bhr_lane_ctrl`` kept high through the acquisition
     - A chained engine reads its start copy only at its step 0, the cycle after the acquisition load, so copies taken later are never read
   * - p801, p832
     - ``acq_active_q`` and ``step_active_q`` of ``bhr_lane_ctrl`` kept high after step 63
     - The step count runs on, but the run and start flags still clear at step 63, the count is read only while they are set, and the next load restarts it
   * - p749, p751, p766, p775 to p783, p805 to p810, p812 to p814
     - Reset values of ``slot_q``, ``lead_count_q``, ``parity_q``, ``acq_active_q``, ``acq_step_q``, the start, run and load flags, ``f_from_acq_q``, ``b_from_acq_q``, ``step_active_q``, ``step_first_q``, ``step_q`` and the three alpha directions in ``bhr_lane_ctrl``
     - Before the first slot start no engine result, alpha entry or LLR reaches an output. The acquisition and step loads restart every engine, the first F job rewrites the alpha entries before a B job reads them, and the slot start and the two loads rewrite each of these registers before a job reads it. ``last_dir_q`` only renames the alpha entries, because F writes and the next B reads with the same value

Accuracy measurement
--------------------

``make accuracy`` measures the detector's accuracy and erasure figures on the RTL and checks them against the specification's limits, which *Fixed-point study* met with the integer model. It writes ten 40,960-bit sectors at a raw bit-error rate near 10^-2 with ``dv/py/channel.py`` (seed 3000) and the coefficient bank estimated for them. It then erases a 512-bit burst in a copy of four of them: at the sector start, mid-sector on window boundaries, straddling window boundaries (bits 10,280 to 10,791) and at the sector end. The sectors are written to ``build/accuracy/sectors`` on every run and are not kept in the repository.

The testbench ``tb_accuracy`` loads the bank through the shadow window (M = m * 2^12, T = t * 2^12, VAR = V, then ``CMD.FW_COMMIT``), reads every field back from the active window, and sets ``LLR_SCALE`` to the scales of the integer model. It streams all fourteen sectors back to back with output ready held high, checks the tag, ``tlast`` and count of every output beat, and writes one LLR dump per sector to ``build/accuracy/dump``. It prints ``TEST PASSED`` only when every beat came back and every dump was written.

A second run of the testbench checks the detector on the bank that the initialization pass makes at reset. ``dv/py/channel.py --white 12`` writes two sets of four 8,192-bit sectors (seeds 3200 and 3300) on the reset target (16, 32, 16) with white Gaussian noise of 12 LSB rms, rounded and clipped to signed 8 bits, at a raw bit-error rate near 10^-2. The first set has no a-priori LLRs, and the second has a-priori LLRs with a mean of 3 nats. Every register keeps its reset value. The testbench does not load the bank. It reads the active window and compares every field with the pattern-independent bank of ``channel.initial_coefficients`` (ideal means, zero taps, VAR 33656 from ``INIT_VAR``), checks that ``LLR_SCALE`` reads the model's scales, and streams the eight sectors. Its log is ``build/acc_sim/sim_white.log``.

``dv/py/accuracy.py`` then compares the dumps with the double-precision detector and, bit for bit, with the integer model of ``dv/py/detector.py``. Hard decisions are the signs of the LLRs on both sides, because the ports carry no APP. A bit whose double-precision APP is 0 is a tie with two max-log-MAP decisions. Ties occur on the white-noise sets, because integer samples, zero taps and equal variances can give two paths the same cost. The double-precision sums round such a tie to a few 10^-15 nat either side of 0, so every APP within 10^-9 nat of 0 counts as a tie. Ties are counted and printed apart and are left out of the mismatch rate, which is taken over the other bits. The raw bit-error rate is that of the double-precision detector without the a-priori LLRs.

.. list-table::
   :header-rows: 1

   * - Figure
     - Limit
   * - Hard decisions that differ from the double-precision detector, ties left out, in the ten clean sectors and in each white-noise set
     - at most 1 in 10^4
   * - Bits whose LLR is within 1 LSB of the double-precision LLR, in the same three sets
     - at least 99%
   * - Largest \|LLR\| inside a burst
     - 1
   * - Errors a burst adds more than 16 bits from its edges, both sides together
     - 2
   * - Bits that differ from the integer model
     - 0

Each figure is printed on a ``make accuracy`` line with its limit, and a miss fails the target. A difference from the integer model names the sector, the first bit and both values, and is a fault in the RTL or in the model, which you settle against *Interface specification*. The run takes about 70 s, of which the white-noise sets take about 20 s. The simulation log is ``build/acc_sim/sim.log``, and ``ACCURACY_ARGS`` passes options to ``dv/acc/run_accuracy.py`` (for example ``--seed``, or ``--white-sectors`` for the size of each white-noise set). ``make accuracy-long`` runs 40 sectors of seeds 3100 to 3139 and white-noise sets of 16 sectors each from seeds 3400 and 3500.

Adaptation tests
----------------

The adaptation tests drive training and decision-directed sectors with adaptation enabled, return decoder statuses, and access the bank and the statistics while the block adapts. The model checks every LLR, register read, counter, entry state and bank value as usual. On top of that, each test checks the outcome that defines it, computed from *Interface specification* and never read from the design: a counter that must move by an exact amount, an entry that must be dirty for a given tag, or a committed bank that must equal a snapshot read earlier. A failed check is printed as a mismatch that starts with ``check failed``.

The tests share a base class (``bhr_adapt_test`` in ``dv/tb/bhr_tb_adapt_tests.svh``). It builds sectors from chosen data (random, all zeros, all ones, or with no two ones, or no two zeros, in a row, which confines a sector to 13 of the 32 patterns), reads the whole bank with its entry states, and reads every counter. It also logs the cycle of every output transfer, so that a test can replay the issue rule of *Interface specification*, section *Issue*, or aim an APB access at the cycle in which a known candidate is checked. Between phases a test waits for the block to go quiet and then 120 cycles more, so that every status, count and quality figure has settled.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - What it checks
     - Corner case
   * - ``adapt_training_basic``
     - A training sector, then a pass: the entries its tag owned take the shadow values read before the pass and flip their select bit, and every other entry is unchanged. A second sector, then a fail: the committed bank is bit-identical and the shadow window shows the active copy. A sector whose kind is not enabled chooses no candidate.
     - 
   * - ``hazard_single_pattern``
     - All-zero and all-one training sectors, at full output rate and at 45% output ready. ``UPDATE_COUNT`` and ``SKIP_COUNT`` of pattern 0 (or 31) must equal a replay of the issue rule over the observed transfers, and no other counter or entry may move.
     - single-pattern runs
   * - ``fail_after_next_started``
     - A sector of tag 1 confined to 13 patterns, then a random sector of tag 2. The fail for tag 1 arrives after 300 (and 600) transfers of the second sector, whose candidates were skipped on entries of tag 1. Afterwards tag 2 must own entries of tag 1's patterns, and its pass must commit exactly the shadow read before it.
     - fail after the next sector began adapting
   * - ``two_tags_both_orders``
     - Two sectors on disjoint pattern sets, with a pass for one tag and a fail for the other, in both orders, sent after both sectors and while both still run. Every entry is clean afterwards, and an entry only the failed tag can reach is bit-identical.
     - 
   * - ``second_pass_same_tag``
     - A sector detected again under the same tag. A fail applied before the retry and a fail accepted before the retry starts each leave the retry's pass to commit its own changes. A fail accepted after the retry starts covers both, and the pass that follows is dropped.
     - statuses shared by sectors of one tag
   * - ``apb_bank_during_adaptation``
     - Shadow writes and reads aimed at the pattern of a transfer's candidate, set up from the cycle after the transfer to 41 cycles later, so that the access is pending in the cycle of the check or waits for the update in flight. Each written entry must stay dirty and owned by firmware with the written value, and ``HOLD_SKIP_COUNT``, ``OWNER_SKIP_COUNT`` and ``FW_TOOK_COUNT`` must move. A pass for the owning tag is sent from three cycles before to three cycles after a write to one of its entries. The active copy must hold one of the two copies until ``CMD.FW_COMMIT``, which must then make it the copy read before the commit plus the written field. ``VAR_CEIL``, ``ADAPT_CTRL`` and ``P_LIMIT`` written during a sector take effect from the next sector only.
     - APB writes during a sector, a status meeting a bank write
   * - ``init_with_updates_in_flight``
     - ``CMD.INIT`` (also together with ``CMD.CLEAR_STATS``) during a training sector with updates in flight. ``DISCARD_COUNT`` counts at least the entries the sector had dirty, the active copy holds the initial values from the new target, also after a fail, and only a later pass changes it.
     - initialization with updates in flight
   * - ``divergence_clean_and_dirty``
     - Every update diverges under a ``VAR_CEIL`` of 0, a ``P_LIMIT`` of 0 and a ``VAR_FLOOR`` at its largest value, on clean entries and on entries the same tag left dirty. ``DIVERGE_COUNT`` must equal the updates, ``ERROR.DIVERGENCE`` must set, and each updated entry must keep its source fields with P11 and P22 at the ``INIT_DELTA`` of the sector's start and P12 at 0.
     - divergence
   * - ``fail_then_field_write``
     - A fail, then a single-field write (with full and partial strobes) to entries whose shadow copy still holds the failed sector's values, then ``CMD.FW_COMMIT``. The shadow and then the active copy must hold the committed values plus the written field.
     - stale shadow copy
   * - ``margin_63``
     - ``MARGIN`` of 63 on an all-zero training sector with a single one at bit 200, which makes patterns 1, 2, 4, 8 and 16 appear once each. An erased bit is placed nowhere, 61, 63 and 64 bits ahead and 66, 67 and 68 bits behind, and the updates of those five patterns must follow the eligibility rule.
     - erasure margin limits
   * - ``decoder_latency_statuses``
     - Twelve decision-directed sectors back to back, each status sent while the next sector is under way. ``OWNER_SKIP_COUNT`` and ``HOLD_SKIP_COUNT`` must move, and every entry must be clean at the end.
     - 
   * - ``reset_mid_adaptation``
     - Resets with updates in flight, a status waiting and a bank read waiting. A status and a register read are offered in the first cycle after reset, and the read completes there. Counters read 0, the bank holds its initial values, and no update issues until ``ADAPT_CTRL`` is written again.
     - reset in mid-adaptation
   * - ``erasure_burst_bank``
     - Two runs from reset of a sector that differ only in the samples inside a 512-bit burst, straddling window boundaries (training) and at the sector end (decision-directed), must commit bit-identical banks. A failing sector with a burst leaves the committed bank bit-identical.
     - burst at window boundaries and the sector end
   * - ``stats_random``
     - Batches of random sectors with erasures, clips, limits that make some updates diverge, and random statuses, with every statistic and quality register read during the sectors. After each batch, ``SECTOR_COUNT``, ``ERASED_COUNT`` and ``CLIP_COUNT`` must equal the accepted traffic, the update and skip counters must add up to the candidates that the eligibility rule chooses, and the quality registers must match the last sector. ``CMD.CLEAR_STATS`` then completes in the cycle of an erased beat, and the counts must keep exactly the events of the three cycles before it and later. A reset in mid-traffic is followed by statistic reads from its first cycle.
     - clear in the cycle of an event
   * - ``status_queue_full``
     - Six statuses for tags whose sectors are still in the block. ``status_ready_o`` must go low and ``STATUS_LEVEL`` must read 4. The first status of each tag decides its entries, and the four after them are dropped. A status offered one to six cycles after its sector's last output beat, around the cycle the sector ends, must then be applied to that sector.
     - full status queue, a status accepted as its sector ends

The tests run on seeds 41 to 55 in ``dv/tests.mk``. ``decoder_latency_statuses`` takes ``+SECTORS`` for its number of sectors and ``stats_random`` for the sectors of each batch.

All-features regression
-----------------------

The ``regress`` test turns every feature of the block on at once and runs at least 100 sectors on each seed. It sends them in phases of 6 to 14 sectors. Each phase draws new controls and divergence limits, then sends its sectors while a decoder returns statuses, a second thread makes APB traffic and a third schedules output stalls. The phase ends at a quiet point, where the test reads ``STATUS``, ``ERROR``, both windows of every entry with its entry state, and every counter.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Stimulus
     - Drawn as
   * - Sector length
     - 12% up to 31 beats, 63% up to 1,000 beats and 25% up to 4,000 beats, through the length kinds of the sector transaction. ``+FULL`` sectors (3 by default) of 40,960 bits are placed at random, and the second sector of the first phase has one beat.
   * - Sector kind
     - Training or decision-directed with equal odds. The tag comes from a pool of one to three tags drawn for the phase, so tags are reused while their statuses are queued. One sector in 25 of over eight beats changes its tag or training flag in a later beat.
   * - Erasures and clipping
     - The erasure kind of the sector transaction, plus a burst of 2 to 600 bits across a window boundary in 20% of the sectors, a 512-bit burst across a window boundary in every full-length sector, and a burst of 1 to 200 bits over the sector end in 10%. Up to 30% of the samples sit at a rail, with ``CTRL.CLIP_ERASE`` drawn per phase and changed during sectors.
   * - Known bits and a-priori LLRs
     - Known bits equal the data, except in 10% of the training sectors, where up to 20 of them are flipped. 12% of the sectors carry only a-priori LLRs of -32 and +31, and a quarter of the phases set ``SA`` to 0 or 4,095 with ``SO`` at 255.
   * - Decoder statuses
     - One status per sector in sector order. 8% of the sectors get none. 17% get it while the sector is still in the block (always the first sector of a phase when it has over 200 beats). When the sector has over 200 beats, five more statuses follow 30% of the time (always for that first sector), which fills the queue. 25% get it after the next sector's first 1 to 400 transfers, a fail three times in four. The rest get it 0 to 4,000 cycles after their last beat. A status passes with odds of 65%, and 10% are sent twice. One phase in five returns only fails.
   * - Output stalls
     - ``m_axis_tready_i`` high 40% to 100% of the time, drawn per phase, and in half of the phases a stall of 1 to 3,000 cycles that starts with odds of one in 1,000 each cycle. On top of that, a stall starts 32 to 128 beats after the previous one, mid-window in 80% of the cases, and lasts 1 cycle (24%), 2 to 15 (25%), 16 to 255 (25%), 256 to 1,023 (20%) or 1,024 to 6,000 cycles (6%, and every stall until the monitor has seen one of over 1,024 cycles).
   * - APB traffic
     - Busy 20% to 90% of the time, drawn per phase: shadow field writes with random strobes, reads of both windows, entry states, registers and counters, ``ADAPT_CTRL`` writes (K from 0 to 15, mostly 6 to 12, threshold 0 to 40, margin 0 to 63), ``P_LIMIT``, ``VAR_FLOOR``, ``VAR_CEIL``, ``INIT_DELTA``, ``CTRL``, ``LLR_SCALE`` and ``QUALITY_CTRL`` writes, ``CMD.FW_COMMIT`` and ``CMD.FW_DISCARD``, ``ERROR`` clears and accesses that end in an error. Each phase also issues up to two ``CMD.CLEAR_STATS`` and, in 40% of the phases, a ``CMD.INIT``. It is sometimes written together with other command bits, sometimes after a new target and variance, and sometimes again within 120 cycles, which restarts the pass.
   * - Reset
     - Resets in mid-traffic, one in each phase that holds one of ``+RESETS`` randomly chosen sectors, 30% of them during an initialization pass. Without the plusarg, 40% of the seeds get one to three resets.

Every check of `Checks`_ applies, so every output beat, candidate record and APB read is compared with the model. At the quiet point of a phase without a reset, the test also checks these rules, computed from the sector records and not from the model's counters:

* ``SECTOR_COUNT``, ``ERASED_COUNT`` and ``CLIP_COUNT`` equal the traffic since the last ``CMD.CLEAR_STATS``, and the update and skip counters add up to the candidates that the eligibility rule chooses (as in ``stats_random``). The controls of each sector are the ones the model captured at its first output transfer.
* The quality registers hold the figures of the phase's last sector.
* In a phase that returns only fails and issues no ``CMD.FW_COMMIT`` and no ``CMD.INIT``, the active window and every select bit read at its end equal those read at its start.

At the end the test requires a one-beat sector, a full-length sector (unless each one was sent in a phase with a reset, which may cut it), erasures across a window boundary and at the sector end, both a-priori extremes, a stall of over 1,024 cycles, a full status queue, a fail after the next sector began, and the reset when one was asked for. It prints a count of each stimulus it reached.

Seeds and run time
~~~~~~~~~~~~~~~~~~

``make test`` runs the test on seeds 71, 72 and 73 (``regress_a``, ``regress_b`` with ``+RESETS=1``, ``regress_c``). Outside CI, ``make regress SEEDS=N`` runs it on N other seeds, from ``REGRESS_FIRST_SEED`` (1001 by default) upwards, ``JOBS`` at a time, and closes with ``N passed, M failed``. The seed sets both ``+SEED`` and the random start state of the design. To repeat a failure of seed S, run ``make regress SEEDS=1 REGRESS_FIRST_SEED=S``. A seed that finds a fault becomes an entry of its own in ``dv/tests.mk`` and stays in ``KNOWN_ISSUE_TESTS`` until the fault is fixed.

A seed of 100 sectors with three of full length sends about 95,000 to 130,000 beats over 390,000 to 570,000 cycles. In the team simulator it takes 40 to 80 s of processor time (``time make test-regress_a``), and 56 s to 224 s of wall time on a shared eight-core machine, so the three CI seeds add about four minutes of processor time to ``make test``. The watchdog is set to 400,000 cycles plus 4,000 a sector and 30,000 a full-length sector. Under Verilator, in the coverage build of ``make coverage``, the three seeds took 260 to 361 s of wall time each. ``+SECTORS``, ``+FULL`` and ``+RESETS`` change the size of a run, for example ``+SECTORS=300,+FULL=10`` for a deeper one.

What it leaves to other tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The regression does not send over-length sectors, measure throughput or latency, aim an access at the first cycle after reset, or aim a clear or a bank access at an exact event cycle, which the tests of the tables above do. It never reaches a saturated counter or the 2^20-bit limit of the quality figures. Its counter rules are skipped in a phase with a reset, and they take each sector's controls from the model. Sectors between 4,000 beats and full length are not drawn. Shadow writes of arbitrary field values can leave a phase with few decision-directed candidates.

Adaptation measurement
----------------------

``make adaptation`` trains the RTL's bank on four sectors with known bits and checks the result against the specification's adaptation target. The learned bank must give at least 25% fewer bit errors than one shared predictor set, and its taps must lie within 0.05 of a double-precision RLS fed the same updates.

The runner ``dv/adapt/run_adaptation.py`` writes four 40,960-bit training sectors (seeds 4000 to 4003, tags 0 to 3, training flag and known bits set) and draws ten 40,960-bit test sectors (seeds 4100 to 4109) with ``dv/py/channel.py``. The channel is the one of the accuracy measurement, with transition jitter, width variation and baseline pops. The sectors are written to ``build/adaptation/sectors`` on every run.

The testbench ``tb_adapt`` starts the bank pattern-independent. It writes ``PR_TARGET`` with the channel target (16, 32, 16), ``INIT_VAR`` with the variance of the training samples about the target response, and ``INIT_DELTA`` with its reset value, then issues ``CMD.INIT`` and reads the whole active bank back. Every pattern then holds the ideal means, zero taps, one variance and P = delta I. It sets ``LLR_SCALE`` as the accuracy measurement does and writes ``ADAPT_CTRL`` with ``TRAIN_EN`` set and ``FORGET_K`` 10 (threshold and margin keep their reset values). Each training sector is then streamed with output ready held high. After its last output beat the testbench returns a pass for its tag and waits until ``STATUS`` shows an empty status queue and nothing busy, so that every entry is clean before the next sector starts and each pattern's updates form one chain across the four sectors. Once the last pass is applied, the testbench reads the active bank and the adaptation counters.

Every issued update is recorded with its cycle, tag, pattern, samples and K. The testbench reads them from five signals that the adaptation unit keeps for this purpose (``issue_valid``, ``issue_pattern``, ``issue_tag``, ``issue_samples`` and ``issue_forget_k`` of ``u_dut.u_rls``), in the cycle the update issues. The dumps go to ``build/adaptation/dump``.

The runner replays the recorded updates, pattern by pattern in issue order, through the double-precision RLS of ``dv/py/rls.py``. It starts from the values of *Interface specification*, section *Initialization*, converted from the field formats. That model is written from section *RLS arithmetic* with exact arithmetic: the true inverse correlation P (the bank holds P times 2^K), lambda = 1 - 2^-K, and the same divergence tests. ``python3 dv/py/rls.py --selftest`` checks it against the closed-form exponentially weighted least-squares taps, means and variance. The runner then detects the test sectors with the integer detector of ``dv/py/detector.py``, once with the learned bank converted as in section *Coefficient conversion* and once with one shared predictor set. That set is the least-squares fit of ``channel.estimate_bank`` with one tap pair and one variance for all patterns on the same four training sectors, rounded to the detector codes.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Figure
     - Limit
   * - Bit errors on the test sectors, learned bank against the shared set
     - at least 25% fewer
   * - Largest difference of T1 or T2 from the double-precision RLS, any pattern
     - 0.05
   * - Divergences, in ``DIVERGE_COUNT``, ``ERROR.DIVERGENCE`` and the double-precision RLS
     - 0
   * - Updates of each pattern
     - at least 1
   * - Raw bit-error rate of the test sectors with the learned bank
     - 3 x 10^-3 to 3 x 10^-2
   * - Initial bank fields that differ from *Initialization*
     - 0
   * - Patterns whose recorded updates differ from ``UPDATE_COUNT``
     - 0
   * - Recorded updates with another K, or that are not candidates of their training sector in order
     - 0
   * - Cycles between two issues of one pattern
     - at least 33
   * - Entries left dirty, statuses dropped
     - 0

Each figure is printed on a ``make adaptation`` line with its limit, together with the skip counters and the spread of the learned taps, and any miss, run error or missing dump fails the target. The simulation log is ``build/adapt_sim/sim.log``. ``ADAPTATION_ARGS`` passes options to the runner (``--forget-k``, ``--training-seed``, ``--test-seed``).

FORGET_K 10 was chosen on a separate set of sectors (training seeds 5000 to 5003, test seeds 6000 to 6009) with ``ADAPTATION_ARGS="--forget-k K --training-seed 5000 --test-seed 6000"``. On this channel the least-squares T1 of eleven transition patterns lies between 1 and 1.7, so with K of 8 or 9 their taps reach one within four sectors and those updates diverge as section *RLS arithmetic* requires. With K of 11 or 12 a pattern's roughly 1,300 updates leave about half of the initial means and variance in place (0.53 at K = 11), and the gain shrinks. K = 10 is the only value without divergences that meets the target.

.. list-table:: Choice of K, training seeds 5000 to 5003
   :header-rows: 1

   * - K
     - Divergences (RTL)
     - Fewer errors than the shared set
     - Largest tap difference
   * - 8
     - 573
     - 50.4%
     - 0.0104
   * - 9
     - 34
     - 54.6%
     - 0.0040
   * - 10
     - 0
     - 41.8%
     - 0.0007
   * - 11
     - 0
     - 11.9%
     - 0.0007
   * - 12
     - 0
     - -17.1% (more errors)
     - 0.0006

Results
~~~~~~~

``make adaptation`` with the default seeds and K = 10 gives the following figures, the same with ``SIM=verilator``. The run takes about 35 s, of which 15 s are simulation (40 s under Verilator, after a build of about six minutes).

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Limit
   * - Bit errors on 409,600 test bits, learned bank
     - 5,382 (1.31 x 10^-2)
     -
   * - Bit errors, one shared predictor set
     - 9,008 (2.20 x 10^-2)
     -
   * - Fewer errors with the learned bank
     - 40.3%
     - at least 25%
   * - Largest tap difference from the double-precision RLS
     - 0.00087 (T1 of pattern 30)
     - 0.05
   * - Divergences
     - 0
     - 0
   * - Updates per pattern
     - 1,114 to 1,361 (41,192 in all)
     - at least 1
   * - Candidates skipped for an update in flight
     - 40,720 (owner and hold skips 0)
     -
