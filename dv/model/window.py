# Two-layer window model

import functools
from dataclasses import dataclass, field
from fractions import Fraction

import numpy as np

from . import block, bp, ssf
from .ssf import STOP_BP_FAULT, STOP_CONVERGED, STOP_FLIP_CAP, STOP_ZERO, Commit
from .tables import MAX_ADJ, MAX_WEIGHT

WINDOW_RESET = 1
WINDOW_BITS = 2
WINDOW_VALUES = (1, 2)

# The three-layer variant exists for the benefit study only. Its check
# score is (u - s) / 3 for u unsatisfied and s satisfied layers, so a gain
# is the drop of the three layers' weight over 3, and a check with positive
# score (unsatisfied in two layers or three) plays the part of score +1.
STUDY_DEPTH = 3

# BP syndrome at W = 2: the checks with score +1, or the newer layer
BP_POSITIVE = "positive"
BP_NEWER = "newer"

# A check's score is held as 2u - W for u unsatisfied layers of W, which
# is W times its score, so the levels below are the values it can take
LEVELS = {1: (1, -1), 2: (2, -2), 3: (3, 1, -1, -3)}


def _study_rank_table(depth):
    # Rank (gain, size) pairs with the gain in units of 1/depth, ordered as
    # the rank table orders whole gains
    top = depth * MAX_ADJ
    pairs = [(gain, size) for gain in range(1, top + 1) for size in range(1, MAX_WEIGHT + 1)]
    pairs.sort(key=functools.cmp_to_key(ssf.better))
    table = np.full((2 * top + 1, ssf.RANK_STRIDE), -1, dtype=np.int16)
    for rank, (gain, size) in enumerate(pairs):
        table[gain + top, size] = rank
    return table.ravel()


RANK_STUDY = {STUDY_DEPTH: _study_rank_table(STUDY_DEPTH)}


def score_values(layers):
    layers = np.asarray(layers, dtype=np.int16)
    return 2 * layers.sum(axis=0, dtype=np.int16) - layers.shape[0]


def positive_checks(layers):
    return (score_values(layers) > 0).astype(np.uint8)


def window_weight(layers):
    return int(np.asarray(layers).sum())


