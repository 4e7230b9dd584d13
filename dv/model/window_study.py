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
RATES = (0.0001, 0.0002, 0.0005, 0.001, 0.002)
WINDOWS = (1, 2, 3)
SHOTS = 2000
SEED = 2025
CHUNK = 250
MAX_QUBITS = 512
MAX_GENS = 256
BP_PARAMETERS = {"iterations": block.BP_ITERATIONS_RESET, "scale": block.BP_SCALE_RESET,
                 "prior": block.BP_PRIOR_RESET}
FLIP_CAP = block.FLIP_CAP_RESET

# Window benefit target with BP off: W = 2 against W = 1, as a ratio of failed shots
TARGET_RATIO = {0.0001: 0.7, 0.0002: 0.7}
TARGET_FEWER = (0.0005,)

# BP column of the table: off, on with the checks of positive score, on with the newer layer
BP_LABELS = {None: "off", window.BP_POSITIVE: "pos", window.BP_NEWER: "newer"}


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


def bp_results(bp_tables, syndromes, rows, classes=None, llr_table=None):
    # Run BP once over the chosen shots, soft where classes are given
    results = [None] * len(syndromes)
    if not rows:
        return results
    chosen = None if classes is None else classes[rows]
    batch = bp.bp_run_batch(bp_tables, np.stack([syndromes[row] for row in rows]), BP_PARAMETERS["iterations"],
                            BP_PARAMETERS["scale"], BP_PARAMETERS["prior"], classes=chosen, llr_table=llr_table)
    for index, row in enumerate(rows):
        results[row] = bp.BpResult(iterations_run=int(batch.iterations_run[index]),
                                   converged=bool(batch.converged[index]), fault=batch.fault,
                                   posteriors=batch.posteriors[index].astype(np.int64), seed=batch.seeds[index])
    return results


def decode_step(lane_tables, frames, layers, bp_tables, bp_choice, check, classes=None, llr_table=None):
    # Decode one round of every shot and apply its flips to the frames
    shots = layers.shape[0]
    positive = [window.positive_checks(layers[shot]) for shot in range(shots)]
    rows = [shot for shot in range(shots) if positive[shot].any()]
    results = [None] * shots
    if bp_tables is not None:
        results = bp_results(bp_tables, [window.bp_syndrome(layers[shot], bp_choice) for shot in range(shots)], rows,
                             classes, llr_table)
    flips = 0
    for shot in rows:
        outcome = window.lane_round(lane_tables, layers[shot], FLIP_CAP, results[shot], check)
        for q in outcome.seed:
            frames[shot, q] ^= 1
        for commit in outcome.plan.commits:
            frames[shot, commit.qubits] ^= 1
        flips += len(outcome.seed) + outcome.plan.flips
    return flips


def run_lane(lane_tables, syndromes, data, depth, bp_tables=None, bp_choice=window.BP_POSITIVE, check=False,
             trace=None, classes=None, llr_table=None):
    # Decode the rounds and the readout of every shot in step, and return the
    # corrected readouts. A window of depth layers commits nothing until it
    # holds depth rounds, which at one and two layers the scores already do.
    # With classes (shot, round, check) BP is soft in the rounds and hard in
    # the readout.
    shots, rounds, checks = syndromes.shape
    matrix = lane_tables.checks.T.astype(np.int64)
    frames = np.zeros((shots, lane_tables.n), dtype=np.uint8)
    history = np.zeros((shots, depth - 1, checks), dtype=np.uint8)
    for number in range(rounds):
        frame_syndrome = ((frames.astype(np.int64) @ matrix) & 1).astype(np.uint8)
        measured = syndromes[:, number]
        layers = np.concatenate([history ^ frame_syndrome[:, None, :], (measured ^ frame_syndrome)[:, None, :]],
                                axis=1)
        flips = 0
        if number + 1 >= depth:
            round_classes = None if classes is None else classes[:, number]
            flips = decode_step(lane_tables, frames, layers, bp_tables, bp_choice, check, round_classes, llr_table)
        if trace is not None:
            trace.append((number, flips))
        if depth > 1:
            history = np.concatenate([history[:, 1:], measured[:, None, :]], axis=1)

    # Decode the readout's residual alone
    residual = (((data ^ frames).astype(np.int64) @ matrix) & 1).astype(np.uint8)
    flips = decode_step(lane_tables, frames, residual[:, None, :], bp_tables, window.BP_POSITIVE, check)
    if trace is not None:
        trace.append((rounds, flips))
    return data ^ frames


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
    for depth, choice in settings:
        schedule = _STATE["schedules"][lane] if choice else None
        corrected = run_lane(lane_tables, shots.syndromes, shots.data, depth, schedule,
                             choice or window.BP_POSITIVE)
        stabilizer = _STATE["checkers"][lane].stabilizers(corrected)
        clean = ~(((corrected.astype(np.int64) @ lane_tables.checks.T.astype(np.int64)) & 1).any(axis=1))
        flipped = ((corrected.astype(np.int64) @ _STATE["logicals"][lane].T) & 1).any(axis=1)
        # With a zero residual syndrome, galois and the parities must agree
        disagree = int((clean & (stabilizer == flipped)).sum())
        results[(depth, choice)] = {"failed": ~stabilizer, "unclean": ~clean, "disagree": disagree}
    return rate_index, lane, chunk, results, time.monotonic() - started


def compile_schedules(cache_dir, log):
    code = codes.named_code(CODE)
    started = time.monotonic()
    schedules = [bp_schedule.lane_schedule(code, lane, MAX_QUBITS, seed=lane, cache_dir=cache_dir, max_gens=MAX_GENS)
                 for lane in (0, 1)]
    log(f"BP schedules of {[item.beats for item in schedules]} beats in {time.monotonic() - started:.1f} s")
    return schedules


