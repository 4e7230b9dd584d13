"""AXI4-Lite master and checks for the host register tests."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

RESP_OKAY = 0
RESP_SLVERR = 2

# Cycles a handshake may wait before the test fails. The register file
# answers within a few cycles, so this only ends a hung port.
WAIT_LIMIT = 1000


class AxilMaster:
    """Drives one write and one read at a time, with random channel order and ready gaps."""

    def __init__(self, dut, rng, clock_counter):
        self.dut = dut
        self.rng = rng
        self.clock = clock_counter
        self.ready_probability = 0.6
        self.max_delay = 3
        dut.s_axil_awvalid.value = 0
        dut.s_axil_awaddr.value = 0
        dut.s_axil_wvalid.value = 0
        dut.s_axil_wdata.value = 0
        dut.s_axil_wstrb.value = 0
        dut.s_axil_bready.value = 0
        dut.s_axil_arvalid.value = 0
        dut.s_axil_araddr.value = 0
        dut.s_axil_rready.value = 0

    async def _idle(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)

    async def _handshake(self, valid, ready):
        """Hold valid until ready; return the cycle of the transfer."""
        valid.value = 1
        for _ in range(WAIT_LIMIT):
            await ReadOnly()
            done = int(ready.value) == 1
            cycle = self.clock.cycle
            await RisingEdge(self.dut.clk)
            if done:
                valid.value = 0
                return cycle
        raise AssertionError(f"{ready._name} not high within {WAIT_LIMIT} cycles of {valid._name}")

    async def _send_aw(self, address, delay):
        await self._idle(delay)
        self.dut.s_axil_awaddr.value = address
        return await self._handshake(self.dut.s_axil_awvalid, self.dut.s_axil_awready)

    async def _send_w(self, data, strobes, delay):
        await self._idle(delay)
        self.dut.s_axil_wdata.value = data
        self.dut.s_axil_wstrb.value = strobes
        return await self._handshake(self.dut.s_axil_wvalid, self.dut.s_axil_wready)

    async def _accept(self, valid, ready, payload):
        for _ in range(WAIT_LIMIT):
            ready.value = int(self.rng.random() < self.ready_probability)
            await ReadOnly()
            done = int(valid.value) and int(ready.value)
            values = [int(signal.value) for signal in payload]
            cycle = self.clock.cycle
            await RisingEdge(self.dut.clk)
            if done:
                ready.value = 0
                return cycle, values
        raise AssertionError(f"{valid._name} not seen with {ready._name} within {WAIT_LIMIT} cycles")

    async def write(self, address, data, strobes=0xF, order=None):
        """Write with AW and W in random order; return (bresp, timing).

        With order "aligned" both channels start at once with no delay, so the
        timing repeats from one call to the next.
        """
        if order == "aligned":
            aw_delay = w_delay = 0
        else:
            order = self.rng.choice(["address first", "data first", "together"])
            aw_delay = self.rng.randint(0, self.max_delay) if order != "data first" else 0
            w_delay = self.rng.randint(0, self.max_delay) if order != "address first" else 0
            if order == "address first":
                w_delay = aw_delay + self.rng.randint(1, self.max_delay)
            elif order == "data first":
                aw_delay = w_delay + self.rng.randint(1, self.max_delay)
        aw_task = cocotb.start_soon(self._send_aw(address, aw_delay))
        w_task = cocotb.start_soon(self._send_w(data, strobes, w_delay))
        b_task = cocotb.start_soon(
            self._accept(self.dut.s_axil_bvalid, self.dut.s_axil_bready, [self.dut.s_axil_bresp])
        )
        aw_cycle = await aw_task
        w_cycle = await w_task
        b_cycle, (bresp,) = await b_task
        if b_cycle <= max(aw_cycle, w_cycle):
            raise AssertionError(f"write response at cycle {b_cycle} before AW {aw_cycle} and W {w_cycle}")
        return bresp, {"aw": aw_cycle, "w": w_cycle, "b": b_cycle}

    async def read(self, address):
        """Read; return (rdata, rresp, timing)."""
        delay = self.rng.randint(0, self.max_delay)
        self.dut.s_axil_araddr.value = address
        await self._idle(delay)
        self.dut.s_axil_araddr.value = address
        r_task = cocotb.start_soon(
            self._accept(
                self.dut.s_axil_rvalid,
                self.dut.s_axil_rready,
                [self.dut.s_axil_rdata, self.dut.s_axil_rresp],
            )
        )
        ar_cycle = await self._handshake(self.dut.s_axil_arvalid, self.dut.s_axil_arready)
        r_cycle, (rdata, rresp) = await r_task
        if r_cycle <= ar_cycle:
            raise AssertionError(f"read data at cycle {r_cycle} before its address at {ar_cycle}")
        return rdata, rresp, {"ar": ar_cycle, "r": r_cycle}
