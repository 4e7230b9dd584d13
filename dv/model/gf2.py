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

    def reduce(self, vectors):
        # Remainders of the vectors after the basis, zero at every pivot column
        vectors = np.array(vectors, dtype=np.uint8, ndmin=2) & 1
        for row, column in enumerate(self.pivots):
            hit = vectors[:, column] == 1
            vectors[hit] ^= self.basis[row]
        return vectors


def null_space(matrix):
    # One basis vector per free column of the reduced matrix
    matrix = np.array(matrix, dtype=np.uint8, ndmin=2) & 1
    columns = matrix.shape[1]
    reduced, pivots = row_reduce(matrix)
    free = [column for column in range(columns) if column not in set(pivots)]
    basis = np.zeros((len(free), columns), dtype=np.uint8)
    for index, column in enumerate(free):
        basis[index, column] = 1
        basis[index, pivots] = reduced[:, column]
    return basis


def quotient_basis(kernel_of, modulo):
    # Basis of ker(kernel_of) modulo rowspace(modulo). The remainders after
    # the rowspace are zero at its pivots, so independent remainders stay
    # independent modulo the rowspace.
    space = RowSpace(modulo)
    remainders = space.reduce(null_space(kernel_of))
    basis, _ = row_reduce(remainders)
    return basis


def logical_operators(code):
    # The X lane's parities are those of the Z logical operators, which
    # commute with the X generators and are taken modulo the Z generators;
    # the Z lane's are the other way round
    return [quotient_basis(code.hx, code.hz), quotient_basis(code.hz, code.hx)]
