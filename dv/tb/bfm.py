# Port models for the Bollard-SSF testbench

import bisect
import random
from dataclasses import dataclass, field

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import Event, First, Lock, RisingEdge

RESP_OKAY = 0
RESP_SLVERR = 2

BURST_FIXED = 0
BURST_INCR = 1


class ClockDomain:
    def __init__(self, clk, period_ps=1876):
        self.clk = clk
        self.period_ps = period_ps
        self.edge = RisingEdge(clk)

    def cycle(self):
        return int(round(get_sim_time("ps"))) // self.period_ps

    async def wait(self, cycles=1):
        for _ in range(cycles):
            await self.edge

    async def wait_until(self, cycle):
        while self.cycle() < cycle:
            await self.edge


# DUT output reads


class UnknownValueError(AssertionError):
    pass


def in_reset(reset):
    # An unknown reset level counts as asserted
    if reset is None:
        return False
    try:
        return int(reset.value) == 0
    except ValueError:
        return True


def data_value(handle, clock=None):
    # Payload is read only at a transfer, where X or Z always fails
    value = handle.value
    try:
        return int(value)
    except ValueError:
        when = f" at cycle {clock.cycle()}" if clock is not None else ""
        raise UnknownValueError(f"{handle._name} is {value}{when}") from None


def control_value(handle, reset, clock=None):
    # Read an X or Z valid or ready as low while reset is asserted, because a
    # four-state simulator starts every flop at X. Out of reset it fails.
    value = handle.value
    try:
        return int(value)
    except ValueError:
        if in_reset(reset):
            return 0
        when = f" at cycle {clock.cycle()}" if clock is not None else ""
        raise UnknownValueError(f"{handle._name} is {value} out of reset{when}") from None


def random_delay(rng, probability, limit):
    if limit <= 0 or rng.random() >= probability:
        return 0
    return rng.randint(1, limit)


# AXI4-Lite master


class AxiLiteMaster:
    def __init__(self, dut, clock, prefix="s_axil", seed=1, reset="rst_n"):
        self.clock = clock
        self.reset = getattr(dut, reset)
        self.rng = random.Random(seed)
        self.awaddr = getattr(dut, f"{prefix}_awaddr")
        self.awvalid = getattr(dut, f"{prefix}_awvalid")
        self.awready = getattr(dut, f"{prefix}_awready")
        self.wdata = getattr(dut, f"{prefix}_wdata")
        self.wstrb = getattr(dut, f"{prefix}_wstrb")
        self.wvalid = getattr(dut, f"{prefix}_wvalid")
        self.wready = getattr(dut, f"{prefix}_wready")
        self.bresp = getattr(dut, f"{prefix}_bresp")
        self.bvalid = getattr(dut, f"{prefix}_bvalid")
        self.bready = getattr(dut, f"{prefix}_bready")
        self.araddr = getattr(dut, f"{prefix}_araddr")
        self.arvalid = getattr(dut, f"{prefix}_arvalid")
        self.arready = getattr(dut, f"{prefix}_arready")
        self.rdata = getattr(dut, f"{prefix}_rdata")
        self.rresp = getattr(dut, f"{prefix}_rresp")
        self.rvalid = getattr(dut, f"{prefix}_rvalid")
        self.rready = getattr(dut, f"{prefix}_rready")
        self.write_lock = Lock()
        self.read_lock = Lock()

        # Random timing knobs
        self.delay_probability = 0.5
        self.delay_limit = 3
        self.ready_probability = 0.7
        self.timeout_cycles = 10000
        self.idle()

    def check_wait(self, waited, what):
        if waited >= self.timeout_cycles:
            raise TimeoutError(f"AXI4-Lite {what} not answered in {self.timeout_cycles} cycles")
        return waited + 1

    def idle(self):
        self.awvalid.value = 0
        self.wvalid.value = 0
        self.bready.value = 0
        self.arvalid.value = 0
        self.rready.value = 0
        self.awaddr.value = 0
        self.wdata.value = 0
        self.wstrb.value = 0
        self.araddr.value = 0

    async def write(self, address, data, strobe=0xF):
        async with self.write_lock:
            return await self._write(address, data, strobe)

    async def _write(self, address, data, strobe):
        rng = self.rng
        address_wait = random_delay(rng, self.delay_probability, self.delay_limit)
        data_wait = random_delay(rng, self.delay_probability, self.delay_limit)
        address_done = False
        data_done = False
        self.awaddr.value = address
        self.wdata.value = data & 0xFFFFFFFF
        self.wstrb.value = strobe
        waited = 0
        while True:
            waited = self.check_wait(waited, f"write 0x{address:02x}")

            # Drive this cycle
            address_valid = not address_done and address_wait == 0
            data_valid = not data_done and data_wait == 0
            response_ready = rng.random() < self.ready_probability
            self.awvalid.value = int(address_valid)
            self.wvalid.value = int(data_valid)
            self.bready.value = int(response_ready)
            await self.clock.edge

            # Sample handshakes
            if address_valid and control_value(self.awready, self.reset, self.clock):
                address_done = True
            if data_valid and control_value(self.wready, self.reset, self.clock):
                data_done = True
            if response_ready and control_value(self.bvalid, self.reset, self.clock):
                response = data_value(self.bresp, self.clock)
                break
            address_wait = max(0, address_wait - 1)
            data_wait = max(0, data_wait - 1)
        self.awvalid.value = 0
        self.wvalid.value = 0
        self.bready.value = 0
        if not (address_done and data_done):
            raise AssertionError(
                f"AXI4-Lite write response to 0x{address:02x} before address and data"
            )
        return response

    async def read(self, address):
        async with self.read_lock:
            return await self._read(address)

    async def _read(self, address):
        rng = self.rng
        address_wait = random_delay(rng, self.delay_probability, self.delay_limit)
        address_done = False
        self.araddr.value = address
        waited = 0
        while True:
            waited = self.check_wait(waited, f"read 0x{address:02x}")
            address_valid = not address_done and address_wait == 0
            data_ready = rng.random() < self.ready_probability
            self.arvalid.value = int(address_valid)
            self.rready.value = int(data_ready)
            await self.clock.edge

            if address_valid and control_value(self.arready, self.reset, self.clock):
                address_done = True
            if data_ready and control_value(self.rvalid, self.reset, self.clock):
                data = data_value(self.rdata, self.clock)
                response = data_value(self.rresp, self.clock)
                break
            address_wait = max(0, address_wait - 1)
        self.arvalid.value = 0
        self.rready.value = 0
        if not address_done:
            raise AssertionError(f"AXI4-Lite read data from 0x{address:02x} before address")
        return data, response


