# Readout model tests

import functools

import numpy as np
import pytest

from model import block, bp_schedule, codes, errors, gf2, ssf, tables

PARAMETERS = {"flip_cap": 1024, "deadline": 1000, "readout_limit": 8000}
BP_ON = dict(PARAMETERS, bp_iterations=8, bp_scale=12, bp_prior=32, bp_reserve=300)


def rank(matrix):
    return gf2.RowSpace(matrix).rank


@functools.lru_cache(maxsize=None)
def operators(name):
    return gf2.logical_operators(codes.named_code(name))


@functools.lru_cache(maxsize=None)
def compiled(name, max_qubits=512):
    code = codes.named_code(name)
    return [bp_schedule.compile_schedule(tables.lane_tables(*code.lane_matrices(lane), code.n), max_qubits,
                                         seed=lane, search_time=2) for lane in (0, 1)]


def loaded(name="hgp8", readout=True, max_logicals=256, with_bp=False, logicals="all"):
    model = block.BlockModel(2048, 1024, 24, readout=readout, max_logicals=max_logicals)
    code = codes.named_code(name)
    if logicals == "all":
        logicals = operators(name)
    model.load_code(code, compiled(name) if with_bp else None, logicals)
    return model


def random_stabilizer(generators, rng):
    pick = rng.integers(0, 2, generators.shape[0])
    return ((pick @ generators.astype(np.int64)) & 1).astype(np.uint8)


def readout_data(model, rng, error_x, error_z):
    # The X lane measures X errors on top of a random X stabilizer, the Z lane likewise
    code = model.code
    return [random_stabilizer(code.hx, rng) ^ error_x, random_stabilizer(code.hz, rng) ^ error_z]


def single_error(n, qubits):
    error = np.zeros(n, dtype=np.uint8)
    error[list(qubits)] = 1
    return error


# Logical operators


@pytest.mark.parametrize("name", ["hgp8", "hgp16", "hgp32", "hgp35"])
def test_logical_operators(name):
    code = codes.named_code(name)
    x_ops, z_ops = operators(name)
    k = code.n - rank(code.hx) - rank(code.hz)
    print(f"{name}: n {code.n}, k {k}")
    assert x_ops.shape == z_ops.shape == (k, code.n)

    # Each lane's operators commute with the other type and are independent modulo its own stabilizers
    assert not ((code.hx.astype(np.int64) @ x_ops.T.astype(np.int64)) & 1).any()
    assert not ((code.hz.astype(np.int64) @ z_ops.T.astype(np.int64)) & 1).any()
    assert rank(np.vstack([code.hz, x_ops])) == rank(code.hz) + k
    assert rank(np.vstack([code.hx, z_ops])) == rank(code.hx) + k

    # The two sets pair up as logical qubits
    assert rank((x_ops.astype(np.int64) @ z_ops.T.astype(np.int64)) & 1) == k


def test_null_space_and_quotient():
    matrix = np.array([[1, 1, 0, 0], [0, 1, 1, 0], [1, 0, 1, 0]], dtype=np.uint8)
    kernel = gf2.null_space(matrix)
    assert kernel.shape == (2, 4)
    assert not ((matrix.astype(np.int64) @ kernel.T) & 1).any()
    assert rank(kernel) == 2
    quotient = gf2.quotient_basis(matrix, [[1, 1, 1, 0]])
    assert quotient.shape == (1, 4)
    assert rank(np.vstack([[1, 1, 1, 0], quotient])) == 2


def test_code_of_196_logical_qubits():
    code = codes.named_code("hgp35")
    assert (code.n, code.mx, code.mz) == (1666, 735, 735)
    assert code.hx.sum(axis=1).max() == code.hz.sum(axis=1).max() == 8
    assert rank(code.h1) == code.h1.shape[0] == 21
    assert operators("hgp35")[0].shape[0] == 196
    for lane in (0, 1):
        tables.lane_tables(*code.lane_matrices(lane), code.n)
    assert np.array_equal(codes.named_code("hgp35").hx, code.hx)


# Readout frames


