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
- Lanes built to be laid out as hard blocks: every signal between a lane and
  the shared units passes one register on each side of the border, each
  lane counts its own output FIFO's free entries (credits), the deadline
  counts the border's cycles, and reset reaches each block through a
  register of its own.
- Sliding-window decoding in two layers, chosen by the WINDOW register
  (`W = 1` or 2, taking effect at the next frame clear): each lane keeps the
  syndrome of the last decoded round beside the current one, scores every
  check +1 when both layers show it unsatisfied, 0 when one does and -1 when
  neither does, and flips only candidates whose summed score is positive.
  `W = 1` is single-shot decoding bit for bit, and a final readout is always
  decoded single shot. The build parameter `HAS_WINDOW` (1 in all three
  builds) can leave the window out.
- Soft measurement reliabilities in BP, chosen per round by the SOFT
  register: a soft syndrome frame carries a 4-bit reliability class with
  every syndrome bit, a host table (LLR_SHADOW and LLR_APPLY) maps each
  class to a magnitude, and BP limits both minima of each check to its
  class's magnitude before the scaling. SSF, the window scores and every
  final readout keep the hard bits, and a round under the reset table gives
  the hard messages bit for bit. The build parameter `HAS_SOFT` (1 in the
  full and layout builds, 0 in the lean build) needs BP.

Three builds are offered, each with its own file list:

| Build | Size | Engines per lane | BP | Soft reliabilities | Readout (operators per lane) | File list |
|---|---|---|---|---|---|---|
| full | 2,048 qubits, 1,024 generators | 4 | yes | yes | yes (256) | `rtl/bol_full.f` |
| layout | 512 qubits, 256 generators (the 400-qubit code) | 2 | yes | yes | yes (64) | `rtl/bol_full.f` |
| lean | 2,048 qubits, 1,024 generators | 4 | no | no | no | `rtl/bol_lean.f` |

The Makefile's `PARAMS_full`, `PARAMS_layout` and `PARAMS_lean` give the
top-level parameters of each. `make lint` and `make elab` also check the
layout build without the window (`nowindow`) and without soft
reliabilities (`nosoft`). The testbench's `bp` configuration is the
layout build, and its `test` configuration (512 qubits, two engines, no BP
or readout) serves the short top-level tests.

## Releases

Release 1.0 had every feature above in all three builds but the lane
borders. Since then the table write buses are registered again in each lane
and in each RAM group; the hash set's grant selects from forward hits
registered a cycle ahead and pushes its new generators straight into the
dispatch queue or a free half of the dispatch window, which takes two
cycles off every epoch; each BP check processor holds check states sized to
the build's generators; each lane's `idle` flag comes from a register
loaded with the next cycle's clean state; and the syndrome ingest takes the
layout of the words after a frame's first from registers alone.

### Lane borders

The lane borders put registers between each lane and the shared units, so that the whole
block can be laid out with each lane as a hard block:

- Each lane is the block `bol_lane_border`, which registers every input and
  every output of `bol_lane` at its edge, takes its reset from a register of
  its own, and counts the free entries of its output FIFO from credits that
  the FIFO returns. The top holds `bol_lane_link` for each lane, the
  registers on its side of the border. A round reaches the lanes 2 cycles
  after the shared units start it and a beat reaches the FIFO 2 cycles after
  the lane sends it, so every round is 4 cycles longer, and the deadline
  counter and the guard count these cycles (SPEC-RND-9). The FIFOs hold 36
  beats, 4 more than before, for the credits on their way back. The blocks
  leave reset in a fixed order, the lanes in the third cycle in which
  `rst_n` is high and the shared units in the fourth, so no port takes a
  transfer before that fourth cycle.
- The readout decoder applies the frame in the cycle after the take and
  waits for its walk's rows across the border, so the lanes start the decode
  `ceil(n/8) + 11` cycles after the take, and its toggle queue holds 12
  entries. Its queue plans each entry's drain when the entry is pushed.
- The collector keeps its next walk word picked in a register, and the hash
  set takes its stage rows by a late choice per lane, which cut two paths
  that the full build's timing had put past the clock. The epochs are
  unchanged cycle for cycle.
- BP keeps at least the deadline guard in reserve, so an iteration never
  ends too late for the status beat to meet the deadline; a new border test
  found the status up to 13 cycles late with BP_RESERVE under 13, also on
  release 1.0's RTL.

### Window decoding

The latest feature is window decoding in two layers (Window decoding in
the specification):

- The WINDOW register (0x78) holds the written `W` as pending. The top loads
  it as the effective `W` at every frame clear (a load request's clear,
  FRAME_CLEAR, the end of a decoded readout) and sends it with each round
  through the lane border registers, so both lanes always decode a round at
  the same `W`. A readout is sent with `W = 1`.
- The tracker keeps, beside the live syndrome, a +1 and a -1 score bit per
  check in flops. At a round start at `W = 2` the new live syndrome is
  paired with the one the last decode left, every commit and seeded qubit
  swaps the two bits of each check it toggles, and a frame clear resets
  them. Its weight counter counts the checks of score +1, which the zero
  fast path, the stop after a flip and the checkers read.
- Each scoring engine gathers the two score bits of every adjacent check
  and masks the checks of score 0 out of each subset's change, so one count
  per subset still gives the gain. The engine keeps its six stages.
- The collector's first epoch walks the checks of score +1. BP takes the
  newer layer at either `W`, which failed fewer shots than the checks of
  score +1 in the window study, and its seed toggles both layers.

The release closes with two changes that leave every cycle as it was:

- The hash set looks up each lane in its taken and its kept rows side by
  side and picks the outcome by the lane's flag, which took the last
  failing path of the full build (14 endpoints of the Z lane's collector at
  -10.5 ps) under the clock. A Yosys induction proof showed the new set
  equal to the old one.
- A bound checker on each lane link asserts that the lane and the shared
  units only ever see the other side's value of the cycle before, in the
  lane's first cycle out of reset as well (R24).

Every earlier test runs at `W = 1` on the builds with the window, on a
model that is the single-shot model bit for bit there. No data corruption
or hang is known.

### Soft reliabilities

The current feature is soft measurement reliabilities fed into BP (Soft
measurement reliabilities in the specification). Its RTL, model and tests
are complete, and it is closed on its final RTL: the layout build with soft
reliabilities routes and meets setup and hold at both corners, both routed
blocks are equivalent to their RTL, and the netlists decode soft frames at
gate level (see Runs on the current tree). The full build meets the clock
in the whole-netlist timing of synthesis since five timing changes to the
ingest, the collector and the code tables (see Runs on the current tree).

- SOFT (0x7C) is a per-round parameter latched at a frame's first accepted
  beat. The LLR table is written as a shadow (0x80 to 0x8C) and copied
  whole into the active table (0x90 to 0x9C) by CONTROL bit 4, so a frame
  never latches a table that is half old and half new. A build without
  soft answers SOFT = 1 with SLVERR and clears FEATURES bit 3.
- The syndrome ingest takes a soft frame as the hard frame followed by the
  X lane's classes and then the Z lane's, sixteen per beat (30 beats on
  the 400-qubit code, 160 at full size), and clears the soft flag of every
  final readout. It buffers no class. Each soft beat leaves it from a
  register the cycle after it is accepted and crosses the lane border with
  the latency of the round start.
- Each lane keeps a class store in flops, a fill slot per round buffer and
  a decode slot (`bol_class_store`). At the start of a soft round the lane
  copies the round's fill slot into the decode slot two cycles late, so a
  last soft beat that reaches the lane with the start is in the copy
  (R28), and the next frame into that buffer cannot reach it.
- Each BP check processor fetches the class of a check with the schedule
  beat that starts the check, maps it through the round's table and starts
  both running minima at the class's magnitude. No stage is added to the
  message path, so the iteration of the 1,600-qubit code stays 60 cycles.
- The reference model has soft BP, the Gaussian readout model of classes
  and the study table, and `make model-soft` measures the benefit.

Every earlier test runs with SOFT = 0 on the `bp` and `full_bp` models,
which are built with soft reliabilities.

### Runs on the current tree

The current RTL differs from the soft release's in five changes for the
full build's timing, none of which moves a cycle at the ports: the ingest
keeps the part, word and pad mask of the next beat in registers, the hash
set's pair compares and the dispatch's bypass and bank selects read kept
copies of their flops, the table loader's commit scan reduces each chunk
to one flag ahead of the scan, and the code tables hold each adjacency
port's bank select one-hot. Since the soft release the bound checkers also
no longer judge a legal reset in mid-traffic, the use case latency tests
fail on any round cut short, `make pnr` stops on a failed block, refuses
stale reports and runs the equivalence and gate-level checks, the lane's
reset input is timed like its data inputs, the lane's RAM macro grids have
a 1 um halo, and the gap after a readout is stated from the readout's
bounds. These were run, each in a clean clone or a work tree of its own,
and replace the soft release's rows of the same runs. Commit 48bcd89 has
the RTL of 7e9cb16, the last RTL change; the commits between changed the
lane's floorplan, the flow, the mutant runner and documents. A row that
names a commit before 7e9cb16 was taken on the soft release's RTL and was
not run again after the timing changes.

