# Small-set-flip round model

import functools
import os
from dataclasses import dataclass, field

import numpy as np

from .tables import MAX_ADJ, MAX_WEIGHT

# Stop codes
STOP_ZERO = 0
STOP_CONVERGED = 1
STOP_FLIP_CAP = 2
STOP_DEADLINE = 3
STOP_FRAMING = 4
STOP_NO_CODE = 5
STOP_BP_FAULT = 6
STOP_READOUT_LIMIT = 7
STOP_NAMES = {
    STOP_ZERO: "ZERO",
    STOP_CONVERGED: "CONVERGED",
    STOP_FLIP_CAP: "FLIP_CAP",
    STOP_DEADLINE: "DEADLINE",
    STOP_FRAMING: "FRAMING",
    STOP_NO_CODE: "NO_CODE",
    STOP_BP_FAULT: "BP_FAULT",
    STOP_READOUT_LIMIT: "READOUT_LIMIT",
}

SUBSETS = (1 << MAX_WEIGHT) - 1
CHECK_DEFAULT = os.environ.get("BOL_MODEL_CHECK", "0") == "1"


@dataclass
class Commit:
    gen: int
    mask: int
    qubits: list
    gain: int
    checks: list


@dataclass
class Plan:
    live_start: np.ndarray
    commits: list = field(default_factory=list)
    stop: int = STOP_ZERO
    live_after: list = field(default_factory=list)

    @property
    def flips(self):
        return len(self.commits)

    @property
    def start_weight(self):
        return int(self.live_start.sum())

    def live_at(self, k):
        return self.live_start if k == 0 else self.live_after[k - 1]

    def weight_at(self, k):
        return int(self.live_at(k).sum())


def better(first, second):
    # Compare (gain, size) pairs, gain per qubit by cross products, then gain,
    # then size.
    gain_a, size_a = first
    gain_b, size_b = second
    if gain_a * size_b != gain_b * size_a:
        return 1 if gain_a * size_b > gain_b * size_a else -1
    if gain_a != gain_b:
        return 1 if gain_a > gain_b else -1
    if size_a != size_b:
        return 1 if size_a < size_b else -1
    return 0


def _build_rank_table():
    pairs = [(gain, size) for gain in range(1, MAX_ADJ + 1) for size in range(1, MAX_WEIGHT + 1)]
    pairs.sort(key=functools.cmp_to_key(better))
    table = np.full((2 * MAX_ADJ + 1, MAX_WEIGHT + 1), -1, dtype=np.int16)
    for rank, (gain, size) in enumerate(pairs):
        table[gain + MAX_ADJ, size] = rank
    return table


RANK = _build_rank_table()
RANK_STRIDE = MAX_WEIGHT + 1
RANK_FLAT = RANK.ravel()
SUBSET_SIZE = np.array([bin(mask).count("1") for mask in range(1, SUBSETS + 1)], dtype=np.int16)
PARITY = np.array([bin(value).count("1") & 1 for value in range(1 << MAX_WEIGHT)], dtype=np.int16)
POPCOUNT16 = np.array([bin(value).count("1") for value in range(1 << MAX_ADJ)], dtype=np.int16)


class _Scoring:
    # Each subset is held as the 16-bit set of adjacency slots it toggles, so
    # its gain is 2 * |toggled & unsatisfied| - |toggled|.
    def __init__(self, tables):
        count = tables.num_gens
        self.adj_check = np.zeros((count, MAX_ADJ), dtype=np.int64)
        self.adj_used = np.zeros((count, MAX_ADJ), dtype=bool)
        self.toggled = np.zeros((count, SUBSETS), dtype=np.int64)
        self.valid = np.zeros((count, SUBSETS), dtype=bool)
        subsets = np.arange(1, SUBSETS + 1)
        for g, adjacent in enumerate(tables.adjacency):
            weight = len(tables.gen_qubits[g])
            self.valid[g] = subsets < (1 << weight)
            for slot, (check, mask) in enumerate(adjacent):
                self.adj_check[g, slot] = check
                self.adj_used[g, slot] = True
                self.toggled[g] |= PARITY[subsets & mask].astype(np.int64) << slot
        self.toggled = self.toggled.astype(np.uint16)

        # Fold size, validity and toggled count into one rank table offset
        sizes = np.where(self.valid, SUBSET_SIZE[None, :], 0)
        self.rank_offset = (MAX_ADJ - POPCOUNT16[self.toggled]) * RANK_STRIDE + sizes
        self.slot_bit = 1 << np.arange(MAX_ADJ, dtype=np.int64)

    def toggled_slots(self, gen, subset):
        return [slot for slot in range(MAX_ADJ) if self.toggled[gen, subset] >> slot & 1]

    def score(self, gens, live):
        unsatisfied = (live[self.adj_check[gens]] != 0) & self.adj_used[gens]
        unsatisfied_bits = (unsatisfied * self.slot_bit).sum(axis=1)
        index = 2 * RANK_STRIDE * POPCOUNT16[self.toggled[gens] & unsatisfied_bits[:, None].astype(np.uint16)]
        index += self.rank_offset[gens]
        ranks = RANK_FLAT[index]
        best = np.argmax(ranks, axis=1)
        rows = np.arange(len(gens))
        gains = index[rows, best] // RANK_STRIDE - MAX_ADJ
        return ranks[rows, best], best, gains


