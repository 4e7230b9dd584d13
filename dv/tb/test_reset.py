# Reset tests

import cocotb
import numpy as np
from cocotb.triggers import Event, Timer

from bfm import RESP_OKAY, RESP_SLVERR
from driver import REGISTERS, RESET_VALUES, default_parameters, table_address
from env import Testbench, code_table_writes
from model import codes
from test_corners import (
    LOAD_TIMEOUT,
    NO_DEADLINE,
    ROUND_TIMEOUT,
    decode,
    describe,
    expected_count,
    finish,
    measured_beats,
    open_bench,
    pattern_with_flips,
    send_paused_frame,
    stops,
    zero_pattern,
)

READY_OUTPUTS = (
    "s_axil_awready",
    "s_axil_wready",
    "s_axil_arready",
    "s_axi_awready",
    "s_axi_wready",
    "s_axis_syn_tready",
)
VALID_OUTPUTS = ("s_axil_bvalid", "s_axil_rvalid", "s_axi_bvalid", "m_axis_cor_tvalid")
INPUT_VALIDS = (
    "s_axil_awvalid",
    "s_axil_wvalid",
    "s_axil_arvalid",
    "s_axi_awvalid",
    "s_axi_wvalid",
    "s_axis_syn_tvalid",
)
STOP_NO_CODE = 5
IDLE_BIT = 1 << 6

# The random-start test needs every flop to start from a random value
TEST_PLUSARGS = {
    "test_random_initial_state": ("+verilator+rand+reset+2", "+verilator+seed+7"),
}


def idle_inputs(tb):
    tb.lite.idle()
    tb.tables_port.idle()
    tb.source.idle()


async def hold_reset(tb, cycles, skip=0):
    # Hold reset with every input valid low, as AXI asks of a master in
    # reset, and check that every ready and valid output stays low
    dut = tb.dut
    problems = []
    idle_inputs(tb)
    dut.rst_n.value = 0
    for cycle in range(cycles):
        await tb.clock.edge
        if cycle < skip:
            continue
        high = [name for name in READY_OUTPUTS + VALID_OUTPUTS if int(getattr(dut, name).value)]
        if high and len(problems) < 5:
            problems.append(f"reset cycle {cycle}: {', '.join(high)} high")
    dut.rst_n.value = 1
    tb.driver.parameters = default_parameters()
    return problems


async def check_reset_state(tb, label):
    problems = []
    for name, (address, _) in REGISTERS.items():
        if name not in RESET_VALUES:
            continue
        value, response = await tb.lite.read(address)
        if name == "STATUS":
            value &= ~IDLE_BIT
        if response != RESP_OKAY or value != RESET_VALUES[name]:
            expected = RESET_VALUES[name]
            problems.append(f"{label}: {name} reads 0x{value:08x} resp {response}, reset value 0x{expected:08x}")
    tb.log.info("%s: %d register values checked", label, len(RESET_VALUES))
    return problems


async def quiet_output(tb, cycles, label):
    # Nothing may come out of a block that was reset and given no frame
    before = len(tb.sink.beats)
    tb.sink.set_random_stalls(1.0)
    await tb.clock.wait(cycles)
    extra = len(tb.sink.beats) - before
    return [f"{label}: {extra} beats came out after reset"] if extra else []


def drop_scoreboard(tb):
    old = tb.scoreboard
    tb.sink.listeners.remove(old.on_beat)
    return [f"before reset: {error}" for error in old.errors]


async def reload_and_decode(tb, label, first_round=0, rounds=6):
    # Fresh model, fresh code, rounds against the model
    tb.attach_scoreboard()
    tb.model.round_number = first_round
    tb.code = codes.named_code("hgp8")
    await tb.load_code(tb.code, models=[tb.model])
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    rng = np.random.default_rng(90 + tb.seed)
    for index in range(rounds):
        live, _ = pattern_with_flips(tb, rng, 3, 1)
        await decode(tb, live, f"{label} round {index}")


@cocotb.test()
async def test_reset_alone(dut):
    tb = await open_bench(dut, "hgp8")
    problems = []
    rng = np.random.default_rng(10 + tb.seed)

    # Leave state everywhere
    await tb.driver.set_parameters(flip_cap=5, deadline=77)
    await tb.driver.write("IRQ_ENABLE", 0xFF)
    live, _ = pattern_with_flips(tb, rng, 3, 2)
    await decode(tb, live, "before reset")
    await tb.send_round([1], label="short frame before reset")
    await tb.scoreboard.wait_rounds(2, ROUND_TIMEOUT)
    if not int(dut.irq.value):
        problems.append("setup: irq low with FRAMING set and enabled")

    # Reset with nothing in flight
    problems += drop_scoreboard(tb)
    problems += await hold_reset(tb, 10)
    if int(dut.irq.value):
        problems.append("irq high after reset")
    problems += await check_reset_state(tb, "after reset")
    problems += await quiet_output(tb, 200, "after reset")

    # Rounds are refused until a load, numbered from 0
    tb.attach_scoreboard()
    await tb.send_round([0, 0], label="frame after reset")
    await tb.scoreboard.wait_rounds(1, ROUND_TIMEOUT)
    result = tb.scoreboard.results[-1]
    tb.log.info("frame after reset: %s", describe(result))
    if stops(result) != [STOP_NO_CODE, STOP_NO_CODE] or result.status[0].round_number != 0:
        problems.append(f"frame after reset: {describe(result)}")
    tb.scoreboard.finish()
    problems += drop_scoreboard(tb)
    await reload_and_decode(tb, "after reset", first_round=1)
    finish(tb, problems, "reset alone")


