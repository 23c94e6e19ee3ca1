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

Every figure in this section was measured by ``make synth`` with the default settings (medium effort, speed goal) on the RTL of this release, with the adaptation pipeline and the register block complete.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Cells
     - 844,240
   * - Registers
     - 149,058
   * - Area
     - 125,369 um\ :sup:`2`, macros included
   * - Macros
     - 16 ``fakeregfile_64x64``: 4 per lane for the alpha buffer, 2 per lane for the sample store, 4 for the coefficient RAM
   * - Worst setup slack, timing report
     - -180.2 ps
   * - Total negative slack, timing report
     - -96,228 ps
   * - Worst setup slack, layout estimate of the synthesizer
     - +2 ps
   * - Run time
     - about 3 minutes of wall time

The clock is not met in the timing report, which takes the clock as ideal and estimates each wire from its fan-out. The synthesizer's own layout estimate meets it with 2 ps to spare. ``make synth SYNTH_EFFORT=high`` gives the same worst slack (-180.2 ps) and misses the layout estimate by 6 ps.

Three rounds of RTL changes were made against the failing paths. In the first two, every coefficient that a BMU pattern unit reads was selected a stage before its use, the error was made positive before it is squared, the ingress registered its ring checks a cycle ahead, and the recursion engines stepped from a chained start in a second ACS. In the third, every BMU product got a carry-save stage and a split carry chain (``BMU_LAT`` 9), the chained recursion engines start from a copy of the acquisition end state one cycle behind (``CHAIN_LAG``), the LLR former's scaling took ten stages, the merge got a third buffer per lane so that the credit loop has 63 cycles of margin, and the counters of the register block split their adds. The BMU, the ingress, the merge and the bank now pass in the whole design.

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
     - 10,859
     - 2,604
     - +156.9
     - 14
     - ``u_intake/wpos_q`` to ``u_sched/prev_age_q``
   * - BMU
     - ``bhr_bmu``
     - 8
     - 621,644
     - 87,737
     - +90.3
     - 20
     - ``u_pattern/error_q`` to ``u_pattern/square_sum_q``
   * - Recursion engines
     - ``bhr_lane_acs``
     - 8
     - 27,794
     - 4,604
     - -170.0
     - 27
     - ``u_lane/start_q[1]`` to ``g_stream[1].u_acs/metric_q`` (start select of F)
   * - LLR former
     - ``bhr_lane_llr``
     - 2
     - 19,342
     - 3,157
     - -39.7
     - 24
     - ``u_llr/min_one_q`` to ``u_llr/ext_q``
   * - Lane (whole)
     - ``bhr_lane``
     - 2
     - 675,984
     - 98,075
     - -170.0
     - 27
     - as the recursion engines
   * - Merge
     - ``bhr_merge``
     - 1
     - 42,439
     - 6,277
     - +213.2
     - 14
     - ``u_merge/write_ptr_q`` to ``g_buffer[0].even_q``
   * - Adaptation pipeline
     - ``bhr_rls``
     - 1
     - 58,580
     - 8,947
     - -180.2
     - 27
     - as the RLS arithmetic
   * - RLS arithmetic
     - ``bhr_rls_math``
     - 1
     - 56,123
     - 8,559
     - -180.2
     - 27
     - ``u_ride_gain/data_q`` to ``u_gain/u_recip/denominator_q``
   * - Coefficient bank (whole)
     - ``bhr_coef``
     - 1
     - 33,565
     - 6,419
     - +303.0
     - 19
     - ``u_init/index_q`` to ``u_init/entry_q``
   * - Coefficient converter
     - ``bhr_coef_conv``
     - 1
     - 1,160
     - 173
     - +386.0
     - 14
     - ``u_init/write_q`` to ``u_conv/rounded_q``
   * - Register block
     - ``bhr_csr``
     - 1
     - 14,477
     - 2,478
     - -41.5
     - 19
     - ``u_stats/pattern_event_q`` to ``u_stats/pattern_count_q`` (shared per-pattern counter add)

