# Soft reliability model tests

import functools

import numpy as np
import pytest

from bp_reference import reference_bp
from model import block, bp, bp_schedule, codes, gf2, noise, tables, window

PARAMETERS = {"flip_cap": 1024, "deadline": 1000, "readout_limit": 8000}
BP_ON = dict(PARAMETERS, bp_iterations=8, bp_scale=12, bp_prior=16, bp_reserve=300)
LOW_TABLE = [0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15]


@functools.lru_cache(maxsize=None)
def compiled(name):
    code = codes.named_code(name)
    return tuple(bp_schedule.compile_schedule(tables.lane_tables(*code.lane_matrices(lane), code.n), 512, seed=lane,
                                              search_time=2) for lane in (0, 1))


@functools.lru_cache(maxsize=None)
def operators(name):
    return gf2.logical_operators(codes.named_code(name))


def loaded(model, name="hgp16"):
    model.load_code(codes.named_code(name), compiled(name), operators(name))
    return model


def single_model():
    return loaded(block.BlockModel(512, 256, 24, readout=True, max_logicals=64))


def window_model(length):
    model = window.WindowBlockModel(512, 256, 24, readout=True, max_logicals=64, check=True)
    assert model.write_window(length)
    model.clear_frame()
    return loaded(model)


def round_beats(prediction):
    # Every output beat of the round as (tdata, tuser), corrections, status, parities
    beats = []
    for lane in (0, 1):
        beats += [(data, block.beat_user(block.BEAT_CORRECTION, lane)) for data in prediction.lanes[lane].correction_beats()]
    for lane in (0, 1):
        beats.append((prediction.status_beat(lane), block.beat_user(block.BEAT_STATUS, lane)))
    for lane in (0, 1):
        beats += [(data, block.beat_user(block.BEAT_READOUT, lane)) for data in prediction.parity_beats(lane)]
    return beats


# Soft frame layout

def test_class_packing_places_check_16k_plus_i_at_bits_4i():
    classes = np.arange(40) % 16
    beats = block.pack_classes(classes)
    assert len(beats) == 3
    for check in range(40):
        k, i = divmod(check, 16)
        assert beats[k] >> (4 * i) & 0xF == check % 16
    assert beats[2] >> 32 == 0
    assert np.array_equal(block.unpack_classes(beats, 40), classes)
    print("check 16k+i sits in bits 4i+3:4i of beat k, padding is zero")


def test_soft_frame_length_and_framing():
    model = single_model()
    code = model.code
    assert model.expected_beats(0) == 6
    assert model.soft_section_beats() == 12 + 12
    assert model.expected_beats(0, soft=True) == 30
    assert model.expected_beats(1, soft=True) == model.expected_beats(1)
    rng = np.random.default_rng(3)
    syn = [rng.integers(0, 2, code.mz), rng.integers(0, 2, code.mx)]
    classes = [rng.integers(0, 16, code.mz), rng.integers(0, 16, code.mx)]
    beats = model.soft_syndrome_beats(syn[0], syn[1], classes[0], classes[1])
    assert len(beats) == 30
    soft = dict(BP_ON, soft=1)
    assert model.frame_kind(beats, 0, True) == block.KIND_DECODE
    assert model.predict(beats, 0, soft).kind == block.KIND_DECODE
    for wrong in (beats[:6], beats[:29], beats + [0]):
        assert model.predict(wrong, 0, soft).kind == block.KIND_FRAMING
    assert model.predict(beats, 0, BP_ON).kind == block.KIND_FRAMING
    assert model.predict(beats[:6], 0, BP_ON).kind == block.KIND_DECODE

    # Unpack the lanes' classes in order, X lane first
    unpacked = model.unpack_soft(beats)
    assert all(np.array_equal(unpacked[lane], classes[lane]) for lane in (0, 1))
    prediction = model.predict(beats, 0, soft)
    assert prediction.soft and all(np.array_equal(prediction.classes[lane], classes[lane]) for lane in (0, 1))
    assert all(np.array_equal(prediction.measured[lane], syn[lane]) for lane in (0, 1))

    # A readout keeps its hard length and a hard round whatever SOFT is
    data = model.readout_beats(np.zeros(code.n, np.uint8), np.zeros(code.n, np.uint8))
    readout = model.predict(data, 1, soft)
    assert readout.kind == block.KIND_READOUT and not readout.soft and readout.classes is None
    assert model.predict(data + model.class_beats(*classes), 1, soft).kind == block.KIND_FRAMING

    # Without a code every frame is NO_CODE, and nothing changes
    empty = block.BlockModel(512, 256, 24)
    assert empty.predict(beats, 0, soft).kind == block.KIND_NO_CODE
    print("soft frame is 30 beats on the 400-qubit code, any other length is FRAMING, readouts stay hard")


