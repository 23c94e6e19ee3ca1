Verification
============

The top-level testbench drives ``bhr_ddnp`` through its four ports and checks every value the block returns against a transaction model. The model and the tests are written from *Interface specification* alone, so a wrong choice inside the RTL shows up as a mismatch instead of being copied into the expected values.

Testbench
---------

The testbench top (``tb_top``) holds the clock, the block and a port bundle. Its classes live in two packages.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Package
     - Contents
   * - ``bhr_model_pkg``
     - The bank with both copies, select, dirty and owner bits, the coefficient conversion (its RECIP, LN and KLN2 tables are computed from their formulas), commands, the initialization pass, the status queue, the registers with their PRDATA and PSLVERR, and the windowed max-log-MAP detector. The detector functions (``step_gammas``, ``forward_step``, ``backward_step``, ``app_of``, ``detect``) are public, so that the unit testbenches of the BMU and the lane can call them.
   * - ``bhr_tb_pkg``
     - The sector transaction, an AXI4-Stream source with random gaps, a sink with random and long stalls, the status and APB drivers, the port monitor, the scoreboard, the covergroups and the test classes.

Drivers change their signals on the falling clock edge. The monitor samples every port one time unit before the rising edge and hands the scoreboard the transfers of each cycle in this order:

#. an input beat, where a first beat takes its snapshot of the bank and of ``CTRL.CLIP_ERASE``, ``LLR_SCALE.SA`` and ``LLR_SCALE.SO`` before anything else in the cycle;
#. an APB completion, whose read data and error are compared and whose write or command then acts on the model;
#. an accepted status;
#. an output beat, which is compared with the model's LLRs for that beat, with the sector's tag and with ``tlast``.

A sector's expected LLRs are computed when its last beat is accepted. Output beats that leave earlier are held and compared then. A reset ends every sector in flight. Beats that left before the reset are still compared, using the source's plan of the cut sector, and no later beat may belong to it.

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
   * - Output stream
     - The payload is held and valid stays high while ``m_axis_tready_i`` is low. No output bit is unknown.
   * - Reset
     - While ``rst_ni`` is low and in the two cycles after it rises, ``s_axis_tready_o``, ``status_ready_o`` and ``pready_o`` are low and ``m_axis_tvalid_o`` is low.
   * - APB
     - PRDATA and PSLVERR of every completion equal the model. A register access, an access to fields 9 to 15 and a write to the active window complete in their first access cycle, and a bank window access waits at most 400 cycles.
   * - Initialization
     - ``STATUS.INIT_BUSY`` reads 0 within 200 cycles of the pass start. No beat and no status is accepted in a cycle in which ``STATUS`` reads busy.
   * - Status queue
     - ``status_ready_o`` is never low for more than 16 cycles outside reset and a pass. ``DROPPED_STATUS_COUNT`` counts every status accepted seven or more cycles before the read and none accepted in the cycle of the read, and ``STATUS_LEVEL`` never exceeds the statuses accepted in the last eight cycles.
   * - Framing
     - ``ERROR`` and ``FRAMING_COUNT`` equal the model once 64 cycles have passed since the last framing event. Closer to an event, ``ERROR`` may lack the new bits and ``FRAMING_COUNT`` may hold a value from the last 64 cycles.
   * - End of test
     - Every expected beat arrived, no beat arrived in the 200 quiet cycles after the last one, and every register, window field and entry state read at the end equals the model.
   * - Watchdog
     - A test still running at its cycle limit fails.

Running the tests
-----------------

``make test`` builds ``tb_top`` once and runs every entry of ``dv/tests.mk``, in the team simulator unless you set ``SIM=verilator``. ``make test-NAME`` runs one entry, and the log is written to ``build/test/SIM/NAME.log``. The design starts every run from a random state.

Each entry passes ``+TEST`` (the test class) and ``+SEED`` (the seed of every random choice). You can also pass ``+SECTORS`` and ``+STALLS`` to change the size of the tests that take them, and ``+MAX_CYCLES`` to change the watchdog. To repeat a failure, run the same test and seed.

