import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parent / "model", HERE.parent / "common"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import gsl_cases  # noqa: E402
import gsl_runner  # noqa: E402

SOURCES = gsl_runner.file_list("gsl_mem.f") + [HERE / "tb_pair.v"]
MODULE = "cocotb_top"
PERF = bool(os.environ.get("GSL_PERF"))
IN_TEST = pytest.mark.skipif(PERF, reason="run by make test")
IN_PERF = pytest.mark.skipif(not PERF, reason="run by make perf")


def run(testcase, layout=1, seed=1):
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


def run_cases(group, cases, layout=1, extra_env=None):
    # several cases, each at its own seed, in one simulation
    name = f"top_layout{layout}"
    gsl_cases.run(
        name,
        "tb_pair",
        SOURCES + gsl_runner.sva_sources(),
        MODULE,
        cases,
        test_dir=gsl_runner.BUILD / name / f"run_top_{group}",
        parameters={"COHERENT": 0, "LAYOUT": layout},
        extra_env={"GSL_LAYOUT": str(layout), **(extra_env or {})},
    )


# BRING-UP AND REGISTERS

def test_bring_up():
    run("bring_up")


def test_peer_cap():
    run("peer_cap")


def test_peer_cap_features():
    run("peer_cap_features")


# TRAFFIC

def test_directed():
    run("directed")


# make test runs seed 1 and make perf (GSL_PERF=1) seed 2, which reaches no other line
# or cover point
@pytest.mark.parametrize("seed", [pytest.param(1, marks=IN_TEST), pytest.param(2, marks=IN_PERF)])
def test_random_traffic(seed):
    run("random_traffic", seed=seed)


def test_latency_figures():
    run("latency_figures", seed=3)


def test_local_errors_and_atomics():
    run_cases("local_errors_and_atomics", {
        "local_errors": 1,
        "atomics": 79,
        "atomics_mixed": 83,
    })


# LINK LAYER

def test_link_layer():
    run_cases("link_layer", {
        "replay_under_load": 5,
        "crc_on_credit_unit": 1,
        "mgt_poison_unknown": 1,
    })


def test_seq_wrap_mid_replay():
    run("seq_wrap_mid_replay", seed=7)


def test_throughput():
    run("throughput", layout=0, seed=11)


def test_clock_ppm():
    run("clock_ppm", seed=13)


# RESETS AND TIMEOUTS

def test_resets_and_timeouts():
    run_cases("resets_and_timeouts", {
        "tag_exhaustion": 1,
        "rst_one_side": 19,
        "link_reset_one_side": 23,
        "tag_timeout": 1,
        "reset_prepare": 29,
    })


def test_full_size():
    run_cases("full_size", {
        "atomic_hazard_full": 89,
        "link_reset_all_tags": 17,
    }, layout=0)


# PROTOCOL MODEL COUNTEREXAMPLES

def test_protocol_model_counterexamples():
    run_cases("protocol_model_counterexamples", {
        "ce1_stale_init": 31,
        "ce2_lost_closing_init": 37,
        "ce3_lost_credit_return": 41,
    })


# DESIGN REVIEW CASES

def test_design_review_cases():
    run_cases("design_review_cases", {
        "credit_starved_reads": 43,
        "crc_error_on_completion_data": 47,
        "link_reset_mid_write": 53,
        "read_interleaved_memory": 59,
        "two_link_resets_slow_read": 61,
        "credit_overreturn": 67,
    })


