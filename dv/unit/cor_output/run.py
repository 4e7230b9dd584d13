# Correction output unit test runner

import os
import sys
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
# BOL_RTL_DIR names another design folder, as the mutant runs use
RTL = Path(os.environ.get("BOL_RTL_DIR", ROOT / "rtl"))
SVA = ROOT / "dv" / "sva"
TESTS = [
    "random_traffic",
    "reset_in_traffic",
    "full_throughput",
    "status_waits_for_other_lane",
    "readout_traffic",
    "readout_order",
]

# Build jobs and extra Verilator flags (coverage) from dv/run_tests.py
BUILD_JOBS = int(os.environ.get("BOL_BUILD_JOBS", len(os.sched_getaffinity(0))))
EXTRA_FLAGS = os.environ.get("BOL_VERILATOR_FLAGS", "").split()
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS


def run_cor_output():
    build_dir = Path(os.environ.get("BUILD_DIR", str(Path(__file__).resolve().parents[3] / "build" / "unit"))) / "cor_output"
    sys.path.insert(0, str(HERE))
    runner = get_runner("verilator")

    print(f"cor_output: building in {build_dir}", flush=True)
    runner.build(
        sources=[
            RTL / "bol_fifo.v",
            RTL / "bol_cor_output.v",
            SVA / "bol_axis_chk.sv",
            SVA / "bol_fifo_chk.sv",
            SVA / "bol_cor_output_chk.sv",
            HERE / "cor_output_binds.sv",
        ],
        includes=[RTL],
        hdl_toplevel="bol_cor_output",
        parameters={"HAS_READOUT": 1},
        build_args=EXTRA_FLAGS + ["--assert"],
        build_dir=build_dir,
        always=True,
    )

    print("cor_output: running", ", ".join(TESTS), flush=True)
    results = runner.test(
        test_module="cor_output_tests",
        hdl_toplevel="bol_cor_output",
        build_dir=build_dir,
        test_dir=build_dir,
        seed=1,
    )
    total, failed = get_results(Path(results))
    print(f"cor_output: {total - failed} passed, {failed} failed", flush=True)
    assert total == len(TESTS), f"{total} of {len(TESTS)} tests ran"
    assert failed == 0, f"{failed} tests failed"


if __name__ == "__main__":
    run_cor_output()
