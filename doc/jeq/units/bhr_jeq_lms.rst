bhr_jeq_lms
===========

The LMS holds the twenty tap registers, gives the FIR the coefficients of each group, and updates the taps from the error records of the frame at exactly the delay D_lms. It keeps the error records, not their updates, and forms each group's gradient in a short pipeline as the update comes due.

The unit is ``bhr_jeq_lms`` (taps, captured writes, coefficients and the update) with one submodule, ``bhr_jeq_lms_grad`` (the history of u, the error queue and the gradient pipeline).

Interface
---------

.. list-table::
   :header-rows: 1
   :widths: 26 8 66

   * - Port
     - Dir
     - Meaning
   * - ``hdr_i``, ``u_i[r]``
     - in
     - Records entering the FIR, the same as the FIR's inputs
   * - ``coef_o``
     - out
     - Coefficients of the group on ``hdr_i`` in the same cycle
   * - ``err_i``
     - in
     - ``jeq_lms_err_t`` of each decided group, in order
   * - ``cfg_slot_o``, ``cfg_i``
     - out, in
     - Read port of the sector configurations (``mu``, ``main_tap``, ``freeze``) for the error record at the queue head
   * - ``tap_write_i``, ``tap_index_i``, ``tap_value_i``
     - in
     - APB write of ``TAP[i]``
   * - ``tap_wait_o``
     - out
     - Four captured sets wait, so a tap write must wait
   * - ``take_i``, ``take_slot_i``
     - in
     - A first beat that takes a slot, which captures the pending writes
   * - ``taps_o``
     - out
     - The taps as the FIR last used them

Taps and coefficients
---------------------

Each group on ``hdr_i`` gets c = sat10((w + 512) >>> 10) of the tap registers, except at a sector's first record when a captured set belongs to that sector's slot: its taps then replace the registers for that group and onward. The taps a group used are kept for ``taps_o``. A sector without groups takes its captured set at its end record, and ``taps_o`` shows it.

Tap writes are pending until a first beat takes a slot. That beat captures every pending tap, together with a write in the same cycle, into a queue of four sets tagged with the slot, and clears the pending taps. A beat with nothing pending captures nothing. ``tap_wait_o`` is high while four sets wait, so no write is pending then and a capture always finds room.

Updates
-------

When group m of a sector with m >= D_lms - 1 is on ``hdr_i``, the step of group h = m - D_lms + 1 of the same sector is applied after m has taken its coefficients, so group m + 1 is the first to use it. Each tap becomes sat20((2 w - s) >>> 1), where the step s = (2 G) >>> mu clamped to 23 bits, which equals sat20(w - ((G + 2^(mu-1)) >>> mu)) and w - G for mu = 0. The step is zero for every tap when ``FREEZE`` is set, for reader 1's tap ``MAIN`` when it is 0 to 9, and for a group without data lanes. When m turns out to be the sector's last group, its end record restores the taps that m used, which drops the update.

Gradients
---------

The history of u holds 32 groups in four banks, group x in bank x mod 4 at row (x / 4) mod 8, one bank per lane of the group index. An error record waits in a queue of 16 entries and is launched into four stages, each moving when the next has room. A record that finds the queue empty is launched from ``err_i`` in its own cycle.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Stage
     - Work
   * - 1
     - Groups h - 3 to h are read, one from each bank, with the sector's settings and the errors of the data lanes
   * - 2
     - The groups are lined up as the symbols 4h - 12 to 4h + 3 of each reader, those before the sector as zeros
   * - 3
     - G = sum over the data lanes of e[k] u[k - j] for all twenty taps
   * - 4
     - The shifted and clamped step, which waits here until it is applied

Within a sector the group being written is 5 to 22 groups ahead of the groups read, so a read never meets the write. A record whose sector has already ended at the FIR is dropped at the queue head without a read, and a step is dropped in stage 4 when its sector ends, because the next sector in the history could overwrite its rows.

The error record of group h must be on ``err_i`` at most 11 cycles after group h + 4 was on ``hdr_i``, because the step then reaches stage 4 four cycles later, and group h + 19 comes 15 groups after h + 4 at the earliest.

.. list-table:: Budget of D_lms = 20 groups
   :header-rows: 1

   * - Path
     - Cycles
   * - group h + 4 on the FIR input to the Viterbi's decisions of group h
     - 7 (FIR 3, Viterbi 4)
   * - decisions to the error record on ``err_i``
     - 3 (frame)
   * - error record to the step in stage 4
     - 4
   * - in all, against the 15 groups from h + 4 to h + 19
     - 14, one cycle to spare

``UpdateOnTime_A`` checks that the step of group m - 19 is in stage 4 when group m is on ``hdr_i``. The testbench hands each error record 11 cycles after its group + 4, and a run at 12 cycles fails this assertion.

Synthesis
---------

Synthesized alone at 1,562 ps (``make synth TOP=bhr_jeq_lms``, ASAP7 RVT cells at the slow corner), the unit has 65,754 cells, 9,095 of them registers, and a worst setup slack of +74 ps, on the path from ``hdr_i`` through the due compare into the tap registers. The longest internal path, 1,284 ps by the layout estimate, runs through the products and sums of the gradient stage.

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Assertion
     - Checks
   * - ``UpdateOnTime_A``
     - every update has arrived by the time it is due
   * - ``QueueRoom_A``, ``TakeValid_A``
     - the error queue never overflows, and a step is taken only when present and live
   * - ``ErrInOrder_A``, ``ErrNewSectorAtZero_A``
     - error records come in group order from group 0
   * - ``WriteNotWaiting_A``, ``CaptureRoom_A``, ``FullLeavesNothingPending_A``
     - tap writes respect ``tap_wait_o``, and a capture always finds room
   * - ``CaptureAtStart_A``
     - a captured set is taken at its sector's first record
