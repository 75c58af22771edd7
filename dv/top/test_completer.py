import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parent / "model", HERE.parent / "common"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import gsl_runner  # noqa: E402

SOURCES = gsl_runner.file_list("gsl_mem.f") + [HERE / "tb_pair.v"]
MODULE = "cocotb_completer"


def run(testcase, layout=1, seed=1):
    # The build is shared with the other top-level tests of the same size.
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


# SUSTAINED RATE AT 200 CYCLES OF MEMORY LATENCY

RATE_SEEDS = [71, 73, 75, 77, 79]
# Every seed runs in make perf (GSL_PERF=1). make test measures the same
# completer rates at seed 71 in the completer rate cases, at 40 cycles of link
# delay rather than 150.
PERF = bool(os.environ.get("GSL_PERF"))
IN_PERF = pytest.mark.skipif(not PERF, reason="run by make perf")
LOCAL = "2% coherent-flagged requests complete locally, each taking the s_axi slot of one flit"
WRITE_RATE_SHORT = {
    71: f"two-way writes 0.8995 b->a (5,397 in 6,000 flit times) and 0.901 a->b: {LOCAL}",
    77: f"two-way writes 0.8998 b->a (5,399 in 6,000 flit times) and 0.900 a->b: {LOCAL}",
    79: f"two-way writes 0.901 b->a and 0.8997 a->b (5,398 in 6,000 flit times): {LOCAL}",
}


def rate_seeds(short=None):
    short = short or {}
    params = []
    for seed in RATE_SEEDS:
        marks = [IN_PERF]
        if seed in short:
            marks.append(pytest.mark.xfail(reason=short[seed], strict=True))
        params.append(pytest.param(seed, marks=marks))
    return params


@pytest.mark.parametrize("seed", rate_seeds())
def test_read_rate(seed):
    run("read_rate", layout=0, seed=seed)


@pytest.mark.parametrize("seed", rate_seeds(WRITE_RATE_SHORT))
def test_write_rate(seed):
    run("write_rate", layout=0, seed=seed)


# RESPONSE LIFETIME

def test_resp_lifetime_bound():
    run("resp_lifetime_bound", seed=79)


# ATOMIC OPERANDS

def test_atomic_operands():
    run("atomic_operands", seed=83)


# REGISTERS

def test_register_write_back():
    run("register_write_back", seed=89)


# REQUEST FORMS

def test_request_forms():
    run("request_forms", seed=97)
