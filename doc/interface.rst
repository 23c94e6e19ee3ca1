Interface specification
=======================

bihamr-DDNP takes equalized read-back samples of a hard-disk sector, two bits per clock, and returns one 6-bit extrinsic LLR for every bit. It runs a 16-state max-log-MAP trellis whose branch costs are whitened by 32 pattern-dependent noise predictors held in a coefficient bank. This page is what you need to drive the block and to predict every value it returns. Values are given bit-exactly, so that a transaction model built from this page matches the block bit for bit. Cycle timing is given only where a value depends on it.

The block has one clock (``clk_i``) and one active-low asynchronous reset (``rst_ni``). Everything described here is synchronous to ``clk_i``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 6 8 62

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - Clock, 600 MHz
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous reset, active low. Released internally through a two-stage synchronizer
   * - ``s_axis_tvalid_i``
     - in
     - 1
     - Sample beat valid
   * - ``s_axis_tready_o``
     - out
     - 1
     - Sample beat accepted when both are high
   * - ``s_axis_tdata_i``
     - in
     - 32
     - Two samples and two a-priori LLRs, see `Sample input`_
   * - ``s_axis_tuser_i``
     - in
     - 9
     - Erasure, known bits, training flag and sector tag
   * - ``s_axis_tlast_i``
     - in
     - 1
     - Last beat of the sector
   * - ``m_axis_tvalid_o``
     - out
     - 1
     - LLR beat valid
   * - ``m_axis_tready_i``
     - in
     - 1
     - LLR beat accepted when both are high
   * - ``m_axis_tdata_o``
     - out
     - 16
     - Two extrinsic LLRs, see `LLR output`_
   * - ``m_axis_tuser_o``
     - out
     - 4
     - Sector tag
   * - ``m_axis_tlast_o``
     - out
     - 1
     - Last beat of the sector
   * - ``status_valid_i``
     - in
     - 1
     - Decoder status valid
   * - ``status_ready_o``
     - out
     - 1
     - Status accepted when both are high
   * - ``status_tag_i``
     - in
     - 4
     - Tag of the sector the status refers to
   * - ``status_pass_i``
     - in
     - 1
     - 1 when the decoder converged, 0 when it failed
   * - ``paddr_i``
     - in
     - 16
     - APB4 address (byte address, bits 1:0 ignored)
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB4 control
   * - ``pwdata_i``
     - in
     - 32
     - APB4 write data
   * - ``pstrb_i``
     - in
     - 4
     - APB4 byte strobes
   * - ``pprot_i``
     - in
     - 3
     - APB4 protection, ignored
   * - ``prdata_o``
     - out
     - 32
     - APB4 read data, valid in the completing cycle of a read
   * - ``pready_o``
     - out
     - 1
     - APB4 ready
   * - ``pslverr_o``
     - out
     - 1
     - APB4 error, valid in the completing cycle

All AXI4-Stream rules apply: a source holds its payload stable while valid is high and ready is low, and the block never lowers ``m_axis_tvalid_o`` before the beat is taken.

Sample input
------------

Each beat carries two consecutive bits of a sector. Bit 0 of the beat is the earlier bit.

.. list-table:: ``s_axis_tdata_i``
   :header-rows: 1

   * - Bits
     - Field
   * - 7:0
     - ``y0``, signed sample of bit 0
   * - 15:8
     - ``y1``, signed sample of bit 1
   * - 21:16
     - ``apri0``, signed a-priori LLR of bit 0 (bits 23:22 ignored)
   * - 29:24
     - ``apri1``, signed a-priori LLR of bit 1 (bits 31:30 ignored)

.. list-table:: ``s_axis_tuser_i``
   :header-rows: 1

   * - Bits
     - Field
   * - 1:0
     - ``erase``, erasure flag per bit
   * - 3:2
     - ``known``, known data bit per bit (used by training)
   * - 4
     - ``training``, training sector
   * - 8:5
     - ``tag``, sector tag

A sector is the run of beats from the first beat after reset (or after a beat with ``tlast``) up to and including the next beat with ``tlast``. A sector of B beats has N = 2B bits, numbered 0 to N-1 in arrival order. Any B of one or more is accepted.

