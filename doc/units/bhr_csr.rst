bhr_csr
=======

The register block is an APB4 slave. It holds the control registers, the sticky error bits and the event counters, pulses the bank commands, and forwards bank window accesses to ``bhr_coef``. The register map itself is given in *Interface specification*, section Registers. This page describes how the block implements it and the timing it guarantees.

The unit is ``bhr_csr`` with two helpers: ``bhr_csr_pkg``, which holds the register map (word indices, access types, field layouts and the address decode), and ``bhr_csr_counter``, a saturating event counter.

Transfers
---------

The address is decoded from ``paddr_i`` and ``pwrite_i``, which APB4 holds stable for the whole transfer. Every transfer completes in one of two ways:

* Registers, ``ENTRY_STATE`` and every access that ends in an error complete in their first access cycle, with no wait state.
* A bank window access is forwarded to the bank as ``bank_req_o`` and completes in the cycle after ``bank_req_done_i``.

``pready_o``, ``pslverr_o`` and ``prdata_o`` are driven only in the completing cycle and are zero otherwise. The access phase is qualified by the synchronized reset itself, so ``pready_o`` is low in reset, and an access whose setup phase fell in reset completes in the first cycle after reset. The path from the reset synchronizer to ``pready_o`` and to the register enables is therefore timed as a data path.

.. list-table:: Bank window access
   :header-rows: 1
   :widths: 40 60

   * - Cycle
     - Action
   * - Setup phase, ``init_busy_i`` low
     - Request registered, ``bank_req_valid_o`` high from the first access cycle
   * - Setup or access phase while ``init_busy_i`` is high
     - Request waits, and ``bank_req_valid_o`` rises in the cycle after the first cycle with ``init_busy_i`` low
   * - ``bank_req_done_i`` high
     - Read data and error registered, ``bank_req_valid_o`` low in the next cycle
   * - Cycle after ``bank_req_done_i``
     - Transfer completes with the registered data

The request fields (pattern, field, copy, write data and strobes) stay stable while ``bank_req_valid_o`` is high. A read request carries zero write data and strobes.

Address decode
--------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Address
     - Target
   * - 0x000 to 0x0FF
     - Register page of 64 words. Words 0x00 to 0x2C are mapped, the rest are errors
   * - 0x1000 to 0x17FF
     - Shadow window, pattern in bits 10:6, field in bits 5:2
   * - 0x1800 to 0x1FFF
     - Active window, read only
   * - 0x2000 to 0x207F
     - ``ENTRY_STATE``, pattern in bits 6:2, read only
   * - Any other address
     - Error

An error completes at once with ``pslverr_o`` high, read data 0 and no effect. This covers unmapped words, window fields 9 to 15, and writes to read-only words and to the active window. It holds during an initialization pass too, because only mapped window accesses wait for the pass.

Register behaviour
------------------

Unused bits of a register read as 0 and ignore writes. Read-write registers apply ``pstrb_i`` byte by byte. ``CMD`` and ``ERROR`` hold all their bits in byte 0, so a write to them acts only where ``pstrb_i[0]`` is high. A register write is visible from the cycle after the transfer completes.

A ``CMD`` write pulses the matching bits of ``bank_cmd_o`` for one cycle, in the cycle the write completes. All bits written together pulse together, and ``bhr_coef`` applies them in the order the specification gives. Reading ``CMD`` returns 0 without an error.

The ``ERROR`` bits are set by ``in_ev_i`` and cleared by writing 1. A set in the same cycle as a clear leaves the bit set.

.. list-table:: Event counters
   :header-rows: 1
   :widths: 35 65

   * - Counter
     - Step per cycle
   * - ``FRAMING_COUNT``
     - 1 for ``tag_change`` or ``training_change``, plus 1 for ``overlength``
   * - ``DROPPED_STATUS_COUNT``
     - 1 for ``status_dropped``
   * - ``FW_TOOK_COUNT``
     - 1 for ``fw_took_entry``

A counter saturates at 2^32 - 1 and a read returns the value from before the increment of the same cycle. ``STATUS`` and ``ENTRY_STATE`` are read straight from ``init_busy_i``, ``status_level_i`` and the entry state inputs in the completing cycle.

Adding a register
-----------------

A new register word needs four edits: its word index in ``bhr_csr_reg_e`` and its access type in ``reg_access`` (both in ``bhr_csr_pkg``), with a field layout if it has fields, then a case in the read multiplexer and, for a writable word, in the write logic of ``bhr_csr``. Errors for unmapped words and for writes to read-only words follow from the access type. A block of per-pattern words, as for ``ENTRY_STATE``, gets a region and a target of its own in ``csr_decode``. A new event counter is one more ``bhr_csr_counter``.

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Checks
   * - ``EnableSelected_A``, ``EnableAfterSetup_A``
     - ``penable_i`` only with ``psel_i`` and only after a setup cycle
   * - ``SetupThenAccess_A``, ``WaitHolds_A``
     - A setup cycle is followed by an access phase, and address, direction, data and strobes stay stable until ``pready_o``
   * - ``EnableDropsAfterReady_A``
     - ``penable_i`` falls after a completed transfer
   * - ``RegisterNoWait_A``
     - A register access completes in its first access cycle
   * - ``RequestHeld_A``, ``DoneWithRequest_A``, ``ErrorWithDone_A``
     - The bank request is held stable until done, and done and error come only with a request
   * - ``NoBankError_A``, ``RequestMapped_A``
     - Only mapped window accesses are forwarded, so the bank reports no error
   * - ``RequestAfterInit_A``, ``RequestInTransfer_A``
     - A request starts only outside an initialization pass and only within an APB transfer
   * - ``Saturated_A``, ``NeverDown_A``, ``StepTaken_A``
     - Counters count every step and hold at their maximum
   * - ``*Known_A``
     - Control inputs are known

Synthesis at the ASAP7 slow corner gives about 1,400 cells, 280 of them registers, and meets the 1.667 ns period with a wide margin.
