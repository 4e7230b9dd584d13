"""Smoke tests of the BP pre-decoder: a hand-computed check, a small code, faults and stops."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

BANKS = 128
PORTS = 4
PORT_BANKS = 32
PROCS = 32
DELAY = 8
SPAN = 3
OVERHEAD = 3
SUB_PLACEMENT = 0
SUB_SCHEDULE = 1

# Cycles a table clear may take before the test fails
CLEAR_LIMIT = 20000


def sat(value):
    return max(-127, min(127, value))


def scaled(value, scale):
    return min(31, (scale * min(value, 127)) >> 4)


class Schedule:
    """Checks placed on processors and beats, with the contract's word format."""

    def __init__(self):
        self.words = {}
        self.checks = []  # (processor, first beat, check index, [(beat, port, slot)])
        self.length = 0

    def add(self, proc, first, check, reads):
        """reads: list of (beat offset, slot); the port follows from the slot's bank."""
        edges = []
        for offset, slot in reads:
            bank = slot % BANKS
            port = bank // PORT_BANKS
            edges.append((first + offset, port, slot))
        edges.sort()
        last = max(beat for beat, _, _ in edges)
        for beat in range(first, last + 1):
            word = self.words.get((proc, beat), 0)
            if beat == first:
                word |= (1 << 60) | (check << 48)
            if beat == last:
                word |= 1 << 61
            self.words[(proc, beat)] = word
        for beat, port, slot in edges:
            bank = slot % BANKS
            row = slot // BANKS
            field = (1 << 11) | (row << 5) | (bank % PORT_BANKS)
            assert (self.words[(proc, beat)] >> (12 * port)) & (1 << 11) == 0, "port used twice"
            self.words[(proc, beat)] |= field << (12 * port)
        self.checks.append((proc, first, check, edges))
        self.length = max(self.length, last + 1)


def model_run(schedule, live, iterations, scale, prior, slots, placement):
    """Beat-level reference of the contract: posteriors, iterations run, fault, seed list."""
    posterior = [prior] * slots
    state = {}
    run = 0
    order = sorted(schedule.checks, key=lambda item: (item[1], item[0]))
    for _ in range(iterations):
        pending = {}
        captured = {}
        writes = []
        satisfied = True
        changed = False
        fault = False
        for beat in range(schedule.length + DELAY + 1):
            for landing, slot, value in [w for w in writes if w[0] < beat]:
                posterior[slot] = value
                pending.pop(slot, None)
            writes = [w for w in writes if w[0] >= beat]
            for proc, first, check, edges in order:
                for e, (read_beat, _, slot) in enumerate(edges):
                    if read_beat != beat:
                        continue
                    if slot in pending:
                        fault = True
                    pending[slot] = read_beat
                    captured[(proc, first, e)] = posterior[slot]
                if edges[-1][0] != beat:
                    continue
                old = state.get((proc, first), (0, 0, 0, 0, [0] * 8))
                m1, m2, idx, par, sgn = old
                values = []
                for e in range(len(edges)):
                    read_value = captured[(proc, first, e)]
                    mag = m2 if e == idx else m1
                    message = -mag if (par ^ sgn[e]) else mag
                    values.append((sat(read_value - message), read_value < 0))
                mags = [abs(t) for t, _ in values]
                min1 = min(mags)
                new_idx = mags.index(min1)
                min2 = min([a for e, a in enumerate(mags) if e != new_idx], default=127)
                y = live[check]
                signs = [1 if t < 0 else 0 for t, _ in values]
                new_par = y
                for b in signs:
                    new_par ^= b
                hard = 0
                for _, h in values:
                    hard ^= int(h)
                satisfied &= y == hard
                n1, n2 = scaled(min1, scale), scaled(min2, scale)
                for e, (read_beat, _, slot) in enumerate(edges):
                    mag = n2 if e == new_idx else n1
                    message = -mag if (new_par ^ signs[e]) else mag
                    value = sat(values[e][0] + message)
                    changed |= (value < 0) != values[e][1]
                    writes.append((read_beat + DELAY, slot, value))
                state[(proc, first)] = (n1, n2, new_idx, new_par, signs + [0] * (8 - len(signs)))
        if fault:
            return posterior, run, True, []
        run += 1
        if satisfied and not changed:
            break
    seed = [placement[s] for s in range(slots) if posterior[s] < 0 and placement.get(s) is not None]
    return posterior, run, False, seed


