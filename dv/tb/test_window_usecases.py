# Window decoding use cases

import os
import time
from collections import Counter
from types import SimpleNamespace

import cocotb
import numpy as np

from driver import logical_operators
from env import Testbench
from lane_probes import LanePulses, collector_figures, log_collector_figures
from model import codes, noise
from scoreboard import STOP_DEADLINE, STOP_ZERO, stop_name
from test_readout import StabilizerCheck, analyse_shot, describe, load_code, plan_load
from test_usecases import (check_counters, check_lean_build, deadline_stopped, nearest_rank, uncut_count,
                           whole_rounds_problem)

# Builds for the runner
TEST_BUILDS = {
    "test_window_latency": "full",
    "test_window_streaming": "bp",
}

LANES = ("X", "Z")
WINDOW = 2
CLEAR_TIMEOUT = 2000
ROUND_TIMEOUT = 20000
READOUT_TIMEOUT = 90000

# Window latency figures
LATENCY_SHOTS = 30
LATENCY_SHOT_ROUNDS = 10
LATENCY_DATA_RATE = 0.003
LATENCY_MEASUREMENT_RATE = 0.003
LATENCY_TARGET_CYCLES = 800
LATENCY_TARGET_FRACTION = 0.99
LATENCY_DEADLINE = 1000
LATENCY_SEED = 6000

# Window streaming figures. CI streams 10 shots (100 rounds), which reach
# the same lines; make test-window-streaming-full streams the plan's 20
# (BOL_STREAM_SHOTS sets the count).
STREAM_SHOTS = int(os.environ.get("BOL_STREAM_SHOTS", "10"))
STREAM_SHOT_ROUNDS = 10
STREAM_NOISE = 0.001
STREAM_PERIOD = 533
STREAM_READY_PROBABILITY = 0.75
STREAM_SOURCE_GAPS = 0.1
STREAM_SEED = 7000
PROBE_ROUNDS = 2

# A shot's first round ends READOUT_LIMIT + R + 1 cycles after the readout,
# five short of the gap of SPEC-RO-7. The limit is lowered from its reset
# value, as the readout gap test does, so that twenty readouts cost 1,217
# idle cycles each instead of 8,017.
STREAM_READOUT_LIMIT = 1200


# Window register and frame clears


async def read_window(tb):
    fields = await tb.driver.read_window()
    return fields["pending"], fields["effective"]


async def frame_clear(tb, models):
    await tb.driver.command("FRAME_CLEAR")
    await tb.driver.wait_status("FRAME_CLEAR_BUSY", 0, CLEAR_TIMEOUT)
    for model in models:
        model.clear_frame()


async def start_window(tb, models):
    # Write W = 2 and apply it with a frame clear
    await tb.write_window(WINDOW)
    await frame_clear(tb, models)
    pending, effective = await read_window(tb)
    tb.log.info("WINDOW reads pending %d, effective %d", pending, effective)
    if (pending, effective) != (WINDOW, WINDOW):
        raise AssertionError(f"WINDOW reads pending {pending}, effective {effective} after the clear,"
                             f" expected {WINDOW} and {WINDOW}")


def require_window_build(tb):
    if not tb.features.get("window"):
        raise AssertionError(f"test needs a build with the window (FEATURES bit 2), FEATURES report {tb.features}")


# Figures


def stop_counts(results):
    counts = [Counter(), Counter()]
    for result in results:
        for lane in (0, 1):
            status = result.status[lane]
            counts[lane][stop_name(status.stop) if status is not None else "missing"] += 1
    return counts


def log_stop_counts(tb, label, results):
    for lane, counts in enumerate(stop_counts(results)):
        tb.log.info("%s %s lane, rounds per stop code: %s", label, LANES[lane],
                    ", ".join(f"{name} {count}" for name, count in sorted(counts.items())))


def log_latencies(tb, latencies, which):
    tb.log.info("window latency, last syndrome beat to Z status beat, %d %s: mean %.1f, p99 %d, max %d cycles",
                len(latencies), which, sum(latencies) / len(latencies),
                nearest_rank(latencies, LATENCY_TARGET_FRACTION), max(latencies))


