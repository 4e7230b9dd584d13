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
    code = codes.named_code(name)
    return tuple(bp_schedule.compile_schedule(tables.lane_tables(*code.lane_matrices(lane), code.n), 512, seed=lane,
                                              search_time=2) for lane in (0, 1))


@functools.lru_cache(maxsize=None)
def operators(name):
    return gf2.logical_operators(codes.named_code(name))


def window_model(name="hgp8", length=1, with_bp=False, readout=False):
    model = window.WindowBlockModel(512, 256, 24, readout=readout, max_logicals=64 if readout else 0, check=True)
    assert model.write_window(length)
    model.load_code(codes.named_code(name), compiled(name) if with_bp else None,
                    operators(name) if readout else None)
    assert model.window == length
    return model


def random_stabilizer(generators, rng):
    pick = rng.integers(0, 2, generators.shape[0])
    return ((pick @ generators.astype(np.int64)) & 1).astype(np.uint8)


# Single shot through the window path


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
            model.load_code(codes.named_code(name), compiled(name) if with_bp else None,
                            operators(name) if readout else None)

    def clear(self):
        self.single.clear_frame()
        self.window.clear_frame()

    def frames_equal(self):
        return all(np.array_equal(a, b) for a, b in zip(self.single.frame, self.window.frame))

    def round(self, beats, tuser, params, rng, bp_caps=None):
        first = self.single.predict(beats, tuser, params, bp_caps)
        second = self.window.predict(beats, tuser, params, bp_caps)
        assert second.window == 1
        assert (first.number, first.kind, first.deadline, first.cut_stop) == \
               (second.number, second.kind, second.deadline, second.cut_stop)
        assert window.output_beats(first) == window.output_beats(second)

        # Compare every cut that the rules allow, and the rules themselves
        allowed = [[], []]
        for lane in (0, 1):
            one, other = first.lanes[lane], second.lanes[lane]
            assert (one.flips, one.stop, one.seed, one.bp_iterations) == \
                   (other.flips, other.stop, other.seed, other.bp_iterations)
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
                assert window.output_beats(first, cuts) == window.output_beats(second, cuts)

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


def test_single_shot_rounds_at_w1():
    # Persistent data errors with measurement errors, random flip caps and cuts
    rng = np.random.default_rng(21)
    pair = Lockstep("hgp16")
    code = pair.single.code
    data = [np.zeros(code.n, np.uint8), np.zeros(code.n, np.uint8)]
    for number in range(40):
        for lane in (0, 1):
            data[lane] ^= errors.iid_errors(code.n, 0.006, rng)
        flips = [errors.measurement_errors(code.mz, 0.01, rng), errors.measurement_errors(code.mx, 0.01, rng)]
        beats = pair.single.syndrome_beats(*errors.measured_syndromes(code, data[0], data[1], *flips))
        pair.round(beats, 0, dict(PARAMETERS, flip_cap=int(rng.choice([0, 1, 2, 3, 1024]))), rng)
        if number == 25:
            pair.clear()
    print(f"hgp16: {pair.rounds} rounds, {pair.cuts} cuts, equal at W = 1")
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


def test_single_shot_bp_rounds_at_w1():
    rng = np.random.default_rng(5)
    pair = Lockstep("hgp8", with_bp=True, readout=True)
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
    print(f"BP rounds: {pair.rounds} rounds, {seeded_rounds} lane rounds seeded, {pair.cuts} cuts")
    assert seeded_rounds > 0


# Exhaustive window order


