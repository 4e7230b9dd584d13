# Block model tests

import numpy as np
import pytest

from model import block, codes, errors, ssf
from reference import pack_part

DEFAULTS = {"flip_cap": 1024, "deadline": 1000}


def loaded(name="hgp8", max_qubits=512, max_gens=256):
    model = block.BlockModel(max_qubits, max_gens, 24)
    model.load_code(codes.named_code(name))
    return model


def data_round(model, rng, p=0.03):
    code = model.code
    syn_x, syn_z = errors.measured_syndromes(code, errors.iid_errors(code.n, p, rng),
                                             errors.iid_errors(code.n, p, rng))
    return model.syndrome_beats(syn_x, syn_z)


def test_no_code_before_load_and_after_reset():
    model = block.BlockModel(512, 256, 24)
    for number, length in enumerate([1, 4, 7]):
        prediction = model.predict([0] * length, 0, DEFAULTS)
        assert (prediction.number, prediction.kind) == (number, block.KIND_NO_CODE)
        assert [lane.stop for lane in prediction.lanes] == [ssf.STOP_NO_CODE] * 2
        assert prediction.status_fields(0) == {"round": number, "flips": 0, "bp_iterations": 0,
                                               "seeded": 0, "stop": ssf.STOP_NO_CODE}
        assert prediction.lanes[1].correction_beats() == []
        model.apply(prediction)

    model.load_code(codes.named_code("hgp8"))
    prediction = model.predict(model.syndrome_beats(np.zeros(48, np.uint8), np.zeros(48, np.uint8)))
    assert (prediction.number, prediction.kind) == (3, block.KIND_DECODE)
    model.apply(prediction)

    # Reset clears the code and the round count, and keeps the frame
    model.frame[0][4] = 1
    model.reset()
    prediction = model.predict([0, 0], 0, DEFAULTS)
    assert (prediction.number, prediction.kind) == (0, block.KIND_NO_CODE)
    assert model.frame[0][4] == 1
    # A final-readout frame with no code is NO_CODE, not FRAMING
    assert model.predict([0, 0], 1, DEFAULTS).kind == block.KIND_NO_CODE


def test_framing_rounds():
    model = loaded()
    rng = np.random.default_rng(4)
    beats = data_round(model, rng)
    assert len(beats) == model.expected_beats() == 2
    model.frame[0][[1, 2]] = 1
    frame_before = [f.copy() for f in model.frame]
    cases = [(beats[:1], 0), (beats + [0], 0), (beats, 1), ([0] * model.expected_beats(1), 1)]
    for number, (frame_beats, tuser) in enumerate(cases):
        prediction = model.predict(frame_beats, tuser, DEFAULTS)
        assert (prediction.number, prediction.kind) == (number, block.KIND_FRAMING)
        assert [lane.stop for lane in prediction.lanes] == [ssf.STOP_FRAMING] * 2
        assert prediction.lanes[0].plan is None
        with pytest.raises(ValueError):
            model.apply(prediction, flips=(1, 0))
        model.apply(prediction, flips=(0, 0))
        assert all(np.array_equal(a, b) for a, b in zip(model.frame, frame_before))
    assert model.predict(beats, 0, DEFAULTS).kind == block.KIND_DECODE


