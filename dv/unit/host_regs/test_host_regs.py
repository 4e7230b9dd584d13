"""Host register file unit tests."""

import os
import random
import re
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from axil import RESP_OKAY, RESP_SLVERR, AxilMaster

CLOCK_NS = 2
SEED = int(os.environ.get("HOST_REGS_SEED", "2024"))
MAX_QUBITS = int(os.environ.get("HOST_REGS_MAX_QUBITS", "2048"))
MAX_GENS = int(os.environ.get("HOST_REGS_MAX_GENS", "1024"))
NUM_ENGINES = int(os.environ.get("HOST_REGS_NUM_ENGINES", "4"))
HAS_BP = int(os.environ.get("HOST_REGS_HAS_BP", "0"))
HAS_READOUT = int(os.environ.get("HOST_REGS_HAS_READOUT", "0"))
MAX_LOGICALS = int(os.environ.get("HOST_REGS_MAX_LOGICALS", "256"))
HAS_WINDOW = int(os.environ.get("HOST_REGS_HAS_WINDOW", "1"))
HAS_SOFT = int(os.environ.get("HOST_REGS_HAS_SOFT", "0"))
DEFS_FILE = Path(__file__).resolve().parents[3] / "rtl" / "bol_defs.vh"


def header_constants():
    # Values are numbers or sums of earlier constants
    constants = {}
    for match in re.finditer(r"localparam\s+integer\s+(\w+)\s*=\s*([\w\s+]+?)\s*;", DEFS_FILE.read_text()):
        terms = [term.strip() for term in match.group(2).split("+")]
        if all(term.isdigit() or term in constants for term in terms):
            constants[match.group(1)] = sum(int(term) if term.isdigit() else constants[term] for term in terms)
    return constants


DEFS = header_constants()

# Register map
ID = 0x00
FEATURES = 0x04
SIZE = 0x08
CONTROL = 0x10
STATUS = 0x14
VIOLATION = 0x18
FLIP_CAP = 0x20
DEADLINE = 0x24
BP_ITERATIONS = 0x28
BP_SCALE = 0x2C
BP_PRIOR = 0x30
BP_RESERVE = 0x34
READOUT_LIMIT = 0x38
NUM_LOGICALS = 0x3C
NUM_QUBITS = 0x40
X_GENERATORS = 0x44
Z_GENERATORS = 0x48
BP_BEATS = 0x4C
ROUNDS = 0x50
OVERRUNS = 0x54
DEADLINE_STOPS = 0x58
FRAMING_ERRORS = 0x5C
NO_CODE_ROUNDS = 0x60
READOUTS = 0x64
READOUT_LIMIT_STOPS = 0x68
ERRORS = 0x70
IRQ_ENABLE = 0x74
WINDOW = 0x78
SOFT = 0x7C
LLR_SHADOW = [0x80, 0x84, 0x88, 0x8C]
LLR_TABLE = [0x90, 0x94, 0x98, 0x9C]

# LLR tables: 16 classes of 7 bits, four to a register, one byte each
LLR_CLASSES = 16
LLR_BITS = 7
LLR_WORD_MASK = 0x7F7F7F7F
LLR_RESET_WORD = 0x7F7F7F7F

# Writable fields: mask and reset value
RW_FIELDS = {
    FLIP_CAP: (0x7FF, 1024),
    DEADLINE: (0xFFFF, 1000),
    BP_ITERATIONS: (0x1F, 8),
    BP_SCALE: (0xF, 12),
    BP_PRIOR: (0x7F, 16),
    BP_RESERVE: (0xFFFF, 300),
    READOUT_LIMIT: (0xFFFF, 8000),
    IRQ_ENABLE: (0x1FF, 0),
}
GEOMETRY_FIELDS = {NUM_QUBITS: 0xFFF, X_GENERATORS: 0x7FF, Z_GENERATORS: 0x7FF, BP_BEATS: 0x01FF01FF,
                   NUM_LOGICALS: 0x1FF}
COUNTERS = [ROUNDS, OVERRUNS, DEADLINE_STOPS, FRAMING_ERRORS, NO_CODE_ROUNDS, READOUTS, READOUT_LIMIT_STOPS]
READ_ONLY = [ID, FEATURES, SIZE, STATUS, VIOLATION] + COUNTERS + LLR_TABLE
MAPPED = sorted(set(READ_ONLY + [CONTROL, ERRORS, WINDOW, SOFT] + LLR_SHADOW + list(RW_FIELDS) +
                    list(GEOMETRY_FIELDS)))
UNMAPPED = [address for address in range(0, 256) if address not in MAPPED]

# Parameter bundle fields: register, width
PARAM_FIELDS = [
    (FLIP_CAP, "BOL_PRM_FLIP_CAP_LSB", 11),
    (DEADLINE, "BOL_PRM_DEADLINE_LSB", 16),
    (BP_ITERATIONS, "BOL_PRM_BP_ITERS_LSB", 5),
    (BP_SCALE, "BOL_PRM_BP_SCALE_LSB", 4),
    (BP_PRIOR, "BOL_PRM_BP_PRIOR_LSB", 7),
    (BP_RESERVE, "BOL_PRM_BP_RESERVE_LSB", 16),
    (READOUT_LIMIT, "BOL_PRM_READOUT_LIMIT_LSB", 16),
]

# CONTROL commands
LOAD_REQUEST = 1 << 0
LOAD_COMMIT = 1 << 1
FRAME_CLEAR = 1 << 2
COUNTER_CLEAR = 1 << 3
LLR_APPLY = 1 << 4

# STATUS bits
ST_LOAD_PENDING = 1 << 0
ST_CLEAR_BUSY = 1 << 1
ST_LOAD_MODE = 1 << 2
ST_CODE_VALID = 1 << 3
ST_FRAME_CLEAR_BUSY = 1 << 4
ST_COMMIT_REFUSED = 1 << 5
ST_IDLE = 1 << 6
ST_UNWRITTEN = 1 << 7
ST_BAD_GEOMETRY = 1 << 8
ST_VIOLATION = 1 << 9

# ERRORS bits
ERR_OVERRUN = 1 << 0
ERR_FRAMING = 1 << 1
ERR_VIOLATION = 1 << 2
ERR_COMMIT_REFUSED = 1 << 3
ERR_DEADLINE = 1 << 4
ERR_NO_CODE = 1 << 5
ERR_BP_FAULT = 1 << 6
ERR_READOUT_DONE = 1 << 7
ERR_READOUT_LIMIT = 1 << 8
ERR_ALL = (1 << 9) - 1

# WINDOW values and the field of the effective W
WINDOW_SINGLE = 1
WINDOW_TWO_LAYERS = 2
WINDOW_EFFECTIVE_LSB = 16

ID_VALUE = 0x424F4C01
FEATURES_VALUE = ((MAX_LOGICALS if HAS_READOUT else 0) << 16) | (DEFS["BOL_DEADLINE_GUARD"] << 8) | \
    (NUM_ENGINES << 4) | (HAS_SOFT << 3) | (HAS_WINDOW << 2) | (HAS_READOUT << 1) | HAS_BP
SIZE_VALUE = (MAX_GENS << 16) | MAX_QUBITS

EVENT_SIGNALS = ["ev_round", "ev_overrun", "ev_framing", "ev_no_code", "ev_deadline_x", "ev_deadline_z",
                 "ev_bp_fault", "ev_readout_done", "ev_readout_limit_x", "ev_readout_limit_z"]


def strobe_mask(strobes):
    mask = 0
    for index in range(4):
        if strobes >> index & 1:
            mask |= 0xFF << (8 * index)
    return mask


