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
#. cost = min(C, (s * rm) >> rs) + lterm, with C = ``COST_CAP``. The cap applies to the quadratic term alone, so the cost lies in 0 to C + L, where L = 1023 is the largest lterm.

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

The hard decision and the APP magnitude are used by adaptation and statistics. Every metric is held modulo 2^w (w = ``METRIC_W``), and the constants meet 4(C + L + A) < 2^(w-1) and 5(C + L) + A < 2^(w-1), so the values above are exact.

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
     - 4095
     - Cap of the quadratic term of the channel cost (32 nats)
   * - ``APRI_CAP`` (A)
     - 2048
     - A-priori term cap (16 nats)
   * - ``METRIC_W`` (w)
     - 16
     - State metric width

The fixed-point study in *Fixed-point study* sets these. The state metrics are 16 bits wide, where 12-bit metrics were first intended, because no 12-bit point of the study meets the hard-decision limit of 1 in 10^4 and the quadratic term has a cap of its own, of 32 nats, beside the log term (see *Fixed-point study*, section *Sweep*). A cap on the sum of the two would cut the LLRs of a white-noise channel, whose log term is about 2.4 nats.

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

The shadow window reads the shadow copy of a dirty entry and the active copy of a clean one, so it always shows the values that a commit would make active. The active window reads the active copy. A write through the shadow window is a read-modify-write of the whole entry: it reads the source copy as above, replaces the addressed field, writes the shadow copy, converts it, marks the entry dirty and makes firmware its owner. When a sector owned the entry, its pending change is discarded and counted in ``FW_TOOK_COUNT``.

A bank window access (a read of either window or a write of the shadow window, of fields 0 to 8) is pending from the cycle after the first cycle in which its transfer is selected (``psel_i`` high) while no initialization pass runs, up to and including the cycle in which it completes. While it is pending, no update issues and no status is applied (see `Adaptation`_). The access waits until no update is in flight before it reads the bank, so every update issued before it is already in the bank, and it acts on the bank as a whole in its completing cycle. Its ``pready_o`` wait is therefore bounded by ``ADAPT_FLIGHT`` plus ten cycles.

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
   * - ``CMD.CLEAR_STATS``
     - every statistics counter is cleared, see `Statistics`_
   * - first beat of a sector accepted
     - the active detector coefficients of all 32 patterns, ``LLR_SCALE.SA`` and ``LLR_SCALE.SO`` are copied into the sector's snapshot

Each command acts on all entries at once, in the cycle its APB transfer completes, and is visible from the next cycle. A snapshot taken in the same cycle sees the bank as it was before the command. Every APB bank write has finished its conversion before its transfer completes, so a later command never overtakes it.

The sector keeps its snapshot until its last LLR has left the detector, so a sector is detected with one set of coefficients even when the bank changes during it.

Initialization
~~~~~~~~~~~~~~

An initialization pass runs after every reset and on ``CMD.INIT``. It loads both copies of every entry from the programmed target, then clears every dirty bit, sets every select bit to 0 and every owner to firmware:

* M0 = (g0 a[k] + g1 a[k-1] + g2 a[k-2]) * 2^14 for the bits p[0], p[1], p[2], and likewise M1 from p[1], p[2], p[3] and M2 from p[2], p[3], p[4], with g from ``PR_TARGET``;
* T1 = T2 = 0, VAR = ``INIT_VAR``, P11 = P22 = ``INIT_DELTA``, P12 = 0.

The pass reads ``PR_TARGET``, ``INIT_VAR`` and ``INIT_DELTA`` in its first cycle (c+1 for a pass commanded in cycle c, before the drain), so a write to them during a pass takes effect at the next pass. During the pass ``s_axis_tready_o`` and ``status_ready_o`` are low, ``STATUS.INIT_BUSY`` reads 1, and APB accesses to the bank windows wait (``pready_o`` low) until the pass ends. Other registers remain accessible.

The pass after reset holds ``STATUS.INIT_BUSY`` for 66 cycles. A pass commanded by ``CMD.INIT`` in cycle c first drains the adaptation pipeline: ``STATUS.INIT_BUSY`` is high in cycles c+1 to c + ``INIT_DRAIN`` + 66 (c+1 to c+106), no update issues in these cycles, and every update issued before c+1 reaches the bank before the pass writes it. The pass acts on the entry state in its last cycle. The entries that are dirty and owned by a sector at the start of that cycle are counted in ``DISCARD_COUNT``, and from the next cycle every entry holds the initial values, is clean, has select 0 and is owned by firmware. Statuses accepted before the command are still applied during the pass, against the entry state as it was, and the last cycle of the pass then overrides the state they changed. ``CMD.INIT`` written while a pass runs restarts it, drain included, from the cycle after the write. Written in the last cycle of a pass, it lets that pass end as usual and starts a new one.

