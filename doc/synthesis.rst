Synthesis
=========

bihamr-DDNP is synthesized whole, with all 32 pattern units in each of its eight BMUs and the register-file macros in place, and timed at the slow corner of ASAP7 against the 600 MHz clock. Every unit keeps the ports of its source, and paths between the units are timed with the rest. The run takes from about 3 minutes of wall time on a quiet machine to about 45 minutes on a busy one (210 s to 645 s of CPU time), so run it in the background. The commands, libraries and options are described in *Tools*, section *Synthesis*.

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
     - Goal of the synthesizer (``balanced``, ``area``, ``speed``, ``power``)
   * - ``SYNTH_PATHS``
     - 5
     - Paths in each report of a unit
   * - ``TOP``, ``SYNTH_PARAMS``
     - ``bhr_ddnp``, none
     - Top module and its parameters as ``NAME=VALUE``
   * - ``SYNTH_UNITS``
     - the units below
     - Units to report, as ``name=module``. Each of them keeps its ports. Leave it empty when the top is a unit.
   * - ``SYNTH_DIR``
     - ``build/synth``
     - Output folder

A unit is synthesized alone in the same way, for example the BMU at reduced size::

   make synth TOP=bhr_bmu SYNTH_PARAMS=PATTERNS=16 SYNTH_UNITS= SYNTH_DIR=build/synth/bmu16

A unit synthesized alone is built whole, as it always was, so its netlist for layout does not change with the settings of the whole design below.

How the whole design is built
-----------------------------

Every module named in ``SYNTH_UNITS`` keeps the ports of its source: the ingress, the lane, the BMU and its pattern unit, the recursion engine, the LLR former, the merge, the adaptation pipeline and its arithmetic, the coefficient bank and its converter, and the register block. Modules below a unit are flattened into it. Each place of a unit is built where it stands, with the timing of the whole design, and places that come out unlike are written as variants of the module. Logic never crosses a kept port and no register is moved across one, so every unit module in the netlist has the ports of its source and can be given to the equivalence checker as it stands, and the whole netlist stays a plain netlist of cells and macros for a simulation with the cell models. Neither the equivalence check nor a simulation of this netlist has been run yet.

The timing report and the synthesizer judge a path differently. The report takes the clock as ideal, estimates every wire from the area of the whole design and adds no buffers. The synthesizer builds for its own estimate of the layout, which leaves large fan-out trees to layout. Built for the full period by its own estimate, the design missed the clock in the report by 157 ps (180 ps with every module optimized across its borders), while that estimate came within 5 ps of the clock. The misses were nearly all nets of high fan-out left without buffers. The whole design is therefore built for 80% of the period by the synthesizer's estimate, with a fan-out limit of 16 and a slew limit of 150 ps on every net, so that the netlist carries its own buffer trees. These limits are settings of synthesis only and are not in the constraints that layout reads. The clock, the port delays and the exceptions are unchanged, and every report times against the period of the constraints.

The runs behind these choices, all of ``make synth`` with the settings named in *Tools*, section *Synthesis*, were made on the RTL before the P update, the mean update and the per-pattern counters were retimed (see `Failing ends`_). They are:

.. list-table::
   :header-rows: 1
   :widths: 52 16 16 16

   * - Build
     - Worst slack (ps)
     - Total negative slack (ps)
     - Area (um\ :sup:`2`)
   * - Every module optimized across its borders, as before
     - -180.2
     - -96,228
     - 125,369
   * - Units kept, each module built once for the worst of its places
     - -389.3
     - -251,326
     - 125,994
   * - Units kept, each place built where it stands
     - -157.0
     - -104,584
     - 126,708
   * - The same, aimed at 85% of the period
     - -99.4
     - -5,212
     - 127,327
   * - The same, aimed at 85% with the fan-out and slew limits
     - -87.2
     - -2,307
     - 129,098
   * - The same, aimed at 90% with the fan-out and slew limits
     - -91.0
     - -1,826
     - 129,221
   * - The same, aimed at 80% with the fan-out and slew limits (the default)
     - -71.9
     - -17,638
     - 128,764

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