class RegisterModel:
    """Register values as the register map defines them."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.values = {address: reset for address, (_, reset) in RW_FIELDS.items()}
        self.values.update({address: 0 for address in GEOMETRY_FIELDS})
        self.window_pending = WINDOW_SINGLE
        self.window_effective = WINDOW_SINGLE
        self.update_window()
        self.values[SOFT] = 0
        self.values.update({address: LLR_RESET_WORD for address in LLR_SHADOW + LLR_TABLE})

    def update_window(self):
        self.values[WINDOW] = self.window_effective << WINDOW_EFFECTIVE_LSB | self.window_pending

    def write(self, address, data, strobes, geometry_writable):
        """Apply a write; return the expected response."""
        bytes_mask = strobe_mask(strobes)
        if address in RW_FIELDS:
            field_mask = RW_FIELDS[address][0]
            value = (self.values[address] & ~bytes_mask | data & bytes_mask) & field_mask
            if address == BP_ITERATIONS and value > 16:
                value = 16
            self.values[address] = value
            return RESP_OKAY
        if address in GEOMETRY_FIELDS:
            if not geometry_writable:
                return RESP_SLVERR
            field_mask = GEOMETRY_FIELDS[address]
            self.values[address] = (self.values[address] & ~bytes_mask | data & bytes_mask) & field_mask
            return RESP_OKAY
        if address == WINDOW:
            if not strobes & 1:
                return RESP_OKAY
            value = data & 0x3
            if value == WINDOW_SINGLE or (value == WINDOW_TWO_LAYERS and HAS_WINDOW):
                self.window_pending = value
                self.update_window()
                return RESP_OKAY
            return RESP_SLVERR
        if address == SOFT:
            if not strobes & 1:
                return RESP_OKAY
            if data & 1 and not HAS_SOFT:
                return RESP_SLVERR
            self.values[SOFT] = data & 1
            return RESP_OKAY
        if address in LLR_SHADOW:
            self.values[address] = (self.values[address] & ~bytes_mask | data & bytes_mask) & LLR_WORD_MASK
            return RESP_OKAY
        if address == CONTROL and strobes & 1 and data & LLR_APPLY:
            for shadow, table in zip(LLR_SHADOW, LLR_TABLE):
                self.values[table] = self.values[shadow]
        if address in READ_ONLY or address in (CONTROL, ERRORS):
            return RESP_OKAY
        return RESP_SLVERR

    def llr_table(self, addresses=None):
        """The 16 entries held in the active table, or in the given registers."""
        words = [self.values[address] for address in (addresses or LLR_TABLE)]
        return [words[entry // 4] >> 8 * (entry % 4) & 0x7F for entry in range(LLR_CLASSES)]

    def params(self):
        bundle = 0
        for address, lsb_name, width in PARAM_FIELDS:
            bundle |= (self.values[address] & ((1 << width) - 1)) << DEFS[lsb_name]
        bundle |= self.values[SOFT] << DEFS["BOL_PRM_SOFT_BIT"]
        for entry, value in enumerate(self.llr_table()):
            bundle |= value << (DEFS["BOL_PRM_LLR_LSB"] + LLR_BITS * entry)
        return bundle


def bundle_soft(params):
    return params >> DEFS["BOL_PRM_SOFT_BIT"] & 1


def bundle_table(params):
    lsb = DEFS["BOL_PRM_LLR_LSB"]
    return [params >> (lsb + LLR_BITS * entry) & 0x7F for entry in range(LLR_CLASSES)]


class Environment:
    """Stands in for the top level, loader and tables; checks handshake rules."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.errors = []
        self.clear_cycles = 40
        self.commit_delay = 6
        self.commit_violation = 0
        self.commit_unwritten = 0
        self.clear_busy_window = None
        self.commit_cycle = None
        self.pulses = {"clear_start": [], "frame_clear": [], "commit_request": []}
        self.quiet_history = {}
        self.previous = None

    def fail(self, message):
        text = f"cycle {self.cycle}: {message}"
        self.errors.append(text)
        self.dut._log.error(text)

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            self.drive()
            await ReadOnly()
            self.sample()

    def drive(self):
        dut = self.dut
        window = self.clear_busy_window
        dut.clear_busy.value = int(window is not None and window[0] <= self.cycle < window[1])
        if window is not None and self.cycle == window[0]:
            dut.tables_touched.value = 0
        commit_now = self.commit_cycle == self.cycle
        dut.commit_done.value = int(commit_now)
        dut.commit_violation.value = self.commit_violation if commit_now else 0
        dut.commit_unwritten.value = self.commit_unwritten if commit_now else 0

    def sample(self):
        dut = self.dut
        values = {
            name: int(getattr(dut, name).value)
            for name in [
                "rst_n",
                "s_axil_awready",
                "s_axil_wready",
                "s_axil_arready",
                "s_axil_bvalid",
                "s_axil_bready",
                "s_axil_bresp",
                "s_axil_rvalid",
                "s_axil_rready",
                "s_axil_rdata",
                "s_axil_rresp",
                "clear_start",
                "frame_clear",
                "commit_request",
                "quiet",
            ]
        }
        self.quiet_history[self.cycle] = values["quiet"]
        if values["rst_n"] == 0:
            for name in ["s_axil_awready", "s_axil_wready", "s_axil_arready", "s_axil_bvalid", "s_axil_rvalid"]:
                if values[name]:
                    self.fail(f"{name} high in reset")
            self.clear_busy_window = None
            self.commit_cycle = None
            self.previous = None
            return

        # Responses held until accepted
        previous = self.previous
        if previous is not None:
            if previous["s_axil_bvalid"] and not previous["s_axil_bready"]:
                if not values["s_axil_bvalid"] or values["s_axil_bresp"] != previous["s_axil_bresp"]:
                    self.fail("write response dropped or changed before bready")
            if previous["s_axil_rvalid"] and not previous["s_axil_rready"]:
                if (
                    not values["s_axil_rvalid"]
                    or values["s_axil_rdata"] != previous["s_axil_rdata"]
                    or values["s_axil_rresp"] != previous["s_axil_rresp"]
                ):
                    self.fail("read data dropped or changed before rready")
        self.previous = values

        # Pulses last one cycle and follow quiet
        for name, cycles in self.pulses.items():
            if values[name]:
                if cycles and cycles[-1] == self.cycle - 1:
                    self.fail(f"{name} high for more than one cycle")
                cycles.append(self.cycle)
                if name != "commit_request":
                    recent = [self.quiet_history.get(self.cycle - lag, 0) for lag in (0, 1)]
                    if not any(recent):
                        self.fail(f"{name} without quiet")
        if values["clear_start"]:
            self.clear_busy_window = (self.cycle + 1, self.cycle + 1 + self.clear_cycles)
        if values["commit_request"]:
            self.commit_cycle = self.cycle + self.commit_delay


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.env = Environment(dut)
        self.axil = AxilMaster(dut, self.rng, self.env)
        self.model = RegisterModel()

    async def start(self, quiet=1):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        dut.rst_n.value = 0
        dut.quiet.value = quiet
        dut.clear_busy.value = 0
        dut.tables_touched.value = 0
        dut.commit_done.value = 0
        dut.commit_violation.value = 0
        dut.commit_unwritten.value = 0
        dut.violation_valid.value = 0
        dut.violation.value = 0
        dut.window_active.value = 0
        for name in EVENT_SIGNALS:
            getattr(dut, name).value = 0
        cocotb.start_soon(self.env.run())
        await self.cycles(4)
        dut.rst_n.value = 1
        await self.cycles(1)

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def read(self, address, expect_resp=RESP_OKAY):
        data, resp, _ = await self.axil.read(address)
        assert resp == expect_resp, f"read {address:#04x}: resp {resp}, expected {expect_resp}"
        return data

    async def write(self, address, data, strobes=0xF, expect_resp=RESP_OKAY):
        resp, _ = await self.axil.write(address, data, strobes)
        assert resp == expect_resp, f"write {address:#04x}: resp {resp}, expected {expect_resp}"

    async def status(self):
        return await self.read(STATUS)

    async def wait_status(self, mask, value, limit=2000):
        for _ in range(limit):
            status = await self.status()
            if status & mask == value:
                return status
        raise AssertionError(f"STATUS {status:#x} never matched {value:#x} under {mask:#x}")

    async def check_params(self):
        await ReadOnly()
        params = int(self.dut.params.value)
        await RisingEdge(self.dut.clk)
        assert params == self.model.params(), f"params {params:#x}, expected {self.model.params():#x}"

    async def params_now(self):
        await ReadOnly()
        params = int(self.dut.params.value)
        await RisingEdge(self.dut.clk)
        return params

    async def signal(self, name):
        await ReadOnly()
        value = int(getattr(self.dut, name).value)
        await RisingEdge(self.dut.clk)
        return value

    async def enter_load_mode(self):
        """Request a load with quiet high and wait for load mode."""
        self.dut.quiet.value = 1
        await self.write(CONTROL, LOAD_REQUEST)
        await self.wait_status(ST_LOAD_MODE | ST_CLEAR_BUSY | ST_LOAD_PENDING, ST_LOAD_MODE)

    async def commit_code(self, qubits=None, x_gens=None, z_gens=None):
        """Load geometry and commit it with the loader reporting success."""
        await self.enter_load_mode()
        for address, value in (
            (NUM_QUBITS, qubits or min(400, MAX_QUBITS)),
            (X_GENERATORS, x_gens or min(200, MAX_GENS)),
            (Z_GENERATORS, z_gens or min(200, MAX_GENS)),
        ):
            await self.write(address, value)
            self.model.values[address] = value
        self.env.commit_violation = 0
        self.env.commit_unwritten = 0
        await self.write(CONTROL, LOAD_COMMIT)
        await self.wait_status(ST_CODE_VALID | ST_LOAD_MODE, ST_CODE_VALID)

    def finish(self):
        assert not self.env.errors, "\n".join(self.env.errors[:20])


@cocotb.test()
async def test_reset_values(dut):
    """Every register reads its reset value; unmapped addresses give SLVERR and zero."""
    bench = Bench(dut, SEED + 1)
    await bench.start(quiet=0)
    expected = {
        ID: ID_VALUE,
        FEATURES: FEATURES_VALUE,
        SIZE: SIZE_VALUE,
        CONTROL: 0,
        STATUS: 0,
        VIOLATION: 0,
        NUM_QUBITS: 0,
        X_GENERATORS: 0,
        Z_GENERATORS: 0,
        BP_BEATS: 0,
        NUM_LOGICALS: 0,
        ERRORS: 0,
        WINDOW: WINDOW_SINGLE << WINDOW_EFFECTIVE_LSB | WINDOW_SINGLE,
        SOFT: 0,
    }
    expected.update({address: LLR_RESET_WORD for address in LLR_SHADOW + LLR_TABLE})
    expected.update({address: reset for address, (_, reset) in RW_FIELDS.items()})
    expected.update({address: 0 for address in COUNTERS})
    for address in MAPPED:
        value = await bench.read(address)
        dut._log.info("reset value %#04x = %#010x", address, value)
        assert value == expected[address], f"{address:#04x} reads {value:#x}, expected {expected[address]:#x}"
    for address in UNMAPPED:
        value = await bench.read(address, expect_resp=RESP_SLVERR)
        assert value == 0, f"unmapped {address:#04x} reads {value:#x}"
    dut._log.info("%d unmapped addresses answered SLVERR", len(UNMAPPED))
    dut.quiet.value = 1
    await bench.cycles(2)
    assert await bench.status() == ST_IDLE
    for name, value in [("code_valid", 0), ("load_mode", 0), ("ingest_hold", 0), ("irq", 0), ("window_pending", 0)]:
        assert await bench.signal(name) == value, f"{name} after reset"
    await bench.check_params()
    bench.finish()


