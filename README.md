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

## Release 1.0

Release 1.0 has every feature above in all three builds, and no data
corruption or hang is known. Every figure in Measured results and Layout was
taken on the released RTL by the make target it names. The figures it
misses are in Known issues with their best values.

For the release, CI (`bash .ci/run`) ran its six targets, and these were run
outside CI: `make test-bp-full`, `make test-case4-full`, `make test-case3-full`,
`make test-readout-196`, `make model-figures`, `make synth` twice,
`make synth-cells`, `make synth-units`, the layout and the checks of every
unit in `PNR_UNITS` (`make pnr-unit`, `make pnr-unit-check` and
`make eq-unit`), `make gate-sim` and the formal proofs named in Measured results.
Not run for the release: a layout of the whole block, the rounds of the
400-qubit code on the netlist in four states, `make gate-sim-four-state` on
the current netlist, and `make formal-full` to its end, whose lane proof has
not finished.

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
make test-case4-full  # use case 4 on all 2,000 patterns (not in CI)
make test-case3-full  # use case 3 with 50 shots on the 1,600-qubit code (not in CI)
make test-readout-196 # readout of the 196-operator code on the full BP build (not in CI)
make model-figures    # the model's BP figures (not in CI)
make mutants-prove    # equivalence proofs of the mutant rows that have one (not in CI)
make formal-full      # every formal task, the lane proof and covers included (not in CI)
make pnr              # layout of the whole layout build, then make pnr-check (not in CI)
make pnr-check        # figures of the laid-out block, fails on a miss (not in CI)
make eq               # equivalence of the routed block and its RTL (not in CI)
make pnr-unit         # layout of the layout build unit by unit, then make pnr-unit-check (not in CI)
make pnr-unit-check   # figures of the units already laid out, fails on a miss (not in CI)
make eq-unit          # equivalence of each routed unit and its RTL (not in CI)
make gate-sim         # synthesized layout build: reset from unknown state, three decoded rounds of the 400-qubit and the 13-qubit code (not in CI)
make gate-sim-four-state # the 13-qubit rounds in four states on the netlist of make gate-sim, about an hour (not in CI)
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
| Full build (BP, readout, four engines), slow corner, 1.876 ns | no negative slack | two runs of the same RTL, identical: the timing of the whole netlist with ideal clocks and wires by fan-out lists no endpoint with negative slack, and the synthesis estimate meets the clock by 9 ps; 2,443,607 cells, 366,158 registers, 491,257 um2 | `make synth` |
| Scoring engine alone (1,024 generators), slow corner | no negative slack | +122 ps (estimate), 40,770 cells, no endpoint with negative slack in the whole-netlist timing | `make synth-units` |
| Selector alone (1,024 generators, four engines), slow corner | no negative slack | +100 ps (estimate), 135,942 cells, no endpoint with negative slack in the whole-netlist timing | `make synth-units` |
| BP pre-decoder alone (2,048 qubits), slow corner | no negative slack | +38 ps (estimate), 488,536 cells, no endpoint with negative slack in the whole-netlist timing | `make synth-units` |
| Readout decoder alone (2,048 qubits, 256 operators), slow corner | no negative slack | +64 ps (estimate), 349,771 cells; the whole-netlist timing of this unit alone lists 35 endpoints with negative slack, worst -64.8 ps (see Known issues) | `make synth-units` |
| Mutant table (42 one-line faults, deliberate test bugs on copies of the RTL) | every row killed, or proved equivalent, at most two waived | 38 killed, 3 proved equivalent (M21, M24, M39), 1 waived (M46), none survived or undecided; 962 s on two cores and 615 s on six | `make mutants-ci` |
| Synthesized layout build (1,573,976 cells), reset from unknown state in the simulator with the kit's cell models, four states | every control output known after reset | the 11 valid, ready and `irq` outputs known at the end of 16 reset cycles and in each of the 8 cycles after it (only `irq` is unknown before the first edge) | `make gate-sim` (`test_reset_from_x`) |
| Synthesized layout build, three decoded rounds with BP of the 400-qubit code hgp16, compiled two-state model of the netlist with the kit's cell models, every flop drawn at random before reset | bit for bit with the model | 3 rounds checked, 0 mismatches, in 24,405 cycles (20,924 of them the code load, as in RTL simulation), 257 s of simulation at 95 cycles per second, after a model build of 960 s with a peak of 12.5 GB; the whole target, synthesis included, took 53 minutes on a shared machine | `make gate-sim` (`test_gate_rounds`, hgp16) |
| Synthesized layout build, three decoded rounds with BP of the 13-qubit code surface3, compiled two-state model | bit for bit with the model | 3 rounds checked, 0 mismatches, in 2,780 cycles (2,555 of them the code load), 24 s of simulation | `make gate-sim` (`test_gate_rounds`, surface3) |
| Synthesized layout build, three decoded rounds of surface3, four states | bit for bit with the model | 3 rounds checked, 0 mismatches, in 2,779 cycles, 3,688 s of simulation at 0.75 cycles per second on a shared machine; measured when `make gate-sim` ran this test in four states, not rerun on the current netlist | `make gate-sim-four-state` |
| Line and branch coverage of the shipped RTL over the CI tests, unit benches and top level | 90% of lines and of branches, every cover point hit | 1,944 of 1,981 lines (98.1%) and 954 of 962 branches (99.2%), 7 exclusions with their reasons in `dv/cover/exclusions.tsv`; 36 of 36 cover points hit, `cp_bp_off_by_register` in the BP unit testbench only; the full-size models are not instrumented | `make coverage` (after `make test`) |
| Formal proofs in CI (`make formal`, 14 tasks) | proved, depth stated, every cover reached | SPEC-INV-1 on the tracker, the readout toggle queue and the hash set (no generator twice, no bucket past four, forwarded rows) proved without a bound; collector exactly once bounded to 13 cycles at two generators, with its first dispatching epoch (step 10) and first sweep fallback (step 12) inside the bound; output order bounded to 12 cycles; a commit toggles exactly its subset's frame bits and covered checks, with the tracker, proved without a bound; the selector names the best entry since the last clear, bounded to 8 cycles; every cover reached within its proof's depth; the lane's invariants by parts (below) | `make formal` |
| Scoring engine's best subset, rank and gain for any weight-4 adjacency entry (16 checks) | proved, depth stated | proved without a bound (k-induction, depth 8), 637 s; the selector on two generators bounded to 10 cycles, 110 s | `make formal-full` |
| Lane invariants and progress by parts (one six-qubit CSS code with weight-4 generators, one engine; the scoring engine, selector and hash set replaced by stand-ins that keep the rules of their own proofs) | proved, depth stated | no assertion fails to 80 cycles in one round from reset with one fill or held-back lane of the hash set (165 s) or with one stretch of short output room (869 s), and to 27 cycles with every input free (74 s); the covers reach a deadline stop (step 6), a sweep fallback (12), the first selection (22), the first commit (31), the second commit (56) and the selection after it (70) in 415 s; with the real engine and selector a guided round reaches the commits at steps 32 and 56 and the selection after the second at 70 (265 s) | `make formal` (`parts_prove`, `parts_free_prove`), `make formal-full` |

