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
 (pass/fail)                  | bank     |                                      | skid      |    LLRs)
                              +----------+                                      +-----------+
```

## Features

- 16-state max-log-MAP on 15-bit modulo metrics (12 bits were first intended, but no 12-bit point of the fixed-point study meets the hard-decision limit, see *Fixed-point study*, section *Sweep*), one radix-2 step a cycle per recursion, two lanes taking alternate 64-bit windows, each recursion preceded by a 64-step acquisition.
- Whitened branch costs per 5-bit pattern: mean vector, two predictor taps, reciprocal and log of the prediction-error variance, channel cost capped at 16 nats, one-sided a-priori term.
- Erased and clipped bits get equal channel costs. Samples before a sector start are taken as noise-free, so no sector depends on another.
- Coefficient bank with active and shadow copies, per-pattern dirty and owner bits, whole-entry read-modify-write from APB, firmware commit and discard, and an initialization pass from the programmed 3-tap target. A sector is detected with the snapshot taken at its first beat.
- AXI4-Stream in and out with full backpressure, a sector status port with a four-entry queue, APB4 registers with PSLVERR.

## Repository

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, one module a file, with `bhr_ddnp.f` as the file list and `lib/` for the RAM and reset wrappers |
| `dv/` | Transaction model and class-based testbench (`tb/`), unit testbenches (`unit/`), accuracy testbench (`acc/`), NumPy channel and detectors (`py/`), mutant flow (`mutants/`), macro model (`models/`) |
| `doc/` | Interface specification, design notes, unit notes, fixed-point study, verification plan, design review, synthesis |
| `syn/` | Timing constraints |
| `formal/` | Formal proof harness and tasks |
| `tools/` | Everything that names a particular tool, see `tools/README.rst` |

## Running

The test command is `make test`. It builds the testbenches and runs every top-level and unit test on fixed seeds from a random initial state, and closes with a line `N passed, M failed`. `.ci/run` runs `make lint`, `make elab`, `make test`, `make accuracy`, `make coverage` and `make mutants`.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall`, slang and the Verible format check |
| `make elab` | Synthesis reads the design and refuses latches, loops, undriven and multiply driven nets |
| `make test` | Every test of `dv/tests.mk` and `dv/unit.mk` |
| `make accuracy` | Ten 40,960-bit channel sectors and erasure bursts through the RTL, checked against the double-precision detector |
| `make mutants` | The mutant table `dv/mutants/table.tsv` |
| `make study` | The fixed-point study (not in CI) |
| `make synth` | Synthesis of the whole design on ASAP7 at the slow corner (not in CI) |
| `make formal` | Formal proofs of the recursion engine (unbounded, reduced width) and the merge (bounded), then their harnesses in the simulator, about 14 minutes on two jobs (not in CI) |
| `make coverage` | The tests under Verilator, with line and branch coverage per design file |

## Measured results

Every figure below was measured on the RTL of this release by the make target named beside it. The limits are the specification's.

| Figure | Target | Measured | Target that measured it |
| --- | --- | --- | --- |
| Acceptance of back-to-back 40,960-bit sectors, first beat to next first beat | at most 20,576 cycles | 20,560 from idle, 20,576 back to back | `make test` (`throughput`) |
| Beat to its LLR at full rate | at most 320 cycles | 238 | `make test` (`throughput`) |
| Last LLR of a sector while the next sector pauses | at most 320 cycles | 222 | `make test` (`pause_after_one_beat`) |
| Hard decisions differing from double-precision max-log-MAP, ten 40,960-bit sectors at raw BER 1.1 x 10^-2 | at most 10^-4 | 9.0 x 10^-5 (37 of 409,600) | `make accuracy` |
| LLRs within 1 LSB of double precision | at least 99% | 99.82% | `make accuracy` |
| RTL against the bit-exact NumPy model | equal | 0 differences in 573,440 bits | `make accuracy` |
| 512-bit erasure burst: largest \|LLR\| inside | at most 1 | 0 (four bursts) | `make accuracy` |
| 512-bit erasure burst: errors added beyond 16 bits | at most 2 | 0 | `make accuracy` |
| Line and branch coverage of every design file | at least 90% | 100% of 1,355 lines and 415 branches, with 44 reasoned exclusions | `make coverage` |
| Mutants | every one killed, at most two waived | 28 killed, 2 waived as equivalent | `make mutants` |
| Setup slack at 600 MHz, ASAP7 slow corner | at least 0 | -219 ps (timing report), -73 ps (synthesizer's layout estimate) | `make synth` |
| State-metric spread and exact compares of the recursion engine, for any input | proved at reduced width | proved by induction (6-bit metrics, C 3, A 4); merge ordering proved only to bounded depths (68 cycles at full size) | `make formal` |
| Size | | 640,680 cells, 107,423 registers, 16 register-file macros | `make synth` |
| Fixed-point study, integer model on 40 sectors | | 6.7 x 10^-5 mismatch, 99.86% of LLRs within 1 LSB | `make study` |

The adaptation target is not measured, because adaptation is not built yet.

## Known issues

Each line is a missed target, a feature not yet built, or a weakness found during the work.

- Adaptation is not built: the RLS unit, sector ownership of bank entries, commit and rollback driven by sector status, the adaptation controls, and the statistics and sector-quality registers. The merge's candidate records go nowhere, every status is dropped and counted, and the adaptation target is not measured.
- The 600 MHz clock is missed at the slow corner by 219 ps in the timing report (73 ps by the synthesizer's layout estimate), after two rounds of RTL fixes. The failing paths are the BMU's multiplies (square times reciprocal, tap products, square), the chained start of the recursion engines (-63 ps), the LLR former's scaling (-48 ps) and the 32-bit CSR counters (-40 ps). *Synthesis* lists them.
- The layout flow (`make pnr`) is not set up, so no layout, equivalence check of a routed netlist or gate-level simulation has been run. *Synthesis* proposes how the layout will be split.
- Throughput meets its limit with no cycle to spare. The buffer credit loop between the merge and the ingress has one cycle of slack, so any cycle added to the lane's path to the merge costs throughput.
- The hard-decision accuracy has little margin: 9.0 x 10^-5 on the ten sectors of `make accuracy` against a limit of 10^-4. The ports carry no APP, so the measurement takes hard decisions from the LLR signs.
- The design is large: 640,680 cells in `make synth`, most of them in the 256 BMU pattern units.
- The merge's ordering is proved only to bounded depths (68 cycles at full size, 18 with 8-bit windows), which reach just the first windows of each lane. The proofs do not run in CI.
- The merge's descriptor FIFO overflows if one lane hands empty descriptors on consecutive cycles. The ingress always spaces slots 64 cycles apart, so this cannot happen in the block, but the merge does not guard against it.
- Coverage is counted by Verilator, which does not count an arm that ends in `return`; those arms are excluded and were shown to run by planted changes. The exclusions are by line number and must be rechecked after every RTL edit.
- Two mutants are waived as equivalent by reasoning, not by a proof (m009, m021 in `dv/mutants/table.tsv`).
- A mutation probe of every line of the BMU and lane (outside the table) leaves 38 of 276 building mutants alive. Each was judged equivalent by reasoning (ties, unreachable limits, reset values rewritten before use), not by a proof. *Unit testbenches* lists them.
- A full status queue cannot be forced from the ports, because the specification bounds only how long a status takes to apply, so `status_ready_o` low on a full queue is untested at the top level.
