# Two-layer window tests

import random
from fractions import Fraction

import cocotb
import numpy as np

from bfm import RESP_SLVERR
from env import Testbench
from lane_probes import LANE_NAMES, LanePulses, round_windows
from model import window
from scoreboard import STOP_CONVERGED, STOP_DEADLINE, STOP_FLIP_CAP, STOP_FRAMING, STOP_NO_CODE, STOP_ZERO, stop_name
from test_border import GUARD, CutLog, check_cut_offsets
from test_corners import (
    LANES,
    NO_DEADLINE,
    ROUND_TIMEOUT,
    ZERO_ANSWER_LIMIT,
    Candidates,
    Tie,
    decode,
    describe,
    expected_count,
    finish,
    flipped_qubits,
    lane_syndrome,
    live_pattern,
    measured_beats,
    model_plan,
    open_bench,
    random_qubits,
    stops,
    zero_pattern,
)
from test_readout import open_code
from test_sweep_fallback import (
    FLIP_CAP,
    PROBES_PER_CYCLE,
    SHUFFLED_WALKS,
    commit_walk,
    filling_commits,
    first_full_probe,
    tight_code,
    tight_live,
)

TEST_BUILDS = {
    "test_first_round_after_clear": "test",
    "test_data_error_in_two_rounds": "test",
    "test_measurement_error_alone": "test",
    "test_error_between_measurements": "test",
    "test_window_exact_ties": "test",
    "test_window_hash_set_burst": "test",
    "test_window_deadline_cut_points": "test",
    "test_window_stops_then_next_rounds": "test",
    "test_window_framing_and_no_code": "test",
    "test_window_after_readout": "bp",
}

CUT_SPAN = 2
CUT_COMMITS = 3


# Window enumeration


class WindowCandidates(Candidates):
    # Score every subset of every generator with the window scores of two layers

    @staticmethod
    def scores(older, newer):
        older = np.asarray(older, dtype=np.int64) & 1
        newer = np.asarray(newer, dtype=np.int64) & 1
        return older * newer - (1 - older) * (1 - newer)

    def ranked_window(self, older, newer):
        score = self.scores(older, newer)
        found = []
        for gen, masks, sizes, toggled in self.entries:
            gains = toggled.astype(np.int64) @ score
            for row in np.flatnonzero(gains > 0):
                found.append((int(gains[row]), int(sizes[row]), gen, int(masks[row]), int(row)))
        found.sort(key=lambda item: (-Fraction(item[0], item[1]), -item[0], item[1], item[2], item[3]))
        return found

    def walk_window(self, older, newer, flip_cap):
        older = np.array(older, dtype=np.uint8) & 1
        newer = np.array(newer, dtype=np.uint8) & 1
        commits = []
        ties = []
        if not (older & newer).any():
            return commits, STOP_ZERO, ties
        if flip_cap == 0:
            return commits, STOP_FLIP_CAP, ties
        while True:
            ranked = self.ranked_window(older, newer)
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

            # Toggle both layers
            older ^= self.entries[gen][3][row]
            newer ^= self.entries[gen][3][row]
            commits.append((gen, mask))
            if not (older & newer).any():
                return commits, STOP_CONVERGED, ties
            if len(commits) == flip_cap:
                return commits, STOP_FLIP_CAP, ties


def window_plan(tb, lane, older, newer, flip_cap=FLIP_CAP):
    layers = np.stack([np.asarray(older, dtype=np.uint8), np.asarray(newer, dtype=np.uint8)])
    return window.window_plan(tb.model.tables[lane], layers, flip_cap)


def cross_check_window(tb, candidates, lane, older, newer, flip_cap=FLIP_CAP):
    # Compare the model's window plan with the enumeration before trusting it
    commits, stop, ties = candidates.walk_window(older, newer, flip_cap)
    plan = window_plan(tb, lane, older, newer, flip_cap)
    planned = [(commit.gen, commit.mask) for commit in plan.commits]
    if planned != commits or plan.stop != stop:
        raise AssertionError(
            f"{LANES[lane]} lane: window model plans {planned} {stop_name(plan.stop)},"
            f" enumeration gives {commits} {stop_name(stop)}"
        )
    return plan, ties


def plan_qubits(plan):
    return [q for commit in plan.commits for q in commit.qubits]


def walk_qubits(code, lane, commits):
    gens = code.lane_matrices(lane)[0]
    qubits = []
    for gen, mask in commits:
        support = np.flatnonzero(gens[gen])
        qubits += [int(support[slot]) for slot in range(len(support)) if mask >> slot & 1]
    return qubits


