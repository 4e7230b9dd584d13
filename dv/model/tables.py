# Lane code tables

from dataclasses import dataclass

import numpy as np

# Limits
MAX_WEIGHT = 8
MAX_ADJ = 16
MAX_CHECK_GENS = 16
MAX_QUBIT_CHECKS = 8
MAX_SLOT_MASKS = 8
QUBIT_INDEX_W = 11
GEN_INDEX_W = 10
CHECK_INDEX_W = 10

# Address map
TABLE_GEN = 0
TABLE_CHECK = 1
TABLE_QUBIT = 2
TABLE_RESERVED = 3
LANE_SHIFT = 20
TABLE_SHIFT = 18
ENTRY_SHIFT = {TABLE_GEN: 7, TABLE_CHECK: 6, TABLE_QUBIT: 5}
ENTRY_WORDS = {TABLE_GEN: 11, TABLE_CHECK: 5, TABLE_QUBIT: 3}


class CodeLimitError(ValueError):
    pass


@dataclass
class LaneTables:
    n: int
    gens: np.ndarray
    checks: np.ndarray
    gen_qubits: list
    adjacency: list
    check_gens: list
    qubit_checks: list

    @property
    def num_gens(self):
        return self.gens.shape[0]

    @property
    def num_checks(self):
        return self.checks.shape[0]


def lane_tables(gens, checks, n):
    gens = np.asarray(gens, dtype=np.uint8)
    checks = np.asarray(checks, dtype=np.uint8)
    if gens.shape[1] != n or checks.shape[1] != n:
        raise ValueError(f"matrices have {gens.shape[1]} and {checks.shape[1]} columns, expected {n}")
    if n > 1 << QUBIT_INDEX_W:
        raise CodeLimitError(f"{n} qubits do not fit an {QUBIT_INDEX_W}-bit index")
    if gens.shape[0] > 1 << GEN_INDEX_W:
        raise CodeLimitError(f"{gens.shape[0]} generators do not fit a {GEN_INDEX_W}-bit index")
    if checks.shape[0] > 1 << CHECK_INDEX_W:
        raise CodeLimitError(f"{checks.shape[0]} checks do not fit a {CHECK_INDEX_W}-bit index")

    # List qubit checks
    qubit_checks = [np.flatnonzero(checks[:, q]).tolist() for q in range(n)]
    for q, listed in enumerate(qubit_checks):
        if len(listed) > MAX_QUBIT_CHECKS:
            raise CodeLimitError(f"qubit {q} lies in {len(listed)} checks, limit {MAX_QUBIT_CHECKS}")

    # Build generator support and adjacency
    gen_qubits = []
    adjacency = []
    for g in range(gens.shape[0]):
        support = np.flatnonzero(gens[g]).tolist()
        if not 1 <= len(support) <= MAX_WEIGHT:
            raise CodeLimitError(f"generator {g} has weight {len(support)}, limit 1 to {MAX_WEIGHT}")
        masks = {}
        for slot, q in enumerate(support):
            for c in qubit_checks[q]:
                masks[c] = masks.get(c, 0) | (1 << slot)
        adjacent = sorted(masks.items())
        if len(adjacent) > MAX_ADJ:
            raise CodeLimitError(f"generator {g} has {len(adjacent)} adjacent checks, limit {MAX_ADJ}")
        for slot in range(len(support)):
            count = sum(1 for _, mask in adjacent if mask >> slot & 1)
            if count > MAX_SLOT_MASKS:
                raise CodeLimitError(f"slot {slot} of generator {g} is in {count} masks, limit {MAX_SLOT_MASKS}")
        gen_qubits.append(support)
        adjacency.append(adjacent)

    # Transpose adjacency into check lists
    check_gens = [[] for _ in range(checks.shape[0])]
    for g, adjacent in enumerate(adjacency):
        for c, _ in adjacent:
            check_gens[c].append(g)
    for c, listed in enumerate(check_gens):
        if len(listed) > MAX_CHECK_GENS:
            raise CodeLimitError(f"check {c} lists {len(listed)} generators, limit {MAX_CHECK_GENS}")

    return LaneTables(n=n, gens=gens, checks=checks, gen_qubits=gen_qubits,
                      adjacency=adjacency, check_gens=check_gens, qubit_checks=qubit_checks)


def entry_address(lane, table, entry):
    return lane << LANE_SHIFT | table << TABLE_SHIFT | entry << ENTRY_SHIFT[table]


