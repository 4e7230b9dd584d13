# Block-level round model

from dataclasses import dataclass, field

import numpy as np

from . import bp
from .ssf import (STOP_BP_FAULT, STOP_CONVERGED, STOP_DEADLINE, STOP_FLIP_CAP, STOP_FRAMING, STOP_NO_CODE,
                  STOP_READOUT_LIMIT, STOP_ZERO, ssf_plan)
from .tables import lane_tables

KIND_DECODE = "decode"
KIND_FRAMING = "framing"
KIND_NO_CODE = "no_code"
KIND_READOUT = "readout"

# Output beat kinds in tuser[1:0], lane in tuser[2]
BEAT_CORRECTION = 0
BEAT_STATUS = 1
BEAT_READOUT = 2
LANE_USER_BIT = 2

# Beat fields
BEAT_BITS = 64
SLOTS_PER_BEAT = 4
SLOT_BITS = 16
SLOT_VALID = 1 << 15
SLOT_QUBIT_MASK = (1 << 11) - 1
STATUS_FIELDS = {
    "round": (0, 16),
    "flips": (16, 11),
    "bp_iterations": (27, 5),
    "seeded": (32, 12),
    "cycles": (44, 16),
    "stop": (60, 4),
}

# Register widths of the latched parameters
FLIP_CAP_MASK = (1 << 11) - 1
DEADLINE_MASK = (1 << 16) - 1
FLIP_CAP_RESET = 1024
DEADLINE_RESET = 1000
BP_ITERATIONS_RESET = 8
BP_SCALE_RESET = 12
BP_PRIOR_RESET = 16
BP_RESERVE_RESET = 300
READOUT_LIMIT_RESET = 8000
LOGICAL_WORD_BITS = 64
LOGICAL_WORDS = 4
ROUND_MODULUS = 1 << 16
DEADLINE_GUARD = 24

# Soft section of a syndrome frame
CLASSES_PER_BEAT = 16
SOFT_RESET = 0


def correction_beats(qubits):
    beats = []
    for start in range(0, len(qubits), SLOTS_PER_BEAT):
        beat = 0
        for slot, q in enumerate(qubits[start:start + SLOTS_PER_BEAT]):
            beat |= (SLOT_VALID | q) << (SLOT_BITS * slot)
        beats.append(beat)
    return beats


def unpack_correction(beat):
    qubits = []
    ended = False
    for slot in range(SLOTS_PER_BEAT):
        value = beat >> (SLOT_BITS * slot) & 0xFFFF
        if value & SLOT_VALID:
            if ended:
                raise ValueError(f"beat {beat:#018x}: valid slot {slot} after an empty one")
            if value & ~(SLOT_VALID | SLOT_QUBIT_MASK):
                raise ValueError(f"beat {beat:#018x}: slot {slot} has bits outside the qubit index")
            qubits.append(value & SLOT_QUBIT_MASK)
        else:
            if value:
                raise ValueError(f"beat {beat:#018x}: empty slot {slot} is not zero")
            ended = True
    return qubits


def pack_status(fields):
    beat = 0
    for name, (lsb, width) in STATUS_FIELDS.items():
        value = fields.get(name, 0)
        if not 0 <= value < 1 << width:
            raise ValueError(f"status field {name} = {value} does not fit {width} bits")
        beat |= value << lsb
    return beat


def unpack_status(beat):
    return {name: beat >> lsb & ((1 << width) - 1) for name, (lsb, width) in STATUS_FIELDS.items()}


def beat_user(kind, lane):
    return kind | lane << LANE_USER_BIT


def round_soft(params, tuser=0):
    # The round's soft flag: SOFT latched at the first beat, and not a readout
    return bool(params.get("soft", SOFT_RESET) & 1) and not tuser


def llr_table_of(params):
    table = [int(entry) & bp.LLR_MAX for entry in params.get("llr_table", bp.reset_table())]
    if len(table) != bp.CLASSES:
        raise ValueError(f"LLR table of {len(table)} entries, expected {bp.CLASSES}")
    return table


