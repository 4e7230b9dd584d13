#!/usr/bin/env python3
"""Build and run the collector tests on Verilator with assertions on."""

import argparse
import os
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
CHECKER = ROOT / "dv" / "sva" / "bol_collector_chk.sv"
SET_CHECKER = ROOT / "dv" / "sva" / "bol_hash_set_formal_chk.sv"

TESTS = [
    "test_walk_lengths",
    "test_first_epochs",
    "test_duplicates_across_checks",
    "test_out_of_range_entries",
    "test_hash_set_burst",
    "test_sweep_fallback_exactly_once",
    "test_abort_mid_walk",
    "test_abort_mid_sweep",
    "test_reset_mid_epoch",
    "test_random_epochs",
    "test_probe_same_generator_back_to_back",
    "test_bucket_fills_back_to_back",
    "test_set_fills_with_write_in_flight",
    "test_clear_with_probe_in_read_stage",
]

# These need more generators than the set holds, so MAX_GENS above 256
FILL_TESTS = {
    "test_hash_set_burst",
    "test_sweep_fallback_exactly_once",
    "test_abort_mid_sweep",
    "test_bucket_fills_back_to_back",
    "test_set_fills_with_write_in_flight",
}
SET_ENTRIES = 256

# MAX_GENS x NUM_ENGINES: a small size, one that just passes the set size, and full
CONFIGS = ["64x1", "64x2", "64x4", "300x2", "1024x1", "1024x2", "1024x4"]
DEFAULT_CONFIGS = ["64x1", "64x4", "300x2", "1024x2", "1024x4"]

# Build jobs and extra Verilator flags (coverage) from dv/run_tests.py
BUILD_JOBS = int(os.environ.get("BOL_BUILD_JOBS", len(os.sched_getaffinity(0))))
EXTRA_FLAGS = os.environ.get("BOL_VERILATOR_FLAGS", "").split()
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS


def count_results(results_xml):
    tree = ElementTree.parse(results_xml)
    cases = list(tree.iter("testcase"))
    failed = [
        case.get("name")
        for case in cases
        if case.find("failure") is not None or case.find("error") is not None or case.find("skipped") is not None
    ]
    return [case.get("name") for case in cases], failed


def design_sources(rtl_dir):
    # Every file of the lean list, so that any wrapper the collector uses is found
    listing = rtl_dir / "bol_lean.f"
    names = [line.split("//")[0].strip() for line in listing.read_text().splitlines()]
    return [rtl_dir / name for name in names if name and not name.startswith(("+", "-"))]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("configs", nargs="*", help=f"configurations to run, default {' '.join(DEFAULT_CONFIGS)}")
    parser.add_argument("--test", action="append", help="run only this test (repeatable)")
    parser.add_argument("--rtl", default=os.environ.get("BOL_RTL_DIR", str(ROOT / "rtl")),
                        help="design folder, default BOL_RTL_DIR or rtl/ of this tree")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--no-checker", action="store_true", help="leave out bol_collector_chk")
    parser.add_argument("--fill-only", action="store_true",
                        help=f"above {SET_ENTRIES} generators run only the tests that fill the set")
    args = parser.parse_args()

    selected = args.configs or DEFAULT_CONFIGS
    unknown = [name for name in selected if name not in CONFIGS]
    if unknown:
        parser.error(f"unknown configuration {', '.join(unknown)}, choose from {' '.join(CONFIGS)}")
    rtl_dir = Path(args.rtl).resolve()
    sources = design_sources(rtl_dir)
    if args.no_checker:
        print("collector: WARNING: bol_collector_chk left out", flush=True)
    else:
        sources += [CHECKER, SET_CHECKER]

    build_root = Path(os.environ.get("BUILD_DIR", str(ROOT / "build" / "unit"))) / "collector"
    failures = []
    passed = 0
    for name in selected:
        max_gens, engines = (int(part) for part in name.split("x"))
        tests = [test for test in TESTS if max_gens > SET_ENTRIES or test not in FILL_TESTS]
        if args.fill_only and max_gens > SET_ENTRIES:
            tests = [test for test in tests if test in FILL_TESTS]
        if args.test:
            tests = [test for test in tests if test in args.test]
            if not tests:
                print(f"collector [{name}]: none of the named tests runs on this configuration", flush=True)
                continue
        build_dir = build_root / name
        print(f"collector [{name}]: building MAX_GENS={max_gens} NUM_ENGINES={engines} from {rtl_dir}", flush=True)
        runner = get_runner("verilator")
        try:
            runner.build(
                sources=sources,
                includes=[rtl_dir],
                hdl_toplevel="bol_collector",
                parameters={"MAX_GENS": max_gens, "NUM_ENGINES": engines},
                build_dir=build_dir,
                build_args=EXTRA_FLAGS + [
                    "-j", str(BUILD_JOBS),
                    "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                    "--x-assign", "unique", "--x-initial", "unique",
                ],
                timescale=("1ns", "1ps"),
            )
        except SystemExit as stop:
            print(f"collector [{name}]: build failed ({stop.code})", flush=True)
            failures.append(f"{name}: build failed")
            continue
        print(f"collector [{name}]: running {len(tests)} tests", flush=True)
        results_xml = build_dir / "results.xml"
        if results_xml.exists():
            results_xml.unlink()
        try:
            runner.test(
                test_module="test_collector",
                hdl_toplevel="bol_collector",
                build_dir=build_dir,
                test_dir=build_dir,
                testcase=tests,
                seed=args.seed,
                plusargs=["+verilator+rand+reset+2", "+verilator+seed+7"],
                extra_env={
                    "PYTHONPATH": str(HERE),
                    "PYTHONDONTWRITEBYTECODE": "1",
                    "COLLECTOR_MAX_GENS": str(max_gens),
                    "COLLECTOR_ENGINES": str(engines),
                    "COLLECTOR_SEED": str(args.seed),
                },
                results_xml=str(results_xml),
            )
        except (SystemExit, RuntimeError) as stop:
            print(f"collector [{name}]: simulator stopped: {stop}", flush=True)
        if not results_xml.exists():
            print(f"collector [{name}]: no results file, counted as failed", flush=True)
            failures.append(f"{name}: no results")
            continue
        ran, failed = count_results(results_xml)
        absent = [test for test in tests if test not in ran]
        passed += len(ran) - len(failed)
        print(f"collector [{name}]: {len(ran) - len(failed)} of {len(tests)} tests passed", flush=True)
        failures.extend(f"{name}: {test}" for test in failed)
        failures.extend(f"{name}: {test} did not run" for test in absent)
    print(f"collector: {passed} passed, {len(failures)} failed", flush=True)
    for failure in failures:
        print(f"collector: FAILED {failure}", flush=True)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