def test_readout_frame_kinds():
    model = loaded("hgp8")
    length = model.expected_beats(1)
    assert length == 2 * 2
    assert model.frame_kind([0] * length, 1) == block.KIND_READOUT
    assert model.frame_kind([0] * (length - 1), 1) == block.KIND_FRAMING
    assert model.frame_kind([0] * (length + 1), 1) == block.KIND_FRAMING
    assert model.frame_kind([0] * model.expected_beats(0), 0) == block.KIND_DECODE

    # No readout in the build: a readout frame of the right length is FRAMING
    lean = loaded("hgp8", readout=False, max_logicals=0)
    prediction = lean.predict([0] * length, 1, PARAMETERS)
    assert prediction.kind == block.KIND_FRAMING
    assert prediction.parity_beats(0) == []
    assert block.BlockModel(512, 256, 24, readout=True, max_logicals=64).frame_kind([0] * 4, 1) == block.KIND_NO_CODE


def test_operator_count_above_the_build():
    model = block.BlockModel(512, 256, 24, readout=True, max_logicals=64)
    with pytest.raises(ValueError):
        model.load_code(codes.named_code("hgp32"), None, operators("hgp32"))


def test_stabilizer_readout_is_zero():
    # Data equal to a stabilizer XOR the frame leaves no residual and no parity
    model = loaded("hgp16")
    rng = np.random.default_rng(3)
    model.frame[0][:] = rng.integers(0, 2, model.code.n)
    model.frame[1][:] = rng.integers(0, 2, model.code.n)
    data = readout_data(model, rng, model.frame[0], model.frame[1])
    prediction = model.predict(model.readout_beats(*data), 1, PARAMETERS)
    assert prediction.kind == block.KIND_READOUT
    for lane in (0, 1):
        assert prediction.lanes[lane].stop == ssf.STOP_ZERO
        assert not prediction.lanes[lane].parity().any()
        assert prediction.parity_beats(lane) == [0]
    model.apply(prediction)
    assert not model.frame[0].any() and not model.frame[1].any()
    assert model.round_number == 1


def test_correctable_error_gives_zero_parity():
    model = loaded("hgp16")
    rng = np.random.default_rng(5)
    n = model.code.n
    for _ in range(10):
        error_x = single_error(n, rng.choice(n, 2, replace=False))
        error_z = single_error(n, rng.choice(n, 1))
        data = readout_data(model, rng, error_x, error_z)
        prediction = model.predict(model.readout_beats(*data), 1, PARAMETERS)
        for lane, error in enumerate((error_x, error_z)):
            lane_prediction = prediction.lanes[lane]
            assert lane_prediction.stop == ssf.STOP_CONVERGED
            residual = error.copy()
            residual[lane_prediction.qubits()] ^= 1
            assert not model.lane_syndrome(lane, residual).any()
            # The parity is that of the residual error, because L kills the stabilizer
            logicals = operators("hgp16")[lane]
            expected = (logicals.astype(np.int64) @ residual) & 1
            assert np.array_equal(lane_prediction.parity(), expected)
        model.apply(prediction)


def test_parity_follows_every_cut():
    model = loaded("hgp32")
    rng = np.random.default_rng(8)
    n = model.code.n
    model.frame[0][rng.choice(n, 30, replace=False)] = 1
    data = [rng.integers(0, 2, n).astype(np.uint8), rng.integers(0, 2, n).astype(np.uint8)]
    prediction = model.predict(model.readout_beats(*data), 1, dict(PARAMETERS, flip_cap=12))
    assert prediction.deadline == 8000
    for lane in (0, 1):
        lane_prediction = prediction.lanes[lane]
        assert lane_prediction.stop == ssf.STOP_FLIP_CAP and lane_prediction.flips == 12
        logicals = operators("hgp32")[lane]
        d = data[lane] ^ model.frame[lane]
        for k in range(13):
            corrected = d.copy()
            corrected[lane_prediction.qubits(k)] ^= 1
            assert np.array_equal(lane_prediction.parity(k), (logicals.astype(np.int64) @ corrected) & 1)
            assert prediction.cut(lane, k) == (k < 12)

    # Two parity beats for 104 operators, the bits above 104 zero
    beats = prediction.parity_beats(0, 5)
    assert len(beats) == 2 and beats[1] >> (104 - 64) == 0
    bits = block.BlockModel.unpack_bits(beats, 104)
    assert np.array_equal(bits, prediction.lanes[0].parity(5))

    # A cut readout still clears the frame
    model.apply(prediction, flips=(3, 0))
    assert not model.frame[0].any()


