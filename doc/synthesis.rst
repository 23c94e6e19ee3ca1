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

The runs behind these choices, all of ``make synth`` with the settings named in *Tools*, section *Synthesis*, were made on the RTL before the P update, the mean update and the per-pattern counters were retimed (see `Failing ends`_), and without the clock uncertainty. They are:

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
   * - Clock uncertainty, setup
     - 25 ps
     - Jitter of the clock, and skew that neither the ideal clock of synthesis nor the clock tree of layout accounts for
   * - Clock uncertainty, hold
     - 10 ps
     - The same for hold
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
   * - Driving cell of every input but ``clk_i``
     - ``BUFx2_ASAP7_75t_R``, pin ``Y``
     - The port buffer that layout places at a neighbour's output. The cell is named without its library, so that it resolves at both corners and in the timing views of a part.
   * - Load on every output
     - 21.2 fF
     - A neighbour's input pin and a short wire (the platform's 3.898 fF), and 100 um of route between units at the platform's 0.173 fF/um
   * - Load on every input but ``clk_i``
     - 17.3 fF
     - The same 100 um of route, which the driving cell carries
   * - False path from ``rst_ni``
     - top only
     - In ``bhr_ddnp`` the port reaches only the clear pins of the reset synchronizer, whose release is asynchronous by design. A unit laid out alone gets the synchronized reset on ``rst_ni``, which is timed there like any other input.

Unless a table says otherwise, every slack in this document is measured after the uncertainty. In synthesis it moves the required time of every setup check 25 ps earlier (1166.9 ps to 1141.9 ps at an output of ``bhr_lane_acs`` synthesized alone), and in layout the timing reports list it as ``clock uncertainty`` in every path. Before placement only data pins are judged. The reset net is left without buffers for layout, and its recovery times are reported for reference only.

Results
-------

Every figure in this section was measured by ``make synth`` with the default settings (medium effort, speed goal, units kept and built in place, 80% of the period, fan-out and slew limits) on the RTL of this release.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Cells
     - 889,820
   * - Registers
     - 151,448
   * - Area
     - 130,239 um\ :sup:`2`, macros included
   * - Macros
     - 16 ``fakeregfile_64x64``: 4 per lane for the alpha buffer, 2 per lane for the sample store, 4 for the coefficient RAM
   * - Worst setup slack, timing report
     - +24.7 ps, after the 25 ps of clock uncertainty
   * - Total negative slack, timing report
     - 0 ps
   * - Worst setup slack, layout estimate of the synthesizer
     - +2 ps
   * - Run time
     - 334 s of wall time and 204 s of CPU time on 2 threads, on a shared machine

The clock is met in the timing report with the uncertainty, with 24.7 ps to spare. The worst end is in the BMU's pattern unit, on the square of the prediction error. Every input of the design is driven by the driving cell of the constraints and every output carries their load, so the paths from the ports of the top, such as the APB select into the coefficient bank, start with the delay and slew of that cell. Against the build with every module optimized across its borders (-180.2 ps without uncertainty, 844,240 cells), the area is 3.9% larger. ``design_rules.rpt`` judges the nets against the fan-out and slew limits and counts 4,772 nets over the fan-out limit and 13,310 over the slew limit, the unbuffered reset net the worst of both. Which of these nets lie on timed paths was not examined.

