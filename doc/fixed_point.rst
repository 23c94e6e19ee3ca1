Fixed-point study
=================

The detector computes its branch costs, state metrics and LLRs in integers. The constants of that arithmetic come from a study that runs a bit-exact integer model of the detector against a double-precision max-log-MAP detector with the same coefficients, on synthetic sectors at a raw bit-error rate near 10^-2. The study takes the narrowest state metrics that meet both accuracy targets of the specification: hard decisions differ on at most 1 bit in 10^4, and the LLR error is at most 1 LSB on 99% of bits. You run it with ``make study``.

Chosen constants
----------------

.. list-table::
   :header-rows: 1

   * - Constant
     - Value
     - Meaning
   * - ``COST_D`` (D)
     - 7
     - Cost unit 2^-7 nat
   * - ``COST_CAP`` (C)
     - 2047
     - Channel cost cap, 16 nats
   * - ``APRI_CAP`` (A)
     - 2048
     - A-priori cap, 16 nats
   * - ``METRIC_W`` (w)
     - 15
     - State metric width
   * - ``ERR_FRAC``
     - 5
     - Fraction bits of the whitened error e
   * - ``SA`` reset
     - 1024
     - A-priori LLR LSB of 0.5 nat
   * - ``SO`` reset
     - 16
     - Output LLR LSB of 0.5 nat
   * - ``G0``, ``G1``, ``G2`` reset
     - 16, 32, 16
     - Ideal peak sample of 64
   * - ``INIT_VAR`` reset
     - 33656
     - 131.5 LSB^2, the noise variance about the ideal response with the taps off

*Interface specification* (section Detection) gives the arithmetic in full. Its figures at the chosen point, on 40 sectors of 40,960 bits (``make study``):

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Study
   * - Hard-decision mismatch
     - at most 10^-4
     - 6.7 x 10^-5 (110 of 1,638,400 bits)
   * - LLRs within 1 LSB
     - at least 0.99
     - 0.9986
   * - Largest \|LLR\| inside a 512-bit burst
     - at most 1
     - 0
   * - Errors added more than 16 bits from a burst
     - at most 2
     - 0

These figures come from the integer model. The RTL figures are measured by ``make accuracy``.

Operating point
---------------

The channel (``dv/py/channel.py``) writes random NRZ bits as erf transitions, each with its own jitter and PW50, samples them at the bit centres, adds white noise and baseline pops, and equalizes to the target with a fixed 15-tap least-squares FIR. Samples are rounded and clipped to signed 8 bits.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
   * - Normalized density PW50/T
     - 2.0
   * - Transition jitter
     - 0.20 T rms
   * - PW50 variation
     - 4% rms
   * - Electronic SNR (saturation level over noise rms)
     - 28 dB
   * - Baseline pops
     - 2.5 x 10^-5 per bit, 0.2 to 0.4 of the saturation level, decaying over 48 bits
   * - Target g
     - 16, 32, 16

The coefficient bank is a least-squares fit to two training sectors with known bits, rounded to the detector codes, and the double-precision detector uses the exact values of those codes. The jitter dominates the noise, so the pattern-dependent bank pays off. With the double-precision detector the raw BER is 1.03 x 10^-2 with the pattern bank, 2.17 x 10^-2 with one shared predictor set (52% fewer errors with the pattern bank), and 4.0 x 10^-2 with the initial bank. These are least-squares banks, and the adaptation target itself is measured with the RLS, not here.

Method
------

A hard-decision mismatch is a bit whose APP has a different sign in the two detectors. The LLR error is the integer model's 6-bit extrinsic LLR minus the double-precision extrinsic LLR scaled by 2^D * SO / 1024, rounded half up and clamped to +-31.

The coarse sweep covers every w from 12 to 16 and every D from 3 to 8, with C + A at its largest legal value in two splits (balanced, C = 2^(w-4) - 1 and A = 2^(w-4); cost-heavy, C = 3 * 2^(w-5)), for the whitened error with 2, 4 and 5 fraction bits, on three sectors. SO and SA follow D to keep a 0.5-nat LLR LSB. Points with at most 2 x 10^-4 mismatch and at least 0.99 of LLRs within 1 LSB are rerun on all 40 sectors. The chosen point is the narrowest w whose mismatch on the 40 sectors stays below three quarters of the target, because the mismatches come in runs of two to six bits (a near-tie between two paths flips every bit on which they differ) and the rate on a few hundred thousand bits moves by about that much between sets of sectors. It must also meet both targets with a-priori LLRs of mean 3 and 8 nats.

