# Scoring engine unit tests

import os
import random
from collections import Counter

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import score_model as model

LATENCY = 6
GEN_W = 10
TAG_W = 2
PROGRESS_EVERY = 500
SEED = int(os.environ.get("SCORE_SEED", "20261220"))
HAS_WINDOW = int(os.environ.get("SCORE_HAS_WINDOW", "1"))
MODES = ("single", "window", "free")


class Stimulus:
    """Random generators, syndromes and scores drawn from one seeded generator."""

    def __init__(self, seed, max_gens):
        self.rng = random.Random(seed)
        self.max_gens = max_gens

    def generator(self, weight=None, count=None):
        rng = self.rng
        if weight is None:
            weight = rng.randint(1, model.MAX_WEIGHT)
        limit = min(model.MAX_ADJ, model.QUBIT_CHECKS * weight, self.max_gens)
        if count is None:
            count = rng.randint(0, limit)
        checks = rng.sample(range(self.max_gens), count)
        degree = [0] * weight
        density = rng.choice((0.2, 0.4, 0.7))
        slots = []
        for check in checks:
            allowed = [qubit for qubit in range(weight) if degree[qubit] < model.QUBIT_CHECKS]
            if not allowed:
                break
            chosen = [qubit for qubit in allowed if rng.random() < density]
            if not chosen:
                chosen = [rng.choice(allowed)]
            mask = 0
            for qubit in chosen:
                mask |= 1 << qubit
                degree[qubit] += 1
            slots.append((mask, check))
        return model.pack_adj(weight, slots)

    def syndrome(self, kind=None):
        rng = self.rng
        if kind is None:
            kind = rng.choice(("sparse", "medium", "dense", "random"))
        if kind == "zero":
            return 0
        if kind == "ones":
            return (1 << self.max_gens) - 1
        if kind == "random":
            return rng.getrandbits(self.max_gens)
        density = {"sparse": 0.1, "medium": 0.3, "dense": 0.8}[kind]
        value = 0
        for check in range(self.max_gens):
            if rng.random() < density:
                value |= 1 << check
        return value

    def free_scores(self):
        """Disjoint +1 and -1 vectors with every check drawn from +1, 0 and -1."""
        rng = self.rng
        plus = rng.choice((0.1, 0.3, 0.5))
        minus = rng.choice((0.0, 0.2, 0.4))
        pos = 0
        neg = 0
        for check in range(self.max_gens):
            draw = rng.random()
            if draw < plus:
                pos |= 1 << check
            elif draw < plus + minus:
                neg |= 1 << check
        return pos, neg

    def scores(self, mode, kind=None):
        """Score vectors of one mode: one syndrome, two layers or free scores."""
        if mode == "single":
            return model.single_shot(self.syndrome(kind), self.max_gens)
        if mode == "window":
            return model.two_layer(self.syndrome(kind), self.syndrome(kind), self.max_gens)
        return self.free_scores()

    def vector(self, kind=None, mode="single"):
        vector = {
            "gen": self.rng.getrandbits(GEN_W),
            "tag": self.rng.getrandbits(TAG_W),
            "adj": self.generator(),
        }
        vector["pos"], vector["neg"] = self.scores(mode, kind)
        return vector

    def mixed_vector(self):
        return self.vector(mode=self.rng.choice(MODES))

    def tie_vector(self, mode="single"):
        """Draw until several subsets share the best gain and size."""
        while True:
            weight = self.rng.randint(2, model.MAX_WEIGHT)
            word = self.generator(weight=weight)
            pos, neg = self.scores(mode)
            rank, _, optimal = model.score(word, *expected_scores(pos, neg, self.max_gens))
            if rank and len(optimal) > 1:
                return {
                    "gen": self.rng.getrandbits(GEN_W),
                    "tag": self.rng.getrandbits(TAG_W),
                    "adj": word,
                    "pos": pos,
                    "neg": neg,
                }


def expected_scores(pos, neg, max_gens):
    """Scores that the engine must use: without the window every check is +1 or -1."""
    if HAS_WINDOW:
        return pos, neg
    return model.single_shot(pos, max_gens)


