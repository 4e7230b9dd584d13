# Use-case tests of the lean build

import math
import os

import cocotb
import numpy as np

from env import Testbench
from lane_probes import LanePulses, collector_figures, log_collector_figures
from model import codes, errors
from scoreboard import STOP_DEADLINE, stop_name

PROGRESS_EVERY = 25

# Builds for the runner, hgp32 needs the full-size tables
TEST_BUILDS = {
    "test_case1_latency": "full",
    "test_case5_reload": "full",
}

# Use case 1 figures
CASE1_ROUNDS = 300
CASE1_ERROR_RATE = 0.005
CASE1_TARGET_CYCLES = 800
CASE1_TARGET_FRACTION = 0.99
CASE1_DEADLINE = 1000

# Error seed of the second use case 1 seed set, which make test-case1-check
# selects with BOL_CASE1_SEED_SET=check. It was fixed before any run on it
# and took no part in a design choice, so it checks the latency target on
# rounds that nothing was tuned to.
CASE1_CHECK_SEED = 83117

# Use case 2 figures
CASE2_ROUNDS = 200
CASE2_ERROR_RATE = 0.001
CASE2_MEASUREMENT_RATE = 0.001
CASE2_PERIOD = 533
CASE2_READY_PROBABILITY = 0.75

# Use case 5 figures
CASE5_LONG_DEADLINE = 65535


class DataState:
    def __init__(self, code, rng):
        self.code = code
        self.rng = rng
        self.x = np.zeros(code.n, dtype=np.uint8)
        self.z = np.zeros(code.n, dtype=np.uint8)

    def add_errors(self, rate):
        self.x ^= np.asarray(errors.iid_errors(self.code.n, rate, self.rng), dtype=np.uint8)
        self.z ^= np.asarray(errors.iid_errors(self.code.n, rate, self.rng), dtype=np.uint8)

    def measure(self, measurement_rate=0.0):
        if measurement_rate <= 0:
            return errors.measured_syndromes(self.code, self.x, self.z)
        flips_x = errors.measurement_errors(self.code.mz, measurement_rate, self.rng)
        flips_z = errors.measurement_errors(self.code.mx, measurement_rate, self.rng)
        return errors.measured_syndromes(self.code, self.x, self.z, flips_x, flips_z)


def nearest_rank(values, fraction):
    ordered = sorted(values)
    return ordered[max(0, math.ceil(fraction * len(ordered)) - 1)]


def case1_error_seed(tb):
    seed_set = os.environ.get("BOL_CASE1_SEED_SET", "tuning")
    if seed_set == "tuning":
        return seed_set, 1000 + tb.seed
    if seed_set == "check":
        return seed_set, CASE1_CHECK_SEED
    raise AssertionError(f"BOL_CASE1_SEED_SET is {seed_set!r}, expected tuning or check")


def frame_syndromes(code, model):
    return errors.measured_syndromes(code, model.frame[0], model.frame[1])


def check_lean_build(tb):
    if tb.features["bp"] or tb.features["readout"]:
        raise AssertionError(f"lean build expected, FEATURES report {tb.features}")


async def check_counters(tb, rounds, deadline_stops=None):
    counted = await tb.driver.read("ROUNDS")
    overruns = await tb.driver.read("OVERRUNS")
    stops = await tb.driver.read("DEADLINE_STOPS")
    framing = await tb.driver.read("FRAMING_ERRORS")
    no_code = await tb.driver.read("NO_CODE_ROUNDS")
    tb.log.info(
        "counters: ROUNDS %d OVERRUNS %d DEADLINE_STOPS %d FRAMING_ERRORS %d NO_CODE_ROUNDS %d",
        counted,
        overruns,
        stops,
        framing,
        no_code,
    )
    problems = []
    if counted != rounds:
        problems.append(f"ROUNDS {counted}, sent {rounds}")
    if framing or no_code:
        problems.append(f"FRAMING_ERRORS {framing}, NO_CODE_ROUNDS {no_code}")
    if deadline_stops is not None and stops != deadline_stops:
        problems.append(f"DEADLINE_STOPS {stops}, scoreboard saw {deadline_stops}")
    return overruns, problems


def deadline_stopped(results):
    return [result for result in results
            if any(status is not None and status.stop == STOP_DEADLINE for status in result.status)]


def uncut_count(results):
    # Rounds equal to the shadow model's uncut decode
    if any(result.uncut_equal is None for result in results):
        raise AssertionError("rounds checked without the shadow model of the uncut decode")
    return sum(1 for result in results if result.uncut_equal)


