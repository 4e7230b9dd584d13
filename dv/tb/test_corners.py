# Corner-case tests

import copy
from dataclasses import dataclass
from fractions import Fraction

import cocotb
import numpy as np
from cocotb.triggers import Event

from bfm import FrameRecord
from env import Testbench, code_table_writes
from lane_probes import LANE_NAMES, LanePulses, collector_figures, log_collector_figures, round_windows
from model import block, codes, ssf, tables
from scoreboard import (
    STOP_CONVERGED,
    STOP_DEADLINE,
    STOP_FLIP_CAP,
    STOP_FRAMING,
    STOP_NO_CODE,
    STOP_ZERO,
    SentFrame,
    stop_name,
)

NO_DEADLINE = 0xFFFF
HASH_SET_ENTRIES = 256
BURST_MIN_GENERATORS = 320
ROUND_TIMEOUT = 20000
LOAD_TIMEOUT = 200000
ZERO_ANSWER_LIMIT = 40
LANES = ("X", "Z")

# Tests that need the full-size build
TEST_BUILDS = {
    "test_hash_set_burst": "full",
}
# Status fields that differ between runs of the same rounds: cycles used, round number
STATUS_RUN_MASK = ~(0xFFFF << 44 | 0xFFFF) & ((1 << 64) - 1)


# Syndromes


def lane_syndrome(code, lane, qubits):
    _, checks = code.lane_matrices(lane)
    error = np.zeros(code.n, dtype=np.int64)
    for qubit in qubits:
        error[qubit] ^= 1
    return (checks.astype(np.int64) @ error % 2).astype(np.uint8)


def live_pattern(code, x_qubits=(), z_qubits=()):
    return [lane_syndrome(code, 0, x_qubits), lane_syndrome(code, 1, z_qubits)]


def zero_pattern(code):
    return [np.zeros(code.mz, dtype=np.uint8), np.zeros(code.mx, dtype=np.uint8)]


def mask_tie_syndrome(code, lane, candidates, rng, tries=5000):
    # Draw sparse live syndromes, as measurement errors give, until some
    # selection ties on two masks of its generator. Qubit errors alone never
    # give such a tie on these codes, because the union of two tied subsets
    # of one generator then has the same ratio and a larger gain.
    checks = code.lane_matrices(lane)[1].shape[0]
    for _ in range(tries):
        live = np.zeros(checks, dtype=np.uint8)
        live[rng.choice(checks, size=int(rng.integers(2, 9)), replace=False)] = 1
        _, _, ties = candidates.walk(live, 1024)
        if any(tie.masks > 1 for tie in ties):
            return live
    raise AssertionError(f"{LANES[lane]} lane: no sparse syndrome in {tries} ties on masks")


def random_qubits(code, rng, count):
    return sorted(int(q) for q in rng.choice(code.n, size=count, replace=False))


def measured_beats(model, pattern):
    return model.syndrome_beats(*pattern)


def frame_beats(tb, live):
    # Offset the wanted live syndrome by the model's frame, so the block sees it
    measured = [np.asarray(live[lane], dtype=np.uint8) ^ tb.model.frame_syndrome(lane) for lane in (0, 1)]
    return tb.model.syndrome_beats(*measured)


def probe_beats(tb):
    return frame_beats(tb, zero_pattern(tb.code))


# Bench bring-up and rounds


async def open_bench(dut, code_name="hgp8", shadow=None):
    # Keep the code of the last test when it is the same
    tb = Testbench(dut)
    tb.code = codes.named_code(code_name)
    await tb.start(keep=lambda: tb.plan_load(tb.code).load)
    tb.attach_scoreboard(shadow=shadow)
    tb.log.info("loading %s: n=%d mX=%d mZ=%d", code_name, tb.code.n, tb.code.mx, tb.code.mz)
    models = [tb.model] + ([shadow] if shadow is not None else [])
    await tb.load_code(tb.code, models=models, brisk=True)
    return tb


def expected_count(tb):
    return tb.scoreboard.rounds_checked + len(tb.scoreboard.pending)


async def decode(tb, live, label, timeout=ROUND_TIMEOUT):
    if tb.scoreboard.pending:
        raise AssertionError(f"{label}: {len(tb.scoreboard.pending)} rounds still in flight")
    count = expected_count(tb) + 1
    await tb.send_round(frame_beats(tb, live), label=label)
    await tb.scoreboard.wait_rounds(count, timeout)
    return tb.scoreboard.results[-1]


async def send_measured(tb, pattern, label, tuser=0):
    return await tb.send_round(measured_beats(tb.model, pattern), tuser=tuser, label=label)


def describe(result):
    return ", ".join(
        f"{LANES[lane]} {status.describe()}" if status is not None else f"{LANES[lane]} missing"
        for lane, status in enumerate(result.status)
    )


def stops(result):
    return [status.stop if status is not None else None for status in result.status]


def model_plan(tb, lane, live, flip_cap):
    return ssf.ssf_plan(tb.model.tables[lane], np.asarray(live, dtype=np.uint8), flip_cap)


async def read_counters(tb):
    names = ("ROUNDS", "OVERRUNS", "DEADLINE_STOPS", "FRAMING_ERRORS", "NO_CODE_ROUNDS", "READOUTS",
             "READOUT_LIMIT_STOPS")
    values = {}
    for name in names:
        values[name] = await tb.driver.read(name)
    tb.log.info("counters: %s", " ".join(f"{name} {value}" for name, value in values.items()))
    return values


def after_round(tb, count, action):
    # Run an action once the scoreboard has checked the given number of rounds
    fired = []

    def listener(beat):
        if beat.last and not fired and tb.scoreboard.rounds_checked >= count:
            fired.append(tb.clock.cycle())
            action()

    tb.sink.add_listener(listener)
    return fired


def finish(tb, problems, name):
    tb.scoreboard.finish()
    if problems:
        raise AssertionError(f"{name}: " + "; ".join(problems))
    tb.log.info("%s: passed, %d rounds checked", name, tb.scoreboard.rounds_checked)


# Independent candidate enumeration


@dataclass
class Tie:
    gens: int
    masks: int
    order_sensitive: bool


class Candidates:
    # Score every subset of every generator against the whole check matrix
    def __init__(self, code, lane):
        gens, checks = code.lane_matrices(lane)
        checks = np.asarray(checks, dtype=np.int64)
        self.entries = []
        for gen in range(gens.shape[0]):
            support = np.flatnonzero(gens[gen])
            masks = np.arange(1, 1 << len(support))
            chosen = (masks[:, None] >> np.arange(len(support))[None, :]) & 1
            toggled = (chosen @ checks[:, support].T % 2).astype(np.uint8)
            self.entries.append((gen, masks, chosen.sum(axis=1), toggled))

    def ranked(self, live):
        live = np.asarray(live, dtype=np.uint8)
        weight = int(live.sum())
        found = []
        for gen, masks, sizes, toggled in self.entries:
            gains = weight - (live[None, :] ^ toggled).sum(axis=1, dtype=np.int64)
            for row in np.flatnonzero(gains > 0):
                found.append((int(gains[row]), int(sizes[row]), gen, int(masks[row]), int(row)))
        found.sort(key=lambda item: (-Fraction(item[0], item[1]), -item[0], item[1], item[2], item[3]))
        return found

    def walk(self, live, flip_cap):
        live = np.array(live, dtype=np.uint8)
        commits = []
        ties = []
        if not live.any():
            return commits, STOP_ZERO, ties
        if flip_cap == 0:
            return commits, STOP_FLIP_CAP, ties
        while True:
            ranked = self.ranked(live)
            if not ranked:
                return commits, STOP_CONVERGED, ties
            gain, size, gen, mask, row = ranked[0]
            tied = [item for item in ranked if item[0] == gain and item[1] == size]
            ties.append(
                Tie(
                    gens=len({item[2] for item in tied}),
                    masks=sum(1 for item in tied if item[2] == gen),
                    order_sensitive=any(item[2] > gen and item[3] < mask for item in tied),
                )
            )
            live ^= self.entries[gen][3][row]
            commits.append((gen, mask))
            if not live.any():
                return commits, STOP_CONVERGED, ties
            if len(commits) == flip_cap:
                return commits, STOP_FLIP_CAP, ties


