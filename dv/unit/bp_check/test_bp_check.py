# BP table commit check unit tests

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

import bp_rules as br

MAX_QUBITS = int(os.environ.get("BP_CHECK_MAX_QUBITS", "256"))
MAX_GENS = int(os.environ.get("BP_CHECK_MAX_GENS", "256"))
PROC_CHECKS = br.proc_checks(MAX_GENS)
TRIALS = int(os.environ.get("BP_CHECK_TRIALS", "20"))
ROWS = MAX_QUBITS // 128
CHUNKS = (MAX_QUBITS + 63) // 64
WALK_LIMIT = MAX_QUBITS + CHUNKS + br.MAX_BEATS + 16


class Tables:
    """One lane's placement and schedule storage."""

    def __init__(self, placement=None, words=None):
        self.placement = list(placement) if placement else [0] * MAX_QUBITS
        self.words = [list(row) for row in words] if words else [[0] * br.MAX_BEATS for _ in range(br.PROCS)]

    def beat_data(self, beat):
        value = 0
        for p in range(br.PROCS):
            value |= self.words[p][beat] << (64 * p)
        return value


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.tables = Tables()
        self.reads = 0
        self.errors = []

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.start.value = 0
        dut.num_qubits.value = 0
        dut.beats.value = 0
        dut.sched_rd_data.value = 0
        dut.place_rd_data.value = 0
        Clock(dut.clk, 2, unit="ns").start(start_high=False)
        cocotb.start_soon(self.storage())
        await self.cycles(4)
        dut.rst_n.value = 1
        await self.cycles(1)

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def storage(self):
        """Answer each read in the next cycle and drive junk in every other cycle."""
        dut = self.dut
        while True:
            await ReadOnly()
            place_en = int(dut.place_rd_en.value)
            slot = int(dut.place_rd_slot.value) if place_en else 0
            sched_en = int(dut.sched_rd_en.value)
            beat = int(dut.sched_rd_beat.value) if sched_en else 0
            await RisingEdge(dut.clk)
            if place_en:
                if slot >= MAX_QUBITS:
                    self.errors.append(f"placement read of slot {slot}")
                    slot = 0
                dut.place_rd_data.value = self.tables.placement[slot]
                self.reads += 1
            else:
                dut.place_rd_data.value = self.rng.getrandbits(16)
            if sched_en:
                dut.sched_rd_data.value = self.tables.beat_data(beat)
                self.reads += 1
            else:
                dut.sched_rd_data.value = self.rng.getrandbits(64 * br.PROCS)

    async def run(self, tables, n, beats):
        """Run one check and return (kind, detail, entry) or None."""
        dut = self.dut
        self.tables = tables
        dut.num_qubits.value = n
        dut.beats.value = beats
        dut.start.value = 1
        await RisingEdge(dut.clk)
        dut.start.value = 0
        cycles = 0
        while True:
            await ReadOnly()
            if dut.done.value == 1:
                break
            cycles += 1
            assert cycles < WALK_LIMIT, f"no done within {WALK_LIMIT} cycles"
            await RisingEdge(dut.clk)
        result = None
        if dut.violation_valid.value == 1:
            result = (int(dut.violation_kind.value), int(dut.violation_detail.value),
                      int(dut.violation_entry.value))
        assert dut.busy.value == 0, "busy with done"
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert dut.done.value == 0, "done longer than one cycle"
        assert dut.busy.value == 0, "busy after done"
        await RisingEdge(dut.clk)
        assert not self.errors, self.errors[0]
        return result, cycles

    async def expect(self, label, tables, n, beats, want=None):
        if want is None:
            want = br.check_tables(tables.placement, tables.words, n, beats, PROC_CHECKS)
        else:
            model = br.check_tables(tables.placement, tables.words, n, beats, PROC_CHECKS)
            assert model == want, f"{label}: reference gives {model}, case expects {want}"
        got, cycles = await self.run(tables, n, beats)
        assert got == want, f"{label}: checker gave {got}, want {want}"
        name = "no violation" if want is None else br.DETAIL_NAMES[want[:2]] + f" at entry {want[2]}"
        self.dut._log.info(f"{label}: {name} after {cycles} cycles")
        return cycles


def full_placement(n, seed=0):
    """Qubits 0..n-1 in shuffled slots."""
    rng = random.Random(seed)
    placement = [0] * MAX_QUBITS
    for qubit, slot in enumerate(rng.sample(range(MAX_QUBITS), n)):
        placement[slot] = br.placement_word(qubit)
    return placement