The clock result of the full build is the timing of the whole netlist
with ideal clocks and wires by fan-out, which `make synth` runs after
synthesis and which is stricter than the synthesis tool's own estimate of
the layout. It lists every endpoint with negative slack, grouped by unit
and register, and on the current RTL it lists none. The rows of the units
alone give the estimate.

## Layout

`make pnr` lays out the whole layout build, flat: it synthesizes `bol_top`
with the Makefile's `PARAMS_layout`, then places and routes it with the
router under the stock OpenROAD-flow-scripts from `syn/layout/config.mk` and
`syn/bol_top.sdc`, at 1.876 ns with the slow (WC) and fast (BC) ASAP7
corners. `make pnr-check` reads the result and `make eq` proves the routed
netlist equal to the RTL. `tools/README.rst` names the tools.

The SDC times every data port from the block's clock, with a maximum delay
of 500 ps and a minimum of 50 ps on each input and each output. Once the
clock tree is built, a 50 ps minimum on an input is well short of the
tree's insertion delay, so the hold repair pads each input path by the
difference. The reset input fans out to every flop and is not buffered
until placement, so the SDC leaves it untimed and
`syn/layout/reset_timing.tcl` gives it the same two delays just before
clock tree synthesis, from which point every later repair and report times
it.

The RAM macros (308 in the layout build) come from the PDK's fakeram set
through `ADDITIONAL_LEFS` and `ADDITIONAL_LIBS`, and the flow's macro placer
places them with a 2 um halo. The power grid is the platform's own. The
whole block is placed at 40% utilization and 0.50 placement density, below
the units' 50% and 0.60, because the collector's hash-set buses ran global
routing out of tracks at 50% when it was laid out alone.
`syn/layout/pnr_report.py` reads the flow's reports and fails a layout on
any negative setup or hold slack at either corner, an unrouted net, a
router DRC violation, or a missing or unparsed report.

