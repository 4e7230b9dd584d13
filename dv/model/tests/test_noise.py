# Noise model tests

import numpy as np
import pytest
import stim

from model import block, codes, gf2, noise, tables, window, window_study


def parity(matrix, vectors):
    return ((np.asarray(vectors, dtype=np.int64) @ np.asarray(matrix, dtype=np.int64).T) & 1).astype(np.uint8)


def layers_of(syndromes):
    # Change of the measured syndrome from round to round
    earlier = np.concatenate([np.zeros_like(syndromes[:, :1]), syndromes[:, :-1]], axis=1)
    return syndromes ^ earlier


@pytest.mark.parametrize("name", ["surface3", "hgp8", "hgp16"])
def test_edge_colouring(name):
    code = codes.named_code(name)
    for checks in (code.hx, code.hz):
        layers = noise.edge_colouring(checks)
        degree = max(checks.sum(axis=1).max(), checks.sum(axis=0).max())
        edges = [edge for layer in layers for edge in layer]
        print(f"{name}: {len(layers)} colours for degree {degree}, {len(edges)} edges")
        assert len(layers) == degree
        assert sorted(edges) == sorted(zip(*np.nonzero(checks)))
        for layer in layers:
            assert len({c for c, _ in layer}) == len(layer) == len({q for _, q in layer})


@pytest.mark.parametrize("name", ["surface3", "hgp8"])
@pytest.mark.parametrize("basis", ["Z", "X"])
def test_noiseless_memory(name, basis):
    # Every detector and observable is deterministic, the lane's syndromes are
    # zero and the readout is a stabilizer of the lane's generators
    code = codes.named_code(name)
    lane = 0 if basis == "Z" else 1
    gens, checks = code.lane_matrices(lane)
    memory = noise.memory_circuit(code, basis, 4, 0.0)
    assert isinstance(memory.circuit, stim.Circuit)
    memory.circuit.detector_error_model()
    shots = noise.sample_memory(memory, 16, 3)
    assert shots.syndromes.shape == (16, 4, checks.shape[0]) and shots.data.shape == (16, code.n)
    assert not shots.syndromes.any()
    assert not parity(checks, shots.data).any()
    assert not parity(memory.logicals, shots.data).any()
    assert gf2.RowSpace(gens).contains(shots.data).all()
    # The readout is random within the stabilizer, so the bits themselves vary
    print(f"{name} {basis}: {len({row.tobytes() for row in shots.data})} distinct readouts of 16")


def test_detectors_match_layers():
    # stim's detection events are the layers of the lane's syndromes, and its
    # observables the logical parities of the readout
    code = codes.named_code("hgp8")
    for basis in "ZX":
        lane = 0 if basis == "Z" else 1
        memory = noise.memory_circuit(code, basis, 5, 0.004)
        sampler = memory.circuit.compile_sampler(seed=11)
        records = sampler.sample(200)
        events, observables = memory.circuit.compile_m2d_converter().convert(measurements=records,
                                                                             separate_observables=True)
        syndromes = records[:, memory.lane_records].astype(np.uint8)
        data = records[:, memory.data_records].astype(np.uint8)
        checks = code.lane_matrices(lane)[1]
        final = parity(checks, data) ^ syndromes[:, -1]
        expected = np.concatenate([layers_of(syndromes).reshape(200, -1), final], axis=1)
        assert np.array_equal(events.astype(np.uint8), expected)
        assert np.array_equal(observables.astype(np.uint8), parity(memory.logicals, data))
        print(f"basis {basis}: {int(expected.sum())} detection events in 200 shots")
        assert expected.sum() > 0


@pytest.mark.parametrize("basis", ["Z", "X"])
def test_injected_data_and_measurement_faults(basis):
    code = codes.named_code("hgp8")
    lane = 0 if basis == "Z" else 1
    checks = code.lane_matrices(lane)[1]
    qubit, check, rounds = 37, 5, 4
    memory = noise.memory_circuit(code, basis, rounds, 0.0, faults={(1, "data"): [qubit], (2, "measure"): [check]})
    shots = noise.sample_memory(memory, 4, 5)
    layers = layers_of(shots.syndromes)
    expected = np.zeros((rounds, checks.shape[0]), dtype=np.uint8)
    expected[1] = checks[:, qubit]
    expected[2, check] ^= 1
    expected[3, check] ^= 1
    assert all(np.array_equal(layers[shot], expected) for shot in range(4))
    error = np.zeros(code.n, dtype=np.uint8)
    error[qubit] = 1
    assert np.array_equal(parity(checks, shots.data), np.tile(checks[:, qubit], (4, 1)))
    assert np.array_equal(parity(memory.logicals, shots.data), np.tile(parity(memory.logicals, error), (4, 1)))

    # A window of two rounds commits the data fault in the round after it shows
    # and leaves the lone measurement fault alone
    lane_tables = tables.lane_tables(*code.lane_matrices(lane), code.n)
    trace = []
    corrected = window_study.run_lane(lane_tables, shots.syndromes[:1], shots.data[:1], 2, check=True, trace=trace)
    print(f"basis {basis}: flips per round {trace}")
    assert trace == [(0, 0), (1, 0), (2, 1), (3, 0), (4, 0)]
    assert gf2.RowSpace(code.lane_matrices(lane)[0]).contains(corrected)[0]


