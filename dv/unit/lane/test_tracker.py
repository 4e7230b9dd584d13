# Frame and syndrome tracker tests

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

MAX_GENS = int(os.environ.get("LANE_MAX_GENS", "32"))
MAX_QUBITS = int(os.environ.get("LANE_MAX_QUBITS", "64"))
QUBIT_W = 11
CHECK_W = 10
QUBIT_SLOTS = 8
CHECK_SLOTS = 16
BUSY_LIMIT = 4
OPERATIONS = 600
SEED = int(os.environ.get("LANE_SEED", "20261220"))


class TrackerModel:
    def __init__(self):
        self.frame = 0
        self.frame_syndrome = 0
        self.live = 0

    def load(self, measured):
        self.live = measured ^ self.frame_syndrome

    def toggle(self, qubits, qubit_mask, checks, check_mask):
        for slot, qubit in enumerate(qubits):
            if qubit_mask >> slot & 1 and qubit < MAX_QUBITS:
                self.frame ^= 1 << qubit
        for slot, check in enumerate(checks):
            if check_mask >> slot & 1 and check < MAX_GENS:
                self.frame_syndrome ^= 1 << check
                self.live ^= 1 << check


def pack(values, width):
    return sum(value << (slot * width) for slot, value in enumerate(values))


async def settle(dut):
    """Wait for busy to fall and return the cycles it took."""
    cycles = 0
    while True:
        await FallingEdge(dut.clk)
        if not int(dut.busy.value):
            return cycles
        cycles += 1
        assert cycles <= BUSY_LIMIT, "tracker stayed busy too long"


def compare(dut, expected, label):
    live = int(dut.live.value)
    assert int(dut.frame.value) == expected.frame, f"{label}: frame differs"
    assert int(dut.frame_syndrome.value) == expected.frame_syndrome, f"{label}: frame syndrome differs"
    assert live == expected.live, f"{label}: live {live:#x}, expected {expected.live:#x}"
    weight = bin(expected.live).count("1")
    assert int(dut.live_weight.value) == weight, f"{label}: weight {int(dut.live_weight.value)}, expected {weight}"
    assert int(dut.live_zero.value) == (weight == 0), f"{label}: live_zero wrong"


def random_checks(rng):
    """Check slots with repeats and, on small builds, indices past the table."""
    pool = [rng.randrange(min(MAX_GENS + 4, 1 << CHECK_W)) for _ in range(6)]
    return [rng.choice(pool) if rng.random() < 0.5 else rng.randrange(MAX_GENS) for _ in range(CHECK_SLOTS)]


@cocotb.test()
async def test_tracker_random(dut):
    """Loads and toggles with repeated checks against a bit-level model."""
    rng = random.Random(SEED)
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.rst_n.value = 0
    dut.frame_clear.value = 0
    dut.round_load.value = 0
    dut.measured.value = 0
    dut.tog_valid.value = 0
    dut.tog_qubits.value = 0
    dut.tog_qubit_mask.value = 0
    dut.tog_checks.value = 0
    dut.tog_check_mask.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.frame_clear.value = 1
    await RisingEdge(dut.clk)
    dut.frame_clear.value = 0
    expected = TrackerModel()
    await settle(dut)
    compare(dut, expected, "after frame clear")

    counts = {"load": 0, "toggle": 0, "clear": 0}
    for operation in range(OPERATIONS):
        choice = rng.random()
        await RisingEdge(dut.clk)
        if choice < 0.25:
            measured = rng.getrandbits(MAX_GENS)
            dut.round_load.value = 1
            dut.measured.value = measured
            expected.load(measured)
            counts["load"] += 1
        elif choice < 0.97:
            qubits = [rng.randrange(min(MAX_QUBITS + 4, 1 << QUBIT_W)) for _ in range(QUBIT_SLOTS)]
            checks = random_checks(rng)
            qubit_mask = rng.getrandbits(QUBIT_SLOTS)
            check_mask = rng.getrandbits(CHECK_SLOTS)
            dut.tog_valid.value = 1
            dut.tog_qubits.value = pack(qubits, QUBIT_W)
            dut.tog_qubit_mask.value = qubit_mask
            dut.tog_checks.value = pack(checks, CHECK_W)
            dut.tog_check_mask.value = check_mask
            expected.toggle(qubits, qubit_mask, checks, check_mask)
            counts["toggle"] += 1
        else:
            dut.frame_clear.value = 1
            expected = TrackerModel()
            counts["clear"] += 1
        await RisingEdge(dut.clk)
        dut.round_load.value = 0
        dut.tog_valid.value = 0
        dut.frame_clear.value = 0
        dut.measured.value = rng.getrandbits(MAX_GENS)
        await settle(dut)
        compare(dut, expected, f"operation {operation}")
        if operation % 200 == 199:
            dut._log.info("%d operations checked: %s", operation + 1, counts)


@cocotb.test()
async def test_tracker_clear_in_flight(dut):
    """A frame clear during a toggle leaves everything zero."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.tog_valid.value = 1
    dut.tog_qubits.value = pack([1, 2, 3, 4, 5, 6, 7, 8], QUBIT_W)
    dut.tog_qubit_mask.value = 0xFF
    dut.tog_checks.value = pack(list(range(CHECK_SLOTS)), CHECK_W)
    dut.tog_check_mask.value = 0xFFFF
    await RisingEdge(dut.clk)
    dut.tog_valid.value = 0
    await RisingEdge(dut.clk)
    dut.frame_clear.value = 1
    await RisingEdge(dut.clk)
    dut.frame_clear.value = 0
    await settle(dut)
    compare(dut, TrackerModel(), "clear during toggle")
    dut._log.info("frame clear during a toggle left the tracker zero")
