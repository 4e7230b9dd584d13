# Frame and syndrome tracker tests

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

MAX_GENS = int(os.environ.get("LANE_MAX_GENS", "32"))
MAX_QUBITS = int(os.environ.get("LANE_MAX_QUBITS", "64"))
HAS_WINDOW = int(os.environ.get("LANE_HAS_WINDOW", "1"))
ALL_CHECKS = (1 << MAX_GENS) - 1
QUBIT_W = 11
CHECK_W = 10
QUBIT_SLOTS = 8
CHECK_SLOTS = 16
BUSY_LIMIT = 4
OPERATIONS = 600
SEED = int(os.environ.get("LANE_SEED", "20261220"))


class TrackerModel:
    """Frame, frame syndrome and both layers, the newer one being live."""

    def __init__(self):
        self.frame = 0
        self.frame_syndrome = 0
        self.live = 0
        self.older = 0
        self.window = False

    def load(self, measured, window=False):
        self.older = self.live
        self.live = measured ^ self.frame_syndrome
        self.window = bool(window) and HAS_WINDOW != 0

    def toggle(self, qubits, qubit_mask, checks, check_mask):
        for slot, qubit in enumerate(qubits):
            if qubit_mask >> slot & 1 and qubit < MAX_QUBITS:
                self.frame ^= 1 << qubit
        for slot, check in enumerate(checks):
            if check_mask >> slot & 1 and check < MAX_GENS:
                self.frame_syndrome ^= 1 << check
                self.live ^= 1 << check
                self.older ^= 1 << check

    def score_pos(self):
        return self.live & self.older if self.window else self.live

    def score_neg(self):
        if self.window:
            return ~self.live & ~self.older & ALL_CHECKS
        return ~self.live & ALL_CHECKS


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
    pos = int(dut.score_pos.value)
    neg = int(dut.score_neg.value)
    assert pos == expected.score_pos(), f"{label}: score_pos {pos:#x}, expected {expected.score_pos():#x}"
    assert neg == expected.score_neg(), f"{label}: score_neg {neg:#x}, expected {expected.score_neg():#x}"
    assert int(dut.window_on.value) == expected.window, f"{label}: window_on {int(dut.window_on.value)}"
    weight = bin(expected.score_pos()).count("1")
    assert int(dut.pos_weight.value) == weight, f"{label}: weight {int(dut.pos_weight.value)}, expected {weight}"
    assert int(dut.pos_zero.value) == (weight == 0), f"{label}: pos_zero wrong"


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
    dut.round_window.value = 0
    dut.measured.value = 0
    dut.tog_valid.value = 0
    dut.tog_qubits.value = 0
    dut.tog_qubit_mask.value = 0
    dut.tog_checks.value = 0
    dut.tog_check_mask.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await random_operations(dut, rng, window_share=0.0, label="single layer")


async def random_operations(dut, rng, window_share, label):
    """Clear, then random loads, toggles and clears, each checked after it settles."""
    await RisingEdge(dut.clk)
    dut.frame_clear.value = 1
    await RisingEdge(dut.clk)
    dut.frame_clear.value = 0
    expected = TrackerModel()
    await settle(dut)
    compare(dut, expected, "after frame clear")

    counts = {"load": 0, "window load": 0, "toggle": 0, "clear": 0}
    for operation in range(OPERATIONS):
        choice = rng.random()
        await RisingEdge(dut.clk)
        if choice < 0.25:
            measured = rng.getrandbits(MAX_GENS)
            window = rng.random() < window_share
            dut.round_load.value = 1
            dut.round_window.value = int(window)
            dut.measured.value = measured
            expected.load(measured, window)
            counts["window load" if window else "load"] += 1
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
        dut.round_window.value = rng.getrandbits(1)
        dut.tog_valid.value = 0
        dut.frame_clear.value = 0
        dut.measured.value = rng.getrandbits(MAX_GENS)
        await settle(dut)
        compare(dut, expected, f"{label} operation {operation}")
        if operation % 200 == 199:
            dut._log.info("%s: %d operations checked: %s", label, operation + 1, counts)


