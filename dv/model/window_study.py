#!/usr/bin/env python3
# Window benefit under circuit-level noise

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

from model import bp, bp_schedule, block, codes, noise, tables, window  # noqa: E402

CODE = "hgp16"
ROUNDS = 10
RATES = (0.0005, 0.001, 0.002)
WINDOWS = (1, 2, 3)
SHOTS = 2000
SEED = 2025
CHUNK = 250
MAX_QUBITS = 512
MAX_GENS = 256
# The target compares W = 3 with W = 1 wherever W = 1 fails on this many shots
TARGET_FAILURES = 20
BP_PARAMETERS = {"iterations": block.BP_ITERATIONS_RESET, "scale": block.BP_SCALE_RESET,
                 "prior": block.BP_PRIOR_RESET}
FLIP_CAP = block.FLIP_CAP_RESET


class StabilizerCheck:
    # A residual lies in the stabilizer space when it is orthogonal to the
    # null space of the lane's generators, found with galois
    def __init__(self, gens):
        import galois

        self.field = galois.GF(2)
        self.kernel = self.field(np.asarray(gens, dtype=np.uint8)).null_space()

    def stabilizers(self, residuals):
        product = np.asarray(self.kernel @ self.field(np.asarray(residuals, dtype=np.uint8)).T)
        return ~product.any(axis=0)


def bp_results(bp_tables, starts, cap=None):
    # Run BP once over every shot whose newest layer wants it
    results = [None] * len(starts)
    rows = [index for index, start in enumerate(starts) if start.layers.any() and window.bp_wanted(start)]
    if not rows:
        return results
    live = np.stack([starts[index].layers[-1] for index in rows])
    batch = bp.bp_run_batch(bp_tables, live, BP_PARAMETERS["iterations"], BP_PARAMETERS["scale"],
                            BP_PARAMETERS["prior"], cap)
    for row, index in enumerate(rows):
        results[index] = bp.BpResult(iterations_run=int(batch.iterations_run[row]),
                                     converged=bool(batch.converged[row]), fault=batch.fault,
                                     posteriors=batch.posteriors[row].astype(np.int64), seed=batch.seeds[row])
    return results


def run_lane(lane_tables, syndromes, data, length, bp_tables=None, check=False):
    # Decode the rounds and the readout of every shot in step, and return the
    # corrected readouts and the measurement flips made
    shots, rounds, _ = syndromes.shape
    windows = [window.LaneWindow(lane_tables) for _ in range(shots)]
    frames = np.zeros((shots, lane_tables.n), dtype=np.uint8)
    checks = lane_tables.checks.astype(np.int64)
    measurement_flips = 0
    for number in range(rounds + 1):
        if number < rounds:
            measured = syndromes[:, number]
        else:
            measured = ((data.astype(np.int64) @ checks.T) & 1).astype(np.uint8)
        starts = [windows[shot].open(measured[shot], length) for shot in range(shots)]
        results = bp_results(bp_tables, starts) if bp_tables is not None else [None] * shots
        for shot in range(shots):
            outcome = window.lane_round(lane_tables, starts[shot], FLIP_CAP, results[shot], check)
            for q in outcome.seed:
                frames[shot, q] ^= 1
            if outcome.plan is not None:
                for step in outcome.plan.commits:
                    frames[shot, step.qubits] ^= 1
                measurement_flips += outcome.plan.counts()[1]
            window.close_lane(windows[shot], outcome)
    return data ^ frames, measurement_flips


# Worker state, set once per process
_STATE = {}


def _setup(schedules):
    code = codes.named_code(CODE)
    _STATE["code"] = code
    _STATE["tables"] = [tables.lane_tables(*code.lane_matrices(lane), code.n) for lane in (0, 1)]
    _STATE["checkers"] = [StabilizerCheck(code.lane_matrices(lane)[0]) for lane in (0, 1)]
    _STATE["logicals"] = [operators.astype(np.int64) for operators in noise.logical_operators(code)]
    _STATE["schedules"] = schedules
    _STATE["circuits"] = {}


