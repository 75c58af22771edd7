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


@pytest.mark.parametrize("delay,ppm,k", [
    (100, 100, 11),
    (1000, -100, 12),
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
