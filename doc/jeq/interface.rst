Equalizer interface specification
=================================

bhr_jeq is the read channel's front end for one actuator. It takes the ADC samples of the two readers of a TDMR head, resamples both at the symbol instants found by its timing loop, combines them in one joint FIR that LMS adapts toward a programmable 3-tap target, finds the sync mark and hands each sector's data symbols to the sector buffer from which the detector reads them. This page is what you need to drive the block and to predict every value it returns. Values are given bit-exactly, so that a transaction model built from this page matches the block bit for bit. Cycle timing is given only where a value depends on it.

The block has one clock (``clk_i``, 640 MHz, the ADC sample clock divided by four) and one active-low asynchronous reset (``rst_ni``). Everything described here is synchronous to ``clk_i``.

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
     - Clock, 640 MHz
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
     - Low only while the block is in reset
   * - ``s_axis_tdata_i``
     - in
     - 64
     - Four samples of each reader, see `Sample input`_
   * - ``s_axis_tuser_i``
     - in
     - 4
     - Sector tag, taken at the sector's first beat
   * - ``s_axis_tlast_i``
     - in
     - 1
     - Last beat of the read gate
   * - ``m_axis_tvalid_o``
     - out
     - 1
     - Symbol beat valid
   * - ``m_axis_tready_i``
     - in
     - 1
     - Symbol beat accepted when both are high
   * - ``m_axis_tdata_o``
     - out
     - 32
     - Four equalized data symbols, see `Symbol output`_
   * - ``m_axis_tkeep_o``
     - out
     - 4
     - Lanes that hold a symbol
   * - ``m_axis_tuser_o``
     - out
     - 7
     - [3:0] sector tag, [4] ``SYNC_MISS``, [5] ``TRUNCATED``, [6] ``OVERFLOW``
   * - ``m_axis_tlast_o``
     - out
     - 1
     - Last beat of the sector
   * - ``paddr_i``
     - in
     - 12
     - APB4 byte address; bits [1:0] are ignored
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB4 transfer control
   * - ``pwdata_i``
     - in
     - 32
     - Write data
   * - ``pstrb_i``
     - in
     - 4
     - Write byte strobes
   * - ``pprot_i``
     - in
     - 3
     - Ignored
   * - ``prdata_o``
     - out
     - 32
     - Read data
   * - ``pready_o``
     - out
     - 1
     - High in every access phase outside reset, except for a ``TAP`` write that waits (see `Taps`_)
   * - ``pslverr_o``
     - out
     - 1
     - Error response, see `Registers`_

Sample input
------------

Every beat carries four consecutive samples of each reader, signed 8-bit: reader 1 sample j in ``s_axis_tdata_i[8j+7:8j]`` and reader 2 sample j in ``s_axis_tdata_i[32+8j+7:32+8j]``, with j = 0 the oldest. A beat is taken in every cycle in which ``s_axis_tvalid_i`` and ``s_axis_tready_o`` are high. ``s_axis_tready_o`` is low only while the block is in reset, so the source never waits. The source may leave gaps between beats. A gap changes no value, only when values appear.

A read gate is one sector. Its first beat is the first beat after reset or after a beat with ``s_axis_tlast_i`` high, and the sector's tag is ``s_axis_tuser_i`` of that beat. The tag of later beats is ignored. A sector of one beat is legal.

The sector's configuration is captured at its first beat: every register of `Register map`_ marked *captured* takes effect from the next first beat after it is written, and a sector is processed with the values it captured, wherever in the block it is. For each reader r, the raw samples of a sector are numbered raw_r[0], raw_r[1], ... in order of arrival, and count_r is the number received so far (four per beat).

Lost sectors
~~~~~~~~~~~~

Every sector holds one of 16 slots from its first beat until its last output beat has left and the block has finished with it (see `Flow control`_). A first beat that arrives while all 16 slots are held starts a lost sector. A lost sector is dropped whole: none of its beats enters the datapath, it produces no output, ``STATUS.LOST`` is set and ``LOST_COUNT`` and ``SECTOR_COUNT`` increment. Nothing else of the block changes, and the next sector follows the sector before the lost one as if the lost one had not been there.

