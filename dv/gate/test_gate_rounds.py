# Gate-level rounds against the model

import os
import time

import cocotb
import numpy as np
from cocotb.triggers import Timer
from cocotb.utils import get_sim_time

from env import CLOCK_PERIOD_PS
from test_bp import NO_DEADLINE, decode, error_pattern, finish, open_code, predict_lanes

# The code load is most of the run: 20,924 of about 24,400 cycles on hgp16.
# The four-state netlist run manages about one cycle per second, so it takes
# the 13-qubit surface3 code (BOL_GATE_CODE=surface3).
CODE_NAME = os.environ.get("BOL_GATE_CODE", "hgp16")
ROUNDS = int(os.environ.get("BOL_GATE_ROUNDS", "3"))
ERROR_RATE = float(os.environ.get("BOL_GATE_ERROR_RATE", "0.1"))
RATE_WINDOW_CYCLES = int(os.environ.get("BOL_GATE_RATE_CYCLES", "100"))
MAX_DRAWS = 100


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
        problems.append(f"{tb.scoreboard.rounds_checked} rounds checked, {ROUNDS} sent")
    if seeded == 0:
        problems.append("no round seeded a qubit, BP output not exercised")
    seconds = time.monotonic() - started
    tb.log.info("gate rounds: %d cycles in %.0f s, %.2f cycles/s", tb.clock.cycle(), seconds,
                tb.clock.cycle() / seconds)
    finish(tb, problems, f"gate rounds on {CODE_NAME}")