Sector status
-------------

The decoder reports pass or fail for a sector tag on the status port. Accepted statuses enter a queue of four. ``status_ready_o`` is high exactly when no initialization pass runs and ``STATUS_LEVEL`` would read less than four, and low during reset. Statuses are applied in order, at most one a cycle:

* pass for tag T: every entry that is dirty and owned by T flips its select bit and clears dirty;
* fail for tag T: every entry that is dirty and owned by T clears dirty.

A status whose tag owns no dirty entry when it is applied is dropped and counted in ``DROPPED_STATUS_COUNT``. The owner field keeps its value when dirty clears.

A status must not be applied while its sector can still change the bank. A sector starts in the cycle its first beat is accepted and ends ``SECTOR_END_LAT`` (3) cycles after its last output beat transfers. A status for tag T accepted in cycle a waits for every sector with tag T that started before cycle a and had not ended by cycle a (a sector ending in cycle a is not waited for). The status at the head of the queue is ready in cycle c when

* it was accepted before cycle c,
* every sector it waits for ended before cycle c,
* the status before it was applied before cycle c, and
* no bank window access is pending in cycle c.

While the head status is ready, no update issues. A ready status is applied in the first cycle in which no update is in flight (see `Issue`_). Its effect on select, dirty and owner is visible from the next cycle. With no sector of its tag in the block and nothing in flight, a status accepted in cycle a is applied in cycle a + 1.

Sectors that share a tag while a status for it is pending also share its outcome. A sector that starts after the status was accepted is not waited for, but its updates can read an entry that the earlier sector left dirty, and a fail then clears them too.

Adaptation
----------

The block adapts the bank on line with recursive least squares (RLS). Each output transfer carries two bits, and each bit with a full pattern inside its sector is a candidate. At most one candidate a transfer issues an update, which reads its pattern's entry, runs the arithmetic below and writes the whole entry into the shadow copy, where it stays until a status for its sector commits or discards it. Adaptation is off after reset. ``ADAPT_CTRL.TRAIN_EN`` enables it for training sectors, which adapt on their known bits, and ``ADAPT_CTRL.DD_EN`` for other sectors, which adapt on their hard decisions (decision-directed).

The cycle counts that decide which update issues, and when a status or an event takes effect, are:

.. list-table::
   :header-rows: 1

   * - Name
     - Cycles
     - From, to
   * - ``ADAPT_ISSUE_LAT``
     - 2
     - Output transfer to the issue check of its candidate
   * - ``ADAPT_WB_LAT``
     - 32
     - Issue check to write-back into the shadow copy
   * - ``ADAPT_FLIGHT``
     - 36
     - Issue check to the last cycle the update is in flight
   * - ``SECTOR_END_LAT``
     - 3
     - Last output transfer of a sector to its end
   * - ``INIT_DRAIN``
     - 40
     - Drain of a commanded initialization pass
   * - ``COUNT_LAT``
     - 4
     - Event to the first counter read that sees it
   * - ``QUALITY_LAT``
     - 32
     - Last output transfer to the first read of its quality figures

Controls
~~~~~~~~

``ADAPT_CTRL``, ``P_LIMIT``, ``VAR_FLOOR``, ``VAR_CEIL`` and ``INIT_DELTA`` are captured for a sector in the cycle of its first output transfer. A register write that completes in that cycle is seen from the next sector on. K, the forgetting exponent, is ``ADAPT_CTRL.FORGET_K`` clamped to 6 to 12, and the forgetting factor is 1 - 2^-K.

Candidates
~~~~~~~~~~

Bit k of a sector of N bits is a candidate when k >= 4. Its pattern p has p[i] = b[k-i] for i = 0 to 4, where b is the known bit in a training sector and the hard decision (see `LLR formation`_) otherwise. Its samples are y[k], y[k-1] and y[k-2]. A candidate is eligible when all of these hold:

