# bihamr-DDNP

bihamr-DDNP is a soft-output, data-dependent noise-predictive detector for a hard-disk read channel. It runs a 16-state max-log-MAP trellis at two bits per clock (600 MHz on ASAP7, 1.2 Gb/s), whitens its branch metrics with 32 pattern-conditioned two-tap predictors held in a two-copy coefficient bank, and exchanges 6-bit LLRs with an LDPC decoder. The RTL is hand-written SystemVerilog. This is release 1.0. The repository also holds its companion front end, the two-reader joint equalizer `bhr_jeq`, which is being built (see *Equalizer*).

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

- 16-state max-log-MAP on 16-bit modulo metrics (12 bits were first intended, but no 12-bit point of the fixed-point study meets the hard-decision limit, see *Fixed-point study*, section *Sweep*), one radix-2 step a cycle per recursion, two lanes taking alternate 64-bit windows, each recursion preceded by a 64-step acquisition.
- Whitened branch costs per 5-bit pattern: mean vector, two predictor taps, reciprocal and log of the prediction-error variance, the quadratic term capped at 32 nats beside the log term, one-sided a-priori term.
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

The test command is `make test`. It builds the testbenches and runs every top-level and unit test on fixed seeds from a random initial state, and closes with a line `N passed, M failed`. Tests listed in `KNOWN_ISSUE_TESTS` of `dv/tests.mk` and `dv/jeq/tests.mk` still run, but are reported apart and not counted. The detector has none, and the equalizer's are listed in *Known issues of the equalizer*.

| Target | What it does | In CI |
| --- | --- | --- |
| `make lint` | Verilator `-Wall`, slang, the Verible format check and the register header check | yes |
| `make elab` | Synthesis reads the design and refuses latches, loops, undriven and multiply driven nets | yes |
| `make test` | Every test of `dv/tests.mk`, `dv/unit.mk`, `dv/jeq/tests.mk` and `dv/jeq/unit.mk`, the three seeds of the detector's all-features regression included | yes |
| `make accuracy` | Ten 40,960-bit channel sectors and erasure bursts, and eight 8,192-bit white-noise sectors on the bank of the initialization pass, through the RTL, checked against the double-precision detector | yes |
| `make adaptation` | Four training sectors from a pattern-independent bank, the learned bank against one shared predictor set and against a double-precision RLS fed the same updates | yes |
| `make coverage` | The detector's tests under Verilator: lines and branches of every design file as lcov counts them, every cover property and covergroup bin, and the exclusions checked against their lines | yes |
| `make formal` | The proof tasks of `formal/*.sby` except those named `*_full`, then their harnesses in the simulator | yes |
| `make mutants` | Every row of the mutant table `dv/mutants/table.tsv` against its test, and the proof of each row proved equivalent; `MUTANT_BLOCK=bhr_ddnp` or `bhr_jeq` keeps one block's rows | yes |
| `make regress SEEDS=N` | The all-features regression on N more seeds | no |
| `make accuracy-long` | The accuracy measurement on 40 channel sectors and 32 white-noise sectors of other seeds | no |
| `make formal-full` | Every proof task, the `*_full` ones included | no |
| `make probe` | The mutation probe of the control logic (`dv/mutants/probe.tsv`) | no |
| `make synth` | Synthesis of the whole design at the slow corner, units kept | no |
| `make pnr [UNIT=... PARAMS=...]` | Layout of one unit, or of every unit of `PNR_LIST`, at both corners, with the check of its reports | no |
| `make equiv [UNIT=... PARAMS=...]` | Equivalence of a routed unit, or of every one, with its RTL | no |
| `make gatesim`, `make gatereset` | The netlist of `make synth` through a top-level test, and out of reset from an unknown start | no |
| `make study` | The fixed-point study | no |
| `make jeq-accuracy` | Equalizer: read gates of the two-reader channel through the RTL, three targets at random offsets, figures against the double-precision model | yes |
| `make jeq-accuracy-long` | Equalizer: 40 sectors of 40,960 bits, the acquisition points, the joint gain and the LMS run | no |
| `make jeq-regress SEEDS=N` | Equalizer: the random top-level test on N more seeds, with the LMS running and frozen | no |
| `make jeq-study` | Equalizer: the loop study in the NumPy model, which fails while a target is missed | no |

### Continuous integration

`.ci/run` installs the Debian packages that the checks use and runs the detector's steps: `make versions`, `make elab`, `make lint` (in the background beside `make accuracy` and `make adaptation`), `make test`, `make coverage`, `make formal` and `make mutants MUTANT_BLOCK=bhr_ddnp`, each also after a failure. The equalizer's steps, `make jeq-accuracy` and `make mutants MUTANT_BLOCK=bhr_jeq`, follow. `make elab`, `make lint`, `make test` and `make formal` also take in the equalizer, so its checks count in these times. The steps take their job counts from the number of cores, except that `make coverage` runs at most three jobs, because six of its testbench builds at once ran out of the machine's 23 GB of memory. Each step prints its wall time, and the run closes with a table of the time of every step, of the detector's steps and of the equalizer's steps, with the test count and with the mutant counts of each block. Another block's steps go in a function of their own beside `detector_steps` in `.ci/run`, so that they are timed apart.