A test prints each phase and, every ten sectors, the sectors, beats and mismatches so far. A mismatch is printed with the test, the seed, the cycle, the sector, the beat and the bits, and the expected and seen values. The first 20 are printed and the rest are counted. The last lines give a summary, the cover counts and the verdict.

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
     - sector lengths
   * - ``sector_lengths``
     - Back-to-back sectors of 1, 2, 31, 32, 33, 63, 64, 65 and more beats, then random sectors with input gaps, 70% output ready and new controls every six sectors.
     - every length from one beat
     - sector lengths
   * - ``stall_finding1``
     - Long sectors with an output stall of 1,000 to 5,000 cycles, started at points spread over two window periods of output, with input offered every cycle.
     - finding 1, stalls of thousands of cycles mid-window
     - stall lengths and phases, buffers ahead while blocked
   * - ``stall_random``
     - Random sectors under random stalls of 300 to 6,000 cycles.
     - finding 1, long stalls
     - stall lengths
   * - ``stall_out_of_order``
     - Output held from reset while sector 1 (windows 0 to 2), sector 2 (windows 6 to 10) and sector 3 (from window 14) arrive, so that lane 0 holds windows 0 and 2 and lane 1 runs ahead. Window 6 must not see sector 3's samples after the output resumes.
     - finding 1, lanes out of order
     - buffers ahead while blocked
   * - ``one_beat_between``
     - A one-beat sector (and two in a row) between a long sector and the next.
     - finding 2
     - sector lengths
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
     - a-priori extremes
   * - ``erasure_bursts``
     - Bursts across a window boundary, at the sector start and end, single erasures at window edges, a wholly erased sector, and clipped samples with ``CLIP_ERASE`` off and on.
     - bursts at window and sector edges
     - erasure positions, clipped bits
   * - ``apb_during_sector``
     - Random bank writes, reads, control writes, commits and discards during sectors, then first beats in the cycle of a register write, a command and a bank write.
     - APB writes during a sector, meetings
     - APB address classes, meetings
   * - ``bank_commands``
     - Register masks and byte strobes, field writes with strobes, commit and discard, a pass from a new target, variance and delta, and a new configuration written during a pass, which must wait for the next pass.
     - firmware commit and discard
     - APB address classes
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
     - APB address classes
   * - ``reset_mid_traffic``
     - Six resets during sectors, stalls, statuses and a waiting bank write. An ID read, a beat and a status are offered in the first cycle after reset, and the read must complete there.
     - reset alone, first cycle after reset
     - 
   * - ``status_queue``
     - Statuses back to back, during a pass and with gaps, with ``STATUS`` and ``DROPPED_STATUS_COUNT`` read throughout.
     - status queue full, dropped statuses
     - status queue full
   * - ``init_during_sector``
     - ``CMD.INIT`` (also restarted, and with commit and discard) during a sector from a changed target. Input must wait, the sector keeps its snapshot and the next sector sees the new bank.
     - init command during a sector
     - 
   * - ``framing_errors``
     - Tag and training changes inside a sector, both in one beat, a sector of 40,962 bits, and clears of each sticky bit.
     - over-length sector
     - sector lengths
   * - ``throughput``
     - Three back-to-back sectors of 40,960 bits with output ready high.
     - finding 2, full-length sector
     - sector lengths
   * - ``random_a``, ``random_b``
     - Everything at once on two seeds: random sectors, stalls, statuses and APB traffic.
     - 
     - all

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

