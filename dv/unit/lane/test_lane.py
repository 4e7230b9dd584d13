# Lane smoke tests on a small toric code

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

import lane_model as model

MAX_GENS = int(os.environ.get("LANE_MAX_GENS", "32"))
TORIC_LENGTH = 4
FIFO_DEPTH = 32
# BOL_DEADLINE_GUARD of the shared header
GUARD = 26
ROUND_DECODE = 0
ROUND_FRAMING = 1
ROUND_NO_CODE = 2
ROUND_READOUT = 3
BEAT_CORRECTION = 0
BEAT_STATUS = 1
BEAT_STATUS_READOUT = 3
STOP_READOUT_LIMIT = 7
PRM_READOUT_LIMIT_LSB = 59
PRM_DEADLINE_LSB = 11
ZERO_ROUND_CYCLES = 8
ROUND_TIMEOUT = 20000
SEED = int(os.environ.get("LANE_SEED", "20261220"))


def round_params(flip_cap, deadline, readout_limit=0):
    return ((flip_cap & 0x7FF) | ((deadline & 0xFFFF) << PRM_DEADLINE_LSB) |
            ((readout_limit & 0xFFFF) << PRM_READOUT_LIMIT_LSB))


class LaneBench:
    """Drives a lane, models its output FIFO and keeps the reference frame."""

    def __init__(self, dut):
        self.dut = dut
        self.code = model.toric_code(TORIC_LENGTH)
        self.frame = set()
        self.previous_measured = 0
        self.round_number = 0
        self.cycle = 0
        self.occupancy = 0
        self.stalled = False
        self.beats = []
        self.deadline_events = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        dut.num_qubits.value = self.code.num_qubits
        dut.num_gens.value = len(self.code.generators)
        dut.num_checks.value = len(self.code.checks)
        dut.tbl_wr_valid.value = 0
        dut.tbl_wr_table.value = 0
        dut.tbl_wr_index.value = 0
        dut.tbl_wr_data.value = 0
        dut.tbl_clear.value = 0
        dut.frame_clear.value = 0
        dut.round_start.value = 0
        dut.round_kind.value = 0
        dut.round_window.value = 0
        dut.round_number.value = 0
        dut.round_params.value = 0
        dut.round_elapsed.value = 0
        dut.round_syndrome.value = 0
        dut.cor_room.value = FIFO_DEPTH
        for _ in range(5):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.output_port())
        await RisingEdge(dut.clk)

    async def output_port(self):
        """Collect pushed beats and model the FIFO room, one cycle per loop."""
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            dut.cor_room.value = FIFO_DEPTH - self.occupancy
            await FallingEdge(dut.clk)
            if int(dut.cor_push.value):
                self.beats.append((self.cycle, int(dut.cor_kind.value), int(dut.cor_beat.value)))
                self.occupancy += 1
            if int(dut.ev_deadline_stop.value):
                self.deadline_events.append(self.cycle)
            assert self.occupancy <= FIFO_DEPTH, "output FIFO overflowed"
            if not self.stalled and self.occupancy:
                self.occupancy -= 1

    async def write_table(self, table, index, data):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.tbl_wr_valid.value = 1
        dut.tbl_wr_table.value = table
        dut.tbl_wr_index.value = index
        dut.tbl_wr_data.value = data
        await RisingEdge(dut.clk)
        dut.tbl_wr_valid.value = 0

    async def load_code(self):
        dut = self.dut
        dut._log.info("clearing tables and frame")
        await RisingEdge(dut.clk)
        dut.tbl_clear.value = 1
        dut.frame_clear.value = 1
        await RisingEdge(dut.clk)
        dut.tbl_clear.value = 0
        dut.frame_clear.value = 0
        await RisingEdge(dut.clk)
        waited = 0
        while int(dut.tbl_clear_busy.value):
            await RisingEdge(dut.clk)
            waited += 1
            assert waited < 10000, "table clear never finished"
        self.frame = set()
        self.previous_measured = 0
        dut._log.info("loading %d generators of the toric code", len(self.code.generators))
        for index, generator in enumerate(self.code.generators):
            await self.write_table(model.TABLE_GEN, index, model.generator_entry(generator))
        for index, entry in enumerate(model.check_entries(self.code)):
            await self.write_table(model.TABLE_CHECK, index, entry)
        for index, entry in enumerate(model.qubit_entries(self.code)):
            await self.write_table(model.TABLE_QUBIT, index, entry)

    def frame_syndrome(self):
        return model.syndrome_of(self.code, self.frame)

    async def frame_clear(self):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.frame_clear.value = 1
        await RisingEdge(dut.clk)
        dut.frame_clear.value = 0
        await FallingEdge(dut.clk)
        self.frame = set()
        self.previous_measured = 0

    async def run_round(self, measured, kind=ROUND_DECODE, flip_cap=1024, deadline=1000, elapsed=3,
                        readout_limit=0, window=0):
        """Start one round on an idle lane and return its beats and timing."""
        dut = self.dut
        waited = 0
        while True:
            await FallingEdge(dut.clk)
            if int(dut.idle.value):
                break
            waited += 1
            assert waited < ROUND_TIMEOUT, "lane never became idle"
        await RisingEdge(dut.clk)
        start_cycle = self.cycle
        first_beat = len(self.beats)
        dut.round_start.value = 1
        dut.round_kind.value = kind
        dut.round_window.value = window
        dut.round_number.value = self.round_number
        dut.round_params.value = round_params(flip_cap, deadline, readout_limit)
        dut.round_elapsed.value = elapsed
        dut.round_syndrome.value = measured
        await RisingEdge(dut.clk)
        dut.round_start.value = 0
        dut.round_window.value = random.getrandbits(1)
        dut.round_syndrome.value = random.getrandbits(MAX_GENS)
        if kind in (ROUND_DECODE, ROUND_READOUT):
            self.previous_measured = measured
        waited = 0
        while not any(kind in (BEAT_STATUS, BEAT_STATUS_READOUT) for _, kind, _ in self.beats[first_beat:]):
            await RisingEdge(dut.clk)
            waited += 1
            assert waited < ROUND_TIMEOUT, "round never pushed its status"
        beats = self.beats[first_beat:]
        number = self.round_number
        self.round_number = (self.round_number + 1) & 0xFFFF
        return {"number": number, "start": start_cycle, "beats": beats, "elapsed": elapsed}

    def check_round(self, result, commits, stop, deadline=1000, status=BEAT_STATUS):
        """Compare the round's beats and status with the expected commits."""
        beats = result["beats"]
        status_cycle, status_kind, status_beat = beats[-1]
        assert status_kind == status, f"last beat of the round has kind {status_kind}, expected {status}"
        corrections = [beat for _, kind, beat in beats[:-1]]
        assert all(kind == BEAT_CORRECTION for _, kind, _ in beats[:-1]), "status beat before the end"
        expected = [beat for _, _, qubits in commits for beat in model.commit_beats(qubits)]
        assert corrections == expected, f"correction beats {[hex(b) for b in corrections]}, expected {[hex(b) for b in expected]}"
        fields = model.status_fields(status_beat)
        assert fields["round"] == result["number"], f"status round {fields['round']}, expected {result['number']}"
        assert fields["stop"] == stop, f"stop code {fields['stop']}, expected {stop}"
        assert fields["flips"] == len(commits), f"flips {fields['flips']}, expected {len(commits)}"
        assert fields["bp_iterations"] == 0 and fields["seeded"] == 0, "BP fields set without BP"
        latest = result["elapsed"] + (status_cycle - result["start"])
        assert result["elapsed"] <= fields["cycles"] <= latest, (
            f"cycles used {fields['cycles']} outside {result['elapsed']}..{latest}")
        assert latest <= deadline, f"status {latest} cycles after the last syndrome beat, deadline {deadline}"
        return fields

    async def decode_round(self, measured, flip_cap=1024, deadline=1000, elapsed=3, window=0, kind=ROUND_DECODE):
        """Run a decode round and check it against the brute-force model."""
        live = measured ^ self.frame_syndrome()
        if window and kind == ROUND_DECODE:
            older = self.previous_measured ^ self.frame_syndrome()
            commits, stop = model.decode_window(self.code, live, older, flip_cap)
        else:
            commits, stop = model.decode(self.code, live, flip_cap)
        readout_limit = deadline if kind == ROUND_READOUT else 0
        result = await self.run_round(measured, kind=kind, flip_cap=flip_cap, deadline=deadline, elapsed=elapsed,
                                      readout_limit=readout_limit, window=window)
        fields = model.status_fields(result["beats"][-1][2])
        if fields["stop"] == model.STOP_DEADLINE and stop != model.STOP_ZERO:
            # The deadline may cut the model short, never extend it
            assert fields["flips"] <= len(commits), "deadline stop after more flips than the model"
            commits = commits[:fields["flips"]]
            stop = model.STOP_DEADLINE
        status = BEAT_STATUS_READOUT if kind == ROUND_READOUT else BEAT_STATUS
        self.check_round(result, commits, stop, deadline, status=status)
        for _, _, qubits in commits:
            self.frame ^= set(qubits)
        self.check_frame()
        return result, commits, stop

    def check_frame(self):
        frame = int(self.dut.frame.value)
        expected = sum(1 << qubit for qubit in self.frame)
        assert frame == expected, f"frame {frame:#x}, expected {expected:#x}"

    def random_errors(self, count):
        return set(random.sample(range(self.code.num_qubits), count))


