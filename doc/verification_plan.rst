Verification plan
=================

Bollard-SSF is verified at the top level by a cocotb 2.1 testbench that
drives all four ports and compares every output beat with a transaction-level
Python model. The model and the tests are written from the specification and
the interface document, never from the RTL. Where the two disagree, the
specification decides which one is fixed. Only the units that are hardest to
reach from the ports have a testbench of their own.

Testbench
---------

The testbench runs ``bol_top`` on Verilator with ``--assert``, from
``rtl/bol_lean.f`` for the builds without BP and readout and from
``rtl/bol_full.f`` for the others, so the bound checkers of ``dv/sva`` run in
every top-level test and fail it on the first violated property. It is made of these parts:

- Port models drive the AXI4-Lite register port, the AXI4 table port and the
  syndrome stream, and take the correction stream. Each one can insert
  random gaps, delays and ready-low cycles.
- The host driver loads a code through the table port as software would,
  with the entries in random order and split into random bursts.
- The model predicts every round from the code, the frame, the measured
  syndrome and the parameters latched for the round.
- The scoreboard checks every correction and status beat of every round
  against the model, in order.

The scoreboard compares, for every round, each lane's correction beats, the
status beat positions (X then Z, last in the round), the round number, the
flip count, the stop code and the zero BP fields. The cycles-used field is
never compared for equality. When a lane reports DEADLINE after ``k`` flips,
the model must have planned at least ``k`` flips and must allow a cut there,
the RTL's flips must be the model's first ``k``, the model's frame takes only
those flips, and the cycles used must lie between ``D - G`` and ``D`` plus
the number of cycles the output was stalled (``G`` is read from FEATURES).
In every decoded round without an output stall, the Z status beat must come
at most ``D`` cycles after the last syndrome beat, and a round answered ZERO
on both lanes on an idle block must be answered within 40 cycles.

The frame is seen at the ports only through its syndrome. A probe round, a
frame whose measured syndrome equals the syndrome of the model's frame, is
answered ZERO on both lanes only when the block's frame syndrome equals the
model's. Several tests send one after a critical step.

Each lane of ``bol_top`` is the hard block ``bol_lane_border``, which puts
a register on every port of its ``bol_lane`` in both directions, resets the
lane from a register of its own and counts the free entries of the lane's
output FIFO as credits (SPEC-RND-9, SPEC-OUT-4, SPEC-RST-4). The top holds
a ``bol_lane_link`` for each lane with the registers of the shared side. The
shared units mask the lanes' flags for ``BOL_BORDER_SETTLE`` (4) cycles
after a round start, a clear or a check, until the lanes' answer has come
back. The lanes leave reset in the third cycle in which ``rst_n`` is high
and the shared units in the fourth. The testbench's lane probes therefore
reach each lane as ``u_x_lane.u_lane`` and ``u_z_lane.u_lane``.

The tests of one module run in one simulation, one after another. A load of
the 400-qubit code with its BP tables takes about 21,000 cycles, so a test
that starts by loading exactly the tables of the simulation's last clean
load keeps that load instead of resetting the block and loading it again.
Reset does not clear the tables (Bollard-SSF interface, Reset), but it
does clear CODE_VALID, so the testbench reaches the state that reset and a
load would leave without a reset. It keeps a load only when no table burst
was sent since, ``rst_n`` is high, every valid input is low, STATUS holds
CODE_VALID and IDLE alone once the last test's rounds have drained,
VIOLATION is zero and the five geometry registers hold the load's values.
It then issues FRAME_CLEAR, writes the reset value of every per-round
parameter and of IRQ_ENABLE, sends a zero syndrome, which must be answered
ZERO on both lanes, issues COUNTER_CLEAR and clears every ERRORS bit. The
status beats of the zero syndrome give the next round number, which the
models of the test start from. A load is kept by the tests that open with
``open_bench`` in ``test_corners`` and ``test_reset`` and ``open_code`` in
``test_bp`` and ``test_readout``, and by use case 5 for its first code. The
tests of reset, of the table port and of reloads still reset and load
as before, and a test that runs alone always does.

Four builds are tested. Each test module names the build of each of its
tests, and a test that needs a build reads SIZE and FEATURES and fails on any
other.

.. list-table::
   :header-rows: 1
   :widths: 12 20 68

   * - Build
     - Size
     - Content
   * - ``full``
     - 2,048 qubits, 1,024 generators, four engines
     - The lean build, without BP and readout
   * - ``test``
     - 512, 256, two engines
     - The lean build at test size, for every code up to the 400-qubit
       product code
   * - ``bp``
     - 512, 256, two engines
     - The layout build: BP and the readout decoder with ``MAX_LOGICALS`` 64
   * - ``full_bp``
     - 2,048, 1,024, four engines
     - The full build: BP and the readout decoder with ``MAX_LOGICALS`` 256

Running the tests
-----------------

``make test`` runs every suite of the table below through
``dv/run_tests.py``, counts the test cases from their result files and ends
with the line ``tests: N passed, M failed``. A skipped test, a suite that
leaves no result, a suite that exits with an error but no failed case and a
top-level model that does not build all count as failures. A test listed in
``dv/known_failures.txt`` that fails with the message given there, and with
no second problem, is counted as a known failure and does not fail the run.
You run one suite alone with ``--only``.

.. code-block:: sh

   make test
   python3 dv/run_tests.py --build build/test --only lane --only top
   python3 dv/run_tests.py --build build/test --only commit --no-coverage

The three top-level models of CI (``test``, ``bp`` and ``full``) are each
built once, into ``build/test/models``, before the top-level suites that use
them start. The fourth, ``full_bp``, is built only by the make targets that
run outside CI (see CI and full set). The runner then starts suites in the
order of the table as cores come free. It counts only the cores that the
process may run on, so ``taskset`` limits it, and gives each suite one core:
the simulations are single-threaded, unit benches build with one make job,
and a top-level model builds with one make job per four cores. ``--jobs`` sets the number of
cores.

Every Verilator build of ``make test`` other than the full-size model
carries line, branch and cover-point coverage (``--coverage-line
--coverage-user``) and every such simulation writes its own coverage file,
so that ``make coverage`` only merges the data of that run (see Code
coverage below). ``--no-coverage`` builds without it, for a
quicker run of a few suites. The suites on the team simulator count no
coverage. When ``ccache`` is installed, the C++ compilations of all models
go through it, and the Verilator run-time files, which every model compiles,
are built once.

.. list-table::
   :header-rows: 1
   :widths: 14 40 46

   * - Suite
     - Runner
     - Configurations run by ``make test``
   * - model
     - ``pytest dv/model/tests``
     - All model tests
   * - score_engine
     - ``make -C dv/unit/score_engine``
     - Rank table tests, then the engine at ``MAX_GENS`` 1024
   * - collector
     - ``dv/unit/collector/run.py``
     - ``MAX_GENS`` x engines 64x1 and 64x4, and at 300x2 only the tests
       that fill the set, which run only where ``MAX_GENS`` is above 256.
   * - selector
     - ``dv/unit/selector/run_selector.py``
     - 64 generators with 1, 2 or 4 engines (64x1, 64x2, 64x4)
   * - commit
     - ``dv/unit/commit/run_commit.py``
     - One build, from random initial flop values
   * - host_regs
     - ``dv/unit/host_regs/run.py``
     - full (lean), small (400 qubits and 192 generators with BP and
       readout, ``MAX_LOGICALS`` 64, which the register file alone can take)
       and readout (full size with BP and readout, ``MAX_LOGICALS`` 256)
   * - ingest
     - ``dv/unit/ingest/run.py``
     - full (with readout), lean (without) and small (256 qubits and
       ``MAX_GENS`` 100 with readout, so that the last word of a part is
       partial)
   * - loader
     - ``dv/unit/loader/run.py``
     - small4, small2, odd1 and bp (256 qubits with BP and readout,
       ``MAX_LOGICALS`` 128). The full-size loader runs only when named.
   * - cor_output
     - ``dv/unit/cor_output/run.py``
     - One build, with readout
   * - readout
     - ``dv/unit/readout/run.py``
     - small (128 qubits, 64 checks, ``MAX_LOGICALS`` 256) and layout (512,
       256 and 64). full (2,048, 1,024 and 256) runs only when named.
   * - bp_check
     - ``dv/unit/bp_check/run.py``
     - small (256 qubits, 256 generators), with 20 random fault trials.
       mid (384 and 384), full (2,048 and 1,024) and floor (256 and 64,
       the check limit test alone) run only when named.
   * - bp_smoke
     - ``dv/unit/bp_smoke/run.py``
     - One build
   * - lane
     - ``dv/unit/lane/run.py``
     - engines2 and tracker (engines1, engines4, tracker_full and full run
       only when named)
   * - bp
     - ``dv/unit/bp/run.py``
     - small (``MAX_QUBITS`` 512, ``MAX_GENS`` 256, four rows per bank),
       about ten minutes; rows2 (256 and 256, two rows per bank) and full
       run only when named
   * - top_bp
     - ``dv/tb/run.py --suite ci --only-build bp --exclude-module test_readout``
     - The top-level tests other than the readout tests that their modules
       put on the ``bp`` build: the BP wiring smoke, eleven of the thirteen
       ``test_bp`` tests (use case 4 at 100 patterns among them), four
       of the ``test_border`` tests and
       ``test_reset::test_reset_while_bp_iterates``
   * - top_readout
     - ``dv/tb/run.py --module test_readout --only-build bp``
     - The ``test_readout`` tests that their module puts on the ``bp`` build
   * - top_case3
     - ``dv/tb/run.py --module test_readout --testcase
       test_case3_logical_outcomes --build bp``
     - Use case 3 at two shots on the 400-qubit code
   * - top_corners
     - ``dv/tb/run.py --module test_corners --only-build test``
     - The corner tests of the test-size build
   * - top
     - ``dv/tb/run.py --suite ci --only-build test --exclude-module test_corners``
     - Every other top-level test that its module puts on the test-size build
   * - top_full
     - ``dv/tb/run.py --module test_usecases --only-build full``
     - Use cases 1 and 5 on the full-size build (``test_case1_latency`` and
       ``test_case5_reload``)
   * - top_full_corners
     - ``dv/tb/run.py --suite ci --only-build full --exclude-module test_usecases``
     - The other tests of the full-size build (``test_hash_set_burst``,
       ``test_sweep_fallback::test_sweep_after_commit`` and
       ``test_limits::test_decode_at_build_limits``)
   * - top_sim
     - ``make tool-sim-top``
     - Six top-level tests in four simulations, one per test module, on the
       team simulator (see ``tools/README.rst``):
       ``test_zero_syndrome_latency``, ``test_register_access``,
       ``test_first_cycle_after_reset``, ``test_reset_during_output``,
       ``test_random_handshakes`` and ``test_case2_streaming``

You build and run top-level tests with ``dv/tb/run.py``. It rebuilds only
when a source or an option has changed, and writes each run's results under
the folder given by ``BUILD_DIR``.

.. code-block:: sh

   export BUILD_DIR=$PWD/build/tb
   python3 dv/tb/run.py --suite ci
   python3 dv/tb/run.py --suite usecases
   python3 dv/tb/run.py --module test_corners --testcase test_exact_ties,test_flip_cap
   python3 dv/tb/run.py --build full --module test_corners --testcase test_hash_set_burst
   python3 dv/tb/run.py --suite ci --coverage

``--suite ci`` runs every ``test_*.py`` module of ``dv/tb`` and
``--suite usecases`` only ``test_usecases``. ``--module`` (repeatable) and
``--testcase`` (a comma-separated list) select single tests,
``--exclude-module`` leaves a module out, ``--build`` forces one build for
every selected test, ``--only-build`` keeps only the tests of one build,
``--seed`` changes the stimulus seed, ``--waves`` writes a trace and
``--no-checkers`` leaves out the bound checkers, with a warning.
``--run-dir`` puts the run folders apart from the model, as ``make test``
does. ``test_reset::test_random_initial_state`` gets its
plusargs (``+verilator+rand+reset+2 +verilator+seed+7``) from its module and
fails when they are missing. The last line of a run reads
``N passed, M failed``.

With ``--coverage`` the runner uses separate coverage builds (folders
ending in ``_cov``) and leaves a ``coverage.dat`` in each run folder.

Code coverage
~~~~~~~~~~~~~

