Adaptation pipeline
===================

``bhr_rls`` turns the output stream into RLS updates of the coefficient bank. Every output transfer hands it a candidate record with two bits (see *Design notes*, section *Merge*). The unit picks at most one candidate per transfer, decides two cycles later whether it issues, reads the pattern's source entry from the bank RAM and runs the arithmetic on it. The result comes back for the shadow copy exactly ``ADAPT_WB_LAT`` cycles after the issue. The unit also times the end of every sector for the status logic, whether adaptation is on or not.

The rules that decide which candidate issues are those of *Interface specification*, sections *Candidates*, *Issue* and *Erasures*. This page describes how the unit implements them.

.. list-table:: Modules
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``bhr_rls``
     - Glue, sector end delay, divergence event, timing assertions
   * - ``bhr_rls_cand``
     - Sector controls, bit history, candidate rules and the choice of one candidate per transfer
   * - ``bhr_rls_issue``
     - Issue check, hazard timers, flight timer, source read, events of the check
   * - ``bhr_rls_math``
     - RLS arithmetic, a fixed pipeline of ``ADAPT_WB_LAT`` - 1 cycles

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 6 66

   * - Port
     - Dir
     - Meaning
   * - ``cand_valid_i``, ``cand_i``
     - in
     - Candidate record of an output transfer, in the cycle of the transfer (t)
   * - ``cfg_i``
     - in
     - Live adaptation controls from the register block, captured at a sector's first transfer
   * - ``hold_i``
     - in
     - No update may issue in this cycle (initialization pass, pending bank window access or ready head status)
   * - ``select_i``, ``dirty_i``, ``owner_i``
     - in
     - Entry state of every pattern at the start of the cycle
   * - ``src_read_o``, ``src_addr_o``
     - out
     - Bank RAM read of ``{copy, pattern}`` in the issue cycle
   * - ``src_state_i``
     - in
     - RAM read data, one cycle after the read, taken straight from the macro
   * - ``wb_valid_o``, ``wb_pattern_o``, ``wb_tag_o``, ``wb_state_o``
     - out
     - Write-back of an update into the shadow copy
   * - ``inflight_o``
     - out
     - An update issued in one of the last ``ADAPT_FLIGHT`` cycles
   * - ``end_valid_o``, ``end_tag_o``
     - out
     - End of a sector, ``SECTOR_END_LAT`` cycles after its last transfer
   * - ``ev_o``
     - out
     - Events for the statistics, one cycle after the cycle they describe

Timing
------

All cycles are counted from the output transfer t. The issue check runs in cycle c = t + ``ADAPT_ISSUE_LAT``.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Cycle
     - Action
   * - t
     - The record is registered. At a first transfer ``cfg_i`` is captured with K clamped to 6 to 12
   * - t + 1
     - Both bits are judged and the first eligible one is registered with its pattern, samples and the sector's controls
   * - c = t + 2
     - Issue check against ``hold_i``, the hazard timers and the entry state. An issued update reads its source copy
   * - c + 1
     - The update enters ``bhr_rls_math`` with the RAM data. ``ev_o`` shows the outcome of the check
   * - c + 1 to c + 32
     - The pattern is busy, so another candidate of it is skipped
   * - c + 32
     - ``wb_valid_o`` with the new entry, its pattern and tag
   * - c + 33
     - ``ev_o.diverge`` when the write-back diverged
   * - c + 1 to c + 36
     - ``inflight_o`` is high
   * - tL + 3
     - ``end_valid_o`` for a sector whose last transfer was in tL

The record is registered before any logic, because ``cand_valid_i`` follows ``m_axis_tready_i`` through the merge without a register. The issue check reads only registers of the unit and the entry state, and drives the RAM address directly.

Candidates
----------

``bhr_rls_cand`` keeps a short history of the sector in progress. It holds the data bits and the threshold flags of the last four bits, the samples of the last two bits, a count of transfers saturating at two and a running count of clear bits. A first transfer ignores the history and starts the counts afresh, so nothing of an earlier sector reaches a candidate. A bit's data value is its known bit in a training sector and its decision otherwise. Its threshold flag is its APP magnitude compared with the sector's ``THRESHOLD``.