async def bench_ready(dut):
    random.seed(SEED)
    bench = LaneBench(dut)
    await bench.start()
    await bench.load_code()
    return bench


@cocotb.test()
async def test_single_error(dut):
    """One X error: one correction beat, status CONVERGED, then a zero round."""
    bench = await bench_ready(dut)
    error = {5}
    measured = model.syndrome_of(bench.code, error)
    result, commits, stop = await bench.decode_round(measured)
    dut._log.info("single error on qubit 5: commits %s, stop %d", commits, stop)
    assert stop == model.STOP_CONVERGED and len(commits) == 1, "model should fix one error in one flip"
    assert commits[0][2] == [5], "model should flip the error qubit itself"

    # The same measurement again is already explained by the frame
    result, commits, stop = await bench.decode_round(measured)
    assert stop == model.STOP_ZERO
    status_cycle = result["beats"][-1][0]
    latency = status_cycle - result["start"]
    dut._log.info("zero round status pushed %d cycles after round_start", latency)
    assert latency <= ZERO_ROUND_CYCLES, f"zero round took {latency} cycles"


@cocotb.test()
async def test_framing_and_no_code(dut):
    """Framing and no-code rounds answer with a status beat only, and a
    readout round decodes under the readout limit with its own status kind."""
    bench = await bench_ready(dut)
    frame_before = int(dut.frame.value)
    for kind, stop in ((ROUND_FRAMING, model.STOP_FRAMING), (ROUND_NO_CODE, model.STOP_NO_CODE)):
        result = await bench.run_round(random.getrandbits(MAX_GENS), kind=kind, elapsed=7)
        bench.check_round(result, [], stop)
        dut._log.info("round kind %d answered with stop code %d", kind, stop)
    assert int(dut.frame.value) == frame_before, "a non-decode round changed the frame"

    # Answer a zero readout with ZERO, whatever its limit
    result = await bench.run_round(bench.frame_syndrome(), kind=ROUND_READOUT, elapsed=7)
    bench.check_round(result, [], model.STOP_ZERO, status=BEAT_STATUS_READOUT)

    # Stop a readout with a residual at once when its limit has passed,
    # even with the round deadline far away
    measured = model.syndrome_of(bench.code, bench.frame ^ {5})
    result = await bench.run_round(measured, kind=ROUND_READOUT, elapsed=7, deadline=1000, readout_limit=8)
    bench.check_round(result, [], STOP_READOUT_LIMIT, status=BEAT_STATUS_READOUT)
    assert int(dut.frame.value) == frame_before, "a readout stopped at its limit changed the frame"
    dut._log.info("readout rounds answered with ZERO and READOUT_LIMIT")


