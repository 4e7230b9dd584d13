# BP unit bench: table port, q2c port, tracker side, output room and deadline

import random
import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

import bp_soft_ref
import bp_tables as bt

DV_DIR = Path(__file__).resolve().parents[2]
if str(DV_DIR) not in sys.path:
    sys.path.append(str(DV_DIR))

from model import tables as model_tables  # noqa: E402

FIFO_DEPTH = 32
GUARD = 24
SLOTS_PER_BEAT = 4
SLOT_VALID = 1 << 15
CLOCK_NS = 2
QUICK_DONE_CYCLES = 8
CLEAR_TIMEOUT = 20000
CHECK_TIMEOUT = 200000
DRAIN_TIMEOUT = 4 * FIFO_DEPTH

# A seeded qubit whose decision was taken just before the deadline limit may
# still toggle a few cycles after it. A later toggle means the seed ignored
# the limit.
SEED_STOP_LAG = 2
CLASS_W = 4
CLASSES = 16
LLR_W = 7
LLR_RESET = 127
DONE_LAG = 24

# The iteration start rule is checked to within this many cycles of the
# deadline counter, since the counter value at the decision and at the
# iteration_start pulse may differ by a register stage.
RESERVE_SLACK = 2


def bp_model():
    try:
        from model import bp
    except ImportError as problem:
        raise AssertionError(f"the bit-accurate BP model (model/bp.py) cannot be imported: {problem}")
    return bp


@dataclass
class BpCase:
    name: str
    n: int
    h: np.ndarray
    placement: list
    words: np.ndarray
    beats: int
    q2c: list = None

    def __post_init__(self):
        if self.q2c is None:
            self.q2c = bt.qubit_checks(self.h)

    @property
    def num_checks(self):
        return self.h.shape[0]

    def model_tables(self):
        bp = bp_model()
        return bp.BpTables(beats=self.beats, placement=list(self.placement), words=np.array(self.words, dtype=np.uint64))

    def syndrome(self, qubits):
        error = np.zeros(self.n, dtype=np.int64)
        error[list(qubits)] = 1
        return (self.h.astype(np.int64) @ error % 2).astype(np.uint8)


def lane_tables_for(h, n):
    # BP uses only the checks; single-qubit generators on the first qubits
    # keep the lane table builder's limits
    gens = np.eye(n, dtype=np.uint8)[:min(n, 1 << model_tables.GEN_INDEX_W)]
    return model_tables.lane_tables(gens, h, n)


def schedule_compiler():
    bp = bp_model()
    compiler = getattr(bp, "compile_schedule", None)
    if compiler is None:
        try:
            from model.bp_schedule import compile_schedule as compiler
        except ImportError as problem:
            raise AssertionError(f"the model has no compile_schedule: {problem}")
    return compiler


def compiled_case(name, h, n, max_qubits, seed=0, reverse=False, compiled=None, max_gens=1024):
    if compiled is None:
        compiled = schedule_compiler()(lane_tables_for(h, n), max_qubits=max_qubits, seed=seed, max_gens=max_gens)
    placement = list(compiled.placement) + [None] * (max_qubits - len(compiled.placement))
    words = np.array(compiled.words, dtype=np.uint64)
    if reverse:
        placement, words = bt.reverse_rows(placement, words, compiled.beats, max_qubits)
    return BpCase(name, n, h, placement, words, compiled.beats)


def greedy_code_case(name, h, max_qubits, rng, reverse=False):
    # A given code on the bench's own placement and schedule
    n = h.shape[1]
    for _ in range(20):
        try:
            placement = bt.balanced_placement(h, max_qubits, rng)
            words, beats = bt.greedy_schedule(h, placement, rng)
        except bt.ScheduleError:
            continue
        if reverse:
            placement, words = bt.reverse_rows(placement, words, beats, max_qubits)
        return BpCase(name, n, h, placement, words, beats)
    raise AssertionError(f"{name}: no greedy schedule in 20 draws")


