#!/usr/bin/env python3
# Soft reliability benefit study

import argparse
import os
import sys
import time

# Keep every worker on one thread, so the process count bounds the cores used
for variable in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS", "NUMBA_NUM_THREADS"):
    os.environ.setdefault(variable, "1")

import numpy as np  # noqa: E402

if __package__ in (None, ""):
    sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import codes, noise, tables, window, window_study  # noqa: E402

CODE = "hgp16"
ROUNDS = 10
MIN_SHOTS = 2000
MIN_HARD_FAILURES = 100
SEED = 2026
CHUNK = 200
POINT_BUDGET = 2400.0
PHENOMENOLOGICAL = "phenomenological"
CIRCUIT = "circuit"

# Points as (noise, p, q); circuit-level noise flips each reading with p
POINTS = (
    (PHENOMENOLOGICAL, 0.003, 0.003),
    (PHENOMENOLOGICAL, 0.001, 0.003),
    (PHENOMENOLOGICAL, 0.002, 0.002),
    (CIRCUIT, 0.0002, 0.0002),
    (CIRCUIT, 0.0005, 0.0005),
    (CIRCUIT, 0.001, 0.001),
)
WINDOWS = (1, 2)

# Benefit target: soft failed shots at most this ratio of hard ones, per (noise, p, q, W)
TARGETS = {
    (PHENOMENOLOGICAL, 0.003, 0.003, 1): 0.5,
    (PHENOMENOLOGICAL, 0.001, 0.003, 1): 0.5,
    (PHENOMENOLOGICAL, 0.003, 0.003, 2): 0.85,
}

SETTINGS = [(depth, soft) for depth in WINDOWS for soft in (False, True)]

# Worker state, set once per process
_STATE = {}


def _setup(schedules):
    code = codes.named_code(CODE)
    _STATE["code"] = code
    _STATE["tables"] = [tables.lane_tables(*code.lane_matrices(lane), code.n) for lane in (0, 1)]
    _STATE["checkers"] = [window_study.StabilizerCheck(code.lane_matrices(lane)[0]) for lane in (0, 1)]
    _STATE["logicals"] = [operators.astype(np.int64) for operators in noise.logical_operators(code)]
    _STATE["schedules"] = schedules
    _STATE["circuits"] = {}


def _shots(point_index, kind, p, q, chunk, count, seed):
    # Both lanes of one chunk, with flips and classes on every syndrome reading
    code = _STATE["code"]
    if kind == PHENOMENOLOGICAL:
        rng = np.random.default_rng([seed, point_index, chunk])
        return noise.soft_phenomenological_shots(code, ROUNDS, p, q, count, rng)
    lanes = []
    for lane in (0, 1):
        key = (p, lane)
        if key not in _STATE["circuits"]:
            _STATE["circuits"][key] = noise.memory_circuit(code, noise.BASIS_OF_LANE[lane], ROUNDS, p,
                                                           ancilla_noise=False)
        exact = noise.sample_memory(_STATE["circuits"][key], count, noise.stim_seed(seed, point_index, lane, chunk))
        rng = np.random.default_rng([seed, point_index, lane, chunk, 1])
        lanes.append(noise.add_soft_readings(exact, p, rng))
    return lanes