def brute_window(gens, checks, layers, flip_cap):
    # Every data subset of every layer and every adjacent pair of every check,
    # ordered by exact fractions, against the whole check matrix
    gens = np.asarray(gens, dtype=np.int64)
    checks = np.asarray(checks, dtype=np.int64)
    layers = np.array(layers, dtype=np.int64) % 2
    count = layers.shape[0]
    steps = []
    if not layers.any():
        return steps, ssf.STOP_ZERO
    if flip_cap == 0:
        return steps, ssf.STOP_FLIP_CAP
    while True:
        best = None
        for layer in range(count):
            for g in range(gens.shape[0]):
                support = np.flatnonzero(gens[g])
                for mask in range(1, 1 << len(support)):
                    chosen = support[[(mask >> bit) & 1 == 1 for bit in range(len(support))]]
                    toggled = checks[:, chosen].sum(axis=1) % 2
                    gain = int(layers[layer].sum() - (layers[layer] ^ toggled).sum())
                    if gain > 0:
                        key = (Fraction(gain, len(chosen)), gain, -len(chosen), 1, -layer, -g, -mask)
                        if best is None or key > best[0]:
                            best = (key, ("data", layer, g, mask, [int(q) for q in chosen]), layer, toggled)
        for layer in range(count - 1):
            for c in range(checks.shape[0]):
                if layers[layer, c] and layers[layer + 1, c]:
                    key = (Fraction(2, 1), 2, -1, 0, -layer, -c, 0)
                    if best is None or key > best[0]:
                        best = (key, ("measurement", layer, c, 0, []), layer, c)
        if best is None:
            return steps, ssf.STOP_CONVERGED
        _, step, layer, change = best
        if step[0] == "data":
            layers[layer] ^= change
        else:
            layers[layer, change] ^= 1
            layers[layer + 1, change] ^= 1
        steps.append(step)
        if not layers.any():
            return steps, ssf.STOP_CONVERGED
        if len(steps) == flip_cap:
            return steps, ssf.STOP_FLIP_CAP


def exhaustive_start(lane_tables, layers):
    # A round start whose carried list holds every set bit of the older layers
    count = layers.shape[0]
    carried = {(layer, int(c)) for layer in range(count - 1) for c in np.flatnonzero(layers[layer])}
    return window.RoundStart(layers=layers, measured=np.zeros(layers.shape[1], np.uint8), window=count, moved=0,
                             retired=False, retire_changed=[], carried=carried,
                             entries=window.fresh_entries(count, lane_tables.num_gens))


def random_small_tables(rng):
    while True:
        n = int(rng.integers(4, 12))
        gens = (rng.random((int(rng.integers(2, 6)), n)) < rng.uniform(0.2, 0.6)).astype(np.uint8)
        checks = (rng.random((int(rng.integers(3, 9)), n)) < rng.uniform(0.15, 0.5)).astype(np.uint8)
        try:
            return tables.lane_tables(gens, checks, n)
        except tables.CodeLimitError:
            continue


def test_window_order_against_exhaustive_search():
    rng = np.random.default_rng(13)
    steps = {window.DATA: 0, window.MEASUREMENT: 0}
    for case in range(150):
        lane_tables = random_small_tables(rng)
        count = int(rng.integers(1, 4))
        layers = (rng.random((count, lane_tables.num_checks)) < rng.uniform(0.1, 0.6)).astype(np.uint8)
        flip_cap = int(rng.choice([0, 1, 2, 4, 1024]))
        plan = window.window_plan(lane_tables, exhaustive_start(lane_tables, layers), layers, flip_cap, check=True)
        expected, stop = brute_window(lane_tables.gens, lane_tables.checks, layers, flip_cap)
        found = [(step.kind, step.layer, step.index, step.mask, step.qubits) for step in plan.commits]
        assert found == [tuple(step) for step in expected], f"case {case}"
        assert plan.stop == stop
        weight = plan.start_weight
        for i, step in enumerate(plan.commits, start=1):
            assert step.gain > 0 and plan.weight_at(i) == weight - step.gain
            weight = plan.weight_at(i)
            steps[step.kind] += 1
        assert plan.steps <= plan.start_weight
    print(f"exhaustive order: {steps[window.DATA]} data and {steps[window.MEASUREMENT]} measurement steps matched")
    assert steps[window.MEASUREMENT] > 20


