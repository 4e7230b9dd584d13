# Bollard-SSF build and test

BUILD ?= build
PYTHON ?= python3
RTL_LIST := rtl/bol_lean.f
FULL_LIST := rtl/bol_full.f
SIM_LIST := rtl/bol_sim.f
LINT_WAIVERS := rtl/bol_lint.vlt

# Shipped builds, their top-level parameters and file lists, and the layout
# build without the window logic and without soft reliabilities, which are
# linted and elaborated beside them
# The lean list leaves the BP and readout files out, which is enough while
# HAS_BP and HAS_READOUT are 0. The shipped builds keep the default
# HAS_WINDOW of 1. Soft reliabilities need BP, so the lean build has none.
BUILDS := lean layout full nowindow nosoft
PARAMS_lean := -GMAX_QUBITS=2048 -GMAX_GENS=1024 -GNUM_ENGINES=4
PARAMS_layout_hard := -GMAX_QUBITS=512 -GMAX_GENS=256 -GNUM_ENGINES=2 -GHAS_BP=1 -GHAS_READOUT=1 \
  -GMAX_LOGICALS=64
PARAMS_layout := $(PARAMS_layout_hard) -GHAS_SOFT=1
PARAMS_full := -GMAX_QUBITS=2048 -GMAX_GENS=1024 -GNUM_ENGINES=4 -GHAS_BP=1 -GHAS_READOUT=1 \
  -GMAX_LOGICALS=256 -GHAS_SOFT=1
PARAMS_nowindow := $(PARAMS_layout) -GHAS_WINDOW=0
PARAMS_nosoft := $(PARAMS_layout_hard) -GHAS_SOFT=0
LIST_lean := $(RTL_LIST)
LIST_layout := $(FULL_LIST)
LIST_full := $(FULL_LIST)
LIST_nowindow := $(FULL_LIST)
LIST_nosoft := $(FULL_LIST)
export PARAMS_lean PARAMS_layout PARAMS_full PARAMS_nowindow PARAMS_nosoft
export LIST_lean LIST_layout LIST_full LIST_nowindow LIST_nosoft
SYNTH_BUILD := full

# Layout units
# make pnr lays out the whole layout build. make pnr-unit lays out the units
# of one lane, its BP pre-decoder, the shared host-side units and the
# readout decoder one by one, each with the parameters that the layout build
# gives it, from the same settings and SDC. The BP pre-decoder and the
# readout decoder are laid out whole after their parts.
PNR_UNITS := bol_score_engine bol_collector bol_selector bol_tracker bol_commit bol_term_ctrl bol_code_tables \
  bol_bp_seed bol_bp_check bol_bp_tables bol_bp_proc bol_bp_store bol_bp \
  bol_host_regs bol_table_loader bol_syn_ingest bol_cor_output bol_readout_lane bol_readout
PNR_PARAMS_bol_score_engine := -GMAX_GENS=256
PNR_PARAMS_bol_collector := -GMAX_GENS=256 -GNUM_ENGINES=2
PNR_PARAMS_bol_selector := -GMAX_GENS=256 -GNUM_ENGINES=2
PNR_PARAMS_bol_tracker := -GMAX_QUBITS=512 -GMAX_GENS=256
PNR_PARAMS_bol_commit := -GMAX_QUBITS=512 -GMAX_GENS=256
PNR_PARAMS_bol_term_ctrl := -GNUM_ENGINES=2 -GHAS_BP=1
PNR_PARAMS_bol_code_tables := -GMAX_QUBITS=512 -GMAX_GENS=256 -GNUM_ENGINES=2
PNR_PARAMS_bol_bp_seed := -GMAX_QUBITS=512
PNR_PARAMS_bol_bp_check := -GMAX_QUBITS=512 -GMAX_GENS=256
PNR_PARAMS_bol_bp_tables := -GMAX_QUBITS=512
PNR_PARAMS_bol_bp_proc := -GMAX_GENS=256
PNR_PARAMS_bol_bp_store := -GMAX_QUBITS=512
PNR_PARAMS_bol_bp := -GMAX_QUBITS=512 -GMAX_GENS=256 -GHAS_SOFT=1
PNR_PARAMS_bol_host_regs := -GMAX_QUBITS=512 -GMAX_GENS=256 -GNUM_ENGINES=2 -GHAS_BP=1 -GHAS_READOUT=1 \
  -GMAX_LOGICALS=64 -GHAS_SOFT=1
