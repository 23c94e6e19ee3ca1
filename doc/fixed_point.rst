Fixed-point study
=================

The detector computes its branch costs, state metrics and LLRs in integers. The constants of that arithmetic come from a study that runs a bit-exact integer model of the detector against a double-precision max-log-MAP detector, over whole sectors, without caps or windows, with the same coefficients. It uses synthetic sectors of two channels at a raw bit-error rate near 10^-2: a recording channel with transition jitter and a pattern-dependent bank, and white noise with the pattern-independent bank of the initialization pass. The study takes the narrowest state metrics that meet both accuracy targets of the specification on both channels: hard decisions differ on at most 1 bit in 10^4, and the LLR error is at most 1 LSB on 99% of bits. You run it with ``make study``.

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
     - 4095
     - Cap of the quadratic term of the channel cost, 32 nats
   * - L
     - 1023
     - Largest log term, 8 nats
   * - ``APRI_CAP`` (A)
     - 2048
     - A-priori cap, 16 nats
   * - ``METRIC_W`` (w)
     - 16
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

*Interface specification* (section Detection) gives the arithmetic in full. Its figures at the chosen point, on 40 sectors of 40,960 bits of the jitter channel and 8 sectors of 8,192 bits of white noise (``make study``):

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Jitter channel
     - White noise
   * - Hard-decision mismatch
     - at most 10^-4
     - 5.6 x 10^-5 (91 of 1,638,400 bits)
     - 0 of 65,454 bits, 82 ties apart
   * - LLRs within 1 LSB
     - at least 0.99
     - 1.0000
     - 1.0000
   * - The same with a-priori LLRs of mean 3 and 8 nats
     - as above
     - 2.4 x 10^-5 and 0, 1.0000 and 1.0000
     - 0 and 0, 1.0000 and 1.0000
   * - Largest \|LLR\| inside a 512-bit burst
     - at most 1
     - 0
     -
   * - Errors added more than 16 bits from a burst
     - at most 2
     - 0
     -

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

The white-noise channel (``channel.make_white_sector``) writes random NRZ bits through the target, y[k] = 16 a[k] + 32 a[k-1] + 16 a[k-2] + n[k] with a = 2b - 1 and a = -1 before the sector, and adds white Gaussian noise of 12 LSB rms before rounding and clipping to signed 8 bits. It is detected with the bank that the initialization pass makes from the reset registers (``channel.initial_coefficients``): the ideal means of the target, zero taps and V = 33656 for every pattern. The raw BER of the double-precision detector is 9.5 x 10^-3.

Method
------

A hard-decision mismatch is a bit whose APP has a different sign in the two detectors. A bit whose double-precision APP is 0 is a tie, which has two max-log-MAP decisions, and is never counted as a mismatch. Ties occur with white noise and the initial bank, because integer samples, zero taps and equal variances can give two paths the same cost. Rounding leaves such an APP a few 10^-15 nat from 0, so every APP within 10^-9 nat of 0 counts as a tie, and the mismatch rate is taken over the other bits. The LLR error is the integer model's 6-bit extrinsic LLR minus the double-precision extrinsic LLR scaled by 2^D * SO / 1024, rounded half up and clamped to +-31.

The sweep covers every D from 3 to 8 and quadratic caps of 8, 16, 32 and 64 nats, for the whitened error with 2 and 5 fraction bits. A cap is one less than a power of two in cost units (C = 4095 is 32 nats at D = 7), so that it is a saturation to a bit width. The largest log term is L = 2^(D+3) - 1 (8 nats, 1023 at D = 7) and the a-priori cap is A = 2^(D+4) (16 nats). Each point takes the narrowest w that meets 4(C + L + A) < 2^(w-1) and 5(C + L) + A < 2^(w-1). SO and SA follow D to keep a 0.5-nat LLR LSB.