@cocotb.test()
async def test_register_access(dut):
    """Read-write fields, byte strobes, the BP_ITERATIONS limit and read-only writes."""
    bench = Bench(dut, SEED + 2)
    await bench.start()
    model = bench.model
    for address in RW_FIELDS:
        for data, strobes in [(0xFFFFFFFF, 0xF), (0, 0xF), (0xA5A5A5A5, 0x1), (0x5A5A5A5A, 0x2), (0x12345678, 0x0)]:
            await bench.write(address, data, strobes, model.write(address, data, strobes, False))
            value = await bench.read(address)
            assert value == model.values[address], f"{address:#04x} reads {value:#x}, expected {model.values[address]:#x}"
    dut._log.info("read-write fields and strobes checked")

    # Limit of BP_ITERATIONS
    for data, strobes, expected in [(17, 0xF, 16), (31, 0xF, 16), (16, 0xF, 16), (15, 0xF, 15), (0, 0xF, 0), (31, 0xE, 0)]:
        await bench.write(BP_ITERATIONS, data, strobes)
        value = await bench.read(BP_ITERATIONS)
        assert value == expected, f"BP_ITERATIONS {data} with strobes {strobes:#x} reads {value}"
        model.values[BP_ITERATIONS] = expected
    dut._log.info("BP_ITERATIONS limit checked")

    # Read-only and write-only registers
    for address in READ_ONLY + [CONTROL]:
        data = 0 if address == CONTROL else 0xFFFFFFFF
        await bench.write(address, data)
    for address, expected in [(ID, ID_VALUE), (FEATURES, FEATURES_VALUE), (SIZE, SIZE_VALUE), (CONTROL, 0)]:
        assert await bench.read(address) == expected
    for address in COUNTERS:
        assert await bench.read(address) == 0
    await bench.check_params()
    bench.finish()


@cocotb.test()
async def test_slverr(dut):
    """Unmapped writes and refused geometry writes answer SLVERR and change nothing."""
    bench = Bench(dut, SEED + 3)
    await bench.start()
    for address in bench.rng.sample(UNMAPPED, 40):
        await bench.write(address, 0xFFFFFFFF, expect_resp=RESP_SLVERR)
    for address in MAPPED:
        if address in RW_FIELDS:
            assert await bench.read(address) == RW_FIELDS[address][1]
    dut._log.info("unmapped writes refused")

    # Geometry outside load mode
    for address in GEOMETRY_FIELDS:
        await bench.write(address, 5, expect_resp=RESP_SLVERR)
        assert await bench.read(address) == 0

    # Geometry in load mode, before and after the first table word
    await bench.enter_load_mode()
    await bench.write(NUM_QUBITS, 0xFFFFFFFF)
    await bench.write(X_GENERATORS, 0x1234, 0x1)
    await bench.write(Z_GENERATORS, 0x0777)
    await bench.write(BP_BEATS, 0x01230045)
    assert await bench.read(NUM_QUBITS) == 0xFFF
    assert await bench.read(X_GENERATORS) == 0x34
    assert await bench.read(Z_GENERATORS) == 0x777
    assert await bench.read(BP_BEATS) == 0x01230045
    dut.tables_touched.value = 1
    for address in GEOMETRY_FIELDS:
        await bench.write(address, 3, expect_resp=RESP_SLVERR)
    assert await bench.read(NUM_QUBITS) == 0xFFF
    assert await bench.read(X_GENERATORS) == 0x34
    assert await bench.read(Z_GENERATORS) == 0x777
    assert await bench.read(BP_BEATS) == 0x01230045
    assert await bench.signal("x_bp_beats") == 0x45 and await bench.signal("z_bp_beats") == 0x123
    dut._log.info("geometry refused after the first table word")

    # A new clear makes geometry writable again
    await bench.write(CONTROL, LOAD_REQUEST)
    await bench.wait_status(ST_LOAD_MODE | ST_CLEAR_BUSY, ST_LOAD_MODE)
    assert await bench.signal("tables_touched") == 0
    await bench.write(NUM_QUBITS, 7)
    assert await bench.read(NUM_QUBITS) == 7
    bench.finish()


@cocotb.test()
async def test_errors_and_irq(dut):
    """Sticky error bits, write-one-to-clear, the violation edge and the interrupt."""
    bench = Bench(dut, SEED + 4)
    await bench.start()
    events = [
        ("ev_overrun", ERR_OVERRUN),
        ("ev_framing", ERR_FRAMING),
        ("ev_deadline_x", ERR_DEADLINE),
        ("ev_deadline_z", ERR_DEADLINE),
        ("ev_no_code", ERR_NO_CODE),
        ("ev_bp_fault", ERR_BP_FAULT),
        ("ev_readout_done", ERR_READOUT_DONE),
        ("ev_readout_limit_x", ERR_READOUT_LIMIT),
        ("ev_readout_limit_z", ERR_READOUT_LIMIT),
    ]
    for name, bit in events:
        getattr(dut, name).value = 1
        await bench.cycles(1)
        getattr(dut, name).value = 0
        await bench.cycles(2)
        assert await bench.read(ERRORS) == bit, f"{name} should set {bit:#x}"
        assert await bench.signal("irq") == 0, "irq with nothing enabled"
        await bench.write(IRQ_ENABLE, bit)
        await bench.cycles(1)
        assert await bench.signal("irq") == 1, f"irq for {name}"
        await bench.write(IRQ_ENABLE, ERR_ALL & ~bit)
        await bench.cycles(1)
        assert await bench.signal("irq") == 0, f"irq for {name} not enabled"
        await bench.write(ERRORS, ERR_ALL & ~bit)
        assert await bench.read(ERRORS) == bit, "writing zero must not clear"
        await bench.write(ERRORS, bit, 0x0)
        assert await bench.read(ERRORS) == bit, "write without strobes must not clear"
        await bench.write(ERRORS, bit)
        assert await bench.read(ERRORS) == 0, f"{name} bit not cleared"
        await bench.write(IRQ_ENABLE, 0)
        dut._log.info("%s sets ERRORS %#x", name, bit)

    # An event during the clearing write sets the bit again
    dut.ev_overrun.value = 1
    await bench.write(ERRORS, ERR_OVERRUN)
    await bench.cycles(1)
    dut.ev_overrun.value = 0
    assert await bench.read(ERRORS) == ERR_OVERRUN, "event in the clearing cycle lost"
    await bench.write(ERRORS, ERR_OVERRUN)
    assert await bench.read(ERRORS) == 0

    # Violation: edge sets the bit, STATUS and VIOLATION follow the loader
    dut.violation.value = 0x8A5003FF
    dut.violation_valid.value = 1
    await bench.cycles(2)
    assert await bench.read(ERRORS) == ERR_VIOLATION
    assert await bench.read(VIOLATION) == 0x8A5003FF
    assert await bench.status() & ST_VIOLATION
    await bench.write(ERRORS, ERR_VIOLATION)
    await bench.cycles(5)
    assert await bench.read(ERRORS) == 0, "violation bit set again without a new violation"
    dut.violation_valid.value = 0
    dut.violation.value = 0
    await bench.cycles(2)
    assert not await bench.status() & ST_VIOLATION
    dut.violation_valid.value = 1
    await bench.cycles(2)
    assert await bench.read(ERRORS) == ERR_VIOLATION, "second violation edge"
    dut._log.info("violation edge checked")

    # Reserved bits never set, every enable bit works
    await bench.write(IRQ_ENABLE, 0xFFFFFFFF)
    assert await bench.read(IRQ_ENABLE) == ERR_ALL
    await bench.write(ERRORS, 0xFFFFFFFF)
    dut.violation_valid.value = 0
    await bench.cycles(2)
    assert await bench.read(ERRORS) == 0
    assert await bench.signal("irq") == 0
    bench.finish()


@cocotb.test()
async def test_counters(dut):
    """Counters follow random event pulses, count both deadlines and clear together."""
    bench = Bench(dut, SEED + 5)
    await bench.start()
    rng = bench.rng
    counts = {address: 0 for address in COUNTERS}
    for burst in range(3):
        cycles = rng.randint(200, 600)
        for _ in range(cycles):
            pulses = {name: int(rng.random() < 0.3) for name in EVENT_SIGNALS}
            if rng.random() < 0.1:
                pulses["ev_deadline_x"] = pulses["ev_deadline_z"] = 1
            if rng.random() < 0.1:
                pulses["ev_readout_limit_x"] = pulses["ev_readout_limit_z"] = 1
            for name, value in pulses.items():
                getattr(dut, name).value = value
            counts[ROUNDS] += pulses["ev_round"]
            counts[OVERRUNS] += pulses["ev_overrun"]
            counts[FRAMING_ERRORS] += pulses["ev_framing"]
            counts[NO_CODE_ROUNDS] += pulses["ev_no_code"]
            counts[DEADLINE_STOPS] += pulses["ev_deadline_x"] + pulses["ev_deadline_z"]
            counts[READOUTS] += pulses["ev_readout_done"]
            counts[READOUT_LIMIT_STOPS] += pulses["ev_readout_limit_x"] + pulses["ev_readout_limit_z"]
            await RisingEdge(dut.clk)
        for name in EVENT_SIGNALS:
            getattr(dut, name).value = 0
        await bench.cycles(2)
        for address in COUNTERS:
            value = await bench.read(address)
            assert value == counts[address], f"counter {address:#04x} reads {value}, expected {counts[address]}"
        dut._log.info("burst %d of %d cycles: counters %s", burst, cycles, [counts[a] for a in COUNTERS])

    # COUNTER_CLEAR alone and together with FRAME_CLEAR
    await bench.write(CONTROL, COUNTER_CLEAR)
    for address in COUNTERS:
        assert await bench.read(address) == 0
    dut.ev_round.value = 1
    await bench.cycles(3)
    dut.ev_round.value = 0
    dut.quiet.value = 1
    await bench.write(CONTROL, COUNTER_CLEAR | FRAME_CLEAR)
    assert await bench.read(ROUNDS) == 0
    await bench.wait_status(ST_FRAME_CLEAR_BUSY, 0)
    assert len(bench.env.pulses["frame_clear"]) == 1, "frame clear with counter clear"
    bench.finish()


