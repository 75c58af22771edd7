import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parent / "top", HERE.parent / "model", HERE.parent / "common"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import gsl_runner  # noqa: E402

MODULE = "cocotb_coh"


def run(testcase, layout=1, seed=1, coherent=1, coherent_b=None):
    coherent_b = coherent if coherent_b is None else coherent_b
    file_list = "gsl_coh.f" if coherent or coherent_b else "gsl_mem.f"
    name = f"coh{coherent}{coherent_b}_layout{layout}"
    sources = gsl_runner.file_list(file_list) + [HERE / "tb_pair_coh.v"] + gsl_runner.sva_sources()
    gsl_runner.run(
        name,
        "tb_pair_coh",
        sources,
        MODULE,
        testcase=testcase,
        parameters={"COHERENT": coherent, "COHERENT_B": coherent_b, "LAYOUT": layout},
        seed=seed,
        test_dir=gsl_runner.BUILD / name / f"run_{testcase}_{seed}",
        extra_env={"GSL_LAYOUT": str(layout), "GSL_COHERENT": str(coherent), "GSL_COHERENT_B": str(coherent_b)},
    )


# MEMORY BUILD

def test_memory_build_port():
    run("memory_build_port", coherent=1, coherent_b=0, seed=3)


def test_memory_build_peer():
    run("memory_build_peer", coherent=1, coherent_b=0, seed=43)


# TRAFFIC

@pytest.mark.parametrize("seed", [1, 2])
def test_coh_random(seed):
    run("coh_random", seed=seed)


def test_coh_latency():
    run("coh_latency", seed=5)


# CORNER CASES

def test_crc_go_credit():
    run("crc_go_credit", seed=7)


def test_snoop_behind_go_no_credit():
    run("snoop_behind_go_no_credit", seed=11)


def test_snoop_deadlock_320():
    run("snoop_deadlock_320", seed=13)


@pytest.mark.parametrize("layout", [1, 0])
def test_go_tracker_full(layout):
    run("go_tracker_full", layout=layout, seed=17)


# RESETS

def test_link_reset_coh():
    run("link_reset_coh", seed=19)


def test_rst_one_side_coh():
    run("rst_one_side_coh", seed=23)


# PROTOCOL MODEL COUNTEREXAMPLES

def test_ce7_snoops_req_credits():
    run("ce7_snoops_req_credits", seed=29)


def test_ce8_snoop_overtakes_go():
    run("ce8_snoop_overtakes_go", seed=31)


def test_coh_full_rate():
    run("coh_full_rate", seed=37)


def test_dr04_snoop_behind_70_gos():
    run("dr04_snoop_behind_70_gos", layout=0, seed=41)