Every point runs on three jitter sectors and on all eight white-noise sectors. Points with at most 2 x 10^-4 mismatch and at least 0.99 of LLRs within 1 LSB on the jitter sectors, and that meet both targets on white noise, are rerun on all 40 jitter sectors. The chosen point is the narrowest w whose mismatch on the 40 sectors stays below three quarters of the target, then the one with the fewest mismatches. The margin is kept because the mismatches come in runs of two to six bits (a near-tie between two paths flips every bit on which they differ) and the rate on a few hundred thousand bits moves by about that much between sets of sectors. The chosen point must also meet both targets with a-priori LLRs of mean 3 and 8 nats, on three jitter sectors and on eight white-noise sectors of their own seeds.

Sweep
-----

Each cell gives w, then the mismatch rate and the fraction of LLRs within 1 LSB, on 40 jitter sectors, or on the three coarse sectors where marked with \*. The white-noise figures are on eight sectors. With zero taps the fraction bits of e make no difference, so white noise has one table. ``build/study/report.rst`` holds every table.

.. table:: Jitter channel, whitened error with two fraction bits

   =  =====================  =====================  =====================  =====================
   D  C = 8 nats             C = 16 nats            C = 32 nats            C = 64 nats
   =  =====================  =====================  =====================  =====================
   3  11: 7.5e-04 / 0.8823*  12: 5.5e-04 / 0.9972*  12: 5.5e-04 / 0.9978*  13: 5.5e-04 / 0.9978*
   4  12: 4.6e-04 / 0.8884*  13: 2.7e-04 / 0.9995*  13: 2.7e-04 / 1.0000*  14: 2.7e-04 / 1.0000*
   5  13: 4.3e-04 / 0.8898*  14: 2.4e-04 / 0.9996*  14: 2.4e-04 / 1.0000*  15: 2.4e-04 / 1.0000*
   6  14: 3.9e-04 / 0.8900*  15: 2.2e-04 / 0.9996   15: 2.1e-04 / 1.0000   16: 2.1e-04 / 1.0000
   7  15: 3.8e-04 / 0.8904*  16: 2.1e-04 / 0.9996   16: 2.1e-04 / 1.0000   17: 2.1e-04 / 1.0000
   8  16: 3.9e-04 / 0.8905*  17: 2.2e-04 / 0.9996   17: 2.1e-04 / 1.0000   18: 2.1e-04 / 1.0000
   =  =====================  =====================  =====================  =====================

.. table:: Jitter channel, whitened error with five fraction bits

   =  =====================  =====================  =====================  =====================
   D  C = 8 nats             C = 16 nats            C = 32 nats            C = 64 nats
   =  =====================  =====================  =====================  =====================
   3  11: 8.3e-04 / 0.8824*  12: 6.6e-04 / 0.9981*  12: 6.6e-04 / 0.9986*  13: 6.6e-04 / 0.9986*
   4  12: 3.3e-04 / 0.8880*  13: 3.0e-04 / 0.9996   13: 2.9e-04 / 1.0000   14: 2.9e-04 / 1.0000
   5  13: 3.2e-04 / 0.8896*  14: 1.5e-04 / 0.9996   14: 1.4e-04 / 1.0000   15: 1.4e-04 / 1.0000
   6  14: 2.8e-04 / 0.8898*  15: 1.1e-04 / 0.9996   15: 1.0e-04 / 1.0000   16: 1.0e-04 / 1.0000
   7  15: 2.4e-04 / 0.8906*  16: 6.2e-05 / 0.9996   16: 5.6e-05 / 1.0000   17: 5.6e-05 / 1.0000
   8  16: 2.4e-04 / 0.8907*  17: 5.8e-05 / 0.9996   17: 5.1e-05 / 1.0000   18: 5.1e-05 / 1.0000
   =  =====================  =====================  =====================  =====================

