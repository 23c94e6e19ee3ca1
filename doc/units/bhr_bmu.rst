Branch metric unit
==================

``bhr_bmu`` turns one record stream into the 32 branch costs of a trellis step every cycle. Each lane holds four of them, one for each of the streams FA, F, BA and B. The unit runs the record through 32 pattern units (``bhr_bmu_pattern``) that compute the costs in parallel, and forms the one-sided a-priori term in a shared part beside them. The arithmetic is the one given in *Interface specification*, section Branch cost, bit for bit.

There is no valid signal, stall or enable. A record enters every cycle and its costs leave exactly ``BMU_LAT`` (8) cycles later. Records of invalid jobs pass through like any other, and the lane ignores their costs.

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
     - Branch cost gamma(p) of every pattern p, in cycle t + 8
   * - ``apri_o``
     - out
     - ``logic signed [GAMMA_W:0]``
     - Signed a-priori term a_s of the step (+a, -a or 0), in cycle t + 8

The parameter ``PATTERNS`` (default ``NPAT``) builds only patterns 0 to ``PATTERNS``-1, so that the layout can run the unit at a reduced size from the same RTL. The costs of the patterns that are not built read 0.

Pipeline
--------

Stage k is the register that holds a record k cycles after it was presented. Each stage holds at most one multiply or one wide sum. A coefficient is taken from ``snap_i`` into a register of its pattern unit one stage before the stage that uses it, selected with the parity of the record that will use it. The selects then fan out in parallel with the arithmetic of the stage before, and the snapshot bus, which comes from the coefficient bank across the die, ends in a register. The means are the exception: the noise stage reads them with ``parity_i`` directly, because the record has no earlier stage.

.. list-table::
   :header-rows: 1
   :widths: 8 40 18 14 20

   * - Stage
     - Work in each pattern unit
     - Register (bits)
     - Taken for the next stage
     - Shared part
   * - 1
     - Noise n0, n1, n2 from the record and the means (n1, n2 zero without context)
     - 3 x 12
     - t1, t2
     - parity, flat, LLR
   * - 2
     - t1 and t2 times the low six bits (unsigned) and the high six bits (signed) of n1 and n2
     - 4 x 18, n0
     -
     -
   * - 3
     - Rounded prediction r = (q + 64) >>> 7, with q = t1 n1 + t2 n2 summed from the four parts
     - 17, n0
     -
     - SA
   * - 4
     - E = min(\|8 n0 - r\|, 8191)
     - 13
     - rm
     - \|lambda\| x SA >> 4
   * - 5
     - s = E x E
     - 26
     - rs, lterm
     - cap at ``APRI_CAP``, steer to one half
   * - 6
     - s x rm
     - 34
     -
     - C + a for each half
   * - 7
     - Shift by rs, decide the cap, and form l + a from lterm and the a-priori term
     - 11, 1 and 12
     -
     -
   * - 8
     - gamma = a on flat steps, else C + a when capped, else shifted + (l + a)
     - 12 (``gamma_o``)
     -
     - ``apri_o``

The coefficients of a record presented in cycle t are read from ``snap_i`` in cycles t to t + 5: the means and taps in cycle t, SA in t + 3, rm in t + 4, and rs and lterm in t + 5. The snapshot of a parity must not change while any record of that parity is in those cycles. The ingress guarantees this by holding a sector's first beat until every slot of the sector two before it has finished with the snapshot.

Arithmetic
~~~~~~~~~~

The widths follow the true operand ranges rather than the full products of the port widths:

* The noise lies in -1535 to 1532 and fits 12 bits. Each tap product is split at bit 6 of the noise. The low part (t times 0 to 63) and the high part (t times -24 to 23) each fit 18 bits and end in a short carry chain.
* Stage 3 adds 64 times the high parts, the low parts and the rounding constant 64 in one sum. \|q\| is at most 6,287,360, so the sum fits 24 bits, and r = (q + 64) >>> 7 fits 17 bits.
* e = 8 n0 - r and -e = r - 8 n0 are formed side by side, and the sign of e picks the one that is not negative. No negation follows a carry chain. The magnitude saturates at 8191 before it is registered, so the square is an unsigned 13 x 13 multiply of 26 bits.
* s x rm is at most 8191^2 x 255 and fits 34 bits. After the shift by rs, any bit at or above bit 11 means the cost is capped, because C is 2047.
* The a-priori product \|lambda\| x SA is at most 32 x 4095 and fits 17 bits before the shift by four.

The last two stages split min(C, x + l) + a, where x is the shifted product, l is lterm and a the a-priori term of the pattern's half. The sum is C + a when x + l > C and x + (l + a) otherwise. Stage 7 decides the cap from x and l and forms l + a, the shared part forms C + a, and stage 8 only adds and selects. On flat steps the result is a, so the channel cost is 0 and the a-priori term still applies. The term goes to the patterns with p[0] = 1 when lambda > 0 and to those with p[0] = 0 when lambda < 0, and ``apri_o`` carries the same value with the sign of lambda.

Reset
-----

The pipeline registers have no reset and nothing depends on their initial values. After reset, ``gamma_o`` and ``apri_o`` hold arbitrary values for 8 cycles and then follow the records, which the lane presents every cycle. The assertions are held off for those 8 cycles by a simulation-only shift register.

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
     - Every built pattern's cost minus its share of ``apri_o`` lies in 0 to ``COST_CAP``
   * - ``a_flat_equal``
     - On a flat step, every built pattern's cost equals its share of ``apri_o``
   * - ``a_apri_cap``
     - \|``apri_o``\| is at most ``APRI_CAP``
   * - ``a_prior_one_sided``
     - The a-priori term goes to at most one half of the patterns
   * - ``a_prediction_fits``
     - The prediction sum of stage 3 equals the same sum taken two bits wider
   * - ``a_gamma_reference``
     - Stage 8 of every pattern equals a reference that forms min(C, x + l) in stage 7 and adds a, or 0 on flat steps, in stage 8
   * - ``a_capped_sum``
     - The shared C + a matches the a-priori term it goes with
   * - ``a_latency``, ``a_prior_stage``, ``a_patterns``, ``a_gamma_width``, ``a_cost_width``, ``a_log_width``, ``a_error_shift``
     - Elaboration checks of the stage count against ``BMU_LAT``, of ``PATTERNS``, of the cost widths and of the error fraction

Timing and size
---------------

The unit takes one record every cycle and has a fixed latency of 8 cycles. The table gives the synthesis figures of the eight instances in the whole design (``make synth``, 600 MHz, ASAP7 RVT cells at the slow corner, before layout).

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells (8 instances)
     - 533,568, of which 78,736 are register bits (about 2,080 cells a pattern)
   * - Slack in the synthesis report, times rm (stage 6)
     - -280 ps
   * - Square (stage 5)
     - -167 ps
   * - Tap products (stage 2)
     - -138 ps
   * - All other stages
     - met

The multiply stages are timed by the report with its longer wires. Synthesis builds their carry chains for its own estimate of the layout, in which the whole design misses the clock by 76 ps, so these figures move by about 100 ps between runs whenever any source changes. Note that no stage holds more than one multiply and that every coefficient select is off these paths.
