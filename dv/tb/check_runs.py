#!/usr/bin/env python3
# Verdict of top-level simulator runs

import argparse
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

from run import DEFAULT_TEST_BUILD, module_tests


def read_run(run_dir):
    settings = {}
    for line in (run_dir / "run.txt").read_text().splitlines():
        key, _, value = line.partition("=")
        settings[key.strip()] = value.strip()
    return settings


def read_results(path):
    # Test name: (passed, reason, seconds); an unreadable file reads as None
    if not path.is_file() or path.stat().st_size == 0:
        return None
    try:
        root = ElementTree.parse(path).getroot()
    except ElementTree.ParseError:
        return None
    cases = {}
    for case in root.iter("testcase"):
        reason = ""
        for kind in ("failure", "error", "skipped"):
            element = case.find(kind)
            if element is not None:
                reason = kind
                message = (element.get("message") or "").strip().splitlines()
                if message:
                    reason += f": {message[0][:160]}"
                break
        cases[case.get("name")] = (not reason, reason, float(case.get("time", 0.0)))
    return cases


def expected_tests(module, testcases, build):
    # Every named test, or every test of the module; notes for tests that ask
    # for another build or for simulator plusargs
    notes = []
    tests = module_tests(module)
    names = [name for _, _, name in tests]
    wanted = [name.strip() for name in testcases.split(",") if name.strip()] or names
    for name in wanted:
        if name not in names:
            notes.append(f"{module} has no test named {name}")
    for test_build, plusargs, name in tests:
        if name not in wanted:
            continue
        if test_build != build:
            notes.append(f"{name} asks for the {test_build} build and ran on the {build} build")
        if plusargs:
            notes.append(f"{name} asks for plusargs {' '.join(plusargs)}")
    return wanted, notes


def judge_run(run_dir, build):
    # One row per expected test: (name, passed, seconds, reason)
    if not (run_dir / "run.txt").is_file():
        return [(run_dir.name, False, 0.0, "the simulator did not run")], []
    settings = read_run(run_dir)
    module = settings.get("module", "")
    seconds = float(settings.get("seconds", 0.0))
    try:
        wanted, notes = expected_tests(module, settings.get("testcases", ""), build)
    except (OSError, SyntaxError, ValueError) as problem:
        return [(module or run_dir.name, False, seconds, f"cannot read the test module: {problem}")], []

    if not wanted:
        return [(module, False, seconds, "the module has no test")], notes

    cases = read_results(run_dir / "results.xml")
    if cases is None:
        reason = f"results file missing or empty, simulator exit {settings.get('exit_code', '?')}"
        return [(f"{module}.{name}", False, seconds, reason) for name in wanted], notes

    # The simulator's exit code covers assertions in every test of the run
    exit_code = settings.get("exit_code", "?")
    run_problem = ""
    if exit_code != "0":
        reports = settings.get("error_reports", "?")
        run_problem = f"simulator exit {exit_code}, {reports} error reports in {settings.get('log')}"
    rows = []
    for name in wanted:
        if name not in cases:
            reason = "not in the results, the simulation ended early"
            rows.append((f"{module}.{name}", False, seconds, reason))
            continue
        passed, reason, test_seconds = cases[name]
        if run_problem:
            reason = f"{reason}; {run_problem}" if reason else run_problem
        elapsed = seconds if len(wanted) == 1 else test_seconds
        rows.append((f"{module}.{name}", passed and not run_problem, elapsed, reason))
    for name in sorted(set(cases) - set(wanted)):
        notes.append(f"{module}.{name} ran but was not asked for")
    return rows, notes


def main():
    parser = argparse.ArgumentParser(description="Pass or fail of top-level simulator runs")
    parser.add_argument("run_dirs", nargs="+", type=Path, help="folders written by the simulator hook")
    parser.add_argument("--build", default=DEFAULT_TEST_BUILD, help="build the runs were made on")
    args = parser.parse_args()

    rows = []
    for run_dir in args.run_dirs:
        run_rows, notes = judge_run(run_dir, args.build)
        rows += run_rows
        for note in notes:
            print(f"check_runs: note: {note}")

    # Report every test, then the count
    print("check_runs: summary")
    for name, passed, seconds, reason in rows:
        line = f"  {'PASS' if passed else 'FAIL'}  {name}  {seconds:.1f} s"
        print(line + (f"  ({reason})" if reason else ""))
    passed_count = sum(1 for row in rows if row[1])
    failed_count = len(rows) - passed_count
    print(f"check_runs: {sum(row[2] for row in rows):.1f} s of runs in all")
    print(f"{passed_count} passed, {failed_count} failed", flush=True)
    return 0 if rows and failed_count == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
