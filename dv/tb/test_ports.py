# Register, table port and handshake tests

import os

import cocotb
import numpy as np

from bfm import BURST_FIXED, RESP_OKAY, RESP_SLVERR
from driver import ERROR_BITS, REGISTERS, RESET_VALUES, default_parameters, table_address
from env import Testbench, code_table_writes
from model import codes, tables
from run import BUILDS
from test_corners import (
    LOAD_TIMEOUT,
    NO_DEADLINE,
    ROUND_TIMEOUT,
    decode,
    describe,
    expected_count,
    finish,
    live_pattern,
    measured_beats,
    pattern_with_flips,
    read_counters,
    stops,
    switch_model,
    zero_pattern,
)

BURST_WRAP = 2
IDLE_BIT = 1 << 6

FIELD_MASKS = {
    "FLIP_CAP": 0x7FF,
    "DEADLINE": 0xFFFF,
    "BP_ITERATIONS": 0x1F,
    "BP_SCALE": 0xF,
    "BP_PRIOR": 0x7F,
    "BP_RESERVE": 0xFFFF,
    "READOUT_LIMIT": 0xFFFF,
    "IRQ_ENABLE": 0x1FF,
}
GEOMETRY_MASKS = {"NUM_QUBITS": 0xFFF, "X_GENERATORS": 0x7FF, "Z_GENERATORS": 0x7FF, "BP_BEATS": 0x01FF01FF,
                  "NUM_LOGICALS": 0x1FF}
READ_ONLY = ("ID", "FEATURES", "SIZE", "STATUS", "VIOLATION", "ROUNDS", "OVERRUNS", "DEADLINE_STOPS",
             "FRAMING_ERRORS", "NO_CODE_ROUNDS", "READOUTS", "READOUT_LIMIT_STOPS")
UNMAPPED = (0x0C, 0x1C, 0x6C, 0xA0, 0xC0, 0xFC)
UNALIGNED = (0x01, 0x22, 0x43)


def build_parameters(tb):
    name = os.environ.get("BOL_BUILD")
    if name in BUILDS:
        return BUILDS[name]
    raise AssertionError(f"BOL_BUILD is {name!r}, the expected build values are unknown")


def quick_lite(tb):
    tb.lite.delay_probability = 0.0
    tb.lite.ready_probability = 1.0


async def start_bench(dut):
    tb = Testbench(dut)
    await tb.start()
    quick_lite(tb)
    return tb


async def clear_errors(tb):
    await tb.driver.write("ERRORS", 0x1FF)


async def try_commit(tb, timeout_cycles=5000):
    # Tell a fresh refusal from an old one by the ERRORS flag
    await clear_errors(tb)
    await tb.driver.command("LOAD_COMMIT")
    start = tb.clock.cycle()
    while tb.clock.cycle() - start < timeout_cycles:
        status = await tb.driver.status()
        errors_flags = await tb.driver.read("ERRORS")
        if status["CODE_VALID"]:
            return True, status
        if errors_flags & (1 << ERROR_BITS["COMMIT_REFUSED"]):
            return False, status
    raise AssertionError("LOAD_COMMIT neither accepted nor refused")


async def write_entries(tb, writes):
    await tb.driver.write_entries(list(writes), 16)


def entry_of(writes, address):
    return next(words for entry_address, words in writes if entry_address == address)


# Register file


@cocotb.test()
async def test_register_reset_values(dut):
    tb = await start_bench(dut)
    build = build_parameters(tb)
    problems = []

    # Every mapped register
    for name, (address, access) in REGISTERS.items():
        data, response = await tb.lite.read(address)
        if name in RESET_VALUES:
            expected = RESET_VALUES[name]
        elif name == "FEATURES":
            expected = None
            fields = (data & 1, data >> 1 & 1, data >> 2 & 1, data >> 4 & 7, data >> 8 & 0xFF, data >> 3 & 1)
            wanted = (build["HAS_BP"], build["HAS_READOUT"], build.get("HAS_WINDOW", 1), build["NUM_ENGINES"])
            if fields[:4] != wanted or data & ~0xFF7F or fields[4] == 0 or fields[5] != build.get("HAS_SOFT", 0):
                problems.append(f"FEATURES 0x{data:08x}, build {build}")
        else:
            expected = build["MAX_QUBITS"] | build["MAX_GENS"] << 16
        tb.log.info("%-15s 0x%02x %-4s reads 0x%08x resp %d", name, address, access, data, response)
        if response != RESP_OKAY:
            problems.append(f"{name} read answered {response}")
        if name == "STATUS":
            tb.log.info("STATUS after reset: IDLE %d", data >> 6 & 1)
            data &= ~IDLE_BIT
        if expected is not None and data != expected:
            problems.append(f"{name} reads 0x{data:08x} after reset, expected 0x{expected:08x}")

    # Unmapped and unaligned addresses
    for address in UNMAPPED + UNALIGNED:
        data, response = await tb.lite.read(address)
        kind = "unaligned" if address in UNALIGNED else "unmapped"
        if response != RESP_SLVERR or data != 0:
            problems.append(f"{kind} read 0x{address:02x}: data 0x{data:08x} resp {response}, expected 0 SLVERR")
    tb.log.info("checked %d mapped and %d unmapped addresses", len(REGISTERS), len(UNMAPPED + UNALIGNED))
    if int(dut.irq.value):
        problems.append("irq high after reset")
    if problems:
        raise AssertionError("register reset values: " + "; ".join(problems))