@cocotb.test()
async def test_load_sequence(dut):
    """Load request, clear, load mode, refused and accepted commits."""
    bench = Bench(dut, SEED + 6)
    await bench.start(quiet=0)
    env = bench.env
    env.clear_cycles = 300

    # Pending until quiet
    await bench.write(CONTROL, LOAD_REQUEST)
    await bench.cycles(100)
    assert await bench.status() == ST_LOAD_PENDING
    assert await bench.signal("ingest_hold") == 1
    assert not env.pulses["clear_start"], "clear started without quiet"
    await bench.write(CONTROL, LOAD_REQUEST)
    await bench.write(CONTROL, LOAD_COMMIT)
    await bench.write(CONTROL, FRAME_CLEAR)
    assert await bench.status() == ST_LOAD_PENDING, "commands during a pending load"
    dut._log.info("load pending while not quiet")

    # Clear once quiet
    dut.quiet.value = 1
    await bench.wait_status(ST_CLEAR_BUSY, ST_CLEAR_BUSY)
    assert len(env.pulses["clear_start"]) == 1
    assert env.pulses["frame_clear"] == env.pulses["clear_start"], "frame clear with the load clear"
    assert await bench.signal("load_mode") == 0
    await bench.write(CONTROL, LOAD_REQUEST)
    await bench.write(CONTROL, LOAD_COMMIT)
    status = await bench.wait_status(ST_LOAD_MODE, ST_LOAD_MODE)
    assert status == ST_LOAD_MODE | ST_IDLE, f"STATUS {status:#x} in load mode"
    assert len(env.pulses["clear_start"]) == 1, "second clear started during the clear"
    assert not env.pulses["commit_request"], "commit outside load mode"
    assert env.cycle - env.pulses["clear_start"][0] >= env.clear_cycles
    assert await bench.signal("load_mode") == 1
    assert await bench.signal("ingest_hold") == 1
    dut._log.info("load mode after %d clear cycles", env.clear_cycles)

    # Refused commits
    await bench.write(NUM_QUBITS, MAX_QUBITS)
    await bench.write(X_GENERATORS, MAX_GENS)
    await bench.write(Z_GENERATORS, 1)
    for violation, unwritten in [(0, 1), (1, 0), (1, 1)]:
        env.commit_violation = violation
        env.commit_unwritten = unwritten
        requests = len(env.pulses["commit_request"])
        await bench.write(CONTROL, LOAD_COMMIT)
        status = await bench.wait_status(ST_COMMIT_REFUSED, ST_COMMIT_REFUSED)
        assert len(env.pulses["commit_request"]) == requests + 1
        expected = ST_LOAD_MODE | ST_IDLE | ST_COMMIT_REFUSED | (ST_UNWRITTEN if unwritten else 0)
        assert status == expected, f"STATUS {status:#x} after refusal, expected {expected:#x}"
        assert await bench.read(ERRORS) == ERR_COMMIT_REFUSED
        await bench.write(ERRORS, ERR_COMMIT_REFUSED)
        assert await bench.signal("code_valid") == 0
        await bench.write(CONTROL, LOAD_REQUEST)
        status = await bench.wait_status(ST_LOAD_MODE | ST_CLEAR_BUSY | ST_LOAD_PENDING, ST_LOAD_MODE)
        assert status == ST_LOAD_MODE | ST_IDLE, "LOAD_REQUEST clears the verdict bits"
        dut._log.info("commit refused with violation %d unwritten %d", violation, unwritten)

    # Accepted commit, with two command bits set
    env.commit_violation = 0
    env.commit_unwritten = 0
    await bench.write(CONTROL, LOAD_COMMIT | FRAME_CLEAR)
    status = await bench.wait_status(ST_CODE_VALID, ST_CODE_VALID)
    assert status == ST_CODE_VALID | ST_IDLE, f"STATUS {status:#x} after commit"
    assert await bench.signal("load_mode") == 0
    assert await bench.signal("ingest_hold") == 0
    assert await bench.signal("code_valid") == 1
    assert await bench.read(ERRORS) == 0
    assert await bench.read(NUM_QUBITS) == MAX_QUBITS
    assert await bench.signal("num_qubits") == MAX_QUBITS
    assert await bench.signal("x_gens") == MAX_GENS
    assert await bench.signal("z_gens") == 1
    assert len(env.pulses["frame_clear"]) == 4, "FRAME_CLEAR with LOAD_COMMIT should be dropped"
    await bench.write(CONTROL, LOAD_COMMIT)
    await bench.cycles(20)
    assert len(env.pulses["commit_request"]) == 4, "commit outside load mode"
    dut._log.info("commit accepted")

    # Code stays valid until the next clear starts
    dut.quiet.value = 0
    await bench.write(CONTROL, LOAD_REQUEST | LOAD_COMMIT)
    await bench.cycles(30)
    status = await bench.status()
    assert status == ST_LOAD_PENDING | ST_CODE_VALID, f"STATUS {status:#x} while a reload waits"
    dut.quiet.value = 1
    status = await bench.wait_status(ST_CLEAR_BUSY, ST_CLEAR_BUSY)
    assert not status & ST_CODE_VALID
    assert await bench.signal("code_valid") == 0
    await bench.wait_status(ST_LOAD_MODE, ST_LOAD_MODE)
    bench.finish()


@cocotb.test()
async def test_bad_geometry(dut):
    """Commit refused for a zero or oversized geometry register without asking the loader."""
    bench = Bench(dut, SEED + 7)
    await bench.start()
    env = bench.env
    await bench.enter_load_mode()
    good = {NUM_QUBITS: MAX_QUBITS, X_GENERATORS: MAX_GENS, Z_GENERATORS: MAX_GENS}
    limits = {NUM_QUBITS: MAX_QUBITS, X_GENERATORS: MAX_GENS, Z_GENERATORS: MAX_GENS}
    for address in limits:
        for bad in (0, limits[address] + 1, GEOMETRY_FIELDS[address]):
            for other, value in good.items():
                await bench.write(other, value)
            await bench.write(address, bad)
            await bench.write(CONTROL, LOAD_COMMIT)
            status = await bench.wait_status(ST_COMMIT_REFUSED, ST_COMMIT_REFUSED)
            expected = ST_LOAD_MODE | ST_IDLE | ST_COMMIT_REFUSED | ST_BAD_GEOMETRY
            assert status == expected, f"STATUS {status:#x} for {address:#04x} = {bad}"
            assert await bench.read(ERRORS) == ERR_COMMIT_REFUSED
            await bench.write(ERRORS, ERR_COMMIT_REFUSED)
            await bench.write(CONTROL, LOAD_REQUEST)
            await bench.wait_status(ST_LOAD_MODE | ST_CLEAR_BUSY | ST_LOAD_PENDING, ST_LOAD_MODE)
    assert not env.pulses["commit_request"]
    dut._log.info("bad geometry refused in %d cases", 3 * len(limits))

    # Geometry at the limits is accepted
    for address, value in good.items():
        await bench.write(address, value)
    await bench.write(CONTROL, LOAD_COMMIT)
    status = await bench.wait_status(ST_CODE_VALID, ST_CODE_VALID)
    assert status == ST_CODE_VALID | ST_IDLE
    assert len(env.pulses["commit_request"]) == 1
    bench.finish()


@cocotb.test()
async def test_frame_clear(dut):
    """Frame clear waits for quiet, pulses once and releases the hold."""
    bench = Bench(dut, SEED + 8)
    await bench.start(quiet=0)
    env = bench.env

    # Only the lowest command bit takes effect, so LOAD_COMMIT masks FRAME_CLEAR
    await bench.write(CONTROL, LOAD_COMMIT | FRAME_CLEAR)
    await bench.cycles(5)
    assert await bench.status() == 0, "FRAME_CLEAR taken together with LOAD_COMMIT"
    assert await bench.signal("ingest_hold") == 0
    await bench.write(CONTROL, FRAME_CLEAR)
    await bench.cycles(50)
    assert await bench.status() == ST_FRAME_CLEAR_BUSY
    assert await bench.signal("ingest_hold") == 1
    assert not env.pulses["frame_clear"]
    await bench.write(CONTROL, FRAME_CLEAR)
    dut.quiet.value = 1
    status = await bench.wait_status(ST_FRAME_CLEAR_BUSY, 0)
    assert status == ST_IDLE
    assert await bench.signal("ingest_hold") == 0
    assert len(env.pulses["frame_clear"]) == 1
    assert not env.pulses["clear_start"], "frame clear must not clear the tables"
    quiet_cycle = min(cycle for cycle, quiet in env.quiet_history.items() if quiet and cycle > 10)
    assert env.pulses["frame_clear"][0] >= quiet_cycle
    dut._log.info("frame clear at cycle %d, quiet from %d", env.pulses["frame_clear"][0], quiet_cycle)

    # Ignored in load mode and while a load is pending
    await bench.commit_code()
    clears = len(env.pulses["frame_clear"])
    await bench.enter_load_mode()
    clears += 1
    await bench.write(CONTROL, FRAME_CLEAR)
    await bench.cycles(10)
    assert await bench.status() == ST_LOAD_MODE | ST_IDLE
    dut.quiet.value = 0
    await bench.write(CONTROL, LOAD_REQUEST)
    await bench.write(CONTROL, FRAME_CLEAR)
    assert await bench.status() == ST_LOAD_PENDING
    dut.quiet.value = 1
    await bench.wait_status(ST_LOAD_MODE, ST_LOAD_MODE)
    clears += 1
    assert len(env.pulses["frame_clear"]) == clears
    bench.finish()


@cocotb.test()
async def test_random_access(dut):
    """Random reads and writes across the map, with random channel order and ready gaps."""
    bench = Bench(dut, SEED + 9)
    await bench.start()
    rng = bench.rng
    model = bench.model
    writable = list(RW_FIELDS) + list(GEOMETRY_FIELDS) + READ_ONLY + [WINDOW, SOFT] + LLR_SHADOW
    constants = {ID: ID_VALUE, FEATURES: FEATURES_VALUE, SIZE: SIZE_VALUE, CONTROL: 0, VIOLATION: 0}
    for index in range(400):
        bench.axil.ready_probability = rng.choice([0.1, 0.5, 1.0])
        if rng.random() < 0.5:
            address = rng.choice(writable) if rng.random() < 0.9 else rng.choice(UNMAPPED)
            data = rng.getrandbits(32)
            strobes = rng.getrandbits(4)
            if rng.random() < 0.05:
                address, data = CONTROL, LLR_APPLY | rng.choice([0, COUNTER_CLEAR])
            expected = model.write(address, data, strobes, False)
            await bench.write(address, data, strobes, expected)
        else:
            address = rng.choice(MAPPED) if rng.random() < 0.9 else rng.choice(UNMAPPED)
            if address in (STATUS, ERRORS) or address in COUNTERS:
                continue
            expect_resp = RESP_OKAY if address in MAPPED else RESP_SLVERR
            value = await bench.read(address, expect_resp)
            expected = model.values.get(address, constants.get(address, 0))
            assert value == expected, f"{address:#04x} reads {value:#x}, expected {expected:#x}"
        if index % 100 == 99:
            dut._log.info("%d random accesses done", index + 1)
    await bench.check_params()
    bench.finish()


