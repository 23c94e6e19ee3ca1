Synthesis
=========

bihamr-DDNP is synthesized whole, with all 32 pattern units in each of its eight BMUs and the register-file macros in place, and timed at the slow corner of ASAP7 against the 600 MHz clock. Every unit keeps the ports of its source, and paths between the units are timed with the rest. The run takes about 45 minutes of wall time on a busy machine (645 s of CPU time on 4 threads), so run it in the background. The commands, libraries and options are described in *Tools*, section *Synthesis*.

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

The runs behind these choices, all of ``make synth`` on the RTL of this release with the settings named in *Tools*, section *Synthesis*, are:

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
     - 876,619
   * - Registers
     - 149,940
   * - Area
     - 128,764 um\ :sup:`2`, macros included
   * - Macros
     - 16 ``fakeregfile_64x64``: 4 per lane for the alpha buffer, 2 per lane for the sample store, 4 for the coefficient RAM
   * - Worst setup slack, timing report
     - -71.9 ps
   * - Total negative slack, timing report
     - -17,638 ps
   * - Worst setup slack, layout estimate of the synthesizer
     - -36 ps
   * - Run time
     - 46 minutes of wall time and 645 s of CPU time on 4 threads, on a machine shared with other heavy jobs

The clock is not met in the timing report. Against the build with every module optimized across its borders (-180.2 ps, 844,240 cells), the worst slack is 108 ps better for 2.7% more area. ``design_rules.rpt`` judges the nets against the fan-out and slew limits and counts 4,916 nets over the fan-out limit and 12,858 over the slew limit, the unbuffered reset net the worst of both. Which of these nets lie on timed paths was not examined.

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
     - 11,831
     - 2,702
     - +146.4
     - 21
     - ``u_sched/store_done_q`` to ``u_intake/free_q``
   * - Lane (whole)
     - ``bhr_lane``
     - 2
     - 698,768
     - 100,677
     - +53.5
     - 22
     - as the pattern unit
   * - BMU
     - ``bhr_bmu``
     - 8
     - 640,576
     - 90,047
     - +53.5
     - 22
     - as the pattern unit
   * - Pattern unit
     - ``bhr_bmu_pattern``
     - 256
     - 632,648
     - 89,044
     - +53.5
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
     - 44,974
     - 6,460
     - +163.2
     - 24
     - ``u_order_fifo/read_ptr_q`` to ``main_q``
   * - Adaptation pipeline
     - ``bhr_rls``
     - 1
     - 60,496
     - 9,109
     - -71.9
     - 30
     - as the RLS arithmetic
   * - RLS arithmetic
     - ``bhr_rls_math``
     - 1
     - 57,614
     - 8,670
     - -71.9
     - 30
     - ``u_ride_out/data_q`` (K) to ``u_pupdate/g_next[2].u_add/carry_q``
   * - Coefficient bank (whole)
     - ``bhr_coef``
     - 1
     - 41,889
     - 6,909
     - +310.6
     - 15
     - ``s_axis_tvalid_i`` to ``u_live/live_q``
   * - Coefficient converter
     - ``bhr_coef_conv``
     - 1
     - 1,383
     - 191
     - +374.0
     - 24
     - ``u_init/write_q`` to ``u_conv/rounded_q``
   * - Register block
     - ``bhr_csr``
     - 1
     - 17,717
     - 2,839
     - -65.7
     - 29
     - ``u_stats/pattern_event_q`` to ``u_stats/pattern_count_q`` (shared per-pattern counter add)

The units that fail in the whole design meet the clock with a wide margin when they are synthesized alone, as the table below shows. The timing report estimates each wire from the area of the design it times, so the same gates are slower in the whole design than in a unit alone, and a unit alone is also built without the long wires of the whole die. The register block was run again alone on this release. The other figures are from earlier runs of the same builds, which the settings of the whole design do not touch, and were not repeated.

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

``violations.rpt`` groups the failing ends by register, and ``violation_paths.rpt`` holds the worst path into each group. Every failing end is in the RLS arithmetic or in the register block. The recursion engines, the LLR former and the denominator and gain of the RLS arithmetic, which failed in the build across borders, now meet the clock.

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Register
     - Slack (ps)
     - Ends
   * - ``u_rls/u_math/u_pupdate/g_next[*].u_add/carry_q``
     - -71.9
     - 3
   * - ``u_csr/u_stats/pattern_count_q``
     - -65.7
     - 588
   * - ``u_rls/u_math/u_pupdate/g_next[*].u_add`` result segments
     - -61.3
     - 10
   * - ``u_rls/u_math/g_mean[*].u_add/carry_q``
     - -48.4
     - 1
   * - ``u_rls/u_math/g_mean[*].u_add`` result segments
     - -44.1
     - 3