def test_data_flip_wins_the_tie_with_a_measurement_flip():
    # Qubit 0 clears checks 0 and 1 (gain 2, one qubit), as the measurement
    # flip of check 2 does; qubit 1 would raise the weight
    lane_tables = tables.lane_tables([[1, 0], [0, 1]], [[1, 0], [1, 0], [0, 1], [0, 1], [0, 1]], 2)
    layers = np.array([[1, 1, 1, 0, 0], [0, 0, 1, 0, 0]], dtype=np.uint8)
    plan = window.window_plan(lane_tables, exhaustive_start(lane_tables, layers), layers, 1024, check=True)
    assert [(step.kind, step.layer, step.index) for step in plan.commits] == \
        [(window.DATA, 0, 0), (window.MEASUREMENT, 0, 2)]
    assert window.MEASUREMENT_RANK == ssf.RANK[2 + 16, 1]
    # The older pair goes first among measurement flips
    layers = np.array([[0, 0, 1, 0, 0], [0, 0, 1, 1, 0], [0, 0, 0, 1, 0]], dtype=np.uint8)
    plan = window.window_plan(lane_tables, exhaustive_start(lane_tables, layers), layers, 1, check=True)
    assert [(step.kind, step.layer, step.index) for step in plan.commits] == [(window.MEASUREMENT, 0, 2)]
    assert plan.stop == ssf.STOP_FLIP_CAP


# Window rounds


def lane_layers(model, lane):
    return model.windows[lane].layers


def test_round_start_and_retirement():
    model = window_model("hgp8", 3)
    code = model.code
    rng = np.random.default_rng(2)
    measured = [(rng.random(code.mz) < 0.2).astype(np.uint8) for _ in range(5)]
    previous = np.zeros(code.mz, np.uint8)
    for number in range(5):
        beats = model.syndrome_beats(measured[number], np.zeros(code.mx, np.uint8))
        before = lane_layers(model, 0).copy()
        prediction = model.predict(beats, 0, dict(PARAMETERS, flip_cap=0))
        start = prediction.lanes[0].outcome.start
        expected = list(before)
        moved = 0
        if len(expected) == 3:
            moved = int(expected[0].sum())
            expected = expected[1:]
            expected[0] = expected[0] ^ before[0]
        expected.append(measured[number] ^ previous)
        assert np.array_equal(start.layers, np.array(expected))
        assert start.moved == moved and start.retired == (number >= 3)
        fields = prediction.window_fields(0)
        assert fields == {"round": number, "measurement_flips": 0, "moved": moved,
                          "weight": int(np.array(expected).sum()), "layers": min(number + 1, 3)}
        assert prediction.lanes[0].stop == (ssf.STOP_FLIP_CAP if np.array(expected).any() else ssf.STOP_ZERO)
        model.apply(prediction)
        previous = measured[number]
        assert np.array_equal(np.bitwise_xor.reduce(lane_layers(model, 0), axis=0), measured[number])
    print(f"retired layers moved {prediction.window_fields(0)['moved']} bits in the last round")


@pytest.mark.parametrize("length", [2, 3])
def test_measurement_error_takes_one_measurement_flip(length):
    model = window_model("hgp16", length)
    code = model.code
    error = np.zeros(code.n, np.uint8)
    error[123] = 1
    clean = errors.syndrome(code.hz, error)
    wrong = clean.copy()
    wrong[40] ^= 1
    zero = np.zeros(code.mx, np.uint8)
    first = model.predict(model.syndrome_beats(wrong, zero), 0, PARAMETERS)
    model.apply(first)
    lane = first.lanes[0]
    assert lane.flips == 1 and lane.measurement_flips == 0 and lane.plan.commits[0].qubits == [123]
    assert lane.stop == ssf.STOP_CONVERGED or lane.plan.weight_at(1) == 1
    second = model.predict(model.syndrome_beats(clean, zero), 0, PARAMETERS)
    lane = second.lanes[0]
    assert [(step.kind, step.layer, step.index) for step in lane.plan.commits] == [(window.MEASUREMENT, 0, 40)]
    assert lane.stop == ssf.STOP_CONVERGED and lane.correction_beats() == []
    assert second.status_fields(0)["flips"] == 0
    assert second.window_fields(0) == {"round": 1, "measurement_flips": 1, "moved": 0, "weight": 0, "layers": 2}
    model.apply(second)
    assert model.frame[0].tolist() == error.tolist()
    assert model.windows[0].weight == 0

    # At W = 1 the wrong check is a lone bit that no flip lowers
    single = window_model("hgp16", 1)
    prediction = single.predict(single.syndrome_beats(wrong, zero), 0, PARAMETERS)
    assert prediction.lanes[0].plan.weight_at(prediction.lanes[0].plan.steps) == 1