* the sector is a training sector and ``TRAIN_EN`` is set, or it is not and ``DD_EN`` is set;
* in a sector that is not a training sector, the APP magnitudes of bits k-4 to k are all at least ``ADAPT_CTRL.THRESHOLD``;
* no erased bit j of the sector lies in k - 4 - MARGIN <= j <= k + MARGIN, where MARGIN is ``ADAPT_CTRL.MARGIN``. Erased means the ``erase`` flag, or a clipped sample while clip erasure is on for the sector.

For every output transfer the first eligible candidate of its two bits is chosen (bit 0 of the beat before bit 1), and the other is ignored.

Issue
~~~~~

The chosen candidate of a transfer in cycle t, of pattern p and of a sector with tag T, is checked in cycle c = t + ``ADAPT_ISSUE_LAT`` (t + 2). The first of these rules that holds decides its fate:

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Condition in cycle c
     - Outcome
   * - ``STATUS.INIT_BUSY`` is high, a bank window access is pending, or the head status is ready (see `Sector status`_)
     - skipped, counted in ``HOLD_SKIP_COUNT``
   * - an update of p is in flight for p: it was issued in one of the cycles c - 32 to c - 1 (``ADAPT_WB_LAT``)
     - skipped, counted in ``SKIP_COUNT[p]``
   * - p is dirty and owned by firmware or by another tag
     - skipped, counted in ``OWNER_SKIP_COUNT``
   * - otherwise
     - issued, counted in ``UPDATE_COUNT[p]``

The check sees the select, dirty and owner state at the start of cycle c, before any status or command of that cycle. An issued update reads the shadow copy of p when p is dirty (and so owned by T), and the active copy when p is clean. It writes its result into the shadow copy in cycle c + ``ADAPT_WB_LAT`` (c + 32), and from the next cycle p is dirty and owned by T. Its detector coefficients are in the shadow register copy five cycles after the write. An update issued in cycle c is in flight in cycles c+1 to c + ``ADAPT_FLIGHT`` (c + 36).

No entry can change between an update's read and its write: another update of the pattern is skipped, no status is applied while an update is in flight, a bank window access waits until nothing is in flight, and the firmware commands touch only firmware-owned entries.

RLS arithmetic
~~~~~~~~~~~~~~

All values are integers and every step is exact unless it names a rounding. ``>>>`` is an arithmetic right shift and sat32 clamps to the signed 32-bit range. The source entry gives T1, T2, M0, M1, M2, V = ``VAR``, A = ``P11``, B = ``P12`` and C = ``P22`` in the formats of `Coefficient bank`_, with A and C unsigned and B signed. The P fields hold P times 2^K, so that their scale does not depend on K, with 32 fraction bits. y0, y1 and y2 are the candidate's samples y[k], y[k-1] and y[k-2].

#. Noise, 14 fraction bits: N_j = y_j * 2^14 - M_j for j = 0, 1, 2.
#. Regressor and target, 4 fraction bits: x_j = (N_j + 2^9) >>> 10.
#. Prediction error, 4 fraction bits: e = x0 - ((T1 x1 + T2 x2 + 2^21) >>> 22).
#. P times x, 24 fraction bits: pi1 = sat32((A x1 + B x2 + 2^11) >>> 12) and pi2 = sat32((B x1 + C x2 + 2^11) >>> 12).
#. Quadratic form, 28 fraction bits: s = x1 pi1 + x2 pi2.
#. Denominator, 28 fraction bits: d = 2^28 - 2^(28-K) + (s >>> K). This is computed only when s >= 0.
#. Reciprocal: msb = floor(log2 d), i = the seven bits of d just below msb (bits msb-1 to msb-7), R = RECIP[i] of `Coefficient conversion`_, and h = msb + K - 28.
#. Gain, 32 fraction bits: g_j = sat32((pi_j R + 2^(h-1)) >>> h) for j = 1, 2.
#. Taps: T_j' = T_j + ((g_j e + 2^13) >>> 14).
#. P: A1 = A - ((g1 pi1 + 2^23) >>> 24), B1 = B - ((g1 pi2 + 2^23) >>> 24), C1 = C - ((g2 pi2 + 2^23) >>> 24), then A' = A1 + ((A1 + 2^(K-1)) >>> K), and likewise B' from B1 and C' from C1.
#. Means: M_j' = M_j + ((N_j + 2^(K-1)) >>> K). M_j' lies between M_j and y_j * 2^14, so it always fits its field.
#. Variance, 8 fraction bits: V' = V + ((e^2 - V + 2^(K-1)) >>> K).

