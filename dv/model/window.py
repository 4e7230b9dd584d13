# Sliding-window decoding model

from dataclasses import dataclass, field

import numpy as np

from . import block, bp, ssf
from .ssf import (STOP_BP_FAULT, STOP_CONVERGED, STOP_FLIP_CAP, STOP_FRAMING, STOP_NO_CODE, STOP_ZERO)
from .tables import MAX_ADJ

WINDOW_MAX = 3
WINDOW_RESET = 1

DATA = "data"
MEASUREMENT = "measurement"

# A measurement flip ranks as a one-qubit flip of gain 2, and loses the tie
MEASUREMENT_GAIN = 2
MEASUREMENT_RANK = int(ssf.RANK[MEASUREMENT_GAIN + MAX_ADJ, 1])

# Window beat, tuser[1:0] = 3
BEAT_WINDOW = 3
WINDOW_FIELDS = {
    "round": (0, 16),
    "measurement_flips": (16, 11),
    "moved": (27, 11),
    "weight": (38, 12),
    "layers": (50, 2),
}


def pack_window(fields):
    beat = 0
    for name, (lsb, width) in WINDOW_FIELDS.items():
        value = fields.get(name, 0)
        if not 0 <= value < 1 << width:
            raise ValueError(f"window field {name} = {value} does not fit {width} bits")
        beat |= value << lsb
    return beat


def unpack_window(beat):
    return {name: beat >> lsb & ((1 << width) - 1) for name, (lsb, width) in WINDOW_FIELDS.items()}


@dataclass
class Step:
    kind: str
    layer: int
    index: int
    mask: int
    qubits: list
    gain: int
    checks: list

    @property
    def gen(self):
        return self.index if self.kind == DATA else -1

    def changed(self):
        # (layer, check) pairs that the step toggles
        if self.kind == DATA:
            return [(self.layer, c) for c in self.checks]
        return [(self.layer, self.index), (self.layer + 1, self.index)]


@dataclass
class RoundStart:
    layers: np.ndarray
    measured: np.ndarray
    window: int
    moved: int
    retired: bool
    retire_changed: list
    carried: set
    entries: tuple

    @property
    def count(self):
        return self.layers.shape[0]


@dataclass
class WindowPlan:
    layers_start: np.ndarray
    walk: set
    commits: list = field(default_factory=list)
    stop: int = STOP_ZERO
    layers_after: list = field(default_factory=list)

    @property
    def steps(self):
        return len(self.commits)

    @property
    def start_weight(self):
        return int(self.layers_start.sum())

    def layers_at(self, i):
        return self.layers_start if i == 0 else self.layers_after[i - 1]

    def weight_at(self, i):
        return int(self.layers_at(i).sum())

    def counts(self, i=None):
        i = self.steps if i is None else i
        data = sum(1 for step in self.commits[:i] if step.kind == DATA)
        return data, i - data


def fresh_entries(count, gens):
    return (np.full((count, gens), -1, dtype=np.int16), np.zeros((count, gens), dtype=np.int64),
            np.zeros((count, gens), dtype=np.int16))


def exact_entries(tables, layers):
    # Best subset of every (layer, generator) by a full rescore
    scoring = ssf._scoring(tables)
    ranks, subsets, gains = fresh_entries(layers.shape[0], tables.num_gens)
    gens = np.arange(tables.num_gens)
    for layer in range(layers.shape[0]):
        if layers[layer].any():
            rank, subset, gain = scoring.score(gens, layers[layer])
            ranks[layer] = np.maximum(rank, -1)
            subsets[layer] = subset
            gains[layer] = gain
    return ranks, subsets, gains