| Run | Result | Make target |
|---|---|---|
| Full build at the slow corner, commit 7e9cb16, twice (work tree, and a clean clone of that commit) | passed both times with the same netlist: 2,987,185 cells, 423,609 registers, 558,409.2 um2, estimate +8 ps, no endpoint with negative slack in the whole-netlist timing (worst +34.8 ps), 658 s of CPU, peak 6.9 GB. The same target on the soft release's RTL (540a85c) listed 68 endpoints at up to -72.6 ps from the ingest's `frame_readout_reg` into `z_part_reg`, as before; the runs between are in `tools/synth_runs.rst` | `make synth` |
| Units alone, commit 7e9cb16 | all six pass, none with a negative endpoint: engine +119 ps, selector +100, tracker +9, collector +5 (74,472 cells), BP +1, readout +104 (see Measured results) | `make synth-units` |
| Layout of the layout build with its checks, clean clone of commit d47b7f5, three threads, beside other jobs | passed, "pnr: 0 of 3 checks failed": both blocks routed with no DRC violation or unrouted net and no negative slack (lane 771,035 cells, setup +219.2 ps and hold +81.2 ps at WC, +977.6 and +12.6 ps at BC; top 568,744 cells, +207.5 and +47.4 ps at WC, +637.3 and +4.2 ps at BC), both routed netlists equivalent to their RTL, reset from unknown state and 14 rounds of each of hgp16 and surface3 equal to the model on the synthesized netlists. Layout steps 35 minutes for the lane and 21 for the top. The same target on commit 73738c7, the same RTL with the macro grids' 2 um halo, left one DRC violation in the lane, and its top stopped in its final report when the disk ran full (see Layout) | `make pnr` |
| Routed lane and top against their RTL, in that run | lane equivalent under the stricter default (10,723 compare points, 401 s), top (lanes as black boxes) equivalent with an x of the reference as don't care (2,303 points, 219 s) | `make pnr` (`make eq`) |
| Gate-level reset and rounds on the netlists of that run | reset from unknown state passed (42 s); hgp16 and surface3 each 14 rounds equal to the model, hard and soft at `W = 1` and 2 and a readout (hgp16 33,619 cycles in 217 s). `make gate-sim-four-state` ran on the netlists of `make gate-sim` of the same RTL (below) | `make pnr` (the gate-level steps of `make gate-sim`) |
| `make pnr` with a synthesis that fails, over the reports of the layout run above (scratch clones, synthesis given an unknown option) | before the flow change (commit 23e0774): "pnr: bol_lane_border stopped", "pnr: bol_top stopped", then both blocks' earlier figures, "pnr check: 2 of 2 modules pass" and exit status 0. On commit abce1e8: the target stops after the lane's failed synthesis with exit status 2, and `make pnr-check` then fails on the lane's missing netlist | `make pnr`, `make pnr-check` |
| Layout check of the top with a synthesized netlist changed by one line, and then with a corner report dated before the netlist | fails on each: "is not the netlist synthesized last", then "is older than the netlist laid out" | `make pnr-check PNR_UNIT=bol_top` |
| Use case 1 at DEADLINE 300, 10 rounds on the `full` model (a scratch copy of the test, not committed) | the restored check fails: "10 rounds stopped by the deadline, DEADLINE_STOPS 20, 10 of 10 rounds not equal to the model's uncut decode". The earlier test passed the same run with "10 of 10 rounds equal to the model bit for bit" | `test_case1_latency` on a scratch copy |
| Use case 1, tuning seed set, `full` model | 300 of 300 within 800 cycles, 99th percentile 743, maximum 780, mean 537.3, no round stopped by the deadline (DEADLINE_STOPS 0), 300 of 300 equal to the model's uncut decode; commit to commit mean 30.0 (X) and 31.6 (Z), 111 s | `make test` (`test_case1_latency`) |
| Use case 1, check seed set (48bcd89) | 299 of 300 within 800 cycles, 99th percentile 727, maximum 824, mean 529.1, no deadline stop, 300 of 300 equal to the uncut decode; commit to commit mean 30.0 (X) and 31.8 (Z), 213 s of simulation beside other jobs | `make test-case1-check` |
| Use case 1 with BP and the BP iteration, full build (48bcd89) | 300 of 300 within 800 (99th percentile 338, maximum 460, mean 180.4), no deadline stop or reserve cut, 300 of 300 equal to the uncut decode; 60-cycle iteration in both lanes, hard and soft | `make test-bp-full` |
| Soft latency, full BP build (48bcd89) | 300 of 300 within 800 cycles, 99th percentile 520, maximum 551, mean 256.7, no deadline stop or reserve cut, 300 of 300 equal to the uncut decode, 296 s of simulation | `make test-soft-latency` |
| Use case 4, all 2,000 patterns (48bcd89) | 2,000 of 2,000 equal to the model, 3,443 lanes converged in BP early, 910 s of simulation beside other jobs | `make test-case4-full` |
| Use case 3, 50 shots on the 1,600-qubit code (48bcd89) | no logical failure and no nonzero residual syndrome in either lane, the parities of all 50 readouts equal to the model, readout latency mean 394.3 and maximum 441 cycles | `make test-case3-full` |
| Readout of 196 operators (48bcd89) | 4 parity beats per lane in each of two readouts (one realistic, one of random data), 5 rounds and 2 readouts equal to the model | `make test-readout-196` |
| Window streaming at 20 shots (48bcd89) | 200 rounds at 533 cycles, no overrun, frames and parities equal to the model; round latency under output stalls mean 477.7, 99th percentile 800, maximum 879 cycles, 198 of 200 within 800 (no latency target applies under stalls); readout latency mean 481.5, maximum 641 | `make test-window-streaming-full` |
| Every formal task (48bcd89) | 27 tasks passed with every cover reached inside its depth, 2,531 s two at a time beside other jobs | `make formal-full` |
| Lane border tests with their wider sweeps (48bcd89) | 15 of 15 passed, 11 on the `test` build (283 s) and 4 on the `bp` build (98 s) | `make test-border-full` |
| Cells by unit (48bcd89) | 2,949,549 cells with the module borders kept (see Cells by unit) | `make synth-cells` |
| Synthesized layout build of 48bcd89, reset and rounds (lane 537,311 cells, top 388,500, the counts of the netlists of the `make pnr` run above) | reset from unknown state passed; hgp16 and surface3 each 14 rounds equal to the model | `make gate-sim` |
| Gate-level rounds in four states on those netlists | 14 rounds of surface3, hard and soft at `W = 1` and 2 and a readout with SOFT = 1, equal to the model, 4,244 cycles in 2,733 s of simulation (1.55 cycles per second, beside other jobs) | `make gate-sim-four-state` |
| Window latency, `full` model without BP (1,600-qubit code, `W = 2`, `p = q = 0.3%`, 300 rounds in shots of 10) | 300 of 300 within 800 cycles (99th percentile 561, maximum 606, mean 264.5), no deadline stop, 300 of 300 equal to the uncut decode; commit to commit mean 30.0 (X) and 31.7 (Z) | `make test` (`test_window_latency`) |
| Reset for one and for five cycles right after the table port held a beat off (WVALID high, `s_axi_wready` low while a commit is evaluated), the master dropping its valids and changing WDATA in the first reset cycle | before the checker change (commit 23e0774) the table loader checker stopped the run in that first reset cycle (`w_held` and `w_stable`); now passes, with a full load and 6 rounds equal to the model after each reset (6 s) | `make test` (`test_reset_with_table_beat_held`) |
| Reset for one cycle while BP iterates (400-qubit code, BP_ITERATIONS 16, both lanes 11 cycles into their third iteration) | before the checker change the BP checker stopped the run three cycles after the reset fell (`a_read_matches_request`); now passes, with a reload and rounds equal to the model (24 s) | `make test` (`test_reset_while_bp_iterates`) |
| Reset for one cycle at each of six cycles around the start of a buffered round | before the checker change the top checker stopped the run at the reset one cycle before the start (`start_crosses_border`); now passes, with a reload and two rounds equal to the model after each reset (9 s) | `make test` (`test_reset_pulse_at_buffered_start`) |
| Zero rounds just after a readout that both lanes ended with READOUT_LIMIT (layout build, 400-qubit code, READOUT_LIMIT 91, just past the walk of 61 cycles and G of 26, unstalled output, one zero round after each of 13 dense readouts; a scratch test, not committed) | the last parity beat was handed over 14 cycles before READOUT_LIMIT, counted from the readout's last beat. Rounds whose last beat came `READOUT_LIMIT + 13` to `+ 25` cycles after it each reported 5 cycles used and answered in 12, as a zero round on the idle block did. The documents had promised the whole deadline from `READOUT_LIMIT + R + 1` and listed a possible wait of five cycles there as a known issue. SPEC-RO-7 now gives `READOUT_LIMIT + R + 6` (8,022 cycles at the reset value), which follows from the stated tail, the clear in the next cycle and the four cycles after a clear with no start, and that known issue is gone. The full build was not run | `dv/tb/run.py --build bp` with the scratch test |
| CI's six targets on commit 48bcd89 (the current RTL and tests, with the mutant runner's cleanup), clean clone, empty HOME, cold compiler cache, two cores (`taskset -c 0,1`) of the otherwise idle machine | passed in 5,019 s (84 minutes): lint 133 s, `make test` 3,036 s (743 passed, `top_bp` 1,269 s, 5,919 s of CPU in the suites), elab 12 s, coverage 2 s (2,294 of 2,337 lines, 1,134 of 1,144 branches, 59 of 59 cover points), formal 365 s (14 tasks), `make mutants-ci` 1,469 s (68 killed, 6 proved, M46 waived; 2,656 s of CPU). The build folder held 6.3 GB at the end. Beside it on two other cores each, `make test`'s `bp` model build and `top_bp` suite took 357 s and 1,280 s on the soft release's commit 13840c8 (812 s for `top_bp` in that release's CI run) and 358 s and 1,296 s on the current tree (one test more), so the longer CI runs since the soft release come from the machine, not from the RTL or the tests. The run before the cleanup, on aafbc57, passed in 5,008 s with 13 GB in its build folder, 7.3 GB of it mutant builds; a CI run of the same tree on a disk with 13 GB free stopped in `make mutants-ci` when the disk ran full. No eight-core run was made |
| CI's six targets on commit aafbc57 (the current RTL and tests, before the mutant runner's cleanup), clean clone, empty HOME, cold compiler cache, two cores (`taskset -c 2,3`), the rest of the machine idle after the first 30 minutes | passed in 5,008 s (83 minutes): lint 159 s, `make test` 3,036 s (743 passed, `top_bp` 1,233 s, 5,918 s of CPU in the suites against 3,728 s on the soft release; the soft release's own commit took as long on this machine since, see the next row), elab 13 s, coverage 2 s (2,294 of 2,337 lines, 1,134 of 1,144 branches, 59 of 59 cover points), formal 403 s (14 tasks), `make mutants-ci` 1,392 s (68 killed, 6 proved, M46 waived). A first run of the same commit on cores 0 and 1 while the layouts ran on the others passed in 5,774 s. No eight-core run was made | `.ci/run` |
| CI's six targets on commit 41a248f, clean clone, empty HOME, cold compiler cache, two cores (`taskset -c 0,1`) of the otherwise idle machine | passed in 3,888 s (65 minutes): lint 114 s, `make test` 2,256 s (743 passed, `top_bp` 945 s), elab 12 s, coverage 1 s (2,288 of 2,331 lines, 1,118 of 1,128 branches, 59 of 59 cover points), formal 278 s (14 tasks), `make mutants-ci` 1,225 s (75 rows: 68 killed, 6 proved equivalent, M46 waived). The same run on commit e975c8d, whose RTL and test code are the same, passed in 3,278 s (test 1,988 s, mutants 919 s). No eight-core run was made | `.ci/run` |

### Runs on the soft release

The soft release's final RTL is that of commit 13840c8, which keeps each
lane link's registers towards its lane apart in synthesis (see Layout).
These were run on it, or on 89091b5 where the row says so, each in a clean
clone or a build folder of its own. In the RTL the two commits differ only
in those link registers, whose keep attribute only synthesis reads. Between
them the testbench gained the soft cover points, the soft gate-level rounds
and the streaming case's logged percentile, and the hash set checker holds
two checks until reset.

| Run | Result | Make target |
|---|---|---|
| CI's six targets, clean clone, empty HOME, cold compiler cache, two cores (`taskset -c 0,1`) of the otherwise idle machine | passed in 3,187 s (53 minutes): lint 99 s, `make test` 1,903 s (740 passed, 3,728 s of CPU in its suites), elab 11 s, coverage 2 s, formal 232 s, `make mutants-ci` 938 s (75 rows: 68 killed, 6 proved equivalent, M46 waived; 1,692 s of CPU) | `.ci/run` |
| CI's six targets, clean clone, empty HOME, cold compiler cache, all eight cores of the idle machine | passed in 1,503 s (25 minutes): lint 56 s, `make test` 936 s (740 passed, 3,734 s of CPU in its suites, `top_bp` alone 774 s), elab 7 s, coverage 2 s, formal 123 s, `make mutants-ci` 377 s (the same 75 rows; 1,543 s of CPU) | `.ci/run` |
| Mutant table on the soft lines | 12 new rows (M68 to M79) drawn by `scripts/draw_mutants.py` on the ingest's soft path, the link's soft port, the class store, the BP class fetch and limit and the soft host registers: 10 killed by their named tests, M75 by a new BP test of the inputs taken at the start, M76 proved equivalent (2,025 s); M39 proved again after the hash set's change (1,007 s) | `make mutants-ci`, `make mutants-prove` |
| Full build at the slow corner | 2,978,526 cells, 423,237 registers, 557,833.9 um2, estimate +1 ps, but 68 endpoints with negative slack in the whole-netlist timing, worst -72.6 ps, from the ingest's `frame_readout_reg` into `z_part_reg`, since closed (see Runs on the current tree). On 89091b5 two runs gave the same netlist: 2,976,072 cells, estimate +4 ps, 31 endpoints at up to -44.4 ps in the X lane's hash set | `make synth` |

`make pnr-unit`, `make model-figures` and `make model-window` were not
run on the soft release or on the current RTL. The last two read no
RTL, so their figures in Measured results still stand.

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
make synth-units      # scoring engine, selector, tracker, collector, BP and readout alone (not in CI)
make test-bp-full     # use case 1 with BP and the BP iteration length at full size (not in CI)
make test-case1-check # use case 1 on its check seed set (not in CI)
make test-case4-full  # use case 4 on all 2,000 patterns (not in CI)
make test-case3-full  # use case 3 with 50 shots on the 1,600-qubit code (not in CI)
make test-readout-196 # readout of the 196-operator code on the full BP build (not in CI)
make test-window-streaming-full # the window streaming case at 20 shots, 200 rounds; CI streams 10 (not in CI)
make model-figures    # the model's BP figures (not in CI)
make model-window     # the sliding-window model's benefit study, circuit-level noise (not in CI)
make model-soft       # the model's study of soft against hard BP at W = 1 and 2 (not in CI)
make test-soft-latency # soft latency on the full BP build, 1,600-qubit code, W = 2 (not in CI)
make test-border-full # the lane border tests with their wider sweeps (not in CI)
make mutants-prove    # equivalence proofs of the mutant rows that have one (not in CI)
make formal-full      # every formal task, the lane proof and covers included (not in CI)
make pnr              # layout of one lane as a hard block and of the top with two of them, then make pnr-check, make eq and the gate-level checks of make gate-sim on its netlists (not in CI)
make pnr-check        # figures of the lane block and the top, fails on a miss (not in CI)
make eq               # equivalence of the routed lane, and of the routed top with the lanes as black boxes, and their RTL (not in CI)
make pnr-unit         # layout of the layout build unit by unit, then make pnr-unit-check (not in CI)
make pnr-unit-check   # figures of the units already laid out, fails on a miss (not in CI)
make eq-unit          # equivalence of each routed unit and its RTL (not in CI)
make gate-sim         # synthesized layout build: reset from unknown state, decoded rounds at W = 1 and 2 of the 400-qubit and the 13-qubit code (not in CI)
make gate-sim-four-state # the 13-qubit rounds in four states on the netlist of make gate-sim (not in CI)
```

CI runs `bash .ci/run` in a fresh clone. It installs ccache from Debian and
cocotb 2.1, pytest, NumPy, galois 0.4.11 and stim 1.16.0 from PyPI, then runs
`make lint test elab coverage formal mutants-ci` one target at a time and
prints the time of each. `make test` runs the cocotb tests on Verilator
with the bound assertion checkers, and a short top-level set on the team
simulator. It ends with `tests: N passed, M failed`, and counts the known
failures below apart. The unit benches and the test-size and layout models
of `make test` are instrumented for coverage, so `make coverage` only merges
and gates the data of that run, and prints where the annotated sources and
the list of unreached lines are.
The runners size their parallel jobs from the cores the process may use, so
`taskset -c 0,1 bash .ci/run` runs CI on two cores. A run prints the free
disk at its start and the size of `build/` at its end, which was 6.3 GB on
the current tree, so it needs about 7 GB free.
The verification plan (Running the tests, Mutants) says how to run single tests, coverage and the
mutant table. The commands of the team's synthesis, simulation and
equivalence tools are in `tools/`, and `tools/README.rst` says which tool
runs each step.

The top-level tests run on four Verilator models, three of them in CI. Each
test module names the model of each of its tests.

| Model | Size | In CI (`make test`) | Outside CI |
|---|---|---|---|
| `test` | 512 qubits, 256 generators, two engines, no BP or readout | the corner, port, reset and host-edge tests, the lane border tests, use case 2, a hash-set fill after a commit, the readout frame on a lean build | `make test-border-full` |
| `bp` | as `test`, with BP, soft reliabilities and readout (the layout build) | the soft reliability tests and soft streaming, the BP tests, use case 4 at 100 patterns, the window streaming case at 10 shots, the BP wiring smoke, the readout tests, the lane border tests of seeds and readouts, use case 3 at two shots on the 400-qubit code | `make test-case4-full` (2,000 patterns), `make test-window-streaming-full` (20 shots), `make test-border-full` |
| `full` | 2,048 qubits, 1,024 generators, four engines, no BP or readout | use case 1 (300 rounds), use case 5, the hash-set burst | |
| `full_bp` | as `full`, with BP, soft reliabilities and readout | none | `make test-soft-latency`, `make test-bp-full` (use case 1 with BP, BP iteration length in hard and soft rounds), `make test-case3-full` (1,600-qubit code, 50 shots), `make test-readout-196` |

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Use case 1, lean build (1,600-qubit code, 0.5%, 300 rounds, tuning seed set): rounds within 800 cycles | 99% | 300 of 300 (100%), 99th percentile 743 cycles, mean 537.3 (4 cycles more than before the lane borders) | `make test` (`test_case1_latency`) |
| Use case 1, lean build, check seed set (error seed 83117, which took no part in any design choice) | 99% within 800, none past 1,000, bit for bit | 299 of 300 (99.7%) within 800, 99th percentile 727, maximum 824, mean 529.1; at DEADLINE 1,000 no round stopped by the deadline (DEADLINE_STOPS 0), so none past 1,000; 300 of 300 equal to the model's uncut decode | `make test-case1-check` |
| Use case 1, lean build: rounds past 1,000 cycles, output equal to the model | none, bit for bit | at DEADLINE 1,000 no round stopped by the deadline (DEADLINE_STOPS 0, maximum 780 cycles), 300 of 300 equal to the model's uncut decode | `make test` (`test_case1_latency`) |
| Use case 1, lean build: epoch after a commit, commit start to commit start | about 30 cycles | tuning set: mean 30.0 (X) and 31.6 (Z), maximum 46, none of 4,737 epochs after a commit fell back to a sweep, first epoch mean 218.4 (X) and 230.5 (Z), maximum 256; check set: mean 30.0 (X) and 31.8 (Z), maximum 47, none of 4,550 fell back, first epoch mean 220.6 (X) and 234.0 (Z), maximum 256; every figure the same as before the lane borders | `make test` and `make test-case1-check` (`test_case1_latency` log) |
| Use case 1 with BP, full build: rounds within 800 cycles, past 1,000, output | 99%, none, bit for bit | 300 of 300 within 800 (99th percentile 338, maximum 460, mean 180.4); at DEADLINE 1,000 no round stopped by the deadline or cut by BP's reserve (DEADLINE_STOPS 0); 300 of 300 equal to the model's uncut decode | `make test-bp-full` (`test_case1_with_bp`) |
| BP iteration, 1,600-qubit code, both lanes | 60 cycles | 60 cycles in both lanes (49 beats, 8 of drain, 3 of overhead), three rounds | `make test-bp-full` (`test_iteration_length_hgp32`) |
| Use case 2 (400-qubit code, 533-cycle period, output stalls) | no overrun, frame equal | 200 rounds at 533 cycles, no overrun, frame equal to the model | `make test` (`test_case2_streaming`) |
| Use case 3, full BP build (1,600-qubit code, 0.5%, shots of four rounds, readouts of a random stabilizer plus the error) | parities equal to the model on every run, residuals checked with galois | 50 shots: no logical failure and no nonzero residual syndrome in either lane, the parities of all 50 readouts equal to the model's, 250 rounds and 50 readouts with no mismatch, 394.3 cycles on average and 441 at most from the readout's last beat to its last parity beat (9 more than before the lane borders), on the current RTL (48bcd89) | `make test-case3-full` |
| Use case 3, bp build (400-qubit code, 0.5%, shots of four rounds, readouts of a random stabilizer plus the error) | parities equal to the model on every run, residuals checked with galois | two shots: no logical failure in either lane, the parities of both readouts equal to the model's, 205 cycles on average and 206 at most from the readout's last beat to its last parity beat | `make test` (`test_case3_logical_outcomes`) |
| Readout of the 1,666-qubit product of a (3,5)-regular code, 196 operators per lane | every parity beat returned | 4 parity beats per lane in each of two readouts (one realistic, one of random data), 5 rounds and 2 readouts equal to the model, on the current RTL (48bcd89) | `make test-readout-196` |
| Readout walk, last readout beat taken to the decode start at the lanes | `n/8` cycles | `ceil(n/8) + 11` whatever the data (211 cycles on the 1,600-qubit code): one cycle to apply the frame, 4 for the rows' trip across the lane border and back, 2 for the start's trip into the lanes | `make test` (`test_readout` tests, scoreboard) |
| Rounds at the 533-cycle period after a readout, the first `READOUT_LIMIT + R + 1` cycles after it, five short of the stated gap (layout build, READOUT_LIMIT 1,200) | no overrun, no deadline stop | no overrun and no deadline stop, output equal to the model | `make test` (`test_rounds_after_readout_gap`) |
| Rounds at the 533-cycle period after a readout, the first 8,017 cycles after it, five short of the stated gap (layout build, READOUT_LIMIT at its reset value of 8,000) | no overrun, no deadline stop | no overrun and no deadline stop in 24 rounds after two readouts, output equal to the model | `make test` (`test_rounds_after_readout_gap_at_reset_limit`) |
| Use case 4, RTL against the bit-accurate model (400-qubit code, 2%) | bit for bit | 2,000 of 2,000 patterns equal, no deadline stop, 3,443 lanes converged in BP before the iteration limit, on the current RTL (48bcd89, 910 s of simulation beside other jobs); 100 patterns equal in CI | `make test-case4-full`, `make test` (`test_case4_bp_matches_model`) |
| Use case 4, bit-accurate BP+SSF failures against floating-point BP+SSF | at most 1.1 times | tuning seeds (400): X lane 237 against 221 (1.07), Z lane 231 against 219 (1.05); check seeds (4001), which took no part in choosing BP_PRIOR: X lane 253 against 243 (1.04), Z lane 204 against 198 (1.03) | `make model-figures` |
| Use case 5, smaller code after a larger one (lean build) | no stale entry or frame bit | 50 rounds of the 400-qubit code after the 1,600-qubit code equal to a fresh model, zero round answered in 12 cycles | `make test` (`test_case5_reload`) |
| BP convergence within 8 iterations, use case 1 noise (model) | none stated | tuning seed (1600): 599 of 600 lane rounds; check seed (16001): 600 of 600; projected 99th percentile of use case 1 with BP 220 cycles for both | `make model-figures` |
| Decode at the build limits, lean build (2,048 qubits, 1,024 generators per type, every generator of weight 8 with 16 adjacent checks) | bit for bit | 4 rounds at 0.5% and a probe, equal to the model, all CONVERGED or ZERO | `make test` (`test_decode_at_build_limits`) |
| Zero syndrome, last syndrome beat to Z status beat | 40 cycles | 12 cycles (8 before the lane borders) | `make test` (`test_zero_syndrome_latency`, `test_border` probes) |
| Window benefit, model (400-qubit code, stim circuit-level noise, shots of 10 rounds and a final readout, 2,000 shots a point) | BP off: `W = 2` fails on at most 0.7 times as many shots as `W = 1` at `p` = 0.01% and 0.02%, and on fewer at 0.05% | met. Failed shots at `p` = 0.01%, 0.02%, 0.05%, 0.1%, 0.2%, BP off: `W = 1` 347, 778, 1,658, 1,993, 2,000; `W = 2` 105, 365, 1,422, 1,982, 2,000 (0.30, 0.47 and 0.86 times `W = 1` at the first three); three layers 109, 375, 1,457, 1,991, 2,000. BP on: `W = 1` 205, 402, 1,060, 1,823, 2,000; `W = 2` with BP on the checks of score +1 72, 210, 1,018, 1,892, 2,000; `W = 2` with BP on the newer layer 38, 120, 697, 1,642, 1,999 (the choice built); three layers 51, 152, 884, 1,868, 2,000. 2,264 s on three processes | `make model-window` |
| Full build (BP, soft reliabilities, readout, four engines), slow corner, 1.876 ns | no negative slack | met on the current RTL (commit 7e9cb16), twice with the same netlist: 2,987,185 cells, 423,609 registers, estimate +8 ps, no endpoint with negative slack in the timing of the whole netlist with ideal clocks and wires by fan-out (worst +34.8 ps). The soft release's RTL (13840c8) listed 68 endpoints at up to -72.6 ps from the ingest's `frame_readout_reg` into `z_part_reg`, and each of four fixes before the last moved the miss to another unit (`tools/synth_runs.rst` gives every run). On the window release's RTL two runs listed none (2,649,066 cells, worst +43.4 ps) | `make synth` |
| Layout build (512 qubits, 256 generators, two engines, BP, soft reliabilities and readout), cells after synthesis | none stated | one lane 537,311 cells and the top with the two lanes as black boxes 388,500, so 1,463,122 in all, against 1,469,042 on the soft release, 1,376,405 on the window release and 1,573,976 for release 1.0, whose BP check processors held 64 check states | `make pnr` (its synthesis steps) |
| Layout build routed at 1.876 ns, lane block and top, slow (WC) and fast (BC) corners | no negative setup or hold slack, no DRC violation or unrouted net | met: lane setup +219.2 ps and hold +81.2 ps at WC, +977.6 and +12.6 ps at BC; top +207.5 and +47.4 ps at WC, +637.3 and +4.2 ps at BC; no DRC violation or unrouted net. The first layout of the current RTL left one DRC violation in the lane, closed by the macro grids' 1 um halo (see Layout) | `make pnr` (`make pnr-check`) |
| Routed lane block and top against their RTL | equivalent | both equivalent: the lane under the stricter default in 401 s, the top, with the lanes as black boxes, in 219 s with an x of the reference as don't care (see Layout) | `make pnr` (`make eq`) |
| Scoring engine alone (1,024 generators), slow corner | no negative slack | window RTL: +119 ps (estimate), 48,753 cells, no endpoint with negative slack in the whole-netlist timing; with `HAS_WINDOW = 0` +293 ps, 40,742 cells; release 1.0 +122 ps, 40,770 cells | `make synth-units` |
| Selector alone (1,024 generators, four engines), slow corner | no negative slack | +100 ps (estimate), 135,942 cells, no endpoint with negative slack in the whole-netlist timing | `make synth-units` |
| Frame and syndrome tracker alone (2,048 qubits, 1,024 generators), slow corner | no negative slack | +9 ps (estimate), 138,963 cells, no endpoint with negative slack in the whole-netlist timing (worst +208.3 ps) | `make synth-units` |
| Collector alone (1,024 generators, four engines), slow corner | no negative slack | +5 ps (estimate), 74,472 cells with the kept copies of the hash set's stage buckets and the dispatch's window flags, no endpoint with negative slack in the whole-netlist timing (worst +11.4 ps; +18 ps and worst +46.6 ps before those copies) | `make synth-units` |
| BP pre-decoder alone (2,048 qubits), slow corner | no negative slack | with the soft class fetch: +1 ps (estimate), 608,817 cells, no endpoint with negative slack in the whole-netlist timing (worst +25.3 ps); the same unit without soft reliabilities gave +11 ps, 491,650 cells (worst +55.8 ps) | `make synth-units` (BP line) |
| Readout decoder alone (2,048 qubits, 256 operators), slow corner | no negative slack | +104 ps (estimate), 357,415 cells, no endpoint with negative slack in the whole-netlist timing (worst +28.4 ps; 35 endpoints at up to -64.8 ps before the toggle queue planned its drain at the push) | `make synth-units` |
| Mutant table (75 one-line faults, deliberate test bugs on copies of the RTL) | every row killed, or proved equivalent, at most two waived | on commit 48bcd89: 68 killed, 6 proved equivalent (M21, M24, M39, M48, M52 and M76, by `make mutants-prove`), 1 waived (M46), none survived or undecided, 1,469 s on two cores in the CI run of Runs on the current tree (on the soft release's 80ca983 the same, 938 s on two cores and 377 s on eight). Rows M68 to M79 lie on the soft lines | `make mutants-ci` |
| Synthesized layout build (the lane block's netlist, 537,311 cells, for both lanes and the top's, 388,500, as `make pnr` synthesizes them), reset from unknown state in the simulator with the kit's cell models, four states | every control output known after reset | no control output unknown at the end of 16 reset cycles or in any of the 8 cycles after it, 42 s | `make pnr`, `make gate-sim` (`test_reset_from_x`) |
| Synthesized layout build, decoded rounds with BP of the 400-qubit code hgp16, three at `W = 1` and three patterns at `W = 2` in two rounds each (the second pattern with BP off), then with SOFT = 1 a soft pattern twice at `W = 2`, a readout and two soft rounds at `W = 1`, every soft frame holding class 0 and class 15 in each lane, compiled two-state model of the netlists with the kit's cell models, every flop drawn at random before reset | bit for bit with the model | 14 rounds checked (one a readout), 0 mismatches, 33,619 cycles (5,203 of them soft) in 217 s of simulation after a model build of 109 s with a peak of 10.3 GB, beside other jobs | `make pnr`, `make gate-sim` (`test_gate_rounds`, hgp16) |
| Synthesized layout build, the same rounds of the 13-qubit code surface3, compiled two-state model | bit for bit with the model | 14 rounds checked (one a readout), 0 mismatches, 4,245 cycles (1,049 of them soft) in 30 s of simulation | `make pnr`, `make gate-sim` (`test_gate_rounds`, surface3) |
| Synthesized layout build, the same rounds of surface3 in four states | bit for bit with the model | on the current netlists (those of `make gate-sim` on 48bcd89): 14 rounds checked (one a readout), 0 mismatches, 4,244 cycles in 2,733 s of simulation (1.55 cycles per second beside other jobs); on the soft release's netlists 1,549 s (about 2.7 cycles per second) on a quiet machine; on the window release 9 rounds in 1,854 s with a peak of 17.6 GB while compiling and 8.7 GB while simulating | `make gate-sim-four-state` |
| Soft benefit in the model (400-qubit code, shots of 10 rounds and a readout, study table, BP on, seed 2026): shots failed, soft against hard | at most 0.5 times at `W = 1` (`p = q = 0.3%` and `p = 0.1%, q = 0.3%`), at most 0.85 times at `W = 2` (`p = q = 0.3%`) | met: `W = 1`, `p = q = 0.3%`, 83 against 182 of 2,000 (0.456); `W = 1`, `p = 0.1%, q = 0.3%`, 18 against 102 of 2,756 (0.176); `W = 2`, `p = q = 0.3%`, 101 against 149 of 2,000 (0.678). Reported: `W = 2`, `p = 0.1%, q = 0.3%`, 19 against 48 (0.396); `p = q = 0.2%`, 35 against 102 at `W = 1` (0.343) and 38 against 58 at `W = 2` (0.655); circuit-level `p` = 0.02%, 0.05% and 0.1%, 2,000 shots each, ratios 0.992, 0.979 and 0.988 at `W = 1` and 1.031, 0.946 and 0.963 at `W = 2` (391 s on two processes). The `W = 1` point at `p = q = 0.3%` has little margin: a second seed (2027) gave 0.472 | `make model-soft` |
| Soft costs no cycle (`bp` model): the same rounds hard and soft under the reset table and under an applied table of all 127 | same beats and cycles used | equal beats and equal cycles used (2,378 cycles at `W = 1`, 1,339 at `W = 2`) | `make test` (`test_soft_costs_no_cycle`) |
| BP iteration of the 1,600-qubit code in soft rounds, both lanes | 60 cycles | 60 cycles in both lanes, hard and soft | `make test-bp-full` (`test_iteration_length_hgp32_soft`) |
| Soft latency: full BP build, 1,600-qubit code, `W = 2`, phenomenological `p = q = 0.1%` with classes and the study table, 300 rounds in shots of 10 with FRAME_CLEAR between | 99% within 800 cycles, none past 1,000, bit for bit | 300 of 300 within 800 (99th percentile 520, maximum 551, mean 256.7); at DEADLINE 1,000 no round stopped by the deadline or cut by BP's reserve (DEADLINE_STOPS 0); 300 of 300 equal to the model's uncut decode | `make test-soft-latency` |
| Soft streaming: layout build, 400-qubit code, `W = 2`, circuit-level `p = 0.05%` with classes and the study table, 200 rounds at the 533-cycle period with random output stalls, 20 shots ending in a readout | no overrun, every beat equal, frame equal after every round, parities equal, residuals checked with galois | no overrun, every beat and the frame after all 260 answered frames equal to the model, parities equal on all 20 readouts (2 X and 8 Z logical failures, as the model predicts) | `make test` (`test_soft_streaming`) |
| Soft class ordering (the ingest, both lanes' link and border registers and class stores at 32 checks per lane, free stream and takes): at every soft round's copy the decode slot equals that round's frame classes, and no beat of the frame is left behind the copy | proved, depth stated | bounded to 30 cycles from reset (three frames of the longest layout and their takes), 283 s; k-induction failed its step at depth 12 and PDR did not close in 23 minutes, so no unbounded result | `make formal-full` (`bol_soft_order`) |
| CI time, `.ci/run` in a clean clone with an empty HOME | 90 minutes on two cores, about 30 on eight | met on two cores: commit 48bcd89 with a cold compiler cache, 5,019 s (84 minutes), and on aafbc57 5,008 s, and 5,774 s in a run beside the layouts (see Runs on the current tree). Eight cores were last measured on the soft release's 80ca983: 1,503 s (25 minutes), against 3,187 s on two cores then | `.ci/run` |
| Line and branch coverage of the shipped RTL over the CI tests, unit benches and top level | 90% of lines and of branches, every cover point hit | on commit 48bcd89 (the two-core CI run): 2,294 of 2,337 lines (98.2%), 1,134 of 1,144 branches (99.1%), 59 of 59 cover points, the soft ones among them (a soft round decoded, a soft beat while a soft round decodes, the copy from each buffer, a beat caught by the copy in flight, class 0 and class 15 fetched, a soft framing error, a readout while SOFT = 1, SOFT refused) | `make coverage` |
| Formal proofs in CI (`make formal`, 14 tasks) | proved, depth stated, every cover reached | SPEC-INV-1 on the tracker with its count of checks of score +1, the readout toggle queue and the hash set (no generator twice, no bucket past four, forwarded rows) proved without a bound; collector exactly once bounded to 13 cycles at two generators, with its first dispatching epoch (step 10) and first sweep fallback (step 12) inside the bound; output order bounded to 12 cycles; a commit toggles exactly its subset's frame bits and covered checks, with the tracker, proved without a bound; the selector names the best entry since the last clear, bounded to 8 cycles; every cover reached within its proof's depth; the lane's invariants by parts (below); all 14 tasks passed in CI's run on the final RTL (478 s on two loaded cores, commit b33e159) | `make formal` |
| Scoring engine's best subset, rank and gain for any weight-4 adjacency entry (16 checks) | proved, depth stated | proved without a bound (k-induction, depth 8), 679 s; the selector on two generators bounded to 10 cycles, 184 s; the four-generator collector proof passes its 13 cycles (388 s); all in one run of every task on the final RTL, 2,804 s on two cores | `make formal-full` |
| Lane invariants and progress by parts (one six-qubit CSS code with weight-4 generators, one engine; the scoring engine, selector and hash set replaced by stand-ins that keep the rules of their own proofs) | proved, depth stated | no assertion fails to 80 cycles in one round from reset with one fill or held-back lane of the hash set (102 s) or with one stretch of short output room (578 s), and to 27 cycles with every input free (51 s), the lane's registered `idle` flag equal to its clean state among the assertions; the covers reach a deadline stop (step 6), a sweep fallback (12), the first selection (22), the first commit (31), the second commit (56) and the selection after it (70) in 348 s; with the real engine and selector a guided round reaches the commits at steps 32 and 56 and the selection after the second at 70 (244 s) | `make formal` (`parts_prove`, `parts_free_prove`), `make formal-full` |

The clock result of the full build is the timing of the whole netlist
with ideal clocks and wires by fan-out, which `make synth` runs after
synthesis and which is stricter than the synthesis tool's own estimate of
the layout. It lists every endpoint with negative slack, grouped by unit
and register. On the window release's RTL it listed none, and on the soft
RTL it lists the endpoints of the row above. The rows of the units
alone give the estimate.

The gate-level rows of the current netlists were taken by
`make tool-gate-model tool-gate-rounds`, `make tool-gate-reset` and
`make tool-gate-rounds-four-state`, the steps of `make gate-sim` and
`make gate-sim-four-state` after the synthesis of `make gate-sim`, on the netlists that
`make pnr` synthesized, which are the same file for file.

## Layout

`make pnr` lays out the layout build in two levels under the stock
OpenROAD-flow-scripts, from one `syn/layout/config.mk` and
`syn/bol_top.sdc`, at 1.876 ns with the slow (WC) and fast (BC) ASAP7
corners. First one lane (`bol_lane_border`, the lane with its border
registers, with the layout build's parameters) is
synthesized and laid out as a hard block, up to the flow's abstract: a LEF
view and one timing model per corner. Then `bol_top` is synthesized with
the Makefile's `PARAMS_layout` and its two lanes as black boxes, and laid
out with two instances of the lane block, which it reads through
`ADDITIONAL_LEFS`, the per-corner library lists and `ADDITIONAL_GDS`. The
top's run therefore times every port between the lanes and the shared
units on the top's own clock tree. `make pnr` then runs three checks, each
of which fails it: `make pnr-check` reads both layouts, `make eq` checks
the routed lane against its RTL and the routed top, with the lanes as
black boxes, against its RTL, and the gate-level steps of `make gate-sim`
start the two synthesized netlists from unknown state and decode rounds
on them (see Measured results). All three run even after one fails.
`tools/README.rst` names the tools.

Synthesis writes a black box that has parameters under a name made from
their values (`bol_lane_border__daa7b92e3ce66ccf` for the layout build with soft reliabilities), because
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
and the top's figures below say how far they held. Every port of the lane
block has a register right behind it, so the lane takes the minimum delay
of every input, reset included, as 50 ps before its reference flop's clock
(`PORT_MIN_INPUT_DELAY` in `syn/layout/config.mk`) and repairs their hold
inside the block, where the top's border registers, clocked up to about
45 ps before the lane's at the fast corner, would otherwise miss it.

The lane's RAM macros (154 per lane) come from the PDK's fakeram set
through `ADDITIONAL_LEFS` and `ADDITIONAL_LIBS`, and the flow's macro placer
places them with a 6 um halo in the lane (2 um in the units). The top uses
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
router DRC violation, a missing or unparsed report, a laid-out netlist
that is not the one synthesized last, or a report older than that netlist.
`make pnr` stops at the first block whose synthesis or flow fails, so the
top is never laid out against an earlier lane block, and synthesis removes
a block's earlier layout when the new netlist differs from it.

Every unit of the block is laid out this way: the lane block holds a
lane's scoring engines, collector, selector, tracker, commit, termination
control, code tables, BP pre-decoder, class store and border registers, and
the top holds the ingest, the host registers, the table loader, the lane
links, the correction output and the readout decoder. The full build, at
about 3 million cells, is synthesized and timed by `make synth` but not
laid out.

### Lane block and top

The figures below come from one run of plain `make pnr` in a clean clone of
commit d47b7f5 (three threads), on the current RTL with the lane's RAM
macro grids at a 1 um halo. `make pnr-check` printed the rows, and the
`make eq` step of the same run the last column. The run went on to the
gate-level steps (see Measured results) and passed every check.

| Block | Cells | Area (um2) | Setup WNS/TNS, WC | Hold WNS/TNS, WC | Setup WNS/TNS, BC | Hold WNS/TNS, BC | DRC, unrouted nets | Equivalence |
|---|---|---|---|---|---|---|---|---|
| `bol_lane_border` (MAX_QUBITS 512, MAX_GENS 256, NUM_ENGINES 2, HAS_BP 1, HAS_READOUT 1, HAS_SOFT 1, 154 RAM macros, 6 um macro halo), as `bol_lane_border__daa7b92e3ce66ccf` | 771,035 | 127,064.5 | +219.2 / 0 ps | +81.2 / 0 ps | +977.6 / 0 ps | +12.6 / 0 ps | 0, 0 | equivalent |
| `bol_top` (`PARAMS_layout`, two lane blocks) | 568,744 | 687,436.5 | +207.5 / 0 ps | +47.4 / 0 ps | +637.3 / 0 ps | +4.2 / 0 ps | 0, 0 | equivalent, with an x of the reference as don't care |

The lane synthesizes to 537,311 cells (104,784.5 um2, 90,883 registers,
estimate +29 ps) and the top to 388,500 cells (56,060.8 um2, 91,959
registers, estimate +6 ps). The lane's layout steps took 35 minutes on
three threads, with a peak of 8.7 GB in a step, and the top's 21 minutes,
with a peak of 7.3 GB, while other jobs shared the machine. The lane's
repairs put in 128,792 hold buffers after clock tree synthesis and 39,920
after global routing, the top's 89,878 and 59,542. The flow's final report
lists pins past the maximum slew of their cell or view, which `make
pnr-check` does not judge: 7 in the lane, all at hold buffers and the worst
77 ps over, and 284 in the top, 205 of them at the lane blocks' pins (103 on
the BP table bus `ext_wr_data`), the worst 618 ps over the 320 ps limit at
a buffer input and 548 ps at a lane pin (see Known issues).

The first layout of the current RTL, with the macro grids' 2 um halo,
routed the lane with one DRC violation, a metal spacing on M5 VDD between
two RAM macro columns. The power grid had drawn a short strap into the
channel there in two pieces that met end to end 0.048 um apart across. The
grid built with a 1 um halo on the same floorplan draws one straight strap
there (`syn/layout/lane_pdn.tcl`). That lane had otherwise met setup and
hold at both corners (769,670 cells, +212.8 and +80.6 ps at WC, +944.1 and
+11.8 ps at BC), and the top of that run stopped in its final report when the disk ran full.

The soft release's RTL, on commit abce1e8 (four threads, 1,631 s for both
blocks), gave these rows, with the 2 um halo.

| Block | Cells | Area (um2) | Setup WNS/TNS, WC | Hold WNS/TNS, WC | Setup WNS/TNS, BC | Hold WNS/TNS, BC | DRC, unrouted nets | Equivalence |
|---|---|---|---|---|---|---|---|---|
| `bol_lane_border`, soft release RTL | 777,159 | 127,593.5 | +203.4 / 0 ps | +80.2 / 0 ps | +810.0 / 0 ps | +11.5 / 0 ps | 0, 0 | equivalent |
| `bol_top`, soft release RTL | 572,988 | 689,217.4 | +215.9 / 0 ps | +27.0 / 0 ps | +501.1 / 0 ps | +5.0 / 0 ps | 0, 0 | equivalent, with an x of the reference as don't care |

On that layout, read by hand from the final databases with the router's
timing (outside `make pnr-check`), the lane's `rst_n` met hold into its
`lane_rst_n_reg` by 38.6 ps at BC and 154.6 ps at WC against the -50 ps
minimum, and in the top the links' `lane_rst_n_reg` met hold at both lanes'
`rst_n` pins by 237.6 ps at BC and 536.9 ps at WC. These were not read again
on the current layout, where `make pnr-check` finds no negative hold slack.

The links keep every register towards their lane. In a soft release layout
without that, synthesis joined the two links' equal registers (the table
write bus, the round parameters, the round start and others), so one flop
drove both lanes from one side of the die, and the top missed setup at WC
by 50.9 ps on paths from the X link's `tbl_wr_data_reg` to the Z lane's
`ext_wr_data` pins.

The window release's lane and top, which `make pnr` laid out in 4,531 s
on two threads, gave these rows.

| Block | Cells | Area (um2) | Setup WNS/TNS, WC | Hold WNS/TNS, WC | Setup WNS/TNS, BC | Hold WNS/TNS, BC | DRC, unrouted nets | Equivalence |
|---|---|---|---|---|---|---|---|---|
| `bol_lane_border`, window RTL, as `bol_lane_border__5869d7163a3913a8` | 709,371 | 120,380.6 | +268.1 / 0 ps | +48.0 / 0 ps | +921.7 / 0 ps | +5.1 / 0 ps | 0, 0 | equivalent |
| `bol_top`, window RTL | 578,550 | 658,718.9 | +251.3 / 0 ps | +38.1 / 0 ps | +610.1 / 0 ps | +8.8 / 0 ps | 0, 0 | equivalent, with an x of the reference as don't care |

The lane repairs hold with a margin of 35 ps (`HOLD_SLACK_MARGIN` in
`syn/layout/config.mk`). On the window release its worst hold path at the fast corner ran from
the input `round_syndrome[129]` to its register, at +5.1 ps. The repair
after clock tree synthesis stopped at its buffer limit with 117,752 hold
buffers, and the repair after global routing put in 42,021 more. With a
margin of 20 ps, on the window RTL before the hash set's change, the lane
had 650,433 cells and missed hold at the fast corner on `bp_beats_reg[0]`
(-2.9 ps) and `bp_beats_reg[2]` (-2.2 ps), the registers behind its BP beat
inputs, because detailed routing took about 23 ps from those paths after
the repair had left them at the margin. A minimum input delay of 80 ps
instead of 50 ps missed on the same inputs by 5.3 ps and was reverted. The
margin and the hash set changed together, so these layouts do not show
which of the two closed the miss. The top's repair after clock tree
synthesis also stopped at its buffer limit (89,292 hold buffers), and the
repair after global routing put in 74,764 more.

`make eq` checks the design in two parts: the routed lane against its RTL,
and the routed top, with the two lanes as black boxes compared at their
pins, against its RTL. The top's check had ended with no answer on the
border and window RTL. Its reference reads the two output FIFOs (36
entries) and the readout decoder's two toggle queues (12 entries) as x past
their last entry, and under the checker's default the netlist must agree
whatever such an x holds, so the checker must also show that no read ever
passes the end. The top is now checked with an x of the reference as don't
care, free to take any value as it may in synthesis, and it decides whole,
so it was not split into its units. The lane keeps the stricter default. That the
pointers never pass the end rests on their wrap and on simulation (see
Known issues), and `tools/README.rst` gives the checker's settings.

| Check | Result | Compare points | Time | Peak memory | Make target |
|---|---|---|---|---|---|
| Routed lane of commit d47b7f5, three threads, inside `make pnr` | equivalent | 10,723: 1,635 outputs and 9,088 pins of the 154 RAM macros | 401 s | 11.8 GB | `make pnr` (`make eq`) |
| Routed top of commit d47b7f5, three threads, inside `make pnr` | equivalent | 2,303: 121 outputs and 2,182 input pins of the two lane boxes | 219 s | 9.8 GB | `make pnr` (`make eq`) |
| Routed lane of commit abce1e8, two threads | equivalent | 10,723: 1,635 outputs and 9,088 pins of the 154 RAM macros | 293 s, beside the top's layout | 10.9 GB | `make eq PNR_UNIT=bol_lane_border` |
| Routed top of commit abce1e8, three threads | equivalent | 2,303: 121 outputs and 2,182 input pins of the two lane boxes | 125 s | 9.7 GB | `make eq PNR_UNIT=bol_top` |
| Routed lane, soft release, two threads | equivalent | 10,723: 1,635 outputs and 9,088 pins of the 154 RAM macros | 498 s, beside the top's layout | 11.0 GB | `make eq PNR_UNIT=bol_lane_border` |
| Routed top, soft release, three threads | equivalent | 2,303: 121 outputs and 2,182 input pins of the two lane boxes | 135 s | 9.6 GB | `make eq PNR_UNIT=bol_top` |
| Routed lane, window release, two threads | equivalent | 10,723 | 832 s, beside the top's layout | 10.9 GB | `make eq PNR_UNIT=bol_lane_border` |
| Routed top, window release, two threads | equivalent | 1,931: 121 outputs and 1,810 input pins of the two lane boxes | 249 s | 9.1 GB | `make eq PNR_UNIT=bol_top` |

The rows of the border RTL before the window follow, with the history of
that layout.

| Block | Cells | Area (um2) | Setup WNS/TNS, WC | Hold WNS/TNS, WC | Setup WNS/TNS, BC | Hold WNS/TNS, BC | DRC, unrouted nets | Equivalence |
|---|---|---|---|---|---|---|---|---|
| `bol_lane_border`, border RTL, as `bol_lane_border__900e30309eb211e1` | 639,961 | 113,709.2 | +155.8 / 0 ps | +61.6 / 0 ps | +920.2 / 0 ps | +7.4 / 0 ps | 0, 0 | equivalent |
| `bol_top`, border RTL | 560,502 | 648,539.8 | +244.8 / 0 ps | +43.9 / 0 ps | +587.1 / 0 ps | +9.0 / 0 ps | 0, 0 | not proved: no answer (exit 2) in two attempts |

Cells and area count every placed cell but taps and fillers, after repair
and clock tree synthesis, and include the RAM macros (and, at the top, the
two lane blocks as two cells).

The lane synthesizes to 487,430 cells (98,149.5 um2, 85,904 registers, 154
RAM macros, estimate +25 ps) and is laid out on a die of 536 um square. Its
clock tree reaches its flops and macros between 576 and 682 ps at the slow
corner. Its layout steps took 42 minutes in all on three threads of the
loaded machine, with a peak of 7.7 GB in a step, and the check of `make eq`
(`make tool-eq PNR_UNIT=bol_lane_border`, two threads) proved the routed lane
equal to its RTL, with the 154 RAM macros compared at their pins, in about
8 minutes.

A first layout of the same lane netlist with the 5 um halo of the earlier
lane met setup and hold at both corners (WC +226.0 / +59.4 ps, BC +860.6 /
+10.1 ps) but left one router DRC violation: two of the qubit-to-check RAM
macros sat so that an M5 supply stripe jogged between them, and its VDD
and VSS pieces came 0.058 um apart. `syn/layout/config.mk` now gives the
lane a 6 um halo. The top was laid out against that first lane block too,
with the same top netlist: 555,827 cells, 648,062.5 um2, no DRC violation
or unrouted net, setup +216.8 ps and hold +26.0 ps at WC, setup +603.9 ps
and hold +4.5 ps at BC, so it passed `make pnr-check` as well. Its clock
tree reached the top's flops and the lane blocks' clock pins between 346.6
and 897.5 ps (skew 550.9 ps), and the repairs put in 90,045 hold buffers
after the tree (the most they may, with 84,192 endpoints short of the
20 ps margin) and 47,731 after global routing.

The top synthesizes to 381,691 cells (55,184.6 um2, 90,090 registers, the
border registers of both lanes among them, estimate +1 ps) with the two
lanes as boxes. Laid out with the lane block of the row above, its clock
tree reaches the top's flops and the lane blocks' clock pins between 400.2
and 923.6 ps (skew 523.5 ps), and the repairs put in 89,737 hold buffers
after the tree and 55,755 after global routing. Its layout steps took
10 minutes on six threads, with a peak of 7.7 GB in a step. `make eq`'s
check of the top (`make tool-eq PNR_UNIT=bol_top`) ended with no answer
(exit 2) twice: first with 1,426 registers left without a partner, and
then with `rst_n` held low for the first four cycles, because the top's
units take their reset from registers behind the port. The routed lane is
proved equal to its RTL, the routed top is not.

Every signal between a lane and the shared units now leaves a register and
enters one, so the paths across the border hold no logic, and the reset
reaches each lane from a register of the top and then a register of the
lane. On the RTL before the borders the top missed setup at the slow corner
by 352.5 ps on 41 endpoints, all across the border (the reset into the
lanes, lane inputs driven from across the die, readout registers fed by the
lanes). With the borders, setup at the slow corner met by over 200 ps in
every layout of the top. Hold took two more attempts. The first layout with
the borders, with a 20 ps hold margin at the top and the lane's inputs
timed like any other port, missed hold at the fast corner by 7.5 ps (total
-579 ps) on the lanes' round syndrome and credit inputs, which the top's
border registers drive with no logic between while the top's tree clocks
them up to about 45 ps before the lane's own input registers at that
corner. A 40 ps margin at the top made its repair stop at its buffer limit
and left -33.3 ps. The lane now repairs its inputs' hold inside the block,
against a minimum input delay of 50 ps before its reference register's
clock (`PORT_MIN_INPUT_DELAY`), and the top keeps the 20 ps margin; every
layout since has met hold at both corners.


### Unit by unit

`make pnr-unit` lays out the units of one lane, its BP pre-decoder, the
shared host-side units and the readout decoder one by one, each synthesized
on its own with the parameters that the layout build gives it, from the
same settings and SDC, and `make pnr-unit-check` and `make eq-unit` check
them. `make pnr-unit PNR_UNIT=bol_collector` (and likewise the two checks)
takes one unit. For these runs `syn/layout/port_timing.tcl` counts the port
delays from the clock at one of the unit's own flops, since every port of a
unit faces a flop of a neighbouring unit on the same clock tree. Every unit
is placed at 50% utilization and 0.60 placement density, except the
collector, which is placed at 35% and 0.45, and the whole BP pre-decoder
repairs hold with a 30 ps margin. `make pnr-unit` was not run on the
current RTL, whose code tables, collector, hash set, BP units, readout
decoder and table loader have all changed since the unit layouts of
release 1.0, so no unit figures are given here.

## Cells by unit

`make synth-cells` synthesizes the full build with its module borders kept,
so that the cells can be counted by unit. Logic is still optimised across
the borders. On commit 48bcd89 (the current RTL) the run gave 2,949,549
cells and 423,594 registers, 1.3% fewer cells than the flat run of
`make synth`, and its estimate met the clock by 10 ps, but its timing is
not that of the flat build and is not used as a figure of the design (its
whole-netlist timing, which the target does not judge, lists 508 endpoints
with negative slack that the flat run does not, the worst -322.2 ps from
the adjacency RAM's read register into a scoring engine's gather, across
the kept borders). RAM wrappers and FIFOs are counted in the unit that
holds them, the parts of a split unit are counted together, and each row
covers every instance in both lanes.

| Unit | Module | Instances | Cells | Flip-flops | RAM macros | Share |
|---|---|---|---|---|---|---|
| BP check processors | `bol_bp_proc*` | 64 | 853,396 | 145,866 | 0 | 28.9% |
| Scoring engines | `bol_score_engine` | 8 | 439,424 | 32,056 | 0 | 14.9% |
| Readout datapath | `bol_readout_lane` | 2 | 353,120 | 20,876 | 128 | 12.0% |
| Frame and syndrome tracker | `bol_tracker` | 2 | 268,070 | 13,750 | 0 | 9.1% |
| Selector | `bol_selector` | 2 | 260,920 | 37,288 | 0 | 8.8% |
| BP posterior store | `bol_bp_store` | 2 | 250,018 | 61,186 | 0 | 8.5% |
| Collector hash set | `bol_hash_set` | 2 | 99,334 | 9,982 | 0 | 3.4% |
| Class store | `bol_class_store` | 2 | 68,330 | 24,728 | 0 | 2.3% |
| BP table commit check | `bol_bp_check` | 2 | 56,020 | 8,080 | 0 | 1.9% |
| Collector walk and dispatch | `bol_collector*` | 2 | 43,140 | 6,768 | 0 | 1.5% |
| Table loader | `bol_table_loader*` | 1 | 41,919 | 9,989 | 0 | 1.4% |
| BP control | `bol_bp` | 2 | 38,018 | 172 | 0 | 1.3% |
| Lane glue | `bol_lane` | 2 | 37,968 | 324 | 0 | 1.3% |
| Lane border | `bol_lane_border` | 2 | 25,176 | 10,234 | 0 | 0.9% |
| Syndrome ingest | `bol_syn_ingest` | 1 | 20,068 | 9,121 | 0 | 0.7% |
| Correction output | `bol_cor_output` | 1 | 17,433 | 4,867 | 0 | 0.6% |
| Lane link | `bol_lane_link` | 2 | 17,398 | 11,588 | 0 | 0.6% |
| Code tables | `bol_code_tables` | 2 | 15,382 | 8,954 | 192 | 0.5% |
| Top-level glue | `bol_top` | 1 | 12,386 | 8 | 0 | 0.4% |
| Readout control | `bol_readout` | 1 | 10,419 | 248 | 0 | 0.4% |
| BP schedule and placement tables | `bol_bp_tables` | 2 | 9,526 | 5,022 | 144 | 0.3% |
| BP seed | `bol_bp_seed` | 2 | 4,910 | 724 | 0 | 0.2% |
| Commit | `bol_commit` | 2 | 3,110 | 768 | 0 | 0.1% |
| Host registers | `bol_host_regs*` | 1 | 2,956 | 701 | 0 | 0.1% |
| Termination control | `bol_term_ctrl` | 2 | 1,108 | 294 | 0 | 0.0% |
| Total | | | 2,949,549 | 423,594 | 464 | 100% |

On the soft release (89091b5) the same run gave 2,950,280 cells. The
timing changes of the current RTL moved the units by a few hundred to a
few thousand cells each: the hash set gained 2,400 cells and 192
registers for its kept pair copies, the ingest 366 cells and 109
registers, the table loader 1,800 cells, and the lane glue lost 1,500.

In the soft release's run, against the same run on the window release
(2,625,517 cells), soft reliabilities add about 320,000 cells, near the plan's estimate of about
300,000: 241,392 in the BP check processors (the class fetch, map and
limit of `bol_bp_proc_limit`, 237,794 cells in its 64 instances), 67,510
in the two class stores, 8,810 in the lane glue, and about 2,700 in the
host registers, the ingest, the border and the link.

BP takes about 41% of the build. Most flip-flops of its check processors
are their 128 message RAMs of 32 by 22 bits (8 by 22 in the layout build), which the RAM wrapper keeps in
flops because they are under its 4,096-bit limit.

## Known issues

Each line gives the failing test, missed target or missing feature and the
reason. `dv/known_failures.txt` holds the failing tests, with the message
each must fail with, so that `make test` counts them apart from new failures.

| Item | Reason |
|---|---|
| Top's equivalence check takes an x of the reference as don't care | `make eq` proves the routed top with every x of its reference free to take any value, because with the checker's stricter default it ended with no answer after 40 minutes and a two-hour run was stopped unfinished. The x comes from reads of the output FIFOs (36 entries) and the readout toggle queues (12) past their last entry, so the check does not show that such a read never happens; the pointers' wrap and the bound assertions in simulation do. The routed lane is proved with the stricter default |
| Lane proof at `W = 2` bounded and outside CI | The lane proof by parts at `W = 2` passes 80 cycles for one round from reset with one hash set event (both commits and the selection after them) and 27 cycles with every input free, in `make formal-full` only (25 tasks passed, 2,424 s on three jobs). The tracker's count of checks with score +1 is proved without a bound on the tracker alone (`MAX_QUBITS` 8, `MAX_GENS` 4, `make formal`) |
| Window streaming runs close to the round period | In `test_window_streaming` (layout build, `p = 0.1%` circuit-level noise, BP on) BP runs all 8 iterations in most rounds, so rounds under output stalls take about 630 cycles on average against the 533-cycle period and the probe rounds at the end of a shot start 130 to 230 cycles late. No round overruns, but BP's reserve cuts 46 to 57 rounds and the deadline stops a few, so the test compares the frame with the model's uncut decode only in shots with no cut; every beat is still compared with the model that follows the cuts. At `W = 1` the same noise gives the same BP load |
| Window engine area | The -1 bits need sixteen more 1,024:1 gather multiplexers per engine, so the engine alone grew from 40,770 to 48,753 cells (+21% area) at full size (`make synth-units`) |
| Soft ordering proof bounded | The proof that every soft round's decode slot holds its own frame's classes holds for 30 cycles from reset (three frames and their takes at 32 checks per lane), in `make formal-full` only (283 s). k-induction failed its step at depth 12 and PDR did not close in 23 minutes. The harness replaces `bol_lane` by a stand-in that starts the class store's copy as the lane does |
| Soft benefit thin at one target point and absent under circuit-level noise | At `W = 1`, `p = q = 0.3%` soft BP failed 83 shots against a limit of 91 (0.456 of hard), about one standard deviation inside the target; a second seed gave 0.472. Under circuit-level noise soft BP fails 0.95 to 1.03 times as many shots as hard BP, where the plan sets no target (`make model-soft`) |
| HAS_SOFT without BP refused by elaboration only | A build with `HAS_SOFT = 1` and `HAS_BP = 0` fails elaboration through a missing module, which was seen with Verilator; CI does not run that failing configuration |
| A buffered round starts 4 cycles after the lanes finish | The lanes' idle flags cross the border before the next start does, so a round waiting in the round buffer starts 4 cycles after both lanes are done, where it started in the same cycle before the borders (SPEC-RND-9). No target is affected: use case 2 streams at 533 cycles with no overrun, and use case 1 sends each round after the last status |
| Unit layouts not taken on the current RTL | `make pnr-unit` was not run on the current RTL, and the figures of release 1.0 were taken out (see Layout, Unit by unit) |
| Gate-level rounds of the 400-qubit code in two states only | The rounds tests of `make gate-sim` run on a compiled two-state model of the netlists, so an unknown value that reaches an output during a round cannot show there. The reset check and `make gate-sim-four-state`, the 13-qubit rounds, run in four states. Both passed on the current netlists. The four-state simulator ran the 13-qubit rounds at about 2.7 cycles per second on a quiet machine, so the 400-qubit rounds (33,619 cycles with those at `W = 2` and the soft ones) would take about 3.4 hours in it and were not run |
| Lane proof of SPEC-INV-2 and SPEC-INV-3 narrowed | The lane proof by parts holds the second commit and the rescore after it (80 cycles) only for one round from reset, with at most one fill or held-back lane of the hash set or one stretch of short output room, never both. With every input free it reaches 27 cycles, which hold the first selection but no commit. Either choice left free in every cycle made each step cost about twice the one before. The proof rests on the rules of the scoring engine and selector, which their own proofs show on the real units, is on one fixed code, and uses the hash-set stand-in, whose rules the unbounded hash set proof shows the real set keeps. |
| Readout toggle queue proof rests on an assumption | The proof that the twelve-entry queue never overflows assumes that at most ten toggles reach it after the last cycle in which it showed room (six from the lane's handling of seeds and commits, four for the border's round trip), which is read from the lane and the border and is not proved on the lane. A bound assertion checks the queue in every test |
| Output FIFO and toggle queue depths not powers of two | The output FIFOs hold 36 beats and the readout toggle queues 12, so their read pointers have unused values (up to 63 and 15). The pointers wrap at the last entry and reset to zero, so no read passes the end after reset, but the equivalence reference warns that such a read would give an unknown value, and a fault that corrupted a pointer would read past the array rather than wrap |
| CI close to its two-core limit | `.ci/run` took 5,019 s (84 minutes) on two cores of this machine against the limit of 90, with `make test` 3,036 s and `make mutants-ci` 1,469 s of it. The machine now runs the same code about 1.5 times as long as when the soft release took 3,187 s (see Runs on the current tree), so a slower machine, or other work on it, can take the run past 90 minutes; a run beside the layouts took 5,774 s |
| Full-size tests mostly outside CI | Use case 1 with BP, the BP iteration length, use case 4 on all 2,000 patterns, use case 3 on the 1,600-qubit code and the 196-operator readout run by `make test-bp-full`, `make test-case4-full`, `make test-case3-full` and `make test-readout-196`, so CI builds no full-size BP model. CI runs use case 3 with two shots on the 400-qubit code. |
| Mutant M46 waived | The fault changes only the reset value of the readout walk row, which the idle state overwrites before any walk; it is equivalent by reasoning. An eqy proof was tried and did not finish, because induction does not settle the readout state machine once the row is left unmatched. A second eqy attempt at the readout bench's small build left the partitions that hold the state machine undecided, and its PDR engine reported counterexamples that were not traced |
| `bol_top.v` and `bol_lane.v` past 600 lines | They stay whole (1,040 and 645 lines), because about 90 lines of each are logic and the rest are ports, declarations and instances; the top names every border signal of each lane's link and block |
| Slew limits exceeded at the lane blocks' pins | The final report of the routed top lists 284 pins past their maximum slew, 205 of them at the lane blocks' pins, most on the BP table bus (`ext_wr_data`), the worst 618 ps over the 320 ps limit at a buffer input and 548 ps at a lane pin, and the lane lists 7, all at hold buffers (worst 77 ps over). Setup and hold are met with those slews, but the lane view's timing model is used past its range there. `make pnr-check` judges setup, hold, DRC and unrouted nets, not slew |
| Size | BP takes about 610,000 cells per lane with soft reliabilities and the readout decoder about 353,000 in all, mostly the 64-slot check decode of the walk into 1,024 checks per lane, so the full build is about 2.99 million cells against the plan's 0.9 million (see Cells by unit) |
| BP_PRIOR reset of 16 | It was chosen on the tuning seeds after a prior of 32 missed both BP targets there. A second seed set, apart from that choice, meets the use case 4 ratio at 16 as well, but no prior other than 16 and 32 was tried, so 16 is not shown to be the best value |
| Schedules of codes that are not hypergraph products | The schedule compiler stops its search for them on a time limit, so their schedule length can depend on machine load |
| Selector masks held in flops, not in a RAM | Up to four engine results write them in one cycle. This costs about 8 kbit of flops per lane at full size |
