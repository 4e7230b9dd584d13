#!/usr/bin/env python3
# Verilator build and cocotb run of bol_top

import argparse
import ast
import hashlib
import json
import os
import shlex
import subprocess
import sys
import time
from pathlib import Path

TB_DIR = Path(__file__).resolve().parent
DV_DIR = TB_DIR.parent
ROOT = DV_DIR.parent
RTL_LIST = ROOT / "rtl" / "bol_lean.f"
FULL_LIST = ROOT / "rtl" / "bol_full.f"
MACRO_LIST = ROOT / "rtl" / "bol_sim.f"
CHECKER_LIST = DV_DIR / "sva" / "checkers.f"
BP_CHECKER_LIST = DV_DIR / "sva" / "checkers_bp.f"
DEFAULT_BUILD_DIR = str(ROOT / "build" / "tb")

BUILDS = {
    "full": {"MAX_QUBITS": 2048, "MAX_GENS": 1024, "NUM_ENGINES": 4, "HAS_BP": 0, "HAS_READOUT": 0},
    "test": {"MAX_QUBITS": 512, "MAX_GENS": 256, "NUM_ENGINES": 2, "HAS_BP": 0, "HAS_READOUT": 0},
    "bp": {"MAX_QUBITS": 512, "MAX_GENS": 256, "NUM_ENGINES": 2, "HAS_BP": 1, "HAS_READOUT": 1, "MAX_LOGICALS": 64,
           "HAS_SOFT": 1},
    "full_bp": {
        "MAX_QUBITS": 2048,
        "MAX_GENS": 1024,
        "NUM_ENGINES": 4,
        "HAS_BP": 1,
        "HAS_READOUT": 1,
        "MAX_LOGICALS": 256,
        "HAS_SOFT": 1,
    },
}

# Builds with BP take the full file list and the BP checkers
FILE_LISTS = {"bp": (FULL_LIST, BP_CHECKER_LIST), "full_bp": (FULL_LIST, BP_CHECKER_LIST)}

# Suites: the use cases alone, or every test module in this folder
SUITES = {
    "usecases": ["test_usecases"],
    "ci": None,
}
DEFAULT_TEST_BUILD = "test"

LANE_PROBES = ["commit_start", "epoch_start", "collector_overflow", "bp_iteration_start"]

COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", str(DV_DIR / "cover" / "coverage.vlt"),
                  str(DV_DIR / "cover" / "top.vlt")]

VERILATOR_FLAGS = [
    "--assert",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
]


def say(message):
    print(f"run.py: {message}", flush=True)


# File lists


def read_file_list(list_path):
    # Paths in a list are taken relative to the list's folder, else to the repository
    sources = []
    includes = []
    options = []
    tokens = []
    for line in list_path.read_text().splitlines():
        line = line.split("//")[0].split("#")[0].strip()
        if line:
            tokens.extend(shlex.split(line))

    def resolve(name):
        for base in (list_path.parent, ROOT, Path.cwd()):
            candidate = (base / name).resolve()
            if candidate.exists():
                return candidate
        raise SystemExit(f"run.py: {list_path}: cannot find {name}")

    index = 0
    while index < len(tokens):
        token = tokens[index]
        if token.startswith("+incdir+"):
            for name in token[len("+incdir+") :].split("+"):
                if name:
                    includes.append(resolve(name))
        elif token in ("-f", "-F"):
            index += 1
            nested_sources, nested_includes, nested_options = read_file_list(resolve(tokens[index]))
            sources += nested_sources
            includes += nested_includes
            options += nested_options
        elif token.startswith("-I"):
            includes.append(resolve(token[2:]))
        elif token.startswith("+define+") or token.startswith("-D"):
            options.append(token)
        elif token.startswith("-") or token.startswith("+"):
            options.append(token)
        else:
            sources.append(resolve(token))
        index += 1
    return sources, includes, options


# Test discovery


def is_cocotb_test(function):
    for decorator in function.decorator_list:
        target = decorator.func if isinstance(decorator, ast.Call) else decorator
        if isinstance(target, ast.Attribute) and target.attr == "test":
            return True
    return False


def module_settings(tree, name):
    for node in tree.body:
        if isinstance(node, ast.Assign) and any(
            isinstance(target, ast.Name) and target.id == name for target in node.targets
        ):
            return ast.literal_eval(node.value)
    return {}


