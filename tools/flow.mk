# Team tool commands: elaboration checks, synthesis and simulation.
# Included by the top Makefile, which sets BUILD, BUILDS, PARAMS_<build>,
# LIST_<build>, RTL_LIST, SIM_LIST and PYTHON.

SYNTH ?= gatesyn
SIM ?= poppy
EQUIV ?= eqcheck
NPROC := $(shell nproc)

ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SLOW_LIBS = $(addprefix $(ASAP7_LIB_DIR)/, \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
# Fractional drive strengths, scan flops and clock gates stay out of the
# netlist, as in the layout flow's own list for this kit.
SYNTH_DONT_USE = --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' \
  --dont-use 'SDF*' --dont-use 'ICG*'

# RAM macros, one model each in SIM_LIST
# Their Liberty files give times in ns and the cells' in ps, so they come
# last and the first cell library sets the unit.
SIM_MODELS := $(addprefix rtl/,$(shell sed -e 's,//.*,,' $(SIM_LIST)))
ASAP7_MACROS := $(basename $(notdir $(SIM_MODELS)))
ASAP7_MACRO_LIBS = $(addprefix $(ASAP7_LIB_DIR)/,$(addsuffix .lib,$(ASAP7_MACROS)))
SYNTH_LIB_FLAGS = $(addprefix --lib ,$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)) $(SYNTH_DONT_USE)

# Elaboration reads the macro models as trusted files, not as design
ELAB_MACRO_FLAGS = $(addprefix --ours ,$(SIM_MODELS))

# Elaboration: no latch, loop, undriven or multiply driven net
.PHONY: tool-elab
tool-elab:
	@for b in $(BUILDS); do \
	  echo "elab: $$b"; \
	  mkdir -p $(BUILD)/elab/$$b; \
	  params=$$(eval echo \$$PARAMS_$$b); \
	  list=$$(eval echo \$$LIST_$$b); \
	  $(SYNTH) lint --top bol_top --rules chip --no-latches --check-all \
	    --lists $(BUILD)/elab/$$b/ $(ELAB_MACRO_FLAGS) \
	    -F $$list $$params > $(BUILD)/elab/$$b/lint.log 2>&1; \
	  rc=$$?; \
	  grep -E "ERROR|Warning" $(BUILD)/elab/$$b/lint.log | head -40; \
	  if [ $$rc -ne 0 ]; then echo "elab: $$b FAILED (exit $$rc)"; exit 1; fi; \
	  echo "elab: $$b passed"; \
	done

# Synthesis of the whole block at the slow corner
SYNTH_BUILD ?= lean
SYNTH_DIR = $(BUILD)/synth/$(SYNTH_BUILD)
.PHONY: tool-synth
tool-synth:
	@for f in $(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS); do test -f $$f || { echo "synth: missing Liberty file $$f"; exit 1; }; done
	mkdir -p $(SYNTH_DIR)
	TMPDIR=/tmp $(SYNTH) --top bol_top $(SYNTH_LIB_FLAGS) --sdc syn/bol_top.sdc \
	  --same-polarity --threads $(NPROC) -F $(LIST_$(SYNTH_BUILD)) $(PARAMS_$(SYNTH_BUILD)) \
	  -o $(SYNTH_DIR)/bol_top_net.v > $(SYNTH_DIR)/synth.log 2>&1 \
	  || { tail -30 $(SYNTH_DIR)/synth.log; exit 1; }
	$(PYTHON) tools/synth_summary.py $(SYNTH_DIR)/synth.log

# Synthesis of single units
UNIT ?= bol_score_engine
UNIT_PARAMS ?=
UNIT_LIST ?= $(RTL_LIST)
UNIT_DIR = $(BUILD)/synth/$(UNIT)
.PHONY: tool-synth-unit
tool-synth-unit:
	mkdir -p $(UNIT_DIR)
	TMPDIR=/tmp $(SYNTH) --top $(UNIT) $(SYNTH_LIB_FLAGS) --sdc syn/bol_top.sdc \
	  --same-polarity --threads $(NPROC) -F $(UNIT_LIST) $(UNIT_PARAMS) \
	  -o $(UNIT_DIR)/$(UNIT)_net.v > $(UNIT_DIR)/synth.log 2>&1 \
	  || { tail -30 $(UNIT_DIR)/synth.log; exit 1; }
	$(PYTHON) tools/synth_summary.py $(UNIT_DIR)/synth.log

# Top-level cocotb tests on Poppy
# SIM_TOP_TESTS holds MODULE::TEST entries, or a bare MODULE for all of its
# tests, each run in a simulation of its own. The parameters are those of the
# testbench's test build.
SIM_TOP_TESTS ?= test_corners::test_zero_syndrome_latency \
  test_ports::test_register_access test_reset::test_first_cycle_after_reset \
  test_reset::test_reset_during_output test_ports::test_random_handshakes \
  test_usecases::test_case2_streaming
SIM_TOP_DIR ?= $(BUILD)/sim-top
SIM_TOP_SEED ?= 1
SIM_TOP_THREADS ?= 1
SIM_TOP_ARGS ?=
SIM_TOP_CHECKERS ?= dv/sva/checkers.f
SIM_TOP_BUILD := test
SIM_TOP_PARAMS := -GMAX_QUBITS=512 -GMAX_GENS=256 -GNUM_ENGINES=2 -GHAS_BP=0 -GHAS_READOUT=0
SIM_TOP_LISTS = $(foreach list,$(RTL_LIST) $(SIM_LIST) $(SIM_TOP_CHECKERS),-F $(abspath $(list)))
SIM_TOP_PYTHONPATH = $(CURDIR)/dv/tb:$(CURDIR)/dv

.PHONY: tool-sim-top
tool-sim-top:
	@for list in $(RTL_LIST) $(SIM_LIST) $(SIM_TOP_CHECKERS); do test -f $$list || { echo "sim-top: missing file list $$list"; exit 1; }; done
	@runs=""; \
	for entry in $(SIM_TOP_TESTS); do \
	  module=$${entry%%::*}; \
	  tests=$${entry#"$$module"}; \
	  tests=$${tests#::}; \
	  run=$(SIM_TOP_DIR)/$$module$${tests:+.$$tests}; \
	  BOL_BUILD=$(SIM_TOP_BUILD) BOL_SEED=$(SIM_TOP_SEED) COCOTB_RANDOM_SEED=$(SIM_TOP_SEED) \
	    tools/cocotb_sim.sh $$run bol_top $$module "$$tests" $(SIM_TOP_PYTHONPATH) \
	    $(SIM_TOP_LISTS) $(SIM_TOP_PARAMS) --seed $(SIM_TOP_SEED) --threads $(SIM_TOP_THREADS) $(SIM_TOP_ARGS); \
	  runs="$$runs $$run"; \
	done; \
	$(PYTHON) dv/tb/check_runs.py --build $(SIM_TOP_BUILD) $$runs

# Presence of the team tools
.PHONY: tool-check
tool-check:
	@for tool in $(SYNTH) $(SIM) $(EQUIV); do \
	  command -v $$tool >/dev/null || { echo "tools: $$tool is not installed"; exit 1; }; \
	done
