# Code table tests

import numpy as np
import pytest

from model import codes, tables
from reference import decode_address, decode_check, decode_generator, decode_qubit, named_bits_mask

WORDS = {0: 11, 1: 5, 2: 3}
LAST_ENTRY_BITS = {0: 11, 1: 12, 2: 13}


def matrix(rows, n):
    result = np.zeros((len(rows), n), dtype=np.uint8)
    for r, columns in enumerate(rows):
        result[r, list(columns)] = 1
    return result


@pytest.mark.parametrize("name", ["surface3", "hgp8", "hgp16", "hgp32"])
def test_lists_match_matrices(name):
    code = codes.named_code(name)
    for lane in (0, 1):
        gens, checks = code.lane_matrices(lane)
        lane_table = tables.lane_tables(gens, checks, code.n)
        print(f"{name} lane {lane}: {lane_table.num_gens} generators, {lane_table.num_checks} checks")
        for g in range(gens.shape[0]):
            support = lane_table.gen_qubits[g]
            assert support == sorted(np.flatnonzero(gens[g]).tolist())
            masks = checks[:, support].astype(np.int64) @ (1 << np.arange(len(support)))
            expected = [(int(c), int(masks[c])) for c in np.flatnonzero(masks)]
            assert lane_table.adjacency[g] == expected
        overlap = checks.astype(np.int64) @ gens.T.astype(np.int64)
        for c in range(checks.shape[0]):
            assert lane_table.check_gens[c] == np.flatnonzero(overlap[c]).tolist()
        for q in range(code.n):
            assert lane_table.qubit_checks[q] == np.flatnonzero(checks[:, q]).tolist()


@pytest.mark.parametrize("name", ["surface3", "hgp8", "hgp16", "hgp32"])
def test_table_words_round_trip(name):
    code = codes.named_code(name)
    for lane in (0, 1):
        gens, checks = code.lane_matrices(lane)
        lane_table = tables.lane_tables(gens, checks, code.n)
        writes = tables.table_writes(lane_table, lane)
        counts = {0: lane_table.num_gens, 1: lane_table.num_checks, 2: code.n}
        assert len(writes) == sum(counts.values())
        assert len({address for address, _ in writes}) == len(writes)

        seen = {0: set(), 1: set(), 2: set()}
        for address, words in writes:
            found_lane, table, entry, word, low = decode_address(address)
            assert (found_lane, word, low) == (lane, 0, 0)
            assert address < 1 << 21
            assert entry < 1 << LAST_ENTRY_BITS[table]
            assert len(words) == WORDS[table]
            for index, value in enumerate(words):
                assert 0 <= value < 1 << 64
                assert value & ~named_bits_mask(table, index) == 0, f"unnamed bits set in word {index}"
            seen[table].add(entry)

            if table == 0:
                weight, count, slots, adjacency = decode_generator(words)
                support = lane_table.gen_qubits[entry]
                assert weight == len(support)
                assert slots[:weight] == support and not any(slots[weight:])
                assert count == len(lane_table.adjacency[entry])
                assert adjacency[:count] == lane_table.adjacency[entry]
                assert not any(c or m for c, m in adjacency[count:])
                for c, mask in adjacency[:count]:
                    covered = [slot for slot in range(weight) if checks[c, slots[slot]]]
                    assert mask == sum(1 << slot for slot in covered)
            elif table == 1:
                count, slots = decode_check(words)
                assert slots[:count] == lane_table.check_gens[entry]
                assert not any(slots[count:])
            else:
                count, slots = decode_qubit(words)
                assert slots[:count] == np.flatnonzero(checks[:, entry]).tolist()
                assert not any(slots[count:])
        for table, count in counts.items():
            assert seen[table] == set(range(count))
        print(f"{name} lane {lane}: {len(writes)} entries decoded")


def test_address_examples():
    # Worked addresses from the address map
    assert tables.entry_address(0, 0, 0) == 0
    assert tables.entry_address(1, 0, 3) == 0x100000 | 3 << 7
    assert tables.entry_address(0, 1, 5) == 0x40000 | 5 << 6
    assert tables.entry_address(1, 2, 2047) == 0x100000 | 0x80000 | 2047 << 5


def test_entry_word_example():
    # Hand-built generator of weight 3 with two adjacent checks
    words = tables.generator_words([5, 9, 1030], [(2, 0b011), (700, 0b100)])
    assert words[0] == 3 | 2 << 8
    assert words[1] == 5 | 9 << 16 | 1030 << 32
    assert words[2] == 0
    assert words[3] == 2 | 0b011 << 16 | 700 << 32 | 0b100 << 48
    assert words[4:] == [0] * 7
    assert tables.check_words([1, 2, 3, 4, 5]) == [5, 1 | 2 << 16 | 3 << 32 | 4 << 48, 5, 0, 0]
    assert tables.qubit_words([7]) == [1, 7, 0]


@pytest.mark.parametrize("case,gens,checks,n", [
    ("weight 9", [range(9)], [[0]], 9),
    ("weight 0", [[]], [[0]], 2),
    ("17 adjacent checks", [range(4)], [[k % 4] for k in range(17)], 4),
    ("17 generators on a check", [[k] for k in range(17)], [range(17)], 17),
    ("qubit in 9 checks", [[0]], [[0]] * 9, 1),
])
def test_limits_raise(case, gens, checks, n):
    print(f"limit case: {case}")
    with pytest.raises(tables.CodeLimitError):
        tables.lane_tables(matrix(gens, n), matrix(checks, n), n)


