Design notes
============

These notes describe how bihamr-DDNP is built: the units, what passes between them and when, and the rules that keep the window schedule, the sample store and the alpha buffers safe. The behaviour at the ports is in *Interface specification*. Shared widths, records and enums are in ``bhr_pkg``.

Units
-----

.. code-block:: text

   s_axis --> bhr_ingress --slot, 4 record streams--> bhr_lane[0] (4 bhr_bmu, FA/F/BA/B, alpha buffer, LLR) --+
                 |   ^                          \--> bhr_lane[1]                                            |
      snapshot   |   | buffer release                                                                      v
        load     v   +---------------------------------------------------------------- bhr_merge --> m_axis
              bhr_coef <-- bank access, commands -- bhr_csr <--> APB                      |
      status --> (queue)  --> snapshots to the BMUs                                 candidates to bhr_rls

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``bhr_ddnp``
     - Top level, reset synchronizer, unit wiring
   * - ``bhr_ingress``
     - Stream intake, framing, clip and erasure, sample store, window schedule, record streams
   * - ``bhr_lane``
     - Four BMUs, the recursion engines FA, F, BA and B, the alpha buffer and the LLR former
   * - ``bhr_bmu``
     - 32 branch costs a cycle from one record stream
   * - ``bhr_merge``
     - Window buffers, reversal, natural-order interleave, output register, candidate records
   * - ``bhr_coef``
     - Bank copies, select, dirty and owner bits, conversion, snapshots, initialization, status queue and its per-tag sector counts
   * - ``bhr_rls``
     - Candidate selection, the issue check and hazard filter, sector ends, and the RLS arithmetic (``bhr_rls_math``) that writes whole entries into the shadow copy
   * - ``bhr_csr``
     - APB4 slave, registers, commands, statistics counters and the sector quality figures
   * - ``bhr_ram_1r1w``
     - RAM wrapper (macro tiles above 4,096 bits, registers below)
   * - ``bhr_rst_sync``
     - Reset synchronizer wrapper

Positions and slots
-------------------

Windows are 64 bits and are numbered by position n in one sequence across sectors, starting at 0 after reset. A sector occupies ceil(N/64) positions and is followed by exactly three empty positions. Position n belongs to lane n mod 2, and the sample store keeps it in ring entry n mod 8.

A slot of lane n mod 2 is started for every position n. It runs four jobs for 64 cycles:

.. list-table::
   :header-rows: 1

   * - Job
     - Reads window
     - Direction
     - Valid when
     - Starts from
   * - FA(n)
     - n-1
     - forward
     - n-1 holds data and is not its sector's last window
     - equal metrics
   * - F(n-2)
     - n-2
     - forward, writes alpha
     - n-2 holds data
     - FA end state of the lane's previous slot, or equal metrics at a sector's first window
   * - BA(n-2)
     - n-1
     - reverse
     - n-1 holds data and is not its sector's first window
     - equal metrics
   * - B(n-4)
     - n-4
     - reverse, forms LLRs
     - n-4 holds data
     - BA end state of the lane's previous slot, or equal metrics at a sector's last window

Slot n starts when position n-1 is complete (every beat written to the store) or empty, when the lane's previous slot started at least 64 cycles earlier, and, when B(n-4) is valid, when the merge holds a free buffer for the lane. Position -1 counts as empty. The empty positions after a sector count as complete once the sector's last beat is written, so B of a sector's last window Q runs in slot Q+4 with no further input.

When ``slot_start`` is high in cycle T, the record of step c (c = 0 to 63) of every stream is presented in cycle T + ``REC_LAT`` + c, and its branch costs leave the BMU ``BMU_LAT`` cycles later. Nothing inside a slot stalls, so the ingress knows when each slot has finished with the store (T + ``REC_LAT`` + 64) and with the snapshot (T + ``SLOT_SPAN``).

Sample store
~~~~~~~~~~~~

Each lane has its own copy of the store, 64 words of 128 bits, eight 16-bit records a word. The ingress assembles four beats into a word and writes both copies. A partial last word is written at the sector's last beat. The four streams of a lane share the read port in rotation.

Ring entry w is freed only when slots w+4 and w+5 have finished with the store. B(w) reads it in slot w+4, and B(w+1) reads its last word as whitening context in slot w+5. Because slots of the two lanes can run out of order under an output stall, the rule names both slots rather than either one.

A sector's first beat is held back while any slot that runs a job of the sector two before it has not finished with the snapshot, because both sectors use the same snapshot parity.

Record streams
~~~~~~~~~~~~~~

A record carries the three samples of the step (y[k], y[k-1], y[k-2]), context flags that are low for samples before the sector's first bit, the flat flag (any of b[k-4] to b[k] erased, or a padding step), the a-priori LLR of b[k] (zero in padding), and for the B stream the erase and known bits of b[k] and the distance to the next erased bit ahead within the sector, saturating at 64. The distance of the last bit of window w is seeded from the first erased bit of window w+1, found by the BA job of the lane's previous slot.

Lane
----

The F engine writes alpha[k] of step k into the alpha buffer at step k. The buffer has 64 entries of 16 metrics. The address direction alternates every slot that runs an F job, so the B engine of the next slot reads each entry one cycle before F overwrites it. The last vector of a window (alpha[63]) is kept in a register, not in the RAM, because at back-to-back slots its RAM address would be written in the last cycle of one slot and the first cycle of the next, leaving no legal cycle to read it. B takes alpha[63] from that register and reads every other entry from the RAM at least one cycle before the write that replaces it.

Each ACS forms its select from the difference of the two predecessor metrics plus the precomputed difference of the two branch costs, in parallel with the two sums, so the loop is one add, one compare and one select. The LLR former reduces alpha and beta to state 0, adds the 32 branch sums, takes two 16-way minima and scales the result.

Merge
-----

Every slot hands the merge one window descriptor, empty or not, in slot order. The merge consumes descriptors alternately from lane 0 and lane 1, skips empty ones, and drains full windows in natural order from three buffers per lane (``MERGE_BUFS``), which leaves the credit loop 63 cycles of margin at full rate. When a buffer is drained it pulses ``buf_release`` to the ingress, which keeps a credit count per lane. The output register is a skid buffer, so ``m_axis_tready_i`` has no combinational path into the merge. Every output transfer also presents a candidate record for adaptation (``cand_valid`` and ``cand`` in ``bhr_ddnp``), in the cycle of the transfer:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``tag``, ``training``
     - The sector's tag and training flag, as taken from its first beat
   * - ``first``, ``last``
     - The transfer is the sector's first, or last, output beat
   * - ``bit0``, ``bit1``
     - For each of the beat's two bits: ``ext`` (the output LLR), ``dec`` (the hard decision, 1 when APP < 0), ``appmag`` (the APP magnitude of *Interface specification*), ``y`` (the sample), ``erase`` (erased, after clip erasure), ``known`` (the known bit), and ``gap``, the distance to the next erased bit after this one within the sector (the smallest j - k over erased bits j > k), saturating at 64

The record is internal. It is specified here because the adaptation pipeline (``bhr_rls``) consumes it and because the top-level testbench checks it against the model.

Coefficient bank
----------------

The full-precision state of both copies sits in one 64-entry RAM addressed by copy and pattern. The detector coefficients of both copies are registers, because a snapshot copies all 32 at once. The converter turns a written state into detector coefficients, one entry a cycle, pipelined. A bank write completes its conversion before the APB transfer completes.
