Equalizer loop study
====================

The loop gains, the LMS step and the checks of the fixed-point widths of bhr_jeq come from a group-by-group model of the timing loop, interpolator, joint FIR, tentative Viterbi and LMS in ``dv/jeq/py/model.py``, run on the two-reader channel of :doc:`channel`. The model follows the *Arithmetic* section of :doc:`interface` step by step, with D = 24, D_acq = 14 and D_lms = 20, in double precision or in the fixed point of that section. Every figure on this page is from the double-precision model at the channel's operating point (SNR 20 dB, raw bit-error rate 1.1 x 10^-2) with the ``[16, 32, 16]`` target, unless it says otherwise.

You run the study with ``make jeq-study``. It takes about two and a half minutes on two jobs (2 minutes 18 seconds, and 4 minutes 23 seconds on a heavily loaded machine), with 20 sectors a point for acquisition, 8 sectors for tracking and two tracks of 2 sectors, and writes ``study.json`` under ``build/jeq/study``. ``make jeq-study-full`` runs the counts given on this page (40 sectors a point, 40 tracking sectors, two tracks of 20 sectors, four LMS runs) and the gain and step sweeps, in about 20 minutes. ``JEQ_STUDY_ARGS=--design cycle`` runs the LMS, tracking and fixed-point stages with the change of the preamble decisions proposed below, and ``--design earlier`` with the zero-phase start of the first draft of the specification. The study exits with an error while any target is missed, and lists each one.

Chosen settings
---------------

.. list-table::
   :header-rows: 1

   * - Field
     - Value
     - Meaning
   * - ``LOOP_GAIN.KP_ACQ``
     - 5
     - acquisition proportional step, about 1/35 of the phase error a group
   * - ``LOOP_GAIN.KI_ACQ``
     - 4
     - acquisition integral step, about 1/1100 of the phase error a group
   * - ``LOOP_GAIN.KP_TRK``
     - 5
     - tracking proportional step, about 1/35 of the phase error a group
   * - ``LOOP_GAIN.KI_TRK``
     - 6
     - tracking integral step, about 1/4500 of the phase error a group
   * - ``LMS.MU``
     - 8
     - LMS step 2^-20
   * - ``SYNC_CTRL.TOL``
     - 2
     - bit differences allowed in the 16-bit mark of :doc:`channel`
   * - ``LOOP_LEN.ACQ_GROUPS``
     - 64
     - the 256-bit preamble in groups

``LOOP_GAIN`` with these fields reads 0x0605_0405. The reset value in the interface, 0x0605_0404, has ``KP_ACQ`` 4 from an earlier run of this study, and gives the same acquisition figures within 0.5% with the specified design (2.5% against 2.9% for ``[16, 32, 16]`` without offset), so either will do. The step per group is the fraction of a steady phase error that one group's error corrects, from the slope of the phase detector on the preamble, about 7,000 units of E per 0.1 T with the MMSE taps.

With D_acq = 14 the larger proportional steps (``KP_ACQ`` 3 or 4) overshoot and give 4.3% to 12% without frequency offset, and with D = 24 the tracking loop slips with ``KI_TRK`` of 4 or less. The acquisition figure without frequency offset varies by less than 0.3% over ``KP_ACQ`` 5 to 7 and ``KI_ACQ`` 4 to 8, and no setting helps with a frequency offset (see `Acquisition`_).

How the study measures
----------------------

Each acquisition point runs sectors with a random initial phase, uniform over one symbol period, and the given frequency offset from the programmed ratio of 1.067, half of them with each sign. The loop starts from the programmed ratio. The taps are the joint MMSE equalizer for the target, written before the sector with ``MAIN`` at its largest tap of reader 1, because the held tap keeps the value it starts with (see `Equalizer references`_).

The timing error of a symbol is the distance, in symbol periods, from the instant the NCO placed to the centre of the nearest written bit, less the loop's resting phase. The resting phase is the mean timing error of the acquisition loop, with the decisions proposed below, on a 2,048-bit preamble without frequency offset. It is within 0.01 T of the bit centres for all three targets. The acquisition figure is the RMS of the timing error over the 64 symbols that end the 256-bit preamble, pooled over the sectors of the point.

The output SNR is the power of the ideal values of the written bits over the power of y less those values, over the delivered data symbols. A cycle slip is a change in the written bit that the placed symbols land on, counted from the first tracking group. A sector delivers shifted data when its data symbols fit the written bits best at an offset other than 0.

Equalizer references
--------------------

