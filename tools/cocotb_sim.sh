#!/usr/bin/env bash
# cocotb run on Poppy
# Usage: cocotb_sim.sh RUN_DIR TOP TEST_MODULE TESTCASES PYTHONPATH [POPPY ARGUMENTS ...]
# TESTCASES is a comma-separated list, or empty for every test of the module.
# Poppy exits 0 when a cocotb test fails and 1 when an assertion or $error
# fires, so the exit code and RUN_DIR/results.xml are both kept in
# RUN_DIR/run.txt for the caller to judge.
set -uo pipefail
run_dir=$1
top=$2
module=$3
testcases=$4
pypath=$5
shift 5
mkdir -p "$run_dir"
run_dir=$(cd "$run_dir" && pwd)
log=$run_dir/sim.log
rm -f "$run_dir/results.xml" "$run_dir/run.txt"

# Set up cocotb
export COCOTB_TEST_MODULES=$module
export COCOTB_TOPLEVEL=$top
export COCOTB_RESULTS_FILE=$run_dir/results.xml
if [ -n "$testcases" ]; then
  export COCOTB_TEST_FILTER="^${module}\\.(${testcases//,/|})\$"
fi
export PYGPI_PYTHON_BIN=$(command -v python3)
export GPI_USERS="$(cocotb-config --libpython);$(python3 -m cocotb_tools.config --pygpi-entry-point)"
export PYTHONPATH=$pypath${PYTHONPATH:+:$PYTHONPATH}
vpi_library=$(cocotb-config --lib-name-path vpi icarus)

# Compile and run
echo "poppy: $module ${testcases:-(all tests)} in $run_dir"
start=$(date +%s.%N)
(cd "$run_dir" && poppy sim --top "$top" --timescale 1ns/1ps "$@" -vpi "$vpi_library") > "$log" 2>&1
status=$?
seconds=$(awk -v start="$start" -v stop="$(date +%s.%N)" 'BEGIN { printf "%.1f", stop - start }')

# Show the first assertion and $error reports
errors=$(grep -c '^ERROR' "$log")
if [ "$errors" -gt 0 ]; then
  echo "poppy: $errors error reports in $log, the first ones:"
  grep -A1 '^ERROR' "$log" | head -12 | sed 's/^/  /'
fi
if [ ! -s "$run_dir/results.xml" ]; then
  echo "poppy: no results file, the end of $log:"
  tail -15 "$log" | sed 's/^/  /'
fi
echo "poppy: exit $status after $seconds s"

printf 'module=%s\ntestcases=%s\nexit_code=%s\nseconds=%s\nerror_reports=%s\nlog=%s\n' \
  "$module" "$testcases" "$status" "$seconds" "$errors" "$log" > "$run_dir/run.txt"
exit "$status"
