import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parent / "model", HERE.parent / "common", HERE.parent / "switch"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import gsl_runner  # noqa: E402

SOURCES = gsl_runner.file_list("gsl_mem.f") + [HERE / "tb_pair.v"]
MODULE = "cocotb_packing"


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


def run_switch(testcase, seed):
    # The build is shared with the switch tests.
    name = "switch_layout1"
    gsl_runner.run(
        name,
        "tb_switch",
        gsl_runner.file_list("gsl_mem.f") + [HERE.parent / "switch" / "tb_switch.v"] + gsl_runner.sva_sources(),
        "cocotb_packing_switch",
        testcase=testcase,
        parameters={"COHERENT": 0, "LAYOUT": 1},
        seed=seed,
        test_dir=gsl_runner.BUILD / name / f"run_{testcase}_{seed}",
        extra_env={"GSL_LAYOUT": "1"},
    )


# PACKING AND UNPACKING

def test_packing_mix():
    run("packing_mix", seed=101)


def test_packing_mix_full():
    run("packing_mix", layout=0, seed=103)


def test_unpack_positions():
    run("unpack_positions", seed=107)


def test_replay_mixed_flits():
    run("replay_mixed_flits", seed=109)


def test_unpack_switch_mix():
    run_switch("unpack_switch_mix", seed=173)


# COMPLETIONS

def test_completion_order():
    run("completion_order", seed=113)


def test_completion_order_full():
    run("completion_order", layout=0, seed=127)


def test_completion_timeouts():
    run("completion_timeouts", seed=139)


# FULL SIZE

def test_unpack_positions_full():
    run("unpack_positions", layout=0, seed=149)


def test_replay_mixed_flits_full():
    run("replay_mixed_flits", layout=0, seed=151)


def test_link_reset_mixed_full():
    run("link_reset_mixed", layout=0, seed=157)


def test_completion_timeouts_full():
    run("completion_timeouts", layout=0, seed=163)


def test_backpressure_mix_full():
    run("backpressure_mix", layout=0, seed=167)


# BACKPRESSURE AND RESET

def test_backpressure_mix():
    run("backpressure_mix", seed=131)


def test_link_reset_mixed():
    run("link_reset_mixed", seed=137)