class LaneWindow:
    def __init__(self, tables):
        self.tables = tables
        self.clear()

    def clear(self):
        checks = self.tables.num_checks
        self.layers = np.zeros((0, checks), dtype=np.uint8)
        self.previous = np.zeros(checks, dtype=np.uint8)
        self.entries = fresh_entries(0, self.tables.num_gens)
        self.carried = set()

    @property
    def count(self):
        return self.layers.shape[0]

    @property
    def weight(self):
        return int(self.layers.sum())

    def open(self, measured, window):
        # Retire the oldest layer into the one above it when the window is full,
        # then add the change of the measured syndrome as the newest layer
        measured = np.asarray(measured, dtype=np.uint8) & 1
        layers = self.layers.copy()
        ranks, subsets, gains = (array.copy() for array in self.entries)
        carried = set(self.carried)
        moved = 0
        retired = None
        retire_changed = []
        if self.count == window:
            retired = layers[0]
            moved = int(retired.sum())
            layers = layers[1:]
            ranks, subsets, gains = ranks[1:], subsets[1:], gains[1:]
            carried = {(layer - 1, c) for layer, c in carried if layer >= 1}
            if layers.shape[0]:
                layers[0] ^= retired
                retire_changed = [(0, int(c)) for c in np.flatnonzero(retired)]
        newest = measured ^ self.previous
        if retired is not None and not layers.shape[0]:
            newest ^= retired
        layers = np.vstack([layers, newest[None, :]])
        fresh = fresh_entries(1, self.tables.num_gens)
        entries = tuple(np.vstack([old, new]) for old, new in zip((ranks, subsets, gains), fresh))
        return RoundStart(layers=layers, measured=measured, window=window, moved=moved, retired=retired is not None,
                          retire_changed=retire_changed, carried=carried, entries=entries)

    def close(self, start, plan, steps, layers, stop_zero_window, completed):
        # Keep the layers at the stop. Past W = 1 the selector keeps its
        # entries and the walk list of the epoch the stop abandoned.
        self.layers = layers.copy()
        self.previous = start.measured.copy()
        if start.window == 1 or stop_zero_window:
            self.entries = fresh_entries(self.count, self.tables.num_gens)
            self.carried = set()
        elif plan is None or steps == 0 and not completed:
            self.entries = tuple(array.copy() for array in start.entries)
            self.carried = first_walk(start, layers)
        elif completed:
            self.entries = exact_entries(self.tables, layers)
            self.carried = set()
        else:
            self.entries = exact_entries(self.tables, plan.layers_at(steps - 1))
            self.carried = set(plan.commits[steps - 1].changed())


def first_walk(start, layers):
    newest = layers.shape[0] - 1
    walk = set(start.carried) | set(start.retire_changed)
    walk.update((newest, int(c)) for c in np.flatnonzero(layers[newest]))
    return walk


def window_plan(tables, start, layers, flip_cap, check=None):
    # Greedy SSF over the window from the layers after any seed
    check = ssf.CHECK_DEFAULT if check is None else check
    layers = np.array(layers, dtype=np.uint8) & 1
    count, checks = layers.shape
    walk = first_walk(start, layers)
    plan = WindowPlan(layers_start=layers.copy(), walk=walk)
    if not layers.any():
        plan.stop = STOP_ZERO
        return plan
    if flip_cap <= 0:
        plan.stop = STOP_FLIP_CAP
        return plan

    scoring = ssf._scoring(tables)
    ranks, subsets, gains = (array.copy() for array in start.entries)
    gens = tables.num_gens

    def rescore(pairs):
        by_layer = {}
        for layer, c in pairs:
            by_layer.setdefault(layer, set()).update(tables.check_gens[c])
        for layer, chosen in by_layer.items():
            chosen = np.array(sorted(chosen), dtype=np.int64)
            rank, subset, gain = scoring.score(chosen, layers[layer])
            ranks[layer, chosen] = np.maximum(rank, -1)
            subsets[layer, chosen] = subset
            gains[layer, chosen] = gain

    # Walk the first epoch's list
    rescore(walk)

    while True:
        if check:
            _compare_full_rescore(tables, layers, ranks, subsets)

        # Select the best data flip and the best measurement flip
        flat = int(np.argmax(ranks))
        data_rank = int(ranks.flat[flat])
        both = (layers[:-1] & layers[1:]).ravel()
        pair = int(np.argmax(both)) if count > 1 else 0
        has_measurement = count > 1 and bool(both[pair])
        if data_rank < 0 and not has_measurement:
            plan.stop = STOP_CONVERGED
            break
        before = int(layers.sum())
        if data_rank >= MEASUREMENT_RANK or not has_measurement:
            layer, gen = divmod(flat, gens)
            subset = int(subsets[layer, gen])
            mask = subset + 1
            changed = sorted(int(scoring.adj_check[gen, slot]) for slot in scoring.toggled_slots(gen, subset))
            qubits = [q for slot, q in enumerate(tables.gen_qubits[gen]) if mask >> slot & 1]
            if check:
                expected = layers[layer] ^ ssf._flip_checks(tables, qubits)
            layers[layer, changed] ^= 1
            if check and not np.array_equal(layers[layer], expected):
                raise AssertionError(f"layer {layer} generator {gen} mask {mask:#x}: adjacency toggles differ from "
                                     f"qubit checks")
            step = Step(DATA, layer, gen, mask, qubits, before - int(layers.sum()), changed)
            scored = int(gains[layer, gen])
        else:
            layer, c = divmod(pair, checks)
            layers[layer, c] ^= 1
            layers[layer + 1, c] ^= 1
            step = Step(MEASUREMENT, layer, c, 0, [], before - int(layers.sum()), [c])
            scored = MEASUREMENT_GAIN
        if step.gain != scored or step.gain <= 0:
            raise AssertionError(f"{step.kind} flip layer {step.layer} index {step.index}: scored gain {scored}, "
                                 f"weight drop {step.gain}")
        plan.commits.append(step)
        plan.layers_after.append(layers.copy())

        # Check stop after the flip
        if not layers.any():
            plan.stop = STOP_CONVERGED
            break
        if len(plan.commits) >= flip_cap:
            plan.stop = STOP_FLIP_CAP
            break

        # Rescore the (layer, generator) pairs next to the changed bits
        rescore(step.changed())
    return plan