def test_limits_at_maximum_pass():
    # Reach weight 8, 16 adjacent checks and 16 generators on check 0
    n = 23
    gens = [range(8)] + [[8 + k] for k in range(15)]
    checks = [[0] + list(range(8, 23))] + [[k % 8] for k in range(1, 8)] + [[k % 8] for k in range(8)]
    lane_table = tables.lane_tables(matrix(gens, n), matrix(checks, n), n)
    assert len(lane_table.gen_qubits[0]) == 8
    assert len(lane_table.adjacency[0]) == 16
    assert len(lane_table.check_gens[0]) == 16
    assert max(len(c) for c in lane_table.qubit_checks) <= 8

    # Reach 8 checks on one qubit
    lane_table = tables.lane_tables(matrix([[0]], 1), matrix([[0]] * 8, 1), 1)
    assert lane_table.qubit_checks[0] == list(range(8))
    assert lane_table.adjacency[0] == [(c, 1) for c in range(8)]


def test_loaded_code_has_no_violation():
    code = codes.named_code("hgp16")
    for lane in (0, 1):
        gens, checks = code.lane_matrices(lane)
        lane_table = tables.lane_tables(gens, checks, code.n)
        for address, words in tables.table_writes(lane_table, lane):
            _, table, entry, _, _ = decode_address(address)
            kind = tables.entry_violation(table, entry, words, code.n, gens.shape[0], checks.shape[0])
            assert kind == tables.VIOLATION_NONE, f"lane {lane} table {table} entry {entry}: kind {kind}"
    print(f"hgp16: {2 * (192 + 192 + 400)} entries clean")


def generator_entry(weight, count, qubits, adjacency):
    words = [weight | count << 8, 0, 0] + [0] * 8
    for i, q in enumerate(qubits):
        words[1 + i // 4] |= q << (16 * (i % 4))
    for k, (check, mask) in enumerate(adjacency[:16]):
        words[3 + k // 2] |= (check | mask << 16) << (32 * (k % 2))
    return words


# Geometry of the violation cases: 20 qubits, 6 generators, 5 checks
GEOMETRY = (20, 6, 5)
GOOD_ADJACENCY = [(0, 0b01), (1, 0b10)]


@pytest.mark.parametrize("case,table,entry,words,kind", [
    ("good generator", 0, 5, generator_entry(2, 2, [3, 4], GOOD_ADJACENCY), 0),
    ("weight 0", 0, 0, generator_entry(0, 0, [], []), 1),
    ("weight 9", 0, 0, generator_entry(9, 2, [1] * 8, GOOD_ADJACENCY), 1),
    ("17 adjacent checks", 0, 0, generator_entry(2, 17, [3, 4], GOOD_ADJACENCY * 8), 2),
    ("qubit index 20", 0, 0, generator_entry(2, 2, [3, 20], GOOD_ADJACENCY), 3),
    ("qubit index past weight ignored", 0, 0, generator_entry(2, 2, [3, 4, 2047], GOOD_ADJACENCY), 0),
    ("check index 5", 0, 0, generator_entry(2, 2, [3, 4], [(0, 1), (5, 2)]), 4),
    ("check index past count ignored", 0, 0, generator_entry(2, 1, [3, 4], [(0, 3), (1023, 2)]), 0),
    ("zero mask", 0, 0, generator_entry(2, 2, [3, 4], [(0, 1), (1, 0)]), 5),
    ("mask bit at weight", 0, 0, generator_entry(2, 2, [3, 4], [(0, 1), (1, 4)]), 5),
    ("slot in 9 masks", 0, 0, generator_entry(1, 9, [3], [(c % 5, 1) for c in range(9)]), 6),
    ("lowest kind wins", 0, 0, generator_entry(2, 17, [3, 20], [(9, 0)] * 17), 2),
    ("generator entry 6", 0, 6, generator_entry(2, 2, [3, 4], GOOD_ADJACENCY), 10),
    ("range is the highest kind", 0, 6, generator_entry(2, 2, [3, 20], GOOD_ADJACENCY), 3),
    ("good check", 1, 4, [2, 5 | 1 << 16, 0, 0, 0], 0),
    ("17 generators", 1, 0, [17, 0, 0, 0, 0], 7),
    ("generator index 6", 1, 0, [2, 5 | 6 << 16, 0, 0, 0], 8),
    ("check entry 5", 1, 5, [0, 0, 0, 0, 0], 10),
    ("good qubit", 2, 19, [8, 0x0004000300020001, 0x0004000300020001], 0),
    ("9 checks", 2, 0, [9, 0, 0], 9),
    ("qubit check index 5", 2, 0, [1, 5, 0], 4),
    ("qubit entry 20", 2, 20, [0, 0, 0], 10),
])
def test_entry_violations(case, table, entry, words, kind):
    found = tables.entry_violation(table, entry, words, *GEOMETRY)
    print(f"{case}: kind {found}")
    assert found == kind


def test_violation_register_fields():
    value = tables.violation_register(1, 2, tables.VIOLATION_CHECKS_COUNT, 1999)
    assert value == 0x80000000 | 1 << 30 | 2 << 28 | 9 << 24 | 1999