def cross_check(tb, candidates, lane, live, flip_cap):
    # Compare the model's plan with the enumeration before trusting it
    commits, stop, ties = candidates.walk(live, flip_cap)
    plan = model_plan(tb, lane, live, flip_cap)
    planned = [(commit.gen, commit.mask) for commit in plan.commits]
    if planned != commits or plan.stop != stop:
        raise AssertionError(
            f"{LANES[lane]} lane: model plans {planned} {stop_name(plan.stop)},"
            f" enumeration gives {commits} {stop_name(stop)}"
        )
    return plan, ties


# Frames sent by hand


async def send_paused_frame(tb, beats, pause_after, resume, label, paused=None, tusers=None):
    # Hold tvalid low after some beats until resume is set
    tusers = tusers or [0] * len(beats)
    frame = SentFrame(list(beats), tusers[0], tb.driver.snapshot_parameters(), label=label)
    frame.record = FrameRecord(frame.beats, tusers[0])
    tb.scoreboard.expect(frame)
    source = tb.source
    record = frame.record
    async with source.lock:
        beat = 0
        waited = 0
        while beat < len(beats):
            waited += 1
            if waited > source.timeout_cycles:
                raise TimeoutError(f"{label}: frame stuck at beat {beat} of {len(beats)}"
                                   f" for {source.timeout_cycles} cycles")
            if beat == pause_after and resume is not None and not resume.is_set():
                source.tvalid.value = 0
                if paused is not None:
                    paused.set()
                await resume.wait()
                await tb.clock.edge
            source.tdata.value = beats[beat]
            source.tlast.value = int(beat == len(beats) - 1)
            source.tuser.value = tusers[beat]
            source.tvalid.value = 1
            if beat == 0 and record.first_offer_cycle is None:
                record.first_offer_cycle = tb.clock.cycle() + 1
            await tb.clock.edge
            if int(source.tready.value):
                cycle = tb.clock.cycle()
                record.beat_cycles.append(cycle)
                if beat == 0:
                    record.first_cycle = cycle
                beat += 1
        record.last_cycle = record.beat_cycles[-1]
        record.done = True
        source.idle()
    return frame


async def finish_load(tb, code, model):
    # Complete a load whose request was already written
    await tb.driver.wait_status("LOAD_MODE", 1, LOAD_TIMEOUT)
    await tb.driver.write_geometry(code.n, code.mx, code.mz)
    await tb.driver.write_entries(tb.driver.shuffled_entries(code_table_writes(code)), 16)
    await tb.driver.commit_load()
    model.load_code(code)
    tb.log.info("loaded %s: n=%d mX=%d mZ=%d", code.name, code.n, code.mx, code.mz)


def switch_model(tb, code):
    # Carry the round number over to a fresh model of the new code
    fresh = tb.new_model()
    fresh.load_code(code)
    fresh.round_number = tb.model.round_number
    tb.scoreboard.model = fresh
    tb.model = fresh
    tb.code = code
    return fresh


# Pattern searches


def pattern_with_flips(tb, rng, count, least_flips, stop=STOP_CONVERGED, tries=500):
    # Draw error sets until both lanes plan enough flips
    for _ in range(tries):
        qubits = [random_qubits(tb.code, rng, count), random_qubits(tb.code, rng, count)]
        live = live_pattern(tb.code, *qubits)
        plans = [model_plan(tb, lane, live[lane], 2047) for lane in (0, 1)]
        if all(plan.flips >= least_flips and plan.stop == stop for plan in plans):
            return live, plans
    raise AssertionError(f"no error set of {count} qubits gives {least_flips} flips per lane")


def r1_choice(code, lane, candidates, rng, big_code=None, big_candidates=None):
    # Pick q1 tied over three generators, q2 so that flip cap 1 stops with
    # stale ties left, and an isolated q3 whose generators all sit higher
    source_code = big_code or code
    source = big_candidates or candidates
    gens_source, checks_source = source_code.lane_matrices(lane)
    gens, checks = code.lane_matrices(lane)
    order = rng.permutation(source_code.n)
    for q1 in order:
        holders = np.flatnonzero(gens_source[:, q1])
        if len(holders) < 3:
            continue
        q1_checks = set(np.flatnonzero(checks_source[:, q1]))
        for q2 in rng.permutation(source_code.n)[:40]:
            if q2 == q1 or q1_checks & set(np.flatnonzero(checks_source[:, q2])):
                continue
            live = lane_syndrome(source_code, lane, [q1, q2])
            commits, stop, _ = source.walk(live, 1)
            ranked = source.ranked(live)
            top = ranked[0]
            tied = {item[2] for item in ranked if item[:2] == top[:2]}
            if stop != STOP_FLIP_CAP or commits[0][0] != holders[0] or not set(holders) <= tied:
                continue
            stale = [int(g) for g in holders[1:]]
            if max(stale) >= gens.shape[0]:
                continue
            for q3 in rng.permutation(code.n):
                q3_gens = np.flatnonzero(gens[:, q3])
                if q3 in (q1, q2) or q3_gens.min() <= max(stale):
                    continue
                isolated = lane_syndrome(code, lane, [q3])
                best = candidates.ranked(isolated)[0]
                if (best[0], best[1]) == (top[0], top[1]):
                    return int(q1), int(q2), int(q3), stale
    raise AssertionError(f"{LANES[lane]} lane: no qubits fit the stale-selector case")


# Tests


def flipped_qubits(result, lane):
    return [q for beat in result.lane_beats[lane] for q in block.unpack_correction(beat)]


def checks_of(code, lane, qubit):
    _, checks = code.lane_matrices(lane)
    return set(int(c) for c in np.flatnonzero(checks[:, qubit]))


@cocotb.test()
async def test_single_error(dut):
    tb = await open_bench(dut, "hgp8")
    rng = np.random.default_rng(150 + tb.seed)
    problems = []
    await tb.driver.set_parameters(deadline=NO_DEADLINE)

    # One error on one lane, the other lane zero, then one error on each
    qubits = [0, tb.code.n - 1] + random_qubits(tb.code, rng, 6)
    cases = [(lane, [q]) for lane in (0, 1) for q in qubits[:4]]
    cases += [(None, [q, r]) for q, r in zip(qubits[4:6], qubits[6:8])]
    for lane, errors in cases:
        if lane is None:
            live = live_pattern(tb.code, [errors[0]], [errors[1]])
            wanted = [[errors[0]], [errors[1]]]
        else:
            live = live_pattern(tb.code, errors if lane == 0 else [], errors if lane == 1 else [])
            wanted = [errors if lane == 0 else [], errors if lane == 1 else []]
        result = await decode(tb, live, f"single error {errors} on lane {lane}")
        tb.log.info("single error %s: %s", errors, describe(result))

        # The error's own qubit has gain equal to its degree, which no other subset reaches
        for index in (0, 1):
            expected_stop = STOP_CONVERGED if wanted[index] else STOP_ZERO
            if result.status[index].stop != expected_stop or flipped_qubits(result, index) != wanted[index]:
                problems.append(
                    f"{LANES[index]} lane, error {wanted[index]}: flipped {flipped_qubits(result, index)}, "
                    f"{describe(result)}"
                )
    finish(tb, problems, "single error")