def test_framing_and_no_code_soft_rounds_change_nothing():
    for model in (single_model(), window_model(2)):
        code = model.code
        rng = np.random.default_rng(5)
        syn = [rng.integers(0, 2, code.mz), rng.integers(0, 2, code.mx)]
        classes = [rng.integers(0, 16, code.mz), rng.integers(0, 16, code.mx)]
        params = dict(BP_ON, soft=1, llr_table=LOW_TABLE)
        model.run_round(model.soft_syndrome_beats(*syn, *classes), 0, params)
        frame = [lane.copy() for lane in model.frame]
        previous = [lane.copy() for lane in getattr(model, "previous", [])]
        number = model.round_number
        beats = model.soft_syndrome_beats(*syn, *classes)
        prediction = model.predict(beats[:-1], 0, params)
        assert prediction.kind == block.KIND_FRAMING
        assert all(lane.stop == block.STOP_FRAMING and lane.flips == 0 for lane in prediction.lanes)
        model.apply(prediction)
        assert model.round_number == number + 1
        assert all(np.array_equal(a, b) for a, b in zip(frame, model.frame))
        assert all(np.array_equal(a, b) for a, b in zip(previous, getattr(model, "previous", [])))
    print("a FRAMING soft round leaves the frame and the layers as they were")


# BP with limits

def test_limit_applies_to_both_minima():
    # One check of three edges, posteriors at the prior 20: hard messages are
    # 12 * 20 >> 4 = 15, and a limit of 4 gives 12 * 4 >> 4 = 3 on every edge
    check_tables = bp.empty_tables(512)
    for q, slot in enumerate([0, 32, 64]):
        check_tables.placement[slot] = q
    check_tables.words[0, 0] = bp.schedule_word([(0, 0), (32, 0), (64, 0)], check=0, first=True, last=True)
    check_tables.beats = 1
    hard = bp.bp_run(check_tables, np.array([1]), 1, 12, 20)
    assert hard.posteriors[[0, 32, 64]].tolist() == [5, 5, 5]
    table = bp.reset_table()
    table[6] = 4
    soft = bp.bp_run(check_tables, np.array([1]), 1, 12, 20, classes=np.array([6]), llr_table=table)
    assert soft.posteriors[[0, 32, 64]].tolist() == [17, 17, 17]
    assert bp.bp_run(check_tables, np.array([1]), 1, 12, 20, classes=np.array([5]), llr_table=table).posteriors[
        [0, 32, 64]].tolist() == [5, 5, 5]

    # Unequal posteriors after one iteration: the second minimum is limited as well
    two = bp.bp_run(check_tables, np.array([1]), 2, 12, 20, classes=np.array([6]), llr_table=table)
    assert two.posteriors[[0, 32, 64]].tolist() == [17, 17, 17]
    assert not two.converged

    # A limit of zero silences the check, so BP leaves the prior alone
    table[6] = 0
    silent = bp.bp_run(check_tables, np.array([1]), 1, 12, 20, classes=np.array([6]), llr_table=table)
    assert silent.posteriors[[0, 32, 64]].tolist() == [20, 20, 20] and silent.seed == []
    print("lambda 4 turns messages of 15 into 3, lambda 0 leaves the posteriors at the prior")


