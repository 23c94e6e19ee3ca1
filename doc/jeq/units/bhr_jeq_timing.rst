bhr_jeq_timing
==============

The timing unit runs the NCO of the sector at the head of the intake's queue, places one group a cycle whenever both windows hold the group's last tap, and sends each group's placement record to the interpolators. It takes the phase errors from the FIR's y stream in acquisition and from the Viterbi's decisions in tracking, holds them in a queue keyed by group, and applies each one D_acq or D groups later. At a sector's end it sends the end record with the clamp, the final frequency term and the final phase, pops the sector from the intake and starts the next one in the same cycle.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Contents
   * - ``bhr_jeq_timing``
     - Sector sequencing, NCO and placement, error selection, clamps, frequency carry, placement record
   * - ``bhr_jeq_pd``
     - Preamble-table and decision-directed phase detectors, the error queue of 32 groups
   * - ``bhr_jeq_zps``
     - Zero-phase start: preamble vector of groups 4 to 7, a CORDIC pipeline of five stages of two steps, and the jump

Interface
---------

.. list-table::
   :header-rows: 1
   :widths: 28 8 64

   * - Port
     - Dir
     - Meaning
   * - ``head_i``, ``head_valid_i``, ``next_i``, ``next_valid_i``
     - in
     - The intake's two oldest sectors
   * - ``pop_o``
     - out
     - Combinational, in the cycle the head sector's end record is decided
   * - ``keep_o[r]``
     - out
     - Window address of tap 0 of lane 0 of the last placed group, or the sector's base before its first group
   * - ``cfg_slot_o``, ``cfg_i``
     - out, in
     - Combinational read of the configuration of the sector that starts next: ``next_i`` while a sector is open, ``head_i`` otherwise
   * - ``place_hdr_o``, ``place_instants_o``, ``place_end_o``
     - out
     - Placement record, registered, in the cycle after the placement
   * - ``fir_hdr_i``, ``fir_y_i``
     - in
     - The FIR's records, for the acquisition detector and the zero-phase start
   * - ``dec_i``
     - in
     - The Viterbi's records, for the tracking detector
   * - ``mark_valid_i``, ``mark_slot_i``, ``mark_group_i``
     - in
     - The frame's sync mark: the group holding the mark's last symbol

NCO pipeline
------------

The loop state is split over three registers so that no cycle holds more than one of the long steps. ``lead_q`` holds the frequency term of the group after the next, with its proportional step. It is updated with the error of that group, read from the queue, in the cycle the next group is placed. ``step_q`` holds the next group's period, clamped advance (with the jump for group 27), the offsets from t to tap 0 of each instant and, for each reader, the offset from t to the last tap of lane 3 (n_r + 4), all derived from ``lead_q`` one group earlier. ``t_q`` is the base t. The tap offsets include the reader's delay and give the raw sample that each instant reads. The placement test adds the last-tap offsets to ``t_q`` and places the group when the integer part is below the head's ``count`` for both readers. The delay is not part of that test, so a delayed reader's last S_r raw samples are never read, and because the advance is at least four samples, a sector of k beats places at most k - 2 groups.

A sector starts with group 0 in ``step_q`` and group 1 in ``lead_q``, both from the sector's first frequency term, which needs no error because no error applies before group 42. The first group can therefore be placed in the cycle after the start, and a sector that cannot place a group costs one cycle.

``base_q`` holds the base t (36 bits, sector-relative, 16 fraction bits) of the group whose placement record is on ``place_hdr_o``. A measurement testbench reads it by hierarchical reference in every cycle in which ``place_hdr_o.valid`` is high and ``place_hdr_o.last`` is low, with the slot and group index of the header.

Stream timing
-------------

Cycles are counted from the cycle in which a group's placement record is on ``place_hdr_o``. The limits are those that the queue's arrival check and the jump's budget still pass. One cycle more fails ``ErrorReady_A`` or ``JumpBudget_A``.

.. list-table::
   :header-rows: 1
   :widths: 44 18 38

   * - Record
     - Latest cycle
     - Reason
   * - FIR y of group g on ``fir_hdr_i``
     - 9 after group g
     - The acquisition error of group g is read when group g + 12 is placed
   * - FIR y of group 7
     - 11 after group 7
     - The jump must be ready 19 cycles after group 7 is placed, when group 26 can be placed at the earliest and derives the advance of group 27
   * - Decisions of group g on ``dec_i``
     - 15 after group g + 4
     - The tracking error of group g is read when group g + 22 is placed
   * - Sync mark of group g
     - before group g + D is placed
     - Checked by ``MarkInTime_A``

