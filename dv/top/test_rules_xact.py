import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parent / "model", HERE.parent / "common"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import gsl_runner  # noqa: E402

SOURCES = gsl_runner.file_list("gsl_mem.f") + [HERE / "tb_pair.v"]
MODULE = "cocotb_rules_xact"


def run(testcase, seed, layout=1):
    name = f"top_layout{layout}"
    test_dir = gsl_runner.BUILD / name / f"run_rules_{testcase}_{seed}"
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


# REQUESTER

def test_narrow_forms():
    run("narrow_forms", seed=301)


def test_address_edges():
    run("address_edges", seed=303)


def test_w_before_aw():
    run("w_before_aw", seed=315)


def test_wlast_from_awlen():
    run("wlast_from_awlen", seed=323)


def test_local_atomics():
    run("local_atomics", seed=321)


def test_local_completions_held():
    run("local_completions_held", seed=327)


# IDS AND TAGS

def test_id_reuse_at_once():
    run("id_reuse_at_once", seed=305)


@pytest.mark.parametrize("layout", [1, 0])
def test_id_chains_mixed(layout):
    run("id_chains_mixed", seed=347, layout=layout)


@pytest.mark.parametrize("layout", [1, 0])
def test_every_id(layout):
    run("every_id", seed=341, layout=layout)


def test_long_reads_few_tags():
    run("long_reads_few_tags", seed=329)


def test_write_piece_timeout():
    run("write_piece_timeout", seed=335)


# COMPLETER AND ATOMICS

def test_memory_status_mix():
    run("memory_status_mix", seed=307)


def test_window_change_traffic():
    run("window_change_traffic", seed=311)


def test_same_row_writes():
    run("same_row_writes", seed=319)


def test_atomic_waits_for_writes():
    run("atomic_waits_for_writes", seed=309)


def test_requests_behind_atomic():
    run("requests_behind_atomic", seed=317)


def test_atomic_retries():
    run("atomic_retries", seed=339)


# LINK RESETS

def test_tags_out_at_link_loss():
    run("tags_out_at_link_loss", seed=313)


def test_reset_quarantine_tags():
    run("reset_quarantine_tags", seed=325)


def test_atomic_dead_at_link_reset():
    run("atomic_dead_at_link_reset", seed=343)
