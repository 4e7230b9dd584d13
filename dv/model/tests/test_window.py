# Window model tests

import functools
import os
import subprocess
import sys
from fractions import Fraction

import numpy as np
import pytest

from model import block, bp, bp_schedule, codes, errors, gf2, noise, ssf, tables, window
from model import window_study

PARAMETERS = {"flip_cap": 1024, "deadline": 1000, "readout_limit": 8000}
BP_ON = dict(PARAMETERS, bp_iterations=8, bp_scale=12, bp_prior=16, bp_reserve=300)
BP_OFF = dict(PARAMETERS, bp_iterations=0)


@functools.lru_cache(maxsize=None)
def compiled(name):
    code = named(name)
    return tuple(bp_schedule.compile_schedule(tables.lane_tables(*code.lane_matrices(lane), code.n), 512, seed=lane,
                                              search_time=2) for lane in (0, 1))


@functools.lru_cache(maxsize=None)
def operators(name):
    return gf2.logical_operators(named(name))


def named(name):
    # Named codes, and random products of (3,4)-regular codes as "random<length>-<seed>"
    if name.startswith("random"):
        length, seed = (int(part) for part in name[len("random"):].split("-"))
        hx, hz = codes.hypergraph_product(codes.regular_ldpc(length, 3, 4, seed=seed))
        return codes.code_from_matrices(name, hx, hz)
    return codes.named_code(name)


def window_model(name="hgp8", length=2, with_bp=False, readout=False, bp_choice=window.BP_POSITIVE):
    model = window.WindowBlockModel(512, 256, 24, readout=readout, max_logicals=64 if readout else 0, check=True,
                                    bp_choice=bp_choice)
    assert model.write_window(length)
    model.load_code(named(name), compiled(name) if with_bp else None, operators(name) if readout else None)
    assert model.window_effective == length
    return model


def random_stabilizer(generators, rng):
    pick = rng.integers(0, 2, generators.shape[0])
    return ((pick @ generators.astype(np.int64)) & 1).astype(np.uint8)


def round_beats(prediction, cuts=None):
    # The round's beats as (tdata, tuser, tlast) in release 1.0's order
    cuts = cuts or [{}, {}]
    beats = []
    for lane in (0, 1):
        for data in prediction.lanes[lane].correction_beats(cuts[lane].get("k"), cuts[lane].get("seeded")):
            beats.append((data, block.beat_user(block.BEAT_CORRECTION, lane)))
    for lane in (0, 1):
        cut = cuts[lane]
        status = prediction.status_beat(lane, cut.get("k"), cut.get("stop"), cut.get("cycles", 0), cut.get("seeded"))
        beats.append((status, block.beat_user(block.BEAT_STATUS, lane)))
    for lane in (0, 1):
        for data in prediction.parity_beats(lane, cuts[lane].get("k"), cuts[lane].get("seeded")):
            beats.append((data, block.beat_user(block.BEAT_READOUT, lane)))
    return [(data, user, int(index == len(beats) - 1)) for index, (data, user) in enumerate(beats)]


def one_hot(size, *indices):
    vector = np.zeros(size, np.uint8)
    vector[list(indices)] = 1
    return vector


# Single shot through the window model


class Lockstep:
    # Runs the single-shot model and the window model at W = 1 side by side
    # and compares every beat, cut rule and frame
    def __init__(self, name, with_bp=False, readout=False):
        self.single = block.BlockModel(512, 256, 24, readout=readout, max_logicals=64 if readout else 0)
        self.window = window.WindowBlockModel(512, 256, 24, readout=readout, max_logicals=64 if readout else 0,
                                              check=True)
        self.cuts = 0
        self.rounds = 0
        if name is not None:
            self.load(name, with_bp, readout)

    def load(self, name, with_bp=False, readout=False):
        for model in (self.single, self.window):
            model.load_code(named(name), compiled(name) if with_bp else None, operators(name) if readout else None)

    def clear(self):
        self.single.clear_frame()
        self.window.clear_frame()

    def frames_equal(self):
        return all(np.array_equal(a, b) for a, b in zip(self.single.frame, self.window.frame))

    def round(self, beats, tuser, params, rng, bp_caps=None):
        first = self.single.predict(beats, tuser, params, bp_caps)
        second = self.window.predict(beats, tuser, params, bp_caps)
        assert second.window == 1 and self.window.window_effective == 1
        assert (first.number, first.kind, first.deadline, first.cut_stop) == \
               (second.number, second.kind, second.deadline, second.cut_stop)
        assert round_beats(first) == round_beats(second)

        # Compare every cut that the rules allow, and the rules themselves
        allowed = [[], []]
        for lane in (0, 1):
            one, other = first.lanes[lane], second.lanes[lane]
            assert (one.flips, one.stop, one.seed, one.bp_iterations) == \
                   (other.flips, other.stop, other.seed, other.bp_iterations)
            if one.plan is not None:
                assert [(c.gen, c.mask, c.qubits, c.gain, c.checks) for c in one.plan.commits] == \
                       [(c.gen, c.mask, c.qubits, c.gain, c.checks) for c in other.plan.commits]
            for seeded in range(len(one.seed) + 1):
                for k in range(one.flips + 2):
                    verdict = first.cut(lane, k, seeded)
                    assert verdict == second.cut(lane, k, seeded)
                    if verdict:
                        allowed[lane].append((k, seeded))
        for lane in (0, 1):
            for k, seeded in allowed[lane]:
                cuts = [{}, {}]
                cuts[lane] = {"k": k, "seeded": seeded, "stop": first.cut_stop, "cycles": 999}
                assert round_beats(first, cuts) == round_beats(second, cuts)

        # Apply the same cut, or none, to both
        flips = [None, None]
        seeded = [None, None]
        for lane in (0, 1):
            if allowed[lane] and rng.random() < 0.3:
                flips[lane], seeded[lane] = allowed[lane][int(rng.integers(len(allowed[lane])))]
                self.cuts += 1
        self.single.apply(first, tuple(flips), tuple(seeded))
        self.window.apply(second, tuple(flips), tuple(seeded))
        assert self.single.round_number == self.window.round_number
        assert self.frames_equal()
        self.rounds += 1
        return first


