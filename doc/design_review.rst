Design review
=============

The architecture was reviewed before any RTL was written, by reviewers who had no part in it and were given only the requirements and the plan. They worked concrete cases through the plan and reported the faults they could show. A second review of the plan later added four cases (R1 to R4), and the review of the adaptation design before its RTL added A1 to A6. The table keeps each failing case, its severity, what was changed, and the test or run that covers it. Test names are those of ``make test`` unless another target is named.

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
     - A commanded initialization blocks update issue, drains the adaptation and conversion pipelines for ``INIT_DRAIN`` cycles and holds bank accesses until it ends. The entries it finds dirty and sector-owned are counted.
     - ``init_with_updates_in_flight``, ``init_during_sector``
   * - 5
     - A training sector of all zeros keeps pattern 0 in flight, so a firmware write waits a whole sector or is overwritten by an update write-back.
     - medium
     - A pending bank access blocks the issue of every update, not only of its pattern (see A2), and waits at most ``ADAPT_FLIGHT`` cycles for the updates in flight. It wins a same-cycle meeting.
     - ``apb_bank_during_adaptation``, ``hazard_single_pattern``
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
     - The bounds 4(C + L + A) and 5(C + L) + A hold because the quadratic term is capped at C, lterm is at most L and the a-priori term depends on the newest bit only.
     - ``make formal`` (both bounds proved by induction at reduced width with this cost structure), ``apriori_extremes``, metric spread assertions in the lanes
   * - 10
     - The cell estimate is too low, and one BMU alone exceeds the layout limit of 40,000 cells.
     - medium
     - The estimate is raised to 400,000 to 550,000 cells. Layout runs unit by unit with the BMU at a reduced pattern count.
     - ``make synth`` (885,701 cells in all, cells of every unit in *Synthesis*, section *Units*), and ``make pnr``, which lays out every unit of its list alone, the BMU at 16 pattern units and the adaptation pipeline in parts, with the units left out named in *Synthesis*, section *Parts of the design that are not laid out*
   * - 11
     - Back-to-back decision-directed sectors adapt a pattern only every other sector.
     - medium
     - Accepted and documented. A status applies as soon as its sectors have ended and nothing is in flight.
     - ``decoder_latency_statuses``, which reports the owner-conflict skips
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
     - A status waits for every sector of its tag that started before it was accepted, until ``SECTOR_END_LAT`` cycles after that sector's last output beat, and then until no update is in flight.
     - ``fail_after_next_started``, ``second_pass_same_tag``
   * - R4
     - A pass status applied during a firmware read-modify-write makes the shadow copy active, and the write then lands in the active copy.
     - high
     - The entry becomes firmware-owned in the cycle its source copy is read, and a bank write completes its conversion before its transfer completes, so no command overtakes it.
     - ``apb_bank_during_adaptation``, ``fail_then_field_write``
   * - A1
     - Sector B reuses tag T after a fail for T was accepted. An update of B reads an entry that the failed sector left dirty, the fail is applied while the update is in flight, and the write-back makes the entry dirty again with the failed sector's state. A pass for B then commits it.
     - high
     - While the head status is ready no update issues, and it is applied only in a cycle with no update in flight. The failed state can then reach B only through write-backs that land before the fail, which the fail clears.
     - ``second_pass_same_tag``, ``fail_after_next_started``
   * - A2
     - Decision-directed candidates issue on most output transfers. A firmware bank access needs the RAM read port and then the write port, and a sector can keep both busy for its whole length.
     - medium
     - A pending bank access holds the issue of every update and waits until none is in flight, so its wait is bounded by ``ADAPT_FLIGHT`` plus ten cycles. The skipped candidates are counted in ``HOLD_SKIP_COUNT``.
     - ``apb_bank_during_adaptation``
   * - A3
     - A status is applied between the cycle a bank window read takes the entry and the cycle the transfer completes. The data returned then belongs to neither state, and a model that acts at the transfer cannot predict it.
     - medium
     - No status is applied while a bank window access is pending, so every access acts on the bank at one point.
     - ``apb_bank_during_adaptation``, ``stats_random``
   * - A4
     - P held with 32 fraction bits at a forgetting factor of 1 - 2^-12 settles near 2^-19 times the inverse noise power, so a step changes it by about one LSB and rounding steers it.
     - medium
     - The P fields hold P times 2^K, which settles near the inverse noise power for every K, and the gain carries the 2^-K.
     - ``make adaptation`` (taps against the double-precision RLS fed the same updates)
   * - A5
     - A status for tag T is accepted in the cycle a sector of T ends. Counting that sector makes the status wait for an end that has already passed, and the queue stops.
     - high
     - A sector that ends in the cycle a status is accepted is not waited for, and the wait count is taken less that end.
     - The status queue assertions of ``bhr_coef``, ``decoder_latency_statuses``, ``status_queue_full``
   * - A6
     - Two bits of one transfer and the candidates of consecutive transfers can name one pattern, and the second update would read the entry before the first one has written it.
     - high
     - At most one candidate a transfer issues, and a candidate whose pattern was issued within ``ADAPT_WB_LAT`` cycles is skipped and counted.
     - ``hazard_single_pattern``, the in-flight assertions of ``bhr_rls``
