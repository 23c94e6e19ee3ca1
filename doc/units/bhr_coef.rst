Coefficient bank
================

``bhr_coef`` holds the coefficient bank of the 32 patterns. The full-precision state of both copies of every entry sits in one 64 x 256 RAM, addressed by ``{copy, pattern}`` with the ``bhr_rls_state_t`` record in its low 240 bits. The detector coefficients of both copies are registers, so that a snapshot can copy the 32 active entries in one cycle. Beside them the bank keeps a select, a dirty and an owner field per pattern, the two detector snapshots and a queue of four sector statuses.

Every write into the bank, whoever makes it, goes through one write port. The port writes the whole entry into the RAM and, in the same cycle, hands it to the converter. The detector coefficients are in the register copy five cycles later. The active copy is written only by the initialization pass.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Contents
   * - ``bhr_coef``
     - Entry state, detector registers, snapshots, write port arbitration, status application, RAM
   * - ``bhr_coef_access``
     - Bank window accesses from the register block, with the read-modify-write of a field
   * - ``bhr_coef_conv``
     - Converter from a full-precision entry to detector coefficients
   * - ``bhr_coef_init``
     - Initialization pass
   * - ``bhr_coef_status``
     - Status queue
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
   * - ``entry_dirty_o``, ``entry_select_o``, ``entry_owner_o``
     - out
     - Entry state per pattern, for ``ENTRY_STATE``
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
   * - ``init_busy_o``
     - out
     - An initialization pass is running
   * - ``ev_o``
     - out
     - One-cycle pulses of ``status_applied``, ``status_dropped`` and ``fw_took_entry``, one cycle after the event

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
     - Read the source copy. A read of the active window reads the active copy, a read of the shadow window reads the shadow copy of a dirty entry and the active copy of a clean one. A write reads the shadow copy when the entry is dirty and owned by firmware, and the active copy otherwise. In the same cycle a write marks the entry dirty and owned by firmware, and counts ``fw_took_entry`` when a sector owned the dirty entry
   * - ``AccModify``
     - Take the field from the RAM data. A read returns it. A write merges the strobed bytes of ``wdata`` into the 32-bit image of the field and keeps the low bits of the result
   * - ``AccWrite``
     - Write the whole entry into the shadow copy and start its conversion. The state waits while a sector update holds the write port
   * - ``AccConvert``
     - Wait until the converted coefficients are in the shadow register copy
   * - ``AccRespond``
     - Pulse ``req_done_o``
   * - ``AccRelease``
     - Ignore ``req_valid_i`` for one cycle, so that the register block can end the APB transfer in the done cycle or in the cycle after it

A read finishes 3 cycles after the cycle it is taken in, and a write 8 cycles after. Taking the entry in the read cycle means that a status for the old owner, applied while the write is on its way, finds the entry owned by firmware and leaves it alone. A status applied in the read cycle itself also sees firmware as the owner.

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

A pass starts when reset is released and on every ``cmd_i.init``. A command during a pass starts it again from the beginning. The pass captures ``cfg_i`` in its first cycle, then writes the 64 RAM words one a cycle, copy 0 first. The 32 entries of copy 0 are converted into both register copies. In the cycle of the last RAM write the pass sets every select bit to 0, clears every dirty bit and makes firmware the owner of every entry.

``init_busy_o`` is high for 66 cycles: from reset release, or from the cycle after the command, up to and including the cycle of the last write. While it is high, ``status_ready_o`` is low and bank window accesses wait. Statuses already queued are still applied during the pass, against the entry state as it was before the pass, and the end of the pass then overrides the state they changed.

Sector statuses
---------------

Statuses enter a four-deep queue whose head sits in a fixed register. A status is applied in the first cycle it spends at the head, one status a cycle:

.. list-table::
   :header-rows: 1

   * - Status
     - Entries that are dirty and owned by its tag
   * - Pass
     - Flip select, clear dirty
   * - Fail
     - Clear dirty

A status whose tag owns no dirty entry is dropped and counted in ``status_dropped``. A firmware command acts on firmware-owned entries in the same cycle as any status, because the two sets are disjoint. The owner field keeps its value when dirty clears, so ``ENTRY_STATE`` shows who made the last change.

With the queue never held (see below), a status is applied in the cycle after it is accepted, and the queue never fills.

Sector updates
--------------

Adaptation writes into the bank through an update port inside ``bhr_coef``. Until adaptation is present the port is idle, no entry gets a sector owner, and every status is dropped. The port carries the rules below, which the adaptation unit must keep.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Signal
     - Rule
   * - ``update_valid``, ``update_pattern``, ``update_tag``, ``update_state``
     - A whole entry for the shadow copy of the pattern. The bank writes it in the same cycle, starts its conversion, and marks the entry dirty and owned by the tag. An update may not arrive during an initialization pass
   * - ``update_pattern_busy``
     - High for every pattern whose update is between its source read and its write. A firmware access to such a pattern waits before its read
   * - ``update_tag_busy``
     - High for every tag with an update not yet written, up to and including the cycle of its last write. A status for such a tag waits at the queue head

The bank adds its own condition to the last rule: a status waits while the converter still carries an update of its tag, so that a pass cannot make an entry active before its detector coefficients have landed. Sector updates win the write port over firmware, because their pipeline cannot stall. A firmware write then waits in ``AccWrite``.

Note that a held status can keep the queue full. The six-cycle bound of *Interface specification* holds only while no sector update is in flight.

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Assertion
     - Checks
   * - ``ActiveRamOnlyByPass_A``, ``ActiveDetOnlyByPass_A``, ``BothCopiesOnlyByPass_A``
     - The active copy, in the RAM and in the registers, is written only by the pass
   * - ``FlipOnlyByOwner_A``, ``CleanOnlyByOwner_A``
     - A select bit flips, or a dirty bit clears, only for an entry of the firmware command or the applied status owner, or at the end of a pass
   * - ``NoOverflow_A``, ``NoUnderflow_A``, ``LevelInRange_A``
     - Status queue bounds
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
   * - ``PassEndsDrained_A``
     - The converter is empty when a pass ends
   * - ``UpdateOutsidePass_A``, ``UpdateNotTaken_A``
     - Sector updates keep the rules of the update port
   * - ``Latency_A``
     - The converter result appears four cycles after its input
   * - ``TableCostUnit_A`` and the other elaboration checks
     - The generated tables match ``COST_D`` and the detector widths

Timing
------

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Event
     - Cycles
   * - Bank read, taken to ``req_done_o``
     - 3
   * - Bank write, taken to ``req_done_o``
     - 8, plus any cycles a sector update holds the write port
   * - Bank access with an error, taken to ``req_done_o``
     - 1
   * - Initialization pass, ``init_busy_o`` high
     - 66
   * - Status accepted to applied, queue not held
     - 1
   * - Event to its ``ev_o`` pulse
     - 1
   * - Command to visible entry state
     - 1
   * - ``snap_load_i`` to ``snap_o``
     - 1

At the slow corner the unit meets 600 MHz by the synthesis estimate. Its latest path runs from ``snap_parity_i`` into the snapshot registers, so the driver of ``snap_load_i`` and ``snap_parity_i`` should be a register.
