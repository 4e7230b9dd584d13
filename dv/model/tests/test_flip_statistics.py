# Flip count statistics on the 1,600-qubit code

import time

import numpy as np

from model import block, codes, errors, ssf

ROUNDS = 300
ERROR_RATE = 0.005
SEED = 1600
# Flip count that the architecture's case 1 budget assumes for the slower lane
BUDGET_FLIPS_P99 = 16


def nearest_rank(values, percent):
    return int(np.percentile(values, percent, method="inverted_cdf"))


def test_flips_per_round_hgp32():
    code = codes.named_code("hgp32")
    model = block.BlockModel(2048, 1024, 24)
    model.load_code(code)
    rng = np.random.default_rng(SEED)
    data = [np.zeros(code.n, np.uint8), np.zeros(code.n, np.uint8)]
    flips = np.zeros((ROUNDS, 2), dtype=np.int64)
    start_weights = np.zeros((ROUNDS, 2), dtype=np.int64)
    end_weights = np.zeros((ROUNDS, 2), dtype=np.int64)
    stops = {}
    started = time.monotonic()

    for number in range(ROUNDS):
        # Add fresh data errors, which persist in the data
        for lane in (0, 1):
            data[lane] ^= errors.iid_errors(code.n, ERROR_RATE, rng)
        beats = model.syndrome_beats(*errors.measured_syndromes(code, data[0], data[1]))
        prediction = model.predict(beats, 0, {"flip_cap": 1024, "deadline": 1000})
        assert prediction.kind == block.KIND_DECODE and prediction.number == number

        # Check each lane's plan
        for lane in (0, 1):
            plan = prediction.lanes[lane].plan
            weight = plan.start_weight
            for k, commit in enumerate(plan.commits, start=1):
                assert commit.gain > 0 and plan.weight_at(k) == weight - commit.gain
                weight = plan.weight_at(k)
            assert plan.flips <= plan.start_weight
            assert plan.stop in (ssf.STOP_ZERO, ssf.STOP_CONVERGED)
            flips[number, lane] = plan.flips
            start_weights[number, lane] = plan.start_weight
            end_weights[number, lane] = weight
            stops[ssf.STOP_NAMES[plan.stop]] = stops.get(ssf.STOP_NAMES[plan.stop], 0) + 1
        model.apply(prediction)

        # Check the frame against the measurement
        for lane in (0, 1):
            live = prediction.measured[lane] ^ errors.syndrome(model.lane_checks(lane), model.frame[lane])
            assert np.array_equal(live, prediction.lanes[lane].plan.live_at(int(flips[number, lane])))
        if number % 50 == 49:
            print(f"round {number + 1}/{ROUNDS}: mean flips X {flips[:number + 1, 0].mean():.2f} "
                  f"Z {flips[:number + 1, 1].mean():.2f}, syndrome weight left X {end_weights[number, 0]} "
                  f"Z {end_weights[number, 1]}, {time.monotonic() - started:.1f} s", flush=True)

    elapsed = time.monotonic() - started
    slower = flips.max(axis=1)
    residual = [int((data[lane] ^ model.frame[lane]).sum()) for lane in (0, 1)]
    print(f"hgp32, p = {ERROR_RATE}, {ROUNDS} rounds, seed {SEED}, {elapsed:.1f} s")
    for name, values in (("X lane", flips[:, 0]), ("Z lane", flips[:, 1]), ("slower lane", slower)):
        print(f"  {name:12s} flips: mean {values.mean():.2f}, 99th percentile {nearest_rank(values, 99)}, "
              f"max {values.max()}")
    print(f"  start weight: mean {start_weights.mean():.2f}, max {start_weights.max()}")
    print(f"  end weight: mean {end_weights.mean():.2f}, max {end_weights.max()}, "
          f"lane rounds ending nonzero {int((end_weights > 0).sum())} of {2 * ROUNDS}")
    print(f"  stops {stops}")
    print(f"  residual weight after the last round: X {residual[0]}, Z {residual[1]}")
    verdict = "within" if nearest_rank(slower, 99) <= BUDGET_FLIPS_P99 else "above"
    print(f"  slower-lane 99th percentile {nearest_rank(slower, 99)} is {verdict} the budget's {BUDGET_FLIPS_P99}")
    assert elapsed < 60