def _compare_full_rescore(tables, layers, ranks, subsets):
    exact_ranks, exact_subsets, _ = exact_entries(tables, layers)
    stale = np.argwhere((exact_ranks != ranks) | ((exact_ranks >= 0) & (exact_subsets != subsets)))
    if stale.size:
        layer, g = (int(v) for v in stale[0])
        raise AssertionError(f"{len(stale)} stale window scores, first layer {layer} generator {g}: "
                             f"kept rank {ranks[layer, g]} subset {subsets[layer, g] + 1}, "
                             f"full rank {exact_ranks[layer, g]} subset {exact_subsets[layer, g] + 1}")


@dataclass
class LaneOutcome:
    start: RoundStart
    plan: WindowPlan = None
    stop: int = STOP_ZERO
    bp_result: object = None
    seed: list = field(default_factory=list)
    seeded_layers: np.ndarray = None


def seed_layers(tables, layers, qubits):
    # Seeded qubits toggle their checks in the newest layer
    layers = layers.copy()
    for q in qubits:
        layers[-1, tables.qubit_checks[q]] ^= 1
    return layers


def bp_wanted(start):
    # Skip BP on a zero newest layer, where it could seed nothing
    return bool(start.layers[-1].any())


def lane_round(tables, start, flip_cap, bp_result=None, check=None):
    # Decode one lane's window from its round start, with BP's result when it ran
    outcome = LaneOutcome(start=start, bp_result=bp_result)
    if not start.layers.any():
        outcome.plan = window_plan(tables, start, start.layers, flip_cap, check)
        outcome.stop = STOP_ZERO
        outcome.seeded_layers = start.layers
        return outcome
    if bp_result is not None and bp_result.fault:
        outcome.plan = None
        outcome.stop = STOP_BP_FAULT
        outcome.seeded_layers = start.layers
        return outcome
    seed = list(bp_result.seed) if bp_result is not None else []
    outcome.seed = seed
    outcome.seeded_layers = seed_layers(tables, start.layers, seed)
    outcome.plan = window_plan(tables, start, outcome.seeded_layers, flip_cap, check)
    outcome.stop = outcome.plan.stop
    if bp_result is not None and outcome.stop == STOP_ZERO:
        outcome.stop = STOP_CONVERGED
    return outcome


def close_lane(window, outcome, steps=None, seeded=None):
    # Move a lane window to its state after the first steps and seeded qubits
    plan = outcome.plan
    steps = (plan.steps if plan is not None else 0) if steps is None else steps
    seeded = len(outcome.seed) if seeded is None else seeded
    tables = window.tables
    if outcome.stop == STOP_BP_FAULT:
        layers = outcome.start.layers
    elif seeded < len(outcome.seed):
        layers = seed_layers(tables, outcome.start.layers, outcome.seed[:seeded])
    else:
        layers = plan.layers_at(steps)
    completed = (plan is not None and seeded == len(outcome.seed) and steps == plan.steps
                 and plan.stop == STOP_CONVERGED and plan.weight_at(steps) > 0)
    window.close(outcome.start, plan, steps, layers, not layers.any(), completed)
    return layers


