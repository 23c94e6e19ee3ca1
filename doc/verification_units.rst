Unit testbenches
================

The branch metric unit (``bhr_bmu``), the detection lane (``bhr_lane``) and the register block (``bhr_csr``) have testbenches of their own, because the top-level tests reach their corners only rarely. Each testbench drives its unit through the ports described in *Design notes* and compares every output with the transaction model (``bhr_model_pkg``), which is written from *Interface specification*. No expected value is taken from the RTL.

Each testbench top holds the clock, the unit and a signal bundle (``bmu_if`` or ``lane_if``). A test class drives and checks the bundle. Stimulus comes from a random source of the testbench's own (``unit_random`` in ``unit_tb_pkg``), seeded by the ``+seed`` plusarg, so a seed gives the same cycles in the team simulator and in Verilator.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Package
     - Contents
   * - ``unit_tb_pkg``
     - The random source, coefficient and snapshot generators, and the conversion of a port snapshot to the model's
   * - ``bmu_tb_pkg``
     - BMU corners, the predictor built on the model's ``step_gammas`` and ``apri_signed``, the covergroup and the test class ``bmu_test``
   * - ``lane_plan_pkg``
     - Test profiles, sectors with their expected results, the slot schedule of one lane and the snapshot spans
   * - ``lane_tb_pkg``
     - Lane corners, covergroups and the test class ``lane_test``

The file lists are ``dv/unit/tb_bmu.f`` and ``dv/unit/tb_lane.f``, because the build takes a testbench's file list from a folder directly below ``dv/``.

Running the tests
-----------------

The tests are listed in ``dv/unit.mk``. You run one with ``make test-NAME``, and under Verilator with ``make test-NAME SIM=verilator``. Each test prints its progress, the number of times it reached each corner, and ``TEST PASSED`` or ``TEST FAILED``. A mismatch is printed with the test name, the seed, the cycle and the stimulus. The first 20 mismatches are shown, and a run stops with ``TEST FAILED`` at the 1000th. A design that is wrong in every cycle also fails its own assertions in every cycle, and a full run would then write gigabytes of messages.

.. list-table::
   :header-rows: 1
   :widths: 22 28 50

   * - Test
     - Plusargs
     - Stimulus
   * - ``bmu_random``
     - ``+test=random``
     - Random records and snapshots, parity runs of every kind
   * - ``bmu_corners``
     - ``+test=corners``
     - Directed phases for the corners in the BMU table below
   * - ``bmu_parity``
     - ``+test=parity``
     - Parity alternating every cycle, and one parity in use while the other snapshot changes every cycle
   * - ``lane_random``, ``lane_random_odd``
     - ``+profile=random``, ``+lane=0`` or ``1``
     - 300 random sectors of up to 8 windows, random slot spacing, the first slot after an idle lane
   * - ``lane_back_to_back``
     - ``+profile=back_to_back``
     - Sectors of 10 to 30 windows, every slot exactly 64 cycles after the one before
   * - ``lane_corners``
     - ``+profile=corners``
     - Short and one-window sectors, a-priori LLRs at both extremes, erasure bursts across window edges, snapshots released at the last legal cycle
   * - ``lane_reset``
     - ``+profile=reset``
     - Four runs of 40 sectors, the first three cut by a reset while a B job forms LLRs

A test also fails when a corner that it requires was never reached, so that a change in the stimulus cannot quietly remove a check. The covergroups (``bmu_cg``, ``slot_cg`` and ``llr_cg``) record the same corners for ``make coverage``.

BMU testbench
-------------

The testbench (``tb_bmu``) presents a new record and a random parity in every cycle and checks all 32 costs and the signed a-priori term exactly ``BMU_LAT`` cycles later. The expected values are those of the model for the snapshot copy named by the record's parity.

A second instance built with ``PATTERNS`` = 16, the size at which the layout runs the unit, takes the same inputs. Its costs of patterns 0 to 15 and its a-priori term are checked against the same expected values, and its costs of patterns 16 to 31 must read 0.

A snapshot copy is changed only after it has gone unused for ``BMU_LAT`` + 1 cycles, which is the slot rule of *Design notes* applied to single records. While one parity is in use, the other copy is often given a new value in every cycle, and it is then taken into use in the first cycle the rule allows. A unit that reads the coefficients with the wrong parity, or with the parity of a later record, therefore sees changing values and fails.

Coefficients are drawn over their whole ranges: means often at the rails, taps near plus or minus one and at the rails, ``rm`` from 128 to 255, ``rs`` from 0 to 31, ``lterm`` from 0 to 1023 and ``SA`` over its full width. The erase, known and gap fields of each record are random, because the unit must ignore them.