Levels count the cells of the path after the launching register, buffers included. Every unit that fails in the whole design meets the clock with a wide margin when it is synthesized alone, as the table below shows. In the whole design the synthesizer builds these paths as ripple chains behind shared selects, which is why the recursion engines, the RLS arithmetic and the shared per-pattern counter add of the register block fail there. Their figures are listed in the known issues of the README.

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
     - 17,818
     - +300
   * - ``make synth TOP=bhr_coef SYNTH_UNITS=``
     - 39,557
     - +536
   * - ``make synth TOP=bhr_bmu SYNTH_PARAMS=PATTERNS=16 SYNTH_UNITS=``
     - 39,580
     - +224.8

The worst slack of a unit alone is on a path through its ports, which carry 30% of the period each.

Failing ends
~~~~~~~~~~~~

``violations.rpt`` groups the failing ends by register, and ``violation_paths.rpt`` holds the worst path into each group.

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Register (in every place)
     - Slack (ps)
     - Ends
   * - ``u_rls/u_math/u_gain/u_recip/denominator_q``
     - -180.2
     - 4
   * - ``u_acs/metric_q``
     - -170.0
     - 924
   * - ``u_rls/u_math/u_gain/gain_q``
     - -116.6
     - 62
   * - ``u_rls/u_math/u_pupdate`` adder segments
     - -102.2
     - 13
   * - ``u_rls/u_math/u_pupdate`` adder carry
     - -42.9
     - 2
   * - ``u_csr/u_stats/pattern_count_q``
     - -41.5
     - 1216
   * - ``u_llr/ext_q``
     - -39.7
     - 32
   * - ``u_rls/u_math`` tap adder segments
     - -32.2
     - 3
   * - ``u_rls/u_math/u_gain/u_quad_add``
     - -10.9
     - 1
   * - ``u_rls/u_math/var_sum_q``
     - -5.7
     - 2
   * - ``u_rls/u_math`` mean adder segment
     - -0.9
     - 1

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

A module that the layout places as a part inside its parent (the gain and the P update inside ``bhr_rls``) is a black box in the proof of the parent, like a macro, and is proved as a unit of its own. ``EQUIV_FROM=synth`` proves the netlist of synthesis instead of the routed one, for a unit that is not laid out. ``EQUIV_RESET=1`` holds both designs in reset first and compares them only from there, which is a weaker claim. The result line then says so.

Every run below proved the routed netlist of ``make pnr`` from power-up, without a reset. For every unit but ``bhr_rls`` the netlist of synthesis was byte for byte the one that was laid out. ``bhr_rls`` was synthesized again without its parts as black boxes, so its stages described a different netlist and guided the proof less.

.. list-table::
   :header-rows: 1
   :widths: 50 15 15

   * - Run
     - Result
     - Run time of the proof
   * - ``make equiv UNIT=bhr_csr``
     - equivalent
     - 41 s
   * - ``make equiv UNIT=bhr_lane_acs``
     - equivalent
     - 14 s
   * - ``make equiv UNIT=bhr_lane_acs PARAMS=CHAINED=1``
     - equivalent
     - 21 s
   * - ``make equiv UNIT=bhr_lane_acs PARAMS=BACKWARD=1``
     - equivalent
     - 18 s
   * - ``make equiv UNIT=bhr_lane_acs PARAMS='BACKWARD=1 CHAINED=1'``
     - equivalent
     - 36 s
   * - ``make equiv UNIT=bhr_lane_llr``
     - equivalent
     - 43 s
   * - ``make equiv UNIT=bhr_ingress`` (4 macros)
     - equivalent
     - 49 s
   * - ``make equiv UNIT=bhr_bmu PARAMS=PATTERNS=16``
     - equivalent
     - 146 s
   * - ``make equiv UNIT=bhr_coef`` (4 macros)
     - equivalent
     - 245 s
   * - ``make equiv UNIT=bhr_rls_gain``
     - equivalent
     - 874 s
   * - ``make equiv UNIT=bhr_rls_pupdate``
     - equivalent
     - 79 s
   * - ``make equiv UNIT=bhr_rls`` (gain and P update as boxes)
     - equivalent
     - 74 s