@pytest.mark.parametrize("name", ["hgp16", "random8-3", "random12-5", "random16-7"])
def test_single_shot_rounds_at_w1(name):
    # Persistent data errors with measurement errors, random flip caps and cuts
    rng = np.random.default_rng(21)
    pair = Lockstep(name)
    code = pair.single.code
    data = [np.zeros(code.n, np.uint8), np.zeros(code.n, np.uint8)]
    for number in range(40):
        for lane in (0, 1):
            data[lane] ^= errors.iid_errors(code.n, 0.006 if code.n > 300 else 0.02, rng)
        flips = [errors.measurement_errors(code.mz, 0.01, rng), errors.measurement_errors(code.mx, 0.01, rng)]
        beats = pair.single.syndrome_beats(*errors.measured_syndromes(code, data[0], data[1], *flips))
        pair.round(beats, 0, dict(PARAMETERS, flip_cap=int(rng.choice([0, 1, 2, 3, 1024]))), rng)
        if number == 25:
            pair.clear()
    print(f"{name}: {pair.rounds} rounds, {pair.cuts} cuts, equal at W = 1")
    assert pair.cuts > 5


def test_single_shot_framing_no_code_and_reload_at_w1():
    rng = np.random.default_rng(4)
    pair = Lockstep(None)
    for length in (1, 4, 7):
        pair.round([0] * length, 0, PARAMETERS, rng)
        pair.round([0] * length, 1, PARAMETERS, rng)
    pair.load("hgp16")
    code = pair.single.code
    pair.single.round_number = pair.window.round_number = 65534
    for number in range(12):
        beats = pair.single.syndrome_beats(*errors.measured_syndromes(code, errors.iid_errors(code.n, 0.02, rng),
                                                                      errors.iid_errors(code.n, 0.02, rng)))
        if number % 4 == 1:
            beats = beats[:-1]
        elif number % 4 == 2:
            beats = beats + [0]
        pair.round(beats, int(number % 4 == 3), PARAMETERS, rng)
    pair.load("hgp8")
    for _ in range(6):
        code = pair.single.code
        beats = pair.single.syndrome_beats(*errors.measured_syndromes(code, errors.iid_errors(code.n, 0.03, rng),
                                                                      errors.iid_errors(code.n, 0.03, rng)))
        pair.round(beats, 0, PARAMETERS, rng)
    # Six NO_CODE rounds, then twelve from 65534 wrapping through zero, then six
    assert pair.rounds == 24 and pair.window.round_number == (65534 + 12 + 6) % 65536 == 16


def test_single_shot_readouts_at_w1():
    rng = np.random.default_rng(7)
    pair = Lockstep("hgp16", readout=True)
    code = pair.single.code
    for shot in range(6):
        error = [np.zeros(code.n, np.uint8), np.zeros(code.n, np.uint8)]
        for _ in range(3):
            for lane in (0, 1):
                error[lane] ^= errors.iid_errors(code.n, 0.01, rng)
            pair.round(pair.single.syndrome_beats(*errors.measured_syndromes(code, *error)), 0, PARAMETERS, rng)
        if shot % 2:
            data = [rng.integers(0, 2, code.n).astype(np.uint8) for _ in (0, 1)]
        else:
            data = [random_stabilizer(code.hx, rng) ^ error[0], random_stabilizer(code.hz, rng) ^ error[1]]
        params = dict(PARAMETERS, flip_cap=12) if shot % 3 == 1 else PARAMETERS
        prediction = pair.round(pair.single.readout_beats(*data), 1, params, rng)
        assert prediction.readout and not pair.window.frame[0].any()
    print(f"readouts: {pair.rounds} rounds, {pair.cuts} cuts")


@pytest.mark.parametrize("name", ["hgp8", "random12-5"])
def test_single_shot_bp_rounds_at_w1(name):
    rng = np.random.default_rng(5)
    pair = Lockstep(name, with_bp=True, readout=True)
    code = pair.single.code
    data = [np.zeros(code.n, np.uint8), np.zeros(code.n, np.uint8)]
    seeded_rounds = 0
    for number in range(16):
        for lane in (0, 1):
            data[lane] ^= errors.iid_errors(code.n, 0.02, rng)
        beats = pair.single.syndrome_beats(*errors.measured_syndromes(code, *data))
        caps = [int(rng.integers(0, 3)), None] if number % 3 == 2 else None
        prediction = pair.round(beats, 0, BP_ON, rng, caps)
        seeded_rounds += sum(bool(lane.seed) for lane in prediction.lanes)
    readout = [random_stabilizer(code.hx, rng) ^ data[0], random_stabilizer(code.hz, rng) ^ data[1]]
    pair.round(pair.single.readout_beats(*readout), 1, BP_ON, rng)
    print(f"{name} BP rounds: {pair.rounds} rounds, {seeded_rounds} lane rounds seeded, {pair.cuts} cuts")
    assert seeded_rounds > 0