def _task(task):
    # One chunk of shots at one point, decoded hard and soft at W = 1 and 2
    point_index, kind, p, q, chunk, count, seed = task
    started = time.monotonic()
    lanes = _shots(point_index, kind, p, q, chunk, count, seed)
    llr_table = noise.study_table(p)
    results = {}
    for depth, soft in SETTINGS:
        failed = np.zeros(count, dtype=bool)
        disagree = 0
        for lane in (0, 1):
            lane_tables = _STATE["tables"][lane]
            shots = lanes[lane]
            corrected = window_study.run_lane(lane_tables, shots.syndromes, shots.data, depth,
                                              _STATE["schedules"][lane], window.BP_NEWER,
                                              classes=shots.classes if soft else None,
                                              llr_table=llr_table if soft else None)
            stabilizer = _STATE["checkers"][lane].stabilizers(corrected)
            clean = ~(((corrected.astype(np.int64) @ lane_tables.checks.T.astype(np.int64)) & 1).any(axis=1))
            flipped = ((corrected.astype(np.int64) @ _STATE["logicals"][lane].T) & 1).any(axis=1)
            # With a zero residual syndrome, galois and the parities must agree
            disagree += int((clean & (stabilizer == flipped)).sum())
            failed |= ~stabilizer
        results[(depth, soft)] = (int(failed.sum()), disagree)
    return point_index, chunk, count, results, time.monotonic() - started


def point_label(point):
    kind, p, q = point
    if kind == CIRCUIT:
        return f"circuit p {p:.2%}"
    return f"phen. p {p:.2%} q {q:.2%}"


def needs_more(totals, point, shots, min_shots, budget_spent, budget):
    # A point runs to at least min_shots shots, a target point also until
    # hard BP has failed MIN_HARD_FAILURES times at each W with a target there
    if shots < min_shots:
        return True
    if budget_spent >= budget:
        return False
    for depth in WINDOWS:
        if point + (depth,) in TARGETS and totals[(depth, False)] < MIN_HARD_FAILURES:
            return True
    return False