def study_settings(windows, bp_mode):
    # BP off, then BP on; at W = 2 BP runs with both syndromes
    settings = []
    choices = {"off": [None], "on": [window.BP_POSITIVE], "both": [None, window.BP_POSITIVE]}[bp_mode]
    for choice in choices:
        for depth in windows:
            settings.append((depth, choice))
            if choice and depth == 2:
                settings.append((depth, window.BP_NEWER))
    return settings


def judge(rows, rates, log):
    # Window benefit target with BP off, at the rates it names
    lookup = {(rate, depth, choice): failed for rate, depth, choice, _, _, failed, _ in rows}
    verdicts = []
    for rate in rates:
        single, windowed = lookup.get((rate, 1, None)), lookup.get((rate, 2, None))
        if single is None or windowed is None:
            continue
        if rate in TARGET_RATIO:
            bound = TARGET_RATIO[rate] * single
            met = windowed <= bound
            log(f"p {rate:.4%} BP off: W = 2 fails on {windowed}, W = 1 on {single}, target at most {bound:g}: "
                f"{'met' if met else 'NOT met'}")
        elif rate in TARGET_FEWER:
            met = windowed < single
            log(f"p {rate:.4%} BP off: W = 2 fails on {windowed}, W = 1 on {single}, target fewer: "
                f"{'met' if met else 'NOT met'}")
        else:
            continue
        verdicts.append(met)
    for rate in rates:
        positive, newer = lookup.get((rate, 2, window.BP_POSITIVE)), lookup.get((rate, 2, window.BP_NEWER))
        if positive is not None and newer is not None:
            better = "the checks with score +1" if positive < newer else "the newer layer" if newer < positive else \
                "neither"
            log(f"p {rate:.4%} W = 2 BP: {positive} failed with the checks with score +1, {newer} with the newer "
                f"layer, fewer with {better}")
    return verdicts


def main():
    parser = argparse.ArgumentParser(
        description="Logical failures of window decoding under circuit-level noise",
        epilog="A shot fails when the residual of its final readout, after the decode, lies outside the stabilizer "
               "space (nonzero syndrome or flipped logical parity). Exit status 1 when galois and the logical "
               "parities disagree, 2 when the window benefit target is not met.")
    parser.add_argument("--shots", type=int, default=SHOTS, help="shots per rate")
    parser.add_argument("--processes", type=int, default=2, help="worker processes, the cores used")
    parser.add_argument("--rates", type=float, nargs="+", default=list(RATES))
    parser.add_argument("--windows", type=int, nargs="+", default=list(WINDOWS), choices=WINDOWS)
    parser.add_argument("--bp", choices=["off", "on", "both"], default="both")
    parser.add_argument("--chunk", type=int, default=CHUNK, help="shots per task")
    parser.add_argument("--seed", type=int, default=SEED)
    parser.add_argument("--cache", default=None, help="folder that keeps the compiled BP schedules")
    arguments = parser.parse_args()

    def log(message):
        print(message, flush=True)

    if arguments.processes < 1 or arguments.shots < 1:
        parser.error("shots and processes must be positive")
    settings = study_settings(arguments.windows, arguments.bp)
    schedules = compile_schedules(arguments.cache, log) if any(choice for _, choice in settings) else [None, None]
    tasks = []
    for rate_index, rate in enumerate(arguments.rates):
        for lane in (0, 1):
            for chunk, first in enumerate(range(0, arguments.shots, arguments.chunk)):
                count = min(arguments.chunk, arguments.shots - first)
                tasks.append((rate_index, rate, lane, chunk, count, arguments.seed, settings))
    # Start the slow high rates first, so no long task is left for the end
    tasks.sort(key=lambda task: -task[1])
    names = [f"W{depth}/{BP_LABELS[choice]}" for depth, choice in settings]
    log(f"{CODE}, {ROUNDS} rounds and a readout per shot, {arguments.shots} shots per rate, rates "
        f"{arguments.rates}, settings {names}, {len(tasks)} tasks on {arguments.processes} processes")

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
        for setting in settings:
            lanes = []
            for lane in (0, 1):
                parts = [collected[(rate_index, lane, chunk)][setting] for chunk in range(chunks)]
                lanes.append({name: np.concatenate([part[name] for part in parts]) for name in ("failed", "unclean")})
                disagreements += sum(part["disagree"] for part in parts)
            either = lanes[0]["failed"] | lanes[1]["failed"]
            rows.append((rate, *setting, int(lanes[0]["failed"].sum()), int(lanes[1]["failed"].sum()),
                         int(either.sum()), int((lanes[0]["unclean"] | lanes[1]["unclean"]).sum())))
    log("")
    log(f"Logical failures, {CODE}, {ROUNDS} rounds and a readout, {arguments.shots} shots per point, "
        f"{elapsed:.0f} s on {arguments.processes} processes")
    log("BP: off, pos (syndrome of the checks with positive score, the live syndrome at W = 1), newer (the newer "
        "layer)")
    log("shots: shots failed in either lane, unclean: of those, shots whose residual has a nonzero syndrome")
    log(f"{'p':>8} {'W':>2} {'BP':>5} {'X lane':>7} {'Z lane':>7} {'shots':>6} {'rate':>7} {'unclean':>8}")
    for rate, depth, choice, x_failed, z_failed, failed, unclean in rows:
        log(f"{rate:8.4%} {depth:2d} {BP_LABELS[choice]:>5} {x_failed:7d} {z_failed:7d} {failed:6d} "
            f"{failed / arguments.shots:7.2%} {unclean:8d}")
    log("")

    verdicts = judge([(rate, depth, choice, x, z, failed, unclean)
                      for rate, depth, choice, x, z, failed, unclean in rows], arguments.rates, log)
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