def _pack_slots(values, count, width_per_slot=16):
    words = [0] * count
    for index, value in enumerate(values):
        words[index // 4] |= value << (width_per_slot * (index % 4))
    return words


def generator_words(qubits, adjacent):
    words = [len(qubits) | len(adjacent) << 8]
    words += _pack_slots(qubits, 2)
    adjacency_words = [0] * 8
    for index, (check, mask) in enumerate(adjacent):
        adjacency_words[index // 2] |= (check | mask << 16) << (32 * (index % 2))
    return words + adjacency_words


def check_words(generators):
    return [len(generators)] + _pack_slots(generators, 4)


def qubit_words(checks):
    return [len(checks)] + _pack_slots(checks, 2)


def table_writes(tables, lane):
    writes = []
    for g, qubits in enumerate(tables.gen_qubits):
        writes.append((entry_address(lane, TABLE_GEN, g), generator_words(qubits, tables.adjacency[g])))
    for c, generators in enumerate(tables.check_gens):
        writes.append((entry_address(lane, TABLE_CHECK, c), check_words(generators)))
    for q, checks in enumerate(tables.qubit_checks):
        writes.append((entry_address(lane, TABLE_QUBIT, q), qubit_words(checks)))
    return writes


# Loader violation kinds
VIOLATION_NONE = 0
VIOLATION_WEIGHT = 1
VIOLATION_ADJ_COUNT = 2
VIOLATION_QUBIT_INDEX = 3
VIOLATION_CHECK_INDEX = 4
VIOLATION_MASK = 5
VIOLATION_QUBIT_DEGREE = 6
VIOLATION_GENS_COUNT = 7
VIOLATION_GEN_INDEX = 8
VIOLATION_CHECKS_COUNT = 9
VIOLATION_ENTRY_RANGE = 10
VIOLATION_WORD_ORDER = 11
VIOLATION_ADJ_ORDER = 12
VIOLATION_PLACEMENT = 13
VIOLATION_SCHEDULE = 14


def _slots(words, first, count, bits):
    return [words[first + i // 4] >> (16 * (i % 4)) & ((1 << bits) - 1) for i in range(count)]


def decode_entry(table, words):
    if table == TABLE_GEN:
        adjacency = []
        for index in range(MAX_ADJ):
            value = words[3 + index // 2] >> (32 * (index % 2))
            adjacency.append((value & 0x3FF, value >> 16 & 0xFF))
        return {
            "weight": words[0] & 0xF,
            "count": words[0] >> 8 & 0x1F,
            "qubits": _slots(words, 1, MAX_WEIGHT, QUBIT_INDEX_W),
            "adjacency": adjacency,
        }
    if table == TABLE_CHECK:
        return {"count": words[0] & 0x1F, "gens": _slots(words, 1, MAX_CHECK_GENS, GEN_INDEX_W)}
    return {"count": words[0] & 0xF, "checks": _slots(words, 1, MAX_QUBIT_CHECKS, CHECK_INDEX_W)}


def entry_violation(table, entry, words, n, num_gens, num_checks):
    # Slots past the physical slot count are never checked, so a count above
    # the limit only raises its own kind.
    fields = decode_entry(table, words)
    kinds = []
    if table == TABLE_GEN:
        weight = fields["weight"]
        used = fields["adjacency"][:min(fields["count"], MAX_ADJ)]
        if not 1 <= weight <= MAX_WEIGHT:
            kinds.append(VIOLATION_WEIGHT)
        if fields["count"] > MAX_ADJ:
            kinds.append(VIOLATION_ADJ_COUNT)
        if any(q >= n for q in fields["qubits"][:min(weight, MAX_WEIGHT)]):
            kinds.append(VIOLATION_QUBIT_INDEX)
        if any(check >= num_checks for check, _ in used):
            kinds.append(VIOLATION_CHECK_INDEX)
        if any(mask == 0 or mask >> weight for _, mask in used):
            kinds.append(VIOLATION_MASK)
        for slot in range(min(weight, MAX_WEIGHT)):
            if sum(1 for _, mask in used if mask >> slot & 1) > MAX_SLOT_MASKS:
                kinds.append(VIOLATION_QUBIT_DEGREE)
                break
        checks = [check for check, _ in used]
        if any(later <= earlier for earlier, later in zip(checks, checks[1:])):
            kinds.append(VIOLATION_ADJ_ORDER)
        limit = num_gens
    elif table == TABLE_CHECK:
        if fields["count"] > MAX_CHECK_GENS:
            kinds.append(VIOLATION_GENS_COUNT)
        if any(g >= num_gens for g in fields["gens"][:min(fields["count"], MAX_CHECK_GENS)]):
            kinds.append(VIOLATION_GEN_INDEX)
        limit = num_checks
    else:
        if fields["count"] > MAX_QUBIT_CHECKS:
            kinds.append(VIOLATION_CHECKS_COUNT)
        if any(c >= num_checks for c in fields["checks"][:min(fields["count"], MAX_QUBIT_CHECKS)]):
            kinds.append(VIOLATION_CHECK_INDEX)
        limit = n
    if entry >= limit:
        kinds.append(VIOLATION_ENTRY_RANGE)
    return min(kinds) if kinds else VIOLATION_NONE


def violation_register(lane, table, kind, entry, detail=0, sub=0):
    return 1 << 31 | lane << 30 | table << 28 | kind << 24 | detail << 20 | sub << 18 | entry & 0xFFFF
