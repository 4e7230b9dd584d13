# Table port reference model

from dataclasses import dataclass, field

# Table numbers in the address map
GEN = 0
CHECK = 1
QUBIT = 2
EXTENDED = 3
RESERVED = EXTENDED

# Extended table sub-tables
PLACEMENT_SUB = 0
SCHEDULE_SUB = 1
LOGICAL_SUB = 2
RESERVED_SUB = 3
SCHEDULE_ENTRIES = 8192

# Entry strides and last words per table
STRIDE_LOG2 = {GEN: 7, CHECK: 6, QUBIT: 5}
WORDS_LOG2 = {GEN: 4, CHECK: 3, QUBIT: 2}
LAST_WORD = {GEN: 10, CHECK: 4, QUBIT: 2}

# Violation kinds
WEIGHT = 1
ADJ_COUNT = 2
QUBIT_INDEX = 3
CHECK_INDEX = 4
MASK = 5
QUBIT_DEGREE = 6
GENS_COUNT = 7
GEN_INDEX = 8
CHECKS_COUNT = 9
ENTRY_RANGE = 10
WORD_ORDER = 11
ADJ_ORDER = 12
PLACEMENT = 13
SCHEDULE = 14
LOGICAL = 15

# Schedule detail of a port row past the posterior rows
ROW_DETAIL = 9

# Stored bits of extended table words
PLACE_KEEP = 0x87FF
SCHED_KEEP = 0x33FF_9FF9_FF9F_F9FF
LOGICAL_KEEP = (1 << 64) - 1

# Logical mask entries: qubit * 4 + word, 64 operators per word
MASK_WORDS_PER_QUBIT = 4
OPERATORS_PER_WORD = 64

KIND_NAMES = {
    WEIGHT: "WEIGHT",
    ADJ_COUNT: "ADJ_COUNT",
    QUBIT_INDEX: "QUBIT_INDEX",
    CHECK_INDEX: "CHECK_INDEX",
    MASK: "MASK",
    QUBIT_DEGREE: "QUBIT_DEGREE",
    GENS_COUNT: "GENS_COUNT",
    GEN_INDEX: "GEN_INDEX",
    CHECKS_COUNT: "CHECKS_COUNT",
    ENTRY_RANGE: "ENTRY_RANGE",
    WORD_ORDER: "WORD_ORDER",
    ADJ_ORDER: "ADJ_ORDER",
    PLACEMENT: "PLACEMENT",
    SCHEDULE: "SCHEDULE",
    LOGICAL: "LOGICAL",
}

# AXI codes
OKAY = 0
SLVERR = 2
BURST_FIXED = 0
BURST_INCR = 1
BURST_WRAP = 2

# Stored layouts of the lane tables
WEIGHT_W = 4
ADJ_COUNT_W = 5
ADJ_SLOT_LSB = WEIGHT_W + ADJ_COUNT_W
ADJ_SLOT_W = 18
ADJ_W = ADJ_SLOT_LSB + 16 * ADJ_SLOT_W
G2Q_W = WEIGHT_W + 8 * 11
C2G_W = 5 + 16 * 10
Q2C_W = 4 + 8 * 10


def address(lane, table, index, word=0):
    """Byte address of one table word."""
    return (lane << 20) | (table << 18) | (index << STRIDE_LOG2[table]) | (word << 3)


def ext_address(lane, sub, index):
    """Byte address of one extended table word."""
    return (lane << 20) | (EXTENDED << 18) | (sub << 16) | (index << 3)


def mask_entry(qubit, word):
    """Entry of one logical mask word."""
    return qubit * MASK_WORDS_PER_QUBIT + word


