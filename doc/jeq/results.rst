Measured figures
================

The equalizer's figures are measured on the RTL. The testbench ``tb_jeq_acc`` streams read gates of the two-reader channel of :doc:`channel` through ``bhr_jeq``, one beat a cycle and gate after gate with no idle cycle, and writes one dump a sector. ``dv/jeq/py/measure.py`` then compares each dump with the written bits and with the double-precision model run on the same samples, with the taps and the frequency term carried from sector to sector as the block carries them. The runner ``dv/jeq/acc/run_jeq_acc.py`` writes the sectors, runs both steps and reports every figure against its target.

Running the measurements
------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 54 24

   * - Target
     - Sectors
     - Time on two cores
   * - ``make jeq-accuracy``
     - For each of the three targets, two tracks of three sectors of 8,192 data bits, one at a random positive and one at a random negative frequency offset up to 0.2%
     - about 1 minute
   * - ``make jeq-accuracy-long``
     - Four tracks of ten sectors of 40,960 bits (``[16, 32, 16]``, random offsets up to ±0.2%), the study's acquisition points, the joint-gain runs and the LMS runs
     - 10 to 17 minutes

Every sector has the 256-bit preamble, a random initial phase, the channel's operating point (SNR 20 dB) and the study's loop gains (``KP_ACQ`` 5, ``KI_ACQ`` 4, ``KP_TRK`` 5, ``KI_TRK`` 6). The first sector of each track is written with the joint MMSE taps of its target (the reset taps for the joint-gain and LMS runs), and the later sectors start from the taps and frequency term that the block carries. ``JEQ_ACCURACY_ARGS`` passes options to the runner (``--seed``, ``--targets``, ``--sectors``, ``--bits``), and the results of each run are in ``build/jeq/accuracy/results.json`` (``accuracy-long`` for the long run), with one JSON file a track from ``measure.py``.

A run fails when the testbench does not build or does not print ``TEST PASSED``, when a dump is missing or cannot be read, and when the data of a sector lie off the written bits although no cycle slip moved them and the model, on the same samples, finds its mark elsewhere. Every other figure is reported as met or missed against its target and does not fail the run.

Testbench
~~~~~~~~~

The testbench reads ``sectors.txt`` in the folder that ``+SECTOR_DIR`` names, one sector file a line (a path relative to that folder), and writes each dump under ``+DUMP_DIR`` with the same relative name. Before a sector's first beat it writes the sector's registers over APB and, when the file has a ``taps`` line, the 20 ``TAP`` values. It writes ``RATIO`` only for such a first sector of a track or for a new ratio, because a ``RATIO`` write cancels the frequency carry. Consecutive sectors must have different tags, because the testbench tells the reports apart by ``LAST_TAG``, so the runner numbers the tags of all its sectors in order. After each sector's last output beat it polls ``LAST_TAG`` until the sector is reported and reads ``SYNC_POS``, ``SSE``, ``FINAL_FREQ`` and ``FINAL_PHASE``. Each group's instant x[0] is the timing unit's ``base_q`` plus the group's period, which the testbench takes from the unit's ``step_q`` in the placement cycle. Both are read by hierarchical reference.

The testbench stops on a missing file or a line it cannot parse. It checks that ``s_axis_tready_o`` stays high outside reset, that the beats took exactly one cycle each, the output tags and flags, the symbol count against the data length, the group count of each end record, and ``SECTOR_COUNT``, ``LOST_COUNT`` and ``OVERFLOW_COUNT`` at the end.

Results of make jeq-accuracy
----------------------------

Seed 4100. The offsets drawn were +0.026% and -0.119% for ``[16, 32, 16]``, +0.115% and -0.183% for ``[16, 19, 6]``, and +0.064% and -0.150% for ``[16, 14, 5]``. The acquisition figure is the RMS timing error over the last 64 preamble symbols, pooled over the sectors. First sectors start from ``RATIO``, and following sectors carry the frequency term of the sector before.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - [16, 32, 16]
     - [16, 19, 6]
     - [16, 14, 5]
   * - Sync found, first / following
     - every sector
     - 2 of 2 / 4 of 4
     - 2 of 2 / 4 of 4
     - 1 of 2 / 4 of 4
   * - Acquisition RMS, first sectors
     - below 4%
     - 14.9%
     - 34.2%
     - 28.4%
   * - Acquisition RMS, following sectors
     - below 4%
     - 9.1%
     - 16.4%
     - 30.5%
   * - Cycle slips
     - none
     - 0
     - 92 in 3 sectors
     - 68 in 5 sectors
   * - Output SNR
     -
     - 11.38 to 11.57 dB
     - -2.84 to 9.27 dB
     - -2.54 to 8.11 dB
   * - Loss against the double-precision model, worst
     - within 0.3 dB
     - 0.01 dB
     - 0.13 dB (0.05 dB without a slip)
     - 4.66 dB (0.00 dB without a slip)
   * - False marks (data off the written bits without a slip)
     - none
     - 0
     - 0
     - 0

With ``[16, 32, 16]`` the block finds every mark, tracks without a slip and loses at most 0.01 dB against the double-precision model. The tracking RMS timing error is 2.6% pooled. The acquisition target is missed at every point. The two asymmetric targets slip whole symbols, ``[16, 19, 6]`` in one track and ``[16, 14, 5]`` in both, and the model slips in the same sectors. Where a sector slipped, the RTL and the model part after the slip, so the loss there says little about the arithmetic.

