# Toric code tables and brute-force small-set-flip for the lane test

from dataclasses import dataclass
from fractions import Fraction

# Table and beat layout
WEIGHT_W = 4
ADJ_COUNT_LSB = 4
ADJ_SLOT_LSB = 9
ADJ_SLOT_W = 18
CHECK_W = 10
MAX_ADJ = 16
ADJ_W = ADJ_SLOT_LSB + MAX_ADJ * ADJ_SLOT_W
QUBIT_W = 11
GEN_QUBIT_LSB = ADJ_W
C2G_GEN_LSB = 5
GEN_W = 10
Q2C_CHECK_LSB = 4
SLOT_VALID = 0x8000

TABLE_GEN = 0
TABLE_CHECK = 1
TABLE_QUBIT = 2

# Status beat
STOP_ZERO = 0
STOP_CONVERGED = 1
STOP_FLIP_CAP = 2
STOP_DEADLINE = 3
STOP_FRAMING = 4
STOP_NO_CODE = 5


@dataclass
class Generator:
    qubits: list
    adjacency: list  # (check, mask) in ascending check order


@dataclass
class Code:
    num_qubits: int
    generators: list
    checks: list  # qubit sets of the lane's checks


def cyclic_repetition(length):
    return [[1 if col in (row, (row + 1) % length) else 0 for col in range(length)] for row in range(length)]


def toric_code(length):
    """Hypergraph product of two cyclic repetition codes, seen from the X lane."""
    rep = cyclic_repetition(length)
    size = length * length
    x_rows = []
    z_rows = []
    for a in range(length):
        for b in range(length):
            # X generator (a, b): H (x) I on the first block, I (x) H^T on the second
            x_rows.append({j * length + b for j in range(length) if rep[a][j]}
                          | {size + a * length + i for i in range(length) if rep[i][b]})
            # Z check (a, b): I (x) H on the first block, H^T (x) I on the second
            z_rows.append({a * length + j for j in range(length) if rep[b][j]}
                          | {size + i * length + b for i in range(length) if rep[i][a]})
    for x_row in x_rows:
        for z_row in z_rows:
            assert len(x_row & z_row) % 2 == 0, "generators do not commute"
    generators = []
    for x_row in x_rows:
        qubits = sorted(x_row)
        adjacency = []
        for check, z_row in enumerate(z_rows):
            mask = sum(1 << slot for slot, qubit in enumerate(qubits) if qubit in z_row)
            if mask:
                adjacency.append((check, mask))
        generators.append(Generator(qubits, adjacency))
    return Code(2 * size, generators, z_rows)


def generator_entry(generator):
    entry = len(generator.qubits) | (len(generator.adjacency) << ADJ_COUNT_LSB)
    for slot, (check, mask) in enumerate(generator.adjacency):
        entry |= (check | (mask << CHECK_W)) << (ADJ_SLOT_LSB + slot * ADJ_SLOT_W)
    for slot, qubit in enumerate(generator.qubits):
        entry |= qubit << (GEN_QUBIT_LSB + slot * QUBIT_W)
    return entry


def check_entries(code):
    entries = []
    for check in range(len(code.checks)):
        gens = [g for g, gen in enumerate(code.generators) if any(c == check for c, _ in gen.adjacency)]
        entry = len(gens)
        for slot, gen in enumerate(gens):
            entry |= gen << (C2G_GEN_LSB + slot * GEN_W)
        entries.append(entry)
    return entries


def qubit_entries(code):
    entries = []
    for qubit in range(code.num_qubits):
        checks = [c for c, row in enumerate(code.checks) if qubit in row]
        entry = len(checks)
        for slot, check in enumerate(checks):
            entry |= check << (Q2C_CHECK_LSB + slot * CHECK_W)
        entries.append(entry)
    return entries


def syndrome_of(code, qubits):
    """Check bits flipped by a set of qubits, as an integer."""
    value = 0
    for check, row in enumerate(code.checks):
        if len(row & set(qubits)) % 2:
            value |= 1 << check
    return value


def subset_change(generator, mask):
    change = 0
    for check, check_mask in generator.adjacency:
        if bin(check_mask & mask).count("1") % 2:
            change |= 1 << check
    return change


def best_flip(code, live):
    """Highest gain per qubit, then gain, fewer qubits, lower generator, lower mask."""
    best = None
    for index, generator in enumerate(code.generators):
        for mask in range(1, 1 << len(generator.qubits)):
            change = subset_change(generator, mask)
            gain = bin(live).count("1") - bin(live ^ change).count("1")
            if gain <= 0:
                continue
            size = bin(mask).count("1")
            key = (Fraction(gain, size), gain, -size, -index, -mask)
            if best is None or key > best[0]:
                best = (key, index, mask, change)
    return best


def decode(code, live, flip_cap):
    """Commits (generator, mask, qubits) and the stop code of one round."""
    if live == 0:
        return [], STOP_ZERO
    if flip_cap == 0:
        return [], STOP_FLIP_CAP
    commits = []
    while True:
        best = best_flip(code, live)
        if best is None:
            return commits, STOP_CONVERGED
        _, index, mask, change = best
        qubits = [q for slot, q in enumerate(code.generators[index].qubits) if mask >> slot & 1]
        commits.append((index, mask, qubits))
        live ^= change
        if live == 0:
            return commits, STOP_CONVERGED
        if len(commits) == flip_cap:
            return commits, STOP_FLIP_CAP


def commit_beats(qubits):
    beats = []
    for first in range(0, len(qubits), 4):
        beat = 0
        for slot, qubit in enumerate(qubits[first:first + 4]):
            beat |= (SLOT_VALID | qubit) << (16 * slot)
        beats.append(beat)
    return beats


def status_fields(beat):
    return {
        "round": beat & 0xFFFF,
        "flips": (beat >> 16) & 0x7FF,
        "bp_iterations": (beat >> 27) & 0x1F,
        "seeded": (beat >> 32) & 0xFFF,
        "cycles": (beat >> 44) & 0xFFFF,
        "stop": (beat >> 60) & 0xF,
    }


def best_window_flip(code, pos, neg):
    """Best flip over two layers: a check scores +1 in pos, -1 in neg and 0 otherwise."""
    best = None
    for index, generator in enumerate(code.generators):
        for mask in range(1, 1 << len(generator.qubits)):
            change = subset_change(generator, mask)
            gain = bin(change & pos).count("1") - bin(change & neg).count("1")
            if gain <= 0:
                continue
            size = bin(mask).count("1")
            key = (Fraction(gain, size), gain, -size, -index, -mask)
            if best is None or key > best[0]:
                best = (key, index, mask, change)
    return best


def decode_window(code, newer, older, flip_cap):
    """Commits and stop code of a round decoded on two layers."""
    checks = (1 << len(code.checks)) - 1

    def scores():
        return newer & older, ~newer & ~older & checks

    if scores()[0] == 0:
        return [], STOP_ZERO
    if flip_cap == 0:
        return [], STOP_FLIP_CAP
    commits = []
    while True:
        best = best_window_flip(code, *scores())
        if best is None:
            return commits, STOP_CONVERGED
        _, index, mask, change = best
        qubits = [q for slot, q in enumerate(code.generators[index].qubits) if mask >> slot & 1]
        commits.append((index, mask, qubits))
        newer ^= change
        older ^= change
        if scores()[0] == 0:
            return commits, STOP_CONVERGED
        if len(commits) == flip_cap:
            return commits, STOP_FLIP_CAP