Symbol output
-------------

Each sector that is not lost leaves as one sequence of beats with its tag in ``m_axis_tuser_o[3:0]`` on every beat, in the order the sectors came in. A beat holds up to four data symbols, lane j in ``m_axis_tdata_o[8j+7:8j]``: beat b of a sector holds data symbols 4b to 4b + 3. ``m_axis_tkeep_o`` is 4'b1111 on every beat but the last, and on the last beat has bit j set for each lane that holds a symbol. Only the last beat has ``m_axis_tlast_o`` high, and only the last beat carries flags in ``m_axis_tuser_o[6:4]``, which read 0 on the others.

Let n be the number of data symbols the sector delivers (see `Sync mark and data`_):

* With no flag set, n is the programmed data length, and the sector is ceil(n / 4) beats.
* With ``TRUNCATED`` alone, n is the number of data symbols the read gate held, and the sector is ceil(n / 4) beats, or one beat with tkeep 0 when n is 0.
* With ``SYNC_MISS``, the sector is one beat with tkeep 0. ``TRUNCATED`` is never set with it.
* With ``OVERFLOW`` (see `Flow control`_), the sector is the whole beats of data symbols that entered the output FIFO, followed by one beat with tkeep 0, tlast and the flags. ``TRUNCATED`` may be set with it.

The data symbols are the 8-bit output o of `Joint FIR`_ at the data symbols' positions.

Sector format and modes
-----------------------

A read gate holds a preamble (NRZ 1100 repeated), the sync mark and the data, usually followed by a few bits of postamble. The block numbers the symbol instants it places in a sector from 0 and handles them in groups of four: group g holds symbols 4g to 4g + 3, with lane j the symbol 4g + j. Every group is handled in one of two modes, with A = max(``LOOP_LEN.ACQ_GROUPS``, 28):

* Acquisition, groups 0 to A - 1: the zero-phase start from groups 4 to 7 sets the phase before group 28, the phase detector of groups 28 to A - 1 takes its decisions from the preamble table, and the loop runs with the acquisition gains. The LMS is held.
* Tracking, groups A onward: the phase detector takes the Viterbi's decisions, the loop runs with the tracking gains, the sync mark is searched from symbol 4A on, and after the mark the data symbols leave on m_axis and the LMS adapts.

Program ``ACQ_GROUPS`` as the preamble length in groups. Tracking starts in the preamble's last groups, or on the sync mark, depending on where the block's symbol count lands against the written bits, and the search window must cover that offset (see `Sync mark and data`_).

Arithmetic
----------

All values are integers, and every step is exact unless it rounds. ``>>>`` is an arithmetic right shift (rounding towards minus infinity), ``>>`` a logical one. sat_w(x) clamps x to the signed w-bit range. A bit b stands for the symbol a = 2b - 1. The target taps g0, g1, g2 are ``TARGET`` of the sector, signed, in sample units (16 is 1.0). The ideal value of a symbol with bits b[k], b[k-1], b[k-2] is id(b[k], b[k-1], b[k-2]) = g0 a[k] + g1 a[k-1] + g2 a[k-2].

Constants
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Name
     - Value
     - Meaning
   * - D
     - 24
     - Delay of a tracking phase error, in groups
   * - D_acq
     - 14
     - Delay of an acquisition phase error, in groups
   * - D_lms
     - 20
     - Delay of an LMS update, in groups
   * - Z
     - 4
     - Groups of the zero-phase start estimate, groups 4 to 7
   * - G_zps
     - 28
     - First group placed with the zero-phase start
   * - A_min
     - 28
     - Shortest acquisition, in groups

Delayed streams
~~~~~~~~~~~~~~~

Reader r's integer delay S_r is ``SKEW.R1_DELAY`` or ``SKEW.R2_DELAY``. Its delayed stream has count_r samples, s_r[m] = raw_r[m - S_r] for S_r <= m < count_r and s_r[m] = 0 for m < S_r (also for m < 0). The delayed reader's last S_r raw samples are not used, so program the delay on the reader that leads, and the other reader's delay as 0. Nothing of an earlier sector is ever used.