async def whole_rounds_problem(tb, results):
    # A round stopped by the deadline, a nonzero DEADLINE_STOPS or a round
    # that is not the uncut decode gives one problem, so that one cut round
    # and the rounds after it fail with a single message
    counted = await tb.driver.read("DEADLINE_STOPS")
    stopped = deadline_stopped(results)
    unequal = [result for result in results if not result.uncut_equal]
    tb.log.info("whole rounds: %d stopped by the deadline, DEADLINE_STOPS %d, %d of %d not equal to the uncut decode",
                len(stopped), counted, len(unequal), len(results))
    if not stopped and not unequal and not counted:
        return None
    stopped_indices = {result.index for result in stopped}
    first = stopped + [result for result in unequal if result.index not in stopped_indices]
    described = ", ".join(
        f"#{result.index} ({result.frame.label}) {result.uncut_difference}" for result in first[:3]
    )
    return (
        f"{len(stopped)} rounds stopped by the deadline, DEADLINE_STOPS {counted}, {len(unequal)} of"
        f" {len(results)} rounds not equal to the model's uncut decode, first {described}"
    )


async def run_paced_rounds(tb, state, count, rate, label, timeout_cycles=20000):
    # Send each round after the previous round's Z status beat
    scoreboard = tb.scoreboard
    first = scoreboard.rounds_checked
    for index in range(count):
        state.add_errors(rate)
        syndrome_x, syndrome_z = state.measure()
        beats = tb.model.syndrome_beats(syndrome_x, syndrome_z)
        await tb.send_round(beats, label=f"{label} round {index}")
        await scoreboard.wait_rounds(first + index + 1, timeout_cycles)
        if (index + 1) % PROGRESS_EVERY == 0 or index + 1 == count:
            latencies = [result.latency for result in scoreboard.results[first:]]
            tb.log.info(
                "%s: %d of %d rounds, mean latency %.1f, max %d, deadline stops %d, mismatches %d",
                label,
                index + 1,
                count,
                sum(latencies) / len(latencies),
                max(latencies),
                sum(scoreboard.deadline_stops),
                scoreboard.mismatches,
            )
    return scoreboard.results[first:]


@cocotb.test()
async def test_case1_latency(dut):
    tb = Testbench(dut)
    await tb.start()
    tb.require_build(max_qubits=2048, max_gens=1024, engines=4)
    check_lean_build(tb)
    pulses = LanePulses(tb)

    # Code and model
    code = codes.named_code("hgp32")
    seed_set, error_seed = case1_error_seed(tb)
    tb.log.info(
        "case 1: %s, n=%d mX=%d mZ=%d, seed %d, %s seed set with error seed %d",
        code.name, code.n, code.mx, code.mz, tb.seed, seed_set, error_seed,
    )
    shadow = tb.new_model()
    tb.attach_scoreboard(shadow=shadow)
    await tb.load_code(code, models=[tb.model, shadow], brisk=True)
    await tb.driver.set_parameters(deadline=CASE1_DEADLINE)

    # Seeded rounds
    state = DataState(code, np.random.default_rng(error_seed))
    pulses.start()
    results = await run_paced_rounds(tb, state, CASE1_ROUNDS, CASE1_ERROR_RATE, "case 1")
    pulses.stop()

    # Latency figures
    latencies = [result.latency for result in results]
    within = sum(1 for value in latencies if value <= CASE1_TARGET_CYCLES)
    percentile = nearest_rank(latencies, CASE1_TARGET_FRACTION)
    late = [value for value in latencies if value > CASE1_DEADLINE]
    stopped = deadline_stopped(results)
    equal = uncut_count(results)
    flips = [[result.status[lane].flips for result in results] for lane in (0, 1)]
    worst_flips = [max(x_flips, z_flips) for x_flips, z_flips in zip(*flips)]
    tb.log.info(
        "case 1 latency, last syndrome beat to Z status beat: mean %.1f, p99 %d, max %d cycles",
        sum(latencies) / len(latencies),
        percentile,
        max(latencies),
    )
    tb.log.info(
        "case 1 flips per round: mean X %.2f Z %.2f, p99 of the larger %d, max %d",
        sum(flips[0]) / len(results),
        sum(flips[1]) / len(results),
        nearest_rank(worst_flips, CASE1_TARGET_FRACTION),
        max(worst_flips),
    )
    tb.log.info(
        "case 1: %d of %d rounds within %d cycles (%.1f%%), %d rounds stopped by the deadline (X %d Z %d),"
        " %d past %d",
        within,
        len(latencies),
        CASE1_TARGET_CYCLES,
        100.0 * within / len(latencies),
        len(stopped),
        tb.scoreboard.deadline_stops[0],
        tb.scoreboard.deadline_stops[1],
        len(late),
        CASE1_DEADLINE,
    )
    tb.log.info("case 1: %d of %d rounds equal to the model's uncut decode bit for bit", equal, len(results))

    # Epoch lengths and sweeps after a commit, reported only
    log_collector_figures(tb.log, "case 1", collector_figures(pulses, results))

    # Counters, scoreboard and the deadline first, so that a latency miss alone
    # gives the one failure message below. Every round must end whole, as the
    # model decodes it with no deadline.
    overruns, problems = await check_counters(tb, CASE1_ROUNDS)
    if overruns:
        problems.append(f"OVERRUNS {overruns} with paced rounds")
    whole = await whole_rounds_problem(tb, results)
    if whole:
        problems.append(whole)
    if late:
        problems.append(f"{len(late)} rounds past {CASE1_DEADLINE} cycles, worst {max(late)}")
    tb.scoreboard.finish()
    if problems:
        raise AssertionError("case 1: " + "; ".join(problems))

    # Latency target
    if within >= CASE1_TARGET_FRACTION * len(latencies):
        tb.log.info("case 1 MET: 99%% of rounds end within %d cycles", CASE1_TARGET_CYCLES)
    else:
        raise AssertionError(
            f"case 1 latency target missed: {100.0 * within / len(latencies):.1f}% of rounds within "
            f"{CASE1_TARGET_CYCLES} cycles, p99 {percentile}, max {max(latencies)}"
        )