The cost corners are judged on the model's own whitened error and quadratic term (s * rm) >> rs, before the cap C = ``COST_CAP``. L is the largest ``lterm`` (1023) and A is ``APRI_CAP``. For the cap phase of ``bmu_corners``, the testbench fixes one record and builds both snapshot copies for it, so that each pattern puts its quadratic term at C - 1, C, C + 1, above C, below C, or just under C with an ``lterm`` that lifts the sum past C. Each pattern takes an ``lterm`` of 0, L or a random value. The record is then repeated with random a-priori values, parities and flat flags.

.. list-table:: BMU corners
   :header-rows: 1
   :widths: 32 68

   * - Corner
     - Reached when
   * - ``CORNER_SATURATED``
     - The whitened error of some pattern exceeds its limit
   * - ``CORNER_AT_LIMIT``
     - The error magnitude of some pattern equals the limit or the limit plus one
   * - ``CORNER_SQUARE_BELOW_CAP``, ``CORNER_SQUARE_AT_CAP``, ``CORNER_SQUARE_ABOVE_CAP``
     - The quadratic term of some pattern is C - 1, C or C + 1
   * - ``CORNER_SQUARE_CAPPED``
     - The quadratic term of some pattern exceeds C
   * - ``CORNER_CAPPED_LTERM_ZERO``, ``CORNER_CAPPED_LTERM_MAX``
     - A pattern whose quadratic term exceeds C has an ``lterm`` of 0 (cost C) or of L (cost C + L)
   * - ``CORNER_SUM_OVER_CAP``
     - A pattern whose quadratic term is at most C has a quadratic term plus ``lterm`` above C, where a cap on the sum would give a lower cost
   * - ``CORNER_COST_INNER``
     - Some pattern has a non-zero error below the limit and a quadratic term below C
   * - ``CORNER_GAMMA_MAX``
     - Some pattern has a branch cost of C + L + A, the largest that the unit puts out
   * - ``CORNER_FLAT``, ``CORNER_FLAT_CAPPED``
     - Flat step, and a flat step on which some pattern would otherwise cost C + L
   * - ``CORNER_NO_CONTEXT``, ``CORNER_CONTEXT1_ONLY``
     - Both context flags low, only ``ctx1`` high
   * - ``CORNER_APRI_MIN``, ``CORNER_APRI_ZERO``, ``CORNER_APRI_MAX``, ``CORNER_APRI_CAPPED``
     - Lambda of -32, 0 or +31, and an a-priori term at ``APRI_CAP``
   * - ``CORNER_SA_ZERO``, ``CORNER_SA_MAX``
     - A non-zero lambda with ``SA`` at 0 or at its maximum
   * - ``CORNER_PARITY_SWITCH``, ``CORNER_OTHER_CHANGED``, ``CORNER_SNAPSHOT_AT_HOLD``
     - The parity differs from the cycle before, the other copy changed while the record was in the pipeline, a copy changed in the first cycle the rule allows

Every BMU test requires every corner.

Lane testbench
--------------

The testbench (``tb_lane``) plays one lane of the block. It builds a run of sectors, places them at window positions with three empty positions after each sector, and starts a slot for every position of its lane (``+lane``). The jobs of each slot, their parities, the ``from_acq`` flags and the window descriptor follow the slot table of *Design notes*. Sector s of a run uses snapshot parity s mod 2, counted from a random first parity. The first slot of a run starts in the first cycle after reset or up to 16 cycles after it. In the random profile and in the first and third runs of ``lane_reset`` it starts only after the lane has idled for ``SLOT_SPAN`` to 2 ``SLOT_SPAN`` cycles, so that a slot timetable that ran on from reset would put out a descriptor or LLRs that no slot asked for.

For a slot started in cycle T, the record of step c of each valid job is presented in cycle T + ``REC_LAT`` + c. Records of jobs that are not valid, records outside these cycles and ``slot_i`` outside cycle T are random, as are the erase, known and gap fields of every stream but B. The ``from_acq`` flags of jobs that are not valid are driven low.

A sector's snapshot is held from a random cycle before the first slot that runs one of its jobs, at the latest that slot's start, until cycle T + ``SLOT_SPAN`` - 1 of the last such slot, or until a random later cycle. Between two sectors of one parity the copy holds random values that change every four cycles.

Expected values are computed per sector when the run is planned. The testbench runs the windowed recursions of *Interface specification* with the model's ``step_gammas``, ``forward_step``, ``backward_step``, ``app_of``, ``llr_of`` and ``app_magnitude_of``, padding steps included, and checks every sector bit against the model's own ``detect``. The padding bits of a short last window are expected to follow the same formulas. The plan also fails when the metrics of one step spread over 2^(``METRIC_W`` - 1) or more, because the modulo arithmetic of the specification would then no longer be exact. The widest spread of the plan is printed before the run starts.

