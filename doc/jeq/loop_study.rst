Equalizer loop study
====================

The loop gains of bhr_jeq come from a group-by-group model of the timing loop, interpolator, joint FIR, tentative Viterbi and LMS in ``dv/jeq/py/model.py``, run on the two-reader channel of :doc:`channel`. The model follows the *Arithmetic* section of :doc:`interface` step by step, with the delays D = 24, D_acq = 14 and D_lms = 20, and runs either in double precision or in the fixed point of that section. Every figure on this page is from the double-precision model at the channel's operating point (SNR 20 dB, raw bit-error rate near 10^-2) unless it says otherwise. You run the study with ``make jeq-study``, which writes its log and ``study.json`` under ``build/jeq/study``.

Chosen gains
------------

.. list-table::
   :header-rows: 1

   * - Field
     - Value
     - Loop gain per group
   * - ``KP_ACQ``
     - 4
     - proportional step of about 1/17 of the phase error
   * - ``KI_ACQ``
     - 4
     - integral step of about 1/1100 of the phase error
   * - ``KP_TRK``
     - 5
     - proportional step of about 1/35 of the phase error
   * - ``KI_TRK``
     - 6
     - integral step of about 1/4500 of the phase error

``LOOP_GAIN`` with these fields reads 0x0605_0404. The gain per group is the fraction of a steady phase error that one group's error corrects, taken from the slope of the phase detector on the preamble (about 7,000 units of E per 0.1 T with the ``[16, 32, 16]`` target and MMSE taps).

How the study measures
----------------------

Each point runs a set of sectors with a random initial phase, uniform over one symbol period, and the given frequency offset from the programmed ratio 1.067, half of them with each sign. The loop starts from the programmed ratio, so no frequency is carried. The taps are the joint MMSE equalizer for the target (see `Equalizer references`_), written to the tap registers before the sector, with ``MAIN`` at that equalizer's largest tap of reader 1, because the held tap keeps whatever value it starts with.

The timing error of a symbol is the distance, in symbol periods, from the instant the NCO placed to the centre of the nearest written bit, less the loop's resting phase. The resting phase is the mean timing error of the acquisition loop on a 2,048-bit preamble without frequency offset (+0.008 T, +0.087 T and -0.025 T for the three targets). The acquisition figure is the RMS of the timing error over the 64 symbols that end the 256-bit preamble, pooled over the sectors of the point. ``ACQ_GROUPS`` is 64, the preamble length in groups.

Zero-phase start
----------------

The zero-phase start of the specification sums groups 0 to 3. In those groups the FIR still holds the zeros that precede the sector, and the interpolator reads zeros before the first sample, so the estimate is pulled towards the start-up transient. Without noise, jitter or interference the instants after the jump are early by up to the figures below, depending on the initial phase. Summing groups 4 to 7 instead, with the jump before group 28, removes the bias (what remains is the 1/64 T step of the jump).

.. list-table::
   :header-rows: 1

   * - Target
     - Groups 0 to 3, jump before group 24
     - Groups 4 to 7, jump before group 28
   * - [16, 32, 16]
     - -0.04 T to -0.15 T
     - 0.00 T to -0.02 T
   * - [16, 19, 6]
     - -0.09 T to -0.25 T
     - +0.01 T to -0.02 T
   * - [16, 14, 5]
     - -0.05 T to -0.18 T
     - +0.02 T to -0.02 T

The figures below are given for both. The later window needs Z = 4, the first summed group at 4 and G_zps = 28, which keeps the budget of 20 cycles from the placement of the last summed group to the jump.

Acquisition
-----------

RMS timing error over the last 64 preamble symbols, 40 sectors a point, with the chosen acquisition gains. The target is 4%.

.. list-table::
   :header-rows: 1

   * - Target
     - Offset
     - Specified start
     - Start from groups 4 to 7
   * - [16, 32, 16]
     - 0
     - 6.6%
     - 2.8%
   * - [16, 32, 16]
     - ±0.1%
     - 14.6%
     - 14.1%
   * - [16, 32, 16]
     - ±0.2%
     - 31.2%
     - 30.6%
   * - [16, 19, 6]
     - 0
     - 13.5%
     - 6.7%
   * - [16, 19, 6]
     - ±0.2%
     - 39.6%
     - 41.2%
   * - [16, 14, 5]
     - 0
     - 15.2%
     - 9.7%
   * - [16, 14, 5]
     - ±0.2%
     - 38.4%
     - 38.3%

The acquisition target is not met. With no frequency offset and the later zero-phase start, the ``[16, 32, 16]`` target meets it (2.8%), and the two asymmetric targets miss it. With a frequency offset of 0.1% or more no gain setting meets it. A sweep of ``KP_ACQ`` from 2 to 8 and ``KI_ACQ`` from 0 to 8 on ``[16, 32, 16]`` found no better point at ±0.2% than 15% (later start, ``KP_ACQ`` 2, ``KI_ACQ`` 8), and that setting gives 10% without offset.

The cause is the loop delay, not the gains. A 0.2% offset moves the instants by 0.0085 T a group. The errors of groups 24 (or 28) onward reach the NCO 14 groups later, so by the measured window, groups 48 to 63, the loop has acted on errors of at most 10 to 25 groups. A proportional-integral loop with 14 groups of delay stays stable only with a proportional gain below about 1/28 a group and an integral gain below about 1/800 a group, and such a loop needs well over 100 groups to remove a frequency error. The zero-phase start sets the phase only, and its estimate over 16 symbols has a noise of about 5% of a symbol period by itself at this signal-to-noise ratio.

The target can be met only by a change outside the loop gains, such as a frequency estimate from two zero-phase windows some 20 groups apart, a longer preamble, or counting on the frequency carried from the previous sector, which the specification keeps after every sector that found its mark.

Tracking
--------

With the chosen gains a sector tracks without a cycle slip once acquisition has left the loop within about a quarter of a symbol period. Over sectors of 8,192 data bits with frozen MMSE taps the RMS timing error in tracking is 2% to 3% without frequency offset and 6% to 10% at +0.2%, where the frequency is still being pulled in. At -0.2% the acquisition leaves a phase error near 0.3 T, the preamble-table decisions stop giving a correction, and the sync mark is missed. ``KP_TRK`` 6 or more with ``KI_TRK`` at most 4 is unstable with D = 24 (cycle slips within the first thousand groups).
