# BP table commit rules, written from the interface document

PROCS = 32
PORTS = 4
PORT_BANKS = 32
SPAN = 3
MAX_EDGES = 8
PROC_CHECKS_MIN = 8
MAX_BEATS = 256

PLACEMENT = 13
SCHEDULE = 14

# Placement details
DUPLICATE = 0
MISSING = 1

# Schedule details
BANK = 0
OUTSIDE = 1
FIRST_OPEN = 2
LAST_CLOSED = 3
SPAN_FAR = 4
EDGES = 5
CHECKS = 6
EMPTY = 7
OPEN_END = 8

DETAIL_NAMES = {
    (PLACEMENT, DUPLICATE): "duplicate qubit",
    (PLACEMENT, MISSING): "missing qubit",
    (SCHEDULE, BANK): "bank conflict",
    (SCHEDULE, OUTSIDE): "read outside a check",
    (SCHEDULE, FIRST_OPEN): "first while open",
    (SCHEDULE, LAST_CLOSED): "last with no check",
    (SCHEDULE, SPAN_FAR): "read past the span",
    (SCHEDULE, EDGES): "more than 8 edges",
    (SCHEDULE, CHECKS): "too many checks on a processor",
    (SCHEDULE, EMPTY): "check with no edge",
    (SCHEDULE, OPEN_END): "check open at the end",
}


def proc_checks(max_gens):
    """Checks one processor may start: twice the even share of MAX_GENS, at
    least PROC_CHECKS_MIN, rounded up to a power of two."""
    share = max(PROC_CHECKS_MIN, -(-2 * max_gens // PROCS))
    return 1 << (share - 1).bit_length()


def port_field(valid, row, offset):
    return (int(valid) << 11) | ((row & 0xF) << 5) | (offset & 0x1F)


def schedule_word(ports=(), check=0, first=False, last=False):
    """ports: up to four (port, row, offset) tuples."""
    word = ((check & 0x3FF) << 48) | (int(first) << 60) | (int(last) << 61)
    for port, row, offset in ports:
        word |= port_field(True, row, offset) << (12 * port)
    return word


def placement_word(qubit=None):
    return 0 if qubit is None else (1 << 15) | (qubit & 0x7FF)


def decode_word(word):
    ports = []
    for port in range(PORTS):
        field = (word >> (12 * port)) & 0xFFF
        if field >> 11 & 1:
            ports.append((port, field & 0x1F))
    return ports, bool(word >> 60 & 1), bool(word >> 61 & 1)


def check_tables(placement, words, n, beats, limit):
    """First violation as (kind, detail, entry), or None.

    placement: list of 16-bit placement words per slot.
    words: words[p][b] schedule words.
    limit: checks one processor may start.
    """
    if beats == 0:
        return None

    # Placement: slots ascending, then the lowest missing qubit
    placed = set()
    for slot, word in enumerate(placement):
        if not word >> 15 & 1:
            continue
        qubit = word & 0x7FF
        if qubit >= n:
            continue
        if qubit in placed:
            return PLACEMENT, DUPLICATE, slot
        placed.add(qubit)
    for qubit in range(n):
        if qubit not in placed:
            return PLACEMENT, MISSING, qubit

    # Schedule: beats ascending, processors ascending, lowest detail
    open_check = [False] * PROCS
    first_beat = [0] * PROCS
    edges = [0] * PROCS
    checks = [0] * PROCS
    for beat in range(beats):
        decoded = [decode_word(words[p][beat]) for p in range(PROCS)]
        for p in range(PROCS):
            ports, first, last = decoded[p]
            rules = set()
            for port, offset in ports:
                bank = PORT_BANKS * port + offset
                if any(PORT_BANKS * q_port + q_offset == bank
                       for lower in range(p) for q_port, q_offset in decoded[lower][0]):
                    rules.add(BANK)
            in_check = open_check[p] or first
            if ports and not in_check:
                rules.add(OUTSIDE)
            if first and open_check[p]:
                rules.add(FIRST_OPEN)
            if last and not in_check:
                rules.add(LAST_CLOSED)
            if ports and open_check[p] and not first and beat - first_beat[p] > SPAN:
                rules.add(SPAN_FAR)
            total = (0 if first else edges[p]) + len(ports)
            if in_check and total > MAX_EDGES:
                rules.add(EDGES)
            if first and checks[p] >= limit:
                rules.add(CHECKS)
            if last and in_check and total == 0:
                rules.add(EMPTY)
            if beat == beats - 1 and in_check and not last:
                rules.add(OPEN_END)
            if rules:
                return SCHEDULE, min(rules), p * MAX_BEATS + beat
            if first:
                checks[p] += 1
                first_beat[p] = beat
                edges[p] = total
                open_check[p] = not last
            elif open_check[p]:
                edges[p] = total
                open_check[p] = not last
    return None


def good_tables(rng, n, max_qubits, beats, limit, fill=0.7):
    """A placement and schedule that break no rule."""
    slots = rng.sample(range(max_qubits), n)
    placement = [0] * max_qubits
    for qubit, slot in enumerate(slots):
        placement[slot] = placement_word(qubit)
    rows = max(1, max_qubits // 128)
    words = [[0] * MAX_BEATS for _ in range(PROCS)]
    used = [set() for _ in range(MAX_BEATS)]
    for p in range(PROCS):
        beat = 0
        count = 0
        while beat < beats and count < limit:
            if rng.random() > fill:
                beat += 1
                continue
            length = min(rng.randint(1, SPAN + 1), beats - beat)
            wanted = rng.randint(1, MAX_EDGES)
            check_words = []
            edges_placed = 0
            for offset_beat in range(length):
                b = beat + offset_beat
                ports = []
                for port in range(PORTS):
                    if edges_placed >= wanted or rng.random() < 0.3:
                        continue
                    free = [o for o in range(PORT_BANKS) if (port, o) not in used[b]]
                    if not free:
                        continue
                    offset = rng.choice(free)
                    used[b].add((port, offset))
                    ports.append((port, rng.randrange(rows), offset))
                    edges_placed += 1
                check_words.append(ports)
            if edges_placed == 0:
                # Release nothing and skip: an empty check is a violation
                beat += length
                continue
            check = rng.randrange(1024)
            for offset_beat, ports in enumerate(check_words):
                words[p][beat + offset_beat] = schedule_word(
                    ports, check if offset_beat == 0 else rng.randrange(1024),
                    first=offset_beat == 0, last=offset_beat == length - 1)
            count += 1
            beat += length
    return placement, words
