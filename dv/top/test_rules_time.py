import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parent / "model", HERE.parent / "common"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import gsl_runner  # noqa: E402

SOURCES = gsl_runner.file_list("gsl_mem.f") + [HERE / "tb_pair.v"]
MODULE = "cocotb_rules_time"


def run(testcase, seed, delay=100, ppm=100, k=9, j=3):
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
        test_dir=gsl_runner.BUILD / name / f"run_rules_{testcase}_{j}_{seed}",
        extra_env={"GSL_LAYOUT": "1", "GSL_DELAY": str(delay), "GSL_PPM": str(ppm), "GSL_K": str(k),
                   "GSL_J": str(j),
                   "GSL_TRACE": os.environ.get("GSL_TRACE", "0")},
    )


# INCREMENT REGISTERS

def test_tb_incr_extremes():
    run("tb_incr_extremes", seed=601)


def test_incr_written_mid_exchange():
    run("incr_written_mid_exchange", seed=603)


# EXCHANGES CUT SHORT

def test_link_reset_before_step():
    run("link_reset_before_step", seed=605, ppm=-100)


def test_link_reset_mid_turnaround():
    run("link_reset_mid_turnaround", seed=615)


def test_window_loss_positions():
    run("window_loss_positions", seed=607)


# ROOT ROLE

def test_root_role_both_or_neither():
    run("root_role_both_or_neither", seed=609)


# START

def test_first_request_at_start():
    run("first_request_at_start", seed=619)


# TIME THROUGH APB

def test_tb_frac_read_across_step():
    run("tb_frac_read_across_step", seed=617)


# RATE WINDOW LENGTH

# 2^7 cycles just above the round trip of an 8-cycle wire
@pytest.mark.parametrize("j", [0, 7])
def test_rate_window_j_edges(j):
    run("rate_window_j_edges", seed=613 + j, delay=8, k=7, j=j)


# BACK-TO-BACK TIME-SYNC MESSAGES

# K = 8 over an 8-cycle wire, so that the cases reach the short interval early
def test_tsync_requests_back_to_back():
    run("tsync_requests_back_to_back", seed=623, delay=8, k=8)


def test_tsync_message_after_response():
    run("tsync_message_after_response", seed=625, delay=8, k=8)


# LOCK

# both clocks on one period, so the rewritten responses land exactly
def test_lock_offset_edges():
    run("lock_offset_edges", seed=611, ppm=0)


def test_lock_run_across_loss():
    run("lock_run_across_loss", seed=621)