PNR_PARAMS_bol_table_loader := -GMAX_QUBITS=512 -GMAX_GENS=256 -GHAS_BP=1 -GHAS_READOUT=1 -GMAX_LOGICALS=64
PNR_PARAMS_bol_syn_ingest := -GMAX_QUBITS=512 -GMAX_GENS=256 -GHAS_READOUT=1 -GHAS_SOFT=1
PNR_PARAMS_bol_cor_output := -GHAS_READOUT=1
PNR_PARAMS_bol_readout_lane := -GMAX_QUBITS=512 -GMAX_GENS=256 -GMAX_LOGICALS=64
PNR_PARAMS_bol_readout := -GMAX_QUBITS=512 -GMAX_GENS=256 -GMAX_LOGICALS=64
PNR_PARAMS_bol_top := $(PARAMS_layout)
PNR_PARAMS_bol_lane_border := -GMAX_QUBITS=512 -GMAX_GENS=256 -GNUM_ENGINES=2 -GHAS_BP=1 -GHAS_READOUT=1 \
  -GHAS_SOFT=1
PNR_PARAMS = $(PNR_PARAMS_$(PNR_UNIT))

include tools/flow.mk

.PHONY: pnr pnr-unit pnr-check pnr-unit-check eq eq-unit gate-sim gate-sim-four-state
.PHONY: all ci lint test test-bp-full test-case4-full test-case3-full elab coverage mutants mutants-ci mutants-prove formal formal-full synth synth-cells synth-units rank-table model-figures model-window model-soft clean

all: lint test elab

# The CI set, as .ci/run calls it
ci: lint test elab coverage formal mutants-ci

# Cores this process may run on, which taskset limits
CORES := $(shell $(PYTHON) -c 'import os; print(len(os.sched_getaffinity(0)))')