The update diverges when s < 0, when |T1'| or |T2'| is 2^22 or more (a tap magnitude of one or more), when A' or C' is negative or larger than ``P_LIMIT``, when B' is outside the signed 32-bit range, or when V' is below ``VAR_FLOOR`` or above ``VAR_CEIL``. An update that does not diverge writes T1', T2', M0', M1', M2', V', A', B' and C', each of which then fits its field. An update that diverges writes the source entry unchanged except for P11 = P22 = ``INIT_DELTA`` and P12 = 0, counts the event in ``DIVERGE_COUNT`` and sets ``ERROR.DIVERGENCE``. Either write makes the entry dirty and owned by T.

A gain that saturates always makes the update diverge, because |g_j| = 2^31 needs |pi_j| of 2^28 or more, which takes A1 or C1 below -2^35. With every input in range, the magnitudes stay within these widths, which a design may use: N_j 25 bits signed, x_j 15 bits, e 17 bits, s 47 bits, d 41 bits (so msb is 27 to 40 and h is 5 to 24), T_j' 35 bits, A1, B1 and C1 40 bits, V' 33 bits.

Erasures
~~~~~~~~

No update uses a bit within MARGIN bits of an erased bit, or a pattern that holds an erased bit, so the samples of an erasure burst never reach the bank, and neither do the decisions whose channel evidence the burst removed. A sector whose status is a fail leaves the committed bank bit-identical, whatever its erasures. A sector whose status is a pass commits only updates from candidates outside every burst and its margin, so two sectors that differ only in the samples inside a burst commit the same bank.

Statistics
----------

The block counts events in saturating 32-bit counters (see `Registers`_). An event in cycle e is added so that a counter read that completes in cycle e + ``COUNT_LAT`` (e + 4) or later includes it, and one that completes earlier does not. ``CMD.CLEAR_STATS`` completing in cycle r sets every counter to the count of its events of cycles r - 3 and later, so the events of cycles up to r - 4 are cleared and no event is lost. The cycle of each event is:

.. list-table::
   :header-rows: 1

   * - Counter
     - Event cycle
   * - ``FRAMING_COUNT``, ``ERASED_COUNT``, ``CLIP_COUNT``
     - The cycle the input beat is accepted. ``ERASED_COUNT`` adds the beat's erased bits (0 to 2), ``CLIP_COUNT`` its clipped samples (0 to 2)
   * - ``DROPPED_STATUS_COUNT``
     - The cycle the status would have been applied
   * - ``FW_TOOK_COUNT``
     - The completing cycle of the bank window write
   * - ``UPDATE_COUNT[p]``, ``SKIP_COUNT[p]``, ``OWNER_SKIP_COUNT``, ``HOLD_SKIP_COUNT``
     - The issue check, t + 2 for an output transfer in cycle t
   * - ``DIVERGE_COUNT``
     - The write-back, issue check + 32
   * - ``DISCARD_COUNT``
     - The last cycle of the initialization pass, adding the number of entries discarded (0 to 32)
   * - ``SECTOR_COUNT``
     - The last output transfer of a sector

Sector quality
~~~~~~~~~~~~~~

