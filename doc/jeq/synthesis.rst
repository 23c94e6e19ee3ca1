Equalizer synthesis
===================

The equalizer is synthesized whole and timed at the slow corner of ASAP7 against its 640 MHz clock (1,562 ps), with the constraints of ``syn/jeq_constraints.sdc``. These are the port budgets, port drivers and loads of the detector's constraints at the new period, and a clock uncertainty of 25 ps for setup and 10 ps for hold that holds back the jitter of the divided sample clock and the skew left by the clock tree, since the clock is ideal until the tree is built. The commands, libraries and options are those of the detector, described in *Synthesis* and in *Tools*, section *Synthesis*.

Running synthesis
-----------------

Run ``make synth TOP=bhr_jeq``. A ``TOP`` of ``bhr_jeq`` or of any ``bhr_jeq_*`` module selects the equalizer's file list ``rtl/bhr_jeq.f`` and its constraints. For the whole block every unit below keeps the ports of its source and is reported in the table of units, and the block is built for 80% of the period with the fan-out and slew limits of the detector's whole build. A unit given as ``TOP`` is built whole, for example::

   make synth TOP=bhr_jeq_frame SYNTH_DIR=build/synth/bhr_jeq_frame

The whole block takes about 3 minutes of wall time on two threads, and each unit alone under a minute.

Results
-------

The figures below come from one run of each build on the RTL of this release. Slack is the worst setup slack of the timing report, and the cell count includes the registers.

.. list-table:: Whole block, ``make synth TOP=bhr_jeq``
   :header-rows: 1
   :widths: 24 14 14 48

   * - Unit
     - Cells
     - Slack (ps)
     - Worst path
   * - ``bhr_jeq_intake``
     - 7,307
     - 265
     - Sector queue entry into the next entry
   * - ``bhr_jeq_timing``
     - 17,258
     - 113
     - Loop state into the phase detector
   * - ``bhr_jeq_interp`` (two)
     - 23,955
     - 132
     - Interpolator taps into the sum
   * - ``bhr_jeq_fir``
     - 28,344
     - 126
     - Products into the 8-bit output
   * - ``bhr_jeq_vit``
     - 25,666
     - 144
     - FIR record into the symbol costs
   * - ``bhr_jeq_lms``
     - 65,270
     - 102
     - Errors into the gradient sums
   * - ``bhr_jeq_frame``
     - 18,830
     - 174
     - Squares into the pair sums of the SSE
   * - ``bhr_jeq_cfg``
     - 15,788
     - 371
     - First beat into a slot
   * - ``bhr_jeq_csr``
     - 2,886
     - 412
     - First beat into a counter
   * - Block
     - 205,563
     - 102
     - Errors into the LMS gradient sums

The block has 29,493 registers. The synthesizer's own estimate of the layout meets the clock with 192 ps to spare.


.. list-table:: Units alone, ``make synth TOP=<unit>``
   :header-rows: 1
   :widths: 30 20 20 30

   * - Unit
     - Cells
     - Registers
     - Slack (ps)
   * - ``bhr_jeq_intake``
     - 7,070
     - 2,170
     - 374
   * - ``bhr_jeq_timing``
     - 18,750
     - 2,057
     - 62
   * - ``bhr_jeq_interp``
     - 14,316
     - 610
     - 305
   * - ``bhr_jeq_fir``
     - 34,306
     - 2,773
     - 429
   * - ``bhr_jeq_vit``
     - 30,681
     - 3,780
     - 142
   * - ``bhr_jeq_lms``
     - 65,754
     - 9,095
     - 74
   * - ``bhr_jeq_frame``
     - 20,097
     - 5,108
     - 438
   * - ``bhr_jeq_cfg``
     - 16,614
     - 2,784
     - 322
   * - ``bhr_jeq_csr``
     - 2,763
     - 509
     - 298

Each unit alone was synthesized after its last change that affected timing, so the rows come from several runs and not from one RTL. The whole block above is one run on the RTL of this release.

Every unit meets the clock, alone and in the block. A unit alone is built for the full period and sees the port budgets on every port, while the block is built for 80% of the period, so the two slacks of a unit differ. The timing loop and the LMS have the least margin alone, with the NCO's advance and the gradient sums as their longest paths.

The configuration slots take about 16,000 cells, because each of the four read ports is a 16-to-1 multiplexer of the whole 174-bit configuration. The framing unit's registers are mostly the data queue of 66 beats and the closing queue of 16.
