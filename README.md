# Bollard-SSF

Bollard-SSF is a real-time syndrome decoder for quantum LDPC memories. It
takes one round of syndromes from the measurement unit, decodes the X and Z
halves in two independent lanes, keeps the Pauli frame, and returns the
flipped qubits and a status beat per lane. Each lane runs an optional
min-sum belief-propagation (BP) pre-decoder and then a small-set-flip (SSF)
decoder under a per-round deadline. The RTL is Verilog-2005 for ASAP7 at
533 MHz, with SystemVerilog only in bound assertion checkers.

```
                    +--------------------------------------------------+
 s_axil ----------->| host registers: parameters, load, counters, irq  |--> irq
 s_axi (tables) --->| table loader: entry assembly and limit checks    |
 s_axis_syn ------->| syndrome ingest: framing, two round buffers      |
                    |        |                         |                |
                    |  +-----v------------+     +------v-----------+    |
                    |  | X lane           |     | Z lane           |    |
                    |  |  code tables     |     |  code tables     |    |
                    |  |  frame tracker   |     |  frame tracker   |    |
                    |  |  BP and seed     |     |  BP and seed     |    |
                    |  |  hash collector  |     |  hash collector  |    |
                    |  |  scoring engines |     |  scoring engines |    |
                    |  |  selector        |     |  selector        |    |
                    |  |  commit, control |     |  commit, control |    |
                    |  +-----+------------+     +------+-----------+    |
                    |        |  readout decoder: walk, logical masks,   |
                    |        |  parities (both lanes)   |               |
                    |        +--------+   +-------------+               |
                    |           correction output                       |--> m_axis_cor
                    +--------------------------------------------------+
```

## Features

- Two lanes for CSS codes of up to 2,048 qubits and 1,024 generators of each
  type, generator weight up to 8 and up to 16 adjacent checks.
- SSF as the specification states it: every non-empty subset of a
  generator's support is a candidate, the largest gain per flipped qubit is
  flipped first, and ties go to larger gain, fewer qubits, lower generator
  index, then lower subset mask.
- A candidate collector that walks the unsatisfied or changed checks into a
  256-entry two-choice hash set, so each generator is scored once per
  change, falls back to a full sweep when the set fills, and dispatches up
  to four generators per cycle from distinct adjacency banks.
- A layered normalized min-sum BP pre-decoder with 6-bit messages, 8-bit
  posteriors and 32 check processors of four ports each. The host loads the
  posterior placement and the beat schedule, the loader checks them at
  commit, and a pending bit per posterior catches a faulty schedule at run
  time. Its hard decision seeds the frame qubit by qubit under the deadline
  and the output room, and SSF continues from the syndrome after the seed.
- Scoring engines (1, 2 or 4 per lane) that score all 255 subsets of one
  generator per cycle in a six-stage pipeline.
- A bucketed best-candidate selector with one count per rank and a pipelined
  match and priority encoder.
- Single-shot decoding with the Pauli frame and the live syndrome in flops,
  flip cap, deadline with an atomic commit, and a zero-syndrome fast path.
- AXI4-Lite registers, an AXI4 table port that checks every entry against
  the limits, and AXI4-Stream syndrome input and correction output.
- Code loads that wait for the rounds in flight and clear every table and
  the frame before the new code is written.
- A final-readout decoder: each lane walks the measured data XOR its frame
  eight qubits per cycle through the qubit-to-check and logical-mask
  tables, decodes the residual syndrome like a round under its own limit,
  and returns the parities of up to 256 loaded logical operators per lane,
  one beat per 64 operators, before the frame is cleared.

Three builds are offered, each with its own file list:

| Build | Size | Engines per lane | BP | Readout (operators per lane) | File list |
|---|---|---|---|---|---|
| full | 2,048 qubits, 1,024 generators | 4 | yes | yes (256) | `rtl/bol_full.f` |
| layout | 512 qubits, 256 generators (the 400-qubit code) | 2 | yes | yes (64) | `rtl/bol_full.f` |
| lean | 2,048 qubits, 1,024 generators | 4 | no | no | `rtl/bol_lean.f` |

The Makefile's `PARAMS_full`, `PARAMS_layout` and `PARAMS_lean` give the
top-level parameters of each. The testbench's `bp` configuration is the
layout build, and its `test` configuration (512 qubits, two engines, no BP
or readout) serves the short top-level tests.

## Documents

- `doc/interface.rst`: ports, registers, table formats, frames, beats and
  timing.
- `doc/specification.rst`: the numbered requirements.
- `doc/verification_plan.rst`: the tests and the coverage table.
- `doc/design_review.rst`: the review findings and the tests that cover them.
- `sw/bol_regs.h`: the register header for software.

## Running

