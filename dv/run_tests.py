#!/usr/bin/env python3
"""Run every test suite, then count the test cases from their result files."""

import argparse
import os
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
import threading
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

DV_DIR = Path(__file__).resolve().parent
ROOT = DV_DIR.parent
PYTHON = sys.executable
PRINT_LOCK = threading.Lock()

# Suites, longest first: name and command; {build} is the suite's result folder
SUITES = [
    # The BP tests on the small BP build; the full-size BP tests run outside CI
    ("top_bp", [PYTHON, str(DV_DIR / "tb" / "run.py"), "--suite", "ci", "--only-build", "bp"]),
    ("top_full", [PYTHON, str(DV_DIR / "tb" / "run.py"), "--suite", "ci", "--only-build", "full"]),
    # The readout tests of the 1,600- and 1,666-qubit codes, with few shots
    ("top_readout_full", [PYTHON, str(DV_DIR / "tb" / "run.py"), "--module", "test_readout",
                          "--only-build", "full_bp"]),
    ("top", [PYTHON, str(DV_DIR / "tb" / "run.py"), "--suite", "ci", "--only-build", "test"]),
    # A short set of the top-level tests on the team simulator (tools/)
    ("top_sim", ["make", "-s", "-C", str(ROOT), "tool-sim-top", "BUILD={build}"]),
    ("lane", [PYTHON, str(DV_DIR / "unit" / "lane" / "run.py"), "engines2", "tracker"]),
    ("collector", [PYTHON, str(DV_DIR / "unit" / "collector" / "run.py")]),
    ("selector", [PYTHON, str(DV_DIR / "unit" / "selector" / "run_selector.py"),
                  "--config", "64x1", "--config", "64x2", "--config", "64x4",
                  "--config", "1024x4"]),
    ("loader", [PYTHON, str(DV_DIR / "unit" / "loader" / "run.py"), "small4", "small2", "odd1", "bp"]),
    ("bp_check", [PYTHON, str(DV_DIR / "unit" / "bp_check" / "run.py"), "small"]),
    ("bp_smoke", [PYTHON, str(DV_DIR / "unit" / "bp_smoke" / "run.py")]),
    ("readout", [PYTHON, str(DV_DIR / "unit" / "readout" / "run.py"), "small", "layout"]),
    ("score_engine", ["make", "-s", "-C", str(DV_DIR / "unit" / "score_engine"),
                      "BUILD_DIR={build}"]),
    ("ingest", [PYTHON, str(DV_DIR / "unit" / "ingest" / "run.py")]),
    ("cor_output", [PYTHON, str(DV_DIR / "unit" / "cor_output" / "run.py")]),
    ("host_regs", [PYTHON, str(DV_DIR / "unit" / "host_regs" / "run.py")]),
    ("commit", [PYTHON, str(DV_DIR / "unit" / "commit" / "run_commit.py")]),
    ("bp", [PYTHON, str(DV_DIR / "unit" / "bp" / "run.py"), "small"]),
    ("model", [PYTHON, "-m", "pytest", "-q", "-p", "no:cacheprovider",
               str(DV_DIR / "model" / "tests"), "--junitxml={build}/results.xml"]),
]


def read_known_issues():
    # Each line: test name, the start of its expected failure message, and the
    # reason, separated by tabs. A failure with any other message, or with a
    # second problem joined by "; ", is a real failure.
    known = {}
    path = DV_DIR / "known_failures.txt"
    if not path.exists():
        return known
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 3:
            raise SystemExit(f"run_tests: {path}:{number}: expected name, message and reason separated by tabs")
        known[fields[0]] = (fields[1], fields[2])
    return known


def collect(build_dir):
    cases = []
    for results in sorted(build_dir.rglob("*.xml")):
        try:
            tree = ElementTree.parse(results)
        except ElementTree.ParseError:
            print(f"run_tests: cannot parse {results}")
            cases.append((f"{results}", True, False, ""))
            continue
        for case in tree.iter("testcase"):
            problem = case.find("failure")
            if problem is None:
                problem = case.find("error")
            skipped = case.find("skipped") is not None
            message = (problem.get("message") or problem.text or "") if problem is not None else ""
            name = f"{case.get('classname')}.{case.get('name')}"
            cases.append((name, problem is not None, skipped, message))
    return cases


