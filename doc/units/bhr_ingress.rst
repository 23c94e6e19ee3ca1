bhr_ingress
===========

The ingress takes the sample stream two bits a beat, cuts it into sectors and 64-bit windows, and writes every bit into the sample store. It numbers windows by position, starts one slot of a lane for every position, and feeds each lane four record streams, one for each of its jobs. It also holds back the input when the store or a snapshot is still in use, which is the only flow control on the input side.

The unit is built from five modules.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Contents
   * - ``bhr_ingress``
     - Wiring, and the simulation model of the ring that checks every store access
   * - ``bhr_ingress_intake``
     - Handshake, framing, clip and erasure flags, events, word assembly and the store write port, and the window table
   * - ``bhr_ingress_sched``
     - Slot starts and jobs of both lanes, merge credits, the ring free limit and the snapshot hold-off
   * - ``bhr_ingress_reader``
     - One per lane: the lane's store copy (``bhr_ram_1r1w``, 64 x 128 bits), the read port, the four streams and the gap seed
   * - ``bhr_ingress_stream``
     - One per stream: word fetch, bit history, record forming and, for the reverse streams, the gap scan

Interface
---------

.. list-table::
   :header-rows: 1
   :widths: 26 8 66

   * - Port
     - Dir
     - Meaning
   * - ``s_valid_i``, ``s_ready_o``, ``s_data_i``, ``s_user_i``, ``s_last_i``
     - in, out
     - Sample stream (``bhr_in_data_t``, ``bhr_in_user_t``). ``s_ready_o`` is a register ANDed with ``!hold_i`` and never depends on ``s_valid_i``
   * - ``hold_i``
     - in
     - Initialization pass running. No beat is accepted while it is high
   * - ``clip_erase_i``
     - in
     - ``CTRL.CLIP_ERASE``, sampled in the cycle a sector's first beat is accepted
   * - ``snap_load_o``, ``snap_parity_o``
     - out
     - Pulse in the cycle a first beat is accepted, with the sector count modulo 2 (0 for the first sector after reset)
   * - ``slot_start_o[l]``, ``slot_o[l]``
     - out
     - Slot start of lane l and its jobs (``bhr_slot_t``). ``slot_o`` holds its value until the lane's next start
   * - ``rec_o[l][s]``
     - out
     - Record of stream s (``bhr_stream_e``) of lane l
   * - ``buf_release_i[l]``
     - in
     - One merge buffer of lane l freed
   * - ``ev_o``
     - out
     - Event pulses (``bhr_in_ev_t``), registered, one cycle after the beat they describe is accepted

Positions
---------

Positions count windows from 0 after reset. A sector of N bits takes ceil(N/64) positions, the next three positions stay empty, and the next sector starts at the fourth. Position n belongs to lane n mod 2 and to ring entry n mod 8, which is words 8(n mod 8) to 8(n mod 8) + 7 of both store copies. Positions are held in 8-bit registers and compared modulo 256, which is safe because the write position and the slot positions never lie more than about 16 apart.

The intake keeps a table of 16 window entries indexed by position modulo 16. Every accepted beat writes the entry of its position (tag, training flag, first and last flags, length so far, snapshot parity), and the last beat of a sector marks the next three entries empty. The table is twice the ring so that an entry is only overwritten after the last slot that reads it (slot n + 4 for window n) has started. The write position ``wpos`` is the position of the next beat, and every position below it is complete.

Intake
------

Each beat gives two store records (``bhr_store_rec_t``). A sample at -128 or +127 is clipped, and the stored erase bit is the ``erase`` flag of ``s_user_i`` or the clip flag when the sector's captured ``CLIP_ERASE`` is set. Tag, training flag, ``CLIP_ERASE`` and parity are taken from the first beat. A later beat whose tag or training flag differs raises ``tag_change`` or ``training_change``, and the beat with index 20,480 in its sector raises ``overlength`` once.

Four beats make a store word. The word is written to both copies one cycle after its fourth beat, or one cycle after the sector's last beat when the word is partial. Records past the last beat of a partial word are left stale, because the streams treat them as padding.

``s_ready_o`` is computed one cycle ahead from the state the intake will have after the current cycle. The next beat is refused when it is the first beat of a window whose ring entry is not yet free, or the first beat of a sector while the sector two before it still holds its snapshot. Both conditions only ever become less strict while the intake waits, so the early decision is always safe.

The entry checks behind this decision are registered a cycle ahead. The intake keeps three flags, which tell whether the entries of ``wpos``, ``wpos`` + 1 and ``wpos`` + 4 are free. In every cycle the scheduler compares the positions ``wpos`` to ``wpos`` + 8 with the free limit of the next cycle (``free_ahead``), and the intake loads the flags from that vector at offset 0, 1 or 4, according to whether the cycle accepts no beat or a mid-window beat, a window's last beat, or a sector's last beat. The ready register is then a select by the accept between terms that come from registers and ``s_last_i``. The word register takes the beat's two records in every cycle in which the ready register is set, valid or not. A slot is rewritten until its beat is accepted and the beat count moves on, so the store receives exactly the words that an enable by the accept would give.