@cocotb.test()
async def test_two_errors_sharing_a_check(dut):
    tb = await open_bench(dut, "hgp8")
    rng = np.random.default_rng(160 + tb.seed)
    problems = []
    await tb.driver.set_parameters(deadline=NO_DEADLINE)

    # Pairs of qubits with exactly one check in common, so that check reads zero
    for lane in (0, 1):
        pairs = []
        order = rng.permutation(tb.code.n)
        for q in order:
            for r in order:
                if q < r and len(checks_of(tb.code, lane, int(q)) & checks_of(tb.code, lane, int(r))) == 1:
                    pairs.append((int(q), int(r)))
                    break
            if len(pairs) == 4:
                break
        if len(pairs) < 4:
            problems.append(f"{LANES[lane]} lane: only {len(pairs)} pairs share one check")
        for q, r in pairs:
            live = live_pattern(tb.code, [q, r] if lane == 0 else [], [q, r] if lane == 1 else [])
            shared = checks_of(tb.code, lane, q) & checks_of(tb.code, lane, r)
            if any(live[lane][c] for c in shared):
                problems.append(f"pair {q}, {r}: shared check {shared} is not zero")
            result = await decode(tb, live, f"{LANES[lane]} errors {q} and {r}")
            flipped = flipped_qubits(result, lane)
            tb.log.info("%s lane, errors %d and %d sharing check %s: flipped %s, %s",
                        LANES[lane], q, r, sorted(shared), flipped, describe(result))

            # The flips must cancel the syndrome, whichever qubits they are
            _, checks = tb.code.lane_matrices(lane)
            residual = np.zeros(tb.code.n, dtype=np.int64)
            for qubit in [q, r] + flipped:
                residual[qubit] ^= 1
            if result.status[lane].stop != STOP_CONVERGED or np.any(checks.astype(np.int64) @ residual % 2):
                problems.append(f"{LANES[lane]} errors {q}, {r}: flipped {flipped}, {describe(result)}")
            if result.status[1 - lane].stop != STOP_ZERO:
                problems.append(f"{LANES[1 - lane]} lane with no error: {describe(result)}")
    finish(tb, problems, "two errors sharing a check")


@cocotb.test()
async def test_exact_ties(dut):
    tb = await open_bench(dut, "hgp8")
    rng = np.random.default_rng(100 + tb.seed)
    candidates = [Candidates(tb.code, lane) for lane in (0, 1)]
    await tb.driver.set_parameters(deadline=NO_DEADLINE)

    # Draw rounds until every kind of tie shows up often enough
    wanted = {"gens": 12, "masks": 6, "order": 3}
    seen = {"gens": 0, "masks": 0, "order": 0}
    rounds = 0
    for _ in range(400):
        if rounds >= 40 and all(seen[key] >= wanted[key] for key in wanted):
            break
        if rounds % 2:
            qubits = [random_qubits(tb.code, rng, int(rng.integers(1, 4))) for _ in (0, 1)]
            live = live_pattern(tb.code, *qubits)
            kind = f"X {qubits[0]} Z {qubits[1]}"
        else:
            live = [mask_tie_syndrome(tb.code, lane, candidates[lane], rng) for lane in (0, 1)]
            kind = "sparse syndrome"
        tie_steps = []
        for lane in (0, 1):
            _, ties = cross_check(tb, candidates[lane], lane, live[lane], 1024)
            tie_steps += ties
        if not any(tie.gens > 1 for tie in tie_steps):
            continue
        seen["gens"] += sum(1 for tie in tie_steps if tie.gens > 1)
        seen["masks"] += sum(1 for tie in tie_steps if tie.masks > 1)
        seen["order"] += sum(1 for tie in tie_steps if tie.order_sensitive)
        result = await decode(tb, live, f"ties {rounds} {kind}")
        rounds += 1
        if rounds % 10 == 0:
            tb.log.info("ties: %d rounds, last %s, ties seen %s", rounds, describe(result), seen)

    tb.log.info(
        "ties: %d rounds, %d selections tied across generators, %d tied on masks, %d where index"
        " and mask order disagree",
        rounds,
        seen["gens"],
        seen["masks"],
        seen["order"],
    )
    problems = [
        f"only {seen[key]} selections of kind {key}, wanted {wanted[key]}"
        for key in wanted
        if seen[key] < wanted[key]
    ]
    finish(tb, problems, "exact ties")


def limits_code():
    # Product of a (4,4)-regular code of length 8: generators of weight 8
    # with 16 adjacent checks, and 16 generators on every check
    hx, hz = codes.hypergraph_product(codes.regular_ldpc(8, 4, 4, seed=1))
    return codes.code_from_matrices("hgp8x4", hx, hz)


@cocotb.test()
async def test_code_at_limits(dut):
    tb = Testbench(dut)
    await tb.start()
    tb.attach_scoreboard()
    tb.code = limits_code()
    problems = []

    # Confirm the code sits at the limits before loading it
    for lane in (0, 1):
        table = tables.lane_tables(*tb.code.lane_matrices(lane), tb.code.n)
        reach = (
            max(len(qubits) for qubits in table.gen_qubits),
            max(len(adjacent) for adjacent in table.adjacency),
            max(len(gens) for gens in table.check_gens),
        )
        tb.log.info("%s lane: weight %d, adjacent checks %d, generators per check %d", LANES[lane], *reach)
        if reach != (tables.MAX_WEIGHT, tables.MAX_ADJ, tables.MAX_CHECK_GENS):
            raise AssertionError(f"{LANES[lane]} lane of the limits code reaches only {reach}")
    await tb.load_code(tb.code, models=[tb.model])
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    candidates = [Candidates(tb.code, lane) for lane in (0, 1)]
    rng = np.random.default_rng(150 + tb.seed)

    # Qubit errors, sparse syndromes, dense errors and whole adjacencies
    def draw(kind, lane):
        gens, checks = tb.code.lane_matrices(lane)
        if kind == "errors":
            return lane_syndrome(tb.code, lane, random_qubits(tb.code, rng, int(rng.integers(1, 7))))
        if kind == "dense":
            return lane_syndrome(tb.code, lane, random_qubits(tb.code, rng, 20))
        live = np.zeros(checks.shape[0], dtype=np.uint8)
        if kind == "sparse":
            live[rng.choice(checks.shape[0], size=int(rng.integers(2, 13)), replace=False)] = 1
        else:
            gen = int(rng.integers(gens.shape[0]))
            live[np.flatnonzero(checks[:, np.flatnonzero(gens[gen])].any(axis=1))] = 1
        return live

    sizes = []
    gains = []
    for kind in ("errors", "sparse", "dense", "adjacency"):
        for index in range(8):
            live = [draw(kind, lane) for lane in (0, 1)]
            for lane in (0, 1):
                plan, _ = cross_check(tb, candidates[lane], lane, live[lane], 1024)
                sizes += [len(commit.qubits) for commit in plan.commits]
                gains += [commit.gain for commit in plan.commits]
            await decode(tb, live, f"limits code, {kind} {index}")
        tb.log.info("limits code: %s rounds done, largest subset %d, largest gain %d", kind, max(sizes), max(gains))
    if max(gains) < tables.MAX_ADJ or max(sizes) < 4:
        problems.append(f"commits reached gain {max(gains)} and size {max(sizes)} only")
    finish(tb, problems, "code at the limits")


@cocotb.test()
async def test_zero_syndrome_latency(dut):
    tb = await open_bench(dut, "hgp8")
    rng = np.random.default_rng(200 + tb.seed)
    guard = tb.features["guard"]
    latencies = []
    problems = []

    async def zero_round(label, **parameters):
        if parameters:
            await tb.driver.set_parameters(**parameters)
        await tb.clock.wait(20)
        idle = (await tb.driver.read("STATUS") >> 6) & 1
        if not idle:
            problems.append(f"{label}: STATUS.IDLE low before the round")
        result = await decode(tb, zero_pattern(tb.code), label)
        latencies.append(result.latency)
        tb.log.info("%s: last syndrome beat to Z status beat %d cycles (%s)", label, result.latency, describe(result))
        if stops(result) != [STOP_ZERO, STOP_ZERO]:
            problems.append(f"{label}: {describe(result)}")
        if result.latency > ZERO_ANSWER_LIMIT:
            problems.append(f"{label}: answered after {result.latency} cycles, limit {ZERO_ANSWER_LIMIT}")

    # Zero frame
    for index in range(3):
        await zero_round(f"zero frame {index}")

    # Frame with bits, live syndrome zero
    live, _ = pattern_with_flips(tb, rng, 3, 2)
    await decode(tb, live, "errors before the zero rounds")
    weights = [int(np.count_nonzero(tb.model.frame[lane])) for lane in (0, 1)]
    tb.log.info("frame weights X %d Z %d", *weights)
    for index in range(3):
        await zero_round(f"zero live, frame set {index}")

    # Zero check ahead of the flip cap and the deadline
    await zero_round("zero live, flip cap 0", flip_cap=0)
    await zero_round("zero live, deadline at the guard", flip_cap=1024, deadline=guard)
    await zero_round("zero live, deadline 0", deadline=0)

    # One lane zero, the other decoding
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    x_only = [live[0], zero_pattern(tb.code)[1]]
    result = await decode(tb, x_only, "X errors, Z zero")
    if result.status[1].stop != STOP_ZERO:
        problems.append(f"Z lane with zero live syndrome: {describe(result)}")

    tb.log.info(
        "zero syndrome: %d rounds, latency %d to %d cycles, limit %d",
        len(latencies),
        min(latencies),
        max(latencies),
        ZERO_ANSWER_LIMIT,
    )
    finish(tb, problems, "zero syndrome latency")