def test_window_plan_at_one_layer_is_ssf_plan():
    rng = np.random.default_rng(17)
    compared = 0
    for case in range(200):
        lane_tables = random_small_tables(rng)
        live = (rng.random(lane_tables.num_checks) < rng.uniform(0.1, 0.7)).astype(np.uint8)
        flip_cap = int(rng.choice([0, 1, 2, 1024]))
        expected = ssf.ssf_plan(lane_tables, live, flip_cap, check=True)
        plan = window.window_plan(lane_tables, live, flip_cap, check=True)
        assert plan.stop == expected.stop, f"case {case}"
        assert [(c.gen, c.mask, c.gain) for c in plan.commits] == [(c.gen, c.mask, c.gain) for c in expected.commits]
        assert all(plan.weight_at(k) == expected.weight_at(k) for k in range(plan.flips + 1))
        compared += plan.flips
    print(f"one-layer window plans equal SSF plans over {compared} flips")
    assert compared > 100


# Exhaustive window order


def brute_window(gens, checks, layers, flip_cap):
    # Every subset of every generator by exact fractions of the written order,
    # gains from the scores over the whole check matrix
    gens = np.asarray(gens, dtype=np.int64)
    checks = np.asarray(checks, dtype=np.int64)
    layers = np.array(layers, dtype=np.int64) % 2
    depth = layers.shape[0]
    flips = []

    def scores():
        return 2 * layers.sum(axis=0) - depth

    if not (scores() > 0).any():
        return flips, ssf.STOP_ZERO
    if flip_cap == 0:
        return flips, ssf.STOP_FLIP_CAP
    while True:
        values = scores()
        best = None
        for g in range(gens.shape[0]):
            support = np.flatnonzero(gens[g])
            for mask in range(1, 1 << len(support)):
                chosen = support[[(mask >> bit) & 1 == 1 for bit in range(len(support))]]
                toggled = checks[:, chosen].sum(axis=1) % 2 == 1
                gain = Fraction(int(values[toggled].sum()), depth)
                if gain > 0:
                    key = (gain / len(chosen), gain, -len(chosen), -g, -mask)
                    if best is None or key > best[0]:
                        best = (key, (g, mask, [int(q) for q in chosen]), toggled)
        if best is None:
            return flips, ssf.STOP_CONVERGED
        _, step, toggled = best
        layers[:, toggled] ^= 1
        flips.append(step)
        if not (scores() > 0).any():
            return flips, ssf.STOP_CONVERGED
        if len(flips) == flip_cap:
            return flips, ssf.STOP_FLIP_CAP


def random_small_tables(rng):
    while True:
        n = int(rng.integers(4, 12))
        gens = (rng.random((int(rng.integers(2, 6)), n)) < rng.uniform(0.2, 0.6)).astype(np.uint8)
        checks = (rng.random((int(rng.integers(3, 9)), n)) < rng.uniform(0.15, 0.5)).astype(np.uint8)
        try:
            return tables.lane_tables(gens, checks, n)
        except tables.CodeLimitError:
            continue


@pytest.mark.parametrize("depth", [1, 2, 3])
def test_window_order_against_exhaustive_search(depth):
    rng = np.random.default_rng(13 + depth)
    flips = ties = 0
    for case in range(150):
        lane_tables = random_small_tables(rng)
        layers = (rng.random((depth, lane_tables.num_checks)) < rng.uniform(0.2, 0.8)).astype(np.uint8)
        flip_cap = int(rng.choice([0, 1, 2, 4, 1024]))
        plan = window.window_plan(lane_tables, layers, flip_cap, check=True)
        expected, stop = brute_window(lane_tables.gens, lane_tables.checks, layers, flip_cap)
        found = [(commit.gen, commit.mask, commit.qubits) for commit in plan.commits]
        assert found == [tuple(step) for step in expected], f"case {case}"
        assert plan.stop == stop, f"case {case}"
        flips += plan.flips
        for k, commit in enumerate(plan.commits):
            # Count exact ties with a later generator, which the index broke
            rivals = [g for g in range(lane_tables.num_gens) if g > commit.gen and
                      any(set(commit.qubits) == set(np.flatnonzero(lane_tables.gens[g])[
                          [(mask >> bit) & 1 == 1 for bit in range(int(lane_tables.gens[g].sum()))]])
                          for mask in range(1, 1 << int(lane_tables.gens[g].sum())))]
            ties += bool(rivals)
    print(f"{depth} layers: {flips} flips matched, {ties} of them tied with a higher generator")
    assert flips > 50 and ties > 5


# Window rounds at W = 2


def syndrome_round(model, x_syndrome, z_syndrome=None):
    code = model.code
    z_syndrome = np.zeros(code.mx, np.uint8) if z_syndrome is None else z_syndrome
    return model.syndrome_beats(x_syndrome, z_syndrome)


def decode(model, x_syndrome, params=PARAMETERS, z_syndrome=None):
    prediction = model.predict(syndrome_round(model, x_syndrome, z_syndrome), 0, params)
    model.apply(prediction)
    return prediction