def word(ports=(), first=False, last=False, check=0):
    return br.schedule_word([(port, 0, offset) for port, offset in ports], check, first, last)


def simple_schedule(beats):
    """Every processor runs one-beat checks of one edge, distinct banks per beat."""
    words = [[0] * br.MAX_BEATS for _ in range(br.PROCS)]
    for p in range(br.PROCS):
        for beat in range(beats):
            words[p][beat] = word([(p % 4, (p + beat) % 32)], first=True, last=True)
    return words


@cocotb.test()
async def test_empty_schedule(dut):
    """With no beats the checker answers at once with no violation and reads nothing."""
    bench = Bench(dut, 11)
    await bench.start()
    broken = Tables([br.placement_word(0)] * MAX_QUBITS)
    broken.words[0][0] = word([(0, 1)])
    reads = bench.reads
    got, cycles = await bench.run(broken, MAX_QUBITS // 2, 0)
    assert got is None, f"violation {got} with no beats"
    assert cycles <= 3, f"{cycles} cycles with no beats"
    assert bench.reads == reads, "storage read with no beats"
    dut._log.info(f"no beats: done after {cycles} cycles without a read")


@cocotb.test()
async def test_good_tables(dut):
    """Random placements and schedules that break no rule pass, up to 256 beats."""
    bench = Bench(dut, 12)
    await bench.start()
    for trial, (n, beats) in enumerate([(MAX_QUBITS, 256), (1, 1), (MAX_QUBITS - 1, 2), (MAX_QUBITS // 3, 65),
                                        (MAX_QUBITS // 2, 200)]):
        placement, words = br.good_tables(bench.rng, n, MAX_QUBITS, beats, PROC_CHECKS)
        cycles = await bench.expect(f"good tables {trial} n {n} beats {beats}", Tables(placement, words), n, beats,
                                    want=None)
        assert cycles <= MAX_QUBITS + CHUNKS + beats + 12, f"walk took {cycles} cycles"

    # Checks at every limit: 8 edges over 4 beats and the build's checks on
    # one processor
    tables = Tables(full_placement(MAX_QUBITS))
    tables.words[0][0] = word([(0, 0), (1, 0)], first=True)
    tables.words[0][1] = word([])
    tables.words[0][2] = word([(2, 0), (3, 0)])
    tables.words[0][3] = word([(0, 1), (1, 1), (2, 1), (3, 1)], last=True)
    for beat in range(4, 4 + PROC_CHECKS):
        tables.words[1][beat] = word([(0, 5)], first=True, last=True)
    tables.words[2][256 - 1] = word([(3, 31)], first=True, last=True)
    await bench.expect("limits", tables, MAX_QUBITS, 256, want=None)


@cocotb.test()
async def test_placement_rules(dut):
    """Duplicate qubits report the later slot, and the lowest missing qubit is reported."""
    bench = Bench(dut, 13)
    await bench.start()
    n = MAX_QUBITS - 8
    schedule = simple_schedule(3)

    def placed(changes):
        placement = full_placement(n, seed=5)
        for slot, value in changes.items():
            placement[slot] = value
        return Tables(placement, schedule)

    base = full_placement(n, seed=5)
    slot_of = {value & 0x7FF: slot for slot, value in enumerate(base) if value}
    empty = [slot for slot, value in enumerate(base) if not value]

    # Same qubit in adjacent slots, where the map update is still in flight
    adjacent = Tables([0] * MAX_QUBITS, schedule)
    for qubit in range(n):
        adjacent.placement[qubit] = br.placement_word(qubit)
    adjacent.placement[n] = br.placement_word(n - 1)
    await bench.expect("adjacent duplicate", adjacent, n, 3, want=(br.PLACEMENT, br.DUPLICATE, n))
    adjacent.placement[n] = 0
    adjacent.placement[n + 1] = br.placement_word(n - 2)
    await bench.expect("duplicate two slots on", adjacent, n, 3, want=(br.PLACEMENT, br.DUPLICATE, n + 1))

    # Duplicates far apart, at the last slot and the earliest of two
    qubit = base[max(slot_of.values())] & 0x7FF
    far = placed({MAX_QUBITS - 1: br.placement_word(base[min(slot_of.values())] & 0x7FF)})
    if base[MAX_QUBITS - 1]:
        far.placement[empty[0]] = base[MAX_QUBITS - 1]
    want = br.check_tables(far.placement, far.words, n, 3, PROC_CHECKS)
    assert want[:2] == (br.PLACEMENT, br.DUPLICATE)
    await bench.expect("duplicate in the last slot", far, n, 3)
    two = placed({empty[0]: br.placement_word(qubit), empty[1]: br.placement_word(3)})
    await bench.expect("two duplicates", two, n, 3)

    # Missing qubits: 0, n-1, one in the last chunk, the lowest of several
    for label, missing in (("qubit 0", [0]), ("qubit n-1", [n - 1]), ("last chunk", [64 * (CHUNKS - 1) + 3]),
                           ("several", [n - 2, 70, 65])):
        tables = placed({slot_of[q]: 0 for q in missing if q < n})
        await bench.expect(f"missing {label}", tables, n, 3, want=(br.PLACEMENT, br.MISSING, min(missing)))

    # A slot without its valid bit holds no qubit
    tables = placed({slot_of[9]: slot_of[9] and 9})
    await bench.expect("slot without valid bit", tables, n, 3, want=(br.PLACEMENT, br.MISSING, 9))

    # A duplicate is reported before a missing qubit
    tables = placed({slot_of[2]: 0, empty[-1]: br.placement_word(7)})
    await bench.expect("duplicate before missing", tables, n, 3)
    got = br.check_tables(tables.placement, tables.words, n, 3, PROC_CHECKS)
    assert got[1] == br.DUPLICATE

    # Every qubit of a full-size geometry placed, and n = 1
    await bench.expect("n = MAX_QUBITS", Tables(full_placement(MAX_QUBITS, 3), schedule), MAX_QUBITS, 3, want=None)
    await bench.expect("n = 1", Tables(full_placement(1, 4), schedule), 1, 3, want=None)


@cocotb.test()
async def test_schedule_rules(dut):
    """Each schedule rule broken alone is reported with its detail and entry."""
    bench = Bench(dut, 14)
    await bench.start()
    n = MAX_QUBITS // 2
    placement = full_placement(n, seed=8)
    beats = 12

    def case(edits):
        tables = Tables(placement, simple_schedule(beats))
        for (p, beat), value in edits.items():
            tables.words[p][beat] = value
        return tables

    def entry(p, beat):
        return p * 256 + beat

    # Two processors name one bank: port 2 offset 9 at beat 5
    clash = {(p, 5): word([(p % 4, p // 4)], first=True, last=True) for p in range(br.PROCS)}
    clash[(3, 5)] = word([(2, 9)], first=True, last=True)
    clash[(17, 5)] = word([(2, 9)], first=True, last=True)
    cases = [
        ("bank conflict charged to the higher processor", clash, (br.BANK, entry(17, 5))),
        ("read outside a check", {(4, 6): word([(0, 4)])}, (br.OUTSIDE, entry(4, 6))),
        ("first while a check is open", {(6, 2): word([(2, 8)], first=True), (6, 3): word([(2, 9)], first=True)},
         (br.FIRST_OPEN, entry(6, 3))),
        ("last with no check", {(7, 4): word([], last=True)}, (br.LAST_CLOSED, entry(7, 4))),
        ("read four beats after the first", {(8, 1): word([(0, 8)], first=True), (8, 2): word([]),
                                             (8, 3): word([]), (8, 4): word([]),
                                             (8, 5): word([(1, 8)], last=True)}, (br.SPAN_FAR, entry(8, 5))),
        ("nine edges", {(9, 0): word([(0, 9), (1, 9), (2, 9), (3, 9)], first=True),
                        (9, 1): word([(0, 10), (1, 10), (2, 10), (3, 10)]),
                        (9, 2): word([(0, 11)], last=True)}, (br.EDGES, entry(9, 2))),
        ("check with no edge", {(10, 3): word([], first=True), (10, 4): word([]), (10, 5): word([], last=True)},
         (br.EMPTY, entry(10, 5))),
        ("check open at the end", {(11, beats - 2): word([(3, 11)], first=True), (11, beats - 1): word([])},
         (br.OPEN_END, entry(11, beats - 1))),
        ("first on the last beat", {(12, beats - 1): word([(0, 12)], first=True)}, (br.OPEN_END, entry(12, beats - 1))),
    ]
    for label, edits, (detail, where) in cases:
        await bench.expect(label, case(edits), n, beats, want=(br.SCHEDULE, detail, where))

    # One bank on different ports is two banks
    same_offset = {(p, 5): word([(p % 4, 9 if p < 4 else 20 + p // 4)], first=True, last=True)
                   for p in range(br.PROCS)}
    await bench.expect("same offset on four ports", case(same_offset), n, beats, want=None)

    # A read exactly three beats after the first is inside the span
    await bench.expect("read at the span", case({(8, 1): word([(0, 8)], first=True), (8, 2): word([]),
                                                 (8, 3): word([]), (8, 4): word([(1, 8)], last=True)}),
                       n, beats, want=None)

    # One check past the limit on one processor
    tables = Tables(placement, simple_schedule(0))
    for beat in range(PROC_CHECKS + 1):
        tables.words[13][beat] = word([(1, 13)], first=True, last=True)
    await bench.expect(f"{PROC_CHECKS + 1} checks", tables, n, PROC_CHECKS + 6,
                       want=(br.SCHEDULE, br.CHECKS, entry(13, PROC_CHECKS)))

    # Words past the beat count are never read
    tables = Tables(placement, simple_schedule(beats))
    tables.words[0][beats] = word([(0, 0)])
    await bench.expect("word past the schedule", tables, n, beats, want=None)


@cocotb.test()
async def test_check_limit(dut):
    """The build's checks per processor pass on every processor and one more is refused."""
    bench = Bench(dut, 18)
    await bench.start()
    n = MAX_QUBITS // 2
    placement = full_placement(n, seed=10)
    dut._log.info(f"MAX_GENS {MAX_GENS}: {PROC_CHECKS} checks per processor")

    def entry(p, beat):
        return p * 256 + beat

    # One-beat checks: every processor at the limit, then one more on one or two
    at_limit = Tables(placement, simple_schedule(PROC_CHECKS))
    await bench.expect("every processor at the limit", at_limit, n, PROC_CHECKS, want=None)
    over = Tables(placement, simple_schedule(PROC_CHECKS))
    over.words[31][PROC_CHECKS] = word([(3, 7)], first=True, last=True)
    await bench.expect("one more on the last processor", over, n, PROC_CHECKS + 1,
                       want=(br.SCHEDULE, br.CHECKS, entry(31, PROC_CHECKS)))
    over.words[4][PROC_CHECKS] = word([(0, 9)], first=True, last=True)
    await bench.expect("one more on two processors", over, n, PROC_CHECKS + 1,
                       want=(br.SCHEDULE, br.CHECKS, entry(4, PROC_CHECKS)))

    # A new walk counts from zero
    await bench.expect("at the limit after a refusal", at_limit, n, PROC_CHECKS, want=None)

    # Checks of three beats with an idle beat between them count once each
    beats = 4 * PROC_CHECKS + 2
    spread = Tables(placement)
    for index in range(PROC_CHECKS):
        beat = 4 * index
        spread.words[20][beat] = word([(0, 20)], first=True)
        spread.words[20][beat + 1] = word([(1, 20)])
        spread.words[20][beat + 2] = word([(2, 20)], last=True)
    await bench.expect("three-beat checks at the limit", spread, n, beats, want=None)
    spread.words[20][beats - 1] = word([], first=True, last=True)
    await bench.expect("an empty check past the limit", spread, n, beats,
                       want=(br.SCHEDULE, br.CHECKS, entry(20, beats - 1)))


@cocotb.test()
async def test_walk_order(dut):
    """The first violation in walk order is reported: beat, then processor, then detail."""
    bench = Bench(dut, 15)
    await bench.start()
    n = MAX_QUBITS // 4
    placement = full_placement(n, seed=9)
    beats = 10

    def case(edits):
        tables = Tables(placement, simple_schedule(beats))
        for (p, beat), value in edits.items():
            tables.words[p][beat] = value
        return tables

    await bench.expect("lower processor in one beat", case({(5, 4): word([(0, 1)]), (2, 4): word([], last=True)}),
                       n, beats, want=(br.SCHEDULE, br.LAST_CLOSED, 2 * 256 + 4))
    await bench.expect("earlier beat first", case({(0, 4): word([(0, 1)]), (31, 3): word([], last=True)}),
                       n, beats, want=(br.SCHEDULE, br.LAST_CLOSED, 31 * 256 + 3))
    await bench.expect("lowest detail of one word", case({(6, 2): word([(1, 4)], last=True)}),
                       n, beats, want=(br.SCHEDULE, br.OUTSIDE, 6 * 256 + 2))
    clash = case({})
    assert clash.words[7][7] == word([(3, 14)], first=True, last=True)
    clash.words[20][7] = word([(3, 14)])
    await bench.expect("bank conflict before outside read", clash, n, beats,
                       want=(br.SCHEDULE, br.BANK, 20 * 256 + 7))
    await bench.expect("placement before schedule", Tables([0] * MAX_QUBITS, case({(0, 0): word([(0, 0)])}).words),
                       n, beats, want=(br.PLACEMENT, br.MISSING, 0))


@cocotb.test()
async def test_random_faults(dut):
    """Random good tables with random faults match the reference rules."""
    bench = Bench(dut, 16)
    await bench.start()
    seen = {}
    for trial in range(TRIALS):
        n = bench.rng.randint(1, MAX_QUBITS)
        beats = bench.rng.choice((1, 2, 5, 17, 64, bench.rng.randint(1, 256)))
        placement, words = br.good_tables(bench.rng, n, MAX_QUBITS, beats, PROC_CHECKS,
                                          fill=bench.rng.choice((0.3, 0.7, 1.0)))
        tables = Tables(placement, words)
        for _ in range(bench.rng.randint(0, 3)):
            fault = bench.rng.random()
            if fault < 0.15:
                slot = bench.rng.randrange(MAX_QUBITS)
                tables.placement[slot] = br.placement_word(bench.rng.randrange(n)) if bench.rng.random() < 0.7 else 0
            else:
                p = bench.rng.randrange(br.PROCS)
                beat = bench.rng.randrange(beats)
                bit = bench.rng.choice((11, 23, 35, 47, 60, 61, bench.rng.randrange(64)))
                tables.words[p][beat] ^= 1 << bit
                if bench.rng.random() < 0.3:
                    other = bench.rng.randrange(br.PROCS)
                    port = bench.rng.randrange(4)
                    field = (tables.words[p][beat] >> (12 * port)) & 0xFFF | 0x800
                    tables.words[other][beat] |= field << (12 * port)
        want = br.check_tables(tables.placement, tables.words, n, beats, PROC_CHECKS)
        got, _ = await bench.run(tables, n, beats)
        assert got == want, f"trial {trial} n {n} beats {beats}: checker {got}, reference {want}"
        key = "none" if want is None else br.DETAIL_NAMES[want[:2]]
        seen[key] = seen.get(key, 0) + 1
    dut._log.info(f"{TRIALS} random trials: {seen}")


@cocotb.test()
async def test_reset_and_restart(dut):
    """Reset in mid-walk gives no done, and the next start runs a whole walk."""
    bench = Bench(dut, 17)
    await bench.start()
    n = MAX_QUBITS // 2
    beats = min(40, PROC_CHECKS)
    fault_beat = beats * 3 // 4
    tables = Tables(full_placement(n, 2), simple_schedule(beats))
    tables.words[9][fault_beat] = word([(0, 0)])
    dut.num_qubits.value = n
    dut.beats.value = beats
    bench.tables = tables
    dut.start.value = 1
    await RisingEdge(dut.clk)
    dut.start.value = 0
    await bench.cycles(MAX_QUBITS // 2)
    dut.rst_n.value = 0
    await bench.cycles(2)
    await ReadOnly()
    assert dut.busy.value == 0 and dut.done.value == 0, "busy or done in reset"
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    for _ in range(MAX_QUBITS + 300):
        await ReadOnly()
        assert dut.done.value == 0 and dut.busy.value == 0, "walk went on after reset"
        assert dut.place_rd_en.value == 0 and dut.sched_rd_en.value == 0, "read after reset"
        await RisingEdge(dut.clk)
    await bench.expect("walk after reset", tables, n, beats, want=(br.SCHEDULE, br.OUTSIDE, 9 * 256 + fault_beat))

    # A new start in mid-walk begins the walk again
    dut.num_qubits.value = n
    dut.beats.value = beats
    dut.start.value = 1
    await RisingEdge(dut.clk)
    dut.start.value = 0
    await bench.cycles(MAX_QUBITS + 10)
    good = Tables(full_placement(n, 2), simple_schedule(beats))
    await bench.expect("restart in mid-walk", good, n, beats, want=None)
