#!/usr/bin/env python3
# Mutant runs

import argparse
import json
import os
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TB_DIR = ROOT / "dv" / "tb"
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
PROOFS = ROOT / "dv" / "mutants" / "proofs"
COLUMNS = ("id", "file", "line", "old", "new", "operator", "test")

sys.path.insert(0, str(TB_DIR))
import run as tb_run  # noqa: E402

# Assertions stay on; coverage is left out and the C++ is built without
# optimization, because a build per mutant dominates the run time.
FLAGS = [flag for flag in tb_run.VERILATOR_FLAGS if not flag.startswith("--coverage")]
MAKE_OPTIONS = ["OPT_FAST=-O0", "OPT_SLOW=-O0", "OPT_GLOBAL=-O0"]

TEST_SCRIPT = """
import json, sys
from cocotb_tools.runner import get_runner
args = json.loads(sys.argv[1])
sys.path[:0] = args["paths"]
get_runner("verilator").test(
    test_module=args["module"], testcase=args["testcase"], hdl_toplevel="bol_top",
    hdl_toplevel_lang="verilog", build_dir=args["build_dir"], test_dir=args["test_dir"],
    seed=args["seed"], results_xml=args["results"], extra_env=args["env"])
"""


def say(message):
    print(f"run_mutants: {message}", flush=True)


def read_table(path):
    rows = []
    for line in path.read_text().splitlines()[1:]:
        if line.strip():
            rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def write_table(path, rows):
    text = "\t".join(COLUMNS) + "\n"
    for row in rows:
        text += "\t".join(row[column] for column in COLUMNS) + "\n"
    path.write_text(text)


def line_state(row):
    path = ROOT / "rtl" / row["file"]
    if not path.exists():
        return "line-gone"
    lines = path.read_text().splitlines()
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1] == row["old"]:
        return "ok"

    # A line that moved is not gone: the row is re-pointed, never dropped
    moved = [index + 1 for index, line in enumerate(lines) if line == row["old"]]
    if moved:
        return f"line-moved to {', '.join(str(index) for index in moved)}"
    return "line-gone"


# Build


def make_tree(folder, row=None):
    # Copy rtl/ and apply the mutant to the copy, never to rtl/ itself
    rtl = folder / "rtl"
    if rtl.exists():
        shutil.rmtree(rtl)
    shutil.copytree(ROOT / "rtl", rtl)
    if row is not None:
        path = rtl / row["file"]
        lines = path.read_text().splitlines(keepends=True)
        index = int(row["line"]) - 1
        ending = lines[index][len(lines[index].rstrip("\r\n")):]
        lines[index] = row["new"] + ending
        path.write_text("".join(lines))
    return rtl


def build(folder, rtl, parameters, jobs, timeout):
    obj = folder / "obj"
    obj.mkdir(parents=True, exist_ok=True)
    sources, includes, options = tb_run.read_file_list(rtl / "bol_lean.f")
    models = rtl / "bol_sim.f"
    if models.exists():
        model_sources, model_includes, model_options = tb_run.read_file_list(models)
        sources += model_sources
        includes += model_includes
        options += model_options
    checker_sources, checker_includes, checker_options = tb_run.read_file_list(tb_run.CHECKER_LIST)
    sources += checker_sources
    includes += checker_includes + [rtl]
    options += checker_options

    import cocotb_tools.config as cocotb_config

    control = obj / "ports.vlt"
    control.write_text('`verilator_config\npublic_flat_rw -module "bol_top" -var "*"\n')
    command = (
        ["verilator", "-cc", "--exe", "-Mdir", str(obj), "--top-module", "bol_top", "--vpi", "--prefix", "Vtop",
         "-o", "bol_top", "-LDFLAGS",
         f"-Wl,-rpath,{cocotb_config.libs_dir} -L{cocotb_config.libs_dir} -lcocotbvpi_verilator"]
        + FLAGS
        + [f"-G{name}={value}" for name, value in parameters.items()]
        + [f"-I{path}" for path in includes]
        + options
        + [str(cocotb_config.share_dir / "lib" / "verilator" / "verilator.cpp"), str(control)]
        + [str(path) for path in sources]
    )
    log_path = folder / "build.log"
    start = time.time()
    with open(log_path, "w") as log:
        try:
            result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, timeout=timeout)
            if result.returncode == 0:
                result = subprocess.run(
                    ["make", "-j", str(jobs), "-C", str(obj), "-f", "Vtop.mk"] + MAKE_OPTIONS,
                    stdout=log,
                    stderr=subprocess.STDOUT,
                    timeout=timeout,
                )
        except subprocess.TimeoutExpired:
            return None, time.time() - start
    return (obj if result.returncode == 0 else None), time.time() - start