def main():
    parser = argparse.ArgumentParser(
        description="Logical failures of hard and soft BP at W = 1 and 2",
        epilog="A shot fails when the residual of its final readout in either lane, after the decode, lies outside "
               "the stabilizer space. Exit status 1 when galois and the logical parities disagree, 2 when a target "
               "is missed, 3 when a target point could not reach its shot count within the budget.")
    parser.add_argument("--shots", type=int, default=MIN_SHOTS, help="least shots per point")
    parser.add_argument("--processes", type=int, default=2, help="worker processes, the cores used")
    parser.add_argument("--points", type=int, nargs="+", default=list(range(len(POINTS))),
                        help="indices into the point list")
    parser.add_argument("--chunk", type=int, default=CHUNK, help="shots per task")
    parser.add_argument("--seed", type=int, default=SEED)
    parser.add_argument("--budget", type=float, default=POINT_BUDGET,
                        help="seconds per point, its decoding time over the process count, after which a target point "
                             "stops short")
    parser.add_argument("--cache", default=None, help="folder that keeps the compiled BP schedules")
    arguments = parser.parse_args()

    def log(message):
        print(message, flush=True)

    min_shots = arguments.shots
    if arguments.processes < 1 or arguments.shots < 1 or arguments.processes > 2:
        parser.error("shots must be positive and processes 1 or 2")
    points = [POINTS[index] for index in arguments.points]
    schedules = window_study.compile_schedules(arguments.cache, log)
    log(f"{CODE}, {ROUNDS} rounds and a readout per shot, BP at its reset registers, the study table, W = 1 and 2, "
        f"hard and soft, {len(points)} points on {arguments.processes} processes")
    for point in points:
        log(f"{point_label(point)}: study table {noise.study_table(point[1])}, "
            f"U = {noise.units_per_nat(point[1]):.4f} units per nat")

    # Run the tasks in waves, adding chunks where a point needs more
    import multiprocessing

    pool = None
    if arguments.processes > 1:
        pool = multiprocessing.get_context("fork").Pool(arguments.processes, initializer=_setup,
                                                        initargs=(schedules,))
    else:
        _setup(schedules)
    totals = {point: {setting: 0 for setting in SETTINGS} for point in points}
    shots = {point: 0 for point in points}
    chunks = {point: 0 for point in points}
    seconds = {point: 0.0 for point in points}
    disagreements = 0
    started = time.monotonic()
    done = 0
    try:
        while True:
            tasks = []
            for index, point in enumerate(points):
                spent = seconds[point] / arguments.processes
                if not needs_more(totals[point], point, shots[point], min_shots, spent, arguments.budget):
                    continue
                if shots[point] < min_shots:
                    wanted = min_shots - shots[point]
                else:
                    # Estimate the shots for the missing hard failures, with a tenth to spare
                    rate = min(totals[point][(depth, False)] / shots[point] for depth in WINDOWS
                               if point + (depth,) in TARGETS)
                    missing = max(MIN_HARD_FAILURES - min(totals[point][(depth, False)] for depth in WINDOWS
                                                          if point + (depth,) in TARGETS), 1)
                    wanted = int(missing / max(rate, 1e-4) * 1.1) + 1
                for first in range(0, wanted, arguments.chunk):
                    count = min(arguments.chunk, wanted - first)
                    kind, p, q = point
                    tasks.append((arguments.points[index], kind, p, q, chunks[point], count, arguments.seed))
                    chunks[point] += 1
            if not tasks:
                break
            log(f"wave of {len(tasks)} tasks")
            stream = pool.imap_unordered(_task, tasks) if pool is not None else map(_task, tasks)
            lookup = {arguments.points[index]: point for index, point in enumerate(points)}
            for point_index, chunk, count, results, spent in stream:
                point = lookup[point_index]
                shots[point] += count
                seconds[point] += spent
                for setting, (failed, disagree) in results.items():
                    totals[point][setting] += failed
                    disagreements += disagree
                done += 1
                elapsed = time.monotonic() - started
                log(f"task {done}: {point_label(point)} chunk {chunk} of {count} shots in {spent:.1f} s, "
                    f"{elapsed:.0f} s elapsed; point at {shots[point]} shots, hard/soft failures "
                    + ", ".join(f"W{depth} {totals[point][(depth, False)]}/{totals[point][(depth, True)]}"
                                for depth in WINDOWS))
    finally:
        if pool is not None:
            pool.close()
            pool.join()
    elapsed = time.monotonic() - started

    # Print the table and judge the targets
    log("")
    log(f"Logical failures, {CODE}, {ROUNDS} rounds and a readout, hard and soft BP, {elapsed:.0f} s on "
        f"{arguments.processes} processes")
    log(f"hard, soft: shots failed in either lane; ratio: soft over hard; shots/min: shots per minute of decoding "
        f"on {arguments.processes} processes")
    log(f"{'point':<28} {'W':>2} {'shots':>6} {'hard':>6} {'soft':>6} {'ratio':>6} {'target':>7} {'verdict':>8} "
        f"{'shots/min':>9}")
    verdicts = []
    short = False
    for point in points:
        per_minute = shots[point] / (seconds[point] / arguments.processes / 60) if seconds[point] else 0.0
        for depth in WINDOWS:
            hard, soft = totals[point][(depth, False)], totals[point][(depth, True)]
            ratio = f"{soft / hard:.3f}" if hard else "-"
            target = TARGETS.get(point + (depth,))
            verdict = "-"
            if target is not None:
                if hard < MIN_HARD_FAILURES or shots[point] < min_shots:
                    verdict = "short"
                    short = True
                else:
                    met = soft <= target * hard
                    verdict = "met" if met else "MISSED"
                    verdicts.append(met)
            log(f"{point_label(point):<28} {depth:2d} {shots[point]:6d} {hard:6d} {soft:6d} {ratio:>6} "
                f"{'-' if target is None else f'{target:g}':>7} {verdict:>8} {per_minute:9.1f}")
    log("")
    log(f"galois and the logical parities disagree on {disagreements} clean residuals")
    if disagreements:
        log("FAILED: the stabilizer test and the parities disagree")
        return 1
    if verdicts and not all(verdicts):
        log("soft benefit target NOT met")
        return 2
    if short:
        log("a target point stopped short of its shot count within the budget, its verdict is open")
        return 3
    log("soft benefit target met at every target point")
    return 0


if __name__ == "__main__":
    sys.exit(main())
