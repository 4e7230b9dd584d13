#!/usr/bin/env python3
"""Run every test suite, then count the test cases from their result files."""

import argparse
import os
import shutil
import signal
import subprocess
import sys
import time
import threading
import xml.etree.ElementTree as ElementTree
from pathlib import Path

DV_DIR = Path(__file__).resolve().parent
ROOT = DV_DIR.parent
PYTHON = sys.executable
PRINT_LOCK = threading.Lock()

TB_RUN = [PYTHON, str(DV_DIR / "tb" / "run.py")]

# Top-level models, each built once into a shared folder, then used by the
# suites that name it
TOP_BUILDS = ["full", "bp", "test"]

# Suites, longest first: name, command and the model it needs; {build} is
# the suite's result folder
SUITES = [
    # The BP and readout tests on the small BP build. Use case 3 runs there on
    # the 400-qubit code, and the tests of the full-size BP build run outside
    # CI.
    ("top_readout", TB_RUN + ["--module", "test_readout", "--only-build", "bp"], "bp"),
    ("top_case3", TB_RUN + ["--module", "test_readout", "--testcase", "test_case3_logical_outcomes",
                            "--build", "bp"], "bp"),
    ("top_bp", TB_RUN + ["--suite", "ci", "--only-build", "bp", "--exclude-module", "test_readout"], "bp"),
    ("top_full", TB_RUN + ["--module", "test_usecases", "--only-build", "full"], "full"),
    ("top_full_corners", TB_RUN + ["--suite", "ci", "--only-build", "full", "--exclude-module", "test_usecases"],
     "full"),
    ("top_corners", TB_RUN + ["--module", "test_corners", "--only-build", "test"], "test"),
    ("top", TB_RUN + ["--suite", "ci", "--only-build", "test", "--exclude-module", "test_corners"], "test"),
    # A short set of the top-level tests on the team simulator (tools/)
    ("top_sim", ["make", "-s", "-C", str(ROOT), "tool-sim-top", "BUILD={build}"], None),
    ("bp", [PYTHON, str(DV_DIR / "unit" / "bp" / "run.py"), "small"], None),
    ("lane", [PYTHON, str(DV_DIR / "unit" / "lane" / "run.py"), "engines2", "tracker", "tracker_single", "class_store"], None),
    # The collector and the selector at 1,024 generators run outside CI. The
    # smaller sizes with the same engine counts reach the same lines, 300x2
    # runs only the tests that fill the set, which 64 generators cannot, and
    # the full-size models run both units.
    ("collector", [PYTHON, str(DV_DIR / "unit" / "collector" / "run.py"), "64x1", "64x4", "300x2", "--fill-only"],
     None),
    ("selector", [PYTHON, str(DV_DIR / "unit" / "selector" / "run_selector.py"),
                  "--config", "64x1", "--config", "64x2", "--config", "64x4"], None),
    ("loader", [PYTHON, str(DV_DIR / "unit" / "loader" / "run.py"), "small4", "small2", "odd1", "bp"], None),
    ("bp_check", [PYTHON, str(DV_DIR / "unit" / "bp_check" / "run.py"), "small"], None),
    ("bp_smoke", [PYTHON, str(DV_DIR / "unit" / "bp_smoke" / "run.py")], None),
    ("readout", [PYTHON, str(DV_DIR / "unit" / "readout" / "run.py"), "small", "layout"], None),
    ("score_engine", ["make", "-s", "-C", str(DV_DIR / "unit" / "score_engine"),
                      "BUILD_DIR={build}"], None),
    ("score_engine_single", ["make", "-s", "-C", str(DV_DIR / "unit" / "score_engine"),
                             "BUILD_DIR={build}", "HAS_WINDOW=0"], None),
    ("ingest", [PYTHON, str(DV_DIR / "unit" / "ingest" / "run.py")], None),
    ("cor_output", [PYTHON, str(DV_DIR / "unit" / "cor_output" / "run.py")], None),
    ("host_regs", [PYTHON, str(DV_DIR / "unit" / "host_regs" / "run.py")], None),
    ("commit", [PYTHON, str(DV_DIR / "unit" / "commit" / "run_commit.py")], None),
    ("model", [PYTHON, "-m", "pytest", "-q", "-p", "no:cacheprovider",
               str(DV_DIR / "model" / "tests"), "--junitxml={build}/results.xml"], None),
]

# Coverage is counted on the unit benches and the test-size and layout
# models. The team simulator counts none. The full-size models, whose builds
# and simulations are the longest of the run, are left uninstrumented to keep
# CI within two cores' time; adding them here instruments them.
NO_COVERAGE = {"top_sim"}
COVERAGE_MODELS = {"test", "bp"}

