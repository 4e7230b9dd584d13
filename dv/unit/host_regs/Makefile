# Host register unit tests

BENCH_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
BUILD_DIR ?= $(abspath $(BENCH_DIR)../../../build/unit)
CONFIGS ?= full small readout nowindow

.PHONY: all
all:
	BUILD_DIR=$(BUILD_DIR) python3 $(CURDIR)/run.py $(CONFIGS)
