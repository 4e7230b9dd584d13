#!/usr/bin/env python3
"""Build and run the host register unit tests on Verilator."""

import os
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
RTL_DIR = Path(os.environ.get("BOL_RTL_DIR", HERE.parents[2] / "rtl"))
SVA_DIR = HERE.parents[1] / "sva"
TOPLEVEL = "bol_host_regs"
HOST_REGS_FILES = ("bol_host_regs_access", "bol_host_regs_file", "bol_host_regs_control", "bol_host_regs_events",
                   "bol_host_regs")

# Full size without the optional units (the lean build), a layout-sized
# build with them, full size with BP and readout but without soft
# reliabilities, and the layout size without the window logic
CONFIGS = {
    "full": {"MAX_QUBITS": 2048, "MAX_GENS": 1024, "NUM_ENGINES": 4, "HAS_BP": 0, "HAS_READOUT": 0,
             "MAX_LOGICALS": 256, "HAS_WINDOW": 1, "HAS_SOFT": 0},
    "small": {"MAX_QUBITS": 400, "MAX_GENS": 192, "NUM_ENGINES": 2, "HAS_BP": 1, "HAS_READOUT": 1,
              "MAX_LOGICALS": 64, "HAS_WINDOW": 1, "HAS_SOFT": 1},
    "readout": {"MAX_QUBITS": 2048, "MAX_GENS": 1024, "NUM_ENGINES": 4, "HAS_BP": 1, "HAS_READOUT": 1,
                "MAX_LOGICALS": 256, "HAS_WINDOW": 1, "HAS_SOFT": 0},
    "nowindow": {"MAX_QUBITS": 400, "MAX_GENS": 192, "NUM_ENGINES": 2, "HAS_BP": 1, "HAS_READOUT": 1,
                 "MAX_LOGICALS": 64, "HAS_WINDOW": 0, "HAS_SOFT": 1},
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
        build_dir = build_root / f"host_regs_{name}"
        print(f"host_regs [{name}]: building {parameters} in {build_dir}", flush=True)
        runner = get_runner("verilator")
        runner.build(
            sources=[RTL_DIR / f"{name}.v" for name in HOST_REGS_FILES] + [SVA_DIR / "bol_host_regs_chk.sv"],
            includes=[RTL_DIR],
            hdl_toplevel=TOPLEVEL,
            parameters=parameters,
            build_dir=build_dir,
            build_args=EXTRA_FLAGS + ["--assert"],
        )
        print(f"host_regs [{name}]: running tests", flush=True)
        environment = {
            "PYTHONPATH": str(HERE),
            "PYTHONDONTWRITEBYTECODE": "1",
        }
        environment.update({f"HOST_REGS_{key}": str(value) for key, value in parameters.items()})
        results_xml = runner.test(
            test_module="test_host_regs",
            hdl_toplevel=TOPLEVEL,
            build_dir=build_dir,
            test_dir=build_dir,
            seed=1,
            extra_env=environment,
        )
        if not Path(results_xml).exists():
            print(f"host_regs [{name}]: no results file, counted as failed", flush=True)
            failures.append(f"{name}: no results")
            continue
        cases, failed = count_results(results_xml)
        total += cases
        print(f"host_regs [{name}]: {cases - len(failed)} of {cases} tests passed", flush=True)
        failures.extend(f"{name}: {case}" for case in failed)
        if cases == 0:
            failures.append(f"{name}: no tests ran")
    print(f"host_regs: {total - len(failures)} of {total} passed", flush=True)
    for failure in failures:
        print(f"host_regs: FAILED {failure}", flush=True)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