def first_rounds_zero(results, indices):
    # The first round after a clear finds the older layer zero
    problems = []
    for shot, index in enumerate(indices):
        result = results[index]
        if any(status is None or status.stop != STOP_ZERO or status.flips for status in result.status):
            problems.append(f"first round of shot {shot}: {describe(result)}, expected ZERO")
    return problems


# Window latency


@cocotb.test()
async def test_window_latency(dut):
    began = time.time()
    tb = Testbench(dut)
    await tb.start()
    tb.require_build(max_qubits=2048, max_gens=1024, engines=4)
    check_lean_build(tb)
    require_window_build(tb)
    pulses = LanePulses(tb)

    # Code, model, a shadow of the uncut decode, and W = 2
    code = codes.named_code("hgp32")
    shadow = tb.new_model()
    tb.attach_scoreboard(shadow=shadow)
    await tb.load_code(code, models=[tb.model, shadow], brisk=True)
    await tb.driver.set_parameters(deadline=LATENCY_DEADLINE)
    shadow.write_window(WINDOW)
    await start_window(tb, [tb.model, shadow])
    rounds = LATENCY_SHOTS * LATENCY_SHOT_ROUNDS
    rng = np.random.default_rng(LATENCY_SEED + tb.seed)
    lanes = noise.phenomenological_shots(code, LATENCY_SHOT_ROUNDS, LATENCY_DATA_RATE, LATENCY_MEASUREMENT_RATE,
                                         LATENCY_SHOTS, rng, readout=False)
    tb.log.info("window latency: %s, n=%d mX=%d mZ=%d, W %d, p=q=%.1f%%, %d shots of %d rounds, error seed %d,"
                " DEADLINE %d as in use case 1", code.name, code.n, code.mx, code.mz, WINDOW,
                100 * LATENCY_DATA_RATE, LATENCY_SHOTS, LATENCY_SHOT_ROUNDS, LATENCY_SEED + tb.seed,
                LATENCY_DEADLINE)

    # Shots of paced rounds, a clear between shots
    scoreboard = tb.scoreboard
    first = scoreboard.rounds_checked
    pulses.start()
    for shot in range(LATENCY_SHOTS):
        if shot:
            await frame_clear(tb, [tb.model, shadow])
        for number, (beats, tuser) in enumerate(noise.shot_frames(lanes, shot, readout=False)):
            await tb.send_round(beats, tuser, label=f"shot {shot} round {number}")
            await scoreboard.wait_rounds(scoreboard.rounds_checked + 1, ROUND_TIMEOUT)
        latencies = [result.latency for result in scoreboard.results[first:]]
        if (shot + 1) % 5 == 0 or shot + 1 == LATENCY_SHOTS:
            tb.log.info("window latency: %d of %d shots, mean latency %.1f, max %d, deadline stops %d,"
                        " mismatches %d", shot + 1, LATENCY_SHOTS, sum(latencies) / len(latencies),
                        max(latencies), sum(scoreboard.deadline_stops), scoreboard.mismatches)
    pulses.stop()
    results = scoreboard.results[first:]

    # Latency figures, over every round and over the rounds after each shot's first
    latencies = [result.latency for result in results]
    later = [result.latency for index, result in enumerate(results) if index % LATENCY_SHOT_ROUNDS]
    within = sum(1 for value in latencies if value <= LATENCY_TARGET_CYCLES)
    late = [value for value in latencies if value > LATENCY_DEADLINE]
    stopped = deadline_stopped(results)
    equal = uncut_count(results)
    log_latencies(tb, latencies, "rounds")
    log_latencies(tb, later, "rounds after the first of a shot")
    flips = [[result.status[lane].flips for result in results] for lane in (0, 1)]
    worst_flips = [max(x_flips, z_flips) for x_flips, z_flips in zip(*flips)]
    tb.log.info("window latency, flips per round: mean X %.2f Z %.2f, p99 of the larger %d, max %d",
                sum(flips[0]) / len(results), sum(flips[1]) / len(results),
                nearest_rank(worst_flips, LATENCY_TARGET_FRACTION), max(worst_flips))
    tb.log.info("window latency: %d of %d rounds within %d cycles (%.1f%%), %d rounds stopped by the deadline"
                " (X %d Z %d), %d past %d", within, len(latencies), LATENCY_TARGET_CYCLES,
                100.0 * within / len(latencies), len(stopped), scoreboard.deadline_stops[0],
                scoreboard.deadline_stops[1], len(late), LATENCY_DEADLINE)
    tb.log.info("window latency: %d of %d rounds equal to the model's uncut decode bit for bit", equal, len(results))
    log_stop_counts(tb, "window latency", results)
    log_collector_figures(tb.log, "window latency", collector_figures(pulses, results))

    # Counters, scoreboard and the deadline ahead of the latency target, every
    # round whole
    overruns, problems = await check_counters(tb, rounds)
    if overruns:
        problems.append(f"OVERRUNS {overruns} with paced rounds")
    whole = await whole_rounds_problem(tb, results)
    if whole:
        problems.append(whole)
    if late:
        problems.append(f"{len(late)} rounds past {LATENCY_DEADLINE} cycles, worst {max(late)}")
    problems += first_rounds_zero(results, range(0, rounds, LATENCY_SHOT_ROUNDS))
    problems += pulses.problems
    scoreboard.finish()
    tb.log.info("window latency: simulation took %.0f s", time.time() - began)
    if problems:
        raise AssertionError(f"window latency: {len(problems)} problems, first: " + "; ".join(problems[:6]))

    # Latency target
    percentile = nearest_rank(latencies, LATENCY_TARGET_FRACTION)
    if within >= LATENCY_TARGET_FRACTION * len(latencies):
        tb.log.info("window latency MET: 99%% of rounds end within %d cycles", LATENCY_TARGET_CYCLES)
    else:
        raise AssertionError(
            f"window latency target missed: {100.0 * within / len(latencies):.1f}% of rounds within"
            f" {LATENCY_TARGET_CYCLES} cycles, p99 {percentile}, max {max(latencies)}"
        )


