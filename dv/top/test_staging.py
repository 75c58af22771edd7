import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parent / "model", HERE.parent / "common"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import gsl_runner  # noqa: E402

SOURCES = gsl_runner.file_list("gsl_mem.f") + [HERE / "tb_pair.v"]
MODULE = "cocotb_staging"


def run(testcase, layout=1, seed=1):
    name = f"top_layout{layout}"
    test_dir = gsl_runner.BUILD / name / f"run_{testcase}_{seed}"
    gsl_runner.run(
        name,
        "tb_pair",
        SOURCES + gsl_runner.sva_sources(),
        MODULE,
        testcase=testcase,
        parameters={"COHERENT": 0, "LAYOUT": layout},
        seed=seed,
        test_dir=test_dir,
        extra_env={"GSL_LAYOUT": str(layout)},
    )


def test_short_writes_steady_peer():
    run("short_writes_steady_peer", seed=97)


def test_short_writes_stalled_peer():
    run("short_writes_stalled_peer", seed=97)