The slack of a path whose RTL did not change can move by more than 100 ps between builds. Over four builds that changed only the adaptation pipeline, the worst end of the register block ranged from +134.3 ps to -11.1 ps (``u_csr/u_stats/pattern_selected_q``), and between two builds that differed only in an attribute of the pipeline's adders it went from +69.7 ps to -11.1 ps. Paths of many cells in a row, such as chains of full adders, lose most, because the timing report estimates every wire from the area of the whole design and the synthesizer builds them to its own, lighter estimate. You should therefore run ``make synth`` again after any change to the RTL.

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
     - 11,935
     - 2,706
     - +214.5
     - 9
     - ``s_axis_tlast_i`` to ``u_intake/win_q``
   * - Lane (whole)
     - ``bhr_lane``
     - 2
     - 707,278
     - 101,719
     - +24.7
     - 21
     - as the pattern unit
   * - BMU
     - ``bhr_bmu``
     - 8
     - 645,488
     - 90,468
     - +24.7
     - 21
     - as the pattern unit
   * - Pattern unit
     - ``bhr_bmu_pattern``
     - 256
     - 632,616
     - 89,050
     - +24.7
     - 21
     - ``u_pattern/error_q`` to ``u_pattern/square_sum_q``
   * - Recursion engines
     - ``bhr_lane_acs``
     - 8
     - 38,004
     - 5,537
     - +42.8
     - 23
     - ``u_ctrl/start_q`` to ``u_acs/metric_q`` (a start flag into the ACS loop)
   * - LLR former
     - ``bhr_lane_llr``
     - 2
     - 19,814
     - 3,289
     - +40.1
     - 33
     - ``u_llr/min_zero_q`` to ``u_llr/ext_q``
   * - Merge
     - ``bhr_merge``
     - 1
     - 45,273
     - 6,483
     - +169.4
     - 21
     - ``u_order_fifo/read_ptr_q`` to ``main_q``
   * - Adaptation pipeline
     - ``bhr_rls``
     - 1
     - 64,079
     - 9,491
     - +145.1
     - 27
     - ``u_cand/rec_q`` to ``u_cand/pick_samples_q`` (candidate pick)
   * - RLS arithmetic
     - ``bhr_rls_math``
     - 1
     - 61,123
     - 9,046
     - +198.1
     - 24
     - ``u_ride_gain/data_q`` to ``var_check_q``
   * - Coefficient bank (whole)
     - ``bhr_coef``
     - 1
     - 42,135
     - 6,931
     - +239.9
     - 13
     - ``psel_i`` to ``u_coef/dirty_q``
   * - Coefficient converter
     - ``bhr_coef_conv``
     - 1
     - 1,374
     - 192
     - +299.5
     - 21
     - ``u_init/write_q`` to ``u_conv/rounded_q``
   * - Register block
     - ``bhr_csr``
     - 1
     - 18,157
     - 2,838
     - +30.0
     - 34
     - ``u_stats/u_fw_took_count/count_q`` to the same counter

Every unit meets the clock in the whole design with the uncertainty. A unit synthesized alone meets it with a much wider margin, as the table below shows. The timing report estimates each wire from the area of the design it times, so the same gates are slower in the whole design than in a unit alone, and a unit alone is also built without the long wires of the whole die. The figures below are from earlier runs of the same builds, on the RTL before the retiming of the P update, the mean update and the per-pattern counters and without the clock uncertainty or the port drivers and loads, and were not repeated.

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

``violations.rpt`` groups the failing ends by register, and ``violation_paths.rpt`` holds the worst path into each group. Both are empty in this build.

With the clock uncertainty, the RTL before the changes below missed the clock by 86.3 ps (total negative slack -1,364 ps). Other ends failed in the builds that followed, as each fix moved the paths around it. The table lists every end that failed in one of these builds. A slack given as above a value means that the end is not among the 1,000 worst ends of ``endpoints.rpt`` (above +132 ps) or not the worst end of its unit (``bhr_rls_math``, +198.3 ps).

.. list-table::
   :header-rows: 1
   :widths: 50 16 16 18

   * - Register
     - Worst slack before (ps)
     - Slack now (ps)
     - Ends before
   * - ``u_rls/u_math/u_gain/gain_q``
     - -86.3
     - above +198
     - 16
   * - ``u_rls/u_math/u_gain/u_recip/denominator_q``
     - -56.5
     - above +198
     - 2
   * - ``u_csr/u_stats/pattern_selected_q``
     - -11.1
     - above +132
     - 1
   * - ``u_rls/u_math/g_tap[*].u_add`` result segments
     - -10.7
     - above +198
     - 2
   * - ``u_rls/u_math/u_gain/g_pi[*].u_add`` result segments
     - -10.4
     - above +198
     - 1
   * - ``u_rls/u_math/u_pupdate/g_next[*].u_add`` result segments
     - -9.3
     - above +198
     - 3
   * - ``u_rls/u_math/u_gain/u_quad_add`` result segments
     - -0.7
     - above +198
     - 1

