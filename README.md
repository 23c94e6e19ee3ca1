# bihamr-DDNP

bihamr-DDNP is a soft-output, data-dependent noise-predictive detector for a hard-disk read channel. It runs a 16-state max-log-MAP trellis at two bits per clock (600 MHz on ASAP7, 1.2 Gb/s), whitens its branch metrics with 32 pattern-conditioned two-tap predictors held in a two-copy coefficient bank, and exchanges 6-bit LLRs with an LDPC decoder. The RTL is hand-written SystemVerilog.

```
            +-------------+  slots, 4 record streams  +------------------------------+
 s_axis --->| bhr_ingress |--------------------------->| bhr_lane 0: 4 BMUs, FA F BA B,|--+
 (samples,  | framing,    |--------------------------->| alpha buffer, LLR former     |  |
 a-priori,  | sample store|        +------------------>| bhr_lane 1 (same)            |--+
 erasures)  | schedule    |        | snapshots        +------------------------------+  |
            +-------------+        |                                                     v
                  | snapshot  +----------+  bank access  +---------+            +-----------+
                  +---------->| bhr_coef |<--------------| bhr_csr |<--> APB4   | bhr_merge |--> m_axis
 status ------------------->  | two-copy |  commands     +---------+            | reorder,  |   (extrinsic
 (pass/fail)                  | bank     |                    ^ events          | skid      |    LLRs)
                              +----------+                    |                 +-----------+
                                ^      | entry state     +---------+  candidates      |
                                |      +---------------->| bhr_rls |<-----------------+
                                +------ whole-entry      | RLS     |
                                        write-backs      +---------+
```

## Features

- 16-state max-log-MAP on 15-bit modulo metrics (12 bits were first intended, but no 12-bit point of the fixed-point study meets the hard-decision limit, see *Fixed-point study*, section *Sweep*), one radix-2 step a cycle per recursion, two lanes taking alternate 64-bit windows, each recursion preceded by a 64-step acquisition.
- Whitened branch costs per 5-bit pattern: mean vector, two predictor taps, reciprocal and log of the prediction-error variance, channel cost capped at 16 nats, one-sided a-priori term.
- Erased and clipped bits get equal channel costs. Samples before a sector start are taken as noise-free, so no sector depends on another.
- On-line adaptation by recursive least squares, one update a cycle at a fixed depth of 32 cycles: candidates from known bits in training sectors or from confident decisions, an erasure freeze with a programmable margin, a hazard filter that keeps one update of a pattern in flight, and divergence checks that reset P.
- Coefficient bank with active and shadow copies, per-pattern dirty and owner bits. A decoder pass commits a sector's changes and a fail rolls them back, each in one cycle once the sector has ended. Whole-entry read-modify-write from APB, firmware commit and discard, and an initialization pass from the programmed 3-tap target. A sector is detected with the snapshot taken at its first beat.
- Statistics: per-pattern update and skip counts, divergence, erasure, clip, skip, discard, framing and sector counters with exact timing, and a sector quality figure (mean APP magnitude and low-confidence bit count).
- AXI4-Stream in and out with full backpressure, a sector status port with a four-entry queue, APB4 registers with PSLVERR, and a C register header for software (`sw/include/bhr_ddnp_regs.h`).

## Repository

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, one module a file, with `bhr_ddnp.f` as the file list and `lib/` for the RAM and reset wrappers |
| `dv/` | Transaction model and class-based testbench (`tb/`), unit testbenches (`unit/`), accuracy and adaptation testbenches (`acc/`, `adapt/`), NumPy channel, detectors and RLS (`py/`), mutant flow (`mutants/`), macro model (`models/`) |
| `doc/` | Interface specification, design notes, unit notes, fixed-point study, verification plan, design review, formal proofs, synthesis |
| `sw/` | The register header and its generator, which reads the register table of the interface specification |
| `syn/` | Timing constraints |
| `formal/` | Formal proof harnesses and tasks |
| `tools/` | Everything that names a particular tool, see `tools/README.rst` |

