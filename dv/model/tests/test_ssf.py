# Small-set-flip model tests

import numpy as np
import pytest

from model import codes, errors, ssf, tables
from reference import brute_plan


def matrix(rows, n):
    result = np.zeros((len(rows), n), dtype=np.uint8)
    for r, columns in enumerate(rows):
        result[r, list(columns)] = 1
    return result


def plan_for(gens, checks, n, live, flip_cap=1024):
    lane_table = tables.lane_tables(matrix(gens, n), matrix(checks, n), n)
    return ssf.ssf_plan(lane_table, np.array(live, dtype=np.uint8), flip_cap, check=True)


def summary(plan):
    return [(c.gen, c.mask) for c in plan.commits], plan.stop


def compare_with_brute(lane_table, live, flip_cap):
    plan = ssf.ssf_plan(lane_table, live, flip_cap, check=True)
    expected, stop = brute_plan(lane_table.gens, lane_table.checks, live, flip_cap)
    found = [{"gen": c.gen, "mask": c.mask, "qubits": c.qubits, "gain": c.gain, "checks": c.checks}
             for c in plan.commits]
    for step, (mine, theirs) in enumerate(zip(found, expected)):
        assert mine == theirs, f"step {step}: model {mine}, exhaustive search {theirs}"
    assert len(found) == len(expected)
    assert plan.stop == stop
    return plan


def check_weights(plan):
    weight = plan.start_weight
    for k, commit in enumerate(plan.commits, start=1):
        assert commit.gain > 0
        assert plan.weight_at(k) == weight - commit.gain
        weight = plan.weight_at(k)
    assert plan.flips <= plan.start_weight


def random_small_tables(rng):
    # Draw a random lane within the limits, not necessarily from a CSS code
    while True:
        n = int(rng.integers(4, 14))
        gens = (rng.random((int(rng.integers(2, 7)), n)) < rng.uniform(0.2, 0.6)).astype(np.uint8)
        checks = (rng.random((int(rng.integers(3, 10)), n)) < rng.uniform(0.15, 0.5)).astype(np.uint8)
        try:
            return tables.lane_tables(gens, checks, n)
        except tables.CodeLimitError:
            continue


def test_brute_force_random_lanes():
    rng = np.random.default_rng(11)
    steps = 0
    for case in range(300):
        lane_table = random_small_tables(rng)
        live = (rng.random(lane_table.num_checks) < rng.uniform(0.2, 0.8)).astype(np.uint8)
        flip_cap = int(rng.choice([0, 1, 2, 3, 1024]))
        plan = compare_with_brute(lane_table, live, flip_cap)
        check_weights(plan)
        steps += plan.flips
        if case % 50 == 49:
            print(f"random lanes: {case + 1} cases, {steps} steps matched")


@pytest.mark.parametrize("name,cases", [("surface3", 200), ("hgp8", 60)])
def test_brute_force_named_codes(name, cases):
    code = codes.named_code(name)
    rng = np.random.default_rng(5)
    steps = 0
    for lane in (0, 1):
        gens, checks = code.lane_matrices(lane)
        lane_table = tables.lane_tables(gens, checks, code.n)
        for case in range(cases):
            if case % 2:
                # Syndrome of a data error
                live = errors.syndrome(checks, errors.iid_errors(code.n, rng.uniform(0.02, 0.15), rng))
            else:
                # Any syndrome, as measurement errors give
                live = (rng.random(checks.shape[0]) < rng.uniform(0.02, 0.3)).astype(np.uint8)
            plan = compare_with_brute(lane_table, live, 1024)
            check_weights(plan)
            steps += plan.flips
        print(f"{name} lane {lane}: {cases} cases, {steps} steps matched")


def test_tie_across_generators_lower_index():
    # Two generators with the same best candidate (gain 1, one qubit)
    plan = plan_for([[0, 1], [2, 3]], [[0], [2]], 4, [1, 1])
    assert summary(plan) == ([(0, 1), (1, 1)], ssf.STOP_CONVERGED)
    # Swapped so that the equal candidate sits on the lower index
    plan = plan_for([[2, 3], [0, 1]], [[0], [2]], 4, [1, 1])
    assert summary(plan) == ([(0, 1), (1, 1)], ssf.STOP_CONVERGED)
    assert plan.commits[0].qubits == [2]


def test_better_ratio_beats_lower_index():
    # Qubit 2 is in two unsatisfied checks, so generator 1 goes first
    plan = plan_for([[0, 1], [2, 3]], [[0], [2], [2]], 4, [1, 1, 1])
    assert summary(plan) == ([(1, 1), (0, 1)], ssf.STOP_CONVERGED)
    assert plan.commits[0].gain == 2


def test_tie_inside_generator_lower_mask():
    # Either qubit alone clears the check, both together do nothing
    plan = plan_for([[0, 1]], [[0, 1]], 2, [1])
    assert summary(plan) == ([(0, 1)], ssf.STOP_CONVERGED)
    assert plan.commits[0].qubits == [0]
    # Same with the slots reversed by qubit order
    plan = plan_for([[3, 6]], [[3, 6], [6]], 7, [1, 0])
    assert summary(plan) == ([(0, 1)], ssf.STOP_CONVERGED)


