import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parent / "common"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import gsl_runner  # noqa: E402

SOURCES = gsl_runner.file_list("gsl_coh.f") + [HERE / "tb_coh_unit.v"]


def run(testcase, seed):
    gsl_runner.run(
        "coh_unit",
        "tb_coh_unit",
        SOURCES + gsl_runner.sva_sources(),
        "cocotb_coh_unit",
        testcase=testcase,
        parameters={"LAYOUT": 1, "DELAY": 8},
        seed=seed,
        test_dir=gsl_runner.BUILD / "coh_unit" / f"run_{testcase}_{seed}",
        extra_env={"GSL_SEED": str(seed)},
    )


def test_latency():
    run("latency", 1)


def test_order():
    run("order", 2)


def test_link_reset_drops():
    run("link_reset_drops", 3)


def test_full_rate():
    run("full_rate", 4)
