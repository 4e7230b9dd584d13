# Deadline against a full output FIFO

import copy

import cocotb
import numpy as np

from env import Testbench
from model import codes, ssf
from scoreboard import STOP_DEADLINE, STOP_FRAMING, STOP_ZERO, stop_name

NO_DEADLINE = 0xFFFF
DEADLINE = 600
STALL_CYCLES = 8000
FIRST_ROUND_CYCLES = 1500
FIFO_BEATS = 36
ROUND_TIMEOUT = 20000
LEAST_FLIPS = 24


def heavy_x_syndrome(tb, rng, tries=200):
    # Draw X errors until the X lane's plan makes many commits
    _, checks = tb.code.lane_matrices(0)
    for _ in range(tries):
        error = np.zeros(tb.code.n, dtype=np.int64)
        error[rng.choice(tb.code.n, size=80, replace=False)] = 1
        live = (checks.astype(np.int64) @ error % 2).astype(np.uint8)
        plan = ssf.ssf_plan(tb.model.tables[0], live, 2047)
        if plan.flips >= LEAST_FLIPS:
            return live, plan
    raise AssertionError(f"no draw of 80 errors gives {LEAST_FLIPS} flips")


def correction_beats(commits):
    # Four qubits to a beat, and every commit starts a beat
    return sum((len(commit.qubits) + 3) // 4 for commit in commits)


async def send_x_round(tb, model, live_x, label):
    # Offset the wanted live syndrome by the frame the given model holds
    live = [live_x, np.zeros(tb.code.mx, dtype=np.uint8)]
    measured = [live[lane] ^ model.frame_syndrome(lane) for lane in (0, 1)]
    return await tb.send_round(model.syndrome_beats(*measured), label=label)


@cocotb.test()
async def test_deadline_while_waiting_for_room(dut):
    tb = Testbench(dut)
    await tb.start()
    tb.attach_scoreboard()
    tb.code = codes.named_code("hgp16")
    await tb.load_code(tb.code, models=[tb.model])
    rng = np.random.default_rng(1500 + tb.seed)
    shadow = copy.deepcopy(tb.model)
    problems = []

    # Fill the X FIFO with one uncut round while the output is stalled
    count = tb.scoreboard.rounds_checked
    first_x, first_plan = heavy_x_syndrome(tb, rng)
    first_beats = correction_beats(first_plan.commits)
    tb.log.info("first round: %d X commits in %d beats, FIFO holds %d", first_plan.flips, first_beats, FIFO_BEATS)
    if first_beats + 1 > FIFO_BEATS:
        raise AssertionError(f"setup: the first round needs {first_beats} beats and its status beat")
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    tb.sink.stall_for(STALL_CYCLES)
    stall_end = tb.sink.stall_until
    first = await send_x_round(tb, shadow, first_x, "uncut round into a stalled output")
    shadow.apply(shadow.predict(first.beats, 0, {"deadline": NO_DEADLINE}))

    # Then a round whose commits find the FIFO full, with a deadline inside the stall
    second_x, second_plan = heavy_x_syndrome(tb, rng)
    await tb.clock.wait(FIRST_ROUND_CYCLES)
    await tb.driver.set_parameters(deadline=DEADLINE)
    second = await send_x_round(tb, shadow, second_x, "round behind a full FIFO, deadline inside the stall")
    if second.record.last_cycle + DEADLINE >= stall_end:
        raise AssertionError("setup: the deadline does not fall inside the stall")

    # A short frame behind the cut, whose status beat must wait for the room
    # that the cut round's status beat took
    third = await tb.send_round(second.beats[:-1], label="short frame behind the cut, output stalled")
    await tb.scoreboard.wait_rounds(count + 3, ROUND_TIMEOUT + STALL_CYCLES)
    third_stops = [status.stop for status in tb.scoreboard.results[-1].status]
    if third_stops != [STOP_FRAMING, STOP_FRAMING]:
        problems.append(f"{third.label}: {[stop_name(stop) for stop in third_stops]}, expected FRAMING twice")

    # The first round is whole, and the second is cut with commits short of its plan
    results = tb.scoreboard.results[-3:-1]
    for result in results:
        tb.log.info("%s: %s, stalled %d cycles", result.frame.label,
                    ", ".join(status.describe() for status in result.status), result.stall_cycles)
    first_stops = [status.stop for status in results[0].status]
    second_stops = [status.stop for status in results[1].status]
    if first_stops[1] != STOP_ZERO or first_stops[0] == STOP_DEADLINE:
        problems.append(f"first round: {[stop_name(stop) for stop in first_stops]}")
    if second_stops != [STOP_DEADLINE, STOP_ZERO]:
        problems.append(f"second round: {[stop_name(stop) for stop in second_stops]}, expected DEADLINE on X, ZERO on Z")
    room = FIFO_BEATS - first_beats - 1
    if results[1].status[0].flips >= second_plan.flips:
        problems.append(f"second round made all {second_plan.flips} planned flips with room for {room} beats")

    # Probe the frame after the cut
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    probe = await send_x_round(tb, tb.model, np.zeros(tb.code.mz, dtype=np.uint8), "probe after the cut")
    await tb.scoreboard.wait_rounds(count + 4, ROUND_TIMEOUT)
    probe_stops = [status.stop for status in tb.scoreboard.results[-1].status]
    if probe_stops != [STOP_ZERO, STOP_ZERO]:
        problems.append(f"{probe.label}: {[stop_name(stop) for stop in probe_stops]}, expected ZERO twice")

    tb.scoreboard.finish()
    if problems:
        raise AssertionError("deadline while waiting for room: " + "; ".join(problems))
    tb.log.info("deadline while waiting for room: passed, %d rounds checked", tb.scoreboard.rounds_checked)
