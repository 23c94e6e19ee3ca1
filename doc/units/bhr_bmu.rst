Branch metric unit
==================

``bhr_bmu`` turns one record stream into the 32 branch costs of a trellis step every cycle. Each lane holds four of them, one for each of the streams FA, F, BA and B. The unit registers the record, runs it through 32 pattern units (``bhr_bmu_pattern``) that compute the channel costs in parallel, and adds the one-sided a-priori term in its last stage. The arithmetic is the one given in *Interface specification*, section Branch cost, bit for bit.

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

Stage k is the register that holds a record k cycles after it was presented. The unit registers the record first, so the pattern units start from a clean register and the lane wiring has a whole cycle. Each pattern unit then runs six stages with at most one multiply or one wide add in each.

.. list-table::
   :header-rows: 1
   :widths: 8 30 22 20 20

   * - Stage
     - Work
     - Register (bits per pattern)
     - Coefficients read
     - Shared part
   * - 1
     - Register the record
     - none
     - none
     - samples, context, parity, flat, LLR
   * - 2
     - Noise n0, n1, n2 (zero without context)
     - 3 x 12
     - m0, m1, m2
     -
   * - 3
     - Tap products t1 n1 and t2 n2
     - 2 x 23, n0 12
     - t1, t2
     -
   * - 4
     - Error e, clamped to +-4095
     - 13
     - none
     -
   * - 5
     - Square
     - 24
     - none
     -
   * - 6
     - Times rm
     - 32
     - rm
     - \|lambda\| x SA >> 4 (SA read here)
   * - 7
     - Shift by rs, add lterm, cap at ``COST_CAP``
     - 10
     - rs, lterm
     - cap at ``APRI_CAP``, steer to one half
   * - 8
     - Zero flat steps, add the a-priori term
     - 11 (``gamma_o``)
     - none
     - ``apri_o``

The parity moves along with the record, and every stage reads its own coefficients from ``snap_i`` with the parity of the record it holds. The coefficients of a record presented in cycle t are therefore read in cycles t + 1 to t + 6. The snapshot of a parity must not change while any record of that parity is in those cycles. The ingress guarantees this by holding a sector's first beat until every slot of the sector two before it has finished with the snapshot.

Arithmetic
~~~~~~~~~~

The widths follow the true operand ranges rather than the full products of the port widths:

* The noise lies in -1535 to 1532, so it fits 12 bits and never reaches -2048. A tap product therefore fits 23 bits, not 24.
* The rounding of the prediction is folded into the error sum. n0 - ((q + 512) >>> 10) equals (1024 n0 + 511 - q) >>> 10, so the error takes one three-operand add whose low ten bits only produce a carry. The error lies in -7675 to 7669.
* The error is clamped to -4095 to 4095 while it is still signed, and the square is taken of the signed value. Squaring makes the absolute value unnecessary, and the clamp catches -4096, whose square would not fit 24 bits.
* The scaled square is at most 4095^2 x 255, which fits 32 bits. After the shift by rs, any bit at or above bit 10 means the cost is capped, so the add with lterm is 11 bits wide.
* The a-priori product \|lambda\| x SA is at most 32 x 1023 and fits 16 bits before the shift by four.

Flat steps get a channel cost of 0 in stage 8 and still receive the a-priori term. The term goes to the patterns with p[0] = 1 when lambda > 0 and to those with p[0] = 0 when lambda < 0, and ``apri_o`` carries the same value with the sign of lambda.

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
   * - ``a_product_fits``
     - The tap products fit 23 bits
   * - ``a_error_clamped``
     - The clamped error lies in -4095 to 4095
   * - ``a_square_fits``
     - The square fits 24 bits
   * - ``a_latency``, ``a_patterns``, ``a_gamma_width``, ``a_cost_width``, ``a_log_width``
     - Elaboration checks of the stage count against ``BMU_LAT``, of ``PATTERNS`` and of the cost widths

Timing and size
---------------

The unit takes one record every cycle and has a fixed latency of 8 cycles. The table gives the synthesis estimate of the full unit (32 patterns) at 600 MHz on the ASAP7 RVT cells at the slow corner, before layout. The slack is that of the worst path into each stage when the unit is synthesized for speed.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells (balanced build)
     - 57,235, of which 5,972 registers (about 1,790 cells a pattern)
   * - Worst stage (tap products)
     - 503 ps of slack
   * - Other stages
     - 536 ps (times rm) to 724 ps (a-priori add) of slack