class _WindowScoring:
    def __init__(self, tables):
        self.base = ssf._scoring(tables)
        self.sizes = np.where(self.base.valid, ssf.SUBSET_SIZE[None, :], 0).astype(np.int32)

    def score(self, gens, values, depth):
        # Gain of every subset in units of 1/depth, then the best by rank
        base = self.base
        slot_values = np.where(base.adj_used[gens], values[base.adj_check[gens]], 0)
        toggled = base.toggled[gens]
        units = np.zeros(toggled.shape, dtype=np.int32)
        for level in LEVELS[depth]:
            bits = ((slot_values == level) * base.slot_bit).sum(axis=1).astype(np.uint16)
            units += level * ssf.POPCOUNT16[toggled & bits[:, None]]
        if depth in WINDOW_VALUES:
            index = (units // depth + MAX_ADJ) * ssf.RANK_STRIDE + self.sizes[gens]
            ranks = ssf.RANK_FLAT[index]
        else:
            index = (units + depth * MAX_ADJ) * ssf.RANK_STRIDE + self.sizes[gens]
            ranks = RANK_STUDY[depth][index]
        best = np.argmax(ranks, axis=1)
        rows = np.arange(len(gens))
        return ranks[rows, best], best, units[rows, best]


def _window_scoring(tables):
    scoring = getattr(tables, "_window_scoring", None)
    if scoring is None:
        scoring = _WindowScoring(tables)
        tables._window_scoring = scoring
    return scoring


@dataclass
class WindowPlan:
    layers_start: np.ndarray
    commits: list = field(default_factory=list)
    stop: int = STOP_ZERO
    layers_after: list = field(default_factory=list)
    epochs: list = None

    @property
    def depth(self):
        return self.layers_start.shape[0]

    @property
    def flips(self):
        return len(self.commits)

    @property
    def live_start(self):
        return self.layers_start[-1]

    def layers_at(self, k):
        return self.layers_start if k == 0 else self.layers_after[k - 1]

    def live_at(self, k):
        return self.layers_at(k)[-1]

    def positive_at(self, k):
        return positive_checks(self.layers_at(k))

    def weight_at(self, k):
        # The count of checks with positive score, the live weight at W = 1
        return int((score_values(self.layers_at(k)) > 0).sum())

    def window_weight_at(self, k):
        return window_weight(self.layers_at(k))

    @property
    def start_weight(self):
        return self.weight_at(0)


def gain_of(units, depth):
    return units // depth if units % depth == 0 else Fraction(units, depth)


def window_plan(tables, layers, flip_cap, check=None):
    # Greedy SSF over the window, every flip toggling every layer
    check = ssf.CHECK_DEFAULT if check is None else check
    layers = np.array(layers, dtype=np.uint8) & 1
    if layers.ndim == 1:
        layers = layers[None, :]
    depth, checks = layers.shape
    if checks != tables.num_checks:
        raise ValueError(f"layers have {checks} checks, expected {tables.num_checks}")
    plan = WindowPlan(layers_start=layers.copy(), epochs=[] if check else None)
    values = score_values(layers)

    # Check round start
    if not (values > 0).any():
        plan.stop = STOP_ZERO
        return plan
    if flip_cap <= 0:
        plan.stop = STOP_FLIP_CAP
        return plan

    scoring = _window_scoring(tables)
    best_rank = np.full(tables.num_gens, -1, dtype=np.int16)
    best_subset = np.zeros(tables.num_gens, dtype=np.int64)
    best_units = np.zeros(tables.num_gens, dtype=np.int32)

    def rescore(gens):
        gens = np.array(sorted(gens), dtype=np.int64)
        if plan.epochs is not None:
            plan.epochs.append(gens)
        if gens.size:
            best_rank[gens], best_subset[gens], best_units[gens] = scoring.score(gens, values, depth)

    # Score generators next to positive checks
    first = set()
    for c in np.flatnonzero(values > 0):
        first.update(tables.check_gens[c])
    rescore(first)

    while True:
        if check:
            _compare_full_rescore(tables, scoring, values, depth, best_rank, best_subset)

        # Select the best candidate
        gen = int(np.argmax(best_rank))
        if best_rank[gen] < 0:
            plan.stop = STOP_CONVERGED
            break
        subset = int(best_subset[gen])
        mask = subset + 1
        base = scoring.base
        changed = sorted(int(base.adj_check[gen, slot]) for slot in base.toggled_slots(gen, subset))
        qubits = [q for slot, q in enumerate(tables.gen_qubits[gen]) if mask >> slot & 1]

        # Apply the flip to every layer
        units = int(values[changed].sum())
        positive_before = int((values > 0).sum())
        weight_before = window_weight(layers)
        if check:
            expected = layers ^ ssf._flip_checks(tables, qubits)[None, :]
        layers[:, changed] ^= 1
        values[changed] = -values[changed]
        if units != best_units[gen] or units <= 0:
            raise AssertionError(f"generator {gen} mask {mask:#x}: scored {best_units[gen]}, window change {units}")
        if weight_before - window_weight(layers) != units:
            raise AssertionError(f"generator {gen} mask {mask:#x}: window weight fell by "
                                 f"{weight_before - window_weight(layers)}, scored {units}")
        if depth in WINDOW_VALUES and positive_before - int((values > 0).sum()) != units // depth:
            raise AssertionError(f"generator {gen} mask {mask:#x}: positive checks fell by "
                                 f"{positive_before - int((values > 0).sum())}, gain {units // depth}")
        if check and not np.array_equal(layers, expected):
            raise AssertionError(f"generator {gen} mask {mask:#x}: adjacency toggles differ from qubit checks")
        plan.commits.append(Commit(gen=gen, mask=mask, qubits=qubits, gain=gain_of(units, depth), checks=changed))
        plan.layers_after.append(layers.copy())

        # Check stop after the flip
        if not (values > 0).any():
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


def _compare_full_rescore(tables, scoring, values, depth, best_rank, best_subset):
    gens = np.arange(tables.num_gens)
    ranks, subsets, _ = scoring.score(gens, values, depth)
    ranks = np.maximum(ranks, -1)
    stale = np.flatnonzero((ranks != best_rank) | ((ranks >= 0) & (subsets != best_subset)))
    if stale.size:
        g = int(stale[0])
        raise AssertionError(f"{stale.size} stale window scores, first generator {g}: "
                             f"incremental rank {best_rank[g]} subset {best_subset[g] + 1}, "
                             f"full rank {ranks[g]} subset {subsets[g] + 1}")


def seed_layers(tables, layers, qubits):
    # Seeded qubits toggle their checks in every layer
    layers = np.array(layers, dtype=np.uint8)
    for q in qubits:
        layers[:, tables.qubit_checks[q]] ^= 1
    return layers


def bp_syndrome(layers, choice=BP_POSITIVE):
    if choice == BP_POSITIVE:
        return positive_checks(layers)
    if choice == BP_NEWER:
        return np.array(layers[-1], dtype=np.uint8)
    raise ValueError(f"BP syndrome {choice!r} is neither {BP_POSITIVE!r} nor {BP_NEWER!r}")


@dataclass
class LaneRound:
    plan: WindowPlan
    stop: int
    bp_result: object = None
    seed: list = field(default_factory=list)


def lane_round(tables, layers, flip_cap, bp_result=None, check=None):
    # Decode one lane's window, after BP's seed when BP ran
    layers = np.array(layers, dtype=np.uint8)
    if layers.ndim == 1:
        layers = layers[None, :]
    if bp_result is None:
        plan = window_plan(tables, layers, flip_cap, check)
        return LaneRound(plan, plan.stop)
    if bp_result.fault:
        plan = window_plan(tables, np.zeros_like(layers), 0, check)
        return LaneRound(plan, STOP_BP_FAULT, bp_result)
    seed = list(bp_result.seed)
    plan = window_plan(tables, seed_layers(tables, layers, seed), flip_cap, check)
    stop = STOP_CONVERGED if plan.stop == STOP_ZERO else plan.stop
    return LaneRound(plan, stop, bp_result, seed)


@dataclass
class WindowLanePrediction(block.LanePrediction):
    window: int = WINDOW_RESET
    layers_start: np.ndarray = None
    tables: object = None

    def layers_at(self, k=None, seeded=None):
        # Both layers after a seed cut or after the first k flips
        k = self._check_k(k)
        seeded = self._check_seeded(seeded)
        if self.stop == STOP_BP_FAULT:
            return self.layers_start
        if seeded == len(self.seed):
            return self.plan.layers_at(k)
        layers = seed_layers(self.tables, self.layers_start, self.seed[:seeded])
        for commit in self.plan.commits[:k]:
            layers[:, commit.checks] ^= 1
        return layers


@dataclass
class WindowRoundPrediction(block.RoundPrediction):
    window: int = WINDOW_RESET


class WindowBlockModel(block.BlockModel):
    def __init__(self, max_qubits=2048, max_gens=1024, guard=block.DEADLINE_GUARD, readout=False, max_logicals=0,
                 has_window=True, check=None, bp_choice=BP_NEWER):
        super().__init__(max_qubits, max_gens, guard, readout, max_logicals)
        self.has_window = bool(has_window)
        self.window_pending = WINDOW_RESET
        self.window_effective = WINDOW_RESET
        self.previous = [np.zeros(0, dtype=np.uint8), np.zeros(0, dtype=np.uint8)]
        self.check = ssf.CHECK_DEFAULT if check is None else check
        self.bp_choice = bp_choice
        self.bp_runner = bp.bp_run
        self.load_window = None

    def reset(self):
        super().reset()
        self.window_pending = WINDOW_RESET
        self.window_effective = WINDOW_RESET

    def write_window(self, value):
        # A refused write answers SLVERR and keeps the pending value
        value = int(value) & ((1 << WINDOW_BITS) - 1)
        if value not in WINDOW_VALUES or value == 2 and not self.has_window:
            return False
        self.window_pending = value
        return True

    def _clear_window(self):
        checks = [0, 0] if self.code is None else [self.tables[lane].num_checks for lane in (0, 1)]
        self.previous = [np.zeros(count, dtype=np.uint8) for count in checks]
        self.window_effective = self.window_pending

    def begin_load(self):
        super().begin_load()
        self._clear_window()

    def request_load(self):
        # Note the value that the load's clear takes
        # The clear runs when the request is taken, before load mode, so a
        # value written in load mode waits for the next clear. Without this
        # call load_code() takes the value pending at the commit.
        self.load_window = self.window_pending

    def load_code(self, code, bp_tables=None, logicals=None):
        super().load_code(code, bp_tables, logicals)
        self._clear_window()
        if self.load_window is not None:
            self.window_effective = self.load_window
            self.load_window = None

    def clear_frame(self):
        super().clear_frame()
        self._clear_window()

    def lane_layers(self, lane, measured, window):
        # Older layer from the last decoded round, newer from this one
        frame_syndrome = self.frame_syndrome(lane)
        newer = (np.asarray(measured, dtype=np.uint8) & 1) ^ frame_syndrome
        if window == 1:
            return newer[None, :]
        return np.stack([self.previous[lane] ^ frame_syndrome, newer])

    def predict(self, beats, tuser=0, params=None, bp_caps=None):
        params = params or {}
        flip_cap = params.get("flip_cap", block.FLIP_CAP_RESET) & block.FLIP_CAP_MASK
        deadline = params.get("deadline", block.DEADLINE_RESET) & block.DEADLINE_MASK
        bp_parameters = {
            "iterations": min(params.get("bp_iterations", block.BP_ITERATIONS_RESET), bp.MAX_ITERATIONS),
            "scale": params.get("bp_scale", block.BP_SCALE_RESET) & 0xF,
            "prior": params.get("bp_prior", block.BP_PRIOR_RESET) & 0x7F,
            "reserve": max(params.get("bp_reserve", block.BP_RESERVE_RESET) & block.DEADLINE_MASK, self.guard),
        }
        beats = [int(beat) for beat in beats]
        soft = block.round_soft(params, tuser)
        llr_table = block.llr_table_of(params)
        kind = self.frame_kind(beats, tuser, soft)
        if kind == block.KIND_READOUT:
            deadline = params.get("readout_limit", block.READOUT_LIMIT_RESET) & block.DEADLINE_MASK
        window = self.window_effective if kind == block.KIND_DECODE else 1
        prediction = WindowRoundPrediction(number=self.round_number, kind=kind, tuser=tuser, flip_cap=flip_cap,
                                           deadline=deadline, guard=self.guard, bp_parameters=bp_parameters,
                                           soft=soft, llr_table=llr_table, window=window)

        # Answer frames that are not decoded
        if kind not in (block.KIND_DECODE, block.KIND_READOUT):
            stop = ssf.STOP_NO_CODE if kind == block.KIND_NO_CODE else ssf.STOP_FRAMING
            prediction.lanes = [WindowLanePrediction(lane, self.round_number, None, stop) for lane in (0, 1)]
            return prediction

        # Decode a readout's residual alone, with W = 1 scores
        if kind == block.KIND_READOUT:
            prediction.data = list(self.unpack_readout(beats))
            for lane in (0, 1):
                d = (np.asarray(prediction.data[lane], dtype=np.uint8) & 1) ^ self.frame[lane]
                layers = self.lane_syndrome(lane, d)[None, :]
                cap = None if bp_caps is None else bp_caps[lane]
                lane_prediction = self.predict_window_lane(lane, layers, flip_cap, bp_parameters, cap)
                lane_prediction.logicals = self.logicals[lane]
                lane_prediction.parity_start = ((self.logicals[lane].astype(np.int64) @ d.astype(np.int64)) & 1
                                                ).astype(np.uint8)
                prediction.lanes.append(lane_prediction)
            return prediction

        prediction.measured = list(self.unpack_syndrome(beats[:self.expected_beats(0)]))
        classes = [None, None]
        if soft:
            prediction.classes = list(self.unpack_soft(beats))
            classes = prediction.classes
        for lane in (0, 1):
            layers = self.lane_layers(lane, prediction.measured[lane], window)
            cap = None if bp_caps is None else bp_caps[lane]
            prediction.lanes.append(self.predict_window_lane(lane, layers, flip_cap, bp_parameters, cap,
                                                             classes[lane], llr_table))
        return prediction

    def predict_window_lane(self, lane, layers, flip_cap, bp_parameters, bp_cap=None, classes=None, llr_table=None):
        # The classes are the round's own, so at W = 2 they fit the newer layer
        tables = self.tables[lane]
        bp_result = None
        if positive_checks(layers).any() and self.bp_on(lane, bp_parameters):
            soft = {} if classes is None else {"classes": classes, "llr_table": llr_table}
            bp_result = self.bp_runner(self.bp_tables[lane], bp_syndrome(layers, self.bp_choice),
                                       bp_parameters["iterations"], bp_parameters["scale"], bp_parameters["prior"],
                                       max_iterations=bp_cap, **soft)
        outcome = lane_round(tables, layers, flip_cap, bp_result, self.check)
        return WindowLanePrediction(lane, self.round_number, outcome.plan, outcome.stop, bp_result, outcome.seed,
                                    flip_cap, window=layers.shape[0], layers_start=layers, tables=tables)

    def apply(self, prediction, flips=None, seeded=None):
        before = [previous.copy() for previous in self.previous]
        super().apply(prediction, flips, seeded)
        if prediction.kind != block.KIND_DECODE:
            return

        # Check both layers against the frame, then keep the measured syndrome
        for lane in (0, 1):
            measured = np.asarray(prediction.measured[lane], dtype=np.uint8) & 1
            if self.check:
                k = None if flips is None else flips[lane]
                cut = None if seeded is None else seeded[lane]
                kept = prediction.lanes[lane].layers_at(k, cut)
                frame_syndrome = self.frame_syndrome(lane)
                expected = [before[lane] ^ frame_syndrome, measured ^ frame_syndrome][-prediction.window:]
                if not np.array_equal(kept, np.array(expected)):
                    raise AssertionError(f"lane {lane} round {prediction.number}: layers differ from the measured "
                                         f"syndromes XOR the frame syndrome")
            self.previous[lane] = measured