@dataclass
class WindowLanePrediction(block.LanePrediction):
    outcome: LaneOutcome = None
    tables: object = None
    window: int = WINDOW_RESET
    count_before: int = 0
    weight_before: int = 0

    @property
    def flips(self):
        return 0 if self.plan is None else self.plan.counts()[0]

    @property
    def measurement_flips(self):
        return 0 if self.plan is None else self.plan.counts()[1]

    def prefix(self, k=None, m=None):
        # Steps of the plan that hold k data flips and m measurement flips
        if self.plan is None:
            if k or m:
                raise ValueError(f"lane {self.lane} round {self.number}: {k} data and {m} measurement flips asked,"
                                 f" none planned")
            return 0
        if k is None and m is None:
            return self.plan.steps
        k = self.flips if k is None else k
        m = 0 if m is None else m
        for i in range(k + m, self.plan.steps + 1):
            if self.plan.counts(i) == (k, m):
                return i
        raise ValueError(f"lane {self.lane} round {self.number}: no stop after {k} data and {m} measurement flips"
                         f" (plan has {self.flips} and {self.measurement_flips})")

    def _cut(self, k, seeded, m):
        i = self.prefix(k, m)
        seeded = self._check_seeded(seeded)
        if seeded < len(self.seed) and i:
            raise ValueError(f"lane {self.lane} round {self.number}: flips after a cut seed")
        return i, seeded

    def qubits(self, k=None, seeded=None, m=None):
        i, seeded = self._cut(k, seeded, m)
        flipped = [q for step in self.plan.commits[:i] for q in step.qubits] if i else []
        return list(self.seed[:seeded]) + flipped

    def correction_beats(self, k=None, seeded=None, m=None):
        i, seeded = self._cut(k, seeded, m)
        beats = block.correction_beats(self.seed[:seeded])
        for step in self.plan.commits[:i] if i else []:
            if step.kind == DATA:
                beats += block.correction_beats(step.qubits)
        return beats

    def parity(self, k=None, seeded=None, m=None):
        if self.parity_start is None:
            raise ValueError(f"lane {self.lane} round {self.number} is not a readout")
        parity = self.parity_start.copy()
        for q in self.qubits(k, seeded, m):
            parity ^= self.logicals[:, q]
        return parity

    def parity_beats(self, k=None, seeded=None, m=None):
        parity = self.parity(k, seeded, m)
        count = -(-len(parity) // block.LOGICAL_WORD_BITS)
        padded = np.zeros(count * block.LOGICAL_WORD_BITS, dtype=np.uint8)
        padded[:len(parity)] = parity
        data = np.packbits(padded, bitorder="little").tobytes()
        return [int.from_bytes(data[start:start + 8], "little") for start in range(0, len(data), 8)]

    def status_fields(self, k=None, stop=None, seeded=None, m=None):
        i, seeded = self._cut(k, seeded, m)
        return {
            "round": self.number,
            "flips": 0 if self.plan is None else self.plan.counts(i)[0],
            "bp_iterations": self.bp_iterations,
            "seeded": seeded,
            "stop": self.stop if stop is None else stop,
        }

    def layers_at(self, k=None, seeded=None, m=None):
        if self.outcome is None:
            return None
        i, seeded = self._cut(k, seeded, m)
        if self.stop == STOP_BP_FAULT:
            return self.outcome.start.layers
        if seeded < len(self.seed):
            return seed_layers(self.tables, self.outcome.start.layers, self.seed[:seeded])
        return self.plan.layers_at(i)

    def window_fields(self, k=None, seeded=None, m=None):
        if self.outcome is None:
            return {"round": self.number, "measurement_flips": 0, "moved": 0, "weight": self.weight_before,
                    "layers": self.count_before}
        i, seeded = self._cut(k, seeded, m)
        layers = self.layers_at(k, seeded, m)
        return {"round": self.number, "measurement_flips": self.plan.counts(i)[1], "moved": self.outcome.start.moved,
                "weight": int(layers.sum()), "layers": layers.shape[0]}

    def deadline_cut_allowed(self, k, seeded=None, m=0):
        # A cut falls before a seeded qubit, or where a selection would start:
        # at SSF start or after a step that left the window nonzero and the
        # flip cap unreached
        seeded = len(self.seed) if seeded is None else seeded
        if self.plan is None or self.stop in (STOP_ZERO, STOP_BP_FAULT, STOP_NO_CODE, STOP_FRAMING):
            return False
        if seeded < len(self.seed):
            return k == 0 and m == 0 and seeded >= 0
        if seeded != len(self.seed):
            return False
        try:
            i = self.prefix(k, m)
        except ValueError:
            return False
        if self.plan.weight_at(i) == 0 or (i == 0 and self.flip_cap == 0):
            return False
        if i < self.plan.steps:
            return True
        return self.stop == STOP_CONVERGED


@dataclass
class WindowRoundPrediction(block.RoundPrediction):
    window: int = WINDOW_RESET

    def parity_beats(self, lane, k=None, seeded=None, m=None):
        if not self.readout:
            return []
        return self.lanes[lane].parity_beats(k, seeded, m)

    def status_fields(self, lane, k=None, stop=None, seeded=None, m=None):
        return self.lanes[lane].status_fields(k, stop, seeded, m)

    def status_beat(self, lane, k=None, stop=None, cycles=0, seeded=None, m=None):
        return block.pack_status(dict(self.status_fields(lane, k, stop, seeded, m), cycles=cycles))

    def window_fields(self, lane, k=None, seeded=None, m=None):
        return self.lanes[lane].window_fields(k, seeded, m)

    def window_beat(self, lane, k=None, seeded=None, m=None):
        return pack_window(self.window_fields(lane, k, seeded, m))

    def cut(self, lane, k, seeded=None, m=0):
        return self.lanes[lane].deadline_cut_allowed(k, seeded, m)


def output_beats(prediction, cuts=None):
    # The round's beats as (tdata, tuser, tlast), X lane's corrections before
    # the Z lane's. cuts[lane] may give k, m, seeded, stop and cycles.
    cuts = cuts or [{}, {}]
    window = getattr(prediction, "window", 1)
    beats = []
    for lane in (0, 1):
        cut = cuts[lane]
        extra = {"m": cut["m"]} if "m" in cut else {}
        for data in prediction.lanes[lane].correction_beats(cut.get("k"), cut.get("seeded"), **extra):
            beats.append((data, block.beat_user(block.BEAT_CORRECTION, lane)))
    for lane in (0, 1):
        cut = cuts[lane]
        extra = {"m": cut["m"]} if "m" in cut else {}
        status = prediction.status_beat(lane, cut.get("k"), cut.get("stop"), cut.get("cycles", 0), cut.get("seeded"),
                                        **extra)
        beats.append((status, block.beat_user(block.BEAT_STATUS, lane)))
        if window >= 2:
            beats.append((prediction.window_beat(lane, cut.get("k"), cut.get("seeded"), cut.get("m")),
                          block.beat_user(BEAT_WINDOW, lane)))
    for lane in (0, 1):
        cut = cuts[lane]
        extra = {"m": cut["m"]} if "m" in cut else {}
        for data in prediction.parity_beats(lane, cut.get("k"), cut.get("seeded"), **extra):
            beats.append((data, block.beat_user(block.BEAT_READOUT, lane)))
    return [(data, user, int(index == len(beats) - 1)) for index, (data, user) in enumerate(beats)]


class WindowBlockModel(block.BlockModel):
    def __init__(self, max_qubits=2048, max_gens=1024, guard=block.DEADLINE_GUARD, readout=False, max_logicals=0,
                 window_max=WINDOW_MAX, check=None):
        super().__init__(max_qubits, max_gens, guard, readout, max_logicals)
        self.window_max = window_max
        self.window_register = WINDOW_RESET
        self.window = WINDOW_RESET
        self.windows = [None, None]
        self.check = ssf.CHECK_DEFAULT if check is None else check
        self.bp_runner = bp.bp_run

    def reset(self):
        super().reset()
        self.window_register = WINDOW_RESET
        self.window = WINDOW_RESET

    def write_window(self, value):
        # A value outside 1 to WINDOW_MAX is refused and the register kept
        if not 1 <= value <= self.window_max:
            return False
        self.window_register = value
        return True

    def begin_load(self):
        super().begin_load()
        self.windows = [None, None]
        self.window = self.window_register

    def load_code(self, code, bp_tables=None, logicals=None):
        super().load_code(code, bp_tables, logicals)
        self.windows = [LaneWindow(lane_tables) for lane_tables in self.tables]

    def clear_frame(self):
        super().clear_frame()
        for lane_window in self.windows:
            if lane_window is not None:
                lane_window.clear()
        self.window = self.window_register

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
        kind = self.frame_kind(beats, tuser)
        if kind == block.KIND_READOUT:
            deadline = params.get("readout_limit", block.READOUT_LIMIT_RESET) & block.DEADLINE_MASK
        prediction = WindowRoundPrediction(number=self.round_number, kind=kind, tuser=tuser, flip_cap=flip_cap,
                                           deadline=deadline, guard=self.guard, bp_parameters=bp_parameters,
                                           window=self.window)

        # Answer frames that are not decoded
        if kind not in (block.KIND_DECODE, block.KIND_READOUT):
            stop = STOP_NO_CODE if kind == block.KIND_NO_CODE else STOP_FRAMING
            for lane in (0, 1):
                lane_window = self.windows[lane]
                prediction.lanes.append(WindowLanePrediction(
                    lane, self.round_number, None, stop, window=self.window,
                    count_before=0 if lane_window is None else lane_window.count,
                    weight_before=0 if lane_window is None else lane_window.weight))
            return prediction

        # Form each lane's measured syndrome, H * data for a readout
        if kind == block.KIND_READOUT:
            prediction.data = list(self.unpack_readout(beats))
            measured = [self.lane_syndrome(lane, prediction.data[lane]) for lane in (0, 1)]
        else:
            prediction.measured = list(self.unpack_syndrome(beats))
            measured = prediction.measured
        for lane in (0, 1):
            start = self.windows[lane].open(measured[lane], self.window)
            cap = None if bp_caps is None else bp_caps[lane]
            lane_prediction = self.predict_window_lane(lane, start, flip_cap, bp_parameters, cap)
            if kind == block.KIND_READOUT:
                d = (np.asarray(prediction.data[lane], dtype=np.uint8) & 1) ^ self.frame[lane]
                lane_prediction.logicals = self.logicals[lane]
                lane_prediction.parity_start = ((self.logicals[lane].astype(np.int64) @ d.astype(np.int64)) & 1
                                                ).astype(np.uint8)
            prediction.lanes.append(lane_prediction)
        return prediction

    def predict_window_lane(self, lane, start, flip_cap, bp_parameters, bp_cap=None):
        tables = self.tables[lane]
        bp_result = None
        if start.layers.any() and self.bp_on(lane, bp_parameters) and bp_wanted(start):
            bp_result = self.bp_runner(self.bp_tables[lane], start.layers[-1], bp_parameters["iterations"],
                                       bp_parameters["scale"], bp_parameters["prior"], max_iterations=bp_cap)
        outcome = lane_round(tables, start, flip_cap, bp_result, self.check)
        if outcome.plan is None:
            outcome.plan = WindowPlan(layers_start=start.layers.copy(), walk=first_walk(start, start.layers))
        lane_window = self.windows[lane]
        return WindowLanePrediction(lane, self.round_number, outcome.plan, outcome.stop, bp_result, list(outcome.seed),
                                    flip_cap, outcome=outcome, tables=tables, window=self.window,
                                    count_before=lane_window.count, weight_before=lane_window.weight)

    def apply(self, prediction, flips=None, seeded=None, measurement_flips=None):
        if prediction.number != self.round_number:
            raise ValueError(f"prediction for round {prediction.number} applied at round {self.round_number}")
        flips = (None, None) if flips is None else flips
        seeded = (None, None) if seeded is None else seeded
        measurement_flips = (None, None) if measurement_flips is None else measurement_flips
        if prediction.kind in (block.KIND_DECODE, block.KIND_READOUT):
            for lane in (0, 1):
                lane_prediction = prediction.lanes[lane]
                k, m = flips[lane], measurement_flips[lane]
                steps, cut_seeded = lane_prediction._cut(k, seeded[lane], m)
                for q in lane_prediction.qubits(k, seeded[lane], m):
                    self.frame[lane][q] ^= 1
                layers = close_lane(self.windows[lane], lane_prediction.outcome, steps, cut_seeded)
                if self.check:
                    expected = lane_prediction.outcome.start.measured ^ self.frame_syndrome(lane)
                    if not np.array_equal(np.bitwise_xor.reduce(layers, axis=0), expected):
                        raise AssertionError(f"lane {lane} round {prediction.number}: layers differ from the "
                                             f"measured syndrome XOR the frame syndrome")
            if prediction.kind == block.KIND_READOUT:
                self.clear_frame()
        elif any(flips) or any(seeded) or any(measurement_flips):
            raise ValueError(f"round {prediction.number} is {prediction.kind} and has no flips, got {flips}, "
                             f"{measurement_flips} and {seeded}")
        self.round_number = (self.round_number + 1) % block.ROUND_MODULUS
