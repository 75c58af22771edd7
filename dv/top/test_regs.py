import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parent / "model", HERE.parent / "common"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import gsl_runner  # noqa: E402

MODULE = "cocotb_regs"


def run(testcase, coherent=0, layout=1, seed=1):
    # the memory build shares its build folder with the other top-level tests
    name = f"top_coh_layout{layout}" if coherent else f"top_layout{layout}"
    file_list = "gsl_coh.f" if coherent else "gsl_mem.f"
    sources = gsl_runner.file_list(file_list) + [HERE / "tb_pair.v"] + gsl_runner.sva_sources()
    gsl_runner.run(
        name,
        "tb_pair",
        sources,
        MODULE,
        testcase=testcase,
        parameters={"COHERENT": coherent, "LAYOUT": layout},
        seed=seed,
        test_dir=gsl_runner.BUILD / name / f"run_{testcase}_{seed}",
        extra_env={"GSL_LAYOUT": str(layout), "GSL_COHERENT": str(coherent)},
    )


BUILDS = [
    pytest.param(0, 1, id="mem"),
    pytest.param(1, 1, id="coh"),
]


@pytest.mark.parametrize("coherent,layout", BUILDS)
def test_register_fields(coherent, layout):
    run("register_fields", coherent, layout, seed=71)


def test_register_fields_full_size():
    run("register_fields", 0, 0, seed=73)


@pytest.mark.parametrize("coherent,layout", BUILDS)
def test_first_cycle_after_rst(coherent, layout):
    run("first_cycle_after_rst", coherent, layout, seed=79)


@pytest.mark.parametrize("coherent,layout", BUILDS)
def test_error_status(coherent, layout):
    run("error_status", coherent, layout, seed=83)
