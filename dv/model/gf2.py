# GF(2) row reduction for stabilizer-space tests

import numpy as np


def row_reduce(matrix):
    # Reduced row echelon form and pivot columns
    rows = np.array(matrix, dtype=np.uint8) & 1
    pivots = []
    rank = 0
    for column in range(rows.shape[1]):
        candidates = np.flatnonzero(rows[rank:, column]) + rank
        if candidates.size == 0:
            continue
        pivot = candidates[0]
        if pivot != rank:
            rows[[rank, pivot]] = rows[[pivot, rank]]
        others = np.flatnonzero(rows[:, column])
        others = others[others != rank]
        rows[others] ^= rows[rank]
        pivots.append(column)
        rank += 1
        if rank == rows.shape[0]:
            break
    return rows[:rank], pivots


class RowSpace:
    def __init__(self, matrix):
        self.basis, self.pivots = row_reduce(matrix)

    @property
    def rank(self):
        return len(self.pivots)

    def contains(self, vectors):
        # Reduce each vector by the basis; it lies in the space when nothing is left
        vectors = np.array(vectors, dtype=np.uint8, ndmin=2) & 1
        for row, column in enumerate(self.pivots):
            hit = vectors[:, column] == 1
            vectors[hit] ^= self.basis[row]
        return ~vectors.any(axis=1)
