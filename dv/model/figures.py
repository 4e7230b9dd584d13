# BP figures of the reference model

import argparse
import os
import sys
import time

import numpy as np

if __package__ in (None, ""):
    sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import bp, bp_float, bp_schedule, block, codes, errors, gf2, ssf, tables  # noqa: E402

# Use case 1
CASE1_CODE = "hgp32"
CASE1_ROUNDS = 300
CASE1_RATE = 0.005
CASE1_SEED = 1600
CASE1_LATENCY = 800
CASE1_DEADLINE = 1000

# Use case 4
CASE4_CODE = "hgp16"
CASE4_PATTERNS = 2000
CASE4_RATE = 0.02
CASE4_SEED = 400
CASE4_RATIO = 1.1

# Seed sets. The reset BP_PRIOR was chosen on the first, so the second, which
# took no part in that choice, checks it independently.
SEED_SETS = {
    "tuning": {"case1": CASE1_SEED, "case4": CASE4_SEED},
    "check": {"case1": 16001, "case4": 4001},
}

# Architecture budget terms, in cycles
SEED_CYCLES = 40
FIRST_EPOCH = 260
EPOCH_CYCLES = 31
ZERO_CYCLES = 40

BP_PARAMETERS = {"iterations": 8, "scale": 12, "prior": 16}


def percentile(values, percent):
    return int(np.percentile(values, percent, method="inverted_cdf"))


def lane_latency(prediction, iteration_cycles):
    # Budget of one lane: BP iterations, seed, first epoch and one epoch per flip
    if prediction.stop == ssf.STOP_ZERO:
        return ZERO_CYCLES
    cycles = prediction.bp_iterations * iteration_cycles
    if prediction.bp_result is not None:
        cycles += SEED_CYCLES
    if prediction.flips or prediction.plan.start_weight:
        cycles += FIRST_EPOCH + EPOCH_CYCLES * prediction.flips
    return cycles


def case1(schedules, log, seed=CASE1_SEED):
    code = codes.named_code(CASE1_CODE)
    model = block.BlockModel(2048, 1024, 24)
    model.load_code(code, schedules)
    rng = np.random.default_rng(seed)
    data = [np.zeros(code.n, np.uint8), np.zeros(code.n, np.uint8)]
    parameters = {"flip_cap": 1024, "deadline": CASE1_DEADLINE, "bp_iterations": BP_PARAMETERS["iterations"],
                  "bp_scale": BP_PARAMETERS["scale"], "bp_prior": BP_PARAMETERS["prior"], "bp_reserve": 300}
    beats = [item.beats for item in schedules]
    iterations = []
    converged = []
    seeded = []
    flips = []
    stops = {}
    latency = {length: [] for length in sorted(set(beats)) + [48]}
    started = time.monotonic()
    for number in range(CASE1_ROUNDS):
        for lane in (0, 1):
            data[lane] ^= errors.iid_errors(code.n, CASE1_RATE, rng)
        frame = model.syndrome_beats(*errors.measured_syndromes(code, data[0], data[1]))
        prediction = model.predict(frame, 0, parameters)
        for length in latency:
            cycles = max(lane_latency(lane, bp.iteration_cycles(length)) for lane in prediction.lanes)
            latency[length].append(cycles)
        for lane in prediction.lanes:
            stops[ssf.STOP_NAMES[lane.stop]] = stops.get(ssf.STOP_NAMES[lane.stop], 0) + 1
            if lane.bp_result is None:
                continue
            iterations.append(lane.bp_iterations)
            converged.append(lane.bp_result.converged)
            seeded.append(len(lane.seed))
            flips.append(lane.flips)
        model.apply(prediction)
        if number % 50 == 49:
            log(f"case 1 seed {seed}: round {number + 1}/{CASE1_ROUNDS}, {time.monotonic() - started:.1f} s")

    iterations = np.array(iterations)
    converged = np.array(converged)
    residual = [int((data[lane] ^ model.frame[lane]).sum()) for lane in (0, 1)]
    result = {
        "lane_rounds_with_bp": len(iterations),
        "converged": int(converged.sum()),
        "converged_share": float(converged.mean()) if len(converged) else 0.0,
        "iterations_histogram": np.bincount(iterations, minlength=9).tolist(),
        "seeded_mean": float(np.mean(seeded)) if seeded else 0.0,
        "flips_after_seed": np.bincount(flips).tolist() if flips else [],
        "stops": stops,
        "residual_weight": residual,
        "latency": {},
    }
    for length, values in latency.items():
        values = np.array(values)
        result["latency"][length] = {
            "iteration_cycles": bp.iteration_cycles(length),
            "p99": percentile(values, 99),
            "max": int(values.max()),
            "over_800": int((values > CASE1_LATENCY).sum()),
            "over_1000": int((values > CASE1_DEADLINE).sum()),
        }
    return result


