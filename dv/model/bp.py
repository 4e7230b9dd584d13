# Fixed-point BP pre-decoder model

from dataclasses import dataclass, field

import numpy as np

# Build constants
BANKS = 128
PROCS = 32
PORTS = 4
PORT_BANKS = 32
DELAY = 8
SPAN = 3
MAX_EDGES = 8
MAX_BEATS = 256
PROC_CHECKS_MIN = 8
FULL_GENS = 1024
ITER_OVERHEAD = 3
MAG_MAX = 31
POST_MAX = 127
MAX_ITERATIONS = 16

# Soft reliabilities: a 4-bit class per check, mapped by a 16-entry table to
# a limit on both minima of the check, in posterior units
CLASS_BITS = 4
CLASSES = 1 << CLASS_BITS
LLR_BITS = 7
LLR_MAX = (1 << LLR_BITS) - 1
LLR_RESET = LLR_MAX

# Schedule word fields
PORT_FIELD = 12
PORT_VALID_BIT = 11
PORT_ROW_LSB = 5
PORT_ROW_MASK = 0xF
PORT_OFFSET_MASK = 0x1F
CHECK_LSB = 48
CHECK_MASK = 0x3FF
FIRST_BIT = 60
LAST_BIT = 61

# Placement word fields
PLACE_QUBIT_MASK = 0x7FF
PLACE_VALID_BIT = 15

# Extended table address map
EXTENDED_TABLE = 3
SUB_SHIFT = 16
SUB_PLACEMENT = 0
SUB_SCHEDULE = 1

# Loader violation kinds and schedule details
VIOLATION_QUBIT_INDEX = 3
VIOLATION_CHECK_INDEX = 4
VIOLATION_PLACEMENT = 13
VIOLATION_SCHEDULE = 14
PLACEMENT_DUPLICATE = 0
PLACEMENT_MISSING = 1
SCHEDULE_BANK = 0
SCHEDULE_OUTSIDE = 1
SCHEDULE_FIRST_OPEN = 2
SCHEDULE_LAST_CLOSED = 3
SCHEDULE_SPAN = 4
SCHEDULE_EDGES = 5
SCHEDULE_CHECKS = 6
SCHEDULE_EMPTY = 7
SCHEDULE_OPEN_END = 8
SCHEDULE_ROW = 9


class ScheduleError(ValueError):
    pass


@dataclass
class BpTables:
    beats: int
    placement: list
    words: np.ndarray

    def __post_init__(self):
        # Keep L a Python integer, so register writes and packing take it
        self.beats = int(self.beats)

    @property
    def slots(self):
        return len(self.placement)

    @property
    def rows(self):
        return len(self.placement) // BANKS


@dataclass
class BpResult:
    iterations_run: int
    converged: bool
    fault: bool
    posteriors: np.ndarray
    seed: list


@dataclass
class BpBatchResult:
    iterations_run: np.ndarray
    converged: np.ndarray
    fault: bool
    posteriors: np.ndarray
    seeds: list = field(default_factory=list)


@dataclass
class ScheduledCheck:
    proc: int
    first: int
    last: int
    check: int
    slots: list
    read_beats: list


def empty_tables(max_qubits=2048):
    return BpTables(beats=0, placement=[None] * max_qubits,
                    words=np.zeros((PROCS, MAX_BEATS), dtype=np.uint64))


def slot_of(bank, row):
    return row * BANKS + bank


def port_field(bank, row):
    port = bank // PORT_BANKS
    value = 1 << PORT_VALID_BIT | (row & PORT_ROW_MASK) << PORT_ROW_LSB | (bank % PORT_BANKS)
    return value << (PORT_FIELD * port)


def schedule_word(reads=(), check=0, first=False, last=False):
    # reads: (bank, row) pairs, at most one per port
    word = 0
    for bank, row in reads:
        word |= port_field(bank, row)
    if first:
        word |= (check & CHECK_MASK) << CHECK_LSB | 1 << FIRST_BIT
    if last:
        word |= 1 << LAST_BIT
    return word


def placement_word(qubit):
    return 0 if qubit is None else (1 << PLACE_VALID_BIT | qubit & PLACE_QUBIT_MASK)


def decode_placement_word(word):
    return int(word) & PLACE_QUBIT_MASK if int(word) >> PLACE_VALID_BIT & 1 else None