### Whole block

The whole block has not yet been laid out to the end. On the current RTL
the layout build synthesizes to 1,573,976 cells (281,827 um2, 314,979
registers, 308 RAM macros), and one trial ran the flow of `make pnr` up to
global placement (`make tool-pnr-flow PNR_UNIT=bol_top
PNR_GOAL=3_3_place_gp`, three threads, on a shared machine).

| Step | Wall time | Peak memory |
|---|---|---|
| Synthesis (three threads) | 4 min 49 s | 5.7 GB |
| Netlist to database | 16 s | 2.3 GB |
| Floorplan, with the repair before placement | 1 min 51 s | 6.4 GB |
| Macro placement | 2 min 15 s | 5.0 GB |
| Taps and power grid | 24 s | 2.4 GB |
| Global placement without and with the pins | 18 min 22 s | 11.3 GB |
| Floorplan to global placement, in all | 23 min 32 s | 11.3 GB |

The die is 848 um square. After global placement the router's estimate put
the fullest 1% of the routing at 0.97 of its target, and the timing estimate
before any repair showed a worst setup slack of -444 ps (total -34.1 ns)
with ideal clocks. The worst path runs from a BP placement-table macro of
the Z lane, at the die's edge, to logic near the die's centre and back to
the enable of the same table's other macro. It is the BP seed unit's choice
of its next placement-table read, which depends on the entry just read in
the same cycle.

In the unit runs of `make pnr-unit` the detailed router used the most memory
of any step: 1.3 GB for the collector (55,871 cells after synthesis) and
6.6 GB for the whole BP pre-decoder (394,737), against 0.7 GB and 3.1 GB in
global placement. An equivalence check of the trial's synthesized netlist
against the RTL, run the way `make eq` runs it on a routed netlist
(`make tool-eq` with the synthesized netlist in place of the routed one),
was stopped after three minutes of search, when it had passed 12 GB.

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
the borders. On the current RTL the run gives 2,435,833 cells, 0.3% fewer
than the flat run of `make synth`, and its estimate meets the clock by
100 ps, but its timing is not that of the flat build and is not used as a
figure of the design. RAM wrappers and FIFOs are counted in the unit that
holds them, the parts of a split unit are counted together, and each row
covers every instance in both lanes.

