# Hash-set fill after a commit

import random

import cocotb
import numpy as np

from env import Testbench
from lane_probes import LANE_NAMES, LanePulses, round_windows
from model import codes, ssf, tables
from scoreboard import STOP_CONVERGED, STOP_ZERO, stop_name

# The generator indices of the first test need the full-size build, and the
# second test fills the set of the test-size build
TEST_BUILDS = {
    "test_sweep_after_commit": "full",
    "test_sweep_after_commit_small": "test",
}

NO_DEADLINE = 0xFFFF
FLIP_CAP = 1024
ROUND_TIMEOUT = 200000
SET_WAYS = 4
SET_BUCKETS = 64
PROBES_PER_CYCLE = 8
SHUFFLED_WALKS = 200


def candidate_buckets(gen):
    # h1 and h2 of the hash set, from the generator's ten index bits
    h1 = (gen & 0x3F) ^ ((((gen >> 6) & 0x7) << 3) | ((gen >> 7) & 0x7))
    h2 = ((gen >> 4) & 0x3F) ^ (((gen & 0x3) << 4) | (gen & 0xF))
    return h1, h2


def in_even_buckets(gen):
    return all(bucket % 2 == 0 for bucket in candidate_buckets(gen))


def walked_generators(lane_table, checks):
    return {gen for check in checks for gen in lane_table.check_gens[check] if gen < lane_table.num_gens}


def crowded_code():
    # Product of (4,4)-regular codes of lengths 24 and 32: 1,536 qubits and
    # 768 generators of weight 8, with 16 adjacent checks and 16 generators
    # on every check. The generators reached from the 16 checks that one
    # subset of generator 0 toggles get indices whose two buckets are both
    # even, so more of them arrive than the 32 even buckets can hold.
    hx, hz = codes.hypergraph_product(codes.regular_ldpc(24, 4, 4, seed=1), codes.regular_ldpc(32, 4, 4, seed=1))
    lane_table = tables.lane_tables(hx, hz, hx.shape[1])
    support = lane_table.gen_qubits[0]
    best = None
    for mask in range(1, 1 << len(support)):
        qubits = [support[slot] for slot in range(len(support)) if mask >> slot & 1]
        checks = np.flatnonzero(ssf._flip_checks(lane_table, qubits))
        reached = sorted(walked_generators(lane_table, checks))
        if best is None or len(reached) > len(best[1]):
            best = (qubits, reached)
    qubits, reached = best

    # Give the reached generators even-bucket indices and the rest what is left
    even = [gen for gen in range(hx.shape[0]) if in_even_buckets(gen)]
    if len(even) < len(reached):
        raise AssertionError(f"{len(reached)} reached generators, only {len(even)} even-bucket indices")
    new_index = dict(zip(reached, even))
    spare = [gen for gen in range(hx.shape[0]) if gen not in set(new_index.values())]
    others = [gen for gen in range(hx.shape[0]) if gen not in new_index]
    new_index.update(zip(others, spare))
    order = np.zeros(hx.shape[0], dtype=np.int64)
    for old, new in new_index.items():
        order[new] = old
    return codes.code_from_matrices("hgp24x32", hx[order], hz), qubits


def crowded_live(lane_table, qubits):
    # The checks that the subset toggles, plus one check that no reached
    # generator touches, so the round goes on after the commit
    live = ssf._flip_checks(lane_table, qubits).copy()
    reached = walked_generators(lane_table, np.flatnonzero(live))
    for check in range(lane_table.num_checks):
        if not live[check] and not set(lane_table.check_gens[check]) & reached:
            live[check] = 1
            return live
    raise AssertionError("no check is apart from the reached generators")