For bit k of the transfer the pattern is the four history bits with b[k] below them, and the samples are y[k], y[k-1] and y[k-2]. The bit is eligible when all of these hold:

* the sector has had two earlier transfers, which is k >= 4;
* ``TRAIN_EN`` is set for a training sector, ``DD_EN`` for another;
* in a sector that is not a training sector, the five threshold flags are set;
* the run of clear bits that ends at b[k] is at least MARGIN + 5 long;
* the record's ``gap`` is larger than MARGIN.

The running count is the number of bits since the last erased bit, saturating at 2^``RUN_W`` - 1. It counts bits before the sector's first bit as clear, as the specification does. The record's ``gap`` saturates at 64, so a MARGIN of 63 with no erasure ahead still adapts, and an erasure exactly 63 bits ahead freezes the bit. Bit 0 of the transfer is taken when it is eligible, bit 1 otherwise.

The chosen candidate carries the whole captured control record with it, because the next sector's first transfer can replace the captured copy one cycle after the candidate's own transfer.

Issue
-----

``bhr_rls_issue`` applies the rules of the specification in their order. A hold skips the candidate. A pattern issued in the last ``ADAPT_WB_LAT`` cycles skips it as busy. A dirty pattern owned by firmware or by another tag skips it for its owner. Any other candidate issues.

Each pattern has a hazard timer of five bits and a busy bit. An issue loads the timer with ``ADAPT_WB_LAT`` - 1 and sets the busy bit. The timer counts down every cycle, and the busy bit clears in the cycle after the timer reaches zero, so the pattern is busy in exactly the 32 cycles c + 1 to c + 32. A single flight timer of six bits is loaded with ``ADAPT_FLIGHT`` on every issue and drives ``inflight_o``.

An issued update reads the shadow copy of its pattern when the pattern is dirty, and the active copy otherwise. The copy bit of ``src_addr_o`` is therefore ``select_i[p]`` XOR ``dirty_i[p]``. The update enters the arithmetic one cycle later with its samples, K, the captured controls and a side field of pattern and tag that the arithmetic carries to the write-back.

Events
------

``ev_o`` is a register. Exactly one of ``update``, ``skip_busy``, ``skip_owner`` and ``skip_hold`` is set in the cycle after each issue check, with the candidate's pattern in ``pattern``. ``diverge`` is set in the cycle after a write-back that diverged.

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Assertion
     - Checks
   * - ``OneUpdatePerPattern_A``, ``PendingBounded_A``
     - No update issues for a pattern that has one between issue and write-back, by a count of issues and write-backs kept apart from the hazard timers
   * - ``WriteBackTiming_A``, ``WriteBackSide_A``
     - Every write-back comes exactly ``ADAPT_WB_LAT`` cycles after its issue, with the same pattern and tag, and no other write-back appears
   * - ``NoIssueOnHold_A``
     - No update issues while ``hold_i`` is high
   * - ``NoIssueForeign_A``
     - No update issues for a dirty pattern owned by firmware or by another tag
   * - ``OneOutcome_A``, ``EveryCandidateDecided_A``, ``OneCheckEvent_A``
     - Each candidate gets exactly one outcome, and at most one update issues per cycle
   * - ``ReadOnIssue_A``, ``MathFed_A``, ``MathFedByIssue_A``
     - The RAM is read only in an issue cycle, and the arithmetic gets the update in the next cycle
   * - ``FlightCoversBusy_A``
     - A busy pattern always keeps ``inflight_o`` high
   * - ``EndTiming_A``, ``EndFromLast_A``
     - Sector ends come in order, each ``SECTOR_END_LAT`` cycles after its last transfer, with its tag
   * - ``FirstOpensSector_A``, ``SectorFieldsHeld_A``
     - Records open a sector only with ``first`` and keep its tag and training flag
   * - ``GapInRange_A``, ``GapSteps_A``
     - A record's ``gap`` is 1 to 64 and follows from bit 1's erase flag and gap
   * - ``ClampedK_A``, ``IssueClampedK_A``
     - The captured K lies in 6 to 12
   * - ``DivergeAfterWriteBack_A``
     - A divergence event follows a write-back
   * - ``*Known_A``
     - Controls and outputs are known, and payloads are known while valid

