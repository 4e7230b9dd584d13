"""Syndrome ingest unit tests."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

CLOCK_NS = 2
WORD_BITS = 64
WORD_MASK = (1 << WORD_BITS) - 1
PARAMS_BITS = 188
SOFT_BIT = 75
CLASSES_PER_BEAT = 16
ROUND_MODULO = 1 << 16
ELAPSED_LIMIT = 0xFFFF
EVENT_LAG = 2

# Cycles a beat may wait for tready. The longest hold in these tests is a few
# hundred cycles, so this only ends a port that never takes the beat.
BEAT_LIMIT = 5000

KIND_DECODE = 0
KIND_FRAMING = 1
KIND_NO_CODE = 2
KIND_READOUT = 3
KIND_NAMES = {KIND_DECODE: "DECODE", KIND_FRAMING: "FRAMING", KIND_NO_CODE: "NO_CODE", KIND_READOUT: "READOUT"}

MAX_GENS = int(os.environ.get("INGEST_MAX_GENS", "1024"))
MAX_QUBITS = int(os.environ.get("INGEST_MAX_QUBITS", "2048"))
HAS_READOUT = int(os.environ.get("INGEST_HAS_READOUT", "0")) != 0
HAS_SOFT = int(os.environ.get("INGEST_HAS_SOFT", "0")) != 0
SEED = int(os.environ.get("INGEST_SEED", "12345"))

# Register the soft tests only in builds with soft reliabilities, and the
# hard-only test only in builds without, since a skipped test counts as a
# failure in make test
soft_test = cocotb.test if HAS_SOFT else (lambda function: function)
hard_test = (lambda function: function) if HAS_SOFT else cocotb.test


def part_beats(checks):
    return (checks + WORD_BITS - 1) // WORD_BITS


def expected_beats(x_checks, z_checks):
    return part_beats(x_checks) + part_beats(z_checks)


def soft_beats(checks):
    return (checks + CLASSES_PER_BEAT - 1) // CLASSES_PER_BEAT


def soft_frame_beats(x_checks, z_checks):
    return expected_beats(x_checks, z_checks) + soft_beats(x_checks) + soft_beats(z_checks)


def latched_params(params, readout):
    """The round's parameters: a readout's soft flag is clear in a build with soft."""
    if HAS_SOFT and readout:
        return params & ~(1 << SOFT_BIT)
    return params


def readout_beats(num_qubits):
    return 2 * part_beats(num_qubits)


def pack_part(words, checks):
    value = 0
    for index, word in enumerate(words):
        value |= word << (WORD_BITS * index)
    return value & ((1 << checks) - 1)


class Frame:
    """One frame as the interface document defines it."""

    def __init__(self, number, params, code_valid, readout, cycle):
        self.number = number
        self.raw_params = params
        self.params = latched_params(params, readout)
        self.code_valid = code_valid
        self.readout = readout
        self.soft = bool(HAS_SOFT and params >> SOFT_BIT & 1 and not readout)
        self.soft_seen = 0
        self.first_cycle = cycle
        self.beats = []
        self.complete = False
        self.last_cycle = None
        self.kind = None
        self.syn_x = None
        self.syn_z = None
        self.data_x = None
        self.data_z = None
        self.checked = False

    def length(self, x_checks, z_checks):
        if self.soft:
            return soft_frame_beats(x_checks, z_checks)
        return expected_beats(x_checks, z_checks)

    def soft_position(self, index, x_checks, z_checks):
        """Lane and beat index within its soft section of beat `index`, or None."""
        if not self.soft:
            return None
        offset = index - expected_beats(x_checks, z_checks)
        if 0 <= offset < soft_beats(x_checks):
            return "x", offset
        offset -= soft_beats(x_checks)
        if 0 <= offset < soft_beats(z_checks):
            return "z", offset
        return None

    def close(self, cycle, x_checks, z_checks, num_qubits):
        self.complete = True
        self.last_cycle = cycle
        if not self.code_valid:
            self.kind = KIND_NO_CODE
        elif self.readout and HAS_READOUT:
            if len(self.beats) != readout_beats(num_qubits):
                self.kind = KIND_FRAMING
                return
            self.kind = KIND_READOUT
            words = part_beats(num_qubits)
            self.data_x = pack_part(self.beats[:words], num_qubits)
            self.data_z = pack_part(self.beats[words:], num_qubits)
        elif self.readout or len(self.beats) != self.length(x_checks, z_checks):
            self.kind = KIND_FRAMING
        else:
            self.kind = KIND_DECODE
            x_words = part_beats(x_checks)
            self.syn_x = pack_part(self.beats[:x_words], x_checks)
            self.syn_z = pack_part(self.beats[x_words:], z_checks)


class IngestModel:
    """Cycle checker built from the syndrome port rules."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.errors = []
        self.taken = []
        self.stats = {"overruns": 0, "frames": 0, "taken": 0, "readouts": 0}
        self.soft_stats = {}
        self.reset_state()

    def reset_state(self):
        self.queue = []
        self.in_frame = False
        self.round_counter = 0
        self.overrun_flag = False
        self.cycles_out_of_reset = 0
        self.pending = {"round": [], "overrun": [], "framing": [], "no_code": []}
        self.fill_buffer = 0
        self.soft_expected = None

    def fail(self, message):
        text = f"cycle {self.cycle}: {message}"
        self.errors.append(text)
        self.dut._log.error(text)
        if len(self.errors) > 20:
            raise AssertionError("too many errors:\n" + "\n".join(self.errors))

    def expect_event(self, name):
        self.pending[name].append(self.cycle)

    def observe_event(self, name, pulse):
        if not pulse:
            return
        if not self.pending[name]:
            self.fail(f"unexpected ev_{name}")
            return
        origin = self.pending[name].pop(0)
        if self.cycle - origin > EVENT_LAG:
            self.fail(f"ev_{name} {self.cycle - origin} cycles after its cause")

    def check_events_settled(self):
        for name, cycles in self.pending.items():
            late = [c for c in cycles if self.cycle - c > EVENT_LAG]
            if late:
                self.fail(f"ev_{name} missing for causes at cycles {late}")

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            self.step()

    def step(self):
        dut = self.dut
        if int(dut.rst_n.value) == 0:
            if int(dut.s_axis_syn_tready.value):
                self.fail("tready high in reset")
            self.reset_state()
            return
        self.cycles_out_of_reset += 1

        tvalid = int(dut.s_axis_syn_tvalid.value)
        tready = int(dut.s_axis_syn_tready.value)
        hold = int(dut.ingest_hold.value)
        take = int(dut.round_take.value)
        round_valid = int(dut.round_valid.value)
        x_checks = int(dut.x_checks.value)
        z_checks = int(dut.z_checks.value)
        num_qubits = int(dut.num_qubits.value)

        # Flow control
        if self.in_frame:
            if not tready:
                self.fail("tready low inside a frame")
        else:
            free = len(self.queue) < 2
            if tready and not (free and not hold):
                self.fail(f"tready high at a boundary with {len(self.queue)} buffers used, hold {hold}")
            if free and not hold and self.cycles_out_of_reset > 1 and not tready:
                self.fail("tready low at a boundary with a buffer free and no hold")
            if tvalid and not hold and not free and not self.overrun_flag:
                self.overrun_flag = True
                self.stats["overruns"] += 1
                self.expect_event("overrun")

        # Head round
        head_ready = bool(self.queue) and self.queue[0].complete
        if round_valid != int(head_ready):
            self.fail(f"round_valid {round_valid}, expected {int(head_ready)}")
        if round_valid and head_ready:
            self.check_head(self.queue[0])

        empty = int(dut.empty.value)
        if empty != int(not self.queue):
            self.fail(f"empty {empty} with {len(self.queue)} buffers used")

        # Soft beat of the previous cycle
        self.check_soft()

        # Events
        self.observe_event("round", int(dut.ev_round.value))
        self.observe_event("overrun", int(dut.ev_overrun.value))
        self.observe_event("framing", int(dut.ev_framing.value))
        self.observe_event("no_code", int(dut.ev_no_code.value))

        # Beat transfer
        if tvalid and tready:
            if not self.in_frame:
                frame = Frame(
                    self.round_counter,
                    int(dut.params.value),
                    int(dut.code_valid.value),
                    int(dut.s_axis_syn_tuser.value) & 1,
                    self.cycle,
                )
                self.round_counter = (self.round_counter + 1) % ROUND_MODULO
                self.queue.append(frame)
                self.overrun_flag = False
                self.stats["frames"] += 1
                self.expect_event("round")
                self.in_frame = True
            frame = self.queue[-1]
            data = int(dut.s_axis_syn_tdata.value)
            position = frame.soft_position(len(frame.beats), x_checks, z_checks)
            if position is not None:
                lane, index = position
                self.soft_expected = (lane, self.fill_buffer, index, data, frame)
            frame.beats.append(data)
            if int(dut.s_axis_syn_tlast.value):
                frame.close(self.cycle, x_checks, z_checks, num_qubits)
                self.in_frame = False
                self.fill_buffer ^= 1
                if frame.kind == KIND_FRAMING:
                    self.expect_event("framing")
                elif frame.kind == KIND_NO_CODE:
                    self.expect_event("no_code")

        # Round take
        if take and round_valid and head_ready:
            frame = self.queue.pop(0)
            if not frame.checked:
                self.fail(f"round {frame.number} taken unchecked")
            self.taken.append(frame)
            self.stats["taken"] += 1

    def check_soft(self):
        dut = self.dut
        expected = self.soft_expected
        self.soft_expected = None
        valid = {"x": int(dut.soft_valid_x.value), "z": int(dut.soft_valid_z.value)}
        if expected is None:
            if valid["x"] or valid["z"]:
                self.fail(f"soft beat presented (x {valid['x']}, z {valid['z']}) with none expected")
            return
        lane, buffer, index, data, frame = expected
        other = "z" if lane == "x" else "x"
        if not valid[lane] or valid[other]:
            self.fail(f"round {frame.number}: soft beat {lane} {index} presented as x {valid['x']} z {valid['z']}")
            return
        seen = (int(dut.soft_buffer.value), int(dut.soft_index.value), int(dut.soft_data.value))
        if seen != (buffer, index, data):
            self.fail(f"round {frame.number}: soft beat {lane} buffer, index, data {seen[0]}, {seen[1]}, "
                      f"{seen[2]:#x}, expected {buffer}, {index}, {data:#x}")
        frame.soft_seen += 1
        key = (lane, buffer)
        self.soft_stats[key] = self.soft_stats.get(key, 0) + 1

    def check_head(self, frame):
        dut = self.dut
        kind = int(dut.round_kind.value)
        if kind != frame.kind:
            self.fail(f"round {frame.number} kind {kind}, expected {frame.kind}")
        number = int(dut.round_number.value)
        if number != frame.number:
            self.fail(f"round number {number}, expected {frame.number}")
        params = int(dut.round_params.value)
        if params != frame.params:
            self.fail(f"round {frame.number} params {params:#x}, expected {frame.params:#x}")
        elapsed = int(dut.round_elapsed.value)
        expected = min(self.cycle - frame.last_cycle - 1, ELAPSED_LIMIT)
        if elapsed != expected:
            self.fail(f"round {frame.number} elapsed {elapsed}, expected {expected}")
        if not frame.checked:
            frame.checked = True
            if frame.kind == KIND_DECODE:
                syn_x = int(dut.round_syn_x.value)
                syn_z = int(dut.round_syn_z.value)
                if syn_x != frame.syn_x:
                    self.fail(f"round {frame.number} syn_x {syn_x:#x}, expected {frame.syn_x:#x}")
                if syn_z != frame.syn_z:
                    self.fail(f"round {frame.number} syn_z {syn_z:#x}, expected {frame.syn_z:#x}")
            data_x = int(dut.round_data_x.value)
            data_z = int(dut.round_data_z.value)
            if frame.kind == KIND_READOUT:
                if data_x != frame.data_x:
                    self.fail(f"round {frame.number} data_x {data_x:#x}, expected {frame.data_x:#x}")
                if data_z != frame.data_z:
                    self.fail(f"round {frame.number} data_z {data_z:#x}, expected {frame.data_z:#x}")
                self.stats["readouts"] += 1
            elif not HAS_READOUT and (data_x or data_z):
                self.fail(f"round {frame.number} data outputs not zero in a build without readout")


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = IngestModel(dut)
        self.take_probability = 0.0
        self.params_random = True
        self.soft = 0
        self.gap_probability = 0.0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        dut.rst_n.value = 0
        dut.s_axis_syn_tvalid.value = 0
        dut.s_axis_syn_tdata.value = 0
        dut.s_axis_syn_tlast.value = 0
        dut.s_axis_syn_tuser.value = 0
        dut.params.value = 0
        dut.code_valid.value = 1
        dut.ingest_hold.value = 0
        dut.num_qubits.value = min(MAX_QUBITS, 300)
        dut.x_checks.value = min(MAX_GENS, 100)
        dut.z_checks.value = min(MAX_GENS, 70)
        dut.round_take.value = 0
        cocotb.start_soon(self.model.run())
        cocotb.start_soon(self.drive_take())
        cocotb.start_soon(self.drive_params())
        await self.reset(4)

    async def reset(self, cycles):
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def drive_take(self):
        while True:
            self.dut.round_take.value = int(self.rng.random() < self.take_probability)
            await RisingEdge(self.dut.clk)

    async def drive_params(self):
        while True:
            if self.params_random:
                value = self.rng.getrandbits(PARAMS_BITS) & ~(1 << SOFT_BIT)
                self.dut.params.value = value | self.soft << SOFT_BIT
            await RisingEdge(self.dut.clk)

    def set_geometry(self, x_checks, z_checks, num_qubits=None):
        self.dut.x_checks.value = x_checks
        self.dut.z_checks.value = z_checks
        if num_qubits is not None:
            self.dut.num_qubits.value = num_qubits

    def make_frame(self, x_checks, z_checks, delta=0, readout=0, late_user=False, count=None):
        if count is None:
            count = expected_beats(x_checks, z_checks)
        count = max(1, count + delta)
        beats = []
        for index in range(count):
            user = readout if index == 0 else int(late_user and index == count - 1)
            beats.append((self.rng.getrandbits(WORD_BITS), int(index == count - 1), user))
        return beats

    def make_soft(self, x_checks, z_checks, delta=0):
        """A soft frame: the syndrome, then the X and Z lanes' class beats."""
        return self.make_frame(x_checks, z_checks, delta=delta, count=soft_frame_beats(x_checks, z_checks))

    def make_readout(self, num_qubits, delta=0, user=1):
        """A final-readout frame of n data bits per lane, with random pad bits."""
        return self.make_frame(0, 0, delta=delta, readout=user, count=readout_beats(num_qubits))

    async def send_frame(self, beats):
        dut = self.dut
        for data, last, user in beats:
            while self.rng.random() < self.gap_probability:
                dut.s_axis_syn_tvalid.value = 0
                await RisingEdge(dut.clk)
            dut.s_axis_syn_tdata.value = data
            dut.s_axis_syn_tlast.value = last
            dut.s_axis_syn_tuser.value = user
            dut.s_axis_syn_tvalid.value = 1
            for _ in range(BEAT_LIMIT):
                await ReadOnly()
                accepted = int(dut.s_axis_syn_tready.value) and int(dut.rst_n.value)
                await RisingEdge(dut.clk)
                if accepted:
                    break
            else:
                raise AssertionError(f"syndrome beat not taken within {BEAT_LIMIT} cycles")
        dut.s_axis_syn_tvalid.value = 0

    async def send_frames(self, frames):
        for beats in frames:
            await self.send_frame(beats)

    async def drain(self, limit=5000):
        self.take_probability = 1.0
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if not self.model.queue and not self.model.in_frame:
                break
        await self.cycles(EVENT_LAG + 2)
        assert not self.model.queue, "rounds left in the buffers"

    def finish(self):
        model = self.model
        model.check_events_settled()
        self.dut._log.info(
            "frames %d, taken %d, overruns %d, errors %d",
            model.stats["frames"],
            model.stats["taken"],
            model.stats["overruns"],
            len(model.errors),
        )
        assert not model.errors, "\n".join(model.errors)

    def taken_kinds(self):
        return [frame.kind for frame in self.model.taken]


