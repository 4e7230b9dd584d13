# Subset scoring model

from fractions import Fraction

WEIGHT_W = 4
COUNT_W = 5
CHECK_W = 10
MASK_W = 8
SLOT_W = MASK_W + CHECK_W
COUNT_LSB = WEIGHT_W
SLOT_LSB = WEIGHT_W + COUNT_W
MAX_ADJ = 16
MAX_WEIGHT = 8
MAX_GAIN = MAX_ADJ
QUBIT_CHECKS = 8
ADJ_W = SLOT_LSB + MAX_ADJ * SLOT_W


def pack_adj(weight, slots, count=None, absent=()):
    """Build an adjacency word from (mask, check) slots.

    Slots past the count are zero unless absent gives raw values for them.
    """
    if count is None:
        count = len(slots)
    word = weight | (count << COUNT_LSB)
    for index, (mask, check) in enumerate(list(slots) + list(absent)):
        word |= ((mask << CHECK_W) | check) << (SLOT_LSB + index * SLOT_W)
    return word


def unpack_adj(word):
    weight = word & ((1 << WEIGHT_W) - 1)
    count = (word >> COUNT_LSB) & ((1 << COUNT_W) - 1)
    slots = []
    for index in range(min(count, MAX_ADJ)):
        slot = (word >> (SLOT_LSB + index * SLOT_W)) & ((1 << SLOT_W) - 1)
        slots.append((slot >> CHECK_W, slot & ((1 << CHECK_W) - 1)))
    return weight, slots


def feasible(gain, size):
    return 1 <= size <= MAX_WEIGHT and 1 <= gain <= MAX_GAIN and gain <= QUBIT_CHECKS * size


def better(first, second):
    """True if (gain, size) first outranks second: gain per qubit, then gain."""
    gain1, size1 = first
    gain2, size2 = second
    if gain1 * size2 != gain2 * size1:
        return gain1 * size2 > gain2 * size1
    return gain1 > gain2


def expected_rank(gain, size):
    """Rank by counting the feasible pairs that the pair outranks."""
    if not feasible(gain, size):
        return 0
    below = 0
    for other_size in range(1, MAX_WEIGHT + 1):
        for other_gain in range(1, MAX_GAIN + 1):
            if feasible(other_gain, other_size) and better((gain, size), (other_gain, other_size)):
                below += 1
    return below + 1


RANK_CACHE = {}


def rank_of(gain, size):
    key = (gain, size)
    if key not in RANK_CACHE:
        RANK_CACHE[key] = expected_rank(gain, size)
    return RANK_CACHE[key]


def check_score(pos, neg, check):
    """Score of one check: +1 when its bit is set in pos, -1 in neg, else 0."""
    if (pos >> check) & 1:
        if (neg >> check) & 1:
            raise ValueError(f"check {check} has both scores")
        return 1
    return -1 if (neg >> check) & 1 else 0


def single_shot(live, max_gens):
    """Score vectors of one syndrome: +1 where unsatisfied, -1 where satisfied."""
    return live, ~live & ((1 << max_gens) - 1)


def two_layer(newer, older, max_gens):
    """Score vectors of two syndrome layers: +1 where both are set, -1 where neither is."""
    return newer & older, ~(newer | older) & ((1 << max_gens) - 1)


def subset_scores(weight, slots, pos, neg):
    """Yield (mask, gain, size) of every valid subset with positive gain.

    The gain is the sum of the scores of the checks that the subset covers
    an odd number of times.
    """
    scores = [check_score(pos, neg, check) for _, check in slots]
    for subset in range(1, 1 << MAX_WEIGHT):
        if subset >> weight:
            continue
        gain = 0
        for (mask, _), value in zip(slots, scores):
            if bin(mask & subset).count("1") & 1:
                gain += value
        if gain > 0:
            yield subset, gain, bin(subset).count("1")


def score(word, pos, neg):
    """Return (rank, mask, optimal_masks) of the best subset of one generator.

    Subsets are compared by exact gain per qubit (cross-multiplied), then by
    gain, then by lower mask. rank is 0 and mask 0 when no subset qualifies.
    """
    weight, slots = unpack_adj(word)
    best = None
    optimal = []
    for subset, gain, size in subset_scores(weight, slots, pos, neg):
        pair = (gain, size)
        if best is None or better(pair, best):
            best = pair
            optimal = [subset]
        elif not better(best, pair):
            optimal.append(subset)
    if best is None:
        return 0, 0, []
    if not feasible(*best):
        raise ValueError(f"best pair {best} lies outside the rank table")
    assert Fraction(*best) > 0
    return rank_of(*best), optimal[0], optimal