async def reset_during(dut, port):
    tb = await open_bench(dut, "hgp8")
    rng = np.random.default_rng(20 + tb.seed)
    problems = []
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    live, _ = pattern_with_flips(tb, rng, 3, 2)
    await decode(tb, live, "before the traffic")
    tasks = []

    # Start traffic on one port and reset in the middle of it
    if port == "register":
        tb.lite.delay_probability = 0.9
        tb.lite.delay_limit = 20
        tb.lite.ready_probability = 0.1

        async def traffic():
            while True:
                await tb.lite.write(REGISTERS["DEADLINE"][0], 123)
                await tb.lite.read(REGISTERS["DEADLINE"][0])

        tasks.append(cocotb.start_soon(traffic()))
        tasks.append(cocotb.start_soon(tb.lite.read(REGISTERS["ROUNDS"][0])))
        await tb.clock.wait(37)
        busy = [int(dut.s_axil_awvalid.value), int(dut.s_axil_arvalid.value), int(dut.s_axil_bvalid.value),
                int(dut.s_axil_rvalid.value)]
        tb.log.info("register port at reset: awvalid %d arvalid %d bvalid %d rvalid %d", *busy)
    elif port == "table":
        await tb.driver.command("LOAD_REQUEST")
        await tb.driver.wait_status("LOAD_MODE", 1, LOAD_TIMEOUT)
        await tb.driver.write_geometry(tb.code.n, tb.code.mx, tb.code.mz)
        tb.tables_port.data_gap_probability = 0.9
        tb.tables_port.delay_limit = 8
        address, words = code_table_writes(tb.code)[0]
        tasks.append(cocotb.start_soon(tb.tables_port.write_burst(address, words)))
        for _ in range(200):
            await tb.clock.edge
            if int(dut.s_axi_wvalid.value) and int(dut.s_axi_wready.value):
                break
        await tb.clock.wait(3)
        tb.log.info("table port at reset: wvalid %d, bvalid %d", int(dut.s_axi_wvalid.value),
                    int(dut.s_axi_bvalid.value))
    elif port == "syndrome":
        heavy, _ = pattern_with_flips(tb, rng, 6, 4)
        await tb.send_round(measured_beats(tb.model, heavy), label="decoding at the reset")
        beats = measured_beats(tb.model, heavy)
        resume = Event()
        paused = Event()
        tasks.append(cocotb.start_soon(send_paused_frame(tb, beats, 1, resume, "cut by reset", paused)))
        await paused.wait()
        await tb.clock.wait(2)
        tb.log.info("syndrome port at reset: half a frame received, one round decoding")
    elif port == "correction":
        heavy, _ = pattern_with_flips(tb, rng, 12, 5)
        tb.sink.stall_for(100000)
        await tb.send_round(measured_beats(tb.model, heavy), label="stalled at the reset")
        for _ in range(2000):
            await tb.clock.edge
            if int(dut.m_axis_cor_tvalid.value):
                break
        await tb.clock.wait(50)
        tb.log.info("correction port at reset: tvalid %d while stalled", int(dut.m_axis_cor_tvalid.value))
        if not int(dut.m_axis_cor_tvalid.value):
            problems.append("setup: no beat waiting on the stalled output")
    else:
        raise ValueError(port)

    # Reset, dropping the traffic and the old scoreboard
    for task in tasks:
        task.cancel()
    await tb.clock.edge
    problems += drop_scoreboard(tb)
    tb.sink.stall_until = -1
    problems += await hold_reset(tb, 10)
    problems += await check_reset_state(tb, f"after reset during {port} traffic")
    problems += await quiet_output(tb, 300, f"after reset during {port} traffic")

    # Every port works again
    result = await tb.tables_port.write_burst(table_address(0, 0, 0), [0] * 11)
    if result.response != RESP_SLVERR:
        problems.append(f"table burst outside load mode after reset answered {result.response}")
    await reload_and_decode(tb, f"after reset during {port} traffic")
    finish(tb, problems, f"reset during {port} traffic")