The MMSE equalizers are least-squares solutions over 30,000 bits sampled at the written bits' centres, ten taps per reader. With reader 1's tap 4 held at 1.0, as the reset taps have it, the joint equalizer reaches 11.72 dB, reader 1 alone 9.98 dB and reader 2 alone 9.93 dB. Without the held tap the joint equalizer reaches 12.45 dB, with its largest tap of reader 1 at 0.56, so the reset value of the held tap costs 0.7 dB. For the targets ``[16, 19, 6]`` and ``[16, 14, 5]`` the held tap at 1.0 costs 3.0 dB and 3.2 dB (12.04 dB and 11.23 dB without it), so for those targets you write the held tap near 0.3 before the first sector.

Findings on the design
----------------------

Three findings limit acquisition more than the gains do. The first has been taken into the specification, the other two need changes that it does not have yet.

The first draft of the specification summed groups 0 to 3 for the zero-phase start, when the FIR still holds the zeros before the sector and the interpolator reads zeros before the first sample. Without noise, jitter or interference, the instants after the jump were early by the amounts below, depending on the initial phase. The specification now sums groups 4 to 7 and jumps before group 28, which removes the bias (what remains is the 1/64 T step of the jump), keeps the budget of 20 cycles from the placement of the last summed group to the jump, and moves the first acquisition error to group 28.

.. list-table::
   :header-rows: 1

   * - Target
     - Groups 0 to 3, jump before group 24 (first draft)
     - Groups 4 to 7, jump before group 28 (specified)
   * - [16, 32, 16]
     - -0.04 T to -0.15 T
     - 0.00 T to -0.02 T
   * - [16, 19, 6]
     - -0.09 T to -0.25 T
     - +0.01 T to -0.02 T
   * - [16, 14, 5]
     - -0.05 T to -0.18 T
     - +0.02 T to -0.02 T

The preamble table breaks down for the asymmetric targets. Their small preamble values (9 for ``[16, 19, 6]`` and 3 for ``[16, 14, 5]``, in sample units) lie below the noise of y (about 10), so the signs that index the table are often wrong. The wrong entries bias the phase error, and on a long preamble the acquisition loop never rests: its phase turns through whole symbol periods. With ``[16, 32, 16]`` the values are 32 and the table works. Taking the decisions from the preamble's own four-symbol cycle instead, aligned to the fit of the last four groups' y with the four rotations of the target's preamble values, locks all three targets (resting phases within 0.01 T from sector to sector).

A frequency offset cannot be acquired within the preamble. A 0.2% offset moves the instants by 0.0085 T a group. The errors of groups 28 onward reach the NCO 14 groups later, so by the measured window, groups 48 to 63, the loop has acted on the errors of only 6 to 21 groups. A proportional-integral loop with 14 groups of delay stays stable only with a proportional step below about 1/28 and an integral step below about 1/800 a group, and needs well over 100 groups to remove a frequency error. The zero-phase start sets the phase only, and its estimate over 16 symbols has a noise of about 5% of a symbol period by itself. A frequency estimate from two zero-phase windows 16 groups apart was tried: it made the figure for ``[16, 32, 16]`` independent of the offset but left it near 10%, because the difference of two such estimates is too noisy. A longer preamble is what helps. With the decisions from the preamble cycle, 20 sectors a point, ``[16, 32, 16]`` and the chosen gains, with ``ACQ_GROUPS`` set to the preamble length:

.. list-table::
   :header-rows: 1

   * - Preamble
     - Offset 0
     - ±0.02%
     - ±0.05%
     - ±0.2%
   * - 256 bits
     - 4.0%
     - 5.0%
     - 9.1%
     - 34.9%
   * - 512 bits
     - 3.8%
     - 3.8%
     - 4.0%
     - 5.3%
   * - 1,020 bits
     - 3.6%
     - 3.9%
     - 4.4%
     - 7.3%

The gains were not tuned again for the longer preambles.

Acquisition
-----------

RMS timing error over the last 64 preamble symbols, 40 sectors a point, with the chosen gains. The target is 4%. *First draft* is the zero-phase start from groups 0 to 3. *Specified* is the interface as it stands, with the zero-phase start from groups 4 to 7. *Cycle* also takes the acquisition decisions from the preamble cycle.