@cocotb.test()
async def test_random_rounds(dut):
    """Random errors and measurement flips against the brute-force model."""
    bench = await bench_ready(dut)
    physical = set()
    stops = {}
    for number in range(40):
        physical ^= bench.random_errors(random.choice((0, 1, 1, 2, 2, 3)))
        measured = model.syndrome_of(bench.code, physical)
        if number % 4 == 3:
            measured ^= 1 << random.randrange(len(bench.code.checks))
        _, commits, stop = await bench.decode_round(measured)
        stops[stop] = stops.get(stop, 0) + 1
        if number % 10 == 9:
            dut._log.info("%d random rounds checked, stop codes %s", number + 1, stops)


@cocotb.test()
async def test_flip_cap_then_fresh_error(dut):
    """A flip-cap stop leaves no stale candidate for the next round."""
    bench = await bench_ready(dut)
    physical = {1, 18, 27}
    measured = model.syndrome_of(bench.code, physical)
    _, commits, stop = await bench.decode_round(measured, flip_cap=1)
    assert stop == model.STOP_FLIP_CAP and len(commits) == 1
    physical ^= {30}
    measured = model.syndrome_of(bench.code, physical)
    _, commits, stop = await bench.decode_round(measured)
    dut._log.info("after the capped round: commits %s, stop %d", commits, stop)

    # Flip cap zero stops before any epoch
    _, commits, stop = await bench.decode_round(measured ^ 0b11, flip_cap=0)
    assert stop == model.STOP_FLIP_CAP and not commits


