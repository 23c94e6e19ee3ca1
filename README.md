# bihamr-DDNP

bihamr-DDNP is a soft-output, data-dependent noise-predictive detector for a hard-disk read channel. It runs a 16-state max-log-MAP trellis at two bits per clock (600 MHz on ASAP7, 1.2 Gb/s), whitens its branch metrics with 32 pattern-conditioned two-tap predictors held in a two-copy coefficient bank, and exchanges 6-bit LLRs with an LDPC decoder. The RTL is hand-written SystemVerilog. This is release 1.0.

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
| `dv/` | Transaction model and class-based testbench (`tb/`), unit testbenches (`unit/`), accuracy and adaptation testbenches (`acc/`, `adapt/`), gate-level builds (`gate/`), NumPy channel, detectors and RLS (`py/`), mutant table and mutation probe (`mutants/`), macro model (`models/`) |
| `doc/` | Interface specification, design notes, unit notes, fixed-point study, verification plan, design review, formal proofs, synthesis and layout |
| `sw/` | The register header and its generator, which reads the register table of the interface specification |
| `syn/` | Timing constraints, the layout configuration and the check of the layout reports |
| `formal/` | Formal proof harnesses and tasks |
| `tools/` | Everything that names a particular tool, see `tools/README.rst` |

## Running

The test command is `make test`. It builds the testbenches and runs every top-level and unit test on fixed seeds from a random initial state, and closes with a line `N passed, M failed`. Tests listed in `KNOWN_ISSUE_TESTS` of `dv/tests.mk` still run, but are reported apart and not counted (the list is empty in this release).

| Target | What it does | In CI |
| --- | --- | --- |
| `make lint` | Verilator `-Wall`, slang, the Verible format check and the register header check | yes |
| `make elab` | Synthesis reads the design and refuses latches, loops, undriven and multiply driven nets | yes |
| `make test` | Every test of `dv/tests.mk` and `dv/unit.mk`, the three seeds of the all-features regression included | yes |
| `make accuracy` | Ten 40,960-bit channel sectors and erasure bursts through the RTL, checked against the double-precision detector | yes |
| `make adaptation` | Four training sectors from a pattern-independent bank, the learned bank against one shared predictor set and against a double-precision RLS fed the same updates | yes |
| `make coverage` | The tests under Verilator: lines and branches of every design file, every cover property and covergroup bin, and the exclusions checked against their lines | yes |
| `make formal` | The proof tasks of `formal/*.sby` except those named `*_full`, then their harnesses in the simulator | yes |
| `make mutants` | Every row of the mutant table `dv/mutants/table.tsv` against its test | yes |
| `make regress SEEDS=N` | The all-features regression on N more seeds | no |
| `make accuracy-long` | The accuracy measurement on 40 sectors of other seeds | no |
| `make formal-full` | Every proof task, the `*_full` ones included | no |
| `make probe` | The mutation probe of the control logic (`dv/mutants/probe.tsv`) | no |
| `make synth` | Synthesis of the whole design at the slow corner, units kept | no |
| `make pnr [UNIT=... PARAMS=...]` | Layout of one unit, or of every unit of `PNR_LIST`, at both corners, with the check of its reports | no |
| `make equiv [UNIT=... PARAMS=...]` | Equivalence of a routed unit, or of every one, with its RTL | no |
| `make gatesim`, `make gatereset` | The netlist of `make synth` through a top-level test, and out of reset from an unknown start | no |
| `make study` | The fixed-point study | no |

### Continuous integration

`.ci/run` installs the Debian packages that the checks use and runs `make versions`, `make elab`, `make lint` (in the background beside `make accuracy` and `make adaptation`), `make test`, `make coverage`, `make formal` and `make mutants`, each also after a failure. The steps take their job counts from the number of cores, except that `make coverage` runs at most three jobs, because six of its testbench builds at once ran out of the machine's 23 GB of memory. Each step prints its wall time, and the run closes with a table of the times and the test count.