@cocotb.test()
async def test_reset_during_register_access(dut):
    await reset_during(dut, "register")


@cocotb.test()
async def test_reset_during_table_burst(dut):
    await reset_during(dut, "table")


@cocotb.test()
async def test_reset_during_frame(dut):
    await reset_during(dut, "syndrome")


@cocotb.test()
async def test_reset_during_output(dut):
    await reset_during(dut, "correction")


@cocotb.test()
async def test_first_cycle_after_reset(dut):
    tb = await open_bench(dut, "hgp8")
    problems = []
    tb.lite.delay_probability = 0.0
    tb.lite.ready_probability = 1.0
    tb.tables_port.address_delay_probability = 0.0
    tb.tables_port.data_gap_probability = 0.0
    tb.tables_port.ready_probability = 1.0
    tb.source.gap_probability = 0.0
    problems += drop_scoreboard(tb)

    # Offer a transfer on every port in the cycle rst_n rises
    problems += await hold_reset(tb, 10)
    release = tb.clock.cycle()
    tb.attach_scoreboard()
    frame_task = cocotb.start_soon(tb.send_round([0x3, 0x5], label="frame in the first cycle"))
    read_task = cocotb.start_soon(tb.lite.read(REGISTERS["ID"][0]))
    write_task = cocotb.start_soon(tb.lite.write(REGISTERS["FLIP_CAP"][0], 7))
    burst_task = cocotb.start_soon(tb.tables_port.write_burst(table_address(0, 0, 0), [0] * 11))
    await Timer(1, "ps")
    offered = {name: int(getattr(dut, name).value) for name in INPUT_VALIDS}
    tb.log.info("valids in the first cycle after reset: %s", offered)
    if not all(offered.values()):
        problems.append(f"setup: not every port offered a transfer in the first cycle: {offered}")

    # Each transfer is taken and handled normally
    data, response = await read_task
    write_response = await write_task
    burst = await burst_task
    frame = await frame_task
    await tb.scoreboard.wait_rounds(1, ROUND_TIMEOUT)
    result = tb.scoreboard.results[-1]
    tb.log.info(
        "first-cycle transfers: ID 0x%08x resp %d, write resp %d, burst address at +%d resp %d,"
        " frame first beat at +%d, %s",
        data,
        response,
        write_response,
        burst.address_cycle - release,
        burst.response,
        frame.record.first_cycle - release,
        describe(result),
    )
    if data != RESET_VALUES["ID"] or response != RESP_OKAY:
        problems.append(f"ID read in the first cycle: 0x{data:08x} resp {response}")
    if write_response != RESP_OKAY or await tb.driver.read("FLIP_CAP") != 7:
        problems.append(f"FLIP_CAP write in the first cycle: resp {write_response}")
    if burst.response != RESP_SLVERR:
        problems.append(f"table burst in the first cycle outside load mode answered {burst.response}")
    if stops(result) != [STOP_NO_CODE, STOP_NO_CODE] or result.status[0].round_number != 0:
        problems.append(f"frame in the first cycle: {describe(result)}")
    tb.scoreboard.finish()
    problems += drop_scoreboard(tb)
    await tb.driver.write("FLIP_CAP", RESET_VALUES["FLIP_CAP"])
    await reload_and_decode(tb, "after first-cycle transfers", first_round=1)
    finish(tb, problems, "first cycle after reset")


@cocotb.test()
async def test_random_initial_state(dut):
    # Needs +verilator+rand+reset+2 and +verilator+seed+N on the command line
    random_reset = any(key.startswith("verilator+rand+reset+2") for key in cocotb.plusargs)
    seeds = [key for key in cocotb.plusargs if key.startswith("verilator+seed+")]
    if not random_reset:
        raise AssertionError("run with +verilator+rand+reset+2 so the flops start random")
    tb = Testbench(dut)
    tb.sink.start()
    tb.log.info("random initial state, %s", seeds[0] if seeds else "default seed")
    problems = await hold_reset(tb, 16, skip=1)
    tb.features, tb.size = await tb.driver.read_build()
    problems += await check_reset_state(tb, "after reset from random state")
    problems += await quiet_output(tb, 200, "after reset from random state")
    tb.attach_scoreboard()
    tb.code = codes.named_code("hgp8")
    await tb.load_code(tb.code, models=[tb.model])
    rng = np.random.default_rng(30 + tb.seed)
    for index in range(10):
        live, _ = pattern_with_flips(tb, rng, 3, 1)
        await decode(tb, live, f"random start round {index}")
    count = expected_count(tb)
    await tb.send_round(measured_beats(tb.model, zero_pattern(tb.code))[:1], label="short frame")
    await tb.scoreboard.wait_rounds(count + 1, ROUND_TIMEOUT)
    finish(tb, problems, "random initial state")
