# Correction output unit tests

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

# BOL_COR_FIFO_DEPTH of the shared header
FIFO_DEPTH = 36
CORRECTION = 0
STATUS = 1
READOUT = 2
STATUS_READOUT = 3
LANE_X = 0
LANE_Z = 1
LANE_NAMES = ("X", "Z")
CLOCK_NS = 2


class Beat:
    __slots__ = ("lane", "kind", "data", "round", "pushed_at")

    def __init__(self, lane, kind, data, round_index, pushed_at):
        self.lane = lane
        self.kind = kind
        self.data = data
        self.round = round_index
        self.pushed_at = pushed_at

    def __repr__(self):
        kind = {CORRECTION: "correction", STATUS: "status", READOUT: "parity",
                STATUS_READOUT: "readout status"}[self.kind]
        return f"{LANE_NAMES[self.lane]} {kind} of round {self.round} ({self.data:#018x})"


class Traffic:
    """Knobs of one traffic phase."""

    def __init__(self, ready_chance=1.0, activity=(0.7, 0.7), modes=("commit", "commit"),
                 run_ahead=0, long_round_chance=0.1, rounds=100, reset_every=None,
                 readout_chance=0.0, parity_gap=0.0):
        self.ready_chance = ready_chance
        self.activity = activity
        self.modes = modes
        self.run_ahead = run_ahead
        self.long_round_chance = long_round_chance
        self.rounds = rounds
        self.reset_every = reset_every
        self.readout_chance = readout_chance
        self.parity_gap = parity_gap