def test_low_limit_silences_a_check():
    # Qubit 0 in checks 0 and 1, qubit 1 in check 0, qubit 2 in check 1, both
    # checks unsatisfied, prior 8. Hard BP flips qubit 0: check 0 sends 6 to
    # qubits 0 and 1 (posteriors 2), then check 1 sends 6 to qubit 0 (-4) and
    # 1 to qubit 2 (7). With check 1 limited to 0 only check 0 speaks, its 6
    # stays below the prior, and nothing is seeded.
    check_tables = bp.empty_tables(512)
    check_tables.placement[0] = 0
    check_tables.placement[32] = 1
    check_tables.placement[64] = 2
    check_tables.words[0, 0] = bp.schedule_word([(0, 0), (32, 0)], check=0, first=True, last=True)
    check_tables.words[0, 9] = bp.schedule_word([(0, 0), (64, 0)], check=1, first=True, last=True)
    check_tables.beats = 10
    live = np.array([1, 1])
    hard = bp.bp_run(check_tables, live, 1, 12, 8)
    assert hard.posteriors[[0, 32, 64]].tolist() == [-4, 2, 7] and hard.seed == [0]
    # A limit of 4 on check 1 sits between its minima 2 (qubit 0) and 8
    # (qubit 2), so only qubit 0's message changes: 12 * 4 >> 4 = 3 for 6
    table = bp.reset_table()
    table[5] = 4
    between = bp.bp_run(check_tables, live, 1, 12, 8, classes=np.array([15, 5]), llr_table=table)
    assert between.posteriors[[0, 32, 64]].tolist() == [-1, 2, 7] and between.seed == [0]

    table[0] = 0
    for iterations in (1, 8):
        soft = bp.bp_run(check_tables, live, iterations, 12, 8, classes=np.array([15, 0]), llr_table=table)
        assert soft.posteriors[[0, 32, 64]].tolist() == [2, 2, 8] and soft.seed == []
        assert soft.iterations_run == iterations and not soft.converged
    print(f"hard seed {hard.seed}, with check 1 silenced {soft.seed}")


@pytest.mark.parametrize("seed", [1, 2])
def test_batch_limits_match_the_running_minima_reference(seed):
    # Random soft rounds on the 400-qubit code against the scalar reference,
    # whose running minima start at lambda
    code = codes.named_code("hgp16")
    lane_bp = compiled("hgp16")[0]
    rng = np.random.default_rng(seed)
    batch = 12
    live = (rng.random((batch, code.mz)) < 0.06).astype(np.uint8)
    classes = rng.integers(0, 16, (batch, code.mz))
    table = sorted(rng.integers(0, 128, 16).tolist())
    result = bp.bp_run_batch(lane_bp, live, 8, 12, 16, classes=classes, llr_table=table)
    differs = 0
    for row in range(batch):
        limits = [table[value] for value in classes[row]]
        run, converged, posterior = reference_bp(lane_bp.words, lane_bp.beats, lane_bp.slots, live[row], 8, 12, 16,
                                                 limits)
        assert (run, converged) == (result.iterations_run[row], result.converged[row])
        assert posterior == result.posteriors[row].tolist()
        hard = bp.bp_run(lane_bp, live[row], 8, 12, 16)
        differs += hard.posteriors.tolist() != posterior
    assert differs > 0
    print(f"{batch} soft rounds equal the reference, {differs} differ from hard BP")


def test_reset_table_gives_hard_bp_bit_for_bit():
    code = codes.named_code("hgp16")
    rng = np.random.default_rng(11)
    for lane in (0, 1):
        lane_bp = compiled("hgp16")[lane]
        live = (rng.random((40, code.mz)) < 0.05).astype(np.uint8)
        classes = rng.integers(0, 16, live.shape)
        for scale in (1, 12, 15):
            hard = bp.bp_run_batch(lane_bp, live, 8, scale, 16)
            soft = bp.bp_run_batch(lane_bp, live, 8, scale, 16, classes=classes, llr_table=bp.reset_table())
            assert np.array_equal(hard.posteriors, soft.posteriors)
            assert np.array_equal(hard.iterations_run, soft.iterations_run)
            assert np.array_equal(hard.converged, soft.converged)
            assert hard.seeds == soft.seeds
    print("the reset table gives hard BP's posteriors, iterations and seeds at scales 1, 12 and 15")