| Unit | Module | Instances | Cells | Flip-flops | RAM macros | Share |
|---|---|---|---|---|---|---|
| BP check processors | `bol_bp_proc*` | 64 | 615,898 | 143,442 | 0 | 25.3% |
| Scoring engines | `bol_score_engine` | 8 | 350,656 | 31,928 | 0 | 14.4% |
| Readout datapath | `bol_readout_lane` | 2 | 345,386 | 19,506 | 128 | 14.2% |
| Selector | `bol_selector` | 2 | 265,984 | 37,288 | 0 | 10.9% |
| BP posterior store | `bol_bp_store` | 2 | 252,210 | 61,186 | 0 | 10.4% |
| Frame and syndrome tracker | `bol_tracker` | 2 | 212,380 | 9,622 | 0 | 8.7% |
| Collector hash set | `bol_hash_set` | 2 | 96,510 | 8,262 | 0 | 4.0% |
| BP table commit check | `bol_bp_check` | 2 | 56,200 | 8,080 | 0 | 2.3% |
| Collector walk and dispatch | `bol_collector*` | 2 | 43,246 | 6,688 | 0 | 1.8% |
| Table loader | `bol_table_loader*` | 1 | 37,757 | 9,989 | 0 | 1.6% |
| Lane glue | `bol_lane` | 2 | 37,162 | 98 | 0 | 1.5% |
| BP control | `bol_bp` | 2 | 36,672 | 170 | 0 | 1.5% |
| Syndrome ingest | `bol_syn_ingest` | 1 | 18,635 | 8,682 | 0 | 0.8% |
| Correction output | `bol_cor_output` | 1 | 15,834 | 4,335 | 0 | 0.7% |
| Code tables | `bol_code_tables` | 2 | 14,944 | 8,914 | 192 | 0.6% |
| Top-level glue | `bol_top` | 1 | 13,665 | 1 | 0 | 0.6% |
| BP schedule and placement tables | `bol_bp_tables` | 2 | 9,484 | 5,022 | 144 | 0.4% |
| BP seed | `bol_bp_seed` | 2 | 4,780 | 724 | 0 | 0.2% |
| Commit | `bol_commit` | 2 | 2,754 | 768 | 0 | 0.1% |
| Readout control | `bol_readout` | 1 | 2,476 | 134 | 0 | 0.1% |
| Host registers | `bol_host_regs*` | 1 | 2,146 | 469 | 0 | 0.1% |
| Termination control | `bol_term_ctrl` | 2 | 1,054 | 292 | 0 | 0.0% |
| Total | | | 2,435,833 | 365,600 | 464 | 100% |

BP takes about 40% of the build. Most flip-flops of its check processors
are their 128 message RAMs of 32 by 22 bits (8 by 22 in the layout build), which the RAM wrapper keeps in
flops because they are under its 4,096-bit limit.

## Known issues

Each line gives the failing test, missed target or missing feature and the
reason. `dv/known_failures.txt` holds the failing tests, with the message
each must fail with, so that `make test` counts them apart from new failures.

