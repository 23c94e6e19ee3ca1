Two-reader channel
==================

The equalizer's figures are measured on a synthetic channel, ``dv/jeq/py/channel2.py``, that writes a main track between two adjacent tracks and reads it with the two readers of a TDMR head through one asynchronous ADC clock. The parameters on this page are fixed. They were set before any figure was measured on the RTL and are not changed to make a target pass.

Recording model
---------------

Every track carries its own bits, NRZ levels of +1 and -1. A transition from bit k-1 to bit k is an error-function step centred at k - 0.5 bit periods, whose derivative is a Gaussian with a half-amplitude width of PW50. Each transition of each track draws its own position jitter and width variation, and both readers see the same transitions, because this noise belongs to the medium. The main track's bits are aligned with the symbol clock. Each adjacent track is written with its own bit phase, uniform over one bit period and drawn per read gate.

A reader's cross-track sensitivity is a flat top of the magnetic read width with error-function edges. Its share of a track is the integral of the sensitivity over that track's width, one track pitch, normalized so that a centred reader over a wide track sees 1. Each reader therefore sees its share of the main track plus its shares of the two adjacent tracks. Reader 2 sits behind reader 1 down the track, so it sees every bit later by the reader lag. Electronic noise is white, Gaussian and independent in the two readers.

Sampling
--------

Both readers are sampled on one ADC clock. With the bit period T as the time unit, sample m of either reader is taken at

    t_m = (m + phase) * Ts,  Ts = T / (ratio * (1 + offset))

where ratio is the programmed symbol period in samples (``RATIO``), offset is the frequency offset of the clock and phase is the initial phase in sample periods. Time 0 is the centre of the first preamble bit, and sample 0 is the first sample of the read gate. The centre of written bit k therefore lies at reader 1's sample position k * ratio * (1 + offset) - phase, and at reader 2's position that much plus the skew, lag * ratio * (1 + offset). The samples are r * gain rounded to the nearest integer and saturated to -128..127, where r is the readback in units of the saturation level.

To line the readers up you delay reader 1 by the integer part of the skew (``SKEW.R1_DELAY``, with ``R2_DELAY`` 0) and set ``SKEW.R2_FRAC`` to its fraction in 1/64 sample, rounded.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
   * - PW50
     - 2.0 T
   * - Transition jitter
     - 0.04 T RMS
   * - Transition width variation
     - 4% of PW50 RMS
   * - Track pitch
     - 1 (the unit of cross-track distance)
   * - Magnetic read width
     - 1.0 track pitch, edges 0.12 track pitch wide
   * - Reader 1 offset
     - +0.20 track pitch (towards the upper track)
   * - Reader 2 offset
     - -0.20 track pitch (towards the lower track)
   * - Track shares of reader 1
     - main 0.795, upper 0.202, lower 0.002
   * - Track shares of reader 2
     - main 0.795, lower 0.202, upper 0.002
   * - Reader lag
     - 5.3 T
   * - SNR
     - 20 dB, the saturation level over the electronic noise RMS of each reader
   * - ADC gain
     - 64 LSB per saturation level
   * - Programmed ratio
     - 1.067

The ADC gain is the one an AGC would set for the reset taps: one reader with its main tap at 1.0 and the others at 0 gives about the amplitude of the ``[16, 32, 16]`` target, whose long runs sit at 64 LSB. Noise and interference then stay well inside the 8-bit range.

The readers' geometry follows the TDMR heads in drives, which stack two read elements down the track and get their cross-track separation from the skew of the rotary actuator (*Two-dimensional magnetic recording*, Wikipedia, section Overview). The separation of 0.4 track pitch is that of a zone well away from the middle of the stroke. Placing a reader towards an adjacent track, with the other on the far side, gives the joint equalizer a second look at the main track with different interference, as in Nakamura et al., *Evaluation of Multiple Reader Location for TDMR R/W Channel*, IEEE Transactions on Magnetics (abstract). The cross-track model, a reader sensitivity integrated over finite written tracks with interference from the neighbours, is that of Jin and Bertram, *A Simple Model for Optimal Read Width Due to Finite Write Width and Offtrack Interference*, IEEE Transactions on Magnetics 44(11), 2008 (abstract). The numbers themselves are chosen within those descriptions, not copied from one measured head.

Operating point
---------------

The raw bit-error rate is that of hard decisions of the tentative Viterbi (four states, ``[16, 32, 16]`` target, decisions 16 to 19 symbols deep) on the output of the joint MMSE equalizer at the written bits' centres. The equalizer has ten taps per reader with reader 1's tap 4 held at 1.0, as the block's LMS has it. At an SNR of 20 dB the rate is 1.1 x 10^-2, and the output SNR (ideal values over error power) is 11.7 dB jointly and 10.0 dB for either reader alone. The study prints these figures on every run.

