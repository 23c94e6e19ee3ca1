Equalizer verification
======================

The top-level testbench ``tb_jeq`` drives ``bhr_jeq`` through its ports alone and checks every output beat and every register read against a transaction model. The model and the tests are written from *Equalizer interface specification*, so a choice made inside the RTL shows up as a mismatch instead of being copied into the expected values. The design's modules start from a random two-state value in every flop, as the detector's do, and the testbench runs in the simulator and in Verilator (``SIM=verilator``).

Testbench
---------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - File
     - Contents
   * - ``dv/jeq/tb/bhr_jeq_model_pkg.sv``
     - The transaction model. ``jeq_model::run_sector`` takes a sector's captured settings and the raw samples of both readers and returns its data symbols, flags, readouts, the base position, coasting and last raw sample of every group, and the taps after the sector. Between sectors the model keeps the frequency carry and the taps.
   * - ``dv/jeq/tb/bhr_jeq_tb_pkg.sv``
     - The signal generator, the sample source, the output sink with programmable stalls, the APB4 requester, the port monitor, the scoreboard with its register mirror, the covergroups and the test classes.
   * - ``dv/jeq/tb/bhr_jeq_tb_if.sv``, ``dv/jeq/tb/tb_jeq.sv``
     - The port bundle, and the top with the block and the concurrent checks of the output stream (payload held while stalled, quiet ports in reset, known control outputs).

Drivers change their signals on the falling clock edge, and the monitor samples every port one time unit before the rising edge. In each cycle the monitor hands the scoreboard the APB completion first and the input beat second, so that a write in the cycle of a first beat is captured by that sector, as the specification requires.

Stimulus
~~~~~~~~

A read gate is generated from written bits: the 1100 preamble, the mark, random data and a short postamble. The ideal values of the programmed target are interpolated with a windowed sinc and sampled at the gate's own symbol period, with a random phase and about one LSB of noise. Reader 2 sees the same signal at 0.8 of the level with its own noise. The integer and fractional skews of ``SKEW`` are applied to the written streams, so that the delayed streams line up. Because the signal already has the target's shape, the reset taps equalize it, and most sectors find their mark. Short gates of random samples cover the sectors of one to a few beats.

How values are checked
~~~~~~~~~~~~~~~~~~~~~~

The scoreboard builds each sector from the beats the block took, and captures the register mirror at its first beat. Tap writes and ``RATIO`` writes are kept with their cycles, so that the model receives the values pending since the previous sector that took a slot. The model runs on a sector once its gate has ended and every earlier sector is settled. Its data symbols, ``tkeep``, ``tlast``, tag and flags are compared on every output beat.

Outcomes that depend on cycles are checked by rules:

* Lost sectors. A slot is free from the cycle after the later of two events, the take of the sector's last output beat and its report. The report's cycle is not visible at the ports, but it falls after the gate's last beat and at most 32 cycles after it. At a first beat, the scoreboard counts the sectors that certainly hold a slot (their last beat is taken in that cycle or later, or their gate ended in the cycle before) and those that may hold one (their last beat is taken in that cycle or later, or their gate ended 32 cycles before or less). A sector is lost when 16 certainly hold, kept when fewer than 16 may hold, and otherwise decided by the tag of the next sector that leaves. A test that has measured a report's cycle gives it to the scoreboard, which then decides exactly. The output sequence must be the input sequence without the lost sectors.
* Overflow. A sector with ``OVERFLOW`` must leave a prefix of whole beats of its expected data, then a beat with ``tkeep`` 0, ``tlast`` and the flags, with ``TRUNCATED`` as the model gives it. The scoreboard keeps a bound on the beats in the 66-beat output FIFO. The bound is one in every cycle before which the output has been ready since ``m_axis_tvalid_o`` was last low. In other cycles it grows by one, less one for a beat without ``tlast`` that left in the cycle before, and stops at 66. An overflow is accepted only when the bound reached 66 after the sector's first beat.
* Reports. A report's cycle is not visible at the ports, so a read of a counter, ``STATUS`` or a readout must match the register state after some number of the reports that can have happened, in order. A report can come from the cycle after the gate's last beat and must have come 32 cycles after it, whatever the output does, so it often comes before the sector's closing beat is taken. The report sets ``STATUS.OVERFLOW`` and counts ``OVERFLOW_COUNT``, but the ports show the flag only on the closing beat. The scoreboard therefore takes a sector's ``OVERFLOW`` from its closing beat, or as clear when the FIFO bound has stayed below 66 since its first beat. Otherwise a read of ``STATUS`` or ``OVERFLOW_COUNT`` waits until the closing beats show the flags, and is then compared with every state it can have read. ``SECTOR_COUNT``, ``LOST_COUNT`` and ``STATUS.LOST`` change at first beats and are checked to the cycle, including a clear in the same cycle.
* Taps. A ``TAP`` read is compared when no sector is in flight, with the taps the model holds for the next sector.
* Latency. With the output ready since the sector's first beat and the gate arriving beat after beat, every data symbol must leave within 64 cycles of the beat that carried its group's last tap sample. The closing beat of a cut gate is measured from the gate's last beat when that is later.
* Throughput. ``s_axis_tready_o`` must be high in every cycle outside reset, and low with ``pready_o`` and ``m_axis_tvalid_o`` in reset and the two cycles after it.

