# Decoding at the build limits

import cocotb
import numpy as np

from env import Testbench
from model import codes, errors
from scoreboard import STOP_CONVERGED, STOP_ZERO

# The lean build at full size, since BP is not needed here
TEST_BUILDS = {
    "test_decode_at_build_limits": "full",
}

LANES = ("X", "Z")
CLASSICAL_LENGTH = 32
CLASSICAL_WEIGHT = 4
CLASSICAL_SEED = 2048
ROUNDS = 4
ERROR_RATE = 0.005
NO_DEADLINE = 0xFFFF
ROUND_TIMEOUT = 60000

# Per-generator limits of the specification
MAX_WEIGHT = 8
MAX_ADJACENT = 16
MAX_CHECK_GENERATORS = 16
MAX_QUBIT_CHECKS = 8


def limits_product():
    # Product of a 32 x 32 code with row and column weight 4: 2,048 qubits,
    # 1,024 generators of each type, each of weight 8
    h1 = codes.regular_ldpc(CLASSICAL_LENGTH, CLASSICAL_WEIGHT, CLASSICAL_WEIGHT, seed=CLASSICAL_SEED)
    hx, hz = codes.hypergraph_product(h1)
    return codes.code_from_matrices("hgp32x32", hx, hz)


def lane_reach(code, lane):
    # Count from the matrices alone: an adjacent check is one of the other
    # type that shares a qubit with the generator
    gens, checks = code.lane_matrices(lane)
    overlap = gens.astype(np.int64) @ checks.T.astype(np.int64)
    return {
        "generators": gens.shape[0],
        "checks": checks.shape[0],
        "weight": np.unique(gens.sum(axis=1)).tolist(),
        "adjacent": np.unique((overlap > 0).sum(axis=1)).tolist(),
        "generators per check": np.unique((overlap > 0).sum(axis=0)).tolist(),
        "checks per qubit": int(checks.sum(axis=0).max()),
    }


@cocotb.test()
async def test_decode_at_build_limits(dut):
    tb = Testbench(dut)
    await tb.start()
    tb.require_build(max_qubits=2048, max_gens=1024)
    code = limits_product()
    problems = []

    # Confirm the code sits at the limits before loading it
    if code.n != tb.size["max_qubits"] or code.mx != tb.size["max_gens"] or code.mz != tb.size["max_gens"]:
        raise AssertionError(f"code of {code.n} qubits, {code.mx} and {code.mz} generators, build"
                             f" {tb.size['max_qubits']} and {tb.size['max_gens']}")
    for lane in (0, 1):
        reach = lane_reach(code, lane)
        tb.log.info("%s lane: %s", LANES[lane], reach)
        if reach["weight"] != [MAX_WEIGHT] or reach["adjacent"] != [MAX_ADJACENT]:
            raise AssertionError(f"{LANES[lane]} lane generators do not all reach weight {MAX_WEIGHT} and"
                                 f" {MAX_ADJACENT} adjacent checks: {reach}")
        if reach["generators per check"] != [MAX_CHECK_GENERATORS]:
            raise AssertionError(f"{LANES[lane]} lane checks do not all list {MAX_CHECK_GENERATORS} generators:"
                                 f" {reach}")
        if reach["checks per qubit"] > MAX_QUBIT_CHECKS:
            raise AssertionError(f"{LANES[lane]} lane qubit in {reach['checks per qubit']} checks")

    # Load and decode a few rounds of accumulated errors
    scoreboard = tb.attach_scoreboard()
    started = tb.clock.cycle()
    await tb.load_code(code, models=[tb.model], brisk=True)
    tb.log.info("code loaded in %d cycles", tb.clock.cycle() - started)
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    rng = np.random.default_rng(2048 + tb.seed)
    data = [np.zeros(code.n, dtype=np.uint8), np.zeros(code.n, dtype=np.uint8)]
    for number in range(ROUNDS):
        for lane in (0, 1):
            data[lane] ^= errors.iid_errors(code.n, ERROR_RATE, rng).astype(np.uint8)
        syn_x, syn_z = errors.measured_syndromes(code, data[0], data[1])
        await tb.send_round(tb.model.syndrome_beats(syn_x, syn_z), label=f"round {number}")
        await scoreboard.wait_rounds(number + 1, ROUND_TIMEOUT)
        result = scoreboard.results[-1]
        tb.log.info("round %d: errors X %d Z %d, %s", number, int(data[0].sum()), int(data[1].sum()),
                    ", ".join(f"{LANES[lane]} {status.describe()}" for lane, status in enumerate(result.status)
                              if status is not None))
        for lane, status in enumerate(result.status):
            if status is not None and status.stop not in (STOP_CONVERGED, STOP_ZERO):
                problems.append(f"round {number}: {LANES[lane]} {status.describe()}")

    # The frame must now hold the syndrome of the data in both lanes
    probe_beats = tb.model.syndrome_beats(*errors.measured_syndromes(code, data[0], data[1]))
    await tb.send_round(probe_beats, label="probe")
    await scoreboard.wait_rounds(ROUNDS + 1, ROUND_TIMEOUT)
    result = scoreboard.results[-1]
    tb.log.info("probe: %s", ", ".join(f"{LANES[lane]} {status.describe()}"
                                       for lane, status in enumerate(result.status) if status is not None))
    scoreboard.finish()
    if problems:
        raise AssertionError("decode at the build limits: " + "; ".join(problems[:6]))
    tb.log.info("decode at the build limits: passed, %d rounds checked", scoreboard.rounds_checked)