def test_first_round_after_a_clear_commits_nothing():
    model = window_model("hgp16", 2, readout=True)
    code = model.code
    error = one_hot(code.n, 100, 250)
    syndrome = errors.syndrome(code.hz, error)
    rng = np.random.default_rng(1)
    for clear in ("load", "command", "readout"):
        if clear == "command":
            model.clear_frame()
        elif clear == "readout":
            data = [error ^ random_stabilizer(code.hx, rng), np.zeros(code.n, np.uint8)]
            readout = model.predict(model.readout_beats(*data), 1, PARAMETERS)
            assert readout.window == 1 and readout.lanes[0].stop == ssf.STOP_ZERO
            model.apply(readout)
        assert not model.frame[0].any() and not model.previous[0].any()

        # The first round finds no check with score +1
        first = decode(model, syndrome)
        lane = first.lanes[0]
        assert first.window == 2 and lane.stop == ssf.STOP_ZERO and lane.flips == 0
        assert [user for _, user, _ in round_beats(first)] == [block.beat_user(block.BEAT_STATUS, 0),
                                                                block.beat_user(block.BEAT_STATUS, 1)]
        assert lane.layers_start[1].sum() == syndrome.sum() and not lane.layers_start[0].any()

        # The second commits both qubits
        second = decode(model, syndrome)
        assert second.lanes[0].stop == ssf.STOP_CONVERGED and sorted(second.lanes[0].qubits()) == [100, 250]
        print(f"after the {clear}: first round {ssf.STOP_NAMES[lane.stop]}, second round "
              f"{second.lanes[0].flips} flips")


def test_data_error_seen_twice_is_committed_in_the_second_round():
    model = window_model("hgp16", 2)
    code = model.code
    decode(model, np.zeros(code.mz, np.uint8))
    error = one_hot(code.n, 37)
    syndrome = errors.syndrome(code.hz, error)
    first = decode(model, syndrome)
    assert first.lanes[0].stop == ssf.STOP_ZERO and first.lanes[0].correction_beats() == []
    assert not model.frame[0].any()
    second = decode(model, syndrome)
    lane = second.lanes[0]
    assert lane.stop == ssf.STOP_CONVERGED and lane.qubits() == [37]
    assert lane.plan.commits[0].gain == syndrome.sum()
    assert lane.correction_beats() == block.correction_beats([37])
    assert np.array_equal(model.frame[0], error)
    third = decode(model, syndrome)
    assert third.lanes[0].stop == ssf.STOP_ZERO and not third.lanes[0].layers_start.any()

    # Single shot commits the same flip a round earlier
    single = window_model("hgp16", 1)
    assert decode(single, syndrome).lanes[0].qubits() == [37]


def test_measurement_error_in_one_round_commits_nothing():
    model = window_model("hgp16", 2)
    code = model.code
    zero = np.zeros(code.mz, np.uint8)
    decode(model, zero)
    decode(model, zero)
    for check in (40, 41):
        wrong = one_hot(code.mz, check)
        during = decode(model, wrong)
        after = decode(model, zero)
        for prediction in (during, after):
            lane = prediction.lanes[0]
            assert lane.stop == ssf.STOP_ZERO and lane.flips == 0
            assert lane.layers_start.sum() == 1
    assert not model.frame[0].any()

    # With a data error under it, the wrong check scores 0 and the flip stays right
    error = one_hot(code.n, 123)
    syndrome = errors.syndrome(code.hz, error)
    check = int(np.flatnonzero(syndrome)[0])
    decode(model, syndrome)
    lane = decode(model, syndrome ^ one_hot(code.mz, check)).lanes[0]
    assert lane.qubits() == [123] and lane.plan.commits[0].gain == syndrome.sum() - 1
    assert lane.stop == ssf.STOP_CONVERGED
    lane = decode(model, syndrome).lanes[0]
    assert lane.stop == ssf.STOP_ZERO and lane.layers_start.sum() == 1

    # Single shot flips a qubit for the lone wrong check, or leaves it unsatisfied
    single = window_model("hgp16", 1)
    lane = decode(single, one_hot(code.mz, 40)).lanes[0]
    assert lane.stop != ssf.STOP_ZERO


def test_data_error_split_across_two_rounds():
    # An error that strikes while the checks are measured shows on the checks
    # measured after it in one round and on all of them from the next
    model = window_model("hgp16", 2)
    code = model.code
    qubit = int(np.flatnonzero(code.hz.sum(axis=0) == 4)[0])
    full = errors.syndrome(code.hz, one_hot(code.n, qubit))
    partial = full.copy()
    partial[np.flatnonzero(full)[0]] = 0
    zero = np.zeros(code.mz, np.uint8)

    decode(model, zero)
    first = decode(model, partial)
    assert first.lanes[0].stop == ssf.STOP_ZERO and first.lanes[0].flips == 0
    second = decode(model, full)
    lane = second.lanes[0]
    assert lane.stop == ssf.STOP_CONVERGED and lane.qubits() == [qubit] and lane.plan.commits[0].gain == 3
    third = decode(model, full)
    assert third.lanes[0].stop == ssf.STOP_ZERO and not third.lanes[0].layers_start.any()
    assert np.array_equal(model.frame[0], one_hot(code.n, qubit))

    # Single shot acts on the partial syndrome at once
    single = window_model("hgp16", 1)
    decode(single, zero)
    early = decode(single, partial).lanes[0]
    assert early.qubits() == [qubit] and early.plan.commits[0].gain == 2


