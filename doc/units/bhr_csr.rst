bhr_csr
=======

The register block is an APB4 slave. It holds the control registers and the sticky error bits, counts the statistics, measures the quality of every sector, pulses the bank commands, and forwards bank window accesses to ``bhr_coef``. The register map itself is given in *Interface specification*, section *Registers*, and the C header ``sw/include/bhr_ddnp_regs.h`` is generated from that table. This page describes how the block implements the map and the timing it guarantees.

.. list-table:: Modules
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``bhr_csr``
     - APB transfers, address decode, read multiplexers, control registers, commands, sticky errors, bank window forwarding
   * - ``bhr_csr_pkg``
     - Word indices, access types, field layouts and the address decode
   * - ``bhr_csr_stats``
     - Every statistics counter, with the step delay of each event source and the shared per-pattern counters
   * - ``bhr_csr_counter``
     - One saturating counter with a step delay line and a clear
   * - ``bhr_csr_quality``
     - Sector sums, the mean divider and the delay to the quality registers
   * - ``bhr_csr_divider``
     - Pipelined restoring divider, one quotient bit a stage
   * - ``bhr_csr_adder``
     - Carry-select adder split into two halves
   * - ``bhr_prefix_add``
     - Parallel-prefix adder, for the increment of the shared per-pattern counters

Ports
-----

The APB4 ports are those of the top level (see *Interface specification*, section *Ports*).

.. list-table::
   :header-rows: 1
   :widths: 28 6 66

   * - Port
     - Dir
     - Meaning
   * - ``clip_erase_o``, ``dpctl_o``
     - out
     - ``CTRL.CLIP_ERASE`` and ``LLR_SCALE``, live values that the ingress and the bank capture per sector
   * - ``bank_cfg_o``
     - out
     - ``PR_TARGET``, ``INIT_VAR`` and ``INIT_DELTA`` for the initialization pass
   * - ``bank_cmd_o``
     - out
     - One-cycle pulses of ``INIT``, ``FW_COMMIT`` and ``FW_DISCARD`` in the cycle the ``CMD`` write completes
   * - ``rls_cfg_o``
     - out
     - ``ADAPT_CTRL``, ``P_LIMIT``, ``VAR_FLOOR``, ``VAR_CEIL`` and ``INIT_DELTA``, live values that adaptation captures at the first output transfer of a sector
   * - ``bank_req_valid_o``, ``bank_req_o``
     - out
     - Bank window access, held stable until ``bank_req_done_i``
   * - ``bank_req_done_i``, ``bank_req_err_i``, ``bank_rdata_i``
     - in
     - End of the bank access, with its error and read data
   * - ``bank_pending_o``
     - out
     - A bank window access is pending: high from the cycle after its first selected cycle outside an initialization pass, through its completing cycle
   * - ``entry_dirty_i``, ``entry_select_i``, ``entry_owner_i``
     - in
     - Entry state per pattern, for ``ENTRY_STATE``
   * - ``init_busy_i``, ``init_done_i``, ``busy_i``, ``status_level_i``
     - in
     - ``STATUS`` fields, read in the completing cycle
   * - ``in_ev_i``
     - in
     - Ingress events, one cycle after the accepted beat
   * - ``coef_ev_i``
     - in
     - Bank events, one cycle after the cycle they happen in
   * - ``rls_ev_i``
     - in
     - Adaptation events, one cycle after the issue check or the write-back
   * - ``cand_valid_i``, ``cand_i``
     - in
     - The candidate record of each output transfer, in the cycle of the transfer

Transfers
---------

APB4 holds ``paddr_i``, ``pwrite_i``, ``pwdata_i`` and ``pstrb_i`` stable from the setup phase to completion, so the block registers them in every cycle and the access phase works from these copies. Every transfer completes in one of two ways:

* Registers, the pattern counters, ``ENTRY_STATE`` and every access that ends in an error complete in their first access cycle, with no wait state.
* A bank window access is forwarded to the bank as ``bank_req_o`` and completes in the cycle after ``bank_req_done_i``.

``pready_o``, ``pslverr_o`` and ``prdata_o`` are driven only in the completing cycle and are zero otherwise. The decode, the read multiplexers, the write data and the command pulses all come from the registered copies, so the only inputs that reach these outputs and ``bank_cmd_o`` in the same cycle are ``psel_i``, ``penable_i`` and the reset. The access phase is qualified by the synchronized reset itself, so ``pready_o`` is low in reset. The path from the reset synchronizer to ``pready_o`` and to the register enables is therefore timed as a data path.

