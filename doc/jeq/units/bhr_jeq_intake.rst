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

The queue holds four sectors. The timing unit closes a sector that cannot place a group in one cycle and starts the next one in the same cycle, so one-beat sectors arriving back to back are taken at one a cycle. Note that a short sector with large reader delays places groups from the delayed zeros alone (a one-beat sector with both delays at 63 has about 14 groups), and a run of such sectors back to back can overflow the queue. The assertion ``QueueRoom_A`` fires in that case.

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