@cocotb.test()
async def test_sweep_after_commit(dut):
    tb = Testbench(dut)
    await tb.start()
    tb.require_build(max_gens=1024)
    tb.attach_scoreboard()
    code, qubits = crowded_code()
    tb.code = code
    tb.log.info("loading %s: n=%d mX=%d mZ=%d", code.name, code.n, code.mx, code.mz)
    await tb.load_code(code, models=[tb.model], brisk=True)
    await tb.driver.set_parameters(deadline=NO_DEADLINE, flip_cap=FLIP_CAP)
    problems = []

    # Confirm from the model that an epoch after a commit must fill the set
    lane_table = tb.model.tables[0]
    live_x = crowded_live(lane_table, qubits)
    plan = ssf.ssf_plan(lane_table, live_x, FLIP_CAP)
    capacity = SET_WAYS * SET_BUCKETS // 2
    crowded = []
    for index, commit in enumerate(plan.commits):
        reached = walked_generators(lane_table, commit.checks)
        even = sum(1 for gen in reached if in_even_buckets(gen))
        still_live = int(plan.live_after[index].sum())
        tb.log.info(
            "commit %d: generator %d mask %#x, %d checks changed, %d generators reached, %d in even buckets, "
            "weight after %d",
            index, commit.gen, commit.mask, len(commit.checks), len(reached), even, still_live,
        )
        if even > capacity and still_live:
            crowded.append(index)
    if not crowded:
        raise AssertionError(f"no commit of the plan reaches more than {capacity} even-bucket generators")
    if plan.stop != STOP_CONVERGED:
        raise AssertionError(f"the plan stops with {stop_name(plan.stop)}, expected CONVERGED")

    # Decode on the X lane with a zero Z syndrome
    pulses = LanePulses(tb)
    pulses.start()
    live = [live_x, np.zeros(code.mx, dtype=np.uint8)]
    measured = [live[lane] ^ tb.model.frame_syndrome(lane) for lane in (0, 1)]
    await tb.send_round(tb.model.syndrome_beats(*measured), label="crowded commit")
    await tb.scoreboard.wait_rounds(1, ROUND_TIMEOUT)
    pulses.stop()
    result = tb.scoreboard.results[-1]
    stops = [status.stop if status is not None else None for status in result.status]
    tb.log.info("crowded commit: X %s, Z %s", *(stop_name(stop) for stop in stops))
    if stops != [STOP_CONVERGED, STOP_ZERO]:
        problems.append(f"stops {stops}, expected CONVERGED on X and ZERO on Z")

    # The set must fill once in every epoch that walks the crowded checks
    (first, last), = round_windows([result])
    epochs, early = pulses.round_epochs(0, first, last)
    for index, epoch in enumerate(epochs):
        tb.log.info(
            "%s lane epoch %d: %d commits, %d overflow pulses",
            LANE_NAMES[0], index, len(epoch["commits"]), len(epoch["overflows"]),
        )
    if early:
        problems.append("overflow pulse before the first epoch")
    if len(epochs) != len(plan.commits) + 1:
        problems.append(f"{len(epochs)} epochs, expected {len(plan.commits) + 1}")
    for index in crowded:
        if index + 1 < len(epochs) and len(epochs[index + 1]["overflows"]) != 1:
            problems.append(
                f"epoch after commit {index}: {len(epochs[index + 1]['overflows'])} overflow pulses, expected one"
            )
    problems += pulses.problems

    tb.scoreboard.finish()
    if problems:
        raise AssertionError("sweep after a commit: " + "; ".join(problems))
    tb.log.info("sweep after a commit: passed, %d rounds checked", tb.scoreboard.rounds_checked)


# Hash-set fill after a commit on the test-size build


def in_tight_buckets(gen):
    # Bits 1 and 5 of both buckets are clear exactly when bits 1 and 5 of a
    # generator below 256 are clear
    return all(bucket & 0x22 == 0 for bucket in candidate_buckets(gen))


def first_full_probe(walk):
    # Probe the walk in order into an empty set, as the specification places
    # a new generator: the bucket with fewer entries, h1 on a tie
    counts = [0] * SET_BUCKETS
    placed = set()
    for index, gen in enumerate(walk):
        if gen in placed:
            continue
        first, second = candidate_buckets(gen)
        if counts[first] >= SET_WAYS and counts[second] >= SET_WAYS:
            return index
        counts[first if counts[first] <= counts[second] else second] += 1
        placed.add(gen)
    return None


def commit_walk(lane_table, checks):
    return [gen for check in checks for gen in lane_table.check_gens[check] if gen < lane_table.num_gens]


def tight_code():
    # Product of (4,4)-regular codes of length 16: 512 qubits and 256
    # generators of weight 8, the test build's limits. Only the 64 generators
    # with bits 1 and 5 clear name the 16 buckets with bits 1 and 5 clear, so
    # these buckets hold them all only if every probe leaves room for the
    # rest. The generators reached from the subset of generator 0 that
    # toggles most checks get these 64 indices first.
    hx, hz = codes.hypergraph_product(codes.regular_ldpc(16, 4, 4, seed=1))
    lane_table = tables.lane_tables(hx, hz, hx.shape[1])
    support = lane_table.gen_qubits[0]
    best = None
    for mask in range(1, 1 << len(support)):
        qubits = [support[slot] for slot in range(len(support)) if mask >> slot & 1]
        checks = np.flatnonzero(ssf._flip_checks(lane_table, qubits))
        reached = sorted(walked_generators(lane_table, checks))
        if best is None or len(reached) > len(best[1]):
            best = (qubits, reached)
    qubits, reached = best

    # Give the reached generators the tight indices first, and the rest what is left
    tight = [gen for gen in range(hx.shape[0]) if in_tight_buckets(gen)]
    if len(reached) < len(tight):
        raise AssertionError(f"{len(reached)} reached generators, fewer than the {len(tight)} tight indices")
    loose = [gen for gen in range(hx.shape[0]) if not in_tight_buckets(gen)]
    new_index = dict(zip(reached, tight + loose))
    spare = [gen for gen in range(hx.shape[0]) if gen not in set(new_index.values())]
    others = [gen for gen in range(hx.shape[0]) if gen not in new_index]
    new_index.update(zip(others, spare))
    order = np.zeros(hx.shape[0], dtype=np.int64)
    for old, new in new_index.items():
        order[new] = old
    return codes.code_from_matrices("hgp16x16", hx[order], hz), qubits


