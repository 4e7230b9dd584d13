# Window events at the top level

import cocotb
import numpy as np
from cocotb.triggers import Timer

from bfm import RESP_OKAY, RESP_SLVERR
from driver import ERROR_BITS, FEATURES_WINDOW_BIT, REGISTERS, RESET_VALUES, STATUS_BITS, logical_operators
from env import Testbench, forget_load
from model import codes, ssf
from scoreboard import (KIND_STATUS, STOP_CONVERGED, STOP_DEADLINE, STOP_FLIP_CAP, STOP_FRAMING, STOP_NO_CODE,
                        STOP_ZERO, beat_kind)
from test_corners import live_pattern, zero_pattern
from test_readout import Shot, dense_data, load_code, random_stabilizer
from test_reset import drop_scoreboard, hold_reset, quiet_output

# Every test needs readout or BP, or shares their build
TEST_BUILDS = {
    "test_window_register_refusals": "bp",
    "test_window_write_timing": "bp",
    "test_framing_readout_at_window": "bp",
    "test_no_code_applies_no_window": "bp",
    "test_window_written_in_load_mode": "bp",
    "test_smaller_code_after_window_rounds": "bp",
    "test_readout_after_window_rounds": "bp",
    "test_bp_seed_at_window": "bp",
    "test_round_during_output_stall_at_window": "bp",
    "test_reset_in_window_traffic": "bp",
}

NO_DEADLINE = 0xFFFF
NO_LIMIT = 0xFFFF
FLIP_CAP_RESET = RESET_VALUES["FLIP_CAP"]
ROUND_TIMEOUT = 40000
READOUT_TIMEOUT = 90000
STATUS_TIMEOUT = 200000
STALL_CYCLES = 3000
FIFO_BEATS = 36
HEAVY_ERRORS = 60
WINDOW_ADDRESS = REGISTERS["WINDOW"][0]
LANES = ("X", "Z")

# Valids of the accesses offered in the first cycle after reset
FIRST_CYCLE_VALIDS = ("s_axil_awvalid", "s_axil_wvalid", "s_axil_arvalid", "s_axis_syn_tvalid")

# W values, and the outcome of a probe that fits neither
SINGLE = 1
PAIRED = 2
UNCLEAR = None

# Readout walk of ceil(n / 8) cycles, plus its pipeline
READOUT_WALK_EXTRA = 11


# Results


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


def idle_lanes(result):
    # Both lanes stopped ZERO with nothing flipped or seeded
    return all(status is not None and status.stop == STOP_ZERO and not status.flips and not status.seeded
               for status in result.status)


def corrected(status):
    # Converged with a qubit flipped by SSF or seeded by BP
    return status is not None and status.stop == STOP_CONVERGED and status.flips + status.seeded > 0


def committed_lanes(result):
    return all(corrected(status) for status in result.status)


def expected_count(tb):
    return tb.scoreboard.rounds_checked + len(tb.scoreboard.pending)


def finish(tb, problems, name):
    tb.scoreboard.finish()
    if problems:
        raise AssertionError(f"{name}: {len(problems)} problems: " + "; ".join(problems[:6]))
    tb.log.info("%s: passed, %d rounds checked, %d readouts", name, tb.scoreboard.rounds_checked,
                tb.scoreboard.readouts)


def toggled(n, qubits):
    vector = np.zeros(n, dtype=np.uint8)
    for q in qubits:
        vector[q] ^= 1
    return vector


def single_errors(code, rng):
    # One random qubit per lane and its live syndromes
    qubits = [int(q) for q in rng.integers(0, code.n, size=2)]
    return qubits, live_pattern(code, [qubits[0]], [qubits[1]])


# Bench, rounds and readouts


async def open_bench(dut, code_name=None, logicals=False, with_bp=False):
    # Reset, then load the code with BP tables and logical operators as asked
    tb = Testbench(dut)
    await tb.start()
    if not tb.features.get("window"):
        raise AssertionError(f"this test needs a build with the window, FEATURES report {tb.features}")
    if (logicals or with_bp) and not (tb.features["readout"] and tb.features["bp"]):
        raise AssertionError(f"this test needs a build with BP and readout, FEATURES report {tb.features}")
    tb.attach_scoreboard()
    if code_name is not None:
        code = codes.named_code(code_name)
        await load_code(tb, code, logical_operators(code) if logicals else None, with_bp=with_bp)
        await tb.driver.set_parameters(deadline=NO_DEADLINE, readout_limit=NO_LIMIT)
    return tb


def live_beats(tb, live):
    # Offset the wanted newer layer by the model's frame
    measured = [np.asarray(live[lane], dtype=np.uint8) ^ tb.model.frame_syndrome(lane) for lane in (0, 1)]
    return tb.model.syndrome_beats(*measured)


