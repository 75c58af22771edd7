import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parent / "model", HERE.parent / "common"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import gsl_runner  # noqa: E402

SOURCES = gsl_runner.file_list("gsl_mem.f") + [HERE / "tb_pair.v"]
MODULE = "cocotb_rules_atomic"


def run(testcase, seed):
    # same build as the other top-level tests
    name = "top_layout1"
    gsl_runner.run(
        name,
        "tb_pair",
        SOURCES + gsl_runner.sva_sources(),
        MODULE,
        testcase=testcase,
        parameters={"COHERENT": 0, "LAYOUT": 1},
        seed=seed,
        test_dir=gsl_runner.BUILD / name / f"run_atomic_{testcase}_{seed}",
        extra_env={"GSL_LAYOUT": "1"},
    )


def test_race_one_word():
    run("race_one_word", seed=601)


def test_plain_beside_locked():
    run("plain_beside_locked", seed=603)


def test_local_write_exclusive():
    run("local_write_exclusive", seed=605)


def test_local_write_no_exclusive():
    run("local_write_no_exclusive", seed=607)


def test_atomics_across_link_reset():
    run("atomics_across_link_reset", seed=609)


def test_atomics_at_window_edges():
    run("atomics_at_window_edges", seed=611)


def test_atomic_registers_in_flight():
    run("atomic_registers_in_flight", seed=613)


def test_lanes_behind_held_row():
    run("lanes_behind_held_row", seed=615)


def test_full_table_at_link_reset():
    run("full_table_at_link_reset", seed=617)


def test_atomic_timeout_late():
    run("atomic_timeout_late", seed=619)


def test_atomics_under_replay():
    run("atomics_under_replay", seed=621)