The machine was shared with other work, so the run times are only a guide. Two proofs of netlists of synthesis were tried for units that are not laid out. ``make equiv UNIT=bhr_merge EQUIV_FROM=synth`` ended without an answer after 1,787 s, because without a reset the checker found no relation between the registers (the reference reads the metadata of a fourth buffer, which does not exist, as X). The same run with ``EQUIV_RESET=1`` used up its budget of 1,800 s without an answer. A proof of the whole BMU (``make equiv UNIT=bhr_bmu EQUIV_FROM=synth``) was stopped after 868 s without an answer.

A copy of the routed ``bhr_lane_acs`` with one inverter changed into a buffer, a deliberate test fault that is not part of the design, was found not equivalent in 28 s.

The proofs leave these parts of the design unchecked:

- The logic outside the units of the layout list: the top level with its reset synchronizer, the lane's own logic with the alpha buffer, and the merge (``bhr_merge``).
- The full BMU, which is proved at ``PATTERNS=16`` only.
- The inside of the macros, which are black boxes.
- Timing, and glitches on clocks and resets. The guard against them is the checker's best effort.

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

``make gatesim`` runs one top-level test on ``build/synth/bhr_ddnp.v``, and ``make gatereset`` checks how that netlist leaves reset. Run ``make synth`` first. Both targets refuse a netlist that is missing or older than a source of ``rtl/``, and they accept a netlist with or without the module hierarchy. The netlist runs on the functional models of the platform's cells, with the timing checks off and no delays, and the macros run on the macro model of ``dv/models``. Every cell starts from X, and only the reset makes the design known.

The gate-level testbench ``tb_gate`` (``dv/gate``) is ``tb_top`` without the checker of the internal candidate records, which a netlist does not have. It runs the test classes of ``tb_top`` with the plusargs of their entry in ``dv/tests.mk``. The test is ``adapt_training_basic`` unless ``GATE_TEST`` names another. It sends a training sector with adaptation on and applies a pass, then sends a second training sector and applies a fail, and reads the bank and the statistics between the steps. The scoreboard compares every LLR and every register read with the model, and the assertions of ``tb_top`` on the output stream and on the ports in reset are kept.

The following are not checked at gate level:

- the candidate records and the gaps to the next erasure that their checker compares,
- the assertions inside the RTL, which synthesis drops,
- timing, because the cells have no delays.

``make gatereset`` runs ``tb_gate_reset`` (``dv/gate``). It drives every input to its idle value and pulls ``rst_ni`` low before the first clock edge, holds it for 8 cycles and releases it. One time unit before every rising edge, from the first on, it checks that ``s_axis_tready_o``, ``m_axis_tvalid_o``, ``status_ready_o``, ``pready_o`` and ``pslverr_o`` are neither X nor Z, and that no ready or valid output is high while ``rst_ni`` is low. It keeps checking for 2,000 cycles after the release, then reads the ID register once and compares it with the value of the specification. ``rst_ni`` reaches the design through the two-flop reset synchronizer, which clears at once and releases the internal reset two rising edges after ``rst_ni`` rises, so the window covers the release of every register. A copy of the netlist whose synchronizer had lost its reset, a deliberate test fault that is not part of the design, gave an unknown ``s_axis_tready_o``, ``m_axis_tvalid_o`` and ``status_ready_o`` in every cycle and failed.

Both runs below used the netlist of ``make synth`` with the default settings (844,240 cells, 16 macros), in which every module is kept and logic is optimized across the borders.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - Run
     - Result
     - Run time
   * - ``make gatesim`` (``adapt_training_basic``, 28,333 cycles)
     - passed
     - 135 s
   * - ``make gatereset`` (2,025 cycles)
     - passed
     - 27 s