# Window streaming


async def send_at(tb, cycle, beats, tuser, label, slips):
    # Send a frame at its slot, or at once when the slot has passed
    if tb.clock.cycle() > cycle:
        slips.append((label, tb.clock.cycle() - cycle))
    else:
        await tb.clock.wait_until(cycle)
    return await tb.send_round(beats, tuser, label=label)


def count_reserve_cuts(scoreboard):
    # Note every round that the scoreboard predicted again with BP cut short by the reserve
    cuts = []
    replay = scoreboard.replay_reserve_cuts

    def counted(result, prediction, idle_before):
        replayed = replay(result, prediction, idle_before)
        if replayed is not prediction:
            cuts.append(result.index)
        return replayed

    scoreboard.replay_reserve_cuts = counted
    return cuts


def cut_rounds(tb, cuts, first, last):
    # Rounds in [first, last) cut by the deadline or by BP's reserve
    cut = set(index for index in cuts if first <= index < last)
    for index in range(first, last):
        result = tb.scoreboard.results[index]
        if any(status is not None and status.stop == STOP_DEADLINE for status in result.status):
            cut.add(index)
    return sorted(cut)


async def wait_answered(tb, count):
    await tb.scoreboard.wait_rounds(count, ROUND_TIMEOUT)


def expected_count(tb):
    return tb.scoreboard.rounds_checked + len(tb.scoreboard.pending)