class Harness:
    def __init__(self, dut, max_qubits=512):
        self.dut = dut
        self.slots = max_qubits
        self.q2c = {}
        self.pending_q2c = None
        self.elapsed = 0
        self.expire_at = 1 << 30
        self.room = 32
        self.cycle = 0
        self.log = []

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        dut = self.dut
        for name in ["start", "tbl_wr_valid", "tbl_clear", "chk_start", "expired", "q2c_rd_data"]:
            getattr(dut, name).value = 0
        dut.num_qubits.value = 0
        dut.num_checks.value = 0
        dut.beats.value = 0
        dut.iterations.value = 0
        dut.scale.value = 0
        dut.prior.value = 0
        dut.reserve.value = 0
        dut.deadline.value = 0xFFFF
        dut.elapsed.value = 0
        dut.live.value = 0
        dut.soft_round.value = 0
        dut.llr_table.value = 0
        dut.classes.value = 0
        dut.cor_room.value = self.room
        dut.rst_n.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    async def step(self):
        """One cycle: serve the qubit-to-check read, record the outputs."""
        await FallingEdge(self.dut.clk)
        dut = self.dut
        if self.pending_q2c is not None:
            checks = self.q2c.get(self.pending_q2c, [])
            word = len(checks)
            for i, check in enumerate(checks):
                word |= check << (4 + 10 * i)
            dut.q2c_rd_data.value = word
            self.pending_q2c = None
        if int(dut.q2c_rd_en.value):
            self.pending_q2c = int(dut.q2c_rd_index.value)
        record = {
            "cycle": self.cycle,
            "tog": int(dut.tog_valid.value),
            "tog_qubit": int(dut.tog_qubit.value),
            "tog_checks": int(dut.tog_checks.value),
            "tog_mask": int(dut.tog_check_mask.value),
            "push": int(dut.cor_push.value),
            "beat": int(dut.cor_beat.value),
            "done": int(dut.done.value),
            "iter": int(dut.iteration_start.value),
        }
        self.log.append(record)
        self.elapsed += 1
        dut.elapsed.value = min(self.elapsed, 0xFFFF)
        # The value seen by the logic for the rest of this cycle
        record["elapsed"] = min(self.elapsed, 0xFFFF)
        dut.expired.value = int(self.elapsed >= self.expire_at)
        dut.cor_room.value = self.room
        self.cycle += 1
        return record

    async def clear_tables(self):
        self.dut.tbl_clear.value = 1
        await self.step()
        self.dut.tbl_clear.value = 0
        for _ in range(CLEAR_LIMIT):
            if not int(self.dut.tbl_clear_busy.value):
                return
            await self.step()
        raise AssertionError(f"tbl_clear_busy still high after {CLEAR_LIMIT} cycles")

    async def write(self, sub, index, data):
        dut = self.dut
        dut.tbl_wr_valid.value = 1
        dut.tbl_wr_sub.value = sub
        dut.tbl_wr_index.value = index
        dut.tbl_wr_data.value = data
        await self.step()
        dut.tbl_wr_valid.value = 0

    async def load(self, schedule, placement):
        await self.clear_tables()
        for slot, qubit in placement.items():
            await self.write(SUB_PLACEMENT, slot, (1 << 15) | qubit)
        for (proc, beat), word in sorted(schedule.words.items()):
            await self.write(SUB_SCHEDULE, proc * 256 + beat, word)
        self.dut.beats.value = schedule.length

    async def run(self, live_bits, iterations, scale, prior, reserve=0, deadline=0xFFFF, limit=4000):
        """Start one BP run and collect everything up to done."""
        dut = self.dut
        live = 0
        for check, bit in live_bits.items():
            live |= bit << check
        dut.live.value = live
        dut.iterations.value = iterations
        dut.scale.value = scale
        dut.prior.value = prior
        dut.reserve.value = reserve
        dut.deadline.value = deadline
        self.log = []
        self.elapsed = 0
        dut.elapsed.value = 0
        dut.start.value = 1
        record = await self.step()
        dut.start.value = 0
        for _ in range(limit):
            if record["done"]:
                break
            record = await self.step()
        else:
            state = int(dut.state_reg.value)
            seed = int(dut.u_seed.active_reg.value), int(dut.u_seed.scanning_reg.value)
            raise AssertionError(f"BP never finished: state {state}, seed active and scanning {seed}")
        return {
            "fault": int(dut.fault.value),
            "cut": int(dut.seed_cut.value),
            "run": int(dut.iterations_run.value),
            "seeded": int(dut.seeded.value),
            "toggles": [(r["tog_qubit"], r["tog_checks"], r["tog_mask"]) for r in self.log if r["tog"]],
            "beats": [r["beat"] for r in self.log if r["push"]],
            "starts": [r["cycle"] for r in self.log if r["iter"]],
            "start_elapsed": [r["elapsed"] for r in self.log if r["iter"]],
        }

    def posteriors(self):
        """Peek at the posterior store, indexed by contract slot (row * 128 + bank)."""
        store = self.dut.u_store
        rows = self.slots // BANKS
        row_w = max(1, (rows - 1).bit_length())
        flat = int(store.posterior_reg.value)
        values = []
        for slot in range(self.slots):
            bank, row = slot % BANKS, slot // BANKS
            raw = (flat >> (8 * ((bank << row_w) | row))) & 0xFF
            values.append(raw - 256 if raw >= 128 else raw)
        return values


