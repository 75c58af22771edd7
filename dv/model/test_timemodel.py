import random
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

import gsl_timemodel as tm  # noqa: E402

DELAYS = (100, 300, 1000, 2500, 5000)
TARGET_CYCLES = 1.0


@pytest.mark.parametrize("ppm", [100, -100])
@pytest.mark.parametrize("delay", DELAYS)
def test_agreement_grid(delay, ppm):
    for phase_index in range(8):
        phase = (tm.NOMINAL_PERIOD_FS * phase_index) // 8 + 211
        for seed in (1, 2, 3):
            worst, endpoint = tm.run_case(delay, ppm, phase, seed=seed)
            assert worst < TARGET_CYCLES, (delay, ppm, phase, seed, worst)
            assert endpoint.locked


def test_agreement_random():
    rng = random.Random(7)
    worst = 0.0
    for seed in range(300):
        delay = rng.randint(100, 5000)
        ppm = rng.choice([100, -100, rng.randint(-100, 100)])
        phase = rng.randrange(tm.NOMINAL_PERIOD_FS)
        timing = tm.LinkTiming(delay_cycles=delay, root_turn=rng.randint(40, 70),
                               apply_lag=rng.randint(40, 60))
        value, _ = tm.run_case(delay, ppm, phase, seed=seed, timing=timing)
        worst = max(worst, value)
    assert worst < TARGET_CYCLES, worst


def test_rate_converges():
    _, endpoint = tm.run_case(5000, 100, 0, seed=4, exchanges=40)
    # the endpoint clock is slow, so it must add more per cycle
    expected = tm.DEFAULT_INCR * 1_000_100 / 1_000_000
    assert abs(endpoint.incr - expected) < 2e-6 * tm.DEFAULT_INCR


def test_one_interval_baseline_misses():
    # Rate over a single interval (J = 0) leaves too much drift, which is why
    # the baseline is longer than the interval.
    table = tm.sweep(tm.SyncConfig(k=14, j=0), delays=(5000,), phases=8, seeds=(1, 2, 3))
    assert max(table.values()) > 0.9