# Block model against the hard block model

def shot_rounds(code, rng, q=0.01):
    # A shot of phenomenological soft rounds and its readout
    lanes = noise.soft_phenomenological_shots(code, 6, 0.01, q, 1, rng)
    return lanes, noise.shot_frames(lanes, 0), noise.soft_shot_frames(lanes, 0)


@pytest.mark.parametrize("length", [1, 2])
def test_soft_rounds_under_the_reset_table_equal_hard_rounds(length):
    # The same shots sent hard with SOFT = 0 and soft under the reset table
    hard_model = single_model() if length == 1 else window_model(2)
    soft_model = single_model() if length == 1 else window_model(2)
    other_model = single_model() if length == 1 else window_model(2)
    code = hard_model.code
    rng = np.random.default_rng(20 + length)
    rounds = 0
    bp_rounds = 0
    for shot in range(6):
        lanes, hard_frames, soft_frames = shot_rounds(code, rng)
        for (hard_beats, tuser), (soft_beats, soft_tuser) in zip(hard_frames, soft_frames):
            assert tuser == soft_tuser
            hard = hard_model.predict(hard_beats, tuser, BP_ON)
            soft = soft_model.predict(soft_beats, tuser, dict(BP_ON, soft=1))
            # SOFT = 0 ignores the table, however low
            other = other_model.predict(hard_beats, tuser, dict(BP_ON, soft=0, llr_table=LOW_TABLE))
            assert soft.kind == hard.kind == other.kind
            assert soft.soft == (not tuser) and not hard.soft and not other.soft
            assert round_beats(hard) == round_beats(soft) == round_beats(other)
            for lane in (0, 1):
                assert hard.lanes[lane].seed == soft.lanes[lane].seed == other.lanes[lane].seed
                assert hard.lanes[lane].bp_iterations == soft.lanes[lane].bp_iterations
                bp_rounds += hard.lanes[lane].bp_result is not None
            if tuser:
                assert all(np.array_equal(hard.lanes[lane].parity(), soft.lanes[lane].parity()) for lane in (0, 1))
            for model, prediction in ((hard_model, hard), (soft_model, soft), (other_model, other)):
                model.apply(prediction)
            assert all(np.array_equal(a, b) for a, b in zip(hard_model.frame, soft_model.frame))
            rounds += 1
        for model in (hard_model, soft_model, other_model):
            model.clear_frame()
    assert bp_rounds > 20
    print(f"W = {length}: {rounds} rounds and readouts, {bp_rounds} lane decodes with BP, every beat equal")