# Lint every shipped build with Verilator and slang, one build per core, and
# check formatting
lint:
	@$(MAKE) --no-print-directory -j$(CORES) -O $(addprefix lint-build-,$(BUILDS))
	@echo "lint: Verible formatting"
	@for f in rtl/*.v rtl/*.vh rtl/sim/*.v; do \
	  verible-verilog-format --verify $$f > /dev/null 2>&1 || { echo "lint: $$f is not formatted"; exit 1; }; \
	done
	@echo "lint: rank table up to date"
	@$(PYTHON) scripts/gen_rank_table.py --check
	@echo "lint: register header"
	@cc -std=c99 -Wall -Wextra -Werror -pedantic -fsyntax-only -x c sw/bol_regs.h
	@echo "lint: passed"

lint-build-%:
	@echo "lint: verilator $*"
	@verilator --lint-only -Wall $(LINT_WAIVERS) -F $(LIST_$*) -F $(SIM_LIST) --top-module bol_top $(PARAMS_$*)
	@echo "lint: slang $*"
	@slang -q -F $(LIST_$*) -F $(SIM_LIST) --top bol_top $(PARAMS_$*)

# Unit, model and top-level tests, built with coverage so that make coverage
# only has to merge their data
test:
	$(PYTHON) dv/run_tests.py --build $(abspath $(BUILD))/test

# BP tests on the full-size BP build, and use case 4 at all 2,000 patterns
# (outside CI)
test-bp-full:
	BUILD_DIR=$(abspath $(BUILD))/tb $(PYTHON) dv/tb/run.py --module test_bp --only-build full_bp

# Soft reliability latency on the full-size BP build (outside CI)
.PHONY: test-soft-latency
test-soft-latency:
	BUILD_DIR=$(abspath $(BUILD))/tb $(PYTHON) dv/tb/run.py --module test_soft_usecases \
	  --testcase test_soft_latency

test-case4-full:
	BUILD_DIR=$(abspath $(BUILD))/tb BOL_CASE4_PATTERNS=2000 $(PYTHON) dv/tb/run.py --module test_bp \
	  --testcase test_case4_bp_matches_model

# Use case 1 on its second seed set, whose error seed took no part in any
# design choice (outside CI)
.PHONY: test-case1-check
test-case1-check:
	BUILD_DIR=$(abspath $(BUILD))/tb BOL_CASE1_SEED_SET=check $(PYTHON) dv/tb/run.py --module test_usecases \
	  --testcase test_case1_latency --run-dir $(abspath $(BUILD))/tb/case1_check

# Use case 3 on the 1,600-qubit code of the full-size BP build, with more
# shots than CI runs on the 400-qubit code (outside CI)
CASE3_SHOTS ?= 50
test-case3-full:
	BUILD_DIR=$(abspath $(BUILD))/tb BOL_CASE3_SHOTS=$(CASE3_SHOTS) $(PYTHON) dv/tb/run.py --module test_readout \
	  --testcase test_case3_logical_outcomes

# Lane border tests with their wider sweeps (outside CI)
.PHONY: test-border-full
test-border-full:
	BUILD_DIR=$(abspath $(BUILD))/tb BOL_BORDER_SWEEP=full $(PYTHON) dv/tb/run.py --module test_border

# The window streaming case at the plan's 20 shots (200 rounds); CI streams
# 10 shots, which reach the same lines (outside CI)
.PHONY: test-window-streaming-full
test-window-streaming-full:
	BUILD_DIR=$(abspath $(BUILD))/tb BOL_STREAM_SHOTS=20 $(PYTHON) dv/tb/run.py --module test_window_usecases \
	  --testcase test_window_streaming --run-dir $(abspath $(BUILD))/tb/window_streaming_full

# Readout of the 196-operator code on the full-size BP build (outside CI)
.PHONY: test-readout-196
test-readout-196:
	BUILD_DIR=$(abspath $(BUILD))/tb $(PYTHON) dv/tb/run.py --module test_readout \
	  --testcase test_readout_of_196_operators

# Line and branch coverage of the design over the last make test, which is
# run first when its data is missing or older than the design
coverage:
	@$(PYTHON) dv/cover/report.py --data $(abspath $(BUILD))/test --check-data || $(MAKE) test
	$(PYTHON) dv/cover/report.py --data $(abspath $(BUILD))/test

# Deliberate one-line faults on copies of the RTL, each against its named
# test, with equivalence proofs rerun where their inputs changed
mutants:
	$(PYTHON) scripts/run_mutants.py --build-dir $(abspath $(BUILD))/mutants --jobs 2 --make-jobs 2 --record

# The same rows in CI: one mutant per core within a wall-clock budget, and
# only proofs already recorded for the current inputs. The unmutated
# baseline of a top-level test runs on make test's model when it is current.
MUTANTS_BUDGET ?= 2200
mutants-ci:
	$(PYTHON) scripts/run_mutants.py --ci --budget $(MUTANTS_BUDGET) --build-dir $(abspath $(BUILD))/mutants-ci \
	  --base-models $(abspath $(BUILD))/test/models

mutants-prove:
	$(PYTHON) scripts/run_mutants.py --prove --build-dir $(abspath $(BUILD))/mutants-prove --jobs 2 --make-jobs 2

# Elaboration checks of every shipped build
elab: tool-elab

# Synthesis of the full build
synth: tool-synth

# The full build again with its module borders kept, for the cells of each unit
synth-cells: tool-synth-cells

# The engine, selector, tracker, collector, BP and readout alone, at full size
# Each unit runs even if an earlier one misses the clock
synth-units:
	@status=0; \
	$(MAKE) tool-synth-unit UNIT=bol_score_engine UNIT_PARAMS=-GMAX_GENS=1024 || status=1; \
	$(MAKE) tool-synth-unit UNIT=bol_selector UNIT_PARAMS="-GMAX_GENS=1024 -GNUM_ENGINES=4" || status=1; \
	$(MAKE) tool-synth-unit UNIT=bol_tracker UNIT_PARAMS="-GMAX_QUBITS=2048 -GMAX_GENS=1024" || status=1; \
	$(MAKE) tool-synth-unit UNIT=bol_collector UNIT_PARAMS="-GMAX_GENS=1024 -GNUM_ENGINES=4" || status=1; \
	$(MAKE) tool-synth-unit UNIT=bol_bp UNIT_PARAMS="-GMAX_QUBITS=2048 -GMAX_GENS=1024 -GHAS_SOFT=1" \
	  UNIT_LIST=$(FULL_LIST) || status=1; \
	$(MAKE) tool-synth-unit UNIT=bol_readout UNIT_PARAMS="-GMAX_QUBITS=2048 -GMAX_GENS=1024 -GMAX_LOGICALS=256" \
	  UNIT_LIST=$(FULL_LIST) || status=1; \
	exit $$status

# Layout of the whole layout build and its sign-off checks (outside CI).
# One lane is laid out as a hard block, to its abstract and timing models,
# and the top is laid out with two instances of it. Stop at the first block
# whose synthesis or flow fails, so the top is never laid out against an
# earlier lane block. Then check the layouts' reports, the equivalence of
# both routed netlists and their RTL, and the synthesized netlists' reset
# from unknown state and decoded rounds. Every check runs, and any that
# fails fails the target.
PNR_BLOCKS := bol_lane_border bol_top

pnr:
	@$(MAKE) --no-print-directory tool-pnr-lane-name
	@$(MAKE) --no-print-directory tool-pnr-synth tool-pnr-flow PNR_UNIT=bol_lane_border PNR_GOAL=generate_abstract \
	  || { echo "pnr: bol_lane_border stopped"; exit 1; }
	@$(MAKE) --no-print-directory tool-pnr-synth tool-pnr-flow PNR_UNIT=bol_top \
	  || { echo "pnr: bol_top stopped"; exit 1; }
	@failed=0; \
	  $(MAKE) --no-print-directory pnr-check || failed=$$((failed + 1)); \
	  $(MAKE) --no-print-directory eq || failed=$$((failed + 1)); \
	  $(MAKE) --no-print-directory tool-gate-sim || failed=$$((failed + 1)); \
	  echo "pnr: $$failed of 3 checks failed (layout reports, equivalence, gate level)"; \
	  test $$failed -eq 0

# PNR_UNIT on the command line narrows the unit runs, their check and their
# equivalence to one unit
UNIT_RUNS = $(if $(filter command line,$(origin PNR_UNIT)),$(PNR_UNIT),$(PNR_UNITS))

# Layout of each unit in PNR_UNITS, then the check of their reports (outside
# CI). Every unit is tried, and a unit that stops fails the target.
pnr-unit:
	@stopped=0; for unit in $(UNIT_RUNS); do \
	  $(MAKE) --no-print-directory tool-pnr-synth tool-pnr-flow PNR_UNIT=$$unit \
	    || { echo "pnr: $$unit stopped"; stopped=$$((stopped + 1)); }; \
	done; \
	$(MAKE) --no-print-directory pnr-unit-check && test $$stopped -eq 0

# Layout figures of the whole block, or of the unit runs
pnr-check:
	$(PYTHON) syn/layout/pnr_report.py $(addprefix $(BUILD)/pnr/,$(if $(filter command line,$(origin PNR_UNIT)),$(PNR_UNIT),$(PNR_BLOCKS)))

pnr-unit-check:
	$(PYTHON) syn/layout/pnr_report.py $(addprefix $(BUILD)/pnr/,$(UNIT_RUNS))

# Equivalence of the routed lane block and of the routed top, with the lanes
# as black boxes, or of each routed unit, and their RTL (outside CI)
eq:
	@failed=0; for unit in $(if $(filter command line,$(origin PNR_UNIT)),$(PNR_UNIT),$(PNR_BLOCKS)); do \
	  $(MAKE) --no-print-directory tool-eq PNR_UNIT=$$unit || failed=$$((failed + 1)); \
	done; test $$failed -eq 0

eq-unit:
	@failed=0; for unit in $(UNIT_RUNS); do \
	  $(MAKE) --no-print-directory tool-eq PNR_UNIT=$$unit || failed=$$((failed + 1)); \
	done; \
	echo "eq: $$failed of $(words $(UNIT_RUNS)) units failed"; test $$failed -eq 0

# Gate-level simulation of the synthesized layout build (outside CI)
# The lane and the top are synthesized as make pnr synthesizes them.
gate-sim:
	$(MAKE) --no-print-directory tool-pnr-lane-name
	$(MAKE) --no-print-directory tool-pnr-synth PNR_UNIT=bol_lane_border
	$(MAKE) --no-print-directory tool-pnr-synth PNR_UNIT=bol_top
	$(MAKE) --no-print-directory tool-gate-sim

# Rounds of the small code in four states on the netlist of make gate-sim: 2,733 s
# on the current netlists beside other jobs, 1,566 s on the soft release's on a quiet machine
gate-sim-four-state:
	$(MAKE) --no-print-directory tool-gate-rounds-four-state

rank-table:
	$(PYTHON) scripts/gen_rank_table.py

# BP figures of the reference model on use cases 1 and 4 (outside CI, a few minutes)
model-figures:
	BUILD_DIR=$(abspath $(BUILD)) $(PYTHON) dv/model/figures.py

# Window benefit study of the two-layer window model, circuit-level noise on
# the 400-qubit code (outside CI, about 40 minutes on three processes)
WINDOW_SHOTS ?= 2000
WINDOW_PROCESSES ?= 3
model-window:
	nice $(PYTHON) dv/model/window_study.py --shots $(WINDOW_SHOTS) --processes $(WINDOW_PROCESSES) \
	  --cache $(abspath $(BUILD))/window-cache

# Soft reliability benefit study, hard against soft BP at W = 1 and 2 on the
# 400-qubit code (outside CI, two processes at most)
SOFT_PROCESSES ?= 2
model-soft:
	nice $(PYTHON) dv/model/soft_study.py --processes $(SOFT_PROCESSES) --cache $(abspath $(BUILD))/window-cache

clean:
	rm -rf $(BUILD)

# Formal proofs and covers. make formal runs the tasks that finish in a few
# minutes and fails on any task that does not pass, make formal-full runs
# every task under dv/formal (outside CI).
FORMAL_JOBS ?= $(CORES)
FORMAL_TIMEOUT ?= 540
FORMAL_FULL_TIMEOUT ?= 7200
FORMAL_CI_TASKS = bol_tracker bol_readout_lane bol_hash_set_prove bol_hash_set_cover \
  bol_collector_prove bol_collector_cover bol_cor_output_prove bol_cor_output_cover \
  bol_lane_parts_prove bol_lane_parts_free_prove \
  bol_commit_prove bol_commit_cover bol_selector_prove bol_selector_cover

formal:
	TMPDIR=/tmp $(PYTHON) scripts/run_formal.py --build-dir $(abspath $(BUILD))/formal --jobs $(FORMAL_JOBS) \
	  --timeout $(FORMAL_TIMEOUT) $(addprefix --task ,$(FORMAL_CI_TASKS))

formal-full:
	TMPDIR=/tmp $(PYTHON) scripts/run_formal.py --build-dir $(abspath $(BUILD))/formal-full --jobs $(FORMAL_JOBS) \
	  --timeout $(FORMAL_FULL_TIMEOUT)
