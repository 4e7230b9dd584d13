# Circuit-level and phenomenological noise

import math
from dataclasses import dataclass
from statistics import NormalDist

import numpy as np

from . import bp
from .block import BP_PRIOR_RESET, BlockModel, pack_classes
from .gf2 import logical_operators

# Memory bases: a Z-basis memory feeds the X lane, an X-basis memory the Z lane
BASIS_OF_LANE = {0: "Z", 1: "X"}


def edge_colouring(checks):
    # Colour the edges of the bipartite Tanner graph with as many colours as
    # its largest degree, flipping a two-coloured path where both ends clash
    checks = np.asarray(checks, dtype=np.uint8)
    rows, columns = np.nonzero(checks)
    degree = int(max(checks.sum(axis=1).max(initial=0), checks.sum(axis=0).max(initial=0)))
    at_check = [dict() for _ in range(checks.shape[0])]
    at_qubit = [dict() for _ in range(checks.shape[1])]

    def free(table):
        return next(colour for colour in range(degree) if colour not in table)

    for c, q in zip(rows.tolist(), columns.tolist()):
        a = free(at_check[c])
        b = free(at_qubit[q])
        if a in at_qubit[q]:
            # Walk the path of colours a, b, a, ... from q and swap them
            path = []
            node, on_qubit, colour = q, True, a
            while True:
                table = at_qubit[node] if on_qubit else at_check[node]
                if colour not in table:
                    break
                other = table[colour]
                path.append((node, other, on_qubit, colour))
                node, on_qubit = other, not on_qubit
                colour = b if colour == a else a
            for node, other, on_qubit, colour in path:
                qubit, check = (node, other) if on_qubit else (other, node)
                del at_qubit[qubit][colour]
                del at_check[check][colour]
            for node, other, on_qubit, colour in path:
                qubit, check = (node, other) if on_qubit else (other, node)
                swapped = b if colour == a else a
                at_qubit[qubit][swapped] = check
                at_check[check][swapped] = qubit
        at_check[c][a] = q
        at_qubit[q][a] = c
    layers = [[] for _ in range(degree)]
    for c, table in enumerate(at_check):
        for colour, q in table.items():
            layers[colour].append((c, q))
    return [sorted(layer) for layer in layers if layer]


def _targets(qubits):
    return " ".join(str(int(q)) for q in qubits)


class _Builder:
    # Collects the circuit as text, which stim parses once
    def __init__(self, p):
        self.lines = []
        self.p = p
        self.records = 0

    def gate(self, name, qubits, argument=None):
        if len(qubits):
            self.lines.append(f"{name}{'' if argument is None else f'({argument!r})'} {_targets(qubits)}")

    def noise1(self, qubits):
        if self.p > 0:
            self.gate("DEPOLARIZE1", sorted(qubits), self.p)

    def reset(self, gate, qubits, idle):
        self.gate(gate, qubits)
        self.noise1(list(qubits) + list(idle))
        self.lines.append("TICK")

    def measure(self, gate, qubits, idle, noisy=True):
        first = self.records
        self.gate(gate, qubits, self.p if self.p > 0 and noisy else None)
        self.records += len(qubits)
        self.noise1(idle)
        self.lines.append("TICK")
        return np.arange(first, self.records)

    def cnot_layer(self, pairs, active):
        targets = [index for pair in pairs for index in pair]
        self.gate("CX", targets)
        if self.p > 0:
            self.gate("DEPOLARIZE2", targets, self.p)
        self.noise1(sorted(set(active) - set(targets)))
        self.lines.append("TICK")


@dataclass
class MemoryCircuit:
    circuit: object
    basis: str
    rounds: int
    lane_records: np.ndarray
    data_records: np.ndarray
    checks: np.ndarray
    logicals: np.ndarray
    gen_layers: list = None


