# Syndrome ingest unit tests

BUILD_DIR ?= /work/build/d1
CONFIGS ?= full lean small

.PHONY: all
all:
	BUILD_DIR=$(BUILD_DIR) python3 $(CURDIR)/run.py $(CONFIGS)