@cocotb.test()
async def test_deadline_sweep(dut):
    tb = await open_bench(dut, "hgp12")
    rng = np.random.default_rng(300 + tb.seed)
    guard = tb.features["guard"]
    problems = []

    # Reference round without a deadline
    live, plans = pattern_with_flips(tb, rng, 6, 5)
    planned = [plan.flips for plan in plans]
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    reference = await decode(tb, live, "uncut reference")
    used = [status.cycles for status in reference.status]
    tb.log.info("reference: %s, latency %d", describe(reference), reference.latency)
    if stops(reference) != [STOP_CONVERGED, STOP_CONVERGED]:
        raise AssertionError(f"reference round not converged: {describe(reference)}")

    # Sweep D one cycle at a time, each cut round followed by a probe
    cuts = [dict(), dict()]
    last = max(used) + guard + 4
    for deadline in range(guard, last + 1):
        await tb.driver.set_parameters(deadline=deadline)
        result = await decode(tb, live, f"deadline {deadline}")
        for lane in (0, 1):
            status = result.status[lane]
            if status.stop == STOP_DEADLINE:
                cuts[lane].setdefault(status.flips, []).append(deadline)
            if status.stop == STOP_DEADLINE and deadline - guard > used[lane] + 4:
                problems.append(
                    f"D {deadline}: {LANES[lane]} cut although the uncut lane stopped after {used[lane]} cycles"
                )
        probe = await decode(tb, zero_pattern(tb.code), f"probe after deadline {deadline}")
        if stops(probe) != [STOP_ZERO, STOP_ZERO]:
            problems.append(f"probe after D {deadline}: {describe(probe)}")
        if (deadline - guard) % 25 == 0:
            tb.log.info(
                "deadline %d: %s; cuts so far X %s Z %s",
                deadline,
                describe(result),
                sorted(cuts[0]),
                sorted(cuts[1]),
            )

    # Every flip count from 0 to the plan must have been a cut point
    for lane in (0, 1):
        missing = [k for k in range(planned[lane]) if k not in cuts[lane]]
        spans = {k: f"{min(ds)}..{max(ds)}" for k, ds in sorted(cuts[lane].items())}
        tb.log.info("%s lane: %d flips planned, cut after k flips at D %s", LANES[lane], planned[lane], spans)
        if missing:
            problems.append(f"{LANES[lane]} lane never cut after {missing} flips")

    # Counters against the scoreboard
    counters = await read_counters(tb)
    stops_seen = sum(tb.scoreboard.deadline_stops)
    if counters["DEADLINE_STOPS"] != stops_seen:
        problems.append(f"DEADLINE_STOPS {counters['DEADLINE_STOPS']}, scoreboard saw {stops_seen}")
    errors_flags = await tb.driver.read("ERRORS")
    if stops_seen and not errors_flags & (1 << 4):
        problems.append(f"ERRORS 0x{errors_flags:02x} lacks the DEADLINE flag")
    finish(tb, problems, "deadline sweep")


@cocotb.test()
async def test_flip_cap(dut):
    tb = await open_bench(dut, "hgp8")
    rng = np.random.default_rng(400 + tb.seed)
    guard = tb.features["guard"]
    problems = []
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    live, plans = pattern_with_flips(tb, rng, 4, 3)

    # Caps 0, 1 and 2 stop with FLIP_CAP
    for cap in (0, 1, 2):
        await tb.driver.set_parameters(flip_cap=cap)
        result = await decode(tb, live, f"flip cap {cap}")
        tb.log.info("flip cap %d: %s", cap, describe(result))
        if stops(result) != [STOP_FLIP_CAP, STOP_FLIP_CAP]:
            problems.append(f"flip cap {cap}: {describe(result)}")

    # Cap 0 wins over an expired deadline
    await tb.driver.set_parameters(flip_cap=0, deadline=guard)
    result = await decode(tb, live, "flip cap 0, deadline at the guard")
    if stops(result) != [STOP_FLIP_CAP, STOP_FLIP_CAP]:
        problems.append(f"flip cap 0 with expired deadline: {describe(result)}")

    # Cap equal to a converging plan ends CONVERGED
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    plans = [model_plan(tb, lane, live[lane], 2047) for lane in (0, 1)]
    exact = plans[0].flips
    if plans[0].stop == STOP_CONVERGED and plans[0].weight_at(exact) == 0:
        await tb.driver.set_parameters(flip_cap=exact)
        result = await decode(tb, live, f"flip cap {exact} equal to the plan")
        tb.log.info("flip cap equal to the plan: %s", describe(result))
        if result.status[0].stop != STOP_CONVERGED:
            problems.append(f"flip cap {exact} on a plan that zeroes the syndrome: {describe(result)}")

    # Cap field is 11 bits wide
    await tb.driver.set_parameters(flip_cap=2048 + 1)
    result = await decode(tb, live, "flip cap 2049 stored as 1")
    if [status.flips for status in result.status] != [1, 1]:
        problems.append(f"flip cap 2049: {describe(result)}")
    finish(tb, problems, "flip cap")


async def r1_setup(tb):
    rng = np.random.default_rng(500 + tb.seed)
    candidates = [Candidates(tb.code, lane) for lane in (0, 1)]
    choice = [r1_choice(tb.code, lane, candidates[lane], rng) for lane in (0, 1)]
    for lane, (q1, q2, q3, stale) in enumerate(choice):
        tb.log.info("%s lane: q1 %d tied on generators %s, q2 %d, isolated q3 %d", LANES[lane], q1, stale, q2, q3)
    tied = live_pattern(tb.code, [choice[0][0], choice[0][1]], [choice[1][0], choice[1][1]])
    isolated = live_pattern(tb.code, [choice[0][2]], [choice[1][2]])
    return candidates, tied, isolated


def expect_isolated(result, problems, label):
    if stops(result) != [STOP_CONVERGED, STOP_CONVERGED]:
        problems.append(f"{label}: {describe(result)}")


@cocotb.test()
async def test_r1_after_flip_cap(dut):
    tb = await open_bench(dut, "hgp8")
    candidates, tied, isolated = await r1_setup(tb)
    problems = []
    await tb.driver.set_parameters(deadline=NO_DEADLINE)

    # Flip cap 1 on three tied generators, then the isolated error
    for repeat in range(3):
        await tb.driver.set_parameters(flip_cap=1)
        result = await decode(tb, tied, f"tied, flip cap 1, pass {repeat}")
        if stops(result) != [STOP_FLIP_CAP, STOP_FLIP_CAP]:
            problems.append(f"tied round pass {repeat}: {describe(result)}")
        await tb.driver.set_parameters(flip_cap=1024)
        result = await decode(tb, isolated, f"isolated after flip cap, pass {repeat}")
        tb.log.info("isolated after flip cap stop: %s", describe(result))
        expect_isolated(result, problems, f"isolated after flip cap, pass {repeat}")

    # Same with a zero-syndrome round between
    await tb.driver.set_parameters(flip_cap=1)
    await decode(tb, tied, "tied, flip cap 1, before a zero round")
    await tb.driver.set_parameters(flip_cap=1024)
    result = await decode(tb, zero_pattern(tb.code), "zero round")
    if stops(result) != [STOP_ZERO, STOP_ZERO]:
        problems.append(f"zero round: {describe(result)}")
    result = await decode(tb, isolated, "isolated after a zero round")
    tb.log.info("isolated after a zero round: %s", describe(result))
    expect_isolated(result, problems, "isolated after a zero round")
    finish(tb, problems, "R1 after flip cap")


