"""Selector unit tests against a Python model of the bucketed priority structure."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

GEN_W = 10
RANK_W = 7
MASK_W = 8
TOP_RANK = 120

# sel_done follows sel_start by this many cycles
SELECT_LATENCY = 4


class SelectorModel:
    """Each generator's best subset, keyed by generator index."""

    def __init__(self):
        self.entries = {}

    def update(self, gen, rank, mask):
        if rank == 0:
            self.entries.pop(gen, None)
        else:
            self.entries[gen] = (rank, mask)

    def clear(self):
        self.entries.clear()

    def empty(self):
        return not self.entries

    def select(self):
        """Highest rank, then lowest generator index."""
        if not self.entries:
            return None
        best = None
        for gen, (rank, mask) in self.entries.items():
            if best is None or rank > best[1] or (rank == best[1] and gen < best[0]):
                best = (gen, rank, mask)
        return best


class Harness:
    """Drives one cycle per step and checks every output against the model."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.engines = int(os.environ.get("NUM_ENGINES", "4"))
        self.max_gens = int(os.environ.get("MAX_GENS", "1024"))
        self.rng = random.Random(seed)
        self.model = SelectorModel()
        self.cycle = 0
        self.pending = set()
        self.empty_after = {}
        self.flushed_at = set()
        self.known_from = None
        self.quiet_until = -1
        self.selections = 0
        self.found = 0
        self.updates = 0

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        self.dut.rst_n.value = 0
        self.dut.clear.value = 0
        self.dut.sel_start.value = 0
        self.dut.upd_valid.value = 0
        self.dut.upd_gen.value = 0
        self.dut.upd_rank.value = 0
        self.dut.upd_mask.value = 0
        for _ in range(3):
            await self.step(reset=True)
        await self.step()

    def check_outputs(self):
        n = self.cycle
        dut = self.dut
        done = int(dut.sel_done.value)
        if n in self.pending:
            self.pending.discard(n)
            assert done == 1, f"cycle {n}: sel_done missing"
            expected = self.model.select()
            found = int(dut.sel_found.value)
            self.selections += 1
            if expected is None:
                assert found == 0, (
                    f"cycle {n}: found generator {int(dut.sel_gen.value)} in an empty selector"
                )
            else:
                self.found += 1
                got = (
                    int(dut.sel_gen.value),
                    int(dut.sel_rank.value),
                    int(dut.sel_mask.value),
                )
                assert found == 1, f"cycle {n}: nothing found, expected {expected}"
                assert got == expected, f"cycle {n}: selected {got}, expected {expected}"
        elif self.known_from is not None and n >= self.known_from:
            assert done == 0, f"cycle {n}: sel_done without sel_start"

        if self.known_from is not None and n >= self.known_from:
            if (n - 1) in self.flushed_at:
                expected_empty = True
            else:
                expected_empty = self.empty_after[n - 2]
            assert int(dut.empty.value) == int(expected_empty), (
                f"cycle {n}: empty is {int(dut.empty.value)}, expected {int(expected_empty)}"
            )

    async def step(self, updates=(), sel_start=False, clear=False, reset=False):
        """One cycle: check outputs, drive inputs, advance the model by one edge."""
        await FallingEdge(self.dut.clk)
        self.check_outputs()
        n = self.cycle

        if not reset:
            assert not (updates and n <= self.quiet_until), "test drove an update inside a selection"
        gens = [gen for gen, _, _ in updates]
        assert len(gens) == len(set(gens)) and len(updates) <= self.engines

        valid = gen_word = rank_word = mask_word = 0
        slots = self.rng.sample(range(self.engines), len(updates))
        for slot, (gen, rank, mask) in zip(slots, updates):
            valid |= 1 << slot
            gen_word |= gen << (GEN_W * slot)
            rank_word |= rank << (RANK_W * slot)
            mask_word |= mask << (MASK_W * slot)
        # Idle engines carry junk to show that upd_valid gates them
        for slot in range(self.engines):
            if not (valid >> slot) & 1:
                gen_word |= self.rng.randrange(1 << GEN_W) << (GEN_W * slot)
                rank_word |= self.rng.randrange(1 << RANK_W) << (RANK_W * slot)
                mask_word |= self.rng.randrange(1 << MASK_W) << (MASK_W * slot)
        self.dut.upd_valid.value = valid
        self.dut.upd_gen.value = gen_word
        self.dut.upd_rank.value = rank_word
        self.dut.upd_mask.value = mask_word
        self.dut.sel_start.value = int(sel_start)
        self.dut.clear.value = int(clear)
        self.dut.rst_n.value = 0 if reset else 1

        if reset:
            self.model.clear()
            self.pending.clear()
            self.flushed_at.add(n)
            self.quiet_until = -1
            if self.known_from is None:
                self.known_from = n + 2
        elif clear:
            self.model.clear()
            self.flushed_at.add(n)
        else:
            for gen, rank, mask in updates:
                self.model.update(gen, rank, mask)
                self.updates += 1
        if sel_start and not reset:
            self.pending.add(n + SELECT_LATENCY)
            self.quiet_until = max(self.quiet_until, n + SELECT_LATENCY - 1)
        self.empty_after[n] = self.model.empty()
        self.empty_after.pop(n - 4, None)
        self.cycle += 1

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def select(self, gap=0):
        """Start a selection and wait for its result."""
        for _ in range(gap):
            await self.step()
        await self.step(sel_start=True)
        for _ in range(SELECT_LATENCY):
            await self.step()

    def random_rank(self, hot_ranks):
        roll = self.rng.random()
        if roll < 0.25:
            return 0
        if roll < 0.65:
            return self.rng.choice(hot_ranks)
        return self.rng.randint(1, TOP_RANK)

    def random_updates(self, hot_ranks, density=0.7, gens=None):
        pool = gens if gens is not None else range(self.max_gens)
        count = sum(1 for _ in range(self.engines) if self.rng.random() < density)
        chosen = self.rng.sample(list(pool), min(count, len(pool)))
        return [(g, self.random_rank(hot_ranks), self.rng.randrange(1, 256)) for g in chosen]

    def report(self, name):
        self.dut._log.info(
            "%s: %d cycles, %d updates, %d selections (%d found), %d entries left",
            name,
            self.cycle,
            self.updates,
            self.selections,
            self.found,
            len(self.model.entries),
        )


def scale(harness, small, large):
    return small if harness.max_gens <= 256 else large


@cocotb.test()
async def random_update_stream(dut):
    """Random bursts of updates with selections in between."""
    harness = Harness(dut, seed=11)
    await harness.start()
    rounds = scale(harness, 400, 250)
    for round_index in range(rounds):
        hot_ranks = harness.rng.sample(range(1, TOP_RANK + 1), 3)
        if harness.rng.random() < 0.3:
            hot_ranks.append(TOP_RANK)
        pool = None
        if harness.rng.random() < 0.5:
            # Crowd a few generators so that entries are overwritten often
            pool = harness.rng.sample(range(harness.max_gens), 24)
        for _ in range(harness.rng.randint(1, 24)):
            if harness.rng.random() < 0.15:
                await harness.step()
            else:
                await harness.step(updates=harness.random_updates(hot_ranks, gens=pool))
        await harness.select(gap=harness.rng.choice([0, 0, 0, 1, 2, 5]))
        if harness.rng.random() < 0.2:
            # Two selections back to back
            await harness.step(sel_start=True)
            await harness.step(sel_start=True)
            await harness.idle(SELECT_LATENCY)
        if round_index % 50 == 0:
            harness.report(f"round {round_index}")
    harness.report("random_update_stream")


@cocotb.test()
async def exact_ties(dut):
    """Tied generators leave in index order, lowest first."""
    harness = Harness(dut, seed=23)
    await harness.start()
    rng = harness.rng
    for trial in range(scale(harness, 12, 6)):
        tied = rng.sample(range(harness.max_gens), min(harness.max_gens, rng.randint(2, 40)))
        top = rng.randint(2, TOP_RANK)
        others = [g for g in rng.sample(range(harness.max_gens), 30) if g not in tied]
        writes = [(g, top, rng.randrange(1, 256)) for g in tied]
        writes += [(g, rng.randint(1, top - 1), rng.randrange(1, 256)) for g in others]
        rng.shuffle(writes)
        while writes:
            batch = writes[: rng.randint(1, harness.engines)]
            writes = writes[len(batch) :]
            await harness.step(updates=batch)
        remaining = sorted(tied)
        while remaining:
            await harness.select()
            winner = remaining.pop(0)
            # Retire the winner as a commit and rescore would
            await harness.step(updates=[(winner, 0, 0)])
        await harness.select()
        for g in others:
            await harness.step(updates=[(g, 0, 0)])
        await harness.select()
        harness.report(f"ties trial {trial}")


@cocotb.test()
async def clear_behaviour(dut):
    """Clear empties in one cycle, drops updates beside it and cancels a selection."""
    harness = Harness(dut, seed=37)
    await harness.start()
    rng = harness.rng
    hot = [TOP_RANK, 60, 5]
    for offset in range(-1, SELECT_LATENCY + 1):
        for _ in range(rng.randint(3, 12)):
            await harness.step(updates=harness.random_updates(hot, density=1.0))
        if offset < 0:
            # Updates in the clear cycle are dropped
            await harness.step(updates=harness.random_updates(hot, density=1.0), clear=True)
            await harness.select()
        else:
            await harness.step(sel_start=True, clear=(offset == 0))
            for cycle in range(1, SELECT_LATENCY + 1):
                await harness.step(clear=(cycle == offset))
        # Updates right after a clear
        await harness.step(updates=harness.random_updates(hot, density=1.0))
        await harness.select()
        await harness.step(clear=True)
        await harness.idle(2)
        harness.report(f"clear at offset {offset}")


@cocotb.test()
async def reset_mid_stream(dut):
    """Reset in the middle of updates and selections, with inputs still moving."""
    harness = Harness(dut, seed=53)
    await harness.start()
    rng = harness.rng
    for trial in range(scale(harness, 40, 20)):
        hot = rng.sample(range(1, TOP_RANK + 1), 2)
        for _ in range(rng.randint(2, 30)):
            await harness.step(updates=harness.random_updates(hot))
        if rng.random() < 0.5:
            await harness.step(sel_start=True)
            for _ in range(rng.randint(0, SELECT_LATENCY - 1)):
                await harness.step()
        for _ in range(rng.randint(1, 3)):
            await harness.step(
                updates=harness.random_updates(hot), sel_start=rng.random() < 0.5, reset=True
            )
        # Inputs in the first cycle after reset are taken
        await harness.step(updates=harness.random_updates(hot, density=1.0))
        await harness.select()
    harness.report("reset_mid_stream")


@cocotb.test()
async def sweep_and_commit(dut):
    """Fill every generator in aligned groups, then alternate selections and rescoring."""
    harness = Harness(dut, seed=71)
    await harness.start()
    rng = harness.rng
    engines = harness.engines
    for base in range(0, harness.max_gens, engines):
        group = range(base, min(base + engines, harness.max_gens))
        await harness.step(
            updates=[(g, rng.choice([0, rng.randint(1, TOP_RANK)]), rng.randrange(1, 256)) for g in group]
        )
    await harness.select()
    for _ in range(scale(harness, 60, 40)):
        best = harness.model.select()
        neighbours = rng.sample(range(harness.max_gens), rng.randint(0, 36))
        if best is not None and best[0] not in neighbours:
            neighbours.append(best[0])
        rescored = [(g, rng.choice([0, rng.randint(1, TOP_RANK)]), rng.randrange(1, 256)) for g in neighbours]
        while rescored:
            batch = rescored[:engines]
            rescored = rescored[engines:]
            await harness.step(updates=batch)
        await harness.select()
    # Retire everything and expect an empty selector
    for base in range(0, harness.max_gens, engines):
        group = range(base, min(base + engines, harness.max_gens))
        await harness.step(updates=[(g, 0, 0) for g in group])
    await harness.idle(2)
    await harness.select()
    assert harness.model.empty()
    assert int(dut.empty.value) == 1
    harness.report("sweep_and_commit")
