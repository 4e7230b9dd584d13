# BP schedule compiler tests

import os
import time

import numpy as np
import pytest

from bp_reference import reference_bp
from model import bp, bp_schedule, codes, tables

# Iteration target of the 1,600-qubit code, in beats
TARGET_BEATS = 60 - bp.DELAY - bp.ITER_OVERHEAD
CACHE = os.environ.get("BOL_BP_SCHEDULE_CACHE")


def lane_of(name, lane):
    code = codes.named_code(name)
    return code, tables.lane_tables(*code.lane_matrices(lane), code.n)


def check_compiled(result, lane_tables, max_gens=bp.FULL_GENS):
    assert bp.check_tables(result, lane_tables.n, lane_tables.num_checks, max_gens=max_gens) is None
    assert bp.pending_fault(result) is None
    placed = sorted(q for q in result.placement if q is not None)
    assert placed == list(range(lane_tables.n))
    scheduled = sorted(item.check for item in bp.scheduled_checks(result))
    assert scheduled == list(range(lane_tables.num_checks))


@pytest.mark.parametrize("name", ["surface3", "hgp8", "hgp12"])
def test_small_codes_match_the_scalar_reference(name):
    code, lane_tables = lane_of(name, 0)
    result = bp_schedule.compile_schedule(lane_tables, 512, seed=3, search_time=2)
    check_compiled(result, lane_tables)
    print(f"{name}: {result.beats} beats")
    rng = np.random.default_rng(11)
    patterns = (rng.random((24, code.n)) < 0.06).astype(np.uint8)
    live = (patterns.astype(np.int64) @ lane_tables.checks.T.astype(np.int64)) % 2
    for scale, prior in [(12, 32), (16, 5), (7, 100), (15, 127)]:
        batch = bp.bp_run_batch(result, live, 10, scale, prior)
        for row in range(len(live)):
            run, converged, posterior = reference_bp(result.words, result.beats, result.slots, live[row],
                                                     10, scale, prior)
            assert batch.iterations_run[row] == run
            assert batch.converged[row] == converged
            assert batch.posteriors[row].tolist() == posterior


@pytest.mark.parametrize("lane", [0, 1])
def test_hgp16(lane):
    code, lane_tables = lane_of("hgp16", lane)
    started = time.monotonic()
    result = bp_schedule.lane_schedule(code, lane, 512, cache_dir=CACHE)
    check_compiled(result, lane_tables)
    print(f"hgp16 lane {'XZ'[lane]}: {result.beats} beats per iteration, "
          f"{bp.iteration_cycles(result.beats)} cycles, {time.monotonic() - started:.1f} s")


def processor_loads(result):
    # Checks started by each processor
    return np.bincount([item.proc for item in bp.scheduled_checks(result)], minlength=bp.PROCS)


@pytest.mark.parametrize("name", ["surface3", "hgp8", "hgp16"])
def test_layout_build_limit(name):
    # The layout build (512 qubits, 256 generators) holds 16 checks per
    # processor; the compiler keeps every lane of these codes within it
    limit = bp.proc_checks(256)
    assert limit == 16
    for lane in (0, 1):
        code, lane_tables = lane_of(name, lane)
        result = bp_schedule.lane_schedule(code, lane, 512, cache_dir=CACHE, max_gens=256)
        check_compiled(result, lane_tables, max_gens=256)
        loads = processor_loads(result)
        print(f"{name} lane {'XZ'[lane]}: {lane_tables.num_checks} checks, at most {loads.max()} per processor")
        assert loads.max() <= limit


def test_compiler_refuses_past_the_limit():
    # 768 checks do not fit 32 processors of 16 checks
    code, lane_tables = lane_of("hgp32", 0)
    assert lane_tables.num_checks > bp.PROCS * bp.proc_checks(256)
    with pytest.raises(bp.ScheduleError, match="processors of 16 checks"):
        bp_schedule.compile_schedule(lane_tables, 2048, max_gens=256)


@pytest.mark.parametrize("lane", [0, 1])
def test_hgp32(lane):
    code, lane_tables = lane_of("hgp32", lane)
    started = time.monotonic()
    result = bp_schedule.lane_schedule(code, lane, 2048, cache_dir=CACHE)
    check_compiled(result, lane_tables)
    print(f"hgp32 lane {'XZ'[lane]}: {result.beats} beats per iteration, "
          f"{bp.iteration_cycles(result.beats)} cycles, {time.monotonic() - started:.1f} s, target {TARGET_BEATS}")
    assert result.beats <= TARGET_BEATS, f"{result.beats} beats, target {TARGET_BEATS}"


def test_refuses_what_it_cannot_schedule():
    checks = np.zeros((2, 12), dtype=np.uint8)
    checks[0, :9] = 1
    checks[1, 9:] = 1
    gens = np.ones((1, 12), dtype=np.uint8)
    lane = tables.LaneTables(n=12, gens=gens, checks=checks, gen_qubits=[], adjacency=[], check_gens=[],
                             qubit_checks=[])
    with pytest.raises(bp.ScheduleError):
        bp_schedule.compile_schedule(lane, 512)
    code, lane_tables = lane_of("hgp32", 0)
    with pytest.raises(bp.ScheduleError):
        bp_schedule.compile_schedule(lane_tables, 1024)
