#!/usr/bin/env python3
# Formal proof runs

import argparse
import os
import re
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
FORMAL_DIR = ROOT / "dv" / "formal"


def read_tasks(sby_file):
    """Return (task, mode, depth, engine, expect) for every task of a job file."""
    section = None
    names = []
    lines = {}
    for raw in sby_file.read_text().splitlines():
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        match = re.fullmatch(r"\[(\w+)\]", line)
        if match:
            section = match.group(1)
            continue
        if section == "tasks":
            names.append(line.split()[0])
        elif section in ("options", "engines"):
            lines.setdefault(section, []).append(line)

    def pick(section, task):
        # Keep the lines for this task and the untagged ones
        kept = []
        for line in lines.get(section, []):
            match = re.match(r"(\w+):\s*(.*)", line)
            if match and (not names or match.group(1) in names):
                if match.group(1) == task:
                    kept.append(match.group(2))
            else:
                kept.append(line)
        return kept

    tasks = []
    for task in names or [None]:
        options = dict(line.split(None, 1) for line in pick("options", task))
        engine = " ".join(pick("engines", task))
        tasks.append((task, options.get("mode", "?"), options.get("depth", "20"), engine,
                      options.get("expect", "pass")))
    return tasks


def run_task(job, build_dir, timeout):
    """Run one task and return its line of the summary and whether it passed."""
    sby_file, task, mode, depth, engine, expect = job
    name = sby_file.stem + (f"_{task}" if task else "")
    work_dir = build_dir / name
    command = ["sby", "-f", "-d", str(work_dir), str(sby_file)] + ([task] if task else [])
    print(f"formal: start {name} ({mode}, {engine})", flush=True)
    start = time.monotonic()
    with open(build_dir / f"{name}.log", "w") as log:
        process = subprocess.Popen(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
            timed_out = False
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGTERM)
            process.wait()
            code = None
            timed_out = True
    seconds = time.monotonic() - start
    status_file = work_dir / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
    if timed_out:
        status = "TIMEOUT"
    bound = "unbounded" if mode == "prove" else f"depth {depth}"
    if mode == "prove" and status == "PASS":
        # A proof that sby reports as passed closed by induction or PDR
        bound = "unbounded"
    if expect == "fail":
        # A reach task asserts that its point is never reached, so its
        # failure is the reach and a pass means the point is out of reach.
        result = "REACHED" if status == "FAIL" and code == 0 else f"NOT REACHED ({status})"
    elif mode == "cover" and status == "PASS":
        result = "EVERY COVER REACHED"
    else:
        result = status
    passed = code == 0 and not timed_out
    line = f"{name:28s} {mode:6s} {bound:10s} {result:22s} {seconds:7.0f} s"
    print(f"formal: {'done' if passed else 'FAILED'} {line}", flush=True)
    return line, passed, reached_steps(build_dir / f"{name}.log") if mode == "cover" else {}


def reached_steps(log_path):
    """Return the step at which each cover of a cover task was first reached.

    The summary lists only the first five traces, so the engine's own lines
    are read too.
    """
    steps = {}
    text = log_path.read_text(errors="replace") if log_path.exists() else ""
    summary = re.finditer(r"reached cover statement (\S+) at \S+ step (\d+)", text)
    engine = re.finditer(r"Reached cover statement in step (\d+) at \S+: (\S+)", text)
    found = [(m.group(1), m.group(2)) for m in summary] + [(m.group(2), m.group(1)) for m in engine]
    for full_name, step in found:
        name = full_name.rsplit(".", 1)[-1]
        steps[name] = min(int(step), steps.get(name, int(step)))
    return steps


def covers_within_bounds(jobs, results):
    """Check that a job's covers are reached inside the depth of its bounded proof.

    A bounded proof says nothing about the events past its depth, so every
    cover of a cover task must be reached at a step that the job's bounded
    proof checks (steps 0 to depth - 1). A cover task pairs with the proof
    task of the same name with prove for cover (cover_full with prove_full),
    or with the job's only bounded proof.
    """
    lines = []
    failed = 0
    bounds = {}
    for job in jobs:
        sby_file, task, mode, depth, _, _ = job
        if mode == "bmc":
            bounds.setdefault(sby_file, {})[task] = int(depth)
    for job, (_, passed, steps) in zip(jobs, results):
        sby_file, task, mode, _, _, _ = job
        if mode != "cover" or sby_file not in bounds or not passed:
            continue
        proofs = bounds[sby_file]
        pair = (task or "").replace("cover", "prove")
        if pair in proofs:
            bound = proofs[pair]
        elif len(proofs) == 1:
            bound = next(iter(proofs.values()))
        else:
            continue
        if not steps:
            lines.append(f"{sby_file.stem}: no reached cover found in the cover log")
            failed += 1
            continue
        for name, step in sorted(steps.items(), key=lambda item: item[1]):
            inside = step < bound
            failed += 0 if inside else 1
            where = "inside" if inside else "OUTSIDE"
            lines.append(f"{sby_file.stem}: cover {name} at step {step}, {where} the proof depth {bound}")
    return lines, failed


def main():
    parser = argparse.ArgumentParser(description="Run every formal task under dv/formal.")
    parser.add_argument("--build-dir", default=str(ROOT / "build" / "formal"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=int(os.environ.get("FORMAL_TIMEOUT", "3600")))
    parser.add_argument("--only", action="append", default=[],
                        help="run only the job files whose name contains this text")
    parser.add_argument("--task", action="append", default=[],
                        help="run only this task, named as in the summary (bol_hash_set_prove)")
    args = parser.parse_args()

    build_dir = Path(args.build_dir)
    build_dir.mkdir(parents=True, exist_ok=True)
    jobs = []
    for sby_file in sorted(FORMAL_DIR.glob("*.sby")):
        if args.only and not any(text in sby_file.stem for text in args.only):
            continue
        for task, mode, depth, engine, expect in read_tasks(sby_file):
            name = sby_file.stem + (f"_{task}" if task else "")
            if args.task and name not in args.task:
                continue
            jobs.append((sby_file, task, mode, depth, engine, expect))
    if not jobs:
        print("formal: no task found")
        return 1

    # Fail on a named task that no job file holds
    names = {job[0].stem + (f"_{job[1]}" if job[1] else "") for job in jobs}
    unknown = sorted(set(args.task) - names)
    if unknown:
        print(f"formal: no such task: {' '.join(unknown)}")
        return 1

    # Start the longest jobs first so that they overlap the short ones
    jobs.sort(key=lambda job: job[0].stem != "bol_lane")
    print(f"formal: {len(jobs)} tasks, {args.jobs} at a time, time-out {args.timeout} s", flush=True)
    start = time.monotonic()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda job: run_task(job, build_dir, args.timeout), jobs))

    print("formal: summary")
    for line, _, _ in results:
        print(f"  {line}")
    failed = sum(1 for _, passed, _ in results if not passed)
    cover_lines, outside = covers_within_bounds(jobs, results)
    for line in cover_lines:
        print(f"  {line}")
    print(f"formal: {len(results) - failed} passed, {failed} failed, {outside} covers past their proof depth"
          f" in {time.monotonic() - start:.0f} s")
    return 1 if failed or outside else 0


if __name__ == "__main__":
    sys.exit(main())
