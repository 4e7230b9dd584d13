# Readout decoder unit tests
#
# The bench drives bol_readout with the qubit-to-check banks of two lanes'
# code tables, plays the two lanes' part (idle, frame, frame toggles under the
# room output) and checks every result against the small model below, which
# works on plain integers and sets.

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

MAX_QUBITS = int(os.environ.get("READOUT_MAX_QUBITS", "128"))
MAX_GENS = int(os.environ.get("READOUT_MAX_GENS", "64"))
MAX_LOGICALS = int(os.environ.get("READOUT_MAX_LOGICALS", "256"))
SEED = int(os.environ.get("READOUT_SEED", "20261220"))

QUBIT_W = 11
CHECK_W = 10
COUNT_W = 4
QUBIT_CHECKS = 8
WEIGHT = 8
BANKS = 8
WORD_W = 64
WORDS = MAX_LOGICALS // WORD_W
PARAMS_W = 75
CYCLES_MAX = (1 << 16) - 1
SUB_LOGICAL = 2
LANES = ("x", "z")

# Register stages of the lane border, towards the lane and back
BORDER_IN = 2
BORDER_OUT = 2

# Pipeline of the walk beyond its ceil(n/8) rows, from the take to the lane
# start, as the specification states it
P_WALK = 5 + BORDER_IN + BORDER_OUT

# Bounded waits: no single wait of the bench may pass this many cycles
WATCHDOG = 20000


