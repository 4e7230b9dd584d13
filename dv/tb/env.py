# Bollard-SSF top-level testbench

import hashlib
import os
import sys
from dataclasses import dataclass
from pathlib import Path

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from bfm import (
    RESP_OKAY,
    RESP_SLVERR,
    AxiLiteMaster,
    AxiWriteMaster,
    ClockDomain,
    FrameRecord,
    StreamSink,
    StreamSource,
)
from driver import (
    BP_BEATS_ADDRESS,
    ERROR_BITS,
    REGISTERS,
    RESET_VALUES,
    ROUND_PARAMETERS,
    WINDOW_FIELD_MASK,
    STATUS_BITS,
    DriverError,
    HostDriver,
    default_parameters,
    logical_mask_writes,
    logical_operators,
    reset_llr_table,
)
from scoreboard import KIND_STATUS, STOP_ZERO, Scoreboard, SentFrame, StatusFields, beat_kind, beat_lane

# Make the model package importable from dv/
DV_DIR = Path(__file__).resolve().parent.parent
if str(DV_DIR) not in sys.path:
    sys.path.insert(0, str(DV_DIR))

from model import bp, bp_schedule, tables, window  # noqa: E402

CLOCK_PERIOD_PS = 1876
ROUND_MODULUS = 1 << 16
KEPT_STATUS = 1 << STATUS_BITS["CODE_VALID"] | 1 << STATUS_BITS["IDLE"]
SETTLE_CYCLES = 4000
MASTER_VALIDS = ("s_axil_awvalid", "s_axil_wvalid", "s_axil_arvalid", "s_axi_awvalid", "s_axi_wvalid",
                 "s_axis_syn_tvalid")


def test_seed():
    return int(os.environ.get("BOL_SEED", cocotb.RANDOM_SEED))


def lane_tables_of(code):
    return [tables.lane_tables(*code.lane_matrices(lane), code.n) for lane in (0, 1)]


def code_table_writes(code):
    writes = []
    for lane, lane_table in enumerate(lane_tables_of(code)):
        writes.extend(tables.table_writes(lane_table, lane))
    return writes


def bp_tables_of(code, size):
    # Compile both lanes' placement and schedule for the build's size, cached
    # under the build folder
    cache = os.path.join(os.environ.get("BUILD_DIR", "build"), "bp_schedules")
    return [bp_schedule.lane_schedule(code, lane, size["max_qubits"], cache_dir=cache, max_gens=size["max_gens"])
            for lane in (0, 1)]


@dataclass(frozen=True)
class TableLoad:
    # Geometry registers in address order (NUM_QUBITS, X_GENERATORS,
    # Z_GENERATORS, NUM_LOGICALS, BP_BEATS) and a digest of every table word
    geometry: tuple
    digest: str


def table_load(num_qubits, x_generators, z_generators, writes, bp_beats=None, num_logicals=None):
    packed_beats = 0 if bp_beats is None else int(bp_beats[0]) | int(bp_beats[1]) << 16
    digest = hashlib.sha256()
    for address, words in sorted((address, list(words)) for address, words in writes):
        digest.update(int(address).to_bytes(4, "little"))
        for word in words:
            digest.update(int(word).to_bytes(8, "little"))
    geometry = (num_qubits, x_generators, z_generators, num_logicals or 0, packed_beats)
    return TableLoad(geometry, digest.hexdigest())


@dataclass
class LoadPlan:
    load: TableLoad
    writes: list
    bp_tables: list
    logicals: object
    num_logicals: int
    bp_beats: tuple


# The last clean load of this simulation and the table bursts counted after
# it. Tests of one module run in one simulation, so a later test can keep it.
KEPT = {"load": None, "bursts": None}


def forget_load():
    KEPT["load"] = None


def remember_load(load):
    KEPT["load"] = load
    KEPT["bursts"] = AxiWriteMaster.bursts_started