Sweep
-----

Each cell gives the mismatch rate and the fraction of LLRs within 1 LSB, on 40 sectors, or on the three coarse sectors where marked with \*. ``build/study/report.rst`` holds every table.

.. table:: Whitened error with two fraction bits, balanced caps

   ==  =========  ================  ================  ================  ================  ================  ================
   w   C/A        D=3               D=4               D=5               D=6               D=7               D=8
   ==  =========  ================  ================  ================  ================  ================  ================
   12  255/256    5.5e-04 / 0.998*  2.7e-04 / 0.999*  1.1e-03 / 0.634*  1.6e-02 / 0.014*  1.6e-01 / 0.006*  5.0e-01 / 0.006*
   13  511/512    5.5e-04 / 0.998*  2.7e-04 / 1.000*  2.4e-04 / 0.999*  1.1e-03 / 0.633*  1.6e-02 / 0.014*  1.6e-01 / 0.006*
   14  1023/1024  5.5e-04 / 0.998*  2.7e-04 / 1.000*  2.4e-04 / 1.000*  2.2e-04 / 0.999   1.1e-03 / 0.635*  1.6e-02 / 0.014*
   15  2047/2048  5.5e-04 / 0.998*  2.7e-04 / 1.000*  2.4e-04 / 1.000*  2.1e-04 / 1.000   2.2e-04 / 0.999   1.1e-03 / 0.636*
   16  4095/4096  5.5e-04 / 0.998*  2.7e-04 / 1.000*  2.4e-04 / 1.000*  2.1e-04 / 1.000   2.1e-04 / 1.000   2.2e-04 / 0.999
   ==  =========  ================  ================  ================  ================  ================  ================

.. table:: Whitened error with five fraction bits, balanced caps

   ==  =========  ================  ===============  ================  ================  ================  ================
   w   C/A        D=3               D=4              D=5               D=6               D=7               D=8
   ==  =========  ================  ===============  ================  ================  ================  ================
   12  255/256    6.6e-04 / 0.999*  3.0e-04 / 0.999  1.0e-03 / 0.633*  1.6e-02 / 0.014*  1.6e-01 / 0.006*  5.0e-01 / 0.006*
   13  511/512    6.6e-04 / 0.999*  2.9e-04 / 1.000  1.6e-04 / 0.999   9.9e-04 / 0.633*  1.6e-02 / 0.014*  1.6e-01 / 0.006*
   14  1023/1024  6.6e-04 / 0.999*  2.9e-04 / 1.000  1.4e-04 / 1.000   1.2e-04 / 0.999   9.7e-04 / 0.635*  1.6e-02 / 0.014*
   15  2047/2048  6.6e-04 / 0.999*  2.9e-04 / 1.000  1.4e-04 / 1.000   1.0e-04 / 1.000   6.7e-05 / 0.999   9.7e-04 / 0.636*
   16  4095/4096  6.6e-04 / 0.999*  2.9e-04 / 1.000  1.4e-04 / 1.000   1.0e-04 / 1.000   5.6e-05 / 1.000   6.3e-05 / 0.999
   ==  =========  ================  ===============  ================  ================  ================  ================