# Test


def run_test(folder, obj, test, build_name, seed, timeout):
    from cocotb_tools.check_results import get_results

    module, testcase = test.split("::")
    name = testcase if "," not in testcase else f"{module}_{len(testcase.split(','))}_tests"
    test_dir = folder / f"run_{name}"
    test_dir.mkdir(parents=True, exist_ok=True)
    results = test_dir / "results.xml"
    if results.exists():
        results.unlink()
    arguments = {
        "paths": [str(TB_DIR), str(TB_DIR.parent)],
        "module": module,
        "testcase": testcase,
        "build_dir": str(obj),
        "test_dir": str(test_dir),
        "seed": seed,
        "results": str(results),
        "env": {"BOL_BUILD": build_name, "BOL_SEED": str(seed)},
    }
    environment = dict(os.environ, PYTHONPATH=os.pathsep.join(arguments["paths"]))
    start = time.time()
    try:
        with open(test_dir / "test.log", "w") as log:
            subprocess.run(
                [sys.executable, "-c", TEST_SCRIPT, json.dumps(arguments)],
                stdout=log,
                stderr=subprocess.STDOUT,
                timeout=timeout,
                env=environment,
            )
    except subprocess.TimeoutExpired:
        return "timeout", time.time() - start
    try:
        total, failed = get_results(results)
    except (RuntimeError, OSError):
        return "no-result", time.time() - start
    if total == 0:
        return "no-result", time.time() - start
    return ("failed" if failed else "passed"), time.time() - start


# Equivalence proofs


def prove(folder, row, parameters, jobs, timeout):
    # A survivor with an eqy script in the proofs folder is checked against
    # the unmutated RTL; only a passing proof makes it equivalent
    script = PROOFS / f"{row['id']}.eqy"
    if not script.exists():
        return None, "no proof script"
    text = script.read_text()
    fields = {"GOLD": ROOT / "rtl", "GATE": folder / "rtl", "PROOFS": PROOFS}
    fields.update(parameters)
    for name, value in fields.items():
        text = text.replace(f"@{name}@", str(value))
    work = folder / "eqy"
    work.mkdir(parents=True, exist_ok=True)
    config = work / f"{row['id']}.eqy"
    config.write_text(text)
    log_path = work / "eqy.log"
    start = time.time()
    try:
        with open(log_path, "w") as log:
            result = subprocess.run(
                ["eqy", "-f", "-j", str(jobs), "-d", str(work / "run"), str(config)],
                stdout=log, stderr=subprocess.STDOUT, timeout=timeout, cwd=work,
            )
    except FileNotFoundError:
        return False, "eqy is not installed"
    except subprocess.TimeoutExpired:
        return False, f"proof timed out after {timeout} s"
    seconds = time.time() - start
    passed = result.returncode == 0 and "DONE (PASS" in log_path.read_text()
    verdict = "passed" if passed else f"failed (rc {result.returncode})"
    return passed, f"eqy {script.relative_to(ROOT)} {verdict} in {seconds:.0f} s, see {log_path}"


# Mutant jobs


def tests_of(row, args):
    # A list item is module::test or module::test,test,... in one simulation
    return args.tests.split(";") if args.tests else [row["test"]]


def run_mutant(row, args, parameters, baseline):
    folder = args.build_dir / row["id"]
    folder.mkdir(parents=True, exist_ok=True)
    state = line_state(row)
    if state != "ok":
        return row, state, "-", "line no longer holds the old text"
    rtl = make_tree(folder, row)
    obj, build_time = build(folder, rtl, parameters, args.make_jobs, args.build_timeout)
    if obj is None:
        return row, "no-build", "-", f"build failed after {build_time:.0f} s, see {folder / 'build.log'}"
    outcomes = {}
    test_time = 0.0
    for test in tests_of(row, args):
        outcomes[test], seconds = run_test(folder, obj, test, args.build, args.seed, args.test_timeout)
        test_time += seconds
    if not args.keep:
        shutil.rmtree(obj, ignore_errors=True)
    detail = f"build {build_time:.0f} s, test {test_time:.0f} s"
    # Only a reported test failure kills, the testbench's cycle watchdog included.
    # A wall-clock time-out or a run that left no result decides nothing.
    decided = {test: outcome for test, outcome in outcomes.items() if baseline.get(test) == "passed"}
    killers = [test for test, outcome in decided.items() if outcome == "failed"]
    if killers:
        return row, "killed", " ".join(killers), detail
    lost = [test for test, outcome in decided.items() if outcome in ("timeout", "no-result")]
    if lost:
        return row, "undecided", "-", f"{', '.join(f'{test} {outcomes[test]}' for test in lost)}; {detail}"
    if len(decided) < len(outcomes):
        return row, "undecided", "-", f"a named test fails without the mutant; {detail}"
    proved, proof = prove(folder, row, parameters, args.make_jobs, args.build_timeout)
    if proved:
        return row, "equivalent", "-", f"{proof}; {detail}"
    return row, "survived", "-", f"{proof}; {detail}"


