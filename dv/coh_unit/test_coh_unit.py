import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parent
for folder in (HERE, DV / "coh", DV / "top", DV / "model", DV / "common"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import gsl_runner  # noqa: E402

# The pair build of the coherence tests, so these cases add no model build of their own.
BUILD_NAME = "coh11_layout1"
SOURCES = gsl_runner.file_list("gsl_coh.f") + [DV / "coh" / "tb_pair_coh.v"]


def run(testcase, seed):
    gsl_runner.run(
        BUILD_NAME,
        "tb_pair_coh",
        SOURCES + gsl_runner.sva_sources(),
        "cocotb_coh_unit",
        testcase=testcase,
        parameters={"COHERENT": 1, "COHERENT_B": 1, "LAYOUT": 1},
        seed=seed,
        test_dir=gsl_runner.BUILD / BUILD_NAME / f"run_unit_{testcase}_{seed}",
        extra_env={"GSL_LAYOUT": "1", "GSL_COHERENT": "1", "GSL_COHERENT_B": "1"},
    )


def test_latency():
    run("latency", 1)


def test_order():
    run("order", 2)


def test_link_reset_drops():
    run("link_reset_drops", 3)


def test_full_rate():
    run("full_rate", 4)
