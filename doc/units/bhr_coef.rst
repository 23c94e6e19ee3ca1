Coefficient bank
================

``bhr_coef`` holds the coefficient bank of the 32 patterns. The full-precision state of both copies of every entry sits in one 64 x 256 RAM, addressed by ``{copy, pattern}`` with the ``bhr_rls_state_t`` record in its low 240 bits. The detector coefficients of both copies are registers, so that a snapshot can copy the 32 active entries in one cycle. Beside them the bank keeps a select, a dirty and an owner field per pattern, the two detector snapshots, a queue of four sector statuses and a count of live sectors per tag.

Every write into the bank goes through one write port. The port writes the whole entry into the RAM and, in the same cycle, hands it to the converter. The detector coefficients are in the register copy five cycles later. The active copy is written only by the initialization pass. The RAM read port is shared by the update sources of ``bhr_rls`` and by bank window accesses, which never read in the same cycle.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Contents
   * - ``bhr_coef``
     - Entry state, detector registers, snapshots, write port, read port sharing, status application, RAM
   * - ``bhr_coef_access``
     - Bank window accesses from the register block, with the read-modify-write of a field
   * - ``bhr_coef_conv``
     - Converter from a full-precision entry to detector coefficients
   * - ``bhr_coef_init``
     - Initialization pass with its drain
   * - ``bhr_coef_live``
     - Live sectors per tag
   * - ``bhr_coef_status``
     - Status queue with the wait count of every entry
   * - ``bhr_conv_pkg``
     - Reciprocal and log tables of the converter, generated

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 6 72

   * - Port
     - Dir
     - Meaning
   * - ``cfg_i``
     - in
     - Target taps, initial variance and initial P diagonal, as programmed
   * - ``cmd_i``
     - in
     - One-cycle pulses of ``init``, ``fw_commit`` and ``fw_discard`` in the cycle the ``CMD`` write completes
   * - ``req_valid_i``, ``req_i``
     - in
     - Bank window access, held with its request stable until ``req_done_o``
   * - ``req_done_o``
     - out
     - One-cycle pulse when the access has finished
   * - ``req_err_o``
     - out
     - With ``req_done_o``: field index above 8, or a write to the active window
   * - ``rdata_o``
     - out
     - With ``req_done_o`` of a read: the field, extended to 32 bits. Zero after an error or a write
   * - ``bank_pending_i``
     - in
     - A bank window access is pending, from the cycle after its first selected cycle outside a pass up to and including its completing cycle
   * - ``entry_dirty_o``, ``entry_select_o``, ``entry_owner_o``
     - out
     - Entry state per pattern at the start of the cycle, for ``ENTRY_STATE`` and for the issue check of ``bhr_rls``
   * - ``snap_load_i``, ``snap_parity_i``, ``dpctl_i``
     - in
     - First beat of a sector accepted: load the snapshot of this parity
   * - ``snap_o``
     - out
     - The two snapshots
   * - ``status_valid_i``, ``status_ready_o``, ``status_i``
     - in, out, in
     - Sector status, accepted when both valid and ready are high
   * - ``status_level_o``
     - out
     - Statuses in the queue, 0 to 4
   * - ``start_valid_i``, ``start_tag_i``
     - in
     - A sector starts: its first beat is accepted in this cycle, with this tag
   * - ``end_valid_i``, ``end_tag_i``
     - in
     - A sector ends in this cycle, three cycles after its last output transfer
   * - ``inflight_i``
     - in
     - An update issued in one of the last 36 cycles is in flight
   * - ``hold_o``
     - out
     - No update may issue in this cycle: a pass runs, a bank access is pending, or the head status is ready
   * - ``src_read_i``, ``src_addr_i``
     - in
     - RAM read of ``{copy, pattern}`` for an update issued in this cycle
   * - ``src_state_o``
     - out
     - RAM read data, one cycle after ``src_read_i``, straight from the macro
   * - ``wb_valid_i``, ``wb_pattern_i``, ``wb_tag_i``, ``wb_state_i``
     - in
     - Write-back of an update: the whole entry for the shadow copy of the pattern, made by a sector with this tag
   * - ``init_busy_o``
     - out
     - An initialization pass runs (``STATUS.INIT_BUSY``)
   * - ``init_done_o``
     - out
     - A pass has ended since reset and none runs (``STATUS.INIT_DONE``)
   * - ``busy_o``
     - out
     - A sector is live or an update is in flight (``STATUS.BUSY``)
   * - ``ev_o``
     - out
     - Event pulses, one cycle after the event: ``status_applied``, ``status_dropped``, ``fw_took_entry`` and the ``discarded`` count