@cocotb.test()
async def test_read_during_write(dut):
    """Back-to-back reads around a write see the old value, then the new one."""
    bench = Bench(dut, SEED + 10)
    await bench.start()
    rng = bench.rng
    bench.axil.ready_probability = 1.0
    old = RW_FIELDS[DEADLINE][1]
    for trial in range(20):
        new = rng.randint(0, 0xFFFF)
        results = []
        done = []

        async def reader():
            while not done:
                data, resp, timing = await bench.axil.read(DEADLINE)
                assert resp == RESP_OKAY
                results.append((timing["ar"], data))

        bench.axil.max_delay = 1
        task = cocotb.start_soon(reader())
        await bench.cycles(rng.randint(0, 4))
        resp, timing = await bench.axil.write(DEADLINE, new)
        assert resp == RESP_OKAY
        done.append(True)
        await task
        seen_new = False
        for ar_cycle, data in results:
            assert data in (old, new), f"read {data:#x}, neither {old:#x} nor {new:#x}"
            if ar_cycle <= max(timing["aw"], timing["w"]):
                assert data == old, f"read accepted at {ar_cycle} before the write saw {data:#x}"
            if ar_cycle >= timing["b"]:
                assert data == new, "read after the response saw the old value"
            if data == new and old != new:
                seen_new = True
            elif seen_new:
                raise AssertionError("read went back to the old value")
        old = new
    dut._log.info("20 writes read around")
    bench.finish()


@cocotb.test()
async def test_reset_mid_transaction(dut):
    """Reset during a write, a read and a load; accesses in the first cycle after reset."""
    bench = Bench(dut, SEED + 11)
    await bench.start()
    env = bench.env

    # Address accepted, data not yet sent
    await bench.axil._send_aw(FLIP_CAP, 0)
    await bench.cycles(2)
    dut.rst_n.value = 0
    await bench.cycles(3)

    # Write and read offered through reset and the first cycle after it
    dut.s_axil_awaddr.value = DEADLINE
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wdata.value = 1234
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_wvalid.value = 1
    dut.s_axil_araddr.value = ID
    dut.s_axil_arvalid.value = 1
    dut.s_axil_bready.value = 1
    dut.s_axil_rready.value = 1
    await bench.cycles(2)
    dut.rst_n.value = 1
    accepted = {"aw": None, "w": None, "ar": None}
    responses = {"b": None, "r": None}
    for wait in range(10):
        await ReadOnly()
        handshakes = {
            "aw": int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value),
            "w": int(dut.s_axil_wvalid.value) and int(dut.s_axil_wready.value),
            "ar": int(dut.s_axil_arvalid.value) and int(dut.s_axil_arready.value),
        }
        if int(dut.s_axil_bvalid.value) and responses["b"] is None:
            responses["b"] = int(dut.s_axil_bresp.value)
        if int(dut.s_axil_rvalid.value) and responses["r"] is None:
            responses["r"] = (int(dut.s_axil_rdata.value), int(dut.s_axil_rresp.value))
        await RisingEdge(dut.clk)
        for name, fired in handshakes.items():
            if fired and accepted[name] is None:
                accepted[name] = wait
                getattr(dut, f"s_axil_{name}valid").value = 0
    dut._log.info("after reset: handshakes at %s, responses %s", accepted, responses)
    assert all(value is not None for value in accepted.values()), "transfer not accepted after reset"
    assert responses["b"] == RESP_OKAY
    assert responses["r"] == (ID_VALUE, RESP_OKAY)
    dut.s_axil_bready.value = 0
    dut.s_axil_rready.value = 0
    assert await bench.read(FLIP_CAP) == RW_FIELDS[FLIP_CAP][1], "write lost in reset took effect"
    assert await bench.read(DEADLINE) == 1234

    # Response pending at reset is dropped
    dut.s_axil_awaddr.value = BP_SCALE
    dut.s_axil_wdata.value = 3
    dut.s_axil_wstrb.value = 0xF
    aw_task = cocotb.start_soon(bench.axil._handshake(dut.s_axil_awvalid, dut.s_axil_awready))
    await bench.axil._handshake(dut.s_axil_wvalid, dut.s_axil_wready)
    await aw_task
    await bench.cycles(4)
    assert await bench.signal("s_axil_bvalid") == 1
    assert await bench.read(BP_SCALE) == 3
    dut.rst_n.value = 0
    await bench.cycles(2)
    dut.rst_n.value = 1
    await bench.cycles(5)
    assert await bench.signal("s_axil_bvalid") == 0, "response survived reset"
    assert await bench.read(BP_SCALE) == RW_FIELDS[BP_SCALE][1]

    # Reset in load mode returns to idle with no code
    await bench.commit_code()
    await bench.enter_load_mode()
    dut.rst_n.value = 0
    await bench.cycles(2)
    dut.rst_n.value = 1
    await bench.cycles(1)
    assert await bench.status() == ST_IDLE
    assert await bench.signal("ingest_hold") == 0
    assert await bench.signal("load_mode") == 0
    assert await bench.read(NUM_QUBITS) == 0
    assert not env.errors
    bench.finish()


@cocotb.test()
async def test_reload_during_commit(dut):
    """A load request while the loader evaluates a commit starts a new load after the verdict."""
    bench = Bench(dut, SEED + 12)
    await bench.start()
    env = bench.env
    env.commit_delay = 30
    env.clear_cycles = 300
    await bench.enter_load_mode()
    for address, value in ((NUM_QUBITS, 10), (X_GENERATORS, 10), (Z_GENERATORS, 10)):
        await bench.write(address, value)
    await bench.write(CONTROL, LOAD_COMMIT)
    await bench.write(CONTROL, LOAD_REQUEST)
    assert env.pulses["commit_request"] and not env.commit_cycle < env.cycle, "verdict came too early"
    clears = len(env.pulses["clear_start"])
    assert await bench.status() & ST_LOAD_MODE, "load mode ended before the verdict"
    await bench.wait_status(ST_CLEAR_BUSY, ST_CLEAR_BUSY)
    status = await bench.wait_status(ST_LOAD_MODE | ST_CLEAR_BUSY | ST_LOAD_PENDING, ST_LOAD_MODE)
    assert len(env.pulses["clear_start"]) == clears + 1, "the load request was lost"
    assert env.pulses["clear_start"][-1] > env.commit_cycle, "clear started before the verdict"
    assert not status & ST_CODE_VALID
    bench.finish()


@cocotb.test()
async def test_commit_again_after_refusal(dut):
    """Refused commits followed by a new commit without a load request."""
    bench = Bench(dut, SEED + 17)
    await bench.start()
    env = bench.env
    env.commit_delay = 30
    await bench.enter_load_mode()
    for address, value in ((NUM_QUBITS, 10), (X_GENERATORS, 10), (Z_GENERATORS, 10)):
        await bench.write(address, value)

    async def commit(violation, unwritten, held):
        # The last verdict stays in STATUS until the loader answers
        env.commit_violation = violation
        env.commit_unwritten = unwritten
        requests = len(env.pulses["commit_request"])
        await bench.write(CONTROL, LOAD_COMMIT)
        assert len(env.pulses["commit_request"]) == requests + 1, "commit not passed to the loader"
        status = await bench.status()
        assert env.cycle < env.commit_cycle, "verdict came before the STATUS read"
        assert status == held, f"STATUS {status:#x} while the commit is evaluated, expected {held:#x}"
        assert await bench.read(ERRORS) == 0, "ERRORS set before the verdict"

    # Refuse for a violation alone, then as unwritten
    held = ST_LOAD_MODE | ST_IDLE
    for violation, unwritten in [(1, 0), (0, 1)]:
        await commit(violation, unwritten, held)
        unwritten_bit = ST_UNWRITTEN if unwritten else 0
        status = await bench.wait_status(ST_COMMIT_REFUSED | ST_UNWRITTEN, ST_COMMIT_REFUSED | unwritten_bit)
        expected = ST_LOAD_MODE | ST_IDLE | ST_COMMIT_REFUSED | unwritten_bit
        assert status == expected, f"STATUS {status:#x} after refusal, expected {expected:#x}"
        assert await bench.read(ERRORS) == ERR_COMMIT_REFUSED
        await bench.write(ERRORS, ERR_COMMIT_REFUSED)
        held = expected
        dut._log.info("commit refused with violation %d unwritten %d", violation, unwritten)

    # Accept the next commit, which clears the verdict bits
    await commit(0, 0, held)
    status = await bench.wait_status(ST_CODE_VALID, ST_CODE_VALID)
    assert status == ST_CODE_VALID | ST_IDLE, f"STATUS {status:#x} after the accepted commit"
    assert await bench.read(ERRORS) == 0
    assert await bench.signal("load_mode") == 0
    dut._log.info("commit accepted after two refusals")
    bench.finish()


async def pulse_after(bench, name, edges):
    """Drive an input high for one cycle, starting after the given number of clock edges."""
    signal = getattr(bench.dut, name)
    for _ in range(edges):
        await RisingEdge(bench.dut.clk)
    signal.value = 1
    await RisingEdge(bench.dut.clk)
    signal.value = 0


async def aligned_write(bench, address, data, event=None, edges=0):
    """Start a repeatable write, optionally with an event pulse; return its base and timing."""
    await ReadOnly()
    base = bench.env.cycle
    pulse = cocotb.start_soon(pulse_after(bench, event, edges)) if event else None
    await RisingEdge(bench.dut.clk)
    resp, timing = await bench.axil.write(address, data, 0xF, order="aligned")
    assert resp == RESP_OKAY
    if pulse is not None:
        await pulse
    return base, {name: cycle - base for name, cycle in timing.items()}


async def single_pulse(bench, name):
    getattr(bench.dut, name).value = 1
    await RisingEdge(bench.dut.clk)
    getattr(bench.dut, name).value = 0
    await bench.cycles(2)


