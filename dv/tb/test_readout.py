# Top-level tests of the final readout

import os

import cocotb
import numpy as np
from cocotb.triggers import Timer

from bfm import RESP_OKAY, RESP_SLVERR
from driver import (ERROR_BITS, RESET_VALUES, logical_mask_address, logical_mask_writes, logical_operators,
                    mask_words)
from env import Testbench, bp_tables_of, code_table_writes, table_load
from model import block, bp, codes, errors
from scoreboard import (KIND_READOUT, KIND_STATUS, STOP_DEADLINE, STOP_FRAMING, STOP_NO_CODE, STOP_READOUT_LIMIT,
                        STOP_ZERO, beat_kind)
from test_reset import drop_scoreboard, hold_reset, quiet_output

# Builds for the runner: the layout build for most tests, the full-size BP
# build for the 1,600- and 1,666-qubit codes, and the lean test-size build,
# which is enough for the 100-qubit code of the lean-build test
TEST_BUILDS = {
    "test_case3_logical_outcomes": "full_bp",
    "test_readout_of_196_operators": "full_bp",
    "test_readout_matches_model": "bp",
    "test_rounds_after_readout_gap": "bp",
    "test_rounds_after_readout_gap_at_reset_limit": "bp",
    "test_readout_limit_reached": "bp",
    "test_readout_under_output_stall": "bp",
    "test_load_and_frame_clear_around_readout": "bp",
    "test_readout_limit_written_in_reception": "bp",
    "test_operator_counts": "bp",
    "test_readout_frame_length": "bp",
    "test_reset_in_mid_readout": "bp",
    "test_loader_logical_masks": "bp",
    "test_readout_on_lean_build": "test",
}

NO_DEADLINE = 0xFFFF
NO_LIMIT = 0xFFFF
ROUND_TIMEOUT = 40000
READOUT_TIMEOUT = 90000
STATUS_TIMEOUT = 200000
PROGRESS_EVERY = 5
LANES = ("X", "Z")

# Use case 3 figures; BOL_CASE3_SHOTS sets the shot count (make test-case3-full)
CASE3_SHOTS = int(os.environ.get("BOL_CASE3_SHOTS", "2"))
CASE3_ROUNDS = 4
CASE3_ERROR_RATE = 0.005

# Rounds after a readout, at the use case 2 period
PERIOD = 533
GAP_ROUNDS = 12
GAP_DEADLINE = 1000
GAP_LIMIT = 1200

VIOLATION_TABLE_EXTENDED = 3
VIOLATION_ENTRY_RANGE = 10
VIOLATION_LOGICAL = 15
SUB_LOGICAL = 2
COMMIT_REFUSED = ERROR_BITS["COMMIT_REFUSED"]
READOUT_DONE = ERROR_BITS["READOUT_DONE"]
READOUT_LIMIT_FLAG = ERROR_BITS["READOUT_LIMIT"]
DEADLINE_FLAG = ERROR_BITS["DEADLINE"]
FRAMING_FLAG = ERROR_BITS["FRAMING"]
STATUS_RUN_MASK = ~(0xFFFF << 44 | 0xFFFF) & ((1 << 64) - 1)


# Data and shots


def random_stabilizer(generators, rng):
    pick = rng.integers(0, 2, generators.shape[0])
    return ((pick @ generators.astype(np.int64)) & 1).astype(np.uint8)


class Shot:
    # Accumulated X and Z errors of one memory shot; a Z-basis readout of
    # the X lane shows a random X stabilizer on top of the X errors, and an
    # X-basis readout of the Z lane a random Z stabilizer
    def __init__(self, code, rng):
        self.code = code
        self.rng = rng
        self.error = [np.zeros(code.n, dtype=np.uint8), np.zeros(code.n, dtype=np.uint8)]

    def add_errors(self, rate):
        for lane in (0, 1):
            self.error[lane] ^= errors.iid_errors(self.code.n, rate, self.rng)

    def round_beats(self, model):
        return model.syndrome_beats(*errors.measured_syndromes(self.code, self.error[0], self.error[1]))

    def readout_data(self):
        stabilizers = (random_stabilizer(self.code.hx, self.rng), random_stabilizer(self.code.hz, self.rng))
        return [stabilizers[lane] ^ self.error[lane] for lane in (0, 1)]


def dense_data(code, rng):
    return [rng.integers(0, 2, code.n).astype(np.uint8) for _ in (0, 1)]


class StabilizerCheck:
    # NumPy and galois, apart from the driver's GF(2) code: a residual X
    # error is harmless when it is orthogonal to the null space of HX, that
    # is, when it lies in the row space of the X generators
    def __init__(self, code):
        import galois

        self.field = galois.GF(2)
        self.kernels = [self.field(code.hx).null_space(), self.field(code.hz).null_space()]

    def is_stabilizer(self, lane, residual):
        return not np.asarray(self.kernels[lane] @ self.field(np.asarray(residual, dtype=np.uint8))).any()


def toggled(n, qubits):
    vector = np.zeros(n, dtype=np.uint8)
    for q in qubits:
        vector[q] ^= 1
    return vector


def correction_qubits(result, lane):
    return [q for beat in result.lane_beats[lane] for q in block.unpack_correction(beat)]


def parity_bits(result, lane, count):
    return block.BlockModel.unpack_bits(result.parity[lane], count)


# Bench, loads and rounds


async def open_bench(dut, build=None, max_qubits=None, keep=None):
    # keep(tb) gives the load the test makes first, which an earlier test may
    # have left in the block
    tb = Testbench(dut)
    await tb.start(keep=None if keep is None else lambda: keep(tb))
    if max_qubits is not None:
        tb.require_build(max_qubits=max_qubits)
    if build == "readout" and not (tb.features["readout"] and tb.features["bp"]):
        raise AssertionError(f"this test needs a build with BP and readout, FEATURES report {tb.features}")
    tb.attach_scoreboard()
    return tb


def mask_load_writes(operators, skip_zero=False):
    return [write for lane in (0, 1) for write in logical_mask_writes(operators[lane], lane, skip_zero)]


def plan_load(tb, code, operators, with_bp=True, num_logicals=None, extra=(), skip_zero=False):
    # A build with BP always gets BP_BEATS, zero without BP tables, so no
    # earlier schedule length stays behind
    bp_tables = bp_tables_of(code, tb.size) if with_bp else None
    writes = code_table_writes(code) + (mask_load_writes(operators, skip_zero) if operators is not None else [])
    bp_beats = None
    if bp_tables is not None:
        for lane, tables in enumerate(bp_tables):
            writes += bp.table_writes(tables, lane)
        bp_beats = (bp_tables[0].beats, bp_tables[1].beats)
    elif tb.features["bp"]:
        bp_beats = (0, 0)
    writes += list(extra)
    if num_logicals is None:
        num_logicals = 0 if operators is None else int(operators[0].shape[0])
    load = table_load(code.n, code.mx, code.mz, writes, bp_beats, num_logicals)
    return load, writes, bp_tables, bp_beats, num_logicals