The gain path started at the shift h as it travelled with the update, shifted the 35-bit gain sum by h - 5 and saturated it. The denominator shifted s by K and added 2^28 - 2^(28-K), both formed from K in the same cycle. Every other end was an add or an increment between registers, which synthesis built as a chain of up to 24 full adders or 20 OR gates that took the whole period in the timing report. No cycle count changed at any port in the fixes below, and none of them changes a result:

- The gains decode h one-hot a stage early. Every code of h selects its own shifted and saturated value, so that only a select lies between the gain sum and its register.
- The denominator decodes K one-hot and forms 2^28 - 2^(28-K) a stage early, as the P update does.
- Every add segment of the adaptation pipeline, the denominator add and the per-pattern increment of the statistics are parallel-prefix adders (``bhr_prefix_add``). The levels of the prefix carry the ``keep`` attribute, because without it synthesis rebuilt the gates as a chain of full adders again.

Both decodes take every code (16 of K, 32 of h), not only the specified ranges, so that the outputs equal those of a plain shift also for updates with s < 0 and in cycles without an update. The assertions ``GainShift_A`` and ``Denominator_A`` compare the selected values with the plain shifts in every update of the simulation, the latter in every update with s >= 0. The kept prefix adders take 1,200 more cells in ``bhr_rls`` synthesized with its parts as black boxes (38,125 against 36,962 without the attribute, before the ports had drivers and loads) and about 4,300 more in the whole design.

Earlier, before the clock uncertainty was set, the P update, the mean update and the per-pattern counters were retimed in the same way. The P update and the mean update shifted an operand by K and added the rounding constant 2^(K-1) before their first add segment. The mean update now shifts the source means by K and forms 2^(K-1) in stage 1, as the inputs are registered, and the P update decodes K one-hot a stage early and takes its second step as A1 + (A1 >>> K) + A1[K-1], which equals (A1 (2^K + 1) + 2^(K-1)) >>> K. The per-pattern counter read one of 64 counts, added one and wrote the result back to all 64 counters in one cycle. It now reads its count a cycle ahead, from the event one stage short of the counters, and takes the value that the write or clear of that cycle leaves when both events name the same counter. The count reaches its register in the same cycle as before, so the counter timing of the *Interface specification*, section *Statistics*, does not change.

Layout at closure
-----------------

The specification's figure of 40,000 cells is the size past which a block may be laid out reduced or in parts. It is not a ceiling: a unit laid out whole past it that passes counts as the layout of that unit, as the merge does. The whole design and a whole lane are far past it and are laid out in their units. Each unit is synthesized alone from the RTL of the release and laid out from that netlist with one layout configuration (``syn/config.mk``) and the constraints above, at the slow and the fast corner of ASAP7. The flow is the stock OpenROAD flow of ``FLOW_HOME`` on the ``asap7`` platform, and it runs no synthesis of its own. The tools and their command lines are described in *Tools*.

Running a layout
~~~~~~~~~~~~~~~~

You lay out one unit by naming its module and its parameters, for example::

   make pnr UNIT=bhr_lane_acs PARAMS='BACKWARD=1 CHAINED=1'

``make pnr`` without a unit lays out every unit of ``PNR_LIST`` in turn, goes on past a failure, and fails at the end if any layout failed. For each unit the target

#. runs ``make synth TOP=UNIT SYNTH_PARAMS=PARAMS SYNTH_UNITS=`` into the unit's folder, and notes a netlist of more than 40,000 cells, which it still lays out whole,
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
   * - ``PNR_HOLD_BUFFERS_UNIT``
     - 60 for ``bhr_lane_ctrl``, else none
     - Hold buffers that a second hold repair after the clock tree may add, in percent of the cells of the unit (see Settings)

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
   * - ``HOLD_BUFFER_PERCENT``
     - from ``PNR_HOLD_BUFFERS_UNIT``
     - When set, ``syn/hold_repair.tcl`` repairs hold a second time after the clock tree with that allowance of buffers