def pack_beats(qubits):
    beats = []
    for first in range(0, len(qubits), 4):
        word = 0
        for i, qubit in enumerate(qubits[first : first + 4]):
            word |= ((1 << 15) | qubit) << (16 * i)
        beats.append(word)
    return beats


def check_against_model(harness, result, schedule, live_bits, iterations, scale, prior, placement, label):
    live = [live_bits.get(c, 0) for c in range(256)]
    posterior, run, fault, seed = model_run(schedule, live, iterations, scale, prior, harness.slots, placement)
    assert result["fault"] == int(fault), f"{label}: fault {result['fault']}, model {fault}"
    assert result["run"] == run, f"{label}: {result['run']} iterations run, model {run}"
    if not fault:
        got = harness.posteriors()
        bad = [s for s in range(harness.slots) if got[s] != posterior[s]]
        assert not bad, f"{label}: slot {bad[0]} holds {got[bad[0]]}, model {posterior[bad[0]]}"
    assert result["seeded"] == len(seed), f"{label}: seeded {result['seeded']}, model {len(seed)}"
    assert [t[0] for t in result["toggles"]] == seed, f"{label}: toggles {result['toggles']} model {seed}"
    assert result["beats"] == pack_beats(seed), f"{label}: beats differ from the model"
    print(f"[bp_smoke] {label}: {run} iterations, seed {seed}, matches the model", flush=True)
    return posterior


@cocotb.test()
async def test_one_check_by_hand(dut):
    """One 3-edge check in one beat, values worked out by hand."""
    h = Harness(dut)
    await h.start()
    schedule = Schedule()
    # Slots 5 (port 0), 40 (port 1), 200 (bank 72, port 2, row 1)
    schedule.add(0, 0, 7, [(0, 5), (0, 40), (0, 200)])
    placement = {5: 11, 40: 12, 200: 13}
    await h.load(schedule, placement)
    result = await h.run({7: 1}, iterations=1, scale=8, prior=20)
    # T = 20 on every edge, min1 = min2 = 20, idx = 0, par = 1, m = (8 * 20) >> 4 = 10,
    # R = -10 on every edge, so every posterior becomes 10
    got = h.posteriors()
    assert got[5] == 10 and got[40] == 10 and got[200] == 10, f"posteriors {got[5]}, {got[40]}, {got[200]}"
    assert got[6] == 20, "an unread slot changed"
    assert result["run"] == 1 and result["fault"] == 0 and result["seeded"] == 0
    # One iteration, L = 1: done follows within L + DELAY + a few cycles after the start
    assert len(h.log) < 40, f"one short iteration took {len(h.log)} cycles"


