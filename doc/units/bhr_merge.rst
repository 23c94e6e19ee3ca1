bhr_merge
=========

The merge turns the reversed LLR windows of the two lanes back into one stream in natural bit order. Each lane writes the B results of a window into one of its three window buffers, from bit 63 down to bit 0. The merge reads the buffers forward, two bits a beat, takes the windows in position order, and sends the beats through a skid buffer to ``m_axis``. Every transfer on ``m_axis`` also presents a candidate record for adaptation.

The unit is ``bhr_merge`` with one submodule, ``bhr_merge_fifo``, a small register FIFO used for the descriptor queues and the drain order queue. Every array is held in registers.

Interface
---------

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Port
     - Dir
     - Meaning
   * - ``win_valid_i[l]``, ``win_i[l]``
     - in
     - Window descriptor of lane l, one for every slot in slot order, empty or not
   * - ``llr_valid_i[l]``, ``llr_idx_i[l]``, ``llr_i[l]``
     - in
     - B result of lane l, bit index 63 down to 0 on consecutive cycles
   * - ``buf_release_o[l]``
     - out
     - One-cycle pulse for every window buffer of lane l that has been drained
   * - ``m_valid_o``, ``m_ready_i``, ``m_data_o``, ``m_user_o``, ``m_last_o``
     - out, in
     - LLR output stream (``bhr_out_data_t``, tag, tlast)
   * - ``cand_valid_o``, ``cand_o``
     - out
     - Candidate record, valid in every cycle with ``m_valid_o`` and ``m_ready_i`` high

The lanes must keep four rules, which the unit asserts. A lane hands at most one descriptor in any 64 cycles. A non-empty descriptor arrives at least one cycle before the first write of its window. A lane hands a non-empty descriptor only while one of its buffers is free, which the ingress guarantees by counting ``buf_release_o`` pulses from three credits per lane (``MERGE_BUFS``). The 64 writes of a window come on 64 consecutive cycles.

Window buffers
--------------

Each lane has three buffers of 32 beats, and each beat holds the even and the odd bit of the pair as two ``bhr_llr_t`` records. Each lane keeps its buffers in an array pair of its own (2,880 bits each), because the synthesis flow refuses an array over 4,096 bits. A non-empty descriptor allocates the lane's next buffer in round-robin order and records the tag, training flag, first and last flags and the index of the window's last beat. The lane's writes fill the buffers in the same round-robin order. Bits at or beyond the window length are padding and are not stored. A buffer is complete in the cycle after bit 0 is written.

A buffer is freed in the cycle its last beat is read into the output stage, and ``buf_release_o`` pulses in the next cycle. Because the reading of a window can stall for any time, the buffer is never released earlier, even though the lane's next write to it is at least 20 cycles away.

Drain order
-----------

Each lane queues the empty flag of its descriptors in a FIFO of four entries. A sequencer takes one descriptor a cycle, alternately from lane 0 and lane 1 and starting with lane 0 after reset, which restores position order. It drops an empty descriptor and turns a non-empty one into an entry ``{lane, buffer}`` of the drain order queue. The queue has one entry per buffer, so it cannot fill: every entry, and every non-empty descriptor still waiting, holds a buffer of its own.

The descriptor FIFO is sized by how far one lane can run ahead. While the sequencer waits for lane l to hand the descriptor of slot s, the other lane can start at most slots s+1, s+3 and s+5. Slot s+7 would need position s+6 complete, but positions s+3 to s+6 sit in ring entries that slots s and s+2 still hold, so neither position s+6 nor the last beat of a sector ending before it can be written. Three entries are needed and four are provided. The bound holds only because every slot hands exactly one descriptor and slots of a lane are at least 64 cycles apart. The FIFO has no flow control towards the lanes, so ``DescSpacing_A`` checks the spacing at the input and ``DescRoom_A`` checks that a push always finds room.

Drain
-----

The window at the head of the order queue is read one beat a cycle, from beat 0 up to its last beat. A beat is issued when the head window is complete and the skid buffer is empty. The head window can also drain in the cycle its bit 0 arrives: bit 0 is then taken from the lane port and bit 1 from the buffer. This takes one cycle out of the buffer credit loop. When the last beat is issued, the order queue is popped, so the next window can issue its beat 0 in the following cycle with no idle cycle between windows.

.. list-table:: Fields of an output beat
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Source
   * - ``bit0``, ``bit1``
     - Bits 2j and 2j+1 of the window, for beat j
   * - ``tag``, ``training``
     - Window descriptor
   * - ``first``
     - Descriptor ``first`` and j = 0
   * - ``last``
     - Descriptor ``last`` and j = len/2 - 1
   * - ``llr0``, ``llr1`` of ``m_data_o``
     - ``bit0.ext`` and ``bit1.ext``, with bits 7:6 and 15:14 zero

Output register
---------------