def test_equal_ratio_larger_gain():
    # One qubit per check: singles are 1/1 and the pair is 2/2
    plan = plan_for([[0, 1]], [[0], [1]], 2, [1, 1])
    assert summary(plan) == ([(0, 3)], ssf.STOP_CONVERGED)
    assert plan.commits[0].gain == 2
    # Across generators, the 2/2 pair of generator 1 beats the 1/1 of generator 0
    plan = plan_for([[0], [1, 2]], [[0], [1], [2]], 3, [1, 1, 1])
    assert summary(plan) == ([(1, 3), (0, 1)], ssf.STOP_CONVERGED)


def test_ratio_beats_larger_gain():
    # Generator 1 offers 2/1, generator 0 offers 3/3 at best
    plan = plan_for([[1, 2, 3], [0]], [[0], [0], [1], [2], [3]], 4, [1, 1, 1, 1, 1])
    assert summary(plan) == ([(1, 1), (0, 7)], ssf.STOP_CONVERGED)
    assert [c.gain for c in plan.commits] == [2, 3]


def test_negative_gain_subsets_skipped():
    # Qubit 1 also sits in a satisfied check
    plan = plan_for([[0, 1]], [[0, 1], [1]], 2, [1, 0])
    assert summary(plan) == ([(0, 1)], ssf.STOP_CONVERGED)


def test_stop_zero():
    plan = plan_for([[0]], [[0]], 1, [0])
    assert summary(plan) == ([], ssf.STOP_ZERO)
    plan = plan_for([[0]], [[0]], 1, [0], flip_cap=0)
    assert summary(plan) == ([], ssf.STOP_ZERO)


def test_stop_flip_cap():
    plan = plan_for([[0, 1], [2, 3]], [[0], [2]], 4, [1, 1], flip_cap=0)
    assert summary(plan) == ([], ssf.STOP_FLIP_CAP)
    plan = plan_for([[0, 1], [2, 3]], [[0], [2]], 4, [1, 1], flip_cap=1)
    assert summary(plan) == ([(0, 1)], ssf.STOP_FLIP_CAP)
    # A flip that clears the syndrome at the cap reports CONVERGED
    plan = plan_for([[0, 1], [2, 3]], [[0], [2]], 4, [1, 1], flip_cap=2)
    assert summary(plan) == ([(0, 1), (1, 1)], ssf.STOP_CONVERGED)


def test_stop_converged_without_candidate():
    # Qubit 0 is in one unsatisfied and two satisfied checks
    plan = plan_for([[0]], [[0], [0], [0]], 1, [1, 0, 0])
    assert summary(plan) == ([], ssf.STOP_CONVERGED)
    assert plan.weight_at(0) == 1
    # A check next to no generator stays unsatisfied
    plan = plan_for([[0]], [[0], [1]], 2, [1, 1])
    assert summary(plan) == ([(0, 1)], ssf.STOP_CONVERGED)
    assert plan.weight_at(1) == 1


@pytest.mark.parametrize("name,rounds", [("hgp16", 40), ("hgp32", 10)])
def test_incremental_matches_full_rescore(name, rounds):
    # Check mode compares the incremental scores with a full rescore before
    # every selection and the toggles with the qubit-to-check lists
    code = codes.named_code(name)
    rng = np.random.default_rng(3)
    flips = 0
    for lane in (0, 1):
        gens, checks = code.lane_matrices(lane)
        lane_table = tables.lane_tables(gens, checks, code.n)
        for _ in range(rounds):
            error = errors.iid_errors(code.n, rng.uniform(0.002, 0.03), rng)
            live = errors.syndrome(checks, error) ^ errors.measurement_errors(checks.shape[0], 0.005, rng)
            plan = ssf.ssf_plan(lane_table, live, 1024, check=True)
            check_weights(plan)
            flips += plan.flips
    print(f"{name}: {2 * rounds} rounds, {flips} flips checked against full rescoring")


def test_check_mode_catches_stale_score():
    # Drop one generator from every check list, so the incremental rescoring
    # misses it, and expect the check mode to object
    code = codes.named_code("hgp8")
    gens, checks = code.lane_matrices(0)
    lane_table = tables.lane_tables(gens, checks, code.n)
    lane_table.check_gens = [listed[:-1] for listed in lane_table.check_gens]
    rng = np.random.default_rng(2)
    with pytest.raises(AssertionError, match="stale"):
        for _ in range(200):
            live = (rng.random(checks.shape[0]) < 0.1).astype(np.uint8)
            ssf.ssf_plan(lane_table, live, 1024, check=True)


def test_rank_order_is_exact():
    # Every pair of (gain, size) ranks as the cross products say
    pairs = [(g, s) for g in range(1, 17) for s in range(1, 9)]
    for a in pairs:
        for b in pairs:
            rank_a = ssf.RANK[a[0] + 16, a[1]]
            rank_b = ssf.RANK[b[0] + 16, b[1]]
            if a[0] * b[1] != b[0] * a[1]:
                assert (rank_a > rank_b) == (a[0] * b[1] > b[0] * a[1])
            elif a != b:
                assert (rank_a > rank_b) == (a[0] > b[0])
    assert (ssf.RANK[:17] == -1).all()
    assert (ssf.RANK[:, 0] == -1).all()
    assert sorted(ssf.RANK[17:, 1:].ravel().tolist()) == list(range(128))