def module_tests(module):
    # A module may name each test's build in TEST_BUILDS (default the test-size
    # build) and its simulator plusargs in TEST_PLUSARGS
    path = TB_DIR / f"{module}.py"
    if not path.exists():
        raise FileNotFoundError(f"{path} does not exist")
    tree = ast.parse(path.read_text())
    builds = module_settings(tree, "TEST_BUILDS")
    plusargs = module_settings(tree, "TEST_PLUSARGS")
    tests = [
        node.name
        for node in tree.body
        if isinstance(node, (ast.AsyncFunctionDef, ast.FunctionDef)) and is_cocotb_test(node)
    ]
    for name, build_name in builds.items():
        if name not in tests or build_name not in BUILDS:
            raise ValueError(f"{module}: TEST_BUILDS entry {name}: {build_name} is not a test and build")
    for name in plusargs:
        if name not in tests:
            raise ValueError(f"{module}: TEST_PLUSARGS entry {name} is not a test")
    return [
        (builds.get(name, DEFAULT_TEST_BUILD), tuple(plusargs.get(name, ())), name) for name in tests
    ]


def make_plan(modules, testcases, forced_build):
    # One run per module, build and plusarg set, holding its tests in file order
    plan = []
    wanted = set(testcases) if testcases else None
    for module in modules:
        groups = {}
        for build_name, plusargs, name in module_tests(module):
            if wanted is not None and name not in wanted:
                continue
            groups.setdefault((forced_build or build_name, plusargs), []).append(name)
        if wanted is not None:
            found = {name for names in groups.values() for name in names}
            missing = wanted - found
            if missing and len(modules) == 1:
                raise ValueError(f"{module} has no test named {', '.join(sorted(missing))}")
        for build_name, plusargs in sorted(groups, key=lambda key: (key[0] != "test", key)):
            plan.append((build_name, plusargs, module, groups[(build_name, plusargs)]))
    return plan


# Build