``make coverage`` measures the line and branch coverage of the shipped
design files (``rtl/*.v`` and ``rtl/*.vh``, not the RAM models of
``rtl/sim`` and not ``dv/``) over every Verilator run of the last
``make test``: unit benches and top-level tests of all builds together. It
merges the coverage files under ``build/test`` with ``verilator_coverage``
and folds instances, builds and runs together, so a line or branch counts as
covered when any run reaches it. When ``build/test`` holds no finished
instrumented run of every suite (``make test`` writes ``finished.txt`` at
the end of one), or its data is older than a design file or a checker, it
runs ``make test`` first.

.. code-block:: sh

   make test coverage
   python3 dv/cover/report.py --data build/test

A line is a source line that a Verilator line point spans, and a branch is a
Verilator branch point (each arm of an ``if``, ``case`` or ``?:``). The
report prints the covered lines and branches of each file and in total, and
writes the merged data, sources annotated with their counts and a list of
every unreached line, branch and cover point to ``build/test/coverage``. It
fails when:

- fewer than 90% of the lines, or of the branches, are covered;
- a design file has no coverage point in any run;
- an exclusion matches no line, or no coverage point;
- a ``cp_`` cover property of a bound checker (``dv/sva``) was never hit, or
  is in no run because its checker was not bound;
- no ``cp_`` cover point is found at all.

The unit benches and the ``test`` and ``bp`` top-level models are
instrumented. The full-size models (``full`` and ``full_bp``), whose builds
and simulations are the longest of the run, are not, to keep CI within the
time of two cores (``COVERAGE_MODELS`` in ``dv/run_tests.py``). A line
that only a full-size build elaborates therefore has no coverage point and
does not count. The checkers, benches and RAM models are left out of line
and branch coverage by ``dv/cover/coverage.vlt``, and their cover
properties are kept.
``dv/cover/top.vlt`` also leaves the score engine, the selector, the
hash set and the RAM wrapper out of the top-level models. Coverage of their
per-generator and per-subset loops made the test-size model 128 MB of C++
in 204 files, against 35 MB in 41 without coverage. With these four left
out, the instrumented ``bp`` model is 62 MB in 76 files, against 56 MB in
77. Those four files are counted from their unit benches (score engine,
selector and collector).

Exclusions are kept in ``dv/cover/exclusions.tsv``, one per line, with
three tab-separated fields: the design file, the source text of the line
with leading and trailing white space removed, and the reason. Every
coverage point on a line of that file with exactly that text is excluded.

CI and full set
~~~~~~~~~~~~~~~

CI runs ``bash .ci/run`` in a fresh clone. It installs ccache and the Python
packages, then runs ``make lint``, ``make test``, ``make elab``,
``make coverage``, ``make formal`` and ``make mutants-ci`` in this order
and prints the time of each. A failed target fails the run at its end, so
the later targets still report. ``make coverage`` is skipped, and counted as
failed, after a failed ``make test``. ``make ci`` runs the same targets
in the same order but stops at the first that fails. CI aims at 30 minutes
on eight cores and must end within 90 minutes on two
(``taskset -c 0,1 bash .ci/run``).

Every runner takes its number of parallel jobs from the cores that the
process may use, so ``taskset`` limits the whole run:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Target
     - Parallel jobs
   * - ``make lint``
     - One build per core, the three builds side by side.
   * - ``make test``
     - One suite per core (``dv/run_tests.py``), and one make job per four
       cores in each top-level model build.
   * - ``make formal``
     - One task per core (``FORMAL_JOBS``).
   * - ``make mutants-ci``
     - One mutant per core, each built with one make job.

Each target runs under a wall-clock limit, and no target runs past 7,200
seconds from the start of the run (``CI_LIMIT``), so a hang fails CI
instead of holding it. A target that reaches its limit is ended with all
its processes and reported as timed out.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Target
     - Limit (s)
     - Inner limits
   * - ``make lint``
     - 900
     -
   * - ``make test``
     - 6,000
     - 2,700 s per suite (``BOL_SUITE_TIMEOUT``). A suite past it is ended
       and counts as failed.
   * - ``make elab``
     - 600
     -
   * - ``make coverage``
     - 900
     -
   * - ``make formal``
     - 2,400
     - 540 s per task (``FORMAL_TIMEOUT``), which ends a task first.
   * - ``make mutants-ci``
     - 2,400
     - 2,200 s for the whole run (``MUTANTS_BUDGET``). Rows not decided
       within it fail the run.

``make test`` is the CI set and runs every suite above, with use case 1 at
300 rounds on the full-size lean build, use cases 2 and 5, use case 3 at two
shots on the 400-qubit code of the ``bp`` build and use case 4 at 100
patterns. ``make coverage`` adds no simulation when ``make test`` has run.
``make mutants-ci`` runs the unmutated baseline of a top-level test on the
model that ``make test`` built, when that model is up to date for the
current sources, so CI builds each top-level model for the baseline only
once.

The unit benches whose simulations are short next to their builds are
compiled at ``-O0`` (``QUICK_BUILDS`` in ``dv/run_tests.py``). The lane
bench is one of them: its suite (``dv/unit/lane/run.py engines2 tracker``
with the coverage flags of ``make test``) took 272 s of CPU at ``-O0``, 313
s at ``-O1`` and 562 s at ``-O2``, run side by side, with 20 s and 3 s of
simulation at the first two levels. The BP bench is not: at ``-O0`` its
simulation alone had taken 371 s when it was stopped, against 254 s for the
whole suite at ``-O1``. Every other model, the top-level ones included, is
compiled at ``-O1`` (``BOL_OPT_FAST`` sets another level for
``dv/tb/run.py``). The default ``-Os`` of the simulator's make files took
about twice as long as ``-O1`` on the largest files of the full-size model
and did not finish the input settle function of the lane bench in 4 minutes
of CPU, which ``-O1`` compiled in 11 s.

The options were compared again on the ``test`` model with coverage, built
with one make job, by running ``top_corners`` on each build at the same
time as the others:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Options
     - Build CPU (s)
     - ``top_corners`` CPU (s)
   * - ``-O1``
     - 229
     - 107 and 87
   * - ``-O2``
     - 366
     - 102
   * - ``-Os``
     - 287
     - 121
   * - ``-O1 --x-assign fast``
     - 224
     - 84
   * - ``-O1 --threads 2``
     - 185
     - 247

The two ``-O1`` figures come from the two groups of runs, ``-O2`` and
``-Os`` from the first and ``--x-assign fast`` from the second. ``-O2``
saves less on the simulations than it adds to the build, and ``-Os`` loses
on both, so every top-level model stays at ``-O1``. ``--x-assign fast``
gains less than the spread between runs and would give every X assignment
of the RAM models one constant value, so the builds keep ``unique``. With
``--threads 2`` the model threads spin while they wait, so a suite takes
more than twice the CPU time.

Measured CI time
~~~~~~~~~~~~~~~~

On the window release, ``.ci/run`` was run twice on two cores of the
eight-core machine, each in a clean clone with an empty HOME and a cold
ccache (``env -i PATH=$PATH HOME=<empty> taskset -c <two cores>
.ci/run``). The machine ran layouts, full-size simulations, a full formal
run and the other CI run beside them, with a load average of 7 to 8, so
both runs are slower than on an idle machine.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Target
     - Two cores, commit b33e159 (s)
     - Two cores, commit 0d28b04 (s)
   * - ``make lint``
     - 144
     - 124
   * - ``make test``
     - 3,302, failed
     - 3,324
   * - ``make elab``
     - 17
     - 12
   * - ``make coverage``
     - skipped
     - 2
   * - ``make formal``
     - 478
     - 486
   * - ``make mutants-ci``
     - 1,692
     - 1,829, failed
   * - ``.ci/run`` in all
     - 5,637, failed
     - 5,780, failed

In the run of b33e159, ``make test`` passed 659 tests and failed
``top_sim``: the team simulator (``tools/``) rejected the lane link
checker's sequences in an expression, which 0d28b04 replaced with plain
flags. ``make coverage`` was therefore skipped. ``make mutants-ci`` settled
all 63 rows (57 killed, 5 proved equivalent, M46 waived) in 1,692 s of its
1,800 s budget. The run of 0d28b04 passed its first five targets, with 665 tests,
coverage 98.1% of lines and 99.1% of branches and 46 of 46 cover points,
and 14 formal tasks. Its ``make mutants-ci`` spent the 1,800 s budget of
that commit with 62 rows decided (57 killed, 4 equivalent by their
recorded proofs, M46 waived); M39's test, which runs before its recorded
proof is read, was cut at the budget and left it undecided, so the run
failed after 5,780 s (96 minutes). The budget is now 2,200 s (commit
d1abbc0). Both two-core runs thus took longer than the 90 minutes that CI
may take on two cores, on a machine loaded by layouts, the four-state
gate-level run, a full formal run and each other. ``make mutants-ci`` was then run again alone in the same clone at d1abbc0
on two cores of the machine once the other runs had ended, with the
compiler cache that the failed run had filled, and passed all 63 rows in
899 s (57 killed, 5 equivalent by their recorded proofs, M46 waived).

No eight-core run was made on the window release. The earlier runs below
give the eight-core figures of the tree before the window.

Before the window, ``.ci/run`` was run on the tree of commit 97b7fcf in a
clean clone with an empty HOME and a cold ccache, on an eight-core machine that
also ran two layouts, an equivalence check and full-size simulations, so
its times are longer than on an idle machine. Every target passed: 583
tests, coverage 98.1% of lines and 99.0% of branches with 40 of 40 cover
points, 14 formal tasks, and the mutant table with 38 killed, 3 proved
equivalent and 1 waived. A two-core run of this tree was not made. The last
two-core run, before the lane borders, took 2,063 s, and the lane border
tests and the window model's tests add about 180 s of one core's time to
``make test``.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Target
     - Two cores, before the lane borders (s)
     - Eight cores, loaded, commit 97b7fcf (s)
   * - ``make lint``
     - 86
     - 101
   * - ``make test``
     - 1,353
     - 1,203
   * - ``make elab``
     - 4
     - 10
   * - ``make coverage``
     - 1
     - 2
   * - ``make formal``
     - 196
     - 196
   * - ``make mutants-ci``
     - 421
     - 526
   * - ``.ci/run`` in all
     - 2,063 (34 minutes)
     - 2,043 (34 minutes)

The runs before the lane borders passed every target too. ``make test``
passed 535 tests with none failed (2,652 s of CPU over its suites in the
two-core run), ``make
coverage`` counted 2,028 of 2,070 lines (98.0%), 1,006 of 1,016 branches
(99.0%) and 36 of 36 cover points, ``make formal`` passed its 14 tasks,
and ``make mutants-ci`` killed 38 rows, found 3 proved equivalent (M21,
M24 and M39) and 1 waived (M46). On the RTL before the lanes' idle
register and the syndrome ingest's change, the tree took 3,082 s on two
cores of an eight-core machine and 1,253 s on all eight.

Before the cuts described in "Top-level suites after the load cuts", the
released tree took 5,553 s on two cores (``make test`` 4,296 s) and
2,199 s on eight. A run on six cores of the same commit as the two-core
run passed ``make test`` in 734 s and ``make formal`` in 145 s, and then
stopped in ``make mutants-ci`` when the machine's disk filled with the
layout runs of the team.

The earlier cuts, which took the two-core run of the tree before them from
116 to 93 minutes, were these. The collector bench at 1,024 generators left CI, and
at 300 generators only its set-filling tests stayed. The top-level models
and the lane and BP benches are compiled at ``-O1``. ``test_random_codes``
of the BP bench runs each of its nine codes three times instead of five,
and the BP check bench runs 20 random fault trials instead of 60; in both
suites every line, branch and cover point hit before is still hit. Lint
runs its three builds side by side, ``make mutants-ci`` runs the baseline of
a top-level test on the model of ``make test`` and starts its longest rows
first, and M35 is killed by a shorter test.

CPU profile of make test and make mutants-ci
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The profile that replaces the earlier per-suite figures was taken on
commit ead2843 (the soft port in the RTL, before the soft tests of the host
registers and the ingest were merged), with ``taskset -c 5-7 make test``:
three cores of the eight-core machine, a cold compiler cache, and a load
average of 4 to 6 with other work on the other cores. CPU
time is user plus system time of each suite with every process it waited
for, as ``dv/run_tests.py`` prints it and writes to ``times.tsv``; the
per-test figures are the wall times in the cocotb result files. The run took
1,243 s of wall time and 3,300 s of CPU in its suites (3,299 s for the whole
``make test``), and passed 645 tests. The 20 that failed were five tests of
the host register bench in each of its four configurations, whose RTL had
already gained the soft registers while the bench had not (fixed by the
merge b227448). The CPU figures of the earlier runs, 7,982 s and 7,785 s
over the suites, were taken on a machine loaded with layouts and full-size
runs, where every simulation ran two to three times slower; they are
superseded by this table.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Suite or model build
     - CPU (s)
     - Wall (s)
   * - ``top_bp``
     - 526
     - 606
   * - ``collector``
     - 315
     - 338
   * - ``build_full``
     - 276
     - 277
   * - ``build_bp``
     - 220
     - 220
   * - ``top_readout``
     - 199
     - 200
   * - ``top``
     - 176
     - 230
   * - ``bp``
     - 173
     - 203
   * - ``loader``
     - 168
     - 170
   * - ``top_full_corners``
     - 158
     - 206
   * - ``build_test``
     - 156
     - 157
   * - ``top_full``
     - 118
     - 118
   * - ``lane``
     - 106
     - 113
   * - ``selector``
     - 87
     - 89
   * - ``bp_check``
     - 83
     - 84
   * - ``score_engine_single``
     - 77
     - 92
   * - ``top_sim``
     - 68
     - 85
   * - ``top_corners``
     - 66
     - 67
   * - ``readout``
     - 64
     - 65
   * - ``bp_smoke``
     - 60
     - 61
   * - ``score_engine``
     - 58
     - 65
   * - ``model``
     - 57
     - 56
   * - ``ingest``
     - 36
     - 49
   * - ``host_regs``
     - 20
     - 29
   * - ``top_case3``
     - 19
     - 19
   * - ``cor_output``
     - 10
     - 15
   * - ``commit``
     - 4
     - 6

The three model builds took 652 s (20%), the top-level suites 1,334 s
(40%) and the unit benches and model tests the rest. The largest single
tests were ``test_window_usecases::test_window_streaming`` (133 s of
``top_bp``), ``test_usecases::test_case1_latency`` (104 s of ``top_full``),
``test_bp::test_loader_refuses_bad_schedules`` (77 s, six loads of the
400-qubit code with BP tables), ``test_window_usecases::test_window_latency``
(67 s), ``test_limits::test_decode_at_build_limits`` (55 s),
``test_corners::test_hash_set_burst`` (53 s), ``test_bp::test_case4_bp_matches_model``
(41 s), ``test_usecases::test_case2_streaming`` (40 s) and the two seed-cut
sweeps of ``test_bp`` (39 s and 26 s). In the collector bench, whose 315 s
are 259 s of simulation, ``test_set_fills_with_write_in_flight`` at 300
generators (46 s) and ``test_random_epochs`` (22 s and 23 s) lead.

Cuts of ``make test`` made on this profile, each checked by comparing the
coverage data of the changed run point by point with the run before it
(every line, branch and cover point hit before is still hit):

- ``test_window_streaming`` streams 10 shots (100 rounds) in CI, and the
  plan's 20 in ``make test-window-streaming-full`` (below). Simulated time
  186,255 ns against 328,675 ns, about 55 s of CPU less.
- ``seed_cut_sweep`` of ``test_bp`` sweeps about 20 deadlines a pass
  across the seed instead of 40, with and without output stalls as before.
  Its two tests took 5.5 s and 16.5 s against 25.8 s and 39.2 s, and still
  cut 22 and 24 rounds inside the seed.
- A cut of ``test_random_epochs`` of the collector bench from 25 to 15
  epochs per block was tried and left out: with the random stream it
  changed, the 64x1 run simulated longer (18,277 ns against 16,377 ns).

``make test`` after these cuts, on the merged tree (b227448 with the cuts),
is given at the end of this section.

``make mutants-ci`` was profiled on the merged tree with the runner's new
CPU accounting: each row's detail ends with the CPU seconds of its builds
and runs, each baseline line gives its own, and the run ends with its
wall-clock and CPU time. A first run with ``taskset -c 5-7`` (three mutants
at once) beside another ``make test`` on the same three cores took 1,082 s of
wall time and 1,569 s of CPU: 1,234 s in the 63 rows and the rest in the
baselines and the runner. The rows that build a top-level model took: M33
(``bp`` build) 247 s, M64 and M66 107 s each (the first ``test`` builds of
the run, made side by side before the cache held any), M62 52 s, M59, M60
and M67 46 s, M63 and M65 40 s. The lane bench rows, which still build in
the mutant's own tree, took 94 s (M02), 28 s and 26 s; every other unit row
took 2 to 18 s, and the ten loader rows 6 to 7 s each.

The runner then starts the longest row of each top-level build first, the
unit rows after it and the other top-level rows last. A second run, on the
same tree (b227448 with commit d7861e9 and the ordering) with an empty
compiler cache, again with three mutants at once beside a ``make test`` on
the same three cores, took 1,181 s of wall time and 1,698 s of CPU: 386 s
in the baselines of the 16 places that the rows name, 725 s in the nine
top-level rows (M33 on the ``bp`` build 259 s, M66, the first ``test``
build, 113 s, and the other seven 44 to 60 s), 519 s in the 49 unit rows
(the lane bench rows 98, 34 and 33 s, the rest 2 to 36 s) and 64 s in the
five rows whose proofs are stale (below). Both runs decided 57 rows killed
by their named tests and M46 waived.

Before the change, ``dv/mutants/results.tsv`` records 75 s for each loader
row, 40 to 44 s for each host register row and 84 to 368 s for each
top-level build. Every model of a mutant held the absolute paths of the
mutant's own copy of the tree in its assertion messages, so ccache could
serve only the C++ files without an assertion. A top-level model built
after an unmutated one of the same size took 39 to 41 s of wall time with
the paths relative to the tree (M63 and M64) and 64 s with the absolute
paths (M65), both on a warm cache, and a loader row 6 s against 75 s.

Rows whose proof is recorded for the current inputs are reported
equivalent in CI without running their test. On the merged tree none of
the five proofs (M21, M24, M39, M48 and M52) matches: the soft-port
commits changed ``bol_defs.vh``, which every proof's fingerprint covers, so
``make mutants-ci`` fails on these five rows until ``make mutants-prove``
is run and its record committed. The other 58 rows were decided (57
killed, M46 waived), each by its own named test.

``make test`` after the cuts was run on the merged tree (b227448 with
commits d7861e9 and a92becb) with ``taskset -c 5-7 make test BUILD=build/after``,
a cold compiler cache, and for its first 21 minutes beside the second
``make mutants-ci`` run above on the same three cores. It took 1,902 s of
wall time and 3,863 s of CPU in its suites: models 327 s (``full``), 267 s
(``bp``) and 194 s (``test``), ``top_bp`` 539 s, ``collector`` 376 s,
``top_readout`` 224 s, ``bp`` 205 s, ``loader`` 200 s, ``top_full_corners``
and ``top`` 197 s each, ``top_full`` 145 s, ``lane`` 134 s, ``selector`` 111
s, the other suites under 100 s each. It ran 710 tests, 45 more than the
profile run (the soft tests of the host register and ingest benches), and
passed 697. The 13 failures are the soft feature's work in progress, not
these cuts: ``test_ports::test_register_reset_values`` and
``test_register_access`` (top level and team simulator), which find the new
soft registers at addresses they expect unmapped, and five soft tests of the
ingest bench in each of two configurations, which the bench reports as
skipped. ``make coverage`` on it counted 2,265 of 2,308 lines (98.1%), 1,086
of 1,096 branches (99.1%) and 50 of 52 cover points; the two missed,
``cp_soft_refused`` and ``cp_soft_frame_framing``, came with the merge. Its
CPU figures are not comparable with the profile run's: the suites that these
cuts did not touch took 5 to 20% more CPU beside the mutant run (the
collector 376 s against 315 s). The simulated time of ``top_bp`` fell from
1,583,260 to 1,410,650 ns (11%).

With ``make test`` at about 3,300 to 3,900 s of CPU on three cores and
``make mutants-ci`` at about 1,700 s, the two come to 5,000 to 5,600 s of
CPU before ``make lint``, ``make elab`` and ``make formal``, which were not
measured in this work. The aim of about 6,000 CPU-seconds for the whole of
``.ci/run`` is therefore not shown met by this profile.

The whole ``.ci/run`` was then measured on the soft release (commit
80ca983, 75 mutant rows, 740 tests) in clean clones with an empty HOME and a
cold compiler cache, one run at a time on the otherwise idle machine. On
two cores (``taskset -c 0,1``) it passed in 3,187 s: ``make lint`` 99 s,
``make test`` 1,903 s, ``make elab`` 11 s, ``make coverage`` 2 s,
``make formal`` 232 s and ``make mutants-ci`` 938 s. On all eight it passed
in 1,503 s: 56, 936, 7, 2, 123 and 377 s. ``make test`` spent 3,728 s and
3,734 s of CPU in its suites, and ``make mutants-ci`` 1,692 s and 1,543 s,
so the whole run is about 5,700 CPU-seconds. On two cores the largest
suites were ``top_bp`` (812 s), ``collector`` (314 s), the ``full`` and
``bp`` model builds (277 s and 243 s), ``bp`` (234 s), ``top_readout``
(210 s), ``top`` (183 s), ``loader`` (162 s), ``top_full_corners`` and the
``test`` model build (158 s each). On eight cores ``make test`` waits on
``top_bp`` (774 s), which runs its 44 tests on one model in one process.

On commit e975c8d, which adds three reset tests and the use case tests'
second model of the uncut decode, the same two-core run passed in 3,278 s:
``make lint`` 117 s, ``make test`` 1,988 s (743 tests, ``top_bp`` 828 s),
``make elab`` 10 s, ``make coverage`` 2 s, ``make formal`` 240 s and
``make mutants-ci`` 919 s. Commit 41a248f, with the same RTL and test
code, passed the same run in 3,888 s: ``make lint`` 114 s, ``make test``
2,256 s (``top_bp`` 945 s), ``make elab`` 12 s, ``make coverage`` 1 s,
``make formal`` 278 s and ``make mutants-ci`` 1,225 s. No eight-core run
was made of either commit. On commit aafbc57, with the full build's timing
changes, the same two-core run passed in 5,008 s: ``make lint`` 159 s,
``make test`` 3,036 s (``top_bp`` 1,233 s, 5,918 s of CPU in the suites),
``make elab`` 13 s, ``make coverage`` 2 s, ``make formal`` 403 s and
``make mutants-ci`` 1,392 s. Its build folder held 13 GB at the end, 7.3 GB of it the builds of
settled mutants, and a run of the same tree on a disk with 13 GB free
stopped in ``make mutants-ci`` when the disk ran full. The runner now
clears a settled row's models and run folders (CI and full runs, below).
On commit 48bcd89, with that cleanup, the same two-core run on the
otherwise idle machine passed in 5,019 s: ``make lint`` 133 s,
``make test`` 3,036 s (``top_bp`` 1,269 s, 5,919 s of CPU in the suites),
``make elab`` 12 s, ``make coverage`` 2 s, ``make formal`` 365 s and
``make mutants-ci`` 1,469 s (2,656 s of CPU), and its build folder held
6.3 GB at the end. To find why these runs take longer than the soft
release's, ``dv/run_tests.py --only top_bp --jobs 2`` then ran in clean
clones of the soft release's commit 13840c8 and of the current tree side
by side, each on two cores of its own: the ``bp`` model build took 357 s
and 358 s, and ``top_bp`` 1,280 s (44 tests) and 1,296 s (45 tests),
against 243 s and 812 s in the soft release's own CI run. The same code
now runs about 1.5 times as long on this machine, so the growth comes from
the machine, not from the RTL or the tests.

Top-level suites after the load cuts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A profile of the top-level suites showed where their time goes. In
``top_corners``, 154,732 of the 284,730 simulated cycles (54%) were code
loads, in ``top`` 46%, and in ``top_bp`` and ``top_readout``, where every
load of the 400-qubit code with BP tables takes about 21,000 cycles, 66% and
77%. Most of the CPU time of a cycle is the simulator's. On the ``test``
model with coverage an idle cycle took 0.24 ms of CPU, a cycle of a load
0.33 ms with the earlier host driver and 0.28 ms with the present one, and
the ``bp`` model takes about 1 ms per cycle. The build of the ``test``
model took 219 s, against 126 s for ``top_corners``.

The cuts are therefore in the number of load cycles, and then in the
Python time of each one:

- A test keeps the last load of its simulation when it loads the same
  tables (see Testbench above). In 7 of the 19 tests of ``top_corners``, 5
  of the 6 of ``test_reset`` in ``top``, 4 of the 11 of ``top_bp`` and 6 of
  the 11 of ``top_readout`` the opening load is kept, and use case 5 keeps
  the 1,600-qubit code of use case 1.
- The host driver hands all the random bursts of up to 256 entries to the
  table port in one call. The port model writes a signal only when its
  value changes and awaits one clock edge per cycle, and the correction
  sink sleeps until ``tvalid`` rises while it holds ``tready`` high.
- The opening loads of ``test_corners`` and ``test_reset`` use the brisker
  port timing of the other bulk loads (``brisk``).

The port model draws the random burst lengths, gaps and response delays
from the same generators in the same order as before, so a load with the
same timing settings takes the same cycles. No test or check was removed.
In each suite with coverage (``top``, ``top_corners``, ``top_bp`` and
``top_readout``), every line, branch and cover point hit before the cuts is
still hit, and up to 12 more points of the host register unit are hit. A
test that keeps a load checks the kept state at the ports first, and its
rounds are numbered on from the last test's, which the scoreboard checks.

Each suite ran as ``make test`` runs it, through ``dv/tb/run.py`` with the
arguments that ``dv/run_tests.py`` gives it, on a model built once for both
runs, and ``top_sim`` through ``make tool-sim-top``. The machine had eight
cores and was shared with other work, so CPU time (user and system) is
compared, not wall time. ``top_corners``, ``top``, ``top_full_corners`` and
``top_sim`` ran before and after side by side, and the others one after the
other. The last column scales the CPU time of the two-core CI run above by
the measured ratio.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Suite
     - Before (s)
     - After (s)
     - Two-core CI before (s)
     - Two-core CI estimate (s)
   * - ``top_readout``
     - 441
     - 286
     - 795
     - 516
   * - ``top_bp``
     - 441
     - 317
     - 777
     - 558
   * - ``top_full``
     - 300
     - 213
     - 546
     - 388
   * - ``top_full_corners``
     - 201
     - 184
     - 374
     - 344
   * - ``top``
     - 168
     - 153
     - 281
     - 257
   * - ``top_corners``
     - 143
     - 106
     - 220
     - 164
   * - ``top_sim``
     - 128
     - 119
     - 196
     - 183

These seven suites go from 3,189 s to 2,410 s of CPU time on the two-core
CI run, and the lane suite, now compiled at ``-O0`` (see CI and full set),
from 427 s to about 371 s, which brings all suites from 7,982 s to about
7,150 s. With the same overhead over half the CPU time as in that run,
``make test`` should take about 3,880 s on two cores instead of 4,296 s,
and ``.ci/run`` about 5,140 s (86 minutes). These are estimates, since neither ``make test`` nor
``.ci/run`` was run again. ``top_case3``, whose one test runs in a
simulation of its own, was not measured again, and the model builds are
unchanged.

Outside CI you run the configurations that ``make test`` leaves out:

.. code-block:: sh

   python3 dv/unit/selector/run_selector.py
   python3 dv/unit/collector/run.py 64x2 300x2 1024x1 1024x2 1024x4
   python3 dv/unit/loader/run.py
   python3 dv/unit/lane/run.py
   python3 dv/unit/bp/run.py rows2 full
   python3 dv/unit/readout/run.py full
   make test-case1-check
   make test-bp-full
   make test-case4-full
   make test-case3-full CASE3_SHOTS=50
   make test-readout-196
   make test-border-full
   make test-window-streaming-full
   make mutants

``make test-case1-check`` runs ``test_case1_latency`` on the check seed set
of use case 1 (see "Use cases"), in run folders of its own. CI runs the
tuning set only, because the check set would add about 7 minutes to the
``top_full`` suite.
``make test-bp-full`` runs the two ``test_bp`` tests of the ``full_bp``
build, use case 1 with BP and the iteration length on the 1,600-qubit
code. They stay out of CI because the build alone took 400 s and each test
first loads the 1,600-qubit code (70,000 cycles, 130 s of simulation):
``test_iteration_length_hgp32`` took 180 s and ``test_case1_with_bp``
259 s, so the suite would take about 14 minutes. ``make test-case4-full``
runs use case 4 at all 2,000 patterns on the ``bp`` build, which took
about 31 minutes with its build on one core. ``make test-case3-full`` runs use case 3 on the 1,600-qubit code of
the ``full_bp`` build with ``CASE3_SHOTS`` shots (50 unless set), where CI
runs two shots on the 400-qubit code, and ``make test-readout-196`` runs the
readout of the 196-operator code, which needs ``MAX_LOGICALS`` 256. The
``full_bp`` build serves only these targets, so CI does not build it. These
targets run ``dv/tb/run.py`` directly, so a known failure is reported
there as a failure. For their measured figures, see the README's Measured results.
``make test-border-full`` runs the ``test_border`` tests with their wider
sweeps (``BOL_BORDER_SWEEP=full``, see "Lane borders").
``make test-window-streaming-full`` runs ``test_window_streaming`` at the
plan's 20 shots of 10 rounds (``BOL_STREAM_SHOTS``), where CI streams 10
shots. The 10-shot run reached every line, branch and cover point that the
20-shot run reached (its coverage data compared point by point) in 186,255
ns of simulated time against 328,675 ns.

What is not run
~~~~~~~~~~~~~~~

- Unit layouts on the present RTL. ``make pnr-unit`` was last run on
  release 1.0, and the whole layout build is laid out by ``make pnr`` as a
  lane block and a top with two of them (see the README, Layout).
- A four-state gate-level run of the 400-qubit code. The start from X and
  the rounds of the 13-qubit code run in four states, and the rounds of the
  400-qubit code run on the simulator's compiled two-state model of the
  netlists, where an unknown value during a round cannot show (see the
  README, Known issues).
- Use case 1 on its check seed set in CI. It runs by
  ``make test-case1-check``.
- Use case 1 with BP, the BP iteration length on the 1,600-qubit code,
  use case 4 at 2,000 patterns, use case 3 on the 1,600-qubit code and the
  196-operator readout in CI. They run by ``make test-bp-full``,
  ``make test-case4-full``, ``make test-case3-full`` and
  ``make test-readout-196``.
- The collector unit bench at 1,024 generators (one, two or four engines),
  the collector's tests other than those that fill the set at 300
  generators, and the selector unit bench at 1,024 generators in CI. The
  smaller sizes reach the same lines, and the full-size model runs both
  units with four engines and their checkers.
- The readout unit bench at full size in CI (``dv/unit/readout/run.py
  full``).
- The wider sweeps of ``test_border`` in CI. They run by
  ``make test-border-full``.
- The window streaming case at 20 shots in CI. CI streams 10 shots, and
  ``make test-window-streaming-full`` the 20.
- A proof of SPEC-INV-2 and SPEC-INV-3 on the lane at ``W = 2``. The lane
  proof by parts runs at ``W = 1``, and the window forms are checked by the
  bound checkers in every test at ``W = 2`` (see Window decoding).
- Line and branch coverage of the full-size models, and of the score
  engine, selector, hash set and RAM wrapper inside any top-level model
  (see Code coverage).

Tests
-----

Corner cases (``test_corners``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 32 8 60

   * - Test
     - Build
     - What it checks
   * - ``test_single_error``
     - test
     - One error on one lane (qubit 0, the last qubit and random ones), then
       one on each lane. The lane with the error must flip exactly that
       qubit and end CONVERGED, and the other lane must answer ZERO.
   * - ``test_two_errors_sharing_a_check``
     - test
     - Two errors on one lane whose qubits share exactly one check, so that
       check reads zero. The flips must cancel the syndrome and end
       CONVERGED, the other lane must answer ZERO, and every beat must match
       the model.
   * - ``test_exact_ties``
     - test
     - Rounds whose selections tie across generators, on masks of one
       generator, and where index and mask order disagree, until each kind
       has occurred often enough. An independent enumeration of every subset
       confirms the ties and the model's plan before each round.
   * - ``test_code_at_limits``
     - test
     - A product code whose generators have weight 8 and 16 adjacent checks
       and whose checks list 16 generators (confirmed before the load),
       decoded with syndromes that must give commits of gain 16 and of four
       qubits.
   * - ``test_zero_syndrome_latency``
     - test
     - Zero live syndromes with a clear and a set frame, with FLIP_CAP 0 and
       with an expired deadline, answered ZERO within 40 cycles on an idle
       block. One lane zero while the other decodes.
   * - ``test_deadline_sweep``
     - test
     - One round with DEADLINE swept a cycle at a time from ``G`` past the
       uncut length, each cut followed by a probe round. Every flip count
       below the plan must occur as a cut point, no lane may be cut when
       ``D - G`` exceeds its uncut length by more than 4 cycles, and
       DEADLINE_STOPS and the
       DEADLINE flag must match the stops seen.
   * - ``test_flip_cap``
     - test
     - FLIP_CAP 0, 1 and 2 give FLIP_CAP, FLIP_CAP 0 wins over an expired
       deadline, a cap equal to a plan that clears the syndrome gives
       CONVERGED on the X lane (when the drawn plan does), and 2049 is stored
       as 1.
   * - ``test_r1_after_flip_cap``
     - test
     - FLIP_CAP 1 on three generators tied on one qubit, then an isolated
       error on a higher generator, which must give CONVERGED. Repeated, and
       once with a zero round between.
   * - ``test_r1_after_deadline``
     - test
     - The tied round cut by the deadline at every cycle, each followed by
       the isolated error.
   * - ``test_r1_after_reload``
     - test
     - The tied round on the 225-qubit code, then a load of the 100-qubit
       code, a zero round and the isolated error there.
   * - ``test_parameters_latched_at_first_beat``
     - test
     - A FLIP_CAP write after a frame's first beat does not reach that
       round, and reaches the next one.
   * - ``test_round_during_output_stall``
     - test
     - A second round is accepted while the output is stalled and no round
       is cut without a deadline. Under a stall longer than the deadline, a
       lane that needs more than 32 beats must be cut.
   * - ``test_framing_error_under_stall``
     - test
     - Short, long and final-readout frames behind a decoding round under an
       output stall are answered FRAMING in order. FRAMING_ERRORS, ROUNDS and
       the FRAMING flag, then a probe round for the frame.
   * - ``test_ingest_flow_rules``
     - test
     - ``tuser`` on a later beat is ignored, later beats are taken every
       cycle, OVERRUNS rises once per frame held by full buffers, and a
       frame held by FRAME_CLEAR is held but not counted.
   * - ``test_stall_identical_beats``
     - test
     - The same 24 rounds without stalls and at two stall rates, from a
       cleared frame, give the same beats per lane.
   * - ``test_load_request_in_flight``
     - test
     - LOAD_REQUEST with one round decoding and one buffered. Both are
       answered with the old code before LOAD_MODE, a frame offered after
       the request is not accepted before LOAD_MODE and is answered ZERO on
       the new code, and ten rounds follow against the model.
   * - ``test_load_request_mid_frame``
     - test
     - LOAD_REQUEST with a frame half received. STATUS then shows
       LOAD_PENDING with CLEAR_BUSY, LOAD_MODE and IDLE low, the frame is
       answered with the old code, and the new code answers a zero round
       ZERO.
   * - ``test_frame_clear_in_flight``
     - test
     - FRAME_CLEAR with one round decoding and one buffered. Both see the old
       frame, FRAME_CLEAR_BUSY reads high right after the command while they
       run and low at the end, and the next frame sees the cleared frame
       (ZERO). Then a clear on an idle block and more rounds, and last a
       clear written while a frame is half received, which must hold
       FRAME_CLEAR_BUSY high and IDLE low, leave that frame on the old
       Pauli frame and answer the next one ZERO.
   * - ``test_no_code_rounds``
     - test
     - Frames of any length before a load and after a reset are answered
       NO_CODE, with the counters, the NO_CODE flag, CODE_VALID and the round
       numbers.
   * - ``test_hash_set_burst``
     - full
     - Rounds at 1, 2, 5 and 10% errors on the 1,600-qubit code. From 2% on,
       the unsatisfied checks of each lane touch at least 320 generators.
       Every beat must match the model, so each generator is scored once. The
       probe ``collector_overflow`` of each lane (``u_x_lane.u_lane``,
       ``u_z_lane.u_lane``) must pulse exactly once, for one cycle, in the
       first epoch of every lane that touches more than 256 generators, and
       never before it. The test fails when a probe is missing.

Ports (``test_ports``)
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 32 8 60

   * - Test
     - Build
     - What it checks
   * - ``test_register_reset_values``
     - both
     - Every register after reset, FEATURES and SIZE against the build,
       SLVERR with zero data on unmapped and unaligned addresses, and
       ``irq`` low.
   * - ``test_register_access``
     - test
     - Field masks and byte strobes of every writable register, the
       BP_ITERATIONS limit, writes to read-only and unmapped addresses,
       geometry access in and out of load mode, LOAD_REQUEST in load mode,
       the rule that only the lowest command bit acts, and FRAME_CLEAR with
       COUNTER_CLEAR.
   * - ``test_errors_irq_counters``
     - test
     - The NO_CODE, COMMIT_REFUSED, VIOLATION, FRAMING, DEADLINE and OVERRUN
       flags from their events, write one to clear, ``irq`` against
       IRQ_ENABLE, the five counters, COUNTER_CLEAR, and the two reserved
       flags never set. OVERRUNS is only required to lie between 1 and the
       number of held frames.
   * - ``test_table_port_errors``
     - test
     - Every SLVERR case of the table port. Dropped beats record no
       violation and leave the entry unwritten, and the committed code
       decodes.
   * - ``test_violation_kinds``
     - test
     - Every violation kind through VIOLATION, for each table and both lanes,
       the lowest kind of an entry that breaks several rules, the first
       violation kept, a refused commit, and the record cleared by the next
       LOAD_REQUEST.
   * - ``test_commit_refusals``
     - test
     - BAD_GEOMETRY for zero and oversized geometry, UNWRITTEN for one
       missing entry per table, then an accepted commit that decodes.
   * - ``test_commit_after_last_entry``
     - test
     - LOAD_COMMIT written as soon as the last entry is answered, once with a
       violating entry and once with a good one.
   * - ``test_table_garbage_ignored``
     - test
     - An entry cut short by another word 0 counts as unwritten. Random
       values in every unnamed bit and unused slot, and entries written
       twice, give no violation and decode as the clean code.
   * - ``test_clear_then_first_burst``
     - test
     - A burst held ready during the load clear is taken in the first cycle
       ``s_axi_awready`` rises, in load mode, within ``MAX_QUBITS`` plus 16
       cycles, and its entry reads back through decoding.
   * - ``test_random_handshakes``
     - test
     - Random valid and ready on all four ports through a load and 40
       streamed rounds, with register traffic beside them, and every output
       holding its valid and payload until taken.

Host register edges (``test_host_edges``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 32 8 60

   * - Test
     - Build
     - What it checks
   * - ``test_geometry_write_during_commit``
     - test
     - Each geometry register is written right behind a LOAD_COMMIT of empty
       tables. A write that lands while the commit is evaluated must get
       SLVERR and leave the register unchanged, and one that lands after the
       refusal must be stored. The test fails if no write lands inside the
       evaluation.
   * - ``test_parameter_write_at_first_beat``
     - test
     - FLIP_CAP is written from 1024 to 1 and from 1 to 1024, with AW and W
       presented together, while a round's first beat is accepted 3 and 1
       cycles before the write's first BVALID cycle, in that cycle, and 1 and
       3 cycles after it. The round must decode with the new cap when its
       first beat comes in the BVALID cycle or later, and with the old cap
       otherwise, bit for bit with the model. Each round needs two or more
       flips in the X lane, so the two caps give different results. The test
       fails if a first beat does not land 1 before, on or 1 after the
       BVALID cycle.

Build limits (``test_limits``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 32 8 60

   * - Test
     - Build
     - What it checks
   * - ``test_decode_at_build_limits``
     - full
     - The hypergraph product of a 32 x 32 classical code with row and
       column weight 4 (Gallager's construction, seed 2048) has 2,048
       qubits and 1,024 generators of each type. The test confirms from the
       matrices, before the load, that the code fills the build and that
       in both lanes every generator has weight 8 and 16 adjacent checks
       and every check lists 16 generators. A qubit lies in 4 checks of each
       type, not the limit of 8. Four rounds of accumulated errors at 0.5%
       with no deadline must end CONVERGED or ZERO and match the model bit
       for bit, and a probe round of the data's own syndrome must answer
       ZERO in both lanes.

Load requests (``test_load_requests``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 32 8 60

   * - Test
     - Build
     - What it checks
   * - ``test_load_request_during_commit``
     - test
     - A complete code is committed and LOAD_REQUEST is written right
       behind LOAD_COMMIT. The request must wait for the verdict and then
       clear the tables again: load mode returns with CODE_VALID and
       COMMIT_REFUSED clear, and a commit of the geometry alone must be
       refused as UNWRITTEN. The code is then loaded, and a probe round and
       six rounds must match a fresh model.
   * - ``test_load_request_in_load_mode``
     - test
     - A whole code is written in load mode and LOAD_REQUEST is written
       again before the commit. The clear must run again, so a commit of
       the geometry alone is refused as UNWRITTEN. The tables are then
       written in the same load mode and committed, and a probe round and
       six rounds must match a fresh model. This test fails (see the
       README's known issues): the second commit is refused as UNWRITTEN.
   * - ``test_reload_written_code_in_load_mode``
     - test
     - As above, but the code is written again right after the second
       clear, with no refused commit between. The commit must be
       accepted, and a probe round and six rounds must match a fresh
       model.
   * - ``test_load_request_replaces_frame_clear``
     - test
     - Half a frame is held, FRAME_CLEAR is written and must wait
       (FRAME_CLEAR_BUSY set), then LOAD_REQUEST is written. The request
       must take the frame clear's place (FRAME_CLEAR_BUSY clear,
       LOAD_PENDING set). The held frame is then finished and answered
       with the old code, the load runs with no frame clear left pending,
       and a probe round and six rounds must match a fresh model.

Output stalls (``test_output_stalls``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 32 8 60

   * - Test
     - Build
     - What it checks
   * - ``test_deadline_while_waiting_for_room``
     - test
     - The output is stalled for 8,000 cycles. A round of at least 24 X
       commits on the 400-qubit code is sent without a deadline and fits in 32
       beats with its status beat, so it fits the 36-beat FIFO. 1,500 cycles
       later a second such round is sent with DEADLINE 600, so its commits
       find the FIFO full and the deadline passes while the lane waits for
       room. A frame one beat short follows at once, so its status beats find
       the X FIFO full. The first round must not be cut, the second must stop
       DEADLINE on X with fewer flips than planned and ZERO on Z, the short
       frame must be answered FRAMING on both lanes, every beat must match the
       model, and a probe round must be answered ZERO on both lanes.

Sweep after a commit (``test_sweep_fallback``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 32 8 60

   * - Test
     - Build
     - What it checks
   * - ``test_sweep_after_commit``
     - full
     - The product of (4,4)-regular codes of lengths 24 and 32 (1,536
       qubits, 768 generators) with its X generators renumbered so that
       the 156 generators reached from the 16 checks toggled by one subset
       of generator 0 have both candidate buckets even. The X syndrome is
       those 16 checks and one check apart from them. The model must plan a
       commit that reaches more than the 128 entries of the even buckets
       and leaves a check set, so the set must fill in the epoch after that
       commit. The overflow probe must pulse exactly once in that epoch,
       the lanes must end CONVERGED (X) and ZERO (Z), and every beat must
       match the model. The renumbering needs indices up to 767, so the
       test runs on the full-size build.
   * - ``test_sweep_after_commit_small``
     - test
     - The same fill on the test-size build, whose 256 generators never
       outnumber the set. The product of (4,4)-regular codes of length 16
       (512 qubits, 256 generators) has its X generators renumbered so that
       the 100 generators reached from the 16 checks toggled by one subset
       of generator 0 take first the 64 indices with bits 1 and 5 clear.
       Only those 64 generators name the 16 buckets with bits 1 and 5
       clear, so these buckets hold them all only if no probe takes a place
       that a later one needs. The X syndrome is those 16 checks and the
       four checks of one qubit apart from them. The walk of the planned
       commit, probed in order with each new generator placed as the
       specification states, must fill the set while weight is left, and so
       must 200 walks with the eight probes of each cycle shuffled. The
       overflow probe must pulse exactly once in the epoch after that
       commit, the lanes must end CONVERGED (X) and ZERO (Z), and every beat
       must match the model.

Reset (``test_reset``)
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 32 8 60

   * - Test
     - Build
     - What it checks
   * - ``test_reset_alone``
     - test
     - Reset with nothing in flight: every ready and valid output low in
       each reset cycle, reset values, ``irq`` low, no output beat, NO_CODE
       rounds numbered from 0, then a load and rounds against a fresh model.
   * - ``test_reset_during_register_access``
     - test
     - The same checks after a reset in the middle of register traffic.
   * - ``test_reset_during_table_burst``
     - test
     - The same after a reset in the middle of a table burst in load mode.
   * - ``test_reset_during_frame``
     - test
     - The same after a reset with a round decoding and a frame half
       received.
   * - ``test_reset_during_output``
     - test
     - The same after a reset with correction beats waiting on a stalled
       output.
   * - ``test_reset_with_table_beat_held``
     - test
     - A load of the 225-qubit code is cut by a LOAD_COMMIT written beside
       the burst of its last generator entry, so the commit's evaluation
       holds W off. Reset of 1 and then 5 cycles follows a cycle with
       WVALID high and ``s_axi_wready`` low, and the master drops WVALID
       and changes WDATA in the first reset cycle. The test fails if the
       beat is never held off. After each reset every ready and valid
       output must be low in reset, the registers must hold their reset
       values and a burst outside load mode must get SLVERR. A full load
       of the 100-qubit code and rounds against a fresh model follow.
   * - ``test_reset_while_bp_iterates``
     - bp
     - The 400-qubit code with its BP tables, BP_ITERATIONS 16 and a dense
       round. A one-cycle reset lands inside the reads of both lanes' third
       iteration, which the iteration-start probes of the lanes locate.
       Reset values and no stray beat, then the load that decoding needs
       again, a round against the model and a probe of the frame.
   * - ``test_first_cycle_after_reset``
     - test
     - A transfer offered on every port in the cycle ``rst_n`` rises is
       taken and handled normally.
   * - ``test_random_initial_state``
     - test
     - Random initial flop values, then reset, reset values, a load and
       normal decoding.

Every input valid is held low during reset, as the AXI protocols ask of a
master and the bound checkers require, so the reset tests check through the
ready outputs that no port accepts a transfer in reset. Each valid falls in
the first reset cycle, also right after a beat that the port held off. The
first three cycles in which ``rst_n`` is high, in which the ports stay
closed as well (SPEC-RST-1), are checked by the reset tests of
``test_border`` (see Lane borders).

Lane borders (``test_border``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests check at the ports what the lane borders change: where the
deadline cuts a round, the output credits at a commit, a seed and a status
beat, the resets, and commands that land right after a round. ``make test``
runs them, the eleven of the test-size build in the suite ``top`` and the four
of the ``bp`` build in ``top_bp``. ``make test-border-full``
(``BOL_BORDER_SWEEP=full``) runs them outside CI with the wider sweeps
that the table names. ``G`` is the guard read from FEATURES (26).

.. list-table::
   :header-rows: 1
   :widths: 32 8 60

   * - Test
     - Build
     - What it checks
   * - ``test_deadline_cut_points``
     - test
     - One round of the 225-qubit code with at least five flips per lane.
       DEADLINE is swept 2 cycles either side of the cut point of each
       lane's first three commits (every commit and 6 cycles either side
       with ``make test-border-full``) and past the round's end. For
       every deadline the beats must be the model's first ``k`` flips,
       checked apart from the scoreboard, the scoreboard must
       count each cut, the cycles used must be at least ``D - G``, both
       status beats must come by ``D``, and a probe round must be answered
       ZERO within 40 cycles. The flips must never fall as ``D`` grows,
       every flip count must be a cut point, and every cut point must lie
       ``G - 1`` or ``G`` cycles after its commit's start in both lanes.
   * - ``test_deadline_inside_sweep``
     - test
     - The 512-qubit code of ``test_sweep_fallback``, where the overflow
       probe confirms that the epoch after commit ``c`` sweeps. A deadline
       inside that sweep must stop the X lane after ``c + 1`` flips, and
       the Z lane must answer ZERO, with the checks of every deadline
       above.
   * - ``test_deadline_inside_seed_at_ports``
     - bp
     - One strong BP iteration that seeds at least 16 qubits per lane, with
       BP_RESERVE equal to ``G`` and DEADLINE swept from before BP to past
       the end of the seed. The seeded counts must never fall and must
       follow slot order.
   * - ``test_deadline_after_bp_small_reserve``
     - bp
     - BP_RESERVE 0, 4 and ``G``, with deadlines from the one at which one
       iteration just fits to ``G`` cycles past it. The last status beat
       must come by ``D``.
   * - ``test_credits_at_commit``
     - test
     - The output is held from before the rounds. Short frames, also with
       zero rounds or a heavy round ahead, fill each lane's FIFO to 0 to 3
       free entries, then 0 to 2 beats are released (3 and 7 with a heavy
       round ahead), and the deadline falls inside the stall. Each lane
       must make exactly the flips that its room allows.
   * - ``test_credits_release_offsets``
     - test
     - The same check with 1 or 2 beats released at every cycle offset of a
       window around the start of the commit that waits one entry short
       (49 cycles with ``make test-border-full``).
   * - ``test_credits_inside_seed``
     - bp
     - The same scheme with the seed stopped at its first beats.
   * - ``test_credits_stall_identical_beats``
     - test
     - Heavy rounds on both lanes mixed with short frames and zero rounds,
       run with no stall, with a long hold and then one beat in nine, on
       alternate cycles, at random with probability 0.2 and in bursts.
       Every run's beats per lane, ``tlast`` included, must equal the
       unstalled run's.
   * - ``test_reset_ports_closed``
     - test
     - Resets of 1, 2 and 10 cycles. Every ready and valid output must be
       low in reset and in the 3 cycles after it, a transfer offered on
       every port from the first cycle after it must be taken within 8
       cycles and answered normally, the registers must hold their reset
       values and no stray beat may appear. A reload and rounds against a
       fresh model follow, and each lane's room must equal its room before
       the reset.
   * - ``test_reset_mid_traffic_credits``
     - test
     - The same checks after a reset during rounds with both FIFOs full
       behind a stalled output (a round decoding, one buffered and register
       traffic), and after a reset during a table burst in load mode.
   * - ``test_reset_pulse_mid_round``
     - test
     - A reset of one cycle at 6 offsets from a round's last beat (every third
       cycle of the round with ``make test-border-full``), with the output
       open and stalled in turn. No stray beat may appear and the next frame
       must be answered correctly, then a reload must restore each lane's
       room.
   * - ``test_reset_pulse_at_buffered_start``
     - test
     - A reset of one cycle at each of the 6 cycles from 3 before to 2
       after the take of a round that waited in its buffer behind a heavy
       round (SPEC-RST-2). The take is timed in a run without reset from
       a frame that the full buffers hold off, whose first beat is taken in
       the next cycle, and no lane may start an epoch of the round within
       ``BOL_BORDER_IN`` (2) cycles of it. In the sweep that frame must be
       taken at the same cycle before the last reset and not before the
       others.
       After each reset the checks of ``test_reset_ports_closed`` apply,
       then a reload and two rounds against a fresh model.
   * - ``test_frame_clear_after_status``
     - test
     - FRAME_CLEAR written 0 to 5 cycles after a round's last beat, and from
       the cycle in which a frame's first beat is taken. The round must see
       the old frame and the next round the cleared frame.
   * - ``test_load_request_after_round``
     - test
     - LOAD_REQUEST 0 and 2 cycles after a round's status and 0 and 3
       cycles after its last input beat. The round must be answered on the
       old code, and the reload must decode as a fresh model.
   * - ``test_readout_after_clear_and_readout``
     - bp
     - A readout right after FRAME_CLEAR, a round, FRAME_CLEAR and then a
       readout, two readouts back to back, and FRAME_CLEAR right after a
       readout. Every readout must equal the model, parities included, and
       a probe round follows.

All 15 tests pass. They found two faults, one in the specification and one in
the design. The three credit tests failed at first because the specification
said that a lane starts from 32 credits, while it starts from the 36 entries
of its FIFO, and the specification was corrected (SPEC-OUT-4).
``test_deadline_after_bp_small_reserve`` found that with BP_RESERVE below
about 13 the last status beat came after ``D``, on the RTL before the border
as well. BP now keeps at least the guard ``G`` in reserve (SPEC-BP-5), in the
RTL and in the model.

The tests measured these figures:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Measured
   * - Ready outputs after ``rst_n`` rises
     - Every one is first high in the fourth cycle in which ``rst_n`` is
       high, and ``s_axi_wready`` in the fifth, behind its address.
   * - Cut point of a commit
     - Its start plus 25 cycles (``G - 1``)
   * - Zero syndrome on an idle block
     - Answered in 12 cycles (limit 40)

A comparison with the RTL before the border, made once on 60 rounds of the
225-qubit code, found the status latency 4 cycles longer in every round, the
cycles-used field 2 longer and every commit and epoch start 2 cycles later,
so no epoch was longer, with the same flips and stops in every round. No
test repeats it.

The tests leave these gaps. The product codes never commit more than 4
qubits, so these tests never meet a commit of two beats, which
``test_two_beat_credits`` (below) covers. Each credit test accepts one entry
more or less for the lane whose beat waits at the port. The cut-point offset
is read from the lane's internal ``commit_start`` probe. No cover point
counts a commit or seed two entries short of its room. The tests' own counts
found, in the X and Z lanes, 16 and 15 commits one entry short and 1 and 2
two entries short, and 6 and 5 seeded qubits one entry short and 1 and 2 two
entries short.

Two-beat commits against output credits (``test_two_beat_credits``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A commit of 5 to 8 qubits needs two correction beats and its status beat,
so it waits for three free entries of its lane's FIFO. A CSS code never
commits more than 4 qubits on a weight-8 generator, because a subset and
the rest of the support toggle the same checks, so these tests load a code
whose X and Z generators do not commute, which the loader accepts because
it does not check the tables against each other (Bollard-SSF interface,
Table port).
With ``G`` the (4,8)-regular Gallager code of length 96 and seed 1
(``codes.regular_ldpc``), the code has ``H_X = [[G, 0], [0, I]]`` and
``H_Z = [[I, 0], [0, G]]``, 192 qubits and 144 generators of each type.
In each lane the generators of ``G`` meet single-qubit checks, so a
syndrome on ``s`` qubits of one such generator is a single commit of ``s``
qubits, and the generators of weight 1 meet four checks of ``G`` each,
which gives a one-beat commit of gain 4 that comes first.

Each scenario names a lane under test, the commits of its round (8
qubits, 5 qubits, or one qubit and then 8 or 5) and the free entries that
its two-beat commit meets (1, 2 or 3). The output is held from before the round. Short frames
fill both FIFOs with FRAMING status beats, and a stall controller lets
exactly ``r`` of them leave at random cycles while they arrive. The beats
leave X first, so an odd ``r`` leaves a Z beat waiting at the port and an
even ``r`` an X beat. That beat may already have given its entry back, so
the lane under test is always the other lane, and its free count is exact:
``36`` minus the prefill plus its released beats. The round under test is
then sent without a deadline and held for 400 cycles, and the lane's
``commit_start`` and ``epoch_start`` probes are read. The lane must have
started an epoch, and it must have started exactly the commits that its
count allows when each commit takes its beats and keeps one entry for the
status beat. The other lane must have started the commits that its count
or one more allows. The port then takes beats at random with probability
0.35 until the round is answered, and the scoreboard compares every beat
with the model. At ``W = 2`` each scenario first sends the round's syndrome
once with the output open, so that the round under test sees it in both
layers.

A case is counted only when the probe count equals the count that the
room allows: the two-beat commit waiting one or two entries short, and the
two-beat commit started with exactly its three entries. A test fails when
any of the six counts (three per lane) is zero. ``make test`` runs both
tests in the suite ``top``.

.. list-table::
   :header-rows: 1
   :widths: 32 8 60

   * - Test
     - Build
     - What it checks
   * - ``test_two_beat_commit_short_room``
     - test
     - The 20 scenarios (10 per lane under test) at ``W = 1``.
   * - ``test_two_beat_commit_short_room_window``
     - test
     - The same 20 scenarios at ``W = 2``.

Both tests pass on seed 1, each with these cases, confirmed by the probe:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Two-beat commit
     - X lane
     - Z lane
   * - Waiting one entry short
     - 4
     - 4
   * - Waiting two entries short
     - 4
     - 4
   * - Started at exactly its room
     - 2
     - 2

The two tests simulate 46,000 cycles and took 42 s of simulation on two
shared cores (``dv/tb/run.py --module test_two_beat_credits``). Every beat
of their 716 and 746 rounds, short frames included, was compared with the
model.

Window decoding (``test_window``, ``test_window_events``, ``test_window_usecases``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every top-level test runs on the window model (``window.WindowBlockModel``),
which at ``W = 1`` is the single-shot model bit for bit, so the whole suite
above checks single-shot decoding on builds with the window. The tests below
set ``W = 2`` with ``tb.write_window``, which checks the register's answer
against the model and hands the pending value to the model at the point
where the block takes it. A write while a final readout is outstanding is
placed by the scoreboard against that readout's clear, and a write within
two cycles of its last beat fails the test, because the ports cannot order
it. A probe round at ``W = 2`` is always answered ZERO when the newer layer
is the frame's own syndrome, so these tests probe the frame with two rounds
or with a blank round and a fresh error, which is committed at once at
``W = 1`` and only in the next round at ``W = 2``.

.. list-table::
   :header-rows: 1
   :widths: 32 8 60

   * - Test
     - Build
     - What it checks
   * - ``test_window::test_first_round_after_clear``
     - test
     - After FRAME_CLEAR and after a code load at ``W = 2``, the first round
       is ZERO in both lanes with nothing flipped, within 40 cycles. Refused
       values, a write without byte strobe, and pending against effective.
   * - ``test_window::test_data_error_in_two_rounds``
     - test
     - A data error seen in two rounds is flipped in the second round and
       not in the first.
   * - ``test_window::test_measurement_error_alone``
     - test
     - A wrong measurement in one round alone flips nothing in that round
       or the next.
   * - ``test_window::test_error_between_measurements``
     - test
     - A data error that shows on part of its checks in one round and on the
       rest in the next, both ways round, is flipped as the model says.
   * - ``test_window::test_window_exact_ties``
     - test
     - Rounds with exact ties across generators and masks at ``W = 2``.
   * - ``test_window::test_window_hash_set_burst``
     - test
     - A first epoch and a commit that fill the hash set at ``W = 2``.
   * - ``test_window::test_window_deadline_cut_points``
     - test
     - DEADLINE swept around the cut points of the first three commits of
       each lane at ``W = 2``, including a deadline between selection and
       commit.
   * - ``test_window::test_window_stops_then_next_rounds``
     - test
     - A flip-cap stop and a deadline stop, then the rounds after them.
   * - ``test_window::test_window_framing_and_no_code``
     - test
     - A framing-error round and a no-code round between decoded rounds add
       no layer.
   * - ``test_window::test_window_after_readout``
     - bp
     - A readout after window rounds, with a WINDOW write held against the
       readout's clear.
   * - ``test_window_events::test_window_register_refusals``
     - bp
     - FEATURES bit 2. Writes of 0 and 3 answer SLVERR in every pending and
       effective state, writes without byte 0 strobe change nothing.
   * - ``test_window_events::test_window_write_timing``
     - bp
     - R24: ``W`` written during a round, during a readout decode with one
       lane already done, just before FRAME_CLEAR and while its clear waits,
       each lane probed for the round at which it takes the new value.
   * - ``test_window_events::test_framing_readout_at_window``
     - bp
     - R26: short and long readout frames at ``W = 2`` answered FRAMING
       apply no pending ``W``. With FRAME_CLEAR the next shot starts with a
       first round, without it its first round pairs with the old layer.
   * - ``test_window_events::test_no_code_applies_no_window``
     - bp
     - NO_CODE frames, plain and flagged as readouts, apply no pending
       ``W``. The load's clear then applies it.
   * - ``test_window_events::test_window_written_in_load_mode``
     - bp
     - A value written in load mode is not taken by that load, whose clear
       ran at the request, and is taken by the next FRAME_CLEAR.
   * - ``test_window_events::test_smaller_code_after_window_rounds``
     - bp
     - A pattern held in both layers of the 400-qubit code, some of it above
       the smaller code's check count, leaves nothing after a load of the
       smaller code.
   * - ``test_window_events::test_readout_after_window_rounds``
     - bp
     - A readout after window rounds is decoded with ``W = 1`` scores, its
       parities are the model's, and the round after it is a first round.
   * - ``test_window_events::test_bp_seed_at_window``
     - bp
     - BP seeds at ``W = 2``, including lanes where SSF flips after the
       seed, with the rounds after them against the model.
   * - ``test_window_events::test_round_during_output_stall_at_window``
     - bp
     - Rounds accepted during a 3,000-cycle output stall at ``W = 2``, with
       a lane waiting for room.
   * - ``test_window_events::test_reset_in_window_traffic``
     - bp
     - Reset alone in mid-traffic at ``W = 2``, with an access in the first
       cycle after it, WINDOW back at 1 and 1, and single-shot rounds after
       the reload.
   * - ``test_window_usecases::test_window_latency``
     - full
     - The plan's window latency case: lean build, 1,600-qubit code,
       ``W = 2``, phenomenological noise ``p = q = 0.3%``, 300 rounds in
       shots of 10 with FRAME_CLEAR between shots, each round sent after
       the last status, DEADLINE 1000. Every round must be whole and equal
       to the model's uncut decode, as in ``test_case1_latency``, with the
       shadow model cleared with the block at each FRAME_CLEAR, and 99% of
       the rounds must end within 800 cycles. The epoch figures are logged.
   * - ``test_window_usecases::test_window_streaming``
     - bp
     - The plan's window streaming case: 400-qubit code, ``W = 2``,
       circuit-level noise at ``p = 0.1%`` from stim, 100 rounds in CI
       (10 shots) and the plan's 200 (20 shots) by
       ``make test-window-streaming-full``, at the
       533-cycle period with output stalls, in shots of 10 rounds, two
       probe rounds and a final readout (READOUT_LIMIT 1,200 and its gap).
       No overrun, every beat equal to the model's, parities equal to the
       model's, each residual checked with galois and logical failures
       counted. A shot whose rounds were all whole must also end with the
       frame of the model's uncut decode.

The host register testbench checks the register in a build without the
window (``nowindow``), where a write of 2 answers SLVERR, and the lane
testbench has a tracker configuration without it (``tracker_single``).

Use cases (``test_usecases``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Test
     - Build
     - What it checks
   * - ``test_case1_latency``
     - full
     - 300 rounds at 0.5% on the 1,600-qubit code, each sent after the
       previous Z status beat, with DEADLINE 1000. Every round must be whole
       and equal to the model's uncut decode (below), and no Z status beat may
       come more than 1,000 cycles after the last syndrome beat. Then fewer
       than 99% of the rounds within 800 cycles fails the test with the
       message "case 1 latency target missed". The test also logs, per lane, a
       histogram of the cycles from one commit start to the next, the cycles
       from the first epoch start to the first commit start, and how many
       epochs after a commit fell back to a sweep. These come from the lane
       probes ``commit_start``, ``epoch_start`` and ``collector_overflow`` of
       ``u_x_lane.u_lane`` and ``u_z_lane.u_lane``. The figures are reported
       only, but a missing probe fails the test. The rounds' errors come from
       seed 1000 plus the run seed, and ``BOL_CASE1_SEED_SET=check`` (``make
       test-case1-check``) draws them from seed 83117 instead, with the same
       code and the same checks.
   * - ``test_case2_streaming``
     - test
     - 200 rounds of the 400-qubit code at a 533-cycle period, with 0.1% data
       and 0.1% measurement errors and random output stalls. No overrun, a
       probe round answered ZERO, and the frame equal to the model's own
       uncut decode.
   * - ``test_case5_reload``
     - full
     - Rounds on the 1,600-qubit code until both frames hold bits, then a
       load of the 400-qubit code. A zero round must be answered ZERO and 50
       rounds must match a fresh model.

Use case 1 runs on two seed sets of errors. The tuning set (seed 1001 at the
default run seed 1) is the one that CI runs and that the earlier latency
figures were measured on. The check set (seed 83117) was fixed before any run
on it and took no part in a design choice, so it shows whether the target
holds on rounds that nothing was tuned to. ``make test-case1-check`` runs it
outside CI.

The block starts no commit once ``D - G`` cycles have passed and presents its
status by ``D`` (SPEC-RND-5), so at DEADLINE 1000 a slow round is cut rather
than late, and the scoreboard accepts the cut as a legal prefix of the model's
plan. The use case tests at DEADLINE 1000 (``test_case1_latency``,
``test_case1_with_bp``, ``test_window_latency`` and ``test_soft_latency``)
therefore also run a shadow model that decodes every round with no deadline
and with BP uncut by the reserve, and whose frame takes every planned flip. A
round counts as equal to the model only when every status field and correction
beat equals the shadow's. Any of these fails the test with one problem that
gives the rounds stopped by the deadline, DEADLINE_STOPS and the rounds not
equal to the shadow's decode:

- a DEADLINE stop code in either lane's status beat,
- DEADLINE_STOPS above zero at the end of the run,
- a round that differs from the shadow's decode, such as a round whose BP
  the reserve cut, or a round after a cut one whose frame differs.

Both sets gave the figures below at run seed 1 on the present RTL. The tuning
figures were measured with the command of the ``top_full`` suite narrowed to
this test (``dv/tb/run.py --module test_usecases --testcase
test_case1_latency``).

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - Figure
     - Tuning set (``make test``)
     - Check set (``make test-case1-check``)
   * - Rounds within 800 cycles (target 99%, 297 of 300)
     - 300 of 300 (100%)
     - 299 of 300 (99.7%)
   * - Latency 99th percentile, maximum, mean
     - 743, 780, 537.3 cycles
     - 727, 824, 529.1 cycles
   * - Rounds stopped by the deadline, and DEADLINE_STOPS (target none)
     - none, 0
     - none, 0
   * - Rounds equal to the model's uncut decode bit for bit
     - 300 of 300
     - 300 of 300
   * - Commit start to commit start, mean and maximum, X and Z lanes
     - 30.0 and 42, 31.6 and 46 cycles
     - 30.0 and 42, 31.8 and 47 cycles
   * - First epoch start to first commit start, mean and maximum, X and
       Z lanes
     - 218.4 and 249, 230.5 and 256 cycles
     - 220.6 and 254, 234.0 and 256 cycles
   * - Epochs after a commit that fell back to a sweep
     - none of 4,737
     - none of 4,550

Both sets meet every use case 1 target. Each simulation took about 115 s on
the full-size model, whose build took 163 s on two jobs.

Use case 3 is run by ``test_readout`` below. Use case 4 and use case 1 with
BP are run at the top level by ``test_bp``, and their model figures are given
in "BP model and figures".

Final readout (``test_readout``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A readout test sends a final-readout frame (``tuser`` set on the first beat)
that carries the measured data of both lanes, and the scoreboard checks the
answer against the block model. The model walks ``d``, the data XOR the
model's frame, to the residual syndrome, decodes it as a round under
READOUT_LIMIT, and predicts the correction beats, both status beats and the
parity beats of each lane from the loaded operator masks. The scoreboard
checks the order of the beats (X status, Z status, the X lane's parity
beats, then the Z lane's, ``tlast`` on the last), every parity word, and the
clear of the model's frame after the readout. With an unstalled output, and
when the lanes can start before ``READOUT_LIMIT - G``, it requires the last
parity beat within ``READOUT_LIMIT + R`` cycles of the readout's last beat.

A realistic readout is built from a shot: a few rounds of i.i.d. errors, each
answered against the model, then the errors of one more period, which no
round has corrected, on top of a random stabilizer of each type. About half
the bits of ``d`` are then set, as on the chip. The residual error of a shot
is the accumulated error XOR the frame before the readout XOR the readout's
corrections. The test requires the block's parities to equal the operators
applied to that residual, and it tests with galois, apart from the model's
own GF(2) code, whether the residual lies in the row space of the lane's
generators. A residual outside it is counted as a logical failure and
reported. A residual of zero syndrome must show a nonzero parity exactly
when it lies outside that space.

Most tests run on the ``bp`` build, the layout build with BP and readout.
The two tests of the 1,600-qubit and 1,666-qubit codes run on ``full_bp``,
in the suite ``top_readout_full``, and the lean-build test on ``full``.

.. list-table::
   :header-rows: 1
   :widths: 32 8 60

   * - Test
     - Build
     - What it checks
   * - ``test_case3_logical_outcomes``
     - full_bp
     - Use case 3 on the 1,600-qubit code with all its operators and BP:
       shots of four rounds at 0.5% and a realistic readout, DEADLINE
       1000. Every beat against the model, every parity against the residual,
       the galois check and READOUTS. It logs the logical failures per lane
       and the latency from the last input beat to the last parity beat. CI
       runs two shots, and ``make test-case3-full`` runs 50
       (``BOL_CASE3_SHOTS``).
   * - ``test_readout_of_196_operators``
     - full_bp
     - The 1,666-qubit product of the (3,5)-regular code of length 35, with at
       least 196 operators per lane and four parity beats per lane, loaded
       without BP tables. A shot with a realistic readout, checked as in use case 3, then random data
       with FLIP_CAP 20, which must set a bit in every full word and none
       above ``k``. Then a probe round.
   * - ``test_readout_matches_model``
     - bp
     - Six shots at 1% with realistic readouts on the 400-qubit code, dense
       random readouts that seed BP and need many flips, and READOUT_DONE
       with its interrupt. Two readouts of zero residual, one from empty data
       and one from a dense stabilizer, must answer ZERO with zero parities
       in the same number of cycles, so the walk does not depend on the data.
       A readout with the pad bits above ``n`` set. READOUTS and ROUNDS, and
       at least one seeded qubit in a readout.
   * - ``test_rounds_after_readout_gap``
     - bp
     - After a dense and after a realistic readout with READOUT_LIMIT 1200
       and DEADLINE 1000, twelve rounds at the 533-cycle period, the first
       ending ``READOUT_LIMIT + R + 1`` cycles after the readout, five cycles
       short of the gap of SPEC-RO-7. No round may be held off, stop at the
       deadline or pass 1,000 cycles, and OVERRUNS and DEADLINE_STOPS must
       not rise (design review R18).
   * - ``test_rounds_after_readout_gap_at_reset_limit``
     - bp
     - The same at the reset value of READOUT_LIMIT (8,000), which the test
       reads back before the first round, so the first round after each
       readout ends 8,017 cycles after it, five short of the gap of SPEC-RO-7.
   * - ``test_readout_limit_reached``
     - bp
     - READOUT_LIMIT from 1 and half the walk to 900 cycles past it, each
       with BP_RESERVE 300 and 0. A limit inside the walk must stop both
       lanes with READOUT_LIMIT. READOUT_LIMIT_STOPS against the scoreboard,
       no DEADLINE stop or flag, ERRORS bit 8 with the interrupt and its
       clear, COUNTER_CLEAR of the readout counters, then a probe round.
   * - ``test_readout_under_output_stall``
     - bp
     - Three rounds, a readout and two more rounds sent back to back, once
       with an open output and once with random stalls, each from a cleared
       frame. Both runs must give the same beats per lane.
   * - ``test_load_and_frame_clear_around_readout``
     - bp
     - FRAME_CLEAR and LOAD_REQUEST while a readout waits behind a busy round
       and while it decodes. The readout is answered on the old code and
       frame, the probe after the clear is ZERO, and a readout after the
       reload, with other operators and only nonzero mask words, shows no
       stale word.
   * - ``test_readout_limit_written_in_reception``
     - bp
     - READOUT_LIMIT written between the first and the last beat of readout
       frames slowed by random gaps, once from no limit to 1 and once from a
       limit of the walk plus 150 to none. The latched value must decide, so
       the second case must stop with READOUT_LIMIT. The test fails when no
       write lands inside a frame (design review R17).
   * - ``test_operator_counts``
     - bp
     - Loads with no operators, 37 and 64, each followed by a realistic and
       a dense readout. NUM_LOGICALS reads back, and each lane returns
       ``ceil(k/64)`` parity beats, none for ``k`` = 0.
   * - ``test_readout_frame_length``
     - bp
     - Readout frames one beat short, one beat long and of a syndrome frame's
       length answered FRAMING, counted as framing errors and not as
       readouts, the frame untouched, and a good readout after them.
   * - ``test_reset_in_mid_readout``
     - bp
     - Reset while a readout decodes and while its parity beats wait on a
       stalled output. Then a readout frame and a READOUTS read offered in
       the first cycle after reset (NO_CODE, round 0, READOUTS 0),
       READOUT_LIMIT at its reset value, no stray output, and a reload and a
       readout.
   * - ``test_loader_logical_masks``
     - bp
     - FEATURES reports ``MAX_LOGICALS`` 64. A mask bit at an operator at or
       above ``k`` and a mask word of a qubit at or above ``n`` refuse the
       commit with the VIOLATION value of the interface document.
       NUM_LOGICALS above ``MAX_LOGICALS`` is BAD_GEOMETRY. Words outside the
       build answer SLVERR, NUM_LOGICALS written after a table word or outside
       load mode answers SLVERR (design review R16), and a good load then
       decodes a readout.
   * - ``test_readout_on_lean_build``
     - test
     - On the build without readout, NUM_LOGICALS 300 is stored and not
       checked, a mask word answers SLVERR, and a readout frame is answered
       FRAMING with no parity beat and the frame kept.

Readout testbench
~~~~~~~~~~~~~~~~~

The readout unit testbench (``dv/unit/readout``) drives ``bol_readout`` with
the code tables of two lanes, plays both lanes (idle, frame, frame toggles
under the room output), and checks every readout against a model of its own
in plain integers and sets. It models the lane border as the top has it.
The walk's row requests reach the code tables through ``BOL_BORDER_IN``
registers and the check lists come back through ``BOL_BORDER_OUT``, so a
row's data arrives 5 cycles after its request. The played lanes see the
room output ``BOL_BORDER_IN`` cycles late, and each frame toggle reaches the
decoder ``BOL_BORDER_OUT`` cycles after the lane makes it. For every readout
the bench requires the decoder's lane start exactly ``ceil(n/8) + 9`` cycles
after the take, which is ``P_WALK`` less the 2 cycles that the start takes
to reach the lanes. It also checks the residual syndrome and the round
inputs passed to the lanes, the elapsed count, the parity beats of both
lanes, and the frame clear with the done event. The data and round fields
are scrambled from the cycle after the take, and the frame holds its true
value only in that cycle, so a value read early or late fails. It runs on
the small and layout configurations with ``bol_readout_chk``,
``bol_fifo_chk`` and ``bol_code_tables_chk`` bound.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - What it checks
   * - ``test_walk_and_parity``
     - Random codes of odd size, with repeated checks, at operator counts 1,
       63, 64, 65 and ``MAX_LOGICALS``, with seeds and commits.
   * - ``test_full_geometry``
     - Every qubit and check of the build at ``MAX_LOGICALS``, and a
       saturating elapsed count.
   * - ``test_toggle_bursts``
     - Seeds every cycle and commits in one bank, closer than a lane makes
       them, under output stalls. The room output must go low at least once.
   * - ``test_small_codes``
     - One-row walks, no operators, lanes that end far apart, and a stalled
       output, with ``2 * ceil(k/64)`` parity beats.
   * - ``test_toggles_outside_readout``
     - Frame toggles of ordinary rounds never reach the parity.
   * - ``test_reset_mid_walk``
     - Reset in the walk, at its last row and in the decode. Outputs low and
       idle in reset, and a readout taken in the first cycle after it.
   * - ``test_table_clear_and_seed_port``
     - The BP seed read port of each lane in random bank order, and a
       readout after a load clear that finds no check and no mask.

BP pre-decoder (``test_bp``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests run on two BP builds: ``bp`` (``MAX_QUBITS`` 512,
``MAX_GENS`` 256, two engines, BP) and ``full_bp`` (the full size with BP).
Each test loads the code with BP_BEATS and the placement and schedule of
both lanes, from the model's schedule compiler unless stated. The shared
scoreboard checks the BP fields of every status beat. The block model runs
BP on the live syndrome, seeds in slot order, and runs SSF on the syndrome
after the seed. A lane that reports ``k`` BP iterations where the model runs
more is replayed with BP capped at ``k``. The cut is accepted only if ``k``
iterations fit within ``DEADLINE - R``, where ``R`` is the larger of
BP_RESERVE and ``G`` (SPEC-BP-5), and ``k + 1`` would not, with the first
iteration starting at most ``G`` cycles after the last syndrome beat on an
idle block (or at most ``DEADLINE`` cycles after it
when the round waited behind another). A DEADLINE stop inside the seed must
report the model's first seeded qubits, in slot order, and no SSF flip.

For the current figures, see the README's Measured results. On the present
RTL at seed 1, the three ``full_bp`` tests (``make test-bp-full``) passed in
116 s after a 231 s build on two jobs. With the 49-beat schedules, use case 1
with BP had all 300 rounds within 800 cycles (99th percentile 338, maximum
460, mean 180.4), no round stopped by the deadline or cut by BP's reserve,
and all 300 equal to the model's uncut decode, and an iteration took 60 cycles
in both lanes in hard and soft rounds. The other figures of this paragraph
were measured on the RTL before the lane borders. At seed 1 the nine ``bp``
tests that came before ``test_flip_cap_after_seed`` (``make test``, suite
``top_bp``) passed. Use case 4 at 2,000 patterns (``make test-case4-full``)
matched the model on every beat, with no deadline stop, in about 31 minutes,
its build included, on one core of a loaded machine. The nine ``bp`` tests
also passed at seed 2.

.. list-table::
   :header-rows: 1
   :widths: 32 8 60

   * - Test
     - Build
     - What it checks
   * - ``test_case4_bp_matches_model``
     - bp
     - Code-capacity patterns at 2% on the 400-qubit code with no deadline,
       every beat against the model. CI runs 100 patterns, and
       ``make test-case4-full`` (``BOL_CASE4_PATTERNS=2000``) runs all
       2,000.
   * - ``test_case1_with_bp``
     - full_bp
     - Use case 1 with BP at its reset settings: 300 rounds at 0.5% on the
       1,600-qubit code, DEADLINE 1000. Every round must be whole and equal
       to the model's uncut decode, as in ``test_case1_latency``, so a round
       that the deadline stops or whose BP the reserve cuts fails the test.
       No Z status beat may come more than 1,000 cycles after the last
       syndrome beat, and 99% of the rounds must end within 800 cycles.
   * - ``test_iteration_length_hgp32``
     - full_bp
     - The gap between pulses of ``u_x_lane.u_lane.bp_iteration_start`` and
       ``u_z_lane.u_lane.bp_iteration_start`` on dense syndromes of the
       1,600-qubit code. It must equal ``L + D`` plus ``BOL_BP_ITER_OVERHEAD``
       (read from the header) and be at most 60 cycles. At L = 49 it is 60
       cycles in both lanes.
   * - ``test_reserve_cuts_bp``
     - bp
     - BP_RESERVE set so that 0 to 3 iterations fit, around each boundary,
       each round followed by a probe round. At least one round must be cut.
   * - ``test_deadline_inside_seed``
     - bp
     - A round whose seed has at least 16 qubits per lane, with DEADLINE
       swept across the seed, without and with random output stalls, each
       round followed by a probe round. At least one seed must be cut.
   * - ``test_deadline_inside_seed_non_monotonic``
     - bp
     - The same with every bank's rows mirrored in the placement and the
       schedule, so that the seed order is not the qubit order (design
       review R14).
   * - ``test_schedule_fault``
     - bp
     - An X-lane schedule that passes every loader rule and reads a pending
       posterior. Stop code BP_FAULT with no seed and no flip, ERRORS bit 6,
       ``irq`` with IRQ_ENABLE bit 6 and its clear, the Z lane unaffected, a
       probe round, and the fault again in the next round.
   * - ``test_bp_off_by_register``
     - bp
     - BP_ITERATIONS 0 gives rounds with no BP fields and the plain SSF
       result, and BP works again after it is set back to 8.
   * - ``test_bp_off_in_one_lane_by_beats``
     - bp
     - The 400-qubit code loaded with the X lane's placement and BP_BEATS 0
       and the Z lane's whole schedule. Four rounds at 2% must give no BP
       fields in the X lane, BP iterations in the Z lane in at least one
       round, and every beat equal to the model (SPEC-BP-5).
   * - ``test_flip_cap_after_seed``
     - bp
     - Three patterns whose seed leaves at least two SSF flips per lane, with
       BP_ITERATIONS 2, each at FLIP_CAP 0, 1, one below, at and one above
       the smaller planned flip count. The cap must count SSF commits only:
       a cap of 0 stops the round with FLIP_CAP right after the whole seed,
       a smaller cap stops after exactly that many flips, and a larger one
       changes nothing. Then a seed that clears the syndrome, which must end
       CONVERGED at FLIP_CAP 0 and 1 (SPEC-BP-8). A probe round follows.
   * - ``test_reload_smaller_code_with_bp``
     - bp
     - Rounds on the 400-qubit code, then a load of the 100-qubit code with
       its own shorter schedules. Rounds must match a model that holds only
       the new tables, then a probe round.
   * - ``test_loader_refuses_bad_schedules``
     - bp
     - A beat where two processors name one bank, a check whose reads span
       past ``t_first + 3``, and a qubit placed twice. Each commit is refused
       with the VIOLATION value from the model's commit rules (valid, lane,
       table 3, kind, detail, sub-table, entry) and ERRORS bit 3, and a good
       load then decodes.
   * - ``test_reserve_written_mid_round``
     - bp
     - A round latches a reserve that allows one iteration, and BP_RESERVE
       is written to 0 while it decodes. That round must run at most one
       iteration, and the next round runs more (design review R17). The
       same write then lands between the first and the last beat of frames
       slowed by random gaps, and those rounds must also run at most one
       iteration.

Soft reliabilities (``test_soft``, ``test_soft_usecases``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests run on the BP builds, where ``HAS_SOFT`` is 1, and fail on a
build whose FEATURES report no BP or no soft. The block model takes SOFT and
the applied LLR table with each frame, packs the soft section from classes
per check, and predicts every beat of a soft round, so each output beat is
checked against it. No expected value comes from the design. The tests
return SOFT and the table to their reset values when they end.

.. list-table::
   :header-rows: 1
   :widths: 32 8 60

   * - Test
     - Build
     - What it checks
   * - ``test_soft::test_soft_registers``
     - bp
     - FEATURES bit 3, the reset values of SOFT and both tables, byte
       strobes on the shadow table, writes to the active table ignored, and
       LLR_APPLY alone and beside another CONTROL bit.
   * - ``test_soft::test_soft_costs_no_cycle``
     - bp
     - Rounds sent hard and then soft under the reset table, and under an
       applied table of all 127, at ``W`` = 1 and 2, give the same beats
       and the same cycles used (SPEC-SOFT-4, SPEC-SOFT-7).
   * - ``test_soft::test_soft_framing_errors``
     - bp
     - Soft frames one beat short, one beat long and of the hard length
       are answered FRAMING in both lanes and change no frame bit, and good
       soft frames in both buffers after each of them decode as the model
       says.
   * - ``test_soft::test_soft_written_at_first_beat``
     - bp
     - SOFT changed from 0 to 1 and from 1 to 0 with a frame's first beat
       before, in and after the write's BVALID cycle. A soft frame must
       decode when it latched 1 and be answered FRAMING when it latched 0.
   * - ``test_soft::test_table_applied_at_first_beat``
     - bp
     - LLR_APPLY with the first beat 3 and 1 cycles before, in, and 1 and 3
       cycles after the apply's BVALID cycle (design review R32).
   * - ``test_soft::test_soft_written_during_frame``
     - bp
     - SOFT written during a frame, which keeps its latched length and flag.
   * - ``test_soft::test_soft_round_taken_at_once``
     - bp
     - Lanes idle, so each round is taken in the cycle after its last beat.
       The last soft beat of each frame differs from those of the two
       frames before, which the model shows to decode differently (design
       review R28).
   * - ``test_soft::test_soft_frames_back_to_back``
     - bp
     - Both round buffers filled with soft frames while a soft round
       decodes.
   * - ``test_soft::test_soft_every_class``
     - bp
     - Every check in one class, for each class, under a table whose
       entries differ and whose class 0 maps to 0, then random classes. At
       least 8 of the 15 class rounds must decode differently from class 15
       in the model, so that the classes show in the output.
   * - ``test_soft::test_soft_no_code``
     - bp
     - Soft and hard lengths of frame without a code are answered NO_CODE
       and counted, and soft rounds after the load decode as the model
       says.
   * - ``test_soft::test_readout_between_soft_rounds``
     - bp
     - Readouts between soft rounds whose classes are all 0 under a table
       that maps class 0 to 0, so a readout that read classes would differ
       from the model's hard decode (design review R29).
   * - ``test_soft::test_soft_across_code_loads``
     - bp
     - Soft rounds on the 400-qubit code, a readout as the first frame
       after a smaller code is loaded, soft rounds on it, and soft rounds
       on the larger code again, with SOFT and the table kept across the
       loads.
   * - ``test_soft::test_soft_window_and_clear``
     - bp
     - Soft rounds at ``W`` = 1 and 2 and across FRAME_CLEAR.
   * - ``test_soft::test_soft_deadline_and_reserve_cuts``
     - bp
     - Soft rounds cut by the deadline, and by a reserve swept so that BP
       runs 0 to 3 iterations, against the model truncated at the block's
       cut.
   * - ``test_soft::test_reset_in_mid_soft_frame``
     - bp
     - A reset in the middle of a soft frame returns SOFT and both tables
       to their reset values, and every port takes a transfer in the first
       cycle after it.
   * - ``test_bp::test_iteration_length_hgp32_soft``
     - full_bp
     - The BP iteration of the 1,600-qubit code in soft rounds, against 60
       cycles (``make test-bp-full``, outside CI, design review R31).
   * - ``test_soft_usecases::test_soft_latency``
     - full_bp
     - The soft latency target: 1,600-qubit code, ``W = 2``,
       phenomenological ``p = q = 0.1%`` with classes and the study table,
       300 rounds in shots of 10 with FRAME_CLEAR between shots, DEADLINE
       1000. Every round must be whole and equal to the model's uncut
       decode, as in ``test_case1_latency``, so a round that the deadline
       stops or whose BP the reserve cuts fails the test, and 99% of the
       rounds must end within 800 cycles (``make test-soft-latency``,
       outside CI).
   * - ``test_soft_usecases::test_soft_streaming``
     - bp
     - The soft streaming target: 400-qubit code, ``W = 2``, circuit-level
       noise at ``p = 0.05%`` with classes and the study table, rounds at
       the 533-cycle period with random output stalls in shots that end in
       a readout. No overrun, every beat equal, the frame equal after every
       whole round, the parities equal and each residual checked with
       galois. CI runs 4 shots of 10 rounds, and ``make
       test-soft-streaming`` all 20.

Unit tests
~~~~~~~~~~

Each unit testbench compares its unit with a model of its own or with the
rules of the interface document.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Tests
   * - Scoring engine
     - ``test_score_engine``: ``back_to_back_random``, ``gapped_random``,
       ``uniform_syndromes``, ``exact_ties``, ``extreme_generators``,
       ``absent_slots_ignored``, ``reset_mid_stream``, every result against
       ``score_model.py``. ``test_rank_table`` (pytest):
       ``test_table_covers_feasible_pairs``,
       ``test_infeasible_pairs_rank_zero``,
       ``test_order_matches_rational_comparison``,
       ``test_rank_matches_model_count``, ``test_inverse_functions``.
   * - Selector
     - ``test_selector``: ``random_update_stream``, ``exact_ties``,
       ``clear_behaviour``, ``reset_mid_stream``, ``sweep_and_commit``,
       every selection against a model, with ``bol_selector_chk`` bound.
   * - Commit
     - ``test_commit``: ``beat_packing``, ``toggle_masks``,
       ``atomic_and_back_to_back``, ``reset_mid_commit``.
   * - Host registers
     - ``test_host_regs``: ``test_reset_values``, ``test_register_access``,
       ``test_slverr``, ``test_errors_and_irq``, ``test_counters``,
       ``test_load_sequence``, ``test_bad_geometry``, ``test_frame_clear``,
       ``test_random_access``, ``test_read_during_write``,
       ``test_reset_mid_transaction``, ``test_reload_during_commit``,
       ``test_same_cycle_rules``, ``test_bp_beats``, ``test_num_logicals``
       (NUM_LOGICALS only in load mode and before the first table word,
       refused during a commit, above ``MAX_LOGICALS`` refused as
       BAD_GEOMETRY in a readout build and ignored without one, reset to
       zero) and ``test_readout_limit_timing`` (a READOUT_LIMIT write reaches
       the latched parameter bundle in the same cycle as a FLIP_CAP write and
       touches no other field).
   * - Syndrome ingest
     - ``test_syn_ingest``: ``test_decode_frames``, ``test_framing_errors``,
       ``test_no_code``, ``test_overrun_counted_once``,
       ``test_two_buffers_then_hold``, ``test_hold_mid_frame``,
       ``test_elapsed_count``, ``test_reset_mid_frame``,
       ``test_first_cycle_after_reset``, ``test_random_stream`` (readout
       frames among the rounds in a readout build),
       ``test_readout_frames`` (``n`` at and around whole beats with random
       pad bits), ``test_readout_lengths`` (short, long, one-part, one-beat
       and syndrome-length readouts and a readout length without the flag
       answered FRAMING) and ``test_readout_behind_round``. Without readout,
       every readout frame must be a framing error.
   * - Table loader
     - ``test_loader``: ``test_violation_kinds``, ``test_kind_priority``,
       ``test_slverr_cases``, ``test_word_order``, ``test_entry_two_bursts``,
       ``test_rewrite_entry``, ``test_unwritten_commit``,
       ``test_tables_touched``, ``test_clear_then_load``,
       ``test_first_cycle_after_clear``, ``test_random_traffic``,
       ``test_reset_mid_burst``, ``test_read_ports``,
       ``test_commit_during_burst``, ``test_adjacency_order``,
       ``test_extended_table_access``, ``test_extended_arrival_checks``,
       ``test_commit_lane_checks``, ``test_logical_masks`` (SLVERR for words
       outside the build or without readout, each arrival rule for mask
       words alone, every operator count at the word boundaries, and random
       words against the loader model).
   * - Correction output
     - ``cor_output_tests``: ``random_traffic``, ``reset_in_traffic``,
       ``full_throughput``, ``status_waits_for_other_lane``,
       ``readout_traffic`` (readout rounds among ordinary rounds under
       stalls, for 0 to 4 parity beats per lane) and ``readout_order``
       (parity beats only after the Z status, back to back, holding off the
       next round, and ``tlast`` on the Z status when there is none).
   * - Readout decoder
     - ``test_readout``, see "Readout testbench" above.
   * - Collector
     - ``test_collector``: ``test_walk_lengths``, ``test_first_epochs``,
       ``test_duplicates_across_checks``, ``test_out_of_range_entries``,
       ``test_hash_set_burst``, ``test_sweep_fallback_exactly_once``,
       ``test_abort_mid_walk``, ``test_abort_mid_sweep``,
       ``test_reset_mid_epoch``, ``test_random_epochs``,
       ``test_probe_same_generator_back_to_back``,
       ``test_bucket_fills_back_to_back``,
       ``test_set_fills_with_write_in_flight``,
       ``test_clear_with_probe_in_read_stage``, against a
       check-to-generator table and an epoch model of the testbench's own
       (``collector_model.py``), with ``bol_collector_chk``,
       ``bol_collector_walk_chk``, ``bol_hash_set_chk`` and
       ``bol_hash_set_formal_chk`` bound. See "Collector testbench" below.
   * - Lane
     - ``test_lane``: ``test_single_error``, ``test_framing_and_no_code``,
       ``test_random_rounds``, ``test_flip_cap_then_fresh_error``,
       ``test_deadline``, ``test_output_stall``, against a brute-force model
       and with the frame flops read after every round, with
       ``bol_lane_chk``, ``bol_collector_chk``, ``bol_selector_chk`` and
       ``bol_code_tables_chk`` bound. ``test_tracker``:
       ``test_tracker_random``, ``test_tracker_clear_in_flight``.
   * - BP pre-decoder
     - ``test_bp_unit`` on ``bol_bp``: ``test_random_codes``,
       ``test_scale_sweep``, ``test_iterations_and_priors``,
       ``test_saturation``, ``test_first_iteration_convergence``,
       ``test_schedule_fault``, ``test_bp_off``, ``test_reserve_cut``,
       ``test_deadline_inside_seed``, ``test_non_monotonic_placement``,
       ``test_reset_mid_iteration``, ``test_reload_smaller``,
       ``test_commit_checker``, ``test_check_limit_decode``,
       ``test_iteration_length``, ``test_soft_rounds``,
       ``test_round_inputs_taken_at_start`` (iterations, scaling, prior and
       soft flag changed in the cycle after the start, the run checked
       against the values at the start). The bench
       writes the tables in random order, answers the qubit-to-check reads
       one cycle later, applies every toggle to its own frame and
       syndromes, models a 32-beat output FIFO with random stalls, and
       drives the deadline counter and the deadline limit. Every run is
       compared with the model's BP (iterations run, fault, seeded count,
       each toggle with its checks, each correction beat), the gap between
       iterations must be ``L + D`` plus the overhead, every iteration must
       start within ``DEADLINE - BP_RESERVE``, no toggle may come more than
       2 cycles after the deadline limit, and the FIFO must keep a beat
       free for the status beat. Codes are random check matrices of weight
       up to 8 with schedules from the model's compiler and from a greedy
       scheduler of the bench. The faulty schedules come from the same
       scheduler with the pending rule loosened, and pass the model's
       loader rules.

Collector testbench
~~~~~~~~~~~~~~~~~~~

The collector testbench drives ``bol_collector`` alone, one cycle per step,
and checks it against a model of the epoch that knows nothing of the hash
functions. It answers every check-to-generator read in the next cycle from a
random table of its own, and drives random values on ``c2g_rd_data``,
``changed_checks`` and ``changed_mask`` in every other cycle. The list of a
changed epoch is the one given with the last ``changed_valid`` since the
previous ``epoch_start``, in the same cycle as ``epoch_start``, some idle
cycles before it or while the previous epoch runs. ``live``, ``num_gens``
and ``num_checks`` change only between epochs, and ``adj_hold`` is random,
in single cycles or in bursts. Table entries may name a generator twice, a
generator at or above ``num_gens``, or any 10-bit index, and changed lists
and ``live`` may name checks at or above ``num_checks``.

The model's epoch holds the generators below ``num_gens`` that the walked
checks name, where the walk is the set bits of ``live`` below
``num_checks`` in a first epoch, or the changed list's checks below
``num_checks``. The testbench checks these rules:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Where
     - Rule
   * - Every cycle
     - No adjacency read while ``adj_hold`` is high or in an abort cycle.
       Enabled ports name distinct banks. ``disp_valid`` and ``disp_gen``
       of each port equal its read of the cycle before. A check-to-generator
       read names a walked check of the running epoch. ``overflow`` is high
       for one cycle at most. A check-to-generator read or an ``overflow``
       pulse in the cycle after an abort is ignored, because it can still
       come from the aborted walk.
   * - Each dispatch
     - Inside a running epoch, below ``num_gens``, and not yet dispatched in
       the epoch. Nothing is dispatched from the cycle after ``abort`` or
       ``done`` until the next ``epoch_start``.
   * - ``overflow``
     - At most once per epoch, never in an epoch that names fewer than five
       distinct generators.
   * - ``done``
     - Once per epoch that was not aborted, in a cycle after the last
       dispatch. The generators dispatched equal the model's epoch, or every
       generator below ``num_gens`` when ``overflow`` pulsed. An epoch of
       more than 256 generators without ``overflow`` fails.
   * - Time
     - ``done`` within ``300 + 24 w + (4 g / e + 64) / (1 - h)`` cycles of
       ``epoch_start``, for ``w`` walked checks, ``g`` generators, ``e``
       engines and a hold share ``h`` (taken as 0.95 at most). ``busy``
       falls within 200 cycles of ``done`` or ``abort``.

Each test also requires that its stimulus did what it was meant to, for
example that enough epochs named more than 256 generators or were still
running at their abort, and fails otherwise.

The four probe tests also use the two hash functions of the specification,
to aim their stimulus at chosen buckets, and read the hash set's rows back
in every cycle. An
entry must stay in its bucket and way until a clear, the set must be empty
in the cycle after a clear and stay empty until the next epoch starts, no
generator may sit in the set twice or in a
bucket that is not one of its two candidates, and at ``done`` of an epoch
without ``overflow`` the set must hold exactly the dispatched generators.
Each test counts the hazard that it is meant to meet and fails below its
minimum:

.. list-table::
   :header-rows: 1
   :widths: 34 48 18

   * - Test
     - Hazard counted
     - Minimum
   * - ``test_probe_same_generator_back_to_back``
     - A generator, not yet in the set, is taken by the set in two
       consecutive cycles. Every check's entry repeats one group of
       generators, and neighbouring checks share half of them.
     - 100
   * - ``test_bucket_fills_back_to_back``
     - A bucket is written in two consecutive cycles, the second write
       being its fourth entry. The walked generators have both candidates
       in a few buckets.
     - 8
   * - ``test_set_fills_with_write_in_flight``
     - The set fills while the last grant's writes are still forwarded, and
       one of them went into a candidate bucket of the lane that found both
       buckets full.
     - 3
   * - ``test_clear_with_probe_in_read_stage``
     - An abort in a cycle in which the set takes a probe, and an abort
       while a probe waits in the grant stage.
     - 10 of each

The first and the last test run on every size. The other two need more
generators than the set holds. Each was seen to fail on a copy of the
design with a planted fault: forwarding removed (the first three tests) and
the grant stage left standing through a clear (the last).

Model tests
~~~~~~~~~~~

The model tests in ``dv/model/tests`` (pytest) check the model against an
exhaustive search over every subset (``reference.py``) and against the
specification's formats. They are ``test_ssf`` (brute-force comparisons,
each tie rule, each stop, incremental against full rescoring),
``test_block`` (frames, framing and no-code rounds, beat packing, status
fields, deadline cuts, latched parameters, single-shot frame, reload),
``test_tables`` (table words, addresses, limits, every violation kind),
``test_codes`` (the seeded product codes), ``test_flip_statistics``, and
the BP tests below.
``test_flip_statistics::test_flips_per_round_hgp32`` checks the invariants of
every planned flip over 300 case 1 rounds and prints the flip counts against
the 16-flip budget of the architecture, without failing on a miss.

The window model (``dv/model/window.py``), with circuit-level and
phenomenological noise from stim (``dv/model/noise.py``), has tests of its
own, ``test_window`` (28 tests) and ``test_noise`` (14). At ``W = 1`` the
window model runs beside the single-shot block model and must match it on
every output bit, in rounds with cuts, flip caps, clears, framing and
no-code rounds, reloads, readouts and rounds with BP. Its order of flips
is checked against ``ssf_plan`` at one layer and against an exhaustive
search with exact fractions at one, two and three layers. The ``W = 2``
cases are the directed ones of the specification (first round after a
clear, a data error seen twice, a lone measurement error, an error split
across two rounds, ties, cuts, framing rounds, register rules, both BP
syndromes), and random runs with BP off and on assert the three invariants
in window form. ``make model-window`` runs the benefit study
(``dv/model/window_study.py``) outside CI, and the README gives its
figures.

BP model and figures
~~~~~~~~~~~~~~~~~~~~

The BP model (``dv/model/bp.py``) executes the loaded placement and
schedule words with the fixed-point arithmetic of the specification. It
checks every beat for a read of a pending slot, which abandons BP, and it
replays a reserve cut from a given iteration count. Every valid schedule
gives the result of processing its checks one at a time in order of their
first beat, so the model processes all checks of one first beat at once,
over a batch of syndromes. An iteration takes L + 8 + 3 cycles, with the
iteration overhead of the specification.

The host's compiler (``dv/model/bp_schedule.py``) assigns each qubit a port
group so that no check has more than two qubits in a group, and gives each
check a start beat. It then places the qubits of each group in banks and
orders the reads of each check within its two beats, so that no bank is
read twice in a beat and no slot is read again before its write-back. For a
hypergraph product the start of a check is the sum of two labels modulo a
period. The label of the check's row of the classical code keeps the checks
through each bit at least 10 beats apart, so their reads may come in any
order. The label of the check's bit comes from a colouring of the bits in
which the bits of one row differ, with the colours placed at least 9 beats
apart around the period. Where two colours are only 9 beats apart, the
earlier check must not read the shared qubit on its second beat while the
later check reads it on its first, and the bank search orders the reads to
avoid this. Other codes get two-beat slots, with checks that share a qubit
at least five slots apart. The compiler checks its result with the loader's
commit rules and the pending rule, and raises ``ScheduleError`` when it
finds none.

The BP tests are these:

- ``test_bp``: single checks worked by hand (the rounding of every scaling
  factor, the second minimum of 127 for one edge, saturation of messages at
  31 and of posteriors at 127 and -127), two checks that converge in the
  second iteration, a zero syndrome that converges in the first, the
  iteration count, the reserve cap, a schedule that passes the loader and
  reads a pending slot (including the read at exactly ``t' + D``), and
  ``check_tables`` on each violation kind and the walk order.
- ``test_bp_schedule``: compiled schedules of three small codes against a
  scalar model of the arithmetic (``bp_reference.py``, one check at a time
  in plain integers), both lanes of the 400-qubit and 1,600-qubit codes
  with their lengths printed, the 1,600-qubit code held to 49 beats, and
  codes that cannot be scheduled.
- ``test_bp_block``: rounds with BP in the block model (stop order, seed in
  slot order, SSF after the seed, flip cap 0 after the seed, a cut inside
  the seed, the reserve replay and its rule, a schedule fault).

``make model-figures`` runs ``dv/model/figures.py`` outside CI and prints the
figures below for two seed sets. It took about 20 minutes on a loaded
eight-core machine, with the schedules compiled afresh. It fails when a
target of either set is missed. ``--seed-set tuning`` or ``--seed-set
check`` runs one set alone. The compiled schedules are cached under
``build/bp_schedules``. The options ``--prior``, ``--scale`` and
``--iterations`` rerun it with other register values. The latency is
projected from the architecture's budget: iterations x (L + 8 + 3) cycles,
then 40 cycles of seed, then, when the syndrome after the seed is not zero,
a first epoch of 260 cycles and 31 cycles per SSF flip. A lane with a zero
syndrome takes 40 cycles, and a round takes its slower lane.

.. list-table::
   :header-rows: 1
   :widths: 34 36 18 12

   * - Figure
     - At the reset values (prior 16, scale 12/16, 8 iterations)
     - Target
     - Measured by
   * - Schedule length, 1,600-qubit code
     - 49 beats in the X lane and 49 in the Z lane, 60 cycles per
       iteration
     - 60 cycles, met
     - ``make model-figures``
   * - Schedule length, 400-qubit code
     - 47 beats in the X lane and 47 in the Z lane, 58 cycles per
       iteration
     - none
     - ``make model-figures``
   * - Case 1: lane rounds in which BP converges within 8 iterations
     - 599 of 600 (99.8%)
     - none
     - ``make model-figures``
   * - Case 1: iterations run (count of lane rounds)
     - 507 at 2, 90 at 3, one each at 5, 6 and 8
     - none
     - ``make model-figures``
   * - Case 1: projected latency, L = 49
     - 99th percentile 220 cycles, largest 811, one round of 300 above
       800, none above 1,000
     - 800 and 1,000 cycles, met
     - ``make model-figures``
   * - Case 4: failures of bit-accurate and floating-point BP+SSF, X lane
     - 237 and 221, ratio 1.07
     - 1.1, met
     - ``make model-figures``
   * - Case 4: the same, Z lane
     - 231 and 219, ratio 1.05
     - 1.1, met
     - ``make model-figures``
   * - Check seeds, case 1: lane rounds in which BP converges within 8
       iterations
     - 600 of 600 (100%), 499 at 2 iterations, 99 at 3, 2 at 4
     - none
     - ``make model-figures``
   * - Check seeds, case 1: projected latency, L = 49
     - 99th percentile 220 cycles, largest 280, none above 800
     - 800 and 1,000 cycles, met
     - ``make model-figures``
   * - Check seeds, case 4: failures of bit-accurate and floating-point
       BP+SSF, X lane
     - 253 and 243, ratio 1.04
     - 1.1, met
     - ``make model-figures``
   * - Check seeds, case 4: the same, Z lane
     - 204 and 198, ratio 1.03
     - 1.1, met
     - ``make model-figures``

Case 1 is 300 rounds of the 1,600-qubit code at 0.5% i.i.d. errors on each
type, with errors kept in the data and the model's frame carried from round
to round. Case 4 is 2,000 patterns per lane of the 400-qubit code at 2%.
The tuning seeds are 1600 (case 1) and 400 (case 4), and the rows without a
prefix above are theirs. The check seeds are 16001 and 4001. A pattern fails when the correction leaves
a nonzero syndrome, or a residual outside the row space of the lane's
generators, tested by row reduction over GF(2) in NumPy
(``dv/model/gf2.py``). The floating-point reference (``bp_float.py``) is
layered normalized min-sum with the prior ln((1 - p) / p), the same scaling
factor and iteration count and the same check order, and it stops a
pattern once its hard decision has the measured syndrome. SSF alone fails
on 738 (X) and 746 (Z) of these patterns.

The model meets every BP target at the reset values on both seed sets. The
case 1 latency is a projection from the budget, not a measurement of the
RTL. The reset prior of 16 was chosen after a prior of 32 missed both
targets on the tuning seeds. The check seeds took no part in that choice,
and they meet the case 4 ratio with the same prior, so that figure is
confirmed on patterns apart from the tuning. Only one other prior was tried
on the tuning seeds, so 16 is not shown to be the best value. With a prior of 32 (``BUILD_DIR=build python3
dv/model/figures.py --prior 32``) BP converges in 132 of 600 lane rounds,
the projected 99th percentile is 811 cycles, and the case 4 ratios are
1.31 (X) and 1.32 (Z), so the targets of both cases are missed. The
figures depend on the order of the checks' first beats, because BP is
layered, so they hold for the schedules that the committed compiler
produces.

Bound checkers
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Checker
     - Properties
   * - ``bol_lane_chk``
     - ``a_live_matches_frame``, ``a_toggle_hits_both``,
       ``a_weight_counts_pos``, ``a_zero_flag``, ``a_tracker_one_job``,
       ``a_commit_gain_positive``, ``a_commit_lowers_weight``,
       ``a_scored_once``, ``a_start_when_idle``, ``a_start_clean``,
       ``a_push_with_room``
   * - ``bol_term_ctrl_chk``
     - ``a_idle_is_clean`` (the lane's registered idle flag equals its
       clean state in every cycle; also in the lane proof by parts)
   * - ``bol_top_chk``
     - ``axil_aw_held``, ``axil_w_held``, ``axil_b_held``, ``axil_ar_held``,
       ``axil_r_held``, ``axil_quiet_in_reset``, ``axil_known``,
       ``axil_b_after_aw_and_w``, ``axil_r_after_ar``,
       ``lanes_start_together``, ``start_crosses_border`` (a start reaches
       the lanes two cycles after the shared units issue it),
       ``start_only_when_idle``,
       ``start_only_with_round``, ``lanes_leave_idle``, and
       ``bol_axis_chk`` on both streams (``valid_held``,
       ``payload_stable``, ``handshake_known``, ``payload_known``,
       ``no_valid_in_reset``, ``no_ready_in_reset``)
   * - ``bol_lane_border_chk``
     - ``credits_within_depth`` (a lane's credits never exceed the depth of
       its FIFO), ``no_push_without_credit``, ``no_release_at_full`` (no
       credit comes back while every entry is free)
   * - ``bol_lane_link_chk``
     - One assertion per flag and table size with a reset value that
       crosses the border, named ``<signal>_passed``: while the lane listens
       (one cycle after its reset register rises), each value it sees is
       the shared units' value of the cycle before, and while the shared
       units are out of reset each lane flag they see is the lane's flag of
       the cycle before. The lane leaves reset a cycle before the link, so
       in its first cycle it sees the link's reset values, which must equal
       what the shared units drive in reset. The readout's room is high in
       reset, so ``ro_room_given`` only asserts that the lane sees no room
       the shared side did not give
   * - ``bol_table_loader_chk``
     - ``aw_held``, ``aw_stable``, ``w_held``, ``w_stable``,
       ``wlast_on_count``, ``b_held``, ``b_stable``, ``b_error_on_drop``,
       ``b_after_last``, ``one_burst``, ``w_inside_burst``,
       ``aw_closed_clearing``, ``closed_in_reset``, ``write_one_lane``,
       ``write_not_clearing``, ``commit_done_pulse``
   * - ``bol_code_tables_chk``
     - ``distinct_banks``, ``no_read_clearing``, ``no_read_writing``,
       ``no_write_clearing``, ``clear_starts``, ``clear_bounded``,
       ``clear_ends``
   * - ``bol_collector_chk``
     - ``a_start_idle``, ``a_num_gens_stable``, ``a_done_pulse``,
       ``a_read_dispatch``, ``a_dispatch_read``, ``a_distinct_banks``,
       ``a_dispatch_in_epoch``, ``a_dispatch_range``, ``a_dispatch_once``,
       ``a_dispatch_all``, ``a_done_in_epoch``
   * - ``bol_collector_walk_chk``
     - ``a_word_pick_lowest`` (the word that the walk keeps picked in
       ``word_pick_reg`` is the lowest word that still holds a set bit)
   * - ``bol_hash_set_chk``
     - ``a_bucket_way_free``, ``a_bucket_one_write``, ``a_entry_bucket``,
       ``a_once_in_row``, ``a_once_in_set``
   * - ``bol_hash_set_formal_chk``
     - The hash set proof's properties and induction invariants (see
       Formal proof): ``a_queued_once``, ``a_one_lane_per_gen``,
       ``a_lookup_exact``, ``a_nothing_lost``, ``a_full_when_full``,
       ``a_entries_queued``, ``a_entry_count``, ``a_rows_match``,
       ``a_owed_pending``, ``a_fixed_home``, ``a_home_bucket``,
       ``a_forward_in_rows``, ``a_forward_hit``, ``a_forward_same``,
       ``a_forward_ways``, ``a_stage_view``, ``a_free_way``,
       ``a_rows_in_order``
   * - ``bol_selector_chk``
     - ``a_no_update_in_selection``, ``a_done_follows_start``,
       ``a_done_has_start``, ``a_clear_empties``, ``a_empty_total``,
       ``a_gen_range``, ``a_rank_range``, ``a_distinct_gens``,
       ``a_total_count``, ``a_no_rank_zero``, ``a_rank_count``,
       ``a_found_valid``, ``a_found_rank``, ``a_found_mask``,
       ``a_found_best``, ``a_not_found_empty``
   * - ``bol_selector_formal_chk``
     - ``a_nothing_survives_clear``, ``a_found_when_held``,
       ``a_names_best``, ``a_empty_when_none``
   * - ``bol_score_engine_chk``
     - ``a_result_latency``, ``a_result_has_input``,
       ``a_result_names_input``, ``a_result_rank``, ``a_result_subset``,
       ``a_result_gain_is_drop``
   * - ``bol_commit_chk``
     - ``a_reads_own_entries``, ``a_toggles_subset``,
       ``a_changes_reported_once``
   * - ``bol_tracker_chk``
     - ``a_frame_toggled``, ``a_weight_follows_live``
   * - ``bol_fifo_chk``
     - ``no_push_when_full``, ``no_pop_when_empty``, ``free_matches_count``,
       ``full_matches_count``, ``empty_matches_count``, ``head_matches``
   * - ``bol_cor_output_chk``
     - ``no_readout_kind_pushed``, ``no_readout_status`` (builds without
       readout), ``status_kinds_match``, ``ready_only_for_parity``,
       ``no_lane_beat_in_parity``, ``parity_count``, ``parity_lane_order``,
       ``ro_valid_held``, ``ro_payload_stable``
   * - ``bol_readout_chk``, ``bol_readout_lane_chk``,
       ``bol_readout_tables_chk`` (builds with readout)
     - ``a_take_when_idle``, ``a_fold_after_capture`` (the frame is
       applied in the cycle after the capture), ``a_walk_after_fold``,
       ``a_walk_in_order``, ``a_walk_bounded``,
       ``a_start_after_walk``, ``a_start_on_quiet_lanes``,
       ``a_lanes_leave_idle``, ``a_beats_after_lanes``, ``a_beat_held``,
       ``a_x_beats_first``, ``a_beats_counted``, ``a_clear_at_end``,
       ``a_clear_then_idle``, ``a_done_with_clear``, ``a_table_clear_idle``,
       ``a_drain_one_per_bank``, ``a_drain_lowest_first``,
       ``a_drain_within_last``, ``a_drain_progress`` (the toggle queue's
       drain takes one slot per mask bank in a cycle, the lowest pending
       one first, finishes each entry by its last planned round and never
       idles with an entry in hand), ``a_queue_no_overflow``,
       ``a_walk_or_drain``, ``a_capture_quiet``,
       ``a_no_read_writing``, ``a_walk_or_seed``, ``a_walk_not_loading``

Every bound checker holds its checks off until it has seen its reset
asserted (``reset_seen``). The resets of the lanes and of the shared units
pass through registers, which hold arbitrary values before the first clock
edges, so a checker that started at once could fail on a block that has not
yet been reset. The checks that apply during reset, such as
``no_valid_in_reset`` and ``axil_quiet_in_reset``, run from the first
cycle.

A check that compares with another cycle is disabled by the reset of the
logic it judges, so that it takes no value from a cycle in reset, in which a
flop may still hold its value from before. The table loader checker is
bound at the top for this reason. It judges the master's rules
(``aw_held``, ``aw_stable``, ``w_held``, ``w_stable`` and
``wlast_on_count``) only while ``rst_n`` is high, and the loader's outputs
under the loader's own reset, which follows ``rst_n`` by a cycle. The checks
of ``bol_top_chk`` that follow a round start into later cycles
(``start_crosses_border``, ``lanes_leave_idle`` and
``window_crosses_border``) use the shared units' reset, and
``bol_bp_chk.a_read_matches_request`` expects no bank read in the first
cycle after the lane's reset.

``a_scored_once`` requires every generator next to a check that changed
since the last selection to be scored exactly once before the next one,
every generator once after the hash set fills, any other generator at most
once, and no generator at or above the geometry.

Five assertions that look at every generator, or at every pair of window
elements, are evaluated only in the cycles where their verdict can change,
to save simulation time, which an evaluation in every cycle spends in
proportion to the generator count. ``a_scored_once`` walks the adjacent
checks of every generator at each ``sel_start`` and counts the scores of the
engines' generators only. The
selector's counts (``a_total_count``, ``a_no_rank_zero`` and
``a_rank_count``) are recounted when the update pipeline is empty and the
store, the rank counts or the total differ from the last recount, and
``a_window_same`` compares the collector's bank pairs when the window
differs from the last comparison. Each reports the same first failure, in
the same cycle, as an evaluation in every cycle would.
The six tests of the full-size lane bench (``dv/unit/lane/run.py full``)
took 33 s of simulation against 65 s with the lane checker evaluated in
every cycle, and the five tests of the selector bench at 1,024 generators
and four engines took 4.5 s against 6.7 s, both on a machine shared with
other jobs.

Each of them was shown to fire on a fault planted in a copy of the RTL. The
faults below are deliberate test bugs, never applied to the design, and were
run on the unit benches named, with the error limit raised so that every
failing assertion is reported.

.. list-table::
   :header-rows: 1
   :widths: 22 34 24 20

   * - Assertion
     - Planted fault
     - Bench
     - First report
   * - ``a_scored_once`` (score 0)
     - ``bol_lane.v``: engine results kept when their epoch tag differs
       (``==`` to ``!=``), so no result reaches the selector
     - lane, engines2
     - 2,230,000 ns, generator 0 scored 0 times
   * - ``a_scored_once`` (score 2)
     - ``bol_collector.v``: every probe queued, not only added ones
       (``probe_added`` to ``probe_valid``), with the collector checker
       left out of the bench
     - lane, engines2
     - 2,240,000 ns, generator 1 scored 2 times
   * - ``a_rank_count``
     - ``bol_selector.v``: an update leaves its old rank's bucket even when
       the old entry was not valid
     - selector, 64x2
     - 24,000 ns
   * - ``a_total_count``
     - ``bol_selector.v``: an update lowers the total even when the old
       entry was not valid
     - selector, 64x2
     - 24,000 ns
   * - ``a_no_rank_zero``
     - ``bol_selector.v``: a rank-0 result stores a valid entry and is
       counted in the total (two lines)
     - selector, 64x2
     - 24,000 ns
   * - ``a_window_same``
     - ``bol_collector.v``: the window's bank pairs hold their old value
       (``window_same_reg`` loads itself)
     - collector, 64x4
     - 54,000 ns
   * - ``a_result_subset``
     - ``bol_score_engine.v``: ``best_of_four`` takes the higher position
       on a tie (``rank0 >= rank1`` to ``rank0 > rank1``)
     - lane, engines2
     - 7,820 ns, subset 04 where 01 was due
   * - ``a_changes_reported_once``
     - ``bol_commit.v``: a check toggles when its mask meets the subset at
       all (``^`` to ``|``)
     - commit
     - 36 ns

The same faults were run against the checkers as they were when they
evaluated in every cycle, and each reported its first failure at the same
time.

The last two faults were run against the present checkers only. On the
engine and selector benches the bench's own scoreboard fails a test half a
cycle before a checker samples the result, so the engine's fault was shown
on the lane bench. The assertions of ``bol_selector_formal_chk`` and
``bol_tracker_chk`` have not been shown to fire on a planted fault.

Cover points
~~~~~~~~~~~~

The cover points are ``cover property`` statements in
``dv/sva/bol_cover_chk.sv`` and ``dv/sva/bol_lane_border_chk.sv``, bound
in every top-level build, and ``dv/sva/bol_bp_cover_chk.sv`` and
``dv/sva/bol_term_bp_cover_chk.sv``, bound in the builds with BP and
readout. The BP unit testbench binds
``bol_bp_cover_chk`` as well. The points of soft reliabilities are in
the checkers of the units they watch (``dv/sva/bol_lane_chk.sv``,
``bol_class_store_chk.sv``, ``bol_bp_limit_cover_chk.sv``,
``bol_syn_ingest_chk.sv`` and ``bol_host_regs_chk.sv``). Each is
elaborated only in the builds that can reach it, under a ``HAS_SOFT``
generate branch or in a unit that exists only with soft, so
``cp_soft_refused`` is in the builds without soft alone. With
``--coverage`` each one is counted, and each must be hit by the CI tests,
at the top level or in a unit testbench.

.. list-table::
   :header-rows: 1
   :widths: 24 40 36

   * - Checker
     - Cover point
     - Hit by
   * - ``bol_term_cover_chk``
     - ``cp_zero_syndrome``, ``cp_flip_cap_zero``,
       ``cp_deadline_before_start``, ``cp_deadline_in_scoring``,
       ``cp_deadline_after_selection`` (the deadline expires between
       selection and commit), ``cp_deadline_waiting_for_room``,
       ``cp_deadline_during_commit``, ``cp_converged_no_candidate``,
       ``cp_converged_after_commit``, ``cp_flip_cap_after_commit``,
       ``cp_commit_waits_for_room``, ``cp_status_waits_for_room``,
       ``cp_commit_at_exact_room`` (a commit starts with exactly the room
       it needs), ``cp_commit_one_short`` (a commit waits one entry short
       of its room), ``cp_status_at_last_entry`` (a status beat takes the
       last free entry), ``cp_framing_round``, ``cp_no_code_round``
     - ``test_corners`` (zero syndrome, flip cap, deadline sweep, output
       stall, framing and no-code tests),
       ``test_output_stalls::test_deadline_while_waiting_for_room``.
       ``test_border`` alone hits the three room points on the test-size
       build, and ``cp_commit_one_short`` and ``cp_status_at_last_entry``
       on the ``bp`` build as well.
   * - ``bol_lane_border_chk``
     - ``cp_credits_spent`` (a lane's credits reach zero)
     - ``test_border``, on the test-size and ``bp`` builds
   * - ``bol_lane_cover_chk``
     - ``cp_hash_set_full``, ``cp_sweep_after_commit`` (the set fills in
       an epoch after a commit), ``cp_commit``
     - ``test_corners::test_hash_set_burst``,
       ``test_sweep_fallback::test_sweep_after_commit_small`` (counted), and
       ``test_sweep_fallback::test_sweep_after_commit`` on the full-size
       build, which is not instrumented
   * - ``bol_selector_cover_chk``
     - ``cp_tie_across_generators`` (a selection with more than one
       generator at the best rank)
     - ``test_corners::test_exact_ties``
   * - ``bol_host_cover_chk``
     - ``cp_load_request_in_round``, ``cp_load_request_in_commit``,
       ``cp_load_request_in_load``, ``cp_frame_clear_in_round``
     - ``test_corners::test_load_request_in_flight``,
       ``test_load_requests``, ``test_corners::test_frame_clear_in_flight``
   * - ``bol_top_cover_chk``
     - ``cp_round_during_output_stall`` (a first syndrome beat taken while
       the correction output is stalled), ``cp_overrun``
     - ``test_corners::test_round_during_output_stall``,
       ``test_corners::test_ingest_flow_rules``
   * - ``bol_bp_cover_chk``
     - ``cp_bp_off_by_register``, ``cp_bp_converged``,
       ``cp_bp_iteration_limit``, ``cp_bp_reserve_cut_before_first``,
       ``cp_bp_reserve_cut`` (a BP run cut by the reserve after at least
       one iteration), ``cp_bp_schedule_fault``
     - ``test_bp`` (reserve and schedule fault tests). ``cp_bp_off_by_register``
       is hit only by the BP unit testbench's ``test_bp_off`` (see below).
   * - ``bol_term_bp_cover_chk``
     - ``cp_bp_fault_stop``, ``cp_seed_cut_stop``,
       ``cp_converged_after_seed``, ``cp_flip_cap_after_seed``,
       ``cp_readout_round``, ``cp_readout_limit`` (a readout that reaches
       READOUT_LIMIT)
     - ``test_bp``, ``test_readout::test_readout_limit_reached``
   * - ``bol_window_cover_chk``
     - ``cp_window_commit`` (a commit at ``W = 2``),
       ``cp_window_zero_one_layer`` (the zero fast path at ``W = 2`` with
       checks left set in one layer), ``cp_window_first_after_clear``,
       ``cp_window_bp_seed``, ``cp_window_deadline_stop``,
       ``cp_window_then_readout`` (a readout after window rounds)
     - ``test_window``, ``test_window_events``
   * - ``bol_lane_soft_chk``
     - ``cp_soft_round_decoded`` (BP starts in a round whose soft flag is
       set), ``cp_soft_beat_while_soft_decodes`` (a soft beat for the
       other round buffer reaches the lane while a soft round decodes)
     - ``test_soft::test_soft_round_taken_at_once`` and
       ``test_soft_frames_back_to_back``. Of the ``test_soft`` tests,
       only ``test_soft_frames_back_to_back`` hits the second point.
   * - ``bol_class_store_chk``
     - ``cp_copy_buffer0`` and ``cp_copy_buffer1`` (the copy of each
       buffer's fill slot into the decode slot), ``cp_beat_caught_by_copy``
       (a beat of the started buffer still in the store's input register,
       not yet in its fill slot, in the start cycle or the cycle after it,
       design review R28)
     - ``test_soft::test_soft_round_taken_at_once``,
       ``test_soft_frames_back_to_back``, and the class store bench
       ``test_class_store``
   * - ``bol_bp_limit_cover_chk``, ``bol_syn_ingest_chk``,
       ``bol_host_regs_chk``
     - ``cp_class0_fetched`` and ``cp_class15_fetched`` (a check processor
       fetches class 0 or 15), ``cp_soft_frame_framing`` (a soft frame
       ends in a framing error), ``cp_readout_while_soft``,
       ``cp_soft_refused`` (a SOFT = 1 write refused)
     - ``test_soft``. ``cp_soft_refused`` is hit only by the host register
       bench ``test_host_regs`` on its builds without soft.

``cp_bp_off_by_register`` is bound in ``bol_bp`` and counts a start that
reaches the BP unit while the unit's own enable is low. The termination
control starts the BP unit only when BP is on for the round, so no
top-level test hits it. ``test_bp::test_bp_off_by_register`` (20 rounds at
BP_ITERATIONS 0 and 10 after it is set back to 8) and
``test_bp_off_in_one_lane_by_beats`` (four rounds with the X lane's
BP_BEATS at 0) pass on the instrumented ``bp`` model and leave the point at
zero. The BP unit testbench's ``test_bp_off`` drives such a start, and
its count is the one ``make coverage`` takes.

Coverage of the requirements
----------------------------

The table traces every numbered requirement of the specification to the
tests and properties that check it. A test named under "Exercised only"
drives the case but does not fail when the requirement is broken. Test
names are ``module::test``, unit tests are prefixed with their unit, and
properties are ``checker.property``.

.. list-table::
   :header-rows: 1
   :widths: 12 50 38

   * - Requirement
     - Checked by
     - Exercised only, and gaps
   * - SPEC-CODE-1
     - ``test_corners::test_code_at_limits``,
       ``test_limits::test_decode_at_build_limits``,
       ``test_ports::test_violation_kinds``,
       ``test_ports::test_commit_refusals``,
       ``test_ports::test_table_port_errors``, loader
       ``test_loader::test_violation_kinds`` (entries at every limit
       accepted), model ``test_tables::test_limits_raise`` and
       ``test_limits_at_maximum_pass``
     - ``test_limits::test_decode_at_build_limits`` decodes a code of
       ``MAX_QUBITS`` qubits and ``MAX_GENS`` generators on the lean build
       only, not on the full build with BP, and with no qubit in more than
       4 checks of a type.
   * - SPEC-CODE-2
     - Every decoding test (tables loaded by the driver from the model's
       own tables), ``test_ports::test_table_garbage_ignored``,
       ``test_ports::test_clear_then_first_burst``,
       ``test_ports::test_random_handshakes``, loader
       ``test_loader::test_entry_two_bursts``, ``test_rewrite_entry``,
       ``test_read_ports``, model ``test_tables::test_table_words_round_trip``
     -
   * - SPEC-CODE-3
     - ``test_ports::test_violation_kinds``,
       ``test_ports::test_commit_after_last_entry``, loader
       ``test_loader::test_violation_kinds`` (a refused entry never reaches
       the table RAM), ``test_kind_priority``, ``test_word_order``, model
       ``test_tables::test_entry_violations``
     - At the top level, an entry with a violation is shown unwritten only
       through the refused commit.
   * - SPEC-CODE-4
     - ``test_ports::test_commit_refusals``,
       ``test_ports::test_commit_after_last_entry``,
       ``test_ports::test_table_port_errors``,
       ``test_ports::test_table_garbage_ignored``,
       ``test_corners::test_no_code_rounds``, loader
       ``test_loader::test_unwritten_commit``, host registers
       ``test_host_regs::test_bad_geometry``, ``test_load_sequence``
     -
   * - SPEC-CODE-5
     - ``test_corners::test_load_request_in_flight``,
       ``test_corners::test_load_request_mid_frame``,
       ``test_corners::test_r1_after_reload``,
       ``test_ports::test_clear_then_first_burst``,
       ``test_usecases::test_case5_reload``,
       ``test_load_requests::test_load_request_during_commit``,
       ``test_load_request_in_load_mode`` (a known failure),
       ``test_reload_written_code_in_load_mode``,
       ``test_load_request_replaces_frame_clear``,
       ``test_border::test_load_request_after_round``,
       ``bol_table_loader_chk.aw_closed_clearing``,
       ``bol_table_loader_chk.write_not_clearing``,
       ``bol_code_tables_chk.no_write_clearing``, loader
       ``test_loader::test_clear_then_load``,
       ``test_first_cycle_after_clear``, host registers
       ``test_host_regs::test_load_sequence``,
       ``test_reload_during_commit``
     -
   * - SPEC-ALG-1
     - ``test_corners::test_single_error`` and
       ``test_two_errors_sharing_a_check`` (expected flips from the code, not
       the model), ``test_corners::test_exact_ties`` and ``test_code_at_limits`` (model
       confirmed by an independent enumeration), the scoreboard in every
       decoding test on both lanes, scoring engine ``test_score_engine``
       (all seven tests), model ``test_ssf::test_brute_force_random_lanes``
       and ``test_brute_force_named_codes``
     -
   * - SPEC-ALG-2
     - ``test_corners::test_exact_ties``,
       ``test_corners::test_code_at_limits``,
       ``bol_selector_chk.a_found_best``,
       ``bol_lane_chk.a_commit_gain_positive``, selector
       ``test_selector::exact_ties``, scoring engine
       ``test_score_engine::exact_ties``, model
       ``test_ssf::test_tie_across_generators_lower_index``,
       ``test_tie_inside_generator_lower_mask``,
       ``test_equal_ratio_larger_gain``, ``test_ratio_beats_larger_gain``
     -
   * - SPEC-ALG-3
     - ``test_corners::test_flip_cap``,
       ``test_corners::test_zero_syndrome_latency``,
       ``test_corners::test_deadline_sweep``, lane
       ``test_lane::test_flip_cap_then_fresh_error``, ``test_deadline``,
       model ``test_ssf::test_stop_zero``, ``test_stop_flip_cap``,
       ``test_stop_converged_without_candidate``
     - At the top level, CONVERGED at a cap equal to the plan is checked only
       when the drawn X-lane plan ends at zero weight. The model tests check
       it always.
   * - SPEC-ALG-4
     - The scoreboard in every decoding test,
       ``test_usecases::test_case2_streaming`` (probe and frame equality),
       ``test_corners::test_frame_clear_in_flight``,
       ``test_usecases::test_case5_reload``,
       ``bol_lane_chk.a_live_matches_frame``, lane
       ``test_lane::test_random_rounds`` (frame flops read), model
       ``test_block::test_single_shot_frame_tracks_data``
     -
   * - SPEC-ALG-5
     - ``test_corners::test_deadline_sweep`` (prefix and probe after every
       cut), ``test_corners::test_r1_after_deadline``,
       ``test_corners::test_stall_identical_beats``,
       ``test_output_stalls::test_deadline_while_waiting_for_room``,
       ``test_border::test_deadline_cut_points``,
       ``test_deadline_inside_sweep`` and
       ``test_deadline_inside_seed_at_ports`` (each cut a prefix of the
       plan, checked apart from the scoreboard), model
       ``test_block::test_apply_cut_keeps_first_flips``,
       ``test_deadline_cut_rules``
     -
   * - SPEC-INV-1
     - ``bol_lane_chk.a_live_matches_frame``,
       ``bol_lane_chk.a_toggle_hits_both``,
       ``bol_lane_chk.a_weight_counts_pos`` in every top-level and lane
       test, tracker ``test_tracker::test_tracker_random``, and
       ``frame_syndrome_is_code``, ``live_matches_frame``,
       ``window_pos_in_both``, ``window_neg_in_neither``,
       ``weight_counts_scores`` and ``weight_counts_live`` on the tracker
       in ``make formal``, and ``live_matches_frame``, ``toggle_hits_both``,
       ``weight_counts_live`` and ``frame_syndrome_is_code`` in the lane
       proof by parts (``bol_lane`` tasks of ``make formal`` and
       ``make formal-full``), with ``window_pos_in_both``,
       ``window_neg_in_neither`` and ``weight_counts_scores`` at ``W = 2``
       (``parts_window_prove`` and ``parts_window_free_prove`` in
       ``make formal-full``)
     - The tracker proof is unbounded, for both layers and for the count
       of checks with score +1 at either ``W``. The lane proof is
       bounded to 80 cycles on one code at either ``W`` (see Formal
       proof).
   * - SPEC-INV-2
     - ``bol_lane_chk.a_commit_gain_positive``,
       ``bol_lane_chk.a_commit_lowers_weight`` in every top-level and lane
       test, model ``test_ssf`` weight checks, ``commit_gain_positive``
       and ``commit_lowers_weight`` in the lane proof by parts
       (``bol_lane`` ``parts_prove`` and ``parts_free_prove`` in
       ``make formal``, ``parts_room_prove`` in ``make formal-full``), and
       the unit rules that the lane proof's stand-ins keep: the engine's
       ``result_rank``, ``result_subset`` and ``result_gain_is_drop``
       (``make formal-full``), the selector's ``names_best`` and the
       commit's ``checks_toggled`` and ``weight_follows_scores``
       (``make formal``), with their bound checkers. At ``W = 2`` the
       same assertions on the count of checks with score +1 in
       ``parts_window_prove`` and ``parts_window_free_prove``
       (``make formal-full``)
     - The lane proof holds 80 cycles, which hold the second commit, for
       one round from reset with one fill or held-back lane of the hash set
       or one stretch of short output room, and 27 cycles, which hold no
       commit, with every input free (see Formal proof). At ``W = 2`` it
       holds 80 cycles for one round from reset with one hash set event,
       which hold both commits (steps 31 and 55), and 27 cycles with every
       input free, in ``make formal-full`` only. The engine and
       commit proofs are unbounded, and the selector's is bounded to 8
       cycles (10 on two generators).
   * - SPEC-INV-3
     - ``bol_lane_chk.a_scored_once``,
       ``bol_collector_chk.a_dispatch_once``,
       ``bol_collector_chk.a_dispatch_all``, model
       ``test_ssf::test_incremental_matches_full_rescore``, and
       ``scored_once`` in the lane proof by parts (``make formal-full``
       and ``make formal``, at ``W = 2`` in ``parts_window_prove`` and
       ``parts_window_free_prove`` of ``make formal-full``), the collector
       and hash set proofs in
       ``make formal``, ``test_corners::test_hash_set_burst``
       (the set fills on both lanes, every beat equal to the model),
       ``test_sweep_fallback::test_sweep_after_commit`` and
       ``test_sweep_after_commit_small`` (the set fills in the epoch after a
       commit),
       collector ``test_collector`` (every test: each generator of the walked
       checks dispatched exactly once per epoch, or every generator once
       after the set fills)
     - The lane proof holds 80 cycles, which hold the rescore after the
       second commit, under the narrowed inputs of SPEC-INV-2, and the
       first epoch with every input free, at either ``W``. The collector proof is bounded
       to 13 cycles, with two generators in ``make formal`` and four in
       ``make formal-full``. The share of epochs after a commit that fall
       back to a sweep is reported by ``test_usecases::test_case1_latency``
       and not checked.
   * - SPEC-RND-1
     - ``test_corners::test_framing_error_under_stall``,
       ``test_corners::test_no_code_rounds``,
       ``test_corners::test_ingest_flow_rules``,
       ``test_readout::test_readout_frame_length``,
       ``test_readout_on_lean_build``, ingest
       ``test_syn_ingest::test_framing_errors``, ``test_no_code``,
       ``test_readout_lengths``, lane
       ``test_lane::test_framing_and_no_code``, model
       ``test_block::test_framing_rounds``
     -
   * - SPEC-RND-2
     - ``test_corners::test_ingest_flow_rules``,
       ``test_corners::test_round_during_output_stall``, ingest
       ``test_syn_ingest::test_overrun_counted_once``,
       ``test_two_buffers_then_hold``, ``test_hold_mid_frame``,
       ``test_random_stream``
     - ``test_ports::test_errors_irq_counters`` bounds OVERRUNS only loosely.
   * - SPEC-RND-3
     - ``test_corners::test_parameters_latched_at_first_beat``,
       ``test_host_edges::test_parameter_write_at_first_beat``,
       ``test_readout::test_readout_limit_written_in_reception``,
       ``test_bp::test_reserve_written_mid_round``, model
       ``test_block::test_parameters_latched_as_registers``
     - The write against a first beat is tested with FLIP_CAP only.
   * - SPEC-RND-4
     - ``bol_top_chk.lanes_start_together``,
       ``bol_top_chk.start_crosses_border``,
       ``bol_top_chk.start_only_when_idle``,
       ``bol_top_chk.lanes_leave_idle``, ``bol_lane_chk.a_start_when_idle``,
       ``bol_lane_chk.a_start_clean``
     - Every decoding test drives it.
   * - SPEC-RND-5
     - ``test_corners::test_deadline_sweep``,
       ``test_corners::test_round_during_output_stall``,
       ``test_corners::test_r1_after_deadline``, the scoreboard's latency
       check in every unstalled round, ``test_usecases::test_case1_latency``
       (no round stopped by the deadline of 1,000 cycles),
       ``test_border::test_deadline_cut_points``,
       ``test_deadline_inside_sweep``, ``test_deadline_inside_seed_at_ports``
       and ``test_deadline_after_bp_small_reserve`` (both status beats by
       ``D`` at the ports), lane ``test_lane::test_deadline``
     -
   * - SPEC-RND-6
     - ``test_corners::test_zero_syndrome_latency``, the scoreboard in every
       test, the probe rounds of the ``test_border`` deadline tests, lane
       ``test_lane::test_single_error``
     -
   * - SPEC-RND-7
     - ``test_corners::test_r1_after_flip_cap``,
       ``test_corners::test_r1_after_deadline``,
       ``test_corners::test_r1_after_reload``, ``bol_lane_chk.a_start_clean``,
       ``bol_selector_chk.a_clear_empties``, lane
       ``test_lane::test_flip_cap_then_fresh_error``, selector
       ``test_selector::clear_behaviour``, collector
       ``test_collector::test_abort_mid_walk``, ``test_abort_mid_sweep``
       (nothing dispatched after the abort, the next epoch exact)
     -
   * - SPEC-RND-8
     - ``test_corners::test_frame_clear_in_flight``,
       ``test_corners::test_ingest_flow_rules``,
       ``test_ports::test_register_access``,
       ``test_readout::test_load_and_frame_clear_around_readout``,
       ``test_border::test_frame_clear_after_status`` and
       ``test_readout_after_clear_and_readout``, host
       registers ``test_host_regs::test_frame_clear``, tracker
       ``test_tracker::test_tracker_clear_in_flight``
     -
   * - SPEC-RND-9
     - ``test_border::test_deadline_cut_points`` (every cut point ``G - 1``
       or ``G`` cycles after its commit's start, both status beats by
       ``D`` at the ports), the other deadline tests of ``test_border``,
       ``bol_top_chk.start_crosses_border``
     - The 4 cycles that the border adds to a round, and that no epoch is
       longer, were measured once against the RTL before the border (see
       Lane borders) and are not checked by a test. The cut-point offset
       is read from the lane's internal ``commit_start`` probe.
   * - SPEC-OUT-1
     - The scoreboard in every decoding test,
       ``test_corners::test_stall_identical_beats``, commit
       ``test_commit::beat_packing``, model
       ``test_block::test_correction_packing``,
       ``test_lane_beats_follow_commits``
     -
   * - SPEC-OUT-2
     - The scoreboard in every test, correction output
       ``cor_output_tests::status_waits_for_other_lane``,
       ``random_traffic``, model ``test_block::test_status_fields_and_beat``,
       ``test_border::test_credits_stall_identical_beats`` and the three
       credit tests of ``test_border``
     - The cycles-used field is range-checked only in DEADLINE rounds at the
       top level, and in every round by the lane tests.
   * - SPEC-OUT-3
     - ``bol_lane_chk.a_push_with_room``, ``bol_fifo_chk.no_push_when_full``,
       ``bol_fifo_chk.head_matches``, ``bol_axis_chk.valid_held`` and
       ``payload_stable`` on the correction port,
       ``test_corners::test_round_during_output_stall``,
       ``test_corners::test_stall_identical_beats``,
       ``test_ports::test_random_handshakes``,
       ``test_usecases::test_case2_streaming``, lane
       ``test_lane::test_output_stall``, correction output
       ``cor_output_tests::random_traffic``, ``full_throughput``,
       ``test_border::test_credits_stall_identical_beats``, the three
       credit tests of ``test_border`` and
       ``test_two_beat_credits::test_two_beat_commit_short_room`` and
       ``test_two_beat_commit_short_room_window`` (commits of two beats)
     -
   * - SPEC-OUT-4
     - ``test_border::test_credits_at_commit``,
       ``test_credits_release_offsets`` and ``test_credits_inside_seed``
       (each lane makes exactly the flips and seeds that its room allows),
       the room restored after reset in ``test_reset_ports_closed``,
       ``test_reset_mid_traffic_credits`` and ``test_reset_pulse_mid_round``,
       ``test_two_beat_credits::test_two_beat_commit_short_room`` and
       ``test_two_beat_commit_short_room_window`` (a two-beat commit one and
       two entries short and at exactly its room, at ``W = 1`` and 2),
       ``bol_lane_border_chk.credits_within_depth``,
       ``no_push_without_credit`` and ``no_release_at_full``,
       ``bol_fifo_chk.no_push_when_full``
     - The credit tests of ``test_border`` accept one entry more or less
       for the lane whose beat waits at the port, and
       ``test_two_beat_credits`` checks only the other lane exactly. No
       cover point counts a commit two entries short.
   * - SPEC-HOST-1
     - ``test_ports::test_register_reset_values``,
       ``test_ports::test_register_access``,
       ``test_host_edges::test_geometry_write_during_commit``,
       ``test_ports::test_random_handshakes``, the ``axil_*`` properties of
       ``bol_top_chk``, host registers ``test_host_regs`` (every test)
     -
   * - SPEC-HOST-2
     - ``test_ports::test_errors_irq_counters``,
       ``test_corners::test_deadline_sweep``,
       ``test_corners::test_framing_error_under_stall``,
       ``test_corners::test_no_code_rounds``,
       ``test_readout::test_readout_matches_model`` (READOUT_DONE) and
       ``test_readout_limit_reached`` (READOUT_LIMIT), host registers
       ``test_host_regs::test_errors_and_irq``, ``test_same_cycle_rules``
     -
   * - SPEC-HOST-3
     - ``test_ports::test_errors_irq_counters``,
       ``test_corners::test_deadline_sweep``,
       ``test_corners::test_ingest_flow_rules``,
       ``test_corners::test_framing_error_under_stall``,
       ``test_corners::test_no_code_rounds``, the three use-case tests,
       ``test_readout::test_readout_matches_model``,
       ``test_readout_limit_reached`` (READOUTS, READOUT_LIMIT_STOPS and
       COUNTER_CLEAR), host registers ``test_host_regs::test_counters``,
       ``test_same_cycle_rules``
     -
   * - SPEC-RST-1
     - Every ``test_reset`` test, ``bol_axis_chk.no_valid_in_reset``,
       ``bol_axis_chk.no_ready_in_reset``,
       ``bol_top_chk.axil_quiet_in_reset``,
       ``bol_table_loader_chk.closed_in_reset``, ingest
       ``test_syn_ingest::test_reset_mid_frame``, correction output
       ``cor_output_tests::reset_in_traffic``, collector
       ``test_collector::test_reset_mid_epoch``,
       ``test_border::test_reset_ports_closed``,
       ``test_reset_mid_traffic_credits`` and ``test_reset_pulse_mid_round``
       (every ready and valid output low in reset and in the first 3 cycles
       with ``rst_n`` high)
     - The bound checkers check the ports only while ``rst_n`` is low. The
       first 3 cycles with ``rst_n`` high are checked by the three
       ``test_border`` tests.
   * - SPEC-RST-2
     - ``test_reset::test_reset_alone``, the four
       ``test_reset::test_reset_during_*`` tests,
       ``test_reset_with_table_beat_held`` (a held table burst dropped),
       ``test_reset_while_bp_iterates`` (a round dropped in BP),
       ``test_readout::test_reset_in_mid_readout``, readout unit
       ``test_reset_mid_walk``,
       ``test_reset::test_random_initial_state``,
       ``test_corners::test_no_code_rounds``, host registers
       ``test_host_regs::test_reset_mid_transaction``, commit
       ``test_commit::reset_mid_commit``, selector
       ``test_selector::reset_mid_stream``, scoring engine
       ``test_score_engine::reset_mid_stream``,
       ``test_border::test_reset_mid_traffic_credits``,
       ``test_reset_pulse_mid_round`` and
       ``test_reset_pulse_at_buffered_start``
     - That tables, frame and syndromes keep their values through a reset
       cannot be seen at the ports, because no round decodes before the next
       load clears them.
   * - SPEC-RST-3
     - ``test_reset::test_first_cycle_after_reset``,
       ``test_readout::test_reset_in_mid_readout``, readout unit
       ``test_reset_mid_walk``, ingest
       ``test_syn_ingest::test_first_cycle_after_reset``, loader
       ``test_loader::test_reset_mid_burst``, host registers
       ``test_host_regs::test_reset_mid_transaction``, commit
       ``test_commit::reset_mid_commit``, collector
       ``test_collector::test_reset_mid_epoch`` (an epoch started in the
       first cycle after reset), ``test_border::test_reset_ports_closed``,
       ``test_reset_mid_traffic_credits`` and ``test_reset_pulse_mid_round``
       (a transfer offered on every port from the first cycle after reset
       taken within 8 cycles and answered normally)
     -
   * - SPEC-RST-4
     - ``test_border::test_reset_ports_closed`` (resets of 1, 2 and 10
       cycles), ``test_reset_mid_traffic_credits`` and
       ``test_reset_pulse_mid_round`` (a reset of one cycle in mid-round),
       each followed by a reload with every lane's room restored
     - The order in which the blocks leave reset is seen only at the
       ports, where every ready output is first high in the fourth cycle in
       which ``rst_n`` is high (``s_axi_wready`` in the fifth).
   * - SPEC-CODE-6
     - loader ``test_loader::test_adjacency_order``
     - ADJ_ORDER is reported with its table and entry, and the entry is not
       written.
   * - SPEC-CODE-7
     - BP check ``test_bp_check::test_placement_rules`` and
       ``test_walk_order``, loader ``test_extended_arrival_checks`` and
       ``test_commit_lane_checks``, ``test_bp::test_loader_refuses_bad_schedules``
     - Duplicate and missing qubits, and qubits at or above the geometry.
   * - SPEC-CODE-8
     - BP check ``test_bp_check::test_schedule_rules``,
       ``test_check_limit`` and ``test_random_faults``, BP
       ``test_bp_unit::test_commit_checker`` and
       ``test_check_limit_decode``,
       ``test_bp::test_loader_refuses_bad_schedules``
     - Every schedule detail, including a beat in which two ports name one
       bank, a check whose reads span more than three beats, and exactly
       the build's checks per processor (accepted) and one more (refused).
   * - SPEC-WIN-1
     - ``test_window::test_first_round_after_clear``,
       ``test_window_events::test_window_register_refusals``,
       ``test_window_write_timing``, ``test_no_code_applies_no_window``,
       ``test_window_written_in_load_mode``,
       ``test_reset_in_window_traffic``, ``test_ports::test_register_reset_values``,
       host register ``test_host_regs::test_window_register``,
       ``test_window_across_clears`` and ``test_window_timing`` (with the
       ``nowindow`` configuration), ``bol_top_chk`` (same value to both
       lanes, changed only at a frame clear), model ``test_window``
       register tests
     - A write in the same cycle as a clear is checked only in the host
       register testbench.
   * - SPEC-WIN-2
     - ``bol_tracker_chk.a_newer_layer``, ``a_older_layer``,
       ``a_scores_swapped`` in every top-level and lane test, the tracker
       proof in ``make formal`` (``live_matches_frame``,
       ``window_pos_in_both``, ``window_neg_in_neither``), the same
       assertions in the lane proof at ``W = 2``
       (``parts_window_prove``, ``make formal-full``),
       ``test_window::test_window_framing_and_no_code``,
       ``test_window_events::test_framing_readout_at_window``,
       ``test_smaller_code_after_window_rounds``, lane
       ``test_tracker::test_window_shift``, ``test_window_random``
     -
   * - SPEC-WIN-3
     - Every test at ``W = 2`` (each beat against the model), score engine
       testbench at two-layer scores, ``test_window::test_window_exact_ties``,
       the engine proof over free scores (``make formal-full``), model
       ``test_window`` exhaustive search at two layers
     -
   * - SPEC-WIN-4
     - ``test_window::test_first_round_after_clear``,
       ``test_window_stops_then_next_rounds``,
       ``bol_lane_chk.a_commit_lowers_weight`` and ``a_weight_counts_pos``
       at ``W = 2``, ``commit_lowers_weight`` and ``weight_counts_scores``
       in ``parts_window_prove`` (``make formal-full``),
       ``cp_window_zero_one_layer``, model ``test_window``
       (ZERO with a live syndrome left)
     -
   * - SPEC-WIN-5
     - ``bol_lane_chk.a_scored_once`` (the checks with score +1 as the
       changed set of the first epoch) in every test at ``W = 2``,
       ``scored_once`` in ``parts_window_prove`` and
       ``parts_window_free_prove`` (``make formal-full``),
       ``test_window::test_window_hash_set_burst``
     -
   * - SPEC-WIN-6
     - ``test_window_events::test_bp_seed_at_window``,
       ``test_window_usecases::test_window_streaming``,
       ``cp_window_bp_seed``, model ``test_window`` (both BP syndromes)
     - The choice of syndrome rests on the study of ``make model-window``.
   * - SPEC-WIN-7
     - ``test_window::test_data_error_in_two_rounds``,
       ``test_measurement_error_alone``, ``test_error_between_measurements``,
       ``test_window_usecases::test_window_latency`` (the plan's latency
       case), ``test_window_streaming``, ``test_usecases::test_case1_latency``
       (epochs at ``W = 1``)
     - The epoch figures at ``W = 2`` are logged, not compared with those at
       ``W = 1`` by a test.
   * - SPEC-COL-1 to SPEC-COL-4
     - collector ``test_collector`` (every test),
       ``test_corners::test_hash_set_burst``,
       ``test_usecases::test_case1_latency``, ``bol_collector_chk``,
       ``bol_collector_walk_chk`` and ``bol_lane_chk`` in every test
     - The collector testbench checks the dispatched generators of every
       epoch against its own table model, exactly once, with and without a
       full set, under abort, reset and adjacency holds.
   * - SPEC-BP-1 to SPEC-BP-4
     - BP unit ``test_bp_unit`` (random codes, scale sweep, saturation,
       first-iteration convergence), BP smoke tests,
       ``test_bp::test_case4_bp_matches_model``, model ``test_bp``
     - Every posterior, message and convergence decision is compared with
       the bit-accurate model, which also agrees with a one-check-at-a-time
       reference.
   * - SPEC-BP-5
     - ``test_bp::test_reserve_cuts_bp``, ``test_reserve_written_mid_round``,
       ``test_bp_off_by_register``, ``test_bp_off_in_one_lane_by_beats``,
       BP unit ``test_reserve_cut`` and
       ``test_iteration_length``, ``test_bp::test_iteration_length_hgp32``
       (``make test-bp-full``),
       ``test_border::test_deadline_after_bp_small_reserve`` (the guard
       kept in reserve, so the last status beat comes by ``D`` at
       BP_RESERVE 0, 4 and ``G``), the scoreboard's reserve cut rule in
       every BP round
     - The iteration length on the 1,600-qubit code is measured only by the
       full-size run outside CI.
   * - SPEC-BP-6
     - ``test_bp::test_schedule_fault``, BP unit ``test_schedule_fault``
     - The faulty schedule passes the commit checks and reads a pending
       posterior. ERRORS bit 6 and the interrupt are checked.
   * - SPEC-BP-7
     - ``test_bp::test_deadline_inside_seed`` and
       ``test_deadline_inside_seed_non_monotonic`` (with and without
       stalls), BP unit ``test_deadline_inside_seed`` and
       ``test_non_monotonic_placement``,
       ``test_border::test_deadline_inside_seed_at_ports`` and
       ``test_credits_inside_seed``, ``bol_bp_chk`` in every BP test
     -
   * - SPEC-BP-8
     - ``test_bp::test_flip_cap_after_seed`` (FLIP_CAP counts SSF commits
       only, CONVERGED after a seed that clears the syndrome at FLIP_CAP 0),
       the scoreboard's seed beats in every BP test,
       ``test_bp::test_case4_bp_matches_model``,
       ``test_bp::test_case1_with_bp`` (``make test-bp-full``), model
       ``test_bp_block``
     -
   * - SPEC-SOFT-1
     - ``test_soft::test_soft_written_at_first_beat``,
       ``test_soft_written_during_frame``,
       ``test_readout_between_soft_rounds`` (soft rounds whose classes are
       all 0 under a table that maps class 0 to 0, with readouts between
       them that must decode hard), ``test_soft_across_code_loads`` (a
       readout as the first frame after a smaller code is loaded),
       ``test_soft_usecases::test_soft_streaming`` (the parities of every
       readout), host registers ``test_host_regs::test_soft_and_table_timing``,
       ingest ``test_syn_ingest::test_soft_frame_lengths`` (readouts while
       SOFT is set)
     - The soft flag is internal and is seen only through the beats of the
       round.
   * - SPEC-SOFT-2
     - ``test_soft::test_soft_framing_errors`` (one beat short, one beat
       long and the hard length, answered FRAMING in both lanes with the
       frame unchanged), every soft test (frames packed by the model, check
       ``16k + i`` in bits ``4i+3:4i`` of beat ``k``), ingest
       ``test_syn_ingest::test_soft_frame_lengths``,
       ``test_soft_random_stream``
     - A soft frame in a round in which BP does not run is sent only by
       ``test_soft::test_soft_deadline_and_reserve_cuts``, where the
       reserve sweep lets BP run 0 to 3 iterations.
   * - SPEC-SOFT-3
     - ``test_soft::test_soft_every_class`` (every check in one class under
       a table whose entries differ and whose class 0 maps to 0, and random
       classes), ``test_soft_window_and_clear`` (``W`` = 1 and 2 and across
       FRAME_CLEAR), ``test_soft_deadline_and_reserve_cuts`` (each cut
       against the model truncated at the block's cut),
       ``test_soft_usecases::test_soft_latency`` (``make
       test-soft-latency``), ``test_soft_streaming``, the beats of every
       soft test against the bit-accurate model, and on the synthesized
       layout build ``test_gate_rounds`` (``make gate-sim`` and
       ``make gate-sim-four-state``: soft rounds at ``W`` = 2 and 1 with
       class 0 and class 15 in every lane, each frame drawn so that its
       decode differs from the same frame without the limit, and a readout
       while SOFT = 1)
     - ``test_soft_every_class`` requires at least 8 of its 15 class rounds
       to decode differently from class 15 in the model, so that the
       classes show in the output. ``test_soft_latency`` runs outside CI.
   * - SPEC-SOFT-4
     - ``test_soft::test_soft_costs_no_cycle`` (``W`` = 1 and 2, under the
       reset table and under an applied table of all 127: the same beats
       and cycles used as the rounds sent hard), the whole existing suite
       with SOFT = 0 on the ``bp`` and ``full_bp`` models,
       ``test_soft::test_readout_between_soft_rounds``
     -
   * - SPEC-SOFT-5
     - ``test_soft::test_soft_round_taken_at_once`` (lanes idle, so the take
       follows the last beat at once, and each last soft beat differs from
       those of the two frames before, which the model shows to decode
       differently), ``test_soft_frames_back_to_back`` (both round buffers
       filled while a soft round decodes),
       ``test_soft_framing_errors`` (good soft frames in both buffers after
       each broken one), ``test_soft_no_code``,
       ``test_soft_across_code_loads``, ingest
       ``test_syn_ingest::test_soft_beats_both_buffers`` and
       ``test_soft_no_code_and_mode_changes``
     - The class store checker (``a_copy_equals_fill``,
       ``a_no_write_left_behind``, ``a_copy_busy_window``) and the lane
       checker (``a_class_read_after_copy``) run in every test with BP.
       The ordering proof ``bol_soft_order`` (``make formal-full``) holds
       to 30 cycles from reset, not without a bound.
   * - SPEC-SOFT-6
     - ``test_soft::test_soft_registers``,
       ``test_table_applied_at_first_beat`` (first beats 3 and 1 cycles
       before, in, and 1 and 3 cycles after the apply's BVALID cycle),
       ``test_reset_in_mid_soft_frame`` (reset values after a reset in
       traffic, and a transfer on every port in the first cycle after it),
       ``test_soft_across_code_loads`` (SOFT and the table kept across
       loads), ``test_ports::test_register_reset_values``, host registers
       ``test_host_regs::test_llr_shadow_and_apply`` and
       ``test_soft_and_table_timing``
     -
   * - SPEC-SOFT-7
     - ``test_soft::test_soft_costs_no_cycle``,
       ``test_bp::test_iteration_length_hgp32_soft`` (``make
       test-bp-full``), ``test_soft::test_soft_deadline_and_reserve_cuts``
     - The iteration length on the 1,600-qubit code is measured only by the
       full-size run outside CI.
   * - SPEC-SOFT-8
     - Host registers ``test_host_regs::test_soft_register`` (on its
       builds without soft: FEATURES bit 3 clear, SOFT = 1 answered with
       SLVERR and kept at 0), ingest
       ``test_syn_ingest::test_soft_bit_ignored_without_soft``
     - SLVERR for SOFT = 1 is not tested at the top level, since no
       top-level model in CI has BP without soft. The ``nosoft`` build (the
       layout build without soft) is linted and elaborated (``make lint``,
       ``make elab``) but not simulated at the top level. That
       ``HAS_SOFT`` = 1 without BP fails to elaborate is not tested.
   * - SPEC-RO-1
     - Readout unit ``test_readout`` (every test: the residual syndrome of
       each lane at the lane start against the bench's model, data
       scrambled after the take and the frame true only in the cycle after
       it), ``test_readout::test_readout_matches_model``
       (pad bits set), ``test_case3_logical_outcomes``,
       ``test_readout_of_196_operators``, the scoreboard in every readout
     - At the top level the residual is seen only through the beats of the
       decode and the parities.
   * - SPEC-RO-2
     - Readout unit ``test_readout`` (the decoder's lane start exactly
       ``ceil(n/8) + 9`` cycles after the take in every readout, with the
       walk's data crossing a modelled border, which is ``P_WALK`` less the
       2 cycles that the start takes to reach the lanes),
       ``bol_readout_chk.a_fold_after_capture``, ``a_walk_after_fold``,
       ``a_start_after_walk``, ``a_walk_in_order``,
       ``a_walk_bounded``, ``test_readout::test_readout_matches_model`` (zero
       residuals from empty and dense data take the same cycles)
     - At the top level only the independence from the data is checked,
       not the cycle count. The 2 cycles from the decoder's start to the
       lanes are checked at the top level by
       ``bol_top_chk.start_crosses_border``.
   * - SPEC-RO-3
     - ``test_readout::test_readout_limit_reached``,
       ``test_readout_limit_written_in_reception``,
       ``test_readout_matches_model`` (BP and seeds in readouts), the
       scoreboard's reserve cut rule with the walk in every readout, host
       registers ``test_host_regs::test_readout_limit_timing``
     -
   * - SPEC-RO-4
     - The scoreboard's beat order and parity words in every readout,
       ``test_readout::test_case3_logical_outcomes`` and
       ``test_readout_of_196_operators`` (parities against the operators on
       the residual), ``test_operator_counts`` (0, 37 and 64 operators),
       readout unit ``test_walk_and_parity`` (1, 63, 64, 65 and 256
       operators), ``test_small_codes``, ``test_toggle_bursts``, correction
       output ``cor_output_tests::readout_traffic`` and ``readout_order``,
       ``bol_cor_output_chk.parity_count`` and ``parity_lane_order``,
       ``bol_readout_chk.a_x_beats_first`` and ``a_beats_counted``,
       ``bol_readout_lane_chk.a_queue_no_overflow``,
       ``a_drain_one_per_bank``, ``a_drain_lowest_first``,
       ``a_drain_within_last`` and ``a_drain_progress``
     -
   * - SPEC-RO-5
     - ``test_readout::test_loader_logical_masks``,
       ``test_readout_on_lean_build``, loader
       ``test_loader::test_logical_masks``, host registers
       ``test_host_regs::test_num_logicals``
     - ``MAX_LOGICALS`` 256 is decoded at the top level only by
       ``test_readout_of_196_operators``.
   * - SPEC-RO-6
     - The scoreboard's frame clear after every readout (each later round
       against the cleared model frame),
       ``test_readout::test_readout_under_output_stall`` (rounds sent right
       behind the readout), ``test_load_and_frame_clear_around_readout``,
       ``bol_readout_chk.a_clear_at_end``, ``a_clear_then_idle``,
       ``a_done_with_clear``, readout unit ``test_readout`` (every test),
       ``test_border::test_readout_after_clear_and_readout``
     -
   * - SPEC-RO-7
     - The scoreboard's tail bound in every unstalled readout whose lanes
       start before ``READOUT_LIMIT - G``,
       ``test_readout::test_rounds_after_readout_gap`` (READOUT_LIMIT 1200)
       and ``test_rounds_after_readout_gap_at_reset_limit`` (8,000)
     -

The corner cases that the requirements name are covered as follows: exact
ties across generators by ``test_exact_ties``, a zero syndrome answered
within 40 cycles by ``test_zero_syndrome_latency``, deadline expiry between
selection and commit by ``test_deadline_sweep`` (the cut falls in every
cycle of the round, and each cut must be a prefix of the plan), and a round
arriving while the output is stalled by ``test_round_during_output_stall``.
A burst that fills the hash set is covered by ``test_hash_set_burst`` at the
top level, where the overflow probe must pulse in each lane's first epoch,
and by the collector tests ``test_hash_set_burst`` (epochs of 257 to 1,024
generators) and ``test_sweep_fallback_exactly_once`` (the set fills while
``adj_hold`` keeps the queue full, and queued and swept generators together
are dispatched exactly once). A fill in an epoch after a commit, not only in
the first epoch of a round, is covered by ``test_sweep_after_commit`` and
``test_sweep_after_commit_small``.
The findings of the design review and their tests are listed in the design
review document.

Formal proof
------------

The proofs run under SymbiYosys, one job file per unit under
``dv/formal``, each with its own harness. A harness starts its unit in
reset, holds every fixed value of the proof (code, table, bucket choice,
watched generator) in a flop that a free input sets in the first cycle, and
keeps the unit's inputs to the rules that the rest of the block guarantees.
A flop that only holds itself must not be used for a fixed value, because
synthesis folds it into an unknown that the solver may read differently at
every use.

``make formal`` runs the tasks that finish within a few minutes, as many
at a time as ``nproc`` reports (``FORMAL_JOBS``), gives each task 540 s, prints each task's mode,
bound, result and run time, and fails on any failed, undecided or
timed-out task and on any cover that is not reached. It also fails when a
cover of a job is first reached at a step past the depth of the same job's
bounded proof (steps 0 to depth minus 1), because the proof would then say
nothing about the event that the cover stands for. ``make formal-full``
runs every task, the lane tasks included, with a time-out of two hours, and
is not part of CI. A task that cannot close an unbounded proof is run as a
bounded one, and its depth is given below.

.. list-table::
   :header-rows: 1
   :widths: 18 32 12 28 10

   * - Job and task
     - Property
     - Mode and bound
     - Size and assumptions
     - Target
   * - ``bol_tracker``
     - SPEC-INV-1 on the tracker alone, for both layers
       (``frame_syndrome_is_code``, ``live_matches_frame``), and the
       scores that follow from the layers at either ``W``
       (``window_pos_in_both``, ``window_neg_in_neither``,
       ``single_pos_is_live``, ``single_neg_is_clear``). The count of
       checks with score +1 equals the number of such checks whenever the
       tracker is idle (``weight_counts_scores``), which at ``W = 1`` is
       the live weight (``weight_counts_live``), and the zero flag follows
       the count (``zero_flag_is_count``). The induction rests on
       invariants of the count pipelines, proved with them: a toggle's
       change is owed at every stage (``weight_owes_toggles``), a load's
       sum is the count (``load_count_is_scores``), loads and toggles never
       overlap (``pipelines_apart``), and each toggled check is named by
       exactly one counted slot that carries its scores.
     - k-induction (depth 4), unbounded, 27 s on one core
     - ``MAX_QUBITS`` 8, ``MAX_GENS`` 4, any check matrix, any sequence of
       round loads at ``W = 1`` or 2, toggles, frame clears and resets.
       Every toggle's checks are the syndrome of its qubits, and a load or
       a frame clear comes only with no toggle in flight.
     - ``make formal``
   * - ``bol_readout_lane``
     - The toggle queue never overflows (``queue_no_overflow``)
     - PDR, unbounded
     - ``MAX_QUBITS`` 16, ``MAX_GENS`` 8, a queue of twelve toggles.
       Assumes that at most ten toggles reach the queue after the last
       cycle in which room was shown (see below).
     - ``make formal``
   * - ``bol_cor_output`` ``prove`` and ``cover``
     - Every correction beat of a lane leaves before its status beat, the X
       status before the Z status, ``tlast`` on the Z status only, every
       beat in its own lane's round. The cover reaches a round close.
     - BMC, 12 cycles
     - Build without readout. The lanes push beats only into room.
     - ``make formal``
   * - ``bol_hash_set`` ``prove``
     - The set holds every queued generator exactly once and nothing else
       (``stored_once``), an insert queues a generator once per clear
       (``queued_once``), a lookup answers exactly the lanes not in the set
       (``lookup_exact``), nothing inserted is lost before a fill
       (``nothing_lost``), a fill is reported only when both buckets of a new
       lane are full (``full_when_full``), and every write goes to a free way,
       one per bucket, so no bucket holds more than four. The invariants
       that carry the induction are proved with them (below).
     - k-induction (depth 2), unbounded
     - Two probes, 8 generators, each with a fixed pair of candidate buckets
       chosen freely among the first four. Four buckets give every pattern of
       equal and distinct buckets among the probes of a grant.
     - ``make formal``
   * - ``bol_hash_set`` ``cover``
     - The set fills, a lane is replayed, and a lookup answers
     - cover, 12 cycles
     - As above.
     - ``make formal``
   * - ``bol_collector`` ``prove``
     - SPEC-COL-1 across the walk and the sweep: every dispatch new in its
       epoch and expected (``dispatch_once``, ``dispatch_expected``), and at
       the end of the epoch every expected generator dispatched, or every
       generator after a fill (``dispatch_all``)
     - BMC, 13 cycles
     - ``MAX_GENS`` 2 (four probes), two engines, any check-to-generator
       table. The hash set is replaced by a stand-in
       (``dv/formal/bol_hash_set_abstract.sv``) with the same ports and
       grant stage, which answers lookups exactly but may hold back any new
       lane for a replay or report a fill in any grant. The hash set proof
       shows that the real set keeps the stand-in's rules.
     - ``make formal``
   * - ``bol_collector`` ``cover``
     - An epoch that dispatches a generator ends after its walk, and an
       epoch whose set filled ends after the sweep
     - cover, 13 cycles
     - As above.
     - ``make formal``
   * - ``bol_collector`` ``prove_full``
     - As ``prove``
     - BMC on Bitwuzla, 13 cycles
     - ``MAX_GENS`` 4 (four probes), otherwise as above.
     - ``make formal-full``
   * - ``bol_collector`` ``cover_full``
     - As ``cover``
     - cover, 13 cycles
     - As ``prove_full``.
     - ``make formal-full``
   * - ``bol_score_engine`` ``prove``
     - The result names the subset, gain and rank that the specification's
       order gives, six cycles after its input (``result_latency``,
       ``result_names_input``, ``result_rank``, ``result_subset``,
       ``result_gain_is_drop``)
     - k-induction (depth 8), unbounded
     - ``MAX_GENS`` 16, one engine, any adjacency entry of a weight-4
       generator that the loader accepts and any live bits, new in every
       cycle (see below)
     - ``make formal-full``
   * - ``bol_score_engine`` ``cover``
     - A result that names a subset of more than one qubit, and a rank-0
       result with live adjacent checks
     - cover, 9 cycles
     - As above.
     - ``make formal-full``
   * - ``bol_selector`` ``prove``
     - The named candidate is the best entry written since the last clear,
       and no entry outlives a clear or a rescore of its generator
       (``done_after_start``, ``nothing_survives_clear``,
       ``found_when_held``, ``names_best``, ``empty_when_none``)
     - BMC, 8 cycles
     - ``MAX_GENS`` 4, two engines, any results and selections that keep
       the selector's interface rules (see below)
     - ``make formal``
   * - ``bol_selector`` ``cover``
     - A higher rank beats a lower index, a tie goes to the lower index, and
       a clear cuts a selection
     - cover, 8 cycles
     - As above.
     - ``make formal``
   * - ``bol_selector`` ``prove_small``
     - As ``prove``
     - BMC, 10 cycles
     - ``MAX_GENS`` 2, one engine, otherwise as above.
     - ``make formal-full``
   * - ``bol_commit`` ``prove``
     - A commit toggles exactly the frame bits of its subset and the checks
       that its adjacency entry says they cover, reports those checks once,
       and changes the count of checks with score +1 by the change of that
       count, with the round's ``W`` free
       (``reads_own_entries``, ``frame_toggled``, ``checks_toggled``,
       ``weight_follows_scores``, ``changes_reported_once``,
       ``changes_are_toggles``, ``idle_between_commits``)
     - k-induction (depth 14), unbounded
     - Commit and tracker, ``MAX_QUBITS`` 8, ``MAX_GENS`` 8, any entries
       that the loader accepts, any subset inside the weight (see below)
     - ``make formal``
   * - ``bol_commit`` ``cover``
     - A commit applied, and a commit of two correction beats
     - cover, 14 cycles
     - As above.
     - ``make formal``
   * - ``bol_lane`` ``parts_prove``
     - SPEC-INV-1 (``frame_syndrome_is_code``, ``live_matches_frame``,
       ``weight_counts_live``, ``toggle_hits_both``), SPEC-INV-2
       (``commit_gain_positive``, ``commit_lowers_weight``), SPEC-INV-3
       (``scored_once``), progress (``selection_in_bound``: a selection
       within 16 cycles of the collector's done for the epoch, unless the
       deadline has expired), and the inputs that the engine and selector
       stand-ins accept (``weight_in_rule``, ``no_update_in_selection``)
     - BMC, 80 cycles
     - Lane without BP or readout, ``MAX_QUBITS`` 6, ``MAX_GENS`` 4, one
       engine, with the scoring engine, selector and hash set replaced by
       stand-ins (see Lane proof by parts). One fixed code (below), one
       decode round from reset (``ONE_ROUND``), any frame with its
       syndrome, any measured syndrome, flip cap and deadline. The hash set
       stand-in may fill or hold back a lane in one grant
       (``ONE_SET_EVENT``), and the output room is full.
     - ``make formal``
   * - ``bol_lane`` ``parts_room_prove``
     - As ``parts_prove``
     - BMC, 80 cycles
     - As ``parts_prove``, but the hash set stand-in takes every new
       generator, and the output room may take any value in one stretch of
       cycles of any start and length (``ONE_ROOM_STRETCH``).
     - ``make formal-full``
   * - ``bol_lane`` ``parts_cover``
     - A first commit, a second commit, the selection after the second
       commit (which checks the rescore that followed it), a sweep fallback
       and a deadline stop
     - cover, 80 cycles
     - As ``parts_prove``.
     - ``make formal-full``
   * - ``bol_lane`` ``parts_free_prove``
     - As ``parts_prove``
     - BMC, 27 cycles
     - As ``parts_prove``, with every input free: any number of rounds of
       any kind and frame clears between them, any output room, and any
       choice of the hash set stand-in in every grant.
     - ``make formal``
   * - ``bol_lane`` ``cover_commits``
     - A first commit, a second commit and the selection after the second
       commit
     - cover, 77 cycles
     - The real scoring engine and selector, with the hash set stand-in, on
       one guided round (below).
     - ``make formal-full``
   * - ``bol_lane`` ``parts_window_prove``
     - As ``parts_prove`` at ``W = 2``: SPEC-INV-1 for both layers
       (``window_pos_in_both``, ``window_neg_in_neither``,
       ``weight_counts_scores``), SPEC-INV-2 over the window
       (``commit_gain_positive``, ``commit_lowers_weight`` on the count of
       checks with score +1), SPEC-INV-3 with the checks of score +1 as the
       changed checks of the first epoch (``scored_once``), progress and
       the stand-ins' rules
     - BMC, 80 cycles
     - As ``parts_prove``, with the round decoded at ``W = 2`` and any
       older layer (see below).
     - ``make formal-full``
   * - ``bol_lane`` ``parts_window_cover``
     - As ``parts_cover`` at ``W = 2``, and a commit while a check has
       score 0 (``mixed_commit``)
     - cover, 80 cycles
     - As ``parts_window_prove``.
     - ``make formal-full``
   * - ``bol_lane`` ``parts_window_free_prove``
     - As ``parts_window_prove``
     - BMC, 27 cycles
     - As ``parts_free_prove``, with every round of kind decode taken at
       ``W = 2``.
     - ``make formal-full``

The lane harness (``dv/formal/bol_lane_formal.sv``) runs the lane on one
code, a CSS code of six qubits that encodes one logical qubit. Its three X
generators have weight 4 and sum to zero:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Index
     - X generator support
     - Z check support
   * - 0
     - 0, 2, 4, 5
     - 1, 3
   * - 1
     - 0, 1, 3, 5
     - 2, 4
   * - 2
     - 1, 2, 3, 4
     - 0, 1, 3, 5
   * - 3
     - (none)
     - 0, 5

The harness writes the code's generator, adjacency and check-to-generator
entries straight into the table RAMs in the first cycle, so a round can
start in the second cycle. Adjacent checks are written in ascending order,
as the loader requires. The code was chosen so that a round can make two
commits and then select again. In a reference run of the algorithm, only an
all-ones live syndrome does this, with two commits and a third selection
that finds no positive gain. ``FIXED_CODE`` set to 0 restores the free code
of earlier runs (every code up to the build's size, taken from free inputs
in the first cycle), which was not run to the stated depth.

Each assumption of the lane proof is one that the rest of the block
guarantees:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assumption
     - Basis
   * - ``round_when_idle``
     - A round starts only on a finished, clean lane (SPEC-RND-4).
   * - ``clear_when_idle``
     - A frame clear takes effect between rounds (SPEC-RND-8) and never
       meets a round start.
   * - ``room_fits``
     - The lane's room count never exceeds the 36 entries of its output
       FIFO (SPEC-OUT-4).
   * - ``no_table_write``
     - A code load waits for an idle block, so the tables do not change
       while the lane decodes. The harness preloads the tables instead.
   * - ``frame_consistent``, ``frame_in_geometry``
     - The frame left by earlier rounds has the syndrome of the code
       (SPEC-INV-1, proved without a bound on the tracker) and no bit past
       the qubit count.
   * - ``no_toggle_held``, ``no_clear_held``
     - The lane is in reset in the first cycle.
   * - ``no_write_staged``
     - The preloaded tables stand for a code load that has ended, which
       leaves no write in the tables' last write stage. That stage writes
       its RAM in the reset cycle too, so a free value there would
       overwrite a preloaded row.

Lane proof by parts
~~~~~~~~~~~~~~~~~~~

A proof of the whole lane did not reach the second commit. Past the first
selection each step took 1.5 to 2 times the solver time of the one before,
and no run got past step 34 of the 77 that the second commit and the
selection after it need. The lane is therefore proved in parts, as the
hash set already was. Each unit below has a proof of its own on the real
unit, and the lane proof replaces the unit by a stand-in with the same
ports and latency that keeps exactly that unit's rule:

.. list-table::
   :header-rows: 1
   :widths: 14 44 42

   * - Unit
     - Rule shown by the unit's own proof
     - In the lane proof
   * - Scoring engine
     - For any adjacency entry of a weight-4 generator and any live bits,
       the result names the subset, gain and rank that the order of
       SPEC-ALG-2 gives, and the gain equals the drop in weight of the
       generator's adjacent checks when that subset is flipped. This holds
       at the full latency of six cycles, for every input.
     - Stand-in ``dv/formal/bol_score_engine_abstract.sv``. It works the
       result out from the entry and the live bits of the input cycle,
       takes the subset of highest rank (the lower mask on a tie), and
       delays it by six cycles. It asserts that every entry it takes
       belongs to a weight-4 generator (``weight_in_rule``).
   * - Selector
     - The named candidate is the best, in the order of SPEC-ALG-2, of the
       results with positive gain written since the last clear, and no
       entry survives a clear or a rescore of its generator. The name
       follows ``sel_start`` by four cycles.
     - Stand-in ``dv/formal/bol_selector_abstract.sv``. It holds one entry
       per generator and names the entry of highest rank, the lower
       generator on a tie, and a clear during a selection ends it with
       nothing found. It asserts that no result arrives during a selection
       (``no_update_in_selection``), which the selector's rule requires.
   * - Hash set
     - The rules of the ``bol_hash_set`` rows above, proved without a
       bound.
     - Stand-in ``dv/formal/bol_hash_set_abstract.sv``, as in the
       collector proof.
   * - Commit and tracker
     - A commit toggles exactly the frame bits of its subset and the checks
       that the adjacency entry says they cover, and SPEC-INV-1 holds on
       the tracker without a bound.
     - The real units.

The lane proof shows that SPEC-INV-2 and SPEC-INV-3 hold on a lane built
from the real tracker, commit, collector, termination control and code
tables together with any engine, selector and hash set that keep these
rules, in every trace within its depth and assumptions. The units' own
proofs show that the real engine, selector and hash set keep the rules for
every input that the lane gives them, and the stand-ins' assertions check
in the lane proof that the lane gives them no other. The real lane
therefore meets both invariants in the same traces. The engine and
selector rules leave one result for each input, so their stand-ins add no
behaviour and lose none. The selector stand-in's ``empty`` flag, which
only holds back the next round, is outside the selector's rule and follows
the entries one cycle later, as the selector's own flag does. The hash set
stand-in allows more than the real set does. Because every stand-in keeps
its unit's latency, the lane keeps the timing of the real lane. The guided
round of ``cover_commits``, on the real engine and selector, reaches the
second commit and the selection after it at the same steps (56 and 70) as
``parts_cover`` on the stand-ins.

Each part assumes only what another part or the rest of the block
guarantees. The engine's proof takes any adjacency entry of a weight-4
generator with any live bits, and ``weight_in_rule`` checks in the lane
proof that the lane gives it no other entry. The selector's proof assumes
that no result arrives during a selection, which
``no_update_in_selection`` checks in the lane proof. The hash set proof
assumes that each generator keeps one pair of candidate buckets, which the
hash functions of the specification give. The lane proof assumes the
interface rules in the table below and, in its deep tasks, the narrowed
inputs described next. The hash set and tracker proofs have no bound. The
lane proof runs to 80 cycles in ``parts_prove``, ``parts_room_prove`` and
``parts_window_prove``, and to 27 cycles in ``parts_free_prove`` and
``parts_window_free_prove``. The depths
of the engine, selector and commit proofs are given with their tasks, and
the run times of every task under Results.

The lane proof still cannot leave every input free to that depth. With
the hash set stand-in free in every grant, or the output room free in every
cycle, each step again took about twice the time of the one before. The
deep tasks therefore run one decode round from reset (``ONE_ROUND``) and
keep one of the two free in a limited form. ``parts_prove`` lets the hash
set fill or hold back a lane in any one grant of the round, at any step and
for any lanes, and takes every new generator in the other grants
(``ONE_SET_EVENT``), with the output room full. ``parts_room_prove`` lets
the room take any value in one stretch of cycles of any start and length
(``ONE_ROOM_STRETCH``), with the hash set taking every new generator. Both
leave the frame, the measured syndrome, the flip cap and the deadline free,
so a deadline can expire in any cycle, between a selection and its commit
included. ``parts_free_prove`` leaves every input free, to a depth that
holds the first selection only.

The window tasks set ``WINDOW`` to 2, so every decode round of the lane is
taken at ``W = 2``. The older layer is the live syndrome that the last
decode left. The harness reads its measured syndrome off live and the
frame syndrome at each round load, and a frame clear zeroes it. Live holds
through reset, so the first round from reset finds any older layer, which
stands for any earlier round under the same frame. ``commit_lowers_weight``
then compares the count of checks with score +1, and ``scored_once`` takes
the checks of score +1 as the changed checks of the first epoch
(SPEC-WIN-5). The stand-ins are those of the tasks at ``W = 1``, because
the engine stand-in already scores from the +1 and -1 bits and the
engine's own proof takes free score bits. Where the two layers are equal a
round at ``W = 2`` decodes as at ``W = 1``, so ``parts_window_cover`` also
reaches a commit while some check is set in one layer alone
(``mixed_commit``).

The table write port is held idle, and its data bits that no entry of the
code sets are tied to zero. Synthesis then folds those bits of the table
storage into constant zeros, which removes most of the engine's logic for
unused slots and subsets without changing any trace. A tie that
contradicted the preloaded code would leave no trace at all, and the cover
tasks would then reach nothing.

The covers of the commits on the real engine and selector
(``cover_commits``) run on a guided harness (``GUIDE_COMMITS``). It
narrows the inputs to one decode round that starts
as early as the lane allows, on an all-ones live syndrome, with a flip cap
of 8, a deadline of 1,000 cycles, a full output FIFO's room, and a stand-in
hash set that takes every new generator at once. The guidance only narrows
the search, so every trace it finds also meets the proof's assumptions.
Without it, a cover run that skipped the first 50 steps reached the
deadline stop and the sweep fallback at step 50, and had not decided the
commit covers there when it was stopped after 20 minutes.

The lane model with the real engine used to take more than 30 minutes to
build. Two parts of it were the cause. The harness placed each adjacent check at a slot index
computed at run time, and every such index became a 32-bit multiplier when
the model was lowered to gates. The harness now gives every slot a fixed
position. The engine also holds 255 copies of the rank table, a 512 by 7
bit ROM, which become 919,648 bits of memory before mapping. Optimising
before the memories are mapped folds the constant subset size into each
ROM's address, and the model then has about 24,000 cells before it is
lowered. With the unused table bits tied off, the fixed code's model has
about 6,800 cells before it is lowered. Its build took about 2 minutes of
CPU time for a cover task and about 3 for a proof task, which also lowers
it to gates and writes AIGER. On the loaded shared machine that was 10 to
15 minutes of wall-clock time. With the stand-ins the lane model has about
9,600 cells after it is lowered to gates and builds in under half a
minute.

Earlier forms of the lane harness tied all of the table write port's data
to zero. Synthesis then folded the whole table storage into constant zeros,
which contradicted the preloaded code, so no trace met the assumptions and
any bounded proof of the lane would have passed on nothing. Only the bits
that no entry sets are tied now, and the cover tasks guard against such a
contradiction, since a cover cannot be reached without a trace that meets
the assumptions.

The hash set proof closes by induction because its harness asserts, with
the properties, the invariants that the set keeps between any two cycles:

- The valid entries hold distinct generators, and they are exactly the
  generators queued since the clear (``rows_match``).
- Every entry lies in one of its generator's two buckets, and no bucket
  past the first four holds an entry.
- Every forwarded write is in the rows, on one way, with its generator, and
  no two forwarded writes share a bucket.
- While the grant stage holds a vector, each lane carries its generator's
  own two buckets, the stage rows, which each lane takes late from a read
  and a kept copy, agree with the set at every way that they show valid,
  and the stage rows merged with the forwarded writes are exactly the set's
  rows of those buckets. The pair bucket comparisons are made in the grant
  cycle from the stage's bucket flops.
- For every valid forwarded write, the registered match of its generator
  with each stage lane's generator equals the compare of the two generators
  (``a_forward_same``).
- Before a fill, every inserted generator is either queued or waiting in
  an insert vector of the grant stage, and every such waiting generator was
  inserted (``owed_pending``, ``pending_owed``).

As a check that these invariants do not hide a fault, the proof was run on
a copy of the set whose grant no longer holds back a lane whose bucket an
earlier lane fills. Its induction failed on four of the assertions, so the
task did not pass.

The toggle queue proof of ``bol_readout_lane`` assumes that at most ten
toggles reach the queue of twelve after the last cycle in which it showed
room. Six of them come from the lane's handling of seeds and commits: a
correction beat of up to four seeded qubits after the room test, and two
toggles in flight behind it. This is read from the lane's RTL and is not
proved on the lane. The other four come from the border, because the room
reaches the lane ``BOL_BORDER_IN`` cycles late and each toggle comes back
``BOL_BORDER_OUT`` cycles late, at most one per cycle. That a larger count
makes the proof fail was shown only on the earlier queue of eight, which
failed with twelve such toggles.

Each property is also a concurrent assertion in a bound checker, so it runs
in every simulation: the invariants in ``bol_lane_chk``, progress in
``bol_lane_formal_chk``, the collector's rule in ``bol_collector_chk``
(``a_dispatch_in_epoch``, ``a_dispatch_range``, ``a_dispatch_once``,
``a_dispatch_expected``, ``a_dispatch_all``, ``a_done_in_epoch``), the
hash set's in
``bol_hash_set_formal_chk`` (``a_queued_once``, ``a_lookup_exact``,
``a_nothing_lost``, ``a_full_when_full``, ``a_entries_queued``,
``a_entry_count``, ``a_free_way``, and the induction invariants as
``a_rows_match``, ``a_owed_pending``, ``a_home_bucket``,
``a_forward_in_rows``, ``a_forward_same`` and ``a_stage_view``), the
output order in ``bol_cor_output_formal_chk``, and the queue in ``bol_readout_chk``
(``a_queue_no_overflow``). Only ``frame_syndrome_is_code`` has no bound
form, because it needs the code. The tracker test ``test_tracker_random``
checks it instead. In simulation the hash set's buckets come from the
walk's hashes rather than from free constants, so the checker records the
buckets that each generator was probed with since the clear, checks the
entries against them, and checks with ``a_fixed_home`` that a generator is
never probed with other buckets, which the proof takes as given.

Unit rules of the lane
~~~~~~~~~~~~~~~~~~~~~~

The lane proof reaches SPEC-INV-2 and SPEC-INV-3 by parts. Each unit's rule
is proved on the real unit below, and the lane is proved with stand-ins
that keep only these rules. Each rule is also a bound checker in every
simulation, with the names given.

**Scoring engine.** Six cycles after an input with ``in_valid``, the engine
gives ``out_valid`` with the input's generator and tag, and only then. Its
rank is 0 when no subset of the support has a positive gain. Otherwise it
names the subset that the specification's order puts first (larger gain
per flipped qubit, then larger gain, then fewer qubits, then lower mask),
and its rank is the position of that subset's (gain, size) pair among the
feasible pairs in the same order, counted from 1 for the worst. A feasible
pair has a gain of 1 to 16, a size of 1 to 8 and a gain of at most eight
per qubit, so there are 120 ranks. The gain is the drop in the weight of
the generator's present adjacent checks when the subset is flipped, with
the live bits as they were in the input cycle.

The harness (``dv/formal/bol_score_engine_formal.sv``) gives the engine any
adjacency entry of a weight-4 generator in every cycle: a count of 0 to
16, distinct checks among the first 16, any masks on the four support
slots, and no qubit in more than eight masks. These are the loader's rules,
except that the loader also orders the checks, which the engine does not
need. The live bits are free. The harness computes the drop of each of the
15 subsets by flipping it, ranks the drops with a table that it builds
itself from the order above, and keeps the first subset of the highest
rank in mask order. Two lemmas tie this to the specification. The rank
orders any two feasible pairs as the specification does and is equal only
for equal pairs (``rank_follows_order``), and every positive drop is
feasible under the loader's rules (``drops_feasible``). Three stage checks
(``gathered``, ``counted``, ``ranked``) split the proof at the engine's
first, third and fourth stages. The gain is read back from the rank
through the checkers' inverse table, which is generated with the rank
table but checked here against the harness's own drops. The bound checker
``bol_score_engine_chk`` enumerates all 255 subsets of any weight and
checks ``a_result_latency``, ``a_result_has_input``,
``a_result_names_input``, ``a_result_rank``, ``a_result_subset`` and
``a_result_gain_is_drop`` on every entry that the loader would accept.

**Selector.** The entry of a generator is the last result written for it
since the last clear or reset, if that result's rank is not 0. A result
written in the cycle of a clear or a reset is dropped, so a rank-0 result,
a clear and a reset each remove the entry. ``sel_done`` comes exactly four
cycles after ``sel_start``. If a clear or reset comes in any of the four
cycles from ``sel_start``, ``sel_found`` is low. Otherwise ``sel_found`` is
high exactly when an entry is held, and the selection names the entry of
highest rank, the lowest generator among equal ranks, with that entry's
rank and mask. ``empty`` is high exactly when no entry is held, in every
cycle that follows two cycles without a result. The rule holds while the
inputs keep the selector's interface: results name distinct generators
below ``MAX_GENS`` with a rank of at most 120, no result arrives in the
four cycles from ``sel_start``, and a selection starts only once the
previous one has reached its last stage. The harness
(``dv/formal/bol_selector_formal.sv``) keeps the entries itself and
computes the best one directly. The proof is bounded. In 8 cycles from
reset it holds a first selection over entries written in the cycle after
reset, with two results in that cycle, a tie, a rank-0 result and a clear
in flight. The small build (two generators, one engine) reaches 10 cycles,
which also holds a rescore of a generator ahead of a selection. An
unbounded proof by k-induction, with invariants that tie every rank count
and the total to the store, was stopped after 10 minutes with its base
case at step 5 and its induction step undecided, and PDR had not finished
after 11 minutes, so no unbounded task is kept. Bounded runs of the
four-generator build slow down sharply at step 8, the first that holds a
selection over results of two cycles: none of the SMT solvers or the AIG
engine finished that step within 3 minutes.
The bound checker ``bol_selector_formal_chk``
checks ``a_nothing_survives_clear``, ``a_found_when_held``,
``a_names_best`` and ``a_empty_when_none``, and ``bol_selector_chk``
checks the latency (``a_done_follows_start``, ``a_done_has_start``).

**Commit and tracker.** A commit started with generator ``g`` and subset
``F`` reads the generator and adjacency entries of ``g`` and nothing else.
When the commit and the tracker are next both idle, the frame has toggled
exactly the qubits of the support slots in ``F``, and the live syndrome and
the frame syndrome have toggled exactly the checks whose mask meets ``F``
in an odd number of slots. The live weight has changed by exactly the
change in the number of live bits, and the changed checks were reported
once, as exactly those checks. The harness
(``dv/formal/bol_commit_formal.sv``) connects the commit to the tracker as
the lane does and answers each table read in the next cycle with any
entries that the loader accepts: a weight of 1 to 8, a count of at most
16, qubits and checks inside the build, ascending checks, masks inside the
weight, and zero slots past the weight and count. The subset lies inside
the weight, as every engine result does. A commit starts only while the
commit and the tracker are idle, a round load or frame clear comes only
between commits, and reset comes only in the first cycle. The bound
checkers split the rule at the toggle port. ``bol_commit_chk`` checks that
the toggle and the changed checks are those of the entries read
(``a_reads_own_entries``, ``a_toggles_subset``,
``a_changes_reported_once``), and ``bol_tracker_chk`` checks that a toggle
changes the frame and both syndromes by exactly its qubits and checks
(``a_frame_toggled``) and the weight by the change of live weight
(``a_weight_follows_live``, for a toggle with no other toggle, load or
clear near it). SPEC-INV-1 on the tracker has its own unbounded proof
(``bol_tracker``).

Together the rules give SPEC-INV-2 on the lane whenever no live bit that a
generator's adjacent checks hold changes between its last scoring and its
commit, which SPEC-INV-3 provides. The engine's gain is then the drop in
live weight that the commit causes, and the selector never names a rank-0
result, so the gain is positive.

Results
~~~~~~~

On the final RTL, ``make formal-full`` ran all 25 tasks two at a time
under ``taskset -c 4,5`` on the shared eight-core machine, and every task
passed with every cover reached inside its proof's depth, in 2,804 s. The
tracker task, which now also proves the count of checks of score +1, took
31 s and the longest task, ``bol_lane_parts_room_prove``, 1,356 s.

The run times in the table are wall-clock times from the earlier run on
the window RTL before the hash set's lookup change, with ``FORMAL_JOBS=3``
under ``taskset -c 2-7`` (load average 12 to 14), which passed every task
in 2,424 s. The tracker's row gives its own run after the count proof.

.. list-table::
   :header-rows: 1
   :widths: 32 18 32 18

   * - Task
     - Mode and depth
     - Result
     - Run time
   * - ``bol_tracker``
     - k-induction, unbounded
     - proved
     - 8 s
   * - ``bol_readout_lane``
     - PDR, unbounded
     - proved
     - 8 s
   * - ``bol_hash_set`` ``prove``
     - k-induction, unbounded
     - proved
     - 71 s
   * - ``bol_hash_set`` ``cover``
     - cover, 12 cycles
     - lookup answer and replay at step 3, set fill at step 7
     - 12 s
   * - ``bol_collector`` ``prove``
     - BMC, 13 cycles
     - no assertion fails
     - 62 s
   * - ``bol_collector`` ``cover``
     - cover, 13 cycles
     - walk end at step 10, sweep end at step 12
     - 16 s
   * - ``bol_collector`` ``prove_full``
     - BMC (Bitwuzla), 13 cycles
     - no assertion fails
     - 556 s
   * - ``bol_collector`` ``cover_full``
     - cover, 13 cycles
     - walk end at step 10, sweep end at step 12
     - 56 s
   * - ``bol_cor_output`` ``prove``
     - BMC, 12 cycles
     - no assertion fails
     - 52 s
   * - ``bol_cor_output`` ``cover``
     - cover, 12 cycles
     - a round close at step 5
     - 1 s
   * - ``bol_commit`` ``prove``
     - k-induction, unbounded
     - proved
     - 379 s
   * - ``bol_commit`` ``cover``
     - cover, 14 cycles
     - a commit applied and a two-beat commit, both at step 9
     - 19 s
   * - ``bol_selector`` ``prove``
     - BMC, 8 cycles
     - no assertion fails
     - 93 s
   * - ``bol_selector`` ``cover``
     - cover, 8 cycles
     - a clear in flight at step 6, a tie and a higher rank at step 7
     - 41 s
   * - ``bol_selector`` ``prove_small``
     - BMC, 10 cycles
     - no assertion fails
     - 219 s
   * - ``bol_score_engine`` ``prove``
     - k-induction (depth 8), unbounded
     - proved
     - 728 s
   * - ``bol_score_engine`` ``cover``
     - cover, 9 cycles
     - a subset of two or more qubits and a rank-0 result, both at step 8
     - 63 s
   * - ``bol_lane`` ``parts_prove``
     - BMC, 80 cycles
     - no assertion fails
     - 159 s
   * - ``bol_lane`` ``parts_room_prove``
     - BMC, 80 cycles
     - no assertion fails
     - 1,411 s
   * - ``bol_lane`` ``parts_cover``
     - cover, 80 cycles
     - deadline stop at step 6, sweep fallback at step 12, first selection
       at step 22, first commit at step 31, second commit at step 56,
       selection after the second commit at step 70
     - 543 s
   * - ``bol_lane`` ``parts_free_prove``
     - BMC, 27 cycles
     - no assertion fails
     - 109 s
   * - ``bol_lane`` ``cover_commits``
     - cover, 77 cycles
     - first commit at step 32, second commit at step 56, selection after
       the second commit at step 70
     - 378 s
   * - ``bol_lane`` ``parts_window_prove``
     - BMC, 80 cycles
     - no assertion fails
     - 310 s (278 s of process time)
   * - ``bol_lane`` ``parts_window_cover``
     - cover, 80 cycles
     - deadline stop at step 6, sweep fallback at step 12, first selection
       at step 22, a commit with a check of score 0 starting at step 27,
       first commit at step 31, second commit at step 55, selection after
       the second commit at step 70
     - 959 s
   * - ``bol_lane`` ``parts_window_free_prove``
     - BMC, 27 cycles
     - no assertion fails
     - 153 s of process time, 192 s in all

At ``W = 2`` the lane reaches its events at the steps of ``W = 1``, except
that the second commit of the cover's trace completes one step earlier, so
the 80 cycles of ``parts_window_prove`` hold the first commit, the
rescore after it, the second commit and the selection after the second
commit. The 27 cycles of ``parts_window_free_prove`` hold the first
selection and the rescore of the first epoch, but no commit. The window
tasks stay in ``make formal-full``. In this run the 14 tasks of
``make formal`` took 1,030 s of task time together, which on two cores is
about 8.5 minutes under this load, so the 192 s of
``parts_window_free_prove`` would leave CI's formal time no longer well
under 10 minutes.

As a check that the window proof can fail, ``parts_window_prove`` was run
on a copy of the tracker whose count of checks that rise to score +1 takes
every toggled check not at +1 (``effective_reg & ~old_pos_reg``), which
equals the correct count at ``W = 1`` only. ``commit_lowers_weight``
failed at step 34, after the first commit had toggled a check of score 0.
On the same copy ``parts_prove`` at ``W = 1`` passed its 80 cycles, as
expected.

A proof of the tracker's count of checks with score +1 against its scores
was tried and not kept. With the count's two pipeline stages and the load
adder as terms of the induction, k-induction had not finished its
induction step after ten minutes, PDR had not decided every count
assertion after 17 minutes, and a bounded proof from reset took 4 s to
reach step 4 and more than 20 s for step 5 alone. The count is asserted in the lane proofs
(``weight_counts_live``, ``weight_counts_scores``) and in every simulation
(``bol_lane_chk.a_weight_counts_pos``).

The runs below were made on earlier RTL, and "present" in them means the
RTL with the lane borders before the window.

Since the lane borders were added, the tasks of ``make formal`` have been
run in parts, and ``make formal`` has not been run as a whole. Eight of its
fourteen tasks were run with ``scripts/run_formal.py``, two at a time, on
the RTL with the borders but before the walk kept its next word in
``word_pick_reg`` and the hash set took its stage rows by a late choice per
lane ("borders" in the table). They passed in 381 s. The collector and hash
set tasks were then run again on the present RTL with SymbiYosys, two at a
time, and the toggle queue proof alone on the present files of the readout
lane ("present"). Every task passed.

.. list-table::
   :header-rows: 1
   :widths: 30 20 30 20

   * - Task
     - RTL
     - Result
     - Run time
   * - ``bol_tracker``
     - borders
     - proved (k-induction)
     - 9 s
   * - ``bol_lane`` ``parts_prove``
     - borders
     - 80 cycles, no assertion fails
     - 218 s
   * - ``bol_lane`` ``parts_free_prove``
     - borders
     - 27 cycles, no assertion fails
     - 130 s
   * - ``bol_commit`` ``prove``
     - borders
     - proved (k-induction)
     - 194 s
   * - ``bol_selector`` ``prove``
     - borders
     - 8 cycles, no assertion fails
     - 74 s
   * - ``bol_cor_output`` ``prove``
     - borders
     - 12 cycles, no assertion fails
     - 36 s
   * - ``bol_cor_output`` ``cover``
     - borders
     - a round close at step 5
     - 1 s
   * - ``bol_hash_set`` ``prove``
     - borders
     - proved (k-induction)
     - 52 s
   * - ``bol_hash_set`` ``prove``
     - present
     - proved (k-induction), ``a_forward_same`` included
     - 35 s
   * - ``bol_hash_set`` ``cover``
     - present
     - lookup answer and replay at step 3, set fill at step 7
     - 5 s
   * - ``bol_collector`` ``prove``
     - present
     - 13 cycles, no assertion fails
     - 36 s
   * - ``bol_collector`` ``cover``
     - present
     - walk end at step 10, sweep end at step 12
     - 13 s
   * - ``bol_readout_lane``
     - present
     - proved (PDR), queue of twelve, ten toggles assumed
     - 3 s

The lane tasks read the walk, which has changed since their run, so no lane
task has been run on the present RTL. The commit's and the selector's
covers, and the tasks of ``make formal-full`` other than the four-generator
collector tasks, were not run on the RTL with the borders.

The table below gives the runs made before the lane borders, except the
four-generator collector tasks, which were run on the RTL with the borders
before the walk's change, two at a time. ``make formal`` was run on two cores
(``taskset -c 5,6``, ``FORMAL_JOBS=2``) of an eight-core machine shared with
other jobs (load average about 27). Run times are wall-clock times under that
load. The lane tasks were run one at a time with
``scripts/run_formal.py --task``, ``cover_commits`` with SymbiYosys directly,
with up to three of them at once on the shared eight-core machine (load
average about 15). The solver times are the model checker's own figures.

.. list-table::
   :header-rows: 1
   :widths: 30 15 30 25

   * - Task
     - Bound
     - Result
     - Run time
   * - ``bol_tracker``
     - unbounded
     - proved (k-induction)
     - 24 s
   * - ``bol_readout_lane``
     - unbounded
     - proved (PDR)
     - 6 s
   * - ``bol_cor_output`` ``prove``
     - 12 cycles
     - no assertion fails
     - 84 s
   * - ``bol_cor_output`` ``cover``
     - 12 cycles
     - every cover reached (a round close at step 5)
     - 3 s
   * - ``bol_hash_set`` ``prove``
     - unbounded
     - proved (k-induction)
     - 109 s
   * - ``bol_hash_set`` ``cover``
     - 12 cycles
     - lookup answer and replay at step 3, set fill at step 7
     - 21 s (see below)
   * - ``bol_collector`` ``prove``
     - 13 cycles
     - no assertion fails
     - 35 s
   * - ``bol_collector`` ``cover``
     - 13 cycles
     - walk end at step 10, sweep end at step 12
     - 10 s
   * - ``bol_collector`` ``prove_full``
     - 13 cycles
     - no assertion fails (Bitwuzla)
     - 527 s, of which 6.7 minutes for step 12 (load average about 11);
       410 s on a lightly loaded machine; on the present RTL, with the
       walk's picked word in a register, 416 s on a loaded machine, and
       ``cover_full`` reached the walk end at step 10 and the sweep end at
       step 12 in 37 s
   * - ``bol_collector`` ``cover_full``
     - 13 cycles
     - walk end at step 10, sweep end at step 12
     - 64 s
   * - ``bol_score_engine`` ``prove``
     - unbounded
     - proved (k-induction, depth 8)
     - 637 s
   * - ``bol_score_engine`` ``cover``
     - 9 cycles
     - a subset of two or more qubits and a rank-0 result, both at step 8
     - 31 s
   * - ``bol_selector`` ``prove``
     - 8 cycles
     - no assertion fails
     - 53 s
   * - ``bol_selector`` ``cover``
     - 8 cycles
     - a clear in flight at step 6, a tie and a higher rank at step 7
     - 24 s
   * - ``bol_selector`` ``prove_small``
     - 10 cycles
     - no assertion fails
     - 110 s
   * - ``bol_commit`` ``prove``
     - unbounded
     - proved (k-induction, depth 14)
     - 131 s
   * - ``bol_commit`` ``cover``
     - 14 cycles
     - a commit applied and a two-beat commit, both at step 9
     - 9 s
   * - ``bol_lane`` ``parts_prove``
     - 80 cycles
     - no assertion fails
     - 165 s (158 s of process time)
   * - ``bol_lane`` ``parts_room_prove``
     - 80 cycles
     - no assertion fails
     - 869 s (808 s of process time)
   * - ``bol_lane`` ``parts_cover``
     - 80 cycles
     - deadline stop at step 6, sweep fallback at step 12, first selection
       at step 22, first commit at step 31, second commit at step 56,
       selection after the second commit at step 70
     - 415 s
   * - ``bol_lane`` ``parts_free_prove``
     - 27 cycles
     - no assertion fails
     - 74 s (68 s of process time)
   * - ``bol_lane`` ``cover_commits``
     - 77 cycles
     - first commit at step 32, second commit at step 56, selection after
       the second commit at step 70
     - 265 s, of which 68 s building the model

The whole of ``make formal`` took 428 s of wall-clock time and 344 s of
CPU time, and passed. In that run the hash set cover took 239 s, four
minutes of which went into mapping its model to gates, which the SMT solver
does not need. The mapping was then dropped from the cover task, which alone
took 21 s, together with 125 s for the hash set proof.

With the two lane tasks, ``make formal`` passed its 10 tasks in 187 s on
two cores (``taskset -c 4,5``, ``FORMAL_JOBS=2``) of the shared machine,
against 106 s for the eight tasks before them in the CI runs above. The
runner starts the lane tasks first, and ``parts_prove`` (155 s in that
run) sets the total.

The unit proofs of the engine, selector and commit were run with
``scripts/run_formal.py`` on the same shared machine (load average about
20 on eight cores), outside a whole ``make formal`` run. The four CI tasks took 217 s one after another, and
a later ``make formal`` with all 12 tasks on two cores (``taskset -c 0,1``,
``FORMAL_JOBS=2``) passed in 160 s. The
engine proof took 637 s, and an earlier run of it under heavier load took
1,108 s (738 s of CPU time). To check that the properties can fail, the
commit proof was run as a bounded proof on a copy of the commit whose
toggle marks a check when its mask meets the subset at all rather than an
odd number of times, and ``changes_are_toggles`` failed at step 5. The
selector proof was run on a copy whose clear no longer cancels a selection
in its match stage, and ``nothing_survives_clear`` failed at step 7. For
the engine, a copy of the harness that keeps the later of two equal
subsets made ``result_subset`` fail at step 8. The engine's own tie fault
(``best_of_four`` taking the higher position on a tie) was not run through
the proof, whose bounded steps take about 20 minutes, but the bound checker
caught it (below).

The hash set proof has no bound, so it holds across the first fill (step 7
from reset in the cover) and every later one. The collector's bounds reach
their events. At two and at four generators the first walk epoch that
dispatches a generator ends at step 10 and the first epoch that falls back
to a sweep ends at step 12, both inside the 13 cycles of the proofs, as the
cover tasks show. The four-generator proof holds ``dispatch_in_epoch``,
``dispatch_once``, ``dispatch_in_range``, ``dispatch_expected``,
``done_in_epoch`` and ``dispatch_all`` for every check-to-generator table,
geometry of up to four generators and checks and input sequence, with the
same hash-set stand-in as the two-generator proof. It runs on the Bitwuzla
solver through SymbiYosys's SMT flow, because the AIG engine had not
finished step 12 after 20 minutes, Boolector took 2.7 minutes for step 10
alone, and PDR gave no unbounded result in 25 minutes. Each step costs
about four times the one before, so 14 cycles were not tried. Two
deliberate faults on copies of the walk (the sweep leaving out the highest
generator, and generator 1) failed the Bitwuzla proof at steps 9 and 10.
The proofs do not cover an epoch that ends past step 12, a second fill
within one round, or a sweep that needs a second probe vector. Beyond
these bounds the collector is checked only in simulation.

In the lane, the first selection starts at step 22, the first commit
completes at step 31, the second at step 56, and the selection after it,
which checks the rescore that the second commit caused, starts at step
70. The lane's deep proofs run to 80 cycles (steps 0 to 79), which
hold all of these, and ``make formal-full`` fails if ``parts_cover``
reaches a point past the depth of ``parts_prove``. On the real engine and selector
the guided round of ``cover_commits`` reaches the commits at steps 32 and
56 and the selection after the second at step 70, inside the same depth.
Its first commit comes one step later because its all-ones syndrome gives
the first epoch more checks to walk. ``parts_free_prove`` holds the first
selection and SPEC-INV-3 for the first epoch of a round, in any round of a
run, but no commit. With every input free, steps 22 to 26 took 2.8, 5.0, 8.4,
15.8 and 25.4 s of solver time, about 1.7 times more at each step, so a
proof with every input free to the second commit remains out of reach.

As a check that the lane proof can fail, ``parts_prove`` was run on copies
of the RTL with one planted fault each. A termination control that starts
the selection without waiting for the epoch's last engine result failed
``scored_once`` at step 19, and one that commits the selected subset with
support slot 0 added failed ``commit_lowers_weight`` at step 36. A lane
whose adjacency reads no longer wait for the commit's toggle to reach live
still passed, which suggests that in this build the walk of the changed
checks outlasts that wait.

Other forms of the lane proof were tried on the stand-ins, each on one core
of the shared machine. Left free in every cycle, the hash set stand-in's
choices or the output room made each step about twice as costly as the one
before: with every input free the AIG engine reached step 30 in 575 s and
the SMT solver (Yices) step 25 in 213 s, and with only the
room free the AIG engine needed about 30 s per step by step 54 and more at
each step after it. One round that allowed both a single hash set event and
a single room stretch reached step 56 in 783 s and was stopped. Several
rounds from reset with a single hash set event and full room reached step
44 in 318 s and was stopped. PDR on the model with every input free had
proved two of its properties and decided none of the others when it was
stopped after 11 minutes, and PDR on the model of ``parts_prove`` proved
four and decided none of the others in 25 minutes. One
round with the hash set taking every generator, the room full and the flip
cap and deadline free passed 80 cycles in about six minutes. The lane's
proofs use the hash set stand-in, whose rules the unbounded hash set proof
shows the real set keeps.

Mutants
-------

Deliberate one-line faults are kept in ``dv/mutants/mutants.tsv``, one row
per fault. ``scripts/draw_mutants.py`` drew the first 30 lines once with
``shuf`` from a fixed seed across the RTL units, half of them control lines
(inside an ``always`` block, with a branch or a state, valid, ready or enable
name), and picks each line's fault from a fixed list of operators: ``==`` and
``!=`` exchanged, AND and OR exchanged, ``+`` and ``-`` exchanged, a constant
off by one, an inverted condition, swapped ternary arms, a stuck reset value,
``<`` to ``<=``, ``>=`` to ``>`` and a dropped negation. The table is
committed before any run. A row leaves it only when it does not build or its
line is gone, and later draws only add rows. The table's first line says
that it is generated and that the test column is set after each draw. It
holds 75 rows:

- M01 to M32 from the first draw, less M15 and M22, whose lines are gone.
- M33 to M39 and M41 from a second draw of ten (``--add --count 10``,
  default seed), made after the BP pre-decoder and the collector landed. It
  spans every unit and hit the termination control, syndrome ingest, host
  registers, BP processor, BP seed stage, BP table check and collector.
  M40 (collector) and M42 (correction output) left the table when their
  lines were rewritten.
- M43 to M46 from a third draw of four, on the readout decoder's two files
  (``bol_readout.v`` and ``bol_readout_lane.v``), made when the readout
  decoder landed: the lane start after the walk (M43), the row counter of
  the table clear (M44 and M45) and the reset value of the walk row (M46).
- M47 to M67 from a fourth draw of 21, made after the window and the lane
  borders landed, in six parts limited to ranges of lines (``--lines``) so
  that every part of the window has rows. Three fall on the engine's +1 and
  -1 gather and half-subset stage (M47 to M49), four on the tracker's layer
  scores, toggle swap and count of checks with score +1 (M50 to M53), two
  on the zero fast path of the termination control (M54 and M55), three on
  the collector's first-epoch walk (M56 to M58) and three on the WINDOW
  register's pending value and the top level's take-effect register (M59 to
  M61). The last six fall on ``bol_lane_border.v`` and ``bol_lane_link.v``
  (M62 to M67). Eleven of the 21 are control lines. The engine's ranges hold
  no control line, so its part has none.
- M68 to M79 from a fifth draw of 12, made after soft reliabilities landed,
  in five parts limited to the lines that the soft feature added or
  changed. Three fall on the ingest's soft path (the Z beat's valid, the X
  section's position compare and the round's soft flag, M68 to M70), one
  on the lane link's soft port (M71), two on the class store (M72 and M73),
  three on the BP class fetch and limit and the BP unit's soft flag (M74 to
  M76) and three on the LLR shadow table and the SOFT register (M77 to
  M79). Six of the 12 are control lines.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Column
     - Content
   * - id
     - Row name, ``M01`` upwards in the order drawn
   * - file
     - RTL file in ``rtl/``
   * - line
     - Line number where the old text was last found
   * - old, new
     - The line before and after the fault, never edited after the draw
   * - operator
     - Fault operator from the list above
   * - test
     - The test that must catch the fault (see below)
   * - context
     - Short hashes of the three code lines above and the three below, so
       that a line whose text occurs more than once in its file can be found
       again after the file changes

A test is named in one of two forms. ``module::test`` is a top-level test of
``dv/tb``, run on the test-size build. ``unit/<bench>/<config>::test`` is a
test of a unit testbench in ``dv/unit/<bench>``, run by that bench's own
runner on the named configuration, for example
``unit/host_regs/small::test_register_access`` or
``unit/score_engine/64::exact_ties``, where the configuration of the score
engine is its ``MAX_GENS``. The commit and correction output benches take no
configuration (``unit/commit::beat_packing``), and neither does the BP
smoke bench (``unit/bp_smoke``). The BP bench takes ``small``, ``rows2`` or
``full``, the BP table check bench ``small``, ``mid`` or ``full``, the lane
bench ``engines2``, ``tracker`` or ``class_store`` (among others), and the
collector bench a size such as ``64x4`` (``MAX_GENS`` by engines). A
top-level test runs on the build that its module names for it in
``TEST_BUILDS`` (the BP build for the BP tests), else on the test-size
build. A unit bench builds in well
under a minute, against about 100 seconds for the top level, so every row
names the cheapest test found to kill it: a test of the bench of its own
unit where one kills it, else a top-level test.

Running the table
~~~~~~~~~~~~~~~~~

``scripts/run_mutants.py`` copies ``rtl/`` and ``dv/`` into a folder per
mutant, applies the fault to the copy and runs the row's test there, so the
unit runners build the copied RTL unchanged. Before any mutant it runs every
named test on an unmodified copy. A mutant is killed when its test reports a
failure, the testbench's cycle watchdog included. A wall-clock time-out or a
run that leaves no result decides nothing, and a test that already fails
without the mutant makes the mutant undecided. When a test leaves no result,
the mutated top level is linted, and a mutant that does not elaborate is
reported as not building, never as killed. A survivor needs a new test, a
proof that it is equivalent, or a waiver.

The runner finds each row's line before it runs. A line that still holds
the old text at its number is used. Otherwise the line is looked up by its
text, ignoring white space, and where the text occurs more than once by the
context column, and the fault is applied to the line where it now stands. A
row whose text is nowhere in the file is reported as gone. A row whose text
occurs several times with no clear best context match is reported as
ambiguous, and you set its line number by hand. Gone and ambiguous rows fail
the run, so the table is kept in step with the RTL:

.. code-block:: sh

   python3 scripts/run_mutants.py --repoint          # write moved line numbers and fresh context
   python3 scripts/run_mutants.py --prune            # drop rows that are gone or do not build

``--repoint`` trusts a line number that still holds the row's text, so after
you fix an ambiguous row by hand it records that line's context.

CI and full runs
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Target
     - What it runs
   * - ``make mutants-ci``
     - Every row against its test, one mutant per core that the run may use,
       within a wall-clock budget of 2,200 seconds (``MUTANTS_BUDGET``,
       passed as ``--budget``). The mutant builds share compiled objects
       through ccache when it is installed. Models are compiled at
       ``-O0``, except the per-cycle code of models that hold the BP
       pre-decoder (the BP and BP smoke benches and the ``bp`` and
       ``full_bp`` top-level builds), which is compiled at ``-O1`` because
       at ``-O0`` the BP tests outlast their time limit. A survivor counts
       as equivalent only when a proof is recorded for exactly the current
       inputs (below), and a row whose proof is recorded for the current
       inputs is reported equivalent without running its test, which
       cannot kill an equivalent mutant. A settled row (killed, proved
       equivalent, waived or excluded) keeps only the files at the top of
       its folder, its build log among them; a row left unsettled keeps its
       tree, models and run folders to be looked at. CI runs it last.
   * - ``make mutants``
     - The same rows without a budget, rerunning any proof whose inputs
       changed, and writes ``dv/mutants/results.tsv`` and the proof record.
   * - ``make mutants-prove``
     - Only the equivalence proofs, and records them.

The unit benches that take their design folder from ``BOL_RTL_DIR`` (every
bench except the lane and BP benches) run from the checked-out tree on the
mutant's copy of ``rtl/``, and the top-level models are built inside the
mutant's copy with paths relative to it. Each model of a mutant then holds
the same file names as the first model of its kind, so the simulator's C++
of every module that the fault leaves unchanged is the same and ccache
serves it. The models of different mutants build side by side. The
longest row of each top-level build starts first, the unit rows after it
and the other top-level rows last, so that those find the cache filled by
the first model of their kind. Each row's
detail gives the CPU seconds of its builds and runs, and the run ends with
its wall-clock and CPU time.

Every wait of every testbench has a cycle bound, so a mutant that stops a
handshake fails its test instead of hanging it. Each run writes
``results.tsv`` in its build folder, with the row's status, the killing
test, the seconds taken and the detail. The run fails on a row
that is not killed, proved equivalent, waived or excluded. Excluded is a row
whose top-level test is listed in ``dv/known_failures.txt``. A row that could
not run (a test that leaves no result, a time-out, a row not reached within
the budget, a gone or ambiguous line) fails it too.

An equivalence proof is an eqy script ``dv/mutants/proofs/<id>.eqy`` that
compares the unmutated RTL (``@GOLD@``) with the mutated copy (``@GATE@``)
at the parameters of the test-size build. A proof takes from several minutes
to over twenty, which does not fit CI. When a proof passes, the runner
records in ``dv/mutants/proofs/proved.tsv`` a fingerprint of the script, the
RTL files it reads, the headers of ``rtl/`` that those files include, the
fault and the parameters.
CI accepts the proof only while that fingerprint is unchanged. After any
change to those files, CI fails on the row until ``make mutants-prove`` is
run and its record committed.

At most two rows can be waived, each in ``dv/mutants/waivers.tsv`` with its
reason. One is waived, M46. M46 changes only the reset value of the readout
walk's row register. The decoder leaves reset in its idle state, which
loads row 0 in every cycle, and the lanes read the row only while the walk
is enabled, so no test can tell the two apart. It is equivalent by this
reasoning. An eqy proof of the decoder was tried, with the walk rows
compared behind the read select, the RAM wrappers as black boxes and the
row register unmatched. The row then differs at internal nets that carry it
unselected, and once those and the state register are unmatched too, SAT
induction at depth 8 does not settle the partitions that hold the state
machine. The run was stopped unfinished. A second script wrapped the
decoder so that each walk row is seen only in the cycles whose read enable
is high, kept the RAM wrappers as black boxes, left the row register, its
copies in the lanes and the state register unmatched, and handed the
partitions that SAT induction (depth 4, 30 s) did not settle to PDR. The
test-size build has no readout decoder, so it used the readout bench's
small build (128 qubits, 64 generators, 256 logicals). Partitioning took
34 minutes and gave 13,590 partitions, 96 of which hold the row or the state
register. Of the first seven of those, one was proved by SAT induction, and
for the other six SAT induction ended unknown and PDR returned a
counterexample. In the one examined (the ``idle`` output), the mutated
copy's output becomes undefined under the miter's X-propagation after a
reset while the original's stays defined. It was not traced further, so it
is not known whether this is an effect of the cut partition or a real
difference. The run was stopped, the script is not committed, and the row
stays waived.

Six rows are proved equivalent by eqy: M21, M24, M39, M48, M52 and M76
(below), each at the test-size build and M76 at the full size too. The
fingerprint of each in ``proved.tsv`` matches the present files. M48 and
M52 change only the width of a zero padding.
Their proofs were run with ``python3 scripts/run_mutants.py --prove --ids
M48 --record`` (and likewise M52) on a shared machine. M48 split the
scoring engine into 13,760 partitions and passed in 1,718 s with three eqy
jobs, and M52 passed on the tracker in 431 s with two. A first script for
each put the whole unit in one partition for PDR, which had not finished
after 9 and 20 minutes and was stopped. M24 was
proved again after the host registers and the table loader were split into smaller modules, because its script reads
their files. M39 was run again alone in full mode after the two-stage
hash-set probe and the split of the collector (``python3
scripts/run_mutants.py --ids M39 --record``). Its test did not kill it and
its proof passed, in 2,214 seconds on a shared machine, and again in 1,449
seconds after the collector's second timing change.

The fingerprint covered every header in ``rtl/`` until the rank table's two
inverse functions moved to a checker header. Only the scoring engine
includes the rank table, so the proofs of M24 and M39 read the same bytes
before and after that move: with the old header put back, the earlier rule
gives their recorded fingerprints, and the present rule gives one value
with either header. Their records were moved to the present rule without a
new proof. M21 reads the scoring engine, so its proof was run again on the
present header (``python3 scripts/run_mutants.py --prove --ids M21 --record
--make-jobs 2 --proof-timeout 7200``). Every one of its 12,526 partitions
was proved equivalent by SAT induction, in 3,818 s of wall-clock time with
two eqy jobs on a shared machine (2,072 s of process time), and its record
in ``proved.tsv`` was replaced.

Adding rows
~~~~~~~~~~~

New rows are drawn only with ``--add``, which never redraws a line already in
the table. You then list the tests that kill each new row, put the cheapest
in its test column, and record a full run of those rows:

.. code-block:: sh

   python3 scripts/draw_mutants.py --add --count N --dry-run
   python3 scripts/draw_mutants.py --add --count N
   python3 scripts/run_mutants.py --search --ids M33,M34
   python3 scripts/run_mutants.py --ids M33,M34 --record

``--search`` runs every test of the first unit bench that holds the row's
file (the lane bench for the termination control and lane, the collector
bench at 64x4 for the collector and hash set, the BP bench at ``small`` for
the BP files and the table check bench for the table check) and
lists the tests that fail, fastest first. ``--tests`` runs other tests
instead of each row's own, for example a top-level module. An assertion
that stops the simulator fails every later test of the bench with no time
taken, so the fastest failing test can be one that never ran. M56 was
listed as killed by ``test_first_epochs`` while ``test_walk_lengths`` had
stopped the run, so confirm a killer with a run of the row alone.

``--lines`` limits a draw to ranges of lines (``FILE:FIRST-LAST``, comma
separated) and ``--control`` sets how many drawn lines are control lines.
The fourth draw ran these commands in this order, each on the table that
the one before wrote:

.. code-block:: sh

   python3 scripts/draw_mutants.py --add --count 3 --lines bol_score_engine.v:163-320
   python3 scripts/draw_mutants.py --add --count 4 --control 2 \
     --lines bol_tracker.v:115-167,bol_tracker.v:217-239,bol_tracker.v:270-272,bol_tracker.v:343-359
   python3 scripts/draw_mutants.py --add --count 2 --control 2 --lines bol_term_ctrl.v:255-258
   python3 scripts/draw_mutants.py --add --count 3 --control 2 \
     --lines bol_collector_walk.v:104-115,bol_collector_walk.v:160-260,bol_collector_walk.v:328-372
   python3 scripts/draw_mutants.py --add --count 3 --control 2 \
     --lines bol_top.v:348-362,bol_host_regs_file.v:165-170,bol_host_regs_file.v:191,bol_host_regs_file.v:254-259,bol_host_regs_file.v:282,bol_host_regs_file.v:298,bol_host_regs_file.v:301-304,bol_host_regs_file.v:340-343
   python3 scripts/draw_mutants.py --add --count 6 --files bol_lane_border.v,bol_lane_link.v

The ranges of the zero fast path cover only the load state's zero check of
the termination control, because its other zero checks stop a round after a
BP seed or a commit. The tracker's count and its zero flag are in the
tracker's ranges.

The fifth draw ran these commands in this order, with a seed of its own.
Each range holds the lines that the soft feature added or changed in its
file, as ``git log -p`` shows them:

.. code-block:: sh

   python3 scripts/draw_mutants.py --add --seed bollard-ssf-soft --count 3 \
     --lines bol_syn_ingest.v:266,bol_syn_ingest.v:437,bol_syn_ingest.v:537,bol_syn_ingest.v:540-649
   python3 scripts/draw_mutants.py --add --seed bollard-ssf-soft --count 1 --control 1 \
     --lines bol_lane_border.v:235-277,bol_lane_link.v:415-451
   python3 scripts/draw_mutants.py --add --seed bollard-ssf-soft --count 2 --files bol_class_store.v
   python3 scripts/draw_mutants.py --add --seed bollard-ssf-soft --count 3 --control 2 \
     --lines bol_bp_proc_limit.v:43-101,bol_bp.v:297-306,bol_bp_proc.v:132-157,bol_bp_proc_minima.v:218-220,bol_bp_proc_minima.v:223,bol_bp_proc_minima.v:230-236
   python3 scripts/draw_mutants.py --add --seed bollard-ssf-soft --count 3 \
     --lines bol_host_regs_file.v:191-194,bol_host_regs_file.v:216,bol_host_regs_file.v:285-289,bol_host_regs_file.v:313,bol_host_regs_file.v:330,bol_host_regs_file.v:334-372,bol_host_regs_file.v:418-426,bol_host_regs_file.v:439-440,bol_host_regs_access.v:134-136,bol_host_regs_access.v:146-147

The soft ports of the lane border and the lane link are plain register
copies. The only lines in them that an operator can change are the generate
condition and the valid's reset condition in each file and the valid's
reset value in the link, so the two files share one row.

Results
~~~~~~~

``dv/mutants/results.tsv`` holds the latest recorded result of every row,
written by the script. The table of 42 rows was run whole in CI mode
(test-size build, seed 1, budget 5,400 s) on the RTL before the lane
borders. In that run 38 rows were killed,
M21, M24 and M39 were equivalent by their recorded proofs, and M46 was
waived. None survived or was undecided, and every baseline run passed. The
run took 1,290 seconds of wall time with two mutants at once, on a machine
shared with other jobs. A lookup of every row's line in the present RTL,
without a run, found 13 rows moved, which the runner follows, and none
gone.

The table loader, host registers, BP check processor and collector were
then split into smaller files. The rows on those files were moved to their
new lines with ``--repoint``. The 17 with a test were run again in full
mode, and each was killed by its own test. M24 and M39 were proved
equivalent again. The lines of those rows in ``results.tsv`` come from
these runs.

The 21 rows of the fourth draw were run in full mode with three mutants at
once on six cores of a shared machine (``python3 scripts/run_mutants.py
--ids M47,...,M67 --jobs 3 --make-jobs 2 --record``, 1,588 s of wall time),
with every baseline run passing. Fourteen were killed by their own tests, M56
after its test was moved to ``test_walk_lengths`` and run again. M48 and
M52 survived their tests and are proved equivalent (below). M63 to M67
survived that run. None of them was killed by its own test or by any test
of ``test_reset`` (``--tests "test_reset::*"``), and none had a proof or a
waiver. In that search ``test_reset::test_random_initial_state`` failed
without the mutant too, because the runner does not pass the plusarg that
gives the flops a random start, so it decided nothing.

M63 to M67 change the reset value of five registers of ``bol_lane_link.v``.
They are the table check's violation flag from the lane (M63), and to the
lane the table write strobe (M64), the check count (M65), the table check
start (M66) and the generator count (M67). The lane leaves reset in the
third cycle in which ``rst_n`` is high and the link's registers in the
fourth, so the lane sees the link's reset values in its first cycle out of
reset, and the shared units see the link's reset value of M63 in theirs.
No port shows these values in any test, because the lane is idle in that
cycle and the loader takes the violation flag only with the check's done
strobe.

The border's rule is that the receiving side only ever sees the sending
side's value of the cycle before (R24), so ``bol_lane_link_chk`` now
asserts it for each flag and count with a reset value, in every top-level
test. The five rows were run again in full mode against their test
(``python3 scripts/run_mutants.py --ids M63,M64,M65,M66,M67 --jobs 2``,
1,247 s of wall time on two cores, baseline passing), and each was killed
by ``test_border::test_reset_mid_traffic_credits`` through that checker.
Their lines in ``results.tsv`` come from this run.

The hash set's lookup was then changed for the full build's clock, and
M39's proof reads ``bol_hash_set.v``, so it was run again
(``python3 scripts/run_mutants.py --prove --ids M39``) and passed in
1,645 s on two cores. Its record and its line in ``results.tsv`` come from
that run.

``make mutants-ci`` on the 63 rows was timed twice on two cores of the
eight-core machine (``taskset -c 2,3``), each time with its baseline on
top-level models built beforehand as ``make test`` leaves them. The first
run, with a cold compiler cache while other jobs held a load average of 15
to 21, spent its 1,800 s budget and ended after 1,830 s. It had decided 39
rows, cut two at the budget and not reached 24 short unit-bench rows.
M48 counted as a survivor in it, because its proof was recorded during the
run. The second run, with the cache that the first had filled and a load
average of 3 to 4, ended after 864 s with every row decided: 52 killed, 5
equivalent by their recorded proofs, M46 waived and M63 to M67 survived
(before the link checker).
Its rows took 1,382 s of one core, 803 s of them in the 21 new rows, and
most of that in the eight new rows with a top-level test, each of which
builds the top level. The target's cost on two cores thus lies between
these two runs, and on a loaded machine with a cold cache it exceeds the
budget.

The rows of the fifth draw were first searched (``python3
scripts/run_mutants.py --search --ids M68,M69,M70,M72,M73,M74,M75,M76,M77,M78,M79
--jobs 2 --make-jobs 1``, 535 s of wall time; the lane link has no bench to
search) and then run against the test named for each, so that no killer is
a test that an earlier assertion had stopped. Ten were killed by tests that
already existed. The ingest's soft tests kill M68 to M70 through the ingest
checker's soft-beat assertions and their own beat checks, and the class
store bench kills M72 through its checker's copy compare and M73 through
its check of the copy's busy flag. M74 reads a class in hard rounds, which
the BP checker's assertion that classes are read only in a soft round
stops in the BP bench's first-iteration test. The host register bench's
LLR and SOFT tests kill M77 to M79. M71 holds the link's soft valid low
outside reset, so no soft beat reaches the lane, and
``test_soft::test_soft_round_taken_at_once`` on the BP build finds the
decode of stale classes.

M75 survived every test of the BP bench. It latches the BP unit's soft flag
in every cycle except the cycle of start, so that the flag follows its input
during the run. The lane holds that input for the whole run, so no
top-level test can see the fault, but the BP unit takes its round inputs in
the cycle of start. ``test_round_inputs_taken_at_start`` of the BP bench
checks this rule. It starts six rounds, soft and hard in turn, changes the
iterations, scaling, prior and soft flag in the next cycle, and compares
each result with the model at the values of the start. Each round is drawn
so that the changed inputs change its result. The test passes on the
design in the BP bench's ``small`` and ``hard`` builds and kills M75. M76
survived every test of the BP bench and is proved equivalent.

The hash set later gained a second copy of its kept-lane flop for the row
picks, so M39's proof was run again beside the new proof of M76 (``python3
scripts/run_mutants.py --prove --ids M39,M76 --jobs 2 --make-jobs 1``, one
eqy job each, beside other jobs on the eight-core machine). M39 split the
collector into 9,578 partitions and passed in 1,007 s. Note that ``make
mutants-prove`` runs every proof that has a script, not only the stale
ones, so a single stale proof is cheaper to run by its id. The other four
records still matched their inputs and were not run again.

M76 changes the condition under which the BP check limit pads the classes
to the 1,024 entries of the check space. Below the full size both
conditions pick the padded branch, and at the full size the mutant pads
with zero bits, which leaves the select unchanged. Its script compares a
wrapper (``dv/mutants/proofs/bp_limit_sizes.v``) that holds the limit at
the test size and at the full size side by side, because at the test size
alone the two copies elaborate to the same netlist. It split into 13,726
partitions, each proved by SAT induction, and passed in 2,025 s.

M39 and the 12 new rows were then recorded in full mode (``python3
scripts/run_mutants.py --ids M39,M68,M69,M70,M71,M72,M73,M74,M75,M76,M77,M78,M79
--jobs 2 --make-jobs 1 --record``, 231 s of wall time and 404 s of CPU):
11 killed by their named tests, and M39 and M76 equivalent by their
recorded proofs. Their lines in ``results.tsv`` come from this run. The 19
older rows whose lines had moved with the soft RTL were then re-pointed
(``--repoint``).

``make mutants-ci`` on the 75 rows was run once on two cores of the
eight-core machine (``taskset -c 0,1 make mutants-ci``) at a load average
of 2 to 3, with the compiler cache that the runs above had filled and
without make test's models, so the baselines built their own. It ended
after 954 s of wall time and 1,830 s of CPU, with every row decided: 68
killed, 6 equivalent by their recorded proofs and M46 waived. The 12 new
rows took 154 s of one core, 62 s of it in M71, whose test builds the BP
top level, and the new places in the baselines (the class store bench and
``test_soft``) 14 s more. With a cold cache M71 builds the BP top level in
full, which took 259 s for M33 in the cold-cache run under "Measured CI
time".

The full build's timing changes later touched the ingest, the hash set,
the dispatch, the table loader's commit scan and the code tables. M24's
proof reads the commit scan and M39's the hash set and the dispatch, so
both were run again by their ids (``python3 scripts/run_mutants.py --prove
--ids M24,M39 --jobs 2 --make-jobs 1``, beside layout runs on the
eight-core machine) and passed, M24 in 2,221 s and M39 in 1,294 s. The other
four records still matched their inputs. The 16 rows whose lines had moved
were re-pointed (``--repoint``), each to the line that holds its text in the
same place as before, and no row was redrawn.

Every row names a test of its own unit's bench, except those below.

.. list-table::
   :header-rows: 1
   :widths: 8 52 40

   * - Row
     - Test
     - Why it is there
   * - M21
     - ``unit/score_engine/64::exact_ties``
     - Equivalent. The changed padding condition elaborates to the same logic
       at 256 and at 1,024 generators (eqy on ``bol_score_engine``).
   * - M24
     - ``unit/loader/odd1::test_violation_kinds``
     - Equivalent at the ports. The changed reset value of the commit verdict
       is read only in the cycle its strobe is high. eqy proves the host
       register file and the loader, joined as in the top level with the
       verdict kept inside (``dv/mutants/proofs/host_loader_pair.v``), equal
       with and without the mutant.
   * - M39
     - ``unit/collector/64x4::test_random_epochs``
     - Equivalent. The fault narrows a zero padding that is zero-extended
       into the same wire (eqy on ``bol_collector`` and its walk, hash set
       and dispatch units, with the slow partitions handed to PDR).
   * - M33
     - ``test_bp::test_flip_cap_after_seed``
     - The line is reached only after a complete BP seed, so only a
       top-level test of a BP build can kill it. The test runs FLIP_CAP 0
       and 1 after seeds.
   * - M46
     - ``unit/readout/small::test_reset_mid_walk``
     - Waived as equivalent by reasoning (above).
   * - M48
     - ``unit/score_engine/64::window_random``
     - Equivalent. The wider zero padding of the +1 vector is cut back to
       the same padded vector (eqy on ``bol_score_engine``).
   * - M52
     - ``unit/lane/tracker::test_tracker_window_weight``
     - Equivalent. The wider zero extension of the falling count widens the
       sum, whose low bits are the same modulo the weight's width (eqy on
       ``bol_tracker``).
   * - M59, M60
     - ``test_window::test_first_round_after_clear``
     - The take-effect register of the window is in ``bol_top``, which has
       no bench of its own.
   * - M62
     - ``test_border::test_credits_at_commit``
     - The lane border has no bench of its own.
   * - M71
     - ``test_soft::test_soft_round_taken_at_once``
     - The lane link has no bench of its own, and the test-size build has
       no soft port, so the test runs on the BP build.
   * - M75
     - ``unit/bp/small::test_round_inputs_taken_at_start``
     - Survived every earlier test (below), and this test was written for
       the BP unit's rule that it takes its round inputs at start.
   * - M76
     - ``unit/bp/small::test_soft_rounds``
     - Equivalent. The changed padding condition of the class select picks
       the same branch below the full size and pads with zero bits at it
       (eqy on ``bol_bp_proc_limit`` at both sizes).
   * - M63 to M67
     - ``test_border::test_reset_mid_traffic_credits``
     - Survived (above). The lane link has no bench of its own.

M02 is killed by the lane bench (``unit/lane/engines2``) and M13 by the
host register bench, now that their waits are bounded. The draw is thin in
places: the termination control, the readout decoder and the tracker have
four rows each, and the code tables none.
