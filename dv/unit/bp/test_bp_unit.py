# BP pre-decoder unit tests against the bit-accurate model

import os

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

import bp_soft_ref
import bp_tables as bt
from bp_bench import (CLASSES, GUARD, LLR_RESET, SEED_STOP_LAG, BpBench, RunParams, bp_model, compiled_case,
                      greedy_case, greedy_code_case)

MAX_QUBITS = int(os.environ.get("BP_MAX_QUBITS", "512"))
MAX_GENS = int(os.environ.get("BP_MAX_GENS", "256"))
SEED = int(os.environ.get("BP_SEED", "20261220"))
HAS_SOFT = os.environ.get("BP_HAS_SOFT", "0") == "1"
REPORT_LIMIT = 6
# Runs on each random code, alternately random and error syndromes
RUNS_PER_CODE = 3
LONG_SEED = 40
ITERATION_TARGET = 60


# Bench and reporting


async def open_bench(dut, salt):
    bench = BpBench(dut, MAX_QUBITS, MAX_GENS, seed=SEED + salt, has_soft=HAS_SOFT)
    await bench.open()
    return bench


def finish(bench, problems, name, runs):
    problems = problems + bench.monitor_errors
    for line in problems[:REPORT_LIMIT]:
        bench.log.error("%s", line)
    if problems:
        raise AssertionError(f"{name}: {problems[0]} (first of {len(problems)} problems in {runs} runs)")
    bench.log.info("%s: %d runs equal to the model", name, runs)


async def checked_run(bench, live, params, label, problems):
    run = await bench.decode(live, params)
    found = bench.compare(live, params, run, label)
    problems.extend(found)
    first = run.iteration_starts[0][0] - run.start_cycle if run.iteration_starts else None
    bench.log.info("%s: iterations %s seeded %s fault %s cut %s, %d cycles, first iteration after %s%s", label,
                   run.iterations_run, run.seeded, run.fault, run.seed_cut, run.done_cycle - run.start_cycle, first,
                   "" if not found else f", {len(found)} problems")
    return run


# Codes and syndromes


def named_lane_case(name, lane, reverse=False, seed=0):
    # The model's compiler with its product-code slots, cached in the build folder
    from model import bp_schedule, codes
    code = codes.named_code(name)
    _, checks = code.lane_matrices(lane)
    cache = os.path.join(os.environ.get("BUILD_DIR", "build"), "bp_schedules")
    compiled = bp_schedule.lane_schedule(code, lane, MAX_QUBITS, seed=seed, cache_dir=cache, max_gens=MAX_GENS)
    return compiled_case(f"{name} {'XZ'[lane]}{' mirrored' if reverse else ''}", checks, code.n,
                         MAX_QUBITS, reverse=reverse, compiled=compiled)


def named_greedy_case(name, lane, rng, reverse=False):
    from model import codes
    code = codes.named_code(name)
    _, checks = code.lane_matrices(lane)
    return greedy_code_case(f"{name} {'XZ'[lane]} greedy{' mirrored' if reverse else ''}", checks, MAX_QUBITS,
                            rng, reverse=reverse)


def error_live(case, rng, rate=0.02, least=1):
    errors = np.flatnonzero(rng.random(case.n) < rate)
    if len(errors) < least:
        errors = rng.choice(case.n, size=least, replace=False)
    return case.syndrome(errors)


def random_live(case, rng, density):
    return (rng.random(case.num_checks) < density).astype(np.uint8)


def random_params(rng):
    return RunParams(
        iterations=int(rng.integers(1, 17)),
        scale=int(rng.integers(0, 16)),
        prior=int(rng.choice([0, 1, 32, 127, int(rng.integers(0, 128))])),
        elapsed_start=int(rng.integers(2, 40)),
        drain=str(rng.choice(["free", "random", "random"])),
        drain_probability=float(rng.uniform(0.1, 0.9)),
    )


