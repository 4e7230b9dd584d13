# Independent references for the model tests

from fractions import Fraction

import numpy as np

STOP_ZERO = 0
STOP_CONVERGED = 1
STOP_FLIP_CAP = 2


def field(word, msb, lsb):
    return word >> lsb & ((1 << (msb - lsb + 1)) - 1)


def gf2_rank(matrix):
    rows = [int("".join(str(int(bit)) for bit in row), 2) for row in np.asarray(matrix)]
    rank = 0
    while rows:
        pivot = max(rows)
        rows.remove(pivot)
        if pivot == 0:
            break
        rank += 1
        top = pivot.bit_length() - 1
        rows = [row ^ pivot if row >> top & 1 else row for row in rows]
    return rank


def brute_plan(gens, checks, live, flip_cap):
    # Search every subset of every generator support against the whole check
    # matrix, ordering candidates by exact fractions.
    gens = np.asarray(gens, dtype=np.int64)
    checks = np.asarray(checks, dtype=np.int64)
    live = np.asarray(live, dtype=np.int64) % 2
    commits = []
    if not live.any():
        return commits, STOP_ZERO
    if flip_cap == 0:
        return commits, STOP_FLIP_CAP

    toggles = []
    for g in range(gens.shape[0]):
        support = np.flatnonzero(gens[g])
        masks = np.arange(1, 1 << len(support))
        chosen = (masks[:, None] >> np.arange(len(support))[None, :]) & 1
        toggles.append((support, masks, chosen, chosen @ checks[:, support].T % 2))

    while True:
        weight = int(live.sum())
        best = None
        for g, (support, masks, chosen, toggled) in enumerate(toggles):
            gains = weight - (live[None, :] ^ toggled).sum(axis=1)
            for row in np.flatnonzero(gains > 0):
                gain = int(gains[row])
                size = int(chosen[row].sum())
                key = (Fraction(gain, size), gain, -size, -g, -int(masks[row]))
                if best is None or key > best[0]:
                    best = (key, g, int(masks[row]), [int(q) for q in support[chosen[row] == 1]], toggled[row])
        if best is None:
            return commits, STOP_CONVERGED
        _, g, mask, qubits, toggled = best
        after = live ^ toggled
        commits.append({
            "gen": g,
            "mask": mask,
            "qubits": qubits,
            "gain": weight - int(after.sum()),
            "checks": [int(c) for c in np.flatnonzero(toggled)],
        })
        live = after
        if not live.any():
            return commits, STOP_CONVERGED
        if len(commits) == flip_cap:
            return commits, STOP_FLIP_CAP


# Table entry decoder, from the address map and entry formats
GEN_STRIDE, CHECK_STRIDE, QUBIT_STRIDE = 7, 6, 5


def decode_address(address):
    lane = field(address, 20, 20)
    table = field(address, 19, 18)
    stride = {0: GEN_STRIDE, 1: CHECK_STRIDE, 2: QUBIT_STRIDE}[table]
    entry = field(address, 17, stride)
    word = field(address, stride - 1, 3)
    return lane, table, entry, word, field(address, 2, 0)


def decode_generator(words):
    weight = field(words[0], 3, 0)
    count = field(words[0], 12, 8)
    slots = []
    for i in range(8):
        word = words[1 + i // 4]
        slots.append(field(word, 16 * (i % 4) + 10, 16 * (i % 4)))
    adjacency = []
    for k in range(16):
        word = words[3 + k // 2]
        j = k % 2
        adjacency.append((field(word, 32 * j + 9, 32 * j), field(word, 32 * j + 23, 32 * j + 16)))
    return weight, count, slots, adjacency


def decode_check(words):
    count = field(words[0], 4, 0)
    slots = [field(words[1 + i // 4], 16 * (i % 4) + 9, 16 * (i % 4)) for i in range(16)]
    return count, slots


def decode_qubit(words):
    count = field(words[0], 3, 0)
    slots = [field(words[1 + i // 4], 16 * (i % 4) + 9, 16 * (i % 4)) for i in range(8)]
    return count, slots


def named_bits_mask(table, word):
    # Bits that the entry formats name, per word
    if table == 0:
        if word == 0:
            return 0xF | 0x1F << 8
        if word in (1, 2):
            return sum(0x7FF << (16 * i) for i in range(4))
        return sum((0x3FF | 0xFF << 16) << (32 * j) for j in range(2))
    if word == 0:
        return 0x1F if table == 1 else 0xF
    return sum(0x3FF << (16 * i) for i in range(4))


def pack_part(bits):
    beats = [0] * (-(-len(bits) // 64))
    for k, bit in enumerate(bits):
        if bit:
            beats[k // 64] |= 1 << (k % 64)
    return beats
