#!/usr/bin/env python3
"""Build and run the commit unit tests."""

import os
import sys
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
# BOL_RTL_DIR names another design folder, as the mutant runs use
RTL = Path(os.environ.get("BOL_RTL_DIR", ROOT / "rtl"))
TESTS = 4

# Build jobs and extra Verilator flags (coverage) from dv/run_tests.py
BUILD_JOBS = int(os.environ.get("BOL_BUILD_JOBS", len(os.sched_getaffinity(0))))
EXTRA_FLAGS = os.environ.get("BOL_VERILATOR_FLAGS", "").split()
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS


def main():
    build_dir = Path(os.environ.get("BUILD_DIR", str(Path(__file__).resolve().parents[3] / "build" / "unit"))) / "commit"
    runner = get_runner("verilator")
    print(f"[commit] building in {build_dir}", flush=True)
    runner.build(
        sources=[RTL / "bol_commit.v", ROOT / "dv" / "sva" / "bol_commit_chk.sv"],
        includes=[RTL, ROOT / "dv" / "sva"],
        hdl_toplevel="bol_commit",
        build_args=EXTRA_FLAGS + ["--assert", "-Wno-fatal", "--x-assign", "unique", "--x-initial", "unique"],
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
    )
    print("[commit] running", flush=True)
    results = runner.test(
        test_module="test_commit",
        hdl_toplevel="bol_commit",
        build_dir=build_dir,
        test_dir=build_dir,
        seed=1,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+7"],
        results_xml=str(build_dir / "results.xml"),
    )
    tests, failed = get_results(Path(results))
    if failed or tests < TESTS:
        print(f"[commit] FAIL: {failed} of {tests} tests failed, {TESTS} expected", flush=True)
        sys.exit(1)
    print(f"[commit] all {tests} tests passed", flush=True)


if __name__ == "__main__":
    main()