# Unit benches whose simulations are short next to their builds, compiled
# without optimization: the score engine took 90 s of CPU at -O0 against
# 151 s at the default -Os, and the lane bench 272 s against 313 s at -O1.
QUICK_BUILDS = {"score_engine", "score_engine_single", "selector", "collector", "loader", "bp_check", "readout",
                "ingest", "cor_output", "host_regs", "commit", "lane"}

# Every other model, the top-level ones included, is compiled at -O1. At the
# default -Os the compiler spent more than 4 minutes on the input settle
# function of the lane bench and was stopped, against 11 s at -O1.
OPT_FAST = "-O1"
COVERAGE_FLAGS = f"--coverage-line --coverage-user {DV_DIR / 'cover' / 'coverage.vlt'}"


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


def compiler_cache(build_root):
    # Share compiled objects between models, mutants and runs when ccache is
    # there; paths are taken relative to the repository so that copies hit
    if not shutil.which("ccache"):
        return {}
    return {
        "OBJCACHE": "ccache",
        "CCACHE_DIR": os.environ.get("CCACHE_DIR", str(build_root.parent / "ccache")),
        "CCACHE_BASEDIR": str(ROOT),
        "CCACHE_NOHASHDIR": "1",
    }


def start_suite(suite, build_root, coverage, cache):
    build_dir = build_root / suite["name"]
    if build_dir.exists():
        subprocess.run(["rm", "-rf", str(build_dir)], check=True)
    build_dir.mkdir(parents=True)
    argv = [word.replace("{build}", str(build_dir)) for word in suite["command"]]
    env = dict(os.environ, BUILD_DIR=str(build_dir), PYTHONDONTWRITEBYTECODE="1",
               MAKEFLAGS=f"-j{suite['weight']}", BOL_BUILD_JOBS=str(suite["weight"]), **cache)

    # Rewrite the asserts of the test modules only. By default cocotb passes
    # every imported module through pytest's rewriter, and without bytecode
    # files that redoes numba and galois at each simulation start.
    env.setdefault("COCOTB_REWRITE_ASSERTION_FILES", "test_*.py")
    if suite["name"] in QUICK_BUILDS:
        env["MAKEFLAGS"] += " -- OPT_FAST=-O0"
    else:
        env["MAKEFLAGS"] += f" -- OPT_FAST={OPT_FAST}"
    if suite["top"] or suite["kind"] == "build":
        env["BUILD_DIR"] = str(build_root / "models")
    if suite["top"]:
        argv += ["--run-dir", str(build_dir)]
    use_coverage = coverage and suite["name"] not in NO_COVERAGE and suite["model"] in (None, *COVERAGE_MODELS)
    if use_coverage and (suite["top"] or suite["kind"] == "build"):
        argv.append("--coverage")
    elif use_coverage:
        env["BOL_VERILATOR_FLAGS"] = COVERAGE_FLAGS
    log = open(build_dir / "suite.log", "w")
    log.write(" ".join(argv) + "\n")
    log.flush()
    with PRINT_LOCK:
        print(f"run_tests: suite {suite['name']}: started, log in {build_dir / 'suite.log'}", flush=True)
    process = subprocess.Popen(argv, cwd=ROOT, env=env, stdout=log, stderr=subprocess.STDOUT,
                               start_new_session=True)
    return process, log, time.time(), build_dir


def end_suites(running):
    # Each suite runs in a process group of its own, so ending the group ends
    # its builds and simulators too
    for suite in running.values():
        try:
            os.killpg(suite["process"][0].pid, signal.SIGKILL)
        except ProcessLookupError:
            pass