@pytest.mark.parametrize("length", [1, 2])
def test_low_table_changes_bp_in_soft_rounds_only(length):
    # The block model's soft BP is bp_run with the round's classes, and a low
    # table changes some rounds while the readouts stay hard
    soft_model = single_model() if length == 1 else window_model(2)
    hard_model = single_model() if length == 1 else window_model(2)
    rng = np.random.default_rng(40 + length)
    changed = 0
    params = dict(BP_ON, soft=1, llr_table=LOW_TABLE)
    for shot in range(4):
        lanes, hard_frames, soft_frames = shot_rounds(soft_model.code, rng, q=0.05)
        for (hard_beats, tuser), (soft_beats, _) in zip(hard_frames, soft_frames):
            hard_model.frame = [lane.copy() for lane in soft_model.frame]
            if length == 2:
                hard_model.previous = [lane.copy() for lane in soft_model.previous]
            hard_model.round_number = soft_model.round_number
            soft = soft_model.predict(soft_beats, tuser, params)
            hard = hard_model.predict(hard_beats, tuser, BP_ON)
            for lane in (0, 1):
                result = soft.lanes[lane].bp_result
                if result is None:
                    continue
                if tuser:
                    assert result.posteriors.tolist() == hard.lanes[lane].bp_result.posteriors.tolist()
                    continue
                syndrome = soft.lanes[lane].layers_start[-1] if length == 2 else \
                    soft.measured[lane] ^ soft_model.frame_syndrome(lane)
                expected = bp.bp_run(soft_model.bp_tables[lane], syndrome, 8, 12, 16, classes=soft.classes[lane],
                                     llr_table=LOW_TABLE)
                assert result.posteriors.tolist() == expected.posteriors.tolist()
                changed += result.posteriors.tolist() != hard.lanes[lane].bp_result.posteriors.tolist()
            if tuser:
                assert round_beats(soft) == round_beats(hard)
            soft_model.apply(soft)
        soft_model.clear_frame()
    assert changed > 0
    print(f"W = {length}: a low table changed BP's posteriors in {changed} lane decodes, readouts stayed hard")


# Gaussian readout model

def test_sigma_and_study_table():
    q = 0.003
    sigma = noise.readout_sigma(q)
    assert abs(sigma - 1 / 2.7477813) < 1e-6
    unit = noise.units_per_nat(0.003)
    assert abs(unit - 16 / np.log(0.997 / 0.003)) < 1e-12
    table = noise.study_table(0.003)
    assert table == [int(np.floor(unit * (k + 0.5) + 0.5)) for k in range(15)] + [127]
    assert table[:4] == [1, 4, 7, 10] and table[14] == 40 and table[15] == 127
    assert all(entry <= 127 for entry in noise.study_table(0.4))
    assert noise.study_table(0.4)[14] == 127
    print(f"sigma {sigma:.5f} at q = 0.3%, U {unit:.4f} units per nat, table {table}")


@pytest.mark.parametrize("q", [0.003, 0.02])
def test_class_histograms_follow_the_gaussian_model(q):
    # Flip rate within 5 standard deviations, each class's count within 5
    # standard deviations of its binomial expectation plus 3 counts
    rng = np.random.default_rng(77)
    shape = (400, 10, 192)
    exact = noise.LaneShots(syndromes=np.zeros(shape, np.uint8), data=np.zeros((400, 0), np.uint8))
    shots = noise.add_soft_readings(exact, q, rng)
    count = shots.flips.size
    flipped = int(shots.flips.sum())
    assert abs(flipped - q * count) <= 5 * np.sqrt(count * q * (1 - q))
    assert np.array_equal(shots.syndromes, shots.flips)
    correct, wrong = noise.class_probabilities(q)
    assert abs(correct.sum() - 1) < 1e-9 and abs(wrong.sum() - 1) < 1e-9
    for probabilities, mask in ((correct, shots.flips == 0), (wrong, shots.flips == 1)):
        total = int(mask.sum())
        counts = np.bincount(shots.classes[mask], minlength=16)
        expected = probabilities * total
        bound = 5 * np.sqrt(total * probabilities * (1 - probabilities)) + 3
        assert (np.abs(counts - expected) <= bound).all(), (counts, expected.round(1))
    # A flipped reading is mostly in the lowest classes, well below a correct one
    levels = np.arange(16)
    assert wrong[:3].sum() > 0.5 and (wrong * levels).sum() + 5 < (correct * levels).sum()
    print(f"q {q}: {flipped} flips of {count}, class histograms within the stated bounds")


def test_class_edges_follow_the_llr():
    q = 0.003
    sigma = noise.readout_sigma(q)
    signals = np.array([0.0, 0.999, 1.001, 14.999, 15.0, 30.0, -0.5]) * sigma ** 2 / 2
    assert noise.readout_classes(signals, q).tolist() == [0, 0, 1, 14, 15, 15, 0]