def test_exact_ties_go_to_the_lower_generator_and_mask():
    model = window_model("hgp16", 2)
    code = model.code
    lane_tables = model.tables[0]
    owners = [[g for g in range(lane_tables.num_gens) if q in lane_tables.gen_qubits[g]] for q in range(code.n)]
    degree = code.hz.sum(axis=0)

    # Two qubits of equal degree, with no check or generator in common
    first_qubit = 5
    second_qubit = next(q for q in range(code.n - 1, 0, -1) if degree[q] == degree[first_qubit]
                        and not (code.hz[:, q] & code.hz[:, first_qubit]).any()
                        and not set(owners[q]) & set(owners[first_qubit]))
    assert len(owners[first_qubit]) > 1 and len(owners[second_qubit]) > 1
    syndrome = errors.syndrome(code.hz, one_hot(code.n, first_qubit, second_qubit))
    decode(model, syndrome)
    lane = decode(model, syndrome).lanes[0]

    # The lower generator wins, then the other qubit's lowest generator
    lowest = min(owners[first_qubit] + owners[second_qubit])
    leader = first_qubit if lowest in owners[first_qubit] else second_qubit
    other = second_qubit if leader == first_qubit else first_qubit
    expected = [(lowest, leader), (min(owners[other]), other)]
    assert [(commit.gen, commit.qubits[0]) for commit in lane.plan.commits] == expected
    for commit in lane.plan.commits:
        slot = lane_tables.gen_qubits[commit.gen].index(commit.qubits[0])
        assert commit.mask == 1 << slot and commit.gain == degree[first_qubit] and len(commit.qubits) == 1
    print(f"qubits {first_qubit} and {second_qubit} in generators {owners[first_qubit]} and "
          f"{owners[second_qubit]}: commits {[(commit.gen, commit.mask) for commit in lane.plan.commits]}")


def test_positive_count_not_live_weight_decides_zero_and_cuts():
    model = window_model("hgp16", 2)
    code = model.code
    a, b = one_hot(code.mz, 3), one_hot(code.mz, 8)
    decode(model, a)
    prediction = decode(model, b)
    lane = prediction.lanes[0]
    assert lane.stop == ssf.STOP_ZERO and lane.layers_start[1].sum() == 1
    assert not prediction.cut(0, 0, 0) and lane.plan.weight_at(0) == 0


def separate_qubits(code, lane_tables, count):
    # Qubits with no check or generator in common
    chosen = []
    for q in range(0, code.n, 7):
        gens = {g for g in range(lane_tables.num_gens) if q in lane_tables.gen_qubits[g]}
        if all(not (code.hz[:, q] & code.hz[:, other]).any() and not gens & used for other, used in chosen):
            chosen.append((q, gens))
        if len(chosen) == count:
            return [q for q, _ in chosen]
    raise AssertionError("no separate qubits")


def commits_of(lane):
    return [(commit.gen, commit.mask) for commit in lane.plan.commits]


def test_flip_cap_and_deadline_cuts_then_the_next_rounds():
    # A cut leaves both layers equal, so the next round on the same syndrome
    # makes exactly the flips that the cut left out
    model = window_model("hgp16", 2)
    code = model.code
    error = one_hot(code.n, *separate_qubits(code, model.tables[0], 5))
    syndrome = errors.syndrome(code.hz, error)
    decode(model, syndrome)
    whole = model.predict(syndrome_round(model, syndrome), 0, PARAMETERS).lanes[0]
    assert whole.stop == ssf.STOP_CONVERGED and whole.flips >= 3
    flips = whole.flips

    # Flip cap of one, then the next round finishes the work
    capped = decode(model, syndrome, dict(PARAMETERS, flip_cap=1))
    lane = capped.lanes[0]
    assert lane.stop == ssf.STOP_FLIP_CAP and commits_of(lane) == commits_of(whole)[:1]
    assert capped.cut(0, 0, 0) and not capped.cut(0, 1, 0)
    left = lane.plan.layers_at(1)
    assert np.array_equal(left[0], left[1])
    following = model.predict(syndrome_round(model, syndrome), 0, PARAMETERS)
    assert np.array_equal(following.lanes[0].layers_start, left)
    model.apply(following)
    assert commits_of(following.lanes[0]) == commits_of(whole)[1:]
    assert following.lanes[0].stop == ssf.STOP_CONVERGED

    # Deadline cut after each allowed flip count
    for k in range(flips):
        model.clear_frame()
        decode(model, syndrome)
        full = model.predict(syndrome_round(model, syndrome), 0, PARAMETERS)
        assert [full.cut(0, count, 0) for count in range(flips + 1)] == [True] * flips + [False]
        assert full.status_fields(0, k, ssf.STOP_DEADLINE)["flips"] == k
        assert full.lanes[0].correction_beats(k) == [beat for commit in whole.plan.commits[:k]
                                                     for beat in block.correction_beats(commit.qubits)]
        model.apply(full, flips=(k, 0))
        assert model.frame[0].sum() == sum(len(commit.qubits) for commit in whole.plan.commits[:k])
        following = model.predict(syndrome_round(model, syndrome), 0, PARAMETERS)
        assert np.array_equal(following.lanes[0].layers_start, np.stack([whole.plan.live_at(k)] * 2))
        model.apply(following)
        assert commits_of(following.lanes[0]) == commits_of(whole)[k:]
    print(f"{flips} flips: cap after one and deadline cuts after 0 to {flips - 1}, each finished by the next round")