def test_flip_cap_counts_both_kinds():
    model = window_model("hgp16", 2)
    code = model.code
    zero = np.zeros(code.mx, np.uint8)
    wrong = np.zeros(code.mz, np.uint8)
    wrong[[7, 90]] = 1
    model.apply(model.predict(model.syndrome_beats(wrong, zero), 0, PARAMETERS))
    error = np.zeros(code.n, np.uint8)
    error[300] = 1
    prediction = model.predict(model.syndrome_beats(errors.syndrome(code.hz, error), zero), 0,
                               dict(PARAMETERS, flip_cap=2))
    lane = prediction.lanes[0]
    assert lane.stop == ssf.STOP_FLIP_CAP and lane.plan.steps == 2
    assert (lane.flips, lane.measurement_flips) == (1, 1)
    assert lane.plan.commits[0].kind == window.DATA and lane.plan.commits[0].qubits == [300]
    assert prediction.status_fields(0)["flips"] == 1 and prediction.window_fields(0)["measurement_flips"] == 1


def window_round_beats(model, rng, p, q):
    code = model.code
    data = model._data
    for lane in (0, 1):
        data[lane] ^= errors.iid_errors(code.n, p, rng)
    flips = [errors.measurement_errors(code.mz, q, rng), errors.measurement_errors(code.mx, q, rng)]
    return model.syndrome_beats(*errors.measured_syndromes(code, data[0], data[1], *flips))


@pytest.mark.parametrize("length", [2, 3])
def test_cuts_stops_and_undecoded_rounds_keep_the_window_exact(length):
    # Deadline cuts at random allowed points, flip caps, framing rounds and
    # clears, with every selection checked against a full rescore
    model = window_model("hgp16", length)
    model._data = [np.zeros(model.code.n, np.uint8), np.zeros(model.code.n, np.uint8)]
    rng = np.random.default_rng(30 + length)
    seen = {"cut": 0, "framing": 0, "measurement": 0, "stops": set()}
    for number in range(36):
        beats = window_round_beats(model, rng, 0.004, 0.01)
        if number % 9 == 4:
            beats = beats[:-1]
        tuser = int(number % 9 == 5)
        if tuser:
            beats = [0] * model.expected_beats(0)
        prediction = model.predict(beats, tuser, dict(PARAMETERS, flip_cap=int(rng.choice([1, 2, 1024]))))
        if prediction.kind != block.KIND_DECODE:
            seen["framing"] += 1
            fields = prediction.window_fields(0)
            assert fields["measurement_flips"] == 0 and fields["moved"] == 0
            assert fields["weight"] == model.windows[0].weight and fields["layers"] == model.windows[0].count
            before = [lane_window.layers.copy() for lane_window in model.windows]
            model.apply(prediction)
            assert all(np.array_equal(a, w.layers) for a, w in zip(before, model.windows))
            continue
        cut = [None, None]
        for lane in (0, 1):
            lane_prediction = prediction.lanes[lane]
            seen["stops"].add(lane_prediction.stop)
            seen["measurement"] += lane_prediction.measurement_flips
            plan = lane_prediction.plan
            allowed = []
            for i in range(plan.steps + 1):
                k, m = plan.counts(i)
                expected = plan.weight_at(i) > 0 and (i < plan.steps or lane_prediction.stop == ssf.STOP_CONVERGED)
                assert prediction.cut(lane, k, m=m) == expected
                if expected:
                    allowed.append((k, m))
            if allowed and rng.random() < 0.4:
                cut[lane] = allowed[int(rng.integers(len(allowed)))]
                seen["cut"] += 1
        flips = tuple(None if item is None else item[0] for item in cut)
        measurement = tuple(None if item is None else item[1] for item in cut)
        frames = [frame.copy() for frame in model.frame]
        model.apply(prediction, flips, measurement_flips=measurement)
        for lane in (0, 1):
            lane_prediction = prediction.lanes[lane]
            k, m = (None, None) if cut[lane] is None else cut[lane]
            toggled = frames[lane].copy()
            toggled[lane_prediction.qubits(k, None, m)] ^= 1
            assert np.array_equal(toggled, model.frame[lane])
            assert np.array_equal(model.windows[lane].layers, lane_prediction.layers_at(k, None, m))
        if number == 20:
            model.clear_frame()
            model._data = [np.zeros(model.code.n, np.uint8), np.zeros(model.code.n, np.uint8)]
            assert model.windows[0].count == 0 and not model.windows[0].carried
    print(f"W = {length}: {seen['cut']} cuts, {seen['framing']} undecoded rounds, {seen['measurement']} "
          f"measurement flips, stops {sorted(seen['stops'])}")
    assert seen["cut"] > 5 and seen["measurement"] > 5 and ssf.STOP_FLIP_CAP in seen["stops"]