def expect_repeat(tb, candidates, result, newer, problems, label):
    # A round that measures the same syndrome again holds the newer layer
    # that the last decode left in both of its layers. Compare its flips and
    # stop with the enumeration and return the newer layer that it leaves.
    left = []
    for lane in (0, 1):
        commits, stop, _ = candidates[lane].walk_window(newer[lane], newer[lane], FLIP_CAP)
        wanted = walk_qubits(tb.code, lane, commits)
        flipped = flipped_qubits(result, lane)
        status = result.status[lane]
        if flipped != wanted or status.stop != stop:
            problems.append(f"{label}: {LANES[lane]} flipped {flipped} with {stop_name(status.stop)},"
                            f" enumeration {wanted} with {stop_name(stop)}")
        left.append(newer[lane] ^ lane_syndrome(tb.code, lane, flipped))
    return left


# Bench and rounds


def require_window(tb):
    if not tb.features["window"]:
        raise AssertionError(f"this test needs a build with the window (FEATURES bit 2), FEATURES report {tb.features}")


async def check_window_register(tb, pending, effective, label, problems):
    fields = await tb.driver.read_window()
    if fields != {"pending": pending, "effective": effective}:
        problems.append(f"{label}: WINDOW reads pending {fields['pending']} effective {fields['effective']},"
                        f" expected {pending} and {effective}")


async def frame_clear(tb):
    await tb.driver.command("FRAME_CLEAR")
    await tb.driver.wait_status("FRAME_CLEAR_BUSY", 0)
    tb.model.clear_frame()


async def set_window(tb, value):
    # Write W and clear the frame, which makes it the effective value
    await tb.write_window(value)
    await frame_clear(tb)
    problems = []
    await check_window_register(tb, value, value, f"W {value} after FRAME_CLEAR", problems)
    if problems:
        raise AssertionError(problems[0])
    tb.log.info("W %d in force", value)


async def open_window(dut, code_name="hgp8"):
    tb = await open_bench(dut, code_name)
    require_window(tb)
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    await set_window(tb, 2)
    return tb


async def measure(tb, pattern, label, tuser=0):
    # Send measured syndromes as they come from the checks, with no frame offset
    if tb.scoreboard.pending:
        raise AssertionError(f"{label}: {len(tb.scoreboard.pending)} rounds still in flight")
    count = expected_count(tb) + 1
    await tb.send_round(measured_beats(tb.model, pattern), tuser=tuser, label=label)
    await tb.scoreboard.wait_rounds(count, ROUND_TIMEOUT)
    return tb.scoreboard.results[-1]


async def send_beats(tb, beats, label, tuser=0):
    count = expected_count(tb) + 1
    await tb.send_round(beats, tuser=tuser, label=label)
    await tb.scoreboard.wait_rounds(count, ROUND_TIMEOUT)
    return tb.scoreboard.results[-1]


async def window_decode(tb, older, newer, label):
    # A zero round, then a round whose newer layer is the wanted older one,
    # which nothing can commit, then the round under test
    settle = await decode(tb, zero_pattern(tb.code), f"{label}: settle")
    first = await decode(tb, older, f"{label}: older layer")
    result = await decode(tb, newer, label)
    problems = []
    for name, earlier in (("settle", settle), ("older layer", first)):
        if stops(earlier) != [STOP_ZERO, STOP_ZERO] or any(earlier.lane_beats):
            problems.append(f"{label}: {name} round {describe(earlier)}")
    return result, problems


def expect_quiet(result, problems, label):
    # No check with score +1: ZERO and nothing sent on either lane
    if stops(result) != [STOP_ZERO, STOP_ZERO] or any(result.lane_beats):
        problems.append(f"{label}: {describe(result)}, {[len(beats) for beats in result.lane_beats]} beats,"
                        " expected ZERO and no correction")


def expect_flips(result, wanted, problems, label, stop=STOP_CONVERGED):
    for lane in (0, 1):
        flipped = flipped_qubits(result, lane)
        lane_stop = result.status[lane].stop
        lane_wanted_stop = stop if wanted[lane] else STOP_ZERO
        if sorted(flipped) != sorted(wanted[lane]) or lane_stop != lane_wanted_stop:
            problems.append(f"{label}: {LANES[lane]} flipped {flipped} with {stop_name(lane_stop)},"
                            f" expected {sorted(wanted[lane])} with {stop_name(lane_wanted_stop)}")


def single_flip_qubits(tb, rng, count=1, avoid=((), ())):
    # Draw a set of qubits per lane whose own syndrome decodes to exactly them
    chosen = []
    for lane in (0, 1):
        for _ in range(500):
            qubits = random_qubits(tb.code, rng, count)
            if set(qubits) & set(avoid[lane]):
                continue
            live = lane_syndrome(tb.code, lane, qubits)
            plan = model_plan(tb, lane, live, FLIP_CAP)
            if sorted(plan_qubits(plan)) == qubits and plan.stop == STOP_CONVERGED:
                chosen.append(qubits)
                break
        else:
            raise AssertionError(f"{LANES[lane]} lane: no {count} qubits decode to themselves")
    return chosen


# First round after a clear