NCO and placement
~~~~~~~~~~~~~~~~~

The loop state is the base t (positions in samples with 16 fraction bits), the frequency term f (unsigned, 24 fraction bits, so that the symbol period is 1 + f / 2^24 samples) and the applied errors. At a sector's start t = 0, and f is the carried term (see `Frequency carry`_) or else min(``RATIO``, 2^22).

Group m is placed as follows, in order:

#. The error applied at m, if any, is chosen: E = E[m - D_acq] with shifts (kp, ki) = (``KP_ACQ``, ``KI_ACQ``) when G_zps <= m - D_acq < A; E = E[m - D] with (``KP_TRK``, ``KI_TRK``) when m - D >= A; otherwise no error is applied and the group coasts. E[g] is the phase error of group g (see `Phase detectors`_).
#. With an error: f_raw = f - (E >>> ki), and f becomes f_raw clamped to [0, 2^22]. The sector reaches the clamp if f_raw was outside that range. prop = E >>> kp. Without an error, prop = 0.
#. The period is P = 2^16 + (f >> 8), 17 bits.
#. The four instants are x[k] = t + (k + 1) P for lane k = 0 to 3.
#. The advance is adv_raw = 4 P - prop, and adv = adv_raw clamped to [4 * 2^16, 5 * 2^16]. The sector reaches the clamp if adv_raw was outside that range. For group G_zps - 1 the zero-phase jump J is added after the clamp: adv = clamp(adv_raw) + J.
#. t becomes t + adv for the next group.

For lane k, reader 1 interpolates at x1 = x[k] and reader 2 at x2 = x[k] + ``SKEW.R2_FRAC`` * 2^10. For reader r at x_r, the integer position is n_r = x_r >>> 16 and the phase mu_r = (x_r >> 10) mod 64.

Group m is placed only when both delayed streams hold its last tap: n_r of lane 3, plus 4, is below count_r for r = 1 and 2. It is placed in the first cycle in which this holds and the block is not busy with an earlier group, and at most one group is placed per cycle. When the read gate has ended and group m cannot be placed, the sector has m groups and no more.

Interpolator
~~~~~~~~~~~~

For reader r at integer position n and phase mu, with h[mu][i] the coefficients of the constant table ``bhr_jeq_interp_pkg::COEF`` (signed 10-bit, 8 fraction bits, see `Interpolator table`_):

u = (sum over i = 0..7 of h[mu][i] * s_r[n - 3 + i] + 32) >>> 6

u is 12-bit signed with two fraction bits and needs no saturation, because every phase's absolute coefficient sum is below 1024. u_r[4g + k] is the value of lane k of group g. Values at symbol positions before 0 are 0.

Interpolator table
~~~~~~~~~~~~~~~~~~

The table is generated by ``rtl/gen/gen_jeq_interp.py`` into ``rtl/bhr_jeq_interp_pkg.sv`` and is part of this specification. Phase mu interpolates at the fraction mu / 64 between s[n] and s[n + 1], and phase 0 is the sample s[n] itself (h[0][3] = 256, all others 0).

Joint FIR
~~~~~~~~~

The 20 tap registers w are signed 20-bit with 18 fraction bits: w1[j] and w2[j] for reader 1 and 2, j = 0 to 9. The FIR coefficient of a tap is c = sat10((w + 512) >>> 10), 8 fraction bits. For symbol k:

y[k] = sat16((sum over j = 0..9 of c1[j] u_1[k - j] + c2[j] u_2[k - j] + 32) >>> 6)

y has four fraction bits. The 8-bit output is o[k] = sat8((y[k] + 8) >>> 4). Group g is filtered with the taps after the LMS updates of groups 0 to g - D_lms of its sector (see `LMS`_), starting from the sector's initial taps.

Tentative Viterbi
~~~~~~~~~~~~~~~~~

The Viterbi runs on every group of the sector from group 0. Its state after symbol k is s = 2 b[k] + b[k-1].