def memory_circuit(code, basis, rounds, p, faults=None, ancilla_noise=True):
    # Memory experiment in the given basis, with every noise location at p.
    # faults adds deterministic errors: (round, "data") lists data qubits hit
    # before that round's extraction (round `rounds` is the readout), (round,
    # "measure") lists lane checks whose ancilla is flipped just before it is
    # measured, and (round, "hook") lists (generator, layer) pairs whose
    # ancilla is hit after that CNOT layer, so the later CNOTs spread the
    # error over part of the generator's support. Without ancilla_noise the
    # check measurements are exact and the data readout keeps its flips.
    import stim

    faults = faults or {}
    n, mz, mx = code.n, code.mz, code.mx
    data = list(range(n))
    z_ancillas = list(range(n, n + mz))
    x_ancillas = list(range(n + mz, n + mz + mx))
    z_layers = edge_colouring(code.hz)
    x_layers = edge_colouring(code.hx)
    lane = 0 if basis == "Z" else 1
    error_gate = "X" if basis == "Z" else "Z"
    builder = _Builder(p)
    builder.reset("R" if basis == "Z" else "RX", data, [])
    lane_records = []
    z_records = []
    x_records = []
    for number in range(rounds):
        if faults.get((number, "data")):
            builder.gate(error_gate, list(faults[(number, "data")]))

        hooks = {}
        for gen, after in faults.get((number, "hook"), []):
            hooks.setdefault(after, []).append(gen)

        # Measure the Z checks
        builder.reset("R", z_ancillas, data)
        for index, layer in enumerate(z_layers):
            builder.cnot_layer([(q, n + c) for c, q in layer], data + z_ancillas)
            if basis == "X" and index in hooks:
                builder.gate("Z", [n + gen for gen in hooks[index]])
        if basis == "Z" and faults.get((number, "measure")):
            builder.gate("X", [n + c for c in faults[(number, "measure")]])
        z_records.append(builder.measure("M", z_ancillas, data, ancilla_noise))

        # Measure the X checks
        builder.reset("RX", x_ancillas, data)
        for index, layer in enumerate(x_layers):
            builder.cnot_layer([(n + mz + c, q) for c, q in layer], data + x_ancillas)
            if basis == "Z" and index in hooks:
                builder.gate("X", [n + mz + gen for gen in hooks[index]])
        if basis == "X" and faults.get((number, "measure")):
            builder.gate("Z", [n + mz + c for c in faults[(number, "measure")]])
        x_records.append(builder.measure("MX", x_ancillas, data, ancilla_noise))
        lane_records.append(z_records[-1] if basis == "Z" else x_records[-1])

    # Read out the data
    if faults.get((rounds, "data")):
        builder.gate(error_gate, list(faults[(rounds, "data")]))
    data_records = builder.measure("M" if basis == "Z" else "MX", data, [])

    # Compare each lane check with its last value, and the readout with the last round
    checks = code.hz if basis == "Z" else code.hx
    total = builder.records

    def rec(record):
        return f"rec[{int(record) - total}]"

    for number, records in enumerate(lane_records):
        for c, record in enumerate(records):
            earlier = f" {rec(lane_records[number - 1][c])}" if number else ""
            builder.lines.append(f"DETECTOR({c}, {number}) {rec(record)}{earlier}")
    for c in range(checks.shape[0]):
        targets = [rec(data_records[q]) for q in np.flatnonzero(checks[c])]
        if rounds:
            targets.append(rec(lane_records[-1][c]))
        builder.lines.append(f"DETECTOR({c}, {rounds}) {' '.join(targets)}")
    logicals = logical_operators(code)[lane]
    for index, operator in enumerate(logicals):
        targets = [rec(data_records[q]) for q in np.flatnonzero(operator)]
        builder.lines.append(f"OBSERVABLE_INCLUDE({index}) {' '.join(targets)}")
    circuit = stim.Circuit("\n".join(builder.lines))
    return MemoryCircuit(circuit=circuit, basis=basis, rounds=rounds, lane_records=np.array(lane_records),
                         data_records=np.asarray(data_records), checks=checks, logicals=logicals,
                         gen_layers=x_layers if basis == "Z" else z_layers)


