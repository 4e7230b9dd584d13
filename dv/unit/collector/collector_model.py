"""Check-to-generator table and epoch content for the collector tests."""

import random

GEN_W = 10
CHECK_W = 10
COUNT_W = 5
MAX_CHECK_GENS = 16
CHANGED_SLOTS = 16
TABLE_ENTRIES = 1 << CHECK_W
SET_ENTRIES = 256

# Fewest distinct generators for which the set may fill: one insert finds
# both candidate buckets full only when they already hold four each, which
# needs at least four generators placed before it.
MIN_OVERFLOW_GENS = 5


def bank_of(gen):
    return (gen & 7) ^ ((gen >> 3) & 7) ^ ((gen >> 6) & 7) ^ ((gen >> 9) & 1)


class CheckTable:
    """Check-to-generator entries for every 10-bit check index."""

    def __init__(self, rng, garbage_slots=True):
        self.rng = rng
        self.garbage_slots = garbage_slots
        self.gens = [[] for _ in range(TABLE_ENTRIES)]
        self.padding = [[rng.getrandbits(GEN_W) for _ in range(MAX_CHECK_GENS)] for _ in range(TABLE_ENTRIES)]

    def set_entry(self, check, gens):
        if len(gens) > MAX_CHECK_GENS:
            raise ValueError(f"check {check} lists {len(gens)} generators")
        self.gens[check] = [int(gen) for gen in gens]

    def fill_random(self, pool, max_count=MAX_CHECK_GENS, duplicates=0.05, checks=range(TABLE_ENTRIES)):
        """Random entries drawn from pool, with some repeats inside an entry."""
        for check in checks:
            count = self.rng.randint(0, max_count)
            entry = []
            for _ in range(count):
                if entry and self.rng.random() < duplicates:
                    entry.append(self.rng.choice(entry))
                else:
                    entry.append(self.rng.choice(pool))
            self.gens[check] = entry

    def word(self, check):
        """Entry as read from the table: count in bits 4:0, slot k at 5 + 10k."""
        gens = self.gens[check]
        value = len(gens)
        for slot in range(MAX_CHECK_GENS):
            if slot < len(gens):
                gen = gens[slot]
            elif self.garbage_slots:
                gen = self.padding[check][slot]
            else:
                gen = 0
            value |= (gen & ((1 << GEN_W) - 1)) << (COUNT_W + GEN_W * slot)
        return value


def walk_of_first(live, num_checks):
    return [check for check in range(num_checks) if (live >> check) & 1]


def walk_of_changed(changed, num_checks):
    """Checks of a changed list (slot, check) that lie below num_checks."""
    return [check for check in changed if check < num_checks]


def listed_generators(table, walk):
    """Every generator index named by the walked checks, in range or not."""
    return {gen for check in walk for gen in table.gens[check]}


def epoch_generators(table, walk, num_gens):
    """Generators the epoch must dispatch when the set does not fill."""
    return {gen for gen in listed_generators(table, walk) if gen < num_gens}


def pack_changed(checks, rng, slots=None):
    """Changed list on the 16 slots: values, mask and the valid checks in slot order."""
    if slots is None:
        slots = sorted(rng.sample(range(CHANGED_SLOTS), len(checks)))
    value = 0
    mask = 0
    for slot in range(CHANGED_SLOTS):
        value |= rng.getrandbits(CHECK_W) << (CHECK_W * slot)
    for slot, check in zip(slots, checks):
        value &= ~(((1 << CHECK_W) - 1) << (CHECK_W * slot))
        value |= check << (CHECK_W * slot)
        mask |= 1 << slot
    return value, mask


def random_live(rng, width, ones):
    bits = rng.sample(range(width), min(ones, width))
    value = 0
    for bit in bits:
        value |= 1 << bit
    return value


def new_rng(seed):
    return random.Random(seed)


# Hash set geometry and the two candidate buckets of a generator
BUCKETS = 64
WAYS = 4


def hash_first(gen):
    return (gen & 0x3F) ^ ((((gen >> 6) & 7) << 3) | ((gen >> 7) & 7))


def hash_second(gen):
    return ((gen >> 4) & 0x3F) ^ (((gen & 3) << 4) | (gen & 0xF))


def candidates(gen):
    return hash_first(gen), hash_second(gen)