@cocotb.test()
async def test_register_access(dut):
    tb = await start_bench(dut)
    problems = []

    async def expect_read(name, expected, label):
        value = await tb.driver.read(name)
        if value != expected:
            problems.append(f"{label}: {name} reads 0x{value:08x}, expected 0x{expected:08x}")

    # Read-write fields, masks and byte strobes
    for name, mask in FIELD_MASKS.items():
        await tb.driver.write(name, 0xFFFFFFFF)
        await expect_read(name, 16 if name == "BP_ITERATIONS" else mask, "all ones")
        await tb.driver.write(name, 0)
        await expect_read(name, 0, "zero")
        for lane_byte in range(4):
            value = 0x0D0C0B0A if name != "BP_ITERATIONS" else 0x0F0F0F0F
            await tb.driver.write(name, value, strobe=1 << lane_byte)
            expected = value & (0xFF << 8 * lane_byte) & mask
            await expect_read(name, expected, f"strobe byte {lane_byte}")
            await tb.driver.write(name, 0)
        await tb.driver.write(name, 0x12345678, strobe=0)
        await expect_read(name, 0, "strobe 0")
    for value, stored in ((15, 15), (16, 16), (17, 16), (31, 16)):
        await tb.driver.write("BP_ITERATIONS", value)
        await expect_read("BP_ITERATIONS", stored, f"BP_ITERATIONS {value}")
    await tb.driver.set_parameters(**default_parameters())
    await tb.driver.write("IRQ_ENABLE", 0)
    tb.log.info("read-write fields checked")

    # Read-only registers ignore writes with OKAY
    for name in READ_ONLY:
        before = await tb.driver.read(name)
        response = await tb.lite.write(REGISTERS[name][0], 0xFFFFFFFF)
        if response != RESP_OKAY:
            problems.append(f"write to read-only {name} answered {response}")
        await expect_read(name, before, "after a write to a read-only register")
    await expect_read("CONTROL", 0, "CONTROL read")

    # Unmapped writes
    for address in UNMAPPED:
        response = await tb.lite.write(address, 0xFFFFFFFF)
        if response != RESP_SLVERR:
            problems.append(f"write to unmapped 0x{address:02x} answered {response}")
    tb.log.info("read-only and unmapped writes checked")

    # Geometry outside load mode
    for name in GEOMETRY_MASKS:
        response = await tb.lite.write(REGISTERS[name][0], 0x55)
        if response != RESP_SLVERR:
            problems.append(f"{name} write outside load mode answered {response}")
        await expect_read(name, 0, "geometry write outside load mode")

    # Geometry in load mode until the first table word
    await tb.driver.request_load()
    for name, mask in GEOMETRY_MASKS.items():
        await tb.driver.write(name, 0xFFFFFFFF)
        await expect_read(name, mask, "geometry in load mode")
        await tb.driver.write(name, 0x30)
    result = await tb.tables_port.write_burst(table_address(0, 0, 0), [0x0101])
    if result.response != RESP_OKAY:
        problems.append(f"first table word answered {result.response}")
    for name in GEOMETRY_MASKS:
        response = await tb.lite.write(REGISTERS[name][0], 0x20)
        if response != RESP_SLVERR:
            problems.append(f"{name} write after the first table word answered {response}")
        await expect_read(name, 0x30, "geometry write after the first table word")

    # LOAD_REQUEST in load mode restarts the clear
    await tb.driver.command("LOAD_REQUEST")
    await tb.driver.wait_status("LOAD_MODE", 1, LOAD_TIMEOUT)
    response = await tb.lite.write(REGISTERS["NUM_QUBITS"][0], 0x40)
    if response != RESP_OKAY:
        problems.append(f"geometry write after a second LOAD_REQUEST answered {response}")
    tb.log.info("geometry access checked")

    # Commands: only the lowest of bits 0 to 2 acts
    tb.attach_scoreboard()
    tb.code = codes.named_code("hgp8")
    await tb.load_code(tb.code, models=[tb.model])
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    rng = np.random.default_rng(20 + tb.seed)
    live, _ = pattern_with_flips(tb, rng, 3, 2)
    await decode(tb, live, "frame bits")
    await tb.driver.write("CONTROL", 0b0110)
    status = await tb.driver.status()
    if status["FRAME_CLEAR_BUSY"] or not status["CODE_VALID"]:
        problems.append(f"LOAD_COMMIT with FRAME_CLEAR outside load mode changed STATUS: {status}")
    await tb.clock.wait(20)
    result = await decode(tb, zero_pattern(tb.code), "probe after LOAD_COMMIT with FRAME_CLEAR")
    if stops(result) != [0, 0]:
        problems.append(f"frame changed by an ignored FRAME_CLEAR: {describe(result)}")

    # FRAME_CLEAR with COUNTER_CLEAR: both act
    await decode(tb, live, "frame bits again")
    await tb.driver.write("CONTROL", 0b1100)
    await tb.driver.wait_status("FRAME_CLEAR_BUSY", 0)
    tb.model.clear_frame()
    counters = await read_counters(tb)
    if any(counters.values()):
        problems.append(f"counters after COUNTER_CLEAR: {counters}")
    result = await decode(tb, zero_pattern(tb.code), "probe after FRAME_CLEAR")
    if stops(result) != [0, 0]:
        problems.append(f"probe after FRAME_CLEAR: {describe(result)}")
    finish(tb, problems, "register access")