def is_known(known, name, message):
    if name not in known:
        return False
    start, _ = known[name]
    return message.startswith(start) and "; " not in message


def run_suite(name, command, build_root, jobs_per_suite):
    build_dir = build_root / name
    if build_dir.exists():
        subprocess.run(["rm", "-rf", str(build_dir)], check=True)
    build_dir.mkdir(parents=True)
    argv = [word.replace("{build}", str(build_dir)) for word in command]
    env = dict(os.environ, BUILD_DIR=str(build_dir), PYTHONDONTWRITEBYTECODE="1",
               MAKEFLAGS=f"-j{jobs_per_suite}")
    with PRINT_LOCK:
        print(f"run_tests: suite {name}: started, log in {build_dir / 'suite.log'}", flush=True)
    start = time.time()
    with open(build_dir / "suite.log", "w") as log:
        log.write(" ".join(argv) + "\n")
        log.flush()
        code = subprocess.run(argv, cwd=ROOT, env=env, stdout=log, stderr=subprocess.STDOUT).returncode
    return name, code, time.time() - start, build_dir


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=str(ROOT / "build" / "test"))
    parser.add_argument("--only", action="append", help="run only this suite (repeatable)")
    parser.add_argument("--jobs", type=int, default=None, help="suites run at once, default half the cores")
    args = parser.parse_args()

    build_root = Path(args.build).resolve()
    known = read_known_issues()
    selected = [suite for suite in SUITES if not args.only or suite[0] in args.only]
    if not selected:
        print("run_tests: no suite selected")
        return 2

    # Run suites side by side, the longest first
    cores = os.cpu_count() or 2
    jobs = args.jobs or max(1, cores // 2)
    jobs_per_suite = max(1, cores // jobs)
    print(f"run_tests: {len(selected)} suites, {jobs} at once, {jobs_per_suite} make jobs each", flush=True)
    finished = []
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(run_suite, name, command, build_root, jobs_per_suite) for name, command in selected]
        for future in as_completed(futures):
            name, code, seconds, build_dir = future.result()
            with PRINT_LOCK:
                print(f"run_tests: suite {name}: exit {code}, {seconds:.0f} s", flush=True)
            finished.append((name, code, seconds, build_dir))

    passed = failed = known_failed = 0
    broken_suites = []
    order = [name for name, _ in selected]
    for name, code, seconds, build_dir in sorted(finished, key=lambda item: order.index(item[0])):
        cases = collect(build_dir)
        print(f"run_tests: suite {name}: {len(cases)} test cases, exit {code}, {seconds:.0f} s", flush=True)
        suite_failed = False
        for case_name, case_failed, skipped, message in cases:
            if skipped:
                print(f"run_tests: SKIPPED {case_name}")
                failed += 1
                suite_failed = True
            elif case_failed and is_known(known, case_name, message):
                print(f"run_tests: KNOWN FAILURE {case_name}: {known[case_name][1]}")
                known_failed += 1
            elif case_failed:
                print(f"run_tests: FAILED {case_name}: {message.splitlines()[0] if message else ''}")
                print(f"run_tests:   see {build_dir / 'suite.log'}")
                failed += 1
                suite_failed = True
            else:
                if case_name in known:
                    print(f"run_tests: listed as known failure but passed: {case_name}")
                passed += 1
        if not cases:
            print(f"run_tests: suite {name} produced no test results, see {build_dir / 'suite.log'}")
            broken_suites.append(name)
        elif code != 0 and not suite_failed:
            # A runner that fails only on known failures is fine; any other
            # non-zero exit is a broken suite.
            if not any(case_failed and is_known(known, case_name, message)
                       for case_name, case_failed, _, message in cases):
                print(f"run_tests: suite {name} exited {code} with no failed case, see {build_dir / 'suite.log'}")
                broken_suites.append(name)

    failed += len(broken_suites)
    print(f"run_tests: {known_failed} known failures (listed in the README)")
    print(f"tests: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
