# Top-level tests of soft measurement reliabilities

import cocotb
import numpy as np
from cocotb.triggers import Event, Timer

from bfm import RESP_OKAY, FrameRecord
from driver import (ERROR_BITS, LLR_CLASSES, LLR_RESET, RESET_VALUES, default_parameters, logical_operators,
                    reset_llr_table)
from env import Testbench
from model import codes, errors
from scoreboard import STOP_DEADLINE, STOP_FRAMING, STOP_NO_CODE, STOP_ZERO, SentFrame
from test_corners import send_paused_frame
from test_host_edges import timed_write
from test_readout import describe, load_code, plan_load, stops
from test_reset import drop_scoreboard, hold_reset, quiet_output

# Every test runs on the layout build, which has BP, readout and soft
TEST_BUILDS = {
    "test_soft_registers": "bp",
    "test_soft_costs_no_cycle": "bp",
    "test_soft_framing_errors": "bp",
    "test_soft_written_at_first_beat": "bp",
    "test_table_applied_at_first_beat": "bp",
    "test_soft_written_during_frame": "bp",
    "test_soft_round_taken_at_once": "bp",
    "test_soft_frames_back_to_back": "bp",
    "test_soft_every_class": "bp",
    "test_soft_no_code": "bp",
    "test_readout_between_soft_rounds": "bp",
    "test_soft_across_code_loads": "bp",
    "test_soft_window_and_clear": "bp",
    "test_soft_deadline_and_reserve_cuts": "bp",
    "test_reset_in_mid_soft_frame": "bp",
}

LANES = ("X", "Z")
NO_DEADLINE = 0xFFFF
ROUND_TIMEOUT = 40000
READOUT_TIMEOUT = 90000
CLEAR_TIMEOUT = 2000
WRITE_LEAD = 12
FIRST_BEAT_OFFSETS = (-3, -1, 0, 1, 3)
SOFT_BIT = 3

# A table that spreads the classes over the whole range, class 0 with no pull
SPREAD_TABLE = [0, 2, 4, 6, 9, 12, 16, 20, 26, 32, 40, 50, 64, 80, 100, 127]

# A table whose low classes leave BP nothing to pass
WEAK_TABLE = [0] * 8 + [127] * 8


# Bench and frames


def require_soft(tb):
    if not (tb.features["bp"] and tb.features.get("soft")):
        raise AssertionError(f"test needs a build with BP and soft reliabilities, FEATURES report {tb.features}")


async def open_soft(dut, name="hgp8", operators=False):
    code = codes.named_code(name)
    ops = logical_operators(code) if operators else None
    tb = Testbench(dut)
    await tb.start(keep=lambda: plan_load(tb, code, ops, True)[0])
    require_soft(tb)
    tb.attach_scoreboard()
    await load_code(tb, code, ops, with_bp=True)
    return tb


def seeded(tb, salt):
    return np.random.default_rng(100000 * salt + tb.seed)


def random_classes(tb, rng, low=0, high=LLR_CLASSES):
    return [rng.integers(low, high, tb.code.mz).astype(np.uint8), rng.integers(low, high, tb.code.mx).astype(np.uint8)]


def flat_classes(tb, value):
    return [np.full(tb.code.mz, value, dtype=np.uint8), np.full(tb.code.mx, value, dtype=np.uint8)]


def random_live(tb, rng, density):
    return [(rng.random(tb.code.mz) < density).astype(np.uint8), (rng.random(tb.code.mx) < density).astype(np.uint8)]


def hard_beats(tb, live):
    measured = [np.asarray(live[lane], dtype=np.uint8) ^ tb.model.frame_syndrome(lane) for lane in (0, 1)]
    return tb.model.syndrome_beats(*measured)


def soft_beats(tb, live, classes):
    # Offset the wanted live syndrome by the model's frame, then append the classes
    return hard_beats(tb, live) + tb.model.class_beats(*classes)


def hard_length(tb):
    return tb.model.expected_beats(0)


def expected_count(tb):
    return tb.scoreboard.rounds_checked + len(tb.scoreboard.pending)


async def answer(tb, beats, label, tuser=0, timeout=ROUND_TIMEOUT):
    count = expected_count(tb) + 1
    await tb.send_round(beats, tuser=tuser, label=label)
    await tb.scoreboard.wait_rounds(count, timeout)
    return tb.scoreboard.results[-1]


async def probe(tb, label, problems):
    # A zero live syndrome against the model's frame, sent in the current mode
    live = [np.zeros(tb.code.mz, dtype=np.uint8), np.zeros(tb.code.mx, dtype=np.uint8)]
    soft = tb.driver.parameters.get("soft", 0)
    beats = soft_beats(tb, live, flat_classes(tb, 0)) if soft else hard_beats(tb, live)
    result = await answer(tb, beats, f"probe after {label}")
    if stops(result) != [STOP_ZERO, STOP_ZERO]:
        problems.append(f"probe after {label}: {describe(result)}, the frames differ")
    return result


async def set_table(tb, table):
    await tb.driver.set_llr_table(table)
    active = await tb.driver.read_llr()
    if active != list(table):
        raise AssertionError(f"LLR_TABLE reads {active} after the apply, written {list(table)}")


async def frame_clear(tb, models=None):
    await tb.driver.command("FRAME_CLEAR")
    await tb.driver.wait_status("FRAME_CLEAR_BUSY", 0, CLEAR_TIMEOUT)
    for model in models or [tb.model]:
        model.clear_frame()