# AXI4 write master


@dataclass
class BurstResult:
    response: int
    ident: int
    address_cycle: int
    response_cycle: int


class AxiWriteMaster:
    # Bursts started by every instance in this simulation, which tells a
    # kept code load whether the tables may have been written since
    bursts_started = 0

    def __init__(self, dut, clock, prefix="s_axi", seed=2, reset="rst_n"):
        self.clock = clock
        self.reset = getattr(dut, reset)
        self.rng = random.Random(seed)
        self.awid = getattr(dut, f"{prefix}_awid")
        self.awaddr = getattr(dut, f"{prefix}_awaddr")
        self.awlen = getattr(dut, f"{prefix}_awlen")
        self.awsize = getattr(dut, f"{prefix}_awsize")
        self.awburst = getattr(dut, f"{prefix}_awburst")
        self.awvalid = getattr(dut, f"{prefix}_awvalid")
        self.awready = getattr(dut, f"{prefix}_awready")
        self.wdata = getattr(dut, f"{prefix}_wdata")
        self.wstrb = getattr(dut, f"{prefix}_wstrb")
        self.wlast = getattr(dut, f"{prefix}_wlast")
        self.wvalid = getattr(dut, f"{prefix}_wvalid")
        self.wready = getattr(dut, f"{prefix}_wready")
        self.bid = getattr(dut, f"{prefix}_bid")
        self.bresp = getattr(dut, f"{prefix}_bresp")
        self.bvalid = getattr(dut, f"{prefix}_bvalid")
        self.bready = getattr(dut, f"{prefix}_bready")
        self.id_mask = (1 << len(self.awid)) - 1
        self.lock = Lock()
        self.next_ident = 0

        # Random timing knobs
        self.address_delay_probability = 0.3
        self.data_gap_probability = 0.2
        self.delay_limit = 3
        self.ready_probability = 0.7
        self.timeout_cycles = 50000
        self.idle()

    def idle(self):
        self.awvalid.value = 0
        self.wvalid.value = 0
        self.bready.value = 0
        self.awid.value = 0
        self.awaddr.value = 0
        self.awlen.value = 0
        self.awsize.value = 0
        self.awburst.value = 0
        self.wdata.value = 0
        self.wstrb.value = 0
        self.wlast.value = 0

    async def write_burst(
        self,
        address,
        words,
        length=None,
        size=3,
        burst=BURST_INCR,
        strobes=None,
        ident=None,
        last_flags=None,
    ):
        async with self.lock:
            return await self._write_burst(
                address, words, length, size, burst, strobes, ident, last_flags
            )

    async def _write_burst(self, address, words, length, size, burst, strobes, ident, last_flags):
        rng = self.rng
        count = len(words)
        if count == 0 or count > 256:
            raise ValueError(f"burst of {count} beats")
        if length is None:
            length = count
        if strobes is None:
            strobes = [0xFF] * count
        if last_flags is None:
            last_flags = [beat == count - 1 for beat in range(count)]
        if ident is None:
            ident = self.next_ident
            self.next_ident = (self.next_ident + 1) & self.id_mask
        AxiWriteMaster.bursts_started += 1

        # Address channel setup
        self.awid.value = ident
        self.awaddr.value = address
        self.awlen.value = length - 1
        self.awsize.value = size
        self.awburst.value = burst
        address_wait = random_delay(rng, self.address_delay_probability, self.delay_limit)
        data_wait = random_delay(rng, self.data_gap_probability, self.delay_limit)
        address_done = False
        address_cycle = None
        beat = 0
        waited = 0
        while True:
            waited += 1
            if waited > self.timeout_cycles:
                raise TimeoutError(
                    f"AXI4 burst at 0x{address:06x} not answered in {self.timeout_cycles} cycles"
                    f" ({beat} of {count} beats taken)"
                )

            # Drive this cycle
            address_valid = not address_done and address_wait == 0
            data_valid = beat < count and data_wait == 0
            response_ready = rng.random() < self.ready_probability
            self.awvalid.value = int(address_valid)
            if data_valid:
                self.wdata.value = words[beat] & 0xFFFFFFFFFFFFFFFF
                self.wstrb.value = strobes[beat]
                self.wlast.value = int(last_flags[beat])
            self.wvalid.value = int(data_valid)
            self.bready.value = int(response_ready)
            await self.clock.edge

            # Sample handshakes
            if address_valid and control_value(self.awready, self.reset, self.clock):
                address_done = True
                address_cycle = self.clock.cycle()
            if data_valid and control_value(self.wready, self.reset, self.clock):
                beat += 1
                data_wait = random_delay(rng, self.data_gap_probability, self.delay_limit)
            elif not data_valid:
                data_wait = max(0, data_wait - 1)
            if response_ready and control_value(self.bvalid, self.reset, self.clock):
                response = data_value(self.bresp, self.clock)
                response_ident = data_value(self.bid, self.clock)
                break
            address_wait = max(0, address_wait - 1)
        self.awvalid.value = 0
        self.wvalid.value = 0
        self.wlast.value = 0
        self.bready.value = 0
        if not address_done or beat != count:
            raise AssertionError(
                f"AXI4 write response at 0x{address:06x} after {beat} of {count} beats"
                f" (address {'taken' if address_done else 'not taken'})"
            )
        if response_ident != ident:
            raise AssertionError(f"AXI4 write response ID {response_ident}, expected {ident}")
        return BurstResult(response, ident, address_cycle, self.clock.cycle())

    async def write_bursts(self, bursts):
        # INCR bursts of (address, words), one after another, each answered
        # before the next address is offered
        async with self.lock:
            return await self._write_bursts(bursts)

    async def _write_bursts(self, bursts):
        # One await per cycle, and a signal is written only when its value
        # changes, since handle writes take most of the Python time of a load
        rng = self.rng
        edge = self.clock.edge
        reset = self.reset
        clock = self.clock
        awvalid, wvalid, bready = self.awvalid, self.wvalid, self.bready
        awready, wready, bvalid = self.awready, self.wready, self.bvalid
        wdata, wlast = self.wdata, self.wlast
        address_probability = self.address_delay_probability
        gap_probability = self.data_gap_probability
        ready_probability = self.ready_probability
        limit = self.delay_limit
        always_ready = ready_probability >= 1.0
        self.awsize.value = 3
        self.awburst.value = BURST_INCR
        self.wstrb.value = 0xFF
        driven_bready = None
        results = []
        for address, words in bursts:
            count = len(words)
            if count == 0 or count > 256:
                raise ValueError(f"burst of {count} beats")
            ident = self.next_ident
            self.next_ident = (ident + 1) & self.id_mask
            AxiWriteMaster.bursts_started += 1
            self.awid.value = ident
            self.awaddr.value = address
            self.awlen.value = count - 1
            address_wait = random_delay(rng, address_probability, limit)
            data_wait = random_delay(rng, gap_probability, limit)
            address_done = False
            address_cycle = None
            driven_address = driven_data = False
            shown = -1
            beat = 0
            waited = 0
            while True:
                waited += 1
                if waited > self.timeout_cycles:
                    raise TimeoutError(
                        f"AXI4 burst at 0x{address:06x} not answered in {self.timeout_cycles} cycles"
                        f" ({beat} of {count} beats taken)"
                    )

                # Drive this cycle
                address_valid = not address_done and address_wait == 0
                data_valid = beat < count and data_wait == 0
                if address_valid != driven_address:
                    awvalid.value = int(address_valid)
                    driven_address = address_valid
                if data_valid and shown != beat:
                    wdata.value = words[beat] & 0xFFFFFFFFFFFFFFFF
                    if shown < 0 or beat == count - 1:
                        wlast.value = int(beat == count - 1)
                    shown = beat
                if data_valid != driven_data:
                    wvalid.value = int(data_valid)
                    driven_data = data_valid
                response_ready = always_ready or rng.random() < ready_probability
                if response_ready != driven_bready:
                    bready.value = int(response_ready)
                    driven_bready = response_ready
                await edge

                # Sample handshakes
                if address_valid and control_value(awready, reset, clock):
                    address_done = True
                    address_cycle = clock.cycle()
                if data_valid:
                    if control_value(wready, reset, clock):
                        beat += 1
                        data_wait = random_delay(rng, gap_probability, limit)
                elif beat < count:
                    data_wait = max(0, data_wait - 1)
                if response_ready and control_value(bvalid, reset, clock):
                    response = data_value(self.bresp, clock)
                    response_ident = data_value(self.bid, clock)
                    break
                address_wait = max(0, address_wait - 1)
            if driven_address:
                awvalid.value = 0
            if driven_data:
                wvalid.value = 0
            if not address_done or beat != count:
                raise AssertionError(
                    f"AXI4 write response at 0x{address:06x} after {beat} of {count} beats"
                    f" (address {'taken' if address_done else 'not taken'})"
                )
            if response_ident != ident:
                raise AssertionError(f"AXI4 write response ID {response_ident}, expected {ident}")
            results.append(BurstResult(response, ident, address_cycle, clock.cycle()))
        wlast.value = 0
        bready.value = 0
        return results

    async def write_words(self, address, words, max_burst=16):
        # Split into random INCR bursts that never cross a 4 KB boundary
        responses = []
        offset = 0
        while offset < len(words):
            start = address + 8 * offset
            room = (4096 - (start & 0xFFF)) // 8
            length = self.rng.randint(1, max(1, min(max_burst, 256)))
            length = min(length, room, len(words) - offset)
            result = await self.write_burst(start, words[offset : offset + length])
            responses.append(result.response)
            offset += length
        return responses


