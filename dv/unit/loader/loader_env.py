# Table loader testbench environment

import random
from collections import deque

from cocotb import start_soon
from cocotb.clock import Clock
from cocotb.triggers import Event, ReadOnly, RisingEdge, SimTimeoutError, with_timeout

import loader_model as lm

CLOCK_NS = 2

# Cycles a handshake or a burst may wait before the test fails. A clear or a
# commit check holds the port for a few cycles per qubit, so this only ends a
# port that never answers.
WAIT_LIMIT = 20000


async def wait_high(dut, signal, what, limit=WAIT_LIMIT):
    """Wait in the read-only phase until a signal is high, ending the test after limit cycles."""
    for _ in range(limit):
        await ReadOnly()
        if signal.value == 1:
            return
        await RisingEdge(dut.clk)
    raise AssertionError(f"{what}: {signal._name} not high within {limit} cycles")


async def wait_event(event, what, limit=WAIT_LIMIT):
    """Wait for an event, ending the test after limit cycles."""
    try:
        await with_timeout(event.wait(), limit * CLOCK_NS, "ns")
    except SimTimeoutError:
        raise AssertionError(f"{what} not seen within {limit} cycles") from None


class Burst:
    """One AXI4 write burst as the master sends it."""

    def __init__(self, addr, words, strobes=None, kind=lm.BURST_INCR, size=3, awid=0):
        self.addr = addr
        self.words = list(words)
        self.strobes = list(strobes) if strobes else [0xFF] * len(words)
        self.kind = kind
        self.size = size
        self.awid = awid
        self.aw_done = Event()
        self.done = Event()
        self.bid = None
        self.bresp = None