The reset of a unit laid out alone arrives on ``rst_ni`` from the synchronizer of the top and is timed as an input. Its net gets buffers in layout like any other, and its recovery and removal checks count in the slack below.

Most inputs of ``bhr_lane_ctrl`` end at a register or a macro pin with no logic in between: the 256 bits of alpha write data go straight to the write pins of the four macros, and the F and B records and the a-priori term straight to their delay registers. A macro needs its inputs held for 50 ps after a clock that reaches it about 90 ps after the edge, while the constraints let an input change 83 ps after the edge, so each of these paths needs hold buffers. With the driving cell and the route load of the constraints on every input, 132 ends missed hold after the clock tree and the repair there added 122 buffers, and the second repair (``PNR_HOLD_BUFFERS_bhr_lane_ctrl``) found nothing left to mend. The second repair is kept for inputs with a sharper edge: with ideal inputs, 673 ends missed hold, the default allowance stopped after 734 buffers and the layout missed hold by 20.2 ps at WC without it. Inside the lane these inputs come from registers on the same clock tree, so the lane would need few of these buffers.

Layouts in parts
~~~~~~~~~~~~~~~~

The RLS arithmetic (``bhr_rls_math``) comes to 76,493 cells alone, so the adaptation pipeline is laid out in parts. Its gain (``bhr_rls_gain``) and P update (``bhr_rls_pupdate``) are laid out alone with their default parameters, which are those of their instances. A part routes on M2 to M5 only and gets a supply ring and pins on M5 (the platform's grid for a block), and after its layout the flow writes its abstract: a LEF view and a timing model at each corner. ``bhr_rls`` is then synthesized with the two parts as black boxes (``SYNTH_BLACKBOXES``) and laid out with their abstracts placed as macros, under the platform's grid for a layout with blocks, which straps over them on M6. ``make pnr UNIT=bhr_rls`` refuses to start until both parts have passed. The parts of each unit are listed in the Makefile as ``PNR_PARTS_UNIT``.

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
     - 17,566
     - 19,504
     - 3,005
     - +249.4
     - +36.0
     - +455.7
     - +10.2
     - 0
     - ``make pnr UNIT=bhr_csr``
   * - ``bhr_lane_acs``
     - default
     - 5,138
     - 6,674
     - 854
     - +309.9
     - +60.5
     - +487.0
     - +33.7
     - 0
     - ``make pnr UNIT=bhr_lane_acs``
   * - ``bhr_lane_acs``
     - ``CHAINED=1``
     - 7,446
     - 9,046
     - 1,110
     - +251.7
     - +52.0
     - +443.1
     - +37.5
     - 0
     - ``make pnr UNIT=bhr_lane_acs PARAMS=CHAINED=1``
   * - ``bhr_lane_acs``
     - ``BACKWARD=1``
     - 5,181
     - 6,675
     - 855
     - +311.5
     - +62.6
     - +486.7
     - +34.8
     - 0
     - ``make pnr UNIT=bhr_lane_acs PARAMS=BACKWARD=1``
   * - ``bhr_lane_acs``
     - ``BACKWARD=1 CHAINED=1``
     - 7,602
     - 9,157
     - 1,114
     - +246.1
     - +49.9
     - +445.3
     - +36.5
     - 0
     - ``make pnr UNIT=bhr_lane_acs PARAMS='BACKWARD=1 CHAINED=1'``
   * - ``bhr_lane_llr``
     - default
     - 14,309
     - 15,401
     - 2,210
     - +849.8
     - +14.3
     - +985.6
     - +6.8
     - 0
     - ``make pnr UNIT=bhr_lane_llr``
   * - ``bhr_lane_ctrl``
     - default
     - 2,168
     - 3,480 and 4 macros
     - 1,346
     - +605.6
     - +37.0
     - +803.8
     - +11.4
     - 0
     - ``make pnr UNIT=bhr_lane_ctrl``
   * - ``bhr_ingress``
     - default
     - 11,695
     - 13,003 and 4 macros
     - 2,822
     - +448.2
     - +39.5
     - +553.6
     - +12.3
     - 0
     - ``make pnr UNIT=bhr_ingress``
   * - ``bhr_bmu``
     - ``PATTERNS=16``
     - 39,366
     - 43,801
     - 5,931
     - +330.9
     - +35.2
     - +775.4
     - +8.8
     - 0
     - ``make pnr UNIT=bhr_bmu PARAMS=PATTERNS=16``
   * - ``bhr_merge``
     - default
     - 44,777
     - 46,772
     - 6,761
     - +463.7
     - +60.1
     - +561.6
     - +24.1
     - 0
     - ``make pnr UNIT=bhr_merge``
   * - ``bhr_coef``
     - default
     - 39,332
     - 48,626 and 4 macros
     - 7,480
     - +405.3
     - +44.3
     - +535.0
     - +13.4
     - 0
     - ``make pnr UNIT=bhr_coef``
   * - ``bhr_rls_gain``
     - default
     - 20,656
     - 20,645
     - 2,593
     - +384.5
     - +40.7
     - +782.6
     - +11.7
     - 0
     - ``make pnr UNIT=bhr_rls_gain``
   * - ``bhr_rls_pupdate``
     - default
     - 20,107
     - 20,135
     - 2,499
     - +342.2
     - +37.9
     - +772.7
     - +14.1
     - 0
     - ``make pnr UNIT=bhr_rls_pupdate``
   * - ``bhr_rls``
     - default
     - 36,933
     - 46,498 and 2 macros
     - 19,144
     - +70.1
     - +31.8
     - +371.8
     - +8.9
     - 0
     - ``make pnr UNIT=bhr_rls``
   * - ``bhr_rls_cand``
     - default
     - 1,395
     - 1,769
     - 241
     - +860.9
     - +65.1
     - +1006.1
     - +21.8
     - 0
     - ``make pnr UNIT=bhr_rls_cand``
   * - ``bhr_rls_issue``
     - default
     - 2,020
     - 2,627
     - 320
     - +160.7
     - +70.8
     - +406.8
     - +27.6
     - 0
     - ``make pnr UNIT=bhr_rls_issue``

Every layout in the table passed the check at both corners, with the clock uncertainty of the constraints. ``make pnr`` over the whole list was not run as one command: each unit was laid out by its own ``make pnr UNIT=...``, two or three at a time, on a machine shared with other jobs. ``bhr_bmu`` with ``PATTERNS=16`` was laid out on three threads in 279 s of the flow, and every other unit on two threads in 38 s (``bhr_rls_issue``) to 206 s (``bhr_csr``). Every row is a run on the RTL of this release. ``bhr_rls_cand`` and ``bhr_rls_issue`` are inside the layout of ``bhr_rls`` and were also laid out alone, but they are not in ``PNR_LIST``.

Cells, area and slack are those of the routed layout after extraction, without fill, tap and decap cells. Area counts the macros, and for ``bhr_rls`` the whole die of each part (about 6,400 um\ :sup:`2` each). DRC is the number of violations of the router and of the final check together. Slew, capacitance and fan-out limits are reported in ``6_finish.rpt``, with no violation in any layout of the table, but ``make pnr`` does not check them.

Parts of the design that are not laid out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every module of ``rtl/bhr_ddnp.f`` is inside a unit that is laid out and proved equal to its RTL, except the top and its reset synchronizer. ``bhr_lane`` holds only the wires between its submodules, each of which is laid out. The packages hold no logic and are not listed.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Module
     - Laid out and proved in
   * - ``bhr_ddnp``
     - Not laid out. The whole design (889,820 cells) is laid out in its units.
   * - ``bhr_rst_sync``
     - Not laid out. Two flops, instantiated only in ``bhr_ddnp``
   * - ``bhr_ingress``, ``bhr_ingress_intake``, ``bhr_ingress_sched``, ``bhr_ingress_reader``, ``bhr_ingress_stream``
     - ``bhr_ingress``
   * - ``bhr_ram_1r1w``
     - ``bhr_ingress`` (sample store), ``bhr_lane_ctrl`` (alpha buffer) and ``bhr_coef`` (coefficient RAM), with its macros as black boxes in the proofs
   * - ``bhr_lane``
     - No logic of its own. It connects ``bhr_lane_ctrl``, four ``bhr_bmu``, four ``bhr_lane_acs`` and ``bhr_lane_llr``.
   * - ``bhr_lane_ctrl``
     - ``bhr_lane_ctrl``
   * - ``bhr_bmu``, ``bhr_bmu_pattern``
     - ``bhr_bmu`` with ``PATTERNS=16``
   * - ``bhr_lane_acs``
     - ``bhr_lane_acs``, in each of its four parameter sets
   * - ``bhr_lane_llr``
     - ``bhr_lane_llr``
   * - ``bhr_merge``, ``bhr_merge_fifo``
     - ``bhr_merge``
   * - ``bhr_rls``, ``bhr_rls_math``, ``bhr_rls_cand``, ``bhr_rls_issue``
     - ``bhr_rls``
   * - ``bhr_rls_gain``, ``bhr_rls_recip``
     - ``bhr_rls_gain``, a part of ``bhr_rls``
   * - ``bhr_rls_pupdate``
     - ``bhr_rls_pupdate``, a part of ``bhr_rls``
   * - ``bhr_rls_pp``, ``bhr_rls_csa``, ``bhr_rls_add``, ``bhr_rls_delay``
     - ``bhr_rls_gain``, ``bhr_rls_pupdate`` and ``bhr_rls``
   * - ``bhr_coef``, ``bhr_coef_conv``, ``bhr_coef_init``, ``bhr_coef_access``, ``bhr_coef_live``, ``bhr_coef_status``
     - ``bhr_coef``
   * - ``bhr_csr``, ``bhr_csr_adder``, ``bhr_csr_counter``, ``bhr_csr_stats``, ``bhr_csr_divider``, ``bhr_csr_quality``
     - ``bhr_csr``

Note these limits of the layouts:

- A BMU with 16 pattern units drives its parity and snapshot nets into half the loads of the full unit. Its pattern units are identical, so the layout shows every path of one pattern unit, but the fan-out of these nets must be judged from ``make synth``.
- Paths between units are checked only in ``make synth`` and through the port budgets of the constraints. A unit laid out alone gives 30% of the period to each side of every port, which is stricter than most internal ports need.
- The driver and the load of every port are assumed (a ``BUFx2_ASAP7_75t_R`` and 100 um of route), not taken from a floorplan of the whole design. A port whose neighbour lies farther away sees a slower edge and a larger load.
- Setup and hold slack keep the 25 ps and 10 ps of clock uncertainty of the constraints for jitter and unmodelled skew, and no more.

Equivalence and gate-level simulation
-------------------------------------

Every unit that is laid out is proved equal to its RTL from its routed netlist, and the netlist of the whole design from ``make synth`` is simulated at gate level. Neither runs in CI. The tools and their settings are listed in *Tools*, section *Steps*.

Equivalence of the routed units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Run ``make pnr`` for a unit first, then ``make equiv`` with the same ``UNIT`` and ``PARAMS``, for example::

   make pnr UNIT=bhr_bmu PARAMS=PATTERNS=16
   make equiv UNIT=bhr_bmu PARAMS=PATTERNS=16

``make equiv`` without a unit proves every unit of the layout list in turn and prints a table of the results. For each unit the target takes the routed netlist from ``build/pnr/TAG/results/asap7/UNIT/base/6_final.v``, where ``TAG`` is the unit followed by its parameters as ``make pnr`` names it. It synthesizes the unit again with the same settings to keep the inner stages of synthesis, which guide the equivalence checker but are not trusted by it, and reports whether that netlist is byte for byte the one that was laid out. It then writes the reference of the RTL, with the register-file macros as black boxes, and runs the proof in ``build/equiv/TAG``. The outcome and the run time are written to ``build/equiv/TAG.result``.

A pass means that the routed netlist can replace the RTL: from every power-up state of the netlist, its outputs equal those of the RTL started from some power-up state, in every cycle of ``clk_i`` and for every input sequence. Registers may be merged, copied or moved. The macros are compared at their pins, so every macro instance must see the same inputs in both designs. Only a proof counts as a pass. A difference, a proof left open when its budget (``EQUIV_BUDGET``, 1,800 s) runs out, a missing routed netlist and a refused input all fail the target.

A module that the layout places as a part inside its parent (the gain and the P update inside ``bhr_rls``) is a black box in the proof of the parent, like a macro, and is proved as a unit of its own.

The reference writes a value that the RTL leaves open as x, and by default the netlist must agree with the RTL whatever such an x holds. That cannot hold where the RTL reads past the end of an array, because synthesis builds some value there. The merge does so in three places: its buffer pointers have a fourth code, so the metadata, the completion flags and the buffers of a fourth buffer are read, and the pointers of its six-entry order queue have eight codes. For the units of ``EQUIV_X_UNITS`` (``bhr_merge``) the proof therefore lets each x of the RTL take the value that the netlist gives (``EQUIV_X_ANY``), which is the freedom that the RTL itself grants, and the result line says so. Every other unit is proved with the default.

``EQUIV_FROM=synth`` proves the netlist of synthesis instead of the routed one, for a unit that is not laid out. ``EQUIV_RESET=1`` holds both designs in reset first and compares them only from there, which is a weaker claim. The result line then says so.

Every run below proved the routed netlist of the layouts above from power-up, without a reset, on two threads (``TOOL_THREADS=2``, the default). For every unit the netlist of synthesis was byte for byte the one that was laid out.

.. list-table::
   :header-rows: 1
   :widths: 50 15 15

   * - Run
     - Result
     - Run time of the proof
   * - ``make equiv UNIT=bhr_csr``
     - equivalent
     - 16 s
   * - ``make equiv UNIT=bhr_lane_acs``
     - equivalent
     - 4 s
   * - ``make equiv UNIT=bhr_lane_acs PARAMS=CHAINED=1``
     - equivalent
     - 3 s
   * - ``make equiv UNIT=bhr_lane_acs PARAMS=BACKWARD=1``
     - equivalent
     - 3 s
   * - ``make equiv UNIT=bhr_lane_acs PARAMS='BACKWARD=1 CHAINED=1'``
     - equivalent
     - 3 s
   * - ``make equiv UNIT=bhr_lane_llr``
     - equivalent
     - 8 s
   * - ``make equiv UNIT=bhr_lane_ctrl`` (4 macros)
     - equivalent
     - 1 s
   * - ``make equiv UNIT=bhr_ingress`` (4 macros)
     - equivalent
     - 8 s
   * - ``make equiv UNIT=bhr_bmu PARAMS=PATTERNS=16``
     - equivalent
     - 33 s
   * - ``make equiv UNIT=bhr_merge`` (x of the RTL as any value)
     - equivalent
     - 22 s
   * - ``make equiv UNIT=bhr_coef`` (4 macros)
     - equivalent
     - 30 s
   * - ``make equiv UNIT=bhr_rls_gain``
     - equivalent
     - 9 s
   * - ``make equiv UNIT=bhr_rls_pupdate``
     - equivalent
     - 8 s
   * - ``make equiv UNIT=bhr_rls`` (gain and P update as boxes)
     - equivalent
     - 10 s

The machine was shared with other work, so the run times are only a guide. Before ``EQUIV_X_ANY``, no proof of the merge gave an answer, because the checker found no relation between the registers that held whatever the x reads held. ``make equiv UNIT=bhr_merge EQUIV_BUDGET=3600`` on the routed netlist gave up after 1,748 s, and a run with ``EQUIV_RESET=1`` was stopped after about 2,250 s once the cause was known. A merge of 8-bit windows, synthesized from a copy of the package and laid out whole (6,991 cells, every check passed), gave no answer either, after 793 s without a reset and after 1,538 s with one. Earlier, the netlist of synthesis of the merge had given no answer after 1,787 s without a reset and 1,800 s with one. A proof of the whole BMU (``make equiv UNIT=bhr_bmu EQUIV_FROM=synth``) was stopped after 868 s without an answer.

A proof that the netlist of ``bhr_rls_gain`` synthesized from the RTL before the changes of `Failing ends`_ equals the present RTL, which would show that no output changed, ended without an answer after 167 s, because the checker found no relation between the registers of the old and the new pipeline. The assertions and the unit tests of the RLS arithmetic, which compare every output bit with the reference, are the evidence instead.

A copy of the routed ``bhr_lane_acs`` with one inverter changed into a buffer, a deliberate test fault that is not part of the design, was found not equivalent in 28 s.

Other copies of routed netlists with one inverter changed into a buffer, deliberate test faults that are not part of the design, were found not equivalent: ``bhr_lane_ctrl`` in 12 s and ``bhr_merge``, with its x reads taken as any value, in 153 s.

The proofs leave these parts of the design unchecked:

- The logic outside the units of the layout list: the top level with its reset synchronizer, and the wires of ``bhr_lane`` between its submodules.
- What the merge's netlist gives where its RTL reads past the end of an array. The merge's assertions on its buffer pointers and its head entry (``PointerRange_A``, ``HeadRange_A``) show that the tests never reach such a read.
- The full BMU, which is proved at ``PATTERNS=16`` only.
- The inside of the macros, which are black boxes.
- Timing, and glitches on clocks and resets. The guard against them is the checker's best effort.

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

``make gatesim`` runs one top-level test on ``build/synth/bhr_ddnp.v``, and ``make gatereset`` checks how that netlist leaves reset. Run ``make synth`` first. Both targets refuse a netlist that is missing or older than a source of ``rtl/``, and they accept a netlist with or without the module hierarchy. The netlist runs on the functional models of the platform's cells, with the timing checks off and no delays, and the macros run on the macro model of ``dv/models``. Every cell starts from X, and only the reset makes the design known.

The gate-level build (``dv/gate/tb_gate.f``) compiles ``tb_top`` with ``GATE_LEVEL`` defined, which leaves out the checker of the internal candidate records and the latency check, because a netlist has neither the records nor the signals the latency check reads. It runs the test classes of ``tb_top`` with the plusargs of their entry in ``dv/tests.mk``. The test is ``adapt_training_basic`` unless ``GATE_TEST`` names another. It sends a training sector with adaptation on and applies a pass, then sends a second training sector and applies a fail, and reads the bank and the statistics between the steps. The scoreboard compares every LLR and every register read with the model, and the assertions of ``tb_top`` on the output stream and on the ports in reset are kept.

The following are not checked at gate level:

- the candidate records and the gaps to the next erasure that their checker compares,
- the latency of each beat, which the latency check of the top-level tests measures,
- the assertions inside the RTL, which synthesis drops,
- timing, because the cells have no delays.

``make gatereset`` runs ``tb_gate_reset`` (``dv/gate``). It drives every input to its idle value and pulls ``rst_ni`` low before the first clock edge, holds it for 8 cycles and releases it. One time unit before every rising edge, from the first on, it checks that ``s_axis_tready_o``, ``m_axis_tvalid_o``, ``status_ready_o``, ``pready_o`` and ``pslverr_o`` are neither X nor Z, and that no ready or valid output is high while ``rst_ni`` is low. It keeps checking for 2,000 cycles after the release, then reads the ID register once and compares it with the value of the specification. ``rst_ni`` reaches the design through the two-flop reset synchronizer, which clears at once and releases the internal reset two rising edges after ``rst_ni`` rises, so the window covers the release of every register. A copy of the netlist whose synchronizer had lost its reset, a deliberate test fault that is not part of the design, gave an unknown ``s_axis_tready_o``, ``m_axis_tvalid_o`` and ``status_ready_o`` in every cycle and failed.

The runs below used the netlist of ``make synth`` on the RTL of this release (889,820 cells, 16 macros), which keeps the ports of every unit.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - Run
     - Result
     - Run time
   * - ``make gatesim`` (``adapt_training_basic``, 28,333 cycles)
     - passed
     - 28 s
   * - ``make gatereset`` (2,025 cycles)
     - passed
     - 3 s
