#!/usr/bin/env python3
"""Build and run the selector tests on every supported size."""

import argparse
import os
import sys
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
# BOL_RTL_DIR names another design folder, as the mutant runs use
RTL = Path(os.environ.get("BOL_RTL_DIR", ROOT / "rtl"))

CONFIGS = [(gens, engines) for gens in (64, 1024) for engines in (1, 2, 4)]

# Build jobs and extra Verilator flags (coverage) from dv/run_tests.py
BUILD_JOBS = int(os.environ.get("BOL_BUILD_JOBS", len(os.sched_getaffinity(0))))
EXTRA_FLAGS = os.environ.get("BOL_VERILATOR_FLAGS", "").split()
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument(
        "--config",
        action="append",
        help="run only GENSxENGINES, for example 64x2 (repeatable)",
    )
    parser.add_argument("--test", action="append", help="run only this test (repeatable)")
    args = parser.parse_args()

    configs = CONFIGS
    if args.config:
        wanted = {tuple(int(x) for x in c.split("x")) for c in args.config}
        configs = [c for c in CONFIGS if c in wanted]
        if not configs:
            parser.error("no such configuration")

    build_root = Path(os.environ.get("BUILD_DIR", str(Path(__file__).resolve().parents[3] / "build" / "unit"))) / "selector"
    runner = get_runner("verilator")
    total_tests = 0
    failures = []
    for gens, engines in configs:
        name = f"{gens}x{engines}"
        build_dir = build_root / name
        print(f"[selector] building MAX_GENS={gens} NUM_ENGINES={engines} in {build_dir}", flush=True)
        runner.build(
            sources=[RTL / "bol_selector.v", ROOT / "dv" / "sva" / "bol_selector_chk.sv",
                     ROOT / "dv" / "sva" / "bol_selector_formal_chk.sv"],
            includes=[RTL],
            hdl_toplevel="bol_selector",
            parameters={"MAX_GENS": gens, "NUM_ENGINES": engines},
            build_args=EXTRA_FLAGS + ["--assert", "-Wno-fatal", "--x-assign", "unique", "--x-initial", "unique"],
            build_dir=build_dir,
            timescale=("1ns", "1ps"),
        )
        print(f"[selector] running {name}", flush=True)
        results = runner.test(
            test_module="test_selector",
            hdl_toplevel="bol_selector",
            build_dir=build_dir,
            test_dir=build_dir,
            testcase=args.test,
            seed=1,
            plusargs=["+verilator+rand+reset+2", "+verilator+seed+7"],
            extra_env={"MAX_GENS": str(gens), "NUM_ENGINES": str(engines)},
            results_xml=str(build_dir / "results.xml"),
        )
        tests, failed = get_results(Path(results))
        total_tests += tests
        expected = len(args.test) if args.test else 5
        if tests < expected:
            failures.append(f"{name}: only {tests} of {expected} tests ran")
        if failed:
            failures.append(f"{name}: {failed} of {tests} tests failed")
        print(f"[selector] {name}: {tests - failed} of {tests} tests passed", flush=True)

    if failures:
        for line in failures:
            print(f"[selector] FAIL {line}", flush=True)
        sys.exit(1)
    print(f"[selector] all {total_tests} tests passed on {len(configs)} configurations", flush=True)


if __name__ == "__main__":
    main()