@dataclass
class LaneShots:
    # Per shot: the lane's measured syndrome of every round and its data
    # readout, and with soft readings the flips and classes of the syndromes
    syndromes: np.ndarray
    data: np.ndarray
    flips: np.ndarray = None
    classes: np.ndarray = None


def stim_seed(*keys):
    return int(np.random.SeedSequence(list(keys)).generate_state(1, np.uint64)[0])


def sample_memory(memory, shots, seed):
    sampler = memory.circuit.compile_sampler(seed=seed)
    records = sampler.sample(shots).astype(np.uint8)
    syndromes = records[:, memory.lane_records] if memory.rounds else np.zeros((shots, 0, memory.checks.shape[0]),
                                                                                 dtype=np.uint8)
    return LaneShots(syndromes=syndromes, data=records[:, memory.data_records])


def circuit_shots(code, rounds, p, shots, seed):
    # Both lanes, each from the memory experiment in its own basis
    lanes = []
    for lane in (0, 1):
        memory = memory_circuit(code, BASIS_OF_LANE[lane], rounds, p)
        lanes.append(sample_memory(memory, shots, stim_seed(seed, lane)))
    return lanes


def _stabilizers(generators, count, rng):
    pick = rng.integers(0, 2, (count, generators.shape[0]))
    return ((pick @ generators.astype(np.int64)) & 1).astype(np.uint8)


def phenomenological_shots(code, rounds, p, q, shots, rng, readout=True):
    # Data errors p on every qubit and measurement errors q on every check,
    # each round. The readout measures the accumulated errors on top of a
    # random stabilizer of the lane's generators.
    lanes = []
    for lane in (0, 1):
        gens, checks = code.lane_matrices(lane)
        error = np.zeros((shots, code.n), dtype=np.uint8)
        syndromes = np.zeros((shots, rounds, checks.shape[0]), dtype=np.uint8)
        for number in range(rounds):
            error ^= (rng.random((shots, code.n)) < p).astype(np.uint8)
            true = ((error.astype(np.int64) @ checks.T.astype(np.int64)) & 1).astype(np.uint8)
            syndromes[:, number] = true ^ (rng.random((shots, checks.shape[0])) < q).astype(np.uint8)
        data = _stabilizers(gens, shots, rng) ^ error if readout else np.zeros((shots, 0), dtype=np.uint8)
        lanes.append(LaneShots(syndromes=syndromes, data=data))
    return lanes


def shot_frames(lanes, shot, readout=True):
    # The frames of one shot as the testbench sends them: (beats, tuser)
    frames = []
    x_lane, z_lane = lanes
    for number in range(x_lane.syndromes.shape[1]):
        frames.append((BlockModel.pack_bits(x_lane.syndromes[shot, number])
                       + BlockModel.pack_bits(z_lane.syndromes[shot, number]), 0))
    if readout:
        frames.append((BlockModel.pack_bits(x_lane.data[shot]) + BlockModel.pack_bits(z_lane.data[shot]), 1))
    return frames


# Gaussian readout model

def readout_sigma(q):
    # A correct reading has signal N(1, sigma^2), wrong below zero with probability q
    return 1.0 / NormalDist().inv_cdf(1.0 - q)


def class_edges(q):
    # Signal magnitudes at which the class steps: class k holds an LLR
    # 2|x| / sigma^2 of k to k + 1 nats, and class 15 holds 15 nats and more
    sigma = readout_sigma(q)
    return np.arange(bp.CLASSES) * sigma ** 2 / 2


def readout_classes(signals, q):
    sigma = readout_sigma(q)
    llr = 2 * np.abs(signals) / sigma ** 2
    return np.minimum(np.floor(llr), bp.CLASSES - 1).astype(np.uint8)