#. Symbol cost: c(k; b[k], b[k-1], b[k-2]) = min(255, |y[k] - 16 id(b[k], b[k-1], b[k-2])| >> 2).
#. Branch of a group: from state p = 2 b[4g-1] + b[4g-2] to state s = 2 b[4g+3] + b[4g+2], over the four paths of b[4g] and b[4g+1], path index i = 2 b[4g+1] + b[4g]. The branch cost B(p, s) is the smallest of the four path sums of c over the group's symbols, the lowest path index on a tie.
#. Metrics are 12 bits modulo 4096, all 0 at the sector's start. The candidate of p for s is cand(p) = (M[p] + B(p, s)) mod 4096. Candidate p beats q (p < q) when (cand(p) - cand(q)) mod 4096 is 0 or at least 2048. The winner is the p that beats all others, so the lowest index wins a tie, and M[s] becomes cand(winner).
#. Survivors are 22 bits, bit 0 the newest symbol. At the sector's start the survivor of state p is p[0] in bit 1 and p[1] in bit 0, every other bit 0. For each state s, the survivor becomes {R[winner][17:0], b[4g], b[4g+1], b[4g+2], b[4g+3]} along its winning path, where R is the survivor before the group.
#. After group g + 4, the survivor R of state 0 gives the decisions of group g: b[4g + j] = R[19 - j] for j = 0 to 3, with b[4g - 1] = R[20] and b[4g - 2] = R[21]. The ideal values of group g are d[4g + j] = id(b[4g+j], b[4g+j-1], b[4g+j-2]).

The decisions of a sector's last four groups are never formed. Their symbols have no decision and no ideal value.

The metric spread stays within 4 * 255 and two candidates differ by at most 8 * 255 = 2040 < 2048, so the modulo compare is exact.

Phase detectors
~~~~~~~~~~~~~~~