def test_circuit_level_flips_are_the_noisy_measurement():
    # Stim's ancillas are exact, the flips come from the model at rate p
    code = codes.named_code("hgp8")
    p = 0.02
    lanes = noise.soft_circuit_shots(code, 5, p, 400, 12)
    for lane in lanes:
        count = lane.flips.size
        assert abs(int(lane.flips.sum()) - p * count) <= 5 * np.sqrt(count * p * (1 - p))
        assert lane.classes.shape == lane.syndromes.shape
    memory = noise.memory_circuit(code, "Z", 2, p, ancilla_noise=False)
    text = str(memory.circuit)
    assert text.count("MX(") == 0 and sum(line.startswith("M(") for line in text.splitlines()) == 1
    exact = noise.memory_circuit(code, "Z", 2, 0.0)
    sampled = noise.sample_memory(exact, 3, 1)
    assert not sampled.syndromes.any()
    print(f"circuit-level flip rate within bounds on {lanes[0].flips.size} readings, ancilla measurements exact")


# Study loop

def test_study_lanes_match_the_block_model_in_soft_rounds():
    # The study's batched lane loop with classes against the window block
    # model fed soft frames, compared on the readout parities
    from model import window_study

    code = codes.named_code("hgp8")
    lane_tables = [tables.lane_tables(*code.lane_matrices(lane), code.n) for lane in (0, 1)]
    shots = noise.soft_phenomenological_shots(code, 4, 0.01, 0.03, 6, np.random.default_rng(8))
    params = dict(BP_ON, soft=1, llr_table=LOW_TABLE)
    for length in (1, 2):
        corrected = [window_study.run_lane(lane_tables[lane], shots[lane].syndromes, shots[lane].data, length,
                                           compiled("hgp8")[lane], window.BP_NEWER, check=True,
                                           classes=shots[lane].classes, llr_table=LOW_TABLE) for lane in (0, 1)]
        hard = [window_study.run_lane(lane_tables[lane], shots[lane].syndromes, shots[lane].data, length,
                                      compiled("hgp8")[lane], window.BP_NEWER) for lane in (0, 1)]
        model = window.WindowBlockModel(512, 256, 24, readout=True, max_logicals=64, check=True)
        assert model.write_window(length)
        model.load_code(code, compiled("hgp8"), operators("hgp8"))
        for shot in range(6):
            for beats, tuser in noise.soft_shot_frames(shots, shot):
                prediction = model.predict(beats, tuser, params)
                assert prediction.kind == (block.KIND_READOUT if tuser else block.KIND_DECODE)
                if tuser:
                    for lane in (0, 1):
                        expected = (operators("hgp8")[lane].astype(np.int64) @ corrected[lane][shot]) & 1
                        assert np.array_equal(prediction.lanes[lane].parity(), expected)
                model.apply(prediction)
        differs = sum(int((corrected[lane] != hard[lane]).any(axis=1).sum()) for lane in (0, 1))
        print(f"W = {length}: study loop equals the block model on soft frames, {differs} shot lanes differ from hard")


def test_soft_study_script_runs():
    import os
    import subprocess
    import sys

    script = os.path.join(os.path.dirname(noise.__file__), "soft_study.py")
    result = subprocess.run([sys.executable, script, "--shots", "4", "--processes", "1", "--chunk", "4",
                             "--points", "1", "3", "--budget", "0"], capture_output=True, text=True, timeout=600)
    print(result.stdout[-1500:])
    # The target point stops short of 100 hard failures, so its verdict stays open
    assert result.returncode == 3, result.stderr[-2000:]
    lines = result.stdout.splitlines()
    rows = [line.split() for line in lines if line.startswith(("phen.", "circuit"))
            and line.split()[-2] in ("-", "short", "met", "MISSED")]
    assert len(rows) == 4
    assert [row[-2] for row in rows] == ["short", "-", "-", "-"]
    assert all(int(row[-7]) == 4 and 0 <= int(row[-6]) <= 4 and 0 <= int(row[-5]) <= 4 for row in rows)