@cocotb.test()
async def test_first_round_after_clear(dut):
    tb = await open_bench(dut, "hgp8")
    require_window(tb)
    rng = np.random.default_rng(9100 + tb.seed)
    problems = []
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    errors = single_flip_qubits(tb, rng, 2)
    live = live_pattern(tb.code, *errors)

    # Refused values and a write without byte 0 keep the register
    await check_window_register(tb, 1, 1, "after the load", problems)
    for value in (0, 3, 0xFFFFFFFC):
        await tb.write_window(value, expect_response=RESP_SLVERR)
    await tb.write_window(2, strobe=0xE)
    await check_window_register(tb, 1, 1, "after refused writes", problems)

    # Pending W = 2 is not in force before a clear
    await tb.write_window(2)
    await check_window_register(tb, 2, 1, "W 2 written", problems)
    result = await measure(tb, live, "W 2 pending")
    tb.log.info("W 2 pending, first round: %s", describe(result))
    expect_flips(result, errors, problems, "W 2 pending")

    # Every kind of clear puts the window in force with no older layer
    async def reload():
        await tb.load_code(tb.code, models=[tb.model], brisk=True)

    for name, clear in (("FRAME_CLEAR", lambda: frame_clear(tb)), ("code load", reload)):
        for repeat in range(2):
            await clear()
            await check_window_register(tb, 2, 2, f"after {name}", problems)
            label = f"first round after {name}, pass {repeat}"
            result = await measure(tb, live, label)
            tb.log.info("%s: %s, answered after %d cycles", label, describe(result), result.latency)
            expect_quiet(result, problems, label)
            if result.latency is None or result.latency > ZERO_ANSWER_LIMIT:
                problems.append(f"{label}: answered after {result.latency} cycles, limit {ZERO_ANSWER_LIMIT}")

            # The same syndrome once more holds both layers, so the errors go
            label = f"second round after {name}, pass {repeat}"
            result = await measure(tb, live, label)
            tb.log.info("%s: %s", label, describe(result))
            expect_flips(result, errors, problems, label)

    # Back to single shot, which commits in the first round
    await set_window(tb, 1)
    result = await measure(tb, live, "first round at W 1")
    tb.log.info("first round after the clear at W 1: %s", describe(result))
    expect_flips(result, errors, problems, "first round at W 1")
    finish(tb, problems, "first round after a clear")


# Data and measurement errors


@cocotb.test()
async def test_data_error_in_two_rounds(dut):
    tb = await open_window(dut, "hgp8")
    rng = np.random.default_rng(9200 + tb.seed)
    problems = []
    first = single_flip_qubits(tb, rng, 1)
    second = single_flip_qubits(tb, rng, 2, avoid=first)
    both = [sorted(first[lane] + second[lane]) for lane in (0, 1)]
    tb.log.info("errors: X %s then %s, Z %s then %s", first[0], second[0], first[1], second[1])

    # Each wave of errors is seen once, committed in its second round and then quiet
    nothing = [[], []]
    steps = [
        ("no error", nothing, nothing),
        ("first errors seen once", first, nothing),
        ("first errors seen twice", first, first),
        ("first errors, corrected", first, nothing),
        ("second errors seen once", both, nothing),
        ("second errors seen twice", both, second),
        ("all errors, corrected", both, nothing),
    ]
    for label, present, wanted in steps:
        result = await measure(tb, live_pattern(tb.code, *present), label)
        tb.log.info("%s: %s", label, describe(result))
        if any(wanted):
            expect_flips(result, wanted, problems, label)
        else:
            expect_quiet(result, problems, label)
    finish(tb, problems, "data error in two rounds")


@cocotb.test()
async def test_measurement_error_alone(dut):
    tb = await open_window(dut, "hgp8")
    rng = np.random.default_rng(9300 + tb.seed)
    problems = []
    candidates = [WindowCandidates(tb.code, lane) for lane in (0, 1)]
    fake = single_flip_qubits(tb, rng, 1)
    looks_like = live_pattern(tb.code, *fake)

    # A data error that the window alone flips beside the measurement errors
    for _ in range(100):
        data = single_flip_qubits(tb, rng, 1, avoid=fake)
        with_data = live_pattern(tb.code, *data)
        mixed = [with_data[lane] ^ looks_like[lane] for lane in (0, 1)]
        plans = [cross_check_window(tb, candidates[lane], lane, with_data[lane], mixed[lane])[0] for lane in (0, 1)]
        if all(plan_qubits(plans[lane]) == data[lane] for lane in (0, 1)):
            break
    else:
        raise AssertionError("no data error is flipped alone beside the measurement errors")

    # Measurement errors that look like a data error, which single shot
    # would flip from one round
    for lane in (0, 1):
        commits, _, _ = candidates[lane].walk(looks_like[lane], FLIP_CAP)
        if not commits:
            raise AssertionError(f"{LANES[lane]} lane: single shot flips nothing on the syndrome of {fake[lane]}")
    single = [sorted(int(c) for c in rng.choice(len(looks_like[lane]), size=1)) for lane in (0, 1)]
    one_check = [np.zeros(len(looks_like[lane]), dtype=np.uint8) for lane in (0, 1)]
    for lane in (0, 1):
        one_check[lane][single[lane]] = 1
    zero = zero_pattern(tb.code)

    # Alone, in one round, they commit nothing in that round or the next
    rounds = [
        ("clean", zero),
        ("clean again", zero),
        (f"measurement errors like qubits {fake}", looks_like),
        ("clean after them", zero),
        (f"one check wrong {single}", one_check),
        ("clean after the wrong check", zero),
    ]
    for label, pattern in rounds:
        result = await measure(tb, pattern, label)
        tb.log.info("%s: %s", label, describe(result))
        expect_quiet(result, problems, label)

    # Beside a data error, only the data error is committed
    result = await measure(tb, with_data, f"data errors {data} seen once")
    expect_quiet(result, problems, "data errors seen once")
    result = await measure(tb, mixed, "data errors with the measurement errors")
    tb.log.info("data errors with the measurement errors: %s", describe(result))
    expect_flips(result, data, problems, "data errors with the measurement errors")
    result = await measure(tb, with_data, "data errors, measurement errors gone")
    tb.log.info("data errors, measurement errors gone: %s", describe(result))
    expect_quiet(result, problems, "data errors, measurement errors gone")
    finish(tb, problems, "measurement error alone")