def decode_words(words, beats):
    # Split beats 0..beats-1 of every processor into fields
    words = np.asarray(words, dtype=np.uint64)[:, :beats]
    fields = {}
    shifts = np.arange(PORTS, dtype=np.uint64) * np.uint64(PORT_FIELD)
    ports = words[:, :, None] >> shifts[None, None, :]
    fields["valid"] = (ports >> np.uint64(PORT_VALID_BIT) & np.uint64(1)).astype(bool)
    fields["row"] = (ports >> np.uint64(PORT_ROW_LSB) & np.uint64(PORT_ROW_MASK)).astype(np.int64)
    offset = (ports & np.uint64(PORT_OFFSET_MASK)).astype(np.int64)
    fields["bank"] = offset + PORT_BANKS * np.arange(PORTS)[None, None, :]
    fields["check"] = (words >> np.uint64(CHECK_LSB) & np.uint64(CHECK_MASK)).astype(np.int64)
    fields["first"] = (words >> np.uint64(FIRST_BIT) & np.uint64(1)).astype(bool)
    fields["last"] = (words >> np.uint64(LAST_BIT) & np.uint64(1)).astype(bool)
    return fields


# Loader rules

def proc_checks(max_gens=FULL_GENS):
    # Checks one processor may start: twice the even share of the build's
    # generators, at least PROC_CHECKS_MIN, rounded up to a power of two
    share = max(PROC_CHECKS_MIN, -(-2 * max_gens // PROCS))
    return 1 << (share - 1).bit_length()


def arrival_violations(bp, n, num_checks):
    # Entries the loader refuses as they arrive, in table order
    found = []
    for slot, qubit in enumerate(bp.placement):
        if qubit is not None and qubit >= n:
            found.append((VIOLATION_QUBIT_INDEX, 0, slot, SUB_PLACEMENT))
    fields = decode_words(bp.words, MAX_BEATS)
    for proc in range(PROCS):
        for beat in range(MAX_BEATS):
            if fields["first"][proc, beat] and fields["check"][proc, beat] >= num_checks:
                found.append((VIOLATION_CHECK_INDEX, 0, proc * MAX_BEATS + beat, SUB_SCHEDULE))
            elif (fields["valid"][proc, beat] & (fields["row"][proc, beat] >= bp.rows)).any():
                found.append((VIOLATION_SCHEDULE, SCHEDULE_ROW, proc * MAX_BEATS + beat, SUB_SCHEDULE))
    return found


def check_tables(bp, n, num_checks, arrival=True, max_gens=FULL_GENS):
    # Returns (kind, detail, entry) of the first violation, or None. Arrival
    # violations come first, as a host writing the tables in order meets them.
    # max_gens is the build's MAX_GENS, which sets the checks per processor.
    if bp.beats == 0:
        return None
    limit = proc_checks(max_gens)
    if arrival:
        found = arrival_violations(bp, n, num_checks)
        if found:
            return found[0][:3]
    placement = list(bp.placement)
    for slot, qubit in enumerate(placement):
        if qubit is not None and qubit >= n:
            placement[slot] = None

    # Walk the placement
    seen = set()
    for slot, qubit in enumerate(placement):
        if qubit is None:
            continue
        if qubit in seen:
            return VIOLATION_PLACEMENT, PLACEMENT_DUPLICATE, slot
        seen.add(qubit)
    for qubit in range(n):
        if qubit not in seen:
            return VIOLATION_PLACEMENT, PLACEMENT_MISSING, qubit

    # Walk the schedule beat by beat
    beats = bp.beats
    fields = decode_words(bp.words, beats)
    bad_row = fields["valid"] & (fields["row"] >= bp.rows)
    bad_check = fields["first"] & (fields["check"] >= num_checks)
    open_check = [False] * PROCS
    first_beat = [0] * PROCS
    edges = [0] * PROCS
    checks = [0] * PROCS
    for beat in range(beats):
        banks_seen = {}
        conflict = [False] * PROCS
        for proc in range(PROCS):
            if bad_check[proc, beat] or bad_row[proc, beat].any():
                continue
            for port in range(PORTS):
                if fields["valid"][proc, beat, port]:
                    bank = int(fields["bank"][proc, beat, port])
                    if bank in banks_seen:
                        conflict[proc] = True
                    banks_seen[bank] = proc
        for proc in range(PROCS):
            if bad_check[proc, beat] or bad_row[proc, beat].any():
                continue
            details = []
            reads = int(fields["valid"][proc, beat].sum())
            first = bool(fields["first"][proc, beat])
            last = bool(fields["last"][proc, beat])
            if conflict[proc]:
                details.append(SCHEDULE_BANK)
            if first:
                if open_check[proc]:
                    details.append(SCHEDULE_FIRST_OPEN)
                if checks[proc] + 1 > limit:
                    details.append(SCHEDULE_CHECKS)
                opened, count, start = True, reads, beat
            elif open_check[proc]:
                opened, count, start = True, edges[proc] + reads, first_beat[proc]
            else:
                opened, count, start = False, 0, beat
                if reads:
                    details.append(SCHEDULE_OUTSIDE)
                if last:
                    details.append(SCHEDULE_LAST_CLOSED)
            if opened:
                if reads and beat > start + SPAN:
                    details.append(SCHEDULE_SPAN)
                if count > MAX_EDGES:
                    details.append(SCHEDULE_EDGES)
                if last and count == 0:
                    details.append(SCHEDULE_EMPTY)
                if not last and beat == beats - 1:
                    details.append(SCHEDULE_OPEN_END)
            if details:
                return VIOLATION_SCHEDULE, min(details), proc * MAX_BEATS + beat
            if first:
                checks[proc] += 1
            open_check[proc] = opened and not last
            first_beat[proc] = start
            edges[proc] = count
    return None


# Schedule execution

def scheduled_checks(bp):
    # Checks in processing order, first beat then processor
    beats = bp.beats
    fields = decode_words(bp.words, beats)
    found = []
    for proc in range(PROCS):
        current = None
        for beat in range(beats):
            if fields["first"][proc, beat]:
                if current is not None:
                    raise ScheduleError(f"processor {proc} beat {beat}: first while a check is open")
                current = ScheduledCheck(proc, beat, beat, int(fields["check"][proc, beat]), [], [])
            reads = np.flatnonzero(fields["valid"][proc, beat])
            if reads.size and current is None:
                raise ScheduleError(f"processor {proc} beat {beat}: read outside a check")
            for port in reads:
                current.slots.append(slot_of(int(fields["bank"][proc, beat, port]),
                                             int(fields["row"][proc, beat, port])))
                current.read_beats.append(beat)
            if fields["last"][proc, beat]:
                if current is None:
                    raise ScheduleError(f"processor {proc} beat {beat}: last with no open check")
                if not current.slots or len(current.slots) > MAX_EDGES:
                    raise ScheduleError(f"processor {proc} beat {beat}: check with "
                                        f"{len(current.slots)} edges")
                if max(current.read_beats) > current.first + SPAN:
                    raise ScheduleError(f"processor {proc} beat {beat}: read past the check's span")
                current.last = beat
                found.append(current)
                current = None
        if current is not None:
            raise ScheduleError(f"processor {proc}: check open after beat {beats - 1}")
    found.sort(key=lambda item: (item.first, item.proc))
    return found


def pending_fault(bp):
    # Returns (beat, processor, slot) of the first read of a pending slot, or None
    fields = decode_words(bp.words, bp.beats)
    last_read = np.full(bp.slots, -(DELAY + 1), dtype=np.int64)
    for beat in range(bp.beats):
        reads = []
        for proc in range(PROCS):
            for port in np.flatnonzero(fields["valid"][proc, beat]):
                slot = slot_of(int(fields["bank"][proc, beat, port]), int(fields["row"][proc, beat, port]))
                if slot >= bp.slots:
                    raise ScheduleError(f"processor {proc} beat {beat}: row outside the posterior store")
                reads.append((proc, slot))
        for proc, slot in reads:
            if beat - last_read[slot] <= DELAY:
                return beat, proc, slot
        banks = [slot % BANKS for _, slot in reads]
        if len(set(banks)) != len(banks):
            raise ScheduleError(f"beat {beat}: two ports name one bank")
        for _, slot in reads:
            last_read[slot] = beat
    return None


class _Program:
    # Checks grouped by first beat. Checks of one group share no slot in a
    # schedule without faults, so each group is processed at once.
    def __init__(self, bp):
        self.checks = scheduled_checks(bp)
        self.fault = pending_fault(bp)
        self.slots = bp.slots
        self.placement = list(bp.placement)
        self.groups = []
        start = 0
        while start < len(self.checks):
            end = start
            while end < len(self.checks) and self.checks[end].first == self.checks[start].first:
                end += 1
            members = range(start, end)
            count = end - start
            slot_table = np.zeros((count, MAX_EDGES), dtype=np.int64)
            mask = np.zeros((count, MAX_EDGES), dtype=bool)
            for row, index in enumerate(members):
                edges = self.checks[index].slots
                slot_table[row, :len(edges)] = edges
                mask[row, :len(edges)] = True
            check_index = np.array([self.checks[index].check for index in members], dtype=np.int64)
            self.groups.append((np.arange(start, end), check_index, slot_table, mask))
            start = end
        self.slot_qubit = np.array([-1 if q is None else q for q in self.placement], dtype=np.int64)


def _program(bp):
    key = (bp.beats, bp.words.tobytes(), tuple(bp.placement))
    cached = getattr(bp, "_program", None)
    if cached is None or cached[0] != key:
        cached = (key, _Program(bp))
        bp._program = cached
    return cached[1]


def _sat(values):
    return np.clip(values, -POST_MAX, POST_MAX)


def reset_table():
    return [LLR_RESET] * CLASSES


def check_limits(classes, llr_table):
    # Map each check's class through the table: (batch, checks) classes and
    # one table, or one table per row as (batch, 16)
    classes = np.asarray(classes, dtype=np.int64)
    table = np.asarray(llr_table, dtype=np.int64)
    if table.shape[-1] != CLASSES:
        raise ValueError(f"LLR table of shape {table.shape}, expected {CLASSES} entries")
    if classes.size and (classes.min() < 0 or classes.max() >= CLASSES):
        raise ValueError(f"classes outside 0..{CLASSES - 1}")
    if table.size and (table.min() < 0 or table.max() > LLR_MAX):
        raise ValueError(f"LLR table entries outside 0..{LLR_MAX}")
    if table.ndim == 1:
        return table[classes].astype(np.int16)
    return np.take_along_axis(table, classes, axis=1).astype(np.int16)


def bp_run_batch(tables, live, iterations, scale, prior, max_iterations=None, classes=None, llr_table=None):
    # With classes (a class per check of every row) the round is soft, and
    # both minima of each check are limited to its table entry before the
    # scaling. Without them BP runs hard, with no limit.
    live = np.asarray(live, dtype=np.uint8) & 1
    if live.ndim != 2:
        raise ValueError(f"live syndromes have shape {live.shape}, expected (batch, checks)")
    batch = live.shape[0]
    limits = None
    if classes is not None:
        classes = np.asarray(classes)
        if classes.shape != live.shape:
            raise ValueError(f"classes have shape {classes.shape}, syndromes {live.shape}")
        limits = check_limits(classes, reset_table() if llr_table is None else llr_table)
    program = _program(tables)
    limit = np.full(batch, min(int(iterations), MAX_ITERATIONS), dtype=np.int64)
    if max_iterations is not None:
        limit = np.minimum(limit, np.broadcast_to(np.asarray(max_iterations, dtype=np.int64), (batch,)))
    limit = np.maximum(limit, 0)
    if tables.beats == 0:
        limit[:] = 0
    posteriors = np.full((batch, program.slots), prior, dtype=np.int16)
    iterations_run = np.zeros(batch, dtype=np.int64)
    converged = np.zeros(batch, dtype=bool)

    # Abandon BP before the first iteration on a schedule fault
    if program.fault is not None and limit.max() > 0:
        return BpBatchResult(iterations_run, converged, True, posteriors, [[] for _ in range(batch)])

    count = len(program.checks)
    m1 = np.zeros((batch, count), dtype=np.int16)
    m2 = np.zeros((batch, count), dtype=np.int16)
    idx = np.zeros((batch, count), dtype=np.int64)
    par = np.zeros((batch, count), dtype=bool)
    sgn = np.zeros((batch, count, MAX_EDGES), dtype=bool)
    checks_of = np.array([item.check for item in program.checks], dtype=np.int64)
    if count and checks_of.max() >= live.shape[1]:
        raise ValueError(f"schedule names check {checks_of.max()}, syndrome has {live.shape[1]} bits")
    edge = np.arange(MAX_EDGES)

    active = np.flatnonzero(limit > 0)
    for iteration in range(1, int(limit.max(initial=0)) + 1):
        if active.size == 0:
            break
        post = posteriors[active]
        syndrome = live[active]
        lambdas = None if limits is None else limits[active]
        state_m1, state_m2, state_idx = m1[active], m2[active], idx[active]
        state_par, state_sgn = par[active], sgn[active]
        satisfied = np.ones(active.size, dtype=bool)
        unchanged = np.ones(active.size, dtype=bool)
        for members, check_index, slot_table, mask in program.groups:
            # Remove the old message
            read = post[:, slot_table]
            first_edge = state_idx[:, members, None] == edge
            old_mag = np.where(first_edge, state_m2[:, members, None], state_m1[:, members, None])
            old_neg = state_par[:, members, None] ^ state_sgn[:, members]
            extrinsic = _sat(read - np.where(old_neg, -old_mag, old_mag))

            # Find the two minima and the parity
            magnitude = np.where(mask, np.abs(extrinsic), POST_MAX)
            negative = (extrinsic < 0) & mask
            first_min = magnitude.min(axis=2)
            first_index = magnitude.argmin(axis=2)
            second = magnitude.copy()
            np.put_along_axis(second, first_index[:, :, None], POST_MAX, axis=2)
            second_min = second.min(axis=2)

            # Limit both minima in a soft round. The first index matters only
            # below the limit, since both minima are the limit otherwise.
            if lambdas is not None:
                first_min = np.minimum(first_min, lambdas[:, check_index])
                second_min = np.minimum(second_min, lambdas[:, check_index])
            y = syndrome[:, check_index].astype(bool)
            parity = y ^ np.bitwise_xor.reduce(negative, axis=2)

            # Scale and form the new messages
            new_m1 = np.minimum(MAG_MAX, (scale * first_min.astype(np.int32)) >> 4).astype(np.int16)
            new_m2 = np.minimum(MAG_MAX, (scale * second_min.astype(np.int32)) >> 4).astype(np.int16)
            is_first = first_index[:, :, None] == edge
            new_mag = np.where(is_first, new_m2[:, :, None], new_m1[:, :, None])
            new_neg = parity[:, :, None] ^ negative
            written = _sat(extrinsic + np.where(new_neg, -new_mag, new_mag)).astype(np.int16)

            # Track convergence
            hard = (read < 0) & mask
            satisfied &= (y == np.bitwise_xor.reduce(hard, axis=2)).all(axis=1)
            unchanged &= ~(((written < 0) != (read < 0)) & mask).any(axis=(1, 2))

            # Write back and store the check state
            rows, positions = np.nonzero(mask)
            post[:, slot_table[rows, positions]] = written[:, rows, positions]
            state_m1[:, members] = new_m1
            state_m2[:, members] = new_m2
            state_idx[:, members] = first_index
            state_par[:, members] = parity
            state_sgn[:, members] = negative

        m1[active], m2[active], idx[active] = state_m1, state_m2, state_idx
        par[active], sgn[active] = state_par, state_sgn
        posteriors[active] = post
        iterations_run[active] = iteration
        done = satisfied & unchanged
        converged[active] = done
        active = active[~done & (limit[active] > iteration)]

    seeds = []
    placed = program.slot_qubit >= 0
    for row in range(batch):
        if iterations_run[row] == 0:
            seeds.append([])
            continue
        chosen = np.flatnonzero(placed & (posteriors[row] < 0))
        seeds.append(program.slot_qubit[chosen].tolist())
    return BpBatchResult(iterations_run, converged, False, posteriors, seeds)


def bp_run(tables, checks_live, iterations, scale, prior, max_iterations=None, classes=None, llr_table=None):
    live = np.asarray(checks_live, dtype=np.uint8).reshape(1, -1)
    if classes is not None:
        classes = np.asarray(classes, dtype=np.int64).reshape(1, -1)
    result = bp_run_batch(tables, live, iterations, scale, prior, max_iterations, classes, llr_table)
    return BpResult(iterations_run=int(result.iterations_run[0]), converged=bool(result.converged[0]),
                    fault=result.fault, posteriors=result.posteriors[0].astype(np.int64),
                    seed=result.seeds[0])


def iteration_cycles(beats):
    return beats + DELAY + ITER_OVERHEAD


def iteration_may_start(elapsed, beats, deadline, reserve):
    if reserve >= deadline:
        return False
    return elapsed + iteration_cycles(beats) <= deadline - reserve


def table_writes(bp, lane):
    # (address, words) runs of the extended table: placed slots, then beats 0..L-1
    base = lane << 20 | EXTENDED_TABLE << 18
    writes = []
    slots = [slot for slot, qubit in enumerate(bp.placement) if qubit is not None]
    run = []
    for slot in slots + [None]:
        if run and (slot is None or slot != run[-1] + 1 or len(run) == 16):
            words = [placement_word(bp.placement[s]) for s in run]
            writes.append((base | SUB_PLACEMENT << SUB_SHIFT | run[0] << 3, words))
            run = []
        if slot is not None:
            run.append(slot)
    for proc in range(PROCS):
        for start in range(0, bp.beats, 16):
            words = [int(word) for word in bp.words[proc, start:min(start + 16, bp.beats)]]
            entry = proc * MAX_BEATS + start
            writes.append((base | SUB_SCHEDULE << SUB_SHIFT | entry << 3, words))
    return writes