def greedy_case(name, n, m, max_qubits, rng, order="random", delay=bt.DELAY, max_weight=8, proc_order="balanced",
                limit=None):
    for _ in range(20):
        placement = bt.make_placement(n, max_qubits, rng, order)
        h = bt.random_checks(n, m, rng, max_weight=max_weight, placement=placement)
        try:
            words, beats = bt.greedy_schedule(h, placement, rng, delay=delay, proc_order=proc_order, limit=limit)
        except bt.ScheduleError:
            continue
        return BpCase(name, n, h, placement, words, beats)
    raise AssertionError(f"{name}: no schedule for {n} qubits and {m} checks in 20 draws")


@dataclass
class RunParams:
    iterations: int = 8
    scale: int = 12
    prior: int = 32
    reserve: int = 0
    deadline: int = 0xFFFF
    elapsed_start: int = 10
    drain: str = "free"          # free, random, stalled
    drain_probability: float = 0.5
    stall_until: int = None      # cycles after start when a stalled FIFO starts draining
    prefill: int = 0             # beats already in the output FIFO at start
    soft: int = 0                # the round's soft flag
    llr_table: list = None       # lambda of each class, all 127 if not given
    classes: list = None         # class of each check, 0 if not given

    def table(self):
        return list(self.llr_table) if self.llr_table is not None else [LLR_RESET] * CLASSES

    def lambdas(self, checks):
        table = self.table()
        classes = list(self.classes) if self.classes is not None else []
        return [table[classes[check]] if check < len(classes) else table[0] for check in range(checks)]

    def describe(self):
        text = (f"iterations {self.iterations} scale {self.scale} prior {self.prior} reserve {self.reserve}"
                f" deadline {self.deadline} E0 {self.elapsed_start} drain {self.drain}")
        if self.soft:
            text += f" soft table {self.table()}"
        return text


@dataclass
class RunResult:
    start_cycle: int
    done_cycle: int = None
    fault: int = None
    seed_cut: int = None
    iterations_run: int = None
    seeded: int = None
    toggles: list = field(default_factory=list)      # (cycle, qubit, checks)
    beats: list = field(default_factory=list)        # (cycle, data)
    iteration_starts: list = field(default_factory=list)   # (cycle, elapsed)
    expired_cycle: int = None
    done_elapsed: int = None
    max_occupancy: int = 0


