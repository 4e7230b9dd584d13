# Gate-level rounds against the model

import copy
import os
import time

import cocotb
import numpy as np
from cocotb.triggers import Timer
from cocotb.utils import get_sim_time

from driver import LLR_CLASSES, LLR_RESET, logical_operators
from env import CLOCK_PERIOD_PS
from model import codes, errors
from test_bp import (
    NO_DEADLINE,
    ROUND_TIMEOUT,
    decode,
    describe,
    error_pattern,
    finish,
    frame_beats,
    open_bench,
    predict_lanes,
)
from test_readout import load_code
from test_soft import SPREAD_TABLE, set_table

# The code load is most of the run: 20,951 of 33,618 cycles on hgp16, so the
# soft rounds reuse the loaded code. The four-state netlist run manages
# under two cycles per second, so it takes the 13-qubit surface3 code
# (BOL_GATE_CODE=surface3, 4,244 cycles).
CODE_NAME = os.environ.get("BOL_GATE_CODE", "hgp16")
ROUNDS = int(os.environ.get("BOL_GATE_ROUNDS", "3"))
WINDOW_ROUNDS = int(os.environ.get("BOL_GATE_WINDOW_ROUNDS", str(ROUNDS)))
SOFT_ROUNDS = int(os.environ.get("BOL_GATE_SOFT_ROUNDS", "2"))
SOFT_WINDOW_ROUNDS = int(os.environ.get("BOL_GATE_SOFT_WINDOW_ROUNDS", "1"))
ERROR_RATE = float(os.environ.get("BOL_GATE_ERROR_RATE", "0.1"))
RATE_WINDOW_CYCLES = int(os.environ.get("BOL_GATE_RATE_CYCLES", "100"))
MAX_DRAWS = 100
SOFT_DRAWS = 400
WINDOW = 2
CLEAR_TIMEOUT = 2000
READOUT_TIMEOUT = 90000
TOP_CLASS = LLR_CLASSES - 1
READOUT_PARITIES = (1, 0)


def cycle_now():
    return int(get_sim_time("ps")) // CLOCK_PERIOD_PS


async def report_rate(log):
    # Log the simulator's speed over each window and since the first cycle
    first_cycle = cycle_now()
    first_time = time.monotonic()
    while True:
        window_cycle = cycle_now()
        window_time = time.monotonic()
        await Timer(RATE_WINDOW_CYCLES * CLOCK_PERIOD_PS, unit="ps")
        now = time.monotonic()
        cycle = cycle_now()
        log.info("rate: cycle %d, %.3f cycles/s over the last %d cycles, %.3f since cycle %d (%.0f s)", cycle,
                 (cycle - window_cycle) / (now - window_time), cycle - window_cycle,
                 (cycle - first_cycle) / (now - first_time), first_cycle, now - first_time)


def nonzero_pattern(code, rng):
    # Draw until some check fires, so that every round decodes something
    for _ in range(MAX_DRAWS):
        live = error_pattern(code, rng, ERROR_RATE)
        if any(np.any(lane) for lane in live):
            return live
    raise AssertionError(f"no pattern with a nonzero syndrome on {code.name} in {MAX_DRAWS} draws")


async def decode_beats(tb, beats, label):
    if tb.scoreboard.pending:
        raise AssertionError(f"{label}: {len(tb.scoreboard.pending)} rounds still in flight")
    count = tb.scoreboard.rounds_checked + 1
    await tb.send_round(beats, label=label)
    await tb.scoreboard.wait_rounds(count, ROUND_TIMEOUT)
    return tb.scoreboard.results[-1]


async def start_window(tb, problems):
    # Write W = 2 and put it in force with a frame clear
    await tb.write_window(WINDOW)
    await tb.driver.command("FRAME_CLEAR")
    await tb.driver.wait_status("FRAME_CLEAR_BUSY", 0, CLEAR_TIMEOUT)
    tb.model.clear_frame()
    fields = await tb.driver.read_window()
    tb.log.info("gate rounds: WINDOW reads pending %d, effective %d", fields["pending"], fields["effective"])
    if fields != {"pending": WINDOW, "effective": WINDOW}:
        problems.append(f"WINDOW reads pending {fields['pending']} effective {fields['effective']} after the"
                        f" clear, expected {WINDOW} and {WINDOW}")