async def answer(tb, beats, label, tuser=0, timeout=ROUND_TIMEOUT):
    count = expected_count(tb) + 1
    await tb.send_round(beats, tuser=tuser, label=label)
    await tb.scoreboard.wait_rounds(count, timeout)
    return tb.scoreboard.results[-1]


async def decode(tb, live, label):
    if tb.scoreboard.pending:
        raise AssertionError(f"{label}: {len(tb.scoreboard.pending)} rounds still in flight")
    return await answer(tb, live_beats(tb, live), label)


async def readout(tb, data, label):
    return await answer(tb, tb.model.readout_beats(*data), label, tuser=1, timeout=READOUT_TIMEOUT)


def residual_data(tb, residuals, rng):
    # Readout data whose residual after the frame is the given error, under
    # a random stabilizer
    stabilizers = (random_stabilizer(tb.code.hx, rng), random_stabilizer(tb.code.hz, rng))
    return [np.asarray(residuals[lane], dtype=np.uint8) ^ tb.model.frame[lane] ^ stabilizers[lane]
            for lane in (0, 1)]


# Window register and frame clear


async def expect_window(tb, pending, effective, label, problems):
    fields = await tb.driver.read_window()
    tb.log.info("%s: WINDOW pending %d, effective %d", label, fields["pending"], fields["effective"])
    if (fields["pending"], fields["effective"]) != (pending, effective):
        problems.append(f"{label}: WINDOW reads pending {fields['pending']} effective {fields['effective']},"
                        f" expected {pending} and {effective}")


async def set_window(tb, value):
    await tb.write_window(value, expect_response=RESP_OKAY)


async def refused_write(tb, value, label, problems):
    response = await tb.lite.write(WINDOW_ADDRESS, value, 0xF)
    tb.log.info("%s: WINDOW write %d answered %d", label, value, response)
    if response != RESP_SLVERR:
        problems.append(f"{label}: WINDOW write {value} answered {response}, expected SLVERR")


async def clear_frame(tb, label, issued=False):
    # The model clears once the rounds ahead of the command are answered
    if not issued:
        await tb.driver.command("FRAME_CLEAR")
    await tb.driver.wait_status("FRAME_CLEAR_BUSY", 0, STATUS_TIMEOUT)
    await tb.scoreboard.wait_rounds(expected_count(tb), ROUND_TIMEOUT)
    tb.model.clear_frame()
    tb.log.info("%s: frame cleared", label)


async def start_window(tb, label, problems):
    await set_window(tb, PAIRED)
    await clear_frame(tb, label)
    await expect_window(tb, PAIRED, PAIRED, label, problems)


async def check_state_after_frame(tb, label):
    # Reset values, except for the counters and flag of one NO_CODE frame
    expected = dict(RESET_VALUES, ROUNDS=1, NO_CODE_ROUNDS=1, ERRORS=1 << ERROR_BITS["NO_CODE"])
    problems = []
    for name, value in expected.items():
        seen, response = await tb.lite.read(REGISTERS[name][0])
        if name == "STATUS":
            seen &= ~(1 << STATUS_BITS["IDLE"])
        if response != RESP_OKAY or seen != value:
            problems.append(f"{label}: {name} reads 0x{seen:08x} resp {response}, expected 0x{value:08x}")
    tb.log.info("%s: %d registers checked", label, len(expected))
    return problems


# Probe of the effective W


def lane_form(status):
    # A fresh error is committed at once at W = 1 and kept for the next round at W = 2
    if status is None:
        return UNCLEAR
    if status.stop == STOP_ZERO and status.flips == 0 and status.seeded == 0:
        return PAIRED
    if corrected(status):
        return SINGLE
    return UNCLEAR


async def probe_window(tb, rng, expected, label, problems):
    # Empty the newer layer with a blank round, so that a fresh error in the
    # next round shows the W each lane decodes at
    blank = await decode(tb, zero_pattern(tb.code), f"{label}: blank round")
    if not idle_lanes(blank):
        problems.append(f"{label}: blank round gave {describe(blank)}, expected ZERO in both lanes")
    qubits, live = single_errors(tb.code, rng)
    fresh = await decode(tb, live, f"{label}: fresh error on qubits {qubits}")
    seen = [lane_form(status) for status in fresh.status]
    tb.log.info("%s: fresh error decoded at W = %s in X and W = %s in Z (%s)", label, seen[0], seen[1],
                describe(fresh))
    if seen != [expected, expected]:
        problems.append(f"{label}: fresh error decoded at W = {seen[0]} in X and {seen[1]} in Z, expected"
                        f" {expected} in both ({describe(fresh)})")

    # The same error once more is decoded at either W
    again = await decode(tb, live, f"{label}: same error again")
    if not committed_lanes(again):
        problems.append(f"{label}: same error again gave {describe(again)}, expected CONVERGED with a correction")
    return seen


# Long decodes that a write can land in


