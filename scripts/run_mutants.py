#!/usr/bin/env python3
# Mutant runs

import argparse
import hashlib
import json
import os
import re
import resource
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TB_DIR = ROOT / "dv" / "tb"
MUTANT_DIR = ROOT / "dv" / "mutants"
TABLE = MUTANT_DIR / "mutants.tsv"
PROOFS = MUTANT_DIR / "proofs"
PROVED = PROOFS / "proved.tsv"
WAIVERS = MUTANT_DIR / "waivers.tsv"
KNOWN_FAILURES = ROOT / "dv" / "known_failures.txt"
MAX_WAIVERS = 2

sys.path.insert(0, str(TB_DIR))
sys.path.insert(0, str(ROOT / "scripts"))
import draw_mutants as table  # noqa: E402
import run as tb_run  # noqa: E402

# Assertions stay on; coverage is left out and the C++ is built without
# optimization, because a build per mutant dominates the run time.
FLAGS = [flag for flag in tb_run.VERILATOR_FLAGS if not flag.startswith("--coverage")]
SLOW_OPTIONS = ["OPT_SLOW=-O0", "OPT_GLOBAL=-O0"]

# Optimize the per-cycle code of models that hold the BP pre-decoder. At -O0
# it simulates about 30 cycles a second, so the BP unit tests outlast their
# time limit, while -O1 on that code alone adds well under a minute to the
# build.
UNIT_FAST = {"bp": "-O1", "bp_smoke": "-O1"}
TOP_FAST = {"bp": "-O1", "full_bp": "-O1"}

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

# Unit testbenches: the command that builds and runs each one on a copied
# tree, and the configurations it accepts ({config} and {build} are filled in)
PYTHON = sys.executable
UNIT_BENCHES = {
    "host_regs": ([PYTHON, "dv/unit/host_regs/run.py", "{config}"], ("small", "full")),
    "ingest": ([PYTHON, "dv/unit/ingest/run.py", "{config}"], ("small", "full")),
    "loader": ([PYTHON, "dv/unit/loader/run.py", "{config}"], ("odd1", "small2", "small4", "full")),
    "selector": ([PYTHON, "dv/unit/selector/run_selector.py", "--config", "{config}"],
                 ("64x1", "64x2", "64x4", "1024x1", "1024x2", "1024x4")),
    # Lint warnings are not fatal here, as in the top-level mutant builds
    "score_engine": (["make", "-s", "-C", "dv/unit/score_engine", "sim", "BUILD_DIR={build}",
                      "MAX_GENS={config}", "EXTRA_ARGS=-Wno-fatal", "RTL_DIR={rtl}"], None),
    "commit": ([PYTHON, "dv/unit/commit/run_commit.py"], ()),
    "cor_output": ([PYTHON, "dv/unit/cor_output/run.py"], ()),
    "lane": ([PYTHON, "dv/unit/lane/run.py", "{config}"],
             ("engines2", "engines4", "engines1", "tracker", "tracker_full", "full", "class_store")),
    "collector": ([PYTHON, "dv/unit/collector/run.py", "{config}"],
                  ("64x1", "64x2", "64x4", "300x2", "1024x1", "1024x2", "1024x4")),
    "bp": ([PYTHON, "dv/unit/bp/run.py", "{config}"], ("small", "rows2", "full")),
    "bp_smoke": ([PYTHON, "dv/unit/bp_smoke/run.py"], ()),
    "bp_check": ([PYTHON, "dv/unit/bp_check/run.py", "{config}"], ("small", "mid", "full")),
    "readout": ([PYTHON, "dv/unit/readout/run.py", "{config}"], ("small", "layout", "full")),
}

# Benches whose runner takes its design folder from BOL_RTL_DIR (the score
# engine's from RTL_DIR above). These run from this tree on the mutant's
# rtl/, so that their checkers and bench files have the same paths in every
# mutant's model and ccache serves the C++ that the mutant leaves unchanged.
# The others run wholly inside the mutant's copied tree.
RTL_DIR_BENCHES = {"host_regs", "ingest", "loader", "selector", "score_engine", "commit", "cor_output",
                   "collector", "bp_smoke", "bp_check", "readout"}

# Benches that hold each RTL file, cheapest first; --search runs the first
SEARCH = {
    "bol_host_regs.v": ["unit/host_regs/small"],
    "bol_host_regs_access.v": ["unit/host_regs/small"],
    "bol_host_regs_file.v": ["unit/host_regs/small"],
    "bol_host_regs_control.v": ["unit/host_regs/small"],
    "bol_host_regs_events.v": ["unit/host_regs/small"],
    "bol_syn_ingest.v": ["unit/ingest/small"],
    "bol_table_loader.v": ["unit/loader/odd1"],
    "bol_table_loader_burst.v": ["unit/loader/odd1"],
    "bol_table_loader_assemble.v": ["unit/loader/odd1"],
    "bol_table_loader_limits.v": ["unit/loader/odd1"],
    "bol_table_loader_write.v": ["unit/loader/odd1"],
    "bol_table_loader_commit.v": ["unit/loader/odd1"],
    "bol_code_tables.v": ["unit/loader/odd1", "unit/lane/engines2"],
    "bol_selector.v": ["unit/selector/64x2", "unit/lane/engines2"],
    "bol_score_engine.v": ["unit/score_engine/64", "unit/lane/engines2"],
    "bol_commit.v": ["unit/commit", "unit/lane/engines2"],
    "bol_cor_output.v": ["unit/cor_output"],
    "bol_fifo.v": ["unit/cor_output"],
    "bol_tracker.v": ["unit/lane/tracker"],
    "bol_class_store.v": ["unit/lane/class_store"],
    "bol_term_ctrl.v": ["unit/lane/engines2"],
    "bol_collector.v": ["unit/collector/64x4", "unit/lane/engines2"],
    "bol_collector_walk.v": ["unit/collector/64x4", "unit/lane/engines2"],
    "bol_collector_dispatch.v": ["unit/collector/64x4", "unit/lane/engines2"],
    "bol_hash_set.v": ["unit/collector/64x4", "unit/lane/engines2"],
    "bol_bp.v": ["unit/bp/small", "unit/bp_smoke"],
    "bol_bp_proc.v": ["unit/bp/small", "unit/bp_smoke"],
    "bol_bp_proc_extrinsic.v": ["unit/bp/small", "unit/bp_smoke"],
    "bol_bp_proc_minima.v": ["unit/bp/small", "unit/bp_smoke"],
    "bol_bp_proc_state.v": ["unit/bp/small", "unit/bp_smoke"],
    "bol_bp_proc_writeback.v": ["unit/bp/small", "unit/bp_smoke"],
    "bol_bp_proc_limit.v": ["unit/bp/small", "unit/bp_smoke"],
    "bol_bp_seed.v": ["unit/bp/small", "unit/bp_smoke"],
    "bol_bp_store.v": ["unit/bp/small", "unit/bp_smoke"],
    "bol_bp_tables.v": ["unit/bp/small", "unit/bp_smoke"],
    "bol_bp_check.v": ["unit/bp_check/small", "unit/bp_smoke"],
    "bol_lane.v": ["unit/lane/engines2"],
    "bol_readout.v": ["unit/readout/small"],
    "bol_readout_lane.v": ["unit/readout/small"],
}

