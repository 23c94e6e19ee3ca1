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

Every figure in this section was measured by ``make synth`` with the default settings, except where a row names another command.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Cells
     - 566,769
   * - Registers
     - 75,339
   * - Area
     - 81,989 um\ :sup:`2`, of which 3,669 um\ :sup:`2` are macros
   * - Macros
     - 16 ``fakeregfile_64x64``: 4 per lane for the alpha buffer, 2 per lane for the sample store, 4 for the coefficient RAM
   * - Worst setup slack, timing report
     - -226.1 ps
   * - Total negative slack, timing report
     - -401,634 ps over 6,471 ends
   * - Worst setup slack, layout estimate of the synthesizer
     - -90 ps
   * - Run time on 2 threads
     - 26 to 35 s of CPU, 38 to 79 s of wall time depending on the load of the machine, 550 MB of memory

The timing report takes the clock as ideal and estimates each wire from its fan-out. The synthesizer builds against its own estimate of the layout and spends every picosecond it does not need on area, so its latest paths end within a few picoseconds of the period by that estimate (the BMU at +21 ps, the ACS at -0.4 ps and the LLR former at +1 ps in ``estimate.rpt``). The timing report, with heavier wires, shows how far such a path falls behind when its wires come out longer. A path on the list below is long in logic, not only in wire, and needs an RTL change to leave margin for layout.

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
     - 10,347
     - 2,537
     - -32.7
     - 12
     - ``s_axis_tvalid_i`` to ``u_ingress/u_intake/ready_q``
   * - BMU
     - ``bhr_bmu``
     - 8
     - 467,112
     - 63,196
     - -226.1
     - 36
     - ``u_bmu/parity_q[5]`` to ``u_bmu/g_pattern[29].g_built.u_pattern/scaled_q[31]``
   * - Lane ACS
     - ``bhr_lane_acs``
     - 8
     - 24,302
     - 3,871
     - -155.0
     - 29
     - ``u_lane/step_first_q`` to ``g_stream[3].u_acs/metric_q[126]``
   * - LLR former
     - ``bhr_lane_llr``
     - 2
     - 16,152
     - 2,606
     - -189.0
     - 30
     - ``u_llr/so_q[2]`` to ``u_llr/llr_wide_q[14]``
   * - Merge
     - ``bhr_merge``
     - 1
     - 6,527
     - 927
     - +362.7
     - 11
     - ``u_merge/u_order_fifo/read_ptr_q[0]`` to ``u_merge/skid_q[63]``
   * - Coefficient converter
     - ``bhr_coef_conv``
     - 1
     - 1,129
     - 166
     - +649.2
     - 12
     - ``u_coef/u_init/write_q`` to ``u_coef/u_conv/rounded_q[0][36]``
   * - CSR
     - ``bhr_csr``
     - 1
     - 702
     - 138
     - +0.6
     - 28
     - ``u_ingress/u_intake/ev_q[5]`` to ``u_csr/u_framing_count/count_q[1]``
   * - Lane (whole)
     - ``bhr_lane``
     - 2
     - 511,860
     - 71,989
     - -226.1
     - 36
     - as the BMU
   * - Coefficient bank (whole)
     - ``bhr_coef``
     - 1
     - 31,481
     - 6,097
     - +26.4
     - 20
     - ``u_coef/u_access/req_q[41]`` to ``u_coef/dirty_q[9]``

Levels count the cells of the path after the launching register, buffers included. The paths of the BMU, the ACS and the LLR former start and end inside ``g_lane[0].u_lane``, and the same paths in ``g_lane[1]`` have the same slack.

Failing ends
~~~~~~~~~~~~

``violations.rpt`` groups the failing ends by register, and ``violation_paths.rpt`` holds the worst path into each group.

