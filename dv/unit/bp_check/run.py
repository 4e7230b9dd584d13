#!/usr/bin/env python3
"""Build and run the BP table commit check unit tests on Verilator."""

import argparse
import os
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
RTL_DIR = Path(os.environ.get("BOL_RTL_DIR", ROOT / "rtl"))
SVA_DIR = ROOT / "dv" / "sva"
TOPLEVEL = "bol_bp_check"

# Name: (MAX_QUBITS, MAX_GENS, random trials, tests or None for all). The
# sizes give 16, 32 and 64 checks per processor. floor runs the check limit
# test alone at the smallest limit, 8, where the other tests' fixed schedules
# start too many checks.
CONFIGS = {
    "small": (256, 256, 20, None),
    "mid": (384, 384, 20, None),
    "full": (2048, 1024, 6, None),
    "floor": (256, 64, 0, ["test_check_limit"]),
}

# Build jobs and extra Verilator flags (coverage) from dv/run_tests.py
BUILD_JOBS = int(os.environ.get("BOL_BUILD_JOBS", len(os.sched_getaffinity(0))))
EXTRA_FLAGS = os.environ.get("BOL_VERILATOR_FLAGS", "").split()
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS


def count_results(results_xml):
    tree = ElementTree.parse(results_xml)
    cases = list(tree.iter("testcase"))
    failed = [case.get("name") for case in cases
              if case.find("failure") is not None or case.find("error") is not None]
    return len(cases) - len(failed), len(failed)


def run(name, seed, testcase=None):
    max_qubits, max_gens, trials, tests = CONFIGS[name]
    if testcase is None:
        testcase = tests
    build_dir = Path(os.environ.get("BUILD_DIR", ROOT / "build")) / f"bp_check_{name}"
    if str(HERE) not in sys.path:
        sys.path.insert(0, str(HERE))
    print(f"bp_check [{name}]: building MAX_QUBITS={max_qubits} MAX_GENS={max_gens} in {build_dir}", flush=True)
    runner = get_runner("verilator")
    runner.build(
        sources=[RTL_DIR / "bol_bp_check.v", SVA_DIR / "bol_bp_check_chk.sv"],
        includes=[RTL_DIR],
        hdl_toplevel=TOPLEVEL,
        parameters={"MAX_QUBITS": max_qubits, "MAX_GENS": max_gens},
        build_args=EXTRA_FLAGS + ["--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--x-assign", "unique",
                    "--x-initial", "unique", "-O2"],
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
    )
    print(f"bp_check [{name}]: running tests with seed {seed}", flush=True)
    results_xml = build_dir / "results.xml"
    if results_xml.exists():
        results_xml.unlink()
    runner.test(
        test_module="test_bp_check",
        hdl_toplevel=TOPLEVEL,
        build_dir=build_dir,
        test_dir=build_dir,
        seed=seed,
        testcase=testcase,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        extra_env={
            "BP_CHECK_MAX_QUBITS": str(max_qubits),
            "BP_CHECK_MAX_GENS": str(max_gens),
            "BP_CHECK_TRIALS": str(trials),
            "PYTHONDONTWRITEBYTECODE": "1",
        },
        results_xml=str(results_xml),
    )
    if not results_xml.exists():
        print(f"bp_check [{name}]: no results file, counted as failed", flush=True)
        return 0, 1
    return count_results(results_xml)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("configs", nargs="*", help=f"configurations to run (default: all of {', '.join(CONFIGS)})")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--test", action="append", help="run only this test (repeatable)")
    args = parser.parse_args()
    passed = failed = 0
    for name in args.configs or list(CONFIGS):
        config_passed, config_failed = run(name, args.seed, args.test)
        print(f"bp_check [{name}]: {config_passed} passed, {config_failed} failed", flush=True)
        passed += config_passed
        failed += config_failed
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