| Item | Reason |
|---|---|
| Whole-block layout not finished | `make pnr` lays out the whole layout build, but it has been run only to global placement on the 1,573,976-cell netlist (see Layout), so the block has no routed layout, no timing after the clock tree and no equivalence proof of a routed netlist. Laid out flat at that size, the detailed router and the equivalence check are each expected to need more than 12 GB (see Layout). The unit layouts of `make pnr-unit` count each unit's port delays from the clock at one of its own flops, which holds only if the block's clock tree reaches every unit within the hold margins, and no finished layout of the whole block checks that yet |
| Readout decoder alone misses the whole-netlist timing (`make synth-units`) | Synthesized alone at full size, the readout decoder meets the clock in the synthesis estimate (+64 ps), but the stricter timing of its whole netlist lists 35 endpoints with negative slack, worst -64.8 ps, from the toggle queue's current entry through the drain pick and the queue pop back into `current_qubits_reg` of `bol_readout_lane`. The full build's flat run, which is the clock figure, lists no endpoint there, and earlier unit runs of the same logic listed none either, so the path sits at the edge of what synthesis closes. It has not yet been cut in the RTL |
| Gate-level rounds in two states only | The rounds tests of `make gate-sim` run on a compiled two-state model of the netlist, so an unknown value that reaches an output during a round cannot show there. Only the reset check runs in four states. The four-state simulator takes about 0.75 cycles per second on this netlist, so the 400-qubit rounds (24,405 cycles) would take about 9 hours in it and were not run. `make gate-sim-four-state` runs the 13-qubit rounds in four states in about an hour and was not run on the current netlist |
| Lane proof of SPEC-INV-2 and SPEC-INV-3 narrowed | The lane proof by parts holds the second commit and the rescore after it (80 cycles) only for one round from reset, with at most one fill or held-back lane of the hash set or one stretch of short output room, never both. With every input free it reaches 27 cycles, which hold the first selection but no commit. Either choice left free in every cycle made each step cost about twice the one before. The proof rests on the rules of the scoring engine and selector, which their own proofs show on the real units, is on one fixed code, and uses the hash-set stand-in, whose rules the unbounded hash set proof shows the real set keeps. The four-generator collector proof of `make formal-full`, now bounded to 13 cycles like the two-generator one of `make formal`, does not finish: no failure in steps 0 to 11, and step 12 was still open after 20 minutes. Every other task of `make formal-full` passed on the current RTL, but this one keeps `make formal-full` from passing |
| Readout toggle queue proof rests on an assumption | The proof that the eight-entry queue never overflows assumes that at most six toggles reach it after the last cycle in which it showed room, which is read from the lane's handling of seeds and commits and is not proved on the lane. A bound assertion checks the queue in every test |
| Full-size tests mostly outside CI | Use case 1 with BP, the BP iteration length, use case 4 on all 2,000 patterns, use case 3 on the 1,600-qubit code and the 196-operator readout run by `make test-bp-full`, `make test-case4-full`, `make test-case3-full` and `make test-readout-196`, so CI builds no full-size BP model. CI runs use case 3 with two shots on the 400-qubit code. |
| CI takes 93 minutes on two cores, over its 90 | `.ci/run` of the released tree passed on two cores (`taskset -c 0,1`) in 5,553 s, with `make test` taking 4,296 s of it, against the 90 minutes asked for. On eight cores it passed in 2,199 s (37 minutes), against an aim of 30. Two rounds of cuts took the two-core run from 116 minutes to this figure. The top-level suites, most of whose time is loading codes through the host port, are the largest part left (see the verification plan, Measured CI time) |
| Mutant M46 waived | The fault changes only the reset value of the readout walk row, which the idle state overwrites before any walk; it is equivalent by reasoning. An eqy proof was tried and did not finish, because induction does not settle the readout state machine once the row is left unmatched. A second eqy attempt at the readout bench's small build left the partitions that hold the state machine undecided, and its PDR engine reported counterexamples that were not traced |
| `bol_top.v` and `bol_lane.v` past 600 lines | They stay whole, because about 50 and 90 of their lines are logic and the rest are ports, declarations and instances |
| Size | BP takes about 489,000 cells per lane and the readout decoder about 347,000 in all, mostly the 64-slot check decode of the walk into 1,024 checks per lane, so the full build is about 2.43 million cells against the plan's 0.9 million (see Cells by unit) |
| BP_PRIOR reset of 16 | It was chosen on the tuning seeds after a prior of 32 missed both BP targets there. A second seed set, apart from that choice, meets the use case 4 ratio at 16 as well, but no prior other than 16 and 32 was tried, so 16 is not shown to be the best value |
| Schedules of codes that are not hypergraph products | The schedule compiler stops its search for them on a time limit, so their schedule length can depend on machine load |
| Selector masks held in flops, not in a RAM | Up to four engine results write them in one cycle. This costs about 8 kbit of flops per lane at full size |
