# Host register edge cases

import cocotb

from bfm import RESP_OKAY, RESP_SLVERR
from driver import ERROR_BITS, REGISTERS
from env import Testbench
from model import codes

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