def has_zero_score(vector, max_gens):
    """True if a present check of the vector has score 0."""
    _, slots = model.unpack_adj(vector["adj"])
    pos, neg = expected_scores(vector["pos"], vector["neg"], max_gens)
    return any(model.check_score(pos, neg, check) == 0 for _, check in slots)


class Bench:
    """Drive one input per cycle and check every output cycle by cycle.

    Inputs are driven after the falling edge, so an input driven at falling
    edge n is due at falling edge n + LATENCY. A reset sampled at any rising
    edge while an item is in the pipeline drops that item.
    """

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.max_gens = len(dut.score_pos)
        self.cycle = 0
        self.pending = {}
        self.reset_edges = set()
        self.checked = 0
        self.dropped = 0
        self.stats = Counter()

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        self.idle_inputs()
        self.dut.rst_n.value = 0
        for _ in range(3):
            await self.step(reset=True)
        self.dut.rst_n.value = 1

    def idle_inputs(self):
        dut = self.dut
        dut.in_valid.value = 0
        dut.in_gen.value = self.rng.getrandbits(GEN_W)
        dut.in_tag.value = self.rng.getrandbits(TAG_W)
        dut.in_adj.value = self.rng.getrandbits(model.ADJ_W)
        dut.score_pos.value = self.rng.getrandbits(self.max_gens)
        dut.score_neg.value = self.rng.getrandbits(self.max_gens)

    def check_outputs(self):
        dut = self.dut
        due = self.pending.pop(self.cycle, None)
        if due is not None:
            sent_at = self.cycle - LATENCY
            if any(sent_at < edge <= self.cycle for edge in self.reset_edges):
                self.dropped += 1
                due = None
        valid = int(dut.out_valid.value)
        if due is None:
            assert valid == 0, f"cycle {self.cycle}: out_valid with nothing due"
            return
        assert valid == 1, f"cycle {self.cycle}: out_valid missing for generator {due['gen']}"
        got = (
            int(dut.out_gen.value),
            int(dut.out_tag.value),
            int(dut.out_rank.value),
            int(dut.out_mask.value),
        )
        want = (due["gen"], due["tag"], due["rank"], due["mask"])
        assert got == want, (
            f"cycle {self.cycle}: got gen/tag/rank/mask {got}, expected {want} "
            f"(adj {due['adj']:#x}, optimal masks {due['optimal']})"
        )
        self.checked += 1
        self.stats["rank zero" if due["rank"] == 0 else "rank positive"] += 1
        if len(due["optimal"]) > 1:
            self.stats["tie"] += 1
        if due["rank"] and has_zero_score(due, self.max_gens):
            self.stats["positive with score 0"] += 1

    async def step(self, vector=None, reset=False):
        """Advance one cycle, checking outputs and driving the next input."""
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        if self.cycle > 1 or not reset:
            self.check_outputs()
        dut = self.dut
        dut.rst_n.value = 0 if reset else 1
        if reset:
            self.reset_edges.add(self.cycle + 1)
        if vector is None:
            self.idle_inputs()
            return
        pos, neg = expected_scores(vector["pos"], vector["neg"], self.max_gens)
        rank, mask, optimal = model.score(vector["adj"], pos, neg)
        dut.in_valid.value = 1
        dut.in_gen.value = vector["gen"]
        dut.in_tag.value = vector["tag"]
        dut.in_adj.value = vector["adj"]
        dut.score_pos.value = vector["pos"]
        dut.score_neg.value = vector["neg"]
        self.pending[self.cycle + LATENCY] = dict(vector, rank=rank, mask=mask, optimal=optimal)

    async def drain(self):
        for _ in range(LATENCY + 2):
            await self.step()
        assert not self.pending, f"{len(self.pending)} results never checked"

    async def run(self, name, vectors, gap=0.0):
        """Send vectors with an idle cycle before each one with probability gap."""
        total = len(vectors)
        for index, vector in enumerate(vectors, start=1):
            while self.rng.random() < gap:
                await self.step()
            await self.step(vector)
            if index % PROGRESS_EVERY == 0 or index == total:
                self.dut._log.info(f"{name}: {index}/{total} sent, {self.checked} checked")
        await self.drain()