def readout_signals(flips, q, rng):
    # Draw each signal conditioned on whether its reading was flipped. A
    # correct reading redraws N(1, sigma^2) until it is not negative. A
    # flipped one inverts the normal distribution below Phi(-1/sigma) = q,
    # since rejection would keep only q of its draws.
    flips = np.asarray(flips, dtype=bool)
    sigma = readout_sigma(q)
    signals = 1 + sigma * rng.standard_normal(flips.shape)
    redraw = ~flips & (signals < 0)
    while redraw.any():
        signals[redraw] = 1 + sigma * rng.standard_normal(int(redraw.sum()))
        redraw = ~flips & (signals < 0)
    if flips.any():
        inverse = np.vectorize(NormalDist().inv_cdf, otypes=[np.float64])
        # Keep the level above zero, where the inverse is finite
        level = np.maximum(q * rng.random(int(flips.sum())), np.finfo(np.float64).tiny)
        signals[flips] = 1 + sigma * inverse(level)
    return signals


def class_probabilities(q):
    # Class histograms of correct and of flipped readings, from the model
    sigma = readout_sigma(q)
    edges = np.append(class_edges(q), np.inf)
    normal = NormalDist()

    def below(x):
        return 0.0 if x == -np.inf else 1.0 if x == np.inf else normal.cdf(x)

    correct = [(below((edges[k + 1] - 1) / sigma) - below((edges[k] - 1) / sigma)) / (1 - q)
               for k in range(bp.CLASSES)]
    wrong = [(below((-edges[k] - 1) / sigma) - below((-edges[k + 1] - 1) / sigma)) / q for k in range(bp.CLASSES)]
    return np.array(correct), np.array(wrong)


def units_per_nat(p):
    # The reset BP_PRIOR is the prior's LLR log((1 - p) / p) in posterior
    # units, so one nat is BP_PRIOR / log((1 - p) / p) units
    return BP_PRIOR_RESET / math.log((1 - p) / p)


def study_table(p):
    # Class k maps to U (k + 1/2) rounded half up, capped, and class 15 to no limit
    unit = units_per_nat(p)
    table = [min(bp.LLR_MAX, int(math.floor(unit * (k + 0.5) + 0.5))) for k in range(bp.CLASSES - 1)]
    return table + [bp.LLR_MAX]


def add_soft_readings(lane_shots, q, rng):
    # Flip every syndrome reading with probability q and give it a class
    flips = rng.random(lane_shots.syndromes.shape) < q
    classes = readout_classes(readout_signals(flips, q, rng), q)
    return LaneShots(syndromes=lane_shots.syndromes ^ flips.astype(np.uint8), data=lane_shots.data,
                     flips=flips.astype(np.uint8), classes=classes)


def soft_phenomenological_shots(code, rounds, p, q, shots, rng, readout=True):
    # Data errors p per qubit and round on exact syndromes, then the readings
    # flipped with probability q and classed by the Gaussian readout model
    exact = phenomenological_shots(code, rounds, p, 0.0, shots, rng, readout)
    return [add_soft_readings(lane, q, rng) for lane in exact]


def soft_circuit_shots(code, rounds, p, shots, seed):
    # Stim measures the ancillas without noise and each reading is flipped
    # with probability p afterwards, which is the noisy measurement's
    # distribution and names the flipped readings
    lanes = []
    for lane in (0, 1):
        memory = memory_circuit(code, BASIS_OF_LANE[lane], rounds, p, ancilla_noise=False)
        exact = sample_memory(memory, shots, stim_seed(seed, lane))
        lanes.append(add_soft_readings(exact, p, np.random.default_rng(stim_seed(seed, lane, 1))))
    return lanes


def soft_shot_frames(lanes, shot, readout=True):
    # Soft frames of one shot, (beats, tuser): the hard section, the X lane's
    # classes and the Z lane's. The readout frame has no soft section.
    frames = []
    x_lane, z_lane = lanes
    for number in range(x_lane.syndromes.shape[1]):
        beats = BlockModel.pack_bits(x_lane.syndromes[shot, number]) + BlockModel.pack_bits(z_lane.syndromes[shot, number])
        beats += pack_classes(x_lane.classes[shot, number]) + pack_classes(z_lane.classes[shot, number])
        frames.append((beats, 0))
    if readout:
        frames.append((BlockModel.pack_bits(x_lane.data[shot]) + BlockModel.pack_bits(z_lane.data[shot]), 1))
    return frames