def readout_kind():
    """Kind of a correct-length readout frame in this build."""
    return KIND_READOUT if HAS_READOUT else KIND_FRAMING


def geometry_pair(rng):
    return rng.randint(1, MAX_GENS), rng.randint(1, MAX_GENS)


@cocotb.test()
async def test_decode_frames(dut):
    """Correct frames with random pad bits, geometry at the limits."""
    bench = Bench(dut, SEED + 1)
    await bench.start()
    bench.take_probability = 0.5
    shapes = [(1, 1), (MAX_GENS, MAX_GENS), (64, 64), (65, 63), (MAX_GENS, 1), (1, MAX_GENS)]
    shapes = [(x, z) for x, z in shapes if x <= MAX_GENS and z <= MAX_GENS]
    for x_checks, z_checks in shapes:
        dut._log.info("geometry x %d z %d", x_checks, z_checks)
        bench.set_geometry(x_checks, z_checks)
        await bench.cycles(2)
        await bench.send_frames([bench.make_frame(x_checks, z_checks) for _ in range(3)])
        await bench.drain()
    assert bench.taken_kinds() == [KIND_DECODE] * (3 * len(shapes))
    bench.finish()


@cocotb.test()
async def test_framing_errors(dut):
    """Short, long and readout frames are framing errors; late tuser is ignored."""
    bench = Bench(dut, SEED + 2)
    await bench.start()
    bench.take_probability = 0.3
    x_checks, z_checks = min(MAX_GENS, 130), min(MAX_GENS, 64)
    bench.set_geometry(x_checks, z_checks)
    await bench.cycles(2)
    length = expected_beats(x_checks, z_checks)
    cases = [
        ("short by one", bench.make_frame(x_checks, z_checks, delta=-1), KIND_FRAMING),
        ("single beat", bench.make_frame(x_checks, z_checks, delta=-length), KIND_FRAMING),
        ("long by one", bench.make_frame(x_checks, z_checks, delta=1), KIND_FRAMING),
        ("long by forty", bench.make_frame(x_checks, z_checks, delta=40), KIND_FRAMING),
        ("readout flag", bench.make_frame(x_checks, z_checks, readout=1), KIND_FRAMING),
        ("tuser on a later beat", bench.make_frame(x_checks, z_checks, late_user=True), KIND_DECODE),
        ("good", bench.make_frame(x_checks, z_checks), KIND_DECODE),
        ("far too long", bench.make_frame(x_checks, z_checks, delta=200), KIND_FRAMING),
        ("good after long", bench.make_frame(x_checks, z_checks), KIND_DECODE),
    ]
    for name, beats, _ in cases:
        dut._log.info("sending %s frame of %d beats", name, len(beats))
        await bench.send_frame(beats)
    await bench.drain()
    kinds = bench.taken_kinds()
    expected = [kind for _, _, kind in cases]
    assert kinds == expected, f"kinds {kinds}, expected {expected}"
    bench.finish()


