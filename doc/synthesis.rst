Synthesis
=========

bihamr-DDNP is synthesized whole, with all 32 pattern units in each of its eight BMUs and the register-file macros in place, and timed at the slow corner of ASAP7 against the 600 MHz clock. The run takes about a minute, so you can repeat it after every RTL change that touches a datapath. The commands, libraries and options are described in *Tools*, section *Synthesis*.

Running synthesis
-----------------

Run ``make synth``. The netlist and the reports are written to ``build/synth``, and the make target prints the summary lines of the log and the table of units. The target fails if a source, library or constraint is refused or a listed unit has no instance. It does not fail on negative slack, because its job is to show the long paths.

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Variable
     - Default
     - Meaning
   * - ``SYNTH_THREADS``
     - ``TOOL_THREADS`` (2)
     - Threads of the run
   * - ``SYNTH_EFFORT``
     - ``medium``
     - Effort of the synthesizer (``low``, ``medium``, ``high``, ``max``)
   * - ``SYNTH_GOAL``
     - ``speed``
     - Goal of the synthesizer (``balanced``, ``area``, ``speed``, ``power``). Speed came out about 90 ps better than balanced at the same area
   * - ``SYNTH_PATHS``
     - 5
     - Paths in each report of a unit
   * - ``TOP``, ``SYNTH_PARAMS``
     - ``bhr_ddnp``, none
     - Top module and its parameters as ``NAME=VALUE``
   * - ``SYNTH_UNITS``
     - the units below
     - Units to report, as ``name=module``. Leave it empty when the top is a unit.
   * - ``SYNTH_DIR``
     - ``build/synth``
     - Output folder

A unit is synthesized alone in the same way, for example the BMU at reduced size::

   make synth TOP=bhr_bmu SYNTH_PARAMS=PATTERNS=16 SYNTH_UNITS= SYNTH_DIR=build/synth/bmu16

Libraries and constraints
-------------------------

The cells are the ASAP7 RVT libraries of the slow corner (0.63 V, 100 C), with the cells barred that the platform bars. The register-file macro ``fakeregfile_64x64`` has one library only (218 ps from clock to read data, 50 ps setup on its inputs), which is used at every corner. Every time in the libraries and in the constraints is in picoseconds.

The constraints in ``syn/constraints.sdc`` are the same for synthesis and for layout, and hold for the whole design and for every unit laid out alone.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Constraint
     - Value
     - Reason
   * - Clock ``clk_i``
     - 1667 ps
     - 600 MHz
   * - Input delay, maximum
     - 500 ps (30%)
     - The neighbour launches from a flop and has logic and a wire before our pin. A path through our port keeps 70% of the period inside the block.
   * - Input delay, minimum
     - 83 ps (5%)
     - The neighbour's fastest flop and wire, for hold after clock tree synthesis
   * - Output delay, maximum
     - 500 ps (30%)
     - The neighbour's logic and setup before its capturing flop
   * - Output delay, minimum
     - -83 ps (-5%)
     - The neighbour's hold time and the skew between the two clock trees
   * - False path from ``rst_ni``
     - top only
     - In ``bhr_ddnp`` the port reaches only the clear pins of the reset synchronizer, whose release is asynchronous by design. A unit laid out alone gets the synchronized reset on ``rst_ni``, which is timed there like any other input.

No clock uncertainty is set, so the slack below has no margin for the clock tree or jitter. Before placement only data pins are judged. The reset net is left without buffers for layout, and its recovery times are reported for reference only.

Results
-------

Every figure in this section was measured by ``make synth`` with the default settings (medium effort, speed goal) on the RTL of this release.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Cells
     - 640,680
   * - Registers
     - 107,423
   * - Area
     - 96,306 um\ :sup:`2`, macros included
   * - Macros
     - 16 ``fakeregfile_64x64``: 4 per lane for the alpha buffer, 2 per lane for the sample store, 4 for the coefficient RAM
   * - Worst setup slack, timing report
     - -219.4 ps
   * - Total negative slack, timing report
     - -487,550 ps
   * - Worst setup slack, layout estimate of the synthesizer
     - -73 ps
   * - Run time on 2 threads
     - about 80 s of wall time

The clock is not met. The timing report takes the clock as ideal and estimates each wire from its fan-out, and the synthesizer's own layout estimate is about 150 ps kinder. Both name the same paths.

Two rounds of RTL changes were made against the paths of the first run (worst slack -226.1 ps on 566,769 cells, at the older fixed point with 14-bit metrics). Every coefficient that a BMU pattern unit reads is now selected by the parity a stage before its use, the tap products are split into halves, the error is made positive before it is squared, the cap and the a-priori add are rebalanced over the last two stages, the LLR former's scaling multiply has a stage of its own, the recursion engines step from a chained start in a second ACS so that no start selection sits in the loop, the ingress registers its ring checks a cycle ahead, and the CSR counters register their steps. The ingress, the converter and the coefficient bank now pass with margin. The fixed-point study meanwhile widened the whitened error to five fraction bits and the metrics to 15 bits, which grew the BMU multiplies. What is left is listed below and in the known issues of the README.

Units
~~~~~

A path belongs to the unit in which it ends. Cells and area count every place of the unit together.