@cocotb.test()
async def test_r1_after_deadline(dut):
    tb = await open_bench(dut, "hgp8")
    candidates, tied, isolated = await r1_setup(tb)
    guard = tb.features["guard"]
    problems = []
    rng = np.random.default_rng(510 + tb.seed)

    # Lengthen the tied round with more errors so cuts fall mid-round
    extra = [random_qubits(tb.code, rng, 3) for _ in (0, 1)]
    longer = [tied[lane] ^ lane_syndrome(tb.code, lane, extra[lane]) for lane in (0, 1)]
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    reference = await decode(tb, longer, "tied round, uncut")
    last = max(status.cycles for status in reference.status) + guard + 2
    tb.log.info("uncut tied round: %s", describe(reference))

    # Cut the tied round at every cycle, then decode the isolated error
    cut_counts = [set(), set()]
    for deadline in range(guard, last + 1):
        await tb.driver.set_parameters(deadline=deadline)
        result = await decode(tb, longer, f"tied round, deadline {deadline}")
        for lane in (0, 1):
            if result.status[lane].stop == STOP_DEADLINE:
                cut_counts[lane].add(result.status[lane].flips)
        await tb.driver.set_parameters(deadline=NO_DEADLINE)
        result = await decode(tb, isolated, f"isolated after deadline {deadline}")
        expect_isolated(result, problems, f"isolated after deadline {deadline}")
    tb.log.info("deadline cuts after k flips: X %s Z %s", sorted(cut_counts[0]), sorted(cut_counts[1]))
    if not all(cut_counts):
        problems.append("some lane was never cut by the deadline")
    finish(tb, problems, "R1 after deadline")


@cocotb.test()
async def test_r1_after_reload(dut):
    tb = await open_bench(dut, "hgp12")
    small = codes.named_code("hgp8")
    rng = np.random.default_rng(520 + tb.seed)
    problems = []

    # Tied qubits on the large code, isolated errors on the small one
    big_candidates = [Candidates(tb.code, lane) for lane in (0, 1)]
    small_candidates = [Candidates(small, lane) for lane in (0, 1)]
    choice = [
        r1_choice(small, lane, small_candidates[lane], rng, tb.code, big_candidates[lane]) for lane in (0, 1)
    ]
    for lane, (q1, q2, q3, stale) in enumerate(choice):
        tb.log.info("%s lane: hgp12 q1 %d tied on %s, q2 %d; hgp8 isolated q3 %d", LANES[lane], q1, stale, q2, q3)
    tied = live_pattern(tb.code, [choice[0][0], choice[0][1]], [choice[1][0], choice[1][1]])

    # Flip cap stop on the large code
    await tb.driver.set_parameters(flip_cap=1, deadline=NO_DEADLINE)
    result = await decode(tb, tied, "tied on hgp12, flip cap 1")
    if stops(result) != [STOP_FLIP_CAP, STOP_FLIP_CAP]:
        problems.append(f"tied round: {describe(result)}")

    # Reload the smaller code
    await tb.driver.command("LOAD_REQUEST")
    await finish_load(tb, small, switch_model(tb, small))
    await tb.driver.set_parameters(flip_cap=1024)

    # Isolated error on a higher generator of the small code
    isolated = live_pattern(small, [choice[0][2]], [choice[1][2]])
    result = await decode(tb, zero_pattern(small), "zero round after the reload")
    if stops(result) != [STOP_ZERO, STOP_ZERO]:
        problems.append(f"zero round after the reload: {describe(result)}")
    result = await decode(tb, isolated, "isolated after the reload")
    tb.log.info("isolated after the reload: %s", describe(result))
    expect_isolated(result, problems, "isolated after the reload")
    finish(tb, problems, "R1 after reload")


@cocotb.test()
async def test_parameters_latched_at_first_beat(dut):
    tb = await open_bench(dut, "hgp12")
    rng = np.random.default_rng(550 + tb.seed)
    problems = []
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    live, plans = pattern_with_flips(tb, rng, 6, 3)

    # Write FLIP_CAP 1 while the frame is half received
    beats = frame_beats(tb, live)
    resume = Event()
    paused = Event()
    count = expected_count(tb)
    task = cocotb.start_soon(send_paused_frame(tb, beats, 1, resume, "cap written mid-frame", paused))
    await paused.wait()
    await tb.driver.write("FLIP_CAP", 1)
    resume.set()
    await task
    await tb.scoreboard.wait_rounds(count + 1, ROUND_TIMEOUT)
    result = tb.scoreboard.results[-1]
    tb.log.info("round whose cap was written mid-frame: %s", describe(result))
    if STOP_FLIP_CAP in stops(result):
        problems.append(f"a write during reception reached the round: {describe(result)}")

    # The next frame takes the new value
    tb.driver.parameters["flip_cap"] = 1
    result = await decode(tb, live, "next round, cap 1")
    tb.log.info("next round: %s", describe(result))
    if stops(result) != [STOP_FLIP_CAP, STOP_FLIP_CAP]:
        problems.append(f"next round ignored FLIP_CAP 1: {describe(result)}")
    finish(tb, problems, "parameters latched at the first beat")


@cocotb.test()
async def test_round_during_output_stall(dut):
    tb = await open_bench(dut, "hgp16")
    rng = np.random.default_rng(600 + tb.seed)
    problems = []

    # Long stall without a deadline: rounds wait, nothing is cut
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    first, _ = pattern_with_flips(tb, rng, 20, 12)
    second, _ = pattern_with_flips(tb, rng, 20, 12)
    count = expected_count(tb)
    tb.sink.stall_for(3000)
    stall_end = tb.sink.stall_until
    await send_measured(tb, first, "stalled round A")
    frame = await send_measured(tb, second, "round B during the stall")
    tb.log.info("round B accepted at cycle %d, output stalled until %d", frame.record.first_cycle, stall_end)
    if frame.record.first_cycle >= stall_end:
        problems.append("round B was not accepted while the output was stalled")
    await tb.scoreboard.wait_rounds(count + 2, ROUND_TIMEOUT + 3000)
    for result in tb.scoreboard.results[-2:]:
        tb.log.info("%s: %s", result.frame.label, describe(result))
        if STOP_DEADLINE in stops(result):
            problems.append(f"{result.frame.label}: deadline stop without a deadline")

    # Stall longer than the deadline: commits wait for room and the round is cut
    await tb.driver.set_parameters(deadline=1000)
    heavy = [pattern_with_flips(tb, rng, 40, 22)[0] for _ in range(2)]
    shadow = copy.deepcopy(tb.model)
    planned_beats = [0, 0]
    for pattern in heavy:
        prediction = shadow.predict(measured_beats(shadow, pattern), 0, {"deadline": NO_DEADLINE})
        for lane in (0, 1):
            planned_beats[lane] += len(prediction.lanes[lane].correction_beats()) + 1
        shadow.apply(prediction)
    tb.log.info("two heavy rounds need %d X and %d Z beats, FIFO holds 32", *planned_beats)
    count = expected_count(tb)
    tb.sink.stall_for(2500)
    await send_measured(tb, heavy[0], "stalled round C, deadline 1000")
    await send_measured(tb, heavy[1], "round D during the stall, deadline 1000")
    await tb.scoreboard.wait_rounds(count + 2, ROUND_TIMEOUT + 2500)
    results = tb.scoreboard.results[-2:]
    for result in results:
        tb.log.info("%s: %s, stalled %d cycles", result.frame.label, describe(result), result.stall_cycles)
    for lane in (0, 1):
        if planned_beats[lane] > 32 and not any(result.status[lane].stop == STOP_DEADLINE for result in results):
            problems.append(f"{LANES[lane]} lane needed {planned_beats[lane]} beats under the stall and was not cut")
    if max(planned_beats) <= 32:
        problems.append(f"setup: heavy rounds need only {planned_beats} beats, the FIFO never fills")
    finish(tb, problems, "round during output stall")