Every figure in this section was measured by ``make synth`` with the default settings (medium effort, speed goal, units kept and built in place, 80% of the period, fan-out and slew limits) on the RTL of this release.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Cells
     - 875,583
   * - Registers
     - 150,057
   * - Area
     - 128,678 um\ :sup:`2`, macros included
   * - Macros
     - 16 ``fakeregfile_64x64``: 4 per lane for the alpha buffer, 2 per lane for the sample store, 4 for the coefficient RAM
   * - Worst setup slack, timing report
     - +11.2 ps
   * - Total negative slack, timing report
     - 0 ps
   * - Worst setup slack, layout estimate of the synthesizer
     - +78 ps
   * - Run time
     - 163 s of wall time and 210 s of CPU time on 6 threads, on a lightly loaded machine

The clock is met in the timing report, with 11.2 ps to spare. Against the build with every module optimized across its borders (-180.2 ps, 844,240 cells), the area is 2.6% larger. ``design_rules.rpt`` judges the nets against the fan-out and slew limits and counts 4,808 nets over the fan-out limit and 12,859 over the slew limit, the unbuffered reset net the worst of both. Which of these nets lie on timed paths was not examined.

The margin is small, and the slack of a path can move by about 100 ps between builds of nearly the same RTL. Between two builds that differed only in the P update, the gain's denominator (``u_gain/u_recip/denominator_q``) went from +43.6 ps to -67.2 ps. You should therefore run ``make synth`` again after any change to the RLS arithmetic.

Units
~~~~~

A path belongs to every unit that holds its end, so the BMU's ends count for the lane too. Cells and area count every place of the unit together. Levels count the cells of the path after the launching register, buffers included.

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
     - 11,885
     - 2,705
     - +197.5
     - 22
     - ``u_sched/store_done_q`` to ``u_intake/free_q``
   * - Lane (whole)
     - ``bhr_lane``
     - 2
     - 698,768
     - 100,677
     - +53.6
     - 22
     - as the pattern unit
   * - BMU
     - ``bhr_bmu``
     - 8
     - 640,576
     - 90,047
     - +53.6
     - 22
     - as the pattern unit
   * - Pattern unit
     - ``bhr_bmu_pattern``
     - 256
     - 632,648
     - 89,044
     - +53.6
     - 22
     - ``u_pattern/error_q`` to ``u_pattern/square_sum_q``
   * - Recursion engines
     - ``bhr_lane_acs``
     - 8
     - 35,784
     - 5,132
     - +66.7
     - 24
     - ``u_acs/metric_q`` to ``u_acs/metric_q`` (BA, the ACS loop)
   * - LLR former
     - ``bhr_lane_llr``
     - 2
     - 18,590
     - 3,097
     - +88.0
     - 24
     - ``u_llr/min_zero_q`` to ``u_llr/ext_q``
   * - Merge
     - ``bhr_merge``
     - 1
     - 44,898
     - 6,465
     - +264.7
     - 18
     - ``u_order_fifo/read_ptr_q`` to ``main_q``
   * - Adaptation pipeline
     - ``bhr_rls``
     - 1
     - 59,248
     - 9,005
     - +11.2
     - 35
     - as the RLS arithmetic
   * - RLS arithmetic
     - ``bhr_rls_math``
     - 1
     - 56,382
     - 8,567
     - +11.2
     - 35
     - second segment of ``g_tap[0].u_add`` (tap update)
   * - Coefficient bank (whole)
     - ``bhr_coef``
     - 1
     - 41,906
     - 6,913
     - +291.3
     - 13
     - ``s_axis_tvalid_i`` to ``u_live/live_q``
   * - Coefficient converter
     - ``bhr_coef_conv``
     - 1
     - 1,373
     - 192
     - +302.9
     - 24
     - ``u_init/write_q`` to ``u_conv/rounded_q``
   * - Register block
     - ``bhr_csr``
     - 1
     - 17,940
     - 2,844
     - +44.6
     - 26
     - ``u_stats/pattern_selected_q`` to ``u_stats/pattern_count_q`` (per-pattern counter add)

Every unit meets the clock in the whole design. A unit synthesized alone meets it with a much wider margin, as the table below shows. The timing report estimates each wire from the area of the design it times, so the same gates are slower in the whole design than in a unit alone, and a unit alone is also built without the long wires of the whole die. The figures below are from earlier runs of the same builds, on the RTL before the retiming of the P update, the mean update and the per-pattern counters, and were not repeated.