Sector format
-------------

A read gate holds, in order, the preamble (NRZ 1100 repeated, 256 bits unless stated), the sync mark, the data and a postamble of 16 bits (1100 repeated). The main track continues with 64 random bits before the preamble and after the postamble, so the readers see no edge. The sync mark is 1110001011010010, 16 bits, written first bit first. It differs in at least 5 bits from every window of the same length that starts inside the preamble or inside the mark itself. Unless stated the data are 40,960 random bits.

Sector files
------------

``make jeq-sectors`` writes the read gates of one track under ``build/jeq/sectors``: ``sector_NNN.txt`` for the testbench and ``sector_NNN.truth`` for the measurement. ``JEQ_SECTOR_ARGS`` passes the writer's options (``--sectors``, ``--bits``, ``--preamble``, ``--offset``, ``--snr``, ``--target``, ``--gains``, ``--mu``, ``--main-tap``, ``--freeze``, ``--sync-tol``, ``--taps``, ``--seed``). Their defaults are the settings of :doc:`loop_study`, and the first sector starts from the joint MMSE taps unless you ask for ``--taps reset``. All sectors of a run share the frequency offset, and each draws its own initial phase, as consecutive sectors of one track do. Every file is text, one item per line. Blank lines and anything after ``#`` are ignored.

A sector file holds, in order:

.. list-table::
   :header-rows: 1

   * - Line
     - Content
   * - ``jeq-sector 1``
     - format and version
   * - ``tag T``
     - the sector's tag, driven on ``s_axis_tuser_i``
   * - ``config key=value ...``
     - register values to program before the sector's first beat, all decimal: ``ratio``, ``r1_delay``, ``r2_delay``, ``r2_frac``, ``g0``, ``g1``, ``g2``, ``acq_groups``, ``sync_pattern`` (last bit in bit 0), ``sync_len``, ``sync_tol``, ``sync_window``, ``data_len``, ``kp_acq``, ``ki_acq``, ``kp_trk``, ``ki_trk``, ``mu``, ``main``, ``freeze``
   * - ``taps w0 ... w19``
     - optional, first sector only: the 20 ``TAP`` values to write before it (reader 1's taps 0 to 9, then reader 2's). Later sectors start from the taps the block carries
   * - ``beats N``
     - the number of beats of the read gate
   * - N lines of eight integers
     - one beat each: reader 1's samples 0 to 3, then reader 2's samples 0 to 3, oldest first, in -128..127. ``s_axis_tlast_i`` is high on the last

A truth file holds ``jeq-truth 1`` and then ``period P``, ``phase F``, ``skew S`` (reals), ``data_start D``, ``data_bits N`` and ``bits B`` (integers), followed by the B written bits of the read gate as 0 and 1, 64 to a line. Written bit k is centred at reader 1's raw sample position k P - F and at reader 2's position k P - F + S. The data are bits D to D + N - 1.

Dump files
----------

The testbench writes one dump a sector, ``sector_NNN.dump``, named after its sector file, into the folder that ``JEQ_DUMP_DIR`` names (``build/jeq/dumps`` by default). ``make jeq-measure`` then reads every sector, truth and dump file, runs the double-precision model on the same samples with the taps and frequency carried from sector to sector, and prints, for each sector, whether the mark was found, the RMS timing error over the last 64 preamble symbols and over tracking, the cycle slips, the output SNR and its loss against the model. It fails on a missed mark, data that lie off the written bits, a cycle slip, or a loss of more than 0.3 dB.

.. list-table::
   :header-rows: 1

   * - Line
     - Content
   * - ``jeq-dump 1``
     - format and version
   * - ``tag T``
     - tag of the output sector
   * - ``flags M T O``
     - ``SYNC_MISS``, ``TRUNCATED`` and ``OVERFLOW`` of its last beat, 0 or 1
   * - ``sync F E``
     - ``SYNC_POS.FOUND`` and the sync position e
   * - ``final F P``
     - ``FINAL_FREQ`` and ``FINAL_PHASE``
   * - ``sse S``
     - ``SSE``
   * - ``groups G``
     - the number of groups placed, then G lines ``g x`` with the group number and the instant x[0] of lane 0 (the base t plus one period) in 1/65536 sample of reader 1's delayed stream, decimal
   * - ``symbols N``
     - the number of data symbols delivered, then the 8-bit outputs o, 16 to a line
   * - ``y N``
     - optional: the full-precision y of the same symbols, 16 to a line. The measurement uses y when it is there and o otherwise

``make jeq-measure-check`` runs the whole chain with the fixed-point model in place of the RTL, which checks the formats and the measurement.