The copies have no reset and are loaded during reset too. An access whose setup phase fell in reset therefore decodes its own address and write flag, and completes in the first cycle after reset with the right data and error. A reset copy would read as a read of ``ID`` in that cycle. The data itself is read in the completing cycle, and every value a read returns is the value of that cycle.

A bank window request is still decoded from ``paddr_i`` and ``pwrite_i`` in the setup phase, because it must be registered by the end of that cycle. That path ends in flops.

.. list-table:: Bank window access
   :header-rows: 1
   :widths: 40 60

   * - Cycle
     - Action
   * - Setup phase, ``init_busy_i`` low
     - Request registered, ``bank_req_valid_o`` and ``bank_pending_o`` high from the first access cycle
   * - Setup or access phase while ``init_busy_i`` is high
     - Request waits, and ``bank_req_valid_o`` rises in the cycle after the first cycle with ``init_busy_i`` low
   * - ``bank_req_done_i`` high
     - Read data and error registered, ``bank_req_valid_o`` low in the next cycle
   * - Cycle after ``bank_req_done_i``
     - Transfer completes with the registered data, ``bank_pending_o`` low from the next cycle

Address decode
--------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Address
     - Target
   * - 0x000 to 0x0FF
     - Register page of 64 words. Words 0x00 to 0x1A are mapped, the rest are errors
   * - 0x100 to 0x1FF
     - Pattern counters, read only. ``UPDATE_COUNT`` in bits 6:2 below 0x180, ``SKIP_COUNT`` above
   * - 0x1000 to 0x17FF
     - Shadow window, pattern in bits 10:6, field in bits 5:2
   * - 0x1800 to 0x1FFF
     - Active window, read only
   * - 0x2000 to 0x207F
     - ``ENTRY_STATE``, pattern in bits 6:2, read only
   * - Any other address
     - Error

An error completes at once with ``pslverr_o`` high, read data 0 and no effect. This covers unmapped words, window fields 9 to 15, and writes to read-only words, to the pattern counters and to the active window. It holds during an initialization pass too, because only mapped window accesses wait for the pass.

Register behaviour
------------------

Unused bits of a register read as 0 and ignore writes. Read-write registers apply ``pstrb_i`` byte by byte. ``CMD`` and ``ERROR`` hold all their bits in byte 0, so a write to them acts only where ``pstrb_i[0]`` is high. A register write is visible from the cycle after the transfer completes.

A ``CMD`` write pulses the matching bits of ``bank_cmd_o`` for one cycle, in the cycle the write completes, and ``bhr_coef`` applies them in the order the specification gives. ``CLEAR_STATS`` is handled here, in the same cycle. Reading ``CMD`` returns 0 without an error.

The ``ERROR`` bits are set by ``in_ev_i`` and by ``rls_ev_i.diverge`` and cleared by writing 1. A set in the same cycle as a clear leaves the bit set. A bit is visible one cycle after its report, two cycles after its event.

Statistics
----------

Every counter reaches a read exactly ``COUNT_LAT`` (4) cycles after its event. A counter is read straight from its register, so the increment of an event in cycle e is written at the end of cycle e + 3. Each source reports its events a fixed number of cycles after they happen, and ``bhr_csr_counter`` delays the step by the rest, ``COUNT_LAT`` - 1 minus the report delay. ``bhr_csr_stats`` checks at elaboration that the delays add up.

.. list-table::
   :header-rows: 1
   :widths: 30 38 12 20

   * - Counter
     - Report
     - Report delay
     - Step delay
   * - ``FRAMING_COUNT``, ``ERASED_COUNT``, ``CLIP_COUNT``
     - ``in_ev_i``
     - 1
     - 2
   * - ``DROPPED_STATUS_COUNT``, ``DISCARD_COUNT``
     - ``coef_ev_i``
     - 1
     - 2
   * - ``FW_TOOK_COUNT``
     - Completing cycle of a bank write that took an entry
     - 0
     - 3
   * - ``UPDATE_COUNT[p]``, ``SKIP_COUNT[p]``, ``OWNER_SKIP_COUNT``, ``HOLD_SKIP_COUNT``, ``DIVERGE_COUNT``
     - ``rls_ev_i``
     - 1
     - 2
   * - ``SECTOR_COUNT``
     - ``cand_valid_i`` with ``cand_i.last``
     - 0
     - 3