```
make lint             # Verilator -Wall, slang, Verible formatting, rank table, register header (three builds)
make test             # model, unit and top-level tests, all suites side by side
make elab             # elaboration check of the three builds: no latch, loop, undriven or multiply driven net
make mutants-ci       # the mutant table on copies of the RTL, unit testbenches where they kill
make synth            # full build synthesized at the slow corner (not in CI)
make synth-units      # scoring engine, selector, BP and readout alone (not in CI)
make test-bp-full     # use case 1 with BP and the BP iteration length at full size (not in CI)
make test-case4-full  # use case 4 on all 2,000 patterns (not in CI)
make test-case3-full  # use case 3 with 50 shots on the full build (not in CI)
make model-figures    # the model's BP figures (not in CI)
make coverage         # line and branch coverage of the top-level tests (not in CI)
make mutants-prove    # equivalence proofs of the mutant rows that have one (not in CI)
make formal           # bounded proof of the lane invariants (not in CI)
```

The test command is `make lint test elab mutants-ci`, which `.ci/run`
calls after installing cocotb 2.1, pytest, NumPy and galois 0.4.11. `make test` runs the cocotb
tests on Verilator with the bound assertion checkers, and a short top-level
set on the team simulator. It ends with `tests: N passed, M failed`, and
counts the known failures below apart. `doc/verification_plan.rst` says how
to run single tests, coverage and the mutant table. The commands of the
team's synthesis, simulation and equivalence tools are in `tools/`, and
`tools/README.rst` says which tool runs each step.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Use case 1, lean build (1,600-qubit code, 0.5%, 300 rounds): rounds within 800 cycles | 99% | 300 of 300 (100%), 99th percentile 739 cycles, mean 533 | `make test` (`test_case1_latency`) |
| Use case 1, lean build: rounds past 1,000 cycles, output equal to the model | none, bit for bit | none past 1,000 (maximum 776), 300 of 300 equal | `make test` |
| Use case 1, lean build: epoch after a commit, commit start to commit start | about 30 cycles | mean 30.0 (X) and 31.6 (Z), maximum 46; no epoch after a commit fell back to a sweep; first epoch mean 218 to 231, maximum 256 | `make test` (`test_case1_latency` log) |
| Use case 1 with BP, full build: rounds within 800 cycles, past 1,000, output | 99%, none, bit for bit | 300 of 300 within 800 (99th percentile 334, maximum 456), none past 1,000, 300 of 300 equal; measured before the readout decoder and the collector's registered dispatch window, not rerun | `make test-bp-full` (`test_case1_with_bp`) |
| BP iteration, 1,600-qubit code, both lanes | 60 cycles | 60 cycles in both lanes (49 beats, 8 of drain, 3 of overhead); measured before the readout decoder, not rerun | `make test-bp-full` (`test_iteration_length_hgp32`) |
| Use case 2 (400-qubit code, 533-cycle period, output stalls) | no overrun, frame equal | 200 rounds at 533 cycles, no overrun, frame equal to the model | `make test` (`test_case2_streaming`) |
| Use case 3, full build (1,600-qubit code, 0.5%, shots of four rounds, readouts of a random stabilizer plus the error) | parities equal to the model on every run, residuals checked with galois | two shots in CI: no logical failure in either lane, the parities of both readouts equal to the model's, 366 cycles from the readout's last beat to its last parity beat | `make test` (`test_case3_logical_outcomes`, two shots), `make test-case3-full` (not run) |
| Readout of the 1,666-qubit product of a (3,5)-regular code, 196 operators per lane | every parity beat returned | 4 parity beats per lane, equal to the model | `make test` (`test_readout_of_196_operators`) |
| Readout walk, last readout beat taken to the decode start | `n/8` cycles | `ceil(n/8) + 4` whatever the data (204 cycles on the 1,600-qubit code) | `make test` (`test_readout` tests, scoreboard) |
| Rounds at the 533-cycle period after a readout and the stated gap (layout build, READOUT_LIMIT 1,200) | no overrun, no deadline stop | no overrun and no deadline stop, output equal to the model | `make test` (`test_rounds_after_readout_gap`) |
| Use case 4, RTL against the bit-accurate model (400-qubit code, 2%) | bit for bit | 2,000 of 2,000 patterns before the readout decoder and on the earlier 50-beat schedules (not rerun); 100 in CI | `make test-case4-full`, `make test` (`test_case4_bp_matches_model`) |
| Use case 4, bit-accurate BP+SSF failures against floating-point BP+SSF | at most 1.1 times | X lane 237 against 221 (1.07), Z lane 231 against 219 (1.05) | `make model-figures` |
| Use case 5, smaller code after a larger one (lean build) | no stale entry or frame bit | 50 rounds of the 400-qubit code after the 1,600-qubit code equal to a fresh model, zero round answered in 8 cycles | `make test` (`test_case5_reload`) |
| BP convergence within 8 iterations, use case 1 noise (model) | none stated | 599 of 600 lane rounds; projected 99th percentile of use case 1 with BP 220 cycles | `make model-figures` |
| Zero syndrome, last syndrome beat to Z status beat | 40 cycles | 8 cycles | `make test` (`test_zero_syndrome_latency`) |
| Full build (BP, readout, four engines), slow corner, 1.876 ns | no negative slack | -85 ps (estimate), 2,427,316 cells; latest path from the collector's sweep flag into a hash-set bucket | `make synth` |
| BP pre-decoder alone (2,048 qubits), slow corner | no negative slack | +24 ps (estimate), 458,043 cells | `make synth-units` |
| Readout decoder alone (2,048 qubits, 256 operators), slow corner | no negative slack | +98 ps (estimate), about 349,000 cells, measured before the last two changes to `bol_readout.v` (the lane start counter and the parity word select) | `make synth-units` |
| Mutant table (42 one-line faults, deliberate test bugs on copies of the RTL) | every row killed, or proved equivalent, at most two waived | 38 killed, 3 proved equivalent (M21, M24, M39), 1 waived (M46), none survived or undecided; 1,290 s with two at a time on an eight-core machine shared with other jobs | `make mutants-ci` |
| Lane invariants, bounded proof (codes of up to 16 qubits and 8 generators of weight 4 or less) | proved, depth stated | no assertion fails within 30 cycles (bounded); at this depth no commit is reached | `make formal` |