@cocotb.test()
async def test_no_code(dut):
    """Frames with no valid code, of any length, and code_valid changing mid-frame."""
    bench = Bench(dut, SEED + 3)
    await bench.start()
    bench.take_probability = 0.5
    x_checks, z_checks = min(MAX_GENS, 90), min(MAX_GENS, 200)
    bench.set_geometry(x_checks, z_checks)
    length = expected_beats(x_checks, z_checks)
    dut.code_valid.value = 0
    await bench.cycles(2)
    for delta in (-length, 0, 5, 0):
        dut._log.info("no-code frame of %d beats", length + delta if delta > -length else 1)
        await bench.send_frame(bench.make_frame(x_checks, z_checks, delta=delta))
    dut._log.info("readout frame with no code")
    await bench.send_frame(bench.make_frame(x_checks, z_checks, readout=1))

    # Code becomes valid after the first beat
    beats = bench.make_frame(x_checks, z_checks)
    await bench.send_frame(beats[:1])
    dut.code_valid.value = 1
    await bench.send_frame(beats[1:])

    # Code becomes invalid after the first beat
    beats = bench.make_frame(x_checks, z_checks)
    await bench.send_frame(beats[:1])
    dut.code_valid.value = 0
    await bench.send_frame(beats[1:])
    dut.code_valid.value = 1
    await bench.drain()
    kinds = bench.taken_kinds()
    expected = [KIND_NO_CODE] * 6 + [KIND_DECODE]
    assert kinds == expected, f"kinds {kinds}, expected {expected}"
    bench.finish()