@cocotb.test()
async def test_framing_error_under_stall(dut):
    tb = await open_bench(dut, "hgp12")
    rng = np.random.default_rng(700 + tb.seed)
    problems = []
    before = await read_counters(tb)
    await tb.driver.set_parameters(deadline=NO_DEADLINE)

    # Frames: a decoding round, three malformed frames, a good round
    decoding, _ = pattern_with_flips(tb, rng, 12, 10)
    good, _ = pattern_with_flips(tb, rng, 2, 1)
    beats = measured_beats(tb.model, decoding)
    readout_length = 2 * -(-tb.code.n // 64)
    frames = [
        (beats, 0, "decoding round"),
        (beats[:-1], 0, "short frame"),
        (beats + [0], 0, "long frame"),
        ([0] * readout_length, 1, "final readout frame"),
        (measured_beats(tb.model, good), 0, "good round after the errors"),
    ]

    # Send everything while the output is stalled
    count = expected_count(tb)
    tb.sink.stall_for(1500)

    async def sender():
        for frame_beats_, tuser, label in frames:
            await tb.send_round(frame_beats_, tuser=tuser, label=label)

    task = cocotb.start_soon(sender())
    await tb.scoreboard.wait_rounds(count + len(frames), ROUND_TIMEOUT + 1500)
    await task
    for result in tb.scoreboard.results[-len(frames):]:
        tb.log.info("%s: %s", result.frame.label, describe(result))
    framing = [stops(result) for result in tb.scoreboard.results[-4:-1]]
    if any(pair != [STOP_FRAMING, STOP_FRAMING] for pair in framing):
        problems.append(f"malformed frames answered {framing}")

    # Counters and flag
    after = await read_counters(tb)
    if after["FRAMING_ERRORS"] - before["FRAMING_ERRORS"] != 3:
        problems.append(f"FRAMING_ERRORS rose by {after['FRAMING_ERRORS'] - before['FRAMING_ERRORS']}, expected 3")
    if after["ROUNDS"] - before["ROUNDS"] != len(frames):
        problems.append(f"ROUNDS rose by {after['ROUNDS'] - before['ROUNDS']}, expected {len(frames)}")
    errors_flags = await tb.driver.read("ERRORS")
    if not errors_flags & (1 << 1):
        problems.append(f"ERRORS 0x{errors_flags:02x} lacks the FRAMING flag")

    # Frame unchanged by the malformed frames
    result = await decode(tb, zero_pattern(tb.code), "probe after the framing errors")
    if stops(result) != [STOP_ZERO, STOP_ZERO]:
        problems.append(f"probe: {describe(result)}")
    finish(tb, problems, "framing error under stall")


@cocotb.test()
async def test_ingest_flow_rules(dut):
    tb = await open_bench(dut, "hgp12")
    rng = np.random.default_rng(750 + tb.seed)
    problems = []
    await tb.driver.set_parameters(deadline=NO_DEADLINE)

    # tuser counts only on the first beat
    live, _ = pattern_with_flips(tb, rng, 3, 2)
    beats = frame_beats(tb, live)
    count = expected_count(tb)
    await send_paused_frame(tb, beats, None, None, "tuser on the last beat", tusers=[0] * (len(beats) - 1) + [1])
    await tb.scoreboard.wait_rounds(count + 1, ROUND_TIMEOUT)
    result = tb.scoreboard.results[-1]
    tb.log.info("tuser on a later beat: %s", describe(result))
    if STOP_FRAMING in stops(result):
        problems.append("tuser on a later beat made the frame a final readout")

    # Held frames: one overrun each, and later beats taken every cycle
    before = await read_counters(tb)
    heavy = [pattern_with_flips(tb, rng, 14, 10)[0] for _ in range(5)]
    count = expected_count(tb)
    tb.sink.stall_for(6000)
    frames = []
    for index, pattern in enumerate(heavy):
        frames.append(await send_measured(tb, pattern, f"heavy round {index} under a stall"))
    await tb.scoreboard.wait_rounds(count + len(heavy), ROUND_TIMEOUT + 6000)
    waits = [frame.record.first_cycle - frame.record.first_offer_cycle for frame in frames]
    gaps = []
    for index, frame in enumerate(frames):
        first = frame.record.first_cycle
        if frame.record.beat_cycles != list(range(first, first + len(frame.beats))):
            gaps.append(index)
    after = await read_counters(tb)
    held = sum(1 for wait in waits if wait >= 8)
    rise = after["OVERRUNS"] - before["OVERRUNS"]
    tb.log.info("first beats waited %s cycles, OVERRUNS rose by %d", waits, rise)
    if held == 0:
        problems.append("setup: no frame was held off by full buffers")
    if after["OVERRUNS"] - before["OVERRUNS"] != held:
        problems.append(f"{held} frames held by full buffers, OVERRUNS rose by {rise}")
    if gaps:
        problems.append(f"frames {gaps} had a later beat refused")

    # A frame held only by FRAME_CLEAR is no overrun
    await tb.driver.write("ERRORS", 1 << 0)
    before = after
    decoding, _ = pattern_with_flips(tb, rng, 14, 10)
    count = expected_count(tb)
    tb.sink.stall_for(1500)
    after_round(tb, count + 1, tb.model.clear_frame)
    await send_measured(tb, decoding, "decoding at the clear")
    await tb.driver.command("FRAME_CLEAR")
    held_frame = await send_measured(tb, zero_pattern(tb.code), "held by the clear")
    await tb.scoreboard.wait_rounds(count + 2, ROUND_TIMEOUT + 1500)
    after = await read_counters(tb)
    errors_flags = await tb.driver.read("ERRORS")
    wait = held_frame.record.first_cycle - held_frame.record.first_offer_cycle
    rise = after["OVERRUNS"] - before["OVERRUNS"]
    tb.log.info("frame held %d cycles by FRAME_CLEAR, OVERRUNS rose by %d", wait, rise)
    if wait < 8:
        problems.append("setup: the frame after FRAME_CLEAR was not held")
    if after["OVERRUNS"] != before["OVERRUNS"] or errors_flags & 1:
        problems.append(f"a frame held by FRAME_CLEAR counted as an overrun, ERRORS 0x{errors_flags:02x}")
    finish(tb, problems, "ingest flow rules")


@cocotb.test()
async def test_stall_identical_beats(dut):
    tb = await open_bench(dut, "hgp12")
    rng = np.random.default_rng(800 + tb.seed)
    problems = []
    await tb.driver.set_parameters(deadline=NO_DEADLINE)

    # Rounds of measured syndromes from a growing error
    data = [np.zeros(tb.code.n, dtype=np.uint8), np.zeros(tb.code.n, dtype=np.uint8)]
    patterns = []
    for _ in range(24):
        for lane in (0, 1):
            data[lane] ^= (rng.random(tb.code.n) < 0.01).astype(np.uint8)
        patterns.append(live_pattern(tb.code, np.flatnonzero(data[0]), np.flatnonzero(data[1])))

    # Record every beat by round
    runs = []

    def recorder(beat):
        runs[-1][-1].append((beat.data, beat.user, beat.last))
        if beat.last:
            runs[-1].append([])

    tb.sink.add_listener(recorder)

    async def run(label, ready_probability, gap_probability):
        runs.append([[]])
        tb.sink.set_random_stalls(ready_probability)
        tb.source.gap_probability = gap_probability
        count = expected_count(tb)
        for index, pattern in enumerate(patterns):
            await send_measured(tb, pattern, f"{label} round {index}")
        await tb.scoreboard.wait_rounds(count + len(patterns), 100000)
        runs[-1].pop()
        tb.log.info(
            "%s: %d rounds, %d beats, output stalled %d cycles so far",
            label,
            len(runs[-1]),
            sum(len(beats) for beats in runs[-1]),
            len(tb.sink.ready_low_cycles),
        )

    # Same rounds without and with stalls, from a cleared frame
    await run("no stall", 1.0, 0.0)
    for ready in (0.3, 0.6):
        await tb.driver.command("FRAME_CLEAR")
        await tb.driver.wait_status("FRAME_CLEAR_BUSY", 0)
        tb.model.clear_frame()
        await run(f"ready {ready}", ready, 0.3)
    tb.sink.set_random_stalls(1.0)

    def by_lane(beats):
        lanes = [[], []]
        for data, user, last in beats:
            if user & 3 == 1:
                data &= STATUS_RUN_MASK
            lanes[(user >> 2) & 1].append((data, user, last))
        return lanes

    reference = runs[0]
    for run_index, other in enumerate(runs[1:], start=1):
        interleaved = 0
        for index, (expected, seen) in enumerate(zip(reference, other)):
            if by_lane(expected) != by_lane(seen):
                problems.append(f"run {run_index} round {index}: beats differ from the run without stalls")
            masked = [(d & STATUS_RUN_MASK if u & 3 == 1 else d, u, l) for d, u, l in seen]
            masked_reference = [(d & STATUS_RUN_MASK if u & 3 == 1 else d, u, l) for d, u, l in expected]
            if masked != masked_reference:
                interleaved += 1
        tb.log.info(
            "run %d: %d rounds compared, lane order differs from the unstalled run in %d rounds",
            run_index,
            len(other),
            interleaved,
        )
    finish(tb, problems, "stall identical beats")


@cocotb.test()
async def test_load_request_in_flight(dut):
    tb = await open_bench(dut, "hgp12")
    rng = np.random.default_rng(900 + tb.seed)
    small = codes.named_code("hgp8")
    problems = []
    await tb.driver.set_parameters(deadline=NO_DEADLINE)

    # Put bits into the frame
    for index in range(3):
        live, _ = pattern_with_flips(tb, rng, 3, 2)
        await decode(tb, live, f"warm-up {index}")

    # One round decoding, one buffered, then the request
    long_round, _ = pattern_with_flips(tb, rng, 14, 12)
    short_round, _ = pattern_with_flips(tb, rng, 3, 2)
    count = expected_count(tb)
    await send_measured(tb, long_round, "decoding at the request")
    buffered = await send_measured(tb, short_round, "buffered at the request")
    await tb.driver.command("LOAD_REQUEST")
    request_cycle = tb.clock.cycle()
    answered_before = tb.scoreboard.rounds_checked - count
    tb.log.info("load requested at cycle %d, %d of the two rounds answered", request_cycle, answered_before)
    if answered_before:
        problems.append("setup: the decoding round ended before the request, the case was not hit")

    # A frame offered after the request waits for the new code
    fresh_model = tb.new_model()
    fresh_model.load_code(small)
    held = cocotb.start_soon(tb.send_round(measured_beats(fresh_model, zero_pattern(small)), label="held frame"))
    await tb.driver.wait_status("LOAD_MODE", 1, LOAD_TIMEOUT)
    if tb.scoreboard.rounds_checked != count + 2:
        problems.append(f"{tb.scoreboard.rounds_checked - count} of 2 rounds answered when LOAD_MODE was set")
    for result in tb.scoreboard.results[-2:]:
        tb.log.info("%s: %s", result.frame.label, describe(result))
    held_frame = tb.scoreboard.pending[0] if tb.scoreboard.pending else None
    if held_frame is not None and held_frame.record.first_cycle is not None:
        problems.append(f"frame accepted at cycle {held_frame.record.first_cycle} during the load")
    tb.log.info("buffered round was accepted at cycle %d", buffered.record.first_cycle)

    # New code, then the held frame and fresh rounds
    await finish_load(tb, small, switch_model(tb, small))
    commit_cycle = tb.clock.cycle()
    frame = await held
    await tb.scoreboard.wait_rounds(count + 3, ROUND_TIMEOUT)
    tb.log.info(
        "held frame accepted at cycle %d, commit at %d: %s",
        frame.record.first_cycle,
        commit_cycle,
        describe(tb.scoreboard.results[-1]),
    )
    if stops(tb.scoreboard.results[-1]) != [STOP_ZERO, STOP_ZERO]:
        problems.append(f"zero round on the new code: {describe(tb.scoreboard.results[-1])}")
    for index in range(10):
        live, _ = pattern_with_flips(tb, rng, 3, 1)
        await decode(tb, live, f"new code round {index}")
    finish(tb, problems, "load request in flight")


@cocotb.test()
async def test_load_request_mid_frame(dut):
    tb = await open_bench(dut, "hgp12")
    rng = np.random.default_rng(950 + tb.seed)
    small = codes.named_code("hgp8")
    problems = []
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    live, _ = pattern_with_flips(tb, rng, 3, 2)
    await decode(tb, live, "warm-up")

    # Half a frame, then the request
    live, _ = pattern_with_flips(tb, rng, 4, 3)
    beats = frame_beats(tb, live)
    resume = Event()
    paused = Event()
    count = expected_count(tb)
    task = cocotb.start_soon(send_paused_frame(tb, beats, len(beats) // 2, resume, "half received", paused))
    await paused.wait()
    await tb.driver.command("LOAD_REQUEST")
    await tb.clock.wait(300)
    status = await tb.driver.status()
    tb.log.info("status with half a frame received: %s", {k: v for k, v in status.items() if v})
    if not status["LOAD_PENDING"] or status["CLEAR_BUSY"] or status["LOAD_MODE"] or status["IDLE"]:
        problems.append(f"with half a frame received: {status}")

    # Rest of the frame, answered with the old code
    resume.set()
    await task
    await tb.scoreboard.wait_rounds(count + 1, ROUND_TIMEOUT)
    tb.log.info("half-received frame: %s", describe(tb.scoreboard.results[-1]))
    await finish_load(tb, small, switch_model(tb, small))
    result = await decode(tb, zero_pattern(small), "zero round on the new code")
    if stops(result) != [STOP_ZERO, STOP_ZERO]:
        problems.append(f"zero round on the new code: {describe(result)}")
    live, _ = pattern_with_flips(tb, rng, 3, 1)
    await decode(tb, live, "round on the new code")
    finish(tb, problems, "load request mid frame")


@cocotb.test()
async def test_frame_clear_in_flight(dut):
    tb = await open_bench(dut, "hgp8")
    rng = np.random.default_rng(1000 + tb.seed)
    problems = []
    await tb.driver.set_parameters(deadline=NO_DEADLINE)

    # Put bits into the frame
    for index in range(4):
        live, _ = pattern_with_flips(tb, rng, 3, 2)
        await decode(tb, live, f"warm-up {index}")

    # Two rounds in flight, then FRAME_CLEAR and one more frame
    first, _ = pattern_with_flips(tb, rng, 10, 5)
    second, _ = pattern_with_flips(tb, rng, 3, 2)
    count = expected_count(tb)
    frame_bits = []

    def clear_model():
        frame_bits.append([int(np.count_nonzero(tb.model.frame[lane])) for lane in (0, 1)])
        tb.model.clear_frame()

    after_round(tb, count + 2, clear_model)
    await send_measured(tb, first, "decoding at the clear")
    await send_measured(tb, second, "buffered at the clear")
    await tb.driver.command("FRAME_CLEAR")
    busy = (await tb.driver.status())["FRAME_CLEAR_BUSY"]
    busy_cycle = tb.clock.cycle()
    await send_measured(tb, zero_pattern(tb.code), "after the clear")
    await tb.scoreboard.wait_rounds(count + 3, ROUND_TIMEOUT)
    for result in tb.scoreboard.results[-3:]:
        tb.log.info("%s: %s", result.frame.label, describe(result))
    tb.log.info("frame weights at the clear X %s Z %s", *(frame_bits[0] if frame_bits else ("?", "?")))

    # Ordering checks
    if not busy and tb.scoreboard.results[-3].status_cycles[1] > busy_cycle:
        problems.append("FRAME_CLEAR_BUSY low while rounds were in flight")
    if not frame_bits or not any(frame_bits[0]):
        problems.append("frame was empty at the clear, the case was not hit")
    if stops(tb.scoreboard.results[-1]) != [STOP_ZERO, STOP_ZERO]:
        problems.append(f"round after the clear: {describe(tb.scoreboard.results[-1])}")
    status = await tb.driver.status()
    if status["FRAME_CLEAR_BUSY"]:
        problems.append("FRAME_CLEAR_BUSY still set after the clear")

    # Clear with nothing in flight, then decoding continues
    await tb.driver.command("FRAME_CLEAR")
    await tb.driver.wait_status("FRAME_CLEAR_BUSY", 0)
    tb.model.clear_frame()
    for index in range(3):
        live, _ = pattern_with_flips(tb, rng, 3, 2)
        await decode(tb, live, f"after an idle clear {index}")

    # Clear while a frame is half received: that round still sees the old frame
    live, _ = pattern_with_flips(tb, rng, 4, 3)
    beats = frame_beats(tb, live)
    resume = Event()
    paused = Event()
    count = expected_count(tb)
    frame_bits.clear()
    after_round(tb, count + 1, clear_model)
    task = cocotb.start_soon(send_paused_frame(tb, beats, len(beats) // 2, resume, "half received at the clear", paused))
    await paused.wait()
    await tb.driver.command("FRAME_CLEAR")
    await tb.clock.wait(300)
    status = await tb.driver.status()
    if not status["FRAME_CLEAR_BUSY"] or status["IDLE"]:
        problems.append(f"FRAME_CLEAR with half a frame received: {status}")
    resume.set()
    await task
    await send_measured(tb, zero_pattern(tb.code), "after the clear of a half-received frame")
    await tb.scoreboard.wait_rounds(count + 2, ROUND_TIMEOUT)
    for result in tb.scoreboard.results[-2:]:
        tb.log.info("%s: %s", result.frame.label, describe(result))
    if not frame_bits or not any(frame_bits[0]):
        problems.append("frame was empty at the second clear, the case was not hit")
    if stops(tb.scoreboard.results[-1]) != [STOP_ZERO, STOP_ZERO]:
        problems.append(f"round after the clear of a half-received frame: {describe(tb.scoreboard.results[-1])}")
    await tb.driver.wait_status("FRAME_CLEAR_BUSY", 0)
    finish(tb, problems, "frame clear in flight")


@cocotb.test()
async def test_no_code_rounds(dut):
    tb = Testbench(dut)
    await tb.start()
    tb.attach_scoreboard()
    problems = []

    # Frames of any length are answered NO_CODE
    lengths = [(1, 0), (3, 0), (2, 1), (5, 0)]
    count = 0
    for length, tuser in lengths:
        await tb.send_round([0x5A5A << count] * length, tuser=tuser, label=f"no code, {length} beats")
        count += 1
        await tb.scoreboard.wait_rounds(count, ROUND_TIMEOUT)
        tb.log.info("%s: %s", tb.scoreboard.results[-1].frame.label, describe(tb.scoreboard.results[-1]))
        if stops(tb.scoreboard.results[-1]) != [STOP_NO_CODE, STOP_NO_CODE]:
            problems.append(f"{length}-beat frame: {describe(tb.scoreboard.results[-1])}")
    counters = await read_counters(tb)
    if counters["NO_CODE_ROUNDS"] != 4 or counters["ROUNDS"] != 4 or counters["FRAMING_ERRORS"]:
        problems.append(f"counters after the no-code rounds: {counters}")
    errors_flags = await tb.driver.read("ERRORS")
    if not errors_flags & (1 << 5):
        problems.append(f"ERRORS 0x{errors_flags:02x} lacks the NO_CODE flag")
    if (await tb.driver.status())["CODE_VALID"]:
        problems.append("CODE_VALID set after reset")

    # A code makes rounds decode, round numbers carry on
    tb.code = codes.named_code("hgp8")
    await tb.load_code(tb.code, models=[tb.model])
    live = live_pattern(tb.code, [3], [7])
    result = await decode(tb, live, "first decoded round")
    if result.status[0].round_number != 4:
        problems.append(f"first decoded round numbered {result.status[0].round_number}, expected 4")

    # Reset drops the code
    await tb.reset()
    tb.model.reset()
    count = tb.scoreboard.rounds_checked
    await send_measured(tb, live, "after reset")
    await tb.scoreboard.wait_rounds(count + 1, ROUND_TIMEOUT)
    result = tb.scoreboard.results[-1]
    tb.log.info("after reset: %s", describe(result))
    if stops(result) != [STOP_NO_CODE, STOP_NO_CODE] or result.status[0].round_number != 0:
        problems.append(f"round after reset: {describe(result)}")
    counters = await read_counters(tb)
    if counters["ROUNDS"] != 1 or counters["NO_CODE_ROUNDS"] != 1:
        problems.append(f"counters after reset and one round: {counters}")
    finish(tb, problems, "no-code rounds")


@cocotb.test()
async def test_hash_set_burst(dut):
    tb = Testbench(dut)
    await tb.start()
    tb.require_build(max_qubits=2048, max_gens=1024)
    pulses = LanePulses(tb)
    tb.attach_scoreboard()
    name = "hgp32"
    tb.code = codes.named_code(name)
    await tb.load_code(tb.code, models=[tb.model])
    rng = np.random.default_rng(1100 + tb.seed)
    problems = []
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    pulses.start()

    # Dense errors touch far more generators than the set holds. The sparsest
    # rate may land on either side of it, and the overflow rule follows the count.
    rounds = []
    for rate in (0.01, 0.02, 0.05, 0.1):
        for _ in range(20):
            qubits = [np.flatnonzero(rng.random(tb.code.n) < rate) for _ in (0, 1)]
            live = live_pattern(tb.code, *qubits)
            touched = []
            for lane in (0, 1):
                table = tb.model.tables[lane]
                touched.append(len({g for c in np.flatnonzero(live[lane]) for g in table.check_gens[c]}))
            if rate < 0.02 or min(touched) >= BURST_MIN_GENERATORS:
                break
        else:
            problems.append(f"no draw at {rate:.0%} errors touched {BURST_MIN_GENERATORS} generators on both lanes")
        result = await decode(tb, live, f"{name} at {rate:.0%} errors", timeout=200000)
        tb.log.info(
            "%s at %.0f%%: %d and %d generators touched, %s",
            name,
            100 * rate,
            touched[0],
            touched[1],
            describe(result),
        )
        rounds.append((result, touched))
    pulses.stop()

    # One overflow pulse in the first epoch of every lane past the set size
    for (result, touched), (first, last) in zip(rounds, round_windows([item[0] for item in rounds])):
        for lane in (0, 1):
            epochs, early = pulses.round_epochs(lane, first, last)
            label = f"{result.frame.label}, {LANE_NAMES[lane]} lane"
            if not epochs:
                problems.append(f"{label}: no epoch_start pulse seen")
                continue
            seen = len(epochs[0]["overflows"])
            later = sum(len(epoch["overflows"]) for epoch in epochs[1:])
            tb.log.info(
                "%s: %d generators, %d epochs, %d overflow pulses in the first epoch, %d in later epochs",
                label, touched[lane], len(epochs), seen, later,
            )
            if early:
                problems.append(f"{label}: overflow pulse before the first epoch_start")
            if seen > 1:
                problems.append(f"{label}: {seen} overflow pulses in the first epoch")
            elif touched[lane] > HASH_SET_ENTRIES and not seen:
                problems.append(f"{label}: first epoch touched {touched[lane]} generators but the set did not fill")
    problems += pulses.problems
    log_collector_figures(tb.log, "hash set burst", collector_figures(pulses, [item[0] for item in rounds]))
    finish(tb, problems, "hash set burst")