def test_readout_limit_is_the_deadline():
    model = loaded("hgp8")
    rng = np.random.default_rng(2)
    data = [rng.integers(0, 2, model.code.n).astype(np.uint8) for _ in (0, 1)]
    prediction = model.predict(model.readout_beats(*data), 1, dict(PARAMETERS, readout_limit=123, deadline=77))
    assert (prediction.deadline, prediction.cut_stop) == (123, ssf.STOP_READOUT_LIMIT)
    assert prediction.status_fields(0, 0, ssf.STOP_READOUT_LIMIT)["stop"] == ssf.STOP_READOUT_LIMIT
    rounds = model.predict([0] * model.expected_beats(0), 0, dict(PARAMETERS, readout_limit=123, deadline=77))
    assert (rounds.deadline, rounds.cut_stop) == (77, ssf.STOP_DEADLINE)


def test_no_operators():
    model = loaded("hgp8", logicals=None)
    rng = np.random.default_rng(4)
    data = [rng.integers(0, 2, model.code.n).astype(np.uint8) for _ in (0, 1)]
    prediction = model.predict(model.readout_beats(*data), 1, PARAMETERS)
    assert model.num_logicals == 0
    assert prediction.parity_beats(0) == [] and prediction.parity_beats(1) == []
    assert prediction.lanes[0].flips > 0


def test_operator_subset_masks():
    # A load with the first 37 operators only gives the first 37 parities
    full = operators("hgp16")
    model = loaded("hgp16", logicals=[full[0][:37], full[1][:37]])
    reference = loaded("hgp16")
    rng = np.random.default_rng(6)
    data = [rng.integers(0, 2, model.code.n).astype(np.uint8) for _ in (0, 1)]
    beats = model.readout_beats(*data)
    part = model.predict(beats, 1, PARAMETERS).parity_beats(1)
    whole = reference.predict(beats, 1, PARAMETERS).parity_beats(1)
    assert part == [whole[0] & ((1 << 37) - 1)]


def test_seeded_qubits_toggle_the_parity():
    model = loaded("hgp8", with_bp=True, max_logicals=64)
    rng = np.random.default_rng(11)
    seen = 0
    for _ in range(20):
        error_x = errors.iid_errors(model.code.n, 0.04, rng)
        error_z = errors.iid_errors(model.code.n, 0.04, rng)
        data = readout_data(model, rng, error_x, error_z)
        prediction = model.predict(model.readout_beats(*data), 1, BP_ON)
        for lane in (0, 1):
            lane_prediction = prediction.lanes[lane]
            d = data[lane] ^ model.frame[lane]
            logicals = model.logicals[lane].astype(np.int64)
            for seeded in range(len(lane_prediction.seed) + 1):
                corrected = d.copy()
                for q in lane_prediction.seed[:seeded]:
                    corrected[q] ^= 1
                assert np.array_equal(lane_prediction.parity(0, seeded), (logicals @ corrected) & 1)
            seen += len(lane_prediction.seed)
        model.apply(prediction)
    assert seen > 0


def test_bp_caps_replay_a_readout():
    model = loaded("hgp8", with_bp=True, max_logicals=64)
    rng = np.random.default_rng(12)
    data = [rng.integers(0, 2, model.code.n).astype(np.uint8) for _ in (0, 1)]
    beats = model.readout_beats(*data)
    uncut = model.predict(beats, 1, BP_ON)
    capped = model.predict(beats, 1, BP_ON, bp_caps=[0, 0])
    assert uncut.lanes[0].bp_iterations > 0
    for lane in (0, 1):
        assert capped.lanes[lane].bp_iterations == 0 and capped.lanes[lane].seed == []
        assert np.array_equal(capped.lanes[lane].parity(0, 0), uncut.lanes[lane].parity(0, 0))