The P update and the mean update fail in the same way. Their path starts at K as it travels with the update, shifts the operand by K, adds the rounding constant 2^(K-1) in a 3:2 row and ends in the first segment of the adder. The per-pattern counter reads one of 64 counts, adds one and writes the result back to all 64 counters in one cycle. No RTL was changed for these paths in this release, and none of the following fixes has been made or measured:

- Carry K decoded with the update, as the one-hot shift and the rounding constant, so that both come from registers.
- Read the per-pattern count one cycle ahead, while its event is one stage short of the counter, taking the count that the write of that cycle leaves. The count then reaches its register in the same cycle as now, so the counter timing of the *Interface specification*, section *Statistics*, does not change.

Layout at closure
-----------------

The layout flow takes at most 40,000 cells a block, so neither the whole design nor a whole lane is laid out in one piece. Each unit is synthesized alone from the RTL of the release and laid out from that netlist with one layout configuration (``syn/config.mk``) and the constraints above, at the slow and the fast corner of ASAP7. The flow is the stock OpenROAD flow of ``FLOW_HOME`` on the ``asap7`` platform, and it runs no synthesis of its own. The tools and their command lines are described in *Tools*.

Running a layout
~~~~~~~~~~~~~~~~

You lay out one unit by naming its module and its parameters, for example::

   make pnr UNIT=bhr_lane_acs PARAMS='BACKWARD=1 CHAINED=1'

``make pnr`` without a unit lays out every unit of ``PNR_LIST`` in turn, goes on past a failure, and fails at the end if any layout failed. For each unit the target

#. runs ``make synth TOP=UNIT SYNTH_PARAMS=PARAMS SYNTH_UNITS=`` into the unit's folder, and refuses a netlist of more than 40,000 cells,
#. hands the netlist and ``syn/constraints.sdc`` to the flow as its synthesis results and runs it from floorplan to final report (4 to 7 minutes for 6,000 to 20,000 cells and 11 minutes for 40,000 on 3 cores of an idle machine, several times as long on a loaded one),
#. runs ``syn/check_layout.py`` on the reports.

The check fails when a report or a line of it is missing or cannot be read, when a net is left unrouted, when the router or the final design rule check reports a violation, or when the worst setup or hold slack is negative at either corner. The target also fails when a step of the flow fails.

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Variable
     - Default
     - Meaning
   * - ``UNIT``, ``PARAMS``
     - none
     - Top module of the layout and its parameters as ``NAME=VALUE``
   * - ``PNR_LIST``
     - the units below
     - Units that ``make pnr`` lays out, each as ``module`` or ``module:NAME=VALUE,NAME=VALUE``
   * - ``PNR_CORES``
     - 3
     - Threads of each step of the flow

Output folders
~~~~~~~~~~~~~~