The covergroups are in ``bhr_coverage``. ``make coverage`` reads them from the Verilator database, and every test prints the same counts in its last lines.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Cover point
     - Bins
   * - Sector length
     - One beat, under 64 bits, a multiple of 64 bits, a short last window, 40,960 bits, over 40,960 bits
   * - Erasure position
     - Window start, window end, sector start, sector end, a burst across a window boundary
   * - Stall length and phase
     - 1, 2 to 15, 16 to 255, 256 to 1,023, 1,024 to 4,095 and 4,096 or more cycles, crossed with the output beat's place in its window
   * - APB address class
     - Each register group, both windows, entry states, window holes and unmapped addresses, crossed with read and write
   * - Meeting
     - A first beat accepted in the cycle a register write, a command or a bank write completes
   * - Buffers ahead
     - Windows accepted but not yet sent (input beats less output beats) when a long output stall has held the input for 64 cycles, which is how the lanes' full buffers show at the ports

Interpretations
---------------

Where *Interface specification* leaves a value open, the model takes the reading below and the tests avoid depending on it where they can.

* Register bits outside the listed fields read 0 and ignore writes.
* The owner tag of ``ENTRY_STATE`` is not compared while the owner is firmware.
* A beat whose tag and training flag both change increments ``FRAMING_COUNT`` once. No test combines this with the over-length beat.

Not yet covered
---------------

Adaptation is not part of *Interface specification*, so no sector ever owns an entry. Every status is dropped, and pass and fail statuses, ``FW_TOOK_COUNT`` and sector ownership in ``ENTRY_STATE`` are checked only in that state. A full status queue is counted when it happens but cannot be forced from the ports, because the specification bounds only the time a status takes to apply.

Two cases wait for adaptation and are planned for it. ``fail_before_sector_end`` reports a fail for a sector while half of it is still to be output, lets the adaptation pipeline drain during an output pause, and checks that no entry is dirty for that tag afterwards and that reusing the tag commits nothing of the failed sector. ``bank_rmw_status`` applies a pass for the tag that owns an entry in every cycle of a firmware field write to the same entry, and checks that the active copy never holds firmware data before ``CMD.FW_COMMIT``.

Accuracy measurement
--------------------

``make accuracy`` measures the detector's accuracy and erasure figures on the RTL and checks them against the specification's limits, which *Fixed-point study* met with the integer model. It writes ten 40,960-bit sectors at a raw bit-error rate near 10^-2 with ``dv/py/channel.py`` (seed 3000) and the coefficient bank estimated for them. It then erases a 512-bit burst in a copy of four of them: at the sector start, mid-sector on window boundaries, straddling window boundaries (bits 10,280 to 10,791) and at the sector end. The sectors are written to ``build/accuracy/sectors`` on every run and are not kept in the repository.

The testbench ``tb_accuracy`` loads the bank through the shadow window (M = m * 2^12, T = t * 2^12, VAR = V, then ``CMD.FW_COMMIT``), reads every field back from the active window, and sets ``LLR_SCALE`` to the scales of the integer model. It streams all fourteen sectors back to back with output ready held high, checks the tag, ``tlast`` and count of every output beat, and writes one LLR dump per sector to ``build/accuracy/dump``. It prints ``TEST PASSED`` only when every beat came back and every dump was written.

``dv/py/accuracy.py`` then compares the dumps with the double-precision detector and, bit for bit, with the integer model of ``dv/py/detector.py``. Hard decisions are the signs of the LLRs on both sides, because the ports carry no APP.

.. list-table::
   :header-rows: 1

   * - Figure
     - Limit
   * - Hard decisions that differ from the double-precision detector, ten clean sectors
     - at most 1 in 10^4
   * - Bits whose LLR is within 1 LSB of the double-precision LLR
     - at least 99%
   * - Largest \|LLR\| inside a burst
     - 1
   * - Errors a burst adds more than 16 bits from its edges, both sides together
     - 2
   * - Bits that differ from the integer model
     - 0

Each figure is printed on a ``make accuracy`` line with its limit, and a miss fails the target. A difference from the integer model names the sector, the first bit and both values, and is a fault in the RTL or in the model, which you settle against *Interface specification*. The run takes under a minute. The simulation log is ``build/acc_sim/sim.log``, and ``ACCURACY_ARGS`` passes options to ``dv/acc/run_accuracy.py`` (for example ``--seed``).
