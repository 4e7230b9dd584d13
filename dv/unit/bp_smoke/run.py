#!/usr/bin/env python3
"""Build and run the BP smoke tests."""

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
    build_dir = Path(os.environ.get("BUILD_DIR", ROOT / "build")) / "bp_smoke"
    sources = [RTL / name for name in (RTL / "bol_bp.f").read_text().split() if name.endswith(".v")]
    sources += [RTL / "bol_ram_sp.v"] + sorted((RTL / "sim").glob("*.v"))
    sources += [ROOT / "dv" / "sva" / "bol_bp_chk.sv"]
    # The commit-time table checker is another unit; until it is in the list,
    # take it from rtl/ or from BP_CHECK_SOURCE
    if not any(source.name == "bol_bp_check.v" for source in sources):
        extra = os.environ.get("BP_CHECK_SOURCE", str(RTL / "bol_bp_check.v"))
        if not Path(extra).exists():
            print(f"[bp_smoke] FAIL: no table checker at {extra}", flush=True)
            sys.exit(1)
        sources.append(Path(extra))
    runner = get_runner("verilator")
    print(f"[bp_smoke] building in {build_dir}", flush=True)
    runner.build(
        sources=sources,
        includes=[RTL],
        hdl_toplevel="bol_bp",
        parameters={"MAX_QUBITS": 512, "MAX_GENS": 256},
        build_args=EXTRA_FLAGS + ["--assert", "-Wno-fatal", "--public-flat-rw", "--x-assign", "unique",
                    "--x-initial", "unique"],
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
        always=True,
    )
    print("[bp_smoke] running", flush=True)
    results = runner.test(
        test_module="test_bp_smoke",
        hdl_toplevel="bol_bp",
        build_dir=build_dir,
        test_dir=build_dir,
        seed=1,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+7"],
        results_xml=str(build_dir / "results.xml"),
    )
    tests, failed = get_results(Path(results))
    if failed or tests < TESTS:
        print(f"[bp_smoke] FAIL: {failed} of {tests} tests failed, {TESTS} expected", flush=True)
        sys.exit(1)
    print(f"[bp_smoke] all {tests} tests passed", flush=True)


if __name__ == "__main__":
    main()
