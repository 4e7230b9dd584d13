# Soft reliability use cases

import os
import time
from types import SimpleNamespace

import cocotb
import numpy as np

from driver import logical_operators
from env import Testbench
from model import codes, noise
from scoreboard import STOP_ZERO
from test_readout import StabilizerCheck, analyse_shot, describe, load_code, plan_load
from test_usecases import check_counters, deadline_stopped, nearest_rank, uncut_count, whole_rounds_problem
from test_window_usecases import (count_reserve_cuts, cut_rounds, first_rounds_zero, frame_clear, log_latencies,
                                  log_stop_counts, read_window, require_window_build, send_at, start_window)

# Builds for the runner: latency on the full-size BP build (outside CI),
# streaming on the layout build
TEST_BUILDS = {
    "test_soft_latency": "full_bp",
    "test_soft_streaming": "bp",
}

LANES = ("X", "Z")
WINDOW = 2
ROUND_TIMEOUT = 20000
READOUT_TIMEOUT = 90000

# Soft latency figures
LATENCY_SHOTS = 30
LATENCY_SHOT_ROUNDS = 10
LATENCY_DATA_RATE = 0.001
LATENCY_MEASUREMENT_RATE = 0.001
LATENCY_TARGET_CYCLES = 800
LATENCY_TARGET_FRACTION = 0.99
LATENCY_DEADLINE = 1000
LATENCY_SEED = 8000

# Soft streaming figures; BOL_SOFT_STREAM_SHOTS sets the shot count
STREAM_SHOTS = int(os.environ.get("BOL_SOFT_STREAM_SHOTS", "20"))
STREAM_SHOT_ROUNDS = 10
STREAM_NOISE = 0.0005
STREAM_PERIOD = 533
STREAM_READY_PROBABILITY = 0.75
STREAM_SOURCE_GAPS = 0.1
STREAM_SEED = 9000
PROBE_ROUNDS = 2
PROBE_CLASS = 15

# Readout gap lowered as in the window streaming test (SPEC-RO-7)
STREAM_READOUT_LIMIT = 1200


def require_soft(tb):
    if not (tb.features["bp"] and tb.features.get("soft")):
        raise AssertionError(f"test needs a build with BP and soft reliabilities, FEATURES report {tb.features}")


async def set_study_table(tb, rate):
    table = noise.study_table(rate)
    await tb.driver.set_llr_table(table)
    active = await tb.driver.read_llr()
    if active != table:
        raise AssertionError(f"LLR_TABLE reads {active} after the apply, written {table}")
    await tb.driver.set_soft(1)
    tb.log.info("SOFT 1, study table for p = %.2f%%: %s", 100 * rate, table)
    return table


def expected_count(tb):
    return tb.scoreboard.rounds_checked + len(tb.scoreboard.pending)


# Soft latency