def test_framing_and_no_code_rounds_add_no_layer():
    model = window_model("hgp16", 2, readout=True)
    twin = window_model("hgp16", 2, readout=True)
    code = model.code
    rng = np.random.default_rng(12)
    error = np.zeros(code.n, np.uint8)
    undecoded = 0
    for number in range(12):
        error ^= errors.iid_errors(code.n, 0.004, rng)
        beats = syndrome_round(model, errors.syndrome(code.hz, error) ^ errors.measurement_errors(code.mz, 0.01, rng))

        # Short round, then a readout of the wrong length, with a pending W
        if number % 3 == 1:
            previous = [layer.copy() for layer in model.previous]
            frames = [frame.copy() for frame in model.frame]
            assert model.write_window(1)
            for bad, tuser in ((beats[:-1], 0), (beats + [0], 1)):
                answer = model.predict(bad, tuser, PARAMETERS)
                assert answer.kind == block.KIND_FRAMING
                assert [lane.stop for lane in answer.lanes] == [ssf.STOP_FRAMING] * 2
                model.apply(answer)
                twin.round_number += 1
                undecoded += 1
            assert (model.window_effective, model.window_pending) == (2, 1)
            assert model.write_window(2)
            assert all(np.array_equal(a, b) for a, b in zip(previous, model.previous))
            assert all(np.array_equal(a, b) for a, b in zip(frames, model.frame))

        one = model.predict(beats, 0, PARAMETERS)
        other = twin.predict(beats, 0, PARAMETERS)
        assert round_beats(one) == round_beats(other)
        model.apply(one)
        twin.apply(other)
    assert any(model.frame[0]) and np.array_equal(model.frame[0], twin.frame[0])

    # A round without a valid code changes nothing either
    model.reset()
    assert model.write_window(2) and model.window_effective == 1
    previous = [layer.copy() for layer in model.previous]
    answer = model.predict(beats, 0, PARAMETERS)
    assert answer.kind == block.KIND_NO_CODE and answer.lanes[0].stop == ssf.STOP_NO_CODE
    model.apply(answer)
    assert model.window_effective == 1 and np.array_equal(model.frame[0], twin.frame[0])
    assert all(np.array_equal(a, b) for a, b in zip(previous, model.previous))
    print(f"{undecoded} framing rounds between 12 decoded rounds, frames equal")


def test_readout_framing_error_leaves_the_layers_for_the_next_shot():
    model = window_model("hgp16", 2, readout=True)
    code = model.code
    syndrome = errors.syndrome(code.hz, one_hot(code.n, 77))
    decode(model, syndrome)
    decode(model, syndrome)
    assert model.frame[0][77] == 1
    wrong = model.readout_beats(np.zeros(code.n, np.uint8), np.zeros(code.n, np.uint8))[:-1]
    answer = model.predict(wrong, 1, PARAMETERS)
    assert answer.kind == block.KIND_FRAMING
    model.apply(answer)
    assert model.frame[0][77] == 1 and np.array_equal(model.previous[0], syndrome)

    # Without the clear, round 1 of the next shot pairs with the last round
    following = model.predict(syndrome_round(model, np.zeros(code.mz, np.uint8)), 0, PARAMETERS)
    lane = following.lanes[0]
    assert np.array_equal(lane.layers_start[0], np.zeros(code.mz, np.uint8))
    assert np.array_equal(lane.layers_start[1], syndrome)
    assert lane.stop == ssf.STOP_ZERO

    # With the clear command it is a first round
    model.clear_frame()
    lane = model.predict(syndrome_round(model, syndrome), 0, PARAMETERS).lanes[0]
    assert not lane.layers_start[0].any() and lane.stop == ssf.STOP_ZERO


def test_window_register():
    model = window.WindowBlockModel(512, 256, 24, readout=True, max_logicals=64)
    assert (model.window_pending, model.window_effective) == (1, 1)
    assert not model.write_window(0) and not model.write_window(3)
    assert model.window_pending == 1
    assert model.write_window(2) and (model.window_pending, model.window_effective) == (2, 1)
    assert not model.write_window(3) and model.window_pending == 2
    # Only bits [1:0] hold the value
    assert model.write_window(0x101) and model.window_pending == 1
    assert model.write_window(0x6) and model.window_pending == 2

    # A load applies the pending value
    model.load_code(codes.named_code("hgp8"), None, operators("hgp8"))
    assert model.window_effective == 2
    code = model.code
    rng = np.random.default_rng(3)
    assert model.write_window(1) and model.window_effective == 2
    for _ in range(3):
        prediction = model.predict(model.syndrome_beats(*errors.measured_syndromes(
            code, errors.iid_errors(code.n, 0.02, rng), errors.iid_errors(code.n, 0.02, rng))), 0, PARAMETERS)
        assert prediction.window == 2 and prediction.lanes[1].layers_start.shape[0] == 2
        model.apply(prediction)
    assert model.window_effective == 2

    # A decoded readout applies it at its end, after decoding at W = 1
    data = [rng.integers(0, 2, code.n).astype(np.uint8) for _ in (0, 1)]
    readout = model.predict(model.readout_beats(*data), 1, PARAMETERS)
    assert readout.window == 1 and readout.lanes[0].layers_start.shape[0] == 1
    model.apply(readout)
    assert model.window_effective == 1 and not model.frame[0].any() and not model.previous[1].any()

    # The clear command applies it, and reset returns both to 1
    assert model.write_window(2)
    model.clear_frame()
    assert model.window_effective == 2
    model.reset()
    assert (model.window_pending, model.window_effective) == (1, 1)

    # Without the window, 2 is refused
    lean = window.WindowBlockModel(512, 256, 24, has_window=False)
    assert not lean.write_window(2) and lean.write_window(1)
    lean.load_code(codes.named_code("hgp8"))
    assert lean.window_effective == 1


