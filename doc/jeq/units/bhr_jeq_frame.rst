bhr_jeq_frame
=============

The framing unit takes the Viterbi's records, one group or end record a cycle at most, and turns each sector into its output beats, its error records for the LMS and its report. It searches the sync mark in the decided bits, marks the data symbols, assembles them into beats aligned to the start of the data, and queues the beats for ``m_axis``. It also hands out the sixteen sector slots. The unit never stalls its input, because the pipeline before it cannot wait.

.. list-table:: Modules
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Contents
   * - ``bhr_jeq_frame``
     - The three stages below and the slot counter
   * - ``bhr_jeq_frame_sync``
     - Errors e = sat12(y - 16 d), the sector's search range, the mark compare of the four lanes, the search state, the data lanes and the close of the output
   * - ``bhr_jeq_frame_out``
     - Beat assembly, the held-back beat, the data queue of 66 beats, the closing queue of one entry a slot, and the output register
   * - ``bhr_jeq_frame_sse``
     - Squared errors, the saturating sector sum and the report
   * - ``bhr_jeq_frame_fifo``
     - Register FIFO of both queues
   * - ``bhr_jeq_frame_pkg``
     - The record that passes between the three stages and the queue entries

Interface
---------

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Meaning
   * - ``decision_i``
     - in
     - Viterbi records (``jeq_decision_t``), in sector order
   * - ``cfg_slot_o``, ``cfg_i``
     - out, in
     - Configuration read port, addressed by the slot of ``decision_i``
   * - ``take_i``, ``take_slot_i``
     - in
     - A first beat took slot ``take_slot_i``
   * - ``slot_free_o``, ``slot_next_o``
     - out
     - A slot is free, and the slot the next sector takes. Both come from registers
   * - ``mark_valid_o``, ``mark_slot_o``, ``mark_group_o``
     - out
     - The sector's mark ended in group ``mark_group_o``, one pulse a sector with a mark
   * - ``lms_err_o``
     - out
     - Error record (``jeq_lms_err_t``) of every decided group, with the data lanes set
   * - ``report_valid_o``, ``report_o``
     - out
     - Report of each sector (``jeq_report_t``), one pulse a sector
   * - ``m_axis_*``
     - out, in
     - The block's symbol output, driven from registers

The outputs to other units leave a fixed number of cycles after their record arrives on ``decision_i``, counted from the cycle in which the record is on the port.

.. list-table:: Output timing
   :header-rows: 1
   :widths: 40 20 40

   * - Output
     - Cycles after the record
     - Record
   * - ``mark_valid_o``
     - 3
     - The group in which the mark ends
   * - ``lms_err_o``
     - 3
     - Each decided group
   * - ``report_valid_o``
     - 10
     - The end record

Sync search
-----------

The first stage reads the sector's configuration and forms the search range from the clamped settings: the first possible mark end 4A + L - 1 and the last one 4A + L + W - 2. The pattern is masked to its L bits. The second stage keeps the sector's last 32 decided bits, newest in bit 0, and appends the four bits of each decided group. For each lane j of group g it compares the L bits that end at symbol 4g + j with the pattern, counts the differences and sets a match when there are at most T and 4g + j lies in the range. Because every symbol of a window lies at or after symbol 4A, none of the bits kept from an earlier sector can take part in a match.

The third stage holds the search state of the open sector, which a sector's first record resets.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - State
     - Entered when
   * - ``SEARCH``
     - The sector starts
   * - ``FOUND``
     - A decided group holds a match. The lowest matching lane gives the sync position e = 4g + j
   * - ``MISSED``
     - A decided group without a match reaches the last end of the range
   * - ``UNDECIDED``
     - A group without decisions arrives while searching. Only the sector's last four groups have none, so the range can no longer be decided

In ``FOUND`` the data lanes of each group are counted from a register that starts at N: the lanes after j in the group of the mark, then whole groups, until N symbols have been marked. The end record takes the flags from the state: ``SYNC_MISS`` in ``MISSED``, and ``TRUNCATED`` in ``SEARCH`` or ``UNDECIDED``, or in ``FOUND`` with data still missing.

Beats
-----

The data symbols of a sector are contiguous, so each record holds them in lanes ``start`` to ``start + count - 1``. The assembly keeps up to three symbols from earlier records and appends the record's symbols behind them. When four are present they form a beat, which becomes the held-back beat. A held-back beat goes into the data queue only when a later record forms another beat, or when the sector closes with symbols left over, because only then is it known not to be the last.

The sector closes at the first record after its last data symbol, or at its end record when data is missing. A close therefore never forms a beat of its own, and each cycle pushes at most one data beat and one closing beat. The closing beat is the leftover symbols with their lanes in ``tkeep``, or else the held-back beat with all four lanes, or else a beat with ``tkeep`` 0, and it carries the flags. It goes to the closing queue, which has one entry a slot and so never fills.

A data beat that finds the data queue full sets the sector's overflow. It and every later beat of the sector are dropped, and the closing beat then has ``tkeep`` 0 and the ``OVERFLOW`` flag. The data queue is full at 66 beats, without regard to a pop in the same cycle. While the output has been ready in every cycle since it was last empty, the queue holds at most one beat. At most one beat enters it a cycle and the output register takes one a cycle, and a closing beat that goes out ahead of the queue has left before the next sector's first data beat arrives, which is at least 28 groups into that sector. A stall of 64 cycles that starts then fills it to 65 at most, so its last beat still finds room.

The output register takes the head of the data queue when its slot is that of the closing queue's head, or when the closing queue is empty, and the head of the closing queue otherwise. The data queue's head always belongs to the sector of the oldest closing beat or to a later one, so this keeps the order of the beats. The register loads when it is empty or its beat is taken.

Errors and reports
------------------

Each decided group's error record carries the four errors and the data lanes, so that the LMS sums only over data symbols with a decision. The sum of squared errors runs over the same symbols. Each magnitude is split into two 6-bit halves whose three products are added into the square a stage later, then the four squares are added in two stages. The sector's sum is kept as two 16-bit halves a stage apart, and a carry out of the upper half saturates it at 2^32 - 1. The report of a sector leaves with its end record from the last stage, with the tag, the flags, the sync position (0 without a mark) and the end state, which is 0 for a sector without groups.

Slots
-----

Slots are handed out and freed in order, so a counter of held slots, the next slot and the oldest held slot describe them. Each slot records the first of its two events, the closing beat taken and the report. The second event releases the slot in its own cycle, so the counter drops and ``slot_free_o``, which is high while fewer than sixteen slots are held, rises in the next cycle. A first beat in that cycle takes the slot. Both events come in slot order, so the slot that completes is always the oldest one.

Checks
------

The unit asserts the order of its input records, that a record belongs to a held slot, that a data count never grows, that each sector closes once, before or at its end record, and that no close forms a beat. On the output it asserts that ``m_axis`` holds its beat while stalled, that only the last beat carries flags or a partial ``tkeep``, that ``tkeep`` starts at lane 0, that a sync miss or an overflow carries no symbol, and that the closing queue never overflows. The slot counter is asserted against the two pointers, each slot's taken and reported events must come once for a held slot, and no slot keeps both events recorded. The data queue is asserted to hold at most one beat while the output has been ready since it was last empty, and the queue pointers to stay below the depth.

The unit testbench ``tb_jeq_frame`` drives random sectors with their own settings and checks every beat, error record, mark and report against a model of the specification, with output stalls that fill the data queue and lose sectors for want of slots.