def prediction_key(prediction):
    # What the ports show of a prediction: per lane the stop, BP's work and the qubits
    if prediction.kind not in ("decode", "readout"):
        return prediction.kind
    return tuple((lane.stop, lane.bp_iterations, tuple(lane.qubits())) for lane in prediction.lanes)


def differs(tb, beats, params, other_beats, other_params, tuser=0):
    model = tb.model
    return prediction_key(model.predict(beats, tuser, params)) != prediction_key(
        model.predict(other_beats, tuser, other_params))


def soft_parameters(tb, **changes):
    return dict(tb.driver.snapshot_parameters(), **changes)


def finish(tb, problems, name):
    tb.scoreboard.finish()
    if problems:
        raise AssertionError(f"{name}: {len(problems)} problems, first: " + "; ".join(problems[:6]))
    tb.log.info("%s: passed, %d rounds checked", name, tb.scoreboard.rounds_checked)


def sensitive_pattern(tb, rng, table, density=0.15, tries=200, other=None):
    # A live syndrome and classes whose decode depends on the classes: under
    # table it differs from the same round with every class at 15 (or from
    # other(classes), when given)
    params = soft_parameters(tb, soft=1, llr_table=list(table))
    for _ in range(tries):
        live = random_live(tb, rng, density)
        classes = random_classes(tb, rng)
        beats = soft_beats(tb, live, classes)
        alternative = other(classes) if other is not None else flat_classes(tb, 15)
        if differs(tb, beats, params, soft_beats(tb, live, alternative), params):
            return live, classes
    raise AssertionError(f"no pattern in {tries} draws whose decode depends on its classes")


# Registers


@cocotb.test()
async def test_soft_registers(dut):
    tb = Testbench(dut)
    await tb.start()
    require_soft(tb)
    driver = tb.driver
    problems = []

    async def expect(name, wanted, label):
        value = await driver.read(name)
        if value != wanted:
            problems.append(f"{label}: {name} reads 0x{value:08x}, expected 0x{wanted:08x}")

    # FEATURES bit 3 and the reset values
    features = await driver.read("FEATURES")
    tb.log.info("FEATURES 0x%08x, soft bit %d", features, features >> SOFT_BIT & 1)
    if not features >> SOFT_BIT & 1:
        problems.append(f"FEATURES 0x{features:08x} without bit 3 on a build with soft")
    for name in ("SOFT", "LLR_SHADOW0", "LLR_SHADOW1", "LLR_SHADOW2", "LLR_SHADOW3", "LLR_TABLE0", "LLR_TABLE1",
                 "LLR_TABLE2", "LLR_TABLE3"):
        await expect(name, RESET_VALUES[name], "after reset")

    # SOFT takes bit 0 under strobe 0 only
    await driver.set_soft(1)
    await expect("SOFT", 1, "SOFT written 1")
    await driver.set_soft(0xFFFFFFFE)
    await expect("SOFT", 0, "SOFT written 0xFFFFFFFE")
    await driver.set_soft(0xFFFFFFFF)
    await expect("SOFT", 1, "SOFT written all ones")
    await driver.write("SOFT", 0, strobe=0xE)
    await expect("SOFT", 1, "SOFT written 0 without strobe 0")
    await driver.set_soft(0)
    await expect("SOFT", 0, "SOFT written 0")

    # Shadow entries, bit 7 of each byte, byte strobes per entry
    await driver.write("LLR_SHADOW1", 0xFFFFFFFF)
    await expect("LLR_SHADOW1", 0x7F7F7F7F, "shadow written all ones")
    await driver.write("LLR_SHADOW2", 0x00000000)
    await expect("LLR_SHADOW2", 0, "shadow written zero")
    for byte in range(4):
        await driver.write("LLR_SHADOW0", (0x11 + byte) << 8 * byte, strobe=1 << byte)
    await expect("LLR_SHADOW0", 0x14131211, "shadow entries written one byte at a time")
    await driver.write("LLR_SHADOW3", 0x12345678, strobe=0)
    await expect("LLR_SHADOW3", 0x7F7F7F7F, "shadow written without strobes")
    for name in ("LLR_TABLE0", "LLR_TABLE1", "LLR_TABLE2"):
        await expect(name, 0x7F7F7F7F, "active table before the apply")

    # Active table is read-only and changes only at LLR_APPLY
    for register in range(4):
        response = await tb.lite.write(0x90 + 4 * register, 0x01020304)
        if response != RESP_OKAY:
            problems.append(f"write to LLR_TABLE{register} answered {response}")
    await expect("LLR_TABLE0", 0x7F7F7F7F, "active table after a write to it")
    driver.llr_shadow = [0x11, 0x12, 0x13, 0x14] + [127] * 4 + [0] * 4 + [127] * 4
    await driver.apply_llr()
    active = await driver.read_llr()
    if active != driver.llr_shadow:
        problems.append(f"LLR_TABLE reads {active} after LLR_APPLY, shadow {driver.llr_shadow}")

    # LLR_APPLY acts together with COUNTER_CLEAR
    await set_table(tb, SPREAD_TABLE)
    await driver.write_llr_shadow(WEAK_TABLE)
    await driver.apply_llr("COUNTER_CLEAR")
    active = await driver.read_llr()
    shadow = await driver.read_llr("LLR_SHADOW")
    if active != WEAK_TABLE or shadow != WEAK_TABLE:
        problems.append(f"LLR_APPLY with COUNTER_CLEAR: table {active}, shadow {shadow}, expected {WEAK_TABLE}")
    tb.log.info("active table after LLR_APPLY with COUNTER_CLEAR: %s", active)

    # Back to reset values
    await set_table(tb, reset_llr_table())
    if problems:
        raise AssertionError("soft registers: " + "; ".join(problems[:6]))
    tb.log.info("soft registers: passed")