def test_bp_takes_the_positive_checks_and_seeds_both_layers():
    calls = []

    def spy(tables_of_lane, live, *arguments, **keywords):
        calls.append(np.array(live))
        return bp.bp_run(tables_of_lane, live, *arguments, **keywords)

    code = named("hgp8")
    error = one_hot(code.n, 40)
    syndrome = errors.syndrome(code.hz, error)
    wrong = one_hot(code.mz, int(np.flatnonzero(syndrome == 0)[0]))
    for choice in (window.BP_POSITIVE, window.BP_NEWER):
        model = window_model("hgp8", 2, with_bp=True, bp_choice=choice)
        model.bp_runner = spy
        calls.clear()

        # No check with score +1: ZERO, and BP does not run
        first = decode(model, syndrome, BP_ON)
        assert calls == [] and first.lanes[0].stop == ssf.STOP_ZERO and first.lanes[0].bp_iterations == 0

        # BP sees the positive checks, or the newer layer
        second = model.predict(syndrome_round(model, syndrome ^ wrong), 0, BP_ON)
        lane = second.lanes[0]
        expected = syndrome if choice == window.BP_POSITIVE else syndrome ^ wrong
        assert len(calls) == 1 and np.array_equal(calls[0], expected)
        seeded = window.seed_layers(model.tables[0], lane.layers_start, lane.seed)
        assert np.array_equal(lane.plan.layers_start, seeded)
        for q in lane.seed:
            assert q in lane.qubits()
        assert lane.layers_at(0, 0).tolist() == lane.layers_start.tolist()
        model.apply(second)
        print(f"{choice}: seed {lane.seed}, SSF flips {[c.qubits for c in lane.plan.commits]}, stop "
              f"{ssf.STOP_NAMES[lane.stop]}")
        assert sorted(lane.qubits()) == [40] or gf2.RowSpace(code.hx).contains(
            model.frame[0] ^ error)[0]


# Invariants on random runs


def check_plan_invariants(model, lane, prediction, seen):
    lane_prediction = prediction.lanes[lane]
    plan = lane_prediction.plan
    lane_tables = model.tables[lane]
    depth = plan.depth

    # Invariant 1: every layer moves with H times the flips
    frame_change = np.zeros(lane_tables.n, np.uint8)
    for k in range(plan.flips + 1):
        if k:
            frame_change[plan.commits[k - 1].qubits] ^= 1
        expected = plan.layers_start ^ errors.syndrome(lane_tables.checks, frame_change)[None, :]
        assert np.array_equal(plan.layers_at(k), expected)

    # Invariant 2: the positive count falls by exactly the gain
    for k, commit in enumerate(plan.commits, start=1):
        assert commit.gain > 0
        assert plan.weight_at(k - 1) - plan.weight_at(k) == commit.gain
        assert plan.window_weight_at(k - 1) - plan.window_weight_at(k) == depth * commit.gain
        if plan.live_at(k).sum() > plan.live_at(k - 1).sum():
            seen["live_rises"] += 1
    assert plan.flips <= plan.weight_at(0)

    # Invariant 3: each epoch scores the generators next to the changed checks, once each
    assert plan.epochs is not None
    if plan.weight_at(0) and lane_prediction.flip_cap:
        walked = set()
        for c in np.flatnonzero(plan.positive_at(0)):
            walked.update(lane_tables.check_gens[c])
        assert plan.epochs[0].tolist() == sorted(walked)
        for index, commit in enumerate(plan.commits[:len(plan.epochs) - 1]):
            affected = set()
            for c in commit.checks:
                affected.update(lane_tables.check_gens[c])
            epoch = plan.epochs[index + 1].tolist()
            assert epoch == sorted(affected) and len(set(epoch)) == len(epoch)
            seen["epochs"] += 1