The output stage is a skid buffer of a main register and a skid register, both holding a whole ``bhr_cand_t``. The drain sees only the registered skid-full flag, so ``m_ready_i`` drives nothing but the two registers. The main register drives ``m_axis`` and ``cand_o``, and ``cand_valid_o`` is ``m_valid_o`` and ``m_ready_i``. ``m_valid_o`` is low in reset and never falls before a transfer, and the payload is held while ``m_ready_i`` is low.

Timing
------

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Event in cycle t
     - Result
   * - Non-empty descriptor arrives
     - Drain order entry present from t+2, unless the sequencer waits for the other lane
   * - Bit 0 of the head window arrives, skid buffer empty
     - Beat 0 on ``m_axis`` from t+1
   * - Last beat of a window issued
     - ``buf_release_o`` high in t+1
   * - Bit 0 of a full window arrives, ``m_ready_i`` high
     - ``buf_release_o`` high in t+32

Buffer credits
--------------

The buffers and the ingress's credits form a loop: a lane's slot with a B job takes a credit, its window is drained, and the drained buffer returns the credit. With input and output at full rate a lane starts a slot every 64 cycles, so the slot that reuses a buffer starts ``MERGE_BUFS`` x 64 = 192 cycles after the slot that filled it. The loop must close within that time, or the schedule loses cycles and the throughput limit of the specification is missed.

.. list-table::
   :header-rows: 1
   :widths: 55 20 25

   * - Step, counted from the slot start T
     - Cycles
     - Cycle
   * - Descriptor arrives (``WIN_LEAD``)
     - 31
     - T + 31
   * - Bit 0 arrives, and beat 0 drains at once
     - 64
     - T + 95
   * - Last beat issued, ``buf_release_o`` high (``WIN_BEATS``)
     - 32
     - T + 127
   * - Earliest slot start on the returned credit (``CREDIT_LAT``)
     - 2
     - T + 129
   * - Slot that reuses the buffer
     -
     - T + 192

The loop has 63 cycles of margin at full rate. Every cycle added to the lane's path, ``BMU_LAT`` included, takes one cycle of it, and ``CreditSlack_A`` fails elaboration when the margin falls below ``CREDIT_MARGIN`` (32 cycles). In simulation ``CreditMargin_A`` measures the margin at every reuse of a buffer: the descriptor that allocates the buffer must arrive at least ``CREDIT_LAT`` + ``WIN_LEAD`` + 32 cycles after the buffer was freed. The check holds from reset until ``m_axis`` first stalls, because a stalled output delays the drain and so the credit, which the specification allows. ``CreditMargin_C`` records a reuse at full rate with exactly the margin of the table, which the ``throughput`` test reaches.

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Checks
   * - ``DescSpacing_A``
     - A lane hands at most one descriptor in any 64 cycles (``DescSpacing``, shorter only in the proof harness)
   * - ``WinLength_A``
     - A non-empty window has an even length from 2 to 64
   * - ``BufferFreeOnStart_A``
     - A non-empty descriptor finds its buffer free
   * - ``WriteAllocated_A``
     - A lane writes only an allocated buffer that is not complete, so no undrained window is overwritten
   * - ``IndexStep_A``, ``IndexStart_A``
     - Bit indices run 63 down to 0 on consecutive cycles
   * - ``DescRoom_A``, ``Overflow_A``, ``Underflow_A``
     - Descriptor and order FIFOs never overflow or underflow
   * - ``PointerRange_A``, ``HeadRange_A``
     - Buffer pointers stay below ``MERGE_BUFS`` and FIFO pointers below the FIFO depth. A pointer of three buffers has a fourth code that no buffer owns.
   * - ``CreditSlack_A``, ``CreditMargin_A``
     - The buffer credit loop has at least ``CREDIT_MARGIN`` cycles of margin at full rate, at elaboration and at every reuse of a buffer until the output first stalls
   * - ``OrderHoldsBuffer_A``, ``OrderNotFull_A``
     - A drain order entry names an allocated buffer and always finds room
   * - ``DrainAllocated_A``, ``CompleteAllocated_A``
     - Only allocated buffers are complete or drained
   * - ``BypassFirstBeat_A``
     - A window drained in the cycle of its bit 0 is at beat 0
   * - ``SkidBehindMain_A``
     - The skid register is full only behind a full main register
   * - ``ValidHeld_A``, ``PayloadHeld_A``
     - AXI4-Stream valid and payload are held until the transfer
   * - ``*Known_A``
     - Valid and control inputs are known, and payload is known while valid

Synthesized alone (``make synth TOP=bhr_merge SYNTH_UNITS= SYNTH_DIR=build/synth/merge``, ASAP7 RVT cells at the slow corner), the unit has 44,050 cells, 11,803 of them registers, and a worst setup slack of +594 ps in the timing report, on a path from an input port. The longest internal path runs from the beat counter through the 192-way beat multiplexer into the output register.
