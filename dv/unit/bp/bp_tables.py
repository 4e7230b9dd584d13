# BP table words, random codes and schedules for the BP unit bench

import re
from pathlib import Path

import numpy as np

DEFS = Path(__file__).resolve().parents[3] / "rtl" / "bol_defs.vh"


def header_constant(name):
    # Read a localparam of the shared header, so the bench follows the build
    match = re.search(rf"localparam\s+integer\s+{name}\s*=\s*(\d+)\s*;", DEFS.read_text())
    if match is None:
        raise ValueError(f"{name} is not in {DEFS.name}")
    return int(match.group(1))


# Build constants of the BP pre-decoder
BANKS = 128
PROCS = 32
PORTS = 4
PORT_BANKS = 32
DELAY = 8
SPAN = 3
MAX_EDGES = 8
MAX_BEATS = 256
PROC_CHECKS_MIN = 8
ITER_OVERHEAD = header_constant("BOL_BP_ITER_OVERHEAD")
MAX_QUBIT_CHECKS = 8

# Schedule word fields
PORT_FIELD_W = 12
PORT_VALID_BIT = 11
PORT_ROW_LSB = 5
CHECK_LSB = 48
FIRST_BIT = 60
LAST_BIT = 61

# Placement word fields
PLACE_VALID_BIT = 15

# Qubit-to-check entry on the read port: count, then eight 10-bit checks
Q2C_COUNT_W = 4
CHECK_W = 10

SUB_PLACEMENT = 0
SUB_SCHEDULE = 1


class ScheduleError(ValueError):
    pass