@pytest.mark.parametrize("with_bp", [False, True])
def test_invariants_on_random_window_runs(with_bp):
    name = "hgp8" if with_bp else "hgp16"
    model = window_model(name, 2, with_bp=with_bp, readout=True)
    code = model.code
    rng = np.random.default_rng(60 + with_bp)
    seen = {"cuts": 0, "seed_cuts": 0, "live_rises": 0, "epochs": 0, "flips": 0, "framing": 0, "stops": set()}
    data = [np.zeros(code.n, np.uint8), np.zeros(code.n, np.uint8)]
    base = BP_ON if with_bp else BP_OFF
    for number in range(60):
        for lane in (0, 1):
            data[lane] ^= errors.iid_errors(code.n, 0.01, rng)
        flips = [errors.measurement_errors(code.mz, 0.02, rng), errors.measurement_errors(code.mx, 0.02, rng)]
        beats = model.syndrome_beats(*errors.measured_syndromes(code, *data, *flips))
        tuser = 0
        if number % 11 == 5:
            beats = beats[:-1]
        elif number % 11 == 10:
            beats = model.readout_beats(random_stabilizer(code.hx, rng) ^ data[0],
                                        random_stabilizer(code.hz, rng) ^ data[1])
            tuser = 1
            data = [np.zeros(code.n, np.uint8), np.zeros(code.n, np.uint8)]
        params = dict(base, flip_cap=int(rng.choice([1, 2, 1024, 1024])))
        caps = [int(rng.integers(0, 3)), None] if with_bp and number % 4 == 3 else None
        prediction = model.predict(beats, tuser, params, caps)
        if prediction.kind == block.KIND_FRAMING:
            seen["framing"] += 1
            model.apply(prediction)
            continue
        cuts = [None, None]
        for lane in (0, 1):
            lane_prediction = prediction.lanes[lane]
            seen["stops"].add(lane_prediction.stop)
            seen["flips"] += lane_prediction.flips
            check_plan_invariants(model, lane, prediction, seen)
            allowed = [(k, s) for s in range(len(lane_prediction.seed) + 1) for k in range(lane_prediction.flips + 1)
                       if prediction.cut(lane, k, s)]
            if allowed and rng.random() < 0.4:
                cuts[lane] = allowed[int(rng.integers(len(allowed)))]
                seen["cuts"] += 1
                seen["seed_cuts"] += cuts[lane][1] < len(lane_prediction.seed)
        flips = tuple(None if cut is None else cut[0] for cut in cuts)
        seeded = tuple(None if cut is None else cut[1] for cut in cuts)
        # The model checks both layers against the frame as it applies the round
        model.apply(prediction, flips, seeded)
        if number == 30:
            model.clear_frame()
            data = [np.zeros(code.n, np.uint8), np.zeros(code.n, np.uint8)]
    print(f"{name} W = 2 BP {'on' if with_bp else 'off'}: {seen['flips']} flips, {seen['epochs']} epochs checked, "
          f"{seen['cuts']} cuts ({seen['seed_cuts']} inside a seed), {seen['framing']} framing rounds, "
          f"{seen['live_rises']} commits that raised the live weight, stops "
          f"{sorted(ssf.STOP_NAMES[stop] for stop in seen['stops'])}")
    assert seen["flips"] > 20 and seen["cuts"] > 5 and seen["epochs"] > 10
    assert ssf.STOP_FLIP_CAP in seen["stops"] and ssf.STOP_ZERO in seen["stops"]


# Three-layer variant and the study


def test_three_layers_commit_once_three_rounds_are_held():
    code = named("hgp8")
    lane_tables = tables.lane_tables(*code.lane_matrices(0), code.n)
    error = one_hot(code.n, 11)
    syndrome = errors.syndrome(code.hz, error)
    syndromes = np.tile(syndrome, (1, 4, 1))
    data = error[None, :]
    for depth, committed in ((1, 0), (2, 1), (3, 2)):
        trace = []
        corrected = window_study.run_lane(lane_tables, syndromes, data, depth, trace=trace)
        assert [number for number, flips in trace if flips] == [committed]
        assert not corrected[0].any() or gf2.RowSpace(code.hx).contains(corrected)[0]
    layers = np.stack([syndrome, syndrome, np.zeros_like(syndrome)])
    plan = window.window_plan(lane_tables, layers, 1024, check=True)
    # Two of three layers give each check a score of 1/3
    assert plan.flips == 1 and plan.commits[0].gain == Fraction(int(syndrome.sum()), 3)


def test_study_lanes_match_the_block_model():
    # The study's batched lane loop against the block model, frame by frame
    code = codes.named_code("hgp8")
    lane_tables = [tables.lane_tables(*code.lane_matrices(lane), code.n) for lane in (0, 1)]
    shots = noise.circuit_shots(code, 4, 0.004, 5, 9)
    settings = [(1, None), (2, None), (1, window.BP_POSITIVE), (2, window.BP_POSITIVE), (2, window.BP_NEWER)]
    for length, choice in settings:
        corrected = [window_study.run_lane(lane_tables[lane], shots[lane].syndromes, shots[lane].data, length,
                                           compiled("hgp8")[lane] if choice else None, choice or window.BP_POSITIVE,
                                           check=True) for lane in (0, 1)]
        model = window_model("hgp8", length, choice is not None, readout=True,
                             bp_choice=choice or window.BP_POSITIVE)
        for shot in range(5):
            for beats, tuser in noise.shot_frames(shots, shot):
                prediction = model.predict(beats, tuser, BP_ON if choice else BP_OFF)
                if tuser:
                    for lane in (0, 1):
                        expected = (operators("hgp8")[lane].astype(np.int64) @ corrected[lane][shot]) & 1
                        assert np.array_equal(prediction.lanes[lane].parity(), expected)
                model.apply(prediction)
    print("study lane loop equals the block model at W = 1 and 2, BP off and on with both syndromes")


def test_study_script_runs():
    script = os.path.join(os.path.dirname(window_study.__file__), "window_study.py")
    result = subprocess.run([sys.executable, script, "--shots", "3", "--processes", "1", "--chunk", "3",
                             "--rates", "0.002", "--bp", "off"],
                            capture_output=True, text=True, timeout=300)
    print(result.stdout[-1500:])
    assert result.returncode in (0, 2), result.stderr[-2000:]
    lines = result.stdout.splitlines()
    assert any(line.startswith("task 2/2") for line in lines)
    rows = [line.split() for line in lines if line.strip().startswith("0.2000%")]
    assert [row[1:3] for row in rows] == [["1", "off"], ["2", "off"], ["3", "off"]]
    assert all(0 <= int(row[5]) <= 3 for row in rows)