class LaneDriver:
    """Pushes rounds of beats into one lane port as a decode lane would.

    Modes: "commit" waits for room for a whole commit plus the status beat,
    then pushes the commit's beats back to back, "greedy" pushes one beat
    whenever room is not zero, and "burst" reads the room once and pushes that
    many beats without looking again, which overflows if room is overstated.
    """

    def __init__(self, lane, rng, is_readout):
        self.lane = lane
        self.rng = rng
        self.is_readout = is_readout
        self.traffic = Traffic()
        self.restart()

    def restart(self):
        self.round = -1
        self.groups = deque()
        self.burst = 0

    def plan_round(self):
        groups = deque()
        if self.rng.random() < self.traffic.long_round_chance:
            commits = self.rng.randint(10, 30)
        else:
            commits = self.rng.choice((0, 0, 1, 1, 2, 3, 4, 5))
        for _ in range(commits):
            groups.append([CORRECTION] * self.rng.choice((1, 1, 1, 2)))
        groups.append([STATUS_READOUT if self.is_readout(self.round) else STATUS])
        return groups

    def step(self, room, may_start, cycle):
        """Return (kind, data) to push in this cycle, or None."""
        if self.burst == 0 and not self.groups:
            if not may_start(self.lane, self.round + 1):
                return None
            self.round += 1
            self.groups = self.plan_round()

        if self.burst == 0:
            if self.rng.random() > self.traffic.activity[self.lane]:
                return None
            mode = self.traffic.modes[self.lane]
            group = self.groups[0]
            if mode == "commit":
                need = len(group) + 1 if group[0] == CORRECTION else 1
                if room < need:
                    return None
                self.burst = len(group)
            elif mode == "greedy":
                if room < 1:
                    return None
                self.burst = 1
            else:
                if room < 1:
                    return None
                pending = sum(len(g) for g in self.groups)
                self.burst = min(room, pending)

        kind = self.groups[0].pop(0)
        if not self.groups[0]:
            self.groups.popleft()
        self.burst -= 1
        if not self.groups:
            self.burst = 0
        return kind, self.rng.getrandbits(64)


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.log = dut._log
        self.lanes = [LaneDriver(LANE_X, self.rng, self.is_readout),
                      LaneDriver(LANE_Z, self.rng, self.is_readout)]
        self.ro_beats = 0
        self.readout_closed = 0
        self.parity_out = 0
        self.resets_in_readout = 0
        self.cycle = 0
        self.ready = 0
        self.in_reset = True
        self.reset_cycles = 0
        self.rounds_closed = 0
        self.beats_out = 0
        self.understated = 0
        self.last_transfer_cycle = None
        self.transfer_cycles = []
        self.model_reset()

    def model_reset(self):
        self.expected = [deque(), deque()]
        self.pushed = [0, 0]
        self.transferred = [0, 0]
        self.status_pushed = [-1, -1]
        self.out_round = 0
        self.x_status_sent = False
        self.previous = None
        self.readout_plan = {}
        self.parity_made = -1
        self.parity_source = deque()
        self.parity_offered = False
        self.parity_expected = deque()
        self.parity_due = 0
        for lane in self.lanes:
            lane.restart()

    def is_readout(self, round_index):
        """Whether a round is a final readout; both lanes ask, so it is drawn once."""
        if round_index not in self.readout_plan:
            self.readout_plan[round_index] = self.rng.random() < self.traffic.readout_chance
        return self.readout_plan[round_index]

    def set_ro_beats(self, beats):
        """Set the parity beat count, driven from the next cycle on."""
        self.ro_beats = beats

    def make_parity(self):
        """Queue the parity beats of each readout round whose two status beats were pushed."""
        while self.parity_made < min(self.status_pushed):
            self.parity_made += 1
            round_index = self.parity_made
            if not self.readout_plan.get(round_index, False):
                continue
            for lane in (LANE_X, LANE_Z):
                for _ in range(self.ro_beats):
                    beat = Beat(lane, READOUT, self.rng.getrandbits(64), round_index, self.cycle)
                    self.parity_source.append(beat)
                    self.parity_expected.append(beat)

    def drive_parity(self):
        """Present the next parity beat, holding it until it is taken."""
        dut = self.dut
        if self.parity_source and (self.parity_offered or self.rng.random() >= self.traffic.parity_gap):
            head = self.parity_source[0]
            self.parity_offered = True
            dut.ro_valid.value = 1
            dut.ro_lane.value = head.lane
            dut.ro_data.value = head.data
        else:
            dut.ro_valid.value = 0
            dut.ro_lane.value = self.rng.getrandbits(1)
            dut.ro_data.value = self.rng.getrandbits(64)

    def set_traffic(self, traffic):
        self.traffic = traffic
        for lane in self.lanes:
            lane.traffic = traffic

    def may_start(self, lane, round_index):
        if round_index >= self.round_limit:
            return False
        other = self.status_pushed[1 - lane]
        return other >= round_index - 1 - self.traffic.run_ahead

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_NS, unit="ns").start())
        self.dut.rst_n.value = 0
        self.dut.x_push.value = 0
        self.dut.z_push.value = 0
        self.dut.x_beat.value = 0
        self.dut.z_beat.value = 0
        self.dut.x_kind.value = 0
        self.dut.z_kind.value = 0
        self.dut.m_axis_cor_tready.value = 0
        self.dut.ro_valid.value = 0
        self.dut.ro_data.value = 0
        self.dut.ro_lane.value = 0
        self.dut.ro_beats.value = 0
        self.round_limit = 0
        self.set_traffic(Traffic())
        for _ in range(4):
            await self.tick(reset=True)

    async def tick(self, reset=False, ready=None, pushes=None):
        """Drive one cycle and check everything seen in it."""
        dut = self.dut
        await FallingEdge(dut.clk)
        rooms = (int(dut.x_room.value), int(dut.z_room.value))
        was_reset = self.in_reset

        # Drive inputs
        if ready is None:
            ready = 1 if self.rng.random() < self.traffic.ready_chance else 0
        if pushes is None:
            if reset:
                pushes = [self.random_push(), self.random_push()]
            else:
                pushes = [lane.step(rooms[lane.lane], self.may_start, self.cycle)
                          for lane in self.lanes]
        dut.rst_n.value = 0 if reset else 1
        dut.m_axis_cor_tready.value = ready
        dut.ro_beats.value = self.ro_beats
        for lane, push in enumerate(pushes):
            prefix = "x" if lane == LANE_X else "z"
            getattr(dut, f"{prefix}_push").value = 1 if push else 0
            if push:
                getattr(dut, f"{prefix}_kind").value = push[0]
                getattr(dut, f"{prefix}_beat").value = push[1]
        if reset:
            dut.ro_valid.value = 0
        else:
            self.drive_parity()
        await ReadOnly()

        valid = int(dut.m_axis_cor_tvalid.value)
        ro_taken = int(dut.ro_valid.value) and int(dut.ro_ready.value)
        self.cycle += 1

        if reset:
            assert valid == 0, f"cycle {self.cycle}: tvalid high in reset"
            assert int(dut.ro_ready.value) == 0, f"cycle {self.cycle}: ro_ready high in reset"
            if self.parity_due or self.parity_expected:
                self.resets_in_readout += 1
            self.in_reset = True
            self.reset_cycles += 1
            self.model_reset()
            return

        self.in_reset = False
        if was_reset:
            assert rooms == (FIFO_DEPTH, FIFO_DEPTH), \
                f"cycle {self.cycle}: rooms {rooms} in the first cycle after reset"
            assert valid == 0, f"cycle {self.cycle}: tvalid high in the first cycle after reset"

        user = int(dut.m_axis_cor_tuser.value) if valid else 0
        held_lane = (user >> 2) & 1
        held_parity = valid and (user & 3) == READOUT
        for lane in (LANE_X, LANE_Z):
            held = 1 if valid and not held_parity and held_lane == lane else 0
            occupancy = self.pushed[lane] - self.transferred[lane] - held
            assert 0 <= occupancy <= FIFO_DEPTH, \
                f"cycle {self.cycle}: lane {LANE_NAMES[lane]} holds {occupancy} beats"
            true_room = FIFO_DEPTH - occupancy
            assert rooms[lane] <= true_room, (
                f"cycle {self.cycle}: lane {LANE_NAMES[lane]} room {rooms[lane]} "
                f"overstates free space {true_room}")
            if rooms[lane] < true_room:
                self.understated += 1

        if valid and ready:
            self.check_transfer(int(dut.m_axis_cor_tdata.value), user,
                                int(dut.m_axis_cor_tlast.value))
        if ro_taken:
            assert self.parity_source, f"cycle {self.cycle}: parity beat taken while none was offered"
            self.parity_source.popleft()
            self.parity_offered = False

        # Record accepted pushes
        for lane, push in enumerate(pushes):
            if push:
                kind, data = push
                round_index = self.lanes[lane].round
                self.expected[lane].append(Beat(lane, kind, data, round_index, self.cycle))
                self.pushed[lane] += 1
                if kind in (STATUS, STATUS_READOUT):
                    self.status_pushed[lane] = round_index
        self.make_parity()

    def random_push(self):
        if self.rng.random() < 0.5:
            return None
        return self.rng.choice((CORRECTION, STATUS)), self.rng.getrandbits(64)

    def check_transfer(self, data, user, last):
        lane = (user >> 2) & 1
        kind = user & 3
        where = f"cycle {self.cycle}"
        if kind == READOUT:
            self.check_parity(data, lane, last)
            return
        assert not self.parity_due, f"{where}: lane beat while {self.parity_due} parity beats are due"
        queue = self.expected[lane]
        assert queue, f"{where}: beat from lane {LANE_NAMES[lane]} that was never pushed"
        beat = queue.popleft()
        got = Beat(lane, kind, data, beat.round, 0)
        sent_kind = STATUS if beat.kind == STATUS_READOUT else beat.kind
        assert kind == sent_kind and data == beat.data, f"{where}: got {got}, expected {beat}"
        assert beat.round == self.out_round, \
            f"{where}: {beat} while round {self.out_round} is still open"

        other = self.expected[1 - lane]
        if kind == CORRECTION:
            assert not self.x_status_sent, f"{where}: {beat} between the two status beats"
            assert not last, f"{where}: tlast on {beat}"
            self.check_alternation(beat, other)
        elif lane == LANE_X:
            assert not last, f"{where}: tlast on the X status beat"
            assert other and other[0].kind in (STATUS, STATUS_READOUT) and other[0].round == beat.round, \
                f"{where}: X status left before the Z lane's head was its status"
            self.x_status_sent = True
        else:
            assert self.x_status_sent, f"{where}: Z status before the X status"
            self.x_status_sent = False
            if beat.kind == STATUS_READOUT and self.ro_beats:
                assert not last, f"{where}: tlast on the Z status of a readout with parity beats"
                self.parity_due = 2 * self.ro_beats
            else:
                assert last, f"{where}: Z status without tlast"
                self.close_round(beat.kind == STATUS_READOUT)
        self.transferred[lane] += 1
        self.beats_out += 1
        self.previous = (beat, self.cycle)
        self.transfer_cycles.append(self.cycle)

    def close_round(self, readout):
        self.out_round += 1
        self.rounds_closed += 1
        if readout:
            self.readout_closed += 1

    def check_parity(self, data, lane, last):
        where = f"cycle {self.cycle}"
        assert self.parity_due, f"{where}: parity beat of lane {LANE_NAMES[lane]} outside a readout"
        assert self.parity_expected, f"{where}: parity beat that the source never offered"
        beat = self.parity_expected.popleft()
        got = Beat(lane, READOUT, data, beat.round, 0)
        assert lane == beat.lane and data == beat.data, f"{where}: got {got}, expected {beat}"
        assert beat.round == self.out_round, f"{where}: {beat} while round {self.out_round} is open"
        self.parity_due -= 1
        assert last == (self.parity_due == 0), f"{where}: tlast {last} with {self.parity_due} parity beats left"
        if not self.parity_due:
            self.close_round(True)
        self.beats_out += 1
        self.parity_out += 1
        self.previous = (beat, self.cycle)
        self.transfer_cycles.append(self.cycle)

    def check_alternation(self, beat, other):
        # Two corrections in a row from one lane are allowed only when the
        # other lane had no correction waiting. A beat counts as waiting from
        # the cycle after its push, with one more cycle of slack.
        if self.previous is None:
            return
        previous, previous_cycle = self.previous
        if previous.kind != CORRECTION or previous.lane != beat.lane:
            return
        if other and other[0].kind == CORRECTION and other[0].pushed_at <= previous_cycle - 2:
            raise AssertionError(
                f"cycle {self.cycle}: {beat} follows {previous} although {other[0]} "
                f"was waiting since cycle {other[0].pushed_at}")

    def outstanding(self):
        return len(self.expected[0]) + len(self.expected[1]) + len(self.parity_expected)

    async def run_rounds(self, traffic, label, max_cycles):
        self.set_traffic(traffic)
        target = self.rounds_closed + traffic.rounds
        self.round_limit = 1 << 30
        start = self.cycle
        next_reset = None
        if traffic.reset_every:
            next_reset = self.cycle + self.rng.randint(*traffic.reset_every)
        next_report = self.rounds_closed + 50
        while self.rounds_closed < target:
            if next_reset is not None and self.cycle >= next_reset:
                length = self.rng.randint(1, 4)
                self.log.info("%s: reset for %d cycles at cycle %d with %d beats in flight",
                              label, length, self.cycle, self.outstanding())
                for _ in range(length):
                    await self.tick(reset=True)
                next_reset = self.cycle + self.rng.randint(*traffic.reset_every)
            await self.tick()
            assert self.cycle - start < max_cycles, \
                f"{label}: only {self.rounds_closed} rounds closed after {max_cycles} cycles"
            if self.rounds_closed >= next_report:
                self.log.info("%s: %d rounds closed, %d beats out, cycle %d",
                              label, self.rounds_closed, self.beats_out, self.cycle)
                next_report += 50
        self.log.info("%s: done, %d rounds closed in %d cycles", label, traffic.rounds,
                      self.cycle - start)

    async def drain(self, label):
        """Let both lanes finish the latest round, then wait for every beat."""
        self.round_limit = max(lane.round for lane in self.lanes) + 1
        last_round = self.round_limit - 1
        limit = self.cycle + 5000
        while self.outstanding() or self.status_pushed != [last_round, last_round]:
            await self.tick(ready=1 if self.rng.random() < 0.8 else 0)
            assert self.cycle < limit, f"{label}: {self.outstanding()} beats never came out"
        for _ in range(4):
            await self.tick(ready=1)
        assert int(self.dut.m_axis_cor_tvalid.value) == 0
        assert int(self.dut.ro_ready.value) == 0, f"{label}: ro_ready high after draining"
        assert not self.parity_due
        rooms = (int(self.dut.x_room.value), int(self.dut.z_room.value))
        assert rooms == (FIFO_DEPTH, FIFO_DEPTH), f"{label}: rooms {rooms} after draining"
        self.log.info("%s: drained, %d cycles with room below the free space",
                      label, self.understated)