CI runs every test at the length listed in `dv/tests.mk`, every mutant row, and every proof task but thirteen. The twelve span-3 and span-4 slices of the recursion engine proofs and the 68-cycle bound of the merge at full size are left to `make formal-full`, because on two cores they alone took longer than the formal step can have (see *Formal proofs*). Accuracy is measured on ten sectors in CI and on forty by `make accuracy-long`, and the regression runs three seeds in CI and any number with `make regress`.

To measure CI on two cores, start it in a fresh clone with an empty home folder:

```
env -i HOME=$(mktemp -d) PATH=$PATH CI=true taskset -c 0,1 bash .ci/run > ci.log 2>&1; tail -n 16 ci.log
```

The stage times below were measured by that command on this release, on two cores of the eight-core machine, while the other six cores ran layouts, proofs and coverage runs. The tree was that of this release less its last commits, which added two cover point tests (`quality_writes`, `clear_meeting_sides`, a few seconds each), built the gate-level testbench from `tb_top` and changed documents. Its coverage step failed on one bin that `quality_writes` now reaches, and passed every other check.

| Step | Wall time on two cores (s) |
| --- | --- |
| `make versions`, `make elab` | 5 |
| `make accuracy`, `make adaptation` (with `make lint` beside them, 107 s) | 107 |
| `make test` (66 tests) | 488 |
| `make coverage` (6 testbench builds, then 66 tests under Verilator) | 4,088 |
| `make formal` | 637 |
| `make mutants` | 345 |
| Whole run | 5,670 (95 minutes) |

The run takes longer than an hour on two cores (see *Known issues*). The coverage step is most of it: the builds of `tb_top` and `tb_lane`, each of which compiles eight or four full branch metric units with their coverage points, took 40 and 25 minutes, because the simulator hands the compiler its generated C++ in as many pieces as it has build jobs, two here.

## Measured results

Every figure below was measured on the RTL of this release by the make target named beside it. The limits are the specification's.

