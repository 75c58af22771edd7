import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parent / "model", HERE.parent / "common"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import gsl_runner  # noqa: E402

SOURCES = gsl_runner.file_list("gsl_mem.f") + [HERE / "tb_xfr.v"]
PARAMETERS = {"COHERENT": 0, "REPLAY_DEPTH": 32, "ING_DEPTH": 32}


def run(testcase, seed):
    gsl_runner.run(
        "xfr",
        "tb_xfr",
        SOURCES + gsl_runner.sva_sources(),
        "cocotb_xfr",
        testcase=testcase,
        parameters=PARAMETERS,
        seed=seed,
        test_dir=gsl_runner.BUILD / "xfr" / f"run_{testcase}_{seed}",
        extra_env={"GSL_REPLAY_DEPTH": "32", "GSL_ING_DEPTH": "32"},
    )


def test_packed_mix():
    run("packed_mix", 1)


def test_packed_mix_second_seed():
    run("packed_mix", 2)


def test_sparse_mix():
    run("sparse_mix", 3)


def test_stop_gap_replay_limit():
    run("stop_gap_replay_limit", 4)


def test_few_credits():
    run("few_credits", 5)


def test_receiver_cap_errors():
    run("receiver_cap_errors", 6)