.. list-table::
   :header-rows: 1
   :widths: 13 15 7 10 9 9 7 30

   * - Unit
     - Module
     - Places
     - Cells
     - Area (um\ :sup:`2`)
     - Slack (ps)
     - Levels
     - Worst path
   * - Ingress
     - ``bhr_ingress``
     - 1
     - 10,516
     - 2,557
     - +141.2
     - 12
     - ``u_sched/next_pos_q`` to ``u_sched/next_pos_q``
   * - BMU
     - ``bhr_bmu``
     - 8
     - 621,644
     - 87,737
     - +97.4
     - 20
     - ``u_pattern/error_q`` to ``u_pattern/square_sum_q`` (rows of the square)
   * - Lane ACS
     - ``bhr_lane_acs``
     - 8
     - 28,070
     - 4,418
     - -63.2
     - 25
     - ``g_stream[0].u_acs/metric_q`` to ``g_stream[1].u_acs/metric_q`` (chained start)
   * - LLR former
     - ``bhr_lane_llr``
     - 2
     - 17,410
     - 2,851
     - -47.8
     - 24
     - ``u_llr/so_q`` to ``u_llr/ext_low_q``
   * - Merge
     - ``bhr_merge``
     - 1
     - 6,514
     - 926
     - +372.6
     - 10
     - ``u_merge/write_ptr_q`` to ``u_merge/odd_q``
   * - Coefficient converter
     - ``bhr_coef_conv``
     - 1
     - 1,182
     - 174
     - +379.6
     - 15
     - ``u_init/write_q`` to ``u_conv/rounded_q``
   * - CSR
     - ``bhr_csr``
     - 1
     - 687
     - 139
     - -40.1
     - 29
     - ``u_dropped_status_count/count_q`` to itself (32-bit increment)
   * - Lane (whole)
     - ``bhr_lane``
     - 2
     - 585,120
     - 86,238
     - -219.4
     - 35
     - as the BMU
   * - Coefficient bank (whole)
     - ``bhr_coef``
     - 1
     - 31,887
     - 6,162
     - +77.5
     - 17
     - ``u_access/req_q`` to ``dirty_q``

Levels count the cells of the path after the launching register, buffers included. The synthesizer builds most of these sums as chains of full adders. Every BMU product therefore takes two stages, a tree of 3:2 compressors that ends in a carry-save pair and then the carry chain of the pair, as *Branch metric unit*, section *Pipeline* describes. The BMU row was measured by ``make synth`` after that change, which took the BMU from 533,648 cells and -219.4 ps to the figures above. Alone with 16 pattern units (``make synth TOP=bhr_bmu SYNTH_PARAMS=PATTERNS=16 SYNTH_UNITS= SYNTH_DIR=build/synth/bmu16``) it has 39,580 cells and a worst slack of +224.8 ps.

Failing ends
~~~~~~~~~~~~

``violations.rpt`` groups the failing ends by register, and ``violation_paths.rpt`` holds the worst path into each group.

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Register (in every place)
     - Slack (ps)
     - Ends
   * - ``u_acs/metric_q``
     - -63.2
     - 104
   * - ``u_llr/ext_low_q``
     - -47.8
     - 6
   * - ``u_csr/u_dropped_status_count/count_q``
     - -40.1
     - 23

Layout at closure
-----------------

The layout flow is limited to 40,000 cells a block, so the whole design (640,680 cells) and a whole lane (292,560 cells) cannot be laid out in one piece. At closure every unit is laid out by itself, from the same RTL, with one layout configuration (``syn/config.mk``) and the constraints above. The top module and its parameters are given on the command line, for example ``make pnr UNIT=bhr_bmu PARAMS=PATTERNS=16``, and the netlist comes from ``make synth`` with the same top and parameters.

.. list-table::
   :header-rows: 1
   :widths: 22 18 15 45

   * - Module
     - Size
     - Cells
     - Notes
   * - ``bhr_ingress``
     - whole
     - 10,516
     - Holds the two sample stores (4 macros)
   * - ``bhr_bmu``
     - ``PATTERNS=16``
     - 39,580
     - Measured by ``make synth TOP=bhr_bmu SYNTH_PARAMS=PATTERNS=16 SYNTH_UNITS=``. A full BMU is about 77,700 cells.
   * - ``bhr_lane_acs``
     - whole
     - about 3,500
     - Laid out four times, forward and backward, each plain and chained
   * - ``bhr_lane_llr``
     - whole
     - 8,705
     -
   * - ``bhr_merge``
     - whole
     - 6,514
     -
   * - ``bhr_coef``
     - whole
     - 31,887
     - With the converter and the coefficient RAM (4 macros). Synthesized alone (``make synth TOP=bhr_coef SYNTH_UNITS=``) it comes to 36,729 cells, because no logic is shared with its neighbours.
   * - ``bhr_csr``
     - whole
     - 687
     -

Note these limits of the plan:

- A BMU with 16 pattern units drives its parity and snapshot nets into half the loads of the full unit. Its pattern units are identical, so the layout shows every path of one pattern unit, but the fan-out of these nets must be judged from ``make synth``.
- The lane's own logic (step control and the alpha buffer with its four macros) is not laid out. A lane with fewer pattern units would feed constant branch costs into its ACS units, which would then be built far smaller than the real ones, so it is no substitute.
- Paths between units are checked only in ``make synth`` and through the port budgets of the constraints. A unit laid out alone gives 30% of the period to each side of every port, which is stricter than most internal ports need.

Each layout is run at the slow and fast corners of the platform (``CORNERS = WC BC``). The configuration takes the design name, the parameters and the netlist from the command line, and keeps to the variables of the OpenROAD flow.
