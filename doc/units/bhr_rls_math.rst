RLS arithmetic
==============

``bhr_rls_math`` computes one recursive least squares update of a pattern entry. It takes the source entry, the candidate's three samples, the forgetting exponent K and the sector's captured controls, and returns the entry to write back: the updated entry, or on divergence the source entry with P11 = P22 = delta and P12 = 0. The arithmetic is the one given in *Interface specification*, section *RLS arithmetic*, bit for bit.

The unit sits inside ``bhr_rls``, which reads the source entry from the bank RAM in the issue check cycle c, presents it in cycle c+1 and writes the result in cycle c+32. The unit takes an update in every cycle, never stalls and has a fixed latency of ``ADAPT_WB_LAT`` - 1 = 31 cycles from ``valid_i`` to ``valid_o``.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Contents
   * - ``bhr_rls_math``
     - Input registers, noise and regressor, means, prediction error, variance, taps, divergence and the write-back entry
   * - ``bhr_rls_gain``
     - P x, the quadratic form s, the reciprocal and the gains
   * - ``bhr_rls_recip``
     - Denominator d, its msb, the table index and the reciprocal R, and the gain shift h
   * - ``bhr_rls_pupdate``
     - The two steps of the P update and the checks of A', B' and C'
   * - ``bhr_rls_pp``
     - Partial products of a signed or unsigned multiply, with a constant row for the sign handling
   * - ``bhr_rls_csa``
     - Tree of 3:2 compressors that reduces rows to a carry-save pair
   * - ``bhr_rls_add``
     - Carry-propagate adder split into registered segments, which can drop its low result bits
   * - ``bhr_prefix_add``
     - Parallel-prefix adder of one segment, and of the denominator d
   * - ``bhr_rls_delay``
     - Delay line for the fields that ride along the pipeline

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 6 26 50

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk_i``
     - in
     - ``logic``
     - Clock
   * - ``rst_ni``
     - in
     - ``logic``
     - Reset, active low. Clears the valid pipeline only
   * - ``valid_i``
     - in
     - ``logic``
     - An update is presented, in cycle c+1
   * - ``state_i``
     - in
     - ``bhr_rls_state_t``
     - Source entry, straight from the RAM
   * - ``samples_i``
     - in
     - ``logic signed [2:0][SAMPLE_W-1:0]``
     - Element j is y[k-j]
   * - ``forget_k_i``
     - in
     - ``logic [FORGET_K_W-1:0]``
     - K, already clamped to 6 to 12
   * - ``cfg_i``
     - in
     - ``bhr_rls_cfg_t``
     - The sector's controls. Only ``p_limit``, ``var_floor``, ``var_ceil`` and ``delta`` are read
   * - ``side_i``
     - in
     - ``logic [SIDE_W-1:0]``
     - Carried unchanged to ``side_o``
   * - ``valid_o``
     - out
     - ``logic``
     - The result is presented, 31 cycles after ``valid_i``
   * - ``state_o``
     - out
     - ``bhr_rls_state_t``
     - Entry to write
   * - ``diverge_o``
     - out
     - ``logic``
     - The update diverged and ``state_o`` is the divergence write
   * - ``side_o``
     - out
     - ``logic [SIDE_W-1:0]``
     - ``side_i`` of the same update

Pipeline
--------

Stage n is the register that holds an update n cycles after ``valid_i``. The inputs are registered in stage 1 before any logic, because ``state_i`` comes from the RAM macro late in the cycle. Every product is formed as partial products that a tree of 3:2 compressors reduces to a carry-save pair in one stage, and the carry-propagate add that follows is split into registered segments of at most 26 bits. Constants, rounding terms and added fields enter the trees as extra rows, so that a step such as T' = T + ((g e + 2^13) >>> 14) costs one tree and one split add.