@cocotb.test()
async def test_deadline(dut):
    """Deadline stops: before any epoch and in the middle of a long round."""
    bench = await bench_ready(dut)
    measured = bench.frame_syndrome() ^ (1 + random.getrandbits(len(bench.code.checks) - 1))
    result, _, _ = await bench.decode_round(measured, deadline=GUARD, elapsed=0)
    fields = model.status_fields(result["beats"][-1][2])
    assert fields["stop"] == model.STOP_DEADLINE and fields["flips"] == 0
    assert len(bench.deadline_events) == 1, "ev_deadline_stop did not pulse once"

    cut_rounds = 0
    for attempt in range(12):
        measured = random.getrandbits(len(bench.code.checks))
        live = measured ^ bench.frame_syndrome()
        full, _ = model.decode(bench.code, live, 1024)
        if len(full) < 3:
            continue
        deadline = GUARD + 40 + 10 * attempt
        events = len(bench.deadline_events)
        result, commits, stop = await bench.decode_round(measured, deadline=deadline, elapsed=2)
        fields = model.status_fields(result["beats"][-1][2])
        dut._log.info("deadline %d: %d of %d flips, stop %d, %d cycles used",
                      deadline, len(commits), len(full), stop, fields["cycles"])
        if stop == model.STOP_DEADLINE:
            cut_rounds += 1
            assert fields["cycles"] >= deadline - GUARD, "deadline stop before D - G"
            assert len(bench.deadline_events) == events + 1, "ev_deadline_stop missing"
        else:
            assert len(bench.deadline_events) == events, "ev_deadline_stop without a deadline stop"
    assert cut_rounds > 0, "no round was cut by the deadline"


@cocotb.test()
async def test_output_stall(dut):
    """A stalled output holds commits back without changing them."""
    bench = await bench_ready(dut)
    commits = []
    while len(commits) < 2:
        measured = model.syndrome_of(bench.code, bench.random_errors(3))
        commits, stop = model.decode(bench.code, measured ^ bench.frame_syndrome(), 1024)
    beats_before = len(bench.beats)
    bench.stalled = True
    bench.occupancy = FIFO_DEPTH
    task = cocotb.start_soon(bench.run_round(measured, deadline=5000))
    for _ in range(150):
        await RisingEdge(dut.clk)
    assert len(bench.beats) == beats_before, "beat pushed into a full FIFO"

    # One free beat is room for the status but not for a commit and its status
    dut._log.info("opening one beat of room for 150 cycles")
    bench.occupancy = FIFO_DEPTH - 1
    for _ in range(150):
        await RisingEdge(dut.clk)
    assert len(bench.beats) == beats_before, "commit started without room for its status beat"
    dut._log.info("releasing the output after 300 stalled cycles")
    bench.stalled = False
    result = await task
    bench.check_round(result, commits, stop, deadline=5000)
    for _, _, qubits in commits:
        bench.frame ^= set(qubits)
    bench.check_frame()


@cocotb.test()
async def test_window_rounds(dut):
    """Rounds at W = 2 against the two-layer model, with a readout and clears between shots."""
    bench = await bench_ready(dut)
    stops = {}
    flips = 0
    for shot in range(4):
        physical = set()
        for number in range(8):
            physical ^= bench.random_errors(random.choice((0, 1, 1, 2)))
            measured = model.syndrome_of(bench.code, physical)
            if random.random() < 0.3:
                measured ^= 1 << random.randrange(len(bench.code.checks))
            live = measured ^ bench.frame_syndrome()
            _, commits, stop = await bench.decode_round(measured, window=1)
            if number == 0:
                assert stop == model.STOP_ZERO and not commits, "first round after a clear committed"
            stops[stop] = stops.get(stop, 0) + 1
            flips += len(commits)
            if number == 0 and live:
                dut._log.info("shot %d: first round left %d unsatisfied checks for the next round", shot,
                              bin(live).count("1"))

        # Decode the final readout on its own layer whatever the round carries
        _, commits, stop = await bench.decode_round(model.syndrome_of(bench.code, physical), window=1,
                                                    kind=ROUND_READOUT)
        dut._log.info("shot %d: readout stop %d after %d flips", shot, stop, len(commits))
        await bench.frame_clear()
        bench.check_frame()
    dut._log.info("window rounds: %d flips, stop codes %s", flips, stops)
    assert flips > 0, "no window round committed a flip"


@cocotb.test()
async def test_window_measurement_error(dut):
    """A lone measurement error is left alone at W = 2 and corrected at W = 1."""
    bench = await bench_ready(dut)
    check = 5
    _, commits, stop = await bench.decode_round(0, window=1)
    assert stop == model.STOP_ZERO
    _, commits, stop = await bench.decode_round(1 << check, window=1)
    assert stop == model.STOP_ZERO and not commits, "W = 2 acted on one round's evidence"
    _, commits, stop = await bench.decode_round(0, window=1)
    assert stop == model.STOP_ZERO and not commits

    # Two rounds that agree on a data error
    error = {9}
    measured = model.syndrome_of(bench.code, error)
    _, commits, stop = await bench.decode_round(measured, window=1)
    assert not commits, "W = 2 committed before the second round"
    _, commits, stop = await bench.decode_round(measured, window=1)
    assert stop == model.STOP_CONVERGED and [qubits for _, _, qubits in commits] == [[9]], (
        f"W = 2 did not fix the repeated error: {commits}, stop {stop}")
    dut._log.info("measurement error ignored, repeated data error fixed at W = 2")
