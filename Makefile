# Bollard-SSF build and test

BUILD ?= build
PYTHON ?= python3
RTL_LIST := rtl/bol_lean.f
FULL_LIST := rtl/bol_full.f
SIM_LIST := rtl/bol_sim.f
LINT_WAIVERS := rtl/bol_lint.vlt

# Shipped builds, their top-level parameters and file lists
# The lean list leaves the BP and readout files out, which is enough while
# HAS_BP and HAS_READOUT are 0.
BUILDS := lean layout full
PARAMS_lean := -GMAX_QUBITS=2048 -GMAX_GENS=1024 -GNUM_ENGINES=4
PARAMS_layout := -GMAX_QUBITS=512 -GMAX_GENS=256 -GNUM_ENGINES=2 -GHAS_BP=1 -GHAS_READOUT=1 \
  -GMAX_LOGICALS=64
PARAMS_full := -GMAX_QUBITS=2048 -GMAX_GENS=1024 -GNUM_ENGINES=4 -GHAS_BP=1 -GHAS_READOUT=1 \
  -GMAX_LOGICALS=256
LIST_lean := $(RTL_LIST)
LIST_layout := $(FULL_LIST)
LIST_full := $(FULL_LIST)
export PARAMS_lean PARAMS_layout PARAMS_full LIST_lean LIST_layout LIST_full
SYNTH_BUILD := full

include tools/flow.mk

.PHONY: all lint test test-bp-full test-case4-full test-case3-full elab coverage mutants mutants-ci mutants-prove formal synth synth-units rank-table model-figures clean

all: lint test elab

# Lint every shipped build with Verilator and slang, and check formatting
lint:
	@for b in $(BUILDS); do \
	  params=$$(eval echo \$$PARAMS_$$b); \
	  list=$$(eval echo \$$LIST_$$b); \
	  echo "lint: verilator $$b"; \
	  verilator --lint-only -Wall $(LINT_WAIVERS) -F $$list -F $(SIM_LIST) --top-module bol_top $$params || exit 1; \
	  echo "lint: slang $$b"; \
	  slang -q -F $$list -F $(SIM_LIST) --top bol_top $$params || exit 1; \
	done
	@echo "lint: Verible formatting"
	@for f in rtl/*.v rtl/*.vh rtl/sim/*.v; do \
	  verible-verilog-format --verify $$f > /dev/null 2>&1 || { echo "lint: $$f is not formatted"; exit 1; }; \
	done
	@echo "lint: rank table up to date"
	@$(PYTHON) scripts/gen_rank_table.py --check
	@echo "lint: register header"
	@cc -std=c99 -Wall -Wextra -Werror -pedantic -fsyntax-only -x c sw/bol_regs.h
	@echo "lint: passed"

# Unit, model and top-level tests
test:
	$(PYTHON) dv/run_tests.py --build $(abspath $(BUILD))/test

# BP tests on the full-size BP build, and use case 4 at all 2,000 patterns
# (outside CI)
test-bp-full:
	BUILD_DIR=$(abspath $(BUILD))/tb $(PYTHON) dv/tb/run.py --module test_bp --only-build full_bp

test-case4-full:
	BUILD_DIR=$(abspath $(BUILD))/tb BOL_CASE4_PATTERNS=2000 $(PYTHON) dv/tb/run.py --module test_bp \
	  --testcase test_case4_bp_matches_model

# Use case 3 on the full-size BP build with more shots than CI runs
# (outside CI)
CASE3_SHOTS ?= 50
test-case3-full:
	BUILD_DIR=$(abspath $(BUILD))/tb BOL_CASE3_SHOTS=$(CASE3_SHOTS) $(PYTHON) dv/tb/run.py --module test_readout \
	  --testcase test_case3_logical_outcomes

# Line and branch coverage of the top-level tests on the test-size build
coverage:
	BUILD_DIR=$(abspath $(BUILD))/coverage $(PYTHON) dv/tb/run.py --suite ci --coverage --only-build test

# Deliberate one-line faults on copies of the RTL, each against its named
# test, with equivalence proofs rerun where their inputs changed
mutants:
	$(PYTHON) scripts/run_mutants.py --build-dir $(abspath $(BUILD))/mutants --jobs 2 --make-jobs 2 --record

# The same rows in CI: two at a time within a wall-clock budget, and only
# proofs already recorded for the current inputs
mutants-ci:
	$(PYTHON) scripts/run_mutants.py --ci --budget 5400 --build-dir $(abspath $(BUILD))/mutants-ci

mutants-prove:
	$(PYTHON) scripts/run_mutants.py --prove --build-dir $(abspath $(BUILD))/mutants-prove --jobs 2 --make-jobs 2

# Elaboration checks of every shipped build
elab: tool-elab

# Synthesis of the full build, and of the engine, selector, BP and readout alone
synth: tool-synth

synth-units:
	$(MAKE) tool-synth-unit UNIT=bol_score_engine UNIT_PARAMS=-GMAX_GENS=1024
	$(MAKE) tool-synth-unit UNIT=bol_selector UNIT_PARAMS="-GMAX_GENS=1024 -GNUM_ENGINES=4"
	$(MAKE) tool-synth-unit UNIT=bol_bp UNIT_PARAMS="-GMAX_QUBITS=2048 -GMAX_GENS=1024" UNIT_LIST=$(FULL_LIST)
	$(MAKE) tool-synth-unit UNIT=bol_readout UNIT_PARAMS="-GMAX_QUBITS=2048 -GMAX_GENS=1024 -GMAX_LOGICALS=256" \
	  UNIT_LIST=$(FULL_LIST)

rank-table:
	$(PYTHON) scripts/gen_rank_table.py

# BP figures of the reference model on use cases 1 and 4 (outside CI, a few minutes)
model-figures:
	BUILD_DIR=$(abspath $(BUILD)) $(PYTHON) dv/model/figures.py

clean:
	rm -rf $(BUILD)

# Bounded proof of the lane invariants on a small build
FORMAL_DEPTH = $(shell awk '$$1 == "depth" { print $$2 }' dv/formal/bol_lane.sby)

formal:
	@echo "formal: lane invariants, bounded to $(FORMAL_DEPTH) cycles"
	sby -f -d $(abspath $(BUILD))/formal dv/formal/bol_lane.sby
	@grep -q '^PASS' $(abspath $(BUILD))/formal/status || { echo "formal: failed"; exit 1; }
	@echo "formal: passed, no assertion fails within $(FORMAL_DEPTH) cycles"
