import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parent / "model", HERE.parent / "common"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import gsl_runner  # noqa: E402

# The build is shared with the other top-level tests of the layout size.
SOURCES = gsl_runner.file_list("gsl_mem.f") + [HERE / "tb_pair.v"]
MODULE = "cocotb_time"
BUILD_NAME = "top_layout1"

# smallest K whose interval exceeds the round trip of each delay
K_FOR_DELAY = {8: 7, 100: 9, 1000: 12, 5000: 14}


def run(testcase, delay=100, ppm=100, seed=1, k=None, side="b", nak="crc"):
    k = K_FOR_DELAY[delay] if k is None else k
    tag = f"{testcase}_{delay}_{ppm:+d}_{side}_{nak}"
    gsl_runner.run(
        BUILD_NAME,
        "tb_pair",
        SOURCES + gsl_runner.sva_sources(),
        MODULE,
        testcase=testcase,
        parameters={"COHERENT": 0, "LAYOUT": 1},
        seed=seed,
        test_dir=gsl_runner.BUILD / BUILD_NAME / f"run_time_{tag}_{seed}",
        extra_env={"GSL_LAYOUT": "1", "GSL_DELAY": str(delay), "GSL_PPM": str(ppm), "GSL_K": str(k),
                   "GSL_SIDE": side, "GSL_NAK": nak, "GSL_TRACE": os.environ.get("GSL_TRACE", "0")},
    )


# AGREEMENT SPLIT
# make test runs both signs at 100 cycles and +100 ppm at 5,000, and make perf
# (GSL_PERF=1) the other sign at 5,000 and both at 1,000. A run at 5,000 cycles
# spends about 320,000 cycles in bring-up and the two start-up windows before
# its first checked exchange.
PERF = bool(os.environ.get("GSL_PERF"))
IN_TEST = pytest.mark.skipif(PERF, reason="run by make test")
IN_PERF = pytest.mark.skipif(not PERF, reason="run by make perf")


@pytest.mark.parametrize("delay, ppm", [
    pytest.param(100, 100, marks=IN_TEST),
    pytest.param(100, -100, marks=IN_TEST),
    pytest.param(1000, 100, marks=IN_PERF),
    pytest.param(1000, -100, marks=IN_PERF),
    pytest.param(5000, 100, marks=IN_TEST),
    pytest.param(5000, -100, marks=IN_PERF),
])
def test_sync_agreement(delay, ppm):
    run("sync_agreement", delay, ppm, seed=101 + delay + ppm)


def test_tsync_crc_replay():
    run("tsync_crc_replay", 100, 100, seed=401)


# The side that holds the time-sync flit (b request, a response) and how its NAK is made. At 16
# cycles the writes keep that side's flits nearly back to back with about 30 unacknowledged,
# where at 100 cycles they leave in bursts with gaps of over 100 cycles in which no flit can be
# faulted.
@pytest.mark.parametrize("side, nak, seed", [("b", "crc", 437), ("a", "crc", 439), ("b", "nak", 443)])
def test_tsync_nak_scheduled(side, nak, seed):
    run("tsync_nak_scheduled", 16, 100, seed=seed, k=8, side=side, nak=nak)


# at 8 cycles the 32-flit replay buffer of the layout size no longer limits the write rate
@pytest.mark.parametrize("delay", [8, 100])
def test_traffic_during_sync(delay):
    run("traffic_during_sync", delay, 100, seed=403)


# a is the root, b the endpoint
@pytest.mark.parametrize("side", ["a", "b"])
def test_link_reset_mid_exchange(side):
    run("link_reset_mid_exchange", 100, -100, seed=409, side=side)


@pytest.mark.parametrize("side", ["a", "b"])
def test_rst_one_side(side):
    run("rst_one_side", 100, 100, seed=419, side=side)


def test_lock_set_clear():
    run("lock_set_clear", 100, -100, seed=421)


def test_free_run():
    run("free_run", 100, 100, seed=431)