@cocotb.test()
async def test_errors_irq_counters(dut):
    tb = await start_bench(dut)
    tb.attach_scoreboard()
    problems = []

    async def flags():
        return await tb.driver.read("ERRORS")

    async def irq_level():
        await tb.clock.wait(2)
        return int(dut.irq.value)

    # NO_CODE flag, enable and W1C
    await tb.send_round([1, 2], label="no code")
    await tb.scoreboard.wait_rounds(1, ROUND_TIMEOUT)
    value = await flags()
    if value != 1 << ERROR_BITS["NO_CODE"]:
        problems.append(f"ERRORS 0x{value:02x} after a no-code frame")
    if await irq_level():
        problems.append("irq high with IRQ_ENABLE 0")
    await tb.driver.write("IRQ_ENABLE", 1 << ERROR_BITS["NO_CODE"])
    if not await irq_level():
        problems.append("irq low with NO_CODE set and enabled")
    await tb.driver.write("IRQ_ENABLE", 0xFF & ~(1 << ERROR_BITS["NO_CODE"]))
    if await irq_level():
        problems.append("irq high with NO_CODE set but not enabled")
    await tb.driver.write("ERRORS", 0)
    if await flags() != value:
        problems.append("writing zero to ERRORS changed it")
    await tb.driver.write("ERRORS", 1 << ERROR_BITS["NO_CODE"])
    if await flags() or await irq_level():
        problems.append("ERRORS or irq still set after W1C")
    tb.log.info("NO_CODE flag, irq and W1C checked")

    # COMMIT_REFUSED and VIOLATION flags
    await tb.driver.write("IRQ_ENABLE", 0xFF)
    await tb.driver.request_load()
    await tb.driver.write_geometry(20, 10, 12)
    bad = tables.generator_words([], [])
    await tb.tables_port.write_burst(table_address(0, 0, 1), bad)
    accepted, _ = await try_commit(tb)
    value = await flags()
    expected = 1 << ERROR_BITS["COMMIT_REFUSED"] | 1 << ERROR_BITS["VIOLATION"]
    if accepted or value & expected != expected:
        problems.append(f"ERRORS 0x{value:02x} after a violation and a refused commit")
    if not await irq_level():
        problems.append("irq low with enabled flags set")
    await clear_errors(tb)

    # FRAMING and DEADLINE flags with a code
    tb.code = codes.named_code("hgp8")
    await tb.load_code(tb.code, models=[tb.model])
    base = await read_counters(tb)
    count = expected_count(tb)
    await tb.send_round(measured_beats(tb.model, zero_pattern(tb.code))[:-1], label="short frame")
    await tb.scoreboard.wait_rounds(count + 1, ROUND_TIMEOUT)
    rng = np.random.default_rng(30 + tb.seed)
    live, _ = pattern_with_flips(tb, rng, 4, 3)
    await tb.driver.set_parameters(deadline=tb.features["guard"])
    result = await decode(tb, live, "deadline at the guard")
    tb.log.info("deadline at the guard: %s", describe(result))
    counters = await read_counters(tb)
    value = await flags()
    expected = 1 << ERROR_BITS["FRAMING"] | 1 << ERROR_BITS["DEADLINE"]
    if value != expected:
        problems.append(f"ERRORS 0x{value:02x} after a framing error and deadline stops, expected 0x{expected:02x}")
    wanted = {"ROUNDS": 2, "OVERRUNS": 0, "DEADLINE_STOPS": 2, "FRAMING_ERRORS": 1, "NO_CODE_ROUNDS": 0}
    if any(counters[name] - base[name] != wanted[name] for name in wanted):
        problems.append(f"counters {counters} from {base}, expected increments {wanted}")
    await clear_errors(tb)

    # OVERRUN flag: heavy rounds under a long stall fill both buffers
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    frames = []
    tb.sink.stall_for(4000)
    count = expected_count(tb)

    async def sender():
        for index in range(6):
            live_heavy, _ = pattern_with_flips(tb, rng, 20, 6)
            frames.append(await tb.send_round(measured_beats(tb.model, live_heavy), label=f"heavy {index}"))

    task = cocotb.start_soon(sender())
    await tb.scoreboard.wait_rounds(count + 6, ROUND_TIMEOUT + 4000)
    await task
    held = sum(1 for frame in frames if frame.record.first_cycle > frame.record.first_offer_cycle)
    counters = await read_counters(tb)
    value = await flags()
    tb.log.info("overrun: %d of 6 frames held at their first beat, OVERRUNS %d", held, counters["OVERRUNS"])
    if not 1 <= counters["OVERRUNS"] <= held or not value & 1 << ERROR_BITS["OVERRUN"]:
        problems.append(f"OVERRUNS {counters['OVERRUNS']} with {held} frames held, ERRORS 0x{value:02x}")

    # COUNTER_CLEAR zeroes all seven, flags stay
    await tb.driver.command("COUNTER_CLEAR")
    counters = await read_counters(tb)
    if any(counters.values()):
        problems.append(f"counters after COUNTER_CLEAR: {counters}")
    if not await flags() & 1 << ERROR_BITS["OVERRUN"]:
        problems.append("COUNTER_CLEAR cleared ERRORS")
    await clear_errors(tb)
    if await irq_level():
        problems.append("irq high with ERRORS clear")
    if await flags() & 0xC0:
        problems.append("reserved BP_FAULT or READOUT_DONE flag set")
    finish(tb, problems, "errors, irq and counters")


