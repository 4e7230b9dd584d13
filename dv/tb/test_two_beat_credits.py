# Two-beat commits against output credits

import copy
import random

import cocotb
import numpy as np

from driver import STATUS_BITS
from env import Testbench
from lane_probes import LanePulses
from model import codes, ssf
from scoreboard import beat_lane
from test_corners import LANES, NO_DEADLINE, ROUND_TIMEOUT, describe, expected_count, finish, lane_syndrome
from test_window import set_window

TEST_BUILDS = {
    "test_two_beat_commit_short_room": "test",
    "test_two_beat_commit_short_room_window": "test",
}

# Output FIFO of each lane and the slots of a correction beat
FIFO_DEPTH = 36
SLOTS_PER_BEAT = 4

# One weight-8 classical code for both halves of the code below
BLOCK_LENGTH = 96
COLUMN_WEIGHT = 4
ROW_WEIGHT = 8
BLOCK_SEED = 1

# Flip cap of the pattern search
FLIP_CAP = 2047

# Stall controller
RELEASE_PROBABILITY = 0.3
DRAIN_PROBABILITY = 0.35
SETTLE_CYCLES = 60
HOLD_CYCLES = 400
RELEASE_TIMEOUT = 4000

# Commit sizes of the lane under test: a two-beat commit alone, and a
# one-beat commit ahead of one
SHAPES = ((8,), (5,), (1, 8), (1, 5))


def two_beat_code():
    # Generators of weight 8 against single-qubit checks in each half, so
    # that a commit can flip up to 8 qubits. The X and Z generators do not
    # commute, which the loader accepts because it never checks the tables
    # against each other.
    block = codes.regular_ldpc(BLOCK_LENGTH, COLUMN_WEIGHT, ROW_WEIGHT, seed=BLOCK_SEED)
    rows = block.shape[0]
    identity = np.eye(BLOCK_LENGTH, dtype=np.uint8)
    empty = np.zeros((BLOCK_LENGTH, BLOCK_LENGTH), dtype=np.uint8)
    empty_rows = np.zeros((rows, BLOCK_LENGTH), dtype=np.uint8)
    hx = np.block([[block, empty_rows], [empty, identity]])
    hz = np.block([[identity, empty], [empty_rows, block]])
    return codes.code_from_matrices("weight8", hx, hz, check=False)