@cocotb.test()
async def test_overrun_counted_once(dut):
    """A frame held off by full buffers counts once, however long it waits."""
    bench = Bench(dut, SEED + 4)
    await bench.start()
    x_checks, z_checks = min(MAX_GENS, 64), min(MAX_GENS, 64)
    bench.set_geometry(x_checks, z_checks)
    await bench.cycles(2)
    bench.take_probability = 0.0
    sender = cocotb.start_soon(bench.send_frames([bench.make_frame(x_checks, z_checks) for _ in range(3)]))
    await bench.cycles(300)
    assert bench.model.stats["frames"] == 2, "third frame accepted with both buffers full"
    assert len(bench.model.queue) == 2
    assert bench.model.stats["overruns"] == 1
    dut._log.info("third frame held for 300 cycles, one overrun")

    # Release one buffer while hold is high, then drop hold
    dut.ingest_hold.value = 1
    bench.take_probability = 1.0
    await bench.cycles(1)
    bench.take_probability = 0.0
    await bench.cycles(50)
    assert bench.model.stats["frames"] == 2, "frame accepted under hold"
    dut.ingest_hold.value = 0
    await sender
    await bench.cycles(5)
    assert bench.model.stats["frames"] == 3
    assert bench.model.stats["overruns"] == 1

    # A frame held only by hold is no overrun
    dut.ingest_hold.value = 1
    bench.take_probability = 1.0
    await bench.cycles(10)
    bench.take_probability = 0.0
    sender = cocotb.start_soon(bench.send_frame(bench.make_frame(x_checks, z_checks)))
    await bench.cycles(100)
    assert bench.model.stats["overruns"] == 1
    dut.ingest_hold.value = 0
    await sender

    # Full buffers, then hold, then release: counted once only
    sender = cocotb.start_soon(bench.send_frames([bench.make_frame(x_checks, z_checks) for _ in range(2)]))
    await bench.cycles(40)
    assert bench.model.stats["overruns"] == 2
    dut.ingest_hold.value = 1
    await bench.cycles(20)
    dut.ingest_hold.value = 0
    await bench.cycles(20)
    assert bench.model.stats["overruns"] == 2
    bench.take_probability = 1.0
    await sender
    await bench.drain()
    assert bench.model.stats["frames"] == 6
    assert bench.model.stats["overruns"] == 2
    bench.finish()