# Table port


@cocotb.test()
async def test_table_port_errors(dut):
    tb = await start_bench(dut)
    build = build_parameters(tb)
    code = codes.named_code("hgp8")
    writes = code_table_writes(code)
    target = table_address(0, 0, 5)
    words = entry_of(writes, target)
    problems = []

    async def expect_response(label, address, data, expected, **options):
        result = await tb.tables_port.write_burst(address, data, **options)
        tb.log.info("%s: response %d", label, result.response)
        if result.response != expected:
            problems.append(f"{label}: response {result.response}, expected {expected}")

    # Outside load mode
    await expect_response("entry before any load", target, words, RESP_SLVERR)

    # Everything but one entry, then bad bursts carrying that entry
    await tb.driver.request_load()
    await tb.driver.write_geometry(code.n, code.mx, code.mz)
    await write_entries(tb, [(address, data) for address, data in writes if address != target])
    padded = words + [0] * 5
    await expect_response("FIXED burst", target, words, RESP_SLVERR, burst=BURST_FIXED)
    await expect_response("WRAP burst", target, padded, RESP_SLVERR, burst=BURST_WRAP)
    await expect_response("awsize 2", target, words, RESP_SLVERR, size=2)
    await expect_response("unaligned address", target + 4, words, RESP_SLVERR)
    await expect_response("one strobe not 0xFF", target, words, RESP_SLVERR, strobes=[0xFF] * 10 + [0x7F])
    await expect_response("reserved table", 3 << 18, words[:4], RESP_SLVERR)
    await expect_response("generator entry at MAX_GENS", table_address(0, 0, build["MAX_GENS"]), words,
                          RESP_SLVERR)
    await expect_response("check entry at MAX_GENS", table_address(1, 1, build["MAX_GENS"]), [0] * 5,
                          RESP_SLVERR)
    await expect_response("qubit entry at MAX_QUBITS", table_address(0, 2, build["MAX_QUBITS"]), [0] * 3,
                          RESP_SLVERR)
    await expect_response("generator word 11", table_address(0, 0, 5, 11), [0], RESP_SLVERR)
    await expect_response("check word 5", table_address(1, 1, 3, 5), [0], RESP_SLVERR)
    await expect_response("qubit word 3", table_address(0, 2, 7, 3), [0], RESP_SLVERR)
    violation = await tb.driver.read("VIOLATION")
    if violation:
        problems.append(f"dropped beats recorded VIOLATION 0x{violation:08x}")

    # Nothing above wrote the entry
    accepted, status = await try_commit(tb)
    if accepted or not status["UNWRITTEN"]:
        problems.append(f"commit after dropped bursts: accepted {accepted}, STATUS {status}")

    # A burst past the last word writes the entry and answers SLVERR
    await expect_response("16-beat burst over an 11-word entry", target, padded, RESP_SLVERR)
    accepted, status = await try_commit(tb)
    if not accepted:
        problems.append(f"commit refused after the entry was written: {status}")
    tb.log.info("commit after the padded burst: accepted %s", accepted)

    # Outside load mode again, then decoding against the model
    await expect_response("entry after the commit", target, entry_of(writes, table_address(0, 0, 6)), RESP_SLVERR)
    tb.attach_scoreboard()
    tb.model.load_code(code)
    tb.code = code
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    gen_qubits = [int(q) for q in np.flatnonzero(code.hx[5])]
    for index, qubit in enumerate(gen_qubits[:4]):
        await decode(tb, live_pattern(code, [qubit], [qubit]), f"error on generator 5 qubit {qubit}")
    finish(tb, problems, "table port errors")