@cocotb.test()
async def test_error_between_measurements(dut):
    tb = await open_window(dut, "hgp8")
    rng = np.random.default_rng(9400 + tb.seed)
    candidates = [WindowCandidates(tb.code, lane) for lane in (0, 1)]
    problems = []

    # A data error whose checks show partly in one round and fully in the
    # next: all but one check first, then a single check first
    for case, keep in (("all but one check first", -1), ("one check first", 1)):
        chosen = []
        for lane in (0, 1):
            for _ in range(500):
                qubit = int(rng.integers(tb.code.n))
                full = lane_syndrome(tb.code, lane, [qubit])
                checks = [int(c) for c in rng.permutation(np.flatnonzero(full))]
                if len(checks) < 2:
                    continue
                part = np.zeros_like(full)
                part[checks[:keep]] = 1
                plan, _ = cross_check_window(tb, candidates[lane], lane, part, full)
                if plan_qubits(plan) == [qubit] and plan.stop == STOP_CONVERGED:
                    chosen.append((qubit, part, full))
                    break
            else:
                raise AssertionError(f"{case}: no {LANES[lane]} qubit whose split syndrome decodes to itself")
        qubits = [[item[0]] for item in chosen]
        part = [item[1] for item in chosen]
        full = [item[2] for item in chosen]
        tb.log.info("%s: X qubit %s shows %d of %d checks first, Z qubit %s %d of %d", case, qubits[0],
                    int(part[0].sum()), int(full[0].sum()), qubits[1], int(part[1].sum()), int(full[1].sum()))

        # The commit comes in the round that shows every check, not before
        result = await measure(tb, zero_pattern(tb.code), f"{case}: clean")
        expect_quiet(result, problems, f"{case}: clean")
        result = await measure(tb, part, f"{case}: part of the checks")
        tb.log.info("%s, part of the checks: %s", case, describe(result))
        expect_quiet(result, problems, f"{case}: part of the checks")
        result = await measure(tb, full, f"{case}: every check")
        tb.log.info("%s, every check: %s", case, describe(result))
        expect_flips(result, qubits, problems, f"{case}: every check")
        result = await measure(tb, full, f"{case}: every check again")
        expect_quiet(result, problems, f"{case}: every check again")
        await frame_clear(tb)
    finish(tb, problems, "error between measurements")


# Ties, hash set and deadline