class Testbench:
    def __init__(self, dut, seed=None):
        self.dut = dut
        self.log = dut._log
        self.seed = test_seed() if seed is None else seed
        self.clock = ClockDomain(dut.clk, CLOCK_PERIOD_PS)
        self.clock_driver = Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps")
        self.clock_driver.start()
        self.lite = AxiLiteMaster(dut, self.clock, seed=self.seed * 7 + 1)
        self.tables_port = AxiWriteMaster(dut, self.clock, seed=self.seed * 7 + 2)
        self.source = StreamSource(dut, self.clock, seed=self.seed * 7 + 3)
        self.sink = StreamSink(dut, self.clock, seed=self.seed * 7 + 4)
        self.driver = HostDriver(dut, self.clock, self.lite, self.tables_port, self.log, seed=self.seed * 7 + 5)
        self.model = None
        self.scoreboard = None
        self.features = None
        self.size = None
        self.first_round = 0
        self.kept = None

        # Hold reset from the start, unless the block may still hold the
        # last load with every port idle, so that start() can keep it
        self.resumable = self.may_keep()
        if not self.resumable:
            dut.rst_n.value = 0

    # Bring-up

    async def start(self, reset_cycles=10, keep=None):
        # keep gives the TableLoad that the test loads next. When the block
        # still holds exactly that load, it is brought to its state after
        # reset without a reset, and load_code keeps the tables.
        self.sink.start()
        cocotb.start_soon(self.watch_reset())
        if keep is not None and self.resumable and await self.resume(keep):
            return
        await self.reset(reset_cycles)
        self.features, self.size = await self.driver.read_build()
        self.log.info("build: %s, %s", self.features, self.size)

    async def reset(self, cycles=10):
        self.source.idle()
        self.kept = None
        self.first_round = 0
        await self.driver.reset(cycles)

    async def watch_reset(self):
        # Tests also drive rst_n themselves. Rounds are numbered from 0 after
        # any reset, and no kept load survives it.
        while True:
            await FallingEdge(self.dut.rst_n)
            self.first_round = 0
            self.kept = None

    # Kept loads

    def may_keep(self):
        if KEPT["load"] is None or KEPT["bursts"] != AxiWriteMaster.bursts_started:
            return False
        handles = [self.dut.rst_n] + [getattr(self.dut, name) for name in MASTER_VALIDS]
        try:
            levels = [int(handle.value) for handle in handles]
        except ValueError:
            return False
        return levels[0] == 1 and not any(levels[1:])

    async def resume(self, keep):
        # Take the block from where the last test left it to the state after
        # a reset and a load of the same tables. Reset clears CODE_VALID, so
        # the kept state is reached with the commands that clear the rest:
        # FRAME_CLEAR, COUNTER_CLEAR, the register reset values and a write
        # of every ERRORS bit. Round numbers go on from the last test's.
        driver = self.driver
        self.features, self.size = await driver.read_build()
        load = keep()
        if load != KEPT["load"]:
            self.log.info("kept load differs from the one this test needs, resetting")
            return False

        # Let the last test's rounds finish and their beats drain
        start = self.clock.cycle()
        while True:
            status = await driver.read("STATUS")
            if status == KEPT_STATUS and not int(self.dut.m_axis_cor_tvalid.value):
                break
            if status & KEPT_STATUS != KEPT_STATUS or self.clock.cycle() - start > SETTLE_CYCLES:
                self.log.info("block not idle with a valid code (STATUS 0x%03x), resetting", status)
                return False
            await self.clock.wait(8)
        geometry = tuple([await driver.read(name) for name in ("NUM_QUBITS", "X_GENERATORS", "Z_GENERATORS",
                                                              "NUM_LOGICALS")]
                         + [(await self.lite.read(BP_BEATS_ADDRESS))[0]])
        violation = await driver.read("VIOLATION")
        if geometry != load.geometry or violation:
            self.log.info("geometry %s or VIOLATION 0x%08x differ from the kept load, resetting", geometry, violation)
            return False

        # Clear the frame and every register that reset would set. The
        # window value is written first, so that the clear also makes W = 1
        # the effective value.
        await driver.write("WINDOW", RESET_VALUES["WINDOW"] & WINDOW_FIELD_MASK)
        await driver.command("FRAME_CLEAR")
        await driver.wait_status("FRAME_CLEAR_BUSY", 0, 2000)
        for name, (register, _) in ROUND_PARAMETERS.items():
            await driver.write(register, RESET_VALUES[register])
        await driver.write("IRQ_ENABLE", RESET_VALUES["IRQ_ENABLE"])
        if self.features.get("soft"):
            await driver.set_soft(0)
            await driver.set_llr_table(reset_llr_table())
        driver.parameters = default_parameters()
        window_value = await driver.read("WINDOW")
        if window_value != RESET_VALUES["WINDOW"]:
            raise AssertionError(f"kept code: WINDOW reads 0x{window_value:08x} after the clear,"
                                 f" expected 0x{RESET_VALUES['WINDOW']:08x}")

        # A zero syndrome must be answered ZERO on both lanes once the frame
        # is clear, and its status beats give the next round number
        self.sink.beats.clear()
        x_beats = -(-load.geometry[2] // 64)
        z_beats = -(-load.geometry[1] // 64)
        await self.source.send_frame([0] * (x_beats + z_beats))
        deadline = self.clock.cycle() + 200
        while len(self.sink.beats) < 2 and self.clock.cycle() < deadline:
            await self.clock.edge
        beats = list(self.sink.beats)
        statuses = [StatusFields.from_beat(beat.data) for beat in beats if beat_kind(beat.user) == KIND_STATUS]
        if (len(beats) != 2 or len(statuses) != 2 or [beat_lane(beat.user) for beat in beats] != [0, 1]
                or any(status.stop != STOP_ZERO for status in statuses)
                or statuses[0].round_number != statuses[1].round_number):
            raise AssertionError(
                "zero syndrome after FRAME_CLEAR on the kept code not answered with X and Z status beats "
                f"stop ZERO: {[(hex(beat.data), beat.user) for beat in beats]}"
            )
        self.first_round = (statuses[0].round_number + 1) % ROUND_MODULUS

        # Counters and error flags last, so the zero round leaves no trace
        await driver.command("COUNTER_CLEAR")
        await driver.write("ERRORS", (1 << len(ERROR_BITS)) - 1)
        errors = await driver.read("ERRORS")
        status = await driver.read("STATUS")
        if errors or status != KEPT_STATUS:
            raise AssertionError(f"kept code: ERRORS 0x{errors:03x}, STATUS 0x{status:03x} after the clears")
        self.sink.beats.clear()
        self.sink.ready_low_cycles.clear()
        self.kept = load
        self.log.info("build: %s, %s", self.features, self.size)
        self.log.info("kept the last test's load (n=%d mX=%d mZ=%d) in %d cycles, next round %d",
                      *load.geometry[:3], self.clock.cycle() - start, self.first_round)
        return True

    def new_model(self):
        # Every test runs on the window model, at W = 1 unless it writes WINDOW
        model = window.WindowBlockModel(self.size["max_qubits"], self.size["max_gens"], self.features["guard"],
                                        readout=self.features["readout"], max_logicals=self.features["max_logicals"],
                                        has_window=bool(self.features["window"]))
        model.round_number = self.first_round
        return model

    def attach_scoreboard(self, model=None, shadow=None):
        self.model = model if model is not None else self.new_model()
        self.scoreboard = Scoreboard(
            self.model, self.clock, self.sink, self.features["guard"], self.log, shadow=shadow
        )
        return self.scoreboard

    def require_build(self, max_qubits=None, max_gens=None, engines=None):
        problems = []
        if max_qubits is not None and self.size["max_qubits"] != max_qubits:
            problems.append(f"MAX_QUBITS {self.size['max_qubits']}, test needs {max_qubits}")
        if max_gens is not None and self.size["max_gens"] != max_gens:
            problems.append(f"MAX_GENS {self.size['max_gens']}, test needs {max_gens}")
        if engines is not None and self.features["engines"] != engines:
            problems.append(f"{self.features['engines']} engines, test needs {engines}")
        if problems:
            raise AssertionError("wrong build for this test: " + "; ".join(problems))

    # Code load, into the block and every given model

    def plan_load(self, code, with_bp=False, logicals=None):
        # BP tables are loaded only when asked, so that a build without BP and
        # a model with BP off see the same code. The logical operators are
        # written with NUM_LOGICALS when given, as two k x n matrices or True
        # for the code's own operators.
        writes = code_table_writes(code)
        if logicals is True:
            logicals = logical_operators(code)
        num_logicals = None
        if logicals is not None:
            num_logicals = int(np.asarray(logicals[0]).shape[0])
            for lane in (0, 1):
                writes.extend(logical_mask_writes(logicals[lane], lane))
        bp_tables = None
        bp_beats = None
        if with_bp:
            if not self.features["bp"]:
                raise AssertionError("test needs a build with BP (FEATURES bit 0)")
            bp_tables = bp_tables_of(code, self.size)
            for lane, lane_bp in enumerate(bp_tables):
                writes.extend(bp.table_writes(lane_bp, lane))
            bp_beats = (bp_tables[0].beats, bp_tables[1].beats)
        load = table_load(code.n, code.mx, code.mz, writes, bp_beats, num_logicals)
        return LoadPlan(load, writes, bp_tables, logicals, num_logicals, bp_beats)

    async def load_code(self, code, models=(), max_burst=16, brisk=False, with_bp=False, logicals=None):
        plan = self.plan_load(code, with_bp, logicals)
        await self.load_tables(plan.load, plan.writes, max_burst, brisk, plan.bp_beats, plan.num_logicals)
        for model in models:
            model.load_code(code, plan.bp_tables, plan.logicals)

    async def load_tables(self, load, writes, max_burst=16, brisk=False, bp_beats=None, num_logicals=None):
        # Write the tables through the host port and return STATUS after the
        # commit, or None when start() kept exactly this load. A kept load
        # serves only the first load of a test, which may load the same
        # tables again on purpose.
        kept, self.kept = self.kept, None
        if kept is not None and kept == load:
            self.log.info("code kept: n=%d mX=%d mZ=%d, %d entries not written again", *load.geometry[:3],
                          len(writes))
            return None
        num_qubits, x_generators, z_generators = load.geometry[:3]
        port = self.tables_port
        saved = (port.address_delay_probability, port.data_gap_probability, port.ready_probability)
        if brisk:
            # Fewer idle cycles for bulk loads, still random
            port.address_delay_probability = 0.1
            port.data_gap_probability = 0.05
            port.ready_probability = 0.9
        forget_load()
        try:
            status = await self.driver.load_code(num_qubits, x_generators, z_generators, writes,
                                                 max_burst=max_burst, bp_beats=bp_beats, num_logicals=num_logicals)
        finally:
            port.address_delay_probability, port.data_gap_probability, port.ready_probability = saved
        remember_load(load)
        return status

    # Rounds

    async def send_round(self, beats, tuser=0, parameters=None, label="", last_index=None):
        if parameters is None:
            parameters = self.driver.snapshot_parameters()
        frame = SentFrame(list(beats), tuser, parameters, label=label)
        frame.record = FrameRecord(frame.beats, tuser)
        if self.scoreboard is not None:
            self.scoreboard.expect(frame)
        await self.source.send_frame(frame.beats, tuser, record=frame.record, last_index=last_index)
        return frame

    # Window register

    async def write_window(self, value, expect_response=None, strobe=0xF):
        # Write WINDOW, check the response against the model and hand the
        # pending value to the model, which loads it at its own clears. With
        # expect_response given, the response must also be that one.
        model = self.model
        wanted = expect_response
        if model is not None:
            accepted = True if not strobe & 1 else window_accepts(model, value)
            wanted = RESP_OKAY if accepted else RESP_SLVERR
            if expect_response is not None and expect_response != wanted:
                raise AssertionError(f"WINDOW write 0x{value:x}: the test expects response {expect_response},"
                                     f" the model {wanted}")
        first = self.clock.cycle()
        response = await self.lite.write(REGISTERS["WINDOW"][0], value, strobe)
        last = self.clock.cycle()
        self.log.info("WINDOW written 0x%x strobe 0x%x in cycles %d to %d, response %d", value, strobe, first, last,
                      response)
        if wanted is not None and response != wanted:
            raise DriverError(f"WINDOW write 0x{value:x} answered {response}, expected {wanted}")
        if model is None or not strobe & 1 or response != RESP_OKAY:
            return response

        # A readout clears the frame and loads W when its last beat leaves.
        # While one is outstanding the scoreboard places the write against
        # that clear by its cycles.
        if self.scoreboard is not None and self.scoreboard.model is model:
            self.scoreboard.record_window_write(value, first, last)
        else:
            model.write_window(value)
        return response


def window_accepts(model, value):
    # Ask the model for the response without changing its pending value
    saved = model.window_pending
    accepted = model.write_window(value)
    model.window_pending = saved
    return accepted
