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

@pytest.mark.xfail(reason="two-way 256-byte reads measure 0.910 and 0.871 of flit bandwidth: a CPL_D "
                          "(33 units) and a RD_S (1 unit) per request pair fill the 30.9 units of an "
                          "average flit on one direction, so completions wait in the calendar", strict=True)
def test_read_rate():
    run("read_rate", layout=0, seed=71)


def test_write_rate():
    run("write_rate", layout=0, seed=73)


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