@cocotb.test()
async def test_window_streaming(dut):
    began = time.time()
    code = codes.named_code("hgp16")
    operators = logical_operators(code)
    tb = Testbench(dut)
    await tb.start(keep=lambda: plan_load(tb, code, operators, True)[0])
    tb.require_build(max_qubits=512, max_gens=256, engines=2)
    if not (tb.features["bp"] and tb.features["readout"]):
        raise AssertionError(f"test needs the layout build with BP and readout, FEATURES report {tb.features}")
    require_window_build(tb)

    # Code, model, a shadow that keeps its own uncut decode, and W = 2
    shadow = tb.new_model()
    tb.attach_scoreboard(shadow=shadow)
    cuts = count_reserve_cuts(tb.scoreboard)
    await load_code(tb, code, operators, with_bp=True)
    shadow.load_code(code, plan_load(tb, code, operators, True)[2], operators)
    shadow.write_window(WINDOW)
    await tb.driver.set_parameters(readout_limit=STREAM_READOUT_LIMIT)
    await start_window(tb, [tb.model, shadow])
    checker = StabilizerCheck(code)
    gap = STREAM_READOUT_LIMIT + tb.scoreboard.readout_tail + 1
    lanes = noise.circuit_shots(code, STREAM_SHOT_ROUNDS, STREAM_NOISE, STREAM_SHOTS, STREAM_SEED + tb.seed)
    tb.log.info("window streaming: %s, n=%d, W %d, circuit-level p=%.1f%%, %d shots of %d rounds and a readout,"
                " period %d, READOUT_LIMIT %d so a gap of %d cycles after each readout, stim seed %d",
                code.name, code.n, WINDOW, 100 * STREAM_NOISE, STREAM_SHOTS, STREAM_SHOT_ROUNDS, STREAM_PERIOD,
                STREAM_READOUT_LIMIT, gap, STREAM_SEED + tb.seed)
    tb.sink.set_random_stalls(STREAM_READY_PROBABILITY)
    tb.source.gap_probability = STREAM_SOURCE_GAPS
    before = {name: await tb.driver.read(name) for name in ("ROUNDS", "READOUTS", "OVERRUNS")}

    # Shots: rounds at the period, two probe rounds, a readout, then the gap
    problems = []
    slips = []
    readouts = []
    differences = []
    frames = []
    first_rounds = []
    round_indices = []
    start = tb.clock.cycle() + 4
    for shot in range(STREAM_SHOTS):
        shot_frames = noise.shot_frames(lanes, shot, readout=True)
        first_rounds.append(expected_count(tb))
        for number, (beats, tuser) in enumerate(shot_frames[:-1]):
            round_indices.append(expected_count(tb))
            frames.append(await send_at(tb, start + number * STREAM_PERIOD, beats, tuser,
                                        f"shot {shot} round {number}", slips))

        # Compare frames once the shot's rounds are answered. A legal cut
        # leaves the model's frame, which follows the block, apart from the
        # shadow's uncut decode until the readout clears both.
        await wait_answered(tb, expected_count(tb))
        shot_differences = tb.scoreboard.frame_differences()
        shot_cuts = cut_rounds(tb, cuts, first_rounds[-1], expected_count(tb))
        differences.append((shot_differences, shot_cuts))
        if any(shot_differences) and not shot_cuts:
            problems.append(f"shot {shot}: frame differs from the model's own decode in {shot_differences} bits"
                            " with no round cut")

        # Probe the frame twice, since at W = 2 one probe finds no +1 check whatever the frame
        probe = tb.model.syndrome_beats(tb.model.frame_syndrome(0), tb.model.frame_syndrome(1))
        probe_indices = []
        for number in range(PROBE_ROUNDS):
            slot = start + (STREAM_SHOT_ROUNDS + number) * STREAM_PERIOD
            probe_indices.append(expected_count(tb))
            await send_at(tb, slot, probe, 0, f"shot {shot} probe {number}", slips)

        # Readout at the next slot, with the frame it finds
        await wait_answered(tb, expected_count(tb))
        frame_before = [frame.copy() for frame in tb.model.frame]
        data = [lanes[lane].data[shot] for lane in (0, 1)]
        beats, tuser = shot_frames[-1]
        slot = start + (STREAM_SHOT_ROUNDS + PROBE_ROUNDS) * STREAM_PERIOD
        readouts.append((shot, expected_count(tb), data, frame_before, probe_indices))
        frame = await send_at(tb, slot, beats, tuser, f"shot {shot} readout", slips)

        # Next shot's first round ends at least the gap after the readout's last beat
        start = frame.record.last_cycle + gap - len(shot_frames[0][0])
        if (shot + 1) % 5 == 0:
            tb.log.info("window streaming: %d of %d shots sent, %d frames answered, mismatches %d", shot + 1,
                        STREAM_SHOTS, tb.scoreboard.rounds_checked, tb.scoreboard.mismatches)
    await tb.scoreboard.wait_rounds(expected_count(tb), READOUT_TIMEOUT)

    # Frame spacing of the noise rounds
    spacing = [later.record.first_cycle - earlier.record.first_cycle
               for index, (earlier, later) in enumerate(zip(frames, frames[1:]))
               if (index + 1) % STREAM_SHOT_ROUNDS]
    held = [item.record.first_cycle - item.record.first_offer_cycle for item in frames]
    tb.log.info("window streaming: round spacing within a shot %d to %d cycles, first beat held off at most %d"
                " cycles, output stalled %d cycles, %d frames sent after their slot", min(spacing), max(spacing),
                max(held), len(tb.sink.ready_low_cycles), len(slips))
    for label, late in slips[:4]:
        tb.log.info("window streaming: %s sent %d cycles after its slot", label, late)

    # Probes and readouts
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
        analyse_shot(tb, checker, SimpleNamespace(error=data), frame_before, result, tally, problems,
                     f"shot {shot} readout")

    problems += first_rounds_zero(results, first_rounds)

    # Figures
    rounds = [results[index] for index in round_indices]
    latencies = [result.latency for result in rounds if result.latency is not None]
    readout_results = [results[item[1]] for item in readouts]
    readout_latencies = [result.end_latency for result in readout_results if result.end_latency is not None]
    tb.log.info("window streaming: round latency under stalls, last syndrome beat to Z status beat, mean %.1f,"
                " p99 %d, max %d cycles, %d of %d rounds within %d; readout, last data beat to last parity beat,"
                " mean %.1f, max %d cycles",
                sum(latencies) / len(latencies), nearest_rank(latencies, LATENCY_TARGET_FRACTION), max(latencies),
                sum(1 for value in latencies if value <= LATENCY_TARGET_CYCLES), len(latencies),
                LATENCY_TARGET_CYCLES, sum(readout_latencies) / len(readout_latencies), max(readout_latencies))
    log_stop_counts(tb, "window streaming", rounds)
    log_stop_counts(tb, "window streaming readouts", readout_results)
    for lane in (0, 1):
        item = tally[lane]
        tb.log.info("window streaming %s lane: %d logical failures in %d shots, %d of them with a nonzero residual"
                    " syndrome", LANES[lane], item["failures"], item["shots"], item["unclean"])
    cut_shots = [shot for shot, (_, shot_cuts) in enumerate(differences) if shot_cuts]
    apart = [shot for shot, (bits, _) in enumerate(differences) if any(bits)]
    tb.log.info("window streaming: %d rounds cut by BP's reserve, deadline stops X %d Z %d, in shots %s",
                len(cuts), tb.scoreboard.deadline_stops[0], tb.scoreboard.deadline_stops[1], cut_shots)
    tb.log.info("window streaming: frame apart from the model's own uncut decode at the end of shots %s, largest"
                " difference X %d Z %d bits", apart, max(bits[0] for bits, _ in differences),
                max(bits[1] for bits, _ in differences))
    iterations = [[result.status[lane].bp_iterations for result in rounds] for lane in (0, 1)]
    tb.log.info("window streaming: BP iterations per round, mean X %.2f Z %.2f, rounds with none X %d Z %d",
                *(sum(values) / len(values) for values in iterations),
                *(sum(1 for value in values if not value) for values in iterations))

    # Counters and end of test
    after = {name: await tb.driver.read(name) for name in ("ROUNDS", "READOUTS", "OVERRUNS")}
    errors_flags = await tb.driver.read("ERRORS")
    sent = STREAM_SHOTS * (STREAM_SHOT_ROUNDS + PROBE_ROUNDS + 1)
    tb.log.info("window streaming: ROUNDS rose by %d, READOUTS by %d, OVERRUNS by %d, ERRORS 0x%03x",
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
    tb.scoreboard.finish()
    tb.log.info("window streaming: simulation took %.0f s", time.time() - began)
    if problems:
        raise AssertionError(f"window streaming: {len(problems)} problems, first: " + "; ".join(problems[:6]))
    tb.log.info("window streaming: %d rounds at %d cycles in %d shots, no overrun, frames and parities equal to"
                " the model", STREAM_SHOTS * STREAM_SHOT_ROUNDS, STREAM_PERIOD, STREAM_SHOTS)