@cocotb.test()
async def test_same_cycle_rules(dut):
    """Events in the cycle that a write takes effect: W1C and COUNTER_CLEAR."""
    bench = Bench(dut, SEED + 13)
    await bench.start()
    bench.axil.ready_probability = 1.0
    flip_cap_lsb = DEFS["BOL_PRM_FLIP_CAP_LSB"]

    # Find the cycle a write takes effect from the params output
    first_new = []

    async def watch_params(value, limit=200):
        for _ in range(limit):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if (int(dut.params.value) >> flip_cap_lsb) & 0x7FF == value:
                first_new.append(bench.env.cycle)
                return
        raise AssertionError(f"flip cap {value} not on params within {limit} cycles of the write")

    watcher = cocotb.start_soon(watch_params(77))
    base, reference = await aligned_write(bench, FLIP_CAP, 77)
    await watcher
    effect = first_new[0] - 1 - base
    dut._log.info("write timing %s, takes effect %d cycles after its base", reference, effect)
    assert max(reference["aw"], reference["w"]) <= effect < reference["b"], "params changed outside the write"

    # ERRORS: an event in the clearing cycle sets the bit again
    for offset, expected in [(-1, 0), (0, ERR_OVERRUN), (1, ERR_OVERRUN)]:
        await single_pulse(bench, "ev_overrun")
        assert await bench.read(ERRORS) == ERR_OVERRUN
        _, timing = await aligned_write(bench, ERRORS, ERR_OVERRUN, "ev_overrun", effect + offset)
        assert timing == reference, f"write timing {timing} differs from {reference}"
        await bench.cycles(3)
        value = await bench.read(ERRORS)
        assert value == expected, f"event at offset {offset} from the clear left ERRORS {value:#x}"
        await bench.write(ERRORS, ERR_ALL)
    dut._log.info("event in the clearing cycle sets the bit again")

    # COUNTER_CLEAR: an event in the clearing cycle is lost
    for offset, expected in [(-1, 0), (0, 0), (1, 1)]:
        await single_pulse(bench, "ev_round")
        assert await bench.read(ROUNDS) >= 1
        _, timing = await aligned_write(bench, CONTROL, COUNTER_CLEAR, "ev_round", effect + offset)
        assert timing == reference, f"write timing {timing} differs from {reference}"
        await bench.cycles(3)
        value = await bench.read(ROUNDS)
        assert value == expected, f"event at offset {offset} from COUNTER_CLEAR left ROUNDS {value}"
    dut._log.info("event in the COUNTER_CLEAR cycle is lost")
    bench.finish()


@cocotb.test()
async def test_bp_beats(dut):
    """BP_BEATS fields, strobes, access rules, lane outputs and the 256-beat commit limit."""
    bench = Bench(dut, SEED + 14)
    await bench.start()
    env = bench.env

    # Outside load mode
    await bench.write(BP_BEATS, 0x00100010, expect_resp=RESP_SLVERR)
    assert await bench.read(BP_BEATS) == 0

    # Fields and byte strobes in load mode
    await bench.enter_load_mode()
    for data, strobes, expected in [
        (0xFFFFFFFF, 0xF, 0x01FF01FF),
        (0, 0x3, 0x01FF0000),
        (0x00AB0000, 0x4, 0x01AB0000),
        (0x01000000, 0x8, 0x01AB0000),
        (0x00000100, 0x2, 0x01AB0100),
        (0x00000042, 0x1, 0x01AB0142),
    ]:
        await bench.write(BP_BEATS, data, strobes)
        value = await bench.read(BP_BEATS)
        assert value == expected, f"BP_BEATS {data:#x} with strobes {strobes:#x} reads {value:#x}"
        assert await bench.signal("x_bp_beats") == expected & 0x1FF
        assert await bench.signal("z_bp_beats") == expected >> 16 & 0x1FF
    dut._log.info("BP_BEATS fields and strobes checked")

    # Commit limit: more than 256 beats in a lane is a bad geometry in a BP build
    for address, value in ((NUM_QUBITS, 16), (X_GENERATORS, 8), (Z_GENERATORS, 8)):
        await bench.write(address, value)
    for beats in (0x01010000, 0x00000101, 0x01FF0100):
        await bench.write(BP_BEATS, beats)
        requests = len(env.pulses["commit_request"])
        await bench.write(CONTROL, LOAD_COMMIT)
        if HAS_BP:
            status = await bench.wait_status(ST_COMMIT_REFUSED, ST_COMMIT_REFUSED)
            assert status & ST_BAD_GEOMETRY, f"BP_BEATS {beats:#x}: STATUS {status:#x}"
            assert len(env.pulses["commit_request"]) == requests, "loader asked despite the beat count"
            await bench.write(ERRORS, ERR_COMMIT_REFUSED)
            await bench.write(CONTROL, LOAD_REQUEST)
            await bench.wait_status(ST_LOAD_MODE | ST_CLEAR_BUSY | ST_LOAD_PENDING, ST_LOAD_MODE)
            assert await bench.read(BP_BEATS) == beats, "BP_BEATS changed by the load request"
        else:
            status = await bench.wait_status(ST_CODE_VALID | ST_LOAD_MODE, ST_CODE_VALID)
            assert not status & ST_BAD_GEOMETRY
            await bench.enter_load_mode()
    dut._log.info("beat counts above 256 %s", "refused" if HAS_BP else "ignored without BP")

    # 256 beats in both lanes is accepted
    await bench.write(BP_BEATS, 0x01000100)
    await bench.write(CONTROL, LOAD_COMMIT)
    status = await bench.wait_status(ST_CODE_VALID | ST_LOAD_MODE, ST_CODE_VALID)
    assert not status & ST_BAD_GEOMETRY
    assert await bench.signal("x_bp_beats") == 256 and await bench.signal("z_bp_beats") == 256

    # Refused after the first table word and while a commit is evaluated
    await bench.enter_load_mode()
    env.commit_delay = 40
    await bench.write(CONTROL, LOAD_COMMIT)
    await bench.write(BP_BEATS, 0x00050005, expect_resp=RESP_SLVERR)
    await bench.wait_status(ST_CODE_VALID, ST_CODE_VALID)
    assert await bench.read(BP_BEATS) == 0x01000100
    await bench.enter_load_mode()
    dut.tables_touched.value = 1
    await bench.write(BP_BEATS, 0x00070007, expect_resp=RESP_SLVERR)
    assert await bench.read(BP_BEATS) == 0x01000100
    assert await bench.signal("x_bp_beats") == 256
    dut._log.info("BP_BEATS refused after the first table word and during a commit")

    # Reset returns it to zero
    dut.rst_n.value = 0
    await bench.cycles(2)
    dut.rst_n.value = 1
    await bench.cycles(1)
    assert await bench.read(BP_BEATS) == 0
    bench.finish()


@cocotb.test()
async def test_num_logicals(dut):
    """NUM_LOGICALS follows the geometry write rules and is checked at commit against MAX_LOGICALS."""
    bench = Bench(dut, SEED + 15)
    await bench.start()
    env = bench.env

    # Outside load mode
    await bench.write(NUM_LOGICALS, 5, expect_resp=RESP_SLVERR)
    assert await bench.read(NUM_LOGICALS) == 0
    assert await bench.signal("num_logicals") == 0

    # Byte strobes in load mode
    await bench.enter_load_mode()
    for data, strobes, expected in [(0xFFFFFFFF, 0xF, 0x1FF), (0x0000, 0x2, 0xFF), (0x0140, 0x1, 0x40),
                                    (0x0100, 0x2, 0x140), (0x12345678, 0xC, 0x140)]:
        await bench.write(NUM_LOGICALS, data, strobes)
        value = await bench.read(NUM_LOGICALS)
        assert value == expected, f"NUM_LOGICALS {data:#x} with strobes {strobes:#x} reads {value:#x}"
        assert await bench.signal("num_logicals") == expected
    dut._log.info("NUM_LOGICALS field and strobes checked")

    # Commit limit: above MAX_LOGICALS is a bad geometry in a readout build
    for address, value in ((NUM_QUBITS, 16), (X_GENERATORS, 8), (Z_GENERATORS, 8)):
        await bench.write(address, value)
    for logicals in (MAX_LOGICALS + 1, 0x1FF):
        await bench.write(NUM_LOGICALS, logicals)
        requests = len(env.pulses["commit_request"])
        await bench.write(CONTROL, LOAD_COMMIT)
        if HAS_READOUT:
            status = await bench.wait_status(ST_COMMIT_REFUSED, ST_COMMIT_REFUSED)
            assert status & ST_BAD_GEOMETRY, f"NUM_LOGICALS {logicals}: STATUS {status:#x}"
            assert len(env.pulses["commit_request"]) == requests, "loader asked despite the operator count"
            assert await bench.read(ERRORS) == ERR_COMMIT_REFUSED
            await bench.write(ERRORS, ERR_COMMIT_REFUSED)
            await bench.write(CONTROL, LOAD_REQUEST)
            await bench.wait_status(ST_LOAD_MODE | ST_CLEAR_BUSY | ST_LOAD_PENDING, ST_LOAD_MODE)
            assert await bench.read(NUM_LOGICALS) == logicals, "NUM_LOGICALS changed by the load request"
        else:
            status = await bench.wait_status(ST_CODE_VALID | ST_LOAD_MODE, ST_CODE_VALID)
            assert not status & ST_BAD_GEOMETRY
            await bench.enter_load_mode()
    dut._log.info("operator counts above %d %s", MAX_LOGICALS, "refused" if HAS_READOUT else "ignored without readout")

    # Zero and the limit itself are accepted
    for logicals in (0, MAX_LOGICALS):
        await bench.write(NUM_LOGICALS, logicals)
        await bench.write(CONTROL, LOAD_COMMIT)
        status = await bench.wait_status(ST_CODE_VALID | ST_LOAD_MODE, ST_CODE_VALID)
        assert not status & ST_BAD_GEOMETRY, f"NUM_LOGICALS {logicals} refused"
        assert await bench.signal("num_logicals") == logicals
        await bench.enter_load_mode()

    # Refused after the first table word, as for the other geometry registers
    await bench.write(NUM_LOGICALS, 7)
    dut.tables_touched.value = 1
    await bench.write(NUM_LOGICALS, 9, expect_resp=RESP_SLVERR)
    await bench.write(NUM_LOGICALS, 0x1FF, 0x3, expect_resp=RESP_SLVERR)
    assert await bench.read(NUM_LOGICALS) == 7
    assert await bench.signal("num_logicals") == 7
    dut._log.info("NUM_LOGICALS refused after the first table word")

    # Refused while a commit is evaluated, and writable again after a new clear
    dut.tables_touched.value = 0
    env.commit_delay = 40
    await bench.write(CONTROL, LOAD_COMMIT)
    await bench.write(NUM_LOGICALS, 3, expect_resp=RESP_SLVERR)
    await bench.wait_status(ST_CODE_VALID, ST_CODE_VALID)
    assert await bench.read(NUM_LOGICALS) == 7
    await bench.write(NUM_LOGICALS, 3, expect_resp=RESP_SLVERR)
    await bench.enter_load_mode()
    await bench.write(NUM_LOGICALS, 3)
    assert await bench.read(NUM_LOGICALS) == 3

    # Reset returns it to zero
    dut.rst_n.value = 0
    await bench.cycles(2)
    dut.rst_n.value = 1
    await bench.cycles(1)
    assert await bench.read(NUM_LOGICALS) == 0
    assert await bench.signal("num_logicals") == 0
    bench.finish()