Results of make jeq-accuracy-long
---------------------------------

Seed 4100. The acquisition points follow the loop study's (three targets, offsets 0, ±0.1% and ±0.2%), each with eight tracks of three sectors of 1,024 data bits, so a point has 8 first and 16 following sectors where the study had 40 first sectors.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Result
   * - Cycle slips, 40 sectors of 40,960 bits
     - none in 40 sectors
     - 1, in one sector
     - missed
   * - Sync found in those sectors
     - every sector
     - 4 of 4 first, 30 of 36 following
     - missed
   * - Loss against the double-precision model in those sectors, worst
     - within 0.3 dB
     - 0.01 dB (output SNR 11.46 to 11.67 dB without the slipped sector)
     - met
   * - Joint gain, both readers against the better reader alone
     - 1.5 dB
     - 1.72 dB (11.51 dB against 9.79 dB)
     - met
   * - LMS from the reset taps, second sector against the MMSE taps held
     - within 0.5 dB
     - 0.29 dB (11.25 dB against 11.53 dB)
     - met
   * - False marks, all 276 sectors of the run
     - none
     - 1, also found by the double-precision model
     - missed

The four tracks of full sectors were drawn at offsets of +0.026%, -0.119%, +0.115% and -0.183%. Over their 40 sectors the acquisition RMS is 17.9% pooled over the first sectors and 11.4% over the following ones, and the tracking RMS is 3.5% pooled. The slip is in a following sector of the -0.183% track that left acquisition with an RMS error of 31%, and the double-precision model slips there too (output SNR 1.59 dB, model 1.57 dB). Five of the six missed marks lie in sectors whose acquisition error is below 7%, and the double-precision model misses five of the six as well.

Acquisition RMS, pooled, with the sync marks found:

.. list-table::
   :header-rows: 1

   * - Target
     - Offset
     - First sectors
     - Following sectors
     - Slips
   * - [16, 32, 16]
     - 0
     - 4.4%, 8 of 8
     - 10.0%, 16 of 16
     - 0
   * - [16, 32, 16]
     - ±0.1%
     - 10.0%, 8 of 8
     - 10.9%, 16 of 16
     - 0
   * - [16, 32, 16]
     - ±0.2%
     - 23.8%, 7 of 8
     - 11.4%, 16 of 16
     - 9
   * - [16, 19, 6]
     - 0
     - 20.5%, 8 of 8
     - 26.4%, 13 of 16
     - 11
   * - [16, 19, 6]
     - ±0.1%
     - 20.9%, 6 of 8
     - 29.1%, 14 of 16
     - 27
   * - [16, 19, 6]
     - ±0.2%
     - 37.0%, 5 of 8
     - 27.5%, 12 of 16
     - 53
   * - [16, 14, 5]
     - 0
     - 22.5%, 7 of 8
     - 20.0%, 12 of 16
     - 24
   * - [16, 14, 5]
     - ±0.1%
     - 24.3%, 5 of 8
     - 30.3%, 9 of 16
     - 30
   * - [16, 14, 5]
     - ±0.2%
     - 43.4%, 7 of 8
     - 35.1%, 13 of 16
     - 52

No point meets the 4% target. With ``[16, 32, 16]`` the following sectors, which carry the frequency term, do better than the first sectors at ±0.2% and worse at 0 and ±0.1%.

How the runs are made
~~~~~~~~~~~~~~~~~~~~~

For the joint gain, three tracks of four sectors of 40,960 bits share their samples and start from the reset taps at offset 0: both readers, reader 1 alone and reader 2 alone. A reader is used alone by zeroing the other reader's samples, so that the other reader's taps keep their reset value 0. Reader 2 is used alone by moving its samples to reader 1's input, with the truth moved by the skew, because only reader 1 has a held tap. The figure compares the mean output SNR of the sectors 2 and 3 that found their mark, after the LMS has converged. Sector 1 of the joint run and sector 2 of each single-reader run missed the mark, and sector 1 of reader 1 alone found a false one.

For the LMS, one track starts from the reset taps and adapts, and a second track holds the joint MMSE taps (``CTRL.FREEZE``) on the same samples. The first sector of the adapting track missed its mark, so the second sector is the first that gives a figure.

Model used for the comparison
-----------------------------

The measurement's model follows the interface, with the zero-phase start from groups 4 to 7 and the jump before group 28, and carries the frequency term of the last placed group. The RTL's dumps (groups, data symbols, sync position and final frequency) are also compared with the fixed-point model on the same files. They are identical in 8 of 18 sectors of ``make jeq-accuracy`` and 196 of 276 of ``make jeq-accuracy-long``. In the first sectors that differ, the placements agree up to group 135 or later, after the first LMS updates have reached the FIR, and where both deliver data the output symbols part a few groups before the placements do. In one first sector that was traced (target ``[16, 14, 5]``, mark at 278), the FIR outputs agreed up to group 91, and the first difference was in the Viterbi's decisions of groups 72 and 73. A Viterbi written directly from the interface's *Tentative Viterbi* section, run on the same y, gives the RTL's decisions and not the model's, so that difference lies in the model. The model's Viterbi chooses its survivors one symbol at a time, where the interface chooses them a group at a time, and the two can break a tie differently. Ties are rare in double precision, so the loss figures above, which are measured against the double-precision model, are little affected.