| Figure | Limit | Measured | Target that measured it |
| --- | --- | --- | --- |
| Acceptance of back-to-back 40,960-bit sectors, first beat to next first beat | at most 20,576 cycles | 20,560 from idle, 20,576 back to back | `make test` (`throughput`) |
| Beat to its LLR with output ready high | at most 320 cycles | 242 at full rate, 304 at most over every top-level test (latency check, after an output stall ends) | `make test` (`throughput`, latency check) |
| Last LLR of a sector while the next sector pauses | at most 320 cycles | 226 | `make test` (`pause_after_one_beat`) |
| Hard decisions differing from double-precision max-log-MAP, ten 40,960-bit sectors at raw BER 1.1 x 10^-2 | at most 10^-4 | 9.0 x 10^-5 (37 of 409,600) | `make accuracy` |
| The same, forty sectors of other seeds at raw BER 1.0 x 10^-2 | at most 10^-4 | 5.2 x 10^-5 (86 of 1,638,400) | `make accuracy-long` |
| LLRs within 1 LSB of double precision, ten and forty sectors | at least 99% | 99.82%, 99.86% | `make accuracy`, `make accuracy-long` |
| RTL against the bit-exact NumPy model, ten and forty sectors with their bursts | equal | 0 differences in 573,440 and in 1,802,240 bits | `make accuracy`, `make accuracy-long` |
| 512-bit erasure burst: largest \|LLR\| inside, errors added beyond 16 bits | at most 1, at most 2 | 0 and 0 in each of four bursts, in both runs | `make accuracy`, `make accuracy-long` |
| 512-bit erasure burst: committed bank | unchanged (see *Interface specification*, section *Erasures*) | bit-identical after a fail, and equal for two sectors differing only inside the burst | `make test` (`erasure_burst_bank`) |
| Bit errors of the learned bank against one shared predictor set, four training sectors, ten test sectors | at least 25% fewer | 40.3% fewer (5,382 against 9,008 of 409,600) | `make adaptation` |
| Learned taps against a double-precision RLS fed the same updates | within 0.05 | within 0.00087 | `make adaptation` |
| All-features regression, at least 100 sectors a seed | every check passes | 3 seeds in CI and 24 more (1001 to 1024) passed, three of them on a second run (two time-outs under memory pressure, one corner check of the test corrected) | `make test` (`regress_a` to `regress_c`), `make regress SEEDS=24` |
| Line and branch coverage of every design file, and the cover points of the test plan | at least 90%, every point hit or listed with its reason | every file at least 95.1% of its lines and 100% of its branches (2,128 of 2,134 lines, 649 of 649 branches, 50 reasoned exclusions checked against their lines), 49 of 49 cover properties and 327 of 327 covergroup bins hit, none listed | `make coverage` |
| Mutants of the table | every one killed, at most two waived | 44 rows: 42 killed, 2 waived as equivalent | `make mutants` |
| Mutation probe of the control logic (outside the table) | | 590 mutants of six units: 481 killed (4 of them by tests added for the probe), 33 did not build, 13 equivalent (2 proved), 63 alive or not run (see known issues) | `make probe` |
| Setup slack at 600 MHz, ASAP7 slow corner, whole design | at least 0 | +11.2 ps in the timing report, total negative slack 0, synthesizer's layout estimate +78 ps | `make synth` |
| Layouts, both corners | every net routed, no DRC violation, no negative setup or hold slack | 14 units passed (table below), `bhr_merge` among them laid out whole past the specification's 40,000 cells; every module but the top and its reset synchronizer lies inside one of them | `make pnr` |
| Routed netlists equal to their RTL | proved | 14 of 14 laid-out units proved, `bhr_merge` with the values that its RTL leaves open (reads past an array's end) taken as any value | `make equiv` |
| Netlist of the whole design in a top-level test, and out of reset from X | passes, every control output known | passed (`adapt_training_basic`, 28,333 cycles), and every control output known for 2,000 cycles after reset | `make gatesim`, `make gatereset` |
| State-metric spread and exact compares of the recursion engine, for any input | proved at reduced width | proved by induction (6-bit metrics, C 3, A 4); the span-3 and span-4 pairs by `make formal-full` only | `make formal`, `make formal-full` |
| No two updates of one pattern in flight, issue rules | proved | proved by induction at full size | `make formal` |
| Committed bank changes only on a pass, statuses in order and after their sectors, update hold exactly while a status is ready, an access is pending or a pass runs | proved | proved by induction on the bank with the RAM and converter cut away | `make formal` |
| Candidate rules (training and decision-directed, threshold on all five magnitudes, erasure margin, sector bounds, first eligible bit) | proved | proved by induction at full size | `make formal` |
| Merge order, every input bit one LLR in order under any stall | proved | bounded only: 18 cycles at 8-bit windows (CI), 68 cycles at full size (`make formal-full`) | `make formal`, `make formal-full` |
| Merge latency with the output ready | | every LLR within 3W/2 cycles of its write, bounded to 16 cycles at 4-bit windows (CI) and 20 (`make formal-full`) | `make formal`, `make formal-full` |
| Size | | 875,583 cells, 150,057 registers, 128,678 um^2 with 16 register-file macros | `make synth` |
| Fixed-point study, integer model on 40 sectors | | 6.7 x 10^-5 mismatch, 99.86% of LLRs within 1 LSB | `make study` |

## Layout

Each unit is synthesized alone and laid out from that netlist by the stock OpenROAD flow on ASAP7 at the slow (WC) and fast (BC) corners, with `syn/config.mk` and `syn/constraints.sdc`. The BMU is laid out at 16 of its 32 pattern units, and the adaptation pipeline in parts: its gain and P update alone, then the rest with their abstracts placed as macros. *Synthesis*, section *Layout at closure*, describes the flow and names every module that is not laid out. Slack is in ps, area in um^2, and every row was measured by `make pnr UNIT=... PARAMS=...` and proved equal to its RTL by `make equiv` with the same unit.

| Unit | Parameters | Cells | Area | Setup WC | Hold WC | Setup BC | Hold BC | DRC |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `bhr_ingress` | | 13,575 and 4 macros | 2,882 | +559.9 | +50.3 | +613.0 | +12.2 | 0 |
| `bhr_bmu` | `PATTERNS=16` | 47,017 | 6,218 | +359.1 | +43.3 | +795.4 | +19.1 | 0 |
| `bhr_lane_acs` | | 7,731 | 918 | +498.5 | +17.3 | +579.8 | +28.9 | 0 |
| `bhr_lane_acs` | `CHAINED=1` | 10,107 | 1,159 | +424.7 | +14.4 | +543.4 | +27.8 | 0 |
| `bhr_lane_acs` | `BACKWARD=1` | 7,547 | 901 | +487.8 | +16.8 | +574.3 | +29.1 | 0 |
| `bhr_lane_acs` | `BACKWARD=1 CHAINED=1` | 10,295 | 1,173 | +411.5 | +16.3 | +539.3 | +31.3 | 0 |
| `bhr_lane_llr` | | 18,014 | 2,371 | +901.0 | +47.1 | +1024.4 | +20.4 | 0 |
| `bhr_lane_ctrl` | | 4,790 and 4 macros | 1,461 | +642.7 | +21.5 | +826.8 | +12.8 | 0 |
| `bhr_coef` | | 51,503 and 4 macros | 7,731 | +234.0 | +42.2 | +462.5 | +18.8 | 0 |
| `bhr_csr` | | 20,389 | 3,074 | +323.0 | +40.9 | +494.9 | +19.6 | 0 |
| `bhr_rls_gain` | | 20,258 | 2,522 | +491.8 | +42.0 | +836.4 | +19.8 | 0 |
| `bhr_rls_pupdate` | | 19,712 | 2,463 | +482.5 | +41.6 | +839.2 | +20.7 | 0 |
| `bhr_rls` | the two parts as macros | 45,710 and 2 parts | 18,721 | +265.2 | +40.1 | +474.7 | +19.1 | 0 |
| `bhr_merge` | | 48,692 | 6,968 | +572.3 | +39.4 | +609.3 | +21.0 | 0 |

Cells are those of the routed layout, without fill, tap and decap cells. The specification's 40,000 cells is the size past which a unit may be laid out reduced or in parts. `bhr_merge` (43,863 cells in synthesis) is past it and is laid out whole, and `make pnr` notes such a unit instead of refusing it. The rows of `bhr_lane_ctrl` and `bhr_merge` were measured with a clock uncertainty of 25 ps for setup and 10 ps for hold. Every module of `rtl/bhr_ddnp.f` lies inside a unit of the table except `bhr_ddnp` and `bhr_rst_sync`, and `bhr_lane` only connects its submodules (*Synthesis*, section *Parts of the design that are not laid out*, lists the unit of each module).

## Known issues

Each line is a missed target, a part of the work not done, or a weakness found during the work. No test is known to fail.

- The clock is met in the whole design by 11.2 ps only, in the timing report of `make synth`. The adaptation pipeline's tap adder and its gain denominator hold the worst ends, and paths whose RTL did not change moved by up to 110 ps between builds, so a later build can miss again. The gain denominator still shifts by K before its add, which the P and mean updates no longer do.
- The whole design is timed only by `make synth`, and paths between units only through the port budgets of the constraints. Laid out alone, `bhr_lane_ctrl` takes its inputs straight into macro pins and registers, so its layout needs about 1,500 hold buffers (4,790 cells against 2,082 in synthesis) and a second hold repair with a raised buffer allowance, without which it missed hold by 20.2 ps at WC.
- The merge's RTL reads past the end of its buffer and queue arrays in states that the tests never reach (its pointer assertions check this), and leaves those values open, so its proof takes them as any value. Four earlier proofs that did not (full and 8-bit windows, with and without reset) gave no answer within 793 to 2,250 s. The full 32-pattern BMU and the top level are not proved, and `bhr_lane` is proved only through its submodules.
- The gate-level runs have no delays and no timing checks, run one test, and reset the netlist only from idle.
- Throughput meets its limit with no cycle to spare (20,576 cycles back to back), because the 96-cycle schedule cost per sector is the whole margin.
- The hard-decision accuracy has a small margin: 9.0 x 10^-5 on the ten sectors of `make accuracy` and 5.2 x 10^-5 on the forty of `make accuracy-long`, against 10^-4. The ports carry no APP, so the measurement takes hard decisions from the LLR signs.
- A commanded initialization pass holds input for 106 cycles, so the latency limit does not hold for the beats of a sector during which it runs (*Interface specification*, section *Throughput and latency*).
- On the synthetic channel the least-squares tap 1 of eleven transition patterns is above one (up to 1.68), but the specification treats a tap magnitude of one or more as divergence. Adaptation therefore caps these predictors, and forgetting exponents K of 8 and 9 diverge in training (573 and 34 events on four sectors). `make adaptation` uses K = 10, where none diverge.
- Adaptation is held off during bank window accesses and while a status is ready, and one candidate of a transfer at most is used. On the training set of `make adaptation` about half of the chosen candidates are skipped because their pattern has an update in flight.
- The merge's order is proved only to bounded depths: 18 cycles with 8-bit windows in CI and 68 cycles at full size in `make formal-full`, which reach the first windows of each lane. Induction did not close without invariants that tie the harness's queues to the merge's buffers, which were not written (*Formal proofs*, section *Merge*).
- CI leaves the span-3 and span-4 slices of the recursion engine proofs to `make formal-full`, so in CI the relative-metric proof rests on pairs that only the full run proves.
- The candidate proof takes the gap to the next erasure from its contract, and the bank proof assumes the contract of its neighbours (for example that the in-flight signal covers every write-back).
- The merge's descriptor FIFO would overflow if one lane handed empty descriptors on consecutive cycles. The ingress always spaces slots 64 cycles apart, and an assertion (`DescSpacing_A`) checks it, but the merge does not guard against it in logic.
- Coverage is counted by Verilator, which does not count an arm that ends in `return`. Those arms are excluded and were shown to run by planted changes. An exclusion is checked against a fragment of its first and last line only, so an edit inside a range goes unnoticed.
- Two mutants of the table are waived as equivalent by reasoning, not by a proof (m009, m021 in `dv/mutants/table.tsv`).
- The mutation probe did not run `bhr_csr_stats` (30 lines) or 9 lines of `bhr_ingress_sched`. 23 mutants of `bhr_ingress_sched` survived the three top-level tests they ran against and were not run against the rest of the suite, one mutant of `bhr_coef_access` is undecided after a simulator fault, and 11 mutants are judged equivalent by reasoning only. 33 lines could not be mutated, because the draw's operators do not fit an enum or an unpacked array. The earlier probe of the BMU and lane was not repeated on their present RTL.
- Under heavy memory pressure the simulator twice restarted itself after an internal fault and then ran past the test time limit. Both tests passed when run again (*Tools*).
- `.ci/run` takes 95 minutes on two cores, against the hour it must fit, after two rounds of cuts (a faster compile of the coverage build, lint beside the accuracy runs, parallel mutant baselines, and the thirteen longest proof tasks moved to `make formal-full`). The coverage step alone took 68 minutes, 42 of them in the six testbench builds. Splitting the simulator's C++ into more pieces than build jobs, or building the unit testbenches with fewer pattern units, are the next steps. It was not timed on eight cores in this release.