The tag and training flag of a sector are those of its first beat. A later beat whose tag or training flag differs is processed as part of the sector with the first beat's values, sets the sticky ``TAG_CHANGE`` or ``TRAINING_CHANGE`` bit of ``ERROR``, and increments ``FRAMING_COUNT`` once for that beat. A sector longer than 40,960 bits is processed normally; its beat 20,480 (the first one past the limit) sets the sticky ``OVERLENGTH`` bit and increments ``FRAMING_COUNT`` once for the sector.

A sample at either rail (-128 or +127) is clipped. When ``CTRL.CLIP_ERASE`` was set at the sector's first beat, a clipped bit is treated as erased, exactly as if its ``erase`` flag were set.

``s_axis_tready_o`` is low during reset, for the two cycles after ``rst_ni`` rises, and during every bank initialization pass (see `Initialization`_). Otherwise it falls only for flow control.

LLR output
----------

The block sends one output beat for every input beat, in input order, with the same sector boundaries. The beat carries the extrinsic LLRs of the same two bits, the sector's tag in ``m_axis_tuser_o``, and ``m_axis_tlast_o`` on the beat that matches the input beat with ``tlast``. This holds under any pattern of input gaps and output stalls.

.. list-table:: ``m_axis_tdata_o``
   :header-rows: 1

   * - Bits
     - Field
   * - 5:0
     - ``llr0``, signed extrinsic LLR of bit 0, in -31 to +31
   * - 7:6
     - zero
   * - 13:8
     - ``llr1``, signed extrinsic LLR of bit 1, in -31 to +31
   * - 15:14
     - zero

An LLR L stands for ln P(b=0)/P(b=1) in units of the output scale, so a positive LLR favours a 0.

Detection
---------

The detector is defined per sector, and no value of one sector depends on another sector or on what is left in the block from earlier traffic.

Channel model
~~~~~~~~~~~~~

Bit b has the symbol a = 2b - 1. The samples are expected to be equalized to a 3-tap target (g0, g1, g2), so that a noiseless sample is g0 a[k] + g1 a[k-1] + g2 a[k-2].

A trellis step k spans the 5-bit pattern p, with p[0] = b[k] (the newest bit) up to p[4] = b[k-4]. The state after step k is p[3:0], and the state before it is p[4:1]. The pattern selects a mean vector (m0 for y[k], m1 for y[k-1], m2 for y[k-2]), two predictor taps (t1, t2) and a prediction-error variance, all from the detector snapshot of the sector (see `Coefficient bank`_).

Branch cost
~~~~~~~~~~~

All arithmetic is on integers. ``>>>`` is an arithmetic right shift (rounding towards minus infinity), ``>>`` a logical one. The detector coefficients of pattern p are the means m0, m1, m2 (signed, two fraction bits), the taps t1, t2 (signed, ten fraction bits), and the variance terms rm, rs and lterm (see `Coefficient conversion`_).

For every step k and pattern p:

#. n0 = 4 y[k] - m0, n1 = 4 y[k-1] - m1, n2 = 4 y[k-2] - m2. When y[k-1] lies before the sector's first bit, n1 = 0. When y[k-2] does, n2 = 0.
#. q = t1 n1 + t2 n2.
#. e = 8 n0 - ((q + 64) >>> 7), the whitened error with five fraction bits, and E = min(|e|, 8191).
#. s = E * E.
#. cost = min(C, ((s * rm) >> rs) + lterm), with C = ``COST_CAP``.

When any bit of the pattern, b[k-4] to b[k], is erased, cost = 0 for all 32 patterns of the step. Bits before the sector's first bit are not erased.

The a-priori LLR lambda of b[k] adds a = min(A, (|lambda| * SA) >> 4) to the 16 patterns that disagree with its sign: those with p[0] = 1 when lambda > 0, those with p[0] = 0 when lambda < 0, none when lambda = 0. A is ``APRI_CAP`` and SA is the a-priori scale of the sector. The branch cost gamma(p) is the sum of the two terms. A cost unit is 2^-D nats with D = ``COST_D``.

Recursions and windows
~~~~~~~~~~~~~~~~~~~~~~

Recursions minimize:

