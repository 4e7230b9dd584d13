#!/usr/bin/env python3
"""Build and run the lane and tracker tests on Verilator with assertions on."""

import os
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
RTL_DIR = HERE.parents[2] / "rtl"
SVA_DIR = HERE.parents[1] / "sva"
UNITS = [
    "bol_ram_sp",
    "bol_code_tables",
    "bol_tracker",
    "bol_hash_set",
    "bol_collector_walk",
    "bol_collector_dispatch",
    "bol_collector",
    "bol_score_engine",
    "bol_selector",
    "bol_commit",
    "bol_term_ctrl",
    "bol_lane",
]

CHECKERS = [
    "bol_lane_chk",
    "bol_code_tables_chk",
    "bol_collector_chk",
    "bol_selector_chk",
    "bol_selector_formal_chk",
    "bol_score_engine_chk",
    "bol_commit_chk",
    "bol_tracker_chk",
]

# Lane with small tables and each engine count, tracker small and full size,
# the tracker of a build without the window, and the class store with a
# partial last beat
CONFIGS = {
    "engines2": ("bol_lane", "test_lane", {"MAX_QUBITS": 64, "MAX_GENS": 32, "NUM_ENGINES": 2}),
    "engines4": ("bol_lane", "test_lane", {"MAX_QUBITS": 64, "MAX_GENS": 32, "NUM_ENGINES": 4}),
    "engines1": ("bol_lane", "test_lane", {"MAX_QUBITS": 64, "MAX_GENS": 32, "NUM_ENGINES": 1}),
    "tracker": ("bol_tracker", "test_tracker", {"MAX_QUBITS": 64, "MAX_GENS": 32}),
    "tracker_full": ("bol_tracker", "test_tracker", {"MAX_QUBITS": 2048, "MAX_GENS": 1024}),
    "tracker_single": ("bol_tracker", "test_tracker", {"MAX_QUBITS": 64, "MAX_GENS": 32, "HAS_WINDOW": 0}),
    "full": ("bol_lane", "test_lane", {"MAX_QUBITS": 2048, "MAX_GENS": 1024, "NUM_ENGINES": 4}),
    "class_store": ("bol_class_store", "test_class_store", {"MAX_GENS": 40}),
}

# The shipped builds use two and four engines. The single-engine lane and the
# full-size lane run only when named, because each build takes minutes.
DEFAULT_CONFIGS = ["engines2", "engines4", "tracker", "tracker_full", "class_store"]

# Build jobs and extra Verilator flags (coverage) from dv/run_tests.py
BUILD_JOBS = int(os.environ.get("BOL_BUILD_JOBS", len(os.sched_getaffinity(0))))
EXTRA_FLAGS = os.environ.get("BOL_VERILATOR_FLAGS", "").split()
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS


def count_results(results_xml):
    tree = ElementTree.parse(results_xml)
    cases = list(tree.iter("testcase"))
    failed = [case.get("name") for case in cases if case.find("failure") is not None or case.find("error") is not None]
    return len(cases), failed


def sources(toplevel):
    if toplevel in ("bol_tracker", "bol_class_store"):
        return [RTL_DIR / f"{toplevel}.v", SVA_DIR / f"{toplevel}_chk.sv"]
    missing = [unit for unit in UNITS if not (RTL_DIR / f"{unit}.v").exists()]
    if missing:
        raise SystemExit(f"lane: missing RTL {', '.join(missing)}")
    checkers = [SVA_DIR / f"{name}.sv" for name in CHECKERS if (SVA_DIR / f"{name}.sv").exists()]
    absent = [name for name in CHECKERS if not (SVA_DIR / f"{name}.sv").exists()]
    for name in absent:
        print(f"lane: checker {name} not found, running without it", flush=True)
    return [RTL_DIR / f"{unit}.v" for unit in UNITS] + memory_models() + checkers


def memory_models():
    """Simulation models of the RAM macros that the wrapper may pick."""
    listing = RTL_DIR / "bol_sim.f"
    if not listing.exists():
        return []
    names = [line.split("//")[0].strip() for line in listing.read_text().splitlines()]
    return [RTL_DIR / name for name in names if name and not name.startswith(("+", "-"))]


def main():
    build_root = Path(os.environ.get("BUILD_DIR", str(Path(__file__).resolve().parents[3] / "build" / "unit")))
    selected = sys.argv[1:] or DEFAULT_CONFIGS
    total = 0
    failures = []
    for name in selected:
        toplevel, test_module, parameters = CONFIGS[name]
        build_dir = build_root / f"lane_{name}"
        print(f"lane [{name}]: building {parameters} in {build_dir}", flush=True)
        runner = get_runner("verilator")
        runner.build(
            sources=sources(toplevel),
            includes=[RTL_DIR, SVA_DIR],
            hdl_toplevel=toplevel,
            parameters=parameters,
            build_dir=build_dir,
            build_args=EXTRA_FLAGS + [
                "-j",
                str(BUILD_JOBS),
                "--assert",
                "-Wno-fatal",
                "-Wno-lint",
                "-Wno-style",
                "--x-assign",
                "unique",
                "--x-initial",
                "unique",
            ],
        )
        print(f"lane [{name}]: running tests", flush=True)
        results_xml = runner.test(
            test_module=test_module,
            hdl_toplevel=toplevel,
            build_dir=build_dir,
            test_dir=build_dir,
            seed=1,
            plusargs=["+verilator+rand+reset+2", "+verilator+seed+7"],
            extra_env={
                "PYTHONPATH": str(HERE),
                "PYTHONDONTWRITEBYTECODE": "1",
                "LANE_MAX_GENS": str(parameters["MAX_GENS"]),
                "LANE_MAX_QUBITS": str(parameters.get("MAX_QUBITS", 0)),
                "CLASS_STORE_MAX_GENS": str(parameters["MAX_GENS"]),
                "LANE_HAS_WINDOW": str(parameters.get("HAS_WINDOW", 1)),
            },
        )
        if not Path(results_xml).exists():
            print(f"lane [{name}]: no results file, counted as failed", flush=True)
            failures.append(f"{name}: no results")
            continue
        cases, failed = count_results(results_xml)
        total += cases
        print(f"lane [{name}]: {cases - len(failed)} of {cases} tests passed", flush=True)
        failures.extend(f"{name}: {case}" for case in failed)
        if cases == 0:
            failures.append(f"{name}: no tests ran")
    print(f"lane: {total - len(failures)} passed, {len(failures)} failed", flush=True)
    for failure in failures:
        print(f"lane: FAILED {failure}", flush=True)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