async def open_gate_code(dut, name):
    # Load the code with its BP tables and the lightest logical operator of
    # each lane, written only where its mask is set, so that a readout
    # returns one parity beat per lane at the cost of a few table words.
    # Each lane also keeps an operator of the other type that anticommutes
    # with its own, to set the readout's parity.
    code = codes.named_code(name)
    basis = [np.asarray(matrix, dtype=np.uint8) for matrix in logical_operators(code)]
    operators = [matrix[[int(np.argmin(matrix.sum(axis=1)))]] for matrix in basis]
    tb = await open_bench(dut)
    await load_code(tb, code, operators, with_bp=True, skip_zero=True)
    tb.conjugates = []
    for lane in (0, 1):
        rows = [row for row in basis[1 - lane] if int(row.astype(np.int64) @ operators[lane][0]) & 1]
        if not rows or tb.model.lane_syndrome(lane, rows[0]).any():
            raise AssertionError(f"{name}: no operator without syndrome that anticommutes with the"
                                 f" {'XZ'[lane]} lane's operator")
        tb.conjugates.append(rows[0])
    return tb


def lane_key(lane):
    # What the ports show of a lane prediction: the stop, BP's work and the qubits
    return lane.stop, lane.bp_iterations, tuple(lane.qubits())


def soft_classes(code, rng):
    # Random classes, with class 0 and class 15 on two checks of each lane
    classes = []
    for count in (code.mz, code.mx):
        lane = rng.integers(0, LLR_CLASSES, count).astype(np.uint8)
        low, high = rng.choice(count, 2, replace=False)
        lane[low] = 0
        lane[high] = TOP_CLASS
        classes.append(lane)
    return classes


def soft_frame(tb, live, classes):
    return frame_beats(tb, live) + tb.model.class_beats(*classes)


def predicted_keys(tb, frames, parameters):
    # Run the frames in order on a copy of the model
    model = copy.deepcopy(tb.model)
    keys = []
    for beats in frames:
        prediction = model.predict(beats, 0, parameters)
        model.apply(prediction)
        keys.append([lane_key(lane) for lane in prediction.lanes])
    return keys


def soft_pattern(tb, rng, sends):
    # Draw a frame that, sent that many times, decodes apart in both lanes
    # from the same frames with no limit (every entry 127), so that the
    # table's limit bites in each lane. Prefer one that also decodes apart
    # in some lane under the table moved one class up or down, which would
    # show a class read or mapped one entry off. On surface3 only about 2%
    # of draws do, so the first plain one is kept in case none does.
    parameters = tb.driver.snapshot_parameters()
    table = parameters["llr_table"]
    unlimited = [LLR_RESET] * LLR_CLASSES
    moved = [[table[min(value + 1, TOP_CLASS)] for value in range(LLR_CLASSES)],
             [table[max(value - 1, 0)] for value in range(LLR_CLASSES)]]

    def apart(frames, limited, other):
        keys = predicted_keys(tb, frames, dict(parameters, llr_table=other))
        return [any(first[lane] != second[lane] for first, second in zip(limited, keys)) for lane in (0, 1)]

    plain = None
    for draw in range(SOFT_DRAWS):
        live = nonzero_pattern(tb.code, rng)
        classes = soft_classes(tb.code, rng)
        frames = [soft_frame(tb, live, classes)] * sends
        limited = predicted_keys(tb, frames, parameters)
        if not all(apart(frames, limited, unlimited)):
            continue
        if any(any(apart(frames, limited, other)) for other in moved):
            tb.log.info("gate rounds: soft pattern found in %d draws, also apart under the moved tables", draw + 1)
            return frames[0], classes
        if plain is None:
            plain = (frames[0], classes, draw + 1)
    if plain is None:
        raise AssertionError(f"no soft pattern on {tb.code.name} in {SOFT_DRAWS} draws whose decode depends on its"
                             " classes in both lanes")
    tb.log.info("gate rounds: no soft pattern in %d draws apart under the moved tables, taking draw %d", SOFT_DRAWS,
                plain[2])
    return plain[:2]