.. list-table::
   :header-rows: 1

   * - Target
     - Offset
     - First draft
     - Specified
     - Cycle
   * - [16, 32, 16]
     - 0
     - 9.2%
     - 2.9%
     - 3.9%
   * - [16, 32, 16]
     - ±0.1%
     - 18.6%
     - 16.9%
     - 17.3%
   * - [16, 32, 16]
     - ±0.2%
     - 35.2%
     - 35.5%
     - 35.1%
   * - [16, 19, 6]
     - 0
     - 10.9%
     - 4.3%
     - 3.7%
   * - [16, 19, 6]
     - ±0.1%
     - 22.7%
     - 20.8%
     - 18.9%
   * - [16, 19, 6]
     - ±0.2%
     - 39.8%
     - 40.2%
     - 38.5%
   * - [16, 14, 5]
     - 0
     - 15.2%
     - 5.3%
     - 3.8%
   * - [16, 14, 5]
     - ±0.1%
     - 25.1%
     - 21.8%
     - 19.6%
   * - [16, 14, 5]
     - ±0.2%
     - 38.8%
     - 41.3%
     - 39.9%

The specified design meets the acquisition target only for ``[16, 32, 16]`` without frequency offset (2.9%, with 22% of single sectors above 4% and the worst at 6.5%). For the asymmetric targets the table decisions miss it even without offset. With the cycle decisions it is met for all three targets without offset (pooled), although 30% to 35% of single sectors still exceed 4% and the worst reaches 7.6% to 9.1%. With a frequency offset of 0.1% or more it is missed by every design and every gain setting swept (``KP_ACQ`` 2 to 8 and ``KI_ACQ`` 0 to 8 with the specified start, ``KP_ACQ`` 3 to 7 and ``KI_ACQ`` 1 to 8 with the cycle decisions). The best points were 9.7% at ±0.1% (specified, ``KP_ACQ`` 3, ``KI_ACQ`` 3, which gives 5.4% without offset) and 15% at ±0.2% (specified, ``KP_ACQ`` 2, ``KI_ACQ`` 8, which gives 10% without offset).

Sync mark
---------

The mark is searched in the Viterbi's decisions at the start of tracking, when the loop may still be off by a fair fraction of a symbol. Sectors that found a mark, and found it at the right place, out of 40 with offsets up to ±0.2%, the specified design and the chosen gains (``make jeq-study`` prints this table on every run, over 20 sectors):

.. list-table::
   :header-rows: 1

   * - Taps
     - ``TOL`` 1
     - ``TOL`` 2
     - ``TOL`` 3
   * - joint MMSE
     - 38, 38 right
     - 39, 39 right
     - 40, 39 right
   * - reset taps
     - 15, 7 right
     - 27, 17 right
     - 35, 20 right

With the reset taps the raw decisions are poor, and 40% or more of the marks found are the wrong ones, as in one of the four LMS runs below, whose first sector was delivered two symbols off. The first sector after reset is therefore best read with trained taps written through ``TAP``, or treated as a training sector. A 32-bit mark (01010110100110000010010011110100, at least 12 bits from every shifted window) with ``TOL`` 3 was also tried. It removed the wrong marks but was found less often (36 of 40 with the MMSE taps and 13 of 40 with the reset taps), because it spans eight groups of the poor early decisions, so the 16-bit mark with ``TOL`` 2 is kept.

Tracking
--------

Each sector has 40,960 data bits, starts from the MMSE taps (or the taps the previous sector left) and runs the LMS. The random set is 40 sectors, each from the programmed ratio with its own offset within ±0.2%. The carried set is two tracks of 20 sectors at +0.2% and -0.2%, with the frequency and the taps carried from sector to sector as the specification carries them. Counts are sectors that tracked without a slip, missed the mark, and slipped or delivered data shifted by one or two symbols.

.. list-table::
   :header-rows: 1

   * - Design
     - Mark
     - Random set
     - Carried set
   * - first draft
     - 16 bits, ``TOL`` 2
     - 33, 2 missed, 5 slipped or shifted
     - 35, 2 missed, 3 slipped or shifted
   * - specified
     - 16 bits, ``TOL`` 2
     - 32, 6 missed, 2 slipped or shifted
     - 37, 1 missed, 2 slipped or shifted
   * - cycle
     - 16 bits, ``TOL`` 2
     - 34, 5 missed, 1 shifted
     - 38, 1 missed, 1 shifted
   * - first draft
     - 32 bits, ``TOL`` 3
     - 27, 9 missed, 4 slipped or shifted
     - 29, 9 missed, 2 slipped
   * - cycle
     - 32 bits, ``TOL`` 3
     - 31, 8 missed, 1 slipped
     - 35, 5 missed