def run_all(suites, build_root, cores, coverage, suite_timeout):
    # Start suites in list order as cores come free, each once its model is
    # built; a suite holds as many cores as it has make jobs
    cache = compiler_cache(build_root)
    pending = list(suites)
    running = {}
    finished = {}
    cpu_total = [0.0]

    # Take the suites down with the runner when CI's time limit ends it
    def stop(number, _frame):
        print(f"run_tests: stopped by signal {number}, ending {len(running)} running suites", flush=True)
        end_suites(running)
        os._exit(128 + number)

    signal.signal(signal.SIGTERM, stop)
    signal.signal(signal.SIGINT, stop)
    while pending or running:
        used = sum(suite["weight"] for suite in running.values())
        for suite in list(pending):
            need = suite["needs"]
            if need and need not in finished:
                continue
            if need and finished[need][0] != 0:
                pending.remove(suite)
                print(f"run_tests: suite {suite['name']}: not run, the {need} model did not build", flush=True)
                finished[suite["name"]] = (None, 0.0, build_root / suite["name"])
                continue
            if used + suite["weight"] > cores and running:
                continue
            pending.remove(suite)
            process, log, started, build_dir = start_suite(suite, build_root, coverage, cache)
            running[suite["name"]] = suite
            suite["process"] = (process, log, started, build_dir)
            used += suite["weight"]
        time.sleep(1)
        for name, suite in list(running.items()):
            process, log, started, build_dir = suite["process"]
            if suite_timeout and time.time() - started > suite_timeout and not suite.get("timed_out"):
                print(f"run_tests: suite {name}: TIMED OUT after {suite_timeout} s, ended", flush=True)
                log.write(f"\nrun_tests: suite timed out after {suite_timeout} s and was ended\n")
                log.flush()
                suite["timed_out"] = True
                os.killpg(process.pid, signal.SIGKILL)
            # Reap the suite with its resource use, which covers every
            # process it waited for
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid == 0:
                continue
            process.returncode = code = os.waitstatus_to_exitcode(status)
            log.close()
            seconds = time.time() - started
            cpu = usage.ru_utime + usage.ru_stime
            del running[name]
            if suite.get("timed_out"):
                # A suite cut off by its time limit is broken, whatever it left
                code = None
            finished[name] = (code, seconds, build_dir)
            cpu_total[0] += cpu
            outcome = "timed out" if suite.get("timed_out") else f"exit {code}"
            print(f"run_tests: suite {name}: {outcome}, {seconds:.0f} s, {cpu:.0f} s of CPU", flush=True)
            with open(build_root / "times.tsv", "a") as times:
                times.write(f"{name}\t{code}\t{seconds:.0f}\t{cpu:.0f}\n")
    print(f"run_tests: {cpu_total[0]:.0f} s of CPU in all suites", flush=True)
    return finished


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=str(ROOT / "build" / "test"))
    parser.add_argument("--only", action="append", help="run only this suite (repeatable)")
    parser.add_argument("--jobs", type=int, default=None,
                        help="cores to use, default those this process may run on")
    parser.add_argument("--no-coverage", action="store_true", help="build without coverage")
    parser.add_argument("--suite-timeout", type=int, default=int(os.environ.get("BOL_SUITE_TIMEOUT", "2700")),
                        help="wall-clock seconds for one suite, 0 for none; a suite past it fails")
    args = parser.parse_args()

    build_root = Path(args.build).resolve()
    known = read_known_issues()
    coverage = not args.no_coverage
    cores = len(os.sched_getaffinity(0))
    jobs = args.jobs or cores
    build_jobs = max(1, jobs // 4)
    suites = [{"name": name, "command": command, "needs": f"build_{need}" if need else None, "model": need,
               "top": need is not None, "kind": "test", "weight": 1}
              for name, command, need in SUITES if not args.only or name in args.only]
    if not suites:
        print("run_tests: no suite selected")
        return 2
    needed = [name for name in TOP_BUILDS if any(suite["needs"] == f"build_{name}" for suite in suites)]
    builds = [{"name": f"build_{name}", "command": TB_RUN + ["--build", name, "--build-only"], "needs": None,
               "model": name, "top": False, "kind": "build", "weight": min(build_jobs, jobs)} for name in needed]
    if build_root.exists():
        for stale in build_root.iterdir():
            if stale.name != "models":
                subprocess.run(["rm", "-rf", str(stale)], check=True)
    build_root.mkdir(parents=True, exist_ok=True)
    (build_root / "models").mkdir(exist_ok=True)
    print(f"run_tests: {len(suites)} suites and {len(builds)} top-level models on {jobs} cores, "
          f"{build_jobs} make jobs per model, coverage {'on' if coverage else 'off'}", flush=True)
    results = run_all(builds + suites, build_root, jobs, coverage, args.suite_timeout)
    finished = [(suite["name"],) + results[suite["name"]] for suite in builds + suites]

    passed = failed = known_failed = 0
    broken_suites = []
    model_builds = {suite["name"] for suite in builds}
    for name, code, seconds, build_dir in finished:
        if code is None:
            broken_suites.append(name)
            continue
        if name in model_builds:
            print(f"run_tests: model {name}: exit {code}, {seconds:.0f} s", flush=True)
            if code != 0:
                print(f"run_tests: model {name} failed to build, see {build_dir / 'suite.log'}")
                broken_suites.append(name)
            continue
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

    # Mark a finished run, so that the coverage report never merges the
    # data of an interrupted or partial one
    if coverage and not args.only:
        (build_root / "finished.txt").write_text(f"tests: {passed} passed, {failed} failed\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
