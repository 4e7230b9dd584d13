# Code construction tests

import hashlib

import numpy as np
import pytest

from model import codes, tables
from reference import gf2_rank

# Fingerprints of the classical codes behind the named codes. The RTL tests
# and the measured figures are tied to these matrices, so a change in the
# numpy generator stream must fail here rather than move the codes silently.
FINGERPRINTS = {
    "hgp8": "4901fcc5c6529df8",
    "hgp12": "e97384ed3bb35a99",
    "hgp16": "4f796bea93ee8f91",
    "hgp32": "c475355645683cb6",
}

BUILDS = {"test-size": (512, 256), "full-size": (2048, 1024)}


def fingerprint(matrix):
    return hashlib.sha256(np.ascontiguousarray(matrix, dtype=np.uint8).tobytes()).hexdigest()[:16]


@pytest.mark.parametrize("length,seed", [(8, 8), (12, 3), (16, 16), (32, 32), (32, 7), (64, 1)])
def test_regular_ldpc_degrees(length, seed):
    h = codes.regular_ldpc(length, 3, 4, seed=seed)
    print(f"length {length} seed {seed}: {h.shape[0]} x {h.shape[1]}")
    assert h.dtype == np.uint8
    assert h.shape == (length * 3 // 4, length)
    assert set(np.unique(h)) <= {0, 1}
    assert (h.sum(axis=0) == 3).all()
    assert (h.sum(axis=1) == 4).all()
    columns = {h[:, j].tobytes() for j in range(length)}
    assert len(columns) == length


def test_regular_ldpc_rejects_bad_length():
    with pytest.raises(ValueError):
        codes.regular_ldpc(10, 3, 4)


def test_regular_ldpc_seed_determinism():
    first = codes.regular_ldpc(32, seed=32)
    again = codes.regular_ldpc(32, seed=32)
    other = codes.regular_ldpc(32, seed=33)
    assert np.array_equal(first, again)
    assert not np.array_equal(first, other)


def test_named_seed_fingerprints():
    for name, expected in FINGERPRINTS.items():
        code = codes.named_code(name)
        rebuilt = codes.regular_ldpc(code.h1.shape[1], 3, 4, seed=code.seed)
        hx, hz = codes.hypergraph_product(rebuilt)
        found = fingerprint(code.h1)
        print(f"{name}: seed {code.seed}, classical code fingerprint {found}")
        assert np.array_equal(code.h1, rebuilt)
        assert np.array_equal(code.hx, hx) and np.array_equal(code.hz, hz)
        assert found == expected, f"{name} changed: fingerprint {found}, recorded {expected}"


def test_hypergraph_product_blocks():
    # Check the block structure entry by entry against the definition
    h1 = codes.regular_ldpc(8, seed=8)
    h2 = codes.regular_ldpc(12, seed=3)
    m1, n1 = h1.shape
    m2, n2 = h2.shape
    hx, hz = codes.hypergraph_product(h1, h2)
    assert hx.shape == (m1 * n2, n1 * n2 + m1 * m2)
    assert hz.shape == (n1 * m2, n1 * n2 + m1 * m2)
    for a in range(m1):
        for b in range(n2):
            row = hx[a * n2 + b]
            left = row[:n1 * n2].reshape(n1, n2)
            right = row[n1 * n2:].reshape(m1, m2)
            assert np.array_equal(left, np.outer(h1[a], np.eye(n2, dtype=np.uint8)[b]))
            assert np.array_equal(right, np.outer(np.eye(m1, dtype=np.uint8)[a], h2[:, b]))
    for j in range(n1):
        for c in range(m2):
            row = hz[j * m2 + c]
            left = row[:n1 * n2].reshape(n1, n2)
            right = row[n1 * n2:].reshape(m1, m2)
            assert np.array_equal(left, np.outer(np.eye(n1, dtype=np.uint8)[j], h2[c]))
            assert np.array_equal(right, np.outer(h1[:, j], np.eye(m2, dtype=np.uint8)[c]))
    codes.check_css(hx, hz)


@pytest.mark.parametrize("name", ["surface3", "hgp8", "hgp16"])
def test_hypergraph_product_dimension(name):
    code = codes.named_code(name)
    h1 = code.h1
    k1 = h1.shape[1] - gf2_rank(h1)
    k1t = h1.shape[0] - gf2_rank(h1)
    k = code.n - gf2_rank(code.hx) - gf2_rank(code.hz)
    print(f"{name}: n {code.n}, k {k}, classical k {k1}, transpose k {k1t}")
    assert k == k1 * k1 + k1t * k1t
    assert k > 0


def test_check_css_detects_anticommuting_pair():
    code = codes.named_code("hgp8")
    codes.check_css(code.hx, code.hz)

    # Flip one qubit of X generator 0 in a Z generator, so their overlap turns odd
    broken = code.hz.copy()
    broken[5, np.flatnonzero(code.hx[0])[0]] ^= 1
    with pytest.raises(ValueError):
        codes.check_css(code.hx, broken)


@pytest.mark.parametrize("name,expected_n,expected_m,build", [
    ("hgp16", 400, 192, "test-size"),
    ("hgp32", 1600, 768, "full-size"),
])
def test_named_code_parameters(name, expected_n, expected_m, build):
    code = codes.named_code(name)
    codes.check_css(code.hx, code.hz)
    print(f"{name}: n {code.n}, mX {code.mx}, mZ {code.mz}")
    assert (code.n, code.mx, code.mz) == (expected_n, expected_m, expected_m)
    max_qubits, max_gens = BUILDS[build]
    assert code.n <= max_qubits and max(code.mx, code.mz) <= max_gens

    for lane, lane_name in enumerate(("X", "Z")):
        gens, checks = code.lane_matrices(lane)
        lane_table = tables.lane_tables(gens, checks, code.n)
        weights = sorted({len(q) for q in lane_table.gen_qubits})
        adjacency = max(len(a) for a in lane_table.adjacency)
        check_gens = max(len(g) for g in lane_table.check_gens)
        qubit_checks = max(len(c) for c in lane_table.qubit_checks)
        slot_masks = max(sum(1 for _, mask in adjacent if mask >> slot & 1)
                         for adjacent in lane_table.adjacency for slot in range(8))
        print(f"  {lane_name} lane: weights {weights}, max adjacent checks {adjacency}, "
              f"max generators per check {check_gens}, max checks per qubit {qubit_checks}, "
              f"max masks per slot {slot_masks}")
        assert weights == [7]
        assert adjacency == 12
        assert check_gens <= tables.MAX_CHECK_GENS
        assert qubit_checks <= tables.MAX_QUBIT_CHECKS
        assert slot_masks <= tables.MAX_SLOT_MASKS
        # Every adjacent check covers two qubits of an HGP generator
        assert all(bin(mask).count("1") == 2 for adjacent in lane_table.adjacency for _, mask in adjacent)


def test_unknown_name():
    with pytest.raises(KeyError):
        codes.named_code("hgp7")
