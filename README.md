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
                    |        +--------+   +------------+                |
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

Three builds are offered, each with its own file list:

| Build | Size | Engines per lane | BP | Readout | File list |
|---|---|---|---|---|---|
| full | 2,048 qubits, 1,024 generators | 4 | yes | not built | `rtl/bol_full.f` |
| lean | 2,048 qubits, 1,024 generators | 4 | no | no | `rtl/bol_lean.f` |
| small (tests) | 512 qubits, 256 generators | 2 | either | no | either list |

The readout decoder is not built, so the full build carries BP only, and
the layout build of the requirements (every feature, 400-qubit tables, two
engines) is not offered yet.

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
make mutants-ci       # the mutant table on copies of the RTL, unit testbenches where they kill (not in CI)
make synth            # full build synthesized at the slow corner (not in CI)
make synth-units      # scoring engine, selector and BP alone (not in CI)
make test-bp-full     # use case 1 with BP and the BP iteration length at full size (not in CI)
make test-case4-full  # use case 4 on all 2,000 patterns (not in CI)
make model-figures    # the model's BP figures (not in CI)
make coverage         # line and branch coverage of the top-level tests (not in CI)
make mutants-prove    # equivalence proofs of the mutant rows that have one (not in CI)
make formal           # bounded proof of the lane invariants (not in CI)
```

The test command is `make lint test elab`, which `.ci/run` calls
after installing cocotb 2.1, pytest and NumPy. `make test` runs the cocotb
tests on Verilator with the bound assertion checkers, and a short top-level
set on the team simulator. It ends with `tests: N passed, M failed`, and
counts the known failures below apart. `doc/verification_plan.rst` says how
to run single tests, coverage and the mutant table. The commands of the
team's synthesis, simulation and equivalence tools are in `tools/`, and
`tools/README.rst` says which tool runs each step.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Use case 1, lean build (1,600-qubit code, 0.5%, 300 rounds): rounds within 800 cycles | 99% | 300 of 300 (100%), 99th percentile 725 cycles, mean 524 | `make test` (`test_case1_latency`) |
| Use case 1, lean build: rounds past 1,000 cycles, output equal to the model | none, bit for bit | none past 1,000 (maximum 759), 300 of 300 equal | `make test` |
| Use case 1, lean build: epoch after a commit, commit start to commit start | about 30 cycles | mean 29.0 (X) and 30.7 (Z), maximum 45; no epoch after a commit fell back to a sweep; first epoch mean 218 to 230, maximum 256 | `make test` (`test_case1_latency` log) |
| Use case 1 with BP, full build: rounds within 800 cycles, past 1,000, output | 99%, none, bit for bit | 300 of 300 within 800 (99th percentile 334, maximum 456), none past 1,000, 300 of 300 equal | `make test-bp-full` (`test_case1_with_bp`) |
| BP iteration, 1,600-qubit code, both lanes | 60 cycles | 60 cycles in both lanes (49 beats, 8 of drain, 3 of overhead) | `make test-bp-full` (`test_iteration_length_hgp32`) |
| Use case 2 (400-qubit code, 533-cycle period, output stalls) | no overrun, frame equal | 200 rounds at 533 cycles, no overrun, frame equal to the model | `make test` (`test_case2_streaming`) |
| Use case 4, RTL against the bit-accurate model (400-qubit code, 2%) | bit for bit | 2,000 of 2,000 patterns; 100 in CI | `make test-case4-full`, `make test` (`test_case4_bp_matches_model`) |
| Use case 4, bit-accurate BP+SSF failures against floating-point BP+SSF | at most 1.1 times | X lane 237 against 221 (1.07), Z lane 231 against 219 (1.05) | `make model-figures` |
| Use case 5, smaller code after a larger one (lean build) | no stale entry or frame bit | 50 rounds of the 400-qubit code after the 1,600-qubit code equal to a fresh model, zero round answered in 8 cycles | `make test` (`test_case5_reload`) |
| BP convergence within 8 iterations, use case 1 noise (model) | none stated | 599 of 600 lane rounds; projected 99th percentile of use case 1 with BP 220 cycles | `make model-figures` |
| Zero syndrome, last syndrome beat to Z status beat | 40 cycles | 8 cycles | `make test` (`test_zero_syndrome_latency`) |
| Full build (BP, four engines), slow corner, 1.876 ns | no negative slack | -135 ps (estimate), 1,963,641 cells | `make synth` |
| BP pre-decoder alone (2,048 qubits), slow corner | no negative slack | +24 ps (estimate), 458,043 cells | `make synth-units` |
| Mutant table (40 one-line faults, deliberate test bugs on copies of the RTL) | every row killed, or proved equivalent, at most two waived | 29 killed, 2 proved equivalent (M21, M24), M35 undecided, M33 (waived) reported as not building, 7 rows not reached within the 2,700-second budget of that run | `make mutants-ci` |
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
| The full build misses 533 MHz at the slow corner by 135 ps (synthesis estimate, `make synth`) | The collector's dispatch path from the queue head pointer through the window mux, the bank compares and the engine pick to `request_valid_reg` is too long. The dispatch window must be held in registers. BP alone meets the clock, and the full build met it by 4 ps before the collector landed |
| Readout decoder not built | A final-readout frame is answered as a framing error. Use case 3 is not run, and SPEC-PLAN-2 and SPEC-PLAN-3 are not applied |
| Layout build not offered; layout (make pnr), netlist equivalence and gate-level simulation not run | The layout build needs the readout decoder. Synthesis figures above are estimates before layout |
| The proof of the three invariants is bounded to 30 cycles and not in CI | The harness now loads the check-to-generator table as well, so 30 cycles no longer reach a commit and the rescoring after it, and invariants 2 and 3 are not exercised by the proof. A depth of about 60 is needed; a run at 70 gave no answer in 30 minutes |
| Line and branch coverage not measured for this release, not gated | The last figure, 76.2% before the collector and BP, is out of date. No exclusions or functional cover points are written |
| Full-size BP tests outside CI | Use case 1 with BP, the BP iteration length and use case 4 on all 2,000 patterns need the full BP build or take over 20 minutes, so they run by `make test-bp-full` and `make test-case4-full` |
| Files past the split guideline | `bol_table_loader.v` (1,028 lines), `bol_host_regs.v`, `bol_bp_proc.v` and `bol_collector.v` pass about 600 lines of logic and should be split |
| BP size | BP takes about 458,000 cells per lane, so the full build is about 1.96 million cells against the plan's 0.9 million; 31% of BP is the check processors' state arrays |
| BP_PRIOR reset of 16 | It was chosen on the same seeded patterns that give the use case 1 and 4 figures, so those figures do not confirm it independently. At 32, both BP targets are missed in the model |
| Schedules of codes that are not hypergraph products | The schedule compiler stops its search for them on a time limit, so their schedule length can depend on machine load |
| Selector masks held in flops, not in a RAM | Up to four engine results write them in one cycle. This costs about 8 kbit of flops per lane at full size |
| Host register testbench has no cycle watchdog | Two mutants hang its tests instead of failing them |
| The mutant table does not pass and is not in CI | In the last run on this tree, M35 (BP processor) was undecided because its BP unit test ran into the wall-clock time-out instead of a cycle watchdog, M33 (waived) was reported as not building, and M36 to M42 were not reached within the budget. The run took 2,733 s on an eight-core machine under load, so the budget in `make mutants-ci` is now 5,400 s. M33 and M39 are waived (`dv/mutants/waivers.tsv`) |