def test_a_cut_that_is_no_prefix_is_refused():
    model = window_model("hgp16", 2)
    model._data = [np.zeros(model.code.n, np.uint8), np.zeros(model.code.n, np.uint8)]
    rng = np.random.default_rng(9)
    for _ in range(30):
        prediction = model.predict(window_round_beats(model, rng, 0.005, 0.02), 0, PARAMETERS)
        plan = prediction.lanes[0].plan
        kinds = [step.kind for step in plan.commits]
        if window.MEASUREMENT in kinds and window.DATA in kinds[kinds.index(window.MEASUREMENT):]:
            break
        model.apply(prediction)
    else:
        pytest.fail("no round with a data flip after a measurement flip")
    first = kinds.index(window.MEASUREMENT)
    k = kinds[:first + 1].count(window.DATA) + 1
    assert not prediction.cut(0, k, m=0)
    with pytest.raises(ValueError):
        model.apply(prediction, (k, None), measurement_flips=(0, None))
    with pytest.raises(ValueError):
        prediction.lanes[0].correction_beats(k, None, 0)


def test_window_register_and_clears():
    model = window.WindowBlockModel(512, 256, 24, readout=True, max_logicals=64)
    assert (model.window_register, model.window) == (1, 1)
    assert not model.write_window(0) and not model.write_window(4)
    assert model.write_window(3) and model.window == 1
    model.load_code(codes.named_code("hgp8"), None, operators("hgp8"))
    assert model.window == 3
    assert model.write_window(2) and model.window == 3
    code = model.code
    rng = np.random.default_rng(3)
    for _ in range(4):
        model.apply(model.predict(model.syndrome_beats(*errors.measured_syndromes(
            code, errors.iid_errors(code.n, 0.02, rng), errors.iid_errors(code.n, 0.02, rng))), 0, PARAMETERS))
    assert model.windows[0].count == 3 and model.window == 3

    # A readout decodes at the old length and clears the window
    data = [rng.integers(0, 2, code.n).astype(np.uint8) for _ in (0, 1)]
    readout = model.predict(model.readout_beats(*data), 1, PARAMETERS)
    assert readout.window == 3 and readout.lanes[0].window_fields()["layers"] == 3
    model.apply(readout)
    assert model.window == 2 and model.windows[0].count == 0 and not model.frame[0].any()
    assert model.write_window(1)
    model.clear_frame()
    assert model.window == 1
    model.reset()
    assert (model.window_register, model.window) == (1, 1)