@cocotb.test()
async def test_small_code(dut):
    """A small code over several beats, processors and iterations, against the beat-level model."""
    h = Harness(dut)
    await h.start()
    rng = random.Random(3)
    # Eight checks of weight 3 to 6 over 24 qubits held in scattered slots
    qubits = 24
    slots = rng.sample(range(h.slots), qubits)
    placement = {slot: q for q, slot in enumerate(slots)}
    checks = []
    for c in range(8):
        checks.append(rng.sample(range(qubits), rng.randint(3, 6)))
    # Place checks: processor c % 4, spread over beats with one read per port per beat, and the
    # next use of a slot more than DELAY beats after the last
    schedule = Schedule()
    last_read = {}
    proc_free = [0] * 4
    bank_busy = {}
    for c, members in enumerate(checks):
        proc = c % 4
        first = proc_free[proc]
        while True:
            reads = []
            port_beat = {}
            ok = True
            for q in members:
                slot = slots[q]
                port = (slot % BANKS) // PORT_BANKS
                offset = port_beat.get(port, 0)
                port_beat[port] = offset + 1
                beat = first + offset
                if offset > SPAN or last_read.get(slot, -100) + DELAY >= beat or bank_busy.get((beat, slot % BANKS)):
                    ok = False
                    break
                reads.append((offset, slot))
            if ok:
                break
            first += 1
        for offset, slot in reads:
            last_read[slot] = first + offset
            bank_busy[(first + offset, slot % BANKS)] = True
        schedule.add(proc, first, c, reads)
        proc_free[proc] = max(first + offset for offset, _ in reads) + 1
    h.q2c = {q: [c for c, members in enumerate(checks) if q in members] for q in range(qubits)}
    await h.load(schedule, placement)
    for live_bits, iterations, scale, prior in [
        ({0: 1, 3: 1, 5: 1}, 6, 12, 6),
        ({1: 1, 2: 1}, 3, 15, 4),
        ({c: 1 for c in range(8)}, 8, 10, 3),
    ]:
        result = await h.run(live_bits, iterations, scale, prior)
        check_against_model(h, result, schedule, live_bits, iterations, scale, prior, placement,
                            f"live {sorted(live_bits)}")
        starts = result["starts"]
        gaps = {b - a for a, b in zip(starts, starts[1:])}
        assert gaps <= {schedule.length + DELAY + OVERHEAD}, f"iteration spacing {gaps}"
        for qubit, check_word, mask in result["toggles"]:
            listed = h.q2c[qubit]
            assert mask == (1 << len(listed)) - 1, f"qubit {qubit}: check mask {mask:b}"
            got = [(check_word >> (10 * i)) & 0x3FF for i in range(len(listed))]
            assert got == listed, f"qubit {qubit}: checks {got}, table {listed}"


@cocotb.test()
async def test_schedule_fault(dut):
    """A slot read again within DELAY beats trips the pending bit."""
    h = Harness(dut)
    await h.start()
    schedule = Schedule()
    schedule.add(0, 0, 0, [(0, 3), (0, 40)])
    schedule.add(1, 5, 1, [(0, 3), (0, 300)])
    placement = {3: 0, 40: 1, 300: 2}
    await h.load(schedule, placement)
    result = await h.run({0: 1, 1: 1}, iterations=4, scale=12, prior=10)
    assert result["fault"] == 1, "read of a pending slot was not flagged"
    assert result["run"] == 0 and result["seeded"] == 0 and not result["toggles"] and not result["beats"]
    # A good run afterwards starts clean
    schedule = Schedule()
    schedule.add(0, 0, 0, [(0, 3), (0, 40)])
    schedule.add(1, 9, 1, [(0, 3), (0, 300)])
    await h.load(schedule, placement)
    result = await h.run({0: 1, 1: 1}, iterations=4, scale=12, prior=10)
    check_against_model(h, result, schedule, {0: 1, 1: 1}, 4, 12, 10, placement, "after fault")