async def setup(dut, seed):
    stimulus = Stimulus(seed, len(dut.score_pos))
    dut._log.info(f"seed {seed}, {stimulus.max_gens} generators, window built {'in' if HAS_WINDOW else 'out'}")
    bench = Bench(dut, random.Random(seed + 1))
    await bench.start()
    return stimulus, bench


def report(bench, name, minimum):
    bench.dut._log.info(f"{name}: {bench.checked} results checked, {dict(bench.stats)}")
    assert bench.checked >= minimum, f"{name}: only {bench.checked} results checked"


@cocotb.test()
async def back_to_back_random(dut):
    """Random generators and single-shot syndromes, one input every cycle."""
    stimulus, bench = await setup(dut, SEED)
    vectors = [stimulus.vector() for _ in range(3000)]
    await bench.run("back-to-back", vectors)
    report(bench, "back-to-back", 3000)
    assert bench.stats["rank zero"] > 0 and bench.stats["rank positive"] > 1000


@cocotb.test()
async def window_random(dut):
    """Random generators scored on two layers, one input every cycle."""
    stimulus, bench = await setup(dut, SEED + 70)
    vectors = [stimulus.vector(mode="window") for _ in range(2000)]
    vectors += [stimulus.vector(mode="free") for _ in range(1000)]
    await bench.run("two layers", vectors)
    report(bench, "two layers", 3000)
    assert bench.stats["rank zero"] > 0 and bench.stats["rank positive"] > 500
    if HAS_WINDOW:
        assert bench.stats["positive with score 0"] > 200, "too few results with checks of score 0"


@cocotb.test()
async def gapped_random(dut):
    """Random generators of every mode with idle cycles of random inputs between them."""
    stimulus, bench = await setup(dut, SEED + 10)
    vectors = [stimulus.mixed_vector() for _ in range(1500)]
    await bench.run("gapped", vectors, gap=0.4)
    report(bench, "gapped", 1500)


@cocotb.test()
async def uniform_syndromes(dut):
    """All-zero and all-ones syndromes, which give no gain and full gain."""
    stimulus, bench = await setup(dut, SEED + 20)
    zero = [stimulus.vector("zero") for _ in range(300)]
    ones = [stimulus.vector("ones") for _ in range(300)]
    await bench.run("all-zero", zero)
    assert bench.stats["rank positive"] == 0, "a zero syndrome gave a positive rank"
    await bench.run("all-ones", ones)
    report(bench, "uniform", 600)


@cocotb.test()
async def uniform_scores(dut):
    """Every check at score 0, at -1 or with an empty older layer, which give no gain.

    All checks at +1 then give the full gain.
    """
    stimulus, bench = await setup(dut, SEED + 80)
    everything = (1 << stimulus.max_gens) - 1
    level = []
    for pos, neg in ((0, 0), (0, everything)):
        for _ in range(200):
            vector = stimulus.vector()
            vector["pos"], vector["neg"] = pos, neg
            level.append(vector)
    first_round = []
    for _ in range(200):
        vector = stimulus.vector()
        vector["pos"], vector["neg"] = model.two_layer(stimulus.syndrome(), 0, stimulus.max_gens)
        first_round.append(vector)
    plus = []
    for _ in range(200):
        vector = stimulus.vector()
        vector["pos"], vector["neg"] = everything, 0
        plus.append(vector)
    await bench.run("score 0 and -1", level)
    await bench.run("empty older layer", first_round)
    assert bench.stats["rank positive"] == 0, "no check at +1 gave a positive rank"
    await bench.run("all +1", plus)
    report(bench, "uniform scores", 800)
    assert bench.stats["rank positive"] > 150


