# Scoring engine unit test

RTL_DIR := $(abspath $(CURDIR)/../../../rtl)
SVA_DIR := $(abspath $(CURDIR)/../../sva)
BENCH_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
BUILD_DIR ?= $(abspath $(BENCH_DIR)../../../build/unit)
MAX_GENS ?= 1024
HAS_WINDOW ?= 1

SIM ?= verilator
TOPLEVEL_LANG = verilog
VERILOG_SOURCES = $(RTL_DIR)/bol_score_engine.v $(SVA_DIR)/bol_score_engine_chk.sv
VERILOG_INCLUDE_DIRS = $(RTL_DIR) $(SVA_DIR)
COCOTB_TOPLEVEL = bol_score_engine
COCOTB_TEST_MODULES = test_score_engine
SIM_BUILD = $(BUILD_DIR)/score_engine_sim
COCOTB_RESULTS_FILE = $(SIM_BUILD)/results.xml
COMPILE_ARGS += -GMAX_GENS=$(MAX_GENS) -GHAS_WINDOW=$(HAS_WINDOW) --assert
CUSTOM_COMPILE_DEPS = $(RTL_DIR)/bol_defs.vh $(RTL_DIR)/bol_rank_table.vh $(SVA_DIR)/bol_rank_inverse.vh

# Extra Verilator flags (coverage) from dv/run_tests.py, with the data kept
# in the build folder rather than beside the bench
COMPILE_ARGS += $(BOL_VERILATOR_FLAGS)
ifneq ($(findstring --coverage,$(BOL_VERILATOR_FLAGS)),)
COCOTB_PLUSARGS += +verilator+coverage+file+$(SIM_BUILD)/coverage.dat
endif

export PYTHONPATH := $(CURDIR):$(PYTHONPATH)
export PYTHONDONTWRITEBYTECODE := 1
export SCORE_HAS_WINDOW := $(HAS_WINDOW)

.PHONY: all rank-table

all: rank-table sim

rank-table:
	python3 -m pytest -v -p no:cacheprovider $(CURDIR)/test_rank_table.py

include $(shell cocotb-config --makefiles)/Makefile.sim
