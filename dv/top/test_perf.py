import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parent / "model", HERE.parent / "common"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import gsl_runner  # noqa: E402

SOURCES = gsl_runner.file_list("gsl_mem.f") + [HERE / "tb_pair.v"]

SLOTS_REASON = ("the completer holds 64 reads and 64 writes on m_axi, fewer than a 200-cycle memory "
                "needs at one request per flit time")


def run(testcase, seed):
    name = "top_layout0"
    gsl_runner.run(
        name,
        "tb_pair",
        SOURCES + gsl_runner.sva_sources(),
        "cocotb_perf",
        testcase=testcase,
        parameters={"COHERENT": 0, "LAYOUT": 0},
        seed=seed,
        test_dir=gsl_runner.BUILD / name / f"run_{testcase}_{seed}",
        extra_env={"GSL_LAYOUT": "0"},
    )


@pytest.mark.xfail(reason=SLOTS_REASON, strict=True)
def test_completer_reads():
    run("completer_reads", seed=71)


@pytest.mark.xfail(reason=SLOTS_REASON, strict=True)
def test_completer_writes():
    run("completer_writes", seed=73)
