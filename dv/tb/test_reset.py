# Reset tests

import cocotb
import numpy as np
from cocotb.triggers import Event, Timer

from bfm import RESP_OKAY, RESP_SLVERR
from driver import REGISTERS, RESET_VALUES, default_parameters, split_table_address, table_address
from env import Testbench, code_table_writes
from model import codes
from test_bp import decode as decode_bp
from test_bp import error_pattern, lane_probe, load_bp_code, watch_pulses
from test_bp import frame_beats as frame_beats_bp
from test_bp import open_code as open_bp_code
from test_bp import probe as probe_bp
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
WORD_MASK = (1 << 64) - 1

# Builds other than the test-size build
TEST_BUILDS = {
    "test_reset_while_bp_iterates": "bp",
}

# The random-start test needs every flop to start from a random value
TEST_PLUSARGS = {
    "test_random_initial_state": ("+verilator+rand+reset+2", "+verilator+seed+7"),
}


def idle_inputs(tb):
    tb.lite.idle()
    tb.tables_port.idle()
    tb.source.idle()


async def hold_reset(tb, cycles, skip=0, table_data=None):
    # Hold reset with every input valid low, as AXI asks of a master in
    # reset, and check that every ready and valid output stays low.
    # table_data replaces the table port's WDATA in the first reset cycle.
    dut = tb.dut
    problems = []
    idle_inputs(tb)
    if table_data is not None:
        dut.s_axi_wdata.value = table_data & WORD_MASK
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


# Reset with a table beat held off

HELD_RESET_CYCLES = (1, 5)
HOLD_OFF_LIMIT = 200


async def reset_with_beat_held(tb, code, cycles):
    # Load every entry of the code but one generator entry, then start that
    # entry's burst and a LOAD_COMMIT together. The commit's evaluation holds
    # W off, and reset is asserted right after a cycle in which WVALID is
    # high and s_axi_wready low, with WVALID dropped and WDATA changed.
    dut = tb.dut
    driver = tb.driver
    port = tb.tables_port
    await driver.request_load()
    await driver.write_geometry(code.n, code.mx, code.mz)
    writes = code_table_writes(code)
    last = max(index for index, (address, _) in enumerate(writes) if split_table_address(address)[1] == 0)
    address, words = writes.pop(last)
    await driver.write_entries(writes)
    saved = (port.address_delay_probability, port.data_gap_probability, tb.lite.delay_probability)
    port.address_delay_probability = port.data_gap_probability = tb.lite.delay_probability = 0.0
    burst = cocotb.start_soon(port.write_burst(address, words))
    commit = cocotb.start_soon(driver.command("LOAD_COMMIT"))

    # Find a held beat once the commit's address and data are taken
    commit_taken = [False, False]
    taken_beats = 0
    held_cycle = None
    for _ in range(HOLD_OFF_LIMIT):
        await tb.clock.edge
        wvalid = int(dut.s_axi_wvalid.value)
        wready = int(dut.s_axi_wready.value)
        if all(commit_taken) and wvalid and not wready and int(dut.rst_n.value):
            held_cycle = tb.clock.cycle()
            break
        taken_beats += wvalid and wready
        commit_taken[0] |= bool(int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value))
        commit_taken[1] |= bool(int(dut.s_axil_wvalid.value) and int(dut.s_axil_wready.value))
    held_data = int(dut.s_axi_wdata.value)
    burst.cancel()
    commit.cancel()
    port.address_delay_probability, port.data_gap_probability, tb.lite.delay_probability = saved
    if held_cycle is None:
        raise AssertionError(f"setup: no cycle with WVALID high and s_axi_wready low in {HOLD_OFF_LIMIT} cycles"
                             f" after LOAD_COMMIT (commit taken {commit_taken}, {taken_beats} beats taken)")
    tb.log.info("burst held off by the commit after %d of %d beats in cycle %d, reset for %d cycles from cycle %d",
                taken_beats, len(words), held_cycle, cycles, held_cycle + 1)

    # Reset, dropping WVALID in its first cycle
    return await hold_reset(tb, cycles, table_data=~held_data)