def bits(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


@dataclass
class GenEntry:
    weight: int
    count: int
    qubits: list
    checks: list
    masks: list

    def words(self, junk=0):
        """Encode as words 0 to 10, with junk in the unnamed bits."""
        out = [
            (self.weight & 0xF) | ((self.count & 0x1F) << 8) | (junk & ~0x1F0F),
        ]
        qubit_junk = 0
        for slot in range(4):
            qubit_junk |= 0x1F << (16 * slot + 11)
        for half in range(2):
            word = junk & qubit_junk
            for slot in range(4):
                word |= (self.qubits[4 * half + slot] & 0x7FF) << (16 * slot)
            out.append(word)
        adj_junk = 0
        for slot in range(2):
            adj_junk |= (0x3F << (32 * slot + 10)) | (0xFF << (32 * slot + 24))
        for pair in range(8):
            word = junk & adj_junk
            for slot in range(2):
                k = 2 * pair + slot
                word |= (self.checks[k] & 0x3FF) << (32 * slot)
                word |= (self.masks[k] & 0xFF) << (32 * slot + 16)
            out.append(word)
        return out


@dataclass
class ListEntry:
    """Check-to-generator or qubit-to-check entry."""

    table: int
    count: int
    items: list

    def words(self, junk=0):
        count_mask = 0x1F if self.table == CHECK else 0xF
        out = [(self.count & count_mask) | (junk & ~count_mask)]
        item_junk = 0
        for slot in range(4):
            item_junk |= 0x3F << (16 * slot + 10)
        for word_index in range(LAST_WORD[self.table]):
            word = junk & item_junk
            for slot in range(4):
                word |= (self.items[4 * word_index + slot] & 0x3FF) << (16 * slot)
            out.append(word)
        return out


def decode_gen(words):
    weight = bits(words[0], 0, 4)
    count = bits(words[0], 8, 5)
    qubits = [bits(words[1 + i // 4], 16 * (i % 4), 11) for i in range(8)]
    checks = [bits(words[3 + k // 2], 32 * (k % 2), 10) for k in range(16)]
    masks = [bits(words[3 + k // 2], 32 * (k % 2) + 16, 8) for k in range(16)]
    return GenEntry(weight, count, qubits, checks, masks)


def decode_list(table, words):
    count = bits(words[0], 0, 5 if table == CHECK else 4)
    slots = 16 if table == CHECK else 8
    items = [bits(words[1 + s // 4], 16 * (s % 4), 10) for s in range(slots)]
    return ListEntry(table, count, items)


@dataclass
class Geometry:
    num_qubits: int
    x_gens: int
    z_gens: int
    num_logicals: int = 0

    def gens(self, lane):
        return self.z_gens if lane else self.x_gens

    def checks(self, lane):
        return self.x_gens if lane else self.z_gens

    def entries(self, lane, table):
        return {GEN: self.gens(lane), CHECK: self.checks(lane), QUBIT: self.num_qubits}[table]


def entry_kinds(geometry, lane, table, index, words):
    """Every rule an assembled entry breaks, as a set of kinds."""
    kinds = set()
    gens = geometry.gens(lane)
    checks = geometry.checks(lane)
    if table == GEN:
        entry = decode_gen(words)
        if entry.weight == 0 or entry.weight > 8:
            kinds.add(WEIGHT)
        if entry.count > 16:
            kinds.add(ADJ_COUNT)
        live_qubits = min(entry.weight, 8)
        live_adj = min(entry.count, 16)
        if any(entry.qubits[i] >= geometry.num_qubits for i in range(live_qubits)):
            kinds.add(QUBIT_INDEX)
        if any(entry.checks[k] >= checks for k in range(live_adj)):
            kinds.add(CHECK_INDEX)
        for k in range(live_adj):
            mask = entry.masks[k]
            if mask == 0 or (mask >> entry.weight) != 0:
                kinds.add(MASK)
        for slot in range(8):
            degree = sum((entry.masks[k] >> slot) & 1 for k in range(live_adj))
            if degree > 8:
                kinds.add(QUBIT_DEGREE)
        if index >= gens:
            kinds.add(ENTRY_RANGE)
        if any(entry.checks[k] <= entry.checks[k - 1] for k in range(1, live_adj)):
            kinds.add(ADJ_ORDER)
    elif table == CHECK:
        entry = decode_list(CHECK, words)
        if entry.count > 16:
            kinds.add(GENS_COUNT)
        if any(entry.items[s] >= gens for s in range(min(entry.count, 16))):
            kinds.add(GEN_INDEX)
        if index >= checks:
            kinds.add(ENTRY_RANGE)
    else:
        entry = decode_list(QUBIT, words)
        if entry.count > 8:
            kinds.add(CHECKS_COUNT)
        if any(entry.items[s] >= checks for s in range(min(entry.count, 8))):
            kinds.add(CHECK_INDEX)
        if index >= geometry.num_qubits:
            kinds.add(ENTRY_RANGE)
    return kinds


def ext_kinds(geometry, lane, sub, word, rows, index=0):
    """Every arrival rule an extended word breaks, as a set of (kind, detail)."""
    kinds = set()
    if sub == LOGICAL_SUB:
        qubit, word_index = divmod(index, MASK_WORDS_PER_QUBIT)
        if qubit >= geometry.num_qubits:
            kinds.add((ENTRY_RANGE, 0))
        first = OPERATORS_PER_WORD * word_index
        if any(word >> bit & 1 and first + bit >= geometry.num_logicals for bit in range(64)):
            kinds.add((LOGICAL, 0))
    elif sub == PLACEMENT_SUB:
        if word >> 15 & 1 and (word & 0x7FF) >= geometry.num_qubits:
            kinds.add((QUBIT_INDEX, 0))
    else:
        if word >> 60 & 1 and bits(word, 48, 10) >= geometry.checks(lane):
            kinds.add((CHECK_INDEX, 0))
        for port in range(4):
            if word >> (12 * port + 11) & 1 and bits(word, 12 * port + 5, 4) >= rows:
                kinds.add((SCHEDULE, ROW_DETAIL))
    return kinds


def stored_entry(table, words):
    """Lane table contents of a good entry, with unused slots zeroed.

    Returns the write bus value and, per RAM, the row contents:
    ("g2q", "adj") for a generator, ("c2g",) or ("q2c",) otherwise.
    """
    if table == GEN:
        entry = decode_gen(words)
        adj = entry.weight | (entry.count << WEIGHT_W)
        for k in range(entry.count):
            slot = entry.checks[k] | (entry.masks[k] << 10)
            adj |= slot << (ADJ_SLOT_LSB + ADJ_SLOT_W * k)
        qubit_part = 0
        for i in range(entry.weight):
            qubit_part |= entry.qubits[i] << (11 * i)
        g2q = entry.weight | (qubit_part << WEIGHT_W)
        return adj | (qubit_part << ADJ_W), {"g2q": g2q, "adj": adj}
    entry = decode_list(table, words)
    count_w = 5 if table == CHECK else 4
    value = entry.count
    for s in range(entry.count):
        value |= entry.items[s] << (count_w + 10 * s)
    return value, {"c2g" if table == CHECK else "q2c": value}


@dataclass
class Burst:
    awid: int
    addr: int
    length: int
    size: int
    kind: int
    beat: int = 0
    error: bool = False


@dataclass
class LoaderModel:
    max_qubits: int
    max_gens: int
    has_bp: bool = False
    has_readout: bool = False
    max_logicals: int = 256
    geometry: Geometry = field(default_factory=lambda: Geometry(0, 0, 0))
    violation: tuple = None
    written: set = field(default_factory=set)
    rams: dict = field(default_factory=dict)
    writes: list = field(default_factory=list)
    ext_writes: list = field(default_factory=list)
    stage: tuple = None
    stage_words: list = field(default_factory=list)
    touched: bool = False

    def reset(self):
        self.violation = None
        self.written = set()
        self.writes = []
        self.ext_writes = []
        self.stage = None
        self.stage_words = []
        self.touched = False

    def clear(self):
        self.reset()
        self.rams = {}

    def build_max(self, table):
        return self.max_qubits if table == QUBIT else self.max_gens

    def record(self, lane, table, index, kind, detail=0, sub=0):
        if self.violation is None:
            self.violation = (lane, table, kind, index, detail, sub)

    def violation_word(self):
        if self.violation is None:
            return 0
        lane, table, kind, index, detail, sub = self.violation
        return (1 << 31) | (lane << 30) | (table << 28) | (kind << 24) | (detail << 20) | (sub << 18) | index

    def commit_check(self, results):
        """Record the lanes' BP commit check results, X lane first."""
        for lane, result in enumerate(results):
            if result is not None:
                kind, detail, entry = result
                sub = SCHEDULE_SUB if kind == SCHEDULE else PLACEMENT_SUB
                self.record(lane, EXTENDED, entry, kind, detail, sub)

    def beat(self, burst, data, strobe, load_mode):
        """Apply one accepted beat. Returns True when the beat is dropped."""
        addr = (burst.addr + 8 * burst.beat) & ((1 << 21) - 1)
        burst.beat += 1
        if load_mode:
            self.touched = True
        lane = (addr >> 20) & 1
        table = (addr >> 18) & 3
        bad_burst = burst.kind != BURST_INCR or burst.size != 3 or (burst.addr & 7) != 0
        drop = not load_mode or bad_burst or strobe != 0xFF
        if not drop and table == EXTENDED:
            sub = bits(addr, 16, 2)
            index = bits(addr, 3, 13)
            if self.ext_outside(sub, index):
                burst.error = True
                return True
            self.stage = None
            self.stage_words = []
            self.complete_ext(lane, sub, index, data)
            return False
        if not drop:
            index = bits(addr, STRIDE_LOG2[table], 18 - STRIDE_LOG2[table])
            word = bits(addr, 3, WORDS_LOG2[table])
            drop = index >= self.build_max(table) or word > LAST_WORD[table]
        if drop:
            burst.error = True
            return True

        key = (lane, table, index)
        if word == 0:
            self.stage = key
            self.stage_words = [data]
            return False
        if self.stage != key or len(self.stage_words) != word:
            self.stage = None
            self.stage_words = []
            self.record(lane, table, index, WORD_ORDER)
            return False
        self.stage_words.append(data)
        if word == LAST_WORD[table]:
            words = self.stage_words
            self.stage = None
            self.stage_words = []
            self.complete(lane, table, index, words)
        return False

    def complete(self, lane, table, index, words):
        kinds = entry_kinds(self.geometry, lane, table, index, words)
        if kinds:
            self.record(lane, table, index, min(kinds))
            return
        bus, rows = stored_entry(table, words)
        self.writes.append((lane, table, index, bus))
        self.written.add((lane, table, index))
        for ram, value in rows.items():
            self.rams[(lane, ram, index)] = value

    def ext_outside(self, sub, index):
        """Whether an extended table entry lies outside the build (SLVERR)."""
        if sub == PLACEMENT_SUB:
            return not self.has_bp or index >= self.max_qubits
        if sub == SCHEDULE_SUB:
            return not self.has_bp
        if sub == LOGICAL_SUB:
            qubit, word = divmod(index, MASK_WORDS_PER_QUBIT)
            return (not self.has_readout or word >= self.max_logicals // OPERATORS_PER_WORD
                    or qubit >= self.max_qubits)
        return True

    def complete_ext(self, lane, sub, index, word):
        kinds = ext_kinds(self.geometry, lane, sub, word, self.max_qubits // 128, index)
        if kinds:
            kind, detail = min(kinds)
            self.record(lane, EXTENDED, index, kind, detail, sub)
            return
        keep = {PLACEMENT_SUB: PLACE_KEEP, SCHEDULE_SUB: SCHED_KEEP, LOGICAL_SUB: LOGICAL_KEEP}[sub]
        self.ext_writes.append((lane, sub, index, word & keep))

    def unwritten(self):
        for lane in range(2):
            for table in (GEN, CHECK, QUBIT):
                limit = min(self.geometry.entries(lane, table), self.build_max(table))
                for index in range(limit):
                    if (lane, table, index) not in self.written:
                        return True
        return False

    def ram_row(self, lane, ram, index):
        return self.rams.get((lane, ram, index), 0)