@pytest.mark.parametrize("basis", ["Z", "X"])
def test_hook_fault_spreads_over_part_of_a_generator(basis):
    code = codes.named_code("hgp8")
    lane = 0 if basis == "Z" else 1
    gens, checks = code.lane_matrices(lane)
    gen, after = 9, 2
    memory = noise.memory_circuit(code, basis, 3, 0.0, faults={(1, "hook"): [(gen, after)]})
    later = sorted(q for index, layer in enumerate(memory.gen_layers) if index > after for c, q in layer if c == gen)
    assert 0 < len(later) < gens[gen].sum()
    error = np.zeros(code.n, dtype=np.uint8)
    error[later] = 1
    shots = noise.sample_memory(memory, 2, 7)
    layers = layers_of(shots.syndromes)
    # The lane's own checks are measured first in the Z round and last in the X round
    seen = 2 if basis == "Z" else 1
    assert np.array_equal(layers[0, seen], parity(checks, error[None, :])[0])
    assert not np.delete(layers[0], seen, axis=0).any()
    print(f"basis {basis}: hook on generator {gen} after layer {after} flips qubits {later}, seen in round {seen}")

    # One flip of a subset of that generator corrects it up to the generator
    lane_tables = tables.lane_tables(gens, checks, code.n)
    outcome = window.lane_round(lane_tables, layers[0, seen], 1024, check=True)
    assert outcome.stop == block.STOP_CONVERGED and len(outcome.plan.commits) == 1
    residual = error.copy()
    residual[outcome.plan.commits[0].qubits] ^= 1
    assert not residual.any() or np.array_equal(residual, gens[gen])


def test_phenomenological_rates():
    code = codes.named_code("hgp8")
    rng = np.random.default_rng(8)
    p, q, rounds, shots = 0.02, 0.03, 6, 400
    lanes = noise.phenomenological_shots(code, rounds, p, q, shots, rng)
    for lane, lane_shots in enumerate(lanes):
        gens, checks = code.lane_matrices(lane)
        assert lane_shots.syndromes.shape == (shots, rounds, checks.shape[0])
        # The readout holds the errors of every round under a stabilizer
        final_error_syndrome = parity(checks, lane_shots.data)
        flips = final_error_syndrome ^ lane_shots.syndromes[:, -1]
        rate = flips.mean()
        print(f"lane {lane}: measurement error rate {rate:.4f} against {q}")
        assert abs(rate - q) < 4 * np.sqrt(q / flips.size)
    noiseless = noise.phenomenological_shots(code, 3, 0.0, 0.0, 5, rng)
    for lane, lane_shots in enumerate(noiseless):
        assert not lane_shots.syndromes.any()
        assert gf2.RowSpace(code.lane_matrices(lane)[0]).contains(lane_shots.data).all()


def test_shot_frames_follow_the_frame_layout():
    code = codes.named_code("hgp8")
    lanes = noise.circuit_shots(code, 3, 0.01, 2, 4)
    model = block.BlockModel(512, 256, 24, readout=True, max_logicals=64)
    model.load_code(code, None, gf2.logical_operators(code))
    frames = noise.shot_frames(lanes, 1)
    assert [tuser for _, tuser in frames] == [0, 0, 0, 1]
    for number, (beats, tuser) in enumerate(frames[:3]):
        assert model.frame_kind(beats, tuser) == block.KIND_DECODE
        assert beats == model.syndrome_beats(lanes[0].syndromes[1, number], lanes[1].syndromes[1, number])
    beats, tuser = frames[3]
    assert model.frame_kind(beats, tuser) == block.KIND_READOUT
    assert beats == model.readout_beats(lanes[0].data[1], lanes[1].data[1])