def violation_cases():
    # (label, lane, table, entry, words), geometry n 20, mX 10, mZ 12
    generator = tables.generator_words
    cases = [
        ("weight 0", 0, 0, 1, generator([], [])),
        ("weight 9", 0, 0, 1, [9] + [0] * 10),
        ("17 adjacent checks", 0, 0, 2, [2 | 17 << 8, 1 << 16] + [0] * 9),
        ("qubit index n", 0, 0, 3, generator([0, 20], [(0, 1)])),
        ("adjacent check index 12", 0, 0, 4, generator([0, 1], [(12, 1)])),
        ("zero mask", 0, 0, 4, generator([0, 1], [(0, 0)])),
        ("mask above the weight", 0, 0, 4, generator([0, 1], [(0, 4)])),
        ("slot in nine masks", 0, 0, 5, generator([0], [(check, 1) for check in range(9)])),
        ("check lists 17 generators", 0, 1, 2, [17, 0, 0, 0, 0]),
        ("generator index 10", 0, 1, 2, tables.check_words([10])),
        ("qubit lists 9 checks", 0, 2, 6, [9, 0, 0]),
        ("qubit check index 12", 0, 2, 6, tables.qubit_words([12])),
        ("generator entry at mX", 0, 0, 10, generator([0], [(0, 1)])),
        ("check entry at mZ", 0, 1, 12, tables.check_words([0])),
        ("qubit entry at n", 0, 2, 20, tables.qubit_words([0])),
        ("Z lane check index 10", 1, 0, 3, generator([0, 1], [(10, 1)])),
        ("Z lane generator index 12", 1, 1, 3, tables.check_words([12])),
        ("weight 9 and 17 checks", 0, 0, 2, [9 | 17 << 8] + [0] * 10),
    ]
    return cases


async def read_violation(tb, response_cycle, limit=64):
    # The interface gives no latency from the write response to VIOLATION, so
    # poll for a while and report how long it took
    while True:
        value = await tb.driver.read("VIOLATION")
        delay = tb.clock.cycle() - response_cycle
        if value or delay > limit:
            return value, delay


@cocotb.test()
async def test_violation_kinds(dut):
    tb = await start_bench(dut)
    geometry = (20, 10, 12)
    problems = []
    kinds_seen = set()

    async def fresh_load():
        await tb.driver.request_load()
        await tb.driver.write_geometry(*geometry)

    # One violation per load
    for label, lane, table, entry, words in violation_cases():
        await fresh_load()
        num_gens, num_checks = (geometry[1], geometry[2]) if lane == 0 else (geometry[2], geometry[1])
        kind = tables.entry_violation(table, entry, words, geometry[0], num_gens, num_checks)
        expected = tables.violation_register(lane, table, kind, entry)
        result = await tb.tables_port.write_burst(table_address(lane, table, entry), words)
        value, delay = await read_violation(tb, result.response_cycle)
        status = await tb.driver.status()
        tb.log.info("%s: kind %d, VIOLATION 0x%08x after %d cycles, expected 0x%08x", label, kind, value, delay,
                    expected)
        kinds_seen.add(kind)
        if result.response != RESP_OKAY:
            problems.append(f"{label}: response {result.response}")
        if value != expected or not status["VIOLATION"]:
            problems.append(
                f"{label}: VIOLATION 0x{value:08x}, expected 0x{expected:08x},"
                f" STATUS.VIOLATION {status['VIOLATION']}"
            )

    # Word order: a word that does not continue the entry
    await fresh_load()
    await tb.tables_port.write_burst(table_address(0, 0, 2, 0), [2 | 1 << 8])
    result = await tb.tables_port.write_burst(table_address(0, 0, 2, 2), [0])
    value, _ = await read_violation(tb, result.response_cycle)
    expected = tables.violation_register(0, 0, tables.VIOLATION_WORD_ORDER, 2)
    tb.log.info("word order: VIOLATION 0x%08x, expected 0x%08x", value, expected)
    kinds_seen.add(tables.VIOLATION_WORD_ORDER)
    if value != expected:
        problems.append(f"word order: VIOLATION 0x{value:08x}, expected 0x{expected:08x}")

    # Later violations keep the first, and a commit is refused
    await tb.tables_port.write_burst(table_address(0, 1, 1), [17, 0, 0, 0, 0])
    if await tb.driver.read("VIOLATION") != expected:
        problems.append("a later violation replaced the first")
    accepted, status = await try_commit(tb)
    if accepted or not status["COMMIT_REFUSED"]:
        problems.append(f"commit with a violation recorded: accepted {accepted}, STATUS {status}")

    # The next request clears the record
    await tb.driver.command("LOAD_REQUEST")
    await tb.driver.wait_status("LOAD_MODE", 1, LOAD_TIMEOUT)
    value = await tb.driver.read("VIOLATION")
    status = await tb.driver.status()
    if value or status["VIOLATION"] or status["COMMIT_REFUSED"]:
        problems.append(f"after LOAD_REQUEST: VIOLATION 0x{value:08x}, STATUS {status}")
    missing = sorted(set(range(1, 12)) - kinds_seen)
    tb.log.info("violation kinds exercised: %s", sorted(kinds_seen))
    if missing:
        problems.append(f"kinds never exercised: {missing}")
    if problems:
        raise AssertionError("violation kinds: " + "; ".join(problems))


