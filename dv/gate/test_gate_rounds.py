# Gate-level rounds against the model

import os
import time

import cocotb
import numpy as np
from cocotb.triggers import Timer
from cocotb.utils import get_sim_time

from env import CLOCK_PERIOD_PS
from test_bp import (
    NO_DEADLINE,
    ROUND_TIMEOUT,
    decode,
    describe,
    error_pattern,
    finish,
    frame_beats,
    open_code,
    predict_lanes,
)

# The code load is most of the run: 20,924 of about 24,400 cycles on hgp16.
# The four-state netlist run manages about one cycle per second, so it takes
# the 13-qubit surface3 code (BOL_GATE_CODE=surface3).
CODE_NAME = os.environ.get("BOL_GATE_CODE", "hgp16")
ROUNDS = int(os.environ.get("BOL_GATE_ROUNDS", "3"))
WINDOW_ROUNDS = int(os.environ.get("BOL_GATE_WINDOW_ROUNDS", str(ROUNDS)))
ERROR_RATE = float(os.environ.get("BOL_GATE_ERROR_RATE", "0.1"))
RATE_WINDOW_CYCLES = int(os.environ.get("BOL_GATE_RATE_CYCLES", "100"))
MAX_DRAWS = 100
WINDOW = 2
CLEAR_TIMEOUT = 2000


def cycle_now():
    return int(get_sim_time("ps")) // CLOCK_PERIOD_PS


async def report_rate(log):
    # Log the simulator's speed over each window and since the first cycle
    first_cycle = cycle_now()
    first_time = time.monotonic()
    while True:
        window_cycle = cycle_now()
        window_time = time.monotonic()
        await Timer(RATE_WINDOW_CYCLES * CLOCK_PERIOD_PS, unit="ps")
        now = time.monotonic()
        cycle = cycle_now()
        log.info("rate: cycle %d, %.3f cycles/s over the last %d cycles, %.3f since cycle %d (%.0f s)", cycle,
                 (cycle - window_cycle) / (now - window_time), cycle - window_cycle,
                 (cycle - first_cycle) / (now - first_time), first_cycle, now - first_time)


def nonzero_pattern(code, rng):
    # Draw until some check fires, so that every round decodes something
    for _ in range(MAX_DRAWS):
        live = error_pattern(code, rng, ERROR_RATE)
        if any(np.any(lane) for lane in live):
            return live
    raise AssertionError(f"no pattern with a nonzero syndrome on {code.name} in {MAX_DRAWS} draws")


async def decode_beats(tb, beats, label):
    if tb.scoreboard.pending:
        raise AssertionError(f"{label}: {len(tb.scoreboard.pending)} rounds still in flight")
    count = tb.scoreboard.rounds_checked + 1
    await tb.send_round(beats, label=label)
    await tb.scoreboard.wait_rounds(count, ROUND_TIMEOUT)
    return tb.scoreboard.results[-1]


async def start_window(tb, problems):
    # Write W = 2 and put it in force with a frame clear
    await tb.write_window(WINDOW)
    await tb.driver.command("FRAME_CLEAR")
    await tb.driver.wait_status("FRAME_CLEAR_BUSY", 0, CLEAR_TIMEOUT)
    tb.model.clear_frame()
    fields = await tb.driver.read_window()
    tb.log.info("gate rounds: WINDOW reads pending %d, effective %d", fields["pending"], fields["effective"])
    if fields != {"pending": WINDOW, "effective": WINDOW}:
        problems.append(f"WINDOW reads pending {fields['pending']} effective {fields['effective']} after the"
                        f" clear, expected {WINDOW} and {WINDOW}")


@cocotb.test()
async def test_rounds_match_model(dut):
    cocotb.start_soon(report_rate(dut._log))
    started = time.monotonic()

    # Load the code and its BP tables
    tb = await open_code(dut, CODE_NAME)
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    tb.log.info("gate rounds: %s loaded by cycle %d after %.0f s", CODE_NAME, tb.clock.cycle(),
                time.monotonic() - started)

    # Decode the rounds, each checked bit for bit by the scoreboard
    rng = np.random.default_rng(7000 + tb.seed)
    problems = []
    seeded = 0
    for index in range(ROUNDS):
        live = nonzero_pattern(tb.code, rng)
        expected = predict_lanes(tb, live)
        seeded += sum(len(lane.seed) for lane in expected)
        await decode(tb, live, f"gate round {index}")
        tb.log.info("gate rounds: %d of %d done by cycle %d after %.0f s, mismatches %d", index + 1, ROUNDS,
                    tb.clock.cycle(), time.monotonic() - started, tb.scoreboard.mismatches)

    # Check that every round came back and that BP passed qubits on
    if tb.scoreboard.rounds_checked != ROUNDS:
        problems.append(f"{tb.scoreboard.rounds_checked} rounds checked at W = 1, {ROUNDS} sent")
    if seeded == 0:
        problems.append("no round seeded a qubit at W = 1, BP output not exercised")

    # Decode each pattern in two rounds at W = 2
    # The same measured beats go out twice, as a data error that stays for
    # two rounds, because the first round after the clear has no older layer
    # and a check needs both layers unsatisfied to count. Every second
    # pattern runs with BP off, because BP seeds every qubit of most small
    # patterns and would leave the window scores nothing to flip.
    if WINDOW_ROUNDS:
        if not tb.features["window"]:
            raise AssertionError(f"W = 2 rounds need a build with the window, FEATURES report {tb.features}")
        await start_window(tb, problems)
        window_flips = 0
        window_seeded = 0
        bp_iterations = tb.driver.snapshot_parameters()["bp_iterations"]
        for index in range(WINDOW_ROUNDS):
            await tb.driver.set_parameters(bp_iterations=0 if index % 2 else bp_iterations)
            beats = frame_beats(tb, nonzero_pattern(tb.code, rng))
            for seen in ("once", "twice"):
                result = await decode_beats(tb, beats, f"gate W 2 round {index}, seen {seen}")
                window_flips += sum(status.flips for status in result.status if status is not None)
                window_seeded += sum(status.seeded for status in result.status if status is not None)
            tb.log.info("gate rounds: W 2 pattern %d of %d, BP %s, done by cycle %d after %.0f s, %s, mismatches %d",
                        index + 1, WINDOW_ROUNDS, "off" if index % 2 else "on", tb.clock.cycle(),
                        time.monotonic() - started, describe(result), tb.scoreboard.mismatches)
        await tb.driver.set_parameters(bp_iterations=bp_iterations)
        sent = ROUNDS + 2 * WINDOW_ROUNDS
        if tb.scoreboard.rounds_checked != sent:
            problems.append(f"{tb.scoreboard.rounds_checked} rounds checked, {sent} sent")
        if WINDOW_ROUNDS > 1 and window_flips == 0:
            problems.append("no round at W = 2 flipped a qubit, window scoring not exercised")
        if window_seeded == 0:
            problems.append("no round at W = 2 seeded a qubit, BP on the newer layer not exercised")
        tb.log.info("gate rounds: W 2 rounds flipped %d and seeded %d qubits", window_flips, window_seeded)
    seconds = time.monotonic() - started
    tb.log.info("gate rounds: %d cycles in %.0f s, %.2f cycles/s", tb.clock.cycle(), seconds,
                tb.clock.cycle() / seconds)
    finish(tb, problems, f"gate rounds on {CODE_NAME}")