def test_output_order_and_window_beats():
    assert window.pack_window({"round": 0xBEEF, "measurement_flips": 2047, "moved": 1024, "weight": 3072,
                               "layers": 3}) == 0xBEEF | 2047 << 16 | 1024 << 27 | 3072 << 38 | 3 << 50
    with pytest.raises(ValueError):
        window.pack_window({"weight": 4096})
    model = window_model("hgp8", 2, readout=True)
    code = model.code
    rng = np.random.default_rng(6)
    kinds = []
    for tuser, length in ((0, model.expected_beats(0)), (0, 1), (1, model.expected_beats(1))):
        if tuser:
            beats = model.readout_beats(*[rng.integers(0, 2, code.n).astype(np.uint8) for _ in (0, 1)])
        elif length == 1:
            beats = [0]
        else:
            beats = model.syndrome_beats(*errors.measured_syndromes(code, errors.iid_errors(code.n, 0.03, rng),
                                                                    errors.iid_errors(code.n, 0.03, rng)))
        prediction = model.predict(beats, tuser, PARAMETERS)
        output = window.output_beats(prediction)
        users = [user for _, user, _ in output]
        tail = [user for user in users if user & 3 != block.BEAT_CORRECTION]
        expected_tail = [block.beat_user(block.BEAT_STATUS, 0), block.beat_user(window.BEAT_WINDOW, 0),
                         block.beat_user(block.BEAT_STATUS, 1), block.beat_user(window.BEAT_WINDOW, 1)]
        if prediction.readout:
            expected_tail += [block.beat_user(block.BEAT_READOUT, 0), block.beat_user(block.BEAT_READOUT, 1)]
        assert tail == expected_tail
        assert [last for _, _, last in output] == [0] * (len(output) - 1) + [1]
        for data, user, _ in output:
            if user & 3 == window.BEAT_WINDOW:
                fields = window.unpack_window(data)
                assert fields == prediction.window_fields(user >> 2)
        kinds.append(prediction.kind)
        model.apply(prediction)
    assert kinds == [block.KIND_DECODE, block.KIND_FRAMING, block.KIND_READOUT]


@pytest.mark.parametrize("length", [2, 3])
def test_readout_decodes_the_window(length):
    model = window_model("hgp16", length, readout=True)
    code = model.code
    rng = np.random.default_rng(40 + length)
    failures = 0
    for shot in range(4):
        error = [np.zeros(code.n, np.uint8), np.zeros(code.n, np.uint8)]
        for _ in range(4):
            for lane in (0, 1):
                error[lane] ^= errors.iid_errors(code.n, 0.004, rng)
            flips = [errors.measurement_errors(code.mz, 0.01, rng), errors.measurement_errors(code.mx, 0.01, rng)]
            model.apply(model.predict(model.syndrome_beats(*errors.measured_syndromes(code, *error, *flips)), 0,
                                      PARAMETERS))
        data = [random_stabilizer(code.hx, rng) ^ error[0], random_stabilizer(code.hz, rng) ^ error[1]]
        frames = [frame.copy() for frame in model.frame]
        prediction = model.predict(model.readout_beats(*data), 1, PARAMETERS)
        for lane in (0, 1):
            lane_prediction = prediction.lanes[lane]
            start = lane_prediction.outcome.start
            assert start.count == length
            assert np.array_equal(np.bitwise_xor.reduce(start.layers, axis=0),
                                  model.lane_syndrome(lane, data[lane] ^ frames[lane]))
            corrected = data[lane] ^ frames[lane]
            corrected[lane_prediction.qubits()] ^= 1
            assert np.array_equal(lane_prediction.parity(), (operators("hgp16")[lane].astype(np.int64) @ corrected) & 1)
            failures += int(not gf2.RowSpace(code.lane_matrices(lane)[0]).contains(corrected)[0])
        model.apply(prediction)
        assert model.windows[0].count == 0 and not model.frame[1].any()
    print(f"W = {length}: {failures} failed lane readouts of 8")


