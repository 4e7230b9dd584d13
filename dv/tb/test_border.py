# Lane border tests

import copy
import os

import cocotb
import numpy as np
from cocotb.triggers import Timer

from bfm import RESP_OKAY, RESP_SLVERR
from driver import REGISTERS, RESET_VALUES, default_parameters, table_address
from env import Testbench, remember_load
from lane_probes import LanePulses
from scoreboard import STOP_DEADLINE, STOP_NO_CODE, STOP_ZERO, beat_lane, stop_name
from test_corners import (
    LANES,
    NO_DEADLINE,
    ROUND_TIMEOUT,
    after_round,
    decode,
    describe,
    expected_count,
    finish,
    frame_beats,
    open_bench,
    pattern_with_flips,
    stops,
    zero_pattern,
)
from test_reset import INPUT_VALIDS, READY_OUTPUTS, VALID_OUTPUTS, drop_scoreboard, idle_inputs

TEST_BUILDS = {
    "test_deadline_cut_points": "test",
    "test_deadline_inside_sweep": "test",
    "test_deadline_inside_seed_at_ports": "bp",
    "test_deadline_after_bp_small_reserve": "bp",
    "test_credits_at_commit": "test",
    "test_credits_release_offsets": "test",
    "test_credits_inside_seed": "bp",
    "test_credits_stall_identical_beats": "test",
    "test_reset_ports_closed": "test",
    "test_reset_mid_traffic_credits": "test",
    "test_reset_pulse_mid_round": "test",
    "test_reset_pulse_at_buffered_start": "test",
    "test_frame_clear_after_status": "test",
    "test_load_request_after_round": "test",
    "test_readout_after_clear_and_readout": "bp",
}

# Border figures of the specification
BORDER_IN = 2
BORDER_OUT = 2
STATUS_GUARD = 24
GUARD = STATUS_GUARD + BORDER_OUT
FIFO_DEPTH = 32 + BORDER_IN + BORDER_OUT
# A lane's count starts at the FIFO's depth (SPEC-OUT-4)
LANE_ROOM = FIFO_DEPTH
ZERO_ANSWER_LIMIT = 40
RESET_CLOSED_CYCLES = 3
ACCEPT_LIMIT = 8

# BOL_BORDER_SWEEP=full widens every sweep (outside CI)
FULL_SWEEP = os.environ.get("BOL_BORDER_SWEEP", "") == "full"
CUT_SPAN = 2
CI_COMMITS = 3
SHORT_FRAME = [0]
SEED_LONG = 16


def check_guard(tb, problems):
    if tb.features["guard"] != GUARD:
        problems.append(f"FEATURES reports the guard G = {tb.features['guard']}, the specification gives {GUARD}")


def status_beats(prediction, lane):
    # Count the beats an uncut answer puts in one lane's FIFO
    if prediction.kind not in ("decode", "readout"):
        return 1
    return len(prediction.lanes[lane].correction_beats()) + 1


# Deadline cuts


async def reference_round(tb, live, label):
    # Decode without a deadline and note each commit start, in cycles from
    # the round's last syndrome beat
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    pulses = LanePulses(tb)
    pulses.start()
    result = await decode(tb, live, label)
    await tb.clock.wait(2)
    pulses.stop()
    last = result.frame.record.last_cycle
    end = max(result.status_presented) + 1
    starts = [[cycle - last for cycle in pulses.between(lane, "commit_start", last, end)] for lane in (0, 1)]
    return result, starts, pulses, last


class CutLog:
    # Keep every cut round of a sweep, per lane and deadline
    def __init__(self):
        self.record = [dict(), dict()]
        self.margins = []
        self.over_guard = [[], []]
        self.prediction = None
        self.zero_latencies = []

    def cut_points(self, lane):
        first = {}
        for deadline in sorted(self.record[lane]):
            first.setdefault(self.record[lane][deadline][1], deadline)
        return first

    def check_monotonic(self, lane, problems, label):
        last = None
        for deadline in sorted(self.record[lane]):
            _, flips, seeded, _ = self.record[lane][deadline]
            if last is not None and (seeded, flips) < last[1]:
                problems.append(f"{label}: {LANES[lane]} makes {seeded} seeds and {flips} flips at D {deadline},"
                                f" fewer than at D {last[0]}")
            last = (deadline, (seeded, flips))

    def summary(self):
        # Give the least margin of the last status beat to D, and the
        # cycles used past D - G in each lane's cuts
        margin = min(self.margins) if self.margins else None
        spread = [sorted(set(values)) for values in self.over_guard]
        return margin, spread


async def cut_round(tb, live, deadline, label, problems, log):
    # One round at deadline D checked at the ports, then a probe round. The
    # live syndrome is the same in every round, so one model prediction
    # serves them all.
    await tb.driver.set_parameters(deadline=deadline)
    beats = frame_beats(tb, live)
    key = id(live)
    if log.prediction is None or log.prediction[0] != key:
        log.prediction = (key, tb.model.predict(beats, 0, tb.driver.snapshot_parameters()))
    prediction = log.prediction[1]
    stops_before = list(tb.scoreboard.deadline_stops)
    count = expected_count(tb) + 1
    await tb.send_round(beats, label=label)
    await tb.scoreboard.wait_rounds(count, ROUND_TIMEOUT)
    result = tb.scoreboard.results[-1]
    cut_lanes = 0
    for lane in (0, 1):
        status = result.status[lane]
        if status is None:
            problems.append(f"{label}: {LANES[lane]} status missing")
            continue
        log.record[lane][deadline] = (status.stop, status.flips, status.seeded, status.cycles)
        if status.stop != STOP_DEADLINE:
            continue
        cut_lanes += 1

        # Compare with the model's first flips and seeds apart from the
        # scoreboard, replaying BP at the iterations run when the reserve cut it
        lane_prediction = prediction.lanes[lane]
        if status.bp_iterations < lane_prediction.bp_iterations:
            caps = [result.status[index].bp_iterations for index in (0, 1)]
            lane_prediction = tb.model.predict(beats, 0, tb.driver.snapshot_parameters(), bp_caps=caps).lanes[lane]
        expected = lane_prediction.correction_beats(min(status.flips, lane_prediction.flips),
                                                    min(status.seeded, len(lane_prediction.seed)))
        if result.lane_beats[lane] != [int(beat) for beat in expected]:
            problems.append(f"{label}: {LANES[lane]} beats are not the model's first {status.seeded} seeds"
                            f" and {status.flips} flips")
        log.over_guard[lane].append(status.cycles - (deadline - GUARD))
        if status.cycles < deadline - GUARD:
            problems.append(f"{label}: {LANES[lane]} cut after {status.cycles} cycles,"
                            f" before D - G = {deadline - GUARD}")

    # Require both status beats by the deadline when nothing stalled
    last = result.frame.record.last_cycle
    latest = max(presented - last for presented in result.status_presented if presented is not None)
    tb.log.info("%s: %s, last status beat after %d cycles", label, describe(result), latest)
    if not result.stall_cycles:
        log.margins.append(deadline - latest)
        if latest > deadline:
            problems.append(f"{label}: last status beat presented {latest} cycles after the last syndrome beat")
    seen = [after - before for after, before in zip(tb.scoreboard.deadline_stops, stops_before)]
    if sum(seen) != cut_lanes:
        problems.append(f"{label}: the scoreboard counted {seen} deadline stops, {cut_lanes} seen")

    # Probe the frame after the cut, on an idle block, which must also
    # answer within the zero-syndrome limit
    probe = await decode(tb, zero_pattern(tb.code), f"probe after {label}")
    if stops(probe) != [STOP_ZERO, STOP_ZERO]:
        problems.append(f"probe after {label}: {describe(probe)}")
    log.zero_latencies.append(probe.latency)
    if probe.latency > ZERO_ANSWER_LIMIT:
        problems.append(f"probe after {label}: zero syndrome answered after {probe.latency} cycles")
    return result