.. list-table::
   :header-rows: 1
   :widths: 50 14 18

   * - Run
     - Cells
     - Worst setup slack, timing report (ps)
   * - ``make synth TOP=bhr_lane_acs SYNTH_UNITS=`` (forward, plain)
     - 6,193
     - +573.0
   * - The same with ``SYNTH_PARAMS=CHAINED=1`` (forward, chained)
     - 8,429
     - +491.1
   * - The same with ``SYNTH_PARAMS='BACKWARD=1 CHAINED=1'`` (backward, chained)
     - 8,475
     - +498.1
   * - ``make synth TOP=bhr_lane_llr SYNTH_UNITS=``
     - 14,278
     - +1071.5
   * - ``make synth TOP=bhr_merge SYNTH_UNITS=``
     - 44,050
     - +594.1
   * - ``make synth TOP=bhr_rls_math SYNTH_UNITS=``
     - 72,767
     - +655
   * - ``make synth TOP=bhr_csr SYNTH_UNITS=``
     - 18,136
     - +300.0
   * - ``make synth TOP=bhr_coef SYNTH_UNITS=``
     - 39,557
     - +536
   * - ``make synth TOP=bhr_bmu SYNTH_PARAMS=PATTERNS=16 SYNTH_UNITS=``
     - 39,580
     - +224.8

The worst slack of a unit alone is on a path through its ports, which carry 30% of the period each.

Failing ends
~~~~~~~~~~~~

``violations.rpt`` groups the failing ends by register, and ``violation_paths.rpt`` holds the worst path into each group. Both are empty in this build. The ends that failed in the build before the retiming now meet the clock:

.. list-table::
   :header-rows: 1
   :widths: 50 16 16 18

   * - Register
     - Slack before (ps)
     - Slack now (ps)
     - Ends before
   * - ``u_rls/u_math/u_pupdate/g_next[*].u_add/carry_q``
     - -71.9
     - above +131
     - 3
   * - ``u_csr/u_stats/pattern_count_q``
     - -65.7
     - +44.6
     - 588
   * - ``u_rls/u_math/u_pupdate/g_next[*].u_add`` result segments
     - -61.3
     - +12.1
     - 10
   * - ``u_rls/u_math/g_mean[*].u_add/carry_q``
     - -48.4
     - above +131
     - 1
   * - ``u_rls/u_math/g_mean[*].u_add`` result segments
     - -44.1
     - above +131
     - 3

A slack given as above +131 ps means that the end is not among the 1,000 worst ends of ``endpoints.rpt``. The P update and the mean update failed in the same way. Their path started at K as it travelled with the update, shifted the operand by K, added the rounding constant 2^(K-1) in a 3:2 row and ended in the first segment of the adder. The per-pattern counter read one of 64 counts, added one and wrote the result back to all 64 counters in one cycle. No cycle count changed at any port in the fixes below:

- The mean update shifts the source means by K and forms 2^(K-1) in stage 1, as the inputs are registered, so its tree starts from registers.
- The P update decodes K one-hot a stage early and takes its second step as A1 + (A1 >>> K) + A1[K-1], which equals (A1 (2^K + 1) + 2^(K-1)) >>> K. The sum has no fraction bits and no shift by K follows the add. Its rows are placed eight bits up in the adder, so that the segment behind the select is the shorter one (the first segment and the carry now have more than 131 ps of slack, the second segment 12.1 ps).
- The per-pattern counter reads its count a cycle ahead, from the event one stage short of the counters, and takes the value that the write or clear of that cycle leaves when both events name the same counter. The count reaches its register in the same cycle as before, so the counter timing of the *Interface specification*, section *Statistics*, does not change.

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
     - 6,193 plain, 8,429 chained
     - Laid out four times, forward and backward, each plain and chained. Measured forward by ``make synth TOP=bhr_lane_acs SYNTH_UNITS=``, with ``SYNTH_PARAMS=CHAINED=1`` for the chained engine.
   * - ``bhr_lane_llr``
     - whole
     - 14,278
     - Measured by ``make synth TOP=bhr_lane_llr SYNTH_UNITS=``
   * - ``bhr_merge``
     - whole
     - 44,050
     - Measured by ``make synth TOP=bhr_merge SYNTH_UNITS=``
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
