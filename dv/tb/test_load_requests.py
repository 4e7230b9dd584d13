# Load requests that meet a commit or a load

import numpy as np

import cocotb
from cocotb.triggers import Event

from driver import ERROR_BITS
from env import Testbench, code_table_writes
from test_corners import send_paused_frame
from model import codes
from scoreboard import STOP_ZERO, stop_name

NO_DEADLINE = 0xFFFF
ROUND_TIMEOUT = 20000
LOAD_TIMEOUT = 200000


def error_syndromes(code, rng):
    # One to three random qubit errors on each lane
    live = []
    for lane in (0, 1):
        _, checks = code.lane_matrices(lane)
        error = np.zeros(code.n, dtype=np.int64)
        error[rng.choice(code.n, size=int(rng.integers(1, 4)), replace=False)] = 1
        live.append((checks.astype(np.int64) @ error % 2).astype(np.uint8))
    return live


async def decode(tb, live, label):
    count = tb.scoreboard.rounds_checked + len(tb.scoreboard.pending) + 1
    measured = [np.asarray(live[lane], dtype=np.uint8) ^ tb.model.frame_syndrome(lane) for lane in (0, 1)]
    await tb.send_round(tb.model.syndrome_beats(*measured), label=label)
    await tb.scoreboard.wait_rounds(count, ROUND_TIMEOUT)
    return tb.scoreboard.results[-1]


async def open_bench(dut, code_name):
    tb = Testbench(dut)
    await tb.start()
    tb.attach_scoreboard()
    tb.code = codes.named_code(code_name)
    await tb.load_code(tb.code, models=[tb.model])
    await tb.driver.set_parameters(deadline=NO_DEADLINE)
    return tb


async def write_tables(tb, code):
    await tb.driver.write_geometry(code.n, code.mx, code.mz)
    await tb.driver.write_entries(tb.driver.shuffled_entries(code_table_writes(code)), 16)


async def wait_clear(tb, label):
    # Load mode falls while the clear runs and is set again after it
    await tb.driver.wait_status("LOAD_MODE", 0, LOAD_TIMEOUT)
    start = tb.clock.cycle()
    await tb.driver.wait_status("LOAD_MODE", 1, LOAD_TIMEOUT)
    status = await tb.driver.status()
    tb.log.info("%s: load mode again after %d cycles, STATUS %s", label, tb.clock.cycle() - start,
                {name: value for name, value in status.items() if value})
    return status


async def expect_cleared_tables(tb, code, problems, label):
    # A commit with only the geometry written must find every entry unwritten
    await tb.driver.write_geometry(code.n, code.mx, code.mz)
    status = await tb.driver.commit_load(expect_valid=False)
    tb.log.info("%s: commit without tables gives STATUS %s", label,
                {name: value for name, value in status.items() if value})
    if status["CODE_VALID"] or not status["COMMIT_REFUSED"] or not status["UNWRITTEN"]:
        problems.append(f"{label}: commit without tables was not refused as unwritten: {status}")


async def commit_after_refusal(tb, timeout_cycles=5000):
    # The last refusal stays in STATUS while the next commit is evaluated, so
    # clear its ERRORS flag first and wait for CODE_VALID or a new flag.
    refused = 1 << ERROR_BITS["COMMIT_REFUSED"]
    await tb.driver.write("ERRORS", refused)
    await tb.driver.command("LOAD_COMMIT")
    start = tb.clock.cycle()
    while tb.clock.cycle() - start < timeout_cycles:
        status = await tb.driver.status()
        if status["CODE_VALID"] or await tb.driver.read("ERRORS") & refused:
            tb.log.info("commit after a refusal answered in %d cycles", tb.clock.cycle() - start)
            return status
    raise AssertionError("LOAD_COMMIT after a refusal neither accepted nor refused")


async def decode_fresh(tb, code, rng, problems, label):
    # Load the code into a fresh model and check the frame with a probe round
    fresh = tb.new_model()
    fresh.load_code(code)
    fresh.round_number = tb.model.round_number
    tb.scoreboard.model = fresh
    tb.model = fresh
    result = await decode(tb, [np.zeros(code.mz, dtype=np.uint8), np.zeros(code.mx, dtype=np.uint8)],
                          f"{label}, probe")
    stops = [status.stop for status in result.status]
    if stops != [STOP_ZERO, STOP_ZERO]:
        problems.append(f"{label}: probe round gave {[stop_name(stop) for stop in stops]}, expected ZERO twice")
    for index in range(6):
        await decode(tb, error_syndromes(code, rng), f"{label}, round {index}")


def finish(tb, problems, name):
    tb.scoreboard.finish()
    if problems:
        raise AssertionError(f"{name}: " + "; ".join(problems))
    tb.log.info("%s: passed, %d rounds checked", name, tb.scoreboard.rounds_checked)


