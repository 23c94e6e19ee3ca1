Design review
=============

The architecture was reviewed before any RTL was written, by reviewers who had no part in it and were given only the requirements and the plan. They worked concrete cases through the plan and reported the faults they could show. A second review of the plan later added four cases (R1 to R4). The table keeps each failing case, its severity, what was changed, and the test or run that covers it. Test names are those of ``make test`` unless another target is named.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 28 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The output stalls after B(v) has freed window v's store entry while the next slot of the other lane waits for merge space. The ingress overwrites the entry with window v+8, and B(v+1) whitens its first bits with the wrong samples. The LLRs are silently wrong.
     - high
     - An entry is freed only after the B job of the following window has read its context word as well (see R1 for the final rule).
     - ``stall_finding1``, ``stall_random``
   * - 2
     - Sector A ends at window v, sector B is one beat, and sector C's first beat waits for A to leave the lanes, while A's last B job waits for windows of the next sector. Nothing moves.
     - high
     - Every sector is followed by exactly three empty positions, which cost the whole 96-cycle throughput margin.
     - ``one_beat_between``, ``pause_after_one_beat``, ``throughput``
   * - 3
     - A failed sector leaves its state in the shadow copy of a clean entry. A single-field firmware write and a commit then make the failed sector's other fields active.
     - high
     - Every shadow write is a whole entry built from the copy the writer read. Field writes are read-modify-write, and initialization writes both copies.
     - ``bank_field_after_discard``, ``bank_readback_after_reset``
   * - 4
     - An update in flight retires into an entry that an initialization command has just loaded and committed.
     - high
     - A commanded initialization blocks update issue, drains the adaptation and conversion pipelines and holds bank accesses until it ends.
     - Adaptation is not built yet. ``init_during_sector`` covers the input side
   * - 5
     - A training sector of all zeros keeps pattern 0 in flight, so a firmware write waits a whole sector or is overwritten by an update write-back.
     - medium
     - A pending bank write blocks new updates of its pattern and wins a same-cycle meeting.
     - Adaptation is not built yet
   * - 6
     - The distance to the next erasure saturates at the largest margin, so a margin of 63 either freezes every update or misses an erasure 63 bits ahead.
     - medium
     - The distance saturates at 64.
     - ``erasure_bursts``, with erasures exactly 63 and 64 bits after a bit. The distance field of every candidate record is checked in every test
   * - 7
     - The first windows after reset read an unwritten store entry, and later sectors whiten their first bits with the previous sector's samples.
     - medium
     - Samples before a sector's first bit are taken as equal to their pattern mean and are never read from the store.
     - ``first_after_reset``, ``predecessor_independence``
   * - 8
     - A 12-bit metric with a 255 cap cuts the LLRs of most bits at a raw error rate of 10^-2.
     - high
     - A fixed-point study sets the cost unit, the caps and the metric width before the RTL.
     - ``make study``, ``make accuracy``
   * - 9
     - With free branch costs a compare can see a difference above half the modulo range.
     - medium
     - The bounds 4(C + A) and 5C + A hold because the channel cost is capped and the a-priori term depends on the newest bit only.
     - ``make formal`` (both bounds proved by induction at reduced width with this cost structure), ``apriori_extremes``, metric spread assertions in the lanes
   * - 10
     - The cell estimate is too low, and one BMU alone exceeds the layout limit of 40,000 cells.
     - medium
     - The estimate is raised to 400,000 to 550,000 cells. Layout runs unit by unit with the BMU at a reduced pattern count.
     - ``make synth`` (not yet run)
   * - 11
     - Back-to-back decision-directed sectors adapt a pattern only every other sector.
     - medium
     - Accepted and documented. A status applies as soon as its sector has retired.
     - Adaptation is not built yet
   * - R1
     - Under an output stall the lanes run out of order. B(7) in slot 11 reads its context from window 6 and frees entry 6 although B(6) has not run, and sector 3's window 14 overwrites it.
     - high
     - An entry is freed only when both slots w+4 and w+5 have finished with the store.
     - ``stall_out_of_order``
   * - R2
     - At back-to-back slots the alpha buffer address of a window's last entry is written in two consecutive cycles, so there is no legal cycle to read it.
     - high
     - The last alpha vector of every window is held in a register, and every other entry is read one cycle before it is overwritten.
     - RAM model returns X on a same-cycle read and write of one address, the wrapper asserts it never happens, and every top-level test runs back-to-back slots
   * - R3
     - A fail status applied while the rest of its sector is still being output lets the sector dirty entries again, and a later pass of a reused tag commits them.
     - high
     - A status is applied only after the last output beat of its sector has transferred and every update of that sector has retired. The rule is in the specification for adaptation.
     - Adaptation is not built yet
   * - R4
     - A pass status applied during a firmware read-modify-write makes the shadow copy active, and the write then lands in the active copy.
     - high
     - The entry becomes firmware-owned in the cycle its source copy is read, and a bank write completes its conversion before its transfer completes, so no command overtakes it.
     - ``bank_rmw_status`` once adaptation can give sectors ownership
