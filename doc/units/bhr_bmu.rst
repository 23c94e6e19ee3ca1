Branch metric unit
==================

``bhr_bmu`` turns one record stream into the 32 branch costs of a trellis step every cycle. Each lane holds four of them, one for each of the streams FA, F, BA and B. The unit runs the record through 32 pattern units (``bhr_bmu_pattern``) that compute the costs in parallel, and forms the one-sided a-priori term in a shared part beside them. The arithmetic is the one given in *Interface specification*, section Branch cost, bit for bit.

There is no valid signal, stall or enable. A record enters every cycle and its costs leave exactly ``BMU_LAT`` (9) cycles later. Records of invalid jobs pass through like any other, and the lane ignores their costs.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 14 6 30 50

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
     - Reset, active low. Used by the assertions only, because the unit has no control state
   * - ``rec_i``
     - in
     - ``bhr_rec_t``
     - Step record in cycle t. The unit reads ``y0``, ``y1``, ``y2``, ``ctx1``, ``ctx2``, ``flat`` and ``apri``
   * - ``parity_i``
     - in
     - ``logic``
     - Snapshot parity of the record's job, in cycle t
   * - ``snap_i``
     - in
     - ``bhr_snap_t [2]``
     - Both detector snapshots. The unit reads ``det`` and ``ctl.sa``
   * - ``gamma_o``
     - out
     - ``logic [NPAT-1:0][GAMMA_W-1:0]``
     - Branch cost gamma(p) of every pattern p, in cycle t + 9
   * - ``apri_o``
     - out
     - ``logic signed [GAMMA_W:0]``
     - Signed a-priori term a_s of the step (+a, -a or 0), in cycle t + 9

The parameter ``PATTERNS`` (default ``NPAT``) builds only patterns 0 to ``PATTERNS``-1, so that the layout can run the unit at a reduced size from the same RTL. The costs of the patterns that are not built read 0.

Pipeline
--------

Stage k is the register that holds a record k cycles after it was presented. Every product takes two stages. Its partial products are reduced to a carry-save pair by 3:2 compressors in the first, and the pair is added in the second. No carry chain in the unit is longer than 24 bits, and the two longest sums are split: the square adds its high half for both values of the low carry and then selects, and the product with rm adds its low half in the stage of its compressors and registers the carry for the high half.

A coefficient is taken from ``snap_i`` into a register of its pattern unit one stage before the stage that uses it, selected with the parity of the record that will use it. The selects then fan out in parallel with the arithmetic of the stage before, and the snapshot bus, which comes from the coefficient bank across the die, ends in a register. The means are the exception: the noise stage reads them with ``parity_i`` directly, because the record has no earlier stage.

.. list-table::
   :header-rows: 1
   :widths: 8 40 18 14 20

   * - Stage
     - Work in each pattern unit
     - Register (bits)
     - Taken for the next stage
     - Shared part
   * - 1
     - Noise n0 and the negated noises -n1 and -n2 from the record and the means (-n1, -n2 zero without context)
     - 3 x 12
     - t1, t2
     - parity, flat, LLR
   * - 2
     - Booth rows of t1 (-n1) and t2 (-n2), the row of 1024 n0 and one constant row, reduced to a pair
     - 2 x 24
     -
     -
   * - 3
     - Add the pair, e = bits 23 to 7 of the sum
     - 17
     -
     -
   * - 4
     - Saturated magnitude E and the rows of its square, reduced to a pair
     - 2 x 26
     - rm
     - SA
   * - 5
     - Add the pair of the square, s
     - 26
     -
     -
   * - 6
     - Rows of s x rm reduced to a pair, low 16 bits added
     - 16, 1 and 2 x 18
     - rs, lterm
     - Rows of \|lambda\| x SA reduced to a pair
   * - 7
     - High 18 bits of s x rm added with the registered carry
     - 34
     -
     - Add the pair, shift by four, cap at ``APRI_CAP``, steer to one half
   * - 8
     - Shift by rs and cap at C, and form l + a from lterm and the a-priori term
     - 12 and 13
     -
     - a for each half, delayed
   * - 9
     - gamma = a on flat steps, else min(C, x) + (l + a)
     - 13 (``gamma_o``)
     -
     - ``apri_o``

The coefficients of a record presented in cycle t are read from ``snap_i`` in cycles t to t + 6: the means and taps in cycle t, SA and rm in t + 4, and rs and lterm in t + 6. The snapshot of a parity must not change while any record of that parity is in those cycles. The ingress guarantees this by holding a sector's first beat until every slot of the sector two before it has finished with the snapshot.

Arithmetic
~~~~~~~~~~

The widths follow the true operand ranges rather than the full products of the port widths:

