# BP placement and schedule compiler

import itertools
import time

import numpy as np

from .bp import (BANKS, DELAY, FULL_GENS, MAX_BEATS, MAX_EDGES, PORT_BANKS, PORTS, PROCS, BpTables,
                 ScheduleError, check_tables, pending_fault, proc_checks, schedule_word)

# Cached schedules of an older compiler are compiled again
COMPILER_REVISION = 3

# Search effort per stage
GROUP_STEPS = 200000
SLOT_STEPS = 20000
SHRINK_STEPS = 4000
BANK_STEPS = 25000
BANK_RESTARTS = 4
LIST_RESTARTS = 20


def _log(verbose, message):
    if verbose:
        print(message, flush=True)


class _Problem:
    def __init__(self, lane_tables, max_qubits):
        if max_qubits % BANKS:
            raise ScheduleError(f"MAX_QUBITS {max_qubits} is not a multiple of {BANKS}")
        self.n = lane_tables.n
        self.rows = max_qubits // BANKS
        if self.n > max_qubits:
            raise ScheduleError(f"{self.n} qubits do not fit {max_qubits} slots")
        checks = np.asarray(lane_tables.checks, dtype=np.uint8)
        self.num_checks = checks.shape[0]
        supports = [np.flatnonzero(row).tolist() for row in checks]
        for c, support in enumerate(supports):
            if len(support) > MAX_EDGES:
                raise ScheduleError(f"check {c} has weight {len(support)}, limit {MAX_EDGES}")
        # Checks of weight zero have no edge and are left out of the schedule
        self.checks = [c for c, support in enumerate(supports) if support]
        self.supports = [supports[c] for c in self.checks]
        self.count = len(self.checks)
        self.beats_per_check = max((-(-len(s) // PORTS) for s in self.supports), default=1)
        self.qubit_checks = [[] for _ in range(self.n)]
        for index, support in enumerate(self.supports):
            for q in support:
                self.qubit_checks[q].append(index)

        # Neighbouring checks share a qubit
        neighbours = [set() for _ in range(self.count)]
        for listed in self.qubit_checks:
            for a in listed:
                neighbours[a].update(listed)
        self.neighbours = [sorted(item - {index}) for index, item in enumerate(neighbours)]

        # Slots one check apart in beats: reads of one qubit need DELAY + 1 beats between them
        span = self.beats_per_check
        self.separation = -(-(DELAY + span) // span)


# Port groups

def _assign_groups(problem, rng, verbose):
    # Port group of each qubit, so that no check has more qubits in one group
    # than it has beats. Start from a balanced random draw, then walk: move a
    # qubit out of a crowded group of a check, mostly greedily, sometimes at random.
    cap = problem.beats_per_check
    limit = PORT_BANKS * problem.rows
    group = rng.permutation(problem.n) % PORTS
    size = np.bincount(group, minlength=PORTS)
    counts = np.zeros((problem.count, PORTS), dtype=np.int64)
    for index, support in enumerate(problem.supports):
        for q in support:
            counts[index, group[q]] += 1

    def delta(q, source, target):
        return sum(int(counts[other, target] >= cap) - int(counts[other, source] > cap)
                   for other in problem.qubit_checks[q])

    excess = int(np.maximum(counts - cap, 0).sum())
    steps = 0
    while excess and steps < GROUP_STEPS:
        steps += 1
        crowded = np.argwhere(counts > cap)
        index, source = crowded[rng.integers(len(crowded))]
        members = [q for q in problem.supports[index] if group[q] == source]
        options = [(q, target) for q in members for target in range(PORTS)
                   if target != source and size[target] < limit]
        if not options:
            continue
        if rng.random() < 0.3:
            q, target = options[rng.integers(len(options))]
            change = delta(q, source, target)
        else:
            scored = [(delta(q, source, target) + rng.random() * 0.1, q, target) for q, target in options]
            _, q, target = min(scored)
            change = delta(q, source, target)
        for other in problem.qubit_checks[q]:
            counts[other, source] -= 1
            counts[other, target] += 1
        size[source] -= 1
        size[target] += 1
        group[q] = target
        excess += change
    if excess:
        raise ScheduleError(f"no port grouping found with at most {cap} qubits of a check per port")
    degree = np.array([len(item) for item in problem.qubit_checks])
    _log(verbose, f"  port groups: {size.tolist()} qubits, "
                  f"{[int(degree[group == g].sum()) for g in range(PORTS)]} reads, {steps} steps")
    return group


# Check slots

def _assign_slots(problem, slots, rng, verbose, deadline, initial=None, steps_limit=None):
    # Slot of each check: at most PROCS per slot, and checks sharing a qubit
    # at least `separation` slots apart
    count = problem.count
    gap = problem.separation
    conflict = np.zeros((count, slots), dtype=np.int64)
    slot = np.full(count, -1, dtype=np.int64)
    fill = np.zeros(slots, dtype=np.int64)

    def mark(c, s, sign):
        low, high = max(0, s - gap + 1), min(slots, s + gap)
        for other in problem.neighbours[c]:
            conflict[other, low:high] += sign

    # Keep the given slots below the new length, then fill greedily, the
    # checks with most neighbours first
    if initial is not None:
        for c in np.flatnonzero(initial < slots):
            slot[c] = initial[c]
            fill[slot[c]] += 1
            mark(c, int(slot[c]), 1)
    order = sorted(np.flatnonzero(slot < 0).tolist(), key=lambda c: (-len(problem.neighbours[c]), rng.random()))
    for c in order:
        cost = conflict[c] * 1000.0 + fill + rng.random(slots)
        cost[fill >= PROCS] = np.inf
        s = int(np.argmin(cost))
        slot[c] = s
        fill[s] += 1
        mark(c, s, 1)

    # Swap or move checks out of conflict
    tabu = np.zeros(count, dtype=np.int64)
    rows = np.arange(count)
    steps = 0
    best_cost = None
    while steps < (SLOT_STEPS if steps_limit is None else steps_limit):
        own = conflict[rows, slot]
        total = int(own.sum())
        if best_cost is None or total < best_cost:
            best_cost = total
        if total == 0:
            break
        if steps % 256 == 0 and time.monotonic() > deadline:
            break
        steps += 1
        candidates = np.flatnonzero(own > 0)
        c = int(candidates[rng.integers(len(candidates))])
        s = int(slot[c])

        # Swap with any check d: both move, c to slot[d] and d to s
        delta = conflict[c, slot] - conflict[c, s] + conflict[rows, s] - own
        neighbour = np.zeros(count, dtype=bool)
        neighbour[problem.neighbours[c]] = True
        # A neighbour swapped with c keeps its distance to c
        delta = delta - 2 * neighbour + 2 * neighbour * (np.abs(slot - s) < gap)
        delta = delta.astype(float)
        delta[slot == s] = np.inf
        delta[tabu > steps] = np.inf

        # Or move c alone into a slot with room
        move = conflict[c].astype(float) - conflict[c, s]
        move[fill >= PROCS] = np.inf
        move[s] = np.inf
        noise = rng.random(count) * 0.9
        d = int(np.argmin(delta + noise))
        target = int(np.argmin(move + rng.random(slots) * 0.9))
        if move[target] <= delta[d]:
            if not np.isfinite(move[target]):
                continue
            mark(c, s, -1)
            fill[s] -= 1
            slot[c] = target
            fill[target] += 1
            mark(c, target, 1)
        else:
            if not np.isfinite(delta[d]):
                continue
            t = int(slot[d])
            mark(c, s, -1)
            mark(d, t, -1)
            slot[c], slot[d] = t, s
            mark(c, t, 1)
            mark(d, s, 1)
            tabu[d] = steps + 7
        tabu[c] = steps + 7
    total = int(conflict[rows, slot].sum())
    _log(verbose, f"  slots {slots}: {total // 2} conflicting pairs left after {steps} steps")
    return slot if total == 0 else None


# Banks and beat order

class _GroupBanks:
    # Bank of each qubit of one port group and the beat of each of its reads,
    # so that no bank is read twice in one beat and no qubit is read again
    # within DELAY beats of its last read
    def __init__(self, problem, group_of, g, start, rng):
        self.rng = rng
        self.span = problem.beats_per_check
        self.rows = problem.rows
        self.qubits = [q for q in range(problem.n) if group_of[q] == g]
        local = {q: index for index, q in enumerate(self.qubits)}
        self.units = []
        self.unit_start = []
        self.unit_check = []
        for index, support in enumerate(problem.supports):
            members = [local[q] for q in support if group_of[q] == g]
            if members:
                self.units.append(members)
                self.unit_start.append(int(start[index]))
                self.unit_check.append(index)
        self.reads_of = [[] for _ in self.qubits]
        for u, members in enumerate(self.units):
            for position, q in enumerate(members):
                self.reads_of[q].append((u, position))
        self.orient = rng.integers(self.span, size=len(self.units))
        beats = max(self.unit_start, default=0) + self.span
        self.count = np.zeros((beats, PORT_BANKS), dtype=np.int64)
        self.bank = np.full(len(self.qubits), -1, dtype=np.int64)
        self.fill = np.zeros(PORT_BANKS, dtype=np.int64)
        self.pending = np.array([self.pending_of(q) for q in range(len(self.qubits))], dtype=np.int64)

    def beat(self, u, position):
        return self.unit_start[u] + (position + self.orient[u]) % self.span

    def pending_of(self, q):
        # Pairs of reads of q closer than the write-back
        beats = sorted(self.beat(u, position) for u, position in self.reads_of[q])
        return sum(1 for a in range(len(beats)) for b in range(a + 1, len(beats)) if beats[b] - beats[a] <= DELAY)

    def beats_of(self, q):
        return np.array([self.beat(u, position) for u, position in self.reads_of[q]], dtype=np.int64)

    def place(self, q, bank, sign):
        self.count[self.beats_of(q), bank] += sign
        self.fill[bank] += sign

    def cost(self):
        return int(np.maximum(self.count - 1, 0).sum()) + int(self.pending.sum())

    def initial(self):
        order = sorted(range(len(self.qubits)), key=lambda q: (-len(self.reads_of[q]), self.rng.random()))
        for q in order:
            beats = self.beats_of(q)
            cost = (self.count[beats] > 0).sum(axis=0) * 100.0 + self.fill + self.rng.random(PORT_BANKS)
            cost[self.fill >= self.rows] = np.inf
            bank = int(np.argmin(cost))
            self.bank[q] = bank
            self.place(q, bank, 1)

    def flip_delta(self, u, new):
        old = self.orient[u]
        removed = []
        for position, q in enumerate(self.units[u]):
            removed.append((self.beat(u, position), self.bank[q]))
        self.orient[u] = new
        added = [(self.beat(u, position), self.bank[q]) for position, q in enumerate(self.units[u])]
        self.orient[u] = old
        before = self.cost_cells(removed + added)
        for cell in removed:
            self.count[cell] -= 1
        for cell in added:
            self.count[cell] += 1
        after = self.cost_cells(removed + added)
        for cell in added:
            self.count[cell] -= 1
        for cell in removed:
            self.count[cell] += 1
        members = self.units[u]
        self.orient[u] = new
        pending = sum(self.pending_of(q) for q in members)
        self.orient[u] = old
        return after - before + pending - int(self.pending[members].sum())

    def cost_cells(self, cells):
        return sum(max(0, int(self.count[cell]) - 1) for cell in set(cells))

    def flip(self, u, new):
        for position, q in enumerate(self.units[u]):
            self.count[self.beat(u, position), self.bank[q]] -= 1
        self.orient[u] = new
        for position, q in enumerate(self.units[u]):
            self.count[self.beat(u, position), self.bank[q]] += 1
            self.pending[q] = self.pending_of(q)

    def solve(self, deadline):
        self.initial()
        steps = 0
        cost = self.cost()
        best = (cost, self.bank.copy(), self.orient.copy())
        while cost and steps < BANK_STEPS:
            if steps % 512 == 0 and time.monotonic() > deadline:
                break
            steps += 1
            cells = np.argwhere(self.count > 1)
            early = np.flatnonzero(self.pending)
            if self.rng.random() * (len(cells) + len(early)) < len(early):
                # Reorder a unit that reads a qubit too early
                q = int(early[self.rng.integers(len(early))])
                options = [(self.flip_delta(u, new), "flip", u, new) for u, _ in self.reads_of[q]
                           for new in range(self.span) if new != self.orient[u]]
                cost += self.take(options)
                continue
            beat, bank = cells[self.rng.integers(len(cells))]
            readers = [(q, u, position) for q in np.flatnonzero(self.bank == bank)
                       for u, position in self.reads_of[q] if self.beat(u, position) == beat]
            q, u, position = readers[self.rng.integers(len(readers))]

            # Candidate moves: reorder the unit, move the qubit, swap it with another
            options = []
            for new in range(self.span):
                if new != self.orient[u]:
                    options.append((self.flip_delta(u, new), "flip", u, new))
            beats = self.beats_of(q)
            held = self.count[beats, bank]
            relief = int((held > 1).sum())
            added = (self.count[beats] > 0).sum(axis=0) - relief
            for target in np.flatnonzero(self.fill < self.rows):
                if target != bank:
                    options.append((int(added[target]), "move", q, int(target)))
            for target in self.rng.choice(PORT_BANKS, size=6, replace=False):
                if target == bank:
                    continue
                others = np.flatnonzero(self.bank == target)
                if len(others):
                    other = int(others[self.rng.integers(len(others))])
                    options.append((self.swap_delta(q, other), "swap", q, other))
            cost += self.take(options)
            if cost < best[0]:
                best = (cost, self.bank.copy(), self.orient.copy())
        return cost, steps, best[0]

    def take(self, options):
        # Apply the cheapest option, or now and then a random one
        if not options:
            return 0
        weights = np.array([option[0] for option in options], dtype=float)
        if self.rng.random() < 0.05:
            choice = options[self.rng.integers(len(options))]
        else:
            low = weights.min()
            picks = [option for option, weight in zip(options, weights) if weight == low]
            choice = picks[self.rng.integers(len(picks))]
        _, kind, a, b = choice
        if kind == "flip":
            self.flip(a, b)
        elif kind == "move":
            self.place(a, self.bank[a], -1)
            self.bank[a] = b
            self.place(a, b, 1)
        else:
            self.swap(a, b)
        return choice[0]

    def swap(self, a, b):
        bank_a, bank_b = self.bank[a], self.bank[b]
        self.place(a, bank_a, -1)
        self.place(b, bank_b, -1)
        self.bank[a], self.bank[b] = bank_b, bank_a
        self.place(a, bank_b, 1)
        self.place(b, bank_a, 1)

    def swap_delta(self, a, b):
        # Clash change of exchanging the banks of a and b
        bank_a, bank_b = int(self.bank[a]), int(self.bank[b])
        change = {}
        for beat in self.beats_of(a).tolist():
            change[beat, bank_a] = change.get((beat, bank_a), 0) - 1
            change[beat, bank_b] = change.get((beat, bank_b), 0) + 1
        for beat in self.beats_of(b).tolist():
            change[beat, bank_b] = change.get((beat, bank_b), 0) - 1
            change[beat, bank_a] = change.get((beat, bank_a), 0) + 1
        delta = 0
        for cell, step in change.items():
            held = int(self.count[cell])
            delta += max(0, held + step - 1) - max(0, held - 1)
        return delta


# Product codes

def _colouring(mates, node_limit=200000):
    # Fewest colours such that mates differ, by a search that colours the
    # item with the fewest free colours next
    count = len(mates)
    for colours in range(1, count + 1):
        colour = [-1] * count
        nodes = [0]

        def search():
            nodes[0] += 1
            if nodes[0] > node_limit:
                return False
            best = None
            for x in range(count):
                if colour[x] < 0:
                    free = [k for k in range(colours) if all(colour[y] != k for y in mates[x])]
                    if best is None or len(free) < len(best[1]):
                        best = (x, free)
            if best is None:
                return True
            x, free = best
            used = max(colour) + 1
            for k in free:
                # Try one unused colour only, as the unused ones are alike
                if k > used:
                    break
                colour[x] = k
                if search():
                    return True
                colour[x] = -1
            return False

        if search():
            return colours, colour
    return None


def _circular_labels(mates, count, size, gap, rng, node_limit=300, restarts=1000):
    # Distinct labels in Z_size with mates at least gap apart around the
    # circle, by a search that fills the labels in order, each with an item
    # or left empty. The search time has a long tail, so many short searches
    # in new random orders find labels sooner than one long one.
    if count > size:
        return None
    mates = [set(item) for item in mates]
    for _ in range(restarts):
        rank = rng.permutation(count)
        order = sorted(range(count), key=lambda x: (-len(mates[x]), rank[x]))
        holder = [-1] * size
        label = np.full(count, -1, dtype=np.int64)
        nodes = [0]

        def fits(x, value):
            for step in range(1, gap):
                for other in (holder[(value - step) % size], holder[(value + step) % size]):
                    if other >= 0 and other in mates[x]:
                        return False
            return True

        def search(value, left):
            nodes[0] += 1
            if nodes[0] > node_limit:
                return False
            if left == 0:
                return True
            if size - value < left:
                return False
            for x in order:
                if label[x] < 0 and fits(x, value):
                    holder[value], label[x] = x, value
                    if search(value + 1, left - 1):
                        return True
                    holder[value], label[x] = -1, -1
            return size - value > left and search(value + 1, left)

        if search(0, count):
            return label
    return None


def product_starts(h1, lane, seed=0, ordered=True):
    # Start beats for the checks of a hypergraph product of h1 with itself.
    # Checks of the X lane are (bit i, check r) and those of the Z lane
    # (check a, bit j), and a check starts at alpha(bit) + beta(check) modulo
    # a period. Checks of one bit that share a qubit differ in beta, which
    # keeps the checks through each bit DELAY + span beats apart, so their
    # reads may come in any order. Checks of one row differ in alpha, which
    # gives each bit a colour, distinct within a row, and spaces the colours
    # at least DELAY + 1 beats apart. Two colours closer than DELAY + span
    # need the earlier check to read the shared qubit no later in its span
    # than the later check, which the bank search arranges. With ordered
    # False every colour is DELAY + span beats from the next, which asks
    # nothing of the read order and takes a longer period.
    h1 = np.asarray(h1, dtype=np.uint8)
    m1, n1 = h1.shape
    rng = np.random.default_rng(seed)
    rows = [np.flatnonzero(h1[a]).tolist() for a in range(m1)]
    columns = [np.flatnonzero(h1[:, j]).tolist() for j in range(n1)]
    weight = max(len(item) for item in rows) + max(len(item) for item in columns)
    if weight > MAX_EDGES:
        return None
    span = -(-weight // PORTS)
    bit_mates = [sorted({x for a in columns[j] for x in rows[a]} - {j}) for j in range(n1)]
    check_mates = [sorted({x for j in rows[a] for x in columns[j]} - {a}) for a in range(m1)]
    found = _colouring(bit_mates)
    if found is None:
        return None
    colours, colour = found
    check_gap = -(-(DELAY + span) // span)
    colour_gap = DELAY + 1 if ordered else DELAY + span

    # Shortest period whose labels fit the processors
    shortest = max(span * m1, colours * colour_gap, span * check_gap * max(len(item) for item in columns))
    for period in range(-(-shortest // span) * span, MAX_BEATS - span + 2, span):
        beta = _circular_labels(check_mates, m1, period // span, check_gap, rng)
        if beta is None:
            continue
        positions = [k * period // colours for k in range(colours)]

        # Put the colours that share fewest rows closest together
        def close_pairs(order):
            place = [positions[order[k]] for k in range(colours)]
            total = 0
            for members in rows:
                for a, x in enumerate(members):
                    for y in members[a + 1:]:
                        distance = abs(place[colour[x]] - place[colour[y]])
                        total += min(distance, period - distance) < DELAY + span
            return total

        orders = itertools.permutations(range(colours)) if colours <= 6 else [tuple(range(colours))]
        order = min(orders, key=close_pairs)
        alpha = np.array([positions[order[colour[j]]] for j in range(n1)], dtype=np.int64)
        if lane == 0:
            start = np.array([(alpha[i] + span * beta[r]) % period for i in range(n1) for r in range(m1)])
        else:
            start = np.array([(alpha[j] + span * beta[a]) % period for a in range(m1) for j in range(n1)])
        open_checks = np.zeros(period + span, dtype=np.int64)
        for offset in range(span):
            open_checks += np.bincount(start + offset, minlength=period + span)
        if open_checks.max() <= PROCS:
            return start
    return None


# Table assembly

def _assemble(problem, group_of, start, solutions, max_qubits, limit):
    placement = [None] * max_qubits
    location = {}
    for g, solution in enumerate(solutions):
        used = np.zeros(PORT_BANKS, dtype=np.int64)
        for local, q in enumerate(solution.qubits):
            bank = g * PORT_BANKS + int(solution.bank[local])
            row = int(used[solution.bank[local]])
            used[solution.bank[local]] += 1
            placement[row * BANKS + bank] = q
            location[q] = (bank, row)

    # Collect the reads of every check by beat
    reads = [{} for _ in range(problem.count)]
    for solution in solutions:
        for u, members in enumerate(solution.units):
            index = solution.unit_check[u]
            for position, local in enumerate(members):
                q = solution.qubits[local]
                reads[index].setdefault(solution.beat(u, position), []).append(location[q])

    # Give each check a processor that is free from its first beat, least
    # loaded first, taking the checks in order of their first beat
    words = np.zeros((PROCS, MAX_BEATS), dtype=np.uint64)
    load = np.zeros(PROCS, dtype=np.int64)
    free_from = np.zeros(PROCS, dtype=np.int64)
    beats = 0
    for index in sorted(range(problem.count), key=lambda item: (int(start[item]), item)):
        first = int(start[index])
        last = max(reads[index])
        if last >= MAX_BEATS:
            raise ScheduleError(f"check {problem.checks[index]} ends after beat {MAX_BEATS - 1}")
        free = np.flatnonzero(free_from <= first)
        if not len(free):
            raise ScheduleError(f"more than {PROCS} checks open at beat {first}")
        proc = int(free[np.argmin(load[free])])
        load[proc] += 1
        if load[proc] > limit:
            raise ScheduleError(f"processor {proc} takes more than {limit} checks")
        free_from[proc] = last + 1
        for beat in range(first, last + 1):
            words[proc, beat] = schedule_word(reads[index].get(beat, []), check=problem.checks[index],
                                              first=beat == first, last=beat == last)
        beats = max(beats, last + 1)
    return BpTables(beats=int(beats), placement=placement, words=words)


def _list_slots(problem, rng):
    # Fill slots in order: each slot takes up to PROCS checks that share no
    # qubit with each other or with the checks of the last separation - 1
    # slots. Checks on the longest remaining chain through one qubit go first,
    # because each link of a chain costs `separation` slots.
    gap = problem.separation
    slot = np.full(problem.count, -1, dtype=np.int64)
    left = np.array([len(item) for item in problem.qubit_checks], dtype=np.int64)
    blocked_until = np.zeros(problem.count, dtype=np.int64)
    remaining = problem.count
    s = 0
    while remaining:
        ready = np.flatnonzero((slot < 0) & (blocked_until <= s))
        chain = np.array([left[problem.supports[c]].max() for c in ready], dtype=np.int64)
        total = np.array([left[problem.supports[c]].sum() for c in ready], dtype=np.int64)
        order = ready[np.lexsort((rng.random(len(ready)), -total, -chain))]
        taken = []
        busy = set()
        for c in order:
            if len(taken) == PROCS:
                break
            if c in busy:
                continue
            taken.append(int(c))
            busy.update(problem.neighbours[c])
        for c in taken:
            slot[c] = s
            left[problem.supports[c]] -= 1
            for other in problem.neighbours[c]:
                blocked_until[other] = max(blocked_until[other], s + gap)
        remaining -= len(taken)
        s += 1
    return slot


def _starts_valid(problem, start):
    # A start beat per check with at most PROCS checks open in a beat, and
    # checks sharing a qubit far enough apart for some order of their reads
    span = problem.beats_per_check
    if start is None or len(start) != problem.num_checks:
        return None
    start = np.asarray(start, dtype=np.int64)[problem.checks]
    if start.min() < 0:
        return None
    open_checks = np.zeros(int(start.max()) + span, dtype=np.int64)
    for offset in range(span):
        open_checks += np.bincount(start + offset, minlength=len(open_checks))
    if open_checks.max() > PROCS:
        return None
    for c, listed in enumerate(problem.neighbours):
        if listed and (np.abs(start[listed] - start[c]) < DELAY + 2 - span).any():
            return None
    return start


def compile_schedule(lane_tables, max_qubits=2048, seed=0, max_beats=MAX_BEATS, search_time=30.0,
                     time_limit=120.0, start_hints=(), verbose=False, max_gens=FULL_GENS):
    started = time.monotonic()
    problem = _Problem(lane_tables, max_qubits)
    if problem.count == 0:
        raise ScheduleError("the lane has no check to schedule")
    limit = proc_checks(max_gens)
    if problem.count > PROCS * limit:
        raise ScheduleError(f"{problem.count} checks exceed {PROCS} processors of {limit} checks")
    rng = np.random.default_rng(seed)
    span = problem.beats_per_check
    group_of = _assign_groups(problem, rng, verbose)
    degree = max(len(item) for item in problem.qubit_checks)
    lower = max(-(-problem.count // PROCS), (degree - 1) * problem.separation + 1)

    # Take the shortest of several list schedules, then drop its last slot,
    # place those checks where they clash least and repair, while that works
    candidates = sorted((_list_slots(problem, rng) for _ in range(LIST_RESTARTS)), key=lambda item: int(item.max()))
    best = candidates[0]
    _log(verbose, f"  list schedule: {int(best.max()) + 1} slots, bound {lower} slots")
    search_end = started + search_time
    while int(best.max()) + 1 > lower and time.monotonic() < search_end:
        slots = int(best.max())
        shorter = _assign_slots(problem, slots, rng, verbose, search_end, initial=best, steps_limit=SHRINK_STEPS)
        if shorter is None:
            break
        best = shorter
    candidates = [item * span for item in [best] + candidates]
    for given in start_hints:
        hint = _starts_valid(problem, given)
        _log(verbose, f"  start hint: {'refused' if hint is None else f'last start {int(hint.max())}'}")
        if hint is not None:
            candidates.append(hint)
    candidates.sort(key=lambda item: int(item.max()))

    # Place banks for the shortest assignment that admits them
    for start in candidates:
        length = int(start.max()) + span
        if length > max_beats:
            break
        solutions = []
        for g in range(PORTS):
            # Restart a search that stalls from a new random order. Each
            # attempt draws from its own generator and stops after a step
            # count, so the result does not depend on the machine's speed.
            for attempt in range(BANK_RESTARTS):
                draws = np.random.default_rng([seed, length, g, attempt])
                solution = _GroupBanks(problem, group_of, g, start, draws)
                cost, steps, best = solution.solve(time.monotonic() + time_limit)
                _log(verbose, f"  {length} beats: port {g} has {cost} bank clashes and early reads "
                              f"after {steps} steps")
                if not cost:
                    solutions.append(solution)
                    break
            if len(solutions) <= g:
                break
        if len(solutions) < PORTS:
            continue
        tables = _assemble(problem, group_of, start, solutions, max_qubits, limit)
        problem_found = check_tables(tables, problem.n, problem.num_checks, max_gens=max_gens)
        fault = pending_fault(tables)
        if problem_found is not None or fault is not None:
            raise ScheduleError(f"compiled schedule breaks a rule: loader {problem_found}, pending {fault}")
        _log(verbose, f"  schedule of {tables.beats} beats in {time.monotonic() - started:.1f} s")
        return tables
    raise ScheduleError(f"no schedule within {max_beats} beats")


def lane_schedule(code, lane, max_qubits=2048, seed=0, cache_dir=None, verbose=False, max_gens=FULL_GENS):
    # Compile one lane of a code, with the product starts when the code is a
    # product, and keep the result in cache_dir when one is given
    import hashlib
    import os

    from .tables import lane_tables

    gens, checks = code.lane_matrices(lane)
    text = f"{code.n}:{max_qubits}:{seed}:{COMPILER_REVISION}"
    key = hashlib.sha256(np.packbits(checks).tobytes() + text.encode()).hexdigest()[:16]
    path = os.path.join(cache_dir, f"bp_{code.name}_{lane}_{key}.npz") if cache_dir else None
    if path and os.path.exists(path):
        data = np.load(path)
        placement = [None if q < 0 else int(q) for q in data["placement"]]
        cached = BpTables(beats=int(data["beats"]), placement=placement, words=data["words"].astype(np.uint64))
        if check_tables(cached, code.n, checks.shape[0], max_gens=max_gens) is None and pending_fault(cached) is None:
            return cached
    hints = []
    if code.h1 is not None and code.name.startswith("hgp"):
        hints = [product_starts(code.h1, lane, seed=seed, ordered=ordered) for ordered in (True, False)]
    tables = compile_schedule(lane_tables(gens, checks, code.n), max_qubits, seed=seed, start_hints=hints,
                              verbose=verbose, max_gens=max_gens)
    if path:
        os.makedirs(cache_dir, exist_ok=True)
        placement = np.array([-1 if q is None else q for q in tables.placement], dtype=np.int64)
        np.savez(path, beats=tables.beats, placement=placement, words=tables.words)
    return tables