@cocotb.test()
async def random_traffic(dut):
    """Random pushes on both lanes under random tready."""
    bench = Bench(dut, seed=101)
    await bench.start()
    phases = [
        ("open output", Traffic(ready_chance=1.0, activity=(0.6, 0.6), rounds=150)),
        ("light stalls", Traffic(ready_chance=0.7, activity=(0.8, 0.5),
                                 modes=("commit", "greedy"), rounds=150)),
        ("heavy stalls", Traffic(ready_chance=0.2, activity=(1.0, 1.0),
                                 modes=("burst", "burst"), long_round_chance=0.3, rounds=150)),
        ("lanes run ahead", Traffic(ready_chance=0.5, activity=(1.0, 0.3),
                                    modes=("greedy", "burst"), run_ahead=1, rounds=150)),
        ("one slow lane", Traffic(ready_chance=0.9, activity=(1.0, 0.05),
                                  modes=("burst", "commit"), run_ahead=1, rounds=60)),
    ]
    for label, traffic in phases:
        await bench.run_rounds(traffic, label, max_cycles=200000)
        await bench.drain(label)
    dut._log.info("random traffic: %d rounds, %d beats, %d cycles",
                  bench.rounds_closed, bench.beats_out, bench.cycle)


@cocotb.test()
async def reset_in_traffic(dut):
    """Resets at random points of random traffic, then traffic resumes."""
    bench = Bench(dut, seed=202)
    await bench.start()
    bench.set_ro_beats(3)
    traffic = Traffic(ready_chance=0.4, activity=(0.9, 0.9), modes=("burst", "greedy"),
                      run_ahead=1, long_round_chance=0.3, rounds=400,
                      reset_every=(50, 700), readout_chance=0.3, parity_gap=0.3)
    await bench.run_rounds(traffic, "reset in traffic", max_cycles=400000)
    await bench.drain("reset in traffic")
    assert bench.reset_cycles > 20, "too few reset cycles were exercised"
    assert bench.resets_in_readout > 5, "too few resets with a readout in flight"
    dut._log.info("reset in traffic: %d reset cycles, %d with a readout in flight, %d rounds closed",
                  bench.reset_cycles, bench.resets_in_readout, bench.rounds_closed)