CI runs every test at the length listed in `dv/tests.mk`, every mutant row, and every proof task but thirteen. The twelve span-3 and span-4 slices of the recursion engine proofs and the 68-cycle bound of the merge at full size are left to `make formal-full`, because on two cores they alone took longer than the formal step can have (see *Formal proofs*). Accuracy is measured on ten sectors in CI and on forty by `make accuracy-long`, and the regression runs three seeds in CI and any number with `make regress`.

To measure CI on two cores, start it in a fresh clone with an empty home folder:

```
env -i HOME=$(mktemp -d) PATH=$PATH CI=true taskset -c 0,1 bash .ci/run > ci.log 2>&1; tail -n 16 ci.log
```

The eight-core column comes from one run of `.ci/run` in a fresh clone with an empty home folder, on the eight-core machine with nothing else running, at the last commit of this release that changed code (later commits changed documents only). The two-core column comes from a run under `taskset -c 0,1` on an earlier commit of this release, with the machine's other work moved to cores 2 to 7. That commit lacked the newest equalizer test (`jeq_overflow_status` and its frozen twin), the cycle watchdog of every equalizer test, the reset gate of the LMS ring enables and the proof of `m065`, and its `make mutants MUTANT_BLOCK=bhr_jeq` failed on `m065`, which had no proof yet. Its harness takes about 230 s on one core, so the equalizer's steps on two cores come to about 8 minutes. An earlier measurement had put `make coverage` at 2,830 s on two cores, beside another run on two more cores; with cores 0 and 1 to itself it took 1,117 s.

