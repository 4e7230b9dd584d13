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

## Release 1.0 and the current RTL

Release 1.0 had every feature above in all three builds. Since then the
table write buses are registered again in each lane and in each RAM group,
so a table write lands two cycles later; the hash set's grant selects from
forward hits registered a cycle ahead; the grant pushes its new generators
straight into the dispatch queue or a free half of the dispatch window,
which takes two cycles off every epoch; each BP check processor holds check
states sized to the build's generators (16 in the layout build, 64 at full
size); each lane's `idle` flag comes from a register loaded with the next
cycle's clean state, which a bound assertion checks in every cycle of every
test and in the lane proof by parts, so rounds start in the same cycle as
before; and the syndrome ingest takes the layout of the words after a
frame's first from registers alone. The features are unchanged, and no
data corruption or hang is known.

On the current RTL, CI's six targets were run in clean clones on two and on
six cores, and these were run outside CI: `make synth` twice, `make synth-cells`,
`make test-case1-check`, `make test-bp-full`, `make test-case4-full`,
`make test-case3-full`, `make test-readout-196`, `make model-figures`, the
steps of `make pnr` (the lane block and the top) and of `make eq` (both
proved equal), `make gate-sim` and `make gate-sim-four-state`.
Of `make formal-full`, the tasks that read the changed files (the lane's)
were run again on the current RTL and passed. `make synth-units`, the rest
of `make formal-full` (every task passed but the four-generator collector
proof, which was stopped unfinished), `make mutants-prove` for M21, M24
and M39 (whose proofs read none of the files changed since) were run
before the last two changes above, which touch none of the
units that `make synth-units` synthesizes but the BP pre-decoder, where the
table check only gained an output. `make pnr-unit` was not run on the current RTL, so its unit
figures are those of release 1.0 (the code tables, collector, BP units,
readout lane and table loader have changed since their unit layouts).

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
make test             # model, unit and top-level tests with coverage, suites side by side
make elab             # elaboration check of the three builds: no latch, loop, undriven or multiply driven net
make coverage         # line and branch coverage of make test's runs, gated at 90%, and the cover points
make formal           # the formal proofs and covers that finish in a few minutes
make mutants-ci       # the mutant table on copies of the RTL, one mutant per core within 30 minutes
make ci               # the six targets above in the order CI runs them
make synth            # full build synthesized at the slow corner (not in CI)
make synth-cells      # full build with its module borders kept, for the cells by unit (not in CI)
make synth-units      # scoring engine, selector, BP and readout alone (not in CI)
make test-bp-full     # use case 1 with BP and the BP iteration length at full size (not in CI)
make test-case1-check # use case 1 on its check seed set (not in CI)
make test-case4-full  # use case 4 on all 2,000 patterns (not in CI)
make test-case3-full  # use case 3 with 50 shots on the 1,600-qubit code (not in CI)
make test-readout-196 # readout of the 196-operator code on the full BP build (not in CI)
make model-figures    # the model's BP figures (not in CI)
make mutants-prove    # equivalence proofs of the mutant rows that have one (not in CI)
make formal-full      # every formal task, the lane proof and covers included (not in CI)
make pnr              # layout of one lane as a hard block and of the top with two of them, then make pnr-check (not in CI)
make pnr-check        # figures of the lane block and the top, fails on a miss (not in CI)
make eq               # equivalence of the routed lane, and of the routed top with the lanes as black boxes, and their RTL (not in CI)
make pnr-unit         # layout of the layout build unit by unit, then make pnr-unit-check (not in CI)
make pnr-unit-check   # figures of the units already laid out, fails on a miss (not in CI)
make eq-unit          # equivalence of each routed unit and its RTL (not in CI)
make gate-sim         # synthesized layout build: reset from unknown state, three decoded rounds of the 400-qubit and the 13-qubit code (not in CI)
make gate-sim-four-state # the 13-qubit rounds in four states on the netlist of make gate-sim, 16 minutes on the current netlist (not in CI)
```

CI runs `bash .ci/run` in a fresh clone. It installs ccache from Debian and
cocotb 2.1, pytest, NumPy and galois 0.4.11 from PyPI, then runs
`make lint test elab coverage formal mutants-ci` one target at a time and
prints the time of each. `make test` runs the cocotb tests on Verilator
with the bound assertion checkers, and a short top-level set on the team
simulator. It ends with `tests: N passed, M failed`, and counts the known
failures below apart. The unit benches and the test-size and layout models
of `make test` are instrumented for coverage, so `make coverage` only merges
and gates the data of that run, and prints where the annotated sources and
the list of unreached lines are.
The runners size their parallel jobs from the cores the process may use, so
`taskset -c 0,1 bash .ci/run` runs CI on two cores.
`doc/verification_plan.rst` says how to run single tests, coverage and the
mutant table. The commands of the team's synthesis, simulation and
equivalence tools are in `tools/`, and `tools/README.rst` says which tool
runs each step.

The top-level tests run on four Verilator models, three of them in CI. Each
test module names the model of each of its tests.

| Model | Size | In CI (`make test`) | Outside CI |
|---|---|---|---|
| `test` | 512 qubits, 256 generators, two engines, no BP or readout | the corner, port, reset and host-edge tests, use case 2, a hash-set fill after a commit, the readout frame on a lean build | |
| `bp` | as `test`, with BP and readout (the layout build) | the BP tests, use case 4 at 100 patterns, the BP wiring smoke, the readout tests, use case 3 at two shots on the 400-qubit code | `make test-case4-full` (2,000 patterns) |
| `full` | 2,048 qubits, 1,024 generators, four engines, no BP or readout | use case 1 (300 rounds), use case 5, the hash-set burst | |
| `full_bp` | as `full`, with BP and readout | none | `make test-bp-full` (use case 1 with BP, BP iteration length), `make test-case3-full` (1,600-qubit code, 50 shots), `make test-readout-196` |

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Use case 1, lean build (1,600-qubit code, 0.5%, 300 rounds, tuning seed set): rounds within 800 cycles | 99% | 300 of 300 (100%), 99th percentile 739 cycles, mean 533.3 | `make test` (`test_case1_latency`) |
| Use case 1, lean build, check seed set (error seed 83117, which took no part in any design choice) | 99% within 800, none past 1,000, bit for bit | 299 of 300 (99.7%) within 800, 99th percentile 723, maximum 820, mean 525.1, none past 1,000, 300 of 300 equal | `make test-case1-check` |
| Use case 1, lean build: rounds past 1,000 cycles, output equal to the model | none, bit for bit | none past 1,000 (maximum 776), 300 of 300 equal | `make test` |
| Use case 1, lean build: epoch after a commit, commit start to commit start | about 30 cycles | tuning set: mean 30.0 (X) and 31.6 (Z), maximum 46, none of 4,737 epochs after a commit fell back to a sweep, first epoch mean 218.4 (X) and 230.5 (Z), maximum 256; check set: mean 30.0 (X) and 31.8 (Z), maximum 47, none of 4,550 fell back, first epoch mean 220.6 (X) and 234.0 (Z), maximum 256 | `make test` and `make test-case1-check` (`test_case1_latency` log) |
| Use case 1 with BP, full build: rounds within 800 cycles, past 1,000, output | 99%, none, bit for bit | 300 of 300 within 800 (99th percentile 334, maximum 456), none past 1,000, 300 of 300 equal | `make test-bp-full` (`test_case1_with_bp`) |
| BP iteration, 1,600-qubit code, both lanes | 60 cycles | 60 cycles in both lanes (49 beats, 8 of drain, 3 of overhead), three rounds | `make test-bp-full` (`test_iteration_length_hgp32`) |
| Use case 2 (400-qubit code, 533-cycle period, output stalls) | no overrun, frame equal | 200 rounds at 533 cycles, no overrun, frame equal to the model | `make test` (`test_case2_streaming`) |
| Use case 3, full BP build (1,600-qubit code, 0.5%, shots of four rounds, readouts of a random stabilizer plus the error) | parities equal to the model on every run, residuals checked with galois | 50 shots: no logical failure and no nonzero residual syndrome in either lane, the parities of all 50 readouts equal to the model's, 250 rounds and 50 readouts with no mismatch, 385 cycles on average and 432 at most from the readout's last beat to its last parity beat | `make test-case3-full` |
| Use case 3, bp build (400-qubit code, 0.5%, shots of four rounds, readouts of a random stabilizer plus the error) | parities equal to the model on every run, residuals checked with galois | two shots: no logical failure in either lane, the parities of both readouts equal to the model's, 196 cycles on average and 197 at most from the readout's last beat to its last parity beat | `make test` (`test_case3_logical_outcomes`) |
| Readout of the 1,666-qubit product of a (3,5)-regular code, 196 operators per lane | every parity beat returned | 4 parity beats per lane in each of two readouts (one realistic, one of random data), 5 rounds and 2 readouts equal to the model | `make test-readout-196` |
| Readout walk, last readout beat taken to the decode start | `n/8` cycles | `ceil(n/8) + 4` whatever the data (204 cycles on the 1,600-qubit code) | `make test` (`test_readout` tests, scoreboard) |
| Rounds at the 533-cycle period after a readout and the stated gap (layout build, READOUT_LIMIT 1,200) | no overrun, no deadline stop | no overrun and no deadline stop, output equal to the model | `make test` (`test_rounds_after_readout_gap`) |
| Rounds at the 533-cycle period after a readout and the stated gap of 8,017 cycles (layout build, READOUT_LIMIT at its reset value of 8,000) | no overrun, no deadline stop | no overrun and no deadline stop in 24 rounds after two readouts, output equal to the model | `make test` (`test_rounds_after_readout_gap_at_reset_limit`) |
| Use case 4, RTL against the bit-accurate model (400-qubit code, 2%) | bit for bit | 2,000 of 2,000 patterns equal, no deadline stop, 3,443 lanes converged in BP before the iteration limit; 100 patterns in CI | `make test-case4-full`, `make test` (`test_case4_bp_matches_model`) |
| Use case 4, bit-accurate BP+SSF failures against floating-point BP+SSF | at most 1.1 times | tuning seeds (400): X lane 237 against 221 (1.07), Z lane 231 against 219 (1.05); check seeds (4001), which took no part in choosing BP_PRIOR: X lane 253 against 243 (1.04), Z lane 204 against 198 (1.03) | `make model-figures` |
| Use case 5, smaller code after a larger one (lean build) | no stale entry or frame bit | 50 rounds of the 400-qubit code after the 1,600-qubit code equal to a fresh model, zero round answered in 8 cycles | `make test` (`test_case5_reload`) |
| BP convergence within 8 iterations, use case 1 noise (model) | none stated | tuning seed (1600): 599 of 600 lane rounds; check seed (16001): 600 of 600; projected 99th percentile of use case 1 with BP 220 cycles for both | `make model-figures` |
| Decode at the build limits, lean build (2,048 qubits, 1,024 generators per type, every generator of weight 8 with 16 adjacent checks) | bit for bit | 4 rounds at 0.5% and a probe, equal to the model, all CONVERGED or ZERO | `make test` (`test_decode_at_build_limits`) |
| Zero syndrome, last syndrome beat to Z status beat | 40 cycles | 8 cycles | `make test` (`test_zero_syndrome_latency`) |
| Full build (BP, readout, four engines), slow corner, 1.876 ns | no negative slack | two runs of the current RTL (three and four threads), identical: the timing of the whole netlist with ideal clocks and wires by fan-out lists no endpoint with negative slack, and the synthesis estimate meets the clock with 0 ps to spare; 2,466,685 cells, 366,160 registers, 492,385.5 um2. Before the syndrome ingest's change (see Release 1.0 and the current RTL) the same target listed 139 endpoints, 130 of them from the ingest's layout bit at -135.7 ps and 9 in the Z lane's collector at up to -30.3 ps, in two identical runs on four and six threads | `make synth` |
| Layout build (512 qubits, 256 generators, two engines, BP and readout), cells after synthesis | none stated | one lane 484,914 cells and the top with the two lanes as black boxes 368,265, so 1,338,093 in all, against 1,573,976 for release 1.0, whose BP check processors held 64 check states | `make pnr` (its synthesis steps) |
| Scoring engine alone (1,024 generators), slow corner | no negative slack | +122 ps (estimate), 40,770 cells, no endpoint with negative slack in the whole-netlist timing | `make synth-units` |
| Selector alone (1,024 generators, four engines), slow corner | no negative slack | +100 ps (estimate), 135,942 cells, no endpoint with negative slack in the whole-netlist timing | `make synth-units` |
| BP pre-decoder alone (2,048 qubits), slow corner | no negative slack | +38 ps (estimate), 488,536 cells, no endpoint with negative slack in the whole-netlist timing | `make synth-units` |
| Readout decoder alone (2,048 qubits, 256 operators), slow corner | no negative slack | +64 ps (estimate), 349,771 cells; the whole-netlist timing of this unit alone lists 35 endpoints with negative slack, worst -64.8 ps (see Known issues) | `make synth-units` |
| Mutant table (42 one-line faults, deliberate test bugs on copies of the RTL) | every row killed, or proved equivalent, at most two waived | 38 killed, 3 proved equivalent (M21, M24, M39, proofs rerun on the RTL before the last two changes, whose files they do not read), 1 waived (M46), none survived or undecided; 244 s on six cores | `make mutants-ci` |
| Synthesized layout build (the lane's netlist, 484,914 cells, for both lanes and the top's, 368,265, as `make pnr` synthesizes them), reset from unknown state in the simulator with the kit's cell models, four states | every control output known after reset | the 11 valid, ready and `irq` outputs known at the end of 16 reset cycles and in each of the 8 cycles after it (only `irq` is unknown before the first edge), 23 s of simulation | `make gate-sim` (`test_reset_from_x`) |
| Synthesized layout build, three decoded rounds with BP of the 400-qubit code hgp16, compiled two-state model of the netlists with the kit's cell models, every flop drawn at random before reset | bit for bit with the model | 3 rounds checked, 0 mismatches, in 24,324 cycles (the code load took 20,933 of them, as in RTL simulation), 43 s of simulation at 565 cycles per second, after a model build of 42 s with a peak of 8.9 GB | `make gate-sim` (`test_gate_rounds`, hgp16) |
| Synthesized layout build, three decoded rounds with BP of the 13-qubit code surface3, compiled two-state model | bit for bit with the model | 3 rounds checked, 0 mismatches, in 2,781 cycles (2,581 of them to the end of the code load), 4 s of simulation | `make gate-sim` (`test_gate_rounds`, surface3) |
| Synthesized layout build, three decoded rounds of surface3, four states | bit for bit with the model | 3 rounds checked, 0 mismatches, in 2,780 cycles, 948 s of simulation at 2.9 cycles per second, 968 s in all with a peak of about 8.4 GB | `make gate-sim-four-state` |
| CI time, `.ci/run` in a clean clone with an empty HOME | 90 minutes on two cores, about 30 on eight | 2,063 s (34 minutes) on two cores (`taskset -c 0,1`) and 984 s (16 minutes) on six, with other work of the team on the machine, every target passed; targets in the verification plan, Measured CI time | `.ci/run` |
| Line and branch coverage of the shipped RTL over the CI tests, unit benches and top level | 90% of lines and of branches, every cover point hit | 2,028 of 2,070 lines (98.0%) and 1,006 of 1,016 branches (99.0%), with the exclusions and their reasons in `dv/cover/exclusions.tsv`; 36 of 36 cover points hit, `cp_bp_off_by_register` in the BP unit testbench only; the full-size models are not instrumented | `make coverage` (after `make test`) |
| Formal proofs in CI (`make formal`, 14 tasks) | proved, depth stated, every cover reached | SPEC-INV-1 on the tracker, the readout toggle queue and the hash set (no generator twice, no bucket past four, forwarded rows) proved without a bound; collector exactly once bounded to 13 cycles at two generators, with its first dispatching epoch (step 10) and first sweep fallback (step 12) inside the bound; output order bounded to 12 cycles; a commit toggles exactly its subset's frame bits and covered checks, with the tracker, proved without a bound; the selector names the best entry since the last clear, bounded to 8 cycles; every cover reached within its proof's depth; the lane's invariants by parts (below) | `make formal` |
| Scoring engine's best subset, rank and gain for any weight-4 adjacency entry (16 checks) | proved, depth stated | proved without a bound (k-induction, depth 8), 637 s; the selector on two generators bounded to 10 cycles, 110 s | `make formal-full` |
| Lane invariants and progress by parts (one six-qubit CSS code with weight-4 generators, one engine; the scoring engine, selector and hash set replaced by stand-ins that keep the rules of their own proofs) | proved, depth stated | no assertion fails to 80 cycles in one round from reset with one fill or held-back lane of the hash set (102 s) or with one stretch of short output room (578 s), and to 27 cycles with every input free (51 s), the lane's registered `idle` flag equal to its clean state among the assertions; the covers reach a deadline stop (step 6), a sweep fallback (12), the first selection (22), the first commit (31), the second commit (56) and the selection after it (70) in 348 s; with the real engine and selector a guided round reaches the commits at steps 32 and 56 and the selection after the second at 70 (244 s) | `make formal` (`parts_prove`, `parts_free_prove`), `make formal-full` |

The clock result of the full build is the timing of the whole netlist
with ideal clocks and wires by fan-out, which `make synth` runs after
synthesis and which is stricter than the synthesis tool's own estimate of
the layout. It lists every endpoint with negative slack, grouped by unit
and register, and on the current RTL it lists none. The rows of the units
alone give the estimate.

## Layout

`make pnr` lays out the layout build in two levels under the stock
OpenROAD-flow-scripts, from one `syn/layout/config.mk` and
`syn/bol_top.sdc`, at 1.876 ns with the slow (WC) and fast (BC) ASAP7
corners. First one lane (`bol_lane` with the layout build's parameters) is
synthesized and laid out as a hard block, up to the flow's abstract: a LEF
view and one timing model per corner. Then `bol_top` is synthesized with
the Makefile's `PARAMS_layout` and its two lanes as black boxes, and laid
out with two instances of the lane block, which it reads through
`ADDITIONAL_LEFS`, the per-corner library lists and `ADDITIONAL_GDS`. The
top's run therefore times every port between the lanes and the shared
units on the top's own clock tree. `make pnr-check` reads both layouts, and
`make eq` checks the routed lane against its RTL and the routed top, with
the lanes as black boxes, against its RTL. `tools/README.rst` names the
tools.

Synthesis writes a black box that has parameters under a name made from
their values (`bol_lane__0a91623d72d2fd6d` for the layout build), because
the router refuses a box instance that carries a parameter list. `make pnr`
reads that name from an elaboration of the top and gives it to the lane's
netlist, so the top's instances find the block's views.

The SDC times every data port from the clock, with a maximum delay of
500 ps and a minimum of 50 ps on each input and each output. The reset
input fans out to every flop and is not buffered until placement, so the
SDC leaves it untimed. Just before clock tree synthesis,
`syn/layout/port_timing.tcl` counts every port delay, reset included, from
the clock's arrival at one of the laid-out module's own flops (the first by
name), from which point every later repair and report times them. A unit's
or the lane's ports face flops of the rest of the block on the same clock
tree. The whole block's ports face flops of the chip around it, which the
chip's clock tree is taken to reach when it reaches this block's own flops,
as the block's timing model gives its insertion delay; counted from the
clock port instead, the top's first layout left none of the period to a
registered output, because its tree reaches its flops about 1.5 ns after the
port. The top's run times the ports between the lanes and the shared units
on the real clock tree, so the lane's own port delays are a budget there,
and the top's figures below say how far they held.

The lane's RAM macros (154 per lane) come from the PDK's fakeram set
through `ADDITIONAL_LEFS` and `ADDITIONAL_LIBS`, and the flow's macro placer
places them with a 5 um halo in the lane (2 um in the units). The top uses
the platform's power grid for a design with blocks, whose M6 stripes cross
each lane and drop onto the lane's M5 stripes. The lane's grid
(`syn/layout/lane_pdn.tcl`) is the platform's block grid (M1 and M2 rails,
an M4 and M5 ring, M5 stripes that are its supply pins) with the RAM
macros' M4 rails tied to the M5 stripes, as the platform's default grid
ties them. The lane therefore routes no higher than M5, and is placed at
35% utilization and 0.45 placement density to make up for the two layers
it gives up. The top's die is 1,290 by 760 um, and
`syn/layout/top_macros.tcl` places the two lane blocks in its top corners,
the X lane at the left and the Z lane at the right, so that the channel of
about 210 um between them and the band of about 215 um below them hold the
top's own cells at 0.50 placement density. The script counts the lane
view's signal pins on each edge and turns each block so that its busier
horizontal pin edge faces the band and its busier vertical pin edge faces
the channel, because the lane's own pin placement chooses its edges anew
for each netlist.
`syn/layout/pnr_report.py` reads the flow's reports and fails a layout on
any negative setup or hold slack at either corner, an unrouted net, a
router DRC violation, or a missing or unparsed report.

### Lane block and top

The figures below were taken on the current RTL by running the steps of
`make pnr` as their own make targets, on a machine with six cores that ran
other work beside them (three threads for the lane, four for the top): the
lane box name, the lane's synthesis and layout to its abstract, then the
top's synthesis and layout. `make pnr-check` printed both rows, and the two
checks of `make eq` the last column.

| Block | Cells | Area (um2) | Setup WNS/TNS, WC | Hold WNS/TNS, WC | Setup WNS/TNS, BC | Hold WNS/TNS, BC | DRC, unrouted nets | Equivalence |
|---|---|---|---|---|---|---|---|---|
| `bol_lane` (MAX_QUBITS 512, MAX_GENS 256, NUM_ENGINES 2, HAS_BP 1, HAS_READOUT 1, 154 RAM macros), as `bol_lane__0a91623d72d2fd6d` | 628,504 | 111,863.8 | +232.1 / 0 ps | +15.0 / 0 ps | +575.6 / 0 ps | +10.9 / 0 ps | 0, 0 | equivalent |
| `bol_top` (`PARAMS_layout`, two lane blocks) | 560,372 | 644,468.1 | -352.5 / -1,778.2 ps | +52.8 / 0 ps | +439.9 / 0 ps | +10.6 / 0 ps | 0, 0 | equivalent, lanes as black boxes |

Cells and area count every placed cell but taps and fillers, after repair
and clock tree synthesis, and include the RAM macros (and, at the top, the
two lane blocks as two cells). The top misses setup at the slow corner on
41 endpoints, all on paths into or out of the lane blocks (see below), and
so fails `make pnr-check`.

The lane synthesizes to 484,914 cells (97,500.6 um2, 83,349 registers, 154
RAM macros) and is laid out on a die of 536 um square. Its first layout of
this netlist, with the units' 2 um macro halo, stopped in global routing:
the macro placer had put two of the column-to-generator RAM macros side by
side at the die's top edge, and 1,815 nets had to cross an edge of 1,377
tracks there. With the 5 um halo that `syn/layout/config.mk` now gives the
lane, it routed. Its clock tree reaches its flops and macros between 472
and 774 ps at the slow corner (its timing model). The lane's layout took
these steps:

| Step | Wall time | Peak memory |
|---|---|---|
| Synthesis (three threads) | 1 min 11 s | not recorded |
| Floorplan, macro placement, taps and power grid | 1 min 10 s | 2.2 GB |
| Placement | 2 min 41 s | 4.0 GB |
| Clock tree and its repair | 2 min 11 s | 5.0 GB |
| Global routing and its repair | 1 min 21 s | 5.5 GB |
| Detailed routing | 1 min 52 s | 7.4 GB |
| Fill, GDS merge and final report | 2 min 1 s | 5.3 GB |
| Abstract and timing models | 1 min 9 s | 4.7 GB |
| Layout steps in all | 12 min | 7.4 GB |

`make eq`'s check of the lane (`make tool-eq PNR_UNIT=bol_lane`, two
threads, beside the top's layout) proved the routed lane equal to its RTL,
with the 154 RAM macros compared at their pins, over 10,723 compare points
in 4 min 3 s with a peak of 10.2 GB. Earlier attempts on a busier machine
had been stopped at 9.5 GB.

The top synthesizes to 368,265 cells (52,517.5 um2, 83,932 registers) with
the two lanes as boxes. The lane's view has 2,298 of its signal pins on its
top edge, 219 on its right, 16 on its bottom and 9 on its left, where the
view of the previous lane netlist had them on its right and bottom edges.
A first layout of the top, on the RTL before the syndrome ingest's change,
placed the blocks for right and bottom pin edges, so that most of their
pins faced the die's top edge; global routing there left 233,816 tracks of
overflow on 85,687 gcell edges and was stopped. `syn/layout/top_macros.tcl`
now reads the pin edges from the view, and turns the X lane MX and the
Z lane R180, so that the pins face the band and the channel.

On the current RTL, clock tree synthesis built a tree of 3,113 buffers to
83,934 sinks, the two lane blocks' clock pins among them, with latencies
from 921.6 to 1,641.4 ps (skew 719.8 ps) and slews of up to 1,079.5 ps at a
register. The port delays count from the clock at
`g_readout.u_readout.beats_reg[0]`, which the tree reaches at 1,569 ps. The
tree reaches the Z lane's clock pin at 596 ps, so with the lane's own tree
the Z lane's flops are clocked at about 1,070 to 1,370 ps, before most of
the top's flops. The repair after the tree left a worst setup slack of
-238.8 ps on 18 endpoints, worst on the Z lane's `round_params` from the
readout decoder's state, and put in 86,407 hold buffers, the most it may:
with the 20 ps margin 82,539 endpoints were short of it, against a worst
hold slack of -175.1 ps before the repair, on the X lane's table write
data, and -33.1 ps remained. Global routing and its repair put in 79,922
more hold buffers, which met the margin, and left -453.1 ps on 54
endpoints, worst on the reset into the Z lane. The detailed router
finished with no DRC violation and no unrouted net.

At the slow corner the final report lists 41 endpoints with negative setup
slack:

- the reset into the Z lane (-352.5 ps) and into the X lane (-272.1 ps):
  the port's 500 ps counted from the reference flop's clock, then about
  451 ps of the top's reset buffering, against the lane pin's setup of
  305 ps behind a clock pin reached at 596 ps;
- 18 inputs of the Z lane and one of the X lane from the host registers,
  the round fields, the table loader and the readout decoder (`bp_beats`,
  `num_checks`, `round_params`, `round_kind`, `frame_clear`, `chk_start`,
  `walk_rd_en`, `round_elapsed`), worst -157.5 ps on the Z lane's
  `bp_beats[0]` and -40.9 ps on the X lane's `round_params[11]`;
- 20 registers of the readout decoder fed by the lanes (`bits_reg`,
  `residual_reg`, 18 of them in its Z lane datapath), worst -34.5 ps.

The first routed layout of the top with the blocks turned, on the RTL
before the syndrome ingest's change (the same lane netlist, a top netlist
of 367,485 cells), missed by less, with the same kinds of path: -211.5 ps
(total -1,432.6 ps) on 36 endpoints at the slow corner, the reset into the
Z lane worst, hold +29.1 ps, and at the fast corner setup +459.0 ps and
hold +11.1 ps, with no DRC violation or unrouted net. That is the best
figure of the whole block so far.

Paths across the lane border run close to the clock in both directions
(into the lanes to -157.5 ps, out of them into the readout decoder to
-34.5 ps, besides the reset), so a clock that reaches the lanes later or
earlier only trades one direction for the other. Each lane spends up to the period less
its 500 ps port budget on each side of a port, and the top's wires between
the band and the far lane, with the skew between the top's flops and the
lanes', take more than the budget leaves. Closing these paths needs one of:
the lane's ports that the top drives from across the die (round fields,
configuration, table loader controls, reset) taken from registers at the
lane's border, with the round fields and configuration latched a cycle
earlier so that no round starts later, and the same for the readout data
that leaves the lanes; a reset distributed over two cycles; or a clock tree
that keeps the top's flops and the lanes' within a small skew. None of
these is made yet (see Known issues). The worst hold path at either corner
meets the clock, and the fast corner meets setup by 439.9 ps.

The top's layout steps on the current RTL took:

| Step | Wall time | Peak memory |
|---|---|---|
| Synthesis (four threads) | under a minute | not recorded |
| Floorplan, block placement, taps and power grid | 16 s | 1.8 GB |
| Placement | 2 min 11 s | 3.9 GB |
| Clock tree and its repair | 2 min 39 s | 5.8 GB |
| Global routing and its repair | 2 min 5 s | 7.9 GB |
| Detailed routing | 1 min 26 s | 6.7 GB |
| Fill, GDS merge with the lanes' GDS, and final report | 3 min 14 s | 6.0 GB |
| Layout steps in all | 12 min | 7.9 GB |

`make eq`'s check of the top (`make tool-eq PNR_UNIT=bol_top`, two
threads) proved the routed top equal to its RTL, with the two lanes as
black boxes compared at their pins, over 1,937 compare points in 2 min 7 s
with a peak of 6.5 GB. With the lane's own check, the whole routed block is
proved equal to its RTL in two parts.

The previous layout of the top, on the RTL before the lanes' idle flags
came from registers and with the top's port delays counted from the clock
port, missed setup by 1,282.8 ps at the slow corner and 163.6 ps at the
fast one, and hold by 26.7 and 18.4 ps. Its worst paths ran from the lane
blocks to the host port's `s_axil_awready` output, counted from the clock
port while the tree clocked the top's flops about 1.5 ns after it, and
through the top's round start from one
lane's `idle` output to the other lane's `round_start` input, which held
logic of both lanes and of the top in one cycle. Each lane's `idle` now
leaves it from a register loaded with the next cycle's clean state, which a
bound assertion (`a_idle_is_clean`) checks equals that state in every
cycle, so rounds start in the same cycle as before; the round start path
now meets the clock at both lanes, by 53.9 ps at the Z lane and 49.4 ps at
the X lane.

### Flat trial

Before the two-level layout, the whole layout build of release 1.0, whose
BP check processors still held 64 check states, was synthesized flat to
1,573,976 cells (281,827 um2, 314,979 registers, 308 RAM macros) and run up
to global placement on a die of 848 um square
(`make tool-pnr-flow PNR_UNIT=bol_top PNR_GOAL=3_3_place_gp` on the flat
netlist, three threads). Floorplan to global placement took 23 min 32 s,
global placement alone 18 min 22 s, and the peak memory of a step was
11.3 GB. The detailed router was expected to need 17 to 22 GB at that size,
and an equivalence check of that netlist against the RTL passed 12 GB after
three minutes of search and was stopped. The timing estimate after global
placement, before any repair, showed a worst setup slack of -444 ps (total
-34.1 ns) with ideal clocks, on the BP seed unit's choice of its next
placement-table read, which depends on the entry just read in the same
cycle. The Z lane's placement-table macros sat at the die's edge and the
logic near its centre. In the routed lane block this path (from one
placement-table macro's read data to the other macro's enable) meets the
clock with 688 ps of slack at the slow corner, so it needs no change to the
RTL at this size.

In the unit runs of `make pnr-unit` the detailed router used the most memory
of any step: 1.3 GB for the collector (55,871 cells after synthesis) and
6.6 GB for the whole BP pre-decoder (394,737), against 0.7 GB and 3.1 GB in
global placement.

### Unit by unit

`make pnr-unit` lays out the units of one lane, its BP pre-decoder, the
shared host-side units and the readout decoder one by one, each synthesized
on its own with the parameters that the layout build gives it, from the
same settings and SDC, and `make pnr-unit-check` and `make eq-unit` check
them. `make pnr-unit PNR_UNIT=bol_collector` (and likewise the two checks)
takes one unit. Every port of a unit is driven or sampled by a flop of a
neighbouring unit on the same clock tree, so for these runs
`syn/layout/port_timing.tcl` counts the port delays, reset included, from
the clock's arrival at one of the unit's own flops (the first flop clock pin
by name) just before clock tree synthesis. Counted from the ideal clock
edge instead, the 50 ps minimum would ask for the whole insertion delay of
the unit's tree (about 200 ps in the collector) in hold buffers on every
input path. This holds only if the block's clock tree reaches all units
within their hold margins of each other, which the layout of the whole
block checks. Every unit is placed at 50% utilization and 0.60 placement
density, except the collector, which is placed at 35% and 0.45.

| Unit (parameters) | Cells | Area (um2) | Setup WNS/TNS, WC | Hold WNS/TNS, WC | Setup WNS/TNS, BC | Hold WNS/TNS, BC | DRC, unrouted nets | Equivalence |
|---|---|---|---|---|---|---|---|---|
| `bol_score_engine` (MAX_GENS 256) | 37,676 | 4,908.9 | +640.4 / 0 ps | +24.7 / 0 ps | +1,016.9 / 0 ps | +5.9 / 0 ps | 0, 0 | equivalent |
| `bol_collector` (MAX_GENS 256, NUM_ENGINES 2) | 64,968 | 8,081.8 | +296.8 / 0 ps | +17.2 / 0 ps | +716.6 / 0 ps | +6.4 / 0 ps | 0, 0 | equivalent |
| `bol_selector` (MAX_GENS 256, NUM_ENGINES 2) | 30,939 | 4,323.1 | +631.8 / 0 ps | +14.4 / 0 ps | +994.9 / 0 ps | +3.0 / 0 ps | 0, 0 | equivalent |
| `bol_tracker` (MAX_QUBITS 512, MAX_GENS 256) | 30,437 | 3,554.7 | +638.8 / 0 ps | +18.1 / 0 ps | +1,001.8 / 0 ps | +0.5 / 0 ps | 0, 0 | equivalent |
| `bol_commit` (MAX_QUBITS 512, MAX_GENS 256) | 2,669 | 309.6 | +1,029.4 / 0 ps | +26.1 / 0 ps | +1,197.8 / 0 ps | +1.9 / 0 ps | 0, 0 | equivalent |
| `bol_term_ctrl` (NUM_ENGINES 2, HAS_BP 1) | 1,008 | 116.1 | +560.5 / 0 ps | +24.1 / 0 ps | +703.3 / 0 ps | +1.4 / 0 ps | 0, 0 | equivalent |
| `bol_code_tables` (MAX_QUBITS 512, MAX_GENS 256, NUM_ENGINES 2, 88 RAM macros) | 23,485 | 11,661.3 | +538.2 / 0 ps | +7.8 / 0 ps | +898.4 / 0 ps | +6.2 / 0 ps | 0, 0 | equivalent |
| `bol_bp_seed` (MAX_QUBITS 512) | 2,068 | 243.4 | +458.8 / 0 ps | +23.1 / 0 ps | +658.4 / 0 ps | +2.7 / 0 ps | 0, 0 | equivalent |
| `bol_bp_check` (MAX_QUBITS 512, MAX_GENS 256) | 26,373 | 3,308.4 | +733.6 / 0 ps | +19.6 / 0 ps | +1,067.3 / 0 ps | +4.7 / 0 ps | 0, 0 | equivalent |
| `bol_bp_tables` (MAX_QUBITS 512, 66 RAM macros) | 13,656 | 25,455.5 | +516.1 / 0 ps | +12.8 / 0 ps | +914.8 / 0 ps | +4.3 / 0 ps | 0, 0 | equivalent |
| `bol_bp_proc` (MAX_GENS 256, one of 32) | 10,275 | 1,380.0 | +405.0 / 0 ps | +14.9 / 0 ps | +884.4 / 0 ps | +4.4 / 0 ps | 0, 0 | equivalent |
| `bol_bp_store` (MAX_QUBITS 512) | 118,729 | 14,834.7 | +474.6 / 0 ps | +16.1 / 0 ps | +641.0 / 0 ps | +4.1 / 0 ps | 0, 0 | equivalent |
| `bol_bp` (MAX_QUBITS 512, MAX_GENS 256, whole pre-decoder, 66 RAM macros) | 604,649 | 98,330.2 | +186.2 / 0 ps | +29.7 / 0 ps | +597.0 / 0 ps | +10.5 / 0 ps | 0, 0 | equivalent |
| `bol_host_regs` (MAX_QUBITS 512, MAX_GENS 256, NUM_ENGINES 2, HAS_BP 1, HAS_READOUT 1, MAX_LOGICALS 64) | 2,699 | 338.9 | +137.2 / 0 ps | +27.6 / 0 ps | +678.7 / 0 ps | +5.6 / 0 ps | 0, 0 | equivalent |
| `bol_table_loader` (MAX_QUBITS 512, MAX_GENS 256, HAS_BP 1, HAS_READOUT 1, MAX_LOGICALS 64) | 19,451 | 2,530.0 | +361.2 / 0 ps | +16.6 / 0 ps | +672.7 / 0 ps | +3.9 / 0 ps | 0, 0 | equivalent |
| `bol_syn_ingest` (MAX_QUBITS 512, MAX_GENS 256, HAS_READOUT 1) | 11,682 | 1,531.4 | +540.3 / 0 ps | +17.9 / 0 ps | +715.8 / 0 ps | +2.2 / 0 ps | 0, 0 | equivalent |
| `bol_cor_output` (HAS_READOUT 1) | 16,685 | 2,411.4 | +665.5 / 0 ps | +24.6 / 0 ps | +748.7 / 0 ps | +2.0 / 0 ps | 0, 0 | equivalent |
| `bol_readout_lane` (MAX_QUBITS 512, MAX_GENS 256, MAX_LOGICALS 64) | 179,756 | 24,644.0 | +290.0 / 0 ps | +17.6 / 0 ps | +821.8 / 0 ps | +2.0 / 0 ps | 0, 0 | equivalent |
| `bol_readout` (MAX_QUBITS 512, MAX_GENS 256, MAX_LOGICALS 64, both lanes) | 356,226 | 49,217.1 | +254.6 / 0 ps | +5.6 / 0 ps | +778.5 / 0 ps | +1.6 / 0 ps | 0, 0 | equivalent |

Cells and area count every placed cell but taps and fillers, after repair
and clock tree synthesis, and include the RAM macros. The figures were
measured by `make pnr-unit` (`make pnr-unit-check` prints them) and
`make eq-unit`, with the port timing of the unit runs. The code tables' clock tree reaches its flops and macros
between 202 and 435 ps, and the repairs put 6,014 hold buffers into that
unit (a quarter of its cells).

`PNR_UNITS` in the Makefile lists the units of a lane's SSF datapath, the
units of its BP pre-decoder and the whole pre-decoder, the shared host-side
units and the readout decoder. The 32 check processors of a lane share one
set of parameters, so one of them is laid out on its own and stands for all.

The BP control (`bol_bp`) instantiates the other BP units, so its own logic
(the round state machine, the iteration budget, the arbitration of the
table read ports and the result registers, about 85 flops) is laid out
together with them, as the whole pre-decoder of one lane (394,737 cells and
91,283 registers after synthesis). Its clock tree spans about 250 ps (375
to 631 ps to its 90,709 sinks). The first layout missed hold by 14.2 ps at
the slow corner and 0.2 ps at the fast one, on a schedule RAM's read into
its wrapper's hold register, which lost its slack only with the routed
parasitics, after the last repair. `syn/layout/config.mk` therefore gives
this unit alone a hold repair margin of 30 ps (`HOLD_SLACK_MARGIN`). The
repair then stopped at its buffer limit with 86,687 hold buffers, short of
the 30 ps margin on some paths but above zero on every one, and the routed
layout in the row above meets hold at both corners. Those buffers are why
the laid-out unit has 604,649 cells against 394,737 after synthesis. The
layout took 17 minutes on four threads.

The host registers and the
table loader are each laid out whole, with their parts synthesized flat into
one netlist. The readout lane holds its eight mask banks of 64 x 64 bits in
flops, which is most of its 36,152 registers, so it is larger than any other
unit. The readout decoder's control is small and drives both lanes (capture,
walk row, table clear), so the decoder is laid out whole with both lanes,
which times the control's fan-out into the lanes in the layout and not only
against a lane's port delays. Its lane datapath is therefore laid out twice,
alone as `bol_readout_lane` and inside `bol_readout`. These two take far
longer than the other units: on a shared machine with three threads the
lane's flow ran for about 30 minutes and the decoder's for about 70.

## Cells by unit

`make synth-cells` synthesizes the full build with its module borders kept,
so that the cells can be counted by unit. Logic is still optimised across
the borders. On the current RTL the run gives 2,441,396 cells, 1.0% fewer
than the flat run of `make synth`, and its estimate meets the clock by
96 ps, but its timing is not that of the flat build and is not used as a
figure of the design. RAM wrappers and FIFOs are counted in the unit that
holds them, the parts of a split unit are counted together, and each row
covers every instance in both lanes.

| Unit | Module | Instances | Cells | Flip-flops | RAM macros | Share |
|---|---|---|---|---|---|---|
| BP check processors | `bol_bp_proc*` | 64 | 616,504 | 143,442 | 0 | 25.3% |
| Scoring engines | `bol_score_engine` | 8 | 350,568 | 31,928 | 0 | 14.4% |
| Readout datapath | `bol_readout_lane` | 2 | 349,344 | 19,506 | 128 | 14.3% |
| Selector | `bol_selector` | 2 | 268,162 | 37,288 | 0 | 11.0% |
| BP posterior store | `bol_bp_store` | 2 | 253,316 | 61,186 | 0 | 10.4% |
| Frame and syndrome tracker | `bol_tracker` | 2 | 210,542 | 9,622 | 0 | 8.6% |
| Collector hash set | `bol_hash_set` | 2 | 95,132 | 8,262 | 0 | 3.9% |
| BP table commit check | `bol_bp_check` | 2 | 56,104 | 8,080 | 0 | 2.3% |
| Collector walk and dispatch | `bol_collector*` | 2 | 43,018 | 6,688 | 0 | 1.8% |
| Table loader | `bol_table_loader*` | 1 | 38,713 | 9,989 | 0 | 1.6% |
| Lane glue | `bol_lane` | 2 | 37,638 | 98 | 0 | 1.5% |
| BP control | `bol_bp` | 2 | 36,514 | 170 | 0 | 1.5% |
| Syndrome ingest | `bol_syn_ingest` | 1 | 19,468 | 8,682 | 0 | 0.8% |
| Correction output | `bol_cor_output` | 1 | 15,579 | 4,335 | 0 | 0.6% |
| Code tables | `bol_code_tables` | 2 | 14,994 | 8,914 | 192 | 0.6% |
| Top-level glue | `bol_top` | 1 | 13,044 | 1 | 0 | 0.5% |
| BP schedule and placement tables | `bol_bp_tables` | 2 | 9,470 | 5,022 | 144 | 0.4% |
| BP seed | `bol_bp_seed` | 2 | 4,796 | 724 | 0 | 0.2% |
| Commit | `bol_commit` | 2 | 2,762 | 768 | 0 | 0.1% |
| Readout control | `bol_readout` | 1 | 2,485 | 134 | 0 | 0.1% |
| Host registers | `bol_host_regs*` | 1 | 2,151 | 469 | 0 | 0.1% |
| Termination control | `bol_term_ctrl` | 2 | 1,092 | 294 | 0 | 0.0% |
| Total | | | 2,441,396 | 365,602 | 464 | 100% |

BP takes about 40% of the build. Most flip-flops of its check processors
are their 128 message RAMs of 32 by 22 bits (8 by 22 in the layout build), which the RAM wrapper keeps in
flops because they are under its 4,096-bit limit.

## Known issues

Each line gives the failing test, missed target or missing feature and the
reason. `dv/known_failures.txt` holds the failing tests, with the message
each must fail with, so that `make test` counts them apart from new failures.

| Item | Reason |
|---|---|
| Whole-block layout misses setup at the slow corner | `make pnr` lays out one lane as a hard block and then the top with two instances of it (see Layout), and `make eq` proves both equal to their RTL. The lane block is routed with no DRC violation or unrouted net and meets setup and hold at both corners. The top is routed with no DRC violation or unrouted net and meets hold at both corners and setup at the fast one, but misses setup at the slow corner by 352.5 ps (total -1,778.2 ps) on 41 endpoints on the current RTL, and by 211.5 ps (total -1,432.6 ps) on 36 endpoints in its best run, on the RTL before the syndrome ingest's change. Every failing path crosses a lane block's border: the reset into both lanes, inputs of the lanes driven from the shared units across the die, and registers of the readout decoder fed by the lanes. The lanes' flops are clocked up to about 500 ps before most of the top's, and each lane spends all but its 500 ps port budget on each side. After two layout attempts this is listed with its best figures. The fix proposed is registers at the lane's border for the ports driven from across the die, with the round fields and configuration latched a cycle earlier so that no round starts later, a reset distributed over two cycles, or a clock tree with less skew between the top's flops and the lanes'; none is made yet. The whole block's port delays are counted from the clock at one of its own flops, which takes the chip's clock tree to be balanced to the block's insertion delay |
| Full build meets the clock with no margin (`make synth`) | On the current RTL the whole-netlist timing lists no endpoint with negative slack and the synthesis estimate meets the clock with 0 ps to spare. The lanes' idle register, which touched no unit on the failing paths, had moved synthesis to a netlist whose timing listed 139 endpoints, in the syndrome ingest and in one lane's collector, until the ingest's change, so a small change anywhere in the RTL can move paths of unrelated units across the clock |
| Readout decoder alone misses the whole-netlist timing (`make synth-units`) | Synthesized alone at full size, the readout decoder meets the clock in the synthesis estimate (+64 ps), but the stricter timing of its whole netlist lists 35 endpoints with negative slack, worst -64.8 ps, from the toggle queue's current entry through the drain pick and the queue pop back into `current_qubits_reg` of `bol_readout_lane`. The full build's flat run, which is the clock figure, lists no endpoint there, and earlier unit runs of the same logic listed none either, so the path sits at the edge of what synthesis closes. It has not yet been cut in the RTL |
| Unit layouts are those of release 1.0 | `make pnr-unit` was not run on the current RTL, whose code tables, collector, BP units, readout lane and table loader have changed since their unit layouts; its rows say so. `make synth-units`, the tasks of `make formal-full` that read none of the changed files, and `make mutants-prove` were run on the RTL before the lanes' idle register and the syndrome ingest's change (see Release 1.0 and the current RTL) |
| Gate-level rounds of the 400-qubit code in two states only | The rounds tests of `make gate-sim` run on a compiled two-state model of the netlists, so an unknown value that reaches an output during a round cannot show there. The reset check and `make gate-sim-four-state`, the 13-qubit rounds, run in four states. The four-state simulator took about 2.9 cycles per second on this netlist, so the 400-qubit rounds (24,324 cycles) would take about 2.3 hours in it and were not run |
| Lane proof of SPEC-INV-2 and SPEC-INV-3 narrowed | The lane proof by parts holds the second commit and the rescore after it (80 cycles) only for one round from reset, with at most one fill or held-back lane of the hash set or one stretch of short output room, never both. With every input free it reaches 27 cycles, which hold the first selection but no commit. Either choice left free in every cycle made each step cost about twice the one before. The proof rests on the rules of the scoring engine and selector, which their own proofs show on the real units, is on one fixed code, and uses the hash-set stand-in, whose rules the unbounded hash set proof shows the real set keeps. The four-generator collector proof of `make formal-full`, now bounded to 13 cycles like the two-generator one of `make formal`, does not finish: no failure in steps 0 to 11, and step 12 was still open after 20 minutes. Every other task of `make formal-full` passed on the current RTL, but this one keeps `make formal-full` from passing |
| Readout toggle queue proof rests on an assumption | The proof that the eight-entry queue never overflows assumes that at most six toggles reach it after the last cycle in which it showed room, which is read from the lane's handling of seeds and commits and is not proved on the lane. A bound assertion checks the queue in every test |
| Full-size tests mostly outside CI | Use case 1 with BP, the BP iteration length, use case 4 on all 2,000 patterns, use case 3 on the 1,600-qubit code and the 196-operator readout run by `make test-bp-full`, `make test-case4-full`, `make test-case3-full` and `make test-readout-196`, so CI builds no full-size BP model. CI runs use case 3 with two shots on the 400-qubit code. |
| Mutant M46 waived | The fault changes only the reset value of the readout walk row, which the idle state overwrites before any walk; it is equivalent by reasoning. An eqy proof was tried and did not finish, because induction does not settle the readout state machine once the row is left unmatched. A second eqy attempt at the readout bench's small build left the partitions that hold the state machine undecided, and its PDR engine reported counterexamples that were not traced |
| `bol_top.v` and `bol_lane.v` past 600 lines | They stay whole, because about 50 and 90 of their lines are logic and the rest are ports, declarations and instances |
| Size | BP takes about 488,000 cells per lane and the readout decoder about 352,000 in all, mostly the 64-slot check decode of the walk into 1,024 checks per lane, so the full build is about 2.47 million cells against the plan's 0.9 million (see Cells by unit) |
| BP_PRIOR reset of 16 | It was chosen on the tuning seeds after a prior of 32 missed both BP targets there. A second seed set, apart from that choice, meets the use case 4 ratio at 16 as well, but no prior other than 16 and 32 was tried, so 16 is not shown to be the best value |
| Schedules of codes that are not hypergraph products | The schedule compiler stops its search for them on a time limit, so their schedule length can depend on machine load |
| Selector masks held in flops, not in a RAM | Up to four engine results write them in one cycle. This costs about 8 kbit of flops per lane at full size |