# AXI4-Stream source


@dataclass
class FrameRecord:
    beats: list
    tuser: int
    first_offer_cycle: int = None
    first_cycle: int = None
    last_cycle: int = None
    beat_cycles: list = field(default_factory=list)
    done: bool = False


class StreamSource:
    def __init__(self, dut, clock, prefix="s_axis_syn", seed=3, reset="rst_n"):
        self.clock = clock
        self.reset = getattr(dut, reset)
        self.rng = random.Random(seed)
        self.tdata = getattr(dut, f"{prefix}_tdata")
        self.tlast = getattr(dut, f"{prefix}_tlast")
        self.tuser = getattr(dut, f"{prefix}_tuser")
        self.tvalid = getattr(dut, f"{prefix}_tvalid")
        self.tready = getattr(dut, f"{prefix}_tready")
        self.lock = Lock()

        # Random timing knobs
        self.gap_probability = 0.0
        self.gap_limit = 3
        self.timeout_cycles = 200000
        self.idle()

    def idle(self):
        self.tvalid.value = 0
        self.tlast.value = 0
        self.tuser.value = 0
        self.tdata.value = 0

    async def send_frame(self, beats, tuser=0, record=None, last_index=None):
        async with self.lock:
            return await self._send_frame(beats, tuser, record, last_index)

    async def _send_frame(self, beats, tuser, record, last_index):
        rng = self.rng
        if record is None:
            record = FrameRecord(list(beats), tuser)
        if last_index is None:
            last_index = len(beats) - 1
        beat = 0
        gap = 0
        waited = 0
        while beat < len(beats):
            waited += 1
            if waited > self.timeout_cycles:
                raise TimeoutError(
                    f"syndrome frame stuck at beat {beat} of {len(beats)} for {self.timeout_cycles} cycles"
                )
            offer = gap == 0
            if offer:
                self.tdata.value = beats[beat] & 0xFFFFFFFFFFFFFFFF
                self.tlast.value = int(beat == last_index)
                self.tuser.value = tuser if beat == 0 else 0
                if beat == 0 and record.first_offer_cycle is None:
                    record.first_offer_cycle = self.clock.cycle() + 1
            self.tvalid.value = int(offer)
            await self.clock.edge

            if offer and control_value(self.tready, self.reset, self.clock):
                cycle = self.clock.cycle()
                record.beat_cycles.append(cycle)
                if beat == 0:
                    record.first_cycle = cycle
                beat += 1
                gap = random_delay(rng, self.gap_probability, self.gap_limit)
            elif not offer:
                gap -= 1
        record.last_cycle = record.beat_cycles[-1]
        record.done = True
        self.tvalid.value = 0
        self.tlast.value = 0
        self.tuser.value = 0
        return record