@cocotb.test()
async def test_case2_streaming(dut):
    tb = Testbench(dut)
    await tb.start()
    tb.require_build(max_qubits=512, max_gens=256, engines=2)
    check_lean_build(tb)

    # Code, model and a shadow model that keeps its own uncut decode
    code = codes.named_code("hgp16")
    tb.log.info("case 2: %s, n=%d mX=%d mZ=%d, seed %d", code.name, code.n, code.mx, code.mz, tb.seed)
    shadow = tb.new_model()
    tb.attach_scoreboard(shadow=shadow)
    await tb.load_code(code, models=[tb.model, shadow], brisk=True)
    tb.sink.set_random_stalls(CASE2_READY_PROBABILITY)
    tb.source.gap_probability = 0.1

    # Rounds at a fixed period, start of frame to start of frame
    state = DataState(code, np.random.default_rng(2000 + tb.seed))
    start = tb.clock.cycle() + 4
    frames = []
    for index in range(CASE2_ROUNDS):
        await tb.clock.wait_until(start + index * CASE2_PERIOD)
        state.add_errors(CASE2_ERROR_RATE)
        syndrome_x, syndrome_z = state.measure(CASE2_MEASUREMENT_RATE)
        beats = tb.model.syndrome_beats(syndrome_x, syndrome_z)
        frames.append(await tb.send_round(beats, label=f"case 2 round {index}"))
        if (index + 1) % PROGRESS_EVERY == 0:
            tb.log.info(
                "case 2: %d of %d frames sent, %d answered, mismatches %d",
                index + 1,
                CASE2_ROUNDS,
                tb.scoreboard.rounds_checked,
                tb.scoreboard.mismatches,
            )
    await tb.scoreboard.wait_rounds(CASE2_ROUNDS, 20000)

    # Frame spacing as seen at the port
    spacing = [later.record.first_cycle - earlier.record.first_cycle for earlier, later in zip(frames, frames[1:])]
    held = [frame.record.first_cycle - frame.record.first_offer_cycle for frame in frames]
    tb.log.info(
        "case 2: frame spacing %d to %d cycles, first beat held off at most %d cycles, output stalled %d cycles",
        min(spacing),
        max(spacing),
        max(held),
        len(tb.sink.ready_low_cycles),
    )

    # Probe round: the model frame's own syndrome gives ZERO only if the block's frame matches
    tb.sink.set_random_stalls(1.0)
    probe_x, probe_z = frame_syndromes(code, tb.model)
    await tb.send_round(tb.model.syndrome_beats(probe_x, probe_z), label="case 2 frame probe")
    await tb.scoreboard.wait_rounds(CASE2_ROUNDS + 1, 5000)
    probe = tb.scoreboard.results[-1]
    tb.log.info(
        "case 2 frame probe: X %s, Z %s",
        probe.status[0].describe() if probe.status[0] else "missing",
        probe.status[1].describe() if probe.status[1] else "missing",
    )

    # Counters, frames and end of test
    overruns, problems = await check_counters(tb, CASE2_ROUNDS + 1, sum(tb.scoreboard.deadline_stops))
    errors_flags = await tb.driver.read("ERRORS")
    if overruns or errors_flags & 1:
        problems.append(f"OVERRUNS {overruns}, ERRORS 0x{errors_flags:02x}")
    if any(status is None or status.stop != 0 for status in probe.status):
        problems.append("frame probe round not answered ZERO on both lanes")
    differences = tb.scoreboard.frame_differences()
    tb.log.info(
        "case 2: model frame after the block's commits differs from the model's own decode in X %d, Z %d bits",
        differences[0],
        differences[1],
    )
    if any(differences):
        problems.append(f"frame differs from the model's own decode: {differences}")
    tb.scoreboard.finish()
    if problems:
        raise AssertionError("case 2: " + "; ".join(problems))
    tb.log.info("case 2: %d rounds at %d cycles, no overrun, frame equal to the model", CASE2_ROUNDS, CASE2_PERIOD)