@cocotb.test()
async def test_window_exact_ties(dut):
    tb = await open_window(dut, "hgp8")
    rng = np.random.default_rng(9500 + tb.seed)
    candidates = [WindowCandidates(tb.code, lane) for lane in (0, 1)]

    def draw(lane, sparse):
        # Data errors in both layers and wrong checks in each, or a sparse
        # syndrome in both layers with a few checks in one layer only
        checks = tb.code.lane_matrices(lane)[1].shape[0]
        if sparse:
            common = np.zeros(checks, dtype=np.uint8)
            common[rng.choice(checks, size=int(rng.integers(2, 9)), replace=False)] = 1
        else:
            common = lane_syndrome(tb.code, lane, random_qubits(tb.code, rng, int(rng.integers(1, 4))))
        layers = []
        for _ in range(2):
            layer = common.copy()
            layer[rng.choice(checks, size=int(rng.integers(0, 4 - sparse)), replace=False)] ^= 1
            layers.append(layer)
        if not sparse and rng.random() < 0.3:
            layers[1] ^= lane_syndrome(tb.code, lane, random_qubits(tb.code, rng, 1))
        return layers

    # Draw rounds until ties of every kind show up often enough. Past the
    # first rounds, only a round with a kind still short is sent.
    wanted = {"gens": 12, "masks": 3, "order": 3}
    seen = {"gens": 0, "masks": 0, "order": 0}
    least_rounds = 30
    rounds = 0
    for draws in range(3000):
        if rounds >= least_rounds and all(seen[key] >= wanted[key] for key in wanted):
            break
        layers = [draw(lane, draws % 2) for lane in (0, 1)]
        tie_steps = []
        for lane in (0, 1):
            _, ties = cross_check_window(tb, candidates[lane], lane, *layers[lane])
            tie_steps += ties
        found = {
            "gens": sum(1 for tie in tie_steps if tie.gens > 1),
            "masks": sum(1 for tie in tie_steps if tie.masks > 1),
            "order": sum(1 for tie in tie_steps if tie.order_sensitive),
        }
        if not found["gens"]:
            continue
        if rounds >= least_rounds and not any(found[key] and seen[key] < wanted[key] for key in wanted):
            continue
        for key in seen:
            seen[key] += found[key]
        older = [layers[lane][0] for lane in (0, 1)]
        newer = [layers[lane][1] for lane in (0, 1)]
        result, problems = await window_decode(tb, older, newer, f"ties {rounds}")
        if problems:
            finish(tb, problems, "window exact ties")
        rounds += 1
        if rounds % 10 == 0:
            tb.log.info("ties: %d rounds of %d draws, last %s, ties seen %s", rounds, draws + 1, describe(result),
                        seen)

    tb.log.info("ties: %d rounds, %d selections tied across generators, %d tied on masks, %d where index and mask"
                " order disagree", rounds, seen["gens"], seen["masks"], seen["order"])
    problems = [f"only {seen[key]} selections of kind {key}, wanted {wanted[key]}" for key in wanted
                if seen[key] < wanted[key]]
    finish(tb, problems, "window exact ties")


def robust_fill(walk, shuffler):
    # True when the walk fills the set whatever the order of the probes
    # within a cycle, False when it never does, None when it depends
    outcomes = set()
    for _ in range(SHUFFLED_WALKS):
        groups = [walk[start:start + PROBES_PER_CYCLE] for start in range(0, len(walk), PROBES_PER_CYCLE)]
        for group in groups:
            shuffler.shuffle(group)
        outcomes.add(first_full_probe([gen for group in groups for gen in group]) is not None)
    return outcomes.pop() if len(outcomes) == 1 else None


@cocotb.test()
async def test_window_hash_set_burst(dut):
    tb = Testbench(dut)
    await tb.start()
    tb.require_build(max_qubits=512, max_gens=256)
    require_window(tb)
    tb.attach_scoreboard()
    code, qubits = tight_code()
    tb.code = code
    tb.log.info("loading %s: n=%d mX=%d mZ=%d", code.name, code.n, code.mx, code.mz)
    await tb.load_code(code, models=[tb.model], brisk=True)
    await tb.driver.set_parameters(deadline=NO_DEADLINE, flip_cap=FLIP_CAP)
    await set_window(tb, 2)
    problems = []

    # Both layers hold the crowded syndrome, so the window plan is the
    # single-shot one, whose commits fill the set on their rescore
    lane_table = tb.model.tables[0]
    live_x, plan = tight_live(lane_table, qubits)
    crowded = filling_commits(lane_table, plan)
    layers = np.stack([live_x, live_x])
    windowed = window.window_plan(lane_table, layers, FLIP_CAP)
    if [(c.gen, c.mask) for c in windowed.commits] != [(c.gen, c.mask) for c in plan.commits]:
        raise AssertionError("the window plan on two equal layers differs from the single-shot plan")
    if not crowded or plan.stop != STOP_CONVERGED:
        raise AssertionError(f"setup: crowded commits {crowded}, plan stop {stop_name(plan.stop)}")

    # The first epoch walks the checks with score +1
    shuffler = random.Random(tb.seed)
    first_fill = robust_fill(commit_walk(lane_table, np.flatnonzero(live_x)), shuffler)
    for index in crowded:
        if not robust_fill(commit_walk(lane_table, plan.commits[index].checks), shuffler):
            raise AssertionError(f"commit {index}: the set does not fill for every order of the probes")
    tb.log.info("%d commits, crowded %s, first epoch fills the set: %s", len(plan.commits), crowded, first_fill)

    # Rounds on the X lane, Z zero
    pulses = LanePulses(tb)
    zero_z = np.zeros(code.mx, dtype=np.uint8)
    await decode(tb, zero_pattern(code), "settle")
    first = await decode(tb, [live_x, zero_z], "crowded syndrome seen once")
    expect_quiet(first, problems, "crowded syndrome seen once")
    pulses.start()
    result = await decode(tb, [live_x, zero_z], "crowded syndrome seen twice")
    await tb.clock.wait(2)
    pulses.stop()
    tb.log.info("crowded syndrome seen twice: %s", describe(result))
    if stops(result) != [STOP_CONVERGED, STOP_ZERO] or len(flipped_qubits(result, 0)) != len(plan_qubits(plan)):
        problems.append(f"crowded round: {describe(result)}, expected CONVERGED with {len(plan.commits)} commits")

    # One overflow pulse in each epoch whose walk fills the set
    (window_first, window_last), = round_windows([result])
    epochs, early = pulses.round_epochs(0, window_first, window_last)
    for index, epoch in enumerate(epochs):
        tb.log.info("%s lane epoch %d: %d commits, %d overflow pulses", LANE_NAMES[0], index,
                    len(epoch["commits"]), len(epoch["overflows"]))
    if early:
        problems.append("overflow pulse before the first epoch")
    if len(epochs) != len(plan.commits) + 1:
        problems.append(f"{len(epochs)} epochs, expected {len(plan.commits) + 1}")
    elif first_fill is not None and len(epochs[0]["overflows"]) != int(first_fill):
        problems.append(f"first epoch: {len(epochs[0]['overflows'])} overflow pulses, expected {int(first_fill)}")
    for index in crowded:
        if index + 1 < len(epochs) and len(epochs[index + 1]["overflows"]) != 1:
            problems.append(f"epoch after commit {index}: {len(epochs[index + 1]['overflows'])} overflow pulses,"
                            " expected one")
    problems += pulses.problems
    finish(tb, problems, "window hash set burst")


