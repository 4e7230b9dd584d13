# Team tool commands: elaboration checks, synthesis and simulation.
# Included by the top Makefile, which sets BUILD, BUILDS, PARAMS_<build>,
# RTL_LIST, SIM_LIST and PYTHON.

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
	  $(SYNTH) lint --top bol_top --rules chip --no-latches --check-all \
	    --lists $(BUILD)/elab/$$b/ $(ELAB_MACRO_FLAGS) \
	    -F $(RTL_LIST) $$params > $(BUILD)/elab/$$b/lint.log 2>&1; \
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
	  --same-polarity --threads $(NPROC) -F $(RTL_LIST) $(PARAMS_$(SYNTH_BUILD)) \
	  -o $(SYNTH_DIR)/bol_top_net.v > $(SYNTH_DIR)/synth.log 2>&1 \
	  || { tail -30 $(SYNTH_DIR)/synth.log; exit 1; }
	$(PYTHON) tools/synth_summary.py $(SYNTH_DIR)/synth.log

# Synthesis of single units
UNIT ?= bol_score_engine
UNIT_PARAMS ?=
UNIT_DIR = $(BUILD)/synth/$(UNIT)
.PHONY: tool-synth-unit
tool-synth-unit:
	mkdir -p $(UNIT_DIR)
	TMPDIR=/tmp $(SYNTH) --top $(UNIT) $(SYNTH_LIB_FLAGS) --sdc syn/bol_top.sdc \
	  --same-polarity --threads $(NPROC) -F $(RTL_LIST) $(UNIT_PARAMS) \
	  -o $(UNIT_DIR)/$(UNIT)_net.v > $(UNIT_DIR)/synth.log 2>&1 \
	  || { tail -30 $(UNIT_DIR)/synth.log; exit 1; }
	$(PYTHON) tools/synth_summary.py $(UNIT_DIR)/synth.log

# Presence of the team tools
.PHONY: tool-check
tool-check:
	@for tool in $(SYNTH) $(SIM) $(EQUIV); do \
	  command -v $$tool >/dev/null || { echo "tools: $$tool is not installed"; exit 1; }; \
	done