@cocotb.test()
async def full_throughput(dut):
    """Filled FIFOs leave at one beat per cycle in alternating lanes."""
    bench = Bench(dut, seed=303)
    await bench.start()
    bench.set_traffic(Traffic())
    rounds = [(9, 12), (6, 3)]
    bench.round_limit = len(rounds)
    total = 0
    for round_index, counts in enumerate(rounds):
        plans = []
        for lane, count in enumerate(counts):
            driver = bench.lanes[lane]
            driver.round = round_index
            plans.append([(CORRECTION, bench.rng.getrandbits(64)) for _ in range(count)] +
                         [(STATUS, bench.rng.getrandbits(64))])
        total += len(plans[0]) + len(plans[1])
        for step in range(max(len(p) for p in plans)):
            pushes = [plan[step] if step < len(plan) else None for plan in plans]
            await bench.tick(ready=0, pushes=pushes)
    dut._log.info("full throughput: %d beats loaded, rooms %d and %d", total,
                  int(dut.x_room.value), int(dut.z_room.value))

    bench.transfer_cycles = []
    for _ in range(total + 10):
        await bench.tick(ready=1, pushes=[None, None])
    cycles = bench.transfer_cycles
    assert len(cycles) == total, f"{len(cycles)} of {total} beats came out"
    span = cycles[-1] - cycles[0] + 1
    assert span == total, f"{total} beats took {span} cycles"
    assert bench.rounds_closed == len(rounds)
    dut._log.info("full throughput: %d beats in %d consecutive cycles", total, span)