def stabilizer_failures(lane_tables, space, errors_, corrections):
    residual = errors_ ^ corrections
    syndromes = np.array([errors.syndrome(lane_tables.checks, row) for row in residual])
    nonzero = syndromes.any(axis=1)
    logical = ~nonzero & ~space.contains(residual)
    return nonzero, logical


def case4(schedules, log, seed=CASE4_SEED):
    code = codes.named_code(CASE4_CODE)
    rng = np.random.default_rng(seed)
    result = {}
    for lane in (0, 1):
        gens, checks = code.lane_matrices(lane)
        lane_tables = tables.lane_tables(gens, checks, code.n)
        space = gf2.RowSpace(gens)
        patterns = (rng.random((CASE4_PATTERNS, code.n)) < CASE4_RATE).astype(np.uint8)
        live = np.array([errors.syndrome(checks, row) for row in patterns])
        started = time.monotonic()

        # Bit-accurate BP, seed and SSF
        fixed = bp.bp_run_batch(schedules[lane], live, BP_PARAMETERS["iterations"], BP_PARAMETERS["scale"],
                                BP_PARAMETERS["prior"])
        corrections = np.zeros_like(patterns)
        for row in range(CASE4_PATTERNS):
            correction = np.zeros(code.n, dtype=np.uint8)
            correction[fixed.seeds[row]] = 1
            residual = live[row] ^ errors.syndrome(checks, correction)
            for commit in ssf.ssf_plan(lane_tables, residual, 1024).commits:
                correction[commit.qubits] ^= 1
            corrections[row] = correction
        log(f"case 4 seed {seed} lane {lane}: bit-accurate BP+SSF in {time.monotonic() - started:.1f} s")
        fixed_nonzero, fixed_logical = stabilizer_failures(lane_tables, space, patterns, corrections)

        # Floating-point BP in the schedule's check order, then SSF
        started = time.monotonic()
        order = [item.check for item in bp.scheduled_checks(schedules[lane])]
        reference = bp_float.float_bp_ssf(lane_tables, live, CASE4_RATE, BP_PARAMETERS["scale"] / 16,
                                          BP_PARAMETERS["iterations"], order=order)
        log(f"case 4 seed {seed} lane {lane}: floating-point BP+SSF in {time.monotonic() - started:.1f} s")
        float_nonzero, float_logical = stabilizer_failures(lane_tables, space, patterns, reference)

        # SSF alone, for scale
        ssf_only = np.zeros_like(patterns)
        for row in range(CASE4_PATTERNS):
            for commit in ssf.ssf_plan(lane_tables, live[row], 1024).commits:
                ssf_only[row, commit.qubits] ^= 1
        ssf_nonzero, ssf_logical = stabilizer_failures(lane_tables, space, patterns, ssf_only)

        fixed_fail = int((fixed_nonzero | fixed_logical).sum())
        float_fail = int((float_nonzero | float_logical).sum())
        result[lane] = {
            "fixed": (fixed_fail, int(fixed_nonzero.sum()), int(fixed_logical.sum())),
            "float": (float_fail, int(float_nonzero.sum()), int(float_logical.sum())),
            "ssf_only": (int((ssf_nonzero | ssf_logical).sum()), int(ssf_nonzero.sum()), int(ssf_logical.sum())),
            "fixed_converged": int(fixed.converged.sum()),
            "ratio": fixed_fail / float_fail if float_fail else (0.0 if fixed_fail == 0 else float("inf")),
        }
    return result