@cocotb.test()
async def test_off_reserve_and_deadline(dut):
    """BP off, the reserve rule, and a deadline inside a seed, on a repetition code."""
    h = Harness(dut)
    await h.start()
    # Twenty qubits in a line on slots 0 to 95 (ports 0 to 2), checks on neighbours, one read
    # per beat and the checks far enough apart to share qubits; the placement is not monotonic
    qubits = 20
    members = [[q, q + 1] for q in range(qubits - 1)]
    placement = {q * 5: 100 + (q * 7) % qubits for q in range(qubits)}
    schedule = Schedule()
    beat = 0
    for c, qs in enumerate(members):
        schedule.add(c % 2, beat, c, [(i, q * 5) for i, q in enumerate(qs)])
        beat += DELAY + SPAN + 1
    h.q2c = {100 + (q * 7) % qubits: [c for c, qs in enumerate(members) if q in qs] for q in range(qubits)}
    await h.load(schedule, placement)

    def syndrome(errors):
        live = {}
        for q in errors:
            for c, qs in enumerate(members):
                if q in qs:
                    live[c] = live.get(c, 0) ^ 1
        return live

    result = await h.run(syndrome([3]), iterations=0, scale=12, prior=5)
    assert result["run"] == 0 and result["seeded"] == 0 and len(h.log) < 6, "BP off took a run"

    live = syndrome([3, 4, 9, 10, 15, 16])
    full = await h.run(live, iterations=4, scale=15, prior=4)
    check_against_model(h, full, schedule, live, 4, 15, 4, placement, "repetition code")
    assert full["seeded"] == 6, f"seeded {full['seeded']}, expected six qubits over two beats"

    # The reserve leaves room for exactly two iterations, the second ending on the limit
    live = {2: 1, 9: 1}
    cost = schedule.length + DELAY + OVERHEAD
    deadline = 2000
    first = await h.run(live, iterations=4, scale=15, prior=4)
    start_elapsed = first["start_elapsed"][0]
    reserve = deadline - (start_elapsed + 2 * cost)
    cut = await h.run(live, iterations=4, scale=15, prior=4, reserve=reserve, deadline=deadline)
    assert first["run"] == 4 and cut["run"] == 2, f"runs {first['run']} and {cut['run']}, starts {first['start_elapsed']} {cut['start_elapsed']} cost {cost} reserve {reserve}"
    assert all(e + cost <= deadline - reserve for e in cut["start_elapsed"]), "an iteration started late"
    print(f"[bp_smoke] reserve: 2 of 4 iterations, started at {cut['start_elapsed']}", flush=True)
    check_against_model(h, cut, schedule, live, 2, 15, 4, placement, "reserve replay")

    # Deadline inside the seed: expired from the cycle after the first seeded qubit starts
    live = syndrome([3, 4, 9, 10, 15, 16])

    async def expire_after_first_qubit():
        while True:
            await FallingEdge(dut.clk)
            if int(dut.q2c_rd_en.value):
                h.expire_at = h.elapsed + 1
                return

    cocotb.start_soon(expire_after_first_qubit())
    cut = await h.run(live, iterations=4, scale=15, prior=4)
    h.expire_at = 1 << 30
    assert cut["cut"] == 1, "the deadline did not cut the seed"
    assert cut["seeded"] == 1, f"seeded {cut['seeded']} after the deadline"
    assert [t[0] for t in cut["toggles"]] == [t[0] for t in full["toggles"]][:1], "wrong qubit seeded"
    assert cut["beats"] == [full["beats"][0] & 0xFFFF], "partial beat not pushed"
    print("[bp_smoke] deadline cut the seed after one qubit", flush=True)

    # Output room: with one free entry the seed waits, then goes on once room appears
    h.room = 1

    async def give_room():
        for _ in range(60):
            await FallingEdge(dut.clk)
        h.room = 32

    cocotb.start_soon(give_room())
    late = await h.run(live, iterations=4, scale=15, prior=4)
    assert late["toggles"] == full["toggles"] and late["beats"] == full["beats"], "room wait changed the seed"
    assert len(h.log) > 60, "the seed did not wait for room"