def ceil_div(value, step):
    return -(-value // step)


# Reference model


class Code:
    """Qubit-to-check lists and logical masks of both lanes."""

    def __init__(self, rng, n, m, k, duplicates=False):
        self.n = n
        self.m = m
        self.k = k
        self.q2c = []
        self.masks = []
        for _ in LANES:
            lists = []
            for _ in range(n):
                count = rng.choice([0, 1, 2, 3, 4, 8, rng.randrange(QUBIT_CHECKS + 1)])
                checks = [rng.randrange(m) for _ in range(count)]
                if duplicates and count > 1 and rng.random() < 0.2:
                    checks[-1] = checks[0]
                lists.append(checks)
            self.q2c.append(lists)
            self.masks.append([rng.getrandbits(k) if k and rng.random() < 0.9 else 0 for _ in range(n)])

    def residual(self, lane, d, frame_syndrome):
        syndrome = frame_syndrome
        for qubit in range(self.n):
            if d >> qubit & 1:
                for check in self.q2c[lane][qubit]:
                    syndrome ^= 1 << check
        return syndrome

    def parity(self, lane, d):
        value = 0
        for qubit in range(self.n):
            if d >> qubit & 1:
                value ^= self.masks[lane][qubit]
        return value

    def toggled(self, lane, qubits):
        value = 0
        for qubit in qubits:
            value ^= self.masks[lane][qubit]
        return value


def parity_words(value, k):
    return [(value >> (WORD_W * word)) & ((1 << WORD_W) - 1) for word in range(ceil_div(k, WORD_W))]


# Bench


class Bench:
    def __init__(self, dut, seed_offset=0):
        self.dut = dut
        self.rng = random.Random(SEED + seed_offset)
        self.cycle = 0
        self.room_low = 0
        self.log = dut._log

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        cocotb.start_soon(self.count_cycles())
        self.defaults()
        dut.rst_n.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    def defaults(self):
        dut = self.dut
        for name in ("take", "x_tog_valid", "z_tog_valid", "x_ext_wr_valid", "z_ext_wr_valid", "tbl_wr_valid",
                     "tbl_clear", "x_q2c_rd_en", "z_q2c_rd_en", "ro_ready"):
            getattr(dut, name).value = 0
        for name in ("num_qubits", "num_logicals", "round_number", "round_params", "round_elapsed",
                     "round_data_x", "round_data_z", "x_frame_bits", "z_frame_bits", "x_frame_syndrome_bits",
                     "z_frame_syndrome_bits", "x_tog_qubits", "z_tog_qubits", "x_tog_qubit_mask",
                     "z_tog_qubit_mask", "ext_wr_sub", "ext_wr_index", "ext_wr_data", "tbl_wr_index",
                     "tbl_wr_data", "q2c_rd_index"):
            getattr(dut, name).value = 0
        dut.x_idle.value = 1
        dut.z_idle.value = 1

    async def count_cycles(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    def value(self, name):
        handle = getattr(self.dut, name).value
        assert handle.is_resolvable, f"{name} is not a known value: {handle}"
        return int(handle)

    async def wait_until(self, condition, what, limit=WATCHDOG):
        """Wait for a condition sampled mid-cycle, failing after limit cycles."""
        for _ in range(limit):
            await FallingEdge(self.dut.clk)
            if condition():
                return self.cycle
        raise AssertionError(f"watchdog: {what} not seen within {limit} cycles")

    # Table writes

    async def clear_tables(self):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.tbl_clear.value = 1
        await RisingEdge(dut.clk)
        dut.tbl_clear.value = 0
        await self.wait_until(lambda: not self.value("clear_busy"), "end of the table clear",
                              limit=max(MAX_QUBITS, MAX_GENS) + 16)

    async def write_stream(self, writes):
        """Apply one write per cycle; each write is a dict of signal values."""
        dut = self.dut
        for write in writes:
            await RisingEdge(dut.clk)
            for name in ("tbl_wr_valid", "x_ext_wr_valid", "z_ext_wr_valid"):
                getattr(dut, name).value = 0
            for name, value in write.items():
                getattr(dut, name).value = value
        await RisingEdge(dut.clk)
        for name in ("tbl_wr_valid", "x_ext_wr_valid", "z_ext_wr_valid"):
            getattr(dut, name).value = 0

    @staticmethod
    def q2c_entry(checks):
        entry = len(checks)
        for slot, check in enumerate(checks):
            entry |= check << (COUNT_W + CHECK_W * slot)
        return entry

    async def load(self, code, decoys=True):
        """Clear the tables, then write both lanes' lists and masks."""
        self.log.info(f"loading n={code.n} m={code.m} k={code.k}")
        await self.clear_tables()
        writes = []
        for lane in range(2):
            for qubit in range(code.n):
                checks = code.q2c[lane][qubit]
                if checks or self.rng.random() < 0.5:
                    writes.append({"tbl_wr_valid": 1 << lane, "tbl_wr_index": qubit,
                                   "tbl_wr_data": self.q2c_entry(checks)})
        for lane in range(2):
            valid = f"{LANES[lane]}_ext_wr_valid"
            for qubit in range(code.n):
                for word in range(ceil_div(code.k, WORD_W)):
                    value = (code.masks[lane][qubit] >> (WORD_W * word)) & ((1 << WORD_W) - 1)
                    if value or self.rng.random() < 0.3:
                        writes.append({valid: 1, "ext_wr_sub": SUB_LOGICAL,
                                       "ext_wr_index": qubit * 4 + word, "ext_wr_data": value})
                    # Placement and schedule words share the bus and must not land
                    if decoys and self.rng.random() < 0.1:
                        writes.append({valid: 1, "ext_wr_sub": self.rng.choice([0, 1, 3]),
                                       "ext_wr_index": qubit * 4 + word, "ext_wr_data": self.rng.getrandbits(64)})
        self.rng.shuffle(writes)
        await self.write_stream(writes)
        self.dut.num_qubits.value = code.n
        self.dut.num_logicals.value = code.k

    # Lanes

    def toggle_events(self, code, lane, seeds, commits, one_bank=False, mixed=False):
        """Seeded qubits first, then commits of up to eight qubits, or both mixed."""
        events = [("seed", [self.rng.randrange(code.n)]) for _ in range(seeds)]
        for _ in range(commits):
            size = self.rng.randint(1, WEIGHT)
            if one_bank:
                bank = self.rng.randrange(BANKS)
                pool = [q for q in range(bank, code.n, BANKS)]
                qubits = [self.rng.choice(pool) for _ in range(size)]
            else:
                qubits = [self.rng.randrange(code.n) for _ in range(size)]
            events.append(("commit", qubits))
        if mixed:
            self.rng.shuffle(events)
        return events

    def pack_toggle(self, qubits):
        """Spread the qubits over random support slots and fill the rest with noise."""
        slots = self.rng.sample(range(WEIGHT), len(qubits))
        packed = 0
        mask = 0
        for slot in range(WEIGHT):
            packed |= self.rng.randrange(1 << QUBIT_W) << (QUBIT_W * slot)
        for slot, qubit in zip(slots, qubits):
            packed &= ~(((1 << QUBIT_W) - 1) << (QUBIT_W * slot))
            packed |= qubit << (QUBIT_W * slot)
            mask |= 1 << slot
        return packed, mask

    async def play_lane(self, lane, events, activity, finish_delay, commit_gap=10):
        """Issue the frame toggles of one lane the way the seed and commit do.

        A seeded qubit that opens a correction beat needs room, and up to three
        more follow into the open beat without a room check. The lane sees
        room BORDER_IN cycles after the decoder shows it. Each toggle reaches
        the port BORDER_OUT cycles after it leaves the lane, which is two
        cycles after a seed's take and three after a commit's room check, and
        commits come commit_gap cycles apart (ten or more in a lane, closer
        here to load the queue).
        """
        dut = self.dut
        name = LANES[lane]
        # Room was shown all through the idle time before the decode
        room_history = [1] * BORDER_IN
        pending = []
        index = 0
        beat_left = 0
        next_commit = 0
        qubits_toggled = []
        while index < len(events) or pending:
            await FallingEdge(dut.clk)
            now = self.cycle
            room_shown = self.value(f"{name}_room")
            self.room_low += not room_shown
            room_history.append(room_shown)
            room = room_history.pop(0)
            if index < len(events) and self.rng.random() < activity:
                kind, qubits = events[index]
                if kind == "seed" and (beat_left or room):
                    beat_left = (beat_left or 4) - 1
                    pending.append([now + 2 + BORDER_OUT, qubits])
                    index += 1
                elif kind == "commit" and room and now >= next_commit:
                    beat_left = 0
                    pending.append([now + 3 + BORDER_OUT, qubits])
                    next_commit = now + commit_gap
                    index += 1
            await RisingEdge(dut.clk)
            due = [entry for entry in pending if entry[0] <= now + 1]
            if due:
                entry = due[0]
                pending.remove(entry)
                for later in pending:
                    if later[0] <= now + 1:
                        later[0] = now + 2
                packed, mask = self.pack_toggle(entry[1])
                getattr(dut, f"{name}_tog_valid").value = 1
                getattr(dut, f"{name}_tog_qubits").value = packed
                getattr(dut, f"{name}_tog_qubit_mask").value = mask
                qubits_toggled += entry[1]
            else:
                getattr(dut, f"{name}_tog_valid").value = 0
                getattr(dut, f"{name}_tog_qubit_mask").value = 0
        await RisingEdge(dut.clk)
        getattr(dut, f"{name}_tog_valid").value = 0
        for _ in range(finish_delay):
            await RisingEdge(dut.clk)
        getattr(dut, f"{name}_idle").value = 1
        return qubits_toggled

    async def collect_beats(self, ready_chance, beats, stop):
        """Drive ro_ready at random and record every parity beat taken."""
        dut = self.dut
        while not stop:
            await RisingEdge(dut.clk)
            dut.ro_ready.value = int(self.rng.random() < ready_chance)
            await FallingEdge(dut.clk)
            if self.value("ro_valid") and int(dut.ro_ready.value):
                beats.append((self.value("ro_lane"), self.value("ro_data")))
        await RisingEdge(dut.clk)
        dut.ro_ready.value = 0

    # One readout

    async def readout(self, code, seeds=(0, 0), commits=(0, 0), one_bank=False, activity=0.7,
                      ready_chance=0.6, elapsed=None, finish=(None, None), release_reset=False,
                      mixed=False, commit_gap=10):
        """Run one readout; with release_reset the take comes in the first cycle out of reset."""
        dut = self.dut
        rng = self.rng
        if not release_reset:
            await self.wait_until(lambda: self.value("idle"), "readout idle before a take")
            assert self.value("x_room") and self.value("z_room"), "no toggle room while idle"

        # Data, frame and frame syndrome of each lane
        data = [rng.getrandbits(MAX_QUBITS) for _ in LANES]
        frame = [rng.getrandbits(code.n) for _ in LANES]
        frame_syndrome = [rng.getrandbits(code.m) for _ in LANES]
        number = rng.getrandbits(16)
        params = rng.getrandbits(PARAMS_W)
        elapsed = rng.randrange(64) if elapsed is None else elapsed

        # The frame crosses the lane border, so in the take cycle it may
        # still show an older value, and only the next cycle's is final
        await RisingEdge(dut.clk)
        for lane, name in enumerate(LANES):
            getattr(dut, f"round_data_{name}").value = data[lane]
            getattr(dut, f"{name}_frame_bits").value = rng.getrandbits(MAX_QUBITS)
            getattr(dut, f"{name}_frame_syndrome_bits").value = rng.getrandbits(MAX_GENS)
        dut.round_number.value = number
        dut.round_params.value = params
        dut.round_elapsed.value = elapsed
        dut.take.value = 1
        if release_reset:
            dut.rst_n.value = 1
        await FallingEdge(dut.clk)
        take_cycle = self.cycle
        await RisingEdge(dut.clk)
        dut.take.value = 0

        # Data and round fields are captured at the take and the frame in
        # the next cycle, so later values must not matter
        for lane, name in enumerate(LANES):
            getattr(dut, f"round_data_{name}").value = rng.getrandbits(MAX_QUBITS)
            getattr(dut, f"{name}_frame_bits").value = frame[lane]
            getattr(dut, f"{name}_frame_syndrome_bits").value = frame_syndrome[lane]
        dut.round_number.value = rng.getrandbits(16)
        dut.round_params.value = rng.getrandbits(PARAMS_W)
        dut.round_elapsed.value = rng.getrandbits(16)
        await RisingEdge(dut.clk)
        for name in LANES:
            getattr(dut, f"{name}_frame_bits").value = rng.getrandbits(MAX_QUBITS)
            getattr(dut, f"{name}_frame_syndrome_bits").value = rng.getrandbits(MAX_GENS)

        # Walk, then the lane start with the residual syndromes
        rows = ceil_div(code.n, BANKS)
        start_cycle = await self.wait_until(lambda: self.value("lane_start"), "lane start after the walk",
                                            limit=rows + 64)
        assert start_cycle - take_cycle == rows + P_WALK, \
            f"lane start {start_cycle - take_cycle} cycles after the take, expected {rows} rows + {P_WALK}"
        d = [(data[lane] ^ frame[lane]) for lane in range(2)]
        for lane, name in enumerate(LANES):
            want = code.residual(lane, d[lane], frame_syndrome[lane])
            got = self.value(f"{name}_round_syndrome")
            assert got == want, f"{name} residual {got:#x}, model {want:#x}"
        assert self.value("lane_round_number") == number, "round number not passed on"
        assert self.value("lane_round_params") == params, "round parameters not passed on"
        want_elapsed = min(CYCLES_MAX, elapsed + rows + P_WALK)
        got_elapsed = self.value("lane_round_elapsed")
        assert got_elapsed == want_elapsed, f"elapsed {got_elapsed}, expected {want_elapsed}"

        # The lanes leave idle in the cycle after the start, as a lane does
        await RisingEdge(dut.clk)
        dut.x_idle.value = 0
        dut.z_idle.value = 0

        # Decode: each lane's frame toggles, then its status and idle
        events = [self.toggle_events(code, lane, seeds[lane], commits[lane], one_bank, mixed) for lane in range(2)]
        delays = [finish[lane] if finish[lane] is not None else rng.randrange(12) for lane in range(2)]
        beats = []
        stop = []
        collector = cocotb.start_soon(self.collect_beats(ready_chance, beats, stop))
        players = [cocotb.start_soon(self.play_lane(lane, events[lane], activity, delays[lane], commit_gap))
                   for lane in range(2)]
        toggled = [await player for player in players]

        # Parity beats, then the frame clear and idle
        clear_cycle = await self.wait_until(lambda: self.value("frame_clear"), "frame clear after the beats")
        assert self.value("ev_readout_done"), "readout done event missing with the frame clear"
        stop.append(True)
        await collector
        await FallingEdge(dut.clk)
        assert self.value("idle"), "not idle after the frame clear"

        expected = []
        for lane in range(2):
            value = code.parity(lane, d[lane]) ^ code.toggled(lane, toggled[lane])
            expected += [(lane, word) for word in parity_words(value, code.k)]
        assert beats == expected, f"parity beats {[(lane, hex(word)) for lane, word in beats]}, " \
            f"model {[(lane, hex(word)) for lane, word in expected]}"
        self.log.info(f"readout n={code.n} k={code.k}: lane start {start_cycle - take_cycle} cycles after "
                      f"the take, {len(beats)} parity beats, frame clear at +{clear_cycle - take_cycle}, "
                      f"toggled {len(toggled[0])} and {len(toggled[1])} qubits")
        return beats


def odd_size(rng, limit):
    """A qubit count that is not a multiple of eight."""
    while True:
        n = rng.randrange(max(1, limit // 2), limit)
        if n % BANKS:
            return n


def operator_counts():
    return sorted({k for k in (1, 63, 64, 65, MAX_LOGICALS) if k <= MAX_LOGICALS})


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_walk_and_parity(dut):
    """Random codes of odd size at every operator count, with seeds and commits, against the model."""
    bench = Bench(dut, 1)
    await bench.start()
    for k in operator_counts():
        n = odd_size(bench.rng, MAX_QUBITS)
        code = Code(bench.rng, n, bench.rng.randint(1, MAX_GENS), k, duplicates=True)
        await bench.load(code)
        for trial in range(2):
            seeds = (bench.rng.randrange(12), bench.rng.randrange(12))
            commits = (bench.rng.randrange(4), bench.rng.randrange(4))
            await bench.readout(code, seeds=seeds, commits=commits)
    bench.log.info("every operator count matched the model")


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_full_geometry(dut):
    """Every qubit and check of the build, the largest operator count, and a saturating elapsed count."""
    bench = Bench(dut, 2)
    await bench.start()
    code = Code(bench.rng, MAX_QUBITS, MAX_GENS, MAX_LOGICALS)
    await bench.load(code, decoys=False)
    await bench.readout(code, seeds=(6, 3), commits=(3, 5))
    await bench.readout(code, elapsed=CYCLES_MAX - 5)
    bench.log.info("full geometry matched the model")


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_toggle_bursts(dut):
    """Seeds on every cycle and commits in one bank, closer than a lane makes them, keep to the room output."""
    bench = Bench(dut, 3)
    await bench.start()
    code = Code(bench.rng, odd_size(bench.rng, MAX_QUBITS), MAX_GENS, min(MAX_LOGICALS, 65))
    await bench.load(code)
    await bench.readout(code, seeds=(40, 40), activity=1.0)
    await bench.readout(code, commits=(8, 8), one_bank=True, activity=1.0, ready_chance=0.2)
    await bench.readout(code, seeds=(30, 5), commits=(2, 10), one_bank=True, activity=1.0)
    for _ in range(3):
        await bench.readout(code, seeds=(40, 40), commits=(12, 12), one_bank=True, activity=1.0, mixed=True,
                            commit_gap=1)
    assert bench.room_low > 0, "the bursts never filled a toggle queue, so the room output went untested"
    bench.log.info(f"toggle bursts matched the model, room low in {bench.room_low} lane cycles")


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_small_codes(dut):
    """One-row walks, no operators, lanes that end far apart, and a stalled output."""
    bench = Bench(dut, 4)
    await bench.start()
    for n, k in ((1, 1), (7, 0), (9, 64), (BANKS, min(MAX_LOGICALS, 63))):
        code = Code(bench.rng, n, min(MAX_GENS, 5), k)
        await bench.load(code)
        beats = await bench.readout(code, seeds=(2, 0), commits=(0, 1), finish=(0, 40), ready_chance=0.1)
        assert len(beats) == 2 * ceil_div(k, WORD_W), f"{len(beats)} parity beats for k={k}"
    bench.log.info("small codes matched the model")


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_toggles_outside_readout(dut):
    """Frame toggles of ordinary rounds and while walking do not reach the parity."""
    bench = Bench(dut, 5)
    await bench.start()
    code = Code(bench.rng, odd_size(bench.rng, MAX_QUBITS), MAX_GENS, min(MAX_LOGICALS, 64))
    await bench.load(code)

    # An ordinary round: the lanes are busy and toggle while the decoder is idle
    dut.x_idle.value = 0
    dut.z_idle.value = 0
    for _ in range(30):
        await RisingEdge(dut.clk)
        for name in LANES:
            packed, mask = bench.pack_toggle([bench.rng.randrange(code.n)])
            getattr(dut, f"{name}_tog_valid").value = 1
            getattr(dut, f"{name}_tog_qubits").value = packed
            getattr(dut, f"{name}_tog_qubit_mask").value = mask
    await RisingEdge(dut.clk)
    for name in LANES:
        getattr(dut, f"{name}_tog_valid").value = 0
        getattr(dut, f"{name}_idle").value = 1
    await RisingEdge(dut.clk)
    assert bench.value("idle"), "decoder left idle during an ordinary round"
    await bench.readout(code, seeds=(3, 3))
    bench.log.info("toggles outside the readout decode were ignored")


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_reset_mid_walk(dut):
    """A reset during the walk or the decode drops the readout, and the next one right after reset works."""
    bench = Bench(dut, 6)
    await bench.start()
    code = Code(bench.rng, max(BANKS + 1, odd_size(bench.rng, MAX_QUBITS)), MAX_GENS, min(MAX_LOGICALS, 65))
    await bench.load(code)
    rows = ceil_div(code.n, BANKS)
    for when in (1, rows // 2 + 1, rows, rows + P_WALK + 3):
        await bench.wait_until(lambda: bench.value("idle"), "idle before the take")
        await RisingEdge(dut.clk)
        dut.round_data_x.value = bench.rng.getrandbits(MAX_QUBITS)
        dut.round_data_z.value = bench.rng.getrandbits(MAX_QUBITS)
        dut.take.value = 1
        await RisingEdge(dut.clk)
        dut.take.value = 0
        started = False
        for _ in range(when):
            await FallingEdge(dut.clk)
            start_now = bool(bench.value("lane_start"))
            await RisingEdge(dut.clk)
            if start_now:
                started = True
                dut.x_idle.value = 0
                dut.z_idle.value = 0
        if started:
            packed, mask = bench.pack_toggle([0, 1, 2])
            dut.x_tog_valid.value = 1
            dut.x_tog_qubits.value = packed
            dut.x_tog_qubit_mask.value = mask
        dut.rst_n.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
            dut.x_tog_valid.value = 0
            dut.x_idle.value = 1
            dut.z_idle.value = 1
            await FallingEdge(dut.clk)
            for name in ("lane_start", "ro_valid", "frame_clear", "ev_readout_done"):
                assert not bench.value(name), f"{name} high during reset"
            assert bench.value("idle"), f"not idle in reset {when} cycles into the readout"
            assert bench.value("x_room") and bench.value("z_room"), "no room in reset"
        bench.log.info(f"reset {when} cycles after the take (lanes started: {started}) left the decoder idle")

        # A take in the first cycle after reset
        await RisingEdge(dut.clk)
        await bench.readout(code, seeds=(2, 2), commits=(1, 1), release_reset=True)
    bench.log.info("readouts after each reset matched the model")


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_table_clear_and_seed_port(dut):
    """The seed port reads each bank; after a load clear the walk finds no checks and no masks."""
    bench = Bench(dut, 7)
    await bench.start()
    code = Code(bench.rng, odd_size(bench.rng, MAX_QUBITS), MAX_GENS, min(MAX_LOGICALS, 64))
    await bench.load(code)

    # Seed reads in random bank order, one lane at a time, each checked in
    # the next cycle while the index already names another qubit
    for lane, name in enumerate(LANES):
        previous = None
        for _ in range(80):
            await RisingEdge(dut.clk)
            qubit = bench.rng.randrange(code.n)
            read = bench.rng.random() < 0.7
            getattr(dut, f"{name}_q2c_rd_en").value = int(read)
            dut.q2c_rd_index.value = qubit
            await FallingEdge(dut.clk)
            if previous is not None:
                got = bench.value(f"{name}_q2c_rd_data")
                want = Bench.q2c_entry(code.q2c[lane][previous])
                assert got == want, f"{name} seed read of qubit {previous}: {got:#x}, expected {want:#x}"
            previous = qubit if read else previous
        await RisingEdge(dut.clk)
        getattr(dut, f"{name}_q2c_rd_en").value = 0
    bench.log.info("seed port reads matched the lists")

    # Clear, keep the geometry, and read out: no checks and zero parity
    await bench.clear_tables()
    empty = Code(bench.rng, code.n, code.m, code.k)
    empty.q2c = [[[] for _ in range(code.n)] for _ in LANES]
    empty.masks = [[0] * code.n for _ in LANES]
    beats = await bench.readout(empty, seeds=(3, 2))
    assert all(word == 0 for _, word in beats), "parity left over from before the clear"
    bench.log.info("load clear emptied the lists and masks")