# Soft costs no cycle


async def hard_and_soft_passes(tb, rounds, label, problems):
    # Send the same rounds hard, soft under the reset table, and soft under a
    # table of all 127 applied over another, from a clear frame each time
    passes = []
    rng = seeded(tb, 3)
    classes = [random_classes(tb, rng) for _ in rounds]
    settings = (("hard", 0, None), ("soft, reset table", 1, None), ("soft, all 127 applied", 1, [LLR_RESET] * 16))
    for name, soft, table in settings:
        await frame_clear(tb)
        if table is not None:
            await set_table(tb, SPREAD_TABLE)
            await set_table(tb, table)
        await tb.driver.set_soft(soft)
        results = []
        for index, measured in enumerate(rounds):
            beats = tb.model.syndrome_beats(*measured)
            if soft:
                beats += tb.model.class_beats(*classes[index])
            results.append(await answer(tb, beats, f"{label} {name} round {index}"))
        passes.append((name, results))
    await tb.driver.set_soft(0)

    # Same beats, same stops and the same cycles used
    _, reference = passes[0]
    for name, results in passes[1:]:
        for index, (hard, soft) in enumerate(zip(reference, results)):
            for lane in (0, 1):
                first, second = hard.status[lane], soft.status[lane]
                same = (first is not None and second is not None and hard.lane_beats[lane] == soft.lane_beats[lane]
                        and (first.flips, first.seeded, first.bp_iterations, first.stop, first.cycles)
                        == (second.flips, second.seeded, second.bp_iterations, second.stop, second.cycles))
                if not same:
                    problems.append(f"{label} round {index} {LANES[lane]}: hard "
                                    f"{first.describe() if first else 'missing'}, {name} "
                                    f"{second.describe() if second else 'missing'}")
    cycles = [[status.cycles for result in results for status in result.status] for _, results in passes]
    tb.log.info("%s: %d rounds in each of %d passes, cycles used per pass %s, mean %.1f", label, len(rounds),
                len(passes), [sum(values) for values in cycles], sum(cycles[0]) / len(cycles[0]))


@cocotb.test()
async def test_soft_costs_no_cycle(dut):
    tb = await open_soft(dut, "hgp16")
    problems = []
    rng = seeded(tb, 2)
    await tb.driver.set_parameters(deadline=NO_DEADLINE)

    # Rounds of accumulating data errors, at W = 1 and at W = 2
    data = [np.zeros(tb.code.n, dtype=np.uint8), np.zeros(tb.code.n, dtype=np.uint8)]
    rounds = []
    for _ in range(8):
        for lane in (0, 1):
            data[lane] ^= errors.iid_errors(tb.code.n, 0.01, rng).astype(np.uint8)
        rounds.append(errors.measured_syndromes(tb.code, data[0], data[1]))
    await hard_and_soft_passes(tb, rounds, "W 1", problems)
    await tb.write_window(2)
    await hard_and_soft_passes(tb, rounds, "W 2", problems)
    await tb.write_window(1)
    await frame_clear(tb)
    finish(tb, problems, "soft costs no cycle")


# Framing


@cocotb.test()
async def test_soft_framing_errors(dut):
    tb = await open_soft(dut, "hgp8")
    problems = []
    rng = seeded(tb, 4)
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    await set_table(tb, SPREAD_TABLE)
    await tb.driver.set_soft(1)
    before = await tb.driver.read("FRAMING_ERRORS")
    await tb.driver.write("ERRORS", 0xFFFF)

    # Good soft round, then one beat short, one beat long and hard-length
    # frames, each followed by good soft rounds, so that each buffer gets a
    # good frame after a broken one
    live, classes = sensitive_pattern(tb, rng, SPREAD_TABLE)
    await answer(tb, soft_beats(tb, live, classes), "good soft round")
    broken = 0
    for name in ("short", "long", "hard length"):
        live, classes = sensitive_pattern(tb, rng, SPREAD_TABLE)
        beats = soft_beats(tb, live, classes)
        if name == "short":
            beats = beats[:-1]
        elif name == "long":
            beats = beats + [int(rng.integers(0, 1 << 63))]
        else:
            beats = beats[:hard_length(tb)]
        result = await answer(tb, beats, f"soft frame {name}")
        broken += 1
        if stops(result) != [STOP_FRAMING, STOP_FRAMING]:
            problems.append(f"soft frame {name} ({len(beats)} beats): {describe(result)}, expected FRAMING")
        tb.log.info("soft frame %s, %d beats: %s", name, len(beats), describe(result))
        await probe(tb, f"soft frame {name}", problems)
        for index in range(2):
            live, classes = sensitive_pattern(tb, rng, SPREAD_TABLE)
            await answer(tb, soft_beats(tb, live, classes), f"good soft round {index} after the {name} frame")

    # Counter and flag
    after = await tb.driver.read("FRAMING_ERRORS")
    flags = await tb.driver.read("ERRORS")
    tb.log.info("FRAMING_ERRORS rose by %d, ERRORS 0x%03x", after - before, flags)
    if after - before != broken or not flags >> ERROR_BITS["FRAMING"] & 1:
        problems.append(f"FRAMING_ERRORS rose by {after - before}, {broken} broken frames sent, ERRORS 0x{flags:03x}")
    await tb.driver.set_soft(0)
    finish(tb, problems, "soft framing errors")


