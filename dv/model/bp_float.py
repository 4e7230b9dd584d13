# Floating-point BP and SSF reference

import numpy as np

from .errors import syndrome
from .ssf import ssf_plan


def layers(supports, order):
    # Consecutive checks that share no qubit, so each layer runs at once
    # with the same result as one check after another
    found = []
    current = []
    used = set()
    for c in order:
        qubits = set(supports[c])
        if current and qubits & used:
            found.append(current)
            current = []
            used = set()
        current.append(c)
        used |= qubits
    if current:
        found.append(current)
    return found


class FloatBp:
    def __init__(self, checks, order=None):
        checks = np.asarray(checks, dtype=np.uint8)
        self.checks = checks
        self.n = checks.shape[1]
        supports = [np.flatnonzero(row) for row in checks]
        if order is None:
            order = [c for c in range(checks.shape[0]) if len(supports[c])]
        self.order = list(order)
        self.width = max(len(supports[c]) for c in self.order)
        self.layers = []
        for members in layers(supports, self.order):
            qubits = np.zeros((len(members), self.width), dtype=np.int64)
            mask = np.zeros((len(members), self.width), dtype=bool)
            for row, c in enumerate(members):
                qubits[row, :len(supports[c])] = supports[c]
                mask[row, :len(supports[c])] = True
            self.layers.append((np.array(members), qubits, mask))
        self.position = {c: index for index, c in enumerate(self.order)}

    def run(self, live, p, scale, iterations):
        # Layered normalized min-sum; stops a pattern once its hard decision
        # has the measured syndrome
        live = np.asarray(live, dtype=np.uint8).reshape(-1, self.checks.shape[0]) & 1
        batch = live.shape[0]
        prior = np.log((1 - p) / p)
        posteriors = np.full((batch, self.n), prior)
        messages = np.zeros((batch, len(self.order), self.width))
        done = ~live.any(axis=1)
        iterations_run = np.zeros(batch, dtype=np.int64)
        for iteration in range(1, iterations + 1):
            active = np.flatnonzero(~done)
            if active.size == 0:
                break
            post = posteriors[active]
            stored = messages[active]
            signs = 1 - 2 * live[active].astype(np.int64)
            for members, qubits, mask in self.layers:
                index = [self.position[c] for c in members]
                extrinsic = post[:, qubits] - stored[:, index]
                magnitude = np.where(mask, np.abs(extrinsic), np.inf)
                first = magnitude.argmin(axis=2)
                first_min = np.take_along_axis(magnitude, first[:, :, None], axis=2)[:, :, 0]
                second = magnitude.copy()
                np.put_along_axis(second, first[:, :, None], np.inf, axis=2)
                second_min = second.min(axis=2)
                second_min = np.where(np.isinf(second_min), first_min, second_min)
                negative = (extrinsic < 0) & mask
                sign = signs[:, members] * np.where(negative.sum(axis=2) % 2, -1, 1)
                own = np.where(negative, -1.0, 1.0)
                edge = np.arange(self.width)
                size = np.where(first[:, :, None] == edge, second_min[:, :, None], first_min[:, :, None])
                new = scale * size * sign[:, :, None] * own
                new = np.where(mask, new, 0.0)
                updated = extrinsic + new
                rows, positions = np.nonzero(mask)
                post[:, qubits[rows, positions]] = updated[:, rows, positions]
                stored[:, index] = new
            posteriors[active] = post
            messages[active] = stored
            iterations_run[active] = iteration
            hard = (post < 0).astype(np.uint8)
            matched = np.array([np.array_equal(syndrome(self.checks, h), y) for h, y in zip(hard, live[active])])
            done[active[matched]] = True
        return posteriors, iterations_run


def float_bp_ssf(lane_tables, live, p, scale, iterations, order=None, flip_cap=1024, bp=None):
    # Hard decision of float BP, then the SSF model on the residual syndrome;
    # returns the correction of each pattern
    bp = bp or FloatBp(lane_tables.checks, order)
    posteriors, _ = bp.run(live, p, scale, iterations)
    corrections = []
    for row, y in enumerate(np.asarray(live, dtype=np.uint8).reshape(-1, lane_tables.num_checks)):
        correction = (posteriors[row] < 0).astype(np.uint8)
        residual = y ^ syndrome(lane_tables.checks, correction)
        plan = ssf_plan(lane_tables, residual, flip_cap)
        for commit in plan.commits:
            correction[commit.qubits] ^= 1
        corrections.append(correction)
    return np.array(corrections, dtype=np.uint8)
