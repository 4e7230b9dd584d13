#!/usr/bin/env python3
"""Build and run the syndrome ingest unit tests on Verilator."""

import os
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
RTL_DIR = Path(os.environ.get("BOL_RTL_DIR", HERE.parents[2] / "rtl"))
SVA_DIR = HERE.parents[1] / "sva"
TOPLEVEL = "bol_syn_ingest"

# Full size with and without readout and soft reliabilities, and a readout
# build whose last syndrome word is partial, with and without soft
CONFIGS = {
    "full": {"MAX_QUBITS": 2048, "MAX_GENS": 1024, "HAS_READOUT": 1, "HAS_SOFT": 1},
    "lean": {"MAX_QUBITS": 2048, "MAX_GENS": 1024, "HAS_READOUT": 0, "HAS_SOFT": 0},
    "small": {"MAX_QUBITS": 256, "MAX_GENS": 100, "HAS_READOUT": 1, "HAS_SOFT": 1},
    "nosoft": {"MAX_QUBITS": 256, "MAX_GENS": 100, "HAS_READOUT": 1, "HAS_SOFT": 0},
}

# Build jobs and extra Verilator flags (coverage) from dv/run_tests.py
BUILD_JOBS = int(os.environ.get("BOL_BUILD_JOBS", len(os.sched_getaffinity(0))))
EXTRA_FLAGS = os.environ.get("BOL_VERILATOR_FLAGS", "").split()
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS


def count_results(results_xml):
    tree = ElementTree.parse(results_xml)
    cases = list(tree.iter("testcase"))
    failed = [case.get("name") for case in cases if case.find("failure") is not None or case.find("error") is not None]
    return len(cases), failed


def main():
    build_root = Path(os.environ.get("BUILD_DIR", str(Path(__file__).resolve().parents[3] / "build" / "unit")))
    selected = sys.argv[1:] or list(CONFIGS)
    total = 0
    failures = []
    for name in selected:
        parameters = CONFIGS[name]
        build_dir = build_root / f"ingest_{name}"
        print(f"ingest [{name}]: building {parameters} in {build_dir}", flush=True)
        runner = get_runner("verilator")
        runner.build(
            sources=[RTL_DIR / "bol_syn_ingest.v", SVA_DIR / "bol_syn_ingest_chk.sv"],
            includes=[RTL_DIR],
            hdl_toplevel=TOPLEVEL,
            parameters=parameters,
            build_dir=build_dir,
            build_args=EXTRA_FLAGS + ["--assert"],
        )
        print(f"ingest [{name}]: running tests", flush=True)
        results_xml = runner.test(
            test_module="test_syn_ingest",
            hdl_toplevel=TOPLEVEL,
            build_dir=build_dir,
            test_dir=build_dir,
            seed=1,
            extra_env={
                "PYTHONPATH": str(HERE),
                "PYTHONDONTWRITEBYTECODE": "1",
                "INGEST_MAX_GENS": str(parameters["MAX_GENS"]),
                "INGEST_MAX_QUBITS": str(parameters["MAX_QUBITS"]),
                "INGEST_HAS_READOUT": str(parameters["HAS_READOUT"]),
                "INGEST_HAS_SOFT": str(parameters["HAS_SOFT"]),
            },
        )
        if not Path(results_xml).exists():
            print(f"ingest [{name}]: no results file, counted as failed", flush=True)
            failures.append(f"{name}: no results")
            continue
        cases, failed = count_results(results_xml)
        total += cases
        print(f"ingest [{name}]: {cases - len(failed)} of {cases} tests passed", flush=True)
        failures.extend(f"{name}: {case}" for case in failed)
        if cases == 0:
            failures.append(f"{name}: no tests ran")
    print(f"ingest: {total - len(failures)} of {total} passed", flush=True)
    for failure in failures:
        print(f"ingest: FAILED {failure}", flush=True)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