# Latching of SOFT and the table (R32)


async def timed_frame(tb, beats, parameters, label, first_edge):
    frame = SentFrame(list(beats), 0, parameters, label=label)
    frame.record = FrameRecord(frame.beats, 0)
    tb.scoreboard.expect(frame)

    async def send():
        await tb.clock.wait_until(first_edge - 1)
        await tb.source.send_frame(frame.beats, 0, record=frame.record)

    return frame, cocotb.start_soon(send())


async def write_latency(tb, name, value):
    start = tb.clock.cycle() + WRITE_LEAD
    _, _, response_cycle = await timed_write(tb, name, value, start)
    return response_cycle - start


@cocotb.test()
async def test_soft_written_at_first_beat(dut):
    tb = await open_soft(dut, "hgp8")
    problems = []
    reached = set()
    rng = seeded(tb, 5)
    await set_table(tb, SPREAD_TABLE)
    await tb.driver.set_soft(0)
    latency = await write_latency(tb, "SOFT", 0)

    # A soft-length frame decodes if it latched SOFT = 1, else it is a framing error
    for old, new in ((0, 1), (1, 0)):
        for offset in FIRST_BEAT_OFFSETS:
            await tb.driver.set_soft(old)
            await tb.driver.wait_status("IDLE")
            live, classes = sensitive_pattern(tb, rng, SPREAD_TABLE)
            beats = soft_beats(tb, live, classes)
            label = f"SOFT {old} -> {new}, first beat {offset:+d} from BVALID"
            start = tb.clock.cycle() + WRITE_LEAD
            first_edge = start + latency + offset
            index = expected_count(tb)
            frame, sending = await timed_frame(tb, beats, tb.driver.snapshot_parameters(), label, first_edge)
            _, _, response_cycle = await timed_write(tb, "SOFT", new, start)
            await sending
            tb.driver.parameters["soft"] = new
            latched = new if frame.record.first_cycle >= response_cycle else old
            frame.parameters = dict(frame.parameters, soft=latched)
            reached.add(frame.record.first_cycle - response_cycle)
            await tb.scoreboard.wait_rounds(index + 1, ROUND_TIMEOUT)
            result = tb.scoreboard.results[index]
            tb.log.info("%s: first beat %+d from BVALID, latched %d: %s", label,
                        frame.record.first_cycle - response_cycle, latched, describe(result))
            framing = stops(result) == [STOP_FRAMING, STOP_FRAMING]
            if framing != (latched == 0):
                problems.append(f"{label}: {describe(result)}, expected SOFT {latched} in force")
            await tb.driver.set_soft(1)
            await probe(tb, label, problems)
    for offset in (-1, 0, 1):
        if offset not in reached:
            problems.append(f"first beat never landed {offset:+d} cycles from BVALID")
    await tb.driver.set_soft(0)
    finish(tb, problems, "SOFT written at a first beat")


@cocotb.test()
async def test_table_applied_at_first_beat(dut):
    tb = await open_soft(dut, "hgp8")
    problems = []
    reached = set()
    rng = seeded(tb, 6)
    await tb.driver.set_soft(1)
    apply_value = 1 << 4
    latency = await write_latency(tb, "CONTROL", 0)
    tables = (SPREAD_TABLE, WEAK_TABLE)
    for old, new in (tables, tables[::-1]):
        for offset in FIRST_BEAT_OFFSETS:
            await set_table(tb, old)
            await tb.driver.write_llr_shadow(new)
            await tb.driver.wait_status("IDLE")

            # A round whose decode tells the two tables apart
            old_params = soft_parameters(tb, llr_table=list(old))
            new_params = soft_parameters(tb, llr_table=list(new))
            for _ in range(200):
                live = random_live(tb, rng, 0.15)
                beats = soft_beats(tb, live, random_classes(tb, rng))
                if differs(tb, beats, old_params, beats, new_params):
                    break
            else:
                raise AssertionError("no round tells the two tables apart")
            label = f"table {'spread' if old is SPREAD_TABLE else 'weak'} -> other, first beat {offset:+d}"
            start = tb.clock.cycle() + WRITE_LEAD
            first_edge = start + latency + offset
            index = expected_count(tb)
            frame, sending = await timed_frame(tb, beats, old_params, label, first_edge)
            _, _, response_cycle = await timed_write(tb, "CONTROL", apply_value, start)
            await sending
            tb.driver.parameters["llr_table"] = list(new)
            latched = new if frame.record.first_cycle >= response_cycle else old
            frame.parameters = dict(frame.parameters, llr_table=list(latched))
            reached.add(frame.record.first_cycle - response_cycle)
            await tb.scoreboard.wait_rounds(index + 1, ROUND_TIMEOUT)
            result = tb.scoreboard.results[index]
            tb.log.info("%s: first beat %+d from BVALID, latched the %s table: %s", label,
                        frame.record.first_cycle - response_cycle, "new" if latched is new else "old",
                        describe(result))
            if result.errors:
                problems.append(f"{label}: {result.errors[0]}")
            active = await tb.driver.read_llr()
            if active != list(new):
                problems.append(f"{label}: LLR_TABLE reads {active} after the apply")
    for offset in (-1, 0, 1):
        if offset not in reached:
            problems.append(f"first beat never landed {offset:+d} cycles from BVALID")
    await tb.driver.set_soft(0)
    await set_table(tb, reset_llr_table())
    finish(tb, problems, "table applied at a first beat")