* forward, alpha[k+1](s') = min over x of alpha[k]({x, s'[3:1]}) + gamma[k]({x, s'});
* backward, beta[k](s) = min over y of beta[k+1]({s[2:0], y}) + gamma[k]({s, y}).

A sector of N bits is cut into W = ceil(N / 64) windows of 64 bits from its first bit. When N is not a multiple of 64, the last window is completed to 64 steps with padding steps, whose costs are 0 for all patterns and whose a-priori LLR is 0. An acquisition is a 64-step recursion over a neighbouring window that starts from equal (all-zero) metrics.

* The forward metrics of window j start at bit 64j from the end of a forward acquisition over window j-1, or from equal metrics when j = 0.
* The backward metrics of window j start at bit 64j + 64 from the end of a backward acquisition over window j+1 (padding included), or from equal metrics when j = W-1.

No acquisition reaches outside the sector.

LLR formation
~~~~~~~~~~~~~

For every bit k of the sector, with alpha'(s) = alpha[k](s) - alpha[k](0) and beta'(s) = beta[k+1](s) - beta[k+1](0):

* M(p) = alpha'(p[4:1]) + gamma[k](p) + beta'(p[3:0]);
* APP = min of M(p) over p[0] = 1, minus min of M(p) over p[0] = 0;
* ext = APP - a_s, where a_s = a for lambda > 0, -a for lambda < 0 and 0 otherwise;
* LLR = clamp((ext * SO + 512) >>> 10, -31, 31), where SO is the output scale of the sector;
* hard decision = 1 when APP < 0, else 0;
* APP magnitude = min(63, (|APP| * SO + 512) >> 10).

The hard decision and the APP magnitude are used by adaptation and statistics. Every metric is held modulo 2^w (w = ``METRIC_W``), and the constants meet 4(C + A) < 2^(w-1) and 5C + A < 2^(w-1), so the values above are exact.

Constants
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Name
     - Value
     - Meaning
   * - ``COST_D``
     - 7
     - Cost unit 2^-D nats
   * - ``COST_CAP`` (C)
     - 2047
     - Channel cost cap (16 nats)
   * - ``APRI_CAP`` (A)
     - 2048
     - A-priori term cap (16 nats)
   * - ``METRIC_W`` (w)
     - 15
     - State metric width

The fixed-point study in *Fixed-point study* sets these.

Coefficient bank
----------------

The bank has one entry per pattern. An entry holds the full-precision state that adaptation works on and the detector coefficients derived from it. Every entry exists in two copies. Per pattern, a select bit names the active copy, a dirty bit says the other copy (the shadow) holds an uncommitted change, and an owner names who made that change (firmware, or the tag of a sector).

.. list-table:: Entry fields as seen over APB
   :header-rows: 1

   * - Field
     - Index
     - Format
     - Meaning
   * - ``T1``
     - 0
     - signed 24 bits, 22 fraction bits
     - Predictor tap 1
   * - ``T2``
     - 1
     - signed 24 bits, 22 fraction bits
     - Predictor tap 2
   * - ``M0``, ``M1``, ``M2``
     - 2, 3, 4
     - signed 24 bits, 14 fraction bits
     - Means of y[k], y[k-1], y[k-2], in sample units
   * - ``VAR``
     - 5
     - unsigned 24 bits, 8 fraction bits
     - Prediction-error variance, in sample units squared
   * - ``P11``, ``P12``, ``P22``
     - 6, 7, 8
     - 32 bits (P12 signed)
     - RLS inverse correlation matrix

Signed fields read sign-extended to 32 bits and unsigned ones zero-extended. A write takes the field's low bits and ignores the rest, after applying ``pstrb_i`` to the 32-bit image of the field.

The active copy is never written except by an initialization pass. Every other write goes to the shadow copy and writes the whole entry. Its contents are built from the copy the writer read: the shadow copy when the entry is dirty and owned by the writer, and the active copy otherwise.

Coefficient conversion
~~~~~~~~~~~~~~~~~~~~~~

The detector coefficients of a copy follow from its fields whenever the copy is written:

* m_j (detector) = sat11((M_j + 2^11) >>> 12), two fraction bits;
* t_j (detector) = sat12((T_j + 2^11) >>> 12), ten fraction bits;
* with V = ``VAR``, msb = floor(log2 V) (0 when V = 0), and i the seven bits of V just below its msb (bits msb-1 to msb-7, zero-filled below bit 0):

  * rm = RECIP[i] = round(2^16 / (256 + 2i + 1));
  * rs = clamp(msb + 11 - D, 0, 31);
  * lterm = clamp((LN[i] + (msb - 8) * KLN2 + 8) >>> 4, 0, 1023);
  * LN[i] = round(2^(D+3) * ln((256 + 2i + 1) / 256)), KLN2 = round(2^(D+3) * ln 2).

satN clamps to the N-bit signed range. round() rounds to the nearest integer; no table entry lies on a tie.

Windows over APB
~~~~~~~~~~~~~~~~

The shadow window reads the shadow copy of a dirty entry and the active copy of a clean one, so it always shows the values that a commit would make active. The active window reads the active copy. A write through the shadow window is a read-modify-write of the whole entry: it reads the source copy as above, replaces the addressed field, writes the shadow copy, converts it, marks the entry dirty and makes firmware its owner. When a sector owned the entry, its pending change is discarded and ``fw_took_entry`` is counted.

Commands
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Event
     - Action
   * - ``CMD.FW_COMMIT``
     - every entry that is dirty and owned by firmware flips its select bit and clears its dirty bit
   * - ``CMD.FW_DISCARD``
     - every entry that is dirty and owned by firmware clears its dirty bit
   * - ``CMD.INIT``
     - an initialization pass, see `Initialization`_
   * - first beat of a sector accepted
     - the active detector coefficients of all 32 patterns, ``LLR_SCALE.SA`` and ``LLR_SCALE.SO`` are copied into the sector's snapshot

Each command acts on all entries at once, in the cycle its APB transfer completes, and is visible from the next cycle. A snapshot taken in the same cycle sees the bank as it was before the command. Every APB bank write has finished its conversion before its transfer completes, so a later command never overtakes it.

The sector keeps its snapshot until its last LLR has left the detector, so a sector is detected with one set of coefficients even when the bank changes during it.

Initialization
~~~~~~~~~~~~~~

An initialization pass runs after every reset and on ``CMD.INIT``. It loads both copies of every entry from the programmed target, then clears every dirty bit, sets every select bit to 0 and every owner to firmware:

* M0 = (g0 a[k] + g1 a[k-1] + g2 a[k-2]) * 2^14 for the bits p[0], p[1], p[2], and likewise M1 from p[1], p[2], p[3] and M2 from p[2], p[3], p[4], with g from ``PR_TARGET``;
* T1 = T2 = 0, VAR = ``INIT_VAR``, P11 = P22 = ``INIT_DELTA``, P12 = 0.

The pass reads ``PR_TARGET``, ``INIT_VAR`` and ``INIT_DELTA`` in its first cycle, so a write to them during a pass takes effect at the next pass. During the pass ``s_axis_tready_o`` and ``status_ready_o`` are low, ``STATUS.INIT_BUSY`` reads 1, and APB accesses to the bank windows wait (``pready_o`` low) until the pass ends. Other registers remain accessible. The pass takes fewer than 200 cycles.

Sector status
-------------

The decoder reports pass or fail for a sector tag on the status port. Accepted statuses enter a queue of four, and ``status_ready_o`` is low while the queue is full, during reset and during an initialization pass. Statuses are applied in order:

* pass for tag T: every entry that is dirty and owned by T flips its select bit and clears dirty;
* fail for tag T: every entry that is dirty and owned by T clears dirty.

A status whose tag owns no entry is dropped and counted in ``DROPPED_STATUS_COUNT``. A status is applied, or dropped, no more than six cycles after it is accepted. Entries become owned by a sector only through adaptation, which this release does not contain.

Adaptation will add two rules, given here because they bound what the queue may do. A status for tag T is applied only after the last output beat of every sector with tag T that was accepted before the status has transferred, and after every update of those sectors has retired, so that a fail reported early cannot be followed by more changes of the failed sector. A bank write through the shadow window makes its entry firmware-owned in the cycle it reads the source copy, so a pass applied during the write can no longer commit the entry.

Registers
---------

Registers are 32 bits wide at word addresses. Bits outside the listed fields read 0 and ignore writes. An access to an unmapped address, or a write to a read-only register or window, completes with ``pslverr_o`` high and changes nothing; such a read returns 0. A write to a read-write register applies ``pstrb_i`` byte by byte. Register accesses complete in their first access cycle. A register write is visible from the cycle after it completes. Bank window accesses insert wait states.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 12 52

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4248_5201
     - Block identifier and version
   * - 0x004
     - ``CTRL``
     - RW
     - 0
     - [0] ``CLIP_ERASE``: clipped samples are erased (captured per sector)
   * - 0x008
     - ``LLR_SCALE``
     - RW
     - 0x0010_0400
     - [11:0] ``SA``, a-priori scale, four fraction bits; [23:16] ``SO``, output scale, ten fraction bits (captured per sector). The reset values give a-priori and output LLRs of 0.5 nat an LSB
   * - 0x00C
     - ``PR_TARGET``
     - RW
     - 0x0010_2010
     - [7:0] ``G0``, [15:8] ``G1``, [23:16] ``G2``, signed, in sample units (used by initialization)
   * - 0x010
     - ``INIT_VAR``
     - RW
     - 0x00_8378
     - [23:0] variance loaded by initialization, eight fraction bits
   * - 0x014
     - ``INIT_DELTA``
     - RW
     - 0x0001_0000
     - [31:0] P diagonal loaded by initialization and by divergence resets
   * - 0x018
     - ``CMD``
     - WO
     - 0
     - [0] ``INIT``, [1] ``FW_COMMIT``, [2] ``FW_DISCARD``: write 1 to act; reads return 0. Several bits act in the order listed
   * - 0x01C
     - ``STATUS``
     - RO
     - 
     - [0] ``INIT_BUSY``; [3:1] ``STATUS_LEVEL``, statuses queued
   * - 0x020
     - ``ERROR``
     - W1C
     - 0
     - [0] ``TAG_CHANGE``, [1] ``TRAINING_CHANGE``, [2] ``OVERLENGTH``: sticky, write 1 to clear
   * - 0x024
     - ``FRAMING_COUNT``
     - RO
     - 0
     - Framing events, saturating at 2^32 - 1
   * - 0x028
     - ``DROPPED_STATUS_COUNT``
     - RO
     - 0
     - Dropped statuses, saturating
   * - 0x02C
     - ``FW_TOOK_COUNT``
     - RO
     - 0
     - Sector changes discarded by firmware writes, saturating
   * - 0x1000 + 0x40 p + 4 f
     - ``SHADOW[p].f``
     - RW
     - 
     - Shadow window, field f (0 to 8) of pattern p
   * - 0x1800 + 0x40 p + 4 f
     - ``ACTIVE[p].f``
     - RO
     - 
     - Active window
   * - 0x2000 + 4 p
     - ``ENTRY_STATE[p]``
     - RO
     - 
     - [0] dirty, [1] select, [2] owner is firmware, [6:3] owner tag (0 when firmware owns the entry). The owner keeps its value when dirty clears

Field indices 9 to 15 of the windows are unmapped, and an access to them, like a write to the active window, completes with an error at once, even during an initialization pass. ``CMD`` and ``ERROR`` act only when ``pstrb_i[0]`` is high. When ``CMD`` is written with ``INIT`` while a pass runs, the pass restarts. A sticky bit set in the same cycle as its clear stays set, and a counter read in the same cycle as its increment returns the value before the increment. An event is visible in ``ERROR`` and in the counters no later than four cycles after it happens: after the acceptance of the beat that caused it, or after a status is dropped. A beat that both changes the tag or training flag and is the over-length beat adds 2 to ``FRAMING_COUNT``.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Meeting
     - Outcome
   * - A sector's first beat accepted in the cycle a register write or command completes
     - The snapshot and the sector's controls take the values from before the write or command
   * - A status applied in the cycle a firmware command completes
     - The status applies first. Both act on disjoint owners, so the order shows only in counters
   * - A bank write while the entry is owned by a sector
     - Firmware takes the entry from the active copy, and the sector's change is discarded and counted
   * - ``CMD.INIT`` during a sector
     - Input waits during the pass. The sector in progress keeps its snapshot
   * - Tag or training change inside a sector
     - The first beat's values hold, see `Sample input`_

Reset
-----

There is one reset. While ``rst_ni`` is low and for two cycles after it rises, the block accepts no transfer on any port: ``s_axis_tready_o``, ``status_ready_o`` and ``pready_o`` are low, and ``m_axis_tvalid_o`` is low. A register access whose access phase falls in the third cycle after ``rst_ni`` rises, or later, completes in its first access cycle, even if its setup phase fell inside the reset window. Reset clears every register to its reset value, drops all data in flight, and starts an initialization pass. A reset in the middle of traffic ends every sector in progress: its remaining output beats are not sent. The first input beat after reset starts a new sector.

Throughput and latency
----------------------

With ``m_axis_tready_i`` held high and input offered every cycle, a 40,960-bit sector is accepted in at most 20,576 cycles, counted from its first beat to the first beat of the next sector, and every LLR leaves within 320 cycles of the beat that carried its sample. Every sector costs three window periods (96 cycles) of schedule on top of its beats, and a short sector costs at least four window periods in all.
