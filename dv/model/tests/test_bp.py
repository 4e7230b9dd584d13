# Fixed-point BP model tests

import numpy as np
import pytest

from model import bp

# Floor of 31 * scale / 16, worked by hand for every scaling factor
SCALED_31 = [0, 1, 3, 5, 7, 9, 11, 13, 15, 17, 19, 21, 23, 25, 27, 29]


def single_check(slots, check=0, proc=0, beat=0, max_qubits=512):
    # One check, its edges on ports 0..3 of one beat (then the next), qubit q at slots[q]
    tables = bp.empty_tables(max_qubits)
    for q, slot in enumerate(slots):
        tables.placement[slot] = q
    reads = [(slot % bp.BANKS, slot // bp.BANKS) for slot in slots]
    beats = [reads[start:start + 4] for start in range(0, len(reads), 4)]
    for offset, chunk in enumerate(beats):
        tables.words[proc, beat + offset] = bp.schedule_word(
            chunk, check=check, first=offset == 0, last=offset == len(beats) - 1)
    tables.beats = beat + len(beats)
    return tables


def two_checks():
    # Qubit 0 in checks 0 and 1, qubit 1 only in check 0, qubit 2 only in check 1
    tables = bp.empty_tables(512)
    tables.placement[0] = 0
    tables.placement[32] = 1
    tables.placement[64] = 2
    tables.words[0, 0] = bp.schedule_word([(0, 0), (32, 0)], check=0, first=True, last=True)
    tables.words[0, 9] = bp.schedule_word([(0, 0), (64, 0)], check=1, first=True, last=True)
    tables.beats = 10
    return tables


@pytest.mark.parametrize("scale", range(16))
@pytest.mark.parametrize("y", [0, 1])
def test_scaling_rounds_down(scale, y):
    # Two edges of magnitude 31 take floor(31 * scale / 16) each
    tables = single_check([0, 32])
    result = bp.bp_run(tables, np.array([y]), 1, scale, 31)
    message = SCALED_31[scale]
    expected = 31 - message if y else 31 + message
    assert result.iterations_run == 1
    assert result.posteriors[[0, 32]].tolist() == [expected, expected]
    print(f"scale {scale} y {y}: posteriors {expected}")


def test_single_edge_takes_second_minimum_127():
    # With k = 1 the only edge gets m2 = min(31, scale * 127 >> 4)
    tables = single_check([5])
    assert bp.bp_run(tables, np.array([1]), 1, 12, 10).posteriors[5] == 10 - 31
    assert bp.bp_run(tables, np.array([0]), 1, 12, 10).posteriors[5] == 10 + 31
    # Scale 3 gives 127 * 3 >> 4 = 23, below the message limit
    assert bp.bp_run(tables, np.array([1]), 1, 3, 10).posteriors[5] == 10 - 23
    result = bp.bp_run(tables, np.array([1]), 1, 12, 10)
    assert result.seed == [0]


def test_posterior_and_message_saturation():
    # Prior 127 plus a message of 31 saturates at +127
    tables = single_check([0, 32, 64])
    result = bp.bp_run(tables, np.array([0]), 1, 15, 127)
    assert result.posteriors[[0, 32, 64]].tolist() == [127] * 3

    # Message magnitude stops at 31: 15 * 127 >> 4 = 119
    result = bp.bp_run(tables, np.array([1]), 1, 15, 127)
    assert result.posteriors[[0, 32, 64]].tolist() == [96] * 3

    # Second iteration: T = 96 + 31 = 127, the message of 31 is removed again
    result = bp.bp_run(tables, np.array([1]), 2, 15, 127)
    assert result.posteriors[[0, 32, 64]].tolist() == [96] * 3
    assert result.iterations_run == 2 and not result.converged


def test_negative_posterior_saturates_at_minus_127():
    # Qubit 0 in single-edge checks with y = 1, each adding -31 after the last write
    def chain(count):
        tables = bp.empty_tables(512)
        tables.placement[0] = 0
        for index in range(count):
            tables.words[index % 2, 9 * index] = bp.schedule_word([(0, 0)], check=index, first=True, last=True)
        tables.beats = 9 * count
        return tables

    # 127 * 8 >> 4 = 63, capped at 31, four times from 10
    assert bp.bp_run(chain(4), np.ones(4, np.uint8), 1, 8, 10).posteriors[0] == 10 - 124
    # A fifth check takes -145 to -127
    assert bp.bp_run(chain(5), np.ones(5, np.uint8), 1, 8, 10).posteriors[0] == -127
    # The second iteration removes -31 from -127 and adds it back, saturating again
    result = bp.bp_run(chain(5), np.ones(5, np.uint8), 2, 8, 10)
    assert result.posteriors[0] == -127 and result.seed == [0]


def test_two_checks_converge_in_the_second_iteration():
    # Worked by hand from the arithmetic rules, prior 10 and scale 16/16
    tables = two_checks()
    assert bp.check_tables(tables, 3, 2) is None
    result = bp.bp_run(tables, np.array([1, 1]), 8, 16, 10)
    assert (result.iterations_run, result.converged, result.fault) == (2, True, False)
    assert result.posteriors[[0, 32, 64]].tolist() == [-10, 10, 10]
    assert result.seed == [0]


def test_zero_syndrome_converges_in_the_first_iteration():
    tables = two_checks()
    result = bp.bp_run(tables, np.array([0, 0]), 8, 12, 10)
    assert (result.iterations_run, result.converged) == (1, True)
    assert result.seed == []


def test_reserve_cap_replays_fewer_iterations():
    tables = two_checks()
    result = bp.bp_run(tables, np.array([1, 1]), 8, 16, 10, max_iterations=1)
    assert (result.iterations_run, result.converged) == (1, False)
    assert result.posteriors[[0, 32, 64]].tolist() == [-10, 0, 10]
    assert result.seed == [0]
    result = bp.bp_run(tables, np.array([1, 1]), 8, 16, 10, max_iterations=0)
    assert (result.iterations_run, result.seed) == (0, [])


def test_no_bp_when_off():
    tables = two_checks()
    assert bp.bp_run(tables, np.array([1, 1]), 0, 16, 10).iterations_run == 0
    tables.beats = 0
    result = bp.bp_run(tables, np.array([1, 1]), 8, 16, 10)
    assert (result.iterations_run, result.fault, result.seed) == (0, False, [])


def test_iteration_count_limit():
    tables = single_check([0, 32, 64])
    result = bp.bp_run(tables, np.array([1]), 5, 12, 20)
    assert (result.iterations_run, result.converged) == (5, False)
    assert bp.bp_run(tables, np.array([1]), 16, 12, 20).iterations_run == 16


def test_pending_read_is_a_fault_the_loader_passes():
    # Check 1 reads slot 0 at beat 4, while the read of beat 0 is pending
    tables = two_checks()
    tables.words[0, 9] = 0
    tables.words[1, 4] = bp.schedule_word([(0, 0), (64, 0)], check=1, first=True, last=True)
    assert bp.check_tables(tables, 3, 2) is None
    assert bp.pending_fault(tables) == (4, 1, 0)
    result = bp.bp_run(tables, np.array([1, 1]), 8, 16, 10)
    assert (result.fault, result.iterations_run, result.seed) == (True, 0, [])

    # A read at exactly t' + D is still pending, one beat later it is not
    tables.words[1, 4] = 0
    tables.words[1, 8] = bp.schedule_word([(0, 0), (64, 0)], check=1, first=True, last=True)
    assert bp.pending_fault(tables) == (8, 1, 0)
    tables.words[1, 8] = 0
    tables.words[1, 9] = bp.schedule_word([(0, 0), (64, 0)], check=1, first=True, last=True)
    assert bp.pending_fault(tables) is None
    assert not bp.bp_run(tables, np.array([1, 1]), 8, 16, 10).fault


def test_batch_matches_single_runs():
    tables = two_checks()
    live = np.array([[1, 1], [0, 0], [1, 0], [0, 1]], dtype=np.uint8)
    batch = bp.bp_run_batch(tables, live, 8, 16, 10, max_iterations=np.array([8, 8, 1, 3]))
    for row in range(4):
        cap = [8, 8, 1, 3][row]
        single = bp.bp_run(tables, live[row], 8, 16, 10, max_iterations=cap)
        assert batch.iterations_run[row] == single.iterations_run
        assert batch.converged[row] == single.converged
        assert np.array_equal(batch.posteriors[row], single.posteriors)
        assert batch.seeds[row] == single.seed


# Loader rules

def loader_case():
    tables = two_checks()
    tables.placement[100] = 3
    return tables


def test_check_tables_placement():
    tables = loader_case()
    assert bp.check_tables(tables, 4, 2) is None
    tables.placement[300] = 1
    assert bp.check_tables(tables, 4, 2) == (bp.VIOLATION_PLACEMENT, bp.PLACEMENT_DUPLICATE, 300)
    tables = loader_case()
    tables.placement[100] = None
    assert bp.check_tables(tables, 4, 2) == (bp.VIOLATION_PLACEMENT, bp.PLACEMENT_MISSING, 3)
    tables = loader_case()
    tables.placement[200] = 4
    assert bp.check_tables(tables, 4, 2) == (bp.VIOLATION_QUBIT_INDEX, 0, 200)
    # A lane without BP is not checked
    tables.beats = 0
    assert bp.check_tables(tables, 4, 2) is None


def schedule_violation(tables):
    found = bp.check_tables(tables, 4, 2)
    assert found is not None and found[0] == bp.VIOLATION_SCHEDULE
    return found[1], found[2]


def test_check_tables_schedule_rules():
    word = bp.schedule_word
    entry = bp.MAX_BEATS

    # Two processors name one bank in one beat, charged to the higher one
    tables = loader_case()
    tables.words[3, 0] = word([(0, 1)], check=1, first=True, last=True)
    assert schedule_violation(tables) == (bp.SCHEDULE_BANK, 3 * entry)

    # A read outside a check
    tables = loader_case()
    tables.words[2, 5] = word([(40, 0)])
    assert schedule_violation(tables) == (bp.SCHEDULE_OUTSIDE, 2 * entry + 5)

    # A first while a check is open
    tables = loader_case()
    tables.words[4, 1] = word([(1, 0)], check=0, first=True)
    tables.words[4, 2] = word([(2, 0)], check=1, first=True, last=True)
    assert schedule_violation(tables) == (bp.SCHEDULE_FIRST_OPEN, 4 * entry + 2)

    # A last with no open check
    tables = loader_case()
    tables.words[4, 3] = word(last=True)
    assert schedule_violation(tables) == (bp.SCHEDULE_LAST_CLOSED, 4 * entry + 3)

    # A read four beats after the first
    tables = loader_case()
    tables.words[5, 1] = word([(1, 0)], check=0, first=True)
    tables.words[5, 5] = word([(2, 0)], last=True)
    assert schedule_violation(tables) == (bp.SCHEDULE_SPAN, 5 * entry + 5)
    tables.words[5, 5] = 0
    tables.words[5, 4] = word([(2, 0)], last=True)
    assert bp.check_tables(tables, 4, 2) is None

    # Nine edges
    tables = loader_case()
    tables.words[6, 1] = word([(1, 0), (33, 0), (65, 0), (97, 0)], check=0, first=True)
    tables.words[6, 2] = word([(2, 0), (34, 0), (66, 0), (98, 0)])
    tables.words[6, 3] = word([(3, 0)], last=True)
    assert schedule_violation(tables) == (bp.SCHEDULE_EDGES, 6 * entry + 3)

    # Sixty-five checks on one processor
    tables = loader_case()
    tables.beats = 70
    for beat in range(65):
        tables.words[7, beat] = word([(1 + beat % 30, 0)], check=0, first=True, last=True)
    assert schedule_violation(tables) == (bp.SCHEDULE_CHECKS, 7 * entry + 64)

    # A check with no edge
    tables = loader_case()
    tables.words[8, 2] = word(check=0, first=True, last=True)
    assert schedule_violation(tables) == (bp.SCHEDULE_EMPTY, 8 * entry + 2)

    # A check still open after the last beat
    tables = loader_case()
    tables.words[9, 9] = word([(3, 0)], check=0, first=True)
    assert schedule_violation(tables) == (bp.SCHEDULE_OPEN_END, 9 * entry + 9)

    # A row outside the store, found on arrival
    tables = loader_case()
    tables.words[10, 2] = word([(3, 4)], check=0, first=True, last=True)
    assert schedule_violation(tables) == (bp.SCHEDULE_ROW, 10 * entry + 2)

    # A check index at or above the geometry, found on arrival
    tables = loader_case()
    tables.words[10, 2] = word([(3, 0)], check=2, first=True, last=True)
    assert bp.check_tables(tables, 4, 2) == (bp.VIOLATION_CHECK_INDEX, 0, 10 * entry + 2)


@pytest.mark.parametrize("max_gens, limit", [(1024, 64), (512, 32), (384, 32), (256, 16), (200, 16), (128, 8),
                                              (64, 8), (1, 8)])
def test_proc_checks(max_gens, limit):
    assert bp.proc_checks(max_gens) == limit


@pytest.mark.parametrize("max_gens", [64, 256, 1024])
def test_check_tables_check_limit(max_gens):
    word = bp.schedule_word
    limit = bp.proc_checks(max_gens)
    tables = loader_case()
    tables.beats = limit + 2
    for beat in range(limit):
        tables.words[7, beat] = word([(1 + beat % 30, 0)], check=0, first=True, last=True)
    assert bp.check_tables(tables, 4, 2, max_gens=max_gens) is None
    tables.words[7, limit] = word([(1, 0)], check=1, first=True, last=True)
    found = bp.check_tables(tables, 4, 2, max_gens=max_gens)
    assert found == (bp.VIOLATION_SCHEDULE, bp.SCHEDULE_CHECKS, 7 * bp.MAX_BEATS + limit)
    assert bp.check_tables(tables, 4, 2, max_gens=2 * max_gens + 32 * 8) is None


def test_check_tables_walk_order():
    word = bp.schedule_word
    entry = bp.MAX_BEATS

    # Beats ascending before processors
    tables = loader_case()
    tables.words[2, 5] = word([(40, 0)])
    tables.words[9, 3] = word(last=True)
    assert schedule_violation(tables) == (bp.SCHEDULE_LAST_CLOSED, 9 * entry + 3)

    # One word breaking several rules reports the lowest detail
    tables = loader_case()
    tables.words[4, 8] = word([(1, 0)], check=0, first=True)
    tables.words[4, 9] = word([(0, 1)], check=1, first=True, last=True)
    assert schedule_violation(tables) == (bp.SCHEDULE_BANK, 4 * entry + 9)
    tables.words[4, 9] = word([(5, 0)], check=1, first=True, last=True)
    assert schedule_violation(tables) == (bp.SCHEDULE_FIRST_OPEN, 4 * entry + 9)

    # Placement before schedule
    tables.placement[300] = 1
    assert bp.check_tables(tables, 4, 2)[0] == bp.VIOLATION_PLACEMENT