def layered_pattern(tb, rng, least_flips, tries=400):
    # Two layers per lane with data errors in both, an error seen only in the
    # newer one and wrong checks, whose window plan converges after enough flips
    candidates = []
    for lane in (0, 1):
        checks = tb.code.lane_matrices(lane)[1].shape[0]
        for _ in range(tries):
            common = lane_syndrome(tb.code, lane, random_qubits(tb.code, rng, 6))
            older = common.copy()
            newer = common ^ lane_syndrome(tb.code, lane, random_qubits(tb.code, rng, 1))
            older[rng.choice(checks, size=2, replace=False)] ^= 1
            newer[rng.choice(checks, size=2, replace=False)] ^= 1
            plan = window_plan(tb, lane, older, newer)
            if plan.flips >= least_flips and plan.stop == STOP_CONVERGED:
                candidates.append((older, newer, plan))
                break
        else:
            raise AssertionError(f"{LANES[lane]} lane: no window pattern plans {least_flips} flips")
    older = [item[0] for item in candidates]
    newer = [item[1] for item in candidates]
    return older, newer, [item[2] for item in candidates]


@cocotb.test()
async def test_window_deadline_cut_points(dut):
    tb = await open_window(dut, "hgp12")
    rng = np.random.default_rng(9600 + tb.seed)
    candidates = [WindowCandidates(tb.code, lane) for lane in (0, 1)]
    problems = []
    if tb.features["guard"] != GUARD:
        problems.append(f"FEATURES reports the guard G = {tb.features['guard']}, the specification gives {GUARD}")
    older, newer, plans = layered_pattern(tb, rng, CUT_COMMITS + 1)
    tb.log.info("window plans: X %d flips, Z %d flips", plans[0].flips, plans[1].flips)

    # Time each commit start of the uncut window round from its last beat
    pulses = LanePulses(tb)
    pulses.start()
    reference, setup = await window_decode(tb, older, newer, "uncut reference")
    await tb.clock.wait(2)
    pulses.stop()
    problems += setup
    last = reference.frame.record.last_cycle
    end = max(reference.status_presented) + 1
    starts = [[cycle - last for cycle in pulses.between(lane, "commit_start", last, end)] for lane in (0, 1)]
    tb.log.info("reference: %s, latency %d", describe(reference), reference.latency)
    for lane in (0, 1):
        tb.log.info("%s lane commit starts after the last beat: %s", LANES[lane], starts[lane])
        if len(starts[lane]) != plans[lane].flips:
            problems.append(f"{LANES[lane]} lane: {len(starts[lane])} commit starts for {plans[lane].flips} flips")
    reference_beats = reference.frame.beats
    await frame_clear(tb)

    # Sweep D around the first commits, each cut round followed by the
    # same measured syndrome with no deadline, which decodes what is left
    deadlines = {GUARD}
    for lane in (0, 1):
        for start in starts[lane][:CUT_COMMITS]:
            deadlines.update(range(start + GUARD - CUT_SPAN, start + GUARD + CUT_SPAN + 1))
    log = CutLog()
    for index, deadline in enumerate(sorted(deadlines)):
        label = f"D {deadline}"
        await decode(tb, zero_pattern(tb.code), f"{label}: settle")
        await decode(tb, older, f"{label}: older layer")
        await tb.driver.set_parameters(deadline=deadline)
        count = expected_count(tb) + 1
        await tb.send_round(reference_beats, label=label)
        await tb.scoreboard.wait_rounds(count, ROUND_TIMEOUT)
        result = tb.scoreboard.results[-1]
        await tb.driver.set_parameters(deadline=NO_DEADLINE)
        for lane in (0, 1):
            status = result.status[lane]
            log.record[lane][deadline] = (status.stop, status.flips, status.seeded, status.cycles)
            if status.stop == STOP_DEADLINE and status.cycles < deadline - GUARD:
                problems.append(f"{label}: {LANES[lane]} cut after {status.cycles} cycles, before D - G")
        after = await send_beats(tb, reference_beats, f"{label}: next round")
        taken = [min(status.flips, plans[lane].flips) for lane, status in enumerate(result.status)]
        expect_repeat(tb, candidates, after, [plans[lane].layers_at(taken[lane])[1] for lane in (0, 1)], problems,
                      f"{label}: next round")
        if index % 10 == 0:
            tb.log.info("%s: %s; next round %s", label, describe(result), describe(after))
        await frame_clear(tb)

    # Every listed commit has an exact cut point at one offset from its start
    for lane in (0, 1):
        cut = log.cut_points(lane)
        missing = [k for k in range(min(CUT_COMMITS, plans[lane].flips)) if k not in cut]
        if missing:
            problems.append(f"{LANES[lane]} lane never cut after {missing} flips")
    check_cut_offsets(tb, log, starts, problems, "window cut points",
                      [range(min(CUT_COMMITS, len(starts[lane]))) for lane in (0, 1)])
    tb.log.info("window cut points: %d deadlines, deadline stops X %d Z %d", len(deadlines),
                *tb.scoreboard.deadline_stops)
    finish(tb, problems, "window deadline cut points")