@cocotb.test()
async def test_two_buffers_then_hold(dut):
    """Two frames fill both buffers; the third waits; hold blocks a free buffer."""
    bench = Bench(dut, SEED + 5)
    await bench.start()
    x_checks, z_checks = min(MAX_GENS, 40), min(MAX_GENS, 300)
    bench.set_geometry(x_checks, z_checks)
    await bench.cycles(2)
    await bench.send_frames([bench.make_frame(x_checks, z_checks) for _ in range(2)])
    await bench.cycles(3)
    assert len(bench.model.queue) == 2
    assert int(dut.empty.value) == 0

    # Take one with hold high: the free buffer stays unused
    dut.ingest_hold.value = 1
    bench.take_probability = 1.0
    await bench.cycles(1)
    bench.take_probability = 0.0
    sender = cocotb.start_soon(bench.send_frame(bench.make_frame(x_checks, z_checks)))
    await bench.cycles(30)
    assert bench.model.stats["frames"] == 2
    assert bench.model.stats["overruns"] == 0
    dut.ingest_hold.value = 0
    await sender
    assert bench.model.stats["frames"] == 3
    await bench.drain()
    bench.finish()


@cocotb.test()
async def test_hold_mid_frame(dut):
    """Hold rising in the middle of a frame lets the frame complete."""
    bench = Bench(dut, SEED + 6)
    await bench.start()
    bench.gap_probability = 0.4
    x_checks, z_checks = min(MAX_GENS, 200), min(MAX_GENS, 150)
    bench.set_geometry(x_checks, z_checks)
    await bench.cycles(2)
    beats = bench.make_frame(x_checks, z_checks)
    await bench.send_frame(beats[:1])
    dut.ingest_hold.value = 1
    await bench.send_frame(beats[1:])
    follower = cocotb.start_soon(bench.send_frame(bench.make_frame(x_checks, z_checks)))
    await bench.cycles(40)
    assert bench.model.stats["frames"] == 1, "a new frame was accepted under hold"
    assert not bench.model.in_frame
    dut.ingest_hold.value = 0
    await follower
    await bench.drain()
    assert bench.taken_kinds() == [KIND_DECODE, KIND_DECODE]
    bench.finish()


@cocotb.test()
async def test_elapsed_count(dut):
    """Elapsed starts at 0 after tlast, counts per cycle and saturates."""
    bench = Bench(dut, SEED + 7)
    await bench.start()
    x_checks, z_checks = min(MAX_GENS, 64), min(MAX_GENS, 64)
    bench.set_geometry(x_checks, z_checks)
    await bench.cycles(2)
    await bench.send_frames([bench.make_frame(x_checks, z_checks) for _ in range(2)])
    dut._log.info("waiting past elapsed saturation")
    await bench.cycles(ELAPSED_LIMIT + 100)
    await ReadOnly()
    assert int(dut.round_elapsed.value) == ELAPSED_LIMIT
    await RisingEdge(dut.clk)
    bench.take_probability = 1.0
    await bench.cycles(1)
    bench.take_probability = 0.0
    await bench.cycles(3)
    await ReadOnly()
    assert int(dut.round_elapsed.value) == ELAPSED_LIMIT, "second buffer also saturated"
    await RisingEdge(dut.clk)
    await bench.drain()
    bench.finish()


@cocotb.test()
async def test_reset_mid_frame(dut):
    """Reset drops a partial frame and full buffers; a beat in the first cycle after reset."""
    bench = Bench(dut, SEED + 8)
    await bench.start()
    x_checks, z_checks = min(MAX_GENS, 100), min(MAX_GENS, 100)
    bench.set_geometry(x_checks, z_checks)
    await bench.cycles(2)
    await bench.send_frames([bench.make_frame(x_checks, z_checks) for _ in range(2)])
    beats = bench.make_frame(x_checks, z_checks)
    sender = cocotb.start_soon(bench.send_frame(beats))
    await bench.cycles(5)
    sender.cancel()
    dut.s_axis_syn_tvalid.value = 0
    dut._log.info("reset with two buffers full and a frame waiting")
    await bench.reset(3)
    await ReadOnly()
    assert int(dut.round_valid.value) == 0
    assert int(dut.empty.value) == 1
    await RisingEdge(dut.clk)

    # Partial frame, then reset with tvalid held through it
    bench.take_probability = 0.5
    beats = bench.make_frame(x_checks, z_checks)
    await bench.send_frame(beats[:2])
    dut.s_axis_syn_tvalid.value = 1
    dut.s_axis_syn_tdata.value = beats[2][0]
    dut.s_axis_syn_tlast.value = 0
    dut.rst_n.value = 0
    await bench.cycles(3)

    # First beat of a new frame offered in the first cycle after reset
    dut.s_axis_syn_tvalid.value = 0
    dut.rst_n.value = 1
    await bench.send_frame(bench.make_frame(x_checks, z_checks))
    first = bench.model.queue[0] if bench.model.queue else bench.model.taken[-1]
    assert first.number == 0, f"round number {first.number} after reset"
    await bench.send_frame(bench.make_frame(x_checks, z_checks))
    await bench.drain()
    assert [frame.number for frame in bench.model.taken[-2:]] == [0, 1]
    bench.finish()


@cocotb.test()
async def test_first_cycle_after_reset(dut):
    """A first beat held valid from reset is accepted and numbered 0."""
    bench = Bench(dut, SEED + 9)
    await bench.start()
    x_checks, z_checks = min(MAX_GENS, 10), min(MAX_GENS, 10)
    bench.set_geometry(x_checks, z_checks)
    await bench.cycles(2)
    beats = bench.make_frame(x_checks, z_checks)
    dut.rst_n.value = 0
    dut.s_axis_syn_tvalid.value = 1
    dut.s_axis_syn_tdata.value = beats[0][0]
    dut.s_axis_syn_tlast.value = beats[0][1]
    dut.s_axis_syn_tuser.value = 0
    await bench.cycles(2)
    dut.rst_n.value = 1
    await bench.send_frame(beats)
    accepted_after = bench.model.queue[0].first_cycle if bench.model.queue else None
    dut._log.info("first beat accepted at model cycle %s", accepted_after)
    await bench.drain()
    assert [frame.number for frame in bench.model.taken] == [0]
    assert bench.taken_kinds() == [KIND_DECODE]
    bench.finish()