.. table:: Whitened error with five fraction bits, cost-heavy caps

   ==  =========  ================  ===============  ================  ================  ================  ================
   w   C/A        D=3               D=4              D=5               D=6               D=7               D=8
   ==  =========  ================  ===============  ================  ================  ================  ================
   12  384/127    6.6e-04 / 0.999*  2.9e-04 / 1.000  1.6e-04 / 0.972*  4.4e-03 / 0.171*  3.9e-02 / 0.008*  2.9e-01 / 0.006*
   13  768/255    6.6e-04 / 0.999*  2.9e-04 / 1.000  1.4e-04 / 1.000   1.3e-04 / 0.971*  4.3e-03 / 0.170*  3.9e-02 / 0.008*
   14  1536/511   6.6e-04 / 0.999*  2.9e-04 / 1.000  1.4e-04 / 1.000   1.0e-04 / 1.000   8.1e-05 / 0.972*  4.3e-03 / 0.170*
   15  3072/1023  6.6e-04 / 0.999*  2.9e-04 / 1.000  1.4e-04 / 1.000   1.0e-04 / 1.000   5.6e-05 / 1.000   8.1e-05 / 0.972*
   16  6144/2047  6.6e-04 / 0.999*  2.9e-04 / 1.000  1.4e-04 / 1.000   1.0e-04 / 1.000   5.6e-05 / 1.000   5.1e-05 / 1.000
   ==  =========  ================  ===============  ================  ================  ================  ================

With two fraction bits in e the mismatch settles near 2 x 10^-4 whatever D and w are. Rounding the prediction to a quarter of a sample LSB moves a branch cost by about e * delta / s2, and the low-noise patterns of this channel have s2 near 10 LSB^2, so the error reaches a tenth of a nat on competing paths. Five fraction bits bring the chosen point to 6.7 x 10^-5. A cap below about 16 nats cuts the LLRs of many bits, and a cost unit coarser than 2^-6 nat costs hard decisions. The cost-heavy split at w = 15 has fewer mismatches but caps the a-priori term at 8 nats, which fails the LLR target with 8-nat a-priori LLRs (0.9893). The balanced split at w = 15 keeps 0.9958 and 0.9922 there.

Sixteen-bit metrics with 32-nat caps would give 5.6 x 10^-5 and every LLR within 1 LSB, for one more bit in every metric and adder of the recursions.

Output scale
------------

At the chosen point the 0.5-nat output LSB (SO = 16) leaves 0.9986 of LLRs within 1 LSB and clamps 19% of bits at 15.5 nats, while the mutual information between a bit and its 6-bit LLR (0.954 bit) hardly changes from 0.375 to 1 nat. SA = 16384 / SO reads the decoder's LLRs back on the same scale.

Erasure bursts
--------------

Every one of the 40 sectors is run again with a 512-bit burst erased, one starting at the first bit, one ending at the last bit, and the rest at random places, and its decisions are compared with those of the same sector without the burst. Every step whose pattern holds an erased bit has equal channel costs, so the APP inside a burst is exactly zero. No burst added an error more than 16 bits away, and at most 8 were added within 16 bits.

Running the study
-----------------

``make study`` calls ``python3 dv/py/study.py --out build/study``. It takes about four minutes with six workers (``--jobs``), prints its progress, and exits with 1 when the chosen point misses an accuracy or erasure target or the pattern bank gives less than 25% fewer errors than one shared predictor set. It writes ``report.rst`` (every table), ``sweep.csv``, ``localparams.svh`` (the chosen constants) and ``coefficients.txt`` (the bank of the operating point) to ``build/study``.

``python3 dv/py/detector.py --selftest`` compares the vectorized integer model with a step-by-step one and with unbounded metrics. ``python3 dv/py/channel.py --out DIR`` writes sectors and their coefficient file for the testbench (``--erase START LENGTH`` adds a burst to every sector and also writes the sector without it, ``--prior-mean`` adds a-priori LLRs), and ``dv/py/accuracy.py`` checks the testbench's LLR dumps against the double-precision detector.

.. list-table:: Files shared with the testbench
   :header-rows: 1

   * - File
     - Lines
   * - Sector
     - ``sector bits=N tag=T training=0|1``, then N/2 lines ``y0 y1 l0 l1 e0 e1 k0 k1`` in decimal: samples, a-priori LLRs, erasure flags and known bits of bits 2j and 2j+1
   * - Coefficients
     - 32 lines ``p m0 m1 m2 t1 t2 V`` in detector codes, in pattern order
   * - LLR dump
     - one line ``x0 x1`` per output beat, signed decimal
   * - APP dump
     - one line ``app0 app1`` per output beat, APP in cost units
