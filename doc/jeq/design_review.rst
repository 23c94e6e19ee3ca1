Equalizer design review
=======================

The equalizer's plan was reviewed before its RTL was written, by a reviewer who had no part in it and worked concrete cases through the requirements and the plan. The table keeps each failing case, its severity, what was changed, and the test or run that covers it. Test names are those of ``dv/jeq/tests.mk``, each with its ``_frozen`` twin.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 28 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - With the ratio programmed at 1.0 and the gate read 0.2% fast, a beat holds more than four symbol instants, and a negative proportional step alone places five in one beat. The raw windows overrun after about 2,000 groups. A sector that ends at the clamp also hands a frequency error of about 17% to the next sector.
     - high
     - The NCO clamps each group's whole advance to 4 to 5 samples and places at most one group per cycle. The supported ratio is 1.005 to 1.24375, inside the clamp. The frequency carries to the next sector only from a sector that found its mark with a tracking error applied and never reached the clamp.
     - ``jeq_ratio_ends`` (both ends with 0.2% offsets, and a sector at each clamp), ``jeq_freq_carry`` (a sector at the clamp followed by sectors that must find their mark), ``jeq_full_length``, and ``jeq_timing_prove``, an inductive proof of both clamps with free errors and settings (see *Equalizer formal proofs*)
   * - E2
     - With an asymmetric target such as [1, 1.2, 0.4], a phase detector that takes sign(y) times one level as its decision settles 0.30 T away from the target's phase (0.42 T for [1, 0.9, 0.3]).
     - high
     - Acquisition takes its decisions from a four-entry table of the programmed target's preamble values, indexed by the signs of the current and the previous sample.
     - ``jeq_asym_targets`` ([16, 19, 6] and [16, 14, 5] against [16, 32, 16], each with both offset signs), ``jeq_random``
   * - E3
     - A 256-bit preamble with the worst initial phase and a 0.2% offset leaves an RMS timing error of 12% to 31% without a zero-phase start. Where the acquisition delay is shorter than the tracking delay, some phase errors were applied twice at the switch.
     - high
     - The zero-phase start is mandatory and D_acq is 14 groups. Every group's error is applied once, and the groups between the last acquisition error and the first tracking error coast.
     - ``jeq_mode_switch`` (``ACQ_GROUPS`` from 24 to 96 around the coasting groups), ``jeq_ratio_ends``, ``jeq_freq_carry``
   * - E4
     - The four-way ACS loop on 12-bit modulo metrics was estimated at about 2.1 ns, against a period of 1,562 ps.
     - medium
     - The loop forms its pairwise decisions from metric differences and precomputed branch-cost differences in parallel with the sums.
     - ``make synth TOP=bhr_jeq_vit`` and ``make synth TOP=bhr_jeq`` (see *Equalizer synthesis*)
   * - E5
     - An output stall of 65 beats drops the rest of a sector, which then leaves short. With the stall continuing and the input unstoppable, one-beat gates each owe a closing beat while the FIFO is full, without bound.
     - high
     - Closing records have their own queue of 16 slots, one taken at each first beat. A sector that starts while all are held is lost whole, with a sticky flag and a counter, and the specification gives the stall length from which this can happen.
     - ``jeq_stall_lost`` (stalls of 63 to 66 and 3,000 cycles during the data with one-beat gates arriving), ``jeq_random``, and ``jeq_frame_stall_bmc`` and ``jeq_frame_ready_bmc``, bounded proofs at reduced sizes that every sector leaves once and in order with its programmed symbol count unless flagged (see *Equalizer formal proofs*)
   * - E6
     - Found while the timing loop was built. With both reader delays at 63, a delayed stream that ran on past the end of the raw stream let a one-beat read gate place about 14 groups. Read gates of one beat back to back then place more groups than they bring beats, so the loop falls behind the input without bound and the sector queue overflows.
     - high
     - Each delayed stream ends with its raw stream, and a group is placed only when both delayed streams hold its last tap. The delayed reader's last raw samples are not used, so the delay goes on the reader that leads.
     - ``jeq_skew`` and the timing unit's ``jeq_timing_short`` (one-beat gates with both delays at 63)
   * - E7
     - Found by the loop study. The zero-phase estimate over groups 0 to 3 reads the zeros that the interpolator and the FIR hold before a sector, which pulls the jump early by up to 0.25 T on the asymmetric targets.
     - medium
     - The estimate sums groups 4 to 7 and the jump is taken before group 28, within the same 20-cycle budget.
     - ``make jeq-study`` (*Equalizer loop study*, section *Zero-phase start*), ``jeq_mode_switch``, the timing unit's ``jeq_timing_lock``
   * - E8
     - Found by the loop study. With 14 groups of acquisition delay, a proportional-integral loop stays stable only with gains far too small to remove a 0.2% frequency offset within a 256-bit preamble, so the acquisition target cannot be met for a sector that starts from the programmed ratio.
     - high
     - No change to the loop. The frequency term carried from the previous sector removes the offset of a track, and the miss for a sector without a carried term is listed in the known issues of the README.
     - ``make jeq-accuracy``, ``make jeq-accuracy-long``, ``make jeq-study``