@cocotb.test()
async def test_random_stream(dut):
    """Random frames, gaps, takes, holds, code changes and geometry changes."""
    bench = Bench(dut, SEED + 10)
    await bench.start()
    rng = bench.rng
    for phase in range(8):
        x_checks, z_checks = geometry_pair(rng)
        num_qubits = rng.randint(1, MAX_QUBITS)
        dut.ingest_hold.value = 1
        await bench.drain()
        bench.set_geometry(x_checks, z_checks, num_qubits)
        dut.code_valid.value = int(phase % 4 != 3)
        await bench.cycles(2)
        dut.ingest_hold.value = 0
        bench.gap_probability = rng.choice([0.0, 0.2, 0.6])
        bench.take_probability = rng.choice([0.02, 0.1, 0.5, 1.0])
        dut._log.info(
            "phase %d: x %d z %d n %d code %d gap %.2f take %.2f",
            phase,
            x_checks,
            z_checks,
            num_qubits,
            int(dut.code_valid.value),
            bench.gap_probability,
            bench.take_probability,
        )
        frames = []
        for _ in range(30):
            choice = rng.random()
            if choice < 0.6:
                frames.append(bench.make_frame(x_checks, z_checks))
            elif choice < 0.7:
                frames.append(bench.make_frame(x_checks, z_checks, delta=rng.choice([-3, -1, 1, 2])))
            elif choice < 0.75:
                frames.append(bench.make_frame(x_checks, z_checks, readout=1))
            elif choice < 0.95:
                frames.append(bench.make_readout(num_qubits))
            else:
                frames.append(bench.make_readout(num_qubits, delta=rng.choice([-2, -1, 1])))
        sender = cocotb.start_soon(bench.send_frames(frames))
        while not sender.done():
            await bench.cycles(rng.randint(20, 200))
            if rng.random() < 0.3:
                dut.ingest_hold.value = 1
                await bench.cycles(rng.randint(1, 40))
                dut.ingest_hold.value = 0
        await sender
    await bench.drain()
    kinds = bench.taken_kinds()
    dut._log.info(
        "kinds: %s",
        ", ".join(f"{KIND_NAMES[k]} {kinds.count(k)}" for k in KIND_NAMES),
    )
    assert len(kinds) == 240
    assert bench.model.stats["overruns"] > 0
    if HAS_READOUT:
        assert kinds.count(KIND_READOUT) > 20, "too few readout rounds in the random stream"
    else:
        assert KIND_READOUT not in kinds
    bench.finish()


@cocotb.test()
async def test_readout_frames(dut):
    """Readout frames of the right length for n at and around whole beats, with random pad bits."""
    bench = Bench(dut, SEED + 11)
    await bench.start()
    bench.take_probability = 0.5
    bench.gap_probability = 0.2
    sizes = [1, 63, 64, 65, 100, 130, 200, MAX_QUBITS - 1, MAX_QUBITS]
    sizes = sorted({n for n in sizes if 1 <= n <= MAX_QUBITS})
    for num_qubits in sizes:
        dut.ingest_hold.value = 1
        await bench.drain()
        bench.set_geometry(min(MAX_GENS, 70), min(MAX_GENS, 90), num_qubits)
        await bench.cycles(2)
        dut.ingest_hold.value = 0
        dut._log.info("n %d: readout frames of %d beats", num_qubits, readout_beats(num_qubits))
        await bench.send_frames([bench.make_readout(num_qubits) for _ in range(3)])
    await bench.drain()
    kinds = bench.taken_kinds()
    assert kinds == [readout_kind()] * (3 * len(sizes)), f"kinds {kinds}"
    assert bench.model.stats["readouts"] == (3 * len(sizes) if HAS_READOUT else 0)
    bench.finish()