def filling_commits(lane_table, plan):
    # Commits whose rescore walk fills the set, with weight left to decode
    found = []
    for index, commit in enumerate(plan.commits):
        full_at = first_full_probe(commit_walk(lane_table, commit.checks))
        if full_at is not None and plan.live_after[index].any():
            found.append(index)
    return found


def tight_live(lane_table, qubits):
    # The checks that the subset toggles, plus those of one qubit whose checks
    # the subset leaves alone, so the round goes on after the subset's commit
    toggled = ssf._flip_checks(lane_table, qubits)
    for qubit in range(lane_table.n):
        if qubit in qubits or any(toggled[check] for check in lane_table.qubit_checks[qubit]):
            continue
        live = toggled ^ ssf._flip_checks(lane_table, [qubit])
        plan = ssf.ssf_plan(lane_table, live, FLIP_CAP)
        if filling_commits(lane_table, plan):
            return live, plan
    raise AssertionError("no added qubit leaves a commit that fills the set")


@cocotb.test()
async def test_sweep_after_commit_small(dut):
    tb = Testbench(dut)
    await tb.start()
    tb.require_build(max_qubits=512, max_gens=256)
    tb.attach_scoreboard()
    code, qubits = tight_code()
    tb.code = code
    tb.log.info("loading %s: n=%d mX=%d mZ=%d", code.name, code.n, code.mx, code.mz)
    await tb.load_code(code, models=[tb.model], brisk=True)
    await tb.driver.set_parameters(deadline=NO_DEADLINE, flip_cap=FLIP_CAP)
    problems = []

    # Confirm from the model that an epoch after a commit fills the set,
    # whatever the order of the probes within a cycle
    lane_table = tb.model.tables[0]
    live_x, plan = tight_live(lane_table, qubits)
    crowded = filling_commits(lane_table, plan)
    for index, commit in enumerate(plan.commits):
        walk = commit_walk(lane_table, commit.checks)
        tb.log.info(
            "commit %d: generator %d mask %#x, %d checks changed, %d generators reached, %d tight, "
            "set full at probe %s, weight after %d",
            index, commit.gen, commit.mask, len(commit.checks), len(set(walk)),
            sum(1 for gen in set(walk) if in_tight_buckets(gen)), first_full_probe(walk),
            int(plan.live_after[index].sum()),
        )
    shuffler = random.Random(tb.seed)
    for index in crowded:
        walk = commit_walk(lane_table, plan.commits[index].checks)
        for _ in range(SHUFFLED_WALKS):
            groups = [walk[start:start + PROBES_PER_CYCLE] for start in range(0, len(walk), PROBES_PER_CYCLE)]
            for group in groups:
                shuffler.shuffle(group)
            if first_full_probe([gen for group in groups for gen in group]) is None:
                raise AssertionError(f"commit {index}: the set does not fill when the probes of a cycle are reordered")
    if plan.stop != STOP_CONVERGED:
        raise AssertionError(f"the plan stops with {stop_name(plan.stop)}, expected CONVERGED")
    # Decode on the X lane with a zero Z syndrome
    pulses = LanePulses(tb)
    pulses.start()
    live = [live_x, np.zeros(code.mx, dtype=np.uint8)]
    measured = [live[lane] ^ tb.model.frame_syndrome(lane) for lane in (0, 1)]
    await tb.send_round(tb.model.syndrome_beats(*measured), label="tight commit")
    await tb.scoreboard.wait_rounds(1, ROUND_TIMEOUT)
    pulses.stop()
    result = tb.scoreboard.results[-1]
    stops = [status.stop if status is not None else None for status in result.status]
    tb.log.info("tight commit: X %s, Z %s", *(stop_name(stop) for stop in stops))
    if stops != [STOP_CONVERGED, STOP_ZERO]:
        problems.append(f"stops {stops}, expected CONVERGED on X and ZERO on Z")

    # The set must fill once in the epoch after each crowded commit
    (first, last), = round_windows([result])
    epochs, early = pulses.round_epochs(0, first, last)
    for index, epoch in enumerate(epochs):
        tb.log.info(
            "%s lane epoch %d: %d commits, %d overflow pulses",
            LANE_NAMES[0], index, len(epoch["commits"]), len(epoch["overflows"]),
        )
    if early:
        problems.append("overflow pulse before the first epoch")
    if len(epochs) != len(plan.commits) + 1:
        problems.append(f"{len(epochs)} epochs, expected {len(plan.commits) + 1}")
    for index in crowded:
        if index + 1 < len(epochs) and len(epochs[index + 1]["overflows"]) != 1:
            problems.append(
                f"epoch after commit {index}: {len(epochs[index + 1]['overflows'])} overflow pulses, expected one"
            )
    problems += pulses.problems

    tb.scoreboard.finish()
    if problems:
        raise AssertionError("sweep after a commit on the test build: " + "; ".join(problems))
    tb.log.info("sweep after a commit on the test build: passed, %d rounds checked", tb.scoreboard.rounds_checked)