PRINT_LOCK = threading.Lock()


def say(message):
    with PRINT_LOCK:
        print(f"run_mutants: {message}", flush=True)


# Test names


def parse_test(spec):
    # module::test for a top-level test, unit/<bench>[/<config>]::test for a
    # unit testbench; test may be a comma-separated list, or * for all
    place, _, names = spec.partition("::")
    if not names:
        raise ValueError(f"test {spec!r} has no '::'")
    tests = [name.strip() for name in names.split(",") if name.strip()]
    if place.startswith("unit/"):
        parts = place.split("/")
        bench = parts[1]
        config = parts[2] if len(parts) > 2 else None
        if bench not in UNIT_BENCHES or len(parts) > 3:
            raise ValueError(f"test {spec!r} names no unit testbench")
        _, configs = UNIT_BENCHES[bench]
        if configs == () and config is not None:
            raise ValueError(f"test {spec!r}: the {bench} bench takes no configuration")
        if configs and config not in configs:
            raise ValueError(f"test {spec!r}: configuration must be one of {', '.join(configs)}")
        if configs is None and (config is None or not config.isdigit()):
            raise ValueError(f"test {spec!r}: the {bench} bench takes MAX_GENS as its configuration")
        return {"kind": "unit", "bench": bench, "config": config, "place": place, "tests": tests}
    return {"kind": "top", "module": place, "place": place, "tests": tests}


def single_tests(spec):
    parsed = parse_test(spec)
    return [f"{parsed['place']}::{name}" for name in parsed["tests"]]


# Table lines


def locate(row):
    # Find the row's line: at its number, else where its text and context
    # are. Returns (state, line number, text on that line).
    path = ROOT / "rtl" / row["file"]
    if not path.exists():
        return "line-gone", None, None
    lines = path.read_text().splitlines()
    old = table.normalize(row["old"])
    candidates = [number for number, text in enumerate(lines, start=1) if table.normalize(text) == old]
    if not candidates:
        return "line-gone", None, None
    recorded = int(row["line"])
    context = row.get("context", "-")

    def context_of(number):
        return table.line_context(lines, number)

    def pick(number):
        state = "ok" if number == recorded else f"moved from {recorded} to {number}"
        return state, number, lines[number - 1]

    if len(candidates) == 1:
        return pick(candidates[0])
    if context in ("", "-"):
        if recorded in candidates:
            return pick(recorded)
        return f"line-ambiguous at {', '.join(map(str, candidates))}", None, None
    # Take the candidate that shares the most neighbouring lines, if it is
    # the only one and shares at least half of them
    scores = {number: table.context_score(context, context_of(number)) for number in candidates}
    best = max(scores.values())
    leaders = [number for number, score in scores.items() if score == best]
    if recorded in leaders and context_of(recorded) == context:
        return pick(recorded)
    if len(leaders) == 1 and best >= table.CONTEXT_LINES:
        return pick(leaders[0])
    return f"line-ambiguous at {', '.join(map(str, candidates))}", None, None


def mutated_line(row, current):
    # Apply the row's edit to the line as it now stands, keeping its indent,
    # so a line that was only re-indented still takes the same fault
    if current == row["old"]:
        return row["new"]
    old = table.normalize(row["old"])
    new = table.normalize(row["new"])
    prefix = 0
    while prefix < min(len(old), len(new)) and old[prefix] == new[prefix]:
        prefix += 1
    suffix = 0
    while suffix < min(len(old), len(new)) - prefix and old[-1 - suffix] == new[-1 - suffix]:
        suffix += 1
    body = old[:prefix] + new[prefix:len(new) - suffix] + old[len(old) - suffix:]
    indent = current[:len(current) - len(current.lstrip())]
    return indent + body


# Commands


LIVE = set()
LIVE_LOCK = threading.Lock()

# CPU seconds (user and system) of the commands each thread ran, with every
# process they waited for, so that each row reports what it cost
CPU = threading.local()


def cpu_used():
    return getattr(CPU, "seconds", 0.0)


def execute(command, timeout, **options):
    # Run a command in its own process group and end the whole group on a
    # time-out, so no build or simulator outlives its job. Returns the exit
    # code, or None on a time-out.
    if timeout <= 0:
        return None
    process = subprocess.Popen(command, start_new_session=True, **options)
    with LIVE_LOCK:
        LIVE.add(process.pid)
    end = time.time() + timeout
    timed_out = False
    try:
        # Reap the command with its resource use, which covers every process
        # it waited for
        while True:
            pid, status, usage = os.wait4(process.pid, 0 if timed_out else os.WNOHANG)
            if pid:
                break
            if time.time() > end:
                os.killpg(process.pid, signal.SIGKILL)
                timed_out = True
                continue
            time.sleep(0.2)
        process.returncode = os.waitstatus_to_exitcode(status)
        CPU.seconds = cpu_used() + usage.ru_utime + usage.ru_stime
        return None if timed_out else process.returncode
    except BaseException:
        os.killpg(process.pid, signal.SIGKILL)
        raise
    finally:
        with LIVE_LOCK:
            LIVE.discard(process.pid)


