"""Directed tests of the commit unit: beat packing, toggle masks and sequencing."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

WEIGHT_W = 4
QUBIT_W = 11
CHECK_W = 10
MASK_W = 8
COUNT_W = 5
MAX_WEIGHT = 8
MAX_ADJ = 16
SLOT_W = 16
ADJ_SLOT_W = MASK_W + CHECK_W
ADJ_SLOT_LSB = WEIGHT_W + COUNT_W

# Longest start-to-done time that the lane budget allows
DONE_LIMIT = 6


def parity(value):
    return bin(value).count("1") & 1


class Generator:
    """One generator's table entries and the values a commit of a subset must produce."""

    def __init__(self, rng, weight=None, count=None):
        self.weight = weight if weight is not None else rng.randint(1, MAX_WEIGHT)
        self.count = count if count is not None else rng.randint(0, MAX_ADJ)
        self.qubits = [rng.randrange(1 << QUBIT_W) for _ in range(self.weight)]
        self.checks = [rng.randrange(1 << CHECK_W) for _ in range(self.count)]
        inside = (1 << self.weight) - 1
        self.masks = [rng.randrange(1, 1 << self.weight) & inside for _ in range(self.count)]

    def g2q_word(self):
        word = self.weight
        for i, qubit in enumerate(self.qubits):
            word |= qubit << (WEIGHT_W + QUBIT_W * i)
        return word

    def adj_word(self):
        word = self.weight | (self.count << WEIGHT_W)
        for k, (check, mask) in enumerate(zip(self.checks, self.masks)):
            word |= (check | (mask << CHECK_W)) << (ADJ_SLOT_LSB + ADJ_SLOT_W * k)
        return word

    def expected_toggles(self, subset):
        return sum(parity(mask & subset) << k for k, mask in enumerate(self.masks))

    def expected_beats(self, subset):
        chosen = [self.qubits[i] for i in range(self.weight) if (subset >> i) & 1]
        beats = []
        for first in range(0, len(chosen), 4):
            word = 0
            for slot, qubit in enumerate(chosen[first : first + 4]):
                word |= ((1 << 15) | qubit) << (SLOT_W * slot)
            beats.append(word)
        return beats


class Harness:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.table = {}
        self.pending_read = None
        self.cycle = 0
        self.events = []
        self.commits = 0

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        self.dut.rst_n.value = 0
        self.dut.start.value = 0
        self.dut.start_gen.value = 0
        self.dut.start_mask.value = 0
        self.dut.g2q_rd_data.value = 0
        self.dut.adj_rd_data.value = 0
        for _ in range(3):
            await self.step(reset=True)
        await self.step()

    async def step(self, start=None, reset=False, noise=False):
        """One cycle: serve the table reads, record outputs, drive start."""
        await FallingEdge(self.dut.clk)
        dut = self.dut
        # Table data for the read of the previous cycle, held until the next read
        if self.pending_read is not None:
            gen = self.table[self.pending_read]
            dut.g2q_rd_data.value = gen.g2q_word()
            dut.adj_rd_data.value = gen.adj_word()
            self.pending_read = None
        g2q_en = int(dut.g2q_rd_en.value)
        adj_en = int(dut.adj_rd_en.value)
        assert g2q_en == adj_en, f"cycle {self.cycle}: g2q and adjacency reads apart"
        if g2q_en:
            assert int(dut.g2q_rd_index.value) == int(dut.adj_rd_index.value)
            self.pending_read = int(dut.g2q_rd_index.value)
        self.events.append(
            {
                "cycle": self.cycle,
                "read": g2q_en,
                "read_gen": int(dut.g2q_rd_index.value) if g2q_en else None,
                "tog": int(dut.tog_valid.value),
                "tog_qubits": int(dut.tog_qubits.value),
                "tog_qubit_mask": int(dut.tog_qubit_mask.value),
                "tog_checks": int(dut.tog_checks.value),
                "tog_check_mask": int(dut.tog_check_mask.value),
                "changed": int(dut.changed_valid.value),
                "changed_checks": int(dut.changed_checks.value),
                "changed_mask": int(dut.changed_mask.value),
                "push": int(dut.cor_push.value),
                "beat": int(dut.cor_beat.value),
                "busy": int(dut.busy.value),
                "done": int(dut.done.value),
            }
        )
        dut.rst_n.value = 0 if reset else 1
        if noise and self.events[-1]["busy"] and self.rng.random() < 0.5:
            # A start while busy must be ignored
            start = (self.rng.choice(list(self.table)), self.rng.randrange(1, 256))
        if start is None:
            dut.start.value = 0
        else:
            gen_index, subset = start
            dut.start.value = 1
            dut.start_gen.value = gen_index
            dut.start_mask.value = subset
        self.cycle += 1
        return self.cycle - 1

    async def commit(self, gen_index, subset, noise_starts=False):
        """Run one commit and check everything it puts out."""
        gen = self.table[gen_index]
        start_cycle = await self.step(start=(gen_index, subset))
        first = len(self.events)
        while True:
            await self.step(noise=noise_starts)
            if self.events[-1]["done"]:
                break
            assert self.cycle - start_cycle <= DONE_LIMIT + 1, "commit never finished"
        trace = self.events[first:]
        self.check_commit(gen_index, gen, subset, start_cycle, trace)
        self.commits += 1

    def check_commit(self, gen_index, gen, subset, start_cycle, trace):
        label = f"commit of generator {gen_index} subset {subset:02x}"
        reads = [e for e in trace if e["read"]]
        assert len(reads) == 1 and reads[0]["read_gen"] == gen_index, f"{label}: table reads {reads}"

        toggles = [e for e in trace if e["tog"]]
        assert len(toggles) == 1, f"{label}: {len(toggles)} toggle cycles"
        tog = toggles[0]
        assert tog["cycle"] > reads[0]["cycle"]
        assert tog["tog_qubit_mask"] == subset, f"{label}: qubit mask {tog['tog_qubit_mask']:02x}"
        for i in range(gen.weight):
            if (subset >> i) & 1:
                got = (tog["tog_qubits"] >> (QUBIT_W * i)) & ((1 << QUBIT_W) - 1)
                assert got == gen.qubits[i], f"{label}: qubit slot {i} is {got}, expected {gen.qubits[i]}"
        expected_toggles = gen.expected_toggles(subset)
        assert tog["tog_check_mask"] == expected_toggles, (
            f"{label}: check mask {tog['tog_check_mask']:04x}, expected {expected_toggles:04x}"
        )
        for k in range(gen.count):
            if (expected_toggles >> k) & 1:
                got = (tog["tog_checks"] >> (CHECK_W * k)) & ((1 << CHECK_W) - 1)
                assert got == gen.checks[k], f"{label}: check slot {k} is {got}, expected {gen.checks[k]}"
        assert tog["changed"] == 1
        assert tog["changed_mask"] == expected_toggles
        assert tog["changed_checks"] == tog["tog_checks"]

        beats = [e["beat"] for e in trace if e["push"]]
        expected_beats = gen.expected_beats(subset)
        assert beats == expected_beats, (
            f"{label}: beats {[hex(b) for b in beats]}, expected {[hex(b) for b in expected_beats]}"
        )
        push_cycles = [e["cycle"] for e in trace if e["push"]]
        assert push_cycles == list(range(tog["cycle"], tog["cycle"] + len(push_cycles))), (
            f"{label}: beats not on consecutive cycles from the toggle"
        )

        done = [e for e in trace if e["done"]]
        assert len(done) == 1
        done_cycle = done[0]["cycle"]
        assert all(c < done_cycle for c in push_cycles), f"{label}: done before the last beat"
        assert done_cycle - start_cycle <= DONE_LIMIT, f"{label}: took {done_cycle - start_cycle} cycles"
        for e in trace:
            expected_busy = 1 if e["cycle"] < done_cycle else 0
            assert e["busy"] == expected_busy, f"{label}: busy {e['busy']} in cycle {e['cycle']}"