@cocotb.test()
async def status_waits_for_other_lane(dut):
    """A status beat waits at the head until the other lane's status arrives."""
    bench = Bench(dut, seed=404)
    await bench.start()
    bench.set_traffic(Traffic(run_ahead=1))
    bench.round_limit = 2
    idle = [None, None]

    def beat(kind):
        return kind, bench.rng.getrandbits(64)

    # Load X round 0 and the start of X round 1
    bench.lanes[LANE_X].round = 0
    for kind in (CORRECTION, CORRECTION, CORRECTION, STATUS):
        await bench.tick(ready=1, pushes=[beat(kind), None])
    bench.lanes[LANE_X].round = 1
    for _ in range(2):
        await bench.tick(ready=1, pushes=[beat(CORRECTION), None])
    for _ in range(20):
        await bench.tick(ready=1, pushes=idle)
    assert bench.transferred == [3, 0], f"transferred {bench.transferred}"
    assert int(dut.m_axis_cor_tvalid.value) == 0, "X status left alone"
    dut._log.info("status waits: X status held with X round 1 queued behind it")

    # Feed Z corrections, which pass the waiting X status
    bench.lanes[LANE_Z].round = 0
    for _ in range(2):
        await bench.tick(ready=1, pushes=[None, beat(CORRECTION)])
    for _ in range(10):
        await bench.tick(ready=1, pushes=idle)
    assert bench.transferred == [3, 2], f"transferred {bench.transferred}"
    assert bench.rounds_closed == 0

    # Close round 0 and let round 1 finish
    await bench.tick(ready=1, pushes=[None, beat(STATUS)])
    for _ in range(10):
        await bench.tick(ready=1, pushes=idle)
    assert bench.rounds_closed == 1, "round 0 did not close"
    assert bench.transferred == [6, 3], f"transferred {bench.transferred}"
    status_cycles = bench.transfer_cycles[5:7]
    assert status_cycles[1] == status_cycles[0] + 1, "status beats were not back to back"
    bench.lanes[LANE_Z].round = 1
    await bench.tick(ready=1, pushes=[None, beat(STATUS)])
    bench.lanes[LANE_X].round = 1
    await bench.tick(ready=1, pushes=[beat(STATUS), None])
    for _ in range(10):
        await bench.tick(ready=1, pushes=idle)
    assert bench.rounds_closed == 2, "round 1 did not close"
    dut._log.info("status waits: both rounds closed in order")