def build(build_name, build_root, use_checkers, waves, coverage, check_only=False):
    # Coverage quadruples the generated model, so it gets a build of its own.
    # With check_only, return the build only if it is up to date, else None.
    build_dir = build_root / (f"{build_name}_cov" if coverage else build_name)
    if check_only and not (build_dir / "build.stamp").exists():
        return None
    build_dir.mkdir(parents=True, exist_ok=True)
    rtl_list, checker_list = FILE_LISTS.get(build_name, (RTL_LIST, CHECKER_LIST))
    if not rtl_list.exists():
        raise SystemExit(f"run.py: {rtl_list} is missing, nothing to build")
    sources, includes, options = read_file_list(rtl_list)

    # Simulation models of the RAM macros
    if MACRO_LIST.exists():
        macro_sources, macro_includes, macro_options = read_file_list(MACRO_LIST)
        sources += macro_sources
        includes += macro_includes
        options += macro_options
    if use_checkers:
        if not checker_list.exists():
            raise SystemExit(
                f"run.py: {checker_list} is missing; pass --no-checkers to run without assertions"
            )
        checker_sources, checker_includes, checker_options = read_file_list(checker_list)
        sources += checker_sources
        includes += checker_includes
        options += checker_options
    includes.append(ROOT / "rtl")

    import cocotb_tools.config as cocotb_config

    # Ports of the top, and the lane pulses that the collector figures read
    control_file = build_dir / "ports.vlt"
    control_lines = ["`verilator_config", 'public_flat_rw -module "bol_top" -var "*"']
    control_lines += [f'public_flat_rw -module "bol_lane" -var "{name}"' for name in LANE_PROBES]
    control_file.write_text("\n".join(control_lines) + "\n")
    parameters = [f"-G{name}={value}" for name, value in BUILDS[build_name].items()]

    # Model threads spin while they wait, so they pay off only on idle cores
    # and slow everything down when several suites share the machine
    threads = int(os.environ.get("BOL_SIM_THREADS", "1"))
    command = (
        [
            "verilator",
            "-cc",
            "--exe",
            "-Mdir",
            str(build_dir),
            "--top-module",
            "bol_top",
            "--vpi",
            "--prefix",
            "Vtop",
            "-o",
            "bol_top",
            "-LDFLAGS",
            f"-Wl,-rpath,{cocotb_config.libs_dir} -L{cocotb_config.libs_dir} -lcocotbvpi_verilator",
        ]
        + VERILATOR_FLAGS
        + (["--threads", str(threads)] if threads > 1 else [])
        + (COVERAGE_FLAGS if coverage else [])
        + (["--trace"] if waves else [])
        + parameters
        + [f"-I{path}" for path in includes]
        + options
        + [str(cocotb_config.share_dir / "lib" / "verilator" / "verilator.cpp"), str(control_file)]
        + [str(path) for path in sources]
    )

    # Compile the per-cycle code at -O1, which took less than half the time
    # of the default -Os on the largest files of the full-size model
    optimize = os.environ.get("BOL_OPT_FAST", "-O1")

    # Rebuild only when a source, the command or the optimization changed
    digest = hashlib.sha256(json.dumps(command + [optimize]).encode())
    digest.update(control_file.read_bytes())
    if coverage:
        for path in COVERAGE_FLAGS[2:]:
            digest.update(Path(path).read_bytes())
    for path in sorted(set(sources)) + sorted(
        item for folder in includes for item in Path(folder).glob("*.vh")
    ):
        digest.update(str(path).encode())
        digest.update(path.read_bytes())
    stamp = build_dir / "build.stamp"
    binary = build_dir / "bol_top"
    if binary.exists() and stamp.exists() and stamp.read_text() == digest.hexdigest():
        say(f"{build_name} build is up to date in {build_dir}")
        return build_dir
    if check_only:
        return None

    say(
        f"building {build_name} ({' '.join(parameters)}{', coverage' if coverage else ''}) in {build_dir}"
    )
    start = time.time()
    log_path = build_dir / "build.log"
    with open(log_path, "w") as log:
        log.write(shlex.join(command) + "\n")
        log.flush()
        result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT)
        if result.returncode == 0:
            jobs = os.environ.get("BOL_BUILD_JOBS", str(len(os.sched_getaffinity(0))))
            result = subprocess.run(
                ["make", "-j", jobs, "-C", str(build_dir), "-f", "Vtop.mk", f"VM_TRACE={int(waves)}",
                 f"OPT_FAST={optimize}"],
                stdout=log,
                stderr=subprocess.STDOUT,
            )
    if result.returncode != 0:
        tail = log_path.read_text().splitlines()[-40:]
        print("\n".join(tail))
        raise SystemExit(f"run.py: {build_name} build failed, see {log_path}")
    stamp.write_text(digest.hexdigest())
    say(f"{build_name} build done in {time.time() - start:.0f} s")
    return build_dir


# Run


def run_tests(
    build_name, build_dir, module, testcase, seed, waves, tag, plusargs=(), coverage=False, expected=0,
    run_root=None,
):
    from cocotb_tools.check_results import get_results
    from cocotb_tools.runner import get_runner

    for path in (str(TB_DIR), str(DV_DIR)):
        if path not in sys.path:
            sys.path.insert(0, path)
    test_dir = (run_root or build_dir) / f"run_{tag}"
    test_dir.mkdir(parents=True, exist_ok=True)
    results = test_dir / "results.xml"
    coverage_file = test_dir / "coverage.dat"
    for stale in (results, coverage_file):
        if stale.exists():
            stale.unlink()
    runner = get_runner("verilator")
    count = len(testcase.split(",")) if testcase else "all"
    say(f"running {module} ({count} tests) on the {build_name} build, seed {seed}")
    start = time.time()
    try:
        runner.test(
            test_module=module,
            hdl_toplevel="bol_top",
            hdl_toplevel_lang="verilog",
            build_dir=build_dir,
            test_dir=test_dir,
            testcase=testcase,
            seed=seed,
            waves=waves,
            results_xml=str(results),
            plusargs=([f"+verilator+coverage+file+{coverage_file}"] if coverage else []) + list(plusargs),
            extra_env={"BOL_BUILD": build_name, "BOL_SEED": str(seed)},
        )
    except SystemExit as stop:
        say(f"simulator exited with {stop.code}")
    except RuntimeError as problem:
        say(f"simulator failed: {problem}")
    elapsed = time.time() - start
    try:
        total, failed = get_results(results)
    except RuntimeError as problem:
        say(str(problem))
        return False, 0, 0
    if total == 0:
        say(f"{module}: no test ran")
        return False, 0, 0
    if expected and total < expected:
        say(f"{module}: {total} of {expected} tests reported, the simulation ended early")
        return False, expected, failed + expected - total
    say(f"{module} on {build_name}: {total - failed} passed, {failed} failed in {elapsed:.0f} s")
    return failed == 0, total, failed


