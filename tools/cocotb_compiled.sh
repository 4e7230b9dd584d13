#!/usr/bin/env bash
# cocotb on a model compiled by poppy verilate
# Usage: cocotb_compiled.sh build MODEL_DIR TOP [VERILATE ARGUMENTS ...]
#        cocotb_compiled.sh run MODEL_DIR RUN_DIR TOP TEST_MODULE TESTCASES PYTHONPATH [PLUSARGS ...]
# The build makes the model with cocotb's Verilator harness and only the top
# ports visible, and keeps its log and figures in MODEL_DIR/build.txt. A run
# writes RUN_DIR/run.txt as cocotb_sim.sh does, because a failed cocotb test
# still exits 0 and the caller must read RUN_DIR/results.xml.
set -uo pipefail
mode=$1
model_dir=$2
shift 2

elapsed() {
  awk -v start="$1" -v stop="$(date +%s.%N)" 'BEGIN { printf "%.1f", stop - start }'
}

# Build the model
if [ "$mode" = build ]; then
  top=$1
  shift
  rm -rf "$model_dir"
  mkdir -p "$model_dir"
  model_dir=$(cd "$model_dir" && pwd)
  log=$model_dir/build.log
  libs=$(python3 -c 'import cocotb_tools.config as c; print(c.libs_dir)')
  harness=$(python3 -c 'import cocotb_tools.config as c; print(c.share_dir)')/lib/verilator/verilator.cpp
  printf '`verilator_config\npublic_flat_rw -module "%s" -var "*"\n' "$top" > "$model_dir/ports.vlt"

  echo "poppy verilate: $top in $model_dir"
  start=$(date +%s.%N)
  /usr/bin/time -f 'peak_kb=%M' -o "$model_dir/time.txt" \
    poppy verilate -cc --exe --build --vpi --top-module "$top" --prefix Vtop -o "$top" -Mdir "$model_dir" \
    -LDFLAGS "-Wl,-rpath,$libs -L$libs -lcocotbvpi_verilator" \
    "$@" "$harness" "$model_dir/ports.vlt" > "$log" 2>&1
  status=$?
  seconds=$(elapsed "$start")
  peak=$(sed -n 's/^peak_kb=//p' "$model_dir/time.txt")
  if [ $status -ne 0 ] || [ ! -x "$model_dir/$top" ]; then
    echo "poppy verilate: build failed (exit $status), the end of $log:"
    tail -20 "$log" | sed 's/^/  /'
    status=1
  fi
  echo "poppy verilate: exit $status after $seconds s, peak memory ${peak:-unknown} kB"
  printf 'exit_code=%s\nseconds=%s\npeak_kb=%s\nlog=%s\n' "$status" "$seconds" "${peak:-unknown}" "$log" \
    > "$model_dir/build.txt"
  exit "$status"
fi

if [ "$mode" != run ]; then
  echo "cocotb_compiled.sh: unknown mode $mode"
  exit 2
fi

# Set up cocotb
run_dir=$1
top=$2
module=$3
testcases=$4
pypath=$5
shift 5
model=$(realpath -m "$model_dir/$top")
mkdir -p "$run_dir"
run_dir=$(cd "$run_dir" && pwd)
log=$run_dir/sim.log
rm -f "$run_dir/results.xml" "$run_dir/run.txt"
export COCOTB_TEST_MODULES=$module
export COCOTB_TOPLEVEL=$top
export COCOTB_RESULTS_FILE=$run_dir/results.xml
if [ -n "$testcases" ]; then
  export COCOTB_TEST_FILTER="^${module}\\.(${testcases//,/|})\$"
fi
export PYGPI_PYTHON_BIN=$(command -v python3)
export GPI_USERS="$(cocotb-config --libpython);$(python3 -m cocotb_tools.config --pygpi-entry-point)"
export PYTHONPATH=$pypath${PYTHONPATH:+:$PYTHONPATH}

# Run the model
echo "compiled model: $module ${testcases:-(all tests)} in $run_dir"
start=$(date +%s.%N)
if [ -x "$model" ]; then
  (cd "$run_dir" && /usr/bin/time -f 'peak_kb=%M' -o "$run_dir/time.txt" "$model" "$@") > "$log" 2>&1
  status=$?
else
  echo "compiled model: no model $model" | tee "$log"
  status=1
fi
seconds=$(elapsed "$start")
errors=$(grep -c -E '^ *[0-9.]+[a-z]*s ERROR|^%Error' "$log")
if [ "$errors" -gt 0 ]; then
  echo "compiled model: $errors error reports in $log, the first ones:"
  grep -E '^ *[0-9.]+[a-z]*s ERROR|^%Error' "$log" | head -6 | cut -c1-240 | sed 's/^/  /'
fi
if [ ! -s "$run_dir/results.xml" ]; then
  echo "compiled model: no results file, the end of $log:"
  tail -15 "$log" | sed 's/^/  /'
fi
peak=$(sed -n 's/^peak_kb=//p' "$run_dir/time.txt" 2>/dev/null)
echo "compiled model: exit $status after $seconds s, peak memory ${peak:-unknown} kB"

printf 'module=%s\ntestcases=%s\nexit_code=%s\nseconds=%s\npeak_kb=%s\nerror_reports=%s\nlog=%s\n' \
  "$module" "$testcases" "$status" "$seconds" "${peak:-unknown}" "$errors" "$log" > "$run_dir/run.txt"
exit "$status"
