# Bollard-SSF top-level testbench

import os
import sys
from pathlib import Path

import numpy as np

import cocotb
from cocotb.clock import Clock

from bfm import AxiLiteMaster, AxiWriteMaster, ClockDomain, FrameRecord, StreamSink, StreamSource
from driver import HostDriver, logical_mask_writes, logical_operators
from scoreboard import Scoreboard, SentFrame

# Make the model package importable from dv/
DV_DIR = Path(__file__).resolve().parent.parent
if str(DV_DIR) not in sys.path:
    sys.path.insert(0, str(DV_DIR))

from model import block, bp, bp_schedule, tables  # noqa: E402

CLOCK_PERIOD_PS = 1876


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
        dut.rst_n.value = 0

    # Bring-up

    async def start(self, reset_cycles=10):
        self.sink.start()
        await self.reset(reset_cycles)
        self.features, self.size = await self.driver.read_build()
        self.log.info("build: %s, %s", self.features, self.size)

    async def reset(self, cycles=10):
        self.source.idle()
        await self.driver.reset(cycles)

    def new_model(self):
        return block.BlockModel(self.size["max_qubits"], self.size["max_gens"], self.features["guard"],
                                readout=self.features["readout"], max_logicals=self.features["max_logicals"])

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

    async def load_code(self, code, models=(), max_burst=16, brisk=False, with_bp=False, logicals=None):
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
        port = self.tables_port
        saved = (port.address_delay_probability, port.data_gap_probability, port.ready_probability)
        if brisk:
            # Fewer idle cycles for bulk loads, still random
            port.address_delay_probability = 0.1
            port.data_gap_probability = 0.05
            port.ready_probability = 0.9
        try:
            await self.driver.load_code(code.n, code.mx, code.mz, writes, max_burst=max_burst, bp_beats=bp_beats,
                                        num_logicals=num_logicals)
        finally:
            port.address_delay_probability, port.data_gap_probability, port.ready_probability = saved
        for model in models:
            model.load_code(code, bp_tables, logicals)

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
