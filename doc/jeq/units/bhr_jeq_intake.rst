bhr_jeq_intake
==============

The intake takes every beat of the sample stream, frames sectors by ``tlast``, asks the frame for a slot at each first beat and writes the samples of every sector that got one into two raw windows, one per reader. It keeps a queue of the sectors whose samples are in the windows, from which the timing unit places groups. The input never waits: ``s_ready_o`` is the synchronized reset itself, so it is low exactly while the block is in reset.

Interface
---------

.. list-table::
   :header-rows: 1
   :widths: 28 8 64

   * - Port
     - Dir
     - Meaning
   * - ``s_valid_i``, ``s_ready_o``, ``s_data_i``, ``s_user_i``, ``s_last_i``
     - in, out
     - Sample stream of the block. A beat is taken in every cycle in which ``s_valid_i`` is high outside reset
   * - ``slot_free_i``, ``slot_next_i``
     - in
     - From the frame: a slot is free, and the slot the next sector takes
   * - ``take_o``, ``take_slot_o``, ``take_tag_o``
     - out
     - A first beat takes slot ``take_slot_o`` for tag ``take_tag_o``. Combinational, in the cycle the beat is taken, so that the configuration is captured in that cycle
   * - ``lost_o``
     - out
     - A first beat found no free slot. Its sector is dropped whole
   * - ``head_o``, ``head_valid_o``, ``next_o``, ``next_valid_o``
     - out
     - The two oldest sectors of the queue (``jeq_sector_t``), registered
   * - ``pop_i``
     - in
     - The timing unit has closed the head sector
   * - ``keep_i[r]``
     - in
     - Window address of the oldest sample of reader r that the timing unit or an interpolator may still read
   * - ``window_o[r]``
     - out
     - The 128 raw samples of reader r, window address a at index a

Windows and the sector queue
----------------------------

Both windows are written at the same address, four samples a beat, so a sector occupies the same addresses in both. A sector's entry holds its slot, the window address of its first sample (``base``), the number of samples received per reader (``count``) and whether its last beat has arrived (``ended``). The entry is pushed at the first beat and updated at every later beat. All three fields change at the end of the beat's cycle, together with the window write, so the timing unit never sees a count whose samples are not yet written. Beats of a lost sector change neither the windows nor the queue.

The queue holds four sectors. A pop frees its entry before a first beat in the same cycle takes one. The timing unit closes a sector that cannot place a group in one cycle and starts the next one in the same cycle, so one-beat sectors arriving back to back are taken at one a cycle. A group is placed only when both delayed streams hold its last tap, and each delayed stream ends with the raw stream, so a sector of k beats places at most k - 2 groups whatever the reader delays, and a one-beat sector places none. The timing unit therefore spends at most k cycles on a sector of k beats and keeps up with any sequence of sectors. The unit tests never hold more than two. ``QueueRoom_A`` checks the room at every first beat.

The oldest raw sample that a group reads is n_r - 3 - S_r, while its placement waits for count_r to pass n_r + 4 of lane 3, so a delay of S_r keeps S_r more samples in the windows. With both delays at 63 the unit tests hold at most 84 samples, against the 124 that a beat may find held, which ``NoOverwrite_A`` checks.

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Checks
   * - ``NoOverwrite_A``
     - A beat never writes the four addresses from ``keep_i`` onwards that still hold unread samples, for each reader
   * - ``QueueRoom_A``, ``PopHeld_A``
     - A first beat finds room in the queue, and only a sector whose last beat has arrived is popped
   * - ``ReceivingBeat_A``, ``OneReceiving_A``, ``DroppedNotQueued_A``
     - Later beats always belong to the newest entry, and a lost sector is never in the queue
   * - ``CountBound_A``
     - The sample count never wraps

The timing unit checks the other side: every group it places has its last tap below the head's ``count``, and the span from its first tap to ``count`` fits the window.