@cocotb.test()
async def test_commit_refusals(dut):
    tb = await start_bench(dut)
    build = build_parameters(tb)
    code = codes.named_code("hgp8")
    writes = code_table_writes(code)
    problems = []

    # Bad geometry
    await tb.driver.request_load()
    for geometry in ((0, code.mx, code.mz), (code.n, 0, code.mz), (build["MAX_QUBITS"] + 1, code.mx, code.mz),
                     (code.n, code.mx, build["MAX_GENS"] + 1)):
        await tb.driver.write_geometry(*geometry)
        accepted, status = await try_commit(tb)
        tb.log.info("geometry %s: accepted %s, BAD_GEOMETRY %d", geometry, accepted, status["BAD_GEOMETRY"])
        if accepted or not status["BAD_GEOMETRY"] or not status["COMMIT_REFUSED"] or not status["LOAD_MODE"]:
            problems.append(f"geometry {geometry}: accepted {accepted}, STATUS {status}")

    # One entry missing in each table
    await tb.driver.write_geometry(code.n, code.mx, code.mz)
    missing = [table_address(0, 0, code.mx - 1), table_address(1, 1, 0), table_address(0, 2, code.n - 1)]
    await write_entries(tb, [(address, data) for address, data in writes if address not in missing])
    for index, address in enumerate(missing):
        accepted, status = await try_commit(tb)
        tb.log.info("%d entries missing: accepted %s, UNWRITTEN %d", len(missing) - index, accepted,
                    status["UNWRITTEN"])
        if accepted or not status["UNWRITTEN"] or status["BAD_GEOMETRY"]:
            problems.append(f"{len(missing) - index} entries missing: accepted {accepted}, STATUS {status}")
        await write_entries(tb, [(address, entry_of(writes, address))])
    accepted, status = await try_commit(tb)
    if not accepted or status["LOAD_MODE"]:
        problems.append(f"complete code refused: STATUS {status}")

    # The committed code decodes
    tb.attach_scoreboard()
    tb.model.load_code(code)
    tb.code = code
    rng = np.random.default_rng(40 + tb.seed)
    for index in range(5):
        live, _ = pattern_with_flips(tb, rng, 3, 1)
        await decode(tb, live, f"round {index}")
    finish(tb, problems, "commit refusals")


@cocotb.test()
async def test_commit_after_last_entry(dut):
    tb = await start_bench(dut)
    code = codes.named_code("hgp8")
    writes = code_table_writes(code)
    last_address, last_words = writes[-1]
    problems = []

    # Last entry breaks a limit, LOAD_COMMIT issued as soon as its burst is answered
    await tb.driver.request_load()
    await tb.driver.write_geometry(code.n, code.mx, code.mz)
    await write_entries(tb, writes[:-1])
    bad_words = [9] + list(last_words[1:])
    result = await tb.tables_port.write_burst(last_address, bad_words)
    await clear_errors(tb)
    await tb.driver.command("LOAD_COMMIT")
    delay = tb.clock.cycle() - result.response_cycle
    tb.log.info("LOAD_COMMIT written %d cycles after the bad entry's response", delay)
    await tb.clock.wait(50)
    status = await tb.driver.status()
    if status["CODE_VALID"] or not status["COMMIT_REFUSED"]:
        problems.append(f"commit right after a violating last entry: STATUS {status}")

    # Same with a good last entry on a fresh load
    await tb.driver.request_load()
    await tb.driver.write_geometry(code.n, code.mx, code.mz)
    await write_entries(tb, writes[:-1])
    result = await tb.tables_port.write_burst(last_address, last_words)
    await tb.driver.command("LOAD_COMMIT")
    delay = tb.clock.cycle() - result.response_cycle
    tb.log.info("LOAD_COMMIT written %d cycles after the last entry's response", delay)
    await tb.clock.wait(50)
    status = await tb.driver.status()
    if not status["CODE_VALID"] or status["COMMIT_REFUSED"]:
        problems.append(f"commit right after a good last entry: STATUS {status}")

    # The code decodes
    tb.attach_scoreboard()
    tb.model.load_code(code)
    tb.code = code
    rng = np.random.default_rng(45 + tb.seed)
    for index in range(3):
        live, _ = pattern_with_flips(tb, rng, 3, 1)
        await decode(tb, live, f"round {index}")
    finish(tb, problems, "commit after last entry")


def with_garbage(address, words, rng):
    # Fill every bit the entry format leaves unnamed, and every slot at or
    # above the entry's count, with random values
    table = (address >> 18) & 3
    words = list(words)

    def noise(bits):
        return int(rng.integers(0, 1 << bits))

    if table == 0:
        weight = words[0] & 0xF
        count = words[0] >> 8 & 0x1F
        words[0] |= noise(4) << 4 | noise(51) << 13
        for slot in range(8):
            word, shift = 1 + slot // 4, 16 * (slot % 4)
            if slot >= weight:
                words[word] |= noise(11) << shift
            words[word] |= noise(5) << (shift + 11)
        for slot in range(16):
            word, shift = 3 + slot // 2, 32 * (slot % 2)
            if slot >= count:
                words[word] |= noise(10) << shift | noise(8) << (shift + 16)
            words[word] |= noise(6) << (shift + 10) | noise(8) << (shift + 24)
    else:
        count_bits, slots, width = (5, 16, 10) if table == 1 else (4, 8, 10)
        count = words[0] & ((1 << count_bits) - 1)
        words[0] |= noise(64 - count_bits) << count_bits
        for slot in range(slots):
            word, shift = 1 + slot // 4, 16 * (slot % 4)
            if slot >= count:
                words[word] |= noise(width) << shift
            words[word] |= noise(16 - width) << (shift + width)
    return [word & (1 << 64) - 1 for word in words]