| Step | Eight cores (s) | Two cores (s) |
| --- | --- | --- |
| `make versions`, `make elab` | 5 | 6 |
| `make accuracy`, `make adaptation` (with `make lint` beside them) | 41 | 83 |
| `make test` (69 tests of the detector, 81 of the equalizer, of which the two-core run had 79) | 84 | 334 |
| `make coverage` (6 testbench builds, then 69 tests under Verilator) | 530 | 1,117 |
| `make formal` (with the equalizer's proofs) | 143 | 520 |
| `make mutants MUTANT_BLOCK=bhr_ddnp` (44 rows) | 59 | 263 |
| Detector steps | 880 (15 minutes) | 2,323 (39 minutes) |
| `make jeq-accuracy` | 23 | 43 |
| `make mutants MUTANT_BLOCK=bhr_jeq` (30 rows, 5 proofs) | 161 | 230, without the proof of `m065` |
| Equalizer steps | 184 | 273 |
| Whole run | 1,064 | 2,596 (43 minutes) |

On two cores the detector's steps fit their 45 minutes and the equalizer's their 30. The instrumented builds run the top-level tests about twice as long on two cores as on eight. The BMU is built without coverage points in `tb_top` and `tb_lane` and measured in `tb_bmu` alone, every coverage build hands the compiler four pieces of C++ for each build job, and the testbenches of the RLS and the register block, whose tests run for seconds, are compiled at `-O0`. The equalizer's own steps are `make jeq-accuracy` and its mutant rows, and its tests and proofs run inside `make test` and `make formal`.

## Measured results

Every figure below was measured on the RTL of this release by the make target named beside it. The limits are the specification's.

| Figure | Limit | Measured | Target that measured it |
| --- | --- | --- | --- |
| Acceptance of back-to-back 40,960-bit sectors, first beat to next first beat | at most 20,576 cycles | 20,560 from idle, 20,576 back to back | `make test` (`throughput`) |
| Beat to its LLR with output ready high since the block last held no beat | at most 320 cycles | 242 at full rate, 304 at most over every top-level test (latency check, after the block emptied behind an output stall) | `make test` (`throughput`, latency check) |
| Last LLR of a sector while the next sector pauses | at most 320 cycles | 226 | `make test` (`pause_after_one_beat`) |
| Hard decisions differing from double-precision max-log-MAP, ten 40,960-bit channel sectors at raw BER 1.1 x 10^-2 | at most 10^-4 | 8.3 x 10^-5 (34 of 409,600) | `make accuracy` |
| The same, forty channel sectors of other seeds at raw BER 1.0 x 10^-2 | at most 10^-4 | 5.2 x 10^-5 (86 of 1,638,400) | `make accuracy-long` |
| LLRs within 1 LSB of double precision, ten and forty channel sectors | at least 99% | 100.00%, 100.00% | `make accuracy`, `make accuracy-long` |
| White noise of 12 LSB on the bank of the initialization pass, raw BER 0.9 x 10^-2, without and with 3-nat a-priori LLRs: hard decisions differing, ties of the double-precision APP apart | at most 10^-4 | 3.1 x 10^-5 (1 of 32,728, 40 ties) and 0 of 32,768 in eight sectors, 3.1 x 10^-5 (4 of 130,909) and 0 of 131,069 in 32 | `make accuracy`, `make accuracy-long` |
| The same, LLRs within 1 LSB | at least 99% | 100.00% in every set | `make accuracy`, `make accuracy-long` |
| RTL against the bit-exact NumPy model, every sector with its bursts | equal | 0 differences in 638,976 and in 2,064,384 bits | `make accuracy`, `make accuracy-long` |
| 512-bit erasure burst: largest \|LLR\| inside, errors added beyond 16 bits | at most 1, at most 2 | 0 and 0 in each of four bursts, in both runs | `make accuracy`, `make accuracy-long` |
| 512-bit erasure burst: committed bank | unchanged (see *Interface specification*, section *Erasures*) | bit-identical after a fail, and equal for two sectors differing only inside the burst | `make test` (`erasure_burst_bank`) |
| Bit errors of the learned bank against one shared predictor set, four training sectors, ten test sectors | at least 25% fewer | 40.3% fewer (5,382 against 9,008 of 409,600) | `make adaptation` |
| Learned taps against a double-precision RLS fed the same updates | within 0.05 | within 0.00087 | `make adaptation` |
| All-features regression, at least 100 sectors a seed | every check passes | 3 seeds in CI and 24 more (1001 to 1024) passed, three of them on a second run (two time-outs under memory pressure, one corner check of the test corrected) | `make test` (`regress_a` to `regress_c`), `make regress SEEDS=24` |
| Line and branch coverage of every design file, and the cover points of the test plan | at least 90%, every point hit or listed with its reason | every file at least 94.7% of its lines and 100% of its branches as lcov counts them (2,143 of 2,149 lines, 791 of 791 branches, 51 reasoned exclusions checked against their lines), 49 of 49 cover properties and 339 of 339 covergroup bins hit, none listed | `make coverage` |
| Mutants of the detector's rows | every one killed or proved equivalent, at most two waived | 44 rows: 42 killed, 2 proved equivalent (`m021` by the equivalence checker at `bhr_ingress_intake`, `m009` by a formal harness), none waived | `make mutants MUTANT_BLOCK=bhr_ddnp` |
| Mutation probe of the control logic (outside the table) | | Control units: 590 mutants, 525 killed (12 of them by tests added for the probe), 33 did not build, 28 equivalent (2 proved), 4 survivors listed with their reasons, none undecided. BMU and lane on their RTL before the branch cost's cap moved to the quadratic term: 369 mutants, 309 killed, 7 did not build, 53 equivalent by reasoning | `make probe` |
| Setup slack at 600 MHz, ASAP7 slow corner, whole design, after 25 ps of clock uncertainty | at least 0 | +24.7 ps in the timing report, total negative slack 0, synthesizer's layout estimate +2 ps | `make synth` |
| Layouts, both corners | every net routed, no DRC violation, no negative setup or hold slack | 14 units passed (table below), `bhr_merge` among them laid out whole past the specification's 40,000 cells; every module but the top and its reset synchronizer lies inside one of them | `make pnr` |
| Routed netlists equal to their RTL | proved | 14 of 14 laid-out units proved, `bhr_merge` with the values that its RTL leaves open (reads past an array's end) taken as any value | `make equiv` |
| Netlist of the whole design in a top-level test, and out of reset from X | passes, every control output known | passed (`adapt_training_basic`, 28,333 cycles), and every control output known for 2,000 cycles after reset | `make gatesim`, `make gatereset` |
| State-metric spread and exact compares of the recursion engine, for any input | proved at reduced width | proved by induction (6-bit metrics, C 4, L 1, A 2); the span-3 and span-4 pairs by `make formal-full` only | `make formal`, `make formal-full` |
| No two updates of one pattern in flight, issue rules | proved | proved by induction at full size | `make formal` |
| Committed bank changes only on a pass, statuses in order and after their sectors, update hold exactly while a status is ready, an access is pending or a pass runs | proved | proved by induction on the bank with the RAM and converter cut away | `make formal` |
| Candidate rules (training and decision-directed, threshold on all five magnitudes, erasure margin, sector bounds, first eligible bit) | proved | proved by induction at full size | `make formal` |
| Merge order, every input bit one LLR in order under any stall | proved | bounded only: 18 cycles at 8-bit windows (CI), 68 cycles at full size (`make formal-full`) | `make formal`, `make formal-full` |
| Merge latency with the output ready | | every LLR within 3W/2 cycles of its write, bounded to 16 cycles at 4-bit windows (CI) and 20 (`make formal-full`) | `make formal`, `make formal-full` |
| Size | | 889,820 cells, 151,448 registers, 130,239 um^2 with 16 register-file macros | `make synth` |
| Fixed-point study, integer model on 40 channel sectors and 8 white-noise sectors | | 5.6 x 10^-5 mismatch and every LLR within 1 LSB on the channel, no mismatch and every LLR within 1 LSB on white noise | `make study` |

## Layout

Each unit is synthesized alone and laid out from that netlist by the stock OpenROAD flow on ASAP7 at the slow (WC) and fast (BC) corners, with `syn/config.mk` and `syn/constraints.sdc`. The BMU is laid out at 16 of its 32 pattern units, and the adaptation pipeline in parts: its gain and P update alone, then the rest with their abstracts placed as macros. *Synthesis*, section *Layout at closure*, describes the flow and names every module that is not laid out. Slack is in ps after the clock uncertainty of the constraints (25 ps for setup, 10 ps for hold), area in um^2, and every row was measured by the target named in it and proved equal to its RTL by `make equiv` with the same unit.

| Unit | Parameters | Cells | Area | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Measured by |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `bhr_ingress` | | 13,003 and 4 macros | 2,822 | +448.2 | +39.5 | +553.6 | +12.3 | 0 | `make pnr UNIT=bhr_ingress` |
| `bhr_bmu` | `PATTERNS=16` | 43,801 | 5,931 | +330.9 | +35.2 | +775.4 | +8.8 | 0 | `make pnr UNIT=bhr_bmu PARAMS=PATTERNS=16` |
| `bhr_lane_acs` | | 6,674 | 854 | +309.9 | +60.5 | +487.0 | +33.7 | 0 | `make pnr UNIT=bhr_lane_acs` |
| `bhr_lane_acs` | `CHAINED=1` | 9,046 | 1,110 | +251.7 | +52.0 | +443.1 | +37.5 | 0 | `make pnr UNIT=bhr_lane_acs PARAMS=CHAINED=1` |
| `bhr_lane_acs` | `BACKWARD=1` | 6,675 | 855 | +311.5 | +62.6 | +486.7 | +34.8 | 0 | `make pnr UNIT=bhr_lane_acs PARAMS=BACKWARD=1` |
| `bhr_lane_acs` | `BACKWARD=1 CHAINED=1` | 9,157 | 1,114 | +246.1 | +49.9 | +445.3 | +36.5 | 0 | `make pnr UNIT=bhr_lane_acs PARAMS='BACKWARD=1 CHAINED=1'` |
| `bhr_lane_llr` | | 15,401 | 2,210 | +849.8 | +14.3 | +985.6 | +6.8 | 0 | `make pnr UNIT=bhr_lane_llr` |
| `bhr_lane_ctrl` | | 3,480 and 4 macros | 1,346 | +605.6 | +37.0 | +803.8 | +11.4 | 0 | `make pnr UNIT=bhr_lane_ctrl` |
| `bhr_coef` | | 48,626 and 4 macros | 7,480 | +405.3 | +44.3 | +535.0 | +13.4 | 0 | `make pnr UNIT=bhr_coef` |
| `bhr_csr` | | 19,504 | 3,005 | +249.4 | +36.0 | +455.7 | +10.2 | 0 | `make pnr UNIT=bhr_csr` |
| `bhr_rls_gain` | | 20,645 | 2,593 | +384.5 | +40.7 | +782.6 | +11.7 | 0 | `make pnr UNIT=bhr_rls_gain` |
| `bhr_rls_pupdate` | | 20,135 | 2,499 | +342.2 | +37.9 | +772.7 | +14.1 | 0 | `make pnr UNIT=bhr_rls_pupdate` |
| `bhr_rls` | the two parts as macros | 46,498 and 2 parts | 19,144 | +70.1 | +31.8 | +371.8 | +8.9 | 0 | `make pnr UNIT=bhr_rls` |
| `bhr_merge` | | 46,772 | 6,761 | +463.7 | +60.1 | +561.6 | +24.1 | 0 | `make pnr UNIT=bhr_merge` |

Cells are those of the routed layout, without fill, tap and decap cells. The specification's 40,000 cells is the size past which a unit may be laid out reduced or in parts. `bhr_merge` (44,777 cells in synthesis with the port drivers and loads) is past it and is laid out whole, and `make pnr` notes such a unit instead of refusing it. Every module of `rtl/bhr_ddnp.f` lies inside a unit of the table except `bhr_ddnp` and `bhr_rst_sync`, and `bhr_lane` only connects its submodules (*Synthesis*, section *Parts of the design that are not laid out*, lists the unit of each module).

## Known issues

Each line is a missed target, a part of the work not done, or a weakness found during the work. No test is known to fail.

- The clock is met in the whole design by 24.7 ps after 25 ps of clock uncertainty, in the timing report of `make synth`, and by 2 ps in the synthesizer's own estimate of the layout. Paths whose RTL did not change moved by up to 145 ps between builds (the per-pattern counter select of the statistics, from +134.3 ps to -11.1 ps), so a later build can miss again. The synthesizer builds a plain add between registers as a chain of full adders that meets its own estimate of the layout but not the timing report, so the adds of the adaptation pipeline and the per-pattern increment are parallel-prefix adders whose levels carry the `keep` attribute, which another synthesizer may not honour.
- The whole design is timed only by `make synth`, and paths between units only through the port budgets of the constraints. Every input is driven by a `BUFx2_ASAP7_75t_R` through 100 um of route, and every output drives such a route and a pin. These are assumed, not taken from a floorplan of the whole design. Laid out alone, `bhr_lane_ctrl` takes its inputs straight into macro pins and registers, so its layout needs 182 hold buffers with these drivers, and needed about 1,500 and a second hold repair with a raised buffer allowance when its inputs had ideal edges.
- The merge's RTL reads past the end of its buffer and queue arrays in states that the tests never reach (its pointer assertions check this), and leaves those values open, so its proof takes them as any value. Four earlier proofs that did not (full and 8-bit windows, with and without reset) gave no answer within 793 to 2,250 s. The full 32-pattern BMU and the top level are not proved, and `bhr_lane` is proved only through its submodules.
- The gate-level runs have no delays and no timing checks, run one test, and reset the netlist only from idle.
- Throughput meets its limit with no cycle to spare (20,576 cycles back to back), because the 96-cycle schedule cost per sector is the whole margin.
- The hard-decision accuracy has a small margin: 8.3 x 10^-5 on the ten channel sectors of `make accuracy` and 5.2 x 10^-5 on the forty of `make accuracy-long`, against 10^-4. On white noise with the bank of the initialization pass, integer samples, zero taps and equal variances give exact ties of the double-precision APP, which have two max-log-MAP decisions and are left out of the mismatch rate (*Fixed-point study*, section *Method*). The ports carry no APP, so the measurement takes hard decisions from the LLR signs.
- A commanded initialization pass holds input for 106 cycles, so the latency limit does not hold for the beats of a sector during which it runs (*Interface specification*, section *Throughput and latency*).
- After an output stall, input offered every cycle keeps the backlog that the stall left, so beats can take more than 320 cycles until the block has emptied once (322 seen in `regress_a`). The specification's limit holds with the output ready since the block last held no beat, and the latency check follows that rule, so the tests whose output stalls while input keeps coming (`buffers_ahead`, `stall_random`, `random_a`, `random_b`, `apb_during_sector` and the regression) hold no beat to the limit. Holding input back after a stall was not built.
- On the synthetic channel the least-squares tap 1 of eleven transition patterns is above one (up to 1.68), but the specification treats a tap magnitude of one or more as divergence. Adaptation therefore caps these predictors, and forgetting exponents K of 8 and 9 diverge in training (573 and 34 events on four sectors). `make adaptation` uses K = 10, where none diverge.
- Adaptation is held off during bank window accesses and while a status is ready, and one candidate of a transfer at most is used. On the training set of `make adaptation` about half of the chosen candidates are skipped because their pattern has an update in flight.
- The merge's order is proved only to bounded depths: 18 cycles with 8-bit windows in CI and 68 cycles at full size in `make formal-full`, which reach the first windows of each lane. Induction did not close without invariants that tie the harness's queues to the merge's buffers, which were not written (*Formal proofs*, section *Merge*).
- CI leaves the span-3 and span-4 slices of the recursion engine proofs to `make formal-full`, so in CI the relative-metric proof rests on pairs that only the full run proves.
- The candidate proof takes the gap to the next erasure from its contract, and the bank proof assumes the contract of its neighbours (for example that the in-flight signal covers every write-back).
- The merge's descriptor FIFO would overflow if one lane handed empty descriptors on consecutive cycles. The ingress always spaces slots 64 cycles apart, and an assertion (`DescSpacing_A`) checks it, but the merge does not guard against it in logic.
- Coverage is counted by Verilator, which does not count an arm that ends in `return`. Those arms are excluded and were shown to run by planted changes. An exclusion is checked against a fragment of its first and last line only, so an edit inside a range goes unnoticed. lcov counts every point on a line that holds more than one as a branch, and none alone on its line, so a `case` item on a line of its own is counted as a line only (*Verification*, section *Coverage*). The BMU's lines and branches come from its unit testbench alone.
- A random start state can leave the block's reset low from time 0 with no falling edge, when the reset synchronizer starts at 0, so the flops take the reset only at the first clock edge. The equalizer's LMS ring was found firing its collision assertion at that edge and now holds its enables low in reset. The detector was not checked for the same case.
- The proof of mutant `m009` holds the ingress's input back for the first two cycles after reset, because in `bhr_ddnp` that hold is the bank's initialization pass on the same reset. A second task proves the bank busy in those cycles, but the wiring of the bank's busy signal to the ingress hold is read from `bhr_ddnp.sv`, not proved. The harness also takes the two ingress registers without a reset to power up alike in both copies (*Verification*, section *Mutant table*).
- The harnesses of the mutant proofs name the registers of their units one by one, so a register added to such a unit makes its proof fail until the harness names it too. Two rows (`m006`, `m049`) have code that also stands on another line of their file, so the runner finds them only at their recorded line.
- The mutation probe of the BMU and lane was run on their RTL before the branch cost's cap moved to the quadratic term and the metrics grew to 16 bits. Its rows follow their lines, 13 rows whose lines the change removed left the table, and the probe was not run again on these units (*Verification*, section *Mutation probe*).
- The mutation probe leaves four mutants neither killed nor equivalent, each listed with its reason in *Verification*, section *Mutation probe*. Three of `bhr_ingress_sched` change only timing within the specification's limits (a snapshot freed a cycle late, the first slots after reset started late), and one of `bhr_csr_stats` breaks the saturation of a per-pattern count, which takes 2^32 events to reach. 80 mutants are equivalent by reasoning only, because the module-level equivalence job proves nothing on `bhr_ingress_sched` and `bhr_bmu_pattern` and cannot see what the rest of the block feeds a module. The equivalents of the BMU and lane met only their unit tests and three top-level tests. 33 lines of the control units could not be mutated, because the draw's operators do not fit an enum or an unpacked array.
- Under heavy memory pressure the simulator twice restarted itself after an internal fault and then ran past the test time limit. Both tests passed when run again (*Tools*).

## Equalizer

The repository also holds `bhr_jeq`, the read channel's front end for one actuator, which the detector does not depend on. It takes the ADC samples of the two readers of a TDMR head, resamples both at the symbol instants found by an all-digital timing loop, combines them in one joint FIR that LMS adapts toward the programmable 3-tap target, finds the sync mark and hands each sector's equalized data symbols to the sector buffer from which the detector reads them. It runs at 640 MHz on ASAP7 with four symbols a clock. The work on it has started, every unit is in RTL and tested at the block's top level, and its coverage and layout are not done yet.

```
            +-------------+ raw windows  +-----------------+  u   +-------------+  y   +-------------+
 s_axis --->| bhr_jeq     |------------->| bhr_jeq_interp  |----->| bhr_jeq_fir |----->| bhr_jeq_vit |
 (2 readers,| _intake     |              | x2, 8 taps,     |      | 2 x 10 taps |      | 4 states,   |
 4 samples  | slots, lost |   +--------->| 64 phases       |      +-------------+      | 4 steps a   |
 each)      +-------------+   | instants +-----------------+        ^ coefs  |         | cycle       |
                  | sectors   |                                     |        | u       +-------------+
                  v           |          +-----------------+  taps  |        v               | decisions
            +-------------+   |          | bhr_jeq_lms     |<-------+--------+               v
            | bhr_jeq     |---+          | 20 taps, main   |<--- errors ------------ +---------------+
            | _timing     |<-- y (acquisition, zero-phase) | held, captured  |       | bhr_jeq_frame |--> m_axis
            | NCO, PD,    |<-- decisions, mark ------------+-----------------+       | sync, data,   |   (symbols,
            | loop filter |                                                         | FIFO, closing |    flags)
            +-------------+      +-------------+  configuration  +-----------+      +---------------+
                                 | bhr_jeq_csr |---------------->|bhr_jeq_cfg|          | reports
                       APB4 <--> | registers   |<-------------------------------------+
                                 +-------------+                 +-----------+
```

### Features

- Two readers of four 8-bit samples a beat on AXI4-Stream, one beat every cycle, never stalled outside reset. A sector is a read gate, with its tag on the first beat, and every register it needs is captured at that beat.
- Integer reader delays of 0 to 63 samples on either reader and a fractional offset of reader 2 in 1/64 sample.
- An NCO that places one group of four symbol instants a cycle at most, with the advance of every group clamped to 4 to 5 samples, so the raw windows never overrun. A zero-phase start from groups 4 to 7, a preamble-table phase detector in acquisition and a Mueller-Mueller detector on the tentative Viterbi's decisions in tracking, a proportional-integral loop with separate gains, the acquisition error applied 14 groups later and the tracking error 24, each exactly once, and the frequency term carried from a sector that found its mark without reaching the clamp.
- Eight-tap polyphase interpolation at 64 phases from a generated constant table (`rtl/gen/gen_jeq_interp.py`).
- A joint T-spaced FIR of ten taps a reader, with the full-precision output for the error and the 8-bit output in the detector's sample scale.
- A tentative 4-state Viterbi on the programmed target, four steps a cycle by four-step lookahead with a one-add four-way compare-select on 12-bit modulo metrics, and register-exchange survivors of 22 bits.
- LMS on the 20 taps with a step of 2^-(MU+12), reader 1's main tap held, freeze, updates applied 20 groups later, and APB tap writes captured at the next sector's first beat.
- Sync search over a programmed window with up to three bit differences, data of up to 40,960 symbols aligned to the output lanes, a 66-beat output FIFO that absorbs a 64-cycle output stall in steady flow and a 16-slot closing queue, with sync-miss, truncation and overflow flags and lost sectors counted.
- APB4 registers with counters, sticky flags and per-sector readouts (sync position, sum of squared errors, final frequency term and phase), and a C register header (`sw/include/bhr_jeq_regs.h`, generated by `sw/gen_jeq_regs.py`).

Its documents are in `doc/jeq/`: the interface specification, the design and a page for each unit, the channel, the loop study, the measured figures, the verification plan, the design review, the formal proofs and synthesis. Its sources are listed in `rtl/bhr_jeq.f` and its tests in `dv/jeq/tests.mk` and `dv/jeq/unit.mk`. `make lint`, `make elab` and `make test` cover both blocks, and `make synth TOP=bhr_jeq` synthesizes the equalizer against `syn/jeq_constraints.sdc`.

### Measured results of the equalizer

The limits are the specification's. Figures of the channel were measured on the RTL, at the channel's operating point (raw bit-error rate 1.1 x 10^-2), with random initial phases and frequency offsets of either sign up to 0.2% (*Measured figures* gives every point).

| Figure | Limit | Measured | Target that measured it |
| --- | --- | --- | --- |
| Input beats, whole sectors back to back with output ready high | one every cycle, ready high outside reset | one every cycle | `make test` (`jeq_back_to_back`), `make jeq-accuracy` |
| Data symbol after the beat that lets its group be placed, output ready high | at most 64 cycles | 23 at most | `make test` (`jeq_latency`, latency check of every test) |
| Loop delays D and D_acq | at most 24 and 14 groups | 24 and 14, every error arriving before it is due (assertions) | `make test` |
| Transaction model against the RTL, every output beat and register read | bit-exact | equal in every test of `dv/jeq/tests.mk` | `make test` |
| RMS timing error over the preamble's last 64 symbols | below 4% | missed: 4.4% at best (`[16, 32, 16]` without offset, first sectors), 23.8% and 11.4% at ±0.2% for first sectors and sectors with a carried frequency term, 20% to 43% for the asymmetric targets | `make jeq-accuracy`, `make jeq-accuracy-long` |
| Sync marks and cycle slips, 40 sectors of 40,960 bits | every mark found, no slip | missed: 1 slip, and 6 of 40 marks missed; the double-precision model slips in the same sector and misses 5 of the 6 marks on the same samples | `make jeq-accuracy-long` |
| Joint gain, both readers against the better reader alone, after LMS | at least 1.5 dB | 1.72 dB (11.51 dB against 9.79 dB) | `make jeq-accuracy-long` |
| LMS from the reset taps, second sector against the MMSE taps | within 0.5 dB | 0.29 dB short (11.25 dB against 11.53 dB) | `make jeq-accuracy-long` |
| Output SNR of the RTL against the double-precision model | within 0.3 dB | 0.01 dB at most with `[16, 32, 16]`, also over the 40 long sectors; a sector that slips loses more, as the model does | `make jeq-accuracy`, `make jeq-accuracy-long` |
| Setup slack at 640 MHz, ASAP7 slow corner, whole block, after 25 ps of clock uncertainty | at least 0 | +93.4 ps, 207,025 cells, 29,575 registers | `make synth TOP=bhr_jeq` |
| Viterbi alone at 640 MHz (design review E4) | at least 0 | +63.2 ps, on a configuration input into the symbol costs, so the metric loop meets too | `make synth TOP=bhr_jeq_vit` |
| Mutants of the equalizer's rows | every one killed or proved equivalent, at most two waived | 30 rows: 24 killed, 5 proved equivalent (`m051` and `m063` by the equivalence checker, `m062`, `m064` and `m065` by formal harnesses), none waived, 1 that does not build (`m056`) | `make mutants MUTANT_BLOCK=bhr_jeq` |
| Formal proofs | | both clamps of the timing loop by induction at full size; sample windows read only where written, bounded to 10 cycles at a 32-sample window; one sector out per sector in with its symbol count unless flagged, bounded to 17 cycles at reduced sizes; Viterbi metric spread and compare bounds by induction at 6-bit metrics | `make formal` |

### Known issues of the equalizer

Each line is a missed target, a part of the work not done, or a weakness found during the work. Every equalizer test of `dv/jeq/tests.mk` and `dv/jeq/unit.mk` passes but the three regression seeds listed in `KNOWN_ISSUE_TESTS`.

- The acquisition target (below 4% RMS over the preamble's last 64 symbols) is missed at every measured point, after two attempts (the zero-phase start of the plan, then the later estimate of groups 4 to 7). With 14 groups of acquisition delay the loop cannot remove a 0.2% frequency offset within a 256-bit preamble (design review E8), and the frequency term carried from the sector before only helps a track whose offset is steady. The loop study (*Equalizer loop study*) shows that decisions taken from the preamble's own four-symbol cycle would reach 3.7% to 3.9% on all three targets without offset, and that a 512-bit preamble reaches 5.3% at ±0.2%. Neither is built.
- The preamble-table decisions fail on the asymmetric targets, whose small preamble values (9 and 3 for `[16, 14, 5]`) lie below the noise on y, so acquisition with `[16, 19, 6]` and `[16, 14, 5]` slips whole symbols, misses marks and finds false ones in `make jeq-accuracy`. The double-precision model does the same on the same samples. `jeq_asym_targets` seeds 3002 and 3018 (frozen) miss both marks of `[16, 14, 5]` and are listed as known issues.
- `jeq_ratio_ends` seed 3011 (frozen) expects a proportional-only loop to reach the advance clamp, which the specification does not guarantee for every noise draw. The test needs a stimulus that forces the clamp. It is a known issue.
- The sync search from the reset taps is unreliable on the channel (27 of 40 sectors in the loop study found a mark with `TOL` 2), so the first sector of an LMS run can miss its mark.
- In the equalizer's scoreboard, a `STATUS` or counter clear that meets a report which may still be pending turns off the check of later reads of those registers until the next reset (30 reads of `jeq_registers` go unchecked). Some seeds of the regression fail the stimulus checks of their own test rather than a check of the design (`jeq_first_sectors` 2003, `jeq_min_back_to_back` 2005, `jeq_random` 5091 frozen).
- The proof of mutant `m065` (`formal/mutants/m065.sby`) is a composition of eleven unit proofs, and some links are not proved by a tool. Where two copies hold multipliers (the phase detectors, the error sums, the LMS gradients), the product registers are assumed equal while the proof asserts their operands equal, because no solver closed a two-copy multiplier compare. The task run in CI cuts out the Viterbi's branch, metric and survivor units (`vit_full`, outside CI, keeps them). Slot reuse (a sector starts only when no record of its slot is in flight) is taken from the specification, a sector is assumed to hold fewer than 65,536 groups, and the nesting of the unit proofs is argued from the structure of the enclosing units. The harnesses of `m062`, `m064` and `m065` name their units' registers one by one, and `m062` restates the header wiring from the timing unit through the interpolator to the FIR, which a change of `bhr_jeq.sv` would not update (*Verification*, section *Mutant table*).
- The equalizer's coverage is not measured: `make coverage` counts the detector only. Its testbench runs under Verilator. Layout, equivalence and gate-level runs of the equalizer are not done.
- The window proof is bounded (10 cycles at a 32-sample window with delays up to 3) and the framing proofs are bounded at reduced sizes (17 cycles, four slots). The full window and delays are run only in the simulation harness.
- The LMS has one cycle of its delay budget to spare: a register added on the path from the FIR through the Viterbi and the framing to the LMS would make an update late (its assertion `UpdateOnTime_A` fires), and D_lms would have to grow.
- The random top-level test finds its mark in fewer than half of its sectors, because it also writes random sync windows, ratios and taps, so it checks data on fewer sectors than its name suggests.
- The NumPy fixed-point model breaks Viterbi ties a symbol at a time where the specification does so a group at a time, so its dumps differ from the RTL in some sectors (*Measured figures*). The SystemVerilog transaction model follows the specification and is bit-exact with the RTL.
- The worst paths of the timing, Viterbi and LMS units alone start at input ports with the 30% input budget, the driving cell and the route load of the constraints. The LMS synthesized alone (`make synth TOP=bhr_jeq_lms`) misses the clock by 49.2 ps in the timing report, on the header input into the tap update and on the error input through `cfg_slot_o` (*Equalizer synthesis*). Inside the whole block every unit meets the clock, the LMS by 98 ps.
- The output FIFO of the framing has 66 entries, and its read pointer indexes the entry array directly. Synthesis warns that a 7-bit index can pass the end of the array and leaves those reads open. The pointers wrap at 65, and an assertion (`PointersInRange_A`) checks that they never pass it.