# AXI4-Stream sink


@dataclass
class StreamBeat:
    data: int
    user: int
    last: int
    cycle: int
    presented: int


class StreamSink:
    def __init__(self, dut, clock, prefix="m_axis_cor", seed=4, reset="rst_n"):
        self.clock = clock
        self.reset = getattr(dut, reset)
        self.rng = random.Random(seed)
        self.tdata = getattr(dut, f"{prefix}_tdata")
        self.tlast = getattr(dut, f"{prefix}_tlast")
        self.tuser = getattr(dut, f"{prefix}_tuser")
        self.tvalid = getattr(dut, f"{prefix}_tvalid")
        self.tready = getattr(dut, f"{prefix}_tready")
        self.beats = []
        self.listeners = []
        self.settings_changed = Event()
        self._ready_probability = 1.0
        self._ready_pattern = None
        self._stall_until = -1
        self.ready_low_cycles = []
        self.task = None
        self.tready.value = 0

    # Ready settings, which wake a sink that waits for tvalid

    @property
    def ready_probability(self):
        return self._ready_probability

    @ready_probability.setter
    def ready_probability(self, value):
        self._ready_probability = value
        self.settings_changed.set()

    @property
    def ready_pattern(self):
        return self._ready_pattern

    @ready_pattern.setter
    def ready_pattern(self, value):
        self._ready_pattern = value
        self.settings_changed.set()

    @property
    def stall_until(self):
        return self._stall_until

    @stall_until.setter
    def stall_until(self, value):
        self._stall_until = value
        self.settings_changed.set()

    def start(self):
        if self.task is None:
            self.task = cocotb.start_soon(self._run())

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None
        self.tready.value = 0

    def add_listener(self, callback):
        self.listeners.append(callback)

    def set_random_stalls(self, ready_probability):
        self.ready_probability = ready_probability
        self.ready_pattern = None

    def set_ready_pattern(self, pattern):
        # pattern(cycle) -> bool, cycle is the edge at which tready is sampled
        self.ready_pattern = pattern

    def stall_for(self, cycles):
        self.stall_until = self.clock.cycle() + cycles

    def ready_low_count(self, first_cycle, last_cycle):
        low = bisect.bisect_left(self.ready_low_cycles, first_cycle)
        high = bisect.bisect_right(self.ready_low_cycles, last_cycle)
        return high - low

    def _choose_ready(self, cycle):
        if cycle <= self.stall_until:
            return False
        if self.ready_pattern is not None:
            return bool(self.ready_pattern(cycle))
        if self.ready_probability >= 1.0:
            return True
        return self.rng.random() < self.ready_probability

    def _valid_now(self):
        # An unknown tvalid counts as high, so that the next edge samples it
        try:
            return bool(int(self.tvalid.value))
        except ValueError:
            return True

    async def _run(self):
        # While tready is held high and tvalid was low at the last edge, sleep
        # until tvalid rises or a ready setting changes, so that an idle port
        # costs no Python time per cycle
        presented = None
        driven = None
        valid = self._valid_now()
        edge = self.clock.edge
        while True:
            cycle = self.clock.cycle() + 1
            ready = self._choose_ready(cycle)
            if ready != driven:
                self.tready.value = int(ready)
                driven = ready
            steady = ready and self._ready_pattern is None and self._ready_probability >= 1.0
            if steady and not valid and presented is None:
                self.settings_changed.clear()
                await First(RisingEdge(self.tvalid), self.settings_changed.wait())
                valid = self._valid_now()
                continue
            await edge

            if not ready:
                self.ready_low_cycles.append(cycle)
            valid = bool(control_value(self.tvalid, self.reset, self.clock))
            if not valid:
                continue
            if presented is None:
                presented = cycle
            if not ready:
                continue
            beat = StreamBeat(
                data_value(self.tdata, self.clock),
                data_value(self.tuser, self.clock),
                data_value(self.tlast, self.clock),
                cycle,
                presented,
            )
            presented = None
            self.beats.append(beat)
            for callback in self.listeners:
                callback(beat)
