"""Collector unit tests against an independent model of each epoch."""

import os
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from collector_model import (
    BUCKETS,
    CHANGED_SLOTS,
    CHECK_W,
    GEN_W,
    MIN_OVERFLOW_GENS,
    SET_ENTRIES,
    WAYS,
    CheckTable,
    bank_of,
    candidates,
    epoch_generators,
    listed_generators,
    new_rng,
    pack_changed,
    random_live,
    walk_of_changed,
    walk_of_first,
)

GEN_MASK = (1 << GEN_W) - 1
C2G_W = 5 + 16 * GEN_W
IDLE_LIMIT = 200
PROBLEM_LIMIT = 20


@dataclass
class Epoch:
    number: int
    first: bool
    walk: list
    num_gens: int
    num_checks: int
    expected: set
    listed: set
    start: int
    walk_set: set = field(default_factory=set)
    dispatched: dict = field(default_factory=dict)
    overflow: int = None
    done: int = None
    aborted: int = None

    @property
    def running(self):
        return self.done is None and self.aborted is None


class Bench:
    """One cycle per step: drive after the rising edge, check at the falling edge."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.log = dut._log
        try:
            self.max_gens = int(os.environ["COLLECTOR_MAX_GENS"])
            self.engines = int(os.environ["COLLECTOR_ENGINES"])
        except KeyError as missing:
            raise AssertionError(f"{missing} not set, run the tests through dv/unit/collector/run.py") from None
        self.rng = new_rng(seed)
        self.table = CheckTable(self.rng)
        self.num_gens = self.max_gens
        self.num_checks = self.max_gens
        self.live = 0
        self.hold_probability = 0.0
        self.hold_burst = 1.0
        self.holding = False
        self.cycle = 0
        self.epochs = []
        self.epoch = None
        self.pending_changed = None
        self.prev_reads = [None] * self.engines
        self.prev_abort = False
        self.prev_overflow = False
        self.c2g_pending = None
        self.problems = []
        self.written = {}
        self.busy = 0
        self.set_monitor = None
        self.prev_clear = True

    # Bring-up

    async def start(self):
        # Hold reset and the pulses low before the first edge, so that a
        # test that failed before this one leaves no pulse standing
        for name in ("rst_n", "epoch_start", "abort", "changed_valid", "adj_hold"):
            if hasattr(self.dut, name):
                getattr(self.dut, name).value = 0
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        handles = {}
        missing = []
        for name in (
            "rst_n", "num_gens", "num_checks", "epoch_start", "epoch_first", "abort", "live",
            "changed_valid", "changed_checks", "changed_mask", "c2g_rd_en", "c2g_rd_index",
            "c2g_rd_data", "adj_hold", "adj_rd_en", "adj_rd_index", "disp_valid", "disp_gen",
            "busy", "done", "overflow",
        ):
            try:
                handles[name] = getattr(self.dut, name)
            except AttributeError:
                missing.append(name)
        if missing:
            raise AssertionError(f"bol_collector has no port {', '.join(missing)}")
        self.port = handles
        for _ in range(3):
            await self.step(reset=True)
        await self.step()

    def drive(self, name, value):
        # Skip unchanged writes, the wide ones cost time
        if self.written.get(name) != value:
            self.port[name].value = value
            self.written[name] = value

    def problem(self, text):
        message = f"cycle {self.cycle}: {text}"
        self.log.error(message)
        self.problems.append(message)
        if len(self.problems) >= PROBLEM_LIMIT:
            raise AssertionError(f"{len(self.problems)} problems, first: " + "; ".join(self.problems[:5]))

    def finish(self, name):
        if self.problems:
            raise AssertionError(f"{name}: {len(self.problems)} problems: " + "; ".join(self.problems[:8]))
        done = [epoch for epoch in self.epochs if epoch.done is not None]
        filled = [epoch for epoch in done if epoch.overflow is not None]
        aborted = sum(1 for epoch in self.epochs if epoch.aborted is not None)
        dispatched = sum(len(epoch.dispatched) for epoch in done)
        self.log.info(
            "%s: %d epochs finished, %d filled the set, %d aborted, %d generators dispatched",
            name, len(done), len(filled), aborted, dispatched,
        )
        if filled:
            lengths = [epoch.done - epoch.overflow for epoch in filled]
            rates = [len(epoch.dispatched) / max(1, epoch.done - epoch.start) for epoch in filled]
            self.log.info(
                "%s: overflow to done %d to %d cycles, %.2f to %.2f generators per cycle over a filled epoch",
                name, min(lengths), max(lengths), min(rates), max(rates),
            )

    # Geometry and stimulus knobs

    def set_geometry(self, num_gens, num_checks):
        if self.epoch is not None and self.epoch.running:
            raise RuntimeError("geometry changed inside an epoch")
        self.num_gens = num_gens
        self.num_checks = num_checks

    def next_hold(self):
        if self.hold_probability <= 0:
            return 0
        if self.holding:
            self.holding = self.rng.random() >= 1.0 / self.hold_burst
        else:
            start = self.hold_probability / (self.hold_burst * (1 - self.hold_probability) + 1e-9)
            self.holding = self.rng.random() < min(1.0, start)
        return int(self.holding)

    # One cycle

    async def step(self, epoch_start=False, epoch_first=False, abort=False, changed=None, reset=False):
        rng = self.rng
        await RisingEdge(self.dut.clk)
        self.cycle += 1

        # Drive this cycle's inputs
        self.drive("rst_n", 0 if reset else 1)
        # Geometry changes only while the collector is idle
        if epoch_start or not self.busy:
            self.drive("num_gens", self.num_gens)
            self.drive("num_checks", self.num_checks)
        self.drive("live", self.live)
        self.drive("epoch_start", int(epoch_start))
        self.drive("epoch_first", int(epoch_first) if epoch_start else rng.getrandbits(1))
        self.drive("abort", int(abort))
        if changed is not None:
            value, mask = changed
            self.drive("changed_valid", 1)
            self.drive("changed_checks", value)
            self.drive("changed_mask", mask)
        else:
            self.drive("changed_valid", 0)
            self.drive("changed_checks", rng.getrandbits(CHANGED_SLOTS * CHECK_W))
            self.drive("changed_mask", rng.getrandbits(CHANGED_SLOTS))
        if self.c2g_pending is not None:
            self.drive("c2g_rd_data", self.table.word(self.c2g_pending))
        else:
            self.drive("c2g_rd_data", rng.getrandbits(C2G_W))
        hold = self.next_hold()
        self.drive("adj_hold", hold)

        await FallingEdge(self.dut.clk)
        if reset:
            self.reset_state()
            self.prev_clear = True
            return
        self.check_cycle(epoch_start, epoch_first, abort, changed, hold)
        if self.set_monitor is not None:
            self.set_monitor.sample(self, abort)
        self.prev_clear = epoch_start or abort

    def reset_state(self):
        if self.epoch is not None and self.epoch.running:
            self.epoch.aborted = self.cycle
        self.epoch = None
        self.pending_changed = None
        self.prev_reads = [None] * self.engines
        self.prev_abort = False
        self.prev_overflow = False
        self.c2g_pending = None

    def check_cycle(self, epoch_start, epoch_first, abort, changed, hold):
        port = self.port
        engines = self.engines
        c2g_en = int(port["c2g_rd_en"].value)
        c2g_index = int(port["c2g_rd_index"].value)
        read_en = int(port["adj_rd_en"].value)
        read_index = int(port["adj_rd_index"].value)
        disp_valid = int(port["disp_valid"].value)
        disp_gen = int(port["disp_gen"].value)
        self.busy = int(port["busy"].value)
        done = int(port["done"].value)
        overflow = int(port["overflow"].value)

        # Changed list, then the epoch it belongs to
        if changed is not None:
            value, mask = changed
            checks = [(value >> (CHECK_W * slot)) & ((1 << CHECK_W) - 1)
                      for slot in range(CHANGED_SLOTS) if (mask >> slot) & 1]
            self.pending_changed = checks
        if epoch_start:
            self.open_epoch(epoch_first)
        epoch = self.epoch

        # Dispatches follow the reads of the cycle before
        dispatches = []
        for engine in range(engines):
            valid = (disp_valid >> engine) & 1
            gen = (disp_gen >> (GEN_W * engine)) & GEN_MASK
            read = self.prev_reads[engine]
            if self.prev_abort and valid:
                self.problem(f"port {engine} dispatched generator {gen} in the cycle after abort")
            if valid and read is None:
                self.problem(f"port {engine} dispatched generator {gen} without a read in the cycle before")
            elif read is not None and not valid:
                self.problem(f"port {engine} read generator {read} but dispatched nothing in the next cycle")
            elif valid and gen != read:
                self.problem(f"port {engine} read generator {read} but dispatched {gen}")
            if valid:
                dispatches.append(gen)
        for gen in dispatches:
            self.record_dispatch(epoch, gen)

        # Reads of this cycle
        reads = [None] * engines
        banks = {}
        for engine in range(engines):
            if (read_en >> engine) & 1:
                gen = (read_index >> (GEN_W * engine)) & GEN_MASK
                reads[engine] = gen
                if hold:
                    self.problem(f"port {engine} read generator {gen} while adj_hold is high")
                bank = bank_of(gen)
                if bank in banks:
                    self.problem(
                        f"ports {banks[bank][0]} and {engine} read generators {banks[bank][1]} and {gen}, "
                        f"both in bank {bank}"
                    )
                banks[bank] = (engine, gen)
                if abort:
                    self.problem(f"port {engine} read generator {gen} in the abort cycle, "
                                 "so its dispatch would follow the abort")
                if epoch is None or not epoch.running:
                    self.problem(f"port {engine} read generator {gen} outside an epoch")
        self.prev_reads = reads

        # Check-to-generator reads name walked checks only. A read or an
        # overflow in the cycle after an abort may still come from the
        # aborted walk, and is not counted against the next epoch.
        self.c2g_pending = None
        if c2g_en:
            self.c2g_pending = c2g_index
            if epoch is None or not epoch.running:
                if not self.prev_abort:
                    self.problem(f"check {c2g_index} read outside an epoch")
            elif c2g_index not in epoch.walk_set:
                if c2g_index >= epoch.num_checks:
                    self.problem(f"check {c2g_index} read, at or above num_checks {epoch.num_checks}")
                else:
                    self.problem(f"check {c2g_index} read, not in the walk of epoch {epoch.number}")

        # Overflow pulse
        if overflow:
            if self.prev_overflow:
                self.problem("overflow high for more than one cycle")
            elif epoch is None or not epoch.running:
                if not self.prev_abort:
                    self.problem("overflow outside an epoch")
            elif epoch.overflow is not None:
                self.problem(f"second overflow in epoch {epoch.number}")
            else:
                epoch.overflow = self.cycle
                if len(epoch.listed) < MIN_OVERFLOW_GENS:
                    self.problem(
                        f"overflow in epoch {epoch.number}, which names only {len(epoch.listed)} generators"
                    )
        self.prev_overflow = bool(overflow)

        # Done pulse closes the epoch
        if done:
            if epoch is None or epoch.done is not None:
                self.problem("done outside an epoch")
            elif epoch.aborted is not None:
                self.problem(f"done after the abort of epoch {epoch.number}")
            else:
                if dispatches:
                    self.problem(f"done in the cycle of a dispatch in epoch {epoch.number}")
                epoch.done = self.cycle
                self.close_epoch(epoch)
                if self.set_monitor is not None:
                    self.set_monitor.check_done(self, epoch)

        # Abort ends the epoch at this cycle
        if abort and epoch is not None and epoch.running:
            epoch.aborted = self.cycle
        self.prev_abort = bool(abort)

    def open_epoch(self, first):
        if self.epoch is not None and self.epoch.running:
            raise RuntimeError("bench error: epoch_start inside an epoch")
        if first:
            walk = walk_of_first(self.live, self.num_checks)
        else:
            if self.pending_changed is None:
                raise RuntimeError("bench error: epoch without a changed list")
            walk = walk_of_changed(self.pending_changed, self.num_checks)
        self.pending_changed = None
        epoch = Epoch(
            number=len(self.epochs),
            first=first,
            walk=walk,
            num_gens=self.num_gens,
            num_checks=self.num_checks,
            expected=epoch_generators(self.table, walk, self.num_gens),
            listed=listed_generators(self.table, walk),
            start=self.cycle,
            walk_set=set(walk),
        )
        self.epochs.append(epoch)
        self.epoch = epoch

    def record_dispatch(self, epoch, gen):
        if epoch is None:
            self.problem(f"generator {gen} dispatched before any epoch")
            return
        if epoch.aborted is not None:
            self.problem(f"generator {gen} dispatched after the abort of epoch {epoch.number}")
            return
        if epoch.done is not None:
            self.problem(f"generator {gen} dispatched after done of epoch {epoch.number}")
            return
        if gen >= epoch.num_gens:
            self.problem(f"generator {gen} dispatched, at or above num_gens {epoch.num_gens}")
        if gen in epoch.dispatched:
            self.problem(f"generator {gen} dispatched twice in epoch {epoch.number}")
        epoch.dispatched[gen] = self.cycle

    def close_epoch(self, epoch):
        got = set(epoch.dispatched)
        if epoch.overflow is not None:
            want = set(range(epoch.num_gens))
            kind = "filled epoch"
        else:
            want = epoch.expected
            kind = "epoch"
            if len(epoch.expected) > SET_ENTRIES:
                self.problem(
                    f"epoch {epoch.number} holds {len(epoch.expected)} generators but the set did not fill"
                )
        if got != want:
            missing = sorted(want - got)
            extra = sorted(got - want)
            self.problem(
                f"{kind} {epoch.number} ({'first' if epoch.first else 'changed'}, {len(epoch.walk)} checks): "
                f"{len(missing)} generators missing {missing[:8]}, {len(extra)} extra {extra[:8]}"
            )

    # Epoch sequences

    def epoch_limit(self, walk_length):
        sweep = 4 * self.num_gens / self.engines + 64
        hold = max(0.05, 1.0 - self.hold_probability)
        return int(300 + 24 * walk_length + sweep / hold)

    async def wait_idle(self):
        for _ in range(IDLE_LIMIT):
            if not self.busy:
                return
            await self.step()
        self.problem(f"busy still high {IDLE_LIMIT} cycles after the last epoch ended")
        await self.recover()

    async def recover(self):
        for _ in range(2):
            await self.step(reset=True)
        await self.step()

    async def send_changed(self, checks, slots=None):
        await self.step(changed=pack_changed(checks, self.rng, slots))

    async def run_epoch(
        self,
        first=False,
        changed=None,
        changed_lead=0,
        slots=None,
        next_changed=None,
        abort_after=None,
        abort_after_overflow=None,
        gap=0,
    ):
        """Run one epoch to done or abort and return it.

        changed is this epoch's list, sent with epoch_start or changed_lead
        cycles earlier. next_changed is sent while this epoch runs.
        """
        await self.wait_idle()
        for _ in range(gap):
            await self.step()
        packed = None
        if changed is not None:
            packed = pack_changed(changed, self.rng, slots)
            if changed_lead:
                await self.step(changed=packed)
                for _ in range(changed_lead - 1):
                    await self.step()
                packed = None
        await self.step(epoch_start=True, epoch_first=first, changed=packed)
        epoch = self.epoch
        limit = self.epoch_limit(len(epoch.walk))
        inject_at = None
        if next_changed is not None:
            inject_at = self.rng.randint(1, max(1, min(limit // 4, 40)))
        count = 0
        while epoch.running:
            count += 1
            if count > limit:
                self.problem(
                    f"epoch {epoch.number} ({len(epoch.walk)} checks, {len(epoch.expected)} generators) "
                    f"not done after {limit} cycles, {len(epoch.dispatched)} dispatched"
                )
                await self.recover()
                return epoch
            abort = False
            if abort_after is not None and count == abort_after:
                abort = True
            if (
                abort_after_overflow is not None
                and epoch.overflow is not None
                and self.cycle - epoch.overflow == abort_after_overflow
            ):
                abort = True
            packed_next = None
            if inject_at is not None and count == inject_at:
                packed_next = pack_changed(next_changed, self.rng)
                inject_at = None
            await self.step(abort=abort, changed=packed_next)
        if inject_at is not None:
            await self.step(changed=pack_changed(next_changed, self.rng))
        if epoch.aborted is not None:
            # Quiet cycles after the abort, checked for dispatches
            for _ in range(self.rng.randint(1, 12)):
                await self.step()
        return epoch


class SetMonitor:
    """Watches the hash set's rows and its probe stages from inside the collector.

    Every cycle the rows are read back. An entry leaves only by a clear and
    enters only while an epoch runs, no generator sits twice, and each sits
    in one of its own buckets. At done,
    an epoch whose set did not fill holds exactly the dispatched generators.
    The counters record how often each probe hazard was met.
    """

    def __init__(self, bench):
        self.set = bench.dut.u_hash_set
        self.probes = 8 if bench.max_gens >= 64 else 4
        self.index_w = max(1, (bench.max_gens - 1).bit_length())
        self.entries = {}
        self.prev_running = False
        self.prev_loaded = set()
        self.prev_written = set()
        self.back_to_back = 0
        self.bucket_back_to_back = 0
        self.full_with_forward = 0
        self.full_forward_into_lane = 0
        self.clear_with_read = 0
        self.clear_with_grant = 0

    def read_entries(self):
        valid = int(self.set.valid_rows.value)
        gens = int(self.set.gen_rows.value)
        mask = (1 << self.index_w) - 1
        entries = {}
        for slot in range(BUCKETS * WAYS):
            if (valid >> slot) & 1:
                entries[(slot // WAYS, slot % WAYS)] = (gens >> (slot * self.index_w)) & mask
        return entries

    def vector(self, valid_name, gen_name, lanes=None):
        valid = int(getattr(self.set, valid_name).value) if lanes is None else lanes
        gens = int(getattr(self.set, gen_name).value)
        return [(gens >> (lane * GEN_W)) & GEN_MASK for lane in range(self.probes) if (valid >> lane) & 1]

    def sample(self, bench, abort):
        entries = self.read_entries()

        # Entries stay until a clear, at most one copy of each
        if bench.prev_clear:
            if entries:
                bench.problem(f"hash set holds {len(entries)} entries in the cycle after a clear")
        else:
            for place, gen in self.entries.items():
                if entries.get(place) != gen:
                    bench.problem(f"generator {gen} left bucket {place[0]} way {place[1]} without a clear")
            # Between a clear and the next epoch the set stays empty. The
            # rows show the writes of the cycle before, so that cycle's
            # epoch is the one that may have added them.
            if not self.prev_running:
                for place, gen in entries.items():
                    if place not in self.entries:
                        bench.problem(f"generator {gen} entered bucket {place[0]} outside an epoch")
        seen = {}
        for (bucket, way), gen in entries.items():
            if bucket not in candidates(gen):
                bench.problem(f"generator {gen} sits in bucket {bucket}, not one of its own")
            if gen in seen:
                bench.problem(f"generator {gen} sits in the set twice, {seen[gen]} and {(bucket, way)}")
            seen[gen] = (bucket, way)

        # One generator loaded in two consecutive cycles, absent at the first
        ready = int(self.set.probe_ready.value)
        insert = int(self.set.probe_insert.value)
        loaded = set(self.vector("probe_valid", "probe_gen")) if ready and insert else set()
        stored = set(self.entries.values())
        self.back_to_back += len(loaded & (self.prev_loaded - stored))
        self.prev_loaded = loaded if not abort else set()

        # One bucket written in consecutive cycles, the second write its fourth entry
        ways = int(self.set.write_ways.value)
        written = {bucket for bucket in range(BUCKETS) if (ways >> (bucket * WAYS)) & ((1 << WAYS) - 1)}
        for bucket in written & self.prev_written:
            if sum(1 for (row, _) in entries if row == bucket) == WAYS - 1:
                self.bucket_back_to_back += 1
        self.prev_written = written

        # Set fill while the last grant's writes are still forwarded
        if int(self.set.result_full.value):
            forward = int(self.set.forward_valid_reg.value)
            if forward:
                self.full_with_forward += 1
                hits = int(self.set.forward_first_hit_reg.value) | int(self.set.forward_second_hit_reg.value)
                full_lanes = int(self.set.stage_lanes_reg.value) & int(self.set.both_full.value) & \
                    ~int(self.set.stored.value) & ~int(self.set.repeated.value)
                lane_mask = (1 << self.probes) - 1
                if any((full_lanes >> lane) & 1 and (hits >> (lane * self.probes)) & lane_mask
                       for lane in range(self.probes)):
                    self.full_forward_into_lane += 1

        # Clear in a cycle that loads a probe or grants one
        if abort:
            self.clear_with_read += bool(ready and int(self.set.probe_valid.value))
            self.clear_with_grant += int(self.set.stage_valid_reg.value)
        self.entries = entries
        self.prev_running = bench.epoch is not None and bench.epoch.running

    def check_done(self, bench, epoch):
        content = list(self.read_entries().values())
        if len(content) != len(set(content)):
            bench.problem(f"epoch {epoch.number} ends with a generator twice in the set")
        if epoch.overflow is None and set(content) != set(epoch.dispatched):
            bench.problem(
                f"epoch {epoch.number}: set holds {len(content)} generators, {len(epoch.dispatched)} dispatched, "
                f"{sorted(set(epoch.dispatched) - set(content))[:8]} dispatched but not in the set"
            )
        if epoch.overflow is not None and not set(content) <= set(epoch.dispatched):
            bench.problem(f"filled epoch {epoch.number}: a generator in the set was never dispatched")



# Stimulus helpers


def random_checks(bench, length, limit=None):
    limit = bench.num_checks if limit is None else limit
    return [bench.rng.randrange(limit) for _ in range(length)]


def fresh_table(bench, pool=None, max_count=16, duplicates=0.05, garbage=True):
    bench.table = CheckTable(bench.rng, garbage_slots=garbage)
    pool = list(range(bench.num_gens)) if pool is None else list(pool)
    bench.table.fill_random(pool, max_count=max_count, duplicates=duplicates)


def distinct_table(bench, checks, per_check, start=0):
    """Each listed check names per_check generators that no other check names."""
    gen = start
    for check in checks:
        bench.table.set_entry(check, [(gen + k) % bench.num_gens for k in range(per_check)])
        gen += per_check


def live_of(checks):
    value = 0
    for check in checks:
        value |= 1 << check
    return value


def dense_live(bench, extra=0):
    """Live bits whose checks name more generators than the set holds.

    Checks are added in random order until SET_ENTRIES + 1 + extra generators
    below num_gens are named. Entries with room take missing generators when
    the table is too sparse.
    """
    rng = bench.rng
    target = min(bench.num_gens, SET_ENTRIES + 1 + extra)
    chosen = []
    seen = set()
    for check in rng.sample(range(bench.num_checks), bench.num_checks):
        if len(seen) >= target:
            break
        chosen.append(check)
        seen |= {gen for gen in bench.table.gens[check] if gen < bench.num_gens}
    missing = [gen for gen in range(bench.num_gens) if gen not in seen]
    rng.shuffle(missing)
    for check in chosen:
        entry = bench.table.gens[check]
        while len(seen) < target and len(entry) < 16 and missing:
            gen = missing.pop()
            entry.append(gen)
            seen.add(gen)
    if len(seen) < target:
        raise RuntimeError(f"bench error: {len(seen)} generators named, wanted {target}")
    above = random_live(rng, bench.max_gens, rng.randint(0, 16)) & ~((1 << bench.num_checks) - 1)
    return live_of(chosen) | above


def require_fill_build(bench):
    if bench.max_gens <= SET_ENTRIES:
        raise AssertionError(
            f"MAX_GENS {bench.max_gens} cannot hold more than {SET_ENTRIES} generators, the set never fills"
        )


async def open_bench(dut, salt):
    seed = int(os.environ.get("COLLECTOR_SEED", cocotb.RANDOM_SEED))
    bench = Bench(dut, seed * 101 + salt)
    await bench.start()
    bench.log.info("MAX_GENS %d, %d engines, seed %d", bench.max_gens, bench.engines, seed)
    return bench


# Tests


@cocotb.test()
async def test_walk_lengths(dut):
    bench = await open_bench(dut, 1)
    rng = bench.rng
    timings = ("same", "early", "previous")
    for geometry in ((bench.max_gens, bench.max_gens), (max(8, bench.max_gens // 3), max(8, bench.max_gens // 2))):
        bench.set_geometry(*geometry)
        fresh_table(bench)
        bench.hold_probability = 0.3
        bench.log.info("num_gens %d num_checks %d: walks of 0 to 16 changed checks", *geometry)

        # Every length, each changed-list timing in turn
        carried = None
        for length in range(CHANGED_SLOTS + 1):
            for repeat in range(3):
                checks = random_checks(bench, length)
                timing = timings[(length + repeat) % 3]
                following = random_checks(bench, rng.randint(0, CHANGED_SLOTS)) if timing == "previous" else None
                if carried is not None:
                    await bench.run_epoch(changed=None, next_changed=following, gap=rng.randint(0, 2))
                    carried = following
                    continue
                lead = rng.randint(1, 6) if timing == "early" else 0
                await bench.run_epoch(changed=checks, changed_lead=lead, next_changed=following,
                                      gap=rng.randint(0, 2))
                carried = following
        if carried is not None:
            await bench.run_epoch(changed=None)

        # Sparse slot masks: the valid slots anywhere among the 16
        for length in range(CHANGED_SLOTS + 1):
            slots = sorted(rng.sample(range(CHANGED_SLOTS), length))
            await bench.run_epoch(changed=random_checks(bench, length), slots=slots)
    bench.finish("walk lengths")


@cocotb.test()
async def test_first_epochs(dut):
    bench = await open_bench(dut, 2)
    rng = bench.rng
    bench.hold_probability = 0.25
    for geometry in ((bench.max_gens, bench.max_gens), (max(5, bench.max_gens // 4), max(5, bench.max_gens // 5))):
        bench.set_geometry(*geometry)
        num_checks = geometry[1]
        for max_count in (2, 16):
            fresh_table(bench, max_count=max_count)
            counts = sorted({0, 1, 2, 3, 5, 8, 16, 40, num_checks // 2, num_checks})
            for ones in counts:
                if ones > num_checks:
                    continue
                # Set bits at and above num_checks must not be walked
                above = random_live(rng, bench.max_gens, rng.randint(0, 20)) & ~((1 << num_checks) - 1)
                bench.live = random_live(rng, num_checks, ones) | above
                await bench.run_epoch(first=True, gap=rng.randint(0, 2))
            # A first epoch after a changed list ignores the list
            await bench.send_changed(random_checks(bench, 8))
            bench.live = random_live(rng, num_checks, 3)
            await bench.run_epoch(first=True)
    bench.finish("first epochs")


@cocotb.test()
async def test_duplicates_across_checks(dut):
    bench = await open_bench(dut, 3)
    rng = bench.rng
    bench.hold_probability = 0.2
    bench.set_geometry(bench.max_gens, bench.max_gens)
    for pool_size in (1, 2, 3, 4, 5, 8, 12, 40):
        pool = rng.sample(range(bench.num_gens), min(pool_size, bench.num_gens))
        fresh_table(bench, pool=pool, duplicates=0.3)
        for _ in range(6):
            length = rng.randint(1, CHANGED_SLOTS)
            checks = random_checks(bench, length)
            await bench.run_epoch(changed=checks)
        # One check listed in every slot
        await bench.run_epoch(changed=[rng.randrange(bench.num_checks)] * CHANGED_SLOTS)
        bench.live = random_live(rng, bench.num_checks, rng.randint(1, bench.num_checks))
        await bench.run_epoch(first=True)
    small = [epoch for epoch in bench.epochs if len(epoch.listed) < MIN_OVERFLOW_GENS and epoch.done]
    bench.log.info("%d epochs with fewer than %d generators, none may fill the set", len(small), MIN_OVERFLOW_GENS)
    if len(small) < 20:
        bench.problem(f"only {len(small)} epochs with fewer than {MIN_OVERFLOW_GENS} generators ran")
    bench.finish("duplicates across checks")


@cocotb.test()
async def test_out_of_range_entries(dut):
    bench = await open_bench(dut, 4)
    rng = bench.rng
    bench.hold_probability = 0.3
    top = 1 << GEN_W
    for num_gens in (1, 7, 33, bench.max_gens - 1, bench.max_gens):
        num_gens = max(1, min(num_gens, bench.max_gens))
        num_checks = max(1, min(bench.max_gens, rng.randint(1, bench.max_gens)))
        bench.set_geometry(num_gens, num_checks)

        # Entries that name generators anywhere in the index range
        fresh_table(bench, pool=range(top))
        for check in rng.sample(range(num_checks), min(4, num_checks)):
            bench.table.set_entry(check, [rng.randrange(num_gens, top) for _ in range(16)] if num_gens < top else [])
        for _ in range(8):
            length = rng.randint(0, CHANGED_SLOTS)
            checks = [rng.randrange(1 << CHECK_W) if rng.random() < 0.4 else rng.randrange(num_checks)
                      for _ in range(length)]
            await bench.run_epoch(changed=checks)
        # Only checks at or above num_checks
        if num_checks < (1 << CHECK_W):
            await bench.run_epoch(changed=[rng.randrange(num_checks, 1 << CHECK_W) for _ in range(CHANGED_SLOTS)])
        bench.live = random_live(rng, bench.max_gens, rng.randint(0, bench.max_gens))
        await bench.run_epoch(first=True)
    bench.finish("out-of-range entries")


@cocotb.test()
async def test_hash_set_burst(dut):
    bench = await open_bench(dut, 5)
    require_fill_build(bench)
    rng = bench.rng
    bench.set_geometry(bench.max_gens, bench.max_gens)
    bench.hold_probability = 0.2

    # Exactly 257, then more, distinct generators from a first epoch
    for total in (257, 258, 300, 512, bench.max_gens):
        total = min(total, bench.num_gens)
        bench.table = CheckTable(rng)
        checks = rng.sample(range(bench.num_checks), (total + 15) // 16)
        distinct_table(bench, checks, 16, rng.randrange(bench.num_gens))
        bench.table.set_entry(checks[-1], bench.table.gens[checks[-1]][: total - 16 * (len(checks) - 1)])
        bench.live = live_of(checks)
        epoch = await bench.run_epoch(first=True)
        bench.log.info("burst of %d generators from %d checks: overflow %s", len(epoch.expected), len(checks),
                       "seen" if epoch.overflow is not None else "missing")

    # Dense random first epochs
    fresh_table(bench)
    for _ in range(4):
        bench.live = dense_live(bench, rng.randint(0, bench.num_gens - SET_ENTRIES - 1))
        await bench.run_epoch(first=True)

    # The largest changed list: 16 checks of 16 generators each, 256 in all
    bench.table = CheckTable(rng)
    checks = rng.sample(range(bench.num_checks), CHANGED_SLOTS)
    distinct_table(bench, checks, 16, rng.randrange(bench.num_gens))
    for _ in range(4):
        epoch = await bench.run_epoch(changed=checks)
        bench.log.info("changed list of %d generators: set %s", len(epoch.expected),
                       "filled" if epoch.overflow is not None else "not filled")
    bursts = sum(1 for epoch in bench.epochs if len(epoch.expected) > SET_ENTRIES)
    if bursts < 9:
        bench.problem(f"only {bursts} of 9 epochs named more than {SET_ENTRIES} generators")
    bench.finish("hash set burst")


@cocotb.test()
async def test_sweep_fallback_exactly_once(dut):
    bench = await open_bench(dut, 6)
    require_fill_build(bench)
    rng = bench.rng
    # Long holds keep the queue full when the set fills
    for hold, burst in ((0.0, 1), (0.5, 4), (0.8, 16), (0.3, 1)):
        bench.hold_probability = hold
        bench.hold_burst = burst
        for num_gens in (bench.max_gens, rng.randint(SET_ENTRIES + 1, bench.max_gens)):
            bench.set_geometry(num_gens, rng.randint(bench.max_gens // 2, bench.max_gens))
            fresh_table(bench, duplicates=0.2)
            bench.live = dense_live(bench, rng.randint(0, num_gens - SET_ENTRIES - 1))
            epoch = await bench.run_epoch(first=True)
            if epoch.overflow is not None and epoch.done is not None:
                before = sum(1 for cycle in epoch.dispatched.values() if cycle <= epoch.overflow)
                bench.log.info(
                    "hold %.1f, num_gens %d: %d dispatched up to the overflow, %d after, %d cycles",
                    hold, num_gens, before, len(epoch.dispatched) - before, epoch.done - epoch.start,
                )
            # A small epoch right behind the sweep
            await bench.run_epoch(changed=random_checks(bench, rng.randint(0, CHANGED_SLOTS)))
    bursts = sum(1 for epoch in bench.epochs if len(epoch.expected) > SET_ENTRIES)
    if bursts < 8:
        bench.problem(f"only {bursts} of 8 dense epochs named more than {SET_ENTRIES} generators")
    bench.finish("sweep fallback")


@cocotb.test()
async def test_abort_mid_walk(dut):
    bench = await open_bench(dut, 7)
    rng = bench.rng
    bench.set_geometry(bench.max_gens, bench.max_gens)
    bench.hold_probability = 0.5
    bench.hold_burst = 2
    fresh_table(bench)
    aborted = 0
    for offset in range(1, 41):
        if offset % 3 == 0:
            bench.live = random_live(rng, bench.num_checks, min(bench.num_checks, rng.randint(4, 24)))
            epoch = await bench.run_epoch(first=True, abort_after=offset)
        else:
            epoch = await bench.run_epoch(changed=random_checks(bench, CHANGED_SLOTS), abort_after=offset)
        aborted += epoch.aborted is not None
        # The next epoch starts clean
        await bench.run_epoch(changed=random_checks(bench, rng.randint(0, CHANGED_SLOTS)))
        if offset % 5 == 0:
            bench.live = random_live(rng, bench.num_checks, rng.randint(0, 6))
            await bench.run_epoch(first=True)
    bench.log.info("%d of 40 epochs aborted before done", aborted)
    if aborted < 10:
        bench.problem(f"only {aborted} of 40 epochs were still running at their abort")
    bench.finish("abort mid walk")


@cocotb.test()
async def test_abort_mid_sweep(dut):
    bench = await open_bench(dut, 8)
    require_fill_build(bench)
    rng = bench.rng
    bench.set_geometry(bench.max_gens, bench.max_gens)
    bench.hold_probability = 0.3
    fresh_table(bench)
    aborted = 0
    longest = max(7, (bench.num_gens - SET_ENTRIES) // bench.engines)
    for delay in list(range(0, 6)) + [rng.randint(6, longest) for _ in range(6)]:
        bench.live = dense_live(bench, rng.randint(0, bench.num_gens - SET_ENTRIES - 1))
        epoch = await bench.run_epoch(first=True, abort_after_overflow=delay)
        if epoch.aborted is not None and epoch.overflow is not None:
            aborted += 1
        # The next epochs start with a clear set
        await bench.run_epoch(changed=random_checks(bench, rng.randint(0, CHANGED_SLOTS)))
        bench.live = random_live(rng, bench.num_checks, rng.randint(1, 5))
        await bench.run_epoch(first=True)
    bench.log.info("%d of 12 sweeps aborted", aborted)
    if aborted < 8:
        bench.problem(f"only {aborted} of 12 sweeps were still running at their abort")
    bench.finish("abort mid sweep")


@cocotb.test()
async def test_reset_mid_epoch(dut):
    bench = await open_bench(dut, 9)
    rng = bench.rng
    bench.set_geometry(bench.max_gens, bench.max_gens)
    bench.hold_probability = 0.2
    fresh_table(bench)
    for trial in range(12):
        # Start an epoch and reset it part way
        await bench.wait_idle()
        if trial % 2:
            bench.live = random_live(rng, bench.num_checks, rng.randint(1, bench.num_checks))
            await bench.step(epoch_start=True, epoch_first=True)
        else:
            await bench.step(epoch_start=True, changed=pack_changed(random_checks(bench, 16), rng))
        for _ in range(rng.randint(1, 3 * trial + 2)):
            await bench.step()
        for _ in range(rng.randint(1, 3)):
            await bench.step(reset=True)
        # Epoch start in the first cycle after reset
        checks = random_checks(bench, rng.randint(0, CHANGED_SLOTS))
        await bench.step(epoch_start=True, changed=pack_changed(checks, rng))
        epoch = bench.epoch
        limit = bench.epoch_limit(len(epoch.walk))
        for _ in range(limit):
            if not epoch.running:
                break
            await bench.step()
        if epoch.running:
            bench.problem(f"epoch {epoch.number} after reset not done in {limit} cycles")
            await bench.recover()
    bench.finish("reset mid epoch")


@cocotb.test()
async def test_random_epochs(dut):
    bench = await open_bench(dut, 10)
    rng = bench.rng
    for block in range(8):
        num_gens = rng.randint(1, bench.max_gens)
        bench.set_geometry(num_gens, rng.randint(1, bench.max_gens))
        pool = range(1 << GEN_W) if block % 3 == 2 else range(num_gens)
        fresh_table(bench, pool=pool, max_count=rng.choice((4, 16)), duplicates=rng.choice((0.0, 0.1, 0.5)),
                    garbage=bool(block % 2))
        bench.hold_probability = rng.choice((0.0, 0.2, 0.5, 0.9))
        bench.hold_burst = rng.choice((1, 3, 8))
        bench.log.info("block %d: num_gens %d num_checks %d hold %.1f", block, num_gens, bench.num_checks,
                       bench.hold_probability)
        carried = None
        for _ in range(25):
            abort_after = rng.randint(1, 60) if rng.random() < 0.1 else None
            following = random_checks(bench, rng.randint(0, CHANGED_SLOTS)) if rng.random() < 0.3 else None
            if carried is not None:
                epoch = await bench.run_epoch(changed=None, next_changed=following, abort_after=abort_after)
            elif rng.random() < 0.25:
                bench.live = random_live(rng, bench.max_gens, rng.randint(0, bench.max_gens))
                epoch = await bench.run_epoch(first=True, next_changed=following, abort_after=abort_after)
            else:
                epoch = await bench.run_epoch(
                    changed=random_checks(bench, rng.randint(0, CHANGED_SLOTS)),
                    changed_lead=rng.choice((0, 0, 1, 3)),
                    next_changed=following,
                    abort_after=abort_after,
                    gap=rng.choice((0, 0, 1, 5)),
                )
            carried = following if epoch.aborted is None else None
        if carried is not None:
            await bench.run_epoch(changed=None)
    bench.finish("random epochs")


# Two-stage probe hazards


def probe_lanes(bench):
    return 8 if bench.max_gens >= 64 else 4


def repeated_entry(gens):
    """Sixteen slots that repeat one group, so each group probes what the last one added."""
    return [gens[slot % len(gens)] for slot in range(16)]


def dense_buckets(num_gens, rng, size_limit=BUCKETS):
    """A few buckets that more generators name as both candidates than they can hold."""
    pairs = {}
    for gen in range(num_gens):
        pairs.setdefault(frozenset(candidates(gen)), []).append(gen)
    starts = rng.sample(range(BUCKETS), 4)
    for start in starts:
        chosen = {start}
        while len(chosen) < size_limit:
            def inside(extra):
                group = chosen | {extra}
                return sum(len(gens) for pair, gens in pairs.items() if pair <= group)
            best = max((bucket for bucket in range(BUCKETS) if bucket not in chosen), key=inside)
            chosen.add(best)
            gens = [gen for pair, members in pairs.items() if pair <= chosen for gen in members]
            if len(gens) > WAYS * len(chosen):
                return sorted(chosen), gens
    return None, []


@cocotb.test()
async def test_probe_same_generator_back_to_back(dut):
    bench = await open_bench(dut, 11)
    rng = bench.rng
    monitor = SetMonitor(bench)
    bench.set_monitor = monitor
    bench.set_geometry(bench.max_gens, bench.max_gens)
    lanes = probe_lanes(bench)
    for hold, burst in ((0.0, 1), (0.3, 2), (0.7, 8)):
        bench.hold_probability = hold
        bench.hold_burst = burst
        for _ in range(12):
            # Neighbouring checks share half their generators
            bench.table = CheckTable(rng)
            checks = rng.sample(range(bench.num_checks), CHANGED_SLOTS)
            group = rng.sample(range(bench.num_gens), lanes)
            for check in checks:
                bench.table.set_entry(check, repeated_entry(group))
                fresh = [gen for gen in rng.sample(range(bench.num_gens), lanes) if gen not in group]
                group = group[: lanes // 2] + fresh[: lanes - lanes // 2]
                rng.shuffle(group)
            await bench.run_epoch(changed=checks)
            bench.live = live_of(checks[: rng.randint(1, CHANGED_SLOTS)])
            await bench.run_epoch(first=True)
    bench.log.info("%d generators probed again in the cycle after the probe that adds them",
                   monitor.back_to_back)
    if monitor.back_to_back < 100:
        bench.problem(f"only {monitor.back_to_back} back-to-back probes of one generator")
    bench.finish("same generator back to back")


@cocotb.test()
async def test_bucket_fills_back_to_back(dut):
    bench = await open_bench(dut, 12)
    require_fill_build(bench)
    rng = bench.rng
    monitor = SetMonitor(bench)
    bench.set_monitor = monitor
    bench.set_geometry(bench.max_gens, bench.max_gens)
    for trial in range(16):
        bench.hold_probability = (0.0, 0.4)[trial % 2]
        # Generators whose both candidates lie in a few buckets, then the
        # rest of each bucket's generators
        buckets, members = dense_buckets(bench.num_gens, rng)
        if buckets is None:
            raise AssertionError(f"no crowded buckets among {bench.num_gens} generators")
        rng.shuffle(members)
        others = [gen for gen in range(bench.num_gens)
                  if set(candidates(gen)) & set(buckets) and gen not in members]
        rng.shuffle(others)
        members += others[:16]
        bench.table = CheckTable(rng)
        checks = rng.sample(range(bench.num_checks), max(1, (len(members) + 15) // 16))
        for index, check in enumerate(checks):
            bench.table.set_entry(check, members[16 * index: 16 * index + 16])
        await bench.run_epoch(changed=checks)
    bench.log.info("%d bucket fills by writes in consecutive cycles", monitor.bucket_back_to_back)
    if monitor.bucket_back_to_back < 8:
        bench.problem(f"only {monitor.bucket_back_to_back} buckets filled by back-to-back writes")
    bench.finish("bucket fills back to back")


@cocotb.test()
async def test_set_fills_with_write_in_flight(dut):
    bench = await open_bench(dut, 13)
    require_fill_build(bench)
    rng = bench.rng
    monitor = SetMonitor(bench)
    bench.set_monitor = monitor
    bench.set_geometry(bench.max_gens, bench.max_gens)
    buckets, crowded = dense_buckets(bench.num_gens, rng)
    if buckets is not None:
        bench.log.info("buckets %s are the only candidates of %d generators", buckets, len(crowded))
    # A 300-generator build needs 24 trials to meet three fills on a
    # forwarded write, because its queue is full through most of a fill
    for trial in range(24):
        bench.hold_probability = (0.0, 0.3, 0.6)[trial % 3]
        fresh_table(bench)
        if crowded:
            # Crowded generators first, then the rest of a dense walk
            rng.shuffle(crowded)
            checks = rng.sample(range(bench.num_checks), (len(crowded) + 15) // 16)
            for index, check in enumerate(checks):
                bench.table.set_entry(check, crowded[16 * index: 16 * index + 16])
            await bench.run_epoch(changed=checks)
        bench.live = dense_live(bench, rng.randint(0, bench.num_gens - SET_ENTRIES - 1))
        await bench.run_epoch(first=True)
    filled = sum(1 for epoch in bench.epochs if epoch.overflow is not None)
    bench.log.info("%d fills, %d with a forwarded write, %d of them into a candidate bucket of a full lane",
                   filled, monitor.full_with_forward, monitor.full_forward_into_lane)
    if monitor.full_forward_into_lane < 3:
        bench.problem(f"only {monitor.full_forward_into_lane} fills decided on a forwarded write")
    bench.finish("set fills with a write in flight")


@cocotb.test()
async def test_clear_with_probe_in_read_stage(dut):
    bench = await open_bench(dut, 14)
    rng = bench.rng
    monitor = SetMonitor(bench)
    bench.set_monitor = monitor
    bench.set_geometry(bench.max_gens, bench.max_gens)
    fresh_table(bench)
    for offset in range(1, 61):
        bench.hold_probability = (0.0, 0.5)[offset % 2]
        if offset % 4 == 0:
            bench.live = random_live(rng, bench.num_checks, rng.randint(8, 40))
            await bench.run_epoch(first=True, abort_after=1 + offset % 20)
        else:
            await bench.run_epoch(changed=random_checks(bench, CHANGED_SLOTS), abort_after=1 + offset % 20)
        # The next epoch starts on an empty set
        await bench.run_epoch(changed=random_checks(bench, rng.randint(1, CHANGED_SLOTS)))
    bench.log.info("%d aborts while a probe was read, %d while one waited for its grant",
                   monitor.clear_with_read, monitor.clear_with_grant)
    if monitor.clear_with_read < 10 or monitor.clear_with_grant < 10:
        bench.problem(f"aborts met a probe in the read stage {monitor.clear_with_read} times and in the "
                      f"grant stage {monitor.clear_with_grant} times, 10 of each wanted")
    bench.finish("clear with a probe in the read stage")