def main():
    parser = argparse.ArgumentParser(description="Apply each mutant to a copy of rtl/ and run its test")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--ids", default=None, help="comma-separated mutant ids, default all")
    parser.add_argument("--build", choices=sorted(tb_run.BUILDS), default="test")
    parser.add_argument("--build-dir", type=Path,
                        default=Path(os.environ.get("BUILD_DIR", ROOT.parent / "build")) / "mutants")
    parser.add_argument("--jobs", type=int, default=2, help="mutants built and run at once")
    parser.add_argument("--make-jobs", type=int, default=4)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build-timeout", type=int, default=3600)
    parser.add_argument("--test-timeout", type=int, default=1800)
    parser.add_argument("--keep", action="store_true", help="keep each mutant's build")
    parser.add_argument("--tests", default=None,
                        help="module::test[,test...] items separated by ';', run instead of each row's test")
    parser.add_argument("--results", default="results.tsv", help="result file name in the build folder")
    parser.add_argument("--prune", action="store_true",
                        help="drop table rows that do not build or whose line is gone")
    args = parser.parse_args()

    # The simulator runs in the test folder, so every path handed to it is absolute
    args.build_dir = args.build_dir.resolve()
    rows = read_table(args.table)
    if args.ids:
        wanted = set(args.ids.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    if not rows:
        say("no mutant to run")
        return 1
    args.build_dir.mkdir(parents=True, exist_ok=True)
    parameters = tb_run.BUILDS[args.build]
    say(f"{len(rows)} mutants on the {args.build} build in {args.build_dir}")

    # Unmutated design and every named test of a mutant whose line is still there
    live_tests = sorted({test for row in rows if line_state(row) == "ok" for test in tests_of(row, args)})
    baseline = {}
    obj = None
    if live_tests:
        base = args.build_dir / "base"
        base.mkdir(parents=True, exist_ok=True)
        obj, build_time = build(base, make_tree(base), parameters, args.make_jobs * args.jobs, args.build_timeout)
        if obj is None:
            say(f"the unmutated design does not build, see {base / 'build.log'}")
            return 1
        say(f"unmutated build done in {build_time:.0f} s")
    for test in live_tests:
        outcome, test_time = run_test(base, obj, test, args.build, args.seed, args.test_timeout)
        baseline[test] = outcome
        say(f"baseline {test}: {outcome} in {test_time:.0f} s")

    # Mutants
    results = []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_mutant, row, args, parameters, baseline) for row in rows]
        for future in futures:
            row, status, killer, detail = future.result()
            results.append((row, status, killer, detail))
            by = f" by {killer}" if status == "killed" else ""
            say(f"{row['id']} {row['file']}:{row['line']} {row['operator']}: {status}{by} ({detail})")

    # Record and summarize
    record = args.build_dir / args.results
    with open(record, "w") as handle:
        handle.write(f"# Generated by scripts/run_mutants.py on the {args.build} build, seed {args.seed}\n")
        handle.write("id\tfile\tline\toperator\tstatus\tkiller\tdetail\n")
        for row, status, killer, detail in results:
            fields = [row["id"], row["file"], row["line"], row["operator"], status, killer, detail]
            handle.write("\t".join(fields) + "\n")
    counts = {}
    for _, status, _, _ in results:
        counts[status] = counts.get(status, 0) + 1
    say("summary: " + ", ".join(f"{count} {status}" for status, count in sorted(counts.items())))
    say(f"results in {record}")
    if args.prune:
        gone = {row["id"] for row, status, _, _ in results if status in ("no-build", "line-gone")}
        if gone:
            kept = [row for row in read_table(args.table) if row["id"] not in gone]
            write_table(args.table, kept)
            say(f"dropped {sorted(gone)} from {args.table}")
    # Only killed and proved-equivalent rows are settled
    settled = counts.get("killed", 0) + counts.get("equivalent", 0)
    return 0 if settled == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
