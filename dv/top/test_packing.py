import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parent / "model", HERE.parent / "common", HERE.parent / "switch"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import gsl_cases  # noqa: E402
import gsl_runner  # noqa: E402

SOURCES = gsl_runner.file_list("gsl_mem.f") + [HERE / "tb_pair.v"]
MODULE = "cocotb_packing"

# The full-size completion and backpressure groups repeat those at the layout size and
# reach no other line or cover point, so make perf (GSL_PERF=1) runs them.
PERF = bool(os.environ.get("GSL_PERF"))
IN_PERF = pytest.mark.skipif(not PERF, reason="run by make perf")


def run_cases(group, cases, layout=1):
    # several cases, each at its own seed, in one simulation
    name = f"top_layout{layout}"
    gsl_cases.run(
        name,
        "tb_pair",
        SOURCES + gsl_runner.sva_sources(),
        MODULE,
        cases,
        test_dir=gsl_runner.BUILD / name / f"run_packing_{group}",
        parameters={"COHERENT": 0, "LAYOUT": layout},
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

def test_packing_and_replay():
    run_cases("packing_and_replay", {
        "packing_mix": 101,
        "unpack_positions": 107,
        "replay_mixed_flits": 109,
    })


def test_unpack_switch_mix():
    run_switch("unpack_switch_mix", seed=173)


# COMPLETIONS

def test_completions():
    run_cases("completions", {
        "completion_order": 113,
        "completion_timeouts": 139,
    })


# BACKPRESSURE AND RESET

def test_backpressure_and_reset():
    run_cases("backpressure_and_reset", {
        "backpressure_mix": 131,
        "link_reset_mixed": 137,
    })


# FULL SIZE

def test_packing_and_replay_full():
    run_cases("packing_and_replay_full", {
        "packing_mix": 103,
        "unpack_positions": 149,
        "replay_mixed_flits": 151,
    }, layout=0)


@IN_PERF
def test_completions_full():
    run_cases("completions_full", {
        "completion_order": 127,
        "completion_timeouts": 163,
    }, layout=0)


@IN_PERF
def test_backpressure_and_reset_full():
    run_cases("backpressure_and_reset_full", {
        "backpressure_mix": 167,
        "link_reset_mixed": 157,
    }, layout=0)
