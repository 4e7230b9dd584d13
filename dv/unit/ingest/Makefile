# Syndrome ingest unit tests

BENCH_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
BUILD_DIR ?= $(abspath $(BENCH_DIR)../../../build/unit)
CONFIGS ?= full lean small nosoft

.PHONY: all
all:
	BUILD_DIR=$(BUILD_DIR) python3 $(CURDIR)/run.py $(CONFIGS)
