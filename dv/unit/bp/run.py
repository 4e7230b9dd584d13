#!/usr/bin/env python3
"""Build and run the BP pre-decoder unit tests on Verilator with assertions on."""

import os
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
RTL_DIR = ROOT / "rtl"
SVA_DIR = ROOT / "dv" / "sva"
DV_DIR = ROOT / "dv"

# The runner hands its own search path to the simulator's Python
for path in (str(HERE), str(DV_DIR)):
    if path not in sys.path:
        sys.path.append(path)

# Small tables (4 and 2 rows per bank) and the full size, all with the class
# fetch, and the small tables without it
CONFIGS = {
    "small": {"MAX_QUBITS": 512, "MAX_GENS": 256, "HAS_SOFT": 1},
    "rows2": {"MAX_QUBITS": 256, "MAX_GENS": 256, "HAS_SOFT": 1},
    "full": {"MAX_QUBITS": 2048, "MAX_GENS": 1024, "HAS_SOFT": 1},
    "hard": {"MAX_QUBITS": 512, "MAX_GENS": 256, "HAS_SOFT": 0},
}

# CI runs the small build; rows2 and the full size run when named
DEFAULT_CONFIGS = ["small"]
EXPECTED_TESTS = (HERE / "test_bp_unit.py").read_text().count("@cocotb.test()")

# Build jobs and extra Verilator flags (coverage) from dv/run_tests.py
BUILD_JOBS = int(os.environ.get("BOL_BUILD_JOBS", len(os.sched_getaffinity(0))))
EXTRA_FLAGS = os.environ.get("BOL_VERILATOR_FLAGS", "").split()
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS


def count_results(results_xml):
    tree = ElementTree.parse(results_xml)
    cases = list(tree.iter("testcase"))
    failed = [case.get("name") for case in cases if case.find("failure") is not None or case.find("error") is not None]
    return len(cases), failed


def memory_models():
    listing = RTL_DIR / "bol_sim.f"
    if not listing.exists():
        return []
    names = [line.split("//")[0].strip() for line in listing.read_text().splitlines()]
    return [RTL_DIR / name for name in names if name and not name.startswith(("+", "-"))]


def sources():
    # The BP unit's own files, whatever their split, and the RAM wrapper
    if not (RTL_DIR / "bol_bp.v").exists():
        raise SystemExit("bp: rtl/bol_bp.v is missing, nothing to test")
    units = sorted(RTL_DIR.glob("bol_bp*.v")) + [RTL_DIR / "bol_ram_sp.v"]
    checkers = sorted(SVA_DIR.glob("bol_bp*_chk.sv"))
    if not checkers:
        print("bp: no bound checker for the BP unit found, running without one", flush=True)
    for path in units + checkers:
        print(f"bp: source {path.relative_to(ROOT)}", flush=True)
    return units + memory_models() + checkers


def main():
    build_root = Path(os.environ.get("BUILD_DIR", str(ROOT / "build"))) / "bp_unit"
    selected = sys.argv[1:] or DEFAULT_CONFIGS
    unknown = [name for name in selected if name not in CONFIGS]
    if unknown:
        raise SystemExit(f"bp: unknown configuration {', '.join(unknown)}, known: {', '.join(CONFIGS)}")
    testcase = os.environ.get("BP_TESTCASE")
    total = 0
    failures = []
    for name in selected:
        parameters = CONFIGS[name]
        build_dir = build_root / name
        print(f"bp [{name}]: building {parameters} in {build_dir}", flush=True)
        runner = get_runner("verilator")
        runner.build(
            sources=sources(),
            includes=[RTL_DIR],
            hdl_toplevel="bol_bp",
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
        print(f"bp [{name}]: running tests", flush=True)
        results_xml = build_dir / "results.xml"
        if results_xml.exists():
            results_xml.unlink()
        runner.test(
            test_module="test_bp_unit",
            hdl_toplevel="bol_bp",
            build_dir=build_dir,
            test_dir=build_dir,
            testcase=testcase.split(",") if testcase else None,
            seed=1,
            results_xml=str(results_xml),
            plusargs=["+verilator+rand+reset+2", "+verilator+seed+7"],
            extra_env={
                "PYTHONDONTWRITEBYTECODE": "1",
                "BP_MAX_QUBITS": str(parameters["MAX_QUBITS"]),
                "BP_MAX_GENS": str(parameters["MAX_GENS"]),
                "BP_HAS_SOFT": str(parameters["HAS_SOFT"]),
            },
        )
        if not results_xml.exists():
            print(f"bp [{name}]: no results file, counted as failed", flush=True)
            failures.append(f"{name}: no results")
            continue
        cases, failed = count_results(results_xml)
        total += cases
        print(f"bp [{name}]: {cases - len(failed)} of {cases} tests passed", flush=True)
        failures.extend(f"{name}: {case}" for case in failed)
        expected = len(testcase.split(",")) if testcase else EXPECTED_TESTS
        if cases < expected:
            failures.append(f"{name}: only {cases} of {expected} tests reported")
    print(f"bp: {total - len(failures)} passed, {len(failures)} failed", flush=True)
    for failure in failures:
        print(f"bp: FAILED {failure}", flush=True)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
