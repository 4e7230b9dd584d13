#!/usr/bin/env bash
# Run one cocotb test module on the team simulator.
# Usage: cocotb_sim.sh BUILD_DIR TOP TEST_MODULE PYTHONPATH FILELIST [PARAM=VALUE ...]
# Writes BUILD_DIR/results.xml. The simulator exits 0 even when a cocotb test
# fails, so the caller must read the results file.
set -euo pipefail
build_dir=$1
top=$2
module=$3
pypath=$4
filelist=$5
shift 5
mkdir -p "$build_dir"
params=()
for p in "$@"; do
  params+=(-G "$p")
done
export COCOTB_TEST_MODULES=$module
export COCOTB_TOPLEVEL=$top
export COCOTB_RESULTS_FILE=$build_dir/results.xml
export PYGPI_PYTHON_BIN=$(command -v python3)
export GPI_USERS="$(cocotb-config --libpython);$(python3 -m cocotb_tools.config --pygpi-entry-point)"
export PYTHONPATH=$pypath${PYTHONPATH:+:$PYTHONPATH}
rm -f "$COCOTB_RESULTS_FILE"
cd "$build_dir"
poppy sim -F "$filelist" --top "$top" "${params[@]}" --timescale 1ns/1ps \
  -vpi "$(cocotb-config --lib-name-path vpi icarus)"