@cocotb.test()
async def test_readout_limit_timing(dut):
    """A READOUT_LIMIT write reaches the parameter bundle in the cycle it takes effect, like FLIP_CAP."""
    bench = Bench(dut, SEED + 16)
    await bench.start()
    bench.axil.ready_probability = 1.0
    fields = {FLIP_CAP: (DEFS["BOL_PRM_FLIP_CAP_LSB"], 0x7FF), READOUT_LIMIT: (DEFS["BOL_PRM_READOUT_LIMIT_LSB"], 0xFFFF)}
    history = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            history.append((bench.env.cycle, int(dut.params.value)))

    watcher = cocotb.start_soon(watch())
    effects = {}
    for address, value in ((FLIP_CAP, 77), (READOUT_LIMIT, 4321), (READOUT_LIMIT, 9)):
        lsb, mask = fields[address]
        old = bench.model.values[address]
        start = len(history)
        base, timing = await aligned_write(bench, address, value)
        await bench.cycles(2)
        seen = [(cycle, params >> lsb & mask) for cycle, params in history[start:]]
        changes = [cycle for (cycle, field), (_, before) in zip(seen[1:], seen) if field != before]
        assert len(changes) == 1, f"register {address:#04x} field changed at cycles {changes}"
        assert seen[0][1] == old and seen[-1][1] == value
        effects.setdefault(address, set()).add(changes[0] - 1 - base)
        bench.model.values[address] = value
        others = {params & ~(mask << lsb) for _, params in history[start:]}
        assert len(others) == 1, f"a write to {address:#04x} changed other parameter fields"
    watcher.kill()
    dut._log.info("parameter bundle changes %s cycles after the write starts",
                  {f"{address:#04x}": sorted(offsets) for address, offsets in effects.items()})
    assert effects[READOUT_LIMIT] == effects[FLIP_CAP] and len(effects[FLIP_CAP]) == 1
    await bench.check_params()
    bench.finish()


async def window_state(bench):
    """Read WINDOW and sample window_pending; return (register value, output)."""
    value = await bench.read(WINDOW)
    pending = await bench.signal("window_pending")
    return value, pending


async def check_window(bench, pending, effective, note):
    value, output = await window_state(bench)
    expected = effective << WINDOW_EFFECTIVE_LSB | pending
    assert value == expected, f"{note}: WINDOW reads {value:#010x}, expected {expected:#010x}"
    assert output == int(pending == WINDOW_TWO_LAYERS), f"{note}: window_pending {output} with pending W {pending}"


@cocotb.test()
async def test_window_register(dut):
    """WINDOW: reset value, accepted and refused values, strobes, read back and the effective field."""
    bench = Bench(dut, SEED + 18)
    await bench.start()
    await check_window(bench, WINDOW_SINGLE, WINDOW_SINGLE, "after reset")

    # Accepted values, with the bits above the field ignored
    two = WINDOW_TWO_LAYERS if HAS_WINDOW else WINDOW_SINGLE
    two_resp = RESP_OKAY if HAS_WINDOW else RESP_SLVERR
    for data, resp, pending in [
        (WINDOW_TWO_LAYERS, two_resp, two),
        (WINDOW_SINGLE, RESP_OKAY, WINDOW_SINGLE),
        (0x00010002, two_resp, two),
        (0xABCD0001, RESP_OKAY, WINDOW_SINGLE),
        (0xFFFFFFFE, two_resp, two),
    ]:
        await bench.write(WINDOW, data, expect_resp=resp)
        await check_window(bench, pending, WINDOW_SINGLE, f"write {data:#x}")
    dut._log.info("WINDOW accepts 1%s", " and 2" if HAS_WINDOW else " and refuses 2")

    # Refused values change nothing, from either pending value
    for start in (WINDOW_SINGLE, WINDOW_TWO_LAYERS):
        if start == WINDOW_TWO_LAYERS and not HAS_WINDOW:
            continue
        await bench.write(WINDOW, start)
        for data in (0, 3, 0xFFFFFFFC, 0x00020003):
            await bench.write(WINDOW, data, expect_resp=RESP_SLVERR)
            await check_window(bench, start, WINDOW_SINGLE, f"refused {data:#x} over {start}")
    dut._log.info("WINDOW refuses 0 and 3 and keeps its value")

    # Strobes: only byte 0 holds the value
    await bench.write(WINDOW, WINDOW_SINGLE)
    for data, strobes, resp, pending in [
        (3, 0x0, RESP_OKAY, WINDOW_SINGLE),
        (0, 0xE, RESP_OKAY, WINDOW_SINGLE),
        (WINDOW_TWO_LAYERS, 0xE, RESP_OKAY, WINDOW_SINGLE),
        (WINDOW_TWO_LAYERS, 0x1, two_resp, two),
        (0, 0x1, RESP_SLVERR, two),
        (WINDOW_SINGLE, 0x3, RESP_OKAY, WINDOW_SINGLE),
    ]:
        await bench.write(WINDOW, data, strobes, expect_resp=resp)
        await check_window(bench, pending, WINDOW_SINGLE, f"write {data:#x} with strobes {strobes:#x}")
    dut._log.info("WINDOW strobes checked")

    # The effective field shows window_active, whatever is pending
    await bench.write(WINDOW, WINDOW_TWO_LAYERS, expect_resp=two_resp)
    for active in (1, 0, 1):
        dut.window_active.value = active
        effective = WINDOW_TWO_LAYERS if active else WINDOW_SINGLE
        await check_window(bench, two, effective, f"window_active {active}")
    await bench.write(WINDOW, WINDOW_SINGLE)
    await check_window(bench, WINDOW_SINGLE, WINDOW_TWO_LAYERS, "pending 1 under effective 2")
    dut.window_active.value = 0

    # Refused writes leave the other registers alone
    await bench.write(WINDOW, 3, expect_resp=RESP_SLVERR)
    await bench.check_params()
    assert await bench.read(FLIP_CAP) == RW_FIELDS[FLIP_CAP][1]
    bench.finish()


@cocotb.test()
async def test_window_across_clears(dut):
    """The pending W survives frame clears and loads, which the register does not apply itself; reset sets it to 1."""
    bench = Bench(dut, SEED + 19)
    await bench.start()
    env = bench.env
    two = WINDOW_TWO_LAYERS if HAS_WINDOW else WINDOW_SINGLE
    await bench.write(WINDOW, WINDOW_TWO_LAYERS, expect_resp=RESP_OKAY if HAS_WINDOW else RESP_SLVERR)

    # Frame clear
    await bench.write(CONTROL, FRAME_CLEAR)
    await bench.wait_status(ST_FRAME_CLEAR_BUSY, 0)
    assert len(env.pulses["frame_clear"]) == 1
    await check_window(bench, two, WINDOW_SINGLE, "after a frame clear")

    # Load clear and commit, and a write during load mode
    await bench.commit_code()
    assert len(env.pulses["frame_clear"]) == 2
    await check_window(bench, two, WINDOW_SINGLE, "after a load")
    await bench.enter_load_mode()
    await bench.write(WINDOW, WINDOW_SINGLE)
    await check_window(bench, WINDOW_SINGLE, WINDOW_SINGLE, "written in load mode")
    await bench.write(WINDOW, WINDOW_TWO_LAYERS, expect_resp=RESP_OKAY if HAS_WINDOW else RESP_SLVERR)
    dut._log.info("pending W kept across %d frame clears", len(env.pulses["frame_clear"]))

    # Reset
    dut.rst_n.value = 0
    await bench.cycles(2)
    dut.rst_n.value = 1
    await bench.cycles(1)
    await check_window(bench, WINDOW_SINGLE, WINDOW_SINGLE, "after reset")
    bench.finish()