@cocotb.test()
async def test_soft_written_during_frame(dut):
    tb = await open_soft(dut, "hgp8")
    problems = []
    rng = seeded(tb, 7)
    await set_table(tb, SPREAD_TABLE)
    await tb.driver.set_soft(1)

    # Frames held after their first beats while SOFT, the shadow and the
    # apply are written; each frame keeps what it latched at its first beat
    cases = ("SOFT 1 -> 0", "shadow only", "shadow and apply", "SOFT 0 -> 1")
    for name in cases:
        soft = 0 if name == "SOFT 0 -> 1" else 1
        await tb.driver.set_soft(soft)
        await set_table(tb, SPREAD_TABLE)
        live, classes = sensitive_pattern(tb, rng, SPREAD_TABLE)
        beats = soft_beats(tb, live, classes)
        resume = Event()
        paused = Event()
        sending = cocotb.start_soon(send_paused_frame(tb, beats, 1, resume, f"held frame, {name}", paused))
        await paused.wait()
        if name == "SOFT 1 -> 0":
            await tb.driver.set_soft(0)
        elif name == "SOFT 0 -> 1":
            await tb.driver.set_soft(1)
        else:
            await tb.driver.write_llr_shadow(WEAK_TABLE)
            if name == "shadow and apply":
                await tb.driver.apply_llr()
        resume.set()
        await sending
        await tb.scoreboard.wait_rounds(expected_count(tb), ROUND_TIMEOUT)
        result = tb.scoreboard.results[-1]
        tb.log.info("held frame, %s during the frame: %s", name, describe(result))
        wanted_framing = soft == 0
        if (stops(result) == [STOP_FRAMING, STOP_FRAMING]) != wanted_framing:
            problems.append(f"{name} during a frame: {describe(result)}")

        # The next frame takes the new values
        soft_now = tb.driver.parameters.get("soft", 0)
        live, classes = sensitive_pattern(tb, rng, tb.driver.parameters.get("llr_table", reset_llr_table()))
        beats = soft_beats(tb, live, classes) if soft_now else hard_beats(tb, live)
        result = await answer(tb, beats, f"frame after {name}")
        tb.log.info("frame after %s: %s", name, describe(result))
    await tb.driver.set_soft(0)
    finish(tb, problems, "SOFT and the table written during a frame")


# Class store order (R28) and buffers