The interpolators take 2 cycles and the FIR 3, so the y stream arrives 5 cycles after placement, 4 inside its limit. The detector takes 2 cycles from a record to the queue, and the zero-phase start 7 from the record of group 7 to the jump.

Phase errors
------------

The detectors share eight 14 x 10-bit multipliers, because an open sector's FIR records of acquisition groups always run at least four groups ahead of its Viterbi records of tracking groups. Records of other slots are ignored. The group error has ``PD_W`` (26) bits, because four symbol errors at full-scale y and targets reach 2^24.6.

The queue entry of group g is at g mod 32. It is marked full when written and empty when read, and every entry is emptied when a sector starts. ``ErrorReady_A`` checks that each error is there when it is applied, and ``NoOverwrite_A`` that no entry is written twice.

Frequency carry
---------------

At a sector's end the unit records whether the next sector may start from its last frequency term: a mark arrived for the sector in a group g with g + D below the group count, and no group reached a clamp. The next sector starts from that term unless its configuration shows a ``RATIO`` write since the sector before it, and otherwise from ``RATIO`` limited to 2^22.

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Checks
   * - ``ErrorReady_A``, ``ModesApart_A``
     - Each applied error has arrived, and a group never takes both an acquisition and a tracking error
   * - ``JumpReady_A``, ``JumpPeriod_A``
     - The jump is ready for group 27, and group 27's period is the sector's first period
   * - ``JumpBudget_A``
     - The jump is ready 19 cycles after group 7 is placed, whatever the placement rate (simulation only)
   * - ``FreqBound_A``, ``AdvanceBound_A``
     - The frequency term stays within 0 to 2^22 and every advance but the jump's within 4 to 5 samples
   * - ``LastTapHeld_A``, ``SpanInWindow_A``, ``InstantsForward_A``
     - Every raw tap read was written, the span from tap 0 to the newest sample fits the window, and tap 0 moves forward at least three samples a group
   * - ``MarkInTime_A``, ``LateMarkIdle_A``
     - A mark arrives before it could be too late for the carry, and a mark of the sector just closed could not have counted
   * - ``ActiveHasHead_A``, ``GroupRoom_A``
     - The open sector is the head of the intake's queue, and the group index never wraps

Unit testbench
--------------

The testbench in ``dv/jeq/unit/timing`` runs the intake, the timing unit and both interpolators, and takes the place of the FIR, the Viterbi and the frame. Each sector is drawn with its own configuration, a true symbol period off the programmed one, a random phase, and a preamble followed by random data behind the sector's target. The y of every placed group is the target's ideal signal, interpolated linearly between symbol centres at the group's instants, plus noise. It reaches the unit through a FIR delay. The decisions are the bits nearest each instant with their ideal values, released after group g + 4 through a Viterbi delay, and a sync mark is sent for a chosen group.

A loop model written from the interface specification places the same groups. The testbench checks every placement record against it (header, ``base_q``, the address, zero taps and phase of all eight instants), the end record's state, every error read from the queue (its group and that it is read once), the placement cycle (a group is placed only once both delayed streams hold its last tap, and never waits when it could be placed), the intake's queue, slot requests and lost sectors, and every interpolated value against the table applied to the raw samples. Each run prints the longest wait from the placement of group 7 to the jump (17 cycles at the default FIR delay).

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Profile
     - Sectors
   * - ``lock``
     - Register reset gains, offsets up to 0.2% and every sector started from ``RATIO``. The RMS timing error of the last 16 acquisition groups after the jump is printed, not checked
   * - ``clamp``
     - Programmed frequency at 0, 2^22 or above, a true period 30% off, the largest steps (shifts 0 to 3), saturated y, targets at their rails and silent sectors
   * - ``short``
     - One to four beats back to back, some lost, and one-beat sectors with both delays at 63
   * - ``skew``
     - Reader delays up to 63 samples
   * - ``carry``
     - Marks near the last group whose tracking error is applied, and ``RATIO`` writes
   * - ``switch``
     - ``ACQ_GROUPS`` from 0 to 90
   * - ``random``, ``reset``
     - A mix of all, the second with resets in the middle of sectors and beats offered during reset

``+fir_delay`` and ``+vit_delay`` set the two delays in cycles after the placement record (9 and 13 by default, the limits of the table above and the Viterbi's budget).
