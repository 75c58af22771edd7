import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parent / "model", HERE.parent / "common"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import gsl_cases  # noqa: E402
import gsl_runner  # noqa: E402

SOURCES = gsl_runner.file_list("gsl_mem.f") + [HERE / "tb_pair.v"]
MODULE = "cocotb_staging"


def run_cases(group, cases, layout=1, extra_env=None):
    # several cases, each at its own seed, in one simulation
    name = f"top_layout{layout}"
    gsl_cases.run(
        name,
        "tb_pair",
        SOURCES + gsl_runner.sva_sources(),
        MODULE,
        cases,
        test_dir=gsl_runner.BUILD / name / f"run_staging_{group}",
        parameters={"COHERENT": 0, "LAYOUT": layout},
        extra_env={"GSL_LAYOUT": str(layout), **(extra_env or {})},
    )


def test_staging():
    run_cases("staging", {
        "short_writes_steady_peer": 97,
        "short_writes_stalled_peer": 97,
    })


