# Code construction

import functools
from dataclasses import dataclass

import numpy as np

from .gf2 import RowSpace

# Named codes and their seeds
NAMED_CODES = {
    "surface3": ("repetition", 3, None),
    "hgp8": ("regular", 8, 8),
    "hgp12": ("regular", 12, 12),
    "hgp16": ("regular", 16, 16),
    "hgp32": ("regular", 32, 32),
    "hgp35": ("full_rank", 35, 35),
}

MAX_DRAWS = 10000


@dataclass
class Code:
    name: str
    hx: np.ndarray
    hz: np.ndarray
    h1: np.ndarray = None
    seed: int = None

    @property
    def n(self):
        return self.hx.shape[1]

    @property
    def mx(self):
        return self.hx.shape[0]

    @property
    def mz(self):
        return self.hz.shape[0]

    def lane_matrices(self, lane):
        # X lane flips X generators against Z checks
        if lane == 0:
            return self.hx, self.hz
        return self.hz, self.hx


def _has_repeated_column(h):
    columns = {h[:, j].tobytes() for j in range(h.shape[1])}
    return len(columns) != h.shape[1]


def regular_ldpc(n, col_weight=3, row_weight=4, seed=1):
    # Gallager's construction. Band 0 of n/row_weight rows covers consecutive
    # runs of row_weight columns, and each of the other col_weight - 1 bands is
    # band 0 with its columns permuted by rng.permutation(n). The draw is
    # repeated until no two columns are equal, and the first accepted draw of
    # np.random.default_rng(seed) is the code.
    if n % row_weight:
        raise ValueError(f"length {n} is not a multiple of row weight {row_weight}")
    band_rows = n // row_weight
    band = np.zeros((band_rows, n), dtype=np.uint8)
    for row in range(band_rows):
        band[row, row * row_weight:(row + 1) * row_weight] = 1

    rng = np.random.default_rng(seed)
    for _ in range(MAX_DRAWS):
        bands = [band] + [band[:, rng.permutation(n)] for _ in range(col_weight - 1)]
        h = np.vstack(bands)
        if not _has_repeated_column(h):
            return h
    raise RuntimeError(f"no ({col_weight},{row_weight}) code of length {n} without repeated columns")


def full_rank_ldpc(n, col_weight=3, row_weight=5, seed=1):
    # Configuration model: col_weight sockets per column, shuffled by
    # np.random.default_rng(seed) and cut into rows of row_weight. A draw with
    # a column twice in one row, or with dependent rows, is drawn again. The
    # bands of Gallager's construction each sum to the all-ones row, so they
    # are never of full rank, and the product code of a full-rank parity
    # check has exactly (n - m)**2 logical qubits.
    if (n * col_weight) % row_weight:
        raise ValueError(f"{n} columns of weight {col_weight} do not fill rows of weight {row_weight}")
    rows = n * col_weight // row_weight
    rng = np.random.default_rng(seed)
    for _ in range(MAX_DRAWS):
        sockets = rng.permutation(np.repeat(np.arange(n), col_weight)).reshape(rows, row_weight)
        if any(len(set(row.tolist())) < row_weight for row in sockets):
            continue
        h = np.zeros((rows, n), dtype=np.uint8)
        for row, columns in enumerate(sockets):
            h[row, columns] = 1
        if RowSpace(h).rank == rows:
            return h
    raise RuntimeError(f"no full-rank ({col_weight},{row_weight}) code of length {n} in {MAX_DRAWS} draws")


def repetition(n):
    h = np.zeros((n - 1, n), dtype=np.uint8)
    for row in range(n - 1):
        h[row, row] = 1
        h[row, row + 1] = 1
    return h


def hypergraph_product(h1, h2=None):
    if h2 is None:
        h2 = h1
    h1 = np.asarray(h1, dtype=np.uint8)
    h2 = np.asarray(h2, dtype=np.uint8)
    m1, n1 = h1.shape
    m2, n2 = h2.shape
    hx = np.hstack([np.kron(h1, np.eye(n2, dtype=np.uint8)),
                    np.kron(np.eye(m1, dtype=np.uint8), h2.T)])
    hz = np.hstack([np.kron(np.eye(n1, dtype=np.uint8), h2),
                    np.kron(h1.T, np.eye(m2, dtype=np.uint8))])
    return hx.astype(np.uint8), hz.astype(np.uint8)


def check_css(hx, hz):
    # Multiply in float32, which is exact for overlaps below 2**24
    overlap = np.asarray(hx, dtype=np.float32) @ np.asarray(hz, dtype=np.float32).T
    product = overlap.astype(np.int64) % 2
    if product.any():
        rows, cols = np.nonzero(product)
        raise ValueError(f"{len(rows)} X/Z generator pairs anticommute, first X {rows[0]} Z {cols[0]}")


@functools.lru_cache(maxsize=None)
def _named_matrices(name):
    kind, length, seed = NAMED_CODES[name]
    if kind == "repetition":
        h1 = repetition(length)
    elif kind == "full_rank":
        h1 = full_rank_ldpc(length, 3, 5, seed=seed)
    else:
        h1 = regular_ldpc(length, 3, 4, seed=seed)
    hx, hz = hypergraph_product(h1)
    check_css(hx, hz)
    return h1, hx, hz


def named_code(name):
    if name not in NAMED_CODES:
        raise KeyError(f"unknown code {name!r}, known: {', '.join(NAMED_CODES)}")
    # Hand out copies, so a caller that edits its code leaves the cache intact
    h1, hx, hz = _named_matrices(name)
    return Code(name=name, hx=hx.copy(), hz=hz.copy(), h1=h1.copy(), seed=NAMED_CODES[name][2])


def code_from_matrices(name, hx, hz, check=True):
    hx = np.asarray(hx, dtype=np.uint8)
    hz = np.asarray(hz, dtype=np.uint8)
    if check:
        check_css(hx, hz)
    return Code(name=name, hx=hx, hz=hz)