@cocotb.test()
async def exact_ties(dut):
    """Several subsets share the best gain and size, so the lowest mask wins."""
    stimulus, bench = await setup(dut, SEED + 30)
    max_gens = stimulus.max_gens
    directed = [
        # Two single qubits, each with two unsatisfied checks
        {"gen": 1, "tag": 1, "adj": model.pack_adj(2, [(1, 5), (2, 6), (3, 7)]), "live": 0xE0},
        # Three qubits on a ring of unsatisfied checks, with qubit 0 also in a
        # satisfied check, so that masks 2 and 4 tie ahead of mask 1
        {
            "gen": 2,
            "tag": 2,
            "adj": model.pack_adj(3, [(3, 40), (6, 41), (5, 42), (1, 43)]),
            "live": 0x7 << 40,
        },
    ]
    for vector in directed:
        vector["pos"], vector["neg"] = model.single_shot(vector.pop("live"), max_gens)
    if HAS_WINDOW:
        # Both qubits share a check at +1 and have one check at 0 each, so
        # masks 1 and 2 tie at gain 1 and the pair gains nothing
        directed.append({
            "gen": 3,
            "tag": 3,
            "adj": model.pack_adj(2, [(3, 8), (1, 9), (2, 10)]),
            "pos": 1 << 8,
            "neg": 0,
        })
        # As above, with qubit 1 on a check at -1 and another at +1 instead
        directed.append({
            "gen": 4,
            "tag": 0,
            "adj": model.pack_adj(2, [(3, 20), (2, 21), (2, 22)]),
            "pos": (1 << 20) | (1 << 22),
            "neg": 1 << 21,
        })
    for vector in directed:
        _, _, optimal = model.score(vector["adj"], vector["pos"], vector["neg"])
        assert len(optimal) > 1, f"directed tie of generator {vector['gen']} has one optimal subset"
    vectors = directed + [stimulus.tie_vector(MODES[index % 3]) for index in range(800)]
    await bench.run("ties", vectors, gap=0.1)
    report(bench, "ties", len(vectors))
    assert bench.stats["tie"] == len(vectors)


@cocotb.test()
async def extreme_generators(dut):
    """Generators with no checks, sixteen checks, weight 1 and weight 8, in every mode."""
    stimulus, bench = await setup(dut, SEED + 40)
    vectors = []
    for index in range(200):
        for weight, count in ((1, 0), (8, 0), (1, 8), (8, 16), (4, 16), (2, 16)):
            vector = stimulus.vector(mode=MODES[index % 3])
            vector["adj"] = stimulus.generator(weight=weight, count=count)
            vectors.append(vector)
    await bench.run("extremes", vectors)
    report(bench, "extremes", len(vectors))


@cocotb.test()
async def absent_slots_ignored(dut):
    """Nonzero slots past the count change nothing, whatever their checks score."""
    stimulus, bench = await setup(dut, SEED + 50)
    vectors = []
    for index in range(500):
        vector = stimulus.vector()
        weight, slots = model.unpack_adj(vector["adj"])
        rng = stimulus.rng
        absent = [
            (rng.randrange(1, 1 << model.MASK_W), rng.randrange(stimulus.max_gens))
            for _ in range(model.MAX_ADJ - len(slots))
        ]
        vector["adj"] = model.pack_adj(weight, slots, absent=absent)
        if index % 2:
            vector["pos"], vector["neg"] = stimulus.free_scores()
        else:
            vector["pos"], vector["neg"] = model.single_shot(stimulus.syndrome("ones"), stimulus.max_gens)
        vectors.append(vector)
    await bench.run("absent slots", vectors)
    report(bench, "absent slots", 500)


@cocotb.test()
async def reset_mid_stream(dut):
    """Resets of one to four cycles while the pipeline is full.

    Inputs keep arriving during reset and in the first cycle after it, and
    every result whose flight crossed a reset edge must be dropped.
    """
    stimulus, bench = await setup(dut, SEED + 60)
    rng = stimulus.rng
    sent = 0
    for burst in range(12):
        vectors = [stimulus.mixed_vector() for _ in range(rng.randint(3, 120))]
        for vector in vectors:
            await bench.step(vector)
        sent += len(vectors)
        for _ in range(rng.randint(1, 4)):
            await bench.step(stimulus.mixed_vector(), reset=True)
        dut._log.info(f"reset {burst + 1}/12 after {sent} inputs, {bench.checked} checked, "
                      f"{bench.dropped} dropped")
    await bench.run("after reset", [stimulus.mixed_vector() for _ in range(100)])
    report(bench, "reset", 100)
    assert bench.dropped > 0, "no result was in flight at a reset"