Schedule
--------

Lane l starts slot n, its next position, in the cycle after all of these hold:

* position n - 1 is complete, that is, n is at most ``wpos``,
* the lane's previous slot started at least 64 cycles before the new start,
* the lane has a merge credit, if window n - 4 holds data.

Position -1 counts as complete after reset, and the three padding positions after a sector count as complete as soon as the sector's last beat is accepted, so slot 0 starts without input and B of a sector's last window runs without the next sector.

The jobs come from the table entries of windows n - 1, n - 2 and n - 4 as listed in *Design notes*, section *Positions and slots*. Each lane tracks its own next position, so one lane can run ahead of the other while it waits for credits. Each lane starts with ``MERGE_BUFS`` (three) credits, spends one at a start whose B job is valid, and gets one back for every ``buf_release_i`` pulse. A pulse in cycle C can start a slot in cycle C + 2.

Each lane also keeps the age of its last two slot starts. A slot has finished with the store at age 76 (``REC_LAT`` + ``SLOT_CYCLES``) and with the snapshot at age 86 (``SLOT_SPAN``, which includes ``BMU_LAT`` and the one-cycle lag of the chained engines). Because two starts of a lane are at least 64 cycles apart, the slot before those two is always finished, so two ages per lane tell the last finished position of each lane. Ring entry w is free once slots w + 4 and w + 5 have finished with the store. One slot of each lane is involved, so position p may be written when p - 4 is not past the last finished position of either lane. The scheduler registers this limit as ``free_limit``, the highest position whose entry is free. It is 2 after reset (``FreeLimitReset``), because lane 0 counts slot -2 as its last finished one.

The look-ahead vector ``free_ahead`` compares each position with both lanes' finished positions plus four, and the comparison between the lanes only selects the result. It is therefore not behind the adder of the limit. The vector carries a keep attribute, because synthesis otherwise shares one comparator among the three offsets that the intake selects from and places the accept in front of its carry chain.

When a sector ends at position Q, the scheduler marks its parity busy until slots Q + 3 and Q + 4 have finished with the snapshot. These are the last slots of each lane that can run a job of the sector. The first beat of a sector waits while its own parity is busy, that is, while the sector two before it is still in the lanes.

Record streams
--------------

The four streams of a lane share the lane's read port. Every stream reads nine words a slot: the eight words of its window and the last word of the window before it, which gives the history of the window's first four bits. A stream reads its first word at a fixed offset from the slot start, its second four cycles later and the rest every eight cycles (i = 0 to 7 in the table below). The offsets differ so that no two requests of a lane ever meet, inside one slot or across two slots that start 64 cycles apart. Requests are registered before the RAM, and the data is taken into the stream two cycles after the request.

.. list-table::
   :header-rows: 1
   :widths: 12 14 16 18 40

   * - Stream
     - Direction
     - Pipeline advance
     - Request cycles
     - Word order
   * - FA
     - forward
     - 0
     - T + 3, T + 7 + 8i
     - context, then words 0 to 7
   * - F
     - forward
     - 1
     - T + 2, T + 6 + 8i
     - context, then words 0 to 7
   * - B
     - reverse
     - 2
     - T + 5, T + 9 + 8i
     - words 7 to 0, then context
   * - BA
     - reverse
     - 3
     - T + 4, T + 8 + 8i
     - words 7 to 0, then context

All requests of a slot fall between T + 2 and T + 65, so the next slot of the lane, which starts at T + 64 or later, never meets them. A stream with pipeline advance a runs a cycles early and delays its records through a register stages at the output, so that the record of step c of every stream is on ``rec_o`` in cycle T + ``REC_LAT`` + c. A word is not read when the job is invalid, when all its bits lie past the window length, or, for the context word, when the window is the first of its sector. The store is therefore never read at an entry that the intake may be writing.

Each stream shifts one bit a cycle into a history of five entries, where entry i holds bit k - i of the record being formed. The forward streams load bit 0 together with the four context bits, and the reverse streams load bits 63 to 59 together and take the context bits last. Bits at or past the window length, and every bit of an invalid job, enter as padding. Context bits of a sector's first window enter as outside the sector.

.. list-table:: Record fields
   :header-rows: 1
   :widths: 16 84

   * - Field
     - Value
   * - ``y0``, ``y1``, ``y2``
     - Samples of bits k, k - 1 and k - 2. Zero for a bit outside the sector and for padding
   * - ``ctx1``, ``ctx2``
     - High when bit k - 1 (k - 2) lies inside the sector
   * - ``flat``
     - Any of bits k - 4 to k erased, or bit k is padding
   * - ``apri``, ``erase``, ``known``
     - Fields of bit k. Zero for padding
   * - ``gap``
     - Distance to the next erased bit of the sector ahead of bit k, saturating at 64. Valid on the B stream only

