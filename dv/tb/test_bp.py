# Top-level tests of the BP pre-decoder

import copy
import os
import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from driver import BP_BEATS_ADDRESS
from env import Testbench, code_table_writes, table_load
from model import bp, bp_schedule, codes, errors
from scoreboard import STOP_BP_FAULT, STOP_CONVERGED, STOP_DEADLINE, STOP_FLIP_CAP, STOP_ZERO
from test_usecases import deadline_stopped, nearest_rank, uncut_count, whole_rounds_problem

# The unit bench's schedule helpers build the faulty schedules
UNIT_BP_DIR = Path(__file__).resolve().parents[1] / "unit" / "bp"
if str(UNIT_BP_DIR) not in sys.path:
    sys.path.append(str(UNIT_BP_DIR))

import bp_tables as schedule_tools  # noqa: E402


def iteration_cycles(beats):
    # An iteration takes L + D + the build's overhead
    return beats + bp.DELAY + schedule_tools.ITER_OVERHEAD

# Builds for the runner: the BP test build, and the full-size BP build for
# use case 1 and the hgp32 iteration length
TEST_BUILDS = {
    "test_case4_bp_matches_model": "bp",
    "test_case1_with_bp": "full_bp",
    "test_iteration_length_hgp32": "full_bp",
    "test_iteration_length_hgp32_soft": "full_bp",
    "test_reserve_cuts_bp": "bp",
    "test_deadline_inside_seed": "bp",
    "test_deadline_inside_seed_non_monotonic": "bp",
    "test_schedule_fault": "bp",
    "test_bp_off_by_register": "bp",
    "test_bp_off_in_one_lane_by_beats": "bp",
    "test_reload_smaller_code_with_bp": "bp",
    "test_loader_refuses_bad_schedules": "bp",
    "test_reserve_written_mid_round": "bp",
    "test_flip_cap_after_seed": "bp",
}

NO_DEADLINE = 0xFFFF
UNCAPPED = 1024
ROUND_TIMEOUT = 40000
PROGRESS_EVERY = 25
ITERATION_TARGET = 60
LONG_SEED = 16

# Cycles from the last syndrome beat to the first BP iteration at most; a
# reserve cut is accepted only if the next iteration could not have started
# after this long
BP_START_SLACK = 64

# Use case 4 and use case 1 figures
CASE4_PATTERNS = int(os.environ.get("BOL_CASE4_PATTERNS", "100"))
CASE4_ERROR_RATE = 0.02
CASE1_ROUNDS = 300
CASE1_ERROR_RATE = 0.005
CASE1_TARGET_CYCLES = 800
CASE1_TARGET_FRACTION = 0.99
CASE1_DEADLINE = 1000

LANES = ("X", "Z")
VIOLATION_TABLE_EXTENDED = 3
ERROR_BP_FAULT = 6
ERROR_COMMIT_REFUSED = 3


# Schedules, compiled once per code, lane and size

_COMPILED = {}


def compile_lane(code, lane, size, seed=0):
    key = (code.name, lane, size["max_qubits"], size["max_gens"], seed)
    if key not in _COMPILED:
        cache = os.path.join(os.environ.get("BUILD_DIR", "build"), "bp_schedules")
        _COMPILED[key] = bp_schedule.lane_schedule(code, lane, size["max_qubits"], seed=seed, cache_dir=cache,
                                                   max_gens=size["max_gens"])
    return copy.deepcopy(_COMPILED[key])