@cocotb.test()
async def readout_traffic(dut):
    """Readout rounds among ordinary rounds under stalls, for every parity beat count."""
    bench = Bench(dut, seed=505)
    await bench.start()
    phases = [
        (0, Traffic(ready_chance=0.7, activity=(0.8, 0.8), readout_chance=0.4, rounds=80)),
        (1, Traffic(ready_chance=1.0, activity=(0.6, 0.6), readout_chance=0.5, rounds=80)),
        (2, Traffic(ready_chance=0.3, activity=(1.0, 1.0), modes=("burst", "burst"),
                    long_round_chance=0.3, run_ahead=1, readout_chance=0.3, parity_gap=0.5, rounds=80)),
        (3, Traffic(ready_chance=0.6, activity=(1.0, 0.3), modes=("greedy", "commit"),
                    run_ahead=1, readout_chance=0.6, parity_gap=0.8, rounds=80)),
        (4, Traffic(ready_chance=0.5, activity=(0.9, 0.9), modes=("commit", "greedy"),
                    readout_chance=1.0, parity_gap=0.2, rounds=60)),
    ]
    for beats, traffic in phases:
        label = f"ro_beats {beats}"
        bench.set_ro_beats(beats)
        before = (bench.readout_closed, bench.parity_out)
        await bench.run_rounds(traffic, label, max_cycles=200000)
        await bench.drain(label)
        readouts = bench.readout_closed - before[0]
        parity = bench.parity_out - before[1]
        dut._log.info("%s: %d readout rounds, %d parity beats", label, readouts, parity)
        assert readouts > 10, f"{label}: only {readouts} readout rounds"
        assert parity == 2 * beats * readouts, f"{label}: {parity} parity beats for {readouts} readouts"