def check_cut_offsets(tb, log, starts, problems, label, commits):
    # The cut point of commit k is the first D that gives k + 1 flips, and
    # the deadlines swept around each listed commit must find it exactly.
    # A commit starts while fewer than D - G cycles have passed, and its
    # commit_start pulse comes in the cycle of that decision or the next.
    offsets = []
    for lane in (0, 1):
        log.check_monotonic(lane, problems, label)
        flips = {d: entry[1] for d, entry in log.record[lane].items()}
        lane_offsets = []
        for index in commits[lane]:
            start = starts[lane][index]
            above = [d for d in flips if flips[d] > index]
            below = [d for d in flips if flips[d] <= index]
            point = min(above) if above else None
            if point is None or not below or point - 1 not in below:
                problems.append(f"{label}: {LANES[lane]} lane commit {index} (start {start}) has no exact cut point"
                                f" among the deadlines swept")
                continue
            lane_offsets.append(point - start)
        tb.log.info("%s: %s lane, cut point minus commit start %s", label, LANES[lane], lane_offsets)
        offsets += lane_offsets
    if len(set(offsets)) > 1:
        problems.append(f"{label}: commits are cut at different offsets from their start {sorted(set(offsets))}")
    if offsets and offsets[0] not in (GUARD - 1, GUARD):
        problems.append(f"{label}: a commit that starts c cycles after the last beat is cut at D = c + {offsets[0]},"
                        f" expected c + {GUARD - 1} or c + {GUARD}")
    if not offsets:
        problems.append(f"{label}: no cut point was found")
    return offsets


@cocotb.test()
async def test_deadline_cut_points(dut):
    tb = await open_bench(dut, "hgp12")
    rng = np.random.default_rng(4100 + tb.seed)
    problems = []
    check_guard(tb, problems)

    # Time each commit start of an uncut round from its last syndrome beat
    live, plans = pattern_with_flips(tb, rng, 6, 5)
    reference, starts, _, _ = await reference_round(tb, live, "uncut reference")
    tb.log.info("reference: %s, latency %d", describe(reference), reference.latency)
    for lane in (0, 1):
        tb.log.info("%s lane commit starts after the last beat: %s", LANES[lane], starts[lane])
        if len(starts[lane]) != plans[lane].flips:
            problems.append(f"{LANES[lane]} lane: {len(starts[lane])} commit starts for {plans[lane].flips} flips")

    # Sweep D a few cycles either side of every cut point and past the end
    deadlines = set()
    span = 6 if FULL_SWEEP else CUT_SPAN
    for lane in (0, 1):
        for start in starts[lane] if FULL_SWEEP else starts[lane][:CI_COMMITS]:
            deadlines.update(range(start + GUARD - span, start + GUARD + span + 1))
    end = reference.latency
    deadlines.update(range(end - 2, end + GUARD + 3, 1 if FULL_SWEEP else 4))
    log = CutLog()
    for index, deadline in enumerate(sorted(deadlines)):
        await cut_round(tb, live, deadline, f"D {deadline}", problems, log)
        if index % 25 == 0:
            tb.log.info("cut points: %d of %d deadlines, cuts X %s Z %s", index + 1, len(deadlines),
                        sorted(log.cut_points(0)), sorted(log.cut_points(1)))

    # Check every flip count as a cut point, at one offset from its commit
    for lane in (0, 1):
        counted = plans[lane].flips if FULL_SWEEP else min(plans[lane].flips, CI_COMMITS)
        missing = [k for k in range(counted) if k not in log.cut_points(lane)]
        if missing:
            problems.append(f"{LANES[lane]} lane never cut after {missing} flips")
        late = [d for d, entry in log.record[lane].items() if entry[0] == STOP_DEADLINE and d - GUARD > end]
        if late:
            problems.append(f"{LANES[lane]} lane cut at D {late}, past the uncut round's {end} cycles plus G")
    check_cut_offsets(tb, log, starts, problems, "cut points",
                      [range(len(starts[lane]) if FULL_SWEEP else min(CI_COMMITS, len(starts[lane])))
                       for lane in (0, 1)])
    margin, spread = log.summary()
    tb.log.info("cut points: %d rounds, least margin of the last status beat to D %s cycles,"
                " cycles used minus D - G in cut lanes X %s Z %s, zero rounds answered in %d to %d cycles",
                len(deadlines), margin, *spread, min(log.zero_latencies), max(log.zero_latencies))
    for lane in (0, 1):
        if spread[lane] and min(spread[lane]) != 0:
            problems.append(f"{LANES[lane]} lane: no cut stopped at exactly D - G cycles used, least"
                            f" {min(spread[lane])} over")
    finish(tb, problems, "deadline cut points")


# BP seeds


async def open_bp_code(dut):
    # Load the code of the readout tests, with BP and the logical operators,
    # so that every test of this module on the BP build keeps one load
    from test_readout import open_code

    return await open_code(dut, "hgp16")


def strong_seed_parameters(reserve=0):
    # Run one strong iteration, which negates every qubit in two unsatisfied
    # checks
    return {"bp_iterations": 1, "bp_prior": 32, "bp_scale": 15, "bp_reserve": reserve}


def long_seed_live(tb, rng, least, tries=300):
    from test_bp import predict_lanes

    for _ in range(tries):
        density = float(rng.uniform(0.1, 0.3))
        live = [(rng.random(tb.code.mz) < density).astype(np.uint8),
                (rng.random(tb.code.mx) < density).astype(np.uint8)]
        lanes = predict_lanes(tb, live)
        if min(len(lane.seed) for lane in lanes) >= least and all(lane.flips >= 1 for lane in lanes):
            return live, lanes
    raise AssertionError(f"no syndrome seeds {least} qubits in both lanes with an SSF flip after")