def _scoring(tables):
    scoring = getattr(tables, "_scoring", None)
    if scoring is None:
        scoring = _Scoring(tables)
        tables._scoring = scoring
    return scoring


def _flip_checks(tables, qubits):
    toggled = np.zeros(tables.num_checks, dtype=np.uint8)
    for q in qubits:
        for c in tables.qubit_checks[q]:
            toggled[c] ^= 1
    return toggled


def ssf_plan(tables, live, flip_cap, check=None):
    check = CHECK_DEFAULT if check is None else check
    live = np.array(live, dtype=np.uint8) & 1
    if live.shape != (tables.num_checks,):
        raise ValueError(f"live syndrome has shape {live.shape}, expected ({tables.num_checks},)")
    plan = Plan(live_start=live.copy())

    # Check round start
    if not live.any():
        plan.stop = STOP_ZERO
        return plan
    if flip_cap <= 0:
        plan.stop = STOP_FLIP_CAP
        return plan

    scoring = _scoring(tables)
    best_rank = np.full(tables.num_gens, -1, dtype=np.int16)
    best_subset = np.zeros(tables.num_gens, dtype=np.int64)
    best_gain = np.zeros(tables.num_gens, dtype=np.int16)

    def rescore(gens):
        if not gens:
            return
        gens = np.array(sorted(gens), dtype=np.int64)
        best_rank[gens], best_subset[gens], best_gain[gens] = scoring.score(gens, live)

    # Score generators next to unsatisfied checks
    first = set()
    for c in np.flatnonzero(live):
        first.update(tables.check_gens[c])
    rescore(first)

    while True:
        if check:
            _compare_full_rescore(tables, scoring, live, best_rank, best_subset)

        # Select the best candidate
        gen = int(np.argmax(best_rank))
        if best_rank[gen] < 0:
            plan.stop = STOP_CONVERGED
            break
        subset = int(best_subset[gen])
        mask = subset + 1
        changed = sorted(int(scoring.adj_check[gen, slot]) for slot in scoring.toggled_slots(gen, subset))
        qubits = [q for slot, q in enumerate(tables.gen_qubits[gen]) if mask >> slot & 1]

        # Apply the flip
        before = int(live.sum())
        if check:
            expected = live ^ _flip_checks(tables, qubits)
        live[changed] ^= 1
        gain = before - int(live.sum())
        if gain != best_gain[gen] or gain <= 0:
            raise AssertionError(f"generator {gen} mask {mask:#x}: scored gain {best_gain[gen]}, weight drop {gain}")
        if check and not np.array_equal(live, expected):
            raise AssertionError(f"generator {gen} mask {mask:#x}: adjacency toggles differ from qubit checks")
        plan.commits.append(Commit(gen=gen, mask=mask, qubits=qubits, gain=gain, checks=changed))
        plan.live_after.append(live.copy())

        # Check stop after the flip
        if not live.any():
            plan.stop = STOP_CONVERGED
            break
        if len(plan.commits) >= flip_cap:
            plan.stop = STOP_FLIP_CAP
            break

        # Rescore generators next to changed checks
        affected = set()
        for c in changed:
            affected.update(tables.check_gens[c])
        rescore(affected)
    return plan


def _compare_full_rescore(tables, scoring, live, best_rank, best_subset):
    gens = np.arange(tables.num_gens)
    ranks, subsets, _ = scoring.score(gens, live)
    ranks = np.maximum(ranks, -1)
    stale = np.flatnonzero((ranks != best_rank) | ((ranks >= 0) & (subsets != best_subset)))
    if stale.size:
        g = int(stale[0])
        raise AssertionError(f"{stale.size} stale scores, first generator {g}: "
                             f"incremental rank {best_rank[g]} subset {best_subset[g] + 1}, "
                             f"full rank {ranks[g]} subset {subsets[g] + 1}")