@cocotb.test()
async def test_window_stops_then_next_rounds(dut):
    tb = await open_window(dut, "hgp12")
    rng = np.random.default_rng(9700 + tb.seed)
    candidates = [WindowCandidates(tb.code, lane) for lane in (0, 1)]
    problems = []

    # A window pattern whose first three cut points each leave work for the next round
    for _ in range(50):
        older, newer, plans = layered_pattern(tb, rng, 3)
        if all(candidates[lane].walk_window(*[plans[lane].layers_at(k)[1]] * 2, FLIP_CAP)[0]
               for lane in (0, 1) for k in range(3)):
            break
    else:
        raise AssertionError("no window pattern leaves flips for the round after each cut")
    tb.log.info("window plans: X %d flips, Z %d flips", plans[0].flips, plans[1].flips)

    for name, parameters, wanted_stop in (
        ("flip cap 1", {"flip_cap": 1}, STOP_FLIP_CAP),
        ("flip cap 2", {"flip_cap": 2}, STOP_FLIP_CAP),
        ("deadline at the guard", {"deadline": GUARD}, STOP_DEADLINE),
    ):
        await decode(tb, zero_pattern(tb.code), f"{name}: settle")
        await decode(tb, older, f"{name}: older layer")
        await tb.driver.set_parameters(**parameters)
        result = await decode(tb, newer, name)
        await tb.driver.set_parameters(flip_cap=FLIP_CAP, deadline=NO_DEADLINE)
        tb.log.info("%s: %s", name, describe(result))
        taken = parameters.get("flip_cap", 0)
        if stops(result) != [wanted_stop, wanted_stop] or [status.flips for status in result.status] != [taken] * 2:
            problems.append(f"{name}: {describe(result)}, expected {stop_name(wanted_stop)} after {taken}"
                            " flips on both lanes")

        # The next rounds measure the same syndrome and decode what is left
        left = [plans[lane].layers_at(taken)[1] for lane in (0, 1)]
        for repeat in range(2):
            label = f"{name}: next round {repeat}"
            after = await send_beats(tb, result.frame.beats, label)
            tb.log.info("%s: %s", label, describe(after))
            if repeat == 0 and not all(status.flips for status in after.status):
                problems.append(f"{label}: {describe(after)}, expected the flips left by the stop")
            left = expect_repeat(tb, candidates, after, left, problems, label)
        await frame_clear(tb)
    finish(tb, problems, "window stops then next rounds")