def report_case1(result, seed, log, failed):
    log(f"case 1 ({CASE1_CODE}, p = {CASE1_RATE}, {CASE1_ROUNDS} rounds, seed {seed}, BP {BP_PARAMETERS}):")
    log(f"  BP converged in {result['converged']} of {result['lane_rounds_with_bp']} lane rounds "
        f"({100 * result['converged_share']:.1f}%) within {BP_PARAMETERS['iterations']} iterations")
    log(f"  iterations run (count by 0..8): {result['iterations_histogram']}")
    log(f"  seeded qubits per lane round: mean {result['seeded_mean']:.2f}; "
        f"SSF flips after the seed (count by 0..): {result['flips_after_seed']}")
    log(f"  stops: {result['stops']}; residual weight after the last round X {result['residual_weight'][0]} "
        f"Z {result['residual_weight'][1]}")
    for length, figures in result["latency"].items():
        log(f"  projected latency with L = {length} ({figures['iteration_cycles']} cycles per iteration): "
            f"99th percentile {figures['p99']}, max {figures['max']}, rounds over {CASE1_LATENCY}: "
            f"{figures['over_800']}, over {CASE1_DEADLINE}: {figures['over_1000']}")
    worst = max(figures["p99"] for figures in result["latency"].values())
    if worst > CASE1_LATENCY:
        failed.append(f"case 1 seed {seed} projected 99th percentile {worst} > {CASE1_LATENCY}")


def report_case4(result, seed, log, failed):
    log(f"case 4 ({CASE4_CODE}, p = {CASE4_RATE}, {CASE4_PATTERNS} patterns per lane, seed {seed}):")
    for lane, figures in result.items():
        log(f"  lane {'XZ'[lane]}: failures (all, syndrome left, logical) bit-accurate {figures['fixed']}, "
            f"floating-point {figures['float']}, SSF alone {figures['ssf_only']}; "
            f"ratio {figures['ratio']:.3f} (limit {CASE4_RATIO}); BP converged {figures['fixed_converged']}")
        if figures["ratio"] > CASE4_RATIO:
            failed.append(f"case 4 seed {seed} lane {'XZ'[lane]} ratio {figures['ratio']:.3f} > {CASE4_RATIO}")


def main():
    parser = argparse.ArgumentParser(description="BP figures of the reference model")
    parser.add_argument("--cache", default=os.path.join(os.environ.get("BUILD_DIR", "build"), "bp_schedules"))
    parser.add_argument("--only", choices=["case1", "case4"])
    parser.add_argument("--seed-set", choices=sorted(SEED_SETS), action="append",
                        help="seed set to run, repeatable (default every set)")
    parser.add_argument("--prior", type=int, default=BP_PARAMETERS["prior"], help="BP_PRIOR for a sensitivity run")
    parser.add_argument("--scale", type=int, default=BP_PARAMETERS["scale"], help="BP_SCALE for a sensitivity run")
    parser.add_argument("--iterations", type=int, default=BP_PARAMETERS["iterations"])
    args = parser.parse_args()
    BP_PARAMETERS.update(prior=args.prior, scale=args.scale, iterations=args.iterations)
    seed_sets = args.seed_set or list(SEED_SETS)

    def log(text):
        print(text, flush=True)

    failed = []
    summary = []
    if args.only in (None, "case1"):
        schedules = [bp_schedule.lane_schedule(codes.named_code(CASE1_CODE), lane, 2048, cache_dir=args.cache)
                     for lane in (0, 1)]
        log(f"{CASE1_CODE} schedule: X lane {schedules[0].beats} beats, Z lane {schedules[1].beats} beats, "
            f"{bp.iteration_cycles(max(s.beats for s in schedules))} cycles per iteration")
        for name in seed_sets:
            seed = SEED_SETS[name]["case1"]
            result = case1(schedules, log, seed)
            report_case1(result, seed, log, failed)
            summary.append(f"case 1, {name} seeds (seed {seed}): BP converged in {result['converged']} of "
                           f"{result['lane_rounds_with_bp']} lane rounds")

    if args.only in (None, "case4"):
        schedules = [bp_schedule.lane_schedule(codes.named_code(CASE4_CODE), lane, 512, cache_dir=args.cache)
                     for lane in (0, 1)]
        log(f"{CASE4_CODE} schedule: X lane {schedules[0].beats} beats, Z lane {schedules[1].beats} beats")
        for name in seed_sets:
            seed = SEED_SETS[name]["case4"]
            result = case4(schedules, log, seed)
            report_case4(result, seed, log, failed)
            ratios = ", ".join(f"{'XZ'[lane]} {figures['fixed'][0]} against {figures['float'][0]} "
                               f"({figures['ratio']:.3f})" for lane, figures in result.items())
            summary.append(f"case 4, {name} seeds (seed {seed}): {ratios}")

    log("summary:")
    for line in summary:
        log(f"  {line}")
    for line in failed:
        log(f"target missed: {line}")
    log("model figures: " + ("targets met" if not failed else f"{len(failed)} targets missed"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