def readout_pattern(tb, rng, classes):
    # Draw data errors whose hard readout decode differs from a decode of
    # the same residual under the last soft round's classes, so that a
    # readout that read the class store would show. The other type's
    # operator is then added where needed to make the parities 1 in the X
    # lane and 0 in the Z lane, which leaves the residuals as they are.
    parameters = tb.driver.snapshot_parameters()
    model = tb.model
    for _ in range(MAX_DRAWS):
        error = [errors.iid_errors(tb.code.n, ERROR_RATE, rng).astype(np.uint8) for _ in (0, 1)]
        residual = [model.lane_syndrome(lane, error[lane]) for lane in (0, 1)]
        if not any(np.any(lane) for lane in residual):
            continue
        data = [error[lane] ^ model.frame[lane] for lane in (0, 1)]
        hard = model.predict(model.readout_beats(*data), 1, parameters)
        soft = [model.predict_window_lane(lane, residual[lane][None, :], hard.flip_cap, hard.bp_parameters,
                                          classes=classes[lane], llr_table=hard.llr_table) for lane in (0, 1)]
        if [lane_key(lane) for lane in hard.lanes] == [lane_key(lane) for lane in soft]:
            continue
        for lane, wanted in enumerate(READOUT_PARITIES):
            if int(hard.lanes[lane].parity()[0]) != wanted:
                data[lane] = data[lane] ^ tb.conjugates[lane]
        return model.readout_beats(*data)
    raise AssertionError(f"no readout on {tb.code.name} in {MAX_DRAWS} draws whose decode depends on the classes")


async def decode_soft(tb, rng, sends, label):
    # Decode one soft pattern, sent once or twice
    beats, classes = soft_pattern(tb, rng, sends)
    seeded = 0
    for seen in range(sends):
        result = await decode_beats(tb, beats, f"{label}, seen {seen + 1}")
        seeded += sum(status.seeded for status in result.status if status is not None)
    return classes, seeded, result


async def soft_rounds(tb, rng, problems, started):
    # Decode soft rounds on the loaded code under a table whose class 0 maps
    # to 0 and class 15 to 127, at W = 2 (each pattern twice, as for the
    # hard rounds) and at W = 1, with a readout between them. The readout
    # keeps hard messages although SOFT is 1, and its clear puts the pending
    # W = 1 in force.
    if not tb.features.get("soft"):
        raise AssertionError(f"soft rounds need a build with soft reliabilities, FEATURES report {tb.features}")
    sent = tb.scoreboard.rounds_checked
    await set_table(tb, SPREAD_TABLE)
    await tb.driver.set_soft(1)
    seeded = 0
    classes = None
    if WINDOW_ROUNDS and SOFT_WINDOW_ROUNDS:
        for index in range(SOFT_WINDOW_ROUNDS):
            classes, count, result = await decode_soft(tb, rng, 2, f"gate soft W 2 round {index}")
            seeded += count
            tb.log.info("gate rounds: soft W 2 pattern %d of %d done by cycle %d after %.0f s, %s, mismatches %d",
                        index + 1, SOFT_WINDOW_ROUNDS, tb.clock.cycle(), time.monotonic() - started,
                        describe(result), tb.scoreboard.mismatches)
        sent += 2 * SOFT_WINDOW_ROUNDS
    else:
        tb.log.info("gate rounds: no soft rounds at W = 2")
    if classes is None:
        classes, count, result = await decode_soft(tb, rng, 1, "gate soft round before the readout")
        seeded += count
        sent += 1
    if WINDOW_ROUNDS:
        await tb.write_window(1)

    # Read out with SOFT = 1
    beats = readout_pattern(tb, rng, classes)
    count = tb.scoreboard.rounds_checked + 1
    await tb.send_round(beats, tuser=1, label="gate readout with SOFT 1")
    await tb.scoreboard.wait_rounds(count, READOUT_TIMEOUT)
    result = tb.scoreboard.results[-1]
    sent += 1
    tb.log.info("gate rounds: readout with SOFT 1 done by cycle %d after %.0f s, %s, parities %s, mismatches %d",
                tb.clock.cycle(), time.monotonic() - started, describe(result),
                [[hex(word) for word in lane] for lane in result.parity], tb.scoreboard.mismatches)
    if result.kind != "readout":
        problems.append(f"readout with SOFT 1 answered as {result.kind or 'nothing'}")
    fields = await tb.driver.read_window()
    if fields != {"pending": 1, "effective": 1}:
        problems.append(f"WINDOW reads pending {fields['pending']} effective {fields['effective']} after the"
                        " readout, expected 1 and 1")

    # Decode soft rounds at W = 1
    for index in range(SOFT_ROUNDS):
        _, count, result = await decode_soft(tb, rng, 1, f"gate soft W 1 round {index}")
        seeded += count
        tb.log.info("gate rounds: soft W 1 round %d of %d done by cycle %d after %.0f s, %s, mismatches %d",
                    index + 1, SOFT_ROUNDS, tb.clock.cycle(), time.monotonic() - started, describe(result),
                    tb.scoreboard.mismatches)
    sent += SOFT_ROUNDS

    # Check that every soft round and the readout came back
    if tb.scoreboard.rounds_checked != sent:
        problems.append(f"{tb.scoreboard.rounds_checked} rounds checked after the soft rounds, {sent} sent")
    tb.log.info("gate rounds: soft rounds seeded %d qubits", seeded)