With y'[k] = y[k] >>> 2 (14 bits) and decisions d, the phase error of symbol k is eps[k] = y'[k-1] d[k] - y'[k] d[k-1], and E[g] is the sum of eps over the group's four symbols (the previous group's lane 3 serves as k - 1 for lane 0). E is positive when the instants are late.

* Acquisition, groups 28 to A - 1: d[k] is the preamble table entry for (y[k-1] >= 0, y[k] >= 0): (1, 1) gives -g0 + g1 + g2, (1, 0) gives -g0 - g1 + g2, (0, 0) gives g0 - g1 - g2 and (0, 1) gives g0 + g1 - g2.
* Tracking, groups A onward: d[k] are the Viterbi's ideal values. E[g] exists only for groups with decisions.

Zero-phase start
~~~~~~~~~~~~~~~~

From groups 4 to 7: X = sum of (y'[4g] - y'[4g+2]) and Y = sum of (y'[4g+1] - y'[4g+3]). The first four groups are left out because the FIR and the interpolator still hold the zeros before the sector there, which bias the estimate. The target's preamble vector is Xt = g0 + g1 - g2, Yt = -g0 + g1 + g2. Each of the two vectors (X, Y) and (Xt, Yt) gives an angle z, and the two angles give the jump:

#. Fold the vector (vx, vy) into the first quadrant: (x, y) = (vx, vy) when vx > 0 and vy >= 0; (vy, -vx) when vx <= 0 and vy > 0; (-vx, -vy) when vx < 0 and vy <= 0; (-vy, vx) when vx >= 0 and vy < 0; (0, 0) when both are 0.
#. z = 0, then for i = 0 to 9: when y > 0, (x, y, z) become (x + (y >>> i), y - (x >>> i), z + a[i]); otherwise (x - (y >>> i), y + (x >>> i), z - a[i]), with a = 2048, 1209, 639, 324, 163, 81, 41, 20, 10, 5 (``CORDIC_ANGLE`` of the package, a quarter turn being 4096). x and y are 32-bit signed and never overflow.
#. With z_m from (X, Y) and z_t from (Xt, Yt): phi = ((z_m - z_t + 32) >>> 6) mod 64, and J = (phi P) >> 6, with P the period of group G_zps - 1.

J moves the instants forward by the fraction of a symbol that brings them onto the target's preamble phase. A sector with fewer than 28 groups never reaches the jump.

Frequency carry
~~~~~~~~~~~~~~~

A sector starts with the f that the previous sector (the last one not lost) had after its last placed group when that sector found its sync mark in a group whose tracking error was applied (the mark's last symbol in a group g with g + D at most its last group), never reached the clamp, and no ``RATIO`` write came between the two sectors' first beats or in the cycle of the second. Otherwise it starts from ``RATIO``. A lost sector in between does not count as a first beat here, so a ``RATIO`` write before a lost sector cancels the carry into the next sector that takes a slot. After reset the first sector starts from ``RATIO``.

LMS
~~~

For each symbol k with a decision, the error is e[k] = sat12(y[k] - 16 d[k]), four fraction bits. A symbol is a data symbol when it is one of the sector's delivered or dropped data symbols (see `Sync mark and data`_). For group g, each tap (r, j) has the gradient G = sum over the group's data symbols k with a decision of e[k] u_r[k - j]. Unless ``CTRL.FREEZE`` is set, every tap but reader 1's tap ``LMS.MAIN`` becomes sat20(w - ((G + 2^(mu-1)) >>> mu)) with mu = ``LMS.MU`` (w - G when mu is 0). The held tap keeps its value. A group without data symbols changes nothing.

The update of group g applies before group g + D_lms of the same sector is filtered. Updates of the last D_lms groups of a sector are dropped.

Initial taps
~~~~~~~~~~~~

A sector starts with the taps that the previous sector (not lost) filtered its last group with, or started with when it had no group. Then the tap values captured at its first beat (see `Taps`_) replace their taps. After reset the taps are reader 1's tap ``MAIN`` at 1.0 (262144), where ``MAIN`` is its reset value 4, and all others 0, with nothing pending.

Sync mark and data
~~~~~~~~~~~~~~~~~~

L = ``SYNC_CTRL.LEN`` clamped to [8, 32], T = ``SYNC_CTRL.TOL``, W = max(``SYNC_CTRL.WINDOW``, 1) and N = ``DATA_LEN`` clamped to [1, 40960]. The mark's first bit is ``SYNC_PATTERN[L-1]`` and its last bit ``SYNC_PATTERN[0]``.

A mark ends at symbol e when e - L + 1 >= 4A, the symbols e - L + 1 to e all have decisions, and the decided bits differ from the pattern in at most T places. The search covers e = 4A + L - 1 to 4A + L + W - 2. The first e in that range at which a mark ends is the sync position. The data symbols are then e + 1 to e + N.

* When the symbols of the whole range have decisions and no mark ends in it, the sector has ``SYNC_MISS``.
* When the sector's groups end before the range is decided or before symbol e + N, the sector has ``TRUNCATED``. The data symbols that the sector's groups hold are delivered, also those of the last four groups, which have no decision.

Flow control
------------

Data beats enter an output FIFO of 66 beats, and the last beat of each sector is held apart until the sector closes. The FIFO is full when it holds 66 beats, even in a cycle in which a beat leaves it, so a data beat that arrives in that cycle finds it full. When a data beat finds the FIFO full, it and every later data symbol of the sector are dropped, and the sector closes with ``OVERFLOW``. A group is placed at most once per cycle, so at most one data beat enters the FIFO a cycle. When ``m_axis_tready_i`` has been high in every cycle since ``m_axis_tvalid_o`` was last low, the FIFO holds at most one beat, and an output stall of up to 64 cycles that begins then loses no data, at every supported ratio. Stalls that follow each other with only a few ready cycles between them add up, and a stall loses data only when it outlasts the FIFO's free space.

A sector's slot is freed when its last beat has been taken and its groups have all passed the block, which is when the sector is reported (see `Readouts`_). The slot is free from the cycle after the later of the two. Slots are used in order. A sector is lost only when 16 sectors hold slots at its first beat, which takes an output stall that lasts over 16 sector starts. With read gates of one beat each arriving back to back, a stall of 16 cycles is enough to lose a sector. With gates of G beats, a stall of about 16 G cycles is.

Registers
---------

Registers are 32 bits wide at word addresses. Bits outside the listed fields read 0 and ignore writes. An access to an unmapped address, or a write to a read-only register, completes with ``pslverr_o`` high and changes nothing, and such a read returns 0. A write to a read-write register applies ``pstrb_i`` byte by byte. ``CMD`` and ``STATUS`` act only when ``pstrb_i[0]`` is high. Every access but a waiting ``TAP`` write completes in its first access cycle, and a write is visible to reads from the next cycle.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4A45_0100
     - Block identifier and version
   * - 0x004
     - ``CTRL``
     - RW
     - 0
     - [0] ``FREEZE``, LMS frozen (captured)
   * - 0x008
     - ``TARGET``
     - RW
     - 0x0010_2010
     - [7:0] ``G0``, [15:8] ``G1``, [23:16] ``G2``, signed, sample units (captured)
   * - 0x00C
     - ``RATIO``
     - RW
     - 0x0011_26E9
     - [22:0] frequency term, symbol period minus one sample with 24 fraction bits (captured). Supported range 1.005 to 1.24375 samples a symbol. A write also cancels the frequency carry
   * - 0x010
     - ``SKEW``
     - RW
     - 0
     - [5:0] ``R1_DELAY``, [13:8] ``R2_DELAY``, integer delays in samples; [21:16] ``R2_FRAC``, reader 2's fractional offset in 1/64 sample (captured)
   * - 0x014
     - ``LOOP_GAIN``
     - RW
     - 0x0605_0404
     - [4:0] ``KP_ACQ``, [12:8] ``KI_ACQ``, [20:16] ``KP_TRK``, [28:24] ``KI_TRK``, right shifts (captured)
   * - 0x018
     - ``LOOP_LEN``
     - RW
     - 0x40
     - [7:0] ``ACQ_GROUPS``, acquisition length in groups, at least 28 in effect (captured)
   * - 0x01C
     - ``LMS``
     - RW
     - 0x0408
     - [4:0] ``MU``, step 2^-(MU+12); [11:8] ``MAIN``, reader 1's held tap, 0 to 9 (captured; values above 9 hold no tap)
   * - 0x020
     - ``SYNC_PATTERN``
     - RW
     - 0
     - [31:0] sync mark, last bit in bit 0 (captured)
   * - 0x024
     - ``SYNC_CTRL``
     - RW
     - 0x0040_0010
     - [5:0] ``LEN``, mark length in bits; [9:8] ``TOL``, bit differences allowed; [25:16] ``WINDOW``, search window in symbols (captured)
   * - 0x028
     - ``DATA_LEN``
     - RW
     - 0xA000
     - [15:0] data symbols per sector (captured)
   * - 0x02C
     - ``STATUS``
     - RW1C
     - 0
     - Sticky flags, write 1 to clear: [0] ``CLAMP``, [1] ``LOST``, [2] ``SYNC_MISS``, [3] ``TRUNCATED``, [4] ``OVERFLOW``
   * - 0x030
     - ``CMD``
     - WO
     - 0
     - [0] ``CLEAR_COUNTS``: write 1 to clear every counter; reads return 0
   * - 0x040
     - ``SECTOR_COUNT``
     - RO
     - 0
     - Sectors started, lost ones included
   * - 0x044
     - ``SYNC_MISS_COUNT``
     - RO
     - 0
     - Sectors closed with ``SYNC_MISS``
   * - 0x048
     - ``TRUNCATED_COUNT``
     - RO
     - 0
     - Sectors closed with ``TRUNCATED``
   * - 0x04C
     - ``OVERFLOW_COUNT``
     - RO
     - 0
     - Sectors closed with ``OVERFLOW``
   * - 0x050
     - ``LOST_COUNT``
     - RO
     - 0
     - Lost sectors
   * - 0x054
     - ``CLAMP_COUNT``
     - RO
     - 0
     - Sectors that reached the clamp
   * - 0x060
     - ``LAST_TAG``
     - RO
     - 0
     - [3:0] tag of the sector the readouts belong to; [8] ``VALID``, a sector has been reported since reset
   * - 0x064
     - ``SYNC_POS``
     - RO
     - 0
     - [17:0] sync position e; [31] ``FOUND``
   * - 0x068
     - ``SSE``
     - RO
     - 0
     - Sum of e[k]^2 over the data symbols with a decision, saturating at 2^32 - 1
   * - 0x06C
     - ``FINAL_FREQ``
     - RO
     - 0
     - [22:0] f after the sector's last placed group
   * - 0x070
     - ``FINAL_PHASE``
     - RO
     - 0
     - [15:0] fraction of the base t of the sector's last placed group
   * - 0x100 + 4i
     - ``TAP[i]``
     - RW
     - see `Initial taps`_
     - [19:0] tap i, signed, 18 fraction bits; i = j for reader 1's tap j and i = 10 + j for reader 2's, i = 0 to 19

Counters
~~~~~~~~

Every counter is 32 bits and saturates at 2^32 - 1. ``SECTOR_COUNT`` and ``LOST_COUNT`` count at a sector's first beat, and a read that completes in that cycle returns the count before it. The others count when the sector is reported (see `Readouts`_), and the sticky flags of ``STATUS`` are set at the same time, except ``LOST``, which is set at the first beat. ``CLAMP_COUNT`` and ``STATUS.CLAMP`` count every sector that reached the clamp in any of its groups. The jump J is never clamped and never counts as reaching the clamp.

Readouts
~~~~~~~~

A sector is reported when its end has passed the whole block, after its last beat has entered the output. This is at most 32 cycles after the sector's last input beat was taken, whatever the output does, so the report can come before the last output beat is taken. The output may also close a sector long before its last input beat, when the data field ends early in the read gate. The report writes ``LAST_TAG``, ``SYNC_POS``, ``SSE``, ``FINAL_FREQ`` and ``FINAL_PHASE`` in one cycle, and counts the sector's flags. ``SYNC_POS`` reads 0 with ``FOUND`` clear when no mark was found. ``FINAL_FREQ`` and ``FINAL_PHASE`` read 0 for a sector without groups.

Taps
~~~~

A write of ``TAP[i]`` makes the written value pending for tap i. It replaces an earlier pending value of the same tap. A write with some strobes low takes the bytes it does not write from the value a read of ``TAP[i]`` returns in the cycle of the write, not from a pending value. The next first beat that takes a slot captures every pending value and clears them, and the captured values become taps when that sector starts, as `Initial taps`_ says. Up to four captured sets can wait for their sectors to start. While four wait, a ``TAP`` write waits (``pready_o`` low) until the oldest of them has started, which takes a few tens of cycles at most.

A read returns the tap as the FIR last used it. Between sectors that is the value the next sector starts from, unless values were captured for it. While sectors are in the block, that is the taps of a group of one of them.

Requests that meet
------------------

* A register write during a sector changes nothing of that sector. It takes effect from the next sector's first beat, which captures it. A write in the same cycle as a first beat is captured by that sector.
* A ``RATIO`` write cancels the frequency carry as `Frequency carry`_ states, whatever the value written.
* A ``TAP[i]`` write is captured by the next first beat and meets the LMS only when that sector starts, where the captured value wins over the value the LMS left. A write in the same cycle as a first beat is captured by that sector.
* ``CMD.CLEAR_COUNTS`` in the same cycle as a counted event clears the counter, and the event is not counted.
* A ``STATUS`` write of 1 in the same cycle as the event that sets the bit leaves the bit set.
* A report and a read of a readout in the same cycle: the read returns the value before the report.

Reset
-----

There is one reset. While ``rst_ni`` is low and for two cycles after it rises, the block is in reset and accepts no transfer on any port: ``s_axis_tready_o`` and ``pready_o`` are low, and ``m_axis_tvalid_o`` is low. A register access whose access phase falls in the third cycle after ``rst_ni`` rises, or later, completes in its first access cycle, even if its setup phase fell inside the reset window. Reset returns every register to its reset value, empties every queue and window, cancels every sector in flight (none of them is output), clears the frequency carry and sets the taps to their reset values. The first beat after reset starts a sector, and an APB access in the first cycle after reset behaves as at any later time.

Throughput and latency
----------------------

With ``m_axis_tready_i`` held high, a beat is taken in every cycle, for a whole sector and back to back. Every data symbol leaves within 64 cycles of the beat that lets its group be placed, the beat that brings count_r past n_r + 4 of lane 3 for the later of the two readers.