def random_size(rng):
    n = int(rng.integers(MAX_QUBITS // 4, MAX_QUBITS + 1))
    m = int(rng.integers(MAX_GENS // 4, MAX_GENS + 1))
    return n, m


def long_seed_live(bench, case, params, rng, least=LONG_SEED, tries=400):
    # Dense syndromes until the model seeds at least the given number of
    # qubits, a twentieth of the code at most
    least = min(least, case.n // 20)
    for _ in range(tries):
        live = random_live(case, rng, float(rng.uniform(0.2, 0.6)))
        result = bench.expected(live, params)
        if not result.fault and len(result.seed) >= least:
            return live, [int(q) for q in result.seed]
    raise AssertionError(f"{case.name}: no syndrome in {tries} draws seeds {least} qubits")


# Random codes and schedules


@cocotb.test()
async def test_random_codes(dut):
    bench = await open_bench(dut, 1)
    rng = np.random.default_rng(SEED + 1)
    problems = []
    runs = 0
    cases = []
    for index in range(3):
        n, m = random_size(rng)
        order = ["random", "identity", "scattered"][index]
        cases.append(greedy_case(f"random {index} {order}", n, m, MAX_QUBITS, rng, order=order))
    # Schedules from the model's compiler; a missing compiler fails the test
    # after the other cases have run
    for index in range(2):
        n, m = random_size(rng)
        h = bt.random_checks(n, m, rng)
        try:
            cases.append(compiled_case(f"random {index} compiled", h, n, MAX_QUBITS, seed=index, max_gens=MAX_GENS))
        except bp_model().ScheduleError as problem:
            bench.log.warning("compile_schedule refused random code %d (%d qubits, %d checks): %s",
                              index, n, m, problem)
        except AssertionError as problem:
            problems.append(str(problem))
            break
    for name, lane in [("hgp8", 0)] + ([("hgp16", 1)] if MAX_QUBITS >= 512 else []):
        cases.append(named_greedy_case(name, lane, rng))
        try:
            cases.append(named_lane_case(name, lane))
        except AssertionError as problem:
            problems.append(f"{name}: {problem}")
    for case in cases:
        check = bp_model().check_tables(case.model_tables(), case.n, case.num_checks, max_gens=MAX_GENS)
        if check is not None:
            problems.append(f"{case.name}: the model's commit check refuses the bench's tables: {check}")
            continue
        await bench.load(case)
        for index in range(RUNS_PER_CODE):
            live = error_live(case, rng, float(rng.choice([0.005, 0.02, 0.05]))) if index % 2 else \
                random_live(case, rng, float(rng.uniform(0.01, 0.4)))
            params = random_params(rng)
            await checked_run(bench, live, params, f"{case.name} run {index}", problems)
            runs += 1
    finish(bench, problems, "random codes", runs)


@cocotb.test()
async def test_scale_sweep(dut):
    bench = await open_bench(dut, 2)
    rng = np.random.default_rng(SEED + 2)
    case = greedy_case("scale sweep", MAX_QUBITS * 3 // 4, MAX_GENS * 3 // 4, MAX_QUBITS, rng)
    await bench.load(case)
    problems = []
    live = error_live(case, rng, 0.03, least=4)
    for scale in range(16):
        params = RunParams(iterations=8, scale=scale, prior=32)
        await checked_run(bench, live, params, f"scale {scale}", problems)
    finish(bench, problems, "scale sweep", 16)


@cocotb.test()
async def test_iterations_and_priors(dut):
    bench = await open_bench(dut, 3)
    rng = np.random.default_rng(SEED + 3)
    case = greedy_case("iterations", MAX_QUBITS // 2, MAX_GENS // 2, MAX_QUBITS, rng)
    await bench.load(case)
    problems = []
    runs = 0
    for iterations in (0, 1, 8, 16):
        for prior in (0, 1, 32, 127):
            live = random_live(case, rng, 0.15)
            params = RunParams(iterations=iterations, scale=int(rng.integers(0, 16)), prior=prior)
            await checked_run(bench, live, params, f"iterations {iterations} prior {prior}", problems)
            runs += 1
    finish(bench, problems, "iterations and priors", runs)


@cocotb.test()
async def test_saturation(dut):
    bench = await open_bench(dut, 4)
    rng = np.random.default_rng(SEED + 4)
    case = greedy_case("saturation", MAX_QUBITS // 2, MAX_GENS // 2, MAX_QUBITS, rng)
    await bench.load(case)
    problems = []
    runs = 0
    saturated = False
    for scale, prior, density in ((15, 127, 0.5), (15, 127, 0.05), (14, 120, 1.0), (15, 100, 0.3)):
        live = random_live(case, rng, density)
        params = RunParams(iterations=16, scale=scale, prior=prior)
        result = bench.expected(live, params)
        saturated |= bool(np.any(np.abs(np.asarray(result.posteriors)) == 127))
        await checked_run(bench, live, params, f"scale {scale} prior {prior} density {density}", problems)
        runs += 1

    # A message magnitude above 31 before the clamp needs min * scale >> 4 > 31,
    # which a prior of 100 or more at scale 14 or 15 gives in the first iteration
    if not saturated:
        problems.append("no run drove a posterior to +-127, the saturation case is not covered")
    finish(bench, problems, "saturation", runs)


@cocotb.test()
async def test_first_iteration_convergence(dut):
    bench = await open_bench(dut, 5)
    rng = np.random.default_rng(SEED + 5)
    case = greedy_case("convergence", MAX_QUBITS // 2, MAX_GENS // 2, MAX_QUBITS, rng)
    await bench.load(case)
    problems = []
    zero = np.zeros(case.num_checks, dtype=np.uint8)
    for prior in (0, 32):
        params = RunParams(iterations=8, scale=12, prior=prior)
        result = bench.expected(zero, params)
        if result.iterations_run != 1:
            problems.append(f"model runs {result.iterations_run} iterations on a zero syndrome, prior {prior}")
        await checked_run(bench, zero, params, f"zero syndrome prior {prior}", problems)

    # Single errors converge within a few iterations
    for index in range(4):
        live = case.syndrome([int(rng.integers(0, case.n))])
        await checked_run(bench, live, RunParams(iterations=16, scale=12, prior=32), f"single error {index}", problems)
    finish(bench, problems, "first-iteration convergence", 6)


@cocotb.test()
async def test_check_limit_decode(dut):
    # Processors filled to the build's checks per processor use every check
    # state; the commit check passes them and decoding matches the model
    bench = await open_bench(dut, 15)
    rng = np.random.default_rng(SEED + 15)
    limit = bt.proc_checks(MAX_GENS)
    case = greedy_case("packed", MAX_QUBITS // 2, MAX_GENS // 2, MAX_QUBITS, rng, proc_order="packed", limit=limit)
    loads = [sum(int(case.words[proc][beat]) >> bt.FIRST_BIT & 1 for beat in range(case.beats))
             for proc in range(bt.PROCS)]
    bench.log.info("packed: %d checks over %d beats, %d processors at the limit of %d", case.num_checks,
                   case.beats, loads.count(limit), limit)
    problems = []
    if max(loads) != limit:
        problems.append(f"the packed schedule starts at most {max(loads)} checks on a processor, limit {limit}")
    await bench.load(case)
    seen, _ = await bench.run_check()
    if seen is not None:
        problems.append(f"the commit check refuses a schedule at the limit: {seen}")
    runs = 0
    for index in range(4):
        live = error_live(case, rng, 0.02) if index % 2 else random_live(case, rng, 0.2)
        params = RunParams(iterations=int(rng.integers(2, 17)), scale=12, prior=32)
        await checked_run(bench, live, params, f"packed run {index}", problems)
        runs += 1
    finish(bench, problems, "check limit decode", runs)


# Schedules that fault, and BP off


@cocotb.test()
async def test_schedule_fault(dut):
    bench = await open_bench(dut, 6)
    rng = np.random.default_rng(SEED + 6)
    bp = bp_model()
    problems = []
    runs = 0
    for index in range(3):
        case = greedy_case(f"faulty {index}", MAX_QUBITS // 2, MAX_GENS // 2, MAX_QUBITS, rng, delay=index)
        fault = bt.schedule_fault(case.h, case.placement, case.words, case.beats)
        if fault is None:
            problems.append(f"{case.name}: the loosened schedule has no pending read, no fault case")
            continue
        check = bp.check_tables(case.model_tables(), case.n, case.num_checks, max_gens=MAX_GENS)
        if check is not None:
            problems.append(f"{case.name}: the model's commit check refuses the schedule {check},"
                            " so it does not pass the loader")
        bench.log.info("%s: processor %d reads slot %d at beat %d while it is pending", case.name, *fault)
        await bench.load(case)
        live = random_live(case, rng, 0.2)
        params = RunParams(iterations=8, scale=12, prior=32)
        if not bench.expected(live, params).fault:
            problems.append(f"{case.name}: the model finds no fault on this schedule")
        await checked_run(bench, live, params, f"{case.name}", problems)
        runs += 1

        # A good schedule right after the fault sees no stale pending bit
        good = greedy_case(f"after fault {index}", MAX_QUBITS // 2, MAX_GENS // 2, MAX_QUBITS, rng)
        await bench.load(good)
        await checked_run(bench, random_live(good, rng, 0.2), params, f"{good.name}", problems)
        runs += 1
    finish(bench, problems, "schedule fault", runs)


@cocotb.test()
async def test_bp_off(dut):
    bench = await open_bench(dut, 7)
    rng = np.random.default_rng(SEED + 7)
    case = greedy_case("bp off", MAX_QUBITS // 2, MAX_GENS // 2, MAX_QUBITS, rng)
    await bench.load(case)
    problems = []
    live = random_live(case, rng, 0.3)
    await checked_run(bench, live, RunParams(iterations=0), "iterations 0", problems)

    # Beats of zero with tables loaded
    zero_beats = type(case)(case.name + " L=0", case.n, case.h, case.placement, case.words, 0)
    bench.set_case(zero_beats)
    await checked_run(bench, live, RunParams(iterations=8), "beats 0", problems)
    bench.set_case(case)
    await checked_run(bench, live, RunParams(iterations=8), "beats restored", problems)
    finish(bench, problems, "BP off", 3)


# Reserve and deadline


@cocotb.test()
async def test_reserve_cut(dut):
    bench = await open_bench(dut, 8)
    rng = np.random.default_rng(SEED + 8)
    case = greedy_case("reserve", MAX_QUBITS // 2, MAX_GENS // 2, MAX_QUBITS, rng)
    await bench.load(case)
    problems = []
    runs = 0
    period = case.beats + bt.DELAY + bt.ITER_OVERHEAD
    deadline = 4000
    elapsed_start = 20
    live, _ = long_seed_live(bench, case, RunParams(iterations=16, scale=10, prior=20), rng, least=1)
    full = bench.expected(live, RunParams(iterations=16, scale=10, prior=20))
    cut_seen = False
    for fitting in (0, 1, 2, 3):
        for offset in (-2, 0, 2, 4, 6, 8):
            # The reserve leaves room for about `fitting` iterations
            reserve = deadline - (elapsed_start + fitting * period + offset)
            params = RunParams(iterations=16, scale=10, prior=20, reserve=max(0, reserve), deadline=deadline,
                               elapsed_start=elapsed_start)
            run = await checked_run(bench, live, params, f"{fitting} iterations fit, offset {offset}", problems)
            cut_seen |= run.iterations_run is not None and run.iterations_run < full.iterations_run
            runs += 1

    # A reserve at or above the deadline allows no iteration
    params = RunParams(iterations=8, reserve=deadline, deadline=deadline)
    await checked_run(bench, live, params, "reserve equal to the deadline", problems)
    runs += 1
    if not cut_seen:
        problems.append(f"no run was cut by the reserve (model needs {full.iterations_run} iterations)")
    finish(bench, problems, "reserve cut", runs)


async def seed_timing(bench, live, params):
    run = await bench.decode(live, params)
    if not run.toggles:
        raise AssertionError("no toggles in the timing run")
    return [cycle - run.start_cycle for cycle, _, _ in run.toggles]


async def deadline_inside_seed(bench, case, rng, problems, label):
    # One strong iteration negates every qubit in two unsatisfied checks
    base = RunParams(iterations=1, scale=15, prior=32, elapsed_start=15)
    live, seed = long_seed_live(bench, case, base, rng)
    bench.log.info("%s: seed of %d qubits, first %s", label, len(seed), seed[:8])
    timing = await seed_timing(bench, live, base)
    problems.extend(bench.compare(live, base, bench.run, f"{label} timing run"))
    runs = 1
    cut_points = sorted({1, 2, 5, len(seed) // 2, len(seed) - 2})
    for point in cut_points:
        for drain in ("free", "random", "stalled"):
            # Raise the deadline limit in the cycle of toggle `point`
            deadline = GUARD + base.elapsed_start + timing[point] + int(rng.integers(-1, 2))
            params = RunParams(iterations=1, scale=15, prior=32, elapsed_start=15, deadline=deadline,
                               drain=drain, drain_probability=0.3,
                               prefill=28 if drain == "stalled" else 0)
            run = await checked_run(bench, live, params, f"{label} cut near qubit {point} {drain}", problems)
            runs += 1
            # Without stalls the seed keeps its timing, so a toggle of the
            # uncut run past the stop lag must have been cut
            limit = deadline - GUARD - base.elapsed_start
            if drain == "free" and any(offset > limit + SEED_STOP_LAG for offset in timing) and not run.seed_cut:
                problems.append(f"{label}: deadline at qubit {point} of {len(seed)} did not cut the seed")

    # A stall that lifts before the deadline
    params = RunParams(iterations=1, scale=15, prior=32, elapsed_start=15, drain="stalled", prefill=30,
                       stall_until=timing[-1] + 50)
    await checked_run(bench, live, params, f"{label} stall lifted", problems)
    return runs + 1


@cocotb.test()
async def test_deadline_inside_seed(dut):
    bench = await open_bench(dut, 9)
    rng = np.random.default_rng(SEED + 9)
    case = greedy_case("long seed", MAX_QUBITS * 3 // 4, MAX_GENS * 3 // 4, MAX_QUBITS, rng)
    await bench.load(case)
    problems = []
    runs = await deadline_inside_seed(bench, case, rng, problems, "identity-free placement")
    finish(bench, problems, "deadline inside a long seed", runs)


@cocotb.test()
async def test_non_monotonic_placement(dut):
    bench = await open_bench(dut, 10)
    rng = np.random.default_rng(SEED + 10)
    problems = []
    runs = 0
    cases = [greedy_case("reversed placement", MAX_QUBITS * 3 // 4, MAX_GENS * 3 // 4, MAX_QUBITS, rng,
                         order="reversed")]
    name = "hgp16" if MAX_QUBITS >= 512 else "hgp8"
    cases.append(named_greedy_case(name, 1, rng, reverse=True))
    try:
        cases.append(named_lane_case(name, 0, reverse=True))
    except AssertionError as problem:
        problems.append(f"{name}: {problem}")
    for case in cases:
        await bench.load(case)
        live, seed = long_seed_live(bench, case, RunParams(iterations=1, scale=15, prior=32), rng)
        if seed == sorted(seed):
            problems.append(f"{case.name}: the model seeds in ascending qubit order, slot order not exercised")
        runs += await deadline_inside_seed(bench, case, rng, problems, case.name)
    finish(bench, problems, "non-monotonic placement", runs)


# Reset, reload and the commit-time check


@cocotb.test()
async def test_reset_mid_iteration(dut):
    bench = await open_bench(dut, 11)
    rng = np.random.default_rng(SEED + 11)
    case = greedy_case("reset", MAX_QUBITS // 2, MAX_GENS // 2, MAX_QUBITS, rng)
    await bench.load(case)
    problems = []
    runs = 0
    params = RunParams(iterations=16, scale=12, prior=20)
    period = case.beats + bt.DELAY + bt.ITER_OVERHEAD
    for index, point in enumerate((period + 3, period // 2, 2 * period + case.beats // 2)):
        live = random_live(case, rng, 0.3)
        await bench.start_run(live, params)
        for _ in range(point):
            await RisingEdge(dut.clk)
        if bench.run.done_cycle is not None:
            problems.append(f"reset point {index}: BP finished before the reset, no mid-iteration case")
        await bench.reset(cycles=2)

        # Start in the first cycle after reset
        live = random_live(case, rng, 0.25)
        await bench.start_run(live, params)
        await bench.wait_done(bench.timeout_for(case, params))
        await bench.drain_fifo()
        problems.extend(bench.compare(live, params, bench.run, f"start right after reset {index}"))
        runs += 1

    # Reset inside a seed, then a table clear in the first cycle after reset
    base = RunParams(iterations=2, scale=12, prior=8)
    live, _ = long_seed_live(bench, case, base, rng, least=20)
    timing = await seed_timing(bench, live, base)
    await bench.start_run(live, base)
    for _ in range(timing[10]):
        await RisingEdge(dut.clk)
    await bench.reset(cycles=2)
    other = greedy_case("after reset", MAX_QUBITS // 2, MAX_GENS // 3, MAX_QUBITS, rng)
    await bench.load(other)
    live = random_live(other, rng, 0.2)
    await checked_run(bench, live, params, "reload after a reset in the seed", problems)
    finish(bench, problems, "reset mid-iteration", runs + 1)


@cocotb.test()
async def test_reload_smaller(dut):
    bench = await open_bench(dut, 12)
    rng = np.random.default_rng(SEED + 12)
    problems = []
    big = greedy_case("large", MAX_QUBITS, MAX_GENS, MAX_QUBITS, rng, order="scattered")
    small = greedy_case("small", MAX_QUBITS // 4, MAX_GENS // 4, MAX_QUBITS, rng, order="reversed")
    await bench.load(big)
    await checked_run(bench, random_live(big, rng, 0.2), RunParams(iterations=4), "large code", problems)
    await bench.load(small)
    for index in range(3):
        await checked_run(bench, random_live(small, rng, 0.3), RunParams(iterations=4, prior=int(rng.integers(0, 64))),
                          f"small code after the large one {index}", problems)
    finish(bench, problems, "reload smaller", 4)


def checker_cases(rng):
    # Good tables and one broken copy per commit rule
    base = greedy_case("checker base", MAX_QUBITS // 2, MAX_GENS // 2, MAX_QUBITS, rng)
    cases = [("good", base)]
    empty = [slot for slot, qubit in enumerate(base.placement) if qubit is None]
    filled = [slot for slot, qubit in enumerate(base.placement) if qubit is not None]

    placement = list(base.placement)
    placement[empty[len(empty) // 2]] = base.placement[filled[3]]
    cases.append(("duplicate", _variant(base, "duplicate", placement=placement)))

    placement = list(base.placement)
    placement[filled[len(filled) // 3]] = None
    cases.append(("missing", _variant(base, "missing", placement=placement)))

    words = bt.add_bank_conflict(base.words, base.beats, bt.rows_of(MAX_QUBITS))
    cases.append(("bank conflict", _variant(base, "bank conflict", words=words)))
    words, beats = bt.stretch_span(base.words, base.beats)
    cases.append(("span", _variant(base, "span", words=words, beats=beats)))

    # The build's checks per processor on one processor, then one more
    limit = bt.proc_checks(MAX_GENS)
    words, beats = bt.fill_processor(base.words, base.beats, base.placement, 5, limit)
    cases.append(("good at the check limit", _variant(base, "at the check limit", words=words, beats=beats)))
    words, beats = bt.fill_processor(base.words, base.beats, base.placement, 5, limit + 1)
    cases.append(("past the check limit", _variant(base, "past the check limit", words=words, beats=beats)))
    return cases


def _variant(base, name, placement=None, words=None, beats=None):
    return type(base)(f"checker {name}", base.n, base.h, placement if placement is not None else list(base.placement),
                      words if words is not None else base.words.copy(), base.beats if beats is None else beats)


@cocotb.test()
async def test_commit_checker(dut):
    bench = await open_bench(dut, 13)
    rng = np.random.default_rng(SEED + 13)
    bp = bp_model()
    problems = []
    cases = checker_cases(rng)
    for label, case in cases:
        await bench.load(case)
        expected = bp.check_tables(case.model_tables(), case.n, case.num_checks, max_gens=MAX_GENS)
        seen, cycles = await bench.run_check()
        bench.log.info("checker %s: seen %s, model %s, %d cycles", label, seen, expected, cycles)
        if not label.startswith("good") and expected is None:
            problems.append(f"{label}: the model's check finds no violation, the case is not built right")
        if label.startswith("good") and expected is not None:
            problems.append(f"{label}: the model's check finds {expected}, the case is not built right")
        if label == "past the check limit" and (expected is None or expected[:2] != (bp.VIOLATION_SCHEDULE,
                                                                                     bp.SCHEDULE_CHECKS)):
            problems.append(f"{label}: the model's check finds {expected}, not the check limit")
        if seen != (tuple(expected) if expected is not None else None):
            problems.append(f"{label}: chk_violation {seen}, model {expected}")
    finish(bench, problems, "commit checker", len(cases))


# Iteration length on the product codes


@cocotb.test()
async def test_iteration_length(dut):
    bench = await open_bench(dut, 14)
    rng = np.random.default_rng(SEED + 14)
    names = ["hgp32"] if MAX_QUBITS >= 2048 else (["hgp16"] if MAX_QUBITS >= 512 else ["hgp8"])
    problems = []
    runs = 0
    for name in names:
        for lane in (0, 1):
            cases = [named_greedy_case(name, lane, rng)]
            try:
                cases.append(named_lane_case(name, lane))
            except AssertionError as problem:
                problems.append(f"{name}: {problem}")
            for case in cases:
                runs += await measure_length(bench, case, rng, problems, name)
    finish(bench, problems, "iteration length", runs)


async def measure_length(bench, case, rng, problems, name):
    # The 60-cycle target holds for the compiler's schedules of hgp32 only
    await bench.load(case)
    live = random_live(case, rng, 0.5)
    compiled = "greedy" not in case.name
    lengths_of = {}
    for soft in (0, 1):
        params = RunParams(iterations=4, scale=12, prior=32)
        if soft:
            params = soft_params(params, random_classes(case, rng), random_table(rng, params.prior))
        run = await checked_run(bench, live, params, f"{case.name} length{' soft' if soft else ''}", problems)
        starts = [cycle for cycle, _ in run.iteration_starts]
        lengths = sorted({b - a for a, b in zip(starts, starts[1:])})
        lengths_of[soft] = lengths
        bench.log.info("%s: L=%d, %s iteration length %s cycles", case.name, case.beats,
                       "soft" if soft else "hard", lengths)
        if name == "hgp32" and compiled and any(length > ITERATION_TARGET for length in lengths):
            problems.append(f"{case.name}: {'soft ' if soft else ''}iteration of {lengths} cycles,"
                            f" target {ITERATION_TARGET}")
    if lengths_of[1] and lengths_of[0] and lengths_of[1] != lengths_of[0]:
        problems.append(f"{case.name}: soft iterations of {lengths_of[1]} cycles, hard {lengths_of[0]}")
    for index in range(2):
        await checked_run(bench, error_live(case, rng, 0.02), random_params(rng), f"{case.name} run {index}",
                          problems)
    return 4


# Soft rounds


def random_classes(case, rng):
    # Every class on some check, the rest at random
    classes = [int(value) for value in rng.integers(0, CLASSES, size=case.num_checks)]
    for klass, check in enumerate(rng.permutation(case.num_checks)[:CLASSES]):
        classes[int(check)] = klass
    return classes


def random_table(rng, prior):
    # Lambda of 0, 127 and the prior (every edge's magnitude in the first
    # iteration) among random entries, class 0 on a value of its own
    table = [int(value) for value in rng.integers(1, 127, size=CLASSES)]
    slots = [int(entry) for entry in rng.permutation(CLASSES - 1)[:3] + 1]
    table[slots[0]] = 0
    table[slots[1]] = LLR_RESET
    table[slots[2]] = prior
    while table[0] in table[1:]:
        table[0] = int(rng.integers(1, 127))
    return table


def soft_params(params, classes, table):
    params.soft = 1
    params.classes = classes
    params.llr_table = table
    return params


def limited_checks(bench, live, params):
    # Checks whose limit is below 127, and whether the limit changes the result
    table = params.table()
    limited = sum(1 for klass in params.classes if table[klass] < LLR_RESET)
    hard = bp_model().bp_run(bench.case.model_tables(), np.asarray(live, dtype=np.uint8), params.iterations,
                             params.scale, params.prior)
    soft = bench.expected(live, params)
    differs = (soft.iterations_run != hard.iterations_run or list(soft.seed) != list(hard.seed) or
               not np.array_equal(soft.posteriors, hard.posteriors))
    return limited, differs


def reference_agrees(bench, live, params, problems, label):
    # The bench's reference without a limit must be the model's hard BP
    hard = bp_model().bp_run(bench.case.model_tables(), np.asarray(live, dtype=np.uint8), params.iterations,
                             params.scale, params.prior)
    mine = bp_soft_ref.soft_bp_run(bench.case.model_tables(), np.asarray(live, dtype=np.uint8), params.iterations,
                                   params.scale, params.prior)
    if (mine.iterations_run != hard.iterations_run or mine.fault != bool(hard.fault) or
            list(mine.seed) != list(hard.seed) or not np.array_equal(mine.posteriors, hard.posteriors)):
        problems.append(f"{label}: the soft reference without a limit differs from the model's BP"
                        f" (iterations {mine.iterations_run} against {hard.iterations_run})")


@cocotb.test()
async def test_soft_rounds(dut):
    bench = await open_bench(dut, 15)
    rng = np.random.default_rng(SEED + 15)
    problems = []
    runs = 0
    changed = 0
    cases = [greedy_case("soft random", MAX_QUBITS * 3 // 4, MAX_GENS * 3 // 4, MAX_QUBITS, rng),
             greedy_case("soft light", MAX_QUBITS // 2, MAX_GENS // 2, MAX_QUBITS, rng, max_weight=3)]
    for case in cases:
        weights = np.asarray(case.h).sum(axis=1)
        if not np.any(weights == 1):
            problems.append(f"{case.name}: no check of one edge, the case is not built right")
        await bench.load(case)
        tables = [("random", lambda prior: random_table(rng, prior)),
                  ("all 0", lambda prior: [0] * CLASSES),
                  ("all prior", lambda prior: [prior] * CLASSES),
                  ("all 127", lambda prior: [LLR_RESET] * CLASSES),
                  ("random", lambda prior: random_table(rng, prior))]
        for index, (name, make_table) in enumerate(tables):
            live = error_live(case, rng, 0.03, least=3) if index % 2 else random_live(case, rng, 0.2)
            params = RunParams(iterations=int(rng.integers(4, 17)), scale=int(rng.integers(8, 16)),
                               prior=int(rng.choice([16, 32, 48])))
            params = soft_params(params, random_classes(case, rng), make_table(params.prior))
            label = f"{case.name} soft table {name} {index}"
            reference_agrees(bench, live, params, problems, label)
            limited, differs = limited_checks(bench, live, params)
            changed += int(differs)
            soft_run = await checked_run(bench, live, params, label, problems)
            runs += 1

            # The same round hard, right after the soft one
            hard_params = RunParams(iterations=params.iterations, scale=params.scale, prior=params.prior)
            hard_run = await checked_run(bench, live, hard_params, f"{label} then hard", problems)
            runs += 1
            bench.log.info("%s: %d checks limited below 127, soft result %s the hard one", label, limited,
                           "differs from" if differs else "equals")

            # Under the reset table a soft round costs no cycle
            if name == "all 127" and soft_run.done_cycle is not None and hard_run.done_cycle is not None:
                soft_cycles = soft_run.done_cycle - soft_run.start_cycle
                hard_cycles = hard_run.done_cycle - hard_run.start_cycle
                if soft_cycles != hard_cycles:
                    problems.append(f"{label}: soft round under the reset table took {soft_cycles} cycles,"
                                    f" hard {hard_cycles}")
    if HAS_SOFT and changed < 4:
        problems.append(f"only {changed} soft rounds differ from hard BP in the reference, the limit is barely"
                        " exercised")
    finish(bench, problems, "soft rounds", runs)


def outcome(result):
    return (result.iterations_run, bool(result.fault), [int(q) for q in result.seed],
            np.asarray(result.posteriors).tolist())


@cocotb.test()
async def test_round_inputs_taken_at_start(dut):
    # The unit takes the iterations, scaling, prior and soft flag in the cycle
    # of start, so inputs that change during the run must not reach it. The
    # table and the classes stay driven, as the lane holds them.
    bench = await open_bench(dut, 16)
    rng = np.random.default_rng(SEED + 16)
    problems = []
    runs = 0
    case = greedy_case("inputs at start", MAX_QUBITS * 3 // 4, MAX_GENS * 3 // 4, MAX_QUBITS, rng)
    await bench.load(case)
    for index in range(6):
        soft = index % 2 == 0

        # Draw a round whose result changes with every input changed after start
        for _ in range(100):
            live = error_live(case, rng, 0.03, least=3) if index % 3 else random_live(case, rng, 0.2)
            params = RunParams(iterations=int(rng.integers(4, 17)), scale=int(rng.integers(8, 16)),
                               prior=int(rng.choice([16, 32, 48])))
            params = soft_params(params, random_classes(case, rng), random_table(rng, params.prior))
            params.soft = int(soft)
            later = RunParams(iterations=int(rng.integers(1, 17)), scale=int(rng.integers(0, 16)),
                              prior=int(rng.choice([0, 1, 64, 127])), soft=int(not soft),
                              classes=params.classes, llr_table=params.llr_table)
            flipped = RunParams(iterations=params.iterations, scale=params.scale, prior=params.prior,
                                soft=int(not soft), classes=params.classes, llr_table=params.llr_table)
            started = outcome(bench.expected(live, params))
            if started != outcome(bench.expected(live, later)) and \
                    (not HAS_SOFT or started != outcome(bench.expected(live, flipped))):
                break
        else:
            problems.append(f"round {index}: no round in 100 draws depends on the inputs changed after start")
            continue

        # Start the round, then change the inputs in the next cycle
        label = f"{'soft' if soft else 'hard'} round {index}, inputs changed after start"
        run = await bench.start_run(live, params)
        dut.iterations.value = later.iterations
        dut.scale.value = later.scale
        dut.prior.value = later.prior
        dut.soft_round.value = later.soft
        await bench.wait_done(max(bench.timeout_for(case, params), bench.timeout_for(case, later)))
        for _ in range(4):
            await RisingEdge(dut.clk)
        await bench.drain_fifo()
        found = bench.compare(live, params, run, label)
        problems.extend(found)
        runs += 1
        bench.log.info("%s: iterations %s, %d cycles%s", label, run.iterations_run,
                       run.done_cycle - run.start_cycle, "" if not found else f", {len(found)} problems")
    finish(bench, problems, "round inputs taken at start", runs)