@cocotb.test()
async def test_load_request_during_commit(dut):
    tb = await open_bench(dut, "hgp12")
    rng = np.random.default_rng(1300 + tb.seed)
    small = codes.named_code("hgp8")
    problems = []

    # Put bits into the frame
    for index in range(3):
        await decode(tb, error_syndromes(tb.code, rng), f"warm-up {index}")

    # Commit a complete code and request the next load right behind it
    await tb.driver.request_load(LOAD_TIMEOUT)
    await write_tables(tb, small)
    commit_cycle = tb.clock.cycle()
    await tb.driver.command("LOAD_COMMIT")
    await tb.driver.command("LOAD_REQUEST")
    tb.log.info("LOAD_COMMIT written from cycle %d, LOAD_REQUEST done at cycle %d", commit_cycle, tb.clock.cycle())

    # The request waits for the verdict and then clears the tables again
    status = await wait_clear(tb, "request behind the commit")
    if status["CODE_VALID"] or status["COMMIT_REFUSED"] or status["LOAD_PENDING"] or status["CLEAR_BUSY"]:
        problems.append(f"after the held request: STATUS {status}")
    await expect_cleared_tables(tb, small, problems, "request behind the commit")

    # Load for real and decode against a cleared frame
    await tb.driver.command("LOAD_REQUEST")
    await wait_clear(tb, "last load")
    await write_tables(tb, small)
    await tb.driver.commit_load()
    await decode_fresh(tb, small, rng, problems, "after the held request")
    finish(tb, problems, "load request during commit")


@cocotb.test()
async def test_load_request_in_load_mode(dut):
    tb = await open_bench(dut, "hgp12")
    rng = np.random.default_rng(1350 + tb.seed)
    small = codes.named_code("hgp8")
    problems = []
    for index in range(3):
        await decode(tb, error_syndromes(tb.code, rng), f"warm-up {index}")

    # Write a whole code, then ask for the load again before the commit
    await tb.driver.request_load(LOAD_TIMEOUT)
    await write_tables(tb, small)
    await tb.driver.command("LOAD_REQUEST")
    await wait_clear(tb, "second request in load mode")
    await expect_cleared_tables(tb, small, problems, "second request in load mode")

    # A refused commit stays in load mode, so the tables can be written and committed
    await write_tables(tb, small)
    status = await commit_after_refusal(tb)
    if not status["CODE_VALID"]:
        violation = await tb.driver.read("VIOLATION")
        raise AssertionError(f"complete code refused after a second request in load mode: STATUS {status}, "
                             f"VIOLATION 0x{violation:08x}")
    await decode_fresh(tb, small, rng, problems, "after the second request")
    finish(tb, problems, "load request in load mode")


@cocotb.test()
async def test_reload_written_code_in_load_mode(dut):
    tb = await open_bench(dut, "hgp12")
    rng = np.random.default_rng(1400 + tb.seed)
    small = codes.named_code("hgp8")
    problems = []
    for index in range(3):
        await decode(tb, error_syndromes(tb.code, rng), f"warm-up {index}")

    # Write a whole code, ask for the load again, then write it again and commit
    await tb.driver.request_load(LOAD_TIMEOUT)
    await write_tables(tb, small)
    await tb.driver.command("LOAD_REQUEST")
    await wait_clear(tb, "second request in load mode")
    await write_tables(tb, small)
    status = await tb.driver.commit_load(expect_valid=False)
    if not status["CODE_VALID"]:
        violation = await tb.driver.read("VIOLATION")
        raise AssertionError(f"complete code refused after a second request in load mode: STATUS {status}, "
                             f"VIOLATION 0x{violation:08x}")
    await decode_fresh(tb, small, rng, problems, "after the second request")
    finish(tb, problems, "reload of a written code in load mode")


@cocotb.test()
async def test_load_request_replaces_frame_clear(dut):
    tb = await open_bench(dut, "hgp12")
    rng = np.random.default_rng(1450 + tb.seed)
    small = codes.named_code("hgp8")
    problems = []
    for index in range(3):
        await decode(tb, error_syndromes(tb.code, rng), f"warm-up {index}")

    # Hold half a frame, so that a frame clear must wait
    live = error_syndromes(tb.code, rng)
    measured = [live[lane] ^ tb.model.frame_syndrome(lane) for lane in (0, 1)]
    beats = tb.model.syndrome_beats(*measured)
    resume = Event()
    paused = Event()
    count = tb.scoreboard.rounds_checked + len(tb.scoreboard.pending)
    task = cocotb.start_soon(send_paused_frame(tb, beats, len(beats) // 2, resume, "half received", paused))
    await paused.wait()
    await tb.driver.command("FRAME_CLEAR")
    pending = await tb.driver.status()
    if not pending["FRAME_CLEAR_BUSY"]:
        problems.append(f"setup: the frame clear did not wait for the half frame: {pending}")

    # The load request takes the frame clear's place
    await tb.driver.command("LOAD_REQUEST")
    replaced = await tb.driver.status()
    tb.log.info("after LOAD_REQUEST behind a pending frame clear: STATUS %s",
                {name: value for name, value in replaced.items() if value})
    if replaced["FRAME_CLEAR_BUSY"] or not replaced["LOAD_PENDING"]:
        problems.append(f"LOAD_REQUEST did not replace the pending frame clear: STATUS {replaced}")

    # The frame ends with the old code, then the load runs
    resume.set()
    await task
    await tb.scoreboard.wait_rounds(count + 1, ROUND_TIMEOUT)
    await tb.driver.wait_status("LOAD_MODE", 1, LOAD_TIMEOUT)
    after = await tb.driver.status()
    if after["FRAME_CLEAR_BUSY"]:
        problems.append(f"frame clear still pending in load mode: STATUS {after}")
    await write_tables(tb, small)
    await tb.driver.commit_load()
    await decode_fresh(tb, small, rng, problems, "after the load")
    finish(tb, problems, "load request replaces a frame clear")