The reverse streams scan for erasures as they go. The scan starts from the distance seen at bit 63 and adds one a step, or restarts at one after an erased bit. For B(n - 4) the distance at bit 63 needs the first erased bit of window n - 3, which the BA job of the lane's previous slot scanned in slot n - 2. The reader latches the BA result at its last step (T + 71 of that slot) and B samples it at its first step (T + 8 of its own slot). When window n - 4 is the last of its sector, B starts from 64 instead. The forward streams drive ``gap`` to zero, and BA's ``gap`` only covers its own window.

Records of an invalid job are well defined but carry no meaning. Every step is padding, so ``flat`` is high and the sample, a-priori, erase and known fields are zero.

Timing
------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Event
     - Cycle
   * - Last beat of position n - 1 accepted
     - t
   * - Earliest slot start for position n
     - t + 2
   * - Store reads of slot n
     - T + 3 to T + 66
   * - Record of step c on ``rec_o``
     - T + 12 + c
   * - Slot finished with the store, its entries can be released
     - T + 76
   * - Slot finished with the snapshot
     - T + 86
   * - Earliest acceptance of a beat that needed that release
     - T + 79
   * - ``buf_release_i`` pulse to the earliest slot start it allows
     - 2 cycles

At full input and output rate, a slot starts every 32 cycles and the lanes alternate with no idle cycle. After the first sector end the input is paced by the ring, and each window's first beat is accepted 16 cycles before the full-rate schedule would need it. A 40,960-bit sector then takes exactly 20,576 cycles from its first beat to the next sector's first beat (20,560 cycles for the first sector after an idle period). The B record of a bit then leaves the ingress at most 220 cycles after its beat was accepted, and at most 244 cycles in a run of one-beat sectors. This leaves more than 70 cycles of the 320-cycle latency limit for the BMU, the LLR former and the merge, which need about 20.

Synthesis of the whole design at the ASAP7 slow corner gives the ingress about 10,600 cells, 3,100 of them registers, plus the four register-file macros of the two store copies. The longest path runs from a lane's next position through the table lookup and the start condition back to the next position, with about 150 ps of slack. The input ports have a 30% input delay. ``s_valid_i`` reaches the ready register and the look-ahead flags only through the final select, with more than 450 ps of slack, and the word register does not depend on it. The tightest path from an input port ends in the window table, with more than 250 ps of slack.

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Assertion
     - Checks
   * - ``StoreWriteFree_A``
     - A window's first beat is accepted only when both slots that last read the previous occupant of its ring entry have finished with the store, by the model of the ring in ``bhr_ingress``
   * - ``StoreReadHeld0_A``, ``StoreReadHeld1_A``
     - Every store read hits an entry that holds a complete window and is not yet released
   * - ``PositionAgrees_A``
     - The write position agrees with the model
   * - ``SnapLoadWithFirstBeat_A``
     - ``snap_load_o`` only with an accepted first beat
   * - ``ClaimFreeEntry_A``, ``FirstBeatAfterRetire_A``
     - The registered ready never admits a beat that the current free limit or hold-off would refuse
   * - ``FreeChecksExact_A``
     - The three look-ahead flags equal the comparison of ``wpos``, ``wpos`` + 1 and ``wpos`` + 4 with the current free limit in every cycle
   * - ``FreeAheadExact_A``
     - Every bit of ``free_ahead`` equals the comparison of its position with the next free limit
   * - ``FreeLimitReset_A``, ``FreeAheadSpan_A``
     - Elaboration checks that the reset value of the free limit matches the reset of the finished positions, and that ``free_ahead`` reaches two sector ends ahead
   * - ``PayloadStable_A``
     - The source holds its payload while valid is high and ready is low
   * - ``SlotSpacing_A``
     - Starts of one lane are at least 64 cycles apart, counted independently of the age registers
   * - ``CreditRange_A``, ``CreditOverflow_A``
     - Credits stay within 0 to 2, and no release arrives while both buffers are free
   * - ``PositionStep_A``, ``PositionLane_A``, ``LaneAtInput_A``
     - Slot positions of a lane rise by 2, keep the lane's parity and never pass the input by more than two
   * - ``RetireOnce_A``, ``WriterInRange_A``
     - A parity is never marked busy twice, and the write position stays within two rings of the release frontier
   * - ``OneRequest_A``
     - At most one stream of a lane requests the read port in a cycle
   * - ``SeedFresh_A``, ``SeedConsumed_A``, ``SeedNoRace_A``
     - Every seeded B scan uses the BA result of the lane's previous slot, and the two never meet in one cycle
   * - ``FetchNoOverlap_A``, ``FeedNoOverlap_A``, ``RequestInFetch_A``, ``LoadInFetch_A``
     - The fetch and feed sequencers of a stream never overlap between slots

The RAM wrapper adds its own check that a read and a write never hit one address in one cycle.