@cocotb.test()
async def readout_order(dut):
    """Parity beats wait for the Z status, leave back to back and hold off the next round."""
    bench = Bench(dut, seed=606)
    await bench.start()
    bench.set_traffic(Traffic(run_ahead=1))
    bench.set_ro_beats(2)
    bench.readout_plan = {0: True, 1: False, 2: True}
    bench.round_limit = 3
    idle = [None, None]

    def beat(kind):
        return kind, bench.rng.getrandbits(64)

    # Round 0 is a readout: corrections and readout status of both lanes, output stalled
    for lane in (LANE_X, LANE_Z):
        bench.lanes[lane].round = 0
    for kinds in ((CORRECTION, CORRECTION), (CORRECTION, STATUS_READOUT), (STATUS_READOUT, None)):
        await bench.tick(ready=0, pushes=[beat(k) if k is not None else None for k in kinds])
    assert len(bench.parity_source) == 4, "parity beats of round 0 not offered"

    # Round 1 is queued in both lanes behind the readout
    for lane in (LANE_X, LANE_Z):
        bench.lanes[lane].round = 1
    await bench.tick(ready=0, pushes=[beat(CORRECTION), beat(CORRECTION)])
    await bench.tick(ready=0, pushes=[beat(STATUS), beat(STATUS)])
    for _ in range(5):
        await bench.tick(ready=0, pushes=idle)
    assert int(dut.ro_ready.value) == 0, "ro_ready before the Z status left"

    # Open the output: every beat leaves at one per cycle, parity right after the Z status
    bench.transfer_cycles = []
    for _ in range(20):
        await bench.tick(ready=1, pushes=idle)
    cycles = bench.transfer_cycles
    assert len(cycles) == 5 + 4 + 4, f"{len(cycles)} beats came out"
    assert cycles[-1] - cycles[0] + 1 == len(cycles), "gap in the output"
    assert bench.rounds_closed == 2 and bench.readout_closed == 1
    dut._log.info("readout order: statuses, four parity beats and the next round in %d cycles", len(cycles))

    # Round 2 is a readout with no parity beats: the Z status carries tlast
    bench.set_ro_beats(0)
    for lane in (LANE_X, LANE_Z):
        bench.lanes[lane].round = 2
    await bench.tick(ready=1, pushes=[beat(STATUS_READOUT), beat(STATUS_READOUT)])
    for _ in range(6):
        await bench.tick(ready=1, pushes=idle)
        assert int(dut.ro_ready.value) == 0, "ro_ready for a readout without parity beats"
    assert bench.rounds_closed == 3 and bench.readout_closed == 2
    assert not bench.parity_source

    # Parity offered late with the port stalled in between
    bench.set_ro_beats(1)
    bench.readout_plan[3] = True
    bench.round_limit = 4
    bench.traffic.parity_gap = 1.0
    for lane in (LANE_X, LANE_Z):
        bench.lanes[lane].round = 3
    await bench.tick(ready=1, pushes=[beat(STATUS_READOUT), beat(STATUS_READOUT)])
    for _ in range(10):
        await bench.tick(ready=1, pushes=idle)
    assert bench.rounds_closed == 3, "readout closed before its parity beats"
    assert int(dut.ro_ready.value) == 1, "ro_ready low while the parity beats are due"
    bench.traffic.parity_gap = 0.0
    for _ in range(10):
        await bench.tick(ready=bench.rng.getrandbits(1), pushes=idle)
    for _ in range(4):
        await bench.tick(ready=1, pushes=idle)
    assert bench.rounds_closed == 4 and bench.parity_out == 6
