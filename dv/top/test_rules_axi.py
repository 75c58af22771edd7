import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parent / "model", HERE.parent / "common"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import gsl_cases  # noqa: E402
import gsl_runner  # noqa: E402

SOURCES = gsl_runner.file_list("gsl_mem.f") + [HERE / "tb_pair.v"]
MODULE = "cocotb_rules_axi"


def run(testcase, seed, layout=1):
    # same builds as the other top-level tests
    name = f"top_layout{layout}"
    gsl_runner.run(
        name,
        "tb_pair",
        SOURCES + gsl_runner.sva_sources(),
        MODULE,
        testcase=testcase,
        parameters={"COHERENT": 0, "LAYOUT": layout},
        seed=seed,
        test_dir=gsl_runner.BUILD / name / f"run_rules_{testcase}_{seed}",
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
        test_dir=gsl_runner.BUILD / name / f"run_axi_{group}",
        parameters={"COHERENT": 0, "LAYOUT": layout},
        extra_env={"GSL_LAYOUT": str(layout), **(extra_env or {})},
    )


# BURST SHAPES

def test_burst_shapes():
    run_cases("burst_shapes", {
        "incr_edges": 601,
        "wrap_edges": 603,
        "local_edges": 605,
        "attributes_ignored": 607,
    })


# HANDSHAKES AND BACKPRESSURE

def test_handshakes_and_backpressure():
    run_cases("handshakes_and_backpressure", {
        "handshakes_held": 609,
        "m_axi_held_low": 611,
    })


# MEMORY RESPONSES

def test_memory_responses():
    run_cases("memory_responses", {
        "reads_reordered": 613,
        "writes_reordered": 615,
        "reordered_mix": 623,
        "dead_responses_reordered": 627,
        "slots_fill": 617,
    })


def test_slots_full_size():
    run("slots_full_size", seed=625, layout=0)


# STALLS ON ONE SIDE

def test_stalls_on_one_side():
    run_cases("stalls_on_one_side", {
        "w_beats_slow": 619,
        "peer_runs_while_held": 621,
    })