@cocotb.test()
async def test_rounds_match_model(dut):
    cocotb.start_soon(report_rate(dut._log))
    started = time.monotonic()

    # Load the code, its BP tables and a logical operator per lane
    tb = await open_gate_code(dut, CODE_NAME)
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    tb.log.info("gate rounds: %s loaded by cycle %d after %.0f s", CODE_NAME, tb.clock.cycle(),
                time.monotonic() - started)

    # Decode the rounds, each checked bit for bit by the scoreboard
    rng = np.random.default_rng(7000 + tb.seed)
    problems = []
    seeded = 0
    for index in range(ROUNDS):
        live = nonzero_pattern(tb.code, rng)
        expected = predict_lanes(tb, live)
        seeded += sum(len(lane.seed) for lane in expected)
        await decode(tb, live, f"gate round {index}")
        tb.log.info("gate rounds: %d of %d done by cycle %d after %.0f s, mismatches %d", index + 1, ROUNDS,
                    tb.clock.cycle(), time.monotonic() - started, tb.scoreboard.mismatches)

    # Check that every round came back and that BP passed qubits on
    if tb.scoreboard.rounds_checked != ROUNDS:
        problems.append(f"{tb.scoreboard.rounds_checked} rounds checked at W = 1, {ROUNDS} sent")
    if seeded == 0:
        problems.append("no round seeded a qubit at W = 1, BP output not exercised")

    # Decode each pattern in two rounds at W = 2
    # The same measured beats go out twice, as a data error that stays for
    # two rounds, because the first round after the clear has no older layer
    # and a check needs both layers unsatisfied to count. Every second
    # pattern runs with BP off, because BP seeds every qubit of most small
    # patterns and would leave the window scores nothing to flip.
    if WINDOW_ROUNDS:
        if not tb.features["window"]:
            raise AssertionError(f"W = 2 rounds need a build with the window, FEATURES report {tb.features}")
        await start_window(tb, problems)
        window_flips = 0
        window_seeded = 0
        bp_iterations = tb.driver.snapshot_parameters()["bp_iterations"]
        for index in range(WINDOW_ROUNDS):
            await tb.driver.set_parameters(bp_iterations=0 if index % 2 else bp_iterations)
            beats = frame_beats(tb, nonzero_pattern(tb.code, rng))
            for seen in ("once", "twice"):
                result = await decode_beats(tb, beats, f"gate W 2 round {index}, seen {seen}")
                window_flips += sum(status.flips for status in result.status if status is not None)
                window_seeded += sum(status.seeded for status in result.status if status is not None)
            tb.log.info("gate rounds: W 2 pattern %d of %d, BP %s, done by cycle %d after %.0f s, %s, mismatches %d",
                        index + 1, WINDOW_ROUNDS, "off" if index % 2 else "on", tb.clock.cycle(),
                        time.monotonic() - started, describe(result), tb.scoreboard.mismatches)
        await tb.driver.set_parameters(bp_iterations=bp_iterations)
        sent = ROUNDS + 2 * WINDOW_ROUNDS
        if tb.scoreboard.rounds_checked != sent:
            problems.append(f"{tb.scoreboard.rounds_checked} rounds checked, {sent} sent")
        if WINDOW_ROUNDS > 1 and window_flips == 0:
            problems.append("no round at W = 2 flipped a qubit, window scoring not exercised")
        if window_seeded == 0:
            problems.append("no round at W = 2 seeded a qubit, BP on the newer layer not exercised")
        tb.log.info("gate rounds: W 2 rounds flipped %d and seeded %d qubits", window_flips, window_seeded)
    hard_cycles = tb.clock.cycle()

    if SOFT_ROUNDS:
        await soft_rounds(tb, rng, problems, started)
        tb.log.info("gate rounds: soft part took %d cycles after %d for the load and the hard rounds",
                    tb.clock.cycle() - hard_cycles, hard_cycles)
    seconds = time.monotonic() - started
    tb.log.info("gate rounds: %d cycles in %.0f s, %.2f cycles/s", tb.clock.cycle(), seconds,
                tb.clock.cycle() / seconds)
    finish(tb, problems, f"gate rounds on {CODE_NAME}")