.. table:: White noise with the initial bank

   =  ====================  ====================  ====================  ====================
   D  C = 8 nats            C = 16 nats           C = 32 nats           C = 64 nats
   =  ====================  ====================  ====================  ====================
   3  11: 3.2e-04 / 0.6745  12: 4.6e-05 / 0.9923  12: 4.6e-05 / 1.0000  13: 4.6e-05 / 1.0000
   4  12: 2.8e-04 / 0.6848  13: 0.0e+00 / 0.9928  13: 0.0e+00 / 1.0000  14: 0.0e+00 / 1.0000
   5  13: 2.6e-04 / 0.6855  14: 0.0e+00 / 0.9929  14: 0.0e+00 / 1.0000  15: 0.0e+00 / 1.0000
   6  14: 2.6e-04 / 0.6867  15: 0.0e+00 / 0.9930  15: 0.0e+00 / 1.0000  16: 0.0e+00 / 1.0000
   7  15: 2.6e-04 / 0.6870  16: 0.0e+00 / 0.9930  16: 0.0e+00 / 1.0000  17: 0.0e+00 / 1.0000
   8  16: 2.6e-04 / 0.6871  17: 0.0e+00 / 0.9930  17: 0.0e+00 / 1.0000  18: 0.0e+00 / 1.0000
   =  ====================  ====================  ====================  ====================

With two fraction bits in e the jitter mismatch settles near 2 x 10^-4 whatever D and the cap are. Rounding the prediction to a quarter of a sample LSB moves a branch cost by about e * delta / s2, and the low-noise patterns of this channel have s2 near 10 LSB^2, so the error reaches a tenth of a nat on competing paths. Five fraction bits bring D = 7 to 5.6 x 10^-5, and a cost unit coarser than 2^-6 nat costs hard decisions. No point narrower than 16 bits keeps the mismatch below three quarters of the target: D = 6 at w = 15 reaches 1.0 x 10^-4.

The quadratic cap decides the LLR error. With white noise and equal variances, the costs of a bit's two best paths differ only by their quadratic terms, and a cap cuts the difference wherever a sample lies far from a mean. At 8 nats a third of the white-noise LLRs are more than 1 LSB off. At 16 nats 0.9930 are within 1 LSB, just above the target, and from 32 nats every LLR is. At D = 7 and w = 16 the 32-nat cap also has fewer jitter mismatches than the 16-nat one (91 against 102 in 1,638,400 bits), so the study chooses it. A 64-nat cap needs a 17th bit and changes nothing.

Output scale
------------

At the chosen point the 0.5-nat output LSB (SO = 16) leaves every LLR of the jitter channel within 1 LSB and clamps 19% of bits at 15.5 nats, while the mutual information between a bit and its 6-bit LLR (0.954 bit) hardly changes from 0.25 to 1 nat. SA = 16384 / SO reads the decoder's LLRs back on the same scale.

Erasure bursts
--------------

Every one of the 40 sectors is run again with a 512-bit burst erased, one starting at the first bit, one ending at the last bit, and the rest at random places, and its decisions are compared with those of the same sector without the burst. Every step whose pattern holds an erased bit has equal channel costs, so the APP inside a burst is exactly zero. No burst added an error more than 16 bits away, and at most 8 were added within 16 bits.

Running the study
-----------------

``make study`` calls ``python3 dv/py/study.py --out build/study --jobs 3``. It takes four to five minutes with three workers (``STUDY_JOBS``), prints its progress, and exits with 1 when the chosen point misses an accuracy or erasure target on either channel or the pattern bank gives less than 25% fewer errors than one shared predictor set. It writes ``report.rst`` (every table), ``sweep.csv``, ``localparams.svh`` (the chosen constants) and ``coefficients.txt`` (the bank of the operating point) to ``build/study``.

``python3 dv/py/detector.py --selftest`` compares the vectorized integer model with a step-by-step one and with unbounded metrics. ``python3 dv/py/channel.py --out DIR`` writes sectors and their coefficient file for the testbench (``--erase START LENGTH`` adds a burst to every sector and also writes the sector without it, ``--prior-mean`` adds a-priori LLRs, and ``--white SIGMA`` writes the white-noise channel with the bank of the initialization pass), and ``dv/py/accuracy.py`` checks the testbench's LLR dumps against the double-precision detector.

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
