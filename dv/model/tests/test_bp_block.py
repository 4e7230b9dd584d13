# Block model rounds with BP

import functools

import numpy as np
import pytest

from model import block, bp, bp_schedule, codes, errors, ssf, tables

BP_ON = {"flip_cap": 1024, "deadline": 1000, "bp_iterations": 8, "bp_scale": 12, "bp_prior": 32,
         "bp_reserve": 300}


@functools.lru_cache(maxsize=None)
def compiled(name, max_qubits=512):
    code = codes.named_code(name)
    return [bp_schedule.compile_schedule(tables.lane_tables(*code.lane_matrices(lane), code.n), max_qubits,
                                         seed=lane, search_time=2) for lane in (0, 1)]


def loaded(name="hgp8", with_bp=True):
    model = block.BlockModel(512, 256, 24)
    model.load_code(codes.named_code(name), compiled(name) if with_bp else None)
    return model


def round_beats(model, error_x, error_z):
    return model.syndrome_beats(*errors.measured_syndromes(model.code, error_x, error_z))


def single_errors(model, qubit):
    error = np.zeros(model.code.n, np.uint8)
    error[qubit] = 1
    return round_beats(model, error, np.zeros_like(error))


def test_zero_syndrome_skips_bp():
    model = loaded()
    prediction = model.predict(round_beats(model, *[np.zeros(model.code.n, np.uint8)] * 2), 0, BP_ON)
    for lane in prediction.lanes:
        assert lane.stop == ssf.STOP_ZERO and lane.bp_result is None
        assert lane.status_fields() == {"round": 0, "flips": 0, "bp_iterations": 0, "seeded": 0,
                                        "stop": ssf.STOP_ZERO}


def test_seed_clears_a_single_error():
    model = loaded()
    prediction = model.predict(single_errors(model, 17), 0, BP_ON)
    lane = prediction.lanes[0]
    print(f"single error: BP {lane.bp_iterations} iterations, seed {lane.seed}, stop {ssf.STOP_NAMES[lane.stop]}")
    assert lane.bp_result.converged and lane.seed == [17]
    assert lane.stop == ssf.STOP_CONVERGED and lane.flips == 0
    assert lane.correction_beats() == block.correction_beats([17])
    assert lane.status_fields()["seeded"] == 1
    assert prediction.lanes[1].stop == ssf.STOP_ZERO
    model.apply(prediction)
    assert model.frame[0][17] == 1 and model.frame[0].sum() == 1


