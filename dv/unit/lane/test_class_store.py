# Class store tests: fill slots, the copy at a soft round's start and its wait for beats in flight

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

MAX_GENS = int(os.environ.get("CLASS_STORE_MAX_GENS", "40"))
SEED = int(os.environ.get("CLASS_STORE_SEED", "20261221"))
CLASS_W = 4
PER_BEAT = 16
INDEX_W = 6
COPY_LATENCY = 3
# The next frame into a started buffer delivers no beat in these cycles
QUIET_AFTER_START = 3
REPORT_LIMIT = 6


class StoreModel:
    """Fill slots written as beats arrive; a start copies its buffer's slot,
    beat of the start cycle included, and the copy shows COPY_LATENCY cycles
    after the start."""

    def __init__(self):
        self.fill = [[None] * MAX_GENS, [None] * MAX_GENS]
        self.decode = [None] * MAX_GENS
        self.pending = []

    def cycle(self, now, beat, start):
        if beat is not None:
            buffer, index, classes = beat
            for lane in range(PER_BEAT):
                check = index * PER_BEAT + lane
                if check < MAX_GENS:
                    self.fill[buffer][check] = classes[lane]
        if start is not None:
            self.pending.append((now + COPY_LATENCY, list(self.fill[start])))

    def visible(self, now):
        for due, slot in [item for item in self.pending if item[0] == now]:
            self.decode = slot
        self.pending = [item for item in self.pending if item[0] > now]
        return self.decode

    def busy(self, now):
        return any(now < due for due, _ in self.pending)


class StoreBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.log = dut._log
        self.rng = random.Random(seed)
        self.model = StoreModel()
        self.now = 0
        self.problems = []
        self.copies = 0
        self.quiet = {0: -1, 1: -1}

    async def open(self):
        dut = self.dut
        Clock(dut.clk, 2, unit="ns").start()
        self.idle()
        dut.rst_n.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def idle(self):
        dut = self.dut
        dut.soft_valid.value = 0
        dut.soft_buffer.value = 0
        dut.soft_index.value = 0
        dut.soft_data.value = 0
        dut.copy_start.value = 0
        dut.copy_buffer.value = 0

    def random_beat(self, buffer, index=None):
        if index is None:
            index = self.rng.randrange((MAX_GENS + PER_BEAT - 1) // PER_BEAT)
        classes = [self.rng.randrange(16) for _ in range(PER_BEAT)]
        return buffer, index, classes

    async def step(self, beat=None, start=None):
        # Drive one cycle at the falling edge, then check after the rising edge
        dut = self.dut
        self.idle()
        if beat is not None:
            buffer, index, classes = beat
            if self.now <= self.quiet[buffer]:
                raise AssertionError(f"test drives a beat for buffer {buffer} right after its start")
            data = 0
            for lane, klass in enumerate(classes):
                data |= klass << (CLASS_W * lane)
            dut.soft_valid.value = 1
            dut.soft_buffer.value = buffer
            dut.soft_index.value = index
            dut.soft_data.value = data
        if start is not None:
            dut.copy_start.value = 1
            dut.copy_buffer.value = start
            self.quiet[start] = self.now + QUIET_AFTER_START
            self.copies += 1
        self.model.cycle(self.now, beat, start)
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        self.now += 1
        self.check()

    def check(self):
        expected = self.model.visible(self.now)
        value = self.dut.classes.value
        busy = self.dut.copy_busy.value
        if not busy.is_resolvable or int(busy) != int(self.model.busy(self.now)):
            self.problems.append(f"cycle {self.now}: copy_busy {busy}, expected {int(self.model.busy(self.now))}")
        if self.model.busy(self.now):
            return
        text = str(value)
        width = len(text)
        for check, klass in enumerate(expected):
            if klass is None:
                continue
            bits = text[width - CLASS_W * (check + 1):width - CLASS_W * check]
            if any(bit not in "01" for bit in bits) or int(bits, 2) != klass:
                self.problems.append(f"cycle {self.now}: check {check} class {bits}, expected {klass}")
                return

    async def fill(self, buffer):
        for index in range((MAX_GENS + PER_BEAT - 1) // PER_BEAT):
            await self.step(beat=self.random_beat(buffer, index))

    async def settle(self, cycles=COPY_LATENCY + 1):
        for _ in range(cycles):
            await self.step()

    def finish(self, name):
        for line in self.problems[:REPORT_LIMIT]:
            self.log.error("%s", line)
        if self.problems:
            raise AssertionError(f"{name}: {self.problems[0]} (first of {len(self.problems)})")
        self.log.info("%s: %d copies in %d cycles equal to the model", name, self.copies, self.now)


@cocotb.test()
async def test_copy_with_beats_in_flight(dut):
    bench = StoreBench(dut, SEED + 1)
    await bench.open()
    beats = (MAX_GENS + PER_BEAT - 1) // PER_BEAT
    await bench.fill(0)
    await bench.fill(1)
    await bench.settle()

    # Last beat of buffer 0 in the start's own cycle
    bench.log.info("beat and start for buffer 0 in one cycle")
    for index in range(beats - 1):
        await bench.step(beat=bench.random_beat(0, index))
    await bench.step(beat=bench.random_beat(0, beats - 1), start=0)
    await bench.settle()

    # Last beat of buffer 1 one cycle before the start
    bench.log.info("beat for buffer 1 one cycle before its start")
    await bench.fill(1)
    await bench.step(start=1)
    await bench.settle()

    # Beats for the other buffer during and after the copy leave the decode slot alone
    bench.log.info("beats for buffer 1 while buffer 0 is copied and decoded")
    await bench.fill(0)
    await bench.step(beat=bench.random_beat(1, 0), start=0)
    for index in range(beats):
        await bench.step(beat=bench.random_beat(1, index))
    await bench.settle(8)

    # Beats past the last check are ignored
    bench.log.info("beat past the last check")
    await bench.step(beat=bench.random_beat(0, (1 << 6) - 1))
    await bench.step(start=0)
    await bench.settle()
    bench.finish("copy with beats in flight")


@cocotb.test()
async def test_back_to_back_starts(dut):
    bench = StoreBench(dut, SEED + 2)
    await bench.open()
    await bench.fill(0)
    await bench.fill(1)
    await bench.settle()

    # Starts of both buffers in consecutive cycles, each with its last beat
    bench.log.info("starts of buffers 0 and 1 in consecutive cycles")
    await bench.step(beat=bench.random_beat(0, 0), start=0)
    await bench.step(beat=bench.random_beat(1, 0), start=1)
    await bench.settle()

    # The same buffer started twice, three cycles apart
    bench.log.info("buffer 1 started twice")
    await bench.fill(1)
    await bench.step(start=1)
    await bench.step()
    await bench.step()
    await bench.step()
    await bench.step(beat=bench.random_beat(1, 0), start=1)
    await bench.step(start=0)
    await bench.settle()
    bench.finish("back-to-back starts")


@cocotb.test()
async def test_random_traffic(dut):
    bench = StoreBench(dut, SEED + 3)
    await bench.open()
    await bench.fill(0)
    await bench.fill(1)
    for _ in range(3000):
        beat = None
        start = None
        if bench.rng.random() < 0.6:
            buffers = [buffer for buffer in (0, 1) if bench.now > bench.quiet[buffer]]
            if buffers:
                beat = bench.random_beat(bench.rng.choice(buffers))
        if bench.rng.random() < 0.08:
            start = bench.rng.randrange(2)
        await bench.step(beat=beat, start=start)
    await bench.settle()
    if bench.copies < 100:
        bench.problems.append(f"only {bench.copies} copies in the random traffic")
    bench.finish("random traffic")