async def load_code(tb, code, operators, with_bp=True, num_logicals=None, extra=(), expect_valid=True,
                    skip_zero=False, request=True):
    # Geometry with NUM_LOGICALS, then every word in random order. Without
    # request the block must already be in load mode.
    driver = tb.driver
    load, writes, bp_tables, bp_beats, num_logicals = plan_load(tb, code, operators, with_bp, num_logicals, extra,
                                                                skip_zero)
    start = tb.clock.cycle()
    if request and expect_valid:
        status = await tb.load_tables(load, writes, 16, brisk=True, bp_beats=bp_beats, num_logicals=num_logicals)
    else:
        port = tb.tables_port
        saved = (port.address_delay_probability, port.data_gap_probability, port.ready_probability)
        port.address_delay_probability, port.data_gap_probability, port.ready_probability = 0.1, 0.05, 0.9
        try:
            if request:
                await driver.request_load()
            await driver.write_geometry(code.n, code.mx, code.mz, bp_beats, num_logicals)
            await driver.write_entries(driver.shuffled_entries(writes), 16)
            status = await driver.commit_load(expect_valid=expect_valid)
        finally:
            port.address_delay_probability, port.data_gap_probability, port.ready_probability = saved
    if status is None:
        tb.log.info("%s kept, %d logical operators, BP %s", code.name, num_logicals, bp_beats)
    else:
        tb.log.info("%s loaded, %d logical operators, BP %s, in %d cycles, STATUS %s", code.name, num_logicals,
                    "none" if bp_beats is None else bp_beats, tb.clock.cycle() - start,
                    {name: value for name, value in status.items() if value})
    if expect_valid:
        violation = await driver.read("VIOLATION")
        if violation:
            raise AssertionError(f"VIOLATION 0x{violation:08x} after a clean load")
        tb.model.load_code(code, bp_tables, operators)
        tb.code = code
        tb.operators = operators
    return status


async def open_code(dut, name, with_bp=True, build="readout", max_qubits=None):
    code = codes.named_code(name)
    operators = logical_operators(code)
    tb = await open_bench(dut, build, max_qubits, keep=lambda tb: plan_load(tb, code, operators, with_bp)[0])
    await load_code(tb, code, operators, with_bp=with_bp)
    return tb


def expected_count(tb):
    return tb.scoreboard.rounds_checked + len(tb.scoreboard.pending)


async def answer(tb, beats, label, tuser=0, timeout=ROUND_TIMEOUT):
    count = expected_count(tb) + 1
    await tb.send_round(beats, tuser=tuser, label=label)
    await tb.scoreboard.wait_rounds(count, timeout)
    return tb.scoreboard.results[-1]


async def readout(tb, data, label, timeout=READOUT_TIMEOUT):
    return await answer(tb, tb.model.readout_beats(*data), label, tuser=1, timeout=timeout)


def zero_live_beats(tb):
    # The model frame's own syndrome gives ZERO only if the block's frame matches
    return tb.model.syndrome_beats(tb.model.frame_syndrome(0), tb.model.frame_syndrome(1))


async def probe(tb, label, problems):
    result = await answer(tb, zero_live_beats(tb), f"probe after {label}")
    if stops(result) != [STOP_ZERO, STOP_ZERO]:
        problems.append(f"probe after {label}: {describe(result)}, the frames differ")
    return result


def stops(result):
    return [status.stop if status is not None else None for status in result.status]


def describe(result):
    text = ", ".join(
        f"{LANES[lane]} {status.describe()}" if status is not None else f"{LANES[lane]} missing"
        for lane, status in enumerate(result.status)
    )
    if result.parity[0] or result.parity[1]:
        text += f", parity beats {len(result.parity[0])} + {len(result.parity[1])}"
    return text


async def wait_cycles_until(tb, condition, limit, what):
    start = tb.clock.cycle()
    while not condition():
        if tb.clock.cycle() - start > limit:
            raise AssertionError(f"{what} not seen within {limit} cycles")
        await tb.clock.wait(1)


async def counters(tb):
    names = ("ROUNDS", "OVERRUNS", "DEADLINE_STOPS", "FRAMING_ERRORS", "READOUTS", "READOUT_LIMIT_STOPS")
    values = {name: await tb.driver.read(name) for name in names}
    tb.log.info("counters: %s", " ".join(f"{name} {value}" for name, value in values.items()))
    return values


def finish(tb, problems, name):
    tb.scoreboard.finish()
    if problems:
        raise AssertionError(f"{name}: " + "; ".join(problems[:6]))
    tb.log.info("%s: passed, %d rounds checked, %d readouts", name, tb.scoreboard.rounds_checked,
                tb.scoreboard.readouts)


def analyse_shot(tb, checker, shot, frame_before, result, tally, problems, label):
    # Residual error = accumulated error XOR frame XOR readout correction.
    # Its parities are the block's, since the operators vanish on the stabilizer.
    code = tb.code
    for lane in (0, 1):
        residual = shot.error[lane] ^ frame_before[lane] ^ toggled(code.n, correction_qubits(result, lane))
        clean = not tb.model.lane_syndrome(lane, residual).any()
        stabilizer = checker.is_stabilizer(lane, residual)
        operators = tb.operators[lane]
        expected = (operators.astype(np.int64) @ residual.astype(np.int64)) & 1
        seen = parity_bits(result, lane, operators.shape[0])
        if not np.array_equal(seen, expected):
            problems.append(f"{label} {LANES[lane]}: block parities differ from the operators on the residual"
                            f" in {int(np.count_nonzero(seen != expected))} bits")
        if clean and stabilizer == bool(seen.any()):
            problems.append(f"{label} {LANES[lane]}: galois says stabilizer {stabilizer}, parities"
                            f" {int(seen.sum())} set, with a zero residual syndrome")
        tally[lane]["shots"] += 1
        if not stabilizer:
            tally[lane]["failures"] += 1
            tally[lane]["unclean"] += int(not clean)
        tally[lane]["weight"] += int(residual.sum())


# Use case 3 and the 196-operator code