@cocotb.test()
async def test_deadline_inside_seed_at_ports(dut):
    from test_bp import iteration_cycles

    tb = await open_bp_code(dut)
    rng = np.random.default_rng(4300 + tb.seed)
    problems = []
    check_guard(tb, problems)
    # Keep the guard free after the last iteration with the reserve
    await tb.driver.set_parameters(deadline=NO_DEADLINE, **strong_seed_parameters(GUARD))
    live, lanes = long_seed_live(tb, rng, SEED_LONG)
    reference = await decode(tb, live, "uncut reference")
    tb.log.info("reference: %s, latency %d, model seeds %d and %d", describe(reference), reference.latency,
                *(len(lane.seed) for lane in lanes))

    # Sweep D from before the seed to past its end
    period = max(iteration_cycles(tables.beats) for tables in tb.model.bp_tables)
    deadline = period + GUARD
    log = CutLog()
    seen_full = 0
    while seen_full < (8 if FULL_SWEEP else 3):
        await cut_round(tb, live, deadline, f"D {deadline}", problems, log)
        seeded = [log.record[lane][deadline][2] for lane in (0, 1)]
        if all(seeded[lane] >= len(lanes[lane].seed) for lane in (0, 1)):
            seen_full += 1
        if deadline > period + GUARD + 400:
            problems.append("the seed did not end within 400 cycles of the first iteration")
            break
        # Step one cycle until the first seed, then two in CI
        deadline += 1 if FULL_SWEEP or not any(seeded) else 2
    for lane in (0, 1):
        log.check_monotonic(lane, problems, "seed")
        counts = sorted({entry[2] for entry in log.record[lane].values()})
        tb.log.info("%s lane: seeded counts seen %s of %d", LANES[lane], counts, len(lanes[lane].seed))
        inside = [count for count in counts if 0 < count < len(lanes[lane].seed)]
        if len(inside) < (len(lanes[lane].seed) - 2 if FULL_SWEEP else len(lanes[lane].seed) // 3):
            problems.append(f"{LANES[lane]} lane: the deadline cut the seed at {inside} only")
    margin, spread = log.summary()
    tb.log.info("seed: least margin of the last status beat to D %s, cycles used minus D - G X %s Z %s", margin,
                *spread)
    finish(tb, problems, "deadline inside a seed at the ports")


@cocotb.test()
async def test_deadline_after_bp_small_reserve(dut):
    from test_bp import iteration_cycles

    tb = await open_bp_code(dut)
    rng = np.random.default_rng(4350 + tb.seed)
    problems = []
    period = max(iteration_cycles(tables.beats) for tables in tb.model.bp_tables)

    # Try BP_RESERVE 0, 4 and G with deadlines from where one iteration just
    # fits to a guard past it. The last status beat must still come by D.
    await tb.driver.set_parameters(deadline=NO_DEADLINE, **strong_seed_parameters())
    live, _ = long_seed_live(tb, rng, SEED_LONG)
    late = {}
    for reserve in (0, 4, GUARD):
        await tb.driver.set_parameters(bp_reserve=reserve)
        log = CutLog()
        step = 1 if FULL_SWEEP or reserve < GUARD else 3
        for deadline in range(period + reserve, period + reserve + GUARD + 8, step):
            label = f"reserve {reserve}, D {deadline}"
            before = len(problems)
            result = await cut_round(tb, live, deadline, label, problems, log)
            if any("last status beat presented" in problem for problem in problems[before:]):
                last = result.frame.record.last_cycle
                late[label] = (reserve, max(result.status_presented) - last - deadline)
        tb.log.info("reserve %d: least margin of the last status beat to D %s", reserve, log.summary()[0])

    # Report the late rounds once. The scoreboard finds the same rounds late
    # and their cycles used past D, which this summary stands for.
    if late:
        problems[:] = [problem for problem in problems if "last status beat presented" not in problem]
        tb.scoreboard.errors[:] = [
            error for error in tb.scoreboard.errors
            if not any(f"({label})" in error for label in late)
            or not ("Z status presented" in error or "DEADLINE cut at" in error)]
        reserves = sorted({reserve for reserve, _ in late.values()})
        worst = max(over for _, over in late.values())
        problems.insert(0, f"with BP_RESERVE {reserves} the last status beat came up to {worst} cycles after D"
                           f" in {len(late)} rounds")
    finish(tb, problems, "deadline after BP with a small reserve")


# Output credits


def room_cut(lane_prediction, free):
    # Walk the seeds and commits of one lane against a free count that
    # nothing returns to: a seeded qubit that starts a beat needs that beat
    # and the status beat, a commit its beats and the status beat. Returns
    # the seeds and flips made, the free count left and the shortfall
    # (need - free) of the step that waited, and the free counts that commits
    # met exactly.
    used = 0
    seeded = 0
    exact = 0
    seed = lane_prediction.seed
    for index in range(len(seed)):
        if index % 4 == 0:
            if free - used < 2:
                return seeded, 0, free - used, 2 - (free - used), exact
            exact += free - used == 2
            used += 1
        seeded += 1
    commits = lane_prediction.plan.commits if lane_prediction.plan is not None else []
    for index, commit in enumerate(commits):
        need = (len(commit.qubits) + 3) // 4 + 1
        if free - used < need:
            return seeded, index, free - used, need - (free - used), exact
        exact += free - used == need
        used += need - 1
    return seeded, len(commits), free - used, 0, exact


class ReleaseGate:
    # Hold the correction port off, release exactly a number of beats from
    # a given cycle, then open it for good from another cycle
    def __init__(self, tb):
        self.tb = tb
        self.sink = tb.sink
        self.opened = None
        self.limit = 0
        self.final = None
        self.count = 0
        self.released = [0, 0]
        self.sink.stall_until = -1
        self.sink.add_listener(self.on_beat)
        self.sink.set_ready_pattern(self.ready)

    def ready(self, cycle):
        if self.final is not None and cycle >= self.final:
            return True
        return self.opened is not None and cycle >= self.opened and self.count < self.limit

    def on_beat(self, beat):
        if self.final is not None and beat.cycle >= self.final:
            return
        if self.opened is not None and beat.cycle >= self.opened:
            self.count += 1
            self.released[beat_lane(beat.user)] += 1

    def release(self, cycle, beats):
        self.opened = cycle
        self.limit = beats

    def open_at(self, cycle):
        self.final = cycle

    def close(self):
        self.sink.listeners.remove(self.on_beat)
        self.sink.set_random_stalls(1.0)


def room_outcome(lane_prediction, free):
    # Give the stop, seeds and flips of one lane under a free count
    seeded, flips, _, _, _ = room_cut(lane_prediction, free)
    full = seeded == len(lane_prediction.seed) and flips == lane_prediction.flips
    return (lane_prediction.stop if full else STOP_DEADLINE, seeded, flips)


class CreditLog:
    # Each lane of each scenario: its model prediction, the entries taken
    # and given back before the deadline, and what it did. The room that
    # the lane starts from is found from all of them together, and must
    # be the specification's.
    ROOMS = range(LANE_ROOM - 8, FIFO_DEPTH + 9)

    def __init__(self):
        self.entries = [[], []]

    def add(self, label, lane, lane_prediction, offset, held, seen):
        self.entries[lane].append((label, lane_prediction, offset, held, seen))

    @staticmethod
    def outcomes(lane_prediction, free, held):
        return {room_outcome(lane_prediction, free + extra) for extra in {0, held}}

    def rooms(self, lane):
        # Keep the rooms that agree with every scenario of the lane
        found = set(self.ROOMS)
        for _, lane_prediction, offset, held, seen in self.entries[lane]:
            found &= {room for room in self.ROOMS if seen in self.outcomes(lane_prediction, room + offset, held)}
        return found

    def check(self, problems):
        rooms = [self.rooms(lane) for lane in (0, 1)]
        for lane in (0, 1):
            if not self.entries[lane]:
                continue
            if not rooms[lane]:
                # No single room explains the lane, so entries were lost or doubled
                wrong = [entry[0] for entry in self.entries[lane]
                         if entry[4] not in self.outcomes(entry[1], LANE_ROOM + entry[2], entry[3])]
                problems.append(f"no room of the {LANE_NAMES_LONG[lane]} agrees with every scenario,"
                                f" the room of {LANE_ROOM} fails in {wrong[:4]}")
        lanes_off = [lane for lane in (0, 1) if rooms[lane] and LANE_ROOM not in rooms[lane]]
        if lanes_off:
            text = ", ".join(f"{LANE_NAMES_LONG[lane]} {sorted(rooms[lane])}" for lane in lanes_off)
            problems.append(f"under a stalled output the lanes start from a room of {text} entries,"
                            f" the specification gives {LANE_ROOM}")
        return rooms

    def states(self, lane, room):
        # Count the shortfalls at the waiting step, the steps at exact room
        # and the free counts at the status, at the given room
        short = {}
        exact = 0
        status = {}
        for _, lane_prediction, offset, held, seen in self.entries[lane]:
            for extra in sorted({0, held}):
                if room_outcome(lane_prediction, room + offset + extra) == seen:
                    _, _, left, shortfall, steps = room_cut(lane_prediction, room + offset + extra)
                    if shortfall:
                        short[shortfall] = short.get(shortfall, 0) + 1
                    exact += steps
                    status[left] = status.get(left, 0) + 1
                    break
        return short, exact, status


LANE_NAMES_LONG = ("X lane", "Z lane")


async def credit_scenario(tb, label, prefill, live, parameters, release, offset, deadline, problems, log,
                          heavy=None, quiet=200, zero_prefill=False):
    # Under a stall from before the rounds: an optional heavy round and
    # prefill frames take entries of both lanes, then a round with the
    # deadline inside the stall. Exactly release beats leave the port
    # offset cycles after its last syndrome beat, and the port opens after
    # the deadline. Each lane must make the seeds and flips that its room,
    # less the entries taken and plus those given back, allows.
    count = expected_count(tb)
    shadow = copy.deepcopy(tb.model)
    used = [0, 0]
    first_beat = len(tb.sink.beats)
    gate = ReleaseGate(tb)
    base = dict(tb.driver.snapshot_parameters())
    try:
        if heavy is not None:
            await tb.driver.set_parameters(deadline=NO_DEADLINE, bp_iterations=0)
            measured = [np.asarray(heavy[lane], dtype=np.uint8) ^ shadow.frame_syndrome(lane) for lane in (0, 1)]
            beats = shadow.syndrome_beats(*measured)
            prediction = shadow.predict(beats, 0, tb.driver.snapshot_parameters())
            for lane in (0, 1):
                used[lane] += status_beats(prediction, lane)
            shadow.apply(prediction)
            await tb.send_round(beats, label=f"{label}: heavy round")
        for index in range(prefill):
            # Send short frames, or zero rounds that the lanes answer themselves
            beats = SHORT_FRAME
            if zero_prefill:
                beats = shadow.syndrome_beats(shadow.frame_syndrome(0), shadow.frame_syndrome(1))
            await tb.send_round(beats, label=f"{label}: prefill {index}")
            shadow.apply(shadow.predict(beats, 0, tb.driver.snapshot_parameters()))
            used = [value + 1 for value in used]
        await tb.clock.wait(quiet)

        # Send the round under test
        await tb.driver.set_parameters(deadline=deadline, **parameters)
        measured = [np.asarray(live[lane], dtype=np.uint8) ^ shadow.frame_syndrome(lane) for lane in (0, 1)]
        beats = shadow.syndrome_beats(*measured)
        prediction = shadow.predict(beats, 0, tb.driver.snapshot_parameters())
        frame = await tb.send_round(beats, label=f"{label}: round")
        last = frame.record.last_cycle
        gate.release(last + offset, release)
        gate.open_at(last + deadline + 2 * GUARD)
        await tb.scoreboard.wait_rounds(count + prefill + 1 + (heavy is not None), ROUND_TIMEOUT + deadline)
    finally:
        gate.close()
    await tb.driver.set_parameters(**base)
    result = tb.scoreboard.results[-1]

    # Allow one entry more for the lane of the beat waiting at the port,
    # which may have left its FIFO already
    held_index = first_beat + gate.count
    held_lane = beat_lane(tb.sink.beats[held_index].user) if held_index < len(tb.sink.beats) else None
    for lane in (0, 1):
        status = result.status[lane]
        seen = (status.stop, status.seeded, status.flips) if status is not None else None
        offset_entries = gate.released[lane] - used[lane]
        held = int(held_lane == lane)
        log.add(label, lane, prediction.lanes[lane], offset_entries, held, seen)
        wanted = sorted(CreditLog.outcomes(prediction.lanes[lane], LANE_ROOM + offset_entries, held))
        tb.log.info("%s: %s lane, %d entries taken, %d given back%s, at the room of %d the model gives %s, seen %s",
                    label, LANES[lane], used[lane], gate.released[lane],
                    " and one for the waiting beat" if held else "", LANE_ROOM,
                    " or ".join(f"{stop_name(item[0])} after {item[1]} seeds and {item[2]} flips" for item in wanted),
                    status.describe() if status is not None else "nothing")

    # Probe the frame after the round
    probe = await decode(tb, zero_pattern(tb.code), f"probe after {label}")
    if stops(probe) != [STOP_ZERO, STOP_ZERO]:
        problems.append(f"probe after {label}: {describe(probe)}")
    return result, prediction


def check_states(tb, log, rooms, problems, label, wanted_short=(1, 2), exact=True, status_rooms=(0, 1)):
    # Require the credit states that the scenarios should reach
    for lane in (0, 1):
        if not rooms[lane]:
            continue
        short, steps, status = log.states(lane, min(rooms[lane]))
        tb.log.info("%s: %s lane at a room of %d: waited %s entries short, %d steps at exact room, status pushed"
                    " with %s free", label, LANES[lane], min(rooms[lane]), dict(sorted(short.items())), steps,
                    dict(sorted(status.items())))
        missing = [value for value in wanted_short if not short.get(value)]
        if missing:
            problems.append(f"{label}: {LANES[lane]} lane never waited {missing} entries short")
        if exact and not steps:
            problems.append(f"{label}: {LANES[lane]} lane never stepped at exactly the room it needed")
        missing = [value for value in status_rooms if not status.get(value)]
        if missing:
            problems.append(f"{label}: {LANES[lane]} lane never pushed its status with {missing} free")


def heavy_pattern(tb, rng, least_flips):
    live, _ = pattern_with_flips(tb, rng, 12, least_flips)
    return live


async def aim_room(tb, live, problems, log, parameters=None):
    # Find the room each lane starts from with one scenario that leaves
    # either room a few entries, so that later prefills can aim at any free
    # count without holding a frame off for good
    await credit_scenario(tb, "room", LANE_ROOM - 2, live, parameters or {}, 0, 0, 800, problems, log)
    rooms = [log.rooms(lane) for lane in (0, 1)]
    room = min(min(found) for found in rooms) if all(rooms) else LANE_ROOM
    tb.log.info("rooms that agree with the first scenario: X %s, Z %s; prefills aim at %d", sorted(rooms[0]),
                sorted(rooms[1]), room)
    return room


@cocotb.test()
async def test_credits_at_commit(dut):
    tb = await open_bench(dut, "hgp12")
    rng = np.random.default_rng(4400 + tb.seed)
    problems = []
    log = CreditLog()
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    live = heavy_pattern(tb, rng, 8)
    room = await aim_room(tb, live, problems, log)

    # Leave 0 to 3 entries at the first commit, then give 0 to 2 back
    frees = range(0, 6) if FULL_SWEEP else range(0, 4)
    releases = range(0, 5) if FULL_SWEEP else range(0, 3)
    for free in frees:
        for release in releases:
            await credit_scenario(tb, f"{free} free, {release} released", room - free, live, {}, release,
                                  150 + 37 * release, 800, problems, log)

    # Put a heavy round ahead, so that the released beats are corrections
    heavy = heavy_pattern(tb, rng, 6)
    for release in (3, 7):
        ahead = tb.model.predict(frame_beats(tb, heavy), 0, dict(tb.driver.snapshot_parameters(),
                                                                 deadline=NO_DEADLINE))
        prefill = room - max(status_beats(ahead, lane) for lane in (0, 1)) - 1
        await credit_scenario(tb, f"heavy round ahead, {release} released", prefill, live, {}, release, 60, 800,
                              problems, log, heavy=heavy)

    # Fill with zero rounds, which the lanes answer themselves
    for free in (1, 2):
        await credit_scenario(tb, f"{free} free after zero rounds", room - free, live, {}, 1, 150, 800, problems,
                              log, zero_prefill=True)
    rooms = log.check(problems)
    check_states(tb, log, rooms, problems, "credits at a commit")
    finish(tb, problems, "credits at a commit")


@cocotb.test()
async def test_credits_release_offsets(dut):
    tb = await open_bench(dut, "hgp12")
    rng = np.random.default_rng(4500 + tb.seed)
    problems = []
    log = CreditLog()
    live = heavy_pattern(tb, rng, 8)
    _, starts, _, _ = await reference_round(tb, live, "uncut reference")
    tb.log.info("reference commit starts X %s Z %s", *starts)
    room = await aim_room(tb, live, problems, log)

    # Release beats at every offset around the start of the commit that
    # waits one short (the second with two free entries, the first with
    # one), so that they come back before, at and after its room check
    for free, release in ((2, 1), (1, 2)):
        waiting = starts[0][1 if free == 2 else 0]
        window = range(waiting - 24, waiting + 25) if FULL_SWEEP else range(waiting - 5, waiting + 4)
        for offset in window:
            label = f"{free} free, {release} released at +{offset}"
            await credit_scenario(tb, label, room - free, live, {}, release, offset, 600, problems, log)
    log.check(problems)
    finish(tb, problems, "credits against release offsets")


@cocotb.test()
async def test_credits_inside_seed(dut):
    tb = await open_bp_code(dut)
    rng = np.random.default_rng(4600 + tb.seed)
    problems = []
    log = CreditLog()
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    strong = strong_seed_parameters()
    await tb.driver.set_parameters(**strong)
    live, lanes = long_seed_live(tb, rng, SEED_LONG)
    await tb.driver.set_parameters(**{key: RESET_VALUES[register] for key, register in
                                      (("bp_iterations", "BP_ITERATIONS"), ("bp_prior", "BP_PRIOR"),
                                       ("bp_scale", "BP_SCALE"), ("bp_reserve", "BP_RESERVE"))})
    tb.log.info("seeds of %d and %d qubits, then %d and %d flips", *(len(lane.seed) for lane in lanes),
                *(lane.flips for lane in lanes))
    room = await aim_room(tb, live, problems, log, strong)

    # Stop the seed at its first beats, then give 0 to 2 entries back
    frees = range(0, 7) if FULL_SWEEP else (0, 1, 2)
    for free in frees:
        for release in (0, 1, 2) if FULL_SWEEP else (0, 1):
            await credit_scenario(tb, f"seed with {free} free, {release} released", room - free, live, strong,
                                  release, 40 + 30 * release, 600, problems, log)
    rooms = log.check(problems)
    check_states(tb, log, rooms, problems, "credits inside a seed", exact=True, status_rooms=(0, 1))
    finish(tb, problems, "credits inside a seed")


def lane_streams(beats):
    # Split the beats by lane and mask the status fields that vary by run
    mask = ~(0xFFFF << 44 | 0xFFFF) & ((1 << 64) - 1)
    lanes = [[], []]
    for beat in beats:
        data = beat.data & mask if beat.user & 3 == 1 else beat.data
        lanes[beat_lane(beat.user)].append((data, beat.user, beat.last))
    return lanes


@cocotb.test()
async def test_credits_stall_identical_beats(dut):
    tb = await open_bench(dut, "hgp12")
    rng = np.random.default_rng(4700 + tb.seed)
    problems = []
    await tb.driver.set_parameters(deadline=NO_DEADLINE)

    # Mix heavy rounds on both lanes with short frames and zero rounds
    patterns = []
    for index in range(10 if FULL_SWEEP else 4):
        patterns.append(("round", heavy_pattern(tb, rng, 6)))
        if index % 2:
            patterns.append(("short", None))
        if index % 3 == 2:
            patterns.append(("round", zero_pattern(tb.code)))

    async def run(label, ready):
        await tb.driver.command("FRAME_CLEAR")
        await tb.driver.wait_status("FRAME_CLEAR_BUSY", 0)
        tb.model.clear_frame()
        count = expected_count(tb)
        shadow = copy.deepcopy(tb.model)
        start = len(tb.sink.beats)
        if ready is not None:
            tb.sink.set_ready_pattern(ready)
        for kind, live in patterns:
            if kind == "short":
                beats = SHORT_FRAME
            else:
                beats = shadow.syndrome_beats(*[live[lane] ^ shadow.frame_syndrome(lane) for lane in (0, 1)])
            shadow.apply(shadow.predict(beats, 0, {"deadline": NO_DEADLINE}))
            await tb.send_round(beats, label=f"{label}: {kind}")
        await tb.scoreboard.wait_rounds(count + len(patterns), 200000)
        tb.sink.set_random_stalls(1.0)
        beats = tb.sink.beats[start:]
        tb.log.info("%s: %d beats, output held off %d cycles so far", label, len(beats),
                    len(tb.sink.ready_low_cycles))
        return lane_streams(beats)

    # Run with no stall, a long hold with single-beat releases, alternate
    # cycles, random ready and bursts
    pace = np.random.default_rng(4701 + tb.seed)
    holds = {}

    def held(cycle):
        # Hold 400 cycles from the first call, then take one beat in nine
        base = holds.setdefault("base", cycle)
        return cycle - base > 400 and (cycle - base) % 9 == 0

    runs = [("no stall", None),
            ("one beat in nine after a hold", held),
            ("alternate cycles", lambda cycle: cycle % 2 == 0),
            ("random 0.2", lambda cycle: pace.random() < 0.2),
            ("bursts", lambda cycle: (cycle // 37) % 3 == 0)]
    streams = []
    for label, ready in runs:
        holds.clear()
        streams.append(await run(label, ready))
    for (label, _), other in zip(runs[1:], streams[1:]):
        for lane in (0, 1):
            if other[lane] != streams[0][lane]:
                problems.append(f"{label}: {LANES[lane]} lane beats differ from the run without stalls")
    finish(tb, problems, "stall-identical beats with credits")


# Hash-set sweep


@cocotb.test()
async def test_deadline_inside_sweep(dut):
    from test_sweep_fallback import filling_commits, tight_code, tight_live

    tb = Testbench(dut)
    code, qubits = tight_code()
    tb.code = code
    await tb.start(keep=lambda: tb.plan_load(code).load)
    tb.require_build(max_qubits=512, max_gens=256)
    tb.attach_scoreboard()
    await tb.load_code(code, models=[tb.model], brisk=True)
    problems = []
    check_guard(tb, problems)

    # Pick a round whose epoch after one commit fills the set and sweeps
    live_x, plan = tight_live(tb.model.tables[0], qubits)
    crowded = filling_commits(tb.model.tables[0], plan)[0]
    live = [live_x, np.zeros(code.mx, dtype=np.uint8)]
    reference, starts, pulses, last = await reference_round(tb, live, "uncut reference")
    tb.log.info("reference: %s, X commit starts %s, commit %d fills the set", describe(reference), starts[0],
                crowded)
    epochs, _ = pulses.round_epochs(0, last, max(reference.status_presented) + 1)
    sweep_epoch = epochs[crowded + 1] if crowded + 1 < len(epochs) else None
    if sweep_epoch is None or len(sweep_epoch["overflows"]) != 1:
        raise AssertionError(f"setup: the epoch after commit {crowded} did not fill the set once")
    if crowded + 1 >= len(starts[0]):
        raise AssertionError("setup: no commit follows the sweep")
    first = starts[0][crowded] + GUARD
    last_cut = starts[0][crowded + 1] + GUARD
    tb.log.info("sweep epoch from %d to %d cycles after the last beat, cuts expected between D %d and %d",
                sweep_epoch["start"] - last, starts[0][crowded + 1], first, last_cut)

    # Sweep D inside the sweep epoch and around its two cut points
    inside = range(first, last_cut, 1 if FULL_SWEEP else max(1, (last_cut - first) // 6))
    deadlines = sorted(set(inside) | set(range(first - CUT_SPAN, first + CUT_SPAN + 1))
                       | set(range(last_cut - CUT_SPAN, last_cut + CUT_SPAN + 1)))
    log = CutLog()
    for deadline in deadlines:
        result = await cut_round(tb, live, deadline, f"D {deadline}", problems, log)
        if result.status[1] is not None and result.status[1].stop != STOP_ZERO:
            problems.append(f"D {deadline}: Z lane {result.status[1].describe()}, expected ZERO")
    held = [d for d in deadlines if first + 1 < d < last_cut - 1]
    wrong = [d for d in held if log.record[0][d][:2] != (STOP_DEADLINE, crowded + 1)]
    if wrong:
        problems.append(f"D {wrong} inside the sweep gave {[log.record[0][d][:2] for d in wrong]},"
                        f" expected DEADLINE after {crowded + 1} flips")
    check_cut_offsets(tb, log, starts, problems, "sweep", [(crowded, crowded + 1), ()])
    margin, spread = log.summary()
    tb.log.info("sweep: %d rounds, least margin of the last status beat to D %s, cycles used minus D - G %s",
                len(deadlines), margin, spread[0])
    finish(tb, problems, "deadline inside a sweep")


# Reset


async def reset_for(tb, cycles, problems, label):
    # Hold rst_n low for some cycles with every input valid low, and check
    # every ready and valid output in each of them. Returns the cycle of
    # the last edge that sampled rst_n low.
    dut = tb.dut
    idle_inputs(tb)
    dut.rst_n.value = 0
    for cycle in range(cycles):
        await tb.clock.edge
        high = [name for name in READY_OUTPUTS + VALID_OUTPUTS if int(getattr(dut, name).value)]
        if high:
            problems.append(f"{label}: reset cycle {cycle}: {', '.join(high)} high")
    dut.rst_n.value = 1
    tb.driver.parameters = default_parameters()
    return tb.clock.cycle()


async def watch_after_reset(tb, released, cycles, problems, label):
    # Check every output low in the closed cycles, and note the first
    # cycle in which each is high
    dut = tb.dut
    first_high = {}
    for _ in range(cycles):
        await tb.clock.edge
        offset = tb.clock.cycle() - released
        for name in READY_OUTPUTS + VALID_OUTPUTS:
            if int(getattr(dut, name).value):
                first_high.setdefault(name, offset)
                if offset <= RESET_CLOSED_CYCLES:
                    problems.append(f"{label}: {name} high {offset} cycles after reset")
    return first_high


async def offer_everything(tb, label, problems):
    # Offer a transfer on every port from the first cycle after reset. Each
    # must be taken after the closed cycles and within a few more, and be
    # answered normally.
    dut = tb.dut
    lite_saved = (tb.lite.delay_probability, tb.lite.ready_probability)
    port = tb.tables_port
    port_saved = (port.address_delay_probability, port.data_gap_probability, port.ready_probability)
    tb.lite.delay_probability, tb.lite.ready_probability = 0.0, 1.0
    port.address_delay_probability = port.data_gap_probability = 0.0
    port.ready_probability = 1.0
    released = tb.clock.cycle()
    tb.attach_scoreboard()
    frame_task = cocotb.start_soon(tb.send_round([0x3, 0x5], label=f"{label}: first-cycle frame"))
    read_task = cocotb.start_soon(tb.lite.read(REGISTERS["ID"][0]))
    write_task = cocotb.start_soon(tb.lite.write(REGISTERS["IRQ_ENABLE"][0], 0x21))
    burst_task = cocotb.start_soon(port.write_burst(table_address(0, 0, 0), [0] * 11))
    await Timer(1, "ps")
    offered = {name: int(getattr(dut, name).value) for name in INPUT_VALIDS}
    if not all(offered.values()):
        problems.append(f"{label}: setup, not every port offered a transfer in the first cycle: {offered}")
    first_high = await watch_after_reset(tb, released, 16, problems, label)
    taken = {name: first_high.get(name) for name in READY_OUTPUTS}
    tb.log.info("%s: first cycle after reset in which each ready was high: %s", label, taken)
    slow = {name: offset for name, offset in taken.items() if offset is None or offset > ACCEPT_LIMIT}
    if slow:
        problems.append(f"{label}: transfers offered from the first cycle not taken within {ACCEPT_LIMIT}"
                        f" cycles: {slow}")
    data, response = await read_task
    write_response = await write_task
    burst = await burst_task
    await frame_task
    await tb.scoreboard.wait_rounds(1, ROUND_TIMEOUT)
    result = tb.scoreboard.results[-1]
    if data != RESET_VALUES["ID"] or response != RESP_OKAY:
        problems.append(f"{label}: ID read offered in the first cycle gave 0x{data:08x} resp {response}")
    if write_response != RESP_OKAY or await tb.driver.read("IRQ_ENABLE") != 0x21:
        problems.append(f"{label}: IRQ_ENABLE write offered in the first cycle answered {write_response}")
    if burst.response != RESP_SLVERR:
        problems.append(f"{label}: table burst outside load mode answered {burst.response}")
    if stops(result) != [STOP_NO_CODE, STOP_NO_CODE] or result.status[0].round_number != 0:
        problems.append(f"{label}: frame offered in the first cycle answered {describe(result)}")

    # Read every register, at its reset value but for the first-cycle traffic
    after = {"ROUNDS": 1, "NO_CODE_ROUNDS": 1, "ERRORS": 1 << 5, "IRQ_ENABLE": 0x21}
    for name, (address, _) in REGISTERS.items():
        if name not in RESET_VALUES or name == "CONTROL":
            continue
        value, response = await tb.lite.read(address)
        if name == "STATUS":
            value &= ~(1 << 6)
        wanted = after.get(name, RESET_VALUES[name])
        if response != RESP_OKAY or value != wanted:
            problems.append(f"{label}: {name} reads 0x{value:08x} resp {response}, expected 0x{wanted:08x}")
    if not int(dut.irq.value):
        problems.append(f"{label}: irq low with NO_CODE set and enabled")
    await tb.driver.write("IRQ_ENABLE", 0)
    await tb.driver.write("ERRORS", 0x1FF)
    tb.lite.delay_probability, tb.lite.ready_probability = lite_saved
    port.address_delay_probability, port.data_gap_probability, port.ready_probability = port_saved
    return result


async def quiet_for(tb, cycles, label):
    before = len(tb.sink.beats)
    await tb.clock.wait(cycles)
    extra = len(tb.sink.beats) - before
    return [f"{label}: {extra} beats came out after reset with no frame sent"] if extra else []


def close_scoreboard(tb, problems):
    # Collect the scoreboard's verdict and detach it
    try:
        tb.scoreboard.finish()
    except AssertionError as error:
        problems.append(str(error))
    problems += drop_scoreboard(tb)
    tb.scoreboard = None


async def reset_and_offer(tb, cycles, problems, label):
    # Drop the old scoreboard, reset, and check the first-cycle transfers
    # and the quiet output on a new one
    if tb.scoreboard is not None:
        problems += drop_scoreboard(tb)
        tb.scoreboard = None
    tb.sink.stall_until = -1
    tb.sink.set_random_stalls(1.0)
    await reset_for(tb, cycles, problems, label)
    await offer_everything(tb, label, problems)
    problems += await quiet_for(tb, 200, label)
    close_scoreboard(tb, problems)


async def lane_rooms(tb, rng, problems, label):
    # Find the room each lane starts from under a stall from an empty FIFO,
    # with a round cut while it waits and one after a beat is given back
    log = CreditLog()
    live = heavy_pattern(tb, rng, 6)
    await credit_scenario(tb, f"{label}: room", LANE_ROOM - 1, live, {}, 0, 0, 600, problems, log)
    await credit_scenario(tb, f"{label}: room, one released", LANE_ROOM - 1, live, {}, 1, 120, 600, problems, log)
    rooms = [sorted(log.rooms(lane)) for lane in (0, 1)]
    tb.log.info("%s: rooms that agree with the lanes X %s, Z %s", label, *rooms)
    if not all(rooms):
        problems.append(f"{label}: no single room agrees with the flips of the lanes, X {rooms[0]} Z {rooms[1]}")
    return rooms


async def reload_after_reset(tb, rng, problems, label, rooms_before, rounds=3):
    # Load into a fresh model, decode rounds, and check that reset brought
    # the room of each lane back to what it was
    tb.attach_scoreboard()
    tb.model.round_number = 1
    await tb.load_code(tb.code, models=[tb.model], brisk=True)
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    for index in range(rounds):
        live, _ = pattern_with_flips(tb, rng, 4, 2)
        await decode(tb, live, f"{label}: round {index}")
    rooms = await lane_rooms(tb, rng, problems, label)
    if rooms != rooms_before:
        problems.append(f"{label}: the lanes start from rooms X {rooms[0]} Z {rooms[1]}, before the reset"
                        f" X {rooms_before[0]} Z {rooms_before[1]}")


@cocotb.test()
async def test_reset_ports_closed(dut):
    tb = await open_bench(dut, "hgp8")
    problems = []
    rng = np.random.default_rng(4800 + tb.seed)
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    live, _ = pattern_with_flips(tb, rng, 3, 2)
    await decode(tb, live, "before reset")
    rooms = await lane_rooms(tb, rng, problems, "before reset")

    # Reset for one, two and ten cycles with every port offered a transfer
    # in the first cycle after
    for cycles in (1, 2, 10):
        await reset_and_offer(tb, cycles, problems, f"reset of {cycles} cycles")
    await reload_after_reset(tb, rng, problems, "after the resets", rooms)
    finish(tb, problems, "ports closed after reset")


@cocotb.test()
async def test_reset_mid_traffic_credits(dut):
    tb = await open_bench(dut, "hgp8")
    problems = []
    rng = np.random.default_rng(4900 + tb.seed)
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    rooms = await lane_rooms(tb, rng, problems, "before reset")

    for case in ("rounds under a stall", "table burst"):
        label = f"reset during {case}"
        tasks = []
        if case == "rounds under a stall":
            # Leave beats in both FIFOs, a round decoding, one buffered and
            # register traffic beside them
            tb.sink.stall_for(100000)
            patterns = [heavy_pattern(tb, rng, 6) for _ in range(3)]
            shadow = copy.deepcopy(tb.model)

            async def rounds():
                for index, pattern in enumerate(patterns):
                    measured = [pattern[lane] ^ shadow.frame_syndrome(lane) for lane in (0, 1)]
                    beats = shadow.syndrome_beats(*measured)
                    shadow.apply(shadow.predict(beats, 0, {"deadline": NO_DEADLINE}))
                    await tb.send_round(beats, label=f"{label}: round {index}")

            async def traffic():
                while True:
                    await tb.lite.write(REGISTERS["DEADLINE"][0], 321)
                    await tb.lite.read(REGISTERS["ROUNDS"][0])

            tasks += [cocotb.start_soon(rounds()), cocotb.start_soon(traffic())]
            await tb.clock.wait(600)
            if not int(dut.m_axis_cor_tvalid.value):
                problems.append(f"{label}: setup, no beat waiting on the stalled output")
        else:
            await tb.driver.command("LOAD_REQUEST")
            await tb.driver.wait_status("LOAD_MODE", 1, 200000)
            await tb.driver.write_geometry(tb.code.n, tb.code.mx, tb.code.mz)
            tb.tables_port.data_gap_probability = 0.9
            tasks.append(cocotb.start_soon(tb.tables_port.write_burst(table_address(0, 0, 1), [0] * 11)))
            await tb.clock.wait(12)
            if not int(dut.s_axi_wvalid.value) and not int(dut.s_axi_awvalid.value):
                tb.log.info("%s: no table beat offered at the reset", label)
        for task in tasks:
            task.cancel()
        await reset_and_offer(tb, 4, problems, label)
        await reload_after_reset(tb, rng, problems, label, rooms)
        close_scoreboard(tb, problems)
    tb.attach_scoreboard()
    finish(tb, problems, "reset in mid-traffic with credits")


@cocotb.test()
async def test_reset_pulse_mid_round(dut):
    tb = await open_bench(dut, "hgp8")
    problems = []
    rng = np.random.default_rng(5000 + tb.seed)
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    rooms = await lane_rooms(tb, rng, problems, "before the pulses")

    # Pulse reset for one cycle at offsets from a round's last beat, across
    # its start at the lanes, its first commit and its status, with the
    # output open and stalled in turn
    live = heavy_pattern(tb, rng, 4)
    reference, starts, _, _ = await reference_round(tb, live, "uncut reference")
    end = reference.latency
    offsets = sorted({1, 2, 3, 4, starts[0][0], end - 3})
    if FULL_SWEEP:
        offsets = sorted(set(offsets) | set(range(0, end + 2, 3)))
    for index, offset in enumerate(offsets):
        stalled = index % 2 == 1
        label = f"one-cycle reset {offset} cycles after the last beat{', output stalled' if stalled else ''}"
        if index:
            tb.attach_scoreboard()
            tb.model.round_number = 1
            await tb.load_code(tb.code, models=[tb.model], brisk=True)
            await tb.driver.set_parameters(deadline=NO_DEADLINE)
        if stalled:
            tb.sink.stall_for(100000)
        frame = await tb.send_round(frame_beats(tb, live), label=label)
        await tb.clock.wait_until(frame.record.last_cycle + offset)
        await reset_and_offer(tb, 1, problems, label)
        tb.log.info("%s: done", label)
    await reload_after_reset(tb, rng, problems, "after the pulses", rooms)
    finish(tb, problems, "one-cycle reset in mid-round")


async def rounds_behind(tb, heavy, light, label):
    # Send a heavy round, two light rounds that wait in the buffers while it
    # decodes, and a short frame that the full buffers hold off
    first = await tb.send_round(frame_beats(tb, heavy), label=f"{label}: heavy round")
    waiting = await tb.send_round(frame_beats(tb, light), label=f"{label}: buffered round")
    await tb.send_round(frame_beats(tb, light), label=f"{label}: second buffered round")
    task = cocotb.start_soon(tb.send_round(SHORT_FRAME, label=f"{label}: held frame"))
    await Timer(1, "ps")
    held = tb.scoreboard.pending[-1]
    if held.label != f"{label}: held frame":
        raise AssertionError(f"{label}: setup, the held frame is not the last one expected")
    return first, waiting, held, task


@cocotb.test()
async def test_reset_pulse_at_buffered_start(dut):
    tb = await open_bench(dut, "hgp8")
    problems = []
    rng = np.random.default_rng(5060 + tb.seed)
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    heavy = heavy_pattern(tb, rng, 6)
    light, _ = pattern_with_flips(tb, rng, 2, 1)

    # Run the rounds once without reset. The take of the buffered round
    # frees a buffer, so the held frame's first beat is taken in the cycle
    # after it.
    pulses = LanePulses(tb)
    pulses.start()
    count = expected_count(tb)
    first, waiting, held, task = await rounds_behind(tb, heavy, light, "reference")
    await task
    await tb.scoreboard.wait_rounds(count + 4, ROUND_TIMEOUT)
    pulses.stop()
    last = first.record.last_cycle
    accepted = held.record.first_cycle - last
    take = accepted - 2
    heavy_end = tb.scoreboard.results[count].status_presented[1]
    tb.log.info("reference: held frame taken %d cycles after the heavy round's last beat, so the buffered round"
                " is taken in cycle %d, heavy Z status at %d", accepted, take, heavy_end - last)
    if held.record.first_cycle - held.record.first_offer_cycle < ACCEPT_LIMIT:
        raise AssertionError("setup: the full buffers did not hold the short frame off")
    if waiting.record.last_cycle >= heavy_end:
        raise AssertionError("setup: the buffered round arrived after the heavy round ended")

    # Check the take against the lanes. They finish the heavy round 4 cycles
    # before the take and see the buffered round BORDER_IN cycles after it,
    # so no epoch may start in between.
    for lane in (0, 1):
        epochs = [cycle - last for cycle in pulses.between(lane, "epoch_start", last + take - 2, last + take + 64)]
        tb.log.info("reference: %s lane epoch starts at %s", LANES[lane], epochs)
        if not epochs or epochs[0] <= take + BORDER_IN:
            problems.append(f"reference: {LANES[lane]} lane epoch starts at {epochs}, the round is taken in"
                            f" cycle {take} and reaches the lane in cycle {take + BORDER_IN}")

    # Pulse reset for one cycle from three cycles before the take to two
    # after it. Only the last pulse comes after the held frame is taken.
    checked = 0
    for shift in range(-3, 3):
        label = f"one-cycle reset {shift:+d} cycles from the take"
        first, _, held, task = await rounds_behind(tb, heavy, light, label)
        last = first.record.last_cycle
        await tb.clock.wait_until(last + take + shift)
        await Timer(1, "ps")
        task.cancel()
        seen = None if held.record.first_cycle is None else held.record.first_cycle - last
        wanted = accepted if shift >= 2 else None
        if seen != wanted:
            problems.append(f"{label}: held frame taken at {seen}, expected {wanted}")
        checked += tb.scoreboard.rounds_checked
        await reset_and_offer(tb, 1, problems, label)

        # Reload, since reset cleared CODE_VALID, and decode against a fresh model
        tb.attach_scoreboard()
        tb.model.round_number = 1
        await tb.load_code(tb.code, models=[tb.model], brisk=True)
        await tb.driver.set_parameters(deadline=NO_DEADLINE)
        for index in range(2):
            live, _ = pattern_with_flips(tb, rng, 4, 2)
            await decode(tb, live, f"{label}: round {index} after the reload")
        tb.log.info("%s: done", label)
    tb.log.info("%d rounds checked before the last reload", checked)
    finish(tb, problems, "one-cycle reset at a buffered start")


# Order across the border


async def command_after(tb, name, cycle):
    # Write a CONTROL command from the given cycle with no random delay,
    # and return the cycle of its response
    saved = (tb.lite.delay_probability, tb.lite.ready_probability)
    tb.lite.delay_probability, tb.lite.ready_probability = 0.0, 1.0
    try:
        await tb.clock.wait_until(cycle)
        await tb.driver.command(name)
    finally:
        tb.lite.delay_probability, tb.lite.ready_probability = saved
    return tb.clock.cycle()


def status_listener(tb, count, when):
    # Note the cycle of a round's last beat
    def listener(beat):
        if beat.last and tb.scoreboard.rounds_checked == count and "cycle" not in when:
            when["cycle"] = beat.cycle

    tb.sink.add_listener(listener)
    return listener


@cocotb.test()
async def test_frame_clear_after_status(dut):
    tb = await open_bench(dut, "hgp8")
    problems = []
    rng = np.random.default_rng(5100 + tb.seed)
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    offsets = range(0, 12) if FULL_SWEEP else range(0, 6)

    # Write FRAME_CLEAR right after a round's last beat. The next round
    # sees the cleared frame.
    for offset in offsets:
        live, _ = pattern_with_flips(tb, rng, 3, 2)
        count = expected_count(tb) + 1
        when = {}
        listener = status_listener(tb, count, when)
        frame = await tb.send_round(frame_beats(tb, live), label=f"round before a clear at +{offset}")
        while "cycle" not in when:
            await tb.clock.edge
        tb.sink.listeners.remove(listener)
        issued = await command_after(tb, "FRAME_CLEAR", when["cycle"] + offset)
        tb.model.clear_frame()
        result = await decode(tb, zero_pattern(tb.code), f"zero live right after a clear at +{offset}")
        tb.log.info("clear %d cycles after the status beat (response at +%d, last beat %d): %s", offset,
                    issued - when["cycle"], frame.record.last_cycle, describe(result))
        if stops(result) != [STOP_ZERO, STOP_ZERO]:
            problems.append(f"clear at +{offset}: the next round saw {describe(result)}")

    # Write FRAME_CLEAR from the cycle a frame's first beat is taken, so
    # that it lands while the round crosses the border and the lanes' busy
    # flags come back. That round sees the old frame and the next the
    # cleared one. Stall the output every other time.
    for index, offset in enumerate(range(0, 10) if FULL_SWEEP else range(0, 7)):
        live, _ = pattern_with_flips(tb, rng, 3, 2)
        await decode(tb, live, f"frame bits before a clear at +{offset}")
        count = expected_count(tb)
        held, _ = pattern_with_flips(tb, rng, 3, 1)
        after_round(tb, count + 1, tb.model.clear_frame)
        if index % 2:
            tb.sink.stall_for(300)
        task = cocotb.start_soon(tb.send_round(frame_beats(tb, held), label=f"round ahead of a clear at +{offset}"))
        while not tb.scoreboard.pending or tb.scoreboard.pending[-1].record.first_cycle is None:
            await tb.clock.edge
        first = tb.scoreboard.pending[-1].record.first_cycle
        issued = await command_after(tb, "FRAME_CLEAR", first + offset)
        frame = await task
        await tb.scoreboard.wait_rounds(count + 1, ROUND_TIMEOUT)
        await tb.driver.wait_status("FRAME_CLEAR_BUSY", 0)
        result = await decode(tb, zero_pattern(tb.code), f"zero live after a clear at +{offset} behind a round")
        tb.log.info("clear answered %d cycles after the last beat of the round ahead: %s",
                    issued - frame.record.last_cycle, describe(result))
        if stops(result) != [STOP_ZERO, STOP_ZERO]:
            problems.append(f"clear at +{offset} behind a round: the next round saw {describe(result)}")
    finish(tb, problems, "frame clear after a status")


@cocotb.test()
async def test_load_request_after_round(dut):
    tb = await open_bench(dut, "hgp8")
    problems = []
    rng = np.random.default_rng(5200 + tb.seed)
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    from test_corners import finish_load, switch_model

    cases = (("status", 0), ("status", 2), ("last beat", 0), ("last beat", 3))
    if FULL_SWEEP:
        cases = tuple((when, offset) for when in ("status", "last beat") for offset in range(0, 8))
    for when, offset in cases:
        label = f"LOAD_REQUEST {offset} cycles after the {when}"
        live, _ = pattern_with_flips(tb, rng, 3, 2)
        await decode(tb, live, f"{label}: frame bits")
        count = expected_count(tb) + 1
        status_when = {}
        listener = status_listener(tb, count, status_when)
        heavy, _ = pattern_with_flips(tb, rng, 6, 4)
        frame = await tb.send_round(frame_beats(tb, heavy), label=f"{label}: round")
        if when == "status":
            while "cycle" not in status_when:
                await tb.clock.edge
            start = status_when["cycle"] + offset
        else:
            start = frame.record.last_cycle + offset
        tb.sink.listeners.remove(listener)
        await command_after(tb, "LOAD_REQUEST", start)
        await tb.scoreboard.wait_rounds(count, ROUND_TIMEOUT)
        await finish_load(tb, tb.code, switch_model(tb, tb.code))
        result = await decode(tb, zero_pattern(tb.code), f"{label}: zero round on the reload")
        if stops(result) != [STOP_ZERO, STOP_ZERO]:
            problems.append(f"{label}: zero round on the reloaded code gave {describe(result)}")
        for index in range(2):
            live, _ = pattern_with_flips(tb, rng, 3, 1)
            await decode(tb, live, f"{label}: round {index} on the reload")
    remember_load(tb.plan_load(tb.code).load)
    finish(tb, problems, "load request after a round")


@cocotb.test()
async def test_readout_after_clear_and_readout(dut):
    from test_readout import Shot, answer, dense_data, readout

    tb = await open_bp_code(dut)
    problems = []
    rng = np.random.default_rng(5300 + tb.seed)
    await tb.driver.set_parameters(deadline=NO_DEADLINE, readout_limit=0xFFFF)

    # Offer a readout right after FRAME_CLEAR, which sees the cleared frame
    for offset in (0, 1, 3):
        shot = Shot(tb.code, rng)
        shot.add_errors(0.02)
        await answer(tb, shot.round_beats(tb.model), f"round before a clear and a readout +{offset}")
        await command_after(tb, "FRAME_CLEAR", tb.clock.cycle() + 1)
        tb.model.clear_frame()
        if offset:
            await tb.clock.wait(offset)
        result = await readout(tb, shot.readout_data(), f"readout {offset} cycles after FRAME_CLEAR")
        tb.log.info("readout %d cycles after FRAME_CLEAR: %s", offset, describe(result))

    # Send a round, FRAME_CLEAR right after its last beat and a readout
    # behind. The round sees the old frame and the readout the cleared one.
    for offset in (0, 2):
        shot = Shot(tb.code, rng)
        shot.add_errors(0.02)
        await answer(tb, shot.round_beats(tb.model), f"frame bits before a clear between +{offset}")
        shot.add_errors(0.02)
        count = expected_count(tb)
        after_round(tb, count + 1, tb.model.clear_frame)
        frame = await tb.send_round(shot.round_beats(tb.model), label=f"round ahead of a clear +{offset}")
        await command_after(tb, "FRAME_CLEAR", frame.record.last_cycle + offset)
        await tb.send_round(tb.model.readout_beats(*shot.readout_data()), tuser=1,
                            label=f"readout behind a clear +{offset}")
        await tb.scoreboard.wait_rounds(count + 2, 200000)
        for result in tb.scoreboard.results[-2:]:
            tb.log.info("%s: %s", result.frame.label, describe(result))

    # Send readouts back to back. The second sees the frame the first cleared.
    for pair in range(2):
        shot = Shot(tb.code, rng)
        shot.add_errors(0.02)
        await answer(tb, shot.round_beats(tb.model), f"round before readout pair {pair}")
        count = expected_count(tb)
        await tb.send_round(tb.model.readout_beats(*dense_data(tb.code, rng)), tuser=1,
                            label=f"pair {pair}: first readout")
        await tb.send_round(tb.model.readout_beats(*shot.readout_data()), tuser=1,
                            label=f"pair {pair}: second readout")
        await tb.scoreboard.wait_rounds(count + 2, 200000)
        for result in tb.scoreboard.results[-2:]:
            tb.log.info("%s: %s", result.frame.label, describe(result))

    # Write FRAME_CLEAR right after a readout's last beat
    shot = Shot(tb.code, rng)
    shot.add_errors(0.02)
    await answer(tb, shot.round_beats(tb.model), "round before a clear behind a readout")
    count = expected_count(tb)
    frame = await tb.send_round(tb.model.readout_beats(*shot.readout_data()), tuser=1,
                                label="readout ahead of a clear")
    await command_after(tb, "FRAME_CLEAR", frame.record.last_cycle)
    await tb.scoreboard.wait_rounds(count + 1, 200000)
    await tb.driver.wait_status("FRAME_CLEAR_BUSY", 0, 200000)
    result = await answer(tb, tb.model.syndrome_beats(tb.model.frame_syndrome(0), tb.model.frame_syndrome(1)),
                          "probe after the readout and the clear")
    if stops(result) != [STOP_ZERO, STOP_ZERO]:
        problems.append(f"probe after the readout and the clear: {describe(result)}")
    readouts = sum(1 for result in tb.scoreboard.results if result.kind == "readout")
    if readouts != 10:
        problems.append(f"{readouts} readouts answered, 10 sent")
    finish(tb, problems, "readout after a clear and a readout")