@cocotb.test()
async def test_case5_reload(dut):
    # The large code may stay from use case 1, since the reload under test is
    # the small code's
    large = codes.named_code("hgp32")
    tb = Testbench(dut)
    await tb.start(keep=lambda: tb.plan_load(large).load)
    tb.require_build(max_qubits=2048, max_gens=1024)
    check_lean_build(tb)

    # Large code first, uncut by the deadline, until its frame holds bits
    tb.attach_scoreboard()
    await tb.load_code(large, models=[tb.model], brisk=True)
    await tb.driver.set_parameters(deadline=CASE5_LONG_DEADLINE)
    state = DataState(large, np.random.default_rng(5000 + tb.seed))
    rounds = 0
    large_results = []
    while rounds < 40:
        large_results += await run_paced_rounds(tb, state, 10, CASE1_ERROR_RATE, "case 5 hgp32")
        rounds += 10
        if all(np.count_nonzero(tb.model.frame[lane]) for lane in (0, 1)):
            break
    latencies = [result.latency for result in large_results]
    stops = sorted({result.status[lane].stop for result in large_results for lane in (0, 1)})
    tb.log.info(
        "case 5: uncut hgp32 rounds at p=%.3f take mean %.1f, max %d cycles, stop codes %s",
        CASE1_ERROR_RATE,
        sum(latencies) / len(latencies),
        max(latencies),
        [stop_name(stop) for stop in stops],
    )
    frame_bits = [int(np.count_nonzero(tb.model.frame[lane])) for lane in (0, 1)]
    tb.log.info("case 5: %d rounds on hgp32 leave frame weights X %d Z %d", rounds, *frame_bits)
    if not all(frame_bits):
        raise AssertionError(f"case 5 setup: hgp32 rounds left frame weights {frame_bits}")
    old_model = tb.model

    # Small code on a fresh model, round numbers carried on
    small = codes.named_code("hgp16")
    fresh = tb.new_model()
    await tb.load_code(small, models=[fresh])
    fresh.round_number = old_model.round_number
    tb.scoreboard.model = fresh
    tb.model = fresh
    await tb.driver.set_parameters(deadline=CASE1_DEADLINE)

    # Zero syndrome round: any stale frame bit would show as live syndrome
    zero_x = np.zeros(small.mz, dtype=np.uint8)
    zero_z = np.zeros(small.mx, dtype=np.uint8)
    await tb.send_round(fresh.syndrome_beats(zero_x, zero_z), label="case 5 zero after reload")
    await tb.scoreboard.wait_rounds(rounds + 1, 5000)
    first = tb.scoreboard.results[-1]
    tb.log.info("case 5: zero round after the reload answered in %s cycles", first.latency)
    zero_problem = None
    if any(status is None or status.stop != 0 for status in first.status):
        zero_problem = "first round after the reload not answered ZERO on both lanes"
        tb.log.error("case 5: %s", zero_problem)

    # Decoding on the small code against the fresh model
    state = DataState(small, np.random.default_rng(5500 + tb.seed))
    await run_paced_rounds(tb, state, 50, 0.005, "case 5 hgp16")
    overruns, problems = await check_counters(tb, rounds + 51, sum(tb.scoreboard.deadline_stops))
    if zero_problem:
        problems.append(zero_problem)
    tb.scoreboard.finish()
    if problems:
        raise AssertionError("case 5: " + "; ".join(problems))
    tb.log.info("case 5: hgp16 after hgp32 decodes as on a fresh model, no stale entry or frame bit seen")
