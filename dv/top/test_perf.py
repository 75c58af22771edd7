import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parent / "model", HERE.parent / "common"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import gsl_runner  # noqa: E402

SOURCES = gsl_runner.file_list("gsl_mem.f") + [HERE / "tb_pair.v"]

READS_REASON = ("with reads both ways each direction carries one side's RD_S and the other side's CPL_D "
                "rows, and one completer gets 0.873 requests per flit time while the other gets 0.917")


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


@pytest.mark.xfail(reason=READS_REASON, strict=True)
def test_completer_reads():
    run("completer_reads", seed=71)


def test_completer_writes():
    run("completer_writes", seed=73)