def stop(number, _frame):
    # End every running build and test with the runner, since they sit in
    # process groups of their own that CI's time limit does not reach
    say(f"stopped by signal {number}, ending {len(LIVE)} running jobs")
    with LIVE_LOCK:
        for pid in LIVE:
            try:
                os.killpg(pid, signal.SIGKILL)
            except ProcessLookupError:
                pass
    os._exit(128 + number)


# Trees and top-level builds


def make_tree(folder, row=None, number=None, current=None):
    # Copy rtl/ and dv/ and apply the mutant to the copy, never to rtl/ itself
    tree = folder / "tree"
    if tree.exists():
        shutil.rmtree(tree)
    tree.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", tree / "rtl")
    shutil.copytree(ROOT / "dv", tree / "dv", ignore=shutil.ignore_patterns("__pycache__", "sim_build"))
    if row is not None:
        path = tree / "rtl" / row["file"]
        lines = path.read_text().splitlines(keepends=True)
        index = number - 1
        ending = lines[index][len(lines[index].rstrip("\r\n")):]
        lines[index] = mutated_line(row, current) + ending
        path.write_text("".join(lines))
    return tree


def file_list(rtl, listing="bol_lean.f"):
    sources, includes, options = tb_run.read_file_list(rtl / listing)
    models = rtl / "bol_sim.f"
    if models.exists():
        model_sources, model_includes, model_options = tb_run.read_file_list(models)
        sources += model_sources
        includes += model_includes
        options += model_options
    return sources, includes + [rtl], options


def elaborates(folder, rtl, parameters, timeout):
    # Lint the lean top level, to tell a mutant that does not build from a
    # test that could not run
    sources, includes, options = file_list(rtl)
    command = (["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--top-module", "bol_top"]
               + [f"-G{name}={value}" for name, value in parameters.items()]
               + [f"-I{path}" for path in includes] + options + [str(path) for path in sources])
    with open(folder / "lint.log", "w") as log:
        return execute(command, timeout, stdout=log, stderr=subprocess.STDOUT) == 0


def build_top(folder, rtl, build_name, jobs, timeout):
    # The build's own file and checker lists, taken from the copied tree
    obj = folder / ("obj" if build_name == tb_run.DEFAULT_TEST_BUILD else f"obj_{build_name}")
    obj.mkdir(parents=True, exist_ok=True)
    parameters = tb_run.BUILDS[build_name]
    rtl_list, checker_list = tb_run.FILE_LISTS.get(build_name, (tb_run.RTL_LIST, tb_run.CHECKER_LIST))
    sources, includes, options = file_list(rtl, rtl_list.name)
    checker_path = rtl.parent / checker_list.relative_to(tb_run.ROOT)
    checker_sources, checker_includes, checker_options = tb_run.read_file_list(checker_path)
    sources += checker_sources
    includes += checker_includes
    options += checker_options

    import cocotb_tools.config as cocotb_config

    # Top-level ports and the lane probes, as the testbench's own builds have them
    control = obj / "ports.vlt"
    control_lines = ["`verilator_config", 'public_flat_rw -module "bol_top" -var "*"']
    control_lines += [f'public_flat_rw -module "bol_lane" -var "{name}"' for name in tb_run.LANE_PROBES]
    control.write_text("\n".join(control_lines) + "\n")

    # Verilator runs in the copied tree and is given its files relative to
    # it, so that the file names the model's C++ holds (in its assertion
    # messages) are the same for every mutant. Files the mutant leaves
    # unchanged then compile to the same C++, which ccache serves from the
    # first build of that model.
    tree = rtl.parent

    def local(path):
        return os.path.relpath(path, tree)

    command = (
        ["verilator", "-cc", "--exe", "-Mdir", local(obj), "--top-module", "bol_top", "--vpi", "--prefix", "Vtop",
         "-o", "bol_top", "-LDFLAGS",
         f"-Wl,-rpath,{cocotb_config.libs_dir} -L{cocotb_config.libs_dir} -lcocotbvpi_verilator"]
        + FLAGS
        + [f"-G{name}={value}" for name, value in parameters.items()]
        + [f"-I{local(path)}" for path in includes]
        + options
        + [str(cocotb_config.share_dir / "lib" / "verilator" / "verilator.cpp"), local(control)]
        + [local(path) for path in sources]
    )
    start = time.time()
    log_name = "build.log" if build_name == tb_run.DEFAULT_TEST_BUILD else f"build_{build_name}.log"
    with open(folder / log_name, "w") as log:
        code = execute(command, timeout, stdout=log, stderr=subprocess.STDOUT, cwd=tree)
        if code == 0:
            options = [f"OPT_FAST={TOP_FAST.get(build_name, '-O0')}"] + SLOW_OPTIONS
            code = execute(["make", "-j", str(jobs), "-C", str(obj), "-f", "Vtop.mk"] + options,
                           timeout - (time.time() - start), stdout=log, stderr=subprocess.STDOUT)

    # A build cut off by its time limit decides nothing, so it is told apart
    # from one that fails
    if code is None:
        return "timeout", time.time() - start
    return (obj if code == 0 else None), time.time() - start


# Test runs


def read_results(folder):
    # Outcome of every test case in the result files under a folder
    outcomes = {}
    for path in sorted(folder.rglob("*.xml")):
        try:
            tree = ElementTree.parse(path)
        except ElementTree.ParseError:
            continue
        for case in tree.iter("testcase"):
            failed = case.find("failure") is not None or case.find("error") is not None
            skipped = case.find("skipped") is not None
            outcome = "failed" if failed else "no-result" if skipped else "passed"
            seconds = float(case.get("time") or 0)
            outcomes[case.get("name")] = (outcome, seconds)
    return outcomes


