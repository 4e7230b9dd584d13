# Host register unit tests

BUILD_DIR ?= /work/build/d1
CONFIGS ?= full small readout

.PHONY: all
all:
	BUILD_DIR=$(BUILD_DIR) python3 $(CURDIR)/run.py $(CONFIGS)