@cocotb.test()
async def test_case3_logical_outcomes(dut):
    # Take the 1,600-qubit code on a full-size build, else the 400-qubit code
    tb = await open_bench(dut, "readout")
    code = codes.named_code("hgp32" if tb.size["max_qubits"] >= 2048 else "hgp16")
    await load_code(tb, code, logical_operators(code))
    problems = []
    checker = StabilizerCheck(tb.code)
    k = tb.model.num_logicals
    await tb.driver.set_parameters(deadline=1000)
    rng = np.random.default_rng(3000 + tb.seed)
    tally = [{"shots": 0, "failures": 0, "unclean": 0, "weight": 0} for _ in (0, 1)]
    latencies = []
    before = await counters(tb)
    tb.log.info("case 3: %d shots of %d rounds at %.1f%% on %s, %d operators per lane (BOL_CASE3_SHOTS sets"
                " the count)", CASE3_SHOTS, CASE3_ROUNDS, 100 * CASE3_ERROR_RATE, tb.code.name, k)
    for index in range(CASE3_SHOTS):
        shot = Shot(tb.code, rng)
        if any(tb.model.frame[lane].any() for lane in (0, 1)):
            problems.append(f"shot {index}: model frame not clear at the start of the shot")
        for number in range(CASE3_ROUNDS):
            shot.add_errors(CASE3_ERROR_RATE)
            await answer(tb, shot.round_beats(tb.model), f"shot {index} round {number}")

        # Add the errors of the last period, which no round has corrected
        shot.add_errors(CASE3_ERROR_RATE)
        frame_before = [frame.copy() for frame in tb.model.frame]
        result = await readout(tb, shot.readout_data(), f"shot {index} readout")
        latencies.append(result.end_latency)
        analyse_shot(tb, checker, shot, frame_before, result, tally, problems, f"shot {index}")
        if (index + 1) % PROGRESS_EVERY == 0 or index + 1 == CASE3_SHOTS:
            tb.log.info("case 3: %d of %d shots, logical failures X %d Z %d, mismatches %d, last readout %s",
                        index + 1, CASE3_SHOTS, tally[0]["failures"], tally[1]["failures"],
                        tb.scoreboard.mismatches, describe(result))
    after = await counters(tb)
    for lane in (0, 1):
        item = tally[lane]
        tb.log.info("case 3 %s lane: %d logical failures in %d shots (%d with a nonzero residual syndrome),"
                    " mean residual weight %.1f", LANES[lane], item["failures"], item["shots"], item["unclean"],
                    item["weight"] / max(1, item["shots"]))
    tb.log.info("case 3: readout latency, last input beat to last parity beat: mean %.1f, max %d cycles",
                sum(latencies) / len(latencies), max(latencies))
    if after["READOUTS"] - before["READOUTS"] != CASE3_SHOTS:
        problems.append(f"READOUTS rose by {after['READOUTS'] - before['READOUTS']}, expected {CASE3_SHOTS}")
    finish(tb, problems, "case 3")