@cocotb.test()
async def test_table_garbage_ignored(dut):
    tb = await start_bench(dut)
    code = codes.named_code("hgp8")
    writes = code_table_writes(code)
    rng = np.random.default_rng(55 + tb.seed)
    problems = []

    # An entry left incomplete counts as unwritten
    await tb.driver.request_load()
    await tb.driver.write_geometry(code.n, code.mx, code.mz)
    partial_address, partial_words = writes[7]
    await write_entries(tb, [(address, words) for address, words in writes if address != partial_address])
    await tb.tables_port.write_burst(partial_address, partial_words[:5])
    other_address, other_words = writes[8]
    await tb.tables_port.write_burst(other_address, other_words)
    accepted, status = await try_commit(tb)
    tb.log.info("commit with an entry cut short by another word 0: accepted %s, UNWRITTEN %d", accepted,
                status["UNWRITTEN"])
    if accepted or not status["UNWRITTEN"]:
        problems.append(f"an incomplete entry counted as written: STATUS {status}")

    # Every entry again with garbage in unnamed bits and unused slots, some
    # first written with another entry's content
    await tb.driver.request_load()
    await tb.driver.write_geometry(code.n, code.mx, code.mz)
    noisy = [(address, with_garbage(address, words, rng)) for address, words in writes]
    decoys = [(noisy[index][0], noisy[index + 1][1]) for index in range(0, len(noisy) - 1, 9)
              if (noisy[index][0] >> 18) == (noisy[index + 1][0] >> 18)]
    await write_entries(tb, decoys)
    await write_entries(tb, tb.driver.shuffled_entries(noisy))
    value = await tb.driver.read("VIOLATION")
    accepted, status = await try_commit(tb)
    tb.log.info("garbage load: %d entries, %d written twice, VIOLATION 0x%08x, accepted %s", len(noisy),
                len(decoys), value, accepted)
    if value or not accepted:
        problems.append(f"garbage in unnamed bits or unused slots: VIOLATION 0x{value:08x}, STATUS {status}")

    # The code decodes as the clean one
    tb.attach_scoreboard()
    tb.model.load_code(code)
    tb.code = code
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    for index in range(12):
        live, _ = pattern_with_flips(tb, rng, int(rng.integers(1, 6)), 1)
        await decode(tb, live, f"round {index} on the noisy tables")
    finish(tb, problems, "table garbage ignored")


@cocotb.test()
async def test_clear_then_first_burst(dut):
    tb = await start_bench(dut)
    build = build_parameters(tb)
    tb.attach_scoreboard()
    tb.code = codes.named_code("hgp8")
    await tb.load_code(tb.code, models=[tb.model])
    rng = np.random.default_rng(50 + tb.seed)
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    live, _ = pattern_with_flips(tb, rng, 3, 2)
    await decode(tb, live, "round before the reload")
    problems = []

    # Sample awready every cycle
    ready_log = []

    async def monitor():
        while True:
            await tb.clock.edge
            ready_log.append((tb.clock.cycle(), int(dut.s_axi_awready.value)))

    sampler = cocotb.start_soon(monitor())

    # Request, wait for the clear, then hold a burst ready for the first awready
    writes = code_table_writes(tb.code)
    first_address, first_words = writes[0]
    tb.tables_port.address_delay_probability = 0.0
    await tb.driver.command("LOAD_REQUEST")
    await tb.driver.wait_status("CLEAR_BUSY", 1, LOAD_TIMEOUT)
    seen_busy = tb.clock.cycle()
    valid_start = seen_busy + 1
    result = await tb.tables_port.write_burst(first_address, first_words)
    sampler.cancel()
    status = await tb.driver.status()
    during = [ready for cycle, ready in ready_log if valid_start <= cycle < result.address_cycle]
    low_run = [cycle for cycle, ready in ready_log if cycle <= result.address_cycle and not ready]
    tb.log.info(
        "clear seen at cycle %d, burst address taken at %d, awready low for %d sampled cycles, response %d",
        seen_busy,
        result.address_cycle,
        len(low_run),
        result.response,
    )
    if any(during):
        problems.append("awready rose during the clear without taking the held burst")
    if result.response != RESP_OKAY:
        problems.append(f"first burst after the clear answered {result.response}")
    if not status["LOAD_MODE"]:
        problems.append(f"first burst accepted outside load mode: {status}")
    if result.address_cycle - seen_busy > build["MAX_QUBITS"] + 16:
        problems.append(f"clear ran {result.address_cycle - seen_busy} cycles, limit {build['MAX_QUBITS'] + 16}")

    # Rest of the code on the same geometry, then decoding reads the first entry back
    await write_entries(tb, writes[1:])
    accepted, status = await try_commit(tb)
    if not accepted:
        problems.append(f"commit refused after the first burst: {status}")
    switch_model(tb, tb.code)
    for qubit in np.flatnonzero(tb.code.hx[0])[:4]:
        await decode(tb, live_pattern(tb.code, [int(qubit)], []), f"error on generator 0 qubit {qubit}")
    finish(tb, problems, "clear then first burst")