def heavy_error(tb, lane, rng, tries=200):
    # Draw an error that needs more than half as many commits as the output
    # FIFO holds beats, since every commit starts a beat
    _, checks = tb.code.lane_matrices(lane)
    for _ in range(tries):
        error = toggled(tb.code.n, rng.choice(tb.code.n, size=HEAVY_ERRORS, replace=False))
        live = (checks.astype(np.int64) @ error.astype(np.int64) % 2).astype(np.uint8)
        if ssf.ssf_plan(tb.model.tables[lane], live, RESET_VALUES["FLIP_CAP"]).flips > FIFO_BEATS // 2:
            return error
    raise AssertionError(f"no draw of {HEAVY_ERRORS} errors needs more than {FIFO_BEATS // 2} commits")


def heavy_live(tb, rng):
    # A dense live syndrome on both lanes
    return [(rng.random(len(bits)) < 0.4).astype(np.uint8) for bits in zero_pattern(tb.code)]


def status_beats_since(tb, mark):
    return sum(1 for beat in tb.sink.beats[mark:] if beat_kind(beat.user) == KIND_STATUS)


async def send_heavy_round(tb, rng, label):
    # Send the dense pattern twice, so that the second round decodes at
    # length at W = 2 as well, and return once the second is received
    live = heavy_live(tb, rng)
    await decode(tb, live, f"{label}: dense round, first time")
    mark = len(tb.sink.beats)
    frame = await tb.send_round(live_beats(tb, live), label=f"{label}: dense round, second time")
    return frame, mark


async def send_heavy_readout(tb, rng, label, busy_lane):
    # One lane gets a dense residual and the other none, so that one lane
    # ends long before the other
    residuals = [np.zeros(tb.code.n, dtype=np.uint8), np.zeros(tb.code.n, dtype=np.uint8)]
    residuals[busy_lane] = dense_data(tb.code, rng)[busy_lane]
    data = residual_data(tb, residuals, rng)
    mark = len(tb.sink.beats)
    frame = await tb.send_round(tb.model.readout_beats(*data), tuser=1,
                                label=f"{label}: readout, {LANES[busy_lane]} lane dense")
    return frame, mark


# Register


@cocotb.test()
async def test_window_register_refusals(dut):
    tb = await open_bench(dut, "hgp8")
    problems = []
    rng = np.random.default_rng(5000 + tb.seed)

    # Check FEATURES and the reset value
    features = await tb.driver.read("FEATURES")
    tb.log.info("FEATURES 0x%08x", features)
    if not features >> FEATURES_WINDOW_BIT & 1:
        problems.append(f"FEATURES 0x{features:08x} has bit {FEATURES_WINDOW_BIT} clear")
    await expect_window(tb, SINGLE, SINGLE, "after reset", problems)

    # Refuse 0 and 3 at every pending and effective value
    steps = (
        ("at reset values", None, (SINGLE, SINGLE)),
        ("with 2 pending", PAIRED, (PAIRED, SINGLE)),
        ("after a clear to 2", "clear", (PAIRED, PAIRED)),
        ("with 1 pending over 2", SINGLE, (SINGLE, PAIRED)),
        ("after a clear to 1", "clear", (SINGLE, SINGLE)),
        ("with 2 pending again", PAIRED, (PAIRED, SINGLE)),
        ("after a clear to 2 again", "clear", (PAIRED, PAIRED)),
    )
    for label, action, expected in steps:
        if action == "clear":
            await clear_frame(tb, label)
        elif action is not None:
            await set_window(tb, action)
        await expect_window(tb, *expected, label, problems)
        for value in (0, 3):
            await refused_write(tb, value, label, problems)
            await expect_window(tb, *expected, f"{label}, after the refused {value}", problems)

    # Change nothing without the strobe on byte 0
    for strobe in (0x0, 0xE):
        response = await tb.lite.write(WINDOW_ADDRESS, SINGLE, strobe)
        if response != RESP_OKAY:
            problems.append(f"WINDOW write of 1 with strobe 0x{strobe:x} answered {response}, expected OKAY")
        await expect_window(tb, PAIRED, PAIRED, f"after a write of 1 with strobe 0x{strobe:x}", problems)

    # Clear again, which takes only the accepted value
    await refused_write(tb, 3, "just before a clear", problems)
    await clear_frame(tb, "clear after the refused writes")
    await expect_window(tb, PAIRED, PAIRED, "after the last clear", problems)
    await probe_window(tb, rng, PAIRED, "after the refused writes", problems)
    finish(tb, problems, "window register refusals")


# Effective W taken at the clears, in both lanes at once (R24)