For every sector the block sums the APP magnitudes of its bits (S), counts its bits (N) and counts the bits whose APP magnitude is below ``QUALITY_CTRL.LOW_THRESH`` (L). The threshold is captured in the cycle of the sector's first output transfer. N, S and L stop counting after the first 2^20 - 1 bits of a sector. ``QUALITY`` holds MEAN = floor(16 S / N), the mean APP magnitude with four fraction bits, and the sector's tag, ``QUALITY_LOW`` holds L and ``QUALITY_BITS`` holds N. The three registers change together and show the last sector whose last output transfer was in cycle r - ``QUALITY_LAT`` (r - 32) or earlier, for a read that completes in cycle r. ``QUALITY.VALID`` is 0 until the first sector after reset has been captured. ``CMD.CLEAR_STATS`` leaves the three registers unchanged.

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
     - [7:0] ``G0``, [15:8] ``G1``, [23:16] ``G2``, signed, in sample units (read by initialization)
   * - 0x010
     - ``INIT_VAR``
     - RW
     - 0x00_8378
     - [23:0] variance loaded by initialization, eight fraction bits (read by initialization)
   * - 0x014
     - ``INIT_DELTA``
     - RW
     - 0x0200_0000
     - [31:0] P diagonal loaded by initialization and by divergence resets (P times 2^K, 32 fraction bits). Captured per sector for divergence resets
   * - 0x018
     - ``CMD``
     - WO
     - 0
     - [0] ``INIT``, [1] ``FW_COMMIT``, [2] ``FW_DISCARD``, [3] ``CLEAR_STATS``: write 1 to act; reads return 0. Several bits act in the order listed
   * - 0x01C
     - ``STATUS``
     - RO
     - 
     - [0] ``INIT_BUSY``; [3:1] ``STATUS_LEVEL``, read in cycle r: the statuses accepted before r and not applied before r; [4] ``INIT_DONE``, an initialization pass has ended since reset and none runs; [5] ``BUSY``, read in cycle r: a sector started before r and ends in r or later, or an update is in flight in r
   * - 0x020
     - ``ERROR``
     - W1C
     - 0
     - [0] ``TAG_CHANGE``, [1] ``TRAINING_CHANGE``, [2] ``OVERLENGTH``, [3] ``DIVERGENCE``: sticky, write 1 to clear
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
   * - 0x030
     - ``ADAPT_CTRL``
     - RW
     - 0x0004_0880
     - [0] ``TRAIN_EN``, [1] ``DD_EN``, [7:4] ``FORGET_K`` (acts as 6 below 6 and as 12 above 12), [13:8] ``THRESHOLD``, APP magnitude for decision-directed candidates, [21:16] ``MARGIN``, erasure margin in bits (captured per sector)
   * - 0x034
     - ``P_LIMIT``
     - RW
     - 0xFFFF_FFFF
     - [31:0] largest P diagonal that does not diverge (captured per sector)
   * - 0x038
     - ``VAR_FLOOR``
     - RW
     - 0x00_0100
     - [23:0] smallest variance that does not diverge, eight fraction bits (captured per sector)
   * - 0x03C
     - ``VAR_CEIL``
     - RW
     - 0xFF_FFFF
     - [23:0] largest variance that does not diverge (captured per sector)
   * - 0x040
     - ``QUALITY_CTRL``
     - RW
     - 0x0000_0004
     - [5:0] ``LOW_THRESH``, APP magnitude below which a bit counts as low-confidence (captured per sector)
   * - 0x044
     - ``QUALITY``
     - RO
     - 0
     - [3:0] ``TAG``, [4] ``VALID``, [25:16] ``MEAN``, see `Sector quality`_
   * - 0x048
     - ``QUALITY_LOW``
     - RO
     - 0
     - [19:0] low-confidence bits of the sector
   * - 0x04C
     - ``QUALITY_BITS``
     - RO
     - 0
     - [19:0] bits of the sector, up to 2^20 - 1
   * - 0x050
     - ``DIVERGE_COUNT``
     - RO
     - 0
     - Divergent updates
   * - 0x054
     - ``OWNER_SKIP_COUNT``
     - RO
     - 0
     - Candidates skipped because another owner holds the pattern
   * - 0x058
     - ``HOLD_SKIP_COUNT``
     - RO
     - 0
     - Candidates skipped during an initialization pass, a bank window access or a ready status
   * - 0x05C
     - ``DISCARD_COUNT``
     - RO
     - 0
     - Sector changes discarded by initialization passes
   * - 0x060
     - ``ERASED_COUNT``
     - RO
     - 0
     - Erased bits accepted, clip erasure included
   * - 0x064
     - ``CLIP_COUNT``
     - RO
     - 0
     - Clipped samples accepted
   * - 0x068
     - ``SECTOR_COUNT``
     - RO
     - 0
     - Sectors whose last output beat has transferred
   * - 0x100 + 4 p
     - ``UPDATE_COUNT[p]``
     - RO
     - 0
     - Updates issued for pattern p
   * - 0x180 + 4 p
     - ``SKIP_COUNT[p]``
     - RO
     - 0
     - Candidates of pattern p skipped because an update of p was in flight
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
     - [0] ``DIRTY``, [1] ``SELECT``, [2] ``OWNER_FW``, the owner is firmware, [6:3] ``OWNER_TAG``, the owner's tag (0 when firmware owns the entry). The owner keeps its value when dirty clears