A test fails on any mismatch, on an assertion of the design or the testbench, when the block does not drain within 200,000 cycles, or when it checked fewer sectors than it needs. Every test also has a cycle budget of about four times its longest run over the seeds of ``dv/jeq/tests.mk`` and ``make jeq-regress``, and the random test's budget grows with its sector count. A test that runs past its budget, for example because the block holds ``pready_o`` or ``s_axis_tready_o`` low, prints what the testbench still waits for and ends with ``TEST FAILED`` in the simulator, before the wall-clock limit of the run.

Running the tests
-----------------

``make test`` runs every test of ``dv/jeq/tests.mk`` with the others, and ``make test-jeq_smoke`` runs one. Each test runs twice: as listed, and with ``CTRL.FREEZE`` set (the ``_frozen`` entries), which checks every value but the LMS updates on the same stimulus. A test whose failure is still open is listed in ``KNOWN_ISSUE_TESTS`` in that file.

``make jeq-regress SEEDS=N`` runs the random test on N seeds from ``JEQ_REGRESS_FIRST_SEED`` (2001), each both as listed and frozen, outside CI. The seed also sets the random start state of the design. ``JEQ_REGRESS_TESTS`` names other test classes, and ``all`` runs every class of ``dv/jeq/tests.mk``. A seed that fails on the design is added to that file as a test of its own.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it checks
   * - ``jeq_smoke``
     - Three ordinary sectors of 512 data symbols, each of which must find its mark.
   * - ``jeq_sector_lengths``
     - Gates of 1, 2, 3, 5, 8, 17, 30 and 70 beats, then whole sectors of 1 to 1,500 data symbols with and without gaps between beats.
   * - ``jeq_full_length``
     - A sector of 40,960 data symbols read 0.05% away from the programmed ratio near nominal, then an ordinary sector.
   * - ``jeq_gate_ends``
     - Gates that end in acquisition, in the sync search and in the data (``TRUNCATED``, ``SYNC_MISS``, the empty beat).
   * - ``jeq_sync_lanes``
     - The mark at each of the four lane offsets, and at the last position of the window, which is set from a run of the model on the same samples.
   * - ``jeq_ratio_ends``
     - Ratios of 1.005 and 1.24375 with gates read 0.2% faster and slower, and a sector at each end of the frequency clamp.
   * - ``jeq_skew``
     - Integer skew 63 on either reader, fractional skew alone, mixed skews and the largest of all three.
   * - ``jeq_stall_lost``
     - Output stalls of 1, 8, 63, 64, 65, 66, 200 and 3,000 cycles during the data, with one-beat gates arriving meanwhile. At least one sector must be lost and one must overflow.
   * - ``jeq_stall_64_low_ratio``
     - Six sectors of 1,200 data symbols, four at ``RATIO`` 83,886 (1.005 samples a symbol) and two at the reset ratio, with the output ready but for one stall of exactly 64 cycles in each. Each stall begins 100 to 200 cycles after the sector's first output beat, while the output has been ready since ``m_axis_tvalid_o`` was last low. No sector may overflow, and every data symbol must leave.
   * - ``jeq_slot_free_taken_last``
     - Sixteen one-beat gates back to back behind a stalled output, every one reported (``LAST_TAG`` and ``TRUNCATED_COUNT`` read 40 cycles after the last gate), then the output ready in one cycle X, 60 cycles after the last gate, in which the oldest sector's beat is taken. A one-beat gate in X + 1 must be processed. After a reset, the same with the gate in X, which must be lost.
   * - ``jeq_slot_free_report_last``
     - A sector with ``DATA_LEN`` 16 whose output is taken while its gate runs on, then fifteen one-beat gates behind it with the output stalled. The report's cycle is measured on two replays from reset, with ``LAST_TAG`` read in every even and then every odd cycle after the gate's end. A read in the report's cycle returns the value before the report, so the report is the last cycle whose read shows none. On two more replays, a one-beat gate in the report's cycle must be lost and one in the cycle after it must be processed.
   * - ``jeq_back_to_back``
     - Six sectors without gaps, with a beat taken in every cycle (measured) and the latency of every symbol.
   * - ``jeq_latency``
     - Four sectors with the output ready, one of them cut in the data, and at least 2,000 symbol latencies measured.
   * - ``jeq_apb_during``
     - Writes of taps, ``RATIO``, ``LOOP_GAIN`` and ``LMS`` while sectors run, and a burst of tap writes with one-beat gates that makes a write wait.
   * - ``jeq_freq_carry``
     - The carry between sectors, its cancelling by a ``RATIO`` write, and a sector that reaches the clamp followed by sectors that must start from ``RATIO`` and find their mark.
   * - ``jeq_mode_switch``
     - ``ACQ_GROUPS`` of 24 to 96 around the groups where the loop coasts between the acquisition and the tracking delay.
   * - ``jeq_asym_targets``
     - Targets [16, 19, 6] and [16, 14, 5] against [16, 32, 16], each with both signs of a 0.1% offset. One of the two sectors of each target must find its mark.
   * - ``jeq_registers``
     - Reset values, the map, ``pslverr`` on unmapped addresses and read-only writes, byte strobes, ``STATUS`` clearing, the counters, a write, a tap write and a counter clear in the cycle of a first beat, and sectors lost behind a stall in the cycle of a ``LOST`` clear and of a counter clear.
   * - ``jeq_reset_mid``
     - Reset in the middle of a sector with an APB read and write waiting through it and a beat in the first cycle after it, three times.
   * - ``jeq_lms_steps``
     - One to nine data symbols in a long sector, from reset, with ``MU`` 0, 2 and 4 and the held tap at 4, 0, 9 and none, and every tap read back after the sector. It has no ``_frozen`` twin.
   * - ``jeq_first_sectors``
     - The first sector after the power-on reset and after three more resets: one that finds its mark, one that misses it and one cut before the zero-phase jump, each followed by a sector that finds its mark. Then resets in the zero-phase estimate, at the jump, in the search, in the data and in the data with the output stalled, each followed either by a fresh sector or by the rest of the interrupted gate. The readouts, counters and ``STATUS`` are read from the 33rd cycle after each gate's last beat, just past the specification's limit for the report, and must equal the model's report of that sector. At least three jumps must move the instants.
   * - ``jeq_close_slots``
     - Three laps of the 16 slots with seven kinds of closing beat (a full beat, a partial one, a missed mark, a gate cut in the data or in the search, a noise gate, three beats) and two overflows. The first lap is held behind a parked output, so that a seventeenth gate is lost. Later closing beats meet a stall after the data beats have left, random short stalls, or a stall before every beat. The report of each sector is read as in ``jeq_first_sectors``. Every slot must close three sectors, and in at least two of them the closing beat must have waited.
   * - ``jeq_short_tracking``
     - Gates cut so that the model places 1 to 26 groups after an acquisition of 40, read 0.1% off the ratio, and gates cut so that their last group is D or D - 1 groups after the mark's group, each followed by a whole sector that must start with the carried frequency only after the first. Every report is read as in ``jeq_first_sectors``.
   * - ``jeq_min_back_to_back``
     - One-beat to 14-beat gates back to back, then sectors of the shortest acquisition and an 8-bit mark with one or five data symbols, cut shortly after the data and sent back to back, in the second train with noise gates between them. The readouts are read without pause while the gates arrive, and the last report of each train is read exactly. The data symbols must fall both in decided groups and in the last four groups of a sector.
   * - ``jeq_overflow_status``
     - Sectors sent from reset behind a parked output: one of 400 data symbols, which must overflow, one of 200, which must not, and the two in turn, where the second must overflow behind the first one's full FIFO. ``STATUS`` and ``OVERFLOW_COUNT`` are read without pause while the gates arrive, and once more after the last report is due and before any closing beat is taken, where they must already show every ``OVERFLOW`` flag. In a fourth run ``STATUS.OVERFLOW`` is cleared in that window and must stay clear after the closing beat.
   * - ``jeq_random``
     - Sixty sectors of random length, gaps, settings, tap writes, output stalls and register reads.