@cocotb.test()
async def test_window_framing_and_no_code(dut):
    tb = await open_window(dut, "hgp8")
    rng = np.random.default_rng(9800 + tb.seed)
    problems = []
    errors = single_flip_qubits(tb, rng, 1)
    live = live_pattern(tb.code, *errors)
    beats = measured_beats(tb.model, live)
    readout_length = 2 * -(-tb.code.n // 64)
    before = await tb.driver.read("FRAMING_ERRORS")

    # Framing errors between two sightings of an error add no layer
    await measure(tb, zero_pattern(tb.code), "clean")
    result = await measure(tb, live, "errors seen once")
    expect_quiet(result, problems, "errors seen once")
    await tb.write_window(1)
    for label, frame, tuser in (
        ("short frame", beats[:-1], 0),
        ("long frame", beats + [0], 0),
        ("readout-flagged frame", [0] * readout_length, 1),
    ):
        result = await send_beats(tb, frame, label, tuser)
        tb.log.info("%s: %s", label, describe(result))
        if stops(result) != [STOP_FRAMING, STOP_FRAMING] or any(result.lane_beats):
            problems.append(f"{label}: {describe(result)}, expected FRAMING")
    await check_window_register(tb, 1, 2, "after the framing errors", problems)
    await tb.write_window(2)
    result = await measure(tb, live, "errors seen twice, framing errors between")
    tb.log.info("errors seen twice: %s", describe(result))
    expect_flips(result, errors, problems, "errors seen twice, framing errors between")
    result = await measure(tb, live, "errors corrected")
    expect_quiet(result, problems, "errors corrected")
    framing = await tb.driver.read("FRAMING_ERRORS") - before
    if framing != 3:
        problems.append(f"FRAMING_ERRORS rose by {framing}, expected 3")

    # Reset drops the code and sets W back to 1. NO_CODE rounds apply no
    # pending W, and the load that follows does.
    await tb.reset()
    tb.model.reset()
    await check_window_register(tb, 1, 1, "after reset", problems)
    await tb.write_window(2)
    for label, frame, tuser in (("round with no code", beats, 0), ("readout with no code", [0] * 4, 1)):
        result = await send_beats(tb, frame, label, tuser)
        tb.log.info("%s: %s", label, describe(result))
        if stops(result) != [STOP_NO_CODE, STOP_NO_CODE]:
            problems.append(f"{label}: {describe(result)}, expected NO_CODE")
    await check_window_register(tb, 2, 1, "after the NO_CODE rounds", problems)
    await tb.load_code(tb.code, models=[tb.model], brisk=True)
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    await check_window_register(tb, 2, 2, "after the load", problems)
    result = await measure(tb, live, "first round after the load")
    expect_quiet(result, problems, "first round after the load")
    result = await measure(tb, live, "second round after the load")
    expect_flips(result, errors, problems, "second round after the load")
    finish(tb, problems, "window framing and no code")


@cocotb.test()
async def test_window_after_readout(dut):
    tb = await open_code(dut, "hgp8", with_bp=False)
    require_window(tb)
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    await set_window(tb, 2)
    rng = np.random.default_rng(9900 + tb.seed)
    problems = []
    waves = []
    for _ in range(4):
        waves.append(single_flip_qubits(tb, rng, 1, avoid=[sum((wave[lane] for wave in waves), []) for lane in (0, 1)]))
    first, late, after, last = waves
    nothing = [[], []]

    def vectors(*sets):
        data = [np.zeros(tb.code.n, dtype=np.uint8) for _ in (0, 1)]
        for qubits in sets:
            for lane in (0, 1):
                data[lane][qubits[lane]] ^= 1
        return data

    async def send_readout(data, label, window_value=None):
        # Send a readout and, with window_value, write W while it decodes
        count = expected_count(tb) + 1
        await tb.send_round(tb.model.readout_beats(*data), tuser=1, label=label)
        if window_value is not None:
            await tb.write_window(window_value)
        await tb.scoreboard.wait_rounds(count, ROUND_TIMEOUT)
        result = tb.scoreboard.results[-1]
        tb.log.info("%s: %s", label, describe(result))
        return result

    # Window rounds, then a readout with a new error, decoded with W = 1
    # scores, and W = 1 written during it, which its clear loads
    result = await measure(tb, live_pattern(tb.code, *first), "errors seen once")
    expect_quiet(result, problems, "errors seen once")
    result = await measure(tb, live_pattern(tb.code, *first), "errors seen twice")
    expect_flips(result, first, problems, "errors seen twice")
    result = await send_readout(vectors(first, late), "readout with a new error", window_value=1)
    expect_flips(result, late, problems, "readout with a new error")
    await check_window_register(tb, 1, 1, "after the first readout", problems)
    result = await measure(tb, live_pattern(tb.code, *after), "first round after the readout at W 1")
    expect_flips(result, after, problems, "first round after the readout at W 1")

    # W = 2 written between rounds comes into force at the next readout
    await tb.write_window(2)
    await check_window_register(tb, 2, 1, "W 2 written before the second readout", problems)
    result = await measure(tb, live_pattern(tb.code, *after), "errors corrected")
    expect_quiet(result, problems, "errors corrected")
    result = await send_readout(vectors(after), "readout with nothing to decode")
    expect_flips(result, nothing, problems, "readout with nothing to decode")
    await check_window_register(tb, 2, 2, "after the second readout", problems)
    result = await measure(tb, live_pattern(tb.code, *last), "first round after the readout at W 2")
    expect_quiet(result, problems, "first round after the readout at W 2")
    result = await measure(tb, live_pattern(tb.code, *last), "second round after the readout at W 2")
    expect_flips(result, last, problems, "second round after the readout at W 2")
    if tb.scoreboard.readouts != 2:
        problems.append(f"{tb.scoreboard.readouts} readouts checked, expected 2")
    finish(tb, problems, "window after readout")