def main():
    parser = argparse.ArgumentParser(description="Build bol_top with Verilator and run cocotb tests")
    parser.add_argument(
        "--build", choices=sorted(BUILDS), default=None, help="force one build for every test"
    )
    parser.add_argument("--only-build", choices=sorted(BUILDS), default=None,
                        help="run only the tests that their modules put on this build")
    parser.add_argument("--module", action="append", default=[], help="test module, repeatable")
    parser.add_argument("--testcase", default=None, help="comma-separated test names")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--suite", choices=sorted(SUITES), default=None)
    parser.add_argument("--build-only", action="store_true")
    parser.add_argument("--no-checkers", action="store_true", help="leave out the bound checkers")
    parser.add_argument("--waves", action="store_true")
    parser.add_argument(
        "--coverage", action="store_true", help="use the coverage builds and keep each run's data"
    )
    parser.add_argument("--exclude-module", action="append", default=[], help="leave out this module, repeatable")
    parser.add_argument("--run-dir", default=None, help="folder of the run folders, default the build's own")
    parser.add_argument("--plusarg", action="append", default=[], help="simulator plusarg, repeatable")
    args = parser.parse_args()

    build_root = Path(os.environ.get("BUILD_DIR", DEFAULT_BUILD_DIR)).resolve()
    use_checkers = not args.no_checkers
    if not use_checkers:
        say("WARNING: bound checkers left out, assertions do not run")

    # Select modules and tests
    if args.suite:
        modules = SUITES[args.suite] or sorted(path.stem for path in TB_DIR.glob("test_*.py"))
    else:
        modules = args.module or ["test_usecases"]
    modules = [module for module in modules if module not in args.exclude_module]
    testcases = [name.strip() for name in args.testcase.split(",")] if args.testcase else None
    try:
        plan = make_plan(modules, testcases, args.build)
        if args.only_build:
            plan = [item for item in plan if item[0] == args.only_build]
    except (FileNotFoundError, ValueError, SyntaxError) as problem:
        say(f"cannot plan the run: {problem}")
        print("0 passed, 1 failed", flush=True)
        return 1
    if not plan:
        say("no test selected")
        print("0 passed, 1 failed", flush=True)
        return 1
    for build_name, plusargs, module, names in plan:
        extra = f" with {' '.join(plusargs)}" if plusargs else ""
        say(f"plan: {module} on the {build_name} build{extra}: {', '.join(names)}")

    built = {}
    outcomes = []
    run_root = Path(args.run_dir).resolve() if args.run_dir else None
    for index, (build_name, plusargs, module, names) in enumerate(plan):
        if build_name not in built:
            built[build_name] = build(build_name, build_root, use_checkers, args.waves, args.coverage)
        if args.build_only:
            continue
        tag = f"{module}_{build_name}" + (f"_{index}" if plusargs else "")
        passed, total, failed = run_tests(
            build_name,
            built[build_name],
            module,
            ",".join(names),
            args.seed,
            args.waves,
            tag,
            list(plusargs) + args.plusarg,
            args.coverage,
            len(names),
            run_root,
        )
        outcomes.append((build_name, tag, passed, total, failed))

    if args.build_only:
        return 0
    if args.coverage:
        say("coverage data is in each run folder, dv/cover/report.py merges and gates it")

    print("run.py: summary", flush=True)
    for build_name, tag, passed, total, failed in outcomes:
        print(f"  {'PASS' if passed else 'FAIL'}  {tag}  ({total - failed}/{total})")
    total_passed = sum(total - failed for _, _, _, total, failed in outcomes)
    total_failed = sum(failed if total else 1 for _, _, _, total, failed in outcomes)
    print(f"{total_passed} passed, {total_failed} failed", flush=True)
    return 0 if all(passed for _, _, passed, _, _ in outcomes) else 1


if __name__ == "__main__":
    sys.exit(main())