.. list-table:: Lane checks
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - Window descriptor
     - Exactly one ``win_valid_o`` per slot, in slot order, with ``win_o`` equal to ``b_win`` of the slot and ``empty`` equal to the inverse of ``b_valid``
   * - LLR order
     - 64 LLRs for every valid B job and none otherwise, in slot order, with ``llr_idx_o`` from 63 down to 0, each in a later cycle than the window descriptor of its slot
   * - LLR values
     - ``ext``, ``dec`` and ``appmag`` equal the model. ``y``, ``erase``, ``known`` and ``gap`` equal the B record of the bit
   * - Known valids
     - ``win_valid_o`` and ``llr_valid_o`` are never unknown after reset
   * - Reset
     - Both valids are low while ``rst_ni`` is low, and nothing of the cut run comes out after it
   * - End of run
     - Every expected window and LLR arrived, and nothing arrived in the 200 cycles after the last one

.. list-table:: Lane corners
   :header-rows: 1
   :widths: 32 68

   * - Corner
     - Reached when
   * - ``CORNER_BACK_TO_BACK``
     - A slot starts exactly 64 cycles after the one before. ``lane_back_to_back`` also requires a run of 40 such slots
   * - ``CORNER_ALL_JOBS``, ``CORNER_F_FROM_ACQ``, ``CORNER_B_FROM_ACQ``
     - A slot with all four jobs valid, and F or B starting from an acquisition
   * - ``CORNER_ONE_WINDOW``, ``CORNER_SHORT_LAST``
     - A B job over a one-window sector, or over a last window shorter than 64 bits
   * - ``CORNER_APRI_MIN``, ``CORNER_APRI_MAX``, ``CORNER_FLAT_AT_EDGE``
     - A checked bit with lambda at -32 or +31, and a flat bit at index 0 or 63 of its window
   * - ``CORNER_EXT_SATURATED``, ``CORNER_EXT_INNER``
     - Checked LLRs both at and inside the output clamp
   * - ``CORNER_RELEASE_AT_SPAN``, ``CORNER_SNAPSHOT_CHANGE_0``, ``CORNER_SNAPSHOT_CHANGE_1``
     - A snapshot released at T + ``SLOT_SPAN``, and a sector's snapshot taken into each copy
   * - ``CORNER_PARITY_SWITCH``
     - A slot whose jobs use the other parity than the slot before
   * - ``CORNER_RESET_IN_FLIGHT``
     - A reset while LLRs are outstanding (``lane_reset`` only)
   * - ``CORNER_METRIC_WRAP``
     - A B job over a sector whose metrics exceed 2^``METRIC_W``, so that the unit's metrics wrap
   * - ``CORNER_WIDE_SPREAD``
     - A B job over a sector whose metrics of one step spread over 2^(``METRIC_W`` - 2) or more, which metrics one bit narrower could not hold
   * - ``CORNER_GAMMA_MAX``
     - A checked bit whose step has a branch cost of C + L + A
   * - ``CORNER_IDLE_START``
     - The first slot of a run starts ``SLOT_SPAN`` cycles or more after reset (``lane_random``, ``lane_random_odd`` and ``lane_reset`` only)

``lane_back_to_back`` has no one-window sectors, so it does not require the one-window, a-priori and parity switch corners.

Mutation probe
--------------

The mutation probes of the BMU, the lane and the control units are described in *Verification*, section *Mutation probe*.

Limits
------

The lane testbench plays one lane, so two lanes sharing a snapshot are seen only at the top level. The BMU testbench keeps ``ctx2`` low whenever ``ctx1`` is low, as the record streams do. Neither testbench checks outputs in the cycles for which no record or slot was presented, where the port descriptions promise nothing.

Register block
--------------

The testbench (``tb_csr``) drives ``bhr_csr`` alone and plays the bank, the ingress, adaptation and the merge. Its tests are listed in *bhr_csr*, section *Testbench*. The expected values come from two models in ``csr_tb_pkg``, written from *Interface specification*, sections *Statistics* and *Sector quality*. The counter model keeps every event with its event cycle and every clear with its completing cycle, and answers a read completing in cycle r with the events of cycles up to r - 4 that are not older than three cycles before the last clear. The quality model keeps every sector's APP magnitudes and the threshold writes, and answers with the last sector whose last transfer was 32 or more cycles before the read.

The register header is compiled into the testbench with DPI-C, so ``csr_map`` checks the header, which is generated from the specification, against the register package of the RTL. A check that finds a package word missing from the header, or a header field that the package does not have, fails. Stimulus comes from the simulator's own ``$urandom``, seeded by ``+seed``, so the two simulators run different cycles from one seed.