@cocotb.test()
async def test_soft_latency(dut):
    began = time.time()
    tb = Testbench(dut)
    await tb.start()
    tb.require_build(max_qubits=2048, max_gens=1024, engines=4)
    require_soft(tb)
    require_window_build(tb)

    # Code with BP, a shadow of the uncut decode, study table, W = 2; every
    # other register at reset
    code = codes.named_code("hgp32")
    shadow = tb.new_model()
    tb.attach_scoreboard(shadow=shadow)
    tb.code = code
    await load_code(tb, code, None, with_bp=True)
    shadow.load_code(code, plan_load(tb, code, None, True)[2])
    shadow.write_window(WINDOW)
    table = await set_study_table(tb, LATENCY_DATA_RATE)
    await start_window(tb, [tb.model, shadow])
    rounds = LATENCY_SHOTS * LATENCY_SHOT_ROUNDS
    rng = np.random.default_rng(LATENCY_SEED + tb.seed)
    lanes = noise.soft_phenomenological_shots(code, LATENCY_SHOT_ROUNDS, LATENCY_DATA_RATE,
                                              LATENCY_MEASUREMENT_RATE, LATENCY_SHOTS, rng, readout=False)
    tb.log.info("soft latency: %s, n=%d, W %d, p=q=%.1f%% with classes, %d shots of %d rounds, error seed %d,"
                " table %s", code.name, code.n, WINDOW, 100 * LATENCY_DATA_RATE, LATENCY_SHOTS, LATENCY_SHOT_ROUNDS,
                LATENCY_SEED + tb.seed, table)

    # Shots of paced rounds, a clear between shots
    scoreboard = tb.scoreboard
    first = scoreboard.rounds_checked
    for shot in range(LATENCY_SHOTS):
        if shot:
            await frame_clear(tb, [tb.model, shadow])
        for number, (beats, tuser) in enumerate(noise.soft_shot_frames(lanes, shot, readout=False)):
            await tb.send_round(beats, tuser, label=f"shot {shot} round {number}")
            await scoreboard.wait_rounds(scoreboard.rounds_checked + 1, ROUND_TIMEOUT)
        latencies = [result.latency for result in scoreboard.results[first:]]
        if (shot + 1) % 5 == 0 or shot + 1 == LATENCY_SHOTS:
            tb.log.info("soft latency: %d of %d shots, mean latency %.1f, max %d, deadline stops %d, mismatches %d",
                        shot + 1, LATENCY_SHOTS, sum(latencies) / len(latencies), max(latencies),
                        sum(scoreboard.deadline_stops), scoreboard.mismatches)
    results = scoreboard.results[first:]

    # Figures
    latencies = [result.latency for result in results]
    within = sum(1 for value in latencies if value <= LATENCY_TARGET_CYCLES)
    late = [value for value in latencies if value > LATENCY_DEADLINE]
    stopped = deadline_stopped(results)
    reserve_cut = [result for result in results if result.bp_caps]
    equal = uncut_count(results)
    log_latencies(tb, latencies, "soft rounds")
    tb.log.info("soft latency: %d of %d rounds within %d cycles (%.1f%%), p99 %d, %d rounds stopped by the deadline"
                " (X %d Z %d), %d cut by BP's reserve, %d past %d", within, len(latencies), LATENCY_TARGET_CYCLES,
                100.0 * within / len(latencies), nearest_rank(latencies, LATENCY_TARGET_FRACTION), len(stopped),
                scoreboard.deadline_stops[0], scoreboard.deadline_stops[1], len(reserve_cut), len(late),
                LATENCY_DEADLINE)
    tb.log.info("soft latency: %d of %d rounds equal to the model's uncut decode bit for bit", equal, len(results))
    iterations = [[result.status[lane].bp_iterations for result in results] for lane in (0, 1)]
    tb.log.info("soft latency: BP iterations per round, mean X %.2f Z %.2f", *(sum(v) / len(v) for v in iterations))
    log_stop_counts(tb, "soft latency", results)

    # Counters, scoreboard, whole rounds, deadline and the latency target
    overruns, problems = await check_counters(tb, rounds)
    if overruns:
        problems.append(f"OVERRUNS {overruns} with paced rounds")
    whole = await whole_rounds_problem(tb, results)
    if whole:
        problems.append(whole)
    if late:
        problems.append(f"{len(late)} rounds past {LATENCY_DEADLINE} cycles, worst {max(late)}")
    problems += first_rounds_zero(results, range(0, rounds, LATENCY_SHOT_ROUNDS))
    await tb.driver.set_soft(0)
    scoreboard.finish()
    tb.log.info("soft latency: simulation took %.0f s", time.time() - began)
    if problems:
        raise AssertionError(f"soft latency: {len(problems)} problems, first: " + "; ".join(problems[:6]))
    if within < LATENCY_TARGET_FRACTION * len(latencies):
        raise AssertionError(f"soft latency target missed: {100.0 * within / len(latencies):.1f}% of rounds within"
                             f" {LATENCY_TARGET_CYCLES} cycles, p99 {nearest_rank(latencies, 0.99)},"
                             f" max {max(latencies)}")
    tb.log.info("soft latency MET: 99%% of rounds within %d cycles, none stopped by the deadline of %d, all equal"
                " to the model's uncut decode", LATENCY_TARGET_CYCLES, LATENCY_DEADLINE)


# Soft streaming