@cocotb.test()
async def test_readout_lengths(dut):
    """Readout frames one beat short or long, of syndrome length or of one beat are framing errors."""
    bench = Bench(dut, SEED + 12)
    await bench.start()
    bench.take_probability = 0.3
    x_checks, z_checks, num_qubits = min(MAX_GENS, 130), min(MAX_GENS, 64), min(MAX_QUBITS, 300)
    bench.set_geometry(x_checks, z_checks, num_qubits)
    await bench.cycles(2)
    length = readout_beats(num_qubits)
    assert length != expected_beats(x_checks, z_checks)
    cases = [
        ("readout", bench.make_readout(num_qubits), readout_kind()),
        ("short by one", bench.make_readout(num_qubits, delta=-1), KIND_FRAMING),
        ("one part only", bench.make_readout(num_qubits, delta=-(length // 2)), KIND_FRAMING),
        ("single beat", bench.make_readout(num_qubits, delta=-length), KIND_FRAMING),
        ("long by one", bench.make_readout(num_qubits, delta=1), KIND_FRAMING),
        ("long by sixty", bench.make_readout(num_qubits, delta=60), KIND_FRAMING),
        ("syndrome length", bench.make_frame(x_checks, z_checks, readout=1), KIND_FRAMING),
        ("readout length without the flag", bench.make_readout(num_qubits, user=0), KIND_FRAMING),
        ("syndrome round", bench.make_frame(x_checks, z_checks), KIND_DECODE),
        ("readout after errors", bench.make_readout(num_qubits), readout_kind()),
    ]
    for name, beats, _ in cases:
        dut._log.info("sending %s frame of %d beats", name, len(beats))
        await bench.send_frame(beats)
    await bench.drain()
    kinds = bench.taken_kinds()
    expected = [kind for _, _, kind in cases]
    assert kinds == expected, f"kinds {kinds}, expected {expected}"
    bench.finish()


@cocotb.test()
async def test_readout_behind_round(dut):
    """A readout waits in the second buffer behind a decoding round; buffers carry no stale bits."""
    bench = Bench(dut, SEED + 13)
    await bench.start()
    bench.params_random = False
    x_checks, z_checks = min(MAX_GENS, 100), min(MAX_GENS, 40)
    large, small = MAX_QUBITS, max(1, MAX_QUBITS // 3 - 5)

    # Decode round, then a readout with the limit register changed inside it
    bench.set_geometry(x_checks, z_checks, large)
    dut.params.value = 0x1111
    await bench.cycles(2)
    await bench.send_frame(bench.make_frame(x_checks, z_checks))
    beats = bench.make_readout(large)
    dut.params.value = 0x2222
    await bench.send_frame(beats[:1])
    dut.params.value = 0x3333
    await bench.send_frame(beats[1:])
    await bench.cycles(3)
    assert len(bench.model.queue) == 2, "decode round and readout should both be buffered"
    assert bench.model.queue[1].params == 0x2222
    assert int(dut.round_kind.value) == KIND_DECODE
    await bench.drain()
    assert bench.taken_kinds() == [KIND_DECODE, readout_kind()]
    dut._log.info("readout held behind a decode round and latched its first-beat parameters")

    # A smaller readout, then a decode round, reuse buffers that held all n bits
    bench.params_random = True
    dut.ingest_hold.value = 1
    await bench.drain()
    bench.set_geometry(x_checks, z_checks, small)
    await bench.cycles(2)
    dut.ingest_hold.value = 0
    all_ones = [((1 << WORD_BITS) - 1, int(index == readout_beats(small) - 1), int(index == 0))
                for index in range(readout_beats(small))]
    await bench.send_frames([bench.make_readout(small), all_ones])
    await bench.send_frame(bench.make_frame(x_checks, z_checks))
    await bench.send_frame(bench.make_readout(small))
    await bench.drain()
    kinds = bench.taken_kinds()[2:]
    assert kinds == [readout_kind(), readout_kind(), KIND_DECODE, readout_kind()], f"kinds {kinds}"
    if HAS_READOUT:
        assert bench.model.taken[3].data_x == (1 << small) - 1, "pad bits of a readout were stored"
    bench.finish()


def soft_shapes():
    """Geometries around whole soft and syndrome beats, within the build's limits."""
    shapes = [(100, 70), (16, 64), (1, 1), (17, 15), (64, 130), (MAX_GENS, MAX_GENS), (MAX_GENS, 1)]
    return [(x, z) for x, z in shapes if x <= MAX_GENS and z <= MAX_GENS]


@soft_test
async def test_soft_frame_lengths(dut):
    """Soft frames of the right length, one beat short or long, hard length, and readouts while SOFT is set."""
    bench = Bench(dut, SEED + 20)
    await bench.start()
    bench.take_probability = 0.3
    bench.gap_probability = 0.1
    expected = []
    for x_checks, z_checks in soft_shapes():
        num_qubits = min(MAX_QUBITS, 300)
        dut.ingest_hold.value = 1
        await bench.drain()
        bench.set_geometry(x_checks, z_checks, num_qubits)
        bench.soft = 1
        await bench.cycles(2)
        dut.ingest_hold.value = 0
        length = soft_frame_beats(x_checks, z_checks)
        section = soft_beats(x_checks) + soft_beats(z_checks)
        dut._log.info("x %d z %d: soft frames of %d beats", x_checks, z_checks, length)

        # Name, beats, kind and the soft beats that reach the lanes
        cases = [
            ("soft", bench.make_soft(x_checks, z_checks), KIND_DECODE, section),
            ("short by one", bench.make_soft(x_checks, z_checks, delta=-1), KIND_FRAMING, section - 1),
            ("long by one", bench.make_soft(x_checks, z_checks, delta=1), KIND_FRAMING, section),
            ("long by five", bench.make_soft(x_checks, z_checks, delta=5), KIND_FRAMING, section),
            ("hard length", bench.make_frame(x_checks, z_checks), KIND_FRAMING, 0),
            ("readout", bench.make_readout(num_qubits), readout_kind(), 0),
            ("readout of soft length", bench.make_frame(x_checks, z_checks, readout=1, count=length), KIND_FRAMING,
             0),
            ("soft after errors", bench.make_soft(x_checks, z_checks), KIND_DECODE, section),
        ]
        for name, beats, kind, seen in cases:
            await bench.send_frame(beats)
            expected.append((name, kind, seen))
    await bench.drain()
    taken = bench.model.taken
    assert len(taken) == len(expected), f"{len(taken)} rounds taken, expected {len(expected)}"
    for frame, (name, kind, seen) in zip(taken, expected):
        assert frame.kind == kind, f"round {frame.number} ({name}) kind {frame.kind}, expected {kind}"
        assert frame.soft_seen == seen, f"round {frame.number} ({name}) presented {frame.soft_seen} soft beats, " \
            f"expected {seen}"
        if frame.readout:
            assert frame.raw_params >> SOFT_BIT & 1, f"readout {frame.number} was sent without SOFT"
    dut._log.info("soft beats per lane and buffer: %s", bench.model.soft_stats)
    bench.finish()


@soft_test
async def test_soft_beats_both_buffers(dut):
    """Back-to-back soft frames fill both buffers; every class beat reaches its lane with buffer, index and data."""
    bench = Bench(dut, SEED + 21)
    await bench.start()
    x_checks, z_checks = min(MAX_GENS, 100), min(MAX_GENS, 70)
    bench.set_geometry(x_checks, z_checks)
    bench.soft = 1
    await bench.cycles(2)

    # Two frames back to back with no take, then the rest taken at once
    await bench.send_frames([bench.make_soft(x_checks, z_checks) for _ in range(2)])
    await bench.cycles(3)
    assert len(bench.model.queue) == 2, "two soft rounds should wait in the buffers"
    for number in range(2):
        assert int(dut.round_params.value) >> SOFT_BIT & 1 == 1
        bench.take_probability = 1.0
        await bench.cycles(1)
        bench.take_probability = 0.0
        await bench.cycles(1)
    bench.take_probability = 1.0
    await bench.send_frames([bench.make_soft(x_checks, z_checks) for _ in range(6)])

    # Random takes and gaps
    bench.take_probability = 0.2
    bench.gap_probability = 0.3
    await bench.send_frames([bench.make_soft(x_checks, z_checks) for _ in range(6)])
    await bench.drain()
    section = soft_beats(x_checks) + soft_beats(z_checks)
    for frame in bench.model.taken:
        assert frame.kind == KIND_DECODE
        assert frame.soft_seen == section, f"round {frame.number}: {frame.soft_seen} soft beats of {section}"
    stats = bench.model.soft_stats
    dut._log.info("soft beats per lane and buffer: %s", stats)
    for key in [("x", 0), ("x", 1), ("z", 0), ("z", 1)]:
        assert stats.get(key, 0) > 0, f"no soft beat for lane {key[0]} in buffer {key[1]}"
    bench.finish()


@soft_test
async def test_soft_no_code_and_mode_changes(dut):
    """A soft frame with no code still presents its classes; SOFT changing mid-frame acts from the next frame."""
    bench = Bench(dut, SEED + 22)
    await bench.start()
    bench.take_probability = 0.5
    bench.params_random = False
    x_checks, z_checks = min(MAX_GENS, 90), min(MAX_GENS, 33)
    bench.set_geometry(x_checks, z_checks)
    soft_params = 1 << SOFT_BIT | 0x1234
    dut.params.value = soft_params
    dut.code_valid.value = 0
    await bench.cycles(2)
    await bench.send_frame(bench.make_soft(x_checks, z_checks))
    await bench.send_frame(bench.make_soft(x_checks, z_checks, delta=-2))
    dut.code_valid.value = 1

    # SOFT set after the first beat of a hard frame, cleared after that of a soft one
    beats = bench.make_frame(x_checks, z_checks)
    dut.params.value = 0x5678
    await bench.send_frame(beats[:1])
    dut.params.value = soft_params
    await bench.send_frame(beats[1:])
    beats = bench.make_soft(x_checks, z_checks)
    await bench.send_frame(beats[:1])
    dut.params.value = 0x9ABC
    await bench.send_frame(beats[1:])
    await bench.drain()
    kinds = bench.taken_kinds()
    assert kinds == [KIND_NO_CODE, KIND_NO_CODE, KIND_DECODE, KIND_DECODE], f"kinds {kinds}"
    section = soft_beats(x_checks) + soft_beats(z_checks)
    seen = [frame.soft_seen for frame in bench.model.taken]
    assert seen == [section, section - 2, 0, section], f"soft beats per frame {seen}"
    bench.finish()


@soft_test
async def test_soft_random_stream(dut):
    """Random soft, hard and readout frames with SOFT toggling, gaps, takes and holds."""
    bench = Bench(dut, SEED + 23)
    await bench.start()
    rng = bench.rng
    for phase in range(4):
        x_checks, z_checks = geometry_pair(rng)
        num_qubits = rng.randint(1, MAX_QUBITS)
        dut.ingest_hold.value = 1
        await bench.drain()
        bench.set_geometry(x_checks, z_checks, num_qubits)
        await bench.cycles(2)
        dut.ingest_hold.value = 0
        bench.gap_probability = rng.choice([0.0, 0.3])
        bench.take_probability = rng.choice([0.05, 0.5, 1.0])
        dut._log.info("phase %d: x %d z %d n %d", phase, x_checks, z_checks, num_qubits)
        for _ in range(20):
            bench.soft = int(rng.random() < 0.7)
            choice = rng.random()
            if choice < 0.6:
                beats = bench.make_soft(x_checks, z_checks) if bench.soft else bench.make_frame(x_checks, z_checks)
            elif choice < 0.8:
                beats = bench.make_soft(x_checks, z_checks, delta=rng.choice([-2, -1, 1, 3]))
            else:
                beats = bench.make_readout(num_qubits)
            await bench.send_frame(beats)
    await bench.drain()
    kinds = bench.taken_kinds()
    dut._log.info("kinds: %s", ", ".join(f"{KIND_NAMES[k]} {kinds.count(k)}" for k in KIND_NAMES))
    dut._log.info("soft beats per lane and buffer: %s", bench.model.soft_stats)
    assert len(kinds) == 80
    assert sum(1 for frame in bench.model.taken if frame.soft and frame.kind == KIND_DECODE) > 10
    bench.finish()


@hard_test
async def test_soft_bit_ignored_without_soft(dut):
    """Without soft reliabilities a set SOFT bit changes nothing: hard lengths decode, soft lengths are framing errors."""
    bench = Bench(dut, SEED + 24)
    await bench.start()
    bench.take_probability = 0.5
    bench.soft = 1
    x_checks, z_checks = min(MAX_GENS, 100), min(MAX_GENS, 70)
    bench.set_geometry(x_checks, z_checks)
    await bench.cycles(2)
    cases = [
        ("hard", bench.make_frame(x_checks, z_checks), KIND_DECODE),
        ("soft length", bench.make_soft(x_checks, z_checks), KIND_FRAMING),
        ("readout", bench.make_readout(min(MAX_QUBITS, 300)), readout_kind()),
        ("hard again", bench.make_frame(x_checks, z_checks), KIND_DECODE),
    ]
    for name, beats, _ in cases:
        dut._log.info("sending %s frame of %d beats with SOFT set", name, len(beats))
        await bench.send_frame(beats)
    await bench.drain()
    kinds = bench.taken_kinds()
    assert kinds == [kind for _, _, kind in cases], f"kinds {kinds}"
    assert all(frame.params >> SOFT_BIT & 1 for frame in bench.model.taken), "round params lost the SOFT bit"
    assert not bench.model.soft_stats, "soft beats presented without soft reliabilities"
    bench.finish()