def test_random_rounds_keep_the_frame_consistent():
    model = loaded("hgp12")
    rng = np.random.default_rng(5)
    data = [np.zeros(model.code.n, np.uint8), np.zeros(model.code.n, np.uint8)]
    seeded_rounds = 0
    for number in range(30):
        for lane in (0, 1):
            data[lane] ^= errors.iid_errors(model.code.n, 0.02, rng)
        prediction = model.predict(round_beats(model, *data), 0, BP_ON)
        for lane in prediction.lanes:
            if lane.bp_result is None:
                continue
            seeded_rounds += bool(lane.seed)
            # The seed comes first, in the placement's slot order
            slots = [slot for slot, q in enumerate(model.bp_tables[lane.lane].placement) if q in set(lane.seed)]
            assert [model.bp_tables[lane.lane].placement[slot] for slot in slots] == lane.seed
            assert lane.qubits()[:len(lane.seed)] == lane.seed
            beats = lane.correction_beats()
            assert beats[:len(lane.seed) // 4] == block.correction_beats(lane.seed)[:len(lane.seed) // 4]
            # SSF starts from the syndrome after the seed
            after_seed = prediction.measured[lane.lane] ^ model.frame_syndrome(lane.lane)
            toggled = np.zeros_like(after_seed)
            for q in lane.seed:
                toggled[model.tables[lane.lane].qubit_checks[q]] ^= 1
            assert np.array_equal(lane.plan.live_start, after_seed ^ toggled)
        model.apply(prediction)
        for lane in prediction.lanes:
            live = prediction.measured[lane.lane] ^ model.frame_syndrome(lane.lane)
            assert np.array_equal(live, lane.plan.live_at(lane.flips))
    print(f"{seeded_rounds} lane rounds seeded of 60")
    assert seeded_rounds > 10


def test_flip_cap_zero_after_the_seed():
    model = loaded()
    rng = np.random.default_rng(9)
    stops = set()
    for _ in range(20):
        error = errors.iid_errors(model.code.n, 0.06, rng)
        prediction = model.predict(round_beats(model, error, error), 0, dict(BP_ON, flip_cap=0))
        for lane in prediction.lanes:
            if lane.stop == ssf.STOP_ZERO:
                continue
            assert lane.flips == 0
            weight = lane.plan.start_weight
            assert lane.stop == (ssf.STOP_CONVERGED if weight == 0 else ssf.STOP_FLIP_CAP)
            stops.add(lane.stop)
        model.apply(prediction)
    assert stops == {ssf.STOP_CONVERGED, ssf.STOP_FLIP_CAP}


def test_bp_off_matches_the_model_without_bp():
    with_tables = loaded()
    without = loaded(with_bp=False)
    rng = np.random.default_rng(3)
    for _ in range(10):
        error = errors.iid_errors(with_tables.code.n, 0.05, rng)
        beats = round_beats(with_tables, error, error)
        off = dict(BP_ON, bp_iterations=0)
        first = with_tables.predict(beats, 0, off)
        second = without.predict(beats, 0, BP_ON)
        for a, b in zip(first.lanes, second.lanes):
            assert a.bp_result is None and b.bp_result is None
            assert a.correction_beats() == b.correction_beats() and a.stop == b.stop
        with_tables.apply(first)
        without.apply(second)


def test_seed_cut_and_truncation():
    model = loaded("hgp12")
    rng = np.random.default_rng(21)
    for _ in range(40):
        error = errors.iid_errors(model.code.n, 0.04, rng)
        prediction = model.predict(round_beats(model, error, error), 0, BP_ON)
        lane = prediction.lanes[0]
        if lane.bp_result is not None and len(lane.seed) >= 3:
            break
        model.apply(prediction)
    else:
        pytest.fail("no round with a seed of three qubits")
    seed = lane.seed
    print(f"seed {seed}, then {lane.flips} flips, stop {ssf.STOP_NAMES[lane.stop]}")

    # A cut is allowed before any seeded qubit, with no SSF flip
    for k in range(len(seed)):
        assert prediction.cut(0, 0, k)
        assert not prediction.cut(0, 1, k)
    assert lane.correction_beats(0, 2) == block.correction_beats(seed[:2])
    assert prediction.status_fields(0, 0, ssf.STOP_DEADLINE, 2)["seeded"] == 2
    frame_before = model.frame[0].copy()
    model.apply(prediction, flips=(0, 0), seeded=(2, 0))
    changed = np.flatnonzero(model.frame[0] != frame_before).tolist()
    assert changed == sorted(seed[:2])


def test_reserve_replay():
    model = loaded("hgp12")
    rng = np.random.default_rng(8)
    for _ in range(40):
        error = errors.iid_errors(model.code.n, 0.04, rng)
        beats = round_beats(model, error, error)
        full = model.predict(beats, 0, BP_ON)
        if full.lanes[0].bp_iterations >= 3:
            break
        model.apply(full)
    else:
        pytest.fail("no round with three BP iterations")
    capped = model.predict(beats, 0, BP_ON, bp_caps=(1, None))
    assert capped.lanes[0].bp_iterations == 1
    assert capped.lanes[1].bp_iterations == full.lanes[1].bp_iterations
    live = full.measured[0] ^ model.frame_syndrome(0)
    single = bp.bp_run(model.bp_tables[0], live, 8, 12, 32, max_iterations=1)
    assert capped.lanes[0].seed == single.seed


def test_reserve_cut_rule():
    # L = 50 gives 61-cycle iterations; D - reserve = 700 admits 11
    assert block.reserve_cut_allowed(11, 50, 1000, 300, 0)
    assert not block.reserve_cut_allowed(12, 50, 1000, 300, 0)
    assert not block.reserve_cut_allowed(5, 50, 1000, 300, 24)
    assert block.reserve_cut_allowed(5, 50, 1000, 300, 400)
    assert block.reserve_cut_allowed(0, 50, 1000, 1000, 0)
    assert not block.reserve_cut_allowed(1, 50, 1000, 1000, 0)
    assert bp.iteration_may_start(639, 50, 1000, 300) and not bp.iteration_may_start(640, 50, 1000, 300)


def test_fault_schedule_stops_the_round():
    model = loaded("surface3")
    tables_x = compiled("surface3")[0]
    faulty = bp.BpTables(tables_x.beats, list(tables_x.placement), tables_x.words.copy())

    # Move a check next to one that shares a qubit, on a free processor
    checks = bp.scheduled_checks(faulty)
    first, second = next((a, b) for a in checks for b in checks
                         if a is not b and set(a.slots) & set(b.slots))
    words = faulty.words[second.proc, second.first:second.last + 1].copy()
    faulty.words[second.proc, second.first:second.last + 1] = 0
    for offset in range(1, 8):
        start = first.first + offset
        faulty.words[31, start:start + len(words)] = words
        if bp.check_tables(faulty, 13, 6) is None and bp.pending_fault(faulty) is not None:
            break
        faulty.words[31, start:start + len(words)] = 0
    else:
        pytest.fail("no faulty placement of the check found")
    model.load_code(codes.named_code("surface3"), [faulty, compiled("surface3")[1]])
    error = np.zeros(13, np.uint8)
    error[6] = 1
    prediction = model.predict(round_beats(model, error, error), 0, BP_ON)
    lane = prediction.lanes[0]
    assert lane.stop == ssf.STOP_BP_FAULT
    assert lane.status_fields() == {"round": 0, "flips": 0, "bp_iterations": 0, "seeded": 0,
                                    "stop": ssf.STOP_BP_FAULT}
    assert lane.correction_beats() == [] and not prediction.cut(0, 0, 0)
    assert prediction.lanes[1].stop != ssf.STOP_BP_FAULT
    model.apply(prediction)
    assert not model.frame[0].any()