def pack_classes(classes):
    # Check 16k + i in bits 4i+3:4i of beat k, padded with zeros
    classes = np.asarray(classes, dtype=np.int64)
    if classes.size and (classes.min() < 0 or classes.max() >= bp.CLASSES):
        raise ValueError(f"classes outside 0..{bp.CLASSES - 1}")
    beats = []
    for start in range(0, len(classes), CLASSES_PER_BEAT):
        beat = 0
        for index, value in enumerate(classes[start:start + CLASSES_PER_BEAT]):
            beat |= int(value) << (bp.CLASS_BITS * index)
        beats.append(beat)
    return beats


def unpack_classes(beats, count):
    classes = np.zeros(count, dtype=np.uint8)
    for check in range(count):
        beat = int(beats[check // CLASSES_PER_BEAT])
        classes[check] = beat >> (bp.CLASS_BITS * (check % CLASSES_PER_BEAT)) & (bp.CLASSES - 1)
    return classes


def class_beat_count(checks):
    return -(-checks // CLASSES_PER_BEAT)


@dataclass
class LanePrediction:
    lane: int
    number: int
    plan: object = None
    stop: int = STOP_NO_CODE
    bp_result: object = None
    seed: list = field(default_factory=list)
    flip_cap: int = FLIP_CAP_RESET
    parity_start: np.ndarray = None
    logicals: np.ndarray = None

    @property
    def flips(self):
        return 0 if self.plan is None else self.plan.flips

    @property
    def bp_iterations(self):
        return 0 if self.bp_result is None else self.bp_result.iterations_run

    def _check_k(self, k):
        if k is None:
            return self.flips
        if not 0 <= k <= self.flips:
            raise ValueError(f"lane {self.lane} round {self.number}: {k} flips asked, {self.flips} planned")
        return k

    def _check_seeded(self, seeded):
        if seeded is None:
            return len(self.seed)
        if not 0 <= seeded <= len(self.seed):
            raise ValueError(f"lane {self.lane} round {self.number}: {seeded} seeded qubits asked, "
                             f"{len(self.seed)} predicted")
        return seeded

    def qubits(self, k=None, seeded=None):
        k = self._check_k(k)
        seeded = self._check_seeded(seeded)
        flipped = [q for commit in self.plan.commits[:k] for q in commit.qubits] if k else []
        return list(self.seed[:seeded]) + flipped

    def correction_beats(self, k=None, seeded=None):
        k = self._check_k(k)
        beats = correction_beats(self.seed[:self._check_seeded(seeded)])
        for commit in self.plan.commits[:k] if k else []:
            beats += correction_beats(commit.qubits)
        return beats

    def parity(self, k=None, seeded=None):
        # Readout parity L d, then every frame toggle of the decode toggles
        # it by the qubit's column of the operator matrix
        if self.parity_start is None:
            raise ValueError(f"lane {self.lane} round {self.number} is not a readout")
        parity = self.parity_start.copy()
        for q in self.qubits(k, seeded):
            parity ^= self.logicals[:, q]
        return parity

    def parity_beats(self, k=None, seeded=None):
        parity = self.parity(k, seeded)
        count = -(-len(parity) // LOGICAL_WORD_BITS)
        padded = np.zeros(count * LOGICAL_WORD_BITS, dtype=np.uint8)
        padded[:len(parity)] = parity
        data = np.packbits(padded, bitorder="little").tobytes()
        return [int.from_bytes(data[start:start + 8], "little") for start in range(0, len(data), 8)]

    def status_fields(self, k=None, stop=None, seeded=None):
        k = self._check_k(k)
        return {
            "round": self.number,
            "flips": k,
            "bp_iterations": self.bp_iterations,
            "seeded": self._check_seeded(seeded),
            "stop": self.stop if stop is None else stop,
        }

    def deadline_cut_allowed(self, k, seeded=None):
        # A deadline (or readout limit) stop is only possible before a seeded qubit, or where a
        # selection would start: at SSF start or after a flip that left the
        # syndrome nonzero and the flip cap unreached. The last flip of a
        # CONVERGED plan qualifies only when it left a nonzero syndrome.
        seeded = len(self.seed) if seeded is None else seeded
        if self.plan is None or self.stop in (STOP_ZERO, STOP_BP_FAULT, STOP_NO_CODE, STOP_FRAMING):
            return False
        if seeded < len(self.seed):
            return k == 0 and seeded >= 0
        if seeded != len(self.seed) or not 0 <= k <= self.flips:
            return False
        if self.plan.weight_at(k) == 0 or (k == 0 and self.flip_cap == 0):
            return False
        if k < self.flips:
            return True
        return self.stop == STOP_CONVERGED


@dataclass
class RoundPrediction:
    number: int
    kind: str
    tuser: int
    flip_cap: int
    deadline: int
    guard: int
    lanes: list = field(default_factory=list)
    measured: list = None

    bp_parameters: dict = field(default_factory=dict)
    data: list = None
    soft: bool = False
    llr_table: list = None
    classes: list = None

    @property
    def readout(self):
        return self.kind == KIND_READOUT

    @property
    def cut_stop(self):
        return STOP_READOUT_LIMIT if self.readout else STOP_DEADLINE

    def parity_beats(self, lane, k=None, seeded=None):
        if not self.readout:
            return []
        return self.lanes[lane].parity_beats(k, seeded)

    def status_fields(self, lane, k=None, stop=None, seeded=None):
        return self.lanes[lane].status_fields(k, stop, seeded)

    def status_beat(self, lane, k=None, stop=None, cycles=0, seeded=None):
        return pack_status(dict(self.status_fields(lane, k, stop, seeded), cycles=cycles))

    def deadline_window(self):
        return self.deadline - self.guard, self.deadline

    def cut(self, lane, k, seeded=None):
        return self.lanes[lane].deadline_cut_allowed(k, seeded)


def reserve_cut_allowed(iterations_run, beats, deadline, reserve, start_max):
    # BP stopped after iterations_run iterations for the reserve: the last one
    # may start and the next one may not, for some start offset of the first
    # iteration between 0 and start_max cycles after the last syndrome beat
    period = bp.iteration_cycles(beats)
    if reserve >= deadline:
        return iterations_run == 0
    limit = deadline - reserve
    started = iterations_run == 0 or iterations_run * period <= limit
    return started and start_max + (iterations_run + 1) * period > limit


class BlockModel:
    def __init__(self, max_qubits=2048, max_gens=1024, guard=DEADLINE_GUARD, readout=False, max_logicals=0):
        self.max_qubits = max_qubits
        self.max_gens = max_gens
        self.guard = guard
        self.has_readout = bool(readout)
        self.max_logicals = max_logicals
        self.logicals = [None, None]
        self.code = None
        self.tables = [None, None]
        self.code_valid = False
        self.round_number = 0
        self.frame = [np.zeros(0, dtype=np.uint8), np.zeros(0, dtype=np.uint8)]
        self.bp_tables = [None, None]

    def reset(self):
        # Reset keeps tables and frame, which only a load clears
        self.code_valid = False
        self.round_number = 0

    def begin_load(self):
        self.code_valid = False
        self.code = None
        self.tables = [None, None]
        self.frame = [np.zeros(0, dtype=np.uint8), np.zeros(0, dtype=np.uint8)]
        self.bp_tables = [None, None]
        self.logicals = [None, None]

    @property
    def num_logicals(self):
        return 0 if self.logicals[0] is None else self.logicals[0].shape[0]

    def load_code(self, code, bp_tables=None, logicals=None):
        if code.n > self.max_qubits or max(code.mx, code.mz) > self.max_gens:
            raise ValueError(f"code {code.name} ({code.n} qubits, {code.mx}/{code.mz} generators) "
                             f"exceeds the build ({self.max_qubits} qubits, {self.max_gens} generators)")
        self.begin_load()
        tables = []
        for lane in (0, 1):
            gens, checks = code.lane_matrices(lane)
            tables.append(lane_tables(gens, checks, code.n))
        self.code = code
        self.tables = tables
        self._checks_packed = [np.packbits(table.checks, axis=1, bitorder="little") for table in tables]
        self.frame = [np.zeros(code.n, dtype=np.uint8), np.zeros(code.n, dtype=np.uint8)]
        if bp_tables is not None:
            for lane, lane_bp in enumerate(bp_tables):
                if lane_bp is not None and lane_bp.beats:
                    found = bp.check_tables(lane_bp, code.n, tables[lane].num_checks, max_gens=self.max_gens)
                    if found is not None:
                        raise ValueError(f"lane {lane} BP tables break a loader rule: {found}")
                    self.bp_tables[lane] = lane_bp
        self.logicals = [np.zeros((0, code.n), dtype=np.uint8) for _ in (0, 1)]
        if logicals is not None:
            self.logicals = [np.asarray(matrix, dtype=np.uint8).reshape(-1, code.n) & 1 for matrix in logicals]
            if self.logicals[0].shape[0] != self.logicals[1].shape[0]:
                raise ValueError(f"lanes have {self.logicals[0].shape[0]} and {self.logicals[1].shape[0]} operators")
            if self.has_readout and self.num_logicals > self.max_logicals:
                raise ValueError(f"{self.num_logicals} operators exceed the build's {self.max_logicals}")
        self.code_valid = True

    def clear_frame(self):
        for lane in (0, 1):
            self.frame[lane][:] = 0

    def lane_checks(self, lane):
        return self.tables[lane].checks

    def frame_syndrome(self, lane):
        return self.lane_syndrome(lane, self.frame[lane])

    def lane_syndrome(self, lane, vector):
        frame = np.packbits(np.asarray(vector, dtype=np.uint8), bitorder="little")
        counts = np.bitwise_count(self._checks_packed[lane] & frame).sum(axis=1, dtype=np.int64)
        return (counts & 1).astype(np.uint8)

    # Syndrome frames
    def _part_beats(self, bits):
        return -(-bits // BEAT_BITS)

    def expected_beats(self, tuser=0, soft=False):
        # A readout has no soft section whatever SOFT is
        if self.code is None:
            return None
        if tuser:
            return 2 * self._part_beats(self.code.n)
        hard = self._part_beats(self.code.mz) + self._part_beats(self.code.mx)
        return hard + self.soft_section_beats() if soft else hard

    def soft_section_beats(self):
        return class_beat_count(self.code.mz) + class_beat_count(self.code.mx)

    @staticmethod
    def pack_bits(bits):
        bits = np.asarray(bits, dtype=np.uint8) & 1
        padded = np.zeros(-(-len(bits) // BEAT_BITS) * BEAT_BITS, dtype=np.uint8)
        padded[:len(bits)] = bits
        data = np.packbits(padded, bitorder="little").tobytes()
        return [int.from_bytes(data[start:start + 8], "little") for start in range(0, len(data), 8)]

    @staticmethod
    def unpack_bits(beats, count):
        data = b"".join(int(beat).to_bytes(8, "little") for beat in beats)
        return np.unpackbits(np.frombuffer(data, dtype=np.uint8), bitorder="little")[:count].copy()

    def syndrome_beats(self, syn_x, syn_z):
        if len(syn_x) != self.code.mz or len(syn_z) != self.code.mx:
            raise ValueError(f"syndromes of {len(syn_x)} and {len(syn_z)} bits, "
                             f"expected {self.code.mz} and {self.code.mx}")
        return self.pack_bits(syn_x) + self.pack_bits(syn_z)

    def class_beats(self, classes_x, classes_z):
        # The soft section: the X lane's classes, then the Z lane's
        if len(classes_x) != self.code.mz or len(classes_z) != self.code.mx:
            raise ValueError(f"classes of {len(classes_x)} and {len(classes_z)} checks, "
                             f"expected {self.code.mz} and {self.code.mx}")
        return pack_classes(classes_x) + pack_classes(classes_z)

    def soft_syndrome_beats(self, syn_x, syn_z, classes_x, classes_z):
        return self.syndrome_beats(syn_x, syn_z) + self.class_beats(classes_x, classes_z)

    def unpack_soft(self, beats):
        # Classes of both lanes from a whole soft syndrome frame
        hard = self.expected_beats(0)
        split = hard + class_beat_count(self.code.mz)
        return unpack_classes(beats[hard:split], self.code.mz), unpack_classes(beats[split:], self.code.mx)

    def readout_beats(self, data_x, data_z):
        if len(data_x) != self.code.n or len(data_z) != self.code.n:
            raise ValueError(f"readouts of {len(data_x)} and {len(data_z)} bits, expected {self.code.n}")
        return self.pack_bits(data_x) + self.pack_bits(data_z)

    def unpack_readout(self, beats):
        split = self._part_beats(self.code.n)
        return self.unpack_bits(beats[:split], self.code.n), self.unpack_bits(beats[split:], self.code.n)

    def frame_kind(self, beats, tuser=0, soft=False):
        if not self.code_valid:
            return KIND_NO_CODE
        if tuser:
            return KIND_READOUT if self.has_readout and len(beats) == self.expected_beats(1) else KIND_FRAMING
        return KIND_DECODE if len(beats) == self.expected_beats(0, soft) else KIND_FRAMING

    def unpack_syndrome(self, beats):
        split = self._part_beats(self.code.mz)
        return self.unpack_bits(beats[:split], self.code.mz), self.unpack_bits(beats[split:], self.code.mx)

    # Rounds
    def predict(self, beats, tuser=0, params=None, bp_caps=None):
        params = params or {}
        flip_cap = params.get("flip_cap", FLIP_CAP_RESET) & FLIP_CAP_MASK
        deadline = params.get("deadline", DEADLINE_RESET) & DEADLINE_MASK
        bp_parameters = {
            "iterations": min(params.get("bp_iterations", BP_ITERATIONS_RESET), bp.MAX_ITERATIONS),
            "scale": params.get("bp_scale", BP_SCALE_RESET) & 0xF,
            "prior": params.get("bp_prior", BP_PRIOR_RESET) & 0x7F,
            # At least the guard is kept in reserve (SPEC-BP-5)
            "reserve": max(params.get("bp_reserve", BP_RESERVE_RESET) & DEADLINE_MASK, self.guard),
        }
        beats = [int(beat) for beat in beats]
        soft = round_soft(params, tuser)
        llr_table = llr_table_of(params)
        kind = self.frame_kind(beats, tuser, soft)
        if kind == KIND_READOUT:
            # A readout runs under its own limit, BP's reserve rule included
            deadline = params.get("readout_limit", READOUT_LIMIT_RESET) & DEADLINE_MASK
        prediction = RoundPrediction(number=self.round_number, kind=kind, tuser=tuser,
                                     flip_cap=flip_cap, deadline=deadline, guard=self.guard,
                                     bp_parameters=bp_parameters, soft=soft, llr_table=llr_table)

        if kind == KIND_READOUT:
            prediction.data = list(self.unpack_readout(beats))
            for lane in (0, 1):
                cap = None if bp_caps is None else bp_caps[lane]
                prediction.lanes.append(self.predict_readout_lane(lane, prediction.data[lane], flip_cap,
                                                                  bp_parameters, cap))
            return prediction

        if kind != KIND_DECODE:
            stop = STOP_NO_CODE if kind == KIND_NO_CODE else STOP_FRAMING
            prediction.lanes = [LanePrediction(lane, self.round_number, None, stop) for lane in (0, 1)]
            return prediction

        prediction.measured = list(self.unpack_syndrome(beats[:self.expected_beats(0)]))
        classes = [None, None]
        if soft:
            prediction.classes = list(self.unpack_soft(beats))
            classes = prediction.classes
        for lane in (0, 1):
            live = prediction.measured[lane] ^ self.frame_syndrome(lane)
            cap = None if bp_caps is None else bp_caps[lane]
            prediction.lanes.append(self.predict_lane(lane, live, flip_cap, bp_parameters, cap, classes[lane],
                                                      llr_table))
        return prediction

    def bp_on(self, lane, bp_parameters):
        tables = self.bp_tables[lane]
        return tables is not None and tables.beats > 0 and bp_parameters["iterations"] > 0

    def predict_lane(self, lane, live, flip_cap, bp_parameters, bp_cap=None, classes=None, llr_table=None):
        # Classes make the lane's BP soft, under llr_table or the reset table
        tables = self.tables[lane]
        if not live.any() or not self.bp_on(lane, bp_parameters):
            plan = ssf_plan(tables, live, flip_cap)
            return LanePrediction(lane, self.round_number, plan, plan.stop, flip_cap=flip_cap)

        # Run BP and seed its hard decision in slot order
        result = bp.bp_run(self.bp_tables[lane], live, bp_parameters["iterations"], bp_parameters["scale"],
                           bp_parameters["prior"], max_iterations=bp_cap, classes=classes, llr_table=llr_table)
        if result.fault:
            plan = ssf_plan(tables, np.zeros_like(live), 0)
            return LanePrediction(lane, self.round_number, plan, STOP_BP_FAULT, result, [], flip_cap)
        seeded = live.copy()
        for q in result.seed:
            seeded[tables.qubit_checks[q]] ^= 1

        # Run SSF from the syndrome after the seed
        plan = ssf_plan(tables, seeded, flip_cap)
        stop = STOP_CONVERGED if plan.stop == STOP_ZERO else plan.stop
        return LanePrediction(lane, self.round_number, plan, stop, result, list(result.seed), flip_cap)

    def predict_readout_lane(self, lane, data, flip_cap, bp_parameters, bp_cap=None):
        # Decode the residual syndrome of d = data XOR frame like a round
        d = (np.asarray(data, dtype=np.uint8) & 1) ^ self.frame[lane]
        residual = self.lane_syndrome(lane, d)
        logicals = self.logicals[lane]
        prediction = self.predict_lane(lane, residual, flip_cap, bp_parameters, bp_cap)
        prediction.logicals = logicals
        prediction.parity_start = ((logicals.astype(np.int64) @ d.astype(np.int64)) & 1).astype(np.uint8)
        return prediction

    def apply(self, prediction, flips=None, seeded=None):
        if prediction.number != self.round_number:
            raise ValueError(f"prediction for round {prediction.number} applied at round {self.round_number}")
        if flips is None:
            flips = (prediction.lanes[0].flips, prediction.lanes[1].flips)
        if seeded is None:
            seeded = (None, None)
        if prediction.kind in (KIND_DECODE, KIND_READOUT):
            for lane, k in enumerate(flips):
                for q in prediction.lanes[lane].qubits(k, seeded[lane]):
                    self.frame[lane][q] ^= 1
            if prediction.kind == KIND_READOUT:
                self.clear_frame()
        elif any(flips) or any(seeded):
            raise ValueError(f"round {prediction.number} is {prediction.kind} and has no flips, got {flips}")
        self.round_number = (self.round_number + 1) % ROUND_MODULUS

    def run_round(self, beats, tuser=0, params=None):
        prediction = self.predict(beats, tuser, params)
        self.apply(prediction)
        return prediction