def _task(task):
    # One chunk of shots of one lane at one rate, decoded in every setting
    rate_index, rate, lane, chunk, count, seed, settings = task
    started = time.monotonic()
    code = _STATE["code"]
    key = (rate, lane)
    if key not in _STATE["circuits"]:
        _STATE["circuits"][key] = noise.memory_circuit(code, noise.BASIS_OF_LANE[lane], ROUNDS, rate)
    shots = noise.sample_memory(_STATE["circuits"][key], count, noise.stim_seed(seed, rate_index, lane, chunk))
    lane_tables = _STATE["tables"][lane]
    results = {}
    for length, with_bp in settings:
        schedule = _STATE["schedules"][lane] if with_bp else None
        corrected, measurement_flips = run_lane(lane_tables, shots.syndromes, shots.data, length, schedule)
        stabilizer = _STATE["checkers"][lane].stabilizers(corrected)
        clean = ~(((corrected.astype(np.int64) @ lane_tables.checks.T.astype(np.int64)) & 1).any(axis=1))
        flipped = ((corrected.astype(np.int64) @ _STATE["logicals"][lane].T) & 1).any(axis=1)
        # With a zero residual syndrome, galois and the parities must agree
        disagree = int((clean & (stabilizer == flipped)).sum())
        results[(length, with_bp)] = {"failed": ~stabilizer, "unclean": ~clean, "disagree": disagree,
                                      "measurement_flips": measurement_flips}
    return rate_index, lane, chunk, results, time.monotonic() - started


def compile_schedules(cache_dir, log):
    code = codes.named_code(CODE)
    started = time.monotonic()
    schedules = [bp_schedule.lane_schedule(code, lane, MAX_QUBITS, seed=lane, cache_dir=cache_dir, max_gens=MAX_GENS)
                 for lane in (0, 1)]
    log(f"BP schedules of {[item.beats for item in schedules]} beats in {time.monotonic() - started:.1f} s")
    return schedules