A register marked as captured per sector takes effect from the next sector on. ``CTRL`` and ``LLR_SCALE`` are captured at the sector's first input beat (see `Requests that meet`_), and ``ADAPT_CTRL``, ``P_LIMIT``, ``VAR_FLOOR``, ``VAR_CEIL``, ``INIT_DELTA`` and ``QUALITY_CTRL`` at its first output transfer (see `Controls`_ and `Sector quality`_). A register marked as read by initialization takes effect at the next initialization pass, which reads it in its first cycle. ``STATUS`` and ``ENTRY_STATE`` show the state in the cycle the read completes. Offsets 0x06C to 0x0FC and 0x200 to 0xFFC, and every offset from 0x2080, are unmapped.

Field indices 9 to 15 of the windows are unmapped, and an access to them, like a write to the active window, completes with an error at once, even during an initialization pass. ``CMD`` and ``ERROR`` act only when ``pstrb_i[0]`` is high. When ``CMD`` is written with ``INIT`` while a pass runs, the pass restarts. Every counter saturates at 2^32 - 1 and is cleared by ``CMD.CLEAR_STATS``. `Statistics`_ gives the exact cycle from which a read sees an event. A sticky bit set in the same cycle as its clear stays set. An ``ERROR`` event of cycle e is seen by reads that complete in cycle e + 2 or later, and a clear that completes in cycle c removes the events of cycles up to c - 2, so an event of cycle c - 1 or c stays set. A beat that both changes the tag or training flag and is the over-length beat adds 2 to ``FRAMING_COUNT``.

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
   * - A bank window access while updates are in flight or candidates arrive
     - The access waits until nothing is in flight, and no update issues from the cycle after its setup phase until it completes. A candidate checked in that cycle is skipped
   * - A status ready while updates are in flight
     - No further update issues, and the status is applied once the pipeline is empty
   * - A candidate checked in the cycle a status or command acts
     - The check sees the bank before the status or command. No update issues in a cycle in which a status is applied
   * - Two candidates of one pattern within 32 cycles
     - The later one is skipped and counted in ``SKIP_COUNT``
   * - A write-back and a status in one cycle
     - Cannot happen, because a status is applied only in a cycle with no update in flight
   * - ``CMD.INIT`` with updates in flight
     - The updates land, the pass then overwrites them, and the sector-owned entries it finds dirty are counted in ``DISCARD_COUNT``
   * - ``CMD.CLEAR_STATS`` in the cycle of an event
     - See `Statistics`_. No event is lost or counted twice
   * - ``CMD.INIT`` during a sector
     - Input and statuses wait during the pass, while output carries on. The sector in progress keeps its snapshot, and its candidates checked during the pass are skipped
   * - Tag or training change inside a sector
     - The first beat's values hold, see `Sample input`_

Reset
-----

There is one reset. While ``rst_ni`` is low and for two cycles after it rises, the block accepts no transfer on any port: ``s_axis_tready_o``, ``status_ready_o`` and ``pready_o`` are low, and ``m_axis_tvalid_o`` is low. A register access whose access phase falls in the third cycle after ``rst_ni`` rises, or later, completes in its first access cycle, even if its setup phase fell inside the reset window. Reset clears every register, counter, status and quality figure to its reset value, makes every entry clean, with select 0 and owned by firmware, drops all data and updates in flight, forgets every sector, and starts an initialization pass. Adaptation is off until ``ADAPT_CTRL`` enables it again. A reset in the middle of traffic ends every sector in progress: its remaining output beats are not sent. The first input beat after reset starts a new sector.

Throughput and latency
----------------------

With ``m_axis_tready_i`` held high and input offered every cycle, a 40,960-bit sector is accepted in at most 20,576 cycles, counted from its first beat to the first beat of the next sector, and every LLR leaves within 320 cycles of the beat that carried its sample. Every sector costs three window periods (96 cycles) of schedule on top of its beats, and a short sector costs at least four window periods in all.

Held high means since the block last held no beat whose LLR had not left. During an output stall the block goes on taking input until its sample store is full, and when input is then offered every cycle, the beats inside stay as many as the stall left, so a beat can take longer than 320 cycles (322 have been seen) until the block has emptied once.

A commanded initialization pass (``CMD.INIT``) refuses input for its whole length (``INIT_DRAIN`` plus 66 cycles, 106 in all), so a window that is open when the pass starts cannot fill, and the limit of 320 cycles does not hold for the beats of a sector during which a pass runs, restarts included. It holds again from the first sector that starts after the pass has ended.
