# Host register edge cases

import cocotb
import numpy as np

from bfm import RESP_OKAY, RESP_SLVERR, FrameRecord, control_value, data_value
from driver import ERROR_BITS, REGISTERS
from env import Testbench
from model import codes, errors
from scoreboard import STOP_FLIP_CAP, SentFrame

COMMIT_TIMEOUT = 5000


async def start_bench(dut):
    tb = Testbench(dut)
    await tb.start()
    tb.lite.delay_probability = 0.0
    tb.lite.ready_probability = 1.0
    return tb


async def wait_verdict(tb):
    # STATUS.COMMIT_REFUSED stays set from an earlier refusal, so a fresh one
    # is told by the ERRORS flag cleared before the command
    start = tb.clock.cycle()
    while tb.clock.cycle() - start < COMMIT_TIMEOUT:
        status = await tb.driver.status()
        flags = await tb.driver.read("ERRORS")
        if status["CODE_VALID"] or flags & 1 << ERROR_BITS["COMMIT_REFUSED"]:
            return status
    raise AssertionError(f"LOAD_COMMIT neither accepted nor refused in {COMMIT_TIMEOUT} cycles")


@cocotb.test()
async def test_geometry_write_during_commit(dut):
    tb = await start_bench(dut)
    code = codes.named_code("hgp8")
    geometry = {"NUM_QUBITS": code.n, "X_GENERATORS": code.mx, "Z_GENERATORS": code.mz}
    problems = []
    refused_writes = 0

    # Load mode with the geometry set and no table word yet
    await tb.driver.request_load()
    for name, value in geometry.items():
        await tb.driver.write(name, value)

    # Write each geometry register right behind LOAD_COMMIT. The tables are
    # empty, so the commit scans every entry and is refused as UNWRITTEN.
    for name, value in geometry.items():
        other = value ^ 0x5
        await tb.driver.write("ERRORS", 0xFF)
        await tb.driver.command("LOAD_COMMIT")
        response = await tb.lite.write(REGISTERS[name][0], other)
        status = await wait_verdict(tb)
        stored = await tb.driver.read(name)
        tb.log.info("%s written during the commit: response %d, reads %d, STATUS UNWRITTEN %d", name,
                    response, stored, status["UNWRITTEN"])
        if status["CODE_VALID"] or not status["UNWRITTEN"] or not status["LOAD_MODE"]:
            problems.append(f"commit of empty tables: STATUS {status}")
        if response == RESP_SLVERR:
            refused_writes += 1
            expected = value
        elif response == RESP_OKAY:
            expected = other
        else:
            problems.append(f"{name} write answered {response}")
            continue
        if stored != expected:
            problems.append(f"{name} write answered {response} reads {stored}, expected {expected}")

        # Still writable after the refusal, since no table word was taken
        await tb.driver.write(name, value)
        stored = await tb.driver.read(name)
        if stored != value:
            problems.append(f"{name} reads {stored} after the refused commit, expected {value}")

    if refused_writes == 0:
        problems.append("no geometry write landed while a commit was evaluated, the case was not reached")
    tb.log.info("%d of %d geometry writes landed during a commit evaluation", refused_writes, len(geometry))
    if problems:
        raise AssertionError("geometry write during a commit: " + "; ".join(problems))
    tb.log.info("geometry write during a commit: passed")


# Per-round parameter written against a first beat

PARAMETER_CASES = (-3, -1, 0, 1, 3)
OLD_FLIP_CAP = 1024
NEW_FLIP_CAP = 1
WRITE_LEAD = 12


async def timed_write(tb, name, value, start):
    # Present AW and W together from the cycle before edge start, with BREADY
    # high, and return the edges of both handshakes and of the first BVALID
    lite = tb.lite
    async with lite.write_lock:
        await tb.clock.wait_until(start - 1)
        lite.awaddr.value = REGISTERS[name][0]
        lite.wdata.value = value
        lite.wstrb.value = 0xF
        lite.awvalid.value = 1
        lite.wvalid.value = 1
        lite.bready.value = 1
        address_cycle = data_cycle = response_cycle = None
        response = None
        while response_cycle is None:
            await tb.clock.edge
            cycle = tb.clock.cycle()
            if tb.clock.cycle() - start > lite.timeout_cycles:
                raise AssertionError(f"write of {name} not answered in {lite.timeout_cycles} cycles")
            if address_cycle is None and control_value(lite.awready, lite.reset, tb.clock):
                address_cycle = cycle
                lite.awvalid.value = 0
            if data_cycle is None and control_value(lite.wready, lite.reset, tb.clock):
                data_cycle = cycle
                lite.wvalid.value = 0
            if control_value(lite.bvalid, lite.reset, tb.clock):
                response_cycle = cycle
                response = data_value(lite.bresp, tb.clock)
        lite.bready.value = 0
        lite.awvalid.value = 0
        lite.wvalid.value = 0
    if address_cycle is None or data_cycle is None:
        raise AssertionError(f"write response to {name} before its address and data")
    if response != RESP_OKAY:
        raise AssertionError(f"write of {name} answered {response}")
    return address_cycle, data_cycle, response_cycle