@cocotb.test()
async def test_window_write_timing(dut):
    tb = await open_bench(dut, "hgp16", logicals=True)
    problems = []
    rng = np.random.default_rng(5100 + tb.seed)
    walk = -(-tb.code.n // 8) + READOUT_WALK_EXTRA
    await expect_window(tb, SINGLE, SINGLE, "after reset and load", problems)
    await probe_window(tb, rng, SINGLE, "after load", problems)

    # Write during a round, which applies nothing until the next clear
    for value, old in ((PAIRED, SINGLE), (SINGLE, PAIRED)):
        label = f"W {value} written during a round at W {old}"
        tb.log.info("%s", label)
        count = expected_count(tb)
        frame, mark = await send_heavy_round(tb, rng, label)
        await tb.clock.wait(20)
        await set_window(tb, value)
        written = tb.clock.cycle()
        if status_beats_since(tb, mark):
            problems.append(f"{label}: setup, the round ended before the write")
        await tb.scoreboard.wait_rounds(count + 2, ROUND_TIMEOUT)
        tb.log.info("%s: write done at cycle %d, last input beat at %d: %s", label, written,
                    frame.record.last_cycle, describe(tb.scoreboard.results[-1]))
        await expect_window(tb, value, old, f"{label}, before a clear", problems)
        await probe_window(tb, rng, old, f"{label}, before a clear", problems)
        await clear_frame(tb, label)
        await expect_window(tb, value, value, f"{label}, after FRAME_CLEAR", problems)
        await probe_window(tb, rng, value, f"{label}, after FRAME_CLEAR", problems)

    # Write while a readout decodes, with one lane already done
    for value, old, busy_lane in ((PAIRED, SINGLE, 0), (SINGLE, PAIRED, 1)):
        label = f"W {value} written during a readout at W {old}"
        tb.log.info("%s", label)
        count = expected_count(tb)
        frame, mark = await send_heavy_readout(tb, rng, label, busy_lane)
        await tb.clock.wait(walk + 30)
        await set_window(tb, value)
        written = tb.clock.cycle()
        if status_beats_since(tb, mark):
            problems.append(f"{label}: setup, the readout ended before the write")
        await tb.scoreboard.wait_rounds(count + 1, READOUT_TIMEOUT)
        result = tb.scoreboard.results[-1]
        tb.log.info("%s: write done %d cycles after the last readout beat: %s", label,
                    written - frame.record.last_cycle, describe(result))
        idle_lane = 1 - busy_lane
        if result.status[idle_lane] is None or result.status[idle_lane].stop != STOP_ZERO:
            problems.append(f"{label}: {describe(result)}, expected ZERO in the {LANES[idle_lane]} lane")
        await expect_window(tb, value, value, f"{label}, after the readout", problems)
        await probe_window(tb, rng, value, f"{label}, after the readout", problems)

    # Write just before FRAME_CLEAR, and after it while the clear waits for a round
    for value, before in ((PAIRED, True), (SINGLE, False)):
        label = f"W {value} written {'just before FRAME_CLEAR' if before else 'while FRAME_CLEAR waits'}"
        tb.log.info("%s", label)
        await send_heavy_round(tb, rng, label)
        if before:
            await set_window(tb, value)
            await tb.driver.command("FRAME_CLEAR")
        else:
            await tb.driver.command("FRAME_CLEAR")
            await set_window(tb, value)

        # The write is ordered before the clear only while the clear still waits
        status = await tb.driver.status()
        tb.log.info("%s: FRAME_CLEAR_BUSY %d after the write", label, status["FRAME_CLEAR_BUSY"])
        if not before and not status["FRAME_CLEAR_BUSY"]:
            problems.append(f"{label}: setup, the clear ended before the write")
        await clear_frame(tb, label, issued=True)
        await expect_window(tb, value, value, f"{label}, after the clear", problems)
        await probe_window(tb, rng, value, f"{label}, after the clear", problems)
    finish(tb, problems, "window write timing")


# Readout frames answered FRAMING or NO_CODE (R26)


@cocotb.test()
async def test_framing_readout_at_window(dut):
    tb = await open_bench(dut, "hgp16", logicals=True)
    problems = []
    rng = np.random.default_rng(5200 + tb.seed)
    await start_window(tb, "window on", problems)

    for clear in (True, False):
        for length in ("short", "long"):
            label = f"{length} readout frame, {'then FRAME_CLEAR' if clear else 'no clear'}"
            tb.log.info("%s", label)

            # Leave a fresh error in the newer layer
            blank = await decode(tb, zero_pattern(tb.code), f"{label}: blank round")
            qubits, live = single_errors(tb.code, rng)
            last = await decode(tb, live, f"{label}: last round, fresh error on qubits {qubits}")
            if not idle_lanes(blank) or not idle_lanes(last):
                problems.append(f"{label}: blank and fresh rounds gave {describe(blank)} and {describe(last)},"
                                " expected ZERO")

            # End the shot with a readout frame of the wrong length, W 1 pending
            await set_window(tb, SINGLE)
            beats = tb.model.readout_beats(*dense_data(tb.code, rng))
            beats = beats[:-1] if length == "short" else beats + [beats[0]]
            wrong = await answer(tb, beats, f"{label}: readout frame of {len(beats)} beats", tuser=1)
            tb.log.info("%s: %s", label, describe(wrong))
            if stops(wrong) != [STOP_FRAMING, STOP_FRAMING]:
                problems.append(f"{label}: {describe(wrong)}, expected FRAMING in both lanes")
            await expect_window(tb, SINGLE, PAIRED, f"{label}, after FRAMING", problems)
            await set_window(tb, PAIRED)
            if clear:
                await clear_frame(tb, label)

            # Send the same error in the next shot, which pairs with the old layer only without a clear
            first = await decode(tb, live, f"{label}: next shot, round 1 with the same error")
            tb.log.info("%s: next shot round 1: %s", label, describe(first))
            if clear and not idle_lanes(first):
                problems.append(f"{label}: round 1 after the clear gave {describe(first)}, expected ZERO")
            if not clear and not committed_lanes(first):
                problems.append(f"{label}: round 1 without a clear gave {describe(first)}, expected CONVERGED"
                                " with the error paired with the last layer")

            # End this shot properly
            good_qubits, _ = single_errors(tb.code, rng)
            residuals = [toggled(tb.code.n, [q]) for q in good_qubits]
            result = await readout(tb, residual_data(tb, residuals, rng), f"{label}: good readout")
            tb.log.info("%s: good readout: %s", label, describe(result))
    await expect_window(tb, PAIRED, PAIRED, "after the shots", problems)
    finish(tb, problems, "framing readout at W = 2")


@cocotb.test()
async def test_no_code_applies_no_window(dut):
    tb = await open_bench(dut)
    problems = []
    rng = np.random.default_rng(5300 + tb.seed)
    await expect_window(tb, SINGLE, SINGLE, "after reset", problems)
    await set_window(tb, PAIRED)

    # Frames with no code, plain and flagged as readouts
    for tuser, label in ((0, "frame with no code"), (1, "readout frame with no code")):
        result = await answer(tb, [0x3, 0x5], label, tuser=tuser)
        tb.log.info("%s: %s", label, describe(result))
        if stops(result) != [STOP_NO_CODE, STOP_NO_CODE]:
            problems.append(f"{label}: {describe(result)}, expected NO_CODE in both lanes")
        await expect_window(tb, PAIRED, SINGLE, f"after the {label}", problems)

    # The load's clear applies the pending value
    code = codes.named_code("hgp16")
    await load_code(tb, code, None, with_bp=False)
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    await expect_window(tb, PAIRED, PAIRED, "after the load", problems)
    await probe_window(tb, rng, PAIRED, "after the load", problems)
    finish(tb, problems, "no code applies no window")


@cocotb.test()
async def test_window_written_in_load_mode(dut):
    tb = await open_bench(dut)
    problems = []
    rng = np.random.default_rng(5400 + tb.seed)
    code = codes.named_code("hgp16")

    # The load's clear runs at the request, before the write
    forget_load()
    await tb.driver.request_load()
    tb.model.request_load()
    await set_window(tb, PAIRED)
    await expect_window(tb, PAIRED, SINGLE, "written in load mode", problems)
    await load_code(tb, code, None, with_bp=False, request=False)
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    await expect_window(tb, PAIRED, SINGLE, "after the commit", problems)
    await probe_window(tb, rng, SINGLE, "after the commit", problems)

    # The next clear takes it
    await clear_frame(tb, "clear after the load")
    await expect_window(tb, PAIRED, PAIRED, "after the clear", problems)
    await probe_window(tb, rng, PAIRED, "after the clear", problems)
    finish(tb, problems, "window written in load mode")


# Loads and readouts


@cocotb.test()
async def test_smaller_code_after_window_rounds(dut):
    tb = await open_bench(dut, "hgp16")
    problems = []
    rng = np.random.default_rng(5400 + tb.seed)
    small = codes.named_code("hgp8")
    await start_window(tb, "window on", problems)

    # Window rounds that commit
    for index in range(3):
        qubits = [sorted(int(q) for q in rng.choice(tb.code.n, size=4, replace=False)) for _ in (0, 1)]
        live = live_pattern(tb.code, *qubits)
        await decode(tb, live, f"hgp16 error set {index}, first round")
        second = await decode(tb, live, f"hgp16 error set {index}, second round")
        tb.log.info("hgp16 error set %d: %s", index, describe(second))

    # Hold a pattern in both layers, with flip cap 0 so nothing is committed.
    # Its low checks hold one error of the small code, the rest lie above
    # the small code's checks.
    small_qubits, small_live = single_errors(small, rng)
    pattern = []
    for lane in (0, 1):
        bits = np.zeros(len(zero_pattern(tb.code)[lane]), dtype=np.uint8)
        bits[:len(small_live[lane])] = small_live[lane]
        bits[rng.choice(np.arange(len(small_live[lane]), len(bits)), size=6, replace=False)] = 1
        pattern.append(bits)
    await decode(tb, zero_pattern(tb.code), "blank round before the held pattern")
    await tb.driver.set_parameters(flip_cap=0)
    first = await decode(tb, pattern, "held pattern, first round")
    second = await decode(tb, pattern, "held pattern, second round")
    await tb.driver.set_parameters(flip_cap=FLIP_CAP_RESET)
    tb.log.info("held pattern: %s, then %s", describe(first), describe(second))
    if not idle_lanes(first) or stops(second) != [STOP_FLIP_CAP, STOP_FLIP_CAP]:
        problems.append(f"held pattern gave {describe(first)} and {describe(second)}, expected ZERO then FLIP_CAP")

    # Load the small code into a fresh model, W 2 still pending
    await tb.scoreboard.wait_rounds(expected_count(tb), ROUND_TIMEOUT)
    fresh = tb.new_model()
    fresh.round_number = tb.model.round_number
    if not fresh.write_window(PAIRED):
        raise AssertionError("the model refuses W = 2 on a build with the window")
    tb.model = fresh
    tb.scoreboard.model = fresh
    await load_code(tb, small, None, with_bp=False)
    await expect_window(tb, PAIRED, PAIRED, "after loading hgp8", problems)

    # The small code's error meets no stale layer
    first = await decode(tb, small_live, f"hgp8 round 1, error on qubits {small_qubits}")
    second = await decode(tb, small_live, "hgp8 round 2, same error")
    tb.log.info("hgp8 rounds 1 and 2: %s, then %s", describe(first), describe(second))
    if not idle_lanes(first):
        problems.append(f"hgp8 round 1 gave {describe(first)}, expected ZERO with no stale layer")
    if not committed_lanes(second):
        problems.append(f"hgp8 round 2 gave {describe(second)}, expected CONVERGED with a correction")

    # Rounds on the small code against the fresh model
    shot = Shot(small, rng)
    for index in range(8):
        if index % 2 == 0:
            shot.add_errors(0.02)
        result = await answer(tb, shot.round_beats(tb.model), f"hgp8 shot round {index}")
        tb.log.info("hgp8 shot round %d: %s", index, describe(result))
    await probe_window(tb, rng, PAIRED, "hgp8 at the end", problems)
    finish(tb, problems, "smaller code after window rounds")


@cocotb.test()
async def test_readout_after_window_rounds(dut):
    tb = await open_bench(dut, "hgp16", logicals=True)
    problems = []
    rng = np.random.default_rng(5500 + tb.seed)
    await start_window(tb, "window on", problems)

    for variant in ("fresh residual", "flip cap 0", "shot data"):
        label = f"readout with {variant}"
        tb.log.info("%s", label)

        # Window rounds of one shot
        shot = Shot(tb.code, rng)
        for number in range(4):
            if number % 2 == 0:
                shot.add_errors(0.01)
            result = await answer(tb, shot.round_beats(tb.model), f"{label}: round {number}")
            tb.log.info("%s: round %d: %s", label, number, describe(result))
        qubits, live = single_errors(tb.code, rng)
        residuals = [toggled(tb.code.n, [q]) for q in qubits]

        # A fresh residual after a blank round has no check in both layers,
        # so only W = 1 scores commit it
        if variant == "fresh residual":
            blank = await decode(tb, zero_pattern(tb.code), f"{label}: blank round")
            if not idle_lanes(blank):
                problems.append(f"{label}: blank round gave {describe(blank)}")
            result = await readout(tb, residual_data(tb, residuals, rng), f"{label}: readout")
            if not committed_lanes(result):
                problems.append(f"{label}: {describe(result)}, expected CONVERGED with a correction at W = 1 scores")

        # Flip cap 0 leaves the residual in the newer layer, which the
        # readout's clear must drop
        elif variant == "flip cap 0":
            await tb.driver.set_parameters(flip_cap=0)
            result = await readout(tb, residual_data(tb, residuals, rng), f"{label}: readout")
            await tb.driver.set_parameters(flip_cap=FLIP_CAP_RESET)
            if stops(result) != [STOP_FLIP_CAP, STOP_FLIP_CAP]:
                problems.append(f"{label}: {describe(result)}, expected FLIP_CAP in both lanes")
        else:
            result = await readout(tb, shot.readout_data(), f"{label}: readout")
        tb.log.info("%s: %s", label, describe(result))
        await expect_window(tb, PAIRED, PAIRED, f"{label}, after the readout", problems)

        # Send the readout's residual as the next round, which is a first round and keeps it
        first = await decode(tb, live, f"{label}: next round, the readout's residual error")
        again = await decode(tb, live, f"{label}: same error again")
        tb.log.info("%s: next rounds: %s, then %s", label, describe(first), describe(again))
        if not idle_lanes(first):
            problems.append(f"{label}: first round after the readout gave {describe(first)}, expected ZERO")
        if not committed_lanes(again):
            problems.append(f"{label}: second round after the readout gave {describe(again)}, expected CONVERGED")
    finish(tb, problems, "readout after window rounds")


# BP, stalls and reset


@cocotb.test()
async def test_bp_seed_at_window(dut):
    tb = await open_bench(dut, "hgp16", with_bp=True)
    problems = []
    rng = np.random.default_rng(5600 + tb.seed)
    await start_window(tb, "window on", problems)
    seeded = 0
    seeded_then_flipped = 0

    # One BP iteration often seeds part of the error, so SSF then scores
    # layers that the seed has toggled
    for index, (iterations, size) in enumerate(((1, 6), (8, 6), (1, 10), (8, 10), (2, 10), (1, 8))):
        label = f"error set {index}, {size} qubits, {iterations} BP iterations"
        await tb.driver.set_parameters(bp_iterations=iterations)
        qubits = [sorted(int(q) for q in rng.choice(tb.code.n, size=size, replace=False)) for _ in (0, 1)]
        live = live_pattern(tb.code, *qubits)
        await decode(tb, zero_pattern(tb.code), f"{label}: blank round")

        # Check that the first round finds no check in both layers and runs neither BP nor SSF
        first = await decode(tb, live, f"{label}: first round")
        if not idle_lanes(first) or any(status.bp_iterations for status in first.status):
            problems.append(f"{label}: first round gave {describe(first)}, expected ZERO without BP")

        # Let BP seed from the paired checks in the second round, and pair
        # the third round with what the seed and the flips left
        second = await decode(tb, live, f"{label}: second round")
        third = await decode(tb, live, f"{label}: third round")
        for status in second.status:
            seeded += status.seeded
            seeded_then_flipped += int(status.seeded > 0 and status.flips > 0)
        tb.log.info("%s: second round %s; third round %s", label, describe(second), describe(third))

    # Shot rounds with BP
    await tb.driver.set_parameters(bp_iterations=RESET_VALUES["BP_ITERATIONS"])
    shot = Shot(tb.code, rng)
    for number in range(8):
        if number % 2 == 0:
            shot.add_errors(0.015)
        result = await answer(tb, shot.round_beats(tb.model), f"shot round {number}")
        seeded += sum(status.seeded for status in result.status)
        tb.log.info("shot round %d: %s", number, describe(result))
    tb.log.info("at W = 2: %d qubits seeded by BP, %d lane rounds with flips after a seed", seeded,
                seeded_then_flipped)
    if not seeded_then_flipped:
        problems.append("no lane round at W = 2 flipped a qubit after a BP seed")
    await probe_window(tb, rng, PAIRED, "after the BP rounds", problems)
    finish(tb, problems, "BP seed at W = 2")


@cocotb.test()
async def test_round_during_output_stall_at_window(dut):
    tb = await open_bench(dut, "hgp16")
    problems = []
    rng = np.random.default_rng(5700 + tb.seed)
    await start_window(tb, "window on", problems)

    # First round of a heavy error set, which keeps it for the next
    shot = Shot(tb.code, rng)
    for lane in (0, 1):
        shot.error[lane] ^= heavy_error(tb, lane, rng)
    await answer(tb, shot.round_beats(tb.model), "first round of the error set")

    # Round A pairs the set under a stall, a second set arrives in round B
    # and is paired in round C, both sent during the stall
    count = expected_count(tb)
    tb.sink.stall_for(STALL_CYCLES)
    stall_end = tb.sink.stall_until
    await tb.send_round(shot.round_beats(tb.model), label="round A, stalled")
    for lane in (0, 1):
        shot.error[lane] ^= heavy_error(tb, lane, rng)
    beats = shot.round_beats(tb.model)
    frames = [await tb.send_round(beats, label=f"round {name}, sent during the stall") for name in ("B", "C")]
    for name, frame in zip(("B", "C"), frames):
        tb.log.info("round %s accepted at cycle %d, output stalled until %d", name, frame.record.first_cycle,
                    stall_end)
        if frame.record.first_cycle >= stall_end:
            problems.append(f"round {name} was not accepted while the output was stalled")
    await tb.scoreboard.wait_rounds(count + 3, ROUND_TIMEOUT + STALL_CYCLES)
    results = tb.scoreboard.results[-3:]
    for result in results:
        tb.log.info("%s: %s, stalled %d cycles", result.frame.label, describe(result), result.stall_cycles)
        if STOP_DEADLINE in stops(result):
            problems.append(f"{result.frame.label}: deadline stop without a deadline")
    if not results[0].stall_cycles or any(not status.flips for status in results[0].status):
        problems.append(f"round A: {describe(results[0])}, stalled {results[0].stall_cycles} cycles, expected"
                        " flips in both lanes under the stall")

    # Check that the flips overfilled a FIFO, so that a lane waited for the stall to end
    ends = [result.frame.record.last_cycle + status.cycles for result in results for status in result.status]
    tb.log.info("lane ends of rounds A, B and C at cycles %s, stall end %d", ends, stall_end)
    if max(ends) < stall_end:
        problems.append(f"no lane of rounds A, B and C waited for the stall to end (lane ends {ends},"
                        f" stall end {stall_end})")
    await probe_window(tb, rng, PAIRED, "after the stall", problems)
    finish(tb, problems, "round during output stall at W = 2")


@cocotb.test()
async def test_reset_in_window_traffic(dut):
    tb = await open_bench(dut, "hgp16")
    problems = []
    rng = np.random.default_rng(5800 + tb.seed)
    await start_window(tb, "window on", problems)
    shot = Shot(tb.code, rng)
    for number in range(4):
        if number % 2 == 0:
            shot.add_errors(0.02)
        await answer(tb, shot.round_beats(tb.model), f"round {number} before the reset")

    # A round committing into a stalled output, one buffered, a register write in flight
    for lane in (0, 1):
        shot.error[lane] ^= toggled(tb.code.n, rng.choice(tb.code.n, size=40, replace=False))
    await answer(tb, shot.round_beats(tb.model), "first round of a heavy error set")
    tb.sink.stall_for(100000)
    await tb.send_round(shot.round_beats(tb.model), label="heavy round at the reset")
    await tb.send_round(shot.round_beats(tb.model), label="buffered round at the reset")
    for _ in range(2000):
        await tb.clock.edge
        if int(dut.m_axis_cor_tvalid.value):
            break
    else:
        problems.append("setup: no beat waiting on the stalled output")
    tb.lite.delay_probability = 0.9
    tb.lite.delay_limit = 20
    writing = cocotb.start_soon(tb.lite.write(WINDOW_ADDRESS, SINGLE))
    await tb.clock.wait(3)
    tb.log.info("at reset: tvalid %d, awvalid %d, wvalid %d", int(dut.m_axis_cor_tvalid.value),
                int(dut.s_axil_awvalid.value), int(dut.s_axil_wvalid.value))

    # Reset, dropping the traffic and the old scoreboard
    writing.cancel()
    await tb.clock.edge
    problems += drop_scoreboard(tb)
    tb.sink.stall_until = -1
    tb.lite.delay_probability = 0.0
    tb.lite.ready_probability = 1.0
    tb.source.gap_probability = 0.0
    problems += await hold_reset(tb, 10)

    # Read and write WINDOW and offer a frame in the first cycle after reset
    tb.attach_scoreboard()
    reading = cocotb.start_soon(tb.lite.read(WINDOW_ADDRESS))
    writing = cocotb.start_soon(tb.lite.write(WINDOW_ADDRESS, SINGLE))
    sending = cocotb.start_soon(tb.send_round([0x3, 0x5], label="frame in the first cycle"))
    await Timer(1, "ps")
    offered = {name: int(getattr(dut, name).value) for name in FIRST_CYCLE_VALIDS}
    tb.log.info("valids in the first cycle after reset: %s", offered)
    if not all(offered.values()):
        problems.append(f"setup: not every access was offered in the first cycle: {offered}")
    data, response = await reading
    write_response = await writing
    await sending
    await tb.scoreboard.wait_rounds(1, ROUND_TIMEOUT)
    result = tb.scoreboard.results[-1]
    tb.log.info("first-cycle accesses: WINDOW 0x%08x resp %d, write resp %d, frame: %s", data, response,
                write_response, describe(result))
    if data != RESET_VALUES["WINDOW"] or response != RESP_OKAY:
        problems.append(f"WINDOW read in the first cycle: 0x{data:08x} resp {response},"
                        f" expected 0x{RESET_VALUES['WINDOW']:08x}")
    if write_response != RESP_OKAY:
        problems.append(f"WINDOW write of 1 in the first cycle answered {write_response}")
    if stops(result) != [STOP_NO_CODE, STOP_NO_CODE] or result.status[0].round_number != 0:
        problems.append(f"frame in the first cycle: {describe(result)}, expected NO_CODE as round 0")
    problems += await check_state_after_frame(tb, "after reset in window traffic")
    problems += await quiet_output(tb, 300, "after reset in window traffic")
    tb.scoreboard.finish()
    problems += drop_scoreboard(tb)

    # Reload, with W back at 1 and rounds single shot
    tb.attach_scoreboard()
    tb.model.round_number = 1
    await load_code(tb, codes.named_code("hgp16"), None, with_bp=False)
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    await expect_window(tb, SINGLE, SINGLE, "after the reload", problems)
    await probe_window(tb, rng, SINGLE, "after the reset", problems)
    shot = Shot(tb.code, rng)
    for number in range(6):
        shot.add_errors(0.01)
        result = await answer(tb, shot.round_beats(tb.model), f"single-shot round {number} after the reset")
        tb.log.info("single-shot round %d after the reset: %s", number, describe(result))
    finish(tb, problems, "reset in window traffic")