@cocotb.test()
async def test_reset_with_table_beat_held(dut):
    tb = await open_bench(dut, "hgp8")
    problems = drop_scoreboard(tb)

    # Cut a load of a larger code inside a generator entry, once per reset length
    other = codes.named_code("hgp12")
    for cycles in HELD_RESET_CYCLES:
        label = f"after a {cycles}-cycle reset with a beat held"
        problems += await reset_with_beat_held(tb, other, cycles)
        problems += await check_reset_state(tb, label)
        result = await tb.tables_port.write_burst(table_address(0, 0, 0), [0] * 11)
        if result.response != RESP_SLVERR:
            problems.append(f"{label}: table burst outside load mode answered {result.response}")

    # A full load and rounds against a fresh model
    await reload_and_decode(tb, "after the resets with a beat held")
    finish(tb, problems, "reset with a table beat held")


# Reset while BP iterates

BP_LANES = ("u_x_lane", "u_z_lane")
BP_ITERATIONS = 16
BP_RESET_ITERATION = 3
DENSE_RATE = 0.3
ROUND_ERROR_RATE = 0.03
ITERATION_WAIT = 4000


@cocotb.test()
async def test_reset_while_bp_iterates(dut):
    tb = await open_bp_code(dut, "hgp16")
    problems = []
    rng = np.random.default_rng(60 + tb.seed)
    beats = [tables.beats for tables in tb.bp_tables]
    starts = [[], []]
    watchers = [cocotb.start_soon(watch_pulses(tb, lane_probe(dut, name, "bp_iteration_start"), starts[lane]))
                for lane, name in enumerate(BP_LANES)]
    await tb.driver.set_parameters(deadline=NO_DEADLINE, bp_iterations=BP_ITERATIONS)

    # Send a dense syndrome, which BP does not converge on
    problems += drop_scoreboard(tb)
    live = [(rng.random(tb.code.mz) < DENSE_RATE).astype(np.uint8),
            (rng.random(tb.code.mx) < DENSE_RATE).astype(np.uint8)]
    for lane in starts:
        lane.clear()
    output_before = len(tb.sink.beats)
    await tb.source.send_frame(frame_beats_bp(tb, live))

    # Wait for a cycle inside the reads of both lanes' third iteration
    offsets = None
    for _ in range(ITERATION_WAIT):
        await tb.clock.edge
        if min(len(lane) for lane in starts) < BP_RESET_ITERATION:
            continue
        offsets = [tb.clock.cycle() - lane[-1] for lane in starts]
        if all(length // 4 <= offset < length - 1 for offset, length in zip(offsets, beats)):
            break
        offsets = None
    counts = [len(lane) for lane in starts]
    if offsets is None:
        raise AssertionError(f"setup: BP not inside an iteration's reads on both lanes within {ITERATION_WAIT}"
                             f" cycles (iterations started {counts}, L = {beats})")
    if len(tb.sink.beats) != output_before or max(counts) >= BP_ITERATIONS:
        raise AssertionError(f"setup: the round left BP before the reset ({counts} iterations,"
                             f" {len(tb.sink.beats) - output_before} beats out)")
    tb.log.info("reset in cycle %d: iterations %s started, %s cycles into them (L = %s)",
                tb.clock.cycle() + 1, counts, offsets, beats)

    # One cycle of reset, then the load that decoding needs again
    problems += await hold_reset(tb, 1)
    problems += await check_reset_state(tb, "after reset in BP")
    problems += await quiet_output(tb, 100, "after reset in BP")
    tb.attach_scoreboard()
    await load_bp_code(tb, tb.code, tb.bp_tables)
    await tb.driver.set_parameters(deadline=NO_DEADLINE, bp_iterations=BP_ITERATIONS)

    # One round against the model, then a probe of the frame
    for lane in starts:
        lane.clear()
    result = await decode_bp(tb, error_pattern(tb.code, rng, ROUND_ERROR_RATE), "round after reset in BP")
    tb.log.info("round after reset in BP: %s, iterations started %s", describe(result),
                [len(lane) for lane in starts])
    await probe_bp(tb, "round after reset in BP", problems)
    for watcher in watchers:
        watcher.cancel()
    finish(tb, problems, "reset while BP iterates")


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