def capped_error(tb, code, rng):
    # An X error whose decode needs more than one flip, so that a flip cap of
    # one shows in the X lane's status and beats
    model = tb.model
    for _ in range(200):
        error_x = np.zeros(code.n, dtype=np.uint8)
        error_x[rng.choice(code.n, 3, replace=False)] = 1
        error_z = np.zeros(code.n, dtype=np.uint8)
        error_z[rng.choice(code.n, 1)] = 1
        syn_x, syn_z = errors.measured_syndromes(code, error_x, error_z)
        beats = model.syndrome_beats(syn_x ^ model.frame_syndrome(0), syn_z ^ model.frame_syndrome(1))
        wide = model.predict(beats, 0, {"flip_cap": OLD_FLIP_CAP})
        narrow = model.predict(beats, 0, {"flip_cap": NEW_FLIP_CAP})
        if wide.lanes[0].flips >= 2 and narrow.lanes[0].stop == STOP_FLIP_CAP:
            return beats
    raise AssertionError("no error pattern found whose decode needs two flips")


@cocotb.test()
async def test_parameter_write_at_first_beat(dut):
    tb = await start_bench(dut)
    code = codes.named_code("hgp8")
    scoreboard = tb.attach_scoreboard()
    await tb.load_code(code, models=[tb.model])
    rng = np.random.default_rng(4100 + tb.seed)
    problems = []
    reached = set()

    # Measure the write latency of an idle port with the value already held
    await tb.driver.set_parameters(flip_cap=OLD_FLIP_CAP)
    start = tb.clock.cycle() + WRITE_LEAD
    address_cycle, data_cycle, response_cycle = await timed_write(tb, "FLIP_CAP", OLD_FLIP_CAP, start)
    latency = response_cycle - start
    tb.log.info("FLIP_CAP write: AW taken %+d, W taken %+d, first BVALID %+d cycles from the first valid",
                address_cycle - start, data_cycle - start, latency)

    for old, new in ((OLD_FLIP_CAP, NEW_FLIP_CAP), (NEW_FLIP_CAP, OLD_FLIP_CAP)):
        for offset in PARAMETER_CASES:
            await tb.driver.set_parameters(flip_cap=old)
            await tb.driver.wait_status("IDLE")
            beats = capped_error(tb, code, rng)
            label = f"FLIP_CAP {old} -> {new}, first beat {offset:+d} from BVALID"

            # Write and first beat aimed at the chosen cycles
            start = tb.clock.cycle() + WRITE_LEAD
            first_edge = start + latency + offset
            frame = SentFrame(list(beats), 0, tb.driver.snapshot_parameters(), label=label)
            frame.record = FrameRecord(frame.beats, 0)
            count = scoreboard.rounds_checked + len(scoreboard.pending) + 1
            scoreboard.expect(frame)

            async def send_at(edge, frame=frame):
                await tb.clock.wait_until(edge - 1)
                await tb.source.send_frame(frame.beats, 0, record=frame.record)

            sending = cocotb.start_soon(send_at(first_edge))
            writing = cocotb.start_soon(timed_write(tb, "FLIP_CAP", new, start))
            address_cycle, data_cycle, response_cycle = await writing
            await tb.clock.wait_until(first_edge)
            if frame.record.first_cycle is None:
                await sending
            if frame.record.first_cycle != first_edge:
                tb.log.info("%s: first beat accepted at %d, aimed at %d", label, frame.record.first_cycle,
                            first_edge)
            seen = frame.record.first_cycle - response_cycle
            reached.add(seen)

            # Latch rule: in force from the first BVALID cycle of the write
            latched = new if frame.record.first_cycle >= response_cycle else old
            frame.parameters = dict(frame.parameters, flip_cap=latched)
            tb.driver.parameters["flip_cap"] = new
            await sending
            await scoreboard.wait_rounds(count, 20000)
            result = scoreboard.results[-1]
            x_status = result.status[0]
            tb.log.info("%s: AW %+d, W %+d, first beat %+d from BVALID, latched %d: X %s", label,
                        address_cycle - frame.record.first_cycle, data_cycle - frame.record.first_cycle, seen,
                        latched, x_status.describe() if x_status else "missing")
            capped = x_status is not None and x_status.stop == STOP_FLIP_CAP
            if x_status is not None and capped != (latched == NEW_FLIP_CAP):
                problems.append(f"{label}: X lane {x_status.describe()}, expected FLIP_CAP {latched} in force")

    for offset in (-1, 0, 1):
        if offset not in reached:
            problems.append(f"first beat never landed {offset:+d} cycles from BVALID")
    scoreboard.finish()
    if problems:
        raise AssertionError("parameter write at a first beat: " + "; ".join(problems[:6]))
    tb.log.info("parameter write at a first beat: passed, %d rounds checked", scoreboard.rounds_checked)