The bank reports ``fw_took_entry`` in the cycle after the access reads the entry, which is before the transfer completes. The block holds the report and counts it in the completing cycle of the transfer, which is the event cycle the specification names.

A ``CLEAR_STATS`` write completing in cycle r sets each counter to the step it adds in that cycle, which is the step of the event of cycle r - 3. Events of later cycles are still in the step delay lines and are counted after the clear, and events up to r - 4 are already in the counter and are cleared.

A counter adds its step in a carry-select adder that forms the upper 16 bits for either carry while the lower 16 bits are added, so no carry chain is longer than 16 bits. A carry out of the top sets the counter to 2^32 - 1, where it stays.

At most one issue check happens a cycle, so the 64 per-pattern counters share one adder, a parallel-prefix incrementer whose levels are kept through synthesis. The event is delayed by two cycles, and the counter it names is read one cycle ahead, from the event one delay stage earlier, so that the 64-to-1 read and the add fall in different cycles. When the event being counted names the same counter, the read takes the value that this cycle's write leaves, and a ``CLEAR_STATS`` in that cycle gives the counter its own hit. The count reaches its register in the same cycle as before, so the counting delay of four cycles holds. ``PatternReadAhead_A`` checks the read-ahead value against a plain read.

Sector quality
--------------

``bhr_csr_quality`` registers each output transfer and adds it to the sums of its sector in the next cycle. At the first transfer of a sector the sums start from zero and ``QUALITY_CTRL.LOW_THRESH`` of the transfer's own cycle is kept for the sector. The bit count moves in steps of two and stops at 2^20 - 1, so a full sector takes bit 0 of its last counted transfer and drops bit 1. The sum and the low count stop with it.

.. list-table:: Pipeline from the last transfer in cycle t
   :header-rows: 1
   :widths: 25 75

   * - Cycle
     - Action
   * - t
     - Transfer registered
   * - t + 1
     - Sums of the sector formed and launched into the divider
   * - t + 2 to t + 11
     - One quotient bit of MEAN = floor(16 S / N) a stage
   * - t + 12 to t + 30
     - Delay line
   * - t + 31
     - ``QUALITY``, ``QUALITY_LOW`` and ``QUALITY_BITS`` loaded from one record, visible from t + 32

The divider takes the upper 20 bits of 16 S as its first partial remainder, which is below N because the mean is below 1024. Each stage shifts in one more dividend bit and subtracts N where it can, in a 21-bit carry-select subtraction. A new sector can enter every cycle, as sector ends can follow each other on consecutive cycles after an output stall. Every stage and delay register carries a valid bit, and only the valid bits are reset.

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Assertion
     - Checks
   * - ``EnableSelected_A``, ``EnableAfterSetup_A``, ``SetupThenAccess_A``, ``WaitHolds_A``, ``EnableDropsAfterReady_A``
     - APB4 protocol at the slave
   * - ``RegisterNoWait_A``, ``SetupCopyHeld_A``, ``WriteCopyHeld_A``
     - A register access completes in its first access cycle, and the registered address, write flag, data and strobes equal the APB inputs in every access cycle
   * - ``RequestHeld_A``, ``DoneWithRequest_A``, ``ErrorWithDone_A``, ``NoBankError_A``, ``RequestMapped_A``, ``RequestAfterInit_A``, ``RequestInTransfer_A``
     - Bank request handshake
   * - ``PendingUntilComplete_A``, ``PendingFromSetup_A``
     - ``bank_pending_o`` rises after the setup phase and holds until the transfer completes
   * - ``TookInWrite_A``, ``TookBeforeComplete_A``
     - A take is reported within a bank write and before it completes
   * - ``InEventTiming_A`` and the other ``*Timing_A``
     - Report delay plus step delay plus one is ``COUNT_LAT`` for every source
   * - ``CountMatchesShadow_A``, ``Saturated_A``, ``NeverDown_A``
     - Each counter equals a shadow total of its raw steps, each added ``DELAY`` + 1 cycles after it is offered and restarted by a clear, saturated at the counter width. It saturates and holds, and never falls except on a clear
   * - ``OneIssueCheck_A``, ``PatternEventLatency_A``, ``PatternStep_A``, ``PatternCleared_A``
     - One issue check a cycle, and the per-pattern counters step exactly once per event
   * - ``Latency_A``, ``QuotientExact_A``, ``QuotientFits_A``, ``DivisorNonZero_A``
     - The divider answers after ten stages with q N <= 16 S < (q + 1) N
   * - ``QualityLatency_A``, ``QualityTag_A``
     - The quality registers load exactly ``QUALITY_LAT`` - 1 cycles after a last transfer, with its tag
   * - ``QualityMatchesShadow_A``
     - The three quality registers equal figures summed again from ``cand_i`` in plain integers, with the cap and the threshold of the first transfer, and delayed to their read cycle
   * - ``BitsCapped_A``, ``SumCapped_A``, ``LowCapped_A``
     - Each transfer adds two bits up to the cap and no more, and the sums stay within the bit count