def mirror_rows(tables):
    # Mirror the rows of every bank, in the placement and in the schedule, so
    # the slot scan meets the last row's qubits first; banks and so every
    # loader rule are unchanged
    rows = tables.rows

    def mirror(slot):
        return (rows - 1 - slot // bp.BANKS) * bp.BANKS + slot % bp.BANKS

    placement = [None] * len(tables.placement)
    for slot, qubit in enumerate(tables.placement):
        placement[mirror(slot)] = qubit
    words = np.array(tables.words, dtype=np.uint64, copy=True)
    for proc in range(bp.PROCS):
        for beat in range(tables.beats):
            word = int(words[proc, beat])
            reads = schedule_tools.word_reads(word)
            if reads:
                keep = word & ~((1 << (schedule_tools.PORT_FIELD_W * schedule_tools.PORTS)) - 1)
                words[proc, beat] = keep | schedule_tools.schedule_word({p: mirror(s) for p, s in reads.items()})
    return bp.BpTables(beats=tables.beats, placement=placement, words=words)


def faulty_schedule(code, lane, size, rng):
    # A greedy schedule that ignores the pending rule: it passes every loader
    # rule and still reads a posterior before its write-back
    _, checks = code.lane_matrices(lane)
    placement = list(compile_lane(code, lane, size).placement)
    for _ in range(20):
        try:
            words, beats = schedule_tools.greedy_schedule(checks, placement, rng, delay=0,
                                                          limit=bp.proc_checks(size["max_gens"]))
        except schedule_tools.ScheduleError:
            continue
        tables = bp.BpTables(beats=beats, placement=placement, words=words)
        if (bp.check_tables(tables, code.n, checks.shape[0], max_gens=size["max_gens"]) is None
                and bp.pending_fault(tables) is not None):
            return tables
    raise AssertionError(f"{code.name} {LANES[lane]}: no faulty schedule that passes the loader in 20 draws")


# Bench bring-up, loading and rounds


async def open_bench(dut, max_qubits=None, keep=None):
    # keep(tb) gives the load the test makes first, which an earlier test may
    # have left in the block
    tb = Testbench(dut)
    await tb.start(keep=None if keep is None else lambda: keep(tb))
    if not tb.features["bp"]:
        raise AssertionError(f"this test needs a build with BP, FEATURES report {tb.features}")
    if max_qubits is not None:
        tb.require_build(max_qubits=max_qubits)
    tb.attach_scoreboard()
    return tb


def bp_writes(bp_tables):
    writes = []
    for lane, tables in enumerate(bp_tables):
        writes += bp.table_writes(tables, lane)
    return writes


def bp_load(code, bp_tables):
    writes = code_table_writes(code) + bp_writes(bp_tables)
    bp_beats = (bp_tables[0].beats, bp_tables[1].beats)
    return table_load(code.n, code.mx, code.mz, writes, bp_beats), writes, bp_beats


async def load_bp_code(tb, code, bp_tables, expect_valid=True, brisk=True):
    # Geometry and BP_BEATS first, then every table word in random order
    driver = tb.driver
    start = tb.clock.cycle()
    load, writes, bp_beats = bp_load(code, bp_tables)
    if expect_valid:
        status = await tb.load_tables(load, writes, 16, brisk=brisk, bp_beats=bp_beats)
    else:
        port = tb.tables_port
        saved = (port.address_delay_probability, port.data_gap_probability, port.ready_probability)
        if brisk:
            port.address_delay_probability = 0.1
            port.data_gap_probability = 0.05
            port.ready_probability = 0.9
        try:
            await driver.request_load()
            await driver.write_geometry(code.n, code.mx, code.mz, bp_beats)
            await driver.write_entries(driver.shuffled_entries(writes), 16)
            status = await driver.commit_load(expect_valid=expect_valid)
        finally:
            port.address_delay_probability, port.data_gap_probability, port.ready_probability = saved
    if status is None:
        tb.log.info("%s kept with BP tables (L = %d and %d)", code.name, *bp_beats)
    else:
        tb.log.info("%s loaded with BP tables (L = %d and %d) in %d cycles, STATUS %s", code.name, *bp_beats,
                    tb.clock.cycle() - start, {name: value for name, value in status.items() if value})
    if expect_valid:
        violation = await driver.read("VIOLATION")
        if violation:
            raise AssertionError(f"VIOLATION 0x{violation:08x} after a clean load")
        tb.model.load_code(code, bp_tables)
    return status


def code_tables(tb, code, mirror=False):
    tables = [compile_lane(code, lane, tb.size) for lane in (0, 1)]
    if mirror:
        tables = [mirror_rows(item) for item in tables]
    return tables


async def open_code(dut, name, max_qubits=None, mirror=False):
    code = codes.named_code(name)
    tb = await open_bench(dut, max_qubits, keep=lambda tb: bp_load(code, code_tables(tb, code, mirror))[0])
    tb.code = code
    tb.bp_tables = code_tables(tb, code, mirror)
    await load_bp_code(tb, tb.code, tb.bp_tables)
    return tb


def error_pattern(code, rng, rate):
    error_x = errors.iid_errors(code.n, rate, rng)
    error_z = errors.iid_errors(code.n, rate, rng)
    return list(errors.measured_syndromes(code, error_x, error_z))


def frame_beats(tb, live):
    # Offset the wanted live syndrome by the model's frame
    measured = [np.asarray(live[lane], dtype=np.uint8) ^ tb.model.frame_syndrome(lane) for lane in (0, 1)]
    return tb.model.syndrome_beats(*measured)


def zero_pattern(code):
    return [np.zeros(code.mz, dtype=np.uint8), np.zeros(code.mx, dtype=np.uint8)]


async def decode(tb, live, label, timeout=ROUND_TIMEOUT):
    if tb.scoreboard.pending:
        raise AssertionError(f"{label}: {len(tb.scoreboard.pending)} rounds still in flight")
    count = tb.scoreboard.rounds_checked + 1
    await tb.send_round(frame_beats(tb, live), label=label)
    await tb.scoreboard.wait_rounds(count, timeout)
    return tb.scoreboard.results[-1]


async def probe(tb, label, problems):
    # A zero live syndrome against the model's frame shows any frame difference
    result = await decode(tb, zero_pattern(tb.code), f"probe after {label}")
    if [status.stop for status in result.status] != [STOP_ZERO, STOP_ZERO]:
        problems.append(f"probe after {label}: {describe(result)}, the frames differ")
    return result


def describe(result):
    return ", ".join(
        f"{LANES[lane]} {status.describe()}" if status is not None else f"{LANES[lane]} missing"
        for lane, status in enumerate(result.status)
    )


def predict_lanes(tb, live, parameters=None):
    # The model's lane predictions for a live syndrome, BP uncut by the reserve
    params = dict(tb.driver.snapshot_parameters(), **(parameters or {}))
    bp_parameters = {"iterations": min(params["bp_iterations"], bp.MAX_ITERATIONS), "scale": params["bp_scale"],
                     "prior": params["bp_prior"], "reserve": params["bp_reserve"]}
    return [tb.model.predict_lane(lane, np.asarray(live[lane], dtype=np.uint8), params["flip_cap"], bp_parameters)
            for lane in (0, 1)]


def seed_cuts(result, lanes):
    # Lanes stopped by the deadline inside the seed that the model predicts
    return sum(1 for lane in (0, 1) if result.status[lane] is not None and result.status[lane].stop == STOP_DEADLINE
               and result.status[lane].seeded < len(lanes[lane].seed))


def reserve_cuts(result, lanes):
    return sum(1 for lane in (0, 1) if result.status[lane] is not None
               and result.status[lane].stop != STOP_BP_FAULT
               and result.status[lane].bp_iterations < lanes[lane].bp_iterations)


def finish(tb, problems, name):
    tb.scoreboard.finish()
    if problems:
        raise AssertionError(f"{name}: " + "; ".join(problems[:6]))
    tb.log.info("%s: passed, %d rounds checked", name, tb.scoreboard.rounds_checked)


# Use cases


@cocotb.test()
async def test_case4_bp_matches_model(dut):
    tb = await open_code(dut, "hgp16")
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    rng = np.random.default_rng(4000 + tb.seed)
    problems = []
    seeded = early = 0
    tb.log.info("case 4: %d patterns at %.1f%% on hgp16 (BOL_CASE4_PATTERNS sets the count)",
                CASE4_PATTERNS, 100 * CASE4_ERROR_RATE)
    for index in range(CASE4_PATTERNS):
        live = error_pattern(tb.code, rng, CASE4_ERROR_RATE)
        expected = predict_lanes(tb, live)
        seeded += sum(len(lane.seed) for lane in expected)
        early += sum(1 for lane in expected if 0 < lane.bp_iterations < tb.driver.parameters["bp_iterations"])
        await decode(tb, live, f"pattern {index}")
        if (index + 1) % PROGRESS_EVERY == 0 or index + 1 == CASE4_PATTERNS:
            tb.log.info("case 4: %d of %d patterns, %d seeded qubits so far, %d lanes converged early,"
                        " mismatches %d", index + 1, CASE4_PATTERNS, seeded, early, tb.scoreboard.mismatches)
    if seeded == 0:
        problems.append("no pattern seeded a qubit, BP output not exercised")
    finish(tb, problems, "case 4 with BP")


@cocotb.test()
async def test_case1_with_bp(dut):
    tb = await open_code(dut, "hgp32", max_qubits=2048)

    # Shadow model of the uncut decode, which no reserve or deadline cuts
    shadow = tb.new_model()
    shadow.load_code(tb.code, tb.bp_tables)
    shadow.round_number = tb.model.round_number
    tb.scoreboard.shadow = shadow
    await tb.driver.set_parameters(deadline=CASE1_DEADLINE)
    rng = np.random.default_rng(1000 + tb.seed)
    problems = []
    x_error = np.zeros(tb.code.n, dtype=np.uint8)
    z_error = np.zeros(tb.code.n, dtype=np.uint8)
    first = tb.scoreboard.rounds_checked
    for index in range(CASE1_ROUNDS):
        x_error ^= errors.iid_errors(tb.code.n, CASE1_ERROR_RATE, rng)
        z_error ^= errors.iid_errors(tb.code.n, CASE1_ERROR_RATE, rng)
        syndrome = errors.measured_syndromes(tb.code, x_error, z_error)
        count = tb.scoreboard.rounds_checked + 1
        await tb.send_round(tb.model.syndrome_beats(*syndrome), label=f"case 1 round {index}")
        await tb.scoreboard.wait_rounds(count, ROUND_TIMEOUT)
        if (index + 1) % PROGRESS_EVERY == 0 or index + 1 == CASE1_ROUNDS:
            latencies = [result.latency for result in tb.scoreboard.results[first:]]
            tb.log.info("case 1 with BP: %d of %d rounds, mean latency %.1f, max %d, deadline stops %s,"
                        " mismatches %d", index + 1, CASE1_ROUNDS, sum(latencies) / len(latencies),
                        max(latencies), tb.scoreboard.deadline_stops, tb.scoreboard.mismatches)

    # Figures
    results = tb.scoreboard.results[first:]
    latencies = [result.latency for result in results]
    within = sum(1 for value in latencies if value <= CASE1_TARGET_CYCLES)
    late = [value for value in latencies if value > CASE1_DEADLINE]
    stopped = deadline_stopped(results)
    reserve_cut = [result for result in results if result.bp_caps]
    equal = uncut_count(results)
    tb.log.info("case 1 with BP: %d of %d rounds within %d cycles, 99th percentile %d, max %d, mean %.1f", within,
                len(latencies), CASE1_TARGET_CYCLES, nearest_rank(latencies, CASE1_TARGET_FRACTION),
                max(latencies), sum(latencies) / len(latencies))
    tb.log.info("case 1 with BP: %d rounds stopped by the deadline (X %d Z %d), %d cut by BP's reserve, %d past %d",
                len(stopped), tb.scoreboard.deadline_stops[0], tb.scoreboard.deadline_stops[1], len(reserve_cut),
                len(late), CASE1_DEADLINE)
    tb.log.info("case 1 with BP: %d of %d rounds equal to the model's uncut decode bit for bit", equal, len(results))

    # Whole rounds and the deadline ahead of the latency target
    whole = await whole_rounds_problem(tb, results)
    if whole:
        problems.append(whole)
    if late:
        problems.append(f"{len(late)} rounds past {CASE1_DEADLINE} cycles, worst {max(late)}")
    if not problems and within < CASE1_TARGET_FRACTION * len(latencies):
        problems.append(f"case 1 latency target missed: {within} of {len(latencies)} rounds within"
                        f" {CASE1_TARGET_CYCLES} cycles")
    finish(tb, problems, "case 1 with BP")


# Iteration length


def lane_probe(dut, lane_name, signal):
    try:
        return getattr(getattr(getattr(dut, lane_name), "u_lane"), signal)
    except AttributeError as problem:
        raise AssertionError(f"probe bol_top.{lane_name}.u_lane.{signal} is not reachable ({problem});"
                             " each lane must carry its BP unit's iteration start as"
                             f" {signal}, visible to the testbench")


async def watch_pulses(tb, handle, cycles):
    while True:
        await FallingEdge(tb.dut.clk)
        if handle.value.is_resolvable and int(handle.value):
            cycles.append(tb.clock.cycle())


async def iteration_length(dut, soft):
    tb = await open_code(dut, "hgp32", max_qubits=2048)
    label = "soft " if soft else ""
    problems = []
    starts = [[], []]
    for lane, name in enumerate(("u_x_lane", "u_z_lane")):
        cocotb.start_soon(watch_pulses(tb, lane_probe(dut, name, "bp_iteration_start"), starts[lane]))

    # Dense syndromes keep BP from converging, so it runs every iteration.
    # Soft rounds carry random classes under a table that limits the low classes.
    await tb.driver.set_parameters(deadline=NO_DEADLINE, bp_iterations=8)
    rng = np.random.default_rng(3200 + tb.seed)
    if soft:
        await tb.driver.set_llr_table([0, 3, 6, 9, 12, 16, 20, 25, 30, 36, 44, 52, 64, 80, 100, 127])
        await tb.driver.set_soft(1)
    for index in range(3):
        live = [(rng.random(tb.code.mz) < 0.3).astype(np.uint8), (rng.random(tb.code.mx) < 0.3).astype(np.uint8)]
        if not soft:
            await decode(tb, live, f"dense round {index}")
            continue
        beats = frame_beats(tb, live) + tb.model.class_beats(rng.integers(0, 16, tb.code.mz),
                                                             rng.integers(0, 16, tb.code.mx))
        count = tb.scoreboard.rounds_checked + 1
        await tb.send_round(beats, label=f"dense soft round {index}")
        await tb.scoreboard.wait_rounds(count, ROUND_TIMEOUT)
    if soft:
        await tb.driver.set_soft(0)
        await tb.driver.set_llr_table([bp.LLR_RESET] * bp.CLASSES)
    # Check the exact length first, then the target, reported once for both
    # lanes so that a missed target is a single problem
    longest = []
    for lane in (0, 1):
        period = iteration_cycles(tb.bp_tables[lane].beats)
        gaps = sorted({b - a for a, b in zip(starts[lane], starts[lane][1:]) if b - a < 4 * period})
        tb.log.info("%s lane: L = %d, %d iteration starts in %srounds, iteration lengths %s (L+D+overhead %d,"
                    " target %d)", LANES[lane], tb.bp_tables[lane].beats, len(starts[lane]), label, gaps, period,
                    ITERATION_TARGET)
        if not gaps:
            problems.append(f"{LANES[lane]} lane: no two iterations in a row seen")
            continue
        if gaps != [period]:
            problems.append(f"{LANES[lane]} lane: iteration lengths {gaps}, expected L+D+overhead = {period}")
        longest.append((LANES[lane], tb.bp_tables[lane].beats, max(gaps)))
    missed = [item for item in longest if item[2] > ITERATION_TARGET]
    if missed:
        lengths = ", ".join(f"{name} lane {cycles} cycles at L = {beats}" for name, beats, cycles in missed)
        problems.append(f"BP iteration length target missed in {label}rounds: {lengths}, target {ITERATION_TARGET}")
    finish(tb, problems, f"iteration length on hgp32 in {label}rounds")


@cocotb.test()
async def test_iteration_length_hgp32(dut):
    await iteration_length(dut, soft=False)


@cocotb.test()
async def test_iteration_length_hgp32_soft(dut):
    await iteration_length(dut, soft=True)


# Reserve and deadline


@cocotb.test()
async def test_reserve_cuts_bp(dut):
    tb = await open_code(dut, "hgp16")
    rng = np.random.default_rng(500 + tb.seed)
    problems = []
    period = max(iteration_cycles(tables.beats) for tables in tb.bp_tables)
    deadline = 2000
    cuts = 0
    for fitting in (0, 1, 2, 3):
        for offset in (-period // 2, 0, period // 2):
            reserve = deadline - (fitting * period + BP_START_SLACK // 2 + offset)
            await tb.driver.set_parameters(deadline=deadline, bp_reserve=max(0, reserve), bp_iterations=16)
            live = [(rng.random(tb.code.mz) < 0.2).astype(np.uint8), (rng.random(tb.code.mx) < 0.2).astype(np.uint8)]
            lanes = predict_lanes(tb, live)
            result = await decode(tb, live, f"reserve for {fitting} iterations, offset {offset}")
            cuts += reserve_cuts(result, lanes)
            tb.log.info("reserve %d: %s, model %s", reserve, describe(result), [lane.bp_iterations for lane in lanes])
            await probe(tb, f"reserve {reserve}", problems)
    if not cuts:
        problems.append("the reserve cut no round's BP short")
    tb.log.info("reserve cuts seen: %d", cuts)
    finish(tb, problems, "reserve cuts BP")


async def seed_cut_sweep(tb, rng, problems, label):
    # Sweep the deadline across the seed of a round with a long seed, each
    # round followed by a probe of the frame
    # One strong iteration negates every qubit in two unsatisfied checks
    await tb.driver.set_parameters(bp_iterations=1, bp_prior=32, bp_scale=15, bp_reserve=0, deadline=NO_DEADLINE)
    for _ in range(200):
        density = float(rng.uniform(0.3, 0.6))
        live = [(rng.random(tb.code.mz) < density).astype(np.uint8),
                (rng.random(tb.code.mx) < density).astype(np.uint8)]
        lanes = predict_lanes(tb, live)
        if min(len(lane.seed) for lane in lanes) >= LONG_SEED:
            break
    else:
        raise AssertionError(f"{label}: no syndrome with a seed of {LONG_SEED} qubits in both lanes")
    seeds = [lane.seed for lane in lanes]
    monotonic = all(seed == sorted(seed) for seed in seeds)
    tb.log.info("%s: seeds of %d and %d qubits, ascending %s", label, len(seeds[0]), len(seeds[1]), monotonic)
    result = await decode(tb, live, f"{label} without a deadline")
    tb.log.info("%s: without a deadline %s", label, describe(result))
    period = max(iteration_cycles(tables.beats) for tables in tb.bp_tables)
    guard = tb.features["guard"]
    low = period + guard
    high = low + 3 * max(len(seed) for seed in seeds) + 60
    # About 20 deadlines a pass, each with and without output stalls: the
    # cuts fall across the whole seed at either density
    step = max(1, (high - low) // 20)
    cuts = 0
    for stalls in (False, True):
        for deadline in range(low, high, step):
            tb.sink.set_random_stalls(0.3 if stalls else 1.0)
            await tb.driver.set_parameters(deadline=deadline)
            result = await decode(tb, live, f"{label} D {deadline}{' stalled' if stalls else ''}")
            cuts += seed_cuts(result, lanes)
            tb.sink.set_random_stalls(1.0)
            await tb.driver.set_parameters(deadline=NO_DEADLINE)
            await probe(tb, f"{label} D {deadline}", problems)
    tb.sink.set_random_stalls(1.0)
    tb.log.info("%s: %d rounds cut inside the seed", label, cuts)
    if not cuts:
        problems.append(f"{label}: no deadline fell inside a seed")
    return monotonic


@cocotb.test()
async def test_deadline_inside_seed(dut):
    tb = await open_code(dut, "hgp16")
    rng = np.random.default_rng(700 + tb.seed)
    problems = []
    await seed_cut_sweep(tb, rng, problems, "seed cut")
    finish(tb, problems, "deadline inside a seed")


@cocotb.test()
async def test_deadline_inside_seed_non_monotonic(dut):
    tb = await open_code(dut, "hgp16", mirror=True)
    rng = np.random.default_rng(710 + tb.seed)
    problems = []
    monotonic = await seed_cut_sweep(tb, rng, problems, "mirrored placement")
    if monotonic:
        problems.append("the seeds are in ascending qubit order, the placement did not reorder them")
    finish(tb, problems, "deadline inside a seed, non-monotonic placement")


# Schedule fault and BP off


@cocotb.test()
async def test_schedule_fault(dut):
    tb = await open_bench(dut)
    tb.code = codes.named_code("hgp16")
    rng = np.random.default_rng(800 + tb.seed)
    problems = []
    good = compile_lane(tb.code, 1, tb.size)
    faulty = faulty_schedule(tb.code, 0, tb.size, rng)
    tb.log.info("faulty X schedule: L = %d, first pending read (beat, processor, slot) %s", faulty.beats,
                bp.pending_fault(faulty))
    tb.bp_tables = [faulty, good]
    await load_bp_code(tb, tb.code, tb.bp_tables)
    await tb.driver.write("ERRORS", 0xFF)
    await tb.driver.write("IRQ_ENABLE", 1 << ERROR_BP_FAULT)
    if int(dut.irq.value):
        problems.append("irq high before any BP fault")

    live = error_pattern(tb.code, rng, 0.03)
    result = await decode(tb, live, "round on the faulty schedule")
    tb.log.info("faulty schedule: %s", describe(result))
    if result.status[0] is None or result.status[0].stop != STOP_BP_FAULT:
        problems.append(f"X lane did not stop with BP_FAULT: {describe(result)}")
    errors_value = await tb.driver.read("ERRORS")
    if not errors_value >> ERROR_BP_FAULT & 1:
        problems.append(f"ERRORS 0x{errors_value:02x} without bit 6 after a BP fault")
    if not int(dut.irq.value):
        problems.append("irq low with BP_FAULT set and enabled")
    await tb.driver.write("ERRORS", 1 << ERROR_BP_FAULT)
    if int(dut.irq.value):
        problems.append("irq still high after ERRORS bit 6 was cleared")
    await probe(tb, "the faulty round", problems)

    # The fault repeats every round, and clears no later state
    result = await decode(tb, error_pattern(tb.code, rng, 0.03), "second round on the faulty schedule")
    if result.status[0].stop != STOP_BP_FAULT:
        problems.append(f"second faulty round: {describe(result)}")
    await tb.driver.write("IRQ_ENABLE", 0)
    finish(tb, problems, "schedule fault")


@cocotb.test()
async def test_bp_off_by_register(dut):
    tb = await open_code(dut, "hgp16")
    rng = np.random.default_rng(900 + tb.seed)
    problems = []
    await tb.driver.set_parameters(bp_iterations=0, deadline=NO_DEADLINE)
    for index in range(20):
        result = await decode(tb, error_pattern(tb.code, rng, 0.02), f"BP off round {index}")
        if any(status.bp_iterations or status.seeded for status in result.status):
            problems.append(f"round {index} with BP_ITERATIONS 0: {describe(result)}")
    await tb.driver.set_parameters(bp_iterations=8)
    seeded = 0
    for index in range(10):
        result = await decode(tb, error_pattern(tb.code, rng, 0.02), f"BP on again, round {index}")
        seeded += sum(status.seeded for status in result.status)
    if not seeded:
        problems.append("no qubit seeded after BP was turned back on")
    finish(tb, problems, "BP off by register")


@cocotb.test()
async def test_bp_off_in_one_lane_by_beats(dut):
    tb = await open_bench(dut)
    tb.code = codes.named_code("hgp16")
    rng = np.random.default_rng(950 + tb.seed)
    problems = []
    full = [compile_lane(tb.code, lane, tb.size) for lane in (0, 1)]

    # Load the X lane with its placement and BP_BEATS 0, the Z lane whole
    off = bp.BpTables(beats=0, placement=list(full[0].placement), words=full[0].words)
    tb.bp_tables = [off, full[1]]
    await load_bp_code(tb, tb.code, tb.bp_tables)
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    ran = 0
    for index in range(4):
        result = await decode(tb, error_pattern(tb.code, rng, 0.02), f"X BP off, round {index}")
        if result.status[0] is None or result.status[0].bp_iterations or result.status[0].seeded:
            problems.append(f"round {index} with X BP_BEATS 0: {describe(result)}")
        if result.status[1] is not None and result.status[1].bp_iterations:
            ran += 1
    if not ran:
        problems.append("BP never ran in the Z lane while the X lane had BP_BEATS 0")
    finish(tb, problems, "BP off in one lane by BP_BEATS")


# Flip cap after the seed


def seeded_lanes(tb, rng, wanted, rate, tries=400):
    # A pattern whose lanes meet a rule on the uncapped model prediction
    for _ in range(tries):
        live = error_pattern(tb.code, rng, rate)
        lanes = predict_lanes(tb, live, {"flip_cap": UNCAPPED})
        if wanted(lanes):
            return live, lanes
    raise AssertionError(f"no pattern at {rate} in {tries} draws has the wanted seed and SSF flips")


def seed_clears(lane):
    return bool(lane.seed) and lane.plan.stop == STOP_ZERO


def check_capped(result, lanes, cap, label, problems):
    # A seed that clears the syndrome ends the round CONVERGED whatever the
    # cap. Otherwise the cap counts SSF flips only: a cap of 0 stops the round
    # right after the seed, a cap below the uncapped count stops it after
    # exactly that many flips, and a larger one changes nothing. At the count
    # itself the stop depends on the last flip, which the scoreboard checks.
    for lane in (0, 1):
        status = result.status[lane]
        planned = lanes[lane].flips
        if seed_clears(lanes[lane]):
            wanted = (STOP_CONVERGED, 0)
        elif cap < planned or cap == 0:
            wanted = (STOP_FLIP_CAP, cap)
        elif cap > planned:
            wanted = (lanes[lane].stop, planned)
        else:
            continue
        seen = (status.stop, status.flips) if status is not None else None
        if seen != wanted or status.seeded != len(lanes[lane].seed):
            problems.append(f"{label} {LANES[lane]}: {status.describe() if status else 'no status'},"
                            f" expected stop {wanted[0]} after {len(lanes[lane].seed)} seeded and {wanted[1]} flips")


@cocotb.test()
async def test_flip_cap_after_seed(dut):
    tb = await open_code(dut, "hgp16")
    rng = np.random.default_rng(1400 + tb.seed)
    problems = []

    # Two BP iterations leave part of the error to SSF
    await tb.driver.set_parameters(deadline=NO_DEADLINE, bp_iterations=2)
    for index in range(3):
        live, lanes = seeded_lanes(tb, rng, lambda lanes: all(len(lane.seed) and lane.flips >= 2 for lane in lanes),
                                   0.03)
        planned = [lane.flips for lane in lanes]
        tb.log.info("pattern %d: seeds of %d and %d qubits, then %s SSF flips", index, len(lanes[0].seed),
                    len(lanes[1].seed), planned)
        for cap in sorted({0, 1, min(planned) - 1, min(planned), max(planned) + 1}):
            await tb.driver.set_parameters(flip_cap=cap)
            label = f"pattern {index} FLIP_CAP {cap}"
            result = await decode(tb, live, label)
            tb.log.info("%s: %s", label, describe(result))
            check_capped(result, lanes, cap, label, problems)

    # A seed that clears the syndrome ends the round CONVERGED, even with a cap of 0
    await tb.driver.set_parameters(bp_iterations=8)
    live, lanes = seeded_lanes(tb, rng, lambda lanes: any(seed_clears(lane) for lane in lanes), 0.01)
    for cap in (0, 1):
        await tb.driver.set_parameters(flip_cap=cap)
        label = f"seed alone, FLIP_CAP {cap}"
        result = await decode(tb, live, label)
        tb.log.info("%s: %s", label, describe(result))
        check_capped(result, lanes, cap, label, problems)
    await tb.driver.set_parameters(flip_cap=UNCAPPED)
    await probe(tb, "the capped rounds", problems)
    finish(tb, problems, "flip cap after the seed")


# Reload and loader


@cocotb.test()
async def test_reload_smaller_code_with_bp(dut):
    tb = await open_code(dut, "hgp16")
    rng = np.random.default_rng(1100 + tb.seed)
    problems = []
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    for index in range(10):
        await decode(tb, error_pattern(tb.code, rng, 0.03), f"hgp16 round {index}")

    # A smaller code and schedule after the larger one
    small = codes.named_code("hgp8")
    tables = [compile_lane(small, lane, tb.size) for lane in (0, 1)]
    tb.log.info("reloading hgp8 (L = %d and %d) after hgp16 (L = %d and %d)", tables[0].beats, tables[1].beats,
                tb.bp_tables[0].beats, tb.bp_tables[1].beats)
    await load_bp_code(tb, small, tables)
    tb.code = small
    tb.bp_tables = tables
    seeded = 0
    for index in range(30):
        result = await decode(tb, error_pattern(small, rng, 0.04), f"hgp8 round {index}")
        seeded += sum(status.seeded for status in result.status)
    await probe(tb, "the hgp8 rounds", problems)
    if not seeded:
        problems.append("no qubit seeded on the smaller code")
    finish(tb, problems, "reload a smaller code with BP tables")


def bank_conflict(tables):
    words = schedule_tools.add_bank_conflict(tables.words, tables.beats, tables.rows)
    return bp.BpTables(beats=tables.beats, placement=list(tables.placement), words=words)


def span_break(tables):
    words, beats = schedule_tools.stretch_span(tables.words, tables.beats)
    return bp.BpTables(beats=beats, placement=list(tables.placement), words=words)


def fill_processor(tables, proc, total):
    words, beats = schedule_tools.fill_processor(tables.words, tables.beats, tables.placement, proc, total)
    return bp.BpTables(beats=beats, placement=list(tables.placement), words=words)


def duplicate_placement(tables):
    placement = list(tables.placement)
    empty = [slot for slot, qubit in enumerate(placement) if qubit is None]
    filled = [slot for slot, qubit in enumerate(placement) if qubit is not None]
    placement[empty[len(empty) // 2]] = placement[filled[5]]
    return bp.BpTables(beats=tables.beats, placement=placement, words=np.array(tables.words, copy=True))


@cocotb.test()
async def test_loader_refuses_bad_schedules(dut):
    tb = await open_bench(dut)
    code = codes.named_code("hgp16")
    tb.code = code
    problems = []
    good = [compile_lane(code, lane, tb.size) for lane in (0, 1)]
    limit = bp.proc_checks(tb.size["max_gens"])
    cases = [("bank conflict", 0, bank_conflict(good[0])), ("span", 1, span_break(good[1])),
             ("duplicate placement", 1, duplicate_placement(good[1])),
             (f"{limit + 1} checks on processor 9", 0, fill_processor(good[0], 9, limit + 1))]
    for label, lane, broken in cases:
        num_checks = code.lane_matrices(lane)[1].shape[0]
        expected = bp.check_tables(broken, code.n, num_checks, max_gens=tb.size["max_gens"])
        if expected is None:
            problems.append(f"{label}: the model's check finds no violation, the case is not built right")
            continue
        kind, detail, entry = expected
        sub = bp.SUB_PLACEMENT if kind == bp.VIOLATION_PLACEMENT else bp.SUB_SCHEDULE
        wanted = (1 << 31 | lane << 30 | VIOLATION_TABLE_EXTENDED << 28 | kind << 24 | detail << 20 | sub << 18
                  | entry & 0xFFFF)
        tables = list(good)
        tables[lane] = broken
        await tb.driver.write("ERRORS", 0xFF)
        status = await load_bp_code(tb, code, tables, expect_valid=False)
        violation = await tb.driver.read("VIOLATION")
        errors_value = await tb.driver.read("ERRORS")
        tb.log.info("%s: STATUS %s VIOLATION 0x%08x (model 0x%08x) ERRORS 0x%02x", label,
                    {name: value for name, value in status.items() if value}, violation, wanted, errors_value)
        if status["CODE_VALID"] or not status["COMMIT_REFUSED"]:
            problems.append(f"{label}: commit not refused, STATUS {status}")
        if violation != wanted:
            problems.append(f"{label}: VIOLATION 0x{violation:08x}, model 0x{wanted:08x}"
                            f" (kind {kind} detail {detail} entry {entry})")
        if not errors_value >> ERROR_COMMIT_REFUSED & 1:
            problems.append(f"{label}: ERRORS 0x{errors_value:02x} without COMMIT_REFUSED")

    # Exactly the build's checks on one processor are accepted, which the
    # driver checks
    tb.log.info("%d checks on processor 9 of the Z lane", limit)
    await load_bp_code(tb, code, [good[0], fill_processor(good[1], 9, limit)])

    # A good load afterwards decodes
    tb.bp_tables = good
    await load_bp_code(tb, code, good)
    rng = np.random.default_rng(1200 + tb.seed)
    for index in range(5):
        await decode(tb, error_pattern(code, rng, 0.02), f"round after the refused loads {index}")
    finish(tb, problems, "loader refuses bad schedules")


@cocotb.test()
async def test_reserve_written_mid_round(dut):
    tb = await open_code(dut, "hgp16")
    rng = np.random.default_rng(1300 + tb.seed)
    problems = []
    period = max(iteration_cycles(tables.beats) for tables in tb.bp_tables)
    deadline = 3000
    tight = deadline - (period + BP_START_SLACK // 2)

    # The round latches a reserve that allows one iteration; a write of 0 lands
    # while it is received and decoded
    for index in range(4):
        await tb.driver.set_parameters(deadline=deadline, bp_reserve=tight, bp_iterations=8)
        live = [(rng.random(tb.code.mz) < 0.2).astype(np.uint8), (rng.random(tb.code.mx) < 0.2).astype(np.uint8)]
        full = predict_lanes(tb, live)
        count = tb.scoreboard.rounds_checked + 1
        frame = await tb.send_round(frame_beats(tb, live), label=f"reserve {tight}, rewritten mid-round {index}")
        await tb.clock.wait(int(rng.integers(0, period)))
        await tb.driver.set_parameters(bp_reserve=0)
        await tb.scoreboard.wait_rounds(count, ROUND_TIMEOUT)
        result = tb.scoreboard.results[-1]
        tb.log.info("round %d (written at cycle %d, frame end %s): %s, model without the reserve %s", index,
                    tb.clock.cycle(), frame.record.last_cycle, describe(result),
                    [lane.bp_iterations for lane in full])
        for lane in (0, 1):
            if result.status[lane].bp_iterations > 1:
                problems.append(f"round {index} {LANES[lane]}: {result.status[lane].bp_iterations} iterations"
                                " with a latched reserve that allows one, the mid-round write took effect")

        # The next round takes the new reserve
        result = await decode(tb, live, f"round after the reserve write {index}")
        iterations = [status.bp_iterations for status in result.status]
        if all(lane.bp_iterations > 1 for lane in full) and max(iterations) <= 1:
            problems.append(f"round after the write of BP_RESERVE 0 still ran {iterations} iterations")

    # Write BP_RESERVE 0 between the first and the last beat of a slowed frame
    source = tb.source
    saved_gaps = (source.gap_probability, source.gap_limit)
    source.gap_probability, source.gap_limit = 0.9, 12
    during = 0
    try:
        for index in range(4):
            await tb.driver.set_parameters(deadline=deadline, bp_reserve=tight, bp_iterations=8)
            live = [(rng.random(tb.code.mz) < 0.2).astype(np.uint8), (rng.random(tb.code.mx) < 0.2).astype(np.uint8)]
            count = tb.scoreboard.rounds_checked + 1
            label = f"reserve written in reception {index}"
            sending = cocotb.start_soon(tb.send_round(frame_beats(tb, live), label=label))
            await tb.clock.wait(1)
            record = tb.scoreboard.pending[-1].record
            while record.first_cycle is None:
                await tb.clock.wait(1)
            await tb.clock.wait(int(rng.integers(0, 4)))
            await tb.driver.set_parameters(bp_reserve=0)
            written = tb.clock.cycle()
            inside = not record.done
            await sending
            await tb.scoreboard.wait_rounds(count, ROUND_TIMEOUT)
            result = tb.scoreboard.results[-1]
            tb.log.info("reception round %d: first beat %d, write done %d, last beat %d%s: %s", index,
                        record.first_cycle, written, record.last_cycle, "" if inside else " (after the frame)",
                        describe(result))
            if not inside:
                continue
            during += 1
            for lane in (0, 1):
                if result.status[lane].bp_iterations > 1:
                    problems.append(f"reception round {index} {LANES[lane]}: {result.status[lane].bp_iterations}"
                                    " iterations, the write during reception took effect in the same round")
    finally:
        source.gap_probability, source.gap_limit = saved_gaps
    if not during:
        problems.append("no BP_RESERVE write landed between the first and the last beat of a frame")
    finish(tb, problems, "reserve written mid-round")
