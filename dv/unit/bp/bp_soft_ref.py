# Layered min-sum reference with the soft check limit, one check at a time

from dataclasses import dataclass

import numpy as np

POST_MAX = 127
MAG_MAX = 31
ABSENT = 127
MAX_ITERATIONS = 16


@dataclass
class SoftResult:
    iterations_run: int
    converged: bool
    fault: bool
    posteriors: np.ndarray
    seed: list


def saturate(value):
    return max(-POST_MAX, min(POST_MAX, value))


def scaled(value, scale):
    return min(MAG_MAX, (scale * value) >> 4)


def soft_bp_run(tables, live, iterations, scale, prior, lambdas=None, max_iterations=None):
    """BP over the schedule's checks in order of their first beat.

    lambdas, if given, holds each check's limit (indexed by check number),
    and both minima of a check are limited to it before the scaling. The
    absent second minimum of a check of one edge counts as 127.
    """
    from model import bp as model_bp

    checks = model_bp.scheduled_checks(tables)
    fault = model_bp.pending_fault(tables)
    limit = min(int(iterations), MAX_ITERATIONS)
    if max_iterations is not None:
        limit = min(limit, int(max_iterations))
    if tables.beats == 0:
        limit = 0
    slots = tables.slots
    posteriors = [int(prior)] * slots
    if fault is not None and limit > 0:
        return SoftResult(0, False, True, np.array(posteriors, dtype=np.int64), [])

    live = [int(bit) & 1 for bit in np.asarray(live).ravel()]
    states = [(0, 0, 0, 0, [0] * len(check.slots)) for check in checks]
    iterations_run = 0
    converged = False
    for iteration in range(1, limit + 1):
        satisfied = True
        unchanged = True
        for number, check in enumerate(checks):
            m1, m2, first, parity, signs = states[number]
            syndrome = live[check.check]

            # Take the old message out of each edge
            values = []
            for edge, slot in enumerate(check.slots):
                old = m2 if edge == first else m1
                negative = parity ^ signs[edge]
                values.append(saturate(posteriors[slot] + old if negative else posteriors[slot] - old))
            magnitudes = [abs(value) for value in values]
            negatives = [int(value < 0) for value in values]

            # Two minima, the first edge winning ties, then the limit
            low = min(magnitudes)
            low_edge = magnitudes.index(low)
            others = magnitudes[:low_edge] + magnitudes[low_edge + 1:]
            second = min(others) if others else ABSENT
            if lambdas is not None:
                low = min(low, int(lambdas[check.check]))
                second = min(second, int(lambdas[check.check]))
            new_parity = syndrome
            for negative in negatives:
                new_parity ^= negative
            new_m1 = scaled(low, scale)
            new_m2 = scaled(second, scale)

            # Write the new messages back and test the hard decisions
            hard = 0
            for edge, slot in enumerate(check.slots):
                hard ^= int(posteriors[slot] < 0)
                magnitude = new_m2 if edge == low_edge else new_m1
                negative = new_parity ^ negatives[edge]
                written = saturate(values[edge] - magnitude if negative else values[edge] + magnitude)
                if (written < 0) != (posteriors[slot] < 0):
                    unchanged = False
                posteriors[slot] = written
            if hard != syndrome:
                satisfied = False
            states[number] = (new_m1, new_m2, low_edge, new_parity, negatives)
        iterations_run = iteration
        if satisfied and unchanged:
            converged = True
            break

    seed = []
    if iterations_run:
        seed = [tables.placement[slot] for slot in range(slots)
                if tables.placement[slot] is not None and posteriors[slot] < 0]
    return SoftResult(iterations_run, converged, False, np.array(posteriors, dtype=np.int64), seed)