class AxiMaster:
    """AW, W and B channel drivers with random gaps."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.aw_gap = 0.0
        self.w_gap = 0.0
        self.b_gap = 0.0
        self.w_early = 0.0
        self.aw_queue = deque()
        self.w_queue = deque()
        self.b_queue = deque()
        self.tasks = []
        self.idle()

    def idle(self):
        dut = self.dut
        dut.s_axi_awvalid.value = 0
        dut.s_axi_wvalid.value = 0
        dut.s_axi_bready.value = 0
        dut.s_axi_awid.value = 0
        dut.s_axi_awaddr.value = 0
        dut.s_axi_awlen.value = 0
        dut.s_axi_awsize.value = 3
        dut.s_axi_awburst.value = lm.BURST_INCR
        dut.s_axi_wdata.value = 0
        dut.s_axi_wstrb.value = 0
        dut.s_axi_wlast.value = 0

    def start(self):
        self.tasks = [start_soon(self._aw()), start_soon(self._w()), start_soon(self._b())]

    def stop(self):
        for task in self.tasks:
            task.cancel()
        self.tasks = []
        self.aw_queue.clear()
        self.w_queue.clear()
        self.b_queue.clear()
        self.idle()

    def submit(self, burst):
        self.aw_queue.append(burst)
        self.w_queue.append(burst)
        self.b_queue.append(burst)
        return burst

    async def write(self, burst):
        self.submit(burst)
        await wait_event(burst.done, f"write response to burst {burst.awid} at {burst.addr:#x}")
        return burst.bresp

    async def _aw(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if not self.aw_queue:
                continue
            burst = self.aw_queue.popleft()
            while self.rng.random() < self.aw_gap:
                await RisingEdge(dut.clk)
            dut.s_axi_awid.value = burst.awid
            dut.s_axi_awaddr.value = burst.addr
            dut.s_axi_awlen.value = len(burst.words) - 1
            dut.s_axi_awsize.value = burst.size
            dut.s_axi_awburst.value = burst.kind
            dut.s_axi_awvalid.value = 1
            await wait_high(dut, dut.s_axi_awready, f"address of burst {burst.awid} at {burst.addr:#x}")
            await RisingEdge(dut.clk)
            dut.s_axi_awvalid.value = 0
            burst.aw_done.set()

    async def _w(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if not self.w_queue:
                continue
            burst = self.w_queue[0]
            if self.rng.random() >= self.w_early:
                await burst.aw_done.wait()
            self.w_queue.popleft()
            for beat, word in enumerate(burst.words):
                while self.rng.random() < self.w_gap:
                    dut.s_axi_wvalid.value = 0
                    await RisingEdge(dut.clk)
                dut.s_axi_wdata.value = word
                dut.s_axi_wstrb.value = burst.strobes[beat]
                dut.s_axi_wlast.value = int(beat == len(burst.words) - 1)
                dut.s_axi_wvalid.value = 1
                await wait_high(dut, dut.s_axi_wready, f"beat {beat} of burst {burst.awid} at {burst.addr:#x}")
                await RisingEdge(dut.clk)
            dut.s_axi_wvalid.value = 0
            dut.s_axi_wlast.value = 0

    async def _b(self):
        dut = self.dut
        finished = None
        while True:
            await RisingEdge(dut.clk)
            # Wake the waiter outside the read-only phase so that it can drive
            if finished is not None:
                finished.done.set()
                finished = None
            dut.s_axi_bready.value = int(self.rng.random() >= self.b_gap)
            await ReadOnly()
            if dut.s_axi_bvalid.value == 1 and dut.s_axi_bready.value == 1:
                finished = self.b_queue.popleft()
                finished.bid = int(dut.s_axi_bid.value)
                finished.bresp = int(dut.s_axi_bresp.value)


class Monitor:
    """Feeds observed transfers to the model and checks the outputs."""

    def __init__(self, dut, model, log):
        self.dut = dut
        self.model = model
        self.log = log
        self.errors = []
        self.bursts = deque()
        self.beats = 0
        self.writes_seen = 0
        self.ext_writes_seen = 0
        self.check_starts = 0
        self.task = None

    def error(self, text):
        self.log.error(text)
        self.errors.append(text)

    def start(self):
        self.task = start_soon(self._run())

    async def _run(self):
        dut = self.dut
        model = self.model
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if dut.rst_n.value == 0:
                if dut.s_axi_awready.value == 1 or dut.s_axi_wready.value == 1 or dut.s_axi_bvalid.value == 1:
                    self.error("a ready or valid output is high in reset")
                model.reset()
                self.bursts.clear()
                continue

            # Compare registered outputs with the model state
            if int(dut.tables_touched.value) != int(model.touched):
                self.error(f"tables_touched {int(dut.tables_touched.value)}, model {model.touched}")

            # Compare table writes
            valid = int(dut.tbl_wr_valid.value)
            if valid:
                got = (
                    1 if valid == 2 else 0,
                    int(dut.tbl_wr_table.value),
                    int(dut.tbl_wr_index.value),
                    int(dut.tbl_wr_data.value),
                )
                if valid == 3:
                    self.error("tbl_wr_valid has both lanes")
                if not model.writes:
                    self.error(f"unexpected table write {got[:3]}")
                else:
                    want = model.writes.pop(0)
                    if got != want:
                        self.error(f"table write {got[:3]} {got[3]:#x}, want {want[:3]} {want[3]:#x}")
                self.writes_seen += 1

            # Compare extended table writes
            if dut.ext_wr_valid.value == 1:
                got = (
                    int(dut.ext_wr_lane.value),
                    int(dut.ext_wr_sub.value),
                    int(dut.ext_wr_index.value),
                    int(dut.ext_wr_data.value),
                )
                if not model.ext_writes:
                    self.error(f"unexpected extended write {got[:3]}")
                else:
                    want = model.ext_writes.pop(0)
                    if got != want:
                        self.error(f"extended write {got[:3]} {got[3]:#x}, want {want[:3]} {want[3]:#x}")
                self.ext_writes_seen += 1

            # Count commit check starts
            start = int(dut.chk_start.value)
            if start:
                if start != 3:
                    self.error(f"chk_start {start:#b} starts one lane only")
                if not model.has_bp:
                    self.error("commit check started in a build without BP")
                self.check_starts += 1

            # Apply transfers
            if dut.s_axi_awvalid.value == 1 and dut.s_axi_awready.value == 1:
                self.bursts.append(
                    lm.Burst(
                        int(dut.s_axi_awid.value),
                        int(dut.s_axi_awaddr.value),
                        int(dut.s_axi_awlen.value) + 1,
                        int(dut.s_axi_awsize.value),
                        int(dut.s_axi_awburst.value),
                    )
                )
            if dut.s_axi_wvalid.value == 1 and dut.s_axi_wready.value == 1:
                if not self.bursts or self.bursts[0].beat >= self.bursts[0].length:
                    self.error("beat accepted outside a burst")
                else:
                    burst = self.bursts[0]
                    model.beat(
                        burst,
                        int(dut.s_axi_wdata.value),
                        int(dut.s_axi_wstrb.value),
                        int(dut.load_mode.value),
                    )
                    self.beats += 1
            if dut.s_axi_bvalid.value == 1 and dut.s_axi_bready.value == 1:
                if not self.bursts or self.bursts[0].beat != self.bursts[0].length:
                    self.error("response before the last beat")
                else:
                    burst = self.bursts.popleft()
                    want = lm.SLVERR if burst.error else lm.OKAY
                    bid = int(dut.s_axi_bid.value)
                    bresp = int(dut.s_axi_bresp.value)
                    if bid != burst.awid or bresp != want:
                        self.error(f"response id {bid} resp {bresp}, want {burst.awid} {want}")
            if dut.clear_start.value == 1:
                if model.writes or model.ext_writes:
                    self.error("clear with table writes pending")
                model.clear()


class LoaderEnv:
    """Clock, reset, host side, master and model around the harness."""

    def __init__(self, dut, max_qubits, max_gens, engines, seed, has_bp=False, has_readout=False,
                 max_logicals=256):
        self.dut = dut
        self.max_qubits = max_qubits
        self.max_gens = max_gens
        self.engines = engines
        self.has_bp = has_bp
        self.has_readout = has_readout
        self.max_logicals = max_logicals
        self.rng = random.Random(seed)
        self.log = dut._log
        self.model = lm.LoaderModel(max_qubits, max_gens, has_bp, has_readout, max_logicals)
        # Lane commit check answers: (kind, detail, entry) or None, and delays
        self.check_results = [None, None]
        self.check_delays = [3, 3]
        self.master = AxiMaster(dut, self.rng)
        self.monitor = Monitor(dut, self.model, self.log)
        self.next_id = 0

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.load_mode.value = 0
        dut.clear_start.value = 0
        dut.commit_request.value = 0
        dut.num_qubits.value = 0
        dut.x_gens.value = 0
        dut.z_gens.value = 0
        dut.num_logicals.value = 0
        dut.chk_done.value = 0
        dut.chk_violation_valid.value = 0
        dut.chk_violation_kind.value = 0
        dut.chk_violation_detail.value = 0
        dut.chk_violation_entry.value = 0
        self.idle_reads()
        start_soon(self._lane_checks())

        # Start low so that reset is applied before the first edge
        Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False)
        self.monitor.start()
        await self.cycles(4)
        dut.rst_n.value = 1
        self.master.start()
        await self.cycles(1)

    async def _lane_checks(self):
        """Answer each lane's commit check after its delay, as the lanes' BP units do."""
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if dut.chk_start.value == 0 or dut.rst_n.value == 0:
                continue
            results = list(self.check_results)
            delays = list(self.check_delays)
            await RisingEdge(dut.clk)
            for cycle in range(max(delays) + 1):
                done = valid = kind = detail = entry = 0
                for lane in range(2):
                    if delays[lane] == cycle:
                        done |= 1 << lane
                        if results[lane] is not None:
                            valid |= 1 << lane
                            kind |= results[lane][0] << (4 * lane)
                            detail |= results[lane][1] << (4 * lane)
                            entry |= results[lane][2] << (16 * lane)
                dut.chk_done.value = done
                dut.chk_violation_valid.value = valid
                dut.chk_violation_kind.value = kind
                dut.chk_violation_detail.value = detail
                dut.chk_violation_entry.value = entry
                await RisingEdge(dut.clk)
            dut.chk_done.value = 0
            dut.chk_violation_valid.value = 0

    def idle_reads(self):
        dut = self.dut
        dut.rd_lane.value = 0
        dut.g2q_rd_en.value = 0
        dut.g2q_rd_index.value = 0
        dut.adj_rd_en.value = 0
        dut.adj_rd_index.value = 0
        dut.c2g_rd_en.value = 0
        dut.c2g_rd_index.value = 0
        dut.q2c_rd_en.value = 0
        dut.q2c_rd_index.value = 0

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    def check(self):
        assert not self.monitor.errors, f"{len(self.monitor.errors)} monitor errors, first: {self.monitor.errors[0]}"

    def set_geometry(self, num_qubits, x_gens, z_gens, num_logicals=0):
        self.dut.num_qubits.value = num_qubits
        self.dut.x_gens.value = x_gens
        self.dut.z_gens.value = z_gens
        self.dut.num_logicals.value = num_logicals
        self.model.geometry = lm.Geometry(num_qubits, x_gens, z_gens, num_logicals)

    async def clear(self):
        """Run the load clear as the register block does and enter load mode."""
        dut = self.dut
        dut.load_mode.value = 0
        dut.clear_start.value = 1
        await RisingEdge(dut.clk)
        dut.clear_start.value = 0
        await ReadOnly()
        assert dut.clear_busy.value == 1, "clear_busy did not rise the cycle after the clear"
        busy = 0
        while dut.clear_busy.value == 1:
            assert dut.s_axi_awready.value == 0, "awready high while the clear runs"
            busy += 1
            assert busy <= self.max_qubits + 16, f"clear still busy after {busy} cycles"
            await RisingEdge(dut.clk)
            await ReadOnly()
        await RisingEdge(dut.clk)
        dut.load_mode.value = 1
        return busy

    async def commit(self):
        """Request a commit and return (violation, unwritten, accepted)."""
        dut = self.dut
        starts = self.monitor.check_starts
        dut.commit_request.value = 1
        await RisingEdge(dut.clk)
        dut.commit_request.value = 0
        waited = 0
        while True:
            await ReadOnly()
            if dut.s_axi_wready.value == 1:
                self.monitor.error("wready high while a commit is evaluated")
            if dut.commit_done.value == 1:
                break
            waited += 1
            assert waited < 4 * self.max_qubits, "commit_done never came"
            await RisingEdge(dut.clk)
        violation = int(dut.commit_violation.value)
        unwritten = int(dut.commit_unwritten.value)
        started = self.monitor.check_starts - starts
        if started != int(self.has_bp):
            self.monitor.error(f"commit ran the lane checks {started} times")
        if self.has_bp:
            self.model.commit_check(self.check_results)
        await RisingEdge(dut.clk)
        await ReadOnly()
        if dut.commit_done.value == 1:
            self.monitor.error("commit_done longer than one cycle")
        await RisingEdge(dut.clk)
        geometry = self.model.geometry
        good_geometry = (
            1 <= geometry.num_qubits <= self.max_qubits
            and 1 <= geometry.x_gens <= self.max_gens
            and 1 <= geometry.z_gens <= self.max_gens
        )
        accepted = good_geometry and not violation and not unwritten
        if accepted:
            dut.load_mode.value = 0
        return violation, unwritten, accepted

    async def expect_commit(self, label):
        violation, unwritten, accepted = await self.commit()
        want_violation = int(self.model.violation is not None)
        want_unwritten = int(self.model.unwritten())
        assert (violation, unwritten) == (want_violation, want_unwritten), (
            f"{label}: commit gave violation {violation} unwritten {unwritten}, "
            f"want {want_violation} {want_unwritten}"
        )
        return accepted

    async def settle(self, count=8):
        await self.cycles(count)
        await ReadOnly()
        await RisingEdge(self.dut.clk)

    def new_id(self):
        self.next_id = (self.next_id + 1) % 16
        return self.next_id

    async def write_words(self, lane, table, index, words, first_word=0, **kwargs):
        addr = lm.address(lane, table, index, first_word)
        return await self.master.write(Burst(addr, words, awid=self.new_id(), **kwargs))

    async def write_entry(self, lane, table, index, entry, junk=0):
        return await self.write_words(lane, table, index, entry.words(junk))

    async def violation(self):
        await ReadOnly()
        value = int(self.dut.violation.value)
        valid = int(self.dut.violation_valid.value)
        await RisingEdge(self.dut.clk)
        return valid, value

    async def write_ext(self, lane, sub, index, words, **kwargs):
        addr = lm.ext_address(lane, sub, index)
        return await self.master.write(Burst(addr, words, awid=self.new_id(), **kwargs))

    async def expect_violation(self, label, lane, table, kind, index, detail=0, sub=0):
        await self.settle()
        valid, value = await self.violation()
        want = (1 << 31) | (lane << 30) | (table << 28) | (kind << 24) | (detail << 20) | (sub << 18) | index
        assert valid == 1 and value == want, (
            f"{label}: VIOLATION {value:#010x} valid {valid}, want {want:#010x} ({lm.KIND_NAMES[kind]})"
        )
        assert value == self.model.violation_word(), f"{label}: model disagrees {self.model.violation_word():#x}"
        self.log.info(f"{label}: recorded {lm.KIND_NAMES[kind]} lane {lane} table {table} entry {index}")

    async def read_ram(self, lane, ram, index):
        dut = self.dut
        dut.rd_lane.value = lane
        getattr(dut, f"{ram}_rd_en").value = 1
        getattr(dut, f"{ram}_rd_index").value = index
        await RisingEdge(dut.clk)
        getattr(dut, f"{ram}_rd_en").value = 0
        await ReadOnly()
        value = int(getattr(dut, f"{ram}_rd_data").value)
        await RisingEdge(dut.clk)
        return value

    async def read_adj_group(self, lane, base):
        """Read one aligned group of generators on all ports at once."""
        dut = self.dut
        ports = [base + port for port in range(self.engines) if base + port < self.max_gens]
        enable = 0
        index = 0
        for port, gen in enumerate(ports):
            enable |= 1 << port
            index |= gen << (10 * port)
        dut.rd_lane.value = lane
        dut.adj_rd_en.value = enable
        dut.adj_rd_index.value = index
        await RisingEdge(dut.clk)
        dut.adj_rd_en.value = 0
        await ReadOnly()
        data = int(dut.adj_rd_data.value)
        await RisingEdge(dut.clk)
        return {gen: (data >> (lm.ADJ_W * port)) & ((1 << lm.ADJ_W) - 1) for port, gen in enumerate(ports)}

    async def check_rams(self, label):
        """Read every row of every table of both lanes and compare."""
        await self.settle()
        mismatches = 0
        rows = 0
        for lane in range(2):
            for ram, depth in (("g2q", self.max_gens), ("c2g", self.max_gens), ("q2c", self.max_qubits)):
                for index in range(depth):
                    got = await self.read_ram(lane, ram, index)
                    want = self.model.ram_row(lane, ram, index)
                    rows += 1
                    if got != want:
                        mismatches += 1
                        if mismatches < 6:
                            self.log.error(f"{label}: lane {lane} {ram}[{index}] {got:#x}, want {want:#x}")
            for base in range(0, self.max_gens, self.engines):
                group = await self.read_adj_group(lane, base)
                for gen, got in group.items():
                    want = self.model.ram_row(lane, "adj", gen)
                    rows += 1
                    if got != want:
                        mismatches += 1
                        if mismatches < 6:
                            self.log.error(f"{label}: lane {lane} adj[{gen}] {got:#x}, want {want:#x}")
        self.log.info(f"{label}: read back {rows} rows, {mismatches} mismatches")
        assert mismatches == 0, f"{label}: {mismatches} table rows differ from the model"


# Entry builders


def random_gen(rng, geometry, lane):
    """A generator entry that breaks no rule, with junk in unused slots."""
    checks = geometry.checks(lane)
    while True:
        weight = rng.randint(1, 8)
        count = rng.randint(0, min(16, checks))
        qubits = [rng.randrange(geometry.num_qubits) for _ in range(weight)]
        qubits += [rng.randrange(2048) for _ in range(8 - weight)]
        adj_checks = sorted(rng.sample(range(checks), count))
        adj_checks += [rng.randrange(1024) for _ in range(16 - count)]
        masks = []
        for _ in range(count):
            mask = 0
            while mask == 0:
                mask = rng.randrange(1 << weight) & rng.randrange(1 << weight)
            masks.append(mask)
        masks += [rng.randrange(256) for _ in range(16 - count)]
        entry = lm.GenEntry(weight, count, qubits, adj_checks, masks)
        if not lm.entry_kinds(geometry, lane, lm.GEN, 0, entry.words()):
            return entry


def random_list(rng, geometry, lane, table):
    """A check-to-generator or qubit-to-check entry that breaks no rule."""
    slots = 16 if table == lm.CHECK else 8
    limit = geometry.gens(lane) if table == lm.CHECK else geometry.checks(lane)
    count = rng.randint(0, slots) if limit else 0
    items = [rng.randrange(limit) for _ in range(count)]
    items += [rng.randrange(1024) for _ in range(slots - count)]
    return lm.ListEntry(table, count, items)


def random_entry(rng, geometry, lane, table):
    if table == lm.GEN:
        return random_gen(rng, geometry, lane)
    return random_list(rng, geometry, lane, table)


def all_entries(geometry):
    """Every (lane, table, index) below the geometry."""
    for lane in range(2):
        for table in (lm.GEN, lm.CHECK, lm.QUBIT):
            for index in range(geometry.entries(lane, table)):
                yield lane, table, index
