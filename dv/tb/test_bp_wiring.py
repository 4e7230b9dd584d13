# BP wiring smoke on the BP test build

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

from env import Testbench
from model import codes, errors
from test_corners import decode, describe, finish

TEST_BUILDS = {"test_bp_rounds_on_and_off": "bp"}
NO_DEADLINE = 0xFFFF


def error_pattern(code, rng, rate):
    error_x = errors.iid_errors(code.n, rate, rng)
    error_z = errors.iid_errors(code.n, rate, rng)
    return list(errors.measured_syndromes(code, error_x, error_z))


async def count_pulses(clk, signal, counts, lane):
    while True:
        await RisingEdge(clk)
        if signal.value.is_resolvable and int(signal.value):
            counts[lane] += 1


@cocotb.test()
async def test_bp_rounds_on_and_off(dut):
    tb = Testbench(dut)
    await tb.start()
    tb.attach_scoreboard()
    tb.code = codes.named_code("hgp16")
    await tb.load_code(tb.code, models=[tb.model], with_bp=True)
    rng = np.random.default_rng(77 + tb.seed)
    problems = []

    # Count iteration starts at the lanes' probes
    starts = [0, 0]
    for lane, name in enumerate(("u_x_lane", "u_z_lane")):
        probe = getattr(dut, name).u_lane.bp_iteration_start
        cocotb.start_soon(count_pulses(dut.clk, probe, starts, lane))

    # Rounds with BP on
    await tb.driver.set_parameters(deadline=NO_DEADLINE, bp_iterations=8)
    seeded = iterations = 0
    reported = [0, 0]
    for index in range(12):
        result = await decode(tb, error_pattern(tb.code, rng, 0.02), f"BP on round {index}")
        tb.log.info("BP on round %d: %s", index, describe(result))
        seeded += sum(status.seeded for status in result.status)
        iterations += sum(status.bp_iterations for status in result.status)
        for lane, status in enumerate(result.status):
            reported[lane] += status.bp_iterations
    if not seeded or not iterations:
        problems.append(f"BP on: {iterations} iterations and {seeded} seeded qubits in 12 rounds")
    if starts != reported:
        problems.append(f"iteration starts at the probes {starts}, status beats report {reported}")

    # Rounds with BP off
    await tb.driver.set_parameters(bp_iterations=0)
    for index in range(6):
        result = await decode(tb, error_pattern(tb.code, rng, 0.02), f"BP off round {index}")
        tb.log.info("BP off round %d: %s", index, describe(result))
        if any(status.seeded or status.bp_iterations for status in result.status):
            problems.append(f"BP off round {index}: {describe(result)}")
    finish(tb, problems, "BP rounds on and off")
