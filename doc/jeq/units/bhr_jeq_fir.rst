bhr_jeq_fir
===========

The joint FIR filters each group of four symbols with ten taps per reader and gives y at full precision and the 8-bit output o. It takes one group a cycle and never stalls.

Interface
---------

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Port
     - Dir
     - Meaning
   * - ``hdr_i``, ``u_i[r]``, ``end_i``
     - in
     - Record of the interpolators: a group with four u of each reader, or an end record
   * - ``coef_i``
     - in
     - The twenty coefficients (index j for reader 1's tap j, 10 + j for reader 2's) of the group on ``hdr_i`` in the same cycle
   * - ``hdr_o``, ``y_o``, ``out_o``, ``end_o``
     - out
     - Filtered record, three cycles after it was on ``hdr_i``

Each unit passes every record on exactly once and in order. End records and idle cycles pass through unchanged.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Stage
     - Work
   * - input
     - Each reader's 13 symbols 4g - 9 to 4g + 3 are formed from the nine held symbols and the group's four, and registered with ``coef_i``. The held symbols are zero for group 0, so nothing of the sector before enters
   * - 1
     - The 80 products of a coefficient and a symbol
   * - 2
     - Each lane's twenty products are summed twice, with 32 and with 32 + 512 added, and y = sat16(sum >>> 6) and o = sat8(sum' >>> 10) are registered

o comes from the sum rather than from y: sat8((y + 8) >>> 4) equals sat8((sum + 32 + 512) >>> 10) for every sum, also when y saturates.

Coefficients
------------

The LMS drives ``coef_i`` for the group that is on ``hdr_i`` in the same cycle, and the FIR registers it with the group's symbols, so the group enters the multiply stage with it in the next cycle.

.. list-table:: Timing towards the LMS and the Viterbi
   :header-rows: 1

   * - Signal
     - Cycle
   * - ``coef_i`` of group g
     - the cycle group g is on ``hdr_i``
   * - ``y_o``, ``out_o`` of group g
     - three cycles after group g was on ``hdr_i``

Synthesis
---------

Synthesized alone at 1,562 ps (``make synth TOP=bhr_jeq_fir``, ASAP7 RVT cells at the slow corner), the unit has 34,306 cells, 2,773 of them registers, and a worst setup slack of +428 ps. The longest internal path, 958 ps by the layout estimate, runs from a product through the twenty-term sum into the o register.

Assertions
----------

``GroupInOrder_A``, ``SectorStartsAtZero_A`` and ``EndCountsGroups_A`` check that groups come in order within a sector, so that the held symbols belong to the group before. ``GroupKnown_A`` checks the symbols and coefficients of every group.