The cover points record a candidate passed over by each rule (``SkipDisabled_C``, ``SkipShortContext_C``, ``SkipLowConfidence_C``, ``SkipErasureBehind_C``, ``SkipErasureAhead_C``), the two choices of a transfer (``SecondBitIgnored_C``, ``SecondBitChosen_C``), a MARGIN of 63 with no erasure ahead (``MarginMaxNoErasure_C``), an erasure exactly at the margin on either side (``ErasureAtMarginAhead_C``, ``ErasureAtMarginBehind_C``, ``ErasureMarginMaxAhead_C``), each issue outcome, an update read from the shadow copy, and one pattern skipped as busy in 32 consecutive checks and issued again in the next (``HazardEveryCycle_C``).

Unit testbench
--------------

The testbench (``tb_rls``) drives the unit through its ports and checks every output in every cycle against a reference of the candidate and issue rules in ``rls_tb_pkg``. The reference is written from *Interface specification*. It judges each bit against the erasures of the whole sector rather than through the running count and ``gap``, so the two ways of reaching the same rule are compared.

Sectors are planned whole. A sector has a random tag, a training flag, a length of 2 to 2,000 bits and its own controls. Its data bits are random, one pattern throughout, periodic or in long constant runs. APP magnitudes lie around the sector's threshold, with many exactly at it and just below it. Erasures are absent, sparse single bits or one to three bursts, and margins are often 0, 1 to 4 or 63. The controls of a sector appear on ``cfg_i`` only in the cycle of its first transfer and are replaced by random values in the next cycle, so a capture in the wrong cycle is seen. Records outside transfers are random. Transfers come in bursts with gaps between them, ``hold_i`` comes in bursts, and the entry state of random patterns changes between cycles. A memory model answers each read in the next cycle and gives random data otherwise.

The testbench compares ``src_read_o`` and ``src_addr_o``, the issue signals inside the unit (``issue_valid``, ``issue_pattern``, ``issue_tag``, ``issue_samples``, ``issue_forget_k``), ``ev_o``, the inputs of ``bhr_rls_math`` one cycle after each issue (source entry, samples, K, ``P_LIMIT``, ``VAR_FLOOR``, ``VAR_CEIL``, ``INIT_DELTA`` and the side field), the write-back cycle, pattern and tag, ``inflight_o`` and ``end_valid_o`` with ``end_tag_o``. It does not check the written entry or the divergence flag, which are the arithmetic's own.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - Stimulus
   * - ``rls_random``
     - 100,000 cycles of mixed sectors, holds and entry changes. Requires every corner except the reset ones and the hazard run
   * - ``rls_runs``
     - 60,000 cycles of long single-pattern sectors at full rate with no hold and mostly clean entries, so the hazard filter trips on every check between two issues
   * - ``rls_reset``
     - 100,000 cycles as ``rls_random`` with a reset of one to six cycles every 400 to 1,500 cycles, often with updates in flight, and a first transfer in the first cycle after it in half of the cases

Each test prints its progress and the count of every corner, fails when a required corner was never reached, and ends with ``TEST PASSED`` or ``TEST FAILED``. The seeds are fixed in ``dv/unit.mk``, and the same seed gives the same cycles in both simulators.

Synthesis
---------

You can synthesize the unit alone with ``make synth TOP=bhr_rls SYNTH_UNITS= SYNTH_DIR=build/synth/rls``. The unit met the 1.667 ns period at the slow corner with 384 ps of slack (17,400 cells, 8,060 of them registers). These figures were taken while ``bhr_rls_math`` still carried the source entry through its stages unchanged, so they describe the control paths, and nearly all of the registers are that delay line. The worst path runs from ``owner_i`` through the owner compare to ``src_read_o``, with 30% of the period taken at each port.
