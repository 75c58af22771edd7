import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parent / "top", HERE.parent / "model", HERE.parent / "common"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import gsl_runner  # noqa: E402

SOURCES = gsl_runner.file_list("gsl_mem.f") + [HERE.parent / "top" / "tb_pair.v"]


LONG = pytest.mark.skipif(not os.environ.get("GSL_LONG"),
                          reason="about 13 minutes of simulation at K 14; run with GSL_LONG=1")

# The pair cases of the agreement figure check the same exchanges on the wire.
# make test keeps the shortest interval for 100 cycles each way (K 9), and make
# perf (GSL_PERF=1) runs 1,000 cycles at K 12.
PERF = bool(os.environ.get("GSL_PERF"))
IN_TEST = pytest.mark.skipif(PERF, reason="run by make test")
IN_PERF = pytest.mark.skipif(not PERF, reason="run by make perf")


@pytest.mark.parametrize("delay,ppm,k", [
    pytest.param(100, 100, 9, marks=IN_TEST),
    pytest.param(1000, -100, 12, marks=IN_PERF),
    pytest.param(5000, 100, 14, marks=LONG),
])
def test_agreement(delay, ppm, k):
    gsl_runner.run(
        "top_layout1",
        "tb_pair",
        SOURCES + gsl_runner.sva_sources(),
        "cocotb_tsync",
        testcase="agreement",
        parameters={"COHERENT": 0, "LAYOUT": 1},
        test_dir=gsl_runner.BUILD / "top_layout1" / f"run_tsync_{delay}_{ppm}",
        extra_env={"TSYNC_DELAY": str(delay), "TSYNC_PPM": str(ppm), "TSYNC_K": str(k),
                   "GSL_LAYOUT": "1"},
    )


def test_second_message():
    gsl_runner.run(
        "top_layout1",
        "tb_pair",
        SOURCES + gsl_runner.sva_sources(),
        "cocotb_tsync",
        testcase="second_message",
        parameters={"COHERENT": 0, "LAYOUT": 1},
        test_dir=gsl_runner.BUILD / "top_layout1" / "run_tsync_second",
        extra_env={"GSL_LAYOUT": "1"},
    )