Cover points
------------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Covergroup
     - Points
   * - ``sector_cg``
     - Outcome (normal, sync miss, truncated, overflow, truncated with overflow, lost), length (one beat, ending in acquisition, in the search, in the data, complete, 40,960 symbols) and their cross. The mark's lane and the window's last position. Ratio (low end, nominal, high end), skew (none, 63 on each reader, fractional, mixed), acquisition length (24, near the switch, longer), target (symmetric, each asymmetric one) and a carried frequency.
   * - ``stall_cg``
     - Output stalls shorter than 64 cycles, of 64 and 65, up to 1,000 and beyond.
   * - ``apb_cg``
     - Register class (identifier, settings, ``STATUS``, ``CMD``, counters, readouts, taps, unmapped) crossed with read and write, and the error response.
   * - ``meeting_cg``
     - A write, a tap write and a counter clear in the cycle of a first beat, a ``STATUS`` clear in the cycle of a loss, a tap write that waits, a ``RATIO`` write between sectors, a reset in a sector and an access in the first cycle after it.

Mutants
-------

The equalizer has 30 rows of its own in the mutant table ``dv/mutants/table.tsv`` (``m048`` to ``m077``), drawn by ``dv/mutants/draw.py`` with seed 6402 across every unit of ``rtl/bhr_jeq.f``, half of them in control logic. Each row runs the test that ``dv/mutants/tests.map`` names for its unit, a unit test, ``jeq_smoke_frozen`` for the top level and the FIR, or ``jeq_lms_steps`` for the LMS. ``m057`` runs ``jeq_apb_during_frozen`` instead, because ``jeq_lms_steps`` writes no tap. How ``make mutants`` runs these rows, and when a row counts as killed, waived, accepted or proved, is described in *Verification*, section *Mutant table*.

.. list-table:: Outcomes of the equalizer's rows
   :header-rows: 1
   :widths: 30 70

   * - Outcome
     - Rows
   * - Killed
     - 24
   * - Proved equivalent
     - ``m051`` (the sync position's reset value) and ``m063`` (a one-bit cast in the LMS's count of captured sets, which the sum widens again), by the equivalence checker at ``bhr_jeq_frame_sync`` and ``bhr_jeq_lms``; ``m062`` (the reset value of the timing loop's first period), ``m064`` (the slot of a data beat in the output register) and ``m065`` (the fields that the Viterbi leaves unset in a record), by the harnesses ``formal/mutants/m062.sby``, ``m064.sby`` and ``m065.sby``. The tasks of ``m065.sby`` and how they chain are described in ``formal/mutants/m065.rst``.
   * - Waived as equivalent
     - none
   * - Does not build
     - ``m056``, which assigns an inverted state to an enum. ``make mutants`` accepts it only while its build fails.