class BpBench:
    def __init__(self, dut, max_qubits, max_gens, seed=1, has_soft=False):
        self.dut = dut
        self.has_soft = has_soft
        self.log = dut._log
        self.max_qubits = max_qubits
        self.max_gens = max_gens
        self.rng = random.Random(seed)
        self.cycle = 0
        self.case = None
        self.q2c = {}
        self.q2c_request = None
        self.occupancy = 0
        self.params = RunParams()
        self.run = None
        self.elapsed = 0
        self.counting = False
        self.in_reset = True
        self.monitor_errors = []

    # Bring-up

    async def open(self, reset_cycles=5):
        dut = self.dut
        Clock(dut.clk, CLOCK_NS, unit="ns").start()
        self.idle_inputs()
        dut.rst_n.value = 0
        for _ in range(reset_cycles):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        self.in_reset = False
        from cocotb import start_soon
        start_soon(self.drive_loop())
        start_soon(self.sample_loop())
        await RisingEdge(dut.clk)

    def idle_inputs(self):
        dut = self.dut
        dut.num_qubits.value = 0
        dut.num_checks.value = 0
        dut.beats.value = 0
        dut.tbl_wr_valid.value = 0
        dut.tbl_wr_sub.value = 0
        dut.tbl_wr_index.value = 0
        dut.tbl_wr_data.value = 0
        dut.tbl_clear.value = 0
        dut.chk_start.value = 0
        dut.start.value = 0
        dut.iterations.value = 0
        dut.scale.value = 0
        dut.prior.value = 0
        dut.reserve.value = 0
        dut.deadline.value = 0xFFFF
        dut.elapsed.value = 0
        dut.expired.value = 0
        dut.live.value = 0
        dut.soft_round.value = 0
        dut.llr_table.value = pack_table([LLR_RESET] * CLASSES)
        dut.classes.value = 0
        dut.q2c_rd_data.value = 0
        dut.cor_room.value = FIFO_DEPTH

    async def reset(self, cycles=3):
        # Reset with the inputs held, as the lane does; tables are kept
        dut = self.dut
        dut.rst_n.value = 0
        dut.start.value = 0
        dut.chk_start.value = 0
        dut.tbl_wr_valid.value = 0
        dut.tbl_clear.value = 0
        self.in_reset = True
        self.counting = False
        self.run = None
        self.q2c_request = None
        self.occupancy = 0
        for _ in range(cycles):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        self.in_reset = False

    # Per-cycle drive and sample

    async def drive_loop(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1

            # Answer the q2c read of the last cycle
            if self.q2c_request is not None:
                dut.q2c_rd_data.value = self.q2c.get(self.q2c_request, 0)
                self.q2c_request = None

            # Drain the output FIFO
            params = self.params
            if self.occupancy:
                drain = params.drain == "free"
                if params.drain == "random":
                    drain = self.rng.random() < params.drain_probability
                if params.drain == "stalled" and self.run is not None and params.stall_until is not None:
                    drain = self.cycle - self.run.start_cycle >= params.stall_until
                if drain:
                    self.occupancy -= 1
            dut.cor_room.value = FIFO_DEPTH - self.occupancy

            # Count the deadline
            if self.counting:
                self.elapsed = min(self.elapsed + 1, 0xFFFF)
            dut.elapsed.value = self.elapsed
            limit = params.deadline - GUARD
            expired = int(self.counting and self.elapsed >= limit)
            dut.expired.value = expired
            if expired and self.run is not None and self.run.expired_cycle is None:
                self.run.expired_cycle = self.cycle

    async def sample_loop(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if self.in_reset:
                continue
            try:
                self.sample()
            except (ValueError, AssertionError) as problem:
                self.monitor_errors.append(f"cycle {self.cycle}: {problem}")

    def value(self, name):
        signal = getattr(self.dut, name)
        if not signal.value.is_resolvable:
            raise ValueError(f"{name} is {signal.value}")
        return int(signal.value)

    def sample(self):
        run = self.run
        if self.value("q2c_rd_en"):
            self.q2c_request = self.value("q2c_rd_index")
        if self.value("tog_valid"):
            qubit = self.value("tog_qubit")
            mask = self.value("tog_check_mask")
            packed = self.value("tog_checks")
            checks = [packed >> (bt.CHECK_W * slot) & 0x3FF for slot in range(bt.MAX_QUBIT_CHECKS) if mask >> slot & 1]
            if run is None or run.done_cycle is not None:
                raise AssertionError(f"toggle of qubit {qubit} outside a run")
            run.toggles.append((self.cycle, qubit, checks))
        if self.value("cor_push"):
            data = self.value("cor_beat")
            if run is None or run.done_cycle is not None:
                raise AssertionError(f"correction beat 0x{data:016x} pushed outside a run")
            if self.occupancy >= FIFO_DEPTH:
                raise AssertionError(f"correction beat pushed into a full FIFO (room {FIFO_DEPTH - self.occupancy})")
            self.occupancy += 1
            run.max_occupancy = max(run.max_occupancy, self.occupancy)
            run.beats.append((self.cycle, data))
        if self.value("iteration_start"):
            if run is None or run.done_cycle is not None:
                raise AssertionError("iteration_start outside a run")
            run.iteration_starts.append((self.cycle, self.elapsed))
        if self.value("done"):
            if run is None or run.done_cycle is not None:
                raise AssertionError("done outside a run or twice")
            run.done_cycle = self.cycle
            run.done_elapsed = self.elapsed
            run.fault = self.value("fault")
            run.seed_cut = self.value("seed_cut")
            run.iterations_run = self.value("iterations_run")
            run.seeded = self.value("seeded")

    # Table port

    async def clear_tables(self):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.tbl_clear.value = 1
        await RisingEdge(dut.clk)
        dut.tbl_clear.value = 0
        await RisingEdge(dut.clk)
        waited = 0
        while self.value("tbl_clear_busy"):
            await RisingEdge(dut.clk)
            waited += 1
            if waited > CLEAR_TIMEOUT:
                raise AssertionError(f"tbl_clear_busy still high after {CLEAR_TIMEOUT} cycles")

    async def write_word(self, sub, index, data):
        dut = self.dut
        dut.tbl_wr_valid.value = 1
        dut.tbl_wr_sub.value = sub
        dut.tbl_wr_index.value = index
        dut.tbl_wr_data.value = int(data)
        await RisingEdge(dut.clk)
        dut.tbl_wr_valid.value = 0
        if self.rng.random() < 0.1:
            await RisingEdge(dut.clk)

    async def load(self, case, clear=True, extra_zero_words=8):
        # Write the slots that hold a qubit and the schedule words that are not
        # zero, in random order, and a few explicit zero words
        if clear:
            await self.clear_tables()
        writes = []
        for slot, qubit in enumerate(case.placement):
            if qubit is not None:
                writes.append((bt.SUB_PLACEMENT, slot, bt.placement_word(qubit)))
        for proc in range(bt.PROCS):
            for beat in range(case.beats):
                word = int(case.words[proc][beat])
                if word:
                    writes.append((bt.SUB_SCHEDULE, proc * bt.MAX_BEATS + beat, word))
        empty_slots = [slot for slot, qubit in enumerate(case.placement) if qubit is None]
        for slot in self.rng.sample(empty_slots, min(extra_zero_words, len(empty_slots))):
            writes.append((bt.SUB_PLACEMENT, slot, 0))
        idle = [proc * bt.MAX_BEATS + beat for proc in range(bt.PROCS) for beat in range(case.beats)
                if not int(case.words[proc][beat])]
        for index in self.rng.sample(idle, min(extra_zero_words, len(idle))):
            writes.append((bt.SUB_SCHEDULE, index, 0))
        self.rng.shuffle(writes)
        await RisingEdge(self.dut.clk)
        for sub, index, data in writes:
            await self.write_word(sub, index, data)
        self.set_case(case)
        self.log.info("loaded %s: n=%d checks=%d L=%d, %d table words", case.name, case.n,
                      case.num_checks, case.beats, len(writes))

    def set_case(self, case, beats=None):
        self.case = case
        self.q2c = {q: bt.q2c_entry(checks) for q, checks in enumerate(case.q2c)}
        self.dut.num_qubits.value = case.n
        self.dut.num_checks.value = case.num_checks
        self.dut.beats.value = case.beats if beats is None else beats

    # Commit-time check

    async def run_check(self):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.chk_start.value = 1
        await RisingEdge(dut.clk)
        dut.chk_start.value = 0
        waited = 0
        while True:
            await FallingEdge(dut.clk)
            if self.value("chk_done"):
                break
            waited += 1
            if waited > CHECK_TIMEOUT:
                raise AssertionError(f"chk_done not seen within {CHECK_TIMEOUT} cycles")
        if not self.value("chk_violation_valid"):
            return None, waited
        return (self.value("chk_violation_kind"), self.value("chk_violation_detail"),
                self.value("chk_violation_entry")), waited

    # Rounds

    def live_value(self, live):
        value = 0
        for check in np.flatnonzero(np.asarray(live)):
            value |= 1 << int(check)
        return value

    async def start_run(self, live, params):
        dut = self.dut
        self.params = params
        dut.iterations.value = params.iterations
        dut.scale.value = params.scale
        dut.prior.value = params.prior
        dut.reserve.value = params.reserve
        dut.deadline.value = params.deadline
        dut.live.value = self.live_value(live)
        dut.soft_round.value = int(bool(params.soft))
        dut.llr_table.value = pack_table(params.table())
        dut.classes.value = pack_classes(params.classes or [], self.max_gens)
        self.elapsed = params.elapsed_start
        dut.elapsed.value = self.elapsed
        self.occupancy = max(self.occupancy, params.prefill)
        dut.cor_room.value = FIFO_DEPTH - self.occupancy
        dut.start.value = 1
        self.run = RunResult(start_cycle=self.cycle)
        self.counting = True
        await RisingEdge(dut.clk)
        dut.start.value = 0
        return self.run

    async def wait_done(self, timeout):
        run = self.run
        while run.done_cycle is None:
            await RisingEdge(self.dut.clk)
            if self.cycle - run.start_cycle > timeout:
                raise AssertionError(f"no done within {timeout} cycles of start"
                                     f" ({len(run.iteration_starts)} iteration starts,"
                                     f" {len(run.toggles)} toggles)")
        self.counting = False
        return run

    async def drain_fifo(self):
        # Let the output FIFO empty between runs
        self.params.drain = "free"
        for _ in range(DRAIN_TIMEOUT):
            if not self.occupancy:
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"output FIFO still holds {self.occupancy} beats {DRAIN_TIMEOUT} cycles after done")

    def timeout_for(self, case, params):
        iteration = case.beats + bt.DELAY + bt.ITER_OVERHEAD
        seed = 4 * self.max_qubits // bt.BANKS + 4 * case.n
        stall = 0xFFFF if params.drain == "stalled" else 0
        return 17 * iteration + seed + 2000 + min(stall, params.deadline + 200)

    async def decode(self, live, params, timeout=None):
        run = await self.start_run(live, params)
        await self.wait_done(timeout or self.timeout_for(self.case, params))
        for _ in range(4):
            await RisingEdge(self.dut.clk)
        await self.drain_fifo()
        return run

    # Expected values from the model

    def expected(self, live, params, max_iterations=None):
        # Soft rounds against the bench's own reference; a build without
        # soft must ignore the flag
        if params.soft and self.has_soft:
            return bp_soft_ref.soft_bp_run(self.case.model_tables(), np.asarray(live, dtype=np.uint8),
                                           params.iterations, params.scale, params.prior,
                                           lambdas=params.lambdas(self.case.num_checks),
                                           max_iterations=max_iterations)
        bp = bp_model()
        return bp.bp_run(self.case.model_tables(), np.asarray(live, dtype=np.uint8), params.iterations,
                         params.scale, params.prior, max_iterations=max_iterations)

    def compare(self, live, params, run, label):
        """Problems found in one run, each a short line for the report."""
        case = self.case
        problems = list(self.monitor_errors)
        self.monitor_errors.clear()
        tag = f"{label} [{case.name}, {params.describe()}]"
        if run.done_cycle is None:
            return [f"{tag}: no done"]
        full = self.expected(live, params)
        period = case.beats + bt.DELAY + bt.ITER_OVERHEAD
        budget = params.deadline - params.reserve

        # Iterations and the reserve rule
        expected = full
        if params.iterations == 0 or case.beats == 0:
            if run.done_cycle - run.start_cycle > QUICK_DONE_CYCLES:
                problems.append(f"done {run.done_cycle - run.start_cycle} cycles after start with BP off")
        for index, (cycle, elapsed) in enumerate(run.iteration_starts):
            if elapsed - RESERVE_SLACK + case.beats + bt.DELAY + bt.ITER_OVERHEAD > budget:
                problems.append(f"iteration {index + 1} started at E={elapsed}, past D-R={budget}"
                                f" for an iteration of {period} cycles")
            if index and cycle - run.iteration_starts[index - 1][0] != period:
                problems.append(f"iteration {index + 1} started {cycle - run.iteration_starts[index - 1][0]}"
                                f" cycles after the last, expected L+D+overhead = {period}")
        if not full.fault and run.iterations_run is not None and run.iterations_run < full.iterations_run:
            # The decision not to start another iteration was taken at or
            # before done, when the counter was at most its value at done
            if run.done_elapsed + period <= budget:
                problems.append(f"BP stopped after {run.iterations_run} iterations (model {full.iterations_run})"
                                f" though another fits even at done, E={run.done_elapsed}, D-R={budget}")
            expected = self.expected(live, params, max_iterations=run.iterations_run)
        elif run.iterations_run != full.iterations_run:
            problems.append(f"iterations_run {run.iterations_run}, model {full.iterations_run}")
        starts = len(run.iteration_starts)
        wanted_starts = expected.iterations_run + (1 if expected.fault else 0)
        if starts != wanted_starts:
            problems.append(f"{starts} iteration_start pulses, expected {wanted_starts}")
        if run.fault != int(bool(expected.fault)):
            problems.append(f"fault {run.fault}, model {int(bool(expected.fault))}")

        # Seed
        seed = [int(q) for q in expected.seed] if not expected.fault else []
        seeded = run.seeded
        if run.seed_cut:
            if seeded >= len(seed):
                problems.append(f"seed_cut with {seeded} seeded, model seeds only {len(seed)}")
            if run.expired_cycle is None or run.expired_cycle > run.done_cycle:
                problems.append(f"seed_cut at {seeded} qubits without the deadline limit reached")
        elif seeded != len(seed):
            problems.append(f"seeded {seeded}, model {len(seed)} (no seed_cut)")
        taken = seed[:min(seeded, len(seed))]
        qubits = [qubit for _, qubit, _ in run.toggles]
        if len(qubits) != seeded:
            problems.append(f"{len(qubits)} toggles, seeded reports {seeded}")
        if qubits != taken:
            position = next((i for i, (a, b) in enumerate(zip(qubits, taken)) if a != b), min(len(qubits), len(taken)))
            problems.append(f"toggle {position}: qubit {qubits[position] if position < len(qubits) else 'none'},"
                            f" model {taken[position] if position < len(taken) else 'none'}"
                            f" ({len(qubits)} toggles, model seed {len(seed)})")
        for cycle, qubit, checks in run.toggles:
            if qubit < case.n and sorted(checks) != sorted(case.q2c[qubit]):
                problems.append(f"toggle of qubit {qubit} at cycle {cycle} names checks {checks},"
                                f" q2c entry {case.q2c[qubit]}")
                break
        if run.expired_cycle is not None:
            after = [cycle - run.expired_cycle for cycle, _, _ in run.toggles if cycle >= run.expired_cycle]
            if after:
                self.log.info("%s: %d toggles at or after the deadline limit, lags %s", label, len(after), after)
            late = [cycle for cycle, _, _ in run.toggles if cycle > run.expired_cycle + SEED_STOP_LAG]
            if late:
                problems.append(f"{len(late)} toggles more than {SEED_STOP_LAG} cycles after the deadline"
                                f" limit at cycle {run.expired_cycle}, first at {late[0]}")
            iterations_end = run.start_cycle
            if run.iteration_starts:
                iterations_end = run.iteration_starts[-1][0] + period
            bound = max(run.expired_cycle, iterations_end) + DONE_LAG
            if run.done_cycle > bound:
                problems.append(f"done at cycle {run.done_cycle}, {run.done_cycle - run.expired_cycle} cycles"
                                f" after the deadline limit (iterations ended at {iterations_end})")

        # Correction beats
        wanted = correction_beats(taken)
        beats = [data for _, data in run.beats]
        if beats != wanted:
            position = next((i for i, (a, b) in enumerate(zip(beats, wanted)) if a != b), min(len(beats), len(wanted)))
            seen = f"0x{beats[position]:016x}" if position < len(beats) else "none"
            want = f"0x{wanted[position]:016x}" if position < len(wanted) else "none"
            problems.append(f"correction beat {position}: {seen}, expected {want} ({len(beats)} beats, model {len(wanted)})")
        if run.max_occupancy > FIFO_DEPTH - 1:
            problems.append(f"FIFO filled to {run.max_occupancy}, leaving no room for the status beat")
        return [f"{tag}: {problem}" for problem in problems]


def pack_table(table):
    value = 0
    for entry, magnitude in enumerate(table):
        value |= (int(magnitude) & ((1 << LLR_W) - 1)) << (LLR_W * entry)
    return value


def pack_classes(classes, max_gens):
    value = 0
    for check, klass in enumerate(classes[:max_gens]):
        value |= (int(klass) & (CLASSES - 1)) << (CLASS_W * check)
    return value


def correction_beats(qubits):
    beats = []
    for start in range(0, len(qubits), SLOTS_PER_BEAT):
        beat = 0
        for slot, qubit in enumerate(qubits[start:start + SLOTS_PER_BEAT]):
            beat |= (SLOT_VALID | qubit) << (16 * slot)
        beats.append(beat)
    return beats
