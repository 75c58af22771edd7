import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parent / "top", HERE.parent / "model", HERE.parent / "common"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import gsl_runner  # noqa: E402

MODULE = "cocotb_coh_mixed"


def run(testcase, seed, layout=1):
    # same build as test_coh.py, so the two share one Verilator model
    name = f"coh11_layout{layout}"
    sources = gsl_runner.file_list("gsl_coh.f") + [HERE / "tb_pair_coh.v"] + gsl_runner.sva_sources()
    gsl_runner.run(
        name,
        "tb_pair_coh",
        sources,
        MODULE,
        testcase=testcase,
        parameters={"COHERENT": 1, "COHERENT_B": 1, "LAYOUT": layout},
        seed=seed,
        test_dir=gsl_runner.BUILD / name / f"run_{testcase}_{seed}",
        extra_env={"GSL_LAYOUT": str(layout), "GSL_COHERENT": "1", "GSL_COHERENT_B": "1"},
    )


@pytest.mark.parametrize("seed", [47, 48])
def test_coh_mixed_backpressure(seed):
    run("coh_mixed_backpressure", seed=seed)


def test_rst_root_held():
    run("rst_root_held", seed=53)


def test_rstprep_coh_held():
    run("rstprep_coh_held", seed=59)


def test_rst_endpoint_inflight():
    run("rst_endpoint_inflight", seed=61)