@cocotb.test()
async def beat_packing(dut):
    """Every subset size, both beat counts and the qubit-slot order."""
    harness = Harness(dut, seed=5)
    await harness.start()
    rng = harness.rng
    harness.table[3] = Generator(rng, weight=8, count=16)
    for subset in (0x01, 0x80, 0x0F, 0xF0, 0x1F, 0xF8, 0xFF, 0xAA, 0x55, 0x11, 0x81):
        dut._log.info("weight 8, subset %02x", subset)
        await harness.commit(3, subset)
    for weight in range(1, MAX_WEIGHT + 1):
        harness.table[weight + 100] = Generator(rng, weight=weight)
        for _ in range(8):
            await harness.commit(weight + 100, rng.randrange(1, 1 << weight))
    dut._log.info("beat_packing: %d commits checked", harness.commits)


@cocotb.test()
async def toggle_masks(dut):
    """Odd coverage toggles a check, even coverage leaves it."""
    harness = Harness(dut, seed=9)
    await harness.start()
    rng = harness.rng
    # Every check covers qubits 0 and 1, so subset 0x03 toggles none of them
    gen = Generator(rng, weight=4, count=16)
    gen.masks = [0x3] * 16
    harness.table[7] = gen
    await harness.commit(7, 0x03)
    await harness.commit(7, 0x01)
    await harness.commit(7, 0x07)
    # No adjacent checks
    harness.table[8] = Generator(rng, weight=6, count=0)
    await harness.commit(8, 0x3F)
    for index in range(200):
        harness.table[index + 200] = Generator(rng)
        gen = harness.table[index + 200]
        await harness.commit(index + 200, rng.randrange(1, 1 << gen.weight))
    dut._log.info("toggle_masks: %d commits checked", harness.commits)


@cocotb.test()
async def atomic_and_back_to_back(dut):
    """Starts during a commit are ignored; commits follow each other at once."""
    harness = Harness(dut, seed=13)
    await harness.start()
    rng = harness.rng
    for index in range(40):
        harness.table[index] = Generator(rng)
    for _ in range(150):
        index = rng.randrange(40)
        gen = harness.table[index]
        await harness.commit(index, rng.randrange(1, 1 << gen.weight), noise_starts=True)
    dut._log.info("atomic_and_back_to_back: %d commits checked", harness.commits)


@cocotb.test()
async def reset_mid_commit(dut):
    """Reset during a commit returns to idle with nothing pushed."""
    harness = Harness(dut, seed=17)
    await harness.start()
    rng = harness.rng
    harness.table[1] = Generator(rng, weight=8, count=16)
    for hold in range(1, 6):
        await harness.step(start=(1, 0xFF))
        for _ in range(hold - 1):
            await harness.step()
        await harness.step(reset=True)
        await harness.step(reset=True)
        last = harness.events[-1]
        assert last["busy"] == 0 and last["push"] == 0 and last["tog"] == 0 and last["done"] == 0, (
            f"outputs active after reset at hold {hold}"
        )
        # A start in the first cycle after reset is taken
        await harness.commit(1, 0x5A)
    dut._log.info("reset_mid_commit: %d commits checked", harness.commits)