@cocotb.test()
async def test_window_timing(dut):
    """window_pending changes in the cycle that a write takes effect, like the parameter bundle, and never for a refused write."""
    bench = Bench(dut, SEED + 20)
    await bench.start()
    bench.axil.ready_probability = 1.0
    flip_cap_lsb = DEFS["BOL_PRM_FLIP_CAP_LSB"]
    history = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            history.append((bench.env.cycle, int(dut.window_pending.value), int(dut.params.value) >> flip_cap_lsb & 0x7FF))

    def changes(start, field):
        seen = [(entry[0], entry[field]) for entry in history[start:]]
        return [cycle for (cycle, value), (_, before) in zip(seen[1:], seen) if value != before]

    watcher = cocotb.start_soon(watch())
    start = len(history)
    base, _ = await aligned_write(bench, FLIP_CAP, 77)
    await bench.cycles(2)
    flip_cap_changes = changes(start, 2)
    assert len(flip_cap_changes) == 1
    reference = flip_cap_changes[0] - 1 - base

    # A refused write leaves the output alone
    start = len(history)
    for data in (0, 3) if HAS_WINDOW else (0, 3, WINDOW_TWO_LAYERS):
        await bench.write(WINDOW, data, expect_resp=RESP_SLVERR)
    await bench.cycles(2)
    assert not changes(start, 1), "window_pending changed for a refused write"

    if HAS_WINDOW:
        offsets = set()
        for data in (WINDOW_TWO_LAYERS, WINDOW_SINGLE, WINDOW_TWO_LAYERS):
            start = len(history)
            base, _ = await aligned_write(bench, WINDOW, data)
            await bench.cycles(2)
            seen = changes(start, 1)
            assert len(seen) == 1, f"window_pending changed at cycles {seen} for a write of {data}"
            offsets.add(seen[0] - 1 - base)
        dut._log.info("window_pending changes %s cycles after the write starts, the bundle %d", sorted(offsets), reference)
        assert offsets == {reference}, f"window_pending offsets {offsets}, parameter bundle {reference}"
    watcher.kill()
    bench.finish()


@cocotb.test()
async def test_soft_register(dut):
    """SOFT: reset, write and read back, strobes, and SLVERR for SOFT = 1 without soft reliabilities."""
    bench = Bench(dut, SEED + 21)
    await bench.start()
    model = bench.model
    assert await bench.read(SOFT) == 0, "SOFT after reset"
    assert await bench.read(FEATURES) >> 3 & 1 == HAS_SOFT, "FEATURES bit 3"
    one_resp = RESP_OKAY if HAS_SOFT else RESP_SLVERR
    for data, strobes in [
        (1, 0xF),
        (0, 0xF),
        (0xFFFFFFFF, 0xF),
        (0xFFFFFFFE, 0x1),
        (1, 0xE),
        (0x00000101, 0x1),
        (0xFFFFFF00, 0xF),
        (1, 0x0),
    ]:
        expected = model.write(SOFT, data, strobes, False)
        assert expected == (one_resp if data & 1 and strobes & 1 else RESP_OKAY)
        await bench.write(SOFT, data, strobes, expect_resp=expected)
        value = await bench.read(SOFT)
        assert value == model.values[SOFT], f"SOFT {data:#x} with strobes {strobes:#x} reads {value:#x}"
        await bench.check_params()
    dut._log.info("SOFT %s", "written and read back" if HAS_SOFT else "refused with SLVERR and kept at 0")

    # A refused write leaves every other register alone
    await bench.write(FLIP_CAP, 99)
    model.write(FLIP_CAP, 99, 0xF, False)
    await bench.write(SOFT, 0, expect_resp=RESP_OKAY)
    model.write(SOFT, 0, 0xF, False)
    await bench.write(SOFT, 1, expect_resp=one_resp)
    model.write(SOFT, 1, 0xF, False)
    assert await bench.read(FLIP_CAP) == 99
    assert await bench.read(SOFT) == HAS_SOFT
    assert bundle_soft(await bench.params_now()) == HAS_SOFT
    await bench.check_params()

    # Reset clears SOFT
    dut.rst_n.value = 0
    await bench.cycles(2)
    dut.rst_n.value = 1
    await bench.cycles(1)
    model.reset()
    assert await bench.read(SOFT) == 0
    await bench.check_params()
    bench.finish()


@cocotb.test()
async def test_llr_shadow_and_apply(dut):
    """LLR shadow writes with byte strobes, the read-only active table, and LLR_APPLY alone and with other commands."""
    bench = Bench(dut, SEED + 22)
    await bench.start()
    model = bench.model
    env = bench.env
    for address in LLR_SHADOW + LLR_TABLE:
        assert await bench.read(address) == LLR_RESET_WORD, f"{address:#04x} after reset"
    assert bundle_table(await bench.params_now()) == [127] * LLR_CLASSES

    async def shadow_write(address, data, strobes):
        await bench.write(address, data, strobes, expect_resp=model.write(address, data, strobes, False))
        value = await bench.read(address)
        assert value == model.values[address], f"{address:#04x} reads {value:#x}, expected {model.values[address]:#x}"

    # Shadow writes with every strobe pattern; bit 7 of each byte reads 0
    for address in LLR_SHADOW:
        for strobes in range(16):
            await shadow_write(address, bench.rng.getrandbits(32), strobes)
    await shadow_write(LLR_SHADOW[2], 0xFFFFFFFF, 0xF)
    await shadow_write(LLR_SHADOW[0], 0x80808080, 0x5)
    for address in LLR_TABLE:
        assert await bench.read(address) == LLR_RESET_WORD, "active table changed by shadow writes"
    await bench.check_params()
    dut._log.info("shadow written, active table still at reset")

    # Active table writes are ignored with OKAY
    for address in LLR_TABLE:
        await bench.write(address, 0x01020304, expect_resp=model.write(address, 0x01020304, 0xF, False))
        assert await bench.read(address) == LLR_RESET_WORD

    # Apply alone, and not without strobe 0
    await bench.write(CONTROL, LLR_APPLY, 0xE, expect_resp=model.write(CONTROL, LLR_APPLY, 0xE, False))
    assert model.llr_table() == [127] * LLR_CLASSES
    assert [await bench.read(address) for address in LLR_TABLE] == [LLR_RESET_WORD] * 4
    await bench.write(CONTROL, LLR_APPLY, expect_resp=model.write(CONTROL, LLR_APPLY, 0xF, False))
    for address in LLR_TABLE:
        value = await bench.read(address)
        assert value == model.values[address], f"{address:#04x} reads {value:#x}, expected {model.values[address]:#x}"
    assert model.llr_table() == model.llr_table(LLR_SHADOW)
    await bench.check_params()
    dut._log.info("LLR_APPLY copied the shadow table: %s", model.llr_table())

    # Apply beside COUNTER_CLEAR and FRAME_CLEAR, each command also done
    for command in (COUNTER_CLEAR, FRAME_CLEAR, COUNTER_CLEAR | FRAME_CLEAR):
        for address in LLR_SHADOW:
            await shadow_write(address, bench.rng.getrandbits(32), 0xF)
        await single_pulse(bench, "ev_round")
        assert await bench.read(ROUNDS) >= 1
        clears = len(env.pulses["frame_clear"])
        await bench.write(CONTROL, command | LLR_APPLY,
                          expect_resp=model.write(CONTROL, command | LLR_APPLY, 0xF, False))
        await bench.wait_status(ST_FRAME_CLEAR_BUSY, 0)
        for address in LLR_TABLE:
            assert await bench.read(address) == model.values[address], f"apply beside {command:#x}"
        if command & COUNTER_CLEAR:
            assert await bench.read(ROUNDS) == 0, f"COUNTER_CLEAR beside LLR_APPLY not done"
        if command & FRAME_CLEAR:
            assert len(env.pulses["frame_clear"]) == clears + 1, "FRAME_CLEAR beside LLR_APPLY not done"
        await bench.check_params()
    dut._log.info("LLR_APPLY acts beside COUNTER_CLEAR and FRAME_CLEAR")

    # Reset restores both tables
    dut.rst_n.value = 0
    await bench.cycles(2)
    dut.rst_n.value = 1
    await bench.cycles(1)
    model.reset()
    for address in LLR_SHADOW + LLR_TABLE:
        assert await bench.read(address) == LLR_RESET_WORD, f"{address:#04x} after reset"
    await bench.check_params()
    bench.finish()


@cocotb.test()
async def test_soft_and_table_timing(dut):
    """A frame whose first beat is accepted before the BVALID cycle of a SOFT or apply write gets the old value, in it or later the new one."""
    bench = Bench(dut, SEED + 23)
    await bench.start()
    bench.axil.ready_probability = 1.0
    model = bench.model
    history = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            history.append((bench.env.cycle, int(dut.s_axil_bvalid.value), int(dut.params.value)))

    def latched_around(start):
        """Params as a first beat accepted one cycle before, in and one after the first BVALID cycle latches them."""
        seen = history[start:]
        first = next(index for index, (_, bvalid, _) in enumerate(seen) if bvalid)
        assert first >= 1, "BVALID in the first watched cycle"
        return [seen[first + offset][2] for offset in (-1, 0, 1)], seen

    watcher = cocotb.start_soon(watch())
    for round_index in range(3):
        # Shadow writes never change the bundle
        old_table = model.llr_table()
        start = len(history)
        for address in LLR_SHADOW:
            data = bench.rng.getrandbits(32)
            await bench.write(address, data, expect_resp=model.write(address, data, 0xF, False))
        await bench.cycles(2)
        assert len({params for _, _, params in history[start:]}) == 1, "a shadow write changed the parameter bundle"
        new_table = model.llr_table(LLR_SHADOW)
        assert new_table != old_table

        # The apply's BVALID cycle is the first with the new table
        start = len(history)
        await aligned_write(bench, CONTROL, LLR_APPLY)
        model.write(CONTROL, LLR_APPLY, 0xF, False)
        await bench.cycles(2)
        (before, at, after), seen = latched_around(start)
        assert bundle_table(before) == old_table, "a frame before the apply's BVALID cycle got the new table"
        assert bundle_table(at) == new_table, "a frame in the apply's BVALID cycle did not get the new table"
        assert bundle_table(after) == new_table, "a frame after the apply got the old table"
        tables = [bundle_table(params) for _, _, params in seen]
        assert sum(1 for earlier, later in zip(tables, tables[1:]) if earlier != later) == 1, "table torn"
        dut._log.info("apply %d: old table up to the cycle before BVALID, new from BVALID on", round_index)

        # SOFT follows the same rule, in builds with soft reliabilities
        if HAS_SOFT:
            value = 1 - model.values[SOFT]
            start = len(history)
            await aligned_write(bench, SOFT, value)
            model.write(SOFT, value, 0xF, False)
            await bench.cycles(2)
            (before, at, after), _ = latched_around(start)
            assert [bundle_soft(params) for params in (before, at, after)] == [1 - value, value, value], \
                f"SOFT {value} not in force from the BVALID cycle"
    watcher.kill()
    await bench.check_params()
    bench.finish()