Synthesis figures are the synthesis tool's own estimate of the layout. No
layout has been made. Line and branch coverage was not measured for this
release.

## Known issues

Each line gives the failing test, missed target or missing feature and the
reason. `dv/known_failures.txt` holds the failing tests, with the message
each must fail with, so that `make test` counts them apart from new failures.

| Item | Reason |
|---|---|
| The full build misses 533 MHz at the slow corner by 85 ps (synthesis estimate, `make synth`) | Two fixes were made to the collector. Holding the dispatch window and its bank pairs in registers took the full build (without readout) from -135 ps to -26 ps, the best figure; counting the eligible window elements with saturating thermometer codes then cleared the dispatch path, and the latest path moved to the collector's hash-set probe (group select, bucket reads, way compares, bucket choice and same-cycle grant into a bucket write, about 40 gate levels), which is unchanged and must be pipelined. The estimate of that path varies by more than 100 ps between runs of the same RTL (-164 ps and -85 ps). The -85 ps figure includes the readout decoder but was taken before the last change to `bol_readout.v` (the parity word select) |
| Layout (make pnr), netlist equivalence and gate-level simulation not run | The layout build is offered and passes lint and elaboration, but the layout flow has not been run on it. Its logical-mask RAMs are 64 x 64 bits, small enough that the RAM wrapper keeps them in flops (about 65,000 flops over both lanes) |
| The proof of the three invariants is bounded to 30 cycles and not in CI | The harness loads the check-to-generator table as well, so 30 cycles no longer reach a commit and the rescoring after it, and invariants 2 and 3 are not exercised by the proof. A depth of about 60 is needed; a run at 70 gave no answer in 30 minutes |
| Line and branch coverage not measured for this release, not gated | The last figure, 76.2% before the collector and BP, is out of date. No exclusions or functional cover points are written |
| Full-size tests mostly outside CI | Use case 1 with BP, the BP iteration length and use case 4 on all 2,000 patterns run by `make test-bp-full` and `make test-case4-full`. CI runs use case 3 with two shots and the 196-operator readout once; `make test-case3-full` (50 shots) was not run for this release |
| CI time past the half-hour aim | `.ci/run` took 68 minutes end to end in a clean clone on an eight-core machine shared with other jobs: about 48 minutes of `make test`, most of it in the top-level suites of the layout and full builds (`top_bp` 2,513 s), and 20 minutes of `make mutants-ci` |
| Readout gap tested at one limit | The rounds after a readout are run at READOUT_LIMIT 1,200 only, not at the reset value of 8,000 |
| Readout toggle queue | That the eight-entry toggle queue never overflows rests on the rate at which a lane can seed and commit. A bound assertion checks it in every test, and no test has hit it, but it is not proved |
| Mutant M46 waived | The fault changes only the reset value of the readout walk row, which the idle state overwrites before any walk; it is equivalent by reasoning, and no proof was run |
| Files past the split guideline | `bol_table_loader.v` (1,060 lines), `bol_host_regs.v`, `bol_bp_proc.v`, `bol_collector.v`, `bol_top.v` (679) and `bol_lane.v` (635) pass about 600 lines and should be split |
| Size | BP takes about 458,000 cells per lane and the readout decoder about 349,000 in all, mostly the 64-slot check decode of the walk into 1,024 checks per lane, so the full build is about 2.43 million cells against the plan's 0.9 million |
| BP_PRIOR reset of 16 | It was chosen on the same seeded patterns that give the use case 1 and 4 figures, so those figures do not confirm it independently. At 32, both BP targets are missed in the model |
| Schedules of codes that are not hypergraph products | The schedule compiler stops its search for them on a time limit, so their schedule length can depend on machine load |
| Selector masks held in flops, not in a RAM | Up to four engine results write them in one cycle. This costs about 8 kbit of flops per lane at full size |
