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
     - 7,301
     - 199
     - Sector queue into itself
   * - ``bhr_jeq_timing``
     - 17,112
     - 124
     - Viterbi decisions into the phase detector
   * - ``bhr_jeq_interp`` (two)
     - 23,883
     - 93
     - Interpolator taps into the sum
   * - ``bhr_jeq_fir``
     - 28,675
     - 116
     - Coefficients into the products
   * - ``bhr_jeq_vit``
     - 25,554
     - 121
     - Branch costs into the compare gaps
   * - ``bhr_jeq_lms``
     - 66,081
     - 98
     - APB select into the captured tap writes
   * - ``bhr_jeq_frame``
     - 19,132
     - 125
     - Squares into the pair sums of the SSE
   * - ``bhr_jeq_cfg``
     - 15,907
     - 160
     - APB select into a slot
   * - ``bhr_jeq_csr``
     - 3,074
     - 278
     - APB select into a register
   * - Block
     - 207,025
     - 93
     - Interpolator taps into the sum

The block has 29,575 registers and 28,256 um\ :sup:`2` of cells. The synthesizer's own estimate of the layout meets the clock with 188 ps to spare. The run took 113 s of wall time on two threads, on a machine that other runs shared.


.. list-table:: Units alone, ``make synth TOP=<unit>``
   :header-rows: 1
   :widths: 30 20 20 30

   * - Unit
     - Cells
     - Registers
     - Slack (ps)
   * - ``bhr_jeq_intake``
     - 6,866
     - 2,170
     - 304
   * - ``bhr_jeq_timing``
     - 21,114
     - 2,057
     - 27
   * - ``bhr_jeq_interp``
     - 13,644
     - 610
     - 272
   * - ``bhr_jeq_fir``
     - 34,315
     - 2,773
     - 453
   * - ``bhr_jeq_vit``
     - 31,182
     - 3,780
     - 63
   * - ``bhr_jeq_lms``
     - 63,144
     - 9,095
     - -49
   * - ``bhr_jeq_frame``
     - 20,307
     - 5,190
     - 276
   * - ``bhr_jeq_cfg``
     - 16,610
     - 2,784
     - 85
   * - ``bhr_jeq_csr``
     - 2,610
     - 509
     - 128

Every row of both tables comes from one run of each build on the RTL of this release.

Every unit meets the clock in the block. Alone, every unit but the LMS meets it. A unit alone is built for the full period without the fan-out and slew limits of the block, and sees the port budgets, the driving cell and the load of the constraints on every port, while the block is built for 80% of the period, so the two slacks of a unit differ.

The LMS alone misses the clock by 49.2 ps in the timing report (499 ends), while the synthesizer's own estimate of the layout meets it with 191 ps to spare. Its failing ends fall in two groups:

- ``tap_q`` (314 ends, -49.2 ps): the header from the input port through the sector-start, capture and due compares and the tap update.
- ``u_grad`` (185 ends, -37.8 ps): the error input through the queue head onto ``cfg_slot_o``, whose output load the report puts on the small cell that drives it, and back into the queue.

Before the ring's enables took the reset, the same build missed by 81.9 ps on 1,686 ends, with a third group on the stage-2 error word of the gradient products. The change adds one gate to each enable and touches none of these paths, so the difference comes from how the synthesizer built the rest of the unit.

In the block the header and the error come from registers and ``cfg_slot_o`` carries no port load, and the LMS meets the clock by 98 ps. The timing loop alone has the next smallest margin (27 ps), from the FIR output into the phase detector.

The configuration slots take about 16,000 cells, because each of the four read ports is a 16-to-1 multiplexer of the whole 174-bit configuration. The framing unit's registers are mostly the data queue of 66 beats and the closing queue of 16.