Every layout has a folder of its own, ``build/pnr/TAG``, which is cleared when the layout starts. The tag is the module name, followed for each parameter by a hyphen and the parameter with its equals sign dropped (``bhr_bmu-PATTERNS16``, ``bhr_lane_acs-BACKWARD1-CHAINED1``). Below it, ``M`` stands for the module name.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - File in ``build/pnr/TAG``
     - Contents
   * - ``synth/M.v``, ``synth/*.rpt``
     - Netlist and reports of synthesis
   * - ``results/asap7/M/base/6_final.v``
     - Routed netlist with top module ``M``, without fill, tap and decap cells. The register-file macros stay instances.
   * - ``results/asap7/M/base/6_final.def``, ``6_final.odb``, ``6_final.spef``, ``6_final.gds``
     - Routed layout, extracted parasitics and GDS
   * - ``reports/asap7/M/base/6_layout_summary.rpt``
     - Cells, macros, area, routed nets, design rule violations, worst setup and hold slack at each corner
   * - ``reports/asap7/M/base/5_route_drc.rpt``, ``6_drc.rpt``
     - Violations left by the router, and those of the design rule check of the final layout
   * - ``logs/asap7/M/base/``
     - Logs of the steps of the flow
   * - ``synth.log``, ``flow.log``, ``layout.txt``
     - Output of synthesis and of the flow, and the result line of the check

Settings
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Setting
     - Value
     - Reason
   * - ``CORNERS``
     - ``WC BC``
     - The slow corner (SS, 0.63 V, 100 C) for setup and the fast one (FF, 0.77 V, 25 C) for hold. Every step repairs and times both.
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - ``fakeregfile_64x64``
     - The register-file macro. Its one library is used at both corners, and ``GDS_ALLOW_EMPTY`` lets the GDS go without its layout.
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY``
     - 45%, 0.60
     - Room for the buffers of the reset and clock trees and of hold repair
   * - ``MACRO_PLACE_HALO``
     - 2 um
     - Keeps the cells beside a macro close to its pins
   * - ``PLACE_PINS_ARGS``
     - every track
     - The BMU has about 5,600 pins, more than a die of its size holds at every second track
   * - ``HOLD_SLACK_MARGIN``
     - 5 ps
     - Hold is repaired a little past zero, because the layout is timed again after extraction

The reset of a unit laid out alone arrives on ``rst_ni`` from the synchronizer of the top and is timed as an input. Its net gets buffers in layout like any other, and its recovery and removal checks count in the slack below.

Layouts in parts
~~~~~~~~~~~~~~~~

The RLS arithmetic (``bhr_rls_math``) comes to 72,767 cells alone, so the adaptation pipeline is laid out in parts. Its gain (``bhr_rls_gain``) and P update (``bhr_rls_pupdate``) are laid out alone with their default parameters, which are those of their instances. A part routes on M2 to M5 only and gets a supply ring and pins on M5 (the platform's grid for a block), and after its layout the flow writes its abstract: a LEF view and a timing model at each corner. ``bhr_rls`` is then synthesized with the two parts as black boxes (``SYNTH_BLACKBOXES``) and laid out with their abstracts placed as macros, under the platform's grid for a layout with blocks, which straps over them on M6. ``make pnr UNIT=bhr_rls`` refuses to start until both parts have passed. The parts of each unit are listed in the Makefile as ``PNR_PARTS_UNIT``.

Synthesis writes the parameters of a black box on its instances, which the flow cannot read, so they are dropped from the netlist that the flow takes. Their values are the defaults with which the parts are laid out. The routed netlist of ``bhr_rls`` holds the parts as instances without a body. Paths through a part are timed from its timing model, which is taken from its routed layout.

Layouts
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 14 9 9 8 7 7 7 7 5 11

   * - Unit
     - Parameters
     - Cells, synthesis
     - Cells, layout
     - Area (um\ :sup:`2`)
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - DRC
     - Measured by
   * - ``bhr_csr``
     - default
     - 18,136
     - 20,533
     - 3,084
     - +299.5
     - +41.0
     - +492.6
     - +13.4
     - 0
     - ``make pnr UNIT=bhr_csr``
   * - ``bhr_lane_acs``
     - default
     - 6,193
     - 7,731
     - 918
     - +498.5
     - +17.3
     - +579.8
     - +28.9
     - 0
     - ``make pnr UNIT=bhr_lane_acs``
   * - ``bhr_lane_acs``
     - ``CHAINED=1``
     - 8,429
     - 10,107
     - 1,159
     - +424.7
     - +14.4
     - +543.4
     - +27.8
     - 0
     - ``make pnr UNIT=bhr_lane_acs PARAMS=CHAINED=1``
   * - ``bhr_lane_acs``
     - ``BACKWARD=1``
     - 5,957
     - 7,547
     - 901
     - +487.8
     - +16.8
     - +574.3
     - +29.1
     - 0
     - ``make pnr UNIT=bhr_lane_acs PARAMS=BACKWARD=1``
   * - ``bhr_lane_acs``
     - ``BACKWARD=1 CHAINED=1``
     - 8,475
     - 10,295
     - 1,173
     - +411.5
     - +16.3
     - +539.3
     - +31.3
     - 0
     - ``make pnr UNIT=bhr_lane_acs PARAMS='BACKWARD=1 CHAINED=1'``
   * - ``bhr_lane_llr``
     - default
     - 14,278
     - 18,014
     - 2,371
     - +901.0
     - +47.1
     - +1024.4
     - +20.4
     - 0
     - ``make pnr UNIT=bhr_lane_llr``
   * - ``bhr_ingress``
     - default
     - 12,168
     - 13,575 and 4 macros
     - 2,882
     - +559.9
     - +50.3
     - +613.0
     - +12.2
     - 0
     - ``make pnr UNIT=bhr_ingress``
   * - ``bhr_bmu``
     - ``PATTERNS=16``
     - 39,580
     - 47,017
     - 6,218
     - +359.1
     - +43.3
     - +795.4
     - +19.1
     - 0
     - ``make pnr UNIT=bhr_bmu PARAMS=PATTERNS=16``
   * - ``bhr_coef``
     - default
     - 39,557
     - 51,503 and 4 macros
     - 7,731
     - +234.0
     - +42.2
     - +462.5
     - +18.8
     - 0
     - ``make pnr UNIT=bhr_coef``
   * - ``bhr_rls_gain``
     - default
     - 19,866
     - 20,258
     - 2,522
     - +491.8
     - +42.0
     - +836.4
     - +19.8
     - 0
     - ``make pnr UNIT=bhr_rls_gain``
   * - ``bhr_rls_pupdate``
     - default
     - 20,235
     - 20,658
     - 2,568
     - +468.1
     - +51.8
     - +837.7
     - +21.7
     - 0
     - ``make pnr UNIT=bhr_rls_pupdate``
   * - ``bhr_rls``
     - default
     - 36,871
     - 45,955 and 2 macros
     - 18,938
     - +196.3
     - +43.4
     - +442.5
     - +17.4
     - 0
     - ``make pnr UNIT=bhr_rls``
   * - ``bhr_rls_cand``
     - default
     - 1,375
     - 1,737
     - 241
     - +948.2
     - +25.8
     - +1058.6
     - +9.4
     - 0
     - ``make pnr UNIT=bhr_rls_cand``
   * - ``bhr_rls_issue``
     - default
     - 2,010
     - 2,554
     - 316
     - +313.7
     - +24.4
     - +493.3
     - +12.9
     - 0
     - ``make pnr UNIT=bhr_rls_issue``

Every layout in the table passed the check, at both corners. ``make pnr`` over the whole list was not run as one command: each unit was laid out by its own ``make pnr UNIT=...``, two at a time, on a machine shared with other jobs. ``bhr_rls_cand`` and ``bhr_rls_issue`` are inside the layout of ``bhr_rls`` and were also laid out alone, but they are not in ``PNR_LIST``.

Cells, area and slack are those of the routed layout after extraction, without fill, tap and decap cells. Area counts the macros, and for ``bhr_rls`` the whole die of each part (about 6,200 um\ :sup:`2` each). DRC is the number of violations of the router and of the final check together. Slew, capacitance and fan-out limits are reported in ``6_finish.rpt``, with no violation in any layout of the table, but ``make pnr`` does not check them.

Parts of the design that are not laid out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every module of ``rtl/bhr_ddnp.f`` is inside one of the layouts above, except the following.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Reason
   * - ``bhr_ddnp``
     - The whole design is far past the limit (see Results above).
   * - ``bhr_rst_sync``
     - Two flops, instantiated only in ``bhr_ddnp``
   * - ``bhr_lane``
     - The lane's own logic (step control, and the alpha buffer with its four macros) could only be laid out around its BMUs, recursion engines and LLR former as macros. A full BMU (about 77,700 cells) is past the limit and has no layout of its own to place, and a lane with reduced BMUs would feed constant branch costs into its engines, which would then be built far smaller than the real ones.
   * - ``bhr_merge``, ``bhr_merge_fifo``
     - The merge comes to 44,050 cells alone (``make synth TOP=bhr_merge SYNTH_UNITS=``, see the table of units above). Its window buffers are registers of the module itself and no parameter sets their number, so it cannot be laid out in parts without an RTL change.

Note these limits of the layouts:

- A BMU with 16 pattern units drives its parity and snapshot nets into half the loads of the full unit. Its pattern units are identical, so the layout shows every path of one pattern unit, but the fan-out of these nets must be judged from ``make synth``.
- Paths between units are checked only in ``make synth`` and through the port budgets of the constraints. A unit laid out alone gives 30% of the period to each side of every port, which is stricter than most internal ports need.
- No clock uncertainty is set, so setup and hold slack have no margin for jitter.