* The noise lies in -1535 to 1532 and fits 12 bits. The taps multiply -n1 and -n2, which come from the same subtraction with its operands swapped, so no negation is needed later.
* Stage 2 sums X = 1024 n0 + t1 (-n1) + t2 (-n2) + 63. Because 1024 n0 is a multiple of 128, X >>> 7 equals 8 n0 - ((q + 64) >>> 7), which is the error e of the specification. \|X\| is at most 7,859,263, so X fits 24 bits and e fits 17 bits.
* Each tap product has six radix-4 Booth rows of 13 bits, one for every digit of the negated noise. A negative digit inverts its row, and the missing +1 is a bit of the next row (of a row of its own for the last digit). The top bit of every row is inverted, as is the sign bit of the row of n0, and the constants that this leaves form one constant row together with the 63. The 16 rows take six levels of compressors.
* When e is negative its complement m is \|e\| - 1, and m equals e otherwise. E saturates at 8191 when m reaches 8191 for a negative e, or when e exceeds 8191. The square is formed from the low 13 bits of m, forced to all ones on saturation. It uses every cross product once, doubled, which gives 13 rows, and a 14th row of 2m + 1 completes (m + 1) squared when e is negative and not saturated. No increment or negation follows a carry chain.
* s x rm has eight rows of s and fits 34 bits. Every row is positive, so the pair adds up to the product without a lost carry. C is 4095 (2^12 - 1), so after the shift by rs the quadratic term is capped exactly when a bit at or above bit 12 is set. That bit is found by masking s x rm above bit 12 + rs, the shifter only forms the low 12 bits, and the capped term is those bits ORed with the mask result.
* The a-priori product uses the complement of a negative lambda in the same way, with a sixth row of SA. \|lambda\| x SA is at most 32 x 4095 and fits 17 bits before the shift by four.

The last two stages form min(C, x) + l + a, where x is the shifted product, l is lterm and a the a-priori term of the pattern's half. Stage 8 caps x and forms l + a beside it, and stage 9 adds the two parts in one 13-bit add and selects. The channel cost min(C, x) + l lies in 0 to C + L, where L = 1023 (``LTERM_MAX``) is the largest lterm, so gamma lies in 0 to C + L + A = 7166. On flat steps the result is a, so the channel cost is 0 and the a-priori term still applies. The term goes to the patterns with p[0] = 1 when lambda > 0 and to those with p[0] = 0 when lambda < 0, and ``apri_o`` carries the same value with the sign of lambda.

Reset
-----

The pipeline registers have no reset and nothing depends on their initial values. After reset, ``gamma_o`` and ``apri_o`` hold arbitrary values for 9 cycles and then follow the records, which the lane presents every cycle. The assertions are held off for those 9 cycles by a simulation-only shift register.

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Name
     - Check
   * - ``a_parity_known``
     - ``parity_i`` is never X or Z outside reset
   * - ``a_gamma_low``, ``a_gamma_high``
     - Every built pattern's cost minus its share of ``apri_o`` lies in 0 to ``COST_CAP`` + ``LTERM_MAX``
   * - ``a_flat_equal``
     - On a flat step, every built pattern's cost equals its share of ``apri_o``
   * - ``a_apri_cap``
     - \|``apri_o``\| is at most ``APRI_CAP``
   * - ``a_prior_one_sided``
     - The a-priori term goes to at most one half of the patterns
   * - ``a_error_fits``, ``a_error_pair``
     - The sum of stage 2 fits 24 bits, and its pair adds up to it modulo 2^24
   * - ``a_square_pair``
     - The pair of stage 4 adds up to E squared
   * - ``a_scaled``
     - The sum that enters stage 7 equals the square of stage 5 times its rm
   * - ``a_gamma_reference``
     - Stage 9 of every pattern equals a reference that forms min(C, x) + l from the full shifted product in stage 8 and adds a, or 0 on flat steps, in stage 9
   * - ``a_latency``, ``a_prior_stage``, ``a_prior_rows``, ``a_patterns``, ``a_gamma_width``, ``a_cost_width``, ``a_log_width``, ``a_error_shift``, ``a_sum_width``, ``a_noise_width``, ``a_tree_rows``, ``a_digits``
     - Elaboration checks of the stage count against ``BMU_LAT``, of ``PATTERNS``, of the cost widths (C fills its 12 bits, L covers the lterm field, and C + L + A fits ``GAMMA_W``), of the error fraction and sum width, and of the rows of the compressor trees

Timing and size
---------------

The unit takes one record every cycle and has a fixed latency of 9 cycles. The table gives the synthesis figures of the unit alone with 16 pattern units, measured by ``make synth TOP=bhr_bmu SYNTH_PARAMS=PATTERNS=16 SYNTH_UNITS= SYNTH_DIR=build/synth/bmu16`` (600 MHz, ASAP7 RVT cells at the slow corner, before layout).

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 39,414, of which about 2,420 in each pattern unit and 690 in the shared part
   * - Worst setup slack, timing report, after 25 ps of clock uncertainty
     - +200.1 ps (stage 6, the rows of s x rm and the low half of their sum)
   * - Worst setup slack of every other stage
     - at least +215.8 ps (stage 4), and above +385 ps in stages 8 and 9
   * - Cells of the eight instances in the full design (``make synth``)
     - 645,488
   * - Worst setup slack in the full design (``make synth``)
     - +24.7 ps (stage 4, the magnitude and the rows of its square)

Each stage keeps at least 200 ps of the period in the unit alone, because the full design times longer wires and its figures move by 100 ps or more between runs. The carry-save stages cost about 350 cells more in each pattern unit than products that end in one stage.
