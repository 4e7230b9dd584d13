# Block-level round model

from dataclasses import dataclass, field

import numpy as np

from .ssf import STOP_CONVERGED, STOP_FLIP_CAP, STOP_FRAMING, STOP_NO_CODE, ssf_plan
from .tables import lane_tables

KIND_DECODE = "decode"
KIND_FRAMING = "framing"
KIND_NO_CODE = "no_code"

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
ROUND_MODULUS = 1 << 16
DEADLINE_GUARD = 24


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


@dataclass
class LanePrediction:
    lane: int
    number: int
    plan: object = None
    stop: int = STOP_NO_CODE

    @property
    def flips(self):
        return 0 if self.plan is None else self.plan.flips

    def _check_k(self, k):
        if k is None:
            return self.flips
        if not 0 <= k <= self.flips:
            raise ValueError(f"lane {self.lane} round {self.number}: {k} flips asked, {self.flips} planned")
        return k

    def qubits(self, k=None):
        k = self._check_k(k)
        return [q for commit in self.plan.commits[:k] for q in commit.qubits] if k else []

    def correction_beats(self, k=None):
        k = self._check_k(k)
        beats = []
        for commit in self.plan.commits[:k] if k else []:
            beats += correction_beats(commit.qubits)
        return beats

    def status_fields(self, k=None, stop=None):
        k = self._check_k(k)
        return {
            "round": self.number,
            "flips": k,
            "bp_iterations": 0,
            "seeded": 0,
            "stop": self.stop if stop is None else stop,
        }

    def deadline_cut_allowed(self, k):
        # A deadline stop is only possible where a selection would start: at
        # round start or after a flip that left the syndrome nonzero and the
        # flip cap unreached. The last flip of a CONVERGED plan qualifies only
        # when it left a nonzero syndrome.
        if self.plan is None or self.stop not in (STOP_CONVERGED, STOP_FLIP_CAP):
            return False
        if not 0 <= k <= self.flips:
            return False
        if k < self.flips:
            return True
        return self.stop == STOP_CONVERGED and self.plan.weight_at(k) > 0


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

    def status_fields(self, lane, k=None, stop=None):
        return self.lanes[lane].status_fields(k, stop)

    def status_beat(self, lane, k=None, stop=None, cycles=0):
        return pack_status(dict(self.status_fields(lane, k, stop), cycles=cycles))

    def deadline_window(self):
        return self.deadline - self.guard, self.deadline

    def cut(self, lane, k):
        return self.lanes[lane].deadline_cut_allowed(k)


class BlockModel:
    def __init__(self, max_qubits=2048, max_gens=1024, guard=DEADLINE_GUARD):
        self.max_qubits = max_qubits
        self.max_gens = max_gens
        self.guard = guard
        self.code = None
        self.tables = [None, None]
        self.code_valid = False
        self.round_number = 0
        self.frame = [np.zeros(0, dtype=np.uint8), np.zeros(0, dtype=np.uint8)]

    def reset(self):
        # Reset keeps tables and frame, which only a load clears
        self.code_valid = False
        self.round_number = 0

    def begin_load(self):
        self.code_valid = False
        self.code = None
        self.tables = [None, None]
        self.frame = [np.zeros(0, dtype=np.uint8), np.zeros(0, dtype=np.uint8)]

    def load_code(self, code):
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
        self.code_valid = True

    def clear_frame(self):
        for lane in (0, 1):
            self.frame[lane][:] = 0

    def lane_checks(self, lane):
        return self.tables[lane].checks

    def frame_syndrome(self, lane):
        frame = np.packbits(self.frame[lane], bitorder="little")
        counts = np.bitwise_count(self._checks_packed[lane] & frame).sum(axis=1, dtype=np.int64)
        return (counts & 1).astype(np.uint8)

    # Syndrome frames
    def _part_beats(self, bits):
        return -(-bits // BEAT_BITS)

    def expected_beats(self, tuser=0):
        if self.code is None:
            return None
        if tuser:
            return 2 * self._part_beats(self.code.n)
        return self._part_beats(self.code.mz) + self._part_beats(self.code.mx)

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

    def unpack_syndrome(self, beats):
        split = self._part_beats(self.code.mz)
        return self.unpack_bits(beats[:split], self.code.mz), self.unpack_bits(beats[split:], self.code.mx)

    # Rounds
    def predict(self, beats, tuser=0, params=None):
        params = params or {}
        flip_cap = params.get("flip_cap", FLIP_CAP_RESET) & FLIP_CAP_MASK
        deadline = params.get("deadline", DEADLINE_RESET) & DEADLINE_MASK
        beats = [int(beat) for beat in beats]
        if not self.code_valid:
            kind = KIND_NO_CODE
        elif tuser or len(beats) != self.expected_beats(0):
            kind = KIND_FRAMING
        else:
            kind = KIND_DECODE
        prediction = RoundPrediction(number=self.round_number, kind=kind, tuser=tuser,
                                     flip_cap=flip_cap, deadline=deadline, guard=self.guard)

        if kind != KIND_DECODE:
            stop = STOP_NO_CODE if kind == KIND_NO_CODE else STOP_FRAMING
            prediction.lanes = [LanePrediction(lane, self.round_number, None, stop) for lane in (0, 1)]
            return prediction

        prediction.measured = list(self.unpack_syndrome(beats))
        for lane in (0, 1):
            live = prediction.measured[lane] ^ self.frame_syndrome(lane)
            plan = ssf_plan(self.tables[lane], live, flip_cap)
            prediction.lanes.append(LanePrediction(lane, self.round_number, plan, plan.stop))
        return prediction

    def apply(self, prediction, flips=None):
        if prediction.number != self.round_number:
            raise ValueError(f"prediction for round {prediction.number} applied at round {self.round_number}")
        if flips is None:
            flips = (prediction.lanes[0].flips, prediction.lanes[1].flips)
        if prediction.kind == KIND_DECODE:
            for lane, k in enumerate(flips):
                for q in prediction.lanes[lane].qubits(k):
                    self.frame[lane][q] ^= 1
        elif any(flips):
            raise ValueError(f"round {prediction.number} is {prediction.kind} and has no flips, got {flips}")
        self.round_number = (self.round_number + 1) % ROUND_MODULUS

    def run_round(self, beats, tuser=0, params=None):
        prediction = self.predict(beats, tuser, params)
        self.apply(prediction)
        return prediction