def proc_checks(max_gens):
    # Checks one processor may start: twice the even share of MAX_GENS, at
    # least PROC_CHECKS_MIN, rounded up to a power of two
    share = max(PROC_CHECKS_MIN, -(-2 * max_gens // PROCS))
    return 1 << (share - 1).bit_length()


def rows_of(max_qubits):
    return max_qubits // BANKS


def slot_bank(slot):
    return slot % BANKS


def slot_row(slot):
    return slot // BANKS


def placement_word(qubit):
    return 0 if qubit is None else (1 << PLACE_VALID_BIT) | qubit


def schedule_word(reads, check=0, first=False, last=False):
    # reads: {port: slot}
    word = 0
    for port, slot in reads.items():
        bank = slot_bank(slot)
        if bank // PORT_BANKS != port:
            raise ValueError(f"slot {slot} (bank {bank}) is not reachable from port {port}")
        field = 1 << PORT_VALID_BIT | slot_row(slot) << PORT_ROW_LSB | bank % PORT_BANKS
        word |= field << (PORT_FIELD_W * port)
    word |= (check & 0x3FF) << CHECK_LSB
    word |= int(first) << FIRST_BIT | int(last) << LAST_BIT
    return word


def word_reads(word):
    reads = {}
    for port in range(PORTS):
        field = word >> (PORT_FIELD_W * port) & ((1 << PORT_FIELD_W) - 1)
        if field >> PORT_VALID_BIT & 1:
            row = field >> PORT_ROW_LSB & 0xF
            bank = port * PORT_BANKS + (field & 0x1F)
            reads[port] = row * BANKS + bank
    return reads


def q2c_entry(checks):
    if len(checks) > MAX_QUBIT_CHECKS:
        raise ValueError(f"{len(checks)} checks on one qubit")
    entry = len(checks)
    for index, check in enumerate(checks):
        entry |= check << (Q2C_COUNT_W + CHECK_W * index)
    return entry


# Random codes


def random_checks(n, m, rng, max_weight=8, min_weight=1, max_degree=MAX_QUBIT_CHECKS, placement=None):
    # Each check takes distinct qubits, no qubit in more than max_degree
    # checks. With a placement, a check takes at most SPAN + 1 qubits behind
    # one port, so that its reads fit the span.
    degree = np.zeros(n, dtype=np.int64)
    port_of = np.zeros(n, dtype=np.int64)
    if placement is not None:
        for slot, qubit in enumerate(placement):
            if qubit is not None:
                port_of[qubit] = slot_bank(slot) // PORT_BANKS
    h = np.zeros((m, n), dtype=np.uint8)
    for check in range(m):
        weight = int(rng.integers(min_weight, max_weight + 1))
        per_port = [0] * PORTS
        for qubit in rng.permutation(n):
            if weight == 0:
                break
            port = int(port_of[qubit])
            if degree[qubit] >= max_degree or (placement is not None and per_port[port] > SPAN):
                continue
            h[check, qubit] = 1
            degree[qubit] += 1
            per_port[port] += 1
            weight -= 1
    return h


def qubit_checks(h):
    return [np.flatnonzero(h[:, q]).tolist() for q in range(h.shape[1])]


def check_qubits(h):
    return [np.flatnonzero(h[c]).tolist() for c in range(h.shape[0])]


# Placements


def make_placement(n, max_qubits, rng, order="random"):
    # Returns slot -> qubit or None; slots past n stay empty unless scattered
    placement = [None] * max_qubits
    if order == "identity":
        slots = list(range(n))
    elif order == "reversed":
        slots = list(range(n))[::-1]
    elif order == "scattered":
        slots = sorted(rng.choice(max_qubits, size=n, replace=False).tolist())
        rng.shuffle(slots)
    else:
        slots = rng.permutation(n).tolist()
    for qubit, slot in enumerate(slots):
        placement[slot] = qubit
    return placement


def reverse_rows(placement, words, beats, max_qubits):
    # Mirror the rows of every bank in the placement and the schedule reads.
    # Banks stay the same, so every schedule rule still holds, while the slot
    # scan now meets the qubits of the last row first.
    rows = rows_of(max_qubits)

    def mirror(slot):
        return (rows - 1 - slot_row(slot)) * BANKS + slot_bank(slot)

    new_placement = [None] * max_qubits
    for slot, qubit in enumerate(placement):
        new_placement[mirror(slot)] = qubit
    new_words = np.array(words, dtype=np.uint64, copy=True)
    for proc in range(PROCS):
        for beat in range(beats):
            word = int(words[proc][beat])
            reads = word_reads(word)
            if not reads:
                continue
            keep = word & ~((1 << (PORT_FIELD_W * PORTS)) - 1)
            new_words[proc][beat] = keep | schedule_word({p: mirror(s) for p, s in reads.items()})
    return new_placement, new_words


# Greedy schedule


def greedy_schedule(h, placement, rng, delay=DELAY, proc_order="balanced", shuffle_checks=True, limit=None):
    """Place every check of h on a processor and its edges on beats.

    With delay below DELAY the pending rule is loosened, which gives
    schedules that pass the loader and may still read a pending posterior.
    Without a limit, a processor takes at most the checks of a build whose
    MAX_GENS is h's check count, which no build that holds h refuses.
    """
    if limit is None:
        limit = proc_checks(h.shape[0])
    checks = check_qubits(h)
    slot_of = {qubit: slot for slot, qubit in enumerate(placement) if qubit is not None}
    words = np.zeros((PROCS, MAX_BEATS), dtype=np.uint64)
    next_beat = [0] * PROCS
    started = [0] * PROCS
    banks_used = [set() for _ in range(MAX_BEATS)]
    reads_of = {}
    order = list(range(len(checks)))
    if shuffle_checks:
        rng.shuffle(order)
    for check in order:
        qubits = checks[check]
        if not qubits:
            continue
        slots = [slot_of[q] for q in qubits]
        rng.shuffle(slots)
        if proc_order == "balanced":
            candidates = sorted(range(PROCS), key=lambda p: (next_beat[p], started[p], p))
        elif proc_order == "packed":
            # Fill the lowest processors up to the limit first
            candidates = list(range(PROCS))
        else:
            candidates = rng.permutation(PROCS).tolist()
        placed = None
        for proc in candidates:
            if started[proc] >= limit:
                continue
            for start in range(next_beat[proc], MAX_BEATS):
                beats = _place_edges(slots, start, banks_used, reads_of, delay)
                if beats is not None:
                    placed = (proc, beats)
                    break
            if placed:
                break
        if placed is None:
            raise ScheduleError(f"check {check} ({len(slots)} edges) does not fit in {MAX_BEATS} beats")
        proc, beats = placed
        first = min(beats.values())
        last = max(beats.values())
        by_beat = {}
        for slot, beat in beats.items():
            by_beat.setdefault(beat, {})[slot_bank(slot) // PORT_BANKS] = slot
            banks_used[beat].add(slot_bank(slot))
            reads_of.setdefault(slot, []).append(beat)
        for beat in range(first, last + 1):
            words[proc][beat] = schedule_word(
                by_beat.get(beat, {}), check, first=beat == first, last=beat == last
            )
        next_beat[proc] = last + 1
        started[proc] += 1
    length = max(next_beat)
    return words, length


def _place_edges(slots, start, banks_used, reads_of, delay):
    beats = {}
    ports_taken = set()
    for slot in slots:
        bank = slot_bank(slot)
        port = bank // PORT_BANKS
        for beat in range(start, min(start + SPAN + 1, MAX_BEATS)):
            if (beat, port) in ports_taken or bank in banks_used[beat]:
                continue
            if any(abs(beat - other) <= delay for other in reads_of.get(slot, ())):
                continue
            beats[slot] = beat
            ports_taken.add((beat, port))
            break
        else:
            return None
    return beats


def schedule_fault(h, placement, words, beats):
    """First read of a pending posterior, as (processor, beat, slot), or None."""
    reads = []
    for proc in range(PROCS):
        for beat in range(beats):
            for slot in word_reads(int(words[proc][beat])).values():
                reads.append((beat, proc, slot))
    last_read = {}
    for beat, proc, slot in sorted(reads):
        if slot in last_read and beat - last_read[slot] <= DELAY and beat != last_read[slot]:
            return proc, beat, slot
        last_read[slot] = beat
    return None


# Broken schedules for the commit-time check


def _keep_flags(word):
    return word & ~((1 << (PORT_FIELD_W * PORTS)) - 1)


def fill_processor(words, beats, placement, proc, total):
    """Append one-edge checks to one processor after the last beat until it
    starts `total` checks. Each reads a placed slot alone in its beat, so no
    other rule breaks."""
    words = np.array(words, dtype=np.uint64, copy=True)
    started = sum(int(words[proc][beat]) >> FIRST_BIT & 1 for beat in range(beats))
    slot = next(slot for slot, qubit in enumerate(placement) if qubit is not None)
    added = max(0, total - started)
    if beats + added > MAX_BEATS:
        raise ScheduleError(f"{added} checks after beat {beats - 1} pass beat {MAX_BEATS - 1}")
    for beat in range(beats, beats + added):
        words[proc][beat] = schedule_word({slot_bank(slot) // PORT_BANKS: slot}, 0, first=True, last=True)
    return words, beats + added


def add_bank_conflict(words, beats, rows):
    """A second processor reads, in the same beat, another row of a bank
    that a first processor reads."""
    words = np.array(words, dtype=np.uint64, copy=True)
    for beat in range(beats):
        for first in range(PROCS):
            for port, slot in word_reads(int(words[first][beat])).items():
                for second in range(first + 1, PROCS):
                    word = int(words[second][beat])
                    reads = word_reads(word)
                    if port in reads or not reads:
                        continue
                    reads[port] = ((slot_row(slot) + 1) % rows) * BANKS + slot_bank(slot)
                    words[second][beat] = _keep_flags(word) | schedule_word(reads)
                    return words
    raise ValueError("no beat to place a bank conflict in")


def stretch_span(words, beats):
    """Move one read of a processor's last check to its first beat plus
    SPAN + 1, past the span, at a beat where its bank is free."""
    words = np.array(words, dtype=np.uint64, copy=True)
    for proc in range(PROCS):
        starts = [beat for beat in range(beats) if int(words[proc][beat]) >> FIRST_BIT & 1]
        if not starts:
            continue
        first = starts[-1]
        end = max(beat for beat in range(beats) if int(words[proc][beat]))
        reads = [(beat, port, slot) for beat in range(first, end + 1)
                 for port, slot in word_reads(int(words[proc][beat])).items()]
        if len(reads) < 2:
            continue
        beat, port, slot = reads[-1]
        late = first + SPAN + 1
        if late >= MAX_BEATS:
            continue
        used = {slot_bank(s) for other in range(PROCS) if late < beats
                for s in word_reads(int(words[other][late])).values()}
        if slot_bank(slot) in used:
            continue
        remaining = word_reads(int(words[proc][beat]))
        del remaining[port]
        words[proc][beat] = _keep_flags(int(words[proc][beat])) | schedule_word(remaining)
        words[proc][end] = int(words[proc][end]) & ~(1 << LAST_BIT)
        check = int(words[proc][first]) >> CHECK_LSB & 0x3FF
        words[proc][late] = schedule_word({port: slot}, check, last=True)
        return words, max(beats, late + 1)
    raise ValueError("no check to stretch past the span")


def balanced_placement(h, max_qubits, rng):
    """Place the qubits of h so that no check has more than SPAN + 1 qubits
    behind one port, by a greedy choice of port per qubit."""
    n = h.shape[1]
    rows = rows_of(max_qubits)
    capacity = PORT_BANKS * rows
    per_check = np.zeros((h.shape[0], PORTS), dtype=np.int64)
    used = [0] * PORTS
    port_of = {}
    for qubit in rng.permutation(n):
        checks = np.flatnonzero(h[:, qubit])
        load = [int(per_check[checks, port].max(initial=0)) for port in range(PORTS)]
        choices = [port for port in range(PORTS) if used[port] < capacity and load[port] <= SPAN]
        if not choices:
            raise ScheduleError(f"qubit {qubit} fits no port")
        port = min(choices, key=lambda p: (load[p], used[p], rng.random()))
        port_of[int(qubit)] = port
        per_check[checks, port] += 1
        used[port] += 1
    placement = [None] * max_qubits
    for port in range(PORTS):
        qubits = [q for q, p in port_of.items() if p == port]
        slots = [row * BANKS + port * PORT_BANKS + bank for row in range(rows) for bank in range(PORT_BANKS)]
        for qubit, slot in zip(qubits, rng.permutation(slots)[:len(qubits)]):
            placement[int(slot)] = qubit
    return placement
