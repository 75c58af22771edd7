import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parent / "model", HERE.parent / "common"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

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


# BURST SHAPES

def test_incr_edges():
    run("incr_edges", seed=601)


def test_wrap_edges():
    run("wrap_edges", seed=603)


def test_local_edges():
    run("local_edges", seed=605)


def test_attributes_ignored():
    run("attributes_ignored", seed=607)


# HANDSHAKES AND BACKPRESSURE

def test_handshakes_held():
    run("handshakes_held", seed=609)


def test_m_axi_held_low():
    run("m_axi_held_low", seed=611)


# MEMORY RESPONSES

def test_reads_reordered():
    run("reads_reordered", seed=613)


def test_writes_reordered():
    run("writes_reordered", seed=615)


def test_reordered_mix():
    run("reordered_mix", seed=623)


def test_dead_responses_reordered():
    run("dead_responses_reordered", seed=627)


def test_slots_fill():
    run("slots_fill", seed=617)


def test_slots_full_size():
    run("slots_full_size", seed=625, layout=0)


# STALLS ON ONE SIDE

def test_w_beats_slow():
    run("w_beats_slow", seed=619)


def test_peer_runs_while_held():
    run("peer_runs_while_held", seed=621)