def run_top(folder, obj, parsed, build_name, seed, timeout):
    test_dir = folder / f"run_{parsed['module']}"
    if test_dir.exists():
        shutil.rmtree(test_dir)
    test_dir.mkdir(parents=True)
    arguments = {
        "paths": [str(TB_DIR), str(TB_DIR.parent)],
        "module": parsed["module"],
        "testcase": None if parsed["tests"] == ["*"] else parsed["tests"],
        "build_dir": str(obj),
        "test_dir": str(test_dir),
        "seed": seed,
        "results": str(test_dir / "results.xml"),
        "env": {"BOL_BUILD": build_name, "BOL_SEED": str(seed)},
    }
    environment = dict(os.environ, PYTHONPATH=os.pathsep.join(arguments["paths"]))
    environment.pop("COCOTB_TEST_FILTER", None)
    with open(test_dir / "test.log", "w") as log:
        code = execute([sys.executable, "-c", TEST_SCRIPT, json.dumps(arguments)], timeout,
                       stdout=log, stderr=subprocess.STDOUT, env=environment)
    if code is None:
        return None
    return read_results(test_dir)


def run_unit(folder, tree, parsed, timeout, optimize):
    # Run a unit bench's own runner inside the copied tree, so it builds the
    # copied RTL, with cocotb's test filter picking the named tests
    command_template, _ = UNIT_BENCHES[parsed["bench"]]
    run_dir = folder / f"unit_{parsed['bench']}_{parsed['config'] or 'default'}"
    if run_dir.exists():
        shutil.rmtree(run_dir)
    run_dir.mkdir(parents=True)
    rtl = tree / "rtl"
    command = [word.replace("{config}", parsed["config"] or "").replace("{build}", str(run_dir))
               .replace("{rtl}", str(rtl)) for word in command_template]
    environment = dict(os.environ, BUILD_DIR=str(run_dir), PYTHONDONTWRITEBYTECODE="1")
    environment.pop("BOL_RTL_DIR", None)
    if parsed["bench"] in RTL_DIR_BENCHES:
        command = [str(ROOT / word) if word.startswith("dv/") else word for word in command]
        environment["BOL_RTL_DIR"] = str(rtl)

    # Compile the model's C++ at the given level, or the bench's own, through
    # make's own flags, because the bench runners do not pass it on
    if optimize is None:
        fast = UNIT_FAST.get(parsed["bench"], "-O0")
        environment["MAKEFLAGS"] = f"-- OPT_FAST={fast} " + " ".join(SLOW_OPTIONS)
    elif optimize:
        environment["MAKEFLAGS"] = f"-- OPT_FAST={optimize} OPT_SLOW={optimize} OPT_GLOBAL={optimize}"
    else:
        environment.pop("MAKEFLAGS", None)
    environment.pop("PYTHONPATH", None)
    if parsed["tests"] != ["*"]:
        names = "|".join(re.escape(name) for name in parsed["tests"])
        environment["COCOTB_TEST_FILTER"] = rf"\.({names})$"

        # The make flow of cocotb expands the filter as a make variable and
        # hands it to a shell unquoted
        if command[0] == "make":
            environment["COCOTB_TEST_FILTER"] = shlex.quote(environment["COCOTB_TEST_FILTER"]).replace("$", "$$")
    else:
        environment.pop("COCOTB_TEST_FILTER", None)
    with open(run_dir / "run.log", "w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        code = execute(command, timeout, cwd=tree, env=environment, stdout=log, stderr=subprocess.STDOUT)
    if code is None:
        return None
    return read_results(run_dir)


class Top:
    # One top-level build per folder, made on first use
    def __init__(self, args, parameters):
        self.args = args
        self.parameters = parameters
        self.lock = threading.Lock()
        self.locks = {}
        self.obj = {}

    def get(self, folder, tree, build_name, timeout):
        # Hold a lock per model only, so that the models of different
        # mutants build side by side
        key = (folder, build_name)
        with self.lock:
            lock = self.locks.setdefault(key, threading.Lock())
        with lock:
            # The unmutated baseline may run on make test's own model of the
            # same sources, which saves a top-level build
            if key not in self.obj and folder.name == "base" and self.args.base_models:
                current = tb_run.build(build_name, self.args.base_models, True, False, True, check_only=True)
                if current is not None:
                    say(f"baseline runs on the up-to-date {build_name} model in {current}")
                    self.obj[key] = (current, 0.0)
            if key not in self.obj:
                self.obj[key] = build_top(folder, tree / "rtl", build_name, self.args.make_jobs, timeout)
            return self.obj[key]


def top_build_of(parsed, default):
    # A top-level module may name a build per test (TEST_BUILDS); tests of one
    # spec must share it
    planned = {name: build for build, _, name in tb_run.module_tests(parsed["module"])}
    names = list(planned) if parsed["tests"] == ["*"] else parsed["tests"]
    builds = {planned.get(name, tb_run.DEFAULT_TEST_BUILD) for name in names}
    if builds == {tb_run.DEFAULT_TEST_BUILD}:
        return default
    if len(builds) > 1:
        raise ValueError(f"tests of {parsed['module']} need builds {', '.join(sorted(builds))}; name them apart")
    return builds.pop()


def run_spec(folder, tree, spec, args, top, timeout):
    # Outcome of each named test: passed, failed, no-result or timeout, and
    # the time taken, plus a note on the build
    parsed = parse_test(spec)
    start = time.time()
    if parsed["kind"] == "unit":
        results = run_unit(folder, tree, parsed, timeout, args.optimize)
        note = ""
    else:
        build_name = top_build_of(parsed, args.build)
        obj, build_time = top.get(folder, tree, build_name, timeout)
        note = f"top-level {build_name} build {build_time:.0f} s"
        if obj == "timeout":
            return {name: "timeout" for name in parsed["tests"]}, {}, time.time() - start, note + " timed out"
        if obj is None:
            return {name: "no-build" for name in parsed["tests"]}, {}, time.time() - start, note
        results = run_top(folder, obj, parsed, build_name, args.seed, max(1, timeout - (time.time() - start)))
    seconds = time.time() - start
    if results is None:
        return {name: "timeout" for name in parsed["tests"]}, {}, seconds, note
    if parsed["tests"] == ["*"]:
        return ({name: outcome for name, (outcome, _) in results.items()},
                {name: took for name, (_, took) in results.items()}, seconds, note)
    outcomes = {name: results.get(name, ("no-result", 0))[0] for name in parsed["tests"]}
    times = {name: results[name][1] for name in parsed["tests"] if name in results}
    return outcomes, times, seconds, note


# Equivalence proofs


def proof_inputs(row):
    # Files an eqy script reads, for the fingerprint of a recorded proof
    script = PROOFS / f"{row['id']}.eqy"
    text = script.read_text()
    names = set(re.findall(r"@GOLD@/([\w./]+)", text))
    files = [ROOT / "rtl" / name for name in sorted(names)]
    files += included_headers(files)
    files += [PROOFS / name for name in sorted(set(re.findall(r"@PROOFS@/([\w./]+)", text)))]
    return script, files


def included_headers(files):
    # Headers of rtl/ that the files include, directly or through a header
    found = set()
    pending = list(files)
    while pending:
        path = pending.pop()
        if not path.exists():
            continue
        for name in re.findall(r'`include\s+"([\w.]+)"', path.read_text(errors="replace")):
            header = ROOT / "rtl" / name
            if header.exists() and header not in found:
                found.add(header)
                pending.append(header)
    return sorted(found)


def fingerprint(row, number, parameters):
    script, files = proof_inputs(row)
    digest = hashlib.sha256()
    digest.update(script.read_bytes())
    digest.update(f"{row['file']}:{number}:{table.normalize(row['new'])}".encode())
    digest.update(json.dumps(parameters, sort_keys=True).encode())
    for path in files:
        digest.update(path.name.encode())
        digest.update(path.read_bytes() if path.exists() else b"missing")
    return digest.hexdigest()[:16]


def read_proved():
    proved = {}
    if PROVED.exists():
        for line in PROVED.read_text().splitlines():
            if line and not line.startswith("#") and not line.startswith("id\t"):
                fields = line.split("\t")
                proved[fields[0]] = fields[1]
    return proved


def write_proved(proved):
    text = "# Generated by scripts/run_mutants.py: the fingerprint of the inputs of each passed proof\n"
    text += "id\tfingerprint\n"
    for key in sorted(proved):
        text += f"{key}\t{proved[key]}\n"
    PROVED.write_text(text)


def prove(folder, tree, row, parameters, jobs, timeout):
    # Check a survivor against the unmutated RTL; only a passing proof makes
    # it equivalent
    script = PROOFS / f"{row['id']}.eqy"
    if not script.exists():
        return False, "no proof script"
    text = script.read_text()
    fields = {"GOLD": ROOT / "rtl", "GATE": tree / "rtl", "PROOFS": PROOFS}
    fields.update(parameters)
    for name, value in fields.items():
        text = text.replace(f"@{name}@", str(value))
    work = folder / "eqy"
    work.mkdir(parents=True, exist_ok=True)
    config = work / f"{row['id']}.eqy"
    config.write_text(text)
    log_path = work / "eqy.log"
    start = time.time()
    if shutil.which("eqy") is None:
        return False, "eqy is not installed"
    with open(log_path, "w") as log:
        code = execute(["eqy", "-f", "-j", str(jobs), "-d", str(work / "run"), str(config)], timeout,
                       stdout=log, stderr=subprocess.STDOUT, cwd=work)
    if code is None:
        return False, f"proof timed out after {timeout:.0f} s"
    passed = code == 0 and "DONE (PASS" in log_path.read_text()
    verdict = "passed" if passed else f"failed (rc {code})"
    return passed, f"eqy {script.relative_to(ROOT)} {verdict} in {time.time() - start:.0f} s"


# Waivers and known failures


def read_waivers():
    waivers = {}
    if WAIVERS.exists():
        for number, line in enumerate(WAIVERS.read_text().splitlines(), start=1):
            if not line.strip() or line.startswith("#") or line.startswith("id\t"):
                continue
            fields = line.split("\t")
            if len(fields) != 2 or not fields[1].strip():
                raise SystemExit(f"run_mutants: {WAIVERS}:{number}: expected an id and a reason")
            waivers[fields[0]] = fields[1]
    if len(waivers) > MAX_WAIVERS:
        raise SystemExit(f"run_mutants: {len(waivers)} waived rows, at most {MAX_WAIVERS} are allowed")
    return waivers


def known_failures():
    names = set()
    if KNOWN_FAILURES.exists():
        for line in KNOWN_FAILURES.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                names.add(line.split("\t")[0])
    return names


def known_name(spec):
    # Test case name as the test runner and the known-failure list write it
    parsed = parse_test(spec)
    if parsed["kind"] == "top":
        return f"{parsed['module']}.{parsed['tests'][0]}"
    return None


# Runs


class Run:
    def __init__(self, args):
        self.args = args
        self.parameters = tb_run.BUILDS[args.build]
        self.top = Top(args, self.parameters)
        self.start = time.time()
        self.deadline = self.start + args.budget if args.budget else None
        self.proved = read_proved()
        self.waivers = read_waivers()
        self.known = known_failures()

    def remaining(self, limit):
        if self.deadline is None:
            return limit
        return min(limit, self.deadline - time.time())

    def proof_current(self, row, number):
        # CI mode only: the row has a proof script and a record of it passing
        # on exactly the current inputs
        if not self.args.ci or self.args.reprove or self.args.search or self.args.tests or number is None:
            return False
        if not (PROOFS / f"{row['id']}.eqy").exists():
            return False
        return self.proved.get(row["id"]) == fingerprint(row, number, self.parameters)

    def specs_of(self, row):
        if self.args.search:
            places = SEARCH.get(row["file"], [])
            return [f"{places[0]}::*"] if places else []
        if self.args.tests:
            return self.args.tests.split(";")
        return [row["test"]]

    # Unmutated design

    def baseline(self, specs):
        places = {}
        for spec in specs:
            parsed = parse_test(spec)
            names = places.setdefault(parsed["place"], set())
            names.update(parsed["tests"])
        folder = self.args.build_dir / "base"
        folder.mkdir(parents=True, exist_ok=True)
        tree = make_tree(folder)

        def one(place):
            names = sorted(places[place])
            names = ["*"] if "*" in names else names
            timeout = self.remaining(self.args.test_timeout)
            if timeout <= 0:
                return place, {name: "not-run" for name in names}, 0.0, 0.0
            before = cpu_used()
            outcomes, _, seconds, _ = run_spec(folder, tree, f"{place}::{','.join(names)}", self.args, self.top,
                                               timeout)
            return place, outcomes, seconds, cpu_used() - before

        baseline = {}
        with ThreadPoolExecutor(max_workers=self.args.jobs) as pool:
            for place, outcomes, seconds, cpu in pool.map(one, sorted(places)):
                baseline[place] = outcomes
                for name, outcome in sorted(outcomes.items()):
                    say(f"baseline {place}::{name}: {outcome}")
                say(f"baseline {place}: {seconds:.0f} s, {cpu:.0f} s of CPU")
        return baseline

    # One mutant

    def mutant(self, row, located, baseline):
        # The row's outcome, with the CPU time of its builds and runs added
        # to its detail
        before = cpu_used()
        row, status, killer, seconds, detail = self.mutant_outcome(row, located, baseline)
        return row, status, killer, seconds, f"{detail}; {cpu_used() - before:.0f} s of CPU"

    def mutant_outcome(self, row, located, baseline):
        state, number, current = located
        started = time.time()
        if number is None:
            return row, state, "-", 0.0, "line no longer holds the old text"
        if self.remaining(self.args.test_timeout) <= 0:
            return row, "not-run", "-", 0.0, "wall-clock budget spent"
        moved = "" if state == "ok" else f"{state}; "

        # In CI a row whose proof is recorded for exactly the current inputs
        # is equivalent whatever its test does, so its test is not run: a
        # test cannot kill a mutant that is proved equivalent
        if self.proof_current(row, number):
            return (row, "equivalent", "-", time.time() - started,
                    f"{moved}proof {self.proved[row['id']]} recorded for these inputs; test not run in CI")
        folder = self.args.build_dir / row["id"]
        if folder.exists():
            shutil.rmtree(folder)
        folder.mkdir(parents=True)
        tree = make_tree(folder, row, number, current)

        outcomes = {}
        times = {}
        notes = []
        for spec in self.specs_of(row):
            place = parse_test(spec)["place"]
            timeout = self.remaining(self.args.test_timeout)
            if timeout <= 0:
                outcomes[f"{place}::*"] = "not-run"
                continue
            spec_outcomes, spec_times, seconds, note = run_spec(folder, tree, spec, self.args, self.top, timeout)
            notes.append(f"{place} {seconds:.0f} s" + (f" ({note})" if note else ""))
            outcomes.update({f"{place}::{name}": outcome for name, outcome in spec_outcomes.items()})
            times.update({f"{place}::{name}": took for name, took in spec_times.items()})
        detail = moved + ", ".join(notes)
        seconds = time.time() - started

        def base_of(test):
            place, _, name = test.partition("::")
            return baseline.get(place, {}).get(name, "not-run")

        # Only a reported test failure kills, the testbench's cycle watchdog
        # included; a time-out or a run that left no result decides nothing
        decided = {test: outcome for test, outcome in outcomes.items() if base_of(test) == "passed"}
        killers = sorted((test for test, outcome in decided.items() if outcome == "failed"),
                         key=lambda test: times.get(test, 0))
        if killers:
            if self.args.search:
                detail += "; " + " ".join(f"{test} {times.get(test, 0):.1f} s" for test in killers)
            self.clean(folder)
            return row, "killed", killers[0], seconds, detail
        if any(outcome == "no-build" for outcome in outcomes.values()):
            return row, "no-build", "-", seconds, f"{detail}; see {folder}"
        lost = [test for test, outcome in decided.items() if outcome != "passed"]
        if lost or not outcomes:
            if not elaborates(folder, tree / "rtl", self.parameters, 600):
                return row, "no-build", "-", seconds, f"{detail}; the mutated top level does not elaborate, see {folder / 'lint.log'}"
            lost_text = ", ".join(f"{test} {outcomes[test]}" for test in lost) or "no test ran"
            return row, "undecided", "-", seconds, f"{lost_text}; {detail}; see {folder}"
        failing = [test for test in outcomes if test not in decided]
        if failing:
            known = [test for test in failing if known_name(test) in self.known]
            if known and len(known) == len(failing):
                self.clean(folder)
                return row, "excluded", "-", seconds, f"named test is a known failure; {detail}"
            listed = ", ".join(f"{test} {base_of(test)}" for test in failing)
            return row, "undecided", "-", seconds, f"without the mutant: {listed}; {detail}"

        # Survivor
        if row["id"] in self.waivers:
            self.clean(folder)
            return row, "waived", "-", seconds, f"{self.waivers[row['id']]}; {detail}"
        if self.args.search:
            return row, "survived", "-", seconds, f"no proof run in a search; {detail}"
        if not (PROOFS / f"{row['id']}.eqy").exists():
            return row, "survived", "-", seconds, f"no proof script; {detail}"
        stamp = fingerprint(row, number, self.parameters)
        if self.proved.get(row["id"]) == stamp and not self.args.reprove:
            self.clean(folder)
            return row, "equivalent", "-", seconds, f"proof {stamp} recorded for these inputs; {detail}"
        if self.args.ci:
            return row, "survived", "-", seconds, \
                f"no proof is recorded for the current inputs, run make mutants-prove; {detail}"
        passed, proof = prove(folder, tree, row, self.parameters, self.args.make_jobs,
                              self.remaining(self.args.proof_timeout))
        seconds = time.time() - started
        if passed:
            self.proved[row["id"]] = stamp
            self.clean(folder)
            return row, "equivalent", "-", seconds, f"{proof}, fingerprint {stamp}; {detail}"
        return row, "survived", "-", seconds, f"{proof}; {detail}"

    def prove_only(self, row, located):
        state, number, current = located
        started = time.time()
        if number is None:
            return row, state, "-", 0.0, "line no longer holds the old text"
        folder = self.args.build_dir / row["id"]
        folder.mkdir(parents=True, exist_ok=True)
        tree = make_tree(folder, row, number, current)
        stamp = fingerprint(row, number, self.parameters)
        passed, proof = prove(folder, tree, row, self.parameters, self.args.make_jobs,
                              self.remaining(self.args.proof_timeout))
        if passed:
            self.proved[row["id"]] = stamp
            self.clean(folder)
            return row, "equivalent", "-", time.time() - started, f"{proof}, fingerprint {stamp}"
        self.proved.pop(row["id"], None)
        return row, "unproved", "-", time.time() - started, proof

    def clean(self, folder):
        # A settled row keeps only the files at the top of its folder, its
        # build log among them: its tree, its models and its run folders go,
        # so that a run's disk use does not grow with the number of rows
        if not self.args.keep:
            for entry in folder.iterdir():
                if entry.is_dir() and not entry.is_symlink():
                    shutil.rmtree(entry, ignore_errors=True)


SETTLED = ("killed", "equivalent", "waived", "excluded")


def recorded_seconds():
    # Seconds of each row in the committed results; a proof run's time
    # counts as none, since CI only reads recorded proofs
    seconds = {}
    path = MUTANT_DIR / "results.tsv"
    if path.exists():
        for line in path.read_text().splitlines():
            fields = line.split("\t")
            if line.startswith("#") or len(fields) != 9 or fields[0] == "id":
                continue
            if fields[5] != "equivalent" and fields[7].isdigit():
                seconds[fields[0]] = float(fields[7])
    return seconds


def write_results(path, header, results):
    with open(path, "w") as handle:
        handle.write(f"# Generated by scripts/run_mutants.py: {header}\n")
        handle.write("id\tfile\tline\toperator\ttest\tstatus\tkiller\tseconds\tdetail\n")
        for row, status, killer, seconds, detail in sorted(results, key=lambda item: item[0]["id"]):
            fields = [row["id"], row["file"], row["line"], row["operator"], row["test"], status, killer,
                      f"{seconds:.0f}", detail]
            handle.write("\t".join(fields) + "\n")


def merge_results(path, header, results):
    # Replace the rows of this run in the committed results, keep the others
    lines = {}
    if path.exists():
        for line in path.read_text().splitlines():
            fields = line.split("\t")
            if not line.startswith("#") and len(fields) == 9 and fields[0] != "id":
                lines[fields[0]] = line
    for row, status, killer, seconds, detail in results:
        lines[row["id"]] = "\t".join([row["id"], row["file"], row["line"], row["operator"], row["test"], status,
                                      killer, f"{seconds:.0f}", detail])
    text = "# Generated by scripts/run_mutants.py; each row is from the latest run that included it\n"
    text += f"# Latest run: {len(results)} rows, {header}\n"
    text += "id\tfile\tline\toperator\ttest\tstatus\tkiller\tseconds\tdetail\n"
    path.write_text(text + "".join(lines[key] + "\n" for key in sorted(lines)))


def main():
    parser = argparse.ArgumentParser(description="Apply each mutant to a copy of the RTL and run its test")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--ids", default=None, help="comma-separated mutant ids, default all")
    parser.add_argument("--build", choices=sorted(tb_run.BUILDS), default="test",
                        help="top-level build for top-level tests and proofs")
    parser.add_argument("--build-dir", type=Path,
                        default=Path(os.environ.get("BUILD_DIR", ROOT / "build")) / "mutants")
    parser.add_argument("--jobs", type=int, default=None,
                        help="mutants built and run at once, default one per core this process may use")
    parser.add_argument("--make-jobs", type=int, default=1, help="make and eqy jobs inside each mutant")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--test-timeout", type=int, default=1800, help="seconds for one build and test")
    parser.add_argument("--proof-timeout", type=int, default=3600)
    parser.add_argument("--budget", type=int, default=None,
                        help="wall-clock seconds for the whole run; rows not reached in time fail")
    parser.add_argument("--ci", action="store_true",
                        help="CI mode: one per core, a 900 s budget, recorded proofs only")
    parser.add_argument("--optimize", default=None,
                        help="C++ optimization of unit bench models, default -O0 and -O1 for the"
                             " per-cycle code of the BP benches (none with --search)")
    parser.add_argument("--keep", action="store_true", help="keep each settled mutant's tree, models and run folders")
    parser.add_argument("--base-models", type=Path, default=None,
                        help="folder of make test's top-level models, whose up-to-date ones the baseline uses")
    parser.add_argument("--tests", default=None,
                        help="test specs separated by ';', run instead of each row's test")
    parser.add_argument("--search", action="store_true",
                        help="run every test of the unit benches that hold each row's file, and list the killers")
    parser.add_argument("--reprove", action="store_true", help="run proofs even when one is recorded")
    parser.add_argument("--prove", action="store_true",
                        help="run only the equivalence proofs of the rows that have one, and record them")
    parser.add_argument("--record", action="store_true",
                        help="write dv/mutants/results.tsv and the proof record")
    parser.add_argument("--repoint", action="store_true",
                        help="write moved line numbers and fresh context into the table, and stop")
    parser.add_argument("--prune", action="store_true",
                        help="drop table rows that do not build or whose line is gone")
    args = parser.parse_args()
    signal.signal(signal.SIGTERM, stop)
    signal.signal(signal.SIGINT, stop)
    if args.optimize is None and args.search:
        args.optimize = ""
    cores = len(os.sched_getaffinity(0))
    if args.ci:
        args.jobs = cores
        args.make_jobs = 1
        args.budget = args.budget or 900
        args.proof_timeout = 0
    args.jobs = args.jobs or cores

    # Share compiled objects between the mutant builds, whose generated C++
    # differs only where the mutated module lands; unit benches take their
    # make jobs from BOL_BUILD_JOBS
    os.environ["BOL_BUILD_JOBS"] = str(args.make_jobs)
    if shutil.which("ccache"):
        os.environ.setdefault("CCACHE_DIR", str(args.build_dir.resolve().parent / "ccache"))
        os.environ.update(OBJCACHE="ccache", CCACHE_BASEDIR=str(ROOT), CCACHE_NOHASHDIR="1")

    rows = table.read_table(args.table)
    if args.ids:
        wanted = set(args.ids.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    if not rows:
        say("no mutant to run")
        return 1

    # Find each row's line
    located = {row["id"]: locate(row) for row in rows}
    for row in rows:
        state = located[row["id"]][0]
        if state != "ok":
            say(f"{row['id']} {row['file']}:{row['line']}: {state}")
    if args.repoint:
        return repoint(args.table, rows, located)

    # Check every test name before any run
    run = Run(args)
    try:
        for row in rows:
            for spec in run.specs_of(row):
                parsed = parse_test(spec)
                if parsed["kind"] == "top":
                    top_build_of(parsed, args.build)
    except ValueError as error:
        say(f"bad test name: {error}")
        return 1

    # The simulator runs in the test folder, so every path handed to it is absolute
    args.build_dir = args.build_dir.resolve()
    args.build_dir.mkdir(parents=True, exist_ok=True)
    for name in ["base"] + [row["id"] for row in rows]:
        shutil.rmtree(args.build_dir / name, ignore_errors=True)
    mode = f"CI mode, budget {args.budget} s" if args.ci else "full mode"
    say(f"{len(rows)} mutants, {args.jobs} at once, {mode}, in {args.build_dir}")

    # Unmutated design first, for every named test of a row still in place
    if args.prove:
        rows = [row for row in rows if (PROOFS / f"{row['id']}.eqy").exists()]
        job = run.prove_only
    else:
        live = [row for row in rows if located[row["id"]][1] is not None
                and not run.proof_current(row, located[row["id"]][1])]
        baseline = run.baseline([spec for row in live for spec in run.specs_of(row)])

        def job(row, located_row):
            return run.mutant(row, located_row, baseline)

    # Mutants, the longest of the last recorded run first, so that few cores
    # are not left waiting on one long row at the end
    recorded = recorded_seconds()
    results = []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        order = sorted(rows, key=lambda row: -recorded.get(row["id"], 0.0))

        # A top-level model of a mutant is cheap only once ccache holds the
        # unchanged C++ of its kind, so the longest row of each top-level
        # build starts first, the unit rows after it, and the other rows of
        # that build last, when the first has filled the cache
        def top_build(row):
            kinds = {top_build_of(parsed, args.build) for parsed in map(parse_test, run.specs_of(row))
                     if parsed["kind"] == "top"}
            return min(kinds) if kinds else None

        first = {}
        for row in order:
            first.setdefault(top_build(row), row["id"])
        first.pop(None, None)
        leaders = [row for row in order if row["id"] in first.values()]
        units = [row for row in order if top_build(row) is None]
        order = leaders + units + [row for row in order if row not in leaders and row not in units]
        futures = [pool.submit(job, row, located[row["id"]]) for row in order]
        for future in futures:
            row, status, killer, seconds, detail = future.result()
            results.append((row, status, killer, seconds, detail))
            by = f" by {killer}" if status == "killed" else ""
            say(f"{row['id']} {row['file']}:{row['line']} {row['operator']}: {status}{by}, {seconds:.0f} s ({detail})")
    wall = time.time() - run.start

    # Record and summarize
    header = f"{mode}, {args.build} build, seed {args.seed}, wall time {wall:.0f} s"
    record = args.build_dir / "results.tsv"
    write_results(record, header, results)
    if args.record or args.prove:
        write_proved(run.proved)
    if args.record:
        merge_results(MUTANT_DIR / "results.tsv", header, results)
    counts = {}
    for _, status, _, _, _ in results:
        counts[status] = counts.get(status, 0) + 1
    say("summary: " + ", ".join(f"{count} {status}" for status, count in sorted(counts.items())))
    children = resource.getrusage(resource.RUSAGE_CHILDREN)
    own = resource.getrusage(resource.RUSAGE_SELF)
    cpu = children.ru_utime + children.ru_stime + own.ru_utime + own.ru_stime
    say(f"wall time {wall:.0f} s, {cpu:.0f} s of CPU, results in {record}")
    if args.prune:
        gone = {row["id"] for row, status, _, _, _ in results if status in ("no-build", "line-gone")}
        if gone:
            kept = [row for row in table.read_table(args.table) if row["id"] not in gone]
            table.write_table(args.table, kept)
            say(f"dropped {', '.join(sorted(gone))} from {args.table}")
    unsettled = [row["id"] for row, status, _, _, _ in results if status not in SETTLED]
    if unsettled:
        say(f"FAILED: {', '.join(unsettled)} neither killed, proved equivalent nor waived")
        return 1
    say("passed: every mutant is killed, proved equivalent or waived")
    return 0


def repoint(path, rows, located):
    # Trust a line that still holds the row's text, else the located line
    ambiguous = []
    updated = {}
    for row in rows:
        state, number, _ = located[row["id"]]
        lines = (ROOT / "rtl" / row["file"]).read_text().splitlines() if (ROOT / "rtl" / row["file"]).exists() else []
        recorded = int(row["line"])
        if recorded <= len(lines) and table.normalize(lines[recorded - 1]) == table.normalize(row["old"]):
            number = recorded
        if number is None:
            if state.startswith("line-ambiguous"):
                ambiguous.append(row["id"])
            continue
        updated[row["id"]] = (str(number), table.line_context(lines, number))
    all_rows = table.read_table(path)
    for row in all_rows:
        if row["id"] in updated:
            row["line"], row["context"] = updated[row["id"]]
    table.write_table(path, all_rows)
    say(f"re-pointed {len(updated)} rows in {path}")
    if ambiguous:
        say(f"{', '.join(ambiguous)}: set the line number by hand, then run --repoint again")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