Bank window accesses
--------------------

An access is taken when ``req_valid_i`` is high, the access unit is idle and no initialization pass runs. A request with a field index above 8, or a write to the active window, finishes in the next cycle with ``req_err_o`` and changes nothing. Other requests run through the states below.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - State
     - Action
   * - ``AccIdle``
     - Capture the request
   * - ``AccRead``
     - Wait until ``inflight_i`` is low, then read the source copy. A read of the active window reads the active copy, a read of the shadow window reads the shadow copy of a dirty entry and the active copy of a clean one. A write reads the shadow copy when the entry is dirty and owned by firmware, and the active copy otherwise. In the read cycle a write marks the entry dirty and owned by firmware, and counts ``fw_took_entry`` when a sector owned the dirty entry. The register block adds it to ``FW_TOOK_COUNT`` in the completing cycle of the transfer
   * - ``AccModify``
     - Take the field from the RAM data. A read returns it. A write merges the strobed bytes of ``wdata`` into the 32-bit image of the field and keeps the low bits of the result
   * - ``AccWrite``
     - Write the whole entry into the shadow copy and start its conversion
   * - ``AccConvert``
     - Wait until the converted coefficients are in the shadow register copy
   * - ``AccRespond``
     - Pulse ``req_done_o``
   * - ``AccRelease``
     - Ignore ``req_valid_i`` for one cycle, so that the register block can end the APB transfer in the done cycle or in the cycle after it.

Waiting for ``inflight_i`` to fall means that every update issued before the access has written back and converted before the access reads. No update issues while ``bank_pending_i`` is high, so the wait is at most 36 cycles, and no write-back or source read meets the access. No status is applied while the access is pending either, so the entry the access takes cannot be committed or rolled back under it.

Because APB carries one transfer at a time, a command never arrives while an access is under way, and every bank write has reached the detector registers before the transfer that made it completes.

Coefficient conversion
----------------------

The converter takes one entry a cycle and never stalls. Its results follow the formulas of *Interface specification*, section *Coefficient conversion*, bit for bit.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - 1
     - Round and saturate the means and taps. Find the msb of the variance with a priority encoder
   * - 2
     - Shift the variance, extended by seven zero bits, right by the msb to get the table index. Form ``rs`` and the exponent term ``(msb - 8) * KLN2``
   * - 3
     - Look up ``RECIP[i]`` and ``LN[i]``
   * - 4
     - Add ``LN[i]``, the exponent term and 8, shift right by 4 and clamp ``lterm`` to 0 to 1023. The result is registered at the converter output
   * - 5
     - Write the coefficients into the named register copies

An entry handed to the converter in cycle t is in the detector registers from cycle t + 5.

The tables and ``KLN2`` come from ``rtl/bhr_conv_pkg.sv``, which is generated. To change the cost unit D, run ``python3 rtl/gen/gen_conv_pkg.py D -o rtl/bhr_conv_pkg.sv`` and set ``COST_D`` in ``bhr_pkg`` to the same value. The converter refuses to elaborate when the two disagree. The generator computes ``RECIP`` exactly and stops if any entry falls on a rounding tie.

Initialization pass
-------------------