Testbench
---------

``tb_csr`` drives the block alone, with the bank, the ingress, adaptation and the merge played by the testbench. Each test prints its steps and ends with ``TEST PASSED`` or ``TEST FAILED``.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Checks
   * - ``csr_map``
     - The C header, compiled into the testbench through DPI-C, against ``bhr_csr_pkg``: every offset, access type, reset value, field position and width, the per-pattern and window offsets, and the decode of every header address. Then through APB: reset values, writable bits with strobes, ``rls_cfg_o``, errors for read-only words, the pattern counters and unmapped offsets, and ``STATUS`` and ``ENTRY_STATE``
   * - ``csr_counters``
     - Every event source read three and four cycles after its event, ``CLEAR_STATS`` with events three and four cycles before it, ``FW_TOOK_COUNT`` at the completing cycle, then random events of every source with random reads and clears against a counter model, and saturation on an 8-bit instance
   * - ``csr_quality``
     - A ``QUALITY_CTRL`` write completing in the cycle of a first transfer and two one-beat sectors ending on consecutive cycles, then random sectors, one-beat sectors included, with gaps between transfers and threshold writes, read back to back through APB against a model, and a second instance with a 31-bit cap compared in every cycle
   * - ``csr_apb``
     - ``clip_erase_o``, ``dpctl_o`` and ``bank_cfg_o`` after strobed writes, every ``bank_cmd_o`` pulse against the completed ``CMD`` writes, ``CMD`` and ``ERROR`` written with ``pstrb_i[0]`` low, errors at once for window fields 9 to 15, active window and ``ENTRY_STATE`` writes and offsets from 0x2080, both outside and during an initialization pass, the fields of ``bank_req_o`` and the exact rise and fall of ``bank_pending_o``, and a reset in mid-test with accesses set up inside it and in its first cycle after

Run them with ``make test-csr_map``, ``make test-csr_counters``, ``make test-csr_quality`` and ``make test-csr_apb``. The header itself is written by ``sw/gen_regs.py``, and ``sw/gen_regs.py --check`` fails when the committed header no longer matches the specification.

Adding a register
-----------------

Add the row to the register table of the specification, run ``sw/gen_regs.py``, and then make four edits: the word index in ``bhr_csr_reg_e`` and the access type in ``reg_access`` (both in ``bhr_csr_pkg``), with a field layout if it has fields, then a case in the read multiplexer and, for a writable word, in the write logic of ``bhr_csr``. Errors for unmapped words and for writes to read-only words follow from the access type. The reset value goes into ``rtl_reset`` and each field into ``rtl_field`` of ``tb_csr``, or ``csr_map`` fails. A new event counter is one more ``bhr_csr_counter`` in ``bhr_csr_stats``, with the report delay of its source.

Synthesis
---------

Synthesized alone at the ASAP7 slow corner (``make synth TOP=bhr_csr SYNTH_UNITS= SYNTH_DIR=build/synth/csr``), the block has 18,502 cells, 4,765 of them registers, and meets the 1.667 ns period with a worst slack of +240.8 ps after the 25 ps of clock uncertainty. The worst paths run from ``rst_ni`` and the registered read address to ``prdata_o``, against the 30% port budgets of the constraints. The 64 per-pattern counters (2,048 registers) and the quality pipeline (about 1,900 registers, most of them in the divider and the delay line) are most of the registers.