## Running

The test command is `make test`. It builds the testbenches and runs every top-level and unit test on fixed seeds from a random initial state, and closes with a line `N passed, M failed`.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall`, slang, the Verible format check and the register header check |
| `make elab` | Synthesis reads the design and refuses latches, loops, undriven and multiply driven nets |
| `make test` | Every test of `dv/tests.mk` and `dv/unit.mk` |
| `make regress` | The all-features random regression on `SEEDS` seeds outside CI |
| `make accuracy` | Ten 40,960-bit channel sectors and erasure bursts through the RTL, checked against the double-precision detector |
| `make accuracy-long` | The same measurement on 40 sectors of other seeds (not in CI) |
| `make adaptation` | Four training sectors through the RTL from a pattern-independent bank, the learned bank against one shared predictor set and against a double-precision RLS fed the same updates |
| `make coverage` | The tests under Verilator, with line and branch coverage per design file |
| `make formal` | Formal proofs of the recursion engine, the merge, the adaptation issue check and the bank's status rules, except the tasks named `*_full`, then their harnesses in the simulator |
| `make formal-full` | Every proof task, the `*_full` tasks included, then the harnesses (not in CI) |
| `make mutants` | The mutant table `dv/mutants/table.tsv` |
| `make study` | The fixed-point study (not in CI) |
| `make synth` | Synthesis of the whole design on ASAP7 at the slow corner (not in CI) |

### Continuous integration

`.ci/run` installs the Debian packages that the checks use and runs `make versions`, `make elab`, `make lint`, `make accuracy`, `make adaptation`, `make test`, `make coverage`, `make formal` and `make mutants`, each also after a failure. Lint runs in the background during the accuracy and adaptation runs, because each of the three keeps one core busy. The other steps take their job counts from the number of cores (`JOBS`). Each step prints its wall time, and the run closes with a table of the times, the failed steps and the test count.

The table below gives the depth of each check in CI and where its full form runs.

| Check | In CI | Outside CI |
| --- | --- | --- |
| Tests | Every test of `dv/tests.mk` and `dv/unit.mk` at the length listed there, seed 1 | The same tests on other seeds with `SEED` |
| Accuracy | Ten sectors, channel seeds 3000 to 3009 | `make accuracy-long`, 40 sectors, seeds 3100 to 3139 |
| Formal | Every task except those named `*_full`, then the harnesses at 200,000 cycles | `make formal-full`, every task |
| Mutants | Every row of the table against its test | The same |
| Coverage | Every test | The same |

To measure CI on two cores, start it from a fresh clone with an empty home folder:

```
env -i HOME=$(mktemp -d) PATH=$PATH CI=true taskset -c 0,1 bash .ci/run > ci.log 2>&1; tail -n 16 ci.log
```

The times below were taken on two cores of an eight-core machine whose other six cores and most of its memory were in use by other jobs. The first column is each step run alone with `make` before the changes listed under it, the second is the step inside one run of `.ci/run` on this release. During that run the machine's memory was exhausted for about ten minutes, which slowed the lint, accuracy and adaptation steps many times over, so their times alone are the better guide.

| Step | Alone, before (s) | In `.ci/run` (s) |
| --- | --- | --- |
| `make versions`, `make elab` | 2 | 3 |
| `make lint` | 82 | 937 (in the background, memory exhausted) |
| `make accuracy` | 70 | 93 |
| `make adaptation` | 28 | 844 (memory exhausted) |
| `make test` | 423 | 373 |
| `make coverage` | stopped after 1,663, inside the compile of `tb_top` | 2,099 (1,321 of them until `tb_top` was built) |
| `make formal` | not run alone | not yet measured |
| `make mutants` | 435 (124 of them the baseline) | not yet measured |
| Whole run | | 3,463 up to the start of `make formal` |

These changes were made to bring the run within an hour on two cores:

- The simulator's coverage build compiles the generated C++ at `-O1` instead of `-Os`. The model of `tb_top` holds about 330 MB of C++, 318 MB of it in `bhr_bmu`, whose 32 pattern units are inlined, and each of its two largest compile units took over 10 CPU minutes at `-Os` against about 8 at `-O1`. The coverage step is still the longest, and not inlining `bhr_bmu_pattern` in the simulator would cut it further.
- Lint runs beside the accuracy and adaptation steps.
- The mutant flow runs its baseline tests in parallel, each in its own copy, and starts the mutants of the longest tests first.
- Proof tasks named `*_full` are left to `make formal-full`.

The run does not yet meet an hour on two cores. It reached `make formal` after 58 minutes, and the coverage step alone took 35 of them.

Nothing else was shortened. Every test runs at its listed length, every mutant row runs against its test, and every proof task without the `_full` suffix runs in CI. The team simulator keeps no compile cache with a random two-state start, and its batch mode refuses one, so each test still compiles its testbench (about 3 s).

## Measured results

Every figure below was measured on the RTL of this release by the make target named beside it. The limits are the specification's.

| Figure | Limit | Measured | Target that measured it |
| --- | --- | --- | --- |
| Acceptance of back-to-back 40,960-bit sectors, first beat to next first beat | at most 20,576 cycles | 20,560 from idle, 20,576 back to back | `make test` (`throughput`) |
| Beat to its LLR at full rate | at most 320 cycles | 242 | `make test` (`throughput`) |
| Last LLR of a sector while the next sector pauses | at most 320 cycles | 226 | `make test` (`pause_after_one_beat`) |
| Hard decisions differing from double-precision max-log-MAP, ten 40,960-bit sectors at raw BER 1.1 x 10^-2 | at most 10^-4 | 9.0 x 10^-5 (37 of 409,600) | `make accuracy` |
| LLRs within 1 LSB of double precision | at least 99% | 99.82% | `make accuracy` |
| RTL against the bit-exact NumPy model | equal | 0 differences in 573,440 bits | `make accuracy` |
| 512-bit erasure burst: largest \|LLR\| inside | at most 1 | 0 (four bursts) | `make accuracy` |
| 512-bit erasure burst: errors added beyond 16 bits | at most 2 | 0 | `make accuracy` |
| Hard decisions differing from double-precision max-log-MAP, forty 40,960-bit sectors (seeds 3100 to 3139) at raw BER 1.0 x 10^-2 | at most 10^-4 | 5.2 x 10^-5 (86 of 1,638,400) | `make accuracy-long` |
| LLRs within 1 LSB of double precision, forty sectors | at least 99% | 99.86% | `make accuracy-long` |
| RTL against the bit-exact NumPy model, forty sectors and four bursts | equal | 0 differences in 1,802,240 bits | `make accuracy-long` |
| 512-bit erasure burst, four bursts in sectors of seeds 3100 to 3103: largest \|LLR\| inside, errors added beyond 16 bits | at most 1, at most 2 | 0, 0 | `make accuracy-long` |
| 512-bit erasure burst: committed bank | unchanged (see *Interface specification*, section *Erasures*) | bit-identical after a fail, and equal for two sectors differing only inside the burst | `make test` (`erasure_burst_bank`) |
| Bit errors of the learned bank against one shared predictor set, four training sectors, ten test sectors | at least 25% fewer | 40.3% fewer (5,382 against 9,008 of 409,600) | `make adaptation` |
| Learned taps against a double-precision RLS fed the same updates | within 0.05 | within 0.00087 | `make adaptation` |
| Line and branch coverage of every design file | at least 90% | every file at least 94.6% of its lines and 100% of its branches (2,074 of 2,080 lines, 665 of 665 branches), with 52 reasoned exclusions | `make coverage` |
| Mutants | every one killed, at most two waived | 44 rows: 42 killed, 2 waived as equivalent | `make mutants` |
| Setup slack at 600 MHz, ASAP7 slow corner | at least 0 | -180.2 ps (timing report), +2 ps (synthesizer's layout estimate) | `make synth` |
| State-metric spread and exact compares of the recursion engine, for any input | proved at reduced width | proved by induction (6-bit metrics, C 3, A 4) | `make formal` |
| No two updates of one pattern in flight, issue rules | proved | proved by induction at full size | `make formal` |
| Committed bank changes only on a pass, statuses in order and after their sectors | proved | proved by induction on the bank with the RAM and converter cut away | `make formal` |
| Size | | 844,240 cells, 149,058 registers, 16 register-file macros | `make synth` |
| Fixed-point study, integer model on 40 sectors | | 6.7 x 10^-5 mismatch, 99.86% of LLRs within 1 LSB | `make study` |

## Known issues

Each line is a missed target, a feature not yet built, or a weakness found during the work.

- The 600 MHz clock is missed in the whole design by 180.2 ps in the timing report (the synthesizer's layout estimate meets it by 2 ps), after three rounds of RTL fixes. The failing ends are the RLS arithmetic's denominator, gain and P adders (-180.2, -116.6, -102.2 ps), the recursion engines' start select into the ACS (-170.0 ps), the register block's shared per-pattern counter add (-41.5 ps) and the LLR former's output (-39.7 ps). Each of these units meets the clock with a wide margin when it is synthesized alone. *Synthesis* lists the figures.
- The layout flow (`make pnr`) is not set up, so no layout, equivalence check of a routed netlist or gate-level simulation has been run. *Synthesis* proposes how the layout will be split.
- Throughput meets its limit with no cycle to spare (20,576 cycles back to back). The merge credit loop now has 63 cycles of margin, but the 96-cycle schedule cost per sector is the whole margin of the limit.
- The hard-decision accuracy has little margin: 9.0 x 10^-5 on the ten sectors of `make accuracy` against a limit of 10^-4. The ports carry no APP, so the measurement takes hard decisions from the LLR signs.
- On the synthetic channel the least-squares tap 1 of eleven transition patterns is above one (up to 1.68), but the specification treats a tap magnitude of one or more as divergence. Adaptation therefore caps these predictors, and forgetting exponents K of 8 and 9 diverge in training (573 and 34 events on four sectors). `make adaptation` uses K = 10, where none diverge.
- Adaptation is held off during bank window accesses and while a status is ready, and one candidate of a transfer at most is used. On the training set of `make adaptation` about half of the chosen candidates are skipped because their pattern has an update in flight.
- The merge's ordering is proved only to bounded depths (68 cycles at full size, 18 with 8-bit windows), which reach just the first windows of each lane. The bank proof assumes the contract of its neighbours (for example that the in-flight signal covers every write-back), and nothing proves the hold logic or the candidate rules.
- The merge's descriptor FIFO would overflow if one lane handed empty descriptors on consecutive cycles. The ingress always spaces slots 64 cycles apart, and an assertion (`DescSpacing_A`) checks it, but the merge does not guard against it in logic.
- Coverage is counted by Verilator, which does not count an arm that ends in `return`; those arms are excluded and were shown to run by planted changes. The exclusions are by line number and must be rechecked after every RTL edit.
- Two mutants are waived as equivalent by reasoning, not by a proof (m009, m021 in `dv/mutants/table.tsv`).
- A mutation probe of every line of the BMU and lane (outside the table) was made on an earlier version of those units and left 38 of 276 building mutants alive, each judged equivalent by reasoning. It has not been repeated on the pipelined BMU and lane.
- The commanded initialization pass holds input for 106 cycles, of which 40 drain the adaptation pipeline.
- `.ci/run` takes more than an hour on two cores. In the measurement under *Running* it reached `make formal` after 58 minutes, 35 of them in `make coverage`, whose build of `tb_top` holds 32 inlined copies of the pattern unit in every BMU.