A pass starts when reset is released and on every ``cmd_i.init``. A command during a pass starts it again from the beginning, drain included. The pass captures ``cfg_i`` in its first cycle. A commanded pass then waits ``INIT_DRAIN`` (40) cycles, so that every update issued before the command writes back and converts before the pass writes. The pass after reset has nothing to drain and goes straight on. The pass writes the 64 RAM words one a cycle, copy 0 first, and converts the 32 entries of copy 0 into both register copies. In the cycle of the last RAM write it sets every select bit to 0, clears every dirty bit and makes firmware the owner of every entry. The entries that are dirty and owned by a sector at the start of that cycle are counted in ``ev_o.discarded``.

.. list-table::
   :header-rows: 1

   * - Pass
     - ``init_busy_o`` high
     - RAM writes
   * - After reset
     - 66 cycles from reset release
     - cycles 3 to 66 of the pass
   * - On ``cmd_i.init`` in cycle c
     - c+1 to c+106
     - c+43 to c+106

While ``init_busy_o`` is high, ``hold_o`` is high, ``status_ready_o`` is low and bank window accesses wait. Write-backs of updates issued before the command land during the drain, and the end of the pass overrides them. Statuses already queued are still applied during the pass, against the entry state as it was, and the end of the pass then overrides the state they changed.

Sector statuses
---------------

Statuses enter a four-deep queue whose head sits in a fixed register. A status is applied at most one a cycle, in order:

.. list-table::
   :header-rows: 1

   * - Status
     - Entries that are dirty and owned by its tag
   * - Pass
     - Flip select, clear dirty
   * - Fail
     - Clear dirty

A status whose tag owns no dirty entry is dropped and counted in ``status_dropped``. A firmware command acts on firmware-owned entries in the same cycle as any status, because the two sets are disjoint. The owner field keeps its value when dirty clears, so ``ENTRY_STATE`` shows who made the last change.

A status must wait for the sectors of its tag that are still in the block. ``bhr_coef_live`` counts, per tag, the sectors that have started (``start_valid_i``) and not yet ended (``end_valid_i``). When a status is accepted, its queue entry takes the live count of its tag at the start of that cycle, less one when a sector of the tag ends in the same cycle. Every later end of the tag counts the entry down, and a count at zero stays there. Sectors leave the block in the order they entered it, so the ends that count an entry down are those of the sectors it waits for.

The head status is ready in a cycle when its count is zero at the start of the cycle and ``bank_pending_i`` is low. The queue shifts at the end of an application cycle, so the head was always accepted, and its predecessor applied, before the cycle it is judged in. While the head is ready, ``hold_o`` keeps updates from issuing. The status is applied in the first ready cycle with ``inflight_i`` low, and its effect is visible from the next cycle. With no sector of its tag live and nothing in flight, a status accepted in cycle a is applied in cycle a + 1.

Note that a head status that waits for a long sector holds the statuses behind it, so the queue can fill and ``status_ready_o`` stays low until that sector ends.

Sector updates
--------------

``bhr_rls`` reads its source entry through ``src_read_i`` in the issue cycle c, from the shadow copy of a dirty pattern and the active copy of a clean one, and gets the data on ``src_state_o`` in cycle c+1. It writes the whole new entry back through ``wb_valid_i`` in cycle c+32. The bank writes it into the shadow copy (the copy that ``select`` does not name) in that cycle, starts its conversion, and marks the entry dirty and owned by ``wb_tag_i`` from the next cycle. The detector coefficients are in the shadow register copy from c+37, the first cycle in which the update is no longer in flight, so a status that commits the entry never activates coefficients that are still being converted.