.. list-table::
   :header-rows: 1
   :widths: 10 60 30

   * - Stage
     - Work
     - Result (bits)
   * - 1
     - Input registers
     - entry, samples, K, controls
   * - 2
     - N_j = y_j 2^14 - M_j
     - 3 x 25
   * - 3
     - x_j = (N_j + 2^9) >>> 10, and -x1, -x2 from (~N_j + 2^9) >>> 10
     - 5 x 15
   * - 3 to 5
     - M_j' = (M_j 2^K + N_j + 2^(K-1)) >>> K: M_j 2^K and 2^(K-1) formed as stage 1 is registered, then one 3:2 level and the first add segment, second segment, then shift
     - 3 x 24
   * - 4 to 6
     - e = (x0 2^22 + T1 (-x1) + T2 (-x2) + 2^21 - 1) >>> 22: tree, two add segments
     - 17
   * - 4 to 7
     - pi1 = A x1 + B x2 + 2^11 and pi2 = B x1 + C x2 + 2^11: trees, two add segments, then >>> 12 and sat32
     - 2 x 32
   * - 7 to 11
     - V' = (V (2^K - 1) + e^2 + 2^(K-1)) >>> K: tree, two add segments, shift and compare with the bounds in 12-bit halves, combine
     - 24 and a flag
   * - 8 to 10
     - s = x1 pi1 + x2 pi2: tree, two add segments keeping bits 22 to 46
     - 25
   * - 11 to 13
     - d = 2^28 - 2^(28-K) + (s >>> K) from bit 16 up, with K decoded one-hot and the constant formed a stage ahead, msb and index, R from ``CONV_RECIP``, h = msb + K - 28
     - 8 and 5
   * - 14 to 17
     - g_j = sat32((pi_j R + 2^(h-1)) >>> h): trees with the rounding row, two add segments, then shift and saturate, with h decoded one-hot a stage ahead
     - 2 x 32
   * - 18 to 21
     - T_j' = (T_j 2^14 + g_j e + 2^13) >>> 14: trees, two add segments, tap check
     - 2 x 24 and flags
   * - 18 to 21
     - A1, B1, C1: 32 x 32 trees, then the negated carry-save pair with the source field and the rounding constant, three add segments
     - 3 x 40
   * - 22 to 24
     - A', B', C' = (P1 (2^K + 1) + 2^(K-1)) >>> K, formed as P1 + (P1 >>> K) + bit K - 1 of P1 with K decoded one-hot a stage ahead: one 3:2 level, two add segments, then compare with ``P_LIMIT`` in 16-bit halves
     - 3 x 32 and flags
   * - 25
     - Divergence, and the entry to write
     - 240 and a flag
   * - 26 to 31
     - Padding to the write-back cycle
     -

Arithmetic
~~~~~~~~~~

A signed multiply is built with the sign bit of each row inverted and a constant row that removes the bias, and the row of a negative multiplier bit holds the complement of the multiplicand with the missing one in the constant row. No row is sign-extended across the tree.

Two steps subtract a rounded product. For the prediction error the regressors are negated in stage 3 from ~N_j, which has a carry chain of the same length as x_j, and the tree adds x0 2^22 + T1 (-x1) + T2 (-x2) + 2^21 - 1. Note the -1: x0 - floor((q + 2^21) / 2^22) equals floor((x0 2^22 - q + 2^21 - 1) / 2^22), so one add and one shift give e exactly. For A1 = A - ((g1 pi1 + 2^23) >>> 24) the product is negated in carry-save form as ~sum + ~carry + 2, and the second tree adds A 2^24 and 2^23 + 1.

A step of the form F + ((G + 2^(K-1)) >>> K) is computed as (F 2^K + G + 2^(K-1)) >>> K, which is exact because F is an integer. This folds the means, the variance and the second P step into one sum each. The variance takes -V as ~V + 1, with the 1 in the row of 2^(K-1).

The unit keeps only the bits that later steps read. The lowest six bits of every K-scaled sum are dropped, because K is at least 6. Only bits 22 to 46 of s are kept, because d is needed from bit 20 up and the constant 2^28 - 2^(28-K) has no bit below bit 16, so no carry comes from below. The msb of d is searched in bits 27 to 40 only.

The denominator and the gains shift by K and by h with one-hot codes that are decoded a stage ahead, so that only a select lies between the registered operand and the add or the saturation. Every code of K (16) and of h (32) is decoded, not only the specified ranges, so the results equal those of a plain shift in every cycle, also for updates with s < 0 and in cycles without an update. Every add segment, and the add of d, is a parallel-prefix adder whose levels are kept through synthesis (see *Synthesis*, section *Failing ends*).

The widths hold every value that the input fields can produce, not only the ranges that the specification guarantees with inputs in range: N_j 25 bits, x_j 15 bits (at most 10,240 in magnitude), the prediction error sum 39 bits, P x 47 bits, s 47 bits, the gain product 40 bits, the tap sum 48 bits, the P products 64 bits, A1 40 bits and the second P sum 52 bits. The modular arithmetic of the trees is then exact.

Divergence
~~~~~~~~~~

The update diverges when any of these holds, and ``diverge_o`` is then high:

* s < 0, the sign bit of stage 10;
* T1' or T2' outside -2^22 < T' < 2^22, that is bits 22 and up of T' not all equal, or T' = -2^22;
* A' or C' negative, or above ``P_LIMIT``;
* B' outside the signed 32-bit range;
* V' below ``VAR_FLOOR`` or above ``VAR_CEIL``.

A kept update writes T1', T2', M0', M1', M2', V', A', B' and C', each of which then fits its field. A divergence writes the source fields with P11 = P22 = ``delta`` and P12 = 0. When s < 0 the later stages compute on values that the specification leaves undefined, and their results are discarded.

The means are not saturated. M_j' lies between M_j and y_j 2^14, both of which fit 24 bits, so sat24 never acts. ``MeanFits_A`` checks this.

Note that a saturated gain always diverges. A gain of magnitude 2^31 needs \|pi\| of at least 2^28, because R is at most 255 and h at least 5, and then g pi / 2^24 is at least 2^35. Since g has the sign of pi, A1 or C1 is then negative. The saturation value of the gain therefore decides nothing at the ports.

Reset
-----

