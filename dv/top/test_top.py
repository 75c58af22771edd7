import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parent / "model", HERE.parent / "common"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import gsl_runner  # noqa: E402

SOURCES = gsl_runner.file_list("gsl_mem.f") + [HERE / "tb_pair.v"]
MODULE = "cocotb_top"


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


@pytest.mark.parametrize("seed", [1, 2])
def test_random_traffic(seed):
    run("random_traffic", seed=seed)


def test_latency_figures():
    run("latency_figures", seed=3)


def test_local_errors():
    run("local_errors")


def test_atomics():
    run("atomics", seed=79)


def test_atomics_mixed():
    run("atomics_mixed", seed=83)


def test_atomic_hazard_full():
    run("atomic_hazard_full", layout=0, seed=89)


# LINK LAYER

def test_replay_under_load():
    run("replay_under_load", seed=5)


def test_crc_on_credit_unit():
    run("crc_on_credit_unit")


def test_seq_wrap_mid_replay():
    run("seq_wrap_mid_replay", seed=7)


def test_throughput():
    run("throughput", layout=0, seed=11)


def test_clock_ppm():
    run("clock_ppm", seed=13)


def test_mgt_poison_unknown():
    run("mgt_poison_unknown")


# RESETS AND TIMEOUTS

def test_tag_exhaustion():
    run("tag_exhaustion")


def test_link_reset_all_tags():
    run("link_reset_all_tags", layout=0, seed=17)


def test_rst_one_side():
    run("rst_one_side", seed=19)


def test_link_reset_one_side():
    run("link_reset_one_side", seed=23)


def test_tag_timeout():
    run("tag_timeout")


def test_reset_prepare():
    run("reset_prepare", seed=29)


# PROTOCOL MODEL COUNTEREXAMPLES

def test_ce1_stale_init():
    run("ce1_stale_init", seed=31)


def test_ce2_lost_closing_init():
    run("ce2_lost_closing_init", seed=37)


def test_ce3_lost_credit_return():
    run("ce3_lost_credit_return", seed=41)


# DESIGN REVIEW CASES

def test_credit_starved_reads():
    run("credit_starved_reads", seed=43)


def test_crc_error_on_completion_data():
    run("crc_error_on_completion_data", seed=47)


def test_link_reset_mid_write():
    run("link_reset_mid_write", seed=53)


def test_read_interleaved_memory():
    run("read_interleaved_memory", seed=59)


def test_two_link_resets_slow_read():
    run("two_link_resets_slow_read", seed=61)


def test_credit_overreturn():
    run("credit_overreturn", seed=67)