def test_bp_runs_on_the_newest_layer():
    model = window_model("hgp8", 2, with_bp=True)
    code = model.code
    calls = []

    def spy(tables_of_lane, live, *arguments, **keywords):
        calls.append(np.array(live))
        return bp.bp_run(tables_of_lane, live, *arguments, **keywords)

    model.bp_runner = spy
    zero = np.zeros(code.mx, np.uint8)
    wrong = np.zeros(code.mz, np.uint8)
    wrong[11] = 1
    first = model.predict(model.syndrome_beats(wrong, zero), 0, BP_ON)
    assert len(calls) == 1 and np.array_equal(calls[0], wrong)
    model.apply(first)

    # The same wrong check again leaves the newest layer zero, so BP is skipped
    calls.clear()
    second = model.predict(model.syndrome_beats(wrong, zero), 0, BP_ON)
    assert calls == [] and second.lanes[0].bp_iterations == 0
    assert second.lanes[0].outcome.start.layers[-1].sum() == 0
    model.apply(second)

    # A data error: BP sees only the newest layer and seeds into it
    error = np.zeros(code.n, np.uint8)
    error[40] = 1
    measured = wrong ^ errors.syndrome(code.hz, error)
    third = model.predict(model.syndrome_beats(measured, zero), 0, BP_ON)
    newest = third.lanes[0].outcome.start.layers[-1]
    assert np.array_equal(calls[0], newest) and np.array_equal(newest, errors.syndrome(code.hz, error))
    lane = third.lanes[0]
    seeded = window.seed_layers(model.tables[0], lane.outcome.start.layers, lane.seed)
    assert np.array_equal(seeded[:-1], lane.outcome.start.layers[:-1])
    assert np.array_equal(lane.plan.layers_start, seeded)
    model.apply(third)
    print(f"BP seed {lane.seed}, SSF steps {[(s.kind, s.layer, s.index) for s in lane.plan.commits]}")


def test_study_lanes_match_the_block_model():
    # The study's batched lane loop against the block model, frame by frame
    code = codes.named_code("hgp8")
    lane_tables = [tables.lane_tables(*code.lane_matrices(lane), code.n) for lane in (0, 1)]
    shots = noise.circuit_shots(code, 4, 0.004, 5, 9)
    for length in (1, 2, 3):
        for with_bp in (False, True):
            corrected = [window_study.run_lane(lane_tables[lane], shots[lane].syndromes, shots[lane].data, length,
                                               compiled("hgp8")[lane] if with_bp else None, check=True)[0]
                         for lane in (0, 1)]
            model = window_model("hgp8", length, with_bp, readout=True)
            for shot in range(5):
                for beats, tuser in noise.shot_frames(shots, shot):
                    prediction = model.predict(beats, tuser, BP_ON if with_bp else BP_OFF)
                    if tuser:
                        for lane in (0, 1):
                            expected = (operators("hgp8")[lane].astype(np.int64) @ corrected[lane][shot]) & 1
                            assert np.array_equal(prediction.lanes[lane].parity(), expected)
                    model.apply(prediction)
    print("study lane loop equals the block model at W = 1, 2 and 3, BP off and on")


def test_study_script_runs():
    script = os.path.join(os.path.dirname(window_study.__file__), "window_study.py")
    result = subprocess.run([sys.executable, script, "--shots", "3", "--processes", "1", "--chunk", "3",
                             "--rates", "0.002", "--windows", "1", "3", "--bp", "off"],
                            capture_output=True, text=True, timeout=300)
    print(result.stdout[-1500:])
    assert result.returncode == 0, result.stderr[-2000:]
    lines = result.stdout.splitlines()
    assert any(line.startswith("task 2/2") for line in lines)
    rows = [line.split() for line in lines if line.strip().startswith("0.2000%")]
    assert [row[1:3] for row in rows] == [["1", "off"], ["3", "off"]]
    assert all(0 <= int(row[5]) <= 3 for row in rows)