The sectors that tracked give an output SNR of 11.4 dB to 11.6 dB and an RMS timing error of 1.7% to 15% around the preamble's resting phase. The spread within a sector is 1.6% to 7.3%, and the rest is a steady offset on which the loop and the LMS settle together. With the specified design every failure but one came from an offset of 0.126% or more, where acquisition left a timing error near 0.3 T or more. Near half a symbol the loop and the LMS can settle on an equilibrium in which the FIR makes up the timing, and the data then move by a symbol against the sync position. The one other failure, at an offset of 0.005%, is a mark hit by an error event, which every design missed. With the cycle decisions no sector slipped with the 16-bit mark, and the failures are missed marks and two marks found at the wrong place. A track whose first sector misses its mark carries nothing, so at ±0.2% a run of misses can follow.

The target of no cycle slip in 40 sectors, with every mark found, is not met by any design at offsets up to ±0.2%. Sectors whose acquisition ends within about 0.1 T track without a slip. Without frequency offset the specified design ends every acquisition within that for ``[16, 32, 16]`` (the worst of 40 sectors at 6.5%), and what remains there is the odd mark hit by an error event.

LMS
---

From the reset taps (reader 1's tap 4 at 1.0, all others 0), with ``MU`` 8 and the specified design, four runs of two sectors each, output SNR by eighths of a sector:

.. list-table::
   :header-rows: 1

   * - Run
     - First eighth of sector 1
     - Rest of sector 1
     - Sector 2
   * - 1
     - 10.0 dB
     - 11.1 dB to 11.7 dB
     - 11.2 dB to 11.9 dB
   * - 2
     - 10.2 dB
     - 11.4 dB to 11.8 dB
     - 11.3 dB to 11.9 dB
   * - 3
     - 10.0 dB
     - 11.3 dB to 11.6 dB
     - 11.1 dB to 11.8 dB
   * - 4
     - data two symbols off
     -
     - 11.1 dB to 11.7 dB

Over the second sector the output SNR is 11.53 dB against 11.72 dB for the MMSE equalizer with the same held tap, 0.20 dB short, which meets the target of 0.5 dB within two sectors. The LMS converges within about 15,000 symbols. ``MU`` 10 converges in about twice as long with the same final figure.

Joint gain
----------

After convergence from the reset taps, the joint equalizer gives 11.53 dB and reader 1 alone (reader 2's taps held at 0) gives 9.84 dB, a joint gain of 1.69 dB against the target of 1.5 dB. Two of the four single-reader runs missed the mark in their second sector, so that figure comes from the other two. The MMSE equalizers give 1.74 dB with the held tap and 2.47 dB without it.

Fixed point
-----------

On the same two sectors, with the specified design, the fixed-point model delivers 11.56 dB and 11.54 dB where the double-precision model delivers 11.56 dB and 11.54 dB, a loss of at most 0.01 dB against the 0.3 dB allowed. The double-precision model keeps the 64 phases of the interpolator and rounds nothing else.

.. list-table::
   :header-rows: 1

   * - Path
     - Width in the package
     - Peak in operation
     - Verdict
   * - interpolator coefficient
     - 10 bits, 8 fraction
     - 256, absolute row sum 424
     - enough; the rounding adds under 0.2 LSB RMS to u
   * - u
     - 12 bits, 2 fraction
     - 333 (83 LSB)
     - enough; an 8-bit input can reach 848
   * - FIR coefficient
     - 10 bits, 8 fraction
     - 1.0 (held tap)
     - enough; the MMSE taps stay within ±1.0
   * - tap register
     - 20 bits, 18 fraction
     - 262,144 (held tap)
     - enough; ``MU`` 8 moves a tap by at least 1 LSB for a gradient of 128
   * - FIR sum before the shift
     - unit's own
     - 104,535
     - 18 bits in operation; 20 taps of ±512 on u of ±2048 need 26 bits
   * - y
     - 16 bits, 4 fraction
     - 1,633 (102 LSB)
     - enough
   * - E
     - 25 bits
     - 28,160
     - enough in operation, but |y'| up to 8,192 and ideal values up to 384 can reach 25.2 million, which needs 26 bits
   * - e
     - 12 bits, 4 fraction
     - 888 (56 LSB)
     - enough
   * - LMS gradient
     - unit's own
     - 353,313
     - 20 bits in operation; four products of 12-bit e and u need 26 bits
   * - period
     - 16 fraction bits (f >> 8)
     - 
     - enough; the step of 15 ppm leaves a phase wander below 0.01 T
   * - frequency term
     - 23 bits, 24 fraction
     - 
     - enough
   * - interpolator phase
     - 6 bits
     - 
     - enough; the truncation places the instants 1/128 sample early on average, which the loop absorbs

The one width that can overflow is the phase error sum E: with a saturated y and the largest target it needs 26 bits, so either widen ``PD_W`` to 26 or saturate E.
