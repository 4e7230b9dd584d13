#!/usr/bin/env python3
"""Build and run the readout decoder unit tests on Verilator with assertions on."""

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
TOPLEVEL = "bol_readout_tb"
UNITS = ["bol_ram_sp", "bol_fifo", "bol_code_tables", "bol_readout_lane", "bol_readout"]
CHECKERS = ["bol_readout_chk", "bol_fifo_chk", "bol_code_tables_chk"]

# Name: MAX_QUBITS, MAX_GENS, MAX_LOGICALS
# The small build reaches every operator count of the tests, the layout build
# is the shipped one with 64 operators, and the full size runs when named.
CONFIGS = {
    "small": (128, 64, 256),
    "layout": (512, 256, 64),
    "full": (2048, 1024, 256),
}
DEFAULT_CONFIGS = ["small", "layout"]
TESTS = 7

# Build jobs and extra Verilator flags (coverage) from dv/run_tests.py
BUILD_JOBS = int(os.environ.get("BOL_BUILD_JOBS", len(os.sched_getaffinity(0))))
EXTRA_FLAGS = os.environ.get("BOL_VERILATOR_FLAGS", "").split()
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS


def count_results(results_xml):
    tree = ElementTree.parse(results_xml)
    cases = list(tree.iter("testcase"))
    failed = [case.get("name") for case in cases
              if case.find("failure") is not None or case.find("error") is not None]
    return len(cases), failed


def memory_models():
    names = [line.split("//")[0].strip() for line in (RTL_DIR / "bol_sim.f").read_text().splitlines()]
    return [RTL_DIR / name for name in names if name and not name.startswith(("+", "-"))]


def run(name, seed):
    max_qubits, max_gens, max_logicals = CONFIGS[name]
    build_dir = Path(os.environ.get("BUILD_DIR", ROOT / "build")) / f"readout_{name}"
    sources = [HERE / "bol_readout_tb.v"] + [RTL_DIR / f"{unit}.v" for unit in UNITS]
    sources += memory_models() + [SVA_DIR / f"{checker}.sv" for checker in CHECKERS]
    missing = [str(path) for path in sources if not path.exists()]
    if missing:
        print(f"readout [{name}]: missing {', '.join(missing)}", flush=True)
        return 0, [f"{name}: missing sources"]
    parameters = {"MAX_QUBITS": max_qubits, "MAX_GENS": max_gens, "MAX_LOGICALS": max_logicals}
    print(f"readout [{name}]: building {parameters} in {build_dir}", flush=True)
    runner = get_runner("verilator")
    runner.build(
        sources=sources,
        includes=[RTL_DIR],
        hdl_toplevel=TOPLEVEL,
        parameters=parameters,
        build_dir=build_dir,
        build_args=EXTRA_FLAGS + ["--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--x-assign", "unique",
                    "--x-initial", "unique", "-O2"],
        timescale=("1ns", "1ps"),
    )
    results_xml = build_dir / "results.xml"
    if results_xml.exists():
        results_xml.unlink()
    print(f"readout [{name}]: running tests with seed {seed}", flush=True)
    # A failed assertion stops the simulator, and the runner reports that
    # as an error; the missing or short results file then counts as failed.
    try:
        run_tests(runner, build_dir, seed, results_xml, max_qubits, max_gens, max_logicals)
    except (RuntimeError, SystemExit) as problem:
        print(f"readout [{name}]: simulator stopped: {problem}", flush=True)
    if not results_xml.exists():
        print(f"readout [{name}]: no results file, counted as failed", flush=True)
        return 0, [f"{name}: no results"]
    cases, failed = count_results(results_xml)
    print(f"readout [{name}]: {cases - len(failed)} of {cases} tests passed", flush=True)
    problems = [f"{name}: {case}" for case in failed]
    if cases < TESTS:
        problems.append(f"{name}: {cases} of {TESTS} tests reported")
    return cases, problems


def run_tests(runner, build_dir, seed, results_xml, max_qubits, max_gens, max_logicals):
    runner.test(
        test_module="test_readout",
        hdl_toplevel=TOPLEVEL,
        build_dir=build_dir,
        test_dir=build_dir,
        seed=seed,
        results_xml=str(results_xml),
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        extra_env={
            "PYTHONPATH": str(HERE),
            "PYTHONDONTWRITEBYTECODE": "1",
            "READOUT_MAX_QUBITS": str(max_qubits),
            "READOUT_MAX_GENS": str(max_gens),
            "READOUT_MAX_LOGICALS": str(max_logicals),
            "READOUT_SEED": str(seed),
        },
    )


def main():
    selected = sys.argv[1:] or DEFAULT_CONFIGS
    unknown = [name for name in selected if name not in CONFIGS]
    if unknown:
        print(f"readout: unknown configuration {', '.join(unknown)}; known: {', '.join(CONFIGS)}")
        return 2
    seed = int(os.environ.get("READOUT_SEED", "20261220"))
    total = 0
    problems = []
    for name in selected:
        cases, failed = run(name, seed)
        total += cases
        problems += failed
    print(f"readout: {total - len(problems)} passed, {len(problems)} failed", flush=True)
    for problem in problems:
        print(f"readout: FAILED {problem}", flush=True)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