.. list-table::
   :header-rows: 1
   :widths: 40 12 10 28

   * - Register (in every place)
     - Slack (ps)
     - Ends
     - Starts at
   * - ``u_bmu/.../u_pattern/scaled_q``
     - -226.1
     - 1,992
     - scale parity, ``parity_q[5]``
   * - ``u_llr/llr_wide_q``
     - -189.0
     - 8
     - ``u_llr/so_q``
   * - ``u_bmu/.../u_pattern/product2_q``
     - -159.2
     - 904
     - tap parity, ``parity_q[2]``
   * - ``u_bmu/.../u_pattern/cost_q``
     - -159.0
     - 1,408
     - shift parity, ``parity_q[6]``
   * - ``u_acs/metric_q``
     - -155.0
     - 1,230
     - ``u_lane/step_first_q``
   * - ``u_bmu/.../u_pattern/product1_q``
     - -155.0
     - 840
     - tap parity, ``parity_q[2]``
   * - ``u_bmu/.../u_pattern/square_q``
     - -41.8
     - 88
     - ``u_pattern/error_q``
   * - ``u_ingress/u_intake/ready_q``
     - -32.7
     - 1
     - ``s_axis_tvalid_i``

Three paths are close to the period without failing and should be watched: the 32-bit event counters of the CSR (+0.6 ps), the dirty bits of the coefficient bank (+26 ps) and the snapshot bus from ``u_coef/snap_q`` into the BMUs, which crosses the die and which the layout estimate already puts 12 ps late at the border of each lane. A build at high effort (``make synth SYNTH_EFFORT=high``), which trades more of the slack for area, made all three fail.

Layout at closure
-----------------

The layout flow is limited to 40,000 cells a block, so the whole design (566,769 cells) and a whole lane (255,930 cells) cannot be laid out in one piece. At closure every unit is laid out by itself, from the same RTL, with one layout configuration (``syn/config.mk``) and the constraints above. The top module and its parameters are given on the command line, for example ``make pnr UNIT=bhr_bmu PARAMS=PATTERNS=16``, and the netlist comes from ``make synth`` with the same top and parameters.

.. list-table::
   :header-rows: 1
   :widths: 22 18 15 45

   * - Module
     - Size
     - Cells
     - Notes
   * - ``bhr_ingress``
     - whole
     - 10,347
     - Holds the two sample stores (4 macros)
   * - ``bhr_bmu``
     - ``PATTERNS=16``
     - 30,080
     - Measured by ``make synth TOP=bhr_bmu SYNTH_PARAMS=PATTERNS=16 SYNTH_UNITS=``. ``PATTERNS=20`` gives 37,267 cells, too close to the limit.
   * - ``bhr_lane_acs``
     - whole
     - about 3,000
     - Laid out twice, with ``BACKWARD=0`` and ``BACKWARD=1``
   * - ``bhr_lane_llr``
     - whole
     - 8,076
     -
   * - ``bhr_merge``
     - whole
     - 6,527
     -
   * - ``bhr_coef``
     - whole
     - 31,481
     - With the converter and the coefficient RAM (4 macros). Synthesized alone (``make synth TOP=bhr_coef SYNTH_UNITS=``) it comes to 36,729 cells, because no logic is shared with its neighbours.
   * - ``bhr_csr``
     - whole
     - 702
     -

Note these limits of the plan:

- A BMU with 16 pattern units drives its parity and snapshot nets into half the loads of the full unit. Its pattern units are identical, so the layout shows every path of one pattern unit, but the fan-out of these nets must be judged from ``make synth`` or removed by registering the selected coefficients in the BMU.
- The lane's own logic (step control and the alpha buffer with its four macros) is not laid out. A lane with fewer pattern units would feed constant branch costs into its ACS units, which would then be built far smaller than the real ones, so it is no substitute.
- Paths between units are checked only in ``make synth`` and through the port budgets of the constraints. A unit laid out alone gives 30% of the period to each side of every port, which is stricter than most internal ports need.

Each layout is run at the slow and fast corners of the platform (``CORNERS = WC BC``). The configuration takes the design name, the parameters and the netlist from the command line, and keeps to the variables of the OpenROAD flow.