def beats_of(size):
    return -(-size // SLOTS_PER_BEAT)


def room_walk(sizes, free):
    # Start commits while the free count holds their beats and the status
    # beat. Returns the commits started, the shortfall of the one that
    # waits, and the commits that started with exactly their room.
    exact = []
    for index, size in enumerate(sizes):
        need = beats_of(size) + 1
        if free < need:
            return index, need - free, exact
        if free == need:
            exact.append(index)
        free -= need - 1
    return len(sizes), 0, exact


def lane_pattern(code, lane_tables, lane, rng, shape, tries=200):
    # Flip qubits of one weight-8 generator, and one qubit of a weight-1
    # generator for a one-beat commit ahead, until the single-shot plan
    # commits exactly the given sizes
    generators = code.lane_matrices(lane)[0]
    weights = generators.sum(axis=1)
    wide = np.flatnonzero(weights == ROW_WEIGHT)
    narrow = np.flatnonzero(weights == 1)
    for _ in range(tries):
        qubits = []
        if shape[0] == 1:
            qubits.append(int(np.flatnonzero(generators[int(rng.choice(narrow))])[0]))
        support = np.flatnonzero(generators[int(rng.choice(wide))])
        qubits += [int(qubit) for qubit in rng.choice(support, size=shape[-1], replace=False)]
        live = lane_syndrome(code, lane, qubits)
        plan = ssf.ssf_plan(lane_tables, live, FLIP_CAP)
        if [len(commit.qubits) for commit in plan.commits] == list(shape):
            return live
    raise AssertionError(f"{LANES[lane]} lane: no pattern in {tries} draws commits {list(shape)}")


def commit_sizes(lane_prediction):
    plan = lane_prediction.plan
    return [len(commit.qubits) for commit in plan.commits] if plan is not None else []


class StallController:
    # Drive tready: release a number of beats at random cycles, hold, or
    # take beats at random
    def __init__(self, tb, seed):
        self.tb = tb
        self.rng = random.Random(seed)
        self.mode = "open"
        self.limit = 0
        self.taken = [0, 0]
        tb.sink.add_listener(self.on_beat)
        tb.sink.set_ready_pattern(self.ready)

    def ready(self, cycle):
        if self.mode == "release":
            return sum(self.taken) < self.limit and self.rng.random() < RELEASE_PROBABILITY
        if self.mode == "drain":
            return self.rng.random() < DRAIN_PROBABILITY
        return self.mode == "open"

    def on_beat(self, beat):
        self.taken[beat_lane(beat.user)] += 1

    def release(self, beats):
        self.taken = [0, 0]
        self.limit = beats
        self.mode = "release"

    def set_mode(self, mode):
        self.mode = mode

    def close(self):
        self.tb.sink.listeners.remove(self.on_beat)
        self.tb.sink.set_random_stalls(1.0)


class ReachLog:
    # Cases reached, confirmed by the commit probe at an exact free count
    def __init__(self):
        self.cases = {}

    def add(self, lane, kind):
        key = (lane, kind)
        self.cases[key] = self.cases.get(key, 0) + 1

    def count(self, lane, kind):
        return self.cases.get((lane, kind), 0)

    def line(self):
        return ", ".join(f"{LANES[lane]} {kind}: {self.count(lane, kind)}"
                         for lane in (0, 1) for kind in ("one short", "two short", "exact room"))


async def open_two_beat_bench(dut, window):
    tb = Testbench(dut)
    tb.code = two_beat_code()
    await tb.start(keep=lambda: tb.plan_load(tb.code).load)
    tb.attach_scoreboard()
    tb.log.info("loading %s: n=%d mX=%d mZ=%d, X and Z generators not commuting", tb.code.name, tb.code.n,
                tb.code.mx, tb.code.mz)
    await tb.load_code(tb.code, models=[tb.model], brisk=True)
    status = await tb.driver.read("STATUS")
    if not status >> STATUS_BITS["CODE_VALID"] & 1:
        raise AssertionError(f"the block refused the weight-8 tables, STATUS 0x{status:03x}")
    if window != 1:
        await set_window(tb, window)
    return tb


async def send_live(tb, shadow, live, label):
    measured = [np.asarray(live[lane], dtype=np.uint8) ^ shadow.frame_syndrome(lane) for lane in (0, 1)]
    beats = shadow.syndrome_beats(*measured)
    prediction = shadow.predict(beats, 0, tb.driver.snapshot_parameters())
    shadow.apply(prediction)
    frame = await tb.send_round(beats, label=label)
    return frame, prediction


async def scenario(tb, controller, pulses, lane, shape, free, released, window, reach, problems, rng):
    # Fill both FIFOs with framing answers under a closed port, release a
    # few of them at random cycles, and send a round whose first two-beat
    # commit in the lane under test meets the given free count. The lane
    # whose beat waits at the port may have that beat's entry back, so the
    # lane under test is always the other one and its count is exact.
    label = f"{LANES[lane]} lane, commits {list(shape)}, {free} free at the start, W {window}"
    other = 1 - lane
    lane_live = lane_pattern(tb.code, tb.model.tables[lane], lane, rng, shape)
    other_live = lane_pattern(tb.code, tb.model.tables[other], other, rng, SHAPES[int(rng.integers(len(SHAPES)))])
    live = [lane_live, other_live] if lane == 0 else [other_live, lane_live]
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    count = expected_count(tb)
    shadow = copy.deepcopy(tb.model)

    # Show the pattern once at W = 2, so that the round under test sees it
    # in both layers
    if window == 2:
        await send_live(tb, shadow, live, f"{label}: first layer")
        count += 1
        await tb.scoreboard.wait_rounds(count, ROUND_TIMEOUT)

    # Prefill under the stall, releasing beats at random cycles
    taken = [released - released // 2, released // 2]
    prefill = FIFO_DEPTH - free + taken[lane]
    controller.release(released)
    for index in range(prefill):
        await tb.send_round([0], label=f"{label}: prefill {index}")
        shadow.apply(shadow.predict([0], 0, tb.driver.snapshot_parameters()))
    start = tb.clock.cycle()
    while sum(controller.taken) < released:
        if tb.clock.cycle() - start > RELEASE_TIMEOUT:
            raise AssertionError(f"{label}: setup, {sum(controller.taken)} of {released} beats released")
        await tb.clock.edge
    controller.set_mode("hold")
    if controller.taken != taken:
        raise AssertionError(f"{label}: setup, released X {controller.taken[0]} Z {controller.taken[1]} beats,"
                             f" expected {taken}")
    await tb.clock.wait(SETTLE_CYCLES)

    # Send the round and hold the port
    frame, prediction = await send_live(tb, shadow, live, f"{label}: round")
    last = frame.record.last_cycle
    await tb.clock.wait_until(last + HOLD_CYCLES)
    sizes = [commit_sizes(prediction.lanes[index]) for index in (0, 1)]
    seen = [len(pulses.between(index, "commit_start", last, tb.clock.cycle() + 1)) for index in (0, 1)]
    epochs = [len(pulses.between(index, "epoch_start", last, tb.clock.cycle() + 1)) for index in (0, 1)]
    if sizes[lane] != list(shape):
        raise AssertionError(f"{label}: setup, the model commits {sizes[lane]}")

    # Check the lane under test at its exact count
    started, shortfall, exact = room_walk(sizes[lane], free)
    tb.log.info("%s: prefill %d, released X %d Z %d, the model commits X %s Z %s, started X %d Z %d while held,"
                " %s lane expects %d", label, prefill, *taken, *sizes, *seen, LANES[lane], started)
    if not epochs[lane]:
        problems.append(f"{label}: {LANES[lane]} lane started no epoch while held, so the round never reached it")
    elif seen[lane] != started:
        problems.append(f"{label}: {LANES[lane]} lane started {seen[lane]} commits while held with {free} free,"
                        f" the room allows {started}")
    else:
        if shortfall and sizes[lane][started] > SLOTS_PER_BEAT:
            reach.add(lane, {1: "one short", 2: "two short"}.get(shortfall, f"{shortfall} short"))
        for index in exact:
            if sizes[lane][index] > SLOTS_PER_BEAT:
                reach.add(lane, "exact room")

    # Allow the other lane its count or one more
    other_free = FIFO_DEPTH - prefill + taken[other]
    allowed = {room_walk(sizes[other], other_free + extra)[0] for extra in (0, 1)}
    if seen[other] not in allowed:
        problems.append(f"{label}: {LANES[other]} lane started {seen[other]} commits while held with"
                        f" {other_free} or {other_free + 1} free, the room allows {sorted(allowed)}")

    # Drain under random stalls, with every beat compared with the model
    controller.set_mode("drain")
    await tb.scoreboard.wait_rounds(count + prefill + 1, ROUND_TIMEOUT)
    controller.set_mode("open")
    result = tb.scoreboard.results[-1]
    tb.log.info("%s: %s", label, describe(result))


async def run_scenarios(dut, window, seed_offset):
    tb = await open_two_beat_bench(dut, window)
    rng = np.random.default_rng(seed_offset + tb.seed)
    problems = []
    reach = ReachLog()
    pulses = LanePulses(tb)
    pulses.start()
    controller = StallController(tb, seed_offset + tb.seed)
    try:
        # Give the two-beat commit 1 to 3 free entries, counting the one
        # that a one-beat commit ahead takes. Odd releases leave a Z beat
        # at the port and even ones an X beat.
        for lane in (0, 1):
            for shape in SHAPES:
                for free in (1, 2, 3) if len(shape) == 1 else (1, 2):
                    released = int(rng.choice((1, 3, 5) if lane == 0 else (0, 2, 4)))
                    await scenario(tb, controller, pulses, lane, shape, free + len(shape) - 1, released, window,
                                   reach, problems, rng)
    finally:
        controller.close()
        pulses.stop()
    tb.log.info("W %d: cases reached at a two-beat commit, confirmed by the commit probe: %s", window, reach.line())
    for lane in (0, 1):
        for kind in ("one short", "two short", "exact room"):
            if not reach.count(lane, kind):
                problems.append(f"{LANES[lane]} lane never reached a two-beat commit at {kind}")
    finish(tb, problems, f"two-beat commits against short room at W {window}")


@cocotb.test()
async def test_two_beat_commit_short_room(dut):
    await run_scenarios(dut, 1, 6100)


@cocotb.test()
async def test_two_beat_commit_short_room_window(dut):
    await run_scenarios(dut, 2, 6200)