def main():
    parser = argparse.ArgumentParser(
        description="Logical failures of window decoding under circuit-level noise",
        epilog="Exit status 1 when galois and the logical parities disagree, 2 when W = 3 does not fail on fewer "
               "shots than W = 1 wherever W = 1 fails on at least 20.")
    parser.add_argument("--shots", type=int, default=SHOTS, help="shots per rate")
    parser.add_argument("--processes", type=int, default=2, help="worker processes, the cores used")
    parser.add_argument("--rates", type=float, nargs="+", default=list(RATES))
    parser.add_argument("--windows", type=int, nargs="+", default=list(WINDOWS))
    parser.add_argument("--bp", choices=["off", "on", "both"], default="both")
    parser.add_argument("--chunk", type=int, default=CHUNK, help="shots per task")
    parser.add_argument("--seed", type=int, default=SEED)
    parser.add_argument("--cache", default=None, help="folder that keeps the compiled BP schedules")
    arguments = parser.parse_args()

    def log(message):
        print(message, flush=True)

    if arguments.processes < 1 or arguments.shots < 1:
        parser.error("shots and processes must be positive")
    settings = [(length, with_bp) for with_bp in {"off": [False], "on": [True], "both": [False, True]}[arguments.bp]
                for length in arguments.windows]
    schedules = compile_schedules(arguments.cache, log) if any(with_bp for _, with_bp in settings) else [None, None]
    tasks = []
    for rate_index, rate in enumerate(arguments.rates):
        for lane in (0, 1):
            for chunk, first in enumerate(range(0, arguments.shots, arguments.chunk)):
                count = min(arguments.chunk, arguments.shots - first)
                tasks.append((rate_index, rate, lane, chunk, count, arguments.seed, settings))
    log(f"{CODE}, {ROUNDS} rounds and a readout per shot, {arguments.shots} shots per rate, rates "
        f"{arguments.rates}, settings {settings}, {len(tasks)} tasks on {arguments.processes} processes")

    # Run the tasks
    collected = {}
    started = time.monotonic()
    if arguments.processes == 1:
        _setup(schedules)
        stream = map(_task, tasks)
        pool = None
    else:
        import multiprocessing

        pool = multiprocessing.get_context("fork").Pool(arguments.processes, initializer=_setup,
                                                        initargs=(schedules,))
        stream = pool.imap_unordered(_task, tasks)
    try:
        for done, (rate_index, lane, chunk, results, seconds) in enumerate(stream, start=1):
            collected[(rate_index, lane, chunk)] = results
            elapsed = time.monotonic() - started
            log(f"task {done}/{len(tasks)}: p {arguments.rates[rate_index]:g} lane {'XZ'[lane]} chunk {chunk} in "
                f"{seconds:.1f} s, {elapsed:.0f} s elapsed, about {elapsed / done * (len(tasks) - done):.0f} s left")
    finally:
        if pool is not None:
            pool.close()
            pool.join()
    elapsed = time.monotonic() - started

    # Join the lanes of each shot and print the table
    chunks = -(-arguments.shots // arguments.chunk)
    rows = []
    disagreements = 0
    for rate_index, rate in enumerate(arguments.rates):
        for length, with_bp in settings:
            lanes = []
            for lane in (0, 1):
                parts = [collected[(rate_index, lane, chunk)][(length, with_bp)] for chunk in range(chunks)]
                lanes.append({name: np.concatenate([part[name] for part in parts]) for name in ("failed", "unclean")})
                disagreements += sum(part["disagree"] for part in parts)
            either = lanes[0]["failed"] | lanes[1]["failed"]
            flips = sum(collected[(rate_index, lane, chunk)][(length, with_bp)]["measurement_flips"]
                        for lane in (0, 1) for chunk in range(chunks))
            rows.append((rate, length, with_bp, int(lanes[0]["failed"].sum()), int(lanes[1]["failed"].sum()),
                         int(either.sum()), int((lanes[0]["unclean"] | lanes[1]["unclean"]).sum()), flips))
    log("")
    log(f"Logical failures, {CODE}, {ROUNDS} rounds and a readout, {arguments.shots} shots per point, "
        f"{elapsed:.0f} s on {arguments.processes} processes")
    log(f"{'p':>8} {'W':>2} {'BP':>3} {'X lane':>7} {'Z lane':>7} {'shots':>6} {'rate':>7} {'unclean':>8} "
        f"{'meas flips':>10}")
    for rate, length, with_bp, x_failed, z_failed, failed, unclean, flips in rows:
        log(f"{rate:8.4%} {length:2d} {'on' if with_bp else 'off':>3} {x_failed:7d} {z_failed:7d} {failed:6d} "
            f"{failed / arguments.shots:7.2%} {unclean:8d} {flips:10d}")

    # Judge the target: W = 3 below W = 1 wherever W = 1 fails on enough shots
    verdicts = []
    lookup = {(rate, length, with_bp): failed for rate, length, with_bp, _, _, failed, _, _ in rows}
    for rate in arguments.rates:
        for with_bp in sorted({with_bp for _, with_bp in settings}):
            single, widest = lookup.get((rate, 1, with_bp)), lookup.get((rate, 3, with_bp))
            if single is None or widest is None or single < TARGET_FAILURES:
                continue
            verdicts.append(widest < single)
            log(f"p {rate:.4%} BP {'on' if with_bp else 'off'}: W = 3 fails on {widest}, W = 1 on {single}: "
                f"{'met' if widest < single else 'NOT met'}")
    log(f"galois and the logical parities disagree on {disagreements} clean residuals")
    if disagreements:
        log("FAILED: the stabilizer test and the parities disagree")
        return 1
    if verdicts and not all(verdicts):
        log("window benefit target NOT met")
        return 2
    return 0


if __name__ == "__main__":
    sys.exit(main())