@cocotb.test()
async def test_soft_streaming(dut):
    began = time.time()
    code = codes.named_code("hgp16")
    operators = logical_operators(code)
    tb = Testbench(dut)
    await tb.start(keep=lambda: plan_load(tb, code, operators, True)[0])
    tb.require_build(max_qubits=512, max_gens=256, engines=2)
    require_soft(tb)
    require_window_build(tb)

    # Code, model, a shadow that keeps its own uncut decode, table, W = 2
    shadow = tb.new_model()
    tb.attach_scoreboard(shadow=shadow)
    cuts = count_reserve_cuts(tb.scoreboard)
    await load_code(tb, code, operators, with_bp=True)
    shadow.load_code(code, plan_load(tb, code, operators, True)[2], operators)
    shadow.write_window(WINDOW)
    await tb.driver.set_parameters(readout_limit=STREAM_READOUT_LIMIT)
    table = await set_study_table(tb, STREAM_NOISE)
    await start_window(tb, [tb.model, shadow])
    checker = StabilizerCheck(code)
    gap = STREAM_READOUT_LIMIT + tb.scoreboard.readout_tail + 1
    lanes = noise.soft_circuit_shots(code, STREAM_SHOT_ROUNDS, STREAM_NOISE, STREAM_SHOTS, STREAM_SEED + tb.seed)
    tb.log.info("soft streaming: %s, n=%d, W %d, circuit-level p=%.2f%% with classes, %d shots of %d rounds and a"
                " readout, period %d, READOUT_LIMIT %d, stim seed %d, table %s", code.name, code.n, WINDOW,
                100 * STREAM_NOISE, STREAM_SHOTS, STREAM_SHOT_ROUNDS, STREAM_PERIOD, STREAM_READOUT_LIMIT,
                STREAM_SEED + tb.seed, table)
    tb.sink.set_random_stalls(STREAM_READY_PROBABILITY)
    tb.source.gap_probability = STREAM_SOURCE_GAPS
    before = {name: await tb.driver.read(name) for name in ("ROUNDS", "READOUTS", "OVERRUNS")}
    probe_classes = [np.full(code.mz, PROBE_CLASS, dtype=np.uint8), np.full(code.mx, PROBE_CLASS, dtype=np.uint8)]

    # Frame against the shadow's uncut decode after every whole round
    round_frames = []

    def after_round(beat):
        if beat.last:
            round_frames.append((tb.scoreboard.rounds_checked - 1, tb.scoreboard.frame_differences()))

    tb.sink.add_listener(after_round)

    # Shots: soft rounds at the period, two soft probes, a readout, the gap
    problems = []
    slips = []
    readouts = []
    differences = []
    first_rounds = []
    round_indices = []
    start = tb.clock.cycle() + 4
    for shot in range(STREAM_SHOTS):
        shot_frames = noise.soft_shot_frames(lanes, shot, readout=True)
        first_rounds.append(expected_count(tb))
        for number, (beats, tuser) in enumerate(shot_frames[:-1]):
            round_indices.append(expected_count(tb))
            await send_at(tb, start + number * STREAM_PERIOD, beats, tuser, f"shot {shot} round {number}", slips)

        # Frame after the shot's rounds, against the shadow's uncut decode
        await tb.scoreboard.wait_rounds(expected_count(tb), ROUND_TIMEOUT)
        shot_differences = tb.scoreboard.frame_differences()
        shot_cuts = cut_rounds(tb, cuts, first_rounds[-1], expected_count(tb))
        differences.append((shot_differences, shot_cuts))
        if any(shot_differences) and not shot_cuts:
            problems.append(f"shot {shot}: frame differs from the model's own decode in {shot_differences} bits"
                            " with no round cut")
        probe = (tb.model.syndrome_beats(tb.model.frame_syndrome(0), tb.model.frame_syndrome(1))
                 + tb.model.class_beats(*probe_classes))
        probe_indices = []
        for number in range(PROBE_ROUNDS):
            slot = start + (STREAM_SHOT_ROUNDS + number) * STREAM_PERIOD
            probe_indices.append(expected_count(tb))
            await send_at(tb, slot, probe, 0, f"shot {shot} probe {number}", slips)

        # Readout, hard whatever SOFT is
        await tb.scoreboard.wait_rounds(expected_count(tb), ROUND_TIMEOUT)
        frame_before = [frame.copy() for frame in tb.model.frame]
        data = [lanes[lane].data[shot] for lane in (0, 1)]
        beats, tuser = shot_frames[-1]
        slot = start + (STREAM_SHOT_ROUNDS + PROBE_ROUNDS) * STREAM_PERIOD
        readouts.append((shot, expected_count(tb), data, frame_before, probe_indices))
        frame = await send_at(tb, slot, beats, tuser, f"shot {shot} readout", slips)
        start = frame.record.last_cycle + gap - len(shot_frames[0][0])
        tb.log.info("soft streaming: %d of %d shots sent, %d frames answered, mismatches %d", shot + 1,
                    STREAM_SHOTS, tb.scoreboard.rounds_checked, tb.scoreboard.mismatches)
    await tb.scoreboard.wait_rounds(expected_count(tb), READOUT_TIMEOUT)
    if slips:
        tb.log.info("soft streaming: %d frames sent after their slot, first %s", len(slips), slips[0])

    # Probes, readouts with galois, first rounds
    results = tb.scoreboard.results
    tally = [{"shots": 0, "failures": 0, "unclean": 0, "weight": 0} for _ in (0, 1)]
    for shot, index, data, frame_before, probe_indices in readouts:
        for number, probe_index in enumerate(probe_indices):
            probe_result = results[probe_index]
            if any(status is None or status.stop != STOP_ZERO for status in probe_result.status):
                problems.append(f"shot {shot} probe {number}: {describe(probe_result)}, the frames differ")
        result = results[index]
        if result.kind != "readout":
            problems.append(f"shot {shot}: readout answered as {result.kind or 'nothing'}")
            continue
        tb.code = code
        tb.operators = operators
        analyse_shot(tb, checker, SimpleNamespace(error=data), frame_before, result, tally, problems,
                     f"shot {shot} readout")
    problems += first_rounds_zero(results, first_rounds)
    shot_of = {}
    for shot, first in enumerate(first_rounds):
        for index in range(first, first + STREAM_SHOT_ROUNDS + PROBE_ROUNDS + 1):
            shot_of[index] = (shot, first)
    apart = 0
    for index, bits in round_frames:
        if index not in shot_of or not any(bits):
            continue
        shot, first = shot_of[index]
        apart += 1
        if not cut_rounds(tb, cuts, first, index + 1):
            problems.append(f"shot {shot}: frame apart from the model's own decode by {bits} bits after round"
                            f" #{index}, with no round cut before it")
    tb.log.info("soft streaming: frame compared after %d rounds, apart from the uncut decode after %d of them",
                len(round_frames), apart)

    # Figures
    rounds = [results[index] for index in round_indices]
    latencies = [result.latency for result in rounds if result.latency is not None]
    tb.log.info("soft streaming: round latency under stalls, mean %.1f, max %d cycles", sum(latencies) / len(latencies),
                max(latencies))
    log_stop_counts(tb, "soft streaming", rounds)
    for lane in (0, 1):
        item = tally[lane]
        tb.log.info("soft streaming %s lane: %d logical failures in %d shots, %d with a nonzero residual syndrome",
                    LANES[lane], item["failures"], item["shots"], item["unclean"])
    tb.log.info("soft streaming: %d rounds cut by BP's reserve, deadline stops X %d Z %d", len(cuts),
                tb.scoreboard.deadline_stops[0], tb.scoreboard.deadline_stops[1])
    iterations = [[result.status[lane].bp_iterations for result in rounds] for lane in (0, 1)]
    tb.log.info("soft streaming: BP iterations per round, mean X %.2f Z %.2f", *(sum(v) / len(v) for v in iterations))

    # Counters and end of test
    after = {name: await tb.driver.read(name) for name in ("ROUNDS", "READOUTS", "OVERRUNS")}
    errors_flags = await tb.driver.read("ERRORS")
    sent = STREAM_SHOTS * (STREAM_SHOT_ROUNDS + PROBE_ROUNDS + 1)
    tb.log.info("soft streaming: ROUNDS rose by %d, READOUTS by %d, OVERRUNS by %d, ERRORS 0x%03x",
                after["ROUNDS"] - before["ROUNDS"], after["READOUTS"] - before["READOUTS"],
                after["OVERRUNS"] - before["OVERRUNS"], errors_flags)
    if after["OVERRUNS"] != before["OVERRUNS"] or errors_flags & 1:
        problems.append(f"OVERRUNS {after['OVERRUNS']}, ERRORS 0x{errors_flags:03x}")
    if after["ROUNDS"] - before["ROUNDS"] != sent:
        problems.append(f"ROUNDS rose by {after['ROUNDS'] - before['ROUNDS']}, sent {sent}")
    if after["READOUTS"] - before["READOUTS"] != STREAM_SHOTS:
        problems.append(f"READOUTS rose by {after['READOUTS'] - before['READOUTS']}, sent {STREAM_SHOTS}")
    pending, effective = await read_window(tb)
    if (pending, effective) != (WINDOW, WINDOW):
        problems.append(f"WINDOW reads pending {pending}, effective {effective} after the last readout")
    await tb.driver.set_soft(0)
    tb.scoreboard.finish()
    tb.log.info("soft streaming: simulation took %.0f s", time.time() - began)
    if problems:
        raise AssertionError(f"soft streaming: {len(problems)} problems, first: " + "; ".join(problems[:6]))
    tb.log.info("soft streaming: %d rounds at %d cycles in %d shots, no overrun, frames and parities equal to the"
                " model", STREAM_SHOTS * STREAM_SHOT_ROUNDS, STREAM_PERIOD, STREAM_SHOTS)
