#!/usr/bin/env python3
"""Build and run the table loader and code tables unit tests on Verilator."""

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
TOPLEVEL = "bol_loader_tb"

# Name: (MAX_QUBITS, MAX_GENS, NUM_ENGINES, random traffic rounds, HAS_BP,
# HAS_READOUT, MAX_LOGICALS)
CONFIGS = {
    "small4": (64, 32, 4, 3, 0, 0, 256),
    "small2": (64, 32, 2, 2, 0, 0, 256),
    "odd1": (48, 24, 1, 1, 0, 0, 256),
    "bp": (256, 64, 2, 2, 1, 1, 128),
    "full": (2048, 1024, 4, 1, 0, 0, 256),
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
    max_qubits, max_gens, engines, rounds, has_bp, has_readout, max_logicals = CONFIGS[name]
    build_root = Path(os.environ.get("BUILD_DIR", str(Path(__file__).resolve().parents[3] / "build" / "unit")))
    build_dir = build_root / f"loader_{name}"
    sources = [
        HERE / "bol_loader_tb.v",
        RTL_DIR / "bol_table_loader_burst.v",
        RTL_DIR / "bol_table_loader_assemble.v",
        RTL_DIR / "bol_table_loader_limits.v",
        RTL_DIR / "bol_table_loader_write.v",
        RTL_DIR / "bol_table_loader_commit.v",
        RTL_DIR / "bol_table_loader.v",
        RTL_DIR / "bol_ext_word_check.v",
        RTL_DIR / "bol_code_tables.v",
        RTL_DIR / "bol_ram_sp.v",
        *[RTL_DIR / name for name in (RTL_DIR / "bol_sim.f").read_text().split()],
        SVA_DIR / "bol_table_loader_chk.sv",
        HERE / "loader_binds.sv",
        SVA_DIR / "bol_code_tables_chk.sv",
    ]

    # The runner hands sys.path to the simulator as PYTHONPATH
    if str(HERE) not in sys.path:
        sys.path.insert(0, str(HERE))

    print(f"loader [{name}]: building MAX_QUBITS={max_qubits} MAX_GENS={max_gens} "
          f"NUM_ENGINES={engines} HAS_BP={has_bp} HAS_READOUT={has_readout} MAX_LOGICALS={max_logicals} "
          f"in {build_dir}", flush=True)
    runner = get_runner("verilator")
    runner.build(
        sources=sources,
        includes=[RTL_DIR],
        hdl_toplevel=TOPLEVEL,
        parameters={"MAX_QUBITS": max_qubits, "MAX_GENS": max_gens, "NUM_ENGINES": engines, "HAS_BP": has_bp,
                    "HAS_READOUT": has_readout, "MAX_LOGICALS": max_logicals},
        build_args=EXTRA_FLAGS + ["--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--x-assign", "unique",
                    "--x-initial", "unique", "-O2"],
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
    )
    print(f"loader [{name}]: running tests with seed {seed}", flush=True)
    results_xml = build_dir / "results.xml"
    if results_xml.exists():
        results_xml.unlink()
    runner.test(
        test_module="test_loader",
        hdl_toplevel=TOPLEVEL,
        build_dir=build_dir,
        test_dir=build_dir,
        seed=seed,
        testcase=testcase,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        extra_env={
            "LOADER_MAX_QUBITS": str(max_qubits),
            "LOADER_MAX_GENS": str(max_gens),
            "LOADER_ENGINES": str(engines),
            "LOADER_RANDOM_ROUNDS": str(rounds),
            "LOADER_HAS_BP": str(has_bp),
            "LOADER_HAS_READOUT": str(has_readout),
            "LOADER_MAX_LOGICALS": str(max_logicals),
            "PYTHONDONTWRITEBYTECODE": "1",
        },
        results_xml=str(results_xml),
    )
    if not results_xml.exists():
        print(f"loader [{name}]: no results file, counted as failed", flush=True)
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
        print(f"loader [{name}]: {config_passed} passed, {config_failed} failed", flush=True)
        passed += config_passed
        failed += config_failed
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