@pytest.mark.parametrize("name", ["surface3", "hgp8", "hgp16", "hgp32"])
def test_syndrome_beat_layout(name):
    model = loaded(name, 2048, 1024)
    code = model.code
    rng = np.random.default_rng(9)
    syn_x = (rng.random(code.mz) < 0.5).astype(np.uint8)
    syn_z = (rng.random(code.mx) < 0.5).astype(np.uint8)
    beats = model.syndrome_beats(syn_x, syn_z)
    expected = pack_part(syn_x) + pack_part(syn_z)
    print(f"{name}: {len(beats)} beats, {-(-code.mz // 64)} for the X lane")
    assert beats == expected
    assert len(beats) == model.expected_beats(0) == -(-code.mz // 64) + -(-code.mx // 64)
    assert model.expected_beats(1) == 2 * -(-code.n // 64)
    found_x, found_z = model.unpack_syndrome(beats)
    assert np.array_equal(found_x, syn_x) and np.array_equal(found_z, syn_z)


def test_pad_bits_ignored():
    model = loaded("hgp8")
    rng = np.random.default_rng(6)
    beats = data_round(model, rng, 0.05)
    padded = [beat | ~((1 << 48) - 1) & (1 << 64) - 1 for beat in beats]
    first = model.predict(beats, 0, DEFAULTS)
    second = model.predict(padded, 0, DEFAULTS)
    assert first.kind == second.kind == block.KIND_DECODE
    for lane in (0, 1):
        assert first.lanes[lane].correction_beats() == second.lanes[lane].correction_beats()


def test_correction_packing():
    assert block.correction_beats([5]) == [0x8005]
    assert block.correction_beats([1, 2, 3, 4, 5, 6, 2047]) == [
        0x8004_8003_8002_8001,
        0x0000_87FF_8006_8005,
    ]
    for qubits in ([0], [1, 2, 3, 4], [9, 8, 7, 6, 5, 4, 3, 2]):
        beats = block.correction_beats(qubits)
        assert len(beats) == -(-len(qubits) // 4)
        assert [q for beat in beats for q in block.unpack_correction(beat)] == qubits
    for bad in (0x8001_0000, 0x0001, 0x4000):
        with pytest.raises(ValueError):
            block.unpack_correction(bad)


def test_lane_beats_follow_commits():
    model = loaded("hgp16")
    rng = np.random.default_rng(12)
    checked = 0
    for _ in range(20):
        prediction = model.predict(data_round(model, rng, 0.01), 0, DEFAULTS)
        for lane in prediction.lanes:
            beats = lane.correction_beats()
            position = 0
            for commit in lane.plan.commits:
                count = -(-len(commit.qubits) // 4)
                qubits = [q for beat in beats[position:position + count] for q in block.unpack_correction(beat)]
                assert qubits == commit.qubits
                position += count
                checked += 1
            assert position == len(beats)
            for k in range(lane.flips + 1):
                assert lane.correction_beats(k) == beats[:sum(-(-len(c.qubits) // 4) for c in lane.plan.commits[:k])]
            with pytest.raises(ValueError):
                lane.correction_beats(lane.flips + 1)
        model.apply(prediction)
    print(f"{checked} commits packed")


def test_status_fields_and_beat():
    fields = {"round": 0xBEEF, "flips": 2047, "bp_iterations": 31, "seeded": 4095, "cycles": 65535, "stop": 3}
    beat = block.pack_status(fields)
    assert beat == 0xBEEF | 2047 << 16 | 31 << 27 | 4095 << 32 | 65535 << 44 | 3 << 60
    assert block.unpack_status(beat) == fields
    with pytest.raises(ValueError):
        block.pack_status({"flips": 2048})

    model = loaded("hgp8")
    rng = np.random.default_rng(8)
    for _ in range(3):
        model.apply(model.predict(data_round(model, rng), 0, DEFAULTS))
    prediction = model.predict(data_round(model, rng, 0.08), 0, DEFAULTS)
    lane = prediction.lanes[0]
    assert prediction.status_fields(0) == {"round": 3, "flips": lane.flips, "bp_iterations": 0,
                                           "seeded": 0, "stop": lane.stop}
    assert prediction.status_fields(0, 0, ssf.STOP_DEADLINE)["stop"] == ssf.STOP_DEADLINE
    status = block.unpack_status(prediction.status_beat(1, cycles=77))
    assert status["cycles"] == 77 and status["round"] == 3
    assert block.beat_user(block.BEAT_STATUS, 1) == 0b101


def test_apply_cut_keeps_first_flips():
    model = loaded("hgp16")
    rng = np.random.default_rng(21)
    code = model.code
    error_x = errors.iid_errors(code.n, 0.02, rng)
    syn_x, syn_z = errors.measured_syndromes(code, error_x, np.zeros(code.n, np.uint8))
    beats = model.syndrome_beats(syn_x, syn_z)
    prediction = model.predict(beats, 0, DEFAULTS)
    lane = prediction.lanes[0]
    assert lane.flips >= 3
    assert prediction.lanes[1].stop == ssf.STOP_ZERO
    k = 2
    model.apply(prediction, flips=(k, 0))
    expected = np.zeros(code.n, np.uint8)
    for commit in lane.plan.commits[:k]:
        expected[commit.qubits] ^= 1
    assert np.array_equal(model.frame[0], expected)
    assert np.array_equal(model.frame_syndrome(0), errors.syndrome(code.hz, expected))

    # The next round sees the same measurement less the flips made, and
    # finishes the cut plan exactly
    again = model.predict(beats, 0, DEFAULTS)
    assert np.array_equal(again.lanes[0].plan.live_start, lane.plan.live_at(k))
    assert [(c.gen, c.mask) for c in again.lanes[0].plan.commits] == \
        [(c.gen, c.mask) for c in lane.plan.commits[k:]]
    model.apply(again)
    assert model.predict(beats, 0, DEFAULTS).lanes[0].stop in (ssf.STOP_ZERO, ssf.STOP_CONVERGED)
    with pytest.raises(ValueError):
        model.apply(prediction)


def test_deadline_cut_rules():
    model = loaded("hgp16")
    rng = np.random.default_rng(30)
    seen = set()
    for _ in range(40):
        prediction = model.predict(data_round(model, rng, 0.01), 0, {"flip_cap": int(rng.integers(0, 6))})
        for lane in prediction.lanes:
            allowed = [k for k in range(lane.flips + 2) if lane.deadline_cut_allowed(k)]
            if lane.stop in (ssf.STOP_ZERO, ssf.STOP_FRAMING, ssf.STOP_NO_CODE) or \
                    (lane.stop == ssf.STOP_FLIP_CAP and lane.flips == 0):
                assert allowed == []
            elif lane.stop == ssf.STOP_FLIP_CAP or lane.plan.weight_at(lane.flips) == 0:
                assert allowed == list(range(lane.flips))
            else:
                assert allowed == list(range(lane.flips + 1))
            seen.add((lane.stop, lane.plan.weight_at(lane.flips) == 0))
        model.apply(prediction)
    print(f"stop cases seen: {sorted(seen)}")
    assert (ssf.STOP_CONVERGED, True) in seen and (ssf.STOP_FLIP_CAP, False) in seen
    assert prediction.deadline_window() == (1000 - 24, 1000)


def test_parameters_latched_as_registers():
    model = loaded("hgp8")
    rng = np.random.default_rng(2)
    beats = data_round(model, rng, 0.1)
    # FLIP_CAP keeps bits 10:0, so 2048 is stored as zero
    prediction = model.predict(beats, 0, {"flip_cap": 2048, "deadline": 500})
    assert prediction.lanes[0].stop == ssf.STOP_FLIP_CAP and prediction.lanes[0].flips == 0
    assert prediction.deadline == 500
    prediction = model.predict(beats, 0, {})
    assert (prediction.flip_cap, prediction.deadline) == (1024, 1000)


def test_round_number_wraps():
    model = loaded("surface3")
    model.round_number = 65535
    prediction = model.predict([0, 0], 0, DEFAULTS)
    assert prediction.number == 65535 and prediction.kind == block.KIND_DECODE
    assert prediction.lanes[0].stop == ssf.STOP_ZERO
    model.apply(prediction)
    assert model.round_number == 0


def test_single_shot_frame_tracks_data():
    # The frame persists, so a repeated measurement decodes to ZERO
    model = loaded("hgp16")
    rng = np.random.default_rng(17)
    code = model.code
    data = [np.zeros(code.n, np.uint8), np.zeros(code.n, np.uint8)]
    zero_rounds = 0
    for _ in range(30):
        data[0] ^= errors.iid_errors(code.n, 0.005, rng)
        data[1] ^= errors.iid_errors(code.n, 0.005, rng)
        beats = model.syndrome_beats(*errors.measured_syndromes(code, data[0], data[1]))
        prediction = model.predict(beats, 0, DEFAULTS)
        model.apply(prediction)
        for lane in (0, 1):
            plan = prediction.lanes[lane].plan
            checks = model.lane_checks(lane)
            expected_live = prediction.measured[lane] ^ errors.syndrome(checks, model.frame[lane])
            assert np.array_equal(plan.live_at(plan.flips), expected_live)
        repeat = model.predict(beats, 0, DEFAULTS)
        for lane in (0, 1):
            if prediction.lanes[lane].plan.weight_at(prediction.lanes[lane].flips) == 0:
                assert repeat.lanes[lane].stop == ssf.STOP_ZERO
                zero_rounds += 1
        model.apply(repeat)
    print(f"{zero_rounds} lane rounds repeated to ZERO")
    assert zero_rounds > 0


def test_load_smaller_code_after_larger():
    model = loaded("hgp16")
    rng = np.random.default_rng(1)
    for _ in range(5):
        model.apply(model.predict(data_round(model, rng, 0.02), 0, DEFAULTS))
    assert model.frame[0].any() or model.frame[1].any()
    model.load_code(codes.named_code("hgp8"))
    assert [len(f) for f in model.frame] == [100, 100]
    assert not model.frame[0].any() and not model.frame[1].any()
    fresh = loaded("hgp8")
    for _ in range(10):
        beats = data_round(model, rng, 0.03)
        mine, theirs = model.predict(beats, 0, DEFAULTS), fresh.predict(beats, 0, DEFAULTS)
        for lane in (0, 1):
            assert mine.lanes[lane].correction_beats() == theirs.lanes[lane].correction_beats()
        model.apply(mine)
        fresh.apply(theirs)


def test_build_limits():
    model = block.BlockModel(512, 256, 24)
    with pytest.raises(ValueError):
        model.load_code(codes.named_code("hgp32"))
    model.load_code(codes.named_code("hgp16"))
    assert model.code_valid
    model.begin_load()
    assert not model.code_valid
    assert model.predict([0] * 6, 0, DEFAULTS).kind == block.KIND_NO_CODE