@cocotb.test()
async def test_tracker_clear_in_flight(dut):
    """A frame clear during a toggle leaves everything zero."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.round_window.value = 0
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


async def start_window_bench(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.rst_n.value = 0
    dut.frame_clear.value = 0
    dut.round_load.value = 0
    dut.round_window.value = 0
    dut.measured.value = 0
    dut.tog_valid.value = 0
    dut.tog_qubit_mask.value = 0
    dut.tog_check_mask.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1


async def pulse(dut, **values):
    """Drive the inputs for one cycle, then wait for the tracker to settle."""
    await RisingEdge(dut.clk)
    for name, value in values.items():
        getattr(dut, name).value = value
    await RisingEdge(dut.clk)
    for name in values:
        if name in ("frame_clear", "round_load", "tog_valid"):
            getattr(dut, name).value = 0
    return await settle(dut)


async def toggle_checks(dut, expected, qubits, checks):
    await pulse(dut, tog_valid=1, tog_qubits=pack(qubits, QUBIT_W), tog_qubit_mask=(1 << len(qubits)) - 1,
                tog_checks=pack(checks, CHECK_W), tog_check_mask=(1 << len(checks)) - 1)
    expected.toggle(qubits, (1 << len(qubits)) - 1, checks, (1 << len(checks)) - 1)


@cocotb.test()
async def test_tracker_window_shift(dut):
    """Round start shift, scores from both layers, toggles in both layers, clear."""
    await start_window_bench(dut)
    expected = TrackerModel()
    await pulse(dut, frame_clear=1)
    compare(dut, expected, "after frame clear")

    # Pair the first round after a clear with an all-zero older layer
    first = 0b1011_0110 | (1 << (MAX_GENS - 1))
    cycles = await pulse(dut, round_load=1, round_window=1, measured=first)
    expected.load(first, True)
    compare(dut, expected, "first round after clear")
    if HAS_WINDOW:
        assert int(dut.pos_zero.value) == 1, "first window round after a clear has a check of score +1"
    dut._log.info("first round after the clear settled in %d cycles, weight %d", cycles,
                  int(dut.pos_weight.value))

    # Shift the live syndrome into the older layer
    second = 0b1101_0011 | (1 << (MAX_GENS - 1))
    await pulse(dut, round_load=1, round_window=1, measured=second)
    expected.load(second, True)
    compare(dut, expected, "second round")
    dut._log.info("second round: %d checks of score +1, %d of score -1",
                  bin(expected.score_pos()).count("1"), bin(expected.score_neg()).count("1"))

    # Toggle checks of every score, one of them twice
    await toggle_checks(dut, expected, [3, 9], [0, 1, 3, 4, 4, 7, MAX_GENS - 1, MAX_GENS - 2])
    compare(dut, expected, "toggle in both layers")
    await toggle_checks(dut, expected, [MAX_QUBITS - 1], [2, 5, 6])
    compare(dut, expected, "second toggle")

    # Decode a readout on its own layer after window rounds
    readout = 0b0110_1001
    await pulse(dut, round_load=1, round_window=0, measured=readout)
    expected.load(readout, False)
    compare(dut, expected, "readout on one layer")

    # Clear everything and start again at W = 2
    await pulse(dut, frame_clear=1, round_window=1)
    expected = TrackerModel()
    compare(dut, expected, "second frame clear")
    await pulse(dut, round_load=1, round_window=1, measured=second)
    expected.load(second, True)
    compare(dut, expected, "first round after second clear")
    dut._log.info("window shift, toggles, readout and clear matched the model")


@cocotb.test()
async def test_tracker_window_weight(dut):
    """Weight and zero flag count the checks of score +1 through loads and toggles."""
    rng = random.Random(SEED + 2)
    await start_window_bench(dut)
    expected = TrackerModel()
    await pulse(dut, frame_clear=1)
    cleared_by_toggles = 0
    for round_index in range(40):
        measured = rng.getrandbits(MAX_GENS) & rng.getrandbits(MAX_GENS)
        await pulse(dut, round_load=1, round_window=1, measured=measured)
        expected.load(measured, True)
        compare(dut, expected, f"window round {round_index}")

        # Toggle the checks of score +1 away, two at a time, leaving some in
        # every other round
        while expected.score_pos():
            pos = expected.score_pos()
            checks = [check for check in range(MAX_GENS) if pos >> check & 1][:2]
            checks += [rng.randrange(MAX_GENS) for _ in range(rng.randrange(3))]
            await toggle_checks(dut, expected, [rng.randrange(MAX_QUBITS)], checks)
            compare(dut, expected, f"window round {round_index} toggle")
            cleared_by_toggles += int(dut.pos_zero.value)
            if round_index % 2 and expected.score_pos() and rng.random() < 0.1:
                break
    dut._log.info("40 window rounds checked, %d cleared of score +1 checks by toggles", cleared_by_toggles)
    assert cleared_by_toggles > 0, "no round had its checks of score +1 toggled away"


@cocotb.test()
async def test_tracker_window_random(dut):
    """Random loads at both W, toggles and clears against the layer model."""
    rng = random.Random(SEED + 1)
    await start_window_bench(dut)
    await random_operations(dut, rng, window_share=0.7, label="two layers")