@cocotb.test()
async def test_readout_of_196_operators(dut):
    tb = await open_code(dut, "hgp35", with_bp=False, max_qubits=2048)
    problems = []
    checker = StabilizerCheck(tb.code)
    k = tb.model.num_logicals
    beats = -(-k // 64)
    tb.log.info("%s: n %d, %d generators per type, %d operators per lane, %d parity beats per lane",
                tb.code.name, tb.code.n, tb.code.mx, k, beats)
    if not (k >= 196 and beats == 4):
        problems.append(f"setup: {k} operators give {beats} parity beats, expected at least 196 and 4 beats")
    rng = np.random.default_rng(3500 + tb.seed)
    tally = [{"shots": 0, "failures": 0, "unclean": 0, "weight": 0} for _ in (0, 1)]

    # A shot of rounds and a realistic readout
    shot = Shot(tb.code, rng)
    for number in range(2):
        shot.add_errors(CASE3_ERROR_RATE)
        await answer(tb, shot.round_beats(tb.model), f"round {number}")
    shot.add_errors(CASE3_ERROR_RATE)
    frame_before = [frame.copy() for frame in tb.model.frame]
    result = await readout(tb, shot.readout_data(), "realistic readout")
    tb.log.info("realistic readout: %s", describe(result))
    analyse_shot(tb, checker, shot, frame_before, result, tally, problems, "realistic readout")

    # Random data, decoded for a few flips, sets parities in every word
    await tb.driver.set_parameters(flip_cap=20)
    result = await readout(tb, dense_data(tb.code, rng), "random data readout")
    tb.log.info("random data readout: %s", describe(result))
    for lane in (0, 1):
        if len(result.parity[lane]) != beats:
            problems.append(f"{LANES[lane]} lane returned {len(result.parity[lane])} parity beats, expected {beats}")
        elif not all(result.parity[lane][:beats - 1]) or result.parity[lane][-1] >> (k - 64 * (beats - 1)):
            problems.append(f"{LANES[lane]} lane parity words {[hex(word) for word in result.parity[lane]]}:"
                            " a full word is zero or a bit above the operator count is set")
    await probe(tb, "the readouts", problems)
    finish(tb, problems, "readout of 196 operators")


# Readouts on the layout build


@cocotb.test()
async def test_readout_matches_model(dut):
    tb = await open_code(dut, "hgp16")
    problems = []
    checker = StabilizerCheck(tb.code)
    rng = np.random.default_rng(3100 + tb.seed)
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    await tb.driver.write("ERRORS", 0x1FF)
    await tb.driver.write("IRQ_ENABLE", 1 << READOUT_DONE)
    before = await counters(tb)
    tally = [{"shots": 0, "failures": 0, "unclean": 0, "weight": 0} for _ in (0, 1)]
    readouts = 0
    for index in range(6):
        shot = Shot(tb.code, rng)
        for number in range(3):
            shot.add_errors(0.01)
            await answer(tb, shot.round_beats(tb.model), f"shot {index} round {number}")
        shot.add_errors(0.01)
        frame_before = [frame.copy() for frame in tb.model.frame]
        result = await readout(tb, shot.readout_data(), f"shot {index} readout")
        readouts += 1
        analyse_shot(tb, checker, shot, frame_before, result, tally, problems, f"shot {index}")
        if index == 0:
            flags = await tb.driver.read("ERRORS")
            if not flags >> READOUT_DONE & 1 or not int(dut.irq.value):
                problems.append(f"after a readout ERRORS 0x{flags:03x}, irq {int(dut.irq.value)},"
                                " expected READOUT_DONE and the interrupt")
            await tb.driver.write("ERRORS", 1 << READOUT_DONE)
            if int(dut.irq.value):
                problems.append("irq still high after READOUT_DONE was cleared")

    # Dense data: BP, seed and many flips, with frame bits from a round before
    for index in range(4):
        shot = Shot(tb.code, rng)
        shot.add_errors(0.02)
        await answer(tb, shot.round_beats(tb.model), f"dense {index} round")
        result = await readout(tb, dense_data(tb.code, rng), f"dense readout {index}")
        readouts += 1
        tb.log.info("dense readout %d: %s", index, describe(result))
    # Zero residuals, from empty and from dense data, take the same time
    cycles = []
    for label in ("empty data", "dense stabilizer"):
        shot = Shot(tb.code, rng)
        shot.add_errors(0.02)
        await answer(tb, shot.round_beats(tb.model), f"{label}: round before")
        stabilizers = [np.zeros(tb.code.n, np.uint8)] * 2
        if label == "dense stabilizer":
            stabilizers = [random_stabilizer(tb.code.hx, rng), random_stabilizer(tb.code.hz, rng)]
        data = [stabilizers[lane] ^ tb.model.frame[lane] for lane in (0, 1)]
        result = await readout(tb, data, f"{label} readout")
        readouts += 1
        cycles.append([status.cycles for status in result.status])
        tb.log.info("%s readout, d of weight %d and %d: %s", label, int(stabilizers[0].sum()),
                    int(stabilizers[1].sum()), describe(result))
        if stops(result) != [STOP_ZERO, STOP_ZERO] or any(word for lane in (0, 1) for word in result.parity[lane]):
            problems.append(f"{label} readout: {describe(result)}, expected ZERO and zero parities")
    if cycles[0] != cycles[1]:
        problems.append(f"zero-residual readouts took {cycles[0]} and {cycles[1]} cycles, the walk depends on the data")

    # Data bits at or above n are ignored
    pad = tb.code.n % 64
    if pad:
        shot = Shot(tb.code, rng)
        shot.add_errors(0.02)
        await answer(tb, shot.round_beats(tb.model), "padded readout: round before")
        beats = tb.model.readout_beats(*shot.readout_data())
        part = -(-tb.code.n // 64)
        for last in (part - 1, 2 * part - 1):
            beats[last] |= int(rng.integers(1, 1 << (64 - pad), dtype=np.uint64)) << pad
        result = await answer(tb, beats, "readout with pad bits set", tuser=1, timeout=READOUT_TIMEOUT)
        readouts += 1
        tb.log.info("readout with pad bits set: %s", describe(result))
    await probe(tb, "the readouts", problems)
    after = await counters(tb)
    seeded = sum(result.status[lane].seeded for result in tb.scoreboard.results for lane in (0, 1)
                 if result.kind == "readout")
    tb.log.info("readouts: %d, seeded qubits in readouts %d, logical failures X %d Z %d", readouts, seeded,
                tally[0]["failures"], tally[1]["failures"])
    if after["READOUTS"] - before["READOUTS"] != readouts:
        problems.append(f"READOUTS rose by {after['READOUTS'] - before['READOUTS']}, sent {readouts}")
    if after["ROUNDS"] - before["ROUNDS"] != tb.scoreboard.rounds_checked:
        problems.append(f"ROUNDS rose by {after['ROUNDS'] - before['ROUNDS']}, answered {tb.scoreboard.rounds_checked}")
    if not seeded:
        problems.append("no readout seeded a qubit, BP in readouts not exercised")
    await tb.driver.write("IRQ_ENABLE", 0)
    finish(tb, problems, "readout matches the model")


async def rounds_after_gap(dut, limit, name):
    tb = await open_code(dut, "hgp16")
    problems = []
    rng = np.random.default_rng(3200 + tb.seed)
    tail = tb.scoreboard.readout_tail
    if limit == RESET_VALUES["READOUT_LIMIT"]:
        await tb.driver.set_parameters(deadline=GAP_DEADLINE)
        stored = await tb.driver.read("READOUT_LIMIT")
        if stored != limit:
            raise AssertionError(f"READOUT_LIMIT reads {stored} out of reset, expected {limit}")
    else:
        await tb.driver.set_parameters(deadline=GAP_DEADLINE, readout_limit=limit)
    tb.log.info("READOUT_LIMIT %d, DEADLINE %d, period %d", limit, GAP_DEADLINE, PERIOD)
    before = await counters(tb)
    first_result = tb.scoreboard.rounds_checked
    for variant in ("dense readout", "realistic readout"):
        shot = Shot(tb.code, rng)
        for number in range(3):
            shot.add_errors(0.01)
            await answer(tb, shot.round_beats(tb.model), f"{variant}: round {number} before")
        data = dense_data(tb.code, rng) if variant == "dense readout" else shot.readout_data()
        result = await readout(tb, data, variant)
        tb.log.info("%s: %s, last parity beat %d cycles after the last input beat", variant, describe(result),
                    result.end_latency)

        # The next round's last beat comes READOUT_LIMIT + R + 1 cycles after the readout's
        shot = Shot(tb.code, rng)
        target = result.frame.record.last_cycle + limit + tail + 1
        count = expected_count(tb)
        frames = []
        for number in range(GAP_ROUNDS):
            shot.add_errors(0.005)
            beats = shot.round_beats(tb.model)
            start = target - len(beats) + number * PERIOD
            if tb.clock.cycle() > start:
                problems.append(f"{variant}: round {number} could not start at cycle {start}")
            await tb.clock.wait_until(start)
            frames.append(await tb.send_round(beats, label=f"{variant}: round {number} after the gap"))
        await tb.scoreboard.wait_rounds(count + GAP_ROUNDS, ROUND_TIMEOUT)
        gap = frames[0].record.last_cycle - result.frame.record.last_cycle
        late = [frame.record.last_cycle - frame.record.first_offer_cycle - len(frame.beats) + 1 for frame in frames]
        results = tb.scoreboard.results[-GAP_ROUNDS:]
        latencies = [item.latency for item in results]
        tb.log.info("%s: first round's last beat %d cycles after the readout's (limit %d + R %d + 1), frames held"
                    " up to %d cycles, round latency max %d", variant, gap, limit, tail, max(late),
                    max(latencies))
        if gap < limit + tail + 1:
            problems.append(f"{variant}: setup, gap of {gap} cycles")
        if max(late) > 0:
            problems.append(f"{variant}: a round after the gap was held off {max(late)} cycles")
        for item in results:
            if STOP_DEADLINE in stops(item) or item.latency > GAP_DEADLINE:
                problems.append(f"{item.frame.label}: {describe(item)}, latency {item.latency}")
    after = await counters(tb)
    if after["OVERRUNS"] != before["OVERRUNS"] or after["DEADLINE_STOPS"] != before["DEADLINE_STOPS"]:
        problems.append(f"OVERRUNS {before['OVERRUNS']} -> {after['OVERRUNS']}, DEADLINE_STOPS"
                        f" {before['DEADLINE_STOPS']} -> {after['DEADLINE_STOPS']}")
    tb.log.info("rounds after the readouts: %d checked", tb.scoreboard.rounds_checked - first_result)
    finish(tb, problems, name)


@cocotb.test()
async def test_rounds_after_readout_gap(dut):
    await rounds_after_gap(dut, GAP_LIMIT, "rounds after the readout gap")


@cocotb.test()
async def test_rounds_after_readout_gap_at_reset_limit(dut):
    await rounds_after_gap(dut, RESET_VALUES["READOUT_LIMIT"], "rounds after the readout gap at the reset limit")


@cocotb.test()
async def test_readout_limit_reached(dut):
    tb = await open_code(dut, "hgp16")
    problems = []
    rng = np.random.default_rng(3300 + tb.seed)
    walk = -(-tb.code.n // 8)
    await tb.driver.write("ERRORS", 0x1FF)
    await tb.driver.write("IRQ_ENABLE", 1 << READOUT_LIMIT_FLAG)
    before = await counters(tb)
    cut = 0
    for limit in (1, walk // 2, walk + 8, walk + 40, walk + 120, walk + 400, walk + 900):
        for reserve in (300, 0):
            await tb.driver.set_parameters(readout_limit=limit, bp_reserve=reserve, deadline=NO_DEADLINE)
            shot = Shot(tb.code, rng)
            shot.add_errors(0.02)
            await answer(tb, shot.round_beats(tb.model), f"round before limit {limit}")
            result = await readout(tb, dense_data(tb.code, rng), f"limit {limit} reserve {reserve}")
            cut += sum(1 for stop in stops(result) if stop == STOP_READOUT_LIMIT)
            tb.log.info("limit %d reserve %d: %s", limit, reserve, describe(result))
            if limit < walk and stops(result) != [STOP_READOUT_LIMIT, STOP_READOUT_LIMIT]:
                problems.append(f"limit {limit} inside the walk: {describe(result)}")
    after = await counters(tb)
    flags = await tb.driver.read("ERRORS")
    stopped = sum(tb.scoreboard.readout_limit_stops)
    tb.log.info("readout limit stops: %d lanes, scoreboard %d, ERRORS 0x%03x, irq %d", cut, stopped, flags,
                int(dut.irq.value))
    if after["READOUT_LIMIT_STOPS"] - before["READOUT_LIMIT_STOPS"] != stopped or not stopped:
        problems.append(f"READOUT_LIMIT_STOPS rose by {after['READOUT_LIMIT_STOPS'] - before['READOUT_LIMIT_STOPS']},"
                        f" scoreboard saw {stopped}")
    if after["DEADLINE_STOPS"] != before["DEADLINE_STOPS"] or flags >> DEADLINE_FLAG & 1:
        problems.append(f"readout limit stops counted as deadline stops: DEADLINE_STOPS"
                        f" {before['DEADLINE_STOPS']} -> {after['DEADLINE_STOPS']}, ERRORS 0x{flags:03x}")
    if not flags >> READOUT_LIMIT_FLAG & 1 or not int(dut.irq.value):
        problems.append(f"ERRORS 0x{flags:03x}, irq {int(dut.irq.value)} after readout limit stops")
    await tb.driver.write("ERRORS", 1 << READOUT_LIMIT_FLAG)
    if int(dut.irq.value):
        problems.append("irq still high after READOUT_LIMIT was cleared")

    # COUNTER_CLEAR zeroes the readout counters too
    await tb.driver.command("COUNTER_CLEAR")
    cleared = await counters(tb)
    if any(cleared.values()):
        problems.append(f"counters after COUNTER_CLEAR: {cleared}")
    await tb.driver.write("IRQ_ENABLE", 0)
    await tb.driver.set_parameters(readout_limit=NO_LIMIT)
    await probe(tb, "the cut readouts", problems)
    finish(tb, problems, "readout limit reached")


def lane_streams(beats):
    # Per round, each lane's beats in order; the lanes may interleave
    # differently, and cycles used and round numbers differ between runs
    rounds = []
    current = ([], [])
    for beat in beats:
        data = beat.data & STATUS_RUN_MASK if beat_kind(beat.user) == KIND_STATUS else beat.data
        current[beat.user >> 2 & 1].append((data, beat.user, beat.last))
        if beat.last:
            rounds.append(current)
            current = ([], [])
    return rounds


@cocotb.test()
async def test_readout_under_output_stall(dut):
    tb = await open_code(dut, "hgp16")
    problems = []
    rng = np.random.default_rng(3400 + tb.seed)
    await tb.driver.set_parameters(deadline=NO_DEADLINE, readout_limit=NO_LIMIT)

    # Rounds, a readout among them, and rounds after it, sent back to back
    shot = Shot(tb.code, rng)
    frames = []
    for number in range(3):
        shot.add_errors(0.02)
        frames.append((shot.round_beats(tb.model), 0, f"round {number}"))
    frames.append((tb.model.readout_beats(*shot.readout_data()), 1, "readout"))
    shot = Shot(tb.code, rng)
    for number in range(2):
        shot.add_errors(0.02)
        frames.append((shot.round_beats(tb.model), 0, f"round {number} after the readout"))

    runs = []
    for stalled in (False, True):
        tb.sink.set_random_stalls(0.3 if stalled else 1.0)
        first_beat = len(tb.sink.beats)
        count = expected_count(tb)
        for beats, tuser, label in frames:
            await tb.send_round(beats, tuser=tuser, label=f"{label}{' stalled' if stalled else ''}")
        await tb.scoreboard.wait_rounds(count + len(frames), READOUT_TIMEOUT)
        tb.sink.set_random_stalls(1.0)
        runs.append(lane_streams(tb.sink.beats[first_beat:]))
        readout_result = tb.scoreboard.results[-3]
        tb.log.info("%s run: %d rounds, readout %s, stalled %d cycles", "stalled" if stalled else "unstalled",
                    len(runs[-1]), describe(readout_result), readout_result.stall_cycles)

        # Clear the frame so the second run starts from the same state
        await tb.driver.command("FRAME_CLEAR")
        await tb.driver.wait_status("FRAME_CLEAR_BUSY", 0, STATUS_TIMEOUT)
        tb.model.clear_frame()
    if runs[0] != runs[1]:
        position = next((index for index, (a, b) in enumerate(zip(*runs)) if a != b), min(map(len, runs)))
        problems.append(f"stalled run differs from the unstalled run in round {position} ({len(runs[0])} and"
                        f" {len(runs[1])} rounds)")
    if not any(beat_kind(user) == KIND_READOUT for lanes in runs[0] for stream in lanes for _, user, _ in stream):
        problems.append("no parity beat in the runs")
    await probe(tb, "the stalled run", problems)
    finish(tb, problems, "readout under output stall")


async def heavy_round(tb, rng, label):
    # A dense syndrome keeps both lanes busy for many flips
    live = [(rng.random(tb.code.mz) < 0.4).astype(np.uint8), (rng.random(tb.code.mx) < 0.4).astype(np.uint8)]
    measured = [live[lane] ^ tb.model.frame_syndrome(lane) for lane in (0, 1)]
    return await tb.send_round(tb.model.syndrome_beats(*measured), label=label)


@cocotb.test()
async def test_load_and_frame_clear_around_readout(dut):
    tb = await open_code(dut, "hgp16")
    problems = []
    rng = np.random.default_rng(3600 + tb.seed)
    await tb.driver.set_parameters(deadline=NO_DEADLINE, readout_limit=NO_LIMIT, bp_iterations=0)
    walk = -(-tb.code.n // 8)
    operators = tb.operators

    for command in ("FRAME_CLEAR", "LOAD_REQUEST"):
        for when in ("buffered", "decoding"):
            label = f"{command} while a readout is {when}"
            count = expected_count(tb)
            shot = Shot(tb.code, rng)
            shot.add_errors(0.02)
            await answer(tb, shot.round_beats(tb.model), f"{label}: round before")
            count += 1
            if when == "buffered":
                await heavy_round(tb, rng, f"{label}: heavy round")
                frame = await tb.send_round(tb.model.readout_beats(*dense_data(tb.code, rng)), tuser=1,
                                            label=f"{label}: readout")
                busy = tb.scoreboard.rounds_checked < count + 1
                count += 2
            else:
                frame = await tb.send_round(tb.model.readout_beats(*dense_data(tb.code, rng)), tuser=1,
                                            label=f"{label}: readout")
                await tb.clock.wait(walk + 30)
                busy = tb.scoreboard.rounds_checked < count + 1
                count += 1
            await tb.driver.command(command)
            issued = tb.clock.cycle()
            if not busy:
                problems.append(f"{label}: setup, the readout was answered before the command")
            await tb.scoreboard.wait_rounds(count, READOUT_TIMEOUT)
            answered = tb.scoreboard.results[-1]
            tb.log.info("%s: command at %d, readout last beat %d, answered: %s", label, issued,
                        frame.record.last_cycle, describe(answered))
            if command == "FRAME_CLEAR":
                await tb.driver.wait_status("FRAME_CLEAR_BUSY", 0, STATUS_TIMEOUT)
                tb.model.clear_frame()
                await probe(tb, label, problems)
            else:
                # Reload with another subset of the operators and only nonzero
                # mask words, so that any stale word shows in the parities
                await tb.driver.wait_status("LOAD_MODE", 1, STATUS_TIMEOUT)
                first = 20 if when == "buffered" else 5
                subset = [operators[lane][first:first + 20] for lane in (0, 1)]
                await load_code(tb, tb.code, subset, with_bp=False, skip_zero=True, request=False)
                result = await readout(tb, dense_data(tb.code, rng), f"{label}: readout after the reload")
                tb.log.info("%s: readout on the reloaded code: %s", label, describe(result))
    finish(tb, problems, "load and frame clear around a readout")


@cocotb.test()
async def test_readout_limit_written_in_reception(dut):
    tb = await open_code(dut, "hgp16")
    problems = []
    rng = np.random.default_rng(3700 + tb.seed)
    walk = -(-tb.code.n // 8)
    source = tb.source
    saved = (source.gap_probability, source.gap_limit)
    source.gap_probability, source.gap_limit = 0.9, 12
    landed = 0
    try:
        for latched, written in ((NO_LIMIT, 1), (walk + 150, NO_LIMIT)):
            for index in range(3):
                await tb.driver.set_parameters(readout_limit=latched, deadline=NO_DEADLINE)
                data = dense_data(tb.code, rng)
                count = expected_count(tb) + 1
                label = f"limit {latched} latched, {written} written in reception {index}"
                sending = cocotb.start_soon(tb.send_round(tb.model.readout_beats(*data), tuser=1, label=label))
                await tb.clock.wait(1)
                record = tb.scoreboard.pending[-1].record
                await wait_cycles_until(tb, lambda: record.first_cycle is not None, 2000, "first readout beat")
                await tb.clock.wait(int(rng.integers(0, 4)))
                await tb.driver.set_parameters(readout_limit=written)
                inside = not record.done
                await sending
                await tb.scoreboard.wait_rounds(count, READOUT_TIMEOUT)
                result = tb.scoreboard.results[-1]
                tb.log.info("%s: first beat %d, last beat %d, write %s: %s", label, record.first_cycle,
                            record.last_cycle, "inside" if inside else "after the frame", describe(result))
                if not inside:
                    continue
                landed += 1
                if latched != NO_LIMIT and stops(result) != [STOP_READOUT_LIMIT, STOP_READOUT_LIMIT]:
                    problems.append(f"{label}: {describe(result)}, the latched limit did not stop the decode")
    finally:
        source.gap_probability, source.gap_limit = saved
    if not landed:
        problems.append("no READOUT_LIMIT write landed inside a readout frame")
    finish(tb, problems, "readout limit written in reception")


@cocotb.test()
async def test_operator_counts(dut):
    tb = await open_bench(dut, "readout")
    problems = []
    code = codes.named_code("hgp16")
    rng = np.random.default_rng(3800 + tb.seed)
    operators = logical_operators(code)
    k = operators[0].shape[0]
    extra = [rng.integers(0, 2, (64 - k, code.n)).astype(np.uint8) for _ in (0, 1)]
    cases = [
        ("no operators", None),
        ("37 operators", [operators[lane][:37] for lane in (0, 1)]),
        ("64 operators", [np.vstack([operators[lane], extra[lane]]) for lane in (0, 1)]),
    ]
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    for label, subset in cases:
        await load_code(tb, code, subset, with_bp=False)
        count = 0 if subset is None else subset[0].shape[0]
        stored = await tb.driver.read("NUM_LOGICALS")
        if stored != count:
            problems.append(f"{label}: NUM_LOGICALS reads {stored}")
        for index in range(2):
            shot = Shot(code, rng)
            shot.add_errors(0.02)
            await answer(tb, shot.round_beats(tb.model), f"{label}: round {index}")
            data = shot.readout_data() if index == 0 else dense_data(code, rng)
            result = await readout(tb, data, f"{label}: readout {index}")
            tb.log.info("%s readout %d: %s", label, index, describe(result))
            wanted = -(-count // 64)
            if len(result.parity[0]) != wanted or len(result.parity[1]) != wanted:
                problems.append(f"{label}: {len(result.parity[0])} and {len(result.parity[1])} parity beats,"
                                f" expected {wanted}")
    finish(tb, problems, "operator counts")


@cocotb.test()
async def test_readout_frame_length(dut):
    tb = await open_code(dut, "hgp16")
    problems = []
    rng = np.random.default_rng(3900 + tb.seed)
    shot = Shot(tb.code, rng)
    shot.add_errors(0.02)
    await answer(tb, shot.round_beats(tb.model), "round before")
    await tb.driver.write("ERRORS", 0x1FF)
    before = await counters(tb)
    beats = tb.model.readout_beats(*dense_data(tb.code, rng))
    syndrome_length = tb.model.expected_beats(0)
    wrong = [(beats[:-1], "short readout"), (beats + [beats[0]], "long readout"),
             (beats[:syndrome_length], "readout of a syndrome frame's length")]
    for frame_beats, label in wrong:
        result = await answer(tb, frame_beats, label, tuser=1)
        tb.log.info("%s (%d beats): %s", label, len(frame_beats), describe(result))
        if stops(result) != [STOP_FRAMING, STOP_FRAMING]:
            problems.append(f"{label}: {describe(result)}")
    after = await counters(tb)
    flags = await tb.driver.read("ERRORS")
    if after["FRAMING_ERRORS"] - before["FRAMING_ERRORS"] != len(wrong) or not flags >> FRAMING_FLAG & 1:
        problems.append(f"FRAMING_ERRORS rose by {after['FRAMING_ERRORS'] - before['FRAMING_ERRORS']},"
                        f" ERRORS 0x{flags:03x}")
    if after["READOUTS"] != before["READOUTS"] or flags >> READOUT_DONE & 1:
        problems.append(f"framing errors counted as readouts: READOUTS {before['READOUTS']} -> {after['READOUTS']}")

    # The frame is untouched, and a good readout still decodes
    await probe(tb, "the framing errors", problems)
    await readout(tb, shot.readout_data(), "good readout")
    finish(tb, problems, "readout frame length")


@cocotb.test()
async def test_readout_on_lean_build(dut):
    tb = await open_bench(dut)
    problems = []
    if tb.features["readout"] or tb.features["bp"] or tb.features["max_logicals"]:
        raise AssertionError(f"lean build expected, FEATURES report {tb.features}")
    code = codes.named_code("hgp8")
    rng = np.random.default_rng(4000 + tb.seed)

    # NUM_LOGICALS is stored and not checked, and the mask table answers SLVERR
    mask = (logical_mask_address(0, 0, 0), [1])
    await tb.driver.request_load()
    await tb.driver.write_geometry(code.n, code.mx, code.mz, None, 300)
    response = (await tb.tables_port.write_burst(*mask)).response
    if response != RESP_SLVERR:
        problems.append(f"logical mask word on the lean build answered {response}")
    await tb.driver.write_entries(code_table_writes(code), 16)
    status = await tb.driver.commit_load(expect_valid=False)
    stored = await tb.driver.read("NUM_LOGICALS")
    tb.log.info("lean load with NUM_LOGICALS 300: STATUS %s, NUM_LOGICALS reads %d",
                {name: value for name, value in status.items() if value}, stored)
    if not status["CODE_VALID"] or stored != 300:
        problems.append(f"lean commit with NUM_LOGICALS 300: STATUS {status}, NUM_LOGICALS {stored}")
    tb.model.load_code(code)
    tb.code = code

    # A readout of the right length is a framing error and leaves the frame
    shot = Shot(code, rng)
    shot.add_errors(0.03)
    await answer(tb, shot.round_beats(tb.model), "round before")
    result = await answer(tb, tb.model.readout_beats(*shot.readout_data()), "readout on the lean build", tuser=1)
    tb.log.info("readout on the lean build: %s", describe(result))
    if stops(result) != [STOP_FRAMING, STOP_FRAMING] or result.parity != [[], []]:
        problems.append(f"readout on the lean build: {describe(result)}")
    await probe(tb, "the readout", problems)
    finish(tb, problems, "readout on the lean build")


@cocotb.test()
async def test_reset_in_mid_readout(dut):
    tb = await open_code(dut, "hgp16")
    problems = []
    rng = np.random.default_rng(4100 + tb.seed)
    walk = -(-tb.code.n // 8)
    for phase in ("decoding", "parity beats stalled"):
        await tb.driver.set_parameters(deadline=NO_DEADLINE, readout_limit=NO_LIMIT)
        shot = Shot(tb.code, rng)
        shot.add_errors(0.02)
        await answer(tb, shot.round_beats(tb.model), f"{phase}: round before")
        if phase == "decoding":
            frame = await tb.send_round(tb.model.readout_beats(*dense_data(tb.code, rng)), tuser=1,
                                        label=f"{phase}: readout cut by reset")
            await tb.clock.wait(walk + 40)
            if tb.scoreboard.pending and frame is tb.scoreboard.pending[0]:
                tb.log.info("%s: reset %d cycles after the readout's last beat", phase,
                            tb.clock.cycle() - frame.record.last_cycle)
            else:
                problems.append(f"{phase}: setup, the readout was answered before the reset")
        else:
            tb.sink.stall_for(100000)
            await tb.send_round(tb.model.readout_beats(*shot.readout_data()), tuser=1,
                                label=f"{phase}: readout cut by reset")
            await wait_cycles_until(tb, lambda: int(dut.m_axis_cor_tvalid.value), 5000, "a waiting output beat")
            await tb.clock.wait(300)

        # Reset, then an access on every port in the first cycle after it
        problems += drop_scoreboard(tb)
        tb.sink.stall_until = -1
        problems += await hold_reset(tb, 10)
        tb.attach_scoreboard()
        saved = (tb.lite.delay_probability, tb.lite.ready_probability)
        tb.lite.delay_probability, tb.lite.ready_probability = 0.0, 1.0
        readout_length = 2 * -(-tb.code.n // 64)
        frame_task = cocotb.start_soon(tb.send_round([0] * readout_length, tuser=1,
                                                     label=f"{phase}: readout frame in the first cycle"))
        read_task = cocotb.start_soon(tb.lite.read(tb.driver.address_of("READOUTS")))
        await Timer(1, "ps")
        if not int(dut.s_axis_syn_tvalid.value) or not int(dut.s_axil_arvalid.value):
            problems.append(f"{phase}: setup, no transfer offered in the first cycle")
        data, response = await read_task
        tb.lite.delay_probability, tb.lite.ready_probability = saved
        await frame_task
        await tb.scoreboard.wait_rounds(1, ROUND_TIMEOUT)
        result = tb.scoreboard.results[-1]
        tb.log.info("%s: after reset READOUTS reads %d resp %d, first-cycle readout frame: %s", phase, data,
                    response, describe(result))
        if response != RESP_OKAY or data != 0:
            problems.append(f"{phase}: READOUTS after reset reads {data} resp {response}")
        if stops(result) != [STOP_NO_CODE, STOP_NO_CODE] or result.status[0].round_number != 0:
            problems.append(f"{phase}: readout frame after reset: {describe(result)}")
        limit = await tb.driver.read("READOUT_LIMIT")
        if limit != RESET_VALUES["READOUT_LIMIT"]:
            problems.append(f"{phase}: READOUT_LIMIT reads {limit} after reset")
        problems += await quiet_output(tb, 200, f"{phase}: after the reset")

        # Reload and read out again
        await load_code(tb, tb.code, tb.operators, with_bp=False)
        await tb.driver.set_parameters(deadline=NO_DEADLINE)
        shot = Shot(tb.code, rng)
        shot.add_errors(0.02)
        await answer(tb, shot.round_beats(tb.model), f"{phase}: round after reset")
        result = await readout(tb, shot.readout_data(), f"{phase}: readout after reset")
        tb.log.info("%s: readout after reset %s", phase, describe(result))
        if await tb.driver.read("READOUTS") != 1:
            problems.append(f"{phase}: READOUTS after one readout since reset reads {await tb.driver.read('READOUTS')}")
    finish(tb, problems, "reset in mid-readout")


# Loader


async def refused_load(tb, code, operators, extra, num_logicals=None, tables=True):
    # Without tables the commit also finds unwritten entries, so only a
    # load with every table tells a refusal for the violation alone
    await tb.driver.write("ERRORS", 0x1FF)
    if tables:
        status = await load_code(tb, code, operators, with_bp=False, num_logicals=num_logicals, extra=extra,
                                 expect_valid=False)
    else:
        await tb.driver.request_load()
        await tb.driver.write_geometry(code.n, code.mx, code.mz, (0, 0), num_logicals)
        for address, words in extra:
            await tb.driver.write_entry(address, words, 16)
        status = await tb.driver.commit_load(expect_valid=False)
    violation = await tb.driver.read("VIOLATION")
    flags = await tb.driver.read("ERRORS")
    return status, violation, flags


@cocotb.test()
async def test_loader_logical_masks(dut):
    tb = await open_bench(dut, "readout")
    problems = []
    code = codes.named_code("hgp16")
    operators = logical_operators(code)
    k = operators[0].shape[0]
    max_logicals = tb.features["max_logicals"]
    tb.log.info("build: MAX_LOGICALS %d, code k %d", max_logicals, k)
    if max_logicals != 64:
        problems.append(f"FEATURES bits 24:16 report MAX_LOGICALS {max_logicals}, the layout build has 64")

    # A mask bit at an operator >= k, on the Z lane
    qubit = 7
    word = mask_words(operators[1])[qubit][0] | 1 << (k + 3)
    bad = [(logical_mask_address(1, qubit, 0), [word])]
    status, violation, flags = await refused_load(tb, code, operators, bad)
    wanted = 1 << 31 | 1 << 30 | VIOLATION_TABLE_EXTENDED << 28 | VIOLATION_LOGICAL << 24 | SUB_LOGICAL << 18 | qubit * 4
    tb.log.info("mask bit at operator %d: STATUS %s VIOLATION 0x%08x (expected 0x%08x)", k + 3,
                {name: value for name, value in status.items() if value}, violation, wanted)
    if status["CODE_VALID"] or not status["COMMIT_REFUSED"] or violation != wanted or not flags >> COMMIT_REFUSED & 1:
        problems.append(f"mask bit above k: STATUS {status}, VIOLATION 0x{violation:08x}, expected 0x{wanted:08x}")

    # A mask word of a qubit >= n, below MAX_QUBITS, on the X lane
    bad = [(logical_mask_address(0, code.n + 5, 0), [1])]
    status, violation, flags = await refused_load(tb, code, operators, bad, num_logicals=k, tables=False)
    wanted = (1 << 31 | VIOLATION_TABLE_EXTENDED << 28 | VIOLATION_ENTRY_RANGE << 24 | SUB_LOGICAL << 18
              | (code.n + 5) * 4)
    tb.log.info("mask word of qubit %d: VIOLATION 0x%08x (expected 0x%08x)", code.n + 5, violation, wanted)
    if status["CODE_VALID"] or not status["COMMIT_REFUSED"] or violation != wanted:
        problems.append(f"mask qubit >= n: STATUS {status}, VIOLATION 0x{violation:08x}, expected 0x{wanted:08x}")

    # NUM_LOGICALS above MAX_LOGICALS is refused at commit for its geometry
    status, violation, flags = await refused_load(tb, code, operators, [], num_logicals=max_logicals + 1,
                                                  tables=False)
    tb.log.info("NUM_LOGICALS %d: STATUS %s VIOLATION 0x%08x", max_logicals + 1,
                {name: value for name, value in status.items() if value}, violation)
    if status["CODE_VALID"] or not status["BAD_GEOMETRY"] or status["UNWRITTEN"] or violation:
        problems.append(f"NUM_LOGICALS {max_logicals + 1}: STATUS {status}, VIOLATION 0x{violation:08x}")

    # Words outside the build answer SLVERR, and NUM_LOGICALS is a geometry register
    await tb.driver.request_load()
    await tb.driver.write("NUM_LOGICALS", k)
    outside = [(logical_mask_address(0, 3, max_logicals // 64), "word above MAX_LOGICALS"),
               (logical_mask_address(1, tb.size["max_qubits"], 0), "qubit at MAX_QUBITS")]
    for address, label in outside:
        response = (await tb.tables_port.write_burst(address, [1])).response
        if response != RESP_SLVERR:
            problems.append(f"mask {label} answered {response}, expected SLVERR")
    response = await tb.driver.write("NUM_LOGICALS", 3, expect_response=None)
    if response != RESP_SLVERR or await tb.driver.read("NUM_LOGICALS") != k:
        problems.append(f"NUM_LOGICALS written after a table word answered {response}")
    violation = await tb.driver.read("VIOLATION")
    if violation:
        problems.append(f"SLVERR words recorded a violation 0x{violation:08x}")

    # A good load decodes a readout
    await load_code(tb, code, operators, with_bp=False)
    response = await tb.driver.write("NUM_LOGICALS", 1, expect_response=None)
    if response != RESP_SLVERR:
        problems.append(f"NUM_LOGICALS written outside load mode answered {response}")
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    rng = np.random.default_rng(4200 + tb.seed)
    shot = Shot(code, rng)
    shot.add_errors(0.02)
    await answer(tb, shot.round_beats(tb.model), "round after the refused loads")
    result = await readout(tb, shot.readout_data(), "readout after the refused loads")
    tb.log.info("readout after the refused loads: %s", describe(result))
    finish(tb, problems, "loader logical masks")