Only the valid pipeline is reset. The datapath registers have no reset and flow in every cycle, whatever ``valid_i`` is. An update whose ``valid_i`` was taken before a reset never reaches ``valid_o``, and an update presented in the first cycle after reset ends comes out 31 cycles later.

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Name
     - Check
   * - ``ValidKnown_A``, ``OutputKnown_A``
     - ``valid_i`` is never X or Z, and neither are ``state_o`` and ``diverge_o`` with ``valid_o``
   * - ``Latency_A``, ``NoExtraValid_A``
     - ``valid_o`` follows ``valid_i`` after exactly 31 cycles
   * - ``ForgetRange_A``
     - K is 6 to 12 with ``valid_i``
   * - ``MsbRange_A``, ``ShiftRange_A`` (``bhr_rls_recip``)
     - When s >= 0, the msb of d is 27 to 40 and h is 5 to 24
   * - ``TapFits_A``, ``VarFits_A``, ``Fits_A`` (``bhr_rls_pupdate``)
     - A kept T', V', A', B' or C' fits its field, checked against plain comparisons of the full-width value
   * - ``MeanFits_A``
     - Every M_j' fits 24 bits before it is truncated
   * - ``DivergeWrite_A``
     - A divergence write has P12 = 0 and P11 = P22
   * - ``MeanShift_A``, ``MeanRound_A``
     - The mean rows shifted at stage 1 equal M_j 2^K and 2^(K-1)
   * - ``KSelect_A``, ``ShiftRow_A``, ``Round_A`` (``bhr_rls_pupdate``)
     - The one-hot K selects the shifted row P1 >>> K and its rounding bit
   * - ``Step_A`` (``bhr_rls_pupdate``)
     - P1 + (P1 >>> K) + bit K - 1 of P1 equals (P1 (2^K + 1) + 2^(K-1)) >>> K computed on 64-bit integers
   * - ``KSelect_A``, ``Denominator_A`` (``bhr_rls_recip``)
     - The one-hot K and the constant formed a stage ahead give the same d as the plain shift by K and the constant of K
   * - ``ShiftSelect_A``, ``GainShift_A`` (``bhr_rls_gain``)
     - The one-hot h selects the same saturated gain as the plain shift by h - 5
   * - Elaboration checks
     - Stage plan against the latency, binary points of s and of the variance, table width, operand and segment widths

Cover points mark every cause of divergence (``QuadNegative_C``, ``Tap1Bad_C``, ``Tap2Bad_C``, ``VarLow_C``, ``VarHigh_C``, ``P11Negative_C``, ``P11OverLimit_C``, ``P22Negative_C``, ``P22OverLimit_C``, ``P12Range_C``) and the saturation of each P x and each gain (``Pi1Saturated_C``, ``Pi2Saturated_C``, ``Gain1Saturated_C``, ``Gain2Saturated_C``).

Verification
------------

The unit testbench (``dv/unit/rls_math``) holds its own reference of *RLS arithmetic*, written with 64-bit integers from the specification, and compares every output bit of every update, ``valid_o`` in every cycle included. The table below names its tests, which run under ``make test`` in both simulators. You can run one of them alone, for example with ``make test-rls_math_corners SIM=verilator``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus
   * - ``rls_math_random``
     - 200,000 updates, 80% realistic (taps near 0.5, P near 2^25, variance near 130, samples of the [16, 32, 16] target with noise of deviation 11) and 20% with every field at random, with idle gaps of random length
   * - ``rls_math_stream``
     - 200,000 updates back to back in every cycle
   * - ``rls_math_corners``
     - Every K with realistic, s < 0, saturated and zero-regressor updates. Each cause of divergence alone. Saturation of both P x and both gains. Gains that saturate within 2^22 of 2^32, with K = 6, an indefinite P and a regressor on its null cone, which the test finds by drawing up to 4,000 candidates and keeping the first that its reference marks: taken modulo 2^32, such gains would barely move the taps and P and the update would be kept, where the specification requires the divergence write. Samples at the rails, P at its maximum, negative P12, taps near plus and minus one, d with its msb at 27 and at 39. Rounding ties of x, e and the P products, and a P product one below its tie. Results exactly on and next to every divergence threshold. A reset with updates in flight and an update in the first cycle after it

A corners run fails when any of its corners was never reached, and every run fails when an update never comes out.

Timing and size
---------------

The figures below are from ``make synth TOP=bhr_rls_math SYNTH_UNITS= SYNTH_DIR=build/synth/rls_math``, at 600 MHz with 25 ps of clock uncertainty and the ASAP7 RVT cells at the slow corner, before layout. Synthesis places its logic differently whenever a source changes, so the slacks move by a few tens of picoseconds between runs.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 76,493, of which 15,575 are register bits
   * - Worst setup slack in the timing report
     - 653 ps, in the trees of the quadratic form s and of P x
   * - Worst slack of a split carry-propagate add
     - 789 ps, in the first segment of the second P step (stage 22)
   * - Period by the synthesis estimate of the layout
     - 860 ps