# Handshakes


class HandshakeMonitor:
    # Check that every output valid holds with its payload until taken
    def __init__(self, tb, dut):
        self.tb = tb
        self.problems = []
        self.channels = {
            "correction": (dut.m_axis_cor_tvalid, dut.m_axis_cor_tready,
                           [dut.m_axis_cor_tdata, dut.m_axis_cor_tuser, dut.m_axis_cor_tlast]),
            "register write response": (dut.s_axil_bvalid, dut.s_axil_bready, [dut.s_axil_bresp]),
            "register read data": (dut.s_axil_rvalid, dut.s_axil_rready, [dut.s_axil_rdata, dut.s_axil_rresp]),
            "table write response": (dut.s_axi_bvalid, dut.s_axi_bready, [dut.s_axi_bresp, dut.s_axi_bid]),
        }
        self.transfers = {name: 0 for name in self.channels}
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        previous = {}
        while True:
            await self.tb.clock.edge
            for name, (valid, ready, payload) in self.channels.items():
                # Payload may be unknown while valid is low, so read it only with valid
                valid_now = int(valid.value)
                now = (valid_now, int(ready.value), [int(signal.value) for signal in payload] if valid_now else None)
                before = previous.get(name)
                if before is not None and before[0] and not before[1]:
                    if (not now[0] or now[2] != before[2]) and len(self.problems) < 10:
                        cycle = self.tb.clock.cycle()
                        self.problems.append(f"{name}: valid or payload changed before the transfer at cycle {cycle}")
                if now[0] and now[1]:
                    self.transfers[name] += 1
                previous[name] = now

    def stop(self):
        self.task.cancel()


@cocotb.test()
async def test_random_handshakes(dut):
    tb = Testbench(dut)
    await tb.start()
    monitor = HandshakeMonitor(tb, dut)
    problems = []

    # Random timing on every port
    tb.lite.delay_probability = 0.8
    tb.lite.delay_limit = 6
    tb.lite.ready_probability = 0.3
    tb.tables_port.address_delay_probability = 0.8
    tb.tables_port.data_gap_probability = 0.5
    tb.tables_port.delay_limit = 6
    tb.tables_port.ready_probability = 0.3
    tb.source.gap_probability = 0.5
    tb.source.gap_limit = 5
    tb.sink.set_random_stalls(0.3)

    # Load through short random bursts
    tb.attach_scoreboard()
    tb.code = codes.named_code("hgp8")
    await tb.load_code(tb.code, models=[tb.model], max_burst=4)

    # Register traffic beside the rounds
    register_checks = [0]

    async def register_traffic():
        rng = np.random.default_rng(60 + tb.seed)
        while True:
            identity = await tb.driver.read("ID")
            if identity != RESET_VALUES["ID"]:
                problems.append(f"ID read 0x{identity:08x} under traffic")
            value = int(rng.integers(0, 1 << 32))
            await tb.driver.write("BP_PRIOR", value)
            stored = await tb.driver.read("BP_PRIOR")
            if stored != value & 0x7F:
                problems.append(f"BP_PRIOR wrote 0x{value:08x}, read 0x{stored:08x}")
            await tb.driver.read("STATUS")
            register_checks[0] += 1

    traffic = cocotb.start_soon(register_traffic())

    # Streamed rounds with a growing error
    rng = np.random.default_rng(70 + tb.seed)
    data = [np.zeros(tb.code.n, dtype=np.uint8), np.zeros(tb.code.n, dtype=np.uint8)]
    count = expected_count(tb)
    rounds = 40
    for index in range(rounds):
        for lane in (0, 1):
            data[lane] ^= (rng.random(tb.code.n) < 0.02).astype(np.uint8)
        pattern = live_pattern(tb.code, np.flatnonzero(data[0]), np.flatnonzero(data[1]))
        await tb.send_round(measured_beats(tb.model, pattern), label=f"random round {index}")
        if (index + 1) % 10 == 0:
            tb.log.info("random handshakes: %d of %d rounds sent, %d answered", index + 1, rounds,
                        tb.scoreboard.rounds_checked)
    await tb.scoreboard.wait_rounds(count + rounds, 200000)
    traffic.cancel()
    await tb.clock.wait(50)
    monitor.stop()
    tb.log.info("transfers: %s, register loops %d", monitor.transfers, register_checks[0])
    problems += monitor.problems
    if any(value == 0 for value in monitor.transfers.values()):
        problems.append(f"some channel never transferred: {monitor.transfers}")
    finish(tb, problems, "random handshakes")