The rules of issue keep the writers apart, and the bank checks them instead of arbitrating. No update issues while a pass runs, so the only write-backs during a pass are those of the drain. No update issues while an access is pending, and the access reads only when nothing is in flight. No status is applied while an update is in flight, so the owner and copy an update saw at issue still hold when it writes back.

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Assertion
     - Checks
   * - ``ActiveRamOnlyByPass_A``, ``ActiveDetOnlyByPass_A``, ``BothCopiesOnlyByPass_A``
     - The active copy, in the RAM and in the registers, is written only by the pass, so a rollback leaves it bit-identical
   * - ``FlipOnlyByOwner_A``, ``CleanOnlyByOwner_A``
     - A select bit flips, or a dirty bit clears, only for an entry of the firmware command or the applied status owner, or at the end of a pass
   * - ``WriterOwnsEntry_A``
     - A write-back to a dirty entry comes from the sector that owns it
   * - ``UpdateOutsidePassWrites_A``, ``OneWriter_A``, ``UpdateNotTaken_A``
     - No write-back after the drain of a pass, never two writers in one cycle, and no write-back to the entry an access takes
   * - ``NoReadCollision_A``, ``SourceReadOnlyIssued_A``, ``SourceCopy_A``
     - Update sources and accesses never read in one cycle, no source read while issue is held, and a source read names the shadow copy of a dirty entry and the active copy of a clean one
   * - ``StatusWithNothingInFlight_A``, ``StatusOutsideAccess_A``, ``StatusAfterConversion_A``
     - No status changes an entry while an update is in flight, an access is pending or under way, or a sector entry is still being converted
   * - ``NoLiveOverflow_A``, ``NoLiveUnderflow_A``
     - The live count of a tag stays within ``LIVE_W`` bits, and no sector ends that has not started
   * - ``EndsInStartOrder_A``
     - Sectors end in the order they started, with the tags they started with (simulation only)
   * - ``NoOverflow_A``, ``NoUnderflow_A``, ``LevelInRange_A``, ``PopOnlyAfterWait_A``
     - Status queue bounds, and no status leaves before its wait count is zero
   * - ``NoRamCollision_A``
     - No read and write of one RAM word in one cycle
   * - ``ReadOnlyWritten_A``
     - No RAM word is read before it is written after reset (simulation only)
   * - ``DoneWithRequest_A``, ``RequestHeld_A``, ``RequestStable_A``
     - Bank request handshake
   * - ``NoAccessDuringPass_A``, ``CommandOutsideAccess_A``
     - No access overlaps a pass, and no command overlaps an access
   * - ``SnapshotOutsidePass_A``
     - No snapshot is taken during a pass
   * - ``ReadyLowDuringPass_A``
     - ``status_ready_o`` is low during a pass
   * - ``PassEndsDrained_A``, ``DrainBeforeWrites_A``
     - The converter is empty when a pass ends, and the pass does not write during its drain
   * - ``Latency_A``
     - The converter result appears four cycles after its input
   * - ``TableCostUnit_A`` and the other elaboration checks
     - The generated tables match ``COST_D`` and the detector widths, and the drain fits the pass counter

Timing
------

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Event
     - Cycles
   * - Bank read, taken to ``req_done_o``
     - 3, plus the cycles ``inflight_i`` is high in ``AccRead``
   * - Bank write, taken to ``req_done_o``
     - 8, plus the cycles ``inflight_i`` is high in ``AccRead``
   * - Bank access with an error, taken to ``req_done_o``
     - 1
   * - Initialization pass after reset, ``init_busy_o`` high
     - 66
   * - Commanded initialization pass, ``init_busy_o`` high
     - 106 (``INIT_DRAIN`` + 66)
   * - Status accepted to applied, nothing live or in flight
     - 1
   * - Source read to ``src_state_o``
     - 1
   * - Write-back to shadow detector registers
     - 5
   * - Event to its ``ev_o`` pulse
     - 1
   * - Status or command to visible entry state
     - 1
   * - ``snap_load_i`` to ``snap_o``
     - 1

Synthesized alone at the slow corner, the unit meets 600 MHz with 536 ps of worst setup slack (39,557 cells). ``hold_o`` and ``busy_o`` are combinational from ``inflight_i`` and ``bank_pending_i``, and the snapshot registers load from ``snap_load_i`` and ``snap_parity_i`` with a deep fan-out, so the drivers of these inputs should be registers.