@cocotb.test()
async def test_soft_round_taken_at_once(dut):
    tb = await open_soft(dut, "hgp8")
    problems = []
    rng = seeded(tb, 8)
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    await set_table(tb, SPREAD_TABLE)
    await tb.driver.set_soft(1)
    tb.source.gap_probability = 0.0
    params = soft_parameters(tb)

    # Each frame's last soft beat (the Z lane's last checks) differs from
    # the last beats of the two frames before, and the decode depends on it
    last_checks = slice(16 * ((tb.code.mx - 1) // 16), tb.code.mx)
    variants = [0, 15, 7]
    sent = []
    sensitive = 0
    for index in range(12):
        for _ in range(200):
            live = random_live(tb, rng, 0.2)
            classes = random_classes(tb, rng)
            classes[1][last_checks] = variants[index % 3]
            beats = soft_beats(tb, live, classes)
            stale = []
            for back in (1, 2):
                if index >= back:
                    other = [classes[0].copy(), classes[1].copy()]
                    other[1][last_checks] = sent[-back][1][last_checks]
                    stale.append(soft_beats(tb, live, other))
            if all(differs(tb, beats, params, other, params) for other in stale):
                sensitive += 1
                break
        sent.append(classes)
        await tb.driver.wait_status("IDLE")
        result = await answer(tb, beats, f"soft round {index} taken at once")
        frame = tb.scoreboard.results[-1].frame
        tb.log.info("soft round %d, last class %d, beats at %d to %d: %s", index, variants[index % 3],
                    frame.record.first_cycle, frame.record.last_cycle, describe(result))
    tb.log.info("%d of 12 rounds decode differently with an older frame's last soft beat", sensitive)
    if sensitive < 6:
        problems.append(f"only {sensitive} of 12 rounds depend on their last soft beat, the case is weak")
    await tb.driver.set_soft(0)
    finish(tb, problems, "soft rounds taken at once")


@cocotb.test()
async def test_soft_frames_back_to_back(dut):
    tb = await open_soft(dut, "hgp16")
    problems = []
    rng = seeded(tb, 9)
    await tb.driver.set_parameters(deadline=NO_DEADLINE, bp_iterations=16)
    await set_table(tb, SPREAD_TABLE)
    await tb.driver.set_soft(1)
    tb.source.gap_probability = 0.0

    # Groups of three frames back to back: the first decodes a heavy round
    # while the next two fill both round buffers, each with its own classes
    data = [np.zeros(tb.code.n, dtype=np.uint8), np.zeros(tb.code.n, dtype=np.uint8)]
    held = 0
    for group in range(4):
        frames = []
        for index in range(3):
            rate = 0.03 if index == 0 else 0.01
            for lane in (0, 1):
                data[lane] ^= errors.iid_errors(tb.code.n, rate, rng).astype(np.uint8)
            measured = errors.measured_syndromes(tb.code, data[0], data[1])
            classes = random_classes(tb, rng)
            beats = tb.model.syndrome_beats(*measured) + tb.model.class_beats(*classes)
            frames.append(await tb.send_round(beats, label=f"group {group} frame {index}"))
        await tb.scoreboard.wait_rounds(expected_count(tb), ROUND_TIMEOUT)
        results = tb.scoreboard.results[-3:]
        waits = [frame.record.first_cycle - frame.record.first_offer_cycle for frame in frames]
        held += sum(1 for value in waits if value > 0)
        tb.log.info("group %d: first beats held %s cycles, frame 2 ended %d cycles before frame 0's status; %s",
                    group, waits, results[0].status_cycles[1] - frames[2].record.last_cycle,
                    " | ".join(describe(result) for result in results))
        if results[0].status_cycles[1] < frames[2].record.last_cycle:
            problems.append(f"group {group}: the first round ended before the third frame was in, both buffers"
                            " were not full")
    await tb.driver.set_soft(0)
    await probe(tb, "back-to-back soft frames", problems)
    finish(tb, problems, "soft frames back to back")


# Classes and tables


@cocotb.test()
async def test_soft_every_class(dut):
    tb = await open_soft(dut, "hgp8")
    problems = []
    rng = seeded(tb, 10)
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    await tb.driver.set_soft(1)

    # Every check of a round in one class, under a table whose entries all
    # differ and whose class 0 maps to 0. The random table stays below 41,
    # since limits above that seldom change a decode on this code.
    tables = [SPREAD_TABLE, [int(value) for value in np.concatenate(([0], rng.permutation(40)[:15] + 1))]]
    for table in tables:
        await set_table(tb, table)
        params = soft_parameters(tb)
        told = 0
        for value in range(LLR_CLASSES):
            # Prefer a round that decodes apart from the same round in class 15
            for _ in range(30):
                live = random_live(tb, rng, 0.12)
                beats = soft_beats(tb, live, flat_classes(tb, value))
                unlimited = soft_beats(tb, live, flat_classes(tb, LLR_CLASSES - 1))
                if differs(tb, beats, params, unlimited, params):
                    told += 1
                    break
            result = await answer(tb, beats, f"every check in class {value}, lambda {table[value]}")
            tb.log.info("class %d, lambda %d: %s", value, table[value], describe(result))
        tb.log.info("table %s: %d of 15 class rounds decode apart from class 15", table, told)
        if told < 8:
            problems.append(f"table {table}: only {told} of 15 class rounds depend on the class")

        # Random classes per check
        for index in range(6):
            live, classes = sensitive_pattern(tb, rng, table)
            await answer(tb, soft_beats(tb, live, classes), f"random classes {index}")
    await tb.driver.set_soft(0)
    await set_table(tb, reset_llr_table())
    finish(tb, problems, "every class")


@cocotb.test()
async def test_soft_no_code(dut):
    tb = Testbench(dut)
    await tb.start()
    require_soft(tb)
    tb.attach_scoreboard()
    problems = []
    await tb.driver.set_soft(1)

    # Soft-length and hard-length frames without a code
    code = codes.named_code("hgp8")
    hard = 2
    soft = 8
    for length in (soft, hard, soft):
        result = await answer(tb, [0x5A] * length, f"{length}-beat frame without a code")
        if stops(result) != [STOP_NO_CODE, STOP_NO_CODE]:
            problems.append(f"{length}-beat frame without a code: {describe(result)}")

    # Then a code, and soft rounds decode
    await load_code(tb, code, None, with_bp=True)
    await set_table(tb, SPREAD_TABLE)
    rng = seeded(tb, 11)
    for index in range(4):
        live, classes = sensitive_pattern(tb, rng, SPREAD_TABLE)
        await answer(tb, soft_beats(tb, live, classes), f"soft round {index} after NO_CODE")
    counted = await tb.driver.read("NO_CODE_ROUNDS")
    if counted != 3:
        problems.append(f"NO_CODE_ROUNDS {counted}, 3 frames sent without a code")
    await tb.driver.set_soft(0)
    await set_table(tb, reset_llr_table())
    finish(tb, problems, "soft frames without a code")


# Readout (R29), code loads and the window


@cocotb.test()
async def test_readout_between_soft_rounds(dut):
    tb = await open_soft(dut, "hgp16", operators=True)
    problems = []
    rng = seeded(tb, 12)
    await tb.driver.set_parameters(deadline=NO_DEADLINE)

    # Class 0 maps to 0, so a readout that read the classes would lose BP
    table = [0] + SPREAD_TABLE[1:]
    await set_table(tb, table)
    await tb.driver.set_soft(1)
    for shot in range(3):
        data = [np.zeros(tb.code.n, dtype=np.uint8), np.zeros(tb.code.n, dtype=np.uint8)]
        for index in range(3):
            for lane in (0, 1):
                data[lane] ^= errors.iid_errors(tb.code.n, 0.01, rng).astype(np.uint8)
            measured = errors.measured_syndromes(tb.code, data[0], data[1])
            classes = flat_classes(tb, 0)
            beats = tb.model.syndrome_beats(*measured) + tb.model.class_beats(*classes)
            await answer(tb, beats, f"shot {shot} soft round {index}, every class 0")

        # A readout with SOFT = 1 is hard, and has no soft section
        readout = [data[lane] ^ errors.iid_errors(tb.code.n, 0.02, rng).astype(np.uint8) for lane in (0, 1)]
        hard_params = soft_parameters(tb, soft=0)
        beats = tb.model.readout_beats(*readout)
        soft_read = tb.model.predict(beats, 1, soft_parameters(tb))
        if not soft_read.kind == "readout" or soft_read.soft:
            problems.append(f"model: a readout with SOFT = 1 is {soft_read.kind}, soft {soft_read.soft}")
        if differs(tb, beats, soft_parameters(tb), beats, hard_params, tuser=1):
            problems.append("model: a readout with SOFT = 1 decodes apart from the hard readout")
        result = await answer(tb, beats, f"shot {shot} readout", tuser=1, timeout=READOUT_TIMEOUT)
        tb.log.info("shot %d readout: %s", shot, describe(result))
        if result.kind != "readout":
            problems.append(f"shot {shot} readout answered as {result.kind}")
    await tb.driver.set_soft(0)
    await set_table(tb, reset_llr_table())
    finish(tb, problems, "readout between soft rounds")


async def load_other(tb, name, operators):
    # Load a code into the block and a fresh model that keeps the round count
    code = codes.named_code(name)
    ops = logical_operators(code) if operators else None
    fresh = tb.new_model()
    fresh.round_number = tb.model.round_number
    tb.scoreboard.model = fresh
    tb.model = fresh
    await load_code(tb, code, ops, with_bp=True)
    return code


@cocotb.test()
async def test_soft_across_code_loads(dut):
    tb = await open_soft(dut, "hgp16", operators=True)
    problems = []
    rng = seeded(tb, 13)
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    await set_table(tb, SPREAD_TABLE)
    await tb.driver.set_soft(1)

    # Larger code: soft rounds whose classes are all 15 past the smaller code's checks
    for index in range(3):
        live, classes = sensitive_pattern(tb, rng, SPREAD_TABLE)
        await answer(tb, soft_beats(tb, live, classes), f"hgp16 soft round {index}")
    for index in range(2):
        live = random_live(tb, rng, 0.1)
        await answer(tb, soft_beats(tb, live, flat_classes(tb, 15)), f"hgp16 soft round {index}, classes 15")

    # Smaller code: a readout first into its buffer, then soft rounds
    await load_other(tb, "hgp8", True)
    readout = [rng.integers(0, 2, tb.code.n).astype(np.uint8) for _ in (0, 1)]
    result = await answer(tb, tb.model.readout_beats(*readout), "hgp8 readout first after the load", tuser=1,
                          timeout=READOUT_TIMEOUT)
    tb.log.info("readout first after the smaller load: %s", describe(result))
    for index in range(4):
        live, classes = sensitive_pattern(tb, rng, SPREAD_TABLE)
        await answer(tb, soft_beats(tb, live, classes), f"hgp8 soft round {index}")

    # Larger code again, soft rounds whose first frames cannot use hgp8's classes
    await load_other(tb, "hgp16", False)
    for index in range(4):
        live, classes = sensitive_pattern(tb, rng, SPREAD_TABLE)
        await answer(tb, soft_beats(tb, live, classes), f"hgp16 again soft round {index}")
    await probe(tb, "code loads", problems)
    await tb.driver.set_soft(0)
    await set_table(tb, reset_llr_table())
    finish(tb, problems, "soft rounds across code loads")


@cocotb.test()
async def test_soft_window_and_clear(dut):
    tb = await open_soft(dut, "hgp8")
    problems = []
    rng = seeded(tb, 14)
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    await set_table(tb, SPREAD_TABLE)
    await tb.driver.set_soft(1)
    for window in (1, 2, 1):
        await tb.write_window(window)
        await frame_clear(tb)
        for part in range(2):
            if part:
                await frame_clear(tb)
            data = [np.zeros(tb.code.n, dtype=np.uint8), np.zeros(tb.code.n, dtype=np.uint8)]
            for index in range(5):
                for lane in (0, 1):
                    data[lane] ^= errors.iid_errors(tb.code.n, 0.01, rng).astype(np.uint8)
                flips = [errors.measurement_errors(tb.code.mz, 0.01, rng),
                         errors.measurement_errors(tb.code.mx, 0.01, rng)]
                measured = errors.measured_syndromes(tb.code, data[0], data[1], *flips)
                classes = random_classes(tb, rng)
                beats = tb.model.syndrome_beats(*measured) + tb.model.class_beats(*classes)
                result = await answer(tb, beats, f"W {window} part {part} soft round {index}")
                if index == 4:
                    tb.log.info("W %d part %d round %d: %s", window, part, index, describe(result))
    await tb.driver.set_soft(0)
    await set_table(tb, reset_llr_table())
    finish(tb, problems, "soft rounds at W = 1 and 2 and across FRAME_CLEAR")


# Cuts


@cocotb.test()
async def test_soft_deadline_and_reserve_cuts(dut):
    tb = await open_soft(dut, "hgp16")
    problems = []
    rng = seeded(tb, 15)
    await set_table(tb, SPREAD_TABLE)
    await tb.driver.set_soft(1)

    # Deadline swept over a dense soft round
    live = random_live(tb, rng, 0.3)
    classes = random_classes(tb, rng)
    await tb.driver.set_parameters(deadline=NO_DEADLINE, bp_iterations=8, bp_reserve=0)
    result = await answer(tb, soft_beats(tb, live, classes), "dense soft round without a deadline")
    tb.log.info("dense soft round without a deadline: %s", describe(result))
    longest = max(status.cycles for status in result.status)
    guard = tb.features["guard"]
    deadline_cuts = 0
    for deadline in range(guard + 20, longest, max(1, (longest - guard) // 12)):
        await tb.driver.set_parameters(deadline=deadline)
        result = await answer(tb, soft_beats(tb, live, classes), f"dense soft round, D {deadline}")
        deadline_cuts += sum(1 for status in result.status if status.stop == STOP_DEADLINE)
        await tb.driver.set_parameters(deadline=NO_DEADLINE)
        await probe(tb, f"D {deadline}", problems)
    tb.log.info("%d lanes cut by the deadline", deadline_cuts)
    if not deadline_cuts:
        problems.append("no soft round was cut by the deadline")

    # Reserve swept so that BP stops after 0 to 3 iterations
    await tb.driver.set_parameters(deadline=2000, bp_iterations=16)
    reserve_cuts = 0
    for reserve in range(2000 - 40, 2000 - 400, -30):
        await tb.driver.set_parameters(bp_reserve=reserve)
        live = random_live(tb, rng, 0.2)
        classes = random_classes(tb, rng)
        beats = soft_beats(tb, live, classes)
        uncut = tb.model.predict(beats, 0, soft_parameters(tb))
        result = await answer(tb, beats, f"soft round, reserve {reserve}")
        cut = [lane for lane in (0, 1) if result.status[lane] is not None
               and result.status[lane].bp_iterations < uncut.lanes[lane].bp_iterations]
        reserve_cuts += len(cut)
        tb.log.info("reserve %d: %s, model uncut %s", reserve, describe(result),
                    [lane.bp_iterations for lane in uncut.lanes])
        await tb.driver.set_parameters(bp_reserve=RESET_VALUES["BP_RESERVE"])
        await probe(tb, f"reserve {reserve}", problems)
    tb.log.info("%d lanes cut by the reserve", reserve_cuts)
    if not reserve_cuts:
        problems.append("no soft round was cut by BP's reserve")
    await tb.driver.set_parameters(**default_parameters())
    await tb.driver.set_soft(0)
    await set_table(tb, reset_llr_table())
    finish(tb, problems, "soft deadline and reserve cuts")


# Reset


@cocotb.test()
async def test_reset_in_mid_soft_frame(dut):
    tb = await open_soft(dut, "hgp8")
    problems = []
    rng = seeded(tb, 16)
    await set_table(tb, SPREAD_TABLE)
    await tb.driver.set_soft(1)
    live, classes = sensitive_pattern(tb, rng, SPREAD_TABLE)
    await answer(tb, soft_beats(tb, live, classes), "soft round before the reset")

    # Hold a soft frame inside its soft section and reset there
    live, classes = sensitive_pattern(tb, rng, SPREAD_TABLE)
    beats = soft_beats(tb, live, classes)
    resume = Event()
    paused = Event()
    task = cocotb.start_soon(send_paused_frame(tb, beats, hard_length(tb) + 1, resume, "cut by reset", paused))
    await paused.wait()
    await tb.clock.wait(2)
    task.cancel()
    problems += drop_scoreboard(tb)
    problems += await hold_reset(tb, 10)
    tb.driver.llr_shadow = reset_llr_table()

    # A register read, a shadow write and a soft-length frame in the first
    # cycle after reset; there is no code, so the frame is NO_CODE
    tb.lite.delay_probability = 0.0
    tb.lite.ready_probability = 1.0
    tb.source.gap_probability = 0.0
    tb.attach_scoreboard()
    tasks = [cocotb.start_soon(tb.lite.read(0x7C)), cocotb.start_soon(tb.lite.write(0x80, 0x01020304)),
             cocotb.start_soon(tb.send_round([0x5A] * len(beats), label="soft-length frame in the first cycle"))]
    await Timer(1, "ps")
    offered = [int(dut.s_axil_arvalid.value), int(dut.s_axil_awvalid.value), int(dut.s_axis_syn_tvalid.value)]
    if not all(offered):
        problems.append(f"setup: read, write and frame offered {offered} in the first cycle after reset")
    data, response = await tasks[0]
    write_response = await tasks[1]
    await tasks[2]
    await tb.scoreboard.wait_rounds(1, ROUND_TIMEOUT)
    result = tb.scoreboard.results[-1]
    if (data, response, write_response) != (0, RESP_OKAY, RESP_OKAY):
        problems.append(f"first cycle after reset: SOFT reads {data} resp {response}, shadow write {write_response}")
    if stops(result) != [STOP_NO_CODE, STOP_NO_CODE] or result.status[0].round_number != 0:
        problems.append(f"frame in the first cycle after reset: {describe(result)}")
    shadow = await tb.driver.read_llr("LLR_SHADOW")
    active = await tb.driver.read_llr()
    tb.log.info("after reset: SOFT %d, shadow %s, table %s, first frame %s", data, shadow, active, describe(result))
    if shadow[:4] != [4, 3, 2, 1] or shadow[4:] != [LLR_RESET] * 12 or active != reset_llr_table():
        problems.append(f"after reset: shadow {shadow}, table {active}")
    problems += await quiet_output(tb, 200, "after reset in a soft frame")
    tb.scoreboard.finish()
    problems += drop_scoreboard(tb)

    # Reload and decode soft rounds again
    tb.attach_scoreboard()
    tb.model.round_number = 1
    code = tb.code
    await load_code(tb, code, None, with_bp=True)
    await set_table(tb, SPREAD_TABLE)
    await tb.driver.set_soft(1)
    for index in range(4):
        live, classes = sensitive_pattern(tb, rng, SPREAD_TABLE)
        await answer(tb, soft_beats(tb, live, classes), f"soft round {index} after the reset")
    await tb.driver.set_soft(0)
    await set_table(tb, reset_llr_table())
    finish(tb, problems, "reset in a soft frame")
